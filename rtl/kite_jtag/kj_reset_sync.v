// TAP reset synchronizer: TRST* asserts tap_rst at once, without tck, as
// IEEE 1149.1 asks of a TAP reset; its release is retimed to rising tck edges.
module kj_reset_sync (
    input  wire tck,
    input  wire trst_n,
    output wire tap_rst
);
  `include "kj_defs.vh"

  // async_reg is a marker attribute for synthesis and CDC tools that read it;
  // no tool in this flow has been checked to act on it.
  (* async_reg = "true" *)reg release_meta_reg;
  // The bound checkers sample tap_rst at tck edges to qualify their
  // properties; in the design it is only ever an asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  (* async_reg = "true" *)reg release_sync_reg;
  /* verilator lint_on SYNCASYNCNET */

  // The project's one asynchronous reset: both flops set while trst_n is low.
  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      release_meta_reg <= 1'b1;
      release_sync_reg <= 1'b1;
    end else begin
      release_meta_reg <= 1'b0;
      release_sync_reg <= release_meta_reg;
    end
  end

  assign tap_rst = release_sync_reg;
endmodule
