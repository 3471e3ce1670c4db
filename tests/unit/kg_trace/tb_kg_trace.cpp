// Unit test of kg_trace and its flop array: directed and random stimulus on fixed seeds,
// every output compared each cycle with a model written from the specification
// ("Trace, fault logger and registers", "Unit interfaces", "Reset and idle").
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>

#include "../tb_unit.h"
#include "Vkg_trace.h"
#include "verilated.h"

namespace {

using namespace tb_unit;

// The record's code field, as a word and a shift within it.
constexpr int kCodeWord = kRecCodeLsb / 32;
constexpr int kCodeShift = kRecCodeLsb % 32;
constexpr uint32_t kCodeMask = (1u << kRecCodeW) - 1u;
constexpr int kMaxMismatches = 10;

struct Record {
  uint32_t word[kRecWords];
};

uint32_t record_code(const Record& record) {
  return (record.word[kCodeWord] >> kCodeShift) & kCodeMask;
}

// A refused bring-up request's fault event; every field is zero while it is not valid.
struct FaultEvent {
  bool valid = false;
  uint32_t code = 0;
  uint32_t addr = 0;
  uint32_t we = 0;

  uint64_t bits() const {
    if (!valid) return 0;
    return (1ull << kFevValidBit) | (static_cast<uint64_t>(code & kCodeMask) << kFevCodeLsb) |
           (static_cast<uint64_t>(kOwnerDbg) << kFevOwnerBit) |
           (static_cast<uint64_t>(addr & kFevAddrMask) << kFevAddrLsb) | (we & 0xF);
  }
};

struct TraceInputs {
  bool rst = false;
  bool rec_valid = false;
  Record rec = {{0, 0, 0}};
  FaultEvent fev_b;
  uint8_t fault_mask = kFaultMaskReset;
  bool rearm = false;
  bool freeze = false;
  uint32_t rd_index = 0;
  uint32_t rd_word = 0;
};

// Independent model: the trace as an ordered list, oldest first.
class TraceModel {
 public:
  explicit TraceModel(int depth) : depth_(depth) {}

  bool frozen() const { return frozen_; }
  uint32_t count() const { return static_cast<uint32_t>(entries_.size()); }
  bool full() const { return static_cast<int>(entries_.size()) == depth_; }

  uint32_t read(uint32_t index, uint32_t word) const {
    if (index >= entries_.size() || word >= kRecWords) return 0;
    return entries_[index].word[word];
  }

  // The edge ending the cycle: re-arm; otherwise, if armed, the record (which may freeze)
  // and then a reported fev_b (which freezes); then freeze-now.
  void step(const TraceInputs& in) {
    if (in.rst) {
      entries_.clear();
      frozen_ = false;
      return;
    }
    if (in.rearm) {
      entries_.clear();
      frozen_ = false;
    } else if (!frozen_) {
      if (in.rec_valid) {
        if (full()) entries_.pop_front();
        entries_.push_back(in.rec);
        const uint32_t code = record_code(in.rec);
        if (code != 0 && ((in.fault_mask >> code) & 1)) frozen_ = true;
      }
      if (in.fev_b.valid && ((in.fault_mask >> in.fev_b.code) & 1)) frozen_ = true;
    }
    if (in.freeze) frozen_ = true;
  }

 private:
  int depth_;
  std::deque<Record> entries_;
  bool frozen_ = false;
};

struct Coverage {
  long records = 0;
  long wraps = 0;
  long fault_freezes = 0;
  long masked_faults = 0;
  long ignored_while_frozen = 0;
  long rearm_with_record = 0;
  long freeze_with_record = 0;
  long resets_in_operation = 0;
  long nonzero_reads = 0;
  long fev_freezes = 0;       // reported fev_b alone freezes an armed trace
  long fev_with_record = 0;   // reported fev_b and a record in one cycle
  long fev_masked = 0;        // fev_b whose code is masked, armed trace
  long fev_with_rearm = 0;    // reported fev_b in a re-arm cycle
  long fev_while_frozen = 0;  // fev_b on a frozen trace
};

class Bench {
 public:
  Bench(VerilatedContext* context, int depth, uint32_t seed)
      : top_(new Vkg_trace(context)), model_(depth), depth_(depth), rng_(seed) {}

  ~Bench() { top_->final(); }

  uint32_t random() { return static_cast<uint32_t>(rng_()); }
  bool chance(uint32_t percent) { return random() % 100 < percent; }

  FaultEvent make_fev(uint32_t code) {
    FaultEvent event;
    event.valid = true;
    event.code = code;
    event.addr = random();
    event.we = random() & 0xF;
    return event;
  }

