// kite_irqmon block tests: directed corner cases with values worked out from the
// specification, random stimulus against the model, and the system runs.
#include <cstdio>
#include <algorithm>
#include <cstring>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "ki_bench.h"
#include "ki_system.h"

using namespace ki;

namespace {

constexpr uint32_t kOtherAddr = 0x100;   // a word the core reads that is not the vector

// Core traffic in the background: granted reads of another word every cycle.
void core_busy(Bench& bench) {
    bench.in.mon_req = true;
    bench.in.mon_addr = kOtherAddr;
    bench.in.mon_we = 0;
    bench.in.mon_grant = true;
}

// One cycle with a granted read of the vector; returns that cycle's number.
uint64_t fetch(Bench& bench) {
    const uint64_t cycle = bench.cycle;
    bench.in.mon_addr = bench.params.vector_addr;
    bench.tick();
    bench.in.mon_addr = kOtherAddr;
    return cycle;
}

void set_line(Bench& bench, int line, bool high) {
    if (high) {
        bench.in.irq |= 1u << line;
    } else {
        bench.in.irq &= ~(1u << line);
    }
}

// Reset, then LIMIT, THRESHOLD and BIN_WIDTH; returns the cycle whose stamp is 0.
uint64_t start(Bench& bench, uint32_t limit, uint32_t threshold, uint32_t bin_width, bool alarm_en = false) {
    bench.in = KiInputs();
    core_busy(bench);
    bench.reset(1);
    const uint64_t stamp_zero = bench.cycle;
    bench.write(kOffLimit, limit);
    bench.write(kOffThreshold, threshold);
    bench.write(kOffBinWidth, bin_width);
    if (alarm_en) bench.write(kOffCtrl, kCtrlAlarmEn);
    return stamp_zero;
}

// Line rises now, is answered by a fetch `latency` cycles later; returns false on a failure.
bool interrupt(Bench& bench, int line, uint32_t latency, uint32_t service) {
    set_line(bench, line, true);
    bench.run(latency);
    fetch(bench);
    bench.run(service - 1);
    set_line(bench, line, false);
    bench.tick();
    return !bench.failed();
}

bool test_reset_values(Bench& bench) {
    std::mt19937_64 rng(11);
    const KiParams& params = bench.params;
    for (int round = 0; round < 4 && !bench.failed(); ++round) {
        // Arbitrary activity (from random initial state in the first round), then one reset cycle.
        for (int cycle = 0; cycle < 300; ++cycle) {
            bench.in.irq = static_cast<uint32_t>(rng()) & ((1u << params.irq_w) - 1);
            bench.in.mon_req = rng() & 1;
            bench.in.mon_grant = rng() & 1;
            bench.in.mon_addr = (rng() & 3) ? params.vector_addr : static_cast<uint32_t>(rng()) & 0xFF;
            bench.in.mon_we = (rng() & 1) ? 0 : rng() & 0xF;
            bench.in.psel = false;
            bench.tick();
            if (cycle == 20) {
                bench.write(kOffLimit, static_cast<uint32_t>(rng()) & 7);
                bench.write(kOffThreshold, 1);
                bench.write(kOffCtrl, 1);
                bench.write(kOffBinWidth, 0);
                bench.write(kOffLineEn, static_cast<uint32_t>(rng()));
                bench.write(off_line_threshold(0), 2);
            }
        }
        bench.in = KiInputs();
        bench.reset(1);
        if (bench.last_out.pready != true) return bench.fail("PREADY low");
        bench.tick();
        if (bench.last_out.alarm_irq || bench.last_out.prdata || bench.last_out.pslverr) {
            return bench.fail("outputs not at reset values one cycle after reset");
        }
        bench.in = KiInputs();
        bench.reset(1);
        const uint64_t stamp_zero = bench.cycle;
        if (!bench.expect(kOffStamp, uint32_t(bench.cycle - stamp_zero), "STAMP")) return false;
        const uint32_t cnt_max = params.cnt_max();
        const struct {
            uint32_t offset;
            uint32_t value;
            const char* name;
        } regs[] = {{kOffId, kIdValue, "ID"},
                    {kOffConfig, uint32_t(params.irq_w) | (uint32_t(params.cnt_w) << 8), "CONFIG"},
                    {kOffCtrl, 0, "CTRL"},
                    {kOffStatus, 0, "STATUS"},
                    {kOffCmd, 0, "CMD"},
                    {kOffLimit, cnt_max, "LIMIT"},
                    {kOffThreshold, cnt_max, "THRESHOLD"},
                    {kOffBinWidth, 8, "BIN_WIDTH"},
                    {kOffLast, 0, "LAST"},
                    {kOffMin, cnt_max, "MIN"},
                    {kOffMax, 0, "MAX"},
                    {kOffSum, 0, "SUM"},
                    {kOffCount, 0, "COUNT"},
                    {kOffServiceLast, 0, "SERVICE_LAST"},
                    {kOffServiceMax, 0, "SERVICE_MAX"},
                    {kOffWithdrawn, 0, "WITHDRAWN"},
                    {kOffUnanswered, 0, "UNANSWERED"},
                    {kOffFirstInfo, 0, "FIRST_INFO"},
                    {kOffFirstLatency, 0, "FIRST_LATENCY"},
                    {kOffFirstStamp, 0, "FIRST_STAMP"}};
        for (const auto& reg : regs) {
            if (!bench.expect(reg.offset, reg.value, reg.name)) return false;
        }
        for (int bin = 0; bin < kBins; ++bin) {
            if (!bench.expect(off_hist(bin), 0, "HIST")) return false;
        }
        for (int line = 0; line < kLines; ++line) {
            if (!bench.expect(off_line_count(line), 0, "LINE_COUNT")) return false;
            if (!bench.expect(off_line_max(line), 0, "LINE_MAX")) return false;
            if (!bench.expect(off_line_threshold(line), line < params.irq_w ? cnt_max : 0, "LINE_THRESHOLD")) return false;
        }
        if (!bench.expect(kOffLineEn, params.line_mask(), "LINE_EN")) return false;
        if (!bench.expect(kOffLineAlarm, 0, "LINE_ALARM")) return false;
        if (!bench.expect(kOffStamp, uint32_t(bench.cycle - stamp_zero), "STAMP")) return false;
    }
    std::printf("FIGURE %-44s %12d %-10s PASS\n", "cycles from reset to reset values", 1, "cycles");
    return !bench.failed();
}

bool test_apb_map(Bench& bench) {
    start(bench, bench.params.cnt_max(), bench.params.cnt_max(), 8);
    const uint32_t cnt_max = bench.params.cnt_max();
    int unmapped = 0;
    for (uint32_t offset = 0; offset < 0x1000; offset += 4) {
        // Unmapped: 0x054..0x05C, 0x0C0..0x0FC, 0x108..0x11C, 0x140..0xFFC.
        const bool want_err = (offset >= 0x054 && offset <= 0x05C) || (offset >= 0x0C0 && offset <= 0x0FC) ||
                              (offset >= 0x108 && offset <= 0x11C) || offset >= 0x140;
        bool slverr = false;
        const uint32_t value = bench.read(offset, &slverr);
        if (slverr != want_err) return bench.fail("PSLVERR wrong on a read of offset " + std::to_string(offset));
        if (want_err && value != 0) return bench.fail("unmapped read returned data");
        if (want_err) ++unmapped;
        // Writes of all ones: unmapped ones answer PSLVERR and change nothing.
        if (offset == kOffCmd || offset == kOffStatus) continue;
        bench.write(offset, 0xFFFFFFFFu, &slverr);
        if (slverr != want_err) return bench.fail("PSLVERR wrong on a write of offset " + std::to_string(offset));
    }
    // Writable fields keep only their width; read-only registers kept their values.
    if (!bench.expect(kOffCtrl, 1, "CTRL after all-ones write")) return false;
    if (!bench.expect(kOffLimit, cnt_max, "LIMIT after all-ones write")) return false;
    if (!bench.expect(kOffBinWidth, cnt_max, "BIN_WIDTH after all-ones write")) return false;
    if (!bench.expect(kOffId, kIdValue, "ID after a write")) return false;
    if (!bench.expect(kOffCount, 0, "COUNT after a write")) return false;
    if (!bench.expect(kOffMin, cnt_max, "MIN after a write")) return false;
    if (!bench.expect(off_line_count(kLines - 1), 0, "LINE_COUNT[7] after a write")) return false;
    bench.write(kOffLimit, 0xA5A5A5A5u);
    if (!bench.expect(kOffLimit, 0xA5A5A5A5u & cnt_max, "LIMIT")) return false;
    bench.write(kOffThreshold, 0x3);
    if (!bench.expect(kOffThreshold, 3, "THRESHOLD")) return false;
    // Byte-address bits 1..0 are ignored.
    if (!bench.expect(kOffId | 3, kIdValue, "ID at offset 3")) return false;
    if (!bench.expect(kOffThreshold | 1, 3, "THRESHOLD at offset +1")) return false;
    bench.write(kOffCtrl, 0);
    if (!bench.expect(kOffCtrl, 0, "CTRL")) return false;
    std::printf("FIGURE %-44s %12d %-10s PASS\n", "unmapped offsets answering PSLVERR", unmapped, "count");
    return true;
}

bool test_same_cycle_fetch(Bench& bench) {
    start(bench, bench.params.cnt_max(), bench.params.cnt_max(), 8);
    // The line rises in the cycle of a fetch: that fetch does not answer it.
    set_line(bench, 0, true);
    const uint64_t rise = fetch(bench);
    bench.run(5);
    if (!bench.expect(kOffStatus, 1u << kStatusPendingLsb, "STATUS pending after a same-cycle fetch")) return false;
    const uint64_t answer = fetch(bench);
    bench.run(3);
    set_line(bench, 0, false);
    const uint64_t fall = bench.cycle;
    bench.tick();
    const uint32_t latency = uint32_t(answer - rise);
    if (!bench.expect(kOffCount, 1, "COUNT")) return false;
    if (!bench.expect(kOffLast, latency, "LAST")) return false;
    if (!bench.expect(kOffServiceLast, uint32_t(fall - answer), "SERVICE_LAST")) return false;
    if (!bench.expect(kOffStatus, 0, "STATUS")) return false;
    // A line that rises together with a fetch while another is pending: only the older is answered.
    if (bench.params.irq_w >= 2) {
        set_line(bench, 0, true);
        const uint64_t first_rise = bench.cycle;
        bench.run(4);
        set_line(bench, 1, true);
        const uint64_t both = fetch(bench);
        bench.run(2);
        const uint64_t second_answer = fetch(bench);
        const uint32_t line0_max = std::max(latency, uint32_t(both - first_rise));
        if (!bench.expect(off_line_max(0), line0_max, "LINE_MAX[0]")) return false;
        if (!bench.expect(off_line_max(1), uint32_t(second_answer - both), "LINE_MAX[1]")) return false;
        if (!bench.expect(kOffCount, 3, "COUNT")) return false;
    }
    return true;
}

bool test_two_lines_together(Bench& bench) {
    const int high_line = bench.params.irq_w - 1;
    if (high_line < 1) return bench.fail("needs two lines");
    start(bench, bench.params.cnt_max(), bench.params.cnt_max(), 8);
    set_line(bench, 0, true);
    set_line(bench, high_line, true);
    const uint64_t rise = bench.cycle;
    bench.run(3);
    const uint64_t answer = fetch(bench);
    bench.run(2);
    set_line(bench, 0, false);
    bench.run(3);
    set_line(bench, high_line, false);
    bench.tick();
    const uint32_t latency = uint32_t(answer - rise);
    if (!bench.expect(kOffCount, 2, "COUNT")) return false;
    if (!bench.expect(kOffSum, 2 * latency, "SUM")) return false;
    if (!bench.expect(kOffLast, latency, "LAST")) return false;
    if (!bench.expect(off_line_count(0), 1, "LINE_COUNT[0]")) return false;
    if (!bench.expect(off_line_count(high_line), 1, "LINE_COUNT[high]")) return false;
    if (!bench.expect(off_hist(0), 2, "HIST[0]")) return false;
    if (!bench.expect(kOffServiceMax, 6, "SERVICE_MAX")) return false;
    if (!bench.expect(kOffServiceLast, 6, "SERVICE_LAST")) return false;
    // Different rises, one fetch: each its own latency; LAST is the highest line's.
    set_line(bench, high_line, true);
    const uint64_t rise_high = bench.cycle;
    bench.run(2);
    set_line(bench, 0, true);
    const uint64_t rise_low = bench.cycle;
    bench.run(6);
    const uint64_t answer2 = fetch(bench);
    if (!bench.expect(kOffLast, uint32_t(answer2 - rise_high), "LAST (highest line)")) return false;
    if (!bench.expect(kOffMin, latency, "MIN")) return false;
    if (!bench.expect(kOffMax, uint32_t(answer2 - rise_high), "MAX")) return false;
    if (!bench.expect(off_line_max(0), uint32_t(answer2 - rise_low), "LINE_MAX[0]")) return false;
    if (!bench.expect(kOffCount, 4, "COUNT")) return false;
    return true;
}

bool test_withdrawn(Bench& bench) {
    start(bench, bench.params.cnt_max(), bench.params.cnt_max(), 8);
    // Falls one cycle before the fetch.
    set_line(bench, 0, true);
    bench.run(4);
    set_line(bench, 0, false);
    bench.tick();
    fetch(bench);
    if (!bench.expect(kOffWithdrawn, 1, "WITHDRAWN")) return false;
    if (!bench.expect(kOffCount, 0, "COUNT")) return false;
    // Low in the very cycle of the fetch: withdrawn, not answered.
    set_line(bench, 0, true);
    bench.run(3);
    set_line(bench, 0, false);
    fetch(bench);
    bench.run(2);
    if (!bench.expect(kOffWithdrawn, 2, "WITHDRAWN")) return false;
    if (!bench.expect(kOffCount, 0, "COUNT")) return false;
    // A one-cycle pulse.
    set_line(bench, 0, true);
    bench.tick();
    set_line(bench, 0, false);
    bench.tick();
    if (!bench.expect(kOffWithdrawn, 3, "WITHDRAWN after a one-cycle pulse")) return false;
    // Answered after a one-cycle gap: the fall ends the service, the rise starts anew.
    set_line(bench, 0, true);
    bench.run(2);
    fetch(bench);
    bench.run(2);
    set_line(bench, 0, false);
    bench.tick();
    set_line(bench, 0, true);
    const uint64_t rise = bench.cycle;
    bench.run(5);
    const uint64_t answer = fetch(bench);
    if (!bench.expect(kOffCount, 2, "COUNT")) return false;
    if (!bench.expect(kOffLast, uint32_t(answer - rise), "LAST")) return false;
    if (!bench.expect(kOffServiceLast, 3, "SERVICE_LAST")) return false;
    return true;
}

bool test_unanswered(Bench& bench) {
    const uint32_t limit = 10;
    const uint64_t stamp_zero = start(bench, limit, bench.params.cnt_max(), 8, true);
    set_line(bench, 0, true);
    const uint64_t rise = bench.cycle;
    bench.run(limit);   // cycles rise .. rise + limit - 1
    if (bench.last_out.alarm_irq) return bench.fail("alarm before the limit");
    const uint64_t unanswered_cycle = bench.cycle;   // rise + limit: no fetch, unanswered here
    bench.tick();
    bench.tick();   // status visible in the cycle after, the interrupt one cycle later
    if (bench.last_out.alarm_irq) return bench.fail("alarm_irq one cycle too early");
    bench.tick();
    if (!bench.last_out.alarm_irq) return bench.fail("alarm_irq not high two cycles after the event");
    if (!bench.expect(kOffUnanswered, 1, "UNANSWERED")) return false;
    if (!bench.expect(kOffStatus, kStatusUnanswered | kStatusRecord, "STATUS")) return false;
    if (!bench.expect(kOffFirstInfo, 0u | (1u << kFirstKindBit), "FIRST_INFO")) return false;
    if (!bench.expect(kOffFirstLatency, uint32_t(unanswered_cycle - rise), "FIRST_LATENCY")) return false;
    if (!bench.expect(kOffFirstStamp, uint32_t(unanswered_cycle - stamp_zero), "FIRST_STAMP")) return false;
    // A later fetch is ignored, the fall counts nothing.
    fetch(bench);
    bench.run(3);
    set_line(bench, 0, false);
    bench.run(2);
    if (!bench.expect(kOffCount, 0, "COUNT after a late fetch")) return false;
    if (!bench.expect(kOffUnanswered, 1, "UNANSWERED counted once")) return false;
    if (!bench.expect(kOffServiceMax, 0, "SERVICE_MAX")) return false;
    // A fetch exactly LIMIT cycles after the rise answers.
    set_line(bench, 0, true);
    bench.run(limit);
    fetch(bench);
    bench.tick();
    if (!bench.expect(kOffCount, 1, "COUNT, fetch at the limit")) return false;
    if (!bench.expect(kOffLast, limit, "LAST, fetch at the limit")) return false;
    set_line(bench, 0, false);
    bench.tick();
    // LIMIT 0: unanswered in the cycle of the rise; the record keeps the first alarm.
    bench.write(kOffLimit, 0);
    set_line(bench, bench.params.irq_w - 1, true);
    fetch(bench);
    bench.run(3);
    if (!bench.expect(kOffUnanswered, 2, "UNANSWERED with LIMIT 0")) return false;
    if (!bench.expect(kOffFirstInfo, 0u | (1u << kFirstKindBit), "FIRST_INFO kept")) return false;
    // Status cleared: alarm_irq falls; with ALARM_EN clear a new event sets status only.
    bench.write(kOffStatus, 7);
    bench.tick();   // the status is clear here, alarm_irq follows one cycle later
    if (!bench.last_out.alarm_irq) return bench.fail("alarm_irq fell together with the status");
    bench.tick();
    if (bench.last_out.alarm_irq) return bench.fail("alarm_irq still high after the status clear");
    if (!bench.expect(kOffFirstInfo, 0, "FIRST_INFO cleared")) return false;
    bench.write(kOffCtrl, 0);
    set_line(bench, bench.params.irq_w - 1, false);
    bench.tick();
    set_line(bench, bench.params.irq_w - 1, true);
    bench.run(4);
    if (bench.last_out.alarm_irq) return bench.fail("alarm_irq high with ALARM_EN clear");
    if (!bench.expect(kOffStatus, kStatusUnanswered | kStatusRecord, "STATUS with ALARM_EN clear")) return false;
    if (!bench.expect(kOffFirstInfo, uint32_t(bench.params.irq_w - 1) | (1u << kFirstKindBit), "FIRST_INFO"))
        return false;
    // LIMIT lowered below a running wait: unanswered in the next cycle, a fetch there does not answer.
    // With one line, line 0 is the overdue line above: it falls (counting nothing) and rises anew.
    if (bench.params.irq_w == 1) {
        set_line(bench, 0, false);
        bench.tick();
    }
    bench.write(kOffLimit, 100);
    set_line(bench, 0, true);
    bench.run(12);
    bench.write(kOffLimit, 5);
    fetch(bench);
    bench.tick();
    if (!bench.expect(kOffUnanswered, 4, "UNANSWERED after LIMIT lowered")) return false;
    if (!bench.expect(kOffCount, 1, "COUNT after LIMIT lowered")) return false;
    return true;
}

bool test_vector_load(Bench& bench) {
    start(bench, bench.params.cnt_max(), bench.params.cnt_max(), 8);
    const uint32_t vector = bench.params.vector_addr;
    set_line(bench, 0, true);
    const uint64_t rise = bench.cycle;
    bench.run(2);
    // Not a fetch: a write of the vector, a paused read, a grant without request, the next word.
    bench.in.mon_addr = vector;
    bench.in.mon_we = 0xF;
    bench.tick();
    bench.in.mon_we = 0;
    bench.in.mon_grant = false;
    bench.tick();
    bench.in.mon_req = false;
    bench.in.mon_grant = true;
    bench.tick();
    bench.in.mon_req = true;
    bench.in.mon_addr = vector + 1;
    bench.tick();
    bench.in.mon_addr = vector ^ 0x10;
    bench.tick();
    core_busy(bench);
    if (!bench.expect(kOffCount, 0, "COUNT before the load")) return false;
    // A load from the vector address is a granted read of VECTOR_ADDR: it answers.
    bench.in.mon_addr = vector;
    const uint64_t load = bench.cycle;
    bench.tick();
    core_busy(bench);
    if (!bench.expect(kOffCount, 1, "COUNT after a vector-address load")) return false;
    if (!bench.expect(kOffLast, uint32_t(load - rise), "LAST after a vector-address load")) return false;
    return true;
}

bool test_clear_stats(Bench& bench) {
    start(bench, bench.params.cnt_max(), 2, 8, true);
    interrupt(bench, 0, 5, 4);
    if (!bench.expect(kOffCount, 1, "COUNT")) return false;
    // In flight across a clear: the measurement keeps its start.
    set_line(bench, 0, true);
    const uint64_t rise = bench.cycle;
    bench.run(3);
    bench.write(kOffCmd, kCmdClearStats);
    if (!bench.expect(kOffCount, 0, "COUNT after clear")) return false;
    if (!bench.expect(kOffMin, bench.params.cnt_max(), "MIN after clear")) return false;
    if (!bench.expect(kOffSum, 0, "SUM after clear")) return false;
    if (!bench.expect(kOffStatus, kStatusLatency | kStatusRecord | (1u << kStatusPendingLsb),
                      "STATUS kept by the clear")) {
        return false;
    }
    const uint64_t answer = fetch(bench);
    if (!bench.expect(kOffLast, uint32_t(answer - rise), "LAST of the measurement across the clear")) return false;
    // Clear in the cycle of a fetch: the clear wins, the line still moves to service.
    set_line(bench, 0, false);
    bench.tick();
    set_line(bench, 0, true);
    bench.run(4);
    bench.in.psel = true;
    bench.in.penable = false;
    bench.in.pwrite = true;
    bench.in.paddr = kOffCmd;
    bench.in.pwdata = kCmdClearStats;
    bench.tick();
    bench.in.penable = true;
    const uint64_t served_from = fetch(bench);
    bench.in.psel = false;
    bench.in.penable = false;
    bench.in.pwrite = false;
    if (!bench.expect(kOffCount, 0, "COUNT, clear with a fetch")) return false;
    bench.run(2);
    set_line(bench, 0, false);
    const uint64_t fall = bench.cycle;
    bench.tick();
    if (!bench.expect(kOffServiceLast, uint32_t(fall - served_from), "SERVICE_LAST after the clear")) return false;
    if (!bench.expect(kOffFirstLatency, 5, "FIRST_LATENCY kept by the clear")) return false;
    return true;
}

bool test_alarm_threshold(Bench& bench) {
    const uint32_t threshold = 6;
    const uint64_t stamp_zero = start(bench, bench.params.cnt_max(), threshold, 8, true);
    interrupt(bench, 0, threshold, 2);
    bench.run(2);
    if (!bench.expect(kOffStatus, 0, "STATUS after a latency equal to the threshold")) return false;
    if (bench.last_out.alarm_irq) return bench.fail("alarm_irq for a latency at the threshold");
    set_line(bench, 0, true);
    bench.run(threshold + 1);
    const uint64_t alarm_cycle = fetch(bench);
    bench.run(2);
    if (!bench.last_out.alarm_irq) return bench.fail("no alarm_irq for a latency above the threshold");
    if (!bench.expect(kOffStatus, kStatusLatency | kStatusRecord, "STATUS")) return false;
    if (!bench.expect(kOffFirstInfo, 0, "FIRST_INFO")) return false;
    if (!bench.expect(kOffFirstLatency, threshold + 1, "FIRST_LATENCY")) return false;
    if (!bench.expect(kOffFirstStamp, uint32_t(alarm_cycle - stamp_zero), "FIRST_STAMP")) return false;
    set_line(bench, 0, false);
    bench.tick();
    // Status and record cleared in the cycle of a new alarm: set wins, the record takes the new one.
    const int line = bench.params.irq_w - 1;
    set_line(bench, line, true);
    set_line(bench, 0, true);
    bench.run(threshold + 3);
    bench.in.psel = true;
    bench.in.penable = false;
    bench.in.pwrite = true;
    bench.in.paddr = kOffStatus;
    bench.in.pwdata = 7;
    bench.tick();
    bench.in.penable = true;
    const uint64_t second = fetch(bench);
    bench.in.psel = false;
    bench.in.penable = false;
    bench.in.pwrite = false;
    if (!bench.expect(kOffStatus, kStatusLatency | kStatusRecord, "STATUS, clear with a new alarm")) return false;
    if (!bench.expect(kOffFirstInfo, 0, "FIRST_INFO: lowest line of the cycle")) return false;
    if (!bench.expect(kOffFirstLatency, threshold + 4, "FIRST_LATENCY of the new alarm")) return false;
    if (!bench.expect(kOffFirstStamp, uint32_t(second - stamp_zero), "FIRST_STAMP of the new alarm")) return false;
    // A second alarm while the record is valid leaves it alone.
    set_line(bench, 0, false);
    set_line(bench, line, false);
    bench.tick();
    set_line(bench, line, true);
    bench.run(threshold + 8);
    fetch(bench);
    if (!bench.expect(kOffFirstLatency, threshold + 4, "FIRST_LATENCY kept")) return false;
    if (!bench.expect(off_line_max(line), threshold + 8, "LINE_MAX")) return false;
    return true;
}

bool test_histogram(Bench& bench) {
    const uint32_t width = 5;
    start(bench, bench.params.cnt_max(), bench.params.cnt_max(), width);
    const uint32_t cnt_max = bench.params.cnt_max();
    uint32_t want[kBins] = {};
    const uint32_t latencies[] = {1, 4, 5, 9, 10, 14, 15, 29, 30, 34, 35, 36, 100, 2000};
    int done = 0;
    for (uint32_t latency : latencies) {
        if (latency > cnt_max - 1) continue;
        interrupt(bench, done % bench.params.irq_w, latency, 1);
        ++want[std::min<uint32_t>(7, latency / width)];
        ++done;
    }
    for (int bin = 0; bin < kBins; ++bin) {
        if (!bench.expect(off_hist(bin), want[bin], "HIST with width 5")) return false;
    }
    // Width 0: every latency in the open bin; width 1: bin = min(latency, 7).
    bench.write(kOffCmd, kCmdClearStats);
    bench.write(kOffBinWidth, 0);
    interrupt(bench, 0, 1, 1);
    interrupt(bench, 0, 3, 1);
    if (!bench.expect(off_hist(7), 2, "HIST[7] with width 0")) return false;
    bench.write(kOffBinWidth, 1);
    for (uint32_t latency = 1; latency <= 9; ++latency) interrupt(bench, 0, latency, 1);
    for (int bin = 1; bin < 7; ++bin) {
        if (!bench.expect(off_hist(bin), 1, "HIST with width 1")) return false;
    }
    if (!bench.expect(off_hist(7), 5, "HIST[7] with width 1")) return false;
    if (!bench.expect(off_hist(0), 0, "HIST[0] with width 1")) return false;
    // Largest width: every latency in bin 0.
    bench.write(kOffCmd, kCmdClearStats);
    bench.write(kOffBinWidth, cnt_max);
    interrupt(bench, 0, cnt_max > 40 ? 40 : cnt_max - 1, 1);
    if (!bench.expect(off_hist(0), 1, "HIST[0] with the largest width")) return false;
    return true;
}

bool test_saturation(Bench& bench) {
    const uint32_t cnt_max = bench.params.cnt_max();
    const uint32_t sum_max = bench.params.sum_max();
    start(bench, cnt_max, cnt_max, 8);
    const uint32_t latency = cnt_max - 1;
    const uint32_t runs = sum_max / latency + 2;
    for (uint32_t run = 0; run < runs && !bench.failed(); ++run) interrupt(bench, 0, latency, 1);
    if (!bench.expect(kOffCount, cnt_max, "COUNT saturated")) return false;
    if (!bench.expect(off_line_count(0), cnt_max, "LINE_COUNT saturated")) return false;
    if (!bench.expect(kOffSum, sum_max, "SUM saturated")) return false;
    if (!bench.expect(off_hist(latency / 8 > 7 ? 7 : latency / 8), cnt_max, "HIST saturated")) return false;
    // Service time saturates at CNT_MAX.
    interrupt(bench, 0, 2, 3 * cnt_max);
    if (!bench.expect(kOffServiceLast, cnt_max, "SERVICE_LAST saturated")) return false;
    if (!bench.expect(kOffServiceMax, cnt_max, "SERVICE_MAX saturated")) return false;
    // Withdrawn and unanswered counts saturate.
    for (uint32_t run = 0; run < cnt_max + 3; ++run) {
        set_line(bench, 0, true);
        bench.tick();
        set_line(bench, 0, false);
        bench.tick();
    }
    if (!bench.expect(kOffWithdrawn, cnt_max, "WITHDRAWN saturated")) return false;
    bench.write(kOffLimit, 1);
    for (uint32_t run = 0; run < cnt_max + 3; ++run) {
        set_line(bench, 0, true);
        bench.run(3);
        set_line(bench, 0, false);
        bench.tick();
    }
    if (!bench.expect(kOffUnanswered, cnt_max, "UNANSWERED saturated")) return false;
    return true;
}

bool test_reset_in_operation(Bench& bench) {
    start(bench, bench.params.cnt_max(), 3, 8, true);
    interrupt(bench, 0, 9, 2);
    set_line(bench, 0, true);
    bench.run(4);
    // Reset while the line waits and an alarm is set; the line stays high across it.
    bench.reset(1);
    const uint64_t first = bench.cycle;   // the line is high in the first cycle out of reset: a rise
    bench.run(6);
    const uint64_t answer = fetch(bench);
    if (!bench.expect(kOffCount, 1, "COUNT after reset in operation")) return false;
    if (!bench.expect(kOffLast, uint32_t(answer - first), "LAST measured from the first cycle out of reset"))
        return false;
    if (!bench.expect(kOffStatus, 0, "STATUS after reset (threshold back to its reset value)")) return false;
    return true;
}

// Alarm events of both kinds in one cycle: LIMIT lowered under one line's wait makes it
// unanswered in the very cycle a fetch answers another line above THRESHOLD. The record
// takes the lowest-numbered line with its own kind and value; both status bits set.
bool test_alarm_mixed_kinds(Bench& bench) {
    const uint32_t threshold = 3;
    for (int order = 0; order < 2 && !bench.failed(); ++order) {
        const uint64_t stamp_zero = start(bench, bench.params.cnt_max(), threshold, 8, true);
        // The line that rises first waits longer: it is the one the lowered LIMIT catches.
        const int early = order == 0 ? 0 : 1;
        const int late = 1 - early;
        set_line(bench, early, true);
        const uint64_t early_rise = bench.cycle;
        bench.run(6);
        set_line(bench, late, true);
        const uint64_t late_rise = bench.cycle;
        bench.run(2);
        // LIMIT written in its access phase (cycle w); the fetch comes in w + 1, where the early
        // line's wait exceeds the new LIMIT and the late line's does not.
        const uint32_t new_limit = 6;
        bench.write(kOffLimit, new_limit);
        const uint64_t both = fetch(bench);
        const uint32_t early_wait = uint32_t(both - early_rise);
        const uint32_t late_latency = uint32_t(both - late_rise);
        if (early_wait <= new_limit || late_latency > new_limit || late_latency <= threshold) {
            return bench.fail("test set-up does not give the intended waits");
        }
        bench.tick();
        if (!bench.expect(kOffStatus, kStatusLatency | kStatusUnanswered | kStatusRecord |
                                          (0u << kStatusPendingLsb), "STATUS, both alarm kinds")) {
            return false;
        }
        const uint32_t kind = early == 0 ? 1u : 0u;
        const uint32_t value = early == 0 ? early_wait : late_latency;
        if (!bench.expect(kOffFirstInfo, 0u | (kind << kFirstKindBit), "FIRST_INFO: line 0 with its kind")) return false;
        if (!bench.expect(kOffFirstLatency, value, "FIRST_LATENCY of line 0")) return false;
        if (!bench.expect(kOffFirstStamp, uint32_t(both - stamp_zero), "FIRST_STAMP")) return false;
        if (!bench.expect(kOffUnanswered, 1, "UNANSWERED")) return false;
        if (!bench.expect(kOffCount, 1, "COUNT")) return false;
        if (!bench.expect(off_line_count(late), 1, "LINE_COUNT of the answered line")) return false;
        if (!bench.expect(kOffLast, late_latency, "LAST")) return false;
        if (!bench.last_out.alarm_irq) return bench.fail("alarm_irq low after both alarm kinds");
    }
    return !bench.failed();
}

// APB sequences the register map allows: an access phase with no setup before it still
// writes, a setup phase held for two cycles answers in both following cycles, a setup that
// is abandoned still answers in the next cycle, and nothing answers in a cycle after none.
bool test_apb_sequences(Bench& bench) {
    start(bench, bench.params.cnt_max(), bench.params.cnt_max(), 8);
    // Access phase of a write with no setup phase before it.
    bench.in.psel = true;
    bench.in.penable = true;
    bench.in.pwrite = true;
    bench.in.paddr = kOffThreshold;
    bench.in.pwdata = 5;
    bench.tick();
    bench.in = KiInputs();
    core_busy(bench);
    bench.tick();
    if (bench.last_out.prdata != 0 || bench.last_out.pslverr) return bench.fail("answer after an access with no setup");
    if (!bench.expect(kOffThreshold, 5, "THRESHOLD written by an access phase with no setup")) return false;
    // A setup phase held for two cycles: each following cycle shows the register.
    bench.in.psel = true;
    bench.in.penable = false;
    bench.in.pwrite = false;
    bench.in.paddr = kOffId;
    bench.tick();
    bench.tick();
    if (bench.last_out.prdata != kIdValue) return bench.fail("ID not shown after the first of two setup cycles");
    bench.in.penable = true;
    bench.tick();
    if (bench.last_out.prdata != kIdValue) return bench.fail("ID not shown in the access phase");
    // A setup phase abandoned: the next cycle still answers, the one after is quiet.
    bench.in.penable = false;
    bench.in.paddr = 0x054;
    bench.tick();
    bench.in.psel = false;
    bench.tick();
    if (!bench.last_out.pslverr || bench.last_out.prdata != 0) return bench.fail("PSLVERR missing after an unmapped setup");
    bench.tick();
    if (bench.last_out.pslverr || bench.last_out.prdata != 0) return bench.fail("answer in a cycle after no setup");
    // A write's setup phase: PSLVERR on an unmapped offset, read data zero.
    bench.in.psel = true;
    bench.in.pwrite = true;
    bench.in.paddr = 0x0C0;
    bench.in.pwdata = 0xFFFFFFFFu;
    bench.tick();
    bench.in.penable = true;
    bench.tick();
    if (!bench.last_out.pslverr || bench.last_out.prdata != 0) return bench.fail("write to an unmapped offset");
    bench.in = KiInputs();
    core_busy(bench);
    bench.tick();
    if (bench.last_out.pslverr) return bench.fail("PSLVERR held after the access phase");
    return !bench.failed();
}

// Statistics read back in the cycle right after the events that change them, after a clear
// placed around a fetch, and while SUM, COUNT and the bins saturate. SUM and the bins are
// read as the specification defines them in every cycle, so a read whose setup phase falls
// in the cycle after a fetch must already include that fetch's latencies.
struct StatsTally {
    uint32_t cnt_max = 0;
    uint32_t sum_max = 0;
    uint32_t bin_width = 0;
    uint64_t sum = 0;
    uint64_t count = 0;
    uint64_t hist[kBins] = {};
    uint64_t line_count[kLines] = {};
    uint32_t min_latency = 0;
    uint32_t max_latency = 0;
    uint32_t last = 0;

