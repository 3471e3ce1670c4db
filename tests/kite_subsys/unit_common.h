// Shared by the kite-subsys unit tests: the run's seed, the case counts that end as FIGURE lines
// (each declared case must be reached), and the address map of *kite-subsys reference
// integration: specification* (section "Address map"). Each test keeps its own unit model.
#pragma once
#include <cstdint>
#include <cstdio>
#include <map>
#include <random>
#include <string>
#include <vector>

namespace kss_unit {

// The harness's own random stream takes the seed of Verilator's plusarg, so one number fixes
// both the initial state and the stimulus.
inline uint64_t seed_from_args(int argc, char** argv) {
    uint64_t seed = 1;
    const std::string seed_flag = "+verilator+seed+";
    for (int i = 1; i < argc; ++i) {
        const std::string arg = argv[i];
        if (arg.compare(0, seed_flag.size(), seed_flag) == 0) seed = std::stoull(arg.substr(seed_flag.size()));
    }
    return seed;
}

class Random {
public:
    explicit Random(uint64_t seed) : rng_(seed * 0x9E3779B97F4A7C15ull + 7) {}
    uint32_t u32() { return uint32_t(rng_()); }
    // Uniform in [low, high].
    int range(int low, int high) { return low + int(rng_() % uint64_t(high - low + 1)); }
    bool chance(double probability) { return std::uniform_real_distribution<double>(0, 1)(rng_) < probability; }

private:
    std::mt19937_64 rng_;
};

// Cases of a test plan: each is declared with the count it must reach (at least once unless
// told), counted as the run reaches it, and printed as one FIGURE line with its verdict. A
// count of a case never declared is a harness fault and fails the run.
class Cases {
public:
    explicit Cases(const char* unit) : unit_(unit) {}

    void declare(const std::string& name, uint64_t minimum = 1) {
        if (counts_.count(name) == 0) order_.push_back(name);
        counts_[name] = 0;
        minimum_[name] = minimum;
    }

    void hit(const std::string& name) {
        auto found = counts_.find(name);
        if (found == counts_.end()) {
            undeclared_.push_back(name);
            return;
        }
        ++found->second;
    }

    uint64_t count(const std::string& name) const {
        auto found = counts_.find(name);
        return found == counts_.end() ? 0 : found->second;
    }

    // Prints every case; returns the number of cases below their minimum (undeclared counts
    // included).
    int print() const {
        int missed = 0;
        for (const std::string& name : order_) {
            const bool reached = counts_.at(name) >= minimum_.at(name);
            std::printf("FIGURE %s %-76s %10llu %s\n", unit_, name.c_str(),
                        static_cast<unsigned long long>(counts_.at(name)), reached ? "PASS" : "FAIL");
            if (!reached) ++missed;
        }
        for (const std::string& name : undeclared_) {
            std::printf("FAIL %s case counted but never declared: %s\n", unit_, name.c_str());
            ++missed;
        }
        return missed;
    }

private:
    const char* unit_;
    std::vector<std::string> order_;
    std::map<std::string, uint64_t> counts_;
    std::map<std::string, uint64_t> minimum_;
    std::vector<std::string> undeclared_;
};

// Address map on word addresses (byte address bits 31..2).
constexpr uint32_t kApbBaseByte = 0x20010000u;       // APB slot 0; slot n at + 0x1000 * n
constexpr uint32_t kPlasmaMaskByte = 0x20000010u;    // slot 3, offset 0x010
constexpr uint32_t kPlasmaStatusByte = 0x20000020u;  // slot 3, offset 0x020
constexpr uint32_t kSysUartByte = 0x20000000u;       // system port (the Plasma UART)
constexpr uint32_t kSysHighByte = 0x40000000u;       // system port, above the RAM window
constexpr int kSlotCount = 16;                       // slots 0..15 in word address bits 13..10
constexpr int kSlotLastMapped = 4;                   // slots 5..15 are unmapped
constexpr int kSlotScrub = 0;
constexpr int kSlotRegs = 3;
constexpr int kSlotExt = 4;
constexpr int kApbSlots = 5;

// The write that starts kite_scrub's init: CTRL at slot 0 offset 0x008 (byte 0x2001_0008) with
// bit INIT set (section "Core reset", a CTRL.INIT write in flight).
constexpr uint32_t kScrubCtrlByte = 0x20010008u;
constexpr uint32_t kScrubCtrlOffset = 0x008u;
constexpr int kScrubCtrlInitBit = 8;
constexpr uint32_t kScrubCtrlInit = 1u << kScrubCtrlInitBit;

// Bus-error kinds (section "APB bridge", Errors).
constexpr uint32_t kKindPslverr = 0;
constexpr uint32_t kKindUnmapped = 1;
constexpr uint32_t kKindSubword = 2;

constexpr uint32_t word_of(uint32_t byte_address) { return byte_address >> 2; }

constexpr uint32_t kScrubCtrlWord = word_of(kScrubCtrlByte);  // 0x0800_4002

constexpr uint32_t slot_word(int slot, uint32_t offset) {
    return word_of(kApbBaseByte + 0x1000u * uint32_t(slot) + (offset & 0xFFCu));
}

// The bridge's window: the APB window 0x2001_0000 .. 0x2001_FFFF or one of the two Plasma words.
constexpr bool bridge_window(uint32_t word) {
    return (word >> 14) == (kApbBaseByte >> 16) || word == word_of(kPlasmaMaskByte) ||
           word == word_of(kPlasmaStatusByte);
}

// The slot a bridge-window word addresses: the Plasma words are slot 3's.
constexpr int slot_of(uint32_t word) {
    return (word == word_of(kPlasmaMaskByte) || word == word_of(kPlasmaStatusByte)) ? kSlotRegs
                                                                                     : int((word >> 10) & 0xF);
}

// PADDR: byte address bits 11..0 (bits 1..0 zero); for the Plasma words 0x010 and 0x020.
constexpr uint32_t paddr_of(uint32_t word) { return (word & 0x3FFu) << 2; }

}  // namespace kss_unit
