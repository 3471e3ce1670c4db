// Formal harness for kg_arbiter: the owner never changes while its request is un-granted,
// the locked port carries only the owner's request and grant, no request in the abort
// cycle and no enables without a request. Every input is free.
module kg_arbiter_props #(
    parameter integer ADDR_W = 30
) (
    input wire clk,
    input wire rst,
    input wire creq_valid,
    input wire [ADDR_W-1:0] creq_addr,
    input wire [3:0] creq_we,
    input wire [3:0] creq_we_orig,
    input wire [31:0] creq_wdata,
    input wire [2:0] creq_code,
    input wire dreq_valid,
    input wire [ADDR_W-1:0] dreq_addr,
    input wire [3:0] dreq_we,
    input wire [31:0] dreq_wdata,
    input wire abort_now,
    input wire [8:0] wait_count,
    input wire [15:0] timestamp,
    input wire m_mem_grant,
    input wire [31:0] m_mem_rdata
);
  `include "kg_defs.vh"

  wire m_mem_req;
  wire [ADDR_W-1:0] m_mem_addr;
  wire [3:0] m_mem_we;
  wire [31:0] m_mem_wdata;
  wire core_grant;
  wire [31:0] core_rdata;
  wire dbg_done;
  wire dbg_rdata_valid;
  wire [31:0] dbg_rdata;
  wire dbg_rdata_timeout;
  wire rec_valid;
  wire [95:0] rec_data;

  kg_arbiter #(
      .ADDR_W(ADDR_W)
  ) u_dut (
      .clk(clk),
      .rst(rst),
      .creq_valid(creq_valid),
      .creq_addr(creq_addr),
      .creq_we(creq_we),
      .creq_we_orig(creq_we_orig),
      .creq_wdata(creq_wdata),
      .creq_code(creq_code),
      .dreq_valid(dreq_valid),
      .dreq_addr(dreq_addr),
      .dreq_we(dreq_we),
      .dreq_wdata(dreq_wdata),
      .abort_now(abort_now),
      .wait_count(wait_count),
      .timestamp(timestamp),
      .m_mem_req(m_mem_req),
      .m_mem_addr(m_mem_addr),
      .m_mem_we(m_mem_we),
      .m_mem_wdata(m_mem_wdata),
      .m_mem_grant(m_mem_grant),
      .m_mem_rdata(m_mem_rdata),
      .core_grant(core_grant),
      .core_rdata(core_rdata),
      .dbg_done(dbg_done),
      .dbg_rdata_valid(dbg_rdata_valid),
      .dbg_rdata(dbg_rdata),
      .dbg_rdata_timeout(dbg_rdata_timeout),
      .rec_valid(rec_valid),
      .rec_data(rec_data)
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

  // The port in the previous cycle: un-granted (so locked now) and who owned it. The owner
  // is the arbiter's own choice signal, the one the specification's lock rule speaks of.
  reg ungranted_prev_reg;
  reg owner_dbg_prev_reg;
  reg rst_prev_reg;
  always @(posedge clk) begin
    ungranted_prev_reg <= m_mem_req & ~m_mem_grant;
    owner_dbg_prev_reg <= u_dut.owner_dbg;
    rst_prev_reg <= rst;
  end

  always @* begin
    if (checks_on_reg) begin
      arbiter_no_req_in_abort : assert (~abort_now | ~m_mem_req);
      arbiter_we_zero_without_req : assert (m_mem_req | (m_mem_we == 4'b0000));
    end
    if (checks_on_reg & ~rst_prev_reg & ungranted_prev_reg) begin
      arbiter_owner_locked : assert (u_dut.owner_dbg == owner_dbg_prev_reg);
      arbiter_locked_port :
      assert (owner_dbg_prev_reg ?
          (~core_grant & (m_mem_addr == dreq_addr) & (m_mem_wdata == dreq_wdata)) :
          (~dbg_done & (m_mem_addr == creq_addr) & (m_mem_wdata == creq_wdata)));
    end
  end
endmodule
