// System bench of kite_subsys: the design with its environment (primary and shadow cores,
// four 13-bit RAM banks, a peripheral on m_sys_*, an APB completer on m_apb_*, external
// interrupt lines, a JTAG host on the pins) and the composed reference model beside it.
#pragma once
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "drivers.h"
#include "host.h"
#include "jtag_model.h"
#include "ks_ram.h"
#include "kss_model.h"

#ifndef KSS_EXT_IRQ_W
#define KSS_EXT_IRQ_W 4
#endif
#ifndef KSS_DELAY
#define KSS_DELAY 2
#endif
#ifndef KSS_RAM_BYTES_LOG2
#define KSS_RAM_BYTES_LOG2 13
#endif
#ifndef KSS_TIMEOUT
#define KSS_TIMEOUT 256
#endif

class Vkite_subsys;
class VerilatedContext;

namespace kss {

// Run options from the plusargs.
extern int g_rand_reset;
extern uint64_t g_seed;

// Peripheral on m_sys_*: a word memory, wait states per access, a stuck mode, and the
// acknowledge register of the external interrupt sources.
class SysPeripheral {
public:
    explicit SysPeripheral(uint64_t seed) : rng(seed) {}
    static constexpr uint32_t kAckWord = 0x30000000u >> 2;   // write: ones in [15:8] drop those lines
    uint32_t wait_lo = 0, wait_hi = 0;
    bool stuck = false;
    std::map<uint32_t, uint32_t> mem;
    uint32_t acked = 0;        // lines to drop at the next edge
    uint64_t accesses = 0;
    uint64_t request_cycles = 0;   // cycles of the current request so far
    bool grant(bool req);
    uint32_t rdata() const { return rdata_; }
    void edge(bool req, uint32_t addr, uint8_t we, uint32_t wdata, bool granted);
    tb::Rng rng;

private:
    bool presenting_ = false;
    uint32_t wait_ = 0, latency_ = 0;
    uint32_t rdata_ = 0;
};

// APB completer on slot 4: a word memory, wait states, PSLVERR above an offset, stuck mode.
class ApbCompleter {
public:
    explicit ApbCompleter(uint64_t seed) : rng(seed) {}
    uint32_t wait_lo = 0, wait_hi = 0;
    bool stuck = false;
    uint32_t error_from = 0x800;   // offsets at and above it answer PSLVERR
    std::map<uint32_t, uint32_t> mem;
    uint64_t transfers = 0;
    uint64_t ended_early = 0;      // PSEL fell before PREADY (withdrawn transfers)
    uint64_t setup_only = 0;       // a SETUP cycle not followed by its ACCESS
    // Outputs of this cycle from the request of this cycle.
    void eval(bool psel, bool penable, bool pwrite, uint32_t paddr, bool* pready, bool* pslverr,
              uint32_t* prdata);
    void edge(bool psel, bool penable, bool pwrite, uint32_t paddr, uint32_t pwdata);
    std::string error;
    tb::Rng rng;

private:
    bool access_ = false;
    uint32_t count_ = 0, latency_ = 0;
    uint32_t addr_ = 0;
    bool setup_last_ = false;
};

// One core's slot: its driver, held in reset while its reset input is high. A core held in
// reset presents no request, or, like a Plasma-class core that ties s_core_req high, its
// reset-vector fetch (word 0, a read) in every cycle.
struct CoreSlot {
    std::unique_ptr<tb::CoreDriver> driver;
    bool requests_in_reset = false;
    tb::CoreRequest request(bool in_reset) const {
        if (in_reset && requests_in_reset) {
            tb::CoreRequest fetch;
            fetch.valid = true;
            return fetch;
        }
        return (in_reset || !driver) ? tb::CoreRequest() : driver->request();
    }
};

struct Figures {
    uint64_t compared_cycles = 0;
    uint64_t unknown_rdata_cycles = 0;   // s_core_rdata not compared (slots 1 and 2 read data)
    uint64_t rail_cycles = 0;
    uint64_t ram_core_accesses = 0;   // granted core accesses of the RAM window, all compared
};

class Bench {
public:
    explicit Bench(const std::string& name, uint64_t seed);
    ~Bench();

