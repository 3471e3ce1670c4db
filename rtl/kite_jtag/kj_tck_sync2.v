// Two-flop synchronizer for one level from the clk domain into the tck domain,
// on rising tck edges, reset with the TAP.
module kj_tck_sync2 (
    input  wire tck,
    input  wire tap_rst,
    input  wire async_in,
    output wire sync_out
);
  `include "kj_defs.vh"

  // async_reg is a marker attribute for synthesis and CDC tools that read it;
  // no tool in this flow has been checked to act on it.
  (* async_reg = "true" *)reg meta_reg;
  (* async_reg = "true" *)reg sync_reg;

  always @(posedge tck or posedge tap_rst) begin
    if (tap_rst) begin
      meta_reg <= 1'b0;
      sync_reg <= 1'b0;
    end else begin
      meta_reg <= async_in;
      sync_reg <= meta_reg;
    end
  end

  assign sync_out = sync_reg;
endmodule
