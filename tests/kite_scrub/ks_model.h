// Cycle-accurate reference model of kite_scrub, written from its specification.
// The harness calls eval() with this cycle's inputs, compares, then step() at the edge.
#pragma once
#include <cstdint>

namespace ks {

struct Params {
    int ram_bytes_log2 = 13;
    int init_on_reset = 1;
    int addr_w() const { return ram_bytes_log2 - 2; }
    uint32_t words() const { return 1u << addr_w(); }
};

enum Owner : uint8_t { kOwnerMaster = 0, kOwnerScrub = 1, kOwnerWriteback = 2, kOwnerInit = 3 };

// Register byte offsets (section "Register map").
constexpr uint32_t kRegId = 0x000;
constexpr uint32_t kRegConfig = 0x004;
constexpr uint32_t kRegCtrl = 0x008;
constexpr uint32_t kRegTiming = 0x00C;
constexpr uint32_t kRegCeThreshold = 0x010;
constexpr uint32_t kRegStatus = 0x014;
constexpr uint32_t kRegCeCount = 0x018;
constexpr uint32_t kRegUeCount = 0x01C;
constexpr uint32_t kRegCeAddr = 0x020;
constexpr uint32_t kRegCeInfo = 0x024;
constexpr uint32_t kRegUeAddr = 0x028;
constexpr uint32_t kRegUeInfo = 0x02C;
constexpr uint32_t kRegPassCount = 0x030;
constexpr uint32_t kRegScrubAddr = 0x034;
constexpr uint32_t kRegWbDone = 0x038;
constexpr uint32_t kRegWbDropped = 0x03C;
constexpr uint32_t kRegInject = 0x040;
constexpr uint32_t kRegScrubStart = 0x044;
constexpr uint32_t kRegScrubEnd = 0x048;
constexpr uint32_t kRegLast = 0x048;
constexpr uint32_t kIdValue = 0x4B530100u;
constexpr uint32_t kCtrlScrubEnBit = 1u << 0;
constexpr uint32_t kCtrlOnePassBit = 1u << 4;
constexpr uint32_t kCtrlPassIrqEnBit = 1u << 5;
constexpr uint32_t kCtrlInitBit = 1u << 8;
constexpr uint32_t kCtrlPassStartBit = 1u << 9;
// CTRL with the reset enables, one-pass mode and a pass command: the command of the tests.
constexpr uint32_t kCtrlPassCommand = 0xFu | kCtrlOnePassBit | kCtrlPassStartBit;
constexpr uint32_t kStatusPassDoneBit = 1u << 4;
constexpr uint32_t kStatusPassBusyBit = 1u << 10;
constexpr uint32_t kInjectArmBit = 1u << 31;

struct Inputs {
    bool rst = false;
    bool mem_req = false;
    uint32_t mem_addr = 0;
    uint8_t mem_we = 0;
    uint32_t mem_wdata = 0;
    bool ram_grant = false;
    uint64_t ram_rdata = 0;   // 52 bits
    bool psel = false;
    bool penable = false;
    bool pwrite = false;
    uint32_t paddr = 0;       // 12 bits
    uint32_t pwdata = 0;
};

struct Outputs {
    bool mem_grant = false;
    uint32_t mem_rdata = 0;
    uint8_t mem_rerr = 0;
    bool ram_req = false;
    uint32_t ram_addr = 0;
    uint8_t ram_we = 0;
    uint64_t ram_wdata = 0;
    bool init_done = false;
    bool irq_uncorrectable = false;
    bool irq_correctable = false;
    bool irq_pass = false;
    uint32_t prdata = 0;
    bool pready = false;
    bool pslverr = false;
};

// What the model decided in the cycle last evaluated, for the harness's figures.
struct Decision {
    Owner owner = kOwnerMaster;
    bool locked = false;
    bool steal_wanted = false;
    bool forced = false;
    bool scrub_due = false;
};

// Events summed over the run (edges with rst low), for the harness's own accounting.
struct Tally {
    uint64_t ce_lanes = 0;
    uint64_t ue_lanes = 0;
    uint64_t passes = 0;
    uint64_t pass_ends = 0;
    uint64_t restarts = 0;
    uint64_t wb_done = 0;
    uint64_t wb_dropped = 0;
    uint64_t scrub_reads = 0;
    uint64_t inject_taken = 0;
};

struct State {
    bool lock = false;
    Owner lock_owner = kOwnerMaster;
    bool dph_master = false;
    bool dph_scrub = false;
    uint32_t dph_addr = 0;
    bool wb_pending = false;
    uint32_t wb_addr = 0;
    uint8_t wb_lanes = 0;
    uint32_t wb_data = 0;
    uint32_t scrub_addr = 0;
    uint32_t gap = 0;
    uint32_t starve = 0;
    bool init_active = false;
    uint32_t init_addr = 0;
    bool restart = false;
    bool pass_active = false;
    // Registers.
    bool scrub_en = true;
    bool wb_en = true;
    bool ue_irq_en = true;
    bool ce_irq_en = true;
    bool one_pass = false;
    bool pass_irq_en = false;
    uint32_t scrub_start = 0;
    uint32_t scrub_end = 0;   // N-1 after reset
    uint32_t interval = 0;
    uint32_t force_after = 255;
    uint32_t ce_threshold = 0;
    bool st_ue = false;
    bool st_ce = false;
    bool st_thr = false;
    bool st_pass = false;
    bool st_pass_done = false;
    uint32_t ce_count = 0;
    uint32_t ue_count = 0;
    uint32_t pass_count = 0;
    uint32_t wb_done = 0;
    uint32_t wb_dropped = 0;
    uint32_t ce_addr = 0, ce_lane = 0, ce_syn = 0, ce_src = 0;
    uint32_t ue_addr = 0, ue_lane = 0, ue_syn = 0, ue_src = 0;
    uint32_t inj_mask = 0;
    uint32_t inj_lane = 0;
    bool inj_arm = false;
    uint32_t prdata = 0;
    bool pslverr = false;
    bool irq_ue = false;
    bool irq_ce = false;
    bool irq_pass = false;
};

class Model {
public:
    explicit Model(const Params& params);
    // Combinational outputs of the current cycle. ram_req, ram_addr, ram_we and ram_wdata
    // do not depend on in.ram_grant.
    Outputs eval(const Inputs& in) const;
    // The clock edge that ends the current cycle, with that cycle's inputs.
    void step(const Inputs& in);
    // Value a register read returns in the current state (zero for an unmapped offset).
    uint32_t read_register(uint32_t paddr) const;
    static bool mapped(uint32_t paddr) { return (paddr & 0xFFCu) <= kRegLast; }

    Decision decide(const Inputs& in) const;
    bool idle() const;
    const State& state() const { return s_; }
    State& state() { return s_; }
    const Tally& tally() const { return tally_; }
    const Params& params() const { return params_; }
    // Events of the last edge with rst low.
    int last_ce_lanes = 0;
    int last_ue_lanes = 0;
    bool last_pass = false;
    bool last_pass_end = false;
    bool last_restart = false;
    bool last_wb_done = false;
    int last_wb_dropped = 0;

private:
    void reset_state();
    Params params_;
    State s_;
    Tally tally_;
};

}  // namespace ks
