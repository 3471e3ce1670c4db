// Cycle-accurate reference model of kite_guard, release 1.1, from the kite-guard specification.
// comb() evaluates every unit's combinational logic from the registered state and this
// cycle's inputs; eval() returns its outputs and step() applies the edge that ends the cycle.
#include "kg_model.h"

#include <algorithm>
#include <array>
#include <stdexcept>
#include <string>
#include <vector>

namespace {

// Fault codes, response codes, windows and register offsets, as in the specification.
constexpr uint8_t kFaultNone = 0;
constexpr uint8_t kFaultProtocol = 1;
constexpr uint8_t kFaultIllegalBe = 2;
constexpr uint8_t kFaultAlias = 3;
constexpr uint8_t kFaultProtected = 4;
constexpr uint8_t kFaultTimeout = 5;
constexpr uint8_t kFaultWatch = 6;

constexpr uint8_t kRespOkay = 0;
constexpr uint8_t kRespDecode = 1;
constexpr uint8_t kRespBlocked = 2;
constexpr uint8_t kRespTimeout = 3;

constexpr uint32_t kWindowRam = 0;
constexpr uint32_t kWindowRegs = 7;

constexpr uint8_t kRegId = 0x00;
constexpr uint8_t kRegConfig0 = 0x01;
constexpr uint8_t kRegConfig1 = 0x02;
constexpr uint8_t kRegProtect = 0x03;
constexpr uint8_t kRegFaultStatus = 0x04;
constexpr uint8_t kRegFaultInfo = 0x05;
constexpr uint8_t kRegFaultAddr = 0x06;
constexpr uint8_t kRegFaultTime = 0x07;
constexpr uint8_t kRegFaultCount = 0x08;
constexpr uint8_t kRegMaxWait = 0x09;
constexpr uint8_t kRegFaultMask = 0x0A;
constexpr uint8_t kRegTraceCtrl = 0x0B;
constexpr uint8_t kRegCycle = 0x0C;
constexpr uint8_t kRegConfig2 = 0x0D;
constexpr uint8_t kRegTimeoutLimit = 0x0E;
constexpr uint8_t kRegTraceCfg = 0x0F;
constexpr uint8_t kRegWinBase = 0x10;      // WINn_CTRL, WINn_BASE, WINn_LIMIT at 0x10 + 3n
constexpr uint8_t kRegWatchBase = 0x16;    // WATCHn_CTRL, ADDR, AMASK, DATA, DMASK at 0x16 + 5n
constexpr uint8_t kRegWatchStatus = 0x20;
constexpr uint8_t kRegCountBase = 0x21;    // CNT_CORE_GRANT .. CNT_BLOCKED
constexpr uint8_t kRegLastMapped = 0x25;
constexpr uint8_t kRegTraceBase = 0x80;

constexpr uint32_t kIdValue = 0x4B470101u;  // "KG", version 1.1
constexpr uint32_t kConfig2Value = 0x00050202u;  // 2 windows, 2 watchpoints, 5 counters
constexpr uint8_t kFaultMaskReset = 0x3E;
constexpr uint8_t kFaultMaskBits = 0x7E;  // FAULT_MASK and sticky status use bits 6:1
constexpr int kWindows = 2;
constexpr int kWatchpoints = 2;
constexpr int kCounters = 5;
enum Counter { kCntCoreGrant, kCntCorePause, kCntDbgAccess, kCntAbort, kCntBlocked };
constexpr uint32_t kWinCtrlEnable = 1u << 0;
constexpr uint32_t kWinCtrlLock = 1u << 1;
constexpr uint32_t kWatchEnable = 1u << 0;
constexpr uint32_t kWatchReads = 1u << 1;
constexpr uint32_t kWatchWrites = 1u << 2;
constexpr uint32_t kWatchCore = 1u << 3;
constexpr uint32_t kWatchDbg = 1u << 4;
constexpr uint32_t kWatchCtrlBits = 0x1F;
constexpr uint32_t kCounterMax = 0xFFFFFFFFu;
// Trace capture filter modes (TRACE_CFG [1:0]).
constexpr uint32_t kFilterAll = 0;
constexpr uint32_t kFilterWrites = 1;
constexpr uint32_t kFilterFaults = 2;
constexpr uint32_t kFilterOwner = 3;
constexpr uint32_t kTraceCtrlRearm = 1u << 0;
constexpr uint32_t kTraceCtrlFreeze = 1u << 1;
constexpr uint32_t kFaultCountMax = 65535;
constexpr uint8_t kEnablesFull = 0xF;

// Legal enables: read, the four single bytes, the two aligned halves, the full word.
bool enables_legal(uint8_t we) {
    switch (we) {
        case 0x0: case 0x1: case 0x2: case 0x4: case 0x8: case 0x3: case 0xC: case 0xF:
            return true;
        default:
            return false;
    }
}

// Bring-up slot kinds (Bring-up request decision table).
enum class SlotKind : uint8_t { Local, Register, Memory };

// Trace states (Trace): armed, post-trigger, frozen.
enum class TraceState : uint8_t { Armed, PostTrigger, Frozen };

struct FaultEvent {
    bool valid = false;
    uint8_t code = kFaultNone;
    bool owner_dbg = false;
    uint32_t addr = 0;
    uint8_t we = 0;
};

// Transaction record fields (Internal buses).
struct Record {
    uint32_t addr = 0;
    bool timed_out = false;
    bool owner_dbg = false;
    uint32_t wdata = 0;
    uint8_t we = 0;
    uint8_t code = kFaultNone;
    uint32_t wait = 0;
    uint32_t timestamp = 0;

