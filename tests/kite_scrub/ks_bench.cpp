// Bench cycle loop. Order in a cycle: master, APB and RAM read data in; eval; RAM grant from
// m_ram_req/addr/we/wdata; eval; compare with the model and check the port; clock edge on
// the design, the model, the RAM and the drivers.
#include "ks_bench.h"

#include <cstdio>
#include <sstream>

#ifndef HARNESS_MODEL_ONLY
#include "Vkite_scrub.h"
#include "verilated.h"
#endif

namespace ks {

RunOptions g_run_options;
int g_figure_failures = 0;

void figure(const char* name, double value, const char* unit, bool pass) {
    std::printf("FIGURE %-58s %14.3f %-8s %s\n", name, value, unit, pass ? "PASS" : "FAIL");
    if (!pass) ++g_figure_failures;
}

#ifndef HARNESS_MODEL_ONLY
class Dut {
public:
    Dut(uint64_t seed, bool random_init) : context_(new VerilatedContext()) {
        context_->randReset(random_init ? g_run_options.rand_reset : 0);
        context_->randSeed(static_cast<int>((seed * 1000003u + g_run_options.seed) & 0x7FFFFFFF));
        top_.reset(new Vkite_scrub(context_.get(), "top"));
        top_->clk = 0;
    }
    ~Dut() { top_->final(); }
    Outputs eval(const Inputs& in) {
        top_->clk = 0;
        top_->rst = in.rst;
        top_->s_mem_req = in.mem_req;
        top_->s_mem_addr = in.mem_addr;
        top_->s_mem_we = in.mem_we;
        top_->s_mem_wdata = in.mem_wdata;
        top_->m_ram_grant = in.ram_grant;
        top_->m_ram_rdata = in.ram_rdata;
        top_->s_apb_psel = in.psel;
        top_->s_apb_penable = in.penable;
        top_->s_apb_pwrite = in.pwrite;
        top_->s_apb_paddr = in.paddr;
        top_->s_apb_pwdata = in.pwdata;
        top_->eval();
        Outputs out;
        out.mem_grant = top_->s_mem_grant;
        out.mem_rdata = top_->s_mem_rdata;
        out.mem_rerr = top_->s_mem_rerr;
        out.ram_req = top_->m_ram_req;
        out.ram_addr = top_->m_ram_addr;
        out.ram_we = top_->m_ram_we;
        out.ram_wdata = top_->m_ram_wdata;
        out.init_done = top_->init_done;
        out.irq_uncorrectable = top_->irq_uncorrectable;
        out.irq_correctable = top_->irq_correctable;
        out.irq_pass = top_->irq_pass;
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
    std::unique_ptr<Vkite_scrub> top_;
};
#else
// Model-only build: a second model instance stands in for the design, so the bench, the
// drivers and the figures run before the RTL exists.
class Dut {
public:
    Dut(uint64_t, bool) : model_(harness_params()) {}
    Outputs eval(const Inputs& in) { in_ = in; return model_.eval(in); }
    void edge() { model_.step(in_); }

private:
    Model model_;
    Inputs in_;
};
#endif

// ---------------------------------------------------------------------------------------------
// Drivers.

RandomMaster::RandomMaster(const Params& params, const RandomMasterConfig& cfg, uint64_t seed)
    : config(cfg), params_(params), rng_(seed) {
    if (config.word_hi == 0) config.word_hi = params_.words() - 1;
    fresh();
}

void RandomMaster::fresh() {
    current_ = MasterRequest();
    current_.addr = rng_.u32();
    current_.we = static_cast<uint8_t>(rng_.u32() & 0xF);
    current_.wdata = rng_.u32();
    if (rng_.chance(config.p_gap)) return;
    current_.valid = true;
    current_.addr = rng_.range(config.word_lo, config.word_hi);
    current_.we = rng_.chance(config.p_read) ? 0 : static_cast<uint8_t>(rng_.range(1, 15));
    ++requests;
}

void RandomMaster::edge(bool grant, uint32_t) {
    if (!current_.valid || grant) {
        fresh();
        return;
    }
    if (config.p_withdraw > 0 && rng_.chance(config.p_withdraw)) {
        ++withdrawn;
        current_.valid = false;
    } else if (config.p_change > 0 && rng_.chance(config.p_change)) {
        ++changed;
        switch (rng_.range(0, 2)) {
        case 0: current_.addr = rng_.range(config.word_lo, config.word_hi); break;
        case 1: current_.we = static_cast<uint8_t>(rng_.range(0, 15)); break;
        default: current_.wdata = rng_.u32(); break;
        }
    }
}

MasterRequest DirectedMaster::request() {
    if (queue.empty()) return MasterRequest();
    const DirectedAccess& head = queue.front();
    if (head.gap > 0) return MasterRequest();
    MasterRequest req = head.req;
    if (head.withdraw_after >= 0 && paused > uint32_t(head.withdraw_after)) req.valid = false;
    return req;
}

void DirectedMaster::edge(bool grant, uint32_t rdata) {
    if (dphase_) {
        if (dphase_done_) dphase_done_(rdata);
        dphase_ = false;
    }
    if (queue.empty()) return;
    DirectedAccess& head = queue.front();
    if (head.gap > 0) {
        --head.gap;
        return;
    }
    const MasterRequest req = request();
    if (!req.valid) {
        queue.pop_front();
        ++withdrawn;
        paused = 0;
        return;
    }
    if (grant) {
        if (req.we == 0) {
            dphase_ = true;
            dphase_done_ = head.done;
        }
        queue.pop_front();
        ++completed;
        paused = 0;
        return;
    }
    ++paused;
}

namespace {
const uint32_t kPollOffsets[] = {0x000, 0x004, 0x008, 0x00C, 0x010, 0x014, 0x018, 0x01C, 0x020,
                                 0x024, 0x028, 0x02C, 0x030, 0x034, 0x038, 0x03C, 0x040, 0x044,
                                 0x048, 0x04C, 0x042, 0x015, 0x100, 0xFFC};
}

void ApbHost::drive(Inputs& in) {
    in.psel = false;
    in.penable = false;
    in.pwrite = false;
    in.paddr = 0;
    in.pwdata = 0;
    if (in.rst) {
        // A transfer cut by a reset is lost; nothing starts in a reset cycle.
        phase_ = 0;
        return;
    }
    if (phase_ == 0) {
        if (!queue.empty()) {
            current_ = queue.front();
            queue.pop_front();
            current_polled_ = false;
            phase_ = 1;
        } else if (poll) {
            current_ = ApbOp();
            current_.addr = kPollOffsets[poll_index_];
            poll_index_ = (poll_index_ + 1) % (sizeof kPollOffsets / sizeof kPollOffsets[0]);
            current_polled_ = true;
            phase_ = 1;
        }
    }
    if (phase_ == 0) return;
    in.psel = true;
    in.penable = phase_ == 2;
    in.pwrite = current_.write;
    in.paddr = current_.addr & 0xFFF;
    in.pwdata = current_.write ? current_.wdata : 0;
}

bool ApbHost::access_write(uint32_t& addr, uint32_t& wdata) const {
    if (phase_ != 2 || !current_.write) return false;
    addr = current_.addr;
    wdata = current_.wdata;
    return true;
}

void ApbHost::edge(const Outputs& out) {
    if (phase_ == 1) {
        phase_ = 2;
        return;
    }
    if (phase_ != 2) return;
    phase_ = 0;
    ++transfers;
    if (current_polled_) ++polled_reads;
    // PSLVERR from the offset alone, independently of the model.
    if (out.pslverr != !Model::mapped(current_.addr) && error.empty()) {
        char text[96];
        std::snprintf(text, sizeof text, "PSLVERR %d at offset 0x%03x", out.pslverr, current_.addr);
        error = text;
    }
    if (!out.pready && error.empty()) error = "PREADY low in an access phase";
    if (current_.done) current_.done(out.prdata, out.pslverr);
}

// ---------------------------------------------------------------------------------------------
// Bench.

Bench::Bench(const std::string& name, uint64_t seed, bool random_init)
    : params(harness_params()), model(params), ram(params.words(), seed * 7919 + 11),
      master(new IdleMaster(seed ^ 0xA5A5)), shadow(params.words()), known(params.words()),
      name_(name), dut_(new Dut(seed, random_init)) {
    range_end = params.words() - 1;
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

int Bench::lane_errors(uint32_t word, int lane) const {
    const uint16_t intended = encode(static_cast<uint8_t>(shadow[word] >> (8 * lane)));
    return __builtin_popcount(uint32_t(ram.lane(word, lane) ^ intended));
}

void Bench::load_word(uint32_t word, uint32_t data) {
    for (int lane = 0; lane < kLanes; ++lane) {
        ram.set_lane(word, lane, encode(static_cast<uint8_t>(data >> (8 * lane))));
    }
    shadow[word] = data;
    known[word] = 0xF;
}

bool Bench::all_known() const {
    for (uint8_t lanes : known) {
        if (lanes != 0xF) return false;
    }
    return true;
}

uint64_t Bench::count_error_lanes(int weight) const {
    uint64_t count = 0;
    for (uint32_t word = 0; word < params.words(); ++word) {
        for (int lane = 0; lane < kLanes; ++lane) {
            if (((known[word] >> lane) & 1) && lane_errors(word, lane) == weight) ++count;
        }
    }
    return count;
}

bool Bench::reset(int cycles) {
    rst = true;
    const bool ok = run(cycles);
    rst = false;
    return ok;
}

bool Bench::run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; ++i) {
        if (!step()) return false;
    }
    return true;
}

bool Bench::apb_read(uint32_t addr, uint32_t& value, bool* slverr) {
    bool done = false;
    ApbOp op;
    op.addr = addr;
    op.done = [&](uint32_t rdata, bool err) {
        value = rdata;
        if (slverr) *slverr = err;
        done = true;
    };
    apb.queue.push_back(op);
    return run_until(200, [&] { return done; });
}

bool Bench::apb_write(uint32_t addr, uint32_t value, bool* slverr) {
    bool done = false;
    ApbOp op;
    op.write = true;
    op.addr = addr;
    op.wdata = value;
    op.done = [&](uint32_t, bool err) {
        if (slverr) *slverr = err;
        done = true;
    };
    apb.queue.push_back(op);
    return run_until(200, [&] { return done; });
}

void Bench::apb_write_async(uint32_t addr, uint32_t value) {
    ApbOp op;
    op.write = true;
    op.addr = addr;
    op.wdata = value;
    apb.queue.push_back(op);
}

bool Bench::compare(const Outputs& e, const Outputs& a) {
    std::ostringstream diff;
    auto field = [&](const char* name, uint64_t expected, uint64_t actual) {
        if (expected != actual) {
            diff << " " << name << " model 0x" << std::hex << expected << " design 0x" << actual << std::dec;
        }
    };
    field("s_mem_grant", e.mem_grant, a.mem_grant);
    field("s_mem_rdata", e.mem_rdata, a.mem_rdata);
    field("s_mem_rerr", e.mem_rerr, a.mem_rerr);
    field("m_ram_req", e.ram_req, a.ram_req);
    field("m_ram_addr", e.ram_addr, a.ram_addr);
    field("m_ram_we", e.ram_we, a.ram_we);
    field("m_ram_wdata", e.ram_wdata, a.ram_wdata);
    field("init_done", e.init_done, a.init_done);
    field("irq_uncorrectable", e.irq_uncorrectable, a.irq_uncorrectable);
    field("irq_correctable", e.irq_correctable, a.irq_correctable);
    field("irq_pass", e.irq_pass, a.irq_pass);
    field("s_apb_prdata", e.prdata, a.prdata);
    field("s_apb_pready", e.pready, a.pready);
    field("s_apb_pslverr", e.pslverr, a.pslverr);
    if (diff.str().empty()) return true;
    std::ostringstream why;
    why << "outputs differ (owner " << int(decision.owner) << (decision.locked ? " locked" : "")
        << ", s_mem_req " << in.mem_req << " addr 0x" << std::hex << in.mem_addr << " we 0x"
        << int(in.mem_we) << std::dec << ", m_ram_grant " << in.ram_grant << ", rst " << in.rst << "):"
        << diff.str();
    return fail(why.str());
}

// Port checks of the cycle, from the specification's rules and the shadow, independent of the
// model except where the model's owner tells the bench whose request is on the port.
bool Bench::check_cycle() {
    const uint32_t words_mask = params.words() - 1;
    // Stability of an un-granted request (a reset in between cancels it).
    if (prev_valid_ && prev_req_ && !prev_grant_) {
        const bool same = out.ram_req && out.ram_addr == prev_addr_ && out.ram_we == prev_we_ &&
                          (prev_we_ == 0 || out.ram_wdata == prev_wdata_ || prev_inject_write_);
        const bool withdrawn = !out.ram_req && !in.mem_req;
        // A master that broke its own hold rule is forwarded as it is.
        const bool master_changed = prev_master_owner_ && decision.owner == kOwnerMaster &&
                                    (in.mem_addr != prev_mem_addr_ || in.mem_we != prev_mem_we_ ||
                                     in.mem_wdata != prev_mem_wdata_);
        if (!same && !withdrawn && !master_changed) return fail("m_ram request changed while un-granted");
    }
    if (!out.ram_req && out.ram_we != 0) return fail("m_ram_we not zero without m_ram_req");
    if (out.mem_grant && !(in.mem_req && in.ram_grant)) return fail("s_mem_grant without s_mem_req and m_ram_grant");
    if (!out.pready) return fail("s_apb_pready low");

    // Zero added latency: the master's request on the port is passed unchanged and granted
    // with the RAM's grant, in the same cycle.
    if (in.mem_req) ++figures.master_cycles;
    if (out.mem_grant) ++figures.master_grants;
    if (decision.owner == kOwnerMaster && in.mem_req) {
        bool same = out.ram_req && out.ram_addr == (in.mem_addr & words_mask) && out.ram_we == in.mem_we;
        if (in.mem_we != 0) {
            for (int lane = 0; lane < kLanes; ++lane) {
                if (!((in.mem_we >> lane) & 1)) continue;
                const uint16_t diff = lane_of(out.ram_wdata, lane) ^ encode(static_cast<uint8_t>(in.mem_wdata >> (8 * lane)));
                if (diff != 0 && !(inject_mask != 0 && lane == inject_lane && diff == inject_mask)) same = false;
            }
        }
        if (!same || out.mem_grant != in.ram_grant) {
            ++figures.added_delay;
            return fail("master request not passed through unchanged in its cycle");
        }
    }
    // Data phase of a master read: corrected data and the uncorrectable flags, from the shadow.
    if (dph_expect_) {
        ++figures.master_reads_checked;
        for (int lane = 0; lane < kLanes; ++lane) {
            if (!((dph_known_ >> lane) & 1)) continue;
            const uint32_t got = (out.mem_rdata >> (8 * lane)) & 0xFF;
            const uint32_t want = (dph_data_ >> (8 * lane)) & 0xFF;
            const bool rerr = (out.mem_rerr >> lane) & 1;
            if ((dph_double_ >> lane) & 1) {
                if (!rerr) return fail("double-bit error on a master read not flagged on s_mem_rerr");
                ++figures.master_lanes_flagged;
                continue;
            }
            if (got != want || rerr) {
                ++figures.added_delay;
                return fail("master read data not the intended data in its data phase");
            }
            if ((dph_single_ >> lane) & 1) ++figures.master_lanes_corrected;
        }
    }

    // Pause accounting.
    const bool engine = decision.owner == kOwnerScrub || decision.owner == kOwnerWriteback;
    const bool paused = in.mem_req && !out.mem_grant;
    if (engine && !decision.locked) {
        in_forced_steal_ = in.mem_req;
        pauses_current_forced_ = 0;
        if (in.mem_req) ++figures.forced_steals; else ++figures.idle_steals;
    }
    if (paused) {
        ++figures.master_pauses;
        if (engine) {
            if (in_forced_steal_) ++pauses_current_forced_;
            else ++figures.pauses_after_idle_steal;
        } else if (decision.owner == kOwnerMaster && zero_wait_accounting) {
            ++figures.pauses_unexplained;
        }
    }
    if (engine && in.ram_grant && in_forced_steal_) {
        if (pauses_current_forced_ > figures.max_pauses_per_forced) figures.max_pauses_per_forced = pauses_current_forced_;
    }
    if (zero_wait_accounting) {
        if (engine && !in.ram_grant) return fail("zero-wait RAM did not grant");
        if (figures.pauses_after_idle_steal != 0) return fail("master paused behind an idle-cycle steal");
        if (figures.max_pauses_per_forced > 1) return fail("more than one pause cycle for a forced steal");
        if (figures.pauses_unexplained != 0) return fail("master paused with no steal");
    }
    return true;
}

// At the edge: shadow updates and checks of every granted write, expected errors of every
// granted read, pass intervals.
void Bench::edge_checks() {
    const bool granted = out.ram_req && in.ram_grant;
    const uint32_t word = out.ram_addr % params.words();
    // Data phase of last cycle's read: its errors count only at an edge with rst low.
    if (read_dph_ && !in.rst) {
        figures.ce_expected += read_ce_;
        figures.ue_expected += read_ue_;
    }
    read_dph_ = false;
    dph_expect_ = false;
    if (!granted) return;
    if (out.ram_we != 0) {
        for (int lane = 0; lane < kLanes; ++lane) {
            if (!((out.ram_we >> lane) & 1)) continue;
            const uint16_t code = lane_of(out.ram_wdata, lane);
            if (decision.owner == kOwnerWriteback) {
                ++figures.writebacks;
                // A lane never written holds power-up contents: nothing to compare with.
                if (!((known[word] >> lane) & 1)) continue;
                if (code != encode(static_cast<uint8_t>(shadow[word] >> (8 * lane)))) {
                    char text[160];
                    std::snprintf(text, sizeof text,
                                  "write-back of word 0x%x lane %d writes 0x%04x, intended data 0x%02x "
                                  "(newer master data overwritten or miscorrected)",
                                  word, lane, code, (shadow[word] >> (8 * lane)) & 0xFF);
                    fail(text);
                    return;
                }
                continue;
            }
            if (decision.owner == kOwnerScrub) {
                fail("write enables under a scrub read");
                return;
            }
            const uint8_t data = decision.owner == kOwnerInit ? 0 : static_cast<uint8_t>(in.mem_wdata >> (8 * lane));
            const uint16_t diff = code ^ encode(data);
            if (diff != 0) {
                if (!(inject_mask != 0 && lane == inject_lane && diff == inject_mask)) {
                    fail("write data not the encoded data (and not the armed injection)");
                    return;
                }
                if (!in.rst) {
                    ++inject_taken;
                    inject_mask = 0;
                }
            }
            shadow[word] = (shadow[word] & ~(0xFFu << (8 * lane))) | (uint32_t(data) << (8 * lane));
            known[word] |= static_cast<uint8_t>(1u << lane);
        }
        return;
    }
    // A granted read: the lanes' errors against the intended data.
    read_ce_ = 0;
    read_ue_ = 0;
    uint8_t single = 0, dbl = 0;
    for (int lane = 0; lane < kLanes; ++lane) {
        if (!((known[word] >> lane) & 1)) continue;
        const int errors = lane_errors(word, lane);
        if (errors == 1) {
            ++read_ce_;
            single |= static_cast<uint8_t>(1u << lane);
        } else if (errors == 2) {
            ++read_ue_;
            dbl |= static_cast<uint8_t>(1u << lane);
        }
    }
    read_dph_ = !in.rst;
    if (decision.owner == kOwnerMaster && !in.rst) {
        dph_expect_ = true;
        dph_data_ = shadow[word];
        dph_known_ = known[word];
        dph_single_ = single;
        dph_double_ = dbl;
    }
    if (decision.owner == kOwnerScrub && word == range_end && !in.rst) {
        ++figures.passes;
        if (measure_pass && pass_seen_) {
            const uint64_t cycles = cycle - pass_start_;
            if (cycles > figures.max_pass_cycles) figures.max_pass_cycles = cycles;
        }
        pass_seen_ = measure_pass;
        pass_start_ = cycle;
        cycle_of_last_pass = cycle;
    }
}

bool Bench::step() {
    if (failed()) return false;
    in = Inputs();
    in.rst = rst;
    const MasterRequest req = master->request();
    in.mem_req = req.valid;
    in.mem_addr = req.addr & (params.words() - 1);
    in.mem_we = req.we & 0xF;
    in.mem_wdata = req.wdata;
    apb.drive(in);
    in.ram_rdata = ram.rdata();
    in.ram_grant = false;
    const Outputs first = dut_->eval(in);
    bool grant = ram.grant(first.ram_req, first.ram_addr, first.ram_we, first.ram_wdata);
    if (grant_hook) {
        const int forced = grant_hook(first);
        if (forced >= 0) grant = forced != 0;
    }
    in.ram_grant = grant;
    out = dut_->eval(in);
    if (compare_on_ && (out.ram_req != first.ram_req || out.ram_addr != first.ram_addr ||
                        out.ram_we != first.ram_we || out.ram_wdata != first.ram_wdata)) {
        return fail("m_ram request depends on m_ram_grant in the same cycle");
    }
    const Outputs expected = model.eval(in);
    decision = model.decide(in);
    if (compare_on_) {
        if (!compare(expected, out)) return false;
        if (!check_cycle()) return false;
    }
    if (on_cycle) on_cycle();
    if (failed()) return false;
    uint32_t apb_addr = 0, apb_wdata = 0;
    const bool access_write = apb.access_write(apb_addr, apb_wdata);
    const bool inject_write = access_write && (apb_addr & 0xFFC) == kRegInject;
    dut_->edge();
    if (compare_on_) edge_checks();
    cum_ce_[cycle % 8] = figures.ce_expected;
    cum_ue_[cycle % 8] = figures.ue_expected;
    model.step(in);
    // The bench's own copy of SCRUB_END, from the writes it makes, for its pass figure.
    if (in.rst) range_end = params.words() - 1;
    else if (access_write && (apb_addr & 0xFFC) == kRegScrubEnd) range_end = apb_wdata & (params.words() - 1);
    ram.edge(out.ram_req, out.ram_addr, out.ram_we, out.ram_wdata, in.ram_grant);
    master->edge(out.mem_grant, out.mem_rdata);
    apb.edge(out);
    if (!apb.error.empty()) return fail(apb.error);
    prev_valid_ = compare_on_ && !in.rst;
    prev_req_ = out.ram_req;
    prev_grant_ = in.ram_grant;
    prev_addr_ = out.ram_addr;
    prev_we_ = out.ram_we;
    prev_wdata_ = out.ram_wdata;
    prev_inject_write_ = inject_write;
    prev_master_owner_ = decision.owner == kOwnerMaster;
    prev_mem_addr_ = in.mem_addr;
    prev_mem_we_ = in.mem_we;
    prev_mem_wdata_ = in.mem_wdata;
    if (in.rst) compare_on_ = true;
    ++cycle;
    return !failed();
}

}  // namespace ks
