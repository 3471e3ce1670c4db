// kite-jtag shared constants: TAP states, instruction codes, data-register
// lengths and fields, access and master states, response codes, version.
// Included inside the body of every module; layouts are those of the specification.

// Each module uses only some of these names; the rest are not a design fault.
/* verilator lint_off UNUSEDPARAM */

// Legal parameter range of ADDR_W (the guard's).
localparam integer KJ_ADDR_W_MIN = 12;
localparam integer KJ_ADDR_W_MAX = 30;
// Legal range of SYS_STATUS_W.
localparam integer KJ_SYS_STATUS_W_MIN = 1;
localparam integer KJ_SYS_STATUS_W_MAX = 8;

// Block version in the IDCODE version field, bits 31:28: major in 31:30,
// minor in 29:28. The IDCODE parameter's default carries release 1.0.
localparam integer KJ_IDCODE_VERSION_LSB = 28;
localparam [1:0] KJ_VERSION_MAJOR = 2'd1;
localparam [1:0] KJ_VERSION_MINOR = 2'd0;
localparam [31:0] KJ_IDCODE_RELEASE = 32'h44B4_A001;

// TAP controller states, the standard's customary state assignment.
localparam [3:0] KJ_TAP_TEST_LOGIC_RESET = 4'hF;
localparam [3:0] KJ_TAP_RUN_TEST_IDLE = 4'hC;
localparam [3:0] KJ_TAP_SELECT_DR_SCAN = 4'h7;
localparam [3:0] KJ_TAP_CAPTURE_DR = 4'h6;
localparam [3:0] KJ_TAP_SHIFT_DR = 4'h2;
localparam [3:0] KJ_TAP_EXIT1_DR = 4'h1;
localparam [3:0] KJ_TAP_PAUSE_DR = 4'h3;
localparam [3:0] KJ_TAP_EXIT2_DR = 4'h0;
localparam [3:0] KJ_TAP_UPDATE_DR = 4'h5;
localparam [3:0] KJ_TAP_SELECT_IR_SCAN = 4'h4;
localparam [3:0] KJ_TAP_CAPTURE_IR = 4'hE;
localparam [3:0] KJ_TAP_SHIFT_IR = 4'hA;
localparam [3:0] KJ_TAP_EXIT1_IR = 4'h9;
localparam [3:0] KJ_TAP_PAUSE_IR = 4'hB;
localparam [3:0] KJ_TAP_EXIT2_IR = 4'h8;
localparam [3:0] KJ_TAP_UPDATE_IR = 4'hD;

// Instruction register: width, Capture-IR value and instruction codes.
// Every code not listed selects BYPASS.
localparam integer KJ_IR_W = 5;
localparam [4:0] KJ_IR_CAPTURE = 5'b00001;
localparam [4:0] KJ_INSN_IDCODE = 5'b00001;
localparam [4:0] KJ_INSN_ACCESS = 5'b01000;
localparam [4:0] KJ_INSN_STREAM = 5'b01001;
localparam [4:0] KJ_INSN_STATUS = 5'b01010;
localparam [4:0] KJ_INSN_SYSCTL = 5'b01011;
localparam [4:0] KJ_INSN_BYPASS = 5'b11111;

// Data-register lengths.
localparam integer KJ_BYPASS_LEN = 1;
localparam integer KJ_IDCODE_LEN = 32;
localparam integer KJ_ACCESS_LEN = 68;
localparam integer KJ_STREAM_LEN = 38;
localparam integer KJ_STATUS_LEN = 32;
localparam integer KJ_SYSCTL_LEN = 16;
localparam integer KJ_DR_MAX_LEN = 68;

// Capture status of ACCESS and STREAM, bits 5:0.
localparam integer KJ_CAP_STATUS_W = 6;
localparam integer KJ_CAP_STATE_LSB = 0;
localparam integer KJ_CAP_STATE_W = 2;
localparam integer KJ_CAP_RESP_LSB = 2;
localparam integer KJ_CAP_RESP_W = 2;
localparam integer KJ_CAP_OVERRUN_BIT = 4;
localparam integer KJ_CAP_ERROR_BIT = 5;

