// Unit test of kss_reset as a Verilator top: every output compared in every cycle with a model of
// the core's reset flop and the masters' hold written from *kite-subsys reference integration:
// specification*, sections "Core reset (kss_reset)" and "Reset and idle"; the section's cases
// directed, then random stimulus on the run's seed, from random initial state.
#include <cstdint>
#include <cstdio>
#include <memory>
#include <string>

#include "../unit/tb_unit.h"
#include "unit_common.h"
#ifndef KSS_UNIT_MODEL_DUT
#include "Vkss_reset.h"
#include "verilated.h"
#endif

namespace {

using kss_unit::Cases;
using kss_unit::Random;
using kss_unit::kScrubCtrlInit;
using kss_unit::kScrubCtrlWord;

constexpr uint32_t kAddrMask = 0x3FFFFFFFu;  // ADDR_W 30
constexpr uint32_t kWeFull = 0xF;

// The guard's limit at the default TIMEOUT: a paused access is aborted, and the core granted,
// in its cycle 256.
constexpr int kGuardLimit = 256;

struct ResetIn {
    bool rst = true;
    bool core_rst_req = false;
    bool init_done = false;
    bool s_core_req = false;
    bool m_core_grant = false;
    bool s_dbg_req = false;
    bool m_dbg_grant = false;
    // The core's request fields as the core drives them, and the bridge's flag.
    uint32_t s_core_addr = 0;  // s_core_addr_next, a word address
    uint32_t s_core_we = 0;
    uint32_t s_core_wdata = 0;
    bool init_transfer = false;
};

struct ResetOut {
    bool m_core_req = false;
    bool s_dbg_grant = false;
    bool m_dbg_req = false;
    bool core_rst = true;
};

// Rows of the specification's core_rst table, in its order.
enum class Row { kRst, kHighDue, kHighNotDue, kLowDueFree, kLowDuePaused, kLowNotDue };

const char* row_name(Row row) {
    switch (row) {
    case Row::kRst: return "core_rst table: any, rst -> high";
    case Row::kHighDue: return "core_rst table: high, a reset due -> high";
    case Row::kHighNotDue: return "core_rst table: high, no reset due -> low";
    case Row::kLowDueFree: return "core_rst table: low, a reset due, the core not paused -> high";
    case Row::kLowDuePaused: return "core_rst table: low, a reset due, the core paused -> low";
    case Row::kLowNotDue: return "core_rst table: low, no reset due -> low";
    }
    return "";
}

// The unit's model. core_rst is unknown until the first reset edge; the hold's gates on the
// loader's request and grant have no state of their own and are known from the first cycle
// whenever the core's term of init_write does not depend on core_rst.
class ResetModel {
public:
    bool known() const { return known_; }
    bool core_rst() const { return core_rst_; }

    // The request fields of a write of kite_scrub CTRL with bit INIT set, as the core presents
    // them (before the guard's checks).
    static bool ctrl_init_fields(const ResetIn& in) {
        return (in.s_core_addr & kAddrMask) == kScrubCtrlWord && in.s_core_we == kWeFull &&
               (in.s_core_wdata & kScrubCtrlInit) != 0;
    }

    bool core_req_at_guard(const ResetIn& in) const { return in.s_core_req && !core_rst_ && in.init_done; }

    // *A CTRL.INIT write in flight*: the core's request at the guard is that write, or the
    // bridge's transfer in SETUP or ACCESS is (its flag).
    bool core_term(const ResetIn& in) const { return core_req_at_guard(in) && ctrl_init_fields(in); }
    bool init_write(const ResetIn& in) const { return core_term(in) || in.init_transfer; }

    bool hold_known(const ResetIn& in) const {
        return known_ || in.init_transfer || !(in.s_core_req && in.init_done && ctrl_init_fields(in));
    }

    ResetOut eval(const ResetIn& in) const {
        ResetOut out;
        out.core_rst = core_rst_;
        out.m_core_req = core_req_at_guard(in);
        out.m_dbg_req = in.s_dbg_req && in.init_done && !init_write(in);
        out.s_dbg_grant = in.m_dbg_grant && in.init_done && !init_write(in);
        return out;
    }

    static bool due(const ResetIn& in) { return in.core_rst_req || !in.init_done; }

    // Paused at the guard: the core's request as the guard receives it, un-granted.
    bool paused(const ResetIn& in) const { return eval(in).m_core_req && !in.m_core_grant; }

    Row row(const ResetIn& in) const {
        if (in.rst) return Row::kRst;
        if (core_rst_) return due(in) ? Row::kHighDue : Row::kHighNotDue;
        if (!due(in)) return Row::kLowNotDue;
        return paused(in) ? Row::kLowDuePaused : Row::kLowDueFree;
    }

    void edge(const ResetIn& in) {
        const Row next = row(in);
        core_rst_ = next == Row::kRst || next == Row::kHighDue || next == Row::kLowDueFree;
        if (in.rst) known_ = true;
    }

private:
    bool known_ = false;
    bool core_rst_ = true;
};

#ifdef KSS_UNIT_MODEL_DUT
// A second instance of the model in the design's place, with the design's port names: checks
// the harness, its directed expectations and its cases without the RTL.
struct VerilatedContext {
    void commandArgs(int, char**) {}
    void timeInc(int) {}
};

class Vkss_reset {
public:
    explicit Vkss_reset(VerilatedContext*) {}
    bool clk = false, rst = false, core_rst_req = false, init_done = false, s_core_req = false;
    bool m_core_grant = false, s_dbg_req = false, m_dbg_grant = false, init_transfer = false;
    uint32_t s_core_addr = 0, s_core_we = 0, s_core_wdata = 0;
    bool m_core_req = false, s_dbg_grant = false, m_dbg_req = false, core_rst = true;

