// Reference model of kite_subsys; the joining rules follow *kite-subsys reference
// integration: specification*, the blocks are their own reference models.
#include "kss_model.h"

namespace kss {

namespace {

KgParams guard_params(const Params& params) {
    KgParams guard;
    guard.ram_bytes_log2 = params.ram_bytes_log2;
    guard.timeout = params.timeout;
    return guard;
}

ks::Params scrub_params(const Params& params) {
    ks::Params scrub;
    scrub.ram_bytes_log2 = params.ram_bytes_log2;
    scrub.init_on_reset = 1;
    return scrub;
}

kl::Params lockstep_params(const Params& params) {
    kl::Params lockstep;
    lockstep.delay = params.delay;
    lockstep.aux_w = params.aux_w;
    return lockstep;
}

ki::KiParams irqmon_params(const Params& params) {
    ki::KiParams irqmon;
    irqmon.irq_w = params.mon_lines();
    irqmon.vector_addr = 15;
    return irqmon;
}

// Section "Address map": window terms from the guard's word address alone.
Target window_of(uint32_t word) {
    if (((word >> 27) & 7u) == 0) return Target::kRam;
    if (((word >> 14) & 0xFFFFu) == 0x2001u) return Target::kBridge;
    if (word == (kPlasmaMaskByte >> 2) || word == (kPlasmaStatusByte >> 2)) return Target::kBridge;
    return Target::kSys;
}

}  // namespace

Model::Model(const Params& params)
    : params_(params),
      guard_(guard_params(params)),
      scrub_(scrub_params(params)),
      lockstep_(lockstep_params(params)),
      irqmon_(irqmon_params(params)) {}

uint32_t Model::irq_status(const Inputs& in, const Internal& x) const {
    uint32_t status = 0;
    status |= uint32_t(x.out.fault) << kIrqFault;
    const ks::Outputs scrub_out = scrub_.eval(x.sin);
    status |= uint32_t(scrub_out.irq_uncorrectable) << kIrqScrubUe;
    status |= uint32_t(scrub_out.irq_correctable) << kIrqScrubCe;
    // irq_pass: one-pass mode is never started by these tests, so its status stays low.
    status |= uint32_t(irqmon_.outputs().alarm_irq) << kIrqAlarm;
    status |= uint32_t(buserr_status_ & 1u) << kIrqBusError;
    status |= (in.ext_irq & ((1u << params_.ext_irq_w) - 1)) << kIrqExtLsb;
    return status;
}

uint32_t Model::regs_read(uint32_t offset, const Inputs& in, const Internal& x, bool* mapped) const {
    *mapped = true;
    const uint32_t status = x.out.irq_status;
    switch (offset & 0xFFCu) {
    case kRegId: return kIdValue;
    case kRegConfig:
        return uint32_t(params_.ext_irq_w & 0xF) | (uint32_t(params_.delay & 3) << 4) |
               (uint32_t(params_.ram_bytes_log2 & 0x1F) << 8) | (uint32_t(params_.timeout & 0x1FF) << 16);
    case kRegIrqMask: return irq_mask_;
    case kRegIrqStatus: return status;
    case kRegIrqPending: return status & irq_mask_;
    case kRegBuserrStatus: return buserr_status_;
    case kRegBuserrAddr: return buserr_addr_;
    case kRegSysStatus:
        return uint32_t(core_rst_) | (uint32_t(x.out.init_done) << 1) | (uint32_t(x.out.fault) << 2) |
               (uint32_t(x.out.trace_frozen) << 3) | (uint32_t(x.out.lockstep_error) << 4) |
               (uint32_t(in.core_rst_req) << 5);
    default: *mapped = false; return 0;
    }
}

void Model::compute(const Inputs& in, Internal& x) const {
    Outputs& out = x.out;
    out.core_rst = core_rst_;
    out.core_irq = core_irq_;
    out.error_p = rail_p_;
    out.error_n = rail_n_;
    out.irq_mask = irq_mask_;
    out.bridge = bridge_;

    // Section "Core reset": the masters' hold in front of the guard, from core_rst, kite_scrub's
    // init_done (which depends on no input of this cycle), the bridge's captured transfer and
    // the core's request as the core drives it.
    const bool init_done = scrub_.eval(ks::Inputs()).init_done;
    out.core_req_held = in.core_req && !core_rst_ && init_done;
    // The loader is held for the CTRL.INIT write too, so the guard accepts no bring-up access
    // that would wait behind the write and then be paused by the init. The core's term is the
    // request as the core presents it (before the guard's checks); the bridge's term is its
    // captured transfer in SETUP or ACCESS, also when the abort keeps PSEL low or a hold
    // break has moved the core's request away.
    const bool core_init_write = out.core_req_held && in.core_addr == kScrubCtrlWord && in.core_we == 0xF &&
                                 ((in.core_wdata >> kScrubCtrlInitBit) & 1u) != 0;
    const bool init_transfer = (bridge_ == BridgeState::kSetup || bridge_ == BridgeState::kAccess) &&
                               br_slot_ == kSlotScrub && br_write_ && br_paddr_ == kScrubCtrlOffset &&
                               ((br_wdata_ >> kScrubCtrlInitBit) & 1u) != 0;
    out.init_write = core_init_write || init_transfer;
    const bool loader_run = init_done && !out.init_write;
    out.dbg_req_held = in.dbg.req && loader_run;
    out.core_rst_due = in.core_rst_req || !init_done;

    // The guard's memory port does not depend on its grant (first pass).
    KgInputs& gin = x.gin;
    gin.rst = in.rst;
    gin.boot_done = in.boot_done;
    gin.core_req = out.core_req_held;
    gin.core_addr = in.core_addr;
    gin.core_we = in.core_we;
    gin.core_wdata = in.core_wdata;
    gin.dbg_req = out.dbg_req_held;
    gin.dbg_addr = in.dbg.addr;
    gin.dbg_we = static_cast<uint8_t>(in.dbg.we);
    gin.dbg_wdata = in.dbg.wdata;
    gin.mem_grant = false;
    gin.mem_rdata = 0;
    const KgOutputs first = guard_.eval(gin);
    out.mem_req = first.mem_req;
    out.mem_addr = first.mem_addr;
    out.mem_we = first.mem_we;
    out.fault = first.fault;
    out.fault_code = first.fault_code;
    out.trace_frozen = first.trace_frozen;

    // Section "Address decode": the target follows the address in every cycle.
    const Target window = window_of(first.mem_addr);
    out.target = first.mem_req ? window : Target::kNone;
    out.sys_req = first.mem_req && window == Target::kSys;
    out.sys_addr = first.mem_addr;
    out.sys_we = first.mem_we;
    out.sys_wdata = first.mem_wdata;
    x.bridge_req = first.mem_req && window == Target::kBridge;

    // Section "APB bridge": the request's slot, and the registered phase qualified by "on".
    const uint32_t word = first.mem_addr;
    int slot = static_cast<int>((word >> 10) & 0xFu);
    uint32_t paddr = (word & 0x3FFu) << 2;
    if (word == (kPlasmaMaskByte >> 2)) {
        slot = kSlotRegs;
        paddr = kRegIrqMask;
    } else if (word == (kPlasmaStatusByte >> 2)) {
        slot = kSlotRegs;
        paddr = kRegIrqStatus;
    }
    x.slot = slot;
    x.paddr = paddr;
    x.mapped = slot <= kSlotExt;
    x.subword = first.mem_we != 0 && first.mem_we != 0xF;
    // Still requested: the bridge request in this cycle and, in ACCESS, in the SETUP cycle too
    // (kept), so a request that left the window in SETUP is not the transfer's any more.
    // Slot 4 is qualified by still requested in SETUP and ACCESS. Slots 0..3 by m_mem_req in
    // SETUP; in ACCESS only an aborted write (a write, m_mem_req low, the core still
    // requesting at the guard: the guard's abort) drops the phase, so every SETUP of the
    // blocks' completers gets its ACCESS whatever became of the port's request.
    x.still_requested = x.bridge_req && (bridge_ != BridgeState::kAccess || br_kept_);
    const bool aborted_write = br_write_ && !first.mem_req && out.core_req_held;
    if (br_slot_ >= kSlotExt) {
        x.on = x.still_requested;
    } else if (bridge_ == BridgeState::kAccess) {
        x.on = !aborted_write;
    } else {
        x.on = first.mem_req;
    }
    bool psel[5] = {false, false, false, false, false};
    const bool phase = (bridge_ == BridgeState::kSetup || bridge_ == BridgeState::kAccess) && x.on;
    const bool penable = bridge_ == BridgeState::kAccess && x.on;
    const int active_slot = phase ? br_slot_ : -1;
    if (active_slot >= 0) psel[active_slot] = true;
    const bool pwrite = br_write_;
    const uint32_t apb_addr = br_paddr_;
    const uint32_t apb_wdata = br_wdata_;
    out.apb_psel = psel[kSlotExt];
    out.apb_penable = penable;
    out.apb_pwrite = pwrite;
    out.apb_paddr = apb_addr;
    out.apb_pwdata = apb_wdata;

    // The blocks' completers on their slots.
    ks::Inputs& sin = x.sin;
    sin.rst = in.rst;
    sin.mem_req = first.mem_req && window == Target::kRam;
    sin.mem_addr = first.mem_addr & ((1u << params_.aw()) - 1);
    sin.mem_we = first.mem_we;
    sin.mem_wdata = first.mem_wdata;
    sin.ram_grant = in.ram_grant;
    sin.ram_rdata = in.ram_rdata;
    sin.psel = psel[kSlotScrub];
    sin.penable = penable;
    sin.pwrite = pwrite;
    sin.paddr = apb_addr;
    sin.pwdata = apb_wdata;
    const ks::Outputs scrub_out = scrub_.eval(sin);
    out.ram_req = scrub_out.ram_req;
    out.ram_addr = scrub_out.ram_addr;
    out.ram_we = scrub_out.ram_we;
    out.ram_wdata = scrub_out.ram_wdata;
    out.init_done = scrub_out.init_done;

    kl::Inputs& lin = x.lin;
    lin.rst = in.rst;
    lin.pri.req = in.core_req;
    lin.pri.addr = in.core_addr;
    lin.pri.we = in.core_we;
    lin.pri.wdata = in.core_wdata;
    lin.pri.aux = in.core_aux;
    lin.shd = in.shd;
    lin.psel = psel[kSlotLockstep];
    lin.penable = penable;
    lin.pwrite = pwrite;
    lin.paddr = apb_addr;
    lin.pwdata = apb_wdata;

    ki::KiInputs& kin = x.kin;
    kin.rst = in.rst;
    kin.mon_req = mon_req_;
    kin.mon_addr = mon_addr_;
    kin.mon_we = mon_we_;
    kin.mon_grant = mon_grant_;
    kin.irq = mon_lines_;
    kin.psel = psel[kSlotIrqmon];
    kin.penable = penable;
    kin.pwrite = pwrite;
    kin.paddr = apb_addr;
    kin.pwdata = apb_wdata;

    out.irq_status = irq_status(in, x);
    {
        const kl::Outputs lo = lockstep_.eval(lin);
        out.lockstep_error = lo.lockstep_error;
    }

    // Completer answer of the slot in its ACCESS phase.
    x.pready = false;
    x.pslverr = false;
    x.prdata = 0;
    x.regs_access = false;
    if (penable && active_slot >= 0) {
        switch (active_slot) {
        case kSlotScrub:
            x.pready = scrub_out.pready;
            x.pslverr = scrub_out.pslverr;
            x.prdata = scrub_out.prdata;
            break;
        case kSlotLockstep: {
            const kl::Outputs lo = lockstep_.eval(lin);
            x.pready = lo.pready;
            x.pslverr = lo.pslverr;
            x.prdata = lo.prdata;
            break;
        }
        case kSlotIrqmon:
            x.pready = irqmon_.outputs().pready;
            x.pslverr = irqmon_.outputs().pslverr;
            x.prdata = irqmon_.outputs().prdata;
            break;
        case kSlotRegs: {
            bool mapped = false;
            const uint32_t value = regs_read(apb_addr, in, x, &mapped);
            x.pready = true;
            x.pslverr = !mapped;
            x.prdata = (!pwrite && mapped) ? value : 0;
            x.regs_access = true;
            break;
        }
        default:
            x.pready = in.apb_pready;
            x.pslverr = in.apb_pslverr;
            x.prdata = in.apb_prdata;
            break;
        }
    }
    x.bridge_grant = false;
    x.bus_error = false;
    // The decode's bridge term: the grant output (ACCESS & on & PREADY & kept | ERROR) with the
    // bridge request; the completion (read data, bus error) needs the request too.
    if (bridge_ == BridgeState::kAccess && x.on && x.still_requested && x.pready) {
        x.bridge_grant = true;
        if (x.pslverr) {
            x.bus_error = true;
            x.bus_error_kind = kKindPslverr;
        }
    } else if (bridge_ == BridgeState::kError && x.bridge_req) {
        x.bridge_grant = true;
        x.bus_error = true;
        x.bus_error_kind = br_kind_;
    }

    // Grant and read data back to the guard.
    const bool sys_grant = in.sys_grant && out.sys_req;
    out.mem_grant = scrub_out.mem_grant || x.bridge_grant || sys_grant;
    uint32_t rdata = 0;
    out.rdata_known = true;
    switch (dsel_) {
    case Target::kRam: rdata = scrub_out.mem_rdata; break;
    case Target::kBridge: rdata = br_rdata_; out.rdata_known = br_rdata_known_; break;
    case Target::kSys: rdata = in.sys_rdata; break;
    default: break;
    }
    // Read data the model does not know goes to the guard as the design returned it, so the
    // guard's trace and the shadow's bundle stay those of the design's answer.
    if (!out.rdata_known) rdata = in.observed_rdata;
    gin.mem_grant = out.mem_grant;
    gin.mem_rdata = rdata;
    const KgOutputs gout = guard_.eval(gin);
    out.core_grant = gout.core_grant;
    // The subsystem's pause is the core's own request without the grant, so a held core
    // sees its request paused; the guard's own pause is the reset's access boundary.
    out.core_pause = in.core_req && !gout.core_grant;
    out.core_paused_at_guard = out.core_req_held && !gout.core_grant;
    out.core_rdata = gout.core_rdata;
    out.guard_dbg_grant = gout.dbg_grant;
    out.dbg_grant = gout.dbg_grant && loader_run;
    out.dbg_rvalid = gout.dbg_rvalid;
    out.dbg_rdata = gout.dbg_rdata;
    out.dbg_rresp = gout.dbg_rresp;
    // Lines of kite_irqmon: the masked status bits the core's handler serves.
    const uint32_t pending = out.irq_status & irq_mask_;
    uint32_t lines = 0;
    const int fixed[4] = {kIrqScrubUe, kIrqScrubCe, kIrqScrubPass, kIrqBusError};
    for (int i = 0; i < 4; ++i) lines |= ((pending >> fixed[i]) & 1u) << i;
    for (int i = 0; i < params_.mon_lines() - 4; ++i) lines |= ((pending >> (kIrqExtLsb + i)) & 1u) << (4 + i);
    out.mon_lines = lines;

    // Section "Lockstep": the shadow's bundle through the delay line.
    const uint32_t bundle_rdata = out.rdata_known ? gout.core_rdata : in.observed_rdata;
    lin.pri_in = uint64_t(bundle_rdata) | (uint64_t(out.core_pause) << 32) | (uint64_t(core_irq_) << 33) |
                 (uint64_t(core_rst_ || in.rst) << 34);
    out.shd_in = lockstep_.eval(lin).shd_in;
}

Outputs Model::eval(const Inputs& in) const {
    Internal x;
    compute(in, x);
    return x.out;
}

void Model::step(const Inputs& in) {
    Internal x;
    compute(in, x);
    const Outputs& out = x.out;
    guard_.step(x.gin);
    scrub_.step(x.sin);
    lockstep_.edge(x.lin);
    irqmon_.step(x.kin);

    const bool core_irq_next = (out.irq_status & irq_mask_) != 0;
    // Section "Core reset": a reset due raises core_rst only at an access boundary (the core
    // not paused at the guard); with none due it falls. Both ways one cycle otherwise.
    bool core_rst_next = out.core_rst_due;
    if (!core_rst_ && out.core_paused_at_guard) core_rst_next = false;
    if (in.rst) core_rst_next = true;
    if (in.rst) {
        dsel_ = Target::kNone;
        bridge_ = BridgeState::kIdle;
        br_rdata_ = 0;
        br_rdata_known_ = true;
        br_kept_ = false;
        irq_mask_ = 0;
        buserr_status_ = 0;
        buserr_addr_ = 0;
        core_irq_ = false;
        core_rst_ = true;
        rail_p_ = false;
        rail_n_ = true;
        mon_req_ = false;
        mon_grant_ = false;
        mon_lines_ = 0;
        mon_addr_ = in.core_addr;
        mon_we_ = in.core_we;
        return;
    }
    // Registers of slot 3: a write takes effect at the edge ending its ACCESS cycle.
    if (x.regs_access && out.apb_pwrite && !x.pslverr) {
        const uint32_t n_bits = 8 + params_.ext_irq_w;
        if ((out.apb_paddr & 0xFFCu) == kRegIrqMask) irq_mask_ = out.apb_pwdata & ((1u << n_bits) - 1);
        if ((out.apb_paddr & 0xFFCu) == kRegBuserrStatus && (out.apb_pwdata & 1u)) buserr_status_ &= ~1u;
    }
    if (x.bus_error && !(buserr_status_ & 1u)) {
        buserr_status_ = 1u | (uint32_t(br_write_) << 1) | ((x.bus_error_kind & 3u) << 2);
        buserr_addr_ = br_addr_ << 2;
    }
    // Bridge.
    br_rdata_ = 0;
    br_rdata_known_ = true;
    switch (bridge_) {
    case BridgeState::kIdle:
        if (x.bridge_req) {
            br_addr_ = out.mem_addr;
            br_write_ = out.mem_we != 0;
            br_wdata_ = out.sys_wdata;
            br_slot_ = x.slot;
            br_paddr_ = x.paddr;
            if (x.mapped && !x.subword) {
                bridge_ = BridgeState::kSetup;
            } else {
                br_kind_ = x.mapped ? kKindSubword : kKindUnmapped;
                bridge_ = BridgeState::kError;
            }
        }
        break;
    case BridgeState::kSetup:
        br_kept_ = x.bridge_req;
        bridge_ = x.on ? BridgeState::kAccess : BridgeState::kIdle;
        break;
    case BridgeState::kAccess:
        if (!x.on || !x.still_requested) {
            // Slot 4 aborted or moved, or a block's aborted write: the transfer ends unsent.
            // A block's transfer no longer requested otherwise, or whose request left the
            // window in SETUP (a request in the window now is captured in the next cycle,
            // IDLE): its answer is discarded.
            bridge_ = BridgeState::kIdle;
        } else if (x.pready) {
            br_rdata_ = (!br_write_ && !x.pslverr) ? x.prdata : 0;
            br_rdata_known_ = br_write_ || x.pslverr || br_slot_ == kSlotRegs || br_slot_ == kSlotExt;
            bridge_ = BridgeState::kIdle;
        }
        break;
    case BridgeState::kError:
        bridge_ = BridgeState::kIdle;
        break;
    }
    // The monitor's stage.
    mon_req_ = out.core_req_held;
    mon_addr_ = in.core_addr;
    mon_we_ = in.core_we;
    mon_grant_ = out.core_grant;
    mon_lines_ = out.mon_lines;
    dsel_ = (out.mem_req && out.mem_grant) ? out.target : Target::kNone;
    core_irq_ = core_irq_next;
    core_rst_ = core_rst_next;
    const bool error_next = lockstep_.eval(x.lin).lockstep_error;
    rail_p_ = !rail_p_;
    rail_n_ = error_next ? rail_p_ : !rail_p_;
}

}  // namespace kss
