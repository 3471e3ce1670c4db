// Block-level tests of kite_scrub: measured targets, random traffic on fixed seeds, the named
// corner cases, the GCD routine on the instruction-set model; each runs in a process of its own.
#include <algorithm>
#include <chrono>
#include <climits>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <fstream>
#include <functional>
#include <iterator>
#include <numeric>
#include <sstream>
#include <string>
#include <vector>

#include "ks_bench.h"
#include "mips_iss.h"

#ifndef HARNESS_MODEL_ONLY
#include "verilated.h"
#endif

#ifndef HARNESS_CASES_DIR
#define HARNESS_CASES_DIR "tests/cases"
#endif

using namespace ks;

namespace {

// The default build, the small one (RAM_BYTES_LOG2 6), and the two ends of the legal range.
enum BuildKind : unsigned { kBuildDefault = 1, kBuildSmall = 2, kBuildMin = 4, kBuildMax = 8 };
unsigned build_kind() {
    switch (harness_params().ram_bytes_log2) {
    case 13: return kBuildDefault;
    case 4: return kBuildMin;
    case 18: return kBuildMax;
    default: return kBuildSmall;
    }
}

uint32_t words() { return harness_params().words(); }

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

// T_pass of the specification's full-pass bound.
uint64_t pass_bound(uint32_t interval, uint32_t force_after) {
    return uint64_t(words()) * ((interval > 1 ? interval : 1) + force_after);
}

// Reset, then the RAM made clean and known: by the init engine after reset, or (INIT_ON_RESET
// 0) by an init command. The master is idle meanwhile.
bool bring_up(Bench& bench) {
    if (!bench.reset(1)) return false;
    if (harness_params().init_on_reset == 0) {
        if (!bench.apb_write(kRegCtrl, 0xF | kCtrlInitBit)) return false;
    }
    if (!bench.run_until(words() * 8 + 100, [&] { return bench.out.init_done && bench.in.rst == false; })) return false;
    if (!bench.all_known()) return bench.fail("RAM not all written by init");
    if (bench.count_error_lanes(1) + bench.count_error_lanes(2) != 0) return bench.fail("RAM not clean after init");
    return true;
}

// Back-door flip of one or two bits of a lane, chosen at random.
uint16_t random_mask(Rng& rng, int bits) {
    const int first = static_cast<int>(rng.range(0, 12));
    uint16_t mask = static_cast<uint16_t>(1u << first);
    if (bits == 2) {
        int second = first;
        while (second == first) second = static_cast<int>(rng.range(0, 12));
        mask |= static_cast<uint16_t>(1u << second);
    }
    return mask;
}

bool read_reg(Bench& bench, uint32_t addr, uint32_t& value) { return bench.apb_read(addr, value); }

bool expect_reg(Bench& bench, uint32_t addr, uint32_t want, const char* what) {
    uint32_t got = 0;
    if (!bench.apb_read(addr, got)) return false;
    if (got != want) {
        char text[160];
        std::snprintf(text, sizeof text, "%s: register 0x%03x reads 0x%08x, expected 0x%08x", what, addr, got, want);
        return bench.fail(text);
    }
    return true;
}

// ---------------------------------------------------------------------------------------------
// Reset and registers.

// From random initial state, one reset cycle: every output agrees with the model's reset
// state from the first cycle after the reset edge, over 100 seeds.
bool idle_after_reset() {
    int idle = 0;
    const int seeds = 100;
    for (int seed = 1; seed <= seeds; ++seed) {
        Bench bench("idle_after_reset", 1000 + seed);
        RandomMasterConfig config;
        bench.master.reset(new RandomMaster(bench.params, config, seed));
        if (!bench.reset(1)) return false;
        if (!bench.model.idle()) return bench.fail("model not idle after reset");
        // The first cycle after the reset edge is compared inside run().
        if (!bench.run(64)) return false;
        ++idle;
    }
    figure("seeds idle within 1 cycle of reset (random initial state)", idle, "of 100", idle == seeds);
    return idle == seeds;
}

bool regs_identity() {
    Bench bench("regs_identity", 21);
    // Writes only, every cycle: no read, so nothing is counted while the reset values are
    // read, and scrub reads wait for FORCE_AFTER.
    RandomMasterConfig config;
    config.p_gap = 0;
    config.p_read = 0;
    bench.master.reset(new RandomMaster(bench.params, config, 5));
    bench.apb.poll = false;
    if (!bench.reset(1)) return false;
    const uint32_t init = harness_params().init_on_reset;
    const uint32_t config_value = uint32_t(harness_params().ram_bytes_log2) | (init << 8);
    struct Reset {
        uint32_t addr;
        uint32_t value;
    };
    const Reset resets[] = {{kRegId, 0x4B530100u}, {kRegConfig, config_value}, {kRegCtrl, 0xF},
                            {kRegTiming, 0x00FF0000u}, {kRegCeThreshold, 0}, {kRegStatus, init << 8},
                            {kRegCeCount, 0}, {kRegUeCount, 0}, {kRegCeAddr, 0}, {kRegCeInfo, 0},
                            {kRegUeAddr, 0}, {kRegUeInfo, 0}, {kRegPassCount, 0}, {kRegScrubAddr, 0},
                            {kRegWbDone, 0}, {kRegWbDropped, 0}, {kRegInject, 0},
                            {kRegScrubStart, 0}, {kRegScrubEnd, words() - 1}};
    int checked = 0;
    for (const Reset& reg : resets) {
        if (!expect_reg(bench, reg.addr, reg.value, "reset value")) return false;
        ++checked;
    }
    // paddr[1:0] are ignored.
    if (!expect_reg(bench, kRegId | 3, 0x4B530100u, "ID with address bits 1..0 set")) return false;
    // Read-only registers ignore writes.
    for (uint32_t addr : {kRegId, kRegConfig, kRegCeAddr, kRegCeInfo, kRegUeAddr, kRegUeInfo, kRegScrubAddr}) {
        uint32_t before = 0;
        if (!bench.apb_read(addr, before)) return false;
        bool err = true;
        if (!bench.apb_write(addr, 0xFFFFFFFFu, &err)) return false;
        if (err) return bench.fail("PSLVERR on a write to a read-only register");
        if (addr != kRegScrubAddr && !expect_reg(bench, addr, before, "read-only after a write")) return false;
    }
    // Field widths of the read-write registers.
    struct Rw {
        uint32_t addr;
        uint32_t write;
        uint32_t read;
    };
    // CTRL: INIT (bit 8) and PASS_START (bit 9) are commands and read 0; an all-ones write
    // without INIT is also a pass command, so it is followed by a write that leaves one-pass mode.
    const Rw rws[] = {{kRegCtrl, 0xFFFFFEFFu, 0x3F}, {kRegCtrl, 0x0, 0x0}, {kRegCtrl, 0x5, 0x5},
                      {kRegCtrl, 0x30, 0x30}, {kRegCtrl, 0x0, 0x0},
                      {kRegScrubStart, 0xFFFFFFFFu, words() - 1}, {kRegScrubStart, 0x3, 0x3},
                      {kRegScrubEnd, 0xFFFF0000u, 0x0}, {kRegScrubEnd, 0xFFFFFFFFu, words() - 1},
                      {kRegTiming, 0xFFFFFFFFu, 0xFFFFFFFFu}, {kRegTiming, 0x00030002u, 0x00030002u},
                      {kRegCeThreshold, 0xFFFFFFFFu, 0xFFFF}, {kRegCeThreshold, 0x1234, 0x1234},
                      {kRegInject, 0x7FFFFFFFu, 0x00031FFFu}, {kRegInject, 0x0, 0x0}};
    for (const Rw& rw : rws) {
        if (!bench.apb_write(rw.addr, rw.write)) return false;
        if (!expect_reg(bench, rw.addr, rw.read, "read-write field")) return false;
        ++checked;
    }
    if (!bench.apb_write(kRegCtrl, 0xF)) return false;
    // Unmapped offsets: PSLVERR, read data zero, writes without effect.
    int unmapped = 0;
    for (uint32_t addr : {0x04Cu, 0x050u, 0x080u, 0x100u, 0x800u, 0xFFCu}) {
        uint32_t value = 1;
        bool err = false;
        if (!bench.apb_read(addr, value, &err)) return false;
        if (!err || value != 0) return bench.fail("unmapped read without PSLVERR or with data");
        if (!bench.apb_write(addr, 0xFFFFFFFFu, &err)) return false;
        if (!err) return bench.fail("unmapped write without PSLVERR");
        ++unmapped;
    }
    if (!expect_reg(bench, kRegCtrl, 0xF, "CTRL after unmapped writes")) return false;
    if (!expect_reg(bench, kRegTiming, 0x00030002u, "TIMING after unmapped writes")) return false;
    figure("registers at their reset value and field width", checked, "checks", checked == 34);
    figure("unmapped offsets answered with PSLVERR", unmapped, "of 6", unmapped == 6);
    return true;
}

// ---------------------------------------------------------------------------------------------
// Init engine.

// After reset (INIT_ON_RESET 1) or on command: one word a cycle with a zero-wait RAM, the
// master paused throughout, init_done N cycles after the start, every word zero after.
bool init_timing() {
    Bench bench("init_timing", 31);
    RandomMasterConfig config;
    config.p_gap = 0;
    bench.master.reset(new RandomMaster(bench.params, config, 6));
    if (!bench.reset(1)) return false;
    uint64_t start = bench.cycle;
    if (harness_params().init_on_reset == 0) {
        // In the reset cycle itself the outputs still show the state from before.
        if (!bench.run(1)) return false;
        if (bench.out.init_done != true) return bench.fail("init_done low after reset with INIT_ON_RESET 0");
        bench.apb.poll = false;
        ApbOp op;
        op.write = true;
        op.addr = kRegCtrl;
        op.wdata = 0xF | kCtrlInitBit;
        bool done = false;
        op.done = [&](uint32_t, bool) { done = true; };
        bench.apb.queue.push_back(op);
        if (!bench.run_until(10, [&] { return done; })) return false;
        start = bench.cycle;   // init active from the cycle after the command
        bench.apb.poll = true;
    }
    uint64_t paused_in_init = 0;
    bench.on_cycle = [&] {
        if (!bench.out.init_done && bench.in.mem_req && !bench.out.mem_grant) ++paused_in_init;
    };
    if (!bench.run_until(words() * 2, [&] { return bench.out.init_done; })) return false;
    // init_done is sampled at the end of the cycle it is first high in.
    const uint64_t cycles = bench.cycle - 1 - start;
    bench.on_cycle = nullptr;
    figure("init cycles, zero-wait RAM (target N)", double(cycles), "cycles", cycles == words());
    figure("master paused in every init cycle", double(paused_in_init), "cycles", paused_in_init == words());
    uint64_t nonzero = 0;
    for (uint32_t word = 0; word < words(); ++word) nonzero += bench.ram.word(word) != 0;
    figure("RAM words not zero after init", double(nonzero), "words", nonzero == 0);
    // Again by command, with wait states.
    bench.ram.mode = GrantMode::kRandom;
    bench.ram.latency_lo = 0;
    bench.ram.latency_hi = 3;
    for (uint32_t word = 0; word < words(); ++word) bench.load_word(word, 0xDEADBEEFu ^ word);
    if (!bench.apb_write(kRegCtrl, 0xF | kCtrlInitBit)) return false;
    if (!bench.run_until(words() * 8, [&] { return bench.out.init_done; })) return false;
    nonzero = 0;
    for (uint32_t word = 0; word < words(); ++word) nonzero += bench.ram.word(word) != 0;
    figure("RAM words not zero after a commanded init, wait states 0..3", double(nonzero), "words", nonzero == 0);
    return cycles == words() && paused_in_init == words() && nonzero == 0;
}

// Reset in the middle of init: with INIT_ON_RESET 1 init restarts from word 0 and takes N
// cycles again; with 0 it ends (init_done high after the reset).
bool reset_during_init() {
    Bench bench("reset_during_init", 32);
    RandomMasterConfig config;
    config.p_gap = 0.3;
    bench.master.reset(new RandomMaster(bench.params, config, 7));
    if (!bench.reset(1)) return false;
    if (harness_params().init_on_reset == 0) {
        if (!bench.apb_write(kRegCtrl, 0xF | kCtrlInitBit)) return false;
    }
    if (!bench.run(words() / 2)) return false;
    if (bench.out.init_done) return bench.fail("init over too early");
    if (!bench.reset(2)) return false;
    const uint64_t start = bench.cycle;
    if (harness_params().init_on_reset == 0) {
        const bool done = bench.out.init_done;
        figure("init_done after a reset during init, INIT_ON_RESET 0", done, "level", done);
        return done;
    }
    uint32_t first_addr = 0xFFFFFFFFu;
    bench.on_cycle = [&] {
        if (first_addr == 0xFFFFFFFFu && bench.decision.owner == kOwnerInit) first_addr = bench.out.ram_addr;
    };
    if (!bench.run_until(words() * 2, [&] { return bench.out.init_done; })) return false;
    const uint64_t cycles = bench.cycle - 1 - start;
    figure("init restart address after a reset during init", first_addr, "word", first_addr == 0);
    figure("init cycles after the reset (target N)", double(cycles), "cycles", cycles == words());
    uint64_t nonzero = 0;
    for (uint32_t word = 0; word < words(); ++word) nonzero += bench.ram.word(word) != 0;
    figure("RAM words not zero after the restarted init", double(nonzero), "words", nonzero == 0);
    return first_addr == 0 && cycles == words() && nonzero == 0;
}

// ---------------------------------------------------------------------------------------------
// Scrub engine targets.

// Full master load, zero-wait RAM, no write-back: pass intervals within the bound, at most one
// pause cycle per forced scrub read.
bool pass_bound_case(const char* name, uint32_t interval, uint32_t force_after, int passes, uint64_t seed) {
    Bench bench(name, seed);
    if (!bring_up(bench)) return false;
    if (!bench.apb_write(kRegTiming, interval | (force_after << 16))) return false;
    RandomMasterConfig config;
    config.p_gap = 0;
    bench.master.reset(new RandomMaster(bench.params, config, seed));
    bench.zero_wait_accounting = true;
    bench.measure_pass = true;
    const uint64_t bound = pass_bound(interval, force_after);
    const uint64_t start_passes = bench.figures.passes;
    const uint64_t start_writebacks = bench.figures.writebacks;
    if (!bench.run_until(bound * (passes + 2) + 1000,
                         [&] { return bench.figures.passes >= start_passes + passes + 1; })) return false;
    if (bench.figures.writebacks != start_writebacks) return bench.fail("write-back in a pass with no error");
    char label[120];
    std::snprintf(label, sizeof label, "full pass, full load, INTERVAL %u FORCE_AFTER %u (bound %llu)", interval,
                  force_after, (unsigned long long)bound);
    figure(label, double(bench.figures.max_pass_cycles), "cycles", bench.figures.max_pass_cycles <= bound &&
                                                                        bench.figures.max_pass_cycles > 0);
    std::snprintf(label, sizeof label, "pause cycles per forced scrub read (max), INTERVAL %u FORCE_AFTER %u", interval,
                  force_after);
    figure(label, double(bench.figures.max_pauses_per_forced), "cycles", bench.figures.max_pauses_per_forced <= 1);
    return bench.figures.max_pass_cycles <= bound;
}

bool pass_bound_default() { return pass_bound_case("pass_bound_default", 0, 255, 1, 41); }

bool pass_bound_settings() {
    struct Setting {
        uint32_t interval, force_after;
    };
    const Setting settings[] = {{0, 0}, {0, 1}, {1, 3}, {5, 2}, {7, 0}, {2, 9}, {30, 4}};
    bool ok = true;
    uint64_t seed = 42;
    // At 65,536 words a pass of every word takes N x S cycles: one pass and the three
    // settings with S at most 4 there.
    const bool large = build_kind() == kBuildDefault || build_kind() == kBuildMax;
    const uint32_t largest = build_kind() == kBuildMax ? 4 : 12;
    for (const Setting& setting : settings) {
        if (large && std::max(setting.interval, 1u) + setting.force_after > largest) continue;
        ok = pass_bound_case("pass_bound_settings", setting.interval, setting.force_after,
                             large ? 1 : 6, seed++) && ok;
        if (!ok) return false;
    }
    return ok;
}

// Full load with single-bit errors: each write-back in a pass adds at most FORCE_AFTER + 1
// cycles to the bound.
bool pass_bound_writebacks() {
    bool ok = true;
    for (uint32_t force_after : {0u, 2u, 5u}) {
        const uint32_t interval = force_after == 0 ? 2 : 0;
        Bench bench("pass_bound_writebacks", 46 + force_after);
        if (!bring_up(bench)) return false;
        if (!bench.apb_write(kRegTiming, interval | (force_after << 16))) return false;
        RandomMasterConfig config;
        config.p_gap = 0;
        bench.master.reset(new RandomMaster(bench.params, config, 14));
        Rng rng(15);
        uint64_t last_pass = 0, writebacks = 0, passes = 0;
        int64_t worst_slack = INT64_MAX;
        bench.on_cycle = [&] {
            if (rng.chance(0.02)) {
                const uint32_t word = rng.range(0, words() - 1);
                const int lane = static_cast<int>(rng.range(0, 3));
                if (word != bench.out.ram_addr && bench.lane_errors(word, lane) == 0) bench.ram.flip(word, lane, random_mask(rng, 1));
            }
            const bool granted = bench.out.ram_req && bench.in.ram_grant;
            if (granted && bench.decision.owner == kOwnerWriteback) ++writebacks;
            if (granted && bench.decision.owner == kOwnerScrub && bench.out.ram_addr == words() - 1) {
                if (last_pass) {
                    const uint64_t cycles = bench.cycle - last_pass;
                    const uint64_t bound = pass_bound(interval, force_after) + writebacks * (force_after + 1);
                    const int64_t slack = int64_t(bound) - int64_t(cycles);
                    if (slack < worst_slack) worst_slack = slack;
                    ++passes;
                }
                last_pass = bench.cycle;
                writebacks = 0;
            }
        };
        if (!bench.run_until(pass_bound(interval, force_after) * 40 + 100000, [&] { return passes >= 4; })) return false;
        bench.on_cycle = nullptr;
        char label[140];
        std::snprintf(label, sizeof label, "pass with write-backs, INTERVAL %u FORCE_AFTER %u: least slack to the bound",
                      interval, force_after);
        figure(label, double(worst_slack), "cycles", worst_slack >= 0);
        ok = ok && worst_slack >= 0;
    }
    return ok;
}

// First pass after init, full load: within T_pass of the end of init.
bool first_pass_after_init() {
    Bench bench("first_pass_after_init", 43);
    RandomMasterConfig config;
    config.p_gap = 0;
    config.p_read = 0;   // writes only until the RAM is known
    bench.master.reset(new RandomMaster(bench.params, config, 8));
    if (!bench.reset(1)) return false;
    if (harness_params().init_on_reset == 0) {
        if (!bench.apb_write(kRegCtrl, 0xF | kCtrlInitBit)) return false;
    }
    if (!bench.run_until(words() * 4, [&] { return bench.out.init_done; })) return false;
    const uint64_t init_end = bench.cycle - 1;
    const uint64_t start_passes = bench.figures.passes;
    // With INIT_ON_RESET 0 the scrub address is wherever the walk before the command left it.
    const uint64_t bound = pass_bound(0, 255) * (harness_params().init_on_reset ? 1 : 2);
    if (!bench.run_until(bound + 10, [&] { return bench.figures.passes > start_passes; })) return false;
    const uint64_t cycles = bench.cycle_of_last_pass - init_end;
    figure("first pass after init, full load, defaults (bound T_pass)", double(cycles), "cycles", cycles <= bound);
    return cycles <= bound;
}

// Master with idle cycles, zero-wait RAM: scrub reads in idle cycles cost nothing; with
// forcing too, at most one pause per forced scrub read.
bool pause_accounting() {
    bool ok = true;
    // INTERVAL 0 or 1 with FORCE_AFTER 0 gives every cycle to the scrub engine, so the case
    // with no waiting uses INTERVAL 3.
    for (uint32_t force_after : {0xFFFFu, 3u, 0u}) {
        Bench bench("pause_accounting", 44 + force_after);
        if (!bring_up(bench)) return false;
        const uint32_t interval = force_after == 0 ? 3 : 0;
        if (!bench.apb_write(kRegTiming, interval | (force_after << 16))) return false;
        RandomMasterConfig config;
        config.p_gap = 0.3;
        bench.master.reset(new RandomMaster(bench.params, config, 9));
        bench.zero_wait_accounting = true;
        const Figures before = bench.figures;
        if (!bench.run(200000)) return false;
        const uint64_t idle_steals = bench.figures.idle_steals - before.idle_steals;
        const uint64_t forced = bench.figures.forced_steals - before.forced_steals;
        const uint64_t pauses = bench.figures.master_pauses - before.master_pauses;
        char label[120];
        std::snprintf(label, sizeof label, "idle-cycle scrub reads, FORCE_AFTER %u", force_after);
        figure(label, double(idle_steals), "reads", idle_steals > 1000);
        std::snprintf(label, sizeof label, "master pauses behind idle-cycle scrub reads, FORCE_AFTER %u", force_after);
        figure(label, double(bench.figures.pauses_after_idle_steal), "cycles", bench.figures.pauses_after_idle_steal == 0);
        std::snprintf(label, sizeof label, "master pauses per forced scrub read, FORCE_AFTER %u", force_after);
        const double per = forced ? double(pauses) / double(forced) : 0.0;
        figure(label, per, "cycles", pauses <= forced && bench.figures.max_pauses_per_forced <= 1 &&
                                         (force_after != 0xFFFFu || pauses == 0));
        ok = ok && idle_steals > 1000 && pauses <= forced && (force_after != 0xFFFFu || pauses == 0);
    }
    return ok;
}

// Zero added cycles: random master and RAM wait states, random control settings; every
// master request on the port passes unchanged and is granted in the RAM's grant cycle, and
// its read data comes in the next cycle.
bool zero_latency() {
    Bench bench("zero_latency", 45);
    if (!bring_up(bench)) return false;
    RandomMasterConfig config;
    config.p_gap = 0.15;
    config.p_withdraw = 0.02;
    bench.master.reset(new RandomMaster(bench.params, config, 10));
    bench.ram.mode = GrantMode::kRandom;
    bench.ram.latency_lo = 0;
    bench.ram.latency_hi = 3;
    Rng rng(77);
    const uint64_t grants_before = bench.figures.master_grants;
    for (int round = 0; round < 30; ++round) {
        bench.apb_write_async(kRegTiming, rng.range(0, 6) | (rng.range(1, 8) << 16));
        if (!bench.run(15000)) return false;
    }
    const uint64_t grants = bench.figures.master_grants - grants_before;
    figure("master accesses checked for added cycles", double(grants), "accesses", grants >= 100000);
    figure("master accesses with an added cycle", double(bench.figures.added_delay), "accesses",
           bench.figures.added_delay == 0);
    return grants >= 100000 && bench.figures.added_delay == 0;
}

// ---------------------------------------------------------------------------------------------
// Error injection at scale.

// Tracks injected errors from the flip to their end: read (observed), corrected in RAM,
// repaired (doubles, after being reported) or overwritten before any read.
struct InjectionLedger {
    struct Entry {
        int lane = 0;
        int bits = 0;
        bool observed = false;
    };
    std::vector<std::vector<Entry>> by_word;
    std::vector<uint32_t> recheck;
    uint64_t outstanding = 0;
    uint64_t injected[3] = {};
    uint64_t observed[3] = {};
    uint64_t corrected = 0;     // singles read, then gone from RAM
    uint64_t reported = 0;      // doubles read, then repaired
    uint64_t overwritten = 0;   // written before any read
    explicit InjectionLedger(uint32_t words) : by_word(words) {}

