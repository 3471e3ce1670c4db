// System bench of kite_subsys: clk and tck edges in time order, the environment answering
// the design's requests, and the composed model compared at every port in every cycle.
#include "kss_bench.h"

#include <cstdio>
#include <cstdlib>
#include <sstream>

#include "Vkite_subsys.h"
#include "ks_code.h"
#include "verilated.h"

namespace kss {

int g_rand_reset = 2;
uint64_t g_seed = 0;

namespace {

constexpr int64_t kClkPeriod = 20000;   // ps, 50 MHz
constexpr int64_t kTckPeriod = 80000;   // clk / 4, the specification's fastest TCK
constexpr int64_t kTckHigh = 40000;
constexpr int64_t kTckPhase = 3000;
constexpr uint32_t kInsnSysctl = 0x0B;
constexpr int kLenSysctl = 16;
constexpr int kLenStatus32 = 32;

Params build_params() {
    Params params;
    params.ram_bytes_log2 = KSS_RAM_BYTES_LOG2;
    params.timeout = KSS_TIMEOUT;
    params.ext_irq_w = KSS_EXT_IRQ_W;
    params.delay = KSS_DELAY;
    return params;
}

}  // namespace

// ---- peripheral on m_sys_* ----

bool SysPeripheral::grant(bool req) {
    if (!req || stuck) return false;
    if (!presenting_) return latency_ == 0 ? true : false;
    return wait_ >= latency_;
}

void SysPeripheral::edge(bool req, uint32_t addr, uint8_t we, uint32_t wdata, bool granted) {
    rdata_ = rng.u32();   // no data phase: garbage the decode must not pass on
    if (req && granted) {
        ++accesses;
        if (we == 0) {
            const auto it = mem.find(addr);
            rdata_ = it == mem.end() ? (addr * 0x9E3779B1u) : it->second;
        } else {
            uint32_t value = mem.count(addr) ? mem[addr] : (addr * 0x9E3779B1u);
            for (int lane = 0; lane < 4; ++lane) {
                if ((we >> lane) & 1) value = (value & ~(0xFFu << (8 * lane))) | (wdata & (0xFFu << (8 * lane)));
            }
            mem[addr] = value;
            if (addr == kAckWord) acked |= (wdata >> 8) & 0xFFu;
        }
        presenting_ = false;
        request_cycles = 0;
        latency_ = rng.range(wait_lo, wait_hi);
        wait_ = 0;
        return;
    }
    if (req) {
        presenting_ = true;
        ++wait_;
        ++request_cycles;
    } else {
        // A withdrawn request (the guard's abort): the next one starts afresh.
        presenting_ = false;
        request_cycles = 0;
        wait_ = 0;
    }
}

// ---- APB completer of slot 4 ----

void ApbCompleter::eval(bool psel, bool penable, bool pwrite, uint32_t paddr, bool* pready, bool* pslverr,
                        uint32_t* prdata) {
    *pready = false;
    *pslverr = false;
    *prdata = rng.u32();   // outside the ACCESS phase the bridge must ignore it
    if (!(psel && penable) || stuck) return;
    if (count_ < latency_) return;
    *pready = true;
    *pslverr = paddr >= error_from;
    if (!pwrite) *prdata = *pslverr ? rng.u32() : (mem.count(paddr) ? mem[paddr] : 0xA5000000u | paddr);
}

void ApbCompleter::edge(bool psel, bool penable, bool pwrite, uint32_t paddr, uint32_t pwdata) {
    if (setup_last_ && !(psel && penable)) ++setup_only;
    setup_last_ = psel && !penable;
    if (!psel) {
        if (access_) ++ended_early;
        access_ = false;
        count_ = 0;
        return;
    }
    if (!penable) {
        if (access_) error = "APB: SETUP while a transfer is in its ACCESS phase";
        access_ = true;
        addr_ = paddr;
        count_ = 0;
        latency_ = rng.range(wait_lo, wait_hi);
        return;
    }
    if (!access_) error = "APB: ACCESS without SETUP";
    if (paddr != addr_) error = "APB: PADDR changed in the ACCESS phase";
    bool ready = false, slverr = false;
    uint32_t prdata = 0;
    eval(psel, penable, pwrite, paddr, &ready, &slverr, &prdata);
    if (ready) {
        ++transfers;
        if (pwrite && !slverr) mem[paddr] = pwdata;
        access_ = false;
        count_ = 0;
    } else {
        ++count_;
    }
}

// ---- host sequences ----

void Loader::write(uint32_t word_addr, const std::vector<uint32_t>& words) {
    host.ir_scan(jtag::kInsnAccess);
    host.dr_scan(jtag::access_value(jtag::kOpWrite, 0xF, word_addr, words[0]), jtag::kLenAccess);
    host.idle(jtag::kStreamIdle);
    host.ir_scan(jtag::kInsnStream);
    for (size_t i = 1; i < words.size(); ++i) {
        host.dr_scan(jtag::stream_value(words[i]), jtag::kLenStream);
        host.idle(jtag::kStreamIdle);
    }
}

std::vector<int> Loader::read(uint32_t word_addr, size_t count) {
    std::vector<int> scans;
    host.ir_scan(jtag::kInsnAccess);
    host.dr_scan(jtag::access_value(jtag::kOpRead, 0, word_addr, 0), jtag::kLenAccess);
    host.idle(jtag::kStreamIdle);
    host.ir_scan(jtag::kInsnStream);
    for (size_t i = 1; i < count; ++i) {
        scans.push_back(host.dr_scan(jtag::stream_value(0), jtag::kLenStream));
        host.idle(jtag::kStreamIdle);
    }
    host.ir_scan(jtag::kInsnAccess);
    scans.push_back(host.dr_scan(jtag::access_value(jtag::kOpNone, 0, 0, 0), jtag::kLenAccess));
    return scans;
}

int Loader::access(uint32_t op, uint32_t addr, uint32_t wdata) {
    host.ir_scan(jtag::kInsnAccess);
    const int scan =
        host.dr_scan(jtag::access_value(op, op == jtag::kOpWrite ? 0xF : 0, addr, wdata), jtag::kLenAccess);
    host.idle(jtag::kStreamIdle);
    return scan;
}

int Loader::poll() {
    host.ir_scan(jtag::kInsnAccess);
    return host.dr_scan(jtag::access_value(jtag::kOpNone, 0, 0, 0), jtag::kLenAccess);
}

int Loader::status() {
    host.ir_scan(jtag::kInsnStatus);
    return host.dr_scan(0, kLenStatus32);
}

int Loader::clear_overrun() {
    host.ir_scan(jtag::kInsnStatus);
    return host.dr_scan(jtag::u128(1), kLenStatus32);
}

int Loader::sysctl(bool set, bool clear) {
    host.ir_scan(kInsnSysctl);
    const int scan = host.dr_scan(jtag::u128((set ? 1u : 0u) | (clear ? 2u : 0u)), kLenSysctl);
    host.idle(2);
    return scan;
}

// ---- bench ----

Bench::Bench(const std::string& name, uint64_t seed)
    : params(build_params()),
      model(params),
      jtag_model(jtag::Params()),
      ram(1u << params.aw(), seed * 31 + 3),
      sys(seed * 7 + 1),
      apb(seed * 13 + 5),
      intended(1u << params.aw(), 0),
      known(1u << params.aw(), 0),
      name_(name),
      context_(new VerilatedContext()) {
    context_->randReset(g_rand_reset);
    context_->randSeed(static_cast<int>((seed * 1000003u + g_seed) & 0x7FFFFFFF));
    top_.reset(new Vkite_subsys(context_.get(), "top"));
    primary.driver.reset(new tb::IdleCore());
    shadow.driver.reset(new tb::IdleCore());
    ram.garbage_grant = true;
    if (const char* from = std::getenv("KSS_TRACE_FROM")) trace_from_ = std::strtoull(from, nullptr, 10);
}

Bench::~Bench() { top_->final(); }

bool Bench::fail(const std::string& why) {
    if (error_.empty()) {
        std::ostringstream text;
        text << name_ << ": FAIL at cycle " << cycle << ": " << why;
        error_ = text.str();
        std::printf("%s\n", error_.c_str());
    }
    return false;
}

void Bench::shadow_later(std::function<void()> action) {
    // With DELAY 0 the shadow runs in the primary's cycle.
    if (params.delay == 0) {
        action();
        return;
    }
    shadow_actions_.emplace_back(cycle + params.delay, std::move(action));
}

void Bench::set_cores(std::function<tb::CoreDriver*()> make) {
    primary.driver.reset(make());
    shadow_later([this, make] { shadow.driver.reset(make()); });
}

uint32_t Bench::ram_data(uint32_t byte_addr) const {
    uint32_t value = 0;
    const uint32_t word = (byte_addr >> 2) & (ram.words() - 1);
    for (int lane = 0; lane < ks::kLanes; ++lane) {
        value |= uint32_t(ks::decode(ram.lane(word, lane)).data) << (8 * lane);
    }
    return value;
}

void Bench::load_word(uint32_t word, uint32_t data) {
    for (int lane = 0; lane < ks::kLanes; ++lane) {
        ram.set_lane(word, lane, ks::encode(static_cast<uint8_t>(data >> (8 * lane))));
    }
    intended[word] = data;
    known[word] = 0xF;
}

int Bench::lane_errors(uint32_t word, int lane) const {
    const uint16_t want_code = ks::encode(static_cast<uint8_t>(intended[word] >> (8 * lane)));
    return __builtin_popcount(uint32_t(ram.lane(word, lane) ^ want_code));
}

void Bench::tck_edge(bool rise) {
    if (rise) {
        const jtag::TckCycle tc = host.queue.front();
        const int state = jtag_model.tap_state();
        const bool shift_known =
            jtag_model.instruction() == jtag::kInsnAccess || jtag_model.instruction() == jtag::kInsnStream;
        if (compare_tdo && compare_on_ && (top_->tdo_oe != jtag_model.tdo_oe() ||
                                           ((state != jtag::kShiftDr || shift_known) && top_->tdo_oe &&
                                            top_->tdo != jtag_model.tdo()))) {
            char text[160];
            std::snprintf(text, sizeof text, "tdo %d tdo_oe %d, model %d %d (%s, instruction 0x%02x)", top_->tdo,
                          top_->tdo_oe, jtag_model.tdo(), jtag_model.tdo_oe(), jtag::tap_name(state),
                          jtag_model.instruction());
            fail(text);
        }
        if (tc.scan >= 0) host.sample(tc.scan, tc.bit, top_->tdo);
        if (jtag_model.instruction() == kInsnSysctl && state == jtag::kShiftDr) {
            sysctl_shift_ = (sysctl_shift_ >> 1) | (uint32_t(tc.tdi) << (kLenSysctl - 1));
        }
        jtag_model.tck_rise(tc.tms, tc.tdi);
        tck_ = true;
        top_->tck = 1;
        top_->eval();
        next_tck_ = now_ + kTckHigh;
        next_tck_rise_ = false;
        return;
    }
    jtag_model.tck_fall();
    tck_ = false;
    top_->tck = 0;
    top_->eval();
    // The core-reset request on the falling edge (kite-jtag specification, "SYSCTL").
    const int state = jtag_model.tap_state();
    if (state == jtag::kTestLogicReset) sysctl_req_ = false;
    if (state == jtag::kUpdateDr && jtag_model.instruction() == kInsnSysctl) {
        const bool set = sysctl_shift_ & 1u, clear = (sysctl_shift_ >> 1) & 1u;
        if (set && !clear) sysctl_req_ = true;
        if (clear && !set) sysctl_req_ = false;
    }
    host.queue.pop_front();
    if (host.queue.empty()) {
        tck_running_ = false;
    } else {
        tms_ = host.queue.front().tms;
        tdi_ = host.queue.front().tdi;
        top_->tms = tms_;
        top_->tdi = tdi_;
        next_tck_ = now_ - kTckHigh + kTckPeriod;
        next_tck_rise_ = true;
    }
}

bool Bench::start() {
    compare_on_ = false;
    const bool compare_tdo_wanted = compare_tdo;
    compare_tdo = false;
    // Simulated asynchronous resets act on an edge: a TAP reset already high in the random
    // initial state clears nothing, so the checkers judge the design from the end of this
    // sequence, when both sides have been reset (as the loader's own bench does).
    context_->assertOn(false);
    rst = true;
    top_->trst_n = 1;
    top_->tck = 0;
    top_->tms = 1;
    top_->tdi = 0;
    top_->clk = 0;
    top_->eval();
    // TRST* falls after time zero, so the asynchronous reset sees its edge.
    trst_n_ = false;
    jtag_model.trst(false);
    sysctl_req_ = false;
    top_->trst_n = 0;
    top_->eval();
    host.state = jtag::kTestLogicReset;
    host.reset_tap(2);
    if (!run_host()) return false;
    if (!run(3)) return false;
    trst_n_ = true;
    jtag_model.trst(true);
    top_->trst_n = 1;
    rst = false;
    if (!run(2)) return false;
    context_->assertOn(true);
    host.state = jtag::kTestLogicReset;
    host.reset_tap(5);
    if (!run_host()) return false;
    compare_tdo = compare_tdo_wanted;
    return true;
}

bool Bench::start_single_reset() {
    compare_on_ = false;
    compare_tdo = false;
    context_->assertOn(false);
    top_->trst_n = 1;
    top_->tck = 0;
    top_->tms = 1;
    top_->tdi = 0;
    top_->clk = 0;
    top_->eval();
    trst_n_ = false;
    jtag_model.trst(false);
    sysctl_req_ = false;
    top_->trst_n = 0;
    top_->eval();
    rst = false;
    if (!run(2)) return false;
    rst = true;
    if (!run(1)) return false;
    context_->assertOn(true);
    rst = false;
    return true;
}

bool Bench::run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; ++i) {
        if (!step()) return false;
    }
    return true;
}

