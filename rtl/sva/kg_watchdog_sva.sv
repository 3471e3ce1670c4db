// Bound checker for kg_watchdog, from the specification's Watchdog and abort section and its
// run-time timeout limit. Shadows of the count and of the limit predict every output.
module kg_watchdog_sva #(
    parameter integer TIMEOUT = 256
) (
    input wire clk,
    input wire rst,
    input wire port_req,
    input wire port_grant,
    input wire limit_wr,
    input wire [31:0] limit_wdata,
    input wire abort_now,
    input wire [8:0] wait_count,
    input wire [8:0] limit
);
  `include "kg_defs.vh"

  // Simulation-only checker state: the shadow model is valid from the first reset edge, so this
  // one flag needs a known power-up value; the unit's own state never relies on one.
  /* verilator lint_off PROCASSINIT */
  logic seen_reset_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk) if (rst) seen_reset_reg <= 1'b1;

  logic [9:0] shadow_count_reg;
  logic [9:0] shadow_limit_reg;
  logic ungranted;
  logic model_abort;
  logic write_legal;
  logic limit_default;

  assign ungranted = port_req && !port_grant;
  assign model_abort = shadow_count_reg >= shadow_limit_reg;
  assign write_legal = limit_wr && (limit_wdata >= 32'(KG_TIMEOUT_LIMIT_MIN))
      && (limit_wdata <= 32'(TIMEOUT));
  assign limit_default = shadow_limit_reg == 10'(TIMEOUT);

  // The count holds once the abort is due (the design's abort drops the request and clears it).
  always_ff @(posedge clk) begin
    if (rst || !ungranted) shadow_count_reg <= '0;
    else if (!model_abort) shadow_count_reg <= shadow_count_reg + 10'd1;
    if (rst) shadow_limit_reg <= 10'(TIMEOUT);
    else if (write_legal) shadow_limit_reg <= 10'(limit_wdata);
  end

  a_watchdog_count :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      10'(wait_count) == shadow_count_reg)
  else $error("watchdog: wait_count %0d, expected %0d", wait_count, shadow_count_reg);

  a_watchdog_clear :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      !ungranted |=> (wait_count == 9'd0))
  else $error("watchdog: count %0d not cleared after a granted or idle cycle", wait_count);

  a_watchdog_limit :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      10'(limit) == shadow_limit_reg)
  else $error("watchdog: limit %0d, expected %0d", limit, shadow_limit_reg);

  a_watchdog_limit_write_ignored :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (limit_wr && !write_legal) |=> $stable(
      limit
  ))
  else $error("watchdog: limit changed by the illegal value %0d", $past(limit_wdata));

  // At the default limit: exactly TIMEOUT consecutive un-granted cycles after an ordinary one
  // give the abort cycle.
  a_watchdog_abort_after_timeout :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (!ungranted && limit_default) ##1 (ungranted && limit_default) [* TIMEOUT] |=> abort_now)
  else $error("watchdog: no abort after %0d un-granted cycles", TIMEOUT);

  // At any limit, from the registered count and limit alone.
  a_watchdog_no_early_abort :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (shadow_count_reg < shadow_limit_reg) |-> !abort_now)
  else
    $error(
        "watchdog: abort after only %0d un-granted cycles (limit %0d)",
        shadow_count_reg,
        shadow_limit_reg
    );

  a_watchdog_abort_at_limit :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg) model_abort |-> abort_now)
  else $error("watchdog: no abort at count %0d (limit %0d)", shadow_count_reg, shadow_limit_reg);

  a_watchdog_reset :
  assert property (@(posedge clk)
      rst |=> (wait_count == 9'd0) && !abort_now && (10'(limit) == 10'(TIMEOUT)))
  else $error("watchdog: count %0d, abort or limit %0d left after reset", wait_count, limit);

  c_watchdog_abort :
  cover property (@(posedge clk) disable iff (rst) abort_now);
  c_watchdog_abort_below_timeout :
  cover property (@(posedge clk) disable iff (rst) abort_now && !limit_default);
  c_watchdog_limit_changed_while_waiting :
  cover property (@(posedge clk) disable iff (rst) ungranted && write_legal);
  c_watchdog_limit_write_ignored :
  cover property (@(posedge clk) disable iff (rst) limit_wr && !write_legal);

endmodule

bind kg_watchdog kg_watchdog_sva #(
    .TIMEOUT(TIMEOUT)
) u_kg_watchdog_sva (
    .clk(clk),
    .rst(rst),
    .port_req(port_req),
    .port_grant(port_grant),
    .limit_wr(limit_wr),
    .limit_wdata(limit_wdata),
    .abort_now(abort_now),
    .wait_count(wait_count),
    .limit(limit)
);
