// System run: MIPS-I model with interrupt entry, memory with random grant latency, an
// interrupt controller, random sources, an APB reader and the harness's own event log.
#include "ki_system.h"

#include <algorithm>
#include <fstream>
#include <numeric>
#include <random>
#include <sstream>
#include <vector>

#include "mips_iss.h"

#ifndef KI_CASES_DIR
#define KI_CASES_DIR "tests/cases"
#endif

#ifdef KI_DESIGN_PROBE
// The design's own line events of the cycle last clocked, handed over by the bound test
// probe (tests/kite_irqmon/ki_probe.sv).
#include "Vkite_irqmon__Dpi.h"
namespace {
std::vector<ki::KiEvent> design_events;
int design_latency_alarm = -1;   // -1: no alarm events handed over in the cycle
int design_unanswered_alarm = -1;
}
void ki_probe_event(int line, int kind, int value) {
    design_events.push_back({static_cast<ki::EventKind>(kind), line, static_cast<uint32_t>(value), 0});
}
void ki_probe_alarm(int latency_alarm, int unanswered_alarm) {
    design_latency_alarm = latency_alarm;
    design_unanswered_alarm = unanswered_alarm;
}
#endif

namespace ki {

namespace {

// GCD routine memory map (the listing's header) and the interrupt controller's words.
constexpr uint32_t kTableBase = 0x1000;
constexpr uint32_t kResultBase = 0x1800;
constexpr uint32_t kChecksumAddr = 0x17FC;
constexpr uint32_t kDoneAddr = 0x17F8;
constexpr uint32_t kRamWords = 0x2000 / 4;
constexpr uint32_t kIrqMaskWord = 0x20000010u >> 2;
constexpr uint32_t kIrqStatusWord = 0x20000020u >> 2;

void figure(const char* name, double value, const char* unit, bool pass) {
    std::printf("FIGURE %-44s %12.3f %-10s %s\n", name, value, unit, pass ? "PASS" : "FAIL");
}

std::vector<std::pair<uint32_t, uint32_t>> load_pairs() {
    std::vector<std::pair<uint32_t, uint32_t>> pairs;
    std::ifstream file(std::string(KI_CASES_DIR) + "/gcd_pairs.txt");
    std::string line;
    while (std::getline(file, line)) {
        if (line.empty() || line[0] == '#') continue;
        std::istringstream fields(line);
        uint32_t first = 0;
        uint32_t second = 0;
        if (fields >> first >> second) pairs.emplace_back(first, second);
    }
    return pairs;
}

// Four byte banks as words, the interrupt controller, and a grant latency per access.
class Memory {
public:
    explicit Memory(uint64_t seed) : rng_(seed), ram_(kRamWords, 0) {}
    uint32_t wait_hi = 0;
    uint32_t mask = 0;
    bool mask_locked = false;
    uint32_t sources = 0;   // interrupt lines, one bit each

