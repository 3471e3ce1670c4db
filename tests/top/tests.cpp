// Top-level tests of kite_guard: GCD traffic, random traffic, the measured targets and the
// named corner cases, each run in a process of its own.
#include <algorithm>
#include <chrono>
#include <cstdio>
#include <cstring>
#include <fstream>
#include <functional>
#include <iterator>
#include <numeric>
#include <set>
#include <sstream>
#include <string>
#include <vector>

#include "bench.h"

#ifndef HARNESS_MODEL_ONLY
#include "verilated.h"
#endif

#ifndef HARNESS_CASES_DIR
#define HARNESS_CASES_DIR "tests/cases"
#endif

using namespace tb;

namespace {

// Memory map of the GCD routine (byte addresses; see the listing's header).
constexpr uint32_t kTableBase = 0x1000;
constexpr uint32_t kResultBase = 0x1800;
constexpr uint32_t kChecksumAddr = 0x17FC;
constexpr uint32_t kDoneAddr = 0x17F8;
// RAM words the bring-up traffic uses, clear of the routine's code and data.
constexpr uint32_t kDbgWordLo = 0x1C00 >> 2;
constexpr uint32_t kDbgWordHi = 0x1FFC >> 2;
// Spare RAM words for rogue core accesses.
constexpr uint32_t kSpareWord = 0x1B00 >> 2;

int g_figure_failures = 0;

void figure(const char* name, double value, const char* unit, bool pass) {
    std::printf("FIGURE %-44s %12.3f %-10s %s\n", name, value, unit, pass ? "PASS" : "FAIL");
    if (!pass) ++g_figure_failures;
}

std::vector<uint64_t> load_seeds() {
    std::vector<uint64_t> seeds;
    std::ifstream file(std::string(HARNESS_CASES_DIR) + "/seeds.txt");
    std::string line;
    while (std::getline(file, line)) {
        if (line.empty() || line[0] == '#') continue;
        seeds.push_back(std::stoull(line));
    }
    return seeds;
}

std::vector<std::pair<uint32_t, uint32_t>> load_pairs() {
    std::vector<std::pair<uint32_t, uint32_t>> pairs;
    std::ifstream file(std::string(HARNESS_CASES_DIR) + "/gcd_pairs.txt");
    std::string line;
    while (std::getline(file, line)) {
        if (line.empty() || line[0] == '#') continue;
        std::istringstream fields(line);
        uint32_t first = 0;
        uint32_t second = 0;
        if (fields >> first >> second) pairs.emplace_back(first, second);
    }
    return pairs;
}

struct Gcd {
    Listing listing;
    std::vector<std::pair<uint32_t, uint32_t>> pairs;
    GcdCore* core = nullptr;
};

// Loads the routine and its inputs through the memory's back door and installs the core.
bool setup_gcd(Bench& bench, Gcd& gcd) {
    gcd.listing = load_listing(std::string(HARNESS_CASES_DIR) + "/gcd.lst");
    gcd.pairs = load_pairs();
    if (gcd.listing.words.empty() || gcd.pairs.empty() || !gcd.listing.labels.count("halt")) {
        return bench.fail("cannot read the GCD listing or its input pairs");
    }
    for (const auto& word : gcd.listing.words) bench.load_ram(word.first, word.second);
    bench.load_ram(kTableBase, static_cast<uint32_t>(gcd.pairs.size()));
    for (size_t i = 0; i < gcd.pairs.size(); ++i) {
        bench.load_ram(kTableBase + 4 + 8 * i, gcd.pairs[i].first);
        bench.load_ram(kTableBase + 8 + 8 * i, gcd.pairs[i].second);
    }
    bench.load_ram(kDoneAddr, 0);
    gcd.core = new GcdCore(gcd.listing.entry);
    bench.core.reset(gcd.core);
    return true;
}

bool gcd_finished(Bench& bench) {
    return bench.mem.read_word(ram_index(bench.params, kDoneAddr >> 2)) == 1;
}

uint32_t ram_at(Bench& bench, uint32_t byte_addr) {
    return bench.mem.read_word(ram_index(bench.params, byte_addr >> 2));
}

// Results against std::gcd, independently of the model and the design.
bool check_gcd(Bench& bench, const Gcd& gcd) {
    if (!gcd.core->iss.error().empty()) return bench.fail("GCD core: " + gcd.core->iss.error());
    if (!gcd_finished(bench)) return bench.fail("GCD routine did not finish");
    uint32_t checksum = 0;
    for (size_t i = 0; i < gcd.pairs.size(); ++i) {
        const uint32_t in_a = gcd.pairs[i].first;
        const uint32_t in_b = gcd.pairs[i].second;
        const uint32_t divisor = std::gcd(in_a, in_b);
        const uint32_t base = kResultBase + 12 * static_cast<uint32_t>(i);
        const uint32_t want[3] = {divisor, ((divisor & 0xFFFF) << 16) | (in_a & 0xFFFF),
                                  ((divisor & 0xFF) << 24) | ((in_a & 0xFF) << 16) | ((in_b & 0xFF) << 8) |
                                      ((divisor >> 8) & 0xFF)};
        for (int word = 0; word < 3; ++word) {
            const uint32_t got = ram_at(bench, base + 4 * word);
            if (got != want[word]) {
                char text[160];
                std::snprintf(text, sizeof text, "GCD pair %zu (%u, %u) word %d: 0x%08x, expected 0x%08x",
                              i, in_a, in_b, word, got, want[word]);
                return bench.fail(text);
            }
        }
        checksum += (divisor & 0xFF) + (divisor & 0xFFFF) + uint32_t(int32_t(int16_t(in_a & 0xFFFF))) +
                    uint32_t(int32_t(int8_t(in_a & 0xFF))) + divisor;
    }
    if (ram_at(bench, kChecksumAddr) != checksum) return bench.fail("GCD read-back checksum differs");
    return true;
}

bool reset_for(Bench& bench, int cycles) {
    bench.rst = true;
    if (!bench.run(cycles)) return false;
    bench.rst = false;
    return true;
}

DbgAccess dbg_access(uint32_t addr, uint8_t we, uint32_t wdata,
                     std::function<void(uint32_t, int)> done = nullptr) {
    DbgAccess access;
    access.addr = addr;
    access.we = we;
    access.wdata = wdata;
    access.done = std::move(done);
    return access;
}

bool drain_dbg(Bench& bench, uint64_t limit = 20000) {
    return bench.run_until(limit, [&] { return !bench.dbg.busy(); });
}

// Legal bring-up traffic: RAM words clear of the routine, identity and status reads,
// trace read-out and re-arm. Keeps the traffic fault-free.
std::function<bool(DbgAccess&)> legal_dbg_source(Bench& bench, uint64_t seed, uint32_t max_gap,
                                                 bool measure_ram) {
    auto rng = std::make_shared<Rng>(seed);
    const KgParams params = bench.params;
    return [rng, params, max_gap, measure_ram](DbgAccess& access) {
        access = DbgAccess();
        access.gap = max_gap ? rng->range(0, max_gap) : 0;
        const uint32_t pick = rng->range(0, 99);
        static const uint8_t kLegal[] = {0x0, 0x1, 0x2, 0x4, 0x8, 0x3, 0xC, 0xF};
        if (pick < 70) {
            access.addr = rng->range(kDbgWordLo, kDbgWordHi);
            access.we = kLegal[rng->range(0, 7)];
            access.wdata = rng->u32();
            access.measure = measure_ram;
        } else if (pick < 85) {
            access.addr = reg_addr(params, kRegTraceBase + rng->range(0, 4 * params.trace_depth - 1));
        } else if (pick < 95) {
            static const uint32_t kReads[] = {kRegId, kRegConfig0, kRegConfig1, kRegProtect,
                                              kRegFaultStatus, kRegFaultCount, kRegMaxWait,
                                              kRegFaultMask, kRegTraceCtrl, kRegCycle};
            access.addr = reg_addr(params, kReads[rng->range(0, 9)]);
        } else {
            access.addr = reg_addr(params, kRegTraceCtrl);
            access.we = 0xF;
            access.wdata = 1;   // re-arm
        }
        return true;
    };
}

bool check_no_fault(Bench& bench) {
    if (bench.out.fault) {
        char text[80];
        std::snprintf(text, sizeof text, "legal traffic raised fault code %u", bench.out.fault_code);
        return bench.fail(text);
    }
    return true;
}

// All aborts in one bin at TIMEOUT, and as many as the test expects (-1: at least one).
bool check_aborts(const Figures& figures, int timeout, const char* label, int64_t expected = -1) {
    bool one_bin = true;
    uint64_t total = 0;
    for (const auto& bin : figures.abort_hist) {
        std::printf("  abort histogram %s: %llu un-granted cycles: %llu aborts\n", label,
                    (unsigned long long)bin.first, (unsigned long long)bin.second);
        if (bin.first != uint64_t(timeout)) one_bin = false;
        total += bin.second;
    }
    char name[80];
    std::snprintf(name, sizeof name, "aborts at exactly TIMEOUT (%s, %llu)", label,
                  (unsigned long long)total);
    const bool count_ok = expected < 0 ? total > 0 : total == uint64_t(expected);
    figure(name, one_bin ? 100.0 : 0.0, "%", one_bin && count_ok);
    return one_bin && count_ok;
}

// ---------------------------------------------------------------------------
// GCD routine, memory latencies and bring-up traffic.

enum class Latency { k0, k1, k3, kRandom };

void set_ram_latency(Bench& bench, Latency latency) {
    switch (latency) {
    case Latency::k0: bench.mem.ram_timing.latency = 0; break;
    case Latency::k1: bench.mem.ram_timing.latency = 1; break;
    case Latency::k3: bench.mem.ram_timing.latency = 3; break;
    case Latency::kRandom:
        bench.mem.ram_timing.mode = GrantMode::kRandom;
        bench.mem.ram_timing.latency_lo = 0;
        bench.mem.ram_timing.latency_hi = 4;
        break;
    }
}

bool run_gcd(const char* name, uint64_t seed, Latency latency, bool with_dbg) {
    Bench bench(name, seed);
    Gcd gcd;
    if (!setup_gcd(bench, gcd)) return false;
    set_ram_latency(bench, latency);
    bench.mem.garbage_grant = true;
    if (!reset_for(bench, 2)) return false;
    if (with_dbg) bench.dbg.source = legal_dbg_source(bench, seed, 3, false);
    uint64_t boot_at = 20 + seed % 50;
    std::set<uint8_t> patterns;   // enables of the accesses the memory performed
    const bool ok = bench.run_until(2000000, [&] {
        if (bench.cycle == boot_at) bench.boot_done = true;
        if (bench.out.mem_req && bench.in.mem_grant) patterns.insert(bench.out.mem_we);
        return gcd_finished(bench) || bench.out.fault;
    });
    if (!ok || !check_no_fault(bench)) return false;
    bench.dbg.source = nullptr;
    if (!drain_dbg(bench) || !bench.run(10)) return false;
    if (!check_no_fault(bench) || !check_gcd(bench, gcd) || !bench.check_shadow()) return false;
    if (patterns.size() != 8) return bench.fail("the routine did not use the read and all seven write patterns");
    std::printf("  %llu cycles, %llu instructions, %llu bring-up responses\n",
                (unsigned long long)bench.cycle, (unsigned long long)gcd.core->iss.executed(),
                (unsigned long long)bench.dbg.stats.responses);
    return true;
}

// ---------------------------------------------------------------------------
// Random core and bring-up traffic on the fixed seeds.

std::function<bool(DbgAccess&)> random_dbg_source(const KgParams& params, uint64_t seed) {
    auto rng = std::make_shared<Rng>(seed);
    // Alias values stay inside the alias field (at most 0xFF).
    const uint32_t alias_max = std::min(0xFFu, (1u << (params.addr_w - 3 - ram_words_w(params))) - 1);
    return [rng, params, alias_max](DbgAccess& access) {
        access = DbgAccess();
        access.gap = rng->range(0, 6);
        const uint32_t pick = rng->range(0, 99);
        access.we = static_cast<uint8_t>(rng->range(0, 15));
        if (rng->chance(0.5)) access.we = rng->chance(0.5) ? 0 : 0xF;
        access.wdata = rng->u32();
        if (pick < 2) {
            access.addr = dbg_word_hi(params);   // a stuck word in the random tests
        } else if (pick < 50) {
            access.addr = rng->range(dbg_word_lo(params), dbg_word_hi(params));
        } else if (pick < 58) {
            access.addr = rng->range(0, params.protect_top ? params.protect_top : 16);
        } else if (pick < 66) {
            access.addr = (rng->range(1, alias_max) << ram_words_w(params)) | rng->range(0, 63);
        } else if (pick < 74) {
            access.addr = (rng->range(1, 6) << (params.addr_w - 3)) | rng->range(0, 63);
        } else {
            // Register window: mapped, unmapped and out-of-range offsets; writes
            // avoid the mask so that reporting stays on.
            access.addr = reg_addr(params, rng->range(0, 0xFF));
            if (rng->chance(0.02)) access.addr |= 1u << 10;
            if ((access.addr & 0xFF) == kRegFaultMask) access.we = 0;
            // The timeout limit stays at TIMEOUT here: the abort figure is at TIMEOUT.
            if ((access.addr & 0xFF) == kRegTimeoutLimit) access.we = 0;
        }
        return true;
    };
}

// Every address class at least 1% of the requests of its port (the generators' weights
// give each at least 5%), so a class that is never hit fails.
bool class_figures(const Figures& sum, const KgParams& params) {
    static const char* kCoreNames[] = {"RAM", "aliased", "protected", "peripheral"};
    static const char* kDbgNames[] = {"RAM", "aliased", "protected", "other window", "register window"};
    const uint64_t core_total = std::accumulate(std::begin(sum.core_class), std::end(sum.core_class), uint64_t(0));
    const uint64_t dbg_total = std::accumulate(std::begin(sum.dbg_class), std::end(sum.dbg_class), uint64_t(0));
    bool ok = true;
    char name[96];
    for (int k = 0; k < 4; ++k) {
        if (k == kCoreProtected && params.protect_top == 0) {
            std::printf("  core class protected: not applicable, PROTECT_TOP is 0 in this build\n");
            continue;
        }
        std::snprintf(name, sizeof name, "core requests, class %s (min 1%%)", kCoreNames[k]);
        const bool pass = sum.core_class[k] > 0 && sum.core_class[k] * 100 >= core_total;
        figure(name, double(sum.core_class[k]), "requests", pass);
        ok = ok && pass;
    }
    for (int k = 0; k < 5; ++k) {
        if (k == kDbgProtected && params.protect_top == 0) {
            std::printf("  bring-up class protected: not applicable, PROTECT_TOP is 0 in this build\n");
            continue;
        }
        std::snprintf(name, sizeof name, "bring-up requests, class %s (min 1%%)", kDbgNames[k]);
        const bool pass = sum.dbg_class[k] > 0 && sum.dbg_class[k] * 100 >= dbg_total;
        figure(name, double(sum.dbg_class[k]), "requests", pass);
        ok = ok && pass;
    }
    return ok;
}

void add_figures(Figures& sum, const Figures& run) {
    for (int k = 0; k < 4; ++k) sum.core_class[k] += run.core_class[k];
    for (int k = 0; k < 5; ++k) sum.dbg_class[k] += run.dbg_class[k];
    for (int k = 0; k < 6; ++k) sum.code_completed[k] += run.code_completed[k];
    sum.illegal_completed += run.illegal_completed;
    sum.illegal_blocked += run.illegal_blocked;
    sum.illegal_abandoned += run.illegal_abandoned;
    sum.dbg_illegal_presented += run.dbg_illegal_presented;
    sum.dbg_illegal_answered += run.dbg_illegal_answered;
    sum.dbg_illegal_blocked += run.dbg_illegal_blocked;
    sum.dbg_protected_blocked += run.dbg_protected_blocked;
    sum.dbg_trace_reads += run.dbg_trace_reads;
    sum.core_write_data_breaks += run.core_write_data_breaks;
    sum.core_read_data_changes += run.core_read_data_changes;
    sum.window_core_blocked += run.window_core_blocked;
    sum.window_dbg_refused += run.window_dbg_refused;
}

// Extra bring-up traffic for the small build: trace read-out and re-arm, drawn from a
// generator of its own so the base stream stays that of the other builds.
std::function<bool(DbgAccess&)> with_trace_readout(const KgParams& params, uint64_t seed,
                                                   std::function<bool(DbgAccess&)> base) {
    auto rng = std::make_shared<Rng>(seed);
    return [rng, params, base](DbgAccess& access) {
        if (!base(access)) return false;
        const uint32_t pick = rng->range(0, 99);
        if (pick < 20) {
            access.addr = reg_addr(params, kRegTraceBase + rng->range(0, 4 * params.trace_depth - 1));
            access.we = 0;
        } else if (pick < 23) {
            access.addr = reg_addr(params, kRegTraceCtrl);
            access.we = 0xF;
            access.wdata = 1;   // re-arm
        } else if (pick < 26) {
            access.addr = reg_addr(params, kRegFaultStatus);
            access.we = 0xF;
            access.wdata = 0x3F;   // clear fault and sticky bits
        }
        return true;
    };
}

// Write-protect window settings mixed into the random traffic: moves, enables and disables
// of both windows, now and then a lock (until the next reset), from a generator of its own.
std::function<bool(DbgAccess&)> with_window_writes(const KgParams& params, uint64_t seed,
                                                   std::function<bool(DbgAccess&)> base) {
    auto rng = std::make_shared<Rng>(seed);
    return [rng, params, base](DbgAccess& access) {
        if (!base(access)) return false;
        if (rng->range(0, 99) >= 4) return true;
        const uint32_t window = rng->range(0, 1);
        const uint32_t reg = rng->range(0, 2);
        access.addr = reg_addr(params, kRegWinCtrl + 3 * window + reg);
        access.we = 0xF;
        const uint32_t words = ram_words(params);
        if (reg == 0) {
            access.wdata = (rng->chance(0.6) ? 1u : 0u) | (rng->chance(0.03) ? 2u : 0u);
        } else {
            access.wdata = rng->range(0, words) | (rng->chance(0.1) ? (rng->u32() << 16) : 0u);
        }
        return true;
    };
}

// min_cycles: cycles per seed at least (0: until the requests are reached);
// trace_readout: add the small build's trace read-out traffic.
bool random_core(const char* name, uint64_t total_requests, uint64_t min_cycles = 0,
                 bool trace_readout = false) {
    const std::vector<uint64_t> seeds = load_seeds();
    if (seeds.empty()) {
        std::printf("%s: FAIL: no seeds\n", name);
        return false;
    }
    Figures sum;
    uint64_t violations = 0;
    uint64_t write_data_changes = 0;
    uint64_t read_data_changes = 0;
    uint64_t resets = 0;
    uint64_t total_cycles = 0;
    bool ok = true;
    for (uint64_t seed : seeds) {
        Bench bench(name, seed);
        Rng rng(seed * 31 + 5);
        RandomCoreConfig config;
        config.p_violate = 0.03;
        config.p_data_change = 0.03;
        config.ram_lo_word = dbg_word_lo(bench.params) - ram_words(bench.params) / 16;
        config.ram_hi_word = dbg_word_hi(bench.params);
        auto* core = new RandomCore(bench.params, config, seed);
        bench.core.reset(core);
        bench.mem.garbage_grant = true;
        bench.mem.stuck_words.insert(dbg_word_hi(bench.params));
        bench.mem.periph_timing.mode = GrantMode::kRandom;
        bench.mem.periph_timing.latency_hi = 6;
        if (!reset_for(bench, 2)) return false;
        bench.dbg.source = random_dbg_source(bench.params, seed + 99);
        if (trace_readout) {
            bench.dbg.source = with_trace_readout(bench.params, seed + 4242, bench.dbg.source);
        }
        bench.dbg.source = with_window_writes(bench.params, seed + 5151, bench.dbg.source);
        const uint64_t want = total_requests / seeds.size() + 1;
        uint64_t boot_at = rng.range(100, 20000);
        // Protected writes after boot_done need the larger part of a short run.
        if (min_cycles) boot_at = std::min(boot_at, min_cycles / 3);
        uint64_t segment_end = 0;
        uint64_t reset_left = 0;
        while (core->requests < want || bench.cycle < min_cycles) {
            if (bench.cycle == boot_at) bench.boot_done = true;
            if (bench.cycle >= segment_end) {
                segment_end = bench.cycle + rng.range(500, 4000);
                RegionTiming ram;
                switch (rng.range(0, 5)) {
                case 0: ram.latency = 0; break;
                case 1: ram.latency = 1; break;
                case 2: ram.latency = 3; break;
                case 3: ram.mode = GrantMode::kStuckHigh; break;
                default: ram.mode = GrantMode::kRandom; ram.latency_lo = 0; ram.latency_hi = 4;
                }
                RegionTiming periph;
                switch (rng.range(0, 9)) {
                case 0: periph.mode = GrantMode::kNever; segment_end = bench.cycle + 1200; break;
                case 1: periph.mode = GrantMode::kStuckHigh; break;
                case 2: periph.latency = 2; break;
                default: periph.mode = GrantMode::kRandom; periph.latency_lo = 0; periph.latency_hi = 8;
                }
                bench.mem.ram_timing = ram;
                bench.mem.periph_timing = periph;
            }
            if (reset_left == 0 && rng.chance(1.0 / 20000)) {
                reset_left = rng.range(1, 3);
                ++resets;
            }
            bench.rst = reset_left > 0;
            if (reset_left > 0) --reset_left;
            if (!bench.step()) return false;
        }
        bench.rst = false;
        bench.dbg.source = nullptr;
        bench.mem.ram_timing = RegionTiming();
        bench.mem.periph_timing = RegionTiming();
        bench.mem.stuck_words.clear();
        if (!drain_dbg(bench, 5000) || !bench.run(5)) return false;
        ok = bench.check_shadow() && ok;
        if (!ok) return false;
        sum.core_requests += bench.figures.core_requests;
        sum.core_we_seen |= bench.figures.core_we_seen;
        sum.illegal_presented += bench.figures.illegal_presented;
        sum.illegal_lanes_leaked += bench.figures.illegal_lanes_leaked;
        sum.illegal_mem_cycles += bench.figures.illegal_mem_cycles;
        sum.illegal_leak_cycles += bench.figures.illegal_leak_cycles;
        sum.illegal_requests_leaked += bench.figures.illegal_requests_leaked;
        for (const auto& bin : bench.figures.abort_hist) sum.abort_hist[bin.first] += bin.second;
        sum.core_aborts += bench.figures.core_aborts;
        sum.dbg_aborts += bench.figures.dbg_aborts;
        add_figures(sum, bench.figures);
        total_cycles += bench.cycle;
        violations += core->violations;
        write_data_changes += core->write_data_changes;
        read_data_changes += core->read_data_changes;
        std::printf("  seed %llu: %llu cycles, %llu core requests, %llu bring-up responses\n",
                    (unsigned long long)seed, (unsigned long long)bench.cycle,
                    (unsigned long long)bench.figures.core_requests,
                    (unsigned long long)bench.dbg.stats.responses);
    }
    std::printf("  %llu hold-rule violations, %llu resets in traffic, %llu core and %llu bring-up aborts\n",
                (unsigned long long)violations, (unsigned long long)resets,
                (unsigned long long)sum.core_aborts, (unsigned long long)sum.dbg_aborts);
    std::printf("  data changes in paused cycles: %llu on writes, %llu on reads; seen at the port: %llu write "
                "data hold breaks, %llu paused-read data changes\n",
                (unsigned long long)write_data_changes, (unsigned long long)read_data_changes,
                (unsigned long long)sum.core_write_data_breaks, (unsigned long long)sum.core_read_data_changes);
    figure("random core requests", double(sum.core_requests), "requests",
           sum.core_requests >= total_requests);
    figure("paused-write data hold breaks presented", double(sum.core_write_data_breaks), "breaks",
           sum.core_write_data_breaks > 0);
    figure("illegal enable patterns presented", double(sum.illegal_presented), "requests",
           sum.illegal_presented > 0);
    figure("enable patterns presented (of 16)", double(__builtin_popcount(sum.core_we_seen)), "patterns",
           sum.core_we_seen == 0xFFFF);
    // A request leaks when any lane of its illegal pattern reaches m_mem_we with m_mem_req
    // in any of its cycles.
    const uint64_t leaked = std::min(sum.illegal_requests_leaked, sum.illegal_presented);
    const double blocked =
        sum.illegal_presented ? 100.0 * double(sum.illegal_presented - leaked) / sum.illegal_presented : 0.0;
    std::printf("  illegal requests with a lane on m_mem_we: %llu (%llu cycles, %llu lanes); illegal m_mem_we "
                "cycles: %llu\n",
                (unsigned long long)sum.illegal_requests_leaked, (unsigned long long)sum.illegal_leak_cycles,
                (unsigned long long)sum.illegal_lanes_leaked, (unsigned long long)sum.illegal_mem_cycles);
    figure("illegal enable patterns blocked", blocked, "%",
           sum.illegal_requests_leaked == 0 && sum.illegal_lanes_leaked == 0 && sum.illegal_mem_cycles == 0 &&
               sum.illegal_presented > 0);

    // Per request: an illegal request is blocked when m_mem_we is zero in the cycle it
    // completes (grant or abort), the only cycle in which memory can take a write.
    const KgParams params = harness_params();
    std::printf("  illegal-pattern core requests: %llu completed, %llu abandoned by a hold break or reset\n",
                (unsigned long long)sum.illegal_completed, (unsigned long long)sum.illegal_abandoned);
    std::printf("  completed core requests by check code: none %llu, PROTOCOL %llu, ILLEGAL_BE %llu, "
                "ALIAS %llu, PROTECTED %llu\n",
                (unsigned long long)sum.code_completed[kFaultNone], (unsigned long long)sum.code_completed[kFaultProtocol],
                (unsigned long long)sum.code_completed[kFaultIllegalBe], (unsigned long long)sum.code_completed[kFaultAlias],
                (unsigned long long)sum.code_completed[kFaultProtected]);
    figure("illegal core requests completed", double(sum.illegal_completed), "requests",
           sum.illegal_completed > 0 && sum.illegal_completed + sum.illegal_abandoned <= sum.illegal_presented);
    figure("illegal core requests blocked, per request",
           sum.illegal_completed ? 100.0 * double(sum.illegal_blocked) / double(sum.illegal_completed) : 0.0, "%",
           sum.illegal_completed > 0 && sum.illegal_blocked == sum.illegal_completed);
    figure("illegal bring-up RAM requests presented", double(sum.dbg_illegal_presented), "requests",
           sum.dbg_illegal_presented > 0);
    std::printf("  illegal bring-up RAM requests: %llu answered, the rest cut by reset\n",
                (unsigned long long)sum.dbg_illegal_answered);
    figure("illegal bring-up RAM requests blocked, per request",
           sum.dbg_illegal_answered ? 100.0 * double(sum.dbg_illegal_blocked) / double(sum.dbg_illegal_answered) : 0.0,
           "%", sum.dbg_illegal_answered > 0 && sum.dbg_illegal_blocked == sum.dbg_illegal_answered);
    if (params.protect_top) {
        figure("protected core writes blocked (completed)", double(sum.code_completed[kFaultProtected]), "requests",
               sum.code_completed[kFaultProtected] > 0);
        figure("protected bring-up writes answered BLOCKED", double(sum.dbg_protected_blocked), "requests",
               sum.dbg_protected_blocked > 0);
    }
    figure("core writes blocked by a window alone", double(sum.window_core_blocked), "requests",
           sum.window_core_blocked > 0);
    figure("bring-up writes refused by a window alone", double(sum.window_dbg_refused), "requests",
           sum.window_dbg_refused > 0);
    const bool classes_ok = class_figures(sum, params);
    if (trace_readout) {
        figure("trace entry reads (min 1% of bring-up requests)", double(sum.dbg_trace_reads), "requests",
               sum.dbg_trace_reads > 0 &&
                   sum.dbg_trace_reads * 100 >= std::accumulate(std::begin(sum.dbg_class), std::end(sum.dbg_class), uint64_t(0)));
    }
    if (min_cycles) {
        figure("cycles against the model", double(total_cycles), "cycles", total_cycles >= min_cycles * seeds.size());
    }
    return check_aborts(sum, params.timeout, "random") && classes_ok && ok;
}

// ---------------------------------------------------------------------------
// Timeout corner cases: grant in cycle TIMEOUT-1, TIMEOUT, TIMEOUT+1.

// Forces the grant of the watched request at exactly grant_cycle (counted from its
// first un-granted cycle) and never before.
struct GrantScript {
    uint32_t watch_addr = 0;
    int64_t start = -1;
    uint64_t grant_at = 0;
    Bench* bench = nullptr;
    int operator()(const KgOutputs& first) {
        if (start < 0) {
            if (first.mem_req && first.mem_addr == watch_addr) start = int64_t(bench->cycle);
            else return -1;
        }
        const uint64_t age = bench->cycle - uint64_t(start);
        if (age < grant_at) return 0;
        return age == grant_at ? 1 : -1;
    }
};

bool timeout_core(const char* name, int delta, bool dbg_pending) {
    Bench bench(name, 11 + delta);
    auto* core = new DirectedCore();
    bench.core.reset(core);
    if (!reset_for(bench, 2) || !bench.run(3)) return false;
    const uint32_t word = spare_word(bench.params);
    const uint32_t old_value = ram_at(bench, word << 2);
    const uint32_t timeout = bench.params.timeout;
    auto script = std::make_shared<GrantScript>();
    script->watch_addr = word;
    script->grant_at = timeout + delta;
    script->bench = &bench;
    bench.grant_hook = [script](const KgOutputs& first) { return (*script)(first); };
    DirectedAccess write;
    write.req = {true, word, 0xF, 0xA5A50000u + uint32_t(delta + 1)};
    core->queue.push_back(write);
    DirectedAccess next;
    next.req = {true, word + 1, 0, 0};
    core->queue.push_back(next);
    int dbg_resp = -1;
    if (dbg_pending) {
        DbgAccess access = dbg_access(dbg_word_lo(bench.params), 0, 0, [&](uint32_t, int rresp) { dbg_resp = rresp; });
        access.gap = 10;
        bench.dbg.queue.push_back(access);
    }
    bool saw_abort = false;
    bool saw_normal = false;
    uint64_t abort_cycle = 0;
    uint64_t pause_run = 0;
    bool check_rdata_zero = false;
    for (uint64_t i = 0; i < timeout + 20; ++i) {
        if (!bench.step()) return false;
        if (check_rdata_zero) {
            check_rdata_zero = false;
            if (bench.out.core_rdata != 0) return bench.fail("s_core_rdata not zero after the abort");
        }
        if (bench.out.core_grant && !bench.out.mem_req) {
            check_rdata_zero = true;
            if (pause_run != timeout) return bench.fail("s_core_pause was not high for exactly TIMEOUT cycles before the abort");
        }
        pause_run = bench.out.core_pause ? pause_run + 1 : 0;
        if (bench.out.core_grant && script->start >= 0 && !saw_abort && !saw_normal) {
            const uint64_t age = bench.cycle - 1 - uint64_t(script->start);
            if (!bench.out.mem_req) {
                saw_abort = true;
                abort_cycle = age;
            } else {
                saw_normal = true;
                abort_cycle = age;
            }
        }
    }
    if (delta < 0) {
        if (!saw_normal || abort_cycle != timeout - 1) return bench.fail("grant in TIMEOUT-1 did not complete normally");
        if (ram_at(bench, word << 2) != 0xA5A50000u + uint32_t(delta + 1)) return bench.fail("write granted in TIMEOUT-1 is missing");
        if (bench.out.fault) return bench.fail("grant in TIMEOUT-1 raised a fault");
    } else {
        if (!saw_abort || abort_cycle != timeout) {
            return bench.fail("the core access was not aborted in cycle TIMEOUT");
        }
        if (ram_at(bench, word << 2) != old_value) return bench.fail("an aborted write reached memory");
        if (!bench.out.fault || bench.out.fault_code != kFaultTimeout) return bench.fail("no TIMEOUT fault after the abort");
    }
    if (dbg_pending) {
        if (!drain_dbg(bench)) return false;
        if (dbg_resp != kRespOkay) return bench.fail("bring-up access behind the stalled core did not answer OKAY");
    }
    if (!core->empty()) return bench.fail("core accesses after the timeout did not complete");
    if (!bench.check_shadow()) return false;
    return check_aborts(bench.figures, bench.params.timeout, name, delta < 0 ? 0 : 1);
}

bool timeout_dbg(const char* name, int delta) {
    Bench bench(name, 21 + delta);
    if (!reset_for(bench, 2) || !bench.run(3)) return false;
    const uint32_t word = dbg_word_lo(bench.params) + 5;
    const uint32_t old_value = ram_at(bench, word << 2);
    const uint32_t timeout = bench.params.timeout;
    auto script = std::make_shared<GrantScript>();
    script->watch_addr = word;
    script->grant_at = timeout + delta;
    script->bench = &bench;
    bench.grant_hook = [script](const KgOutputs& first) { return (*script)(first); };
    int resp = -1;
    bench.dbg.queue.push_back(dbg_access(word, 0xF, 0x5A5A0000u, [&](uint32_t, int rresp) { resp = rresp; }));
    if (!drain_dbg(bench) || !bench.run(4)) return false;
    if (delta < 0) {
        if (resp != kRespOkay || ram_at(bench, word << 2) != 0x5A5A0000u) return bench.fail("grant in TIMEOUT-1 did not complete normally");
        if (bench.out.fault) return bench.fail("grant in TIMEOUT-1 raised a fault");
    } else {
        if (resp != kRespTimeout) return bench.fail("bring-up access was not answered TIMEOUT");
        if (ram_at(bench, word << 2) != old_value) return bench.fail("an aborted bring-up write reached memory");
        if (!bench.out.fault || bench.out.fault_code != kFaultTimeout) return bench.fail("no TIMEOUT fault after the abort");
    }
    if (!bench.check_shadow()) return false;
    return check_aborts(bench.figures, bench.params.timeout, name, delta < 0 ? 0 : 1);
}

// ---------------------------------------------------------------------------
// Core-port corner cases.

bool wait_fault(Bench& bench, int code) {
    if (!bench.run_until(2000, [&] { return bench.out.fault; })) return false;
    if (bench.out.fault_code != code) {
        char text[80];
        std::snprintf(text, sizeof text, "fault code %u, expected %d", bench.out.fault_code, code);
        return bench.fail(text);
    }
    return true;
}

bool be0110_halfword() {
    Bench bench("be0110_halfword", 3);
    auto* core = new DirectedCore();
    bench.core.reset(core);
    if (!reset_for(bench, 2)) return false;
    const uint32_t word = kSpareWord;
    const uint32_t old_value = ram_at(bench, word << 2);
    DirectedAccess store;
    store.req = {true, word, 0x6, 0x12341234u};
    core->queue.push_back(store);
    bool seen = false;
    if (!bench.run_until(100, [&] {
            if (bench.in.core_req && bench.in.core_we == 0x6) {
                seen = true;
                if (!bench.out.mem_req || bench.out.mem_we != 0) bench.fail("0110 store not forwarded as a read");
            }
            return core->empty();
        })) return false;
    if (!seen || bench.failed()) return false;
    if (!wait_fault(bench, kFaultIllegalBe)) return false;
    if (ram_at(bench, word << 2) != old_value) return bench.fail("0110 store changed the RAM");
    return bench.check_shadow();
}

bool hold_break(const char* name, HoldBreak how) {
    Bench bench(name, 4);
    auto* core = new DirectedCore();
    bench.core.reset(core);
    if (!reset_for(bench, 2)) return false;
    bench.mem.ram_timing.scripted = {4, 0, 0};
    const uint32_t word = kSpareWord + 2;
    const uint32_t other = kSpareWord + 3;
    const uint32_t old_word = ram_at(bench, word << 2);
    const uint32_t old_other = ram_at(bench, other << 2);
    DirectedAccess first;
    first.req = {true, word, 0xF, 0xDEADBEEFu};
    first.break_after = 2;
    first.how = how;
    first.new_addr = other;
    first.new_we = 0x3;
    core->queue.push_back(first);
    DirectedAccess after;
    after.req = {true, other, 0xF, 0xCAFEF00Du};
    if (how == HoldBreak::kDrop) core->queue.push_back(after);
    bool checked = false;
    if (!bench.run_until(200, [&] {
            const bool changed = (how == HoldBreak::kDrop && !bench.in.core_req) ||
                                 (how == HoldBreak::kAddress && bench.in.core_addr == other) ||
                                 (how == HoldBreak::kEnables && bench.in.core_we == 0x3);
            if (!checked && changed) {
                checked = true;
                if (how == HoldBreak::kDrop) {
                    if (bench.out.mem_req) bench.fail("dropped request still on the memory port");
                } else if (!bench.out.mem_req || bench.out.mem_we != 0) {
                    bench.fail("changed request not forwarded with enables zero");
                }
            }
            return core->empty();
        })) return false;
    if (bench.failed()) return false;
    if (!checked) return bench.fail("the hold break was never presented");
    if (!wait_fault(bench, kFaultProtocol)) return false;
    if (ram_at(bench, word << 2) != old_word && how != HoldBreak::kNone) {
        return bench.fail("the abandoned write reached memory");
    }
    if (ram_at(bench, other << 2) != old_other) return bench.fail("the request after the hold break wrote memory");
    return bench.check_shadow();
}

bool same_word_write() {
    Bench bench("same_word_write", 5);
    auto* core = new DirectedCore();
    bench.core.reset(core);
    if (!reset_for(bench, 2)) return false;
    static const uint8_t kLegalWrites[] = {0x1, 0x2, 0x4, 0x8, 0x3, 0xC, 0xF};
    uint32_t word = kDbgWordLo + 0x40;
    int combos = 0;
    for (uint8_t core_we : kLegalWrites) {
        for (uint8_t dbg_we : kLegalWrites) {
            const uint32_t before = ram_at(bench, word << 2);
            const uint32_t core_data = 0x11223344u ^ (uint32_t(core_we) << 8);
            const uint32_t dbg_data = 0xA0B0C0D0u ^ dbg_we;
            DirectedAccess write;
            write.req = {true, word, core_we, core_data};
            core->queue.push_back(write);
            bench.dbg.queue.push_back(dbg_access(word, dbg_we, dbg_data));
            bool same_cycle = false;
            if (!bench.step()) return false;
            same_cycle = bench.in.core_req && bench.in.dbg_req && bench.in.core_addr == bench.in.dbg_addr;
            if (!same_cycle) return bench.fail("the two writes were not presented in one cycle");
            if (!drain_dbg(bench) || !bench.run_until(50, [&] { return core->empty(); })) return false;
            if (!bench.run(2)) return false;
            // Core bytes first, then the bring-up's merged over them per lane.
            uint32_t want = before;
            for (int lane = 0; lane < 4; ++lane) {
                const uint32_t lane_mask = 0xFFu << (8 * lane);
                if (core_we & (1u << lane)) want = (want & ~lane_mask) | (core_data & lane_mask);
                if (dbg_we & (1u << lane)) want = (want & ~lane_mask) | (dbg_data & lane_mask);
            }
            if (ram_at(bench, word << 2) != want) {
                char text[120];
                std::snprintf(text, sizeof text, "core %x / bring-up %x: word 0x%08x, expected 0x%08x",
                              core_we, dbg_we, ram_at(bench, word << 2), want);
                return bench.fail(text);
            }
            ++combos;
            ++word;
        }
    }
    std::printf("  %d enable combinations\n", combos);
    return check_no_fault(bench) && bench.check_shadow();
}

bool reset_mid_pause() {
    Bench bench("reset_mid_pause", 6);
    auto* core = new DirectedCore();
    bench.core.reset(core);
    bench.mem.periph_timing.mode = GrantMode::kNever;
    if (!reset_for(bench, 2)) return false;
    DirectedAccess stalled;
    stalled.req = {true, (2u << (bench.params.addr_w - 3)) | 9, 0, 0};
    core->queue.push_back(stalled);
    if (!bench.run(100)) return false;
    if (!bench.out.core_pause) return bench.fail("the core was not paused before the reset");
    if (!reset_for(bench, 2)) return false;   // the core drivers restart with the reset
    if (!bench.model.idle()) return bench.fail("model not idle after reset");
    bench.mem.periph_timing = RegionTiming();
    DirectedAccess fresh;
    fresh.req = {true, kSpareWord, 0xF, 0x0BADF00Du};
    core->queue.push_back(fresh);
    if (!bench.run_until(20, [&] { return core->empty(); }) || !bench.run(300)) return false;
    if (bench.out.fault) return bench.fail("fault after reset in a pause");
    if (ram_at(bench, kSpareWord << 2) != 0x0BADF00Du) return bench.fail("write after reset missing");
    return bench.check_shadow();
}

bool reset_mid_dbg() {
    Bench bench("reset_mid_dbg", 7);
    if (!reset_for(bench, 2)) return false;
    // Set after reset: a request from the random state before the first edge must not take it.
    bench.mem.ram_timing.scripted = {40};
    bench.dbg.queue.push_back(dbg_access(kDbgWordLo + 1, 0xF, 0x77777777u));
    if (!bench.run(20)) return false;
    if (!bench.out.mem_req) return bench.fail("bring-up access not on the memory port before the reset");
    if (!reset_for(bench, 2)) return false;
    if (!bench.model.idle()) return bench.fail("model not idle after reset");
    int resp = -1;
    uint32_t data = 0;
    bench.dbg.queue.push_back(dbg_access(reg_addr(bench.params, kRegId), 0, 0, [&](uint32_t rdata, int rresp) {
        resp = rresp;
        data = rdata;
    }));
    if (!drain_dbg(bench, 100) || !bench.run(60)) return false;
    if (resp != kRespOkay || data != kIdValue) return bench.fail("bring-up read after reset failed");
    if (bench.out.fault) return bench.fail("fault after reset in a bring-up access");
    return bench.check_shadow();
}

// Reset held for several cycles with a core pause and a bring-up access both in
// flight: the bring-up host keeps requesting through it, nothing is accepted while
// rst is high, and both masters work normally afterwards.
bool reset_long() {
    Bench bench("reset_long", 10);
    auto* core = new DirectedCore();
    bench.core.reset(core);
    bench.mem.periph_timing.mode = GrantMode::kNever;
    if (!reset_for(bench, 2)) return false;
    bench.mem.ram_timing.scripted = {60};
    bench.dbg.queue.push_back(dbg_access(kDbgWordLo + 3, 0xF, 0x5A5A5A5Au));
    DirectedAccess stalled;
    stalled.req = {true, (2u << (bench.params.addr_w - 3)) | 5, 0, 0};
    core->queue.push_back(stalled);
    if (!bench.run(30)) return false;
    if (!bench.out.mem_req) return bench.fail("no access on the memory port before the reset");
    // A second bring-up request is waiting for its grant when reset rises.
    bench.dbg.queue.push_back(dbg_access(reg_addr(bench.params, kRegId), 0, 0));
    if (!reset_for(bench, 8)) return false;
    if (!bench.model.idle()) return bench.fail("model not idle after a long reset");
    bench.mem.periph_timing = RegionTiming();
    bench.mem.ram_timing = RegionTiming();
    int resp = -1;
    uint32_t data = 0;
    bench.dbg.queue.push_back(dbg_access(reg_addr(bench.params, kRegId), 0, 0, [&](uint32_t rdata, int rresp) {
        resp = rresp;
        data = rdata;
    }));
    DirectedAccess fresh;
    fresh.req = {true, kSpareWord, 0xF, 0x600DF00Du};
    core->queue.push_back(fresh);
    if (!drain_dbg(bench, 200) || !bench.run_until(50, [&] { return core->empty(); }) || !bench.run(100)) {
        return false;
    }
    if (resp != kRespOkay || data != kIdValue) return bench.fail("bring-up read after a long reset failed");
    if (bench.out.fault) return bench.fail("fault after a long reset");
    if (ram_at(bench, kSpareWord << 2) != 0x600DF00Du) return bench.fail("core write after a long reset missing");
    return bench.check_shadow();
}

bool dbg_back_to_back() {
    Bench bench("dbg_back_to_back", 8);
    if (!reset_for(bench, 2)) return false;
    auto source = random_dbg_source(bench.params, 808);
    int mismatches = 0;
    uint64_t count = 0;
    uint64_t worst_ram = 0;
    for (int i = 0; i < 3000; ++i) {
        DbgAccess access;
        source(access);
        access.gap = 0;
        if (window_of(bench.params, access.addr) == 7 && (access.addr & 0xFF) == kRegFaultStatus) access.we = 0;
        // Responses are predicted at queueing: no window changes in between.
        const uint32_t offset = access.addr & 0xFF;
        if (window_of(bench.params, access.addr) == 7 && offset >= kRegWinCtrl && offset < kRegWinCtrl + 6) access.we = 0;
        const int want = expected_resp(bench.params, access.addr, access.we, false);
        const bool ram = want == kRespOkay && window_of(bench.params, access.addr) == 0;
        access.measure = ram;
        const bool ram_read = ram && access.we == 0;
        const uint32_t addr = access.addr;
        access.done = [&, want, ram_read, addr](uint32_t rdata, int rresp) {
            ++count;
            if (rresp != want) ++mismatches;
            if (ram_read && rdata != ram_at(bench, addr << 2)) ++mismatches;
        };
        bench.dbg.queue.push_back(access);
    }
    if (!drain_dbg(bench, 20000)) return false;
    worst_ram = bench.dbg.stats.max_latency;
    if (mismatches) {
        char text[80];
        std::snprintf(text, sizeof text, "%d responses differ from the decision table", mismatches);
        return bench.fail(text);
    }
    std::printf("  %llu back-to-back accesses in %llu cycles\n", (unsigned long long)count,
                (unsigned long long)bench.cycle);
    figure("back-to-back bring-up RAM latency, max", double(worst_ram), "cycles", worst_ram <= 3);
    return bench.check_shadow();
}

bool dbg_behind_stalled_core() {
    Bench bench("dbg_behind_stalled_core", 9);
    auto* core = new DirectedCore();
    bench.core.reset(core);
    bench.mem.periph_timing.mode = GrantMode::kNever;
    if (!reset_for(bench, 2)) return false;
    DirectedAccess stalled;
    stalled.req = {true, (3u << (bench.params.addr_w - 3)) | 4, 0xF, 0x1u};
    core->queue.push_back(stalled);
    int resp = -1;
    uint32_t data = 0;
    const uint32_t word = kDbgWordLo + 9;
    DbgAccess read = dbg_access(word, 0, 0, [&](uint32_t rdata, int rresp) {
        resp = rresp;
        data = rdata;
    });
    read.gap = 5;
    bench.dbg.queue.push_back(read);
    if (!drain_dbg(bench, 1000)) return false;
    if (resp != kRespOkay || data != ram_at(bench, word << 2)) return bench.fail("bring-up read behind the stalled core failed");
    if (!core->empty()) return bench.fail("stalled core access was not aborted");
    if (!bench.out.fault || bench.out.fault_code != kFaultTimeout) return bench.fail("no TIMEOUT fault for the stalled core");
    return check_aborts(bench.figures, bench.params.timeout, "dbg_behind_stalled_core", 1) && bench.check_shadow();
}

// ---------------------------------------------------------------------------
// Bring-up latency and core cost under full core load.

bool dbg_latency(const char* name, bool gcd_traffic) {
    Bench bench(name, gcd_traffic ? 12 : 13);
    Gcd gcd;
    RandomCore* random = nullptr;
    if (gcd_traffic) {
        if (!setup_gcd(bench, gcd)) return false;
    } else {
        RandomCoreConfig config;
        config.p_gap = 0;
        config.w_alias = config.w_protected = config.w_periph = 0;
        config.p_illegal = 0;
        config.ram_lo_word = kSpareWord - 0x100;
        config.ram_hi_word = kDbgWordLo - 1;
        random = new RandomCore(bench.params, config, 77);
        bench.core.reset(random);
    }
    if (!reset_for(bench, 2)) return false;
    bench.dbg.source = legal_dbg_source(bench, 1313, 0, true);
    if (!bench.run_until(400000, [&] {
            // Full load: the core requests in every cycle.
            if (!bench.in.core_req) bench.fail("the core did not request in a cycle");
            return bench.dbg.stats.measured >= 10000 && (!gcd_traffic || gcd_finished(bench));
        })) return false;
    bench.dbg.source = nullptr;
    if (!drain_dbg(bench) || !bench.run(5)) return false;
    if (!check_no_fault(bench)) return false;
    if (gcd_traffic && !check_gcd(bench, gcd)) return false;
    const DbgStats& stats = bench.dbg.stats;
    for (int i = 0; i < 8; ++i) {
        if (stats.latency_hist[i]) std::printf("  latency %d: %llu accesses\n", i, (unsigned long long)stats.latency_hist[i]);
    }
    figure("bring-up RAM accesses measured", double(stats.measured), "accesses", stats.measured >= 10000);
    figure("bring-up latency, max", double(stats.max_latency), "cycles", stats.max_latency <= 3);
    figure("core pause cycles per bring-up RAM access, max", double(stats.max_core_pauses), "cycles",
           stats.max_core_pauses <= 1);
    figure("core pause cycles per bring-up RAM access, mean",
           stats.measured ? double(stats.total_core_pauses) / stats.measured : 0.0, "cycles", true);
    return bench.check_shadow();
}

// ---------------------------------------------------------------------------
// Bring-up latency and core cost with memory wait states, core requesting every cycle.
//
// From the arbiter rules (lock, choice, cost) and the bring-up timing, for a bring-up
// RAM access whose s_dbg_req is first high in cycle f and accepted in cycle a:
//   latency   = (a - f) + 3 + R + W
//   core cost = 1 + W
// R: wait states of the core access in progress in cycle a that are still to come, i.e.
//    its un-granted cycles from cycle a on: the lock keeps the port with the core until
//    its grant (R = 0 if it is granted in cycle a); the bring-up then wins the next cycle.
// W: wait states of the bring-up access itself (its un-granted cycles on the port).
// Core cost: cycles in which the core is paused while the port does not carry its
// request, i.e. not for its own wait states. The host here issues only while s_dbg_grant
// is high, so a = f. With at most Lmax wait states per access, R <= Lmax and W <= Lmax:
//   latency <= 3 + 2 * Lmax, core cost <= 1 + Lmax (3 and 1 with a zero-wait memory).
// A register-window access: latency (a - f) + 2 and no core cost.

struct WaitProbe {
    bool live = false;
    bool accepted = false;
    bool ram = false;
    uint32_t addr = 0;
    uint64_t first = 0;
    uint64_t accept = 0;
    bool core_open = false;   // the core access of the accept cycle is still un-granted
    uint64_t core_wait = 0;   // R
    uint64_t own_wait = 0;    // W
    uint64_t cost = 0;
};

struct WaitFigures {
    uint64_t measured = 0;
    uint64_t registers = 0;
    uint64_t off_formula = 0;
    uint64_t max_latency = 0;
    uint64_t sum_latency = 0;
    uint64_t max_cost = 0;
    uint64_t sum_cost = 0;
    uint32_t core_wait_seen = 0;   // bit per value of R
    uint32_t own_wait_seen = 0;    // bit per value of W
    std::string first_violation;
};

void probe_cycle(Bench& bench, WaitProbe& probe, WaitFigures& figures) {
    const KgInputs& in = bench.in;
    const KgOutputs& out = bench.out;
    const uint64_t t = bench.cycle - 1;
    const uint32_t mask = addr_mask(bench.params);
    const bool core_on_port = out.mem_req && (out.mem_addr & mask) == (in.core_addr & mask);
    if (probe.live) {
        if (probe.accepted && probe.core_open) {
            if (out.core_grant) probe.core_open = false;
            else if (core_on_port && !in.mem_grant) ++probe.core_wait;
        }
        if (probe.accepted && t > probe.accept && out.mem_req && (out.mem_addr & mask) == probe.addr &&
            !in.mem_grant) {
            ++probe.own_wait;
        }
        if (out.core_pause && !core_on_port) ++probe.cost;
        if (out.dbg_rvalid) {
            const uint64_t latency = t - probe.first;
            const uint64_t delay = probe.accept - probe.first;
            const uint64_t want_latency = probe.ram ? delay + 3 + probe.core_wait + probe.own_wait : delay + 2;
            const uint64_t want_cost = probe.ram ? 1 + probe.own_wait : 0;
            if (latency != want_latency || probe.cost != want_cost) {
                if (figures.first_violation.empty()) {
                    char text[200];
                    std::snprintf(text, sizeof text,
                                  "cycle %llu: %s access 0x%x latency %llu (formula %llu), cost %llu (formula %llu), "
                                  "R %llu, W %llu", (unsigned long long)t, probe.ram ? "RAM" : "register", probe.addr,
                                  (unsigned long long)latency, (unsigned long long)want_latency,
                                  (unsigned long long)probe.cost, (unsigned long long)want_cost,
                                  (unsigned long long)probe.core_wait, (unsigned long long)probe.own_wait);
                    figures.first_violation = text;
                }
                ++figures.off_formula;
            }
            if (probe.ram) {
                ++figures.measured;
                figures.max_latency = std::max(figures.max_latency, latency);
                figures.sum_latency += latency;
                figures.max_cost = std::max(figures.max_cost, probe.cost);
                figures.sum_cost += probe.cost;
                figures.core_wait_seen |= 1u << std::min<uint64_t>(probe.core_wait, 31);
                figures.own_wait_seen |= 1u << std::min<uint64_t>(probe.own_wait, 31);
            } else {
                ++figures.registers;
            }
            probe.live = false;
        }
    }
    if (!probe.live && in.dbg_req) {
        probe = WaitProbe();
        probe.live = true;
        probe.first = t;
        probe.addr = in.dbg_addr & mask;
        probe.ram = window_of(bench.params, probe.addr) == 0;
    }
    if (probe.live && !probe.accepted && in.dbg_req && out.dbg_grant) {
        probe.accepted = true;
        probe.accept = t;
        probe.core_open = in.core_req && !out.core_grant;
        if (probe.core_open) ++probe.core_wait;   // cycle a itself is un-granted
    }
}

bool dbg_latency_wait(const char* name, uint64_t seed, Latency latency, uint32_t max_wait) {
    Bench bench(name, seed);
    RandomCoreConfig config;
    config.p_gap = 0;
    config.w_alias = config.w_protected = config.w_periph = 0;
    config.p_illegal = 0;
    config.ram_lo_word = spare_word(bench.params) - 0x100;
    config.ram_hi_word = dbg_word_lo(bench.params) - 1;
    bench.core.reset(new RandomCore(bench.params, config, seed * 3 + 1));
    set_ram_latency(bench, latency);
    if (!reset_for(bench, 2)) return false;
    // Random gaps move the accept cycle across the phases of the core's accesses.
    bench.dbg.source = legal_dbg_source(bench, seed * 5 + 2, 3, true);
    WaitProbe probe;
    WaitFigures wait;
    const uint64_t wanted = 3000;
    if (!bench.run_until(400000, [&] {
            if (!bench.in.core_req) bench.fail("the core did not request in a cycle");
            probe_cycle(bench, probe, wait);
            return wait.measured >= wanted;
        })) return false;
    bench.dbg.source = nullptr;
    if (!drain_dbg(bench) || !bench.run(5) || !check_no_fault(bench)) return false;
    const uint64_t latency_bound = 3 + 2 * uint64_t(max_wait);
    const uint64_t cost_bound = 1 + uint64_t(max_wait);
    std::printf("  formula: latency = 3 + R + W, core cost = 1 + W; R = remaining wait states of the core "
                "access in progress at accept, W = the bring-up access's own; Lmax = %u\n", max_wait);
    if (!wait.first_violation.empty()) std::printf("  first access off the formula: %s\n", wait.first_violation.c_str());
    const uint32_t all_waits = (2u << max_wait) - 1;
    std::printf("  R values seen (bit per value): 0x%x; W values seen: 0x%x\n", wait.core_wait_seen, wait.own_wait_seen);
    char label[96];
    figure("bring-up RAM accesses measured", double(wait.measured), "accesses", wait.measured >= 2000);
    figure("accesses off the exact formula", double(wait.off_formula), "accesses", wait.off_formula == 0);
    std::snprintf(label, sizeof label, "bring-up latency, max (bound %llu)", (unsigned long long)latency_bound);
    figure(label, double(wait.max_latency), "cycles", wait.max_latency <= latency_bound);
    figure("bring-up latency, mean", wait.measured ? double(wait.sum_latency) / wait.measured : 0.0, "cycles", true);
    std::snprintf(label, sizeof label, "core cost per bring-up RAM access, max (bound %llu)", (unsigned long long)cost_bound);
    figure(label, double(wait.max_cost), "cycles", wait.max_cost <= cost_bound);
    figure("core cost per bring-up RAM access, mean", wait.measured ? double(wait.sum_cost) / wait.measured : 0.0,
           "cycles", true);
    // Coverage: every remaining core wait 0..Lmax met at an accept, and the largest own wait.
    figure("remaining core wait states covered (of Lmax+1)", double(__builtin_popcount(wait.core_wait_seen & all_waits)),
           "values", (wait.core_wait_seen & all_waits) == all_waits && (wait.core_wait_seen & ~all_waits) == 0);
    figure("register-window accesses (latency 2, no cost)", double(wait.registers), "accesses", wait.registers > 0);
    return bench.check_shadow();
}

// ---------------------------------------------------------------------------
// boot_done: protection arms from the cycle after edge e+2 when boot_done is sampled
// high at edge e (two-flop synchronizer, then the armed flop), and stays armed until reset.

struct ArmTest {
    Bench bench;
    DirectedCore* core;
    uint64_t armed_from = UINT64_MAX;   // the arming cycle of the current phase
    struct CoreWrite {
        uint32_t word;
        uint32_t data;
        uint64_t first;
        bool granted;
    };
    std::vector<CoreWrite> writes;
    std::map<uint32_t, uint32_t> landed;   // word, value expected in RAM
    uint32_t serial = 0;

