// Unit test of kss_apb_bridge as a Verilator top: every output compared in every cycle with a
// model of the bridge written from *kite-subsys reference integration: specification*, sections
// "APB bridge (kss_apb_bridge)", "Address map" and "Reset and idle"; the APB3 sequence checked
// on the design's bus by the harness itself; directed cases, then random traffic on the seed
// within the guard's port rules, from random initial state.
#include <cstdint>
#include <cstdio>
#include <memory>
#include <string>

#include "../unit/tb_unit.h"
#include "unit_common.h"
#ifndef KSS_UNIT_MODEL_DUT
#include "Vkss_apb_bridge.h"
#include "verilated.h"
#endif

namespace {

using kss_unit::Cases;
using kss_unit::Random;
using kss_unit::kApbSlots;
using kss_unit::kScrubCtrlInit;
using kss_unit::kScrubCtrlWord;
using kss_unit::kSlotExt;

constexpr uint32_t kAddrMask = 0x3FFFFFFFu;  // ADDR_W 30
constexpr uint32_t kWeFull = 0xF;
constexpr uint32_t kSubwordWrites[] = {0x1, 0x2, 0x4, 0x8, 0x3, 0xC};
// The guard's limit at the default TIMEOUT (a stuck completer is aborted in cycle 256), and a
// lower run-time limit for the random traffic.
constexpr int kGuardLimit = 256;
constexpr int kRandomGuardLimit = 40;

// The guard's memory port as the bridge sees it in one cycle, and whether an out-of-window
// request is granted by its own target in this cycle (the bridge does not see that grant).
struct Port {
    bool port_req = false;  // m_mem_req
    bool core_req = false;  // the core's request as the guard receives it
    uint32_t addr = 0;      // m_mem_addr, a word address
    uint32_t we = 0;
    uint32_t wdata = 0;
    bool other_grant = false;
};

struct BridgeIn {
    bool rst = true;
    bool req = false;  // s_req: m_mem_req & bridge_hit
    bool port_req = false;
    bool core_req = false;
    uint32_t addr = 0;
    uint32_t we = 0;
    uint32_t wdata = 0;
    uint32_t prdata[kApbSlots] = {0, 0, 0, 0, 0};
    uint32_t pready = 0x1F;
    uint32_t pslverr = 0;
};

struct BridgeOut {
    bool grant = false;  // s_grant as the bridge drives it
    uint32_t rdata = 0;
    uint32_t psel = 0;
    bool penable = false;
    bool pwrite = false;
    uint32_t paddr = 0;
    uint32_t pwdata = 0;
    bool err_valid = false;
    uint32_t err_addr = 0;
    bool err_write = false;
    uint32_t err_kind = 0;
    bool init_transfer = false;
};

enum class State { kIdle, kSetup, kAccess, kError };

const char* state_name(State state) {
    switch (state) {
    case State::kIdle: return "IDLE";
    case State::kSetup: return "SETUP";
    case State::kAccess: return "ACCESS";
    case State::kError: return "ERROR";
    }
    return "";
}

// The bridge's model. State and read data are known from the first reset edge; the captured
// registers (slot, PADDR, direction, data, address, kind) from the first IDLE cycle after it.
class BridgeModel {
public:
    bool known() const { return known_; }
    bool capture_known() const { return capture_known_; }
    State state() const { return state_; }
    int slot() const { return slot_; }
    bool write() const { return write_; }
    uint32_t kind() const { return kind_; }
    bool kind_either() const { return kind_either_; }

    // *Aborted write*: a write, m_mem_req low and the core still requesting (the guard's abort).
    bool aborted_write(const BridgeIn& in) const { return write_ && !in.port_req && in.core_req; }

    // *Kept*: the bridge request was high in the SETUP cycle (a flop loaded in SETUP, reset low).
    bool kept() const { return kept_; }

    // *Still requested*: the bridge request in this cycle and, in ACCESS, in the SETUP cycle too,
    // so a request that left the window in SETUP is not the transfer's any more.
    bool still_requested(const BridgeIn& in) const { return in.req && (state_ != State::kAccess || kept_); }

    // The qualifier of the registered phase in this cycle.
    bool on(const BridgeIn& in) const {
        if (state_ == State::kSetup) return slot_ < kSlotExt ? in.port_req : in.req;
        if (state_ == State::kAccess) return slot_ == kSlotExt ? still_requested(in) : !aborted_write(in);
        return false;
    }

    bool pready(const BridgeIn& in) const { return ((in.pready >> slot_) & 1u) != 0; }
    bool pslverr(const BridgeIn& in) const { return ((in.pslverr >> slot_) & 1u) != 0; }
    // An ACCESS completes only for its own request (still requested) with PREADY.
    bool completes(const BridgeIn& in) const {
        return state_ == State::kAccess && still_requested(in) && pready(in);
    }

    BridgeOut eval(const BridgeIn& in) const {
        BridgeOut out;
        const bool phase = state_ == State::kSetup || state_ == State::kAccess;
        const bool qualified = on(in);
        out.psel = phase && qualified ? 1u << slot_ : 0u;
        out.penable = state_ == State::kAccess && qualified;
        out.pwrite = write_;
        out.paddr = paddr_;
        out.pwdata = wdata_;
        out.grant = (state_ == State::kAccess && qualified && pready(in) && kept_) || state_ == State::kError;
        out.rdata = rdata_;
        out.err_valid = (completes(in) && pslverr(in)) || (state_ == State::kError && in.req);
        out.err_addr = addr_ << 2;
        out.err_write = write_;
        out.err_kind = state_ == State::kError ? kind_ : kss_unit::kKindPslverr;
        // The write that starts kite_scrub's init, from the state and the captured registers
        // only: also in a SETUP whose PSEL the abort keeps low, and in a withheld ACCESS.
        out.init_transfer = phase && slot_ == kss_unit::kSlotScrub && write_ && paddr_ == kss_unit::kScrubCtrlOffset &&
                            (wdata_ & kScrubCtrlInit) != 0;
        return out;
    }

    void edge(const BridgeIn& in) {
        if (in.rst) {
            state_ = State::kIdle;
            rdata_ = 0;
            kept_ = false;
            known_ = true;
            capture_known_ = false;
            return;
        }
        rdata_ = completes(in) && !write_ && !pslverr(in) ? in.prdata[slot_] : 0;
        switch (state_) {
        case State::kIdle: {
            // Every IDLE cycle loads the captured registers.
            const uint32_t word = in.addr & kAddrMask;
            const int slot = kss_unit::slot_of(word);
            const bool unmapped = slot > kss_unit::kSlotLastMapped;
            const bool subword = in.we != 0 && in.we != kWeFull;
            addr_ = word;
            slot_ = unmapped ? 0 : slot;
            paddr_ = kss_unit::paddr_of(word);
            write_ = in.we != 0;
            wdata_ = in.wdata;
            kind_ = unmapped ? kss_unit::kKindUnmapped : kss_unit::kKindSubword;
            kind_either_ = unmapped && subword;
            capture_known_ = known_;
            if (in.req) state_ = unmapped || subword ? State::kError : State::kSetup;
            break;
        }
        case State::kSetup:
            kept_ = in.req;
            state_ = on(in) ? State::kAccess : State::kIdle;
            break;
        case State::kAccess: state_ = still_requested(in) && !pready(in) ? State::kAccess : State::kIdle; break;
        case State::kError: state_ = State::kIdle; break;
        }
    }

private:
    bool known_ = false;
    bool capture_known_ = false;
    State state_ = State::kIdle;
    uint32_t rdata_ = 0;
    bool kept_ = false;
    uint32_t addr_ = 0;
    int slot_ = 0;
    uint32_t paddr_ = 0;
    bool write_ = false;
    uint32_t wdata_ = 0;
    uint32_t kind_ = 0;
    bool kind_either_ = false;
};

#ifdef KSS_UNIT_MODEL_DUT
// A second instance of the model in the design's place, with the design's port names: checks
// the harness, its directed expectations and its cases without the RTL.
struct VerilatedContext {
    void commandArgs(int, char**) {}
    void timeInc(int) {}
};

class Vkss_apb_bridge {
public:
    explicit Vkss_apb_bridge(VerilatedContext*) {}
    bool clk = false, rst = false, s_req = false, s_port_req = false, s_core_req = false;
    uint32_t s_addr = 0, s_we = 0, s_wdata = 0;
    uint32_t m_apb_prdata[kApbSlots] = {0, 0, 0, 0, 0};
    uint32_t m_apb_pready = 0, m_apb_pslverr = 0;
    bool s_grant = false, m_apb_penable = false, m_apb_pwrite = false, err_valid = false, err_write = false;
    bool init_transfer = false;
    uint32_t s_rdata = 0, m_apb_psel = 0, m_apb_paddr = 0, m_apb_pwdata = 0, err_addr = 0, err_kind = 0;

