// SYSCTL register: the host's core-reset request, set and cleared by
// Update-DR and cleared by every TAP reset, and the synchronized system status.
module kj_sysctl #(
    parameter integer SYS_STATUS_W = 4
) (
    input wire tck,
    input wire tap_rst,
    input wire test_logic_reset,
    input wire update_dr,
    input wire [4:0] instruction,
    input wire [1:0] dr_value,
    input wire [SYS_STATUS_W-1:0] status_sync,
    output wire core_reset,
    output wire [15:0] cap_sysctl,
    output wire [7:0] status_field
);
  `include "kj_defs.vh"

  reg  core_reset_reg;

  wire sysctl_update;
  wire set_request;
  wire clear_request;

  // Both bits set is what a disconnected TDI with its pull-up shifts in: it
  // neither holds nor releases the core.
  assign sysctl_update = update_dr & (instruction == KJ_INSN_SYSCTL);
  assign set_request = sysctl_update & dr_value[KJ_SYSCTL_SET_BIT] & ~dr_value[KJ_SYSCTL_CLEAR_BIT];
  assign clear_request = sysctl_update & dr_value[KJ_SYSCTL_CLEAR_BIT] & ~dr_value[KJ_SYSCTL_SET_BIT];

  // A falling-edge flop like the holder's: Update acts on the falling edge.
  // Every TAP reset releases the core: Test-Logic-Reset is the state in which
  // the test logic leaves the system to run.
  always @(negedge tck or posedge tap_rst) begin
    if (tap_rst) begin
      core_reset_reg <= 1'b0;
    end else if (test_logic_reset) begin
      core_reset_reg <= 1'b0;
    end else if (set_request) begin
      core_reset_reg <= 1'b1;
    end else if (clear_request) begin
      core_reset_reg <= 1'b0;
    end
  end

  generate
    if (SYS_STATUS_W == KJ_SYS_STATUS_FIELD_W) begin : g_status_full
      assign status_field = status_sync;
    end else begin : g_status_extended
      assign status_field = {{(KJ_SYS_STATUS_FIELD_W - SYS_STATUS_W) {1'b0}}, status_sync};
    end
  endgenerate

  assign cap_sysctl = {status_field, {(KJ_SYSCTL_STATUS_LSB - 1) {1'b0}}, core_reset_reg};
  assign core_reset = core_reset_reg;
endmodule
