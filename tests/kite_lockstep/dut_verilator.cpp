// Design side of a kite_lockstep build: the Verilated top and the build's parameters, which the
// make fragment passes to Verilator (-G) and to this file (-D) alike.
#include "Vkite_lockstep.h"
#include "lockstep_bench.h"
#include "verilated.h"

#ifndef HARNESS_DELAY
#define HARNESS_DELAY 2
#endif
#ifndef HARNESS_IN_W
#define HARNESS_IN_W 35
#endif
#ifndef HARNESS_ADDR_W
#define HARNESS_ADDR_W 30
#endif
#ifndef HARNESS_AUX_W
#define HARNESS_AUX_W 8
#endif
#ifndef HARNESS_COUNT_W
#define HARNESS_COUNT_W 16
#endif

namespace kl_tb {

kl::Params build_params() {
    kl::Params params;
    params.delay = HARNESS_DELAY;
    params.in_w = HARNESS_IN_W;
    params.addr_w = HARNESS_ADDR_W;
    params.aux_w = HARNESS_AUX_W;
    params.count_w = HARNESS_COUNT_W;
    return params;
}

namespace {

int g_argc = 0;
char** g_argv = nullptr;

class VerilatedDut : public Dut {
public:
    VerilatedDut() : context_(new VerilatedContext) {
        context_->commandArgs(g_argc, g_argv);
        top_.reset(new Vkite_lockstep(context_.get()));
        top_->clk = 0;
        top_->eval();
    }
    ~VerilatedDut() override { top_->final(); }

    kl::Outputs eval(const kl::Inputs& in) override {
        top_->rst = in.rst;
        top_->pri_in = in.pri_in;
        top_->pri_req = in.pri.req;
        top_->pri_addr = in.pri.addr;
        top_->pri_we = in.pri.we;
        top_->pri_wdata = in.pri.wdata;
        top_->pri_aux = in.pri.aux;
        top_->shd_req = in.shd.req;
        top_->shd_addr = in.shd.addr;
        top_->shd_we = in.shd.we;
        top_->shd_wdata = in.shd.wdata;
        top_->shd_aux = in.shd.aux;
        top_->s_apb_psel = in.psel;
        top_->s_apb_penable = in.penable;
        top_->s_apb_pwrite = in.pwrite;
        top_->s_apb_paddr = in.paddr;
        top_->s_apb_pwdata = in.pwdata;
        top_->eval();
        kl::Outputs out;
        out.shd_in = top_->shd_in;
        out.mismatch = top_->mismatch;
        out.mismatch_fields = top_->mismatch_fields;
        out.lockstep_error = top_->lockstep_error;
        out.lockstep_error_p = top_->lockstep_error_p;
        out.lockstep_error_n = top_->lockstep_error_n;
        out.prdata = top_->s_apb_prdata;
        out.pready = top_->s_apb_pready;
        out.pslverr = top_->s_apb_pslverr;
        return out;
    }

    void tick() override {
        context_->timeInc(1);
        top_->clk = 1;
        top_->eval();
        context_->timeInc(1);
        top_->clk = 0;
        top_->eval();
    }

private:
    std::unique_ptr<VerilatedContext> context_;
    std::unique_ptr<Vkite_lockstep> top_;
};

}  // namespace

std::unique_ptr<Dut> make_dut(const kl::Params& params) {
    (void)params;
    return std::make_unique<VerilatedDut>();
}

void start_simulator(int argc, char** argv) {
    g_argc = argc;
    g_argv = argv;
}

}  // namespace kl_tb
