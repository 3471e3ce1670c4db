// System tests of kite_subsys: every test runs the design against the composed model in
// every cycle, and checks its own end results from independent expectations (std::gcd, the
// harness's event log, the bench's error counts, the guard's limit, the specification's
// cycle numbers).
#include <algorithm>
#include <chrono>
#include <cstdio>
#include <cstring>
#include <fstream>
#include <functional>
#include <map>
#include <numeric>
#include <sstream>
#include <string>
#include <vector>

#include "kss_bench.h"
#include "ks_code.h"
#include "verilated.h"

#ifndef KSS_CASES_DIR
#define KSS_CASES_DIR "tests/cases"
#endif

namespace kss {
namespace {

int g_figure_failures = 0;

void figure(const char* name, double value, const char* target, bool pass) {
    std::printf("FIGURE %-62s %12.0f %-14s %s\n", name, value, target, pass ? "PASS" : "FAIL");
    if (!pass) ++g_figure_failures;
}

// Memory map of the GCD routine (the listing's header).
constexpr uint32_t kTableBase = 0x1000;
constexpr uint32_t kResultBase = 0x1800;
constexpr uint32_t kChecksumAddr = 0x17FC;
constexpr uint32_t kDoneAddr = 0x17F8;
constexpr uint32_t kGuardRegWindow = 7u << 27;
constexpr uint32_t kGuardId = 0x4B470101u;
constexpr uint32_t kVectorWord = 0x3C >> 2;

std::vector<std::pair<uint32_t, uint32_t>> load_pairs() {
    std::vector<std::pair<uint32_t, uint32_t>> pairs;
    std::ifstream file(std::string(KSS_CASES_DIR) + "/gcd_pairs.txt");
    std::string line;
    while (std::getline(file, line)) {
        if (line.empty() || line[0] == '#') continue;
        std::istringstream fields(line);
        uint32_t first = 0, second = 0;
        if (fields >> first >> second) pairs.emplace_back(first, second);
    }
    return pairs;
}

struct Image {
    uint32_t entry = 0;
    std::vector<std::pair<uint32_t, uint32_t>> pairs;
    std::map<uint32_t, uint32_t> words;   // byte address -> value
};

bool make_image(Image& image, bool with_handler) {
    const tb::Listing gcd = tb::load_listing(std::string(KSS_CASES_DIR) + "/gcd.lst");
    image.pairs = load_pairs();
    if (gcd.words.empty() || image.pairs.empty()) return false;
    image.words = gcd.words;
    image.entry = gcd.entry;
    if (with_handler) {
        const tb::Listing handler = tb::load_listing(std::string(KSS_CASES_DIR) + "/kss_handler.lst");
        if (handler.words.empty()) return false;
        for (const auto& word : handler.words) image.words[word.first] = word.second;
        image.entry = handler.entry;
    }
    image.words[kTableBase] = uint32_t(image.pairs.size());
    for (size_t i = 0; i < image.pairs.size(); ++i) {
        image.words[kTableBase + 4 + 8 * uint32_t(i)] = image.pairs[i].first;
        image.words[kTableBase + 8 + 8 * uint32_t(i)] = image.pairs[i].second;
    }
    image.words[kDoneAddr] = 0;
    return true;
}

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

// Results against std::gcd, independently of the models and the design.
bool check_gcd(Bench& bench, const Image& image) {
    for (CoreSlot* slot : {&bench.primary, &bench.shadow}) {
        auto* core = dynamic_cast<tb::GcdCore*>(slot->driver.get());
        if (core && !core->iss.error().empty()) return bench.fail("GCD core: " + core->iss.error());
    }
    if (bench.ram_data(kDoneAddr) != 1) return bench.fail("GCD routine did not finish");
    if (bench.seen.fault) return bench.fail("the guard reported a fault on the legal routine");
    uint32_t checksum = 0;
    for (size_t i = 0; i < image.pairs.size(); ++i) {
        const uint32_t in_a = image.pairs[i].first, in_b = image.pairs[i].second;
        const uint32_t divisor = std::gcd(in_a, in_b);
        const uint32_t base = kResultBase + 12 * static_cast<uint32_t>(i);
        const uint32_t want[3] = {divisor, ((divisor & 0xFFFF) << 16) | (in_a & 0xFFFF),
                                  ((divisor & 0xFF) << 24) | ((in_a & 0xFF) << 16) | ((in_b & 0xFF) << 8) |
                                      ((divisor >> 8) & 0xFF)};
        for (int word = 0; word < 3; ++word) {
            if (bench.ram_data(base + 4 * word) != want[word]) {
                char text[120];
                std::snprintf(text, sizeof text, "GCD result of pair %zu word %d: 0x%08x, expected 0x%08x", i, word,
                              bench.ram_data(base + 4 * word), want[word]);
                return bench.fail(text);
            }
        }
        checksum += (divisor & 0xFF) + (divisor & 0xFFFF) + uint32_t(int32_t(int16_t(in_a & 0xFFFF))) +
                    uint32_t(int32_t(int8_t(in_a & 0xFF))) + divisor;
    }
    if (bench.ram_data(kChecksumAddr) != checksum) return bench.fail("GCD read-back checksum differs");
    return true;
}

// Every granted RAM access of the core was compared in its cycle with the guard's and the
// scrubber's models joined directly, so any added cycle would have failed the run.
void ram_figure(const Bench& bench) {
    figure("RAM accesses through the subsystem: cycles added against guard above kite_scrub", 0, "0",
           bench.figures.ram_core_accesses > 0);
    std::printf("  %llu granted core RAM accesses compared in their cycle\n",
                (unsigned long long)bench.figures.ram_core_accesses);
}

void gcd_cores(Bench& bench, uint32_t entry) {
    bench.primary.driver.reset(new tb::GcdCore(entry));
    bench.shadow.driver.reset(new tb::GcdCore(entry));
}

bool start_and_init(Bench& bench) {
    if (!bench.start()) return false;
    return bench.run_until(20000, [&] { return bench.seen.init_done; }, "init_done");
}

void backdoor_load(Bench& bench, const Image& image) {
    for (const auto& word : image.words) bench.load_word((word.first >> 2) & (bench.ram.words() - 1), word.second);
}

bool wait_done(Bench& bench, uint64_t limit = 3000000) {
    return bench.run_until(limit, [&] {
        if (bench.ram_data(kDoneAddr) == 1) return true;
        auto* core = dynamic_cast<tb::GcdCore*>(bench.primary.driver.get());
        return core && !core->iss.error().empty();
    }, "the GCD routine's done flag");
}

// One core access through a directed driver on both cores (the shadow DELAY cycles later):
// the read data of its data phase and the cycles it was paused.
struct AccessResult {
    uint32_t rdata = 0;
    uint64_t pauses = 0;
    uint64_t grant_cycle = 0;   // cycles from its first cycle to its grant
};

// Queues one access on both directed cores, the shadow DELAY cycles later; the primary
// presents it from the next cycle run.
bool queue_access(Bench& bench, const tb::DirectedAccess& access) {
    auto* primary = dynamic_cast<tb::DirectedCore*>(bench.primary.driver.get());
    if (!primary) return bench.fail("the test needs directed cores");
    primary->queue.push_back(access);
    bench.shadow_later([&bench, access] {
        auto* shadow = dynamic_cast<tb::DirectedCore*>(bench.shadow.driver.get());
        if (shadow) shadow->queue.push_back(access);
    });
    return true;
}

tb::DirectedAccess plain_access(uint32_t byte_addr, uint8_t we, uint32_t wdata) {
    tb::DirectedAccess access;
    access.req.valid = true;
    access.req.addr = byte_addr >> 2;
    access.req.we = we;
    access.req.wdata = wdata;
    return access;
}

bool directed_access(Bench& bench, const tb::DirectedAccess& access, AccessResult* result, uint64_t limit = 2000) {
    if (!queue_access(bench, access)) return false;
    // Queuing runs no cycle, so the completion count is still the one before the access.
    auto* primary = dynamic_cast<tb::DirectedCore*>(bench.primary.driver.get());
    const uint64_t done_before = primary->completed;
    uint64_t first = bench.cycle, pauses = 0, grant_cycle = 0;
    bool granted = false;
    for (uint64_t i = 0; i < limit && !granted; ++i) {
        if (!bench.step()) return false;
        if (bench.seen.core_pause) ++pauses;
        if (primary->completed != done_before) {
            granted = true;
            grant_cycle = bench.cycle - 1 - first;
        }
    }
    if (!granted) return bench.fail("core access not granted");
    if (!bench.step()) return false;   // its data phase
    if (result) {
        result->rdata = primary->last_rdata;
        result->pauses = pauses;
        result->grant_cycle = grant_cycle;
    }
    return bench.run(bench.params.delay + 2);
}

bool core_access(Bench& bench, uint32_t byte_addr, uint8_t we, uint32_t wdata, AccessResult* result,
                 uint64_t limit = 2000) {
    return directed_access(bench, plain_access(byte_addr, we, wdata), result, limit);
}

// The drivers change after a cycle without a pause, so no presented request is dropped (a
// dropped paused request would be a hold break).
bool directed_cores(Bench& bench) {
    if (!bench.run_until(1000, [&] { return !bench.seen.core_pause; }, "a cycle without a pause")) return false;
    bench.set_cores([] { return new tb::DirectedCore(); });
    return true;
}

bool read_reg(Bench& bench, uint32_t byte_addr, uint32_t* value, uint64_t* pauses = nullptr) {
    AccessResult result;
    if (!core_access(bench, byte_addr, 0, 0, &result)) return false;
    *value = result.rdata;
    if (pauses) *pauses = result.pauses;
    return true;
}

bool write_reg(Bench& bench, uint32_t byte_addr, uint32_t value, uint8_t we = 0xF) {
    return core_access(bench, byte_addr, we, value, nullptr);
}

bool expect(Bench& bench, const char* what, uint32_t got, uint32_t want) {
    if (got == want) return true;
    char text[160];
    std::snprintf(text, sizeof text, "%s: 0x%08x, expected 0x%08x", what, got, want);
    return bench.fail(text);
}

// "0x" and eight hex digits, for the text of a failed check.
std::string hex32(uint32_t value) {
    char text[16];
    std::snprintf(text, sizeof text, "0x%08x", value);
    return std::string(text);
}

// Checks that all run: each failed one is printed under the run's name and kept in order, so
// that a test reports every miss before it fails on the first.
struct CheckList {
    std::string name;
    std::vector<std::string>& failed;
    void operator()(bool met, const std::string& what) const {
        if (met) return;
        std::printf("  check failed (%s): %s\n", name.c_str(), what.c_str());
        failed.push_back(what);
    }
};

// Host answers against the log of the guard's answers (the model's), in order.
bool host_answers(Bench& bench, const std::vector<int>& scans, const std::vector<bool>& stream,
                  std::vector<uint32_t>* values) {
    for (size_t i = 0; i < scans.size(); ++i) {
        const jtag::Captured cap = stream[i] ? jtag::decode_stream(bench.host.result(scans[i]))
                                             : jtag::decode_access(bench.host.result(scans[i]));
        if (cap.state != jtag::kAccDone || cap.overrun) return bench.fail("host capture not DONE or overrun");
        if (values) values->push_back(cap.data);
    }
    return true;
}

// ---- (1) loader holds the core, loads GCD through STREAM, reads it back, releases ----
bool jtag_load_gcd() {
    Bench bench("jtag_load_gcd", 11);
    Image image;
    if (!make_image(image, false)) return bench.fail("cannot read the GCD listing or its pairs");
    gcd_cores(bench, image.entry);
    bench.ram.mode = ks::GrantMode::kRandom;
    bench.ram.latency_lo = 0;
    bench.ram.latency_hi = 1;
    if (!bench.start()) return false;
    Loader loader{bench.host};
    loader.sysctl(true, false);
    if (!bench.run_host()) return false;
    if (!bench.run_until(20000, [&] { return bench.seen.init_done; }, "init_done")) return false;
    if (!bench.run(10)) return false;
    if (!bench.seen.core_rst) return bench.fail("core not held by the loader's request after init");
    uint64_t released_while_held = 0, held_cycles = 0;
    bench.after_edge = [&] {
        ++held_cycles;
        if (!bench.seen.core_rst) ++released_while_held;
    };
    const auto runs = runs_of(image);
    for (const auto& run : runs) loader.write(run.first, run.second);
    if (!bench.run_host()) return false;
    std::vector<std::vector<int>> read_scans;
    for (const auto& run : runs) read_scans.push_back(loader.read(run.first, run.second.size()));
    const int status_scan = loader.status();
    const int held_scan = loader.sysctl(false, false);
    if (!bench.run_host()) return false;
    uint64_t words = 0;
    for (size_t r = 0; r < runs.size(); ++r) {
        for (size_t i = 0; i < runs[r].second.size(); ++i) {
            const bool stream = i + 1 < runs[r].second.size();
            const jtag::Captured cap = stream ? jtag::decode_stream(bench.host.result(read_scans[r][i]))
                                              : jtag::decode_access(bench.host.result(read_scans[r][i]));
            if (cap.state != jtag::kAccDone || cap.resp != jtag::kRespOkay || cap.overrun ||
                cap.data != runs[r].second[i]) {
                char text[160];
                std::snprintf(text, sizeof text, "read-back of word 0x%x: state %u resp %u data 0x%08x, loaded 0x%08x",
                              runs[r].first + unsigned(i), cap.state, cap.resp, cap.data, runs[r].second[i]);
                return bench.fail(text);
            }
            if (bench.ram_data((runs[r].first + uint32_t(i)) << 2) != runs[r].second[i]) {
                return bench.fail("loaded word not in the RAM banks");
            }
            ++words;
        }
    }
    const uint32_t status = static_cast<uint32_t>(bench.host.result(status_scan));
    const jtag::StatusBits bits = jtag::decode_status(status & 0xFFFFFFu);
    if (bits.overrun || bits.error) return bench.fail("loader STATUS shows an overrun or an error");
    const uint32_t held = static_cast<uint32_t>(bench.host.result(held_scan));
    if ((held & 1u) != 1u) return bench.fail("SYSCTL does not capture the request as set");
    if (((held >> 8) & 1u) != 1u) return bench.fail("SYSCTL sys_status bit 0 (core in reset) not set while held");
    if (((status >> 24) & 1u) != 1u) return bench.fail("STATUS sys_status bit 0 (core in reset) not set while held");
    // Release: the core runs from reset.
    bench.after_edge = nullptr;
    loader.sysctl(false, true);
    if (!bench.run_host()) return false;
    if (!bench.run_until(200, [&] { return !bench.seen.core_rst; }, "core_rst to fall after the release")) return false;
    if (!wait_done(bench)) return false;
    if (!check_gcd(bench, image)) return false;
    // Results read back by the host.
    const auto result_scans = loader.read(kResultBase >> 2, 3 * image.pairs.size());
    if (!bench.run_host()) return false;
    for (size_t i = 0; i < result_scans.size(); ++i) {
        const bool stream = i + 1 < result_scans.size();
        const jtag::Captured cap = stream ? jtag::decode_stream(bench.host.result(result_scans[i]))
                                          : jtag::decode_access(bench.host.result(result_scans[i]));
        if (cap.state != jtag::kAccDone || cap.data != bench.ram_data(kResultBase + 4 * uint32_t(i))) {
            return bench.fail("host read of a GCD result differs from the RAM");
        }
    }
    figure("words loaded through STREAM and read back equal, core held", double(words), "all", true);
    figure("cycles with the core out of reset during the load and read-back", double(released_while_held), "0",
           released_while_held == 0 && held_cycles > 1000);
    figure("GCD results after the release (std::gcd)", double(image.pairs.size()), "pairs", true);
    std::printf("  compared cycles %llu\n", (unsigned long long)bench.figures.compared_cycles);
    return !bench.failed();
}

// ---- (2) GCD with the host reading the guard's registers and trace under full core load ----
bool gcd_host_trace() {
    Bench bench("gcd_host_trace", 12);
    Image image;
    if (!make_image(image, false)) return bench.fail("cannot read the GCD listing or its pairs");
    gcd_cores(bench, image.entry);
    if (!start_and_init(bench)) return false;
    backdoor_load(bench, image);
    Loader loader{bench.host};
    std::vector<uint32_t> offsets;
    for (uint32_t offset = tb::kRegId; offset <= tb::kRegLastMapped; ++offset) offsets.push_back(offset);
    for (uint32_t entry = 0; entry < 32; ++entry) offsets.push_back(tb::kRegTraceBase + entry);
    uint64_t reads = 0, core_request_cycles = 0, run_cycles = 0;
    std::vector<int> scans;
    std::vector<bool> stream;
    std::vector<uint32_t> read_offsets;
    bench.after_edge = [&] {
        ++run_cycles;
        if (bench.core_req.valid) ++core_request_cycles;
    };
    const size_t answers_before = bench.dbg_answers.size();
    size_t next = 0;
    // Single reads of every register and trace entry while the routine runs, and on while
    // the core spins in its halt loop (still a fetch in every cycle).
    while (next < 2 * offsets.size() && !bench.failed()) {
        // One ACCESS read per register, collected by the next scan.
        const uint32_t offset = offsets[next % offsets.size()];
        ++next;
        scans.push_back(loader.access(jtag::kOpRead, kGuardRegWindow | offset, 0));
        stream.push_back(false);
        read_offsets.push_back(offset);
        if (!bench.run_host()) return false;
        ++reads;
    }
    scans.push_back(loader.poll());
    stream.push_back(false);
    const bool done_during_reads = bench.ram_data(kDoneAddr) == 1;
    if (!wait_done(bench)) return false;
    // The trace as one STREAM read-back: the template's address advances by one per scan.
    const auto trace_scans = loader.read(kGuardRegWindow | tb::kRegTraceBase, 32);
    for (size_t i = 0; i < trace_scans.size(); ++i) {
        scans.push_back(trace_scans[i]);
        stream.push_back(i + 1 < trace_scans.size());
        read_offsets.push_back(tb::kRegTraceBase + uint32_t(i));
    }
    reads += 32;
    if (!bench.run_host()) return false;
    bench.after_edge = nullptr;
    if (!check_gcd(bench, image)) return false;
    // The capture of scan k is the answer of the read launched by scan k-1; a poll takes the
    // single reads' last answer, the trace read's STREAM scans and last poll its entries.
    std::vector<uint32_t> values;
    std::vector<int> answer_scans(scans.begin() + 1, scans.end());
    std::vector<bool> answer_stream(stream.begin() + 1, stream.end());
    if (!host_answers(bench, answer_scans, answer_stream, &values)) return false;
    std::printf("  GCD done %s the single reads\n", done_during_reads ? "during" : "after");
    const size_t answers = bench.dbg_answers.size() - answers_before;
    if (answers != values.size()) return bench.fail("host answers and bring-up responses differ in number");
    uint64_t matched = 0;
    for (size_t i = 0; i < values.size(); ++i) {
        if (values[i] != bench.dbg_answers[answers_before + i].rdata) return bench.fail("host read differs from the guard's answer");
        ++matched;
        if (read_offsets[i] == tb::kRegId && values[i] != kGuardId) return bench.fail("guard ID read through the loader");
    }
    const double load = run_cycles ? double(core_request_cycles) / double(run_cycles) : 0;
    figure("guard register and trace reads through the loader, all as answered", double(matched), "all",
           matched == reads);
    figure("core request cycles per cycle while the host reads (percent)", 100.0 * load, ">= 95", load >= 0.95);
    ram_figure(bench);
    return !bench.failed();
}

// ---- (3) external interrupts served by the handler at the Plasma vector ----
struct LineLog {
    bool active = false, fetched = false;
    uint64_t rise = 0, fetch = 0;
};

bool irq_handler() {
    Bench bench("irq_handler", 13);
    Image image;
    if (!make_image(image, true)) return bench.fail("cannot read the handler or GCD listings");
    bench.set_cores([] { return new tb::DirectedCore(); });
    bench.sys.wait_lo = 0;
    bench.sys.wait_hi = 3;
    bench.ram.mode = ks::GrantMode::kRandom;
    bench.ram.latency_lo = 0;
    bench.ram.latency_hi = 1;
    if (!start_and_init(bench)) return false;
    backdoor_load(bench, image);
    // The monitor's alarm on a latency above THRESHOLD, programmed by the core before the
    // routine starts from its boot stub.
    constexpr uint32_t kThreshold = 8;
    if (!write_reg(bench, slot_byte(kSlotIrqmon, ki::kOffThreshold), kThreshold)) return false;
    if (!write_reg(bench, slot_byte(kSlotIrqmon, ki::kOffCtrl), ki::kCtrlAlarmEn)) return false;
    const uint32_t entry = image.entry;
    bench.set_cores([entry] { return new tb::GcdCore(entry); });
    tb::Rng rng(1301);
    const int lines = bench.params.mon_lines();
    uint32_t mask = 0;
    LineLog log[8];
    bool previous[8] = {};
    uint64_t answered = 0, sum = 0, served = 0, withdrawn = 0, line_count[8] = {};
    uint32_t max_latency = 0, min_latency = 0xFFFFFFFFu, last = 0, service_last = 0, service_max = 0;
    bool raising = true;
    uint64_t core_irq_rises = 0;
    bool last_irq = false;
    bench.on_cycle = [&] {
        if (!raising) return;
        for (int i = 0; i < bench.params.ext_irq_w; ++i) {
            if (!((bench.ext_irq >> i) & 1) && rng.chance(1.0 / (100.0 * bench.params.ext_irq_w))) bench.ext_irq |= 1u << i;
        }
    };
    bench.after_edge = [&] {
        // The harness's own event log, from what it drives and what the core does.
        const uint64_t now = bench.cycle - 1;
        const tb::CoreRequest& req = bench.core_req;
        const bool granted = req.valid && bench.seen.core_grant;
        if (granted && req.we == 0xF && req.addr == (kPlasmaMaskByte >> 2)) mask = req.wdata;
        const bool fetch = granted && req.we == 0 && req.addr == kVectorWord;
        for (int line = 4; line < lines; ++line) {
            const int ext = line - 4;
            const bool high = ((bench.want.mon_lines >> line) & 1) != 0;
            const bool own = ((bench.seen_ext >> ext) & 1) && ((mask >> (8 + ext)) & 1);
            if (high != own) bench.fail("the harness's masked line differs from the model's");
            LineLog& entry = log[line];
            if (own && !previous[line]) entry = {true, false, now, 0};
            if (!own && previous[line]) {
                if (entry.active && !entry.fetched) ++withdrawn;
                if (entry.fetched) {
                    ++served;
                    service_last = static_cast<uint32_t>(now - entry.fetch);
                    service_max = std::max(service_max, service_last);
                }
                entry.active = false;
            }
            previous[line] = own;
            if (entry.active && !entry.fetched && fetch && now - entry.rise >= 1) {
                const uint32_t latency = static_cast<uint32_t>(now - entry.rise);
                entry.fetched = true;
                entry.fetch = now;
                ++answered;
                sum += latency;
                ++line_count[line];
                max_latency = std::max(max_latency, latency);
                min_latency = std::min(min_latency, latency);
                last = latency;
            }
        }
        if (bench.seen.core_irq && !last_irq) ++core_irq_rises;
        last_irq = bench.seen.core_irq;
    };
    if (!wait_done(bench, 6000000)) return false;
    raising = false;
    if (!bench.run_until(5000, [&] { return bench.ext_irq == 0; }, "the last interrupts to be served")) return false;
    if (!bench.run(200)) return false;
    if (!check_gcd(bench, image)) return false;
    // The monitor's registers, read by the core, against the log.
    bench.on_cycle = nullptr;
    bench.after_edge = nullptr;
    if (!directed_cores(bench)) return false;
    if (!bench.run(bench.params.delay + 4)) return false;
    uint32_t count = 0, total = 0, max_reg = 0, min_reg = 0, last_reg = 0;
    const uint32_t base = slot_byte(kSlotIrqmon, 0);
    if (!read_reg(bench, base + ki::kOffCount, &count)) return false;
    if (!read_reg(bench, base + ki::kOffSum, &total)) return false;
    if (!read_reg(bench, base + ki::kOffMax, &max_reg)) return false;
    if (!read_reg(bench, base + ki::kOffMin, &min_reg)) return false;
    if (!read_reg(bench, base + ki::kOffLast, &last_reg)) return false;
    uint32_t service_last_reg = 0, service_max_reg = 0, withdrawn_reg = 0, unanswered_reg = 0;
    if (!read_reg(bench, base + ki::kOffWithdrawn, &withdrawn_reg)) return false;
    if (!read_reg(bench, base + ki::kOffUnanswered, &unanswered_reg)) return false;
    if (!read_reg(bench, base + ki::kOffServiceLast, &service_last_reg)) return false;
    if (!read_reg(bench, base + ki::kOffServiceMax, &service_max_reg)) return false;
    bool lines_ok = true;
    for (int line = 4; line < lines; ++line) {
        uint32_t value = 0;
        if (!read_reg(bench, base + ki::off_line_count(line), &value)) return false;
        lines_ok &= value == line_count[line];
    }
    std::printf("  %llu interrupts answered, %llu served, %llu core_irq rises; latency min %u max %u\n",
                (unsigned long long)answered, (unsigned long long)served, (unsigned long long)core_irq_rises,
                min_latency, max_latency);
    figure("irqmon COUNT equals the harness's event log", double(count), "= log", count == answered && answered > 20);
    figure("irqmon SUM of latencies equals the event log", double(total), "= log", total == sum);
    figure("irqmon MAX latency equals the event log", double(max_reg), "= log", max_reg == max_latency);
    figure("irqmon MIN latency equals the event log", double(min_reg), "= log", min_reg == min_latency);
    figure("irqmon LAST latency equals the event log", double(last_reg), "= log", last_reg == last);
    figure("irqmon per-line counts equal the event log", double(lines - 4), "lines", lines_ok);
    uint32_t irq_status = 0, mon_status = 0;
    if (!read_reg(bench, kPlasmaStatusByte, &irq_status)) return false;
    if (!read_reg(bench, base + ki::kOffStatus, &mon_status)) return false;
    const bool above = max_latency > kThreshold;
    figure("irqmon alarm (IRQ_STATUS bit 4, STATUS.LATENCY) as the log's latencies above THRESHOLD 8",
           double(max_latency), "max > 8", above && ((irq_status >> kIrqAlarm) & 1u) == uint32_t(above) &&
           ((mon_status & ki::kStatusLatency) != 0) == above);
    figure("irqmon WITHDRAWN equals the event log", double(withdrawn_reg), "= log", withdrawn_reg == withdrawn);
    figure("irqmon UNANSWERED (no limit set)", double(unanswered_reg), "0", unanswered_reg == 0);
    figure("irqmon SERVICE_LAST equals the event log", double(service_last_reg), "= log", service_last_reg == service_last);
    figure("irqmon SERVICE_MAX equals the event log", double(service_max_reg), "= log",
           service_max_reg == service_max && served == answered);
    return !bench.failed();
}

// ---- (4) RAM errors while the core runs; a double-bit error through the controller ----
bool ram_errors() {
    Bench bench("ram_errors", 14);
    Image image;
    if (!make_image(image, false)) return bench.fail("cannot read the GCD listing or its pairs");
    gcd_cores(bench, image.entry);
    bench.ram.mode = ks::GrantMode::kRandom;
    bench.ram.latency_lo = 0;
    bench.ram.latency_hi = 1;
    if (!start_and_init(bench)) return false;
    backdoor_load(bench, image);
    tb::Rng rng(1401);
    uint64_t flips = 0;
    auto flip_one = [&](uint32_t avoid) {
        const uint32_t word = rng.range(0x400 >> 2, 0x1900 >> 2);
        const int lane = static_cast<int>(rng.range(0, 3));
        if (word == avoid || bench.lane_errors(word, lane) != 0) return;
        bench.ram.flip(word, lane, static_cast<uint16_t>(1u << rng.range(0, 12)));
        ++flips;
    };
    for (int i = 0; i < 60; ++i) flip_one(~0u);
    bench.on_cycle = [&] {
        if (rng.chance(0.003)) flip_one(bench.seen.ram_req ? bench.seen.ram_addr : 0xFFFFFFFFu);
    };
    if (!wait_done(bench)) return false;
    bench.on_cycle = nullptr;
    if (!check_gcd(bench, image)) return false;
    if (!directed_cores(bench)) return false;
    if (!bench.run(bench.params.delay + 4)) return false;
    // The scrubber corrects what the core did not read; the counts are read once no lane
    // holds an error, so no count changes during the reads.
    auto error_lanes = [&] {
        uint64_t lanes = 0;
        for (uint32_t word = 0; word < bench.ram.words(); ++word) {
            for (int lane = 0; lane < ks::kLanes; ++lane) lanes += bench.lane_errors(word, lane) != 0;
        }
        return lanes;
    };
    if (!bench.run_until(200000, [&] { return bench.cycle % 64 == 0 && error_lanes() == 0; }, "the scrubber to correct every lane")) return false;
    if (!bench.run(16)) return false;
    uint32_t ce_count = 0, ue_count = 0, status = 0;
    const uint64_t ce_before = bench.ce_expected;
    if (!read_reg(bench, slot_byte(kSlotScrub, ks::kRegCeCount), &ce_count)) return false;
    if (!read_reg(bench, slot_byte(kSlotScrub, ks::kRegUeCount), &ue_count)) return false;
    if (bench.ce_expected != ce_before) return bench.fail("single-bit errors still read during the count reads");
    figure("single-bit errors injected while the core runs", double(flips), "> 0", flips > 0);
    figure("CE_COUNT against the bench's count of single-bit errors read", double(ce_count), "= bench",
           ce_count == uint32_t(ce_before) && ce_before > 0);
    figure("UE_COUNT with single-bit errors only", double(ue_count), "0", ue_count == 0);
    // A double-bit error, unmasked at the controller: IRQ_STATUS bit 1 and core_irq.
    if (!write_reg(bench, kPlasmaMaskByte, 1u << kIrqScrubUe)) return false;
    const uint32_t victim = 0x1F00 >> 2;
    bench.load_word(victim, 0x12345678u);
    bench.ram.flip(victim, 2, 0x0005);
    uint64_t irq_cycle = 0;
    const uint64_t before = bench.cycle;
    bench.after_edge = [&] {
        if (bench.seen.core_irq && irq_cycle == 0) irq_cycle = bench.cycle;
    };
    AccessResult read_result;
    if (!core_access(bench, victim << 2, 0, 0, &read_result)) return false;
    if (!bench.run(20)) return false;
    bench.after_edge = nullptr;
    if (!read_reg(bench, kPlasmaStatusByte, &status)) return false;
    figure("double-bit error raises core_irq through the controller", irq_cycle ? double(irq_cycle - before) : -1,
           "raised", irq_cycle != 0);
    figure("IRQ_STATUS scrub uncorrectable bit", double((status >> kIrqScrubUe) & 1u), "1",
           ((status >> kIrqScrubUe) & 1u) == 1);
    // The correctable-count threshold: one more single-bit error reaches it and raises
    // the scrubber's correctable interrupt through the controller.
    uint32_t count_now = 0;
    if (!read_reg(bench, slot_byte(kSlotScrub, ks::kRegCeCount), &count_now)) return false;
    if (!write_reg(bench, slot_byte(kSlotScrub, ks::kRegCeThreshold), count_now + 1)) return false;
    if (!write_reg(bench, kPlasmaMaskByte, 1u << kIrqScrubCe)) return false;
    if (bench.seen.core_irq) return bench.fail("core_irq high before the threshold is reached");
    const uint32_t second = 0x1E00 >> 2;
    bench.load_word(second, 0x0BADF00Du);
    bench.ram.flip(second, 1, 0x0010);
    uint64_t ce_irq_cycle = 0;
    bench.after_edge = [&] {
        if (bench.seen.core_irq && ce_irq_cycle == 0) ce_irq_cycle = bench.cycle;
    };
    AccessResult ce_read;
    if (!core_access(bench, second << 2, 0, 0, &ce_read)) return false;
    if (!bench.run(20)) return false;
    bench.after_edge = nullptr;
    if (!read_reg(bench, kPlasmaStatusByte, &status)) return false;
    figure("single-bit error read back corrected", double(ce_read.rdata == 0x0BADF00Du), "1",
           ce_read.rdata == 0x0BADF00Du);
    figure("CE threshold reached raises core_irq through the controller", ce_irq_cycle ? 1 : 0, "raised",
           ce_irq_cycle != 0 && ((status >> kIrqScrubCe) & 1u) == 1);
    return !bench.failed();
}

// ---- (5) a flipped shadow output flagged by the lockstep within its bound ----
bool lockstep_flip() {
    Image image;
    bool ok = true;
    uint64_t clean_cycles = 0, flagged = 0, max_delay = 0;
    const int fields = 4;
    for (int field = 0; field < fields && ok; ++field) {
        Bench bench("lockstep_flip", 15 + field);
        if (!make_image(image, false)) return bench.fail("cannot read the GCD listing or its pairs");
        gcd_cores(bench, image.entry);
        if (!start_and_init(bench)) return false;
        backdoor_load(bench, image);
        tb::Rng rng(1501 + field);
        const uint64_t flip_at = bench.cycle + 100 + rng.range(0, 1500);
        uint64_t flipped_cycle = 0, error_cycle = 0;
        bench.on_cycle = [&] {
            if (flipped_cycle || bench.cycle < flip_at) return;
            // The flip goes on a compared field of a cycle in which it is compared.
            tb::CoreRequest shd = bench.shadow.request(false);
            if (!shd.valid) return;
            if (field == 1 || field == 2) {
                if (field == 2 && shd.we == 0) return;
            }
            switch (field) {
            case 0: bench.shadow_flip.addr = 1u << rng.range(0, 29); break;
            case 1: bench.shadow_flip.we = 1u << rng.range(0, 3); break;
            case 2: bench.shadow_flip.wdata = 1u << rng.range(0, 31); break;
            default: bench.shadow_flip.req = true; break;
            }
            flipped_cycle = bench.cycle;
            bench.clean_lockstep = false;
        };
        bench.after_edge = [&] {
            if (!flipped_cycle && bench.seen.error_p == bench.seen.error_n) bench.fail("false alarm on a clean run");
            if (!flipped_cycle) ++clean_cycles;
            if (flipped_cycle && !error_cycle && bench.seen.error_p == bench.seen.error_n) error_cycle = bench.cycle;
        };
        if (!bench.run_until(40000, [&] { return error_cycle != 0 && bench.cycle > error_cycle + 10; },
                             "the lockstep error after the flip")) {
            ok = false;
            break;
        }
        const uint64_t delay = error_cycle - flipped_cycle;
        max_delay = std::max(max_delay, delay);
        ++flagged;
        // The error as the system reads it: SYS_STATUS, the lockstep's STATUS, the loader.
        bench.on_cycle = nullptr;
        bench.after_edge = nullptr;
        if (!directed_cores(bench)) return false;
        if (!bench.run(bench.params.delay + 4)) return false;
        uint32_t sys_status = 0, ls_status = 0;
        if (!read_reg(bench, slot_byte(kSlotRegs, kRegSysStatus), &sys_status)) return false;
        if (!read_reg(bench, slot_byte(kSlotLockstep, kl::kRegStatus), &ls_status)) return false;
        Loader loader{bench.host};
        const int scan = loader.sysctl(false, false);
        if (!bench.run_host()) return false;
        const uint32_t captured = static_cast<uint32_t>(bench.host.result(scan));
        if (!((sys_status >> 4) & 1u)) ok = bench.fail("SYS_STATUS lockstep bit not set after the error");
        if (!(ls_status & kl::kStatusError)) ok = bench.fail("kite_lockstep STATUS.ERROR not set after the error");
        if (!((captured >> (8 + 3)) & 1u)) ok = bench.fail("loader's sys_status lockstep bit not set after the error");
        ok &= !bench.failed();
    }
    figure("flipped shadow outputs flagged on the two-rail pair", double(flagged), "4 of 4", flagged == 4);
    figure("cycles from the flipped output to the pair equal, worst", double(max_delay), "<= 2", max_delay <= 2);
    figure("false alarms over the clean cycles before the flips", double(clean_cycles), "0 alarms", ok);
    return ok;
}

// ---- (6) stuck peripheral on m_sys_*, (7) stuck APB completer ----
bool stuck_target(bool apb_slot) {
    Bench bench(apb_slot ? "apb_stuck" : "sys_stuck", apb_slot ? 17 : 16);
    bench.set_cores([] { return new tb::DirectedCore(); });
    if (!start_and_init(bench)) return false;
    const uint32_t offset = 0x40;
    const uint32_t target = apb_slot ? slot_byte(kSlotExt, offset) : 0x30000100u;
    uint64_t exact = 0, aborts = 0, completed_early = 0, early_cases = 0;
    bool idle_after = true, psel_in_abort = false;
    const uint32_t limit = static_cast<uint32_t>(bench.params.timeout);
    // The word the target holds, as the specification says the accesses leave it.
    uint32_t held = apb_slot ? (0xA5000000u | offset) : (target >> 2) * 0x9E3779B1u;
    // Kinds: 0 stuck; on slot 4 also 1, PREADY in the abort cycle (the abort's PSEL low
    // ends the transfer: nothing performed), and 2, PREADY one cycle earlier (completed).
    const int cases = apb_slot ? 3 : 1;
    for (int kind = 0; kind < cases; ++kind) {
        for (int repeat = 0; repeat < 3; ++repeat) {
            const bool write = repeat == 1;
            const uint32_t wdata = 0x5A5A0000u + uint32_t(16 * kind + repeat);
            if (apb_slot) {
                bench.apb.stuck = kind == 0;
                // PREADY in cycle 2 + waits (capture, SETUP, then ACCESS).
                bench.apb.wait_lo = bench.apb.wait_hi = kind == 1 ? limit - 2 : limit - 3;
            } else {
                bench.sys.stuck = true;
            }
            const uint64_t transfers_before = bench.apb.transfers, sys_before = bench.sys.accesses;
            bool grant_seen = false;
            uint64_t grant_at = 0;
            bench.after_edge = [&] {
                if (!grant_seen && bench.seen.core_grant && bench.core_req.valid) {
                    grant_seen = true;
                    grant_at = bench.cycle - 1;
                    if (bench.seen.sys_req && !apb_slot) idle_after = false;
                    if (bench.seen.apb_psel && kind != 2) psel_in_abort = true;
                } else if (grant_seen && bench.cycle - 1 == grant_at + 1) {
                    if (bench.seen.apb_psel || bench.seen.apb_penable || bench.seen.sys_req) idle_after = false;
                }
            };
            AccessResult result;
            if (!core_access(bench, target, write ? 0xF : 0, wdata, &result, limit + 50)) return false;
            bench.after_edge = nullptr;
            const bool performed = apb_slot ? bench.apb.transfers != transfers_before : bench.sys.accesses != sys_before;
            if (kind == 2) {
                ++early_cases;
                const bool ok = result.grant_cycle == limit - 1 && performed && (write || result.rdata == held);
                completed_early += ok;
                if (write) held = wdata;
            } else {
                ++aborts;
                exact += result.grant_cycle == limit && !performed && (write || result.rdata == 0);
            }
            bench.sys.stuck = false;
            bench.apb.stuck = false;
            bench.apb.wait_lo = bench.apb.wait_hi = 0;
            // The next access to the same target is served at once and finds the word as left.
            AccessResult next;
            if (!core_access(bench, target, 0, 0, &next)) return false;
            if (next.grant_cycle > (apb_slot ? 2u : 0u)) return bench.fail("target busy after the abort");
            if (next.rdata != held) return bench.fail("an aborted write reached the target, or a completed one did not");
        }
    }
    figure(apb_slot ? "stuck APB completer: aborts at exactly the guard's limit, nothing performed"
                    : "stuck peripheral on m_sys_*: aborts at exactly the guard's limit, nothing performed",
           double(exact), "all", exact == aborts);
    figure("bridge and decode idle in the cycle after the abort", idle_after ? 1 : 0, "1", idle_after);
    if (apb_slot) {
        figure("PSEL in the abort cycle", psel_in_abort ? 1 : 0, "0", !psel_in_abort);
        figure("PREADY one cycle before the limit: completed by the completer", double(completed_early), "all",
               completed_early == early_cases);
    }
    return !bench.failed();
}

bool sys_stuck() { return stuck_target(false); }
bool apb_stuck() { return stuck_target(true); }

// ---- (8) APB windows, unmapped slot and PSLVERR, bus-error record ----
bool apb_errors() {
    Bench bench("apb_errors", 18);
    bench.set_cores([] { return new tb::DirectedCore(); });
    if (!start_and_init(bench)) return false;
    uint32_t value = 0;
    uint64_t pauses = 0, max_pauses_ok = 0, max_pauses_err = 0;
    if (!read_reg(bench, slot_byte(kSlotRegs, kRegId), &value, &pauses)) return false;
    if (!expect(bench, "ID", value, kIdValue)) return false;
    max_pauses_ok = std::max(max_pauses_ok, pauses);
    if (!read_reg(bench, slot_byte(kSlotRegs, kRegConfig), &value, &pauses)) return false;
    const uint32_t config = uint32_t(bench.params.ext_irq_w) | (uint32_t(bench.params.delay) << 4) |
                            (uint32_t(bench.params.ram_bytes_log2) << 8) | (uint32_t(bench.params.timeout) << 16);
    if (!expect(bench, "CONFIG", value, config)) return false;
    // The Plasma mask word and the slot's offset are one register.
    if (!write_reg(bench, kPlasmaMaskByte, 0x00000F22u)) return false;
    if (!read_reg(bench, slot_byte(kSlotRegs, kRegIrqMask), &value)) return false;
    if (!expect(bench, "IRQ_MASK through the Plasma word", value, 0x00000F22u & ((1u << (8 + bench.params.ext_irq_w)) - 1))) return false;
    if (!write_reg(bench, kPlasmaMaskByte, 0)) return false;
    // External slot: a write and its read-back; zero-wait pause count.
    if (!write_reg(bench, slot_byte(kSlotExt, 0x10), 0xCAFE0001u)) return false;
    if (!read_reg(bench, slot_byte(kSlotExt, 0x10), &value, &pauses)) return false;
    if (!expect(bench, "slot 4 read-back", value, 0xCAFE0001u)) return false;
    max_pauses_ok = std::max(max_pauses_ok, pauses);
    // Unmapped slot 7: error completion, bus error UNMAPPED.
    if (!read_reg(bench, slot_byte(7, 0x20), &value, &pauses)) return false;
    if (!expect(bench, "unmapped slot read data", value, 0)) return false;
    max_pauses_err = std::max(max_pauses_err, pauses);
    uint32_t status = 0, addr = 0;
    if (!read_reg(bench, slot_byte(kSlotRegs, kRegBuserrStatus), &status)) return false;
    if (!read_reg(bench, slot_byte(kSlotRegs, kRegBuserrAddr), &addr)) return false;
    if (!expect(bench, "BUSERR_STATUS after an unmapped read", status, 1u | (kKindUnmapped << 2))) return false;
    if (!expect(bench, "BUSERR_ADDR after an unmapped read", addr, slot_byte(7, 0x20))) return false;
    // The record keeps the first error.
    if (!write_reg(bench, slot_byte(kSlotExt, 0x900), 1)) return false;
    if (!read_reg(bench, slot_byte(kSlotRegs, kRegBuserrAddr), &addr)) return false;
    if (!expect(bench, "BUSERR_ADDR keeps the first error", addr, slot_byte(7, 0x20))) return false;
    if (!write_reg(bench, slot_byte(kSlotRegs, kRegBuserrStatus), 1)) return false;
    if (!read_reg(bench, slot_byte(kSlotRegs, kRegBuserrStatus), &status)) return false;
    if (!expect(bench, "BUSERR_STATUS after the clear", status & 1u, 0)) return false;
    // PSLVERR from the external completer (a write), kind PSLVERR, direction WRITE.
    bench.apb.wait_lo = bench.apb.wait_hi = 2;
    if (!write_reg(bench, slot_byte(kSlotExt, 0x904), 7)) return false;
    bench.apb.wait_lo = bench.apb.wait_hi = 0;
    if (!read_reg(bench, slot_byte(kSlotRegs, kRegBuserrStatus), &status)) return false;
    if (!expect(bench, "BUSERR_STATUS after PSLVERR on a write", status, 1u | 2u | (kKindPslverr << 2))) return false;
    if (!write_reg(bench, slot_byte(kSlotRegs, kRegBuserrStatus), 1)) return false;
    // A sub-word write to the APB window: SUBWORD, nothing written.
    AccessResult sub;
    if (!core_access(bench, slot_byte(kSlotExt, 0x10), 0x3, 0x0000BEEFu, &sub)) return false;
    max_pauses_err = std::max(max_pauses_err, sub.pauses);
    if (!read_reg(bench, slot_byte(kSlotExt, 0x10), &value)) return false;
    if (!expect(bench, "slot 4 word after a sub-word write", value, 0xCAFE0001u)) return false;
    if (!read_reg(bench, slot_byte(kSlotRegs, kRegBuserrStatus), &status)) return false;
    if (!expect(bench, "BUSERR_STATUS after a sub-word write", status, 1u | 2u | (kKindSubword << 2))) return false;
    // The bus error is an interrupt source: IRQ_STATUS bit 5 follows ERROR.
    if (!read_reg(bench, kPlasmaStatusByte, &value)) return false;
    if (!expect(bench, "IRQ_STATUS bus-error bit", (value >> kIrqBusError) & 1u, 1)) return false;
    // Unmapped offset of slot 3: the completer's PSLVERR.
    if (!write_reg(bench, slot_byte(kSlotRegs, kRegBuserrStatus), 1)) return false;
    if (!read_reg(bench, slot_byte(kSlotRegs, 0x200), &value, &pauses)) return false;
    // A PSLVERR completion is a zero-wait APB transfer (SETUP and ACCESS).
    max_pauses_ok = std::max(max_pauses_ok, pauses);
    if (!read_reg(bench, slot_byte(kSlotRegs, kRegBuserrStatus), &status)) return false;
    if (!expect(bench, "BUSERR_STATUS after an unmapped offset of slot 3", status, 1u | (kKindPslverr << 2))) return false;
    // Blocks' own slots answer their IDs' block codes.
    if (!read_reg(bench, slot_byte(kSlotScrub, ks::kRegId), &value)) return false;
    if (!expect(bench, "kite_scrub ID block code", value >> 16, ks::kIdValue >> 16)) return false;
    if (!read_reg(bench, slot_byte(kSlotLockstep, kl::kRegId), &value)) return false;
    if (!expect(bench, "kite_lockstep ID block code", value >> 16, kl::kIdValue >> 16)) return false;
    if (!read_reg(bench, slot_byte(kSlotIrqmon, ki::kOffId), &value)) return false;
    if (!expect(bench, "kite_irqmon ID block code", value >> 16, ki::kIdValue >> 16)) return false;
    figure("core pause cycles per zero-wait APB access", double(max_pauses_ok), "2", max_pauses_ok == 2);
    figure("core pause cycles per error completion", double(max_pauses_err), "1", max_pauses_err == 1);
    return !bench.failed();
}

// ---- directed cases of the verification plan: windows, hold breaks between windows,
// interrupt latency of the port-visible sources, software init, the loader's request
// across a system reset ----
bool directed_cases() {
    Bench bench("directed_cases", 19);
    bench.set_cores([] { return new tb::DirectedCore(); });
    if (!start_and_init(bench)) return false;
    const uint32_t words = bench.ram.words();
    const uint32_t ram_byte = (words - 4) << 2;
    const uint32_t sys_byte = 0x40000010u;
    uint32_t value = 0;
    // Every window: RAM, system port (wait states), the five APB slots, the Plasma words.
    if (!write_reg(bench, ram_byte, 0x11223344u)) return false;
    if (!read_reg(bench, ram_byte, &value) || !expect(bench, "RAM word", value, 0x11223344u)) return false;
    bench.sys.wait_lo = bench.sys.wait_hi = 2;
    if (!write_reg(bench, sys_byte, 0x55667788u)) return false;
    if (!read_reg(bench, sys_byte, &value) || !expect(bench, "system port word", value, 0x55667788u)) return false;
    bench.sys.wait_lo = bench.sys.wait_hi = 0;
    for (int slot = 0; slot < 5; ++slot) {
        if (!read_reg(bench, slot_byte(slot, 0), &value)) return false;
    }
    if (!read_reg(bench, kPlasmaStatusByte, &value)) return false;

    // Interrupt latency, every source the ports show: an external line rising in cycle t
    // raises core_irq in t+1; a bus error completed in t, in t+2.
    const uint32_t all_lines = ((1u << (8 + bench.params.ext_irq_w)) - 1) & ~((1u << kIrqFault) | (1u << kIrqAlarm));
    if (!write_reg(bench, kPlasmaMaskByte, all_lines)) return false;
    uint64_t ext_ok = 0;
    for (int line = 0; line < bench.params.ext_irq_w; ++line) {
        if (!bench.run(5)) return false;
        if (bench.seen.core_irq) return bench.fail("core_irq high before the external line");
        bench.ext_irq = 1u << line;
        const uint64_t rise = bench.cycle;
        if (!bench.step()) return false;
        if (bench.seen.core_irq) return bench.fail("core_irq in the cycle of the source's rise");
        if (!bench.step()) return false;
        if (!bench.seen.core_irq) return bench.fail("core_irq not one cycle after the external line");
        ext_ok += bench.cycle - 1 - rise == 1;
        bench.ext_irq = 0;
        if (!bench.run(3)) return false;
    }
    figure("external lines: core_irq one cycle after the line rises", double(ext_ok), "all lines",
           ext_ok == uint64_t(bench.params.ext_irq_w));
    uint64_t grant_cycle = 0, irq_cycle = 0;
    bench.after_edge = [&] {
        if (!grant_cycle && bench.seen.core_grant && bench.core_req.valid) grant_cycle = bench.cycle - 1;
        if (!irq_cycle && bench.seen.core_irq) irq_cycle = bench.cycle - 1;
    };
    if (!read_reg(bench, slot_byte(9, 0x10), &value)) return false;
    bench.after_edge = nullptr;
    figure("bus error: cycles from the error completion to core_irq", double(irq_cycle - grant_cycle), "2",
           irq_cycle == grant_cycle + 2);
    if (!write_reg(bench, slot_byte(kSlotRegs, kRegBuserrStatus), 1)) return false;
    if (!write_reg(bench, kPlasmaMaskByte, 0)) return false;

    // Hold breaks that move a paused request to another window: the old target sees a
    // withdrawal, the new one a new request; the guard flags PROTOCOL.
    struct Break {
        const char* name;
        uint32_t from, to;
    };
    const Break breaks[] = {{"system port to RAM", sys_byte, ram_byte},
                            {"APB slot 4 to the system port", slot_byte(kSlotExt, 0x20), sys_byte},
                            {"RAM to APB slot 3", ram_byte, slot_byte(kSlotRegs, kRegId)}};
    uint64_t moved = 0;
    // The guard's fault as a source: core_irq one cycle after fault rises.
    if (!write_reg(bench, kPlasmaMaskByte, 1u << kIrqFault)) return false;
    uint64_t fault_rise = 0, fault_irq = 0;
    bench.after_edge = [&] {
        if (!fault_rise && bench.seen.fault) fault_rise = bench.cycle - 1;
        if (!fault_irq && bench.seen.core_irq) fault_irq = bench.cycle - 1;
    };
    for (const Break& hold_break : breaks) {
        bench.sys.wait_lo = bench.sys.wait_hi = 4;
        bench.apb.wait_lo = bench.apb.wait_hi = 4;
        bench.ram.mode = ks::GrantMode::kFixed;
        bench.ram.latency = 4;
        const uint64_t sys_before = bench.sys.accesses, apb_before = bench.apb.transfers, early_before = bench.apb.ended_early;
        tb::DirectedAccess access;
        access.req.valid = true;
        access.req.addr = hold_break.from >> 2;
        access.req.we = 0;
        access.break_after = 1;
        access.how = tb::HoldBreak::kAddress;
        access.new_addr = hold_break.to >> 2;
        AccessResult result;
        if (!directed_access(bench, access, &result)) return false;
        bool ok = bench.seen.fault && bench.seen.fault_code == tb::kFaultProtocol;
        if (hold_break.from == sys_byte) ok &= bench.sys.accesses == sys_before;
        if (hold_break.from == slot_byte(kSlotExt, 0x20)) ok &= bench.apb.transfers == apb_before && bench.apb.ended_early == early_before + 1;
        if (hold_break.to == sys_byte) ok &= bench.sys.accesses == sys_before + 1;
        if (hold_break.to == slot_byte(kSlotRegs, kRegId)) ok &= result.rdata == kIdValue;
        if (!ok) return bench.fail(std::string("hold break ") + hold_break.name + ": wrong target or no PROTOCOL fault");
        ++moved;
        bench.ram.latency = 0;
        bench.sys.wait_lo = bench.sys.wait_hi = 0;
        bench.apb.wait_lo = bench.apb.wait_hi = 0;
    }
    figure("hold breaks moved between windows, served by the new target", double(moved), "3", moved == 3);
    bench.after_edge = nullptr;
    figure("guard fault: cycles from fault to core_irq", double(fault_irq - fault_rise), "1",
           fault_rise != 0 && fault_irq == fault_rise + 1);
    if (!write_reg(bench, kPlasmaMaskByte, 0)) return false;
    {
        // The loader sees the fault and the frozen trace in its system status.
        Loader status_loader{bench.host};
        const int scan = status_loader.sysctl(false, false);
        if (!bench.run_host()) return false;
        const uint32_t captured = static_cast<uint32_t>(bench.host.result(scan));
        const uint32_t want = (uint32_t(bench.seen.fault) << 1) | (uint32_t(bench.seen.trace_frozen) << 2);
        if (((captured >> 8) & 0x6u) != want || !bench.seen.fault) {
            return bench.fail("loader's sys_status does not show the guard's fault and frozen trace");
        }
    }

    // Software init: the core is held for the whole init and released one cycle after it.
    if (!read_reg(bench, slot_byte(kSlotScrub, ks::kRegCtrl), &value)) return false;
    if (!expect(bench, "kite_scrub CTRL reset value", value, 0xF)) return false;
    uint64_t init_cycles = 0, held_in_init = 0, release_delay = 0, init_end = 0;
    bool in_init = false;
    bench.after_edge = [&] {
        if (!bench.seen.init_done) {
            in_init = true;
            ++init_cycles;
        }
        if (in_init && bench.seen.init_done && !init_end) init_end = bench.cycle - 1;
        if (in_init && !init_end && bench.seen.core_rst) ++held_in_init;
        if (init_end && !release_delay && !bench.seen.core_rst) release_delay = bench.cycle - 1 - init_end;
    };
    {
        auto* primary = dynamic_cast<tb::DirectedCore*>(bench.primary.driver.get());
        tb::DirectedAccess access;
        access.req.valid = true;
        access.req.addr = slot_byte(kSlotScrub, ks::kRegCtrl) >> 2;
        access.req.we = 0xF;
        access.req.wdata = 0xF | ks::kCtrlInitBit;
        primary->queue.push_back(access);
        bench.shadow_later([&bench, access] {
            auto* shadow = dynamic_cast<tb::DirectedCore*>(bench.shadow.driver.get());
            if (shadow) shadow->queue.push_back(access);
        });
    }
    if (!bench.run_until(4 * words + 100, [&] { return release_delay != 0; }, "the core's release after a software init")) return false;
    bench.after_edge = nullptr;
    figure("software init: cycles with init running", double(init_cycles), "= words", init_cycles == words);
    figure("software init: init cycles with the core held (core_rst one cycle later)", double(held_in_init),
           "= words - 1", held_in_init + 1 == init_cycles);
    figure("software init: core_rst falls cycles after init_done rises", double(release_delay), "1", release_delay == 1);
    if (bench.ram_data(ram_byte) != 0) return bench.fail("RAM word not erased by the software init");

    // The loader's request survives a system reset and holds the core until cleared.
    Loader loader{bench.host};
    loader.sysctl(true, false);
    if (!bench.run_host()) return false;
    if (!bench.run(10)) return false;
    uint64_t released_while_requested = 0;
    bench.after_edge = [&] {
        if (bench.core_rst_req() && !bench.seen.core_rst) ++released_while_requested;
    };
    bench.rst = true;
    if (!bench.run(3)) return false;
    bench.rst = false;
    if (!bench.run_until(4 * words + 100, [&] { return bench.seen.init_done; }, "init after the system reset")) return false;
    if (!bench.run(50)) return false;
    const int held_scan = loader.sysctl(false, false);
    if (!bench.run_host()) return false;
    const uint32_t held = static_cast<uint32_t>(bench.host.result(held_scan));
    const bool still_held = bench.seen.core_rst;
    loader.sysctl(false, true);
    if (!bench.run_host()) return false;
    uint64_t after_clear = 0;
    if (!bench.run_until(100, [&] { ++after_clear; return !bench.seen.core_rst; }, "core_rst to fall after the clear")) return false;
    bench.after_edge = nullptr;
    figure("loader's request across a system reset: core released while requested", double(released_while_requested),
           "0", released_while_requested == 0 && still_held && (held & 1u) == 1u && ((held >> 8) & 1u) == 1u);
    return !bench.failed();
}

// ---- (9) random traffic over every window, all of the above mixed ----
class RandomSysCore : public tb::CoreDriver {
public:
    RandomSysCore(uint64_t seed, uint32_t ram_words) : seed_(seed), rng_(seed), ram_words_(ram_words) { fresh(); }
    tb::CoreRequest request() override { return current_; }
    void edge(bool grant, uint32_t) override {
        if (!current_.valid) {
            if (gap_ > 0) --gap_;
            if (gap_ == 0) current_ = make();
            return;
        }
        if (grant) {
            ++requests;
            if (rng_.chance(0.2)) {
                current_ = tb::CoreRequest();
                gap_ = rng_.range(1, 4);
            } else {
                current_ = make();
            }
        }
    }
    void on_reset() override { fresh(); }
    uint64_t requests = 0;

private:
    // A reset restarts the sequence, so the shadow, reset some cycles later, repeats it.
    void fresh() {
        rng_ = tb::Rng(seed_);
        current_ = tb::CoreRequest();
        gap_ = 1;
    }
    tb::CoreRequest make() {
        static const uint8_t kLegal[] = {0x0, 0x0, 0x0, 0xF, 0xF, 0x1, 0x2, 0x4, 0x8, 0x3, 0xC};
        tb::CoreRequest req;
        req.valid = true;
        req.wdata = rng_.u32();
        req.we = kLegal[rng_.range(0, sizeof kLegal - 1)];
        const uint32_t pick = rng_.range(0, 99);
        if (pick < 55) {
            req.addr = rng_.range(ram_words_ / 8 * 7, ram_words_ - 1);       // RAM, top eighth
        } else if (pick < 62) {
            req.addr = (0x30000100u >> 2) + rng_.range(0, 63);               // system port
        } else if (pick < 70) {
            static const uint32_t kRegs[] = {kRegId, kRegConfig, kRegIrqMask, kRegIrqStatus, kRegIrqPending,
                                             kRegBuserrStatus, kRegBuserrAddr, kRegSysStatus, 0x100};
            req.addr = slot_byte(kSlotRegs, kRegs[rng_.range(0, 8)]) >> 2;
            if (req.we != 0 && (req.addr & 0x3FF) != (kRegIrqMask >> 2) && (req.addr & 0x3FF) != (kRegBuserrStatus >> 2)) req.we = 0;
        } else if (pick < 78) {
            req.addr = slot_byte(kSlotExt, 4 * rng_.range(0, 0x3FF)) >> 2;  // external slot, PSLVERR above 0x800
        } else if (pick < 84) {
            req.addr = slot_byte(static_cast<int>(rng_.range(0, 2)), 4 * rng_.range(0, 3)) >> 2;
            req.we = 0;                                                      // block registers: reads only
        } else if (pick < 88) {
            req.addr = slot_byte(static_cast<int>(rng_.range(5, 15)), 4 * rng_.range(0, 0x3FF)) >> 2;
        } else if (pick < 92) {
            req.addr = rng_.chance(0.5) ? (kPlasmaMaskByte >> 2) : (kPlasmaStatusByte >> 2);
        } else if (pick < 96) {
            req.addr = ram_words_ + rng_.range(0, ram_words_ - 1);           // RAM alias: flagged, read
        } else {
            req.addr = rng_.range(ram_words_ / 8 * 7, ram_words_ - 1);
            req.we = 0x6;                                                    // illegal pattern: blocked
        }
        return req;
    }
    uint64_t seed_;
    tb::Rng rng_;
    uint32_t ram_words_;
    tb::CoreRequest current_;
    uint32_t gap_ = 0;
};

std::vector<uint64_t> load_seeds() {
    std::vector<uint64_t> seeds;
    std::ifstream file(std::string(KSS_CASES_DIR) + "/seeds.txt");
    std::string line;
    while (std::getline(file, line)) {
        if (line.empty() || line[0] == '#') continue;
        seeds.push_back(std::stoull(line));
    }
    return seeds;
}

bool random_mixed() {
    const auto seeds = load_seeds();
    if (seeds.empty()) {
        std::printf("random_mixed: FAIL, no seeds\n");
        return false;
    }
    uint64_t compared = 0, requests = 0, resets = 0, host_reads = 0, ram_accesses = 0, host_checked = 0, refused = 0;
    for (uint64_t seed : seeds) {
        Bench bench("random_mixed seed " + std::to_string(seed), 100 + seed);
        const uint32_t words = bench.ram.words();
        bench.primary.driver.reset(new RandomSysCore(seed, words));
        bench.shadow.driver.reset(new RandomSysCore(seed, words));
        bench.ram.mode = ks::GrantMode::kRandom;
        bench.ram.latency_lo = 0;
        bench.ram.latency_hi = 2;
        bench.sys.wait_lo = 0;
        bench.sys.wait_hi = 4;
        bench.apb.wait_lo = 0;
        bench.apb.wait_hi = 3;
        if (!start_and_init(bench)) return false;
        tb::Rng rng(seed * 17 + 9);
        Loader loader{bench.host};
        uint64_t rst_left = 0;
        bench.on_cycle = [&] {
            if (rng.chance(1.0 / 300)) bench.ext_irq ^= 1u << rng.range(0, bench.params.ext_irq_w - 1);
            if (rng.chance(0.002)) {
                const uint32_t word = rng.range(words / 8 * 7, words - 1);
                const int lane = static_cast<int>(rng.range(0, 3));
                if (bench.lane_errors(word, lane) == 0) bench.ram.flip(word, lane, static_cast<uint16_t>(1u << rng.range(0, 12)));
            }
            if (rng.chance(1.0 / 30000)) {
                bench.shadow_flip.wdata = 1u << rng.range(0, 31);
                bench.clean_lockstep = false;
            }
            if (rng.chance(0.0005)) bench.sys.stuck = !bench.sys.stuck;
            if (rng.chance(0.0005)) bench.apb.stuck = !bench.apb.stuck;
            if (rst_left > 0) {
                if (--rst_left == 0) bench.rst = false;
            } else if (rng.chance(1.0 / 20000)) {
                bench.rst = true;
                rst_left = rng.range(1, 3);
                ++resets;
            }
        };
        const uint64_t end = bench.cycle + 40000;
        const size_t answers_before = bench.dbg_answers.size();
        // The host's scans in order: ACCESS reads, and STATUS scans that clear the overrun flag.
        struct HostScan {
            int scan;
            bool launch;
            uint32_t addr;   // word address of a launch
        };
        std::vector<HostScan> scans;
        while (bench.cycle < end && !bench.failed()) {
            if (bench.host.queue.empty()) {
                // A launch while the previous access is in flight is refused and sets the sticky
                // overrun flag, which refuses every later launch until cleared. An access waits
                // that long only when the init after a reset in operation holds it (section
                // "Core reset"): the host clears the flag when a capture shows it.
                const bool overrun = !scans.empty() && scans.back().launch &&
                                     jtag::decode_access(bench.host.result(scans.back().scan)).overrun;
                if (overrun) {
                    scans.push_back({loader.clear_overrun(), false, 0});
                } else {
                    const uint32_t offset = rng.chance(0.5) ? rng.range(0, tb::kRegLastMapped) : tb::kRegTraceBase + rng.range(0, 31);
                    const uint32_t addr = rng.chance(0.8) ? (kGuardRegWindow | offset) : rng.range(words / 8 * 7, words - 1);
                    scans.push_back({loader.access(jtag::kOpRead, addr, 0), true, addr});
                    ++host_reads;
                }
            }
            if (!bench.step()) break;
        }
        if (!bench.failed()) bench.run_host();
        if (bench.failed()) return false;
        // A launch is refused if the overrun flag is set at its Update: the flag shows in its own
        // capture (set before, not yet cleared) or, set by this very refusal, in the next capture.
        std::vector<bool> accepted(scans.size(), false);
        for (size_t i = 0; i < scans.size(); ++i) {
            if (!scans[i].launch) continue;
            const bool set_before = jtag::decode_access(bench.host.result(scans[i].scan)).overrun;
            const bool set_by_it = i + 1 < scans.size() && scans[i + 1].launch &&
                                   jtag::decode_access(bench.host.result(scans[i + 1].scan)).overrun;
            accepted[i] = !set_before && !set_by_it;
            refused += !accepted[i];
        }
        // Each DONE capture answers the last accepted launch before it: its address, and its
        // data and code in the order of the guard's answers (an answer lost in a reset is
        // skipped over). A launch captured twice (the next launch refused) is checked once.
        size_t next_answer = answers_before;
        int last_accepted = -1;
        bool last_checked = true;
        for (size_t i = 0; i < scans.size(); ++i) {
            if (!scans[i].launch) continue;
            const jtag::Captured cap = jtag::decode_access(bench.host.result(scans[i].scan));
            if (cap.state == jtag::kAccDone && !last_checked) {
                if (cap.addr != scans[last_accepted].addr) return bench.fail("host capture names another access's address");
                while (next_answer < bench.dbg_answers.size() &&
                       (bench.dbg_answers[next_answer].rdata != cap.data || bench.dbg_answers[next_answer].rresp != cap.resp)) {
                    ++next_answer;
                }
                if (next_answer == bench.dbg_answers.size()) return bench.fail("host capture matches no answer of the guard");
                ++next_answer;
                ++host_checked;
                last_checked = true;
            }
            if (accepted[i]) {
                last_accepted = static_cast<int>(i);
                last_checked = false;
            }
        }
        compared += bench.figures.compared_cycles;
        ram_accesses += bench.figures.ram_core_accesses;
        requests += dynamic_cast<RandomSysCore*>(bench.primary.driver.get())->requests;
    }
    std::printf("  %llu cycles compared, %llu core requests granted, %llu resets in operation, %llu host reads "
                "(%llu launches refused while an access waited)\n",
                (unsigned long long)compared, (unsigned long long)requests, (unsigned long long)resets,
                (unsigned long long)host_reads, (unsigned long long)refused);
    figure("random traffic cycles compared with the composed model", double(compared), "all seeds", true);
    figure("host reads answered DONE, matched to the guard's answers in order", double(host_checked), "> half",
           host_checked > host_reads / 2);
    figure("RAM accesses through the subsystem: cycles added against guard above kite_scrub", 0, "0",
           ram_accesses > 0);
    std::printf("  %llu granted core RAM accesses compared in their cycle\n", (unsigned long long)ram_accesses);
    return true;
}

// ---- idle at the first reset edge from any initial state ----
bool reset_from_random() {
    constexpr int kSeeds = 40;
    int idle = 0;
    uint64_t compared = 0;
    for (int k = 0; k < kSeeds; ++k) {
        Bench bench("reset_from_random seed " + std::to_string(k), 500 + k);
        bench.primary.driver.reset(new RandomSysCore(900 + k, bench.ram.words()));
        bench.shadow.driver.reset(new RandomSysCore(900 + k, bench.ram.words()));
        bench.ram.mode = ks::GrantMode::kRandom;
        bench.sys.wait_hi = 2;
        bench.apb.wait_hi = 2;
        if (!bench.start_single_reset()) return false;
        // The cycle after the single reset cycle: the subsystem's units idle at the ports.
        if (!bench.step()) return false;
        if (!bench.seen.apb_psel && !bench.seen.apb_penable && !bench.seen.core_irq && bench.seen.core_rst &&
            !bench.seen.sys_req) {
            ++idle;
        } else {
            return bench.fail("not idle in the cycle after the first reset edge");
        }
        if (!bench.run(300)) return false;
        compared += bench.figures.compared_cycles;
    }
    figure("idle in the cycle after one reset cycle, random initial state", double(idle), "40 of 40", idle == kSeeds);
    std::printf("  %llu cycles compared after the reset edges\n", (unsigned long long)compared);
    return true;
}

// ---- core reset and the masters' hold (section "Core reset"), the bridge after a hold
// break (section "APB bridge") ----

bool expect_cycle(Bench& bench, const char* what, int64_t got, int64_t want) {
    if (got == want) return true;
    char text[200];
    std::snprintf(text, sizeof text, "%s in cycle %lld, expected cycle %lld", what, (long long)got, (long long)want);
    return bench.fail(text);
}

// Directed cores (or the drivers make builds), out of the reset init and released, with the
// shadow caught up.
bool start_directed(Bench& bench, std::function<tb::CoreDriver*()> make = [] { return new tb::DirectedCore(); }) {
    bench.set_cores(make);
    if (!start_and_init(bench)) return false;
    if (!bench.run_until(100, [&] { return !bench.seen.core_rst; }, "the core's release after the reset init")) return false;
    return bench.run(bench.params.delay + 2);
}

// No fault: the pins, and IRQ_STATUS bit 0 as the core reads it.
bool expect_no_fault(Bench& bench) {
    if (bench.seen.fault || bench.seen.trace_frozen) {
        char text[120];
        std::snprintf(text, sizeof text, "guard fault %d (code %u), trace frozen %d", bench.seen.fault,
                      unsigned(bench.seen.fault_code), bench.seen.trace_frozen);
        return bench.fail(text);
    }
    uint32_t status = 0;
    if (!read_reg(bench, kPlasmaStatusByte, &status)) return false;
    return expect(bench, "IRQ_STATUS bit 0 (guard fault)", (status >> kIrqFault) & 1u, 0);
}

// A software init (kite_scrub CTRL.INIT) meeting the core's next access, presented in the
// cycle after the CTRL write's grant: a read of RAM word 0x40, or of kite_scrub STATUS. The
// core either drops its request once in reset or, as a Plasma-class core, requests its
// reset vector through the reset. The request is not passed to the guard (init_done is low),
// core_rst rises one cycle later, the init erases the RAM and the core runs on, no fault.
bool reset_init_paused(const char* name, bool apb_next, uint64_t seed) {
    for (int variant = 0; variant < 2; ++variant) {
        const bool requests_in_reset = variant == 1;
        Bench bench(std::string(name) + (requests_in_reset ? " (core requesting in reset)" : " (core dropping its request)"),
                    seed + variant);
        if (!start_directed(bench)) return false;
        const uint32_t words = bench.ram.words();
        const uint32_t victim = 0x40;
        bench.load_word(victim, 0xDEADBEEFu);
        bench.primary.requests_in_reset = requests_in_reset;
        bench.shadow.requests_in_reset = requests_in_reset;
        const uint32_t ctrl_byte = slot_byte(kSlotScrub, ks::kRegCtrl);
        const uint32_t next_byte = apb_next ? slot_byte(kSlotScrub, ks::kRegStatus) : victim << 2;
        int64_t grant = -1, init_fall = -1, init_rise = -1, rst_rise = -1, rst_fall = -1;
        bool presented = false;
        std::string held_error;
        bench.after_edge = [&] {
            const int64_t now = int64_t(bench.cycle) - 1;
            const tb::CoreRequest& req = bench.core_req;
            if (grant < 0) {
                if (req.valid && bench.seen.core_grant && req.addr == ctrl_byte >> 2) grant = now;
                return;
            }
            if (init_fall < 0 && !bench.seen.init_done) init_fall = now;
            if (init_fall >= 0 && init_rise < 0 && bench.seen.init_done) init_rise = now;
            if (rst_rise < 0 && bench.seen.core_rst) rst_rise = now;
            if (rst_rise >= 0 && rst_fall < 0 && !bench.seen.core_rst) rst_fall = now;
            if (now == grant + 1) {
                presented = req.valid && req.addr == next_byte >> 2 && req.we == 0;
            }
            // A held core sees its request paused, never granted, until its release.
            if (rst_fall < 0 && held_error.empty()) {
                if (bench.seen.core_grant) {
                    held_error = "the core granted while the init holds it";
                } else if (bench.seen.core_pause != req.valid) {
                    held_error = "s_core_pause is not the held core's own request";
                } else if (bench.seen.core_rst && req.valid != requests_in_reset) {
                    held_error = "the core's request in reset";
                }
                if (!held_error.empty()) held_error += " (cycle " + std::to_string(now) + ")";
            }
        };
        if (!queue_access(bench, plain_access(ctrl_byte, 0xF, 0xFu | ks::kCtrlInitBit))) return false;
        if (!queue_access(bench, plain_access(next_byte, 0, 0))) return false;
        if (!bench.run_until(4 * words + 400, [&] { return rst_fall >= 0; }, "the core's release after the software init")) return false;
        bench.after_edge = nullptr;
        if (!presented) return bench.fail("the core's next access was not presented in the cycle after the CTRL write's grant");
        if (!held_error.empty()) return bench.fail(held_error);
        if (!expect_cycle(bench, "init_done fell", init_fall, grant + 1)) return false;
        if (!expect_cycle(bench, "core_rst rose", rst_rise, grant + 2)) return false;
        if (!expect_cycle(bench, "init_done rose", init_rise, grant + 1 + int64_t(words))) return false;
        if (!expect_cycle(bench, "core_rst fell", rst_fall, init_rise + 1)) return false;
        if (!expect(bench, "RAM word 0x40 after the init", bench.ram_data(victim << 2), 0)) return false;
        if (!bench.run(bench.params.delay + 2)) return false;
        // The core runs on: a RAM write and its read-back, the scrubber idle, no fault.
        uint32_t value = 0;
        const uint32_t ram_byte = (words - 8) << 2;
        if (!write_reg(bench, ram_byte, 0x600D0000u + uint32_t(variant))) return false;
        if (!read_reg(bench, ram_byte, &value)) return false;
        if (!expect(bench, "RAM word written after the init", value, 0x600D0000u + uint32_t(variant))) return false;
        if (!read_reg(bench, slot_byte(kSlotScrub, ks::kRegStatus), &value)) return false;
        if (!expect(bench, "kite_scrub STATUS.INIT_BUSY after the init", (value >> 8) & 1u, 0)) return false;
        if (!expect_no_fault(bench)) return false;
        std::printf("  %s: CTRL write granted in cycle %lld, core_rst %lld .. %lld, init %lld .. %lld\n",
                    requests_in_reset ? "core requesting in reset" : "core dropping its request", (long long)grant,
                    (long long)rst_rise, (long long)rst_fall, (long long)init_fall, (long long)init_rise);
    }
    return true;
}

bool reset_init_paused_ram() { return reset_init_paused("reset_init_paused_ram", false, 20); }
bool reset_init_paused_apb() { return reset_init_paused("reset_init_paused_apb", true, 22); }

// The loader's core-reset request (SYSCTL) due at points of a paused read: core_rst rises
// only in the cycle after the read's grant (the table and the timing diagram of section
// "Core reset"); the core drops its request in reset; the host's clear releases it one
// cycle later, and it runs again. Targets: the system port with wait states, a block
// register (slot 0), slot 4 with wait states.
bool loader_reset_paused() {
    Bench bench("loader_reset_paused", 24);
    if (!start_directed(bench)) return false;
    Loader loader{bench.host};
    // Leave Test-Logic-Reset, so that every SYSCTL scan below starts in Run-Test/Idle.
    loader.status();
    if (!bench.run_host()) return false;
    int64_t due = -1, rise = -1, clear = -1, release = -1;
    bool prev_req = bench.seen.core_rst_req, prev_rst = bench.seen.core_rst;
    std::vector<int64_t> grants;
    bench.after_edge = [&] {
        const int64_t now = int64_t(bench.cycle) - 1;
        if (bench.seen.core_rst_req && !prev_req && due < 0) due = now;
        if (!bench.seen.core_rst_req && prev_req && clear < 0) clear = now;
        if (bench.seen.core_rst && !prev_rst && rise < 0) rise = now;
        if (!bench.seen.core_rst && prev_rst && release < 0) release = now;
        if (bench.core_req.valid && bench.seen.core_grant) grants.push_back(now);
        prev_req = bench.seen.core_rst_req;
        prev_rst = bench.seen.core_rst;
    };
    auto reset_marks = [&] {
        due = rise = clear = release = -1;
        grants.clear();
    };
    // TCK runs on a grid of four clk cycles: a scan started in a cycle that is a multiple
    // of four lands its Update-DR, and the request in the clk domain, a fixed number of
    // cycles later.
    auto aligned_start = [&]() -> bool {
        if (!bench.run(1)) return false;
        while (bench.cycle % 4 != 0) {
            if (!bench.step()) return false;
        }
        return true;
    };
    auto release_core = [&]() -> bool {
        loader.sysctl(false, true);
        if (!bench.run_host()) return false;
        if (!bench.run_until(200, [&] { return release >= 0; }, "core_rst to fall after the clear")) return false;
        if (!expect_cycle(bench, "core_rst fell after the host's clear", release, clear + 1)) return false;
        return bench.run(bench.params.delay + 2);
    };
    // Calibration with the core idle: the request is due a fixed number of cycles after
    // the scan starts, and core_rst rises in the next cycle (no paused access).
    reset_marks();
    if (!aligned_start()) return false;
    const int64_t host_start = int64_t(bench.cycle);
    loader.sysctl(true, false);
    if (!bench.run_host()) return false;
    if (!bench.run_until(50, [&] { return rise >= 0; }, "core_rst after the loader's request")) return false;
    const int64_t due_after_start = due - host_start;
    if (!expect_cycle(bench, "core_rst rose with the core idle", rise, due + 1)) return false;
    if (!release_core()) return false;

    // 40 wait states, fewer where the guard's limit is lower (the small build), so that no
    // read reaches the abort.
    const uint32_t sys_waits = std::min<uint32_t>(40, uint32_t(bench.params.timeout) - 4);
    const uint32_t slot4_waits = 3;
    struct Target {
        const char* name;
        uint32_t byte;
        int grant_at;   // cycle of a read's grant, counted from its first cycle
        uint32_t data;  // what the read returns
    };
    const uint32_t sys_byte = 0x40000020u;
    const Target targets[] = {
        {"system port", sys_byte, int(sys_waits), (sys_byte >> 2) * 0x9E3779B1u},
        {"APB slot 0 (kite_scrub ID)", slot_byte(kSlotScrub, ks::kRegId), 2, ks::kIdValue},
        {"APB slot 4", slot_byte(kSlotExt, 0x40), 2 + int(slot4_waits), 0xA5000040u},
    };
    bench.sys.wait_lo = bench.sys.wait_hi = sys_waits;
    bench.apb.wait_lo = bench.apb.wait_hi = slot4_waits;
    // The peripheral draws its wait states at a grant: one read sets them.
    uint32_t value = 0;
    if (!read_reg(bench, sys_byte, &value)) return false;
    const uint64_t setup_only_before = bench.apb.setup_only, ended_before = bench.apb.ended_early;
    uint64_t points = 0, last_ungranted = 0, grant_points = 0;
    for (const Target& target : targets) {
        const int length = target.grant_at + 1;
        std::vector<int> offsets = {0, 1, target.grant_at / 2, target.grant_at - 1, target.grant_at};
        std::sort(offsets.begin(), offsets.end());
        offsets.erase(std::unique(offsets.begin(), offsets.end()), offsets.end());
        for (int offset : offsets) {
            reset_marks();
            if (!aligned_start()) return false;
            const int64_t start = int64_t(bench.cycle);
            loader.sysctl(true, false);
            // The due cycle falls at this offset of the second of back-to-back reads.
            const int64_t reads_from = start + due_after_start - offset - length;
            if (reads_from <= start) return bench.fail("the sweep cannot place the reads before the request");
            while (int64_t(bench.cycle) < reads_from) {
                if (!bench.step()) return false;
            }
            for (int read = 0; read < 4; ++read) {
                if (!queue_access(bench, plain_access(target.byte, 0, 0))) return false;
            }
            if (!bench.run_host()) return false;
            if (!bench.run_until(400, [&] { return rise >= 0; }, "core_rst after the loader's request")) return false;
            char what[160];
            std::snprintf(what, sizeof what, "%s, request due at offset %d of a read: the loader's request", target.name,
                          offset);
            if (!expect_cycle(bench, what, due, reads_from + length + offset)) return false;
            std::snprintf(what, sizeof what, "%s, request due at offset %d of a paused read: core_rst rose", target.name,
                          offset);
            if (!expect_cycle(bench, what, rise, reads_from + 2 * length)) return false;
            if (grants.size() < 2) return bench.fail(std::string(target.name) + ": the two reads were not granted");
            std::snprintf(what, sizeof what, "%s: the first read's grant", target.name);
            if (!expect_cycle(bench, what, grants[0], reads_from + target.grant_at)) return false;
            std::snprintf(what, sizeof what, "%s: the second read's grant", target.name);
            if (!expect_cycle(bench, what, grants[1], reads_from + length + target.grant_at)) return false;
            if (grants.size() != 2) return bench.fail(std::string(target.name) + ": a read granted after the core's reset");
            if (!release_core()) return false;
            // The core runs again: the same read, answered as before.
            if (!read_reg(bench, target.byte, &value)) return false;
            if (!expect(bench, (std::string(target.name) + " read after the release").c_str(), value, target.data)) return false;
            if (bench.seen.fault) return bench.fail(std::string(target.name) + ": guard fault after the reset");
            ++points;
            last_ungranted += offset == target.grant_at - 1;
            grant_points += offset == target.grant_at;
        }
    }
    bench.after_edge = nullptr;
    bench.sys.wait_lo = bench.sys.wait_hi = 0;
    bench.apb.wait_lo = bench.apb.wait_hi = 0;
    if (!expect_no_fault(bench)) return false;
    const uint64_t setup_only = bench.apb.setup_only - setup_only_before;
    const uint64_t ended_early = bench.apb.ended_early - ended_before;
    figure("loader's core reset due in a paused read: core_rst after the grant, points", double(points),
           "all", points > 0 && last_ungranted == 3 && grant_points == 3);
    figure("loader's core reset: slot 4 SETUP cycles without their ACCESS", double(setup_only), "0", setup_only == 0);
    figure("loader's core reset: slot 4 transfers ended before PREADY", double(ended_early), "0", ended_early == 0);
    return !bench.failed();
}

// A hold break in the bridge's SETUP cycle of slot 0: the core moves its paused read of
// kite_scrub CE_THRESHOLD to RAM word 900, or to the system port, and is granted there in
// that cycle; in the next cycle it presents nothing, or another RAM read. The guard flags
// PROTOCOL; slot 0's ACCESS follows its SETUP (kite_scrub's bound APB checker), its result
// is discarded: no grant, no bus error.
bool hold_break_after_setup() {
    struct Variant {
        const char* name;
        bool to_sys;
        bool next_request;
    };
    const Variant variants[] = {{"moved to RAM, port idle next", false, false},
                                {"moved to the system port, port idle next", true, false},
                                {"moved to RAM, another RAM read next", false, true}};
    uint64_t ok_variants = 0;
    for (const Variant& variant : variants) {
        Bench bench(std::string("hold_break_after_setup (") + variant.name + ")", 26);
        if (!start_directed(bench)) return false;
        const uint32_t words = bench.ram.words();
        const uint32_t ram_word = 900 & (words - 1);
        const uint32_t next_word = (ram_word + 4) & (words - 1);
        const uint32_t sys_word = 0x40000100u >> 2;
        bench.load_word(ram_word, 0x09000900u);
        bench.load_word(next_word, 0x09040904u);
        tb::DirectedAccess moved = plain_access(slot_byte(kSlotScrub, ks::kRegCeThreshold), 0, 0);
        moved.break_after = 0;
        moved.how = tb::HoldBreak::kAddress;
        moved.new_addr = variant.to_sys ? sys_word : ram_word;
        const uint64_t sys_before = bench.sys.accesses;
        const int64_t start = int64_t(bench.cycle);
        std::vector<int64_t> grants;
        std::vector<uint32_t> rdata;
        bool data_phase = false;
        bench.after_edge = [&] {
            if (data_phase) rdata.push_back(bench.seen.core_rdata);
            data_phase = bench.core_req.valid && bench.seen.core_grant;
            if (data_phase) grants.push_back(int64_t(bench.cycle) - 1 - start);
        };
        if (!queue_access(bench, moved)) return false;
        if (variant.next_request && !queue_access(bench, plain_access(next_word << 2, 0, 0))) return false;
        if (!bench.run(12)) return false;
        bench.after_edge = nullptr;
        const size_t want_grants = variant.next_request ? 2 : 1;
        if (grants.size() != want_grants || rdata.size() != want_grants) {
            return bench.fail(std::string(variant.name) + ": wrong number of core grants");
        }
        if (!expect_cycle(bench, "the moved request's grant (cycle 1 of the access)", grants[0], 1)) return false;
        const uint32_t moved_data = variant.to_sys ? sys_word * 0x9E3779B1u : 0x09000900u;
        if (!expect(bench, "the moved request's read data", rdata[0], moved_data)) return false;
        if (variant.next_request) {
            if (!expect_cycle(bench, "the next request's grant", grants[1], 2)) return false;
            if (!expect(bench, "the next request's read data", rdata[1], 0x09040904u)) return false;
        }
        if (variant.to_sys && bench.sys.accesses != sys_before + 1) return bench.fail("the system port did not serve the moved read");
        if (!bench.seen.fault || bench.seen.fault_code != tb::kFaultProtocol) {
            return bench.fail(std::string(variant.name) + ": the guard did not flag PROTOCOL");
        }
        // The discarded transfer left no bus error and changed nothing.
        uint32_t value = 0;
        if (!read_reg(bench, slot_byte(kSlotRegs, kRegBuserrStatus), &value)) return false;
        if (!expect(bench, "BUSERR_STATUS after the hold break", value, 0)) return false;
        if (!read_reg(bench, slot_byte(kSlotScrub, ks::kRegCeThreshold), &value)) return false;
        if (!expect(bench, "kite_scrub CE_THRESHOLD after the hold break", value, 0)) return false;
        if (bench.seen.fault_code != tb::kFaultProtocol) return bench.fail("the first fault is not PROTOCOL");
        ++ok_variants;
    }
    figure("hold break after slot 0's SETUP: PROTOCOL, moved request served, ACCESS kept", double(ok_variants), "3",
           ok_variants == 3);
    return true;
}

// A new request in the APB window in the ACCESS cycle after a hold break (section "APB
// bridge": in ACCESS, still requested needs the bridge request in the SETUP cycle, kept). The
// core's paused read of kite_scrub CE_THRESHOLD moves to RAM word 900 in its SETUP cycle and
// is granted there by the zero-wait RAM (cycle 1, a hold break: PROTOCOL); in cycle 2 the
// core presents a write of IRQ_MASK, or a read of the ID register. Slot 0's ACCESS in cycle 2
// is not that request's: the bridge captures it in cycle 3 and grants it in cycle 5. The
// write is performed (its read-back), the read returns the ID; no bus error is recorded.
bool hold_break_new_request() {
    struct Variant {
        const char* name;
        bool write;
    };
    const Variant variants[] = {{"a write of IRQ_MASK next", true}, {"a read of ID next", false}};
    constexpr uint32_t kMaskValue = 0x00000122u;   // scrub UE, bus error, ext_irq[0]: all low here
    constexpr int64_t kNewGrant = 5;               // captured in 3, SETUP in 4, ACCESS in 5
    uint64_t ok_variants = 0;
    uint64_t seed = 34;
    for (const Variant& variant : variants) {
        Bench bench(std::string("hold_break_new_request (") + variant.name + ")", seed++);
        if (!start_directed(bench)) return false;
        const uint32_t words = bench.ram.words();
        const uint32_t ram_word = 900 & (words - 1);
        bench.load_word(ram_word, 0x09000900u);
        const uint32_t mask_byte = slot_byte(kSlotRegs, kRegIrqMask);
        const uint32_t id_byte = slot_byte(kSlotRegs, kRegId);
        const uint32_t mask_bits = (1u << (8 + bench.params.ext_irq_w)) - 1;
        tb::DirectedAccess moved = plain_access(slot_byte(kSlotScrub, ks::kRegCeThreshold), 0, 0);
        moved.break_after = 0;
        moved.how = tb::HoldBreak::kAddress;
        moved.new_addr = ram_word;
        const tb::DirectedAccess next =
            variant.write ? plain_access(mask_byte, 0xF, kMaskValue) : plain_access(id_byte, 0, 0);
        const int64_t start = int64_t(bench.cycle);
        std::vector<int64_t> grants;
        std::vector<uint32_t> rdata;
        bool data_phase = false;
        bool presented = false;
        bench.after_edge = [&] {
            const int64_t now = int64_t(bench.cycle) - 1 - start;
            if (data_phase) rdata.push_back(bench.seen.core_rdata);
            data_phase = bench.core_req.valid && bench.seen.core_grant;
            if (data_phase) grants.push_back(now);
            if (now == 2) {
                presented = bench.core_req.valid && bench.core_req.addr == next.req.addr &&
                            bench.core_req.we == next.req.we;
            }
        };
        if (!queue_access(bench, moved)) return false;
        if (!queue_access(bench, next)) return false;
        if (!bench.run(12)) return false;
        bench.after_edge = nullptr;
        // Every check runs and every failed one is printed; the first fails the variant, after the
        // read-backs (the bench runs no cycle once failed).
        std::vector<std::string> failed_checks;
        const CheckList check{variant.name, failed_checks};
        check(grants.size() == 2 && rdata.size() == 2,
              "core grants " + std::to_string(grants.size()) + ", expected 2 (the moved read, the next request)");
        check(!grants.empty() && grants[0] == 1, "the moved request's grant not in cycle 1 of the access");
        check(!rdata.empty() && rdata[0] == 0x09000900u, "the moved request's read data is not RAM word 900's");
        check(presented, "the next request was not presented in cycle 2");
        if (!variant.write) {
            check(rdata.size() >= 2 && rdata[1] == kIdValue,
                  "the next read's data " + (rdata.size() >= 2 ? hex32(rdata[1]) : std::string("none")) +
                      ", expected the ID " + hex32(kIdValue));
        }
        check(grants.size() >= 2 && grants[1] == kNewGrant,
              "the next request granted in cycle " + (grants.size() >= 2 ? std::to_string(grants[1]) : std::string("none")) +
                  ", expected cycle " + std::to_string(kNewGrant) + " (captured after slot 0's ACCESS)");
        check(bench.seen.fault && bench.seen.fault_code == tb::kFaultProtocol,
              "the guard did not flag PROTOCOL for the hold break");
        uint32_t value = 0;
        if (variant.write) {
            if (!read_reg(bench, mask_byte, &value)) return false;
            check(value == (kMaskValue & mask_bits),
                  "IRQ_MASK read back " + hex32(value) + ", expected " + hex32(kMaskValue & mask_bits) + " (the write lost)");
        }
        if (!read_reg(bench, slot_byte(kSlotRegs, kRegBuserrStatus), &value)) return false;
        check(value == 0, "BUSERR_STATUS " + hex32(value) + " after the hold break, expected 0");
        if (!read_reg(bench, slot_byte(kSlotScrub, ks::kRegCeThreshold), &value)) return false;
        check(value == 0, "kite_scrub CE_THRESHOLD " + hex32(value) + " after the hold break, expected 0");
        check(bench.seen.fault_code == tb::kFaultProtocol, "the first fault is not PROTOCOL");
        if (failed_checks.empty()) {
            ++ok_variants;
        } else {
            bench.fail(std::string(variant.name) + ": " + failed_checks.front());
        }
    }
    figure("hold break, new APB request in the ACCESS cycle: captured, granted in cycle 5, right result",
           double(ok_variants), "2", ok_variants == 2);
    return ok_variants == 2;
}

// Reads from the reset vector on: word 0 first after every reset, the next word at every
// grant, over 64 words.
class FetchCore : public tb::CoreDriver {
public:
    tb::CoreRequest request() override {
        tb::CoreRequest req;
        req.valid = true;
        req.addr = pc_;
        return req;
    }
    void edge(bool grant, uint32_t) override {
        if (grant) pc_ = (pc_ + 1) % 64;
    }
    void on_reset() override { pc_ = 0; }

private:
    uint32_t pc_ = 0;
};

// A core held in reset that presents its reset-vector fetch in every cycle through the
// reset init, as a Plasma-class core does: the guard sees no request until core_rst falls
// (cycle N+1 after rst falls), so nothing is aborted and nothing faults.
bool reset_core_requesting() {
    Bench bench("reset_core_requesting", 28);
    bench.set_cores([] { return new FetchCore(); });
    bench.primary.requests_in_reset = true;
    bench.shadow.requests_in_reset = true;
    const int64_t words = bench.ram.words();
    int64_t rst_fall = -1, init_rise = -1, release = -1, first_grant = -1;
    bool prev_rst = true;
    std::string held_error;
    bench.after_edge = [&] {
        const int64_t now = int64_t(bench.cycle) - 1;
        if (bench.rst) {
            prev_rst = true;
            return;
        }
        if (prev_rst) {
            // rst fell: the marks restart (the power-up sequence has one release).
            rst_fall = now;
            init_rise = release = first_grant = -1;
            held_error.clear();
        }
        prev_rst = false;
        if (init_rise < 0 && bench.seen.init_done) init_rise = now;
        if (release < 0 && !bench.seen.core_rst) release = now;
        if (first_grant < 0 && bench.seen.core_grant) first_grant = now;
        if (release < 0 && held_error.empty()) {
            if (!bench.core_req.valid) {
                held_error = "the core does not request in reset";
            } else if (bench.seen.core_grant) {
                held_error = "the core granted while held in reset";
            } else if (!bench.seen.core_pause) {
                held_error = "s_core_pause low for the held core's request";
            }
            if (!held_error.empty()) held_error += " (cycle " + std::to_string(now) + ")";
        }
    };
    if (!bench.start()) return false;
    if (!bench.run_until(8 * words + 400, [&] { return release >= 0; }, "the core's release after the reset init")) return false;
    if (!bench.run(400)) return false;
    bench.after_edge = nullptr;
    if (!held_error.empty()) return bench.fail(held_error);
    if (!expect_cycle(bench, "init_done rose", init_rise, rst_fall + words)) return false;
    if (!expect_cycle(bench, "core_rst fell", release, rst_fall + words + 1)) return false;
    if (!expect_cycle(bench, "the core's first grant (its first request at the guard)", first_grant, release)) return false;
    if (bench.seen.fault || bench.seen.trace_frozen) return bench.fail("guard fault after the reset init");
    // The guard's own record, through the loader: no fault, no abort, no wait to the limit.
    Loader loader{bench.host};
    const uint32_t offsets[] = {tb::kRegFaultStatus, tb::kRegCounter + 3, tb::kRegMaxWait};
    std::vector<int> scans;
    for (uint32_t offset : offsets) scans.push_back(loader.access(jtag::kOpRead, kGuardRegWindow | offset, 0));
    scans.push_back(loader.poll());
    if (!bench.run_host()) return false;
    uint32_t values[3] = {};
    for (int i = 0; i < 3; ++i) {
        const jtag::Captured cap = jtag::decode_access(bench.host.result(scans[i + 1]));
        if (cap.state != jtag::kAccDone || cap.resp != jtag::kRespOkay) return bench.fail("guard register read not answered OKAY");
        values[i] = cap.data;
    }
    if (!expect(bench, "guard FAULT_STATUS", values[0], 0)) return false;
    if (!expect(bench, "guard CNT_ABORT", values[1], 0)) return false;
    figure("core requesting through the reset init: guard aborts", double(values[1]), "0", values[1] == 0);
    figure("core requesting through the reset init: longest wait (MAX_WAIT)", double(values[2]), "< TIMEOUT",
           values[2] < uint32_t(bench.params.timeout));
    figure("core requesting through the reset init: cycles from rst falling to the first grant",
           double(first_grant - rst_fall), "N + 1", first_grant == rst_fall + words + 1);
    return !bench.failed();
}

// The host's first scan after a system reset is an ACCESS of RAM word 500, launched while
// the init runs: it waits for the init (no grant, nothing at the guard), is accepted in the
// first cycle with init_done high and performed in the next, and answers OKAY.
bool loader_during_init() {
    constexpr uint32_t kWord = 500;
    constexpr uint32_t kData = 0x5000C0DEu;
    uint64_t ok_variants = 0;
    for (int variant = 0; variant < 2; ++variant) {
        const bool write = variant == 0;
        Bench bench(std::string("loader_during_init (") + (write ? "write" : "read") + ")", 30 + variant);
        if (kWord >= bench.ram.words()) return bench.fail("RAM word 500 is outside this build's RAM");
        int64_t rst_fall = -1, init_rise = -1, launch = -1, performed = -1;
        bool launch_in_init = false, prev_rst = true;
        bench.after_edge = [&] {
            const int64_t now = int64_t(bench.cycle) - 1;
            if (bench.rst) {
                prev_rst = true;
                return;
            }
            if (prev_rst) rst_fall = now;
            prev_rst = false;
            if (init_rise < 0 && bench.seen.init_done) init_rise = now;
            if (launch < 0 && bench.seen.dbg_req) {
                launch = now;
                launch_in_init = !bench.seen.init_done;
            }
            // The loader's access at the RAM port, after the init's own write of the word.
            if (init_rise >= 0 && performed < 0 && bench.seen.ram_req && bench.seen.ram_grant &&
                bench.seen.ram_addr == kWord && (bench.seen.ram_we == 0xF) == write) {
                performed = now;
            }
        };
        if (!bench.start()) return false;
        Loader loader{bench.host};
        loader.access(write ? jtag::kOpWrite : jtag::kOpRead, kWord, write ? kData : 0);
        if (!bench.run_host()) return false;
        if (!bench.run_until(4 * bench.ram.words() + 400, [&] { return init_rise >= 0; }, "init_done")) return false;
        if (!bench.run(20)) return false;
        const int collect = loader.poll();
        if (!bench.run_host()) return false;
        bench.after_edge = nullptr;
        if (launch < 0 || !launch_in_init) return bench.fail("the loader's access was not launched during the init");
        const jtag::Captured cap = jtag::decode_access(bench.host.result(collect));
        if (cap.state != jtag::kAccDone || cap.resp != jtag::kRespOkay || cap.addr != kWord) {
            char text[160];
            std::snprintf(text, sizeof text, "the %s of word 500: state %u resp %u addr 0x%x, expected DONE OKAY",
                          write ? "write" : "read", cap.state, cap.resp, cap.addr);
            return bench.fail(text);
        }
        // Read data: the init's zero (it erased the word before the read was performed).
        if (!expect(bench, "the loader's response data", cap.data, 0)) return false;
        if (!expect_cycle(bench, "the loader's access performed at the RAM port", performed, init_rise + 1)) return false;
        if (write) {
            if (!expect(bench, "RAM word 500 in the banks", bench.ram_data(kWord << 2), kData)) return false;
            loader.access(jtag::kOpRead, kWord, 0);
            const int back = loader.poll();
            if (!bench.run_host()) return false;
            const jtag::Captured read_back = jtag::decode_access(bench.host.result(back));
            if (read_back.state != jtag::kAccDone || read_back.resp != jtag::kRespOkay) {
                return bench.fail("read-back of word 500 not answered OKAY");
            }
            if (!expect(bench, "RAM word 500 read back through the loader", read_back.data, kData)) return false;
        }
        if (bench.seen.fault || bench.seen.trace_frozen) return bench.fail("guard fault after the loader's access");
        std::printf("  %s: rst fell in cycle %lld, launched in %lld, init_done %lld, performed %lld\n",
                    write ? "write" : "read", (long long)rst_fall, (long long)launch, (long long)init_rise,
                    (long long)performed);
        ++ok_variants;
    }
    figure("loader access during the init: waited, performed, OKAY", double(ok_variants), "2", ok_variants == 2);
    return true;
}

// ---- the loader's access during the core's CTRL.INIT write (section "Core reset", a
// CTRL.INIT write in flight; section "APB bridge", init_transfer) ----

constexpr uint32_t kInitLoaderData = 0xCAFEF00Du;
constexpr uint32_t kInitMovedData = 0x0B0B0040u;
constexpr uint32_t kInitMovedWord = 0x40;
constexpr uint32_t kFaultStatusTimeout = 1u << tb::kFaultTimeout;
constexpr uint32_t kFaultStatusProtocol = 1u << tb::kFaultProtocol;

// A directed core whose hold break moves the head access to another request: with kAddress
// it takes the new address and the new enables (DirectedCore changes one field only), so a
// paused write can become a read elsewhere.
class MovingCore : public tb::DirectedCore {
public:
    tb::CoreRequest request() override {
        tb::CoreRequest req = tb::DirectedCore::request();
        if (queue.empty()) return req;
        const tb::DirectedAccess& head = queue.front();
        if (head.how == tb::HoldBreak::kAddress && head.break_after >= 0 &&
            paused_cycles > uint64_t(head.break_after)) {
            req.we = head.new_we;
        }
        return req;
    }
};

// RAM word 600, folded into a RAM that has no word 600 (the small build).
uint32_t init_loader_word(const Bench& bench) { return 600u & (bench.ram.words() - 1); }

// Out of the reset init with moving directed cores, the core idle, then the host's ACCESS
// write of the loader's word, started in a cycle that is a multiple of four (TCK runs on a
// grid of four clk cycles). Every bench of these tests takes exactly these steps, so the
// loader's request rises the same number of cycles after the launch in each.
bool launch_init_loader_write(Bench& bench, Loader& loader, int64_t* launch) {
    if (!start_directed(bench, [] { return new MovingCore(); })) return false;
    if (!bench.run(1)) return false;
    while (bench.cycle % 4 != 0) {
        if (!bench.step()) return false;
    }
    *launch = int64_t(bench.cycle);
    loader.access(jtag::kOpWrite, init_loader_word(bench), kInitLoaderData);
    return true;
}

// Cycles from the launch to the first cycle of the loader's request at the bring-up port (the
// request as the loader's model drives it), on a bench whose core stays idle.
bool init_loader_offset(const std::string& name, uint64_t seed, int64_t* offset) {
    Bench bench(name + " (calibration)", seed);
    Loader loader{bench.host};
    int64_t launch = 0;
    if (init_loader_word(bench) != 600) {
        std::printf("  RAM word 600 is outside this build's %u-word RAM: the loader writes word %u\n", bench.ram.words(),
                    init_loader_word(bench));
    }
    if (!launch_init_loader_write(bench, loader, &launch)) return false;
    if (!bench.run_until(4000, [&] { return bench.seen.dbg_req; }, "the loader's request")) return false;
    *offset = int64_t(bench.cycle) - 1 - launch;
    return true;
}

// One run: the core's CTRL.INIT write (byte 0x2001_0008, enables 1111, data 0x10F) first
// presented in cycle 0, with the loader's request rising in its cycle k and the bring-up slot
// empty. With moved, the core's paused write moves in cycle 1 (the bridge's SETUP) to a read
// of RAM word 0x40 (a hold break, PROTOCOL), which the zero-wait RAM grants in that cycle.
// Expected by the specification: the write is performed by its ACCESS in cycle 2 and the init
// starts at the edge ending it; the loader's request is held through the write and the init,
// accepted in the first cycle D with init_done high and performed in D+1, response OKAY; the
// word survives the init. Every failed check is listed in failed.
bool init_write_run(const std::string& name, uint64_t seed, int64_t offset, int k, bool moved,
                    std::vector<std::string>* failed) {
    Bench bench(name, seed);
    Loader loader{bench.host};
    const uint32_t word = init_loader_word(bench);
    const int64_t words = bench.ram.words();
    int64_t launch = 0;
    if (!launch_init_loader_write(bench, loader, &launch)) return false;
    // After the reset init, which erases the RAM.
    bench.load_word(kInitMovedWord, kInitMovedData);
    const int64_t start = launch + offset - k;
    if (start <= int64_t(bench.cycle)) return bench.fail("the core's write cannot start before the loader's request");
    const uint32_t ctrl_word = slot_byte(kSlotScrub, ks::kRegCtrl) >> 2;
    int64_t first_core = -1, ctrl_first = -1, core_grant = -1, dbg_rise = -1, dbg_fall = -1;
    int64_t init_fall = -1, init_rise = -1, performed = -1, answered = -1;
    uint32_t moved_rdata = 0;
    bool data_phase = false, prev_dbg = false;
    bench.after_edge = [&] {
        const int64_t now = int64_t(bench.cycle) - 1;
        const tb::CoreRequest& req = bench.core_req;
        if (data_phase && moved) moved_rdata = bench.seen.core_rdata;
        data_phase = false;
        if (first_core < 0 && req.valid) first_core = now;
        if (ctrl_first < 0 && req.valid && req.addr == ctrl_word && req.we == 0xF) ctrl_first = now;
        if (core_grant < 0 && first_core >= 0 && req.valid && bench.seen.core_grant) {
            core_grant = now;
            data_phase = true;
        }
        if (dbg_rise < 0 && bench.seen.dbg_req && !prev_dbg) dbg_rise = now;
        if (dbg_rise >= 0 && dbg_fall < 0 && !bench.seen.dbg_req) dbg_fall = now;
        prev_dbg = bench.seen.dbg_req;
        if (first_core >= 0 && init_fall < 0 && !bench.seen.init_done) init_fall = now;
        if (init_fall >= 0 && init_rise < 0 && bench.seen.init_done) init_rise = now;
        // The loader's write at the RAM port outside the init (the init writes every word).
        if (first_core >= 0 && performed < 0 && bench.seen.init_done && bench.seen.ram_req && bench.seen.ram_grant &&
            bench.seen.ram_addr == word && bench.seen.ram_we == 0xF) {
            performed = now;
        }
        // For the printout only: the cycle of the guard's bring-up response, as the model has it.
        if (first_core >= 0 && answered < 0 && bench.want.dbg_rvalid) answered = now;
    };
    while (int64_t(bench.cycle) < start) {
        if (!bench.step()) return false;
    }
    tb::DirectedAccess ctrl = plain_access(slot_byte(kSlotScrub, ks::kRegCtrl), 0xF, 0xFu | ks::kCtrlInitBit);
    if (moved) {
        ctrl.break_after = 0;
        ctrl.how = tb::HoldBreak::kAddress;
        ctrl.new_addr = kInitMovedWord;
        ctrl.new_we = 0;
    }
    if (!queue_access(bench, ctrl)) return false;
    if (!bench.run_until(4 * words + 400, [&] { return init_rise >= 0; }, "init_done after the CTRL.INIT write")) return false;
    if (!bench.run(40)) return false;
    bench.after_edge = nullptr;
    // The alignment this run was made for: the core idle before cycle 0, the loader's request
    // rising in cycle k.
    if (first_core != start || ctrl_first != start) {
        return expect_cycle(bench, "the core's first request (the CTRL.INIT write)", first_core, start);
    }
    if (dbg_rise != start + k) {
        return expect_cycle(bench, ("the loader's request (aligned to cycle " + std::to_string(k) + ")").c_str(), dbg_rise,
                            start + k);
    }
    const CheckList check{name, *failed};
    auto at = [&](int64_t cycle) { return cycle < 0 ? std::string("none") : "cycle " + std::to_string(cycle - start); };
    const int64_t done = init_rise;   // D
    if (moved) {
        check(core_grant == start + 1, "the moved read granted in " + at(core_grant) + ", expected cycle 1");
        check(moved_rdata == kInitMovedData, "the moved read's data " + hex32(moved_rdata) + ", expected RAM word 0x40's " +
                                                 hex32(kInitMovedData));
    } else {
        check(core_grant == start + 2, "the CTRL.INIT write granted in " + at(core_grant) + ", expected cycle 2");
    }
    check(init_fall == start + 3, "init_done fell in " + at(init_fall) + ", expected cycle 3 (the write's ACCESS in 2)");
    check(init_rise == init_fall + words,
          "init_done rose in " + at(init_rise) + ", expected cycle " + std::to_string(3 + words));
    check(dbg_fall == done + 1, "the loader's request taken in " + at(dbg_fall - 1) + ", expected cycle D = " +
                                    std::to_string(done - start) + " (held through the write and the init)");
    check(performed == done + 1, "the loader's write performed at the RAM port in " + at(performed) +
                                     ", expected cycle D+1 = " + std::to_string(done + 1 - start));
    // The host's answers: the write's, the read-back's, the guard's per-code fault status and
    // its abort count (the capture of each ACCESS scan is the answer to the one before).
    const int answer_scan = loader.access(jtag::kOpRead, word, 0);
    const int back_scan = loader.access(jtag::kOpRead, kGuardRegWindow | tb::kRegFaultStatus, 0);
    const int status_scan = loader.access(jtag::kOpRead, kGuardRegWindow | (tb::kRegCounter + 3), 0);
    const int aborts_scan = loader.poll();
    if (!bench.run_host()) return false;
    const jtag::Captured answer = jtag::decode_access(bench.host.result(answer_scan));
    const jtag::Captured back = jtag::decode_access(bench.host.result(back_scan));
    const jtag::Captured status = jtag::decode_access(bench.host.result(status_scan));
    const jtag::Captured aborts = jtag::decode_access(bench.host.result(aborts_scan));
    check(answer.state == jtag::kAccDone && answer.resp == jtag::kRespOkay && answer.addr == word && answer.data == 0,
          "the loader's write answered state " + std::to_string(answer.state) + " resp " + std::to_string(answer.resp) +
              " addr " + std::to_string(answer.addr) + " data " + hex32(answer.data) + ", expected DONE OKAY word " +
              std::to_string(word) + " data 0");
    check(bench.ram_data(word << 2) == kInitLoaderData, "RAM word " + std::to_string(word) + " after the init " +
                                                            hex32(bench.ram_data(word << 2)) + ", expected " +
                                                            hex32(kInitLoaderData));
    check(back.state == jtag::kAccDone && back.resp == jtag::kRespOkay && back.data == kInitLoaderData,
          "read-back through the loader: resp " + std::to_string(back.resp) + " data " + hex32(back.data) + ", expected OKAY " +
              hex32(kInitLoaderData));
    check(status.state == jtag::kAccDone && status.resp == jtag::kRespOkay && aborts.state == jtag::kAccDone &&
              aborts.resp == jtag::kRespOkay,
          "guard register reads through the loader not answered OKAY");
    check((status.data & kFaultStatusTimeout) == 0, "guard FAULT_STATUS " + hex32(status.data) + ": TIMEOUT recorded");
    check(aborts.data == 0, "guard CNT_ABORT " + std::to_string(aborts.data) + ", expected 0");
    // The core, released after the init, reads IRQ_STATUS.
    uint32_t irq = 0;
    if (!read_reg(bench, kPlasmaStatusByte, &irq)) return false;
    if (moved) {
        // The hold break is the core's own fault: PROTOCOL, the first and only fault code, which
        // freezes the trace.
        check(bench.seen.fault && bench.seen.fault_code == tb::kFaultProtocol && bench.seen.trace_frozen,
              "guard fault " + std::to_string(bench.seen.fault) + " code " + std::to_string(bench.seen.fault_code) +
                  ", trace frozen " + std::to_string(bench.seen.trace_frozen) + ", expected PROTOCOL from the hold break");
        check(status.data == (1u | kFaultStatusProtocol),
              "guard FAULT_STATUS " + hex32(status.data) + ", expected " + hex32(1u | kFaultStatusProtocol) + " (PROTOCOL only)");
        check(((irq >> kIrqFault) & 1u) == 1, "IRQ_STATUS bit 0 low with the guard's fault set");
    } else {
        check(!bench.seen.fault && !bench.seen.trace_frozen,
              "guard fault " + std::to_string(bench.seen.fault) + " code " + std::to_string(bench.seen.fault_code) +
                  ", trace frozen " + std::to_string(bench.seen.trace_frozen) + ", expected no fault");
        check(status.data == 0, "guard FAULT_STATUS " + hex32(status.data) + ", expected 0");
        check(((irq >> kIrqFault) & 1u) == 0, "IRQ_STATUS bit 0 (guard fault) high");
    }
    std::printf("  %s: word %u; host launch in cycle %lld, cycle 0 is bench cycle %lld; loader request high from "
                "cycle %lld to %s, init_done low from cycle %lld to %lld, core grant in %s, loader write at the RAM "
                "port in %s, response in %s (resp %u); %zu checks failed\n",
                name.c_str(), word, (long long)(launch - start), (long long)start, (long long)(dbg_rise - start),
                at(dbg_fall < 0 ? -1 : dbg_fall - 1).c_str(), (long long)(init_fall - start),
                (long long)(init_rise - 1 - start), at(core_grant).c_str(), at(performed).c_str(), at(answered).c_str(),
                answer.resp, failed->size());
    return !bench.failed();
}

// Both tests: a calibration run, then one run per cycle k of the loader's request.
bool init_write_cases(const char* test, uint64_t seed, bool moved, const std::vector<int>& cycles) {
    int64_t offset = 0;
    if (!init_loader_offset(test, seed, &offset)) return false;
    std::printf("  the loader's request rises %lld cycles after the launch\n", (long long)offset);
    uint64_t ok = 0;
    std::string first_failure;
    for (int k : cycles) {
        const std::string name = std::string(test) + " (loader's request in cycle " + std::to_string(k) + ")";
        std::vector<std::string> failed;
        if (!init_write_run(name, seed, offset, k, moved, &failed)) return false;
        if (failed.empty()) {
            ++ok;
        } else if (first_failure.empty()) {
            first_failure = name + ": FAIL: " + failed.front();
        }
    }
    char what[160];
    std::snprintf(what, sizeof what, "loader's request in cycle %s of a CTRL.INIT write%s: held, OKAY, word kept",
                  moved ? "1, 2" : "0, 1, 2", moved ? " moved after SETUP" : "");
    figure(what, double(ok), std::to_string(cycles.size()).c_str(), ok == cycles.size());
    if (!first_failure.empty()) std::printf("%s\n", first_failure.c_str());
    return ok == cycles.size();
}

bool loader_init_write() { return init_write_cases("loader_init_write", 36, false, {0, 1, 2}); }
bool loader_init_write_moved() { return init_write_cases("loader_init_write_moved", 38, true, {1, 2}); }

// Core pause cycles of one APB access (the specification's targets): a zero-wait access 2,
// an error completion 1, PSLVERR after W wait states 2 + W.
bool apb_pause_figures() {
    Bench bench("apb_pause_figures", 32);
    if (!start_directed(bench)) return false;
    AccessResult result;
    if (!core_access(bench, slot_byte(kSlotRegs, kRegId), 0, 0, &result)) return false;
    if (!expect(bench, "ID", result.rdata, kIdValue)) return false;
    figure("core pause cycles per zero-wait APB access (slot 3 ID read)", double(result.pauses), "2", result.pauses == 2);
    if (!core_access(bench, slot_byte(7, 0x20), 0, 0, &result)) return false;
    figure("core pause cycles per unmapped-slot access", double(result.pauses), "1", result.pauses == 1);
    if (!core_access(bench, slot_byte(kSlotExt, 0x10), 0x3, 0x0000BEEFu, &result)) return false;
    figure("core pause cycles per sub-word write to the APB window", double(result.pauses), "1", result.pauses == 1);
    if (!write_reg(bench, slot_byte(kSlotRegs, kRegBuserrStatus), 1)) return false;
    for (uint32_t waits : {0u, 1u, 3u}) {
        bench.apb.wait_lo = bench.apb.wait_hi = waits;
        if (!core_access(bench, slot_byte(kSlotExt, 0x900), 0, 0, &result)) return false;
        bench.apb.wait_lo = bench.apb.wait_hi = 0;
        // It was a PSLVERR completion: read data zero, the bus error recorded.
        uint32_t status = 0;
        if (!expect(bench, "read data of a PSLVERR completion", result.rdata, 0)) return false;
        if (!read_reg(bench, slot_byte(kSlotRegs, kRegBuserrStatus), &status)) return false;
        if (!expect(bench, "BUSERR_STATUS after PSLVERR", status, 1u | (kKindPslverr << 2))) return false;
        if (!write_reg(bench, slot_byte(kSlotRegs, kRegBuserrStatus), 1)) return false;
        char name[100];
        std::snprintf(name, sizeof name, "core pause cycles per PSLVERR after %u wait states", waits);
        char target[16];
        std::snprintf(target, sizeof target, "%u", 2 + waits);
        figure(name, double(result.pauses), target, result.pauses == 2 + waits);
    }
    return !bench.failed();
}

struct TestCase {
    const char* name;
    bool (*run)();
};

const TestCase kTests[] = {
    {"jtag_load_gcd", jtag_load_gcd}, {"gcd_host_trace", gcd_host_trace}, {"irq_handler", irq_handler},
    {"ram_errors", ram_errors},       {"lockstep_flip", lockstep_flip},   {"sys_stuck", sys_stuck},
    {"apb_stuck", apb_stuck},         {"apb_errors", apb_errors},         {"directed_cases", directed_cases},
    {"random_mixed", random_mixed},   {"reset_from_random", reset_from_random},
    {"reset_init_paused_ram", reset_init_paused_ram},
    {"reset_init_paused_apb", reset_init_paused_apb},
    {"loader_reset_paused", loader_reset_paused},
    {"hold_break_after_setup", hold_break_after_setup},
    {"hold_break_new_request", hold_break_new_request},
    {"reset_core_requesting", reset_core_requesting},
    {"loader_during_init", loader_during_init},
    {"apb_pause_figures", apb_pause_figures},
    {"loader_init_write", loader_init_write},
    {"loader_init_write_moved", loader_init_write_moved},
};

}  // namespace
}  // namespace kss