    uint32_t& word(uint32_t byte_addr) { return ram_[(byte_addr >> 2) % kRamWords]; }
    void drop() { busy_ = false; }
    bool grant(const tb::CoreRequest& request) {
        if (!request.valid) return false;
        if (!busy_ || request.addr != busy_addr_ || request.we != busy_we_) {
            busy_ = true;
            busy_addr_ = request.addr;
            busy_we_ = request.we;
            waited_ = 0;
            latency_ = wait_hi == 0 ? 0 : static_cast<uint32_t>(rng_() % (wait_hi + 1));
        }
        return waited_ >= latency_;
    }
    // Clock edge: the granted access happens; returns the next cycle's read data.
    uint32_t edge(const tb::CoreRequest& request, bool granted) {
        if (!request.valid) return 0;
        if (!granted) {
            ++waited_;
            return 0;
        }
        busy_ = false;
        const bool ram = (request.addr >> 27) == 0;
        if (request.we == 0) {
            if (ram) return ram_[request.addr % kRamWords];
            if (request.addr == kIrqMaskWord) return mask;
            if (request.addr == kIrqStatusWord) return sources & mask;
            return 0;
        }
        if (ram) {
            uint32_t& target = ram_[request.addr % kRamWords];
            for (int lane = 0; lane < 4; ++lane) {
                if (request.we & (1u << lane)) {
                    target = (target & ~(0xFFu << (8 * lane))) | (request.wdata & (0xFFu << (8 * lane)));
                }
            }
        } else if (request.addr == kIrqMaskWord && request.we == 0xF) {
            if (!mask_locked) mask = request.wdata;
        } else if (request.addr == kIrqStatusWord && request.we == 0xF) {
            cleared |= request.wdata;
        }
        return 0;
    }
    uint32_t cleared = 0;   // sources cleared at this edge, low from the next cycle

private:
    std::mt19937_64 rng_;
    std::vector<uint32_t> ram_;
    bool busy_ = false;
    uint32_t busy_addr_ = 0;
    uint32_t busy_we_ = 0;
    uint32_t waited_ = 0;
    uint32_t latency_ = 0;
};

// The harness's own account of every interrupt, in cycle numbers: rise, fetch, fall.
struct EventLog {
    struct LineRecord {
        bool active = false;
        bool fetched = false;
        bool overdue = false;
        uint64_t rise = 0;
        uint64_t fetch = 0;
    };
    KiParams params;
    uint32_t limit = 0;
    uint32_t threshold = 0;
    uint32_t thresholds[kLines] = {};   // LINE_THRESHOLD of each line
    uint32_t enabled = 0xFFu;           // LINE_EN as it applies in the cycle processed
    uint32_t line_alarm = 0;            // LINE_ALARM bits since their last clear
    uint64_t dropped = 0;               // measurements in flight dropped by a disable
    uint32_t bin_width = 1;
    LineRecord lines[kLines];
    bool previous[kLines] = {};
    std::vector<KiEvent> events;   // of the cycle last processed
    // Statistics as the specification defines them, kept with plain arithmetic.
    uint64_t answered = 0;
    uint64_t served = 0;
    uint64_t withdrawn = 0;
    uint64_t unanswered = 0;
    uint64_t sum = 0;
    uint64_t line_count[kLines] = {};
    uint32_t line_max[kLines] = {};
    uint32_t last = 0;
    uint32_t min_latency = 0xFFFFFFFFu;
    uint32_t max_latency = 0;
    uint32_t service_last = 0;
    uint32_t service_max = 0;
    uint64_t hist[kBins] = {};
    uint64_t above_threshold = 0;
    uint64_t at_or_below = 0;
    bool latency_alarm = false;   // since the last clear of STATUS
    bool unanswered_alarm = false;

    uint32_t sat(uint64_t value) const { return static_cast<uint32_t>(std::min<uint64_t>(value, params.cnt_max())); }

