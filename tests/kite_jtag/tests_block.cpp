// Block tests of kite_jtag with the bring-up port model: TAP and register tests through
// the pins, single accesses with every response code, the 2,048-word STREAM load and
// read-back with its throughput figure, overrun, resets of either side in mid-access,
// the core-reset request with its latency and reset rules, the system status and busy.
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "bench.h"
#include "dut.h"
#include "registry.h"

namespace jtag {

namespace {

constexpr uint32_t kWordMask30 = 0x3FFFFFFFu;
constexpr double kTckNominalHz = 12.5e6;
constexpr double kStreamWordsPerSecondTarget = 284090.0;   // 12.5 MHz / 44
constexpr int kLoadWords = 2048;

uint32_t win_addr(uint32_t window, uint32_t offset) { return (window << 27) | (offset & 0x7FFFFFF); }

// Parameters of the build under test; the make fragment passes the same values to
// Verilator (-G) and to the harness.
#ifndef JTAG_HARNESS_ADDR_W
#define JTAG_HARNESS_ADDR_W 30
#endif
#ifndef JTAG_HARNESS_IDCODE
#define JTAG_HARNESS_IDCODE 0x44B4A001u
#endif
#ifndef JTAG_HARNESS_SYS_STATUS_W
#define JTAG_HARNESS_SYS_STATUS_W 4
#endif
Params harness_params() {
    Params params;
    params.addr_w = JTAG_HARNESS_ADDR_W;
    params.idcode = JTAG_HARNESS_IDCODE;
    params.sys_status_w = JTAG_HARNESS_SYS_STATUS_W;
    return params;
}
uint32_t addr_mask() { return JTAG_HARNESS_ADDR_W >= 32 ? ~0u : ((1u << JTAG_HARNESS_ADDR_W) - 1u); }

struct World {
    Params params;
    PortModel port;
    std::unique_ptr<Dut> dut;
    Bench bench;
    std::function<void()> hook;

