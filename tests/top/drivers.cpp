// Traffic sources: directed and random core traffic, the GCD core and the bring-up host.
#include "drivers.h"

namespace tb {

CoreRequest DirectedCore::request() {
    if (queue.empty()) return CoreRequest();
    const DirectedAccess& head = queue.front();
    CoreRequest req = head.req;
    if (head.break_after >= 0 && paused_cycles > uint64_t(head.break_after)) {
        switch (head.how) {
        case HoldBreak::kAddress: req.addr = head.new_addr; break;
        case HoldBreak::kEnables: req.we = head.new_we; break;
        case HoldBreak::kData: req.wdata = head.new_wdata; break;
        case HoldBreak::kDrop: req.valid = false; break;
        case HoldBreak::kNone: break;
        }
    }
    return req;
}

void DirectedCore::edge(bool grant, uint32_t rdata) {
    if (data_phase_next) last_rdata = rdata;
    data_phase_next = false;
    if (queue.empty()) return;
    const CoreRequest req = request();
    const DirectedAccess& head = queue.front();
    const bool broken = head.break_after >= 0 && paused_cycles > uint64_t(head.break_after);
    if (grant || (broken && head.how == HoldBreak::kDrop) || !req.valid) {
        data_phase_next = grant;
        queue.pop_front();
        paused_cycles = 0;
        ++completed;
        return;
    }
    ++paused_cycles;
}

CoreRequest GcdCore::request() {
    if (injecting_) return inject.request();
    return iss.request();
}

void GcdCore::edge(bool grant, uint32_t rdata) {
    if (injecting_) {
        inject.edge(grant, rdata);
        iss.edge(false, rdata);
        if (inject.paused_cycles == 0 && inject.empty()) injecting_ = false;
        return;
    }
    iss.edge(grant, rdata);
    // A rogue access goes in only between two of the routine's accesses.
    if (grant && !inject.empty()) injecting_ = true;
}

RandomCore::RandomCore(const KgParams& params, const RandomCoreConfig& config, uint64_t seed)
    : params_(params), config_(config), rng_(seed), data_rng_(seed ^ 0x5DA7A5EEDull) {
    if (config_.ram_hi_word == 0) config_.ram_hi_word = ram_words(params) - 1;
    fresh();
}

void RandomCore::fresh() {
    current_ = CoreRequest();
    if (!rng_.chance(config_.p_gap)) current_ = make();
}

CoreRequest RandomCore::make() {
    CoreRequest req;
    req.valid = true;
    ++requests;
    const double total = config_.w_ram + config_.w_alias + config_.w_protected + config_.w_periph;
    double pick = rng_.range(0, 1000000) / 1000000.0 * total;
    const uint32_t window_shift = params_.addr_w - 3;
    if ((pick -= config_.w_ram) < 0) {
        req.addr = rng_.range(config_.ram_lo_word, config_.ram_hi_word);
    } else if ((pick -= config_.w_alias) < 0) {
        const int alias_w = params_.addr_w - 3 - ram_words_w(params_);
        const uint32_t alias = rng_.range(1, (1u << alias_w) - 1);
        req.addr = (alias << ram_words_w(params_)) | rng_.range(0, ram_words(params_) - 1);
    } else if ((pick -= config_.w_protected) < 0) {
        const uint32_t top = params_.protect_top ? params_.protect_top : ram_words(params_);
        req.addr = rng_.range(0, top - 1);
    } else {
        req.addr = (rng_.range(1, 7) << window_shift) | rng_.range(0, config_.periph_words - 1);
    }
    static const uint8_t kLegal[] = {0x0, 0x1, 0x2, 0x4, 0x8, 0x3, 0xC, 0xF};
    static const uint8_t kIllegal[] = {0x5, 0x6, 0x7, 0x9, 0xA, 0xB, 0xD, 0xE};
    if (rng_.chance(config_.p_illegal)) {
        req.we = kIllegal[rng_.range(0, 7)];
    } else if (rng_.chance(config_.p_read)) {
        req.we = 0;
    } else {
        req.we = kLegal[rng_.range(1, 7)];
    }
    req.wdata = rng_.u32();
    return req;
}

void RandomCore::edge(bool grant, uint32_t) {
    if (!current_.valid) {
        fresh();
        return;
    }
    if (grant) {
        fresh();
        return;
    }
    // Paused: hold, or break the hold rule on purpose.
    if (config_.p_violate > 0 && rng_.chance(config_.p_violate)) {
        ++violations;
        switch (rng_.range(0, 2)) {
        case 0: current_.addr ^= 1u << rng_.range(0, ram_words_w(params_) - 1); break;
        case 1: current_.we = static_cast<uint8_t>(current_.we ^ (1u << rng_.range(0, 3))); break;
        default: current_ = CoreRequest(); break;
        }
    }
    if (current_.valid && config_.p_data_change > 0 && data_rng_.chance(config_.p_data_change)) {
        current_.wdata ^= data_rng_.u32() | 1u;   // never the same data
        if (current_.we != 0) ++write_data_changes;
        else ++read_data_changes;
    }
}

void DbgHost::on_reset() {
    presenting_.reset();
    outstanding_.reset();
    have_next_ = false;
    gap_left_ = 0;
}

void DbgHost::prepare(uint64_t cycle, bool response_now) {
    if (presenting_) return;
    if (outstanding_ && !response_now) return;
    if (!have_next_) {
        if (!queue.empty()) {
            next_ = queue.front();
            queue.pop_front();
            have_next_ = true;
        } else if (source && source(next_)) {
            have_next_ = true;
        }
        if (have_next_) gap_left_ = next_.gap;
    }
    if (!have_next_) return;
    if (gap_left_ > 0) {
        --gap_left_;
        return;
    }
    presenting_.reset(new Live());
    presenting_->access = next_;
    presenting_->first_cycle = cycle;
    have_next_ = false;
}

void DbgHost::request(KgInputs& in) const {
    in.dbg_req = presenting_ != nullptr;
    if (presenting_) {
        in.dbg_addr = presenting_->access.addr;
        in.dbg_we = presenting_->access.we;
        in.dbg_wdata = presenting_->access.wdata;
    } else {
        in.dbg_addr = 0;
        in.dbg_we = 0;
        in.dbg_wdata = 0;
    }
}

void DbgHost::observe(uint64_t cycle, bool rvalid, uint32_t rdata, int rresp, bool grant,
                      bool core_pause) {
    if (presenting_ && core_pause) ++presenting_->core_pauses;
    if (rvalid) {
        if (!outstanding_) {
            if (error.empty()) error = "s_dbg_rvalid with no access outstanding";
        } else {
            const uint64_t latency = cycle - outstanding_->first_cycle;
            ++stats.responses;
            if (outstanding_->access.measure) {
                ++stats.measured;
                if (latency > stats.max_latency) stats.max_latency = latency;
                stats.latency_hist[latency < 7 ? latency : 7]++;
                stats.total_core_pauses += outstanding_->core_pauses;
                if (outstanding_->core_pauses > stats.max_core_pauses) {
                    stats.max_core_pauses = outstanding_->core_pauses;
                }
            }
            if (outstanding_->access.done) outstanding_->access.done(rdata, rresp);
            outstanding_.reset();
        }
    } else if (outstanding_ && core_pause) {
        ++outstanding_->core_pauses;
    }
    if (presenting_ && grant) {
        if (outstanding_ && error.empty()) error = "s_dbg_grant with a response still due";
        outstanding_ = std::move(presenting_);
    }
}

}  // namespace tb
