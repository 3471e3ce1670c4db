// System run of kite_irqmon: the MIPS-I model runs the GCD routine under random interrupts
// through a request/grant memory, the monitor watches its port, and an event log of the
// harness's own measures every latency and service time independently of the model.
#pragma once
#include <cstdint>
#include <string>

#include "ki_bench.h"

// The system runs compare the design's line events, which the bound test probe hands over.
// A gate-level build (KI_NO_PROBE) leaves the probe out: the line-monitor signals it binds to
// do not survive synthesis, so that build has no system runs.
#if defined(KI_MODEL_ONLY) || !defined(KI_NO_PROBE)
#define KI_SYSTEM_RUNS 1
#endif
#if !defined(KI_MODEL_ONLY) && !defined(KI_NO_PROBE)
#define KI_DESIGN_PROBE 1
#endif

namespace ki {

struct SystemConfig {
    uint64_t seed = 1;
    uint32_t wait_hi = 0;              // memory grant latency drawn from 0 .. wait_hi per access
    bool masked = false;               // the interrupt controller keeps every line masked
    // Program: the boot stub and handler (which start the GCD routine), or another listing
    // whose sources then clear themselves and which never takes an interrupt.
    std::string program = "irq_handler.lst";
    uint64_t min_answered = 10000;     // interrupts the run must measure
    uint64_t min_unanswered = 0;       // unanswered lines the run must see
    uint64_t max_cycles = 4000000;
    double rise_chance = 1.0 / 120;    // per cycle and low line
    double short_pulse_chance = 0.04;  // a rise that falls on its own after 1 .. 4 cycles
    uint32_t limit = 0;                // 0: CNT_MAX
    uint32_t threshold = 9;
    uint32_t bin_width = 3;
    // Release 1.0: LINE_THRESHOLD[i] = threshold + i (after the THRESHOLD write), and one line
    // (the highest) disabled and re-enabled through LINE_EN at random times.
    bool line_thresholds = false;
    bool toggle_line = false;
};

bool run_system(Bench& bench, const SystemConfig& config);

}  // namespace ki
