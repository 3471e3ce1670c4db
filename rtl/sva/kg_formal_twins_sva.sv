// Bound checker for kite_guard: concurrent twins of formal properties that the other checkers
// state only in a weaker form, from the specification's Memory port section.
module kg_formal_twins_sva #(
    parameter integer ADDR_W = 30
) (
    input wire clk,
    input wire rst,
    input wire [ADDR_W-1:0] s_core_addr_next,
    input wire [31:0] s_core_wdata,
    input wire m_mem_req,
    input wire [ADDR_W-1:0] m_mem_addr,
    input wire [3:0] m_mem_we,
    input wire [31:0] m_mem_wdata,
    input wire m_mem_grant,
    input wire creq_hold_break,
    input wire abort_now
);
  `include "kg_defs.vh"

  // Simulation-only checker state: valid from the first reset edge, so this one flag needs a
  // known power-up value; the design's own state never relies on one.
  /* verilator lint_off PROCASSINIT */
  logic seen_reset_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk) if (rst) seen_reset_reg <= 1'b1;

  // A core that breaks its hold rule on the port it owns has its changed request forwarded
  // with enables zero, so the exception to request stability never carries a write. Write
  // data is outside the core's hold rule, so a changed core write data is passed through.
  a_twin_port_stable_hold_break_read :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (m_mem_req && !m_mem_grant) |=> abort_now
      || (creq_hold_break && (m_mem_addr == s_core_addr_next) && (m_mem_we == 4'b0000))
      || (m_mem_req && $stable(
      m_mem_addr
  ) && $stable(
      m_mem_we
  ) && ($stable(
      m_mem_wdata
  ) || !$stable(
      s_core_wdata
  ))))
  else $error("twin: memory-port request changed while un-granted, or a hold break wrote");

endmodule

bind kite_guard kg_formal_twins_sva #(
    .ADDR_W(ADDR_W)
) u_kg_formal_twins_sva (
    .clk(clk),
    .rst(rst),
    .s_core_addr_next(s_core_addr_next),
    .s_core_wdata(s_core_wdata),
    .m_mem_req(m_mem_req),
    .m_mem_addr(m_mem_addr),
    .m_mem_we(m_mem_we),
    .m_mem_wdata(m_mem_wdata),
    .m_mem_grant(m_mem_grant),
    .creq_hold_break(u_req_check.creq_hold_break),
    .abort_now(u_watchdog.abort_now)
);
