// JTAG host driver: scan sequences along the standard's state paths.
#include "host.h"

namespace jtag {

void Host::push(bool tms, bool tdi, int scan, int bit) {
    TckCycle cycle;
    cycle.tms = tms;
    cycle.tdi = tdi;
    cycle.scan = scan;
    cycle.bit = bit;
    queue.push_back(cycle);
    state = tap_next(state, tms);
}

void Host::reset_tap(int edges) {
    for (int i = 0; i < edges; ++i) push(true);
    state = kTestLogicReset;
}

void Host::idle(int cycles) {
    for (int i = 0; i < cycles; ++i) push(false);
}

void Host::to_select_dr() {
    if (state == kTestLogicReset) push(false);
    if (state != kRunTestIdle && state != kUpdateDr && state != kUpdateIr) {
        error = std::string("host: scan started in ") + tap_name(state);
    }
    push(true);
}

int Host::ir_scan(uint32_t code) {
    const int scan = int(results_.size());
    results_.emplace_back(kIrW, false);
    to_select_dr();
    push(true);    // Select-IR-Scan
    push(false);   // Capture-IR
    push(false);   // Shift-IR
    for (int bit = 0; bit < kIrW; ++bit) push(bit == kIrW - 1, (code >> bit) & 1, scan, bit);
    push(true);    // Update-IR
    return scan;
}

int Host::dr_scan(u128 bits, int len, int pause_at) {
    const int scan = int(results_.size());
    results_.emplace_back(len, false);
    to_select_dr();
    push(false);   // Capture-DR
    push(false);   // Shift-DR
    for (int bit = 0; bit < len; ++bit) {
        const bool tdi = (bits >> bit) & 1;
        if (bit == pause_at && bit != len - 1) {
            push(true, tdi, scan, bit);   // shifts, then Exit1-DR
            push(false);                   // Pause-DR
            push(false);
            push(true);                    // Exit2-DR
            push(false);                   // Shift-DR
            continue;
        }
        push(bit == len - 1, tdi, scan, bit);
    }
    push(true);    // Update-DR
    return scan;
}

u128 Host::result(int scan) const {
    u128 value = 0;
    const auto& bits = results_[scan];
    for (size_t bit = 0; bit < bits.size() && bit < 128; ++bit) {
        if (bits[bit]) value |= u128(1) << bit;
    }
    return value;
}

}  // namespace jtag
