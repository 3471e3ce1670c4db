// kg_watchdog unit test: abort timing around the timeout limit (TIMEOUT at reset, programmed
// values from 2 to TIMEOUT), illegal limit writes, a limit changed while a request waits,
// clearing on granted and idle cycles and reset in the middle of a count, against an
// independent model written from the specification (Watchdog and abort, Run-time timeout
// limit). The port request is dropped in the abort cycle, as the arbiter does.
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <set>

#include "../tb_unit.h"
#include "Vkg_watchdog.h"
#include "verilated.h"

#ifndef TB_TIMEOUT
#define TB_TIMEOUT 256
#endif

namespace {

using namespace tb_unit;

constexpr uint32_t kTimeout = TB_TIMEOUT;

// The limit L takes a write of 2 .. TIMEOUT (all 32 bits compared) at the edge ending the
// write's cycle; abort_now is count >= L, both registered. wait_count is the registered count
// zero-extended: with the request dropped in the abort cycle it never exceeds L.
struct WatchdogModel {
  uint32_t count = 0;
  uint32_t limit = kTimeout;
  bool abort_now() const { return count >= limit; }
  uint32_t wait_count() const { return count; }
  void edge(bool rst, bool port_req, bool port_grant, bool limit_wr, uint32_t limit_wdata) {
    if (rst) {
      count = 0;
      limit = kTimeout;
      return;
    }
    count = (!port_req || port_grant) ? 0 : count + 1;
    if (limit_wr && limit_wdata >= kTimeoutLimitMin && limit_wdata <= kTimeout) {
      limit = limit_wdata;
    }
  }
};
static_assert(kTimeout >= 2 && kTimeout <= kWaitMax, "TIMEOUT outside the specified range");

struct LimitWrite {
  bool valid = false;
  uint32_t data = 0;
};

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : dut_(new Vkg_watchdog{context}) { dut_->clk = 0; }
  ~Bench() { dut_->final(); }

  // One cycle. want_req is the owner's request; the port carries it unless this is the abort
  // cycle. Returns the abort_now the DUT showed.
  bool cycle(bool rst, bool want_req, bool grant, LimitWrite write = LimitWrite{}) {
    const bool port_req = want_req && !model_.abort_now();
    // Outputs come from registered state alone: probe them against in-cycle input changes,
    // a limit write of this cycle included.
    dut_->rst = rst;
    dut_->port_req = !port_req;
    dut_->port_grant = !grant;
    dut_->limit_wr = 1;
    dut_->limit_wdata = kTimeoutLimitMin;
    dut_->eval();
    const uint32_t probe_abort = dut_->abort_now;
    const uint32_t probe_count = dut_->wait_count;
    const uint32_t probe_limit = dut_->limit;
    dut_->port_req = port_req;
    dut_->port_grant = grant;
    dut_->limit_wr = write.valid;
    dut_->limit_wdata = write.data;
    dut_->eval();
    const bool abort_seen = dut_->abort_now;
    count_seen_ = dut_->wait_count;
    limit_seen_ = dut_->limit;
    if (checking_) {
      check("abort_now", model_.abort_now(), dut_->abort_now, "");
      check("wait_count", model_.wait_count(), dut_->wait_count, "");
      check("limit", model_.limit, dut_->limit, "");
      check("abort_now", dut_->abort_now, probe_abort, " (inputs toggled in-cycle)");
      check("wait_count", dut_->wait_count, probe_count, " (inputs toggled in-cycle)");
      check("limit", dut_->limit, probe_limit, " (inputs toggled in-cycle)");
      if (model_.abort_now()) {
        ++aborts_;
        abort_limits_.insert(model_.limit);
        if (limit_changed_in_wait_) ++aborts_after_change_;
      }
      if (write.valid && !rst && port_req && !grant && model_.count > 0) {
        const bool legal = write.data >= kTimeoutLimitMin && write.data <= kTimeout;
        if (legal && write.data != model_.limit) limit_changed_in_wait_ = true;
      }
      if (write.valid && !rst &&
          !(write.data >= kTimeoutLimitMin && write.data <= kTimeout)) {
        ++ignored_writes_;
      }
      max_count_ = std::max(max_count_, model_.wait_count());
    }
    model_.edge(rst, port_req, grant, write.valid, write.data);
    if (model_.count == 0) limit_changed_in_wait_ = false;
    if (rst) checking_ = true;
    dut_->clk = 1;
    dut_->eval();
    dut_->clk = 0;
    dut_->eval();
    ++cycle_;
    return abort_seen;
  }

