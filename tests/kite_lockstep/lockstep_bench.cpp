// Block-level bench of kite_lockstep: cores, memory, APB driver and the per-cycle comparison of
// every design output with the reference model.
#include "lockstep_bench.h"

#include <cstdio>
#include <string>

namespace kl_tb {

uint64_t g_seed = 1;

namespace {

uint64_t width_mask(int width) { return width >= 64 ? ~0ull : ((1ull << width) - 1); }

constexpr int kMaxMessages = 20;
constexpr int kInPauseBit = 32;
constexpr int kInIrqBit = 33;
constexpr int kInResetBit = 34;
constexpr int kInBaseW = 35;

}  // namespace

uint64_t mix64(uint64_t value) {
    // splitmix64 finalizer: a fixed bijective mix, identical for both core copies.
    value += 0x9E3779B97F4A7C15ull;
    value = (value ^ (value >> 30)) * 0xBF58476D1CE4E5B9ull;
    value = (value ^ (value >> 27)) * 0x94D049BB133111EBull;
    return value ^ (value >> 31);
}

CoreSide::CoreSide(const kl::Params& params, uint32_t entry, uint64_t idle_key,
                   uint32_t idle_per_256, uint64_t junk_seed)
    : iss(entry), params_(params), idle_key_(idle_key), idle_per_256_(idle_per_256),
      junk_(junk_seed) {}

uint32_t CoreSide::aux_value() const {
    // Further core outputs: a function of the core's own state and of every input bit it
    // received beyond read data and pause, so a fault of the input delay line shows here.
    const uint64_t retired = iss.executed() - executed_base_;
    const uint64_t pc = retired ? iss.last_pc() : 0;
    const uint64_t value = mix64(since_reset * 0x100000001B3ull ^ retired << 20 ^ pc ^ input_state_);
    return uint32_t(value & width_mask(params_.aux_w));
}

void CoreSide::present() {
    const tb::CoreRequest& request = iss.request();
    const bool idle = (mix64(idle_key_ ^ since_reset) & 0xFF) < idle_per_256_;
    const uint32_t addr_mask = uint32_t(width_mask(params_.addr_w));
    out.req = request.valid && !idle;
    out.addr = (out.req ? request.addr : junk_.u32()) & addr_mask;
    out.we = out.req ? request.we : (junk_.u32() & 0xF);
    out.wdata = (out.req && out.we != 0) ? request.wdata : junk_.u32();
    out.aux = aux_value();
}

void CoreSide::edge(uint64_t bundle) {
    if ((bundle >> kInResetBit) & 1) {
        iss.reset();
        since_reset = 0;
        executed_base_ = iss.executed();
        input_state_ = 0;
        return;
    }
    const bool pause = (bundle >> kInPauseBit) & 1;
    const bool granted = out.req && !pause;
    iss.set_interrupt((bundle >> kInIrqBit) & 1);
    iss.edge(granted, uint32_t(bundle));
    const uint64_t further = (bundle >> kInIrqBit) & width_mask(params_.in_w - kInIrqBit);
    input_state_ = mix64(input_state_ ^ further);
    ++since_reset;
}

void Memory::load(const std::map<uint32_t, uint32_t>& image) {
    for (auto& word : words) word = 0;
    for (const auto& word : image) words[(word.first >> 2) & 0xFFFF] = word.second;
    phase_valid_ = false;
}

void Memory::present(bool req) {
    grant = req && (grant_probability >= 1.0 || rng_.chance(grant_probability));
    rdata = phase_valid_ ? phase_data_ : rng_.u32();
}

void Memory::edge(const kl::CoreOut& request) {
    phase_valid_ = grant;
    if (!grant) return;
    uint32_t& word = words[request.addr & 0xFFFF];
    phase_data_ = word;
    for (int lane = 0; lane < 4; ++lane) {
        if ((request.we >> lane) & 1) {
            const uint32_t lane_mask = 0xFFu << (8 * lane);
            word = (word & ~lane_mask) | (request.wdata & lane_mask);
        }
    }
}

Bench::Bench(const std::string& name, uint64_t seed)
    : params(build_params()), model(params), mem(seed * 3 + 1), rng(seed * 7 + 5), name_(name),
      idle_key_(mix64(seed)) {
    dut = make_dut(params);
    load_program({}, kProgramBase);
}

Bench::~Bench() = default;

bool Bench::fail(const std::string& what) {
    if (errors_ < kMaxMessages) {
        std::printf("FAIL %s cycle %llu: %s\n", name_.c_str(), (unsigned long long)cycle, what.c_str());
    }
    ++errors_;
    return false;
}

void Bench::load_program(const std::map<uint32_t, uint32_t>& image, uint32_t entry) {
    mem.load(image);
    entry_ = entry;
    const uint32_t idle_per_256 = 32;   // one cycle in eight
    primary = std::make_unique<CoreSide>(params, entry, idle_key_, idle_per_256, rng.u64());
    shadow = std::make_unique<CoreSide>(params, entry, idle_key_, idle_per_256, rng.u64());
}

kl::CoreOut Bench::delayed_primary() const {
    if (params.delay == 0) return primary->out;
    if (int(primary_history.size()) < params.delay) return kl::CoreOut();
    return primary_history[params.delay - 1];
}

void Bench::prepare() {
    primary->present();
    shadow->present();
    mem.present(primary->out.req);
    const bool pause = primary->out.req && !mem.grant;
    if (rng.chance(irq_probability)) irq_level_ = !irq_level_;
    uint64_t further = 0;
    if (params.in_w > kInBaseW) further = rng.u64() & width_mask(params.in_w - kInBaseW);
    next_in.rst = rst;
    next_in.pri_in = uint64_t(mem.rdata) | (uint64_t(pause) << kInPauseBit) |
                     (uint64_t(irq_level_) << kInIrqBit) |
                     (uint64_t(rst || core_reset_extra) << kInResetBit) | (further << kInBaseW);
    next_in.pri = primary->out;
    next_in.shd = shadow->out;
    next_in.psel = apb_psel_;
    next_in.penable = apb_penable_;
    next_in.pwrite = apb_pwrite_;
    next_in.paddr = apb_paddr_;
    next_in.pwdata = apb_pwdata_;
}

bool Bench::qualified_in(const kl::Inputs& in, int field) const {
    // Compare groups: address and enables need both requests, write data both writes.
    const kl::CoreOut pri = delayed_primary();
    const bool both_req = pri.req && in.shd.req;
    const bool both_write = both_req && pri.we != 0 && in.shd.we != 0;
    switch (field) {
    case kl::kFieldAddr:
    case kl::kFieldWe: return both_req;
    case kl::kFieldWdata: return both_write;
    default: return true;
    }
}

bool Bench::qualified(int field) const { return armed_next() && qualified_in(next_in, field); }

void Bench::track_flags(uint32_t fields) {
    // Each flagged field must come from a flip of that field one or two cycles ago; a flip
    // unflagged after two cycles is missed.
    uint32_t explained = 0;
    std::vector<Outstanding> kept;
    for (const Outstanding& flip : outstanding_) {
        const uint64_t age = cycle - flip.cycle;
        const uint32_t bit = 1u << flip.field;
        if ((fields & bit) && age >= 1 && age <= 2) {
            ++flips_flagged;
            ++latency_hist[age];
            explained |= bit;
        } else if (age >= 2) {
            ++flips_missed;
            fail("flip of field " + std::to_string(flip.field) + " not flagged within two cycles");
        } else {
            kept.push_back(flip);
        }
    }
    outstanding_ = kept;
    if (fields & ~explained) {
        ++false_alarms;
        fail("mismatch_fields 0x" + std::to_string(fields) + " with no flip to explain it");
    }
}

void Bench::check_pair(const kl::Outputs& got) {
    // Two-rail error pair, from the specification's table alone: (0, 1) after an edge with rst
    // high, the true rail inverting at every other edge, complementary exactly while no error is
    // recorded (lockstep_error is STATUS.ERROR).
    ++pair_cycles;
    if (pair_prev_rst_) {
        if (got.lockstep_error_p || !got.lockstep_error_n) fail("two-rail pair not (0, 1) after a reset edge");
    } else if (got.lockstep_error_p == pair_prev_p_) {
        fail("lockstep_error_p did not invert at an edge with rst low");
    }
    const bool equal = got.lockstep_error_p == got.lockstep_error_n;
    if (equal != got.lockstep_error) {
        fail(equal ? "two-rail pair equal without a recorded error" : "two-rail pair complementary with an error");
    }
    if (equal) ++pair_equal_cycles;
}

void Bench::finish() {
    kl::Inputs in = next_in;
    in_before_flips_ = in;
    for (const Flip& flip : flips) {
        switch (flip.field) {
        case kl::kFieldReq: in.shd.req = !in.shd.req; break;
        case kl::kFieldAddr: in.shd.addr ^= 1u << flip.bit; break;
        case kl::kFieldWe: in.shd.we ^= 1u << flip.bit; break;
        case kl::kFieldWdata: in.shd.wdata ^= 1u << flip.bit; break;
        case kl::kFieldAux: in.shd.aux ^= 1u << flip.bit; break;
        default: break;
        }
    }
    const kl::Outputs got = dut->eval(in);
    const kl::Outputs want = model.eval(in);
    const bool armed_now = !in.rst && since_rst >= uint64_t(params.delay);
    if (started) {
        char text[200];
        auto check = [&](const char* port, uint64_t got_value, uint64_t want_value) {
            if (got_value == want_value) return;
            std::snprintf(text, sizeof text, "%s is 0x%llx, model 0x%llx", port,
                          (unsigned long long)got_value, (unsigned long long)want_value);
            fail(text);
        };
        check("shd_in", got.shd_in, want.shd_in);
        check("mismatch", got.mismatch, want.mismatch);
        check("mismatch_fields", got.mismatch_fields, want.mismatch_fields);
        check("lockstep_error", got.lockstep_error, want.lockstep_error);
        check("lockstep_error_p", got.lockstep_error_p, want.lockstep_error_p);
        check("lockstep_error_n", got.lockstep_error_n, want.lockstep_error_n);
        check("s_apb_prdata", got.prdata, want.prdata);
        check("s_apb_pready", got.pready, want.pready);
        check("s_apb_pslverr", got.pslverr, want.pslverr);
    }
    // Before the first reset edge the state is random: only later cycles count.
    if (started && got.mismatch) ++mismatch_cycles;
    if (started) check_pair(got);
    if (started && predict) track_flags(got.mismatch_fields);
    if (predict) {
        for (const Flip& flip : flips) {
            const bool expected = armed_now && qualified_in(in_before_flips_, flip.field) &&
                                  ((harness_enables >> flip.field) & 1);
            if (expected) {
                ++flips_expected;
                outstanding_.push_back(Outstanding{cycle, flip.field});
            } else {
                ++flips_silent;
            }
        }
    }
    if (!in.rst && since_rst >= uint64_t(params.delay)) {
        ++armed_cycles;
        const kl::CoreOut pri = delayed_primary();
        const kl::CoreOut& shd = in.shd;
        const bool both_req = pri.req && shd.req;
        const bool both_write = both_req && pri.we != 0 && shd.we != 0;
        if ((!both_req && (pri.addr != shd.addr || pri.we != shd.we)) ||
            (!both_write && pri.wdata != shd.wdata)) {
            ++unqualified_differ;
        }
    }
    model.edge(in);
    dut->tick();
    mem.edge(primary->out);
    primary->edge(in.pri_in);
    shadow->edge(got.shd_in ^ shadow_rdata_xor);
    primary_history.push_front(primary->out);
    if (primary_history.size() > 4) primary_history.pop_back();
    if (in.rst) {
        started = true;
        since_rst = 0;
    } else {
        ++since_rst;
    }
    pair_prev_p_ = got.lockstep_error_p;
    pair_prev_rst_ = in.rst;
    last_in = in;
    last_out = got;
    flips.clear();
    shadow_rdata_xor = 0;
    ++cycle;
}

void Bench::step() {
    prepare();
    if (on_prepare) on_prepare(*this);
    finish();
}

void Bench::run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; ++i) step();
}

