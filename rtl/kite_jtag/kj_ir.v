// Instruction register: a 5-bit shift stage (capture and shift on rising tck)
// and the instruction itself, updated on the falling edge as the standard has it.
module kj_ir (
    input wire tck,
    input wire tap_rst,
    input wire tdi,
    input wire test_logic_reset,
    input wire capture_ir,
    input wire shift_ir,
    input wire update_ir,
    output wire [4:0] instruction,
    output wire ir_tdo
);
  `include "kj_defs.vh"

  // The shift stage holds data only: Capture-IR loads it before any scan
  // shifts it out, so it needs no reset.
  reg [KJ_IR_W-1:0] shift_reg;
  reg [KJ_IR_W-1:0] instruction_reg;

  always @(posedge tck) begin
    if (capture_ir) begin
      shift_reg <= KJ_IR_CAPTURE;
    end else if (shift_ir) begin
      shift_reg <= {tdi, shift_reg[KJ_IR_W-1:1]};
    end
  end

  always @(negedge tck or posedge tap_rst) begin
    if (tap_rst) begin
      instruction_reg <= KJ_INSN_IDCODE;
    end else if (test_logic_reset) begin
      instruction_reg <= KJ_INSN_IDCODE;
    end else if (update_ir) begin
      instruction_reg <= shift_reg;
    end
  end

  assign instruction = instruction_reg;
  assign ir_tdo = shift_reg[0];
endmodule
