// Unit test of kg_regs (register window and fault logger): directed and random accesses and
// fault events on fixed seeds, release 1.1's registers included (windows with their lock,
// watchpoints, WATCH_STATUS, trace configuration, timeout limit and counter strobes, the
// WATCH event fev_w first in record order), every output compared each cycle with a model
// written from the specification ("Trace, fault logger and registers", "Unit interfaces",
// "Reset and idle").
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "../tb_unit.h"
#include "Vkg_regs.h"
#include "verilated.h"

namespace {

using namespace tb_unit;

constexpr uint32_t kWaitMask = (1u << kRecWaitW) - 1u;

constexpr int kMaxMismatches = 10;

struct Params {
  uint32_t addr_w = 30;
  uint32_t ram_bytes_log2 = 13;
  uint32_t timeout = 256;
  uint32_t trace_depth = 32;
  uint32_t protect_top = 0;

  uint32_t bound_w() const { return ram_bytes_log2 - 1; }
  uint32_t bound_mask() const { return (1u << bound_w()) - 1u; }
  uint32_t addr_mask() const { return addr_w >= 32 ? 0xFFFFFFFFu : (1u << addr_w) - 1u; }
  uint32_t index_w() const {
    uint32_t width = 0;
    while ((1u << width) < trace_depth) ++width;
    return width;
  }
};

struct FaultEvent {
  bool valid = false;
  uint32_t code = 0;
  uint32_t owner = 0;
  uint32_t addr = 0;
  uint32_t we = 0;

  uint64_t pack() const {
    return (static_cast<uint64_t>(valid) << kFevValidBit) | (static_cast<uint64_t>(code & 0x7) << kFevCodeLsb) |
           (static_cast<uint64_t>(owner & 1) << kFevOwnerBit) |
           ((static_cast<uint64_t>(addr) & kFevAddrMask) << kFevAddrLsb) | (we & 0xF);
  }
};

struct RegInputs {
  bool rst = false;
  bool reg_valid = false;
  bool reg_write = false;
  uint32_t reg_offset = 0;
  uint32_t reg_wdata = 0;
  FaultEvent fev_a;
  FaultEvent fev_w;
  FaultEvent fev_b;
  uint32_t watch_hit = 0;
  bool trace_triggered = false;
  uint32_t timeout_limit = 0;
  uint32_t event_count[kCounterCount] = {};
  bool rec_valid = false;
  uint32_t rec_wait = 0;
  bool protect_armed = false;
  uint32_t cycle_count = 0;
  bool trace_frozen = false;
  uint32_t trace_count = 0;
};

// Stand-in for kg_trace's read port: fixed content, zero for word 3 and beyond the count.
struct TraceContent {
  std::vector<uint32_t> words;
  uint32_t read(uint32_t index, uint32_t word, uint32_t count) const {
    if (index >= count || word >= kRecWords) return 0;
    return words[index * kRecWords + word];
  }
};

class RegsModel {
 public:
  explicit RegsModel(const Params& params) : params_(params) {}

  bool mapped(uint32_t offset) const {
    if (offset <= kRegLastMapped) return true;
    return offset >= kRegTraceBase && (offset - kRegTraceBase) / kRegTraceStride < params_.trace_depth;
  }
  bool trace_offset(uint32_t offset) const { return offset >= kRegTraceBase && mapped(offset); }
  uint32_t trace_index(uint32_t offset) const { return (offset - kRegTraceBase) / kRegTraceStride; }
  uint32_t trace_word(uint32_t offset) const { return (offset - kRegTraceBase) % kRegTraceStride; }

