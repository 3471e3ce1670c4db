// Top-level tests of kite_guard: GCD traffic, random traffic, the measured targets and the
// named corner cases, each run in a process of its own.
#include <algorithm>
#include <chrono>
#include <cstdio>
#include <cstring>
#include <fstream>
#include <functional>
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
    return [rng, params](DbgAccess& access) {
        access = DbgAccess();
        access.gap = rng->range(0, 6);
        const uint32_t pick = rng->range(0, 99);
        access.we = static_cast<uint8_t>(rng->range(0, 15));
        if (rng->chance(0.5)) access.we = rng->chance(0.5) ? 0 : 0xF;
        access.wdata = rng->u32();
        if (pick < 2) {
            access.addr = kDbgWordHi;   // a stuck word in the random tests
        } else if (pick < 50) {
            access.addr = rng->range(kDbgWordLo, kDbgWordHi);
        } else if (pick < 58) {
            access.addr = rng->range(0, params.protect_top ? params.protect_top : 16);
        } else if (pick < 66) {
            access.addr = (rng->range(1, 0xFF) << ram_words_w(params)) | rng->range(0, 63);
        } else if (pick < 74) {
            access.addr = (rng->range(1, 6) << (params.addr_w - 3)) | rng->range(0, 63);
        } else {
            // Register window: mapped, unmapped and out-of-range offsets; writes
            // avoid the mask so that reporting stays on.
            access.addr = reg_addr(params, rng->range(0, 0xFF));
            if (rng->chance(0.02)) access.addr |= 1u << 10;
            if ((access.addr & 0xFF) == kRegFaultMask) access.we = 0;
        }
        return true;
    };
}

