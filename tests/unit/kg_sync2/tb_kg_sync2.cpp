// kg_sync2 unit test: two-cycle latency, no combinational path and synchronous reset, directed
// and random, against an independent two-flop model written from the specification
// (Request checks: protection arming; Unit interfaces).
#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>

#include "../tb_unit.h"
#include "Vkg_sync2.h"
#include "verilated.h"

namespace {

using namespace tb_unit;

struct SyncModel {
  bool first_stage = false;
  bool sync_out = false;
  void edge(bool rst, bool async_in) {
    sync_out = rst ? false : first_stage;
    first_stage = rst ? false : async_in;
  }
};

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : dut_(new Vkg_sync2{context}) { dut_->clk = 0; }
  ~Bench() { dut_->final(); }

  // One cycle; returns the sync_out the DUT showed.
  bool cycle(bool rst, bool async_in) {
    dut_->rst = rst;
    dut_->async_in = !async_in;
    dut_->eval();
    const uint32_t probe = dut_->sync_out;
    dut_->async_in = async_in;
    dut_->eval();
    const bool seen = dut_->sync_out;
    if (checking_) {
      check("sync_out", model_.sync_out, dut_->sync_out, "");
      check("sync_out", dut_->sync_out, probe, " (async_in toggled in-cycle)");
      if (model_.sync_out) ++highs_;
    }
    model_.edge(rst, async_in);
    if (rst) checking_ = true;
    dut_->clk = 1;
    dut_->eval();
    dut_->clk = 0;
    dut_->eval();
    ++cycle_;
    return seen;
  }

  void expect(const char* what, uint32_t expected, uint32_t actual) {
    if (expected != actual) report(what, expected, actual, " (directed)");
  }

  long errors() const { return mismatches_.count(); }
  long cycles() const { return cycle_; }
  long highs() const { return highs_; }

 private:
  void check(const char* signal, uint32_t expected, uint32_t actual, const char* note) {
    mismatches_.check(cycle_, signal, expected, actual, note);
  }
  void report(const char* signal, uint32_t expected, uint32_t actual, const char* note) {
    mismatches_.report(cycle_, signal, expected, actual, note);
  }

  std::unique_ptr<Vkg_sync2> dut_;
  SyncModel model_;
  bool checking_ = false;
  long cycle_ = 0;
  MismatchLog mismatches_{"cycle", 20};
  long highs_ = 0;
};

void directed(Bench& bench) {
  bench.cycle(true, true);
  bench.expect("sync_out in reset", 0, bench.cycle(true, true));
  // async_in high before edge e (end of cycle 0): sync_out high from the cycle after edge e+1.
  bench.cycle(false, true);
  bench.expect("sync_out one cycle after the edge", 0, bench.cycle(false, false));
  bench.expect("sync_out two cycles after the edge", 1, bench.cycle(false, false));
  bench.expect("sync_out after the input fell", 0, bench.cycle(false, false));
  // Reset clears both stages: a high input sampled just before reset does not come out.
  bench.cycle(false, true);
  bench.cycle(true, false);
  bench.expect("sync_out after reset", 0, bench.cycle(false, false));
  bench.expect("sync_out after reset, second stage", 0, bench.cycle(false, false));
  // A steady high input comes out steady.
  for (int step = 0; step < 5; ++step) bench.cycle(false, true);
  bench.expect("sync_out for a steady high input", 1, bench.cycle(false, true));
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  Bench bench{context.get()};
  std::mt19937 rng{0x5e4c2u};

  directed(bench);
  for (long step = 0; step < 20000; ++step) {
    const uint32_t phase = static_cast<uint32_t>(step / 1000) % 2;
    const bool async_in = phase == 0 ? (rng() & 1u) != 0 : rng() % 16 != 0;
    bench.cycle(rng() % 500 == 0, async_in);
  }

  Verdict verdict;
  verdict.require(bench.errors() == 0, "mismatches");
  verdict.require(bench.highs() >= 100, "too few high outputs");
  verdict.require(!context->gotError(), "simulation error");
  return verdict.finish_line("kg_sync2: %ld cycles, %ld mismatches", bench.cycles(), bench.errors());
}
