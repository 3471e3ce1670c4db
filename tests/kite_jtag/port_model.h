// C++ model of the guard's bring-up port seen from its slave side (kite-guard
// memory-port guard: specification, "Bring-up port"), with a word memory behind it,
// programmable and random grant and response latency, and DECODE, BLOCKED and
// TIMEOUT answers; it checks the master's side of the protocol.
#pragma once
#include <cstdint>
#include <deque>
#include <random>
#include <string>
#include <unordered_map>
#include <vector>

namespace jtag {

struct PortAccess {
    uint32_t addr = 0;
    uint32_t we = 0;
    uint32_t wdata = 0;
    uint32_t resp = 0;
    uint32_t rdata = 0;
    uint64_t cycle = 0;   // accept cycle
};

// Windows of the block tests' address map, the top three bits of a 30-bit word address.
constexpr uint32_t kWinRam = 0;        // memory: OKAY, BLOCKED on an illegal enable pattern
constexpr uint32_t kWinDecode = 1;     // DECODE
constexpr uint32_t kWinTimeout = 2;    // TIMEOUT after timeout_cycles
constexpr uint32_t kWinRegs = 7;       // read-only registers: a fixed pattern per address

bool legal_enables(uint32_t we);

class PortModel {
public:
    explicit PortModel(uint64_t seed, int addr_w = 30);

    // Latency: grant after grant_lo..grant_hi cycles of request (0 = in its first
    // cycle); rvalid resp_lo..resp_hi cycles after the accept cycle (the guard: 3).
    uint32_t grant_lo = 0, grant_hi = 0;
    uint32_t resp_lo = 3, resp_hi = 3;
    uint32_t timeout_cycles = 40;
    // Draws the grant latency of the next request again, after grant_lo or grant_hi change.
    void latency_changed() { next_latency_ = draw(grant_lo, grant_hi); }

    // Registered outputs of this cycle.
    bool grant() const { return grant_; }
    bool rvalid() const { return rvalid_; }
    uint32_t rdata() const { return rdata_; }
    uint32_t rresp() const { return rresp_; }

    // Rising clk edge with the master's outputs of the cycle it ends; master_rst is
    // the master's reset in that cycle (a reset may withdraw an un-granted request).
    void edge(bool req, uint32_t addr, uint32_t we, uint32_t wdata, bool master_rst);

    // Reset of the port (the system's reset): slot empty, log and errors cleared; the
    // memory keeps its content.
    void reset();

    uint32_t read(uint32_t addr) const;
    void write(uint32_t addr, uint32_t value) { mem_[addr] = value; }
    static uint32_t initial_word(uint32_t addr);
    static uint32_t reg_word(uint32_t addr);
    uint32_t answer_resp(uint32_t addr, uint32_t we) const;

    std::vector<PortAccess> log;
    std::string error;
    uint64_t cycle = 0;

private:
    uint32_t draw(uint32_t lo, uint32_t hi);
    void fail(const std::string& why);

    std::mt19937_64 rng_;
    uint32_t addr_mask_;
    std::unordered_map<uint32_t, uint32_t> mem_;
    bool grant_ = true, rvalid_ = false;
    uint32_t rdata_ = 0, rresp_ = 0;
    // Request being presented (for the hold rule) and the grant latency drawn for it.
    bool presenting_ = false;
    uint32_t pres_addr_ = 0, pres_we_ = 0, pres_wdata_ = 0;
    uint32_t pres_wait_ = 0, pres_latency_ = 0;
    uint32_t next_latency_ = 0;
    // Accepted, not yet answered (one at a time, as the guard's slot).
    bool slot_busy_ = false;
    uint32_t slot_countdown_ = 0;
    PortAccess slot_;
    bool master_reset_since_accept_ = false;
};

}  // namespace jtag