    void process(uint64_t cycle, uint32_t levels, bool fetch) {
        events.clear();
        for (int line = 0; line < params.irq_w; ++line) {
            const bool high = (levels >> line) & 1;
            LineRecord& record = lines[line];
            if (!((enabled >> line) & 1)) {
                // Disabled: no event; a measurement in flight is left out of the log.
                dropped += record.active;
                record = LineRecord();
                previous[line] = high;
                continue;
            }
            if (high && !previous[line]) {
                record = LineRecord();
                record.active = true;
                record.rise = cycle;
            } else if (!high && previous[line]) {
                if (record.active && !record.fetched && !record.overdue) {
                    ++withdrawn;
                    events.push_back({EventKind::kWithdrawn, line, uint32_t(cycle - record.rise), cycle});
                } else if (record.active && record.fetched) {
                    const uint32_t service = sat(cycle - record.fetch);
                    ++served;
                    service_last = service;
                    service_max = std::max(service_max, service);
                    events.push_back({EventKind::kServed, line, service, cycle});
                }
                record.active = false;
            }
            previous[line] = high;
            if (!record.active || record.fetched || record.overdue) continue;
            const uint64_t wait = cycle - record.rise;
            if (fetch && wait >= 1 && wait <= limit) {
                const uint32_t latency = static_cast<uint32_t>(wait);
                record.fetched = true;
                record.fetch = cycle;
                ++answered;
                sum += latency;
                ++line_count[line];
                line_max[line] = std::max(line_max[line], latency);
                last = latency;
                min_latency = std::min(min_latency, latency);
                max_latency = std::max(max_latency, latency);
                ++hist[bin_width == 0 ? 7 : std::min<uint32_t>(7, latency / bin_width)];
                if (latency > thresholds[line]) {
                    ++above_threshold;
                    latency_alarm = true;
                    line_alarm |= 1u << line;
                } else {
                    ++at_or_below;
                }
                events.push_back({EventKind::kAnswered, line, latency, cycle});
            } else if (wait >= limit) {
                record.overdue = true;
                ++unanswered;
                unanswered_alarm = true;
                line_alarm |= 1u << (kLineAlarmUnansweredLsb + line);
                events.push_back({EventKind::kUnanswered, line, static_cast<uint32_t>(wait), cycle});
            }
        }
    }