bool Bench::run_until(uint64_t limit, const std::function<bool()>& until, const std::string& what) {
    for (uint64_t i = 0; i < limit; ++i) {
        if (!step()) return false;
        if (until()) return true;
    }
    return fail("timed out waiting for " + what);
}

bool Bench::run_host(uint64_t limit) {
    for (uint64_t i = 0; i < limit; ++i) {
        if (host.queue.empty() && !tck_running_) return !failed();
        if (!step()) return false;
    }
    return fail("host sequence did not finish");
}

// One line per cycle from the cycle named by KSS_TRACE_FROM: ports that locate a failure.
void Bench::print_cycle() const {
    std::printf("cycle %llu rst %d core_rst %d | core %d %08x %x | shd %d %08x %x | grant %d pause %d rdata %08x | "
                "ram %d %03x %x g%d | sys %d %08x g%d | apb %d %d %03x | pair %d%d\n",
                (unsigned long long)cycle, rst, int(top_->core_rst), in_.core_req, in_.core_addr, in_.core_we,
                in_.shd.req, in_.shd.addr, in_.shd.we, int(top_->s_core_grant), int(top_->s_core_pause),
                unsigned(top_->s_core_rdata), int(top_->m_ram_req), unsigned(top_->m_ram_addr), unsigned(top_->m_ram_we),
                int(in_.ram_grant), int(top_->m_sys_req), unsigned(top_->m_sys_addr), int(in_.sys_grant),
                int(top_->m_apb_psel), int(top_->m_apb_penable), unsigned(top_->m_apb_paddr),
                int(top_->lockstep_error_p), int(top_->lockstep_error_n));
}