    void eval() {
        if (clk && !clk_before_) model_.edge(inputs());
        clk_before_ = clk;
        const BridgeOut out = model_.eval(inputs());
        s_grant = out.grant;
        s_rdata = out.rdata;
        m_apb_psel = out.psel;
        m_apb_penable = out.penable;
        m_apb_pwrite = out.pwrite;
        m_apb_paddr = out.paddr;
        m_apb_pwdata = out.pwdata;
        err_valid = out.err_valid;
        err_addr = out.err_addr;
        err_write = out.err_write;
        err_kind = out.err_kind;
        init_transfer = out.init_transfer;
    }
    void final() {}

private:
    BridgeIn inputs() const {
        BridgeIn in;
        in.rst = rst;
        in.req = s_req;
        in.port_req = s_port_req;
        in.core_req = s_core_req;
        in.addr = s_addr;
        in.we = s_we;
        in.wdata = s_wdata;
        for (int slot = 0; slot < kApbSlots; ++slot) in.prdata[slot] = m_apb_prdata[slot];
        in.pready = m_apb_pready;
        in.pslverr = m_apb_pslverr;
        return in;
    }
    BridgeModel model_;
    bool clk_before_ = false;
};
#endif

// The completers: slots 0..3 are the blocks' (zero wait states, PREADY high, PSLVERR as set);
// slot 4's waits `wait` ACCESS cycles (-1: stuck) and answers PSLVERR as set. Each transfer of
// slot 4 takes the settings of its SETUP. Outside their ACCESS the lines carry noise.
struct Completers {
    int next_wait = 0;
    bool next_error = false;
    bool internal_error = false;
    bool random_settings = false;
    int wait = 0;
    bool error = false;
    int waited = 0;
};

// Address choices of the directed cases and the traffic.
uint32_t ram_word(Random& rng) { return rng.u32() & 0x07FFFFFFu; }
uint32_t sys_word(Random& rng) {
    return rng.chance(0.5) ? kss_unit::word_of(kss_unit::kSysUartByte) + (rng.u32() % 4)
                           : kss_unit::word_of(kss_unit::kSysHighByte) + (rng.u32() & 0xFFFFFu);
}
uint32_t elsewhere_word(Random& rng) { return rng.chance(0.5) ? ram_word(rng) : sys_word(rng); }
uint32_t offset_of(Random& rng) { return (rng.u32() & 0x3FFu) << 2; }

class Bench {
public:
    Bench(uint64_t seed, int argc, char** argv) : rng(seed), log_("cycle", 20) {
        context_.commandArgs(argc, argv);
        top_.reset(new Vkss_apb_bridge(&context_));
        top_->clk = 0;
        top_->eval();
    }
    ~Bench() { top_->final(); }

    BridgeIn in;
    BridgeOut got;
    BridgeOut want;
    BridgeModel model;
    Completers completers;
    Random rng;
    Cases cases{"kss_apb_bridge"};
    long cycles = 0;
    long compared = 0;
    long faults = 0;
    bool granted = false;      // the bridge's grant reached the port in the last cycle run
    uint32_t prdata_sent = 0;  // PRDATA of the selected slot in the last cycle run
    // The APB3 sequence of slots 0..3 on the design's bus (section "APB bridge").
    long setups_internal = 0;
    long setups_followed = 0;
    long setups_aborted_write = 0;
    long setups_cut_by_rst = 0;
    long sequence_faults = 0;

    long mismatches() const { return log_.count(); }

    void expect(bool met, const std::string& what) {
        if (met) return;
        if (faults < 20) std::printf("FAIL kss_apb_bridge cycle %ld: %s\n", cycles, what.c_str());
        ++faults;
    }

    void reset(int count) {
        for (int i = 0; i < count; ++i) {
            in.rst = true;
            cycle(Port());
        }
        in.rst = false;
    }

    // One cycle of the port: the completers answer the model's bus, then compare, check, count,
    // clock.
    void cycle(const Port& port) {
        in.port_req = port.port_req;
        in.core_req = port.core_req;
        in.addr = port.addr & kAddrMask;
        in.we = port.we;
        in.wdata = port.wdata;
        in.req = port.port_req && kss_unit::bridge_window(in.addr);
        want = model.eval(in);
        drive_completers();
        want = model.eval(in);
        drive();
        top_->eval();
        read();
        compare();
        check_sequence();
        count(port);
        granted = want.grant && in.req;
        prdata_sent = in.prdata[model.slot()];
        pending_before_ = !in.rst && port.port_req && !(in.req ? granted : port.other_grant);
        last_port_ = port;
        rst_before_ = in.rst;
        completers_edge();
        model.edge(in);
        context_.timeInc(1);
        top_->clk = 1;
        top_->eval();
        context_.timeInc(1);
        top_->clk = 0;
        top_->eval();
        ++cycles;
    }

    bool pending() const { return pending_before_; }

    void run_idle(int count) {
        for (int i = 0; i < count; ++i) cycle(Port());
    }

private:
    void drive_completers() {
        Completers& c = completers;
        in.pready = 0xF;
        in.pslverr = 0;
        for (int slot = 0; slot < kApbSlots; ++slot) in.prdata[slot] = rng.u32();
        const bool access4 = ((want.psel >> kSlotExt) & 1u) != 0 && want.penable;
        if (access4) {
            const bool ready = c.wait >= 0 && c.waited >= c.wait;
            in.pready |= ready ? 0x10u : 0u;
            in.pslverr |= ready ? (c.error ? 0x10u : 0u) : (rng.u32() & 0x10u);
        } else {
            in.pready |= rng.u32() & 0x10u;
            in.pslverr |= rng.u32() & 0x10u;
        }
        for (int slot = 0; slot < kSlotExt; ++slot) {
            const bool access = ((want.psel >> slot) & 1u) != 0 && want.penable;
            const bool error = c.random_settings ? rng.chance(0.15) : c.internal_error;
            if (access ? error : rng.chance(0.5)) in.pslverr |= 1u << slot;
        }
    }

    void completers_edge() {
        Completers& c = completers;
        const bool sel4 = ((want.psel >> kSlotExt) & 1u) != 0;
        if (sel4 && !want.penable) {
            if (c.random_settings) {
                const int pick = rng.range(0, 99);
                c.wait = pick < 40 ? 0 : pick < 55 ? 1 : pick < 70 ? 2 : pick < 94 ? rng.range(3, 8) : -1;
                c.error = rng.chance(0.2);
            } else {
                c.wait = c.next_wait;
                c.error = c.next_error;
            }
            c.waited = 0;
        } else if (sel4 && want.penable && !((in.pready >> kSlotExt) & 1u)) {
            ++c.waited;
        }
    }

    void drive() {
        top_->rst = in.rst;
        top_->s_req = in.req;
        top_->s_port_req = in.port_req;
        top_->s_core_req = in.core_req;
        top_->s_addr = in.addr;
        top_->s_we = in.we;
        top_->s_wdata = in.wdata;
        for (int slot = 0; slot < kApbSlots; ++slot) top_->m_apb_prdata[slot] = in.prdata[slot];
        top_->m_apb_pready = in.pready;
        top_->m_apb_pslverr = in.pslverr;
    }

    void read() {
        got.grant = top_->s_grant;
        got.rdata = top_->s_rdata;
        got.psel = top_->m_apb_psel;
        got.penable = top_->m_apb_penable;
        got.pwrite = top_->m_apb_pwrite;
        got.paddr = top_->m_apb_paddr;
        got.pwdata = top_->m_apb_pwdata;
        got.err_valid = top_->err_valid;
        got.err_addr = top_->err_addr;
        got.err_write = top_->err_write;
        got.err_kind = top_->err_kind;
        got.init_transfer = top_->init_transfer;
    }

    void compare() {
        if (!model.known()) return;
        char context[200];
        std::snprintf(context, sizeof context,
                      " (%s slot %d write %d; rst %d req %d port_req %d core_req %d addr 0x%08x we %x pready %02x)",
                      state_name(model.state()), model.slot(), model.write(), in.rst, in.req, in.port_req,
                      in.core_req, in.addr, in.we, in.pready);
        log_.check(cycles, "m_apb_psel", want.psel, got.psel, context);
        log_.check(cycles, "m_apb_penable", want.penable, got.penable, context);
        log_.check(cycles, "s_grant", want.grant, got.grant, context);
        log_.check(cycles, "s_grant with the bridge request", want.grant && in.req, got.grant && in.req, context);
        log_.check(cycles, "s_rdata", want.rdata, got.rdata, context);
        log_.check(cycles, "err_valid", want.err_valid, got.err_valid, context);
        log_.check(cycles, "init_transfer", want.init_transfer, got.init_transfer, context);
        if (want.err_valid) {
            log_.check(cycles, "err_addr", want.err_addr, got.err_addr, context);
            log_.check(cycles, "err_write", want.err_write, got.err_write, context);
            if (model.state() == State::kError && model.kind_either()) {
                // A sub-word write to an unmapped slot: the specification names both kinds.
                const bool either = got.err_kind == kss_unit::kKindUnmapped || got.err_kind == kss_unit::kKindSubword;
                log_.check(cycles, "err_kind (UNMAPPED or SUBWORD)", 1, either ? 1 : 0, context);
            } else {
                log_.check(cycles, "err_kind", want.err_kind, got.err_kind, context);
            }
        }
        if (model.capture_known()) {
            log_.check(cycles, "m_apb_pwrite", want.pwrite, got.pwrite, context);
            log_.check(cycles, "m_apb_paddr", want.paddr, got.paddr, context);
            log_.check(cycles, "m_apb_pwdata", want.pwdata, got.pwdata, context);
        }
        ++compared;
    }

