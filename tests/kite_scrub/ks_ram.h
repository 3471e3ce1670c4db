// Behavioural model of the four 13-bit RAM banks behind kite_scrub: shared word address,
// programmable, random, scripted and stuck grants, bit flips at chosen times.
#pragma once
#include <cstdint>
#include <deque>
#include <random>
#include <vector>

namespace ks {

class Rng {
public:
    explicit Rng(uint64_t seed) : engine_(seed) {}
    uint32_t u32() { return static_cast<uint32_t>(engine_()); }
    uint64_t u64() { return engine_(); }
    // Uniform in [lo, hi].
    uint32_t range(uint32_t lo, uint32_t hi) {
        return lo + static_cast<uint32_t>(engine_() % (uint64_t(hi) - lo + 1));
    }
    bool chance(double probability) {
        return std::uniform_real_distribution<double>(0.0, 1.0)(engine_) < probability;
    }

private:
    std::mt19937_64 engine_;
};

enum class GrantMode { kFixed, kRandom, kNever, kStuckHigh };

class Ram13 {
public:
    Ram13(uint32_t words, uint64_t seed);

    GrantMode mode = GrantMode::kFixed;
    uint32_t latency = 0;       // kFixed: wait states of every request
    uint32_t latency_lo = 0;    // kRandom
    uint32_t latency_hi = 3;
    std::deque<uint32_t> scripted;   // wait states of the next new requests, before the mode
    bool garbage_grant = true;  // random levels on the grant while no request is presented

    // Start of a cycle: the data-phase word, or garbage outside a data phase.
    uint64_t rdata() const { return rdata_; }
    // The grant of this cycle's request (it never depends on the grant).
    bool grant(bool req, uint32_t addr, uint8_t we, uint64_t wdata);
    // Clock edge: performs a granted access and sets up the next cycle's read data.
    void edge(bool req, uint32_t addr, uint8_t we, uint64_t wdata, bool granted);

    uint16_t lane(uint32_t word, int lane) const { return banks_[lane][word]; }
    void set_lane(uint32_t word, int lane, uint16_t code) { banks_[lane][word] = code & 0x1FFF; }
    void flip(uint32_t word, int lane, uint16_t mask) { banks_[lane][word] ^= mask & 0x1FFF; }
    uint64_t word(uint32_t index) const;
    uint32_t words() const { return static_cast<uint32_t>(banks_[0].size()); }
    uint64_t accesses = 0;

private:
    uint32_t draw_latency();
    Rng rng_;
    std::vector<uint16_t> banks_[4];
    uint64_t rdata_ = 0;
    bool busy_ = false;
    uint32_t busy_addr_ = 0;
    uint8_t busy_we_ = 0;
    uint64_t busy_wdata_ = 0;
    uint32_t wait_ = 0;
    uint32_t latency_now_ = 0;
};

}  // namespace ks