  uint32_t read(const RegInputs& in, const TraceContent& trace) const {
    switch (in.reg_offset) {
      case kRegId:
        return kIdValue;
      case kRegConfig0:
        return (params_.addr_w & 0xFF) | ((params_.ram_bytes_log2 & 0xFF) << kConfig0RamBytesLsb) |
               (params_.trace_depth << kConfig0TraceDepthLsb);
      case kRegConfig1:
        return params_.timeout;
      case kRegProtect:
        return (params_.protect_top & kProtectTopMask) | (static_cast<uint32_t>(in.protect_armed) << kProtectArmedBit);
      case kRegFaultStatus:
        return (fault_ ? kFaultStatusFault : 0) | sticky_;
      case kRegFaultInfo:
        return fault_ ? (first_code_ | (first_owner_ << kFaultInfoOwnerBit) | (first_we_ << kFaultInfoWeLsb)) : 0;
      case kRegFaultAddr:
        return fault_ ? first_addr_ : 0;
      case kRegFaultTime:
        return fault_ ? first_time_ : 0;
      case kRegFaultCount:
        return count_;
      case kRegMaxWait:
        return max_wait_;
      case kRegFaultMask:
        return mask_;
      case kRegTraceCtrl:
        return (in.trace_frozen ? 1u : 0u) | (in.trace_triggered ? 1u << kTraceCtrlTriggeredBit : 0u) |
               (in.trace_count << kTraceCtrlCountLsb);
      case kRegCycle:
        return in.cycle_count;
      case kRegConfig2:
        return kConfig2Value;
      case kRegTimeoutLimit:
        return in.timeout_limit & 0x1FFu;
      case kRegTraceCfg:
        return trace_cfg_;
      case kRegWatchStatus:
        return watch_status_;
      default:
        if (in.reg_offset >= kRegWin0Ctrl && in.reg_offset < kRegWatch0Ctrl) {
          const uint32_t rel = in.reg_offset - kRegWin0Ctrl;
          return win_[rel / kRegWinStride][rel % kRegWinStride];
        }
        if (in.reg_offset >= kRegWatch0Ctrl && in.reg_offset < kRegWatchStatus) {
          const uint32_t rel = in.reg_offset - kRegWatch0Ctrl;
          return watch_[rel / kRegWatchStride][rel % kRegWatchStride];
        }
        if (in.reg_offset >= kRegCnt0 && in.reg_offset <= kRegLastMapped) {
          return in.event_count[in.reg_offset - kRegCnt0];
        }
        return trace.read(trace_index(in.reg_offset), trace_word(in.reg_offset), in.trace_count);
    }
  }

  bool fault() const { return fault_; }
  uint32_t fault_code() const { return fault_ ? first_code_ : 0; }
  uint32_t fault_mask() const { return mask_; }
  bool rearm(const RegInputs& in) const { return control_write(in) && (in.reg_wdata & kTraceCtrlRearm); }
  bool freeze(const RegInputs& in) const { return control_write(in) && (in.reg_wdata & kTraceCtrlFreeze); }
  bool timeout_wr(const RegInputs& in) const { return write_to(in, kRegTimeoutLimit); }
  uint32_t event_clear(const RegInputs& in) const {
    uint32_t clear = 0;
    for (int k = 0; k < kCounterCount; ++k) {
      if (write_to(in, kRegCnt0 + k)) clear |= 1u << k;
    }
    return clear;
  }
  uint32_t trace_filter() const { return trace_cfg_ & 7u; }
  uint32_t trace_post() const { return (trace_cfg_ >> kTraceCfgPostLsb) & ((1u << params_.index_w()) - 1u); }
  uint32_t win_enable() const {
    return (win_[0][0] & kWinCtrlEnable) | ((win_[1][0] & kWinCtrlEnable) << 1);
  }
  uint64_t win_bus(int field) const {
    const uint32_t values[2] = {win_[0][field], win_[1][field]};
    return Windows::pack(values, static_cast<int>(params_.bound_w()));
  }
  uint32_t watch_ctrl() const { return watch_[0][0] | (watch_[1][0] << 5); }
  uint64_t watch_bus(int field, uint32_t width) const {
    return uint64_t{watch_[0][field]} | (uint64_t{watch_[1][field]} << width);
  }

  // Returns the number of reported events at this edge.
  int step(const RegInputs& in) {
    if (in.rst) {
      fault_ = false;
      first_code_ = 0;
      sticky_ = 0;
      count_ = 0;
      max_wait_ = 0;
      mask_ = kFaultMaskReset;
      trace_cfg_ = 0;
      watch_status_ = 0;
      for (auto& window : win_) window[0] = window[1] = window[2] = 0;
      for (auto& point : watch_) point[0] = point[1] = point[2] = point[3] = point[4] = 0;
      return 0;
    }
    const uint32_t mask_before = mask_;
    if (in.reg_valid && in.reg_write) {
      switch (in.reg_offset) {
        case kRegFaultStatus:
          if (in.reg_wdata & kFaultStatusFault) fault_ = false;
          sticky_ &= ~(in.reg_wdata & kFaultStatusSticky);
          break;
        case kRegFaultCount:
          count_ = 0;
          break;
        case kRegMaxWait:
          max_wait_ = 0;
          break;
        case kRegFaultMask:
          mask_ = in.reg_wdata & kFaultMaskBits;
          break;
        case kRegTraceCfg:
          trace_cfg_ = in.reg_wdata & (7u | (((1u << params_.index_w()) - 1u) << kTraceCfgPostLsb));
          break;
        case kRegWatchStatus:
          watch_status_ &= ~(in.reg_wdata & 3u);
          break;
        default:
          write_window_or_watch(in.reg_offset, in.reg_wdata);
          break;
      }
    }
    // WATCH_STATUS sets on every hit, whatever the mask; a hit wins over a clear.
    watch_status_ |= in.watch_hit & 3u;
    int reported = 0;
    for (const FaultEvent* event : {&in.fev_w, &in.fev_a, &in.fev_b}) {
      if (!event->valid || !((mask_before >> event->code) & 1)) continue;
      ++reported;
      if (!fault_) {
        fault_ = true;
        first_code_ = event->code;
        first_owner_ = event->owner;
        first_addr_ = event->addr;
        first_we_ = event->we;
        first_time_ = in.cycle_count;
      }
      sticky_ |= 1u << event->code;
      if (count_ < kFaultCountMax) ++count_;
    }
    if (in.rec_valid && (in.rec_wait & kWaitMask) > max_wait_) max_wait_ = in.rec_wait & kWaitMask;
    return reported;
  }

