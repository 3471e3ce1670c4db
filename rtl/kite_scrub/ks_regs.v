// kite-scrub registers: APB completer with zero wait states, control, timing,
// scrub range, status, error counts and first-error records, pass and
// write-back counts, the error-injection register and the interrupt flops.
module ks_regs #(
    parameter integer RAM_BYTES_LOG2 = 13,
    parameter integer INIT_ON_RESET  = 1
) (
    input wire clk,
    input wire rst,

    // APB completer.
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    // Registers sit at word offsets: the two byte-address bits are ignored.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [11:0] s_apb_paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [31:0] s_apb_pwdata,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,

    // Data phase and decoded lanes of this cycle.
    input wire                      dphase_valid,
    input wire                      dphase_scrub,
    input wire [RAM_BYTES_LOG2-3:0] dphase_addr,
    input wire [               3:0] rd_lane_ce,
    input wire [               3:0] rd_lane_ue,
    input wire [              19:0] rd_lane_syndrome,

    // Engine state and events of the edge ending this cycle.
    input wire                      init_active,
    input wire                      wb_pending,
    input wire [RAM_BYTES_LOG2-3:0] scrub_addr,
    input wire                      pass_active,
    input wire                      pass_done,
    input wire                      pass_end,
    input wire                      wb_done,
    input wire [               1:0] wb_dropped,
    input wire                      inject_taken,

    // Control to the engine and the data path.
    output wire                      scrub_en,
    output wire                      wb_en,
    output wire [              15:0] interval,
    output wire [              15:0] force_after,
    output wire                      init_start,
    output wire [RAM_BYTES_LOG2-3:0] scrub_start,
    output wire [RAM_BYTES_LOG2-3:0] scrub_end,
    output wire                      range_write,
    output wire                      one_pass,
    output wire                      pass_start,
    output wire                      inject_armed,
    output wire [               1:0] inject_lane,
    output wire [              12:0] inject_mask,

    // Interrupts.
    output wire irq_uncorrectable,
    output wire irq_correctable,
    output wire irq_pass
);
  `include "ks_defs.vh"

  localparam integer AW = RAM_BYTES_LOG2 - 2;
  localparam integer CTRL_W = KS_CTRL_W;
  localparam [AW-1:0] SCRUB_START_RESET = KS_SCRUB_START_RESET[AW-1:0];
  localparam [AW-1:0] SCRUB_END_RESET = {AW{1'b1}};
  localparam integer LANE_W = 2;
  // Wide enough for a count plus the events of one edge before saturation.
  localparam integer SUM_W = KS_COUNT_W + 1;
  localparam [31:0] INIT_ON_RESET_FIELD = (INIT_ON_RESET != 0) ? 32'd1 : 32'd0;
  localparam [31:0] CONFIG_VALUE = (RAM_BYTES_LOG2 << KS_CONFIG_RAM_LSB) |
      (INIT_ON_RESET_FIELD << KS_CONFIG_INIT_ON_RESET_BIT);

  // APB decode. Bits 1..0 of the address are ignored.
  wire                     apb_setup;
  wire                     apb_access;
  wire [             11:0] reg_offset;
  wire                     reg_mapped;
  wire                     apb_wr;
  wire                     wr_ctrl;
  wire                     wr_timing;
  wire                     wr_threshold;
  wire                     wr_status;
  wire                     wr_ce_count;
  wire                     wr_ue_count;
  wire                     wr_pass_count;
  wire                     wr_wb_done;
  wire                     wr_wb_dropped;
  wire                     wr_inject;
  wire                     wr_scrub_start;
  wire                     wr_scrub_end;

  // Control registers, all reset.
  reg  [       CTRL_W-1:0] ctrl_reg;
  wire [       CTRL_W-1:0] ctrl_next;
  reg  [   KS_COUNT_W-1:0] interval_reg;
  wire [   KS_COUNT_W-1:0] interval_next;
  reg  [   KS_COUNT_W-1:0] force_after_reg;
  wire [   KS_COUNT_W-1:0] force_after_next;
  reg  [   KS_COUNT_W-1:0] threshold_reg;
  wire [   KS_COUNT_W-1:0] threshold_next;
  reg                      inject_arm_reg;
  wire                     inject_arm_next;
  reg  [       LANE_W-1:0] inject_lane_reg;
  wire [       LANE_W-1:0] inject_lane_next;
  reg  [    KS_CODE_W-1:0] inject_mask_reg;
  wire [    KS_CODE_W-1:0] inject_mask_next;
  reg  [           AW-1:0] scrub_start_reg;
  wire [           AW-1:0] scrub_start_next;
  reg  [           AW-1:0] scrub_end_reg;
  wire [           AW-1:0] scrub_end_next;

  // Sticky status, write-one-to-clear; an event at the same edge wins.
  reg                      status_ue_reg;
  wire                     status_ue_next;
  reg                      status_ce_reg;
  wire                     status_ce_next;
  reg                      status_threshold_reg;
  wire                     status_threshold_next;
  reg                      status_pass_reg;
  wire                     status_pass_next;
  reg                      status_pass_done_reg;
  wire                     status_pass_done_next;
  wire                     status_ue_kept;
  wire                     status_ce_kept;

  // Saturating counts; a write clears, then this edge's events add.
  reg  [   KS_COUNT_W-1:0] ce_count_reg;
  wire [   KS_COUNT_W-1:0] ce_count_base;
  wire [   KS_COUNT_W-1:0] ce_count_next;
  reg  [   KS_COUNT_W-1:0] ue_count_reg;
  wire [   KS_COUNT_W-1:0] ue_count_base;
  wire [   KS_COUNT_W-1:0] ue_count_next;
  reg  [   KS_COUNT_W-1:0] pass_count_reg;
  wire [   KS_COUNT_W-1:0] pass_count_base;
  wire [   KS_COUNT_W-1:0] pass_count_next;
  reg  [   KS_COUNT_W-1:0] wb_done_count_reg;
  wire [   KS_COUNT_W-1:0] wb_done_count_base;
  wire [   KS_COUNT_W-1:0] wb_done_count_next;
  reg  [   KS_COUNT_W-1:0] wb_dropped_count_reg;
  wire [   KS_COUNT_W-1:0] wb_dropped_count_base;
  wire [   KS_COUNT_W-1:0] wb_dropped_count_next;
  wire [        SUM_W-1:0] ce_count_sum;
  wire [        SUM_W-1:0] ue_count_sum;
  wire [        SUM_W-1:0] pass_count_sum;
  wire [        SUM_W-1:0] wb_done_count_sum;
  wire [        SUM_W-1:0] wb_dropped_count_sum;

  // Error events of this data phase.
  wire [              3:0] ce_lanes;
  wire [              3:0] ue_lanes;
  wire [              2:0] ce_lane_count;
  wire [              2:0] ue_lane_count;
  wire                     ce_event;
  wire                     ue_event;
  wire [   KS_COUNT_W-1:0] threshold_gap;
  wire                     threshold_crossed;
  reg  [       LANE_W-1:0] ce_first_lane;
  reg  [       LANE_W-1:0] ue_first_lane;
  reg  [KS_SYNDROME_W-1:0] ce_first_syndrome;
  reg  [KS_SYNDROME_W-1:0] ue_first_syndrome;

  // First-error records. They are written together with their status bit
  // and read as zero while it is clear, so they need no reset.
  reg  [           AW-1:0] ce_rec_addr_reg;
  reg  [       LANE_W-1:0] ce_rec_lane_reg;
  reg  [KS_SYNDROME_W-1:0] ce_rec_syndrome_reg;
  reg                      ce_rec_source_reg;
  reg  [           AW-1:0] ue_rec_addr_reg;
  reg  [       LANE_W-1:0] ue_rec_lane_reg;
  reg  [KS_SYNDROME_W-1:0] ue_rec_syndrome_reg;
  reg                      ue_rec_source_reg;
  wire                     ce_rec_load;
  wire                     ue_rec_load;

  // Read side.
  reg  [             31:0] read_value;
  wire [             31:0] status_value;
  wire [             31:0] ce_info_value;
  wire [             31:0] ue_info_value;
  reg  [             31:0] prdata_reg;
  wire [             31:0] prdata_next;
  reg                      pslverr_reg;
  wire                     pslverr_next;
  reg                      irq_ue_reg;
  reg                      irq_ce_reg;
  reg                      irq_pass_reg;

  assign apb_setup = s_apb_psel & ~s_apb_penable;
  assign apb_access = s_apb_psel & s_apb_penable;
  assign reg_offset = {s_apb_paddr[11:2], 2'b00};
  assign reg_mapped = (reg_offset <= KS_REG_LAST);
  assign apb_wr = apb_access & s_apb_pwrite;

  assign wr_ctrl = apb_wr & (reg_offset == KS_REG_CTRL);
  assign wr_timing = apb_wr & (reg_offset == KS_REG_TIMING);
  assign wr_threshold = apb_wr & (reg_offset == KS_REG_CE_THRESHOLD);
  assign wr_status = apb_wr & (reg_offset == KS_REG_STATUS);
  assign wr_ce_count = apb_wr & (reg_offset == KS_REG_CE_COUNT);
  assign wr_ue_count = apb_wr & (reg_offset == KS_REG_UE_COUNT);
  assign wr_pass_count = apb_wr & (reg_offset == KS_REG_PASS_COUNT);
  assign wr_wb_done = apb_wr & (reg_offset == KS_REG_WB_DONE);
  assign wr_wb_dropped = apb_wr & (reg_offset == KS_REG_WB_DROPPED);
  assign wr_inject = apb_wr & (reg_offset == KS_REG_INJECT);
  assign wr_scrub_start = apb_wr & (reg_offset == KS_REG_SCRUB_START);
  assign wr_scrub_end = apb_wr & (reg_offset == KS_REG_SCRUB_END);

  // Control, timing and injection.
  assign ctrl_next = wr_ctrl ? s_apb_pwdata[CTRL_W-1:0] : ctrl_reg;
  assign init_start = wr_ctrl & s_apb_pwdata[KS_CTRL_INIT_BIT];
  // A pass command needs one-pass mode in the same write; PASS_START with
  // ONE_PASS 0 only selects continuous mode.
  assign pass_start = wr_ctrl & s_apb_pwdata[KS_CTRL_PASS_START_BIT] &
      s_apb_pwdata[KS_CTRL_ONE_PASS_BIT];
  // The range holds word addresses: bits from AW up are not stored.
  assign scrub_start_next = wr_scrub_start ? s_apb_pwdata[AW-1:0] : scrub_start_reg;
  assign scrub_end_next = wr_scrub_end ? s_apb_pwdata[AW-1:0] : scrub_end_reg;
  assign range_write = wr_scrub_start | wr_scrub_end;
  assign interval_next = wr_timing ? s_apb_pwdata[KS_TIMING_INTERVAL_LSB+:KS_COUNT_W] :
      interval_reg;
  assign force_after_next = wr_timing ? s_apb_pwdata[KS_TIMING_FORCE_AFTER_LSB+:KS_COUNT_W] :
      force_after_reg;
  assign threshold_next = wr_threshold ? s_apb_pwdata[KS_COUNT_W-1:0] : threshold_reg;
  // The write that takes the errors clears ARM unless software rewrites it
  // at the same edge.
  assign inject_arm_next = wr_inject ? s_apb_pwdata[KS_INJECT_ARM_BIT] :
      (inject_taken ? 1'b0 : inject_arm_reg);
  assign inject_lane_next = wr_inject ? s_apb_pwdata[KS_INJECT_LANE_LSB+:LANE_W] : inject_lane_reg;
  assign inject_mask_next = wr_inject ? s_apb_pwdata[KS_INJECT_MASK_LSB+:KS_CODE_W] :
      inject_mask_reg;

  // Error events: every lane of every data phase counts.
  assign ce_lanes = dphase_valid ? rd_lane_ce : 4'b0000;
  assign ue_lanes = dphase_valid ? rd_lane_ue : 4'b0000;
  assign ce_lane_count = {2'b00, ce_lanes[0]} + {2'b00, ce_lanes[1]} + {2'b00, ce_lanes[2]} +
      {2'b00, ce_lanes[3]};
  assign ue_lane_count = {2'b00, ue_lanes[0]} + {2'b00, ue_lanes[1]} + {2'b00, ue_lanes[2]} +
      {2'b00, ue_lanes[3]};
  assign ce_event = (ce_lanes != 4'b0000);
  assign ue_event = (ue_lanes != 4'b0000);

  // The record names the lowest lane of its class.
  always @(*) begin
    if (ce_lanes[0]) ce_first_lane = 2'd0;
    else if (ce_lanes[1]) ce_first_lane = 2'd1;
    else if (ce_lanes[2]) ce_first_lane = 2'd2;
    else ce_first_lane = 2'd3;
    if (ue_lanes[0]) ue_first_lane = 2'd0;
    else if (ue_lanes[1]) ue_first_lane = 2'd1;
    else if (ue_lanes[2]) ue_first_lane = 2'd2;
    else ue_first_lane = 2'd3;
  end

  always @(*) begin
    case (ce_first_lane)
      2'd0: ce_first_syndrome = rd_lane_syndrome[0*KS_SYNDROME_W+:KS_SYNDROME_W];
      2'd1: ce_first_syndrome = rd_lane_syndrome[1*KS_SYNDROME_W+:KS_SYNDROME_W];
      2'd2: ce_first_syndrome = rd_lane_syndrome[2*KS_SYNDROME_W+:KS_SYNDROME_W];
      default: ce_first_syndrome = rd_lane_syndrome[3*KS_SYNDROME_W+:KS_SYNDROME_W];
    endcase
    case (ue_first_lane)
      2'd0: ue_first_syndrome = rd_lane_syndrome[0*KS_SYNDROME_W+:KS_SYNDROME_W];
      2'd1: ue_first_syndrome = rd_lane_syndrome[1*KS_SYNDROME_W+:KS_SYNDROME_W];
      2'd2: ue_first_syndrome = rd_lane_syndrome[2*KS_SYNDROME_W+:KS_SYNDROME_W];
      default: ue_first_syndrome = rd_lane_syndrome[3*KS_SYNDROME_W+:KS_SYNDROME_W];
    endcase
  end

  // Counts: the write of this cycle acts first, then the events.
  assign ce_count_base = wr_ce_count ? {KS_COUNT_W{1'b0}} : ce_count_reg;
  assign ue_count_base = wr_ue_count ? {KS_COUNT_W{1'b0}} : ue_count_reg;
  assign pass_count_base = wr_pass_count ? {KS_COUNT_W{1'b0}} : pass_count_reg;
  assign wb_done_count_base = wr_wb_done ? {KS_COUNT_W{1'b0}} : wb_done_count_reg;
  assign wb_dropped_count_base = wr_wb_dropped ? {KS_COUNT_W{1'b0}} : wb_dropped_count_reg;

  assign ce_count_sum = {1'b0, ce_count_base} + {{(SUM_W - 3) {1'b0}}, ce_lane_count};
  assign ue_count_sum = {1'b0, ue_count_base} + {{(SUM_W - 3) {1'b0}}, ue_lane_count};
  assign pass_count_sum = {1'b0, pass_count_base} + {{(SUM_W - 1) {1'b0}}, pass_done};
  assign wb_done_count_sum = {1'b0, wb_done_count_base} + {{(SUM_W - 1) {1'b0}}, wb_done};
  assign wb_dropped_count_sum = {1'b0, wb_dropped_count_base} + {{(SUM_W - 2) {1'b0}}, wb_dropped};

  assign ce_count_next = ce_count_sum[KS_COUNT_W] ? KS_COUNT_MAX : ce_count_sum[KS_COUNT_W-1:0];
  assign ue_count_next = ue_count_sum[KS_COUNT_W] ? KS_COUNT_MAX : ue_count_sum[KS_COUNT_W-1:0];
  assign pass_count_next = pass_count_sum[KS_COUNT_W] ? KS_COUNT_MAX :
      pass_count_sum[KS_COUNT_W-1:0];
  assign wb_done_count_next = wb_done_count_sum[KS_COUNT_W] ? KS_COUNT_MAX :
      wb_done_count_sum[KS_COUNT_W-1:0];
  assign wb_dropped_count_next = wb_dropped_count_sum[KS_COUNT_W] ? KS_COUNT_MAX :
      wb_dropped_count_sum[KS_COUNT_W-1:0];

  // The threshold fires once, at the edge where the count crosses it: the
  // count before the events is below the threshold and at most this edge's
  // lane count short of it. Saturation cannot hide a crossing, as the
  // threshold is at most the saturated value. The distance comes from
  // registers alone, so the late read data meets only a 3-bit compare.
  assign threshold_gap = threshold_reg - ce_count_reg;
  assign threshold_crossed = (threshold_reg != {KS_COUNT_W{1'b0}}) & (wr_ce_count ?
      (threshold_reg <= {{(KS_COUNT_W - 3) {1'b0}}, ce_lane_count}) :
      ((ce_count_reg < threshold_reg) &
      (threshold_gap <= {{(KS_COUNT_W - 3) {1'b0}}, ce_lane_count})));

  // Status: clear by write-one first, then set by this edge's events.
  assign status_ue_kept = status_ue_reg & ~(wr_status & s_apb_pwdata[KS_STATUS_UE_BIT]);
  assign status_ce_kept = status_ce_reg & ~(wr_status & s_apb_pwdata[KS_STATUS_CE_BIT]);
  assign status_ue_next = status_ue_kept | ue_event;
  assign status_ce_next = status_ce_kept | ce_event;
  assign status_threshold_next = (status_threshold_reg &
      ~(wr_status & s_apb_pwdata[KS_STATUS_CE_THRESHOLD_BIT])) | threshold_crossed;
  assign status_pass_next = (status_pass_reg & ~(wr_status & s_apb_pwdata[KS_STATUS_PASS_BIT])) |
      pass_done;
  assign status_pass_done_next = (status_pass_done_reg &
      ~(wr_status & s_apb_pwdata[KS_STATUS_PASS_DONE_BIT])) | pass_end;

  // A record is taken by the first error while its status bit is clear.
  assign ce_rec_load = ce_event & ~status_ce_kept;
  assign ue_rec_load = ue_event & ~status_ue_kept;

  always @(posedge clk) begin
    if (rst) begin
      ctrl_reg <= KS_CTRL_RESET;
      interval_reg <= KS_INTERVAL_RESET;
      force_after_reg <= KS_FORCE_AFTER_RESET;
      threshold_reg <= {KS_COUNT_W{1'b0}};
      inject_arm_reg <= 1'b0;
      inject_lane_reg <= {LANE_W{1'b0}};
      inject_mask_reg <= {KS_CODE_W{1'b0}};
      scrub_start_reg <= SCRUB_START_RESET;
      scrub_end_reg <= SCRUB_END_RESET;
      status_ue_reg <= 1'b0;
      status_ce_reg <= 1'b0;
      status_threshold_reg <= 1'b0;
      status_pass_reg <= 1'b0;
      status_pass_done_reg <= 1'b0;
      ce_count_reg <= {KS_COUNT_W{1'b0}};
      ue_count_reg <= {KS_COUNT_W{1'b0}};
      pass_count_reg <= {KS_COUNT_W{1'b0}};
      wb_done_count_reg <= {KS_COUNT_W{1'b0}};
      wb_dropped_count_reg <= {KS_COUNT_W{1'b0}};
      prdata_reg <= 32'd0;
      pslverr_reg <= 1'b0;
      irq_ue_reg <= 1'b0;
      irq_ce_reg <= 1'b0;
      irq_pass_reg <= 1'b0;
    end else begin
      ctrl_reg <= ctrl_next;
      interval_reg <= interval_next;
      force_after_reg <= force_after_next;
      threshold_reg <= threshold_next;
      inject_arm_reg <= inject_arm_next;
      inject_lane_reg <= inject_lane_next;
      inject_mask_reg <= inject_mask_next;
      scrub_start_reg <= scrub_start_next;
      scrub_end_reg <= scrub_end_next;
      status_ue_reg <= status_ue_next;
      status_ce_reg <= status_ce_next;
      status_threshold_reg <= status_threshold_next;
      status_pass_reg <= status_pass_next;
      status_pass_done_reg <= status_pass_done_next;
      ce_count_reg <= ce_count_next;
      ue_count_reg <= ue_count_next;
      pass_count_reg <= pass_count_next;
      wb_done_count_reg <= wb_done_count_next;
      wb_dropped_count_reg <= wb_dropped_count_next;
      prdata_reg <= prdata_next;
      pslverr_reg <= pslverr_next;
      // Interrupt levels follow the registered status and enables.
      irq_ue_reg <= ctrl_reg[KS_CTRL_UE_IRQ_EN_BIT] & status_ue_reg;
      irq_ce_reg <= ctrl_reg[KS_CTRL_CE_IRQ_EN_BIT] & status_threshold_reg;
      irq_pass_reg <= ctrl_reg[KS_CTRL_PASS_IRQ_EN_BIT] & status_pass_done_reg;
    end
  end

  always @(posedge clk) begin
    if (ce_rec_load) begin
      ce_rec_addr_reg <= dphase_addr;
      ce_rec_lane_reg <= ce_first_lane;
      ce_rec_syndrome_reg <= ce_first_syndrome;
      ce_rec_source_reg <= dphase_scrub;
    end
    if (ue_rec_load) begin
      ue_rec_addr_reg <= dphase_addr;
      ue_rec_lane_reg <= ue_first_lane;
      ue_rec_syndrome_reg <= ue_first_syndrome;
      ue_rec_source_reg <= dphase_scrub;
    end
  end

  // Read values.
  assign status_value = ({31'd0, status_ue_reg} << KS_STATUS_UE_BIT) |
      ({31'd0, status_ce_reg} << KS_STATUS_CE_BIT) |
      ({31'd0, status_threshold_reg} << KS_STATUS_CE_THRESHOLD_BIT) |
      ({31'd0, status_pass_reg} << KS_STATUS_PASS_BIT) |
      ({31'd0, status_pass_done_reg} << KS_STATUS_PASS_DONE_BIT) |
      ({31'd0, init_active} << KS_STATUS_INIT_BUSY_BIT) |
      ({31'd0, wb_pending} << KS_STATUS_WB_PENDING_BIT) |
      ({31'd0, pass_active} << KS_STATUS_PASS_BUSY_BIT);
  assign ce_info_value = status_ce_reg ? (({30'd0, ce_rec_lane_reg} << KS_INFO_LANE_LSB) |
      ({27'd0, ce_rec_syndrome_reg} << KS_INFO_SYNDROME_LSB) |
      ({31'd0, ce_rec_source_reg} << KS_INFO_SOURCE_BIT)) : 32'd0;
  assign ue_info_value = status_ue_reg ? (({30'd0, ue_rec_lane_reg} << KS_INFO_LANE_LSB) |
      ({27'd0, ue_rec_syndrome_reg} << KS_INFO_SYNDROME_LSB) |
      ({31'd0, ue_rec_source_reg} << KS_INFO_SOURCE_BIT)) : 32'd0;

  always @(*) begin
    case (reg_offset)
      KS_REG_ID: read_value = KS_ID_VALUE;
      KS_REG_CONFIG: read_value = CONFIG_VALUE;
      KS_REG_CTRL: read_value = {{(32 - CTRL_W) {1'b0}}, ctrl_reg};
      KS_REG_TIMING: read_value = {force_after_reg, interval_reg};
      KS_REG_CE_THRESHOLD: read_value = {16'd0, threshold_reg};
      KS_REG_STATUS: read_value = status_value;
      KS_REG_CE_COUNT: read_value = {16'd0, ce_count_reg};
      KS_REG_UE_COUNT: read_value = {16'd0, ue_count_reg};
      KS_REG_CE_ADDR: read_value = status_ce_reg ? {{(32 - AW) {1'b0}}, ce_rec_addr_reg} : 32'd0;
      KS_REG_CE_INFO: read_value = ce_info_value;
      KS_REG_UE_ADDR: read_value = status_ue_reg ? {{(32 - AW) {1'b0}}, ue_rec_addr_reg} : 32'd0;
      KS_REG_UE_INFO: read_value = ue_info_value;
      KS_REG_PASS_COUNT: read_value = {16'd0, pass_count_reg};
      KS_REG_SCRUB_ADDR: read_value = {{(32 - AW) {1'b0}}, scrub_addr};
      KS_REG_WB_DONE: read_value = {16'd0, wb_done_count_reg};
      KS_REG_WB_DROPPED: read_value = {16'd0, wb_dropped_count_reg};
      KS_REG_INJECT:
      read_value = ({31'd0, inject_arm_reg} << KS_INJECT_ARM_BIT) |
          ({30'd0, inject_lane_reg} << KS_INJECT_LANE_LSB) |
          ({19'd0, inject_mask_reg} << KS_INJECT_MASK_LSB);
      KS_REG_SCRUB_START: read_value = {{(32 - AW) {1'b0}}, scrub_start_reg};
      KS_REG_SCRUB_END: read_value = {{(32 - AW) {1'b0}}, scrub_end_reg};
      default: read_value = 32'd0;
    endcase
  end

  // The setup phase registers the answer, so the access phase sees it from a
  // flop; every other cycle answers zero.
  assign prdata_next = (apb_setup & ~s_apb_pwrite & reg_mapped) ? read_value : 32'd0;
  assign pslverr_next = apb_setup & ~reg_mapped;

  assign s_apb_prdata = prdata_reg;
  assign s_apb_pready = 1'b1;
  assign s_apb_pslverr = pslverr_reg;

  assign scrub_en = ctrl_reg[KS_CTRL_SCRUB_EN_BIT];
  assign wb_en = ctrl_reg[KS_CTRL_WB_EN_BIT];
  assign interval = interval_reg;
  assign force_after = force_after_reg;
  assign scrub_start = scrub_start_reg;
  assign scrub_end = scrub_end_reg;
  assign one_pass = ctrl_reg[KS_CTRL_ONE_PASS_BIT];
  assign inject_armed = inject_arm_reg;
  assign inject_lane = inject_lane_reg;
  assign inject_mask = inject_mask_reg;
  assign irq_uncorrectable = irq_ue_reg;
  assign irq_correctable = irq_ce_reg;
  assign irq_pass = irq_pass_reg;

endmodule