    void sequence_fault(const std::string& what) {
        if (sequence_faults < 20) {
            std::printf("FAIL kss_apb_bridge cycle %ld: APB3 sequence: %s\n", cycles, what.c_str());
        }
        ++sequence_faults;
    }

    // The APB3 sequence on the design's own bus, independently of the model: one PSEL at most,
    // PENABLE only with PSEL, an ACCESS only after its SETUP or a waiting ACCESS of the same
    // slot, PADDR, PWRITE, PWDATA stable from SETUP through ACCESS, no ACCESS after a completed
    // one; every SETUP of slots 0..3 followed by its ACCESS unless the transfer is an aborted
    // write (the port's request low with the core still requesting), in which cycle no PSEL.
    void check_sequence() {
        if (!model.known()) return;
        const uint32_t psel = got.psel & 0x1F;
        const bool one_sel = (psel & (psel - 1)) == 0;
        if (!one_sel) sequence_fault("more than one PSEL");
        if (got.penable && psel == 0) sequence_fault("PENABLE without PSEL");
        const bool setup_now = psel != 0 && !got.penable;
        const bool access_now = psel != 0 && got.penable;
        if (!rst_before_) {
            if (setup_before_ && setup_slot_ < kSlotExt) {
                const bool aborted_write = pwrite_before_ && !in.port_req && in.core_req;
                if (aborted_write) {
                    ++setups_aborted_write;
                    if (psel != 0) sequence_fault("PSEL in the abort cycle of a write");
                } else if (access_now && psel == (1u << setup_slot_)) {
                    ++setups_followed;
                } else {
                    sequence_fault("a SETUP of slot " + std::to_string(setup_slot_) + " without its ACCESS");
                }
            }
            if (access_now) {
                const bool continues = (setup_before_ || (access_before_ && !ready_before_)) && psel == sel_before_;
                if (!continues) sequence_fault("an ACCESS without its SETUP");
                if (got.paddr != paddr_before_ || got.pwrite != pwrite_before_ ||
                    (got.pwrite && got.pwdata != pwdata_before_)) {
                    sequence_fault("PADDR, PWRITE or PWDATA changed in the transfer");
                }
            }
            if (access_before_ && ready_before_ && got.penable) sequence_fault("an ACCESS after a completed one");
        }
        if (setup_now && one_sel) {
            int slot = 0;
            while (((psel >> slot) & 1u) == 0) ++slot;
            setup_slot_ = slot;
            if (slot < kSlotExt) ++setups_internal;
            if (slot < kSlotExt && in.rst) ++setups_cut_by_rst;
        }
        setup_before_ = setup_now && one_sel && !in.rst;
        access_before_ = access_now;
        sel_before_ = psel;
        ready_before_ = (in.pready & psel) != 0;
        paddr_before_ = got.paddr;
        pwrite_before_ = got.pwrite;
        pwdata_before_ = got.pwdata;
    }

    // Cases of the test plan: the state table's rows by slot class and direction, with what the
    // port did in this cycle (from this cycle and the last).
    void count(const Port& port) {
        if (!model.known()) return;
        if (in.rst) {
            cases.hit(std::string("reset in operation in ") + state_name(model.state()));
            after_elsewhere_grant_ = false;
            return;
        }
        const bool same = pending_before_ && port.port_req && port.addr == last_port_.addr &&
                          port.we == last_port_.we && (port.we == 0 || port.wdata == last_port_.wdata);
        std::string event;
        if (port.port_req) {
            if (same) {
                event = in.req ? "still requested" : "request out of the window since a move";
            } else if (pending_before_) {
                event = in.req ? "hold break in the window" : "moved out of the window";
            } else {
                event = in.req ? "new request in the window" : "new request elsewhere";
            }
        } else {
            event = port.core_req ? "guard's abort" : (pending_before_ ? "core dropped its request" : "idle port");
        }
        const std::string cls = model.slot() < kSlotExt ? "slots 0..3" : "slot 4";
        const std::string dir = model.write() ? "write" : "read";
        switch (model.state()) {
        case State::kIdle: {
            if (!in.req) {
                cases.hit("IDLE: no bridge request");
                break;
            }
            if (pending_before_ && !same) cases.hit("IDLE: request moved into the window by a hold break");
            const uint32_t word = in.addr;
            const int slot = kss_unit::slot_of(word);
            const std::string wdir = in.we == 0 ? "read" : "write";
            const bool subword = in.we != 0 && in.we != kWeFull;
            if (slot > kss_unit::kSlotLastMapped) {
                cases.hit(subword ? "IDLE: sub-word write to an unmapped slot -> ERROR (either kind)"
                                  : "IDLE: unmapped slot, " + wdir + " -> ERROR");
            } else if (subword) {
                char name[80];
                std::snprintf(name, sizeof name, "IDLE: sub-word write, enables %x%x%x%x -> ERROR", (in.we >> 3) & 1,
                              (in.we >> 2) & 1, (in.we >> 1) & 1, in.we & 1);
                cases.hit(name);
            } else if (word == kss_unit::word_of(kss_unit::kPlasmaMaskByte)) {
                cases.hit("IDLE: Plasma IRQ mask word, " + wdir + " -> SETUP of slot 3");
            } else if (word == kss_unit::word_of(kss_unit::kPlasmaStatusByte)) {
                cases.hit("IDLE: Plasma IRQ status word, " + wdir + " -> SETUP of slot 3");
            } else {
                cases.hit("IDLE: request of " + std::string(slot < kSlotExt ? "slots 0..3" : "slot 4") + ", " + wdir +
                          " -> SETUP");
            }
            break;
        }
        case State::kSetup: cases.hit("SETUP, " + cls + ", " + dir + ": " + event); break;
        case State::kAccess: {
            std::string what = event;
            if (event == "still requested") {
                what = !model.pready(in)   ? "still requested, PREADY low"
                       : model.pslverr(in) ? "still requested, PSLVERR"
                                           : "still requested, PREADY high";
            } else if (after_elsewhere_grant_ && (event == "idle port" || event == "new request elsewhere" ||
                                                  event == "new request in the window")) {
                what = event + " after the moved request's grant elsewhere";
            } else if (!model.kept() && event == "hold break in the window") {
                what = "second hold break, back into the window after a move in SETUP";
            }
            cases.hit("ACCESS, " + cls + ", " + dir + ": " + what);
            break;
        }
        case State::kError: {
            if (in.req) {
                cases.hit(model.kind_either() ? "ERROR: still requested (sub-word write to an unmapped slot)"
                          : model.kind() == kss_unit::kKindUnmapped ? "ERROR: still requested, kind UNMAPPED"
                                                                    : "ERROR: still requested, kind SUBWORD");
            } else {
                cases.hit("ERROR: not still requested (" + event + ")");
            }
            break;
        }
        }
        after_elsewhere_grant_ = model.state() == State::kSetup && port.port_req && !in.req && port.other_grant;
        if (want.init_transfer) {
            const bool sent = want.psel != 0;
            if (model.state() == State::kAccess) {
                cases.hit(sent ? "init_transfer high in ACCESS" : "init_transfer high in a withheld ACCESS");
            } else {
                cases.hit(sent ? "init_transfer high in SETUP" : "init_transfer high in a SETUP with PSEL low");
            }
        }
    }