  Record make_record(uint32_t code) {
    Record record;
    for (int word = 0; word < kRecWords; ++word) record.word[word] = random();
    record.word[kCodeWord] &= ~(kCodeMask << kCodeShift);
    record.word[kCodeWord] |= code << kCodeShift;
    return record;
  }

  // One clock cycle: drive, compare (and optionally sweep every read address), edge.
  void cycle(const TraceInputs& in, bool sweep) {
    drive(in);
    top_->clk = 0;
    top_->eval();
    if (checking_) {
      compare(in.rd_index, in.rd_word);
      if (sweep) sweep_reads(in);
    }
    note_coverage(in);
    top_->clk = 1;
    top_->eval();
    model_.step(in);
    if (in.rst) checking_ = true;
    ++cycle_;
  }

  void reset(int cycles) {
    TraceInputs in = idle();
    in.rst = true;
    in.rec_valid = chance(50);
    in.rec = make_record(random() % 6);
    if (chance(50)) in.fev_b = make_fev(2 + random() % 3);
    for (int index = 0; index < cycles; ++index) cycle(in, false);
  }

  TraceInputs idle() {
    TraceInputs in;
    in.fault_mask = mask_;
    in.rd_index = random() % depth_;
    in.rd_word = random() % 4;
    return in;
  }

  void record(uint32_t code, bool sweep) {
    TraceInputs in = idle();
    in.rec_valid = true;
    in.rec = make_record(code);
    cycle(in, sweep);
  }

  void idle_cycles(int cycles, bool sweep) {
    for (int index = 0; index < cycles; ++index) cycle(idle(), sweep);
  }

  // The model against the directed plan: expected is the plan, actual the model's state.
  void expect_state(const char* what, bool frozen, uint32_t count) {
    if (model_.frozen() == frozen && model_.count() == count) return;
    const std::string context = " (directed step '" + std::string(what) + "', model state)";
    mismatches_.check(cycle_, "frozen", frozen, model_.frozen(), context.c_str());
    mismatches_.check(cycle_, "count", count, model_.count(), context.c_str());
  }

