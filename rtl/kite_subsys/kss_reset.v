// kite-subsys core reset: the system reset, the loader's core-reset request or a running
// RAM init hold the core, through one flop (one cycle of latency, both ways).

module kss_reset (
    input  wire clk,
    input  wire rst,
    input  wire core_rst_req,
    input  wire init_done,
    output wire core_rst
);

  reg  core_rst_reg;
  wire core_rst_next;

  // The request is an input only: the core reset this flop drives never clears it.
  assign core_rst_next = core_rst_req | ~init_done;

  always @(posedge clk) begin
    if (rst) begin
      core_rst_reg <= 1'b1;
    end else begin
      core_rst_reg <= core_rst_next;
    end
  end

  assign core_rst = core_rst_reg;

endmodule
