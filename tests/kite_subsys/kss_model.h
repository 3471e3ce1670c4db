// Reference model of kite_subsys: the blocks' own reference models composed as *kite-subsys
// reference integration: specification* joins them, with the decode, APB bridge, registers
// and core reset of the subsystem written from that specification.
#pragma once
#include <cstdint>

#include "jtag_model.h"
#include "kg_model.h"
#include "ki_model.h"
#include "kl_model.h"
#include "ks_model.h"

namespace kss {

struct Params {
    int ram_bytes_log2 = 13;
    int timeout = 256;
    int ext_irq_w = 4;
    int delay = 2;
    int aux_w = 8;
    int aw() const { return ram_bytes_log2 - 2; }
    int mon_lines() const { return 4 + (ext_irq_w < 4 ? ext_irq_w : 4); }
};

// Byte addresses and register offsets of the specification (sections "Address map" and
// "Registers and interrupt controller").
constexpr uint32_t kPlasmaMaskByte = 0x20000010u;
constexpr uint32_t kPlasmaStatusByte = 0x20000020u;
constexpr uint32_t kApbBaseByte = 0x20010000u;
inline uint32_t slot_byte(int slot, uint32_t offset) { return kApbBaseByte + 0x1000u * slot + offset; }
constexpr int kSlotScrub = 0, kSlotLockstep = 1, kSlotIrqmon = 2, kSlotRegs = 3, kSlotExt = 4;
constexpr uint32_t kRegId = 0x000, kRegConfig = 0x004, kRegIrqMask = 0x010, kRegIrqStatus = 0x020,
                   kRegIrqPending = 0x024, kRegBuserrStatus = 0x030, kRegBuserrAddr = 0x034,
                   kRegSysStatus = 0x040;
constexpr uint32_t kIdValue = 0x4B590001u;
constexpr int kIrqFault = 0, kIrqScrubUe = 1, kIrqScrubCe = 2, kIrqScrubPass = 3, kIrqAlarm = 4,
              kIrqBusError = 5, kIrqExtLsb = 8;
constexpr uint32_t kKindPslverr = 0, kKindUnmapped = 1, kKindSubword = 2;
// The write that starts kite_scrub's init: CTRL (slot 0, offset 0x008) with bit INIT set
// (section "Core reset", "A CTRL.INIT write in flight").
constexpr uint32_t kScrubCtrlOffset = 0x008;
constexpr uint32_t kScrubCtrlWord = (kApbBaseByte + kScrubCtrlOffset) >> 2;
constexpr int kScrubCtrlInitBit = 8;

enum class Target { kNone, kRam, kBridge, kSys };
enum class BridgeState { kIdle, kSetup, kAccess, kError };

// Inputs of the subsystem's ports in one cycle, and the loader's master port as its model
// drives it (the bring-up port is inside the subsystem).
struct Inputs {
    bool rst = true;
    bool boot_done = false;
    bool core_req = false;
    uint32_t core_addr = 0;
    uint8_t core_we = 0;
    uint32_t core_wdata = 0;
    uint32_t core_aux = 0;
    kl::CoreOut shd;
    bool ram_grant = false;
    uint64_t ram_rdata = 0;
    bool sys_grant = false;
    uint32_t sys_rdata = 0;
    uint32_t apb_prdata = 0;
    bool apb_pready = false;
    bool apb_pslverr = false;
    uint32_t ext_irq = 0;
    jtag::MasterOut dbg;
    bool core_rst_req = false;   // the loader's request as its clk flops hold it
    // The design's s_core_rdata, taken where the model's read data is not known (slots 0..2
    // read data): the shadow's bundle then carries what the design returned.
    uint32_t observed_rdata = 0;
};

// Outputs at the subsystem's ports, and the internal values the harness needs.
struct Outputs {
    bool core_grant = false;
    bool core_pause = false;
    uint32_t core_rdata = 0;
    bool core_irq = false;
    bool core_rst = true;
    uint64_t shd_in = 0;
    bool ram_req = false;
    uint32_t ram_addr = 0;
    uint8_t ram_we = 0;
    uint64_t ram_wdata = 0;
    bool sys_req = false;
    uint32_t sys_addr = 0;
    uint8_t sys_we = 0;
    uint32_t sys_wdata = 0;
    bool apb_psel = false;
    bool apb_penable = false;
    bool apb_pwrite = false;
    uint32_t apb_paddr = 0;
    uint32_t apb_pwdata = 0;
    bool error_p = false;
    bool error_n = true;
    bool fault = false;
    uint8_t fault_code = 0;
    bool trace_frozen = false;
    bool init_done = false;
    // Inside: the masters' hold of section "Core reset": the core's request as the guard
    // receives it, the guard's own pause (that request un-granted, the boundary the core's
    // reset waits for), a reset due, a CTRL.INIT write in flight (the core's request or the
    // bridge's transfer), and the loader's request as the guard receives it.
    bool core_req_held = false;
    bool core_paused_at_guard = false;
    bool core_rst_due = false;
    bool init_write = false;
    bool dbg_req_held = false;
    bool guard_dbg_grant = false;   // the guard's own bring-up grant
    // Inside: the bring-up port's answer to the loader's model (dbg_grant the grant the
    // loader sees, held low during the init and the CTRL.INIT write), the guard's memory
    // port, the decode's target and the bridge's state.
    bool dbg_grant = false;
    bool dbg_rvalid = false;
    uint32_t dbg_rdata = 0;
    uint8_t dbg_rresp = 0;
    bool mem_req = false;
    uint32_t mem_addr = 0;
    uint8_t mem_we = 0;
    bool mem_grant = false;
    Target target = Target::kNone;
    BridgeState bridge = BridgeState::kIdle;
    bool lockstep_error = false;
    uint32_t irq_status = 0;
    uint32_t irq_mask = 0;
    uint32_t mon_lines = 0;
    // Whether s_core_rdata is known this cycle: the read data of a register read of slots
    // 0..2 is not (the blocks' models are of their release 0.1); the tests check those
    // values they read at transaction level.
    bool rdata_known = true;
};

class Model {
public:
    explicit Model(const Params& params);
    Outputs eval(const Inputs& in) const;
    void step(const Inputs& in);

