// Block-level tests of kite_lockstep: identical runs (false alarms), flipped shadow bits,
// register self-tests of both units and of one unit, the boot self-test, the named corner
// cases, and directed tests that drive the ports alone with expected values typed in from the
// specification; the two-rail pair is checked in every cycle; each test runs in a process of
// its own.
#include <algorithm>
#include <chrono>
#include <cstdio>
#include <cstring>
#include <fstream>
#include <iterator>
#include <memory>
#include <numeric>
#include <sstream>
#include <string>
#include <vector>

#include "lockstep_bench.h"

#ifndef HARNESS_CASES_DIR
#define HARNESS_CASES_DIR "tests/cases"
#endif

using namespace kl_tb;

namespace {

// Targets of the specification (Targets and the make targets that measure them).
constexpr uint64_t kFalseAlarmCycles = 2000000;
constexpr uint64_t kFlipTarget = 10000;
constexpr int kSelfTestRounds = 4;

// GCD routine memory map (the listing's header).
constexpr uint32_t kTableBase = 0x1000;
constexpr uint32_t kResultBase = 0x1800;
constexpr uint32_t kDoneAddr = 0x17F8;

int g_figure_failures = 0;

void figure(const char* name, double value, const char* unit, bool pass) {
    std::printf("FIGURE %-46s %12.0f %-8s %s\n", name, value, unit, pass ? "PASS" : "FAIL");
    if (!pass) ++g_figure_failures;
}

uint32_t field_width(const kl::Params& params, int field) {
    const uint32_t widths[5] = {1, uint32_t(params.addr_w), 4, 32, uint32_t(params.aux_w)};
    return widths[field];
}

uint32_t groups_of(uint32_t fields) { return ((fields & 0xF) ? 1u : 0u) | ((fields & 0x10) ? 2u : 0u); }

struct Gcd {
    std::map<uint32_t, uint32_t> image;
    std::vector<std::pair<uint32_t, uint32_t>> pairs;
    uint32_t entry = 0;
};

bool load_gcd(Gcd& gcd) {
    const tb::Listing listing = tb::load_listing(std::string(HARNESS_CASES_DIR) + "/gcd.lst");
    std::ifstream file(std::string(HARNESS_CASES_DIR) + "/gcd_pairs.txt");
    std::string line;
    while (std::getline(file, line)) {
        if (line.empty() || line[0] == '#') continue;
        std::istringstream fields(line);
        uint32_t first = 0;
        uint32_t second = 0;
        if (fields >> first >> second) gcd.pairs.emplace_back(first, second);
    }
    if (listing.words.empty() || gcd.pairs.empty()) return false;
    gcd.image = listing.words;
    gcd.entry = listing.entry;
    gcd.image[kTableBase] = uint32_t(gcd.pairs.size());
    for (size_t i = 0; i < gcd.pairs.size(); ++i) {
        gcd.image[kTableBase + 4 + 8 * uint32_t(i)] = gcd.pairs[i].first;
        gcd.image[kTableBase + 8 + 8 * uint32_t(i)] = gcd.pairs[i].second;
    }
    return true;
}

// Starts a program: new memory image and cores, then a reset of the block and the cores.
void start(Bench& bench, const std::map<uint32_t, uint32_t>& image, uint32_t entry) {
    bench.load_program(image, entry);
    bench.reset(1 + int(bench.rng.below(3)));
}

// Half the random programs run with interrupts on.
void start_random(Bench& bench) {
    const bool interrupts = bench.rng.chance(0.5);
    const Program program = random_program(bench.rng.u64(), 120 + int(bench.rng.below(200)), interrupts);
    start(bench, program.words, program.entry);
}

// Runs the GCD routine to its done flag and checks the primary's results against std::gcd.
bool run_gcd(Bench& bench, const Gcd& gcd, uint64_t limit) {
    start(bench, gcd.image, gcd.entry);
    uint64_t cycles = 0;
    while (bench.mem.read_byte_addr(kDoneAddr) != 1 && cycles < limit) {
        bench.step();
        ++cycles;
    }
    if (bench.mem.read_byte_addr(kDoneAddr) != 1) return bench.fail("GCD routine did not finish");
    for (size_t i = 0; i < gcd.pairs.size(); ++i) {
        const uint32_t want = std::gcd(gcd.pairs[i].first, gcd.pairs[i].second);
        const uint32_t got = bench.mem.read_byte_addr(kResultBase + 12 * uint32_t(i));
        if (got != want) return bench.fail("GCD result " + std::to_string(i) + " wrong");
    }
    if (!bench.primary->iss.error().empty()) return bench.fail("primary: " + bench.primary->iss.error());
    if (!bench.shadow->iss.error().empty()) return bench.fail("shadow: " + bench.shadow->iss.error());
    bench.run(200);   // the halt loop
    return true;
}

// Steps until the field is compared in the prepared cycle, then flips one bit of it there.
// Returns false if the field was not compared within the limit.
bool flip_when_qualified(Bench& bench, int field, int bit, uint64_t limit, kl::CoreOut* pri,
                         kl::CoreOut* shd, uint64_t* stamp) {
    for (uint64_t i = 0; i < limit; ++i) {
        bench.prepare();
        if (bench.qualified(field)) {
            bench.flips.push_back(Flip{field, bit});
            *pri = bench.delayed_primary();
            *shd = bench.next_in.shd;
            switch (field) {
            case kl::kFieldReq: shd->req = !shd->req; break;
            case kl::kFieldAddr: shd->addr ^= 1u << bit; break;
            default: break;
            }
            *stamp = bench.since_rst;
            bench.finish();
            return true;
        }
        bench.finish();
    }
    return false;
}

bool expect_read(Bench& bench, uint32_t offset, uint32_t want, const char* what) {
    const ApbResult result = bench.apb_read(offset);
    if (result.slverr) return bench.fail(std::string(what) + ": PSLVERR on a mapped offset");
    if (result.rdata != want) {
        char text[160];
        std::snprintf(text, sizeof text, "%s reads 0x%08x, expected 0x%08x", what, result.rdata, want);
        return bench.fail(text);
    }
    return true;
}

void clear_all(Bench& bench) {
    bench.apb_write(kl::kRegStatus, 0x7);
    bench.apb_write(kl::kRegCount, 0);
}

void print_flip_figures(Bench& bench) {
    figure("flips flagged in their field within 2 cycles", double(bench.flips_flagged), "flips",
           bench.flips_flagged == bench.flips_expected && bench.flips_missed == 0);
    // The specification flags a flip exactly one cycle after the divergent cycle.
    figure("flips flagged two cycles after the divergence (specified: one)",
           double(bench.latency_hist[2]), "flips", bench.latency_hist[2] == 0);
    figure("false alarms", double(bench.false_alarms), "cycles", bench.false_alarms == 0);
    figure("cycles with the two-rail pair checked", double(bench.pair_cycles), "cycles", bench.pair_cycles > 0);
}

// Identical runs: the GCD routine and random programs, memory pauses, idle cycles and
// random unqualified outputs; no flip, so no alarm is allowed.
bool test_false_alarm() {
    Bench bench("lockstep_false_alarm", g_seed);
    Gcd gcd;
    if (!load_gcd(gcd)) return bench.fail("cannot read the GCD listing or its pairs");
    const double grants[3] = {1.0, 0.8, 0.5};
    int round = 0;
    uint64_t gcd_runs = 0;
    uint64_t interrupts = 0;
    uint64_t shadow_interrupts = 0;
    while (bench.armed_cycles < kFalseAlarmCycles && bench.ok()) {
        bench.mem.grant_probability = grants[round % 3];
        if (round % 4 == 0) {
            if (!run_gcd(bench, gcd, 200000)) return false;
            ++gcd_runs;
        } else {
            start_random(bench);
            bench.run(40000 + bench.rng.below(40000));
            if (!bench.primary->iss.error().empty()) return bench.fail("primary: " + bench.primary->iss.error());
            if (!bench.shadow->iss.error().empty()) return bench.fail("shadow: " + bench.shadow->iss.error());
            interrupts += bench.primary->iss.interrupts_taken();
            shadow_interrupts += bench.shadow->iss.interrupts_taken();
        }
        ++round;
    }
    expect_read(bench, kl::kRegStatus, 0, "STATUS");
    expect_read(bench, kl::kRegCount, 0, "COUNT");
    figure("compared cycles, identical runs", double(bench.armed_cycles), "cycles",
           bench.armed_cycles >= kFalseAlarmCycles);
    figure("cycles with mismatch high", double(bench.mismatch_cycles), "cycles", bench.mismatch_cycles == 0);
    figure("compared cycles with differing unqualified outputs", double(bench.unqualified_differ), "cycles",
           bench.unqualified_differ > bench.armed_cycles / 20);
    figure("GCD runs with correct results", double(gcd_runs), "runs", gcd_runs > 0);
    figure("interrupts taken by the primary in random programs", double(interrupts), "entries", interrupts > 0);
    figure("interrupts taken by the shadow in random programs", double(shadow_interrupts), "entries",
           shadow_interrupts > 0);
    print_flip_figures(bench);
    return bench.ok();
}

// Single flipped shadow bits in every compared field at random cycles; each flagged, and the
// first-mismatch record read back and cleared.
bool test_flip() {
    Bench bench("lockstep_flip", g_seed);
    start_random(bench);
    uint64_t flips = 0;
    uint64_t records_right = 0;
    uint64_t field_flips[5] = {};
    while (flips < kFlipTarget && bench.ok()) {
        if (flips % 1000 == 999) {
            bench.mem.grant_probability = bench.rng.chance(0.5) ? 1.0 : 0.7;
            start_random(bench);
        }
        bench.run(bench.rng.below(40));
        const int field = int(bench.rng.below(5));
        const int bit = int(bench.rng.below(field_width(bench.params, field)));
        kl::CoreOut pri;
        kl::CoreOut shd;
        uint64_t stamp = 0;
        if (!flip_when_qualified(bench, field, bit, 5000, &pri, &shd, &stamp)) {
            return bench.fail("field " + std::to_string(field) + " not compared for 5000 cycles");
        }
        ++flips;
        ++field_flips[field];
        bench.run(2);
        const uint32_t fields = 1u << field;
        const uint32_t info = fields | (groups_of(fields) << 8) | (uint32_t(pri.req) << 16) |
                              (uint32_t(shd.req) << 17);
        bool right = expect_read(bench, kl::kRegFirstInfo, info, "FIRST_INFO");
        right = expect_read(bench, kl::kRegFirstStamp, uint32_t(stamp), "FIRST_STAMP") && right;
        right = expect_read(bench, kl::kRegFirstPriAddr, pri.addr, "FIRST_PRI_ADDR") && right;
        right = expect_read(bench, kl::kRegFirstShdAddr, shd.addr, "FIRST_SHD_ADDR") && right;
        right = expect_read(bench, kl::kRegCount, 1, "COUNT") && right;
        right = expect_read(bench, kl::kRegStatus, kl::kStatusMismatch | kl::kStatusError, "STATUS") && right;
        if (right) ++records_right;
        clear_all(bench);
    }
    figure("single-bit shadow flips in compared fields", double(flips), "flips", flips >= kFlipTarget);
    for (int field = 0; field < 5; ++field) {
        static const char* names[5] = {"request", "address", "enables", "write data", "aux"};
        const std::string name = std::string("flips in field ") + names[field];
        figure(name.c_str(), double(field_flips[field]), "flips", field_flips[field] > 0);
    }
    figure("records with right group, fields, stamp, addresses", double(records_right), "flips",
           records_right == flips);
    print_flip_figures(bench);
    return bench.ok();
}

// Register self-test of every compared bit, several rounds, with and without INJ_ERR.
bool test_selftest() {
    Bench bench("lockstep_selftest", g_seed);
    bench.predict = false;   // the self-test's mismatches are checked here and by the model
    bench.mem.grant_probability = 0.8;
    start_random(bench);
    const int cmp_w = bench.params.cmp_w();
    std::vector<int> order(cmp_w);
    std::iota(order.begin(), order.end(), 0);
    uint64_t tests = 0;
    uint64_t flagged = 0;
    std::vector<int> per_bit(cmp_w, 0);
    for (int round = 0; round < kSelfTestRounds && bench.ok(); ++round) {
        std::shuffle(order.begin(), order.end(), std::mt19937_64(bench.rng.u64()));
        for (int index : order) {
            const bool inj_err = bench.rng.chance(0.5);
            bench.apb_write(kl::kRegCtrl, kl::kCtrlReset | (inj_err ? kl::kCtrlInjErr : 0));
            int bit = 0;
            const int field = kl::field_of_index(bench.params, index, &bit);
            const uint32_t fields = 1u << field;
            bench.apb_write(kl::kRegInject, kl::kInjArm | uint32_t(index));
            ++tests;
            bool seen = false;
            for (int cycle = 0; cycle < 20000 && !seen; ++cycle) {
                bench.step();
                if (bench.last_out.mismatch) {
                    if (bench.last_out.mismatch_fields != fields) {
                        bench.fail("self-test of bit " + std::to_string(index) + " flagged other fields");
                    }
                    seen = true;
                }
            }
            const uint32_t status = kl::kStatusInjected | (inj_err ? kl::kStatusError : 0);
            bool right = seen;
            right = expect_read(bench, kl::kRegInject, uint32_t(index) | (fields << 16), "INJECT") && right;
            right = expect_read(bench, kl::kRegStatus, status, "STATUS after a self-test") && right;
            right = expect_read(bench, kl::kRegCount, 0, "COUNT after a self-test") && right;
            if (right) {
                ++flagged;
                ++per_bit[index];
            } else if (!seen) {
                bench.fail("self-test of bit " + std::to_string(index) + " not flagged");
            }
            bench.apb_write(kl::kRegStatus, 0x7);
        }
    }
    // A self-test while its group is disabled is consumed and not flagged; a cancelled or
    // out-of-range command changes nothing.
    bench.apb_write(kl::kRegCtrl, kl::kCtrlAuxEn);
    bench.apb_write(kl::kRegInject, kl::kInjArm | 0);
    bench.run(4);
    expect_read(bench, kl::kRegStatus, 0, "STATUS after a self-test of a disabled group");
    expect_read(bench, kl::kRegInject, 0, "INJECT after a self-test of a disabled group");
    bench.apb_write(kl::kRegCtrl, kl::kCtrlReset);
    bench.apb_write(kl::kRegInject, kl::kInjArm | uint32_t(cmp_w));
    bench.run(4);
    expect_read(bench, kl::kRegInject, 0, "INJECT after an out-of-range index");
    expect_read(bench, kl::kRegStatus, 0, "STATUS after an out-of-range index");
    const int wdata_index = 1 + bench.params.addr_w + 4;
    bench.apb_write(kl::kRegInject, kl::kInjArm | uint32_t(wdata_index));
    bench.apb_write(kl::kRegInject, 0);
    bench.run(4);
    const ApbResult after_cancel = bench.apb_read(kl::kRegInject);
    if (after_cancel.rdata & (1u << 8)) bench.fail("INJECT still pending after a cancel");
    const int covered = int(std::count_if(per_bit.begin(), per_bit.end(), [](int n) { return n > 0; }));
    figure("self-tests flagged", double(flagged), "tests", flagged == tests && tests > 0);
    figure("compared bits self-tested and flagged", double(covered), "bits", covered == cmp_w);
    return bench.ok();
}

// Divergence in the first compared cycle after reset, none possible before.
bool test_first_cycle() {
    Bench bench("lockstep_first_cycle", g_seed);
    start_random(bench);
    uint64_t first_flagged = 0;
    const int rounds = 300;
    for (int round = 0; round < rounds && bench.ok(); ++round) {
        bench.reset(1 + int(bench.rng.below(3)));
        // Warm-up cycles: a flip in every cycle, none may be flagged.
        for (int cycle = 0; cycle < bench.params.delay; ++cycle) {
            bench.prepare();
            bench.flips.push_back(Flip{kl::kFieldAux, 0});
            bench.flips.push_back(Flip{kl::kFieldReq, 0});
            bench.finish();
        }
        const int field = bench.rng.chance(0.5) ? kl::kFieldAux : kl::kFieldReq;
        bench.prepare();
        if (bench.since_rst != uint64_t(bench.params.delay) || !bench.qualified(field)) {
            return bench.fail("first compared cycle not where the specification puts it");
        }
        const uint64_t stamp = bench.since_rst;
        bench.flips.push_back(Flip{field, 0});
        bench.finish();
        bench.step();
        if (bench.last_out.mismatch && bench.last_out.mismatch_fields == (1u << field)) ++first_flagged;
        expect_read(bench, kl::kRegFirstStamp, uint32_t(stamp), "FIRST_STAMP of the first compared cycle");
        bench.run(bench.rng.below(100));
    }
    figure("divergences in the first compared cycle flagged", double(first_flagged), "rounds",
           first_flagged == uint64_t(rounds));
    print_flip_figures(bench);
    return bench.ok();
}

// Flips while a group is disabled raise nothing; after re-enabling, only new ones do.
bool test_group_disable() {
    Bench bench("lockstep_group_disable", g_seed);
    start_random(bench);
    for (int round = 0; round < 40 && bench.ok(); ++round) {
        const bool mem_off = round % 2 == 0;
        const uint32_t ctrl = mem_off ? kl::kCtrlAuxEn : kl::kCtrlMemEn;
        bench.apb_write(kl::kRegCtrl, ctrl);
        bench.harness_enables = mem_off ? 0x10 : 0x0F;
        const uint64_t expected_before = bench.flips_expected;
        for (int flip = 0; flip < 60; ++flip) {
            const int field = int(bench.rng.below(5));
            kl::CoreOut pri;
            kl::CoreOut shd;
            uint64_t stamp = 0;
            flip_when_qualified(bench, field, int(bench.rng.below(field_width(bench.params, field))), 5000,
                                &pri, &shd, &stamp);
            bench.run(bench.rng.below(6));
        }
        bench.run(3);
        const bool disabled_flips = bench.flips_silent > 0;
        if (!disabled_flips) bench.fail("no flip of a disabled group");
        // Only the enabled group's flips count, one real event each, saturating.
        const uint64_t count_max = (1ull << bench.params.count_w) - 1;
        const uint64_t enabled_flips = bench.flips_expected - expected_before;
        expect_read(bench, kl::kRegCount, uint32_t(std::min(enabled_flips, count_max)),
                    "COUNT after flips with one group disabled");
        clear_all(bench);
        bench.apb_write(kl::kRegCtrl, kl::kCtrlReset);
        bench.harness_enables = 0x1F;
        bench.run(50);   // nothing from the disabled period may show now
        const int field = mem_off ? int(bench.rng.below(4)) : kl::kFieldAux;
        kl::CoreOut pri;
        kl::CoreOut shd;
        uint64_t stamp = 0;
        flip_when_qualified(bench, field, 0, 5000, &pri, &shd, &stamp);
        bench.run(2);
        expect_read(bench, kl::kRegFirstInfo,
                    (1u << field) | (groups_of(1u << field) << 8) | (uint32_t(pri.req) << 16) |
                        (uint32_t(shd.req) << 17),
                    "FIRST_INFO of a new divergence after re-enabling");
        expect_read(bench, kl::kRegCount, 1, "COUNT after re-enabling");
        clear_all(bench);
    }
    figure("flips in a disabled group, not flagged", double(bench.flips_silent), "flips", bench.flips_silent > 0);
    print_flip_figures(bench);
    return bench.ok();
}

// Resets in operation: block and cores together, cores held longer, cores alone; flips at
// random, none lost and no false alarm across the resets and their warm-up.
bool test_reset_in_operation() {
    Bench bench("lockstep_reset_in_operation", g_seed);
    Gcd gcd;
    if (!load_gcd(gcd)) return bench.fail("cannot read the GCD listing or its pairs");
    start(bench, gcd.image, gcd.entry);
    uint64_t resets[3] = {};
    for (int round = 0; round < 400 && bench.ok(); ++round) {
        const uint64_t run = 20 + bench.rng.below(400);
        for (uint64_t cycle = 0; cycle < run; ++cycle) {
            bench.prepare();
            if (bench.rng.chance(0.02)) {
                const int field = int(bench.rng.below(5));
                bench.flips.push_back(Flip{field, int(bench.rng.below(field_width(bench.params, field)))});
            }
            bench.finish();
        }
        const uint32_t kind = bench.rng.below(3);
        ++resets[kind];
        if (kind == 0) {
            bench.reset(1 + int(bench.rng.below(4)));
            expect_read(bench, kl::kRegStatus, 0, "STATUS after a reset");
        } else if (kind == 1) {
            bench.core_reset_extra = true;
            bench.reset(1 + int(bench.rng.below(2)));
            bench.run(1 + bench.rng.below(5));
            bench.core_reset_extra = false;
        } else {
            bench.core_reset_extra = true;
            bench.run(1 + bench.rng.below(3));
            bench.core_reset_extra = false;
        }
        if (bench.rng.chance(0.1)) clear_all(bench);
    }
    figure("block resets in operation", double(resets[0]), "resets", resets[0] > 0);
    figure("block resets with cores held longer", double(resets[1]), "resets", resets[1] > 0);
    figure("core-only resets in operation", double(resets[2]), "resets", resets[2] > 0);
    print_flip_figures(bench);
    return bench.ok();
}

// Simultaneous divergence in both groups: both fields flagged, both groups recorded.
bool test_both_groups() {
    Bench bench("lockstep_both_groups", g_seed);
    start_random(bench);
    uint64_t right = 0;
    const int rounds = 2000;
    for (int round = 0; round < rounds && bench.ok(); ++round) {
        bench.run(bench.rng.below(30));
        const int field = int(bench.rng.below(4));
        const int bit = int(bench.rng.below(field_width(bench.params, field)));
        bool done = false;
        kl::CoreOut pri;
        kl::CoreOut shd;
        for (int cycle = 0; cycle < 5000 && !done; ++cycle) {
            bench.prepare();
            if (bench.qualified(field)) {
                bench.flips.push_back(Flip{field, bit});
                bench.flips.push_back(Flip{kl::kFieldAux, int(bench.rng.below(bench.params.aux_w))});
                pri = bench.delayed_primary();
                shd = bench.next_in.shd;
                if (field == kl::kFieldReq) shd.req = !shd.req;
                done = true;
            }
            bench.finish();
        }
        if (!done) return bench.fail("memory field not compared for 5000 cycles");
        bench.step();
        const uint32_t fields = (1u << field) | 0x10;
        if (bench.last_out.mismatch_fields == fields) ++right;
        expect_read(bench, kl::kRegFirstInfo,
                    fields | (3u << 8) | (uint32_t(pri.req) << 16) | (uint32_t(shd.req) << 17),
                    "FIRST_INFO of a divergence in both groups");
        expect_read(bench, kl::kRegCount, 1, "COUNT of a divergence in both groups");
        clear_all(bench);
    }
    figure("divergences in both groups, both flagged", double(right), "rounds", right == uint64_t(rounds));
    print_flip_figures(bench);
    return bench.ok();
}

// A divergence lasting longer than the count can hold: the count saturates and stays.
bool test_count_saturation() {
    Bench bench("lockstep_count_saturation", g_seed);
    start_random(bench);
    bench.run(20);
    const uint64_t count_max = (bench.params.count_w >= 32) ? 0xFFFFFFFFull : ((1ull << bench.params.count_w) - 1);
    const uint64_t cycles = count_max + 5;
    const uint64_t first_stamp = bench.since_rst;
    for (uint64_t cycle = 0; cycle < cycles; ++cycle) {
        bench.prepare();
        bench.flips.push_back(Flip{kl::kFieldAux, int(cycle % uint64_t(bench.params.aux_w))});
        bench.finish();
    }
    bench.run(2);
    expect_read(bench, kl::kRegCount, uint32_t(count_max), "COUNT after a long divergence");
    expect_read(bench, kl::kRegFirstStamp, uint32_t(first_stamp), "FIRST_STAMP after a long divergence");
    kl::CoreOut pri;
    kl::CoreOut shd;
    uint64_t stamp = 0;
    flip_when_qualified(bench, kl::kFieldAux, 1, 10, &pri, &shd, &stamp);
    bench.run(2);
    expect_read(bench, kl::kRegCount, uint32_t(count_max), "COUNT stays saturated");
    bench.apb_write(kl::kRegCount, 0x12345);
    expect_read(bench, kl::kRegCount, 0, "COUNT after a write");
    flip_when_qualified(bench, kl::kFieldAux, 1, 10, &pri, &shd, &stamp);
    bench.run(2);
    expect_read(bench, kl::kRegCount, 1, "COUNT counts again after a write");
    figure("divergent cycles driven into the count", double(cycles), "cycles", cycles > count_max);
    print_flip_figures(bench);
    return bench.ok();
}

// A perturbed shadow: one read-data bit the shadow receives is flipped, so its program may
// go its own way; the model predicts every alarm and record.
bool test_perturbed_shadow() {
    Bench bench("lockstep_perturbed_shadow", g_seed);
    bench.predict = false;
    Gcd gcd;
    if (!load_gcd(gcd)) return bench.fail("cannot read the GCD listing or its pairs");
    uint64_t diverged = 0;
    const int rounds = 60;
    for (int round = 0; round < rounds && bench.ok(); ++round) {
        if (round % 2 == 0) {
            start(bench, gcd.image, gcd.entry);
        } else {
            start_random(bench);
        }
        bench.run(50 + bench.rng.below(2000));
        bench.shadow_rdata_xor = 1u << bench.rng.below(32);
        bench.step();
        const uint64_t before = bench.mismatch_cycles;
        bench.run(3000);
        if (bench.mismatch_cycles > before) ++diverged;
    }
    figure("perturbed shadows that diverged", double(diverged), "runs", diverged > 0);
    return bench.ok();
}

// Register map: ID, CONFIG, access rules, write-one-to-clear, unmapped offsets, a clear in the
// cycle of a new event, then random register traffic against the model.
bool test_registers() {
    Bench bench("lockstep_registers", g_seed);
    start_random(bench);
    const kl::Params& params = bench.params;
    const uint32_t config = uint32_t(params.delay) | (uint32_t(params.aux_w) << 8) |
                            (uint32_t(params.addr_w) << 16) | (uint32_t(params.count_w) << 24);
    expect_read(bench, kl::kRegId, kl::kIdValue, "ID");
    expect_read(bench, kl::kRegConfig, config, "CONFIG");
    expect_read(bench, kl::kRegCtrl, kl::kCtrlReset, "CTRL after reset");
    const uint32_t read_only[] = {kl::kRegId, kl::kRegConfig, kl::kRegFirstInfo, kl::kRegFirstStamp,
                                  kl::kRegFirstPriAddr, kl::kRegFirstShdAddr, kl::kRegCycle};
    for (uint32_t offset : read_only) bench.apb_write(offset, bench.rng.u32());
    expect_read(bench, kl::kRegId, kl::kIdValue, "ID after a write");
    expect_read(bench, kl::kRegConfig, config, "CONFIG after a write");
    expect_read(bench, kl::kRegFirstInfo, 0, "FIRST_INFO after a write");
    const ApbResult cycle_a = bench.apb_read(kl::kRegCycle);
    const ApbResult cycle_b = bench.apb_read(kl::kRegCycle);
    if (cycle_b.rdata - cycle_a.rdata != 2) bench.fail("CYCLE does not count one per cycle");
    bench.apb_write(kl::kRegCtrl, 0xFFFFFFFF);
    expect_read(bench, kl::kRegCtrl, 0x7, "CTRL after writing ones");
    bench.apb_write(kl::kRegCtrl, kl::kCtrlReset);
    // Unmapped offsets: PSLVERR, zero data, no effect.
    uint64_t unmapped = 0;
    for (int i = 0; i < 300; ++i) {
        const uint32_t first_unmapped = kl::kLastMapped + 4;
        const uint32_t offset = first_unmapped + 4 * bench.rng.below((0x1000 - first_unmapped) / 4);
        const ApbResult result =
            bench.rng.chance(0.5) ? bench.apb_read(offset) : bench.apb_write(offset, bench.rng.u32());
        if (!result.slverr || result.rdata != 0) bench.fail("unmapped offset without PSLVERR");
        ++unmapped;
    }
    expect_read(bench, kl::kRegCtrl, kl::kCtrlReset, "CTRL after unmapped writes");
    // Write-one-to-clear, bit by bit.
    kl::CoreOut pri;
    kl::CoreOut shd;
    uint64_t stamp = 0;
    flip_when_qualified(bench, kl::kFieldAux, 0, 10, &pri, &shd, &stamp);
    bench.run(2);
    expect_read(bench, kl::kRegStatus, kl::kStatusMismatch | kl::kStatusError, "STATUS after a mismatch");
    bench.apb_write(kl::kRegStatus, 0);
    expect_read(bench, kl::kRegStatus, kl::kStatusMismatch | kl::kStatusError, "STATUS after writing zero");
    bench.apb_write(kl::kRegStatus, kl::kStatusMismatch);
    expect_read(bench, kl::kRegStatus, kl::kStatusError, "STATUS after clearing MISMATCH");
    if (!bench.last_out.lockstep_error) bench.fail("lockstep_error fell without its clear");
    expect_read(bench, kl::kRegFirstInfo, 0, "FIRST_INFO after clearing MISMATCH");
    bench.apb_write(kl::kRegStatus, kl::kStatusError);
    bench.step();
    if (bench.last_out.lockstep_error) bench.fail("lockstep_error stays after its clear");
    clear_all(bench);
    // A clear in the cycle of a new event: the event sets the bits again and is recorded.
    bool flipped = false;
    uint64_t event_stamp = 0;
    int access_cycles = 0;
    bench.on_prepare = [&](Bench& b) {
        if (b.next_in.psel && b.next_in.penable && ++access_cycles == 1) {
            b.flips.push_back(Flip{kl::kFieldAux, 2});
            event_stamp = b.since_rst;
            flipped = true;
        }
    };
    bench.apb_write(kl::kRegStatus, 0x7);
    bench.on_prepare = nullptr;
    bench.run(2);
    if (!flipped) bench.fail("no flip in the access cycle");
    expect_read(bench, kl::kRegStatus, kl::kStatusMismatch | kl::kStatusError, "STATUS after clear and event");
    expect_read(bench, kl::kRegFirstStamp, uint32_t(event_stamp), "FIRST_STAMP of the event in the clear");
    clear_all(bench);
    // Random register traffic, with flips; the model checks every cycle.
    bench.predict = false;
    for (int i = 0; i < 3000 && bench.ok(); ++i) {
        const uint32_t offset = 4 * bench.rng.below(14);
        uint32_t data = bench.rng.u32();
        if (offset == kl::kRegInject && bench.rng.chance(0.7)) data = (data & ~0x7Fu) | bench.rng.below(params.cmp_w() + 8);
        if (bench.rng.chance(0.5)) {
            bench.apb_read(offset);
        } else {
            bench.apb_write(offset, data);
        }
        bench.prepare();
        if (bench.rng.chance(0.3)) {
            const int field = int(bench.rng.below(5));
            bench.flips.push_back(Flip{field, int(bench.rng.below(field_width(params, field)))});
        }
        bench.finish();
    }
    figure("unmapped accesses answered with PSLVERR", double(unmapped), "accesses", unmapped == 300);
    return bench.ok();
}

// Register writes in the cycle of an event: a CTRL write acts from the next cycle, a COUNT
// write counts the event of its own cycle from zero, and an INJECT write in the cycle its
// pending self-test is applied wins for the cycles after.
bool test_register_races() {
    Bench bench("lockstep_register_races", g_seed);
    start_random(bench);
    bench.run(10);   // past the warm-up
    const kl::Params& params = bench.params;
    int access_cycles = 0;
    auto flip_in_access = [&](int field) {
        access_cycles = 0;
        bench.on_prepare = [&, field](Bench& b) {
            if (b.next_in.psel && b.next_in.penable && access_cycles++ == 0) b.flips.push_back(Flip{field, 0});
        };
    };
    for (int round = 0; round < 200 && bench.ok(); ++round) {
        // The bench predicts with the enables as they were before the write's edge.
        const bool disable = round % 2 == 0;
        if (!disable) {
            bench.apb_write(kl::kRegCtrl, kl::kCtrlAuxEn);
            bench.harness_enables = 0x10;
        }
        flip_in_access(kl::kFieldReq);
        bench.apb_write(kl::kRegCtrl, disable ? kl::kCtrlAuxEn : kl::kCtrlReset);
        bench.on_prepare = nullptr;
        bench.harness_enables = disable ? 0x10 : 0x1F;
        bench.run(2);
        expect_read(bench, kl::kRegCount, disable ? 1 : 0, "COUNT after a flip in a CTRL write");
        clear_all(bench);
        bench.apb_write(kl::kRegCtrl, kl::kCtrlReset);
        bench.harness_enables = 0x1F;
        // COUNT write and a real event in one cycle.
        flip_in_access(kl::kFieldAux);
        bench.apb_write(kl::kRegCount, bench.rng.u32());
        bench.on_prepare = nullptr;
        bench.run(2);
        expect_read(bench, kl::kRegCount, 1, "COUNT after a write in the cycle of an event");
        clear_all(bench);
        bench.run(bench.rng.below(10));
    }
    uint64_t races = 0;
    if (params.delay > 0) {
        bench.predict = false;
        const uint32_t wdata_lsb = 1 + uint32_t(params.addr_w) + 4;
        for (int round = 0; round < 300 && bench.ok(); ++round) {
            const uint32_t index = wdata_lsb + bench.rng.below(32);
            bench.apb_write(kl::kRegInject, kl::kInjArm | index);
            bool timed = false;
            for (int cycle = 0; cycle < 5000 && !timed; ++cycle) {
                bench.prepare();
                if (bench.qualified(kl::kFieldWdata)) {
                    bench.finish();   // applied here, not in a timed write
                    break;
                }
                // The compare of the next cycle meets the primary's outputs of DELAY-1 cycles
                // ago (or this cycle's), and in lockstep the shadow's equal them.
                const kl::CoreOut next = params.delay == 1 ? bench.primary->out : bench.primary_history[params.delay - 2];
                if (next.req && next.we != 0) {
                    const bool cancel = bench.rng.chance(0.5);
                    const uint32_t data = cancel ? 0 : (kl::kInjArm | (wdata_lsb + bench.rng.below(32)));
                    bench.next_in.psel = true;
                    bench.next_in.pwrite = true;
                    bench.next_in.paddr = kl::kRegInject;
                    bench.next_in.pwdata = data;
                    bench.finish();
                    bench.drive_apb(true, true, true, kl::kRegInject, data);
                    bench.step();   // access phase: the self-test is applied in this cycle
                    bench.drive_apb(false, false, false, 0, 0);
                    bench.step();
                    if (!(bench.last_out.mismatch_fields & (1u << kl::kFieldWdata))) {
                        bench.fail("self-test applied in the cycle of an INJECT write not flagged");
                    }
                    if (cancel) {
                        const ApbResult inject = bench.apb_read(kl::kRegInject);
                        if (inject.rdata & (1u << 8)) bench.fail("cancel in the applied cycle did not win");
                    }
                    ++races;
                    timed = true;
                } else {
                    bench.finish();
                }
            }
            bench.apb_write(kl::kRegInject, 0);
            bench.run(3);
            clear_all(bench);
        }
        figure("INJECT writes in the cycle of their self-test", double(races), "writes", races > 0);
    } else {
        std::printf("INJECT write in the applied cycle: not timed with DELAY 0 (the next compare is not known ahead)\n");
    }
    print_flip_figures(bench);
    return bench.ok();
}

// Resets that cut in on everything at once: register accesses (a reset in the access
// phase), pending self-tests, recorded mismatches and flips; the model checks every cycle.
bool test_reset_activity() {
    Bench bench("lockstep_reset_activity", g_seed);
    bench.predict = false;
    start_random(bench);
    const kl::Params& params = bench.params;
    uint64_t resets = 0;
    for (int round = 0; round < 1500 && bench.ok(); ++round) {
        const int reset_at = int(bench.rng.below(8));
        int cycle = 0;
        bench.on_prepare = [&](Bench& b) {
            if (cycle == reset_at) {
                // A block reset resets the cores too (the specification's integration rule).
                b.next_in.rst = true;
                b.next_in.pri_in |= 1ull << kl::kInResetBit;
            }
            if (b.rng.chance(0.2)) {
                const int field = int(b.rng.below(5));
                b.flips.push_back(Flip{field, int(b.rng.below(field_width(params, field)))});
            }
            ++cycle;
        };
        const uint32_t offset = 4 * bench.rng.below(12);
        uint32_t data = bench.rng.u32();
        if (offset == kl::kRegInject) data = kl::kInjArm | bench.rng.below(params.cmp_w());
        if (bench.rng.chance(0.5)) {
            bench.apb_write(offset, data);
        } else {
            bench.apb_read(offset);
        }
        bench.run(8);
        bench.on_prepare = nullptr;
        ++resets;
        bench.run(bench.rng.below(20));
    }
    figure("resets in the middle of register and compare activity", double(resets), "resets", resets > 0);
    return bench.ok();
}

// From a random initial state, idle in the cycle after the first reset edge.
bool test_reset_idle() {
    Bench bench("lockstep_reset_idle", g_seed);
    bench.rst = true;
    bench.step();   // first reset edge
    bench.rst = false;
    bench.step();
    bool idle = !bench.last_out.mismatch && bench.last_out.mismatch_fields == 0 && !bench.last_out.lockstep_error;
    if (bench.params.delay > 0 && !((bench.last_out.shd_in >> 34) & 1)) {
        bench.fail("shadow not held in reset while the input delay line fills");
        idle = false;
    }
    idle = expect_read(bench, kl::kRegStatus, 0, "STATUS after reset") && idle;
    idle = expect_read(bench, kl::kRegCount, 0, "COUNT after reset") && idle;
    idle = expect_read(bench, kl::kRegCtrl, kl::kCtrlReset, "CTRL after reset") && idle;
    idle = expect_read(bench, kl::kRegInject, 0, "INJECT after reset") && idle;
    idle = expect_read(bench, kl::kRegFirstInfo, 0, "FIRST_INFO after reset") && idle;
    bench.run(100);
    figure("idle after one reset edge from random state", idle ? 1 : 0, "", idle);
    print_flip_figures(bench);
    return bench.ok();
}

// Directed tests on the ports alone, no cores: each cycle's inputs are chosen, and every
// expected value is typed in from the specification's rules (Compare groups, Detection,
// First-mismatch record and count, Self-test, Registers). The reference model runs alongside as
// a second opinion on every output.
class PortBench {
public:
    explicit PortBench(const std::string& name)
        : params(build_params()), dut(make_dut(params)), model(params), rng(g_seed * 13 + 7), name_(name) {}

