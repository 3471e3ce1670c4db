// Register window of the bring-up port: identity and configuration, fault
// logger (first fault, sticky status, count, longest wait), trace control and
// read-out, write-protect windows, watchpoints, timeout limit and event counters.
module kg_regs #(
    parameter integer ADDR_W = 30,
    parameter integer RAM_BYTES_LOG2 = 13,
    parameter integer TIMEOUT = 256,
    parameter integer TRACE_DEPTH = 32,
    parameter integer PROTECT_TOP = 0
) (
    input wire clk,
    input wire rst,
    input wire reg_valid,
    input wire reg_write,
    input wire [7:0] reg_offset,
    input wire [31:0] reg_wdata,
    input wire [38:0] fev_a,
    input wire [38:0] fev_w,
    input wire [38:0] fev_b,
    input wire rec_valid,
    input wire [8:0] rec_wait,
    input wire protect_armed,
    input wire [31:0] cycle_count,
    input wire trace_frozen,
    input wire trace_triggered,
    input wire [$clog2(TRACE_DEPTH+1)-1:0] trace_count,
    input wire [31:0] trace_rd_data,
    input wire [1:0] watch_hit,
    input wire [8:0] timeout_limit,
    input wire [159:0] event_count,
    output wire [31:0] reg_rdata,
    output wire reg_decode_err,
    output wire fault,
    output wire [2:0] fault_code,
    output wire [7:0] fault_mask,
    output wire trace_rearm,
    output wire trace_freeze,
    output wire [$clog2(TRACE_DEPTH)-1:0] trace_rd_index,
    output wire [1:0] trace_rd_word,
    output wire [2:0] trace_filter,
    output wire [$clog2(TRACE_DEPTH)-1:0] trace_post,
    output wire [1:0] win_enable,
    output wire [2*(RAM_BYTES_LOG2-1)-1:0] win_base,
    output wire [2*(RAM_BYTES_LOG2-1)-1:0] win_limit,
    output wire [9:0] watch_ctrl,
    output wire [2*ADDR_W-1:0] watch_addr,
    output wire [2*ADDR_W-1:0] watch_amask,
    output wire [63:0] watch_data,
    output wire [63:0] watch_dmask,
    output wire timeout_wr,
    output wire [31:0] timeout_wdata,
    output wire [4:0] event_clear
);
  `include "kg_defs.vh"

  localparam integer TIW = $clog2(TRACE_DEPTH);
  localparam integer TCW = $clog2(TRACE_DEPTH + 1);
  localparam integer CODE_W = KG_FEV_VALID_BIT - KG_FEV_CODE_LSB;
  localparam integer FEV_ADDR_W = KG_FEV_OWNER_BIT - KG_FEV_ADDR_LSB;
  localparam integer FEV_WE_W = KG_FEV_ADDR_LSB - KG_FEV_WE_LSB;
  // Status and mask bits are indexed by fault code, PROTOCOL up to WATCH.
  // The shared codes and control bit positions are sized to their fields;
  // widening them to integer bit indices loses nothing.
  /* verilator lint_off WIDTHEXPAND */
  localparam integer CODE_LO = KG_FAULT_PROTOCOL;
  localparam integer CODE_HI = KG_FAULT_WATCH;
  localparam integer TRACE_CTRL_REARM_BIT = KG_TRACE_CTRL_REARM_BIT;
  localparam integer TRACE_CTRL_FREEZE_BIT = KG_TRACE_CTRL_FREEZE_BIT;
  /* verilator lint_on WIDTHEXPAND */
  localparam integer COUNT_W = 16;

  // Register field layouts, as in the register table of the specification.
  localparam integer STATUS_FAULT_BIT = 0;
  localparam integer INFO_CODE_LSB = 0;
  localparam integer INFO_OWNER_BIT = 3;
  localparam integer INFO_WE_LSB = 4;
  localparam integer CONFIG0_RAM_LSB = 8;
  localparam integer CONFIG0_DEPTH_LSB = 16;
  localparam integer PROTECT_ARMED_BIT = 31;
  localparam integer PROTECT_TOP_W = 31;
  localparam integer TRACE_CTRL_FROZEN_BIT = 0;
  localparam integer TRACE_CTRL_COUNT_LSB = 8;
  localparam integer REG_OFFSET_W = 8;
  localparam integer MASK_W = 8;
  // A trace offset above the base is entry index and word, four words an entry.
  localparam integer TRACE_WORD_W = 2;
  localparam integer TRACE_INDEX_FIELD_W = REG_OFFSET_W - TRACE_WORD_W;
  localparam integer RAM_WORDS_W = RAM_BYTES_LOG2 - 2;
  localparam integer WBW = RAM_WORDS_W + 1;
  localparam integer WCW = KG_WATCH_CTRL_W;
  localparam integer FILTER_W = 3;
  localparam integer WIN_CTRL_W = 2;

  localparam [31:0] CONFIG0_VALUE = (TRACE_DEPTH << CONFIG0_DEPTH_LSB) |
      (RAM_BYTES_LOG2 << CONFIG0_RAM_LSB) | ADDR_W;
  localparam [31:0] CONFIG1_VALUE = TIMEOUT;
  localparam [31:0] PROTECT_TOP_VALUE = PROTECT_TOP;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};
  localparam [TRACE_INDEX_FIELD_W-1:0] TRACE_ENTRIES = TRACE_DEPTH[TRACE_INDEX_FIELD_W-1:0];

  // Control and status state, all reset.
  reg fault_reg;
  reg fault_next;
  reg [CODE_W-1:0] fault_code_reg;
  reg [CODE_W-1:0] fault_code_next;
  reg [CODE_HI:CODE_LO] sticky_reg;
  reg [CODE_HI:CODE_LO] sticky_next;
  reg [COUNT_W-1:0] fault_count_reg;
  reg [COUNT_W-1:0] fault_count_next;
  reg [KG_REC_WAIT_W-1:0] max_wait_reg;
  reg [KG_REC_WAIT_W-1:0] max_wait_next;
  reg [CODE_HI:CODE_LO] mask_reg;
  reg [CODE_HI:CODE_LO] mask_next;

  // Run-time configuration, all reset: trace filter and post-trigger count,
  // write-protect windows (with their locks), watchpoints and watch status.
  reg [FILTER_W-1:0] trace_filter_reg;
  reg [TIW-1:0] trace_post_reg;
  // The window and watchpoint registers live in g_unit below, one set per
  // window and watchpoint; these buses gather them for the read-back.
  wire [2*WIN_CTRL_W-1:0] win_ctrl_bus;
  reg [1:0] watch_status_reg;
  wire [1:0] watch_status_next;

  // First-fault record: data, read as zero while fault is clear.
  reg ff_owner_reg;
  reg ff_owner_next;
  reg [FEV_WE_W-1:0] ff_we_reg;
  reg [FEV_WE_W-1:0] ff_we_next;
  reg [FEV_ADDR_W-1:0] ff_addr_reg;
  reg [FEV_ADDR_W-1:0] ff_addr_next;
  reg [31:0] ff_time_reg;
  reg [31:0] ff_time_next;

  wire [MASK_W-1:0] mask_by_code;
  wire fev_a_reported;
  wire fev_b_reported;
  wire [CODE_W-1:0] fev_a_code;
  wire [CODE_W-1:0] fev_b_code;
  wire [REG_OFFSET_W-1:0] trace_rel;
  wire trace_hit;
  wire reg_wr;
  wire wr_fault_status;
  wire wr_fault_count;
  wire wr_max_wait;
  wire wr_fault_mask;
  wire wr_trace_ctrl;
  wire fev_w_reported;
  wire [CODE_W-1:0] fev_w_code;
  wire wr_trace_cfg;
  wire wr_watch_status;
  wire [1:0] wr_win_ctrl;
  wire [1:0] wr_win_base;
  wire [1:0] wr_win_limit;
  wire [1:0] wr_watch_ctrl;
  wire [1:0] wr_watch_addr;
  wire [1:0] wr_watch_amask;
  wire [1:0] wr_watch_data;
  wire [1:0] wr_watch_dmask;
  wire [1:0] win_locked;
  wire [COUNT_W+1:0] fault_count_sum;
  reg [31:0] read_value;
  reg offset_mapped;

  assign mask_by_code = {{(MASK_W - CODE_HI - 1) {1'b0}}, mask_reg, {CODE_LO{1'b0}}};

  // Trace entries start at the trace base, four words per entry; entries at or
  // above TRACE_DEPTH are unmapped.
  assign trace_rel = reg_offset - KG_REG_TRACE_BASE;
  assign trace_hit = (reg_offset >= KG_REG_TRACE_BASE) &
      (trace_rel[TRACE_WORD_W+:TRACE_INDEX_FIELD_W] < TRACE_ENTRIES);
  assign trace_rd_index = trace_rel[TRACE_WORD_W+:TIW];
  assign trace_rd_word = trace_rel[TRACE_WORD_W-1:0];

  always @* begin
    offset_mapped = 1'b1;
    read_value = 32'd0;
    case (reg_offset)
      KG_REG_ID: read_value = KG_ID_VALUE;
      KG_REG_CONFIG0: read_value = CONFIG0_VALUE;
      KG_REG_CONFIG1: read_value = CONFIG1_VALUE;
      KG_REG_PROTECT: begin
        read_value[PROTECT_TOP_W-1:0] = PROTECT_TOP_VALUE[PROTECT_TOP_W-1:0];
        read_value[PROTECT_ARMED_BIT] = protect_armed;
      end
      KG_REG_FAULT_STATUS: begin
        read_value[STATUS_FAULT_BIT] = fault_reg;
        read_value[CODE_HI:CODE_LO]  = sticky_reg;
      end
      KG_REG_FAULT_INFO: begin
        if (fault_reg) begin
          read_value[INFO_CODE_LSB+:CODE_W] = fault_code_reg;
          read_value[INFO_OWNER_BIT] = ff_owner_reg;
          read_value[INFO_WE_LSB+:FEV_WE_W] = ff_we_reg;
        end
      end
      KG_REG_FAULT_ADDR: begin
        if (fault_reg) begin
          read_value[FEV_ADDR_W-1:0] = ff_addr_reg;
        end
      end
      KG_REG_FAULT_TIME: begin
        if (fault_reg) begin
          read_value = ff_time_reg;
        end
      end
      KG_REG_FAULT_COUNT: read_value[COUNT_W-1:0] = fault_count_reg;
      KG_REG_MAX_WAIT: read_value[KG_REC_WAIT_W-1:0] = max_wait_reg;
      KG_REG_FAULT_MASK: read_value[MASK_W-1:0] = mask_by_code;
      KG_REG_TRACE_CTRL: begin
        read_value[TRACE_CTRL_FROZEN_BIT] = trace_frozen;
        read_value[KG_TRACE_CTRL_TRIGGERED_BIT] = trace_triggered;
        read_value[TRACE_CTRL_COUNT_LSB+:TCW] = trace_count;
      end
      KG_REG_CYCLE: read_value = cycle_count;
      KG_REG_CONFIG2: read_value = KG_CONFIG2_VALUE;
      KG_REG_TIMEOUT_LIMIT: read_value[KG_TIMEOUT_LIMIT_W-1:0] = timeout_limit;
      KG_REG_TRACE_CFG: begin
        read_value[KG_TRACE_CFG_MODE_LSB+:FILTER_W] = trace_filter_reg;
        read_value[KG_TRACE_CFG_POST_LSB+:TIW] = trace_post_reg;
      end
      KG_REG_WIN0_CTRL: read_value[WIN_CTRL_W-1:0] = win_ctrl_bus[0+:WIN_CTRL_W];
      KG_REG_WIN0_BASE: read_value[WBW-1:0] = win_base[0+:WBW];
      KG_REG_WIN0_LIMIT: read_value[WBW-1:0] = win_limit[0+:WBW];
      KG_REG_WIN1_CTRL: read_value[WIN_CTRL_W-1:0] = win_ctrl_bus[WIN_CTRL_W+:WIN_CTRL_W];
      KG_REG_WIN1_BASE: read_value[WBW-1:0] = win_base[WBW+:WBW];
      KG_REG_WIN1_LIMIT: read_value[WBW-1:0] = win_limit[WBW+:WBW];
      KG_REG_WATCH0_CTRL: read_value[WCW-1:0] = watch_ctrl[0+:WCW];
      KG_REG_WATCH0_ADDR: read_value[ADDR_W-1:0] = watch_addr[0+:ADDR_W];
      KG_REG_WATCH0_AMASK: read_value[ADDR_W-1:0] = watch_amask[0+:ADDR_W];
      KG_REG_WATCH0_DATA: read_value = watch_data[0+:32];
      KG_REG_WATCH0_DMASK: read_value = watch_dmask[0+:32];
      KG_REG_WATCH1_CTRL: read_value[WCW-1:0] = watch_ctrl[WCW+:WCW];
      KG_REG_WATCH1_ADDR: read_value[ADDR_W-1:0] = watch_addr[ADDR_W+:ADDR_W];
      KG_REG_WATCH1_AMASK: read_value[ADDR_W-1:0] = watch_amask[ADDR_W+:ADDR_W];
      KG_REG_WATCH1_DATA: read_value = watch_data[32+:32];
      KG_REG_WATCH1_DMASK: read_value = watch_dmask[32+:32];
      KG_REG_WATCH_STATUS: read_value[1:0] = watch_status_reg;
      KG_REG_CNT_CORE_GRANT: read_value = event_count[KG_CNT_CORE_GRANT*KG_CNT_W+:KG_CNT_W];
      KG_REG_CNT_CORE_PAUSE: read_value = event_count[KG_CNT_CORE_PAUSE*KG_CNT_W+:KG_CNT_W];
      KG_REG_CNT_DBG_ACCESS: read_value = event_count[KG_CNT_DBG_ACCESS*KG_CNT_W+:KG_CNT_W];
      KG_REG_CNT_ABORT: read_value = event_count[KG_CNT_ABORT*KG_CNT_W+:KG_CNT_W];
      KG_REG_CNT_BLOCKED: read_value = event_count[KG_CNT_BLOCKED*KG_CNT_W+:KG_CNT_W];
      default: begin
        if (trace_hit) begin
          read_value = trace_rd_data;
        end else begin
          offset_mapped = 1'b0;
        end
      end
    endcase
  end

  assign reg_rdata = reg_valid ? read_value : 32'd0;
  assign reg_decode_err = reg_valid & ~offset_mapped;

  assign reg_wr = reg_valid & reg_write;
  assign wr_fault_status = reg_wr & (reg_offset == KG_REG_FAULT_STATUS);
  assign wr_fault_count = reg_wr & (reg_offset == KG_REG_FAULT_COUNT);
  assign wr_max_wait = reg_wr & (reg_offset == KG_REG_MAX_WAIT);
  assign wr_fault_mask = reg_wr & (reg_offset == KG_REG_FAULT_MASK);
  assign wr_trace_ctrl = reg_wr & (reg_offset == KG_REG_TRACE_CTRL);
  assign wr_trace_cfg = reg_wr & (reg_offset == KG_REG_TRACE_CFG);
  assign wr_watch_status = reg_wr & (reg_offset == KG_REG_WATCH_STATUS);

  // A locked window ignores writes to all three of its registers until reset.
  genvar unit;
  generate
    for (unit = 0; unit < 2; unit = unit + 1) begin : g_unit
      assign win_locked[unit] = win_ctrl_bus[unit*WIN_CTRL_W+KG_WIN_CTRL_LOCK_BIT];
      assign wr_win_ctrl[unit] = reg_wr & ~win_locked[unit] &
          (reg_offset == KG_REG_WIN0_CTRL + unit * KG_REG_WIN_STRIDE);
      assign wr_win_base[unit] = reg_wr & ~win_locked[unit] &
          (reg_offset == KG_REG_WIN0_BASE + unit * KG_REG_WIN_STRIDE);
      assign wr_win_limit[unit] = reg_wr & ~win_locked[unit] &
          (reg_offset == KG_REG_WIN0_LIMIT + unit * KG_REG_WIN_STRIDE);
      assign wr_watch_ctrl[unit] = reg_wr &
          (reg_offset == KG_REG_WATCH0_CTRL + unit * KG_REG_WATCH_STRIDE);
      assign wr_watch_addr[unit] = reg_wr &
          (reg_offset == KG_REG_WATCH0_ADDR + unit * KG_REG_WATCH_STRIDE);
      assign wr_watch_amask[unit] = reg_wr &
          (reg_offset == KG_REG_WATCH0_AMASK + unit * KG_REG_WATCH_STRIDE);
      assign wr_watch_data[unit] = reg_wr &
          (reg_offset == KG_REG_WATCH0_DATA + unit * KG_REG_WATCH_STRIDE);
      assign wr_watch_dmask[unit] = reg_wr &
          (reg_offset == KG_REG_WATCH0_DMASK + unit * KG_REG_WATCH_STRIDE);

      reg [WIN_CTRL_W-1:0] win_ctrl_reg;
      reg [WBW-1:0] win_base_reg;
      reg [WBW-1:0] win_limit_reg;
      reg [WCW-1:0] watch_ctrl_reg;
      reg [ADDR_W-1:0] watch_addr_reg;
      reg [ADDR_W-1:0] watch_amask_reg;
      reg [31:0] watch_data_reg;
      reg [31:0] watch_dmask_reg;

      always @(posedge clk) begin
        if (rst) begin
          win_ctrl_reg <= {WIN_CTRL_W{1'b0}};
          win_base_reg <= {WBW{1'b0}};
          win_limit_reg <= {WBW{1'b0}};
          watch_ctrl_reg <= {WCW{1'b0}};
          watch_addr_reg <= {ADDR_W{1'b0}};
          watch_amask_reg <= {ADDR_W{1'b0}};
          watch_data_reg <= 32'd0;
          watch_dmask_reg <= 32'd0;
        end else begin
          if (wr_win_ctrl[unit]) begin
            win_ctrl_reg <= reg_wdata[WIN_CTRL_W-1:0];
          end
          if (wr_win_base[unit]) begin
            win_base_reg <= reg_wdata[WBW-1:0];
          end
          if (wr_win_limit[unit]) begin
            win_limit_reg <= reg_wdata[WBW-1:0];
          end
          if (wr_watch_ctrl[unit]) begin
            watch_ctrl_reg <= reg_wdata[WCW-1:0];
          end
          if (wr_watch_addr[unit]) begin
            watch_addr_reg <= reg_wdata[ADDR_W-1:0];
          end
          if (wr_watch_amask[unit]) begin
            watch_amask_reg <= reg_wdata[ADDR_W-1:0];
          end
          if (wr_watch_data[unit]) begin
            watch_data_reg <= reg_wdata;
          end
          if (wr_watch_dmask[unit]) begin
            watch_dmask_reg <= reg_wdata;
          end
        end
      end

      assign win_ctrl_bus[unit*WIN_CTRL_W+:WIN_CTRL_W] = win_ctrl_reg;
      assign win_enable[unit] = win_ctrl_reg[KG_WIN_CTRL_ENABLE_BIT];
      assign win_base[unit*WBW+:WBW] = win_base_reg;
      assign win_limit[unit*WBW+:WBW] = win_limit_reg;
      assign watch_ctrl[unit*WCW+:WCW] = watch_ctrl_reg;
      assign watch_addr[unit*ADDR_W+:ADDR_W] = watch_addr_reg;
      assign watch_amask[unit*ADDR_W+:ADDR_W] = watch_amask_reg;
      assign watch_data[unit*32+:32] = watch_data_reg;
      assign watch_dmask[unit*32+:32] = watch_dmask_reg;
    end
  endgenerate

  assign trace_rearm = wr_trace_ctrl & reg_wdata[TRACE_CTRL_REARM_BIT];
  assign trace_freeze = wr_trace_ctrl & reg_wdata[TRACE_CTRL_FREEZE_BIT];
  assign trace_filter = trace_filter_reg;
  assign trace_post = trace_post_reg;

  // The watchdog owns the limit and its legality check; this block decodes only.
  assign timeout_wr = reg_wr & (reg_offset == KG_REG_TIMEOUT_LIMIT);
  assign timeout_wdata = reg_wdata;

  assign event_clear[KG_CNT_CORE_GRANT] = reg_wr & (reg_offset == KG_REG_CNT_CORE_GRANT);
  assign event_clear[KG_CNT_CORE_PAUSE] = reg_wr & (reg_offset == KG_REG_CNT_CORE_PAUSE);
  assign event_clear[KG_CNT_DBG_ACCESS] = reg_wr & (reg_offset == KG_REG_CNT_DBG_ACCESS);
  assign event_clear[KG_CNT_ABORT] = reg_wr & (reg_offset == KG_REG_CNT_ABORT);
  assign event_clear[KG_CNT_BLOCKED] = reg_wr & (reg_offset == KG_REG_CNT_BLOCKED);

  // Watch status: the clear of this cycle acts first, then the cycle's hits.
  assign watch_status_next = (wr_watch_status ? (watch_status_reg & ~reg_wdata[1:0]) :
      watch_status_reg) | watch_hit;

  // The mask in force this cycle (the registered one) decides reporting, the
  // same mask the trace uses to freeze, so log and trace always agree.
  assign fev_a_code = fev_a[KG_FEV_CODE_LSB+:CODE_W];
  assign fev_w_code = fev_w[KG_FEV_CODE_LSB+:CODE_W];
  assign fev_b_code = fev_b[KG_FEV_CODE_LSB+:CODE_W];
  assign fev_a_reported = fev_a[KG_FEV_VALID_BIT] & mask_by_code[fev_a_code];
  assign fev_w_reported = fev_w[KG_FEV_VALID_BIT] & mask_by_code[fev_w_code];
  assign fev_b_reported = fev_b[KG_FEV_VALID_BIT] & mask_by_code[fev_b_code];

  // Writes of the cycle act first, so a clear and a new event in one cycle
  // leave the new event recorded.
  assign fault_count_sum = (wr_fault_count ? {(COUNT_W + 2) {1'b0}} : {2'b00, fault_count_reg}) +
      {{(COUNT_W + 1) {1'b0}}, fev_a_reported} + {{(COUNT_W + 1) {1'b0}}, fev_w_reported} +
      {{(COUNT_W + 1) {1'b0}}, fev_b_reported};

  always @* begin : fault_logger
    reg [CODE_W-1:0] code_index;
    fault_next = fault_reg;
    fault_code_next = fault_code_reg;
    sticky_next = sticky_reg;
    max_wait_next = max_wait_reg;
    mask_next = mask_reg;
    ff_owner_next = ff_owner_reg;
    ff_we_next = ff_we_reg;
    ff_addr_next = ff_addr_reg;
    ff_time_next = ff_time_reg;

    if (wr_fault_status) begin
      if (reg_wdata[STATUS_FAULT_BIT]) begin
        fault_next = 1'b0;
        fault_code_next = KG_FAULT_NONE;
      end
      sticky_next = sticky_reg & ~reg_wdata[CODE_HI:CODE_LO];
    end
    if (wr_max_wait) begin
      max_wait_next = {KG_REC_WAIT_W{1'b0}};
    end
    if (wr_fault_mask) begin
      mask_next = reg_wdata[CODE_HI:CODE_LO];
    end

    // First fault in record order: fev_w (a hit on the previous cycle's record),
    // then fev_a, then fev_b.
    if (!fault_next) begin
      if (fev_w_reported) begin
        fault_next = 1'b1;
        fault_code_next = fev_w_code;
        ff_owner_next = fev_w[KG_FEV_OWNER_BIT];
        ff_we_next = fev_w[KG_FEV_WE_LSB+:FEV_WE_W];
        ff_addr_next = fev_w[KG_FEV_ADDR_LSB+:FEV_ADDR_W];
        ff_time_next = cycle_count;
      end else if (fev_a_reported) begin
        fault_next = 1'b1;
        fault_code_next = fev_a_code;
        ff_owner_next = fev_a[KG_FEV_OWNER_BIT];
        ff_we_next = fev_a[KG_FEV_WE_LSB+:FEV_WE_W];
        ff_addr_next = fev_a[KG_FEV_ADDR_LSB+:FEV_ADDR_W];
        ff_time_next = cycle_count;
      end else if (fev_b_reported) begin
        fault_next = 1'b1;
        fault_code_next = fev_b_code;
        ff_owner_next = fev_b[KG_FEV_OWNER_BIT];
        ff_we_next = fev_b[KG_FEV_WE_LSB+:FEV_WE_W];
        ff_addr_next = fev_b[KG_FEV_ADDR_LSB+:FEV_ADDR_W];
        ff_time_next = cycle_count;
      end
    end

    for (
        code_index = KG_FAULT_PROTOCOL; code_index <= KG_FAULT_WATCH; code_index = code_index + 1'b1
    ) begin
      if ((fev_a_reported & (fev_a_code == code_index)) |
          (fev_w_reported & (fev_w_code == code_index)) |
          (fev_b_reported & (fev_b_code == code_index))) begin
        sticky_next[code_index] = 1'b1;
      end
    end

    if (fault_count_sum[COUNT_W+1:COUNT_W] != 2'b00) begin
      fault_count_next = COUNT_MAX;
    end else begin
      fault_count_next = fault_count_sum[COUNT_W-1:0];
    end

    if (rec_valid & (rec_wait > max_wait_next)) begin
      max_wait_next = rec_wait;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      fault_reg <= 1'b0;
      fault_code_reg <= KG_FAULT_NONE;
      sticky_reg <= {(CODE_HI - CODE_LO + 1) {1'b0}};
      fault_count_reg <= {COUNT_W{1'b0}};
      max_wait_reg <= {KG_REC_WAIT_W{1'b0}};
      mask_reg <= KG_FAULT_MASK_RESET[CODE_HI:CODE_LO];
      trace_filter_reg <= {FILTER_W{1'b0}};
      trace_post_reg <= {TIW{1'b0}};
      watch_status_reg <= 2'b00;
    end else begin
      fault_reg <= fault_next;
      fault_code_reg <= fault_code_next;
      sticky_reg <= sticky_next;
      fault_count_reg <= fault_count_next;
      max_wait_reg <= max_wait_next;
      mask_reg <= mask_next;
      if (wr_trace_cfg) begin
        trace_filter_reg <= reg_wdata[KG_TRACE_CFG_MODE_LSB+:FILTER_W];
        trace_post_reg   <= reg_wdata[KG_TRACE_CFG_POST_LSB+:TIW];
      end
      watch_status_reg <= watch_status_next;
    end
  end

  always @(posedge clk) begin
    ff_owner_reg <= ff_owner_next;
    ff_we_reg <= ff_we_next;
    ff_addr_reg <= ff_addr_next;
    ff_time_reg <= ff_time_next;
  end

  assign fault = fault_reg;
  assign fault_code = fault_code_reg;
  assign fault_mask = mask_by_code;
endmodule
