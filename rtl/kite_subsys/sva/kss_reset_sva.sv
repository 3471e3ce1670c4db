// Bound checker for kss_reset, from the specification's "Core reset": the core's reset flop
// raised only at an access boundary of the core port, and the masters' hold (the core's
// request gated while it is held or the init runs, the loader's request and grant gated
// while the init runs or a write of kite_scrub CTRL.INIT is in flight).
module kss_reset_sva (
    input wire clk,
    input wire rst,
    input wire core_rst_req,
    input wire init_done,
    input wire s_core_req,
    input wire m_core_req,
    input wire m_core_grant,
    input wire [29:0] s_core_addr,
    input wire [3:0] s_core_we,
    // Only the INIT bit of the write data names the write that starts the init.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [31:0] s_core_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire init_transfer,
    input wire s_dbg_req,
    input wire s_dbg_grant,
    input wire m_dbg_req,
    input wire m_dbg_grant,
    input wire core_rst
);
  // Simulation-only checker state: valid from the first reset edge, so this one flag needs
  // a known power-up value; the design's own state never relies on one.
  /* verilator lint_off PROCASSINIT */
  logic seen_reset_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk) if (rst) seen_reset_reg <= 1'b1;

  // The write that starts kite_scrub's init, written again from the specification's register
  // map: CTRL at byte 0x2001_0008, bit INIT.
  localparam logic [29:0] SCRUB_CTRL_WORD = 30'h0800_4002;
  localparam integer SCRUB_CTRL_INIT_BIT = 8;

  // A CTRL.INIT write in flight, from the specification's two terms: the core's request at
  // the guard (its own expression of the core's gate, not the unit's output) with the
  // CTRL.INIT address, full-word enables and the INIT bit, or the bridge's flag.
  logic core_at_guard;
  logic core_init_term;
  logic init_write;
  assign core_at_guard = s_core_req && !core_rst && init_done;
  assign core_init_term = core_at_guard && (s_core_addr == SCRUB_CTRL_WORD) &&
      (s_core_we == 4'b1111) && s_core_wdata[SCRUB_CTRL_INIT_BIT];
  assign init_write = core_init_term || init_transfer;

  // A reset is due while the loader requests it or the init runs; the core is paused at the
  // guard when its request as the guard receives it is not granted.
  logic reset_due;
  logic core_paused;
  assign reset_due   = core_rst_req || !init_done;
  assign core_paused = m_core_req && !m_core_grant;

  // The previous cycle's terms, so that every rule of the reset table is checked from the
  // cycle after the first reset edge (the rules gated by a previous rst cycle are not
  // checked in that cycle, whose other terms are the random power-up state).
  logic last_rst_reg;
  logic last_core_rst_reg;
  logic last_due_reg;
  logic last_paused_reg;
  logic last_init_done_reg;
  // Cover steps: a reset due met a paused access, and its grant (or abort) came with the
  // reset still due; a software init's CTRL write granted with the core running, and the
  // gate closed on the core's next request; a loader request waiting for the init.
  logic last_due_paused_reg;
  logic last_grant_after_wait_reg;
  logic last_init_write_reg;
  logic last_gate_closed_reg;
  logic last_dbg_waiting_reg;
  always_ff @(posedge clk) begin
    last_rst_reg <= rst;
    last_core_rst_reg <= core_rst;
    last_due_reg <= reset_due;
    last_paused_reg <= core_paused;
    last_init_done_reg <= init_done;
    last_due_paused_reg <= !rst && !core_rst && reset_due && core_paused;
    last_grant_after_wait_reg <= !rst && last_due_paused_reg && reset_due && m_core_req &&
        m_core_grant;
    last_init_write_reg <= !rst && init_done && !core_rst && m_core_req && m_core_grant;
    last_gate_closed_reg <= !rst && last_init_write_reg && !init_done && !core_rst &&
        s_core_req && !m_core_req;
    last_dbg_waiting_reg <= !rst && !init_done && s_dbg_req;
  end

  a_reset_raises_core_rst :
  assert property (@(posedge clk) disable iff (!seen_reset_reg) last_rst_reg |-> core_rst)
  else $error("reset: core_rst low in the cycle after a rst cycle");

  // Low: it rises after a cycle with a reset due and the core not paused, and only then.
  a_rises_only_at_boundary :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      (!last_rst_reg && !last_core_rst_reg && core_rst) |-> last_due_reg && !last_paused_reg)
  else $error("reset: core_rst rose without a reset due or with the core paused");

  a_no_rise_while_paused :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      (!last_rst_reg && !last_core_rst_reg && last_paused_reg) |-> !core_rst)
  else $error("reset: core_rst rose after a cycle with the core paused at the guard");

  a_rises_when_due_unpaused :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      (!last_rst_reg && !last_core_rst_reg && last_due_reg && !last_paused_reg) |-> core_rst)
  else $error("reset: core_rst stayed low after a reset due with the core not paused");

  // High: it stays while a reset is due and falls in the cycle after the first without one.
  a_falls_when_not_due :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      (!last_rst_reg && last_core_rst_reg) |-> core_rst == last_due_reg)
  else $error("reset: core_rst %b after a held cycle with reset due %b", core_rst, last_due_reg);

  a_core_req_gate :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      m_core_req == (s_core_req && !core_rst && init_done))
  else $error("reset: the guard's core request %b against the hold of the core's", m_core_req);

  // The subsystem never withdraws a paused core request; a system reset resets the guard
  // with it, so a rst cycle is no withdrawal. The specification's one exception follows a
  // hold break: a CTRL.INIT write moved out of the APB window after its SETUP is performed
  // by its ACCESS, and the init's start then withdraws the moved request if it is paused.
  a_paused_request_kept :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      (!last_rst_reg && last_paused_reg && !(last_init_done_reg && !init_done)) |->
      m_core_req || !s_core_req)
  else $error("reset: the core's paused request withdrawn at the guard");

  a_no_dbg_during_init :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      !init_done |-> !m_dbg_req && !s_dbg_grant)
  else $error("reset: bring-up request or loader grant during the init");

  // Each term alone: every cycle in which the core presents the write at the guard, and the
  // bridge's SETUP and ACCESS (also after a hold break has moved the core's request away).
  a_no_dbg_during_core_init_write :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      core_init_term |-> !m_dbg_req && !s_dbg_grant)
  else $error("reset: bring-up request or loader grant with the core's CTRL.INIT request");

  a_no_dbg_during_init_transfer :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      init_transfer |-> !m_dbg_req && !s_dbg_grant)
  else $error("reset: bring-up request or loader grant with the bridge's init_transfer");

  a_dbg_passed_outside_hold :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      (init_done && !init_write) |-> (m_dbg_req == s_dbg_req) && (s_dbg_grant == m_dbg_grant))
  else $error("reset: bring-up request or grant altered with init_done high, no CTRL.INIT write");

  c_reset_due_while_paused :
  cover property (@(posedge clk) disable iff (!seen_reset_reg)
      !rst && !core_rst && reset_due && core_paused);

  c_rise_after_paused_grant :
  cover property (@(posedge clk) disable iff (!seen_reset_reg)
      last_grant_after_wait_reg && core_rst);

  c_init_closes_gate_at_boundary :
  cover property (@(posedge clk) disable iff (!seen_reset_reg) last_gate_closed_reg && core_rst);

  c_loader_request_during_init :
  cover property (@(posedge clk) disable iff (!seen_reset_reg) !rst && !init_done && s_dbg_req);

  c_loader_held_by_core_init_write :
  cover property (@(posedge clk) disable iff (!seen_reset_reg) !rst && core_init_term && s_dbg_req);

  // The hold break's case: the bridge's flag alone holds the loader.
  c_loader_held_by_init_transfer_alone :
  cover property (@(posedge clk) disable iff (!seen_reset_reg)
      !rst && init_done && init_transfer && !core_init_term && s_dbg_req);

  c_loader_accepted_after_init :
  cover property (@(posedge clk) disable iff (!seen_reset_reg)
      last_dbg_waiting_reg && init_done && s_dbg_req && s_dbg_grant);

endmodule

bind kss_reset kss_reset_sva u_kss_reset_sva (
    .clk(clk),
    .rst(rst),
    .core_rst_req(core_rst_req),
    .init_done(init_done),
    .s_core_req(s_core_req),
    .m_core_req(m_core_req),
    .m_core_grant(m_core_grant),
    .s_core_addr(s_core_addr),
    .s_core_we(s_core_we),
    .s_core_wdata(s_core_wdata),
    .init_transfer(init_transfer),
    .s_dbg_req(s_dbg_req),
    .s_dbg_grant(s_dbg_grant),
    .m_dbg_req(m_dbg_req),
    .m_dbg_grant(m_dbg_grant),
    .core_rst(core_rst)
);
