// kg_counters unit test: five 32-bit event counters, reset to zero, cleared by a write strobe
// (a clear with an event in the same cycle leaves 1), saturating at 0xFFFFFFFF, directed and
// random on fixed seeds with resets, against an independent model written from the
// specification (Event counters, Unit interfaces). Saturation is forced: each counter is
// loaded near the top through VPI, as 2**32 events cannot be simulated.
#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <string>

#include "../tb_unit.h"
#include "Vkg_counters.h"
#include "verilated.h"
#include "verilated_vpi.h"

namespace {

using namespace tb_unit;

constexpr uint32_t kCountMax = 0xFFFFFFFFu;

struct CounterModel {
  uint32_t count[kCounterCount] = {};
  void edge(bool rst, uint32_t inc, uint32_t clear) {
    for (int k = 0; k < kCounterCount; ++k) {
      const bool event = ((inc >> k) & 1u) != 0;
      if (rst) {
        count[k] = 0;
      } else if (((clear >> k) & 1u) != 0) {
        count[k] = event ? 1u : 0u;
      } else if (event && count[k] != kCountMax) {
        ++count[k];
      }
    }
  }
};

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : dut_(new Vkg_counters{context}) { dut_->clk = 0; }
  ~Bench() { dut_->final(); }

  void cycle(bool rst, uint32_t inc, uint32_t clear) {
    dut_->rst = rst;
    // Registered outputs: the strobes of this cycle must not show before the edge.
    dut_->event_inc = ~inc & 0x1Fu;
    dut_->event_clear = ~clear & 0x1Fu;
    dut_->eval();
    uint32_t probe[kCounterCount];
    for (int k = 0; k < kCounterCount; ++k) probe[k] = dut_->event_count[k];
    dut_->event_inc = inc;
    dut_->event_clear = clear;
    dut_->eval();
    if (checking_) {
      for (int k = 0; k < kCounterCount; ++k) {
        char name[32];
        std::snprintf(name, sizeof name, "event_count[%d]", k);
        mismatches_.check(cycle_, name, model_.count[k], dut_->event_count[k]);
        mismatches_.check(cycle_, name, dut_->event_count[k], probe[k], " (strobes toggled)");
        if (model_.count[k] == kCountMax && ((inc >> k) & 1u) != 0 && !rst &&
            ((clear >> k) & 1u) == 0) {
          ++saturated_events_[k];
        }
        if (((clear >> k) & 1u) != 0 && ((inc >> k) & 1u) != 0 && !rst) ++clear_with_event_[k];
      }
    }
    model_.edge(rst, inc, clear);
    if (rst) checking_ = true;
    dut_->clk = 1;
    dut_->eval();
    dut_->clk = 0;
    dut_->eval();
    ++cycle_;
  }

  // Loads counter k with value, in the design and in the model, between two cycles.
  bool force(int k, uint32_t value) {
    const std::string path = "TOP.kg_counters.g_counter[" + std::to_string(k) + "].count_reg";
    vpiHandle handle = vpi_handle_by_name(const_cast<PLI_BYTE8*>(path.c_str()), nullptr);
    if (handle == nullptr) {
      std::fprintf(stderr, "FORCE no VPI handle for %s\n", path.c_str());
      return false;
    }
    s_vpi_value vpi_value;
    vpi_value.format = vpiIntVal;
    vpi_value.value.integer = static_cast<PLI_INT32>(value);
    vpi_put_value(handle, &vpi_value, nullptr, vpiNoDelay);
    dut_->eval();
    model_.count[k] = value;
    return true;
  }

  void expect(const char* what, uint32_t expected, int k) {
    const uint32_t actual = dut_->event_count[k];
    if (expected != actual) mismatches_.report(cycle_, what, expected, actual, " (directed)");
  }

  long errors() const { return mismatches_.count(); }
  long cycles() const { return cycle_; }
  long saturated_events(int k) const { return saturated_events_[k]; }
  long clear_with_event(int k) const { return clear_with_event_[k]; }