    ArmTest() : bench("boot_done_arming", 70), core(new DirectedCore()) { bench.core.reset(core); }
    bool blocked(uint32_t word, uint64_t first) const {
        return word < bench.params.protect_top && first >= armed_from;
    }
    // Presents a full-word core write in the next cycle.
    void core_write(uint32_t word) {
        DirectedAccess write;
        write.req = {true, word, 0xF, 0xB0070000u + (++serial << 8) + word};
        core->queue.push_back(write);
    }
    // Presents a bring-up access in the next cycle; it must be accepted in that cycle.
    uint64_t dbg_accept_at = UINT64_MAX;
    uint32_t dbg_addr = 0;
    void dbg(uint32_t addr, uint8_t we, uint32_t wdata, std::function<void(uint32_t, int)> done) {
        bench.dbg.queue.push_back(dbg_access(addr, we, wdata, std::move(done)));
        dbg_accept_at = bench.cycle;
        dbg_addr = addr & addr_mask(bench.params);
    }
    bool step() {
        const uint64_t t = bench.cycle;
        if (bench.expect_armed() != (t >= armed_from)) return bench.fail("the bench's protection tracker differs from the arming cycle");
        if (!bench.step()) return false;
        const KgInputs& in = bench.in;
        const KgOutputs& out = bench.out;
        if (t == dbg_accept_at) {
            if (!(in.dbg_req && out.dbg_grant && (in.dbg_addr & addr_mask(bench.params)) == dbg_addr)) {
                return bench.fail("bring-up access not accepted in its cycle");
            }
            dbg_accept_at = UINT64_MAX;
        }
        if (in.core_req) {
            if (writes.empty() || writes.back().granted || writes.back().word != in.core_addr) {
                writes.push_back({in.core_addr, in.core_wdata, t, false});
            }
            CoreWrite& write = writes.back();
            if (out.core_grant) {
                write.granted = true;
                const uint8_t want = blocked(write.word, write.first) ? 0 : 0xF;
                if (!out.mem_req || out.mem_we != want) {
                    char text[160];
                    std::snprintf(text, sizeof text, "core write to word %u first presented in cycle %llu: m_mem_we 0x%x, expected 0x%x",
                                  write.word, (unsigned long long)write.first, out.mem_we, want);
                    return bench.fail(text);
                }
                if (want) landed[write.word] = write.data;
            }
        }
        return true;
    }
    bool run_to(uint64_t target) {
        while (bench.cycle < target) {
            if (!step()) return false;
        }
        return true;
    }
    bool settle(uint64_t cycles) { return run_to(bench.cycle + cycles); }
    // Two reset cycles; the first still shows the state from before (ordinary synchronous reset).
    bool reset(bool boot_done_during) {
        bench.boot_done = boot_done_during;
        bench.rst = true;
        if (!step()) return false;
        armed_from = UINT64_MAX;
        if (!step()) return false;
        bench.rst = false;
        writes.clear();
        return true;
    }
    bool drain(uint64_t limit) {
        for (uint64_t i = 0; i < limit && bench.dbg.busy(); ++i) {
            if (!step()) return false;
        }
        return !bench.dbg.busy() || bench.fail("bring-up access did not complete");
    }
    // Every granted write that was not blocked is in RAM; blocked ones left no trace.
    bool check_ram() {
        for (const auto& word : landed) {
            if (bench.mem.read_word(word.first) != word.second) return bench.fail("a core write that was not blocked is missing");
        }
        return bench.check_shadow();
    }
    bool read_protect(uint32_t& value) {
        dbg(reg_addr(bench.params, kRegProtect), 0, 0, [&value](uint32_t rdata, int) { value = rdata; });
        return drain(20);
    }
};

bool boot_done_arming() {
    ArmTest test;
    Bench& bench = test.bench;
    const uint32_t top = bench.params.protect_top;
    if (!test.reset(false) || !test.settle(4)) return false;
    char text[160];
    auto expect = [&](bool condition, const char* what) { return condition || bench.fail(what); };

    // Phase 1: boot_done rises before edge e and stays high. Core writes to protected
    // words in cycles e-2 .. e+5: those of cycles up to e+2 land, from e+3 on they are
    // blocked. A PROTECT read accepted in e+1 is served in e+2, before arming.
    const uint64_t e1 = bench.cycle + 4;
    uint32_t protect_early = 0xFFFFFFFFu;
    uint32_t protect_late = 0;
    if (!test.run_to(e1 - 2)) return false;
    for (uint32_t word = 1; word <= 8; ++word) test.core_write(word);
    if (!test.run_to(e1)) return false;
    bench.boot_done = true;
    test.armed_from = e1 + 3;
    if (!test.run_to(e1 + 1)) return false;
    test.dbg(reg_addr(bench.params, kRegProtect), 0, 0, [&](uint32_t rdata, int) { protect_early = rdata; });
    if (!test.run_to(e1 + 8) || !test.check_ram()) return false;
    for (uint32_t i = 0; i < 8; ++i) {
        const uint64_t first = e1 - 2 + i;
        if (test.writes.size() != 8 || test.writes[i].first != first || !test.writes[i].granted) {
            return bench.fail("the core writes were not presented and granted one per cycle");
        }
    }
    if (!expect((protect_early >> 31) == 0, "PROTECT read served in cycle e+2 shows protection armed")) return false;
    if (top) {
        if (!expect(bench.out.fault && bench.out.fault_code == kFaultProtected, "no PROTECTED fault after the first blocked write")) return false;
        uint32_t fault_addr = 0;
        bench.dbg.queue.push_back(dbg_access(reg_addr(bench.params, kRegFaultAddr), 0, 0, [&](uint32_t rdata, int) { fault_addr = rdata; }));
        if (!test.drain(50)) return false;
        std::snprintf(text, sizeof text, "FAULT_ADDR %u, expected word 6, the write of cycle e+3", fault_addr);
        if (!expect(fault_addr == 6, text)) return false;
    } else if (!check_no_fault(bench)) {
        return false;
    }

    // Phase 1b: boot_done falls; protection stays armed. The last protected word and the
    // first free one bound the region; a bring-up write below PROTECT_TOP is refused.
    bench.boot_done = false;
    if (!test.settle(500)) return false;
    if (top) {
        test.core_write(top - 1);
        if (top < ram_words(bench.params)) test.core_write(top);
        int resp = -1;
        const uint32_t word0 = bench.mem.read_word(0);
        test.dbg(0, 0xF, ~word0, [&](uint32_t, int rresp) { resp = rresp; });
        if (!test.settle(10)) return false;
        if (!expect(resp == kRespBlocked, "bring-up protected write after boot_done fell was not BLOCKED")) return false;
        if (!expect(bench.mem.read_word(0) == word0, "blocked bring-up write reached RAM")) return false;
    }
    if (!test.read_protect(protect_late) || !test.check_ram()) return false;
    if (!expect((protect_late >> 31) == 1, "protection not armed 500 cycles after boot_done fell")) return false;

    // Phase 2: reset disarms. A one-cycle boot_done pulse arms again, and a PROTECT read
    // accepted in e+2 is served in e+3, the first armed cycle.
    if (!test.reset(false) || !test.settle(3)) return false;
    uint32_t protect_after_reset = 0xFFFFFFFFu;
    if (!test.read_protect(protect_after_reset)) return false;
    if (!expect((protect_after_reset >> 31) == 0, "protection still armed after reset")) return false;
    test.core_write(1);
    if (!test.settle(3) || !test.check_ram() || !check_no_fault(bench)) return false;
    const uint64_t e2 = bench.cycle + 2;
    if (!test.run_to(e2)) return false;
    bench.boot_done = true;
    test.armed_from = e2 + 3;
    if (!test.settle(1)) return false;
    bench.boot_done = false;
    uint32_t protect_pulse = 0;
    if (!test.run_to(e2 + 2)) return false;
    test.dbg(reg_addr(bench.params, kRegProtect), 0, 0, [&](uint32_t rdata, int) { protect_pulse = rdata; });
    if (!test.settle(10)) return false;
    if (!expect((protect_pulse >> 31) == 1, "PROTECT read served in cycle e+3 of a one-cycle pulse not armed")) return false;

    // Phase 3: the bring-up's check uses the protection state of its accept cycle: a
    // protected write accepted in e+2 is performed. The core's write first presented in
    // e+3 waits one cycle behind it and is still blocked (its check is from its first cycle).
    if (!test.reset(false) || !test.settle(3)) return false;
    const uint64_t e3 = bench.cycle + 2;
    if (!test.run_to(e3)) return false;
    bench.boot_done = true;
    test.armed_from = e3 + 3;
    if (!test.run_to(e3 + 2)) return false;
    int resp_before = -1;
    const uint32_t dbg_word = top ? top / 2 : 20;
    test.dbg(dbg_word, 0xF, 0x0B00DA7Au, [&](uint32_t, int rresp) { resp_before = rresp; });
    test.core_write(5);
    if (!test.run_to(e3 + 3)) return false;
    test.core_write(6);
    if (!test.settle(10) || !test.check_ram()) return false;
    if (!expect(resp_before == kRespOkay, "bring-up protected write accepted in e+2 not answered OKAY")) return false;
    if (!expect(bench.mem.read_word(dbg_word) == 0x0B00DA7Au, "bring-up write accepted before arming is missing")) return false;
    const ArmTest::CoreWrite& late = test.writes.back();
    if (!expect(late.word == 6 && late.first == e3 + 3 && late.granted, "core write of cycle e+3 not presented or granted")) return false;

    // Phase 4: boot_done high through reset: the synchronizer is reset with the rest, so
    // the first edge after reset is edge e. Core writes in e+2 (lands) and e+3 (blocked);
    // a bring-up protected write accepted in e+3 is BLOCKED, and the core's fault, raised
    // in e+3, is the first fault.
    if (!test.reset(true)) return false;
    const uint64_t e4 = bench.cycle;
    test.armed_from = e4 + 3;
    if (!test.run_to(e4 + 2)) return false;
    test.core_write(2);
    if (!test.run_to(e4 + 3)) return false;
    test.core_write(3);
    int resp_after = -1;
    test.dbg(dbg_word + 1, 0xF, 0xDEAD0001u, [&](uint32_t, int rresp) { resp_after = rresp; });
    if (!test.settle(10) || !test.check_ram()) return false;
    const bool dbg_protected = dbg_word + 1 < top;
    if (!expect(resp_after == (dbg_protected ? kRespBlocked : kRespOkay), "bring-up write accepted in e+3 has the wrong response")) return false;
    if (top) {
        uint32_t info = 0;
        uint32_t fault_addr = 0;
        bench.dbg.queue.push_back(dbg_access(reg_addr(bench.params, kRegFaultInfo), 0, 0, [&](uint32_t rdata, int) { info = rdata; }));
        bench.dbg.queue.push_back(dbg_access(reg_addr(bench.params, kRegFaultAddr), 0, 0, [&](uint32_t rdata, int) { fault_addr = rdata; }));
        if (!test.drain(50)) return false;
        std::snprintf(text, sizeof text, "FAULT_INFO 0x%x FAULT_ADDR %u, expected PROTECTED by the core at word 3", info, fault_addr);
        if (!expect((info & 7) == kFaultProtected && ((info >> 3) & 1) == 0 && fault_addr == 3, text)) return false;
    } else if (!check_no_fault(bench)) {
        return false;
    }
    std::printf("  PROTECT_TOP %u: arming in cycle e+3 checked for a held level, a one-cycle pulse and a level held through reset\n", top);
    return test.check_ram();
}

// ---------------------------------------------------------------------------
// Fault record and trace read-out while the core runs.

enum class Master { kCore, kDbg };

// Issues one faulting access of the given code from the given master.
bool inject_fault(Bench& bench, Gcd& gcd, int code, Master master, uint32_t& fault_addr) {
    const uint32_t periph = (5u << (bench.params.addr_w - 3)) | 17;
    if (master == Master::kCore) {
        DirectedAccess rogue;
        switch (code) {
        case kFaultIllegalBe: rogue.req = {true, kSpareWord + 8, 0x6, 0xFFFFFFFFu}; break;
        case kFaultAlias: rogue.req = {true, (1u << ram_words_w(bench.params)) | kSpareWord, 0, 0}; break;
        case kFaultProtected: rogue.req = {true, 2, 0xF, 0xFFFFFFFFu}; break;
        case kFaultProtocol:
            rogue.req = {true, periph, 0xF, 0x1};
            rogue.break_after = 2;
            rogue.how = HoldBreak::kAddress;
            rogue.new_addr = periph + 1;
            bench.mem.periph_timing.scripted = {4, 0};
            break;
        case kFaultTimeout:
            rogue.req = {true, periph, 0, 0};
            bench.mem.stuck_words.insert(periph);
            break;
        }
        fault_addr = code == kFaultProtocol ? rogue.new_addr : rogue.req.addr;
        gcd.core->inject.queue.push_back(rogue);
    } else {
        DbgAccess access;
        switch (code) {
        case kFaultIllegalBe: access = dbg_access(kDbgWordLo, 0x9, 0); break;
        case kFaultAlias: access = dbg_access((3u << ram_words_w(bench.params)) | kDbgWordLo, 0, 0); break;
        case kFaultProtected: access = dbg_access(3, 0xF, 0); break;
        case kFaultTimeout:
            access = dbg_access(kDbgWordLo + 2, 0, 0);
            bench.mem.stuck_words.insert(kDbgWordLo + 2);
            break;
        }
        fault_addr = access.addr;
        bench.dbg.queue.push_back(access);
    }
    return true;
}

struct Readout {
    std::vector<uint32_t> trace;
    uint32_t info = 0;
    uint32_t addr = 0;
    uint32_t status = 0;
    uint32_t count = 0;
    uint32_t ctrl = 0;
    uint32_t time = 0;
};

void queue_readout(Bench& bench, Readout& readout) {
    readout.trace.assign(4 * bench.params.trace_depth, 0);
    auto read = [&](uint32_t offset, uint32_t* into) {
        bench.dbg.queue.push_back(dbg_access(reg_addr(bench.params, offset), 0, 0,
                                             [into](uint32_t rdata, int) { *into = rdata; }));
    };
    read(kRegFaultStatus, &readout.status);
    read(kRegFaultInfo, &readout.info);
    read(kRegFaultAddr, &readout.addr);
    read(kRegFaultTime, &readout.time);
    read(kRegFaultCount, &readout.count);
    read(kRegTraceCtrl, &readout.ctrl);
    for (uint32_t i = 0; i < readout.trace.size(); ++i) read(kRegTraceBase + i, &readout.trace[i]);
}

// memory_fault: the fault is a memory-port transaction (its record is the newest entry);
// otherwise a refused bring-up request, which freezes the trace too (specification, Trace)
// after the memory-port records up to and including its cycle.
bool check_readout(Bench& bench, const Readout& readout, int code, Master master, uint32_t fault_addr,
                   bool memory_fault, bool timed_out) {
    char text[160];
    const uint32_t owner = master == Master::kDbg ? 1 : 0;
    if ((readout.info & 7) != uint32_t(code) || ((readout.info >> 3) & 1) != owner) {
        std::snprintf(text, sizeof text, "FAULT_INFO 0x%08x, expected code %d owner %u", readout.info, code, owner);
        return bench.fail(text);
    }
    if (readout.addr != (fault_addr & addr_mask(bench.params))) {
        std::snprintf(text, sizeof text, "FAULT_ADDR 0x%08x, expected 0x%08x", readout.addr, fault_addr);
        return bench.fail(text);
    }
    if ((readout.status & 1) == 0 || ((readout.status >> code) & 1) == 0) return bench.fail("FAULT_STATUS misses the fault");
    if ((readout.count & 0xFFFF) == 0) return bench.fail("FAULT_COUNT is zero after a fault");
    const uint32_t count = (readout.ctrl >> 8) & 0xFF;
    const bool frozen = readout.ctrl & 1;
    if (!frozen) return bench.fail(memory_fault ? "trace not frozen" : "trace not frozen by a refused request");
    if (count == 0) return bench.fail("frozen trace is empty");
    const uint32_t* newest = &readout.trace[4 * (count - 1)];
    if (!memory_fault) {
        // No entry of the bring-up (no bring-up memory access precedes the fault here).
        // The core requests every cycle with at most 1 wait state, so a core record
        // completes in the fault's cycle or the one before, and nothing after it.
        for (uint32_t i = 0; i < count; ++i) {
            if ((readout.trace[4 * i] >> 31) & 1) return bench.fail("a refused bring-up request is in the trace");
        }
        const uint32_t age = (readout.time - (newest[2] >> 16)) & 0xFFFF;
        if (age > 1) {
            std::snprintf(text, sizeof text, "newest entry at timestamp 0x%04x, refused fault at cycle 0x%08x",
                          newest[2] >> 16, readout.time);
            return bench.fail(text);
        }
    }
    if (memory_fault) {
        if (((newest[2] >> 4) & 7) != uint32_t(code) || ((newest[0] >> 31) & 1) != owner ||
            (newest[0] & 0x3FFFFFFF) != (fault_addr & addr_mask(bench.params))) {
            std::snprintf(text, sizeof text, "newest trace entry %08x %08x %08x does not hold the fault",
                          newest[0], newest[1], newest[2]);
            return bench.fail(text);
        }
        if (((newest[0] >> 30) & 1) != (timed_out ? 1u : 0u)) return bench.fail("timed-out flag of the newest entry");
        if (timed_out && ((newest[2] >> 7) & 0x1FF) != uint32_t(bench.params.timeout)) {
            return bench.fail("wait field of the aborted entry is not TIMEOUT");
        }
    }
    for (uint32_t i = 0; i < readout.trace.size() / 4; ++i) {
        if (readout.trace[4 * i + 3] != 0) return bench.fail("trace word 3 is not zero");
        if (i >= count && (readout.trace[4 * i] | readout.trace[4 * i + 1] | readout.trace[4 * i + 2])) {
            return bench.fail("trace entry beyond the count is not zero");
        }
    }
    return true;
}

bool fault_readout(const char* name, int code, Master master, bool second_fault) {
    Bench bench(name, 40 + code);
    Gcd gcd;
    if (!setup_gcd(bench, gcd)) return false;
    bench.mem.ram_timing.mode = GrantMode::kRandom;
    bench.mem.ram_timing.latency_hi = 1;
    if (!reset_for(bench, 2)) return false;
    bench.boot_done = true;
    if (!bench.run(3000) || !check_no_fault(bench)) return false;
    uint32_t fault_addr = 0;
    inject_fault(bench, gcd, code, master, fault_addr);
    if (!wait_fault(bench, code)) return false;
    const bool memory_fault = master == Master::kCore || code == kFaultTimeout;
    // Every reported fault freezes the trace, a refused bring-up request's too
    // (specification, Trace).
    if (!bench.out.trace_frozen) {
        return bench.fail(memory_fault ? "trace_frozen low after a memory-port fault"
                                       : "trace_frozen low after a refused bring-up request");
    }
    Readout readout;
    queue_readout(bench, readout);
    if (!drain_dbg(bench, 100000)) return false;
    if (!check_readout(bench, readout, code, master, fault_addr, memory_fault, code == kFaultTimeout)) return false;
    std::printf("  fault %d read out: FAULT_INFO 0x%08x, %u trace entries\n", code, readout.info,
                (readout.ctrl >> 8) & 0xFF);
    if (second_fault) {
        // Re-arm the trace, clear the fault, and catch a different one.
        bench.dbg.queue.push_back(dbg_access(reg_addr(bench.params, kRegTraceCtrl), 0xF, 1));
        bench.dbg.queue.push_back(dbg_access(reg_addr(bench.params, kRegFaultStatus), 0xF, 1));
        if (!drain_dbg(bench) || !bench.run(3)) return false;
        if (bench.out.fault || bench.out.trace_frozen) return bench.fail("re-arm and clear did not take effect");
        inject_fault(bench, gcd, kFaultAlias, Master::kCore, fault_addr);
        if (!wait_fault(bench, kFaultAlias)) return false;
        Readout again;
        queue_readout(bench, again);
        if (!drain_dbg(bench, 100000)) return false;
        if (!check_readout(bench, again, kFaultAlias, Master::kCore, fault_addr, true, false)) return false;
    }
    bench.mem.stuck_words.clear();
    if (!bench.run_until(2000000, [&] { return gcd_finished(bench); })) return false;
    if (!bench.run(5)) return false;
    return check_gcd(bench, gcd) && bench.check_shadow();
}

// A core hold break (address change) in the abort cycle, the memory granting in that
// cycle: the new request is completed by the abort, nothing reaches memory, the data
// phase returns zero, and its record carries PROTOCOL with the timed-out flag
// (specification, Watchdog and abort).
bool hold_break_abort(const char* name, bool write) {
    Bench bench(name, write ? 13 : 12);
    auto* core = new DirectedCore();
    bench.core.reset(core);
    if (!reset_for(bench, 2) || !bench.run(3)) return false;
    const uint32_t word = spare_word(bench.params) + 4;
    const uint32_t other = word + 1;
    const uint32_t old_word = ram_at(bench, word << 2);
    const uint32_t old_other = ram_at(bench, other << 2);
    const uint32_t timeout = bench.params.timeout;
    auto script = std::make_shared<GrantScript>();
    script->watch_addr = word;
    script->grant_at = timeout;
    script->bench = &bench;
    bench.grant_hook = [script](const KgOutputs& first) { return (*script)(first); };
    DirectedAccess held;
    held.req = {true, word, uint8_t(write ? 0xF : 0x0), 0xDEADBEEFu};
    held.break_after = int(timeout) - 1;   // changed in the cycle after TIMEOUT paused ones
    held.how = HoldBreak::kAddress;
    held.new_addr = other;
    core->queue.push_back(held);
    DirectedAccess next;
    next.req = {true, word + 2, 0, 0};
    core->queue.push_back(next);
    uint64_t pause_run = 0;
    int aborts = 0;
    bool check_data_phase = false;
    for (uint64_t i = 0; i < timeout + 20; ++i) {
        const uint64_t accesses = bench.mem.accesses();
        if (!bench.step()) return false;
        if (check_data_phase) {
            check_data_phase = false;
            if (bench.out.core_rdata != 0) return bench.fail("s_core_rdata not zero after the abort");
        }
        if (bench.out.core_grant && !bench.out.mem_req) {
            ++aborts;
            check_data_phase = true;
            if (bench.in.core_addr != other) return bench.fail("the hold break was not presented in the abort cycle");
            if (!bench.in.mem_grant) return bench.fail("no grant in the abort cycle");
            if (pause_run != timeout) return bench.fail("s_core_pause was not high for exactly TIMEOUT cycles");
            if (bench.out.mem_we != 0) return bench.fail("m_mem_we not zero in the abort cycle");
            if (bench.mem.accesses() != accesses) return bench.fail("an access reached memory in the abort cycle");
        }
        pause_run = bench.out.core_pause ? pause_run + 1 : 0;
    }
    if (aborts != 1) return bench.fail("the changed request was not completed by one abort");
    if (!core->empty()) return bench.fail("core accesses after the abort did not complete");
    if (ram_at(bench, word << 2) != old_word || ram_at(bench, other << 2) != old_other) {
        return bench.fail("a write of the aborted or the changed request reached memory");
    }
    if (!bench.out.fault || bench.out.fault_code != kFaultProtocol) return bench.fail("fault code is not PROTOCOL");
    if (!bench.out.trace_frozen) return bench.fail("trace not frozen by the PROTOCOL record");
    Readout readout;
    queue_readout(bench, readout);
    if (!drain_dbg(bench, 100000)) return false;
    if (!check_readout(bench, readout, kFaultProtocol, Master::kCore, other, true, true)) return false;
    const uint32_t* newest = &readout.trace[4 * (((readout.ctrl >> 8) & 0xFF) - 1)];
    if (((readout.info >> 4) & 0xF) != (write ? 0xFu : 0x0u) || (newest[2] & 0xF) != (write ? 0xFu : 0x0u)) {
        return bench.fail("enables of the changed request not in FAULT_INFO and the record");
    }
    if (!bench.check_shadow()) return false;
    return check_aborts(bench.figures, bench.params.timeout, name, 1);
}

// A paused store whose write data changes mid-pause (specification, Hold rule and
// once-per-request): the changed request goes out with enables zero in that cycle, keeps
// PROTOCOL while it is paused in turn, and neither data ever reaches the bank; a paused
// read whose data changes raises nothing.
bool hold_data_change(const char* name, uint8_t we) {
    Bench bench(name, 20 + we);
    auto* core = new DirectedCore();
    bench.core.reset(core);
    if (!reset_for(bench, 2)) return false;
    // The first request waits 4 cycles; the changed one (a new request to the memory) 2.
    bench.mem.ram_timing.scripted = {4, 2};
    const uint32_t word = spare_word(bench.params) + 8 + we;
    const uint32_t old_word = ram_at(bench, word << 2);
    const uint32_t old_data = ~old_word;
    const uint32_t new_data = old_word ^ 0x5A5AA5A5u;
    DirectedAccess store;
    store.req = {true, word, we, old_data};
    store.break_after = 2;
    store.how = HoldBreak::kData;
    store.new_wdata = new_data;
    core->queue.push_back(store);
    int changed_cycles = 0;
    bool granted = false;
    if (!bench.run_until(200, [&] {
            if (bench.in.core_req && bench.in.core_wdata == new_data && !granted) {
                ++changed_cycles;
                if (!bench.out.mem_req || bench.out.mem_addr != word || bench.out.mem_wdata != new_data) {
                    bench.fail("changed request not forwarded as presented");
                } else if (we != 0 && bench.out.mem_we != 0) {
                    bench.fail("changed store forwarded with enables on the memory port");
                } else if (we == 0 && bench.out.mem_we != 0) {
                    bench.fail("read forwarded with enables");
                }
                granted = bench.out.core_grant;
            }
            return core->empty();
        })) return false;
    if (bench.failed()) return false;
    if (changed_cycles < 2 || !granted) return bench.fail("the changed request was not paused, then granted");
    if (!bench.run(3)) return false;
    if (we == 0) {
        if (!check_no_fault(bench)) return false;
        std::printf("  paused read: data changed, %d cycles to its grant, no fault\n", changed_cycles);
        return bench.check_shadow();
    }
    if (!wait_fault(bench, kFaultProtocol)) return false;
    if (ram_at(bench, word << 2) != old_word) return bench.fail("a store's data reached the bank after a hold break");
    Readout readout;
    queue_readout(bench, readout);
    if (!drain_dbg(bench, 100000)) return false;
    if (!check_readout(bench, readout, kFaultProtocol, Master::kCore, word, true, false)) return false;
    const uint32_t* newest = &readout.trace[4 * (((readout.ctrl >> 8) & 0xFF) - 1)];
    if (newest[1] != new_data || (newest[2] & 0xF) != we || ((readout.info >> 4) & 0xF) != we) {
        return bench.fail("the record does not hold the changed store (its data and enables)");
    }
    if ((readout.count & 0xFFFF) != 1) return bench.fail("the data hold break was charged more than once");
    std::printf("  store enables 0x%x: data changed mid-pause, %d cycles to its grant, one PROTOCOL record\n", we,
                changed_cycles);
    return bench.check_shadow();
}

// A paused request whose write data changes in the abort cycle (cycles_before 0) or one
// cycle before it (1), the memory granting in the abort cycle: for a store, the changed
// request is completed by the abort with PROTOCOL and the timed-out flag and nothing reaches
// memory; for a read the data is not compared and the abort records TIMEOUT.
bool hold_data_abort(const char* name, bool write, int cycles_before) {
    Bench bench(name, 30 + (write ? 2 : 0) + cycles_before);
    auto* core = new DirectedCore();
    bench.core.reset(core);
    if (!reset_for(bench, 2) || !bench.run(3)) return false;
    const uint32_t word = spare_word(bench.params) + 5;
    const uint32_t old_word = ram_at(bench, word << 2);
    const uint32_t new_data = old_word ^ 0xFFFF0000u;
    const uint32_t timeout = bench.params.timeout;
    auto script = std::make_shared<GrantScript>();
    script->watch_addr = word;
    script->grant_at = timeout;
    script->bench = &bench;
    bench.grant_hook = [script](const KgOutputs& first) { return (*script)(first); };
    DirectedAccess held;
    held.req = {true, word, uint8_t(write ? 0xF : 0x0), ~old_word};
    held.break_after = int(timeout) - 1 - cycles_before;
    held.how = HoldBreak::kData;
    held.new_wdata = new_data;
    core->queue.push_back(held);
    DirectedAccess next;
    next.req = {true, word + 2, 0, 0};
    core->queue.push_back(next);
    uint64_t pause_run = 0;
    int aborts = 0;
    bool check_data_phase = false;
    for (uint64_t i = 0; i < timeout + 20; ++i) {
        const uint64_t accesses = bench.mem.accesses();
        if (!bench.step()) return false;
        if (check_data_phase) {
            check_data_phase = false;
            if (bench.out.core_rdata != 0) return bench.fail("s_core_rdata not zero after the abort");
        }
        if (bench.in.core_req && bench.in.core_wdata == new_data && bench.out.mem_req && bench.out.mem_we != 0) {
            return bench.fail("changed store forwarded with enables on the memory port");
        }
        if (bench.out.core_grant && !bench.out.mem_req) {
            ++aborts;
            check_data_phase = true;
            if (bench.in.core_wdata != new_data) return bench.fail("the data change was not presented by the abort cycle");
            if (!bench.in.mem_grant) return bench.fail("no grant in the abort cycle");
            if (pause_run != timeout) return bench.fail("s_core_pause was not high for exactly TIMEOUT cycles");
            if (bench.out.mem_we != 0) return bench.fail("m_mem_we not zero in the abort cycle");
            if (bench.mem.accesses() != accesses) return bench.fail("an access reached memory in the abort cycle");
        }
        pause_run = bench.out.core_pause ? pause_run + 1 : 0;
    }
    if (aborts != 1) return bench.fail("the paused request was not completed by one abort");
    if (!core->empty()) return bench.fail("core accesses after the abort did not complete");
    if (ram_at(bench, word << 2) != old_word) return bench.fail("a write of the aborted request reached memory");
    const int code = write ? kFaultProtocol : kFaultTimeout;
    if (!bench.out.fault || bench.out.fault_code != code) {
        return bench.fail(write ? "fault code is not PROTOCOL" : "fault code is not TIMEOUT");
    }
    Readout readout;
    queue_readout(bench, readout);
    if (!drain_dbg(bench, 100000)) return false;
    if (!check_readout(bench, readout, code, Master::kCore, word, true, true)) return false;
    const uint32_t* newest = &readout.trace[4 * (((readout.ctrl >> 8) & 0xFF) - 1)];
    if (newest[1] != new_data) return bench.fail("the aborted record does not hold the changed data");
    if ((readout.count & 0xFFFF) != 1) return bench.fail("the aborted request was charged more than once");
    if (!bench.check_shadow()) return false;
    return check_aborts(bench.figures, bench.params.timeout, name, 1);
}

bool masked_codes() {
    Bench bench("masked_codes", 50);
    Gcd gcd;
    if (!setup_gcd(bench, gcd)) return false;
    if (!reset_for(bench, 2)) return false;
    const uint32_t mask = kFaultMaskReset & ~(1u << kFaultIllegalBe) & ~(1u << kFaultProtocol);
    bench.dbg.queue.push_back(dbg_access(reg_addr(bench.params, kRegFaultMask), 0xF, mask));
    if (!drain_dbg(bench) || !bench.run(500)) return false;
    const uint32_t before = ram_at(bench, (kSpareWord + 8) << 2);
    uint32_t fault_addr = 0;
    inject_fault(bench, gcd, kFaultIllegalBe, Master::kCore, fault_addr);
    inject_fault(bench, gcd, kFaultIllegalBe, Master::kDbg, fault_addr);
    inject_fault(bench, gcd, kFaultProtocol, Master::kCore, fault_addr);
    if (!drain_dbg(bench) || !bench.run(400)) return false;
    if (bench.out.fault || bench.out.trace_frozen) return bench.fail("a masked code was reported or froze the trace");
    if (ram_at(bench, (kSpareWord + 8) << 2) != before) return bench.fail("a masked illegal store reached memory");
    uint32_t status = 0xFFFFFFFFu;
    bench.dbg.queue.push_back(dbg_access(reg_addr(bench.params, kRegFaultStatus), 0, 0,
                                         [&](uint32_t rdata, int) { status = rdata; }));
    if (!drain_dbg(bench)) return false;
    if (status != 0) return bench.fail("FAULT_STATUS shows a masked code");
    inject_fault(bench, gcd, kFaultAlias, Master::kCore, fault_addr);
    if (!wait_fault(bench, kFaultAlias)) return false;
    if (!bench.run_until(2000000, [&] { return gcd_finished(bench); }) || !bench.run(5)) return false;
    return check_gcd(bench, gcd) && bench.check_shadow();
}

bool gcd_trace_readout() {
    Bench bench("gcd_trace_readout", 51);
    Gcd gcd;
    if (!setup_gcd(bench, gcd)) return false;
    bench.mem.ram_timing.mode = GrantMode::kRandom;
    bench.mem.ram_timing.latency_hi = 2;
    if (!reset_for(bench, 2)) return false;
    uint32_t next = 0;
    uint64_t reads = 0;
    const uint32_t words = 4 * bench.params.trace_depth;
    bench.dbg.source = [&](DbgAccess& access) {
        access = DbgAccess();
        access.addr = reg_addr(bench.params, next < words ? kRegTraceBase + next : kRegTraceCtrl);
        next = next < words ? next + 1 : 0;
        ++reads;
        return true;
    };
    if (!bench.run_until(2000000, [&] { return gcd_finished(bench) || bench.out.fault; })) return false;
    bench.dbg.source = nullptr;
    if (!drain_dbg(bench) || !bench.run(5)) return false;
    std::printf("  %llu trace-window reads during the routine\n", (unsigned long long)reads);
    return check_no_fault(bench) && check_gcd(bench, gcd) && bench.check_shadow();
}

// ---------------------------------------------------------------------------
// Idle after reset from random initial state, and the identity registers.

bool idle_after_reset() {
    int worst = 0;
    int seeds_run = 0;
    // Outputs of the cycle before the first edge, to see that the state was random.
    std::set<std::string> pre_reset_states;
    for (uint64_t seed = 1000; seed < 1100; ++seed) {
        Bench bench("idle_after_reset", seed, true);
        Rng rng(seed);
        auto* core = new RandomCore(bench.params, RandomCoreConfig(), seed);
        bench.core.reset(core);
        bench.mem.garbage_grant = true;
        const int reset_cycles = int(rng.range(1, 4));
        bench.dbg.source = random_dbg_source(bench.params, seed);
        int first_idle = -1;
        for (int k = 0; k <= 8; ++k) {
            bench.rst = k < reset_cycles;
            if (k == reset_cycles) {
                bench.core.reset(new IdleCore());
                bench.dbg.source = nullptr;
                bench.dbg.on_reset();
            }
            const bool model_idle = bench.model.idle();
            if (!bench.step()) return false;
            if (k == 0) {
                char state[96];
                std::snprintf(state, sizeof state, "%d%d%d%d%u %08x %08x", bench.out.fault, bench.out.trace_frozen,
                              bench.out.dbg_grant, bench.out.dbg_rvalid, bench.out.fault_code,
                              bench.out.dbg_rdata, bench.out.core_rdata);
                pre_reset_states.insert(state);
            }
            // k counts cycles after the first edge at which rst was sampled high. The
            // bring-up grant shows an empty slot only outside reset: while rst is high it
            // is low (checked every cycle by the bench).
            const bool outputs_idle = (bench.out.dbg_grant || bench.in.rst) && !bench.out.dbg_rvalid && !bench.out.fault &&
                                      bench.out.fault_code == 0 && !bench.out.trace_frozen &&
                                      (bench.in.core_req || !bench.out.mem_req);
            if (k >= 1 && first_idle < 0 && model_idle && outputs_idle) first_idle = k;
        }
        if (first_idle < 0) return bench.fail("not idle within 8 cycles of reset");
        uint32_t ctrl = 0xFFFFFFFFu;
        uint32_t status = 0xFFFFFFFFu;
        bench.dbg.queue.push_back(dbg_access(reg_addr(bench.params, kRegTraceCtrl), 0, 0,
                                             [&](uint32_t rdata, int) { ctrl = rdata; }));
        bench.dbg.queue.push_back(dbg_access(reg_addr(bench.params, kRegFaultStatus), 0, 0,
                                             [&](uint32_t rdata, int) { status = rdata; }));
        if (!drain_dbg(bench, 50)) return false;
        if (ctrl != 0 || status != 0) return bench.fail("trace or fault state not empty after reset");
        worst = std::max(worst, first_idle);
        ++seeds_run;
    }
    figure("random initial states", seeds_run, "seeds", seeds_run >= 100);
#ifndef HARNESS_MODEL_ONLY
    figure("distinct output sets before the first edge", double(pre_reset_states.size()), "sets",
           pre_reset_states.size() > 1);
#endif
    figure("idle after the first reset edge, worst", worst, "cycles", worst <= 4);
    return true;
}

bool regs_identity() {
    Bench bench("regs_identity", 60);
    if (!reset_for(bench, 2)) return false;
    const KgParams& params = bench.params;
    struct Want {
        uint32_t offset;
        uint32_t value;
    };
    const Want wants[] = {
        {kRegId, kIdValue},
        {kRegConfig0, uint32_t(params.addr_w) | (uint32_t(params.ram_bytes_log2) << 8) |
                          (uint32_t(params.trace_depth) << 16)},
        {kRegConfig1, uint32_t(params.timeout)},
        {kRegProtect, params.protect_top},
        {kRegFaultMask, kFaultMaskReset},
        {kRegConfig2, kConfig2Value},
        {kRegTimeoutLimit, uint32_t(params.timeout)},
        {kRegTraceCfg, 0},
        {kRegWinCtrl, 0},
        {kRegWatchCtrl, 0},
        {kRegWatchStatus, 0},
    };
    int bad = 0;
    for (const Want& want : wants) {
        const Want copy = want;
        bench.dbg.queue.push_back(dbg_access(reg_addr(params, want.offset), 0, 0, [&bad, copy](uint32_t rdata, int rresp) {
            if (rdata != copy.value || rresp != kRespOkay) {
                std::printf("  register 0x%02x: 0x%08x resp %d, expected 0x%08x\n", copy.offset, rdata, rresp, copy.value);
                ++bad;
            }
        }));
    }
    if (!drain_dbg(bench)) return false;
    if (bad) return bench.fail("identity or configuration registers differ");
    return true;
}

// ---------------------------------------------------------------------------
// Cases that kill drawn RTL mutants missed by the cases above (tests/mutants/).

// A MAX_WAIT write in the cycle a record completes: the write acts first, then the record's
// wait ("Fault logger"), so the register ends with that record's wait even when it is below
// the longest wait seen before the clear.
bool max_wait_clear_with_record() {
    Bench bench("max_wait_clear_with_record", 70);
    auto* core = new DirectedCore();
    bench.core.reset(core);
    if (!reset_for(bench, 2) || !bench.run(3)) return false;
    const KgParams params = bench.params;
    const uint32_t first_word = spare_word(params);
    const uint32_t second_word = first_word + 1;
    const uint64_t first_wait = 6;
    // First access: granted after first_wait un-granted cycles, the longest wait so far.
    auto script = std::make_shared<GrantScript>();
    script->watch_addr = first_word;
    script->grant_at = first_wait;
    script->bench = &bench;
    // Second access: held until the register cycle of the MAX_WAIT write, then granted.
    auto release = std::make_shared<bool>(false);
    auto holding = std::make_shared<bool>(false);
    bench.grant_hook = [script, release, holding, second_word](const KgOutputs& first) {
        if (*holding && first.mem_req && first.mem_addr == second_word) return *release ? 1 : 0;
        return (*script)(first);
    };
    DirectedAccess access;
    access.req = {true, first_word, 0, 0};
    core->queue.push_back(access);
    if (!bench.run_until(first_wait + 20, [&] { return core->empty(); }) || !bench.run(3)) return false;
    uint32_t max_wait = 0xFFFFFFFFu;
    bench.dbg.queue.push_back(dbg_access(reg_addr(params, kRegMaxWait), 0, 0,
                                         [&](uint32_t rdata, int) { max_wait = rdata; }));
    if (!drain_dbg(bench)) return false;
    if (max_wait != first_wait) return bench.fail("MAX_WAIT does not hold the first access's wait");

    *holding = true;
    access.req = {true, second_word, 0, 0};
    core->queue.push_back(access);
    int64_t first_cycle = -1;
    int64_t grant_cycle = -1;
    bool write_queued = false;
    for (uint64_t i = 0; i < 40 && grant_cycle < 0; ++i) {
        if (!bench.step()) return false;
        const bool on_port = bench.out.mem_req && bench.out.mem_addr == second_word;
        if (on_port && first_cycle < 0) first_cycle = int64_t(bench.cycle);
        if (on_port && bench.out.core_grant) grant_cycle = int64_t(bench.cycle);
        if (on_port && !write_queued) {
            bench.dbg.queue.push_back(dbg_access(reg_addr(params, kRegMaxWait), 0xF, 0));
            write_queued = true;
        }
        // Accepted in this cycle: the register write acts in the next, with the grant.
        if (bench.in.dbg_req && bench.out.dbg_grant) *release = true;
    }
    if (grant_cycle < 0) return bench.fail("the held access was not granted in the register cycle of the write");
    const uint64_t second_wait = uint64_t(grant_cycle - first_cycle);
    if (second_wait < 1 || second_wait > first_wait) return bench.fail("the held access's wait is outside 1..first wait");
    *holding = false;
    if (!drain_dbg(bench)) return false;
    max_wait = 0xFFFFFFFFu;
    bench.dbg.queue.push_back(dbg_access(reg_addr(params, kRegMaxWait), 0, 0,
                                         [&](uint32_t rdata, int) { max_wait = rdata; }));
    if (!drain_dbg(bench)) return false;
    std::printf("  MAX_WAIT cleared in the completion cycle of a record with wait %llu (longest before %llu): reads %u\n",
                static_cast<unsigned long long>(second_wait), static_cast<unsigned long long>(first_wait), max_wait);
    if (max_wait != second_wait) return bench.fail("MAX_WAIT after a clear lost the wait of the record completing with it");
    return bench.check_shadow();
}

// ---------------------------------------------------------------------------
// Release 1.1: write-protect windows, watchpoints, trace filter and post-trigger count,
// run-time timeout limit, event counters. Expected values are the harness's own, from the
// specification's rules; the model is compared with every output in every cycle as before.

bool reg_write(Bench& bench, uint32_t offset, uint32_t value) {
    int resp = -1;
    bench.dbg.queue.push_back(dbg_access(reg_addr(bench.params, offset), 0xF, value,
                                         [&resp](uint32_t, int rresp) { resp = rresp; }));
    if (!drain_dbg(bench, 2000)) return false;
    if (resp != kRespOkay) return bench.fail("register write not answered OKAY");
    return true;
}

bool reg_read(Bench& bench, uint32_t offset, uint32_t& value) {
    int resp = -1;
    bench.dbg.queue.push_back(dbg_access(reg_addr(bench.params, offset), 0, 0, [&](uint32_t rdata, int rresp) {
        resp = rresp;
        value = rdata;
    }));
    if (!drain_dbg(bench, 2000)) return false;
    if (resp != kRespOkay) return bench.fail("register read not answered OKAY");
    return true;
}

bool expect_reg(Bench& bench, uint32_t offset, uint32_t want, const char* what) {
    uint32_t value = 0;
    if (!reg_read(bench, offset, value)) return false;
    if (value == want) return true;
    char text[160];
    std::snprintf(text, sizeof text, "%s: register 0x%02x reads 0x%08x, expected 0x%08x", what, offset, value, want);
    return bench.fail(text);
}

// One core access, held until granted; returns false on a bench failure.
bool core_access(Bench& bench, DirectedCore* core, uint32_t addr, uint8_t we, uint32_t wdata) {
    DirectedAccess access;
    access.req = {true, addr, we, wdata};
    core->queue.push_back(access);
    return bench.run_until(2000, [&] { return core->empty(); }) && bench.run(1);
}

// Core and bring-up writes at each point of interest; afterwards each word holds the new
// value exactly when the write was allowed by the harness's own window rule.
struct WriteProbe {
    uint32_t word;
    bool dbg;
    uint32_t value;
    bool allowed;
};

bool probe_writes(Bench& bench, DirectedCore* core, const std::vector<uint32_t>& words, bool dbg,
                  std::vector<WriteProbe>& probes) {
    for (uint32_t word : words) {
        const uint32_t value = 0x5EED0000u ^ (word * 2654435761u) ^ (dbg ? 0xFFu : 0u);
        const bool allowed = classify_code(bench.params, word, 0xF, bench.expect_armed(), bench.windows) == kFaultNone;
        if (dbg) {
            int resp = -1;
            bench.dbg.queue.push_back(dbg_access(word, 0xF, value, [&resp](uint32_t, int rresp) { resp = rresp; }));
            if (!drain_dbg(bench)) return false;
            if (resp != (allowed ? kRespOkay : kRespBlocked)) return bench.fail("bring-up write response against the window rule");
        } else if (!core_access(bench, core, word, 0xF, value)) {
            return false;
        }
        probes.push_back({word, dbg, value, allowed});
        // A read of the same word is never affected.
        if (!core_access(bench, core, word, 0x0, 0)) return false;
    }
    return true;
}

bool check_probes(Bench& bench, const std::vector<WriteProbe>& probes, const std::map<uint32_t, uint32_t>& before) {
    std::map<uint32_t, uint32_t> want = before;
    for (const WriteProbe& probe : probes) {
        if (probe.allowed) want[probe.word] = probe.value;
    }
    for (const auto& word : want) {
        if (bench.mem.read_word(word.first) != word.second) {
            char text[120];
            std::snprintf(text, sizeof text, "RAM word 0x%x is 0x%08x, expected 0x%08x by the window rule", word.first,
                          bench.mem.read_word(word.first), word.second);
            return bench.fail(text);
        }
    }
    return bench.check_shadow();
}

// Window bounds (base, limit-1, limit), overlapping windows, an empty window and the top
// word, core and bring-up writes.
bool win_bounds() {
    Bench bench("win_bounds", 101);
    auto* core = new DirectedCore();
    bench.core.reset(core);
    if (!reset_for(bench, 2)) return false;
    const uint32_t words = ram_words(bench.params);
    const uint32_t base0 = words / 4, limit0 = words / 4 + 16;
    const uint32_t base1 = words / 4 + 8, limit1 = words / 4 + 24;   // overlaps window 0
    std::vector<uint32_t> points = {base0 - 1, base0, base0 + 1, base1 - 1, base1, limit0 - 1, limit0,
                                    limit1 - 1, limit1, words - 1};
    std::map<uint32_t, uint32_t> before;
    for (uint32_t word : points) before[word] = bench.mem.read_word(word);
    std::vector<WriteProbe> probes;
    if (!reg_write(bench, kRegWinBase, base0) || !reg_write(bench, kRegWinLimit, limit0) ||
        !reg_write(bench, kRegWinBase + 3, base1) || !reg_write(bench, kRegWinLimit + 3, limit1)) return false;
    // Not enabled: all writes pass.
    if (!probe_writes(bench, core, {base0, base1}, false, probes)) return false;
    if (!reg_write(bench, kRegWinCtrl, 1) || !reg_write(bench, kRegWinCtrl + 3, 1)) return false;
    if (!probe_writes(bench, core, points, false, probes) || !probe_writes(bench, core, points, true, probes)) return false;
    // Window 0 alone; then window 1 empty (limit below base), then the top word only.
    if (!reg_write(bench, kRegWinCtrl + 3, 0)) return false;
    if (!probe_writes(bench, core, {base1, limit0 - 1, limit0, limit1 - 1}, false, probes)) return false;
    if (!reg_write(bench, kRegWinBase + 3, limit1) || !reg_write(bench, kRegWinLimit + 3, base1) ||
        !reg_write(bench, kRegWinCtrl + 3, 1)) return false;
    if (!probe_writes(bench, core, {base1, limit1 - 1, limit1}, true, probes)) return false;
    if (!reg_write(bench, kRegWinBase + 3, words - 1) || !reg_write(bench, kRegWinLimit + 3, words)) return false;
    if (!expect_reg(bench, kRegWinLimit + 3, words, "WIN1_LIMIT of the top word")) return false;
    if (!probe_writes(bench, core, {words - 2, words - 1}, false, probes)) return false;
    if (!probe_writes(bench, core, {words - 1}, true, probes)) return false;
    uint64_t blocked = 0;
    for (const WriteProbe& probe : probes) blocked += probe.allowed ? 0 : 1;
    if (blocked < 10 || blocked == probes.size()) return bench.fail("the probes did not mix blocked and allowed writes");
    if (!bench.out.fault || bench.out.fault_code != kFaultProtected) return bench.fail("no PROTECTED fault from a window");
    uint32_t info = 0, addr = 0;
    if (!reg_read(bench, kRegFaultInfo, info) || !reg_read(bench, kRegFaultAddr, addr)) return false;
    if ((info & 7) != kFaultProtected || ((info >> 3) & 1) != 0 || addr != base0) {
        return bench.fail("first fault is not the core's PROTECTED write at the window base");
    }
    std::printf("  %zu writes probed, %llu blocked by a window\n", probes.size(), (unsigned long long)blocked);
    return check_probes(bench, probes, before);
}

// Lock: registers read-only until reset; the locking write is performed in full.
bool win_lock() {
    Bench bench("win_lock", 102);
    auto* core = new DirectedCore();
    bench.core.reset(core);
    if (!reset_for(bench, 2)) return false;
    const uint32_t word = spare_word(bench.params);
    std::vector<WriteProbe> probes;
    std::map<uint32_t, uint32_t> before = {{word, bench.mem.read_word(word)}, {word + 1, bench.mem.read_word(word + 1)}};
    if (!reg_write(bench, kRegWinBase + 3, word) || !reg_write(bench, kRegWinLimit + 3, word + 1) ||
        !reg_write(bench, kRegWinCtrl + 3, 3)) return false;
    if (!expect_reg(bench, kRegWinCtrl + 3, 3, "WIN1_CTRL after the locking write")) return false;
    // Attempts to open the window: each ignored, answered OKAY.
    if (!reg_write(bench, kRegWinCtrl + 3, 0) || !reg_write(bench, kRegWinBase + 3, 0) ||
        !reg_write(bench, kRegWinLimit + 3, 0)) return false;
    if (!expect_reg(bench, kRegWinCtrl + 3, 3, "WIN1_CTRL locked") ||
        !expect_reg(bench, kRegWinBase + 3, word, "WIN1_BASE locked") ||
        !expect_reg(bench, kRegWinLimit + 3, word + 1, "WIN1_LIMIT locked")) return false;
    if (!probe_writes(bench, core, {word, word + 1}, false, probes) || !probe_writes(bench, core, {word}, true, probes)) return false;
    if (probes[0].allowed) return bench.fail("the harness's window view lost the lock");
    // Window 0 is not locked by it.
    if (!reg_write(bench, kRegWinCtrl, 1) || !reg_write(bench, kRegWinCtrl, 0)) return false;
    if (!expect_reg(bench, kRegWinCtrl, 0, "WIN0_CTRL is not locked")) return false;
    if (!check_probes(bench, probes, before)) return false;
    // Reset clears the lock and the window.
    if (!reset_for(bench, 2)) return false;
    if (!expect_reg(bench, kRegWinCtrl + 3, 0, "WIN1_CTRL after reset") ||
        !expect_reg(bench, kRegWinBase + 3, 0, "WIN1_BASE after reset")) return false;
    std::vector<WriteProbe> after;
    std::map<uint32_t, uint32_t> now = {{word, bench.mem.read_word(word)}};
    if (!probe_writes(bench, core, {word}, false, after)) return false;
    if (!after[0].allowed) return bench.fail("the harness's window view kept the lock over reset");
    if (!reg_write(bench, kRegWinCtrl + 3, 1) || !expect_reg(bench, kRegWinCtrl + 3, 1, "WIN1_CTRL writable after reset")) return false;
    return check_probes(bench, after, now);
}

// A window enabled (or disabled) while a core write is paused: the write keeps the check
// result of its first cycle.
bool win_change_paused(const char* name, bool enable_during) {
    Bench bench(name, enable_during ? 103 : 104);
    auto* core = new DirectedCore();
    bench.core.reset(core);
    if (!reset_for(bench, 2)) return false;
    const uint32_t word = spare_word(bench.params) + 2;
    const uint32_t old_value = bench.mem.read_word(word);
    if (!reg_write(bench, kRegWinBase, word) || !reg_write(bench, kRegWinLimit, word + 1)) return false;
    if (!enable_during && !reg_write(bench, kRegWinCtrl, 1)) return false;
    // The write waits 40 cycles; the window register write lands in the middle.
    bench.mem.ram_timing.scripted = {40};
    DirectedAccess write;
    write.req = {true, word, 0xF, ~old_value};
    core->queue.push_back(write);
    if (!bench.run(5)) return false;
    if (!bench.out.core_pause) return bench.fail("the core write is not paused");
    if (!reg_write(bench, kRegWinCtrl, enable_during ? 1 : 0)) return false;
    if (!bench.out.core_pause) return bench.fail("the core write was granted before the window change");
    if (!bench.run_until(100, [&] { return core->empty(); }) || !bench.run(3)) return false;
    const uint32_t want = enable_during ? ~old_value : old_value;
    if (bench.mem.read_word(word) != want) {
        return bench.fail(enable_during ? "a write first checked before the window was enabled did not land"
                                        : "a blocked write landed after its window was disabled");
    }
    if (enable_during) {
        if (bench.out.fault) return bench.fail("the paused write raised a fault");
        // The same write again is a new request: blocked now.
        if (!core_access(bench, core, word, 0xF, 0x12345678u)) return false;
        if (bench.mem.read_word(word) != want) return bench.fail("a new write into the enabled window landed");
    } else {
        // The same write again is a new request: the window is off, it lands.
        if (!core_access(bench, core, word, 0xF, 0x12345678u)) return false;
        if (bench.mem.read_word(word) != 0x12345678u) return bench.fail("a new write after the window was disabled is missing");
    }
    if (!bench.out.fault || bench.out.fault_code != kFaultProtected) return bench.fail("no PROTECTED fault");
    return bench.check_shadow();
}

// Windows with PROTECT_TOP armed: each protects on its own, a window needs no arming.
bool win_protect_top() {
    Bench bench("win_protect_top", 105);
    auto* core = new DirectedCore();
    bench.core.reset(core);
    if (!reset_for(bench, 2)) return false;
    const uint32_t top = bench.params.protect_top;
    std::vector<uint32_t> points = {0, top - 1, top, top + 3, top + 4, top + 7, top + 8};
    std::map<uint32_t, uint32_t> before;
    for (uint32_t word : points) before[word] = bench.mem.read_word(word);
    std::vector<WriteProbe> probes;
    if (!reg_write(bench, kRegWinBase, top + 4) || !reg_write(bench, kRegWinLimit, top + 8) ||
        !reg_write(bench, kRegWinCtrl, 1)) return false;
    // Before boot_done: the window protects, PROTECT_TOP does not yet.
    if (!probe_writes(bench, core, points, false, probes)) return false;
    bench.boot_done = true;
    if (!bench.run(5)) return false;
    if (!bench.expect_armed()) return bench.fail("protection not armed");
    if (!probe_writes(bench, core, points, false, probes) || !probe_writes(bench, core, points, true, probes)) return false;
    // A window over the PROTECT_TOP region changes nothing there; disabled, PROTECT_TOP stays.
    if (!reg_write(bench, kRegWinBase + 3, 0) || !reg_write(bench, kRegWinLimit + 3, top + 1) ||
        !reg_write(bench, kRegWinCtrl + 3, 1) || !reg_write(bench, kRegWinCtrl, 0)) return false;
    if (!probe_writes(bench, core, points, false, probes)) return false;
    if (!reg_write(bench, kRegWinCtrl + 3, 0)) return false;
    if (!probe_writes(bench, core, points, true, probes)) return false;
    return check_probes(bench, probes, before);
}

// ---------------------------------------------------------------------------
// Watchpoints.

struct WatchSetting {
    uint32_t ctrl = 0;
    uint32_t addr = 0;
    uint32_t amask = 0;
    uint32_t data = 0;
    uint32_t dmask = 0;
};

// The hit table of the specification (Watchpoints).
bool watch_hits(const KgParams& params, const WatchSetting& watch, const ObservedRecord& rec) {
    const bool write = rec.we != 0;
    if (!(watch.ctrl & kWatchEnable)) return false;
    if (!(write ? watch.ctrl & kWatchWrites : watch.ctrl & kWatchReads)) return false;
    if (!(rec.owner_dbg ? watch.ctrl & kWatchDbg : watch.ctrl & kWatchCore)) return false;
    if (((rec.addr ^ watch.addr) & watch.amask & addr_mask(params)) != 0) return false;
    return watch.dmask == 0 || (write && ((rec.wdata ^ watch.data) & watch.dmask) == 0);
}

struct WatchRun {
    Bench& bench;
    DirectedCore* core;
    WatchSetting watch[2];
    uint32_t status = 0;         // expected WATCH_STATUS
    uint64_t hit_records = 0;    // records with a hit
    uint64_t code_and_hit = 0;   // of those, with a check code
    std::vector<ObservedRecord> hits;
    explicit WatchRun(Bench& b) : bench(b), core(new DirectedCore()) {
        bench.core.reset(core);
        bench.on_record = [this](const ObservedRecord& rec) {
            bool any = false;
            for (int n = 0; n < 2; ++n) {
                if (watch_hits(bench.params, watch[n], rec)) {
                    status |= 1u << n;
                    any = true;
                }
            }
            if (any) {
                ++hit_records;
                if (rec.code != kFaultNone) ++code_and_hit;
                hits.push_back(rec);
            }
        };
    }
    bool program(int n, const WatchSetting& setting) {
        watch[n] = WatchSetting();   // off while it is rewritten, as the registers are
        const uint32_t base = kRegWatchCtrl + 5 * uint32_t(n);
        if (!reg_write(bench, base, 0) || !reg_write(bench, base + 1, setting.addr) ||
            !reg_write(bench, base + 2, setting.amask) || !reg_write(bench, base + 3, setting.data) ||
            !reg_write(bench, base + 4, setting.dmask) || !reg_write(bench, base, setting.ctrl)) return false;
        watch[n] = setting;
        return true;
    }
    bool check_status(const char* what) {
        if (!expect_reg(bench, kRegWatchStatus, status, what)) return false;
        status = 0;
        return reg_write(bench, kRegWatchStatus, 3);
    }
    // Core and bring-up, read and write, matching and other data and addresses; with
    // per_access, WATCH_STATUS is read (and cleared) after every access.
    bool traffic(uint32_t word, bool per_access = false) {
        const uint32_t datas[] = {0x0000A5A5u, 0xFFFFA5A5u, 0x12345678u};
        for (uint32_t addr : {word, word + 1, word ^ 0x10}) {
            for (uint32_t data : datas) {
                for (int kind = 0; kind < 4; ++kind) {
                    const uint8_t we = (kind & 1) ? 0x0 : (kind & 2 ? 0x3 : 0xF);
                    if (kind < 2) {
                        if (!core_access(bench, core, addr, we, data)) return false;
                    } else {
                        bench.dbg.queue.push_back(dbg_access(addr, we, data));
                        if (!drain_dbg(bench) || !bench.run(2)) return false;
                    }
                    if (per_access && !check_status("WATCH_STATUS after one access")) return false;
                }
            }
        }
        return bench.run(3);
    }
};

// Each kind and owner on each watchpoint, address mask, data value and mask; hits masked
// at reset (status only, no fault).
bool watch_kinds() {
    Bench bench("watch_kinds", 110);
    if (!reset_for(bench, 2)) return false;
    WatchRun run(bench);
    const uint32_t word = dbg_word_lo(bench.params) + 8;
    const uint32_t all = addr_mask(bench.params);
    if (!expect_reg(bench, kRegFaultMask, kFaultMaskReset, "FAULT_MASK at reset, WATCH clear")) return false;
    const uint32_t kinds[] = {kWatchReads, kWatchWrites, kWatchReads | kWatchWrites};
    const uint32_t owners[] = {kWatchCore, kWatchDbg, kWatchCore | kWatchDbg};
    int settings = 0;
    for (int n = 0; n < 2; ++n) {
        for (uint32_t kind : kinds) {
            for (uint32_t owner : owners) {
                WatchSetting setting;
                setting.ctrl = kWatchEnable | kind | owner;
                setting.addr = word;
                setting.amask = all;
                if (!run.program(n, setting) || !run.traffic(word, true)) return false;
                ++settings;
            }
        }
        // Address mask: low bits not compared, then AMASK zero (every address).
        WatchSetting masked;
        masked.ctrl = kWatchEnable | kWatchReads | kWatchWrites | kWatchCore | kWatchDbg;
        masked.addr = word;
        masked.amask = all & ~0xFu;
        if (!run.program(n, masked) || !run.traffic(word, true)) return false;
        masked.amask = 0;
        if (!run.program(n, masked) || !run.traffic(word, true)) return false;
        // Data value and mask: the low half compared.
        WatchSetting data = masked;
        data.amask = all;
        data.data = 0x0000A5A5u;
        data.dmask = 0x0000FFFFu;
        if (!run.program(n, data) || !run.traffic(word, true)) return false;
        data.dmask = 0xFFFFFFFFu;
        if (!run.program(n, data) || !run.traffic(word, true)) return false;
        // Disabled: no hit.
        data.ctrl &= ~kWatchEnable;
        if (!run.program(n, data) || !run.traffic(word, true)) return false;
        settings += 5;
    }
    if (bench.out.fault) return bench.fail("a watchpoint hit was reported with FAULT_MASK bit 6 clear");
    if (!expect_reg(bench, kRegFaultStatus, 0, "FAULT_STATUS after masked hits")) return false;
    std::printf("  %d settings, %llu records with a hit\n", settings, (unsigned long long)run.hit_records);
    if (run.hit_records < 50) return bench.fail("too few watchpoint hits");
    return bench.check_shadow();
}

// A reported hit: fault WATCH in the cycle after the record, the trace frozen with the hit
// as its newest entry (no record completes in that cycle); hits on both watchpoints in one
// record (one event); a hit on a record with a check code (its code first, WATCH next).
bool watch_report(const char* name, Master master) {
    Bench bench(name, master == Master::kCore ? 111 : 112);
    if (!reset_for(bench, 2)) return false;
    WatchRun run(bench);
    const uint32_t word = dbg_word_lo(bench.params) + 9;
    WatchSetting setting;
    setting.ctrl = kWatchEnable | kWatchWrites | (master == Master::kCore ? kWatchCore : kWatchDbg);
    setting.addr = word;
    setting.amask = addr_mask(bench.params);
    if (!run.program(0, setting) || !run.program(1, setting)) return false;
    if (!reg_write(bench, kRegFaultMask, kFaultMaskAll) ||
        !expect_reg(bench, kRegFaultMask, kFaultMaskAll, "FAULT_MASK with WATCH enabled")) return false;
    if (!expect_reg(bench, kRegWatchCtrl, setting.ctrl, "WATCH0_CTRL") ||
        !expect_reg(bench, kRegWatchAmask + 5, setting.amask, "WATCH1_AMASK")) return false;
    if (!core_access(bench, run.core, word + 1, 0xF, 1) || !core_access(bench, run.core, word, 0x0, 0)) return false;
    if (bench.out.fault) return bench.fail("a record without a hit raised a fault");
    if (master == Master::kCore) {
        if (!core_access(bench, run.core, word, 0xC, 0xBEEF0000u)) return false;
    } else {
        bench.dbg.queue.push_back(dbg_access(word, 0xC, 0xBEEF0000u));
        if (!drain_dbg(bench)) return false;
    }
    if (!bench.run(3)) return false;
    if (!bench.out.fault || bench.out.fault_code != kFaultWatch) return bench.fail("no WATCH fault from a reported hit");
    if (!bench.out.trace_frozen) return bench.fail("a reported hit did not freeze the trace");
    Readout readout;
    queue_readout(bench, readout);
    if (!drain_dbg(bench, 100000)) return false;
    // The fault record names WATCH; the entry is the record itself, its code field NONE.
    const uint32_t owner = master == Master::kDbg ? 1 : 0;
    if ((readout.info & 7) != kFaultWatch || ((readout.info >> 3) & 1) != owner || readout.addr != word) {
        return bench.fail("FAULT_INFO or FAULT_ADDR does not name the WATCH hit");
    }
    const uint32_t count = (readout.ctrl >> 8) & 0xFF;
    if (!(readout.ctrl & 1) || count == 0) return bench.fail("trace not frozen by the hit");
    const uint32_t* newest = &readout.trace[4 * (count - 1)];
    if (newest[0] != (word | (owner << 31)) || newest[1] != 0xBEEF0000u || (newest[2] & 0x7F) != 0xC) {
        return bench.fail("the newest trace entry is not the hit record");
    }
    if ((readout.count & 0xFFFF) != 1) return bench.fail("two watchpoints on one record gave more than one event");
    if (((readout.info >> 4) & 0xF) != 0xC) return bench.fail("FAULT_INFO enables of the hit");
    if (!run.check_status("WATCH_STATUS, both watchpoints")) return false;
    if (run.hits.empty() || run.hits.back().addr != word) return bench.fail("the harness did not see the hit record");
    // A hit on a record with a check code: two events, the check code first.
    if (!reg_write(bench, kRegTraceCtrl, 1) || !reg_write(bench, kRegFaultStatus, 0x7F) ||
        !reg_write(bench, kRegFaultCount, 0)) return false;
    if (!core_access(bench, run.core, word, 0x6, 0x1)) return false;   // ILLEGAL_BE write
    if (master == Master::kDbg) {
        // The bring-up-only watch ignores the core record: one event.
        if (!bench.run(3)) return false;
        return expect_reg(bench, kRegFaultCount, 1, "FAULT_COUNT, core record, bring-up watch") &&
               expect_reg(bench, kRegFaultStatus, 1u | (1u << kFaultIllegalBe), "FAULT_STATUS") && bench.check_shadow();
    }
    if (!bench.run(3)) return false;
    if (!bench.out.fault || bench.out.fault_code != kFaultIllegalBe) return bench.fail("first fault is not the check code");
    if (!expect_reg(bench, kRegFaultCount, 2, "FAULT_COUNT of a record with a check code and a hit") ||
        !expect_reg(bench, kRegFaultStatus, 1u | (1u << kFaultIllegalBe) | (1u << kFaultWatch), "FAULT_STATUS, both codes")) return false;
    if (run.code_and_hit != 1) return bench.fail("the harness did not see one hit with a check code");
    return run.check_status("WATCH_STATUS, hit with a check code") && bench.check_shadow();
}

// ---------------------------------------------------------------------------
// Trace capture filter and post-trigger count, against the harness's own trace: the
// state rules of the specification (Trace) applied to the records seen at the ports.

struct TraceShadow {
    const KgParams& params;
    uint32_t filter = 0;
    uint32_t post = 0;
    uint32_t mask = kFaultMaskReset;
    WatchSetting watch[2];
    enum State { kArmed, kPost, kFrozen } state = kArmed;
    uint32_t left = 0;
    std::deque<ObservedRecord> entries;
    uint64_t reported = 0;     // reported fault events
    // A watch hit is registered: its WATCH event acts at the edge ending the cycle after
    // its record, after that cycle's record, if any (Watchpoints).
    bool hit_pending = false;
    uint64_t hit_cycle = 0;
    explicit TraceShadow(const KgParams& p) : params(p) {}
    bool hit(const ObservedRecord& rec) const {
        return watch_hits(params, watch[0], rec) || watch_hits(params, watch[1], rec);
    }
    bool passes(const ObservedRecord& rec) const {
        switch (filter & 3) {
        case 0: return true;
        case 1: return rec.we != 0;
        case 2: return rec.code != kFaultNone;   // a watch hit does not make a record pass
        default: return rec.owner_dbg == (((filter >> 2) & 1) != 0);
        }
    }
    void store(const ObservedRecord& rec) {
        entries.push_back(rec);
        if (entries.size() > size_t(params.trace_depth)) entries.pop_front();
    }
    bool watch_reported() const { return ((mask >> kFaultWatch) & 1) != 0; }
    void trigger() {
        if (state != kArmed) return;
        state = post == 0 ? kFrozen : kPost;
        left = post;
    }
    // The WATCH event of a pending hit in a cycle without a record.
    void settle() {
        if (!hit_pending) return;
        hit_pending = false;
        if (!watch_reported()) return;
        ++reported;
        trigger();
    }
    void take(const ObservedRecord& rec) {
        if (hit_pending && rec.cycle > hit_cycle + 1) settle();
        const bool watch_now = hit_pending && rec.cycle == hit_cycle + 1 && watch_reported();
        hit_pending = false;
        const bool code_reported = rec.code != kFaultNone && ((mask >> rec.code) & 1);
        reported += (code_reported ? 1 : 0) + (watch_now ? 1 : 0);
        if (state == kArmed) {
            // Stored if it passes or its own code triggers; then the cycle's trigger.
            if (passes(rec) || code_reported) store(rec);
            if (code_reported || watch_now) trigger();
        } else if (state == kPost && passes(rec)) {
            store(rec);
            if (--left == 0) state = kFrozen;
        }
        if (hit(rec)) {
            hit_pending = true;
            hit_cycle = rec.cycle;
        }
    }
    void rearm() {
        entries.clear();
        state = kArmed;
    }
    void freeze() { state = kFrozen; }
};

// Reads TRACE_CTRL and every entry, compares with the shadow (address, owner, timed-out
// flag, data, enables and code of each entry).
bool check_trace(Bench& bench, const TraceShadow& shadow, const char* what) {
    Readout readout;
    queue_readout(bench, readout);
    if (!drain_dbg(bench, 100000)) return false;
    char text[200];
    const uint32_t count = (readout.ctrl >> 8) & 0xFF;
    const uint32_t want_ctrl = (uint32_t(shadow.entries.size()) << 8) | (shadow.state == TraceShadow::kFrozen ? 1u : 0u) |
                               (shadow.state == TraceShadow::kPost ? 2u : 0u);
    if (readout.ctrl != want_ctrl) {
        std::snprintf(text, sizeof text, "%s: TRACE_CTRL 0x%x, expected 0x%x", what, readout.ctrl, want_ctrl);
        return bench.fail(text);
    }
    for (uint32_t i = 0; i < count; ++i) {
        const ObservedRecord& rec = shadow.entries[i];
        const uint32_t word0 = rec.addr | (uint32_t(rec.timed_out) << 30) | (uint32_t(rec.owner_dbg) << 31);
        const uint32_t word2 = uint32_t(rec.we) | (uint32_t(rec.code) << 4);
        if (readout.trace[4 * i] != word0 || readout.trace[4 * i + 1] != rec.wdata ||
            (readout.trace[4 * i + 2] & 0x7F) != word2) {
            std::snprintf(text, sizeof text, "%s: entry %u is %08x %08x %08x, expected %08x %08x ..%02x", what, i,
                          readout.trace[4 * i], readout.trace[4 * i + 1], readout.trace[4 * i + 2], word0, rec.wdata, word2);
            return bench.fail(text);
        }
    }
    return true;
}

// Mixed traffic: core and bring-up reads and writes, check codes (ILLEGAL_BE, ALIAS), a
// watched word; the records go to the shadow in cycle order.
struct TraceRun {
    Bench& bench;
    DirectedCore* core;
    TraceShadow shadow;
    std::vector<ObservedRecord> pending;
    Rng rng;
    TraceRun(Bench& b, uint64_t seed) : bench(b), core(new DirectedCore()), shadow(b.params), rng(seed) {
        bench.core.reset(core);
        bench.on_record = [this](const ObservedRecord& rec) { pending.push_back(rec); };
    }
    void flush() {
        std::stable_sort(pending.begin(), pending.end(),
                         [](const ObservedRecord& a, const ObservedRecord& b) { return a.cycle < b.cycle; });
        for (const ObservedRecord& rec : pending) shadow.take(rec);
        pending.clear();
        // Called cycles after the last record: a pending watch hit has acted.
        shadow.settle();
    }
    // A register write that acts on the trace, with the shadow's records of the cycles
    // before it taken first.
    bool control(uint32_t offset, uint32_t value) {
        if (!reg_write(bench, offset, value)) return false;
        flush();
        if (offset == kRegTraceCtrl && (value & 1)) shadow.rearm();
        if (offset == kRegTraceCtrl && (value & 2)) shadow.freeze();
        if (offset == kRegTraceCfg) {
            shadow.filter = value & 7;
            shadow.post = (value >> 8) & uint32_t(bench.params.trace_depth - 1);
        }
        if (offset == kRegFaultMask) shadow.mask = value & kFaultMaskAll;
        return true;
    }
    bool traffic(int accesses, bool faults) {
        const uint32_t lo = dbg_word_lo(bench.params);
        const uint32_t alias = 1u << ram_words_w(bench.params);
        for (int i = 0; i < accesses; ++i) {
            const uint32_t pick = rng.range(0, 99);
            const uint32_t word = lo + rng.range(0, 15);
            const uint8_t we = rng.chance(0.5) ? 0 : 0xF;
            if (pick < 55) {
                if (!core_access(bench, core, word, we, rng.u32())) return false;
            } else if (pick < 85 || !faults) {
                bench.dbg.queue.push_back(dbg_access(word, we, rng.u32()));
                if (!drain_dbg(bench)) return false;
            } else if (pick < 93) {
                if (!core_access(bench, core, word, 0x6, rng.u32())) return false;
            } else if (!core_access(bench, core, alias | word, 0x0, 0)) {
                return false;
            }
        }
        if (!bench.run(3)) return false;
        flush();
        return true;
    }
};

// Each capture filter mode, faults masked so that nothing triggers.
bool trace_filter_modes() {
    Bench bench("trace_filter_modes", 120);
    if (!reset_for(bench, 2)) return false;
    TraceRun run(bench, 120);
    // The watched word makes hit records without a code, which the faults filter drops:
    // the hit is known only in the cycle after the record.
    const uint32_t watched = dbg_word_lo(bench.params) + 3;
    WatchSetting& watch = run.shadow.watch[0];
    watch.ctrl = kWatchEnable | kWatchReads | kWatchWrites | kWatchCore | kWatchDbg;
    watch.addr = watched;
    watch.amask = addr_mask(bench.params);
    if (!reg_write(bench, kRegWatchAddr, watched) || !reg_write(bench, kRegWatchAmask, watch.amask) ||
        !reg_write(bench, kRegWatchCtrl, watch.ctrl)) return false;
    if (!run.control(kRegFaultMask, 0)) return false;
    const uint32_t modes[] = {0, 1, 2, 3, 3 | 4};
    const char* names[] = {"all", "writes", "faults", "owner core", "owner bring-up"};
    // A trace that is not full after a re-arm shows every entry since it, oldest first.
    const int partial = std::min(5, bench.params.trace_depth - 1);
    for (int m = 0; m < 2; ++m) {
        if (!run.control(kRegTraceCfg, modes[m]) || !run.control(kRegTraceCtrl, 1)) return false;
        if (!run.traffic(partial, false)) return false;
        if (!check_trace(bench, run.shadow, m == 0 ? "partly filled, filter all" : "partly filled, filter writes")) return false;
    }
    for (int m = 0; m < 5; ++m) {
        if (!run.control(kRegTraceCfg, modes[m]) || !run.control(kRegTraceCtrl, 1)) return false;
        if (!run.traffic(3 * bench.params.trace_depth, true)) return false;
        char what[64];
        std::snprintf(what, sizeof what, "filter %s", names[m]);
        if (!check_trace(bench, run.shadow, what)) return false;
        if (run.shadow.entries.empty() && m != 0) return bench.fail("a filter mode stored nothing");
        std::printf("  filter %-15s %zu entries\n", names[m], run.shadow.entries.size());
    }
    return bench.check_shadow();
}

// A reported watch hit as the trigger under each filter mode, N 0 and 1, on core and
// bring-up records, against the harness's trace: the WATCH event acts in the cycle after
// its record, and a hit does not make its record pass the filter (Watchpoints).
bool trace_watch_trigger() {
    Bench bench("trace_watch_trigger", 127);
    if (!reset_for(bench, 2)) return false;
    TraceRun run(bench, 127);
    const uint32_t watched = dbg_word_lo(bench.params) + 3;
    WatchSetting& watch = run.shadow.watch[0];
    watch.ctrl = kWatchEnable | kWatchReads | kWatchWrites | kWatchCore | kWatchDbg;
    watch.addr = watched;
    watch.amask = addr_mask(bench.params);
    if (!reg_write(bench, kRegWatchAddr, watched) || !reg_write(bench, kRegWatchAmask, watch.amask) ||
        !reg_write(bench, kRegWatchCtrl, watch.ctrl)) return false;
    if (!run.control(kRegFaultMask, kFaultMaskAll)) return false;
    const uint32_t modes[] = {0, 1, 2, 3, 3 | 4};
    int runs = 0;
    for (uint32_t post = 0; post < 2; ++post) {
        for (uint32_t mode : modes) {
            if (!run.control(kRegTraceCfg, mode | (post << 8)) || !run.control(kRegTraceCtrl, 1) ||
                !run.control(kRegFaultStatus, 0x7F)) return false;
            if (!run.traffic(bench.params.trace_depth, false)) return false;
            // The hit itself, by each owner in turn, then traffic that may end the phase.
            const uint8_t we = (runs & 2) ? 0xF : 0x0;
            if (runs & 1) {
                bench.dbg.queue.push_back(dbg_access(watched, we, 0x600D0000u | uint32_t(runs)));
                if (!drain_dbg(bench)) return false;
            } else if (!core_access(bench, run.core, watched, we, 0x600D0000u | uint32_t(runs))) {
                return false;
            }
            if (!run.traffic(4, false)) return false;
            if (run.shadow.state == TraceShadow::kArmed) return bench.fail("the harness saw no trigger from the hit");
            if (!bench.out.fault || bench.out.fault_code != kFaultWatch) return bench.fail("the first fault is not WATCH");
            char what[64];
            std::snprintf(what, sizeof what, "watch trigger, filter %u, N %u", mode, post);
            if (!check_trace(bench, run.shadow, what)) return false;
            ++runs;
        }
    }
    std::printf("  %d triggers by a watch hit\n", runs);
    return bench.check_shadow();
}

// Records in consecutive cycles around a reported hit, the memory granting every cycle:
// with N = 0 the frozen trace ends with the hit record and the record of the next cycle;
// the WATCH event of the earlier record is taken before the check code of the record in
// its own cycle; a record with a check code and a hit gives its code, then WATCH.
bool watch_back_to_back() {
    Bench bench("watch_back_to_back", 128);
    if (!reset_for(bench, 2)) return false;
    bench.grant_hook = [](const KgOutputs&) { return 1; };
    TraceRun run(bench, 128);
    const uint32_t word = dbg_word_lo(bench.params) + 5;
    WatchSetting& watch = run.shadow.watch[0];
    watch.ctrl = kWatchEnable | kWatchWrites | kWatchCore;
    watch.addr = word;
    watch.amask = addr_mask(bench.params);
    if (!reg_write(bench, kRegWatchAddr, word) || !reg_write(bench, kRegWatchAmask, watch.amask) ||
        !reg_write(bench, kRegWatchCtrl, watch.ctrl)) return false;
    if (!run.control(kRegFaultMask, kFaultMaskAll)) return false;
    struct Case {
        uint8_t hit_we;     // enables of the watched write
        uint8_t next_we;    // enables of the record in the next cycle
        int first_code;     // first fault
        uint32_t events;    // FAULT_COUNT
    };
    const Case cases[] = {
        {0xF, 0x0, kFaultWatch, 1},
        {0xF, 0x6, kFaultWatch, 2},
        {0x6, 0x0, kFaultIllegalBe, 2},
    };
    for (const Case& c : cases) {
        if (!run.control(kRegTraceCtrl, 1) || !run.control(kRegFaultStatus, 0x7F) ||
            !run.control(kRegFaultCount, 0)) return false;
        const uint32_t addrs[] = {word - 1, word, word + 1, word + 2};
        const uint8_t wes[] = {0x0, c.hit_we, c.next_we, 0x0};
        for (int i = 0; i < 4; ++i) {
            DirectedAccess access;
            access.req = {true, addrs[i], wes[i], 0xB0B00000u | uint32_t(i)};
            run.core->queue.push_back(access);
        }
        const uint64_t start = bench.cycle;
        if (!bench.run_until(200, [&] { return run.core->empty(); }) || !bench.run(3)) return false;
        std::vector<uint64_t> cycles;
        for (const ObservedRecord& rec : run.pending) cycles.push_back(rec.cycle);
        run.flush();
        if (cycles.size() != 4 || cycles[3] - cycles[0] != 3) return bench.fail("the four records were not in consecutive cycles");
        if (!bench.out.trace_frozen || !bench.out.fault || bench.out.fault_code != uint8_t(c.first_code)) {
            return bench.fail("first fault or freeze of the back-to-back records");
        }
        if (!check_trace(bench, run.shadow, "back-to-back records around a hit")) return false;
        if (!expect_reg(bench, kRegFaultAddr, word, "FAULT_ADDR names the hit record") ||
            !expect_reg(bench, kRegFaultCount, c.events, "FAULT_COUNT of the back-to-back records")) return false;
        std::printf("  hit enables %x, next %x: %zu entries from cycle %llu\n", c.hit_we, c.next_we,
                    run.shadow.entries.size(), (unsigned long long)start);
    }
    bench.grant_hook = nullptr;
    return bench.check_shadow();
}

// A trigger the filter would drop is stored: a core read of an aliased address under the
// writes filter and under the bring-up-only filter.
bool trace_trigger_filtered() {
    Bench bench("trace_trigger_filtered", 126);
    if (!reset_for(bench, 2)) return false;
    TraceRun run(bench, 126);
    for (uint32_t filter : {1u, 3u | 4u}) {
        if (!run.control(kRegTraceCfg, filter) || !run.control(kRegTraceCtrl, 1) ||
            !run.control(kRegFaultStatus, 0x7F)) return false;
        if (!run.traffic(8, false)) return false;
        const uint32_t alias = (1u << ram_words_w(bench.params)) | dbg_word_lo(bench.params);
        if (!core_access(bench, run.core, alias, 0x0, 0) || !bench.run(3)) return false;
        run.flush();
        if (!bench.out.trace_frozen || !bench.out.fault || bench.out.fault_code != kFaultAlias) {
            return bench.fail("the dropped trigger did not freeze the trace with ALIAS");
        }
        if (!check_trace(bench, run.shadow, "trigger the filter would drop")) return false;
        const ObservedRecord& newest = run.shadow.entries.back();
        if (newest.addr != alias || newest.code != kFaultAlias) return bench.fail("the trigger is not the newest entry");
    }
    return bench.check_shadow();
}

// Post-trigger count N (0, 1, TRACE_DEPTH-1) with each filter; faults in the post-trigger
// phase are logged and stored by the filter's rule, never a new trigger.
bool trace_post_trigger(const char* name, uint32_t post) {
    Bench bench(name, 121 + post);
    if (!reset_for(bench, 2)) return false;
    TraceRun run(bench, 121 + post);
    const uint32_t filters[] = {0, 1, 3 | 4};
    for (uint32_t filter : filters) {
        if (!run.control(kRegTraceCfg, filter | (post << 8)) || !run.control(kRegTraceCtrl, 1) ||
            !run.control(kRegFaultStatus, 0x7F) || !run.control(kRegFaultCount, 0)) return false;
        if (!expect_reg(bench, kRegTraceCfg, filter | (post << 8), "TRACE_CFG read-back")) return false;
        if (!run.traffic(10, false)) return false;
        const uint64_t reported_before = run.shadow.reported;
        // The trigger: an illegal store by the core.
        if (!core_access(bench, run.core, dbg_word_lo(bench.params) + 1, 0x9, 0xABCDu) || !bench.run(2)) return false;
        run.flush();
        if (post > 0 && bench.out.trace_frozen) return bench.fail("frozen at the trigger with N above zero");
        if (post > 0 && !check_trace(bench, run.shadow, "post-trigger phase")) return false;
        // A later TRACE_CFG write does not change the phase in progress.
        if (!reg_write(bench, kRegTraceCfg, filter)) return false;
        // Enough traffic, with faults, to end the phase.
        const int needed = int(post) * (filter == 0 ? 1 : 4) + 8;
        if (!run.traffic(needed, true)) return false;
        if (!bench.out.trace_frozen) return bench.fail("the trace did not freeze after N records");
        if (!check_trace(bench, run.shadow, "after the post-trigger phase")) return false;
        const uint64_t logged = run.shadow.reported - reported_before;
        if (!expect_reg(bench, kRegFaultCount, uint32_t(std::min<uint64_t>(logged, 65535)), "FAULT_COUNT, faults after the trigger")) return false;
        if (!expect_reg(bench, kRegFaultAddr, dbg_word_lo(bench.params) + 1, "FAULT_ADDR names the trigger")) return false;
        run.control(kRegTraceCfg, filter | (post << 8));
        std::printf("  filter %u, N %u: %zu entries, %llu faults logged\n", filter, post, run.shadow.entries.size(),
                    (unsigned long long)logged);
    }
    return bench.check_shadow();
}

// Freeze-now and re-arm during the post-trigger count.
bool trace_post_control() {
    Bench bench("trace_post_control", 125);
    if (!reset_for(bench, 2)) return false;
    TraceRun run(bench, 125);
    const uint32_t post = uint32_t(bench.params.trace_depth - 1);
    if (!run.control(kRegTraceCfg, post << 8)) return false;
    for (int round = 0; round < 2; ++round) {
        if (!run.control(kRegTraceCtrl, 1) || !run.traffic(4, false)) return false;
        const int after = std::min(3, int(post) - 1);
        if (!core_access(bench, run.core, dbg_word_lo(bench.params), 0x5, 0) || !run.traffic(after, true)) return false;
        if (!check_trace(bench, run.shadow, "in the post-trigger phase")) return false;
        if (run.shadow.state != TraceShadow::kPost) return bench.fail("not in the post-trigger phase");
        if (round == 0) {
            if (!run.control(kRegTraceCtrl, 2) || !run.traffic(4, true)) return false;
            if (!bench.out.trace_frozen) return bench.fail("freeze-now in the post-trigger phase did not freeze");
            if (!check_trace(bench, run.shadow, "frozen by freeze-now")) return false;
        } else {
            if (!run.control(kRegTraceCtrl, 1)) return false;
            if (bench.out.trace_frozen) return bench.fail("re-armed trace is frozen");
            if (!run.traffic(4, false) || !check_trace(bench, run.shadow, "re-armed in the post-trigger phase")) return false;
            // Armed again: the next fault starts a new phase.
            if (!core_access(bench, run.core, dbg_word_lo(bench.params) + 2, 0x7, 0) || !run.traffic(2, false)) return false;
            if (run.shadow.state != TraceShadow::kPost) return bench.fail("no new post-trigger phase after the re-arm");
            if (!check_trace(bench, run.shadow, "second trigger after a re-arm")) return false;
            // The count runs out: frozen with the last of the N as the newest entry.
            if (!run.traffic(int(post) + 4, true)) return false;
            if (!bench.out.trace_frozen) return bench.fail("the post-trigger count did not end in a freeze");
            if (!check_trace(bench, run.shadow, "frozen at the end of the count")) return false;
        }
    }
    return bench.check_shadow();
}

// ---------------------------------------------------------------------------
// Run-time timeout limit.

// A stuck core read and a stuck bring-up read, each aborted by the limit.
bool stuck_pair(Bench& bench, DirectedCore* core, uint32_t periph, uint32_t word) {
    DirectedAccess stalled;
    stalled.req = {true, periph, 0, 0};
    core->queue.push_back(stalled);
    if (!bench.run_until(2000, [&] { return core->empty(); })) return false;
    int resp = -1;
    bench.dbg.queue.push_back(dbg_access(word, 0xF, 0x1, [&resp](uint32_t, int rresp) { resp = rresp; }));
    if (!drain_dbg(bench) || !bench.run(2)) return false;
    if (resp != kRespTimeout) return bench.fail("stuck bring-up write not answered TIMEOUT");
    return true;
}

bool timeout_figure(const Figures& figures, const char* label, uint64_t want) {
    const uint64_t total = figures.aborts_at_limit + figures.aborts_at_lowered_limit + figures.aborts_off_limit;
    char name[96];
    std::snprintf(name, sizeof name, "aborts at the programmed limit (%s, %llu)", label, (unsigned long long)total);
    const bool pass = figures.aborts_off_limit == 0 && total > 0 && total == want;
    figure(name, total ? 100.0 * double(total - figures.aborts_off_limit) / double(total) : 0.0, "%", pass);
    return pass;
}

// Every abort at its programmed count over random legal values, both owners; each value
// read back; the limit distinct values measured.
bool timeout_programmed() {
    Bench bench("timeout_programmed", 130);
    auto* core = new DirectedCore();
    bench.core.reset(core);
    bench.mem.periph_timing.mode = GrantMode::kNever;
    if (!reset_for(bench, 2)) return false;
    const uint32_t periph = (4u << (bench.params.addr_w - 3)) | 9;
    const uint32_t word = dbg_word_lo(bench.params) + 7;
    bench.mem.stuck_words.insert(word);
    const uint32_t timeout = uint32_t(bench.params.timeout);
    Rng rng(130);
    // Every legal value when there are at most 40, else both ends and random ones.
    std::vector<uint32_t> values = {2, 3, timeout - 1, timeout};
    if (timeout <= 41) {
        values.clear();
        for (uint32_t value = 2; value <= timeout; ++value) values.push_back(value);
        for (size_t i = values.size() - 1; i > 0; --i) std::swap(values[i], values[rng.range(0, uint32_t(i))]);
    }
    while (values.size() < 40) values.push_back(rng.range(2, timeout));
    for (uint32_t value : values) {
        if (!reg_write(bench, kRegTimeoutLimit, value) || !expect_reg(bench, kRegTimeoutLimit, value, "TIMEOUT_LIMIT")) return false;
        if (bench.timeout_limit != value) return bench.fail("the harness's limit differs from the write");
        if (!stuck_pair(bench, core, periph, word)) return false;
    }
    // Reset returns the limit to TIMEOUT.
    if (!reset_for(bench, 2) || !expect_reg(bench, kRegTimeoutLimit, timeout, "TIMEOUT_LIMIT after reset")) return false;
    if (!stuck_pair(bench, core, periph, word)) return false;
    std::printf("  %zu programmed limits, %zu distinct; %llu core and %llu bring-up aborts\n", values.size(),
                bench.figures.abort_limit_hist.size(), (unsigned long long)bench.figures.core_aborts,
                (unsigned long long)bench.figures.dbg_aborts);
    figure("distinct programmed limits aborted at", double(bench.figures.abort_limit_hist.size()), "values",
           bench.figures.abort_limit_hist.size() >= std::min<size_t>(20, timeout - 1));
    return timeout_figure(bench.figures, "programmed", 2 * (values.size() + 1)) && bench.check_shadow();
}

// Writes outside 2..TIMEOUT are ignored (answered OKAY); the next abort keeps the limit.
bool timeout_illegal_writes() {
    Bench bench("timeout_illegal_writes", 131);
    auto* core = new DirectedCore();
    bench.core.reset(core);
    bench.mem.periph_timing.mode = GrantMode::kNever;
    if (!reset_for(bench, 2)) return false;
    const uint32_t timeout = uint32_t(bench.params.timeout);
    const uint32_t periph = (4u << (bench.params.addr_w - 3)) | 9;
    const uint32_t word = dbg_word_lo(bench.params) + 7;
    bench.mem.stuck_words.insert(word);
    const uint32_t legal = timeout / 2 + 1;
    if (!reg_write(bench, kRegTimeoutLimit, legal)) return false;
    const uint32_t bad[] = {0, 1, timeout + 1, 511, 512, 0x10000000u | legal, 0x200u | 5u, 0xFFFFFFFFu};
    for (uint32_t value : bad) {
        if (!reg_write(bench, kRegTimeoutLimit, value) || !expect_reg(bench, kRegTimeoutLimit, legal, "TIMEOUT_LIMIT after an illegal write")) return false;
    }
    if (!stuck_pair(bench, core, periph, word)) return false;
    if (bench.figures.abort_limit_hist.size() != 1 || bench.figures.abort_limit_hist.count(legal) != 1) {
        return bench.fail("aborts not at the legal limit");
    }
    return timeout_figure(bench.figures, "after illegal writes", 2) && bench.check_shadow();
}

// The limit lowered below and above the count, and raised, while a request waits; the
// abort cycle from the rule: the first cycle whose count reaches the limit of that cycle.
bool timeout_change_waiting() {
    Bench bench("timeout_change_waiting", 132);
    auto* core = new DirectedCore();
    bench.core.reset(core);
    bench.mem.periph_timing.mode = GrantMode::kNever;
    if (!reset_for(bench, 2)) return false;
    const uint32_t timeout = uint32_t(bench.params.timeout);
    const uint32_t periph = (4u << (bench.params.addr_w - 3)) | 9;
    struct Change {
        uint32_t before;
        uint32_t after;
        uint32_t write_at;   // count when the bring-up write is first presented
    };
    const uint32_t mid = timeout / 2;
    const Change changes[] = {
        {timeout, 4, mid},               // lowered below the count
        {timeout, mid + 4, 2},           // lowered above the count
        {mid, timeout, 2},               // raised
        {timeout, mid + 2, mid},         // lowered to the count of its first cycle
        {8, 3, 1},                       // lowered above the count, small
    };
    int case_index = 0;
    for (const Change& change : changes) {
        if (!reg_write(bench, kRegTimeoutLimit, change.before)) return false;
        DirectedAccess stalled;
        stalled.req = {true, periph, 0, 0};
        core->queue.push_back(stalled);
        // The count is k in the k-th un-granted cycle; the write presented in cycle
        // write_at is accepted there, served in the next and in force from write_at + 2.
        uint64_t count = 0;
        int64_t abort_count = -1;
        bool queued = false;
        for (int i = 0; i < 3000 && abort_count < 0; ++i) {
            // Queued now, the request is presented in the cycle whose count is write_at.
            if (!queued && bench.out.mem_req && count == change.write_at) {
                bench.dbg.queue.push_back(dbg_access(reg_addr(bench.params, kRegTimeoutLimit), 0xF, change.after));
                queued = true;
            }
            if (!bench.step()) return false;
            if (bench.in.core_req && bench.out.core_grant && !bench.out.mem_req) abort_count = int64_t(count);
            count = bench.out.mem_req && !bench.in.mem_grant ? count + 1 : 0;
        }
        if (!drain_dbg(bench) || !bench.run(3)) return false;
        const uint64_t in_force = change.write_at + 2;
        uint64_t want = change.before;
        if (change.before > in_force) want = std::max<uint64_t>(change.after, in_force);
        char text[160];
        std::snprintf(text, sizeof text, "limit %u -> %u written at count %u: abort at count %lld, expected %llu",
                      change.before, change.after, change.write_at, (long long)abort_count, (unsigned long long)want);
        std::printf("  %s\n", text);
        if (abort_count != int64_t(want)) return bench.fail(text);
        if (!expect_reg(bench, kRegTimeoutLimit, change.after, "TIMEOUT_LIMIT after the change")) return false;
        ++case_index;
    }
    if (bench.figures.aborts_at_lowered_limit < 1) return bench.fail("no abort in the first cycle of a lowered limit");
    return timeout_figure(bench.figures, "changed while waiting", uint64_t(case_index)) && bench.check_shadow();
}

// ---------------------------------------------------------------------------
// Event counters: each against the harness's own count of its events (from the ports)
// and, every cycle, against the model; clears, some with an event in the clear cycle.

bool counters_random(const char* name, uint64_t seed) {
    Bench bench(name, seed);
    Rng rng(seed);
    RandomCoreConfig config;
    config.p_violate = 0.02;
    config.p_data_change = 0.02;
    config.ram_lo_word = dbg_word_lo(bench.params) - ram_words(bench.params) / 16;
    config.ram_hi_word = dbg_word_lo(bench.params) - 1;
    bench.core.reset(new RandomCore(bench.params, config, seed));
    bench.mem.garbage_grant = true;
    bench.mem.stuck_words.insert(dbg_word_hi(bench.params));
    bench.mem.periph_timing.mode = GrantMode::kRandom;
    bench.mem.periph_timing.latency_hi = 6;
    if (!reset_for(bench, 2)) return false;
    // Events per cycle, from the bench's port observation.
    std::map<uint64_t, uint64_t> log;
    bench.on_event = [&log](uint64_t at, int counter) { log[at] += uint64_t(1) << (8 * counter); };
    uint64_t cleared_from[kCounters] = {};
    for (uint64_t& c : cleared_from) c = bench.cycle;
    auto count_since = [&](int counter, uint64_t from, uint64_t to) {
        uint64_t total = 0;
        for (auto it = log.lower_bound(from); it != log.end() && it->first <= to; ++it) total += (it->second >> (8 * counter)) & 0xFF;
        return total;
    };
    struct Pending {
        int counter;
        bool write;
        uint64_t accept = 0;
    };
    std::deque<Pending> pending;
    uint64_t reads = 0, clears = 0, clears_with_event = 0, mismatches = 0;
    uint64_t seen[kCounters] = {};
    std::string first_mismatch;
    auto traffic = random_dbg_source(bench.params, seed + 1);
    bench.dbg.source = [&](DbgAccess& access) {
        if (!traffic(access)) return false;
        const uint32_t off = access.addr & 0xFF;
        // No window and no limit change: the counters here are about events.
        if (window_of(bench.params, access.addr) == 7 && off >= kRegTimeoutLimit && off <= kRegLastMapped) access.we = 0;
        // Every counter access is one of the tracked ones below.
        if (window_of(bench.params, access.addr) == 7 && off >= kRegCounter && off < kRegCounter + kCounters) {
            access.addr = reg_addr(bench.params, kRegId);
        }
        if (rng.chance(0.3)) {
            const int counter = int(rng.range(0, kCounters - 1));
            const bool write = rng.chance(0.15);
            access.addr = reg_addr(bench.params, kRegCounter + uint32_t(counter));
            access.we = write ? 0xF : 0;
            access.wdata = rng.u32();
            pending.push_back(Pending{counter, write, 0});
            access.done = [&, counter, write](uint32_t rdata, int rresp) {
                Pending p = pending.front();
                pending.pop_front();
                if (rresp != kRespOkay) { ++mismatches; return; }
                if (write) {
                    ++clears;
                    cleared_from[counter] = p.accept + 1;
                    if (count_since(counter, p.accept + 1, p.accept + 1)) ++clears_with_event;
                } else {
                    ++reads;
                    const uint64_t want = std::min<uint64_t>(count_since(counter, cleared_from[counter], p.accept), 0xFFFFFFFFull);
                    seen[counter] += want ? 1 : 0;
                    if (rdata != want) {
                        ++mismatches;
                        if (first_mismatch.empty()) {
                            char text[120];
                            std::snprintf(text, sizeof text, "counter %d read at cycle %llu: 0x%x, harness count %llu", counter,
                                          (unsigned long long)p.accept, rdata, (unsigned long long)want);
                            first_mismatch = text;
                        }
                    }
                }
            };
        }
        return true;
    };
    // Accept cycles in order, for the pending reads and clears of counter offsets.
    std::deque<uint64_t> accepts;
    const uint64_t cycles = 60000;
    for (uint64_t i = 0; i < cycles; ++i) {
        if (i % 3000 == 0) {
            RegionTiming ram;
            switch (rng.range(0, 3)) {
            case 0: ram.latency = 0; break;
            case 1: ram.latency = 2; break;
            default: ram.mode = GrantMode::kRandom; ram.latency_lo = 0; ram.latency_hi = 4;
            }
            bench.mem.ram_timing = ram;
        }
        if (!bench.step()) return false;
        if (bench.in.dbg_req && bench.out.dbg_grant && window_of(bench.params, bench.in.dbg_addr & addr_mask(bench.params)) == 7) {
            const uint32_t off = bench.in.dbg_addr & 0xFF;
            const uint32_t middle = (bench.in.dbg_addr >> 8) & ((1u << (bench.params.addr_w - 3 - 8)) - 1u);
            if (off >= kRegCounter && off < kRegCounter + kCounters && middle == 0) {
                // Match the accept with the oldest pending counter access without one.
                for (Pending& p : pending) {
                    if (p.accept == 0) {
                        p.accept = bench.cycle - 1;
                        break;
                    }
                }
            }
        }
    }
    bench.dbg.source = nullptr;
    bench.mem.stuck_words.clear();
    if (!drain_dbg(bench, 5000) || !bench.run(5)) return false;
    if (!first_mismatch.empty()) std::printf("  first mismatch: %s\n", first_mismatch.c_str());
    static const char* kNames[] = {"CNT_CORE_GRANT", "CNT_CORE_PAUSE", "CNT_DBG_ACCESS", "CNT_ABORT", "CNT_BLOCKED"};
    bool ok = true;
    for (int k = 0; k < kCounters; ++k) {
        char label[96];
        std::snprintf(label, sizeof label, "%s reads with a nonzero harness count", kNames[k]);
        figure(label, double(seen[k]), "reads", seen[k] > 0);
        ok = ok && seen[k] > 0;
        std::printf("  %s: %llu events counted by the harness\n", kNames[k], (unsigned long long)bench.events[k]);
    }
    figure("counter reads equal to the harness's count", reads ? 100.0 * double(reads - std::min(reads, mismatches)) / double(reads) : 0.0,
           "%", reads > 0 && mismatches == 0);
    figure("counter clears with an event in the clear cycle", double(clears_with_event), "clears", clears_with_event > 0);
    std::printf("  %llu reads, %llu clears\n", (unsigned long long)reads, (unsigned long long)clears);
    return ok && mismatches == 0 && clears_with_event > 0 && bench.check_shadow();
}

struct TestCase {
    const char* name;
    std::function<bool()> run;
    unsigned builds;   // BuildKind bits of the builds that run it
};

std::vector<TestCase> all_tests() {
    std::vector<TestCase> tests = {
        {"gcd_lat0", [] { return run_gcd("gcd_lat0", 1, Latency::k0, false); }, kBuildDefault},
        {"gcd_lat1", [] { return run_gcd("gcd_lat1", 2, Latency::k1, false); }, kBuildDefault},
        {"gcd_lat3", [] { return run_gcd("gcd_lat3", 3, Latency::k3, false); }, kBuildDefault},
        {"gcd_latrand", [] { return run_gcd("gcd_latrand", 4, Latency::kRandom, false); }, kBuildDefault},
        {"gcd_dbg_lat0", [] { return run_gcd("gcd_dbg_lat0", 5, Latency::k0, true); }, kBuildDefault},
        {"gcd_dbg_lat1", [] { return run_gcd("gcd_dbg_lat1", 6, Latency::k1, true); }, kBuildDefault},
        {"gcd_dbg_lat3", [] { return run_gcd("gcd_dbg_lat3", 7, Latency::k3, true); }, kBuildDefault},
        {"gcd_dbg_latrand", [] { return run_gcd("gcd_dbg_latrand", 8, Latency::kRandom, true); }, kBuildDefault},
        {"random_core", [] { return random_core("random_core", 200000); }, kBuildDefault},
        {"timeout_core_m1", [] { return timeout_core("timeout_core_m1", -1, false); }, kBuildDefault | kBuildSmall},
        {"timeout_core_eq", [] { return timeout_core("timeout_core_eq", 0, false); }, kBuildDefault | kBuildSmall},
        {"timeout_core_p1", [] { return timeout_core("timeout_core_p1", 1, false); }, kBuildDefault | kBuildSmall},
        {"timeout_dbg_m1", [] { return timeout_dbg("timeout_dbg_m1", -1); }, kBuildDefault | kBuildSmall},
        {"timeout_dbg_eq", [] { return timeout_dbg("timeout_dbg_eq", 0); }, kBuildDefault | kBuildSmall},
        {"timeout_dbg_p1", [] { return timeout_dbg("timeout_dbg_p1", 1); }, kBuildDefault | kBuildSmall},
        {"timeout_core_dbg_pending_m1", [] { return timeout_core("timeout_core_dbg_pending_m1", -1, true); }, kBuildDefault | kBuildSmall},
        {"timeout_core_dbg_pending_eq", [] { return timeout_core("timeout_core_dbg_pending_eq", 0, true); }, kBuildDefault | kBuildSmall},
        {"timeout_core_dbg_pending_p1", [] { return timeout_core("timeout_core_dbg_pending_p1", 1, true); }, kBuildDefault | kBuildSmall},
        {"be0110_halfword", [] { return be0110_halfword(); }, kBuildDefault},
        {"hold_addr_change", [] { return hold_break("hold_addr_change", HoldBreak::kAddress); }, kBuildDefault},
        {"hold_we_change", [] { return hold_break("hold_we_change", HoldBreak::kEnables); }, kBuildDefault},
        {"hold_drop", [] { return hold_break("hold_drop", HoldBreak::kDrop); }, kBuildDefault},
        {"hold_break_abort_read", [] { return hold_break_abort("hold_break_abort_read", false); }, kBuildDefault | kBuildSmall},
        {"hold_break_abort_write", [] { return hold_break_abort("hold_break_abort_write", true); }, kBuildDefault | kBuildSmall},
        {"hold_data_word", [] { return hold_data_change("hold_data_word", 0xF); }, kBuildDefault},
        {"hold_data_half", [] { return hold_data_change("hold_data_half", 0xC); }, kBuildDefault},
        {"hold_data_byte", [] { return hold_data_change("hold_data_byte", 0x2); }, kBuildDefault},
        {"hold_data_read", [] { return hold_data_change("hold_data_read", 0x0); }, kBuildDefault},
        {"hold_data_abort_write", [] { return hold_data_abort("hold_data_abort_write", true, 0); }, kBuildDefault | kBuildSmall},
        {"hold_data_abort_write_m1", [] { return hold_data_abort("hold_data_abort_write_m1", true, 1); }, kBuildDefault | kBuildSmall},
        {"hold_data_abort_read", [] { return hold_data_abort("hold_data_abort_read", false, 0); }, kBuildDefault | kBuildSmall},
        {"reset_mid_pause", [] { return reset_mid_pause(); }, kBuildDefault},
        {"reset_mid_dbg", [] { return reset_mid_dbg(); }, kBuildDefault},
        {"reset_long", [] { return reset_long(); }, kBuildDefault},
        {"same_word_write", [] { return same_word_write(); }, kBuildDefault},
        {"dbg_back_to_back", [] { return dbg_back_to_back(); }, kBuildDefault},
        {"dbg_behind_stalled_core", [] { return dbg_behind_stalled_core(); }, kBuildDefault},
        {"gcd_heavy_dbg", [] { return dbg_latency("gcd_heavy_dbg", true); }, kBuildDefault},
        {"dbg_latency_random", [] { return dbg_latency("dbg_latency_random", false); }, kBuildDefault},
        {"fault_illegal_be_core", [] { return fault_readout("fault_illegal_be_core", kFaultIllegalBe, Master::kCore, false); }, kBuildDefault},
        {"fault_alias_core", [] { return fault_readout("fault_alias_core", kFaultAlias, Master::kCore, false); }, kBuildDefault},
        {"fault_protocol_core", [] { return fault_readout("fault_protocol_core", kFaultProtocol, Master::kCore, false); }, kBuildDefault},
        {"fault_timeout_core", [] { return fault_readout("fault_timeout_core", kFaultTimeout, Master::kCore, false); }, kBuildDefault},
        {"fault_illegal_be_dbg", [] { return fault_readout("fault_illegal_be_dbg", kFaultIllegalBe, Master::kDbg, false); }, kBuildDefault},
        {"fault_alias_dbg", [] { return fault_readout("fault_alias_dbg", kFaultAlias, Master::kDbg, false); }, kBuildDefault},
        {"fault_timeout_dbg", [] { return fault_readout("fault_timeout_dbg", kFaultTimeout, Master::kDbg, false); }, kBuildDefault},
        {"fault_protected_core", [] { return fault_readout("fault_protected_core", kFaultProtected, Master::kCore, false); }, kBuildProtect},
        {"fault_protected_dbg", [] { return fault_readout("fault_protected_dbg", kFaultProtected, Master::kDbg, false); }, kBuildProtect},
        {"rearm_second_fault", [] { return fault_readout("rearm_second_fault", kFaultIllegalBe, Master::kCore, true); }, kBuildDefault},
        {"masked_codes", [] { return masked_codes(); }, kBuildDefault},
        {"gcd_trace_readout", [] { return gcd_trace_readout(); }, kBuildDefault},
        {"idle_after_reset", [] { return idle_after_reset(); }, kBuildDefault | kBuildSmall},
        {"regs_identity", [] { return regs_identity(); }, kBuildDefault | kBuildSmall},
        {"gcd_protect", [] { return run_gcd("gcd_protect", 9, Latency::kRandom, true); }, kBuildProtect},
        {"random_core_protect", [] { return random_core("random_core_protect", 50000); }, kBuildProtect},
        {"dbg_latency_wait1", [] { return dbg_latency_wait("dbg_latency_wait1", 14, Latency::k1, 1); }, kBuildDefault},
        {"dbg_latency_wait3", [] { return dbg_latency_wait("dbg_latency_wait3", 15, Latency::k3, 3); }, kBuildDefault},
        {"dbg_latency_waitrand", [] { return dbg_latency_wait("dbg_latency_waitrand", 16, Latency::kRandom, 4); }, kBuildDefault},
        {"boot_done_arming", [] { return boot_done_arming(); }, kBuildDefault | kBuildProtect | kBuildSmall},
        // Small build: random traffic for at least 100,000 cycles against the model.
        {"random_small", [] { return random_core("random_small", 50000, 20000, true); }, kBuildSmall},
        // Cases added for the mutant table.
        {"max_wait_clear_with_record", [] { return max_wait_clear_with_record(); }, kBuildDefault},
        // Release 1.1.
        {"win_bounds", [] { return win_bounds(); }, kBuildDefault | kBuildSmall},
        {"win_lock", [] { return win_lock(); }, kBuildDefault},
        {"win_enabled_while_paused", [] { return win_change_paused("win_enabled_while_paused", true); }, kBuildDefault},
        {"win_disabled_while_paused", [] { return win_change_paused("win_disabled_while_paused", false); }, kBuildDefault},
        {"win_protect_top", [] { return win_protect_top(); }, kBuildProtect | kBuildSmall},
        {"watch_kinds", [] { return watch_kinds(); }, kBuildDefault | kBuildSmall},
        {"watch_report_core", [] { return watch_report("watch_report_core", Master::kCore); }, kBuildDefault},
        {"watch_report_dbg", [] { return watch_report("watch_report_dbg", Master::kDbg); }, kBuildDefault},
        {"trace_filter_modes", [] { return trace_filter_modes(); }, kBuildDefault | kBuildSmall},
        {"trace_trigger_filtered", [] { return trace_trigger_filtered(); }, kBuildDefault | kBuildSmall},
        {"trace_watch_trigger", [] { return trace_watch_trigger(); }, kBuildDefault | kBuildSmall},
        {"watch_back_to_back", [] { return watch_back_to_back(); }, kBuildDefault | kBuildSmall},
        {"trace_post_0", [] { return trace_post_trigger("trace_post_0", 0); }, kBuildDefault | kBuildSmall},
        {"trace_post_1", [] { return trace_post_trigger("trace_post_1", 1); }, kBuildDefault | kBuildSmall},
        {"trace_post_depth_m1", [] { return trace_post_trigger("trace_post_depth_m1", uint32_t(harness_params().trace_depth - 1)); }, kBuildDefault | kBuildSmall},
        {"trace_post_control", [] { return trace_post_control(); }, kBuildDefault | kBuildSmall},
        {"timeout_programmed", [] { return timeout_programmed(); }, kBuildDefault | kBuildSmall},
        {"timeout_illegal_writes", [] { return timeout_illegal_writes(); }, kBuildDefault | kBuildSmall},
        {"timeout_change_waiting", [] { return timeout_change_waiting(); }, kBuildDefault | kBuildSmall},
        {"counters_random", [] { return counters_random("counters_random", 140); }, kBuildDefault | kBuildSmall},
    };
    return tests;
}

}  // namespace

