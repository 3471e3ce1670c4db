// kite-lockstep delay line: DEPTH register stages of WIDTH bits, no enable,
// every stage loaded with RESET_VALUE by the synchronous reset; a wire at DEPTH 0.
module kl_delay_line #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 0,
    parameter [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}}
) (
    input  wire             clk,
    input  wire             rst,
    input  wire [WIDTH-1:0] din,
    output wire [WIDTH-1:0] dout
);

  `include "kl_defs.vh"

  generate
    if (DEPTH == 0) begin : g_wire
      // No stage: the clock and reset have nothing to drive.
      wire unused_clk_rst = &{1'b0, clk, rst};
      assign dout = din;
    end else begin : g_stages
      // Stage 0 takes din; stage k takes stage k-1; dout is the last stage.
      reg [DEPTH*WIDTH-1:0] stages_reg;
      reg [DEPTH*WIDTH-1:0] stages_next;
      integer stage;

      always @* begin
        stages_next[0+:WIDTH] = din;
        for (stage = 1; stage < DEPTH; stage = stage + 1) begin
          stages_next[stage*WIDTH+:WIDTH] = stages_reg[(stage-1)*WIDTH+:WIDTH];
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          stages_reg <= {DEPTH{RESET_VALUE}};
        end else begin
          stages_reg <= stages_next;
        end
      end

      assign dout = stages_reg[(DEPTH-1)*WIDTH+:WIDTH];
    end
  endgenerate

endmodule