    void eval() {
        const ResetIn in = inputs();
        if (clk && !clk_before_) model_.edge(in);
        clk_before_ = clk;
        const ResetOut out = model_.eval(inputs());
        m_core_req = out.m_core_req;
        s_dbg_grant = out.s_dbg_grant;
        m_dbg_req = out.m_dbg_req;
        core_rst = out.core_rst;
    }
    void final() {}

private:
    ResetIn inputs() const {
        ResetIn in;
        in.rst = rst;
        in.core_rst_req = core_rst_req;
        in.init_done = init_done;
        in.s_core_req = s_core_req;
        in.m_core_grant = m_core_grant;
        in.s_dbg_req = s_dbg_req;
        in.m_dbg_grant = m_dbg_grant;
        in.s_core_addr = s_core_addr;
        in.s_core_we = s_core_we;
        in.s_core_wdata = s_core_wdata;
        in.init_transfer = init_transfer;
        return in;
    }
    ResetModel model_;
    bool clk_before_ = false;
};
#endif

class Bench {
public:
    Bench(uint64_t seed, int argc, char** argv) : rng(seed), log_("cycle", 20) {
        context_.commandArgs(argc, argv);
        top_.reset(new Vkss_reset(&context_));
        top_->clk = 0;
        top_->eval();
    }
    ~Bench() { top_->final(); }

    ResetIn in;          // this cycle's inputs; m_core_grant comes from the guard model below
    ResetOut got;        // the design's outputs of the last cycle run
    ResetOut want;       // the model's outputs of the last cycle run
    ResetModel model;
    Random rng;
    Cases cases{"kss_reset"};
    long cycles = 0;
    long compared = 0;   // cycles with every output compared
    long faults = 0;     // failed directed expectations
    bool auto_inputs = false;
    // The guard's latency for the next access it sees from the core: the grant comes in the
    // access's cycle `latency` (0: the cycle it starts); -1 picks one at random.
    int latency_setting = 0;

    long mismatches() const { return log_.count(); }

    void expect(bool met, const std::string& what) {
        if (met) return;
        if (faults < 20) std::printf("FAIL kss_reset cycle %ld: %s\n", cycles, what.c_str());
        ++faults;
    }

    // One cycle: the guard's grant from the request it receives, compare, count, clock; in the
    // random phase the next cycle's inputs follow at the edge.
    void cycle() {
        want = model.eval(in);
        in.m_core_grant = guard_grant(want.m_core_req);
        drive();
        top_->eval();
        got.m_core_req = top_->m_core_req;
        got.s_dbg_grant = top_->s_dbg_grant;
        got.m_dbg_req = top_->m_dbg_req;
        got.core_rst = top_->core_rst;
        compare();
        count();
        const ResetIn now = in;
        const bool core_rst_before = model.core_rst() && model.known();
        model_term_ = model.known() && model.core_term(in);
        model.edge(in);
        guard_edge(now, want);
        context_.timeInc(1);
        top_->clk = 1;
        top_->eval();
        context_.timeInc(1);
        top_->clk = 0;
        top_->eval();
        if (auto_inputs) random_inputs(now, core_rst_before);
        ++cycles;
    }

    void run(int count) {
        for (int i = 0; i < count; ++i) cycle();
    }

private:
    bool guard_grant(bool request) {
        if (!request) return false;
        if (!guard_active_) {
            guard_active_ = true;
            guard_wait_ = 0;
            guard_latency_ = latency_setting >= 0 ? latency_setting : random_latency();
        }
        return guard_wait_ >= guard_latency_;
    }

    // A granted access ends; a request that falls ends the access without a grant.
    void guard_edge(const ResetIn& now, const ResetOut& outputs) {
        if (now.rst || !outputs.m_core_req || now.m_core_grant) {
            guard_active_ = false;
        } else {
            ++guard_wait_;
        }
    }

    int random_latency() {
        const int pick = rng.range(0, 99);
        if (pick < 45) return 0;
        if (pick < 60) return 1;
        if (pick < 80) return rng.range(2, 5);
        if (pick < 97) return rng.range(6, 40);
        return kGuardLimit;
    }

    void drive() {
        top_->rst = in.rst;
        top_->core_rst_req = in.core_rst_req;
        top_->init_done = in.init_done;
        top_->s_core_req = in.s_core_req;
        top_->m_core_grant = in.m_core_grant;
        top_->s_dbg_req = in.s_dbg_req;
        top_->m_dbg_grant = in.m_dbg_grant;
        top_->s_core_addr = in.s_core_addr & kAddrMask;
        top_->s_core_we = in.s_core_we & 0xFu;
        top_->s_core_wdata = in.s_core_wdata;
        top_->init_transfer = in.init_transfer;
    }

    void compare() {
        char context[240];
        std::snprintf(context, sizeof context,
                      " (rst %d core_rst_req %d init_done %d s_core_req %d grant %d addr 0x%08x we %x wdata 0x%08x"
                      " init_transfer %d)",
                      in.rst, in.core_rst_req, in.init_done, in.s_core_req, in.m_core_grant, in.s_core_addr & kAddrMask,
                      in.s_core_we, in.s_core_wdata, in.init_transfer);
        if (model.hold_known(in)) {
            log_.check(cycles, "m_dbg_req", want.m_dbg_req, got.m_dbg_req, context);
            log_.check(cycles, "s_dbg_grant", want.s_dbg_grant, got.s_dbg_grant, context);
        }
        if (!model.known()) return;
        log_.check(cycles, "core_rst", want.core_rst, got.core_rst, context);
        log_.check(cycles, "m_core_req", want.m_core_req, got.m_core_req, context);
        ++compared;
    }