    kl::Params params;
    std::unique_ptr<Dut> dut;
    kl::Model model;
    Rng rng;
    kl::Inputs in;             // inputs of the coming cycle; the APB inputs persist
    kl::Outputs out;           // outputs of the cycle just run
    uint64_t since_rst = 0;    // cycles with rst low: the value CYCLE reads in the coming cycle
    std::deque<kl::CoreOut> pri_history;   // primary's outputs driven, newest first

    uint32_t addr_mask() const { return uint32_t((1ull << params.addr_w) - 1); }
    uint32_t aux_mask() const { return params.aux_w >= 32 ? 0xFFFFFFFFu : ((1u << params.aux_w) - 1); }

    // A primary output of the coming cycle: a request with the given enables, or idle junk.
    kl::CoreOut primary_output(bool req, uint32_t we) {
        kl::CoreOut pri;
        pri.req = req;
        pri.addr = rng.u32() & addr_mask();
        pri.we = req ? we : (rng.u32() & 0xF);
        pri.wdata = rng.u32();
        pri.aux = rng.u32() & aux_mask();
        return pri;
    }

    // The primary's output that meets the coming cycle's shadow output (DELAY cycles earlier).
    kl::CoreOut delayed() const {
        if (params.delay == 0) return in.pri;
        return pri_history[params.delay - 1];
    }

