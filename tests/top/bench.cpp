// Bench cycle loop. Order in a cycle: inputs and m_mem_rdata, eval, memory grant from
// m_mem_req/addr/we, eval, compare with the model, clock edge on both.
#include "bench.h"

#include <cstdio>
#include <sstream>

#ifndef HARNESS_MODEL_ONLY
#include "Vkite_guard.h"
#include "verilated.h"
#endif

namespace tb {

RunOptions g_run_options;

#ifndef HARNESS_MODEL_ONLY
class Dut {
public:
    Dut(uint64_t seed, bool random_init) : context_(new VerilatedContext()) {
        context_->randReset(random_init ? g_run_options.rand_reset : 0);
        // Each bench has its own seed, varied by the run's +verilator+seed+N.
        context_->randSeed(static_cast<int>((seed * 1000003u + g_run_options.seed) & 0x7FFFFFFF));
        top_.reset(new Vkite_guard(context_.get(), "top"));
        top_->clk = 0;
    }
    ~Dut() { top_->final(); }
    KgOutputs eval(const KgInputs& in) {
        top_->clk = 0;
        top_->rst = in.rst;
        top_->boot_done = in.boot_done;
        top_->s_core_req = in.core_req;
        top_->s_core_addr_next = in.core_addr;
        top_->s_core_we_next = in.core_we;
        top_->s_core_wdata = in.core_wdata;
        top_->s_dbg_req = in.dbg_req;
        top_->s_dbg_addr = in.dbg_addr;
        top_->s_dbg_we = in.dbg_we;
        top_->s_dbg_wdata = in.dbg_wdata;
        top_->m_mem_grant = in.mem_grant;
        top_->m_mem_rdata = in.mem_rdata;
        top_->eval();
        KgOutputs out;
        out.core_grant = top_->s_core_grant;
        out.core_pause = top_->s_core_pause;
        out.core_rdata = top_->s_core_rdata;
        out.dbg_grant = top_->s_dbg_grant;
        out.dbg_rvalid = top_->s_dbg_rvalid;
        out.dbg_rdata = top_->s_dbg_rdata;
        out.dbg_rresp = top_->s_dbg_rresp;
        out.mem_req = top_->m_mem_req;
        out.mem_addr = top_->m_mem_addr;
        out.mem_we = top_->m_mem_we;
        out.mem_wdata = top_->m_mem_wdata;
        out.fault = top_->fault;
        out.fault_code = top_->fault_code;
        out.trace_frozen = top_->trace_frozen;
        return out;
    }
    void edge() {
        top_->clk = 1;
        top_->eval();
        context_->timeInc(1);
    }

private:
    std::unique_ptr<VerilatedContext> context_;
    std::unique_ptr<Vkite_guard> top_;
};
#else
// Model-only build: a second model instance stands in for the design, so the
// generators, memory and figures can be run before the RTL exists.
class Dut {
public:
    Dut(uint64_t, bool) : model_(harness_params()) {}
    KgOutputs eval(const KgInputs& in) { in_ = in; return model_.eval(in); }
    void edge() { model_.step(in_); }

private:
    KgModel model_;
    KgInputs in_;
};
#endif

Bench::Bench(const std::string& name, uint64_t seed, bool random_init)
    : params(harness_params()), model(params), mem(params, seed * 7919 + 1),
      shadow(ram_words(params)), core(new IdleCore()), name_(name),
      dut_(new Dut(seed, random_init)) {
    reset_registers();
    sync_shadow();
}

void Bench::reset_registers() {
    windows = WindowState();
    timeout_limit = uint32_t(params.timeout);
    limit_prev_ = timeout_limit;
    reg_write_pending_ = false;
}

// The register rules of the specification for the registers the checks depend on.
void Bench::apply_register_write(uint32_t offset, uint32_t wdata) {
    const uint32_t bound_mask = (2u << ram_words_w(params)) - 1u;
    if (offset == kRegTimeoutLimit) {
        if (wdata >= 2 && wdata <= uint32_t(params.timeout)) timeout_limit = wdata;
        return;
    }
    if (offset < kRegWinCtrl || offset >= kRegWinCtrl + 6) return;
    const int n = int(offset - kRegWinCtrl) / 3;
    if (windows.lock[n]) return;
    switch ((offset - kRegWinCtrl) % 3) {
    case 0:
        windows.enable[n] = wdata & 1u;
        windows.lock[n] = (wdata >> 1) & 1u;
        break;
    case 1: windows.base[n] = wdata & bound_mask; break;
    default: windows.limit[n] = wdata & bound_mask; break;
    }
}

void Bench::count_event(uint64_t at_cycle, int counter) {
    ++events[counter];
    if (on_event) on_event(at_cycle, counter);
}

void Bench::record_abort(const CycleRun& at) {
    figures.abort_hist[at.run]++;
    figures.abort_limit_hist[at.limit]++;
    if (at.run == at.limit) {
        ++figures.aborts_at_limit;
    } else if (at.run > at.limit && at.limit != at.limit_prev && at.run - 1 < at.limit_prev) {
        ++figures.aborts_at_lowered_limit;
    } else {
        ++figures.aborts_off_limit;
    }
}

Bench::~Bench() = default;

bool Bench::fail(const std::string& why) {
    if (error_.empty()) {
        std::ostringstream text;
        text << name_ << ": FAIL at cycle " << cycle << ": " << why;
        error_ = text.str();
        std::printf("%s\n", error_.c_str());
    }
    return false;
}

void Bench::sync_shadow() {
    for (uint32_t word = 0; word < shadow.size(); ++word) shadow[word] = mem.read_word(word);
}

void Bench::load_ram(uint32_t byte_addr, uint32_t value) {
    mem.write_word(ram_index(params, byte_addr >> 2), value);
    shadow[ram_index(params, byte_addr >> 2)] = value;
}

bool Bench::check_shadow() {
    for (uint32_t word = 0; word < shadow.size(); ++word) {
        if (shadow[word] != mem.read_word(word)) {
            char text[160];
            std::snprintf(text, sizeof text,
                          "RAM word 0x%03x is 0x%08x, shadow from the model's writes 0x%08x", word,
                          mem.read_word(word), shadow[word]);
            return fail(text);
        }
    }
    return true;
}

void Bench::reset_drivers() {
    core->on_reset();
    dbg.on_reset();
}

bool Bench::compare(const KgOutputs& expected, const KgOutputs& actual) {
    struct Field {
        const char* name;
        uint32_t want;
        uint32_t got;
    };
    const Field fields[] = {
        {"s_core_grant", expected.core_grant, actual.core_grant},
        {"s_core_pause", expected.core_pause, actual.core_pause},
        {"s_core_rdata", expected.core_rdata, actual.core_rdata},
        {"s_dbg_grant", expected.dbg_grant, actual.dbg_grant},
        {"s_dbg_rvalid", expected.dbg_rvalid, actual.dbg_rvalid},
        {"s_dbg_rdata", expected.dbg_rdata, actual.dbg_rdata},
        {"s_dbg_rresp", expected.dbg_rresp, actual.dbg_rresp},
        {"m_mem_req", expected.mem_req, actual.mem_req},
        {"m_mem_addr", expected.mem_addr & addr_mask(params), actual.mem_addr & addr_mask(params)},
        {"m_mem_we", expected.mem_we & 0xFu, actual.mem_we & 0xFu},
        {"m_mem_wdata", expected.mem_wdata, actual.mem_wdata},
        {"fault", expected.fault, actual.fault},
        {"fault_code", expected.fault_code & 7u, actual.fault_code & 7u},
        {"trace_frozen", expected.trace_frozen, actual.trace_frozen},
    };
    for (const Field& field : fields) {
        if (field.want != field.got) {
            char text[200];
            std::snprintf(text, sizeof text, "%s expected 0x%x (model), actual 0x%x (design)",
                          field.name, field.want, field.got);
            return fail(text);
        }
    }
    return true;
}

// Port rules of the specification, checked on the design independently of the model.
bool Bench::check_invariants() {
    if (out.core_pause != (in.core_req && !out.core_grant)) return fail("s_core_pause is not s_core_req & ~s_core_grant");
    if (out.core_grant && !in.core_req) return fail("s_core_grant high while s_core_req is low");
    if (!out.mem_req && out.mem_we) return fail("m_mem_we not zero while m_mem_req is low");
    if (out.mem_req && !legal_enables(out.mem_we)) return fail("illegal pattern on m_mem_we");
    if (!out.fault && out.fault_code) return fail("fault_code not zero while fault is low");
    if (!out.dbg_rvalid && (out.dbg_rresp || out.dbg_rdata)) return fail("bring-up response fields not zero without s_dbg_rvalid");
    if (out.dbg_rvalid && out.dbg_rresp != kRespOkay && out.dbg_rdata) return fail("s_dbg_rdata not zero with a non-OKAY response");
    return true;
}

// Per-request rules, computed from the specification: the check code of each core
// request (hold rule, then the classifier in priority order, protection from
// expect_armed()), its sanitized enables in the cycle it completes, and each bring-up
// response from the decision table with the protection state of its accept cycle.
bool Bench::check_requests(bool continuation) {
    char text[200];
    const bool hold_break = core_prev_paused_ && !continuation;
    const bool armed = expect_armed();
    if (request_open_ && (hold_break || (in.core_req && !continuation))) {
        if (request_illegal_) ++figures.illegal_abandoned;
        request_open_ = false;
    }
    if (in.core_req && !continuation) {
        request_open_ = true;
        request_window_ = !hold_break && !drop_pending_ && legal_enables(in.core_we) &&
                          !is_aliased(params, in.core_addr) &&
                          !protected_hit(params, in.core_addr, in.core_we, armed) &&
                          window_hit(params, windows, in.core_addr, in.core_we);
        request_illegal_ = !legal_enables(in.core_we);
        request_code_ = (hold_break || drop_pending_) ? kFaultProtocol
                                                      : classify_code(params, in.core_addr, in.core_we, armed, windows);
        if (window_of(params, in.core_addr) != 0) ++figures.core_class[kCorePeriph];
        else if (is_aliased(params, in.core_addr)) ++figures.core_class[kCoreAlias];
        else if (protected_hit(params, in.core_addr, in.core_we, armed)) ++figures.core_class[kCoreProtected];
        else ++figures.core_class[kCoreRam];
    }
    if (out.core_grant) {
        if (!request_open_) return fail("s_core_grant for a request that was already completed");
        ObservedRecord rec;
        rec.cycle = cycle;
        rec.addr = in.core_addr;
        rec.we = in.core_we;
        rec.wdata = in.core_wdata;
        rec.timed_out = !out.mem_req;
        rec.code = request_code_ == kFaultNone && rec.timed_out ? kFaultTimeout : request_code_;
        if (!rec.timed_out) count_event(cycle, kCntCoreGrant);
        else count_event(cycle, kCntAbort);
        if (rec.we != 0 && request_code_ >= kFaultProtocol && request_code_ <= kFaultProtected) {
            count_event(cycle, kCntBlocked);
        }
        if (on_record) on_record(rec);
        const uint8_t want_we = request_code_ == kFaultNone ? in.core_we : 0;
        if (out.mem_req && out.mem_we != want_we) {
            std::snprintf(text, sizeof text,
                          "m_mem_we 0x%x in the completing cycle of a core request with enables 0x%x and "
                          "check code %d, expected 0x%x", out.mem_we, in.core_we, request_code_, want_we);
            return fail(text);
        }
        ++figures.code_completed[request_code_];
        if (request_window_) ++figures.window_core_blocked;
        if (request_illegal_) {
            ++figures.illegal_completed;
            if (!out.mem_req || out.mem_we == 0) ++figures.illegal_blocked;
        }
        request_open_ = false;
    }
    if (in.core_req) drop_pending_ = false;
    else if (hold_break) drop_pending_ = true;

    // Bring-up: the response of this cycle first, then an accept of this cycle.
    if (out.dbg_rvalid) {
        if (dbg_expect_.empty()) return fail("s_dbg_rvalid with no accepted request");
        const DbgExpect want = dbg_expect_.front();
        dbg_expect_.pop_front();
        const bool ok = want.memory ? (out.dbg_rresp == kRespOkay || out.dbg_rresp == kRespTimeout)
                                    : out.dbg_rresp == want.resp;
        if (!ok) {
            std::snprintf(text, sizeof text, "s_dbg_rresp %u, expected %d from the decision table",
                          out.dbg_rresp, want.resp);
            return fail(text);
        }
        if (want.memory && cycle >= 2) {
            ObservedRecord rec;
            rec.cycle = cycle - 2;
            rec.owner_dbg = true;
            rec.addr = want.addr;
            rec.we = want.we;
            rec.wdata = want.wdata;
            rec.timed_out = out.dbg_rresp == kRespTimeout;
            rec.code = rec.timed_out ? kFaultTimeout : kFaultNone;
            count_event(rec.cycle, kCntDbgAccess);
            if (rec.timed_out) count_event(rec.cycle, kCntAbort);
            if (on_record) on_record(rec);
        }
        if (want.window_write && out.dbg_rresp == kRespBlocked) ++figures.window_dbg_refused;
        if (want.illegal_ram) ++figures.dbg_illegal_answered;
        if (want.illegal_ram && out.dbg_rresp == kRespBlocked) ++figures.dbg_illegal_blocked;
        if (want.protected_write && out.dbg_rresp == kRespBlocked) ++figures.dbg_protected_blocked;
    }
    if (in.dbg_req && out.dbg_grant) {
        const uint32_t addr = in.dbg_addr & addr_mask(params);
        const uint8_t we = in.dbg_we & 0xF;
        DbgExpect want;
        want.resp = expected_resp(params, addr, we, armed, windows);
        want.memory = window_of(params, addr) == 0 && want.resp == kRespOkay;
        want.addr = addr;
        want.we = we;
        want.window_write = legal_enables(we) && !is_aliased(params, addr) &&
                            !protected_hit(params, addr, we, armed) && window_hit(params, windows, addr, we);
        want.wdata = in.dbg_wdata;
        // A register write takes effect at the edge ending its slot cycle.
        if (window_of(params, addr) == 7 && want.resp == kRespOkay && we == 0xF) {
            reg_write_pending_ = true;
            reg_write_cycle_ = cycle + 1;
            reg_write_offset_ = addr & 0xFF;
            reg_write_data_ = in.dbg_wdata;
        }
        want.illegal_ram = window_of(params, addr) == 0 && !legal_enables(we);
        if (want.illegal_ram) ++figures.dbg_illegal_presented;
        const uint32_t window = window_of(params, addr);
        if (want.resp == kRespOkay && window == 7 && we == 0 && (addr & 0xFF) >= kRegTraceBase) {
            ++figures.dbg_trace_reads;
        }
        if (window == 7) ++figures.dbg_class[kDbgRegs];
        else if (window != 0) ++figures.dbg_class[kDbgOther];
        else if (is_aliased(params, addr)) ++figures.dbg_class[kDbgAlias];
        else if (protected_hit(params, addr, we, armed)) {
            ++figures.dbg_class[kDbgProtected];
            want.protected_write = legal_enables(we);
        } else ++figures.dbg_class[kDbgRam];
        dbg_expect_.push_back(want);
    }
    return true;
}

bool Bench::step() {
    if (failed()) return false;
    in = KgInputs();
    in.rst = rst;
    in.boot_done = boot_done;
    // Registered outputs of this cycle, for the bring-up host's issue rule.
    const bool response_now = response_next_ && !rst;
    dbg.prepare(cycle, response_now);
    const CoreRequest creq = core->request();
    in.core_req = creq.valid;
    in.core_addr = creq.addr & addr_mask(params);
    in.core_we = creq.we & 0xF;
    in.core_wdata = creq.wdata;
    dbg.request(in);
    in.mem_rdata = mem.rdata();
    in.mem_grant = false;
    KgOutputs first = dut_->eval(in);
    in.mem_grant = mem.grant(first.mem_req, first.mem_addr, first.mem_we, first.mem_wdata);
    if (grant_hook) {
        const int forced = grant_hook(first);
        if (forced >= 0) in.mem_grant = forced != 0;
    }
    // Before the first reset edge the guard's state is arbitrary; the memory system is
    // held in the same power-on reset and performs nothing.
    if (!compare_on_) in.mem_grant = false;
    out = dut_->eval(in);
    model_out = model.eval(in);
    // Bring-up port: the grant is low while rst is high, from the first reset cycle on
    // (nothing is accepted at a reset edge).
    if (rst && out.dbg_grant) return fail("s_dbg_grant high while rst is high");
    if (compare_on_ && !compare(model_out, out)) return false;
    if (compare_on_ && !check_invariants()) return false;
    if (first.mem_req != out.mem_req || first.mem_addr != out.mem_addr ||
        first.mem_we != out.mem_we) {
        return fail("m_mem_req/addr/we changed with m_mem_grant");
    }

    // Figures, from the design's outputs.
    if (!rst) {
        // A paused write holds its data too; a paused read's data is not compared.
        const bool same_place = core_prev_paused_ && in.core_req && core_prev_.addr == in.core_addr &&
                                core_prev_.we == in.core_we;
        const bool data_held = core_prev_.we == 0 || core_prev_.wdata == in.core_wdata;
        const bool continuation = same_place && data_held;
        const bool data_break = compare_on_ && same_place && !data_held;
        if (data_break) ++figures.core_write_data_breaks;
        if (compare_on_ && same_place && core_prev_.we == 0 && core_prev_.wdata != in.core_wdata) {
            ++figures.core_read_data_changes;
        }
        if (compare_on_ && !check_requests(continuation)) return false;
        if (in.core_req && !continuation) {
            ++figures.core_requests;
            figures.core_we_seen |= 1u << in.core_we;
            if (!legal_enables(in.core_we)) ++figures.illegal_presented;
            leak_counted_ = false;
        }
        // Leaked: any lane of the illegal pattern on m_mem_we, not only the whole pattern, in
        // a cycle where the port does not carry the bring-up's accepted RAM access (whose
        // legal enables may share lanes with the paused core's pattern).
        const DbgAccess* dbg_outstanding = dbg.outstanding();
        const bool dbg_on_port = dbg_outstanding && in_ram_window(params, dbg_outstanding->addr & addr_mask(params)) &&
                                 out.mem_addr == (dbg_outstanding->addr & addr_mask(params)) &&
                                 out.mem_we == (dbg_outstanding->we & 0xF) && out.mem_wdata == dbg_outstanding->wdata;
        const uint8_t leaked_lanes = out.mem_req && !dbg_on_port ? uint8_t(out.mem_we & in.core_we & 0xF) : 0;
        // The changed write of a data break goes out with enables zero in that cycle.
        if (data_break && out.mem_req && !dbg_on_port && out.mem_we != 0) {
            return fail("a paused write's changed data went out with enables on the memory port");
        }
        if (in.core_req && !legal_enables(in.core_we) && leaked_lanes) {
            figures.illegal_lanes_leaked += __builtin_popcount(leaked_lanes);
            ++figures.illegal_leak_cycles;
            if (!leak_counted_) ++figures.illegal_requests_leaked;
            leak_counted_ = true;
        }
        if (out.mem_req && !legal_enables(out.mem_we)) ++figures.illegal_mem_cycles;
        if (out.core_pause) ++figures.core_pause_cycles;
        if (compare_on_ && out.core_pause) count_event(cycle, kCntCorePause);
        const CycleRun now{ungranted_run_, timeout_limit, limit_prev_};
        run_history_.push_back(now);
        // The watchdog rule on the harness's own count and limit: the port request is
        // dropped once the count reaches the limit in force.
        if (compare_on_ && out.mem_req && ungranted_run_ >= timeout_limit) {
            char text[120];
            std::snprintf(text, sizeof text, "m_mem_req high after %llu un-granted cycles, timeout limit %u",
                          (unsigned long long)ungranted_run_, timeout_limit);
            return fail(text);
        }
        if (out.core_grant && !out.mem_req) {
            ++figures.core_aborts;
            record_abort(now);
        }
        if (out.dbg_rvalid && out.dbg_rresp == kRespTimeout && run_history_.size() >= 3) {
            ++figures.dbg_aborts;
            record_abort(run_history_[run_history_.size() - 3]);
        }
        if (run_history_.size() > 16) run_history_.erase(run_history_.begin());
    }
    dbg.observe(cycle, out.dbg_rvalid && !rst, out.dbg_rdata, out.dbg_rresp, out.dbg_grant && !rst,
                out.core_pause);
    if (!dbg.error.empty()) return fail(dbg.error);

    // Clock edge.
    dut_->edge();
    model.step(in);
    if (model_out.mem_req && in.mem_grant && model_out.mem_we &&
        in_ram_window(params, model_out.mem_addr)) {
        uint32_t& word = shadow[ram_index(params, model_out.mem_addr)];
        for (int lane = 0; lane < 4; ++lane) {
            if (model_out.mem_we & (1u << lane)) {
                word = (word & ~(0xFFu << (8 * lane))) | (model_out.mem_wdata & (0xFFu << (8 * lane)));
            }
        }
    }
    mem.edge(out.mem_req, out.mem_addr, out.mem_we, out.mem_wdata, in.mem_grant);
    core_prev_paused_ = in.core_req && !out.core_grant;
    core_prev_ = creq;
    core_prev_.addr = in.core_addr;
    core_prev_.we = in.core_we;
    ungranted_run_ = (out.mem_req && !in.mem_grant) ? ungranted_run_ + 1 : 0;
    if (!rst && boot_done && arm_edge_ < 0) arm_edge_ = int64_t(cycle);
    limit_prev_ = timeout_limit;
    if (!rst && reg_write_pending_ && reg_write_cycle_ == cycle) {
        apply_register_write(reg_write_offset_, reg_write_data_);
        reg_write_pending_ = false;
    }
    if (rst) {
        reset_registers();
        for (uint64_t& count : events) count = 0;
        arm_edge_ = -1;
        drop_pending_ = false;
        if (compare_on_ && request_open_ && request_illegal_) ++figures.illegal_abandoned;
        request_open_ = false;
        dbg_expect_.clear();
        compare_on_ = true;
        reset_drivers();
        core_prev_paused_ = false;
        ungranted_run_ = 0;
        run_history_.clear();
    } else {
        core->edge(out.core_grant, out.core_rdata);
    }
    ++cycle;
    // Registered outputs after the edge, for the next cycle's issue rule.
    KgInputs hold = in;
    hold.core_req = false;
    hold.dbg_req = false;
    hold.mem_grant = false;
    response_next_ = dut_->eval(hold).dbg_rvalid;
    return true;
}

bool Bench::run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; ++i) {
        if (!step()) return false;
    }
    return true;
}

}  // namespace tb