  uint32_t count() const { return count_; }

 private:
  bool control_write(const RegInputs& in) const {
    return in.reg_valid && in.reg_write && in.reg_offset == kRegTraceCtrl;
  }
  bool write_to(const RegInputs& in, uint32_t offset) const {
    return in.reg_valid && in.reg_write && in.reg_offset == offset;
  }

  // Window registers (read-only once their window's lock is set; the locking write itself is
  // performed in full) and watch registers, each at its field width.
  void write_window_or_watch(uint32_t offset, uint32_t wdata) {
    if (offset >= kRegWin0Ctrl && offset < kRegWatch0Ctrl) {
      const uint32_t rel = offset - kRegWin0Ctrl;
      auto& window = win_[rel / kRegWinStride];
      if (window[0] & kWinCtrlLock) return;
      const uint32_t field = rel % kRegWinStride;
      window[field] = field == 0 ? (wdata & (kWinCtrlEnable | kWinCtrlLock)) : (wdata & params_.bound_mask());
      return;
    }
    if (offset >= kRegWatch0Ctrl && offset < kRegWatchStatus) {
      const uint32_t rel = offset - kRegWatch0Ctrl;
      const uint32_t field = rel % kRegWatchStride;
      const uint32_t masks[5] = {kWatchCtrlBits, params_.addr_mask(), params_.addr_mask(), 0xFFFFFFFFu,
                                 0xFFFFFFFFu};
      watch_[rel / kRegWatchStride][field] = wdata & masks[field];
    }
  }

  Params params_;
  bool fault_ = false;
  uint32_t first_code_ = 0;
  uint32_t first_owner_ = 0;
  uint32_t first_addr_ = 0;
  uint32_t first_we_ = 0;
  uint32_t first_time_ = 0;
  uint32_t sticky_ = 0;
  uint32_t count_ = 0;
  uint32_t max_wait_ = 0;
  uint32_t mask_ = kFaultMaskReset;
  uint32_t trace_cfg_ = 0;
  uint32_t watch_status_ = 0;
  uint32_t win_[2][3] = {};    // CTRL, BASE, LIMIT
  uint32_t watch_[2][5] = {};  // CTRL, ADDR, AMASK, DATA, DMASK
};

struct Coverage {
  long mapped_reads = 0;
  long decode_errors = 0;
  long writes = 0;
  long read_only_writes = 0;
  long trace_reads = 0;
  long two_events = 0;
  long set_over_clear = 0;
  long saturated = 0;
  long resets_in_operation = 0;
  long locked_writes = 0;
  long three_events = 0;
  long watch_set_over_clear = 0;
};

class Bench {
 public:
  Bench(VerilatedContext* context, const Params& params, uint32_t seed)
      : top_(new Vkg_regs(context)), params_(params), model_(params), rng_(seed) {
    trace_.words.resize(params_.trace_depth * kRecWords);
    refill_trace();
    cycle_count_ = random();
  }

  ~Bench() { top_->final(); }

  uint32_t random() { return static_cast<uint32_t>(rng_()); }
  bool chance(uint32_t percent) { return random() % 100 < percent; }

  void refill_trace() {
    for (uint32_t& word : trace_.words) word = random() | 1;
  }

  RegInputs base() {
    RegInputs in;
    in.protect_armed = protect_armed_;
    in.cycle_count = cycle_count_;
    in.trace_frozen = trace_frozen_;
    in.trace_count = trace_count_;
    in.trace_triggered = trace_triggered_;
    in.timeout_limit = timeout_limit_;
    for (int k = 0; k < kCounterCount; ++k) in.event_count[k] = event_count_[k];
    // Idle access fields carry junk: only reg_valid makes an access.
    in.reg_write = chance(50);
    in.reg_offset = random() & 0xFF;
    in.reg_wdata = random();
    return in;
  }

