// Bound checker for kg_watchdog, from the specification's Watchdog and abort section.
// A shadow count of consecutive un-granted cycles predicts wait_count and abort_now.
module kg_watchdog_sva #(
    parameter integer TIMEOUT = 256
) (
    input wire clk,
    input wire rst,
    input wire port_req,
    input wire port_grant,
    input wire abort_now,
    input wire [8:0] wait_count
);
  `include "kg_defs.vh"

  // Simulation-only checker state: the shadow model is valid from the first reset edge, so this
  // one flag needs a known power-up value; the unit's own state never relies on one.
  /* verilator lint_off PROCASSINIT */
  logic seen_reset_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk) if (rst) seen_reset_reg <= 1'b1;

  logic [9:0] shadow_count_reg;
  logic ungranted;

  assign ungranted = port_req && !port_grant;

  always_ff @(posedge clk) begin
    if (rst || !ungranted) shadow_count_reg <= '0;
    else if (shadow_count_reg != 10'(KG_WAIT_MAX)) shadow_count_reg <= shadow_count_reg + 10'd1;
  end

  a_watchdog_count :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      10'(wait_count) == shadow_count_reg)
  else $error("watchdog: wait_count %0d, expected %0d", wait_count, shadow_count_reg);

  a_watchdog_clear :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      !ungranted |=> (wait_count == 9'd0))
  else $error("watchdog: count %0d not cleared after a granted or idle cycle", wait_count);

  // Exactly TIMEOUT consecutive un-granted cycles after an ordinary one give the abort cycle.
  a_watchdog_abort_after_timeout :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      !ungranted ##1 ungranted [* TIMEOUT] |=> abort_now)
  else $error("watchdog: no abort after %0d un-granted cycles", TIMEOUT);

  a_watchdog_no_early_abort :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (shadow_count_reg < 10'(TIMEOUT)) |-> !abort_now)
  else $error("watchdog: abort after only %0d un-granted cycles", shadow_count_reg);

  a_watchdog_abort_at_timeout :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (shadow_count_reg == 10'(TIMEOUT)) |-> abort_now)
  else $error("watchdog: no abort at count %0d", TIMEOUT);

  a_watchdog_reset :
  assert property (@(posedge clk) rst |=> (wait_count == 9'd0) && !abort_now)
  else $error("watchdog: count %0d or abort left after reset", wait_count);

  c_watchdog_abort :
  cover property (@(posedge clk) disable iff (rst) abort_now);

endmodule

bind kg_watchdog kg_watchdog_sva #(
    .TIMEOUT(TIMEOUT)
) u_kg_watchdog_sva (
    .clk(clk),
    .rst(rst),
    .port_req(port_req),
    .port_grant(port_grant),
    .abort_now(abort_now),
    .wait_count(wait_count)
);
