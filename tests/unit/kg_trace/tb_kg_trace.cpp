// Unit test of kg_trace and its flop array: directed and random stimulus on fixed seeds, the
// capture filter's modes, the post-trigger count (0, 1, TRACE_DEPTH-1 and between), triggers
// by records, watch hits (fev_w) and refused requests (fev_b), freeze-now and re-arm in the
// post-trigger state, every output compared each cycle with a model written from the
// specification ("Trace, fault logger and registers", "Unit interfaces", "Reset and idle").
#include <algorithm>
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
uint32_t record_we(const Record& record) { return record_field(record.word, kRecWeLsb, 4); }
uint32_t record_owner(const Record& record) { return record_field(record.word, kRecOwnerBit, 1); }

// The capture filter (TRACE_CFG [2:0]): whether a record is kept.
bool passes(const Record& record, uint32_t filter) {
  switch (filter & 3u) {
    case kFilterWrites:
      return record_we(record) != 0;
    case kFilterFaults:
      return record_code(record) != kFaultNone;
    case kFilterOwner:
      return record_owner(record) == ((filter >> 2) & 1u);
    default:
      return true;
  }
}

// A fault event (a refused bring-up request's fev_b, or a watch hit's fev_w); every field is
// zero while it is not valid.
struct FaultEvent {
  bool valid = false;
  uint32_t code = 0;
  uint32_t addr = 0;
  uint32_t we = 0;
  uint32_t owner = kOwnerDbg;

  uint64_t bits() const {
    if (!valid) return 0;
    return (1ull << kFevValidBit) | (static_cast<uint64_t>(code & kCodeMask) << kFevCodeLsb) |
           (static_cast<uint64_t>(owner & 1u) << kFevOwnerBit) |
           (static_cast<uint64_t>(addr & kFevAddrMask) << kFevAddrLsb) | (we & 0xF);
  }
};

struct TraceInputs {
  bool rst = false;
  bool rec_valid = false;
  Record rec = {{0, 0, 0}};
  FaultEvent fev_b;
  FaultEvent fev_w;
  uint8_t fault_mask = kFaultMaskReset;
  uint32_t filter = 0;
  uint32_t post_count = 0;
  bool rearm = false;
  bool freeze = false;
  uint32_t rd_index = 0;
  uint32_t rd_word = 0;
};

// Independent model: the trace as an ordered list of kept entries, oldest first, and its
// three states.
class TraceModel {
 public:
  explicit TraceModel(int depth) : depth_(depth) {}

  bool frozen() const { return state_ == State::kFrozen; }
  bool triggered() const { return state_ == State::kPost; }
  bool armed() const { return state_ == State::kArmed; }
  uint32_t post_left() const { return post_left_; }
  uint32_t count() const { return static_cast<uint32_t>(entries_.size()); }
  bool full() const { return static_cast<int>(entries_.size()) == depth_; }

  uint32_t read(uint32_t index, uint32_t word) const {
    if (index >= entries_.size() || word >= kRecWords) return 0;
    return entries_[index].word[word];
  }

  static bool reported(const FaultEvent& event, uint8_t mask) {
    return event.valid && event.code != 0 && ((mask >> event.code) & 1u) != 0;
  }
  static bool record_triggers(const TraceInputs& in) {
    const uint32_t code = record_code(in.rec);
    return in.rec_valid && code != 0 && ((in.fault_mask >> code) & 1u) != 0;
  }
  static bool trigger(const TraceInputs& in) {
    return record_triggers(in) || reported(in.fev_w, in.fault_mask) ||
           reported(in.fev_b, in.fault_mask);
  }

