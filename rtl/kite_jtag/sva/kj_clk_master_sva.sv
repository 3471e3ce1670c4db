// Bound checker for kj_clk_master: the bring-up master-port handshake (held
// until grant, one outstanding, one response per request) from the ports.
module kj_clk_master_sva #(
    parameter integer ADDR_W = 30
) (
    input wire clk,
    input wire rst,
    input wire req_sync,
    input wire m_dbg_req,
    input wire [ADDR_W-1:0] m_dbg_addr,
    input wire [3:0] m_dbg_we,
    input wire [31:0] m_dbg_wdata,
    input wire m_dbg_grant,
    input wire m_dbg_rvalid,
    input wire [1:0] m_dbg_rresp,
    input wire ack,
    input wire lost,
    input wire load_response,
    input wire [2:0] state_reg,
    input wire busy
);
  `include "kj_defs.vh"

  // Simulation-only checker state: valid from the first reset edge, so this
  // one flag needs a known power-up value; the unit never relies on one.
  /* verilator lint_off PROCASSINIT */
  logic seen_reset_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk) if (rst) seen_reset_reg <= 1'b1;

  // A granted request waits for the first strobe after its grant edge.
  logic outstanding_reg;
  always_ff @(posedge clk) begin
    if (rst) outstanding_reg <= 1'b0;
    else if (m_dbg_req && m_dbg_grant) outstanding_reg <= 1'b1;
    else if (m_dbg_rvalid) outstanding_reg <= 1'b0;
  end

  a_mst_req_held :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
    m_dbg_req && !m_dbg_grant |=> m_dbg_req && $stable(
      m_dbg_addr
  ) && $stable(
      m_dbg_we
  ) && $stable(
      m_dbg_wdata
  ))
  else $error("kj_clk_master: request changed or dropped before its grant");

  a_mst_req_low_after_grant :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
    m_dbg_req && m_dbg_grant |=> !m_dbg_req)
  else $error("kj_clk_master: request still high after its grant");

  a_mst_one_outstanding :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
    outstanding_reg |-> !m_dbg_req)
  else $error("kj_clk_master: second request before the response");

  // The response registers load once per granted request, from its strobe.
  a_mst_one_response :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
    load_response |-> outstanding_reg && m_dbg_rvalid && state_reg == KJ_MST_WAIT_RESP)
  else $error("kj_clk_master: response loaded without a granted request");

  // The lost line rises only for a request still announced after a reset,
  // and the response registers never load after a reset until a new request.
  a_mst_lost_only_resync :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg) $rose(
      lost
  ) |-> $past(
      state_reg
  ) == KJ_MST_RESYNC && $past(
      req_sync
  ))
  else $error("kj_clk_master: lost rose outside RESYNC");

  a_mst_lost_falls :
  assert property (@(posedge clk) disable iff (!seen_reset_reg) $fell(
      lost
  ) |-> !$past(
      req_sync
  ) || $past(
      rst
  ))
  else $error("kj_clk_master: lost fell while the request was still announced");

  a_mst_quiet_after_reset :
  assert property (@(posedge clk) disable iff (!seen_reset_reg) $past(
      rst
  ) |-> !m_dbg_req && !ack && state_reg == KJ_MST_FLUSH)
  else $error("kj_clk_master: request or ack after a reset edge");

  a_mst_legal_state :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
    state_reg <= KJ_MST_LOST && busy == (state_reg != KJ_MST_IDLE))
  else $error("kj_clk_master: state %0d", state_reg);

  // Test plan cover points.
  c_mst_grant_wait :
  cover property (@(posedge clk) disable iff (rst || !seen_reset_reg) m_dbg_req && !m_dbg_grant);

  c_mst_ack :
  cover property (@(posedge clk) disable iff (rst || !seen_reset_reg) $rose(ack));

  c_mst_non_okay :
  cover property (@(posedge clk) disable iff (rst || !seen_reset_reg)
    load_response && m_dbg_rresp != KJ_RESP_OKAY);

  c_mst_lost :
  cover property (@(posedge clk) disable iff (rst || !seen_reset_reg) $rose(lost));

  c_mst_abandoned :
  cover property (@(posedge clk) disable iff (rst || !seen_reset_reg) !$past(
      rst
  ) && $past(
      state_reg
  ) == KJ_MST_WAIT_RESP && state_reg == KJ_MST_IDLE);

  c_mst_rst_issue :
  cover property (@(posedge clk) disable iff (!seen_reset_reg) rst && state_reg == KJ_MST_ISSUE);

  c_mst_rst_wait_resp :
  cover property (@(posedge clk) disable iff (!seen_reset_reg)
    rst && state_reg == KJ_MST_WAIT_RESP);

  c_mst_rst_ack :
  cover property (@(posedge clk) disable iff (!seen_reset_reg) rst && state_reg == KJ_MST_ACK);

  c_mst_busy_fall :
  cover property (@(posedge clk) disable iff (rst || !seen_reset_reg) $fell(busy));
endmodule

bind kj_clk_master kj_clk_master_sva #(
    .ADDR_W(ADDR_W)
) u_kj_clk_master_sva (
    .clk(clk),
    .rst(rst),
    .req_sync(req_sync),
    .m_dbg_req(m_dbg_req),
    .m_dbg_addr(m_dbg_addr),
    .m_dbg_we(m_dbg_we),
    .m_dbg_wdata(m_dbg_wdata),
    .m_dbg_grant(m_dbg_grant),
    .m_dbg_rvalid(m_dbg_rvalid),
    .m_dbg_rresp(m_dbg_rresp),
    .ack(ack),
    .lost(lost),
    .load_response(load_response),
    .state_reg(state_reg),
    .busy(busy)
);
