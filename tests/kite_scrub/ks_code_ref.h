// Independent formulation of the (13,8) code for the unit tests: by Hamming position
// (a check covers the positions whose number has its bit set), not by the model's masks.
#pragma once
#include <cstdint>

namespace ks_ref {

// Hamming position of each code-word bit (section "SECDED code"): data bits 0..7, checks
// c0..c3 at lane bits 8..11, overall parity (position 0) at lane bit 12.
constexpr int kPosition[13] = {3, 5, 6, 7, 9, 10, 11, 12, 1, 2, 4, 8, 0};

inline uint32_t encode(uint32_t data) {
    uint32_t word = data & 0xFF;
    for (int check = 0; check < 4; ++check) {
        uint32_t parity = 0;
        for (int bit = 0; bit < 8; ++bit) {
            if (((kPosition[bit] >> check) & 1) && ((data >> bit) & 1)) parity ^= 1;
        }
        word |= parity << (8 + check);
    }
    uint32_t overall = 0;
    for (int bit = 0; bit < 12; ++bit) overall ^= (word >> bit) & 1;
    return word | (overall << 12);
}

// Syndrome of a received word: exclusive or of the positions of its set bits (zero for a
// code word), and the overall parity of all 13 bits.
inline uint32_t syndrome(uint32_t word) {
    uint32_t hamming = 0;
    uint32_t overall = 0;
    for (int bit = 0; bit < 13; ++bit) {
        if ((word >> bit) & 1) {
            hamming ^= uint32_t(kPosition[bit]);
            overall ^= 1;
        }
    }
    return (overall << 4) | hamming;
}

}  // namespace ks_ref
