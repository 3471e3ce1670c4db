// Test wrapper: kite_guard above kite_scrub. The guard's requests in the RAM window (top three
// address bits 000) go to the scrubber with the low word-address bits; a request in another
// window is answered at once and reads zero. The joined port is brought out for the harness.
module ks_guard_top #(
    parameter integer ADDR_W = 30,
    parameter integer RAM_BYTES_LOG2 = 13,
    parameter integer INIT_ON_RESET = 1
) (
    input wire clk,
    input wire rst,
    input wire boot_done,

    input  wire              s_core_req,
    input  wire [ADDR_W-1:0] s_core_addr_next,
    input  wire [       3:0] s_core_we_next,
    input  wire [      31:0] s_core_wdata,
    output wire              s_core_grant,
    output wire              s_core_pause,
    output wire [      31:0] s_core_rdata,

    input  wire              s_dbg_req,
    input  wire [ADDR_W-1:0] s_dbg_addr,
    input  wire [       3:0] s_dbg_we,
    input  wire [      31:0] s_dbg_wdata,
    output wire              s_dbg_grant,
    output wire              s_dbg_rvalid,
    output wire [      31:0] s_dbg_rdata,
    output wire [       1:0] s_dbg_rresp,

    output wire       fault,
    output wire [2:0] fault_code,
    output wire       trace_frozen,

    output wire                      m_ram_req,
    output wire [RAM_BYTES_LOG2-3:0] m_ram_addr,
    output wire [               3:0] m_ram_we,
    output wire [              51:0] m_ram_wdata,
    input  wire                      m_ram_grant,
    input  wire [              51:0] m_ram_rdata,

    output wire init_done,
    output wire irq_uncorrectable,
    output wire irq_correctable,
    output wire irq_pass,

    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,

    // The guard's memory port and the scrubber's master port, as joined here.
    output wire              obs_guard_req,
    output wire [ADDR_W-1:0] obs_guard_addr,
    output wire [       3:0] obs_guard_we,
    output wire [      31:0] obs_guard_wdata,
    output wire              obs_guard_grant,
    output wire [      31:0] obs_guard_rdata,
    output wire              obs_scrub_req,
    output wire              obs_scrub_grant,
    output wire [      31:0] obs_scrub_rdata,
    output wire [       3:0] obs_scrub_rerr
);

  localparam [2:0] WINDOW_RAM = 3'b000;

  wire              guard_mem_req;
  wire [ADDR_W-1:0] guard_mem_addr;
  wire [       3:0] guard_mem_we;
  wire [      31:0] guard_mem_wdata;
  wire              scrub_grant;
  wire [      31:0] scrub_rdata;
  wire [       3:0] scrub_rerr;

  // Only the low word-address bits reach the RAM, as on the guard's own memory port.
  wire              ram_window = guard_mem_addr[ADDR_W-1:ADDR_W-3] == WINDOW_RAM;
  wire              scrub_req = guard_mem_req & ram_window;
  wire              guard_mem_grant = ram_window ? scrub_grant : 1'b1;

  kite_guard #(
      .ADDR_W(ADDR_W),
      .RAM_BYTES_LOG2(RAM_BYTES_LOG2)
  ) u_guard (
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
      .s_dbg_req(s_dbg_req),
      .s_dbg_addr(s_dbg_addr),
      .s_dbg_we(s_dbg_we),
      .s_dbg_wdata(s_dbg_wdata),
      .s_dbg_grant(s_dbg_grant),
      .s_dbg_rvalid(s_dbg_rvalid),
      .s_dbg_rdata(s_dbg_rdata),
      .s_dbg_rresp(s_dbg_rresp),
      .m_mem_req(guard_mem_req),
      .m_mem_addr(guard_mem_addr),
      .m_mem_we(guard_mem_we),
      .m_mem_wdata(guard_mem_wdata),
      .m_mem_grant(guard_mem_grant),
      .m_mem_rdata(scrub_rdata),
      .fault(fault),
      .fault_code(fault_code),
      .trace_frozen(trace_frozen)
  );

  kite_scrub #(
      .RAM_BYTES_LOG2(RAM_BYTES_LOG2),
      .INIT_ON_RESET (INIT_ON_RESET)
  ) u_scrub (
      .clk(clk),
      .rst(rst),
      .s_mem_req(scrub_req),
      .s_mem_addr(guard_mem_addr[RAM_BYTES_LOG2-3:0]),
      .s_mem_we(guard_mem_we),
      .s_mem_wdata(guard_mem_wdata),
      .s_mem_grant(scrub_grant),
      .s_mem_rdata(scrub_rdata),
      .s_mem_rerr(scrub_rerr),
      .m_ram_req(m_ram_req),
      .m_ram_addr(m_ram_addr),
      .m_ram_we(m_ram_we),
      .m_ram_wdata(m_ram_wdata),
      .m_ram_grant(m_ram_grant),
      .m_ram_rdata(m_ram_rdata),
      .init_done(init_done),
      .irq_uncorrectable(irq_uncorrectable),
      .irq_correctable(irq_correctable),
      .irq_pass(irq_pass),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr)
  );

  assign obs_guard_req = guard_mem_req;
  assign obs_guard_addr = guard_mem_addr;
  assign obs_guard_we = guard_mem_we;
  assign obs_guard_wdata = guard_mem_wdata;
  assign obs_guard_grant = guard_mem_grant;
  assign obs_guard_rdata = scrub_rdata;
  assign obs_scrub_req = scrub_req;
  assign obs_scrub_grant = scrub_grant;
  assign obs_scrub_rdata = scrub_rdata;
  assign obs_scrub_rerr = scrub_rerr;

endmodule