  void directed() {
    const uint32_t depth = static_cast<uint32_t>(depth_);
    reset(2);
    idle_cycles(2, true);
    // Partial fill, read back while running.
    for (uint32_t index = 0; index < depth / 2 + 1 && index < depth; ++index) record(0, true);
    expect_state("partial fill", false, depth / 2 + 1 > depth ? depth : depth / 2 + 1);
    // Wrap-around twice and a little more: count stays at the depth, oldest first.
    for (uint32_t index = 0; index < 2 * depth + 3; ++index) record(0, depth <= 4 || index % 5 == 0);
    expect_state("wrap-around", false, depth);
    idle_cycles(1, true);
    // Masked fault codes never freeze; a code of zero never freezes, even with mask bit 0.
    for (uint32_t code = 1; code <= kFaultTimeout; ++code) {
      mask_ = static_cast<uint8_t>(kFaultMaskReset & ~(1u << code));
      record(code, true);
    }
    mask_ = 0xFF;
    record(0, true);
    mask_ = 0;
    for (uint32_t code = 1; code <= kFaultTimeout; ++code) record(code, false);
    expect_state("masked codes", false, depth);
    // First enabled fault freezes with the faulting record as newest entry.
    mask_ = kFaultMaskReset;
    record(0, false);
    record(2, true);
    expect_state("freeze on fault", true, depth);
    for (int index = 0; index < 5; ++index) record(index % 2 ? 3 : 0, index == 4);
    idle_cycles(1, true);
    // Re-arm: the record of the re-arm cycle is discarded with the old content.
    TraceInputs rearm = idle();
    rearm.rearm = true;
    rearm.rec_valid = true;
    rearm.rec = make_record(0);
    cycle(rearm, true);
    expect_state("re-arm", false, 0);
    idle_cycles(1, true);
    // Re-arm on a faulting record: discarded, stays armed.
    rearm.rec = make_record(1);
    cycle(rearm, true);
    expect_state("re-arm on fault record", false, 0);
    for (int index = 0; index < 3; ++index) record(0, true);
    // Freeze by hand: the record of that cycle is kept as the newest entry.
    TraceInputs freeze = idle();
    freeze.freeze = true;
    freeze.rec_valid = true;
    freeze.rec = make_record(0);
    cycle(freeze, true);
    expect_state("freeze by hand", true, depth < 4 ? depth : 4);
    record(4, true);
    // Re-arm and freeze in one write: emptied, then frozen.
    TraceInputs both = idle();
    both.rearm = true;
    both.freeze = true;
    both.rec_valid = true;
    both.rec = make_record(0);
    cycle(both, true);
    expect_state("re-arm and freeze", true, 0);
    record(0, true);
    cycle(rearm, true);
    // Freeze by hand in the cycle of an enabled fault record: record kept once.
    record(0, false);
    freeze.rec = make_record(5);
    cycle(freeze, true);
    expect_state("freeze with fault record", true, depth < 2 ? depth : 2);
    rearm.rec_valid = false;
    cycle(rearm, true);
    // Fill completely, then fault on a full trace: oldest overwritten, fault newest.
    for (uint32_t index = 0; index < depth; ++index) record(0, false);
    record(3, true);
    expect_state("fault when full", true, depth);
    cycle(rearm, true);
    // A reported refused bring-up request (fev_b) freezes an armed trace without an entry.
    for (int index = 0; index < 3; ++index) record(0, false);
    TraceInputs refused = idle();
    refused.fev_b = make_fev(3);
    cycle(refused, true);
    expect_state("fev_b alone", true, depth < 3 ? depth : 3);
    // While frozen, neither fev_b nor records change anything.
    refused.fev_b = make_fev(2);
    refused.rec_valid = true;
    refused.rec = make_record(0);
    cycle(refused, true);
    expect_state("fev_b while frozen", true, depth < 3 ? depth : 3);
    // A re-arm in the cycle of fev_b: emptied and armed.
    refused.rearm = true;
    refused.fev_b = make_fev(4);
    cycle(refused, true);
    expect_state("fev_b with re-arm", false, 0);
    refused.rearm = false;
    // Masked code: no freeze, the record of that cycle is written.
    mask_ = static_cast<uint8_t>(kFaultMaskReset & ~(1u << 2));
    refused = idle();
    refused.fev_b = make_fev(2);
    refused.rec_valid = true;
    refused.rec = make_record(0);
    cycle(refused, true);
    refused.rec_valid = false;
    cycle(refused, true);
    expect_state("fev_b masked", false, 1);
    // Reported with a record in the same cycle: the record is written, then the freeze; a
    // record whose own code is masked is still written as the newest entry.
    mask_ = static_cast<uint8_t>(kFaultMaskReset & ~(1u << 2));
    refused = idle();
    refused.fev_b = make_fev(4);
    refused.rec_valid = true;
    refused.rec = make_record(2);
    cycle(refused, true);
    expect_state("fev_b with a record", true, depth < 2 ? depth : 2);
    mask_ = kFaultMaskReset;
    cycle(rearm, true);
    // On a full trace with a record: the oldest entry goes, the record is newest, frozen.
    for (uint32_t index = 0; index < depth; ++index) record(0, false);
    refused = idle();
    refused.fev_b = make_fev(2);
    refused.rec_valid = true;
    refused.rec = make_record(0);
    cycle(refused, true);
    expect_state("fev_b with a record when full", true, depth);
    cycle(rearm, true);
    // Reset in the middle of operation, with traffic, freeze and re-arm in the reset cycle.
    for (int index = 0; index < 3; ++index) record(0, false);
    TraceInputs reset_in = idle();
    reset_in.rst = true;
    reset_in.rec_valid = true;
    reset_in.rec = make_record(2);
    reset_in.fev_b = make_fev(3);
    reset_in.freeze = true;
    cycle(reset_in, true);
    expect_state("reset in operation", false, 0);
    idle_cycles(1, true);
  }

  void random_phase(long cycles) {
    for (long index = 0; index < cycles && mismatches_.count() < kMaxMismatches; ++index) {
      if (index % 97 == 0) mask_ = static_cast<uint8_t>(random());
      TraceInputs in = idle();
      in.rec_valid = chance(60);
      in.rec = make_record(chance(85) ? 0 : 1 + random() % kFaultTimeout);
      if (chance(4)) in.fev_b = make_fev(1 + random() % kFaultTimeout);
      in.rearm = chance(model_.frozen() ? 8 : 2);
      in.freeze = chance(1);
      in.rst = chance(1) && chance(40);
      cycle(in, index % 8 == 0);
    }
  }

  int finish() {
    std::printf("kg_trace depth %d: %ld cycles, %ld records, %ld wraps, %ld fault freezes, %ld masked faults, "
                "%ld records ignored while frozen, %ld re-arm with record, %ld freeze with record, "
                "%ld resets in operation, %ld non-zero reads checked; fev_b: %ld freezes alone, %ld with a record, "
                "%ld masked, %ld with re-arm, %ld while frozen\n",
                depth_, cycle_, coverage_.records, coverage_.wraps, coverage_.fault_freezes, coverage_.masked_faults,
                coverage_.ignored_while_frozen, coverage_.rearm_with_record, coverage_.freeze_with_record,
                coverage_.resets_in_operation, coverage_.nonzero_reads, coverage_.fev_freezes,
                coverage_.fev_with_record, coverage_.fev_masked, coverage_.fev_with_rearm, coverage_.fev_while_frozen);
    const long required[] = {coverage_.wraps,
                             coverage_.fault_freezes,
                             coverage_.masked_faults,
                             coverage_.ignored_while_frozen,
                             coverage_.rearm_with_record,
                             coverage_.freeze_with_record,
                             coverage_.resets_in_operation,
                             coverage_.nonzero_reads,
                             coverage_.fev_freezes,
                             coverage_.fev_with_record,
                             coverage_.fev_masked,
                             coverage_.fev_with_rearm,
                             coverage_.fev_while_frozen};
    Verdict verdict;
    for (long hits : required) verdict.require(hits != 0, "a required case was never exercised");
    verdict.require(mismatches_.count() == 0, std::to_string(mismatches_.count()) + " mismatches");
    return verdict.finish();
  }

