// Bound checker for the kite_jtag crossing: each held value unchanged while
// its handshake is pending, each level moving only when the other side has
// answered, and the core-reset request carried into clk whatever rst does.
module kite_jtag_sva #(
    parameter integer ADDR_W = 30,
    parameter integer SYS_STATUS_W = 4
) (
    input wire tck,
    input wire clk,
    input wire rst,
    input wire tap_rst,
    input wire req_level,
    input wire [ADDR_W-1:0] req_addr,
    input wire [3:0] req_we,
    input wire [31:0] req_wdata,
    input wire ack_sync,
    input wire req_sync,
    input wire ack,
    input wire lost,
    input wire lost_sync,
    input wire [31:0] resp_rdata,
    input wire [1:0] resp_code,
    input wire test_logic_reset,
    input wire capture_dr,
    input wire [4:0] instruction,
    input wire [67:0] dr_value,
    input wire [SYS_STATUS_W-1:0] status_sync,
    input wire core_reset,
    input wire core_rst_req,
    input wire m_dbg_req
);
  `include "kj_defs.vh"

  // Simulation-only checker state: valid from the first reset edge of each
  // domain, so these flags need a known power-up value.
  /* verilator lint_off PROCASSINIT */
  logic seen_clk_reset_reg = 1'b0;
  logic seen_tck_reset_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk) if (rst) seen_clk_reset_reg <= 1'b1;
  always_ff @(negedge tck) if (tap_rst) seen_tck_reset_reg <= 1'b1;

  // tck side, on the holder's falling edges.
  a_xing_payload_held :
  assert property (@(negedge tck) disable iff (tap_rst || !seen_tck_reset_reg) req_level && $past(
      req_level
  ) |-> $stable(
      req_addr
  ) && $stable(
      req_we
  ) && $stable(
      req_wdata
  ))
  else $error("kite_jtag: request payload changed while req_level was high");

  a_xing_launch_idle :
  assert property (@(negedge tck) disable iff (tap_rst || !seen_tck_reset_reg) $rose(
      req_level
  ) |-> !$past(
      ack_sync
  ) && !$past(
      lost_sync
  ))
  else $error("kite_jtag: req_level rose while the last answer was still seen");

  // The answer the tck side takes has not changed since its previous falling
  // edge: no multi-bit value is sampled while it can change.
  a_xing_response_taken_stable :
  assert property (@(negedge tck)
    disable iff (tap_rst || !seen_tck_reset_reg || !seen_clk_reset_reg)
    req_level && ack_sync |-> $stable(
      resp_rdata
  ) && $stable(
      resp_code
  ))
  else $error("kite_jtag: response taken while it changed");

  // clk side.
  a_xing_response_held :
  assert property (@(posedge clk) disable iff (!seen_clk_reset_reg) ack && $past(
      ack
  ) |-> $stable(
      resp_rdata
  ) && $stable(
      resp_code
  ))
  else $error("kite_jtag: response changed while ack was high");

  a_xing_response_written_with_ack :
  assert property (@(posedge clk) disable iff (!seen_clk_reset_reg) !$stable(
      resp_rdata
  ) || !$stable(
      resp_code
  ) |-> $rose(
      ack
  ))
  else $error("kite_jtag: response registers changed at an edge that did not raise ack");

  a_xing_ack_rise :
  assert property (@(posedge clk) disable iff (!seen_clk_reset_reg) $rose(
      ack
  ) |-> $past(
      req_sync
  ) && !$past(
      rst
  ))
  else $error("kite_jtag: ack rose without a request");

  a_xing_ack_fall :
  assert property (@(posedge clk) disable iff (!seen_clk_reset_reg) $fell(
      ack
  ) |-> !$past(
      req_sync
  ) || $past(
      rst
  ))
  else $error("kite_jtag: ack fell while the request was still announced");

  a_xing_lost_rise :
  assert property (@(posedge clk) disable iff (!seen_clk_reset_reg) $rose(
      lost
  ) |-> $past(
      req_sync
  ) && !$past(
      rst
  ) && !ack)
  else $error("kite_jtag: lost rose without a request or with ack high");

  // Core-reset request: defined from the first TAP reset on; from two clk
  // edges later the clk side shows it, rst or not.
  /* verilator lint_off PROCASSINIT */
  logic core_reset_defined_reg = 1'b0;
  logic core_reset_defined_d1_reg = 1'b0;
  logic core_reset_defined_d2_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always_ff @(negedge tck) if (tap_rst || test_logic_reset) core_reset_defined_reg <= 1'b1;
  always_ff @(posedge clk) begin
    core_reset_defined_d1_reg <= core_reset_defined_reg;
    core_reset_defined_d2_reg <= core_reset_defined_d1_reg;
  end

  a_core_reset_two_edges :
  assert property (@(posedge clk) core_reset_defined_d2_reg |-> core_rst_req == $past(
      core_reset, 2
  ))
  else $error("kite_jtag: core_rst_req is not the request of two clk edges before");

  // The SYSCTL capture, through the data register: the request and the
  // synchronized status, zero elsewhere.
  a_sysctl_capture :
  assert property (@(posedge tck) disable iff (tap_rst)
    capture_dr && instruction == KJ_INSN_SYSCTL |=> dr_value == {
      {(KJ_DR_MAX_LEN - KJ_SYSCTL_STATUS_LSB - SYS_STATUS_W) {1'b0}},
      $past(
      status_sync
  ), {(KJ_SYSCTL_STATUS_LSB - 1) {1'b0}}, $past(
      core_reset
  )})
  else $error("kite_jtag: SYSCTL captured %h", dr_value[KJ_SYSCTL_LEN-1:0]);

  a_status_capture_sys_status :
  assert property (@(posedge tck) disable iff (tap_rst)
    capture_dr && instruction == KJ_INSN_STATUS |=>
    dr_value[KJ_STAT_SYS_STATUS_LSB+:KJ_SYS_STATUS_FIELD_W] ==
      {{(KJ_SYS_STATUS_FIELD_W - SYS_STATUS_W) {1'b0}}, $past(
      status_sync
  )})
  else $error("kite_jtag: STATUS captured the wrong system status");

  // Test plan cover points.
  c_xing_done :
  cover property (@(negedge tck) disable iff (tap_rst || !seen_tck_reset_reg) $fell(
      req_level
  ) && $past(
      ack_sync
  ));

  c_xing_lost_taken :
  cover property (@(negedge tck) disable iff (tap_rst || !seen_tck_reset_reg) $fell(
      req_level
  ) && $past(
      lost_sync
  ) && !$past(
      ack_sync
  ));

  c_xing_tap_reset_in_flight :
  cover property (@(negedge tck) disable iff (!seen_tck_reset_reg) $fell(
      req_level
  ) && !$past(
      ack_sync
  ) && !$past(
      lost_sync
  ));

  c_core_reset_through_rst :
  cover property (@(posedge clk) core_reset_defined_d2_reg && rst && core_rst_req);

  c_core_reset_with_access :
  cover property (@(posedge clk) disable iff (rst || !seen_clk_reset_reg)
    core_reset_defined_d2_reg && m_dbg_req && core_rst_req);

  c_sys_status_change :
  cover property (@(posedge tck) disable iff (tap_rst || !seen_tck_reset_reg) status_sync != $past(
      status_sync
  ));
endmodule

bind kite_jtag kite_jtag_sva #(
    .ADDR_W(ADDR_W),
    .SYS_STATUS_W(SYS_STATUS_W)
) u_kite_jtag_sva (
    .tck(tck),
    .clk(clk),
    .rst(rst),
    .tap_rst(tap_rst),
    .req_level(req_level),
    .req_addr(req_addr),
    .req_we(req_we),
    .req_wdata(req_wdata),
    .ack_sync(ack_sync),
    .req_sync(req_sync),
    .ack(ack),
    .lost(lost),
    .lost_sync(lost_sync),
    .resp_rdata(resp_rdata),
    .resp_code(resp_code),
    .test_logic_reset(test_logic_reset),
    .capture_dr(capture_dr),
    .instruction(instruction),
    .dr_value(dr_value),
    .status_sync(status_sync),
    .core_reset(core_reset),
    .core_rst_req(core_rst_req),
    .m_dbg_req(m_dbg_req)
);
