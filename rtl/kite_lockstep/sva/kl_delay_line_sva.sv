// Bound checker for kl_delay_line, from the specification's Delay lines section:
// a wire at DEPTH 0; otherwise the reset value while the line fills, then din of DEPTH cycles earlier.
module kl_delay_line_sva #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 0,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input wire clk,
    input wire rst,
    input wire [WIDTH-1:0] din,
    input wire [WIDTH-1:0] dout
);
  `include "kl_defs.vh"

  generate
    if (DEPTH == 0) begin : g_wire
      // A wire has no reset to check against.
      wire unused_rst = rst;
      a_delay_wire :
      assert property (@(posedge clk) dout == din)
      else $error("delay line: dout %h differs from din %h at DEPTH 0", dout, din);
    end else begin : g_stages
      // Simulation-only checker state, valid from the first reset edge (see kite_lockstep_sva).
      /* verilator lint_off PROCASSINIT */
      logic seen_reset_reg = 1'b0;
      /* verilator lint_on PROCASSINIT */
      always_ff @(posedge clk) if (rst) seen_reset_reg <= 1'b1;

      // Cycles since the last reset edge, saturating at DEPTH.
      logic [2:0] since_reset_reg;
      always_ff @(posedge clk) begin
        if (rst) since_reset_reg <= 3'd0;
        else if (since_reset_reg < 3'(DEPTH)) since_reset_reg <= since_reset_reg + 3'd1;
      end

      a_delay_reset_value :
      assert property (@(posedge clk) disable iff (!seen_reset_reg)
          (since_reset_reg < 3'(DEPTH)) |-> (dout == RESET_VALUE))
      else $error("delay line: dout %h is not the reset value while the line fills", dout);

      a_delay_shift :
      assert property (@(posedge clk) disable iff (!seen_reset_reg)
          (since_reset_reg == 3'(DEPTH)) |-> (dout == $past(
          din, DEPTH
      )))
      else $error("delay line: dout %h is not din of %0d cycles earlier", dout, DEPTH);
    end
  endgenerate

endmodule

bind kl_delay_line kl_delay_line_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .RESET_VALUE(RESET_VALUE)
) u_kl_delay_line_sva (
    .clk (clk),
    .rst (rst),
    .din (din),
    .dout(dout)
);
