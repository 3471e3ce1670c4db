// The top-level bench: drives kite_guard and the reference model with the same inputs,
// compares every output every cycle, and keeps the memory, shadow RAM and figures.
#pragma once
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "drivers.h"
#include "kg_model.h"
#include "mem_model.h"
#include "tb_common.h"

namespace tb {

class Dut;

// From the run's plusargs: +verilator+rand+reset+M and +verilator+seed+N.
struct RunOptions {
    int rand_reset = 2;
    uint64_t seed = 0;
};
extern RunOptions g_run_options;

struct Figures {
    uint64_t core_requests = 0;          // first cycles of core requests
    uint64_t illegal_presented = 0;      // core requests with an illegal pattern
    uint64_t illegal_lanes_leaked = 0;   // lanes of an illegal pattern on m_mem_we with m_mem_req
    uint64_t illegal_mem_cycles = 0;     // m_mem_req cycles with an illegal m_mem_we
    uint64_t illegal_leak_cycles = 0;    // cycles any lane of an illegal core pattern reached m_mem_we
    uint64_t illegal_requests_leaked = 0;  // illegal-pattern core requests with such a cycle
    std::map<uint64_t, uint64_t> abort_hist;   // un-granted cycles before each abort
    uint64_t core_aborts = 0;
    uint64_t dbg_aborts = 0;
    uint64_t core_pause_cycles = 0;
    uint32_t core_we_seen = 0;           // bit per enable pattern of core requests
    // Per request, with the expected check code computed by the bench from the
    // specification's rules (not taken from the model).
    uint64_t core_class[4] = {};         // first cycles: RAM, aliased, protected hit, peripheral
    uint64_t dbg_class[5] = {};          // accepts: RAM, aliased, protected hit, other window, registers
    uint64_t code_completed[6] = {};     // completed core requests by expected check code
    uint64_t illegal_completed = 0;      // illegal-pattern core requests granted or aborted
    uint64_t illegal_blocked = 0;        // of those, m_mem_we zero in the completing cycle
    uint64_t illegal_abandoned = 0;      // replaced by a hold break, dropped, or cut by reset
    uint64_t dbg_illegal_presented = 0;  // accepted RAM-window bring-up requests, illegal enables
    uint64_t dbg_illegal_answered = 0;   // of those, answered (not cut by reset)
    uint64_t dbg_illegal_blocked = 0;    // of the answered, BLOCKED
    uint64_t dbg_protected_blocked = 0;  // accepted protected hits answered BLOCKED
    uint64_t dbg_trace_reads = 0;        // accepted reads of a trace entry word
    // Hold rule for the data, from the core port: a paused write presented again with the
    // same address and enables and other data (a hold break), or a paused read with other
    // data (a continuation).
    uint64_t core_write_data_breaks = 0;
    uint64_t core_read_data_changes = 0;
    // Every abort against the run-time limit the harness tracks from its own register
    // writes: at the limit in force, or in the first cycle of a limit lowered below the count.
    uint64_t window_core_blocked = 0;    // completed core writes blocked by a window alone
    uint64_t window_dbg_refused = 0;     // bring-up writes answered BLOCKED by a window alone
    uint64_t aborts_at_limit = 0;
    uint64_t aborts_at_lowered_limit = 0;
    uint64_t aborts_off_limit = 0;
    std::map<uint64_t, uint64_t> abort_limit_hist;   // limit in force at each abort
};

// A transaction record as the harness sees it from the ports (specification, Internal
// buses): a core access completes with s_core_grant, a bring-up memory access two
// cycles before its response.
struct ObservedRecord {
    uint64_t cycle = 0;
    bool owner_dbg = false;
    uint32_t addr = 0;
    uint8_t we = 0;
    uint32_t wdata = 0;
    bool timed_out = false;
    int code = 0;          // expected check code, TIMEOUT if aborted without one
};

enum CoreClass { kCoreRam, kCoreAlias, kCoreProtected, kCorePeriph };
enum DbgClass { kDbgRam, kDbgAlias, kDbgProtected, kDbgOther, kDbgRegs };

class Bench {
public:
    Bench(const std::string& name, uint64_t seed, bool random_init = true);
    ~Bench();

