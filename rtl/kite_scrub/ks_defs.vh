// kite-scrub shared constants: code-word layout, owner codes, register offsets and fields.
// Included inside the body of every module; values are those of the specification.

// Each module uses only some of these names; the rest are not a design fault.
/* verilator lint_off UNUSEDPARAM */

// Parameter bounds.
localparam integer KS_RAM_BYTES_LOG2_MIN = 4;
localparam integer KS_RAM_BYTES_LOG2_MAX = 18;

// Lanes, code word and counters.
localparam integer KS_LANES = 4;
localparam integer KS_DATA_W = 8;
localparam integer KS_CODE_W = 13;
localparam integer KS_SYNDROME_W = 5;
localparam integer KS_COUNT_W = 16;
localparam [15:0] KS_COUNT_MAX = 16'hFFFF;

// Code-word bits of one lane: data 7..0, Hamming checks c0..c3, overall parity.
localparam integer KS_CW_DATA_LSB = 0;
localparam integer KS_CW_C0_BIT = 8;
localparam integer KS_CW_C1_BIT = 9;
localparam integer KS_CW_C2_BIT = 10;
localparam integer KS_CW_C3_BIT = 11;
localparam integer KS_CW_PARITY_BIT = 12;

// Data bits covered by each Hamming check (bit i is d_i).
localparam [7:0] KS_C0_DATA_MASK = 8'b0101_1011;
localparam [7:0] KS_C1_DATA_MASK = 8'b0110_1101;
localparam [7:0] KS_C2_DATA_MASK = 8'b1000_1110;
localparam [7:0] KS_C3_DATA_MASK = 8'b1111_0000;
// Data bits of the overall parity: those in an odd number of the five sums, so
// the parity is one flat exclusive-or of data bits rather than a chain.
localparam [7:0] KS_P_DATA_MASK = 8'b1011_0111;

// Hamming position of each data bit (syndrome value of a single error in it).
localparam [3:0] KS_POS_D0 = 4'd3;
localparam [3:0] KS_POS_D1 = 4'd5;
localparam [3:0] KS_POS_D2 = 4'd6;
localparam [3:0] KS_POS_D3 = 4'd7;
localparam [3:0] KS_POS_D4 = 4'd9;
localparam [3:0] KS_POS_D5 = 4'd10;
localparam [3:0] KS_POS_D6 = 4'd11;
localparam [3:0] KS_POS_D7 = 4'd12;
localparam [3:0] KS_POS_LAST = 4'd12;

// Syndrome: bits 3..0 the Hamming syndrome, bit 4 the overall parity check.
localparam integer KS_SYN_PARITY_BIT = 4;

// Owners of the RAM port.
localparam [1:0] KS_OWNER_MASTER = 2'd0;
localparam [1:0] KS_OWNER_SCRUB = 2'd1;
localparam [1:0] KS_OWNER_WRITEBACK = 2'd2;
localparam [1:0] KS_OWNER_INIT = 2'd3;

// Record source.
localparam KS_SOURCE_MASTER = 1'b0;
localparam KS_SOURCE_SCRUB = 1'b1;

// Register byte offsets (APB address bits 11..0; bits 1..0 are ignored).
localparam [11:0] KS_REG_ID = 12'h000;
localparam [11:0] KS_REG_CONFIG = 12'h004;
localparam [11:0] KS_REG_CTRL = 12'h008;
localparam [11:0] KS_REG_TIMING = 12'h00C;
localparam [11:0] KS_REG_CE_THRESHOLD = 12'h010;
localparam [11:0] KS_REG_STATUS = 12'h014;
localparam [11:0] KS_REG_CE_COUNT = 12'h018;
localparam [11:0] KS_REG_UE_COUNT = 12'h01C;
localparam [11:0] KS_REG_CE_ADDR = 12'h020;
localparam [11:0] KS_REG_CE_INFO = 12'h024;
localparam [11:0] KS_REG_UE_ADDR = 12'h028;
localparam [11:0] KS_REG_UE_INFO = 12'h02C;
localparam [11:0] KS_REG_PASS_COUNT = 12'h030;
localparam [11:0] KS_REG_SCRUB_ADDR = 12'h034;
localparam [11:0] KS_REG_WB_DONE = 12'h038;
localparam [11:0] KS_REG_WB_DROPPED = 12'h03C;
localparam [11:0] KS_REG_INJECT = 12'h040;
localparam [11:0] KS_REG_SCRUB_START = 12'h044;
localparam [11:0] KS_REG_SCRUB_END = 12'h048;
localparam [11:0] KS_REG_LAST = 12'h048;

// ID: block code "KS", major 1, minor 0.
localparam [31:0] KS_ID_VALUE = 32'h4B53_0100;

// Word-address register fields (SCRUB_START, SCRUB_END, records, SCRUB_ADDR).
localparam integer KS_ADDR_FIELD_W = 16;

// CONFIG fields.
localparam integer KS_CONFIG_RAM_LSB = 0;
localparam integer KS_CONFIG_INIT_ON_RESET_BIT = 8;

// CTRL fields and reset value.
localparam integer KS_CTRL_SCRUB_EN_BIT = 0;
localparam integer KS_CTRL_WB_EN_BIT = 1;
localparam integer KS_CTRL_UE_IRQ_EN_BIT = 2;
localparam integer KS_CTRL_CE_IRQ_EN_BIT = 3;
localparam integer KS_CTRL_ONE_PASS_BIT = 4;
localparam integer KS_CTRL_PASS_IRQ_EN_BIT = 5;
localparam integer KS_CTRL_INIT_BIT = 8;
localparam integer KS_CTRL_PASS_START_BIT = 9;
// Stored CTRL bits 5..0; the commands in bits 8 and 9 read zero.
localparam integer KS_CTRL_W = 6;
localparam [5:0] KS_CTRL_RESET = 6'b00_1111;

// TIMING fields and reset values.
localparam integer KS_TIMING_INTERVAL_LSB = 0;
localparam integer KS_TIMING_FORCE_AFTER_LSB = 16;
localparam [15:0] KS_INTERVAL_RESET = 16'd0;
localparam [15:0] KS_FORCE_AFTER_RESET = 16'd255;

// STATUS fields: write-one-to-clear stickies, then read-only levels.
localparam integer KS_STATUS_UE_BIT = 0;
localparam integer KS_STATUS_CE_BIT = 1;
localparam integer KS_STATUS_CE_THRESHOLD_BIT = 2;
localparam integer KS_STATUS_PASS_BIT = 3;
localparam integer KS_STATUS_PASS_DONE_BIT = 4;
localparam integer KS_STATUS_INIT_BUSY_BIT = 8;
localparam integer KS_STATUS_WB_PENDING_BIT = 9;
localparam integer KS_STATUS_PASS_BUSY_BIT = 10;

// CE_INFO and UE_INFO fields.
localparam integer KS_INFO_LANE_LSB = 0;
localparam integer KS_INFO_SYNDROME_LSB = 4;
localparam integer KS_INFO_SOURCE_BIT = 12;

// INJECT fields.
localparam integer KS_INJECT_MASK_LSB = 0;
localparam integer KS_INJECT_LANE_LSB = 16;
localparam integer KS_INJECT_ARM_BIT = 31;

// Scrub range reset: from word 0 to the last word (SCRUB_END resets to N-1,
// all ones in the word-address width).
localparam [15:0] KS_SCRUB_START_RESET = 16'd0;

/* verilator lint_on UNUSEDPARAM */