    // The shadow in lockstep: the delayed primary's meaningful outputs, fresh junk elsewhere.
    kl::CoreOut lockstep_shadow() {
        kl::CoreOut shd = delayed();
        if (!shd.req) {
            shd.addr = rng.u32() & addr_mask();
            shd.we = rng.u32() & 0xF;
        }
        if (!shd.req || shd.we == 0) shd.wdata = rng.u32();
        return shd;
    }

    // One cycle with the inputs in `in`: the outputs of the cycle, then the clock edge.
    void cycle() {
        out = dut->eval(in);
        const kl::Outputs want = model.eval(in);
        if (started_ && (out.mismatch != want.mismatch || out.mismatch_fields != want.mismatch_fields ||
            out.lockstep_error != want.lockstep_error || out.prdata != want.prdata ||
            out.pslverr != want.pslverr || out.shd_in != want.shd_in ||
            out.lockstep_error_p != want.lockstep_error_p || out.lockstep_error_n != want.lockstep_error_n)) {
            char text[200];
            std::snprintf(text, sizeof text, "design and model differ: mismatch %d/%d fields 0x%x/0x%x error %d/%d",
                          out.mismatch, want.mismatch, out.mismatch_fields, want.mismatch_fields,
                          out.lockstep_error, want.lockstep_error);
            fail(text);
        }
        if (started_) {
            // Two-rail error pair by its table: (0, 1) after a reset edge, the true rail
            // inverting at every other edge, equal exactly while an error is recorded.
            if (prev_rst_ && (out.lockstep_error_p || !out.lockstep_error_n)) fail("pair not (0, 1) after reset");
            if (!prev_rst_ && out.lockstep_error_p == prev_p_) fail("lockstep_error_p did not invert");
            if ((out.lockstep_error_p == out.lockstep_error_n) != out.lockstep_error) fail("pair against ERROR");
        }
        prev_rst_ = in.rst;
        prev_p_ = out.lockstep_error_p;
        model.edge(in);
        dut->tick();
        since_rst = in.rst ? 0 : since_rst + 1;
        if (in.rst) started_ = true;
        ++cycles_;
    }