    Params params;
    Model model;
    jtag::Model jtag_model;
    jtag::Host host;
    ks::Ram13 ram;
    SysPeripheral sys;
    ApbCompleter apb;
    CoreSlot primary;
    CoreSlot shadow;
    uint32_t ext_irq = 0;
    bool rst = true;
    bool boot_done = false;
    uint64_t cycle = 0;
    Figures figures;
    // Set by a test: flips bits of the shadow's outputs in the current cycle.
    kl::CoreOut shadow_flip;
    std::function<void()> on_cycle;   // before the comparison of every cycle
    std::function<void()> after_edge;
    // Outputs of the design and of the model in the cycle last run.
    Outputs want;
    struct Seen {
        bool core_grant, core_pause, core_irq, core_rst, sys_req, apb_psel, apb_penable, error_p, error_n;
        bool fault, trace_frozen, init_done, ram_req, ram_grant;
        // Driven by the harness: the loader's core-reset request in the clk domain and the
        // loader's bring-up request (its model's, as the bring-up port receives it).
        bool core_rst_req, dbg_req;
        uint32_t core_rdata, sys_addr, ram_addr;
        uint8_t sys_we, fault_code, ram_we;
        uint64_t shd_in;
    } seen{};
    tb::CoreRequest core_req;   // the primary's request of the cycle last run
    uint32_t seen_ext = 0;      // ext_irq as driven in the cycle last run
    bool core_rst_req() const { return rst_req_ff2_; }
    bool tck_request() const { return sysctl_req_; }

    // The power-up sequence: TRST* and rst low together, TAP reset, rst released.
    bool start();
    // From the random initial state: TRST* low from the start, two cycles with rst low, then
    // rst for exactly one cycle; the checkers and the comparison judge from that reset edge.
    bool start_single_reset();
    // One clk cycle (with the tck edges that fall inside it).
    bool step();
    bool run(uint64_t cycles);
    bool run_until(uint64_t limit, const std::function<bool()>& until, const std::string& what);
    // Runs until the host's queue is empty.
    bool run_host(uint64_t limit = 20000000);
    // Actions on the shadow's driver, applied DELAY cycles after the primary's.
    void shadow_later(std::function<void()> action);
    // Both drivers replaced: the primary now, the shadow DELAY cycles later.
    void set_cores(std::function<tb::CoreDriver*()> make);

    bool fail(const std::string& why);
    bool failed() const { return !error_.empty(); }
    const std::string& error() const { return error_; }
    // The RAM word as the banks hold it, corrected lane by lane.
    uint32_t ram_data(uint32_t byte_addr) const;
    void load_word(uint32_t word, uint32_t data);
    // Shadow of the intended RAM content, for the error counts.
    std::vector<uint32_t> intended;
    std::vector<uint8_t> known;
    uint64_t ce_expected = 0;
    uint64_t ue_expected = 0;
    int lane_errors(uint32_t word, int lane) const;
    // Log of the guard's bring-up answers (the model's), in order.
    struct DbgAnswer {
        uint32_t rdata;
        uint8_t rresp;
    };
    std::deque<DbgAnswer> dbg_answers;
    bool compare_tdo = true;
    // No lockstep error is expected: the pair must stay complementary (a test that injects a
    // shadow fault clears it).
    bool clean_lockstep = true;

private:
    void print_cycle() const;
    bool compare(const Outputs& want);
    void tck_edge(bool rise);
    void ram_edge_checks(bool granted, uint32_t word, uint8_t we, uint64_t wdata, const Inputs& in);

    std::string name_;
    std::unique_ptr<VerilatedContext> context_;
    std::unique_ptr<Vkite_subsys> top_;
    std::string error_;
    bool compare_on_ = false;
    uint64_t trace_from_ = 0;
    int64_t now_ = 0;
    int64_t next_tck_ = 0;
    bool next_tck_rise_ = true;
    bool tck_running_ = false;
    bool tck_ = false, tms_ = true, tdi_ = false;
    bool trst_n_ = true;
    // The loader's core-reset request: the tck side (falling edge, Update-DR of SYSCTL)
    // and the two clk flops without reset (kite-jtag specification, "Core-reset request").
    bool sysctl_req_ = false;
    uint32_t sysctl_shift_ = 0;
    bool rst_req_ff1_ = false, rst_req_ff2_ = false;
    bool shadow_in_reset_ = true;
    std::deque<std::pair<uint64_t, std::function<void()>>> shadow_actions_;
    bool read_dph_ = false;
    int read_ce_ = 0, read_ue_ = 0;
    Inputs in_;
};

// Host-side sequences: ACCESS for the first word of a block, STREAM for the rest.
struct Loader {
    jtag::Host& host;
    void write(uint32_t word_addr, const std::vector<uint32_t>& words);
    std::vector<int> read(uint32_t word_addr, size_t count);
    int access(uint32_t op, uint32_t addr, uint32_t wdata);
    int poll();
    int status();
    // A STATUS scan that clears the sticky overrun flag.
    int clear_overrun();
    int sysctl(bool set, bool clear);
};

}  // namespace kss
