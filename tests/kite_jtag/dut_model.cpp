// Model-only build: a second instance of the reference model stands in for the
// design, so the driver, the bring-up port model and the tests run before the RTL.
#include <memory>

#include "dut.h"

namespace jtag {

namespace {

class ModelDut : public Dut {
public:
    ModelDut(PortModel* port, const Params& params) : device_(params), port_(port) {}
    void set_jtag(bool tck, bool tms, bool tdi, bool trst_n) override {
        if (trst_n != trst_n_) device_.trst(trst_n);
        trst_n_ = trst_n;
        if (tck && !tck_) device_.tck_rise(tms, tdi);
        if (!tck && tck_) device_.tck_fall();
        tck_ = tck;
    }
    void set_rst(bool rst) override { rst_ = rst; }
    void set_sys_status(uint32_t levels) override {
        levels_ = levels & device_.status_mask();
        device_.set_sys_status(levels_);
    }
    uint32_t sys_status() override { return levels_; }
    void clk_rise() override {
        const MasterOut out = master();
        const PortIn in = port_in();
        device_.clk_rise(rst_, in.grant, in.rvalid, in.rdata, in.rresp);
        port_->edge(out.req, out.addr, out.we, out.wdata, rst_);
    }
    void clk_fall() override {}
    bool tdo() override { return device_.tdo(); }
    bool tdo_oe() override { return device_.tdo_oe(); }
    MasterOut master() override { return device_.master(); }
    void assertions(bool) override {}
    CrossingProbe probe() override {
        CrossingProbe nets;
        nets.valid = true;
        nets.req_level = device_.req_level();
        nets.ack = device_.ack();
        nets.ack_meta = device_.ack_sync_first();
        nets.ack_sync = device_.ack_sync();
        nets.resp_rdata = device_.resp_rdata();
        nets.resp_code = device_.resp_code();
        nets.lost = device_.lost();
        nets.lost_meta = device_.lost_sync_first();
        nets.lost_sync = device_.lost_sync();
        return nets;
    }
    PortIn port_in() override {
        PortIn in;
        in.grant = port_->grant();
        in.rvalid = port_->rvalid();
        in.rdata = port_->rdata();
        in.rresp = port_->rresp();
        return in;
    }

private:
    Model device_;
    PortModel* port_;
    bool tck_ = false;
    bool trst_n_ = true;
    bool rst_ = false;
    uint32_t levels_ = 0;
};

}  // namespace

std::unique_ptr<Dut> make_block_dut(PortModel* port, const Params& params, uint64_t) {
    return std::unique_ptr<Dut>(new ModelDut(port, params));
}

}  // namespace jtag
