// Cycle of the guard test: the memory model and the core driver see the cycle's
// outputs at the rising clk edge; then the new cycle's core request and read data go
// in, and the memory's grant follows from the request on the memory port.
#include "dut_guard.h"

#include "Vjtag_guard_top.h"
#include "verilated.h"

namespace jtag {

struct GuardDut::Impl {
    std::unique_ptr<VerilatedContext> context;
    std::unique_ptr<Vjtag_guard_top> top;
};

GuardDut::GuardDut(uint64_t seed) : impl_(new Impl()), mem_(tb::harness_params(), seed * 7919 + 1) {
    impl_->context.reset(new VerilatedContext());
    impl_->context->randReset(g_run_options.rand_reset);
    impl_->context->randSeed(int((seed * 1000003u + g_run_options.seed) & 0x7FFFFFFF));
    impl_->context->assertOn(false);
    impl_->top.reset(new Vjtag_guard_top(impl_->context.get(), "top"));
    core_.reset(new tb::IdleCore());
    Vjtag_guard_top& top = *impl_->top;
    top.clk = 0;
    top.tck = 0;
    top.trst_n = 1;
    top.rst = 0;
    top.boot_done = 0;
    top.s_core_req = 0;
    top.m_mem_grant = 0;
    top.m_mem_rdata = mem_.rdata();
    top.eval();
}

GuardDut::~GuardDut() { impl_->top->final(); }

void GuardDut::set_jtag(bool tck, bool tms, bool tdi, bool trst_n) {
    Vjtag_guard_top& top = *impl_->top;
    top.tck = tck;
    top.tms = tms;
    top.tdi = tdi;
    top.trst_n = trst_n;
    top.eval();
}

void GuardDut::set_rst(bool rst) {
    rst_ = rst;
    impl_->top->rst = rst;
    impl_->top->eval();
}

void GuardDut::clk_rise() {
    Vjtag_guard_top& top = *impl_->top;
    const bool core_grant = top.s_core_grant;
    const uint32_t core_rdata = top.s_core_rdata;
    const bool req = top.m_mem_req;
    const uint32_t addr = top.m_mem_addr;
    const uint32_t we = top.m_mem_we;
    const uint32_t wdata = top.m_mem_wdata;
    const bool grant = top.m_mem_grant;
    if (top.s_core_pause) ++core_pauses_;
    if (top.s_core_req) ++core_requests_;
    if (top.dbg_req && top.dbg_grant && !rst_) {
        MemTransfer accept;
        accept.addr = top.dbg_addr;
        accept.we = top.dbg_we;
        accept.wdata = top.dbg_wdata;
        accept.cycle = cycle_;
        accepts.push_back(accept);
    }
    mem_.edge(req, addr, uint8_t(we), wdata, grant);
    if (req && grant && !rst_) {
        MemTransfer transfer;
        transfer.addr = addr;
        transfer.we = we;
        transfer.wdata = wdata;
        transfer.cycle = cycle_;
        transfers.push_back(transfer);
    }
    // The core's reset is rst or the loader's core-reset request (the wrapper's core_held).
    const bool held = top.core_held;
    if (held) {
        core_->on_reset();
    } else {
        core_->edge(core_grant, core_rdata);
    }
    top.clk = 1;
    top.eval();
    ++cycle_;
    impl_->context->timeInc(1);
    top.m_mem_rdata = mem_.rdata();
    const tb::CoreRequest request = core_->request();
    top.s_core_req = request.valid && !top.core_held;
    top.s_core_addr_next = request.addr;
    top.s_core_we_next = request.we;
    top.s_core_wdata = request.wdata;
    top.eval();
    top.m_mem_grant = mem_.grant(top.m_mem_req, top.m_mem_addr, uint8_t(top.m_mem_we), top.m_mem_wdata);
    top.eval();
}

void GuardDut::clk_fall() {
    impl_->top->clk = 0;
    impl_->top->eval();
}

bool GuardDut::tdo() { return impl_->top->tdo; }
bool GuardDut::tdo_oe() { return impl_->top->tdo_oe; }
bool GuardDut::fault() const { return impl_->top->fault; }
bool GuardDut::core_held() const { return impl_->top->core_held; }
bool GuardDut::core_rst_req_port() const { return impl_->top->core_rst_req; }
uint32_t GuardDut::sys_status() { return impl_->top->loader_sys_status; }
void GuardDut::assertions(bool on) { impl_->context->assertOn(on); }

MasterOut GuardDut::master() {
    Vjtag_guard_top& top = *impl_->top;
    MasterOut out;
    out.req = top.dbg_req;
    out.addr = top.dbg_addr;
    out.we = top.dbg_we;
    out.wdata = top.dbg_wdata;
    out.busy = top.loader_busy;
    out.core_rst_req = top.core_rst_req;
    return out;
}

PortIn GuardDut::port_in() {
    Vjtag_guard_top& top = *impl_->top;
    PortIn in;
    in.grant = top.dbg_grant;
    in.rvalid = top.dbg_rvalid;
    in.rdata = top.dbg_rdata;
    in.rresp = top.dbg_rresp;
    return in;
}

}  // namespace jtag