    std::array<uint32_t, 3> words() const {
        return {addr | (uint32_t(timed_out) << 30) | (uint32_t(owner_dbg) << 31), wdata,
                uint32_t(we & 0xF) | (uint32_t(code & 0x7) << 4) | ((wait & 0x1FF) << 7) |
                    ((timestamp & 0xFFFF) << 16)};
    }
};

struct Classify {
    bool in_ram = false;
    bool in_regs = false;
    uint8_t code = kFaultNone;
    uint8_t we_safe = 0;
};

// Write-protect window registers (Write-protect windows).
struct Window {
    bool enable = false;
    bool lock = false;
    uint32_t base = 0;
    uint32_t limit = 0;
};

// Watchpoint registers (Watchpoints).
struct Watchpoint {
    uint32_t ctrl = 0;
    uint32_t addr = 0;
    uint32_t amask = 0;
    uint32_t data = 0;
    uint32_t dmask = 0;
};

// Everything combinational in one cycle, shared by eval() and step().
struct Comb {
    // kg_req_check
    bool creq_valid = false;
    uint32_t creq_addr = 0;
    uint8_t creq_we = 0;
    uint8_t creq_we_orig = 0;
    uint32_t creq_wdata = 0;
    uint8_t creq_code = kFaultNone;
    bool creq_first = false;
    bool creq_hold_break = false;
    // kg_watchdog
    bool abort_now = false;
    uint32_t wait_count = 0;
    // kg_arbiter
    bool owner_dbg = false;
    bool dreq_valid = false;
    bool core_grant = false;
    bool dbg_done = false;
    bool rec_valid = false;
    Record rec;
    // kg_watch: the compare on this cycle's record, and the registered hit of the
    // previous cycle's record that this cycle reports
    uint8_t watch_compare = 0;
    uint8_t watch_hit = 0;
    // kg_dbg_port
    bool accept = false;
    SlotKind accept_kind = SlotKind::Local;
    uint8_t accept_resp = kRespOkay;
    uint8_t accept_code = kFaultNone;
    bool resp_valid_next = false;
    uint32_t resp_rdata_next = 0;
    uint8_t resp_code_next = kRespOkay;
    // kg_regs
    bool reg_valid = false;
    bool reg_write = false;
    uint8_t reg_offset = 0;
    uint32_t reg_rdata = 0;
    bool reg_decode_err = false;
    bool trace_rearm = false;
    bool trace_freeze = false;
    FaultEvent fev_a;
    FaultEvent fev_w;
    FaultEvent fev_b;

    KgOutputs out;
};

}  // namespace

class KgModelImpl {
public:
    explicit KgModelImpl(const KgParams& params);
    Comb comb(const KgInputs& raw) const;
    void step(const KgInputs& raw);
    bool idle() const;

private:
    Classify classify(uint32_t addr, uint8_t we, bool armed) const;
    uint8_t watch(const Record& rec) const;
    bool filter_passes(uint32_t trace_cfg, const Record& rec) const;
    uint32_t reg_read(uint8_t offset, bool& decode_err) const;
    void reg_write(uint8_t offset, uint32_t wdata);
    uint32_t trace_read(uint32_t index, uint32_t word) const;
    void trace_store(const Record& rec);
    void reset();

    KgParams params_;
    uint32_t addr_mask_;
    uint32_t ram_words_w_;
    uint32_t count_mask_;
    uint32_t bound_mask_;     // WINn_BASE and WINn_LIMIT: RAM_WORDS_W + 1 bits
    uint32_t post_mask_;      // TRACE_CFG post-trigger count: TIW bits

    // kg_sync2 and the protection-armed latch
    bool sync_meta_reg_ = false;
    bool sync_out_reg_ = false;
    bool protect_armed_reg_ = false;
    // free-running cycle counter
    uint32_t cycle_count_reg_ = 0;

    // kg_req_check: last paused request and the drop-pending flag
    bool chk_paused_reg_ = false;
    uint32_t chk_held_addr_reg_ = 0;
    uint8_t chk_held_we_reg_ = 0;
    uint32_t chk_held_wdata_reg_ = 0;
    uint8_t chk_held_code_reg_ = kFaultNone;
    bool chk_drop_pending_reg_ = false;

    // kg_arbiter: lock, previous owner, data phases
    bool arb_lock_reg_ = false;
    bool arb_prev_owner_dbg_reg_ = false;
    bool arb_core_dphase_reg_ = false;
    bool arb_dbg_dphase_reg_ = false;
    bool arb_dbg_dphase_abort_reg_ = false;
    bool arb_dbg_dphase_write_reg_ = false;

    // kg_watchdog: count and the run-time limit
    uint32_t wd_count_reg_ = 0;
    uint32_t wd_limit_reg_ = 0;

