// kite-irqmon register file: APB completer with zero wait states, control registers, line
// enables and thresholds, sticky alarm status, the read multiplexer and the alarm interrupt.
// Read data and the slave error are registered in the setup phase and shown in the access phase.
module ki_regs #(
    parameter integer IRQ_W = 4,
    parameter integer CNT_W = 16
) (
    input wire clk,
    input wire rst,

    // APB completer.
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    // Bits 1..0 of the byte address are ignored: registers are words.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [11:0] s_apb_paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [31:0] s_apb_pwdata,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,

    // Statistics, packed as ki_stats gives them.
    input wire [IRQ_W*CNT_W-1:0] line_count,
    input wire [IRQ_W*CNT_W-1:0] line_max,
    input wire [      CNT_W-1:0] last_latency,
    input wire [      CNT_W-1:0] min_latency,
    input wire [      CNT_W-1:0] max_latency,
    input wire [      CNT_W+7:0] sum_latency,       // SUM_W bits
    input wire [      CNT_W-1:0] answered_count,
    input wire [      CNT_W-1:0] service_last,
    input wire [      CNT_W-1:0] service_max,
    input wire [      CNT_W-1:0] withdrawn_count,
    input wire [      CNT_W-1:0] unanswered_count,
    input wire [    8*CNT_W-1:0] hist,              // eight bins, bin b at bits b*CNT_W

    // First-alarm record, cycle stamp, pending lines and this cycle's alarm events.
    input wire             record_valid,
    input wire [      2:0] record_line,
    input wire             record_kind,
    input wire [CNT_W-1:0] record_latency,
    input wire [     31:0] record_stamp,
    input wire [     31:0] stamp,
    input wire [IRQ_W-1:0] pending,
    input wire             alarm_latency,
    input wire             alarm_unanswered,
    // This cycle's alarm events per line: latency above the line's threshold, and unanswered.
    input wire [IRQ_W-1:0] alarm_latency_lines,
    input wire [IRQ_W-1:0] alarm_unanswered_lines,

    // Control; line thresholds packed, line i at bits i*CNT_W.
    output wire [      CNT_W-1:0] limit,
    output wire [      IRQ_W-1:0] line_enable,
    output wire [IRQ_W*CNT_W-1:0] line_threshold,
    output wire [      CNT_W-1:0] bin_width,
    output wire                   clear_stats,
    output wire                   record_clear,
    output wire                   alarm_irq
);
  `include "ki_defs.vh"

  localparam integer SUM_W = CNT_W + KI_SUM_EXTRA_W;
  localparam integer OFFSET_W = 12;
  localparam integer WORD_LSB = 2;
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};
  localparam [CNT_W-1:0] BIN_WIDTH_RESET = KI_BIN_WIDTH_RESET[CNT_W-1:0];
  // Both parameters are range-checked in the top level, so they fit their CONFIG fields.
  localparam [KI_CONFIG_IRQ_W_W-1:0] CONFIG_IRQ_W = IRQ_W[KI_CONFIG_IRQ_W_W-1:0];
  localparam [KI_CONFIG_CNT_W_W-1:0] CONFIG_CNT_W = CNT_W[KI_CONFIG_CNT_W_W-1:0];

  integer line;
  integer line_set;

  // Control and status state, all reset.
  reg alarm_en_reg;
  reg alarm_en_next;
  reg status_latency_reg;
  reg status_latency_next;
  reg status_unanswered_reg;
  reg status_unanswered_next;
  reg [CNT_W-1:0] limit_reg;
  reg [CNT_W-1:0] limit_next;
  reg [CNT_W-1:0] threshold_reg;
  reg [CNT_W-1:0] threshold_next;
  reg [CNT_W-1:0] bin_width_reg;
  reg [CNT_W-1:0] bin_width_next;
  reg [IRQ_W-1:0] line_enable_reg;
  reg [IRQ_W-1:0] line_enable_next;
  reg [IRQ_W-1:0] line_alarm_latency_reg;
  reg [IRQ_W-1:0] line_alarm_latency_next;
  reg [IRQ_W-1:0] line_alarm_unanswered_reg;
  reg [IRQ_W-1:0] line_alarm_unanswered_next;
  reg [IRQ_W*CNT_W-1:0] line_threshold_reg;
  reg [IRQ_W*CNT_W-1:0] line_threshold_next;
  reg alarm_irq_reg;
  wire alarm_irq_next;

  // APB response state.
  reg [31:0] prdata_reg;
  wire [31:0] prdata_next;
  reg pslverr_reg;
  wire pslverr_next;

  // The byte address with bits 1..0 ignored.
  wire [OFFSET_W-1:0] offset;
  wire setup_phase;
  wire write_access;
  wire write_ctrl;
  wire write_status;
  wire write_cmd;
  wire write_limit;
  wire write_threshold;
  wire write_bin_width;
  wire write_line_en;
  wire write_line_alarm;
  wire write_line_threshold;
  wire in_line_threshold;
  reg [31:0] read_value;
  reg mapped;
  reg [KI_HIST_INDEX_W-1:0] hist_index;
  reg [KI_LINE_INDEX_W-1:0] line_index;
  wire [KI_LINE_INDEX_W-1:0] threshold_index;
  // Distances from a register group's base: only the word index within the group is read,
  // the group's range is decoded from the offset itself.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [OFFSET_W-1:0] hist_delta;
  reg [OFFSET_W-1:0] line_delta;
  wire [OFFSET_W-1:0] threshold_delta;
  /* verilator lint_on UNUSEDSIGNAL */

  assign offset = {s_apb_paddr[OFFSET_W-1:WORD_LSB], {WORD_LSB{1'b0}}};
  assign setup_phase = s_apb_psel & ~s_apb_penable;
  // Every access phase with pwrite writes, whatever came before it.
  assign write_access = s_apb_psel & s_apb_penable & s_apb_pwrite;
  assign write_ctrl = write_access & (offset == KI_OFF_CTRL);
  assign write_status = write_access & (offset == KI_OFF_STATUS);
  assign write_cmd = write_access & (offset == KI_OFF_CMD);
  assign write_limit = write_access & (offset == KI_OFF_LIMIT);
  assign write_threshold = write_access & (offset == KI_OFF_THRESHOLD);
  assign write_bin_width = write_access & (offset == KI_OFF_BIN_WIDTH);
  assign write_line_en = write_access & (offset == KI_OFF_LINE_EN);
  assign write_line_alarm = write_access & (offset == KI_OFF_LINE_ALARM);
  assign in_line_threshold = (offset >= KI_OFF_LINE_THRESHOLD_BASE) &&
      (offset < KI_OFF_LINE_THRESHOLD_END);
  assign write_line_threshold = write_access & in_line_threshold;
  assign threshold_delta = offset - KI_OFF_LINE_THRESHOLD_BASE;
  assign threshold_index = threshold_delta[WORD_LSB+:KI_LINE_INDEX_W];

  assign clear_stats = write_cmd & s_apb_pwdata[KI_CMD_CLEAR_STATS_BIT];
  assign record_clear = write_status & s_apb_pwdata[KI_STATUS_RECORD_BIT];

  always @* begin
    alarm_en_next = write_ctrl ? s_apb_pwdata[KI_CTRL_ALARM_EN_BIT] : alarm_en_reg;
    limit_next = write_limit ? s_apb_pwdata[CNT_W-1:0] : limit_reg;
    threshold_next = write_threshold ? s_apb_pwdata[CNT_W-1:0] : threshold_reg;
    bin_width_next = write_bin_width ? s_apb_pwdata[CNT_W-1:0] : bin_width_reg;
    // Sticky, write-one-to-clear; an event in the cycle of the clear keeps the bit set.
    status_latency_next = alarm_latency |
        (status_latency_reg & ~(write_status & s_apb_pwdata[KI_STATUS_LATENCY_BIT]));
    status_unanswered_next = alarm_unanswered |
        (status_unanswered_reg & ~(write_status & s_apb_pwdata[KI_STATUS_UNANSWERED_BIT]));
    line_enable_next = write_line_en ? s_apb_pwdata[KI_LINE_EN_LSB+:IRQ_W] : line_enable_reg;
    // Per line and kind, sticky and write-one-to-clear like STATUS, each bit on its own.
    line_alarm_latency_next = alarm_latency_lines | (line_alarm_latency_reg &
        ~({IRQ_W{write_line_alarm}} & s_apb_pwdata[KI_LINE_ALARM_LATENCY_LSB+:IRQ_W]));
    line_alarm_unanswered_next = alarm_unanswered_lines | (line_alarm_unanswered_reg &
        ~({IRQ_W{write_line_alarm}} & s_apb_pwdata[KI_LINE_ALARM_UNANSWERED_LSB+:IRQ_W]));
    // A THRESHOLD write sets every line's threshold; a LINE_THRESHOLD write sets one line's.
    for (line_set = 0; line_set < IRQ_W; line_set = line_set + 1) begin
      if (write_threshold ||
          (write_line_threshold && (threshold_index == line_set[KI_LINE_INDEX_W-1:0]))) begin
        line_threshold_next[line_set*CNT_W+:CNT_W] = s_apb_pwdata[CNT_W-1:0];
      end else begin
        line_threshold_next[line_set*CNT_W+:CNT_W] = line_threshold_reg[line_set*CNT_W+:CNT_W];
      end
    end
  end

  assign alarm_irq_next = alarm_en_reg & (status_latency_reg | status_unanswered_reg);

  // Read multiplexer: the addressed register's value in the setup cycle.
  always @* begin
    read_value = 32'd0;
    mapped = 1'b1;
    hist_delta = offset - KI_OFF_HIST_BASE;
    line_delta = offset - KI_OFF_LINE_BASE;
    hist_index = hist_delta[WORD_LSB+:KI_HIST_INDEX_W];
    line_index = line_delta[WORD_LSB+1+:KI_LINE_INDEX_W];
    case (offset)
      KI_OFF_ID: read_value = KI_ID_VALUE;
      KI_OFF_CONFIG: begin
        read_value[KI_CONFIG_IRQ_W_LSB+:KI_CONFIG_IRQ_W_W] = CONFIG_IRQ_W;
        read_value[KI_CONFIG_CNT_W_LSB+:KI_CONFIG_CNT_W_W] = CONFIG_CNT_W;
      end
      KI_OFF_CTRL: read_value[KI_CTRL_ALARM_EN_BIT] = alarm_en_reg;
      KI_OFF_STATUS: begin
        read_value[KI_STATUS_LATENCY_BIT] = status_latency_reg;
        read_value[KI_STATUS_UNANSWERED_BIT] = status_unanswered_reg;
        read_value[KI_STATUS_RECORD_BIT] = record_valid;
        read_value[KI_STATUS_PENDING_LSB+:IRQ_W] = pending;
      end
      KI_OFF_CMD: read_value = 32'd0;
      KI_OFF_LIMIT: read_value[CNT_W-1:0] = limit_reg;
      KI_OFF_THRESHOLD: read_value[CNT_W-1:0] = threshold_reg;
      KI_OFF_BIN_WIDTH: read_value[CNT_W-1:0] = bin_width_reg;
      KI_OFF_STAMP: read_value = stamp;
      KI_OFF_LAST: read_value[CNT_W-1:0] = last_latency;
      KI_OFF_MIN: read_value[CNT_W-1:0] = min_latency;
      KI_OFF_MAX: read_value[CNT_W-1:0] = max_latency;
      KI_OFF_SUM: read_value[SUM_W-1:0] = sum_latency;
      KI_OFF_COUNT: read_value[CNT_W-1:0] = answered_count;
      KI_OFF_SERVICE_LAST: read_value[CNT_W-1:0] = service_last;
      KI_OFF_SERVICE_MAX: read_value[CNT_W-1:0] = service_max;
      KI_OFF_WITHDRAWN: read_value[CNT_W-1:0] = withdrawn_count;
      KI_OFF_UNANSWERED: read_value[CNT_W-1:0] = unanswered_count;
      KI_OFF_FIRST_INFO: begin
        read_value[KI_FIRST_LINE_LSB+:KI_LINE_INDEX_W] = record_line;
        read_value[KI_FIRST_KIND_BIT] = record_kind;
      end
      KI_OFF_FIRST_LATENCY: read_value[CNT_W-1:0] = record_latency;
      KI_OFF_FIRST_STAMP: read_value = record_stamp;
      KI_OFF_LINE_EN: read_value[KI_LINE_EN_LSB+:IRQ_W] = line_enable_reg;
      KI_OFF_LINE_ALARM: begin
        read_value[KI_LINE_ALARM_LATENCY_LSB+:IRQ_W] = line_alarm_latency_reg;
        read_value[KI_LINE_ALARM_UNANSWERED_LSB+:IRQ_W] = line_alarm_unanswered_reg;
      end
      default: begin
        // The histogram ends where the per-line registers begin.
        if (offset >= KI_OFF_HIST_BASE && offset < KI_OFF_LINE_BASE) begin
          read_value[CNT_W-1:0] = hist[hist_index*CNT_W+:CNT_W];
        end else if (offset >= KI_OFF_LINE_BASE && offset < KI_OFF_MAP_END) begin
          // Lines IRQ_W .. 7 are mapped and read as zero, so every build has one map.
          for (line = 0; line < IRQ_W; line = line + 1) begin
            if (line_index == line[KI_LINE_INDEX_W-1:0]) begin
              if (line_delta[WORD_LSB]) begin
                read_value[CNT_W-1:0] = line_max[line*CNT_W+:CNT_W];
              end else begin
                read_value[CNT_W-1:0] = line_count[line*CNT_W+:CNT_W];
              end
            end
          end
        end else if (in_line_threshold) begin
          // Thresholds of lines IRQ_W .. 7 are mapped and read as zero, like the statistics.
          for (line = 0; line < IRQ_W; line = line + 1) begin
            if (threshold_index == line[KI_LINE_INDEX_W-1:0]) begin
              read_value[CNT_W-1:0] = line_threshold_reg[line*CNT_W+:CNT_W];
            end
          end
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  // Both are zero in every cycle that does not follow a setup phase; a write reads zero.
  assign prdata_next  = (setup_phase & ~s_apb_pwrite) ? read_value : 32'd0;
  assign pslverr_next = setup_phase & ~mapped;

  always @(posedge clk) begin
    if (rst) begin
      alarm_en_reg <= 1'b0;
      status_latency_reg <= 1'b0;
      status_unanswered_reg <= 1'b0;
      limit_reg <= CNT_MAX;
      threshold_reg <= CNT_MAX;
      bin_width_reg <= BIN_WIDTH_RESET;
      line_enable_reg <= {IRQ_W{1'b1}};
      line_alarm_latency_reg <= {IRQ_W{1'b0}};
      line_alarm_unanswered_reg <= {IRQ_W{1'b0}};
      line_threshold_reg <= {IRQ_W{CNT_MAX}};
      alarm_irq_reg <= 1'b0;
      prdata_reg <= 32'd0;
      pslverr_reg <= 1'b0;
    end else begin
      alarm_en_reg <= alarm_en_next;
      status_latency_reg <= status_latency_next;
      status_unanswered_reg <= status_unanswered_next;
      limit_reg <= limit_next;
      threshold_reg <= threshold_next;
      bin_width_reg <= bin_width_next;
      line_enable_reg <= line_enable_next;
      line_alarm_latency_reg <= line_alarm_latency_next;
      line_alarm_unanswered_reg <= line_alarm_unanswered_next;
      line_threshold_reg <= line_threshold_next;
      alarm_irq_reg <= alarm_irq_next;
      prdata_reg <= prdata_next;
      pslverr_reg <= pslverr_next;
    end
  end

  assign s_apb_prdata = prdata_reg;
  assign s_apb_pready = 1'b1;
  assign s_apb_pslverr = pslverr_reg;
  assign limit = limit_reg;
  assign line_enable = line_enable_reg;
  assign line_threshold = line_threshold_reg;
  assign bin_width = bin_width_reg;
  assign alarm_irq = alarm_irq_reg;

endmodule