 private:
  std::unique_ptr<Vkg_counters> dut_;
  CounterModel model_;
  bool checking_ = false;
  long cycle_ = 0;
  MismatchLog mismatches_{"cycle", 20};
  long saturated_events_[kCounterCount] = {};
  long clear_with_event_[kCounterCount] = {};
};

bool directed(Bench& bench) {
  bench.cycle(true, 0x1F, 0x00);
  bench.cycle(true, 0x1F, 0x1F);
  bench.cycle(false, 0x00, 0x00);
  bool forced = true;
  for (int k = 0; k < kCounterCount; ++k) {
    const uint32_t bit = 1u << k;
    bench.expect("count after reset", 0, k);
    // Counts only its own event.
    for (int step = 0; step < 3; ++step) bench.cycle(false, bit, 0);
    bench.cycle(false, 0x1F & ~bit, 0);
    bench.expect("count after three events", 3, k);
    // Clear alone, then clear with an event: the write acts first.
    bench.cycle(false, 0, bit);
    bench.cycle(false, 0, 0);
    bench.expect("count after a clear", 0, k);
    bench.cycle(false, bit, 0);
    bench.cycle(false, bit, bit);
    bench.cycle(false, 0, 0);
    bench.expect("count after a clear with an event", 1, k);
    // Saturation: held at the top with events, then cleared.
    forced = bench.force(k, kCountMax - 2) && forced;
    for (int step = 0; step < 4; ++step) bench.cycle(false, bit, 0);
    bench.cycle(false, 0, 0);
    bench.expect("count saturated", kCountMax, k);
    bench.cycle(false, bit, 0);
    bench.cycle(false, bit, bit);
    bench.cycle(false, 0, 0);
    bench.expect("count after a clear at saturation", 1, k);
    forced = bench.force(k, kCountMax) && forced;
    bench.cycle(false, bit, bit);
    bench.cycle(false, 0, 0);
    bench.expect("count after a clear with an event at saturation", 1, k);
    // Reset in operation, with an event and a clear in the reset cycle.
    bench.cycle(false, bit, 0);
    bench.cycle(true, bit, bit);
    bench.cycle(false, 0, 0);
    bench.expect("count after reset in operation", 0, k);
  }
  return forced;
}

void random_traffic(Bench& bench, std::mt19937& rng, long cycles) {
  for (long step = 0; step < cycles; ++step) {
    if (step % 20000 == 10000) {
      const int k = static_cast<int>(rng() % kCounterCount);
      bench.force(k, kCountMax - (rng() % 16));
    }
    const uint32_t inc = rng() & 0x1Fu;
    uint32_t clear = 0;
    for (int k = 0; k < kCounterCount; ++k) {
      if (rng() % 500 == 0) clear |= 1u << k;
    }
    bench.cycle(rng() % 20000 == 0, inc, clear);
  }
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  Bench bench{context.get()};
  std::mt19937 rng{0x51c0ffeeu};

  const bool forced = directed(bench);
  random_traffic(bench, rng, 200000);

  long coverage_holes = 0;
  for (int k = 0; k < kCounterCount; ++k) {
    if (bench.saturated_events(k) == 0 || bench.clear_with_event(k) == 0) {
      std::fprintf(stderr, "COVERAGE counter %d: %ld events at saturation, %ld clears with an event\n",
                   k, bench.saturated_events(k), bench.clear_with_event(k));
      ++coverage_holes;
    }
  }
  Verdict verdict;
  verdict.require(forced, "saturation could not be forced");
  verdict.require(bench.errors() == 0, "mismatches");
  verdict.require(coverage_holes == 0, "coverage holes");
  verdict.require(!context->gotError(), "simulation error");
  return verdict.finish_line("kg_counters: %ld cycles, %ld mismatches", bench.cycles(),
                             bench.errors());
}