  // The edge ending the cycle, in the specification's order: re-arm; otherwise the armed
  // state (the record, then the trigger) or the post-trigger state; then freeze-now.
  void step(const TraceInputs& in) {
    if (in.rst) {
      entries_.clear();
      state_ = State::kArmed;
      post_left_ = 0;
      return;
    }
    if (in.rearm) {
      entries_.clear();
      state_ = State::kArmed;
    } else if (state_ == State::kArmed) {
      if (in.rec_valid) land(in, passes(in.rec, in.filter) || record_triggers(in));
      if (trigger(in)) {
        if (in.post_count == 0) {
          state_ = State::kFrozen;
        } else {
          state_ = State::kPost;
          post_left_ = in.post_count;
        }
      }
    } else if (state_ == State::kPost) {
      if (in.rec_valid) {
        const bool kept = passes(in.rec, in.filter);
        land(in, kept);
        if (kept && --post_left_ == 0) state_ = State::kFrozen;
      }
    }
    if (in.freeze) state_ = State::kFrozen;
  }

 private:
  enum class State { kArmed, kPost, kFrozen };

  // A kept record becomes the newest entry, the oldest discarded when the trace holds
  // TRACE_DEPTH entries, in every filter mode; a dropped record leaves the trace as it is.
  void land(const TraceInputs& in, bool kept) {
    if (!kept) return;
    if (full()) entries_.pop_front();
    entries_.push_back(in.rec);
  }

  int depth_;
  std::deque<Record> entries_;
  State state_ = State::kArmed;
  uint32_t post_left_ = 0;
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
  long filter_drops = 0;       // a record dropped by the filter, armed or post-trigger
  long post_records = 0;       // a record kept in the post-trigger state
  long post_freezes = 0;       // the last of the N post-trigger records
  long post_freeze_now = 0;    // freeze-now in the post-trigger state
  long post_rearm = 0;         // re-arm in the post-trigger state
  long post_faults = 0;        // a reported fault in the post-trigger state (no re-trigger)
  long trigger_filtered = 0;   // a triggering record the filter would drop, stored
  long watch_triggers = 0;     // a reported fev_w triggers an armed trace
  long drop_on_full = 0;       // a dropped record on a trace holding TRACE_DEPTH entries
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

  FaultEvent make_watch_event() {
    FaultEvent event = make_fev(kFaultWatch);
    event.owner = random() & 1u;
    return event;
  }

  // A record with the given code, requested enables and owner.
  Record make_record(uint32_t code, uint32_t we, uint32_t owner) {
    Record record = make_record(code);
    record.word[kRecWeLsb / 32] &= ~0xFu;
    record.word[kRecWeLsb / 32] |= we & 0xFu;
    record.word[kRecOwnerBit / 32] &= ~(1u << (kRecOwnerBit % 32));
    record.word[kRecOwnerBit / 32] |= (owner & 1u) << (kRecOwnerBit % 32);
    return record;
  }

  void record_with(const Record& rec, bool sweep) {
    TraceInputs in = idle();
    in.rec_valid = true;
    in.rec = rec;
    cycle(in, sweep);
  }

  // The model's post-trigger state against the directed plan.
  void expect_triggered(const char* what, bool triggered) {
    if (model_.triggered() == triggered) return;
    const std::string context = " (directed step '" + std::string(what) + "', model state)";
    mismatches_.check(cycle_, "triggered", triggered, model_.triggered(), context.c_str());
  }

