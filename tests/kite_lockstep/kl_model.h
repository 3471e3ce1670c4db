// Cycle-accurate reference model of kite_lockstep, written from *kite-lockstep lockstep
// comparator: specification*: delay lines, compare groups, detection, record, self-test, registers.
#pragma once
#include <cstdint>
#include <deque>

namespace kl {

struct Params {
    int delay = 2;
    int in_w = 35;
    int addr_w = 30;
    int aux_w = 8;
    int count_w = 16;
    int cmp_w() const { return 37 + addr_w + aux_w; }
};

// One core's compared outputs, field by field (the packing of "Compared output vector" is only
// used for the self-test bit index).
struct CoreOut {
    bool req = false;
    uint32_t addr = 0;
    uint32_t we = 0;
    uint32_t wdata = 0;
    uint32_t aux = 0;
};

struct Inputs {
    bool rst = true;
    uint64_t pri_in = 0;
    CoreOut pri;
    CoreOut shd;
    bool psel = false;
    bool penable = false;
    bool pwrite = false;
    uint32_t paddr = 0;
    uint32_t pwdata = 0;
};

struct Outputs {
    uint64_t shd_in = 0;
    bool mismatch = false;
    uint32_t mismatch_fields = 0;
    bool lockstep_error = false;
    bool lockstep_error_p = false;
    bool lockstep_error_n = true;
    uint32_t prdata = 0;
    bool pready = true;
    bool pslverr = false;
};

// Specification constants, typed in from its tables.
constexpr int kFieldReq = 0;
constexpr int kFieldAddr = 1;
constexpr int kFieldWe = 2;
constexpr int kFieldWdata = 3;
constexpr int kFieldAux = 4;
constexpr uint32_t kMemFields = 0x0F;
constexpr uint32_t kAuxFields = 0x10;
constexpr int kInResetBit = 34;

constexpr uint32_t kRegId = 0x000;
constexpr uint32_t kRegConfig = 0x004;
constexpr uint32_t kRegCtrl = 0x008;
constexpr uint32_t kRegStatus = 0x00C;
constexpr uint32_t kRegCount = 0x010;
constexpr uint32_t kRegFirstInfo = 0x014;
constexpr uint32_t kRegFirstStamp = 0x018;
constexpr uint32_t kRegFirstPriAddr = 0x01C;
constexpr uint32_t kRegFirstShdAddr = 0x020;
constexpr uint32_t kRegInject = 0x024;
constexpr uint32_t kRegCycle = 0x028;
constexpr uint32_t kRegCheck = 0x02C;
constexpr uint32_t kLastMapped = kRegCheck;
constexpr uint32_t kIdValue = 0x4B4C0100u;

constexpr uint32_t kCtrlMemEn = 1u << 0;
constexpr uint32_t kCtrlAuxEn = 1u << 1;
constexpr uint32_t kCtrlInjErr = 1u << 2;
constexpr uint32_t kCtrlReset = 0x3;
constexpr uint32_t kStatusMismatch = 1u << 0;
constexpr uint32_t kStatusInjected = 1u << 1;
constexpr uint32_t kStatusError = 1u << 2;
constexpr uint32_t kStatusCmpFault = 1u << 3;
constexpr uint32_t kStatusAll = 0xF;
constexpr uint32_t kInjArm = 1u << 8;
constexpr uint32_t kInjOnlyA = 1u << 12;
constexpr uint32_t kInjOnlyB = 1u << 13;

// Field number of a compared-vector bit index, and that bit's position inside its field.
int field_of_index(const Params& params, int index, int* bit_in_field);

// The differing, compared fields of one cycle (real fields D), qualification from the
// un-inverted values.
uint32_t compare_fields(const CoreOut& pri, const CoreOut& shd);

// The test fields I of a cycle with bit `bit` of field `field` of the primary inverted, and
// whether that field is compared in the cycle (if not, I equals D).
uint32_t inverted_fields(const CoreOut& pri, const CoreOut& shd, int field, int bit, bool* qualified);

class Model {
public:
    explicit Model(const Params& params);
    // Outputs in the current cycle (state and this cycle's inputs).
    Outputs eval(const Inputs& in) const;
    // The clock edge ending the current cycle.
    void edge(const Inputs& in);

    // Internal values, for the harness's own bookkeeping and messages.
    bool armed() const { return warm_ == params_.delay; }
    bool inj_pending() const { return inj_pending_; }
    uint64_t count() const { return count_; }
    uint32_t status() const { return status_; }
    uint32_t ctrl() const { return ctrl_; }
    // CHECK as it reads in the current cycle: both units' registered results and the pair.
    uint32_t check_value() const;
    // The primary's delayed outputs that meet this cycle's shadow outputs.
    CoreOut delayed_primary(const Inputs& in) const;

private:
    uint32_t read_register(uint32_t offset, bool* mapped) const;
    CoreOut mask(const CoreOut& out) const;

    Params params_;
    std::deque<uint64_t> in_line_;   // front: newest stage
    std::deque<CoreOut> out_line_;
    int warm_ = 0;
    uint32_t ctrl_ = kCtrlReset;
    uint32_t status_ = 0;
    uint64_t count_ = 0;
    uint32_t cycle_ = 0;
    uint32_t rec_fields_ = 0;
    bool rec_pri_req_ = false;
    bool rec_shd_req_ = false;
    uint32_t rec_pri_addr_ = 0;
    uint32_t rec_shd_addr_ = 0;
    uint32_t rec_stamp_ = 0;
    bool inj_pending_ = false;
    uint32_t inj_index_ = 0;
    bool inj_only_a_ = false;
    bool inj_only_b_ = false;
    uint32_t inj_fields_ = 0;
    // Redundant compare: each unit's registered De | Ie, its OR and De, all active high here
    // (unit B's flops hold the inverse; CHECK shows both active high).
    uint32_t res_a_fields_ = 0;
    bool res_a_any_ = false;
    uint32_t res_a_real_ = 0;
    uint32_t res_b_fields_ = 0;
    bool res_b_any_ = false;
    uint32_t res_b_real_ = 0;
    // Cross-check: the cycle before applied a self-test of one unit only.
    bool single_applied_ = false;
    // Two-rail error pair.
    bool pair_p_ = false;
    bool pair_n_ = true;
};

}  // namespace kl
