// Two-flop synchronizer for one asynchronous level input into the clk domain.
module kg_sync2 (
    input  wire clk,
    input  wire rst,
    input  wire async_in,
    output wire sync_out
);
  `include "kg_defs.vh"

  // async_reg marks the pair as a synchronizer, so that synthesis keeps both
  // flops and CDC and timing tools see the first one as a metastable capture.
  (* async_reg = "true" *)reg meta_reg;
  (* async_reg = "true" *)reg sync_reg;

  always @(posedge clk) begin
    if (rst) begin
      meta_reg <= 1'b0;
      sync_reg <= 1'b0;
    end else begin
      meta_reg <= async_in;
      sync_reg <= meta_reg;
    end
  end

  assign sync_out = sync_reg;
endmodule