int main(int argc, char** argv) {
#ifndef HARNESS_MODEL_ONLY
    Verilated::commandArgs(argc, argv);
#endif
    for (int i = 2; i < argc; ++i) {
        const std::string arg = argv[i];
        const std::string reset_flag = "+verilator+rand+reset+";
        const std::string seed_flag = "+verilator+seed+";
        if (arg.compare(0, reset_flag.size(), reset_flag) == 0) {
            g_run_options.rand_reset = std::stoi(arg.substr(reset_flag.size()));
        } else if (arg.compare(0, seed_flag.size(), seed_flag) == 0) {
            g_run_options.seed = std::stoull(arg.substr(seed_flag.size()));
        }
    }
    const unsigned build = build_kind(harness_params());
    const std::vector<TestCase> tests = all_tests();
    if (argc < 2) {
        std::printf("usage: %s <test>|--list [+verilator+...]\n", argv[0]);
        return 2;
    }
    if (std::strcmp(argv[1], "--list") == 0) {
        for (const TestCase& test : tests) {
            if (test.builds & build) std::printf("%s\n", test.name);
        }
        return 0;
    }
    for (const TestCase& test : tests) {
        if (std::strcmp(argv[1], test.name) != 0) continue;
        if (!(test.builds & build)) {
            std::printf("FAIL %s: not a test of this build's parameters\n", test.name);
            return 2;
        }
        const auto start = std::chrono::steady_clock::now();
        const bool ok = test.run() && g_figure_failures == 0;
        const double seconds =
            std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
        std::printf("%s %s (%.1f s)\n", ok ? "PASS" : "FAIL", test.name, seconds);
        return ok ? 0 : 1;
    }
    std::printf("unknown test %s\n", argv[1]);
    return 2;
}
