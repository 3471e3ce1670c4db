// Bound checker for kj_ir: the capture value, the 5-bit shift length and the
// instruction's update and reset rules.
module kj_ir_sva (
    input wire tck,
    input wire tap_rst,
    input wire tdi,
    input wire test_logic_reset,
    input wire capture_ir,
    input wire shift_ir,
    input wire update_ir,
    input wire [4:0] shift_reg,
    input wire [4:0] instruction
);
  `include "kj_defs.vh"

a_ir_capture :
  assert property (@(posedge tck) capture_ir |=> shift_reg == KJ_IR_CAPTURE)
  else $error("kj_ir: Capture-IR loaded %b", shift_reg);

  // Five bits long: TDI enters bit 4 and the rest moves down one place.
  a_ir_length :
  assert property (@(posedge tck) shift_ir |=> shift_reg == {$past(
      tdi
  ), $past(
      shift_reg[KJ_IR_W-1:1]
  )})
  else $error("kj_ir: Shift-IR did not shift five bits");

  a_ir_update :
  assert property (@(negedge tck) disable iff (tap_rst) $past(
      update_ir
  ) && !$past(
      test_logic_reset
  ) |-> instruction == $past(
      shift_reg
  ))
  else $error("kj_ir: Update-IR did not load the shifted instruction");

  a_ir_reset_idcode :
  assert property (@(negedge tck) disable iff (tap_rst) $past(
      test_logic_reset
  ) |-> instruction == KJ_INSN_IDCODE)
  else $error("kj_ir: no IDCODE after Test-Logic-Reset");

  function automatic logic listed(input logic [4:0] code);
    listed = code == KJ_INSN_IDCODE || code == KJ_INSN_ACCESS || code == KJ_INSN_STREAM ||
        code == KJ_INSN_STATUS || code == KJ_INSN_SYSCTL || code == KJ_INSN_BYPASS;
  endfunction

  c_ir_unlisted_code :
  cover property (@(negedge tck) disable iff (tap_rst) $past(
      update_ir
  ) && !$past(
      test_logic_reset
  ) && !listed(
      instruction
  ));

  c_ir_update_sysctl :
  cover property (@(negedge tck) disable iff (tap_rst) $past(
      update_ir
  ) && !$past(
      test_logic_reset
  ) && instruction == KJ_INSN_SYSCTL);
endmodule

bind kj_ir kj_ir_sva u_kj_ir_sva (
    .tck(tck),
    .tap_rst(tap_rst),
    .tdi(tdi),
    .test_logic_reset(test_logic_reset),
    .capture_ir(capture_ir),
    .shift_ir(shift_ir),
    .update_ir(update_ir),
    .shift_reg(shift_reg),
    .instruction(instruction)
);
