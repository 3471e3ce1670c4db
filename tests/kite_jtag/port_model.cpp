// Bring-up port model: accept slot, response timing, memory and protocol checks.
#include "port_model.h"

#include <cstdio>

namespace jtag {

bool legal_enables(uint32_t we) {
    switch (we & 15) {
    case 0x0: case 0x1: case 0x2: case 0x4: case 0x8: case 0x3: case 0xC: case 0xF: return true;
    default: return false;
    }
}

PortModel::PortModel(uint64_t seed, int addr_w)
    : rng_(seed), addr_mask_(addr_w >= 32 ? 0xFFFFFFFFu : ((1u << addr_w) - 1)) {}

void PortModel::reset() {
    grant_ = true;
    rvalid_ = false;
    rdata_ = 0;
    rresp_ = 0;
    presenting_ = false;
    slot_busy_ = false;
    master_reset_since_accept_ = false;
    log.clear();
    mem_.clear();
    error.clear();
    next_latency_ = draw(grant_lo, grant_hi);
    grant_ = next_latency_ == 0;
}

uint32_t PortModel::draw(uint32_t lo, uint32_t hi) {
    if (hi <= lo) return lo;
    return lo + uint32_t(rng_() % (uint64_t(hi) - lo + 1));
}

void PortModel::fail(const std::string& why) {
    if (error.empty()) {
        char text[64];
        std::snprintf(text, sizeof text, "bring-up port, cycle %llu: ", (unsigned long long)cycle);
        error = text + why;
    }
}

uint32_t PortModel::initial_word(uint32_t addr) {
    uint64_t mix = (uint64_t(addr) + 0x9E3779B97F4A7C15ull) * 0xBF58476D1CE4E5B9ull;
    mix ^= mix >> 31;
    return uint32_t(mix ^ (mix >> 32));
}

uint32_t PortModel::reg_word(uint32_t addr) { return 0xA5000000u ^ (addr * 0x01000193u); }

uint32_t PortModel::read(uint32_t addr) const {
    auto found = mem_.find(addr);
    return found == mem_.end() ? initial_word(addr) : found->second;
}

uint32_t PortModel::answer_resp(uint32_t addr, uint32_t we) const {
    const uint32_t window = (addr >> 27) & 7;
    if (window == kWinRam) return legal_enables(we) ? 0 : 2;
    if (window == kWinTimeout) return 3;
    if (window == kWinRegs) return (we == 0 || we == 15) ? 0 : 2;
    return 1;
}

void PortModel::edge(bool req, uint32_t addr, uint32_t we, uint32_t wdata, bool master_rst) {
    ++cycle;
    if (master_rst) master_reset_since_accept_ = true;
    addr &= addr_mask_;
    // Hold rule: an un-granted request stays, unchanged, except at a master reset.
    if (presenting_ && !master_rst) {
        if (!req) {
            fail("m_dbg_req fell before its grant");
        } else if (addr != pres_addr_ || we != pres_we_ || wdata != pres_wdata_) {
            fail("request changed before its grant");
        }
    }
    if (req && slot_busy_ && !master_reset_since_accept_) {
        fail("second request while a response is outstanding");
    }
    const bool accepted = req && grant_;
    rvalid_ = false;
    rdata_ = 0;
    rresp_ = 0;
    auto countdown = [this]() {
        if (--slot_countdown_ == 0) {
            rvalid_ = true;
            rdata_ = slot_.rdata;
            rresp_ = slot_.resp;
            slot_busy_ = false;
        }
    };
    if (slot_busy_) countdown();
    if (accepted) {
        PortAccess access;
        access.addr = addr;
        access.we = we;
        access.wdata = wdata;
        access.cycle = cycle;
        access.resp = answer_resp(addr, we);
        const uint32_t window = (addr >> 27) & 7;
        if (access.resp == 0 && window == kWinRam) {
            uint32_t word = read(addr);
            for (int lane = 0; lane < 4; ++lane) {
                if (we & (1u << lane)) word = (word & ~(0xFFu << (8 * lane))) | (wdata & (0xFFu << (8 * lane)));
            }
            if (we) mem_[addr] = word;
            access.rdata = we ? 0 : word;
        } else if (access.resp == 0 && window == kWinRegs) {
            access.rdata = we ? 0 : reg_word(addr);
        }
        log.push_back(access);
        slot_ = access;
        slot_busy_ = true;
        master_reset_since_accept_ = master_rst;
        // rvalid in the cycle that is the latency after the accept cycle.
        slot_countdown_ = access.resp == 3 ? timeout_cycles : draw(resp_lo, resp_hi);
        if (slot_countdown_ < 1) slot_countdown_ = 1;
        countdown();
        presenting_ = false;
        next_latency_ = draw(grant_lo, grant_hi);
    } else if (req && !master_rst) {
        if (!presenting_) {
            presenting_ = true;
            pres_addr_ = addr;
            pres_we_ = we;
            pres_wdata_ = wdata;
            pres_wait_ = 0;
            pres_latency_ = next_latency_;
        }
        ++pres_wait_;
    } else {
        presenting_ = false;
    }
    // Grant of the next cycle from registered state only (high in a response cycle
    // too, as the guard's).
    grant_ = !slot_busy_ && (presenting_ ? pres_wait_ >= pres_latency_ : next_latency_ == 0);
}

}  // namespace jtag
