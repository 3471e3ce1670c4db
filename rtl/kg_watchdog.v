// Pause watchdog: counts consecutive un-granted memory-port cycles and asks for
// the abort once the registered count has reached TIMEOUT.
module kg_watchdog #(
    parameter integer TIMEOUT = 256
) (
    input wire clk,
    input wire rst,
    input wire port_req,
    input wire port_grant,
    output wire abort_now,
    output wire [8:0] wait_count
);
  `include "kg_defs.vh"

  localparam integer COUNT_W = $clog2(TIMEOUT + 1);
  localparam [COUNT_W-1:0] COUNT_LIMIT = TIMEOUT[COUNT_W-1:0];

  // The legal TIMEOUT range keeps the count within the record's wait field, so
  // the field is the count itself and never needs to saturate.
  generate
    if (COUNT_W > KG_REC_WAIT_W) begin : g_bad_timeout
      kg_watchdog_TIMEOUT_above_wait_field u_bad_param ();
    end
  endgenerate

  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] count_next;
  wire port_waiting;

  assign port_waiting = port_req & ~port_grant;
  // From the register alone, so abort_now (and m_mem_req through it) never
  // depends on this cycle's grant.
  assign abort_now = (count_reg >= COUNT_LIMIT);

  // The count holds at the limit rather than wrap, since COUNT_W bits hold
  // TIMEOUT exactly; in the design the abort drops the request and clears it.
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
    end else begin
      count_reg <= count_next;
    end
  end

  generate
    if (COUNT_W == KG_REC_WAIT_W) begin : g_wait_full
      assign wait_count = count_reg;
    end else begin : g_wait_extended
      assign wait_count = {{(KG_REC_WAIT_W - COUNT_W) {1'b0}}, count_reg};
    end
  endgenerate
endmodule