    VerilatedContext context_;
    std::unique_ptr<Vkss_apb_bridge> top_;
    tb_unit::MismatchLog log_;
    bool pending_before_ = false;
    bool rst_before_ = true;
    bool after_elsewhere_grant_ = false;
    Port last_port_;
    bool setup_before_ = false;
    int setup_slot_ = 0;
    bool access_before_ = false;
    uint32_t sel_before_ = 0;
    bool ready_before_ = false;
    uint32_t paddr_before_ = 0;
    bool pwrite_before_ = false;
    uint32_t pwdata_before_ = 0;
};

Port request(uint32_t word, uint32_t we, uint32_t wdata) {
    Port port;
    port.port_req = true;
    port.core_req = true;
    port.addr = word;
    port.we = we;
    port.wdata = wdata;
    return port;
}

Port abort_cycle(const Port& paused) {
    Port port = paused;
    port.port_req = false;
    port.core_req = true;
    return port;
}

Port drop_cycle() {
    Port port;
    port.addr = 0x12345;
    return port;
}

// A transfer held until its grant: the pause cycles (the grant's cycle number) and, for a read,
// the data returned in the data phase against PRDATA of the completion; the bus error event
// with its kind and byte address.
struct Expected {
    int grant_cycle = 2;
    bool error = false;
    uint32_t kind = 0;
};

// The specification's pause targets: 2 cycles per zero-wait APB access, 1 per error completion
// (unmapped slot, sub-word write), 2 + W per PSLVERR answered after W wait states.
struct PauseFigure {
    long met = 0;
    long total = 0;
};
PauseFigure g_pause_zero_wait;
PauseFigure g_pause_error;
PauseFigure g_pause_pslverr_waits;

int transfer(Bench& bench, const Port& port, const Expected& expected, const std::string& name) {
    PauseFigure& figure = expected.grant_cycle == 1   ? g_pause_error
                          : expected.grant_cycle == 2 ? g_pause_zero_wait
                                                      : g_pause_pslverr_waits;
    int grant_cycle = -1;
    bool error_seen = false;
    uint32_t kind_seen = 0;
    uint32_t prdata = 0;
    for (int cycle = 0; cycle < kGuardLimit + 8 && grant_cycle < 0; ++cycle) {
        bench.cycle(port);
        if (bench.granted) {
            grant_cycle = cycle;
            error_seen = bench.got.err_valid;
            kind_seen = bench.got.err_kind;
            prdata = bench.prdata_sent;
            bench.expect(!bench.got.err_valid || bench.got.err_addr == (port.addr << 2),
                         name + ": bus error with the wrong byte address");
            bench.expect(!bench.got.err_valid || bench.got.err_write == (port.we != 0),
                         name + ": bus error with the wrong direction");
        }
    }
    ++figure.total;
    if (grant_cycle == expected.grant_cycle) ++figure.met;
    bench.expect(grant_cycle == expected.grant_cycle,
                 name + ": granted in cycle " + std::to_string(grant_cycle) + ", expected " +
                     std::to_string(expected.grant_cycle));
    bench.expect(error_seen == expected.error, name + ": bus error " + std::to_string(error_seen));
    bench.expect(!expected.error || kind_seen == expected.kind, name + ": bus error kind " + std::to_string(kind_seen));
    bench.cycle(Port());
    const bool data = port.we == 0 && !expected.error;
    bench.expect(bench.got.rdata == (data ? prdata : 0u), name + ": read data of the data phase");
    bench.cycle(Port());
    bench.expect(bench.got.rdata == 0, name + ": read data after the data phase");
    return grant_cycle;
}

// What happens to the request in the cycle `at` of it (1: SETUP, 2: ACCESS).
enum class Event { kAbort, kDrop, kMoveOut, kHoldBreakIn };
// After a move out of the window: the moved request's own grant (`other` cycles after the move),
// then the port in the next cycle: idle, a new request elsewhere, a new request in the window.
enum class After { kIdle, kElsewhere, kInWindow };

void event_case(Bench& bench, const Port& first, int at, Event event, int other, After after) {
    Port port = first;
    for (int cycle = 0; cycle < at; ++cycle) bench.cycle(port);
    switch (event) {
    case Event::kAbort:
        bench.cycle(abort_cycle(port));
        break;
    case Event::kDrop:
        bench.cycle(drop_cycle());
        break;
    case Event::kHoldBreakIn: {
        // A changed request in the window, enables zero: the transfer in flight completes it.
        const uint32_t word = kss_unit::slot_word(bench.rng.range(0, kSlotExt), offset_of(bench.rng));
        Port changed = request(word, 0, bench.rng.u32());
        for (int cycle = 0; cycle < kGuardLimit && !bench.granted; ++cycle) bench.cycle(changed);
        bench.expect(bench.granted, "a hold break in the window is never granted");
        break;
    }
    case Event::kMoveOut: {
        Port moved = request(elsewhere_word(bench.rng), 0, bench.rng.u32());
        for (int cycle = 0; cycle <= other; ++cycle) {
            moved.other_grant = cycle == other;
            bench.cycle(moved);
            bench.expect(!bench.granted, "the bridge granted a request out of its window");
        }
        if (after == After::kElsewhere) {
            Port next = request(elsewhere_word(bench.rng), bench.rng.chance(0.5) ? kWeFull : 0, bench.rng.u32());
            next.other_grant = true;
            bench.cycle(next);
        } else if (after == After::kInWindow) {
            Port next = request(kss_unit::slot_word(bench.rng.range(0, 3), offset_of(bench.rng)),
                                bench.rng.chance(0.5) ? kWeFull : 0, bench.rng.u32());
            for (int cycle = 0; cycle < kGuardLimit && !bench.granted; ++cycle) bench.cycle(next);
        }
        break;
    }
    }
    for (int cycle = 0; cycle < 3; ++cycle) bench.cycle(Port());
}

// Where a request in the window comes from in the ACCESS cycle after its transfer's request
// left the window in SETUP: a new request, the moved one having been granted elsewhere in the
// SETUP cycle, or a second hold break of the still paused moved request back into the window.
enum class Rejoin { kNewRequest, kSecondHoldBreak };

// Slot class of a bridge-window word for the case names: the Plasma words, slot 4, slots 0..3.
std::string class_of(uint32_t word) {
    if (word == kss_unit::word_of(kss_unit::kPlasmaMaskByte) || word == kss_unit::word_of(kss_unit::kPlasmaStatusByte)) {
        return "a Plasma word";
    }
    return kss_unit::slot_of(word) == kSlotExt ? "slot 4" : "slots 0..3";
}

std::string kept_case_name(Rejoin how, uint32_t we, uint32_t word) {
    if (how == Rejoin::kSecondHoldBreak) return "kept: second hold break back into the window, " + class_of(word);
    return std::string("kept: new ") + (we == 0 ? "read" : "write") + " in the window after the moved request's " +
           "grant elsewhere, " + class_of(word);
}

// The transfer's request (slots 0..3 or a Plasma word) leaves the window in SETUP; the request
// in the window in the ACCESS cycle is not the transfer's (section "APB bridge", still
// requested needs kept): the block's completer still gets its ACCESS, but nothing is completed
// (no grant, no bus error even with PSLVERR, no read data); the bridge is idle in the next
// cycle and captures the request, whose SETUP follows one cycle later and whose ACCESS
// completes it in its cycle 3 with its own slot, address, direction and data. Checked on the
// design's outputs, apart from the comparison with the model.
void kept_case(Bench& bench, const Port& first, Rejoin how, const Port& rejoin, bool pslverr_in_access) {
    Completers& c = bench.completers;
    const int old_slot = kss_unit::slot_of(first.addr);
    const int new_slot = kss_unit::slot_of(rejoin.addr);
    const std::string name = kept_case_name(how, rejoin.we, rejoin.addr);
    c.next_wait = 0;
    c.next_error = false;
    c.internal_error = false;
    bench.cycle(first);
    Port moved = request(elsewhere_word(bench.rng), 0, bench.rng.u32());
    moved.other_grant = how == Rejoin::kNewRequest;
    bench.cycle(moved);
    bench.expect(bench.got.psel == (1u << old_slot) && !bench.got.penable && !bench.got.grant,
                 name + ": the SETUP of the moved transfer");
    // The ACCESS cycle of the old transfer, the new request in the window.
    c.internal_error = pslverr_in_access;
    bench.cycle(rejoin);
    c.internal_error = false;
    bench.expect(bench.got.psel == (1u << old_slot) && bench.got.penable,
                 name + ": the block's completer did not get the old transfer's ACCESS");
    bench.expect(!bench.got.grant, name + ": granted by the ACCESS of a transfer whose request left in SETUP");
    bench.expect(!bench.got.err_valid, name + ": bus error from the ACCESS of a transfer whose request left in SETUP");
    // Idle: no APB phase, no read data of the discarded ACCESS; the request is captured.
    bench.cycle(rejoin);
    bench.expect(bench.got.psel == 0 && !bench.got.penable && !bench.got.grant,
                 name + ": the bridge not idle after the ACCESS");
    bench.expect(bench.got.rdata == 0, name + ": read data from the ACCESS of a transfer whose request left in SETUP");
    bench.cycle(rejoin);
    bench.expect(bench.got.psel == (1u << new_slot) && !bench.got.penable && !bench.got.grant,
                 name + ": the request not captured in the idle cycle (no SETUP of its slot next)");
    bench.expect(bench.got.paddr == kss_unit::paddr_of(rejoin.addr & kAddrMask) &&
                     bench.got.pwrite == (rejoin.we != 0) && (rejoin.we == 0 || bench.got.pwdata == rejoin.wdata),
                 name + ": the new SETUP with another address, direction or data");
    bench.cycle(rejoin);
    const uint32_t prdata = bench.prdata_sent;
    bench.expect(bench.got.psel == (1u << new_slot) && bench.got.penable && bench.got.grant && !bench.got.err_valid,
                 name + ": the captured request not completed in its cycle 3");
    bench.cycle(Port());
    bench.expect(bench.got.rdata == (rejoin.we == 0 ? prdata : 0u), name + ": read data of the captured request");
    bench.run_idle(2);
    bench.cases.hit(name);
}

void kept_cases(Bench& bench) {
    Random& rng = bench.rng;
    const uint32_t plasma_words[] = {kss_unit::word_of(kss_unit::kPlasmaMaskByte),
                                     kss_unit::word_of(kss_unit::kPlasmaStatusByte)};
    // The transfer that loses its request: every internal slot and the Plasma mask word.
    std::vector<uint32_t> firsts;
    for (int slot = 0; slot < kSlotExt; ++slot) firsts.push_back(kss_unit::slot_word(slot, offset_of(rng)));
    firsts.push_back(plasma_words[0]);
    // The request in the window in the ACCESS cycle: slots 0..3, both Plasma words, slot 4.
    std::vector<uint32_t> rejoins;
    for (int slot = 0; slot <= kSlotExt; ++slot) rejoins.push_back(kss_unit::slot_word(slot, offset_of(rng)));
    rejoins.push_back(plasma_words[0]);
    rejoins.push_back(plasma_words[1]);
    for (uint32_t first_word : firsts) {
        for (uint32_t first_we : {0u, kWeFull}) {
            for (bool pslverr : {false, true}) {
                const Port first = request(first_word, first_we, rng.u32());
                for (uint32_t word : rejoins) {
                    for (uint32_t we : {0u, kWeFull}) {
                        kept_case(bench, first, Rejoin::kNewRequest, request(word, we, rng.u32()), pslverr);
                    }
                    // A hold break is forwarded with enables zero.
                    kept_case(bench, first, Rejoin::kSecondHoldBreak, request(word, 0, rng.u32()), pslverr);
                }
            }
        }
    }
}

std::string limit2_case_name(uint32_t word, uint32_t we) {
    return std::string("limit 2: ") + (we == 0 ? "read" : "write") + " of " + class_of(word) +
           (we == 0 ? " aborted in its ACCESS cycle, ACCESS sent, result discarded"
                    : " aborted in its ACCESS cycle, ACCESS withheld");
}

// Guard run-time limit 2 (section "APB bridge", Guard limit): an access of slots 0..3 is
// aborted in its ACCESS cycle (cycle 2). A write's ACCESS is withheld (PSEL and PENABLE low,
// so the aborted write reaches no register); a read's ACCESS is sent and its result
// discarded. Neither is granted or records a bus error (PSLVERR or not), there is no read
// data, and the bridge is idle in the next cycle: a request presented there has its SETUP in
// the cycle after. Checked on the design's outputs.
void limit2_abort_case(Bench& bench, uint32_t word, uint32_t we, bool pslverr_in_access) {
    Completers& c = bench.completers;
    const int slot = kss_unit::slot_of(word);
    const std::string name = limit2_case_name(word, we);
    c.next_wait = 0;
    c.next_error = false;
    c.internal_error = false;
    const Port port = request(word, we, bench.rng.u32());
    bench.cycle(port);
    bench.cycle(port);
    bench.expect(bench.got.psel == (1u << slot) && !bench.got.penable, name + ": no SETUP in cycle 1");
    c.internal_error = pslverr_in_access;
    bench.cycle(abort_cycle(port));
    c.internal_error = false;
    if (we == 0) {
        bench.expect(bench.got.psel == (1u << slot) && bench.got.penable, name + ": the read's ACCESS not sent");
    } else {
        bench.expect(bench.got.psel == 0 && !bench.got.penable, name + ": PSEL or PENABLE in the aborted write's ACCESS");
    }
    // The bridge's grant output may be high for the read (on, PREADY, kept); the decode takes
    // it only with the bridge request, which is low in the abort cycle.
    bench.expect(!(bench.got.grant && bench.in.req), name + ": granted in the abort cycle");
    bench.expect(!bench.got.err_valid, name + ": bus error in the abort cycle");
    const Port follow = request(kss_unit::slot_word(kss_unit::kSlotRegs, 0), 0, 0);
    bench.cycle(follow);
    bench.expect(bench.got.psel == 0 && !bench.got.grant && bench.got.rdata == 0,
                 name + ": the bridge not idle, or read data, after the abort");
    bench.cycle(follow);
    bench.expect(bench.got.psel == (1u << kss_unit::kSlotRegs) && !bench.got.penable,
                 name + ": a request in the cycle after the abort not captured");
    bench.cycle(follow);
    bench.expect(bench.got.grant, name + ": the request after the abort not granted in its cycle 2");
    bench.run_idle(2);
    bench.cases.hit(name);
}

void limit2_abort_cases(Bench& bench) {
    Random& rng = bench.rng;
    for (int target = 0; target <= kSlotExt; ++target) {
        const uint32_t word = target == kSlotExt ? kss_unit::word_of(kss_unit::kPlasmaMaskByte)
                                                 : kss_unit::slot_word(target, offset_of(rng));
        for (uint32_t we : {0u, kWeFull}) {
            for (bool pslverr : {false, true}) limit2_abort_case(bench, word, we, pslverr);
        }
    }
}

// What the port does in each cycle of an init_transfer case after the request's first cycle.
enum class FlagEvent { kStill, kAbortInSetup, kDropInSetup, kMoveInSetup, kBreakInWindowInSetup, kMoveInAccess,
                       kAbortInAccess, kRstInSetup };

// The bridge's flag against the specification's values in every cycle of one request and the
// two idle cycles after it: high in SETUP and ACCESS of a write of slot 0 at PADDR 0x008 with
// PWDATA bit 8 set (`write_of_init`), low in IDLE and ERROR and for every other transfer.
// `phases` is the number of cycles with the bridge in SETUP or ACCESS (0 for an error
// completion). The grant is checked too: in the request's cycle `grant_cycle`, or never (-1).
void flag_case(Bench& bench, const Port& port, FlagEvent event, bool write_of_init, int phases, int grant_cycle,
               const std::string& name) {
    Random& rng = bench.rng;
    const Port moved = request(ram_word(rng), 0, rng.u32());
    const Port in_window = request(kss_unit::slot_word(kss_unit::kSlotRegs, 0x10), 0, rng.u32());
    const int request_cycles = grant_cycle >= 0 ? grant_cycle + 1 : 3;
    int granted_at = -1;
    for (int cycle = 0; cycle < request_cycles + 2; ++cycle) {
        Port now = cycle < request_cycles ? port : Port();
        if (cycle == 1 && event == FlagEvent::kAbortInSetup) now = abort_cycle(port);
        if (cycle == 1 && event == FlagEvent::kDropInSetup) now = drop_cycle();
        if (cycle >= 1 && cycle < request_cycles && event == FlagEvent::kMoveInSetup) now = moved;
        if (cycle >= 1 && cycle < request_cycles && event == FlagEvent::kBreakInWindowInSetup) now = in_window;
        if (cycle == 2 && event == FlagEvent::kMoveInAccess) now = moved;
        if (cycle == 2 && event == FlagEvent::kAbortInAccess) now = abort_cycle(port);
        if ((event == FlagEvent::kAbortInSetup || event == FlagEvent::kDropInSetup || event == FlagEvent::kRstInSetup ||
             event == FlagEvent::kAbortInAccess) &&
            cycle > (event == FlagEvent::kAbortInAccess ? 2 : 1)) {
            now = Port();
        }
        // The moved request is granted by its own target in the cycle after the bridge's ACCESS.
        if (cycle == 3 && (event == FlagEvent::kMoveInSetup || event == FlagEvent::kMoveInAccess)) {
            now = moved;
            now.other_grant = true;
        }
        bench.in.rst = cycle == 1 && event == FlagEvent::kRstInSetup;
        bench.cycle(now);
        bench.in.rst = false;
        const bool high = write_of_init && cycle >= 1 && cycle <= phases;
        bench.expect(bench.got.init_transfer == high, name + ": init_transfer not " + (high ? "high" : "low") +
                                                          " in cycle " + std::to_string(cycle));
        if (bench.granted && granted_at < 0) granted_at = cycle;
    }
    bench.expect(granted_at == grant_cycle, name + ": granted in cycle " + std::to_string(granted_at) + ", expected " +
                                                std::to_string(grant_cycle));
    bench.expect(bench.model.state() == State::kIdle, name + ": the bridge not idle after the case");
    bench.run_idle(1);
}

// The bridge's flag (section "APB bridge"): the CTRL.INIT write against each of its
// conditions broken, and the flag from flops only (an aborted or dropped SETUP, a withheld
// ACCESS, hold breaks in SETUP and ACCESS, reset in SETUP).
void init_transfer_cases(Bench& bench) {
    Random& rng = bench.rng;
    Completers& c = bench.completers;
    c.next_wait = 0;
    c.next_error = false;
    c.internal_error = false;
    for (uint32_t wdata : {rng.u32() | kScrubCtrlInit, kScrubCtrlInit, 0xFFFFFFFFu}) {
        flag_case(bench, request(kScrubCtrlWord, kWeFull, wdata), FlagEvent::kStill, true, 2, 2,
                  "CTRL write with INIT set");
        bench.cases.hit("directed: init_transfer: CTRL write, INIT set: high in SETUP and ACCESS");
    }
    c.internal_error = true;
    flag_case(bench, request(kScrubCtrlWord, kWeFull, rng.u32() | kScrubCtrlInit), FlagEvent::kStill, true, 2, 2,
              "CTRL write with INIT set, PSLVERR");
    c.internal_error = false;
    bench.cases.hit("directed: init_transfer: CTRL.INIT write with PSLVERR: high in SETUP, ACCESS");
    for (uint32_t wdata : {~kScrubCtrlInit, rng.u32() & ~kScrubCtrlInit, 0u}) {
        flag_case(bench, request(kScrubCtrlWord, kWeFull, wdata), FlagEvent::kStill, false, 2, 2,
                  "CTRL write with INIT clear");
        bench.cases.hit("directed: init_transfer: CTRL write, INIT clear: low");
    }
    // Slot 0 at every offset one PADDR bit off 0x008, and offset 0x000.
    for (uint32_t offset : {0x00Cu, 0x000u, 0x018u, 0x028u, 0x048u, 0x088u, 0x108u, 0x208u, 0x408u, 0x808u}) {
        char name[64];
        std::snprintf(name, sizeof name, "slot 0 offset 0x%03x write with INIT set", offset);
        const uint32_t word = kss_unit::slot_word(kss_unit::kSlotScrub, offset);
        flag_case(bench, request(word, kWeFull, rng.u32() | kScrubCtrlInit), FlagEvent::kStill, false, 2, 2, name);
        bench.cases.hit("directed: init_transfer: another offset of slot 0: low");
    }
    for (int slot = 1; slot <= kSlotExt; ++slot) {
        for (int wait : {0, 2}) {
            if (slot != kSlotExt && wait != 0) continue;
            c.next_wait = wait;
            const uint32_t word = kss_unit::slot_word(slot, kss_unit::kScrubCtrlOffset);
            flag_case(bench, request(word, kWeFull, rng.u32() | kScrubCtrlInit), FlagEvent::kStill, false, 2 + wait,
                      2 + wait, "slot " + std::to_string(slot) + " offset 0x008");
            bench.cases.hit("directed: init_transfer: offset 0x008 of slots 1..4: low");
        }
    }
    c.next_wait = 0;
    flag_case(bench, request(kScrubCtrlWord, 0, rng.u32() | kScrubCtrlInit), FlagEvent::kStill, false, 2, 2,
              "read of CTRL");
    bench.cases.hit("directed: init_transfer: read of CTRL (write data bit 8 set): low");
    for (uint32_t we : kSubwordWrites) {
        flag_case(bench, request(kScrubCtrlWord, we, rng.u32() | kScrubCtrlInit), FlagEvent::kStill, false, 0, 1,
                  "sub-word write of CTRL");
        bench.cases.hit("directed: init_transfer: sub-word write of CTRL (ERROR): low");
    }
    // From flops only: the SETUP of an aborted or dropped request (PSEL low), the withheld
    // ACCESS of a write aborted there (the guard's limit 2), reset in SETUP.
    flag_case(bench, request(kScrubCtrlWord, kWeFull, rng.u32() | kScrubCtrlInit), FlagEvent::kAbortInSetup, true, 1,
              -1, "CTRL.INIT write aborted in SETUP");
    bench.cases.hit("directed: init_transfer: CTRL.INIT write aborted in SETUP: high, PSEL low");
    flag_case(bench, request(kScrubCtrlWord, kWeFull, rng.u32() | kScrubCtrlInit), FlagEvent::kDropInSetup, true, 1,
              -1, "CTRL.INIT write dropped in SETUP");
    bench.cases.hit("directed: init_transfer: CTRL.INIT write dropped in SETUP: high, PSEL low");
    flag_case(bench, request(kScrubCtrlWord, kWeFull, rng.u32() | kScrubCtrlInit), FlagEvent::kAbortInAccess, true, 2,
              -1, "CTRL.INIT write aborted in ACCESS");
    bench.cases.hit("directed: init_transfer: CTRL.INIT write aborted in ACCESS: high, withheld");
    flag_case(bench, request(kScrubCtrlWord, kWeFull, rng.u32() | kScrubCtrlInit), FlagEvent::kRstInSetup, true, 1, -1,
              "CTRL.INIT write with rst in SETUP");
    bench.cases.hit("directed: init_transfer: rst in the SETUP of a CTRL.INIT write: low after");
    // Hold breaks: the write's transfer runs its SETUP and ACCESS and the flag stays high in
    // both (the write is performed); a changed request in the window is granted by the ACCESS.
    flag_case(bench, request(kScrubCtrlWord, kWeFull, rng.u32() | kScrubCtrlInit), FlagEvent::kMoveInSetup, true, 2,
              -1, "CTRL.INIT write moved out of the window in SETUP");
    bench.cases.hit("directed: init_transfer: hold break out of the window in SETUP: high");
    flag_case(bench, request(kScrubCtrlWord, kWeFull, rng.u32() | kScrubCtrlInit), FlagEvent::kBreakInWindowInSetup,
              true, 2, 2, "CTRL.INIT write changed in the window in SETUP");
    bench.cases.hit("directed: init_transfer: hold break in the window in SETUP: high");
    flag_case(bench, request(kScrubCtrlWord, kWeFull, rng.u32() | kScrubCtrlInit), FlagEvent::kMoveInAccess, true, 2,
              -1, "CTRL.INIT write moved out of the window in ACCESS");
    bench.cases.hit("directed: init_transfer: hold break out of the window after SETUP: high");
}

void directed(Bench& bench) {
    Random& rng = bench.rng;
    Completers& c = bench.completers;
    // Every mapped slot, both directions, zero wait states: granted in cycle 2 (2 pause cycles).
    for (int slot = 0; slot <= kSlotExt; ++slot) {
        for (uint32_t we : {0u, kWeFull}) {
            c.next_wait = 0;
            c.next_error = false;
            c.internal_error = false;
            transfer(bench, request(kss_unit::slot_word(slot, offset_of(rng)), we, rng.u32()), Expected(),
                     "slot " + std::to_string(slot));
            // PSLVERR: a completed access with a bus error of kind PSLVERR.
            c.next_error = true;
            c.internal_error = true;
            transfer(bench, request(kss_unit::slot_word(slot, offset_of(rng)), we, rng.u32()),
                     Expected{2, true, kss_unit::kKindPslverr}, "PSLVERR of slot " + std::to_string(slot));
        }
    }
    c.internal_error = false;
    // The two Plasma words: slot 3 at offsets 0x010 and 0x020.
    for (uint32_t byte : {kss_unit::kPlasmaMaskByte, kss_unit::kPlasmaStatusByte}) {
        for (uint32_t we : {0u, kWeFull}) {
            const Port port = request(kss_unit::word_of(byte), we, rng.u32());
            bench.cycle(port);
            bench.cycle(port);
            bench.expect(bench.got.psel == (1u << kss_unit::kSlotRegs) && bench.got.paddr == (byte & 0xFFFu),
                         "a Plasma word's SETUP not on slot 3 at its offset");
            for (int cycle = 0; cycle < 8 && !bench.granted; ++cycle) bench.cycle(port);
            bench.run_idle(2);
        }
    }
    // Slot 4 wait states, with and without PSLVERR: granted in cycle 2 + W.
    for (int wait : {1, 2, 5, 17}) {
        for (bool error : {false, true}) {
            c.next_wait = wait;
            c.next_error = error;
            const uint32_t we = rng.chance(0.5) ? kWeFull : 0;
            transfer(bench, request(kss_unit::slot_word(kSlotExt, offset_of(rng)), we, rng.u32()),
                     Expected{2 + wait, error, kss_unit::kKindPslverr},
                     "slot 4 with " + std::to_string(wait) + " waits");
        }
    }
    // Unmapped slots and sub-word writes: error completion in cycle 1 (1 pause cycle).
    for (int slot = kss_unit::kSlotLastMapped + 1; slot < kss_unit::kSlotCount; ++slot) {
        for (uint32_t we : {0u, kWeFull}) {
            transfer(bench, request(kss_unit::slot_word(slot, offset_of(rng)), we, rng.u32()),
                     Expected{1, true, kss_unit::kKindUnmapped}, "unmapped slot " + std::to_string(slot));
        }
    }
    for (uint32_t we : kSubwordWrites) {
        for (int slot = 0; slot <= kSlotExt; ++slot) {
            transfer(bench, request(kss_unit::slot_word(slot, offset_of(rng)), we, rng.u32()),
                     Expected{1, true, kss_unit::kKindSubword}, "sub-word write to slot " + std::to_string(slot));
        }
        transfer(bench, request(kss_unit::word_of(kss_unit::kPlasmaMaskByte), we, rng.u32()),
                 Expected{1, true, kss_unit::kKindSubword}, "sub-word write to the Plasma mask word");
        const Port unmapped = request(kss_unit::slot_word(rng.range(5, 15), offset_of(rng)), we, rng.u32());
        bench.cycle(unmapped);
        bench.cycle(unmapped);
        bench.expect(bench.granted && bench.got.err_valid, "sub-word write to an unmapped slot: no error completion");
        bench.run_idle(2);
    }
    // Back to back: a request in the cycle after a grant finds the bridge idle.
    {
        const Port first = request(kss_unit::slot_word(0, 0x10), 0, 0);
        const Port second = request(kss_unit::slot_word(3, 0x20), kWeFull, rng.u32());
        for (int cycle = 0; cycle < 3; ++cycle) bench.cycle(first);
        bench.expect(bench.granted, "back to back: the first access granted in cycle 2");
        transfer(bench, second, Expected(), "back to back: the second access");
    }
    // A stuck completer on slot 4: the guard's abort at its limit, the bridge idle in the next
    // cycle.
    c.next_wait = -1;
    for (uint32_t we : {0u, kWeFull}) {
        const Port port = request(kss_unit::slot_word(kSlotExt, 0x100), we, rng.u32());
        for (int cycle = 0; cycle < kGuardLimit; ++cycle) bench.cycle(port);
        bench.expect(!bench.granted && bench.got.penable, "stuck completer: the ACCESS waits until the abort");
        bench.cycle(abort_cycle(port));
        bench.expect(bench.got.psel == 0 && !bench.granted && !bench.got.err_valid,
                     "stuck completer: PSEL, grant or bus error in the abort cycle");
        bench.cycle(Port());
        bench.expect(bench.model.state() == State::kIdle, "stuck completer: the bridge not idle after the abort");
    }
    // Aborts, drops, moves and hold breaks in SETUP and in ACCESS: every slot class (slot 0..3
    // and the Plasma word, slot 4 with and without wait states), both directions.
    for (int target = 0; target < 6; ++target) {
        for (uint32_t we : {0u, kWeFull}) {
            for (int at : {1, 2, 3}) {
                // Slots 0..3 and slot 4 at zero waits complete in cycle 2; slot 4 with four
                // waits is still waiting in cycle 3.
                const bool ext = target >= 4;
                if (at == 3 && target != 5) continue;
                c.next_wait = target == 5 ? 4 : 0;
                c.next_error = false;
                const uint32_t word = target == 3 ? kss_unit::word_of(kss_unit::kPlasmaMaskByte)
                                                  : kss_unit::slot_word(ext ? kSlotExt : target, offset_of(rng));
                const Port first = request(word, we, rng.u32());
                event_case(bench, first, at, Event::kAbort, 0, After::kIdle);
                event_case(bench, first, at, Event::kDrop, 0, After::kIdle);
                event_case(bench, first, at, Event::kHoldBreakIn, 0, After::kIdle);
                for (int other : {0, 1, 3}) {
                    for (After after : {After::kIdle, After::kElsewhere, After::kInWindow}) {
                        event_case(bench, first, at, Event::kMoveOut, other, after);
                    }
                }
            }
        }
    }
    // The error completion meeting an abort, a move or a drop in its cycle 1: nothing.
    for (Event event : {Event::kAbort, Event::kDrop, Event::kMoveOut}) {
        event_case(bench, request(kss_unit::slot_word(9, 0x40), 0, 0), 1, event, 0, After::kIdle);
        event_case(bench, request(kss_unit::slot_word(1, 0x40), 0x3, rng.u32()), 1, event, 1, After::kIdle);
    }
    // A request moved into the window by a hold break (a read inheriting the guard's count),
    // aborted in its SETUP.
    {
        Port elsewhere = request(ram_word(rng), kWeFull, rng.u32());
        bench.cycle(elsewhere);
        bench.cycle(elsewhere);
        const Port moved_in = request(kss_unit::slot_word(2, 0x8), 0, rng.u32());
        bench.cycle(moved_in);
        bench.cycle(abort_cycle(moved_in));
        bench.run_idle(2);
    }
    // A request in the window in the ACCESS cycle after its transfer's request left in SETUP.
    kept_cases(bench);
    // The guard's run-time limit 2: aborts in the ACCESS cycle of slots 0..3.
    limit2_abort_cases(bench);
    // Reset in operation in every state.
    for (int at = 0; at < 4; ++at) {
        const Port port = at == 3 ? request(kss_unit::slot_word(12, 0), 0, 0)
                                  : request(kss_unit::slot_word(at == 2 ? kSlotExt : 1, 0x20), kWeFull, rng.u32());
        c.next_wait = 3;
        for (int cycle = 0; cycle < (at == 3 ? 1 : at); ++cycle) bench.cycle(port);
        bench.in.rst = true;
        bench.cycle(port);
        bench.in.rst = false;
        bench.cycle(Port());
        bench.expect(bench.got.psel == 0 && !bench.got.grant && bench.got.rdata == 0, "not idle after rst");
        bench.run_idle(2);
    }
    init_transfer_cases(bench);
}

// Random traffic within the guard's port rules: a request stays stable while un-granted except
// for the guard's abort (m_mem_req low, the core still requesting, at the guard's limit or an
// earlier run-time limit) and a core hold break (a changed request with enables zero, in or
// out of the window, or the core dropping its request); out-of-window requests are granted by
// their own targets after 0 .. 3 cycles; some are the bring-up port's RAM accesses (the core's
// request at the guard then any level). Resets in operation, with noise on the port.
class Traffic {
public:
    explicit Traffic(Bench& bench) : bench_(bench), rng_(bench.rng) {}

