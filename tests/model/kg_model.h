// Cycle-accurate reference model of kite_guard, written from the specification.
// The harness calls eval() with this cycle's inputs, compares, then step() at the edge.
#pragma once
#include <cstdint>

struct KgParams {
    int addr_w = 30;
    int ram_bytes_log2 = 13;
    int timeout = 256;
    int trace_depth = 32;
    uint32_t protect_top = 0;
};

struct KgInputs {
    bool rst = false;
    bool boot_done = false;
    bool core_req = false;
    uint32_t core_addr = 0;   // word address, ADDR_W bits
    uint8_t core_we = 0;      // 4 bits
    uint32_t core_wdata = 0;
    bool dbg_req = false;
    uint32_t dbg_addr = 0;
    uint8_t dbg_we = 0;
    uint32_t dbg_wdata = 0;
    bool mem_grant = false;
    uint32_t mem_rdata = 0;
};

struct KgOutputs {
    bool core_grant = false;
    bool core_pause = false;
    uint32_t core_rdata = 0;
    bool dbg_grant = false;
    bool dbg_rvalid = false;
    uint32_t dbg_rdata = 0;
    uint8_t dbg_rresp = 0;
    bool mem_req = false;
    uint32_t mem_addr = 0;
    uint8_t mem_we = 0;
    uint32_t mem_wdata = 0;
    bool fault = false;
    uint8_t fault_code = 0;
    bool trace_frozen = false;
};

class KgModelImpl;

class KgModel {
public:
    explicit KgModel(const KgParams& params);
    ~KgModel();
    KgModel(const KgModel&) = delete;
    KgModel& operator=(const KgModel&) = delete;

    // Combinational outputs of the current cycle. mem_req, mem_addr, mem_we and
    // mem_wdata do not depend on in.mem_grant, so a memory model may take them
    // from a first call and answer with its grant in a second one.
    KgOutputs eval(const KgInputs& in) const;
    // The clock edge that ends the current cycle, with that cycle's inputs.
    void step(const KgInputs& in);

    // Observation for the idle check: true when the model's state is idle as
    // the specification defines it.
    bool idle() const;

private:
    KgModelImpl* impl_;
};