// ACCESS fields (shifted in; the capture uses the same positions for
// status, address and data).
localparam integer KJ_ACC_OP_LSB = 0;
localparam integer KJ_ACC_OP_W = 2;
localparam integer KJ_ACC_WE_LSB = 2;
localparam integer KJ_ACC_WE_W = 4;
localparam integer KJ_ACC_ADDR_LSB = 6;
localparam integer KJ_ACC_ADDR_W = 30;
localparam integer KJ_ACC_DATA_LSB = 36;
localparam integer KJ_DATA_W = 32;

// STREAM fields: status in 5:0, data above.
localparam integer KJ_STR_DATA_LSB = 6;

// STATUS fields.
localparam integer KJ_STAT_OVERRUN_BIT = 0;
localparam integer KJ_STAT_ERROR_BIT = 1;
localparam integer KJ_STAT_ERROR_CODE_LSB = 2;
localparam integer KJ_STAT_LOST_BIT = 4;
localparam integer KJ_STAT_TAP_RESET_BIT = 5;
localparam integer KJ_STAT_BUSY_BIT = 6;
localparam integer KJ_STAT_COUNT_CLEAR_BIT = 7;
localparam integer KJ_STAT_COUNT_LSB = 8;
localparam integer KJ_STAT_COUNT_W = 16;
// STATUS bits 23:0 are the request holder's; the synchronized system status
// sits above them.
localparam integer KJ_HOLDER_STATUS_W = 24;
localparam integer KJ_STAT_SYS_STATUS_LSB = 24;
localparam integer KJ_SYS_STATUS_FIELD_W = 8;

// SYSCTL fields: set and clear bits shifted in; the request and the
// synchronized system status captured.
localparam integer KJ_SYSCTL_SET_BIT = 0;
localparam integer KJ_SYSCTL_CLEAR_BIT = 1;
localparam integer KJ_SYSCTL_CORE_RESET_BIT = 0;
localparam integer KJ_SYSCTL_STATUS_LSB = 8;

// ACCESS operation codes; also the STREAM template's direction.
localparam [1:0] KJ_OP_NONE = 2'd0;
localparam [1:0] KJ_OP_READ = 2'd1;
localparam [1:0] KJ_OP_WRITE = 2'd2;
localparam [1:0] KJ_OP_NONE_ALT = 2'd3;

// State of the previous access, as captured.
localparam [1:0] KJ_ACC_NONE = 2'd0;
localparam [1:0] KJ_ACC_DONE = 2'd1;
localparam [1:0] KJ_ACC_BUSY = 2'd2;
localparam [1:0] KJ_ACC_LOST = 2'd3;

// Bring-up port response codes (the guard's).
localparam [1:0] KJ_RESP_OKAY = 2'd0;
localparam [1:0] KJ_RESP_DECODE = 2'd1;
localparam [1:0] KJ_RESP_BLOCKED = 2'd2;
localparam [1:0] KJ_RESP_TIMEOUT = 2'd3;

// clk-side master states.
localparam [2:0] KJ_MST_FLUSH = 3'd0;
localparam [2:0] KJ_MST_RESYNC = 3'd1;
localparam [2:0] KJ_MST_IDLE = 3'd2;
localparam [2:0] KJ_MST_ISSUE = 3'd3;
localparam [2:0] KJ_MST_WAIT_RESP = 3'd4;
localparam [2:0] KJ_MST_ACK = 3'd5;
localparam [2:0] KJ_MST_LOST = 3'd6;

// Cycles in FLUSH after rst: longer than the clk synchronizer's depth (at
// most 3 cycles), so RESYNC sees the level the tck side really drives.
localparam integer KJ_FLUSH_W = 5;
localparam [4:0] KJ_FLUSH_CYCLES = 5'd16;

// Run-Test/Idle cycles a host inserts after a launching Update-DR before the
// next STREAM capture (host rule; not used by the design).
localparam integer KJ_STREAM_IDLE_CYCLES = 2;

/* verilator lint_on UNUSEDPARAM */