  // Release 1.1: filter modes, post-trigger count, watch triggers.
  void directed_filter_post() {
    const uint32_t depth = static_cast<uint32_t>(depth_);
    TraceInputs rearm = idle();
    rearm.rearm = true;
    mask_ = static_cast<uint8_t>(kFaultMaskReset | (1u << kFaultWatch));
    cycle(rearm, false);
    // Each mode: two kept and two dropped records.
    filter_ = kFilterWrites;
    record_with(make_record(0, 0xF, 0), true);
    record_with(make_record(0, 0x0, 0), true);
    record_with(make_record(0, 0x3, 1), true);
    record_with(make_record(0, 0x0, 1), true);
    expect_state("filter writes", false, std::min(depth, 2u));
    cycle(rearm, false);
    filter_ = kFilterFaults;
    mask_ = 0;
    record_with(make_record(kFaultAlias, 0x0, 0), true);
    record_with(make_record(0, 0xF, 0), true);
    record_with(make_record(kFaultTimeout, 0x0, 1), true);
    record_with(make_record(0, 0x0, 1), true);
    expect_state("filter faults", false, std::min(depth, 2u));
    cycle(rearm, false);
    for (uint32_t owner = 0; owner < 2; ++owner) {
      filter_ = kFilterOwner | (owner << kTraceCfgOwnerBit);
      record_with(make_record(0, 0xF, owner), true);
      record_with(make_record(0, 0xF, owner ^ 1u), true);
      record_with(make_record(0, 0x0, owner), true);
      expect_state("filter owner", false, std::min(depth, 2u));
      cycle(rearm, false);
    }
    // A filtered trace fills to TRACE_DEPTH like an unfiltered one; a dropped record on a full
    // trace evicts nothing, a kept one the oldest entry.
    filter_ = kFilterWrites;
    for (uint32_t index = 0; index < depth + 2; ++index) {
      record_with(make_record(0, 0xF, 0), true);
      if (index % 3 == 0) record_with(make_record(0, 0x0, 0), true);
    }
    expect_state("filtered fill", false, depth);
    filter_ = kFilterAll;
    cycle(rearm, false);
    for (uint32_t index = 0; index < depth; ++index) record_with(make_record(0, 0xF, 0), false);
    filter_ = kFilterWrites;
    record_with(make_record(0, 0x0, 0), true);
    expect_state("dropped record on a full trace", false, depth);
    filter_ = kFilterAll;
    cycle(rearm, false);
    for (uint32_t index = 0; index < depth; ++index) record_with(make_record(0, 0xF, 0), false);
    filter_ = kFilterOwner;
    record_with(make_record(0, 0xF, 0), true);
    expect_state("kept record on a full trace", false, depth);
    // A trigger the filter would drop is stored; N = 0 freezes at once.
    mask_ = static_cast<uint8_t>(kFaultMaskReset | (1u << kFaultWatch));
    filter_ = kFilterOwner | (1u << kTraceCfgOwnerBit);
    cycle(rearm, false);
    record_with(make_record(0, 0xF, 1), false);
    record_with(make_record(kFaultIllegalBe, 0x6, 0), true);
    expect_state("trigger the filter would drop", true, std::min(depth, 2u));
    // Post-trigger counts 1, TRACE_DEPTH-1 and between, under a filter.
    const uint32_t counts[] = {1u, depth - 1, depth / 2};
    for (uint32_t n : counts) {
      if (n == 0) continue;
      post_ = n;
      filter_ = kFilterWrites;
      cycle(rearm, false);
      for (int index = 0; index < 3; ++index) record_with(make_record(0, 0xF, 0), false);
      record_with(make_record(kFaultProtected, 0x1, 0), true);
      expect_triggered("post-trigger entered", true);
      post_ = 0;  // a later TRACE_CFG write does not change the phase in progress
      for (uint32_t index = 0; index < n; ++index) {
        record_with(make_record(0, 0x0, 0), false);  // dropped, not counted
        if (index == 0) {
          TraceInputs fault = idle();
          fault.fev_b = make_fev(kFaultAlias);
          cycle(fault, false);  // a fault in the post-trigger state does not re-trigger
        }
        record_with(make_record(0, 0xC, 1), index + 1 == n);
      }
      expect_state("post-trigger frozen at N", true, std::min(depth, 3u + 1u + n));
    }
    // A watch hit (fev_w) triggers, with its mask bit; N = 1 then one more kept record.
    post_ = 1;
    filter_ = kFilterAll;
    cycle(rearm, false);
    record_with(make_record(0, 0xF, 0), false);
    TraceInputs watch = idle();
    watch.fev_w = make_watch_event();
    watch.rec_valid = true;
    watch.rec = make_record(0, 0x0, 1);
    cycle(watch, true);
    expect_triggered("watch trigger", true);
    record_with(make_record(0, 0x0, 0), true);
    expect_state("watch trigger, N 1", true, std::min(depth, 3u));
    // A masked watch hit does not trigger.
    mask_ = kFaultMaskReset;
    cycle(rearm, false);
    watch.rec_valid = false;
    cycle(watch, true);
    expect_state("masked watch hit", false, 0);
    // Freeze-now and re-arm in the post-trigger state.
    mask_ = static_cast<uint8_t>(kFaultMaskReset | (1u << kFaultWatch));
    post_ = depth - 1;
    TraceInputs refused = idle();
    refused.fev_b = make_fev(kFaultProtected);
    cycle(refused, false);
    expect_triggered("post-trigger by fev_b", true);
    TraceInputs freeze = idle();
    freeze.freeze = true;
    freeze.rec_valid = true;
    freeze.rec = make_record(0, 0xF, 0);
    cycle(freeze, true);
    expect_state("freeze-now in post-trigger", true, 1);
    cycle(rearm, false);
    cycle(refused, false);
    rearm.rec_valid = true;
    rearm.rec = make_record(kFaultAlias, 0, 0);
    cycle(rearm, true);
    expect_state("re-arm in post-trigger", false, 0);
    rearm.rec_valid = false;
    // Reset in the post-trigger state.
    cycle(refused, false);
    reset(1);
    expect_state("reset in post-trigger", false, 0);
    post_ = 0;
    filter_ = kFilterAll;
    mask_ = kFaultMaskReset;
    cycle(rearm, false);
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
    in.filter = filter_;
    in.post_count = post_;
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
      if (index % 211 == 0) filter_ = random() & 7u;
      if (index % 157 == 0) {
        const uint32_t pick = random() % 4;
        post_ = pick == 0 ? 0 : pick == 1 ? depth_ - 1 : random() % depth_;
      }
      TraceInputs in = idle();
      in.rec_valid = chance(60);
      in.rec = make_record(chance(85) ? 0 : 1 + random() % kFaultTimeout);
      if (chance(4)) in.fev_b = make_fev(1 + random() % kFaultTimeout);
      if (chance(3)) in.fev_w = make_watch_event();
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
    std::printf("  filter drops %ld (%ld on a full trace), triggers the filter would drop %ld, watch triggers %ld; "
                "post-trigger: %ld records, %ld freezes at N, %ld freeze-now, %ld re-arm, %ld faults\n",
                coverage_.filter_drops, coverage_.drop_on_full, coverage_.trigger_filtered,
                coverage_.watch_triggers, coverage_.post_records, coverage_.post_freezes,
                coverage_.post_freeze_now, coverage_.post_rearm, coverage_.post_faults);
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
                             coverage_.fev_while_frozen,
                             coverage_.filter_drops,
                             coverage_.drop_on_full,
                             coverage_.trigger_filtered,
                             coverage_.watch_triggers,
                             coverage_.post_records,
                             coverage_.post_freezes,
                             coverage_.post_freeze_now,
                             coverage_.post_rearm,
                             coverage_.post_faults};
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
    top_->fev_w = in.fev_w.bits();
    top_->filter = in.filter;
    top_->post_count = in.post_count;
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
    check("triggered", model_.triggered(), top_->triggered, index, word);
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
    if (!in.rearm && !model_.frozen() && in.rec_valid) {
      const bool pass = passes(in.rec, in.filter);
      if (!pass && !(model_.armed() && TraceModel::record_triggers(in))) {
        ++coverage_.filter_drops;
        if (model_.full()) ++coverage_.drop_on_full;
      }
      if (model_.armed() && !pass && TraceModel::record_triggers(in)) ++coverage_.trigger_filtered;
      if (model_.triggered() && pass) {
        ++coverage_.post_records;
        if (model_.post_left() == 1) ++coverage_.post_freezes;
      }
    }
    if (model_.triggered()) {
      if (in.freeze && !in.rearm) ++coverage_.post_freeze_now;
      if (in.rearm) ++coverage_.post_rearm;
      if (!in.rearm && TraceModel::trigger(in)) ++coverage_.post_faults;
    }
    if (model_.armed() && !in.rearm && TraceModel::reported(in.fev_w, in.fault_mask)) {
      ++coverage_.watch_triggers;
    }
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
  uint32_t filter_ = 0;
  uint32_t post_ = 0;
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
  bench.directed_filter_post();
  bench.random_phase(60000);
  return bench.finish();
}
