// Trace entry storage: a flop array with one write port and a combinational
// read port. Kept in its own module so the array can be swapped as a unit.
module kg_trace_store #(
    parameter integer DEPTH = 32,
    parameter integer WIDTH = 96
) (
    input wire clk,
    input wire wr_en,
    input wire [$clog2(DEPTH)-1:0] wr_addr,
    input wire [WIDTH-1:0] wr_data,
    input wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [WIDTH-1:0] rd_data
);
  `include "kg_defs.vh"

  // No reset: the trace logic never reads an entry before writing it, so the
  // array costs plain flops without a reset mux.
  reg [WIDTH-1:0] entry_reg[0:DEPTH-1];

  always @(posedge clk) begin
    if (wr_en) begin
      entry_reg[wr_addr] <= wr_data;
    end
  end

  assign rd_data = entry_reg[rd_addr];
endmodule