    void run(long count) {
        bench_.completers.random_settings = true;
        for (long i = 0; i < count; ++i) step();
        bench_.completers.random_settings = false;
    }

private:
    void step() {
        if (rst_left_ > 0 || rng_.chance(0.002)) {
            rst_left_ = rst_left_ > 0 ? rst_left_ - 1 : rng_.range(0, 2);
            const bool window = rng_.chance(0.5);
            const uint32_t word = window ? kss_unit::slot_word(rng_.range(0, 15), offset_of(rng_)) : rng_.u32();
            Port noise = request(word, rng_.u32() & 0xF, rng_.u32());
            noise.port_req = rng_.chance(0.5);
            noise.core_req = rng_.chance(0.5);
            bench_.in.rst = true;
            bench_.cycle(noise);
            bench_.in.rst = false;
            return;
        }
        Port port;
        if (bench_.pending()) {
            port = current_;
            ++age_;
            if (core_owned_ && age_ >= abort_at_) {
                bench_.cycle(abort_cycle(current_));
                return;
            }
            if (core_owned_ && rng_.chance(0.05)) {
                if (rng_.chance(0.3)) {
                    bench_.cycle(drop_cycle());
                    return;
                }
                // A hold break: the guard forwards the changed request with enables zero.
                current_ = request(pick_word(), 0, rng_.u32());
                other_wait_ = 0;
                other_latency_ = pick_latency();
                port = current_;
            } else if (port.we == 0 && rng_.chance(0.2)) {
                port.wdata = rng_.u32();  // a paused read's write data is not held
                current_ = port;
            }
            ++other_wait_;
        } else if (rng_.chance(0.75)) {
            core_owned_ = true;
            const uint32_t word = pick_word();
            const int kind = rng_.range(0, 99);
            const uint32_t we = kind < 45 ? 0 : kind < 85 ? kWeFull : kSubwordWrites[rng_.range(0, 5)];
            current_ = request(word, we, rng_.u32());
            if (!kss_unit::bridge_window(word) && rng_.chance(0.3)) {
                // The bring-up port's RAM access: the core's request at the guard any level.
                core_owned_ = false;
                current_.addr = ram_word(rng_);
                current_.core_req = rng_.chance(0.5);
            }
            age_ = 0;
            abort_at_ = rng_.chance(0.1) ? rng_.range(2, 8) : kRandomGuardLimit;
            other_wait_ = 1;
            other_latency_ = pick_latency();
            port = current_;
        } else {
            port = Port();
            port.core_req = false;
        }
        port.other_grant = !kss_unit::bridge_window(port.addr) && other_wait_ > other_latency_;
        bench_.cycle(port);
    }

