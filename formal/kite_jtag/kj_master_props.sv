// Formal harness for kj_clk_master: busy from its own flop equals "state not IDLE" at
// every clk edge after the first rst edge; every input is free.
module kj_master_props #(
    parameter integer ADDR_W = 30
) (
    input wire clk,
    input wire rst,
    input wire req_sync,
    input wire [ADDR_W-1:0] req_addr,
    input wire [3:0] req_we,
    input wire [31:0] req_wdata,
    input wire m_dbg_grant,
    input wire m_dbg_rvalid,
    input wire [31:0] m_dbg_rdata,
    input wire [1:0] m_dbg_rresp
);
  `include "kj_defs.vh"

  wire m_dbg_req;
  wire [ADDR_W-1:0] m_dbg_addr;
  wire [3:0] m_dbg_we;
  wire [31:0] m_dbg_wdata;
  wire ack;
  wire lost;
  wire [31:0] resp_rdata;
  wire [1:0] resp_code;
  wire busy;

  kj_clk_master #(
      .ADDR_W(ADDR_W)
  ) u_dut (
      .clk(clk),
      .rst(rst),
      .req_sync(req_sync),
      .req_addr(req_addr),
      .req_we(req_we),
      .req_wdata(req_wdata),
      .m_dbg_req(m_dbg_req),
      .m_dbg_addr(m_dbg_addr),
      .m_dbg_we(m_dbg_we),
      .m_dbg_wdata(m_dbg_wdata),
      .m_dbg_grant(m_dbg_grant),
      .m_dbg_rvalid(m_dbg_rvalid),
      .m_dbg_rdata(m_dbg_rdata),
      .m_dbg_rresp(m_dbg_rresp),
      .ack(ack),
      .lost(lost),
      .resp_rdata(resp_rdata),
      .resp_code(resp_code),
      .busy(busy)
  );

  // The master's state register, the one internal net the property names.
  wire [2:0] master_state = u_dut.state_reg;

  // Harness-only state with a power-up value: checks start at the first rst edge.
  reg checks_on_reg = 1'b0;
  reg busy_q = 1'b0;
  always @(posedge clk) begin
    if (rst) checks_on_reg <= 1'b1;
    busy_q <= busy;
  end

  always @* begin
    f_busy_registered : assert (!checks_on_reg || busy == (master_state != KJ_MST_IDLE));
  end
  always @* begin
    c_busy_rise : cover (checks_on_reg && busy && !busy_q && m_dbg_req);
    c_busy_fall : cover (checks_on_reg && !busy && busy_q);
  end
endmodule
