// Block-level bench of kite_irqmon: the design (or, in the model-only build, a second
// model) and the reference model run on the same inputs; every output is compared every cycle.
#pragma once
#include <cstdint>
#include <cstdio>
#include <memory>
#include <string>

#include "ki_model.h"

#ifndef KI_MODEL_ONLY
#include "Vkite_irqmon.h"
#include "verilated.h"
#endif

// Parameters of the build under test; the make fragment passes the same values to
// Verilator (-G) and to the harness.
#ifndef KI_IRQ_W
#define KI_IRQ_W 4
#endif
#ifndef KI_ADDR_W
#define KI_ADDR_W 30
#endif
#ifndef KI_VECTOR_ADDR
#define KI_VECTOR_ADDR 15
#endif
#ifndef KI_CNT_W
#define KI_CNT_W 16
#endif

namespace ki {

inline KiParams build_params() {
    KiParams params;
    params.irq_w = KI_IRQ_W;
    params.addr_w = KI_ADDR_W;
    params.vector_addr = KI_VECTOR_ADDR;
    params.cnt_w = KI_CNT_W;
    return params;
}

// The block under test behind one interface.
class Dut {
public:
#ifdef KI_MODEL_ONLY
    Dut(const KiParams& params, int, char**) : impl_(params) {}
    void drive(const KiInputs& in) { in_ = in; }
    KiOutputs outputs() const { return impl_.outputs(); }
    void edge() { impl_.step(in_); }

private:
    KiModel impl_;
    KiInputs in_;
#else
    Dut(const KiParams&, int argc, char** argv) : context_(new VerilatedContext) {
        context_->commandArgs(argc, argv);
        top_.reset(new Vkite_irqmon(context_.get()));
        top_->clk = 0;
        top_->eval();
    }
    ~Dut() { top_->final(); }
    void drive(const KiInputs& in) {
        top_->clk = 0;
        top_->rst = in.rst;
        top_->mon_req = in.mon_req;
        top_->mon_addr = in.mon_addr;
        top_->mon_we = in.mon_we & 0xF;
        top_->mon_grant = in.mon_grant;
        top_->irq = in.irq;
        top_->s_apb_psel = in.psel;
        top_->s_apb_penable = in.penable;
        top_->s_apb_pwrite = in.pwrite;
        top_->s_apb_paddr = in.paddr & 0xFFF;
        top_->s_apb_pwdata = in.pwdata;
        top_->eval();
    }
    KiOutputs outputs() const {
        KiOutputs out;
        out.alarm_irq = top_->alarm_irq;
        out.prdata = top_->s_apb_prdata;
        out.pready = top_->s_apb_pready;
        out.pslverr = top_->s_apb_pslverr;
        return out;
    }
    void edge() {
        top_->clk = 1;
        top_->eval();
        context_->timeInc(1);
    }

private:
    std::unique_ptr<VerilatedContext> context_;
    std::unique_ptr<Vkite_irqmon> top_;
#endif
};

class Bench {
public:
    Bench(int argc, char** argv) : params(build_params()), model(params), dut_(params, argc, argv) {}

    KiParams params;
    KiModel model;
    KiInputs in;             // inputs of the current cycle; tests set them, then tick()
    KiOutputs last_out;      // the design's outputs in the cycle last ticked
    uint64_t cycle = 0;      // cycles ticked
    uint64_t compared = 0;   // cycles compared with the model
    bool synced = false;     // a reset cycle has passed: the model knows the state

    bool failed() const { return !error_.empty(); }
    const std::string& error() const { return error_; }
    bool fail(const std::string& why) {
        if (error_.empty()) {
            char where[64];
            std::snprintf(where, sizeof where, "cycle %llu: ", static_cast<unsigned long long>(cycle));
            error_ = where + why;
        }
        return false;
    }

    // One clock cycle: outputs compared before the edge, then both sides clocked.
    bool tick() {
        dut_.drive(in);
        last_out = dut_.outputs();
        if (synced) {
            const KiOutputs& want = model.outputs();
            if (last_out.alarm_irq != want.alarm_irq || last_out.prdata != want.prdata ||
                last_out.pready != want.pready || last_out.pslverr != want.pslverr) {
                char text[200];
                std::snprintf(text, sizeof text,
                              "design/model differ: alarm_irq %d/%d prdata 0x%08x/0x%08x pready %d/%d "
                              "pslverr %d/%d (paddr 0x%03x)",
                              last_out.alarm_irq, want.alarm_irq, last_out.prdata, want.prdata,
                              last_out.pready, want.pready, last_out.pslverr, want.pslverr, in.paddr);
                fail(text);
            }
            ++compared;
        }
        dut_.edge();
        model.step(in);
        if (in.rst) synced = true;
        ++cycle;
        return !failed();
    }

    bool run(uint64_t cycles) {
        for (uint64_t i = 0; i < cycles && !failed(); ++i) tick();
        return !failed();
    }

    bool reset(int cycles = 1) {
        in.rst = true;
        run(cycles);
        in.rst = false;
        return !failed();
    }

    // Blocking APB transfers: setup then access phase; other inputs stay as set.
    uint32_t read(uint32_t offset, bool* slverr = nullptr) {
        in.psel = true;
        in.penable = false;
        in.pwrite = false;
        in.paddr = offset;
        tick();
        in.penable = true;
        tick();
        in.psel = false;
        in.penable = false;
        if (slverr) *slverr = last_out.pslverr;
        return last_out.prdata;
    }
    bool write(uint32_t offset, uint32_t data, bool* slverr = nullptr) {
        in.psel = true;
        in.penable = false;
        in.pwrite = true;
        in.paddr = offset;
        in.pwdata = data;
        tick();
        in.penable = true;
        tick();
        in.psel = false;
        in.penable = false;
        in.pwrite = false;
        if (slverr) *slverr = last_out.pslverr;
        return !failed();
    }
    // Reads a register and checks it against a value the test derived from the specification.
    bool expect(uint32_t offset, uint32_t want, const char* what) {
        bool slverr = false;
        const uint32_t got = read(offset, &slverr);
        if (failed()) return false;
        if (got != want || slverr) {
            char text[160];
            std::snprintf(text, sizeof text, "%s (0x%03x): read 0x%08x%s, expected 0x%08x", what, offset, got,
                          slverr ? " with PSLVERR" : "", want);
            return fail(text);
        }
        return true;
    }

private:
    std::string error_;
    Dut dut_;
};

}  // namespace ki
