// Reference model of kite_jtag (kite-jtag JTAG loader: specification), edge by edge:
// rising tck for the controller, shift registers and the ack and lost synchronizers, falling tck
// for the instruction, the request holder and TDO, rising clk for the master side.
#include "jtag_model.h"

namespace jtag {

int tap_next(int state, bool tms) {
    switch (state) {
    case kTestLogicReset: return tms ? kTestLogicReset : kRunTestIdle;
    case kRunTestIdle: return tms ? kSelectDr : kRunTestIdle;
    case kSelectDr: return tms ? kSelectIr : kCaptureDr;
    case kCaptureDr: return tms ? kExit1Dr : kShiftDr;
    case kShiftDr: return tms ? kExit1Dr : kShiftDr;
    case kExit1Dr: return tms ? kUpdateDr : kPauseDr;
    case kPauseDr: return tms ? kExit2Dr : kPauseDr;
    case kExit2Dr: return tms ? kUpdateDr : kShiftDr;
    case kUpdateDr: return tms ? kSelectDr : kRunTestIdle;
    case kSelectIr: return tms ? kTestLogicReset : kCaptureIr;
    case kCaptureIr: return tms ? kExit1Ir : kShiftIr;
    case kShiftIr: return tms ? kExit1Ir : kShiftIr;
    case kExit1Ir: return tms ? kUpdateIr : kPauseIr;
    case kPauseIr: return tms ? kExit2Ir : kPauseIr;
    case kExit2Ir: return tms ? kUpdateIr : kShiftIr;
    case kUpdateIr: return tms ? kSelectDr : kRunTestIdle;
    }
    return kTestLogicReset;
}

const char* tap_name(int state) {
    static const char* const names[16] = {
        "Exit2-DR", "Exit1-DR", "Shift-DR", "Pause-DR", "Select-IR-Scan", "Update-DR",
        "Capture-DR", "Select-DR-Scan", "Exit2-IR", "Exit1-IR", "Shift-IR", "Pause-IR",
        "Run-Test/Idle", "Update-IR", "Capture-IR", "Test-Logic-Reset"};
    return names[state & 15];
}

int dr_length(uint32_t instruction) {
    switch (instruction) {
    case kInsnIdcode: return kLenIdcode;
    case kInsnAccess: return kLenAccess;
    case kInsnStream: return kLenStream;
    case kInsnStatus: return kLenStatus;
    case kInsnSysctl: return kLenSysctl;
    default: return kLenBypass;
    }
}

static u128 mask_bits(int width) { return width >= 128 ? ~u128(0) : ((u128(1) << width) - 1); }

u128 access_value(uint32_t op, uint32_t we, uint32_t addr, uint32_t wdata) {
    return u128(op & 3) | (u128(we & 15) << 2) | (u128(addr & 0x3FFFFFFFu) << 6) | (u128(wdata) << 36);
}

u128 stream_value(uint32_t wdata) { return u128(wdata) << 6; }

Captured decode_access(u128 bits) {
    Captured cap;
    cap.state = uint32_t(bits & 3);
    cap.resp = uint32_t((bits >> 2) & 3);
    cap.overrun = (bits >> 4) & 1;
    cap.error = (bits >> 5) & 1;
    cap.addr = uint32_t((bits >> 6) & 0x3FFFFFFFu);
    cap.data = uint32_t((bits >> 36) & 0xFFFFFFFFu);
    return cap;
}

Captured decode_stream(u128 bits) {
    Captured cap = decode_access(bits & 0x3F);
    cap.addr = 0;
    cap.data = uint32_t((bits >> 6) & 0xFFFFFFFFu);
    return cap;
}

StatusBits decode_status(uint32_t bits) {
    StatusBits status;
    status.overrun = (bits >> kStatOverrun) & 1;
    status.error = (bits >> kStatError) & 1;
    status.error_code = (bits >> kStatErrorCode) & 3;
    status.lost = (bits >> kStatLost) & 1;
    status.tap_reset = (bits >> kStatTapReset) & 1;
    status.busy = (bits >> kStatBusy) & 1;
    status.count = (bits >> kStatCount) & 0xFFFF;
    status.sys_status = (bits >> kStatSysStatus) & 0xFF;
    return status;
}

SysctlBits decode_sysctl(uint32_t bits) {
    SysctlBits sysctl;
    sysctl.core_reset = (bits >> kSysctlCoreReset) & 1;
    sysctl.sys_status = (bits >> kSysctlStatus) & 0xFF;
    sysctl.other = bits & 0xFE;
    return sysctl;
}

uint32_t sysctl_value(bool set, bool clear) { return (uint32_t(set) << kSysctlSet) | (uint32_t(clear) << kSysctlClear); }

void Model::reset_tck_side() {
    tap_state_ = kTestLogicReset;
    instruction_ = kInsnIdcode;
    tdo_ = false;
    tdo_oe_ = false;
    req_level_ = false;
    answer_taken_ = false;
    dir_ = kOpNone;
    acc_state_ = kAccNone;
    acc_resp_ = 0;
    acc_rdata_ = 0;
    overrun_ = false;
    error_ = false;
    error_code_ = 0;
    lost_ = false;
    tap_reset_ = true;
    count_ = 0;
    core_reset_ = false;
}

// The synchronizer flops reset on tap_rst only (Test-Logic-Reset leaves them running).
void Model::reset_tck_syncs() {
    ack_sync1_ = false;
    ack_sync2_ = false;
    lost_sync1_ = false;
    lost_sync2_ = false;
    status_sync1_ = 0;
    status_sync2_ = 0;
}

// The response registers are data registers: a reset leaves them as they are.
void Model::reset_clk_side() {
    req_sync1_ = false;
    req_sync2_ = false;
    mst_state_ = kFlush;
    flush_count_ = 0;
    abandon_ = false;
    m_req_ = false;
    ack_ = false;
    lost_line_ = false;
}

void Model::force_tap_reset_state() {
    rst_ff1_ = true;
    rst_ff2_ = true;
    reset_tck_side();
    ack_sync1_ = ack_;
    ack_sync2_ = ack_;
    lost_sync1_ = lost_line_;
    lost_sync2_ = lost_line_;
    // Five rising edges have passed: the status synchronizers hold the levels.
    status_sync1_ = sys_status_in_;
    status_sync2_ = sys_status_in_;
}

void Model::trst(bool trst_n) {
    trst_n_ = trst_n;
    if (!trst_n) {
        rst_ff1_ = false;
        rst_ff2_ = false;
        reset_tck_side();
        reset_tck_syncs();
    }
}

uint32_t Model::cap_status6() const {
    return (acc_state_ & 3) | ((acc_resp_ & 3) << 2) | (uint32_t(overrun_) << 4) | (uint32_t(error_) << 5);
}

uint32_t Model::status_value() const {
    const bool busy = in_flight();
    return (uint32_t(overrun_) << kStatOverrun) | (uint32_t(error_) << kStatError) |
           ((error_code_ & 3) << kStatErrorCode) | (uint32_t(lost_) << kStatLost) |
           (uint32_t(tap_reset_) << kStatTapReset) | (uint32_t(busy) << kStatBusy) |
           ((count_ & 0xFFFF) << kStatCount) | (status_sync2_ << kStatSysStatus);
}

u128 Model::capture_value() const {
    const uint32_t addr = acc_state_ == kAccNone ? 0 : req_addr_;
    const uint32_t data = acc_state_ == kAccDone ? acc_rdata_ : 0;
    switch (instruction_) {
    case kInsnIdcode: return params_.idcode;
    case kInsnAccess: return u128(cap_status6()) | (u128(addr) << 6) | (u128(data) << 36);
    case kInsnStream: return u128(cap_status6()) | (u128(data) << 6);
    case kInsnStatus: return status_value();
    case kInsnSysctl: return (uint32_t(core_reset_) << kSysctlCoreReset) | (status_sync2_ << kSysctlStatus);
    default: return 0;
    }
}

void Model::tck_rise(bool tms, bool tdi) {
    const bool in_reset = !rst_ff2_;
    if (trst_n_) {
        rst_ff2_ = rst_ff1_;
        rst_ff1_ = true;
    }
    if (in_reset) {
        tap_state_ = kTestLogicReset;
        reset_tck_syncs();
        return;
    }
    const int len = dr_length(instruction_);
    switch (tap_state_) {
    case kCaptureIr: ir_shift_ = kIrCapture; break;
    case kShiftIr: ir_shift_ = (ir_shift_ >> 1) | (uint32_t(tdi) << (kIrW - 1)); break;
    case kCaptureDr: dr_shift_ = capture_value() & mask_bits(len); break;
    case kShiftDr:
        dr_shift_ = ((dr_shift_ >> 1) & mask_bits(len - 1)) | (u128(tdi) << (len - 1));
        break;
    default: break;
    }
    ack_sync2_ = ack_sync1_;
    ack_sync1_ = ack_;
    lost_sync2_ = lost_sync1_;
    lost_sync1_ = lost_line_;
    status_sync2_ = status_sync1_;
    status_sync1_ = sys_status_in_;
    tap_state_ = tap_next(tap_state_, tms);
}

void Model::tck_fall() {
    if (!rst_ff2_) {
        reset_tck_side();
        reset_tck_syncs();
        return;
    }
    const int state = tap_state_;
    tdo_oe_ = state == kShiftIr || state == kShiftDr;
    tdo_ = state == kShiftIr ? (ir_shift_ & 1) : state == kShiftDr ? bool(dr_shift_ & 1) : false;
    if (state == kTestLogicReset) {
        reset_tck_side();
        return;
    }
    if (state == kUpdateIr) instruction_ = ir_shift_ & 31;

    // SYSCTL: set, clear, or (both or neither) unchanged; independent of the access path.
    if (state == kUpdateDr && instruction_ == kInsnSysctl) {
        const bool set = (dr_shift_ >> kSysctlSet) & 1;
        const bool clear = (dr_shift_ >> kSysctlClear) & 1;
        if (set && !clear) core_reset_ = true;
        if (clear && !set) core_reset_ = false;
    }
    const bool was_in_flight = in_flight();
    // STATUS clears act on the flags as they stood; the events of this edge follow.
    if (state == kUpdateDr && instruction_ == kInsnStatus) {
        const uint32_t bits = uint32_t(dr_shift_);
        if ((bits >> kStatOverrun) & 1) overrun_ = false;
        if ((bits >> kStatError) & 1) {
            error_ = false;
            error_code_ = 0;
        }
        if ((bits >> kStatLost) & 1) lost_ = false;
        if ((bits >> kStatTapReset) & 1) tap_reset_ = false;
        if ((bits >> kStatCountClear) & 1) count_ = 0;
    }
    // Response: the answer on ack first (the response registers hold it), else lost.
    answer_taken_ = req_level_ && (ack_sync2_ || lost_sync2_);
    if (req_level_ && ack_sync2_) {
        req_level_ = false;
        acc_state_ = kAccDone;
        acc_resp_ = resp_code_ & 3;
        acc_rdata_ = resp_rdata_;
        count_ = (count_ + 1) & 0xFFFF;
        if (acc_resp_ != kRespOkay) {
            error_ = true;
            error_code_ = acc_resp_;
        }
    } else if (req_level_ && lost_sync2_) {
        req_level_ = false;
        acc_state_ = kAccLost;
        acc_resp_ = 0;
        acc_rdata_ = 0;
        lost_ = true;
    }
    // STREAM capture of an access still pending.
    if (state == kCaptureDr && instruction_ == kInsnStream && acc_state_ == kAccBusy) overrun_ = true;
    // Launch requests.
    if (state == kUpdateDr) {
        bool request = false;
        uint32_t addr = 0, we = 0, wdata = 0, dir = dir_;
        const uint32_t addr_mask = params_.addr_w >= 32 ? 0xFFFFFFFFu : ((1u << params_.addr_w) - 1u);
        if (instruction_ == kInsnAccess) {
            const uint32_t op = uint32_t(dr_shift_ & 3);
            if (op == kOpRead || op == kOpWrite) {
                request = true;
                dir = op;
                we = op == kOpWrite ? uint32_t((dr_shift_ >> 2) & 15) : 0;
                addr = uint32_t((dr_shift_ >> 6) & 0x3FFFFFFFu) & addr_mask;
                wdata = uint32_t((dr_shift_ >> 36) & 0xFFFFFFFFu);
            }
        } else if (instruction_ == kInsnStream && dir_ != kOpNone) {
            request = true;
            addr = (req_addr_ + 1) & addr_mask;
            we = req_we_;
            wdata = uint32_t((dr_shift_ >> 6) & 0xFFFFFFFFu);
        }
        if (request) {
            if (was_in_flight) {
                overrun_ = true;
            } else if (!overrun_) {
                req_level_ = true;
                req_addr_ = addr;
                req_we_ = we;
                req_wdata_ = wdata;
                dir_ = dir;
                acc_state_ = kAccBusy;
                acc_resp_ = 0;
                acc_rdata_ = 0;
            }
        }
    }
}

void Model::clk_rise(bool rst, bool grant, bool rvalid, uint32_t rdata, uint32_t rresp) {
    const bool req_sync = req_sync2_;
    // The request's two flops shift at every edge, rst or not.
    core_rst2_ = core_rst1_;
    core_rst1_ = core_reset_;
    if (rst) {
        req_sync1_ = false;
        req_sync2_ = false;
        reset_clk_side();
        return;
    }
    req_sync2_ = req_sync1_;
    req_sync1_ = req_level_;
    switch (mst_state_) {
    case kFlush:
        if (flush_count_ == kFlushCycles - 1) {
            mst_state_ = kResync;
        } else {
            ++flush_count_;
        }
        break;
    case kResync:
        // A waiting request whose fate the reset made the master forget: answered on
        // the lost line, with no bus access and the response registers untouched.
        if (req_sync) {
            lost_line_ = true;
            mst_state_ = kLost;
        } else {
            mst_state_ = kIdle;
        }
        break;
    case kIdle:
        if (req_sync) {
            m_addr_ = req_addr_;
            m_we_ = req_we_;
            m_wdata_ = req_wdata_;
            m_req_ = true;
            abandon_ = false;
            mst_state_ = kIssue;
        }
        break;
    case kIssue:
        if (!req_sync) abandon_ = true;
        if (grant) {
            m_req_ = false;
            mst_state_ = kWaitResp;
        }
        break;
    case kWaitResp: {
        const bool abandoned = abandon_ || !req_sync;
        abandon_ = abandoned;
        if (rvalid) {
            if (abandoned) {
                abandon_ = false;
                mst_state_ = kIdle;
            } else {
                resp_rdata_ = rdata;
                resp_code_ = rresp & 3;
                ack_ = true;
                mst_state_ = kAck;
            }
        }
        break;
    }
    case kAck:
        if (!req_sync) {
            ack_ = false;
            mst_state_ = kIdle;
        }
        break;
    case kLost:
        if (!req_sync) {
            lost_line_ = false;
            mst_state_ = kIdle;
        }
        break;
    }
}

MasterOut Model::master() const {
    MasterOut out;
    out.req = m_req_;
    out.addr = m_addr_;
    out.we = m_we_;
    out.wdata = m_wdata_;
    out.busy = mst_state_ != kIdle;
    out.core_rst_req = core_rst2_;
    return out;
}

}  // namespace jtag
