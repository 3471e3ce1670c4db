// Small MIPS-I instruction-set model that produces a Plasma-style memory pattern:
// a fetch every cycle, a load or store in a cycle of its own, branch delay slots.
#pragma once
#include <cstdint>
#include <map>
#include <string>
#include <vector>

namespace tb {

struct CoreRequest {
    bool valid = false;
    uint32_t addr = 0;   // word address
    uint8_t we = 0;
    uint32_t wdata = 0;
};

struct Listing {
    std::map<uint32_t, uint32_t> words;   // byte address -> encoding
    std::map<std::string, uint32_t> labels;
    uint32_t entry = 0;
};

// Parses "address encoding source" lines; '#' starts a comment, "name:" is a label.
Listing load_listing(const std::string& path);

class MipsIss {
public:
    explicit MipsIss(uint32_t entry_pc) : entry_pc_(entry_pc) { reset(); }
    void reset();
    const CoreRequest& request() const { return request_; }
    // Clock edge: granted says the request of this cycle completed; rdata is this
    // cycle's s_core_rdata, the data phase of the access granted one cycle earlier.
    void edge(bool granted, uint32_t rdata);
    uint32_t reg(int index) const { return regs_[index]; }
    uint32_t last_pc() const { return last_pc_; }
    uint64_t executed() const { return executed_; }
    const std::string& error() const { return error_; }

    // Interrupt entry as the Plasma core takes it: while the interrupt input is high and
    // the status register's enable bit (coprocessor 0 register 12, bit 0) is set, the
    // next instruction outside a branch delay slot is not executed; its address goes to
    // EPC (coprocessor 0 register 14), the enable bit clears and fetch restarts at the
    // vector. The input stays low unless a harness drives it, so nothing changes then.
    static constexpr uint32_t kInterruptVector = 0x3C;
    void set_interrupt(bool level) { interrupt_ = level; }
    bool interrupts_enabled() const { return (cp0_status_ & 1u) != 0; }
    uint32_t epc() const { return cp0_epc_; }
    uint64_t interrupts_taken() const { return interrupts_taken_; }

private:
    enum class Kind { kNone, kFetch, kLoad, kStore };
    struct Access {
        Kind kind = Kind::kNone;
        uint32_t byte_addr = 0;
        int dest = 0;
        int size = 4;
        bool sign = false;
    };
    void execute(uint32_t instr, uint32_t pc);
    void take_interrupt(uint32_t pc);
    void issue_fetch();
    void fail(const std::string& why);

    uint32_t entry_pc_;
    uint32_t regs_[32] = {};
    CoreRequest request_;
    Access current_;    // the access presented this cycle
    Access inflight_;   // granted last cycle, data phase this cycle
    bool ibuf_valid_ = false;
    uint32_t ibuf_ = 0;
    uint32_t ibuf_pc_ = 0;
    uint32_t fetch_pc_ = 0;
    bool branch_pending_ = false;
    uint32_t branch_slot_pc_ = 0;
    uint32_t branch_target_ = 0;
    int load_pending_reg_ = 0;
    Access next_data_;
    bool has_next_data_ = false;
    uint32_t last_pc_ = 0;
    uint64_t executed_ = 0;
    std::string error_;
    bool interrupt_ = false;
    bool next_in_delay_slot_ = false;   // the last executed instruction was a branch or jump
    uint32_t cp0_status_ = 0;
    uint32_t cp0_epc_ = 0;
    uint64_t interrupts_taken_ = 0;
};

}  // namespace tb
