// kite-guard shared constants: fault codes, response codes, bus fields, register offsets.
// Included inside the body of every module; field layouts are those of the specification.

// Each module uses only some of these names; the rest are not a design fault.
/* verilator lint_off UNUSEDPARAM */

// Fault codes, in check priority order (lower value wins).
localparam [2:0] KG_FAULT_NONE = 3'd0;
localparam [2:0] KG_FAULT_PROTOCOL = 3'd1;
localparam [2:0] KG_FAULT_ILLEGAL_BE = 3'd2;
localparam [2:0] KG_FAULT_ALIAS = 3'd3;
localparam [2:0] KG_FAULT_PROTECTED = 3'd4;
localparam [2:0] KG_FAULT_TIMEOUT = 3'd5;
// Not a check: a watchpoint matched a transaction record.
localparam [2:0] KG_FAULT_WATCH = 3'd6;

// Bring-up response codes.
localparam [1:0] KG_RESP_OKAY = 2'd0;
localparam [1:0] KG_RESP_DECODE = 2'd1;
localparam [1:0] KG_RESP_BLOCKED = 2'd2;
localparam [1:0] KG_RESP_TIMEOUT = 2'd3;

// Address windows (top three word-address bits).
localparam [2:0] KG_WINDOW_RAM = 3'b000;
localparam [2:0] KG_WINDOW_REGS = 3'b111;

// Record owner encoding.
localparam KG_OWNER_CORE = 1'b0;
localparam KG_OWNER_DBG = 1'b1;

// Transaction record / trace entry, 96 bits.
localparam integer KG_REC_W = 96;
localparam integer KG_REC_ADDR_LSB = 0;
localparam integer KG_REC_ADDR_W = 30;
localparam integer KG_REC_TIMED_OUT_BIT = 30;
localparam integer KG_REC_OWNER_BIT = 31;
localparam integer KG_REC_WDATA_LSB = 32;
localparam integer KG_REC_WE_LSB = 64;
localparam integer KG_REC_CODE_LSB = 68;
localparam integer KG_REC_WAIT_LSB = 71;
localparam integer KG_REC_WAIT_W = 9;
localparam integer KG_REC_TS_LSB = 80;
localparam integer KG_REC_TS_W = 16;
localparam [8:0] KG_WAIT_MAX = 9'd511;

// Fault event, 39 bits.
localparam integer KG_FEV_W = 39;
localparam integer KG_FEV_WE_LSB = 0;
localparam integer KG_FEV_ADDR_LSB = 4;
localparam integer KG_FEV_OWNER_BIT = 34;
localparam integer KG_FEV_CODE_LSB = 35;
localparam integer KG_FEV_VALID_BIT = 38;

