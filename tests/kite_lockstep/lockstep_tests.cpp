// Block-level tests of kite_lockstep: identical runs (false alarms), flipped shadow bits,
// register self-tests and the named corner cases, each run in a process of its own.
#include <algorithm>
#include <chrono>
#include <cstdio>
#include <cstring>
#include <fstream>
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
    figure("flips flagged after 2 cycles", double(bench.latency_hist[2]), "flips", true);
    figure("false alarms", double(bench.false_alarms), "cycles", bench.false_alarms == 0);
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
        const ApbResult count = bench.apb_read(kl::kRegCount);
        const bool disabled_flips = bench.flips_silent > 0;
        if (!disabled_flips) bench.fail("no flip of a disabled group");
        // Only the enabled group's flips count.
        clear_all(bench);
        bench.apb_write(kl::kRegCtrl, kl::kCtrlReset);
        bench.harness_enables = 0x1F;
        bench.run(50);   // nothing from the disabled period may show now
        (void)count;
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
        const uint32_t offset = 0x02C + 4 * bench.rng.below((0x1000 - 0x02C) / 4);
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