    uint32_t pick_word() {
        if (rng_.chance(0.04)) return kScrubCtrlWord;  // kite_scrub CTRL, the init's write
        const int pick = rng_.range(0, 99);
        if (pick < 25) return kss_unit::slot_word(rng_.range(0, 3), offset_of(rng_));
        if (pick < 45) return kss_unit::slot_word(kSlotExt, offset_of(rng_));
        if (pick < 52) {
            return kss_unit::word_of(rng_.chance(0.5) ? kss_unit::kPlasmaMaskByte : kss_unit::kPlasmaStatusByte);
        }
        if (pick < 62) return kss_unit::slot_word(rng_.range(5, 15), offset_of(rng_));
        return elsewhere_word(rng_);
    }

    int pick_latency() { return rng_.chance(0.5) ? 0 : rng_.range(1, 3); }

    Bench& bench_;
    Random& rng_;
    Port current_;
    bool core_owned_ = true;
    int age_ = 0;
    int abort_at_ = kRandomGuardLimit;
    int other_wait_ = 0;
    int other_latency_ = 0;
    int rst_left_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
    const uint64_t seed = kss_unit::seed_from_args(argc, argv);
    Bench bench(seed, argc, argv);
    Cases& cases = bench.cases;
    // The plan: the state table's rows for slots 0..3 and slot 4, both directions.
    cases.declare("IDLE: no bridge request");
    for (const char* dir : {"read", "write"}) {
        const std::string d = dir;
        cases.declare("IDLE: request of slots 0..3, " + d + " -> SETUP");
        cases.declare("IDLE: request of slot 4, " + d + " -> SETUP");
        cases.declare("IDLE: Plasma IRQ mask word, " + d + " -> SETUP of slot 3");
        cases.declare("IDLE: Plasma IRQ status word, " + d + " -> SETUP of slot 3");
        cases.declare("IDLE: unmapped slot, " + d + " -> ERROR");
    }
    for (uint32_t we : kSubwordWrites) {
        char name[80];
        std::snprintf(name, sizeof name, "IDLE: sub-word write, enables %x%x%x%x -> ERROR", (we >> 3) & 1,
                      (we >> 2) & 1, (we >> 1) & 1, we & 1);
        cases.declare(name);
    }
    cases.declare("IDLE: sub-word write to an unmapped slot -> ERROR (either kind)");
    cases.declare("IDLE: request moved into the window by a hold break");
    for (const char* cls : {"slots 0..3", "slot 4"}) {
        for (const char* dir : {"read", "write"}) {
            const std::string prefix = std::string(cls) + ", " + dir + ": ";
            for (const char* event : {"still requested", "hold break in the window", "moved out of the window",
                                      "guard's abort", "core dropped its request"}) {
                cases.declare("SETUP, " + prefix + event);
            }
            for (const char* event : {"still requested, PREADY high", "still requested, PSLVERR",
                                      "hold break in the window", "moved out of the window", "guard's abort",
                                      "core dropped its request"}) {
                cases.declare("ACCESS, " + prefix + event);
            }
            if (std::string(cls) == "slot 4") {
                cases.declare("ACCESS, " + prefix + "still requested, PREADY low");
            } else {
                for (const char* event : {"request out of the window since a move",
                                          "second hold break, back into the window after a move in SETUP",
                                          "idle port after the moved request's grant elsewhere",
                                          "new request elsewhere after the moved request's grant elsewhere",
                                          "new request in the window after the moved request's grant elsewhere"}) {
                    cases.declare("ACCESS, " + prefix + event);
                }
            }
        }
    }
    // Directed cases of the kept rule and of the guard's limit 2, one word of each class.
    const uint32_t plasma_word = kss_unit::word_of(kss_unit::kPlasmaMaskByte);
    for (uint32_t word : {kss_unit::slot_word(0, 0), plasma_word, kss_unit::slot_word(kSlotExt, 0)}) {
        for (uint32_t we : {0u, kWeFull}) cases.declare(kept_case_name(Rejoin::kNewRequest, we, word));
        cases.declare(kept_case_name(Rejoin::kSecondHoldBreak, 0, word));
    }
    for (uint32_t word : {kss_unit::slot_word(0, 0), plasma_word}) {
        for (uint32_t we : {0u, kWeFull}) cases.declare(limit2_case_name(word, we));
    }
    cases.declare("ERROR: still requested, kind UNMAPPED");
    cases.declare("ERROR: still requested, kind SUBWORD");
    cases.declare("ERROR: still requested (sub-word write to an unmapped slot)");
    cases.declare("ERROR: not still requested (guard's abort)");
    cases.declare("ERROR: not still requested (moved out of the window)");
    cases.declare("ERROR: not still requested (core dropped its request)");
    for (const char* state : {"IDLE", "SETUP", "ACCESS", "ERROR"}) {
        cases.declare(std::string("reset in operation in ") + state);
    }
    // The bridge's flag: directed against each of its conditions, and in the random traffic.
    cases.declare("directed: init_transfer: CTRL write, INIT set: high in SETUP and ACCESS", 3);
    cases.declare("directed: init_transfer: CTRL.INIT write with PSLVERR: high in SETUP, ACCESS");
    cases.declare("directed: init_transfer: CTRL write, INIT clear: low", 3);
    cases.declare("directed: init_transfer: another offset of slot 0: low", 10);
    cases.declare("directed: init_transfer: offset 0x008 of slots 1..4: low", 5);
    cases.declare("directed: init_transfer: read of CTRL (write data bit 8 set): low");
    cases.declare("directed: init_transfer: sub-word write of CTRL (ERROR): low", 6);
    cases.declare("directed: init_transfer: CTRL.INIT write aborted in SETUP: high, PSEL low");
    cases.declare("directed: init_transfer: CTRL.INIT write dropped in SETUP: high, PSEL low");
    cases.declare("directed: init_transfer: CTRL.INIT write aborted in ACCESS: high, withheld");
    cases.declare("directed: init_transfer: rst in the SETUP of a CTRL.INIT write: low after");
    cases.declare("directed: init_transfer: hold break out of the window in SETUP: high");
    cases.declare("directed: init_transfer: hold break in the window in SETUP: high");
    cases.declare("directed: init_transfer: hold break out of the window after SETUP: high");
    cases.declare("init_transfer high in SETUP");
    cases.declare("init_transfer high in ACCESS");
    cases.declare("init_transfer high in a SETUP with PSEL low");
    cases.declare("init_transfer high in a withheld ACCESS");

