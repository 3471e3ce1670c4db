// Bound checker for kg_arbiter, from the specification's Arbiter and Watchdog and abort sections.
// A shadow of lock, owner and data-phase state predicts the memory port, grants and records.
module kg_arbiter_sva #(
    parameter integer ADDR_W = 30
) (
    input wire clk,
    input wire rst,
    input wire creq_valid,
    input wire [ADDR_W-1:0] creq_addr,
    input wire [3:0] creq_we,
    input wire [3:0] creq_we_orig,
    input wire [31:0] creq_wdata,
    input wire [2:0] creq_code,
    input wire dreq_valid,
    input wire [ADDR_W-1:0] dreq_addr,
    input wire [3:0] dreq_we,
    input wire [31:0] dreq_wdata,
    input wire abort_now,
    input wire [8:0] wait_count,
    input wire [15:0] timestamp,
    input wire m_mem_req,
    input wire [ADDR_W-1:0] m_mem_addr,
    input wire [3:0] m_mem_we,
    input wire [31:0] m_mem_wdata,
    input wire m_mem_grant,
    input wire [31:0] m_mem_rdata,
    input wire core_grant,
    input wire [31:0] core_rdata,
    input wire dbg_done,
    input wire dbg_rdata_valid,
    input wire [31:0] dbg_rdata,
    input wire dbg_rdata_timeout,
    input wire rec_valid,
    input wire [95:0] rec_data
);
  `include "kg_defs.vh"

  // Simulation-only checker state: the shadow model is valid from the first reset edge, so this
  // one flag needs a known power-up value; the unit's own state never relies on one.
  /* verilator lint_off PROCASSINIT */
  logic seen_reset_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk) if (rst) seen_reset_reg <= 1'b1;

  // Shadow state: lock (un-granted request last cycle), its owner, last owner, data phases.
  logic lock_reg;
  logic lock_owner_dbg_reg;
  logic prev_owner_dbg_reg;
  logic core_dphase_reg;
  logic dbg_dphase_reg;
  logic dbg_aborted_reg;
  logic prev_creq_valid_reg;
  logic [ADDR_W-1:0] prev_creq_addr_reg;
  logic [3:0] prev_creq_we_orig_reg;
  logic [31:0] prev_creq_wdata_reg;

  logic model_owner_dbg;
  logic model_req;
  logic [ADDR_W-1:0] model_addr;
  logic [3:0] model_we;
  logic [31:0] model_wdata;
  logic model_core_grant;
  logic model_dbg_done;
  logic model_hold_break;
  logic [2:0] model_rec_code;
  logic [95:0] model_rec;

  always_comb begin
    if (lock_reg) model_owner_dbg = lock_owner_dbg_reg;
    else if (dreq_valid && creq_valid) model_owner_dbg = !prev_owner_dbg_reg;
    else model_owner_dbg = dreq_valid;
    model_req = (model_owner_dbg ? dreq_valid : creq_valid) && !abort_now;
    model_addr = model_owner_dbg ? dreq_addr : creq_addr;
    model_wdata = model_owner_dbg ? dreq_wdata : creq_wdata;
    model_we = model_req ? (model_owner_dbg ? dreq_we : creq_we) : 4'b0000;
    model_core_grant = !model_owner_dbg && creq_valid && ((model_req && m_mem_grant) || abort_now);
    model_dbg_done = model_owner_dbg && dreq_valid && ((model_req && m_mem_grant) || abort_now);
    // A locked core owner whose request changed has broken its hold rule in this cycle.
    // A locked core write also breaks its hold by changing its data; a read's
    // data is not held.
    model_hold_break = lock_reg && !lock_owner_dbg_reg
        && ((creq_valid != prev_creq_valid_reg) || (creq_addr != prev_creq_addr_reg)
            || (creq_we_orig != prev_creq_we_orig_reg)
            || ((prev_creq_we_orig_reg != 4'b0000) && (creq_wdata != prev_creq_wdata_reg)));
    if (!model_owner_dbg && (creq_code != KG_FAULT_NONE)) model_rec_code = creq_code;
    else if (abort_now) model_rec_code = KG_FAULT_TIMEOUT;
    else model_rec_code = KG_FAULT_NONE;
    model_rec = '0;
    model_rec[KG_REC_ADDR_LSB+:KG_REC_ADDR_W] = KG_REC_ADDR_W'(model_addr);
    model_rec[KG_REC_TIMED_OUT_BIT] = abort_now;
    model_rec[KG_REC_OWNER_BIT] = model_owner_dbg ? KG_OWNER_DBG : KG_OWNER_CORE;
    model_rec[KG_REC_WDATA_LSB+:32] = model_wdata;
    model_rec[KG_REC_WE_LSB+:4] = model_owner_dbg ? dreq_we : creq_we_orig;
    model_rec[KG_REC_CODE_LSB+:3] = model_rec_code;
    model_rec[KG_REC_WAIT_LSB+:KG_REC_WAIT_W] = wait_count;
    model_rec[KG_REC_TS_LSB+:KG_REC_TS_W] = timestamp;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      lock_reg <= 1'b0;
      lock_owner_dbg_reg <= 1'b0;
      prev_owner_dbg_reg <= 1'b0;
      core_dphase_reg <= 1'b0;
      dbg_dphase_reg <= 1'b0;
      dbg_aborted_reg <= 1'b0;
    end else begin
      lock_reg <= model_req && !m_mem_grant;
      lock_owner_dbg_reg <= model_owner_dbg;
      prev_owner_dbg_reg <= model_owner_dbg;
      core_dphase_reg <= !model_owner_dbg && creq_valid && model_req && m_mem_grant;
      dbg_dphase_reg <= model_dbg_done;
      dbg_aborted_reg <= abort_now;
    end
    prev_creq_valid_reg <= creq_valid;
    prev_creq_addr_reg <= creq_addr;
    prev_creq_we_orig_reg <= creq_we_orig;
    prev_creq_wdata_reg <= creq_wdata;
  end

  a_arbiter_no_req_in_abort :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg) abort_now |-> !m_mem_req)
  else $error("arbiter: m_mem_req high in an abort cycle");

  a_arbiter_we_zero_without_req :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      !m_mem_req |-> (m_mem_we == 4'b0000))
  else $error("arbiter: m_mem_we %b with m_mem_req low", m_mem_we);

  // A core owner's changed data is passed through: a read's data is not held, and a
  // write's change is a hold break.
  a_arbiter_port_stable :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (m_mem_req && !m_mem_grant) |=> abort_now || model_hold_break
      || (m_mem_req && $stable(
      m_mem_addr
  ) && $stable(
      m_mem_we
  ) && ($stable(
      m_mem_wdata
  ) || (!lock_owner_dbg_reg && (creq_wdata != prev_creq_wdata_reg)))))
  else $error("arbiter: memory-port request changed while un-granted");

  a_arbiter_owner_locked :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      lock_reg |-> (lock_owner_dbg_reg ?
      (!core_grant && (m_mem_addr == dreq_addr) && (m_mem_wdata == dreq_wdata)) :
      (!dbg_done && (m_mem_addr == creq_addr) && (m_mem_wdata == creq_wdata))))
  else $error("arbiter: port owner changed while its request was un-granted");

  a_arbiter_no_grant_without_req :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (!core_grant || creq_valid) && (!dbg_done || dreq_valid))
  else $error("arbiter: grant to a master without its request");

  a_arbiter_mux :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (m_mem_req == model_req) && (m_mem_addr == model_addr) && (m_mem_we == model_we)
      && (m_mem_wdata == model_wdata))
  else $error("arbiter: memory port differs from the owner rules (owner dbg %b)", model_owner_dbg);

  a_arbiter_completion :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (core_grant == model_core_grant) && (dbg_done == model_dbg_done))
  else
    $error(
        "arbiter: core_grant %b dbg_done %b, expected %b %b",
        core_grant,
        dbg_done,
        model_core_grant,
        model_dbg_done
    );

  // Zero after an abort, and in every cycle that does not follow a core access granted by memory.
  a_arbiter_core_rdata :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      core_rdata == (core_dphase_reg ? m_mem_rdata : 32'd0))
  else
    $error("arbiter: core data phase %h wrong (memory data phase %b)", core_rdata, core_dphase_reg);

  a_arbiter_dbg_data_phase :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (dbg_rdata_valid == dbg_dphase_reg) && (!dbg_rdata_valid
      || ((dbg_rdata == (dbg_aborted_reg ? 32'd0 : m_mem_rdata))
      && (dbg_rdata_timeout == dbg_aborted_reg))))
  else $error("arbiter: bring-up data phase wrong");

  a_arbiter_one_record :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      rec_valid == (core_grant || dbg_done))
  else $error("arbiter: rec_valid %b without exactly one completion", rec_valid);

  a_arbiter_record :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      rec_valid |-> (rec_data == model_rec))
  else $error("arbiter: record %h, expected %h", rec_data, model_rec);

  a_arbiter_core_rdata_zero_after_abort :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (core_grant && abort_now) |=> (core_rdata == 32'd0))
  else $error("arbiter: core data phase %h not zero after an abort", core_rdata);

  // Corner cases of the specification's abort timing, for the coverage report.
  c_arbiter_abort_with_grant :
  cover property (@(posedge clk) disable iff (rst) abort_now && m_mem_grant && (core_grant || dbg_done));
  c_arbiter_grant_before_abort :
  cover property (@(posedge clk) disable iff (rst) m_mem_req && m_mem_grant && (wait_count != 9'd0));
  c_arbiter_dbg_abort :
  cover property (@(posedge clk) disable iff (rst) abort_now && dbg_done);

endmodule

bind kg_arbiter kg_arbiter_sva #(
    .ADDR_W(ADDR_W)
) u_kg_arbiter_sva (
    .clk(clk),
    .rst(rst),
    .creq_valid(creq_valid),
    .creq_addr(creq_addr),
    .creq_we(creq_we),
    .creq_we_orig(creq_we_orig),
    .creq_wdata(creq_wdata),
    .creq_code(creq_code),
    .dreq_valid(dreq_valid),
    .dreq_addr(dreq_addr),
    .dreq_we(dreq_we),
    .dreq_wdata(dreq_wdata),
    .abort_now(abort_now),
    .wait_count(wait_count),
    .timestamp(timestamp),
    .m_mem_req(m_mem_req),
    .m_mem_addr(m_mem_addr),
    .m_mem_we(m_mem_we),
    .m_mem_wdata(m_mem_wdata),
    .m_mem_grant(m_mem_grant),
    .m_mem_rdata(m_mem_rdata),
    .core_grant(core_grant),
    .core_rdata(core_rdata),
    .dbg_done(dbg_done),
    .dbg_rdata_valid(dbg_rdata_valid),
    .dbg_rdata(dbg_rdata),
    .dbg_rdata_timeout(dbg_rdata_timeout),
    .rec_valid(rec_valid),
    .rec_data(rec_data)
);
