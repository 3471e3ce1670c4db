// kite_jtag in Verilator with the bring-up port model on its master port.
#include <memory>

#include "Vkite_jtag.h"
#ifndef JTAG_HARNESS_NO_PROBE
#include "Vkite_jtag___024root.h"
#endif
#include "dut.h"
#include "verilated.h"

namespace jtag {

namespace {

class BlockDut : public Dut {
public:
    BlockDut(PortModel* port, const Params& params, uint64_t seed)
        : context_(new VerilatedContext()), port_(port), status_mask_((1u << params.sys_status_w) - 1u) {
        context_->randReset(g_run_options.rand_reset);
        context_->randSeed(int((seed * 1000003u + g_run_options.seed) & 0x7FFFFFFF));
        context_->assertOn(false);
        top_.reset(new Vkite_jtag(context_.get(), "top"));
        top_->clk = 0;
        top_->tck = 0;
        top_->rst = 0;
        top_->trst_n = 1;
        top_->sys_status = 0;
        drive_port();
        top_->eval();
    }
    ~BlockDut() override { top_->final(); }
    void set_jtag(bool tck, bool tms, bool tdi, bool trst_n) override {
        top_->tck = tck;
        top_->tms = tms;
        top_->tdi = tdi;
        top_->trst_n = trst_n;
        top_->eval();
    }
    void set_rst(bool rst) override {
        rst_ = rst;
        top_->rst = rst;
        top_->eval();
    }
    void set_sys_status(uint32_t levels) override {
        top_->sys_status = levels & status_mask_;
        top_->eval();
    }
    uint32_t sys_status() override { return top_->sys_status; }
    void clk_rise() override {
        const MasterOut out = master();
        port_->edge(out.req, out.addr, out.we, out.wdata, rst_);
        top_->clk = 1;
        top_->eval();
        drive_port();
        top_->eval();
        context_->timeInc(1);
    }
    void clk_fall() override {
        top_->clk = 0;
        top_->eval();
    }
    bool tdo() override { return top_->tdo; }
    bool tdo_oe() override { return top_->tdo_oe; }
    MasterOut master() override {
        MasterOut out;
        out.req = top_->m_dbg_req;
        out.addr = top_->m_dbg_addr;
        out.we = top_->m_dbg_we;
        out.wdata = top_->m_dbg_wdata;
        out.busy = top_->busy;
        out.core_rst_req = top_->core_rst_req;
        return out;
    }
    void assertions(bool on) override { context_->assertOn(on); }
#ifndef JTAG_HARNESS_NO_PROBE
    // The nets made readable by the build's configuration file (crossing_probe.vlt).
    // A netlist build (JTAG_HARNESS_NO_PROBE) has no such nets: the default probe is
    // not valid there, and a test that asks for the response hold check fails.
    CrossingProbe probe() override {
        const auto* root = top_->rootp;
        CrossingProbe nets;
        nets.valid = true;
        nets.req_level = root->kite_jtag__DOT__u_tck_req__DOT__req_level_reg;
        nets.ack = root->kite_jtag__DOT__u_master__DOT__ack_reg;
        nets.ack_meta = root->kite_jtag__DOT__u_sync_ack__DOT__meta_reg;
        nets.ack_sync = root->kite_jtag__DOT__u_sync_ack__DOT__sync_reg;
        nets.resp_rdata = root->kite_jtag__DOT__u_master__DOT__resp_rdata_reg;
        nets.resp_code = root->kite_jtag__DOT__u_master__DOT__resp_code_reg;
        nets.lost = root->kite_jtag__DOT__u_master__DOT__lost_reg;
        nets.lost_meta = root->kite_jtag__DOT__u_sync_lost__DOT__meta_reg;
        nets.lost_sync = root->kite_jtag__DOT__u_sync_lost__DOT__sync_reg;
        return nets;
    }
#endif
    PortIn port_in() override {
        PortIn in;
        in.grant = top_->m_dbg_grant;
        in.rvalid = top_->m_dbg_rvalid;
        in.rdata = top_->m_dbg_rdata;
        in.rresp = top_->m_dbg_rresp;
        return in;
    }

private:
    void drive_port() {
        top_->m_dbg_grant = port_->grant();
        top_->m_dbg_rvalid = port_->rvalid();
        top_->m_dbg_rdata = port_->rdata();
        top_->m_dbg_rresp = port_->rresp();
    }
    std::unique_ptr<VerilatedContext> context_;
    std::unique_ptr<Vkite_jtag> top_;
    PortModel* port_;
    bool rst_ = false;
    uint32_t status_mask_;
};

}  // namespace

std::unique_ptr<Dut> make_block_dut(PortModel* port, const Params& params, uint64_t seed) {
    return std::unique_ptr<Dut>(new BlockDut(port, params, seed));
}

}  // namespace jtag