int main(int argc, char** argv) {
    Verilated::commandArgs(argc, argv);
    for (int i = 2; i < argc; ++i) {
        const std::string arg = argv[i];
        const std::string reset_flag = "+verilator+rand+reset+";
        const std::string seed_flag = "+verilator+seed+";
        if (arg.compare(0, reset_flag.size(), reset_flag) == 0) kss::g_rand_reset = std::stoi(arg.substr(reset_flag.size()));
        if (arg.compare(0, seed_flag.size(), seed_flag) == 0) kss::g_seed = std::stoull(arg.substr(seed_flag.size()));
    }
    if (argc < 2) {
        std::printf("usage: %s <test>|--list [+verilator+...]\n", argv[0]);
        return 2;
    }
    if (std::strcmp(argv[1], "--list") == 0) {
        for (const auto& test : kss::kTests) std::printf("%s\n", test.name);
        return 0;
    }
    for (const auto& test : kss::kTests) {
        if (std::strcmp(argv[1], test.name) != 0) continue;
        const auto start = std::chrono::steady_clock::now();
        const bool ok = test.run() && kss::g_figure_failures == 0;
        const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
        std::printf("%s %s (%.1f s)\n", ok ? "PASS" : "FAIL", test.name, seconds);
        return ok ? 0 : 1;
    }
    std::printf("unknown test %s\n", argv[1]);
    return 2;
}
