// Two-clock event loop: the earliest pending edge of clk or tck is taken next; TMS and
// TDI change on falling tck edges, TDO is sampled by the host before each rising edge.
#include "bench.h"

#include <cstdio>
#include <sstream>

namespace jtag {

std::string Clocking::name() const {
    char text[96];
    std::snprintf(text, sizeof text, "tck %.3f clk periods (%.1f ns, phase %.1f ns)",
                  double(tck_period) / clk_period, tck_period / 1000.0, tck_phase / 1000.0);
    return text;
}

Clocking clocking_ratio(double ratio, int64_t phase) {
    Clocking clocking;
    clocking.tck_period = int64_t(ratio * clocking.clk_period + 0.5);
    clocking.tck_high = clocking.tck_period / 2;
    clocking.tck_phase = phase % clocking.tck_period;
    return clocking;
}

// A tck edge never lands on a clk edge, so the order of the two is always defined.
int64_t avoid_clk_edges(int64_t time, int64_t clk_half) {
    return (time % clk_half == 0) ? time + 1 : time;
}

Bench::Bench(const std::string& name, const Clocking& clocking_in, Dut* dut, const Params& params)
    : model(params), clocking(clocking_in), name_(name), dut_(dut) {
    next_clk_ = clocking.clk_period;
    next_clk_rise_ = true;
    dut_->set_rst(false);
    dut_->set_jtag(false, tms_, tdi_, trst_n_);
    follow_status();
}

bool Bench::fail(const std::string& why) {
    if (error_.empty()) {
        std::ostringstream text;
        text << name_ << ": FAIL at " << now / 1000 << " ns (clk " << clk_cycles << ", tck " << tck_cycles
             << "): " << why;
        error_ = text.str();
        std::printf("%s\n", error_.c_str());
    }
    return false;
}

void Bench::set_sys_status(uint32_t levels) {
    dut_->set_sys_status(levels);
    follow_status();
}

// The model sees the levels at the design's port (inside a build that wires them, the
// system's own flops drive them).
void Bench::follow_status() {
    const uint32_t levels = dut_->sys_status() & model.status_mask();
    if (status_changes.empty() || status_changes.back().levels != levels) {
        status_changes.push_back({tck_cycles, levels});
    }
    model.set_sys_status(levels);
}

void Bench::drive_status() {
    if (status_period <= 0) return;
    if (!status_rng_seeded_) {
        status_rng_.seed(status_seed * 6007 + 17 + g_run_options.seed);
        status_rng_seeded_ = true;
    }
    if (status_rng_() % uint64_t(status_period) != 0) return;
    const uint32_t bit = uint32_t(status_rng_() % 32);
    set_sys_status(dut_->sys_status() ^ (1u << bit));
}

void Bench::set_trst_n(bool value) {
    trst_n_ = value;
    model.trst(value);
    dut_->set_jtag(tck_, tms_, tdi_, trst_n_);
    if (compare_tck) compare_tdo("TRST*");
}

bool Bench::start() {
    // Until a reset edge of each side the design's state is the random initial one.
    const bool compare_tck_wanted = compare_tck;
    const bool compare_clk_wanted = compare_clk;
    compare_tck = false;
    compare_clk = false;
    rst = true;
    rst_applied_ = true;
    dut_->set_rst(true);
    set_trst_n(false);
    // Two tck cycles under TRST*, while rst still holds the clk side: they reset the
    // tck flops whose asynchronous reset saw no edge (a reset already asserted in the
    // random initial state has none in simulation).
    host.state = kTestLogicReset;
    host.reset_tap(2);
    if (!run_host()) return false;
    if (!run_clk(2)) return false;
    compare_clk = compare_clk_wanted;
    compare_tck = compare_tck_wanted;
    set_trst_n(true);
    rst = keep_rst;
    if (!run_clk(2)) return false;
    // The bound checkers judge the design from here: their first samples would
    // otherwise see that random initial state.
    dut_->assertions(true);
    // The reset synchronizer holds the TAP in reset for two more rising edges.
    host.state = kTestLogicReset;
    host.reset_tap(5);
    return run_host();
}

void Bench::compare_tdo(const char* where) {
    if (!compare_tck || failed()) return;
    const bool tdo = dut_->tdo();
    const bool oe = dut_->tdo_oe();
    if (tdo != model.tdo() || oe != model.tdo_oe()) {
        char text[200];
        std::snprintf(text, sizeof text, "%s: tdo %d tdo_oe %d, model %d %d (model state %s, instruction 0x%02x)",
                      where, tdo, oe, model.tdo(), model.tdo_oe(), tap_name(model.tap_state()),
                      model.instruction());
        fail(text);
    }
}

void Bench::compare_master() {
    if (!compare_clk || failed()) return;
    const MasterOut got = dut_->master();
    const MasterOut want = model.master();
    bool same = got.req == want.req && got.busy == want.busy && got.core_rst_req == want.core_rst_req;
    if (same && want.req) same = got.addr == want.addr && got.we == want.we && got.wdata == want.wdata;
    if (!same) {
        char text[240];
        std::snprintf(text, sizeof text,
                      "master port: req %d addr 0x%08x we 0x%x wdata 0x%08x busy %d core_rst_req %d; model req %d "
                      "addr 0x%08x we 0x%x wdata 0x%08x busy %d core_rst_req %d (model master state %d)",
                      got.req, got.addr, got.we, got.wdata, got.busy, got.core_rst_req, want.req, want.addr,
                      want.we, want.wdata, want.busy, want.core_rst_req, model.master_state());
        fail(text);
    }
}

void Bench::check_hold_rule() {
    if (!check_response_hold || failed()) return;
    const CrossingProbe probe = dut_->probe();
    if (!probe.valid) {
        fail("the response hold check needs the crossing probe, which this build lacks");
        return;
    }
    const bool changed = last_probe_.valid && (probe.resp_rdata != last_probe_.resp_rdata ||
                                               probe.resp_code != last_probe_.resp_code);
    const bool ack_rose = last_probe_.valid && !last_probe_.ack && probe.ack;
    char text[240];
    if (changed && probe.req_level && probe.ack_sync) {
        std::snprintf(text, sizeof text,
                      "response registers rewritten (code %u data 0x%08x -> code %u data 0x%08x) "
                      "while the tck side holds req_level and sees ack high (ack now %d)",
                      last_probe_.resp_code, last_probe_.resp_rdata, probe.resp_code, probe.resp_rdata, probe.ack);
        fail(text);
    } else if (changed && !ack_rose) {
        std::snprintf(text, sizeof text,
                      "response registers changed (code %u data 0x%08x -> code %u data 0x%08x) at an edge that "
                      "does not raise ack (ack %d -> %d, lost %d)",
                      last_probe_.resp_code, last_probe_.resp_rdata, probe.resp_code, probe.resp_rdata,
                      last_probe_.ack, probe.ack, probe.lost);
        fail(text);
    } else if (probe.ack && probe.lost) {
        fail("ack and lost high together");
    } else if (probe.req_level != model.req_level() || probe.ack != model.ack() || probe.lost != model.lost() ||
               probe.ack_meta != model.ack_sync_first() || probe.ack_sync != model.ack_sync() ||
               probe.lost_meta != model.lost_sync_first() || probe.lost_sync != model.lost_sync()) {
        std::snprintf(text, sizeof text,
                      "crossing: req_level %d ack %d lost %d ack_sync %d%d lost_sync %d%d; model %d %d %d %d%d %d%d "
                      "(model master state %d)",
                      probe.req_level, probe.ack, probe.lost, probe.ack_meta, probe.ack_sync, probe.lost_meta,
                      probe.lost_sync, model.req_level(), model.ack(), model.lost(), model.ack_sync_first(),
                      model.ack_sync(), model.lost_sync_first(), model.lost_sync(), model.master_state());
        fail(text);
    }
    last_probe_ = probe;
}

void Bench::start_tck() {
    // The first rising edge on the tck grid at least half a period ahead, so the
    // first TMS/TDI values (set now) have a full setup time.
    const int64_t period = clocking.tck_period;
    int64_t k = (now + clocking.tck_high - clocking.tck_phase) / period + 1;
    if (k < 0) k = 0;
    next_tck_ = avoid_clk_edges(clocking.tck_phase + k * period, clocking.clk_period / 2);
    next_tck_rise_ = true;
    tck_running_ = true;
    const TckCycle& cycle = host.queue.front();
    tms_ = cycle.tms;
    tdi_ = cycle.tdi;
    dut_->set_jtag(tck_, tms_, tdi_, trst_n_);
}

bool Bench::step() {
    if (!tck_running_ && !host.empty()) start_tck();
    const bool tck_first = tck_running_ && next_tck_ < next_clk_;
    if (tck_first) {
        now = next_tck_;
        if (next_tck_rise_ && host.empty()) {
            // The test emptied the queue (a TRST* in mid-scan): the host stops TCK.
            tck_running_ = false;
            return !failed();
        }
        if (next_tck_rise_) {
            const TckCycle cycle = host.queue.front();
            compare_tdo("before rising tck");
            if (cycle.scan >= 0) host.sample(cycle.scan, cycle.bit, dut_->tdo());
            model.tck_rise(cycle.tms, cycle.tdi);
            tck_ = true;
            dut_->set_jtag(tck_, tms_, tdi_, trst_n_);
            compare_tdo("rising tck");
            ++tck_cycles;
            next_tck_ = avoid_clk_edges(now + clocking.tck_high, clocking.clk_period / 2);
            next_tck_rise_ = false;
        } else {
            model.tck_fall();
            tck_ = false;
            dut_->set_jtag(tck_, tms_, tdi_, trst_n_);
            compare_tdo("falling tck");
            if (!host.empty()) host.queue.pop_front();
            if (host.empty()) {
                tck_running_ = false;
            } else {
                tms_ = host.queue.front().tms;
                tdi_ = host.queue.front().tdi;
                dut_->set_jtag(tck_, tms_, tdi_, trst_n_);
                const int64_t rise_time = now - clocking.tck_high + clocking.tck_period;
                next_tck_ = avoid_clk_edges(rise_time, clocking.clk_period / 2);
                next_tck_rise_ = true;
            }
            if (on_tck_fall) on_tck_fall();
        }
    } else {
        now = next_clk_;
        if (next_clk_rise_) {
            const PortIn in = dut_->port_in();
            model.clk_rise(rst_applied_, in.grant, in.rvalid, in.rdata, in.rresp);
            dut_->clk_rise();
            ++clk_cycles;
            follow_status();
            compare_master();
            check_hold_rule();
            if (on_clk) on_clk();
            drive_status();
        } else {
            dut_->clk_fall();
            rst_applied_ = rst;
            dut_->set_rst(rst_applied_);
            follow_status();
        }
        next_clk_rise_ = !next_clk_rise_;
        next_clk_ = now + clocking.clk_period / 2;
    }
    if (!host.error.empty()) return fail(host.error);
    return !failed();
}

bool Bench::run_host(uint64_t clk_limit) {
    const uint64_t end = clk_cycles + clk_limit;
    while (!host.empty() || tck_running_) {
        if (!step()) return false;
        if (clk_cycles > end) return fail("host sequence did not finish");
    }
    return !failed();
}

bool Bench::run_clk(uint64_t cycles) {
    const uint64_t end = clk_cycles + cycles;
    while (clk_cycles < end) {
        if (!step()) return false;
    }
    return !failed();
}

}  // namespace jtag
