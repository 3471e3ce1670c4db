// Reference model of kite_scrub: owner choice and lock, scrub, write-back and init engines,
// data phase, registers and interrupts, each as the specification states it.
#include "ks_model.h"

#include "ks_code.h"

namespace ks {

namespace {
constexpr uint32_t kCountMax = 0xFFFF;
uint32_t sat_add(uint32_t value, uint32_t add) {
    const uint32_t sum = value + add;
    return sum > kCountMax ? kCountMax : sum;
}
int popcount4(uint32_t value) { return __builtin_popcount(value & 0xFu); }
}  // namespace

Model::Model(const Params& params) : params_(params) { reset_state(); }

void Model::reset_state() {
    s_ = State();
    s_.init_active = params_.init_on_reset != 0;
    s_.init_addr = 0;
    s_.scrub_end = params_.words() - 1;
}

bool Model::idle() const {
    return !s_.lock && !s_.dph_master && !s_.dph_scrub && !s_.wb_pending && s_.starve == 0 &&
           !s_.restart && !s_.pass_active && s_.scrub_addr == 0 &&
           s_.init_active == (params_.init_on_reset != 0) && s_.init_addr == 0;
}

Decision Model::decide(const Inputs& in) const {
    Decision d;
    // Scrub due: enabled, the gap count at INTERVAL, no restart pending, and in one-pass mode
    // only while a pass is active (section "Scrub range").
    const bool due = s_.scrub_en && s_.gap >= s_.interval && !s_.restart && (!s_.one_pass || s_.pass_active);
    d.scrub_due = due;
    d.steal_wanted = !s_.init_active && (s_.wb_pending || due);
    d.forced = d.steal_wanted && s_.starve >= s_.force_after;
    if (s_.lock) {
        d.locked = true;
        d.owner = s_.lock_owner;
    } else if (s_.init_active) {
        d.owner = kOwnerInit;
    } else if (d.steal_wanted && (!in.mem_req || d.forced)) {
        d.owner = s_.wb_pending ? kOwnerWriteback : kOwnerScrub;
    } else {
        d.owner = kOwnerMaster;
    }
    return d;
}

Outputs Model::eval(const Inputs& in) const {
    Outputs out;
    const Decision d = decide(in);
    const uint32_t addr_mask = params_.words() - 1;
    uint32_t data = in.mem_wdata;
    switch (d.owner) {
    case kOwnerMaster:
        out.ram_req = in.mem_req;
        out.ram_addr = in.mem_addr & addr_mask;
        out.ram_we = in.mem_req ? (in.mem_we & 0xF) : 0;
        break;
    case kOwnerScrub:
        out.ram_req = true;
        out.ram_addr = s_.scrub_addr;
        out.ram_we = 0;
        break;
    case kOwnerWriteback:
        out.ram_req = true;
        out.ram_addr = s_.wb_addr;
        out.ram_we = s_.wb_lanes;
        data = s_.wb_data;
        break;
    case kOwnerInit:
        out.ram_req = true;
        out.ram_addr = s_.init_addr;
        out.ram_we = 0xF;
        data = 0;
        break;
    }
    out.ram_wdata = encode_word(data);
    if (s_.inj_arm) {
        const int lane = static_cast<int>(s_.inj_lane);
        const bool master_write = d.owner == kOwnerMaster && in.mem_req && ((in.mem_we >> lane) & 1);
        if (master_write || d.owner == kOwnerInit) {
            out.ram_wdata = with_lane(out.ram_wdata, lane,
                                      static_cast<uint16_t>(lane_of(out.ram_wdata, lane) ^ s_.inj_mask));
        }
    }
    out.mem_grant = d.owner == kOwnerMaster && in.mem_req && in.ram_grant;
    if (s_.dph_master) {
        for (int lane = 0; lane < kLanes; ++lane) {
            const Decoded dec = decode(lane_of(in.ram_rdata, lane));
            out.mem_rdata |= uint32_t(dec.data) << (8 * lane);
            if (dec.uncorrectable) out.mem_rerr |= static_cast<uint8_t>(1u << lane);
        }
    }
    out.init_done = !s_.init_active;
    out.irq_uncorrectable = s_.irq_ue;
    out.irq_correctable = s_.irq_ce;
    out.irq_pass = s_.irq_pass;
    out.prdata = s_.prdata;
    out.pready = true;
    out.pslverr = s_.pslverr;
    return out;
}

uint32_t Model::read_register(uint32_t paddr) const {
    switch (paddr & 0xFFCu) {
    case kRegId: return kIdValue;
    case kRegConfig:
        return uint32_t(params_.ram_bytes_log2) | (uint32_t(params_.init_on_reset & 1) << 8);
    case kRegCtrl:
        return uint32_t(s_.scrub_en) | (uint32_t(s_.wb_en) << 1) | (uint32_t(s_.ue_irq_en) << 2) |
               (uint32_t(s_.ce_irq_en) << 3) | (uint32_t(s_.one_pass) << 4) | (uint32_t(s_.pass_irq_en) << 5);
    case kRegTiming: return s_.interval | (s_.force_after << 16);
    case kRegCeThreshold: return s_.ce_threshold;
    case kRegStatus:
        return uint32_t(s_.st_ue) | (uint32_t(s_.st_ce) << 1) | (uint32_t(s_.st_thr) << 2) |
               (uint32_t(s_.st_pass) << 3) | (uint32_t(s_.st_pass_done) << 4) | (uint32_t(s_.init_active) << 8) |
               (uint32_t(s_.wb_pending) << 9) | (uint32_t(s_.pass_active) << 10);
    case kRegCeCount: return s_.ce_count;
    case kRegUeCount: return s_.ue_count;
    case kRegCeAddr: return s_.st_ce ? s_.ce_addr : 0;
    case kRegCeInfo: return s_.st_ce ? (s_.ce_lane | (s_.ce_syn << 4) | (s_.ce_src << 12)) : 0;
    case kRegUeAddr: return s_.st_ue ? s_.ue_addr : 0;
    case kRegUeInfo: return s_.st_ue ? (s_.ue_lane | (s_.ue_syn << 4) | (s_.ue_src << 12)) : 0;
    case kRegPassCount: return s_.pass_count;
    case kRegScrubAddr: return s_.scrub_addr;
    case kRegWbDone: return s_.wb_done;
    case kRegWbDropped: return s_.wb_dropped;
    case kRegInject: return s_.inj_mask | (s_.inj_lane << 16) | (uint32_t(s_.inj_arm) << 31);
    case kRegScrubStart: return s_.scrub_start;
    case kRegScrubEnd: return s_.scrub_end;
    default: return 0;
    }
}

void Model::step(const Inputs& in) {
    last_ce_lanes = 0;
    last_ue_lanes = 0;
    last_pass = false;
    last_pass_end = false;
    last_restart = false;
    last_wb_done = false;
    last_wb_dropped = 0;
    if (in.rst) {
        reset_state();
        return;
    }
    const Decision d = decide(in);
    const Outputs out = eval(in);
    // A read returns the register as it stands in the setup cycle, before this edge.
    const uint32_t read_value = read_register(in.paddr);
    const State old = s_;
    State& n = s_;
    const uint32_t words = params_.words();
    const bool granted = out.ram_req && in.ram_grant;

    // Lock and data phase.
    n.lock = out.ram_req && !in.ram_grant;
    n.lock_owner = d.owner;
    n.dph_master = d.owner == kOwnerMaster && in.mem_req && in.ram_grant && (in.mem_we & 0xF) == 0;
    n.dph_scrub = d.owner == kOwnerScrub && in.ram_grant;
    if (n.dph_master || n.dph_scrub) n.dph_addr = out.ram_addr;

    // APB transfer of this cycle.
    const bool setup = in.psel && !in.penable;
    const bool access = in.psel && in.penable;
    const uint32_t offset = in.paddr & 0xFFCu;
    const bool write = access && in.pwrite && mapped(in.paddr);
    const bool init_cmd = write && offset == kRegCtrl && (in.pwdata & kCtrlInitBit);
    const bool init_taken = init_cmd && !old.init_active;
    // A pass command: a CTRL write with PASS_START and ONE_PASS both 1 (section "One-pass mode").
    const bool pass_cmd = write && offset == kRegCtrl && (in.pwdata & kCtrlPassStartBit) && (in.pwdata & kCtrlOnePassBit);
    const bool range_write = write && (offset == kRegScrubStart || offset == kRegScrubEnd);

    // Data phase decode.
    const bool dph_valid = old.dph_master || old.dph_scrub;
    uint8_t ce_lanes = 0;
    uint8_t ue_lanes = 0;
    uint32_t fixed = 0;
    uint8_t syndromes[kLanes] = {};
    for (int lane = 0; lane < kLanes; ++lane) {
        const Decoded dec = decode(lane_of(in.ram_rdata, lane));
        fixed |= uint32_t(dec.data) << (8 * lane);
        syndromes[lane] = dec.syndrome;
        if (dec.correctable) ce_lanes |= static_cast<uint8_t>(1u << lane);
        if (dec.uncorrectable) ue_lanes |= static_cast<uint8_t>(1u << lane);
    }
    if (!dph_valid) {
        ce_lanes = 0;
        ue_lanes = 0;
    }

    // Write-back slot.
    const bool master_write = d.owner == kOwnerMaster && in.mem_req && in.ram_grant && (in.mem_we & 0xF) != 0;
    const uint32_t master_addr = in.mem_addr & (words - 1);
    int dropped = 0;
    bool wb_done = false;
    if (old.wb_pending) {
        if (d.owner == kOwnerWriteback && in.ram_grant) {
            n.wb_pending = false;
            wb_done = true;
        } else {
            if (master_write && master_addr == old.wb_addr) {
                n.wb_lanes = old.wb_lanes & static_cast<uint8_t>(~in.mem_we & 0xF);
                if (n.wb_lanes == 0) {
                    n.wb_pending = false;
                    ++dropped;
                }
            }
            if (n.wb_pending && init_taken && d.owner != kOwnerWriteback) {
                n.wb_pending = false;
                ++dropped;
            }
        }
    }
    if (dph_valid && old.wb_en && ce_lanes != 0) {
        uint8_t lanes = ce_lanes;
        if (master_write && master_addr == old.dph_addr) lanes &= static_cast<uint8_t>(~in.mem_we & 0xF);
        if (!old.wb_pending && !old.init_active && !init_taken && lanes != 0) {
            n.wb_pending = true;
            n.wb_addr = old.dph_addr;
            n.wb_lanes = lanes;
            n.wb_data = fixed;
        } else {
            ++dropped;
        }
    }

    // Init engine.
    if (old.init_active) {
        if (d.owner == kOwnerInit && in.ram_grant) {
            if (old.init_addr == words - 1) {
                n.init_active = false;
                n.init_addr = 0;
            } else {
                n.init_addr = old.init_addr + 1;
            }
        }
    } else if (init_taken) {
        n.init_active = true;
        n.init_addr = 0;
    }

    // Scrub engine.
    // The restart flag clears at the first edge with no scrub read on the port un-granted; the
    // address then becomes START, and a locked scrub read granted at that edge counts no pass.
    bool pass = false;
    bool pass_end = false;
    const bool scrub_granted = d.owner == kOwnerScrub && in.ram_grant;
    const bool scrub_waiting = d.owner == kOwnerScrub && !in.ram_grant;
    const bool restart_now = old.restart && !scrub_waiting;
    if (scrub_granted) {
        n.gap = 1;
        ++tally_.scrub_reads;
    } else {
        n.gap = old.gap >= kCountMax ? kCountMax : old.gap + 1;
    }
    if (restart_now) {
        n.scrub_addr = old.scrub_start;
        ++tally_.restarts;
    } else if (scrub_granted) {
        pass = old.scrub_addr == old.scrub_end;
        n.scrub_addr = pass ? old.scrub_start : (old.scrub_addr + 1) & (words - 1);
        pass_end = pass && old.one_pass && old.pass_active;
    }
    n.restart = range_write || pass_cmd || (old.restart && !restart_now);
    if (pass_cmd) {
        n.pass_active = true;
    } else if (!old.one_pass || pass_end) {
        n.pass_active = false;
    }
    if (!d.steal_wanted || d.owner == kOwnerScrub || d.owner == kOwnerWriteback) {
        n.starve = 0;
    } else {
        n.starve = old.starve >= kCountMax ? kCountMax : old.starve + 1;
    }

    // Injection taken by this cycle's write.
    bool inject_taken = false;
    if (old.inj_arm && granted) {
        const int lane = static_cast<int>(old.inj_lane);
        inject_taken = (d.owner == kOwnerMaster && in.mem_req && ((in.mem_we >> lane) & 1)) ||
                       d.owner == kOwnerInit;
    }

    // Register writes first.
    bool clear_ce = false, clear_ue = false, clear_pass = false, clear_wb_done = false,
         clear_wb_dropped = false;
    bool inject_written = false;
    bool st_ue = old.st_ue, st_ce = old.st_ce, st_thr = old.st_thr, st_pass = old.st_pass;
    bool st_pass_done = old.st_pass_done;
    if (write) {
        switch (offset) {
        case kRegCtrl:
            n.scrub_en = in.pwdata & 1;
            n.wb_en = (in.pwdata >> 1) & 1;
            n.ue_irq_en = (in.pwdata >> 2) & 1;
            n.ce_irq_en = (in.pwdata >> 3) & 1;
            n.one_pass = (in.pwdata >> 4) & 1;
            n.pass_irq_en = (in.pwdata >> 5) & 1;
            break;
        case kRegScrubStart: n.scrub_start = in.pwdata & (words - 1); break;
        case kRegScrubEnd: n.scrub_end = in.pwdata & (words - 1); break;
        case kRegTiming:
            n.interval = in.pwdata & 0xFFFF;
            n.force_after = in.pwdata >> 16;
            break;
        case kRegCeThreshold: n.ce_threshold = in.pwdata & 0xFFFF; break;
        case kRegStatus:
            if (in.pwdata & 1) st_ue = false;
            if (in.pwdata & 2) st_ce = false;
            if (in.pwdata & 4) st_thr = false;
            if (in.pwdata & 8) st_pass = false;
            if (in.pwdata & kStatusPassDoneBit) st_pass_done = false;
            break;
        case kRegCeCount: clear_ce = true; break;
        case kRegUeCount: clear_ue = true; break;
        case kRegPassCount: clear_pass = true; break;
        case kRegWbDone: clear_wb_done = true; break;
        case kRegWbDropped: clear_wb_dropped = true; break;
        case kRegInject:
            inject_written = true;
            n.inj_mask = in.pwdata & 0x1FFF;
            n.inj_lane = (in.pwdata >> 16) & 3;
            n.inj_arm = (in.pwdata >> 31) & 1;
            break;
        default: break;
        }
    }
    if (!inject_written && inject_taken) n.inj_arm = false;

    // Then the events.
    const int ce_n = popcount4(ce_lanes);
    const int ue_n = popcount4(ue_lanes);
    const uint32_t ce_base = clear_ce ? 0 : old.ce_count;
    n.ce_count = sat_add(ce_base, ce_n);
    if (ce_base < old.ce_threshold && n.ce_count >= old.ce_threshold) st_thr = true;
    n.ue_count = sat_add(clear_ue ? 0 : old.ue_count, ue_n);
    const uint32_t source = old.dph_scrub ? 1 : 0;
    if (ce_n > 0) {
        if (!st_ce) {
            n.ce_addr = old.dph_addr;
            n.ce_lane = __builtin_ctz(ce_lanes);
            n.ce_syn = syndromes[n.ce_lane];
            n.ce_src = source;
        }
        st_ce = true;
    }
    if (ue_n > 0) {
        if (!st_ue) {
            n.ue_addr = old.dph_addr;
            n.ue_lane = __builtin_ctz(ue_lanes);
            n.ue_syn = syndromes[n.ue_lane];
            n.ue_src = source;
        }
        st_ue = true;
    }
    n.pass_count = sat_add(clear_pass ? 0 : old.pass_count, pass ? 1 : 0);
    if (pass) st_pass = true;
    if (pass_end) st_pass_done = true;
    n.wb_done = sat_add(clear_wb_done ? 0 : old.wb_done, wb_done ? 1 : 0);
    n.wb_dropped = sat_add(clear_wb_dropped ? 0 : old.wb_dropped, dropped);
    n.st_ue = st_ue;
    n.st_ce = st_ce;
    n.st_thr = st_thr;
    n.st_pass = st_pass;
    n.st_pass_done = st_pass_done;

    // Output flops: interrupts one cycle after their status and enable, APB read data.
    n.irq_ue = old.ue_irq_en && old.st_ue;
    n.irq_ce = old.ce_irq_en && old.st_thr;
    n.irq_pass = old.pass_irq_en && old.st_pass_done;
    if (setup) {
        n.prdata = in.pwrite ? 0 : read_value;
        n.pslverr = !mapped(in.paddr);
    } else {
        n.prdata = 0;
        n.pslverr = false;
    }

    last_ce_lanes = ce_n;
    last_ue_lanes = ue_n;
    last_pass = pass;
    last_pass_end = pass_end;
    last_restart = restart_now;
    last_wb_done = wb_done;
    last_wb_dropped = dropped;
    tally_.ce_lanes += ce_n;
    tally_.ue_lanes += ue_n;
    tally_.passes += pass ? 1 : 0;
    tally_.pass_ends += pass_end ? 1 : 0;
    tally_.wb_done += wb_done ? 1 : 0;
    tally_.wb_dropped += dropped;
    tally_.inject_taken += inject_taken ? 1 : 0;
}

}  // namespace ks