void Bench::reset(int cycles) {
    rst = true;
    for (int i = 0; i < cycles; ++i) step();
    rst = false;
}

void Bench::drive_apb(bool psel, bool penable, bool pwrite, uint32_t paddr, uint32_t pwdata) {
    apb_psel_ = psel;
    apb_penable_ = penable;
    apb_pwrite_ = pwrite;
    apb_paddr_ = paddr;
    apb_pwdata_ = pwdata;
}

ApbResult Bench::apb_read(uint32_t offset) {
    apb_psel_ = true;
    apb_penable_ = false;
    apb_pwrite_ = false;
    apb_paddr_ = (offset & 0xFFC) | rng.below(4);   // bits 1:0 are ignored
    apb_pwdata_ = rng.u32();
    step();
    apb_penable_ = true;
    step();
    apb_psel_ = false;
    apb_penable_ = false;
    return ApbResult{last_out.prdata, last_out.pslverr};
}

ApbResult Bench::apb_write(uint32_t offset, uint32_t data) {
    apb_psel_ = true;
    apb_penable_ = false;
    apb_pwrite_ = true;
    apb_paddr_ = (offset & 0xFFC) | rng.below(4);
    apb_pwdata_ = data;
    step();
    apb_penable_ = true;
    step();
    apb_psel_ = false;
    apb_penable_ = false;
    apb_pwrite_ = false;
    return ApbResult{last_out.prdata, last_out.pslverr};
}

}  // namespace kl_tb
