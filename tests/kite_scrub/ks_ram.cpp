// Four 13-bit banks: power-up contents random, grant after the drawn wait states.
#include "ks_ram.h"

namespace ks {

namespace {
constexpr uint32_t kNever = 0xFFFFFFFFu;
constexpr uint64_t kDataMask = (uint64_t(1) << 52) - 1;
}  // namespace

Ram13::Ram13(uint32_t words, uint64_t seed) : rng_(seed) {
    for (auto& bank : banks_) {
        bank.resize(words);
        for (auto& code : bank) code = static_cast<uint16_t>(rng_.u32() & 0x1FFF);
    }
    rdata_ = rng_.u64() & kDataMask;
}

uint64_t Ram13::word(uint32_t index) const {
    uint64_t packed = 0;
    for (int lane = 0; lane < 4; ++lane) packed |= uint64_t(banks_[lane][index]) << (13 * lane);
    return packed;
}

uint32_t Ram13::draw_latency() {
    if (!scripted.empty()) {
        const uint32_t value = scripted.front();
        scripted.pop_front();
        return value;
    }
    switch (mode) {
    case GrantMode::kFixed: return latency;
    case GrantMode::kRandom: return rng_.range(latency_lo, latency_hi);
    case GrantMode::kNever: return kNever;
    case GrantMode::kStuckHigh: return 0;
    }
    return 0;
}

bool Ram13::grant(bool req, uint32_t addr, uint8_t we, uint64_t wdata) {
    if (mode == GrantMode::kStuckHigh && scripted.empty()) return true;
    if (!req) return garbage_grant ? rng_.chance(0.5) : false;
    // A write's data is part of the request; a read's is not.
    const bool same = busy_ && addr == busy_addr_ && we == busy_we_ && (we == 0 || wdata == busy_wdata_);
    if (!same) {
        busy_ = true;
        busy_addr_ = addr;
        busy_we_ = we;
        busy_wdata_ = wdata;
        wait_ = 0;
        latency_now_ = draw_latency();
    }
    // A mode change to kNever also stops a request already waiting.
    if (mode == GrantMode::kNever && scripted.empty()) return false;
    return latency_now_ != kNever && wait_ >= latency_now_;
}

void Ram13::edge(bool req, uint32_t addr, uint8_t we, uint64_t wdata, bool granted) {
    if (req && granted) {
        ++accesses;
        const uint32_t index = addr % words();
        for (int lane = 0; lane < 4; ++lane) {
            if (we & (1u << lane)) banks_[lane][index] = static_cast<uint16_t>((wdata >> (13 * lane)) & 0x1FFF);
        }
        rdata_ = word(index);
        busy_ = false;
    } else {
        rdata_ = rng_.u64() & kDataMask;
        if (req) {
            ++wait_;
        } else {
            busy_ = false;
        }
    }
}

}  // namespace ks