  FaultEvent event(uint32_t code) {
    FaultEvent fault_event;
    fault_event.valid = true;
    fault_event.code = code;
    fault_event.owner = random() & 1;
    fault_event.addr = random() & kFevAddrMask;
    fault_event.we = random() & 0xF;
    return fault_event;
  }

  // One clock cycle: drive, settle the trace read port, compare, edge.
  void cycle(RegInputs in) {
    if (in.rst) in.reg_valid = false;
    drive(in);
    top_->trace_rd_data = 0;
    top_->clk = 0;
    top_->eval();
    top_->trace_rd_data = trace_.read(top_->trace_rd_index, top_->trace_rd_word, in.trace_count);
    top_->eval();
    if (checking_) compare(in);
    note_coverage(in);
    top_->clk = 1;
    top_->eval();
    model_.step(in);
    if (in.rst) checking_ = true;
    ++cycle_;
    ++cycle_count_;
  }

  void idle(int cycles) {
    for (int index = 0; index < cycles; ++index) cycle(base());
  }

  void access(bool write, uint32_t offset, uint32_t wdata) {
    RegInputs in = base();
    in.reg_valid = true;
    in.reg_write = write;
    in.reg_offset = offset;
    in.reg_wdata = wdata;
    cycle(in);
  }

  void read_all() {
    for (uint32_t offset = 0; offset < 256; ++offset) access(false, offset, random());
  }

  void events(const FaultEvent& fev_a, const FaultEvent& fev_b) {
    RegInputs in = base();
    in.fev_a = fev_a;
    in.fev_b = fev_b;
    cycle(in);
  }

  void read_fault_record() {
    for (uint32_t offset = kRegFaultStatus; offset <= kRegMaxWait; ++offset) access(false, offset, 0);
  }

  FaultEvent watch_event() {
    FaultEvent fault_event = event(kFaultWatch);
    return fault_event;
  }

  // Release 1.1 registers: read-back at field width, window lock, WATCH_STATUS, WATCH events
  // in record order, strobes and pass-through read-only values.
  void directed_1_1() {
    for (uint32_t value : {0xFFFFFFFFu, 0x12345678u, 0x0u}) {
      timeout_limit_ = value & 0x1FFu;
      trace_triggered_ = (value & 1u) != 0;
      for (int k = 0; k < kCounterCount; ++k) event_count_[k] = value ^ (0x01010101u * k);
      for (uint32_t offset = kRegConfig2; offset <= kRegLastMapped; ++offset) {
        if (offset >= kRegWin0Ctrl && offset < kRegWatch0Ctrl) continue;
        access(true, offset, value ^ offset);
        access(false, offset, 0);
      }
    }
    // Windows: written, read back, then locked; the locking write is performed in full; later
    // writes are ignored until reset.
    for (uint32_t window = 0; window < 2; ++window) {
      const uint32_t base_offset = kRegWin0Ctrl + window * kRegWinStride;
      access(true, base_offset + 1, 0xFFFFFFF3u);
      access(true, base_offset + 2, 0x7u + window);
      access(true, base_offset, kWinCtrlEnable);
      for (uint32_t field = 0; field < 3; ++field) access(false, base_offset + field, 0);
      access(true, base_offset, kWinCtrlEnable | kWinCtrlLock | 0xFCu);
      access(true, base_offset, 0);
      access(true, base_offset + 1, 0x1u);
      access(true, base_offset + 2, 0x2u);
      for (uint32_t field = 0; field < 3; ++field) access(false, base_offset + field, 0);
    }
    RegInputs reset_in = base();
    reset_in.rst = true;
    cycle(reset_in);
    access(true, kRegWin0Ctrl, kWinCtrlLock);
    access(true, kRegWin0Ctrl + 1, 0x3u);
    access(false, kRegWin0Ctrl + 1, 0);
    // WATCH_STATUS: set by hits whatever the mask, cleared by one, a hit wins over a clear.
    {
      RegInputs in = base();
      in.watch_hit = 3;
      cycle(in);
      access(false, kRegWatchStatus, 0);
      access(true, kRegWatchStatus, 1);
      access(false, kRegWatchStatus, 0);
      in = base();
      in.reg_valid = true;
      in.reg_write = true;
      in.reg_offset = kRegWatchStatus;
      in.reg_wdata = 3;
      in.watch_hit = 2;
      cycle(in);
      access(false, kRegWatchStatus, 0);
    }
    // WATCH events: masked at reset; reported once bit 6 is set; fev_w first in record order,
    // all three in one cycle counted.
    access(true, kRegFaultStatus, 0xFFFFFFFFu);
    access(true, kRegFaultCount, 0);
    access(true, kRegFaultMask, kFaultMaskReset);
    {
      RegInputs in = base();
      in.fev_w = watch_event();
      cycle(in);
      read_fault_record();
    }
    access(true, kRegFaultMask, kFaultMaskBits);
    {
      RegInputs in = base();
      in.fev_w = watch_event();
      in.fev_a = event(2);
      in.fev_b = event(4);
      cycle(in);
      read_fault_record();
      access(true, kRegFaultStatus, 0xFFFFFFFFu);
      in = base();
      in.fev_a = event(3);
      cycle(in);
      in = base();
      in.fev_w = watch_event();
      cycle(in);
      read_fault_record();
    }
    access(true, kRegFaultMask, kFaultMaskReset);
    // Strobes: TIMEOUT_LIMIT writes of any value, counter clears.
    for (uint32_t value : {0u, 2u, 256u, 511u, 0x80000002u}) access(true, kRegTimeoutLimit, value);
    for (int k = 0; k < kCounterCount; ++k) access(true, kRegCnt0 + k, 0xFFFFFFFFu);
  }