// Register window word offsets.
localparam [7:0] KG_REG_ID = 8'h00;
localparam [7:0] KG_REG_CONFIG0 = 8'h01;
localparam [7:0] KG_REG_CONFIG1 = 8'h02;
localparam [7:0] KG_REG_PROTECT = 8'h03;
localparam [7:0] KG_REG_FAULT_STATUS = 8'h04;
localparam [7:0] KG_REG_FAULT_INFO = 8'h05;
localparam [7:0] KG_REG_FAULT_ADDR = 8'h06;
localparam [7:0] KG_REG_FAULT_TIME = 8'h07;
localparam [7:0] KG_REG_FAULT_COUNT = 8'h08;
localparam [7:0] KG_REG_MAX_WAIT = 8'h09;
localparam [7:0] KG_REG_FAULT_MASK = 8'h0A;
localparam [7:0] KG_REG_TRACE_CTRL = 8'h0B;
localparam [7:0] KG_REG_CYCLE = 8'h0C;
localparam [7:0] KG_REG_CONFIG2 = 8'h0D;
localparam [7:0] KG_REG_TIMEOUT_LIMIT = 8'h0E;
localparam [7:0] KG_REG_TRACE_CFG = 8'h0F;
localparam [7:0] KG_REG_WIN0_CTRL = 8'h10;
localparam [7:0] KG_REG_WIN0_BASE = 8'h11;
localparam [7:0] KG_REG_WIN0_LIMIT = 8'h12;
localparam [7:0] KG_REG_WIN1_CTRL = 8'h13;
localparam [7:0] KG_REG_WIN1_BASE = 8'h14;
localparam [7:0] KG_REG_WIN1_LIMIT = 8'h15;
localparam [7:0] KG_REG_WATCH0_CTRL = 8'h16;
localparam [7:0] KG_REG_WATCH0_ADDR = 8'h17;
localparam [7:0] KG_REG_WATCH0_AMASK = 8'h18;
localparam [7:0] KG_REG_WATCH0_DATA = 8'h19;
localparam [7:0] KG_REG_WATCH0_DMASK = 8'h1A;
localparam [7:0] KG_REG_WATCH1_CTRL = 8'h1B;
localparam [7:0] KG_REG_WATCH1_ADDR = 8'h1C;
localparam [7:0] KG_REG_WATCH1_AMASK = 8'h1D;
localparam [7:0] KG_REG_WATCH1_DATA = 8'h1E;
localparam [7:0] KG_REG_WATCH1_DMASK = 8'h1F;
localparam [7:0] KG_REG_WATCH_STATUS = 8'h20;
localparam [7:0] KG_REG_CNT_CORE_GRANT = 8'h21;
localparam [7:0] KG_REG_CNT_CORE_PAUSE = 8'h22;
localparam [7:0] KG_REG_CNT_DBG_ACCESS = 8'h23;
localparam [7:0] KG_REG_CNT_ABORT = 8'h24;
localparam [7:0] KG_REG_CNT_BLOCKED = 8'h25;
localparam [7:0] KG_REG_TRACE_BASE = 8'h80;
// Per-window and per-watchpoint register strides from the first one.
localparam [7:0] KG_REG_WIN_STRIDE = 8'h03;
localparam [7:0] KG_REG_WATCH_STRIDE = 8'h05;

localparam [31:0] KG_ID_VALUE = 32'h4B47_0101;
localparam [31:0] KG_CONFIG2_VALUE = 32'h0005_0202;
// WATCH (bit 6) is masked at reset: watch hits report only once enabled.
localparam [7:0] KG_FAULT_MASK_RESET = 8'h3E;
localparam [1:0] KG_TRACE_CTRL_REARM_BIT = 2'd0;
localparam [1:0] KG_TRACE_CTRL_FREEZE_BIT = 2'd1;
localparam integer KG_TRACE_CTRL_TRIGGERED_BIT = 1;

// Trace configuration: capture filter modes, owner bit, post-trigger count.
localparam [1:0] KG_FILTER_ALL = 2'd0;
localparam [1:0] KG_FILTER_WRITES = 2'd1;
localparam [1:0] KG_FILTER_FAULTS = 2'd2;
localparam [1:0] KG_FILTER_OWNER = 2'd3;
localparam integer KG_TRACE_CFG_MODE_LSB = 0;
localparam integer KG_TRACE_CFG_OWNER_BIT = 2;
localparam integer KG_TRACE_CFG_POST_LSB = 8;

// Write-protect windows.
localparam integer KG_WIN_COUNT = 2;
localparam integer KG_WIN_CTRL_ENABLE_BIT = 0;
localparam integer KG_WIN_CTRL_LOCK_BIT = 1;

// Watchpoints: control bits of WATCHn_CTRL.
localparam integer KG_WATCH_COUNT = 2;
localparam integer KG_WATCH_CTRL_W = 5;
localparam integer KG_WATCH_CTRL_ENABLE_BIT = 0;
localparam integer KG_WATCH_CTRL_READ_BIT = 1;
localparam integer KG_WATCH_CTRL_WRITE_BIT = 2;
localparam integer KG_WATCH_CTRL_CORE_BIT = 3;
localparam integer KG_WATCH_CTRL_DBG_BIT = 4;

// Event counters, in register order.
localparam integer KG_CNT_COUNT = 5;
localparam integer KG_CNT_W = 32;
localparam integer KG_CNT_CORE_GRANT = 0;
localparam integer KG_CNT_CORE_PAUSE = 1;
localparam integer KG_CNT_DBG_ACCESS = 2;
localparam integer KG_CNT_ABORT = 3;
localparam integer KG_CNT_BLOCKED = 4;

// Run-time timeout limit: the smallest legal value (the largest is TIMEOUT).
localparam integer KG_TIMEOUT_LIMIT_MIN = 2;
localparam integer KG_TIMEOUT_LIMIT_W = 9;

/* verilator lint_on UNUSEDPARAM */
