// Event counters of the register window: five 32-bit counters, each saturating,
// cleared by a register write; a clear and an event in one cycle leave one count.
module kg_counters (
    input wire clk,
    input wire rst,
    input wire [4:0] event_inc,
    input wire [4:0] event_clear,
    output wire [159:0] event_count
);
  `include "kg_defs.vh"

  localparam [KG_CNT_W-1:0] COUNT_MAX = {KG_CNT_W{1'b1}};
  localparam [KG_CNT_W-1:0] COUNT_STEP = 1;

  genvar counter;
  generate
    for (counter = 0; counter < KG_CNT_COUNT; counter = counter + 1) begin : g_counter
      reg  [KG_CNT_W-1:0] count_reg;
      wire [KG_CNT_W-1:0] count_base;
      wire [KG_CNT_W-1:0] count_step;
      wire [KG_CNT_W-1:0] count_next;
      // The write acts first, then the cycle's event, as for the fault count. The event enters
      // the adder as its low operand bit rather than as a select of all 32 bits, so a late
      // event (a record's code) drives one input, not a wide mux.
      assign count_base = event_clear[counter] ? {KG_CNT_W{1'b0}} : count_reg;
      assign count_step = (event_inc[counter] && count_base != COUNT_MAX) ? COUNT_STEP : {KG_CNT_W{1'b0}};
      assign count_next = count_base + count_step;
      always @(posedge clk) begin
        if (rst) begin
          count_reg <= {KG_CNT_W{1'b0}};
        end else begin
          count_reg <= count_next;
        end
      end
      assign event_count[counter*KG_CNT_W+:KG_CNT_W] = count_reg;
    end
  endgenerate
endmodule
