// kite-scrub top level: cycle-stealing memory scrubber between a memory master
// and four 13-bit RAM byte banks, with per-byte SECDED, a scrub range with
// continuous or one-pass scrubbing, write-back of corrected lanes, an init
// engine and an APB register file. Holds the parameter checks.
module kite_scrub #(
    parameter integer RAM_BYTES_LOG2 = 13,
    parameter integer INIT_ON_RESET  = 1
) (
    input wire clk,
    input wire rst,

    // Master port.
    input  wire                      s_mem_req,
    input  wire [RAM_BYTES_LOG2-3:0] s_mem_addr,
    input  wire [               3:0] s_mem_we,
    input  wire [              31:0] s_mem_wdata,
    output wire                      s_mem_grant,
    output wire [              31:0] s_mem_rdata,
    output wire [               3:0] s_mem_rerr,

    // RAM port: four 13-bit code-word lanes.
    output wire                      m_ram_req,
    output wire [RAM_BYTES_LOG2-3:0] m_ram_addr,
    output wire [               3:0] m_ram_we,
    output wire [              51:0] m_ram_wdata,
    input  wire                      m_ram_grant,
    input  wire [              51:0] m_ram_rdata,

    // Status and interrupts.
    output wire init_done,
    output wire irq_uncorrectable,
    output wire irq_correctable,
    output wire irq_pass,

    // APB completer.
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr
);

  `include "ks_defs.vh"

  localparam integer AW = RAM_BYTES_LOG2 - 2;

  // Verilog-2005 has no elaboration-time error task: a broken rule instantiates
  // a module that does not exist, so every tool stops and names the rule.
  generate
    if (RAM_BYTES_LOG2 < KS_RAM_BYTES_LOG2_MIN || RAM_BYTES_LOG2 > KS_RAM_BYTES_LOG2_MAX)
    begin : g_bad_ram
      kite_scrub_RAM_BYTES_LOG2_out_of_range u_bad_param ();
    end
    if (INIT_ON_RESET != 0 && INIT_ON_RESET != 1) begin : g_bad_init_on_reset
      kite_scrub_INIT_ON_RESET_out_of_range u_bad_param ();
    end
  endgenerate

  // Registers to the engine and the data path.
  wire                              scrub_en;
  wire                              wb_en;
  wire [            KS_COUNT_W-1:0] interval;
  wire [            KS_COUNT_W-1:0] force_after;
  wire                              init_start;
  wire [                    AW-1:0] scrub_start;
  wire [                    AW-1:0] scrub_end;
  wire                              range_write;
  wire                              one_pass;
  wire                              pass_start;
  wire                              inject_armed;
  wire [                       1:0] inject_lane;
  wire [             KS_CODE_W-1:0] inject_mask;

  // Engine to the data path and the registers.
  wire                              wdata_master;
  wire                              wdata_wb;
  wire [                      31:0] wb_data;
  wire [              KS_LANES-1:0] inject_master;
  wire [              KS_LANES-1:0] inject_engine;
  // The owner and the injected lanes are read by the bound port checker only;
  // the data path takes the select and injection terms split for timing.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                       1:0] owner;
  wire [              KS_LANES-1:0] inject_apply;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                              inject_taken;
  wire                              dphase_valid;
  wire                              dphase_master;
  wire                              dphase_scrub;
  wire [                    AW-1:0] dphase_addr;
  wire                              init_active;
  wire                              wb_pending;
  wire [                    AW-1:0] scrub_addr;
  wire                              pass_active;
  wire                              pass_done;
  wire                              pass_end;
  wire                              wb_done;
  wire [                       1:0] wb_dropped;

  // Decoded read lanes of this cycle.
  wire [                      31:0] rd_data_fixed;
  wire [              KS_LANES-1:0] rd_lane_ce;
  wire [              KS_LANES-1:0] rd_lane_ue;
  wire [KS_LANES*KS_SYNDROME_W-1:0] rd_lane_syndrome;

  ks_engine #(
      .RAM_BYTES_LOG2(RAM_BYTES_LOG2),
      .INIT_ON_RESET (INIT_ON_RESET)
  ) u_engine (
      .clk(clk),
      .rst(rst),
      .s_mem_req(s_mem_req),
      .s_mem_addr(s_mem_addr),
      .s_mem_we(s_mem_we),
      .s_mem_grant(s_mem_grant),
      .m_ram_req(m_ram_req),
      .m_ram_addr(m_ram_addr),
      .m_ram_we(m_ram_we),
      .m_ram_grant(m_ram_grant),
      .scrub_en(scrub_en),
      .wb_en(wb_en),
      .interval(interval),
      .force_after(force_after),
      .init_start(init_start),
      .scrub_start(scrub_start),
      .scrub_end(scrub_end),
      .range_write(range_write),
      .one_pass(one_pass),
      .pass_start(pass_start),
      .inject_armed(inject_armed),
      .inject_lane(inject_lane),
      .rd_lane_ce(rd_lane_ce),
      .rd_data_fixed(rd_data_fixed),
      .owner(owner),
      .wdata_master(wdata_master),
      .wdata_wb(wdata_wb),
      .wb_data(wb_data),
      .inject_master(inject_master),
      .inject_engine(inject_engine),
      .inject_apply(inject_apply),
      .dphase_valid(dphase_valid),
      .dphase_master(dphase_master),
      .dphase_scrub(dphase_scrub),
      .dphase_addr(dphase_addr),
      .init_active(init_active),
      .wb_pending(wb_pending),
      .scrub_addr(scrub_addr),
      .pass_active(pass_active),
      .pass_done(pass_done),
      .pass_end(pass_end),
      .wb_done(wb_done),
      .wb_dropped(wb_dropped),
      .inject_taken(inject_taken)
  );

  ks_datapath u_datapath (
      .s_mem_wdata(s_mem_wdata),
      .wb_data(wb_data),
      .wdata_master(wdata_master),
      .wdata_wb(wdata_wb),
      .inject_master(inject_master),
      .inject_engine(inject_engine),
      .inject_mask(inject_mask),
      .m_ram_wdata(m_ram_wdata),
      .m_ram_rdata(m_ram_rdata),
      .dphase_master(dphase_master),
      .s_mem_rdata(s_mem_rdata),
      .s_mem_rerr(s_mem_rerr),
      .rd_data_fixed(rd_data_fixed),
      .rd_lane_ce(rd_lane_ce),
      .rd_lane_ue(rd_lane_ue),
      .rd_lane_syndrome(rd_lane_syndrome)
  );

  ks_regs #(
      .RAM_BYTES_LOG2(RAM_BYTES_LOG2),
      .INIT_ON_RESET (INIT_ON_RESET)
  ) u_regs (
      .clk(clk),
      .rst(rst),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .dphase_valid(dphase_valid),
      .dphase_scrub(dphase_scrub),
      .dphase_addr(dphase_addr),
      .rd_lane_ce(rd_lane_ce),
      .rd_lane_ue(rd_lane_ue),
      .rd_lane_syndrome(rd_lane_syndrome),
      .init_active(init_active),
      .wb_pending(wb_pending),
      .scrub_addr(scrub_addr),
      .pass_active(pass_active),
      .pass_done(pass_done),
      .pass_end(pass_end),
      .wb_done(wb_done),
      .wb_dropped(wb_dropped),
      .inject_taken(inject_taken),
      .scrub_en(scrub_en),
      .wb_en(wb_en),
      .interval(interval),
      .force_after(force_after),
      .init_start(init_start),
      .scrub_start(scrub_start),
      .scrub_end(scrub_end),
      .range_write(range_write),
      .one_pass(one_pass),
      .pass_start(pass_start),
      .inject_armed(inject_armed),
      .inject_lane(inject_lane),
      .inject_mask(inject_mask),
      .irq_uncorrectable(irq_uncorrectable),
      .irq_correctable(irq_correctable),
      .irq_pass(irq_pass)
  );

  // init_active is a flop, so init_done is too.
  assign init_done = ~init_active;

endmodule