    // kg_dbg_port: one request slot and one response
    bool slot_valid_reg_ = false;
    SlotKind slot_kind_reg_ = SlotKind::Local;
    uint8_t slot_resp_reg_ = kRespOkay;
    uint8_t slot_code_reg_ = kFaultNone;
    uint32_t slot_addr_reg_ = 0;
    uint8_t slot_we_reg_ = 0;
    uint32_t slot_wdata_reg_ = 0;
    bool resp_valid_reg_ = false;
    uint32_t resp_rdata_reg_ = 0;
    uint8_t resp_code_reg_ = kRespOkay;

    // kg_regs: fault logger and control registers
    bool fault_reg_ = false;
    uint8_t first_code_reg_ = kFaultNone;
    bool first_owner_reg_ = false;
    uint32_t first_addr_reg_ = 0;
    uint8_t first_we_reg_ = 0;
    uint32_t first_time_reg_ = 0;
    uint8_t sticky_reg_ = 0;
    uint32_t fault_count_reg_ = 0;
    uint32_t max_wait_reg_ = 0;
    uint8_t fault_mask_reg_ = kFaultMaskReset;
    uint32_t trace_cfg_reg_ = 0;
    std::array<Window, kWindows> win_reg_{};
    std::array<Watchpoint, kWatchpoints> watch_reg_{};
    uint8_t watch_status_reg_ = 0;
    // kg_watch: registered hit flags and the hit record's owner, address and enables
    uint8_t watch_hit_reg_ = 0;
    bool watch_owner_dbg_reg_ = false;
    uint32_t watch_addr_reg_ = 0;
    uint8_t watch_we_reg_ = 0;

    // kg_counters
    std::array<uint32_t, kCounters> counter_reg_{};

    // kg_trace
    uint32_t trace_ptr_reg_ = 0;
    uint32_t trace_count_reg_ = 0;
    TraceState trace_state_reg_ = TraceState::Armed;
    uint32_t trace_post_left_reg_ = 0;
    std::vector<std::array<uint32_t, 3>> trace_store_;
};

KgModelImpl::KgModelImpl(const KgParams& params) : params_(params) {
    auto bad = [](const std::string& rule) {
        throw std::invalid_argument("kite_guard_" + rule + "_out_of_range");
    };
    if (params.addr_w < 12 || params.addr_w > 30) bad("ADDR_W");
    if (params.ram_bytes_log2 < 4 || params.ram_bytes_log2 > params.addr_w - 2)
        bad("RAM_BYTES_LOG2");
    if (params.timeout < 2 || params.timeout > 511) bad("TIMEOUT");
    const int depth = params.trace_depth;
    if (depth != 2 && depth != 4 && depth != 8 && depth != 16 && depth != 32) bad("TRACE_DEPTH");
    ram_words_w_ = uint32_t(params.ram_bytes_log2 - 2);
    if (params.protect_top > (1u << ram_words_w_)) bad("PROTECT_TOP");
    addr_mask_ = (1u << params.addr_w) - 1u;
    uint32_t count_w = 0;
    while ((1u << count_w) < uint32_t(params.timeout) + 1u) ++count_w;  // $clog2(TIMEOUT+1)
    count_mask_ = (1u << count_w) - 1u;
    bound_mask_ = (2u << ram_words_w_) - 1u;
    uint32_t index_w = 0;
    while ((1u << index_w) < uint32_t(depth)) ++index_w;  // TIW = $clog2(TRACE_DEPTH)
    post_mask_ = (1u << index_w) - 1u;
    wd_limit_reg_ = uint32_t(params.timeout);
    trace_store_.assign(size_t(depth), {0, 0, 0});
}

// Request checks: kg_req_classify, with the write-protect windows as registered.
Classify KgModelImpl::classify(uint32_t addr, uint8_t we, bool armed) const {
    Classify cls;
    const uint32_t aw = uint32_t(params_.addr_w);
    const uint32_t window = (addr >> (aw - 3)) & 0x7u;
    const uint32_t alias_w = aw - 3 - ram_words_w_;
    const uint32_t alias_field = (addr >> ram_words_w_) & ((1u << alias_w) - 1u);
    const uint32_t word_index = addr & ((1u << ram_words_w_) - 1u);
    cls.in_ram = window == kWindowRam;
    cls.in_regs = window == kWindowRegs;
    const bool alias = cls.in_ram && alias_field != 0;
    const bool protected_hit = cls.in_ram && we != 0 && armed && word_index < params_.protect_top;
    bool window_hit = false;
    for (const Window& win : win_reg_) {
        if (cls.in_ram && we != 0 && win.enable && win.base <= word_index && word_index < win.limit)
            window_hit = true;
    }
    if (!enables_legal(we))
        cls.code = kFaultIllegalBe;
    else if (alias)
        cls.code = kFaultAlias;
    else if (protected_hit || window_hit)
        cls.code = kFaultProtected;
    else
        cls.code = kFaultNone;
    cls.we_safe = cls.code == kFaultNone ? we : 0;
    return cls;
}

