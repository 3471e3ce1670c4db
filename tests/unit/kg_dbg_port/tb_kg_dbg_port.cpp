// Unit test of kg_dbg_port: directed and random host traffic on fixed seeds against an
// emulated arbiter and register block, with the write-protect windows changing around the
// accept cycle, every output compared each cycle with a model written from the
// specification ("Bring-up port", "Write-protect windows", "Unit interfaces", "Reset and
// idle").
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
#include <string>

#include "../tb_unit.h"
#include "Vkg_dbg_port.h"
#include "verilated.h"

namespace {

using namespace tb_unit;

// Cycles an emulated stuck memory stays un-granted before the arbiter aborts.
constexpr int kAbortAfter = 6;
constexpr int kMaxMismatches = 10;

struct Params {
  int addr_w = 30;
  int ram_bytes_log2 = 13;
  uint32_t protect_top = 0;

  uint32_t addr_mask() const { return (addr_w >= 32) ? 0xFFFFFFFFu : ((1u << addr_w) - 1); }
  int ram_words_w() const { return ram_bytes_log2 - 2; }
  uint32_t window(uint32_t addr) const { return (addr >> (addr_w - 3)) & 0x7; }
  uint32_t alias_field(uint32_t addr) const {
    const int width = addr_w - 3 - ram_words_w();
    return (addr >> ram_words_w()) & ((1u << width) - 1);
  }
  uint32_t ram_index(uint32_t addr) const { return addr & ((1u << ram_words_w()) - 1); }
  uint32_t ram_words() const { return 1u << ram_words_w(); }
  int bound_w() const { return ram_words_w() + 1; }
  uint32_t reg_high_field(uint32_t addr) const {
    const int width = addr_w - 3 - static_cast<int>(kRegOffsetBits);
    return (addr >> kRegOffsetBits) & ((1u << width) - 1);
  }
};

enum class Kind { kLocal, kRegister, kMemory };

// Rows of the bring-up request decision table, plus the two outcomes of the memory row.
enum Row {
  kRowOther,
  kRowRegHigh,
  kRowRegEnables,
  kRowRegUnmapped,
  kRowRegMapped,
  kRowRamIllegal,
  kRowRamAlias,
  kRowRamProtected,
  kRowRamWindow,
  kRowRamOkay,
  kRowRamTimeout,
  kRowCount
};

const char* const kRowNames[kRowCount] = {"other window",     "register high bits", "register enables",
                                          "register unmapped", "register mapped",    "RAM illegal enables",
                                          "RAM alias",         "RAM protected",      "RAM window",
                                          "RAM memory OKAY",
                                          "RAM memory TIMEOUT"};

struct Decision {
  Kind kind;
  uint32_t resp;
  uint32_t fault;
  Row row;
};

// The request's check in its accept cycle, with the protection state and the windows of that
// cycle; a window hit is the classifier's PROTECTED, as a protected hit is.
Decision decide(const Params& params, uint32_t addr, uint32_t we, bool protect_armed,
                const Windows& windows) {
  const uint32_t window = params.window(addr);
  if (window == kWindowRegs) {
    if (params.reg_high_field(addr) != 0) return {Kind::kLocal, kRespDecode, kFaultNone, kRowRegHigh};
    if (we != kWeRead && we != kWeFull) return {Kind::kLocal, kRespBlocked, kFaultNone, kRowRegEnables};
    return {Kind::kRegister, kRespOkay, kFaultNone, kRowRegMapped};
  }
  if (window != kWindowRam) return {Kind::kLocal, kRespDecode, kFaultNone, kRowOther};
  if (!legal_enables(we)) return {Kind::kLocal, kRespBlocked, kFaultIllegalBe, kRowRamIllegal};
  if (params.alias_field(addr) != 0) return {Kind::kLocal, kRespDecode, kFaultAlias, kRowRamAlias};
  if (we != 0 && protect_armed && params.ram_index(addr) < params.protect_top)
    return {Kind::kLocal, kRespBlocked, kFaultProtected, kRowRamProtected};
  if (windows.hit(true, we, params.ram_index(addr)))
    return {Kind::kLocal, kRespBlocked, kFaultProtected, kRowRamWindow};
  return {Kind::kMemory, kRespOkay, kFaultNone, kRowRamOkay};
}

struct PortInputs {
  bool rst = false;
  bool req = false;
  uint32_t addr = 0;
  uint32_t we = 0;
  uint32_t wdata = 0;
  bool protect_armed = false;
  Windows windows;
  bool dbg_done = false;
  bool dbg_rdata_valid = false;
  uint32_t dbg_rdata = 0;
  bool dbg_rdata_timeout = false;
  uint32_t reg_rdata = 0;
  bool reg_decode_err = false;
};

// Independent model of the accept slot, the data phase and the response register.
class PortModel {
 public:
  explicit PortModel(const Params& params) : params_(params) {}

