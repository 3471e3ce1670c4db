// Reference model of kite_jtag, written from its specification: the TAP, the data
// registers, the request holder, both synchronizers and the clk-side master, each
// advanced on the edge the specification names.
#pragma once
#include <cstdint>

namespace jtag {

using u128 = unsigned __int128;

// Constants of the specification (TAP states, instructions, register layouts).
enum TapState : int {
    kExit2Dr = 0x0, kExit1Dr = 0x1, kShiftDr = 0x2, kPauseDr = 0x3,
    kSelectIr = 0x4, kUpdateDr = 0x5, kCaptureDr = 0x6, kSelectDr = 0x7,
    kExit2Ir = 0x8, kExit1Ir = 0x9, kShiftIr = 0xA, kPauseIr = 0xB,
    kRunTestIdle = 0xC, kUpdateIr = 0xD, kCaptureIr = 0xE, kTestLogicReset = 0xF,
};
int tap_next(int state, bool tms);
const char* tap_name(int state);

constexpr int kIrW = 5;
constexpr uint32_t kIrCapture = 0x01;
constexpr uint32_t kInsnIdcode = 0x01;
constexpr uint32_t kInsnAccess = 0x08;
constexpr uint32_t kInsnStream = 0x09;
constexpr uint32_t kInsnStatus = 0x0A;
constexpr uint32_t kInsnSysctl = 0x0B;
constexpr uint32_t kInsnBypass = 0x1F;

constexpr int kLenBypass = 1;
constexpr int kLenIdcode = 32;
constexpr int kLenAccess = 68;
constexpr int kLenStream = 38;
constexpr int kLenStatus = 32;
constexpr int kLenSysctl = 16;
int dr_length(uint32_t instruction);

constexpr uint32_t kOpNone = 0, kOpRead = 1, kOpWrite = 2;
constexpr uint32_t kAccNone = 0, kAccDone = 1, kAccBusy = 2, kAccLost = 3;
constexpr uint32_t kRespOkay = 0, kRespDecode = 1, kRespBlocked = 2, kRespTimeout = 3;

constexpr int kStatOverrun = 0, kStatError = 1, kStatErrorCode = 2, kStatLost = 4,
              kStatTapReset = 5, kStatBusy = 6, kStatCountClear = 7, kStatCount = 8, kStatSysStatus = 24;
// SYSCTL: set and clear bits shifted in; the request and the synchronized status captured.
constexpr int kSysctlSet = 0, kSysctlClear = 1, kSysctlCoreReset = 0, kSysctlStatus = 8;

enum MasterState : int { kFlush = 0, kResync = 1, kIdle = 2, kIssue = 3, kWaitResp = 4, kAck = 5, kLost = 6 };
constexpr int kFlushCycles = 16;
// Run-Test/Idle cycles after a launching Update before the next STREAM capture.
constexpr int kStreamIdle = 2;

constexpr uint32_t kDefaultIdcode = 0x44B4A001u;   // version 1.0

struct Params {
    uint32_t idcode = kDefaultIdcode;
    int addr_w = 30;
    int sys_status_w = 4;
};

// ACCESS and STREAM field packing (the host driver uses these too).
u128 access_value(uint32_t op, uint32_t we, uint32_t addr, uint32_t wdata);
u128 stream_value(uint32_t wdata);
struct Captured {
    uint32_t state = 0, resp = 0;
    bool overrun = false, error = false;
    uint32_t addr = 0, data = 0;
};
Captured decode_access(u128 bits);
Captured decode_stream(u128 bits);
struct StatusBits {
    bool overrun = false, error = false, lost = false, tap_reset = false, busy = false;
    uint32_t error_code = 0, count = 0;
    uint32_t sys_status = 0;
};
StatusBits decode_status(uint32_t bits);
struct SysctlBits {
    bool core_reset = false;
    uint32_t sys_status = 0;
    uint32_t other = 0;   // the bits that capture as zero
};
SysctlBits decode_sysctl(uint32_t bits);
uint32_t sysctl_value(bool set, bool clear);

// Master-port outputs of the clk side (registered).
struct MasterOut {
    bool req = false;
    uint32_t addr = 0;
    uint32_t we = 0;
    uint32_t wdata = 0;
    bool busy = false;
    bool core_rst_req = false;
};

class Model {
public:
    explicit Model(const Params& params) : params_(params) { reset_tck_side(); reset_clk_side(); }

