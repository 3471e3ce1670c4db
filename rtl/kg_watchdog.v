// Pause watchdog: counts consecutive un-granted memory-port cycles and asks for
// the abort once the registered count has reached the registered run-time limit
// (reset value TIMEOUT, written through the register window).
module kg_watchdog #(
    parameter integer TIMEOUT = 256
) (
    input wire clk,
    input wire rst,
    input wire port_req,
    input wire port_grant,
    input wire limit_wr,
    input wire [31:0] limit_wdata,
    output wire abort_now,
    output wire [8:0] wait_count,
    output wire [8:0] limit
);
  `include "kg_defs.vh"

  localparam integer COUNT_W = $clog2(TIMEOUT + 1);
  localparam [COUNT_W-1:0] COUNT_LIMIT = TIMEOUT[COUNT_W-1:0];
  localparam [31:0] LIMIT_MIN = KG_TIMEOUT_LIMIT_MIN;
  localparam [31:0] LIMIT_MAX = TIMEOUT;

  // The legal TIMEOUT range keeps the count within the record's wait field, so
  // the field is the count itself and never needs to saturate.
  generate
    if (COUNT_W > KG_REC_WAIT_W) begin : g_bad_timeout
      kg_watchdog_TIMEOUT_above_wait_field u_bad_param ();
    end
  endgenerate

  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] count_next;
  // The run-time limit: never above TIMEOUT, so it always fits the count.
  reg [COUNT_W-1:0] limit_reg;
  wire [COUNT_W-1:0] limit_next;
  wire limit_legal;
  wire port_waiting;

  assign port_waiting = port_req & ~port_grant;
  // From the registers alone, so abort_now (and m_mem_req through it) never
  // depends on this cycle's grant or on a register write of this cycle.
  assign abort_now = (count_reg >= limit_reg);

  // A write outside 2 .. TIMEOUT is ignored, so the limit is always one the
  // counter can reach and at least the two cycles the abort rules assume.
  assign limit_legal = (limit_wdata >= LIMIT_MIN) & (limit_wdata <= LIMIT_MAX);
  assign limit_next = (limit_wr & limit_legal) ? limit_wdata[COUNT_W-1:0] : limit_reg;

  // The count holds at the limit rather than wrap; in the design the abort
  // drops the request and clears it.
  always @* begin
    if (!port_waiting) begin
      count_next = {COUNT_W{1'b0}};
    end else if (abort_now) begin
      count_next = count_reg;
    end else begin
      count_next = count_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      count_reg <= {COUNT_W{1'b0}};
      limit_reg <= COUNT_LIMIT;
    end else begin
      count_reg <= count_next;
      limit_reg <= limit_next;
    end
  end

  generate
    if (COUNT_W == KG_REC_WAIT_W) begin : g_wait_full
      assign wait_count = count_reg;
      assign limit = limit_reg;
    end else begin : g_wait_extended
      assign wait_count = {{(KG_REC_WAIT_W - COUNT_W) {1'b0}}, count_reg};
      assign limit = {{(KG_REC_WAIT_W - COUNT_W) {1'b0}}, limit_reg};
    end
  endgenerate
endmodule