 private:
  void drive(const TraceInputs& in) {
    top_->rst = in.rst;
    top_->rec_valid = in.rec_valid;
    top_->fev_b = in.fev_b.bits();
    for (int word = 0; word < kRecWords; ++word) top_->rec_data[word] = in.rec.word[word];
    top_->fault_mask = in.fault_mask;
    top_->rearm = in.rearm;
    top_->freeze = in.freeze;
    top_->rd_index = in.rd_index;
    top_->rd_word = in.rd_word;
  }

  void check(const char* signal, uint64_t expected, uint64_t actual, uint32_t index, uint32_t word) {
    if (expected == actual) return;
    char context[48];
    std::snprintf(context, sizeof context, " (rd_index %u, rd_word %u)", index, word);
    mismatches_.report(cycle_, signal, expected, actual, context);
  }

  void compare(uint32_t index, uint32_t word) {
    check("frozen", model_.frozen(), top_->frozen, index, word);
    check("count", model_.count(), top_->count, index, word);
    const uint32_t expected = model_.read(index, word);
    check("rd_data", expected, top_->rd_data, index, word);
    if (expected != 0) ++coverage_.nonzero_reads;
  }

  void sweep_reads(const TraceInputs& in) {
    for (uint32_t index = 0; index < static_cast<uint32_t>(depth_); ++index) {
      for (uint32_t word = 0; word < 4; ++word) {
        top_->rd_index = index;
        top_->rd_word = word;
        top_->eval();
        compare(index, word);
      }
    }
    top_->rd_index = in.rd_index;
    top_->rd_word = in.rd_word;
    top_->eval();
  }

  void note_coverage(const TraceInputs& in) {
    if (!checking_ || in.rst) {
      if (in.rst && checking_ && (model_.count() != 0 || model_.frozen())) ++coverage_.resets_in_operation;
      return;
    }
    const uint32_t code = record_code(in.rec);
    const bool enabled = code != 0 && ((in.fault_mask >> code) & 1);
    if (in.rec_valid && in.rearm) ++coverage_.rearm_with_record;
    if (in.rec_valid && !in.rearm && !model_.frozen()) {
      ++coverage_.records;
      if (model_.full()) ++coverage_.wraps;
      if (enabled) ++coverage_.fault_freezes;
      if (code != 0 && !enabled) ++coverage_.masked_faults;
      if (in.freeze) ++coverage_.freeze_with_record;
    }
    if (in.rec_valid && !in.rearm && model_.frozen()) ++coverage_.ignored_while_frozen;
    if (in.fev_b.valid) {
      const bool fev_enabled = (in.fault_mask >> in.fev_b.code) & 1;
      const bool record_freezes = in.rec_valid && enabled;
      if (in.rearm) {
        if (fev_enabled) ++coverage_.fev_with_rearm;
      } else if (model_.frozen()) {
        ++coverage_.fev_while_frozen;
      } else if (!fev_enabled) {
        ++coverage_.fev_masked;
      } else if (in.rec_valid && !record_freezes) {
        ++coverage_.fev_with_record;
      } else if (!in.rec_valid && !in.freeze) {
        ++coverage_.fev_freezes;
      }
    }
  }

  std::unique_ptr<Vkg_trace> top_;
  TraceModel model_;
  int depth_;
  std::mt19937 rng_;
  uint8_t mask_ = kFaultMaskReset;
  bool checking_ = false;
  long cycle_ = 0;
  MismatchLog mismatches_{"cycle", kMaxMismatches};
  Coverage coverage_;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  int depth = 32;
  uint32_t seed = 1;
  for (int arg = 1; arg + 1 < argc; ++arg) {
    if (std::strcmp(argv[arg], "--depth") == 0) depth = std::atoi(argv[arg + 1]);
    if (std::strcmp(argv[arg], "--seed") == 0) seed = static_cast<uint32_t>(std::strtoul(argv[arg + 1], nullptr, 0));
  }
  Bench bench(context.get(), depth, seed);
  bench.directed();
  bench.random_phase(30000);
  return bench.finish();
}
