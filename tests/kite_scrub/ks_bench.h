// Block-level bench of kite_scrub: drives the design and the reference model with the same
// inputs, compares every output every cycle, keeps the RAM model, its shadow and the figures.
#pragma once
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "ks_code.h"
#include "ks_model.h"
#include "ks_ram.h"

#ifndef HARNESS_RAM_BYTES_LOG2
#define HARNESS_RAM_BYTES_LOG2 13
#endif
#ifndef HARNESS_INIT_ON_RESET
#define HARNESS_INIT_ON_RESET 1
#endif

namespace ks {

inline Params harness_params() {
    Params params;
    params.ram_bytes_log2 = HARNESS_RAM_BYTES_LOG2;
    params.init_on_reset = HARNESS_INIT_ON_RESET;
    return params;
}

struct RunOptions {
    int rand_reset = 2;
    uint64_t seed = 0;
};
extern RunOptions g_run_options;

struct MasterRequest {
    bool valid = false;
    uint32_t addr = 0;
    uint8_t we = 0;
    uint32_t wdata = 0;
};

class Master {
public:
    virtual ~Master() = default;
    virtual MasterRequest request() = 0;
    // Clock edge with this cycle's s_mem_grant and s_mem_rdata (the data phase of the
    // access granted one cycle earlier).
    virtual void edge(bool grant, uint32_t rdata) = 0;
    virtual void on_reset() {}
};

class IdleMaster : public Master {
public:
    explicit IdleMaster(uint64_t seed) : rng_(seed) {}
    MasterRequest request() override { return garbage_; }
    void edge(bool, uint32_t) override {
        garbage_.addr = rng_.u32();
        garbage_.we = static_cast<uint8_t>(rng_.u32() & 0xF);
        garbage_.wdata = rng_.u32();
    }

private:
    Rng rng_;
    MasterRequest garbage_;
};

struct RandomMasterConfig {
    double p_gap = 0.2;        // no request in a cycle between requests
    double p_read = 0.5;
    double p_withdraw = 0.0;   // per paused cycle: the request is withdrawn
    double p_change = 0.0;     // per paused cycle: address, enables or data changed (hold break)
    uint32_t word_lo = 0;
    uint32_t word_hi = 0;      // 0: the whole RAM
};

// Random reads and writes (any enable pattern), held while paused, sometimes withdrawn.
class RandomMaster : public Master {
public:
    RandomMaster(const Params& params, const RandomMasterConfig& config, uint64_t seed);
    MasterRequest request() override { return current_; }
    void edge(bool grant, uint32_t rdata) override;
    void on_reset() override { fresh(); }
    RandomMasterConfig config;
    uint64_t requests = 0;
    uint64_t withdrawn = 0;
    uint64_t changed = 0;

private:
    void fresh();
    Params params_;
    Rng rng_;
    MasterRequest current_;
};

struct DirectedAccess {
    MasterRequest req;
    uint32_t gap = 0;          // idle cycles before it is presented
    int withdraw_after = -1;   // withdrawn after this many paused cycles
    std::function<void(uint32_t rdata)> done;   // read data, in its data phase
};

class DirectedMaster : public Master {
public:
    std::deque<DirectedAccess> queue;
    uint64_t completed = 0;
    uint64_t withdrawn = 0;
    uint32_t paused = 0;
    MasterRequest request() override;
    void edge(bool grant, uint32_t rdata) override;
    void on_reset() override { queue.clear(); paused = 0; dphase_ = false; }
    bool empty() const { return queue.empty() && !dphase_; }

private:
    bool dphase_ = false;
    std::function<void(uint32_t)> dphase_done_;
};

struct ApbOp {
    bool write = false;
    uint32_t addr = 0;
    uint32_t wdata = 0;
    std::function<void(uint32_t rdata, bool slverr)> done;
};

// APB requester: one transfer at a time, setup then access phase; between queued transfers a
// background poller can read every offset in turn, so the register state is compared too.
class ApbHost {
public:
    std::deque<ApbOp> queue;
    bool poll = true;
    uint64_t transfers = 0;
    uint64_t polled_reads = 0;
    void drive(Inputs& in);
    // At the edge ending a cycle, with that cycle's outputs.
    void edge(const Outputs& out);
    void on_reset() { phase_ = 0; }
    // Nothing queued and no queued transfer in progress (a poll may be).
    bool idle() const { return queue.empty() && (phase_ == 0 || current_polled_); }
    // In the access phase of a write of this cycle.
    bool access_write(uint32_t& addr, uint32_t& wdata) const;
    std::string error;

private:
    int phase_ = 0;   // 0 idle, 1 setup, 2 access
    ApbOp current_;
    bool current_polled_ = false;
    uint32_t poll_index_ = 0;
};

struct Figures {
    uint64_t master_cycles = 0;       // cycles with s_mem_req high
    uint64_t master_grants = 0;
    uint64_t master_pauses = 0;
    uint64_t added_delay = 0;         // master on the port, RAM grants, s_mem_grant low, or late data
    uint64_t forced_steals = 0;       // engine request issued while s_mem_req high
    uint64_t idle_steals = 0;         // engine request issued in an idle cycle
    uint64_t pauses_unexplained = 0;  // zero-wait RAM: a pause with no forced steal in its cycle
    uint64_t pauses_after_idle_steal = 0;
    uint64_t max_pauses_per_forced = 0;
    uint64_t passes = 0;
    uint64_t max_pass_cycles = 0;
    uint64_t writebacks = 0;
    uint64_t ce_expected = 0;         // lanes read with one error, by the shadow
    uint64_t ue_expected = 0;         // lanes read with two errors
    uint64_t master_reads_checked = 0;
    uint64_t master_lanes_corrected = 0;   // master read lanes with one error, returned right
    uint64_t master_lanes_flagged = 0;     // master read lanes with two errors, s_mem_rerr set
};

class Dut;

class Bench {
public:
    Bench(const std::string& name, uint64_t seed, bool random_init = true);
    ~Bench();

