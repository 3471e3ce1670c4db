// Formal harness for kj_tap_ctrl: every arc of the specification's state table, and
// Test-Logic-Reset after five TMS-high edges, from any state (the state register starts
// unconstrained; tap_rst and tms are free).
module kj_tap_props (
    input wire tck,
    input wire tap_rst,
    input wire tms
);
  `include "kj_defs.vh"

  wire [3:0] state;
  wire test_logic_reset;
  wire capture_dr;
  wire shift_dr;
  wire update_dr;
  wire capture_ir;
  wire shift_ir;
  wire update_ir;

  kj_tap_ctrl u_dut (
      .tck(tck),
      .tap_rst(tap_rst),
      .tms(tms),
      .state(state),
      .test_logic_reset(test_logic_reset),
      .capture_dr(capture_dr),
      .shift_dr(shift_dr),
      .update_dr(update_dr),
      .capture_ir(capture_ir),
      .shift_ir(shift_ir),
      .update_ir(update_ir)
  );

  // The table of section "Controller", written out again: next state for tms 0 and 1.
  function automatic [3:0] table_next(input [3:0] from, input tms_bit);
    case (from)
      KJ_TAP_TEST_LOGIC_RESET: table_next = tms_bit ? KJ_TAP_TEST_LOGIC_RESET : KJ_TAP_RUN_TEST_IDLE;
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

  // Harness-only state with power-up values: the previous edge's state and tms, and
  // the run of TMS-high edges (saturating at five) with the state it started from.
  reg prev_valid_reg = 1'b0;
  reg [3:0] prev_state_reg = 4'd0;
  reg prev_tms_reg = 1'b0;
  reg [2:0] tms_run_reg = 3'd0;
  reg [3:0] run_start_reg = 4'd0;
  always @(posedge tck) begin
    prev_valid_reg <= !tap_rst;
    prev_state_reg <= state;
    prev_tms_reg <= tms;
    if (tap_rst || !tms) tms_run_reg <= 3'd0;
    else if (tms_run_reg != 3'd5) tms_run_reg <= tms_run_reg + 3'd1;
    if (tms_run_reg == 3'd0) run_start_reg <= state;
  end

  always @* begin
    f_tap_transition : assert (!(prev_valid_reg && !tap_rst) || state == table_next(prev_state_reg, prev_tms_reg));
    f_tap_reset_five : assert (tms_run_reg != 3'd5 || state == KJ_TAP_TEST_LOGIC_RESET);
    f_tap_reset_state : assert (!tap_rst || state == KJ_TAP_TEST_LOGIC_RESET);
  end

  // One cover per arc of the table (32), and Test-Logic-Reset by five TMS-high edges
  // from Shift-DR and from Pause-IR.
  genvar arc;
  generate
    for (arc = 0; arc < 32; arc = arc + 1) begin : g_arc
      always @* begin
        c_tap_arc : cover (prev_valid_reg && !tap_rst && prev_state_reg == arc[4:1] && prev_tms_reg == arc[0]);
      end
    end
  endgenerate
  always @* begin
    c_tap_five_from_shift_dr : cover (tms_run_reg == 3'd5 && run_start_reg == KJ_TAP_SHIFT_DR);
    c_tap_five_from_pause_ir : cover (tms_run_reg == 3'd5 && run_start_reg == KJ_TAP_PAUSE_IR);
  end
endmodule
