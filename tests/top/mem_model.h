// Behavioural memory system on the guard's memory port: four byte-wide RAM banks
// sharing one word address, and a peripheral region, each with its own grant latency.
#pragma once
#include <cstdint>
#include <deque>
#include <set>
#include <vector>

#include "tb_common.h"

namespace tb {

enum class GrantMode { kFixed, kRandom, kNever, kStuckHigh };

struct RegionTiming {
    GrantMode mode = GrantMode::kFixed;
    uint32_t latency = 0;      // kFixed
    uint32_t latency_lo = 0;   // kRandom
    uint32_t latency_hi = 3;
    // Latencies used, in order, by the next new requests before the mode applies.
    std::deque<uint32_t> scripted;
};

constexpr uint32_t kNeverGrant = 0xFFFFFFFFu;

class MemModel {
public:
    MemModel(const KgParams& params, uint64_t seed);

    RegionTiming ram_timing;
    RegionTiming periph_timing;
    // Word addresses the memory never grants (a stuck slave behind one address).
    std::set<uint32_t> stuck_words;
    // Drive random levels on m_mem_grant while m_mem_req is low.
    bool garbage_grant = false;

    // Start of a cycle: the data-phase word or garbage.
    uint32_t rdata() const { return rdata_; }
    // The grant for this cycle's request (which never depends on the grant).
    bool grant(bool req, uint32_t addr, uint8_t we, uint32_t wdata);
    // Clock edge: performs a granted access and sets up the next data phase.
    void edge(bool req, uint32_t addr, uint8_t we, uint32_t wdata, bool grant);

    uint32_t read_word(uint32_t word_index) const;
    void write_word(uint32_t word_index, uint32_t value);
    uint32_t ram_word_count() const { return static_cast<uint32_t>(banks_[0].size()); }
    uint64_t accesses() const { return accesses_; }

private:
    uint32_t draw_latency(RegionTiming& timing);
    RegionTiming& timing_of(uint32_t addr);
    uint32_t periph_read(uint32_t addr) const;

    KgParams params_;
    Rng rng_;
    std::vector<uint8_t> banks_[4];   // banks_[lane][word]; lane 3 is bits 31..24
    std::vector<uint32_t> periph_regs_;
    uint32_t rdata_ = 0;
    bool busy_ = false;
    uint32_t busy_addr_ = 0;
    uint8_t busy_we_ = 0;
    uint32_t busy_wdata_ = 0;
    uint32_t wait_ = 0;
    uint32_t latency_ = 0;
    bool data_phase_next_ = false;
    uint32_t data_next_ = 0;
    uint64_t accesses_ = 0;
};

}  // namespace tb