    // Random initial state: a few cycles of noise before the first reset edge.
    Random& rng = bench.rng;
    for (int i = 0; i < 4; ++i) {
        bench.in.rst = false;
        Port noise = request(rng.u32(), rng.u32() & 0xF, rng.u32());
        noise.port_req = rng.chance(0.5);
        bench.cycle(noise);
    }
    bench.reset(1);
    bench.run_idle(1);
    directed(bench);
    const long directed_cycles = bench.cycles;
    const long random_cycles = 100000;
    Traffic traffic(bench);
    traffic.run(random_cycles);

    int failures = cases.print();
    auto figure = [&failures](const char* name, long value, bool pass) {
        std::printf("FIGURE kss_apb_bridge %-71s %10ld %s\n", name, value, pass ? "PASS" : "FAIL");
        if (!pass) ++failures;
    };
    figure("cycles compared with the model", bench.compared, bench.compared >= random_cycles);
    figure("directed cycles", directed_cycles, true);
    figure("zero-wait APB accesses (slots 0..4) paused 2 cycles", g_pause_zero_wait.met,
           g_pause_zero_wait.total > 0 && g_pause_zero_wait.met == g_pause_zero_wait.total);
    figure("error completions (unmapped slot, sub-word write) paused 1 cycle", g_pause_error.met,
           g_pause_error.total > 0 && g_pause_error.met == g_pause_error.total);
    figure("slot 4 accesses after W wait states (PSLVERR or not) paused 2 + W cycles", g_pause_pslverr_waits.met,
           g_pause_pslverr_waits.total > 0 && g_pause_pslverr_waits.met == g_pause_pslverr_waits.total);
    figure("APB3: SETUPs of slots 0..3", bench.setups_internal, bench.setups_internal > 100);
    figure("APB3: SETUPs of slots 0..3 followed by their ACCESS", bench.setups_followed, bench.setups_followed > 100);
    figure("APB3: SETUPs of slots 0..3 of an aborted write (no ACCESS, no PSEL)", bench.setups_aborted_write,
           bench.setups_aborted_write > 0);
    figure("APB3: SETUPs of slots 0..3 cut by rst", bench.setups_cut_by_rst, true);
    // The run's last SETUP may be left open at its end.
    const long accounted = bench.setups_followed + bench.setups_aborted_write + bench.setups_cut_by_rst;
    figure("APB3: SETUPs of slots 0..3 accounted for", accounted,
           accounted == bench.setups_internal || accounted + 1 == bench.setups_internal);
    figure("APB3 sequence faults on the design's bus", bench.sequence_faults, bench.sequence_faults == 0);
    figure("mismatches against the model", bench.mismatches(), bench.mismatches() == 0);
    figure("failed directed expectations", bench.faults, bench.faults == 0);
    tb_unit::Verdict verdict;
    verdict.require(bench.mismatches() == 0, "outputs differ from the model");
    verdict.require(bench.sequence_faults == 0, "the APB3 sequence was broken");
    verdict.require(bench.faults == 0, "a directed expectation failed");
    verdict.require(failures == 0, "a case of the test plan was not reached or a figure missed");
    std::printf("kss_apb_bridge unit seed %llu\n", static_cast<unsigned long long>(seed));
    return verdict.finish();
}
