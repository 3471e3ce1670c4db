// Shared helpers of the top-level harness: random source, parameters, port classification.
#pragma once
#include <cstdint>
#include <random>
#include <string>

#include "kg_model.h"

#ifndef HARNESS_PROTECT_TOP
#define HARNESS_PROTECT_TOP 0
#endif

namespace tb {

constexpr int kFaultNone = 0;
constexpr int kFaultProtocol = 1;
constexpr int kFaultIllegalBe = 2;
constexpr int kFaultAlias = 3;
constexpr int kFaultProtected = 4;
constexpr int kFaultTimeout = 5;

constexpr int kRespOkay = 0;
constexpr int kRespDecode = 1;
constexpr int kRespBlocked = 2;
constexpr int kRespTimeout = 3;

// Register window word offsets (specification, Register window).
constexpr uint32_t kRegId = 0x00;
constexpr uint32_t kRegConfig0 = 0x01;
constexpr uint32_t kRegConfig1 = 0x02;
constexpr uint32_t kRegProtect = 0x03;
constexpr uint32_t kRegFaultStatus = 0x04;
constexpr uint32_t kRegFaultInfo = 0x05;
constexpr uint32_t kRegFaultAddr = 0x06;
constexpr uint32_t kRegFaultTime = 0x07;
constexpr uint32_t kRegFaultCount = 0x08;
constexpr uint32_t kRegMaxWait = 0x09;
constexpr uint32_t kRegFaultMask = 0x0A;
constexpr uint32_t kRegTraceCtrl = 0x0B;
constexpr uint32_t kRegCycle = 0x0C;
constexpr uint32_t kRegTraceBase = 0x80;
constexpr uint32_t kIdValue = 0x4B470001u;
constexpr uint32_t kFaultMaskReset = 0x3E;

class Rng {
public:
    explicit Rng(uint64_t seed) : engine_(seed) {}
    uint32_t u32() { return static_cast<uint32_t>(engine_()); }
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

inline KgParams harness_params() {
    KgParams params;
    params.protect_top = HARNESS_PROTECT_TOP;
    return params;
}

inline uint32_t addr_mask(const KgParams& params) {
    return params.addr_w >= 32 ? 0xFFFFFFFFu : ((1u << params.addr_w) - 1u);
}
inline uint32_t window_of(const KgParams& params, uint32_t addr) {
    return (addr >> (params.addr_w - 3)) & 7u;
}
inline int ram_words_w(const KgParams& params) { return params.ram_bytes_log2 - 2; }
inline uint32_t ram_words(const KgParams& params) { return 1u << ram_words_w(params); }
inline uint32_t ram_index(const KgParams& params, uint32_t addr) {
    return addr & (ram_words(params) - 1u);
}
inline uint32_t alias_field(const KgParams& params, uint32_t addr) {
    const int width = params.addr_w - 3 - ram_words_w(params);
    return (addr >> ram_words_w(params)) & ((1u << width) - 1u);
}
inline bool in_ram_window(const KgParams& params, uint32_t addr) {
    return window_of(params, addr) == 0;
}
inline bool is_aliased(const KgParams& params, uint32_t addr) {
    return in_ram_window(params, addr) && alias_field(params, addr) != 0;
}
inline bool legal_enables(uint32_t we) {
    switch (we & 0xF) {
    case 0x0: case 0x1: case 0x2: case 0x4: case 0x8: case 0x3: case 0xC: case 0xF:
        return true;
    default:
        return false;
    }
}
// Word address of a RAM byte address.
inline uint32_t ram_word(uint32_t byte_addr) { return byte_addr >> 2; }
inline uint32_t reg_addr(const KgParams& params, uint32_t offset) {
    return (7u << (params.addr_w - 3)) | (offset & 0xFF);
}

}  // namespace tb
