// Unit test of kj_tap_ctrl against the standard's state table (the model's tap_next):
// every transition from every state, five TMS-high edges from a random initial state,
// a long random walk, and the asynchronous reset.
#include <memory>
#include <queue>
#include <random>
#include <string>
#include <vector>

#include "Vkj_tap_ctrl.h"
#include "bench.h"
#include "jtag_model.h"
#include "registry.h"
#include "verilated.h"

namespace jtag {

namespace {

class Tap {
public:
    explicit Tap(uint64_t seed) : context_(new VerilatedContext()) {
        context_->randReset(g_run_options.rand_reset);
        context_->randSeed(int((seed * 7919u + g_run_options.seed) & 0x7FFFFFFF));
        // The bound checker judges the controller once it has been reset (by tap_rst
        // or by five TMS-high edges): before that it would see the random initial state.
        context_->assertOn(false);
        top_.reset(new Vkj_tap_ctrl(context_.get(), "top"));
        top_->tck = 0;
        top_->tap_rst = 0;
        top_->tms = 1;
        top_->eval();
    }
    ~Tap() { top_->final(); }
    void edge(bool tms) {
        top_->tms = tms;
        top_->eval();
        top_->tck = 1;
        top_->eval();
        top_->tck = 0;
        top_->eval();
        context_->timeInc(1);
    }
    void reset(bool value) {
        top_->tap_rst = value;
        top_->eval();
    }
    void assertions(bool on) { context_->assertOn(on); }
    int state() const { return top_->state; }
    // The decodes against the state.
    std::string decode_error() const {
        const int state = top_->state;
        struct Decode {
            const char* name;
            bool value;
            int state;
        };
        const Decode decodes[] = {{"test_logic_reset", bool(top_->test_logic_reset), kTestLogicReset},
                                  {"capture_dr", bool(top_->capture_dr), kCaptureDr},
                                  {"shift_dr", bool(top_->shift_dr), kShiftDr},
                                  {"update_dr", bool(top_->update_dr), kUpdateDr},
                                  {"capture_ir", bool(top_->capture_ir), kCaptureIr},
                                  {"shift_ir", bool(top_->shift_ir), kShiftIr},
                                  {"update_ir", bool(top_->update_ir), kUpdateIr}};
        for (const Decode& decode : decodes) {
            if (decode.value != (state == decode.state)) {
                return std::string(decode.name) + " is " + std::to_string(decode.value) + " in " + tap_name(state);
            }
        }
        return "";
    }

private:
    std::unique_ptr<VerilatedContext> context_;
    std::unique_ptr<Vkj_tap_ctrl> top_;
};

bool fail(const std::string& why) {
    std::printf("FAIL %s\n", why.c_str());
    return false;
}

// TMS path from Test-Logic-Reset to each state, by breadth-first search on the table.
std::vector<std::vector<bool>> paths_from_reset() {
    std::vector<std::vector<bool>> paths(16);
    std::vector<bool> seen(16, false);
    std::queue<int> open;
    open.push(kTestLogicReset);
    seen[kTestLogicReset] = true;
    while (!open.empty()) {
        const int state = open.front();
        open.pop();
        for (int tms = 0; tms < 2; ++tms) {
            const int next = tap_next(state, tms);
            if (seen[next]) continue;
            seen[next] = true;
            paths[next] = paths[state];
            paths[next].push_back(tms);
            open.push(next);
        }
    }
    return paths;
}

bool test_tap_transitions() {
    const auto paths = paths_from_reset();
    int checked = 0;
    for (int from = 0; from < 16; ++from) {
        for (int tms = 0; tms < 2; ++tms) {
            Tap tap(uint64_t(from * 2 + tms));
            tap.reset(true);
            tap.edge(true);
            tap.reset(false);
            tap.assertions(true);
            if (tap.state() != kTestLogicReset) return fail("tap_rst does not give Test-Logic-Reset");
            for (bool step : paths[from]) tap.edge(step);
            if (tap.state() != from) return fail(std::string("path does not reach ") + tap_name(from));
            tap.edge(tms);
            const int want = tap_next(from, tms);
            if (tap.state() != want) {
                return fail(std::string(tap_name(from)) + " with TMS " + std::to_string(tms) + " goes to " +
                            tap_name(tap.state()) + ", the table says " + tap_name(want));
            }
            const std::string decode = tap.decode_error();
            if (!decode.empty()) return fail(decode);
            ++checked;
        }
    }
    std::printf("tap_transitions: %d transitions checked\n", checked);
    return checked == 32;
}

// Five TMS-high edges from a random initial state, fifty starts, then a random walk.
bool test_tap_random_start() {
    std::mt19937_64 rng(17 + g_run_options.seed);
    for (uint64_t start = 0; start < 50; ++start) {
        Tap tap(1000 + start);
        for (int i = 0; i < int(rng() % 7); ++i) tap.edge(rng() & 1);
        for (int i = 0; i < 5; ++i) tap.edge(true);
        tap.assertions(true);
        if (tap.state() != kTestLogicReset) {
            return fail("five TMS-high edges leave " + std::string(tap_name(tap.state())));
        }
        int state = kTestLogicReset;
        for (int i = 0; i < 4000; ++i) {
            const bool tms = (rng() % 3) == 0;
            tap.edge(tms);
            state = tap_next(state, tms);
            if (tap.state() != state) {
                return fail(std::string("random walk: ") + tap_name(tap.state()) + ", the table says " + tap_name(state));
            }
            const std::string decode = tap.decode_error();
            if (!decode.empty()) return fail(decode);
        }
    }
    return true;
}

// The same start with the bound checker judging from time zero: a controller that
// leaves its random power-up state by five TMS-high edges, without TRST*, is legal
// and must not fire a checker.
bool test_tap_checker_random_start() {
    std::mt19937_64 rng(19 + g_run_options.seed);
    for (uint64_t start = 0; start < 20; ++start) {
        Tap tap(2000 + start);
        tap.assertions(true);
        for (int i = 0; i < 5; ++i) tap.edge(true);
        if (tap.state() != kTestLogicReset) return fail("five TMS-high edges do not reach Test-Logic-Reset");
        for (int i = 0; i < 200; ++i) tap.edge((rng() % 3) == 0);
    }
    return true;
}

// tap_rst acts at once, without a tck edge, and holds the state while asserted.
bool test_tap_async_reset() {
    const auto paths = paths_from_reset();
    for (int from = 0; from < 16; ++from) {
        Tap tap(77 + from);
        tap.reset(true);
        tap.edge(true);
        tap.reset(false);
        tap.assertions(true);
        for (bool step : paths[from]) tap.edge(step);
        tap.reset(true);
        if (tap.state() != kTestLogicReset) return fail(std::string("tap_rst in ") + tap_name(from) + " is not asynchronous");
        tap.edge(false);
        if (tap.state() != kTestLogicReset) return fail("a tck edge during tap_rst left Test-Logic-Reset");
        tap.reset(false);
        tap.edge(false);
        if (tap.state() != kRunTestIdle) return fail("no Run-Test/Idle after tap_rst released");
    }
    return true;
}

struct Registrations {
    Registrations() {
        registry()["tap_transitions"] = test_tap_transitions;
        registry()["tap_random_start"] = test_tap_random_start;
        registry()["tap_async_reset"] = test_tap_async_reset;
        registry()["tap_checker_random_start"] = test_tap_checker_random_start;
    }
};
Registrations g_registrations;

}  // namespace

}  // namespace jtag
