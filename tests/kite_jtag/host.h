// JTAG host driver: builds TMS/TDI sequences for IR and DR scans, tracks the TAP
// state it steers to, and keeps the TDO bits it samples on rising TCK edges.
#pragma once
#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "jtag_model.h"

namespace jtag {

struct TckCycle {
    bool tms = false;
    bool tdi = false;
    int scan = -1;   // scan whose bit is sampled at this cycle's rising edge
    int bit = 0;
};

class Host {
public:
    std::deque<TckCycle> queue;
    int state = kTestLogicReset;   // the state the host believes it steers to
    std::string error;

    void reset_tap(int edges = 5);
    void idle(int cycles);
    int ir_scan(uint32_t code);
    // A DR scan of len bits, LSB first; pause_at >= 0 visits Pause-DR after that bit.
    int dr_scan(u128 bits, int len, int pause_at = -1);
    // Steers from Update or Run-Test/Idle to Select-DR-Scan and back: the short
    // paths the tests use to cross states without a scan.
    void push(bool tms, bool tdi = false, int scan = -1, int bit = 0);

    u128 result(int scan) const;
    bool result_bit(int scan, int bit) const { return results_[scan][bit]; }
    void sample(int scan, int bit, bool value) { results_[scan][bit] = value; }
    bool empty() const { return queue.empty(); }

private:
    void to_select_dr();
    std::vector<std::vector<bool>> results_;
};

}  // namespace jtag