// Watchpoints: bit n set when watchpoint n hits the record (hit table).
uint8_t KgModelImpl::watch(const Record& rec) const {
    uint8_t hits = 0;
    const bool is_write = rec.we != 0;
    for (int n = 0; n < kWatchpoints; ++n) {
        const Watchpoint& wp = watch_reg_[size_t(n)];
        const bool enabled = wp.ctrl & kWatchEnable;
        const bool kind = is_write ? (wp.ctrl & kWatchWrites) != 0 : (wp.ctrl & kWatchReads) != 0;
        const bool owner = rec.owner_dbg ? (wp.ctrl & kWatchDbg) != 0 : (wp.ctrl & kWatchCore) != 0;
        const bool addr = ((rec.addr ^ wp.addr) & wp.amask & addr_mask_) == 0;
        const bool data = wp.dmask == 0 || (is_write && ((rec.wdata ^ wp.data) & wp.dmask) == 0);
        if (enabled && kind && owner && addr && data) hits |= uint8_t(1u << n);
    }
    return hits;
}

// Trace capture filter, with TRACE_CFG as registered in the record's cycle. The faults
// mode takes the code field alone: a watch hit is known only in the next cycle.
bool KgModelImpl::filter_passes(uint32_t trace_cfg, const Record& rec) const {
    switch (trace_cfg & 0x3u) {
        case kFilterAll: return true;
        case kFilterWrites: return rec.we != 0;
        case kFilterFaults: return rec.code != kFaultNone;
        case kFilterOwner: return rec.owner_dbg == (((trace_cfg >> 2) & 1u) != 0);
        default: return true;
    }
}

// Trace read-out: entry index 0 is the oldest; an index not below the count reads zero.
uint32_t KgModelImpl::trace_read(uint32_t index, uint32_t word) const {
    const uint32_t depth = uint32_t(params_.trace_depth);
    if (index >= trace_count_reg_ || word > 2) return 0;
    const uint32_t slot = (trace_ptr_reg_ + depth - trace_count_reg_ + index) % depth;
    return trace_store_[slot][word];
}

void KgModelImpl::trace_store(const Record& rec) {
    const uint32_t depth = uint32_t(params_.trace_depth);
    trace_store_[trace_ptr_reg_] = rec.words();
    trace_ptr_reg_ = (trace_ptr_reg_ + 1) % depth;
    trace_count_reg_ = std::min(trace_count_reg_ + 1, depth);
}

// Register window (kg_regs), read side of the access of this cycle.
uint32_t KgModelImpl::reg_read(uint8_t offset, bool& decode_err) const {
    decode_err = false;
    switch (offset) {
        case kRegId: return kIdValue;
        case kRegConfig0:
            return uint32_t(params_.addr_w) | (uint32_t(params_.ram_bytes_log2) << 8) |
                   (uint32_t(params_.trace_depth) << 16);
        case kRegConfig1: return uint32_t(params_.timeout);
        case kRegProtect:
            return (params_.protect_top & 0x7FFFFFFFu) | (uint32_t(protect_armed_reg_) << 31);
        case kRegFaultStatus: return uint32_t(fault_reg_) | (sticky_reg_ & kFaultMaskBits);
        case kRegFaultInfo:
            return fault_reg_ ? (uint32_t(first_code_reg_) | (uint32_t(first_owner_reg_) << 3) |
                                 (uint32_t(first_we_reg_) << 4))
                              : 0;
        case kRegFaultAddr: return fault_reg_ ? first_addr_reg_ : 0;
        case kRegFaultTime: return fault_reg_ ? first_time_reg_ : 0;
        case kRegFaultCount: return fault_count_reg_;
        case kRegMaxWait: return max_wait_reg_;
        case kRegFaultMask: return fault_mask_reg_ & kFaultMaskBits;
        case kRegTraceCtrl:
            return uint32_t(trace_state_reg_ == TraceState::Frozen) |
                   (uint32_t(trace_state_reg_ == TraceState::PostTrigger) << 1) |
                   (trace_count_reg_ << 8);
        case kRegCycle: return cycle_count_reg_;
        case kRegConfig2: return kConfig2Value;
        case kRegTimeoutLimit: return wd_limit_reg_;
        case kRegTraceCfg: return trace_cfg_reg_;
        case kRegWatchStatus: return watch_status_reg_;
        default: break;
    }
    if (offset >= kRegWinBase && offset < kRegWinBase + 3 * kWindows) {
        const Window& win = win_reg_[size_t((offset - kRegWinBase) / 3)];
        switch ((offset - kRegWinBase) % 3) {
            case 0: return uint32_t(win.enable) | (uint32_t(win.lock) << 1);
            case 1: return win.base;
            default: return win.limit;
        }
    }
    if (offset >= kRegWatchBase && offset < kRegWatchBase + 5 * kWatchpoints) {
        const Watchpoint& wp = watch_reg_[size_t((offset - kRegWatchBase) / 5)];
        switch ((offset - kRegWatchBase) % 5) {
            case 0: return wp.ctrl;
            case 1: return wp.addr;
            case 2: return wp.amask;
            case 3: return wp.data;
            default: return wp.dmask;
        }
    }
    if (offset >= kRegCountBase && offset <= kRegLastMapped)
        return counter_reg_[size_t(offset - kRegCountBase)];
    if (offset >= kRegTraceBase) {
        const uint32_t rel = uint32_t(offset - kRegTraceBase);
        if ((rel >> 2) < uint32_t(params_.trace_depth)) return trace_read(rel >> 2, rel & 3u);
    }
    decode_err = true;
    return 0;
}