    const ks::Model& scrub() const { return scrub_; }
    ks::Model& scrub() { return scrub_; }
    const kl::Model& lockstep() const { return lockstep_; }
    const ki::KiModel& irqmon() const { return irqmon_; }
    const KgModel& guard() const { return guard_; }
    uint32_t buserr_status() const { return buserr_status_; }
    uint32_t buserr_addr() const { return buserr_addr_; }
    const Params& params() const { return params_; }

private:
    struct Internal {
        Outputs out;
        KgInputs gin;
        ks::Inputs sin;
        kl::Inputs lin;
        ki::KiInputs kin;
        bool bridge_req = false;
        bool still_requested = false;   // the bridge request, and in ACCESS kept as well
        bool on = false;         // the registered phase's qualifier (section "APB bridge")
        int slot = 0;            // slot of the bridge request this cycle
        bool mapped = false;
        bool subword = false;
        uint32_t paddr = 0;
        bool pready = false;
        bool pslverr = false;
        uint32_t prdata = 0;
        bool bridge_grant = false;
        bool regs_access = false;
        bool bus_error = false;
        uint32_t bus_error_kind = 0;
    };
    void compute(const Inputs& in, Internal& x) const;
    uint32_t regs_read(uint32_t offset, const Inputs& in, const Internal& x, bool* mapped) const;
    uint32_t irq_status(const Inputs& in, const Internal& x) const;

    Params params_;
    KgModel guard_;
    ks::Model scrub_;
    kl::Model lockstep_;
    ki::KiModel irqmon_;
    // Decode and bridge.
    Target dsel_ = Target::kNone;
    BridgeState bridge_ = BridgeState::kIdle;
    uint32_t br_addr_ = 0;   // captured word address
    bool br_write_ = false;
    uint32_t br_wdata_ = 0;
    int br_slot_ = 0;
    uint32_t br_paddr_ = 0;
    uint32_t br_kind_ = 0;
    uint32_t br_rdata_ = 0;
    bool br_rdata_known_ = true;
    // *Kept*: the bridge request was high in the SETUP cycle; an ACCESS completes only then.
    bool br_kept_ = false;
    // The monitor's register stage: the core port (the request as the guard receives it)
    // and the lines one cycle late.
    bool mon_req_ = false;
    uint32_t mon_addr_ = 0;
    uint32_t mon_we_ = 0;
    bool mon_grant_ = false;
    uint32_t mon_lines_ = 0;
    // Registers.
    uint32_t irq_mask_ = 0;
    uint32_t buserr_status_ = 0;
    uint32_t buserr_addr_ = 0;
    bool core_irq_ = false;
    bool core_rst_ = true;
    bool rail_p_ = false;
    bool rail_n_ = true;
};

}  // namespace kss
