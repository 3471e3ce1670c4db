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
localparam [7:0] KG_REG_TRACE_BASE = 8'h80;

localparam [31:0] KG_ID_VALUE = 32'h4B47_0100;
localparam [7:0] KG_FAULT_MASK_RESET = 8'h3E;
localparam [1:0] KG_TRACE_CTRL_REARM_BIT = 2'd0;
localparam [1:0] KG_TRACE_CTRL_FREEZE_BIT = 2'd1;

/* verilator lint_on UNUSEDPARAM */
