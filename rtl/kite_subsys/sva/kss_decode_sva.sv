// Bound checker for kss_decode, from the specification's "Address decode": one target per
// request by its window, the grant only from that target, the data-phase select of the
// granted window, and no target left with a request after a withdrawal.
module kss_decode_sva #(
    parameter integer ADDR_W = 30,
    parameter integer RAM_BYTES_LOG2 = 13
) (
    input wire clk,
    input wire rst,
    input wire s_mem_req,
    input wire [ADDR_W-1:0] s_mem_addr,
    input wire [3:0] s_mem_we,
    input wire [31:0] s_mem_wdata,
    input wire s_mem_grant,
    input wire [31:0] s_mem_rdata,
    input wire m_scr_req,
    input wire [RAM_BYTES_LOG2-3:0] m_scr_addr,
    input wire [3:0] m_scr_we,
    input wire m_scr_grant,
    input wire [31:0] m_scr_rdata,
    input wire m_br_req,
    input wire m_br_grant,
    input wire [31:0] m_br_rdata,
    input wire m_sys_req,
    input wire [3:0] m_sys_we,
    input wire m_sys_grant,
    input wire [31:0] m_sys_rdata,
    input wire [2:0] dsel_reg
);
  localparam integer AW = RAM_BYTES_LOG2 - 2;

  // Simulation-only checker state: valid from the first reset edge, so this one flag needs
  // a known power-up value; the design's own state never relies on one.
  /* verilator lint_off PROCASSINIT */
  logic seen_reset_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk) if (rst) seen_reset_reg <= 1'b1;

  // The windows of the address map, written again from the specification's table.
  logic exp_ram;
  logic exp_bridge;
  logic exp_sys;
  assign exp_ram = (s_mem_addr[29:27] == 3'b000);
  assign exp_bridge = (s_mem_addr[29:14] == 16'h2001) || (s_mem_addr == 30'h0800_0004) ||
      (s_mem_addr == 30'h0800_0008);
  assign exp_sys = !exp_ram && !exp_bridge;

  // Target granted in each cycle, and the data-phase select it implies for the next.
  logic [2:0] granted;
  logic [2:0] exp_dsel_reg;
  assign granted = {m_sys_req && m_sys_grant, m_br_req && m_br_grant, m_scr_req && m_scr_grant};
  always_ff @(posedge clk) exp_dsel_reg <= rst ? 3'b000 : granted;

  a_one_target :
  assert property (@(posedge clk) disable iff (!seen_reset_reg) s_mem_req |-> $onehot(
      {m_scr_req, m_br_req, m_sys_req}
  ))
  else $error("decode: request to %b targets", {m_scr_req, m_br_req, m_sys_req});

  a_no_target_without_request :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      !s_mem_req |-> !m_scr_req && !m_br_req && !m_sys_req)
  else $error("decode: a target request with the port idle or withdrawn");

  a_target_by_window :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      s_mem_req |-> (m_scr_req == exp_ram) && (m_br_req == exp_bridge) && (m_sys_req == exp_sys))
  else $error("decode: address %h sent to the wrong target", s_mem_addr);

  // The enables fan out unqualified: the decode adds nothing in series on them.
  a_enables_unqualified :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      (m_scr_we == s_mem_we) && (m_sys_we == s_mem_we) && (m_scr_addr == s_mem_addr[AW-1:0]))
  else $error("decode: enables or RAM address altered");

  a_grant_from_selected :
  assert property (@(posedge clk) disable iff (!seen_reset_reg) s_mem_grant == (|granted))
  else $error("decode: grant %b from targets %b", s_mem_grant, granted);

  a_dsel_matches_grant :
  assert property (@(posedge clk) disable iff (!seen_reset_reg) dsel_reg == exp_dsel_reg)
  else $error("decode: data-phase select %b, granted %b", dsel_reg, exp_dsel_reg);

  a_rdata_of_dsel :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      s_mem_rdata == (dsel_reg[0] ? m_scr_rdata : dsel_reg[1] ? m_br_rdata :
                      dsel_reg[2] ? m_sys_rdata : 32'd0))
  else $error("decode: read data not the data-phase target's");

  a_no_data_phase_after_withdrawal :
  assert property (@(posedge clk) disable iff (!seen_reset_reg) !s_mem_req |=> dsel_reg == 3'b000)
  else $error("decode: data phase after a withdrawn or idle cycle");

  // Write data is not checked here: it fans out as it is and the targets' checkers see it.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_wdata;
  assign unused_wdata = ^s_mem_wdata;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

bind kss_decode kss_decode_sva #(
    .ADDR_W(ADDR_W),
    .RAM_BYTES_LOG2(RAM_BYTES_LOG2)
) u_kss_decode_sva (
    .clk(clk),
    .rst(rst),
    .s_mem_req(s_mem_req),
    .s_mem_addr(s_mem_addr),
    .s_mem_we(s_mem_we),
    .s_mem_wdata(s_mem_wdata),
    .s_mem_grant(s_mem_grant),
    .s_mem_rdata(s_mem_rdata),
    .m_scr_req(m_scr_req),
    .m_scr_addr(m_scr_addr),
    .m_scr_we(m_scr_we),
    .m_scr_grant(m_scr_grant),
    .m_scr_rdata(m_scr_rdata),
    .m_br_req(m_br_req),
    .m_br_grant(m_br_grant),
    .m_br_rdata(m_br_rdata),
    .m_sys_req(m_sys_req),
    .m_sys_we(m_sys_we),
    .m_sys_grant(m_sys_grant),
    .m_sys_rdata(m_sys_rdata),
    .dsel_reg(dsel_reg)
);
