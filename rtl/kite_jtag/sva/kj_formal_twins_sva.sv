// Bound checker for kite_jtag: the concurrent twins of the formal properties of the
// specification's verification plan (formal/kite_jtag/proofs.txt maps each to its proof).
// Values set by a rising tck edge are checked at the falling edge, and the reverse.
module kj_formal_twins_sva #(
    parameter [31:0] IDCODE = 32'h44B4_A001,
    parameter integer ADDR_W = 30
) (
    input wire tck,
    input wire tms,
    input wire tap_rst,
    input wire [3:0] tap_state,
    input wire test_logic_reset,
    input wire capture_dr,
    input wire update_dr,
    input wire capture_ir,
    input wire shift_ir,
    input wire update_ir,
    input wire [4:0] instruction,
    input wire ir_tdo,
    input wire [31:0] dr_value,
    input wire core_reset,
    input wire req_level,
    input wire [ADDR_W-1:0] req_addr,
    input wire [3:0] req_we,
    input wire [31:0] req_wdata,
    input wire ack_sync,
    input wire lost_sync,
    input wire answer_taken,
    input wire clk,
    input wire rst,
    input wire req_sync,
    input wire ack,
    input wire lost,
    input wire m_dbg_req,
    input wire [ADDR_W-1:0] m_dbg_addr,
    input wire [3:0] m_dbg_we,
    input wire [31:0] m_dbg_wdata,
    input wire m_dbg_grant,
    input wire [2:0] master_state,
    input wire busy,
    input wire core_rst_req
);
  `include "kj_defs.vh"

  // The table of section "Controller", written out again.
  function automatic [3:0] table_next(input [3:0] from, input tms_bit);
    case (from)
      KJ_TAP_TEST_LOGIC_RESET:
      table_next = tms_bit ? KJ_TAP_TEST_LOGIC_RESET : KJ_TAP_RUN_TEST_IDLE;
      KJ_TAP_RUN_TEST_IDLE: table_next = tms_bit ? KJ_TAP_SELECT_DR_SCAN : KJ_TAP_RUN_TEST_IDLE;
      KJ_TAP_SELECT_DR_SCAN: table_next = tms_bit ? KJ_TAP_SELECT_IR_SCAN : KJ_TAP_CAPTURE_DR;
      KJ_TAP_CAPTURE_DR: table_next = tms_bit ? KJ_TAP_EXIT1_DR : KJ_TAP_SHIFT_DR;
      KJ_TAP_SHIFT_DR: table_next = tms_bit ? KJ_TAP_EXIT1_DR : KJ_TAP_SHIFT_DR;
      KJ_TAP_EXIT1_DR: table_next = tms_bit ? KJ_TAP_UPDATE_DR : KJ_TAP_PAUSE_DR;
      KJ_TAP_PAUSE_DR: table_next = tms_bit ? KJ_TAP_EXIT2_DR : KJ_TAP_PAUSE_DR;
      KJ_TAP_EXIT2_DR: table_next = tms_bit ? KJ_TAP_UPDATE_DR : KJ_TAP_SHIFT_DR;
      KJ_TAP_UPDATE_DR: table_next = tms_bit ? KJ_TAP_SELECT_DR_SCAN : KJ_TAP_RUN_TEST_IDLE;
      KJ_TAP_SELECT_IR_SCAN: table_next = tms_bit ? KJ_TAP_TEST_LOGIC_RESET : KJ_TAP_CAPTURE_IR;
      KJ_TAP_CAPTURE_IR: table_next = tms_bit ? KJ_TAP_EXIT1_IR : KJ_TAP_SHIFT_IR;
      KJ_TAP_SHIFT_IR: table_next = tms_bit ? KJ_TAP_EXIT1_IR : KJ_TAP_SHIFT_IR;
      KJ_TAP_EXIT1_IR: table_next = tms_bit ? KJ_TAP_UPDATE_IR : KJ_TAP_PAUSE_IR;
      KJ_TAP_PAUSE_IR: table_next = tms_bit ? KJ_TAP_EXIT2_IR : KJ_TAP_PAUSE_IR;
      KJ_TAP_EXIT2_IR: table_next = tms_bit ? KJ_TAP_UPDATE_IR : KJ_TAP_SHIFT_IR;
      default: table_next = tms_bit ? KJ_TAP_SELECT_DR_SCAN : KJ_TAP_RUN_TEST_IDLE;
    endcase
  endfunction

  // ---------------------------------------------------------------- tck side
  // From a TAP reset to the falling edge in the next Update-IR, and the request by the
  // SYSCTL table: each set asynchronously by tap_rst like the design's flops.
  reg idcode_window_reg;
  reg request_reg;
  // Consecutive TMS-high rising edges with tap_rst low, saturating at five.
  reg [2:0] tms_run_reg;
  // Bits shifted out of the instruction register since Capture-IR (7: none).
  reg [2:0] ir_bits_reg;
  reg capture_check_reg;
  always @(posedge tck) begin
    if (tap_rst || !tms) tms_run_reg <= 3'd0;
    else if (tms_run_reg != 3'd5) tms_run_reg <= tms_run_reg + 3'd1;
    if (capture_ir) ir_bits_reg <= 3'd0;
    else if (shift_ir && ir_bits_reg < 3'd5) ir_bits_reg <= ir_bits_reg + 3'd1;
    else ir_bits_reg <= 3'd7;
    capture_check_reg <= capture_dr && idcode_window_reg && !tap_rst;
  end
  always @(negedge tck or posedge tap_rst) begin
    if (tap_rst) begin
      idcode_window_reg <= 1'b1;
      request_reg <= 1'b0;
    end else if (test_logic_reset) begin
      idcode_window_reg <= 1'b1;
      request_reg <= 1'b0;
    end else begin
      if (update_ir) idcode_window_reg <= 1'b0;
      if (update_dr && instruction == KJ_INSN_SYSCTL && dr_value[1:0] == 2'b01) request_reg <= 1'b1;
      if (update_dr && instruction == KJ_INSN_SYSCTL && dr_value[1:0] == 2'b10) request_reg <= 1'b0;
    end
  end

  a_twin_tap_transition :
  assert property (@(posedge tck) !tap_rst |=> tap_rst || tap_state == table_next(
      $past(tap_state), $past(tms)
  ));
  a_twin_tap_reset_five :
  assert property (@(negedge tck) tms_run_reg == 3'd5 |-> tap_state == KJ_TAP_TEST_LOGIC_RESET);
  a_twin_idcode_after_reset :
  assert property (@(posedge tck) idcode_window_reg |-> instruction == KJ_INSN_IDCODE);
  a_twin_idcode_capture :
  assert property (@(negedge tck) capture_check_reg |-> dr_value[31:0] == IDCODE);
  a_twin_ir_capture :
  assert property (@(negedge tck) ir_bits_reg <= 3'd4 |-> ir_tdo == (ir_bits_reg == 3'd0));
  a_twin_core_reset_update :
  assert property (@(posedge tck) core_reset == request_reg);
  a_twin_handshake_launch :
  assert property (@(negedge tck) disable iff (tap_rst)
      !req_level && (ack_sync || lost_sync || answer_taken) |=> !req_level);
  a_twin_handshake_take :
  assert property (@(negedge tck) disable iff (tap_rst)
      req_level && !ack_sync && !lost_sync && !test_logic_reset |=> req_level);
  a_twin_payload_stable_tck :
  assert property (@(negedge tck) disable iff (tap_rst) req_level |=> !req_level || ($stable(
      req_addr
  ) && $stable(
      req_we
  ) && $stable(
      req_wdata
  )));

  // ---------------------------------------------------------------- clk side
  reg m_req_c;
  reg req_level_c;
  reg credit_reg;
  reg tap_reset_pending_reg;
  reg core_reset_c1;
  reg core_reset_c2;
  always @(posedge clk) begin
    m_req_c <= m_dbg_req;
    req_level_c <= req_level;
    // A launch gives one credit; a rise of m_dbg_req, an rst edge, or after a TAP reset an
    // edge that finds no request left in the synchronizer takes it.
    if (rst) begin
      credit_reg <= 1'b0;
    end else begin
      if (m_dbg_req && !m_req_c) credit_reg <= 1'b0;
      if (tap_reset_pending_reg && !tap_rst && !test_logic_reset && !req_sync && !req_level_c && !req_level) begin
        credit_reg <= 1'b0;
      end
      if (req_level && !req_level_c) credit_reg <= 1'b1;
    end
    if (tap_rst || test_logic_reset) tap_reset_pending_reg <= 1'b1;
    else if (!req_sync && !req_level_c && !req_level) tap_reset_pending_reg <= 1'b0;
    core_reset_c1 <= core_reset;
    core_reset_c2 <= core_reset_c1;
  end

  a_twin_ack_rise :
  assert property (@(posedge clk) !ack && !req_sync |=> !ack);
  a_twin_ack_fall :
  assert property (@(posedge clk) ack && req_sync && !rst |=> ack);
  a_twin_lost_fall :
  assert property (@(posedge clk) lost && req_sync && !rst |=> lost);
  a_twin_ack_lost_exclusive :
  assert property (@(posedge clk) !(ack && lost));
  a_twin_payload_stable_clk :
  assert property (@(posedge clk) m_dbg_req && !m_dbg_grant |=> ($past(
      rst
  ) || m_dbg_req) && $stable(
      m_dbg_addr
  ) && $stable(
      m_dbg_we
  ) && $stable(
      m_dbg_wdata
  ));
  a_twin_one_request_per_launch :
  assert property (@(posedge clk) m_dbg_req && !m_req_c |-> credit_reg);
  a_twin_core_reset_rst :
  assert property (@(posedge clk) core_rst_req == core_reset_c2);
  a_twin_busy_registered :
  assert property (@(posedge clk) busy == (master_state != KJ_MST_IDLE));
endmodule

bind kite_jtag kj_formal_twins_sva #(
    .IDCODE(IDCODE),
    .ADDR_W(ADDR_W)
) u_kj_formal_twins_sva (
    .tck(tck),
    .tms(tms),
    .tap_rst(tap_rst),
    .tap_state(tap_state),
    .test_logic_reset(test_logic_reset),
    .capture_dr(capture_dr),
    .update_dr(update_dr),
    .capture_ir(capture_ir),
    .shift_ir(shift_ir),
    .update_ir(update_ir),
    .instruction(instruction),
    .ir_tdo(ir_tdo),
    .dr_value(dr_value[31:0]),
    .core_reset(core_reset),
    .req_level(req_level),
    .req_addr(req_addr),
    .req_we(req_we),
    .req_wdata(req_wdata),
    .ack_sync(ack_sync),
    .lost_sync(lost_sync),
    .answer_taken(u_tck_req.answer_taken_reg),
    .clk(clk),
    .rst(rst),
    .req_sync(req_sync),
    .ack(ack),
    .lost(lost),
    .m_dbg_req(m_dbg_req),
    .m_dbg_addr(m_dbg_addr),
    .m_dbg_we(m_dbg_we),
    .m_dbg_wdata(m_dbg_wdata),
    .m_dbg_grant(m_dbg_grant),
    .master_state(u_master.state_reg),
    .busy(busy),
    .core_rst_req(core_rst_req)
);