bool random_core(const char* name, uint64_t total_requests) {
    const std::vector<uint64_t> seeds = load_seeds();
    if (seeds.empty()) {
        std::printf("%s: FAIL: no seeds\n", name);
        return false;
    }
    Figures sum;
    uint64_t violations = 0;
    uint64_t resets = 0;
    bool ok = true;
    for (uint64_t seed : seeds) {
        Bench bench(name, seed);
        Rng rng(seed * 31 + 5);
        RandomCoreConfig config;
        config.p_violate = 0.03;
        config.ram_lo_word = kDbgWordLo - 0x80;
        config.ram_hi_word = kDbgWordHi;
        auto* core = new RandomCore(bench.params, config, seed);
        bench.core.reset(core);
        bench.mem.garbage_grant = true;
        bench.mem.stuck_words.insert(kDbgWordHi);
        bench.mem.periph_timing.mode = GrantMode::kRandom;
        bench.mem.periph_timing.latency_hi = 6;
        if (!reset_for(bench, 2)) return false;
        bench.dbg.source = random_dbg_source(bench.params, seed + 99);
        const uint64_t want = total_requests / seeds.size() + 1;
        const uint64_t boot_at = rng.range(100, 20000);
        uint64_t segment_end = 0;
        uint64_t reset_left = 0;
        while (core->requests < want) {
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
        for (const auto& bin : bench.figures.abort_hist) sum.abort_hist[bin.first] += bin.second;
        sum.core_aborts += bench.figures.core_aborts;
        sum.dbg_aborts += bench.figures.dbg_aborts;
        violations += core->violations;
        std::printf("  seed %llu: %llu cycles, %llu core requests, %llu bring-up responses\n",
                    (unsigned long long)seed, (unsigned long long)bench.cycle,
                    (unsigned long long)bench.figures.core_requests,
                    (unsigned long long)bench.dbg.stats.responses);
    }
    std::printf("  %llu hold-rule violations, %llu resets in traffic, %llu core and %llu bring-up aborts\n",
                (unsigned long long)violations, (unsigned long long)resets,
                (unsigned long long)sum.core_aborts, (unsigned long long)sum.dbg_aborts);
    figure("random core requests", double(sum.core_requests), "requests",
           sum.core_requests >= total_requests);
    figure("illegal enable patterns presented", double(sum.illegal_presented), "requests",
           sum.illegal_presented > 0);
    figure("enable patterns presented (of 16)", double(__builtin_popcount(sum.core_we_seen)), "patterns",
           sum.core_we_seen == 0xFFFF);
    const uint64_t leaked = std::min(sum.illegal_leak_cycles, sum.illegal_presented);
    const double blocked =
        sum.illegal_presented ? 100.0 * double(sum.illegal_presented - leaked) / sum.illegal_presented : 0.0;
    std::printf("  illegal lanes on m_mem_we with m_mem_req: %llu; illegal m_mem_we cycles: %llu\n",
                (unsigned long long)sum.illegal_lanes_leaked,
                (unsigned long long)sum.illegal_mem_cycles);
    figure("illegal enable patterns blocked", blocked, "%",
           sum.illegal_lanes_leaked == 0 && sum.illegal_mem_cycles == 0 && sum.illegal_presented > 0);
    return check_aborts(sum, harness_params().timeout, "random") && ok;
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
    const uint32_t word = kSpareWord;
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
        DbgAccess access = dbg_access(kDbgWordLo, 0, 0, [&](uint32_t, int rresp) { dbg_resp = rresp; });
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
    const uint32_t word = kDbgWordLo + 5;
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

// Bring-up response code from the request alone (specification, bring-up decision table).
int expected_resp(const KgParams& params, uint32_t addr, uint8_t we, bool armed) {
    const uint32_t window = window_of(params, addr);
    if (window == 7) {
        if (((addr & addr_mask(params)) >> 8) & ((1u << (params.addr_w - 3 - 8)) - 1)) return kRespDecode;
        if (we != 0 && we != 0xF) return kRespBlocked;
        const uint32_t offset = addr & 0xFF;
        if (offset <= kRegCycle) return kRespOkay;
        if (offset >= kRegTraceBase && offset < kRegTraceBase + 4u * params.trace_depth) return kRespOkay;
        return kRespDecode;
    }
    if (window != 0) return kRespDecode;
    if (!legal_enables(we)) return kRespBlocked;
    if (is_aliased(params, addr)) return kRespDecode;
    if (armed && we && ram_index(params, addr) < params.protect_top) return kRespBlocked;
    return kRespOkay;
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
    bench.dbg.queue.push_back(dbg_access(reg_addr(bench.params, kRegFaultTime), 0, 0));
    read(kRegFaultCount, &readout.count);
    read(kRegTraceCtrl, &readout.ctrl);
    for (uint32_t i = 0; i < readout.trace.size(); ++i) read(kRegTraceBase + i, &readout.trace[i]);
}

bool check_readout(Bench& bench, const Readout& readout, int code, Master master, uint32_t fault_addr,
                   bool memory_fault) {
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
    if (frozen != memory_fault) return bench.fail(memory_fault ? "trace not frozen" : "trace frozen by a refused request");
    if (memory_fault) {
        if (count == 0) return bench.fail("frozen trace is empty");
        const uint32_t* newest = &readout.trace[4 * (count - 1)];
        if (((newest[2] >> 4) & 7) != uint32_t(code) || ((newest[0] >> 31) & 1) != owner ||
            (newest[0] & 0x3FFFFFFF) != (fault_addr & addr_mask(bench.params))) {
            std::snprintf(text, sizeof text, "newest trace entry %08x %08x %08x does not hold the fault",
                          newest[0], newest[1], newest[2]);
            return bench.fail(text);
        }
        if (((newest[0] >> 30) & 1) != (code == kFaultTimeout ? 1u : 0u)) return bench.fail("timed-out flag of the newest entry");
        if (code == kFaultTimeout && ((newest[2] >> 7) & 0x1FF) != uint32_t(bench.params.timeout)) {
            return bench.fail("wait field of the aborted entry is not TIMEOUT");
        }
        for (uint32_t i = 0; i < readout.trace.size() / 4; ++i) {
            if (readout.trace[4 * i + 3] != 0) return bench.fail("trace word 3 is not zero");
            if (i >= count && (readout.trace[4 * i] | readout.trace[4 * i + 1] | readout.trace[4 * i + 2])) {
                return bench.fail("trace entry beyond the count is not zero");
            }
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
    if (memory_fault && !bench.out.trace_frozen) return bench.fail("trace_frozen low after a memory-port fault");
    Readout readout;
    queue_readout(bench, readout);
    if (!drain_dbg(bench, 100000)) return false;
    if (!check_readout(bench, readout, code, master, fault_addr, memory_fault)) return false;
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
        if (!check_readout(bench, again, kFaultAlias, Master::kCore, fault_addr, true)) return false;
    }
    bench.mem.stuck_words.clear();
    if (!bench.run_until(2000000, [&] { return gcd_finished(bench); })) return false;
    if (!bench.run(5)) return false;
    return check_gcd(bench, gcd) && bench.check_shadow();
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
            // k counts cycles after the first edge at which rst was sampled high.
            const bool outputs_idle = bench.out.dbg_grant && !bench.out.dbg_rvalid && !bench.out.fault &&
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

struct TestCase {
    const char* name;
    std::function<bool()> run;
    bool protect_only;
};

std::vector<TestCase> all_tests() {
    std::vector<TestCase> tests = {
        {"gcd_lat0", [] { return run_gcd("gcd_lat0", 1, Latency::k0, false); }, false},
        {"gcd_lat1", [] { return run_gcd("gcd_lat1", 2, Latency::k1, false); }, false},
        {"gcd_lat3", [] { return run_gcd("gcd_lat3", 3, Latency::k3, false); }, false},
        {"gcd_latrand", [] { return run_gcd("gcd_latrand", 4, Latency::kRandom, false); }, false},
        {"gcd_dbg_lat0", [] { return run_gcd("gcd_dbg_lat0", 5, Latency::k0, true); }, false},
        {"gcd_dbg_lat1", [] { return run_gcd("gcd_dbg_lat1", 6, Latency::k1, true); }, false},
        {"gcd_dbg_lat3", [] { return run_gcd("gcd_dbg_lat3", 7, Latency::k3, true); }, false},
        {"gcd_dbg_latrand", [] { return run_gcd("gcd_dbg_latrand", 8, Latency::kRandom, true); }, false},
        {"random_core", [] { return random_core("random_core", 200000); }, false},
        {"timeout_core_m1", [] { return timeout_core("timeout_core_m1", -1, false); }, false},
        {"timeout_core_eq", [] { return timeout_core("timeout_core_eq", 0, false); }, false},
        {"timeout_core_p1", [] { return timeout_core("timeout_core_p1", 1, false); }, false},
        {"timeout_dbg_m1", [] { return timeout_dbg("timeout_dbg_m1", -1); }, false},
        {"timeout_dbg_eq", [] { return timeout_dbg("timeout_dbg_eq", 0); }, false},
        {"timeout_dbg_p1", [] { return timeout_dbg("timeout_dbg_p1", 1); }, false},
        {"timeout_core_dbg_pending_m1", [] { return timeout_core("timeout_core_dbg_pending_m1", -1, true); }, false},
        {"timeout_core_dbg_pending_eq", [] { return timeout_core("timeout_core_dbg_pending_eq", 0, true); }, false},
        {"timeout_core_dbg_pending_p1", [] { return timeout_core("timeout_core_dbg_pending_p1", 1, true); }, false},
        {"be0110_halfword", [] { return be0110_halfword(); }, false},
        {"hold_addr_change", [] { return hold_break("hold_addr_change", HoldBreak::kAddress); }, false},
        {"hold_we_change", [] { return hold_break("hold_we_change", HoldBreak::kEnables); }, false},
        {"hold_drop", [] { return hold_break("hold_drop", HoldBreak::kDrop); }, false},
        {"reset_mid_pause", [] { return reset_mid_pause(); }, false},
        {"reset_mid_dbg", [] { return reset_mid_dbg(); }, false},
        {"same_word_write", [] { return same_word_write(); }, false},
        {"dbg_back_to_back", [] { return dbg_back_to_back(); }, false},
        {"dbg_behind_stalled_core", [] { return dbg_behind_stalled_core(); }, false},
        {"gcd_heavy_dbg", [] { return dbg_latency("gcd_heavy_dbg", true); }, false},
        {"dbg_latency_random", [] { return dbg_latency("dbg_latency_random", false); }, false},
        {"fault_illegal_be_core", [] { return fault_readout("fault_illegal_be_core", kFaultIllegalBe, Master::kCore, false); }, false},
        {"fault_alias_core", [] { return fault_readout("fault_alias_core", kFaultAlias, Master::kCore, false); }, false},
        {"fault_protocol_core", [] { return fault_readout("fault_protocol_core", kFaultProtocol, Master::kCore, false); }, false},
        {"fault_timeout_core", [] { return fault_readout("fault_timeout_core", kFaultTimeout, Master::kCore, false); }, false},
        {"fault_illegal_be_dbg", [] { return fault_readout("fault_illegal_be_dbg", kFaultIllegalBe, Master::kDbg, false); }, false},
        {"fault_alias_dbg", [] { return fault_readout("fault_alias_dbg", kFaultAlias, Master::kDbg, false); }, false},
        {"fault_timeout_dbg", [] { return fault_readout("fault_timeout_dbg", kFaultTimeout, Master::kDbg, false); }, false},
        {"fault_protected_core", [] { return fault_readout("fault_protected_core", kFaultProtected, Master::kCore, false); }, true},
        {"fault_protected_dbg", [] { return fault_readout("fault_protected_dbg", kFaultProtected, Master::kDbg, false); }, true},
        {"rearm_second_fault", [] { return fault_readout("rearm_second_fault", kFaultIllegalBe, Master::kCore, true); }, false},
        {"masked_codes", [] { return masked_codes(); }, false},
        {"gcd_trace_readout", [] { return gcd_trace_readout(); }, false},
        {"idle_after_reset", [] { return idle_after_reset(); }, false},
        {"regs_identity", [] { return regs_identity(); }, false},
        {"gcd_protect", [] { return run_gcd("gcd_protect", 9, Latency::kRandom, true); }, true},
        {"random_core_protect", [] { return random_core("random_core_protect", 50000); }, true},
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
    const bool protect_build = harness_params().protect_top != 0;
    const std::vector<TestCase> tests = all_tests();
    if (argc < 2) {
        std::printf("usage: %s <test>|--list [+verilator+...]\n", argv[0]);
        return 2;
    }
    if (std::strcmp(argv[1], "--list") == 0) {
        for (const TestCase& test : tests) {
            if (test.protect_only == protect_build) std::printf("%s\n", test.name);
        }
        return 0;
    }
    for (const TestCase& test : tests) {
        if (std::strcmp(argv[1], test.name) != 0) continue;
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
