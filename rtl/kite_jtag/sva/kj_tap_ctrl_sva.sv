// Bound checker for kj_tap_ctrl: every transition against the IEEE 1149.1
// state table, Test-Logic-Reset under the TAP reset, and the state decodes.
module kj_tap_ctrl_sva (
    input wire tck,
    input wire tap_rst,
    input wire tms,
    input wire [3:0] state,
    input wire test_logic_reset,
    input wire capture_dr,
    input wire shift_dr,
    input wire update_dr,
    input wire capture_ir,
    input wire shift_ir,
    input wire update_ir
);
  `include "kj_defs.vh"

  // The standard's table, written out again for the check.
  function automatic [3:0] table_next(input [3:0] current, input tms_value);
    case (current)
      KJ_TAP_TEST_LOGIC_RESET:
      table_next = tms_value ? KJ_TAP_TEST_LOGIC_RESET : KJ_TAP_RUN_TEST_IDLE;
      KJ_TAP_RUN_TEST_IDLE: table_next = tms_value ? KJ_TAP_SELECT_DR_SCAN : KJ_TAP_RUN_TEST_IDLE;
      KJ_TAP_SELECT_DR_SCAN: table_next = tms_value ? KJ_TAP_SELECT_IR_SCAN : KJ_TAP_CAPTURE_DR;
      KJ_TAP_CAPTURE_DR: table_next = tms_value ? KJ_TAP_EXIT1_DR : KJ_TAP_SHIFT_DR;
      KJ_TAP_SHIFT_DR: table_next = tms_value ? KJ_TAP_EXIT1_DR : KJ_TAP_SHIFT_DR;
      KJ_TAP_EXIT1_DR: table_next = tms_value ? KJ_TAP_UPDATE_DR : KJ_TAP_PAUSE_DR;
      KJ_TAP_PAUSE_DR: table_next = tms_value ? KJ_TAP_EXIT2_DR : KJ_TAP_PAUSE_DR;
      KJ_TAP_EXIT2_DR: table_next = tms_value ? KJ_TAP_UPDATE_DR : KJ_TAP_SHIFT_DR;
      KJ_TAP_UPDATE_DR: table_next = tms_value ? KJ_TAP_SELECT_DR_SCAN : KJ_TAP_RUN_TEST_IDLE;
      KJ_TAP_SELECT_IR_SCAN: table_next = tms_value ? KJ_TAP_TEST_LOGIC_RESET : KJ_TAP_CAPTURE_IR;
      KJ_TAP_CAPTURE_IR: table_next = tms_value ? KJ_TAP_EXIT1_IR : KJ_TAP_SHIFT_IR;
      KJ_TAP_SHIFT_IR: table_next = tms_value ? KJ_TAP_EXIT1_IR : KJ_TAP_SHIFT_IR;
      KJ_TAP_EXIT1_IR: table_next = tms_value ? KJ_TAP_UPDATE_IR : KJ_TAP_PAUSE_IR;
      KJ_TAP_PAUSE_IR: table_next = tms_value ? KJ_TAP_EXIT2_IR : KJ_TAP_PAUSE_IR;
      KJ_TAP_EXIT2_IR: table_next = tms_value ? KJ_TAP_UPDATE_IR : KJ_TAP_SHIFT_IR;
      default: table_next = tms_value ? KJ_TAP_SELECT_DR_SCAN : KJ_TAP_RUN_TEST_IDLE;
    endcase
  endfunction

  // Simulation-only checker state with a known power-up value: the
  // controller may start in any state, reset or not, and $past refers to a
  // sampled state only from the second rising edge on.
  /* verilator lint_off PROCASSINIT */
  logic first_edge_seen_reg = 1'b0;
  logic advanced_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge tck) begin
    first_edge_seen_reg <= 1'b1;
    advanced_reg <= first_edge_seen_reg;
  end

  a_tap_transition :
  assert property (@(posedge tck) disable iff (tap_rst) advanced_reg && !$past(
      tap_rst
  ) |-> state == table_next(
      $past(state), $past(tms)
  ))
  else $error("kj_tap_ctrl: state %h after %h with tms %b", state, $past(state), $past(tms));

  a_tap_reset_state :
  assert property (@(posedge tck) advanced_reg && tap_rst && $past(
      tap_rst
  ) |-> state == KJ_TAP_TEST_LOGIC_RESET)
  else $error("kj_tap_ctrl: not in Test-Logic-Reset under the TAP reset");

  a_tap_decodes :
  assert property (@(posedge tck)
    test_logic_reset == (state == KJ_TAP_TEST_LOGIC_RESET) &&
    capture_dr == (state == KJ_TAP_CAPTURE_DR) && shift_dr == (state == KJ_TAP_SHIFT_DR) &&
    update_dr == (state == KJ_TAP_UPDATE_DR) && capture_ir == (state == KJ_TAP_CAPTURE_IR) &&
    shift_ir == (state == KJ_TAP_SHIFT_IR) && update_ir == (state == KJ_TAP_UPDATE_IR))
  else $error("kj_tap_ctrl: a state decode disagrees with state %h", state);

  // Test plan cover points: the paths a host takes besides the plain scan.
  c_tap_tlr_by_tms :
  cover property (@(posedge tck) disable iff (tap_rst) advanced_reg && !$past(
      tap_rst
  ) && $past(
      state
  ) == KJ_TAP_SELECT_IR_SCAN && state == KJ_TAP_TEST_LOGIC_RESET);

  c_tap_exit2_dr_shift :
  cover property (@(posedge tck) disable iff (tap_rst) advanced_reg && $past(
      state
  ) == KJ_TAP_EXIT2_DR && state == KJ_TAP_SHIFT_DR);

  c_tap_exit2_ir_shift :
  cover property (@(posedge tck) disable iff (tap_rst) advanced_reg && $past(
      state
  ) == KJ_TAP_EXIT2_IR && state == KJ_TAP_SHIFT_IR);

  c_tap_update_dr_select :
  cover property (@(posedge tck) disable iff (tap_rst) advanced_reg && $past(
      state
  ) == KJ_TAP_UPDATE_DR && state == KJ_TAP_SELECT_DR_SCAN);
endmodule

bind kj_tap_ctrl kj_tap_ctrl_sva u_kj_tap_ctrl_sva (.*);