  // Slot empty and no data phase pending; low while rst is high (no accept at a reset edge).
  bool grant(bool rst) const { return !rst && !slot_valid_ && !data_phase_; }
  bool rvalid() const { return resp_valid_; }
  uint32_t rdata() const { return resp_valid_ ? resp_rdata_ : 0; }
  uint32_t rresp() const { return resp_valid_ ? resp_code_ : 0; }
  bool dreq_valid() const { return slot_valid_ && kind_ == Kind::kMemory; }
  bool reg_valid() const { return slot_valid_ && kind_ == Kind::kRegister; }
  bool reg_write() const { return we_ == kWeFull; }
  uint32_t addr() const { return addr_; }
  uint32_t we() const { return we_; }
  uint32_t wdata() const { return wdata_; }
  bool fev_valid() const { return slot_valid_ && kind_ == Kind::kLocal && fault_ != kFaultNone; }
  uint64_t fev_b() const {
    if (!fev_valid()) return 0;
    return (1ull << kFevValidBit) | (static_cast<uint64_t>(fault_) << kFevCodeLsb) |
           (static_cast<uint64_t>(kOwnerDbg) << kFevOwnerBit) | (static_cast<uint64_t>(addr_) << kFevAddrLsb) | we_;
  }
  bool busy() const { return slot_valid_ || data_phase_ || resp_valid_; }

  // Returns the decision of a request accepted at this edge (row kRowCount if none).
  Row step(const PortInputs& in) {
    if (in.rst) {
      slot_valid_ = false;
      data_phase_ = false;
      resp_valid_ = false;
      return kRowCount;
    }
    const bool accept = in.req && grant(in.rst);
    bool resp_next = false;
    uint32_t resp_rdata_next = 0;
    uint32_t resp_code_next = 0;
    if (slot_valid_ && kind_ == Kind::kLocal) {
      resp_next = true;
      resp_code_next = local_resp_;
    } else if (slot_valid_ && kind_ == Kind::kRegister) {
      resp_next = true;
      resp_code_next = in.reg_decode_err ? kRespDecode : kRespOkay;
      resp_rdata_next = (!in.reg_decode_err && we_ == kWeRead) ? in.reg_rdata : 0;
    } else if (data_phase_ && in.dbg_rdata_valid) {
      resp_next = true;
      resp_code_next = in.dbg_rdata_timeout ? kRespTimeout : kRespOkay;
      resp_rdata_next = (!in.dbg_rdata_timeout && we_ == kWeRead) ? in.dbg_rdata : 0;
    }
    if (data_phase_ && in.dbg_rdata_valid) data_phase_ = false;
    if (slot_valid_) {
      if (kind_ != Kind::kMemory) {
        slot_valid_ = false;
      } else if (in.dbg_done) {
        slot_valid_ = false;
        data_phase_ = true;
      }
    }
    resp_valid_ = resp_next;
    resp_rdata_ = resp_rdata_next;
    resp_code_ = resp_code_next;
    if (!accept) return kRowCount;
    const Decision decision = decide(params_, in.addr, in.we, in.protect_armed, in.windows);
    slot_valid_ = true;
    kind_ = decision.kind;
    local_resp_ = decision.resp;
    fault_ = decision.fault;
    addr_ = in.addr;
    we_ = in.we;
    wdata_ = in.wdata;
    return decision.row;
  }