    Params params;
    Model model;
    Ram13 ram;
    std::unique_ptr<Master> master;
    ApbHost apb;
    bool rst = true;
    uint64_t cycle = 0;
    Figures figures;
    // Intended data of every lane and whether it is known (written by the master or init).
    std::vector<uint32_t> shadow;
    std::vector<uint8_t> known;
    // Overrides the RAM's grant: -1 keeps it, 0 or 1 forces it.
    std::function<int(const Outputs&)> grant_hook;
    // Called every cycle after the compare, before the edge.
    std::function<void()> on_cycle;
    Inputs in;
    Outputs out;
    Decision decision;
    // Pass intervals are measured only while this holds (set by a test).
    bool measure_pass = false;
    // The zero-wait pause accounting is checked only while this holds.
    bool zero_wait_accounting = false;
    // The armed injection the bench expects a write to take (mask 0: none).
    uint16_t inject_mask = 0;
    int inject_lane = 0;
    uint64_t inject_taken = 0;

    bool step();
    bool run(uint64_t cycles);
    template <typename Until>
    bool run_until(uint64_t limit, Until until) {
        for (uint64_t i = 0; i < limit; ++i) {
            if (!step()) return false;
            if (until()) return true;
        }
        return fail("timed out waiting for a condition");
    }
    bool fail(const std::string& why);
    bool failed() const { return !error_.empty(); }
    // Number of wrong bits of a lane against its intended data (the shadow).
    int lane_errors(uint32_t word, int lane) const;
    // Back-door load of a word with valid check bits.
    void load_word(uint32_t word, uint32_t data);
    // Reset of the design for the given number of cycles.
    bool reset(int cycles = 1);
    // Register access through the APB host, run to completion.
    bool apb_read(uint32_t addr, uint32_t& value, bool* slverr = nullptr);
    bool apb_write(uint32_t addr, uint32_t value, bool* slverr = nullptr);
    void apb_write_async(uint32_t addr, uint32_t value);
    // Lanes of known words that hold exactly this many wrong bits.
    uint64_t count_error_lanes(int weight) const;
    bool all_known() const;
    uint64_t cycle_of_last_pass = 0;
    // SCRUB_END as the bench wrote it: a scrub read of it granted is a pass in the figures.
    uint32_t range_end = 0;
    // Expected lane error counts (by the shadow) summed up to and including the edge that
    // ended the given recent cycle (the last eight are kept).
    uint64_t cum_ce(uint64_t at) const { return cum_ce_[at % 8]; }
    uint64_t cum_ue(uint64_t at) const { return cum_ue_[at % 8]; }

private:
    bool compare(const Outputs& expected, const Outputs& actual);
    bool check_cycle();
    void edge_checks();
    std::string name_;
    std::unique_ptr<Dut> dut_;
    bool compare_on_ = false;
    // Previous cycle's port, for the stability check.
    bool prev_valid_ = false;
    bool prev_req_ = false, prev_grant_ = false;
    uint32_t prev_addr_ = 0;
    uint8_t prev_we_ = 0;
    uint64_t prev_wdata_ = 0;
    bool prev_inject_write_ = false;
    bool prev_master_owner_ = false;
    uint32_t prev_mem_addr_ = 0;
    uint8_t prev_mem_we_ = 0;
    uint32_t prev_mem_wdata_ = 0;
    // Expected data phase of a master read granted last cycle.
    bool dph_expect_ = false;
    uint32_t dph_data_ = 0;
    uint8_t dph_known_ = 0;
    uint8_t dph_single_ = 0;
    uint8_t dph_double_ = 0;
    // Lane errors of the read granted last cycle (master or scrub), counted at its data phase.
    bool read_dph_ = false;
    int read_ce_ = 0;
    int read_ue_ = 0;
    // Pause accounting.
    uint64_t pauses_current_forced_ = 0;
    bool last_steal_forced_ = false;
    bool in_forced_steal_ = false;
    bool prev_engine_idle_issue_ = false;
    bool pass_seen_ = false;
    uint64_t pass_start_ = 0;
    uint64_t cum_ce_[8] = {};
    uint64_t cum_ue_[8] = {};
    std::string error_;
};

// A test's figure line: name, value, target verdict.
void figure(const char* name, double value, const char* unit, bool pass);
extern int g_figure_failures;

}  // namespace ks
