// kite-subsys top level: the reference integration of kite_guard, kite_scrub, kite_jtag,
// kite_lockstep and kite_irqmon between a Plasma-class core (with its lockstep shadow)
// and four 13-bit RAM banks, with the address decode, APB bridge, interrupt controller,
// and the core reset with its hold of the masters' requests (also while the core's write
// of kite_scrub CTRL.INIT is in flight).

module kite_subsys #(
    parameter integer ADDR_W = 30,
    parameter integer RAM_BYTES_LOG2 = 13,
    parameter integer TIMEOUT = 256,
    parameter integer PROTECT_TOP = 0,
    parameter integer EXT_IRQ_W = 4,
    parameter integer DELAY = 2,
    parameter integer AUX_W = 8
) (
    input wire clk,
    input wire rst,
    input wire boot_done,

    // Primary core port (the guard's core port) and the core's control inputs.
    input  wire              s_core_req,
    input  wire [ADDR_W-1:0] s_core_addr_next,
    input  wire [       3:0] s_core_we_next,
    input  wire [      31:0] s_core_wdata,
    input  wire [ AUX_W-1:0] s_core_aux,
    output wire              s_core_grant,
    output wire              s_core_pause,
    output wire [      31:0] s_core_rdata,
    output wire              core_irq,
    output wire              core_rst,

    // Lockstep shadow core: its input bundle and its compared outputs.
    output wire [      34:0] shd_in,
    input  wire              shd_req,
    input  wire [ADDR_W-1:0] shd_addr_next,
    input  wire [       3:0] shd_we_next,
    input  wire [      31:0] shd_wdata,
    input  wire [ AUX_W-1:0] shd_aux,

    // JTAG pins of the loader.
    input  wire tck,
    input  wire tms,
    input  wire tdi,
    output wire tdo,
    output wire tdo_oe,
    input  wire trst_n,

    // RAM port: four 13-bit code-word banks.
    output wire                      m_ram_req,
    output wire [RAM_BYTES_LOG2-3:0] m_ram_addr,
    output wire [               3:0] m_ram_we,
    output wire [              51:0] m_ram_wdata,
    input  wire                      m_ram_grant,
    input  wire [              51:0] m_ram_rdata,

    // External system port (the guard's memory-port protocol).
    output wire              m_sys_req,
    output wire [ADDR_W-1:0] m_sys_addr,
    output wire [       3:0] m_sys_we,
    output wire [      31:0] m_sys_wdata,
    input  wire              m_sys_grant,
    input  wire [      31:0] m_sys_rdata,

    // External APB completer slot.
    output wire        m_apb_psel,
    output wire        m_apb_penable,
    output wire        m_apb_pwrite,
    output wire [11:0] m_apb_paddr,
    output wire [31:0] m_apb_pwdata,
    input  wire [31:0] m_apb_prdata,
    input  wire        m_apb_pready,
    input  wire        m_apb_pslverr,

    // External interrupt lines, levels synchronous to clk.
    input wire [EXT_IRQ_W-1:0] ext_irq,

    // Status.
    output wire       lockstep_error_p,
    output wire       lockstep_error_n,
    output wire       fault,
    output wire [2:0] fault_code,
    output wire       trace_frozen,
    output wire       init_done
);

  `include "kss_defs.vh"

  localparam integer AW = RAM_BYTES_LOG2 - 2;
  localparam integer IRQ_N = KSS_IRQ_EXT_LSB + EXT_IRQ_W;
  // kite_irqmon watches the four sources the core's handler clears, then at most four
  // external lines.
  localparam integer MON_EXT = (EXT_IRQ_W < KSS_MON_EXT_MAX) ? EXT_IRQ_W : KSS_MON_EXT_MAX;
  localparam integer MON_IRQ_W = KSS_MON_FIXED_LINES + MON_EXT;

  // Verilog-2005 has no elaboration-time error task: a broken rule instantiates a module
  // that does not exist, so every tool stops and names the rule. The blocks check the
  // parameters passed on to them.
  generate
    if (ADDR_W != KSS_ADDR_W) begin : g_bad_addr_w
      kite_subsys_ADDR_W_out_of_range u_bad_param ();
    end
    if (TIMEOUT < KSS_TIMEOUT_MIN) begin : g_bad_timeout
      kite_subsys_TIMEOUT_out_of_range u_bad_param ();
    end
    if (EXT_IRQ_W < KSS_EXT_IRQ_W_MIN || EXT_IRQ_W > KSS_EXT_IRQ_W_MAX) begin : g_bad_ext_irq_w
      kite_subsys_EXT_IRQ_W_out_of_range u_bad_param ();
    end
  endgenerate

  // Guard's memory port.
  wire                         mem_req;
  wire [           ADDR_W-1:0] mem_addr;
  wire [                  3:0] mem_we;
  wire [                 31:0] mem_wdata;
  wire                         mem_grant;
  wire [                 31:0] mem_rdata;

  // The core's request as the guard receives it, through the hold of kss_reset.
  wire                         guard_core_req;

  // Bring-up port between the loader and the guard; the request and grant pass the hold of
  // kss_reset (guard side dbg_*, loader side jtag_dbg_*).
  wire                         jtag_dbg_req;
  wire                         jtag_dbg_grant;
  wire                         dbg_req;
  wire [           ADDR_W-1:0] dbg_addr;
  wire [                  3:0] dbg_we;
  wire [                 31:0] dbg_wdata;
  wire                         dbg_grant;
  wire                         dbg_rvalid;
  wire [                 31:0] dbg_rdata;
  wire [                  1:0] dbg_rresp;

  // Decode targets.
  wire                         scr_req;
  wire [               AW-1:0] scr_addr;
  wire [                  3:0] scr_we;
  wire [                 31:0] scr_wdata;
  wire                         scr_grant;
  wire [                 31:0] scr_rdata;
  wire                         br_req;
  wire [           ADDR_W-1:0] br_addr;
  wire [                  3:0] br_we;
  wire [                 31:0] br_wdata;
  wire                         br_grant;
  wire [                 31:0] br_rdata;
  // The bridge's transfer is the write that starts kite_scrub's init.
  wire                         init_transfer;

  // APB bus: shared phase, address and data; one select and answer per slot.
  wire [    KSS_APB_SLOTS-1:0] apb_psel;
  wire                         apb_penable;
  wire                         apb_pwrite;
  wire [                 11:0] apb_paddr;
  wire [                 31:0] apb_pwdata;
  wire [ 32*KSS_APB_SLOTS-1:0] apb_prdata;
  wire [    KSS_APB_SLOTS-1:0] apb_pready;
  wire [    KSS_APB_SLOTS-1:0] apb_pslverr;

  // Bus-error event.
  wire                         err_valid;
  wire [                 31:0] err_addr;
  wire                         err_write;
  wire [                  1:0] err_kind;

  // Interrupt sources and lines.
  wire                         scrub_ue;
  wire                         scrub_ce;
  wire                         scrub_pass;
  wire                         irqmon_alarm;
  wire [            IRQ_N-1:0] irq_pending;
  wire [        MON_IRQ_W-1:0] mon_irq;

  // The monitor's view, one register stage behind the core port.
  wire                         mon_req;
  wire [           ADDR_W-1:0] mon_addr;
  wire [                  3:0] mon_we;
  wire                         mon_grant;
  wire [        MON_IRQ_W-1:0] mon_irq_late;

  // Core reset, loader status and lockstep.
  wire                         core_rst_req;
  wire                         lockstep_error;
  wire [KSS_JTAG_STATUS_W-1:0] jtag_status;
  wire [      KSS_LS_IN_W-1:0] pri_in;

  // Outputs of the blocks that the subsystem does not use: kite_scrub's per-lane read
  // error (an uncorrectable read reaches the core through the scrubber's interrupt and
  // status), kite_lockstep's per-cycle mismatch (its record is in the lockstep's
  // registers), kite_jtag's busy (the loader's state is in its own STATUS register) and
  // the guard's pause (it is the held request's, low while the core is held; the core's
  // pause is its own request without the grant).
  /* verilator lint_off UNUSEDSIGNAL */
  wire                         guard_core_pause;
  wire [                  3:0] scr_rerr;
  wire                         lockstep_mismatch;
  wire [                  4:0] lockstep_fields;
  wire                         jtag_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  kite_guard #(
      .ADDR_W(ADDR_W),
      .RAM_BYTES_LOG2(RAM_BYTES_LOG2),
      .TIMEOUT(TIMEOUT),
      .PROTECT_TOP(PROTECT_TOP)
  ) u_guard (
      .clk(clk),
      .rst(rst),
      .boot_done(boot_done),
      .s_core_req(guard_core_req),
      .s_core_addr_next(s_core_addr_next),
      .s_core_we_next(s_core_we_next),
      .s_core_wdata(s_core_wdata),
      .s_core_grant(s_core_grant),
      .s_core_pause(guard_core_pause),
      .s_core_rdata(s_core_rdata),
      .s_dbg_req(dbg_req),
      .s_dbg_addr(dbg_addr),
      .s_dbg_we(dbg_we),
      .s_dbg_wdata(dbg_wdata),
      .s_dbg_grant(dbg_grant),
      .s_dbg_rvalid(dbg_rvalid),
      .s_dbg_rdata(dbg_rdata),
      .s_dbg_rresp(dbg_rresp),
      .m_mem_req(mem_req),
      .m_mem_addr(mem_addr),
      .m_mem_we(mem_we),
      .m_mem_wdata(mem_wdata),
      .m_mem_grant(mem_grant),
      .m_mem_rdata(mem_rdata),
      .fault(fault),
      .fault_code(fault_code),
      .trace_frozen(trace_frozen)
  );

  // A held core sees its request paused, never granted.
  assign s_core_pause = s_core_req & ~s_core_grant;

  kss_decode #(
      .ADDR_W(ADDR_W),
      .RAM_BYTES_LOG2(RAM_BYTES_LOG2)
  ) u_decode (
      .clk(clk),
      .rst(rst),
      .s_mem_req(mem_req),
      .s_mem_addr(mem_addr),
      .s_mem_we(mem_we),
      .s_mem_wdata(mem_wdata),
      .s_mem_grant(mem_grant),
      .s_mem_rdata(mem_rdata),
      .m_scr_req(scr_req),
      .m_scr_addr(scr_addr),
      .m_scr_we(scr_we),
      .m_scr_wdata(scr_wdata),
      .m_scr_grant(scr_grant),
      .m_scr_rdata(scr_rdata),
      .m_br_req(br_req),
      .m_br_addr(br_addr),
      .m_br_we(br_we),
      .m_br_wdata(br_wdata),
      .m_br_grant(br_grant),
      .m_br_rdata(br_rdata),
      .m_sys_req(m_sys_req),
      .m_sys_addr(m_sys_addr),
      .m_sys_we(m_sys_we),
      .m_sys_wdata(m_sys_wdata),
      .m_sys_grant(m_sys_grant),
      .m_sys_rdata(m_sys_rdata)
  );

  kite_scrub #(
      .RAM_BYTES_LOG2(RAM_BYTES_LOG2)
  ) u_scrub (
      .clk(clk),
      .rst(rst),
      .s_mem_req(scr_req),
      .s_mem_addr(scr_addr),
      .s_mem_we(scr_we),
      .s_mem_wdata(scr_wdata),
      .s_mem_grant(scr_grant),
      .s_mem_rdata(scr_rdata),
      .s_mem_rerr(scr_rerr),
      .m_ram_req(m_ram_req),
      .m_ram_addr(m_ram_addr),
      .m_ram_we(m_ram_we),
      .m_ram_wdata(m_ram_wdata),
      .m_ram_grant(m_ram_grant),
      .m_ram_rdata(m_ram_rdata),
      .init_done(init_done),
      .irq_uncorrectable(scrub_ue),
      .irq_correctable(scrub_ce),
      .irq_pass(scrub_pass),
      .s_apb_psel(apb_psel[KSS_SLOT_SCRUB]),
      .s_apb_penable(apb_penable),
      .s_apb_pwrite(apb_pwrite),
      .s_apb_paddr(apb_paddr),
      .s_apb_pwdata(apb_pwdata),
      .s_apb_prdata(apb_prdata[32*KSS_SLOT_SCRUB+:32]),
      .s_apb_pready(apb_pready[KSS_SLOT_SCRUB]),
      .s_apb_pslverr(apb_pslverr[KSS_SLOT_SCRUB])
  );

  kss_apb_bridge #(
      .ADDR_W(ADDR_W)
  ) u_bridge (
      .clk(clk),
      .rst(rst),
      .s_req(br_req),
      .s_port_req(mem_req),
      .s_core_req(guard_core_req),
      .s_addr(br_addr),
      .s_we(br_we),
      .s_wdata(br_wdata),
      .s_grant(br_grant),
      .s_rdata(br_rdata),
      .m_apb_psel(apb_psel),
      .m_apb_penable(apb_penable),
      .m_apb_pwrite(apb_pwrite),
      .m_apb_paddr(apb_paddr),
      .m_apb_pwdata(apb_pwdata),
      .m_apb_prdata(apb_prdata),
      .m_apb_pready(apb_pready),
      .m_apb_pslverr(apb_pslverr),
      .err_valid(err_valid),
      .err_addr(err_addr),
      .err_write(err_write),
      .err_kind(err_kind),
      .init_transfer(init_transfer)
  );

  // Slot 4 is the external completer.
  assign m_apb_psel = apb_psel[KSS_SLOT_EXT];
  assign m_apb_penable = apb_penable;
  assign m_apb_pwrite = apb_pwrite;
  assign m_apb_paddr = apb_paddr;
  assign m_apb_pwdata = apb_pwdata;
  assign apb_prdata[32*KSS_SLOT_EXT+:32] = m_apb_prdata;
  assign apb_pready[KSS_SLOT_EXT] = m_apb_pready;
  assign apb_pslverr[KSS_SLOT_EXT] = m_apb_pslverr;

  kss_regs #(
      .EXT_IRQ_W(EXT_IRQ_W),
      .DELAY(DELAY),
      .RAM_BYTES_LOG2(RAM_BYTES_LOG2),
      .TIMEOUT(TIMEOUT)
  ) u_regs (
      .clk(clk),
      .rst(rst),
      .s_apb_psel(apb_psel[KSS_SLOT_REGS]),
      .s_apb_penable(apb_penable),
      .s_apb_pwrite(apb_pwrite),
      .s_apb_paddr(apb_paddr),
      .s_apb_pwdata(apb_pwdata),
      .s_apb_prdata(apb_prdata[32*KSS_SLOT_REGS+:32]),
      .s_apb_pready(apb_pready[KSS_SLOT_REGS]),
      .s_apb_pslverr(apb_pslverr[KSS_SLOT_REGS]),
      .src_fault(fault),
      .src_scrub_ue(scrub_ue),
      .src_scrub_ce(scrub_ce),
      .src_scrub_pass(scrub_pass),
      .src_irqmon_alarm(irqmon_alarm),
      .ext_irq(ext_irq),
      .err_valid(err_valid),
      .err_addr(err_addr),
      .err_write(err_write),
      .err_kind(err_kind),
      .core_rst(core_rst),
      .init_done(init_done),
      .trace_frozen(trace_frozen),
      .lockstep_error(lockstep_error),
      .core_rst_req(core_rst_req),
      .irq_pending(irq_pending),
      .core_irq(core_irq)
  );

  kss_reset u_reset (
      .clk(clk),
      .rst(rst),
      .core_rst_req(core_rst_req),
      .init_done(init_done),
      .s_core_req(s_core_req),
      .m_core_req(guard_core_req),
      .m_core_grant(s_core_grant),
      .s_core_addr(s_core_addr_next),
      .s_core_we(s_core_we_next),
      .s_core_wdata(s_core_wdata),
      .init_transfer(init_transfer),
      .s_dbg_req(jtag_dbg_req),
      .s_dbg_grant(jtag_dbg_grant),
      .m_dbg_req(dbg_req),
      .m_dbg_grant(dbg_grant),
      .core_rst(core_rst)
  );

  assign jtag_status = {lockstep_error, trace_frozen, fault, core_rst};

  kite_jtag #(
      .ADDR_W(ADDR_W),
      .SYS_STATUS_W(KSS_JTAG_STATUS_W)
  ) u_jtag (
      .tck(tck),
      .tms(tms),
      .tdi(tdi),
      .tdo(tdo),
      .tdo_oe(tdo_oe),
      .trst_n(trst_n),
      .sys_status(jtag_status),
      .clk(clk),
      .rst(rst),
      .m_dbg_req(jtag_dbg_req),
      .m_dbg_addr(dbg_addr),
      .m_dbg_we(dbg_we),
      .m_dbg_wdata(dbg_wdata),
      .m_dbg_grant(jtag_dbg_grant),
      .m_dbg_rvalid(dbg_rvalid),
      .m_dbg_rdata(dbg_rdata),
      .m_dbg_rresp(dbg_rresp),
      .busy(jtag_busy),
      .core_rst_req(core_rst_req)
  );

  // The shadow's reset bit is high in every cycle of rst, as the lockstep's integration
  // rule asks; core_rst follows rst one cycle later. The lockstep compares the core's own
  // request, before the hold.
  assign pri_in = {core_rst | rst, core_irq, s_core_pause, s_core_rdata};

  kite_lockstep #(
      .DELAY (DELAY),
      .IN_W  (KSS_LS_IN_W),
      .ADDR_W(ADDR_W),
      .AUX_W (AUX_W)
  ) u_lockstep (
      .clk(clk),
      .rst(rst),
      .pri_in(pri_in),
      .shd_in(shd_in),
      .pri_req(s_core_req),
      .pri_addr(s_core_addr_next),
      .pri_we(s_core_we_next),
      .pri_wdata(s_core_wdata),
      .pri_aux(s_core_aux),
      .shd_req(shd_req),
      .shd_addr(shd_addr_next),
      .shd_we(shd_we_next),
      .shd_wdata(shd_wdata),
      .shd_aux(shd_aux),
      .mismatch(lockstep_mismatch),
      .mismatch_fields(lockstep_fields),
      .lockstep_error(lockstep_error),
      .lockstep_error_p(lockstep_error_p),
      .lockstep_error_n(lockstep_error_n),
      .s_apb_psel(apb_psel[KSS_SLOT_LOCKSTEP]),
      .s_apb_penable(apb_penable),
      .s_apb_pwrite(apb_pwrite),
      .s_apb_paddr(apb_paddr),
      .s_apb_pwdata(apb_pwdata),
      .s_apb_prdata(apb_prdata[32*KSS_SLOT_LOCKSTEP+:32]),
      .s_apb_pready(apb_pready[KSS_SLOT_LOCKSTEP]),
      .s_apb_pslverr(apb_pslverr[KSS_SLOT_LOCKSTEP])
  );

  // Lines 0..3: scrub uncorrectable, correctable, pass, bus error; then external lines.
  assign mon_irq = {
    irq_pending[KSS_IRQ_EXT_LSB+:MON_EXT],
    irq_pending[KSS_IRQ_BUS_ERROR],
    irq_pending[KSS_IRQ_SCRUB_PASS],
    irq_pending[KSS_IRQ_SCRUB_CE],
    irq_pending[KSS_IRQ_SCRUB_UE]
  };

  // The monitor observes the request as the guard receives it (low while the core is
  // held), beside the guard's grant: the core port that the guard serves.
  kss_mon_pipe #(
      .ADDR_W(ADDR_W),
      .IRQ_W (MON_IRQ_W)
  ) u_mon_pipe (
      .clk(clk),
      .rst(rst),
      .s_req(guard_core_req),
      .s_addr(s_core_addr_next),
      .s_we(s_core_we_next),
      .s_grant(s_core_grant),
      .s_irq(mon_irq),
      .m_req(mon_req),
      .m_addr(mon_addr),
      .m_we(mon_we),
      .m_grant(mon_grant),
      .m_irq(mon_irq_late)
  );

  kite_irqmon #(
      .IRQ_W (MON_IRQ_W),
      .ADDR_W(ADDR_W)
  ) u_irqmon (
      .clk(clk),
      .rst(rst),
      .mon_req(mon_req),
      .mon_addr(mon_addr),
      .mon_we(mon_we),
      .mon_grant(mon_grant),
      .irq(mon_irq_late),
      .alarm_irq(irqmon_alarm),
      .s_apb_psel(apb_psel[KSS_SLOT_IRQMON]),
      .s_apb_penable(apb_penable),
      .s_apb_pwrite(apb_pwrite),
      .s_apb_paddr(apb_paddr),
      .s_apb_pwdata(apb_pwdata),
      .s_apb_prdata(apb_prdata[32*KSS_SLOT_IRQMON+:32]),
      .s_apb_pready(apb_pready[KSS_SLOT_IRQMON]),
      .s_apb_pslverr(apb_pslverr[KSS_SLOT_IRQMON])
  );

endmodule