 private:
  Params params_;
  bool slot_valid_ = false;
  Kind kind_ = Kind::kLocal;
  uint32_t local_resp_ = 0;
  uint32_t fault_ = 0;
  uint32_t addr_ = 0;
  uint32_t we_ = 0;
  uint32_t wdata_ = 0;
  bool data_phase_ = false;
  bool resp_valid_ = false;
  uint32_t resp_rdata_ = 0;
  uint32_t resp_code_ = 0;
};

// Request classes the host generator draws from.
enum ReqClass {
  kReqRamRead,
  kReqRamWrite,
  kReqRamIllegal,
  kReqRamAlias,
  kReqRamProtected,
  kReqRamWindow,
  kReqRegRead,
  kReqRegWrite,
  kReqRegEnables,
  kReqRegHigh,
  kReqOther,
  kReqClassCount
};

struct HostRequest {
  uint32_t addr = 0;
  uint32_t we = 0;
  uint32_t wdata = 0;
};

class Bench {
 public:
  Bench(VerilatedContext* context, const Params& params, uint32_t seed)
      : top_(new Vkg_dbg_port(context)), params_(params), model_(params), rng_(seed) {}

  ~Bench() { top_->final(); }

  uint32_t random() { return static_cast<uint32_t>(rng_()); }
  bool chance(uint32_t percent) { return random() % 100 < percent; }

  uint32_t make_addr(uint32_t window, uint32_t middle, int middle_lsb, uint32_t low) const {
    return ((window << (params_.addr_w - 3)) | (middle << middle_lsb) | low) & params_.addr_mask();
  }

  uint32_t random_bits(int width) {
    if (width <= 0) return 0;
    return width >= 32 ? random() : (random() & ((1u << width) - 1));
  }

  uint32_t nonzero_bits(int width) {
    uint32_t value = 0;
    while (value == 0) value = random_bits(width);
    return value;
  }

  uint32_t legal_write_enables() { return kLegalWrites[random() % kLegalWriteCount]; }

  uint32_t illegal_enables() {
    uint32_t we = random() & 0xF;
    while (legal_enables(we)) we = random() & 0xF;
    return we;
  }

  uint32_t ram_index(bool protected_word) {
    const int width = params_.ram_words_w();
    if (protected_word && params_.protect_top != 0) return random() % params_.protect_top;
    uint32_t index = random_bits(width);
    if (!protected_word && chance(70)) {
      const uint32_t words = 1u << width;
      if (params_.protect_top < words) index = params_.protect_top + random() % (words - params_.protect_top);
    }
    return index;
  }

  // A RAM word index inside, at or just outside a bound of one of the windows.
  uint32_t window_index() {
    const int index = static_cast<int>(random() % kWindowCount);
    const uint32_t base = windows_.base[index];
    const uint32_t limit = windows_.limit[index];
    uint32_t word = base;
    const uint32_t pick = random() % 4;
    if (pick == 1 && limit > 0) word = limit - 1;
    if (pick == 2) word = limit;
    if (pick == 3 && base > 0) word = base - 1;
    if (pick == 0 && limit > base) word = base + random() % (limit - base);
    return word & (params_.ram_words() - 1);
  }

  // A random window configuration: enables, bounds (sometimes empty or the full RAM).
  void random_windows() {
    const uint32_t words = params_.ram_words();
    windows_.enable = random() % 4;
    for (int index = 0; index < kWindowCount; ++index) {
      windows_.base[index] = random() % (words + 1);
      windows_.limit[index] = chance(20) ? words : windows_.base[index] + random() % 9;
      if (windows_.limit[index] > words) windows_.limit[index] = words;
      if (chance(10)) windows_.limit[index] = random() % (words + 1);
    }
  }