  void expect(const char* what, uint32_t expected, uint32_t actual) {
    if (expected != actual) report(what, expected, actual, " (directed)");
  }

  // wait_count and limit as shown in the last cycle run.
  uint32_t dut_count() const { return count_seen_; }
  uint32_t dut_limit() const { return limit_seen_; }
  long errors() const { return mismatches_.count(); }
  long cycles() const { return cycle_; }
  long aborts() const { return aborts_; }
  long aborts_after_change() const { return aborts_after_change_; }
  long ignored_writes() const { return ignored_writes_; }
  size_t abort_limit_kinds() const { return abort_limits_.size(); }
  uint32_t max_count() const { return max_count_; }

 private:
  void check(const char* signal, uint32_t expected, uint32_t actual, const char* note) {
    mismatches_.check(cycle_, signal, expected, actual, note);
  }
  void report(const char* signal, uint32_t expected, uint32_t actual, const char* note) {
    mismatches_.report(cycle_, signal, expected, actual, note);
  }

  std::unique_ptr<Vkg_watchdog> dut_;
  WatchdogModel model_;
  bool checking_ = false;
  long cycle_ = 0;
  MismatchLog mismatches_{"cycle", 20};
  long aborts_ = 0;
  long aborts_after_change_ = 0;
  long ignored_writes_ = 0;
  bool limit_changed_in_wait_ = false;
  std::set<uint32_t> abort_limits_;
  uint32_t max_count_ = 0;
  uint32_t count_seen_ = 0;
  uint32_t limit_seen_ = 0;
};

LimitWrite limit_write(uint32_t data) { return LimitWrite{true, data}; }

// Sets the limit with a write in an idle cycle and checks that it reads back.
void program_limit(Bench& bench, uint32_t limit) {
  bench.cycle(false, false, false, limit_write(limit));
  bench.cycle(false, false, false);
  bench.expect("limit after a legal write", limit, bench.dut_limit());
}

// A request un-granted from its cycle 0 with the grant arriving in cycle grant_cycle, under
// the limit in force. Checks directly that the abort is in cycle L exactly when
// grant_cycle >= L.
void pause_then_grant(Bench& bench, uint32_t limit, uint32_t grant_cycle) {
  long abort_cycle = -1;
  for (uint32_t step = 0; step <= grant_cycle; ++step) {
    const bool abort_seen = bench.cycle(false, true, step == grant_cycle);
    if (step <= limit) bench.expect("wait_count in a pause", step, bench.dut_count());
    if (abort_seen && abort_cycle < 0) abort_cycle = step;
  }
  // After the grant (or the abort and the grant of the next request) the count is zero.
  bench.cycle(false, true, false);
  bench.expect("wait_count after the pause", 0, bench.dut_count());
  bench.cycle(false, false, false);
  const long expected_abort = grant_cycle >= limit ? static_cast<long>(limit) : -1;
  bench.expect("abort cycle", static_cast<uint32_t>(expected_abort),
               static_cast<uint32_t>(abort_cycle));
}

// A stuck request under limit old_limit; in cycle write_cycle of the wait a legal write sets
// new_limit, in force from the next cycle. Expected abort cycle, from the specification's
// rule: at old_limit if that comes first, else at new_limit if the count in the first cycle
// with it is below, else in that first cycle.
void change_while_waiting(Bench& bench, uint32_t old_limit, uint32_t write_cycle,
                          uint32_t new_limit) {
  program_limit(bench, old_limit);
  uint32_t expected = 0;
  if (old_limit <= write_cycle) {
    expected = old_limit;
  } else if (write_cycle + 1 < new_limit) {
    expected = new_limit;
  } else {
    expected = write_cycle + 1;
  }
  long abort_cycle = -1;
  for (uint32_t step = 0; step <= kTimeout + 2 && abort_cycle < 0; ++step) {
    const LimitWrite write = step == write_cycle ? limit_write(new_limit) : LimitWrite{};
    if (bench.cycle(false, true, false, write)) abort_cycle = step;
  }
  bench.expect("abort cycle after a limit change while waiting", expected,
               static_cast<uint32_t>(abort_cycle));
  // The abort leaves no state behind: the next cycle starts a new count from zero.
  bench.cycle(false, true, false);
  bench.expect("wait_count after the abort", 0, bench.dut_count());
  bench.cycle(false, false, false);
}

