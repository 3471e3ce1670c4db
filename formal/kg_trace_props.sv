// Formal harness for kg_trace: the entry count never exceeds TRACE_DEPTH and a frozen
// trace takes no write until it is re-armed. Records, mask and controls are free.
module kg_trace_props #(
    parameter integer TRACE_DEPTH = 32
) (
    input wire clk,
    input wire rst,
    input wire rec_valid,
    input wire [95:0] rec_data,
    input wire [7:0] fault_mask,
    input wire rearm,
    input wire freeze,
    input wire [$clog2(TRACE_DEPTH)-1:0] rd_index,
    input wire [1:0] rd_word
);
  `include "kg_defs.vh"

  localparam integer TCW = $clog2(TRACE_DEPTH + 1);
  localparam [TCW-1:0] COUNT_FULL = TRACE_DEPTH[TCW-1:0];

  wire frozen;
  wire [TCW-1:0] count;
  wire [31:0] rd_data;

  kg_trace #(
      .TRACE_DEPTH(TRACE_DEPTH)
  ) u_dut (
      .clk(clk),
      .rst(rst),
      .rec_valid(rec_valid),
      .rec_data(rec_data),
      .fault_mask(fault_mask),
      .rearm(rearm),
      .freeze(freeze),
      .rd_index(rd_index),
      .rd_word(rd_word),
      .frozen(frozen),
      .count(count),
      .rd_data(rd_data)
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

  reg held_frozen_reg;
  reg [TCW-1:0] count_prev_reg;
  always @(posedge clk) begin
    held_frozen_reg <= frozen & ~rearm & ~rst;
    count_prev_reg  <= count;
  end

  always @* begin
    if (checks_on_reg) begin
      trace_count_bound : assert (count <= COUNT_FULL);
      // The write strobe of the entry array, the one port through which an entry changes.
      trace_no_write_frozen : assert (~(frozen & ~rearm) | ~u_dut.u_store.wr_en);
    end
    if (checks_on_reg & held_frozen_reg) begin
      trace_frozen_held : assert (frozen & (count == count_prev_reg));
    end
  end
endmodule
