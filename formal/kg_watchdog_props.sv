// Formal harness for kg_watchdog: the abort comes exactly after TIMEOUT consecutive
// un-granted cycles at the reset limit. Request and grant are free, so the unit is proved for
// any port behaviour, including a request still up in the abort cycle (the count then holds);
// no limit write is made (kg_watchdog_limit_props proves the programmed limit).
module kg_watchdog_props #(
    parameter integer TIMEOUT = 256
) (
    input wire clk,
    input wire rst,
    input wire port_req,
    input wire port_grant
);
  `include "kg_defs.vh"

  localparam integer COUNT_W = $clog2(TIMEOUT + 1);
  localparam [COUNT_W-1:0] COUNT_LIMIT = TIMEOUT[COUNT_W-1:0];

  wire abort_now;
  wire [8:0] wait_count;
  wire [8:0] limit;

  kg_watchdog #(
      .TIMEOUT(TIMEOUT)
  ) u_dut (
      .clk(clk),
      .rst(rst),
      .port_req(port_req),
      .port_grant(port_grant),
      .limit_wr(1'b0),
      .limit_wdata(32'd0),
      .abort_now(abort_now),
      .wait_count(wait_count),
      .limit(limit)
  );

  // Harness-only state with a power-up value: the solver starts from any design state
  // and the first cycle is a reset cycle; checks start at the first reset edge.
  reg first_cycle_reg = 1'b1;
  reg checks_on_reg = 1'b0;
  always @(posedge clk) begin
    first_cycle_reg <= 1'b0;
    if (rst) checks_on_reg <= 1'b1;
  end
  always @* begin
    if (first_cycle_reg) assume (rst);
  end

  // Consecutive un-granted cycles up to this one, saturating at TIMEOUT.
  reg [COUNT_W-1:0] ungranted_reg;
  always @(posedge clk) begin
    if (rst || !(port_req && !port_grant)) ungranted_reg <= {COUNT_W{1'b0}};
    else if (ungranted_reg != COUNT_LIMIT) ungranted_reg <= ungranted_reg + 1'b1;
  end

  always @* begin
    if (checks_on_reg) begin
      watchdog_abort_exact : assert (abort_now == (ungranted_reg == COUNT_LIMIT));
      watchdog_count : assert (wait_count == {{(9 - COUNT_W) {1'b0}}, ungranted_reg});
      watchdog_reset_limit : assert (limit == TIMEOUT[8:0]);
    end
  end
endmodule