    void clear() {
        sum = 0;
        count = 0;
        for (auto& bin : hist) bin = 0;
        for (auto& line : line_count) line = 0;
        min_latency = cnt_max;
        max_latency = 0;
        last = 0;
    }
    // Bin b is the number of edges k * W, k = 1..7, at or below the latency.
    int bin_of(uint32_t latency) const {
        int bin = 0;
        for (int edge = 1; edge < kBins; ++edge) bin += uint64_t(latency) >= uint64_t(edge) * bin_width;
        return bin;
    }
    void answer(int line, uint32_t latency) {
        sum += latency;
        ++count;
        ++hist[bin_of(latency)];
        ++line_count[line];
        min_latency = std::min(min_latency, latency);
        max_latency = std::max(max_latency, latency);
        last = latency;
    }
    uint32_t sat(uint64_t value) const { return static_cast<uint32_t>(std::min<uint64_t>(value, cnt_max)); }
    uint32_t value(uint32_t offset) const {
        if (offset == kOffSum) return static_cast<uint32_t>(std::min<uint64_t>(sum, sum_max));
        if (offset == kOffCount) return sat(count);
        if (offset == kOffMin) return min_latency;
        if (offset == kOffMax) return max_latency;
        if (offset == kOffLast) return last;
        if (offset >= kOffHistBase && offset < kOffLineBase) return sat(hist[(offset - kOffHistBase) / 4]);
        return sat(line_count[(offset - kOffLineBase) / 8]);
    }
};

bool test_stats_read_timing(Bench& bench) {
    const KiParams& params = bench.params;
    const uint32_t cnt_max = params.cnt_max();
    const uint32_t width = 2;
    start(bench, cnt_max, cnt_max, width);
    StatsTally tally;
    tally.cnt_max = cnt_max;
    tally.sum_max = params.sum_max();
    tally.bin_width = width;
    tally.clear();
    std::mt19937_64 rng(23);
    const uint32_t all_lines = (1u << params.irq_w) - 1;
    uint64_t checked_after_fetch = 0;
    uint64_t checked_after_clear = 0;
    uint64_t saturated_reads = 0;
    auto check = [&](uint32_t offset, const char* what) {
        const uint32_t want = tally.value(offset);
        if (!bench.expect(offset, want, what)) return false;
        if ((offset == kOffSum && want == tally.sum_max) ||
            (offset >= kOffHistBase && offset < kOffLineBase && want == cnt_max)) {
            ++saturated_reads;
        }
        return true;
    };
    // The lines of `lines` rise, one fetch answers them `latency` cycles later, and `offset`
    // is read with its setup phase in the cycle right after that fetch; then the lines fall.
    auto round_trip = [&](uint32_t lines, uint32_t latency, uint32_t offset, const char* what) {
        bench.in.irq = lines;
        bench.run(latency);
        fetch(bench);
        for (int line = 0; line < params.irq_w; ++line) {
            if (lines & (1u << line)) tally.answer(line, latency);
        }
        if (!check(offset, what)) return false;
        ++checked_after_fetch;
        bench.in.irq = 0;
        bench.tick();
        return !bench.failed();
    };
    // A clear placed around a fetch, then reads right after it.
    auto clear_around_fetch = [&](uint32_t lines, int placement, uint32_t offset) {
        bench.in.irq = lines;
        const uint64_t rise = bench.cycle;
        bench.run(3);
        if (placement == 0) fetch(bench);   // before the write: recorded, then cleared
        bench.in.psel = true;
        bench.in.penable = false;
        bench.in.pwrite = true;
        bench.in.paddr = kOffCmd;
        bench.in.pwdata = kCmdClearStats;
        if (placement == 1) {
            fetch(bench);   // the write's setup phase: recorded, cleared at the next edge
        } else {
            bench.tick();
        }
        bench.in.penable = true;
        if (placement == 2) {
            fetch(bench);   // the write's access phase: the clear wins, nothing recorded
        } else {
            bench.tick();
        }
        bench.in.psel = false;
        bench.in.penable = false;
        bench.in.pwrite = false;
        tally.clear();
        if (placement == 3) {
            // A fetch in the setup cycle of the first read after the clear: not visible in
            // that read, visible in the next.
            bench.in.psel = true;
            bench.in.penable = false;
            bench.in.paddr = kOffSum;
            const uint64_t answer = fetch(bench);
            bench.in.penable = true;
            bench.tick();
            bench.in.psel = false;
            bench.in.penable = false;
            if (bench.failed()) return false;
            if (bench.last_out.prdata != 0) return bench.fail("SUM read in the cycle of a fetch after a clear not zero");
            for (int line = 0; line < params.irq_w; ++line) {
                if (lines & (1u << line)) tally.answer(line, uint32_t(answer - rise));
            }
            if (!check(kOffSum, "SUM after a clear and a fetch")) return false;
            if (!check(kOffCount, "COUNT after a clear and a fetch")) return false;
        } else {
            if (!check(offset, "read in the cycle after a clear")) return false;
            if (!check(kOffSum, "SUM after a clear")) return false;
            if (!check(off_hist(tally.bin_of(3)), "HIST after a clear")) return false;
        }
        ++checked_after_clear;
        bench.in.irq = 0;
        bench.tick();
        return !bench.failed();
    };

    // Random lines and latencies, every register of the rotation read right after a fetch,
    // a clear in each of its placements every tenth round.
    std::vector<uint32_t> rotation = {kOffSum, kOffCount, kOffMin, kOffMax, kOffLast};
    for (int bin = 0; bin < kBins; ++bin) rotation.push_back(off_hist(bin));
    for (int line = 0; line < params.irq_w; ++line) rotation.push_back(off_line_count(line));
    const uint32_t longest = std::min<uint32_t>(cnt_max, 3 * width * kBins);
    for (uint32_t round = 0; round < 240 && !bench.failed(); ++round) {
        uint32_t lines = static_cast<uint32_t>(rng()) & all_lines;
        if (lines == 0) lines = 1;
        const uint32_t latency = 1 + static_cast<uint32_t>(rng() % longest);
        if (!round_trip(lines, latency, rotation[round % rotation.size()], "read in the cycle after a fetch")) {
            return false;
        }
        if (round % 10 == 9) {
            if (!clear_around_fetch(lines, static_cast<int>((round / 10) % 4), rotation[(round / 10) % rotation.size()])) {
                return false;
            }
        }
    }
    // Saturation (builds with short counters): every line answered at CNT_MAX in every round.
    // SUM is read after every fetch up to and past its saturation; then, after a clear, the
    // open bin and COUNT up to and past theirs.
    if (cnt_max <= 255) {
        bench.write(kOffCmd, kCmdClearStats);
        tally.clear();
        const uint32_t per_round = cnt_max * params.irq_w;
        const uint32_t sum_rounds = tally.sum_max / per_round + 4;
        for (uint32_t round = 0; round < sum_rounds && !bench.failed(); ++round) {
            if (!round_trip(all_lines, cnt_max, kOffSum, "SUM in the cycle after a fetch, saturating")) return false;
        }
        bench.write(kOffCmd, kCmdClearStats);
        tally.clear();
        const uint32_t bin_rounds = cnt_max / params.irq_w + 3;
        for (uint32_t round = 0; round < 2 * bin_rounds && !bench.failed(); ++round) {
            const uint32_t offset = round < bin_rounds ? off_hist(tally.bin_of(cnt_max)) : kOffCount;
            if (round == bin_rounds) {
                bench.write(kOffCmd, kCmdClearStats);
                tally.clear();
            }
            if (!round_trip(all_lines, cnt_max, offset, "HIST or COUNT in the cycle after a fetch, saturating")) {
                return false;
            }
        }
        if (saturated_reads == 0) return bench.fail("no read at saturation");
    }
    std::printf("FIGURE %-44s %12llu %-10s PASS\n", "reads in the cycle after a fetch",
                static_cast<unsigned long long>(checked_after_fetch), "count");
    std::printf("FIGURE %-44s %12llu %-10s PASS\n", "reads right after a clear",
                static_cast<unsigned long long>(checked_after_clear), "count");
    std::printf("FIGURE %-44s %12llu %-10s PASS\n", "SUM or HIST reads at saturation",
                static_cast<unsigned long long>(saturated_reads), "count");
    return !bench.failed();
}

// Random stimulus on every input, random register traffic and resets; the model decides.
bool test_random(Bench& bench, uint64_t seed, uint64_t cycles) {
    std::mt19937_64 rng(seed);
    auto pick = [&](uint32_t span) { return static_cast<uint32_t>(rng() % span); };
    const KiParams& params = bench.params;
    bench.in = KiInputs();
    bench.reset(1);
    uint32_t rise_rate[kLines];
    for (auto& rate : rise_rate) rate = 5 + pick(60);
    int apb_phase = 0;
    uint64_t events = 0;
    uint64_t answered = 0;
    uint64_t resets = 0;
    uint64_t new_reg_accesses = 0;
    while (bench.cycle < cycles && !bench.failed()) {
        bench.in.rst = pick(20000) == 0;
        resets += bench.in.rst;
        for (int line = 0; line < params.irq_w; ++line) {
            const uint32_t bit = 1u << line;
            if (bench.in.irq & bit) {
                if (pick(rise_rate[line]) == 0) bench.in.irq &= ~bit;
            } else if (pick(rise_rate[line] * 2) == 0) {
                bench.in.irq |= bit;
            }
        }
        bench.in.mon_req = pick(8) != 0;
        bench.in.mon_grant = pick(4) != 0;
        const uint32_t kind = pick(16);
        bench.in.mon_addr = kind < 2 ? params.vector_addr : kind < 3 ? params.vector_addr ^ (1u << pick(params.addr_w))
                                                                      : pick(1u << std::min(params.addr_w, 12));
        bench.in.mon_we = pick(4) == 0 ? pick(16) : 0;
        if (apb_phase == 1) {
            bench.in.penable = true;
            apb_phase = 2;
        } else if (pick(3) == 0) {
            bench.in.psel = true;
            bench.in.penable = false;
            bench.in.pwrite = pick(3) == 0;
            const uint32_t which = pick(12);
            uint32_t offset = which < 7    ? 4 * pick(0x30)
                              : which < 9  ? 4 * pick(0x14)
                              : which < 11 ? kOffLineEn + 4 * pick(0x10)
                                           : 4 * pick(0x400);
            uint32_t data = static_cast<uint32_t>(rng());
            if (bench.in.pwrite) {
                // Writes aimed at the control registers with values that make the limits bite;
                // LINE_EN mostly keeps lines enabled so that measurements still happen.
                const uint32_t target = pick(12);
                if (target < 2) offset = kOffLimit, data = pick(48);
                else if (target < 4) offset = kOffThreshold, data = pick(40);
                else if (target < 5) offset = kOffBinWidth, data = pick(12);
                else if (target < 6) offset = kOffStatus, data = pick(8);
                else if (target < 7) offset = kOffCtrl, data = pick(2);
                else if (target < 8) offset = kOffLineEn, data = pick(3) == 0 ? static_cast<uint32_t>(rng()) : 0xFFu ^ (pick(2) << pick(8));
                else if (target < 9) offset = kOffLineAlarm, data = static_cast<uint32_t>(rng());
                else if (target < 11) offset = off_line_threshold(static_cast<int>(pick(8))), data = pick(40);
                else if (pick(8) == 0) offset = kOffCmd, data = pick(2);
            }
            bench.in.paddr = offset | pick(4);
            bench.in.pwdata = data;
            apb_phase = 1;
            if (offset >= kOffLineEn && offset < kOffLineThresholdEnd) ++new_reg_accesses;
        } else {
            bench.in.psel = false;
            bench.in.penable = false;
        }
        bench.tick();
        if (apb_phase == 2) {
            bench.in.psel = false;
            bench.in.penable = false;
            apb_phase = 0;
        }
        for (const auto& event : bench.model.events()) {
            ++events;
            answered += event.kind == EventKind::kAnswered;
        }
    }
    std::printf("FIGURE %-44s %12llu %-10s PASS\n", "random: cycles compared with the model",
                static_cast<unsigned long long>(bench.compared), "cycles");
    std::printf("FIGURE %-44s %12llu %-10s %s\n", "random: measurement events", static_cast<unsigned long long>(events),
                "count", events > 1000 ? "PASS" : "FAIL");
    std::printf("FIGURE %-44s %12llu %-10s PASS\n", "random: resets in operation",
                static_cast<unsigned long long>(resets), "count");
    std::printf("FIGURE %-44s %12llu %-10s %s\n", "random: LINE_EN/LINE_ALARM/LINE_THRESHOLD accesses",
                static_cast<unsigned long long>(new_reg_accesses), "count", new_reg_accesses > 1000 ? "PASS" : "FAIL");
    if (events <= 1000 || answered == 0) return bench.fail("random stimulus produced too few events");
    if (new_reg_accesses <= 1000) return bench.fail("random traffic reached the per-line registers too rarely");
    return !bench.failed();
}

// Release 1.0: a write whose access phase falls in the cycle of a vector fetch.
uint64_t write_with_fetch(Bench& bench, uint32_t offset, uint32_t data) {
    bench.in.psel = true;
    bench.in.penable = false;
    bench.in.pwrite = true;
    bench.in.paddr = offset;
    bench.in.pwdata = data;
    bench.tick();
    bench.in.penable = true;
    const uint64_t cycle = fetch(bench);
    bench.in.psel = false;
    bench.in.penable = false;
    bench.in.pwrite = false;
    return cycle;
}

// Reads every statistic and status register that a dropped measurement must leave alone.
struct Snapshot {
    uint32_t values[8];
};
const uint32_t kQuietRegs[8] = {kOffCount, kOffWithdrawn, kOffUnanswered, kOffServiceLast,
                                kOffServiceMax, kOffSum, kOffLineAlarm, kOffFirstInfo};
Snapshot snapshot(Bench& bench) {
    Snapshot shot;
    for (int index = 0; index < 8; ++index) shot.values[index] = bench.read(kQuietRegs[index]);
    return shot;
}
bool same_as(Bench& bench, const Snapshot& shot, const char* what) {
    for (int index = 0; index < 8; ++index) {
        if (!bench.expect(kQuietRegs[index], shot.values[index], what)) return false;
    }
    return true;
}

// A disabled line rises, waits, is fetched, overstays the limit and falls with no event; a line
// enabled while high is measured from its next rise; the access-phase cycle of a LINE_EN write
// still has the old value.
bool test_line_enable(Bench& bench) {
    const uint32_t limit = 12;
    const uint32_t mask = bench.params.line_mask();
    start(bench, limit, 2, 8, true);
    bench.write(kOffLineEn, 0);
    if (!bench.expect(kOffLineEn, 0, "LINE_EN all clear")) return false;
    // Disabled: rise, wait, fetch, service and fall; then a rise held past the limit.
    set_line(bench, 0, true);
    bench.run(3);
    if (!bench.expect(kOffStatus, 0, "STATUS of a disabled high line (not pending)")) return false;
    fetch(bench);
    bench.run(3);
    set_line(bench, 0, false);
    bench.tick();
    set_line(bench, 0, true);
    bench.run(limit + 6);
    set_line(bench, 0, false);
    bench.tick();
    set_line(bench, 0, true);
    bench.tick();
    set_line(bench, 0, false);
    bench.tick();
    if (bench.last_out.alarm_irq) return bench.fail("alarm_irq from a disabled line");
    if (!bench.expect(kOffCount, 0, "COUNT of a disabled line")) return false;
    if (!bench.expect(kOffWithdrawn, 0, "WITHDRAWN of a disabled line")) return false;
    if (!bench.expect(kOffUnanswered, 0, "UNANSWERED of a disabled line")) return false;
    if (!bench.expect(kOffServiceMax, 0, "SERVICE_MAX of a disabled line")) return false;
    if (!bench.expect(kOffStatus, 0, "STATUS of a disabled line")) return false;
    if (!bench.expect(kOffLineAlarm, 0, "LINE_ALARM of a disabled line")) return false;
    for (int bin = 0; bin < kBins; ++bin) {
        if (!bench.expect(off_hist(bin), 0, "HIST of a disabled line")) return false;
    }
    // Enabled while high: no rise, so no measurement until the next one.
    set_line(bench, 0, true);
    bench.run(2);
    bench.write(kOffLineEn, 1);
    bench.run(3);
    if (!bench.expect(kOffStatus, 0, "STATUS after an enable while high (not pending)")) return false;
    fetch(bench);
    bench.run(limit + 3);
    set_line(bench, 0, false);
    bench.tick();
    if (!bench.expect(kOffCount, 0, "COUNT after an enable while high")) return false;
    if (!bench.expect(kOffUnanswered, 0, "UNANSWERED after an enable while high")) return false;
    if (!bench.expect(kOffWithdrawn, 0, "WITHDRAWN after an enable while high")) return false;
    if (!bench.expect(kOffServiceMax, 0, "SERVICE_MAX after an enable while high")) return false;
    set_line(bench, 0, true);
    uint64_t rise = bench.cycle;
    bench.run(4);
    uint64_t answer = fetch(bench);
    bench.run(2);
    set_line(bench, 0, false);
    bench.tick();
    if (!bench.expect(kOffCount, 1, "COUNT, next rise after an enable while high")) return false;
    if (!bench.expect(kOffLast, uint32_t(answer - rise), "LAST, next rise after an enable while high")) return false;
    if (!bench.expect(kOffServiceLast, 3, "SERVICE_LAST, next rise after an enable while high")) return false;
    // Enabled while low: measured from the rise.
    bench.write(kOffLineEn, 0);
    bench.write(kOffLineEn, 1);
    set_line(bench, 0, true);
    rise = bench.cycle;
    bench.run(3);
    answer = fetch(bench);
    if (!bench.expect(kOffCount, 2, "COUNT after an enable while low")) return false;
    if (!bench.expect(kOffLast, uint32_t(answer - rise), "LAST after an enable while low")) return false;
    set_line(bench, 0, false);
    bench.tick();
    const uint32_t service_last = bench.read(kOffServiceLast);
    // A fetch in the access phase of a write disabling the line still answers it.
    set_line(bench, 0, true);
    rise = bench.cycle;
    bench.run(2);
    answer = write_with_fetch(bench, kOffLineEn, 0);
    if (!bench.expect(kOffCount, 3, "COUNT, fetch in the access phase of a disable")) return false;
    if (!bench.expect(kOffLast, uint32_t(answer - rise), "LAST, fetch in the access phase of a disable")) return false;
    bench.run(2);
    set_line(bench, 0, false);
    bench.tick();
    if (!bench.expect(kOffServiceLast, service_last, "SERVICE_LAST after a disable in SERVE")) return false;
    // A rise in the access phase of a write enabling the line is not seen (the latency alarms
    // of the measurements above cleared first, so STATUS shows the pending bit alone).
    bench.write(kOffStatus, 7);
    bench.in.psel = true;
    bench.in.penable = false;
    bench.in.pwrite = true;
    bench.in.paddr = kOffLineEn;
    bench.in.pwdata = 1;
    bench.tick();
    bench.in.penable = true;
    set_line(bench, 0, true);
    bench.tick();
    bench.in.psel = false;
    bench.in.penable = false;
    bench.in.pwrite = false;
    bench.run(3);
    if (!bench.expect(kOffStatus, 0, "STATUS, rise in the access phase of an enable")) return false;
    fetch(bench);
    bench.tick();
    if (!bench.expect(kOffCount, 3, "COUNT, rise in the access phase of an enable")) return false;
    set_line(bench, 0, false);
    bench.tick();
    // Bits of lines IRQ_W .. 7 read zero.
    bench.write(kOffLineEn, 0xFFFFFFFFu);
    if (!bench.expect(kOffLineEn, mask, "LINE_EN after an all-ones write")) return false;
    bench.write(kOffLineEn, 0xFFFFFF00u);
    if (!bench.expect(kOffLineEn, 0, "LINE_EN after a write of the upper bits")) return false;
    bench.write(kOffLineEn, mask);
    return !bench.failed();
}

// A line disabled in WAIT, SERVE and OVERDUE, and in the cycle it would become unanswered.
bool test_line_disable_mid(Bench& bench) {
    const uint32_t limit = 10;
    const uint32_t threshold = 2;
    const uint32_t mask = bench.params.line_mask();
    const int other = bench.params.irq_w >= 2 ? 1 : -1;
    start(bench, limit, threshold, 8, true);
    // Disabled in WAIT: pending in the first cycle the bit is 0, not from the next.
    set_line(bench, 0, true);
    bench.run(3);
    bench.write(kOffLineEn, mask & ~1u);
    if (!bench.expect(kOffStatus, 1u << kStatusPendingLsb, "STATUS in the first disabled cycle (pending)")) return false;
    if (!bench.expect(kOffStatus, 0, "STATUS after a disable in WAIT")) return false;
    Snapshot shot = snapshot(bench);
    uint32_t other_count = 0;
    if (other > 0) set_line(bench, other, true);
    const uint64_t other_rise = bench.cycle;
    bench.run(2);
    const uint64_t other_answer = fetch(bench);
    bench.run(limit + 2);
    set_line(bench, 0, false);
    bench.tick();
    if (other > 0) {
        // The other line is measured meanwhile, as usual.
        other_count = 1;
        if (!bench.expect(off_line_count(other), 1, "LINE_COUNT of the enabled line")) return false;
        if (!bench.expect(off_line_max(other), uint32_t(other_answer - other_rise), "LINE_MAX of the enabled line"))
            return false;
        set_line(bench, other, false);
        const uint64_t other_fall = bench.cycle;
        bench.tick();
        shot.values[0] += 1;   // COUNT
        shot.values[3] = std::min<uint32_t>(uint32_t(other_fall - other_answer), bench.params.cnt_max());   // SERVICE_LAST
        shot.values[4] = std::max(shot.values[4], shot.values[3]);
        shot.values[5] += uint32_t(other_answer - other_rise);   // SUM
    }
    if (bench.last_out.alarm_irq) return bench.fail("alarm_irq from a line disabled in WAIT");
    if (!same_as(bench, shot, "statistics after a disable in WAIT")) return false;
    if (!bench.expect(off_line_count(0), 0, "LINE_COUNT[0] after a disable in WAIT")) return false;
    if (!bench.expect(kOffStatus, 0, "STATUS after a disable in WAIT")) return false;
    // Re-enabled: measured again.
    bench.write(kOffLineEn, mask);
    set_line(bench, 0, true);
    uint64_t rise = bench.cycle;
    bench.run(threshold);
    uint64_t answer = fetch(bench);
    bench.run(4);
    if (!bench.expect(kOffCount, 1 + other_count, "COUNT after re-enable")) return false;
    if (!bench.expect(off_line_max(0), uint32_t(answer - rise), "LINE_MAX[0] after re-enable")) return false;
    // Disabled in SERVE: the service time is dropped.
    shot = snapshot(bench);
    bench.write(kOffLineEn, mask & ~1u);
    bench.run(3);
    set_line(bench, 0, false);
    bench.tick();
    // Enabled again while low, rise and fall nothing from the old measurement.
    if (!same_as(bench, shot, "statistics after a disable in SERVE")) return false;
    bench.write(kOffLineEn, mask);
    // Disabled in OVERDUE: the fall counts nothing, as it would not anyway; no further event.
    set_line(bench, 0, true);
    bench.run(limit + 2);
    if (!bench.expect(kOffUnanswered, 1, "UNANSWERED before a disable in OVERDUE")) return false;
    bench.write(kOffStatus, 7);
    bench.write(kOffLineAlarm, 0xFFFF);
    shot = snapshot(bench);
    bench.write(kOffLineEn, mask & ~1u);
    fetch(bench);
    bench.run(2);
    bench.write(kOffLineEn, mask);   // enabled while high: not measured
    bench.run(limit + 2);
    fetch(bench);
    set_line(bench, 0, false);
    bench.run(2);
    if (!same_as(bench, shot, "statistics after a disable in OVERDUE")) return false;
    if (!bench.expect(kOffStatus, 0, "STATUS after a disable in OVERDUE")) return false;
    // Disabled in the cycle the line would become unanswered (r + LIMIT): nothing raised.
    bench.write(kOffStatus, 7);
    bench.run(2);
    if (bench.last_out.alarm_irq) return bench.fail("alarm_irq still high after STATUS clear");
    shot = snapshot(bench);
    set_line(bench, 0, true);
    rise = bench.cycle;
    bench.run(limit - 2);   // cycles r .. r + LIMIT - 3
    bench.write(kOffLineEn, mask & ~1u);   // access phase r + LIMIT - 1: bit 0 from r + LIMIT
    if (bench.cycle != rise + limit) return bench.fail("test set-up: disable not at the limit cycle");
    bench.run(4);
    if (bench.last_out.alarm_irq) return bench.fail("alarm_irq from a line disabled at its limit");
    if (!same_as(bench, shot, "statistics after a disable at the limit")) return false;
    if (!bench.expect(kOffStatus, 0, "STATUS after a disable at the limit")) return false;
    set_line(bench, 0, false);
    bench.write(kOffLineEn, mask);
    // Control: the same timing without the disable is unanswered.
    set_line(bench, 0, true);
    bench.run(limit + 2);
    if (!bench.expect(kOffUnanswered, 2, "UNANSWERED without a disable")) return false;
    if (!bench.expect(kOffLineAlarm, 1u << kLineAlarmUnansweredLsb, "LINE_ALARM without a disable")) return false;
    set_line(bench, 0, false);
    bench.tick();
    return !bench.failed();
}

// Per-line thresholds: each line's alarm exactly above its own LINE_THRESHOLD; THRESHOLD writes
// copied to every line; LINE_ALARM per line and kind, write-one-to-clear, set wins.
bool test_line_threshold(Bench& bench) {
    const KiParams& params = bench.params;
    const uint32_t cnt_max = params.cnt_max();
    const uint32_t mask = params.line_mask();
    const uint64_t stamp_zero = start(bench, cnt_max, cnt_max, 8, true);
    for (int line = 0; line < kLines; ++line) bench.write(off_line_threshold(line), 3 + line);
    for (int line = 0; line < kLines; ++line) {
        if (!bench.expect(off_line_threshold(line), line < params.irq_w ? 3u + line : 0u, "LINE_THRESHOLD")) return false;
    }
    if (!bench.expect(kOffThreshold, cnt_max, "THRESHOLD keeps its own value")) return false;
    uint32_t line_alarm = 0;
    uint64_t first_alarm = 0;
    for (int line = 0; line < params.irq_w; ++line) {
        const uint32_t threshold = 3 + line;
        interrupt(bench, line, threshold, 2);
        bench.tick();
        if (!bench.expect(kOffLineAlarm, line_alarm, "LINE_ALARM after a latency at the threshold")) return false;
        if (line == 0 && !bench.expect(kOffStatus, 0, "STATUS after a latency at the threshold")) return false;
        set_line(bench, line, true);
        bench.run(threshold + 1);
        const uint64_t alarm_cycle = fetch(bench);
        if (line == 0) first_alarm = alarm_cycle;
        set_line(bench, line, false);
        bench.tick();
        line_alarm |= 1u << line;
        if (!bench.expect(kOffLineAlarm, line_alarm, "LINE_ALARM after a latency above the threshold")) return false;
        if (!bench.expect(kOffStatus, kStatusLatency | kStatusRecord, "STATUS after a latency above")) return false;
    }
    if (!bench.expect(kOffFirstInfo, 0, "FIRST_INFO: line 0, latency kind")) return false;
    if (!bench.expect(kOffFirstLatency, 4, "FIRST_LATENCY of line 0")) return false;
    if (!bench.expect(kOffFirstStamp, uint32_t(first_alarm - stamp_zero), "FIRST_STAMP of line 0")) return false;
    if (!bench.last_out.alarm_irq) return bench.fail("alarm_irq low after latency alarms");
    // Each LINE_ALARM bit clears on its own; STATUS is not touched, and the reverse.
    bench.write(kOffLineAlarm, 1);
    line_alarm &= ~1u;
    if (!bench.expect(kOffLineAlarm, line_alarm, "LINE_ALARM after clearing bit 0")) return false;
    if (!bench.expect(kOffStatus, kStatusLatency | kStatusRecord, "STATUS after a LINE_ALARM clear")) return false;
    bench.write(kOffStatus, 7);
    if (!bench.expect(kOffStatus, 0, "STATUS cleared")) return false;
    if (!bench.expect(kOffLineAlarm, line_alarm, "LINE_ALARM after a STATUS clear")) return false;
    bench.write(kOffLineAlarm, 0xFFFFFFFFu);
    if (!bench.expect(kOffLineAlarm, 0, "LINE_ALARM all cleared")) return false;
    // Unanswered kind at bit 8 + i, the record with its line and kind.
    const int high_line = params.irq_w - 1;
    bench.write(kOffLimit, 5);
    set_line(bench, high_line, true);
    bench.run(7);
    set_line(bench, high_line, false);
    bench.tick();
    if (!bench.expect(kOffLineAlarm, 1u << (kLineAlarmUnansweredLsb + high_line), "LINE_ALARM unanswered bit"))
        return false;
    if (!bench.expect(kOffStatus, kStatusUnanswered | kStatusRecord, "STATUS unanswered")) return false;
    if (!bench.expect(kOffFirstInfo, uint32_t(high_line) | (1u << kFirstKindBit), "FIRST_INFO: line and kind"))
        return false;
    if (!bench.expect(kOffFirstLatency, 5, "FIRST_LATENCY: the wait at the limit")) return false;
    bench.write(kOffLineAlarm, 0xFFFF);
    bench.write(kOffStatus, 7);
    bench.write(kOffLimit, cnt_max);
    // A THRESHOLD write sets every line's; a later LINE_THRESHOLD write one line's.
    bench.write(kOffThreshold, 4);
    for (int line = 0; line < kLines; ++line) {
        if (!bench.expect(off_line_threshold(line), line < params.irq_w ? 4u : 0u, "LINE_THRESHOLD after THRESHOLD"))
            return false;
    }
    bench.write(off_line_threshold(0), 7);
    if (!bench.expect(kOffThreshold, 4, "THRESHOLD after a LINE_THRESHOLD write")) return false;
    interrupt(bench, 0, 6, 1);
    bench.tick();
    if (!bench.expect(kOffLineAlarm, 0, "LINE_ALARM, line 0 below its own threshold")) return false;
    if (params.irq_w >= 2) {
        interrupt(bench, 1, 6, 1);
        bench.tick();
        if (!bench.expect(kOffLineAlarm, 2, "LINE_ALARM, line 1 above the copied threshold")) return false;
        bench.write(kOffLineAlarm, 2);
    }
    // Set wins: a LINE_ALARM bit written one in the cycle its event recurs stays set.
    set_line(bench, 0, true);
    bench.run(7);
    write_with_fetch(bench, kOffLineAlarm, 0xFFFF);
    bench.tick();
    if (!bench.expect(kOffLineAlarm, 1, "LINE_ALARM, clear in the cycle of the event")) return false;
    set_line(bench, 0, false);
    bench.tick();
    // The compare uses LINE_THRESHOLD as registered in the fetch cycle: a write of it in that
    // access phase does not apply to that fetch.
    bench.write(kOffLineAlarm, 0xFFFF);
    set_line(bench, 0, true);
    bench.run(5);
    write_with_fetch(bench, off_line_threshold(0), 1);
    bench.tick();
    if (!bench.expect(kOffLineAlarm, 0, "LINE_ALARM, threshold lowered in the fetch cycle")) return false;
    set_line(bench, 0, false);
    bench.tick();
    return !bench.failed();
}

struct TestCase {
    const char* name;
    std::function<bool(Bench&)> run;
    bool applies;
};

std::vector<TestCase> test_cases() {
    const KiParams params = build_params();
#ifdef KI_SYSTEM_RUNS
    const bool plasma_vector = params.vector_addr == 15 && params.cnt_w >= 12;
#else
    const bool plasma_vector = false;   // the system runs need the test probe
#endif
    const bool small = params.cnt_w <= 6;
    return {
        {"irq_reset_values", test_reset_values, true},
        {"irq_apb_map", test_apb_map, true},
        {"irq_same_cycle_fetch", test_same_cycle_fetch, true},
        {"irq_two_lines_together", test_two_lines_together, params.irq_w >= 2},
        {"irq_withdrawn", test_withdrawn, true},
        {"irq_unanswered", test_unanswered, true},
        {"irq_vector_load", test_vector_load, true},
        {"irq_clear_stats", test_clear_stats, !small},
        {"irq_alarm_threshold", test_alarm_threshold, !small},
        {"irq_histogram", test_histogram, !small},
        {"irq_saturation", test_saturation, small},
        {"irq_reset_in_operation", test_reset_in_operation, true},
        {"irq_stats_read_timing", test_stats_read_timing, true},
        {"irq_alarm_mixed_kinds", test_alarm_mixed_kinds, params.irq_w >= 2},
        {"irq_apb_sequences", test_apb_sequences, true},
        {"irq_line_enable", test_line_enable, true},
        {"irq_line_disable_mid", test_line_disable_mid, true},
        {"irq_line_threshold", test_line_threshold, true},
        {"irq_random_1", [](Bench& bench) { return test_random(bench, 1, 300000); }, true},
        {"irq_random_2", [](Bench& bench) { return test_random(bench, 2, 300000); }, true},
        {"irq_gcd_zero_wait",
         [](Bench& bench) {
             SystemConfig config;
             config.seed = 3;
             config.threshold = 4;   // zero-wait latencies are short: some above, some below
             config.line_thresholds = true;
             config.toggle_line = true;
             return run_system(bench, config);
         },
         plasma_vector},
        {"irq_gcd_random_wait",
         [](Bench& bench) {
             SystemConfig config;
             config.seed = 4;
             config.wait_hi = 3;
             config.line_thresholds = true;
             config.toggle_line = true;
             return run_system(bench, config);
         },
         plasma_vector},
        {"irq_gcd_masked",
         [](Bench& bench) {
             SystemConfig config;
             config.seed = 5;
             config.wait_hi = 2;
             config.masked = true;
             config.limit = 60;
             config.min_answered = 0;
             config.min_unanswered = 1000;
             return run_system(bench, config);
         },
         plasma_vector},
        {"irq_vector_load_core",
         [](Bench& bench) {
             SystemConfig config;
             config.seed = 6;
             config.wait_hi = 2;
             config.program = "irq_vector_load.lst";
             config.limit = 400;
             config.min_answered = 2000;
             return run_system(bench, config);
         },
         plasma_vector},
    };
}

}  // namespace

int main(int argc, char** argv) {
    const auto cases = test_cases();
    if (argc >= 2 && std::strcmp(argv[1], "--list") == 0) {
        for (const auto& test : cases) {
            if (test.applies) std::printf("%s\n", test.name);
        }
        return 0;
    }
    if (argc < 2) {
        std::fprintf(stderr, "FAIL no test named\n");
        return 2;
    }
    for (const auto& test : cases) {
        if (!test.applies || std::strcmp(argv[1], test.name) != 0) continue;
        Bench bench(argc, argv);
        const bool passed = test.run(bench) && !bench.failed();
        if (!passed) {
            std::printf("FAIL %s: %s\n", test.name, bench.failed() ? bench.error().c_str() : "test returned false");
            return 1;
        }
        std::printf("PASS %s (%llu cycles compared with the model)\n", test.name,
                    static_cast<unsigned long long>(bench.compared));
        return 0;
    }
    std::printf("FAIL unknown test %s\n", argv[1]);
    return 2;
}