void directed(Bench& bench) {
  for (int step = 0; step < 2; ++step) bench.cycle(true, true, false);
  bench.cycle(false, false, false);
  bench.expect("wait_count after reset", 0, bench.dut_count());
  bench.expect("limit after reset", kTimeout, bench.dut_limit());
  pause_then_grant(bench, kTimeout, kTimeout - 1);
  pause_then_grant(bench, kTimeout, kTimeout);
  pause_then_grant(bench, kTimeout, kTimeout + 1);
  // Stuck memory: an abort every TIMEOUT + 1 cycles.
  for (uint32_t step = 0; step < 3 * (kTimeout + 1); ++step) bench.cycle(false, true, false);
  bench.cycle(false, false, false);
  // An idle cycle clears the count; a grant while idle is ignored.
  for (uint32_t step = 0; step + 1 < kTimeout; ++step) bench.cycle(false, true, false);
  bench.cycle(false, false, true);
  bench.cycle(false, true, false);
  bench.expect("wait_count after an idle cycle", 0, bench.dut_count());
  for (uint32_t step = 0; step + 2 < kTimeout; ++step) bench.cycle(false, true, false);
  bench.cycle(false, true, true);
  bench.cycle(false, true, false);
  bench.expect("wait_count after a granted cycle", 0, bench.dut_count());
  // Reset in the middle of a count, held for one and for several cycles.
  for (uint32_t step = 0; step + 2 < kTimeout; ++step) bench.cycle(false, true, false);
  bench.cycle(true, true, false);
  bench.cycle(false, true, false);
  bench.expect("wait_count after reset mid-count", 0, bench.dut_count());
  for (uint32_t step = 0; step < kTimeout / 2 + 1; ++step) bench.cycle(false, true, false);
  for (int step = 0; step < 3; ++step) bench.cycle(true, true, false);
  bench.expect("wait_count held in reset", 0, bench.dut_count());
  pause_then_grant(bench, kTimeout, kTimeout + 1);

  // Programmed limits: 2, 3, values between and TIMEOUT, each around its abort cycle.
  const uint32_t limits[] = {2u, std::min(3u, kTimeout), std::max(2u, kTimeout / 2),
                             std::max(2u, kTimeout - 1), kTimeout};
  for (uint32_t limit : limits) {
    program_limit(bench, limit);
    pause_then_grant(bench, limit, limit - 1);
    pause_then_grant(bench, limit, limit);
    pause_then_grant(bench, limit, limit + 1);
  }

  // Writes outside 2 .. TIMEOUT are ignored, the upper bits included.
  program_limit(bench, std::max(2u, kTimeout - 1));
  const uint32_t kept = std::max(2u, kTimeout - 1);
  const uint32_t illegal[] = {0u,          1u,          kTimeout + 1, 511u + 1u,
                              0x200u | 2u, 0x80000000u | kTimeout, 0xFFFFFFFFu};
  for (uint32_t value : illegal) {
    if (value >= kTimeoutLimitMin && value <= kTimeout) continue;
    bench.cycle(false, false, false, limit_write(value));
    bench.cycle(false, false, false);
    bench.expect("limit after an illegal write", kept, bench.dut_limit());
  }
  pause_then_grant(bench, kept, kept + 1);

  // A write while a request waits does not touch the count.
  program_limit(bench, kTimeout);
  bench.cycle(false, true, false);
  bench.cycle(false, true, false, limit_write(kTimeout));
  bench.cycle(false, true, false);
  bench.expect("wait_count across a limit write", 2, bench.dut_count());
  bench.cycle(false, true, true);
  bench.cycle(false, false, false);

  // The limit lowered and raised while a request waits.
  if (kTimeout >= 4) {
    const uint32_t top = kTimeout;
    change_while_waiting(bench, top, 1, top - 1);      // lowered, still above the count
    change_while_waiting(bench, top, top / 2, 2);      // lowered below the count: abort next
    change_while_waiting(bench, top, 1, 2);            // lowered to exactly the next count
    change_while_waiting(bench, 2 + (top - 2) / 2, 1, top);  // raised before the old abort
    change_while_waiting(bench, 2, 1, top);            // raised in the old abort cycle's
                                                       // predecessor: takes the new limit
    change_while_waiting(bench, 2, 2, top);            // written in the abort cycle: too late
    change_while_waiting(bench, 3, 2, 2);              // lowered in the cycle before the abort
  } else {
    change_while_waiting(bench, 2, 0, 2);
    change_while_waiting(bench, 2, 1, 2);
  }

  // Reset restores TIMEOUT; a write in a reset cycle does not survive it.
  program_limit(bench, 2);
  bench.cycle(true, false, false, limit_write(2));
  bench.cycle(false, false, false);
  bench.expect("limit after reset", kTimeout, bench.dut_limit());
  pause_then_grant(bench, kTimeout, kTimeout + 1);
}

