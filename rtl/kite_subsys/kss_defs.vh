// kite-subsys shared constants: address map, APB slots, register offsets and fields,
// interrupt bit positions and the ID. Included inside the body of every module; values
// are those of the specification.

// Each module uses only some of these names; the rest are not a design fault.
/* verilator lint_off UNUSEDPARAM */

// Parameter ranges, checked at elaboration in the top level. A zero-wait APB access is
// granted in its cycle 2, so the guard's TIMEOUT must exceed 2.
localparam integer KSS_ADDR_W = 30;
localparam integer KSS_TIMEOUT_MIN = 3;
localparam integer KSS_EXT_IRQ_W_MIN = 1;
localparam integer KSS_EXT_IRQ_W_MAX = 8;

// Address map on word addresses (byte address bits 31..2). The RAM window is the
// guard's: top three bits 000.
localparam [2:0] KSS_RAM_TOP = 3'b000;
localparam integer KSS_RAM_TOP_LSB = 27;
// APB window: byte addresses 0x2001_0000 .. 0x2001_FFFF, sixteen 4 KB slots.
localparam [15:0] KSS_APB_BASE = 16'h2001;
localparam integer KSS_APB_BASE_LSB = 14;
localparam integer KSS_APB_SLOT_LSB = 10;
localparam integer KSS_APB_SLOT_W = 4;
localparam integer KSS_APB_OFFSET_W = 10;
// The two Plasma interrupt-controller words, byte 0x2000_0010 and 0x2000_0020.
localparam [29:0] KSS_PLASMA_IRQ_MASK_WORD = 30'h0800_0004;
localparam [29:0] KSS_PLASMA_IRQ_STATUS_WORD = 30'h0800_0008;

// APB slots: numbers in the address and bit positions of the bridge's slot selects.
localparam integer KSS_SLOT_SCRUB = 0;
localparam integer KSS_SLOT_LOCKSTEP = 1;
localparam integer KSS_SLOT_IRQMON = 2;
localparam integer KSS_SLOT_REGS = 3;
localparam integer KSS_SLOT_EXT = 4;
localparam [3:0] KSS_SLOT_REGS_NUM = 4'd3;
localparam [3:0] KSS_SLOT_LAST_NUM = 4'd4;
localparam integer KSS_APB_PADDR_W = 12;

// The write that starts kite_scrub's init: CTRL (byte 0x2001_0008, slot 0 offset 0x008)
// with bit INIT set (kite-scrub memory scrubber: specification, "Register map"); the word
// address is built from the APB window's fields: base, slot number 0, word offset.
localparam [11:0] KSS_SCRUB_CTRL_OFFSET = 12'h008;
localparam [29:0] KSS_SCRUB_CTRL_WORD = {KSS_APB_BASE, 4'd0, KSS_SCRUB_CTRL_OFFSET[11:2]};
localparam integer KSS_SCRUB_CTRL_INIT_BIT = 8;

// Subsystem register byte offsets (slot 3); the Plasma words map to the same offsets.
localparam [11:0] KSS_REG_ID = 12'h000;
localparam [11:0] KSS_REG_CONFIG = 12'h004;
localparam [11:0] KSS_REG_IRQ_MASK = 12'h010;
localparam [11:0] KSS_REG_IRQ_STATUS = 12'h020;
localparam [11:0] KSS_REG_IRQ_PENDING = 12'h024;
localparam [11:0] KSS_REG_BUSERR_STATUS = 12'h030;
localparam [11:0] KSS_REG_BUSERR_ADDR = 12'h034;
localparam [11:0] KSS_REG_SYS_STATUS = 12'h040;

// ID: block code "KY", version 0.1.
localparam [31:0] KSS_ID_VALUE = 32'h4B59_0001;

// CONFIG fields.
localparam integer KSS_CONFIG_EXT_IRQ_W_LSB = 0;
localparam integer KSS_CONFIG_DELAY_LSB = 4;
localparam integer KSS_CONFIG_RAM_LSB = 8;
localparam integer KSS_CONFIG_TIMEOUT_LSB = 16;

// Interrupt status bits; the external lines start at KSS_IRQ_EXT_LSB.
localparam integer KSS_IRQ_GUARD_FAULT = 0;
localparam integer KSS_IRQ_SCRUB_UE = 1;
localparam integer KSS_IRQ_SCRUB_CE = 2;
localparam integer KSS_IRQ_SCRUB_PASS = 3;
localparam integer KSS_IRQ_IRQMON_ALARM = 4;
localparam integer KSS_IRQ_BUS_ERROR = 5;
localparam integer KSS_IRQ_EXT_LSB = 8;
// Lines watched by kite_irqmon: the four sources software clears, then at most four
// external lines.
localparam integer KSS_MON_FIXED_LINES = 4;
localparam integer KSS_MON_EXT_MAX = 4;

// BUSERR_STATUS fields and bus-error kinds.
localparam integer KSS_BUSERR_ERROR_BIT = 0;
localparam integer KSS_BUSERR_WRITE_BIT = 1;
localparam integer KSS_BUSERR_KIND_LSB = 2;
localparam [1:0] KSS_BUSERR_PSLVERR = 2'd0;
localparam [1:0] KSS_BUSERR_UNMAPPED = 2'd1;
localparam [1:0] KSS_BUSERR_SUBWORD = 2'd2;

// SYS_STATUS fields.
localparam integer KSS_SYS_CORE_RST_BIT = 0;
localparam integer KSS_SYS_INIT_DONE_BIT = 1;
localparam integer KSS_SYS_FAULT_BIT = 2;
localparam integer KSS_SYS_TRACE_FROZEN_BIT = 3;
localparam integer KSS_SYS_LOCKSTEP_BIT = 4;
localparam integer KSS_SYS_RST_REQ_BIT = 5;

// Loader status lines (kite_jtag sys_status): bit 0 core in reset, then guard fault,
// guard trace_frozen, lockstep error.
localparam integer KSS_JTAG_STATUS_W = 4;

// APB bridge states.
localparam [1:0] KSS_BR_IDLE = 2'd0;
localparam [1:0] KSS_BR_SETUP = 2'd1;
localparam [1:0] KSS_BR_ACCESS = 2'd2;
localparam [1:0] KSS_BR_ERROR = 2'd3;
localparam integer KSS_APB_SLOTS = 5;
localparam [11:0] KSS_PLASMA_MASK_OFFSET = 12'h010;
localparam [11:0] KSS_PLASMA_STATUS_OFFSET = 12'h020;

// Lockstep input bundle of the subsystem: kite_lockstep's layout, IN_W 35.
localparam integer KSS_LS_IN_W = 35;

/* verilator lint_on UNUSEDPARAM */
