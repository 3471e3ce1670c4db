// Behavioural memory system: byte banks, peripheral region, grant latency and stuck modes.
#include "mem_model.h"

namespace tb {

MemModel::MemModel(const KgParams& params, uint64_t seed) : params_(params), rng_(seed) {
    for (auto& bank : banks_) {
        bank.resize(ram_words(params));
        for (auto& byte : bank) byte = static_cast<uint8_t>(rng_.u32());
    }
    periph_regs_.resize(64);
    for (auto& word : periph_regs_) word = rng_.u32();
    rdata_ = rng_.u32();
}

RegionTiming& MemModel::timing_of(uint32_t addr) {
    return in_ram_window(params_, addr) ? ram_timing : periph_timing;
}

uint32_t MemModel::draw_latency(RegionTiming& timing) {
    if (!timing.scripted.empty()) {
        const uint32_t latency = timing.scripted.front();
        timing.scripted.pop_front();
        return latency;
    }
    switch (timing.mode) {
    case GrantMode::kFixed: return timing.latency;
    case GrantMode::kRandom: return rng_.range(timing.latency_lo, timing.latency_hi);
    case GrantMode::kNever: return kNeverGrant;
    case GrantMode::kStuckHigh: return 0;
    }
    return 0;
}

bool MemModel::grant(bool req, uint32_t addr, uint8_t we, uint32_t wdata) {
    if (timing_of(addr).mode == GrantMode::kStuckHigh && timing_of(addr).scripted.empty()) {
        return true;
    }
    if (!req) {
        // A request that vanished (abort or drop) still sees its grant at the
        // scheduled cycle, so a grant coincident with the abort is produced.
        if (busy_) return latency_ != kNeverGrant && wait_ >= latency_;
        return garbage_grant ? rng_.chance(0.5) : false;
    }
    const bool same = busy_ && addr == busy_addr_ && we == busy_we_ && wdata == busy_wdata_;
    if (!same) {
        busy_ = true;
        busy_addr_ = addr;
        busy_we_ = we;
        busy_wdata_ = wdata;
        wait_ = 0;
        latency_ = stuck_words.count(addr) ? kNeverGrant : draw_latency(timing_of(addr));
    }
    return latency_ != kNeverGrant && wait_ >= latency_;
}

uint32_t MemModel::read_word(uint32_t word_index) const {
    return (uint32_t(banks_[3][word_index]) << 24) | (uint32_t(banks_[2][word_index]) << 16) |
           (uint32_t(banks_[1][word_index]) << 8) | banks_[0][word_index];
}

void MemModel::write_word(uint32_t word_index, uint32_t value) {
    for (int lane = 0; lane < 4; ++lane) {
        banks_[lane][word_index] = static_cast<uint8_t>(value >> (8 * lane));
    }
}

uint32_t MemModel::periph_read(uint32_t addr) const { return periph_regs_[addr & 63u]; }

void MemModel::edge(bool req, uint32_t addr, uint8_t we, uint32_t wdata, bool granted) {
    const bool access = req && granted;
    if (access) {
        ++accesses_;
        if (in_ram_window(params_, addr)) {
            // Only the low word-address bits reach the banks: an aliased
            // address lands on the low word.
            const uint32_t index = ram_index(params_, addr);
            for (int lane = 0; lane < 4; ++lane) {
                if (we & (1u << lane)) banks_[lane][index] = static_cast<uint8_t>(wdata >> (8 * lane));
            }
            rdata_ = read_word(index);
        } else {
            uint32_t& reg = periph_regs_[addr & 63u];
            for (int lane = 0; lane < 4; ++lane) {
                if (we & (1u << lane)) {
                    reg = (reg & ~(0xFFu << (8 * lane))) | (wdata & (0xFFu << (8 * lane)));
                }
            }
            rdata_ = periph_read(addr);
        }
    } else {
        rdata_ = rng_.u32();
    }
    if (req && !granted) {
        ++wait_;
    } else {
        busy_ = false;
    }
}

}  // namespace tb