// Register window, write side: a mapped full-word write of the slot cycle, at its edge.
// TRACE_CTRL acts through the trace strobes and the counters' clears are applied by step().
void KgModelImpl::reg_write(uint8_t offset, uint32_t wdata) {
    switch (offset) {
        case kRegFaultStatus:
            if (wdata & 1u) fault_reg_ = false;
            sticky_reg_ &= uint8_t(~(wdata & kFaultMaskBits));
            return;
        case kRegFaultCount: fault_count_reg_ = 0; return;
        case kRegMaxWait: max_wait_reg_ = 0; return;
        case kRegFaultMask: fault_mask_reg_ = uint8_t(wdata & kFaultMaskBits); return;
        case kRegTimeoutLimit:
            // A value outside 2 .. TIMEOUT, bits 31:9 included, is ignored.
            if (wdata >= 2 && wdata <= uint32_t(params_.timeout)) wd_limit_reg_ = wdata;
            return;
        case kRegTraceCfg: trace_cfg_reg_ = wdata & (0x7u | (post_mask_ << 8)); return;
        case kRegWatchStatus: watch_status_reg_ &= uint8_t(~wdata & 0x3u); return;
        default: break;
    }
    if (offset >= kRegWinBase && offset < kRegWinBase + 3 * kWindows) {
        Window& win = win_reg_[size_t((offset - kRegWinBase) / 3)];
        if (win.lock) return;  // read-only until reset
        switch ((offset - kRegWinBase) % 3) {
            case 0:
                win.enable = (wdata & kWinCtrlEnable) != 0;
                win.lock = (wdata & kWinCtrlLock) != 0;
                return;
            case 1: win.base = wdata & bound_mask_; return;
            default: win.limit = wdata & bound_mask_; return;
        }
    }
    if (offset >= kRegWatchBase && offset < kRegWatchBase + 5 * kWatchpoints) {
        Watchpoint& wp = watch_reg_[size_t((offset - kRegWatchBase) / 5)];
        switch ((offset - kRegWatchBase) % 5) {
            case 0: wp.ctrl = wdata & kWatchCtrlBits; return;
            case 1: wp.addr = wdata & addr_mask_; return;
            case 2: wp.amask = wdata & addr_mask_; return;
            case 3: wp.data = wdata; return;
            default: wp.dmask = wdata; return;
        }
    }
}