  void directed() {
    RegInputs reset_in = base();
    reset_in.rst = true;
    reset_in.fev_a = event(2);
    cycle(reset_in);
    cycle(reset_in);
    // Reset values and decode of every offset, twice the trace status.
    read_all();
    trace_frozen_ = true;
    trace_count_ = params_.trace_depth;
    protect_armed_ = true;
    read_all();
    // Writes of all ones and of zero everywhere: read-only offsets ignore them,
    // unmapped ones have no effect, then everything reads back.
    for (uint32_t value : {0xFFFFFFFFu, 0x00000000u, 0xA5A5A5A5u}) {
      for (uint32_t offset = 0; offset < 256; ++offset) {
        if (offset == kRegTraceCtrl) continue;
        access(true, offset, value);
      }
      read_all();
    }
    // FAULT_MASK: only bits 5:1 are held.
    for (uint32_t value : {0xFFFFFFFFu, 0x0u, 0x14u, 0xC1u, kFaultMaskReset}) {
      access(true, kRegFaultMask, value);
      access(false, kRegFaultMask, 0);
    }
    // TRACE_CTRL strobes and read-back of the trace status.
    for (uint32_t value : {0x1u, 0x2u, 0x3u, 0x0u, 0xFFFFFFFCu, 0xFFFFFFFFu}) access(true, kRegTraceCtrl, value);
    for (uint32_t count = 0; count <= params_.trace_depth; ++count) {
      trace_count_ = count;
      trace_frozen_ = count % 2;
      access(false, kRegTraceCtrl, 0);
    }
    // Every trace offset, with the trace partly filled, then full.
    for (uint32_t count : {params_.trace_depth / 2, params_.trace_depth}) {
      trace_count_ = count;
      for (uint32_t offset = kRegTraceBase; offset < 256; ++offset) access(false, offset, 0);
    }
    // Fault record zero while fault is clear.
    read_fault_record();
    // First fault: fev_a before fev_b in one cycle.
    events(event(3), event(4));
    read_fault_record();
    // Later events only add to status and count, never replace the first fault.
    events(event(1), FaultEvent());
    events(FaultEvent(), event(5));
    read_fault_record();
    // Clear fault: record reads zero again; sticky bits stay until cleared one by one.
    access(true, kRegFaultStatus, kFaultStatusFault);
    read_fault_record();
    for (uint32_t bit = 1; bit <= kFaultTimeout; ++bit) {
      access(true, kRegFaultStatus, 1u << bit);
      access(false, kRegFaultStatus, 0);
    }
    // fev_a masked, fev_b reported: fev_b is the first fault.
    access(true, kRegFaultMask, kFaultMaskReset & ~(1u << 2));
    events(event(2), event(4));
    read_fault_record();
    access(true, kRegFaultMask, kFaultMaskReset);
    // Set over clear, same cycle: W1C of fault and of sticky bit 4 with an event of code 4.
    {
      RegInputs in = base();
      in.reg_valid = true;
      in.reg_write = true;
      in.reg_offset = kRegFaultStatus;
      in.reg_wdata = 0xFFFFFFFF;
      in.fev_a = event(4);
      cycle(in);
      read_fault_record();
      // Clearing write of FAULT_COUNT in the cycle of two events: the count is two.
      in.reg_offset = kRegFaultCount;
      in.fev_a = event(1);
      in.fev_b = event(3);
      cycle(in);
      read_fault_record();
      // Clearing write of MAX_WAIT in the cycle of a record: the record's wait stays.
      in.reg_offset = kRegMaxWait;
      in.fev_a = FaultEvent();
      in.fev_b = FaultEvent();
      in.rec_valid = true;
      in.rec_wait = 7;
      cycle(in);
      read_fault_record();
    }
    // Fully masked: nothing is reported.
    access(true, kRegFaultStatus, 0xFFFFFFFF);
    access(true, kRegFaultCount, 0);
    access(true, kRegFaultMask, 0);
    for (uint32_t code = 1; code <= kFaultTimeout; ++code) events(event(code), event(code));
    read_fault_record();
    access(true, kRegFaultMask, kFaultMaskReset);
    // Longest wait: every record counts, faulting or not; smaller ones do not lower it.
    for (uint32_t wait : {3u, 200u, 17u, 511u, 0u, 400u}) {
      RegInputs in = base();
      in.rec_valid = true;
      in.rec_wait = wait;
      cycle(in);
      access(false, kRegMaxWait, 0);
    }
    {
      RegInputs in = base();
      in.rec_valid = false;
      in.rec_wait = kWaitMask;
      access(true, kRegMaxWait, 0);
      cycle(in);
      access(false, kRegMaxWait, 0);
    }
    // Count saturation: two reported events a cycle until well past 65535.
    access(true, kRegFaultCount, 0);
    for (uint32_t index = 0; index < kFaultCountMax / 2 + 40; ++index) {
      events(event(1 + random() % kFaultTimeout), event(1 + random() % kFaultTimeout));
      if (index % 4096 == 0) access(false, kRegFaultCount, 0);
    }
    read_fault_record();
    access(true, kRegFaultCount, 0x12345678);
    read_fault_record();
    directed_1_1();
    // Reset in the middle of operation, with writes and events in the reset cycle.
    events(event(kFaultProtocol), event(2));
    reset_in.fev_b = event(3);
    reset_in.rec_valid = true;
    reset_in.rec_wait = 99;
    cycle(reset_in);
    read_all();
  }

