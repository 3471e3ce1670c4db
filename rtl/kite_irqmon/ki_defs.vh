// kite-irqmon shared constants: parameter bounds, line states, register offsets and fields.
// Included inside the body of every module; layouts are those of the specification.

// Each module uses only some of these names; the rest are not a design fault.
/* verilator lint_off UNUSEDPARAM */

// Parameter bounds, checked at elaboration in the top level.
localparam integer KI_IRQ_W_MIN = 1;
localparam integer KI_IRQ_W_MAX = 8;
localparam integer KI_ADDR_W_MIN = 4;
localparam integer KI_ADDR_W_MAX = 30;
localparam integer KI_CNT_W_MIN = 4;
localparam integer KI_CNT_W_MAX = 24;

// Widths derived from the parameters: SUM_W = CNT_W + KI_SUM_EXTRA_W.
localparam integer KI_SUM_EXTRA_W = 8;
localparam integer KI_STAMP_W = 32;
localparam integer KI_LINES_MAX = 8;
localparam integer KI_LINE_INDEX_W = 3;
localparam integer KI_HIST_BINS = 8;
localparam integer KI_HIST_INDEX_W = 3;

// Line measurement states.
localparam [1:0] KI_LINE_IDLE = 2'd0;
localparam [1:0] KI_LINE_WAIT = 2'd1;
localparam [1:0] KI_LINE_SERVE = 2'd2;
localparam [1:0] KI_LINE_OVERDUE = 2'd3;

// ID register: block code "KI", version 1.0.
localparam [15:0] KI_ID_BLOCK = 16'h4B49;
localparam [7:0] KI_ID_MAJOR = 8'd1;
localparam [7:0] KI_ID_MINOR = 8'd0;
localparam [31:0] KI_ID_VALUE = {KI_ID_BLOCK, KI_ID_MAJOR, KI_ID_MINOR};

// Register byte offsets (12-bit APB address space, word aligned).
localparam [11:0] KI_OFF_ID = 12'h000;
localparam [11:0] KI_OFF_CONFIG = 12'h004;
localparam [11:0] KI_OFF_CTRL = 12'h008;
localparam [11:0] KI_OFF_STATUS = 12'h00C;
localparam [11:0] KI_OFF_CMD = 12'h010;
localparam [11:0] KI_OFF_LIMIT = 12'h014;
localparam [11:0] KI_OFF_THRESHOLD = 12'h018;
localparam [11:0] KI_OFF_BIN_WIDTH = 12'h01C;
localparam [11:0] KI_OFF_STAMP = 12'h020;
localparam [11:0] KI_OFF_LAST = 12'h024;
localparam [11:0] KI_OFF_MIN = 12'h028;
localparam [11:0] KI_OFF_MAX = 12'h02C;
localparam [11:0] KI_OFF_SUM = 12'h030;
localparam [11:0] KI_OFF_COUNT = 12'h034;
localparam [11:0] KI_OFF_SERVICE_LAST = 12'h038;
localparam [11:0] KI_OFF_SERVICE_MAX = 12'h03C;
localparam [11:0] KI_OFF_WITHDRAWN = 12'h040;
localparam [11:0] KI_OFF_UNANSWERED = 12'h044;
localparam [11:0] KI_OFF_FIRST_INFO = 12'h048;
localparam [11:0] KI_OFF_FIRST_LATENCY = 12'h04C;
localparam [11:0] KI_OFF_FIRST_STAMP = 12'h050;
// HIST[b] at KI_OFF_HIST_BASE + 4*b, b = 0..7.
localparam [11:0] KI_OFF_HIST_BASE = 12'h060;
// LINE_COUNT[i] at KI_OFF_LINE_BASE + 8*i, LINE_MAX[i] 4 bytes above it, i = 0..7.
localparam [11:0] KI_OFF_LINE_BASE = 12'h080;
localparam [11:0] KI_OFF_LINE_STRIDE = 12'h008;
localparam [11:0] KI_OFF_LINE_MAX_DELTA = 12'h004;
// First offset above the per-line statistics; from it up to KI_OFF_LINE_EN is unmapped.
localparam [11:0] KI_OFF_MAP_END = 12'h0C0;
// Per-line control: enables, per-line alarm status, and LINE_THRESHOLD[i] at
// KI_OFF_LINE_THRESHOLD_BASE + 4*i, i = 0..7. The gap between the two groups, and
// KI_OFF_LINE_THRESHOLD_END with all above it, are unmapped.
localparam [11:0] KI_OFF_LINE_EN = 12'h100;
localparam [11:0] KI_OFF_LINE_ALARM = 12'h104;
localparam [11:0] KI_OFF_LINE_THRESHOLD_BASE = 12'h120;
localparam [11:0] KI_OFF_LINE_THRESHOLD_END = 12'h140;

// CONFIG fields.
localparam integer KI_CONFIG_IRQ_W_LSB = 0;
localparam integer KI_CONFIG_IRQ_W_W = 4;
localparam integer KI_CONFIG_CNT_W_LSB = 8;
localparam integer KI_CONFIG_CNT_W_W = 5;

// CTRL fields.
localparam integer KI_CTRL_ALARM_EN_BIT = 0;

// STATUS fields: write-one-to-clear alarm bits, read-only pending lines.
localparam integer KI_STATUS_LATENCY_BIT = 0;
localparam integer KI_STATUS_UNANSWERED_BIT = 1;
localparam integer KI_STATUS_RECORD_BIT = 2;
localparam integer KI_STATUS_PENDING_LSB = 8;

// LINE_EN fields: bit i enables line i; LINE_ALARM fields: write-one-to-clear, bit i per line.
localparam integer KI_LINE_EN_LSB = 0;
localparam integer KI_LINE_ALARM_LATENCY_LSB = 0;
localparam integer KI_LINE_ALARM_UNANSWERED_LSB = 8;

// CMD fields.
localparam integer KI_CMD_CLEAR_STATS_BIT = 0;

// FIRST_INFO fields and alarm kinds.
localparam integer KI_FIRST_LINE_LSB = 0;
localparam integer KI_FIRST_KIND_BIT = 8;
localparam KI_KIND_LATENCY = 1'b0;
localparam KI_KIND_UNANSWERED = 1'b1;

// Reset value of BIN_WIDTH; LIMIT, THRESHOLD, every LINE_THRESHOLD and MIN reset to all ones
// of CNT_W; LINE_EN resets to every line enabled.
localparam integer KI_BIN_WIDTH_RESET = 8;

/* verilator lint_on UNUSEDPARAM */
