// Two-flop synchronizer without a reset, for one level into the clk domain
// whose source is reset in its own domain and which rst must not change.
module kj_sync2_noreset (
    input  wire clk,
    input  wire async_in,
    output wire sync_out
);
  `include "kj_defs.vh"

  // No reset by design: the level's reset is the source's (the TAP reset),
  // which these flops show two clk edges later; a clk-side reset must not
  // drop it. async_reg is a marker attribute for synthesis and CDC tools that
  // read it; no tool in this flow has been checked to act on it.
  (* async_reg = "true" *)reg meta_reg;
  (* async_reg = "true" *)reg sync_reg;

  always @(posedge clk) begin
    meta_reg <= async_in;
    sync_reg <= meta_reg;
  end

  assign sync_out = sync_reg;
endmodule
