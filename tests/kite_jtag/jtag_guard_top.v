// Test wrapper: kite_jtag drives the bring-up port of kite_guard; the bring-up signals
// are also brought out so that the bench can compare the loader's master port. The
// core's reset is rst or the loader's core-reset request; sys_status is wired as in
// the subsystem, with no lockstep comparator here (bit 3 zero).
module jtag_guard_top (
    input wire clk,
    input wire rst,
    input wire boot_done,

    input  wire tck,
    input  wire tms,
    input  wire tdi,
    output wire tdo,
    output wire tdo_oe,
    input  wire trst_n,

    input  wire        s_core_req,
    input  wire [29:0] s_core_addr_next,
    input  wire [ 3:0] s_core_we_next,
    input  wire [31:0] s_core_wdata,
    output wire        s_core_grant,
    output wire        s_core_pause,
    output wire [31:0] s_core_rdata,

    output wire        m_mem_req,
    output wire [29:0] m_mem_addr,
    output wire [ 3:0] m_mem_we,
    output wire [31:0] m_mem_wdata,
    input  wire        m_mem_grant,
    input  wire [31:0] m_mem_rdata,

    output wire       fault,
    output wire [2:0] fault_code,
    output wire       trace_frozen,

    output wire        dbg_req,
    output wire [29:0] dbg_addr,
    output wire [ 3:0] dbg_we,
    output wire [31:0] dbg_wdata,
    output wire        dbg_grant,
    output wire        dbg_rvalid,
    output wire [31:0] dbg_rdata,
    output wire [ 1:0] dbg_rresp,
    output wire        loader_busy,
    output wire        core_rst_req,
    output wire        core_held,
    output wire [ 3:0] loader_sys_status
);

  assign core_held = rst | core_rst_req;
  assign loader_sys_status = {1'b0, trace_frozen, fault, core_held};

  kite_jtag u_loader (
      .tck(tck),
      .tms(tms),
      .tdi(tdi),
      .tdo(tdo),
      .tdo_oe(tdo_oe),
      .trst_n(trst_n),
      .sys_status(loader_sys_status),
      .clk(clk),
      .rst(rst),
      .m_dbg_req(dbg_req),
      .m_dbg_addr(dbg_addr),
      .m_dbg_we(dbg_we),
      .m_dbg_wdata(dbg_wdata),
      .m_dbg_grant(dbg_grant),
      .m_dbg_rvalid(dbg_rvalid),
      .m_dbg_rdata(dbg_rdata),
      .m_dbg_rresp(dbg_rresp),
      .busy(loader_busy),
      .core_rst_req(core_rst_req)
  );

  kite_guard u_guard (
      .clk(clk),
      .rst(rst),
      .boot_done(boot_done),
      .s_core_req(s_core_req),
      .s_core_addr_next(s_core_addr_next),
      .s_core_we_next(s_core_we_next),
      .s_core_wdata(s_core_wdata),
      .s_core_grant(s_core_grant),
      .s_core_pause(s_core_pause),
      .s_core_rdata(s_core_rdata),
      .s_dbg_req(dbg_req),
      .s_dbg_addr(dbg_addr),
      .s_dbg_we(dbg_we),
      .s_dbg_wdata(dbg_wdata),
      .s_dbg_grant(dbg_grant),
      .s_dbg_rvalid(dbg_rvalid),
      .s_dbg_rdata(dbg_rdata),
      .s_dbg_rresp(dbg_rresp),
      .m_mem_req(m_mem_req),
      .m_mem_addr(m_mem_addr),
      .m_mem_we(m_mem_we),
      .m_mem_wdata(m_mem_wdata),
      .m_mem_grant(m_mem_grant),
      .m_mem_rdata(m_mem_rdata),
      .fault(fault),
      .fault_code(fault_code),
      .trace_frozen(trace_frozen)
  );
endmodule