  void random_phase(long cycles) {
    for (long index = 0; index < cycles && mismatches_.count() < kMaxMismatches; ++index) {
      if (chance(2)) protect_armed_ = !protect_armed_;
      if (chance(3)) trace_frozen_ = !trace_frozen_;
      if (chance(5)) trace_count_ = random() % (params_.trace_depth + 1);
      if (chance(1)) refill_trace();
      if (chance(1)) cycle_count_ = random();
      if (chance(3)) trace_triggered_ = !trace_triggered_;
      if (chance(5)) timeout_limit_ = random() & 0x1FFu;
      if (chance(5)) event_count_[random() % kCounterCount] = random();
      RegInputs in = base();
      if (chance(5)) in.watch_hit = 1 + random() % 3;
      in.reg_valid = chance(40);
      if (in.reg_valid) {
        const uint32_t pick = random() % 100;
        if (pick < 55) {
          in.reg_offset = kRegFaultStatus + random() % (kRegTraceCtrl - kRegFaultStatus + 1);
        } else if (pick < 62) {
          in.reg_offset = random() % (kRegCycle + 1);
        } else if (pick < 75) {
          in.reg_offset = kRegConfig2 + random() % (kRegLastMapped - kRegConfig2 + 1);
          if (in.reg_write && chance(20)) in.reg_wdata &= ~kWinCtrlLock;
        } else if (pick < 90) {
          in.reg_offset = kRegTraceBase + random() % 0x80;
        } else {
          in.reg_offset = random() & 0xFF;
        }
        if (in.reg_write && in.reg_offset == kRegFaultMask && chance(70)) {
          in.reg_wdata = chance(50) ? kFaultMaskReset : in.reg_wdata;
        }
        if (in.reg_write && in.reg_offset == kRegFaultStatus && chance(50)) in.reg_wdata &= 0x3F;
      }
      // A mask write takes effect from the next cycle: an event in the write's own cycle is
      // reported under the old mask (Fault logger).
      const bool mask_write = in.reg_valid && in.reg_write && in.reg_offset == kRegFaultMask;
      if (chance(12)) in.fev_a = event(1 + random() % kFaultTimeout);
      if (chance(6)) in.fev_w = watch_event();
      if (chance(8)) in.fev_b = event(1 + random() % kFaultTimeout);
      if (mask_write && (in.fev_a.valid || in.fev_w.valid || in.fev_b.valid)) ++mask_write_with_event_;
      in.rec_valid = chance(40);
      in.rec_wait = chance(90) ? random() % 64 : random() & kWaitMask;
      in.rst = chance(1) && chance(20);
      cycle(in);
    }
  }