    // Cases of the test plan, from the model's view of this cycle.
    void count() {
        if (!model.known()) return;
        const Row row = model.row(in);
        cases.hit(row_name(row));
        if (row == Row::kLowDueFree) {
            cases.hit(want.m_core_req ? "reset due, the core's access granted in this cycle: rises"
                                      : "reset due, no core request at the guard: rises");
        }
        if (in.rst && !model.core_rst()) cases.hit("reset in operation with core_rst low");
        if (in.rst && model.paused(in)) cases.hit("reset in operation with the core paused at the guard");
        if (model.core_rst() && in.s_core_req) cases.hit("held core requesting: request held from the guard");
        if (!in.rst && !in.init_done && !model.core_rst() && in.s_core_req) {
            cases.hit("init_done low closing the gate before core_rst rises");
        }
        if (in.s_dbg_req && !in.init_done) cases.hit("loader request held from the guard during the init");
        if (in.m_dbg_grant && !in.init_done) cases.hit("guard's bring-up grant held from the loader during the init");
        count_init_write();
        // A loader access that waited through the init and is accepted as soon as it ends.
        const bool accepted = want.m_dbg_req && want.s_dbg_grant;
        if (accepted) {
            cases.hit(dbg_waited_init_ && !init_done_before_
                          ? "loader access accepted in the first cycle with init_done high"
                          : "loader access accepted with init_done high");
        }
        if (in.s_dbg_req && !in.init_done) dbg_waited_init_ = true;
        if (!in.s_dbg_req || accepted) dbg_waited_init_ = false;
        init_done_before_ = in.init_done;
        // A pause met by a reset due: its length until the grant or the abort grant.
        const bool due_now = !in.rst && !model.core_rst() && ResetModel::due(in);
        if (due_now && model.paused(in)) {
            ++due_paused_;
        } else if (due_now && want.m_core_req && in.m_core_grant && (due_paused_ > 0 || guard_wait_ > 0)) {
            if (guard_wait_ >= kGuardLimit) {
                cases.hit("reset due while paused, ended by the abort grant at the guard's limit");
            } else if (due_paused_ == 0) {
                cases.hit("reset due while paused, grant after 0 cycles");
            } else if (due_paused_ == 1) {
                cases.hit("reset due while paused, grant after 1 cycle");
            } else if (due_paused_ < 40) {
                cases.hit("reset due while paused, grant after 2 .. 39 cycles");
            } else {
                cases.hit("reset due while paused, grant after 40 cycles or more");
            }
            due_paused_ = 0;
        } else if (due_paused_ > 0) {
            if (!in.rst && !want.m_core_req) {
                cases.hit("reset due while paused, ended by the core dropping its request");
            }
            due_paused_ = 0;
        }
    }

    // The terms of init_write with the init running (the loader held by init_done) and not: the
    // loader's request or the guard's grant held by each term alone and by both, passed with
    // neither, and the core's CTRL.INIT fields that do not make the core's term.
    void count_init_write() {
        if (in.rst || !in.init_done || !(in.s_dbg_req || in.m_dbg_grant)) return;
        const bool core_term = model.core_term(in);
        if (core_term && in.init_transfer) {
            cases.hit("init_write: both terms hold the loader");
        } else if (core_term) {
            cases.hit("init_write: the core's term alone holds the loader");
        } else if (in.init_transfer) {
            cases.hit("init_write: init_transfer alone holds the loader");
        } else {
            cases.hit("init_write low: the loader's request and grant passed");
        }
        if (core_term || in.init_transfer || !in.s_core_req) return;
        const uint32_t word = in.s_core_addr & kAddrMask;
        const bool init_data = (in.s_core_wdata & kScrubCtrlInit) != 0;
        const uint32_t off = word ^ kScrubCtrlWord;
        if (model.core_rst() && ResetModel::ctrl_init_fields(in)) {
            cases.hit("CTRL.INIT fields from a core held by core_rst: the loader passed");
        } else if (model.core_rst()) {
            return;
        } else if (off != 0 && (off & (off - 1)) == 0 && in.s_core_we == kWeFull && init_data) {
            cases.hit("CTRL.INIT fields one address bit off: the loader passed");
        } else if (off == 0 && in.s_core_we != kWeFull && init_data) {
            cases.hit("CTRL.INIT fields with enables other than 1111: the loader passed");
        } else if (off == 0 && in.s_core_we == kWeFull && !init_data) {
            cases.hit("CTRL full-word write with INIT clear: the loader passed");
        }
    }