  HostRequest make_request(ReqClass request_class) {
    HostRequest request;
    request.wdata = random();
    const int alias_width = params_.addr_w - 3 - params_.ram_words_w();
    const int reg_high_width = params_.addr_w - 3 - static_cast<int>(kRegOffsetBits);
    switch (request_class) {
      case kReqRamRead:
        request.addr = make_addr(kWindowRam, 0, 0, ram_index(chance(30)));
        request.we = kWeRead;
        break;
      case kReqRamWrite:
        request.addr = make_addr(kWindowRam, 0, 0, ram_index(false));
        request.we = legal_write_enables();
        break;
      case kReqRamIllegal:
        request.addr = make_addr(kWindowRam, chance(50) ? nonzero_bits(alias_width) : 0, params_.ram_words_w(),
                                 ram_index(chance(50)));
        request.we = illegal_enables();
        break;
      case kReqRamAlias:
        request.addr = make_addr(kWindowRam, nonzero_bits(alias_width), params_.ram_words_w(), ram_index(chance(50)));
        request.we = chance(50) ? kWeRead : legal_write_enables();
        break;
      case kReqRamProtected:
        request.addr = make_addr(kWindowRam, 0, 0, ram_index(true));
        request.we = legal_write_enables();
        break;
      case kReqRamWindow:
        request.addr = make_addr(kWindowRam, 0, 0, window_index());
        request.we = chance(80) ? legal_write_enables() : kWeRead;
        break;
      case kReqRegRead:
        request.addr = make_addr(kWindowRegs, 0, 0, random_bits(kRegOffsetBits));
        request.we = kWeRead;
        break;
      case kReqRegWrite:
        request.addr = make_addr(kWindowRegs, 0, 0, random_bits(kRegOffsetBits));
        request.we = kWeFull;
        break;
      case kReqRegEnables:
        request.addr = make_addr(kWindowRegs, 0, 0, random_bits(kRegOffsetBits));
        request.we = 1 + random() % 14;
        break;
      case kReqRegHigh:
        request.addr = make_addr(kWindowRegs, nonzero_bits(reg_high_width), kRegOffsetBits,
                                 random_bits(kRegOffsetBits));
        request.we = chance(50) ? kWeRead : (chance(50) ? kWeFull : random() & 0xF);
        break;
      default:
        request.addr = make_addr(1 + random() % 6, 0, 0, random_bits(params_.addr_w - 3));
        request.we = random() & 0xF;
        break;
    }
    return request;
  }

  // One clock cycle. The host and the emulated arbiter and register block react to the
  // model's registered outputs, which are the DUT's when it is correct.
  void cycle(bool rst) {
    PortInputs in;
    in.rst = rst;
    in.req = host_req_;
    in.addr = host_request_.addr;
    in.we = host_request_.we;
    in.wdata = host_request_.wdata;
    in.protect_armed = protect_armed_;
    in.windows = windows_;
    // Emulated arbiter: completion after the planned wait, or an abort when stuck.
    const bool memory = model_.dreq_valid();
    in.dbg_done = memory && memory_wait_ == (memory_stuck_ ? kAbortAfter : memory_latency_);
    in.dbg_rdata_valid = data_phase_next_;
    in.dbg_rdata_timeout = in.dbg_rdata_valid ? data_phase_timeout_ : chance(50);
    in.dbg_rdata = (in.dbg_rdata_valid && data_phase_timeout_ && chance(50)) ? 0 : random();
    in.reg_rdata = random();
    in.reg_decode_err = decode_plan_ >= 0 ? decode_plan_ != 0 : chance(30);
    drive(in);
    top_->clk = 0;
    top_->eval();
    if (checking_) compare(in);
    track_outstanding(in);
    top_->clk = 1;
    top_->eval();
    const bool timed_out = data_phase_next_ && data_phase_timeout_;
    const bool response_for_memory = data_phase_next_;
    const bool register_cycle = model_.reg_valid();
    const Row row = model_.step(in);
    if (rst) {
      checking_ = true;
      data_phase_next_ = false;
      memory_wait_ = 0;
    } else {
      data_phase_next_ = in.dbg_done;
      data_phase_timeout_ = memory_stuck_;
      if (in.dbg_done) {
        memory_wait_ = 0;
        memory_latency_ = next_latency_;
        memory_stuck_ = next_stuck_;
      } else if (memory) {
        ++memory_wait_;
      }
      if (response_for_memory) ++rows_[timed_out ? kRowRamTimeout : kRowRamOkay];
      if (register_cycle) ++rows_[in.reg_decode_err ? kRowRegUnmapped : kRowRegMapped];
      if (row != kRowCount) {
        if (row != kRowRamOkay && row != kRowRegMapped) ++rows_[row];
        host_req_ = false;
        ++accepted_;
      }
    }
    ++cycle_;
  }

  void set_memory(int latency, bool stuck) {
    next_latency_ = latency;
    next_stuck_ = stuck;
    if (!model_.dreq_valid()) {
      memory_latency_ = latency;
      memory_stuck_ = stuck;
    }
  }