  int finish() {
    std::printf("kg_regs ADDR_W %u RAM_BYTES_LOG2 %u TIMEOUT %u TRACE_DEPTH %u PROTECT_TOP %u: %ld cycles\n",
                params_.addr_w, params_.ram_bytes_log2, params_.timeout, params_.trace_depth, params_.protect_top,
                cycle_);
    std::printf("  mapped reads %ld, decode errors %ld, writes %ld, read-only writes %ld, trace reads %ld,\n"
                "  cycles with two reported events %ld, set over clear %ld, saturated count %ld, resets %ld\n",
                coverage_.mapped_reads, coverage_.decode_errors, coverage_.writes, coverage_.read_only_writes,
                coverage_.trace_reads, coverage_.two_events, coverage_.set_over_clear, coverage_.saturated,
                coverage_.resets_in_operation);
    std::printf("  locked window writes %ld, three reported events %ld, WATCH_STATUS hit over clear %ld, "
                "mask writes with an event %ld\n",
                coverage_.locked_writes, coverage_.three_events, coverage_.watch_set_over_clear,
                mask_write_with_event_);
    const long required[] = {coverage_.locked_writes, coverage_.three_events, coverage_.watch_set_over_clear,
                             mask_write_with_event_,
                             coverage_.mapped_reads,   coverage_.decode_errors,  coverage_.writes,
                             coverage_.read_only_writes, coverage_.trace_reads,  coverage_.two_events,
                             coverage_.set_over_clear, coverage_.saturated,      coverage_.resets_in_operation};
    Verdict verdict;
    for (long hits : required) verdict.require(hits != 0, "a required case was never exercised");
    verdict.require(mismatches_.count() == 0, std::to_string(mismatches_.count()) + " mismatches");
    return verdict.finish();
  }

 private:
  void drive(const RegInputs& in) {
    top_->rst = in.rst;
    top_->reg_valid = in.reg_valid;
    top_->reg_write = in.reg_write;
    top_->reg_offset = in.reg_offset;
    top_->reg_wdata = in.reg_wdata;
    top_->fev_a = in.fev_a.valid ? in.fev_a.pack() : (random() & 0xFFFF) << kFevAddrLsb;
    top_->fev_b = in.fev_b.valid ? in.fev_b.pack() : (random() & 0xFFFF) << kFevAddrLsb;
    top_->fev_w = in.fev_w.valid ? in.fev_w.pack() : 0;
    top_->watch_hit = in.watch_hit;
    top_->trace_triggered = in.trace_triggered;
    top_->timeout_limit = in.timeout_limit;
    for (int k = 0; k < kCounterCount; ++k) top_->event_count[k] = in.event_count[k];
    top_->rec_valid = in.rec_valid;
    top_->rec_wait = in.rec_wait;
    top_->protect_armed = in.protect_armed;
    top_->cycle_count = in.cycle_count;
    top_->trace_frozen = in.trace_frozen;
    top_->trace_count = in.trace_count;
  }

  void check(const char* signal, uint32_t offset, uint64_t expected, uint64_t actual) {
    if (expected == actual) return;
    char context[32];
    std::snprintf(context, sizeof context, " (reg_offset 0x%02x)", offset);
    mismatches_.report(cycle_, signal, expected, actual, context);
  }

  // Every output, every cycle; the access outputs while reg_valid is high.
  void compare(const RegInputs& in) {
    const uint32_t offset = in.reg_offset;
    check("fault", offset, model_.fault(), top_->fault);
    check("fault_code", offset, model_.fault_code(), top_->fault_code);
    check("fault_mask", offset, model_.fault_mask(), top_->fault_mask);
    check("trace_rearm", offset, model_.rearm(in), top_->trace_rearm);
    check("trace_freeze", offset, model_.freeze(in), top_->trace_freeze);
    check("timeout_wr", offset, model_.timeout_wr(in), top_->timeout_wr);
    if (model_.timeout_wr(in)) check("timeout_wdata", offset, in.reg_wdata, top_->timeout_wdata);
    check("event_clear", offset, model_.event_clear(in), top_->event_clear);
    check("trace_filter", offset, model_.trace_filter(), top_->trace_filter);
    check("trace_post", offset, model_.trace_post(), top_->trace_post);
    check("win_enable", offset, model_.win_enable(), top_->win_enable);
    check("win_base", offset, model_.win_bus(1), top_->win_base);
    check("win_limit", offset, model_.win_bus(2), top_->win_limit);
    check("watch_ctrl", offset, model_.watch_ctrl(), top_->watch_ctrl);
    check("watch_addr", offset, model_.watch_bus(1, params_.addr_w), top_->watch_addr);
    check("watch_amask", offset, model_.watch_bus(2, params_.addr_w), top_->watch_amask);
    check("watch_data", offset, model_.watch_bus(3, 32), top_->watch_data);
    check("watch_dmask", offset, model_.watch_bus(4, 32), top_->watch_dmask);
    if (!in.reg_valid) return;
    const bool mapped = model_.mapped(offset);
    check("reg_decode_err", offset, !mapped, top_->reg_decode_err);
    if (model_.trace_offset(offset)) {
      check("trace_rd_index", offset, model_.trace_index(offset), top_->trace_rd_index);
      check("trace_rd_word", offset, model_.trace_word(offset), top_->trace_rd_word);
    }
    if (mapped && !in.reg_write) check("reg_rdata", offset, model_.read(in, trace_), top_->reg_rdata);
  }

