// kite-lockstep shared constants: input bundle layout, compare fields, register map, codes.
// Included inside the body of every module; layouts are those of the specification.

// Each module uses only some of these names; the rest are not a design fault.
/* verilator lint_off UNUSEDPARAM */

// Parameter ranges, checked at elaboration in the top level.
localparam integer KL_DELAY_MIN = 0;
localparam integer KL_DELAY_MAX = 3;
localparam integer KL_IN_W_MIN = 35;
localparam integer KL_IN_W_MAX = 64;
localparam integer KL_ADDR_W_MIN = 12;
localparam integer KL_ADDR_W_MAX = 30;
localparam integer KL_AUX_W_MIN = 1;
localparam integer KL_AUX_W_MAX = 32;
localparam integer KL_COUNT_W_MIN = 2;
localparam integer KL_COUNT_W_MAX = 32;

// Core input bundle: read data, pause, interrupt, core reset; further inputs above.
localparam integer KL_IN_RDATA_LSB = 0;
localparam integer KL_IN_RDATA_W = 32;
localparam integer KL_IN_PAUSE_BIT = 32;
localparam integer KL_IN_IRQ_BIT = 33;
localparam integer KL_IN_RESET_BIT = 34;

// Compared output vector: request at bit 0, then address, enables, write data, aux.
// The address starts at bit 1; the later fields move with ADDR_W, so
// CMP_W = KL_CMP_FIXED_W + ADDR_W + AUX_W.
localparam integer KL_CMP_REQ_BIT = 0;
localparam integer KL_CMP_ADDR_LSB = 1;
localparam integer KL_WE_W = 4;
localparam integer KL_WDATA_W = 32;
localparam integer KL_CMP_FIXED_W = 37;

// Field numbers: bit positions in every fields mask.
localparam integer KL_FIELD_REQ = 0;
localparam integer KL_FIELD_ADDR = 1;
localparam integer KL_FIELD_WE = 2;
localparam integer KL_FIELD_WDATA = 3;
localparam integer KL_FIELD_AUX = 4;
localparam integer KL_FIELDS_W = 5;

// Group numbers: bit positions in the record's groups field.
localparam integer KL_GROUP_MEM = 0;
localparam integer KL_GROUP_AUX = 1;
localparam integer KL_GROUPS_W = 2;

// Cycle counter and stamp width.
localparam integer KL_STAMP_W = 32;

// Register byte offsets; s_apb_paddr[11:2] selects the register.
localparam integer KL_APB_ADDR_W = 12;
localparam [11:0] KL_REG_ID = 12'h000;
localparam [11:0] KL_REG_CONFIG = 12'h004;
localparam [11:0] KL_REG_CTRL = 12'h008;
localparam [11:0] KL_REG_STATUS = 12'h00C;
localparam [11:0] KL_REG_COUNT = 12'h010;
localparam [11:0] KL_REG_FIRST_INFO = 12'h014;
localparam [11:0] KL_REG_FIRST_STAMP = 12'h018;
localparam [11:0] KL_REG_FIRST_PRI_ADDR = 12'h01C;
localparam [11:0] KL_REG_FIRST_SHD_ADDR = 12'h020;
localparam [11:0] KL_REG_INJECT = 12'h024;
localparam [11:0] KL_REG_CYCLE = 12'h028;
localparam [11:0] KL_REG_CHECK = 12'h02C;

// ID: block code "KL", version 1.0 (major 1, minor 0).
localparam [31:0] KL_ID_VALUE = 32'h4B4C_0100;

// CONFIG field positions.
localparam integer KL_CONFIG_DELAY_LSB = 0;
localparam integer KL_CONFIG_AUX_W_LSB = 8;
localparam integer KL_CONFIG_ADDR_W_LSB = 16;
localparam integer KL_CONFIG_COUNT_W_LSB = 24;

// CTRL bits and reset value (both groups enabled).
localparam integer KL_CTRL_MEM_EN_BIT = 0;
localparam integer KL_CTRL_AUX_EN_BIT = 1;
localparam integer KL_CTRL_INJ_ERR_BIT = 2;
localparam integer KL_CTRL_W = 3;
localparam [2:0] KL_CTRL_RESET = 3'b011;

// STATUS bits, write-one-to-clear.
localparam integer KL_STATUS_MISMATCH_BIT = 0;
localparam integer KL_STATUS_INJECTED_BIT = 1;
localparam integer KL_STATUS_ERROR_BIT = 2;
localparam integer KL_STATUS_CMP_FAULT_BIT = 3;
localparam integer KL_STATUS_W = 4;

// FIRST_INFO field positions.
localparam integer KL_INFO_FIELDS_LSB = 0;
localparam integer KL_INFO_GROUPS_LSB = 8;
localparam integer KL_INFO_PRI_REQ_BIT = 16;
localparam integer KL_INFO_SHD_REQ_BIT = 17;

// INJECT field positions.
localparam integer KL_INJ_INDEX_LSB = 0;
localparam integer KL_INJ_INDEX_W = 7;
localparam integer KL_INJ_ARM_BIT = 8;
localparam integer KL_INJ_PENDING_BIT = 8;
localparam integer KL_INJ_ONLY_A_BIT = 12;
localparam integer KL_INJ_ONLY_B_BIT = 13;
localparam integer KL_INJ_FIELDS_LSB = 16;

// CHECK field positions: both units' registered results (active high) and the pair.
localparam integer KL_CHECK_A_FIELDS_LSB = 0;
localparam integer KL_CHECK_A_ANY_BIT = 5;
localparam integer KL_CHECK_B_FIELDS_LSB = 8;
localparam integer KL_CHECK_B_ANY_BIT = 13;
localparam integer KL_CHECK_ERROR_P_BIT = 16;
localparam integer KL_CHECK_ERROR_N_BIT = 17;

// Two-rail error pair: its complementary reset value.
localparam [0:0] KL_ERROR_P_RESET = 1'b0;
localparam [0:0] KL_ERROR_N_RESET = 1'b1;

/* verilator lint_on UNUSEDPARAM */