    // tck domain.
    void trst(bool trst_n);          // the pin, at any time
    void tck_rise(bool tms, bool tdi);
    void tck_fall();
    // The system's status levels, asynchronous to both clocks (bits above
    // SYS_STATUS_W are not inputs of the block).
    void set_sys_status(uint32_t levels) { sys_status_in_ = levels & status_mask(); }
    uint32_t status_mask() const { return (1u << params_.sys_status_w) - 1u; }
    bool tdo() const { return tdo_; }
    bool tdo_oe() const { return tdo_oe_; }
    // clk domain: a rising edge with the inputs of the cycle it ends.
    void clk_rise(bool rst, bool grant, bool rvalid, uint32_t rdata, uint32_t rresp);
    MasterOut master() const;

    // Forces the tck side to the state five TMS-high edges leave from any start
    // (the harness uses it after a random-state start).
    void force_tap_reset_state();

    // Observation for the harness.
    int tap_state() const { return tap_state_; }
    uint32_t instruction() const { return instruction_; }
    bool tap_rst() const { return !rst_ff2_; }
    bool req_level() const { return req_level_; }
    bool ack() const { return ack_; }
    bool ack_sync_first() const { return ack_sync1_; }
    bool ack_sync() const { return ack_sync2_; }
    bool lost() const { return lost_line_; }
    bool lost_sync_first() const { return lost_sync1_; }
    bool lost_sync() const { return lost_sync2_; }
    uint32_t resp_rdata() const { return resp_rdata_; }
    uint32_t resp_code() const { return resp_code_; }
    int master_state() const { return mst_state_; }
    uint32_t access_state() const { return acc_state_; }
    bool overrun() const { return overrun_; }
    bool in_flight() const { return req_level_ || ack_sync2_ || lost_sync2_ || answer_taken_; }
    uint32_t count() const { return count_; }
    bool core_reset() const { return core_reset_; }
    bool core_rst_req() const { return core_rst2_; }
    uint32_t status_sync() const { return status_sync2_; }

private:
    void reset_tck_side();
    void reset_tck_syncs();
    void reset_clk_side();
    u128 capture_value() const;
    uint32_t cap_status6() const;
    uint32_t status_value() const;

    Params params_;
    // tck side, rising edge.
    bool trst_n_ = true;
    bool rst_ff1_ = false, rst_ff2_ = false;
    int tap_state_ = kTestLogicReset;
    uint32_t ir_shift_ = 0;
    u128 dr_shift_ = 0;
    bool ack_sync1_ = false, ack_sync2_ = false;
    bool lost_sync1_ = false, lost_sync2_ = false;
    // tck side, falling edge.
    uint32_t instruction_ = kInsnIdcode;
    bool tdo_ = false, tdo_oe_ = false;
    bool req_level_ = false;
    // Set at the falling edge that takes an answer (DONE or LOST), clear at the next:
    // a short lost pulse then in the first synchronizer flop passes before any launch
    // (section "Reset in mid-access").
    bool answer_taken_ = false;
    uint32_t req_addr_ = 0, req_we_ = 0, req_wdata_ = 0;
    uint32_t dir_ = kOpNone;
    uint32_t acc_state_ = kAccNone, acc_resp_ = 0, acc_rdata_ = 0;
    bool overrun_ = false, error_ = false, lost_ = false, tap_reset_ = true;
    uint32_t error_code_ = 0, count_ = 0;
    // The core-reset request (falling edge) and the status synchronizers (rising edge).
    bool core_reset_ = false;
    uint32_t sys_status_in_ = 0;
    uint32_t status_sync1_ = 0, status_sync2_ = 0;
    // clk side. The two flops that carry the request have no reset.
    bool core_rst1_ = false, core_rst2_ = false;
    bool req_sync1_ = false, req_sync2_ = false;
    int mst_state_ = kFlush;
    int flush_count_ = 0;
    bool abandon_ = false;
    bool m_req_ = false;
    uint32_t m_addr_ = 0, m_we_ = 0, m_wdata_ = 0;
    bool ack_ = false;
    // The lost line: the request announced is lost (no data with it).
    bool lost_line_ = false;
    // Data registers without reset: a reset of the clk side leaves them as they are.
    uint32_t resp_rdata_ = 0, resp_code_ = 0;
};

}  // namespace jtag