  void note_coverage(const RegInputs& in) {
    if (!checking_) return;
    if (in.rst) {
      ++coverage_.resets_in_operation;
      return;
    }
    const uint32_t offset = in.reg_offset;
    if (in.reg_valid) {
      const bool mapped = model_.mapped(offset);
      if (!mapped) ++coverage_.decode_errors;
      if (mapped && !in.reg_write) ++coverage_.mapped_reads;
      if (mapped && !in.reg_write && model_.trace_offset(offset)) ++coverage_.trace_reads;
      if (mapped && in.reg_write) {
        ++coverage_.writes;
        const bool writable = offset == kRegFaultStatus || offset == kRegFaultCount || offset == kRegMaxWait ||
                              offset == kRegFaultMask || offset == kRegTraceCtrl || offset >= kRegTimeoutLimit;
        if (!writable) ++coverage_.read_only_writes;
        if (offset >= kRegWin0Ctrl && offset < kRegWatch0Ctrl) {
          const RegInputs probe = [&] {
            RegInputs read = in;
            read.reg_offset = kRegWin0Ctrl + ((offset - kRegWin0Ctrl) / kRegWinStride) * kRegWinStride;
            return read;
          }();
          if (model_.read(probe, trace_) & kWinCtrlLock) ++coverage_.locked_writes;
        }
        if (offset == kRegWatchStatus && (in.reg_wdata & in.watch_hit & 3u) != 0) ++coverage_.watch_set_over_clear;
      }
    }
    const bool reported_a = in.fev_a.valid && ((model_.fault_mask() >> in.fev_a.code) & 1);
    const bool reported_b = in.fev_b.valid && ((model_.fault_mask() >> in.fev_b.code) & 1);
    const bool reported_w = in.fev_w.valid && ((model_.fault_mask() >> in.fev_w.code) & 1);
    if (reported_a && reported_b) ++coverage_.two_events;
    if (reported_a && reported_b && reported_w) ++coverage_.three_events;
    if ((reported_a || reported_b) && in.reg_valid && in.reg_write && offset == kRegFaultStatus &&
        (in.reg_wdata & kFaultStatusFault) && model_.fault())
      ++coverage_.set_over_clear;
    if (model_.count() == kFaultCountMax && (reported_a || reported_b)) ++coverage_.saturated;
  }

  std::unique_ptr<Vkg_regs> top_;
  Params params_;
  RegsModel model_;
  std::mt19937 rng_;
  TraceContent trace_;
  bool checking_ = false;
  long cycle_ = 0;
  MismatchLog mismatches_{"cycle", kMaxMismatches};
  Coverage coverage_;
  bool protect_armed_ = false;
  bool trace_frozen_ = false;
  uint32_t trace_count_ = 0;
  uint32_t cycle_count_ = 0;
  bool trace_triggered_ = false;
  long mask_write_with_event_ = 0;
  uint32_t timeout_limit_ = 0;
  uint32_t event_count_[kCounterCount] = {};
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  Params params;
  uint32_t seed = 1;
  for (int arg = 1; arg + 1 < argc; ++arg) {
    const std::string name = argv[arg];
    const uint32_t value = static_cast<uint32_t>(std::strtoul(argv[arg + 1], nullptr, 0));
    if (name == "--addr-w") params.addr_w = value;
    if (name == "--ram-bytes-log2") params.ram_bytes_log2 = value;
    if (name == "--timeout") params.timeout = value;
    if (name == "--trace-depth") params.trace_depth = value;
    if (name == "--protect-top") params.protect_top = value;
    if (name == "--seed") seed = value;
  }
  Bench bench(context.get(), params, seed);
  bench.directed();
  bench.random_phase(40000);
  return bench.finish();
}
