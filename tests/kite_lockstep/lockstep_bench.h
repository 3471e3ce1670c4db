// Block-level bench of kite_lockstep: two instruction-set-model cores (primary on a memory
// model, shadow fed only through the block's shd_in), an APB driver, shadow output flips, and
// the reference model compared with every output of the design in every cycle.
#pragma once
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "kl_model.h"
#include "mips_iss.h"
#include "program_gen.h"

namespace kl_tb {

// Parameters of the build under test, from the design-side file of the build.
kl::Params build_params();

// The design (or, in the model-only build, a second model standing in for it).
class Dut {
public:
    virtual ~Dut() = default;
    virtual kl::Outputs eval(const kl::Inputs& in) = 0;
    virtual void tick() = 0;
};
std::unique_ptr<Dut> make_dut(const kl::Params& params);
// Hands the run's plusargs to the simulator (random initial state and its seed).
void start_simulator(int argc, char** argv);

class Rng {
public:
    explicit Rng(uint64_t seed) : engine_(seed) {}
    uint32_t u32() { return uint32_t(engine_()); }
    uint64_t u64() { return engine_(); }
    uint32_t below(uint32_t bound) { return uint32_t(engine_() % bound); }
    bool chance(double probability) {
        return std::uniform_real_distribution<double>(0.0, 1.0)(engine_) < probability;
    }

private:
    std::mt19937_64 engine_;
};

uint64_t mix64(uint64_t value);

// One core copy: the instruction-set model behind a Plasma-style port. Idle cycles (request
// low) come from a function of the core's own cycles since its reset, so both copies idle
// alike; what the port shows while idle, and the write data of a read, is junk from a random
// source of each copy's own, so the two sides differ there at random.
class CoreSide {
public:
    CoreSide(const kl::Params& params, uint32_t entry, uint64_t idle_key, uint32_t idle_per_256,
             uint64_t junk_seed);
    void present();                  // this cycle's outputs into out
    void edge(uint64_t bundle);      // clock edge with this cycle's input bundle
    kl::CoreOut out;
    tb::MipsIss iss;
    uint64_t since_reset = 0;

private:
    uint32_t aux_value() const;
    kl::Params params_;
    uint64_t idle_key_;
    uint32_t idle_per_256_;
    Rng junk_;
    uint64_t executed_base_ = 0;
    uint64_t input_state_ = 0;
};

// Memory of the primary: 64K words, a grant with a chosen probability, data phase next cycle.
class Memory {
public:
    explicit Memory(uint64_t seed) : words(1u << 16, 0), rng_(seed) {}
    void load(const std::map<uint32_t, uint32_t>& image);
    uint32_t read_byte_addr(uint32_t byte_addr) const { return words[(byte_addr >> 2) & 0xFFFF]; }
    std::vector<uint32_t> words;
    double grant_probability = 0.8;
    // Per cycle: decide the grant and the rdata of the cycle, then the edge.
    void present(bool req);
    void edge(const kl::CoreOut& request);
    bool grant = false;
    uint32_t rdata = 0;

private:
    Rng rng_;
    bool phase_valid_ = false;
    uint32_t phase_data_ = 0;
};

struct ApbResult {
    uint32_t rdata = 0;
    bool slverr = false;
};

// A single-bit flip of the shadow's output, as the comparator sees it, in one cycle.
struct Flip {
    int field = -1;
    int bit = 0;
};

class Bench {
public:
    Bench(const std::string& name, uint64_t seed);
    ~Bench();

    kl::Params params;
    kl::Model model;
    std::unique_ptr<Dut> dut;
    Memory mem;
    std::unique_ptr<CoreSide> primary;
    std::unique_ptr<CoreSide> shadow;
    Rng rng;

