// Formal harness for kg_watchdog with the run-time limit: the limit takes legal writes only,
// and the abort comes in the first cycle whose count reaches the limit of that cycle, exactly
// at the programmed value when it is held through the wait. Writes, request and grant are
// free; as the arbiter does, the port request is low in the abort cycle.
module kg_watchdog_limit_props #(
    parameter integer TIMEOUT = 256
) (
    input wire clk,
    input wire rst,
    input wire port_req,
    input wire port_grant,
    input wire limit_wr,
    input wire [31:0] limit_wdata
);
  `include "kg_defs.vh"

  localparam integer COUNT_W = $clog2(TIMEOUT + 1);
  localparam [COUNT_W-1:0] COUNT_TOP = TIMEOUT[COUNT_W-1:0];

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
      .limit_wr(limit_wr),
      .limit_wdata(limit_wdata),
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
    // The arbiter drops the port request in the abort cycle.
    if (checks_on_reg & abort_now) env_no_req_in_abort : assume (~port_req);
  end

  // The limit from the writes (2 .. TIMEOUT, all 32 bits compared), the count of consecutive
  // un-granted cycles, and whether a legal write changed the limit during the current wait.
  wire legal_write;
  reg [8:0] limit_reg;
  reg [COUNT_W-1:0] ungranted_reg;
  reg changed_in_wait_reg;
  assign legal_write = limit_wr & (limit_wdata >= 32'd2) & (limit_wdata <= TIMEOUT);
  always @(posedge clk) begin
    if (rst) begin
      limit_reg <= TIMEOUT[8:0];
      ungranted_reg <= {COUNT_W{1'b0}};
      changed_in_wait_reg <= 1'b0;
    end else begin
      if (legal_write) limit_reg <= limit_wdata[8:0];
      if (!(port_req && !port_grant)) ungranted_reg <= {COUNT_W{1'b0}};
      else if (ungranted_reg != COUNT_TOP) ungranted_reg <= ungranted_reg + 1'b1;
      changed_in_wait_reg <= port_req & ~port_grant &
          (changed_in_wait_reg | (legal_write & (limit_wdata[8:0] != limit_reg)));
    end
  end

  always @* begin
    if (checks_on_reg) begin
      limit_value : assert (limit == limit_reg);
      limit_count : assert (wait_count == {{(9 - COUNT_W) {1'b0}}, ungranted_reg});
      // The abort decision compares the count reached so far with the limit in force.
      limit_abort_at_limit :
      assert (abort_now == ({{(9 - COUNT_W) {1'b0}}, ungranted_reg} >= limit_reg));
      // A limit held through the wait: the abort exactly at the programmed count.
      if (!changed_in_wait_reg) begin
        limit_abort_exact :
        assert (abort_now == ({{(9 - COUNT_W) {1'b0}}, ungranted_reg} == limit_reg));
      end
      limit_in_range : assert ((limit >= 9'd2) & (limit <= TIMEOUT[8:0]));
    end
  end
endmodule
