// Formal harness for kg_dbg_port: one response per accepted request, and s_dbg_grant only
// with nothing outstanding (or in the cycle of the last response). Every input is free,
// the arbiter's completion and data-phase signals and the write-protect windows included.
module kg_dbg_port_props #(
    parameter integer ADDR_W = 30,
    parameter integer RAM_BYTES_LOG2 = 13,
    parameter integer PROTECT_TOP = 64
) (
    input wire clk,
    input wire rst,
    input wire s_dbg_req,
    input wire [ADDR_W-1:0] s_dbg_addr,
    input wire [3:0] s_dbg_we,
    input wire [31:0] s_dbg_wdata,
    input wire protect_armed,
    input wire [1:0] win_enable,
    input wire [2*(RAM_BYTES_LOG2-1)-1:0] win_base,
    input wire [2*(RAM_BYTES_LOG2-1)-1:0] win_limit,
    input wire dbg_done,
    input wire dbg_rdata_valid,
    input wire [31:0] dbg_rdata,
    input wire dbg_rdata_timeout,
    input wire [31:0] reg_rdata,
    input wire reg_decode_err
);
  `include "kg_defs.vh"

  wire s_dbg_grant;
  wire s_dbg_rvalid;
  wire [31:0] s_dbg_rdata;
  wire [1:0] s_dbg_rresp;
  wire dreq_valid;
  wire [ADDR_W-1:0] dreq_addr;
  wire [3:0] dreq_we;
  wire [31:0] dreq_wdata;
  wire reg_valid;
  wire reg_write;
  wire [7:0] reg_offset;
  wire [31:0] reg_wdata;
  wire [38:0] fev_b;

  kg_dbg_port #(
      .ADDR_W(ADDR_W),
      .RAM_BYTES_LOG2(RAM_BYTES_LOG2),
      .PROTECT_TOP(PROTECT_TOP)
  ) u_dut (
      .clk(clk),
      .rst(rst),
      .s_dbg_req(s_dbg_req),
      .s_dbg_addr(s_dbg_addr),
      .s_dbg_we(s_dbg_we),
      .s_dbg_wdata(s_dbg_wdata),
      .s_dbg_grant(s_dbg_grant),
      .s_dbg_rvalid(s_dbg_rvalid),
      .s_dbg_rdata(s_dbg_rdata),
      .s_dbg_rresp(s_dbg_rresp),
      .protect_armed(protect_armed),
      .win_enable(win_enable),
      .win_base(win_base),
      .win_limit(win_limit),
      .dreq_valid(dreq_valid),
      .dreq_addr(dreq_addr),
      .dreq_we(dreq_we),
      .dreq_wdata(dreq_wdata),
      .dbg_done(dbg_done),
      .dbg_rdata_valid(dbg_rdata_valid),
      .dbg_rdata(dbg_rdata),
      .dbg_rdata_timeout(dbg_rdata_timeout),
      .reg_valid(reg_valid),
      .reg_write(reg_write),
      .reg_offset(reg_offset),
      .reg_wdata(reg_wdata),
      .reg_rdata(reg_rdata),
      .reg_decode_err(reg_decode_err),
      .fev_b(fev_b)
  );

  // Harness-only state with a power-up value: the solver starts from any design state
  // and the first cycle is a reset cycle; checks start at the first reset edge.
  reg first_cycle_reg = 1'b1;
  reg checks_on_reg = 1'b0;
  always @(posedge clk) begin
    first_cycle_reg <= 1'b0;
    if (rst) checks_on_reg <= 1'b1;
  end
  always @* begin
    if (first_cycle_reg) assume (rst);
  end

  // Accepted requests not yet answered; two bits so that a second one would show.
  reg [1:0] outstanding_reg;
  always @(posedge clk) begin
    if (rst) outstanding_reg <= 2'd0;
    else
      outstanding_reg <= outstanding_reg + {1'b0, s_dbg_req & s_dbg_grant} - {1'b0, s_dbg_rvalid};
  end

  always @* begin
    if (checks_on_reg) begin
      dbg_response_per_request : assert (~s_dbg_rvalid | (outstanding_reg == 2'd1));
      dbg_one_outstanding : assert (outstanding_reg <= 2'd1);
      dbg_grant_when_idle :
      assert (~s_dbg_grant | (outstanding_reg == 2'd0) | ((outstanding_reg == 2'd1) & s_dbg_rvalid));
    end
  end
endmodule