    KgParams params;
    KgModel model;
    MemModel mem;
    std::vector<uint32_t> shadow;
    std::unique_ptr<CoreDriver> core;
    DbgHost dbg;
    bool rst = true;
    bool boot_done = false;
    uint64_t cycle = 0;
    Figures figures;
    // Optional override of the memory's grant: -1 keeps it, 0 or 1 forces it.
    std::function<int(const KgOutputs&)> grant_hook;
    // The harness's own view of the release 1.1 registers it writes, in force in the
    // current cycle: the write-protect windows and the timeout limit.
    WindowState windows;
    uint32_t timeout_limit = 0;
    // Each record and each event-counter event, as the harness derives it from the ports;
    // events[k] counts since the last reset (dbg events are seen two cycles late).
    std::function<void(const ObservedRecord&)> on_record;
    std::function<void(uint64_t cycle, int counter)> on_event;
    uint64_t events[kCounters] = {};
    // Last cycle's inputs and outputs, for checks in a test.
    KgInputs in;
    KgOutputs out;
    KgOutputs model_out;

    // One clock cycle; false once a check has failed.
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
    const std::string& error() const { return error_; }
    // Copies the whole memory into the shadow (after a back-door load).
    void sync_shadow();
    bool check_shadow();
    void load_ram(uint32_t byte_addr, uint32_t value);
    // Resets the bench's own view of the traffic (the drivers), at a reset edge.
    void reset_drivers();
    // Protection armed in the next cycle, from boot_done and rst alone: kg_sync2 is two
    // flops, so with boot_done sampled high at edge e (not a reset edge) protection is
    // armed from the cycle after edge e+2.
    bool expect_armed() const { return arm_edge_ >= 0 && int64_t(cycle) >= arm_edge_ + 3; }

private:
    bool compare(const KgOutputs& expected, const KgOutputs& actual);
    bool check_invariants();
    bool check_requests(bool continuation);
    struct DbgExpect {
        int resp = 0;
        bool memory = false;       // passes its checks: OKAY, or TIMEOUT if aborted
        bool illegal_ram = false;
        bool protected_write = false;
        uint32_t addr = 0;
        uint8_t we = 0;
        uint32_t wdata = 0;
        bool window_write = false;
    };
    struct CycleRun {
        uint64_t run = 0;          // un-granted memory-port cycles before this one
        uint32_t limit = 0;        // timeout limit in force
        uint32_t limit_prev = 0;   // in the cycle before
    };
    void count_event(uint64_t at_cycle, int counter);
    void record_abort(const CycleRun& at);
    void apply_register_write(uint32_t offset, uint32_t wdata);
    void reset_registers();
    bool reg_write_pending_ = false;
    uint64_t reg_write_cycle_ = 0;   // its slot cycle; in force from the next
    uint32_t reg_write_offset_ = 0;
    uint32_t reg_write_data_ = 0;
    uint32_t limit_prev_ = 0;
    std::string name_;
    std::unique_ptr<Dut> dut_;
    bool compare_on_ = false;
    bool response_next_ = false;
    bool core_prev_paused_ = false;
    bool leak_counted_ = false;    // the current core request already counted as leaked
    CoreRequest core_prev_;
    uint64_t ungranted_run_ = 0;
    std::vector<CycleRun> run_history_;
    std::string error_;
    int64_t arm_edge_ = -1;
    bool drop_pending_ = false;
    bool request_open_ = false;    // a core request that has not completed
    int request_code_ = 0;
    bool request_illegal_ = false;
    bool request_window_ = false;  // the open request is blocked by a window alone
    std::deque<DbgExpect> dbg_expect_;
};

}  // namespace tb
