// Self-test of the kite_guard reference model: directed cycle-by-cycle cases whose expected
// values are typed from the rules and cycle diagrams of the kite-guard specification.
#include <cstdint>
#include <cstdio>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "kg_model.h"

namespace {

// Values from the specification's tables.
constexpr uint8_t kNone = 0, kProtocol = 1, kIllegalBe = 2, kAlias = 3, kProtected = 4,
                  kTimeout = 5, kWatch = 6;
constexpr uint8_t kOkay = 0, kDecode = 1, kBlocked = 2, kRespTimeout = 3;
constexpr uint8_t kId = 0x00, kConfig0 = 0x01, kConfig1 = 0x02, kProtect = 0x03,
                  kFaultStatus = 0x04, kFaultInfo = 0x05, kFaultAddr = 0x06, kFaultTime = 0x07,
                  kFaultCount = 0x08, kMaxWait = 0x09, kFaultMask = 0x0A, kTraceCtrl = 0x0B,
                  kCycle = 0x0C, kTrace = 0x80;
// Release 1.1 registers.
constexpr uint8_t kConfig2 = 0x0D, kTimeoutLimit = 0x0E, kTraceCfg = 0x0F, kWin0Ctrl = 0x10,
                  kWin0Base = 0x11, kWin0Limit = 0x12, kWin1Ctrl = 0x13, kWin1Base = 0x14,
                  kWin1Limit = 0x15, kWatch0Ctrl = 0x16, kWatch0Addr = 0x17, kWatch0Amask = 0x18,
                  kWatch0Data = 0x19, kWatch0Dmask = 0x1A, kWatch1Ctrl = 0x1B, kWatch1Addr = 0x1C,
                  kWatch1Amask = 0x1D, kWatch1Data = 0x1E, kWatch1Dmask = 0x1F,
                  kWatchStatus = 0x20, kCntCoreGrant = 0x21, kCntCorePause = 0x22,
                  kCntDbgAccess = 0x23, kCntAbort = 0x24, kCntBlocked = 0x25;
// WATCHn_CTRL bits: enable, reads, writes, core, bring-up.
constexpr uint32_t kWEn = 1, kWRd = 2, kWWr = 4, kWCore = 8, kWDbg = 16;
constexpr uint32_t kIdValue = 0x4B470101u;  // "KG", version 1.1
constexpr uint32_t kJunk = 0xDEADBEEFu;  // memory read data nobody may forward

int g_checks = 0;
int g_failures = 0;

struct Bench {
    KgParams params;
    KgModel model;
    KgInputs in;
    int cycle = 0;  // cycles since the last reset edge (the cycle counter's value)
    std::string name;