void random_traffic(Bench& bench, std::mt19937& rng, long cycles) {
  for (long step = 0; step < cycles; ++step) {
    const uint32_t phase = static_cast<uint32_t>(step / 4000) % 4;
    const uint32_t grant_per_mille = phase == 0 ? 500 : phase == 1 ? 20 : phase == 2 ? 0 : 4;
    const bool rst = rng() % 5000 == 0;
    const bool want_req = rng() % 1000 < 990;
    LimitWrite write;
    if (rng() % 300 == 0) {
      write.valid = true;
      const uint32_t kind = rng() % 8;
      if (kind < 5) {
        write.data = kTimeoutLimitMin + rng() % (kTimeout - kTimeoutLimitMin + 1);
      } else if (kind == 5) {
        write.data = rng() % 2 == 0 ? kTimeoutLimitMin : kTimeout;
      } else if (kind == 6) {
        write.data = rng() % 2;
      } else {
        write.data = kTimeout + 1 + rng() % 4096;
      }
    }
    bench.cycle(rst, want_req, rng() % 1000 < grant_per_mille, write);
  }
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  Bench bench{context.get()};
  std::mt19937 rng{0x77a7c40du + kTimeout};

  directed(bench);
  random_traffic(bench, rng, 300000);

  long coverage_holes = 0;
  if (bench.aborts() < 10 || bench.max_count() != kTimeout) {
    std::fprintf(stderr, "COVERAGE %ld aborts, largest count %u\n", bench.aborts(),
                 bench.max_count());
    ++coverage_holes;
  }
  const size_t kinds_wanted = kTimeout >= 4 ? 4 : 1;
  if (bench.abort_limit_kinds() < kinds_wanted || bench.ignored_writes() < 10 ||
      (kTimeout > 2 && bench.aborts_after_change() < 5)) {
    std::fprintf(stderr,
                 "COVERAGE aborts at %zu limits, %ld ignored writes, %ld aborts after a change "
                 "while waiting\n",
                 bench.abort_limit_kinds(), bench.ignored_writes(), bench.aborts_after_change());
    ++coverage_holes;
  }
  Verdict verdict;
  verdict.require(bench.errors() == 0, "mismatches");
  verdict.require(coverage_holes == 0, "coverage holes");
  verdict.require(!context->gotError(), "simulation error");
  return verdict.finish_line(
      "kg_watchdog (TIMEOUT %u): %ld cycles, %ld aborts at %zu limits (%ld after a change while "
      "waiting), %ld ignored limit writes, largest count %u, %ld mismatches",
      kTimeout, bench.cycles(), bench.aborts(), bench.abort_limit_kinds(),
      bench.aborts_after_change(), bench.ignored_writes(), bench.max_count(), bench.errors());
}