    // Drives the primary with `pri` for the coming cycle and pushes it into the history after the edge.
    void run_cycle(const kl::CoreOut& pri, const kl::CoreOut& shd) {
        in.pri = pri;
        in.shd = shd;
        cycle();
        pri_history.push_front(pri);
        if (pri_history.size() > 8) pri_history.pop_back();
    }

    // A cycle in lockstep; returns its outputs.
    bool allow_writes = true;    // whether lockstep cycles may carry primary writes
    uint32_t shadow_aux_xor = 0; // a lasting aux divergence of the shadow in lockstep cycles
    const kl::Outputs& lockstep_cycle() {
        const bool write = allow_writes && rng.chance(0.5);
        in.pri = primary_output(rng.chance(0.7), write ? (1u << rng.below(4)) : 0);
        kl::CoreOut shd = lockstep_shadow();
        shd.aux ^= shadow_aux_xor;
        run_cycle(in.pri, shd);
        return out;
    }

    void reset(int cycles) {
        in.rst = true;
        in.pri_in = 1ull << kl::kInResetBit;
        for (int i = 0; i < cycles; ++i) lockstep_cycle();
        in.rst = false;
        in.pri_in = 0;
    }

    // APB accesses in lockstep cycles: setup phase, then access phase; the access phase's outputs.
    ApbResult access(bool write, uint32_t offset, uint32_t data) {
        in.psel = true;
        in.penable = false;
        in.pwrite = write;
        in.paddr = (offset & 0xFFC) | rng.below(4);
        in.pwdata = data;
        lockstep_cycle();
        if (out.pslverr || out.prdata != 0) fail("PSLVERR or read data in a setup phase");
        in.penable = true;
        lockstep_cycle();
        const ApbResult result{out.prdata, out.pslverr};
        in.psel = false;
        in.penable = false;
        in.pwrite = false;
        return result;
    }
    uint32_t read(uint32_t offset) {
        const ApbResult result = access(false, offset, rng.u32());
        if (result.slverr) fail("PSLVERR on a read of mapped offset " + std::to_string(offset));
        return result.rdata;
    }
    void write(uint32_t offset, uint32_t data) {
        if (access(true, offset, data).slverr) fail("PSLVERR on a write of mapped offset " + std::to_string(offset));
    }
    void expect(uint32_t offset, uint32_t want, const char* what) {
        const uint32_t got = read(offset);
        if (got != want) {
            char text[160];
            std::snprintf(text, sizeof text, "%s reads 0x%08x, expected 0x%08x", what, got, want);
            fail(text);
        }
    }