    // Inputs of the next cycle, set by tests.
    bool rst = false;
    bool core_reset_extra = false;   // primary core reset beyond rst
    double irq_probability = 0.05;
    std::vector<Flip> flips;         // applied to the shadow's outputs in the next cycle only
    std::function<void(Bench&)> on_prepare;   // called between prepare() and finish() by step()
    // The bench's own expectation, from the specification's compare rules: a flip of a compared
    // field of a shadow in lockstep is flagged in that field; nothing else is. Off where a test
    // makes differences the bench does not predict (self-tests, perturbed inputs).
    bool predict = true;
    uint32_t harness_enables = 0x1F;   // fields of the enabled groups, as the test set CTRL
    uint32_t shadow_rdata_xor = 0;   // applied to the shadow's read data in the next cycle only

    kl::Inputs next_in;

    // State after the last step.
    kl::Inputs last_in;
    kl::Outputs last_out;
    uint64_t cycle = 0;              // harness cycles
    uint64_t since_rst = 0;          // cycles with rst low since the last rst cycle
    bool started = false;            // a reset edge has passed: outputs are checked
    uint64_t mismatch_cycles = 0;    // cycles with mismatch high
    uint64_t armed_cycles = 0;       // cycles compared with rst low, since_rst >= DELAY
    uint64_t unqualified_differ = 0; // armed cycles whose unqualified outputs differ
    std::deque<kl::CoreOut> primary_history;   // primary's outputs, newest first
    // Bench figures of predicted flips.
    uint64_t flips_expected = 0;     // flips of a compared field, armed, group enabled
    uint64_t flips_silent = 0;       // flips that must not alarm (not compared, disabled, warm-up)
    uint64_t flips_flagged = 0;      // expected flips flagged in their field within two cycles
    uint64_t flips_missed = 0;
    uint64_t false_alarms = 0;       // cycles with a flagged field no flip explains
    uint64_t latency_hist[3] = {};   // flagged flips by latency in cycles (1 or 2)
    uint64_t pair_cycles = 0;        // cycles whose two-rail pair the bench checked
    uint64_t pair_equal_cycles = 0;  // of those, cycles with the pair equal (error recorded)
    // Whether a flip of this field would be compared in the prepared cycle.
    bool qualified(int field) const;
    bool armed_next() const { return !rst && since_rst >= uint64_t(params.delay); }

    // Loads a program into memory and rebuilds both cores at its entry.
    void load_program(const std::map<uint32_t, uint32_t>& image, uint32_t entry);
    // One cycle: prepare() presents the cores and memory into next_in (a test may look at it
    // and set flips), finish() applies the flips, compares and clocks.
    void prepare();
    void finish();
    void step();
    void run(uint64_t cycles);
    void reset(int cycles);
    // Drives the APB inputs of the cycles to come directly (for accesses timed to the cycle).
    void drive_apb(bool psel, bool penable, bool pwrite, uint32_t paddr, uint32_t pwdata);
    ApbResult apb_read(uint32_t offset);
    ApbResult apb_write(uint32_t offset, uint32_t data);
    // Primary outputs of DELAY cycles ago: what meets this cycle's shadow outputs.
    kl::CoreOut delayed_primary() const;

    bool ok() const { return errors_ == 0; }
    bool fail(const std::string& what);
    const std::string& name() const { return name_; }

private:
    bool apb_psel_ = false;
    bool apb_penable_ = false;
    bool apb_pwrite_ = false;
    uint32_t apb_paddr_ = 0;
    uint32_t apb_pwdata_ = 0;
    std::string name_;
    int errors_ = 0;
    uint64_t idle_key_;
    bool irq_level_ = false;
    struct Outstanding {
        uint64_t cycle;
        int field;
    };
    std::vector<Outstanding> outstanding_;
    kl::Inputs in_before_flips_;
    bool pair_prev_p_ = false;
    bool pair_prev_rst_ = false;
    void check_pair(const kl::Outputs& got);
    bool qualified_in(const kl::Inputs& in, int field) const;
    void track_flags(uint32_t fields);
    uint32_t entry_ = kProgramBase;
};

// Parsed run options: +verilator+seed+N.
extern uint64_t g_seed;

}  // namespace kl_tb