    // The environment's rules (section "Core reset"), assumed by the random stimulus:
    // - init_done falls only at an edge ending a cycle with rst high or with a CTRL.INIT write
    //   performed: the core's granted write at the guard (the software init), or the last
    //   cycle of the bridge's flag alone (a write that a hold break moved, performed by its
    //   ACCESS); a write the guard turned into a read starts none; it rises whenever the
    //   init ends;
    // - the core's request fields are kept while its request is paused except at a hold
    //   break; a new request is a CTRL.INIT write, a near miss of one, or any request; a
    //   core held in reset presents any fields;
    // - init_transfer is high for the two cycles (SETUP, ACCESS) after most of the core's
    //   CTRL.INIT requests at the guard, and now and then alone for one to three cycles;
    // - the guard grants only the core request it receives (kite-guard: s_core_grant is low
    //   whenever s_core_req is low), after 0 .. 40 cycles or at its limit (the abort);
    // - the guard's bring-up grant is any level, independent of the request (its empty slot);
    // - the loader holds its request until it sees the grant; the core holds its request while
    //   paused except for a drop (a hold break), and a core held in reset requests or not;
    // - core_rst_req is a registered level and may change at any edge.
    void random_inputs(const ResetIn& now, bool core_rst_before) {
        ResetIn next = now;
        if (rst_left_ > 0) {
            --rst_left_;
            next.rst = true;
        } else {
            next.rst = rng.chance(0.002);
            if (next.rst) rst_left_ = rng.range(0, 3);
        }
        if (next.rst && !now.rst) cases.hit("resets in operation");
        next.core_rst_req = now.core_rst_req != rng.chance(now.core_rst_req ? 0.03 : 0.006);
        const bool granted = !now.rst && want.m_core_req && now.m_core_grant;
        const bool write_granted = granted && ResetModel::ctrl_init_fields(now);
        const bool transfer_ends = !now.rst && now.init_transfer && transfer_left_ == 0;
        if (now.rst) {
            next.init_done = rng.chance(0.1);
            init_left_ = rng.range(0, 40);
        } else if (!now.init_done) {
            next.init_done = init_left_ == 0;
            if (init_left_ > 0) --init_left_;
        } else if ((write_granted && rng.chance(0.7)) || (transfer_ends && !write_granted && rng.chance(0.3))) {
            next.init_done = false;
            init_left_ = rng.range(0, 30);
            cases.hit(write_granted ? "init_done falls after a granted core access (software init)"
                                    : "init_done falls after init_transfer alone (a moved CTRL.INIT write)");
        } else {
            next.init_done = true;
        }
        if (now.rst) {
            next.init_transfer = false;
            transfer_left_ = 0;
        } else if (transfer_left_ > 0) {
            next.init_transfer = true;
            --transfer_left_;
        } else if (!now.init_transfer && model_term_ && rng.chance(0.8)) {
            next.init_transfer = true;
            transfer_left_ = 1;
        } else {
            next.init_transfer = rng.chance(0.01);
            if (next.init_transfer) transfer_left_ = rng.range(0, 2);
        }
        // The core: held in reset (core_rst after this edge) it requests as its reset mode says.
        if (model.core_rst()) {
            if (!core_rst_before) held_tied_ = rng.chance(0.6);
            next.s_core_req = held_tied_ || rng.chance(0.5);
            if (rng.chance(0.5)) core_fields(next);
        } else if (now.s_core_req && !now.m_core_grant) {
            next.s_core_req = !rng.chance(0.02);
            if (rng.chance(0.02)) core_fields(next);  // a hold break
        } else {
            next.s_core_req = rng.chance(0.85);
            core_fields(next);
        }
        if (now.rst) {
            next.s_dbg_req = false;
        } else if (now.s_dbg_req && want.s_dbg_grant) {
            next.s_dbg_req = rng.chance(0.2);
        } else if (!now.s_dbg_req) {
            next.s_dbg_req = rng.chance(0.04);
        }
        next.m_dbg_grant = rng.chance(0.7);
        in = next;
    }

    void core_fields(ResetIn& next) {
        const int pick = rng.range(0, 99);
        next.s_core_wdata = rng.u32();
        if (pick < 20) {
            next.s_core_addr = kScrubCtrlWord;
            next.s_core_we = rng.chance(0.75) ? kWeFull : uint32_t(rng.range(0, 15));
        } else if (pick < 30) {
            next.s_core_addr = kScrubCtrlWord ^ (1u << rng.range(0, 29));
            next.s_core_we = kWeFull;
        } else {
            next.s_core_addr = rng.u32() & kAddrMask;
            next.s_core_we = rng.chance(0.5) ? 0u : uint32_t(rng.range(1, 15));
        }
    }