    Bench(const std::string& test_name, const KgParams& p = KgParams())
        : params(p), model(p), name(test_name) {
        reset();
    }
    KgOutputs out() const { return model.eval(in); }
    void tick() {
        model.step(in);
        ++cycle;
    }
    void reset() {
        in = KgInputs();
        in.rst = true;
        tick();
        in.rst = false;
        cycle = 0;
    }
    uint32_t regs(uint32_t offset) const { return (7u << (params.addr_w - 3)) | offset; }
    uint32_t window(uint32_t win, uint32_t low) const {
        return (win << (params.addr_w - 3)) | low;
    }
    uint32_t alias_bit() const { return 1u << (params.ram_bytes_log2 - 2); }
    void core(bool req, uint32_t addr = 0, uint8_t we = 0, uint32_t wdata = 0) {
        in.core_req = req;
        in.core_addr = addr;
        in.core_we = we;
        in.core_wdata = wdata;
    }
    void dbg(bool req, uint32_t addr = 0, uint8_t we = 0, uint32_t wdata = 0) {
        in.dbg_req = req;
        in.dbg_addr = addr;
        in.dbg_we = we;
        in.dbg_wdata = wdata;
    }
};

void check(const Bench& bench, const char* what, uint64_t got, uint64_t want, int line) {
    ++g_checks;
    if (got == want) return;
    ++g_failures;
    std::printf("FAIL [%s] cycle %d: %s = 0x%llx, expected 0x%llx (line %d)\n",
                bench.name.c_str(), bench.cycle, what, (unsigned long long)got,
                (unsigned long long)want, line);
}
#define CHECK(bench, what, want) check(bench, #what, uint64_t(what), uint64_t(want), __LINE__)

struct Response {
    bool seen = false;
    int latency = 0;  // cycles from the first cycle of s_dbg_req to s_dbg_rvalid
    uint8_t resp = 0;
    uint32_t data = 0;
};

// Host side of the bring-up port: hold the request until s_dbg_grant, then wait for the
// response. Core inputs and memory grant stay as the caller set them.
Response dbg_access(Bench& b, uint32_t addr, uint8_t we, uint32_t wdata, int limit = 1200) {
    Response r;
    int waited = 0;
    b.dbg(true, addr, we, wdata);
    while (!b.out().dbg_grant && waited < limit) {
        b.tick();
        ++waited;
    }
    b.tick();
    b.dbg(false);
    for (int i = 1; i < limit; ++i) {
        const KgOutputs o = b.out();
        if (o.dbg_rvalid) {
            r.seen = true;
            r.latency = waited + i;
            r.resp = o.dbg_rresp;
            r.data = o.dbg_rdata;
            b.tick();
            CHECK(b, b.out().dbg_rvalid, 0);  // one-cycle strobe
            return r;
        }
        b.tick();
    }
    CHECK(b, r.seen, 1);
    return r;
}

uint32_t reg_read(Bench& b, uint8_t offset) {
    const Response r = dbg_access(b, b.regs(offset), 0x0, 0);
    CHECK(b, r.resp, kOkay);
    return r.data;
}

void reg_write(Bench& b, uint8_t offset, uint32_t value) {
    const Response r = dbg_access(b, b.regs(offset), 0xF, value);
    CHECK(b, r.resp, kOkay);
    CHECK(b, r.data, 0);
}

// Trace entry words as the specification lays them out.
uint32_t entry_word0(uint32_t addr, bool timed_out, bool owner_dbg) {
    return addr | (uint32_t(timed_out) << 30) | (uint32_t(owner_dbg) << 31);
}
uint32_t entry_word2(uint8_t we, uint8_t code, uint32_t wait, uint32_t timestamp) {
    return we | (uint32_t(code) << 4) | (wait << 7) | ((timestamp & 0xFFFF) << 16);
}
uint8_t trace_offset(int index, int word) { return uint8_t(kTrace + 4 * index + word); }

// Protection: boot_done high from cycle 0; armed from the cycle after edge e+2 = cycle 3.
void arm_protection(Bench& b) {
    b.in.boot_done = true;
    for (int i = 0; i < 3; ++i) b.tick();
}

// One granted core access in the current cycle; returns the memory-port enables.
uint8_t core_granted(Bench& b, uint32_t addr, uint8_t we, uint32_t wdata = 0x12345678) {
    b.core(true, addr, we, wdata);
    b.in.mem_grant = true;
    const KgOutputs o = b.out();
    CHECK(b, o.mem_req, 1);
    CHECK(b, o.core_grant, 1);
    CHECK(b, o.mem_addr, addr & ((1u << b.params.addr_w) - 1u));
    b.tick();
    b.core(false);
    return o.mem_we;
}

// ---------------------------------------------------------------------------------------
void test_reset_and_idle() {
    Bench b("reset and idle");
    // Dirty state from unconstrained traffic without reset.
    uint32_t lfsr = 0xACE1u;
    auto rnd = [&lfsr]() {
        lfsr = lfsr * 1103515245u + 12345u;
        return lfsr >> 8;
    };
    for (int i = 0; i < 400; ++i) {
        b.core(rnd() & 1, rnd() & 0x7, uint8_t(rnd() & 0xF), rnd());
        b.dbg(rnd() & 1, (rnd() & 3) == 0 ? b.regs(rnd() & 0xFF) : (rnd() & 0x3F), rnd() & 0xF,
              rnd());
        b.in.mem_grant = (rnd() % 5) == 0;
        b.in.boot_done = rnd() & 1;
        b.in.mem_rdata = rnd();
        b.tick();
    }
    // Reset in the middle of traffic: paused core and a bring-up RAM access waiting.
    b.reset();
    b.core(true, 0x10, 0xF, 1);
    b.in.mem_grant = false;
    b.dbg(true, 0x20, 0x0, 0);
    for (int i = 0; i < 5; ++i) b.tick();
    CHECK(b, b.model.idle(), 0);
    // Reset held for two cycles with the core path live: checked and forwarded. The
    // bring-up grant is low while rst is high, even with the slot empty.
    b.in.rst = true;
    b.in.mem_grant = true;
    b.core(true, 0x30, 0x6, 0xAA);
    CHECK(b, b.out().mem_req, 1);
    CHECK(b, b.out().dbg_grant, 0);
    b.tick();
    CHECK(b, b.model.idle(), 1);
    CHECK(b, b.out().mem_req, 1);
    CHECK(b, b.out().mem_we, 0);  // 0110 is illegal in every window
    CHECK(b, b.out().core_grant, 1);
    CHECK(b, b.out().dbg_grant, 0);  // slot empty, still low in reset
    b.tick();
    b.in = KgInputs();
    b.cycle = 0;
    b.in.mem_rdata = kJunk;
    b.in.mem_grant = true;
    KgOutputs o = b.out();
    CHECK(b, b.model.idle(), 1);
    CHECK(b, o.mem_req, 0);
    CHECK(b, o.mem_we, 0);
    CHECK(b, o.core_grant, 0);
    CHECK(b, o.core_pause, 0);
    CHECK(b, o.core_rdata, 0);  // data-phase flags reset
    CHECK(b, o.dbg_grant, 1);
    CHECK(b, o.dbg_rvalid, 0);
    CHECK(b, o.dbg_rdata, 0);
    CHECK(b, o.dbg_rresp, 0);
    CHECK(b, o.fault, 0);
    CHECK(b, o.fault_code, 0);
    CHECK(b, o.trace_frozen, 0);
    // The cycle counter is zero in the first cycle after reset: a read accepted in
    // cycle 0 is served in cycle 1.
    CHECK(b, reg_read(b, kCycle), 1);
    CHECK(b, reg_read(b, kId), kIdValue);
    CHECK(b, reg_read(b, kConfig0), 30u | (13u << 8) | (32u << 16));
    CHECK(b, reg_read(b, kConfig1), 256);
    CHECK(b, reg_read(b, kProtect), 0);
    CHECK(b, reg_read(b, kFaultStatus), 0);
    CHECK(b, reg_read(b, kFaultCount), 0);
    CHECK(b, reg_read(b, kMaxWait), 0);
    CHECK(b, reg_read(b, kFaultMask), 0x3E);
    CHECK(b, reg_read(b, kTraceCtrl), 0);
    CHECK(b, reg_read(b, kFaultInfo), 0);
    CHECK(b, b.model.idle(), 1);
    // Not idle with a slot, a pending response, a trace entry or a fault.
    b.dbg(true, b.regs(kId), 0, 0);
    b.tick();
    b.dbg(false);
    CHECK(b, b.model.idle(), 0);  // slot full
    b.tick();
    CHECK(b, b.model.idle(), 0);  // response
    b.tick();
    CHECK(b, b.model.idle(), 1);
    core_granted(b, 0x4, 0x0);
    CHECK(b, b.model.idle(), 0);  // trace holds an entry
    b.reset();
    core_granted(b, 0x4, 0x6);
    b.reset();
    CHECK(b, b.model.idle(), 1);
    CHECK(b, b.out().fault, 0);
    CHECK(b, reg_read(b, kFaultStatus), 0);
    // A request held through a reset is not accepted at a reset edge: it is accepted in
    // the first cycle after reset and answered as if presented there.
    b.in.rst = true;
    b.dbg(true, b.regs(kCycle), 0x0, 0);
    for (int t = 0; t < 3; ++t) {
        CHECK(b, b.out().dbg_grant, 0);
        b.tick();
    }
    b.in.rst = false;
    b.cycle = 0;
    CHECK(b, b.out().dbg_grant, 1);
    b.tick();
    b.dbg(false);
    CHECK(b, b.out().dbg_grant, 0);  // slot full
    b.tick();
    CHECK(b, b.out().dbg_rvalid, 1);
    CHECK(b, b.out().dbg_rdata, 1);  // served in cycle 1 after reset
}

// Granted core access, zero-wait memory (diagram).
void test_granted_access() {
    Bench b("granted access");
    const uint32_t addr[3] = {0x100, 0x101, 0x102};
    const uint32_t data[3] = {0xD0D0D0D0u, 0xD1D1D1D1u, 0xD2D2D2D2u};
    b.in.mem_grant = true;
    for (int t = 0; t < 3; ++t) {
        b.core(true, addr[t], 0x0, 0);
        b.in.mem_rdata = t == 0 ? kJunk : data[t - 1];
        KgOutputs o = b.out();
        CHECK(b, o.mem_req, 1);
        CHECK(b, o.mem_addr, addr[t]);
        CHECK(b, o.mem_we, 0);
        CHECK(b, o.core_grant, 1);
        CHECK(b, o.core_pause, 0);
        CHECK(b, o.core_rdata, t == 0 ? 0 : data[t - 1]);
        // Pure eval: the same cycle without the grant pauses, memory request unchanged.
        KgInputs no_grant = b.in;
        no_grant.mem_grant = false;
        const KgOutputs p = b.model.eval(no_grant);
        CHECK(b, p.core_grant, 0);
        CHECK(b, p.core_pause, 1);
        CHECK(b, p.mem_req, 1);
        CHECK(b, p.mem_addr, addr[t]);
        CHECK(b, b.out().core_grant, 1);
        b.tick();
    }
    b.core(false, 0x155);
    b.in.mem_rdata = data[2];
    KgOutputs o = b.out();
    CHECK(b, o.core_rdata, data[2]);
    CHECK(b, o.mem_req, 0);
    CHECK(b, o.mem_we, 0);
    CHECK(b, o.core_grant, 0);
    CHECK(b, o.mem_addr, 0x155);  // the core's address shows while the port is idle
    b.tick();
    b.in.mem_rdata = kJunk;
    CHECK(b, b.out().core_rdata, 0);
    // A legal write passes unchanged; the address is masked to ADDR_W bits.
    b.core(true, 0xC0000000u | 0x200, 0xC, 0xCAFEF00Du);
    o = b.out();
    CHECK(b, o.mem_addr, 0x200);
    CHECK(b, o.mem_we, 0xC);
    CHECK(b, o.mem_wdata, 0xCAFEF00Du);
    b.tick();
    CHECK(b, b.out().fault, 0);
}

// Paused access, memory grants in the third cycle (diagram); wait field of the record.
void test_paused_access() {
    Bench b("paused access");
    const uint32_t a0 = 0x40, a1 = 0x41, d0 = 0x0D0D0D0Du;
    for (int t = 0; t < 4; ++t) {
        b.core(true, t < 3 ? a0 : a1, t < 3 ? 0x3 : 0x0, 0x5555AAAAu);
        b.in.mem_grant = t >= 2;
        b.in.mem_rdata = t == 3 ? d0 : kJunk;
        const KgOutputs o = b.out();
        CHECK(b, o.mem_req, 1);
        CHECK(b, o.mem_addr, t < 3 ? a0 : a1);
        CHECK(b, o.mem_we, t < 3 ? 0x3 : 0x0);
        CHECK(b, o.core_pause, t < 2 ? 1 : 0);
        CHECK(b, o.core_grant, t < 2 ? 0 : 1);
        CHECK(b, o.core_rdata, t == 3 ? d0 : 0);
        b.tick();
    }
    b.core(false);
    CHECK(b, b.out().fault, 0);
    CHECK(b, reg_read(b, kTraceCtrl), 2u << 8);
    CHECK(b, reg_read(b, trace_offset(0, 0)), entry_word0(a0, false, false));
    CHECK(b, reg_read(b, trace_offset(0, 1)), 0x5555AAAAu);
    CHECK(b, reg_read(b, trace_offset(0, 2)), entry_word2(0x3, kNone, 2, 2));
    CHECK(b, reg_read(b, trace_offset(0, 3)), 0);
    CHECK(b, reg_read(b, trace_offset(1, 0)), entry_word0(a1, false, false));
    CHECK(b, reg_read(b, trace_offset(1, 2)), entry_word2(0x0, kNone, 0, 3));
    CHECK(b, reg_read(b, trace_offset(2, 0)), 0);  // beyond the count
    CHECK(b, reg_read(b, kMaxWait), 2);
}

// Check codes and their priority, core side; fault and FAULT_INFO after the completion.
void test_check_codes(const KgParams& params, const std::string& label) {
    const uint32_t alias = 1u << (params.ram_bytes_log2 - 2);
    struct Case {
        const char* what;
        bool armed;
        uint32_t addr;
        uint8_t we;
        uint8_t code;
    };
    Bench probe("check codes " + label, params);
    const uint32_t periph = probe.window(2, 0x123);
    const uint32_t regwin = probe.window(7, 0x3);
    const uint32_t top = params.protect_top;
    std::vector<Case> cases = {
        {"legal RAM write", false, 0x5, 0xF, kNone},
        {"0110 halfword store", false, 0x5, 0x6, kIllegalBe},
        {"aliased read", false, alias | 0x5, 0x0, kAlias},
        {"aliased write", false, alias | 0x5, 0x3, kAlias},
        {"alias and illegal", false, alias | 0x5, 0x6, kIllegalBe},
        {"protected write, not armed", false, 0x1, 0x1, kNone},
        {"protected write", true, 0x1, 0x1, kProtected},
        {"protected last word", true, top - 1, 0xF, kProtected},
        {"first unprotected word", true, top, 0xF, kNone},
        {"protected read", true, 0x1, 0x0, kNone},
        {"alias over protected", true, alias | 0x1, 0x8, kAlias},
        {"illegal over protected", true, 0x1, 0x9, kIllegalBe},
        {"peripheral write", false, periph, 0xF, kNone},
        {"peripheral with alias bits", false, periph | alias, 0x2, kNone},
        {"peripheral illegal", false, periph, 0x5, kIllegalBe},
        {"core in register window", false, regwin, 0xC, kNone},
    };
    for (const Case& c : cases) {
        Bench b(std::string("check codes ") + label + ": " + c.what, params);
        if (c.armed) arm_protection(b);
        const uint8_t mem_we = core_granted(b, c.addr, c.we);
        CHECK(b, mem_we, c.code == kNone ? c.we : 0);
        CHECK(b, b.out().fault, c.code != kNone);
        CHECK(b, b.out().fault_code, c.code);
        if (c.code != kNone) {
            CHECK(b, reg_read(b, kFaultInfo), c.code | (0u << 3) | (uint32_t(c.we) << 4));
            CHECK(b, reg_read(b, kFaultAddr), c.addr);
            CHECK(b, reg_read(b, kFaultStatus), 1u | (1u << c.code));
            CHECK(b, reg_read(b, kFaultCount), 1);
        }
    }
    // Every enable pattern in the RAM window.
    const uint8_t legal[8] = {0x0, 0x1, 0x2, 0x4, 0x8, 0x3, 0xC, 0xF};
    for (uint8_t we = 0; we < 16; ++we) {
        Bench b("enable pattern " + std::to_string(we) + " " + label, params);
        bool is_legal = false;
        for (uint8_t l : legal) is_legal = is_legal || l == we;
        CHECK(b, core_granted(b, 0x7, we), is_legal ? we : 0);
        CHECK(b, b.out().fault_code, is_legal ? kNone : kIllegalBe);
    }
}

// Hold break, drop pending, PROTOCOL and once-per-request.
void test_hold_rule() {
    {
        Bench b("hold break: address change");
        b.core(true, 0x10, 0xF, 0x1111);
        CHECK(b, b.out().core_pause, 1);
        CHECK(b, b.out().mem_we, 0xF);
        b.tick();
        b.core(true, 0x11, 0xF, 0x2222);  // changed while paused
        KgOutputs o = b.out();
        CHECK(b, o.mem_req, 1);
        CHECK(b, o.mem_addr, 0x11);
        CHECK(b, o.mem_we, 0);
        CHECK(b, o.core_pause, 1);
        b.tick();
        b.in.mem_grant = true;
        o = b.out();
        CHECK(b, o.mem_we, 0);  // the continuation keeps PROTOCOL
        CHECK(b, o.core_grant, 1);
        CHECK(b, o.fault, 0);
        b.tick();
        b.core(false);
        CHECK(b, b.out().fault, 1);
        CHECK(b, b.out().fault_code, kProtocol);
        CHECK(b, reg_read(b, kFaultInfo), kProtocol | (0xFu << 4));
        CHECK(b, reg_read(b, kFaultAddr), 0x11);
        CHECK(b, reg_read(b, kFaultCount), 1);
        // The replaced request left no record; the PROTOCOL record froze the trace.
        CHECK(b, reg_read(b, kTraceCtrl), (1u << 8) | 1u);
        CHECK(b, reg_read(b, trace_offset(0, 0)), entry_word0(0x11, false, false));
        CHECK(b, reg_read(b, trace_offset(0, 1)), 0x2222);
        CHECK(b, reg_read(b, trace_offset(0, 2)), entry_word2(0xF, kProtocol, 2, 2));
    }
    {
        Bench b("hold break: enables change");
        b.core(true, 0x10, 0x0);
        b.tick();
        b.core(true, 0x10, 0x1);
        CHECK(b, b.out().mem_we, 0);
        b.in.mem_grant = true;
        b.tick();
        CHECK(b, b.out().fault_code, kProtocol);
    }
    {
        Bench b("drop pending");
        b.core(true, 0x10, 0xF);
        b.tick();
        b.core(false, 0x10, 0xF);  // dropped while paused
        CHECK(b, b.out().mem_req, 0);
        CHECK(b, b.out().mem_we, 0);
        b.tick();
        b.core(false);
        b.tick();
        b.in.mem_grant = true;
        b.core(true, 0x20, 0x3);
        CHECK(b, b.out().mem_we, 0);  // charged to the next request
        CHECK(b, b.out().core_grant, 1);
        b.tick();
        b.core(true, 0x21, 0x3);
        CHECK(b, b.out().mem_we, 0x3);  // drop pending cleared
        CHECK(b, b.out().fault_code, kProtocol);
        b.tick();
        b.core(false);
        // No record of the dropped request; the PROTOCOL record froze the trace.
        CHECK(b, reg_read(b, kTraceCtrl), (1u << 8) | 1u);
        CHECK(b, reg_read(b, trace_offset(0, 2)), entry_word2(0x3, kProtocol, 0, 3));
        CHECK(b, reg_read(b, trace_offset(1, 2)), 0);
        CHECK(b, reg_read(b, kFaultCount), 1);
    }
    {
        Bench b("once per request");
        b.core(true, 0x30, 0x6);
        for (int t = 0; t < 5; ++t) {
            CHECK(b, b.out().core_pause, 1);
            CHECK(b, b.out().mem_we, 0);
            b.tick();
        }
        b.in.mem_grant = true;
        CHECK(b, b.out().core_grant, 1);
        b.tick();
        b.core(false);
        CHECK(b, reg_read(b, kFaultCount), 1);
        CHECK(b, reg_read(b, kTraceCtrl), (1u << 8) | 1u);
        CHECK(b, reg_read(b, trace_offset(0, 2)), entry_word2(0x6, kIllegalBe, 5, 5));
        CHECK(b, reg_read(b, kMaxWait), 5);
    }
    {
        // A paused request keeps its held code across the arming of protection.
        KgParams p;
        p.protect_top = 8;
        Bench b("held code across arming", p);
        b.in.boot_done = true;
        b.core(true, 0x2, 0xF);
        for (int t = 0; t < 5; ++t) {
            CHECK(b, b.out().mem_we, 0xF);
            b.tick();
        }
        b.in.mem_grant = true;
        CHECK(b, b.out().mem_we, 0xF);
        b.tick();
        b.core(true, 0x2, 0xF);  // a new request, now protected
        CHECK(b, b.out().mem_we, 0);
        b.tick();
        b.core(false);
        CHECK(b, b.out().fault_code, kProtected);
        CHECK(b, reg_read(b, kProtect), 8u | (1u << 31));
    }
}

// Hold rule for a paused write's data: a change of the write data while paused is a hold
// break exactly like an address change (enables zero in that cycle, PROTOCOL charged once
// to the changed request); the held enables decide, whatever their legality.
void test_data_hold_break(uint8_t we, int break_cycle, int grant_cycle) {
    const char hex_digit[] = "0123456789ABCDEF";
    Bench b(std::string("data hold break, enables 0x") + hex_digit[we & 0xF] + ", break in cycle " +
            std::to_string(break_cycle) + ", grant in cycle " + std::to_string(grant_cycle));
    const uint32_t a = 0x10, old_data = 0x11112222u, new_data = 0x3333CCCCu;
    const bool legal = we == 0x1 || we == 0x2 || we == 0x4 || we == 0x8 || we == 0x3 ||
                       we == 0xC || we == 0xF;
    for (int t = 0; t <= grant_cycle; ++t) {
        const bool broken = t >= break_cycle;
        b.core(true, a, we, broken ? new_data : old_data);
        b.in.mem_grant = t == grant_cycle;
        const KgOutputs o = b.out();
        CHECK(b, o.mem_req, 1);
        CHECK(b, o.mem_addr, a);
        CHECK(b, o.mem_wdata, broken ? new_data : old_data);
        // Before the break the request's own check decides; from the break on it is PROTOCOL.
        CHECK(b, o.mem_we, (!broken && legal) ? we : 0);
        CHECK(b, o.core_grant, t == grant_cycle ? 1 : 0);
        CHECK(b, o.core_pause, t == grant_cycle ? 0 : 1);
        CHECK(b, o.fault, 0);
        b.tick();
    }
    b.core(false);
    CHECK(b, b.out().fault, 1);
    CHECK(b, b.out().fault_code, kProtocol);
    CHECK(b, reg_read(b, kFaultInfo), kProtocol | (uint32_t(we) << 4));
    CHECK(b, reg_read(b, kFaultAddr), a);
    CHECK(b, reg_read(b, kFaultCount), 1);
    CHECK(b, reg_read(b, kFaultStatus), 1u | (1u << kProtocol));
    // One record, the changed request's; the replaced one left none.
    CHECK(b, reg_read(b, kTraceCtrl), (1u << 8) | 1u);
    CHECK(b, reg_read(b, trace_offset(0, 0)), entry_word0(a, false, false));
    CHECK(b, reg_read(b, trace_offset(0, 1)), new_data);
    CHECK(b, reg_read(b, trace_offset(0, 2)),
          entry_word2(we, kProtocol, uint32_t(grant_cycle), uint32_t(grant_cycle)));
}

// The hold rule around the data compare: a paused read's data is not compared; a data and
// an address change together are one break; further changes of a request already charged
// PROTOCOL are charged once, by its one record; a request that was never paused (granted
// in its first cycle) may change its data freely in the next one.
void test_data_hold_rule() {
    {
        Bench b("paused read, data changes");
        for (int t = 0; t < 4; ++t) {
            b.core(true, 0x20, 0x0, 0xA0A0A0A0u + uint32_t(t));
            b.in.mem_grant = t == 3;
            const KgOutputs o = b.out();
            CHECK(b, o.mem_req, 1);
            CHECK(b, o.mem_we, 0);
            CHECK(b, o.mem_wdata, 0xA0A0A0A0u + uint32_t(t));
            CHECK(b, o.core_pause, t == 3 ? 0 : 1);
            b.tick();
        }
        b.core(false);
        CHECK(b, b.out().fault, 0);
        CHECK(b, reg_read(b, kTraceCtrl), 1u << 8);
        CHECK(b, reg_read(b, trace_offset(0, 2)), entry_word2(0x0, kNone, 3, 3));
        CHECK(b, reg_read(b, kFaultCount), 0);
    }
    {
        Bench b("data and address change together");
        b.core(true, 0x30, 0x3, 0x1);
        CHECK(b, b.out().mem_we, 0x3);
        b.tick();
        b.core(true, 0x31, 0x3, 0x2);
        CHECK(b, b.out().mem_we, 0);
        b.tick();
        CHECK(b, b.out().mem_we, 0);  // continuation keeps PROTOCOL
        b.in.mem_grant = true;
        CHECK(b, b.out().core_grant, 1);
        b.tick();
        b.core(false);
        CHECK(b, b.out().fault_code, kProtocol);
        CHECK(b, reg_read(b, kFaultCount), 1);
        CHECK(b, reg_read(b, kTraceCtrl), (1u << 8) | 1u);
        CHECK(b, reg_read(b, trace_offset(0, 0)), entry_word0(0x31, false, false));
        CHECK(b, reg_read(b, trace_offset(0, 1)), 0x2);
        CHECK(b, reg_read(b, trace_offset(0, 2)), entry_word2(0x3, kProtocol, 2, 2));
    }
    {
        // After a data break the changed data is the held data: keeping it is a
        // continuation (PROTOCOL kept, no new first cycle); changing it again, or back to
        // the first value, is another break of the same charged request.
        Bench b("continuation after a data break");
        const uint32_t data[6] = {0x5, 0x6, 0x6, 0x5, 0x5, 0x5};
        for (int t = 0; t < 6; ++t) {
            b.core(true, 0x40, 0xF, data[t]);
            b.in.mem_grant = t == 5;
            const KgOutputs o = b.out();
            CHECK(b, o.mem_we, t == 0 ? 0xF : 0);
            CHECK(b, o.mem_wdata, data[t]);
            CHECK(b, o.core_grant, t == 5 ? 1 : 0);
            b.tick();
        }
        b.core(false);
        CHECK(b, b.out().fault_code, kProtocol);
        CHECK(b, reg_read(b, kFaultCount), 1);
        CHECK(b, reg_read(b, kTraceCtrl), (1u << 8) | 1u);
        CHECK(b, reg_read(b, trace_offset(0, 1)), 0x5);
        CHECK(b, reg_read(b, trace_offset(0, 2)), entry_word2(0xF, kProtocol, 5, 5));
    }
    {
        Bench b("granted write, next cycle new data");
        b.in.mem_grant = true;
        b.core(true, 0x50, 0xF, 0x1);
        CHECK(b, b.out().mem_we, 0xF);
        b.tick();
        b.core(true, 0x50, 0xF, 0x2);  // not paused before: a new, legal request
        CHECK(b, b.out().mem_we, 0xF);
        CHECK(b, b.out().mem_wdata, 0x2);
        b.tick();
        b.core(false);
        CHECK(b, b.out().fault, 0);
    }
    {
        // A paused read that becomes a write is an enables change; the data it then
        // carries is held from that cycle on.
        Bench b("paused read becomes a write");
        b.core(true, 0x60, 0x0, 0x7);
        b.tick();
        b.core(true, 0x60, 0x8, 0x7);
        CHECK(b, b.out().mem_we, 0);
        b.tick();
        b.core(true, 0x60, 0x8, 0x8);  // the held write's data changes: still one charge
        CHECK(b, b.out().mem_we, 0);
        b.in.mem_grant = true;
        b.tick();
        b.core(false);
        CHECK(b, b.out().fault_code, kProtocol);
        CHECK(b, reg_read(b, kFaultCount), 1);
        CHECK(b, reg_read(b, trace_offset(0, 1)), 0x8);
    }
}

// A paused write whose data changes in the abort cycle (or one cycle before): the changed
// request is completed by the abort, nothing reaches memory, and its record carries PROTOCOL
// with the timed-out flag. A paused read's data change in the abort cycle is no break: the
// record carries TIMEOUT.
void test_core_data_change_in_abort_cycle(bool write, int break_cycle) {
    KgParams p;
    p.timeout = 6;
    Bench b(std::string("data change in cycle ") + std::to_string(break_cycle) +
                " of an abort, " + (write ? "write" : "read"),
            p);
    const uint32_t a = 0x70;
    const uint8_t we = write ? 0xC : 0x0;
    for (int t = 0; t <= p.timeout; ++t) {
        const bool changed = t >= break_cycle;
        b.core(true, a, we, changed ? 0xBBBB0000u : 0xAAAA0000u);
        b.in.mem_grant = t == p.timeout;
        b.in.mem_rdata = kJunk;
        const KgOutputs o = b.out();
        CHECK(b, o.mem_req, t < p.timeout ? 1 : 0);
        CHECK(b, o.mem_we, (t < p.timeout && !(write && changed)) ? we : 0);
        CHECK(b, o.core_grant, t == p.timeout ? 1 : 0);
        b.tick();
    }
    b.core(false);
    b.in.mem_rdata = kJunk;
    CHECK(b, b.out().core_rdata, 0);
    const uint8_t code = write ? kProtocol : kTimeout;
    CHECK(b, b.out().fault_code, code);
    CHECK(b, reg_read(b, kTraceCtrl), (1u << 8) | 1u);
    CHECK(b, reg_read(b, trace_offset(0, 0)), entry_word0(a, true, false));
    CHECK(b, reg_read(b, trace_offset(0, 1)), 0xBBBB0000u);
    CHECK(b, reg_read(b, trace_offset(0, 2)),
          entry_word2(we, code, uint32_t(p.timeout), uint32_t(p.timeout)));
    CHECK(b, reg_read(b, kFaultCount), 1);
}

// Protection arms through the two-flop synchronizer: boot_done before edge e, armed from
// the cycle after edge e+2.
void test_protection_arming() {
    KgParams p;
    p.protect_top = 16;
    for (int pulse = 0; pulse < 2; ++pulse) {
        Bench b(pulse ? "arming from a one-cycle pulse" : "arming", p);
        b.in.mem_grant = true;
        for (int t = 0; t < 12; ++t) {
            b.in.boot_done = pulse ? t == 0 : true;
            b.core(true, 0x0, 0xF);
            CHECK(b, b.out().mem_we, t < 3 ? 0xF : 0x0);
            b.tick();
        }
        b.core(false);
        CHECK(b, reg_read(b, kProtect), 16u | (1u << 31));
        b.reset();
        CHECK(b, core_granted(b, 0x0, 0xF), 0xF);  // reset disarms
        CHECK(b, reg_read(b, kProtect), 16u);
    }
    {
        KgParams all;
        all.addr_w = 12;
        all.ram_bytes_log2 = 4;
        all.protect_top = 4;
        Bench b("whole RAM protected", all);
        arm_protection(b);
        CHECK(b, core_granted(b, 0x3, 0x1), 0);
        CHECK(b, b.out().fault_code, kProtected);
        Response r = dbg_access(b, 0x0, 0x2, 0x99);
        CHECK(b, r.resp, kBlocked);
        CHECK(b, reg_read(b, kFaultCount), 2);
    }
}

// Abort at TIMEOUT with the grant in cycle TIMEOUT-1, TIMEOUT or TIMEOUT+1, or never.
void test_core_abort(int timeout, int grant_cycle, bool write) {
    KgParams p;
    p.timeout = timeout;
    Bench b("core abort T=" + std::to_string(timeout) + " grant " +
                std::to_string(grant_cycle - timeout) + (write ? " write" : " read"),
            p);
    const uint32_t a = 0x123, next = 0x124;
    const uint8_t we = write ? 0xF : 0x0;
    const bool normal = grant_cycle == timeout - 1;
    for (int t = 0; t <= timeout; ++t) {
        b.core(true, a, we, 0xFEEDu);
        b.in.mem_grant = t == grant_cycle;
        b.in.mem_rdata = kJunk;
        const KgOutputs o = b.out();
        if (t < timeout || normal) {
            CHECK(b, o.mem_req, 1);
            CHECK(b, o.core_grant, t == grant_cycle ? 1 : 0);
            CHECK(b, o.core_pause, t == grant_cycle ? 0 : 1);
            if (normal && t == grant_cycle) {
                b.tick();
                break;
            }
        } else {  // abort cycle
            CHECK(b, o.mem_req, 0);
            CHECK(b, o.mem_we, 0);
            CHECK(b, o.core_grant, 1);
            CHECK(b, o.core_pause, 0);
        }
        b.tick();
    }
    const int done = normal ? timeout - 1 : timeout;
    // Next request: a new count; a grant in TIMEOUT+1 belongs to it.
    b.core(true, next, 0x0);
    b.in.mem_grant = grant_cycle == timeout + 1;
    b.in.mem_rdata = 0x600DDA7Au;
    KgOutputs o = b.out();
    CHECK(b, o.core_rdata, normal ? 0x600DDA7Au : 0);
    CHECK(b, o.mem_req, 1);
    CHECK(b, o.mem_addr, next);
    CHECK(b, o.core_pause, b.in.mem_grant ? 0 : 1);
    CHECK(b, o.fault, normal ? 0 : 1);
    CHECK(b, o.fault_code, normal ? kNone : kTimeout);
    b.in.mem_grant = true;
    b.tick();
    b.core(false);
    CHECK(b, reg_read(b, kTraceCtrl), normal ? (2u << 8) : ((1u << 8) | 1u));
    CHECK(b, reg_read(b, trace_offset(0, 0)), entry_word0(a, !normal, false));
    CHECK(b, reg_read(b, trace_offset(0, 2)),
          entry_word2(we, normal ? kNone : kTimeout, uint32_t(done), uint32_t(done)));
    if (!normal) {
        CHECK(b, reg_read(b, kFaultInfo), kTimeout | (uint32_t(we) << 4));
        CHECK(b, reg_read(b, kFaultTime), uint32_t(timeout));
        CHECK(b, reg_read(b, kMaxWait), uint32_t(timeout));
        // Frozen at the timed-out record: the next request is not in the trace.
        CHECK(b, reg_read(b, trace_offset(1, 0)), 0);
    } else {
        CHECK(b, reg_read(b, trace_offset(1, 0)), entry_word0(next, false, false));
    }
}

void test_core_drop_in_abort_cycle() {
    KgParams p;
    p.timeout = 6;
    Bench b("core drops in the abort cycle", p);
    b.core(true, 0x50, 0x0);
    for (int t = 0; t < 6; ++t) b.tick();
    b.core(false);
    CHECK(b, b.out().mem_req, 0);
    CHECK(b, b.out().core_grant, 0);
    b.tick();
    CHECK(b, b.out().fault, 0);
    CHECK(b, reg_read(b, kTraceCtrl), 0);  // no record
    CHECK(b, core_granted(b, 0x51, 0x1), 0);  // the drop charges the next request
    CHECK(b, b.out().fault_code, kProtocol);
}

// A core owner that changes its request in the abort cycle: the new request is completed
// by the abort (s_core_grant high, nothing on the memory port even with a grant in that
// cycle, zero data phase) and recorded with PROTOCOL and the timed-out flag. With the
// change earlier, the new request inherits the count and is aborted at the same cycle.
void test_core_hold_break_in_abort_cycle(bool write, int break_cycle) {
    KgParams p;
    p.timeout = 6;
    Bench b(std::string("hold break in cycle ") + std::to_string(break_cycle) + " of an abort, " +
                (write ? "write" : "read"),
            p);
    const uint32_t a = 0x60, changed = 0x61;
    const uint8_t we = write ? 0xF : 0x0;
    const uint8_t changed_we = write ? 0x3 : 0x0;
    for (int t = 0; t <= p.timeout; ++t) {
        const bool broken = t >= break_cycle;
        b.core(true, broken ? changed : a, broken ? changed_we : we, broken ? 0x2222u : 0x1111u);
        b.in.mem_grant = t == p.timeout;  // a grant in the abort cycle is ignored
        b.in.mem_rdata = kJunk;
        const KgOutputs o = b.out();
        if (t < p.timeout) {
            CHECK(b, o.mem_req, 1);
            CHECK(b, o.mem_addr, broken ? changed : a);
            CHECK(b, o.mem_we, broken ? 0 : we);
            CHECK(b, o.core_pause, 1);
        } else {
            CHECK(b, o.mem_req, 0);
            CHECK(b, o.mem_we, 0);
            CHECK(b, o.mem_addr, changed);
            CHECK(b, o.core_grant, 1);
            CHECK(b, o.core_pause, 0);
        }
        b.tick();
    }
    // The next request is an ordinary one: no PROTOCOL carried, a new count.
    b.core(true, 0x62, 0xF, 0x3333);
    b.in.mem_grant = true;
    b.in.mem_rdata = kJunk;
    KgOutputs o = b.out();
    CHECK(b, o.core_rdata, 0);  // the aborted data phase returns zero
    CHECK(b, o.mem_req, 1);
    CHECK(b, o.mem_we, 0xF);
    CHECK(b, o.core_grant, 1);
    CHECK(b, o.fault, 1);
    CHECK(b, o.fault_code, kProtocol);
    CHECK(b, o.trace_frozen, 1);
    b.tick();
    b.core(false);
    CHECK(b, reg_read(b, kTraceCtrl), (1u << 8) | 1u);
    CHECK(b, reg_read(b, trace_offset(0, 0)), entry_word0(changed, true, false));
    CHECK(b, reg_read(b, trace_offset(0, 1)), 0x2222u);
    CHECK(b, reg_read(b, trace_offset(0, 2)),
          entry_word2(changed_we, kProtocol, uint32_t(p.timeout), uint32_t(p.timeout)));
    CHECK(b, reg_read(b, kFaultInfo), kProtocol | (uint32_t(changed_we) << 4));
    CHECK(b, reg_read(b, kFaultAddr), changed);
    CHECK(b, reg_read(b, kFaultCount), 1);
    CHECK(b, reg_read(b, kFaultStatus), 1u | (1u << kProtocol));
}

// A timed-out request that already had a check code keeps it; it is reported once.
void test_abort_keeps_check_code() {
    KgParams p;
    p.timeout = 6;
    Bench b("abort of a request with a check code", p);
    b.core(true, 0x52, 0x6, 0x1234);
    for (int t = 0; t < 6; ++t) {
        CHECK(b, b.out().core_pause, 1);
        b.tick();
    }
    CHECK(b, b.out().mem_req, 0);
    CHECK(b, b.out().core_grant, 1);
    b.tick();
    b.core(false);
    CHECK(b, b.out().fault_code, kIllegalBe);
    CHECK(b, reg_read(b, trace_offset(0, 0)), entry_word0(0x52, true, false));
    CHECK(b, reg_read(b, trace_offset(0, 2)), entry_word2(0x6, kIllegalBe, 6, 6));
    CHECK(b, reg_read(b, kFaultCount), 1);
    CHECK(b, reg_read(b, kFaultStatus), 1u | (1u << kIllegalBe));
}

// Bring-up abort: accepted in cycle 0, presented from cycle 1, stuck memory; the core
// requests throughout and is locked out until the abort.
void test_dbg_abort(int grant_offset) {
    KgParams p;
    p.timeout = 10;
    const int timeout = p.timeout;
    Bench b("bring-up abort grant " + std::to_string(grant_offset), p);
    const uint32_t ba = 0x77, ca = 0x33;
    const int abort_cycle = 1 + timeout;
    const int grant_cycle = abort_cycle + grant_offset;
    const bool normal = grant_offset == -1;
    const int done = normal ? grant_cycle : abort_cycle;
    b.dbg(true, ba, 0x0, 0);
    b.core(true, ca, 0x0);
    int rvalid_cycle = -1;
    for (int t = 0; t < abort_cycle + 6; ++t) {
        b.in.mem_grant = t == 0 || t == grant_cycle || t > abort_cycle + 1;
        b.in.mem_rdata = t == done + 1 ? 0x0BADF00Du : kJunk;
        if (t == 1) b.dbg(false);
        const KgOutputs o = b.out();
        if (t >= 1 && t <= done) {
            CHECK(b, o.mem_addr, ba);
            CHECK(b, o.mem_req, t == abort_cycle && !normal ? 0 : 1);
            CHECK(b, o.core_grant, 0);
        }
        if (t == 0) CHECK(b, o.mem_addr, ca);
        if (o.dbg_rvalid) {
            rvalid_cycle = t;
            CHECK(b, o.dbg_rresp, normal ? kOkay : kRespTimeout);
            CHECK(b, o.dbg_rdata, normal ? 0x0BADF00Du : 0);
        }
        if (t == done + 1) CHECK(b, o.fault, normal ? 0 : 1);
        b.tick();
    }
    CHECK(b, rvalid_cycle, done + 2);
    b.core(false);
    if (!normal) {
        CHECK(b, reg_read(b, kFaultInfo), kTimeout | (1u << 3));
        CHECK(b, reg_read(b, kFaultAddr), ba);
    }
    CHECK(b, reg_read(b, trace_offset(0, 0)), entry_word0(ca, false, false));
    CHECK(b, reg_read(b, trace_offset(1, 0)), entry_word0(ba, !normal, true));
    CHECK(b, reg_read(b, trace_offset(1, 2)),
          entry_word2(0x0, normal ? kNone : kTimeout, uint32_t(done - 1), uint32_t(done)));
}

// Bring-up cycle steal, core requesting every cycle, zero-wait memory (diagram).
void test_cycle_steal() {
    Bench b("bring-up cycle steal");
    const uint32_t c_addr[5] = {0x100, 0x101, 0x101, 0x102, 0x103};
    const uint32_t bdata = 0xDBDBDBDBu, c1data = 0xC1C1C1C1u;
    const uint32_t ba = 0x1F0;
    const uint32_t mem_addr[5] = {0x100, ba, 0x101, 0x102, 0x103};
    const int pause[5] = {0, 1, 0, 0, 0};
    const int dbg_grant[5] = {1, 0, 0, 1, 1};
    b.in.mem_grant = true;
    for (int t = 0; t < 5; ++t) {
        b.core(true, c_addr[t], 0x0);
        b.dbg(t == 0, ba, 0x0, 0);
        b.in.mem_rdata = t == 2 ? bdata : t == 3 ? c1data : kJunk;
        const KgOutputs o = b.out();
        CHECK(b, o.mem_req, 1);
        CHECK(b, o.mem_addr, mem_addr[t]);
        CHECK(b, o.core_pause, pause[t]);
        CHECK(b, o.core_grant, 1 - pause[t]);
        CHECK(b, o.dbg_grant, dbg_grant[t]);
        CHECK(b, o.dbg_rvalid, t == 3);
        CHECK(b, o.dbg_rdata, t == 3 ? bdata : 0);
        CHECK(b, o.dbg_rresp, kOkay);
        CHECK(b, o.core_rdata, t == 1 || t == 4 ? kJunk : t == 3 ? c1data : 0);
        b.tick();
    }
    CHECK(b, b.out().fault, 0);


    // Back-to-back bring-up RAM accesses under full core load: each response exactly 3
    // cycles after the first cycle of its request, one core pause cycle each.
    Bench r("bring-up latency under full load");
    r.in.mem_grant = true;
    uint32_t core_addr = 0x10;
    r.core(true, core_addr, 0x0);
    int start = -1, accesses = 0, pauses = 0;
    for (int t = 0; t < 3000; ++t) {
        KgOutputs o = r.out();
        if (o.dbg_rvalid) {
            ++accesses;
            CHECK(r, t - start, 3);
            CHECK(r, o.dbg_rresp, kOkay);
            start = -1;
        }
        if (start < 0) {  // next request in the cycle of the response
            start = t;
            r.dbg(true, uint32_t(0x200 + (t & 0xFF)), (t & 4) ? 0xF : 0x0, uint32_t(t));
            o = r.out();
        }
        const bool accepted = r.in.dbg_req && o.dbg_grant;
        if (o.core_pause) ++pauses;
        r.tick();
        if (accepted) r.dbg(false);
        if (o.core_grant) r.core(true, ++core_addr & 0x7FF, 0x0);
    }
    CHECK(r, accesses > 900, 1);
    CHECK(r, pauses, accesses + (start >= 0 && r.cycle - start > 1 ? 1 : 0));
    CHECK(r, r.out().fault, 0);
}

// Core and bring-up writes to the same word in one cycle: the core's first, the
// bring-up's bytes merged over it.
void test_same_word_writes() {
    Bench b("same-word writes");
    std::map<uint32_t, uint32_t> shadow;
    const uint32_t word = 0x40;
    b.in.mem_grant = true;
    for (int t = 0; t < 6; ++t) {
        if (t == 0)
            b.core(true, word, 0xF, 0x11111111u);
        else
            b.core(true, 0x80, 0x0);  // the core's next access, a read elsewhere
        b.dbg(t == 0, word, 0x3, 0x00002222u);
        const KgOutputs o = b.out();
        if (t == 0) {
            CHECK(b, o.mem_addr, word);
            CHECK(b, o.mem_we, 0xF);
            CHECK(b, o.mem_wdata, 0x11111111u);
        }
        if (t == 1) {
            CHECK(b, o.mem_addr, word);
            CHECK(b, o.mem_we, 0x3);
            CHECK(b, o.mem_wdata, 0x00002222u);
            CHECK(b, o.core_pause, 1);
        }
        if (o.mem_req && b.in.mem_grant) {
            uint32_t& cell = shadow[o.mem_addr];
            for (int lane = 0; lane < 4; ++lane)
                if (o.mem_we & (1u << lane))
                    cell = (cell & ~(0xFFu << (8 * lane))) | (o.mem_wdata & (0xFFu << (8 * lane)));
        }
        b.tick();
    }
    CHECK(b, shadow[word], 0x11112222u);
}

// Bring-up decision table: every row, its response and response cycle, its fault event;
// the core requests every cycle and pays only for memory-kind accesses.
void test_decision_table() {
    KgParams p;
    p.protect_top = 8;
    Bench probe("decision table", p);
    const uint32_t alias = probe.alias_bit();
    struct Row {
        const char* what;
        uint32_t addr;
        uint8_t we;
        bool armed;
        uint8_t resp;
        uint32_t rdata;
        uint8_t fault;
        int rvalid_cycle;
    };
    const uint32_t ram_data = 0xA5A5F00Du;
    const std::vector<Row> rows = {
        {"other window read", probe.window(2, 5), 0x0, false, kDecode, 0, kNone, 2},
        {"other window write", probe.window(6, 5), 0xF, false, kDecode, 0, kNone, 2},
        {"other window illegal", probe.window(3, 5), 0x6, false, kDecode, 0, kNone, 2},
        {"window 001", probe.window(1, 0), 0x0, false, kDecode, 0, kNone, 2},
        {"register middle bits", probe.regs(0x100 | kId), 0x0, false, kDecode, 0, kNone, 2},
        {"register middle bits, illegal", probe.regs(0x100), 0x6, false, kDecode, 0, kNone, 2},
        {"register enables 0011", probe.regs(kId), 0x3, false, kBlocked, 0, kNone, 2},
        {"register enables 0110", probe.regs(kFaultMask), 0x6, false, kBlocked, 0, kNone, 2},
        {"register unmapped read", probe.regs(0x26), 0x0, false, kDecode, 0, kNone, 2},
        {"register unmapped write", probe.regs(0x7F), 0xF, false, kDecode, 0, kNone, 2},
        {"register read ID", probe.regs(kId), 0x0, false, kOkay, kIdValue, kNone, 2},
        {"register write ID", probe.regs(kId), 0xF, false, kOkay, 0, kNone, 2},
        {"RAM illegal enables", 0x30, 0x6, false, kBlocked, 0, kIllegalBe, 2},
        {"RAM alias read", alias | 0x30, 0x0, false, kDecode, 0, kAlias, 2},
        {"RAM alias illegal", alias | 0x30, 0x5, false, kBlocked, 0, kIllegalBe, 2},
        {"RAM protected write", 0x2, 0x1, true, kBlocked, 0, kProtected, 2},
        {"RAM protected word, not armed", 0x2, 0x1, false, kOkay, 0, kNone, 3},
        {"RAM read", 0x30, 0x0, true, kOkay, ram_data, kNone, 3},
        {"RAM write", 0x30, 0xC, false, kOkay, 0, kNone, 3},
    };
    for (const Row& row : rows) {
        Bench b(std::string("decision table: ") + row.what, p);
        if (row.armed) arm_protection(b);
        const int base = b.cycle;
        b.in.mem_grant = true;
        uint32_t core_addr = 0x400;
        const bool memory = row.rvalid_cycle == 3;
        for (int t = 0; t < 6; ++t) {
            b.core(true, core_addr, 0x0);
            b.dbg(t == 0, row.addr, row.we, 0x0000FFFFu);
            b.in.mem_rdata = t == 2 ? ram_data : kJunk;
            const KgOutputs o = b.out();
            if (t == 0) CHECK(b, o.dbg_grant, 1);
            CHECK(b, o.dbg_rvalid, t == row.rvalid_cycle);
            CHECK(b, o.dbg_rresp, t == row.rvalid_cycle ? row.resp : 0);
            CHECK(b, o.dbg_rdata, t == row.rvalid_cycle ? row.rdata : 0);
            const bool stolen = memory && t == 1;
            CHECK(b, o.core_pause, stolen);
            CHECK(b, o.mem_addr, stolen ? row.addr : core_addr);
            CHECK(b, o.mem_we, stolen ? row.we : 0);
            CHECK(b, o.fault, row.fault != kNone && t >= 2);
            CHECK(b, o.fault_code, t >= 2 ? row.fault : 0);
            CHECK(b, o.trace_frozen, row.fault != kNone && t >= 2);
            b.tick();
            if (o.core_grant) ++core_addr;
        }
        b.core(false);
        if (row.fault != kNone) {
            CHECK(b, reg_read(b, kFaultInfo), row.fault | (1u << 3) | (uint32_t(row.we) << 4));
            CHECK(b, reg_read(b, kFaultAddr), row.addr);
            CHECK(b, reg_read(b, kFaultTime), uint32_t(base + 1));
            CHECK(b, reg_read(b, kFaultCount), 1);
            // Refused requests are not recorded; the fault event of cycle 1 freezes the
            // trace after that cycle's core record, so it holds the core records of
            // cycles 0 and 1 only.
            CHECK(b, reg_read(b, kTraceCtrl), (2u << 8) | 1u);
            CHECK(b, reg_read(b, trace_offset(1, 0)), entry_word0(0x401, false, false));
            CHECK(b, reg_read(b, trace_offset(1, 2)), entry_word2(0x0, kNone, 0, uint32_t(base + 1)));
            CHECK(b, reg_read(b, trace_offset(2, 0)), 0);
        } else {
            CHECK(b, reg_read(b, kTraceCtrl), 6u << 8);  // a memory kind: 5 core, 1 bring-up
        }
    }
    {
        // Checked with the protection state of the accept cycle: accepted in cycle 2,
        // presented in cycle 3 with protection armed, it still writes.
        Bench b("decision in the accept cycle", p);
        b.in.boot_done = true;
        b.in.mem_grant = true;
        b.tick();
        b.tick();
        b.dbg(true, 0x1, 0xF, 0x77);
        CHECK(b, b.out().dbg_grant, 1);
        b.tick();
        b.dbg(false);
        CHECK(b, b.out().mem_addr, 0x1);
        CHECK(b, b.out().mem_we, 0xF);
        b.tick();
        b.tick();
        CHECK(b, b.out().dbg_rvalid, 1);
        CHECK(b, b.out().dbg_rresp, kOkay);
        CHECK(b, b.out().fault, 0);
    }
}

// Register window: identity, configuration, read-only writes, W1C, RW clears, unmapped.
void test_register_window() {
    KgParams p;
    p.addr_w = 20;
    p.ram_bytes_log2 = 10;
    p.timeout = 100;
    p.trace_depth = 8;
    p.protect_top = 5;
    Bench b("register window", p);
    CHECK(b, reg_read(b, kConfig0), 20u | (10u << 8) | (8u << 16));
    CHECK(b, reg_read(b, kConfig1), 100);
    CHECK(b, reg_read(b, kProtect), 5);
    reg_write(b, kId, 0);
    CHECK(b, reg_read(b, kId), kIdValue);
    reg_write(b, kFaultMask, 0xFFFFFFFFu);
    CHECK(b, reg_read(b, kFaultMask), 0x7E);  // bits 6:1, WATCH included
    reg_write(b, kFaultMask, 0x04);
    CHECK(b, reg_read(b, kFaultMask), 0x04);
    Response r = dbg_access(b, b.regs(kFaultMask), 0x1, 0x3E);
    CHECK(b, r.resp, kBlocked);
    CHECK(b, reg_read(b, kFaultMask), 0x04);
    reg_write(b, kFaultMask, 0x3E);
    r = dbg_access(b, b.regs(trace_offset(7, 2)), 0x0, 0);
    CHECK(b, r.resp, kOkay);
    CHECK(b, r.data, 0);
    r = dbg_access(b, b.regs(trace_offset(7, 3)), 0x0, 0);
    CHECK(b, r.resp, kOkay);
    r = dbg_access(b, b.regs(trace_offset(8, 0)), 0x0, 0);
    CHECK(b, r.resp, kDecode);
    r = dbg_access(b, b.regs(trace_offset(0, 0)), 0xF, 0x1);  // read-only, ignored
    CHECK(b, r.resp, kOkay);
    r = dbg_access(b, b.regs(0x26), 0xF, 0x3);
    CHECK(b, r.resp, kDecode);
    CHECK(b, reg_read(b, kTraceCtrl), 0);
    // Read-only CYCLE ignores a write.
    reg_write(b, kCycle, 0);
    const int before = b.cycle;
    CHECK(b, reg_read(b, kCycle), uint32_t(before + 1));

    // W1C: one ILLEGAL_BE then one ALIAS fault.
    const uint32_t alias = b.alias_bit();
    core_granted(b, 0x9, 0x6);
    core_granted(b, alias | 0x9, 0x0);
    CHECK(b, b.out().fault_code, kIllegalBe);
    CHECK(b, reg_read(b, kFaultStatus), 0x0D);
    CHECK(b, reg_read(b, kFaultCount), 2);
    reg_write(b, kFaultStatus, 0x08);
    CHECK(b, reg_read(b, kFaultStatus), 0x05);
    CHECK(b, b.out().fault, 1);
    CHECK(b, reg_read(b, kFaultInfo), kIllegalBe | (0x6u << 4));
    reg_write(b, kFaultStatus, 0x01);
    CHECK(b, b.out().fault, 0);
    CHECK(b, b.out().fault_code, 0);
    CHECK(b, reg_read(b, kFaultStatus), 0x04);
    CHECK(b, reg_read(b, kFaultInfo), 0);
    CHECK(b, reg_read(b, kFaultAddr), 0);
    CHECK(b, reg_read(b, kFaultTime), 0);
    reg_write(b, kFaultStatus, 0x04);
    CHECK(b, reg_read(b, kFaultStatus), 0);
    CHECK(b, reg_read(b, kFaultCount), 2);
    reg_write(b, kFaultCount, 0x1234);
    CHECK(b, reg_read(b, kFaultCount), 0);
    // A paused access raises MAX_WAIT; any write clears it.
    b.core(true, 0x3, 0x0);
    b.in.mem_grant = false;
    for (int t = 0; t < 4; ++t) b.tick();
    b.in.mem_grant = true;
    b.tick();
    b.core(false);
    CHECK(b, reg_read(b, kMaxWait), 4);
    reg_write(b, kMaxWait, 0x1FF);
    CHECK(b, reg_read(b, kMaxWait), 0);
    // The new fault after the clear is a new first fault.
    core_granted(b, alias | 0x1, 0x0);
    CHECK(b, b.out().fault_code, kAlias);
    CHECK(b, reg_read(b, kFaultAddr), alias | 0x1);
}

// A register write takes effect at the edge ending the slot's cycle 1: an event in that
// same cycle is judged by the mask as registered, one in cycle 2 by the new mask.
void test_mask_write_timing() {
    for (int event_cycle = 1; event_cycle <= 2; ++event_cycle) {
        Bench b("mask write, event in cycle " + std::to_string(event_cycle));
        b.in.mem_grant = true;
        for (int t = 0; t < 4; ++t) {
            b.dbg(t == 0, b.regs(kFaultMask), 0xF, 0x0);
            b.core(t == event_cycle, 0x5, 0x6);
            if (t == event_cycle) CHECK(b, b.out().mem_we, 0);  // still blocked
            b.tick();
        }
        CHECK(b, b.out().fault, event_cycle == 1);
    }
    {
        // Clear of fault and FAULT_COUNT in the cycle of a new event: the event counts.
        Bench b("W1C with a same-cycle event");
        core_granted(b, 0x5, 0x6);
        b.in.mem_grant = true;
        const int base = b.cycle;
        for (int t = 0; t < 4; ++t) {
            b.dbg(t == 0, b.regs(kFaultStatus), 0xF, 0x1);
            b.core(t == 1, b.alias_bit() | 0x5, 0x0);
            b.tick();
        }
        CHECK(b, b.out().fault, 1);
        CHECK(b, b.out().fault_code, kAlias);
        CHECK(b, reg_read(b, kFaultTime), uint32_t(base + 1));
        for (int t = 0; t < 4; ++t) {
            b.dbg(t == 0, b.regs(kFaultCount), 0xF, 0x0);
            b.core(t == 1, 0x5, 0x6);
            b.tick();
        }
        CHECK(b, reg_read(b, kFaultCount), 1);
    }
}

// Trace: wrap, oldest-first read, freeze on the first enabled fault, re-arm, freeze now.
void test_trace() {
    KgParams p;
    p.trace_depth = 4;
    Bench b("trace", p);
    b.in.mem_grant = true;
    for (int t = 0; t < 6; ++t) {
        b.core(true, uint32_t(0x10 + t), 0x0, uint32_t(0xA0 + t));
        b.tick();
    }
    b.core(false);
    CHECK(b, reg_read(b, kTraceCtrl), 4u << 8);
    for (int i = 0; i < 4; ++i) {
        CHECK(b, reg_read(b, trace_offset(i, 0)), entry_word0(uint32_t(0x12 + i), false, false));
        CHECK(b, reg_read(b, trace_offset(i, 1)), uint32_t(0xA2 + i));
        CHECK(b, reg_read(b, trace_offset(i, 2)), entry_word2(0, kNone, 0, uint32_t(2 + i)));
    }
    // The first enabled fault is written as the newest entry and freezes the trace.
    const int fault_cycle = b.cycle;
    core_granted(b, 0x66, 0x6, 0x6666);
    CHECK(b, b.out().trace_frozen, 1);
    core_granted(b, 0x67, 0x0);
    CHECK(b, reg_read(b, kTraceCtrl), (4u << 8) | 1u);
    CHECK(b, reg_read(b, trace_offset(3, 0)), entry_word0(0x66, false, false));
    CHECK(b, reg_read(b, trace_offset(3, 2)),
          entry_word2(0x6, kIllegalBe, 0, uint32_t(fault_cycle)));
    CHECK(b, reg_read(b, trace_offset(0, 0)), entry_word0(0x13, false, false));
    // Re-arm empties and arms; the record of the re-arm cycle is discarded.
    for (int t = 0; t < 4; ++t) {
        b.dbg(t == 0, b.regs(kTraceCtrl), 0xF, 0x1);
        b.core(t == 1 || t == 2, uint32_t(0x70 + t), 0x0);
        b.tick();
    }
    CHECK(b, b.out().trace_frozen, 0);
    CHECK(b, b.out().fault, 1);  // re-arm leaves the fault logger alone
    CHECK(b, reg_read(b, kTraceCtrl), 1u << 8);
    CHECK(b, reg_read(b, trace_offset(0, 0)), entry_word0(0x72, false, false));
    CHECK(b, reg_read(b, trace_offset(1, 0)), 0);
    // Freeze now: the record of that cycle is still written, then the trace freezes.
    for (int t = 0; t < 4; ++t) {
        b.dbg(t == 0, b.regs(kTraceCtrl), 0xF, 0x2);
        b.core(t == 1 || t == 2, uint32_t(0x80 + t), 0x0);
        b.tick();
    }
    CHECK(b, b.out().trace_frozen, 1);
    CHECK(b, reg_read(b, kTraceCtrl), (2u << 8) | 1u);
    CHECK(b, reg_read(b, trace_offset(1, 0)), entry_word0(0x81, false, false));
    // Re-arm and freeze together: empty and frozen.
    for (int t = 0; t < 4; ++t) {
        b.dbg(t == 0, b.regs(kTraceCtrl), 0xF, 0x3);
        b.core(t == 1, 0x90, 0x0);
        b.tick();
    }
    CHECK(b, reg_read(b, kTraceCtrl), 1u);
    // Masked code: recorded, neither reported nor freezing, still blocked.
    reg_write(b, kTraceCtrl, 0x1);
    reg_write(b, kFaultStatus, 0x3F);
    reg_write(b, kFaultCount, 0);
    reg_write(b, kFaultMask, 0x3A);
    CHECK(b, core_granted(b, 0x91, 0x6), 0);
    CHECK(b, b.out().trace_frozen, 0);
    CHECK(b, b.out().fault, 0);
    CHECK(b, reg_read(b, kTraceCtrl), 1u << 8);
    CHECK(b, (reg_read(b, trace_offset(0, 2)) >> 4) & 0x7, kIllegalBe);
    CHECK(b, reg_read(b, kFaultStatus), 0);
    CHECK(b, reg_read(b, kFaultCount), 0);
    // A refused bring-up request is a fault event but not a record. Masked, it neither
    // reports nor freezes; reported, it freezes the armed trace without adding an entry.
    Response r = dbg_access(b, b.alias_bit() | 0x5, 0x6, 0);
    CHECK(b, r.resp, kBlocked);
    CHECK(b, b.out().fault, 0);
    CHECK(b, b.out().trace_frozen, 0);
    reg_write(b, kFaultMask, 0x3E);
    r = dbg_access(b, b.alias_bit() | 0x5, 0x0, 0);
    CHECK(b, r.resp, kDecode);
    CHECK(b, b.out().fault_code, kAlias);
    CHECK(b, b.out().trace_frozen, 1);
    CHECK(b, reg_read(b, kTraceCtrl), (1u << 8) | 1u);
    CHECK(b, reg_read(b, kFaultInfo), kAlias | (1u << 3));
    CHECK(b, reg_read(b, kFaultAddr), b.alias_bit() | 0x5);
    // While frozen, another refused request changes nothing in the trace.
    r = dbg_access(b, 0x5, 0x9, 0);
    CHECK(b, r.resp, kBlocked);
    CHECK(b, reg_read(b, kTraceCtrl), (1u << 8) | 1u);
    CHECK(b, reg_read(b, kFaultCount), 2);
    // Re-armed, records go in again; a refused request with a core record in the same
    // cycle keeps that record as the newest entry.
    reg_write(b, kTraceCtrl, 0x1);
    CHECK(b, b.out().trace_frozen, 0);
    b.in.mem_grant = true;
    const int refused_base = b.cycle;
    for (int t = 0; t < 4; ++t) {
        b.dbg(t == 0, 0x6, 0xB, 0);
        b.core(true, uint32_t(0xA0 + t), 0x0, uint32_t(0xB0 + t));
        CHECK(b, b.out().trace_frozen, t >= 2);
        b.tick();
    }
    b.core(false);
    CHECK(b, reg_read(b, kTraceCtrl), (2u << 8) | 1u);
    CHECK(b, reg_read(b, trace_offset(1, 0)), entry_word0(0xA1, false, false));
    CHECK(b, reg_read(b, trace_offset(1, 1)), 0xB1);
    CHECK(b, reg_read(b, trace_offset(1, 2)), entry_word2(0x0, kNone, 0, uint32_t(refused_base + 1)));
}

// Fault logger: fev_a before fev_b in one cycle, masking, saturation, longest wait.
void test_fault_logger() {
    for (int masked = 0; masked < 2; ++masked) {
        Bench b(masked ? "two events, fev_a masked" : "two events in one cycle");
        if (masked) reg_write(b, kFaultMask, 0x3A);
        b.in.mem_grant = true;
        const int base = b.cycle;
        for (int t = 0; t < 4; ++t) {
            b.dbg(t == 0, b.alias_bit() | 0x21, 0x8, 0);  // fev_b ALIAS in cycle 1
            b.core(t == 1, 0x22, 0xA);                    // fev_a ILLEGAL_BE in cycle 1
            b.tick();
        }
        CHECK(b, b.out().fault_code, masked ? kAlias : kIllegalBe);
        CHECK(b, reg_read(b, kFaultInfo),
              masked ? (kAlias | (1u << 3) | (0x8u << 4)) : (kIllegalBe | (0xAu << 4)));
        CHECK(b, reg_read(b, kFaultAddr), masked ? (b.alias_bit() | 0x21) : 0x22);
        CHECK(b, reg_read(b, kFaultTime), uint32_t(base + 1));
        CHECK(b, reg_read(b, kFaultStatus), masked ? 0x09 : 0x0D);
        CHECK(b, reg_read(b, kFaultCount), masked ? 1 : 2);
        // Frozen either way: by the record's code, or by fev_b after the masked record.
        CHECK(b, b.out().trace_frozen, 1);
        CHECK(b, reg_read(b, kTraceCtrl), (1u << 8) | 1u);
        CHECK(b, reg_read(b, trace_offset(0, 2)), entry_word2(0xA, kIllegalBe, 0, uint32_t(base + 1)));
        // A later fault leaves the first-fault record alone.
        core_granted(b, 0x23, 0x0);
        core_granted(b, 0x24, 0x5);
        CHECK(b, b.out().fault_code, masked ? kAlias : kIllegalBe);
        CHECK(b, reg_read(b, kFaultAddr), masked ? (b.alias_bit() | 0x21) : 0x22);
    }
    {
        Bench b("fault count saturates");
        b.core(true, 0x1, 0x6);
        b.in.mem_grant = true;
        for (int t = 0; t < 65540; ++t) b.tick();
        b.core(false);
        CHECK(b, reg_read(b, kFaultCount), 65535);
        const int accept_cycle = b.cycle;
        CHECK(b, reg_read(b, kCycle), uint32_t(accept_cycle + 1));
    }
    {
        Bench b("longest wait");
        for (int wait : {3, 1}) {
            b.core(true, 0x5, 0x0);
            b.in.mem_grant = false;
            for (int t = 0; t < wait; ++t) b.tick();
            b.in.mem_grant = true;
            b.tick();
            b.core(false);
        }
        CHECK(b, reg_read(b, kMaxWait), 3);
    }
}

// ---------------------------------------------------------------------------------------
// Release 1.1.

// A core request that the memory does not grant; the caller ticks.
void stuck_core(Bench& b, uint32_t addr, uint8_t we, uint32_t wdata = 0) {
    b.core(true, addr, we, wdata);
    b.in.mem_grant = false;
}

// Register map of release 1.1: reset values, field widths, read-only and unmapped offsets.
void test_release11_registers() {
    KgParams p;
    p.addr_w = 20;
    p.ram_bytes_log2 = 10;
    p.timeout = 100;
    p.trace_depth = 8;
    Bench b("release 1.1 register map", p);
    CHECK(b, reg_read(b, kId), 0x4B470101u);
    CHECK(b, reg_read(b, kConfig2), 0x00050202u);
    CHECK(b, reg_read(b, kTimeoutLimit), 100);
    CHECK(b, reg_read(b, kFaultMask), 0x3E);  // WATCH clear at reset
    for (uint8_t off = kTraceCfg; off <= kCntBlocked; ++off) CHECK(b, reg_read(b, off), 0);
    reg_write(b, kConfig2, 0);
    CHECK(b, reg_read(b, kConfig2), 0x00050202u);
    // Field widths: RAM_WORDS_W = 8, so window bounds are 9 bits; ADDR_W 20; TIW 3.
    const struct {
        uint8_t offset;
        uint32_t read_back;
    } widths[] = {
        {kTraceCfg, 0x707}, {kWin0Base, 0x1FF}, {kWin0Limit, 0x1FF}, {kWin1Base, 0x1FF},
        {kWin1Limit, 0x1FF}, {kWatch0Ctrl, 0x1F}, {kWatch0Addr, 0xFFFFF}, {kWatch0Amask, 0xFFFFF},
        {kWatch0Data, 0xFFFFFFFFu}, {kWatch0Dmask, 0xFFFFFFFFu}, {kWatch1Ctrl, 0x1F},
        {kWatch1Addr, 0xFFFFF}, {kWatch1Amask, 0xFFFFF}, {kWatch1Data, 0xFFFFFFFFu},
        {kWatch1Dmask, 0xFFFFFFFFu}, {kWin1Ctrl, 0x1}, {kWin0Ctrl, 0x3},
    };
    for (const auto& w : widths) {
        reg_write(b, w.offset, w.offset == kWin1Ctrl ? 0xFFFFFFFDu : 0xFFFFFFFFu);
        CHECK(b, reg_read(b, w.offset), w.read_back);
    }
    // Window 0 is now locked: its registers ignore writes until reset.
    reg_write(b, kWin0Base, 0);
    reg_write(b, kWin0Ctrl, 0);
    CHECK(b, reg_read(b, kWin0Base), 0x1FF);
    CHECK(b, reg_read(b, kWin0Ctrl), 0x3);
    reg_write(b, kWin1Ctrl, 0);  // window 1 is not locked
    CHECK(b, reg_read(b, kWin1Ctrl), 0);
    // The counters and WATCH_STATUS: counters clear on any write; status is W1C.
    reg_write(b, kWatchStatus, 0xFFFFFFFFu);
    CHECK(b, reg_read(b, kWatchStatus), 0);
    for (uint32_t off : {0x26u, 0x40u, 0x7Fu}) {
        Response r = dbg_access(b, b.regs(off), 0x0, 0);
        CHECK(b, r.resp, kDecode);
        r = dbg_access(b, b.regs(off), 0xF, 0x1);
        CHECK(b, r.resp, kDecode);
    }
    b.reset();
    CHECK(b, reg_read(b, kWin0Ctrl), 0);
    CHECK(b, reg_read(b, kWin0Base), 0);
    CHECK(b, reg_read(b, kTraceCfg), 0);
    CHECK(b, reg_read(b, kWatch1Dmask), 0);
}

// Write-protect windows: bounds, empty and full-RAM windows, priority, both owners.
void test_windows() {
    Bench b("write-protect windows");
    reg_write(b, kWin0Base, 0x10);
    reg_write(b, kWin0Limit, 0x20);
    CHECK(b, core_granted(b, 0x10, 0xF), 0xF);  // not enabled yet
    reg_write(b, kWin0Ctrl, 1);
    CHECK(b, b.out().fault, 0);
    CHECK(b, core_granted(b, 0x0F, 0xF), 0xF);   // base - 1
    CHECK(b, core_granted(b, 0x20, 0x3), 0x3);   // limit
    CHECK(b, core_granted(b, 0x10, 0x0), 0x0);   // a read at base
    CHECK(b, b.out().fault, 0);
    CHECK(b, core_granted(b, 0x1F, 0x3), 0x0);   // limit - 1
    CHECK(b, b.out().fault_code, kProtected);
    CHECK(b, reg_read(b, kFaultInfo), kProtected | (0x3u << 4));
    CHECK(b, reg_read(b, kFaultAddr), 0x1F);
    CHECK(b, core_granted(b, 0x10, 0x1), 0x0);   // base
    CHECK(b, core_granted(b, b.alias_bit() | 0x10, 0xF), 0x0);  // ALIAS first
    CHECK(b, core_granted(b, 0x11, 0x6), 0x0);   // ILLEGAL_BE first
    CHECK(b, core_granted(b, b.window(2, 0x11), 0xF), 0xF);  // outside the RAM window
    CHECK(b, reg_read(b, kFaultStatus), 1u | (1u << kProtected) | (1u << kAlias) | (1u << kIllegalBe));
    CHECK(b, reg_read(b, kFaultCount), 4);
    // Bring-up write inside: refused with BLOCKED and a PROTECTED event; a read passes.
    Response r = dbg_access(b, 0x18, 0xF, 0x1234);
    CHECK(b, r.resp, kBlocked);
    CHECK(b, reg_read(b, kFaultCount), 5);
    r = dbg_access(b, 0x18, 0x0, 0);
    CHECK(b, r.resp, kOkay);
    r = dbg_access(b, 0x20, 0xF, 0x1);
    CHECK(b, r.resp, kOkay);
    // Window 1: empty (limit not above base), then the top word, then the whole RAM.
    reg_write(b, kWin1Base, 0x30);
    reg_write(b, kWin1Limit, 0x30);
    reg_write(b, kWin1Ctrl, 1);
    CHECK(b, core_granted(b, 0x30, 0xF), 0xF);
    reg_write(b, kWin1Limit, 0x2F);
    CHECK(b, core_granted(b, 0x30, 0xF), 0xF);
    reg_write(b, kWin1Base, 0x7FF);
    reg_write(b, kWin1Limit, 0xFFFFF800u);  // bits above RAM_WORDS_W ignored: 0x800
    CHECK(b, reg_read(b, kWin1Limit), 0x800);
    CHECK(b, core_granted(b, 0x7FF, 0xF), 0x0);
    CHECK(b, core_granted(b, 0x7FE, 0xF), 0xF);
    reg_write(b, kWin1Base, 0);
    for (uint32_t word : {0x0u, 0x400u, 0x7FFu}) CHECK(b, core_granted(b, word, 0x8), 0x0);
    r = dbg_access(b, 0x400, 0x1, 0);
    CHECK(b, r.resp, kBlocked);
    // Disabled again: everything writes; the disable took effect from the next cycle.
    reg_write(b, kWin1Ctrl, 0);
    reg_write(b, kWin0Ctrl, 0);
    CHECK(b, core_granted(b, 0x18, 0xF), 0xF);
    r = dbg_access(b, 0x18, 0xF, 0x1);
    CHECK(b, r.resp, kOkay);
    // A window with PROTECT_TOP: both protect, each on its own.
    KgParams p;
    p.protect_top = 8;
    Bench q("window with PROTECT_TOP", p);
    arm_protection(q);
    reg_write(q, kWin0Base, 0x100);
    reg_write(q, kWin0Limit, 0x101);
    reg_write(q, kWin0Ctrl, 1);
    CHECK(q, core_granted(q, 0x7, 0xF), 0x0);
    CHECK(q, core_granted(q, 0x8, 0xF), 0xF);
    CHECK(q, core_granted(q, 0x100, 0xF), 0x0);
    CHECK(q, core_granted(q, 0x101, 0xF), 0xF);
    CHECK(q, reg_read(q, kFaultCount), 2);
}

// Lock: the locking write is performed in full; later writes are ignored until reset.
void test_window_lock() {
    Bench b("window lock");
    reg_write(b, kWin1Base, 0x40);
    reg_write(b, kWin1Limit, 0x41);
    reg_write(b, kWin1Ctrl, 0x3);
    CHECK(b, reg_read(b, kWin1Ctrl), 0x3);
    CHECK(b, core_granted(b, 0x40, 0xF), 0x0);
    reg_write(b, kWin1Ctrl, 0x0);
    reg_write(b, kWin1Base, 0x0);
    reg_write(b, kWin1Limit, 0x0);
    CHECK(b, reg_read(b, kWin1Ctrl), 0x3);
    CHECK(b, reg_read(b, kWin1Base), 0x40);
    CHECK(b, reg_read(b, kWin1Limit), 0x41);
    CHECK(b, core_granted(b, 0x40, 0xF), 0x0);
    // Locking with the enable clear: a locked, disabled window.
    reg_write(b, kWin0Ctrl, 0x2);
    reg_write(b, kWin0Ctrl, 0x1);
    CHECK(b, reg_read(b, kWin0Ctrl), 0x2);
    b.reset();
    CHECK(b, reg_read(b, kWin1Ctrl), 0);
    CHECK(b, core_granted(b, 0x40, 0xF), 0xF);
    reg_write(b, kWin1Ctrl, 0x1);
    CHECK(b, reg_read(b, kWin1Ctrl), 0x1);
}

// A window change applies to requests first checked from the cycle after its register
// slot cycle; a paused core request keeps its first cycle's code.
void test_window_timing() {
    {
        Bench b("window enabled while a core write is paused");
        reg_write(b, kWin0Base, 0x40);
        reg_write(b, kWin0Limit, 0x48);
        stuck_core(b, 0x44, 0xF, 0xAB);
        CHECK(b, b.out().mem_we, 0xF);
        b.tick();
        reg_write(b, kWin0Ctrl, 1);  // the core stays paused throughout
        CHECK(b, b.out().core_pause, 1);
        CHECK(b, b.out().mem_we, 0xF);  // held code NONE stands
        b.in.mem_grant = true;
        CHECK(b, b.out().core_grant, 1);
        CHECK(b, b.out().mem_we, 0xF);
        b.tick();
        CHECK(b, b.out().mem_we, 0x0);  // the same write again: a new request, blocked
        CHECK(b, b.out().core_grant, 1);
        b.tick();
        b.core(false);
        CHECK(b, b.out().fault_code, kProtected);
        CHECK(b, reg_read(b, kFaultCount), 1);
    }
    {
        Bench b("window disabled while a blocked write is paused");
        reg_write(b, kWin0Base, 0x40);
        reg_write(b, kWin0Limit, 0x48);
        reg_write(b, kWin0Ctrl, 1);
        stuck_core(b, 0x44, 0xF, 0xAB);
        CHECK(b, b.out().mem_we, 0x0);
        b.tick();
        reg_write(b, kWin0Ctrl, 0);
        CHECK(b, b.out().mem_we, 0x0);
        b.in.mem_grant = true;
        CHECK(b, b.out().core_grant, 1);
        b.tick();
        b.core(false);
        CHECK(b, b.out().fault_code, kProtected);
        CHECK(b, reg_read(b, trace_offset(0, 2)) >> 4 & 0x7, kProtected);
    }
    {
        // Accept in cycle a, served in a+1, in force from a+2.
        Bench b("window write timing");
        reg_write(b, kWin0Base, 0x40);
        reg_write(b, kWin0Limit, 0x48);
        b.in.mem_grant = true;
        b.dbg(true, b.regs(kWin0Ctrl), 0xF, 1);
        CHECK(b, b.out().dbg_grant, 1);
        b.core(true, 0x41, 0xF);
        CHECK(b, b.out().mem_we, 0xF);  // cycle a
        b.tick();
        b.dbg(false);
        b.core(true, 0x42, 0xF);
        CHECK(b, b.out().mem_we, 0xF);  // cycle a+1, the slot cycle
        b.tick();
        b.core(true, 0x43, 0xF);
        CHECK(b, b.out().mem_we, 0x0);  // cycle a+2
        b.tick();
        b.core(false);
        // Bring-up: checked at accept; accepted in a+1 of a window write, it still writes.
        b.dbg(true, b.regs(kWin0Ctrl), 0xF, 0);
        b.tick();
        b.dbg(true, 0x44, 0xF, 0x5);
        CHECK(b, b.out().dbg_grant, 0);  // slot busy in a+1
        b.tick();
        CHECK(b, b.out().dbg_grant, 1);  // a+2: the window is off by now
        b.tick();
        b.dbg(false);
        CHECK(b, b.out().mem_we, 0xF);
        b.tick();
        b.tick();
        CHECK(b, b.out().dbg_rresp, kOkay);
        CHECK(b, b.out().dbg_rvalid, 1);
    }
}

// Watchpoints: each term of the hit table, both owners, masked and reported hits, two
// hits on one record, a hit with a check code.
void test_watchpoints() {
    Bench b("watchpoints");
    const uint32_t all = 0x3FFFFFFFu;
    reg_write(b, kWatch0Addr, 0x50);
    reg_write(b, kWatch0Amask, all);
    reg_write(b, kWatch0Ctrl, kWEn | kWWr | kWCore);
    core_granted(b, 0x50, 0xF);
    CHECK(b, b.out().fault, 0);  // masked at reset
    CHECK(b, reg_read(b, kWatchStatus), 1);
    CHECK(b, reg_read(b, kFaultStatus), 0);
    CHECK(b, reg_read(b, kTraceCtrl), 1u << 8);
    reg_write(b, kWatchStatus, 1);
    CHECK(b, reg_read(b, kWatchStatus), 0);
    core_granted(b, 0x50, 0x0);  // a read: kind
    core_granted(b, 0x51, 0xF);  // address
    Response r = dbg_access(b, 0x50, 0xF, 0);  // bring-up owner not enabled
    CHECK(b, r.resp, kOkay);
    CHECK(b, reg_read(b, kWatchStatus), 0);
    core_granted(b, 0x50, 0x6);  // blocked to a read, still a write: hit (and ILLEGAL_BE)
    CHECK(b, reg_read(b, kWatchStatus), 1);
    CHECK(b, reg_read(b, kFaultStatus), 1u | (1u << kIllegalBe));
    CHECK(b, reg_read(b, kFaultCount), 1);  // WATCH not reported
    reg_write(b, kFaultStatus, 0x7F);
    reg_write(b, kFaultCount, 0);
    reg_write(b, kWatchStatus, 3);
    reg_write(b, kTraceCtrl, 1);
    reg_write(b, kFaultMask, 0x7E);
    // Address mask: low four bits not compared.
    reg_write(b, kWatch0Amask, all & ~0xFu);
    core_granted(b, 0x60, 0xF);
    CHECK(b, b.out().fault, 0);
    const int hit_cycle = b.cycle;
    core_granted(b, 0x5F, 0xC, 0xCAFE0000u);
    // The hit is registered: no event at the record's edge, the WATCH event in the next
    // cycle, whose cycle counter the fault record holds.
    CHECK(b, b.out().fault, 0);
    CHECK(b, b.out().trace_frozen, 0);
    b.tick();
    CHECK(b, b.out().fault, 1);
    CHECK(b, b.out().fault_code, kWatch);
    CHECK(b, b.out().trace_frozen, 1);
    CHECK(b, reg_read(b, kFaultInfo), kWatch | (0xCu << 4));
    CHECK(b, reg_read(b, kFaultAddr), 0x5F);
    CHECK(b, reg_read(b, kFaultTime), uint32_t(hit_cycle + 1));
    CHECK(b, reg_read(b, kFaultStatus), 1u | (1u << kWatch));
    CHECK(b, reg_read(b, kTraceCtrl), (2u << 8) | 1u);
    CHECK(b, reg_read(b, trace_offset(1, 0)), entry_word0(0x5F, false, false));
    CHECK(b, reg_read(b, trace_offset(1, 1)), 0xCAFE0000u);
    CHECK(b, reg_read(b, trace_offset(1, 2)), entry_word2(0xC, kNone, 0, uint32_t(hit_cycle)));
    // AMASK zero matches every address; data value and mask; bring-up owner.
    auto clear_all = [&]() {
        reg_write(b, kFaultStatus, 0x7F);
        reg_write(b, kFaultCount, 0);
        reg_write(b, kWatchStatus, 3);
        reg_write(b, kTraceCtrl, 1);
    };
    clear_all();
    reg_write(b, kWatch0Amask, 0);
    reg_write(b, kWatch0Data, 0x00001234u);
    reg_write(b, kWatch0Dmask, 0x0000FFFFu);
    reg_write(b, kWatch0Ctrl, kWEn | kWRd | kWWr | kWDbg);
    core_granted(b, 0x70, 0xF, 0x00001234u);  // core not enabled
    r = dbg_access(b, 0x71, 0x0, 0);           // a read never matches a data compare
    r = dbg_access(b, 0x72, 0xF, 0x00001235u);  // data differs
    CHECK(b, b.out().fault, 0);
    r = dbg_access(b, 0x73, 0xF, 0xFFFF1234u);
    CHECK(b, r.resp, kOkay);
    CHECK(b, b.out().fault_code, kWatch);
    CHECK(b, reg_read(b, kFaultInfo), kWatch | (1u << 3) | (0xFu << 4));
    CHECK(b, reg_read(b, kFaultAddr), 0x73);
    // Two watchpoints on one record: one event; the status shows both.
    clear_all();
    reg_write(b, kWatch0Dmask, 0);
    reg_write(b, kWatch0Ctrl, kWEn | kWRd | kWCore);
    reg_write(b, kWatch1Addr, 0x80);
    reg_write(b, kWatch1Amask, all);
    reg_write(b, kWatch1Ctrl, kWEn | kWRd | kWCore);
    core_granted(b, 0x80, 0x0);
    CHECK(b, reg_read(b, kWatchStatus), 3);
    CHECK(b, reg_read(b, kFaultCount), 1);
    core_granted(b, 0x81, 0x0);
    CHECK(b, reg_read(b, kWatchStatus), 3);
    CHECK(b, reg_read(b, kFaultCount), 2);  // frozen trace, the logger still counts
    // A hit on a record with a check code: two events, the check code first.
    clear_all();
    reg_write(b, kWatch1Ctrl, 0);
    core_granted(b, b.alias_bit() | 0x5, 0x0);
    CHECK(b, b.out().fault_code, kAlias);
    CHECK(b, reg_read(b, kFaultInfo), kAlias);
    CHECK(b, reg_read(b, kFaultStatus), 1u | (1u << kAlias) | (1u << kWatch));
    CHECK(b, reg_read(b, kFaultCount), 2);
    CHECK(b, reg_read(b, kWatchStatus), 1);
    // With the check code masked, the WATCH event is the first fault.
    clear_all();
    reg_write(b, kFaultMask, 0x7E & ~(1u << kAlias));
    core_granted(b, b.alias_bit() | 0x6, 0x0);
    CHECK(b, b.out().fault, 0);
    b.tick();
    CHECK(b, b.out().fault_code, kWatch);
    CHECK(b, reg_read(b, kFaultCount), 1);
    // An aborted record is watched too.
    KgParams p;
    p.timeout = 4;
    Bench t("watchpoint on an aborted record", p);
    reg_write(t, kFaultMask, 0x7E & ~(1u << kTimeout));
    reg_write(t, kWatch0Ctrl, kWEn | kWRd | kWCore);
    stuck_core(t, 0x90, 0x0);
    for (int i = 0; i < 4; ++i) t.tick();
    CHECK(t, t.out().core_grant, 1);
    CHECK(t, t.out().mem_req, 0);
    t.tick();
    t.core(false);
    CHECK(t, t.out().fault, 0);
    t.tick();
    CHECK(t, t.out().fault_code, kWatch);
    CHECK(t, reg_read(t, trace_offset(0, 0)), entry_word0(0x90, true, false));
}

// Two granted core records in consecutive cycles.
void core_pair(Bench& b, uint32_t addr0, uint8_t we0, uint32_t addr1, uint8_t we1) {
    b.in.mem_grant = true;
    b.core(true, addr0, we0, 0x1000 + addr0);
    CHECK(b, b.out().core_grant, 1);
    b.tick();
    b.core(true, addr1, we1, 0x1000 + addr1);
    CHECK(b, b.out().core_grant, 1);
    b.tick();
    b.core(false);
}

// Watchpoint 0 on core writes of one word, WATCH reported, the trace re-armed.
void watch_setup(Bench& b, uint32_t word, uint32_t trace_cfg = 0) {
    reg_write(b, kWatch0Addr, word);
    reg_write(b, kWatch0Amask, 0x3FFFFFFFu);
    reg_write(b, kWatch0Ctrl, kWEn | kWWr | kWCore);
    reg_write(b, kFaultMask, 0x7E);
    reg_write(b, kTraceCfg, trace_cfg);
    reg_write(b, kTraceCtrl, 1);
}

// Cycles 0..3: a register write accepted in cycle 1 (its slot cycle is 2, in force from
// cycle 3) and one granted core record in cycle rec_cycle. Returns with the response taken.
void write_around_record(Bench& b, uint8_t offset, uint32_t value, int rec_cycle, uint32_t addr,
                         uint8_t we) {
    b.in.mem_grant = true;
    for (int i = 0; i < 4; ++i) {
        b.dbg(i == 1, b.regs(offset), 0xF, value);
        if (i == 1) CHECK(b, b.out().dbg_grant, 1);
        b.core(i == rec_cycle, addr, we, 0x5A5A0000u);
        if (i == rec_cycle) CHECK(b, b.out().core_grant, 1);
        b.tick();
    }
    b.dbg(false);
    b.core(false);
    for (int i = 0; i < 3; ++i) b.tick();
}

// Watch timing of the specification (Watchpoints, Fault logger, Trace): the hit is
// registered and its WATCH event is valid in the cycle after its record.
void test_watch_timing() {
    KgParams p;
    p.trace_depth = 8;
    {
        Bench b("watch hit, record in the next cycle", p);
        watch_setup(b, 0x40);
        core_granted(b, 0x3F, 0x0);
        const int hit_cycle = b.cycle;
        core_pair(b, 0x40, 0xF, 0x41, 0x0);
        CHECK(b, b.out().fault, 1);
        CHECK(b, b.out().fault_code, kWatch);
        CHECK(b, b.out().trace_frozen, 1);
        core_granted(b, 0x42, 0x0);  // frozen: not stored
        // N = 0: the hit record, then the record completed in the event's cycle.
        CHECK(b, reg_read(b, kTraceCtrl), (3u << 8) | 1u);
        CHECK(b, reg_read(b, trace_offset(0, 0)), entry_word0(0x3F, false, false));
        CHECK(b, reg_read(b, trace_offset(1, 0)), entry_word0(0x40, false, false));
        CHECK(b, reg_read(b, trace_offset(1, 2)), entry_word2(0xF, kNone, 0, uint32_t(hit_cycle)));
        CHECK(b, reg_read(b, trace_offset(2, 0)), entry_word0(0x41, false, false));
        CHECK(b, reg_read(b, kFaultAddr), 0x40);
        CHECK(b, reg_read(b, kFaultInfo), kWatch | (0xFu << 4));
        CHECK(b, reg_read(b, kFaultTime), uint32_t(hit_cycle + 1));
        CHECK(b, reg_read(b, kFaultCount), 1);
        CHECK(b, reg_read(b, kWatchStatus), 1);
    }
    {
        // fev_w of the earlier record before fev_a of the record of the same cycle.
        Bench b("watch hit, check code in the next cycle", p);
        watch_setup(b, 0x40);
        core_pair(b, 0x40, 0xF, 0x41, 0x6);
        CHECK(b, b.out().fault_code, kWatch);
        CHECK(b, b.out().trace_frozen, 1);
        CHECK(b, reg_read(b, kFaultAddr), 0x40);
        CHECK(b, reg_read(b, kFaultCount), 2);
        CHECK(b, reg_read(b, kFaultStatus), 1u | (1u << kIllegalBe) | (1u << kWatch));
        CHECK(b, reg_read(b, kTraceCtrl), (2u << 8) | 1u);
        CHECK(b, reg_read(b, trace_offset(1, 0)), entry_word0(0x41, false, false));
        CHECK(b, (reg_read(b, trace_offset(1, 2)) >> 4) & 0x7, kIllegalBe);
    }
    {
        // One record with a check code and a hit: fev_a in its cycle, fev_w in the next.
        Bench b("check code and hit on one record", p);
        watch_setup(b, 0x40);
        b.in.mem_grant = true;
        b.core(true, 0x40, 0x6, 0x77);
        b.tick();
        b.core(true, 0x41, 0x0);
        CHECK(b, b.out().fault_code, kIllegalBe);
        CHECK(b, b.out().trace_frozen, 1);
        b.tick();
        b.core(false);
        CHECK(b, reg_read(b, kFaultCount), 2);
        CHECK(b, reg_read(b, kFaultStatus), 1u | (1u << kIllegalBe) | (1u << kWatch));
        CHECK(b, reg_read(b, kFaultAddr), 0x40);
        CHECK(b, reg_read(b, kTraceCtrl), (1u << 8) | 1u);
        CHECK(b, reg_read(b, trace_offset(0, 0)), entry_word0(0x40, false, false));
    }
    {
        // The filter drops the hit record; the trigger of the next cycle starts the
        // post-trigger phase, and N counts the records stored after that edge.
        Bench b("watch trigger, filtered hit record, N=1", p);
        watch_setup(b, 0x40, 3u | 4u | (1u << 8));
        core_pair(b, 0x40, 0xF, 0x41, 0x0);
        CHECK(b, b.out().trace_frozen, 0);
        CHECK(b, reg_read(b, kTraceCtrl), 2u);
        Response r = dbg_access(b, 0x50, 0x0, 0);
        CHECK(b, r.resp, kOkay);
        CHECK(b, b.out().trace_frozen, 1);
        CHECK(b, reg_read(b, kTraceCtrl), (1u << 8) | 1u);
        CHECK(b, reg_read(b, trace_offset(0, 0)), entry_word0(0x50, false, true));
    }
    {
        Bench b("watch trigger, N=2", p);
        watch_setup(b, 0x40, 2u << 8);
        core_pair(b, 0x40, 0xF, 0x41, 0x0);
        CHECK(b, reg_read(b, kTraceCtrl), (2u << 8) | 2u);
        core_pair(b, 0x42, 0x0, 0x43, 0x0);
        CHECK(b, b.out().trace_frozen, 1);
        core_granted(b, 0x44, 0x0);
        CHECK(b, reg_read(b, kTraceCtrl), (4u << 8) | 1u);
        for (int i = 0; i < 4; ++i)
            CHECK(b, reg_read(b, trace_offset(i, 0)), entry_word0(0x40 + uint32_t(i), false, false));
    }
    {
        // WATCH_STATUS sets at the edge ending the cycle after the record; a clear at that
        // edge and the hit together leave the bit set.
        Bench b("watch status and a clear", p);
        watch_setup(b, 0x40);
        reg_write(b, kFaultMask, 0x3E);
        const uint32_t want[3] = {0, 1, 1};
        for (int r = 0; r < 3; ++r) {
            write_around_record(b, kWatchStatus, 1, r, 0x40, 0xF);
            CHECK(b, reg_read(b, kWatchStatus), want[r]);
            reg_write(b, kWatchStatus, 3);
        }
    }
    {
        // FAULT_MASK as it stands in the event's cycle decides the report.
        Bench b("watch report and a mask write", p);
        watch_setup(b, 0x40);
        reg_write(b, kFaultMask, 0x3E);
        for (int r = 1; r < 3; ++r) {
            write_around_record(b, kFaultMask, 0x7E, r, 0x40, 0xF);
            CHECK(b, b.out().fault, r == 2);
            CHECK(b, reg_read(b, kFaultCount), r == 2 ? 1 : 0);
            reg_write(b, kFaultMask, 0x3E);
            reg_write(b, kFaultStatus, 0x7F);
            reg_write(b, kFaultCount, 0);
            reg_write(b, kTraceCtrl, 1);
        }
        // A mask write clearing WATCH in the record's slot cycle: not reported.
        reg_write(b, kFaultMask, 0x7E);
        write_around_record(b, kFaultMask, 0x3E, 2, 0x40, 0xF);
        CHECK(b, b.out().fault, 0);
        CHECK(b, reg_read(b, kWatchStatus), 1);
    }
    {
        // The watch registers as they stand in the record's cycle decide the compare.
        Bench b("watch compare and a watch register write", p);
        watch_setup(b, 0x40);
        reg_write(b, kWatch0Ctrl, 0);
        write_around_record(b, kWatch0Ctrl, kWEn | kWWr | kWCore, 2, 0x40, 0xF);
        CHECK(b, b.out().fault, 0);
        CHECK(b, reg_read(b, kWatchStatus), 0);
        write_around_record(b, kWatch0Ctrl, 0, 2, 0x40, 0xF);
        CHECK(b, b.out().fault_code, kWatch);
        CHECK(b, reg_read(b, kWatchStatus), 1);
    }
    {
        // fev_w of the previous cycle's record before the fev_b of a refused request.
        Bench b("watch hit and a refused request in one cycle", p);
        watch_setup(b, 0x40);
        b.in.mem_grant = true;
        b.dbg(true, 0x60, 0x6, 0);  // illegal enables: refused, fev_b in the next cycle
        CHECK(b, b.out().dbg_grant, 1);
        b.core(true, 0x40, 0xF, 0x99);
        CHECK(b, b.out().core_grant, 1);
        b.tick();
        b.dbg(false);
        b.core(false);
        b.tick();
        CHECK(b, b.out().fault_code, kWatch);
        for (int i = 0; i < 3; ++i) b.tick();
        CHECK(b, reg_read(b, kFaultAddr), 0x40);
        CHECK(b, reg_read(b, kFaultCount), 2);
        CHECK(b, reg_read(b, kFaultStatus), 1u | (1u << kIllegalBe) | (1u << kWatch));
    }
    {
        // A re-arm at the event's edge wins over the trigger; the logger still records it.
        Bench b("watch trigger and a re-arm", p);
        watch_setup(b, 0x40);
        write_around_record(b, kTraceCtrl, 1, 1, 0x40, 0xF);
        CHECK(b, b.out().fault_code, kWatch);
        CHECK(b, b.out().trace_frozen, 0);
        CHECK(b, reg_read(b, kTraceCtrl), 0u);
    }
    {
        // A reset clears a pending hit: nothing sets WATCH_STATUS after it.
        Bench b("reset with a pending watch hit", p);
        watch_setup(b, 0x40);
        core_granted(b, 0x40, 0xF);
        b.reset();
        b.tick();
        b.tick();
        CHECK(b, reg_read(b, kWatchStatus), 0);
        CHECK(b, b.out().fault, 0);
    }
}

// Trace capture filter, trigger and post-trigger count.
void test_trace_filter() {
    KgParams p;
    p.trace_depth = 8;
    Bench b("trace filter", p);
    auto count = [&]() { return (reg_read(b, kTraceCtrl) >> 8) & 0xFF; };
    // Mode 1: writes only.
    reg_write(b, kTraceCfg, 1);
    core_granted(b, 0x10, 0x0);
    core_granted(b, 0x11, 0xF);
    core_granted(b, 0x12, 0x0);
    CHECK(b, count(), 1);
    CHECK(b, reg_read(b, trace_offset(0, 0)), entry_word0(0x11, false, false));
    // Mode 2: records with a code (mask not consulted); a watch hit does not pass.
    reg_write(b, kTraceCtrl, 1);
    reg_write(b, kFaultMask, 0x3E & ~(1u << kIllegalBe));
    reg_write(b, kTraceCfg, 2);
    reg_write(b, kWatch0Addr, 0x22);
    reg_write(b, kWatch0Amask, 0x3FFFFFFF);
    reg_write(b, kWatch0Ctrl, kWEn | kWRd | kWWr | kWCore);
    core_granted(b, 0x20, 0xF);
    core_granted(b, 0x21, 0x6);  // ILLEGAL_BE, masked: stored, no trigger
    core_granted(b, 0x22, 0x0);  // watch hit, WATCH masked: dropped
    core_granted(b, 0x23, 0x0);
    CHECK(b, count(), 1);
    CHECK(b, b.out().trace_frozen, 0);
    CHECK(b, reg_read(b, trace_offset(0, 0)), entry_word0(0x21, false, false));
    CHECK(b, reg_read(b, trace_offset(1, 0)), 0);
    // Reported, the hit is a trigger of the next cycle, and its record is still dropped.
    reg_write(b, kFaultMask, 0x7E);
    core_granted(b, 0x22, 0x0);
    CHECK(b, b.out().trace_frozen, 0);
    b.tick();
    CHECK(b, b.out().trace_frozen, 1);
    CHECK(b, b.out().fault_code, kWatch);
    CHECK(b, count(), 1);
    reg_write(b, kFaultStatus, 0x7F);
    reg_write(b, kFaultMask, 0x3E & ~(1u << kIllegalBe));
    // Mode 3: owner. Bring-up records only.
    reg_write(b, kTraceCtrl, 1);
    reg_write(b, kWatch0Ctrl, 0);
    reg_write(b, kTraceCfg, 3 | 4);
    core_granted(b, 0x30, 0xF);
    Response r = dbg_access(b, 0x31, 0x0, 0);
    CHECK(b, r.resp, kOkay);
    CHECK(b, count(), 1);
    CHECK(b, reg_read(b, trace_offset(0, 0)), entry_word0(0x31, false, true));
    reg_write(b, kTraceCfg, 3);  // core records only
    core_granted(b, 0x32, 0x0);
    r = dbg_access(b, 0x33, 0x0, 0);
    CHECK(b, count(), 2);
    CHECK(b, reg_read(b, trace_offset(1, 0)), entry_word0(0x32, false, false));
    // A trigger the filter would drop is stored: a core read of an aliased address
    // with the bring-up-only filter.
    reg_write(b, kTraceCfg, 3 | 4);
    core_granted(b, b.alias_bit() | 0x34, 0x0);
    CHECK(b, b.out().trace_frozen, 1);
    CHECK(b, count(), 3);
    CHECK(b, reg_read(b, trace_offset(2, 0)), entry_word0(b.alias_bit() | 0x34, false, false));
    // Mode 0 after a re-arm: everything again.
    reg_write(b, kTraceCfg, 0);
    reg_write(b, kTraceCtrl, 1);
    core_granted(b, 0x35, 0x0);
    CHECK(b, count(), 1);
    // A filter write governs from the cycle after its slot cycle: a read completing in the
    // slot cycle is stored under mode 0, one a cycle later is dropped under mode 1.
    b.in.mem_grant = true;
    b.dbg(true, b.regs(kTraceCfg), 0xF, 1);
    b.tick();
    b.dbg(false);
    b.core(true, 0x36, 0x0);
    b.tick();
    b.core(true, 0x37, 0x0);
    b.tick();
    b.core(false);
    CHECK(b, count(), 2);
    CHECK(b, reg_read(b, trace_offset(1, 0)), entry_word0(0x36, false, false));
}

void test_post_trigger(int post) {
    KgParams p;
    p.trace_depth = 8;
    Bench b("post-trigger N=" + std::to_string(post), p);
    reg_write(b, kTraceCfg, uint32_t(post) << 8);
    CHECK(b, reg_read(b, kTraceCfg), uint32_t(post) << 8);
    for (uint32_t i = 0; i < 3; ++i) core_granted(b, 0x100 + i, 0x0);
    core_granted(b, 0x1F0, 0x6);  // the trigger
    CHECK(b, b.out().trace_frozen, post == 0);
    CHECK(b, reg_read(b, kTraceCtrl), (4u << 8) | (post == 0 ? 1u : 2u));
    // A write of TRACE_CFG now does not change the phase in progress.
    reg_write(b, kTraceCfg, 0);
    for (int i = 0; i < post; ++i) {
        CHECK(b, b.out().trace_frozen, 0);
        // A second fault in the post-trigger phase is stored and logged, not a trigger.
        core_granted(b, 0x200 + uint32_t(i), i == 0 ? 0x5 : 0x0);
    }
    CHECK(b, b.out().trace_frozen, 1);
    core_granted(b, 0x300, 0x0);  // frozen: not stored
    const uint32_t stored = std::min(4u + uint32_t(post), 8u);
    CHECK(b, reg_read(b, kTraceCtrl), (stored << 8) | 1u);
    // The trigger entry sits N entries before the newest.
    CHECK(b, reg_read(b, trace_offset(int(stored) - 1 - post, 0)), entry_word0(0x1F0, false, false));
    if (post > 0) CHECK(b, reg_read(b, trace_offset(int(stored) - 1, 0)), entry_word0(0x200 + uint32_t(post) - 1, false, false));
    CHECK(b, reg_read(b, kFaultInfo), kIllegalBe | (0x6u << 4));
    CHECK(b, reg_read(b, kFaultAddr), 0x1F0);
    CHECK(b, reg_read(b, kFaultCount), post > 0 ? 2 : 1);
}

void test_post_trigger_control() {
    KgParams p;
    p.trace_depth = 8;
    {
        Bench b("freeze now in the post-trigger phase", p);
        reg_write(b, kTraceCfg, 5u << 8);
        core_granted(b, 0x10, 0x6);
        core_granted(b, 0x11, 0x0);
        CHECK(b, reg_read(b, kTraceCtrl), (2u << 8) | 2u);
        reg_write(b, kTraceCtrl, 2);
        CHECK(b, b.out().trace_frozen, 1);
        core_granted(b, 0x12, 0x0);
        CHECK(b, reg_read(b, kTraceCtrl), (2u << 8) | 1u);
    }
    {
        Bench b("re-arm in the post-trigger phase", p);
        reg_write(b, kTraceCfg, 5u << 8);
        core_granted(b, 0x10, 0x6);
        reg_write(b, kTraceCtrl, 1);
        CHECK(b, reg_read(b, kTraceCtrl), 0u);
        core_granted(b, 0x11, 0x0);
        CHECK(b, reg_read(b, kTraceCtrl), 1u << 8);
        // Armed again: a new trigger starts a new phase (the fault record still holds the first).
        core_granted(b, 0x12, 0x5);
        CHECK(b, reg_read(b, kTraceCtrl), (2u << 8) | 2u);
        CHECK(b, reg_read(b, kFaultAddr), 0x10);
    }
    {
        // A refused bring-up request triggers; N counts the records after it.
        Bench b("post-trigger after a refused request", p);
        reg_write(b, kTraceCfg, 1u << 8);
        Response r = dbg_access(b, 0x20, 0x6, 0);
        CHECK(b, r.resp, kBlocked);
        CHECK(b, reg_read(b, kTraceCtrl), 2u);
        core_granted(b, 0x21, 0x0);
        CHECK(b, reg_read(b, kTraceCtrl), (1u << 8) | 1u);
    }
    {
        // TRACE_DEPTH-1 with the full depth: the trigger ends up as the oldest entry.
        Bench b("post-trigger N=TRACE_DEPTH-1, 32 entries");
        reg_write(b, kTraceCfg, 31u << 8);
        for (uint32_t i = 0; i < 40; ++i) core_granted(b, 0x400 + i, 0x0);
        core_granted(b, 0x7F0, 0x6);
        for (uint32_t i = 0; i < 31; ++i) core_granted(b, 0x500 + i, 0x0);
        CHECK(b, b.out().trace_frozen, 1);
        CHECK(b, reg_read(b, kTraceCtrl), (32u << 8) | 1u);
        CHECK(b, reg_read(b, trace_offset(0, 0)), entry_word0(0x7F0, false, false));
        CHECK(b, reg_read(b, trace_offset(31, 0)), entry_word0(0x500 + 30, false, false));
    }
}

// Run-time timeout limit: aborts at the programmed count, illegal writes, changes while
// a request waits. Returns the cycle count of the abort (pause cycles before it).
int abort_after(Bench& b, uint32_t addr, int limit_cycles = 600) {
    stuck_core(b, addr, 0x0);
    for (int t = 0; t < limit_cycles; ++t) {
        const KgOutputs o = b.out();
        if (o.core_grant) {
            CHECK(b, o.mem_req, 0);
            b.tick();
            b.core(false);
            return t;
        }
        b.tick();
    }
    b.core(false);
    return -1;
}

void test_timeout_limit() {
    KgParams p;
    p.timeout = 20;
    Bench b("timeout limit", p);
    CHECK(b, abort_after(b, 0x10), 20);
    for (uint32_t limit : {5u, 2u, 19u, 20u, 3u}) {
        reg_write(b, kTimeoutLimit, limit);
        CHECK(b, reg_read(b, kTimeoutLimit), limit);
        CHECK(b, abort_after(b, 0x10), int(limit));
    }
    CHECK(b, reg_read(b, kMaxWait), 20);
    for (uint32_t bad : {0u, 1u, 21u, 511u, 0x10000003u, 0xFFFFFFFFu}) {
        reg_write(b, kTimeoutLimit, bad);
        CHECK(b, reg_read(b, kTimeoutLimit), 3);
    }
    CHECK(b, abort_after(b, 0x10), 3);
    // Changes while a request waits: write accepted in count cycle a, in force from a+2.
    struct Change {
        uint32_t before, after;
        int accept_at;
        int abort_at;
    };
    const Change changes[] = {
        {20, 6, 8, 10},   // lowered below the count: the first cycle of the new limit
        {20, 8, 2, 8},    // lowered above the count
        {6, 15, 2, 15},   // raised
        {6, 6, 2, 6},     // rewritten unchanged
        {20, 10, 8, 10},  // lowered to the count reached in the first cycle of the new limit
    };
    for (const Change& change : changes) {
        reg_write(b, kTimeoutLimit, change.before);
        stuck_core(b, 0x20, 0xF, 0x1);
        int aborted = -1;
        for (int t = 0; t < 40 && aborted < 0; ++t) {
            b.dbg(t == change.accept_at, b.regs(kTimeoutLimit), 0xF, change.after);
            if (t == change.accept_at) CHECK(b, b.out().dbg_grant, 1);
            if (b.out().core_grant) {
                CHECK(b, b.out().mem_req, 0);
                aborted = t;
            }
            b.tick();
        }
        b.core(false);
        b.dbg(false);
        b.tick();
        b.tick();
        CHECK(b, aborted, change.abort_at);
        CHECK(b, reg_read(b, kTimeoutLimit), change.after);
    }
    // A bring-up access aborts at the limit too.
    reg_write(b, kTimeoutLimit, 4);
    b.in.mem_grant = false;
    Response r = dbg_access(b, 0x30, 0x0, 0);
    CHECK(b, r.resp, kRespTimeout);
    CHECK(b, r.latency, 1 + 4 + 2);
    b.reset();
    CHECK(b, reg_read(b, kTimeoutLimit), 20);
}

// Event counters, each against its rule; clear with an event in the same cycle.
void test_counters() {
    KgParams p;
    p.timeout = 6;
    Bench b("event counters", p);
    auto counts = [&]() {
        std::vector<uint32_t> v;
        for (uint8_t off = kCntCoreGrant; off <= kCntBlocked; ++off) v.push_back(reg_read(b, off));
        return v;
    };
    core_granted(b, 0x10, 0xF);                 // grant
    core_granted(b, 0x11, 0x6);                 // grant, blocked (ILLEGAL_BE write)
    core_granted(b, b.alias_bit() | 1, 0x0);    // grant, ALIAS read: not blocked
    core_granted(b, b.alias_bit() | 2, 0x3);    // grant, blocked (ALIAS write)
    // Three pause cycles, then the grant.
    b.in.mem_grant = false;
    b.core(true, 0x12, 0x0);
    for (int t = 0; t < 3; ++t) b.tick();
    b.in.mem_grant = true;
    b.tick();
    b.core(false);
    // An abort: 6 pause cycles, then the abort cycle (not a pause cycle).
    CHECK(b, abort_after(b, 0x13), 6);
    // A paused write changed to other data: the changed write is blocked (PROTOCOL).
    b.core(true, 0x14, 0xF, 1);
    b.tick();
    b.core(true, 0x14, 0xF, 2);
    b.in.mem_grant = true;
    b.tick();
    b.core(false);
    // A bring-up RAM access and a refused one (not counted).
    b.in.mem_grant = true;
    dbg_access(b, 0x15, 0xF, 0);
    dbg_access(b, 0x15, 0x6, 0);
    std::vector<uint32_t> v = counts();
    CHECK(b, v[0], 6);
    CHECK(b, v[1], 3 + 6 + 1);
    CHECK(b, v[2], 1);
    CHECK(b, v[3], 1);
    CHECK(b, v[4], 3);
    // Clear with an event in the same cycle: the core granted in every cycle.
    b.core(true, 0x20, 0x0);
    b.dbg(true, b.regs(kCntCoreGrant), 0xF, 0);
    b.tick();             // accept
    b.dbg(false);
    b.tick();             // slot cycle: clear, then this cycle's grant
    b.core(false);
    b.tick();
    CHECK(b, reg_read(b, kCntCoreGrant), 1);
    // Clear alone.
    reg_write(b, kCntCorePause, 0);
    CHECK(b, reg_read(b, kCntCorePause), 0);
    // A pause in the slot cycle of the clear.
    b.in.mem_grant = false;
    b.dbg(true, b.regs(kCntCorePause), 0xF, 0);
    b.tick();
    b.dbg(false);
    b.core(true, 0x21, 0x0);
    b.tick();             // slot cycle, paused
    b.in.mem_grant = true;
    b.tick();
    b.core(false);
    CHECK(b, reg_read(b, kCntCorePause), 1);
    b.reset();
    v = counts();
    for (uint32_t value : v) CHECK(b, value, 0);
}

}  // namespace

