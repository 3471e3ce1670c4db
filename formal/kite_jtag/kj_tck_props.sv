// Formal harness for the tck side's instruction path and the core-reset request: kj_tap_ctrl,
// kj_ir, kj_dr and kj_sysctl joined as in kite_jtag, both tck edges (multiclock), tck,
// tap_rst, tms, tdi, the status levels and the holder's capture values free.
module kj_tck_props #(
    parameter [31:0] IDCODE = 32'h44B4_A001,
    parameter integer SYS_STATUS_W = 4
) (
    input wire tck,
    input wire tap_rst,
    input wire tms,
    input wire tdi,
    input wire [67:0] cap_access,
    input wire [37:0] cap_stream,
    input wire [31:0] cap_status,
    input wire [SYS_STATUS_W-1:0] status_sync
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
  wire [4:0] instruction;
  wire ir_tdo;
  wire dr_tdo;
  wire [67:0] dr_value;
  wire core_reset;
  wire [15:0] cap_sysctl;
  wire [7:0] status_field;

  kj_tap_ctrl u_tap (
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
  kj_ir u_ir (
      .tck(tck),
      .tap_rst(tap_rst),
      .tdi(tdi),
      .test_logic_reset(test_logic_reset),
      .capture_ir(capture_ir),
      .shift_ir(shift_ir),
      .update_ir(update_ir),
      .instruction(instruction),
      .ir_tdo(ir_tdo)
  );
  kj_dr #(
      .IDCODE(IDCODE)
  ) u_dr (
      .tck(tck),
      .tdi(tdi),
      .instruction(instruction),
      .capture_dr(capture_dr),
      .shift_dr(shift_dr),
      .cap_access(cap_access),
      .cap_stream(cap_stream),
      .cap_status(cap_status),
      .cap_sysctl(cap_sysctl),
      .dr_tdo(dr_tdo),
      .dr_value(dr_value)
  );
  kj_sysctl #(
      .SYS_STATUS_W(SYS_STATUS_W)
  ) u_sysctl (
      .tck(tck),
      .tap_rst(tap_rst),
      .test_logic_reset(test_logic_reset),
      .update_dr(update_dr),
      .instruction(instruction),
      .dr_value(dr_value[1:0]),
      .status_sync(status_sync),
      .core_reset(core_reset),
      .cap_sysctl(cap_sysctl),
      .status_field(status_field)
  );

  // Harness-only state with power-up values.
  // IDCODE window: from tap_rst or a falling edge in Test-Logic-Reset to the falling edge
  // in the next Update-IR; a Capture-DR in it must load IDCODE.
  reg idcode_window_reg = 1'b0;
  always @(negedge tck or posedge tap_rst) begin
    if (tap_rst) idcode_window_reg <= 1'b1;
    else if (test_logic_reset) idcode_window_reg <= 1'b1;
    else if (update_ir) idcode_window_reg <= 1'b0;
  end
  reg capture_check_reg = 1'b0;
  // Bits shifted out of the instruction register since Capture-IR (0 to 5; 7 = none).
  reg [2:0] ir_bits_reg = 3'd7;
  always @(posedge tck) begin
    capture_check_reg <= capture_dr && idcode_window_reg && !tap_rst;
    if (capture_ir) ir_bits_reg <= 3'd0;
    else if (shift_ir && ir_bits_reg < 3'd5) ir_bits_reg <= ir_bits_reg + 3'd1;
    else ir_bits_reg <= 3'd7;
  end
  // The core-reset request by the table of section "SYSCTL", cleared by a TAP reset.
  reg request_valid_reg = 1'b0;
  reg request_reg = 1'b0;
  always @(negedge tck or posedge tap_rst) begin
    if (tap_rst) begin
      request_valid_reg <= 1'b1;
      request_reg <= 1'b0;
    end else if (test_logic_reset) begin
      request_valid_reg <= 1'b1;
      request_reg <= 1'b0;
    end else if (update_dr && instruction == KJ_INSN_SYSCTL) begin
      if (dr_value[1:0] == 2'b01) request_reg <= 1'b1;
      if (dr_value[1:0] == 2'b10) request_reg <= 1'b0;
    end
  end

  always @* begin
    f_idcode_after_reset : assert (!idcode_window_reg || instruction == KJ_INSN_IDCODE);
    f_idcode_capture : assert (!capture_check_reg || dr_value[31:0] == IDCODE);
    // Capture-IR loads 5'b00001: the bits that leave on ir_tdo are 1, 0, 0, 0, 0.
    f_ir_capture : assert (ir_bits_reg > 3'd4 || ir_tdo == (ir_bits_reg == 3'd0));
    f_core_reset_update : assert (!request_valid_reg || core_reset == request_reg);
  end

  // The request's events, from the harness's own model.
  reg request_q = 1'b0;
  reg [1:0] update_bits_q = 2'd0;
  reg sysctl_update_q = 1'b0;
  always @(negedge tck) begin
    request_q <= core_reset;
    update_bits_q <= dr_value[1:0];
    sysctl_update_q <= update_dr && instruction == KJ_INSN_SYSCTL && !test_logic_reset;
  end
  always @* begin
    c_idcode_captured : cover (capture_check_reg);
    c_ir_capture_five : cover (ir_bits_reg == 3'd4 && shift_ir);
    c_idcode_window_closed : cover (!idcode_window_reg && instruction == KJ_INSN_SYSCTL);
    c_request_set : cover (request_valid_reg && sysctl_update_q && update_bits_q == 2'b01 && core_reset && !request_q);
    c_request_clear : cover (request_valid_reg && sysctl_update_q && update_bits_q == 2'b10 && !core_reset && request_q);
    // From any start state (a TAP reset first and a set would take the run past its depth).
    c_request_both_ignored : cover (sysctl_update_q && update_bits_q == 2'b11 && core_reset && request_q);
    c_request_tap_clear : cover (request_valid_reg && test_logic_reset && !core_reset && request_q);
  end
endmodule