Comb KgModelImpl::comb(const KgInputs& raw) const {
    Comb c;
    const uint32_t aw = uint32_t(params_.addr_w);
    const uint32_t core_addr = raw.core_addr & addr_mask_;
    const uint8_t core_we = raw.core_we & 0xF;
    const uint32_t dbg_addr = raw.dbg_addr & addr_mask_;
    const uint8_t dbg_we = raw.dbg_we & 0xF;

    // Hold rule and once-per-request (kg_req_check).
    const Classify core_cls = classify(core_addr, core_we, protect_armed_reg_);
    // A paused write (held enables not zero, legal or not) holds its data too; the data
    // of a paused read is not compared.
    const bool held_write = chk_held_we_reg_ != 0;
    const bool same_data = !held_write || raw.core_wdata == chk_held_wdata_reg_;
    const bool continuation = chk_paused_reg_ && raw.core_req && core_addr == chk_held_addr_reg_ &&
                              core_we == chk_held_we_reg_ && same_data;
    c.creq_hold_break = chk_paused_reg_ && !continuation;
    c.creq_first = raw.core_req && !continuation;
    if (continuation)
        c.creq_code = chk_held_code_reg_;
    else if (c.creq_hold_break || chk_drop_pending_reg_)
        c.creq_code = kFaultProtocol;
    else
        c.creq_code = core_cls.code;
    c.creq_valid = raw.core_req;
    c.creq_addr = core_addr;
    c.creq_we_orig = core_we;
    c.creq_we = c.creq_code == kFaultNone ? core_we : 0;
    c.creq_wdata = raw.core_wdata;

    // Watchdog and abort: abort_now from the registered count and the registered limit.
    c.abort_now = wd_count_reg_ >= wd_limit_reg_;
    // The wait field is the count itself: TIMEOUT <= 511 keeps it within 9 bits.
    c.wait_count = wd_count_reg_;

    // Arbiter: lock, then choice.
    c.dreq_valid = slot_valid_reg_ && slot_kind_reg_ == SlotKind::Memory;
    if (arb_lock_reg_)
        c.owner_dbg = arb_prev_owner_dbg_reg_;
    else if (c.dreq_valid && c.creq_valid)
        c.owner_dbg = !arb_prev_owner_dbg_reg_;
    else
        c.owner_dbg = c.dreq_valid;
    const bool owner_req = c.owner_dbg ? c.dreq_valid : c.creq_valid;
    KgOutputs& out = c.out;
    out.mem_req = owner_req && !c.abort_now;
    out.mem_addr = c.owner_dbg ? slot_addr_reg_ : c.creq_addr;
    out.mem_wdata = c.owner_dbg ? slot_wdata_reg_ : c.creq_wdata;
    out.mem_we = out.mem_req ? (c.owner_dbg ? slot_we_reg_ : c.creq_we) : 0;
    const bool transfer = out.mem_req && raw.mem_grant;
    c.core_grant = !c.owner_dbg && c.creq_valid && (transfer || c.abort_now);
    c.dbg_done = c.owner_dbg && c.dreq_valid && (transfer || c.abort_now);
    out.core_grant = c.core_grant;
    out.core_pause = raw.core_req && !c.core_grant;
    out.core_rdata = arb_core_dphase_reg_ ? raw.mem_rdata : 0;

    // Transaction record at completion; fev_a from a record with a non-zero code.
    c.rec_valid = c.core_grant || c.dbg_done;
    Record& rec = c.rec;
    rec.addr = out.mem_addr;
    rec.timed_out = c.abort_now;
    rec.owner_dbg = c.owner_dbg;
    rec.wdata = out.mem_wdata;
    rec.we = c.owner_dbg ? slot_we_reg_ : c.creq_we_orig;
    rec.code = c.owner_dbg ? kFaultNone : c.creq_code;
    if (c.abort_now && rec.code == kFaultNone) rec.code = kFaultTimeout;
    rec.wait = c.wait_count;
    rec.timestamp = cycle_count_reg_ & 0xFFFFu;
    c.fev_a.valid = c.rec_valid && rec.code != kFaultNone;
    c.fev_a.code = rec.code;
    c.fev_a.owner_dbg = rec.owner_dbg;
    c.fev_a.addr = rec.addr;
    c.fev_a.we = rec.we;

    // Watchpoints: this cycle's record is compared with the watch registers of this
    // cycle and the result registered; the WATCH event of this cycle is the registered
    // hit on the previous cycle's record, one event for one or two hits.
    c.watch_compare = c.rec_valid ? watch(rec) : 0;
    c.watch_hit = watch_hit_reg_;
    c.fev_w.valid = watch_hit_reg_ != 0;
    if (c.fev_w.valid) {
        c.fev_w.code = kFaultWatch;
        c.fev_w.owner_dbg = watch_owner_dbg_reg_;
        c.fev_w.addr = watch_addr_reg_;
        c.fev_w.we = watch_we_reg_;
    }

    // Bring-up port: accept and the request decision of the accept cycle. The grant is
    // low while rst is high, so a host never sees a request taken at a reset edge.
    out.dbg_grant = !raw.rst && !slot_valid_reg_ && !arb_dbg_dphase_reg_;
    c.accept = raw.dbg_req && out.dbg_grant;
    const uint32_t dbg_window = (dbg_addr >> (aw - 3)) & 0x7u;
    c.accept_kind = SlotKind::Local;
    c.accept_resp = kRespOkay;
    c.accept_code = kFaultNone;
    if (dbg_window == kWindowRam) {
        const Classify dbg_cls = classify(dbg_addr, dbg_we, protect_armed_reg_);
        c.accept_code = dbg_cls.code;
        switch (dbg_cls.code) {
            case kFaultIllegalBe: c.accept_resp = kRespBlocked; break;
            case kFaultAlias: c.accept_resp = kRespDecode; break;
            case kFaultProtected: c.accept_resp = kRespBlocked; break;
            default: c.accept_kind = SlotKind::Memory; break;
        }
    } else if (dbg_window == kWindowRegs) {
        const uint32_t middle = (dbg_addr >> 8) & ((1u << (aw - 3 - 8)) - 1u);
        if (middle != 0)
            c.accept_resp = kRespDecode;
        else if (dbg_we != 0 && dbg_we != kEnablesFull)
            c.accept_resp = kRespBlocked;
        else
            c.accept_kind = SlotKind::Register;
    } else {
        c.accept_resp = kRespDecode;
    }

    // Slot served in its first cycle: local answer, register access, refused fault event.
    const bool serve_local = slot_valid_reg_ && slot_kind_reg_ == SlotKind::Local;
    c.reg_valid = slot_valid_reg_ && slot_kind_reg_ == SlotKind::Register;
    c.reg_write = c.reg_valid && slot_we_reg_ == kEnablesFull;
    c.reg_offset = uint8_t(slot_addr_reg_ & 0xFFu);
    c.reg_rdata = reg_read(c.reg_offset, c.reg_decode_err);
    const bool reg_write_mapped = c.reg_write && !c.reg_decode_err;
    c.trace_rearm = reg_write_mapped && c.reg_offset == kRegTraceCtrl &&
                    (slot_wdata_reg_ & kTraceCtrlRearm);
    c.trace_freeze = reg_write_mapped && c.reg_offset == kRegTraceCtrl &&
                     (slot_wdata_reg_ & kTraceCtrlFreeze);
    c.fev_b.valid = serve_local && slot_code_reg_ != kFaultNone;
    c.fev_b.code = slot_code_reg_;
    c.fev_b.owner_dbg = true;
    c.fev_b.addr = slot_addr_reg_;
    c.fev_b.we = slot_we_reg_;

    // Response register input: slot answers in cycle 1, memory kind after its data phase.
    if (serve_local) {
        c.resp_valid_next = true;
        c.resp_code_next = slot_resp_reg_;
    } else if (c.reg_valid) {
        c.resp_valid_next = true;
        c.resp_code_next = c.reg_decode_err ? kRespDecode : kRespOkay;
        c.resp_rdata_next = (!c.reg_decode_err && !c.reg_write) ? c.reg_rdata : 0;
    } else if (arb_dbg_dphase_reg_) {
        c.resp_valid_next = true;
        c.resp_code_next = arb_dbg_dphase_abort_reg_ ? kRespTimeout : kRespOkay;
        c.resp_rdata_next =
            (!arb_dbg_dphase_abort_reg_ && !arb_dbg_dphase_write_reg_) ? raw.mem_rdata : 0;
    }
    out.dbg_rvalid = resp_valid_reg_;
    out.dbg_rdata = resp_valid_reg_ ? resp_rdata_reg_ : 0;
    out.dbg_rresp = resp_valid_reg_ ? resp_code_reg_ : 0;

    out.fault = fault_reg_;
    out.fault_code = fault_reg_ ? first_code_reg_ : 0;
    out.trace_frozen = trace_state_reg_ == TraceState::Frozen;
    return c;
}