bool Bench::compare(const Outputs& want_out) {
    std::ostringstream diff;
    auto field = [&](const char* name, uint64_t expected, uint64_t actual) {
        if (expected != actual) diff << " " << name << " model 0x" << std::hex << expected << " design 0x" << actual << std::dec;
    };
    field("s_core_grant", want_out.core_grant, top_->s_core_grant);
    field("s_core_pause", want_out.core_pause, top_->s_core_pause);
    if (want_out.rdata_known) field("s_core_rdata", want_out.core_rdata, top_->s_core_rdata);
    else ++figures.unknown_rdata_cycles;
    field("core_irq", want_out.core_irq, top_->core_irq);
    field("core_rst", want_out.core_rst, top_->core_rst);
    field("shd_in", want_out.shd_in, top_->shd_in);
    field("m_ram_req", want_out.ram_req, top_->m_ram_req);
    if (want_out.ram_req) {
        field("m_ram_addr", want_out.ram_addr, top_->m_ram_addr);
        field("m_ram_we", want_out.ram_we, top_->m_ram_we);
        if (want_out.ram_we) field("m_ram_wdata", want_out.ram_wdata, top_->m_ram_wdata);
    }
    field("m_sys_req", want_out.sys_req, top_->m_sys_req);
    field("m_sys_addr", want_out.sys_addr, top_->m_sys_addr);
    field("m_sys_we", want_out.sys_we, top_->m_sys_we);
    field("m_sys_wdata", want_out.sys_wdata, top_->m_sys_wdata);
    field("m_apb_psel", want_out.apb_psel, top_->m_apb_psel);
    field("m_apb_penable", want_out.apb_penable, top_->m_apb_penable);
    if (want_out.apb_psel) {
        field("m_apb_pwrite", want_out.apb_pwrite, top_->m_apb_pwrite);
        field("m_apb_paddr", want_out.apb_paddr, top_->m_apb_paddr);
        if (want_out.apb_pwrite) field("m_apb_pwdata", want_out.apb_pwdata, top_->m_apb_pwdata);
    }
    field("lockstep_error_p", want_out.error_p, top_->lockstep_error_p);
    field("lockstep_error_n", want_out.error_n, top_->lockstep_error_n);
    field("fault", want_out.fault, top_->fault);
    field("fault_code", want_out.fault_code, top_->fault_code);
    field("trace_frozen", want_out.trace_frozen, top_->trace_frozen);
    field("init_done", want_out.init_done, top_->init_done);
    if (!diff.str().empty()) {
        std::ostringstream where;
        where << " (guard m_mem_req " << want_out.mem_req << " addr 0x" << std::hex << want_out.mem_addr << " we 0x"
              << unsigned(want_out.mem_we) << " grant " << want_out.mem_grant << std::dec << ", bridge "
              << int(want_out.bridge) << ", core req " << core_req.valid << " addr 0x" << std::hex << core_req.addr
              << std::dec << ")";
        return fail("outputs differ:" + diff.str() + where.str());
    }
    ++figures.compared_cycles;
    // The two-rail pair, by its own rule: complementary unless an error is recorded.
    if (!rst) {
        ++figures.rail_cycles;
        if ((top_->lockstep_error_p != top_->lockstep_error_n) == want_out.lockstep_error) {
            return fail("two-rail pair disagrees with the recorded lockstep error");
        }
        if (clean_lockstep && top_->lockstep_error_p == top_->lockstep_error_n) {
            return fail("lockstep error on a run with identical cores");
        }
    }
    return true;
}