  void issue(const HostRequest& request) {
    host_req_ = true;
    host_request_ = request;
  }

  // Run until the host's request is accepted and the port is idle again.
  void run_until_idle(int limit) {
    for (int index = 0; index < limit && (host_req_ || model_.busy()); ++index) cycle(false);
  }

  void request(ReqClass request_class, int latency, bool stuck) {
    set_memory(latency, stuck);
    issue(make_request(request_class));
    run_until_idle(64);
    cycle(false);
  }

  // Bring-up writes into windows: refused at accept with BLOCKED and a PROTECTED event, reads
  // and writes at the limit served; the windows of the accept cycle decide, so a window
  // enabled or disabled in the next cycle changes nothing for the request in the slot.
  void window_directed() {
    const uint32_t words = params_.ram_words();
    const uint32_t base = words / 2;
    windows_ = Windows{};
    windows_.enable = 2;
    windows_.base[1] = base;
    windows_.limit[1] = base + 2;
    const uint32_t indices[] = {base - 1, base, base + 1, base + 2};
    for (uint32_t index : indices) {
      for (uint32_t we : {kWeFull, 0x1u, kWeRead}) {
        set_memory(0, false);
        issue(HostRequest{make_addr(kWindowRam, 0, 0, index), we, random()});
        run_until_idle(64);
        cycle(false);
      }
    }
    // Full-RAM window 0 with window 1 disabled; then an empty window.
    windows_ = Windows{};
    windows_.enable = 1;
    windows_.limit[0] = words;
    request(kReqRamWrite, 0, false);
    windows_.base[0] = base;
    windows_.limit[0] = base;
    issue(HostRequest{make_addr(kWindowRam, 0, 0, base), kWeFull, random()});
    run_until_idle(64);
    cycle(false);
    // Changed right after the accept cycle, both ways.
    for (int enabled_at_accept = 0; enabled_at_accept < 2; ++enabled_at_accept) {
      windows_ = Windows{};
      windows_.base[0] = base;
      windows_.limit[0] = base + 1;
      windows_.enable = enabled_at_accept;
      set_memory(2, false);
      issue(HostRequest{make_addr(kWindowRam, 0, 0, base), kWeFull, random()});
      cycle(false);
      windows_.enable ^= 1u;
      run_until_idle(64);
      cycle(false);
    }
    windows_ = Windows{};
  }

  void directed() {
    cycle(true);
    cycle(true);
    cycle(false);
    // Every row of the decision table, zero-wait memory, with the register block
    // answering mapped and unmapped.
    protect_armed_ = true;
    for (int request_class = 0; request_class < kReqClassCount; ++request_class) {
      for (int decode = 0; decode < 2; ++decode) {
        decode_plan_ = decode;
        request(static_cast<ReqClass>(request_class), 0, false);
      }
    }
    decode_plan_ = -1;
    // Memory waits, and an abort with non-zero data on the aborted data phase.
    for (int latency = 1; latency <= 4; ++latency) request(kReqRamRead, latency, false);
    request(kReqRamRead, 0, true);
    request(kReqRamWrite, 0, true);
    request(kReqRamWrite, 2, false);
    // Protection sampled in the accept cycle only: armed only then, and armed only after.
    HostRequest protected_write = make_request(kReqRamProtected);
    for (int armed_at_accept = 0; armed_at_accept < 2; ++armed_at_accept) {
      set_memory(0, false);
      issue(protected_write);
      protect_armed_ = armed_at_accept != 0;
      cycle(false);
      protect_armed_ = armed_at_accept == 0;
      run_until_idle(64);
      cycle(false);
    }
    protect_armed_ = true;
    window_directed();
    // Back-to-back: each next request is presented the cycle after acceptance and held,
    // so it is accepted in the previous one's response cycle.
    const ReqClass chain[] = {kReqRamRead,  kReqRegRead,   kReqRamWrite, kReqOther,  kReqRamIllegal,
                              kReqRegWrite, kReqRamAlias,  kReqRamRead,  kReqRegHigh, kReqRamProtected,
                              kReqRamRead,  kReqRegEnables, kReqRamWrite};
    for (ReqClass request_class : chain) {
      set_memory(static_cast<int>(random() % 3), false);
      issue(make_request(request_class));
      for (int index = 0; index < 64 && host_req_; ++index) cycle(false);
    }
    run_until_idle(64);
    // The host changes its un-granted request before acceptance.
    set_memory(4, false);
    issue(make_request(kReqRamRead));
    cycle(false);
    for (int change = 0; change < 4; ++change) {
      issue(make_request(static_cast<ReqClass>(random() % kReqClassCount)));
      cycle(false);
    }
    issue(make_request(kReqRamWrite));
    run_until_idle(64);
    cycle(false);
    // Reset in the middle of a memory access, of its data phase, in the response cycle
    // and in the accept cycle.
    for (int reset_at = 0; reset_at < 6; ++reset_at) {
      set_memory(3, false);
      issue(make_request(reset_at % 2 ? kReqRamWrite : kReqRamRead));
      for (int index = 0; index < 1 + reset_at; ++index) cycle(false);
      cycle(true);
      host_req_ = false;
      cycle(false);
      request(kReqRegRead, 0, false);
    }
    set_memory(0, false);
    issue(make_request(kReqRegWrite));
    cycle(true);
    host_req_ = false;
    cycle(false);
    // A request held through a three-cycle reset with the slot empty: never granted in
    // reset, accepted in the first cycle after it.
    run_until_idle(64);
    issue(make_request(kReqRamRead));
    for (int index = 0; index < 3; ++index) cycle(true);
    run_until_idle(64);
    cycle(false);
  }

