// Traffic sources of the top-level harness: the GCD core, random and directed core
// traffic, and the bring-up host.
#pragma once
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <string>

#include "mips_iss.h"
#include "tb_common.h"

namespace tb {

class CoreDriver {
public:
    virtual ~CoreDriver() = default;
    virtual CoreRequest request() = 0;
    // Clock edge with this cycle's s_core_grant and s_core_rdata.
    virtual void edge(bool grant, uint32_t rdata) = 0;
    virtual void on_reset() {}
};

class IdleCore : public CoreDriver {
public:
    CoreRequest request() override { return CoreRequest(); }
    void edge(bool, uint32_t) override {}
};

enum class HoldBreak { kNone, kAddress, kEnables, kData, kDrop };

struct DirectedAccess {
    CoreRequest req;
    // After this many paused cycles the request is changed (or dropped).
    int break_after = -1;
    HoldBreak how = HoldBreak::kNone;
    uint32_t new_addr = 0;
    uint8_t new_we = 0;
    uint32_t new_wdata = 0;
};

// A queue of scripted core accesses, each held until granted.
class DirectedCore : public CoreDriver {
public:
    std::deque<DirectedAccess> queue;
    uint64_t completed = 0;
    uint64_t paused_cycles = 0;   // of the head access
    bool empty() const { return queue.empty(); }
    CoreRequest request() override;
    void edge(bool grant, uint32_t rdata) override;
    void on_reset() override { queue.clear(); paused_cycles = 0; }
    uint32_t last_rdata = 0;
    bool data_phase_next = false;
};

// The GCD routine on the instruction-set model, with rogue accesses that can be
// slipped in between two of its accesses.
class GcdCore : public CoreDriver {
public:
    explicit GcdCore(uint32_t entry_pc) : iss(entry_pc) {}
    MipsIss iss;
    DirectedCore inject;
    CoreRequest request() override;
    void edge(bool grant, uint32_t rdata) override;
    void on_reset() override { iss.reset(); inject.on_reset(); injecting_ = false; }

private:
    bool injecting_ = false;
};

struct RandomCoreConfig {
    double p_gap = 0.1;            // no request in a cycle between requests
    double w_ram = 0.6;
    double w_alias = 0.1;
    double w_protected = 0.1;      // RAM words below PROTECT_TOP (RAM when 0)
    double w_periph = 0.2;
    double p_illegal = 0.3;        // one of the eight illegal enable patterns
    double p_read = 0.3;           // of the legal patterns
    double p_violate = 0.0;        // per paused cycle
    // Per paused cycle, new write data: a hold break on a paused write, nothing on a paused
    // read. Drawn from a generator of its own, so the other draws stay those without it.
    double p_data_change = 0.0;
    uint32_t ram_lo_word = 0;      // RAM words used by the RAM class
    uint32_t ram_hi_word = 0;
    uint32_t periph_words = 64;
};

class RandomCore : public CoreDriver {
public:
    RandomCore(const KgParams& params, const RandomCoreConfig& config, uint64_t seed);
    CoreRequest request() override { return current_; }
    void edge(bool grant, uint32_t rdata) override;
    void on_reset() override { fresh(); }
    uint64_t requests = 0;
    uint64_t violations = 0;
    uint64_t write_data_changes = 0;   // on paused writes (hold breaks)
    uint64_t read_data_changes = 0;    // on paused reads (not compared)

private:
    void fresh();
    CoreRequest make();
    KgParams params_;
    RandomCoreConfig config_;
    Rng rng_;
    Rng data_rng_;
    CoreRequest current_;
};

struct DbgAccess {
    uint32_t addr = 0;
    uint8_t we = 0;
    uint32_t wdata = 0;
    uint32_t gap = 0;          // idle cycles before it is presented
    bool measure = false;      // counts towards the latency and core-cost figures
    std::function<void(uint32_t rdata, int rresp)> done;
};

struct DbgStats {
    uint64_t responses = 0;
    uint64_t measured = 0;
    uint64_t max_latency = 0;
    uint64_t max_core_pauses = 0;
    uint64_t total_core_pauses = 0;
    uint64_t latency_hist[8] = {};
};

class DbgHost {
public:
    std::deque<DbgAccess> queue;
    // Called when the queue is empty; returns false when there is nothing to send.
    std::function<bool(DbgAccess&)> source;
    DbgStats stats;
    std::string error;

    // Start of cycle: response_now is this cycle's s_dbg_rvalid (registered).
    void prepare(uint64_t cycle, bool response_now);
    void request(KgInputs& in) const;
    // Per cycle, before the edge.
    void observe(uint64_t cycle, bool rvalid, uint32_t rdata, int rresp, bool grant,
                 bool core_pause);
    void on_reset();
    bool busy() const { return presenting_ || outstanding_ || have_next_ || !queue.empty(); }
    // The accepted access whose response is still due, if any.
    const DbgAccess* outstanding() const { return outstanding_ ? &outstanding_->access : nullptr; }

private:
    struct Live {
        DbgAccess access;
        uint64_t first_cycle = 0;
        uint64_t core_pauses = 0;
    };
    std::unique_ptr<Live> presenting_;
    std::unique_ptr<Live> outstanding_;
    bool have_next_ = false;
    DbgAccess next_;
    uint32_t gap_left_ = 0;
};

}  // namespace tb