    World(const std::string& name, uint64_t seed, const Clocking& clocking, const Params& given = harness_params())
        : params(given), port(seed * 31 + 7 + g_run_options.seed, given.addr_w),
          dut(make_block_dut(&port, given, seed)), bench(name, clocking, dut.get(), given) {
        // Every block test drives sys_status: a bit changes every 150 clk cycles on average.
        bench.status_period = 150;
        bench.status_seed = seed;
        bench.on_clk = [this]() {
            if (!port.error.empty()) bench.fail(port.error);
            if (hook) hook();
        };
    }
    // Both sides of the block reset, and the port with them (the system's reset):
    // what the random initial state put on the master port before is forgotten.
    bool start() {
        if (!bench.start()) return false;
        port.reset();
        return true;
    }
    Host& host() { return bench.host; }
    // Run-Test/Idle cycles after which an access with port latency `latency` (cycles
    // from its first m_dbg_req cycle to rvalid) has surely been taken by the tck side.
    int settle(uint32_t latency) const {
        const double clk = double(bench.clocking.clk_period);
        const double tck = double(bench.clocking.tck_period);
        return int(std::ceil(((latency + 6) * clk + 4.5 * tck) / tck)) + 1;
    }
    int access(uint32_t op, uint32_t we, uint32_t addr, uint32_t wdata, int idle = 0) {
        const int scan = host().dr_scan(access_value(op, we, addr, wdata), kLenAccess);
        host().idle(idle);
        return scan;
    }
    int stream(uint32_t wdata, int idle) {
        const int scan = host().dr_scan(stream_value(wdata), kLenStream);
        host().idle(idle);
        return scan;
    }
    int status(uint32_t write_bits = 0) { return host().dr_scan(write_bits, kLenStatus); }
    Captured acc(int scan) { return decode_access(host().result(scan)); }
    Captured str(int scan) { return decode_stream(host().result(scan)); }
    StatusBits stat(int scan) { return decode_status(uint32_t(host().result(scan))); }
    bool run() { return bench.run_host(); }
};

bool expect(Bench& bench, bool condition, const std::string& what) {
    return condition || bench.fail(what);
}

std::string hex(uint32_t value) {
    char text[16];
    std::snprintf(text, sizeof text, "0x%08x", value);
    return text;
}

bool check_capture(Bench& bench, const Captured& got, uint32_t state, uint32_t resp, uint32_t data,
                   const std::string& what, bool overrun = false) {
    if (got.state != state || got.resp != resp || got.data != data || got.overrun != overrun) {
        char text[200];
        std::snprintf(text, sizeof text, "%s: state %u resp %u data 0x%08x overrun %d, expected %u %u 0x%08x %d",
                      what.c_str(), got.state, got.resp, got.data, got.overrun, state, resp, data, overrun);
        return bench.fail(text);
    }
    return true;
}

// Clockings of the tests: clk/4, clk/5, clk/8 and a random ratio and phase.
Clocking clocking_for(const std::string& variant, uint64_t seed) {
    std::mt19937_64 rng(seed * 977 + 13 + g_run_options.seed);
    const int64_t phase = int64_t(rng() % 79000) + 700;
    if (variant == "r4" || variant == "r4_l4") return clocking_ratio(4.0, phase);
    if (variant == "r5") return clocking_ratio(5.0, phase);
    if (variant == "r8") return clocking_ratio(8.0, phase);
    if (variant == "r12") return clocking_ratio(12.0, phase);
    const double ratio = 4.0 + double(rng() % 8000) / 1000.0;
    return clocking_ratio(ratio, phase);
}

// ---------------------------------------------------------------- TAP through the pins

// Five TMS-high TCKs from a random initial state select IDCODE (twenty starts).
bool test_idcode_random_state() {
    for (uint64_t start = 0; start < 20; ++start) {
        World world("idcode_random_state", 100 + start, clocking_for("rand", start));
        Bench& bench = world.bench;
        bench.compare_tck = false;
        bench.compare_clk = false;
        bench.rst = true;
        if (!bench.run_clk(3)) return false;
        bench.rst = false;
        // A random walk first, so the controller starts anywhere.
        std::mt19937_64 rng(start);
        for (int i = 0; i < int(rng() % 9); ++i) world.host().push(rng() & 1, rng() & 1);
        world.host().reset_tap(5);
        if (!world.run()) return false;
        bench.model.force_tap_reset_state();
        bench.compare_tck = true;
        world.dut->assertions(true);
        const int scan = world.host().dr_scan(0, kLenIdcode);
        if (!world.run()) return false;
        const uint32_t got = uint32_t(world.host().result(scan));
        if (!expect(bench, got == world.params.idcode, "IDCODE after reset " + hex(got))) return false;
    }
    return true;
}

// A random TMS/TDI walk of 20,000 TCKs: TDO and TDO enable against the model in every
// state (the controller table, IR capture and shift, every data register).
bool test_tap_walk(const std::string& variant) {
    World world("tap_walk_" + variant, 7, clocking_for(variant, 7));
    if (!world.start()) return false;
    std::mt19937_64 rng(11 + g_run_options.seed);
    for (int i = 0; i < 20000; ++i) world.host().push(rng() % 3 == 0, rng() & 1);
    return world.run();
}

bool test_ir_capture() {
    World world("ir_capture", 3, clocking_for("r4", 3));
    if (!world.start()) return false;
    const uint32_t codes[] = {kInsnBypass, kInsnAccess, 0x00, kInsnStatus, 0x15, kInsnIdcode};
    std::vector<int> scans;
    for (uint32_t code : codes) scans.push_back(world.host().ir_scan(code));
    if (!world.run()) return false;
    for (int scan : scans) {
        const uint32_t got = uint32_t(world.host().result(scan));
        if (!expect(world.bench, got == kIrCapture, "IR capture " + hex(got))) return false;
    }
    return true;
}

// BYPASS for all-ones and for unused codes: one flop, capturing 0.
bool test_bypass() {
    World world("bypass", 5, clocking_for("r5", 5));
    if (!world.start()) return false;
    std::mt19937_64 rng(5 + g_run_options.seed);
    const uint32_t codes[] = {kInsnBypass, 0x00, 0x02, 0x0C, 0x10, 0x1E};
    for (uint32_t code : codes) {
        world.host().ir_scan(code);
        const u128 pattern = (u128(rng()) << 64 | rng()) & ((u128(1) << 40) - 1);
        const int scan = world.host().dr_scan(pattern, 40);
        if (!world.run()) return false;
        const u128 got = world.host().result(scan);
        const u128 want = (pattern << 1) & ((u128(1) << 40) - 1);
        if (!expect(world.bench, got == want, "BYPASS code " + hex(code) + " is not a one-bit delay")) return false;
    }
    return true;
}

// BYPASS for every code that is not IDCODE, ACCESS, STREAM, STATUS or SYSCTL (27 codes):
// a one-bit delay, and no bring-up access from its Update.
bool test_bypass_all_codes() {
    World world("bypass_all_codes", 6, clocking_for("r4", 6));
    if (!world.start()) return false;
    std::mt19937_64 rng(6 + g_run_options.seed);
    for (uint32_t code = 0; code < 32; ++code) {
        if (code == kInsnIdcode || code == kInsnAccess || code == kInsnStream || code == kInsnStatus ||
            code == kInsnSysctl) {
            continue;
        }
        world.host().ir_scan(code);
        const u128 pattern = u128(rng()) & ((u128(1) << 24) - 1);
        const int scan = world.host().dr_scan(pattern, 24);
        if (!world.run()) return false;
        const u128 got = world.host().result(scan);
        const u128 want = (pattern << 1) & ((u128(1) << 24) - 1);
        if (!expect(world.bench, got == want, "BYPASS code " + hex(code) + " is not a one-bit delay")) return false;
    }
    return expect(world.bench, world.port.log.empty(), "a BYPASS Update reached the port");
}

// Each data register's length: TDI reappears on TDO after exactly L shifts.
bool test_dr_lengths() {
    World world("dr_lengths", 9, clocking_for("r4", 9));
    if (!world.start()) return false;
    struct Case {
        uint32_t code;
        int len;
    };
    const Case cases[] = {{kInsnIdcode, kLenIdcode}, {kInsnAccess, kLenAccess}, {kInsnStream, kLenStream},
                          {kInsnStatus, kLenStatus}, {kInsnSysctl, kLenSysctl}, {kInsnBypass, kLenBypass}};
    std::mt19937_64 rng(9);
    for (const Case& item : cases) {
        world.host().ir_scan(item.code);
        const int extra = 12;
        // The bits left in the register at Update: in[extra .. extra+len-1]; keep the
        // ACCESS op field none and the STATUS clears zero, so the Update does nothing.
        u128 pattern = (u128(rng()) << 64 | rng()) & ((u128(1) << (item.len + extra)) - 1);
        pattern &= ~(u128(0xFF) << extra);
        const int scan = world.host().dr_scan(pattern, item.len + extra);
        if (!world.run()) return false;
        const u128 got = world.host().result(scan);
        for (int bit = item.len; bit < item.len + extra; ++bit) {
            const bool want = (pattern >> (bit - item.len)) & 1;
            if (bool((got >> bit) & 1) != want) {
                return world.bench.fail("register of instruction " + hex(item.code) + " is not " +
                                        std::to_string(item.len) + " bits long");
            }
        }
    }
    return true;
}

// ---------------------------------------------------------------- single accesses

struct Shadow {
    std::map<uint32_t, uint32_t> words;
    uint32_t read(uint32_t addr) const {
        auto found = words.find(addr);
        return found == words.end() ? PortModel::initial_word(addr) : found->second;
    }
    void write(uint32_t addr, uint32_t we, uint32_t data) {
        uint32_t word = read(addr);
        for (int lane = 0; lane < 4; ++lane) {
            if (we & (1u << lane)) word = (word & ~(0xFFu << (8 * lane))) | (data & (0xFFu << (8 * lane)));
        }
        words[addr] = word;
    }
};

// Reads, writes, DECODE, BLOCKED and TIMEOUT answers with random port latency; the
// STATUS flags, the error code, the count and their write-one-to-clear.
bool test_access_basic(const std::string& variant) {
    World world("access_basic_" + variant, 21, clocking_for(variant, 21));
    PortModel& port = world.port;
    port.grant_lo = 0;
    port.grant_hi = 4;
    port.resp_lo = 1;
    port.resp_hi = 5;
    port.timeout_cycles = 40;
    port.latency_changed();
    if (!world.start()) return false;
    const int idle = world.settle(4 + 40);
    std::mt19937_64 rng(21 + g_run_options.seed);
    struct Op {
        uint32_t op, we, addr, wdata;
        int scan;
    };
    std::vector<Op> ops;
    world.host().ir_scan(kInsnAccess);
    const uint32_t illegal[] = {0x5, 0x6, 0x7, 0x9, 0xA, 0xB, 0xD, 0xE};
    for (int i = 0; i < 60; ++i) {
        Op op;
        const uint32_t kind = uint32_t(rng() % 10);
        op.wdata = uint32_t(rng());
        op.op = (rng() & 1) ? kOpWrite : kOpRead;
        op.we = 0xF;
        const uint32_t offset = uint32_t(rng() % 64);
        switch (kind) {
        case 0: op.addr = win_addr(kWinDecode, offset); break;
        case 1: op.addr = win_addr(kWinTimeout, offset); break;
        case 2: op.addr = win_addr(kWinRegs, offset); op.we = (rng() & 1) ? 0xF : 0x3; break;
        case 3: op.addr = win_addr(kWinRam, offset); op.op = kOpWrite; op.we = illegal[rng() % 8]; break;
        default: {
            op.addr = win_addr(kWinRam, offset);
            const uint32_t legal[] = {0x1, 0x2, 0x4, 0x8, 0x3, 0xC, 0xF};
            op.we = legal[rng() % 7];
        }
        }
        op.scan = world.access(op.op, op.we, op.addr, op.wdata, idle);
        op.addr &= addr_mask();   // what reaches the port (bits 29:ADDR_W are ignored)
        ops.push_back(op);
    }
    const int poll = world.access(kOpNone, 0, 0, 0);
    world.host().ir_scan(kInsnStatus);
    const int status_before = world.status(0);
    const int status_clear = world.status((1u << kStatOverrun) | (1u << kStatError) | (1u << kStatLost) |
                                          (1u << kStatTapReset) | (1u << kStatCountClear));
    const int status_after = world.status(0);
    if (!world.run()) return false;

    Shadow shadow;
    bool error = false;
    uint32_t last_error = 0;
    for (size_t i = 0; i < ops.size(); ++i) {
        const Op& op = ops[i];
        const uint32_t sent_we = op.op == kOpWrite ? op.we : 0;
        const uint32_t resp = port.answer_resp(op.addr, sent_we);
        uint32_t data = 0;
        const uint32_t window = op.addr >> 27;
        if (resp == kRespOkay && window == kWinRam) {
            if (sent_we) {
                shadow.write(op.addr, sent_we, op.wdata);
            } else {
                data = shadow.read(op.addr);
            }
        } else if (resp == kRespOkay && window == kWinRegs && !sent_we) {
            data = PortModel::reg_word(op.addr);
        }
        if (resp != kRespOkay) {
            error = true;
            last_error = resp;
        }
        const int report = i + 1 < ops.size() ? ops[i + 1].scan : poll;
        const Captured got = world.acc(report);
        if (!check_capture(world.bench, got, kAccDone, resp, data, "access " + std::to_string(i))) return false;
        if (!expect(world.bench, got.addr == op.addr && got.error == error,
                    "access " + std::to_string(i) + ": captured address or error flag")) {
            return false;
        }
        if (i >= port.log.size() || port.log[i].addr != op.addr || port.log[i].we != sent_we ||
            port.log[i].wdata != op.wdata) {
            return world.bench.fail("access " + std::to_string(i) + " is not the bring-up port's access " +
                                    std::to_string(i));
        }
    }
    if (!expect(world.bench, port.log.size() == ops.size(), "bring-up port saw extra accesses")) return false;
    const StatusBits before = world.stat(status_before);
    if (!expect(world.bench,
                before.error == error && before.error_code == last_error && !before.overrun && !before.lost &&
                    before.tap_reset && !before.busy && before.count == ops.size(),
                "STATUS after the accesses")) {
        return false;
    }
    const StatusBits after = world.stat(status_after);
    return expect(world.bench,
                  !after.error && after.error_code == 0 && !after.tap_reset && after.count == 0 && !after.overrun,
                  "STATUS after its write-one-to-clear scan") &&
           expect(world.bench, world.stat(status_clear).count == ops.size(), "STATUS clear scan capture");
}

// ---------------------------------------------------------------- STREAM load

// One ACCESS write and 2,047 STREAM writes, then the same read back, with N = 2
// Run-Test/Idle cycles after each launching Update. Target: no overrun, every word
// right, 44 TCKs per word (284,090 words/s at TCK = 12.5 MHz).
bool test_stream_load(const std::string& variant, uint32_t grant_hi, uint32_t resp_lo, uint32_t resp_hi) {
    World world("stream_load_" + variant, 33, clocking_for(variant, 33));
    PortModel& port = world.port;
    port.grant_lo = 0;
    port.grant_hi = grant_hi;
    port.resp_lo = resp_lo;
    port.resp_hi = resp_hi;
    port.latency_changed();
    if (!world.start()) return false;
    std::mt19937_64 rng(33 + g_run_options.seed);
    std::vector<uint32_t> words(kLoadWords);
    for (auto& word : words) word = uint32_t(rng());
    const uint32_t base = win_addr(kWinRam, 0x400);

    // Throughput: tck cycles between the first and the last STREAM Update.
    uint64_t first_update = 0, last_update = 0, updates = 0;
    world.bench.on_tck_fall = [&]() {
        if (world.bench.model.tap_state() == kUpdateDr && world.bench.model.instruction() == kInsnStream &&
            updates < uint64_t(kLoadWords - 1)) {
            if (updates == 0) first_update = world.bench.tck_cycles;
            last_update = world.bench.tck_cycles;
            ++updates;
        }
    };
    Host& host = world.host();
    host.ir_scan(kInsnAccess);
    world.access(kOpWrite, 0xF, base, words[0], kStreamIdle);
    host.ir_scan(kInsnStream);
    std::vector<int> write_scans;
    for (int i = 1; i < kLoadWords; ++i) write_scans.push_back(world.stream(words[i], kStreamIdle));
    host.ir_scan(kInsnAccess);
    const int read_first = world.access(kOpRead, 0, base, 0, kStreamIdle);
    host.ir_scan(kInsnStream);
    std::vector<int> read_scans;
    for (int i = 1; i < kLoadWords; ++i) read_scans.push_back(world.stream(0, kStreamIdle));
    host.ir_scan(kInsnAccess);
    const int last = world.access(kOpNone, 0, 0, 0);
    host.ir_scan(kInsnStatus);
    const int status = world.status(0);
    if (!world.run()) return false;

    Bench& bench = world.bench;
    if (!check_capture(bench, world.acc(read_first), kAccDone, 0, 0, "last write of the load")) return false;
    for (int i = 0; i < kLoadWords - 1; ++i) {
        if (!check_capture(bench, world.str(write_scans[i]), kAccDone, 0, 0, "STREAM write " + std::to_string(i + 1))) {
            return false;
        }
        if (!check_capture(bench, world.str(read_scans[i]), kAccDone, 0, words[i],
                           "STREAM read-back of word " + std::to_string(i))) {
            return false;
        }
    }
    if (!check_capture(bench, world.acc(last), kAccDone, 0, words[kLoadWords - 1], "last word of the read-back")) {
        return false;
    }
    for (int i = 0; i < kLoadWords; ++i) {
        if (port.read(base + i) != words[i]) return bench.fail("memory word " + std::to_string(i) + " wrong");
    }
    if (!expect(bench, port.log.size() == size_t(2 * kLoadWords), "bring-up port access count")) return false;
    const StatusBits stat = world.stat(status);
    const bool no_overrun = !stat.overrun && !stat.error && stat.count == uint32_t(2 * kLoadWords);
    if (!expect(bench, updates == uint64_t(kLoadWords - 1) && last_update > first_update, "STREAM updates seen")) {
        return false;
    }
    const double tck_per_word = double(last_update - first_update) / double(updates - 1);
    const double words_per_second = kTckNominalHz / tck_per_word;
    char name[96];
    const std::string build = JTAG_HARNESS_ADDR_W == 30 ? "" : " ADDR_W " + std::to_string(JTAG_HARNESS_ADDR_W);
    std::snprintf(name, sizeof name, "stream_load_%s%s overruns in %d-word load", variant.c_str(), build.c_str(),
                  kLoadWords);
    const bool overrun_ok = figure(name, stat.overrun ? 1 : 0, "count", "0", no_overrun);
    std::snprintf(name, sizeof name, "stream_load_%s%s words/s at TCK 12.5 MHz", variant.c_str(), build.c_str());
    const bool rate_ok = figure(name, words_per_second, "words/s", ">= 284090",
                                words_per_second >= kStreamWordsPerSecondTarget);
    std::printf("%s: %s, %.1f TCKs per STREAM word\n", variant.c_str(), bench.clocking.name().c_str(), tck_per_word);
    if (!overrun_ok || !rate_ok) return bench.fail("STREAM target missed");
    return true;
}

// The STREAM address wraps modulo 2^ADDR_W; ACCESS address bits above ADDR_W are ignored
// and read back as zero.
bool test_stream_wrap() {
    World world("stream_wrap", 37, clocking_for("r5", 37));
    if (!world.start()) return false;
    Host& host = world.host();
    const uint32_t top = addr_mask() - 1;
    host.ir_scan(kInsnAccess);
    // The shifted address carries ones above ADDR_W (when ADDR_W < 30).
    world.access(kOpWrite, 0xF, top | (kWordMask30 & ~addr_mask()), 0xCAFE0000, kStreamIdle);
    host.ir_scan(kInsnStream);
    for (uint32_t i = 1; i < 4; ++i) world.stream(0xCAFE0000 + i, kStreamIdle);
    host.ir_scan(kInsnAccess);
    const int poll = world.access(kOpNone, 0, 0, 0);
    if (!world.run()) return false;
    const auto& log = world.port.log;
    const uint32_t want[4] = {top, top + 1, 0, 1};
    if (!expect(world.bench, log.size() == 4, "STREAM accesses at the port")) return false;
    for (int i = 0; i < 4; ++i) {
        if (log[i].addr != (want[i] & addr_mask()) || log[i].wdata != 0xCAFE0000u + i) {
            return world.bench.fail("STREAM access " + std::to_string(i) + " at " + hex(log[i].addr) + ", expected " +
                                    hex(want[i] & addr_mask()));
        }
    }
    return expect(world.bench, world.acc(poll).addr == 1 && world.acc(poll).state == kAccDone,
                  "captured address of the last STREAM access");
}

// The Run-Test/Idle rule at clk/4 over sixteen phases of TCK to clk: with N = 2 a
// 32-word stream never overruns; with N = 1 the first STREAM capture always finds the
// access in flight (the specification's derivation: 8 clk cycles are not below 6).
bool test_stream_phase_sweep() {
    for (int step = 0; step < 16; ++step) {
        const int64_t phase = 700 + step * 4900;
        World world("stream_phase_sweep", 39 + step, clocking_ratio(4.0, phase));
        if (!world.start()) return false;
        Host& host = world.host();
        const uint32_t base = win_addr(kWinRam, 0x200);
        for (int idle = kStreamIdle; idle >= kStreamIdle - 1; --idle) {
            host.ir_scan(kInsnAccess);
            world.access(kOpWrite, 0xF, base, 0x1000 + step, idle);
            host.ir_scan(kInsnStream);
            for (int i = 1; i < 32; ++i) world.stream(0x1000 + step + i, idle);
            host.ir_scan(kInsnStatus);
            const int st = world.status(0);
            world.status((1u << kStatOverrun) | (1u << kStatCountClear));
            if (!world.run()) return false;
            const StatusBits stat = world.stat(st);
            const bool want_overrun = idle < kStreamIdle;
            if (stat.overrun != want_overrun || (!want_overrun && stat.count != 32)) {
                return world.bench.fail("phase " + std::to_string(phase) + " ps, N = " + std::to_string(idle) +
                                        ": overrun " + std::to_string(stat.overrun) + ", count " +
                                        std::to_string(stat.count));
            }
        }
    }
    return true;
}

// ---------------------------------------------------------------- overrun

// N = 0 at clk/4: the first STREAM capture finds the access in flight, the stream stops
// (its Updates are refused) until STATUS clears the flag; then it resumes at the
// next address.
bool test_overrun_stream() {
    World world("overrun_stream", 41, clocking_for("r4", 41));
    if (!world.start()) return false;
    Host& host = world.host();
    const uint32_t base = win_addr(kWinRam, 0x100);
    host.ir_scan(kInsnAccess);
    world.access(kOpWrite, 0xF, base, 0x11111111, world.settle(3));
    host.ir_scan(kInsnStream);
    const int s1 = world.stream(0x22222222, 0);   // launches base+1
    const int s2 = world.stream(0x33333333, 0);   // capture: base+1 in flight
    const int s3 = world.stream(0x44444444, kStreamIdle);
    host.ir_scan(kInsnAccess);
    const int refused = world.access(kOpWrite, 0xF, base + 9, 0x55555555, world.settle(3));
    const int poll = world.access(kOpNone, 0, 0, 0);
    host.ir_scan(kInsnStatus);
    const int st = world.status(1u << kStatOverrun);
    const int st2 = world.status(0);
    host.ir_scan(kInsnStream);
    world.stream(0x66666666, kStreamIdle);        // launches base+2
    const int s5 = world.stream(0x77777777, kStreamIdle);
    if (!world.run()) return false;
    Bench& bench = world.bench;
    if (!check_capture(bench, world.str(s1), kAccDone, 0, 0, "capture of the ACCESS write")) return false;
    if (!check_capture(bench, world.str(s2), kAccBusy, 0, 0, "STREAM capture with N = 0", true)) return false;
    if (!check_capture(bench, world.str(s3), kAccDone, 0, 0, "capture after the overrun", true)) return false;
    if (!check_capture(bench, world.acc(refused), kAccDone, 0, 0, "ACCESS capture with overrun set", true)) return false;
    if (!expect(bench, world.acc(poll).addr == base + 1, "refused ACCESS changed the previous access")) return false;
    const StatusBits stat = world.stat(st);
    if (!expect(bench, stat.overrun && stat.count == 2, "STATUS after the overrun")) return false;
    if (!expect(bench, !world.stat(st2).overrun, "overrun not cleared")) return false;
    if (!check_capture(bench, world.str(s5), kAccDone, 0, 0, "stream after the clear")) return false;
    const auto& log = world.port.log;
    const bool log_ok = log.size() == 4 && log[0].addr == base && log[1].addr == base + 1 &&
                        log[1].wdata == 0x22222222 && log[2].addr == base + 2 && log[2].wdata == 0x66666666 &&
                        log[3].addr == base + 3;
    return expect(bench, log_ok, "refused accesses reached the port, or the stream resumed elsewhere");
}

// An ACCESS Update while a slow access is in flight: dropped, not queued; later
// accesses refused until the flag is cleared.
bool test_overrun_update(const std::string& variant) {
    World world("overrun_update_" + variant, 43, clocking_for(variant, 43));
    const uint32_t slow = 2000;   // longer than an ACCESS scan at the slowest TCK
    world.port.resp_lo = world.port.resp_hi = slow;
    if (!world.start()) return false;
    Host& host = world.host();
    const uint32_t a = win_addr(kWinRam, 0x10), b = a + 1, c = a + 2, d = a + 3;
    host.ir_scan(kInsnAccess);
    world.access(kOpWrite, 0xF, a, 0xA0A0A0A0, 2);
    const int second = world.access(kOpWrite, 0xF, b, 0xB0B0B0B0, world.settle(slow));
    const int third = world.access(kOpWrite, 0xF, c, 0xC0C0C0C0, world.settle(slow));
    const int poll = world.access(kOpNone, 0, 0, 0);
    host.ir_scan(kInsnStatus);
    const int st = world.status(1u << kStatOverrun);
    host.ir_scan(kInsnAccess);
    world.access(kOpWrite, 0xF, d, 0xD0D0D0D0, world.settle(slow));
    const int final_poll = world.access(kOpNone, 0, 0, 0);
    if (!world.run()) return false;
    Bench& bench = world.bench;
    if (!check_capture(bench, world.acc(second), kAccBusy, 0, 0, "capture with the first access in flight")) {
        return false;
    }
    if (!check_capture(bench, world.acc(third), kAccDone, 0, 0, "capture after the dropped access", true)) return false;
    if (!check_capture(bench, world.acc(poll), kAccDone, 0, 0, "capture of the refused access", true)) return false;
    if (!expect(bench, world.acc(poll).addr == a, "a dropped access became the previous access")) return false;
    if (!expect(bench, world.stat(st).overrun && world.stat(st).count == 1, "STATUS after the drop")) return false;
    if (!check_capture(bench, world.acc(final_poll), kAccDone, 0, 0, "access after the clear")) return false;
    const auto& log = world.port.log;
    return expect(bench, log.size() == 2 && log[0].addr == a && log[1].addr == d,
                  "dropped or refused access reached the port");
}

// ---------------------------------------------------------------- resets in mid-access

// rst of the clk side while the master is in `target` state for `after` cycles.
void reset_when(World& world, int target, int after, int cycles, bool* done) {
    auto count = std::make_shared<int>(0);
    auto hold = std::make_shared<int>(0);
    world.hook = [&world, target, after, cycles, done, count, hold]() {
        if (*hold > 0) {
            if (--*hold == 0) world.bench.rst = false;
            return;
        }
        if (*done) return;
        if (world.bench.model.master_state() == target) {
            if (++*count >= after) {
                world.bench.rst = true;
                *hold = cycles;
                *done = true;
            }
        }
    };
}

// The access of the reset is answered LOST; then a read of the same word shows whether
// the write happened (once) and the port log shows it was not replayed.
bool reset_case(const std::string& name, const std::string& variant, int target, uint32_t grant, uint32_t resp,
                bool performed) {
    World world(name + "_" + variant, 51, clocking_for(variant, 51));
    world.port.grant_lo = world.port.grant_hi = grant;
    world.port.resp_lo = world.port.resp_hi = resp;
    world.port.latency_changed();
    if (!world.start()) return false;
    bool done = false;
    reset_when(world, target, 3, 2, &done);
    Host& host = world.host();
    const uint32_t addr = win_addr(kWinRam, 0x77);
    host.ir_scan(kInsnAccess);
    world.access(kOpWrite, 0xF, addr, 0x5EED5EED, world.settle(grant + resp + 40));
    const int poll = world.access(kOpNone, 0, 0, 0, 0);
    host.ir_scan(kInsnStatus);
    const int st = world.status(1u << kStatLost);
    host.ir_scan(kInsnAccess);
    world.access(kOpRead, 0, addr, 0, world.settle(grant + resp + 40));
    const int read = world.access(kOpNone, 0, 0, 0);
    if (!world.run()) return false;
    Bench& bench = world.bench;
    if (!expect(bench, done, "the reset was never applied")) return false;
    if (!check_capture(bench, world.acc(poll), kAccLost, 0, 0, "access cut by rst")) return false;
    if (!expect(bench, world.stat(st).lost && world.stat(st).count == 0, "STATUS lost flag")) return false;
    const uint32_t want = performed ? 0x5EED5EED : PortModel::initial_word(addr);
    if (!check_capture(bench, world.acc(read), kAccDone, 0, want, "read after the reset")) return false;
    const size_t writes = std::count_if(world.port.log.begin(), world.port.log.end(),
                                        [](const PortAccess& access) { return access.we != 0; });
    return expect(bench, writes == (performed ? 1u : 0u) && world.port.log.size() == writes + 1,
                  "phantom or replayed access at the port (" + std::to_string(world.port.log.size()) + " accesses)");
}

bool test_rst_in_issue(const std::string& variant) { return reset_case("rst_in_issue", variant, kIssue, 30, 3, false); }
bool test_rst_in_wait(const std::string& variant) { return reset_case("rst_in_wait", variant, kWaitResp, 0, 30, true); }

// rst while the response waits in ACK for a stopped TCK: LOST, performed once.
bool test_rst_in_ack(const std::string& variant) {
    World world("rst_in_ack_" + variant, 53, clocking_for(variant, 53));
    if (!world.start()) return false;
    Host& host = world.host();
    const uint32_t addr = win_addr(kWinRam, 0x78);
    host.ir_scan(kInsnAccess);
    world.access(kOpWrite, 0xF, addr, 0xACEDACED, 0);
    if (!world.run()) return false;   // TCK stops in Update-DR
    Bench& bench = world.bench;
    if (!bench.run_clk(40)) return false;
    if (!expect(bench, bench.model.master_state() == kAck && bench.model.req_level(), "master not waiting in ACK")) {
        return false;
    }
    bench.rst = true;
    if (!bench.run_clk(2)) return false;
    bench.rst = false;
    if (!bench.run_clk(40)) return false;
    host.idle(world.settle(3));
    const int poll = world.access(kOpNone, 0, 0, 0);
    world.access(kOpRead, 0, addr, 0, world.settle(3));
    const int read = world.access(kOpNone, 0, 0, 0);
    if (!world.run()) return false;
    if (!check_capture(bench, world.acc(poll), kAccLost, 0, 0, "access whose response a reset cut")) return false;
    if (!check_capture(bench, world.acc(read), kAccDone, 0, 0xACEDACED, "read after the reset")) return false;
    return expect(bench, world.port.log.size() == 2, "replayed access at the port");
}

// A response still due from before a rst arrives in the cycle that grants the next
// request: the master ignores it and takes the new one.
bool test_rst_stale_response(const std::string& variant) {
    World world("rst_stale_response_" + variant, 55, clocking_for(variant, 55));
    const uint32_t slow = 2500;
    world.port.resp_lo = world.port.resp_hi = slow;
    if (!world.start()) return false;
    bool done = false;
    reset_when(world, kWaitResp, 3, 2, &done);
    Host& host = world.host();
    const uint32_t a = win_addr(kWinRam, 0x90), b = win_addr(kWinRam, 0x95);
    host.ir_scan(kInsnAccess);
    world.access(kOpRead, 0, a, 0, world.settle(40));
    // This scan reports the first read lost and launches the second, which waits in
    // ISSUE until the first one's response frees the port's slot.
    const int poll = world.access(kOpRead, 0, b, 0, world.settle(2 * slow + 10));
    const int read = world.access(kOpNone, 0, 0, 0);
    if (!world.run()) return false;
    Bench& bench = world.bench;
    if (!expect(bench, done, "the reset was never applied")) return false;
    if (!check_capture(bench, world.acc(poll), kAccLost, 0, 0, "read cut by rst")) return false;
    if (!check_capture(bench, world.acc(read), kAccDone, 0, PortModel::initial_word(b), "read after the stale response")) {
        return false;
    }
    return expect(bench, world.port.log.size() == 2 && world.port.log[1].cycle == world.port.log[0].cycle + slow,
                  "the second read was not granted in the first one's response cycle");
}

// Test-Logic-Reset through TMS right after a launch: the access happens at most once,
// tap_reset is set, the previous access reads NONE.
bool test_tlr_mid_access(const std::string& variant) {
    World world("tlr_mid_access_" + variant, 61, clocking_for(variant, 61));
    world.port.resp_lo = world.port.resp_hi = 60;
    if (!world.start()) return false;
    Host& host = world.host();
    const uint32_t addr = win_addr(kWinRam, 0x55);
    host.ir_scan(kInsnStatus);
    world.status(1u << kStatTapReset);
    host.ir_scan(kInsnAccess);
    world.access(kOpWrite, 0xF, addr, 0x0BADF00D, 0);
    host.reset_tap(5);
    host.idle(world.settle(60));
    host.ir_scan(kInsnStatus);
    const int st = world.status(0);
    host.ir_scan(kInsnAccess);
    const int poll = world.access(kOpRead, 0, addr, 0, world.settle(60));
    const int read = world.access(kOpNone, 0, 0, 0);
    if (!world.run()) return false;
    Bench& bench = world.bench;
    const StatusBits stat = world.stat(st);
    if (!expect(bench, stat.tap_reset && stat.count == 0 && !stat.busy, "STATUS after Test-Logic-Reset")) return false;
    if (!check_capture(bench, world.acc(poll), kAccNone, 0, 0, "previous access after the TAP reset")) return false;
    if (!check_capture(bench, world.acc(read), kAccDone, 0, 0x0BADF00D, "read after the TAP reset")) return false;
    return expect(bench, world.port.log.size() == 2, "phantom or replayed access");
}

// TRST* while the master waits for the response, and TRST* at the launch itself
// (before the clk side can see the request): at most one access each.
bool test_trst_mid_access(const std::string& variant, bool at_launch) {
    World world(std::string(at_launch ? "trst_at_launch_" : "trst_mid_access_") + variant, 63,
                clocking_for(variant, 63));
    world.port.resp_lo = world.port.resp_hi = 50;
    if (!world.start()) return false;
    Bench& bench = world.bench;
    Host& host = world.host();
    const uint32_t addr = win_addr(kWinRam, 0x66);
    host.ir_scan(kInsnAccess);
    world.access(kOpWrite, 0xF, addr, 0xFEEDBEEF, 0);
    bool pulled = false;
    if (at_launch) {
        bench.on_tck_fall = [&]() {
            if (!pulled && bench.model.req_level()) {
                bench.set_trst_n(false);
                pulled = true;
            }
        };
    }
    if (!world.run()) return false;
    if (!at_launch) {
        for (int i = 0; i < 200 && bench.model.master_state() != kWaitResp; ++i) {
            if (!bench.run_clk(1)) return false;
        }
        if (!expect(bench, bench.model.master_state() == kWaitResp, "master not in WAIT_RESP")) return false;
        bench.set_trst_n(false);
        pulled = true;
    }
    bench.on_tck_fall = nullptr;
    if (!bench.run_clk(7)) return false;
    bench.set_trst_n(true);
    host.state = kTestLogicReset;
    host.queue.clear();
    host.reset_tap(5);
    host.idle(world.settle(50));
    host.ir_scan(kInsnStatus);
    const int st = world.status(0);
    host.ir_scan(kInsnAccess);
    const int poll = world.access(kOpRead, 0, addr, 0, world.settle(50));
    const int read = world.access(kOpNone, 0, 0, 0);
    if (!world.run()) return false;
    const StatusBits stat = world.stat(st);
    if (!expect(bench, pulled && stat.tap_reset && stat.count == 0, "STATUS after TRST*")) return false;
    if (!check_capture(bench, world.acc(poll), kAccNone, 0, 0, "previous access after TRST*")) return false;
    const uint32_t want = at_launch ? PortModel::initial_word(addr) : 0xFEEDBEEF;
    if (!check_capture(bench, world.acc(read), kAccDone, 0, want, "read after TRST*")) return false;
    return expect(bench, world.port.log.size() == (at_launch ? 1u : 2u), "phantom or replayed access");
}

// TRST* in the middle of a DR scan: no Update, no access; IDCODE selected afterwards.
bool test_trst_during_scan(const std::string& variant) {
    World world("trst_during_scan_" + variant, 65, clocking_for(variant, 65));
    if (!world.start()) return false;
    Bench& bench = world.bench;
    Host& host = world.host();
    host.ir_scan(kInsnAccess);
    world.access(kOpWrite, 0xF, win_addr(kWinRam, 0x12), 0x12345678, 0);
    int shifts = 0;
    bool pulled = false;
    bench.on_tck_fall = [&]() {
        if (bench.model.tap_state() == kShiftDr && ++shifts == 40 && !pulled) {
            bench.set_trst_n(false);
            host.queue.clear();
            pulled = true;
        }
    };
    if (!world.run()) return false;
    bench.on_tck_fall = nullptr;
    if (!bench.run_clk(10)) return false;
    bench.set_trst_n(true);
    if (!bench.run_clk(60)) return false;
    host.state = kTestLogicReset;
    host.reset_tap(5);
    const int id = host.dr_scan(0, kLenIdcode);
    host.ir_scan(kInsnStatus);
    const int st = world.status(0);
    if (!world.run()) return false;
    if (!expect(bench, pulled && uint32_t(host.result(id)) == world.params.idcode, "IDCODE after TRST* in a scan")) {
        return false;
    }
    if (!expect(bench, world.stat(st).tap_reset && world.stat(st).count == 0, "STATUS after TRST*")) return false;
    return expect(bench, world.port.log.empty(), "a scan cut by TRST* reached the port");
}

// TRST* release: the first two rising edges after it are still in reset. TMS low then
// high on those two edges leaves an early (or late) release in another state than
// Test-Logic-Reset, which the IDCODE scan that follows shows on TDO.
bool test_trst_release(const std::string& variant) {
    World world("trst_release_" + variant, 67, clocking_for(variant, 67));
    if (!world.start()) return false;
    Bench& bench = world.bench;
    Host& host = world.host();
    std::mt19937_64 rng(67 + g_run_options.seed);
    for (int round = 0; round < 12; ++round) {
        host.ir_scan(kInsnBypass);
        if (!world.run()) return false;
        bench.set_trst_n(false);
        if (!bench.run_clk(2 + rng() % 9)) return false;
        bench.set_trst_n(true);
        if (!bench.run_clk(rng() % 3)) return false;
        host.push(false);
        host.push(true);
        host.state = kTestLogicReset;
        const int id = host.dr_scan(0, kLenIdcode);
        if (!world.run()) return false;
        if (uint32_t(host.result(id)) != world.params.idcode) {
            return bench.fail("IDCODE scan after TRST* release, round " + std::to_string(round));
        }
    }
    return true;
}


// rst while the response waits in ACK, with TCK at clk/12 (any TCK up to clk/4 is
// legal). The tck side may still see the ack that the reset lowered for up to two
// TCK periods, longer than FLUSH; the response registers must not change while it
// can take them (section "Clock crossing": never rewritten after a reset, a LOST
// answer comes on the lost line). Swept over the reset's distance from the ack.
bool test_rst_ack_slow_tck() {
    for (int offset = 0; offset < 14; ++offset) {
        World world("rst_ack_slow_tck offset " + std::to_string(offset), 57, clocking_ratio(12.0, 3100));
        if (!world.start()) return false;
        Bench& bench = world.bench;
        bench.check_response_hold = true;
        int since_ack = -1;
        bool applied = false, released = false;
        world.hook = [&]() {
            if (applied) {
                if (!released) bench.rst = false;
                released = true;
                return;
            }
            if (since_ack < 0 && bench.model.master_state() == kAck) since_ack = 0;
            if (since_ack >= 0 && since_ack++ == offset) {
                if (bench.model.master_state() == kAck && bench.model.req_level()) bench.rst = true;
                applied = true;
            }
        };
        Host& host = world.host();
        // A read, so that a rewritten response would change the data the tck side takes.
        const uint32_t addr = win_addr(kWinRam, 0x79);
        const uint32_t word = PortModel::initial_word(addr);
        host.ir_scan(kInsnAccess);
        world.access(kOpRead, 0, addr, 0, world.settle(3) + 30);
        const int poll = world.access(kOpNone, 0, 0, 0);
        if (!world.run()) {
            std::printf("rst_ack_slow_tck: rst %d clk cycles after ack rose, TCK at %s\n", offset,
                        bench.clocking.name().c_str());
            return false;
        }
        if (!expect(bench, applied && released, "the reset never met the response waiting in ACK")) return false;
        const Captured got = world.acc(poll);
        const bool done_right = got.state == kAccDone && got.data == word;
        const bool lost_right = got.state == kAccLost && got.data == 0;
        if (!expect(bench, done_right || lost_right, "read cut by rst neither DONE with its word nor LOST")) {
            return false;
        }
        if (!expect(bench, world.port.log.size() == 1, "phantom or replayed access at the port")) return false;
    }
    return true;
}

// TCK stopped (the host stops it when it has nothing to send) right after the first
// ack synchronizer flop caught the ack, then rst, then TCK restarted at a swept
// distance. On restart the stale ack is taken; the host's next Update follows two to
// four cycles later (zero to two more Pause-DR cycles): one cycle after the take the
// answer-taken flag refuses it, later it may launch. Rules: the response registers
// never change while the tck side can take them, and an access launched after the
// master has left its reset states (FLUSH, RESYNC) is answered by the port, DONE; some
// point must launch such an access, or the rule was never tried.
bool test_rst_ack_tck_restart() {
    const Clocking clocking = clocking_ratio(4.0, 3100);
    const uint32_t addr = win_addr(kWinRam, 0x7A);
    const uint32_t word = 0x5AFE5AFE;
    // The first access, then Select-DR, Capture-DR, Exit1-DR, Pause-DR: TCK stops there.
    auto park = [&](World& world) {
        Host& host = world.host();
        host.ir_scan(kInsnAccess);
        world.access(kOpWrite, 0xF, addr, word, 0);
        host.push(true);
        host.push(false);
        host.push(true);
        host.push(false);
        return world.run();
    };
    auto stale = [](World& world) {
        const CrossingProbe nets = world.dut->probe();
        return nets.valid && nets.req_level && nets.ack && nets.ack_meta && !nets.ack_sync;
    };
    // The port latency that leaves the synchronizer holding the ack in its first flop.
    uint32_t latency = 0;
    for (uint32_t resp = 1; resp < 24 && latency == 0; ++resp) {
        World world("rst_ack_tck_restart search", 59, clocking);
        world.port.resp_lo = world.port.resp_hi = resp;
        world.port.latency_changed();
        if (!world.start() || !park(world)) return false;
        if (stale(world)) latency = resp;
    }
    if (latency == 0) {
        std::printf("rst_ack_tck_restart: FAIL, no port latency leaves the ack in the first synchronizer flop\n");
        return false;
    }
    bool all_pass = true;
    std::string failing;
    int launched_after_reset = 0;
    for (int point = 0; point < 72; ++point) {
        const int delay = point % 24, pauses = point / 24;
        World world("rst_ack_tck_restart delay " + std::to_string(delay) + " pauses " + std::to_string(pauses), 59,
                    clocking);
        world.port.resp_lo = world.port.resp_hi = latency;
        world.port.latency_changed();
        if (!world.start() || !park(world)) return false;
        Bench& bench = world.bench;
        if (!expect(bench, stale(world) && bench.model.master_state() == kAck, "stale ack not set up")) return false;
        bench.check_response_hold = true;
        bench.rst = true;
        if (!bench.run_clk(1)) return false;
        bench.rst = false;
        if (!bench.run_clk(delay)) return false;
        // Pause-DR, Exit2-DR, Update-DR: the shifted-in register is the captured one,
        // state BUSY = op write, enables 0000: a read of the same word.
        int launch_master_state = -1;
        bool was_level = bench.model.req_level();
        bench.on_tck_fall = [&]() {
            if (!was_level && bench.model.req_level() && launch_master_state < 0) {
                launch_master_state = bench.model.master_state();
            }
            was_level = bench.model.req_level();
        };
        Host& host = world.host();
        for (int pause = 0; pause < pauses; ++pause) host.push(false);
        host.push(true);
        host.push(true);
        host.push(false);
        host.idle(world.settle(latency));
        const int poll = world.access(kOpNone, 0, 0, 0);
        const bool ran = world.run();
        const Captured got = world.acc(poll);
        const bool after_reset =
            launch_master_state >= 0 && launch_master_state != kFlush && launch_master_state != kResync;
        if (after_reset) ++launched_after_reset;
        std::printf("delay %2d, %d more Pause-DR: second access launched %s (master state %d), answered state %u "
                    "overrun %d; %s\n",
                    delay, pauses, launch_master_state < 0 ? "no" : "yes", launch_master_state, got.state,
                    got.overrun, ran ? "hold rule kept" : bench.error().c_str());
        if (!ran) {
            all_pass = false;
            continue;
        }
        if (after_reset && got.state != kAccDone) {
            bench.fail("an access launched after the reset was answered " + std::to_string(got.state) +
                       " (port accesses " + std::to_string(world.port.log.size()) + ")");
            all_pass = false;
        }
        if (world.port.log.size() > 2) {
            bench.fail("phantom or replayed access at the port");
            all_pass = false;
        }
        if (bench.failed()) failing += " " + std::to_string(delay) + "/" + std::to_string(pauses);
    }
    if (!all_pass) {
        std::printf("rst_ack_tck_restart: failing points (restart delay in clk cycles / more Pause-DR):%s; "
                    "port latency %u\n",
                    failing.c_str(), latency);
    }
    if (launched_after_reset == 0) {
        std::printf("rst_ack_tck_restart: FAIL, no point launched an access after the master left FLUSH and RESYNC\n");
        return false;
    }
    std::printf("rst_ack_tck_restart: %d points launched an access after FLUSH and RESYNC\n", launched_after_reset);
    return all_pass;
}

// ---------------------------------------------------------------- rst sweep

const char* master_name(int state) {
    static const char* const names[] = {"FLUSH", "RESYNC", "IDLE", "ISSUE", "WAIT_RESP", "ACK", "LOST"};
    return state >= 0 && state <= kLost ? names[state] : "?";
}

// One point of the sweep: rst of the clk side at the `offset`-th clk edge (from 0) after
// which the master is in `state` with the read A launched (IDLE: before it issued A).
// FLUSH, RESYNC and LOST follow a first rst in WAIT_RESP. With `stop_at` >= 0 the host
// stops TCK that many Run-Test/Idle cycles after the Update that launched A and
// restarts it `restart` clk cycles after the rst. With `park` it goes on to Capture-DR
// and Pause-DR of a second ACCESS scan before it stops, and on restart goes straight
// to Update-DR: the captured register is the next request (a read of A's word while A
// is BUSY or DONE, nothing while it is LOST), launched two TCK cycles after the restart.
struct SweepPoint {
    int state = kIdle;
    int offset = 0;
    int stop_at = -1;
    int restart = 0;
    bool park = false;
    int phase = 0;   // TCK phase index (running TCK only)
};

enum class SweepResult { kPass, kFail, kNotReached };

constexpr uint32_t kSweepGrant = 2, kSweepResp = 3;

// The parked second scan after the reset (see SweepPoint): its Update launches the
// captured request R (a read of A's word) unless A is in flight or LOST. R launched
// once the master has left FLUSH and RESYNC is DONE with A's word; launched before,
// it may be LOST (then it never reaches the port). An Update that launches nothing
// leaves A's answer as the previous access. Then an ordinary read B completes.
template <typename Fail>
SweepResult rst_sweep_parked(World& world, const SweepPoint& point, bool caught, Fail fail) {
    Bench& bench = world.bench;
    Host& host = world.host();
    const uint32_t a = win_addr(kWinRam, 0x1A0), b = win_addr(kWinRam, 0x1B0);
    const uint32_t word_a = PortModel::initial_word(a), word_b = PortModel::initial_word(b);
    // The parked scan's Update: the first falling edge in Update-DR after the restart.
    int launch_state = -1;
    bool updated = false, level_was = bench.model.req_level();
    bench.on_tck_fall = [&]() {
        if (!updated && bench.model.tap_state() == kUpdateDr) {
            updated = true;
            if (bench.model.req_level() && !level_was) launch_state = bench.model.master_state();
        }
        level_was = bench.model.req_level();
    };
    const int wait = world.settle(kSweepGrant + kSweepResp + 2 * (kFlushCycles + 8));
    host.push(true);   // Exit2-DR
    host.push(true);   // Update-DR
    host.idle(wait);
    const int poll = world.access(kOpNone, 0, 0, 0);
    host.ir_scan(kInsnStatus);
    world.status((1u << kStatOverrun) | (1u << kStatLost));
    host.ir_scan(kInsnAccess);
    world.access(kOpRead, 0, b, 0, world.settle(kSweepGrant + kSweepResp));
    const int poll_b = world.access(kOpNone, 0, 0, 0);
    if (!world.run()) return fail("");
    bench.on_tck_fall = nullptr;
    if (!updated) return fail("the parked scan never reached Update-DR");
    const Captured got = world.acc(poll);
    const bool launched = launch_state >= 0;
    const bool early = launch_state == kFlush || launch_state == kResync;
    const bool done_a = got.state == kAccDone && got.resp == kRespOkay && got.data == word_a;
    const bool lost = got.state == kAccLost && got.resp == 0 && got.data == 0;
    bool right = got.addr == (a & addr_mask());
    if (launched) {
        right = right && (done_a || (early && lost));
    } else {
        right = right && (lost || (point.state == kAck && caught && done_a));
    }
    if (!right) {
        char text[240];
        std::snprintf(text, sizeof text,
                      "parked scan: %s (master %s at its launch), answered state %u resp %u data 0x%08x addr 0x%08x "
                      "(ack caught %d)",
                      launched ? "launched" : "launched nothing", launched ? master_name(launch_state) : "-", got.state,
                      got.resp, got.data, got.addr, caught);
        return fail(text);
    }
    if (!check_capture(bench, world.acc(poll_b), kAccDone, 0, word_b, "read B after the reset")) return fail("");
    // Bus log: reads only; A's word at most once for A (never before A issued) and once
    // for a DONE R; B once, last.
    const auto& log = world.port.log;
    const size_t count_a = std::count_if(log.begin(), log.end(), [&](const PortAccess& x) { return x.addr == a; });
    const size_t count_b = std::count_if(log.begin(), log.end(), [&](const PortAccess& x) { return x.addr == b; });
    const size_t for_r = launched && done_a ? 1 : 0;
    const size_t want_lo = (point.state == kIdle || point.state == kIssue ? 0 : 1) + for_r;
    const size_t want_hi = (point.state == kIdle ? 0 : 1) + for_r;
    bool log_right = count_b == 1 && log.back().addr == b && count_a + count_b == log.size() &&
                     count_a >= want_lo && count_a <= want_hi;
    for (const PortAccess& access : log) log_right = log_right && access.we == 0;
    if (!log_right) {
        return fail("bus log: " + std::to_string(count_a) + " accesses to A's word, " + std::to_string(count_b) +
                    " to B, " + std::to_string(log.size()) + " in all (phantom or replay)");
    }
    return SweepResult::kPass;
}

SweepResult rst_sweep_point(const std::string& name, const Clocking& clocking, const SweepPoint& point,
                            std::string* why) {
    World world(name, 61, clocking);
    world.port.grant_lo = world.port.grant_hi = kSweepGrant;
    world.port.resp_lo = world.port.resp_hi = kSweepResp;
    world.port.latency_changed();
    if (!world.start()) {
        *why = world.bench.error();
        return SweepResult::kFail;
    }
    Bench& bench = world.bench;
    bench.check_response_hold = true;
    const bool two_resets = point.state == kFlush || point.state == kResync || point.state == kLost;
    int stage = two_resets ? 0 : 1;
    int count = 0, hold = 0;
    // Launches seen (rises of req_level); the reset is for A, the first one only.
    int launches = 0;
    bool level_was = false;
    bool fired = false, caught = false;
    world.hook = [&]() {
        if (hold > 0) {
            bench.rst = false;
            hold = 0;
            // The reset edge: ack fell at it; the tck side's synchronizer keeps what
            // its rising edges caught before it.
            if (stage == 2 && !fired) {
                fired = true;
                caught = bench.model.ack_sync_first() || bench.model.ack_sync() ||
                         bench.model.access_state() == kAccDone;
            }
            // After the first reset the reset edge itself is the first FLUSH edge.
            if (stage != 1) return;
        }
        if (bench.model.req_level() && !level_was) ++launches;
        level_was = bench.model.req_level();
        if (launches != 1 || stage == 2) return;
        const int now = bench.model.master_state();
        if (stage == 0) {
            if (now == kWaitResp) {
                bench.rst = true;
                hold = 1;
                stage = 1;
            }
            return;
        }
        if (now != point.state || (now == kIdle && !bench.model.req_level())) return;
        if (count++ == point.offset) {
            bench.rst = true;
            hold = 1;
            stage = 2;
        }
    };
    Host& host = world.host();
    const uint32_t a = win_addr(kWinRam, 0x1A0), b = win_addr(kWinRam, 0x1B0);
    const uint32_t word_a = PortModel::initial_word(a), word_b = PortModel::initial_word(b);
    const int wait = world.settle(kSweepGrant + kSweepResp + 2 * (kFlushCycles + 8));
    host.ir_scan(kInsnAccess);
    auto fail = [&](const std::string& what) {
        *why = bench.failed() ? bench.error() : what;
        return SweepResult::kFail;
    };
    if (point.stop_at >= 0) {
        world.access(kOpRead, 0, a, 0, point.stop_at);
        if (point.park) {
            host.push(true);    // Select-DR-Scan
            host.push(false);   // Capture-DR
            host.push(true);    // Exit1-DR
            host.push(false);   // Pause-DR: TCK stops here
        }
        if (!world.run()) return fail("");
        // TCK stopped: the clk side runs on until the rst has met its state.
        for (int cycle = 0; cycle < 400 && !(fired && hold == 0); ++cycle) {
            if (!bench.run_clk(1)) return fail("");
        }
        if (!fired) return SweepResult::kNotReached;
        if (!bench.run_clk(point.restart)) return fail("");
        if (point.park) return rst_sweep_parked(world, point, caught, fail);
        host.idle(wait);
    } else {
        world.access(kOpRead, 0, a, 0, wait);
    }
    const int poll_a = world.access(kOpRead, 0, b, 0, world.settle(kSweepGrant + kSweepResp));
    const int poll_b = world.access(kOpNone, 0, 0, 0);
    if (!world.run()) return fail("");
    if (!fired) return SweepResult::kNotReached;
    // A: DONE with its word only if the reset met it in ACK with the ack caught; else LOST.
    const Captured got_a = world.acc(poll_a);
    const bool done_right = got_a.state == kAccDone && got_a.resp == kRespOkay && got_a.data == word_a;
    const bool lost_right = got_a.state == kAccLost && got_a.resp == 0 && got_a.data == 0;
    const bool may_be_done = point.state == kAck && caught;
    if (got_a.addr != (a & addr_mask()) || !(lost_right || (may_be_done && done_right))) {
        char text[200];
        std::snprintf(text, sizeof text, "read A: state %u resp %u data 0x%08x addr 0x%08x (ack caught %d)",
                      got_a.state, got_a.resp, got_a.data, got_a.addr, caught);
        return fail(text);
    }
    if (point.state == kAck && caught && !done_right) return fail("read A: ack caught, yet not DONE");
    // B, launched after A's answer: DONE with its own word, no overrun.
    if (!check_capture(bench, world.acc(poll_b), kAccDone, 0, word_b, "read B after the reset")) return fail("");
    // Bus log: A at most once (exactly once once granted, never before it issued), B once, last.
    const auto& log = world.port.log;
    const size_t count_a = std::count_if(log.begin(), log.end(), [&](const PortAccess& x) { return x.addr == a; });
    const size_t count_b = std::count_if(log.begin(), log.end(), [&](const PortAccess& x) { return x.addr == b; });
    const size_t want_a_lo = point.state == kIdle || point.state == kIssue ? 0 : 1;
    const size_t want_a_hi = point.state == kIdle ? 0 : 1;
    bool log_right = count_b == 1 && log.back().addr == b && count_a + count_b == log.size() &&
                     count_a >= want_a_lo && count_a <= want_a_hi && (!done_right || count_a == 1);
    for (const PortAccess& access : log) log_right = log_right && access.we == 0;
    if (!log_right) {
        return fail("bus log: " + std::to_string(count_a) + " accesses to A, " + std::to_string(count_b) +
                    " to B, " + std::to_string(log.size()) + " in all (phantom or replay)");
    }
    return SweepResult::kPass;
}

// How the sweep drives TCK around the reset (see SweepPoint).
enum class SweepTck { kRunning, kStopped, kParked };

// rst of the clk side in every master state, swept over the reset cycle in that state;
// with TCK running at `ratio`, or stopped at several points of the handshake (in
// Run-Test/Idle, or parked in Pause-DR before a second Update) and restarted at several
// distances from the reset. Every point must pass; each state must be met by at least
// one point. A `phase_base` >= 0 sets the TCK phase of phase 0 (the random variant).
bool test_rst_sweep(const std::string& name, double ratio, SweepTck tck_mode, int64_t phase_base = -1) {
    const bool stop = tck_mode != SweepTck::kRunning;
    const int64_t base = phase_base >= 0 ? phase_base : 1300 + int64_t(ratio * 700);
    auto clocking_of = [ratio, base](int phase) { return clocking_ratio(ratio, base + phase * 5300); };
    const Clocking clocking = clocking_of(0);
    const std::vector<int> states = {kFlush, kResync, kIdle, kIssue, kWaitResp, kAck, kLost};
    std::vector<SweepPoint> points;
    for (int state : states) {
        // Offsets past a state's end are not reached; ACK and LOST last longest at clk/12.
        int offsets = 6;
        if (state == kFlush) offsets = kFlushCycles;
        if (state == kResync) offsets = 1;
        if (state == kAck || state == kLost) offsets = 48;
        for (int offset = 0; offset < offsets; ++offset) {
            if (!stop) {
                // Running TCK: every offset at five phases of TCK to clk.
                for (int phase = 0; phase < 5; ++phase) points.push_back({state, offset, -1, 0, false, phase});
                continue;
            }
            // Stopped TCK: fewer offsets, each with every stop point and restart distance.
            if (offset > 2 && offset != offsets - 1 && offset % 7 != 0) continue;
            for (int stop_at : {0, 1, 2, 3, 4, 6}) {
                for (int restart : {0, 4, 8, 9, 10, 11, 12, 15, 17, 19, 30}) {
                    points.push_back({state, offset, stop_at, restart, tck_mode == SweepTck::kParked, 0});
                }
            }
        }
    }
    int passed = 0, not_reached = 0;
    std::vector<int> met(kLost + 1, 0);
    std::vector<std::string> failures;
    for (const SweepPoint& point : points) {
        char label[160];
        std::string tck = "running";
        if (point.stop_at >= 0) {
            tck = "stopped " + std::to_string(point.stop_at) + " cycles after the launch" +
                  (point.park ? " and parked in Pause-DR" : "") + ", restarted " + std::to_string(point.restart) +
                  " clk after rst";
        }
        std::snprintf(label, sizeof label, "%s: rst at %s+%d, TCK %s, phase %d", name.c_str(),
                      master_name(point.state), point.offset, tck.c_str(), point.phase);
        std::string why;
        const SweepResult result = rst_sweep_point(label, clocking_of(point.phase), point, &why);
        if (result == SweepResult::kNotReached) {
            ++not_reached;
            continue;
        }
        ++met[point.state];
        if (result == SweepResult::kPass) {
            ++passed;
        } else {
            failures.push_back(std::string(label) + ": " + why);
        }
    }
    std::printf("%s: %s (phase 0), %d points run, %d passed, %d failed, %d not reached (the state ended first)\n",
                name.c_str(), clocking.name().c_str(), passed + int(failures.size()), passed, int(failures.size()),
                not_reached);
    for (int state : states) std::printf("  %-9s met by %d points\n", master_name(state), met[state]);
    for (size_t i = 0; i < failures.size() && i < 40; ++i) std::printf("  %s\n", failures[i].c_str());
    bool all_met = true;
    for (int state : states) {
        if (met[state] == 0) {
            std::printf("%s: FAIL, no point met the master in %s\n", name.c_str(), master_name(state));
            all_met = false;
        }
    }
    return failures.empty() && all_met;
}

// ---------------------------------------------------------------- random

// Random scans of every register with random idle (overruns included), STATUS clears,
// Pause-DR visits, random port latency and answers, rst pulses, Test-Logic-Reset and
// TRST*: the model checks TDO and the master port throughout.
bool test_random_ops(const std::string& variant, bool hold_check = false) {
    World world("random_ops_" + variant, 71, clocking_for(variant, 71));
    std::mt19937_64 rng(71 + g_run_options.seed);
    PortModel& port = world.port;
    port.grant_lo = 0;
    port.grant_hi = 6;
    port.resp_lo = 1;
    port.resp_hi = 8;
    port.timeout_cycles = 30;
    port.latency_changed();
    if (!world.start()) return false;
    Bench& bench = world.bench;
    bench.check_response_hold = hold_check;
    Host& host = world.host();
    uint64_t overruns = 0, lost = 0;
    bool was_overrun = false;
    uint32_t was_state = kAccNone;
    bench.on_tck_fall = [&]() {
        if (bench.model.overrun() && !was_overrun) ++overruns;
        if (bench.model.access_state() == kAccLost && was_state != kAccLost) ++lost;
        was_overrun = bench.model.overrun();
        was_state = bench.model.access_state();
    };
    // rst pulses at random clk cycles, so some land in mid-access.
    int rst_hold = 0;
    world.hook = [&]() {
        if (rst_hold > 0) {
            if (--rst_hold == 0) bench.rst = false;
        } else if (rng() % 3000 == 0) {
            bench.rst = true;
            rst_hold = 1 + int(rng() % 3);
        }
    };
    uint32_t insn = kInsnIdcode;
    const uint32_t windows[] = {kWinRam, kWinRam, kWinRam, kWinRegs, kWinDecode, kWinTimeout};
    for (int round = 0; round < 300; ++round) {
        const int ops = 8 + int(rng() % 12);
        for (int i = 0; i < ops; ++i) {
            const uint32_t pick = uint32_t(rng() % 24);
            if (pick < 2) {
                insn = uint32_t(rng() % 32);
                host.ir_scan(insn);
            } else if (pick < 5) {
                insn = kInsnAccess;
                host.ir_scan(insn);
            } else if (pick < 7) {
                insn = kInsnStream;
                host.ir_scan(insn);
            } else if (pick == 7) {
                insn = kInsnStatus;
                host.ir_scan(insn);
                host.dr_scan(rng() & 0xBF, kLenStatus);
            } else {
                const uint32_t addr = win_addr(windows[rng() % 6], uint32_t(rng() % 256));
                const uint32_t op = (rng() % 5 == 0) ? uint32_t(rng() % 4) : (rng() & 1) ? kOpRead : kOpWrite;
                const u128 bits = insn == kInsnStatus ? u128(rng() & 0xBF)
                                                      : access_value(op, uint32_t(rng() % 16), addr, uint32_t(rng()));
                // The register length follows the instruction; now and then a scan is
                // cut short or overlong, or visits Pause-DR.
                int scan_len = dr_length(insn);
                if (rng() % 12 == 0) scan_len = 1 + int(rng() % 80);
                host.dr_scan(bits, scan_len, (rng() % 8 == 0) ? int(rng() % scan_len) : -1);
            }
            host.idle(int(rng() % 5));
        }
        const uint32_t event = uint32_t(rng() % 12);
        if (event == 0) {
            host.reset_tap(5);
            insn = kInsnIdcode;
        }
        if (!world.run()) return false;
        if (event == 1) {
            if (!bench.run_clk(rng() % 40)) return false;
            bench.set_trst_n(false);
            if (!bench.run_clk(1 + rng() % 5)) return false;
            bench.set_trst_n(true);
            host.state = kTestLogicReset;
            host.reset_tap(5);
            insn = kInsnIdcode;
        } else if (event == 2) {
            if (!bench.run_clk(rng() % 100)) return false;
        }
    }
    world.hook = nullptr;
    bench.rst = false;
    if (!world.run()) return false;
    std::printf("random_ops_%s: %llu tck cycles, %zu accesses at the port, %llu overruns, %llu LOST, %s\n",
                variant.c_str(), (unsigned long long)bench.tck_cycles, port.log.size(), (unsigned long long)overruns,
                (unsigned long long)lost, bench.clocking.name().c_str());
    return expect(bench, port.log.size() > 500 && overruns > 0 && lost > 0,
                  "random run made too few accesses, or no overrun or LOST answer");
}

// ---------------------------------------------------------------- core-reset request

// The request as the tck side must hold it, from the test's own scans (the SYSCTL
// table, TRST*, Test-Logic-Reset), and the port rule of section "Core-reset request":
// core_rst_req after each clk edge is the request at the clk edge before (two flops
// that rst does not touch), so it follows a change at the second clk edge after it.
class RequestWatch {
public:
    explicit RequestWatch(World& world) : world_(world) {}
    // The script: the request the test expects after each SYSCTL Update, in order.
    bool planned = false;
    void plan(bool set, bool clear) {
        if (set && !clear) planned = true;
        if (clear && !set) planned = false;
        updates_.push_back(planned);
    }
    void plan_reset() { planned = false; }
    // Called after every falling tck edge.
    void tck_fall() {
        Bench& bench = world_.bench;
        if (bench.model.tap_rst()) return;
        const int state = bench.model.tap_state();
        if (state == kTestLogicReset) change(false);
        if (state == kUpdateDr && bench.model.instruction() == kInsnSysctl) {
            if (updates_.empty()) {
                bench.fail("a SYSCTL Update the test did not plan");
                return;
            }
            change(updates_.front());
            updates_.pop_front();
        }
    }
    void trst(bool trst_n) {
        world_.bench.set_trst_n(trst_n);
        if (!trst_n) change(false);
    }
    // Called after every clk edge.
    void clk_edge() {
        Bench& bench = world_.bench;
        const bool port = world_.dut->master().core_rst_req;
        if (primed_ && port != sampled_) {
            bench.fail(std::string("core_rst_req ") + (port ? "1" : "0") + " is not the request at the clk edge before (" +
                       (sampled_ ? "1" : "0") + ")");
        }
        if (primed_ && port != last_port_) {
            ++port_changes;
            const double latency = double(bench.now - event_time_) / double(bench.clocking.clk_period);
            latency_min = std::min(latency_min, latency);
            latency_max = std::max(latency_max, latency);
        }
        sampled_ = request_;
        last_port_ = port;
        primed_ = true;
    }
    bool request() const { return request_; }
    bool all_updates_seen() const { return updates_.empty(); }
    uint64_t changes = 0, port_changes = 0;
    double latency_min = 1e9, latency_max = 0;
    // The latency table: more than 1 C, at most 2 C (no crossing delay in simulation).
    bool latency_ok() const { return port_changes == 0 || (latency_min > 1.0 && latency_max <= 2.0); }
    std::string summary() const {
        char text[160];
        std::snprintf(text, sizeof text, "%llu request changes, %llu at the port, latency %.2f to %.2f clk periods",
                      (unsigned long long)changes, (unsigned long long)port_changes,
                      port_changes ? latency_min : 0.0, latency_max);
        return text;
    }

private:
    void change(bool value) {
        if (value != request_) {
            ++changes;
            event_time_ = world_.bench.now;
        }
        request_ = value;
    }
    World& world_;
    std::deque<bool> updates_;
    bool request_ = false;
    bool sampled_ = false;
    bool last_port_ = false;
    bool primed_ = false;
    int64_t event_time_ = 0;
};

// A SYSCTL scan with the two low bits and, in the ignored bits, `junk`; the watch is told.
int sysctl_scan(World& world, RequestWatch& watch, bool set, bool clear, uint32_t junk = 0) {
    const int scan = world.host().dr_scan((junk & 0xFFFCu) | sysctl_value(set, clear), kLenSysctl);
    watch.plan(set, clear);
    return scan;
}

void watch_hooks(World& world, RequestWatch& watch, std::function<void()> clk_extra = nullptr,
                 std::function<void()> fall_extra = nullptr) {
    world.hook = [&watch, clk_extra]() {
        watch.clk_edge();
        if (clk_extra) clk_extra();
    };
    world.bench.on_tck_fall = [&watch, fall_extra]() {
        watch.tck_fall();
        if (fall_extra) fall_extra();
    };
}

bool watch_done(World& world, RequestWatch& watch, const std::string& name) {
    std::printf("%s: %s\n", name.c_str(), watch.summary().c_str());
    if (!expect(world.bench, watch.all_updates_seen(), "planned SYSCTL Updates not all seen")) return false;
    return expect(world.bench, watch.latency_ok(), "core_rst_req latency outside the latency table");
}

// Requests and clears with every combination of the two bits and random ignored bits
// (all ones among them), ACCESS reads in between: the capture shows the request,
// core_rst_req follows at the second clk edge after each Update-DR, and the accesses
// are untouched by it.
bool test_sysctl_set_clear(const std::string& variant) {
    const std::string name = "sysctl_set_clear_" + variant;
    World world(name, 91, clocking_for(variant, 91));
    world.port.grant_hi = 3;
    world.port.resp_lo = 1;
    world.port.resp_hi = 4;
    world.port.latency_changed();
    if (!world.start()) return false;
    RequestWatch watch(world);
    watch_hooks(world, watch);
    Host& host = world.host();
    std::mt19937_64 rng(91 + g_run_options.seed);
    struct Step {
        bool before;
        int scan;
    };
    std::vector<Step> steps;
    std::vector<int> reads;
    const bool fixed[][2] = {{1, 0}, {0, 0}, {1, 1}, {0, 1}, {1, 1}, {0, 0}, {1, 0}, {1, 0}, {0, 1}, {0, 1}};
    host.ir_scan(kInsnSysctl);
    for (int i = 0; i < 60; ++i) {
        const bool set = i < 10 ? fixed[i][0] : bool(rng() & 1);
        const bool clear = i < 10 ? fixed[i][1] : bool(rng() & 1);
        // A scan of all ones now and then: a floating, pulled-up TDI.
        const uint32_t junk = (set && clear && (rng() & 1)) ? 0xFFFF : uint32_t(rng());
        const bool before = watch.planned;
        steps.push_back({before, sysctl_scan(world, watch, set, clear, junk)});
        host.idle(int(rng() % 7));
        if (i % 8 == 7) {
            host.ir_scan(kInsnAccess);
            reads.push_back(world.access(kOpRead, 0, win_addr(kWinRam, uint32_t(i)), 0, world.settle(8)));
            host.ir_scan(kInsnSysctl);
        }
    }
    host.ir_scan(kInsnAccess);
    const int poll = world.access(kOpNone, 0, 0, 0);
    if (!world.run() || !world.bench.run_clk(8)) return false;
    for (size_t i = 0; i < steps.size(); ++i) {
        const SysctlBits got = decode_sysctl(uint32_t(world.host().result(steps[i].scan)));
        if (got.core_reset != steps[i].before || got.other != 0) {
            return world.bench.fail("SYSCTL capture " + std::to_string(i) + ": request " +
                                    std::to_string(got.core_reset) + ", expected " + std::to_string(steps[i].before) +
                                    ", bits 7:1 " + hex(got.other));
        }
    }
    // Each read reports DONE at the next read (or the poll); none is lost or refused.
    for (size_t i = 0; i < reads.size(); ++i) {
        const Captured got = world.acc(i + 1 < reads.size() ? reads[i + 1] : poll);
        const uint32_t addr = win_addr(kWinRam, uint32_t(8 * i + 7)) & addr_mask();
        if (!check_capture(world.bench, got, kAccDone, 0, PortModel::initial_word(addr), "read " + std::to_string(i))) {
            return false;
        }
    }
    if (!expect(world.bench, world.port.log.size() == reads.size(), "bring-up accesses from SYSCTL scans")) {
        return false;
    }
    if (!expect(world.bench, watch.port_changes == watch.changes && watch.changes >= 6,
                "core_rst_req changes differ from the request's")) {
        return false;
    }
    return watch_done(world, watch, name);
}

// TRST* (with TCK stopped, or running) and Test-Logic-Reset by five TMS-high edges
// while the core is held and an access is in flight: the request clears,
// core_rst_req falls at the second clk edge, tap_reset sets, the access is lost (NONE)
// and was performed at most once.
enum class TapResetKind { kTrstStopped, kTrstRunning, kTlr };

bool test_sysctl_reset_held(const std::string& name, TapResetKind kind, const std::string& variant) {
    World world(name + "_" + variant, 93, clocking_for(variant, 93));
    world.port.resp_lo = world.port.resp_hi = 60;
    world.port.latency_changed();
    if (!world.start()) return false;
    Bench& bench = world.bench;
    RequestWatch watch(world);
    int falls_after_launch = -1;
    watch_hooks(world, watch, nullptr, [&]() {
        if (falls_after_launch < 0 && bench.model.req_level()) falls_after_launch = 0;
        if (falls_after_launch < 0) return;
        ++falls_after_launch;
        if (kind == TapResetKind::kTrstRunning) {
            if (falls_after_launch == 3) watch.trst(false);
            if (falls_after_launch == 12) watch.trst(true);
        }
    });
    Host& host = world.host();
    const uint32_t addr = win_addr(kWinRam, 0x5C);
    host.ir_scan(kInsnStatus);
    world.status(1u << kStatTapReset);
    host.ir_scan(kInsnSysctl);
    sysctl_scan(world, watch, true, false);
    host.idle(3);
    if (!world.run() || !bench.run_clk(4)) return false;
    if (!expect(bench, world.dut->master().core_rst_req, "core_rst_req not set by the request")) return false;
    host.ir_scan(kInsnAccess);
    world.access(kOpWrite, 0xF, addr, 0xC0DEC0DE, 0);
    if (kind == TapResetKind::kTlr) {
        host.reset_tap(5);
        watch.plan_reset();
    }
    if (kind == TapResetKind::kTrstRunning) {
        host.idle(24);
        watch.plan_reset();
    }
    if (!world.run()) return false;
    if (kind == TapResetKind::kTrstStopped) {
        for (int i = 0; i < 200 && bench.model.master_state() != kWaitResp; ++i) {
            if (!bench.run_clk(1)) return false;
        }
        if (!expect(bench, bench.model.master_state() == kWaitResp, "master not in WAIT_RESP")) return false;
        watch.trst(false);
        watch.plan_reset();
        if (!bench.run_clk(9)) return false;
        watch.trst(true);
    }
    if (kind != TapResetKind::kTlr) {
        host.state = kTestLogicReset;
        host.reset_tap(5);
    }
    if (!bench.run_clk(6)) return false;
    if (!expect(bench, !world.dut->master().core_rst_req, "core_rst_req still high after the TAP reset")) return false;
    host.idle(world.settle(60));
    host.ir_scan(kInsnStatus);
    const int st = world.status(0);
    host.ir_scan(kInsnSysctl);
    const int sc = sysctl_scan(world, watch, false, false);
    host.ir_scan(kInsnAccess);
    const int poll = world.access(kOpRead, 0, addr, 0, world.settle(60));
    const int read = world.access(kOpNone, 0, 0, 0);
    if (!world.run()) return false;
    const StatusBits stat = world.stat(st);
    if (!expect(bench, stat.tap_reset && stat.count == 0 && !stat.busy, "STATUS after the TAP reset")) return false;
    if (!expect(bench, !decode_sysctl(uint32_t(world.host().result(sc))).core_reset, "SYSCTL shows the request")) {
        return false;
    }
    if (!check_capture(bench, world.acc(poll), kAccNone, 0, 0, "previous access after the TAP reset")) return false;
    const Captured got = world.acc(read);
    if (!expect(bench, got.state == kAccDone && (got.data == 0xC0DEC0DE || got.data == PortModel::initial_word(addr)),
                "read after the TAP reset")) {
        return false;
    }
    const size_t writes = std::count_if(world.port.log.begin(), world.port.log.end(),
                                        [](const PortAccess& access) { return access.we != 0; });
    if (!expect(bench, writes <= 1 && (writes == 1) == (got.data == 0xC0DEC0DE), "phantom or replayed write")) {
        return false;
    }
    return watch_done(world, watch, name + "_" + variant);
}

// rst pulses in every master state, the request held and the request clear, accesses
// running: core_rst_req never changes (the watch checks it at every clk edge).
bool test_sysctl_rst_sweep() {
    // FLUSH, RESYNC and LOST follow a reset: a reset in WAIT_RESP that no target counts
    // leads there while the request waits.
    const std::vector<int> targets = {kIdle, kIssue, kWaitResp, kAck, kFlush, kResync, kLost};
    for (const bool held : {true, false}) {
        World world(std::string("sysctl_rst_sweep ") + (held ? "held" : "clear"), 95, clocking_for("rand", 95));
        world.port.grant_hi = 3;
        world.port.resp_lo = 2;
        world.port.resp_hi = 6;
        world.port.latency_changed();
        if (!world.start()) return false;
        Bench& bench = world.bench;
        RequestWatch watch(world);
        std::vector<int> met(kLost + 1, 0);
        size_t next = 0;
        int hold = 0;
        std::mt19937_64 rng(95 + g_run_options.seed);
        bool armed = false;
        watch_hooks(world, watch, [&]() {
            if (!armed) return;
            if (hold > 0) {
                if (--hold == 0) bench.rst = false;
                return;
            }
            const int state = bench.model.master_state();
            const int target = targets[next % targets.size()];
            const bool after_reset = target == kFlush || target == kResync || target == kLost;
            if (state == target && (after_reset || rng() % 3 == 0)) {
                ++met[state];
                ++next;
                bench.rst = true;
                hold = 1 + int(rng() % 3);
            } else if (after_reset && state == kWaitResp) {
                bench.rst = true;
                hold = 1;
            }
        });
        Host& host = world.host();
        host.ir_scan(kInsnSysctl);
        sysctl_scan(world, watch, held, !held);
        host.idle(4);
        if (!world.run() || !bench.run_clk(4)) return false;
        if (!expect(bench, world.dut->master().core_rst_req == held, "request not as set")) return false;
        armed = true;
        const uint64_t changes_before = watch.port_changes;
        host.ir_scan(kInsnAccess);
        for (int round = 0; round < 400 && next < 3 * targets.size(); ++round) {
            for (int i = 0; i < 4; ++i) {
                world.access(kOpRead, 0, win_addr(kWinRam, uint32_t(rng() % 64)), 0, int(rng() % 12));
            }
            if (!world.run()) return false;
            if (!bench.run_clk(rng() % 30)) return false;
        }
        armed = false;
        bench.rst = false;
        if (!bench.run_clk(40)) return false;
        std::string counts;
        for (int state : targets) counts += " " + std::string(master_name(state)) + " " + std::to_string(met[state]);
        std::printf("sysctl_rst_sweep %s: rst met%s\n", held ? "held" : "clear", counts.c_str());
        for (int state : targets) {
            if (met[state] == 0) return bench.fail(std::string("no rst met the master in ") + master_name(state));
        }
        if (!expect(bench, world.dut->master().core_rst_req == held && watch.port_changes == changes_before,
                    "core_rst_req changed across rst")) {
            return false;
        }
        if (!watch_done(world, watch, held ? "sysctl_rst_sweep held" : "sysctl_rst_sweep clear")) return false;
    }
    return true;
}

// The bench drives rst from core_rst_req: the request holds and the clk side stays in
// reset (an access launched meanwhile never reaches the port); clearing the request
// releases rst, the master leaves it through FLUSH and RESYNC, answers that access
// LOST, and the next access is DONE.
bool test_sysctl_into_rst() {
    World world("sysctl_into_rst", 97, clocking_for("r5", 97));
    if (!world.start()) return false;
    Bench& bench = world.bench;
    RequestWatch watch(world);
    uint64_t rst_cycles = 0;
    std::vector<int> states_after;
    bool released = false;
    watch_hooks(world, watch, [&]() {
        const bool request = world.dut->master().core_rst_req;
        if (bench.rst && !request) released = true;
        bench.rst = request;
        if (request) ++rst_cycles;
        if (released && states_after.size() < 40) states_after.push_back(bench.model.master_state());
    });
    Host& host = world.host();
    const uint32_t addr = win_addr(kWinRam, 0x3E);
    host.ir_scan(kInsnSysctl);
    sysctl_scan(world, watch, true, false);
    host.idle(10);
    host.ir_scan(kInsnAccess);
    world.access(kOpWrite, 0xF, addr, 0x600DF00D, 40);
    host.ir_scan(kInsnSysctl);
    const int held = sysctl_scan(world, watch, false, false);
    host.idle(40);
    if (!world.run()) return false;
    if (!expect(bench, bench.rst && world.dut->master().core_rst_req && bench.model.master_state() == kFlush,
                "the clk side is not held in reset by the request")) {
        return false;
    }
    if (!expect(bench, world.port.log.empty(), "an access reached the port while the clk side was in reset")) {
        return false;
    }
    sysctl_scan(world, watch, false, true);
    host.idle(world.settle(3) + 12);
    host.ir_scan(kInsnAccess);
    const int poll = world.access(kOpRead, 0, addr, 0, world.settle(3));
    const int read = world.access(kOpNone, 0, 0, 0);
    if (!world.run()) return false;
    if (!expect(bench, decode_sysctl(uint32_t(host.result(held))).core_reset, "SYSCTL does not show the request")) {
        return false;
    }
    if (!expect(bench, released && !bench.rst, "clearing the request did not release rst")) return false;
    // FLUSH for 16 cycles from the release, then RESYNC, then LOST (the write was waiting).
    // The first entry is the last edge with rst high.
    bool order = states_after.size() >= size_t(kFlushCycles + 2);
    for (int i = 0; order && i < kFlushCycles; ++i) order = states_after[i] == kFlush;
    if (order) {
        order = states_after[kFlushCycles] == kResync && states_after[kFlushCycles + 1] == kLost;
    }
    if (!expect(bench, order, "the master did not leave reset through FLUSH and RESYNC")) return false;
    if (!check_capture(bench, world.acc(poll), kAccLost, 0, 0, "access launched while held in reset")) return false;
    if (!check_capture(bench, world.acc(read), kAccDone, 0, PortModel::initial_word(addr), "read after the release")) {
        return false;
    }
    if (!expect(bench, world.port.log.size() == 1 && world.port.log[0].we == 0, "phantom access at the port")) {
        return false;
    }
    std::printf("sysctl_into_rst: clk side held in reset %llu cycles\n", (unsigned long long)rst_cycles);
    return watch_done(world, watch, "sysctl_into_rst");
}

// ---------------------------------------------------------------- system status

// sys_status changed at random times, from the clk domain and at tck edges: every
// SYSCTL and STATUS capture shows the levels that were stable before rising tck edge
// m - 2, with m the capture edge (section "System status": a level stable before edge
// k is captured at edge k + 2 or later), zero above SYS_STATUS_W.
bool test_sys_status(const std::string& variant) {
    const std::string name = "sys_status_" + variant;
    World world(name, 99, clocking_for(variant, 99));
    Bench& bench = world.bench;
    bench.status_period = 3;
    if (!world.start()) return false;
    std::mt19937_64 rng(99 + g_run_options.seed);
    struct Capture {
        uint64_t edge;
        uint32_t instruction;
    };
    std::vector<Capture> captures;
    int last_fall_state = -1;
    bench.on_tck_fall = [&]() {
        if (last_fall_state == kCaptureDr) captures.push_back({bench.tck_cycles, bench.model.instruction()});
        last_fall_state = bench.model.tap_state();
        if (rng() % 4 == 0) bench.set_sys_status(uint32_t(rng()));
    };
    Host& host = world.host();
    struct Scan {
        int scan;
        uint32_t instruction;
    };
    std::vector<Scan> scans;
    for (int i = 0; i < 240; ++i) {
        const uint32_t insn = (i / 6) % 2 ? kInsnStatus : kInsnSysctl;
        if (i % 6 == 0) host.ir_scan(insn);
        scans.push_back({host.dr_scan(0, dr_length(insn), (rng() % 6 == 0) ? int(rng() % 8) : -1), insn});
        host.idle(int(rng() % 4));
    }
    if (!world.run()) return false;
    // The IR scans' Capture-DR? None: an IR scan passes Select-DR-Scan only.
    if (!expect(bench, captures.size() == scans.size(), "captures seen: " + std::to_string(captures.size()))) {
        return false;
    }
    auto levels_at = [&](uint64_t edge) {
        uint32_t levels = 0;
        for (const auto& change : bench.status_changes) {
            if (change.tck_edges + 1 <= edge) levels = change.levels;
        }
        return levels;
    };
    const uint32_t mask = (1u << world.params.sys_status_w) - 1u;
    int differing = 0;
    uint32_t previous = ~0u;
    for (size_t i = 0; i < scans.size(); ++i) {
        const uint32_t bits = uint32_t(host.result(scans[i].scan));
        const uint32_t got = scans[i].instruction == kInsnStatus ? decode_status(bits).sys_status
                                                                 : decode_sysctl(bits).sys_status;
        const uint32_t want = levels_at(captures[i].edge - 2) & mask;
        if (captures[i].instruction != scans[i].instruction || got != want) {
            char text[200];
            std::snprintf(text, sizeof text, "capture %zu (%s) at tck edge %llu: sys_status 0x%02x, expected 0x%02x",
                          i, scans[i].instruction == kInsnStatus ? "STATUS" : "SYSCTL",
                          (unsigned long long)captures[i].edge, got, want);
            return bench.fail(text);
        }
        if (got != previous) ++differing;
        previous = got;
    }
    std::printf("%s: %zu captures, %d changes between captures, %zu level changes, SYS_STATUS_W %d\n", name.c_str(),
                scans.size(), differing, bench.status_changes.size(), world.params.sys_status_w);
    return expect(bench, differing > 20, "too few status changes seen");
}

// busy from its own flop: it rises at the edge that raises m_dbg_req, is high whenever
// m_dbg_req is, is high after every rst edge, and is low in IDLE (checked with the
// port's outputs alone, beside the model's edge-by-edge comparison).
bool test_busy_timing(const std::string& variant) {
    World world("busy_timing_" + variant, 101, clocking_for(variant, 101));
    world.port.grant_hi = 5;
    world.port.resp_lo = 1;
    world.port.resp_hi = 7;
    world.port.latency_changed();
    if (!world.start()) return false;
    Bench& bench = world.bench;
    std::mt19937_64 rng(101 + g_run_options.seed);
    MasterOut last = world.dut->master();
    bool rst_before = false;
    uint64_t rises = 0, falls = 0;
    int hold = 0;
    world.hook = [&]() {
        const MasterOut now = world.dut->master();
        if (now.req && !last.req && !(now.busy && !last.busy)) bench.fail("m_dbg_req rose without busy rising");
        if (now.req && !now.busy) bench.fail("m_dbg_req high with busy low");
        if (rst_before && !now.busy) bench.fail("busy low after an rst edge");
        if (!now.busy && last.busy) ++falls;
        if (now.busy && !last.busy) ++rises;
        rst_before = bench.rst_applied();
        last = now;
        if (hold > 0) {
            if (--hold == 0) bench.rst = false;
        } else if (rng() % 2500 == 0) {
            bench.rst = true;
            hold = 1 + int(rng() % 2);
        }
    };
    Host& host = world.host();
    host.ir_scan(kInsnAccess);
    for (int i = 0; i < 120; ++i) world.access(kOpRead, 0, win_addr(kWinRam, uint32_t(i)), 0, int(rng() % 16));
    if (!world.run()) return false;
    world.hook = nullptr;
    bench.rst = false;
    if (!bench.run_clk(60)) return false;
    if (!expect(bench, !world.dut->master().busy && rises > 60 && falls == rises, "busy did not return low")) {
        return false;
    }
    std::printf("busy_timing_%s: busy rose %llu times\n", variant.c_str(), (unsigned long long)rises);
    return true;
}

// A STREAM Update with no template since the TAP reset launches nothing and sets no flag:
// straight after TRST*, after TRST* that follows an ACCESS write, and after
// Test-Logic-Reset that follows one.
bool test_stream_no_template(const std::string& variant) {
    World world("stream_no_template_" + variant, 103, clocking_for(variant, 103));
    if (!world.start()) return false;
    Bench& bench = world.bench;
    Host& host = world.host();
    const uint32_t a = win_addr(kWinRam, 0x40), b = win_addr(kWinRam, 0x50);
    std::vector<int> streams, statuses;
    host.ir_scan(kInsnStream);
    streams.push_back(world.stream(0x11111111, 20));
    host.ir_scan(kInsnStatus);
    statuses.push_back(world.status(0));
    host.ir_scan(kInsnAccess);
    world.access(kOpWrite, 0xF, a, 0x22222222, world.settle(3));
    if (!world.run()) return false;
    bench.set_trst_n(false);
    if (!bench.run_clk(6)) return false;
    bench.set_trst_n(true);
    host.state = kTestLogicReset;
    host.reset_tap(5);
    host.ir_scan(kInsnStream);
    streams.push_back(world.stream(0x33333333, 20));
    host.ir_scan(kInsnStatus);
    statuses.push_back(world.status(0));
    host.ir_scan(kInsnAccess);
    world.access(kOpWrite, 0xF, b, 0x44444444, world.settle(3));
    host.reset_tap(5);
    host.ir_scan(kInsnStream);
    streams.push_back(world.stream(0x55555555, 20));
    host.ir_scan(kInsnStatus);
    statuses.push_back(world.status(0));
    host.ir_scan(kInsnAccess);
    const int poll = world.access(kOpNone, 0, 0, 0);
    if (!world.run()) return false;
    for (size_t i = 0; i < streams.size(); ++i) {
        if (!check_capture(bench, world.str(streams[i]), kAccNone, 0, 0, "STREAM capture after the reset " +
                                                                             std::to_string(i))) {
            return false;
        }
        const StatusBits stat = world.stat(statuses[i]);
        if (!expect(bench, !stat.overrun && !stat.busy && stat.count == 0 && !stat.error,
                    "STATUS after a STREAM Update with no template, case " + std::to_string(i))) {
            return false;
        }
    }
    if (!check_capture(bench, world.acc(poll), kAccNone, 0, 0, "previous access after the last STREAM")) {
        return false;
    }
    const auto& log = world.port.log;
    return expect(bench, log.size() == 2 && log[0].addr == (a & addr_mask()) && log[1].addr == (b & addr_mask()),
                  "a STREAM Update with no template reached the port (" + std::to_string(log.size()) +
                      " accesses)");
}

const std::vector<std::string> kVariants = {"r4", "r5", "r8", "rand"};

struct Registrations {
    Registrations() {
        registry()["idcode_random_state"] = test_idcode_random_state;
        registry()["ir_capture"] = test_ir_capture;
        registry()["bypass"] = test_bypass;
        registry()["bypass_all_codes"] = test_bypass_all_codes;
        registry()["dr_lengths"] = test_dr_lengths;
        registry()["overrun_stream"] = test_overrun_stream;
        registry()["stream_wrap"] = test_stream_wrap;
        registry()["stream_phase_sweep"] = test_stream_phase_sweep;
        registry()["rst_ack_slow_tck"] = test_rst_ack_slow_tck;
        registry()["rst_ack_tck_restart"] = test_rst_ack_tck_restart;
        // rst of the clk side in every master state, TCK at clk/4, clk/5 and clk/12, running,
        // stopped in Run-Test/Idle, or parked in Pause-DR before the next Update.
        for (const auto& ratio : {std::make_pair(std::string("r4"), 4.0), std::make_pair(std::string("r5"), 5.0),
                                  std::make_pair(std::string("r12"), 12.0)}) {
            const std::string tag = ratio.first;
            const double value = ratio.second;
            registry()["rst_sweep_" + tag] = [tag, value] {
                return test_rst_sweep("rst_sweep_" + tag, value, SweepTck::kRunning);
            };
            registry()["rst_sweep_stop_" + tag] = [tag, value] {
                return test_rst_sweep("rst_sweep_stop_" + tag, value, SweepTck::kStopped);
            };
            registry()["rst_sweep_park_" + tag] = [tag, value] {
                return test_rst_sweep("rst_sweep_park_" + tag, value, SweepTck::kParked);
            };
        }
        // The same sweeps at a random ratio from clk/4 to clk/12 and a random phase (fixed seed).
        for (const SweepTck mode : {SweepTck::kRunning, SweepTck::kStopped, SweepTck::kParked}) {
            const std::string kind = mode == SweepTck::kRunning ? "" : mode == SweepTck::kStopped ? "stop_" : "park_";
            const std::string test_name = "rst_sweep_" + kind + "rand";
            registry()[test_name] = [test_name, mode] {
                std::mt19937_64 rng(4099 + g_run_options.seed);
                const double ratio = 4.0 + double(rng() % 8000) / 1000.0;
                const int64_t phase = int64_t(rng() % 79000) + 700;
                return test_rst_sweep(test_name, ratio, mode, phase);
            };
        }
        // Port answering in 3 cycles (the guard's bound): the measured target at clk/4.
        registry()["stream_load_r4"] = [] { return test_stream_load("r4", 0, 3, 3); };
        registry()["stream_load_r5"] = [] { return test_stream_load("r5", 0, 3, 3); };
        registry()["stream_load_r8"] = [] { return test_stream_load("r8", 2, 1, 6); };
        // The specification's margin: N = 2 also covers a port answering in 4 cycles.
        registry()["stream_load_r4_l4"] = [] { return test_stream_load("r4_l4", 0, 4, 4); };
        registry()["stream_load_rand"] = [] { return test_stream_load("rand", 0, 1, 3); };
        for (const std::string& variant : kVariants) {
            registry()["tap_walk_" + variant] = [variant] { return test_tap_walk(variant); };
            registry()["access_basic_" + variant] = [variant] { return test_access_basic(variant); };
            registry()["random_ops_" + variant] = [variant] { return test_random_ops(variant); };
        }
        // The random run with the response hold check of the bench, at clk/4, clk/8 and
        // clk/12 (slower than the limit, so legal).
        for (const std::string& variant : {std::string("r4"), std::string("r8"), std::string("r12")}) {
            registry()["random_ops_hold_" + variant] = [variant] { return test_random_ops(variant, true); };
        }
        // The core-reset request, the system status and busy (release 1.0).
        for (const std::string& variant : kVariants) {
            registry()["sysctl_set_clear_" + variant] = [variant] { return test_sysctl_set_clear(variant); };
        }
        for (const std::string& variant : {std::string("r4"), std::string("rand")}) {
            registry()["sysctl_trst_held_" + variant] = [variant] {
                return test_sysctl_reset_held("sysctl_trst_held", TapResetKind::kTrstStopped, variant) &&
                       test_sysctl_reset_held("sysctl_trst_held_running", TapResetKind::kTrstRunning, variant);
            };
            registry()["sysctl_tlr_held_" + variant] = [variant] {
                return test_sysctl_reset_held("sysctl_tlr_held", TapResetKind::kTlr, variant);
            };
            registry()["sys_status_" + variant] = [variant] { return test_sys_status(variant); };
            registry()["busy_timing_" + variant] = [variant] { return test_busy_timing(variant); };
            registry()["stream_no_template_" + variant] = [variant] { return test_stream_no_template(variant); };
        }
        registry()["sysctl_rst_sweep"] = test_sysctl_rst_sweep;
        registry()["sysctl_into_rst"] = test_sysctl_into_rst;
        for (const std::string& variant : {std::string("r4"), std::string("rand")}) {
            registry()["overrun_update_" + variant] = [variant] { return test_overrun_update(variant); };
            registry()["rst_in_issue_" + variant] = [variant] { return test_rst_in_issue(variant); };
            registry()["rst_in_wait_" + variant] = [variant] { return test_rst_in_wait(variant); };
            registry()["rst_in_ack_" + variant] = [variant] { return test_rst_in_ack(variant); };
            registry()["rst_stale_response_" + variant] = [variant] { return test_rst_stale_response(variant); };
            registry()["tlr_mid_access_" + variant] = [variant] { return test_tlr_mid_access(variant); };
            registry()["trst_mid_access_" + variant] = [variant] { return test_trst_mid_access(variant, false); };
            registry()["trst_at_launch_" + variant] = [variant] { return test_trst_mid_access(variant, true); };
            registry()["trst_during_scan_" + variant] = [variant] { return test_trst_during_scan(variant); };
            registry()["trst_release_" + variant] = [variant] { return test_trst_release(variant); };
        }
    }
};
Registrations g_registrations;

}  // namespace

}  // namespace jtag