  void random_phase(long cycles) {
    for (long index = 0; index < cycles && mismatches_.count() < kMaxMismatches; ++index) {
      if (!host_req_ && chance(60)) {
        issue(make_request(static_cast<ReqClass>(random() % kReqClassCount)));
      } else if (host_req_ && !model_.grant(false)) {
        if (chance(10)) issue(make_request(static_cast<ReqClass>(random() % kReqClassCount)));
        if (chance(3)) host_req_ = false;
      }
      if (chance(5)) protect_armed_ = !protect_armed_;
      if (chance(4)) random_windows();
      const uint32_t pick = random() % 100;
      next_stuck_ = pick < 5;
      next_latency_ = pick < 60 ? 0 : (pick < 85 ? 1 + random() % 3 : 4 + random() % 5);
      const bool rst = chance(1) && chance(30);
      if (rst) host_req_ = false;
      cycle(rst);
    }
  }

  int finish() {
    run_until_idle(64);
    std::printf("kg_dbg_port ADDR_W %d RAM_BYTES_LOG2 %d PROTECT_TOP %u: %ld cycles, %ld accepted, %ld responses\n",
                params_.addr_w, params_.ram_bytes_log2, params_.protect_top, cycle_, accepted_, responses_);
    bool covered = true;
    for (int row = 0; row < kRowCount; ++row) {
      std::printf("  %-20s %ld\n", kRowNames[row], rows_[row]);
      if (rows_[row] == 0) covered = false;
    }
    std::printf("  reset cycles with the slot empty: %ld with a request, %ld without\n", reset_with_request_,
                reset_slot_empty_);
    Verdict verdict;
    verdict.require(covered, "a decision-table row was never exercised");
    verdict.require(reset_with_request_ != 0 && reset_slot_empty_ != 0,
                    "the grant was never checked in reset with the slot empty");
    verdict.require(mismatches_.count() == 0, std::to_string(mismatches_.count()) + " mismatches");
    return verdict.finish();
  }

 private:
  void drive(const PortInputs& in) {
    top_->rst = in.rst;
    top_->s_dbg_req = in.req;
    top_->s_dbg_addr = in.addr;
    top_->s_dbg_we = in.we;
    top_->s_dbg_wdata = in.wdata;
    top_->protect_armed = in.protect_armed;
    top_->win_enable = in.windows.enable & 3u;
    top_->win_base = Windows::pack(in.windows.base, params_.bound_w());
    top_->win_limit = Windows::pack(in.windows.limit, params_.bound_w());
    top_->dbg_done = in.dbg_done;
    top_->dbg_rdata_valid = in.dbg_rdata_valid;
    top_->dbg_rdata = in.dbg_rdata;
    top_->dbg_rdata_timeout = in.dbg_rdata_timeout;
    top_->reg_rdata = in.reg_rdata;
    top_->reg_decode_err = in.reg_decode_err;
  }

