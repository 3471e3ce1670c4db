// The (13,8) SECDED code of the kite-scrub specification (section "SECDED code"):
// encoder, decoder and code-word layout, shared by the reference model and the harness.
#pragma once
#include <cstdint>

namespace ks {

constexpr int kLanes = 4;
constexpr int kCodeBits = 13;
constexpr uint32_t kCodeMask = (1u << kCodeBits) - 1u;
constexpr int kParityBit = 12;

// Data bits covered by the Hamming checks c0..c3 (bit i of a mask is d_i).
constexpr uint8_t kCheckMask[4] = {0x5B, 0x6D, 0x8E, 0xF0};
// Hamming position of data bit i; positions 1, 2, 4, 8 are c0..c3.
constexpr int kDataPosition[8] = {3, 5, 6, 7, 9, 10, 11, 12};

inline int parity8(uint32_t value) { return __builtin_parity(value & 0xFFu); }
inline int parity32(uint32_t value) { return __builtin_parity(value); }

inline uint16_t encode(uint8_t data) {
    uint32_t word = data;
    for (int check = 0; check < 4; ++check) {
        word |= uint32_t(parity8(data & kCheckMask[check])) << (8 + check);
    }
    word |= uint32_t(parity32(word)) << kParityBit;
    return static_cast<uint16_t>(word);
}

struct Decoded {
    uint8_t data = 0;
    uint8_t syndrome = 0;   // {e, s3, s2, s1, s0}
    bool correctable = false;
    bool uncorrectable = false;
};

inline Decoded decode(uint16_t code) {
    Decoded out;
    const uint8_t data = static_cast<uint8_t>(code & 0xFF);
    uint32_t hamming = 0;
    for (int check = 0; check < 4; ++check) {
        const uint32_t stored = (code >> (8 + check)) & 1u;
        hamming |= (stored ^ uint32_t(parity8(data & kCheckMask[check]))) << check;
    }
    const uint32_t overall = uint32_t(parity32(code & kCodeMask));
    out.syndrome = static_cast<uint8_t>((overall << 4) | hamming);
    out.data = data;
    if (overall == 0) {
        out.uncorrectable = hamming != 0;
        return out;
    }
    if (hamming > 12) {
        out.uncorrectable = true;
        return out;
    }
    out.correctable = true;
    for (int bit = 0; bit < 8; ++bit) {
        if (uint32_t(kDataPosition[bit]) == hamming) out.data = static_cast<uint8_t>(data ^ (1u << bit));
    }
    return out;
}

// Four lanes packed as on m_ram_wdata / m_ram_rdata: lane i at bits 13i+12 .. 13i.
inline uint16_t lane_of(uint64_t packed, int lane) {
    return static_cast<uint16_t>((packed >> (kCodeBits * lane)) & kCodeMask);
}
inline uint64_t with_lane(uint64_t packed, int lane, uint16_t code) {
    const uint64_t mask = uint64_t(kCodeMask) << (kCodeBits * lane);
    return (packed & ~mask) | (uint64_t(code & kCodeMask) << (kCodeBits * lane));
}
inline uint64_t encode_word(uint32_t data) {
    uint64_t packed = 0;
    for (int lane = 0; lane < kLanes; ++lane) {
        packed = with_lane(packed, lane, encode(static_cast<uint8_t>(data >> (8 * lane))));
    }
    return packed;
}

}  // namespace ks
