// kite_jtag joined to kite_guard in Verilator: the core port driven by the guard
// harness's core drivers (idle, or the GCD routine on the instruction-set model), the
// memory port by its byte-bank memory model; every memory-port transfer is logged.
#pragma once
#include <cstdint>
#include <memory>
#include <vector>

#include "bench.h"
#include "drivers.h"
#include "mem_model.h"
#include "tb_common.h"

namespace jtag {

struct MemTransfer {
    uint32_t addr = 0;
    uint32_t we = 0;
    uint32_t wdata = 0;
    uint64_t cycle = 0;
};

class GuardDut : public Dut {
public:
    explicit GuardDut(uint64_t seed);
    ~GuardDut() override;
    void set_jtag(bool tck, bool tms, bool tdi, bool trst_n) override;
    void set_rst(bool rst) override;
    // The wrapper wires sys_status from the guard and the core reset.
    void set_sys_status(uint32_t) override {}
    uint32_t sys_status() override;
    bool core_held() const;
    bool core_rst_req_port() const;
    // Cycles in which the core presented a request to the guard.
    uint64_t core_requests() const { return core_requests_; }
    void clk_rise() override;
    void clk_fall() override;
    bool tdo() override;
    bool tdo_oe() override;
    MasterOut master() override;
    PortIn port_in() override;
    void assertions(bool on) override;

    // The core: held (idle) until a test installs another driver.
    void set_core(tb::CoreDriver* core) { core_.reset(core); }
    tb::CoreDriver* core() { return core_.get(); }
    tb::MemModel& mem() { return mem_; }
    bool fault() const;
    uint64_t cycle() const { return cycle_; }
    uint64_t core_pause_cycles() const { return core_pauses_; }
    std::vector<MemTransfer> transfers;
    // Bring-up requests accepted by the guard (s_dbg_req and s_dbg_grant at an edge).
    std::vector<MemTransfer> accepts;

private:
    struct Impl;
    std::unique_ptr<Impl> impl_;
    tb::MemModel mem_;
    std::unique_ptr<tb::CoreDriver> core_;
    bool rst_ = false;
    uint64_t cycle_ = 0;
    uint64_t core_pauses_ = 0;
    uint64_t core_requests_ = 0;
};

}  // namespace jtag