int main() {
    test_reset_and_idle();
    test_granted_access();
    test_paused_access();
    {
        KgParams p;
        p.protect_top = 16;
        test_check_codes(p, "default widths");
        KgParams small;
        small.addr_w = 12;
        small.ram_bytes_log2 = 6;
        small.protect_top = 3;
        test_check_codes(small, "ADDR_W 12");
    }
    test_hold_rule();
    // Word, halfwords, bytes and an illegal pattern; break before or with the grant.
    for (uint8_t we : {0xF, 0x3, 0xC, 0x1, 0x2, 0x4, 0x8, 0x6}) test_data_hold_break(we, 1, 3);
    test_data_hold_break(0xF, 2, 2);
    test_data_hold_break(0x3, 1, 1);
    test_data_hold_rule();
    for (bool write : {false, true}) {
        test_core_data_change_in_abort_cycle(write, 6);
        test_core_data_change_in_abort_cycle(write, 5);
    }
    test_protection_arming();
    for (int timeout : {8, 256}) {
        for (int offset : {-1, 0, 1, 1000}) test_core_abort(timeout, timeout + offset, false);
        test_core_abort(timeout, timeout + 1000, true);
    }
    test_core_drop_in_abort_cycle();
    for (bool write : {false, true}) {
        test_core_hold_break_in_abort_cycle(write, 6);
        test_core_hold_break_in_abort_cycle(write, 3);
    }
    test_abort_keeps_check_code();
    for (int offset : {-1, 0, 1}) test_dbg_abort(offset);
    test_cycle_steal();
    test_same_word_writes();
    test_decision_table();
    test_register_window();
    test_mask_write_timing();
    test_trace();
    test_fault_logger();
    test_release11_registers();
    test_windows();
    test_window_lock();
    test_window_timing();
    test_watchpoints();
    test_trace_filter();
    test_watch_timing();
    for (int post : {0, 1, 7}) test_post_trigger(post);
    test_post_trigger_control();
    test_timeout_limit();
    test_counters();
    std::printf("kite_guard model self-test: %d checks, %d failed\n", g_checks, g_failures);
    return g_failures == 0 ? 0 : 1;
}
