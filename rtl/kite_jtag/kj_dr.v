// Data registers: one shift stage as long as the longest register, captured
// and shifted on rising tck at the length the instruction selects.
module kj_dr #(
    parameter [31:0] IDCODE = 32'h04B4_A001
) (
    input wire tck,
    input wire tdi,
    input wire [4:0] instruction,
    input wire capture_dr,
    input wire shift_dr,
    input wire [67:0] cap_access,
    input wire [37:0] cap_stream,
    input wire [31:0] cap_status,
    input wire [15:0] cap_sysctl,
    output wire dr_tdo,
    output wire [67:0] dr_value
);
  `include "kj_defs.vh"

  // Data only: Capture-DR loads the stage before a scan shifts it out.
  reg  [KJ_DR_MAX_LEN-1:0] shift_reg;
  reg  [KJ_DR_MAX_LEN-1:0] capture_value;
  reg  [KJ_DR_MAX_LEN-1:0] shifted_value;
  wire [KJ_DR_MAX_LEN-1:0] shifted_down;

  // Every unused code selects BYPASS: a one-bit register that captures zero.
  always @* begin
    case (instruction)
      KJ_INSN_IDCODE: capture_value = {{(KJ_DR_MAX_LEN - KJ_IDCODE_LEN) {1'b0}}, IDCODE};
      KJ_INSN_ACCESS: capture_value = cap_access;
      KJ_INSN_STREAM: capture_value = {{(KJ_DR_MAX_LEN - KJ_STREAM_LEN) {1'b0}}, cap_stream};
      KJ_INSN_STATUS: capture_value = {{(KJ_DR_MAX_LEN - KJ_STATUS_LEN) {1'b0}}, cap_status};
      KJ_INSN_SYSCTL: capture_value = {{(KJ_DR_MAX_LEN - KJ_SYSCTL_LEN) {1'b0}}, cap_sysctl};
      default: capture_value = {KJ_DR_MAX_LEN{1'b0}};
    endcase
  end

  // TDI enters bit L-1 of the selected register; bits above it stay zero.
  assign shifted_down = {1'b0, shift_reg[KJ_DR_MAX_LEN-1:1]};
  always @* begin
    shifted_value = shifted_down;
    case (instruction)
      KJ_INSN_IDCODE: begin
        shifted_value[KJ_DR_MAX_LEN-1:KJ_IDCODE_LEN] = {(KJ_DR_MAX_LEN - KJ_IDCODE_LEN) {1'b0}};
        shifted_value[KJ_IDCODE_LEN-1] = tdi;
      end
      KJ_INSN_ACCESS: begin
        shifted_value[KJ_ACCESS_LEN-1] = tdi;
      end
      KJ_INSN_STREAM: begin
        shifted_value[KJ_DR_MAX_LEN-1:KJ_STREAM_LEN] = {(KJ_DR_MAX_LEN - KJ_STREAM_LEN) {1'b0}};
        shifted_value[KJ_STREAM_LEN-1] = tdi;
      end
      KJ_INSN_STATUS: begin
        shifted_value[KJ_DR_MAX_LEN-1:KJ_STATUS_LEN] = {(KJ_DR_MAX_LEN - KJ_STATUS_LEN) {1'b0}};
        shifted_value[KJ_STATUS_LEN-1] = tdi;
      end
      KJ_INSN_SYSCTL: begin
        shifted_value[KJ_DR_MAX_LEN-1:KJ_SYSCTL_LEN] = {(KJ_DR_MAX_LEN - KJ_SYSCTL_LEN) {1'b0}};
        shifted_value[KJ_SYSCTL_LEN-1] = tdi;
      end
      default: begin
        shifted_value = {{(KJ_DR_MAX_LEN - KJ_BYPASS_LEN) {1'b0}}, tdi};
      end
    endcase
  end

  always @(posedge tck) begin
    if (capture_dr) begin
      shift_reg <= capture_value;
    end else if (shift_dr) begin
      shift_reg <= shifted_value;
    end
  end

  assign dr_tdo   = shift_reg[0];
  assign dr_value = shift_reg;
endmodule
