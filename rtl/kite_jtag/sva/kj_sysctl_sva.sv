// Bound checker for kj_sysctl: the core-reset request moves only by the
// SYSCTL Update table or to zero at a TAP reset, and the test plan's cover points.
module kj_sysctl_sva (
    input wire tck,
    input wire tap_rst,
    input wire test_logic_reset,
    input wire update_dr,
    input wire [4:0] instruction,
    input wire [1:0] dr_value,
    input wire core_reset
);
  `include "kj_defs.vh"

  // The request after a falling edge, from the specification's Update table.
  function automatic logic table_next(input logic in_reset, input logic update,
                                      input logic [1:0] bits, input logic current);
    if (in_reset) table_next = 1'b0;
    else if (update && bits == 2'b01) table_next = 1'b1;
    else if (update && bits == 2'b10) table_next = 1'b0;
    else table_next = current;
  endfunction

  // Simulation-only checker state with a known power-up value: $past refers
  // to a sampled edge only from the second falling edge on.
  /* verilator lint_off PROCASSINIT */
  logic first_edge_seen_reg = 1'b0;
  logic advanced_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always_ff @(negedge tck) begin
    first_edge_seen_reg <= 1'b1;
    advanced_reg <= first_edge_seen_reg;
  end

  // A TRST* pulse may come and go between two falling edges; this flag,
  // sampled at a falling edge, says one did.
  logic tap_rst_since_edge_reg;
  always_ff @(negedge tck or posedge tap_rst) begin
    if (tap_rst) tap_rst_since_edge_reg <= 1'b1;
    else tap_rst_since_edge_reg <= 1'b0;
  end

  wire sysctl_update = update_dr && instruction == KJ_INSN_SYSCTL;

  a_sysctl_update :
  assert property (@(negedge tck) disable iff (tap_rst)
    advanced_reg && !tap_rst_since_edge_reg |-> core_reset == table_next(
      $past(test_logic_reset), $past(sysctl_update), $past(dr_value), $past(core_reset)
  ))
  else $error("kj_sysctl: core-reset request %b not as the SYSCTL table gives", core_reset);

  a_sysctl_reset_clear :
  assert property (@(posedge tck) tap_rst |-> !core_reset)
  else $error("kj_sysctl: core-reset request held under the TAP reset");

  c_core_reset_set :
  cover property (@(negedge tck) disable iff (tap_rst)
    advanced_reg && !tap_rst_since_edge_reg && $rose(
      core_reset
  ) && $past(
      sysctl_update
  ));

  c_core_reset_clear :
  cover property (@(negedge tck) disable iff (tap_rst)
    advanced_reg && !tap_rst_since_edge_reg && $fell(
      core_reset
  ) && $past(
      sysctl_update
  ) && !$past(
      test_logic_reset
  ));

  c_core_reset_both_ignored :
  cover property (@(negedge tck) disable iff (tap_rst)
    sysctl_update && dr_value == 2'b11 && core_reset);

  c_core_reset_tap_clear :
  cover property (@(negedge tck) advanced_reg && $fell(
      core_reset
  ) && ($past(
      test_logic_reset
  ) || tap_rst_since_edge_reg));
endmodule

bind kj_sysctl kj_sysctl_sva u_kj_sysctl_sva (
    .tck(tck),
    .tap_rst(tap_rst),
    .test_logic_reset(test_logic_reset),
    .update_dr(update_dr),
    .instruction(instruction),
    .dr_value(dr_value),
    .core_reset(core_reset_reg)
);