void Bench::ram_edge_checks(bool granted, uint32_t word, uint8_t we, uint64_t wdata, const Inputs& in) {
    if (read_dph_ && !in.rst) {
        ce_expected += read_ce_;
        ue_expected += read_ue_;
    }
    read_dph_ = false;
    if (!granted) return;
    if (we != 0) {
        for (int lane = 0; lane < ks::kLanes; ++lane) {
            if (!((we >> lane) & 1)) continue;
            const uint16_t code = ks::lane_of(wdata, lane);
            const uint8_t data = static_cast<uint8_t>(code & 0xFF);
            if (code != ks::encode(data)) fail("a RAM write is not a code word");
            intended[word] = (intended[word] & ~(0xFFu << (8 * lane))) | (uint32_t(data) << (8 * lane));
            known[word] |= static_cast<uint8_t>(1u << lane);
        }
        return;
    }
    read_ce_ = 0;
    read_ue_ = 0;
    for (int lane = 0; lane < ks::kLanes; ++lane) {
        if (!((known[word] >> lane) & 1)) continue;
        const int errors = lane_errors(word, lane);
        if (errors == 1) ++read_ce_;
        if (errors == 2) ++read_ue_;
    }
    read_dph_ = !in.rst;
}

bool Bench::step() {
    if (failed()) return false;
    const int64_t rise_time = (now_ / kClkPeriod + 1) * kClkPeriod;
    if (!tck_running_ && !host.queue.empty()) {
        tck_running_ = true;
        int64_t k = (now_ + kTckHigh - kTckPhase) / kTckPeriod + 1;
        next_tck_ = kTckPhase + k * kTckPeriod;
        next_tck_rise_ = true;
        tms_ = host.queue.front().tms;
        tdi_ = host.queue.front().tdi;
        top_->tms = tms_;
        top_->tdi = tdi_;
    }
    while (tck_running_ && next_tck_ < rise_time) {
        now_ = next_tck_;
        tck_edge(next_tck_rise_);
        if (failed()) return false;
    }
    now_ = rise_time;
    if (!host.error.empty()) return fail(host.error);

    if (on_cycle) on_cycle();
    // Cores: the primary held by core_rst, the shadow by its bundle's reset bit (with DELAY 0
    // a wire from this cycle's rst, so the design sees rst first).
    top_->clk = 0;
    top_->rst = rst;
    top_->eval();
    const uint64_t bundle_start = top_->shd_in;
    const bool primary_in_reset = top_->core_rst;
    shadow_in_reset_ = (bundle_start >> 34) & 1;
    for (CoreSlot* slot : {&primary, &shadow}) {
        auto* iss_core = dynamic_cast<tb::GcdCore*>(slot->driver.get());
        if (iss_core) {
            iss_core->iss.set_interrupt(slot == &primary ? bool(top_->core_irq) : bool((bundle_start >> 33) & 1));
        }
    }
    core_req = primary.request(primary_in_reset);
    const tb::CoreRequest shd_req = shadow.request(shadow_in_reset_);

    in_ = Inputs();
    in_.rst = rst;
    in_.boot_done = boot_done;
    in_.core_req = core_req.valid;
    in_.core_addr = core_req.addr & 0x3FFFFFFFu;
    in_.core_we = core_req.we & 0xF;
    in_.core_wdata = core_req.wdata;
    in_.core_aux = 0;
    in_.shd.req = shd_req.valid != bool(shadow_flip.req);
    in_.shd.addr = (shd_req.addr & 0x3FFFFFFFu) ^ shadow_flip.addr;
    in_.shd.we = (shd_req.we & 0xF) ^ shadow_flip.we;
    in_.shd.wdata = shd_req.wdata ^ shadow_flip.wdata;
    in_.shd.aux = shadow_flip.aux & 0xFF;
    in_.ext_irq = ext_irq & ((1u << params.ext_irq_w) - 1);
    seen_ext = in_.ext_irq;
    in_.ram_rdata = ram.rdata();
    in_.sys_rdata = sys.rdata();
    in_.dbg = jtag_model.master();
    in_.core_rst_req = rst_req_ff2_;

    top_->clk = 0;
    top_->rst = rst;
    top_->boot_done = boot_done;
    top_->s_core_req = in_.core_req;
    top_->s_core_addr_next = in_.core_addr;
    top_->s_core_we_next = in_.core_we;
    top_->s_core_wdata = in_.core_wdata;
    top_->s_core_aux = 0;
    top_->shd_req = in_.shd.req;
    top_->shd_addr_next = in_.shd.addr;
    top_->shd_we_next = in_.shd.we;
    top_->shd_wdata = in_.shd.wdata;
    top_->shd_aux = in_.shd.aux;
    top_->ext_irq = in_.ext_irq;
    top_->m_ram_rdata = in_.ram_rdata;
    top_->m_sys_rdata = in_.sys_rdata;
    top_->m_ram_grant = 0;
    top_->m_sys_grant = 0;
    top_->m_apb_pready = 0;
    top_->m_apb_pslverr = 0;
    top_->m_apb_prdata = 0;
    top_->eval();
    // The environment answers what the design presents (before the first reset edge the
    // state is arbitrary, and nothing is performed).
    bool ram_grant = ram.grant(top_->m_ram_req, top_->m_ram_addr, top_->m_ram_we, top_->m_ram_wdata);
    bool sys_grant = sys.grant(top_->m_sys_req);
    bool pready = false, pslverr = false;
    uint32_t prdata = 0;
    apb.eval(top_->m_apb_psel, top_->m_apb_penable, top_->m_apb_pwrite, top_->m_apb_paddr, &pready, &pslverr, &prdata);
    if (!compare_on_) ram_grant = false;
    in_.ram_grant = ram_grant;
    in_.sys_grant = sys_grant;
    in_.apb_pready = pready;
    in_.apb_pslverr = pslverr;
    in_.apb_prdata = prdata;
    top_->m_ram_grant = ram_grant;
    top_->m_sys_grant = sys_grant;
    top_->m_apb_pready = pready;
    top_->m_apb_pslverr = pslverr;
    top_->m_apb_prdata = prdata;
    top_->eval();

    in_.observed_rdata = top_->s_core_rdata;
    want = model.eval(in_);
    seen.core_grant = top_->s_core_grant;
    seen.core_pause = top_->s_core_pause;
    seen.core_rdata = top_->s_core_rdata;
    seen.core_irq = top_->core_irq;
    seen.core_rst = top_->core_rst;
    seen.sys_req = top_->m_sys_req;
    seen.sys_addr = top_->m_sys_addr;
    seen.sys_we = top_->m_sys_we;
    seen.apb_psel = top_->m_apb_psel;
    seen.apb_penable = top_->m_apb_penable;
    seen.error_p = top_->lockstep_error_p;
    seen.error_n = top_->lockstep_error_n;
    seen.fault = top_->fault;
    seen.fault_code = top_->fault_code;
    seen.trace_frozen = top_->trace_frozen;
    seen.init_done = top_->init_done;
    seen.ram_req = top_->m_ram_req;
    seen.ram_addr = top_->m_ram_addr;
    seen.ram_we = top_->m_ram_we;
    seen.ram_grant = ram_grant;
    seen.core_rst_req = in_.core_rst_req;
    seen.dbg_req = in_.dbg.req;
    seen.shd_in = top_->shd_in;
    if (trace_from_ && cycle >= trace_from_) print_cycle();
    if (compare_on_ && !compare(want)) return false;
    if (!apb.error.empty() && compare_on_) return fail(apb.error);

    if (core_req.valid && seen.core_grant && ((in_.core_addr >> 27) & 7u) == 0) ++figures.ram_core_accesses;

    // Clock edge.
    const uint64_t bundle = top_->shd_in;
    const bool ram_req = top_->m_ram_req;
    const uint32_t ram_word = top_->m_ram_addr;
    const uint8_t ram_we = top_->m_ram_we;
    const uint64_t ram_wdata = top_->m_ram_wdata;
    const bool sys_req = top_->m_sys_req;
    const uint32_t sys_addr = top_->m_sys_addr;
    const uint8_t sys_we = top_->m_sys_we;
    const uint32_t sys_wdata = top_->m_sys_wdata;
    const bool psel = top_->m_apb_psel, penable = top_->m_apb_penable, pwrite = top_->m_apb_pwrite;
    const uint32_t paddr = top_->m_apb_paddr, pwdata = top_->m_apb_pwdata;
    const bool core_grant = top_->s_core_grant;
    const uint32_t core_rdata = top_->s_core_rdata;
    const bool shd_pause = (bundle >> 32) & 1;
    const uint32_t shd_rdata = static_cast<uint32_t>(bundle & 0xFFFFFFFFu);

    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    top_->clk = 0;
    top_->eval();
    model.step(in_);
    if (want.dbg_rvalid && !rst) dbg_answers.push_back({want.dbg_rdata, want.dbg_rresp});
    jtag_model.clk_rise(rst, want.dbg_grant, want.dbg_rvalid, want.dbg_rdata, want.dbg_rresp);
    if (compare_on_) ram_edge_checks(ram_req && ram_grant, ram_word, ram_we, ram_wdata, in_);
    ram.edge(ram_req, ram_word, ram_we, ram_wdata, ram_grant && compare_on_);
    sys.edge(sys_req, sys_addr, sys_we, sys_wdata, sys_grant);
    if (sys.acked) {
        ext_irq &= ~sys.acked;
        sys.acked = 0;
    }
    apb.edge(psel, penable, pwrite, paddr, pwdata);
    if (primary.driver) {
        if (primary_in_reset) primary.driver->on_reset();
        else primary.driver->edge(core_grant, core_rdata);
    }
    if (shadow.driver) {
        if (shadow_in_reset_) shadow.driver->on_reset();
        else shadow.driver->edge(shd_req.valid && !shd_pause, shd_rdata);
    }
    rst_req_ff2_ = rst_req_ff1_;
    rst_req_ff1_ = sysctl_req_;
    if (rst) compare_on_ = true;
    ++cycle;
    shadow_flip = kl::CoreOut();
    while (!shadow_actions_.empty() && shadow_actions_.front().first <= cycle) {
        auto action = std::move(shadow_actions_.front().second);
        shadow_actions_.pop_front();
        action();
    }
    if (after_edge) after_edge();
    return !failed();
}

}  // namespace kss
