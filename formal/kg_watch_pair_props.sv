// Formal harness for the watchpoints' non-interference: two copies of kite_guard see the same
// inputs, except that the write data of a bring-up request to a watch register (WATCH0_CTRL
// to WATCH_STATUS) may differ, so the two copies hold any two watch configurations and hit
// differently; the memory port and the core and bring-up handshakes must stay equal.
module kg_watch_pair_props #(
    parameter integer ADDR_W = 30,
    parameter integer RAM_BYTES_LOG2 = 13,
    parameter integer TIMEOUT = 256,
    parameter integer TRACE_DEPTH = 32,
    parameter integer PROTECT_TOP = 64
) (
    input wire clk,
    input wire rst,
    input wire boot_done,
    input wire s_core_req,
    input wire [ADDR_W-1:0] s_core_addr_next,
    input wire [3:0] s_core_we_next,
    input wire [31:0] s_core_wdata,
    input wire s_dbg_req,
    input wire [ADDR_W-1:0] s_dbg_addr,
    input wire [3:0] s_dbg_we,
    input wire [31:0] s_dbg_wdata,
    input wire [31:0] s_dbg_wdata_other,
    input wire m_mem_grant,
    input wire [31:0] m_mem_rdata
);
  `include "kg_defs.vh"

  wire [1:0] s_core_grant;
  wire [1:0] s_core_pause;
  wire [63:0] s_core_rdata;
  wire [1:0] s_dbg_grant;
  wire [1:0] s_dbg_rvalid;
  wire [63:0] s_dbg_rdata;
  wire [3:0] s_dbg_rresp;
  wire [1:0] m_mem_req;
  wire [2*ADDR_W-1:0] m_mem_addr;
  wire [7:0] m_mem_we;
  wire [63:0] m_mem_wdata;
  wire [1:0] fault;
  wire [5:0] fault_code;
  wire [1:0] trace_frozen;
  wire watch_register;

  // The bring-up request addresses a watch register: register window, upper bits zero.
  assign watch_register = (s_dbg_addr[ADDR_W-1:ADDR_W-3] == KG_WINDOW_REGS) &
      ~(|s_dbg_addr[ADDR_W-4:8]) & (s_dbg_addr[7:0] >= KG_REG_WATCH0_CTRL) &
      (s_dbg_addr[7:0] <= KG_REG_WATCH_STATUS);

  genvar copy;
  generate
    for (copy = 0; copy < 2; copy = copy + 1) begin : g_copy
      kite_guard #(
          .ADDR_W(ADDR_W),
          .RAM_BYTES_LOG2(RAM_BYTES_LOG2),
          .TIMEOUT(TIMEOUT),
          .TRACE_DEPTH(TRACE_DEPTH),
          .PROTECT_TOP(PROTECT_TOP)
      ) u_dut (
          .clk(clk),
          .rst(rst),
          .boot_done(boot_done),
          .s_core_req(s_core_req),
          .s_core_addr_next(s_core_addr_next),
          .s_core_we_next(s_core_we_next),
          .s_core_wdata(s_core_wdata),
          .s_core_grant(s_core_grant[copy]),
          .s_core_pause(s_core_pause[copy]),
          .s_core_rdata(s_core_rdata[copy*32+:32]),
          .s_dbg_req(s_dbg_req),
          .s_dbg_addr(s_dbg_addr),
          .s_dbg_we(s_dbg_we),
          .s_dbg_wdata((copy == 0) ? s_dbg_wdata : s_dbg_wdata_other),
          .s_dbg_grant(s_dbg_grant[copy]),
          .s_dbg_rvalid(s_dbg_rvalid[copy]),
          .s_dbg_rdata(s_dbg_rdata[copy*32+:32]),
          .s_dbg_rresp(s_dbg_rresp[copy*2+:2]),
          .m_mem_req(m_mem_req[copy]),
          .m_mem_addr(m_mem_addr[copy*ADDR_W+:ADDR_W]),
          .m_mem_we(m_mem_we[copy*4+:4]),
          .m_mem_wdata(m_mem_wdata[copy*32+:32]),
          .m_mem_grant(m_mem_grant),
          .m_mem_rdata(m_mem_rdata),
          .fault(fault[copy]),
          .fault_code(fault_code[copy*3+:3]),
          .trace_frozen(trace_frozen[copy])
      );
    end
  endgenerate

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
    if (!watch_register) env_same_data : assume (s_dbg_wdata_other == s_dbg_wdata);
  end

  always @* begin
    if (checks_on_reg) begin
      watch_port_equal :
      assert ((m_mem_req[0] == m_mem_req[1]) & (m_mem_addr[0+:ADDR_W] == m_mem_addr[ADDR_W+:ADDR_W]) &
          (m_mem_we[3:0] == m_mem_we[7:4]) & (m_mem_wdata[31:0] == m_mem_wdata[63:32]));
      watch_core_equal :
      assert ((s_core_grant[0] == s_core_grant[1]) & (s_core_pause[0] == s_core_pause[1]) &
          (s_core_rdata[31:0] == s_core_rdata[63:32]));
      watch_dbg_equal :
      assert ((s_dbg_grant[0] == s_dbg_grant[1]) & (s_dbg_rvalid[0] == s_dbg_rvalid[1]) &
          (s_dbg_rresp[1:0] == s_dbg_rresp[3:2]));
    end
    // The two copies do see different watch hits.
    if (checks_on_reg & ~rst) begin
      cover_watch_differs :
      cover ((g_copy[0].u_dut.u_watch.watch_hit != g_copy[1].u_dut.u_watch.watch_hit) &
          m_mem_req[0]);
    end
  end
endmodule
