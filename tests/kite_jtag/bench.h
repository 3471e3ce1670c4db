// Two-clock bench of kite_jtag: clk and tck edges in time order, the host driver on
// TMS/TDI, the reference model beside the design, TDO compared on every tck edge and
// the master port on every clk edge.
#pragma once
#include <cstdint>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "host.h"
#include "jtag_model.h"

namespace jtag {

// From the run's plusargs: +verilator+rand+reset+M and +verilator+seed+N.
struct RunOptions {
    int rand_reset = 2;
    uint64_t seed = 0;
};
extern RunOptions g_run_options;

// The crossing's nets inside the design, where a build exposes them: the request
// level, the ack and lost lines with both flops of their synchronizers, and the clk
// side's response registers.
struct CrossingProbe {
    bool valid = false;
    bool req_level = false;
    bool ack = false;
    bool ack_meta = false;
    bool ack_sync = false;
    bool lost = false;
    bool lost_meta = false;
    bool lost_sync = false;
    uint32_t resp_rdata = 0;
    uint32_t resp_code = 0;
};

struct PortIn {
    bool grant = false;
    bool rvalid = false;
    uint32_t rdata = 0;
    uint32_t rresp = 0;
};

// The design (or a stand-in) with its environment on the clk side.
class Dut {
public:
    virtual ~Dut() = default;
    virtual void set_jtag(bool tck, bool tms, bool tdi, bool trst_n) = 0;
    virtual void set_rst(bool rst) = 0;
    // The sys_status levels at the block's port: set by the bench (block builds), or
    // wired inside the build from the system's own flops (then set does nothing).
    virtual void set_sys_status(uint32_t levels) = 0;
    virtual uint32_t sys_status() = 0;
    // One rising clk edge: the environment sees the cycle's outputs, then both advance.
    virtual void clk_rise() = 0;
    virtual void clk_fall() = 0;
    virtual bool tdo() = 0;
    virtual bool tdo_oe() = 0;
    virtual MasterOut master() = 0;
    virtual PortIn port_in() = 0;
    // Bound checkers on or off (off from construction until both sides were reset).
    virtual void assertions(bool on) = 0;
    virtual CrossingProbe probe() { return CrossingProbe(); }
};

// Times in picoseconds. clk rises at multiples of clk_period; tck rises at
// tck_phase + k * tck_period while the host has cycles queued, high for tck_high.
struct Clocking {
    int64_t clk_period = 20000;
    int64_t tck_period = 80000;
    int64_t tck_high = 40000;
    int64_t tck_phase = 3000;
    std::string name() const;
};
Clocking clocking_ratio(double ratio, int64_t phase);

class Bench {
public:
    Bench(const std::string& name, const Clocking& clocking, Dut* dut, const Params& params = Params());

    Model model;
    Host host;
    Clocking clocking;
    bool compare_tck = true;
    bool compare_clk = true;
    // The response hold rule on every clk edge: the response registers change only at
    // an edge that raises ack, never while the tck side holds req_level and sees ack
    // high (it takes them at its next falling edge); ack and lost are never high
    // together, and the crossing's lines and synchronizer flops equal the model's.
    // Needs a build with the crossing probe.
    bool check_response_hold = false;
    bool rst = false;
    uint64_t clk_cycles = 0;
    uint64_t tck_cycles = 0;
    int64_t now = 0;
    // Called after every clk edge (tests inject resets from here).
    std::function<void()> on_clk;
    // Called after every falling tck edge.
    std::function<void()> on_tck_fall;
    // Random sys_status changes, from the clk domain (after a rising clk edge): one bit
    // flips with probability 1/status_period at each edge; 0 leaves the levels alone.
    int status_period = 0;
    uint64_t status_seed = 1;
    // Every change of the levels: the rising tck edges counted when it happened, and
    // the new levels.
    struct StatusChange {
        uint64_t tck_edges;
        uint32_t levels;
    };
    std::vector<StatusChange> status_changes;
    void set_sys_status(uint32_t levels);

    // Reset of both sides: TRST* low and rst high for some clk cycles, then released
    // (rst stays high with keep_rst: a system that holds the clk side in reset while
    // the host sets the core-reset request).
    bool start();
    bool keep_rst = false;
    // Runs until the host's queue is empty and its last cycle has ended.
    bool run_host(uint64_t clk_limit = 50000000);
    bool run_clk(uint64_t cycles);
    void set_trst_n(bool value);
    bool trst_n() const { return trst_n_; }
    bool rst_applied() const { return rst_applied_; }

    bool fail(const std::string& why);
    bool failed() const { return !error_.empty(); }
    const std::string& error() const { return error_; }
    double seconds() const { return double(now) * 1e-12; }

private:
    bool step();
    void start_tck();
    void compare_tdo(const char* where);
    void compare_master();
    void check_hold_rule();

    std::string name_;
    Dut* dut_;
    std::string error_;
    bool trst_n_ = true;
    bool rst_applied_ = false;   // rst as set before the coming clk edge
    bool tck_ = false;
    bool tck_running_ = false;
    int64_t next_clk_ = 0;
    bool next_clk_rise_ = true;
    int64_t next_tck_ = 0;
    bool next_tck_rise_ = true;
    bool tms_ = true;
    bool tdi_ = false;
    CrossingProbe last_probe_;
    std::mt19937_64 status_rng_;
    bool status_rng_seeded_ = false;
    void drive_status();
    void follow_status();
};

int64_t avoid_clk_edges(int64_t time, int64_t clk_half);

}  // namespace jtag
