// Bound checker for kj_dr: each data register's length as the instruction
// selects it (every unused code is BYPASS), and BYPASS capturing zero.
module kj_dr_sva (
    input wire tck,
    input wire tdi,
    input wire [4:0] instruction,
    input wire capture_dr,
    input wire shift_dr,
    input wire [67:0] dr_value
);
  `include "kj_defs.vh"

  function automatic integer selected_length(input [4:0] code);
    case (code)
      KJ_INSN_IDCODE: selected_length = KJ_IDCODE_LEN;
      KJ_INSN_ACCESS: selected_length = KJ_ACCESS_LEN;
      KJ_INSN_STREAM: selected_length = KJ_STREAM_LEN;
      KJ_INSN_STATUS: selected_length = KJ_STATUS_LEN;
      KJ_INSN_SYSCTL: selected_length = KJ_SYSCTL_LEN;
      default: selected_length = KJ_BYPASS_LEN;
    endcase
  endfunction

  // After a Shift-DR edge, bit L-1 is that edge's TDI and bit L-2 (if any)
  // the previous bit L-1: a register of exactly L bits.
  a_dr_length_tdi :
  assert property (@(posedge tck) shift_dr |=> dr_value[selected_length(
      $past(instruction)
  )-1] == $past(
      tdi
  ))
  else $error("kj_dr: TDI did not enter bit %0d", selected_length($past(instruction)) - 1);

  a_dr_length_shift :
  assert property (@(posedge tck) shift_dr && selected_length(
      instruction
  ) > 1 |=> dr_value[selected_length(
      $past(instruction)
  )-2] == $past(
      dr_value[selected_length(instruction)-1]
  ))
  else $error("kj_dr: Shift-DR did not move bit L-1 down");

  a_dr_bypass_capture :
  assert property (@(posedge tck) capture_dr && selected_length(
      instruction
  ) == KJ_BYPASS_LEN |=> dr_value[0] == 1'b0)
  else $error("kj_dr: BYPASS did not capture zero");

  // Test plan cover points: a capture of every register.
  c_dr_capture_idcode :
  cover property (@(posedge tck) capture_dr && instruction == KJ_INSN_IDCODE);
  c_dr_capture_access :
  cover property (@(posedge tck) capture_dr && instruction == KJ_INSN_ACCESS);
  c_dr_capture_stream :
  cover property (@(posedge tck) capture_dr && instruction == KJ_INSN_STREAM);
  c_dr_capture_status :
  cover property (@(posedge tck) capture_dr && instruction == KJ_INSN_STATUS);
  c_dr_capture_sysctl :
  cover property (@(posedge tck) capture_dr && instruction == KJ_INSN_SYSCTL);
  c_dr_capture_bypass :
  cover property (@(posedge tck) capture_dr && selected_length(instruction) == KJ_BYPASS_LEN);
endmodule

bind kj_dr kj_dr_sva u_kj_dr_sva (.*);