    bool fail(const std::string& what) {
        if (errors_ < 20) std::printf("FAIL %s cycle %llu: %s\n", name_.c_str(), (unsigned long long)cycles_, what.c_str());
        ++errors_;
        return false;
    }
    bool ok() const { return errors_ == 0; }

private:
    std::string name_;
    int errors_ = 0;
    uint64_t cycles_ = 0;
    bool started_ = false;   // a reset edge has passed: the state is known
    bool prev_rst_ = false;
    bool prev_p_ = false;
};

// One compare case: how the delayed primary is shaped, how the shadow departs from it, and
// the fields the specification's compare table flags for it.
struct CompareCase {
    const char* name;
    bool pri_req;
    uint32_t pri_we;
    void (*shadow_change)(kl::CoreOut& shd, const kl::Params& params);
    uint32_t want_fields;
};

const CompareCase kCompareCases[] = {
    // Both idle: address, enables and write data differ, nothing is compared but request and aux.
    {"both idle, junk differs", false, 0,
     [](kl::CoreOut& shd, const kl::Params&) { shd.addr ^= 1; shd.we ^= 0x5; shd.wdata ^= 0xFFFF0000u; }, 0x00},
    // Both read: the write data of a read carries no meaning.
    {"both read, write data differs", true, 0, [](kl::CoreOut& shd, const kl::Params&) { shd.wdata ^= 0x00FF00FFu; },
     0x00},
    // The primary writes, the shadow reads: enables differ, write data is not compared.
    {"write against read", true, 0xF, [](kl::CoreOut& shd, const kl::Params&) { shd.we = 0; shd.wdata ^= 1; }, 0x04},
    {"both write, data differs", true, 0x3, [](kl::CoreOut& shd, const kl::Params&) { shd.wdata ^= 1u << 5; }, 0x08},
    // A request on one side only: the other side's address and enables carry no meaning.
    {"request on the primary only", true, 0x1,
     [](kl::CoreOut& shd, const kl::Params&) { shd.req = false; shd.addr ^= 3; shd.we ^= 2; shd.wdata ^= 1; }, 0x01},
    {"request on the shadow only", false, 0x0,
     [](kl::CoreOut& shd, const kl::Params&) { shd.req = true; shd.we = 0xF; }, 0x01},
    {"aux differs", false, 0, [](kl::CoreOut& shd, const kl::Params&) { shd.aux ^= 1; }, 0x10},
    {"address top bit and aux top bit", true, 0,
     [](kl::CoreOut& shd, const kl::Params& params) {
         shd.addr ^= 1u << (params.addr_w - 1);
         shd.aux ^= 1u << (params.aux_w - 1);
     },
     0x12},
    {"enables of a write", true, 0xC, [](kl::CoreOut& shd, const kl::Params&) { shd.we = 0x3; shd.wdata ^= 1; },
     0x0C},
};

// Runs one compare case in the coming cycle and checks mismatch in that cycle (low), the next
// (the case's fields) and the one after (low). Returns the cycle counter value of the case.
uint64_t run_compare_case(PortBench& bench, const CompareCase& test) {
    const int delay = bench.params.delay;
    // Shape the primary's output that the compare meets DELAY cycles from now.
    kl::CoreOut shaped = bench.primary_output(test.pri_req, test.pri_we);
    if (delay == 0) {
        bench.in.pri = shaped;
    } else {
        kl::CoreOut shd = bench.lockstep_shadow();
        bench.run_cycle(shaped, shd);
        if (bench.out.mismatch) bench.fail(std::string(test.name) + ": mismatch before the case");
        for (int i = 1; i < delay; ++i) {
            if (bench.lockstep_cycle().mismatch) bench.fail(std::string(test.name) + ": mismatch before the case");
        }
        bench.in.pri = bench.primary_output(bench.rng.chance(0.5), 0);
    }
    kl::CoreOut shd = bench.delayed();
    test.shadow_change(shd, bench.params);
    const uint64_t stamp = bench.since_rst;
    bench.run_cycle(bench.in.pri, shd);
    if (bench.out.mismatch) bench.fail(std::string(test.name) + ": mismatch in the divergent cycle");
    const kl::Outputs& next = bench.lockstep_cycle();
    if (next.mismatch_fields != test.want_fields || next.mismatch != (test.want_fields != 0)) {
        char text[160];
        std::snprintf(text, sizeof text, "%s: mismatch %d fields 0x%x one cycle later, expected 0x%x", test.name,
                      next.mismatch, next.mismatch_fields, test.want_fields);
        bench.fail(text);
    }
    if (bench.lockstep_cycle().mismatch) bench.fail(std::string(test.name) + ": mismatch two cycles later");
    return stamp;
}

// The shadow's request and address of a compare case, from the delayed primary it meets.
bool shadow_req_of(const CompareCase& test, const kl::CoreOut& pri) {
    kl::CoreOut shd = pri;
    kl::Params params = build_params();
    test.shadow_change(shd, params);
    return shd.req;
}
uint32_t shadow_addr_of(const CompareCase& test, const kl::CoreOut& pri, const kl::Params& params) {
    kl::CoreOut shd = pri;
    test.shadow_change(shd, params);
    return shd.addr;
}

// Compare groups, the exact cycle of mismatch, the warm-up, the record and the count.
bool test_directed_compare() {
    PortBench bench("lockstep_directed_compare");
    const int delay = bench.params.delay;
    uint64_t cases_right = 0;
    for (int round = 0; round < 20 && bench.ok(); ++round) {
        bench.reset(1 + int(bench.rng.below(3)));
        // Warm-up: every field differs in every cycle before cycle DELAY; nothing may show.
        for (int cycle = 0; cycle < delay; ++cycle) {
            kl::CoreOut pri = bench.primary_output(true, 0xF);
            kl::CoreOut shd = pri;
            shd.req = bench.rng.chance(0.5);
            shd.addr = ~pri.addr & bench.addr_mask();
            shd.we = 0x1;
            shd.wdata = ~pri.wdata;
            shd.aux = ~pri.aux & bench.aux_mask();
            bench.run_cycle(pri, shd);
            if (bench.out.mismatch || bench.out.lockstep_error) bench.fail("alarm during the warm-up");
        }
        // Cycle DELAY: the first compared cycle; its divergence shows in cycle DELAY + 1.
        if (bench.since_rst != uint64_t(delay)) bench.fail("warm-up length");
        {
            bench.in.pri = bench.primary_output(bench.rng.chance(0.5), 0);
            const kl::CoreOut pri = bench.in.pri;
            kl::CoreOut shd = bench.delayed();
            shd.aux ^= 1u << bench.rng.below(bench.params.aux_w);
            bench.run_cycle(pri, shd);
            if (bench.out.mismatch || bench.out.lockstep_error) bench.fail("alarm in the first compared cycle");
            bench.lockstep_cycle();
            if (bench.out.mismatch_fields != 0x10 || !bench.out.mismatch || !bench.out.lockstep_error) {
                bench.fail("divergence of the first compared cycle not flagged in cycle DELAY + 1");
            }
        }
        bench.expect(kl::kRegFirstStamp, uint32_t(delay), "FIRST_STAMP of the first compared cycle");
        bench.expect(kl::kRegCount, 1, "COUNT after the first compared cycle");
        bench.write(kl::kRegStatus, 0x7);
        bench.write(kl::kRegCount, 0);
        // Every compare case; the first one with fields is the record.
        uint32_t events = 0;
        bool recorded = false;
        uint32_t want_info = 0;
        uint64_t want_stamp = 0;
        uint32_t want_pri_addr = 0;
        uint32_t want_shd_addr = 0;
        const size_t first = bench.rng.below(uint32_t(std::size(kCompareCases)));
        for (size_t step = 0; step < std::size(kCompareCases); ++step) {
            const CompareCase& test = kCompareCases[(first + step) % std::size(kCompareCases)];
            const uint64_t stamp = run_compare_case(bench, test);
            if (test.want_fields == 0) continue;
            ++events;
            if (!recorded) {
                recorded = true;
                // The delayed primary and the shadow of the case's cycle, from the history.
                const kl::CoreOut& pri = bench.pri_history[delay + 2];
                want_info = test.want_fields | (groups_of(test.want_fields) << 8) | (uint32_t(pri.req) << 16);
                want_stamp = stamp;
                want_pri_addr = pri.addr;
                want_shd_addr = shadow_addr_of(test, pri, bench.params);
                want_info |= uint32_t(shadow_req_of(test, pri)) << 17;
            }
        }
        bench.expect(kl::kRegStatus, kl::kStatusMismatch | kl::kStatusError, "STATUS after the compare cases");
        bench.expect(kl::kRegCount, events, "COUNT after the compare cases");
        bench.expect(kl::kRegFirstInfo, want_info, "FIRST_INFO after the compare cases");
        bench.expect(kl::kRegFirstStamp, uint32_t(want_stamp), "FIRST_STAMP after the compare cases");
        bench.expect(kl::kRegFirstPriAddr, want_pri_addr, "FIRST_PRI_ADDR after the compare cases");
        bench.expect(kl::kRegFirstShdAddr, want_shd_addr, "FIRST_SHD_ADDR after the compare cases");
        if (bench.ok()) ++cases_right;
    }
    figure("directed compare rounds right", double(cases_right), "rounds", cases_right == 20);
    return bench.ok();
}

// A compare case with the expected fields of a disabled group: none.
CompareCase disabled_case(const CompareCase& test) {
    CompareCase copy = test;
    copy.want_fields = 0;
    return copy;
}

// Group enables: a divergence while its group is disabled raises nothing and leaves nothing
// behind; after re-enabling, identical cycles stay quiet and only a new divergence alarms.
bool test_directed_groups() {
    PortBench bench("lockstep_directed_groups");
    const CompareCase& mem_case = kCompareCases[3];   // both write, data differs: 0x08
    const CompareCase& mem_case2 = kCompareCases[4];  // request on the primary only: 0x01
    const CompareCase& aux_case = kCompareCases[6];   // aux differs: 0x10
    uint64_t rounds_right = 0;
    for (int round = 0; round < 10 && bench.ok(); ++round) {
        bench.reset(2);
        for (int i = 0; i < 6; ++i) bench.lockstep_cycle();
        const bool mem_group = round % 2 == 0;
        bench.write(kl::kRegCtrl, mem_group ? kl::kCtrlAuxEn : kl::kCtrlMemEn);
        const int divergences = 1 + int(bench.rng.below(4));
        for (int i = 0; i < divergences; ++i) {
            if (mem_group) {
                run_compare_case(bench, disabled_case(i % 2 ? mem_case2 : mem_case));
            } else {
                run_compare_case(bench, disabled_case(aux_case));
            }
        }
        if (bench.out.lockstep_error) bench.fail("lockstep_error from a disabled group");
        bench.expect(kl::kRegStatus, 0, "STATUS after divergences of a disabled group");
        bench.expect(kl::kRegCount, 0, "COUNT after divergences of a disabled group");
        bench.write(kl::kRegCtrl, kl::kCtrlReset);
        for (int i = 0; i < 20; ++i) {
            if (bench.lockstep_cycle().mismatch) bench.fail("alarm after re-enabling without a new divergence");
        }
        bench.expect(kl::kRegStatus, 0, "STATUS after re-enabling");
        const CompareCase& fresh = mem_group ? mem_case : aux_case;
        run_compare_case(bench, fresh);
        bench.expect(kl::kRegStatus, kl::kStatusMismatch | kl::kStatusError, "STATUS after a new divergence");
        bench.expect(kl::kRegCount, 1, "COUNT after a new divergence");
        const uint32_t info = bench.read(kl::kRegFirstInfo);
        if ((info & 0x31F) != (fresh.want_fields | (groups_of(fresh.want_fields) << 8))) {
            bench.fail("FIRST_INFO of the new divergence: fields or groups wrong");
        }
        if (bench.ok()) ++rounds_right;
    }
    // A divergence that lasts across the re-enable: the cycles compared with the group enabled
    // differ, so they alarm, from the cycle after the CTRL write's access cycle on (a write
    // takes effect from the next cycle; mismatch one cycle after that).
    bench.reset(2);
    for (int i = 0; i < 6; ++i) bench.lockstep_cycle();
    bench.write(kl::kRegCtrl, kl::kCtrlMemEn);
    bench.shadow_aux_xor = 1;
    for (int i = 0; i < 10; ++i) {
        if (bench.lockstep_cycle().mismatch) bench.fail("lasting aux divergence flagged while aux is disabled");
    }
    bench.write(kl::kRegCtrl, kl::kCtrlReset);
    if (bench.out.mismatch) bench.fail("lasting divergence flagged in the re-enabling access cycle");
    if (bench.lockstep_cycle().mismatch) bench.fail("lasting divergence flagged one cycle after the re-enabling write");
    if (bench.lockstep_cycle().mismatch_fields != 0x10) {
        bench.fail("lasting divergence not flagged in the first cycle after one compared with aux enabled");
    }
    for (int i = 0; i < 3; ++i) {
        if (bench.lockstep_cycle().mismatch_fields != 0x10) bench.fail("lasting divergence not flagged every cycle");
    }
    bench.shadow_aux_xor = 0;
    bench.lockstep_cycle();
    if (bench.lockstep_cycle().mismatch) bench.fail("mismatch after the divergence ended");
    figure("directed group-enable rounds right", double(rounds_right), "rounds", rounds_right == 10);
    return bench.ok();
}

// Self-test: flagged with its own status bit, raising lockstep_error only with INJ_ERR,
// never counted or recorded; a write-data self-test waits for a write of both cores; a
// disabled group consumes it unflagged; an out-of-range arm changes nothing; a cancel wins.
bool test_directed_selftest() {
    PortBench bench("lockstep_directed_selftest");
    const int addr_w = bench.params.addr_w;
    const uint32_t aux_lsb = 37 + uint32_t(addr_w);
    const uint32_t wdata_lsb = 1 + uint32_t(addr_w) + 4;
    const uint32_t cmp_w = uint32_t(bench.params.cmp_w());
    bench.reset(2);
    for (int i = 0; i < 6; ++i) bench.lockstep_cycle();
    // Aux bit, no INJ_ERR: applied in the cycle after the access, flagged the cycle after that.
    const uint32_t aux_index = aux_lsb + bench.rng.below(bench.params.aux_w);
    bench.write(kl::kRegInject, kl::kInjArm | aux_index);
    if (bench.lockstep_cycle().mismatch) bench.fail("self-test flagged in its applied cycle");
    const kl::Outputs flagged = bench.lockstep_cycle();
    if (!flagged.mismatch || flagged.mismatch_fields != 0x10) bench.fail("aux self-test not flagged one cycle after it");
    if (flagged.lockstep_error) bench.fail("self-test raised lockstep_error without INJ_ERR");
    bench.expect(kl::kRegStatus, kl::kStatusInjected, "STATUS after an aux self-test");
    bench.expect(kl::kRegCount, 0, "COUNT after a self-test");
    bench.expect(kl::kRegFirstInfo, 0, "FIRST_INFO after a self-test");
    bench.expect(kl::kRegInject, aux_index | (0x10u << 16), "INJECT after an aux self-test");
    if (bench.out.lockstep_error) bench.fail("lockstep_error after a self-test without INJ_ERR");
    bench.write(kl::kRegStatus, kl::kStatusInjected);
    // Write-data bit with INJ_ERR: pending while neither core writes, applied at the first
    // cycle in which both write.
    // No write may sit in the output line when the self-test is armed.
    bench.allow_writes = false;
    bench.write(kl::kRegCtrl, kl::kCtrlReset | kl::kCtrlInjErr);
    for (int i = 0; i < 4; ++i) bench.lockstep_cycle();
    const uint32_t wdata_index = wdata_lsb + bench.rng.below(32);
    bench.write(kl::kRegInject, kl::kInjArm | wdata_index);
    for (int i = 0; i < 12; ++i) {
        if (bench.lockstep_cycle().mismatch) bench.fail("write-data self-test applied without a write");
    }
    // INJ_FIELDS still holds the fields of the last applied self-test, the aux one.
    bench.expect(kl::kRegInject, wdata_index | (1u << 8) | (0x10u << 16), "INJECT pending while no core writes");
    // One primary write; it meets the compare DELAY cycles later, the shadow writing alike.
    bench.in.pri = bench.primary_output(true, 0xF);
    bench.run_cycle(bench.in.pri, bench.lockstep_shadow());
    int seen_at = -1;
    for (int i = 0; i < 6 && seen_at < 0; ++i) {
        if (bench.lockstep_cycle().mismatch) {
            seen_at = i;
            if (bench.out.mismatch_fields != 0x08) bench.fail("write-data self-test flagged other fields");
            if (!bench.out.lockstep_error) bench.fail("self-test with INJ_ERR did not raise lockstep_error");
        }
    }
    // The write is compared in cycle DELAY after it; the flag is one cycle later.
    if (seen_at != bench.params.delay) {
        bench.fail("write-data self-test flagged " + std::to_string(seen_at) + " cycles after the write's cycle + 1");
    }
    bench.expect(kl::kRegStatus, kl::kStatusInjected | kl::kStatusError, "STATUS after a self-test with INJ_ERR");
    bench.expect(kl::kRegCount, 0, "COUNT after a self-test with INJ_ERR");
    bench.write(kl::kRegStatus, 0x7);
    bench.write(kl::kRegCtrl, kl::kCtrlReset);
    // A disabled group: applied and consumed, not flagged.
    bench.write(kl::kRegCtrl, kl::kCtrlMemEn);
    bench.write(kl::kRegInject, kl::kInjArm | aux_index);
    for (int i = 0; i < 4; ++i) {
        if (bench.lockstep_cycle().mismatch) bench.fail("self-test of a disabled group flagged");
    }
    bench.expect(kl::kRegInject, aux_index, "INJECT after a self-test of a disabled group");
    bench.expect(kl::kRegStatus, 0, "STATUS after a self-test of a disabled group");
    bench.write(kl::kRegCtrl, kl::kCtrlReset);
    // An arm with an index out of range changes nothing; a cancel clears pending, keeps the index.
    bench.write(kl::kRegInject, kl::kInjArm | cmp_w);
    bench.expect(kl::kRegInject, aux_index, "INJECT after an out-of-range arm");
    bench.write(kl::kRegInject, kl::kInjArm | wdata_index);
    bench.write(kl::kRegInject, kl::kInjArm | (0x7Fu));
    bench.expect(kl::kRegInject, wdata_index | (1u << 8), "INJECT pending after an out-of-range arm");
    bench.write(kl::kRegInject, 0x7Fu);
    bench.expect(kl::kRegInject, wdata_index, "INJECT after a cancel");
    bench.allow_writes = true;
    for (int i = 0; i < 20; ++i) {
        if (bench.lockstep_cycle().mismatch) bench.fail("cancelled self-test applied");
    }
    bench.expect(kl::kRegStatus, 0, "STATUS after a cancelled self-test");
    figure("directed self-test checks", bench.ok() ? 1 : 0, "", bench.ok());
    return bench.ok();
}

// Register map: every word offset read and written; PSLVERR exactly on the unmapped ones, in
// the access phase only; read data zero there and in writes; no unmapped write acts; STATUS
// write-one-to-clear bit by bit.
bool test_directed_apb() {
    PortBench bench("lockstep_directed_apb");
    const kl::Params& params = bench.params;
    const uint32_t config = uint32_t(params.delay) | (uint32_t(params.aux_w) << 8) |
                            (uint32_t(params.addr_w) << 16) | (uint32_t(params.count_w) << 24);
    const uint32_t last_mapped = kl::kLastMapped;
    bench.reset(2);
    uint64_t unmapped_right = 0;
    uint64_t mismatches = 0;
    for (uint32_t offset = 0; offset < 0x1000; offset += 4) {
        const bool mapped = offset <= last_mapped;
        const bool read_only = offset == kl::kRegId || offset == kl::kRegConfig || offset == kl::kRegCycle ||
                               offset == kl::kRegCheck ||
                               (offset >= kl::kRegFirstInfo && offset <= kl::kRegFirstShdAddr);
        const ApbResult read = bench.access(false, offset, bench.rng.u32());
        mismatches += bench.out.mismatch;
        if (read.slverr != !mapped) bench.fail("PSLVERR wrong on a read of offset " + std::to_string(offset));
        if (!mapped && read.rdata != 0) bench.fail("read data on unmapped offset " + std::to_string(offset));
        if (offset == kl::kRegId && read.rdata != kl::kIdValue) bench.fail("ID wrong");
        if (offset == kl::kRegConfig && read.rdata != config) bench.fail("CONFIG wrong");
        if (mapped && !read_only) continue;
        const ApbResult write = bench.access(true, offset, bench.rng.u32() | kl::kInjArm);
        mismatches += bench.out.mismatch;
        if (write.slverr != !mapped) bench.fail("PSLVERR wrong on a write of offset " + std::to_string(offset));
        if (write.rdata != 0) bench.fail("read data in a write access to offset " + std::to_string(offset));
        if (!mapped && read.slverr && write.slverr && read.rdata == 0) ++unmapped_right;
    }
    for (int i = 0; i < 8; ++i) mismatches += bench.lockstep_cycle().mismatch;
    if (mismatches != 0) bench.fail("mismatch during the register sweep: an unmapped write acted");
    bench.expect(kl::kRegCtrl, kl::kCtrlReset, "CTRL after the sweep");
    bench.expect(kl::kRegStatus, 0, "STATUS after the sweep");
    bench.expect(kl::kRegCount, 0, "COUNT after the sweep");
    bench.expect(kl::kRegInject, 0, "INJECT after the sweep");
    bench.expect(kl::kRegFirstInfo, 0, "FIRST_INFO after the sweep");
    // STATUS bit by bit: a real mismatch (MISMATCH, ERROR) and a self-test (INJECTED).
    run_compare_case(bench, kCompareCases[6]);
    bench.write(kl::kRegInject, kl::kInjArm | (37u + uint32_t(params.addr_w)));
    bench.lockstep_cycle();
    bench.lockstep_cycle();
    bench.expect(kl::kRegStatus, 0x7, "STATUS with all three bits set");
    bench.write(kl::kRegStatus, 0);
    bench.expect(kl::kRegStatus, 0x7, "STATUS after writing zero");
    bench.write(kl::kRegStatus, kl::kStatusInjected);
    bench.expect(kl::kRegStatus, 0x5, "STATUS after clearing INJECTED");
    bench.write(kl::kRegStatus, kl::kStatusMismatch);
    bench.expect(kl::kRegStatus, 0x4, "STATUS after clearing MISMATCH");
    if (!bench.out.lockstep_error) bench.fail("lockstep_error fell before ERROR was cleared");
    bench.write(kl::kRegStatus, kl::kStatusError | 0xFFFFFFF8u);
    if (!bench.out.lockstep_error) bench.fail("lockstep_error fell in the clearing write's own cycle");
    if (bench.lockstep_cycle().lockstep_error) bench.fail("lockstep_error after ERROR was cleared");
    bench.expect(kl::kRegStatus, 0, "STATUS after clearing ERROR");
    figure("unmapped offsets answered with PSLVERR, read and write", double(unmapped_right), "offsets",
           unmapped_right == (0x1000 - last_mapped - 4) / 4);
    return bench.ok();
}

// The shadow's reset through the input delay line: with DELAY 0 shd_in is pri_in; otherwise
// shd_in holds only the core-reset bit in every reset cycle after the first reset edge and in
// cycles 0 .. DELAY-1, then pri_in of DELAY cycles earlier; the shadow core leaves reset
// exactly DELAY cycles after the primary.
bool test_shadow_reset() {
    Bench bench("lockstep_shadow_reset", g_seed);
    const int delay = bench.params.delay;
    const uint64_t reset_value = 1ull << kl::kInResetBit;
    std::deque<uint64_t> pri_in_history;      // newest first
    std::deque<uint64_t> pri_since_history;   // primary's cycles since its reset, newest first
    uint64_t checked = 0;
    uint64_t rst_cycles_after_edge = 0;
    start_random(bench);
    for (int round = 0; round < 200 && bench.ok(); ++round) {
        const int rst_cycles = 1 + int(bench.rng.below(4));
        const int extra = bench.rng.chance(0.3) ? 1 + int(bench.rng.below(3)) : 0;
        const int run = delay + 2 + int(bench.rng.below(30));
        for (int cycle = 0; cycle < rst_cycles + run; ++cycle) {
            bench.rst = cycle < rst_cycles;
            bench.core_reset_extra = cycle < rst_cycles + extra;
            bench.step();
            const uint64_t shd_in = bench.last_out.shd_in;
            pri_in_history.push_front(bench.last_in.pri_in);
            pri_since_history.push_front(bench.primary->since_reset);
            if (pri_in_history.size() > 8) {
                pri_in_history.pop_back();
                pri_since_history.pop_back();
            }
            if (delay == 0) {
                if (shd_in != bench.last_in.pri_in) bench.fail("shd_in is not pri_in at DELAY 0");
                ++checked;
                continue;
            }
            if (bench.last_in.rst) {
                // The first reset cycle still shows the line's old contents.
                if (cycle > 0) {
                    ++rst_cycles_after_edge;
                    if (shd_in != reset_value) bench.fail("shd_in not the reset value in a reset cycle");
                }
                continue;
            }
            const int since = cycle - rst_cycles;   // cycle number after the reset
            if (since < delay) {
                if (shd_in != reset_value) bench.fail("shd_in not the reset value while the line fills");
            } else {
                if (shd_in != pri_in_history[delay]) bench.fail("shd_in is not pri_in of DELAY cycles earlier");
                if (bench.shadow->since_reset != pri_since_history[delay]) {
                    bench.fail("shadow core not DELAY cycles behind the primary out of reset");
                }
            }
            ++checked;
        }
    }
    bench.rst = false;
    bench.core_reset_extra = false;
    bench.run(50);
    figure("cycles of shd_in checked across resets", double(checked), "cycles", checked > 1000);
    if (delay > 0) figure("reset cycles with the line's reset value", double(rst_cycles_after_edge), "cycles",
                          rst_cycles_after_edge > 0);
    print_flip_figures(bench);
    return bench.ok();
}

// Steps until the model's pending self-test is consumed (the model is the reference for the
// applied cycle); returns false if it stays pending for the limit.
bool step_until_applied(Bench& bench, uint64_t limit) {
    for (uint64_t i = 0; i < limit; ++i) {
        bench.step();
        if (!bench.model.inj_pending()) return true;
    }
    return false;
}

uint32_t check_units(uint32_t check) { return check & 0x3F3Fu; }
bool check_rails_equal(uint32_t check) { return ((check >> 16) & 1u) == ((check >> 17) & 1u); }

// Self-test of every compared bit in unit A only and in unit B only, with and without INJ_ERR:
// STATUS.CMP_FAULT one cycle after the results disagree, mismatch only with unit A inverted,
// the error outputs only with INJ_ERR, COUNT and the record unchanged (Self-test, Cross-check).
bool test_single_unit_selftest() {
    Bench bench("lockstep_single_unit_selftest", g_seed);
    bench.predict = false;   // the self-test's mismatches are checked here and by the model
    bench.mem.grant_probability = 0.8;
    start_random(bench);
    const int cmp_w = bench.params.cmp_w();
    uint64_t tests = 0;
    uint64_t right_tests = 0;
    uint64_t faults_seen[2] = {};
    for (int unit = 0; unit < 2 && bench.ok(); ++unit) {
        for (int index = 0; index < cmp_w && bench.ok(); ++index) {
            const bool inj_err = ((index + unit) & 1) != 0;
            const uint32_t only = unit == 0 ? kl::kInjOnlyA : kl::kInjOnlyB;
            bench.apb_write(kl::kRegCtrl, kl::kCtrlReset | (inj_err ? kl::kCtrlInjErr : 0));
            int bit = 0;
            const int field = kl::field_of_index(bench.params, index, &bit);
            const uint32_t fields = 1u << field;
            bench.apb_write(kl::kRegInject, kl::kInjArm | only | uint32_t(index));
            ++tests;
            if (!step_until_applied(bench, 20000)) {
                bench.fail("single-unit self-test of bit " + std::to_string(index) + " never applied");
                break;
            }
            bool right = true;
            // Cycle t + 1: unit A's result shows the field only if unit A was inverted.
            bench.step();
            const uint32_t want_fields = unit == 0 ? fields : 0;
            if (bench.last_out.mismatch_fields != want_fields || bench.last_out.mismatch != (want_fields != 0)) {
                right = bench.fail("single-unit self-test of bit " + std::to_string(index) + " unit " +
                                   std::to_string(unit) + ": mismatch_fields wrong in the cycle after");
            }
            if (bench.last_out.lockstep_error != inj_err) {
                right = bench.fail("lockstep_error after an injected event against INJ_ERR");
            }
            // Cycle t + 2: the comparator fault is recorded.
            bench.step();
            if (bench.last_out.lockstep_error != inj_err) right = bench.fail("lockstep_error after the fault");
            const bool pair_equal = bench.last_out.lockstep_error_p == bench.last_out.lockstep_error_n;
            if (pair_equal != inj_err) right = bench.fail("two-rail pair after a single-unit self-test");
            const uint32_t status = kl::kStatusInjected | kl::kStatusCmpFault | (inj_err ? kl::kStatusError : 0);
            right = expect_read(bench, kl::kRegStatus, status, "STATUS after a single-unit self-test") && right;
            right = expect_read(bench, kl::kRegCount, 0, "COUNT after a single-unit self-test") && right;
            right = expect_read(bench, kl::kRegFirstInfo, 0, "FIRST_INFO after a single-unit self-test") && right;
            right = expect_read(bench, kl::kRegInject, uint32_t(index) | only | (fields << 16),
                                "INJECT after a single-unit self-test") && right;
            const ApbResult check = bench.apb_read(kl::kRegCheck);
            if (check_units(check.rdata) != 0) right = bench.fail("CHECK units not idle after the self-test");
            if (check_rails_equal(check.rdata) != inj_err) right = bench.fail("CHECK rails against the error");
            if (right) {
                ++right_tests;
                ++faults_seen[unit];
            }
            bench.apb_write(kl::kRegStatus, kl::kStatusAll);
        }
    }
    figure("single-unit self-tests right (unit A and unit B)", double(right_tests), "tests",
           right_tests == tests && tests == uint64_t(2 * cmp_w));
    figure("comparator faults after unit A only", double(faults_seen[0]), "bits", faults_seen[0] == uint64_t(cmp_w));
    figure("comparator faults after unit B only", double(faults_seen[1]), "bits", faults_seen[1] == uint64_t(cmp_w));
    print_flip_figures(bench);
    return bench.ok();
}

// Polls INJECT until PENDING reads 0; false after the limit of reads.
bool wait_not_pending(Bench& bench, int reads) {
    for (int i = 0; i < reads; ++i) {
        if (!(bench.apb_read(kl::kRegInject).rdata & kl::kInjArm)) return true;
    }
    return bench.fail("INJECT.PENDING still set");
}

// The boot self-test of the specification, step by step, with every expected value typed in
// from its table; run on the GCD routine and on random programs.
bool test_boot_selftest() {
    Bench bench("lockstep_boot_selftest", g_seed);
    bench.predict = false;
    Gcd gcd;
    if (!load_gcd(gcd)) return bench.fail("cannot read the GCD listing or its pairs");
    const kl::Params& params = bench.params;
    const int widths[5] = {1, params.addr_w, 4, 32, params.aux_w};
    const int bases[5] = {0, 1, 1 + params.addr_w, 5 + params.addr_w, 37 + params.addr_w};
    uint64_t sequences = 0;
    uint64_t right = 0;
    for (int round = 0; round < 12 && bench.ok(); ++round) {
        if (round % 2 == 0) {
            start(bench, gcd.image, gcd.entry);
        } else {
            start_random(bench);
        }
        bench.run(uint64_t(params.delay) + bench.rng.below(50));
        const int aux_index = bases[4] + int(bench.rng.below(uint32_t(params.aux_w)));
        bool ok = true;
        // Step 1.
        bench.apb_write(kl::kRegCtrl, 0x3);
        bench.apb_write(kl::kRegStatus, 0xF);
        ok = expect_read(bench, kl::kRegStatus, 0, "step 1 STATUS") && ok;
        uint32_t check = bench.apb_read(kl::kRegCheck).rdata;
        if (check_rails_equal(check) || check_units(check) != 0) ok = bench.fail("step 1 CHECK");
        // Step 2: one bit of each field, both units.
        for (int field = 0; field < 5; ++field) {
            const int index = bases[field] + int(bench.rng.below(uint32_t(widths[field])));
            bench.apb_write(kl::kRegInject, kl::kInjArm | uint32_t(index));
            ok = wait_not_pending(bench, 20000) && ok;
            ok = expect_read(bench, kl::kRegStatus, kl::kStatusInjected, "step 2 STATUS") && ok;
            const uint32_t inject = bench.apb_read(kl::kRegInject).rdata;
            if (((inject >> 16) & 0x1F) != (1u << field)) ok = bench.fail("step 2 INJ_FIELDS");
            bench.apb_write(kl::kRegStatus, 0x2);
        }
        // Steps 3 and 4: one unit against the other.
        for (uint32_t only : {kl::kInjOnlyA, kl::kInjOnlyB}) {
            bench.apb_write(kl::kRegInject, kl::kInjArm | only | uint32_t(aux_index));
            ok = wait_not_pending(bench, 100) && ok;
            ok = expect_read(bench, kl::kRegStatus, kl::kStatusInjected | kl::kStatusCmpFault,
                             only == kl::kInjOnlyA ? "step 3 STATUS" : "step 4 STATUS") && ok;
            bench.apb_write(kl::kRegStatus, 0xA);
        }
        if (bench.last_out.lockstep_error) ok = bench.fail("lockstep_error before step 5");
        // Step 5: the comparator fault with INJ_ERR sets the error and makes the pair equal.
        bench.apb_write(kl::kRegCtrl, 0x7);
        bench.apb_write(kl::kRegInject, kl::kInjArm | kl::kInjOnlyA | uint32_t(aux_index));
        ok = wait_not_pending(bench, 100) && ok;
        const ApbResult status5 = bench.apb_read(kl::kRegStatus);
        if (!(status5.rdata & kl::kStatusError)) ok = bench.fail("step 5 STATUS without ERROR");
        check = bench.apb_read(kl::kRegCheck).rdata;
        if (!check_rails_equal(check)) ok = bench.fail("step 5 CHECK rails differ");
        if (!bench.last_out.lockstep_error) ok = bench.fail("step 5 lockstep_error low");
        if (bench.last_out.lockstep_error_p != bench.last_out.lockstep_error_n) ok = bench.fail("step 5 pair");
        bench.apb_write(kl::kRegStatus, 0xF);
        // Step 6.
        bench.apb_write(kl::kRegCtrl, 0x3);
        ok = expect_read(bench, kl::kRegStatus, 0, "step 6 STATUS") && ok;
        ok = expect_read(bench, kl::kRegCount, 0, "step 6 COUNT") && ok;
        check = bench.apb_read(kl::kRegCheck).rdata;
        if (check_rails_equal(check)) ok = bench.fail("step 6 CHECK rails equal");
        if (bench.last_out.lockstep_error) ok = bench.fail("step 6 lockstep_error high");
        ++sequences;
        if (ok) ++right;
    }
    figure("boot self-test sequences read as specified", double(right), "runs", right == sequences && sequences > 0);
    print_flip_figures(bench);
    return bench.ok();
}

// INJECT with both unit bits is ignored; a clear of STATUS.CMP_FAULT and STATUS.ERROR in the
// cycle of a comparator fault loses to the event; CHECK in the cycle the results disagree.
bool test_inject_races() {
    Bench bench("lockstep_inject_races", g_seed);
    bench.predict = false;
    start_random(bench);
    const kl::Params& params = bench.params;
    const int aux_base = 37 + params.addr_w;
    uint64_t ignored_right = 0;
    uint64_t races_right = 0;
    uint64_t checks_right = 0;
    for (int round = 0; round < 60 && bench.ok(); ++round) {
        bench.run(bench.rng.below(20));
        // Both unit bits: nothing changes, a pending self-test stays pending.
        const int wdata_index = 5 + params.addr_w + int(bench.rng.below(32));
        const bool pending_before = bench.rng.chance(0.5);
        if (pending_before) {
            bench.apb_write(kl::kRegCtrl, kl::kCtrlAuxEn);   // keep the write-data test from alarming
            bench.apb_write(kl::kRegInject, kl::kInjArm | uint32_t(wdata_index));
        }
        const uint32_t before = bench.apb_read(kl::kRegInject).rdata;
        bench.apb_write(kl::kRegInject, kl::kInjArm | kl::kInjOnlyA | kl::kInjOnlyB | uint32_t(aux_base));
        const uint32_t after = bench.apb_read(kl::kRegInject).rdata;
        const bool still = ((after >> 8) & 1) != 0;
        if ((after & 0x317F) != (before & 0x317F) && !(pending_before && !still)) {
            bench.fail("INJECT with both unit bits changed the register");
        } else {
            ++ignored_right;
        }
        bench.apb_write(kl::kRegInject, 0);
        bench.apb_write(kl::kRegCtrl, kl::kCtrlReset);
        bench.run(3);
        bench.apb_write(kl::kRegStatus, kl::kStatusAll);
        // A single-unit aux self-test is applied in the cycle after the write's access (t); the
        // results disagree in t + 1, where the next access phase falls.
        const int unit = int(bench.rng.below(3));   // 0: A only, 1: B only, 2: both
        const uint32_t only = unit == 0 ? kl::kInjOnlyA : unit == 1 ? kl::kInjOnlyB : 0;
        const bool inj_err = bench.rng.chance(0.5);
        bench.apb_write(kl::kRegCtrl, kl::kCtrlReset | (inj_err ? kl::kCtrlInjErr : 0));
        bench.apb_write(kl::kRegInject, kl::kInjArm | only | uint32_t(aux_base + int(bench.rng.below(uint32_t(params.aux_w)))));
        if (bench.rng.chance(0.5)) {
            const uint32_t check = bench.apb_read(kl::kRegCheck).rdata;
            const uint32_t want = (unit != 1 ? 0x30u : 0u) | (unit != 0 ? 0x3000u : 0u);
            if (check_units(check) != want) {
                bench.fail("CHECK in the cycle after a self-test: 0x" + std::to_string(check));
            } else {
                ++checks_right;
            }
            bench.run(2);
            if (unit != 2) {
                const uint32_t status = kl::kStatusInjected | kl::kStatusCmpFault | (inj_err ? kl::kStatusError : 0);
                expect_read(bench, kl::kRegStatus, status, "STATUS after a single-unit self-test");
            } else {
                expect_read(bench, kl::kRegStatus, kl::kStatusInjected | (inj_err ? kl::kStatusError : 0),
                            "STATUS after a both-unit self-test");
            }
        } else {
            bench.apb_write(kl::kRegStatus, kl::kStatusCmpFault | kl::kStatusError);
            bench.run(2);
            // Both units: the clear takes the error of the injected event; one unit: the
            // comparator fault of the clearing cycle sets both bits again (ERROR with INJ_ERR).
            uint32_t status = kl::kStatusInjected;
            if (unit != 2) status |= kl::kStatusCmpFault | (inj_err ? kl::kStatusError : 0);
            if (expect_read(bench, kl::kRegStatus, status, "STATUS after a clear in the cycle of a comparator fault")) {
                ++races_right;
            }
        }
        bench.apb_write(kl::kRegStatus, kl::kStatusAll);
        bench.apb_write(kl::kRegCtrl, kl::kCtrlReset);
    }
    figure("INJECT writes with both unit bits ignored", double(ignored_right), "writes", ignored_right == 60);
    figure("clears in the cycle of a comparator fault, event wins", double(races_right), "rounds", races_right > 0);
    figure("CHECK reads in the cycle after a self-test", double(checks_right), "reads", checks_right > 0);
    print_flip_figures(bench);
    return bench.ok();
}

struct TestCase {
    const char* name;
    bool (*run)();
};

const TestCase kTests[] = {
    {"lockstep_false_alarm", test_false_alarm},
    {"lockstep_flip", test_flip},
    {"lockstep_selftest", test_selftest},
    {"lockstep_first_cycle", test_first_cycle},
    {"lockstep_group_disable", test_group_disable},
    {"lockstep_reset_in_operation", test_reset_in_operation},
    {"lockstep_both_groups", test_both_groups},
    {"lockstep_count_saturation", test_count_saturation},
    {"lockstep_perturbed_shadow", test_perturbed_shadow},
    {"lockstep_registers", test_registers},
    {"lockstep_register_races", test_register_races},
    {"lockstep_reset_activity", test_reset_activity},
    {"lockstep_reset_idle", test_reset_idle},
    {"lockstep_directed_compare", test_directed_compare},
    {"lockstep_directed_groups", test_directed_groups},
    {"lockstep_directed_selftest", test_directed_selftest},
    {"lockstep_directed_apb", test_directed_apb},
    {"lockstep_shadow_reset", test_shadow_reset},
    {"lockstep_single_unit_selftest", test_single_unit_selftest},
    {"lockstep_boot_selftest", test_boot_selftest},
    {"lockstep_inject_races", test_inject_races},
};

}  // namespace