void KgModelImpl::reset() {
    sync_meta_reg_ = false;
    sync_out_reg_ = false;
    protect_armed_reg_ = false;
    cycle_count_reg_ = 0;
    chk_paused_reg_ = false;
    chk_drop_pending_reg_ = false;
    arb_lock_reg_ = false;
    arb_prev_owner_dbg_reg_ = false;
    arb_core_dphase_reg_ = false;
    arb_dbg_dphase_reg_ = false;
    arb_dbg_dphase_abort_reg_ = false;
    arb_dbg_dphase_write_reg_ = false;
    wd_count_reg_ = 0;
    wd_limit_reg_ = uint32_t(params_.timeout);
    slot_valid_reg_ = false;
    resp_valid_reg_ = false;
    fault_reg_ = false;
    sticky_reg_ = 0;
    fault_count_reg_ = 0;
    max_wait_reg_ = 0;
    fault_mask_reg_ = kFaultMaskReset;
    trace_cfg_reg_ = 0;
    win_reg_.fill(Window());
    watch_reg_.fill(Watchpoint());
    watch_status_reg_ = 0;
    watch_hit_reg_ = 0;
    counter_reg_.fill(0);
    trace_ptr_reg_ = 0;
    trace_count_reg_ = 0;
    trace_state_reg_ = TraceState::Armed;
    trace_post_left_reg_ = 0;
}