    VerilatedContext context_;
    std::unique_ptr<Vkss_reset> top_;
    tb_unit::MismatchLog log_;
    bool guard_active_ = false;
    int guard_wait_ = 0;
    int guard_latency_ = 0;
    long due_paused_ = 0;
    bool dbg_waited_init_ = false;
    bool init_done_before_ = false;
    bool held_tied_ = true;
    bool model_term_ = false;  // the core's term of init_write in the cycle last run
    int rst_left_ = 0;
    int init_left_ = 0;
    int transfer_left_ = 0;
};

// A running core: out of reset, init done, nothing requested.
void settle_running(Bench& bench) {
    bench.in = ResetIn();
    bench.in.rst = false;
    bench.in.init_done = true;
    bench.run(3);
    bench.expect(!bench.got.core_rst, "core_rst low in a running system");
}

// After a system reset with the init of N words: core_rst falls at cycle N+1 and the guard
// sees the core's request from cycle N+1 (the core ties its request high).
void system_reset_timeline(Bench& bench, int words) {
    bench.in = ResetIn();
    bench.in.rst = true;
    bench.in.s_core_req = true;
    bench.in.m_dbg_grant = true;
    bench.latency_setting = 0;
    bench.run(2);
    bench.in.rst = false;
    for (int cycle = 0; cycle <= words + 3; ++cycle) {
        bench.in.init_done = cycle >= words;
        bench.cycle();
        bench.expect(bench.got.core_rst == (cycle <= words),
                     "system reset: core_rst at cycle " + std::to_string(cycle) + " of an init of " +
                         std::to_string(words) + " words");
        bench.expect(bench.got.m_core_req == (cycle >= words + 1),
                     "system reset: the guard's core request at cycle " + std::to_string(cycle));
    }
}

// The specification's diagram: the loader's core-reset request (rising in cycle 1) while the
// core reads the system port with three wait states (granted in cycle 3): core_rst rises in
// cycle 4, the held core keeps requesting and the guard no longer sees it.
void loader_request_diagram(Bench& bench) {
    settle_running(bench);
    bench.latency_setting = 3;
    for (int cycle = 0; cycle <= 5; ++cycle) {
        bench.in.s_core_req = true;
        bench.in.core_rst_req = cycle >= 1;
        bench.cycle();
        bench.expect(bench.got.core_rst == (cycle >= 4), "diagram: core_rst at cycle " + std::to_string(cycle));
        bench.expect(bench.got.m_core_req == (cycle <= 3),
                     "diagram: guard's request at cycle " + std::to_string(cycle));
    }
    bench.in.core_rst_req = false;
    bench.cycle();
    bench.expect(bench.got.core_rst, "core_rst still high in the cycle the request falls");
    bench.cycle();
    bench.expect(!bench.got.core_rst, "core_rst low one cycle after the request falls");
}

// A reset due (the loader's request) meets an access paused for `paused` cycles; the guard
// grants it `after` cycles later (or at its limit, the abort): core_rst rises in the cycle after
// the grant, and the guard's core request stays high until then.
void due_while_paused(Bench& bench, int paused, int after) {
    settle_running(bench);
    const int grant_cycle = after < 0 ? kGuardLimit : paused + after;
    bench.latency_setting = grant_cycle;
    const std::string name = after < 0 ? "abort" : "grant after " + std::to_string(after);
    for (int cycle = 0; cycle <= grant_cycle + 2; ++cycle) {
        bench.in.s_core_req = true;  // a Plasma-class core: requesting, and held in reset
        bench.in.core_rst_req = cycle >= paused;
        bench.cycle();
        bench.expect(bench.got.core_rst == (cycle > grant_cycle),
                     "due while paused (" + name + "): core_rst at cycle " + std::to_string(cycle));
        bench.expect(bench.got.m_core_req == (cycle <= grant_cycle),
                     "due while paused (" + name + "): the guard's request at cycle " + std::to_string(cycle));
        bench.expect((cycle == grant_cycle) == bench.in.m_core_grant,
                     "due while paused (" + name + "): the guard model's grant at cycle " + std::to_string(cycle));
    }
    bench.in.core_rst_req = false;
    bench.in.s_core_req = false;
    bench.run(3);
    bench.expect(!bench.got.core_rst, "core_rst falls after the request is withdrawn");
}

// Software init: the core's granted write of kite_scrub CTRL.INIT in cycle t (after `latency`
// pause cycles); init_done is low from t+1 for `init` cycles. The core's next request (t+1) is
// not passed, core_rst rises at t+2 and falls one cycle after init_done rises.
void software_init(Bench& bench, int latency, int init) {
    settle_running(bench);
    bench.latency_setting = latency;
    bench.in.s_core_addr = kScrubCtrlWord;
    bench.in.s_core_we = kWeFull;
    bench.in.s_core_wdata = bench.rng.u32() | kScrubCtrlInit;
    for (int cycle = 0; cycle <= latency; ++cycle) {
        bench.in.s_core_req = true;
        bench.cycle();
        bench.expect(bench.got.m_core_req && !bench.got.core_rst, "software init: the CTRL write reaches the guard");
    }
    bench.expect(bench.in.m_core_grant, "software init: the CTRL write is granted");
    bench.latency_setting = 0;
    bench.in.s_core_addr = 0x40;  // the core's next request: a fetch from RAM
    bench.in.s_core_we = 0;
    for (int cycle = 1; cycle <= init + 3; ++cycle) {
        bench.in.init_done = cycle > init;
        bench.cycle();
        if (cycle == 1) {
            bench.expect(!bench.got.m_core_req, "software init: the next request is not passed (init_done low)");
            bench.expect(!bench.got.core_rst, "software init: core_rst still low in the first init cycle");
            bench.cases.hit("directed: init_done closes the gate at the boundary");
        }
        bench.expect(bench.got.core_rst == (cycle >= 2 && cycle <= init + 1),
                     "software init: core_rst at cycle t+" + std::to_string(cycle));
        bench.expect(bench.got.m_core_req == (cycle >= init + 2),
                     "software init: the guard's request at cycle t+" + std::to_string(cycle));
    }
}

// A loader access during the reset init waits: no request at the guard, no grant at the loader;
// it is accepted in the first cycle with init_done high. Afterwards an access waits for the
// guard's grant as usual.
void loader_during_init(Bench& bench, int init) {
    bench.in = ResetIn();
    bench.in.rst = true;
    bench.in.m_dbg_grant = true;
    bench.run(1);
    bench.in.rst = false;
    for (int cycle = 0; cycle < init + 4; ++cycle) {
        bench.in.init_done = cycle >= init;
        bench.in.m_dbg_grant = cycle % 3 != 1;  // the guard's slot empty in most cycles
        if (cycle == 2) bench.in.s_dbg_req = true;
        bench.cycle();
        const bool during = cycle < init;
        if (during) {
            bench.expect(!bench.got.m_dbg_req && !bench.got.s_dbg_grant,
                         "loader during the init: request or grant not held at cycle " + std::to_string(cycle));
        }
        if (cycle == init) {
            bench.expect(bench.got.m_dbg_req && bench.got.s_dbg_grant,
                         "loader access not accepted in the first cycle with init_done high");
            bench.in.s_dbg_req = false;
        }
    }
    bench.in.s_dbg_req = true;
    bench.in.m_dbg_grant = false;
    bench.run(2);
    bench.expect(bench.got.m_dbg_req && !bench.got.s_dbg_grant, "loader after the init: waits for the guard's grant");
    bench.in.m_dbg_grant = true;
    bench.cycle();
    bench.expect(bench.got.s_dbg_grant, "loader after the init: granted");
    bench.in.s_dbg_req = false;
    bench.run(2);
}

// Reset in operation: with the core paused at the guard and with the core running, core_rst is
// high in the cycle after rst; then the reset init holds it.
void reset_in_operation(Bench& bench) {
    settle_running(bench);
    bench.latency_setting = 50;
    bench.in.s_core_req = true;
    bench.run(4);
    bench.expect(bench.got.m_core_req && !bench.got.core_rst, "reset in operation: the core paused before rst");
    bench.in.rst = true;
    bench.cycle();
    bench.in.rst = false;
    bench.in.init_done = false;
    bench.cycle();
    bench.expect(bench.got.core_rst, "reset in operation: core_rst high after rst with the core paused");
    bench.in.init_done = true;
    bench.in.s_core_req = false;
    bench.run(3);
    bench.expect(!bench.got.core_rst, "reset in operation: core_rst falls after the init");
    bench.in.rst = true;
    bench.cycle();
    bench.in.rst = false;
    bench.cycle();
    bench.expect(bench.got.core_rst, "reset in operation: core_rst high after rst with init_done high");
    bench.run(2);
}

// The core's request fields as the core presents them in one cycle.
struct CoreFields {
    bool req = false;
    uint32_t addr = 0;
    uint32_t we = 0;
    uint32_t wdata = 0;
};

CoreFields ctrl_init_write(Random& rng) {
    CoreFields fields;
    fields.req = true;
    fields.addr = kScrubCtrlWord;
    fields.we = kWeFull;
    fields.wdata = rng.u32() | kScrubCtrlInit;
    return fields;
}

void present(Bench& bench, const CoreFields& fields) {
    bench.in.s_core_req = fields.req;
    bench.in.s_core_addr = fields.addr;
    bench.in.s_core_we = fields.we;
    bench.in.s_core_wdata = fields.wdata;
}

// One cycle of a running system with the core's request fields and the bridge's flag as given,
// the loader requesting and the guard's bring-up slot empty (its grant high), unless told: the
// loader's request at the guard and the guard's grant at the loader are both held or both
// passed, as the specification's terms say (`held`), apart from the model. The core's
// request is granted in the cycle; a granted CTRL.INIT write starts the init, which ends
// after a few cycles, and the system runs again.
void hold_probe(Bench& bench, const CoreFields& fields, bool init_transfer, bool held, const std::string& what,
                const std::string& case_name, bool dbg_req = true, bool dbg_grant = true) {
    bench.latency_setting = 0;
    present(bench, fields);
    bench.in.init_transfer = init_transfer;
    bench.in.s_dbg_req = dbg_req;
    bench.in.m_dbg_grant = dbg_grant;
    const bool core_running = !bench.model.core_rst() && bench.in.init_done;
    bench.cycle();
    bench.expect(bench.got.m_dbg_req == (dbg_req && !held), what + ": the loader's request at the guard");
    bench.expect(bench.got.s_dbg_grant == (dbg_grant && !held), what + ": the guard's grant at the loader");
    bench.expect(bench.got.m_core_req == (fields.req && core_running), what + ": the core's request at the guard");
    bench.cases.hit(case_name);
    const bool init_starts = fields.req && core_running && ResetModel::ctrl_init_fields(bench.in);
    present(bench, CoreFields());
    bench.in.init_transfer = false;
    bench.in.s_dbg_req = false;
    bench.in.m_dbg_grant = false;
    if (init_starts) {
        bench.in.init_done = false;
        bench.run(3);
    }
    settle_running(bench);
}

// Each condition of the core's term alone broken, the others met: the loader passes, except
// with init_done low, where the init holds it; then init_transfer alone, both terms, neither.
void init_write_terms(Bench& bench) {
    Random& rng = bench.rng;
    settle_running(bench);
    hold_probe(bench, ctrl_init_write(rng), false, true, "the core's CTRL.INIT write",
               "directed: the core's CTRL.INIT write alone holds the loader");
    // Data bit 8 set with every other bit clear, and with every bit set.
    CoreFields only_init = ctrl_init_write(rng);
    only_init.wdata = kScrubCtrlInit;
    hold_probe(bench, only_init, false, true, "the core's CTRL.INIT write, data 0x100",
               "directed: the core's CTRL.INIT write alone holds the loader");
    CoreFields all_set = ctrl_init_write(rng);
    all_set.wdata = 0xFFFFFFFFu;
    hold_probe(bench, all_set, false, true, "the core's CTRL.INIT write, data all ones",
               "directed: the core's CTRL.INIT write alone holds the loader");
    for (int bit = 0; bit < 30; ++bit) {
        CoreFields fields = ctrl_init_write(rng);
        fields.addr ^= 1u << bit;
        hold_probe(bench, fields, false, false, "address bit " + std::to_string(bit) + " off the CTRL word",
                   "directed: core term broken by one address bit (30 positions): loader passed");
    }
    // 0111, 1110 and 0000 first, then the other patterns.
    for (uint32_t we : {0x7u, 0xEu, 0x0u, 0x1u, 0x2u, 0x3u, 0x4u, 0x5u, 0x6u, 0x8u, 0x9u, 0xAu, 0xBu, 0xCu, 0xDu}) {
        CoreFields fields = ctrl_init_write(rng);
        fields.we = we;
        char what[64];
        std::snprintf(what, sizeof what, "enables %x%x%x%x", (we >> 3) & 1, (we >> 2) & 1, (we >> 1) & 1, we & 1);
        hold_probe(bench, fields, false, false, what,
                   "directed: core term broken by enables not 1111 (15 patterns): loader passed");
    }
    CoreFields init_clear = ctrl_init_write(rng);
    init_clear.wdata = ~kScrubCtrlInit;
    hold_probe(bench, init_clear, false, false, "data bit 8 clear, the other bits set",
               "directed: core term broken by data bit 8 clear, others set: loader passed");
    CoreFields no_request = ctrl_init_write(rng);
    no_request.req = false;
    hold_probe(bench, no_request, false, false, "the CTRL.INIT fields without the core's request",
               "directed: core term broken by the core's request low: the loader passed");
    // The core held by core_rst (the loader's core-reset request): its CTRL.INIT write does not
    // reach the guard, so it holds nothing.
    bench.in.core_rst_req = true;
    bench.run(2);
    bench.expect(bench.got.core_rst, "the core held by the loader's core-reset request");
    hold_probe(bench, ctrl_init_write(rng), false, false, "the CTRL.INIT write of a core held by core_rst",
               "directed: core term broken by core_rst (a held core's write): loader passed");
    bench.in.core_rst_req = true;
    bench.run(2);
    hold_probe(bench, ctrl_init_write(rng), true, true, "init_transfer with the core held by core_rst",
               "directed: init_transfer alone holds the loader's request and grant");
    // init_done low, in the init that a granted CTRL.INIT write started: the core's request does
    // not reach the guard and the init holds the loader.
    bench.latency_setting = 0;
    present(bench, ctrl_init_write(rng));
    bench.cycle();
    bench.expect(bench.in.m_core_grant, "the CTRL.INIT write that starts the init granted");
    bench.in.init_done = false;
    hold_probe(bench, ctrl_init_write(rng), false, true, "the CTRL.INIT write with init_done low",
               "directed: core term broken by init_done low: the loader held by the init");
    bench.in.init_done = true;
    settle_running(bench);
    CoreFields read = ctrl_init_write(rng);
    read.we = 0;
    hold_probe(bench, read, true, true, "init_transfer, the core reading CTRL",
               "directed: init_transfer alone holds the loader's request and grant");
    hold_probe(bench, CoreFields(), true, true, "init_transfer, no core request",
               "directed: init_transfer alone holds the loader's request and grant");
    CoreFields ram_write;
    ram_write.req = true;
    ram_write.addr = 0x100;
    ram_write.we = kWeFull;
    ram_write.wdata = kScrubCtrlInit;
    hold_probe(bench, ram_write, true, true, "init_transfer, the core writing RAM",
               "directed: init_transfer alone holds the loader's request and grant");
    hold_probe(bench, ctrl_init_write(rng), true, true, "both terms",
               "directed: both terms hold the loader's request and grant");
    // Neither term: the loader's request and the guard's grant each passed as they are.
    for (int pattern = 1; pattern <= 3; ++pattern) {
        const bool dbg_req = (pattern & 1) != 0;
        const bool dbg_grant = (pattern & 2) != 0;
        hold_probe(bench, read, false, false, "neither term, the core reading CTRL",
                   "directed: neither term: the loader's request and the guard's grant passed", dbg_req, dbg_grant);
        hold_probe(bench, ram_write, false, false, "neither term, the core writing RAM",
                   "directed: neither term: the loader's request and the guard's grant passed", dbg_req, dbg_grant);
    }
}

// The specification's figure: the core's CTRL.INIT write to a zero-wait completer (granted in
// its cycle 2; the bridge's SETUP in cycle 1 and ACCESS in cycle 2, its flag high in both),
// the loader's request rising in cycle `rise` of the write (0, 1 or 2) and held until its
// grant; init_done is low from cycle 3 and high again from cycle D. The loader's access is
// accepted in cycle D and no earlier; core_rst rises in cycle 4 and falls in cycle D+1. With
// `hold_break`, the core breaks its hold rule in the write's SETUP (a read elsewhere, paused
// there): the write is still performed by its ACCESS, and the bridge's flag alone holds the
// loader in cycles 1 and 2.
void ctrl_init_write_figure(Bench& bench, int rise, int init, bool hold_break) {
    settle_running(bench);
    const CoreFields write = ctrl_init_write(bench.rng);
    CoreFields next;  // the core's next request (or the moved one): a read of RAM
    next.req = true;
    next.addr = 0x80;
    const int done = 3 + init;  // D
    const std::string name = std::string(hold_break ? "hold break in SETUP" : "figure") +
                             ", loader request from cycle " + std::to_string(rise);
    bench.latency_setting = hold_break ? 8 : 2;
    bool accepted = false;
    for (int cycle = 0; cycle <= done + 1; ++cycle) {
        present(bench, cycle == 0 || (cycle <= 2 && !hold_break) ? write : next);
        bench.in.init_transfer = cycle == 1 || cycle == 2;
        bench.in.init_done = cycle < 3 || cycle >= done;
        bench.in.s_dbg_req = cycle >= rise && !accepted;
        bench.in.m_dbg_grant = cycle != done + 1;  // the accepted access fills the guard's slot
        bench.cycle();
        const std::string at = name + ", cycle " + std::to_string(cycle);
        bench.expect(bench.got.m_dbg_req == (cycle == done), at + ": the loader's request at the guard");
        bench.expect(bench.got.s_dbg_grant == (cycle == done), at + ": the guard's grant at the loader");
        if (cycle <= done) bench.expect(bench.got.m_core_req == (cycle <= 2), at + ": the core's request at the guard");
        bench.expect(bench.got.core_rst == (cycle >= 4 && cycle <= done), at + ": core_rst");
        if (cycle == 2 && !hold_break) bench.expect(bench.in.m_core_grant, at + ": the write granted");
        accepted = accepted || (bench.got.m_dbg_req && bench.got.s_dbg_grant);
    }
    bench.cases.hit(hold_break ? "directed: hold break in the write's SETUP: flag alone holds, accepted in D"
                               : "directed: loader request from cycle " + std::to_string(rise) +
                                     " of a CTRL.INIT write, accepted in D");
    present(bench, CoreFields());
    bench.in.init_transfer = false;
    bench.in.s_dbg_req = false;
    bench.in.m_dbg_grant = false;
    settle_running(bench);
}

}  // namespace

