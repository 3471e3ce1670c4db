// Bound checker for the kite_jtag crossing: each held value unchanged while
// its handshake is pending, and each level moving only when the other side
// has answered.
module kite_jtag_sva #(
    parameter integer ADDR_W = 30
) (
    input wire tck,
    input wire clk,
    input wire rst,
    input wire tap_rst,
    input wire req_level,
    input wire [ADDR_W-1:0] req_addr,
    input wire [3:0] req_we,
    input wire [31:0] req_wdata,
    input wire ack_sync,
    input wire req_sync,
    input wire ack,
    input wire lost,
    input wire lost_sync,
    input wire [31:0] resp_rdata,
    input wire [1:0] resp_code
);
  `include "kj_defs.vh"

  // Simulation-only checker state: valid from the first reset edge of each
  // domain, so these flags need a known power-up value.
  /* verilator lint_off PROCASSINIT */
  logic seen_clk_reset_reg = 1'b0;
  logic seen_tck_reset_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk) if (rst) seen_clk_reset_reg <= 1'b1;
  always_ff @(negedge tck) if (tap_rst) seen_tck_reset_reg <= 1'b1;

  // tck side, on the holder's falling edges.
  a_xing_payload_held :
  assert property (@(negedge tck) disable iff (tap_rst || !seen_tck_reset_reg) req_level && $past(
      req_level
  ) |-> $stable(
      req_addr
  ) && $stable(
      req_we
  ) && $stable(
      req_wdata
  ))
  else $error("kite_jtag: request payload changed while req_level was high");

  a_xing_launch_idle :
  assert property (@(negedge tck) disable iff (tap_rst || !seen_tck_reset_reg) $rose(
      req_level
  ) |-> !$past(
      ack_sync
  ) && !$past(
      lost_sync
  ))
  else $error("kite_jtag: req_level rose while the last answer was still seen");

  // The answer the tck side takes has not changed since its previous falling
  // edge: no multi-bit value is sampled while it can change.
  a_xing_response_taken_stable :
  assert property (@(negedge tck)
    disable iff (tap_rst || !seen_tck_reset_reg || !seen_clk_reset_reg)
    req_level && ack_sync |-> $stable(
      resp_rdata
  ) && $stable(
      resp_code
  ))
  else $error("kite_jtag: response taken while it changed");

  // clk side.
  a_xing_response_held :
  assert property (@(posedge clk) disable iff (!seen_clk_reset_reg) ack && $past(
      ack
  ) |-> $stable(
      resp_rdata
  ) && $stable(
      resp_code
  ))
  else $error("kite_jtag: response changed while ack was high");

  a_xing_response_written_with_ack :
  assert property (@(posedge clk) disable iff (!seen_clk_reset_reg) !$stable(
      resp_rdata
  ) || !$stable(
      resp_code
  ) |-> $rose(
      ack
  ))
  else $error("kite_jtag: response registers changed at an edge that did not raise ack");

  a_xing_ack_rise :
  assert property (@(posedge clk) disable iff (!seen_clk_reset_reg) $rose(
      ack
  ) |-> $past(
      req_sync
  ) && !$past(
      rst
  ))
  else $error("kite_jtag: ack rose without a request");

  a_xing_ack_fall :
  assert property (@(posedge clk) disable iff (!seen_clk_reset_reg) $fell(
      ack
  ) |-> !$past(
      req_sync
  ) || $past(
      rst
  ))
  else $error("kite_jtag: ack fell while the request was still announced");

  a_xing_lost_rise :
  assert property (@(posedge clk) disable iff (!seen_clk_reset_reg) $rose(
      lost
  ) |-> $past(
      req_sync
  ) && !$past(
      rst
  ) && !ack)
  else $error("kite_jtag: lost rose without a request or with ack high");
endmodule

bind kite_jtag kite_jtag_sva #(
    .ADDR_W(ADDR_W)
) u_kite_jtag_sva (
    .tck(tck),
    .clk(clk),
    .rst(rst),
    .tap_rst(tap_rst),
    .req_level(req_level),
    .req_addr(req_addr),
    .req_we(req_we),
    .req_wdata(req_wdata),
    .ack_sync(ack_sync),
    .req_sync(req_sync),
    .ack(ack),
    .lost(lost),
    .lost_sync(lost_sync),
    .resp_rdata(resp_rdata),
    .resp_code(resp_code)
);