void KgModelImpl::step(const KgInputs& raw) {
    if (raw.rst) {
        reset();
        return;
    }
    const Comb c = comb(raw);
    const KgOutputs& out = c.out;
    // State read below is as registered in this cycle; copies keep it from the writes.
    const uint8_t mask_this_cycle = fault_mask_reg_;
    const uint32_t trace_cfg_this_cycle = trace_cfg_reg_;

    // kg_sync2 and the sticky protection latch.
    protect_armed_reg_ = protect_armed_reg_ || sync_out_reg_;
    sync_out_reg_ = sync_meta_reg_;
    sync_meta_reg_ = raw.boot_done;

    // kg_req_check: register the paused request; drop pending until the next request.
    const bool paused = raw.core_req && !c.core_grant;
    if (paused) {
        chk_held_addr_reg_ = c.creq_addr;
        chk_held_we_reg_ = c.creq_we_orig;
        chk_held_wdata_reg_ = c.creq_wdata;
        chk_held_code_reg_ = c.creq_code;
    }
    chk_paused_reg_ = paused;
    if (raw.core_req)
        chk_drop_pending_reg_ = false;
    else if (c.creq_hold_break)
        chk_drop_pending_reg_ = true;

    // kg_watchdog: the count; the limit is written with the other registers below.
    wd_count_reg_ = (out.mem_req && !raw.mem_grant) ? ((wd_count_reg_ + 1) & count_mask_) : 0;

    // kg_arbiter: lock, previous owner, data phases.
    arb_lock_reg_ = out.mem_req && !raw.mem_grant;
    arb_prev_owner_dbg_reg_ = c.owner_dbg;
    arb_core_dphase_reg_ = c.core_grant && !c.abort_now;
    arb_dbg_dphase_write_reg_ = c.dbg_done ? slot_we_reg_ != 0 : arb_dbg_dphase_write_reg_;
    arb_dbg_dphase_abort_reg_ = c.dbg_done ? c.abort_now : arb_dbg_dphase_abort_reg_;
    arb_dbg_dphase_reg_ = c.dbg_done;

    // kg_dbg_port: slot and response.
    if (c.accept) {
        slot_valid_reg_ = true;
        slot_kind_reg_ = c.accept_kind;
        slot_resp_reg_ = c.accept_resp;
        slot_code_reg_ = c.accept_kind == SlotKind::Local ? c.accept_code : kFaultNone;
        slot_addr_reg_ = raw.dbg_addr & addr_mask_;
        slot_we_reg_ = raw.dbg_we & 0xF;
        slot_wdata_reg_ = raw.dbg_wdata;
    } else if (slot_valid_reg_ && (slot_kind_reg_ != SlotKind::Memory || c.dbg_done)) {
        slot_valid_reg_ = false;
    }
    resp_valid_reg_ = c.resp_valid_next;
    resp_rdata_reg_ = c.resp_rdata_next;
    resp_code_reg_ = c.resp_code_next;

    // Registers and fault logger: this cycle's writes act first, then, in record order,
    // fev_w (the previous cycle's record), fev_a, fev_b.
    // Reporting and the trace trigger use the mask as registered in this cycle.
    const bool write_mapped = c.reg_write && !c.reg_decode_err;
    if (write_mapped) reg_write(c.reg_offset, slot_wdata_reg_);
    const auto reported = [mask_this_cycle](const FaultEvent& event) {
        return event.valid && ((mask_this_cycle >> event.code) & 1u) != 0;
    };
    for (const FaultEvent* event : {&c.fev_w, &c.fev_a, &c.fev_b}) {
        if (!reported(*event)) continue;
        if (!fault_reg_) {
            fault_reg_ = true;
            first_code_reg_ = event->code;
            first_owner_reg_ = event->owner_dbg;
            first_addr_reg_ = event->addr;
            first_we_reg_ = event->we;
            first_time_reg_ = cycle_count_reg_;
        }
        sticky_reg_ |= uint8_t(1u << event->code);
        fault_count_reg_ = std::min(fault_count_reg_ + 1, kFaultCountMax);
    }
    if (c.rec_valid) max_wait_reg_ = std::max(max_wait_reg_, c.rec.wait);
    // WATCH_STATUS sets at the edge ending the cycle after the record, after a clear.
    watch_status_reg_ |= c.watch_hit;
    // kg_watch: register this cycle's compare; the record fields are data.
    watch_hit_reg_ = c.watch_compare;
    if (c.watch_compare != 0) {
        watch_owner_dbg_reg_ = c.rec.owner_dbg;
        watch_addr_reg_ = c.rec.addr;
        watch_we_reg_ = c.rec.we;
    }

    // kg_counters: a clear (any write to the offset) acts first, then this cycle's event.
    const bool blocked_code = c.rec.code == kFaultProtocol || c.rec.code == kFaultIllegalBe ||
                              c.rec.code == kFaultAlias || c.rec.code == kFaultProtected;
    const bool events[kCounters] = {
        c.rec_valid && !c.rec.owner_dbg && !c.rec.timed_out,
        out.core_pause,
        c.rec_valid && c.rec.owner_dbg,
        c.rec_valid && c.rec.timed_out,
        c.rec_valid && c.rec.we != 0 && blocked_code,
    };
    for (int k = 0; k < kCounters; ++k) {
        uint32_t& count = counter_reg_[size_t(k)];
        if (write_mapped && c.reg_offset == kRegCountBase + k) count = 0;
        if (events[k] && count != kCounterMax) ++count;
    }

    // kg_trace: a re-arm wins; an armed trace stores a passing record or one whose own code
    // triggers, then takes a trigger (that record's fev_a, or a reported fev_w or fev_b);
    // a post-trigger trace stores the next N passing records; freeze-now last.
    const bool record_trigger = reported(c.fev_a);
    const bool trigger = record_trigger || reported(c.fev_w) || reported(c.fev_b);
    const bool passes = c.rec_valid && filter_passes(trace_cfg_this_cycle, c.rec);
    if (c.trace_rearm) {
        trace_ptr_reg_ = 0;
        trace_count_reg_ = 0;
        trace_state_reg_ = TraceState::Armed;
        trace_post_left_reg_ = 0;
    } else if (trace_state_reg_ == TraceState::Armed) {
        if (passes || (c.rec_valid && record_trigger)) trace_store(c.rec);
        if (trigger) {
            const uint32_t post = (trace_cfg_this_cycle >> 8) & post_mask_;
            trace_state_reg_ = post == 0 ? TraceState::Frozen : TraceState::PostTrigger;
            trace_post_left_reg_ = post;
        }
    } else if (trace_state_reg_ == TraceState::PostTrigger) {
        if (passes) {
            trace_store(c.rec);
            if (--trace_post_left_reg_ == 0) trace_state_reg_ = TraceState::Frozen;
        }
    }
    if (c.trace_freeze) {
        trace_state_reg_ = TraceState::Frozen;
        trace_post_left_reg_ = 0;
    }

    cycle_count_reg_ = cycle_count_reg_ + 1;
}

// Reset and idle: the idle condition.
bool KgModelImpl::idle() const {
    return !slot_valid_reg_ && wd_count_reg_ == 0 && !arb_core_dphase_reg_ &&
           !arb_dbg_dphase_reg_ && !resp_valid_reg_ && !fault_reg_ && trace_count_reg_ == 0 &&
           trace_state_reg_ == TraceState::Armed;
}

KgModel::KgModel(const KgParams& params) : impl_(new KgModelImpl(params)) {}
KgModel::~KgModel() { delete impl_; }
KgOutputs KgModel::eval(const KgInputs& in) const { return impl_->comb(in).out; }
void KgModel::step(const KgInputs& in) { impl_->step(in); }
bool KgModel::idle() const { return impl_->idle(); }
