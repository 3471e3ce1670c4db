// kg_watchdog unit test: abort timing around TIMEOUT, clearing on granted and idle cycles and
// reset in the middle of a count, against an independent model written from the
// specification (Watchdog and abort). The port request is dropped in the abort cycle, as the
// arbiter does.
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>

#include "../tb_unit.h"
#include "Vkg_watchdog.h"
#include "verilated.h"

#ifndef TB_TIMEOUT
#define TB_TIMEOUT 256
#endif

namespace {

using namespace tb_unit;

constexpr uint32_t kTimeout = TB_TIMEOUT;

// wait_count is the registered count zero-extended, with no saturation: the count never
// exceeds TIMEOUT, and the TIMEOUT range (2..511) keeps that within the 9-bit field.
struct WatchdogModel {
  uint32_t count = 0;
  bool abort_now() const { return count >= kTimeout; }
  uint32_t wait_count() const { return count; }
  void edge(bool rst, bool port_req, bool port_grant) {
    if (rst || !port_req || port_grant) {
      count = 0;
    } else {
      count = count + 1;
    }
  }
};
static_assert(kTimeout >= 2 && kTimeout <= kWaitMax, "TIMEOUT outside the specified range");

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : dut_(new Vkg_watchdog{context}) { dut_->clk = 0; }
  ~Bench() { dut_->final(); }

  // One cycle. want_req is the owner's request; the port carries it unless this is the abort
  // cycle. Returns the abort_now the DUT showed.
  bool cycle(bool rst, bool want_req, bool grant) {
    const bool port_req = want_req && !model_.abort_now();
    // Outputs come from the registered count alone: probe them against in-cycle input changes.
    dut_->rst = rst;
    dut_->port_req = !port_req;
    dut_->port_grant = !grant;
    dut_->eval();
    const uint32_t probe_abort = dut_->abort_now;
    const uint32_t probe_count = dut_->wait_count;
    dut_->port_req = port_req;
    dut_->port_grant = grant;
    dut_->eval();
    const bool abort_seen = dut_->abort_now;
    count_seen_ = dut_->wait_count;
    if (checking_) {
      check("abort_now", model_.abort_now(), dut_->abort_now, "");
      check("wait_count", model_.wait_count(), dut_->wait_count, "");
      check("abort_now", dut_->abort_now, probe_abort, " (inputs toggled in-cycle)");
      check("wait_count", dut_->wait_count, probe_count, " (inputs toggled in-cycle)");
      if (model_.abort_now()) ++aborts_;
      max_count_ = std::max(max_count_, model_.wait_count());
    }
    model_.edge(rst, port_req, grant);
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

  // wait_count as shown in the last cycle run.
  uint32_t dut_count() const { return count_seen_; }
  long errors() const { return mismatches_.count(); }
  long cycles() const { return cycle_; }
  long aborts() const { return aborts_; }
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
  uint32_t max_count_ = 0;
  uint32_t count_seen_ = 0;
};

// A request un-granted from its cycle 0 with the grant arriving in cycle grant_cycle.
// Checks directly that the abort is in cycle TIMEOUT exactly when grant_cycle >= TIMEOUT.
void pause_then_grant(Bench& bench, uint32_t grant_cycle) {
  long abort_cycle = -1;
  for (uint32_t step = 0; step <= grant_cycle; ++step) {
    const bool abort_seen = bench.cycle(false, true, step == grant_cycle);
    if (step <= kTimeout) bench.expect("wait_count in a pause", step, bench.dut_count());
    if (abort_seen && abort_cycle < 0) abort_cycle = step;
  }
  // After the grant (or the abort and the grant of the next request) the count is zero.
  bench.cycle(false, true, false);
  bench.expect("wait_count after the pause", 0, bench.dut_count());
  bench.cycle(false, false, false);
  const long expected_abort = grant_cycle >= kTimeout ? static_cast<long>(kTimeout) : -1;
  bench.expect("abort cycle", static_cast<uint32_t>(expected_abort),
               static_cast<uint32_t>(abort_cycle));
}

void directed(Bench& bench) {
  for (int step = 0; step < 2; ++step) bench.cycle(true, true, false);
  bench.cycle(false, false, false);
  bench.expect("wait_count after reset", 0, bench.dut_count());
  pause_then_grant(bench, kTimeout - 1);
  pause_then_grant(bench, kTimeout);
  pause_then_grant(bench, kTimeout + 1);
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
  pause_then_grant(bench, kTimeout + 1);
}

void random_traffic(Bench& bench, std::mt19937& rng, long cycles) {
  for (long step = 0; step < cycles; ++step) {
    const uint32_t phase = static_cast<uint32_t>(step / 4000) % 4;
    const uint32_t grant_per_mille = phase == 0 ? 500 : phase == 1 ? 20 : phase == 2 ? 0 : 4;
    const bool rst = rng() % 5000 == 0;
    const bool want_req = rng() % 1000 < 990;
    bench.cycle(rst, want_req, rng() % 1000 < grant_per_mille);
  }
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  Bench bench{context.get()};
  std::mt19937 rng{0x77a7c40du + kTimeout};

  directed(bench);
  random_traffic(bench, rng, 200000);

  long coverage_holes = 0;
  if (bench.aborts() < 10 || bench.max_count() != kTimeout) {
    std::fprintf(stderr, "COVERAGE %ld aborts, largest count %u\n", bench.aborts(),
                 bench.max_count());
    ++coverage_holes;
  }
  Verdict verdict;
  verdict.require(bench.errors() == 0, "mismatches");
  verdict.require(coverage_holes == 0, "coverage holes");
  verdict.require(!context->gotError(), "simulation error");
  return verdict.finish_line(
      "kg_watchdog (TIMEOUT %u): %ld cycles, %ld aborts, largest count %u, %ld mismatches",
      kTimeout, bench.cycles(), bench.aborts(), bench.max_count(), bench.errors());
}
