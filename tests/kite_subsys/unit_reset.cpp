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
// loader's request and grant have no state and are known from the first cycle.
class ResetModel {
public:
    bool known() const { return known_; }
    bool core_rst() const { return core_rst_; }

    ResetOut eval(const ResetIn& in) const {
        ResetOut out;
        out.core_rst = core_rst_;
        out.m_core_req = in.s_core_req && !core_rst_ && in.init_done;
        out.m_dbg_req = in.s_dbg_req && in.init_done;
        out.s_dbg_grant = in.m_dbg_grant && in.init_done;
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
    bool m_core_grant = false, s_dbg_req = false, m_dbg_grant = false;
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
    }

    void compare() {
        char context[160];
        std::snprintf(context, sizeof context, " (rst %d core_rst_req %d init_done %d s_core_req %d grant %d)", in.rst,
                      in.core_rst_req, in.init_done, in.s_core_req, in.m_core_grant);
        log_.check(cycles, "m_dbg_req", want.m_dbg_req, got.m_dbg_req, context);
        log_.check(cycles, "s_dbg_grant", want.s_dbg_grant, got.s_dbg_grant, context);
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
        // A loader access that waited through the init and is accepted as soon as it ends.
        const bool accepted = in.s_dbg_req && in.m_dbg_grant && in.init_done;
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

    // The environment's rules (section "Core reset"), assumed by the random stimulus:
    // - init_done falls only at an edge ending a cycle with rst high or with a granted core
    //   access at the guard (m_core_req and m_core_grant): the software init's CTRL write;
    //   it rises whenever the init ends;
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
        if (now.rst) {
            next.init_done = rng.chance(0.1);
            init_left_ = rng.range(0, 40);
        } else if (!now.init_done) {
            next.init_done = init_left_ == 0;
            if (init_left_ > 0) --init_left_;
        } else if (granted && rng.chance(0.04)) {
            next.init_done = false;
            init_left_ = rng.range(0, 30);
            cases.hit("init_done falls after a granted core access (software init)");
        } else {
            next.init_done = true;
        }
        // The core: held in reset (core_rst after this edge) it requests as its reset mode says.
        if (model.core_rst()) {
            if (!core_rst_before) held_tied_ = rng.chance(0.6);
            next.s_core_req = held_tied_ || rng.chance(0.5);
        } else if (now.s_core_req && !now.m_core_grant) {
            next.s_core_req = !rng.chance(0.02);
        } else {
            next.s_core_req = rng.chance(0.85);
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
    int rst_left_ = 0;
    int init_left_ = 0;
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
    for (int cycle = 0; cycle <= latency; ++cycle) {
        bench.in.s_core_req = true;
        bench.cycle();
        bench.expect(bench.got.m_core_req && !bench.got.core_rst, "software init: the CTRL write reaches the guard");
    }
    bench.expect(bench.in.m_core_grant, "software init: the CTRL write is granted");
    bench.latency_setting = 0;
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
                             "reset in operation with the core paused at the guard"}) {
        cases.declare(name);
    }
    // Random initial state: a few cycles of random inputs before the first reset edge.
    Random& rng = bench.rng;
    for (int i = 0; i < 4; ++i) {
        bench.in.rst = false;
        bench.in.core_rst_req = rng.chance(0.5);
        bench.in.init_done = rng.chance(0.5);
        bench.in.s_core_req = rng.chance(0.5);
        bench.in.s_dbg_req = rng.chance(0.5);
        bench.in.m_dbg_grant = rng.chance(0.5);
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