int main(int argc, char** argv) {
    const uint64_t seed = kss_unit::seed_from_args(argc, argv);
    Bench bench(seed, argc, argv);
    Cases& cases = bench.cases;
    for (Row row :
         {Row::kRst, Row::kHighDue, Row::kHighNotDue, Row::kLowDueFree, Row::kLowDuePaused, Row::kLowNotDue}) {
        cases.declare(row_name(row));
    }
    for (const char* name : {"reset due, the core's access granted in this cycle: rises",
                             "reset due, no core request at the guard: rises",
                             "reset due while paused, grant after 0 cycles",
                             "reset due while paused, grant after 1 cycle",
                             "reset due while paused, grant after 2 .. 39 cycles",
                             "reset due while paused, grant after 40 cycles or more",
                             "reset due while paused, ended by the abort grant at the guard's limit",
                             "reset due while paused, ended by the core dropping its request",
                             "init_done falls after a granted core access (software init)",
                             "init_done low closing the gate before core_rst rises",
                             "directed: init_done closes the gate at the boundary",
                             "held core requesting: request held from the guard",
                             "loader request held from the guard during the init",
                             "guard's bring-up grant held from the loader during the init",
                             "loader access accepted in the first cycle with init_done high",
                             "loader access accepted with init_done high",
                             "resets in operation",
                             "reset in operation with core_rst low",
                             "reset in operation with the core paused at the guard",
                             "init_done falls after init_transfer alone (a moved CTRL.INIT write)",
                             "init_write: the core's term alone holds the loader",
                             "init_write: init_transfer alone holds the loader",
                             "init_write: both terms hold the loader",
                             "init_write low: the loader's request and grant passed",
                             "CTRL.INIT fields from a core held by core_rst: the loader passed",
                             "CTRL.INIT fields one address bit off: the loader passed",
                             "CTRL.INIT fields with enables other than 1111: the loader passed",
                             "CTRL full-word write with INIT clear: the loader passed",
                             "directed: the core's CTRL.INIT write alone holds the loader",
                             "directed: core term broken by data bit 8 clear, others set: loader passed",
                             "directed: core term broken by the core's request low: the loader passed",
                             "directed: core term broken by core_rst (a held core's write): loader passed",
                             "directed: core term broken by init_done low: the loader held by the init",
                             "directed: init_transfer alone holds the loader's request and grant",
                             "directed: both terms hold the loader's request and grant",
                             "directed: loader request from cycle 0 of a CTRL.INIT write, accepted in D",
                             "directed: loader request from cycle 1 of a CTRL.INIT write, accepted in D",
                             "directed: loader request from cycle 2 of a CTRL.INIT write, accepted in D",
                             "directed: hold break in the write's SETUP: flag alone holds, accepted in D"}) {
        cases.declare(name);
    }
    cases.declare("directed: core term broken by one address bit (30 positions): loader passed", 30);
    cases.declare("directed: core term broken by enables not 1111 (15 patterns): loader passed", 15);
    cases.declare("directed: neither term: the loader's request and the guard's grant passed", 6);
    // Random initial state: a few cycles of random inputs before the first reset edge.
    Random& rng = bench.rng;
    for (int i = 0; i < 4; ++i) {
        bench.in.rst = false;
        bench.in.core_rst_req = rng.chance(0.5);
        bench.in.init_done = rng.chance(0.5);
        bench.in.s_core_req = rng.chance(0.5);
        bench.in.s_dbg_req = rng.chance(0.5);
        bench.in.m_dbg_grant = rng.chance(0.5);
        bench.in.s_core_addr = rng.chance(0.5) ? kScrubCtrlWord : rng.u32() & kAddrMask;
        bench.in.s_core_we = rng.chance(0.5) ? kWeFull : rng.u32() & 0xFu;
        bench.in.s_core_wdata = rng.u32();
        bench.in.init_transfer = rng.chance(0.5);
        bench.cycle();
    }
    system_reset_timeline(bench, 16);
    loader_request_diagram(bench);
    for (int after : {0, 1, 40}) due_while_paused(bench, 3, after);
    due_while_paused(bench, 3, -1);
    software_init(bench, 0, 10);
    software_init(bench, 2, 5);
    loader_during_init(bench, 12);
    reset_in_operation(bench);
    init_write_terms(bench);
    for (int rise : {0, 1, 2}) ctrl_init_write_figure(bench, rise, 6, false);
    ctrl_init_write_figure(bench, 0, 6, true);
    const long directed_cycles = bench.cycles;
    // Random stimulus within the environment's rules, resets in operation included.
    bench.latency_setting = -1;
    bench.auto_inputs = true;
    bench.in.rst = true;
    const long random_cycles = 60000;
    bench.run(int(random_cycles));

    int failures = cases.print();
    std::printf("FIGURE kss_reset %-76s %10ld %s\n", "cycles compared with the model", bench.compared,
                bench.compared >= random_cycles ? "PASS" : "FAIL");
    if (bench.compared < random_cycles) ++failures;
    std::printf("FIGURE kss_reset %-76s %10ld %s\n", "directed cycles", directed_cycles, "PASS");
    std::printf("FIGURE kss_reset %-76s %10ld %s\n", "mismatches against the model", bench.mismatches(),
                bench.mismatches() == 0 ? "PASS" : "FAIL");
    std::printf("FIGURE kss_reset %-76s %10ld %s\n", "failed directed expectations", bench.faults,
                bench.faults == 0 ? "PASS" : "FAIL");
    tb_unit::Verdict verdict;
    verdict.require(bench.mismatches() == 0, "outputs differ from the model");
    verdict.require(bench.faults == 0, "a directed expectation failed");
    verdict.require(failures == 0, "a case of the test plan was not reached");
    std::printf("kss_reset unit seed %llu\n", static_cast<unsigned long long>(seed));
    return verdict.finish();
}