    bool busy(uint32_t word, int lane) const {
        for (const Entry& entry : by_word[word]) {
            if (entry.lane == lane) return true;
        }
        return false;
    }
    void add(uint32_t word, int lane, int bits) {
        by_word[word].push_back(Entry{lane, bits, false});
        ++injected[bits];
        ++outstanding;
    }
    // A granted read of the word in this cycle: every error still there is observed.
    void on_read(Bench& bench, uint32_t word) {
        for (Entry& entry : by_word[word]) {
            if (!entry.observed && bench.lane_errors(word, entry.lane) == entry.bits) {
                entry.observed = true;
                ++observed[entry.bits];
            }
        }
        if (!by_word[word].empty()) recheck.push_back(word);
    }
    void on_write(uint32_t word) {
        if (!by_word[word].empty()) recheck.push_back(word);
    }
    // After the edge: settle the entries of the words accessed in the last cycle.
    bool settle(Bench& bench) {
        std::vector<uint32_t> words_now;
        words_now.swap(recheck);
        for (uint32_t word : words_now) {
            auto& entries = by_word[word];
            for (size_t i = 0; i < entries.size();) {
                Entry& entry = entries[i];
                const int errors = bench.lane_errors(word, entry.lane);
                bool done = false;
                if (errors == 0) {
                    if (entry.observed && entry.bits == 1) ++corrected;
                    else if (!entry.observed) ++overwritten;
                    else ++reported;   // a double overwritten by the master after its report
                    done = true;
                } else if (entry.observed && entry.bits == 2) {
                    // Reported: repaired through the back door so it is not read again.
                    bench.ram.set_lane(word, entry.lane, encode(static_cast<uint8_t>(bench.shadow[word] >> (8 * entry.lane))));
                    ++reported;
                    done = true;
                } else if (errors != entry.bits) {
                    // Rewritten by a master write that took a register injection.
                    ++overwritten;
                    done = true;
                }
                if (done) {
                    entries[i] = entries.back();
                    entries.pop_back();
                    --outstanding;
                } else {
                    ++i;
                }
            }
        }
        return true;
    }
};

bool inject_errors() {
    Bench bench("inject_errors", 51);
    if (!bring_up(bench)) return false;
    if (!bench.apb_write(kRegTiming, 0 | (6u << 16))) return false;
    RandomMasterConfig config;
    config.p_gap = 0.4;
    config.p_read = 0.5;
    config.word_hi = words() / 8 - 1;   // the master keeps to one eighth of the RAM
    bench.master.reset(new RandomMaster(bench.params, config, 11));
    bench.ram.mode = GrantMode::kRandom;
    bench.ram.latency_lo = 0;
    bench.ram.latency_hi = 1;
    const Tally base = bench.model.tally();
    const Figures start = bench.figures;
    InjectionLedger ledger(words());
    Rng rng(52);
    bool injecting = true;
    uint64_t register_injections = 0;
    uint64_t taken_seen = bench.inject_taken;
    uint32_t last_write_word = 0;
    uint64_t count_checks = 0;
    uint64_t count_base_ce = 0, count_base_ue = 0;
    bool counts_known = false;
    bool count_due = false;
    const uint64_t target = 100000;
    bench.on_cycle = [&] {
        if (!ledger.settle(bench)) return;
        if (bench.inject_taken != taken_seen) {
            // Last cycle's master write took the register injection: one error in that lane.
            taken_seen = bench.inject_taken;
            ledger.add(last_write_word, bench.inject_lane, 1);
            ++register_injections;
        }
        const bool granted = bench.out.ram_req && bench.in.ram_grant;
        const uint32_t port_word = bench.out.ram_addr;
        if (granted) {
            if (bench.out.ram_we == 0) ledger.on_read(bench, port_word);
            else ledger.on_write(port_word);
            if (bench.out.ram_we != 0) last_write_word = port_word;
        }
        if (!injecting) return;
        if (ledger.outstanding < 600 && rng.chance(0.2)) {
            const uint32_t word = rng.range(0, words() - 1);
            const int lane = static_cast<int>(rng.range(0, 3));
            if (word != port_word && !ledger.busy(word, lane) && bench.lane_errors(word, lane) == 0) {
                const int bits = rng.chance(0.3) ? 2 : 1;
                bench.ram.flip(word, lane, random_mask(rng, bits));
                ledger.add(word, lane, bits);
            }
        }
        if (bench.inject_mask == 0 && bench.apb.idle() && rng.chance(0.002)) {
            const int lane = static_cast<int>(rng.range(0, 3));
            const uint16_t mask = random_mask(rng, 1);
            ApbOp op;
            op.write = true;
            op.addr = kRegInject;
            op.wdata = mask | (uint32_t(lane) << 16) | kInjectArmBit;
            op.done = [&bench, mask, lane](uint32_t, bool) {
                bench.inject_mask = mask;
                bench.inject_lane = lane;
            };
            bench.apb.queue.push_back(op);
        }
        // Now and then: the counts against the bench's own tally, then cleared so they never
        // saturate. A read returns the count as of its setup cycle.
        if (bench.cycle % 30000 == 0) count_due = true;
        if (count_due && bench.apb.idle()) {
            count_due = false;
            ApbOp read_ce;
            read_ce.addr = kRegCeCount;
            read_ce.done = [&](uint32_t value, bool) {
                const uint64_t want = bench.cum_ce(bench.cycle - 2) - count_base_ce;
                if (counts_known && value != want) {
                    char text[120];
                    std::snprintf(text, sizeof text, "CE_COUNT %u, expected %llu", value, (unsigned long long)want);
                    bench.fail(text);
                }
                ++count_checks;
            };
            ApbOp read_ue;
            read_ue.addr = kRegUeCount;
            read_ue.done = [&](uint32_t value, bool) {
                const uint64_t want = bench.cum_ue(bench.cycle - 2) - count_base_ue;
                if (counts_known && value != want) {
                    char text[120];
                    std::snprintf(text, sizeof text, "UE_COUNT %u, expected %llu", value, (unsigned long long)want);
                    bench.fail(text);
                }
            };
            ApbOp clear_ce;
            clear_ce.write = true;
            clear_ce.addr = kRegCeCount;
            clear_ce.done = [&](uint32_t, bool) {
                count_base_ce = bench.cum_ce(bench.cycle - 1);
            };
            ApbOp clear_ue;
            clear_ue.write = true;
            clear_ue.addr = kRegUeCount;
            clear_ue.done = [&](uint32_t, bool) {
                count_base_ue = bench.cum_ue(bench.cycle - 1);
                counts_known = true;
            };
            bench.apb.queue.push_back(read_ce);
            bench.apb.queue.push_back(read_ue);
            bench.apb.queue.push_back(clear_ce);
            bench.apb.queue.push_back(clear_ue);
        }
    };
    // Clear the counts first, so every later read is checked.
    bench.apb_write_async(kRegCeCount, 0);
    if (!bench.run_until(20000000, [&] {
            // An error overwritten before any read exercises nothing: the target counts the
            // injections that reached a read.
            return ledger.observed[1] + ledger.observed[2] >= target && bench.cycle % 30000 == 100;
        })) return false;
    // Quiet end: no new errors, the master idle, until every error is resolved.
    injecting = false;
    bench.master.reset(new IdleMaster(12));
    if (!bench.run_until(uint64_t(words()) * 12, [&] { return ledger.outstanding == 0 && bench.apb.idle(); })) {
        return false;
    }
    if (!bench.run(words() * 3)) return false;
    bench.on_cycle = nullptr;
    const uint64_t injections = ledger.injected[1] + ledger.injected[2];
    const uint64_t ce_tally = bench.model.tally().ce_lanes - base.ce_lanes;
    const uint64_t ue_tally = bench.model.tally().ue_lanes - base.ue_lanes;
    const uint64_t ce_expected = bench.figures.ce_expected - start.ce_expected;
    const uint64_t ue_expected = bench.figures.ue_expected - start.ue_expected;
    figure("injections (single and double bit, back door and INJECT)", double(injections), "errors",
           injections >= target);
    std::printf("  single %llu (INJECT register %llu), double %llu; overwritten before a read %llu\n",
                (unsigned long long)ledger.injected[1], (unsigned long long)register_injections,
                (unsigned long long)ledger.injected[2], (unsigned long long)ledger.overwritten);
    const uint64_t singles_read = ledger.observed[1];
    const uint64_t doubles_read = ledger.observed[2];
    figure("injected errors read (single and double bit)", double(singles_read + doubles_read), "errors",
           singles_read + doubles_read >= target);
    figure("single-bit errors read, corrected in RAM afterwards", double(ledger.corrected), "errors",
           ledger.corrected == singles_read && singles_read > 0);
    figure("single-bit errors read (every one counted)", double(singles_read), "errors", singles_read > 0);
    figure("double-bit errors read, reported (never miscorrected)", double(ledger.reported), "errors",
           ledger.reported >= doubles_read && doubles_read > 0);
    figure("correctable lanes counted by the design's model vs the bench's tally", double(ce_tally), "lanes",
           ce_tally == ce_expected);
    figure("uncorrectable lanes counted by the design's model vs the bench's tally", double(ue_tally), "lanes",
           ue_tally == ue_expected);
    figure("CE_COUNT and UE_COUNT reads against the bench's tally", double(count_checks), "reads", count_checks > 3);
    figure("lanes left with an error after the quiet passes", double(bench.count_error_lanes(1) + bench.count_error_lanes(2)),
           "lanes", bench.count_error_lanes(1) + bench.count_error_lanes(2) == 0);
    figure("master read lanes corrected / flagged uncorrectable", double(bench.figures.master_lanes_corrected), "lanes",
           bench.figures.master_lanes_corrected > 0 && bench.figures.master_lanes_flagged > 0);
    return injections >= target && singles_read + doubles_read >= target && ledger.corrected == singles_read &&
           ledger.reported >= doubles_read && ce_tally == ce_expected &&
           ue_tally == ue_expected && bench.count_error_lanes(1) == 0 && bench.count_error_lanes(2) == 0 &&
           count_checks > 3 && !bench.failed();
}

// ---------------------------------------------------------------------------------------------
// Random traffic on the fixed seeds: master with withdrawals, RAM wait states and stuck
// windows, random register writes (control, status clears, count clears, init commands,
// injections), back-door bit flips and resets in operation.
bool random_seed(uint64_t seed, uint64_t cycles) {
    Bench bench("random_seed_" + std::to_string(seed), seed);
    if (!bring_up(bench)) return false;
    RandomMasterConfig config;
    config.p_gap = 0.25;
    config.p_withdraw = 0.05;
    auto* master = new RandomMaster(bench.params, config, seed * 3 + 1);
    bench.master.reset(master);
    Rng rng(seed * 5 + 2);
    const Tally base = bench.model.tally();
    const Figures start = bench.figures;
    uint64_t resets = 0, flips = 0, init_commands = 0, stuck_windows = 0, register_writes = 0;
    uint64_t stuck_until = 0;
    bench.on_cycle = [&] {
        // RAM timing changes now and then.
        if (bench.cycle >= stuck_until && bench.ram.mode == GrantMode::kNever) bench.ram.mode = GrantMode::kRandom;
        if (rng.chance(0.0005)) {
            switch (rng.range(0, 4)) {
            case 0: bench.ram.mode = GrantMode::kFixed; bench.ram.latency = 0; break;
            case 1: bench.ram.mode = GrantMode::kFixed; bench.ram.latency = rng.range(1, 3); break;
            case 2: bench.ram.mode = GrantMode::kRandom; bench.ram.latency_lo = 0; bench.ram.latency_hi = 4; break;
            case 3: bench.ram.mode = GrantMode::kStuckHigh; break;
            default:
                bench.ram.mode = GrantMode::kNever;
                stuck_until = bench.cycle + rng.range(5, 60);
                ++stuck_windows;
                break;
            }
        }
        // Back-door flips of one or two bits in a clean lane.
        if (rng.chance(0.01)) {
            const uint32_t word = rng.range(0, words() - 1);
            const int lane = static_cast<int>(rng.range(0, 3));
            if (word != bench.out.ram_addr && bench.lane_errors(word, lane) == 0) {
                bench.ram.flip(word, lane, random_mask(rng, rng.chance(0.3) ? 2 : 1));
                ++flips;
            }
        }
        // Register writes.
        if (bench.apb.idle() && rng.chance(0.004)) {
            ApbOp op;
            op.write = true;
            ++register_writes;
            switch (rng.range(0, 9)) {
            case 0: op.addr = kRegCtrl; op.wdata = rng.u32() & 0xF; op.wdata |= rng.chance(0.8) ? 1 : 0; break;
            case 1: op.addr = kRegTiming; op.wdata = rng.range(0, 8) | (rng.range(0, 12) << 16); break;
            case 2: op.addr = kRegCeThreshold; op.wdata = rng.range(0, 40); break;
            case 3: op.addr = kRegStatus; op.wdata = rng.u32(); break;
            case 4: op.addr = kRegCeCount + 4 * rng.range(0, 1); op.wdata = rng.u32(); break;
            case 5: op.addr = kRegPassCount + 8 * rng.range(0, 2); op.wdata = 0; break;
            case 6:
                // Init commands are rare: each takes the RAM for N cycles.
                op.addr = kRegCtrl;
                op.wdata = 0xF;
                if (rng.chance(0.1)) {
                    op.wdata |= kCtrlInitBit;
                    ++init_commands;
                }
                break;
            case 7: {
                if (bench.inject_mask != 0) { op.addr = kRegTiming; op.wdata = 0x00040000u; break; }
                const int lane = static_cast<int>(rng.range(0, 3));
                const uint16_t mask = random_mask(rng, rng.chance(0.3) ? 2 : 1);
                op.addr = kRegInject;
                op.wdata = mask | (uint32_t(lane) << 16) | kInjectArmBit;
                op.done = [&bench, mask, lane](uint32_t, bool) {
                    bench.inject_mask = mask;
                    bench.inject_lane = lane;
                };
                break;
            }
            case 8: op.addr = kRegWbDone + 4 * rng.range(0, 1); op.wdata = 0; break;
            default: op.addr = 0x044 + 4 * rng.range(0, 100); op.wdata = rng.u32(); break;
            }
            bench.apb.queue.push_back(op);
        }
    };
    for (uint64_t done = 0; done < cycles;) {
        const uint64_t chunk = rng.range(2000, 12000);
        if (!bench.run(chunk)) return false;
        done += chunk;
        if (rng.chance(0.5)) {
            // Reset in operation, 1 to 3 cycles; the master keeps running. An armed injection
            // is cleared by the reset.
            if (!bench.reset(static_cast<int>(rng.range(1, 3)))) return false;
            bench.inject_mask = 0;
            ++resets;
        }
    }
    bench.on_cycle = nullptr;
    // Lanes with three or more wrong bits (an injection on a flipped lane) are not in the
    // bench's tally; the model counts whatever the RAM returns.
    const uint64_t ce_tally = bench.model.tally().ce_lanes - base.ce_lanes;
    const uint64_t ue_tally = bench.model.tally().ue_lanes - base.ue_lanes;
    const uint64_t ce_expected = bench.figures.ce_expected - start.ce_expected;
    const uint64_t ue_expected = bench.figures.ue_expected - start.ue_expected;
    std::printf("  seed %llu: %llu cycles, %llu resets, %llu flips, %llu register writes (%llu init), %llu stuck "
                "windows, %llu master requests (%llu withdrawn), %llu write-backs, %llu polled reads\n",
                (unsigned long long)seed, (unsigned long long)bench.cycle, (unsigned long long)resets,
                (unsigned long long)flips, (unsigned long long)register_writes, (unsigned long long)init_commands,
                (unsigned long long)stuck_windows, (unsigned long long)master->requests,
                (unsigned long long)master->withdrawn, (unsigned long long)bench.figures.writebacks,
                (unsigned long long)bench.apb.polled_reads);
    char label[120];
    std::snprintf(label, sizeof label, "seed %llu: correctable lanes, model vs bench tally", (unsigned long long)seed);
    figure(label, double(ce_tally), "lanes", ce_tally == ce_expected);
    std::snprintf(label, sizeof label, "seed %llu: uncorrectable lanes, model vs bench tally", (unsigned long long)seed);
    figure(label, double(ue_tally), "lanes", ue_tally == ue_expected);
    return ce_tally == ce_expected && ue_tally == ue_expected;
}

bool random_seeds() {
    const std::vector<uint64_t> seeds = load_seeds();
    if (seeds.empty()) {
        std::printf("FAIL no seeds in the seed list\n");
        return false;
    }
    const uint64_t cycles = build_kind() == kBuildDefault ? 120000 : 60000;
    for (uint64_t seed : seeds) {
        if (!random_seed(seed, cycles)) return false;
    }
    figure("random seeds run against the model", double(seeds.size()), "seeds", true);
    return true;
}

// Counters at their limits: the gap and starvation counts at 65535 (INTERVAL and FORCE_AFTER
// at their largest), and every count saturating at 65535 under a constant stream of errors.
bool counter_limits() {
    Bench bench("counter_limits", 62);
    if (!bring_up(bench)) return false;
    // Idle master: scrub reads INTERVAL cycles apart.
    if (!bench.apb_write(kRegTiming, 0xFFFFu | (0xFFFFu << 16))) return false;
    std::vector<uint64_t> reads;
    bench.on_cycle = [&] {
        if (bench.decision.owner == kOwnerScrub && bench.in.ram_grant) reads.push_back(bench.cycle);
    };
    if (!bench.run_until(300000, [&] { return reads.size() >= 3; })) return false;
    const uint64_t idle_spacing = reads[2] - reads[1];
    figure("scrub read spacing, idle master, INTERVAL 65535", double(idle_spacing), "cycles", idle_spacing == 65535);
    // Full load: forced after FORCE_AFTER cycles of starvation.
    if (!bench.apb_write(kRegTiming, 0 | (0xFFFFu << 16))) return false;
    RandomMasterConfig config;
    config.p_gap = 0;
    bench.master.reset(new RandomMaster(bench.params, config, 16));
    reads.clear();
    if (!bench.run_until(300000, [&] { return reads.size() >= 3; })) return false;
    const uint64_t forced_spacing = reads[2] - reads[1];
    figure("scrub read spacing, full load, FORCE_AFTER 65535", double(forced_spacing), "cycles",
           forced_spacing == 1 + 65535);
    bench.on_cycle = nullptr;
    bench.master.reset(new IdleMaster(17));
    if (!bench.apb_write(kRegTiming, 0)) return false;
    if (!bench.apb_write(kRegCeThreshold, 0xFFFF)) return false;
    // A constant stream of single and double errors until every count has saturated.
    Rng rng(18);
    bench.on_cycle = [&] {
        for (int i = 0; i < 4; ++i) {
            const uint32_t word = rng.range(0, words() - 1);
            const int lane = static_cast<int>(rng.range(0, 3));
            if (word != bench.out.ram_addr && bench.lane_errors(word, lane) == 0) {
                bench.ram.flip(word, lane, random_mask(rng, rng.chance(0.1) ? 2 : 1));
            }
        }
        // Doubles are repaired now and then so the singles keep coming.
        if (rng.chance(0.05)) {
            const uint32_t word = rng.range(0, words() - 1);
            if (word != bench.out.ram_addr) bench.load_word(word, bench.shadow[word]);
        }
    };
    const uint64_t cycles = build_kind() == kBuildSmall ? 400000 : 600000;
    if (!bench.run(cycles)) return false;
    bench.on_cycle = nullptr;
    // The small RAM completes a pass in 16 cycles without errors: enough passes to saturate.
    if (build_kind() == kBuildSmall) {
        for (uint32_t word = 0; word < words(); ++word) bench.load_word(word, bench.shadow[word]);
        if (!bench.run(uint64_t(words()) * 66000)) return false;
    }
    uint32_t value = 0;
    int saturated = 0;
    for (uint32_t addr : {kRegCeCount, kRegUeCount, kRegWbDone, kRegWbDropped, kRegPassCount}) {
        if (!read_reg(bench, addr, value)) return false;
        if (addr == kRegPassCount && build_kind() != kBuildSmall) continue;
        if (value != 0xFFFF) {
            char text[96];
            std::snprintf(text, sizeof text, "count at 0x%03x is 0x%x, not saturated", addr, value);
            return bench.fail(text);
        }
        ++saturated;
    }
    uint32_t status = 0;
    if (!read_reg(bench, kRegStatus, status)) return false;
    figure("counts saturated at 65535", saturated, "counts", saturated == (build_kind() == kBuildSmall ? 5 : 4));
    figure("CE_THRESHOLD 65535 reached by the saturating count", (status >> 2) & 1, "status", (status >> 2) & 1);
    return idle_spacing == 65535 && forced_spacing == 65536 && ((status >> 2) & 1);
}

// A master that changes its request while paused (the guard forwards a core's hold break
// this way, with enables zero): the scrubber forwards the changed request as it is.
bool master_hold_break() {
    Bench bench("master_hold_break", 63);
    if (!bring_up(bench)) return false;
    RandomMasterConfig config;
    config.p_gap = 0.2;
    config.p_change = 0.2;
    auto* master = new RandomMaster(bench.params, config, 19);
    bench.master.reset(master);
    bench.ram.mode = GrantMode::kRandom;
    bench.ram.latency_lo = 0;
    bench.ram.latency_hi = 3;
    if (!bench.apb_write(kRegTiming, 0 | (3u << 16))) return false;
    if (!bench.run(50000)) return false;
    figure("paused master requests changed, forwarded as they are", double(master->changed), "changes",
           master->changed > 100);
    return master->changed > 100;
}

// Stuck RAM: never granting for a while (the port holds, the master waits), then grant
// stuck high (ignored while nothing is requested).
bool stuck_grant() {
    Bench bench("stuck_grant", 61);
    if (!bring_up(bench)) return false;
    RandomMasterConfig config;
    config.p_gap = 0.3;
    bench.master.reset(new RandomMaster(bench.params, config, 13));
    bool ok = true;
    for (int round = 0; round < 20; ++round) {
        bench.ram.mode = GrantMode::kNever;
        uint64_t master_grants = 0;
        bench.on_cycle = [&] { master_grants += bench.out.mem_grant; };
        if (!bench.run(300)) return false;
        ok = ok && master_grants == 0;
        bench.ram.mode = round % 2 ? GrantMode::kStuckHigh : GrantMode::kRandom;
        bench.on_cycle = nullptr;
        if (!bench.run(3000)) return false;
    }
    figure("master grants while the RAM never grants", 0, "grants", ok);
    return ok;
}

// ---------------------------------------------------------------------------------------------
// Corner cases.

// A full-load master of writes to a spare word, with one access placed at a chosen position.
DirectedMaster* full_load_writer(Bench& bench, uint32_t spare_word, size_t count, uint64_t seed) {
    auto* master = new DirectedMaster();
    Rng rng(seed);
    for (size_t i = 0; i < count; ++i) {
        DirectedAccess access;
        access.req.valid = true;
        access.req.addr = spare_word;
        access.req.we = 0xF;
        access.req.wdata = rng.u32();
        master->queue.push_back(access);
    }
    bench.master.reset(master);
    return master;
}

// Master write to a lane of the word under write-back: in the cycle before the write-back,
// in the write-back cycle itself (the master is paused and writes after it) and in the data
// phase that finds the error. Newer data is never overwritten.
bool wb_master_write() {
    const uint32_t word = 5;
    const uint32_t spare = 200;
    int before = 0, during = 0, in_dphase = 0, after = 0, runs = 0;
    for (size_t position = 0; position < 60; ++position) {
        Bench bench("wb_master_write", 70 + position, position % 3 == 0);
        if (!bring_up(bench)) return false;
        if (!bench.apb_write(kRegTiming, 0 | (4u << 16))) return false;
        const uint32_t original = 0x11223344u;
        bench.load_word(word, original);
        bench.ram.flip(word, 0, 0x001);
        bench.ram.flip(word, 1, 0x001);
        DirectedMaster* master = full_load_writer(bench, spare, 200, position);
        DirectedAccess lane0;
        lane0.req.valid = true;
        lane0.req.addr = word;
        lane0.req.we = 0x1;
        lane0.req.wdata = 0x000000ABu;
        master->queue.insert(master->queue.begin() + position, lane0);
        uint64_t wb_cycle = 0, mw_cycle = 0, read_cycle = 0;
        uint8_t wb_we = 0;
        bool presented_in_wb = false;
        bench.on_cycle = [&] {
            const bool granted = bench.out.ram_req && bench.in.ram_grant;
            if (granted && bench.decision.owner == kOwnerWriteback && bench.out.ram_addr == word && !wb_cycle) {
                wb_cycle = bench.cycle;
                wb_we = bench.out.ram_we;
            }
            if (granted && bench.decision.owner == kOwnerScrub && bench.out.ram_addr == word && !read_cycle) {
                read_cycle = bench.cycle;
            }
            if (bench.out.mem_grant && bench.in.mem_addr == word && bench.in.mem_we) mw_cycle = bench.cycle;
            if (bench.decision.owner == kOwnerWriteback && bench.in.mem_req && bench.in.mem_addr == word &&
                bench.in.mem_we) {
                presented_in_wb = true;
            }
        };
        if (!bench.run_until(2000, [&] { return master->empty(); })) return false;
        if (!bench.run(50)) return false;
        ++runs;
        if (!wb_cycle) return bench.fail("no write-back of the word");
        // Expected from the order of the two writes alone.
        if (mw_cycle > read_cycle && mw_cycle < wb_cycle && wb_we != 0x2) {
            return bench.fail("write-back after a master write to its lane still enables that lane");
        }
        if (mw_cycle > wb_cycle && wb_we != 0x3) return bench.fail("write-back lanes wrong");
        if (mw_cycle == wb_cycle - 1 && mw_cycle > read_cycle + 1) ++before;
        if (mw_cycle == read_cycle + 1) ++in_dphase;
        if (presented_in_wb) ++during;
        if (mw_cycle > wb_cycle) ++after;
        if (bench.ram.lane(word, 0) != encode(0xAB)) return bench.fail("master's lane 0 not in RAM");
        if (bench.ram.lane(word, 1) != encode(0x33)) return bench.fail("lane 1 not corrected");
    }
    figure("runs: master write in the cycle before the write-back", before, "runs", before >= 1);
    figure("runs: master write presented in the write-back cycle", during, "runs", during >= 1);
    figure("runs: master write in the data phase that finds the error", in_dphase, "runs", in_dphase >= 1);
    figure("runs with newer master data kept (all)", runs, "runs", runs == 60);
    return before >= 1 && during >= 1 && in_dphase >= 1;
}

// A correctable error on a master read while a write-back is pending: corrected for the
// master, counted, recorded only if first, and its write-back dropped.
bool ce_read_while_pending() {
    Bench bench("ce_read_while_pending", 81);
    if (!bring_up(bench)) return false;
    bench.apb.poll = false;
    if (!bench.apb_write(kRegTiming, 0 | (30u << 16))) return false;
    bench.load_word(10, 0xA0A1A2A3u);
    bench.load_word(11, 0xB0B1B2B3u);
    bench.ram.flip(10, 2, 0x004);   // d2 of lane 2: syndrome {1, 6}
    bench.ram.flip(11, 0, 0x200);   // c1 of lane 0: syndrome {1, 2}
    DirectedMaster* master = full_load_writer(bench, 300, 400, 3);
    bool inserted = false;
    bool read_done = false;
    uint32_t read_data = 0;
    bool pending_at_read = false;
    bench.on_cycle = [&] {
        if (!inserted && bench.model.state().wb_pending && master->paused == 0) {
            DirectedAccess read;
            read.req.valid = true;
            read.req.addr = 11;
            read.done = [&](uint32_t rdata) {
                read_done = true;
                read_data = rdata;
            };
            master->queue.insert(master->queue.begin() + 1, read);
            inserted = true;
        }
        if (bench.out.mem_grant && bench.in.mem_addr == 11 && bench.in.mem_we == 0) {
            pending_at_read = bench.model.state().wb_pending;
        }
    };
    if (!bench.run_until(3000, [&] { return read_done; })) return false;
    bench.on_cycle = nullptr;
    if (!pending_at_read) return bench.fail("the master read did not meet a pending write-back");
    if (read_data != 0xB0B1B2B3u) return bench.fail("master read not corrected");
    // Expected from the specification: two correctable lanes, one dropped write-back, the first
    // record the scrub read of word 10, lane 2, syndrome 0x16.
    if (!expect_reg(bench, kRegCeCount, 2, "CE_COUNT")) return false;
    if (!expect_reg(bench, kRegWbDropped, 1, "WB_DROPPED")) return false;
    if (!expect_reg(bench, kRegCeAddr, 10, "CE_ADDR")) return false;
    if (!expect_reg(bench, kRegCeInfo, 2u | (0x16u << 4) | (1u << 12), "CE_INFO")) return false;
    if (!bench.run_until(20000, [&] { return bench.lane_errors(11, 0) == 0 && bench.lane_errors(10, 2) == 0; })) {
        return false;
    }
    if (!expect_reg(bench, kRegWbDone, 2, "WB_DONE")) return false;
    figure("correctable master read while a write-back is pending: counted, dropped", 1, "case", true);
    return true;
}

// Init command while a scrub read is un-granted: the read completes first (its find is
// dropped, init being active), then init clears every word.
bool init_while_scrub_ungranted() {
    Bench bench("init_while_scrub_ungranted", 82);
    if (!bring_up(bench)) return false;
    bench.apb.poll = false;
    bench.ram.latency = 3;
    // Only the word read at the command has an error, so nothing else is found or pending.
    const uint32_t target = 100;
    for (uint32_t word = 0; word < words(); ++word) bench.load_word(word, word * 0x01010101u + 1);
    bench.ram.flip(target, 0, 0x010);
    if (!bench.run(50)) return false;
    uint32_t dropped_before = 0, ce_before = 0;
    if (!read_reg(bench, kRegWbDropped, dropped_before) || !read_reg(bench, kRegCeCount, ce_before)) return false;
    bool queued = false, hit = false;
    uint64_t scrub_grant = 0, first_init = 0;
    bench.on_cycle = [&] {
        if (!queued && bench.decision.owner == kOwnerScrub && !bench.decision.locked && bench.apb.idle() &&
            bench.out.ram_addr == target) {
            bench.apb_write_async(kRegCtrl, 0xF | kCtrlInitBit);
            queued = true;
        }
        uint32_t addr = 0, wdata = 0;
        if (queued && !hit && bench.apb.access_write(addr, wdata)) {
            hit = bench.decision.owner == kOwnerScrub && !bench.in.ram_grant;
        }
        if (hit && !scrub_grant && bench.decision.owner == kOwnerScrub && bench.in.ram_grant) scrub_grant = bench.cycle;
        if (hit && !first_init && bench.decision.owner == kOwnerInit) first_init = bench.cycle;
    };
    if (!bench.run_until(words() * 6, [&] { return hit && bench.out.init_done && first_init; })) return false;
    bench.on_cycle = nullptr;
    if (!(scrub_grant && first_init > scrub_grant)) return bench.fail("init took the port before the scrub read's grant");
    uint32_t dropped_after = 0, ce_after = 0;
    if (!read_reg(bench, kRegWbDropped, dropped_after) || !read_reg(bench, kRegCeCount, ce_after)) return false;
    uint64_t nonzero = 0;
    for (uint32_t word = 0; word < words(); ++word) nonzero += bench.ram.word(word) != 0;
    figure("init command while a scrub read is un-granted: write-backs dropped", dropped_after - dropped_before,
           "found", dropped_after - dropped_before == 1);
    figure("  its correctable lane counted", ce_after - ce_before, "lanes", ce_after - ce_before == 1);
    figure("  RAM words not zero after init", double(nonzero), "words", nonzero == 0);
    return dropped_after - dropped_before == 1 && ce_after - ce_before == 1 && nonzero == 0;
}

// Init command against a write-back: at the edge of the scrub read's grant, at its data phase
// (the find is refused), while the write-back is pending off the port (cancelled), in the
// write-back's own cycle and after it (written). The expected counts follow from the command's
// cycle and the cycles of a run without the command.
bool init_vs_writeback() {
    const uint32_t word = 9;
    auto setup = [&](Bench& bench) {
        if (!bring_up(bench)) return false;
        bench.apb.poll = false;
        if (!bench.apb_write(kRegTiming, 0 | (6u << 16))) return false;
        bench.load_word(word, 0x5A5A5A5Au);
        bench.ram.flip(word, 2, 0x040);
        full_load_writer(bench, 400, 300, 4);
        return true;
    };
    uint64_t read_cycle = 0, wb_cycle = 0;
    {
        Bench bench("init_vs_writeback", 85);
        if (!setup(bench)) return false;
        bench.on_cycle = [&] {
            if (bench.decision.owner == kOwnerScrub && bench.in.ram_grant && bench.out.ram_addr == word) read_cycle = bench.cycle;
            if (bench.decision.owner == kOwnerWriteback && bench.in.ram_grant) wb_cycle = bench.cycle;
        };
        if (!bench.run_until(2000, [&] { return wb_cycle != 0; })) return false;
    }
    int cases = 0;
    for (uint64_t command = read_cycle; command <= wb_cycle + 2; ++command) {
        Bench bench("init_vs_writeback", 85);
        if (!setup(bench)) return false;
        bool wb_seen = false;
        bench.on_cycle = [&] {
            if (bench.cycle + 2 == command) bench.apb_write_async(kRegCtrl, 0xF | kCtrlInitBit);
            if (bench.decision.owner == kOwnerWriteback && bench.in.ram_grant) wb_seen = true;
        };
        if (!bench.run_until(4 * words() + 2000, [&] { return bench.cycle > command + 2 && bench.out.init_done; })) return false;
        if (!bench.run(3 * words())) return false;
        bench.on_cycle = nullptr;
        const uint32_t dropped_want = command < wb_cycle ? 1 : 0;
        const uint32_t done_want = command >= wb_cycle ? 1 : 0;
        if (!expect_reg(bench, kRegWbDropped, dropped_want, "WB_DROPPED after the init command")) return false;
        if (!expect_reg(bench, kRegWbDone, done_want, "WB_DONE after the init command")) return false;
        if (wb_seen != (done_want == 1)) return bench.fail("write-back issued against the rule");
        ++cases;
    }
    figure("init command cycles tried against one write-back (grant to after it)", cases, "cycles",
           cases == int(wb_cycle + 3 - read_cycle));
    return true;
}

// A master that withdraws its request while paused behind a scrub read, or while its own
// request is un-granted after it: dropped from the port in that cycle.
bool withdraw_behind_scrub() {
    Bench bench("withdraw_behind_scrub", 83);
    if (!bring_up(bench)) return false;
    if (!bench.apb_write(kRegTiming, 40 | (0xFFFFu << 16))) return false;
    bench.ram.latency = 2;
    auto* master = new DirectedMaster();
    bench.master.reset(master);
    int behind = 0, own = 0, granted = 0, issued = 0;
    int next_k = 0;
    bench.on_cycle = [&] {
        if (bench.decision.owner == kOwnerScrub && !bench.decision.locked && !bench.in.mem_req && master->queue.empty()) {
            DirectedAccess access;
            access.req.valid = true;
            access.req.addr = 77;
            access.req.we = next_k % 2 ? 0x3 : 0x0;
            access.req.wdata = 0x5555AAAAu + next_k;
            access.withdraw_after = next_k % 6;
            ++next_k;
            ++issued;
            master->queue.push_back(access);
        }
        if (!master->queue.empty() && !bench.in.mem_req && master->queue.front().gap == 0 && master->paused > 0) {
            if (bench.decision.owner == kOwnerScrub) ++behind;
            if (bench.decision.owner == kOwnerMaster && bench.decision.locked) {
                ++own;
                if (bench.out.ram_req) bench.fail("withdrawn master request still on the port");
            }
        }
        if (bench.out.mem_grant) ++granted;
    };
    if (!bench.run(60000)) return false;
    bench.on_cycle = nullptr;
    figure("withdrawals while paused behind a scrub read", behind, "cases", behind > 10);
    figure("withdrawals of the master's own un-granted request", own, "cases", own > 10);
    std::printf("  accesses %d, granted %d, withdrawn %llu\n", issued, granted, (unsigned long long)master->withdrawn);
    return behind > 10 && own > 10;
}

// Init command while the write-back is on the port and not yet granted (RAM wait states): it
// stays pending until its grant and is written, not cancelled; init takes the port after it.
bool init_vs_locked_writeback() {
    const uint32_t word = 9;
    Bench bench("init_vs_locked_writeback", 86);
    if (!bring_up(bench)) return false;
    bench.apb.poll = false;
    if (!bench.apb_write(kRegTiming, 0 | (6u << 16))) return false;
    bench.load_word(word, 0x5A5A5A5Au);
    bench.ram.flip(word, 2, 0x040);
    full_load_writer(bench, 400, 300, 4);
    // The write-back to the word waits four cycles for its grant; nothing else is held.
    int hold = 4;
    bool init_seen = false;
    bench.grant_hook = [&](const Outputs& port) {
        if (!init_seen && hold > 0 && port.ram_req && port.ram_addr == word && port.ram_we != 0) {
            --hold;
            return 0;
        }
        return -1;
    };
    bool queued = false, hit = false;
    uint64_t wb_grant = 0, first_init_grant = 0;
    bench.on_cycle = [&] {
        const bool owner_wb = bench.decision.owner == kOwnerWriteback;
        if (!queued && owner_wb && !bench.decision.locked) {
            // Setup phase in the next cycle, access phase (the command) in the one after.
            bench.apb_write_async(kRegCtrl, 0xF | kCtrlInitBit);
            queued = true;
        }
        uint32_t addr = 0, wdata = 0;
        if (queued && !hit && bench.apb.access_write(addr, wdata) && addr == kRegCtrl) {
            hit = owner_wb && !bench.in.ram_grant;
            if (!hit) bench.fail("the init command did not meet the un-granted write-back");
        }
        if (owner_wb && bench.in.ram_grant && !wb_grant) wb_grant = bench.cycle;
        if (bench.decision.owner == kOwnerInit && bench.in.ram_grant && hit) {
            init_seen = true;
            if (!first_init_grant) first_init_grant = bench.cycle;
        }
    };
    if (!bench.run_until(6 * words() + 2000, [&] { return hit && first_init_grant && bench.out.init_done; })) return false;
    bench.on_cycle = nullptr;
    bench.grant_hook = nullptr;
    // Expected from the specification: the un-granted write-back is done, not dropped, and
    // precedes the first init write; init then clears every word.
    if (!(wb_grant && wb_grant < first_init_grant)) return bench.fail("init wrote before the write-back's grant");
    if (!expect_reg(bench, kRegWbDone, 1, "WB_DONE after a command against an un-granted write-back")) return false;
    if (!expect_reg(bench, kRegWbDropped, 0, "WB_DROPPED after a command against an un-granted write-back")) return false;
    // The master writes its spare word again once init is over; every other word is zero.
    uint64_t nonzero = 0;
    for (uint32_t index = 0; index < words(); ++index) nonzero += index != 400 && bench.ram.word(index) != 0;
    figure("init command against an un-granted write-back: written, then init", double(wb_grant + 1 == first_init_grant),
           "case", wb_grant + 1 == first_init_grant);
    figure("  RAM words other than the master's not zero after init", double(nonzero), "words", nonzero == 0);
    return wb_grant + 1 == first_init_grant && nonzero == 0;
}

// A locked master that withdraws its request in a cycle in which a steal is wanted: the port
// carries no request in that cycle, and the steal follows in the next.
bool withdraw_while_steal_wanted() {
    Bench bench("withdraw_while_steal_wanted", 87);
    if (!bring_up(bench)) return false;
    // Scrub reads always due, never forced: every idle cycle is wanted by the engine.
    if (!bench.apb_write(kRegTiming, 0 | (0xFFFFu << 16))) return false;
    bench.ram.latency = 2;
    auto* master = new DirectedMaster();
    bench.master.reset(master);
    int cases = 0, steal_next = 0, issued = 0;
    bool prev_master_waiting = false;
    bool check_next = false;
    bench.on_cycle = [&] {
        if (check_next) {
            // The cycle after the withdrawal: the lock is gone and the idle cycle is stolen.
            if (bench.decision.owner == kOwnerScrub || bench.decision.owner == kOwnerWriteback) ++steal_next;
            check_next = false;
        }
        if (prev_master_waiting && !bench.in.mem_req) {
            if (bench.out.ram_req || bench.out.ram_we != 0) {
                bench.fail("a withdrawn master request leaves a request on the port");
                return;
            }
            if (bench.decision.steal_wanted) {
                ++cases;
                check_next = true;
            }
        }
        prev_master_waiting = bench.decision.owner == kOwnerMaster && bench.in.mem_req && !bench.in.ram_grant;
        if (master->queue.empty()) {
            DirectedAccess access;
            access.req.valid = true;
            access.req.addr = 33 + issued % 7;
            access.req.we = issued % 3 ? 0x0 : 0xC;
            access.req.wdata = 0x0F0F0000u + uint32_t(issued);
            access.withdraw_after = issued % 4;
            access.gap = issued % 2;
            ++issued;
            master->queue.push_back(access);
        }
    };
    if (!bench.run(40000)) return false;
    bench.on_cycle = nullptr;
    figure("withdrawals of a locked master request with a steal wanted", cases, "cases", cases > 100);
    figure("  the steal issued in the next cycle", steal_next, "cases", steal_next == cases);
    return cases > 100 && steal_next == cases;
}

// CE_THRESHOLD crossed by a read that adds several lanes at once (the count jumps over the
// threshold), and not set again by a count already at or above it.
bool threshold_jump() {
    Bench bench("threshold_jump", 88);
    if (!bring_up(bench)) return false;
    bench.apb.poll = false;
    // All four lanes of a word with one wrong bit: a scrub read adds four correctable lanes.
    auto four_lane_error = [&](uint32_t word) {
        bench.load_word(word, 0x3C5AA5C3u ^ word);
        for (int lane = 0; lane < kLanes; ++lane) bench.ram.flip(word, lane, uint16_t(1u << (lane * 3)));
        return bench.run_until(words() * 4, [&] {
            for (int lane = 0; lane < kLanes; ++lane) {
                if (bench.lane_errors(word, lane) != 0) return false;
            }
            return true;
        });
    };
    uint32_t status = 0;
    struct Step {
        uint32_t threshold;
        uint32_t count_after;
        bool crossed;
    };
    // Count 0 -> 4 over threshold 3, 4 -> 8 over 6, 8 -> 12 onto 12, then 12 -> 16 with the
    // threshold 10 already passed before the read.
    const Step steps[] = {{3, 4, true}, {6, 8, true}, {12, 12, true}, {10, 16, false}};
    if (!bench.apb_write(kRegCeCount, 0)) return false;
    int checked = 0;
    uint32_t word = 50;
    for (const Step& step : steps) {
        if (!bench.apb_write(kRegStatus, 0x4)) return false;
        if (!bench.apb_write(kRegCeThreshold, step.threshold)) return false;
        if (!four_lane_error(word++)) return false;
        if (!bench.run(8)) return false;
        if (!expect_reg(bench, kRegCeCount, step.count_after, "CE_COUNT after a four-lane read")) return false;
        if (!read_reg(bench, kRegStatus, status)) return false;
        if (bool((status >> 2) & 1) != step.crossed) {
            char text[120];
            std::snprintf(text, sizeof text, "STATUS.CE_THRESHOLD %u with threshold %u and count %u",
                          (status >> 2) & 1, step.threshold, step.count_after);
            return bench.fail(text);
        }
        ++checked;
    }
    figure("threshold steps with a four-lane read (jump, exact, already passed)", checked, "steps", checked == 4);
    return checked == 4;
}

// Reset while a write-back is pending off the port, and while it is on the port un-granted:
// the reset cancels it, nothing is counted, and no write-back follows the reset.
bool reset_with_writeback() {
    const uint32_t word = 9;
    int cases = 0;
    for (int locked = 0; locked < 2; ++locked) {
        Bench bench("reset_with_writeback", 89 + locked);
        if (!bring_up(bench)) return false;
        bench.apb.poll = false;
        if (!bench.apb_write(kRegTiming, 0 | (20u << 16))) return false;
        bench.load_word(word, 0x12345678u);
        bench.ram.flip(word, 1, 0x100);
        full_load_writer(bench, 400, 200, 5);
        bench.grant_hook = [&](const Outputs& port) {
            return (locked && port.ram_req && port.ram_addr == word && port.ram_we != 0) ? 0 : -1;
        };
        bool ready = false;
        bench.on_cycle = [&] {
            if (locked) ready = ready || (bench.decision.owner == kOwnerWriteback && bench.decision.locked);
            else ready = ready || (bench.model.state().wb_pending && bench.decision.owner == kOwnerMaster);
        };
        if (!bench.run_until(3000, [&] { return ready; })) return false;
        bench.on_cycle = nullptr;
        if (!bench.reset(1)) return false;
        bench.grant_hook = nullptr;
        bool wb_after = false;
        bench.on_cycle = [&] {
            if (bench.decision.owner == kOwnerWriteback) wb_after = true;
        };
        if (!bench.run_until(words() * 4, [&] { return bench.out.init_done; })) return false;
        if (!bench.run(100)) return false;
        bench.on_cycle = nullptr;
        if (wb_after) return bench.fail("a write-back on the port after the reset");
        if (!expect_reg(bench, kRegWbDone, 0, "WB_DONE after the reset")) return false;
        if (!expect_reg(bench, kRegWbDropped, 0, "WB_DROPPED after the reset")) return false;
        uint32_t status = 0;
        if (!read_reg(bench, kRegStatus, status)) return false;
        if (status & (1u << 9)) return bench.fail("STATUS.WB_PENDING set after the reset");
        ++cases;
    }
    figure("write-back pending / un-granted at a reset: cancelled, not counted", cases, "cases", cases == 2);
    return cases == 2;
}

// Two write-backs lost at one edge: in the data phase of a master read that finds a correctable
// lane while a write-back is pending, a master write removes the pending slot's last lane. The
// slot ends unwritten and the new find is refused: WB_DROPPED counts two at that edge.
bool wb_dropped_two() {
    Bench bench("wb_dropped_two", 90);
    if (!bring_up(bench)) return false;
    bench.apb.poll = false;
    // Forced steals far apart, so the full-load master keeps the port.
    if (!bench.apb_write(kRegTiming, 0 | (2000u << 16))) return false;
    const uint32_t word_a = 10, word_b = 11, spare = 300;
    bench.load_word(word_a, 0xA0A1A2A3u);
    bench.load_word(word_b, 0xB0B1B2B3u);
    bench.ram.flip(word_a, 0, 0x001);
    bench.ram.flip(word_b, 1, 0x002);
    DirectedMaster* master = full_load_writer(bench, spare, 60, 6);
    auto access = [](uint32_t addr, uint8_t we, uint32_t wdata) {
        DirectedAccess item;
        item.req.valid = true;
        item.req.addr = addr;
        item.req.we = we;
        item.req.wdata = wdata;
        return item;
    };
    // Read A (its write-back becomes pending), two spare writes, read B, then write lane 0 of A.
    const DirectedAccess sequence[] = {access(word_a, 0, 0), access(spare, 0xF, 1), access(spare, 0xF, 2),
                                       access(word_b, 0, 0), access(word_a, 0x1, 0x000000C4u)};
    master->queue.insert(master->queue.begin() + 4, std::begin(sequence), std::end(sequence));
    uint64_t read_b = 0, write_a = 0;
    bool pending_at_read_b = false;
    bench.on_cycle = [&] {
        if (!bench.out.mem_grant) return;
        if (bench.in.mem_addr == word_b && bench.in.mem_we == 0 && !read_b) {
            read_b = bench.cycle;
            pending_at_read_b = bench.model.state().wb_pending;
        }
        if (bench.in.mem_addr == word_a && bench.in.mem_we == 0x1 && !write_a) write_a = bench.cycle;
    };
    if (!bench.run_until(200, [&] { return write_a != 0; })) return false;
    if (!bench.run(6)) return false;
    bench.on_cycle = nullptr;
    if (!pending_at_read_b || write_a != read_b + 1) {
        return bench.fail("the write to the slot's lane did not fall in the data phase of the second find");
    }
    // Expected from the specification: two correctable lanes, nothing written back, two dropped.
    if (!expect_reg(bench, kRegCeCount, 2, "CE_COUNT")) return false;
    if (!expect_reg(bench, kRegWbDone, 0, "WB_DONE")) return false;
    if (!expect_reg(bench, kRegWbDropped, 2, "WB_DROPPED after two losses at one edge")) return false;
    uint32_t status = 0;
    if (!read_reg(bench, kRegStatus, status)) return false;
    if (status & (1u << 9)) return bench.fail("STATUS.WB_PENDING set with both write-backs lost");
    if (bench.ram.lane(word_a, 0) != encode(0xC4)) return bench.fail("the master's lane of word A not in RAM");
    figure("write-backs dropped at one edge (slot emptied by a write, find refused)", 2, "dropped", true);
    return true;
}

// Status, counts, first records, interrupts and the injection register, with values from the
// specification (syndromes from the flipped bits' positions).
bool errors_and_records() {
    Bench bench("errors_and_records", 84);
    if (!bring_up(bench)) return false;
    auto* master = new DirectedMaster();
    bench.master.reset(master);
    // Single error: word 7 lane 3, data bit d2 (position 6): syndrome 0x16.
    bench.load_word(7, 0x01020304u);
    bench.ram.flip(7, 3, 0x004);
    if (!bench.run_until(words() * 3, [&] { return bench.lane_errors(7, 3) == 0; })) return false;
    if (!bench.run(4)) return false;
    if (!expect_reg(bench, kRegCeCount, 1, "CE_COUNT after one single-bit error")) return false;
    if (!expect_reg(bench, kRegCeAddr, 7, "CE_ADDR")) return false;
    if (!expect_reg(bench, kRegCeInfo, 3u | (0x16u << 4) | (1u << 12), "CE_INFO")) return false;
    if (!expect_reg(bench, kRegWbDone, 1, "WB_DONE")) return false;
    uint32_t status = 0;
    if (!read_reg(bench, kRegStatus, status)) return false;
    if ((status & 0x7) != 0x2) return bench.fail("STATUS after one correctable error");
    // Double error: word 9 lane 1, c0 and d7 (positions 1 and 12): syndrome 0x0D. The
    // interrupt follows two cycles after the data phase's edge.
    bench.load_word(9, 0x0A0B0C0Du);
    bench.ram.flip(9, 1, 0x180);
    uint64_t grant9 = 0, irq_rise = 0;
    bench.on_cycle = [&] {
        if (!grant9 && bench.decision.owner == kOwnerScrub && bench.in.ram_grant && bench.out.ram_addr == 9) grant9 = bench.cycle;
        if (!irq_rise && bench.out.irq_uncorrectable) irq_rise = bench.cycle;
    };
    if (!bench.run_until(words() * 3, [&] { return irq_rise != 0; })) return false;
    figure("irq_uncorrectable cycles after the scrub read's grant (spec 3)", double(irq_rise - grant9), "cycles",
           irq_rise - grant9 == 3);
    if (!expect_reg(bench, kRegUeCount, 1, "UE_COUNT")) return false;
    if (!expect_reg(bench, kRegUeAddr, 9, "UE_ADDR")) return false;
    if (!expect_reg(bench, kRegUeInfo, 1u | (0x0Du << 4) | (1u << 12), "UE_INFO")) return false;
    // A master read of it: s_mem_rerr on lane 1 (checked by the bench from the shadow).
    const uint64_t flagged = bench.figures.master_lanes_flagged;
    DirectedAccess read9;
    read9.req.valid = true;
    read9.req.addr = 9;
    master->queue.push_back(read9);
    if (!bench.run_until(100, [&] { return master->empty(); })) return false;
    if (!bench.run(2)) return false;
    if (bench.figures.master_lanes_flagged != flagged + 1) return bench.fail("master read of the double error not flagged");
    // A second uncorrectable word does not replace the first record.
    bench.ram.flip(12, 0, 0x003);
    if (!bench.run(words() * 2)) return false;
    if (!expect_reg(bench, kRegUeAddr, 9, "UE_ADDR after a second uncorrectable word")) return false;
    // Repair, then write-one-to-clear: a zero write keeps the bit, a one clears it and the
    // interrupt falls.
    bench.load_word(9, 0x0A0B0C0Du);
    bench.load_word(12, bench.shadow[12]);
    if (!bench.apb_write(kRegStatus, 0)) return false;
    if (!read_reg(bench, kRegStatus, status)) return false;
    if (!(status & 1)) return bench.fail("STATUS.UE cleared by a zero write");
    if (!bench.apb_write(kRegStatus, 0x1)) return false;
    if (!read_reg(bench, kRegStatus, status)) return false;
    if (status & 1) return bench.fail("STATUS.UE not cleared by a one write");
    if (!bench.run(2)) return false;
    if (bench.out.irq_uncorrectable) return bench.fail("irq_uncorrectable still high after the clear");
    if (!expect_reg(bench, kRegUeAddr, 0, "UE_ADDR while STATUS.UE is clear")) return false;
    if (!bench.apb_write(kRegUeCount, 0x1234)) return false;
    if (!expect_reg(bench, kRegUeCount, 0, "UE_COUNT after a write")) return false;
    // Threshold 3: reached by the third correctable lane; irq_correctable follows.
    if (!bench.apb_write(kRegCeCount, 0)) return false;
    if (!bench.apb_write(kRegCeThreshold, 3)) return false;
    for (uint32_t word : {20u, 21u, 22u}) bench.ram.flip(word, 0, 0x020);
    uint64_t grant22 = 0, ce_rise = 0;
    bench.on_cycle = [&] {
        if (!grant22 && bench.decision.owner == kOwnerScrub && bench.in.ram_grant && bench.out.ram_addr == 22) grant22 = bench.cycle;
        if (!ce_rise && bench.out.irq_correctable) ce_rise = bench.cycle;
    };
    if (!bench.run_until(words() * 3, [&] { return ce_rise != 0; })) return false;
    bench.on_cycle = nullptr;
    figure("irq_correctable cycles after the third error's scrub read (spec 3)", double(ce_rise - grant22), "cycles",
           ce_rise - grant22 == 3);
    if (!read_reg(bench, kRegStatus, status)) return false;
    if (!(status & 0x4)) return bench.fail("STATUS.CE_THRESHOLD not set");
    // INJECT on the next master write: the parity bit of lane 2.
    bench.inject_mask = 0x1000;
    bench.inject_lane = 2;
    if (!bench.apb_write(kRegInject, 0x1000u | (2u << 16) | kInjectArmBit)) return false;
    DirectedAccess write30;
    write30.req.valid = true;
    write30.req.addr = 30;
    write30.req.we = 0xF;
    write30.req.wdata = 0xCAFEBABEu;
    master->queue.push_back(write30);
    if (!bench.run_until(100, [&] { return master->empty(); })) return false;
    if (bench.ram.lane(30, 2) != (encode(0xFE) ^ 0x1000)) return bench.fail("INJECT mask not in the written lane");
    if (!expect_reg(bench, kRegInject, 0x1000u | (2u << 16), "INJECT after the write took it")) return false;
    if (!bench.run_until(words() * 3, [&] { return bench.lane_errors(30, 2) == 0; })) return false;
    // INJECT on the init engine's write: two data bits of lane 0 of word 0.
    bench.inject_mask = 0x0003;
    bench.inject_lane = 0;
    if (!bench.apb_write(kRegInject, 0x0003u | kInjectArmBit)) return false;
    if (!bench.apb_write(kRegCtrl, 0xF | kCtrlInitBit)) return false;
    if (!bench.run_until(words() * 3, [&] { return bench.out.init_done; })) return false;
    if (bench.ram.lane(0, 0) != 0x0003) return bench.fail("INJECT mask not in the init write of word 0");
    if (bench.ram.word(1) != 0) return bench.fail("init write of word 1 carries an error");
    if (!expect_reg(bench, kRegInject, 0x0003u, "INJECT after init took it")) return false;
    figure("status, counts, records, interrupts and injection as specified", 1, "case", true);
    return true;
}

// ---------------------------------------------------------------------------------------------
// The GCD routine on the instruction-set model, through the scrubber, with single-bit errors
// in its code and data before and during the run.

class IssMaster : public Master {
public:
    IssMaster(uint32_t entry, double p_gap, uint64_t seed) : iss(entry), p_gap_(p_gap), rng_(seed) {}
    tb::MipsIss iss;
    MasterRequest request() override {
        MasterRequest req;
        if (gap_) return req;
        const tb::CoreRequest& core = iss.request();
        req.valid = core.valid;
        req.addr = core.addr;
        req.we = core.we;
        req.wdata = core.wdata;
        return req;
    }
    void edge(bool grant, uint32_t rdata) override {
        iss.edge(grant && !gap_, rdata);
        gap_ = rng_.chance(p_gap_);
    }

private:
    double p_gap_;
    Rng rng_;
    bool gap_ = false;
};

constexpr uint32_t kTableBase = 0x1000;
constexpr uint32_t kResultBase = 0x1800;
constexpr uint32_t kChecksumAddr = 0x17FC;
constexpr uint32_t kDoneAddr = 0x17F8;

std::vector<std::pair<uint32_t, uint32_t>> load_pairs() {
    std::vector<std::pair<uint32_t, uint32_t>> pairs;
    std::ifstream file(std::string(HARNESS_CASES_DIR) + "/gcd_pairs.txt");
    std::string line;
    while (std::getline(file, line)) {
        if (line.empty() || line[0] == '#') continue;
        std::istringstream fields(line);
        uint32_t first = 0, second = 0;
        if (fields >> first >> second) pairs.emplace_back(first, second);
    }
    return pairs;
}

// A word as a reader of the RAM sees it: each lane decoded and corrected.
uint32_t ram_data(const Bench& bench, uint32_t byte_addr) {
    uint32_t value = 0;
    for (int lane = 0; lane < kLanes; ++lane) value |= uint32_t(decode(bench.ram.lane(byte_addr >> 2, lane)).data) << (8 * lane);
    return value;
}

// Results against std::gcd, as the guard's harness checks them.
bool check_gcd_results(Bench& bench, const std::vector<std::pair<uint32_t, uint32_t>>& pairs) {
    uint32_t checksum = 0;
    for (size_t i = 0; i < pairs.size(); ++i) {
        const uint32_t in_a = pairs[i].first;
        const uint32_t in_b = pairs[i].second;
        const uint32_t divisor = std::gcd(in_a, in_b);
        const uint32_t base = kResultBase + 12 * static_cast<uint32_t>(i);
        const uint32_t want[3] = {divisor, ((divisor & 0xFFFF) << 16) | (in_a & 0xFFFF),
                                  ((divisor & 0xFF) << 24) | ((in_a & 0xFF) << 16) | ((in_b & 0xFF) << 8) |
                                      ((divisor >> 8) & 0xFF)};
        for (int word = 0; word < 3; ++word) {
            if (ram_data(bench, base + 4 * word) != want[word]) return bench.fail("GCD result differs");
        }
        checksum += (divisor & 0xFF) + (divisor & 0xFFFF) + uint32_t(int32_t(int16_t(in_a & 0xFFFF))) +
                    uint32_t(int32_t(int8_t(in_a & 0xFF))) + divisor;
    }
    if (ram_data(bench, kChecksumAddr) != checksum) return bench.fail("GCD read-back checksum differs");
    return true;
}

bool gcd_iss() {
    Bench bench("gcd_iss", 91);
    if (!bring_up(bench)) return false;
    const tb::Listing listing = tb::load_listing(std::string(HARNESS_CASES_DIR) + "/gcd.lst");
    const auto pairs = load_pairs();
    if (listing.words.empty() || pairs.empty()) return bench.fail("cannot read the GCD listing or its pairs");
    for (const auto& word : listing.words) bench.load_word(word.first >> 2, word.second);
    bench.load_word(kTableBase >> 2, static_cast<uint32_t>(pairs.size()));
    for (size_t i = 0; i < pairs.size(); ++i) {
        bench.load_word((kTableBase + 4 + 8 * i) >> 2, pairs[i].first);
        bench.load_word((kTableBase + 8 + 8 * i) >> 2, pairs[i].second);
    }
    bench.load_word(kDoneAddr >> 2, 0);
    if (!bench.apb_write(kRegTiming, 0 | (16u << 16))) return false;
    bench.ram.mode = GrantMode::kRandom;
    bench.ram.latency_lo = 0;
    bench.ram.latency_hi = 2;
    Rng rng(92);
    const uint32_t lo = 0x400 >> 2, hi = 0x1900 >> 2;
    uint64_t flips = 0;
    auto flip_one = [&](uint32_t avoid) {
        const uint32_t word = rng.range(lo, hi);
        const int lane = static_cast<int>(rng.range(0, 3));
        if (word == avoid || bench.lane_errors(word, lane) != 0) return;
        bench.ram.flip(word, lane, random_mask(rng, 1));
        ++flips;
    };
    for (int i = 0; i < 60; ++i) flip_one(0xFFFFFFFFu);
    // One wrong bit in every word of the routine and of its input table, so the core's first
    // fetch or load of a word meets the error before the scrub engine reaches it.
    std::vector<uint32_t> read_words;
    for (const auto& word : listing.words) read_words.push_back(word.first >> 2);
    for (size_t i = 0; i < 1 + 2 * pairs.size(); ++i) read_words.push_back((kTableBase >> 2) + static_cast<uint32_t>(i));
    for (uint32_t word : read_words) {
        const int lane = static_cast<int>(rng.range(0, 3));
        if (bench.lane_errors(word, lane) != 0) continue;
        bench.ram.flip(word, lane, random_mask(rng, 1));
        ++flips;
    }
    const Tally base = bench.model.tally();
    const Figures start = bench.figures;
    auto* core = new IssMaster(listing.entry, 0.1, 93);
    bench.master.reset(core);
    bench.on_cycle = [&] {
        if (rng.chance(0.003)) flip_one(bench.out.ram_addr);
    };
    if (!bench.run_until(3000000, [&] { return ram_data(bench, kDoneAddr) == 1 || !core->iss.error().empty(); })) {
        return false;
    }
    bench.on_cycle = nullptr;
    if (!core->iss.error().empty()) return bench.fail("GCD core: " + core->iss.error());
    const uint64_t executed = core->iss.executed();
    bench.master.reset(new IdleMaster(94));
    if (!check_gcd_results(bench, pairs)) return false;
    if (!bench.run(words() * 4)) return false;
    const uint64_t ce_tally = bench.model.tally().ce_lanes - base.ce_lanes;
    const uint64_t ce_expected = bench.figures.ce_expected - start.ce_expected;
    std::printf("  %llu instructions, %llu cycles, %llu single-bit flips, %llu master lanes corrected\n",
                (unsigned long long)executed, (unsigned long long)bench.cycle, (unsigned long long)flips,
                (unsigned long long)bench.figures.master_lanes_corrected);
    figure("GCD results and checksum with single-bit errors injected", 1, "run", true);
    figure("correctable lanes, model vs bench tally", double(ce_tally), "lanes", ce_tally == ce_expected);
    figure("core read lanes corrected on the fly", double(bench.figures.master_lanes_corrected), "lanes",
           bench.figures.master_lanes_corrected > 0);
    figure("lanes left with an error after the run and four quiet passes",
           double(bench.count_error_lanes(1) + bench.count_error_lanes(2)), "lanes",
           bench.count_error_lanes(1) + bench.count_error_lanes(2) == 0);
    return ce_tally == ce_expected && bench.count_error_lanes(1) == 0 && bench.figures.master_lanes_corrected > 0;
}

// ---------------------------------------------------------------------------------------------
// Release 1.0: scrub range, restart rules, one-pass mode (section "Scrub range" and after).

uint32_t word_mask() { return words() - 1; }
// R of the specification: the words START .. END counted modulo N.
uint32_t range_length(uint32_t start, uint32_t end) { return ((end - start) & word_mask()) + 1; }
bool in_range(uint32_t addr, uint32_t start, uint32_t end) {
    return ((addr - start) & word_mask()) <= ((end - start) & word_mask());
}
// T_one of the specification's one-pass bound, and the per-write-back addition.
uint64_t one_pass_bound(uint32_t length, uint32_t interval, uint32_t force_after, uint64_t writebacks) {
    return uint64_t(length) * ((interval > 1 ? interval : 1) + force_after) + 2 + writebacks * (force_after + 1);
}

// Scrub reads granted on the port (cycle, word), from the owner the bench sees.
struct ScrubLog {
    std::vector<std::pair<uint64_t, uint32_t>> grants;
    uint64_t irq_pass_rise = 0;
    bool irq_prev = false;
    uint64_t ctrl_access = 0;
    uint64_t writebacks = 0;
    void watch(Bench& bench) {
        if (bench.in.rst) {
            irq_prev = bench.out.irq_pass;
            return;
        }
        const bool granted = bench.out.ram_req && bench.in.ram_grant;
        if (granted && bench.decision.owner == kOwnerScrub) grants.push_back({bench.cycle, bench.out.ram_addr});
        if (granted && bench.decision.owner == kOwnerWriteback) ++writebacks;
        if (bench.out.irq_pass && !irq_prev) irq_pass_rise = bench.cycle;
        irq_prev = bench.out.irq_pass;
        uint32_t addr = 0, wdata = 0;
        if (bench.apb.access_write(addr, wdata) && (addr & 0xFFC) == kRegCtrl) ctrl_access = bench.cycle;
    }
    void clear() {
        grants.clear();
        irq_pass_rise = 0;
        writebacks = 0;
    }
};

// The reads of a pass visit exactly the range's words, in order from START, then again.
bool check_sequence(Bench& bench, const ScrubLog& log, uint32_t start, uint32_t end, size_t count, const char* what) {
    if (log.grants.size() < count) return bench.fail(std::string(what) + ": too few scrub reads");
    uint32_t expect = start;
    for (size_t i = 0; i < count; ++i) {
        if (log.grants[i].second != expect) {
            char text[200];
            std::snprintf(text, sizeof text, "%s: scrub read %zu of word 0x%x, expected 0x%x (range 0x%x..0x%x)", what, i,
                          log.grants[i].second, expect, start, end);
            return bench.fail(text);
        }
        expect = expect == end ? start : (expect + 1) & word_mask();
    }
    return true;
}

bool write_range(Bench& bench, uint32_t start, uint32_t end) {
    return bench.apb_write(kRegScrubStart, start) && bench.apb_write(kRegScrubEnd, end);
}

// Ranges with START below, equal to and above END: the reads visit exactly the range's words
// in order, PASS_COUNT counts the grants of END, SCRUB_ADDR names the next word.
bool scrub_range() {
    Bench bench("scrub_range", 101);
    if (!bring_up(bench)) return false;
    const uint32_t n = words();
    struct Range {
        uint32_t start, end;
    };
    const Range ranges[] = {{3 % n, 6 % n},         {n - 3, 2},       {5 % n, 5 % n}, {0, n - 1},
                            {n - 1, n - 1},          {n - 1, 0},       {1, 0},         {n / 2, n / 2 - 1},
                            {n - 2, (n / 4 + 1) % n}};
    ScrubLog log;
    bench.on_cycle = [&] { log.watch(bench); };
    int checked = 0, wraps = 0, one_word = 0;
    for (const Range& range : ranges) {
        // Stopped while the range is written, so every read below is of the new range.
        if (!bench.apb_write(kRegCtrl, 0xE)) return false;
        if (!write_range(bench, range.start, range.end)) return false;
        if (!bench.apb_write(kRegPassCount, 0)) return false;
        if (!expect_reg(bench, kRegScrubAddr, range.start, "SCRUB_ADDR after a range write")) return false;
        log.clear();
        const uint32_t length = range_length(range.start, range.end);
        const size_t reads = std::min<size_t>(size_t(length) * 3 + 1, 40000);
        if (!bench.apb_write(kRegCtrl, 0xF)) return false;
        if (!bench.run_until(uint64_t(reads) * 4 + 100, [&] { return log.grants.size() >= reads; })) return false;
        if (!bench.apb_write(kRegCtrl, 0xE)) return false;
        if (!bench.run(4)) return false;
        if (!check_sequence(bench, log, range.start, range.end, log.grants.size(), "scrub range")) return false;
        uint64_t ends = 0;
        bool through_top = false;
        for (const auto& grant : log.grants) {
            ends += grant.second == range.end;
            through_top = through_top || (range.start > range.end && grant.second == n - 1);
        }
        const uint32_t last = log.grants.back().second;
        const uint32_t next = last == range.end ? range.start : (last + 1) & word_mask();
        if (!expect_reg(bench, kRegPassCount, uint32_t(std::min<uint64_t>(ends, 0xFFFF)), "PASS_COUNT")) return false;
        if (!expect_reg(bench, kRegScrubAddr, next, "SCRUB_ADDR after the reads")) return false;
        wraps += through_top;
        one_word += length == 1;
        ++checked;
    }
    bench.on_cycle = nullptr;
    // High bits of the range registers are ignored.
    if (!bench.apb_write(kRegScrubStart, 0xFFFF0000u | 2)) return false;
    if (!expect_reg(bench, kRegScrubStart, 2, "SCRUB_START with high bits written")) return false;
    figure("scrub ranges read in order, PASS_COUNT and SCRUB_ADDR right", checked, "ranges", checked == 9);
    figure("ranges through word N-1 to word 0 / of one word", wraps * 100 + one_word, "100a+b", wraps >= 3 && one_word >= 2);
    return checked == 9 && wraps >= 3 && one_word >= 2;
}

// Range writes at random times against every state of the restart table (nothing wanted, a
// scrub read due and waiting, one granted in the access phase, one un-granted with RAM wait
// states, a write-back pending, init active): every new scrub read lies in the range as
// written, the first after a write is of START, and a locked read keeps its address.
bool range_writes() {
    Bench bench("range_writes", 102);
    if (!bring_up(bench)) return false;
    RandomMasterConfig config;
    config.p_gap = 0.4;
    auto* master = new RandomMaster(bench.params, config, 33);
    bench.master.reset(master);
    bench.ram.mode = GrantMode::kRandom;
    bench.ram.latency_lo = 0;
    bench.ram.latency_hi = 3;
    if (!bench.apb_write(kRegTiming, 2 | (6u << 16))) return false;
    Rng rng(103);
    uint32_t start = 0, end = word_mask();
    bool expect_start = false;
    uint64_t cases[6] = {};
    uint64_t writes = 0, restarts_checked = 0, reads_checked = 0, locked_kept = 0;
    bool prev_locked_scrub = false;
    uint32_t prev_scrub_addr = 0;
    bench.on_cycle = [&] {
        if (bench.in.rst) return;
        const bool scrub = bench.decision.owner == kOwnerScrub;
        if (scrub && !bench.decision.locked) {
            ++reads_checked;
            if (expect_start) {
                if (bench.out.ram_addr != start) { bench.fail("first scrub read after a range write not of START"); return; }
                ++restarts_checked;
                expect_start = false;
            } else if (!in_range(bench.out.ram_addr, start, end)) {
                bench.fail("scrub read outside the range");
                return;
            }
        }
        if (scrub && bench.decision.locked && prev_locked_scrub) {
            if (bench.out.ram_addr != prev_scrub_addr) { bench.fail("locked scrub read moved"); return; }
            ++locked_kept;
        }
        prev_locked_scrub = scrub && !bench.in.ram_grant;
        prev_scrub_addr = bench.out.ram_addr;
        // Errors now and then, so write-backs are pending at some writes.
        if (rng.chance(0.01)) {
            const uint32_t word = rng.range(0, word_mask());
            const int lane = static_cast<int>(rng.range(0, 3));
            if (word != bench.out.ram_addr && bench.lane_errors(word, lane) == 0) bench.ram.flip(word, lane, random_mask(rng, 1));
        }
        uint32_t addr = 0, wdata = 0;
        if (bench.apb.access_write(addr, wdata)) {
            const uint32_t offset = addr & 0xFFC;
            if (offset == kRegScrubStart || offset == kRegScrubEnd) {
                ++writes;
                const State& state = bench.model.state();
                if (state.init_active) ++cases[5];
                else if (state.wb_pending) ++cases[4];
                else if (scrub && !bench.in.ram_grant) ++cases[3];
                else if (scrub && bench.in.ram_grant) ++cases[2];
                else if (bench.decision.scrub_due) ++cases[1];
                else ++cases[0];
                if (offset == kRegScrubStart) start = wdata & word_mask();
                else end = wdata & word_mask();
                expect_start = true;
            }
        }
        if (bench.apb.idle() && rng.chance(0.03)) {
            ApbOp op;
            op.write = true;
            const uint32_t pick = rng.range(0, 99);
            if (pick < 45) {
                op.addr = kRegScrubStart;
                op.wdata = rng.chance(0.5) ? rng.u32() : rng.range(0, word_mask());
            } else if (pick < 90) {
                op.addr = kRegScrubEnd;
                op.wdata = rng.chance(0.5) ? rng.u32() : rng.range(0, word_mask());
            } else if (pick < 93) {
                op.addr = kRegCtrl;
                op.wdata = 0xF | kCtrlInitBit;
            } else if (pick < 97) {
                op.addr = kRegTiming;
                op.wdata = rng.range(0, 4) | (rng.range(1, 8) << 16);
            } else {
                op.addr = kRegCtrl;
                op.wdata = rng.chance(0.5) ? 0xE : 0xF;
            }
            bench.apb.queue.push_back(op);
        }
    };
    const uint64_t cycles = build_kind() == kBuildMax ? 400000 : 300000;
    if (!bench.run(cycles)) return false;
    bench.on_cycle = nullptr;
    static const char* names[6] = {"nothing wanted", "scrub read due and waiting", "scrub read granted",
                                   "scrub read un-granted (locked)", "write-back pending", "init active"};
    bool all = true;
    for (int i = 0; i < 6; ++i) {
        char label[120];
        std::snprintf(label, sizeof label, "range writes with %s", names[i]);
        figure(label, double(cases[i]), "writes", cases[i] > 0);
        all = all && cases[i] > 0;
    }
    figure("first scrub reads after a range write, of START", double(restarts_checked), "reads", restarts_checked >= 20);
    figure("locked scrub read cycles with the address kept", double(locked_kept), "cycles", locked_kept > 0);
    std::printf("  %llu range writes, %llu scrub reads checked in the range\n", (unsigned long long)writes,
                (unsigned long long)reads_checked);
    return all && restarts_checked >= 20;
}

// One-pass mode, directed, against the specification's timing diagram and rules.
bool one_pass_mode() {
    Bench bench("one_pass_mode", 104);
    if (!bring_up(bench)) return false;
    const uint32_t n = words();
    const uint32_t s0 = n >= 8 ? 4 : 1;
    ScrubLog log;
    bench.on_cycle = [&] { log.watch(bench); };
    int steps = 0;
    auto status = [&](uint32_t& value) { return bench.apb_read(kRegStatus, value); };
    uint32_t value = 0;

    // One-pass mode with no pass: no scrub read.
    if (!status(value)) return false;
    if (value & (kStatusPassDoneBit | kStatusPassBusyBit)) {
        char text[100];
        std::snprintf(text, sizeof text, "STATUS 0x%08x after bring-up: PASS_DONE or PASS_BUSY set", value);
        return bench.fail(text);
    }
    if (!bench.apb_write(kRegCtrl, 0xF | kCtrlOnePassBit | kCtrlPassIrqEnBit)) return false;
    if (!write_range(bench, s0, s0 + 1)) return false;
    if (!bench.run(4)) return false;
    log.clear();
    if (!bench.run(300)) return false;
    if (!log.grants.empty()) return bench.fail("scrub read in one-pass mode with no pass active");
    if (!status(value)) return false;
    if (value & kStatusPassBusyBit) return bench.fail("PASS_BUSY with no pass");
    ++steps;

    // The diagram: command in a, reads of START and END in a+2 and a+3, PASS_DONE from a+4,
    // irq_pass from a+5; then nothing until the next command.
    bench.apb.poll = false;
    if (!bench.apb_write(kRegCtrl, kCtrlPassCommand | kCtrlPassIrqEnBit)) return false;
    const uint64_t a = log.ctrl_access;
    if (!bench.run(300)) return false;
    if (log.grants.size() != 2 || log.grants[0].first != a + 2 || log.grants[1].first != a + 3 ||
        log.grants[0].second != s0 || log.grants[1].second != s0 + 1) {
        return bench.fail("one-pass reads not at a+2 and a+3 of START and END");
    }
    if (log.irq_pass_rise != a + 5) {
        return bench.fail("irq_pass not from a+5 (rose at a+" + std::to_string(int64_t(log.irq_pass_rise - a)) + ")");
    }
    if (!status(value)) return false;
    if ((value & (kStatusPassDoneBit | kStatusPassBusyBit | 8u)) != (kStatusPassDoneBit | 8u)) {
        return bench.fail("STATUS after a one-pass pass: PASS and PASS_DONE set, PASS_BUSY clear expected");
    }
    if (!bench.apb_write(kRegStatus, kStatusPassDoneBit)) return false;
    if (!bench.run(3)) return false;
    if (bench.out.irq_pass) return bench.fail("irq_pass high after PASS_DONE was cleared");
    if (!status(value)) return false;
    if (value & kStatusPassDoneBit) return bench.fail("PASS_DONE not cleared by W1C");
    ++steps;

    // Without PASS_IRQ_EN: PASS_DONE sets, irq_pass stays low.
    log.clear();
    if (!bench.apb_write(kRegCtrl, kCtrlPassCommand)) return false;
    if (!bench.run(100)) return false;
    if (log.grants.size() != 2) return bench.fail("one-pass pass without PASS_IRQ_EN: two reads expected");
    if (log.irq_pass_rise != 0 || bench.out.irq_pass) return bench.fail("irq_pass with PASS_IRQ_EN clear");
    if (!status(value)) return false;
    if (!(value & kStatusPassDoneBit)) return bench.fail("PASS_DONE not set with PASS_IRQ_EN clear");
    // Enabling the interrupt afterwards raises it from the set status.
    if (!bench.apb_write(kRegCtrl, 0xF | kCtrlOnePassBit | kCtrlPassIrqEnBit)) return false;
    if (!bench.run(3)) return false;
    if (!bench.out.irq_pass) return bench.fail("irq_pass low with PASS_DONE set and PASS_IRQ_EN set");
    if (!bench.apb_write(kRegStatus, kStatusPassDoneBit)) return false;
    ++steps;

    // W1C of PASS_DONE in the cycle it sets: it stays set. Three-word range, command, a read,
    // then the clear, back to back: the clear's access phase is the grant of END.
    if (!write_range(bench, s0, (s0 + 2) & word_mask())) return false;
    log.clear();
    uint64_t clear_access = 0;
    ApbOp command;
    command.write = true;
    command.addr = kRegCtrl;
    command.wdata = kCtrlPassCommand | kCtrlPassIrqEnBit;
    ApbOp dummy;
    dummy.addr = kRegId;
    ApbOp clear;
    clear.write = true;
    clear.addr = kRegStatus;
    clear.wdata = kStatusPassDoneBit;
    clear.done = [&](uint32_t, bool) { clear_access = bench.cycle; };
    bench.apb.queue.push_back(command);
    bench.apb.queue.push_back(dummy);
    bench.apb.queue.push_back(clear);
    if (!bench.run_until(100, [&] { return clear_access != 0; })) return false;
    if (!bench.run(10)) return false;
    if (log.grants.size() != 3 || log.grants[2].first != clear_access) {
        return bench.fail("test timing: the W1C access phase is not the grant of END");
    }
    if (!status(value)) return false;
    if (!(value & kStatusPassDoneBit)) return bench.fail("PASS_DONE cleared in the cycle it sets");
    if (!bench.apb_write(kRegStatus, kStatusPassDoneBit)) return false;
    ++steps;

    // A command during a pass restarts it from START; one pass counted.
    const uint32_t long_start = (n - 3) & word_mask();
    const uint32_t long_len = std::min<uint32_t>(n, 16);
    const uint32_t long_end = (long_start + long_len - 1) & word_mask();
    // INTERVAL 8: reads far enough apart for a status read and a command between two reads.
    if (!bench.apb_write(kRegTiming, 8)) return false;
    if (!write_range(bench, long_start, long_end)) return false;
    if (!bench.apb_write(kRegPassCount, 0)) return false;
    log.clear();
    if (!bench.apb_write(kRegCtrl, kCtrlPassCommand)) return false;
    if (!bench.run_until(200, [&] { return log.grants.size() >= 3; })) return false;
    if (!status(value)) return false;
    if (!(value & kStatusPassBusyBit)) return bench.fail("PASS_BUSY clear during a pass");
    log.clear();
    if (!bench.apb_write(kRegCtrl, kCtrlPassCommand)) return false;
    const uint64_t second = log.ctrl_access;
    if (!bench.run(long_len * 4 + 100)) return false;
    std::vector<std::pair<uint64_t, uint32_t>> after;
    for (const auto& grant : log.grants) {
        if (grant.first > second) after.push_back(grant);
    }
    log.grants = after;
    if (log.grants.size() != long_len) return bench.fail("reads after a command during a pass: R expected");
    if (!check_sequence(bench, log, long_start, long_end, long_len, "command during a pass")) return false;
    if (!expect_reg(bench, kRegPassCount, 1, "PASS_COUNT after a restarted pass")) return false;
    if (!status(value)) return false;
    if ((value & (kStatusPassDoneBit | kStatusPassBusyBit)) != kStatusPassDoneBit) return bench.fail("restarted pass did not end");
    if (!bench.apb_write(kRegStatus, kStatusPassDoneBit)) return false;
    ++steps;

    // ONE_PASS cleared during a pass: no PASS_DONE; continuous from the current address.
    log.clear();
    if (!bench.apb_write(kRegCtrl, kCtrlPassCommand)) return false;
    if (!bench.run_until(200, [&] { return log.grants.size() >= 3; })) return false;
    if (!bench.apb_write(kRegCtrl, 0xF)) return false;
    if (!bench.run(long_len * 8 + 100)) return false;
    if (!check_sequence(bench, log, long_start, long_end, log.grants.size(), "ONE_PASS cleared")) return false;
    if (log.grants.size() < long_len + 4) return bench.fail("continuous scrubbing did not resume");
    if (!status(value)) return false;
    if (value & (kStatusPassDoneBit | kStatusPassBusyBit)) return bench.fail("PASS_DONE or PASS_BUSY after ONE_PASS cleared");
    ++steps;

    // SCRUB_EN cleared during a pass: the pass pauses and goes on from where it stopped.
    if (!bench.apb_write(kRegCtrl, 0xF | kCtrlOnePassBit)) return false;
    if (!bench.run(20)) return false;
    log.clear();
    if (!bench.apb_write(kRegCtrl, kCtrlPassCommand)) return false;
    if (!bench.run_until(200, [&] { return log.grants.size() >= 3; })) return false;
    if (!bench.apb_write(kRegCtrl, 0xE | kCtrlOnePassBit)) return false;
    if (!bench.run(4)) return false;
    const size_t paused_at = log.grants.size();
    if (!bench.run(300)) return false;
    if (log.grants.size() != paused_at) return bench.fail("scrub reads with SCRUB_EN clear");
    if (!status(value)) return false;
    if (!(value & kStatusPassBusyBit)) return bench.fail("SCRUB_EN clear ended the pass");
    if (!bench.apb_write(kRegCtrl, 0xF | kCtrlOnePassBit)) return false;
    if (!bench.run(long_len * 4 + 100)) return false;
    if (!check_sequence(bench, log, long_start, long_end, long_len, "SCRUB_EN paused pass")) return false;
    if (log.grants.size() != long_len) return bench.fail("paused pass: R reads expected in all");
    if (!status(value)) return false;
    if ((value & (kStatusPassDoneBit | kStatusPassBusyBit)) != kStatusPassDoneBit) return bench.fail("paused pass did not end");
    if (!bench.apb_write(kRegStatus, kStatusPassDoneBit)) return false;
    ++steps;

    // Init during a pass: paused, then completed.
    log.clear();
    if (!bench.apb_write(kRegCtrl, kCtrlPassCommand)) return false;
    if (!bench.run_until(200, [&] { return log.grants.size() >= 3; })) return false;
    if (!bench.apb_write(kRegCtrl, 0xF | kCtrlOnePassBit | kCtrlInitBit)) return false;
    if (!bench.run_until(n * 4 + 100, [&] { return bench.out.init_done; })) return false;
    if (!bench.run(long_len * 4 + 100)) return false;
    if (!check_sequence(bench, log, long_start, long_end, long_len, "pass across init")) return false;
    if (log.grants.size() != long_len) return bench.fail("pass across init: R reads expected");
    if (!status(value)) return false;
    if ((value & (kStatusPassDoneBit | kStatusPassBusyBit)) != kStatusPassDoneBit) return bench.fail("pass across init did not end");
    if (!bench.apb_write(kRegStatus, kStatusPassDoneBit)) return false;
    ++steps;

    // PASS_START with ONE_PASS 0: no command, no restart.
    if (!bench.apb_write(kRegCtrl, 0xF)) return false;
    log.clear();
    if (!bench.run_until(200, [&] { return log.grants.size() >= 2 && log.grants.back().second != long_end; })) return false;
    if (!bench.apb_write(kRegCtrl, 0xF | kCtrlPassStartBit)) return false;
    const uint64_t no_command = log.ctrl_access;
    if (!bench.run(40)) return false;
    uint32_t before = 0xFFFFFFFFu, next = 0xFFFFFFFFu;
    for (const auto& grant : log.grants) {
        if (grant.first <= no_command) before = grant.second;
        else if (next == 0xFFFFFFFFu) next = grant.second;
    }
    const uint32_t want_next = before == long_end ? long_start : (before + 1) & word_mask();
    if (next != want_next) return bench.fail("PASS_START with ONE_PASS 0 moved the scrub address");
    if (!status(value)) return false;
    if (value & kStatusPassBusyBit) return bench.fail("PASS_START with ONE_PASS 0 started a pass");
    ++steps;

    // Reset during a pass ends it.
    if (!bench.apb_write(kRegCtrl, 0xF | kCtrlOnePassBit)) return false;
    log.clear();
    if (!bench.apb_write(kRegCtrl, kCtrlPassCommand)) return false;
    if (!bench.run_until(200, [&] { return log.grants.size() >= 2; })) return false;
    if (!bench.reset(1)) return false;
    if (!bench.run_until(n * 4 + 100, [&] { return bench.out.init_done; })) return false;
    if (!status(value)) return false;
    if (value & kStatusPassBusyBit) return bench.fail("pass active after a reset");
    if (!expect_reg(bench, kRegCtrl, 0xF, "CTRL after a reset")) return false;
    ++steps;
    bench.on_cycle = nullptr;
    figure("one-pass mode steps against the specification", steps, "of 10", steps == 10);
    return steps == 10;
}

// One-pass time under full master load, zero-wait RAM: command's access phase to PASS_DONE
// within T_one (and T_one + K x (FORCE_AFTER + 1) with K write-backs in the pass); in a pass
// without write-back the reads are exactly S apart and each pauses the master one cycle.
bool one_pass_time_case(const char* name, uint32_t interval, uint32_t force_after, uint32_t start, uint32_t end,
                        int flips, uint64_t seed) {
    Bench bench(name, seed);
    if (!bring_up(bench)) return false;
    if (!bench.apb_write(kRegCtrl, 0xF | kCtrlOnePassBit | kCtrlPassIrqEnBit)) return false;
    if (!bench.apb_write(kRegTiming, interval | (force_after << 16))) return false;
    if (!write_range(bench, start, end)) return false;
    Rng rng(seed);
    const uint32_t length = range_length(start, end);
    for (int i = 0; i < flips; ++i) {
        const uint32_t word = (start + rng.range(0, length - 1)) & word_mask();
        const int lane = static_cast<int>(rng.range(0, 3));
        if (bench.lane_errors(word, lane) == 0) bench.ram.flip(word, lane, random_mask(rng, 1));
    }
    RandomMasterConfig config;
    config.p_gap = 0;
    bench.master.reset(new RandomMaster(bench.params, config, seed + 1));
    bench.zero_wait_accounting = flips == 0;
    if (!bench.run(8)) return false;
    ScrubLog log;
    bench.on_cycle = [&] { log.watch(bench); };
    log.clear();
    if (!bench.apb_write(kRegCtrl, kCtrlPassCommand | kCtrlPassIrqEnBit)) return false;
    const uint64_t a = log.ctrl_access;
    log.writebacks = 0;   // write-backs granted after the command's access phase
    const uint64_t limit = one_pass_bound(length, interval, force_after, uint64_t(flips) * 2) + 1000;
    if (!bench.run_until(limit, [&] { return log.irq_pass_rise != 0; })) {
        std::printf("  %zu scrub reads in the pass, of R %u\n", log.grants.size(), length);
        return false;
    }
    bench.on_cycle = nullptr;
    if (!check_sequence(bench, log, start, end, length, name)) return false;
    if (log.grants.size() != length) return bench.fail("one-pass pass: not R reads");
    const uint64_t end_grant = log.grants.back().first;
    if (log.irq_pass_rise != end_grant + 2) return bench.fail("irq_pass not two cycles after the grant of END");
    const uint64_t done_cycles = end_grant + 1 - a;   // PASS_DONE reads 1 from end_grant + 1
    const uint64_t bound = one_pass_bound(length, interval, force_after, log.writebacks);
    const uint64_t spacing_target = uint64_t(interval > 1 ? interval : 1) + force_after;
    uint64_t spacing_max = 0, spacing_min = UINT64_MAX;
    for (size_t i = 1; i < log.grants.size(); ++i) {
        const uint64_t spacing = log.grants[i].first - log.grants[i - 1].first;
        spacing_max = std::max(spacing_max, spacing);
        spacing_min = std::min(spacing_min, spacing);
    }
    char label[160];
    std::snprintf(label, sizeof label, "one-pass time, R %u INTERVAL %u FORCE_AFTER %u K %llu (bound %llu)", length,
                  interval, force_after, (unsigned long long)log.writebacks, (unsigned long long)bound);
    const bool within = done_cycles <= bound;
    figure(label, double(done_cycles), "cycles", within);
    bool spacing_ok = true;
    if (flips == 0 && length > 1) {
        std::snprintf(label, sizeof label, "one-pass scrub read spacing, full load, INTERVAL %u FORCE_AFTER %u (S %llu)",
                      interval, force_after, (unsigned long long)spacing_target);
        spacing_ok = spacing_max == spacing_target && spacing_min == spacing_target;
        figure(label, double(spacing_max), "cycles", spacing_ok);
        std::snprintf(label, sizeof label, "one-pass pause cycles per forced scrub read (max), INTERVAL %u FORCE_AFTER %u",
                      interval, force_after);
        figure(label, double(bench.figures.max_pauses_per_forced), "cycles", bench.figures.max_pauses_per_forced <= 1);
    }
    return within && spacing_ok && bench.figures.max_pauses_per_forced <= 1;
}

bool one_pass_time() {
    const uint32_t n = words();
    const uint32_t m = word_mask();
    struct Setting {
        uint32_t interval, force_after, start, end;
        int flips;
    };
    std::vector<Setting> settings;
    if (build_kind() == kBuildMax) {
        // The full RAM at the defaults is 16.8 million cycles: the defaults run on a range of
        // 2,048 words through word N-1, the whole RAM with FORCE_AFTER 3.
        settings = {{0, 255, n - 1024, 1023, 0}, {0, 3, 0, m, 0}, {2, 2, n - 40, 300, 0}, {0, 4, n - 200, 100, 12}};
    } else {
        settings = {{0, 255, 0, m, 0},          {2, 3, 0, m, 0},           {0, 1, 1, m - 1, 0},
                    {5, 2, n - 3, 2, 0},        {3, 0, 2 % n, 2 % n, 0},    {1, 4, n / 2, n / 2 - 1, 0},
                    {0, 4, 0, m, 12},           {2, 2, n - 2, n / 2, 8}};
    }
    bool ok = true;
    uint64_t seed = 110;
    for (const Setting& setting : settings) {
        ok = one_pass_time_case("one_pass_time", setting.interval, setting.force_after, setting.start & m,
                                setting.end & m, setting.flips, seed++) && ok;
        if (!ok) return false;
    }
    return ok;
}

// Zero added cycles and the pause rules in one-pass mode: random master with withdrawals,
// RAM wait states, commands and range writes at random; and with a zero-wait RAM, no pause
// behind an idle-cycle scrub read and at most one per forced steal.
bool one_pass_zero_latency() {
    bool ok = true;
    for (int zero_wait = 0; zero_wait <= 1; ++zero_wait) {
        Bench bench("one_pass_zero_latency", 120 + zero_wait);
        if (!bring_up(bench)) return false;
        RandomMasterConfig config;
        config.p_gap = zero_wait ? 0.3 : 0.15;
        config.p_withdraw = zero_wait ? 0.0 : 0.02;
        bench.master.reset(new RandomMaster(bench.params, config, 121));
        if (!zero_wait) {
            bench.ram.mode = GrantMode::kRandom;
            bench.ram.latency_lo = 0;
            bench.ram.latency_hi = 3;
        }
        bench.zero_wait_accounting = zero_wait != 0;
        if (!bench.apb_write(kRegCtrl, 0xF | kCtrlOnePassBit)) return false;
        Rng rng(122 + zero_wait);
        uint64_t commands = 0;
        const Figures before = bench.figures;
        for (int round = 0; round < 40; ++round) {
            bench.apb_write_async(kRegTiming, rng.range(0, 4) | (rng.range(1, 6) << 16));
            const uint32_t start = rng.range(0, word_mask());
            bench.apb_write_async(kRegScrubStart, start);
            bench.apb_write_async(kRegScrubEnd, (start + rng.range(0, std::min<uint32_t>(word_mask(), 300))) & word_mask());
            bench.apb_write_async(kRegCtrl, kCtrlPassCommand);
            ++commands;
            if (!bench.run(5000)) return false;
        }
        const uint64_t grants = bench.figures.master_grants - before.master_grants;
        const uint64_t steals = bench.figures.idle_steals - before.idle_steals + bench.figures.forced_steals -
                                before.forced_steals;
        char label[140];
        std::snprintf(label, sizeof label, "one-pass mode, %s: master grants checked for added cycles",
                      zero_wait ? "zero-wait RAM" : "RAM wait states 0..3");
        figure(label, double(grants), "grants", grants > 50000 && bench.figures.added_delay == 0);
        std::snprintf(label, sizeof label, "one-pass mode, %s: cycles added to master accesses",
                      zero_wait ? "zero-wait RAM" : "RAM wait states 0..3");
        figure(label, double(bench.figures.added_delay), "cycles", bench.figures.added_delay == 0);
        if (zero_wait) {
            figure("one-pass mode: pauses behind idle-cycle scrub reads", double(bench.figures.pauses_after_idle_steal),
                   "cycles", bench.figures.pauses_after_idle_steal == 0);
            figure("one-pass mode: pause cycles per forced steal (max)", double(bench.figures.max_pauses_per_forced),
                   "cycles", bench.figures.max_pauses_per_forced <= 1);
        }
        std::printf("  %llu pass commands, %llu steals\n", (unsigned long long)commands, (unsigned long long)steals);
        ok = ok && grants > 50000 && steals >= commands && bench.figures.added_delay == 0;
    }
    return ok;
}

// Write-back drops under the harness's error rates: flips at random in clean lanes at several
// rates with a running master; every drop is counted, and every word dropped is found again and
// written back later (no single-bit error left after the flips stop and three quiet passes).
bool wb_drop_rate() {
    bool ok = true;
    for (double rate : {0.001, 0.01, 0.05}) {
        Bench bench("wb_drop_rate", 130);
        if (!bring_up(bench)) return false;
        RandomMasterConfig config;
        config.p_gap = 0.3;
        bench.master.reset(new RandomMaster(bench.params, config, 131));
        if (!bench.apb_write(kRegTiming, 0 | (8u << 16))) return false;
        Rng rng(132);
        uint64_t flips = 0;
        bench.on_cycle = [&] {
            if (rng.chance(rate)) {
                const uint32_t word = rng.range(0, word_mask());
                const int lane = static_cast<int>(rng.range(0, 3));
                if (word != bench.out.ram_addr && bench.lane_errors(word, lane) == 0) {
                    bench.ram.flip(word, lane, random_mask(rng, 1));
                    ++flips;
                }
            }
        };
        const Tally base = bench.model.tally();
        const uint64_t cycles = build_kind() == kBuildMax ? 300000 : 100000;
        if (!bench.run(cycles)) return false;
        bench.on_cycle = nullptr;
        const uint64_t done = bench.model.tally().wb_done - base.wb_done;
        const uint64_t dropped = bench.model.tally().wb_dropped - base.wb_dropped;
        // Quiet: the master writes nothing new that could hide a lane; two full passes.
        bench.master.reset(new IdleMaster(133));
        const uint64_t passes = bench.figures.passes;
        if (!bench.run_until(uint64_t(words()) * 40 + 1000, [&] { return bench.figures.passes >= passes + 3; })) return false;
        const uint64_t left = bench.count_error_lanes(1);
        char label[140];
        std::snprintf(label, sizeof label, "write-backs dropped per found, %.3f flips a cycle (%llu flips, %llu done)",
                      rate, (unsigned long long)flips, (unsigned long long)done);
        const double fraction = done + dropped ? double(dropped) / double(done + dropped) : 0.0;
        figure(label, fraction, "fraction", done > 0 && left == 0);
        std::snprintf(label, sizeof label, "single-bit lanes left after three quiet passes, %.3f flips a cycle", rate);
        figure(label, double(left), "lanes", left == 0);
        ok = ok && done > 0 && left == 0;
    }
    return ok;
}

// Random traffic with one-pass commands, range writes, ONE_PASS, SCRUB_EN and PASS_IRQ_EN
// changes, PASS_DONE clears, init commands, flips and resets in operation, on the fixed seeds.
bool random_one_pass_seed(uint64_t seed, uint64_t cycles) {
    Bench bench("random_one_pass_" + std::to_string(seed), seed + 500);
    if (!bring_up(bench)) return false;
    RandomMasterConfig config;
    config.p_gap = 0.3;
    config.p_withdraw = 0.03;
    config.p_change = 0.01;
    bench.master.reset(new RandomMaster(bench.params, config, seed * 7 + 3));
    Rng rng(seed * 11 + 5);
    uint64_t resets = 0, commands = 0;
    bench.on_cycle = [&] {
        if (rng.chance(0.0005)) {
            if (rng.chance(0.5)) { bench.ram.mode = GrantMode::kFixed; bench.ram.latency = rng.range(0, 2); }
            else { bench.ram.mode = GrantMode::kRandom; bench.ram.latency_lo = 0; bench.ram.latency_hi = 3; }
        }
        if (rng.chance(0.005)) {
            const uint32_t word = rng.range(0, word_mask());
            const int lane = static_cast<int>(rng.range(0, 3));
            if (word != bench.out.ram_addr && bench.lane_errors(word, lane) == 0) bench.ram.flip(word, lane, random_mask(rng, 1));
        }
        if (bench.apb.idle() && rng.chance(0.01)) {
            ApbOp op;
            op.write = true;
            switch (rng.range(0, 7)) {
            case 0:
            case 1:
                op.addr = kRegCtrl;
                op.wdata = 0xF | kCtrlOnePassBit | kCtrlPassStartBit | (rng.chance(0.5) ? kCtrlPassIrqEnBit : 0);
                ++commands;
                break;
            case 2:
                op.addr = kRegCtrl;
                op.wdata = (rng.u32() & 0x23Fu) | 0x2u | (rng.chance(0.02) ? kCtrlInitBit : 0);
                break;
            case 3:
            case 4: {
                // A range of up to 200 words, at any place: START, then END after it.
                const uint32_t start = rng.u32();
                op.addr = kRegScrubStart;
                op.wdata = start;
                ApbOp end_op;
                end_op.write = true;
                end_op.addr = kRegScrubEnd;
                end_op.wdata = (start + rng.range(0, 200)) | (rng.u32() & 0xFFFF0000u);
                bench.apb.queue.push_back(op);
                op = end_op;
                break;
            }
            case 5: op.addr = kRegStatus; op.wdata = rng.u32(); break;
            case 6: op.addr = kRegTiming; op.wdata = rng.range(0, 5) | (rng.range(0, 6) << 16); break;
            default: op.addr = kRegPassCount; op.wdata = 0; break;
            }
            bench.apb.queue.push_back(op);
        }
    };
    for (uint64_t done = 0; done < cycles;) {
        const uint64_t chunk = rng.range(3000, 15000);
        if (!bench.run(chunk)) return false;
        done += chunk;
        if (rng.chance(0.3)) {
            if (!bench.reset(static_cast<int>(rng.range(1, 2)))) return false;
            ++resets;
        }
    }
    bench.on_cycle = nullptr;
    const Tally& tally = bench.model.tally();
    std::printf("  seed %llu: %llu cycles, %llu commands, %llu pass ends, %llu restarts, %llu resets\n",
                (unsigned long long)seed, (unsigned long long)bench.cycle, (unsigned long long)commands,
                (unsigned long long)tally.pass_ends, (unsigned long long)tally.restarts, (unsigned long long)resets);
    return tally.pass_ends > 0;
}

bool random_one_pass() {
    const std::vector<uint64_t> seeds = load_seeds();
    if (seeds.empty()) {
        std::printf("FAIL no seeds in the seed list\n");
        return false;
    }
    const uint64_t cycles = build_kind() == kBuildMax ? 150000 : 80000;
    int run = 0;
    for (uint64_t seed : seeds) {
        if (!random_one_pass_seed(seed, cycles)) return false;
        ++run;
    }
    figure("random one-pass seeds run against the model", run, "seeds", run == int(seeds.size()));
    return true;
}

// The starvation count saturates at 65535 (section "Scrub engine"): a full-load master's read
// locked un-granted by a RAM that never grants, with a scrub read due, for 70,000 cycles at
// FORCE_AFTER 65535; when the RAM answers, the saturated count forces the steal in the next
// cycle (a count that wrapped would not), compared with the model in every cycle.
bool starvation_saturates() {
    Bench bench("starvation_saturates", 140);
    if (!bring_up(bench)) return false;
    if (!bench.apb_write(kRegTiming, 0xFFFFu << 16)) return false;
    RandomMasterConfig config;
    config.p_gap = 0;
    bench.master.reset(new RandomMaster(bench.params, config, 141));
    bench.grant_hook = [](const Outputs&) { return 0; };
    if (!bench.run(70000)) return false;
    const uint32_t starve = bench.model.state().starve;
    bench.grant_hook = nullptr;
    uint64_t forced = 0;
    bench.on_cycle = [&] {
        if (bench.in.mem_req && (bench.decision.owner == kOwnerScrub || bench.decision.owner == kOwnerWriteback) &&
            bench.in.ram_grant) {
            ++forced;
        }
    };
    if (!bench.run(20)) return false;
    bench.on_cycle = nullptr;
    figure("starvation count after 70,000 cycles locked to the master (saturates at 65535)", starve, "cycles",
           starve == 65535);
    figure("forced steals in the 20 cycles after the RAM answers, FORCE_AFTER 65535", double(forced), "reads",
           forced >= 1);
    return starve == 65535 && forced >= 1;
}

// ---------------------------------------------------------------------------------------------

struct TestCase {
    const char* name;
    std::function<bool()> run;
    unsigned builds;
};

std::vector<TestCase> all_tests() {
    // Every test is listed in the builds at the ends of the RAM_BYTES_LOG2 range too; the
    // fragment leaves out there those that cannot run at that size, each with its reason.
    const unsigned ends = kBuildMin | kBuildMax;
    const unsigned both = kBuildDefault | kBuildSmall | ends;
    const unsigned all = both;
    return {
        {"idle_after_reset", idle_after_reset, both},
        {"regs_identity", regs_identity, both},
        {"init_timing", init_timing, both},
        {"reset_during_init", reset_during_init, both},
        {"pass_bound_default", pass_bound_default, kBuildDefault | ends},
        {"pass_bound_settings", pass_bound_settings, both},
        {"pass_bound_writebacks", pass_bound_writebacks, both},
        {"first_pass_after_init", first_pass_after_init, kBuildDefault | ends},
        {"pause_accounting", pause_accounting, both},
        {"zero_latency", zero_latency, kBuildDefault | ends},
        {"inject_errors", inject_errors, kBuildDefault | ends},
        {"random_seeds", random_seeds, both},
        {"stuck_grant", stuck_grant, both},
        {"counter_limits", counter_limits, both},
        {"master_hold_break", master_hold_break, both},
        {"wb_master_write", wb_master_write, kBuildDefault | ends},
        {"ce_read_while_pending", ce_read_while_pending, kBuildDefault | ends},
        {"init_while_scrub_ungranted", init_while_scrub_ungranted, kBuildDefault | ends},
        {"init_vs_writeback", init_vs_writeback, kBuildDefault | ends},
        {"withdraw_behind_scrub", withdraw_behind_scrub, both},
        {"init_vs_locked_writeback", init_vs_locked_writeback, kBuildDefault | ends},
        {"withdraw_while_steal_wanted", withdraw_while_steal_wanted, both},
        {"threshold_jump", threshold_jump, kBuildDefault | ends},
        {"reset_with_writeback", reset_with_writeback, kBuildDefault | ends},
        {"wb_dropped_two", wb_dropped_two, kBuildDefault | ends},
        {"errors_and_records", errors_and_records, kBuildDefault | ends},
        {"gcd_iss", gcd_iss, kBuildDefault | ends},
        {"scrub_range", scrub_range, all},
        {"range_writes", range_writes, all},
        {"one_pass_mode", one_pass_mode, all},
        {"one_pass_time", one_pass_time, all},
        {"one_pass_zero_latency", one_pass_zero_latency, all},
        {"wb_drop_rate", wb_drop_rate, all},
        {"random_one_pass", random_one_pass, all},
        {"starvation_saturates", starvation_saturates, all},
    };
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
    const std::vector<TestCase> tests = all_tests();
    if (argc < 2) {
        std::printf("usage: %s <test>|--list [+verilator+...]\n", argv[0]);
        return 2;
    }
    if (std::strcmp(argv[1], "--list") == 0) {
        for (const TestCase& test : tests) {
            if (test.builds & build_kind()) std::printf("%s\n", test.name);
        }
        return 0;
    }
    for (const TestCase& test : tests) {
        if (std::strcmp(argv[1], test.name) != 0) continue;
        if (!(test.builds & build_kind())) {
            std::printf("FAIL %s: not a test of this build's parameters\n", test.name);
            return 2;
        }
        const auto start = std::chrono::steady_clock::now();
        const bool ok = test.run() && g_figure_failures == 0;
        const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
        std::printf("%s %s (%.1f s)\n", ok ? "PASS" : "FAIL", test.name, seconds);
        return ok ? 0 : 1;
    }
    std::printf("unknown test %s\n", argv[1]);
    return 2;
}