    // A register's value in the cycle after the last one processed.
    bool expected(uint32_t offset, uint32_t& value) const {
        const uint32_t sum_max = params.sum_max();
        if (offset >= kOffHistBase && offset < kOffLineBase) {
            value = sat(hist[(offset - kOffHistBase) / 4]);
            return true;
        }
        if (offset >= kOffLineBase && offset < kOffMapEnd) {
            const int line = static_cast<int>((offset - kOffLineBase) / 8);
            value = line >= params.irq_w ? 0 : (offset & 4) ? line_max[line] : sat(line_count[line]);
            return true;
        }
        switch (offset) {
        case kOffStatus: {
            value = (latency_alarm ? kStatusLatency : 0) | (unanswered_alarm ? kStatusUnanswered : 0) |
                    ((latency_alarm || unanswered_alarm) ? kStatusRecord : 0);
            for (int line = 0; line < params.irq_w; ++line) {
                const LineRecord& record = lines[line];
                if (record.active && !record.fetched && !record.overdue) value |= 1u << (kStatusPendingLsb + line);
            }
            return true;
        }
        case kOffLineAlarm: value = line_alarm; return true;
        case kOffLineEn: value = enabled & params.line_mask(); return true;
        case kOffLast: value = last; return true;
        case kOffMin: value = answered ? min_latency : params.cnt_max(); return true;
        case kOffMax: value = max_latency; return true;
        case kOffSum: value = static_cast<uint32_t>(std::min<uint64_t>(sum, sum_max)); return true;
        case kOffCount: value = sat(answered); return true;
        case kOffServiceLast: value = service_last; return true;
        case kOffServiceMax: value = service_max; return true;
        case kOffWithdrawn: value = sat(withdrawn); return true;
        case kOffUnanswered: value = sat(unanswered); return true;
        default: return false;
        }
    }
};

bool same_events(std::vector<KiEvent> first, std::vector<KiEvent> second) {
    auto order = [](const KiEvent& left, const KiEvent& right) { return left.line < right.line; };
    std::sort(first.begin(), first.end(), order);
    std::sort(second.begin(), second.end(), order);
    if (first.size() != second.size()) return false;
    for (size_t i = 0; i < first.size(); ++i) {
        if (first[i].kind != second[i].kind || first[i].line != second[i].line ||
            first[i].value != second[i].value) {
            return false;
        }
    }
    return true;
}

const char* kind_name(EventKind kind) {
    switch (kind) {
    case EventKind::kAnswered: return "answered";
    case EventKind::kWithdrawn: return "withdrawn";
    case EventKind::kUnanswered: return "unanswered";
    case EventKind::kServed: return "served";
    }
    return "?";
}

std::string describe(const std::vector<KiEvent>& events) {
    std::string text;
    for (const auto& event : events) {
        text += " line " + std::to_string(event.line) + " " + kind_name(event.kind) + " " + std::to_string(event.value);
    }
    return text.empty() ? " none" : text;
}

// APB reader: a round reads STATUS, clears it, reads SUM and SERVICE_LAST and one more
// register in rotation; every read is checked against the event log.
struct ApbOp {
    bool write;
    uint32_t offset;
    uint32_t data;
};

}  // namespace

bool run_system(Bench& bench, const SystemConfig& config) {
#ifndef KI_SYSTEM_RUNS
    (void)config;
    return bench.fail("system runs need the test probe, which this build leaves out");
#else
    const KiParams& params = bench.params;
    std::mt19937_64 rng(config.seed);
    auto chance = [&](double probability) { return std::uniform_real_distribution<double>(0, 1)(rng) < probability; };

    tb::Listing gcd = tb::load_listing(std::string(KI_CASES_DIR) + "/gcd.lst");
    tb::Listing handler = tb::load_listing(std::string(KI_CASES_DIR) + "/" + config.program);
    const bool runs_gcd = config.program == "irq_handler.lst";
    const bool self_clearing = config.masked || !runs_gcd;
    const auto pairs = load_pairs();
    if (gcd.words.empty() || handler.words.empty() || pairs.empty() || !handler.labels.count("boot")) {
        return bench.fail("cannot read the GCD listing, the handler listing or the GCD pairs");
    }
    if (params.vector_addr != tb::MipsIss::kInterruptVector / 4) {
        return bench.fail("system run needs VECTOR_ADDR at the Plasma vector");
    }
    Memory memory(config.seed * 7919 + 1);
    memory.wait_hi = config.wait_hi;
    memory.mask_locked = config.masked;
    auto load_program = [&]() {
        for (const auto& word : gcd.words) memory.word(word.first) = word.second;
        for (const auto& word : handler.words) memory.word(word.first) = word.second;
        memory.word(kTableBase) = static_cast<uint32_t>(pairs.size());
        for (size_t i = 0; i < pairs.size(); ++i) {
            memory.word(kTableBase + 4 + 8 * static_cast<uint32_t>(i)) = pairs[i].first;
            memory.word(kTableBase + 8 + 8 * static_cast<uint32_t>(i)) = pairs[i].second;
        }
        memory.word(kDoneAddr) = 0;
    };
    load_program();
    tb::MipsIss iss(handler.labels.at("boot"));

    // Monitor set-up, before the core starts.
    const uint32_t limit = config.limit == 0 ? params.cnt_max() : config.limit;
    bench.in = KiInputs();
    bench.reset(2);
    bench.write(kOffLimit, limit);
    bench.write(kOffThreshold, config.threshold);
    bench.write(kOffBinWidth, config.bin_width);
    bench.write(kOffCtrl, kCtrlAlarmEn);
    uint32_t thresholds[kLines];
    for (int line = 0; line < kLines; ++line) {
        thresholds[line] = config.line_thresholds ? config.threshold + line : config.threshold;
        if (config.line_thresholds) bench.write(off_line_threshold(line), thresholds[line]);
    }
    bench.write(kOffCmd, kCmdClearStats);
    if (bench.failed()) return false;

    EventLog log;
    log.params = params;
    log.limit = limit;
    log.threshold = config.threshold;
    for (int line = 0; line < kLines; ++line) log.thresholds[line] = thresholds[line];
    log.enabled = params.line_mask();
    const int toggled_line = params.irq_w - 1;
    uint64_t enable_writes = 0;
    log.bin_width = config.bin_width;

    std::vector<uint32_t> rotation = {kOffCount, kOffLast, kOffMin, kOffMax, kOffServiceMax, kOffWithdrawn,
                                      kOffUnanswered, kOffLineAlarm, kOffLineEn};
    for (int bin = 0; bin < kBins; ++bin) rotation.push_back(off_hist(bin));
    for (int line = 0; line < kLines; ++line) {
        rotation.push_back(off_line_count(line));
        rotation.push_back(off_line_max(line));
    }
    size_t rotation_next = 0;
    std::vector<ApbOp> round;
    size_t round_pos = 0;
    int apb_phase = 0;   // 0 idle/setup next, 1 access next
    uint32_t apb_expected = 0;
    bool apb_checked = false;

    uint32_t short_left[kLines] = {};
    uint32_t rdata = 0;
    uint64_t gcd_runs = 0;
    uint64_t reads_checked = 0;
    uint64_t alarm_windows = 0;
    uint64_t quiet_windows = 0;
    uint64_t events_checked = 0;
    uint64_t design_events_checked = 0;
    uint64_t alarm_cycles_checked = 0;   // cycles whose design alarm events matched the log
    uint64_t alarm_events_seen = 0;      // of them, cycles with a latency above THRESHOLD
    uint64_t histogram_checks = 0;
    const uint64_t start_cycle = bench.cycle;
    const uint32_t line_mask = (1u << params.irq_w) - 1;

    while (!bench.failed()) {
        const uint64_t now = bench.cycle;
        if (now - start_cycle > config.max_cycles) break;
        if (log.answered >= config.min_answered && log.unanswered >= config.min_unanswered) break;

        // Core and memory of this cycle.
        iss.set_interrupt((memory.sources & memory.mask & line_mask) != 0);
        const tb::CoreRequest request = iss.request();
        const bool granted = memory.grant(request);
        const bool fetch = request.valid && granted && request.we == 0 &&
                           (request.addr & ((1u << params.addr_w) - 1)) == params.vector_addr;
        bench.in.mon_req = request.valid;
        bench.in.mon_addr = request.addr & ((1u << params.addr_w) - 1);
        bench.in.mon_we = request.we;
        bench.in.mon_grant = granted;
        bench.in.irq = memory.sources & line_mask;

        // APB: setup phase (expected value from the log so far) or access phase.
        if (apb_phase == 0) {
            if (round_pos >= round.size()) {
                round = {{false, kOffStatus, 0}, {true, kOffStatus, 7}, {false, kOffSum, 0},
                         {false, kOffServiceLast, 0}, {false, rotation[rotation_next], 0}};
                if (config.line_thresholds) round.push_back({true, kOffLineAlarm, 0xFFFFu});
                if (config.toggle_line && chance(1.0 / 16)) {
                    round.push_back({true, kOffLineEn, log.enabled ^ (1u << toggled_line)});
                }
                rotation_next = (rotation_next + 1) % rotation.size();
                round_pos = 0;
            }
            const ApbOp& op = round[round_pos];
            bench.in.psel = true;
            bench.in.penable = false;
            bench.in.pwrite = op.write;
            bench.in.paddr = op.offset;
            bench.in.pwdata = op.data;
            apb_checked = !op.write && log.expected(op.offset, apb_expected);
            apb_phase = 1;
        } else {
            bench.in.penable = true;
            const ApbOp& op = round[round_pos];
            if (op.write && op.offset == kOffStatus) {
                // This cycle's events still set the bits (set wins over clear).
                if (log.latency_alarm) ++alarm_windows; else ++quiet_windows;
                log.latency_alarm = false;
                log.unanswered_alarm = false;
            }
            // Set wins: this cycle's events still set the bits.
            if (op.write && op.offset == kOffLineAlarm) log.line_alarm &= ~op.data;
        }

        log.process(now, memory.sources & line_mask, fetch);
        // A LINE_EN write takes effect at the edge ending its access phase.
        if (apb_phase == 1 && bench.in.penable && round[round_pos].write && round[round_pos].offset == kOffLineEn) {
            log.enabled = round[round_pos].data & line_mask;
            ++enable_writes;
        }
#ifdef KI_DESIGN_PROBE
        design_events.clear();
        design_latency_alarm = -1;
        design_unanswered_alarm = -1;
#endif
        bench.tick();
        if (bench.failed()) break;
        if (!same_events(bench.model.events(), log.events)) {
            return bench.fail("model events" + describe(bench.model.events()) + ", event log" + describe(log.events));
        }
        events_checked += log.events.size();
#ifdef KI_DESIGN_PROBE
        // Every latency, wait and service time as the design's line monitors measured it.
        if (!same_events(design_events, log.events)) {
            return bench.fail("design events" + describe(design_events) + ", event log" + describe(log.events));
        }
        design_events_checked += design_events.size();
        // The design's alarm events of this cycle: a latency alarm exactly when an answered
        // latency of the log is above THRESHOLD, an unanswered alarm exactly with an unanswered line.
        bool want_latency_alarm = false;
        bool want_unanswered_alarm = false;
        for (const auto& event : log.events) {
            want_latency_alarm |= event.kind == EventKind::kAnswered && event.value > log.thresholds[event.line];
            want_unanswered_alarm |= event.kind == EventKind::kUnanswered;
        }
        if (design_latency_alarm != int(want_latency_alarm) || design_unanswered_alarm != int(want_unanswered_alarm)) {
            char text[160];
            std::snprintf(text, sizeof text, "design alarm events latency %d unanswered %d, event log %d %d",
                          design_latency_alarm, design_unanswered_alarm, int(want_latency_alarm),
                          int(want_unanswered_alarm));
            return bench.fail(text);
        }
        ++alarm_cycles_checked;
        alarm_events_seen += want_latency_alarm;
#else
        ++alarm_cycles_checked;
        design_events_checked += log.events.size();
#endif

        if (apb_phase == 1 && bench.in.penable) {
            if (apb_checked) {
                if (bench.last_out.prdata != apb_expected || bench.last_out.pslverr) {
                    char text[160];
                    std::snprintf(text, sizeof text, "read of 0x%03x: design 0x%08x, event log 0x%08x",
                                  bench.in.paddr, bench.last_out.prdata, apb_expected);
                    return bench.fail(text);
                }
                ++reads_checked;
                if (bench.in.paddr >= kOffHistBase && bench.in.paddr < kOffLineBase) ++histogram_checks;
            }
            bench.in.psel = false;
            bench.in.penable = false;
            apb_phase = 0;
            ++round_pos;
        }

        // Clock edge of the core side, then the sources of the next cycle.
        memory.cleared = 0;
        const uint32_t next_rdata = memory.edge(request, granted);
        iss.edge(granted, rdata);
        rdata = next_rdata;
        if (!iss.error().empty()) return bench.fail("core model: " + iss.error());
        memory.sources &= ~memory.cleared;
        for (int line = 0; line < params.irq_w; ++line) {
            const uint32_t bit = 1u << line;
            if (memory.sources & bit) {
                if (short_left[line] > 0 && --short_left[line] == 0) memory.sources &= ~bit;
            } else if (!(memory.cleared & bit) && chance(config.rise_chance)) {
                memory.sources |= bit;
                short_left[line] = 0;
                if (self_clearing) {
                    const uint32_t hold = std::min<uint32_t>(limit, 200);
                    short_left[line] = 1 + static_cast<uint32_t>(rng() % (2 * hold + 2));
                } else if (chance(config.short_pulse_chance)) {
                    short_left[line] = 1 + static_cast<uint32_t>(rng() % 4);
                }
            }
        }

        // A finished GCD run is checked and the core restarts it.
        if (memory.word(kDoneAddr) == 1) {
            uint32_t checksum = 0;
            for (size_t i = 0; i < pairs.size(); ++i) {
                const uint32_t in_a = pairs[i].first;
                const uint32_t divisor = std::gcd(in_a, pairs[i].second);
                const uint32_t got = memory.word(kResultBase + 12 * static_cast<uint32_t>(i));
                if (got != divisor) return bench.fail("GCD result wrong under interrupts");
                checksum += (divisor & 0xFF) + (divisor & 0xFFFF) + uint32_t(int32_t(int16_t(in_a & 0xFFFF))) +
                            uint32_t(int32_t(int8_t(in_a & 0xFF))) + divisor;
            }
            if (memory.word(kChecksumAddr) != checksum) return bench.fail("GCD checksum wrong under interrupts");
            ++gcd_runs;
            load_program();
            memory.drop();
            iss.reset();
            rdata = 0;
        }
    }
    if (bench.failed()) return false;

    // Closing reads: histogram total against the count, from the design.
    bench.in.mon_req = false;
    bench.in.mon_grant = false;
    uint64_t hist_total = 0;
    for (int bin = 0; bin < kBins; ++bin) hist_total += bench.read(off_hist(bin));
    const uint32_t count = bench.read(kOffCount);
    if (bench.failed()) return false;

    const bool enough = log.answered >= config.min_answered && log.unanswered >= config.min_unanswered;
    figure("interrupts answered (latencies measured)", double(log.answered), "count", enough);
    figure("service times measured", double(log.served), "count", true);
    figure("withdrawn lines", double(log.withdrawn), "count", true);
    figure("unanswered lines", double(log.unanswered), "count", log.unanswered >= config.min_unanswered);
    figure("latency min", double(log.answered ? log.min_latency : 0), "cycles", true);
    figure("latency max", double(log.max_latency), "cycles", true);
    figure("service time max", double(log.service_max), "cycles", true);
    figure("latencies above threshold", double(log.above_threshold), "count", true);
    figure("LINE_EN writes (one line toggled)", double(enable_writes), "count", !config.toggle_line || enable_writes > 0);
    figure("measurements dropped by a disable", double(log.dropped), "count", !config.toggle_line || log.dropped > 0);
    figure("events equal in model and event log (all)", double(events_checked), "count", events_checked > 0);
    figure("design events equal to the event log (all)", double(design_events_checked), "count",
           design_events_checked == events_checked && events_checked > 0);
    figure("cycles with design alarm events as the log's", double(alarm_cycles_checked), "cycles",
           alarm_cycles_checked > 0);
    figure("of them with a latency above THRESHOLD", double(alarm_events_seen), "cycles", true);
    figure("histogram bin reads checked against the log", double(histogram_checks), "count", histogram_checks > 0);
    figure("register reads checked against the event log", double(reads_checked), "count", reads_checked > 0);
    figure("alarm windows (status set by a latency above)", double(alarm_windows), "count", true);
    figure("quiet windows (status clear, none above)", double(quiet_windows), "count", true);
    figure("histogram total minus COUNT", double(hist_total) - double(count), "count", hist_total == count);
    figure("GCD runs completed and checked", double(gcd_runs), "count", !runs_gcd || gcd_runs > 0);
    const bool entries_ok = runs_gcd ? (config.masked ? iss.interrupts_taken() == 0 : iss.interrupts_taken() > 0)
                                     : iss.interrupts_taken() == 0;
    figure("interrupts taken by the core model", double(iss.interrupts_taken()), "count", entries_ok);
    if (!entries_ok) return bench.fail("interrupt entries of the core model not as the program implies");
    if (!enough) return bench.fail("too few interrupts measured before the cycle limit");
    if (config.toggle_line && (enable_writes == 0 || log.dropped == 0)) {
        return bench.fail("the toggled line was never disabled with a measurement in flight");
    }
    if (hist_total != count) return bench.fail("histogram total differs from COUNT");
    if (runs_gcd && gcd_runs == 0) return bench.fail("no GCD run completed");
    if (design_events_checked != events_checked) return bench.fail("design events not all checked");
    if (alarm_cycles_checked == 0) return bench.fail("no design alarm event checked");
    if (reads_checked == 0 || events_checked == 0 || histogram_checks == 0) {
        return bench.fail("no register read or event checked");
    }
    return true;
#endif
}

}  // namespace ki
