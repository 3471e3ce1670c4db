// Formal harness for kg_trace: the entry count never exceeds TRACE_DEPTH and a frozen
// trace takes no record until it is re-armed: from its second frozen cycle on the array takes
// no write (the first may copy the landing entry of the record kept at the freezing edge),
// and its count and read-out stay as they are. Records, fault events, mask, filter,
// post-trigger count and controls are free.
module kg_trace_props #(
    parameter integer TRACE_DEPTH  = 32,
    // The read-out check takes the whole entry array into the proof: on at the smallest depth.
    parameter integer READOUT_HELD = 0
) (
    input wire clk,
    input wire rst,
    input wire rec_valid,
    input wire [95:0] rec_data,
    input wire [38:0] fev_w,
    input wire [38:0] fev_b,
    input wire [7:0] fault_mask,
    input wire rearm,
    input wire freeze,
    input wire [2:0] filter,
    input wire [$clog2(TRACE_DEPTH)-1:0] post_count,
    input wire [$clog2(TRACE_DEPTH)-1:0] rd_index,
    input wire [1:0] rd_word
);
  `include "kg_defs.vh"

  localparam integer TCW = $clog2(TRACE_DEPTH + 1);
  localparam [TCW-1:0] COUNT_FULL = TRACE_DEPTH[TCW-1:0];

  wire frozen;
  wire triggered;
  wire [TCW-1:0] count;
  wire [31:0] rd_data;

  kg_trace #(
      .TRACE_DEPTH(TRACE_DEPTH)
  ) u_dut (
      .clk(clk),
      .rst(rst),
      .rec_valid(rec_valid),
      .rec_data(rec_data),
      .fev_w(fev_w),
      .fev_b(fev_b),
      .fault_mask(fault_mask),
      .rearm(rearm),
      .freeze(freeze),
      .filter(filter),
      .post_count(post_count),
      .rd_index(rd_index),
      .rd_word(rd_word),
      .frozen(frozen),
      .triggered(triggered),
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
  reg [$clog2(TRACE_DEPTH)-1:0] rd_index_prev_reg;
  reg [1:0] rd_word_prev_reg;
  reg [31:0] rd_data_prev_reg;
  always @(posedge clk) begin
    held_frozen_reg <= frozen & ~rearm & ~rst;
    count_prev_reg <= count;
    rd_index_prev_reg <= rd_index;
    rd_word_prev_reg <= rd_word;
    rd_data_prev_reg <= rd_data;
  end

  always @* begin
    if (checks_on_reg) begin
      trace_count_bound : assert (count <= COUNT_FULL);
    end
    if (checks_on_reg & held_frozen_reg) begin
      trace_frozen_held : assert (frozen & (count == count_prev_reg));
      // The write strobe of the entry array, the one port through which an entry changes: a
      // trace frozen in the previous cycle too has no kept record left to copy.
      trace_no_write_frozen : assert (~u_dut.u_store.wr_en);
      // What the register window reads of a frozen trace does not change.
      if ((READOUT_HELD != 0) & (rd_index == rd_index_prev_reg) & (rd_word == rd_word_prev_reg)) begin
        trace_readout_held : assert (rd_data == rd_data_prev_reg);
      end
    end
  end
endmodule