  void check(const char* signal, uint64_t expected, uint64_t actual) {
    mismatches_.check(cycle_, signal, expected, actual);
  }

  // Every output, every cycle; fields qualified by a valid are compared while it is high.
  void compare(const PortInputs& in) {
    check("s_dbg_grant", model_.grant(in.rst), top_->s_dbg_grant);
    // Reset cycles in which only rst keeps the grant low, with and without a request.
    if (in.rst && model_.grant(false)) ++(in.req ? reset_with_request_ : reset_slot_empty_);
    check("s_dbg_rvalid", model_.rvalid(), top_->s_dbg_rvalid);
    check("s_dbg_rdata", model_.rdata(), top_->s_dbg_rdata);
    check("s_dbg_rresp", model_.rresp(), top_->s_dbg_rresp);
    check("dreq_valid", model_.dreq_valid(), top_->dreq_valid);
    if (model_.dreq_valid()) {
      check("dreq_addr", model_.addr(), top_->dreq_addr);
      check("dreq_we", model_.we(), top_->dreq_we);
      check("dreq_wdata", model_.wdata(), top_->dreq_wdata);
    }
    check("reg_valid", model_.reg_valid(), top_->reg_valid);
    if (model_.reg_valid()) {
      check("reg_write", model_.reg_write(), top_->reg_write);
      check("reg_offset", model_.addr() & 0xFF, top_->reg_offset);
      if (model_.reg_write()) check("reg_wdata", model_.wdata(), top_->reg_wdata);
    }
    const uint64_t fev = top_->fev_b;
    check("fev_b.valid", model_.fev_valid(), (fev >> kFevValidBit) & 1);
    if (model_.fev_valid()) check("fev_b", model_.fev_b(), fev);
  }

  // Exactly one response per accepted request, from the DUT's own handshake.
  void track_outstanding(const PortInputs& in) {
    if (!checking_) return;
    if (top_->s_dbg_rvalid) {
      ++responses_;
      if (outstanding_ == 0) check("s_dbg_rvalid without an accepted request", 0, 1);
      if (outstanding_ > 0) --outstanding_;
    }
    if (in.rst) {
      outstanding_ = 0;
      return;
    }
    if (in.req && top_->s_dbg_grant) {
      ++outstanding_;
      if (outstanding_ > 1) check("accepted requests outstanding", 1, outstanding_);
    }
  }

  std::unique_ptr<Vkg_dbg_port> top_;
  Params params_;
  PortModel model_;
  std::mt19937 rng_;
  bool checking_ = false;
  long cycle_ = 0;
  MismatchLog mismatches_{"cycle", kMaxMismatches};
  long accepted_ = 0;
  long responses_ = 0;
  long outstanding_ = 0;
  long rows_[kRowCount] = {};
  long reset_with_request_ = 0;
  long reset_slot_empty_ = 0;
  // Host state.
  bool host_req_ = false;
  HostRequest host_request_;
  bool protect_armed_ = false;
  Windows windows_;
  int decode_plan_ = -1;
  // Emulated arbiter state.
  int memory_wait_ = 0;
  int memory_latency_ = 0;
  bool memory_stuck_ = false;
  int next_latency_ = 0;
  bool next_stuck_ = false;
  bool data_phase_next_ = false;
  bool data_phase_timeout_ = false;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  Params params;
  uint32_t seed = 1;
  for (int arg = 1; arg + 1 < argc; ++arg) {
    const std::string name = argv[arg];
    const char* value = argv[arg + 1];
    if (name == "--addr-w") params.addr_w = std::atoi(value);
    if (name == "--ram-bytes-log2") params.ram_bytes_log2 = std::atoi(value);
    if (name == "--protect-top") params.protect_top = static_cast<uint32_t>(std::strtoul(value, nullptr, 0));
    if (name == "--seed") seed = static_cast<uint32_t>(std::strtoul(value, nullptr, 0));
  }
  Bench bench(context.get(), params, seed);
  bench.directed();
  bench.random_phase(40000);
  return bench.finish();
}
