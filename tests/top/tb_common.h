// Shared helpers of the top-level harness: random source, parameters, port classification.
#pragma once
#include <cstdint>
#include <random>
#include <string>

#include "kg_model.h"

// Parameters of the build under test; the make fragment passes the same values to
// Verilator (-G) and to the harness, so the model is built with what the design was.
#ifndef HARNESS_ADDR_W
#define HARNESS_ADDR_W 30
#endif
#ifndef HARNESS_RAM_BYTES_LOG2
#define HARNESS_RAM_BYTES_LOG2 13
#endif
#ifndef HARNESS_TIMEOUT
#define HARNESS_TIMEOUT 256
#endif
#ifndef HARNESS_TRACE_DEPTH
#define HARNESS_TRACE_DEPTH 32
#endif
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
constexpr int kFaultWatch = 6;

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
constexpr uint32_t kRegConfig2 = 0x0D;
constexpr uint32_t kRegTimeoutLimit = 0x0E;
constexpr uint32_t kRegTraceCfg = 0x0F;
constexpr uint32_t kRegWinCtrl = 0x10;      // window n: CTRL, BASE, LIMIT at 0x10 + 3n
constexpr uint32_t kRegWinBase = 0x11;
constexpr uint32_t kRegWinLimit = 0x12;
constexpr uint32_t kRegWatchCtrl = 0x16;    // watchpoint n: CTRL, ADDR, AMASK, DATA, DMASK at 0x16 + 5n
constexpr uint32_t kRegWatchAddr = 0x17;
constexpr uint32_t kRegWatchAmask = 0x18;
constexpr uint32_t kRegWatchData = 0x19;
constexpr uint32_t kRegWatchDmask = 0x1A;
constexpr uint32_t kRegWatchStatus = 0x20;
constexpr uint32_t kRegCounter = 0x21;      // CNT_CORE_GRANT .. CNT_BLOCKED at 0x21 + k
constexpr uint32_t kRegLastMapped = 0x25;
constexpr uint32_t kRegTraceBase = 0x80;
constexpr uint32_t kIdValue = 0x4B470101u;  // "KG", major version 1, minor 1
constexpr uint32_t kConfig2Value = 0x00050202u;
constexpr uint32_t kFaultMaskReset = 0x3E;
constexpr uint32_t kFaultMaskAll = 0x7E;    // bits 6:1, WATCH included

// WATCHn_CTRL bits.
constexpr uint32_t kWatchEnable = 1u << 0;
constexpr uint32_t kWatchReads = 1u << 1;
constexpr uint32_t kWatchWrites = 1u << 2;
constexpr uint32_t kWatchCore = 1u << 3;
constexpr uint32_t kWatchDbg = 1u << 4;

// Event counters, in register order.
enum Counter { kCntCoreGrant, kCntCorePause, kCntDbgAccess, kCntAbort, kCntBlocked, kCounters };

// The write-protect windows as the harness tracks them from the register writes it
// issues (specification, Write-protect windows); independent of the model.
struct WindowState {
    bool enable[2] = {false, false};
    bool lock[2] = {false, false};
    uint32_t base[2] = {0, 0};
    uint32_t limit[2] = {0, 0};
};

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
    params.addr_w = HARNESS_ADDR_W;
    params.ram_bytes_log2 = HARNESS_RAM_BYTES_LOG2;
    params.timeout = HARNESS_TIMEOUT;
    params.trace_depth = HARNESS_TRACE_DEPTH;
    params.protect_top = HARNESS_PROTECT_TOP;
    return params;
}

// Builds of the harness: default parameters, PROTECT_TOP alone set, and a small
// configuration with every parameter away from its default.
enum BuildKind : unsigned { kBuildDefault = 1, kBuildProtect = 2, kBuildSmall = 4 };
inline BuildKind build_kind(const KgParams& params) {
    const KgParams defaults;
    if (params.addr_w != defaults.addr_w || params.ram_bytes_log2 != defaults.ram_bytes_log2 ||
        params.timeout != defaults.timeout || params.trace_depth != defaults.trace_depth) {
        return kBuildSmall;
    }
    return params.protect_top ? kBuildProtect : kBuildDefault;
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
inline bool protected_hit(const KgParams& params, uint32_t addr, uint8_t we, bool armed) {
    return in_ram_window(params, addr) && (we & 0xF) != 0 && armed &&
           ram_index(params, addr) < params.protect_top;
}
// A write into an enabled write-protect window (no arming needed).
inline bool window_hit(const KgParams& params, const WindowState& windows, uint32_t addr, uint8_t we) {
    if (!in_ram_window(params, addr) || (we & 0xF) == 0) return false;
    const uint32_t index = ram_index(params, addr);
    for (int n = 0; n < 2; ++n) {
        if (windows.enable[n] && windows.base[n] <= index && index < windows.limit[n]) return true;
    }
    return false;
}
// Check code of a first-cycle request (specification, Request checks), without PROTOCOL.
inline int classify_code(const KgParams& params, uint32_t addr, uint8_t we, bool armed,
                         const WindowState& windows = WindowState()) {
    if (!legal_enables(we)) return kFaultIllegalBe;
    if (is_aliased(params, addr)) return kFaultAlias;
    if (protected_hit(params, addr, we, armed) || window_hit(params, windows, addr, we)) return kFaultProtected;
    return kFaultNone;
}

// Bring-up response from the request alone (specification, bring-up request decision
// table); a RAM-window request that passes its checks answers OKAY or, if aborted, TIMEOUT.
inline int expected_resp(const KgParams& params, uint32_t addr, uint8_t we, bool armed,
                         const WindowState& windows = WindowState()) {
    addr &= addr_mask(params);
    const uint32_t window = window_of(params, addr);
    if (window == 7) {
        if ((addr >> 8) & ((1u << (params.addr_w - 3 - 8)) - 1)) return kRespDecode;
        if (we != 0 && we != 0xF) return kRespBlocked;
        const uint32_t offset = addr & 0xFF;
        if (offset <= kRegLastMapped) return kRespOkay;
        if (offset >= kRegTraceBase && offset < kRegTraceBase + 4u * params.trace_depth) return kRespOkay;
        return kRespDecode;
    }
    if (window != 0) return kRespDecode;
    if (!legal_enables(we)) return kRespBlocked;
    if (is_aliased(params, addr)) return kRespDecode;
    if (protected_hit(params, addr, we, armed) || window_hit(params, windows, addr, we)) return kRespBlocked;
    return kRespOkay;
}

// RAM words the top-level tests use, scaled to the RAM size (for the default 2,048
// words: bring-up words 0x700..0x7FF, spare core words from 0x6C0).
inline uint32_t dbg_word_lo(const KgParams& params) { return ram_words(params) / 8 * 7; }
inline uint32_t dbg_word_hi(const KgParams& params) { return ram_words(params) - 1; }
inline uint32_t spare_word(const KgParams& params) { return ram_words(params) / 32 * 27; }

}  // namespace tb
