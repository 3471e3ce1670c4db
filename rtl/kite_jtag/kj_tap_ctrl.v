// IEEE 1149.1 TAP controller: the sixteen states advanced by tms on rising tck
// edges, with the decodes the instruction and data registers act on.
module kj_tap_ctrl (
    input wire tck,
    input wire tap_rst,
    input wire tms,
    output wire [3:0] state,
    output wire test_logic_reset,
    output wire capture_dr,
    output wire shift_dr,
    output wire update_dr,
    output wire capture_ir,
    output wire shift_ir,
    output wire update_ir
);
  `include "kj_defs.vh"

  reg [3:0] state_reg;
  reg [3:0] state_next;

  always @* begin
    case (state_reg)
      KJ_TAP_TEST_LOGIC_RESET: state_next = tms ? KJ_TAP_TEST_LOGIC_RESET : KJ_TAP_RUN_TEST_IDLE;
      KJ_TAP_RUN_TEST_IDLE: state_next = tms ? KJ_TAP_SELECT_DR_SCAN : KJ_TAP_RUN_TEST_IDLE;
      KJ_TAP_SELECT_DR_SCAN: state_next = tms ? KJ_TAP_SELECT_IR_SCAN : KJ_TAP_CAPTURE_DR;
      KJ_TAP_CAPTURE_DR: state_next = tms ? KJ_TAP_EXIT1_DR : KJ_TAP_SHIFT_DR;
      KJ_TAP_SHIFT_DR: state_next = tms ? KJ_TAP_EXIT1_DR : KJ_TAP_SHIFT_DR;
      KJ_TAP_EXIT1_DR: state_next = tms ? KJ_TAP_UPDATE_DR : KJ_TAP_PAUSE_DR;
      KJ_TAP_PAUSE_DR: state_next = tms ? KJ_TAP_EXIT2_DR : KJ_TAP_PAUSE_DR;
      KJ_TAP_EXIT2_DR: state_next = tms ? KJ_TAP_UPDATE_DR : KJ_TAP_SHIFT_DR;
      KJ_TAP_UPDATE_DR: state_next = tms ? KJ_TAP_SELECT_DR_SCAN : KJ_TAP_RUN_TEST_IDLE;
      KJ_TAP_SELECT_IR_SCAN: state_next = tms ? KJ_TAP_TEST_LOGIC_RESET : KJ_TAP_CAPTURE_IR;
      KJ_TAP_CAPTURE_IR: state_next = tms ? KJ_TAP_EXIT1_IR : KJ_TAP_SHIFT_IR;
      KJ_TAP_SHIFT_IR: state_next = tms ? KJ_TAP_EXIT1_IR : KJ_TAP_SHIFT_IR;
      KJ_TAP_EXIT1_IR: state_next = tms ? KJ_TAP_UPDATE_IR : KJ_TAP_PAUSE_IR;
      KJ_TAP_PAUSE_IR: state_next = tms ? KJ_TAP_EXIT2_IR : KJ_TAP_PAUSE_IR;
      KJ_TAP_EXIT2_IR: state_next = tms ? KJ_TAP_UPDATE_IR : KJ_TAP_SHIFT_IR;
      KJ_TAP_UPDATE_IR: state_next = tms ? KJ_TAP_SELECT_DR_SCAN : KJ_TAP_RUN_TEST_IDLE;
      // The sixteen codes are all listed above; the default only completes
      // the case for the tools.
      default: state_next = KJ_TAP_TEST_LOGIC_RESET;
    endcase
  end

  // The 4-bit code space holds exactly the sixteen states, so no illegal
  // state exists; the TAP reset needs no tck.
  always @(posedge tck or posedge tap_rst) begin
    if (tap_rst) begin
      state_reg <= KJ_TAP_TEST_LOGIC_RESET;
    end else begin
      state_reg <= state_next;
    end
  end

  assign state = state_reg;
  assign test_logic_reset = (state_reg == KJ_TAP_TEST_LOGIC_RESET);
  assign capture_dr = (state_reg == KJ_TAP_CAPTURE_DR);
  assign shift_dr = (state_reg == KJ_TAP_SHIFT_DR);
  assign update_dr = (state_reg == KJ_TAP_UPDATE_DR);
  assign capture_ir = (state_reg == KJ_TAP_CAPTURE_IR);
  assign shift_ir = (state_reg == KJ_TAP_SHIFT_IR);
  assign update_ir = (state_reg == KJ_TAP_UPDATE_IR);
endmodule