int main(int argc, char** argv) {
    start_simulator(argc, argv);
    const std::string seed_flag = "+verilator+seed+";
    for (int i = 2; i < argc; ++i) {
        const std::string arg = argv[i];
        if (arg.compare(0, seed_flag.size(), seed_flag) == 0) g_seed = std::stoull(arg.substr(seed_flag.size()));
    }
    if (argc < 2) {
        std::printf("usage: %s <test>|--list [+verilator+...]\n", argv[0]);
        return 2;
    }
    if (std::strcmp(argv[1], "--list") == 0) {
        for (const TestCase& test : kTests) std::printf("%s\n", test.name);
        return 0;
    }
    for (const TestCase& test : kTests) {
        if (std::strcmp(argv[1], test.name) != 0) continue;
        const kl::Params params = build_params();
        std::printf("%s: DELAY %d IN_W %d ADDR_W %d AUX_W %d COUNT_W %d seed %llu\n", test.name, params.delay,
                    params.in_w, params.addr_w, params.aux_w, params.count_w, (unsigned long long)g_seed);
        const auto begin = std::chrono::steady_clock::now();
        const bool ok = test.run() && g_figure_failures == 0;
        const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();
        std::printf("%s %s DELAY %d (%.1f s)\n", ok ? "PASS" : "FAIL", test.name, params.delay, seconds);
        return ok ? 0 : 1;
    }
    std::printf("unknown test %s\n", argv[1]);
    return 2;
}
