// Tests of kite_jtag with kite_guard: the loader writes the GCD routine into RAM through
// the guard's bring-up port while the core is held, the core runs it to its results,
// and the loader reads the guard's fault registers and frozen trace; a load of 2,048
// words while the core runs the routine; GCD loaded with the core held by core_rst_req;
// TRST*, Test-Logic-Reset and rst swept over the master states with the core running.
#include <algorithm>
#include <cstdio>
#include <fstream>
#include <map>
#include <memory>
#include <numeric>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "bench.h"
#include "dut_guard.h"
#include "mips_iss.h"
#include "registry.h"

#ifndef HARNESS_CASES_DIR
#define HARNESS_CASES_DIR "tests/cases"
#endif

namespace jtag {

namespace {

// Memory map of the GCD routine (byte addresses; see the listing's header).
constexpr uint32_t kTableBase = 0x1000;
constexpr uint32_t kResultBase = 0x1800;
constexpr uint32_t kChecksumAddr = 0x17FC;
constexpr uint32_t kDoneAddr = 0x17F8;
// RAM the routine does not use: the load under core load goes there.
constexpr uint32_t kFreeWord = 0x1C00 >> 2;
constexpr uint32_t kFreeWords = 256;
// The guard's register window (kite-guard memory-port guard: specification,
// "Register window").
constexpr uint32_t kRegWindow = 7u << 27;
constexpr uint32_t kRegId = 0x00, kRegFaultStatus = 0x04, kRegFaultCount = 0x08, kRegTraceCtrl = 0x0B,
                   kRegCycle = 0x0C, kRegTraceBase = 0x80;
constexpr uint32_t kGuardId = 0x4B470101u;   // "KG", major version 1, minor 1 (guard release 1.1)
constexpr int kTraceDepth = 32;
constexpr double kTckNominalHz = 12.5e6;
constexpr double kStreamWordsPerSecondTarget = 284090.0;

std::vector<std::pair<uint32_t, uint32_t>> load_pairs() {
    std::vector<std::pair<uint32_t, uint32_t>> pairs;
    std::ifstream file(std::string(HARNESS_CASES_DIR) + "/gcd_pairs.txt");
    std::string line;
    while (std::getline(file, line)) {
        if (line.empty() || line[0] == '#') continue;
        std::istringstream fields(line);
        uint32_t first = 0, second = 0;
        if (fields >> first >> second) pairs.emplace_back(first, second);
    }
    return pairs;
}

// The routine's image: code, input table and a cleared done flag, as word runs.
struct Image {
    tb::Listing listing;
    std::vector<std::pair<uint32_t, uint32_t>> pairs;
    std::map<uint32_t, uint32_t> words;   // byte address -> value
};

bool make_image(Image& image) {
    image.listing = tb::load_listing(std::string(HARNESS_CASES_DIR) + "/gcd.lst");
    image.pairs = load_pairs();
    if (image.listing.words.empty() || image.pairs.empty()) return false;
    image.words = image.listing.words;
    image.words[kTableBase] = uint32_t(image.pairs.size());
    for (size_t i = 0; i < image.pairs.size(); ++i) {
        image.words[kTableBase + 4 + 8 * uint32_t(i)] = image.pairs[i].first;
        image.words[kTableBase + 8 + 8 * uint32_t(i)] = image.pairs[i].second;
    }
    image.words[kDoneAddr] = 0;
    return true;
}

// Contiguous runs of the image: first word address and the words.
std::vector<std::pair<uint32_t, std::vector<uint32_t>>> runs_of(const Image& image) {
    std::vector<std::pair<uint32_t, std::vector<uint32_t>>> runs;
    uint32_t next = ~0u;
    for (const auto& entry : image.words) {
        if (entry.first != next) runs.push_back({entry.first >> 2, {}});
        runs.back().second.push_back(entry.second);
        next = entry.first + 4;
    }
    return runs;
}

struct GuardWorld {
    GuardDut* dut;
    std::unique_ptr<Dut> owner;
    Bench bench;
    GuardWorld(const std::string& name, uint64_t seed, const Clocking& clocking)
        : dut(new GuardDut(seed)), owner(dut), bench(name, clocking, dut) {
        bench.on_clk = [this]() {
            if (!bench.rst_applied() && dut->fault() && armed) bench.fail("the guard reported a fault");
        };
    }
    bool armed = false;
    Host& host() { return bench.host; }
    uint32_t ram(uint32_t byte_addr) { return dut->mem().read_word((byte_addr >> 2) & 2047); }
};

// Host-side loader: ACCESS for the first word of a block, STREAM for the rest, with
// the specification's two Run-Test/Idle cycles after every launching Update.
struct Loader {
    Host& host;
    std::vector<int> write_scans;
    int write(uint32_t word_addr, const std::vector<uint32_t>& words) {
        host.ir_scan(kInsnAccess);
        int first = host.dr_scan(access_value(kOpWrite, 0xF, word_addr, words[0]), kLenAccess);
        host.idle(kStreamIdle);
        host.ir_scan(kInsnStream);
        for (size_t i = 1; i < words.size(); ++i) {
            write_scans.push_back(host.dr_scan(stream_value(words[i]), kLenStream));
            host.idle(kStreamIdle);
        }
        return first;
    }
    // Scans whose captures return the words of the block, in order: the STREAM scans
    // and a final ACCESS poll.
    std::vector<int> read(uint32_t word_addr, size_t count) {
        std::vector<int> scans;
        host.ir_scan(kInsnAccess);
        host.dr_scan(access_value(kOpRead, 0, word_addr, 0), kLenAccess);
        host.idle(kStreamIdle);
        host.ir_scan(kInsnStream);
        for (size_t i = 1; i < count; ++i) {
            scans.push_back(host.dr_scan(stream_value(0), kLenStream));
            host.idle(kStreamIdle);
        }
        host.ir_scan(kInsnAccess);
        scans.push_back(host.dr_scan(access_value(kOpNone, 0, 0, 0), kLenAccess));
        return scans;
    }
    int access(uint32_t op, uint32_t addr, uint32_t wdata) {
        host.ir_scan(kInsnAccess);
        const int scan = host.dr_scan(access_value(op, op == kOpWrite ? 0xF : 0, addr, wdata), kLenAccess);
        host.idle(kStreamIdle);
        return scan;
    }
    int poll() { return host.dr_scan(access_value(kOpNone, 0, 0, 0), kLenAccess); }
    int status() {
        host.ir_scan(kInsnStatus);
        return host.dr_scan(0, kLenStatus);
    }
};

Captured captured(Host& host, int scan, bool stream) {
    return stream ? decode_stream(host.result(scan)) : decode_access(host.result(scan));
}

bool read_ok(Bench& bench, Host& host, const std::vector<int>& scans, const std::vector<uint32_t>& want,
             const std::string& what) {
    for (size_t i = 0; i < want.size(); ++i) {
        const bool stream = i + 1 < want.size();
        const Captured cap = captured(host, scans[i], stream);
        if (cap.state != kAccDone || cap.resp != kRespOkay || cap.overrun || cap.data != want[i]) {
            char text[160];
            std::snprintf(text, sizeof text, "%s word %zu: state %u resp %u overrun %d data 0x%08x, expected 0x%08x",
                          what.c_str(), i, cap.state, cap.resp, cap.overrun, cap.data, want[i]);
            return bench.fail(text);
        }
    }
    return true;
}

// Results against std::gcd, independently of the model and the design.
bool check_gcd(GuardWorld& world, const Image& image) {
    tb::GcdCore* core = dynamic_cast<tb::GcdCore*>(world.dut->core());
    if (core && !core->iss.error().empty()) return world.bench.fail("GCD core: " + core->iss.error());
    if (world.ram(kDoneAddr) != 1) return world.bench.fail("GCD routine did not finish");
    uint32_t checksum = 0;
    for (size_t i = 0; i < image.pairs.size(); ++i) {
        const uint32_t in_a = image.pairs[i].first;
        const uint32_t in_b = image.pairs[i].second;
        const uint32_t divisor = std::gcd(in_a, in_b);
        const uint32_t base = kResultBase + 12 * uint32_t(i);
        const uint32_t want[3] = {divisor, ((divisor & 0xFFFF) << 16) | (in_a & 0xFFFF),
                                  ((divisor & 0xFF) << 24) | ((in_a & 0xFF) << 16) | ((in_b & 0xFF) << 8) |
                                      ((divisor >> 8) & 0xFF)};
        for (int word = 0; word < 3; ++word) {
            if (world.ram(base + 4 * word) != want[word]) {
                return world.bench.fail("GCD pair " + std::to_string(i) + " result word " + std::to_string(word));
            }
        }
        checksum += (divisor & 0xFF) + (divisor & 0xFFFF) + uint32_t(int32_t(int16_t(in_a & 0xFFFF))) +
                    uint32_t(int32_t(int8_t(in_a & 0xFF))) + divisor;
    }
    if (world.ram(kChecksumAddr) != checksum) return world.bench.fail("GCD read-back checksum differs");
    return true;
}

bool run_until_done(GuardWorld& world, uint64_t limit) {
    for (uint64_t i = 0; i < limit; i += 100) {
        if (world.ram(kDoneAddr) == 1) return true;
        if (!world.bench.run_clk(100)) return false;
    }
    return world.bench.fail("GCD routine did not finish in time");
}

Clocking guard_clocking(uint64_t seed) {
    std::mt19937_64 rng(seed + g_run_options.seed);
    return clocking_ratio(4.0, int64_t(rng() % 79000) + 700);
}

// The load with the core held, the run, and the read-out of the fault registers and
// the frozen trace through the same port.
bool test_guard_load_gcd() {
    GuardWorld world("guard_load_gcd", 81, guard_clocking(81));
    Bench& bench = world.bench;
    Image image;
    if (!make_image(image)) return bench.fail("cannot read the GCD listing or its input pairs");
    if (!bench.start()) return false;
    world.armed = true;
    Host& host = world.host();
    Loader loader{host};
    const auto runs = runs_of(image);
    size_t words = 0;
    for (const auto& run : runs) {
        loader.write(run.first, run.second);
        words += run.second.size();
    }
    std::vector<std::vector<int>> reads;
    for (const auto& run : runs) reads.push_back(loader.read(run.first, run.second.size()));
    const int status = loader.status();
    if (!bench.run_host()) return false;
    for (size_t i = 0; i < runs.size(); ++i) {
        if (!read_ok(bench, host, reads[i], runs[i].second, "read-back of the load")) return false;
    }
    const StatusBits stat = decode_status(uint32_t(host.result(status)));
    if (stat.overrun || stat.error || stat.count != 2 * words) {
        return bench.fail("STATUS after the load: overrun " + std::to_string(stat.overrun) + ", count " +
                          std::to_string(stat.count));
    }
    for (const auto& entry : image.words) {
        if (world.ram(entry.first) != entry.second) return bench.fail("RAM does not hold the loaded image");
    }
    std::printf("guard_load_gcd: %zu words loaded and read back in %zu runs, %s\n", words, runs.size(),
                bench.clocking.name().c_str());

    // Release the core.
    world.dut->set_core(new tb::GcdCore(image.listing.entry));
    if (!run_until_done(world, 3000000)) return false;
    if (!check_gcd(world, image)) return false;

    // Fault registers and the trace, through the loader.
    loader.access(kOpRead, kRegWindow | kRegId, 0);
    const int fault_status = loader.access(kOpRead, kRegWindow | kRegFaultStatus, 0);
    const int fault_count = loader.access(kOpRead, kRegWindow | kRegFaultCount, 0);
    const int cycle_a = loader.access(kOpRead, kRegWindow | kRegCycle, 0);
    const int freeze = loader.access(kOpWrite, kRegWindow | kRegTraceCtrl, 2);
    const int trace_ctrl = loader.access(kOpRead, kRegWindow | kRegTraceCtrl, 0);
    const int after_ctrl = loader.poll();
    const std::vector<int> trace = loader.read(kRegWindow | kRegTraceBase, 4 * kTraceDepth);
    if (!bench.run_host()) return false;
    // The capture of each ACCESS scan reports the access launched by the one before.
    auto data_of = [&](int scan) { return decode_access(host.result(scan)).data; };
    if (data_of(fault_status) != kGuardId) return bench.fail("guard ID read " + std::to_string(data_of(fault_status)));
    if (data_of(fault_count) != 0) return bench.fail("FAULT_STATUS is not zero");
    if (data_of(cycle_a) != 0) return bench.fail("FAULT_COUNT is not zero");
    const uint32_t cycle_value = data_of(freeze);
    const Captured ctrl = decode_access(host.result(after_ctrl));
    if (ctrl.state != kAccDone || (ctrl.data & 1) != 1 || ((ctrl.data >> 8) & 0xFF) != uint32_t(kTraceDepth)) {
        return bench.fail("TRACE_CTRL after freeze-now: not frozen or not full");
    }
    if (decode_access(host.result(trace_ctrl)).resp != kRespOkay) return bench.fail("TRACE_CTRL write refused");
    std::vector<uint32_t> entry_words;
    for (size_t i = 0; i < trace.size(); ++i) {
        const Captured cap = captured(host, trace[i], i + 1 < trace.size());
        if (cap.state != kAccDone || cap.resp != kRespOkay || cap.overrun) return bench.fail("trace read refused");
        entry_words.push_back(cap.data);
    }
    // Match the frozen trace with the memory-port transfers logged at the memory.
    struct Entry {
        uint32_t addr, wdata, we, stamp;
    };
    std::vector<Entry> entries;
    for (int i = 0; i < kTraceDepth; ++i) {
        const uint32_t w0 = entry_words[4 * i], w1 = entry_words[4 * i + 1], w2 = entry_words[4 * i + 2],
                       w3 = entry_words[4 * i + 3];
        if (w3 != 0 || (w0 >> 30) != 0 || ((w2 >> 4) & 7) != 0) {
            return bench.fail("trace entry " + std::to_string(i) + ": owner, timeout, code or word 3 not zero");
        }
        entries.push_back({w0 & 0x3FFFFFFFu, w1, w2 & 0xF, w2 >> 16});
    }
    // The freeze-now write takes effect at the edge ending the cycle after its accept,
    // after that cycle's record: the newest entry is the transfer of that cycle.
    uint64_t freeze_accept = 0;
    bool freeze_seen = false;
    for (const MemTransfer& accept : world.dut->accepts) {
        if (accept.addr == (kRegWindow | kRegTraceCtrl) && accept.we == 0xF && accept.wdata == 2) {
            freeze_accept = accept.cycle;
            freeze_seen = true;
        }
    }
    if (!freeze_seen) return bench.fail("the guard never accepted the freeze-now write");
    const auto& log = world.dut->transfers;
    long match = -1;
    for (long start = 0; start + kTraceDepth <= long(log.size()) && match < 0; ++start) {
        if (log[start + kTraceDepth - 1].cycle != freeze_accept + 1) continue;
        bool same = true;
        for (int i = 0; i < kTraceDepth && same; ++i) {
            const MemTransfer& transfer = log[start + i];
            same = transfer.addr == entries[i].addr && transfer.wdata == entries[i].wdata &&
                   transfer.we == entries[i].we &&
                   ((transfer.cycle - log[start].cycle) & 0xFFFF) == ((entries[i].stamp - entries[0].stamp) & 0xFFFF);
        }
        if (same) match = start;
    }
    if (match < 0) return bench.fail("the frozen trace is not the memory port's last transfers before freeze-now");
    std::printf("guard_load_gcd: trace matches transfers %ld..%ld, CYCLE read 0x%08x\n", match,
                match + kTraceDepth - 1, cycle_value);
    return true;
}

// 2,048 words written and read back in the routine's free RAM while the core runs it:
// no overrun with two Run-Test/Idle cycles at clk/4, the routine's results right.
bool test_guard_load_under_load() {
    GuardWorld world("guard_load_under_load", 83, guard_clocking(83));
    Bench& bench = world.bench;
    Image image;
    if (!make_image(image)) return bench.fail("cannot read the GCD listing or its input pairs");
    if (!bench.start()) return false;
    world.armed = true;
    for (const auto& entry : image.words) world.dut->mem().write_word((entry.first >> 2) & 2047, entry.second);
    world.dut->set_core(new tb::GcdCore(image.listing.entry));
    Host& host = world.host();
    Loader loader{host};
    std::mt19937_64 rng(83 + g_run_options.seed);
    const int passes = 2048 / kFreeWords;
    const uint64_t pauses_before = world.dut->core_pause_cycles();
    for (int pass = 0; pass < passes; ++pass) {
        std::vector<uint32_t> words(kFreeWords);
        for (auto& word : words) word = uint32_t(rng());
        loader.write(kFreeWord, words);
        const std::vector<int> reads = loader.read(kFreeWord, words.size());
        if (!bench.run_host()) return false;
        if (!read_ok(bench, host, reads, words, "pass " + std::to_string(pass))) return false;
        for (uint32_t i = 0; i < kFreeWords; ++i) {
            if (world.ram((kFreeWord + i) << 2) != words[i]) return bench.fail("RAM word of the load wrong");
        }
    }
    const uint64_t pauses = world.dut->core_pause_cycles() - pauses_before;
    const int status = loader.status();
    if (!bench.run_host()) return false;
    const StatusBits stat = decode_status(uint32_t(host.result(status)));
    const uint32_t accesses = uint32_t(2 * 2048);
    if (!run_until_done(world, 3000000)) return false;
    if (!check_gcd(world, image)) return false;
    bool pass_all = figure("guard_load_under_load overruns in 2,048-word load", stat.overrun ? 1 : 0, "count", "0",
                           !stat.overrun && !stat.error && stat.count == (accesses & 0xFFFF));
    pass_all &= figure("guard_load_under_load core pause cycles per bring-up access", double(pauses) / accesses,
                       "cycles", "<= 1", pauses <= accesses);
    if (!pass_all) return bench.fail("target missed in the load under core load");
    return true;
}

// Throughput of a STREAM load through the guard under full core load: TCK cycles per
// word between the first and the last Update of one 2,047-word stream.
bool test_guard_stream_rate() {
    GuardWorld world("guard_stream_rate", 85, guard_clocking(85));
    Bench& bench = world.bench;
    Image image;
    if (!make_image(image)) return bench.fail("cannot read the GCD listing or its input pairs");
    if (!bench.start()) return false;
    world.armed = true;
    for (const auto& entry : image.words) world.dut->mem().write_word((entry.first >> 2) & 2047, entry.second);
    world.dut->set_core(new tb::GcdCore(image.listing.entry));
    Host& host = world.host();
    Loader loader{host};
    std::mt19937_64 rng(85 + g_run_options.seed);
    // 2,048 words in eight blocks over the routine's free RAM (256 words), each block
    // one ACCESS and 255 STREAM writes, each stream timed on its own.
    uint64_t timed_tck = 0, timed_words = 0, first = 0, last = 0, updates = 0;
    bench.on_tck_fall = [&]() {
        if (bench.model.tap_state() == kUpdateDr && bench.model.instruction() == kInsnStream) {
            if (updates == 0) first = bench.tck_cycles;
            last = bench.tck_cycles;
            ++updates;
        }
    };
    std::vector<uint32_t> all;
    for (int block = 0; block < 2048 / int(kFreeWords); ++block) {
        std::vector<uint32_t> words(kFreeWords);
        for (auto& word : words) word = uint32_t(rng());
        updates = 0;
        loader.write(kFreeWord, words);
        if (!bench.run_host()) return false;
        if (updates != kFreeWords - 1) return bench.fail("STREAM Updates of a block");
        timed_tck += last - first;
        timed_words += updates - 1;
        all = words;
    }
    const int status = loader.status();
    const std::vector<int> reads = loader.read(kFreeWord, kFreeWords);
    if (!bench.run_host()) return false;
    if (!read_ok(bench, host, reads, all, "read-back of the last block")) return false;
    const StatusBits stat = decode_status(uint32_t(host.result(status)));
    const double words_per_second = kTckNominalHz * double(timed_words) / double(timed_tck);
    bool ok = figure("guard_stream_rate overruns in 2,048-word load", stat.overrun ? 1 : 0, "count", "0",
                     !stat.overrun && !stat.error && stat.count == 2048);
    ok &= figure("guard_stream_rate words/s at TCK 12.5 MHz", words_per_second, "words/s", ">= 284090",
                 words_per_second >= kStreamWordsPerSecondTarget);
    return ok || bench.fail("STREAM target missed with the guard");
}

// The harness wires the core's reset to rst or core_rst_req and never holds the core
// itself: the core runs the routine from power-up unless reset. The clk side is held
// in reset while the host sets the request; then rst falls, the host loads GCD by
// ACCESS and STREAM, reads the core held (sys_status bit 0) in SYSCTL and STATUS,
// clears the request, and the routine's results are checked against std::gcd.
bool test_guard_gcd_core_reset() {
    GuardWorld world("guard_gcd_core_reset", 87, guard_clocking(87));
    Bench& bench = world.bench;
    Image image;
    if (!make_image(image)) return bench.fail("cannot read the GCD listing or its input pairs");
    world.dut->set_core(new tb::GcdCore(image.listing.entry));
    bench.keep_rst = true;
    if (!bench.start()) return false;
    Host& host = world.host();
    host.ir_scan(kInsnSysctl);
    host.dr_scan(sysctl_value(true, false), kLenSysctl);
    host.idle(3);
    if (!bench.run_host() || !bench.run_clk(4)) return false;
    if (!world.dut->master().core_rst_req) return bench.fail("core_rst_req not set by the request");
    bench.rst = false;
    if (!bench.run_clk(40)) return false;
    if (!world.dut->core_held()) return bench.fail("the core is not held after rst fell");
    world.armed = true;
    Loader loader{host};
    const auto runs = runs_of(image);
    size_t words = 0;
    bench.on_clk = [&]() {
        if (!bench.rst_applied() && world.dut->fault() && world.armed) bench.fail("the guard reported a fault");
        if (world.dut->core_held() && !world.dut->core_rst_req_port()) bench.fail("core held without a request");
    };
    for (const auto& run : runs) {
        loader.write(run.first, run.second);
        words += run.second.size();
    }
    std::vector<std::vector<int>> reads;
    for (const auto& run : runs) reads.push_back(loader.read(run.first, run.second.size()));
    host.ir_scan(kInsnSysctl);
    const int held_sysctl = host.dr_scan(0, kLenSysctl);
    const int held_status = loader.status();
    if (!bench.run_host()) return false;
    if (world.dut->core_requests() != 0) return bench.fail("the held core made memory requests");
    for (size_t i = 0; i < runs.size(); ++i) {
        if (!read_ok(bench, host, reads[i], runs[i].second, "read-back of the load")) return false;
    }
    const SysctlBits sysctl = decode_sysctl(uint32_t(host.result(held_sysctl)));
    const StatusBits stat = decode_status(uint32_t(host.result(held_status)));
    if (!sysctl.core_reset || sysctl.sys_status != 1 || stat.sys_status != 1) {
        return bench.fail("sys_status while held: SYSCTL request " + std::to_string(sysctl.core_reset) + " status " +
                          std::to_string(sysctl.sys_status) + ", STATUS " + std::to_string(stat.sys_status) +
                          " (expected the core held, bit 0, alone)");
    }
    if (stat.overrun || stat.error || stat.count != 2 * words) return bench.fail("STATUS after the load");
    // Release the core by clearing the request.
    host.ir_scan(kInsnSysctl);
    host.dr_scan(sysctl_value(false, true), kLenSysctl);
    host.idle(3);
    if (!bench.run_host()) return false;
    if (!run_until_done(world, 3000000)) return false;
    if (!check_gcd(world, image)) return false;
    host.ir_scan(kInsnSysctl);
    const int run_sysctl = host.dr_scan(0, kLenSysctl);
    if (!bench.run_host()) return false;
    const SysctlBits after = decode_sysctl(uint32_t(host.result(run_sysctl)));
    if (after.core_reset || (after.sys_status & 1)) return bench.fail("SYSCTL after the release shows the core held");
    std::printf("guard_gcd_core_reset: %zu words loaded with the core held, routine run after the release, %s\n",
                words, bench.clocking.name().c_str());
    return true;
}

// ---------------------------------------------------------------- reset sweeps with the guard

enum class GuardReset { kRst, kTrst, kTlr };

const char* guard_master_name(int state) {
    static const char* const names[] = {"FLUSH", "RESYNC", "IDLE", "ISSUE", "WAIT_RESP", "ACK", "LOST"};
    return state >= 0 && state <= kLost ? names[state] : "?";
}

// One point: the core runs GCD; the host writes A (unique data) and the reset of `kind`
// meets the master in `state` at its `offset`-th edge there (rst and TRST*, placed from
// the clk side; FLUSH, RESYNC and LOST after a first rst in WAIT_RESP), or Test-Logic-
// Reset `delay` TCKs after the launch (its first falling edge names the state met).
// TCK stops after the launch (`running` false) or keeps running. Then the host polls
// and writes B. The guard's bring-up accepts and memory-port writes show A at most once
// (exactly once where the reset table says it is performed, never where it says none),
// B once, nothing else; the host sees LOST, DONE or tap_reset as the table says.
struct GuardPoint {
    int state = kIdle;
    int offset = 0;
    int delay = 0;
    bool prior_rst = false;
    bool running = false;
    uint32_t mem_latency = 0;   // RAM grant latency: longer WAIT_RESP
};

enum class PointResult { kPass, kFail, kNotReached };

PointResult guard_reset_point(const std::string& label, GuardReset kind, const GuardPoint& point, uint64_t seed,
                              int* state_met, std::string* why) {
    GuardWorld world(label, seed, guard_clocking(seed));
    Bench& bench = world.bench;
    auto fail = [&](const std::string& what) {
        *why = bench.failed() ? bench.error() : what;
        return PointResult::kFail;
    };
    Image image;
    if (!make_image(image)) return fail("cannot read the GCD listing or its input pairs");
    if (!bench.start()) return fail("");
    world.armed = true;
    for (const auto& entry : image.words) world.dut->mem().write_word((entry.first >> 2) & 2047, entry.second);
    world.dut->set_core(new tb::GcdCore(image.listing.entry));
    world.dut->mem().ram_timing.latency = point.mem_latency;
    if (!bench.run_clk(200)) return fail("");
    const uint32_t word_a = kFreeWord + 5, word_b = kFreeWord + 11;
    const uint32_t data_a = 0xA0000000u | uint32_t(point.state << 16) | uint32_t(point.offset << 8) | uint32_t(point.delay);
    const uint32_t data_b = data_a ^ 0x0F0F0F0Fu;
    int launches = 0, stage = point.prior_rst ? 0 : 1, count = 0;
    bool level_was = bench.model.req_level(), fired = false, caught = false;
    uint64_t release_at = 0;
    *state_met = -1;
    bench.on_clk = [&]() {
        if (!bench.rst_applied() && world.dut->fault() && world.armed) bench.fail("the guard reported a fault");
        if (bench.model.req_level() && !level_was) ++launches;
        level_was = bench.model.req_level();
        if (release_at != 0 && bench.clk_cycles >= release_at) {
            // After the rst edge: the ack fell at it; the tck side keeps what it caught.
            if (fired && kind == GuardReset::kRst) {
                caught = bench.model.ack_sync_first() || bench.model.ack_sync() ||
                         bench.model.access_state() == kAccDone;
            }
            if (bench.rst) bench.rst = false;
            if (!bench.trst_n()) bench.set_trst_n(true);
            release_at = 0;
        }
        if (launches != 1 || fired || release_at != 0) return;
        const int state = bench.model.master_state();
        if (stage == 0) {
            if (state == kWaitResp) {
                bench.rst = true;
                release_at = bench.clk_cycles + 1;
                stage = 1;
            }
            return;
        }
        if (kind == GuardReset::kTlr) return;
        if (state != point.state || (state == kIdle && !bench.model.req_level())) return;
        if (count++ != point.offset) return;
        fired = true;
        *state_met = state;
        if (kind == GuardReset::kRst) {
            bench.rst = true;
            release_at = bench.clk_cycles + 1;
        } else {
            bench.set_trst_n(false);
            release_at = bench.clk_cycles + 6;
        }
    };
    bool tlr_seen = false;
    bench.on_tck_fall = [&]() {
        if (kind != GuardReset::kTlr || tlr_seen || launches != 1) return;
        if (bench.model.tap_state() == kTestLogicReset) {
            tlr_seen = true;
            fired = true;
            *state_met = bench.model.master_state();
        }
    };
    Host& host = world.host();
    host.ir_scan(kInsnStatus);
    host.dr_scan(1u << kStatTapReset, kLenStatus);
    host.ir_scan(kInsnAccess);
    host.dr_scan(access_value(kOpWrite, 0xF, word_a, data_a), kLenAccess);
    if (kind == GuardReset::kTlr) {
        host.idle(point.delay);
        host.reset_tap(5);
    } else if (point.running) {
        host.idle(40);
    }
    if (!bench.run_host()) return fail("");
    for (int cycle = 0; cycle < 600 && !(fired && release_at == 0); ++cycle) {
        if (!bench.run_clk(1)) return fail("");
    }
    if (!fired) return PointResult::kNotReached;
    if (!bench.run_clk(10)) return fail("");
    const bool tap_reset = kind != GuardReset::kRst;
    if (tap_reset) host.state = kTestLogicReset;
    host.reset_tap(tap_reset ? 5 : 0);
    host.idle(40);
    host.ir_scan(kInsnStatus);
    const int st = host.dr_scan(0, kLenStatus);
    host.ir_scan(kInsnAccess);
    const int poll_a = host.dr_scan(access_value(kOpWrite, 0xF, word_b, data_b), kLenAccess);
    host.idle(40);
    const int poll_b = host.dr_scan(access_value(kOpNone, 0, 0, 0), kLenAccess);
    if (!bench.run_host()) return fail("");
    const int state = *state_met;
    // The reset table.
    const Captured got_a = decode_access(host.result(poll_a));
    const StatusBits stat = decode_status(uint32_t(host.result(st)));
    auto count_of = [](const std::vector<MemTransfer>& log, uint32_t addr, uint32_t data) {
        return size_t(std::count_if(log.begin(), log.end(), [&](const MemTransfer& x) {
            return x.addr == addr && x.wdata == data && x.we == 0xF;
        }));
    };
    const auto& accepts = world.dut->accepts;
    const size_t accepts_a = count_of(accepts, word_a, data_a), accepts_b = count_of(accepts, word_b, data_b);
    const size_t writes_a = count_of(world.dut->transfers, word_a, data_a);
    const size_t writes_b = count_of(world.dut->transfers, word_b, data_b);
    char text[320];
    std::snprintf(text, sizeof text,
                  "reset in %s: A accepted %zu, written %zu; B accepted %zu, written %zu; %zu bring-up accepts in all; "
                  "A answered state %u data 0x%08x; STATUS tap_reset %d lost %d",
                  guard_master_name(state), accepts_a, writes_a, accepts_b, writes_b, accepts.size(), got_a.state,
                  got_a.data, stat.tap_reset, stat.lost);
    bool right = accepts_a <= 1 && writes_a <= accepts_a && accepts_b == 1 && writes_b == 1 &&
                 accepts.size() == accepts_a + accepts_b;
    const bool seen = point.prior_rst || state == kIssue || state == kWaitResp || state == kAck;
    // rst withdraws an un-granted request; a TAP reset lets a master that saw it finish it.
    const bool none = !point.prior_rst && kind == GuardReset::kRst && (state == kIssue || state == kIdle);
    if (none) right = right && accepts_a == 0;
    if (seen && !none) right = right && accepts_a == 1;
    // An rst after the guard accepted A resets the guard too, which may drop A before
    // its memory cycle; with no rst after the accept, an accepted A is written.
    if (!point.prior_rst && kind != GuardReset::kRst) right = right && writes_a == accepts_a;
    if (tap_reset) {
        right = right && stat.tap_reset && got_a.state == kAccNone;
    } else {
        const bool done = got_a.state == kAccDone && got_a.data == 0;
        const bool lost = got_a.state == kAccLost && got_a.data == 0;
        right = right && (lost || (done && state == kAck && caught)) && !stat.tap_reset;
    }
    const Captured got_b = decode_access(host.result(poll_b));
    right = right && got_b.state == kAccDone && got_b.resp == kRespOkay && got_b.addr == word_b;
    if (!right) return fail(text);
    return PointResult::kPass;
}

bool test_guard_reset_sweep(const std::string& name, GuardReset kind) {
    std::vector<GuardPoint> points;
    const std::vector<int> states = {kFlush, kResync, kIdle, kIssue, kWaitResp, kAck, kLost};
    if (kind == GuardReset::kTlr) {
        // A slow RAM (grant after 20 cycles) stretches WAIT_RESP past the first TCKs.
        for (const uint32_t latency : {0u, 20u}) {
            for (const bool prior : {false, true}) {
                for (int delay = 0; delay < (prior ? 30 : 16); ++delay) {
                    GuardPoint point;
                    point.delay = delay;
                    point.prior_rst = prior;
                    point.mem_latency = latency;
                    points.push_back(point);
                }
            }
        }
    } else {
        for (int state : states) {
            const bool prior = state == kFlush || state == kResync || state == kLost;
            // Every cycle of the short states; ACK and LOST last while TCK is stopped.
            const int offsets = state == kFlush ? kFlushCycles : state == kResync ? 1 : 12;
            for (int offset = 0; offset < offsets; ++offset) {
                for (const bool running : {false, true}) {
                    GuardPoint point;
                    point.state = state;
                    point.offset = offset;
                    point.prior_rst = prior;
                    point.running = running;
                    points.push_back(point);
                }
            }
        }
    }
    std::vector<int> met(kLost + 1, 0);
    int passed = 0, not_reached = 0;
    std::vector<std::string> failures;
    for (size_t i = 0; i < points.size(); ++i) {
        const GuardPoint& point = points[i];
        char label[160];
        std::snprintf(label, sizeof label, "%s: %s+%d delay %d%s, TCK %s, RAM latency %u", name.c_str(),
                      kind == GuardReset::kTlr ? "launch" : guard_master_name(point.state), point.offset, point.delay,
                      point.prior_rst ? " after a first rst" : "", point.running ? "running" : "stopped",
                      point.mem_latency);
        int state = -1;
        std::string why;
        const PointResult result = guard_reset_point(label, kind, point, 89 + i, &state, &why);
        if (result == PointResult::kNotReached) {
            ++not_reached;
            continue;
        }
        if (state >= 0) ++met[state];
        if (result == PointResult::kPass) {
            ++passed;
        } else {
            failures.push_back(std::string(label) + ": " + why);
        }
    }
    std::printf("%s: %d points run, %d passed, %d failed, %d not reached\n", name.c_str(),
                passed + int(failures.size()), passed, int(failures.size()), not_reached);
    for (int state : states) std::printf("  %-9s met by %d points\n", guard_master_name(state), met[state]);
    for (size_t i = 0; i < failures.size() && i < 30; ++i) std::printf("  %s\n", failures[i].c_str());
    bool all_met = true;
    for (int state : states) {
        // Test-Logic-Reset falls at least three TCKs (12 clk cycles) after the launch, when
        // the guard has long granted (ISSUE lasts one cycle, IDLE with the request waiting
        // at most four), and RESYNC is one clk cycle on the TCK grid: TRST* meets them.
        if (kind == GuardReset::kTlr && (state == kResync || state == kIssue)) continue;
        if (met[state] == 0) {
            std::printf("%s: FAIL, no point met the master in %s\n", name.c_str(), guard_master_name(state));
            all_met = false;
        }
    }
    return failures.empty() && all_met;
}

struct Registrations {
    Registrations() {
        registry()["guard_load_gcd"] = test_guard_load_gcd;
        registry()["guard_load_under_load"] = test_guard_load_under_load;
        registry()["guard_stream_rate"] = test_guard_stream_rate;
        registry()["guard_gcd_core_reset"] = test_guard_gcd_core_reset;
        registry()["guard_rst_sweep"] = [] { return test_guard_reset_sweep("guard_rst_sweep", GuardReset::kRst); };
        registry()["guard_trst_sweep"] = [] { return test_guard_reset_sweep("guard_trst_sweep", GuardReset::kTrst); };
        registry()["guard_tlr_sweep"] = [] { return test_guard_reset_sweep("guard_tlr_sweep", GuardReset::kTlr); };
    }
};
Registrations g_registrations;

}  // namespace

}  // namespace jtag
