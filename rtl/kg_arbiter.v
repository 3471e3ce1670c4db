// kite-guard memory-port arbiter: owner choice and stability lock, request mux,
// grant routing, abort application, data-phase return and the transaction record.
// The core path through this unit is combinational; only the owner choice, the
// data phase and the abort decision use registered state. The enables are an
// AND-OR of two owner selects computed in parallel, not a mux after the choice.

module kg_arbiter #(
    parameter integer ADDR_W = 30
) (
    input wire clk,
    input wire rst,

    // Checked core request.
    input wire              creq_valid,
    input wire [ADDR_W-1:0] creq_addr,
    input wire [       3:0] creq_we,
    input wire [       3:0] creq_we_orig,
    input wire [      31:0] creq_wdata,
    input wire [       2:0] creq_code,

    // Bring-up memory request, held by the accept slot until completion.
    input wire              dreq_valid,
    input wire [ADDR_W-1:0] dreq_addr,
    input wire [       3:0] dreq_we,
    input wire [      31:0] dreq_wdata,

    // Watchdog and cycle counter.
    input wire        abort_now,
    input wire [ 8:0] wait_count,
    input wire [15:0] timestamp,

    // Memory port.
    output wire              m_mem_req,
    output wire [ADDR_W-1:0] m_mem_addr,
    output wire [       3:0] m_mem_we,
    output wire [      31:0] m_mem_wdata,
    input  wire              m_mem_grant,
    input  wire [      31:0] m_mem_rdata,

    // Core completion and data phase.
    output wire        core_grant,
    output wire [31:0] core_rdata,

    // Bring-up completion and data phase.
    output wire        dbg_done,
    output wire        dbg_rdata_valid,
    output wire [31:0] dbg_rdata,
    output wire        dbg_rdata_timeout,

    // Transaction record, one per memory-port request at its completion.
    output wire        rec_valid,
    output wire [95:0] rec_data
);

  `include "kg_defs.vh"

  // Record field widths follow from the field positions of the shared header.
  localparam integer REC_WDATA_W = KG_REC_WE_LSB - KG_REC_WDATA_LSB;
  localparam integer REC_WE_W = KG_REC_CODE_LSB - KG_REC_WE_LSB;
  localparam integer REC_CODE_W = KG_REC_WAIT_LSB - KG_REC_CODE_LSB;

  // Lock: the port carried an un-granted request in the previous cycle, so the
  // memory may already be working on it and the owner must not change.
  reg lock_reg;
  wire lock_next;
  // Owner of the previous cycle: the locked owner, and the input to the
  // fairness rule that lets the core go first after a bring-up cycle.
  reg owner_dbg_reg;
  wire owner_dbg_next;
  // Data-phase flags: which master receives m_mem_rdata in this cycle.
  reg core_dphase_reg;
  wire core_dphase_next;
  reg dbg_dphase_reg;
  wire dbg_dphase_next;
  reg dbg_dphase_abort_reg;
  wire dbg_dphase_abort_next;

  // The choice uses registered state and the two request valids only, never
  // m_mem_grant, so m_mem_req cannot form a loop through the memory.
  wire owner_dbg;
  wire owner_valid;
  // Owner selects from registered state alone: the core owns the port when it
  // requests and core_sel_r is high; the bring-up owns it when dbg_sel_fixed is
  // high, or when dbg_sel_if_idle is high and the core does not request.
  wire core_sel_r;
  wire dbg_sel_fixed;
  wire dbg_sel_if_idle;
  wire core_active;
  wire dbg_active;
  wire issue_ok;
  wire port_granted;
  wire owner_complete;
  wire [2:0] owner_code;
  wire [3:0] owner_we_orig;
  wire [2:0] rec_code;
  wire [KG_REC_ADDR_W-1:0] rec_addr;

  assign owner_dbg = lock_reg ? owner_dbg_reg : (dreq_valid & ~(creq_valid & owner_dbg_reg));

  // The same choice split by master: rule 1 (lock) and rule 2 (bring-up first
  // unless it owned the previous cycle) give each select from registers, and
  // only the bring-up's fallback term waits for the core's request.
  assign core_sel_r = lock_reg ? ~owner_dbg_reg : (~dreq_valid | owner_dbg_reg);
  assign dbg_sel_fixed = dreq_valid & (lock_reg ? owner_dbg_reg : ~owner_dbg_reg);
  assign dbg_sel_if_idle = dreq_valid & ~lock_reg & owner_dbg_reg;
  assign core_active = creq_valid & core_sel_r;
  assign dbg_active = dbg_sel_fixed | (dbg_sel_if_idle & ~creq_valid);
  assign issue_ok = ~abort_now;

  assign owner_valid = core_active | dbg_active;
  assign owner_we_orig = owner_dbg ? dreq_we : creq_we_orig;
  // Refused bring-up requests never reach the arbiter, so a bring-up memory
  // request has no check code of its own.
  assign owner_code = owner_dbg ? KG_FAULT_NONE : creq_code;

  // Memory port. The abort cycle drops the request so that a grant arriving in
  // that same cycle transfers nothing.
  assign m_mem_req = owner_valid & issue_ok;
  assign m_mem_addr = owner_dbg ? dreq_addr : creq_addr;
  assign m_mem_wdata = owner_dbg ? dreq_wdata : creq_wdata;
  // Equal to the owner's sanitized enables while m_mem_req is high and zero
  // otherwise, since the two selects never hold together.
  assign m_mem_we = ({4{core_active & issue_ok}} & creq_we) | ({4{dbg_active & issue_ok}} & dreq_we);

  assign port_granted = m_mem_req & m_mem_grant;
  // The owner completes on a memory grant or on the abort; the abort completes
  // it without a transfer.
  assign owner_complete = owner_valid & (port_granted | abort_now);

  assign core_grant = core_active & (port_granted | abort_now);
  assign dbg_done = dbg_active & (port_granted | abort_now);

  // Next state.
  assign lock_next = m_mem_req & ~m_mem_grant;
  assign owner_dbg_next = owner_dbg;
  assign core_dphase_next = ~owner_dbg & port_granted;
  assign dbg_dphase_next = dbg_done;
  assign dbg_dphase_abort_next = abort_now;

  always @(posedge clk) begin
    if (rst) begin
      lock_reg <= 1'b0;
      owner_dbg_reg <= 1'b0;
      core_dphase_reg <= 1'b0;
      dbg_dphase_reg <= 1'b0;
      dbg_dphase_abort_reg <= 1'b0;
    end else begin
      lock_reg <= lock_next;
      owner_dbg_reg <= owner_dbg_next;
      core_dphase_reg <= core_dphase_next;
      dbg_dphase_reg <= dbg_dphase_next;
      dbg_dphase_abort_reg <= dbg_dphase_abort_next;
    end
  end

  // Data phase. An aborted access was never transferred, so its owner gets
  // zero rather than whatever the memory drives.
  assign core_rdata = core_dphase_reg ? m_mem_rdata : 32'd0;
  assign dbg_rdata_valid = dbg_dphase_reg;
  assign dbg_rdata = (dbg_dphase_reg & ~dbg_dphase_abort_reg) ? m_mem_rdata : 32'd0;
  assign dbg_rdata_timeout = dbg_dphase_reg & dbg_dphase_abort_reg;

  // Transaction record. Nothing is recorded while reset is applied.
  assign rec_valid = owner_complete & ~rst;
  // A check code takes precedence over the timeout, which is reported only for
  // a request that was clean until it was aborted.
  assign rec_code = (abort_now & (owner_code == KG_FAULT_NONE)) ? KG_FAULT_TIMEOUT : owner_code;

  generate
    if (ADDR_W < KG_REC_ADDR_W) begin : g_rec_addr_pad
      assign rec_addr = {{(KG_REC_ADDR_W - ADDR_W) {1'b0}}, m_mem_addr};
    end else begin : g_rec_addr_full
      assign rec_addr = m_mem_addr;
    end
  endgenerate

  assign rec_data[KG_REC_ADDR_LSB+:KG_REC_ADDR_W] = rec_addr;
  assign rec_data[KG_REC_TIMED_OUT_BIT] = abort_now;
  assign rec_data[KG_REC_OWNER_BIT] = owner_dbg;
  assign rec_data[KG_REC_WDATA_LSB+:REC_WDATA_W] = m_mem_wdata;
  assign rec_data[KG_REC_WE_LSB+:REC_WE_W] = owner_we_orig;
  assign rec_data[KG_REC_CODE_LSB+:REC_CODE_W] = rec_code;
  assign rec_data[KG_REC_WAIT_LSB+:KG_REC_WAIT_W] = wait_count;
  assign rec_data[KG_REC_TS_LSB+:KG_REC_TS_W] = timestamp;

endmodule
