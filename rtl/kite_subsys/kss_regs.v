// kite-subsys registers (APB slot 3): ID and configuration, the Plasma-compatible
// interrupt controller with the core's interrupt flop, the bus-error record and the
// system status word.

module kss_regs #(
    parameter integer EXT_IRQ_W = 4,
    parameter integer DELAY = 2,
    parameter integer RAM_BYTES_LOG2 = 13,
    parameter integer TIMEOUT = 256
) (
    input wire clk,
    input wire rst,

    // APB completer.
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,

    // Interrupt sources, registered levels in their blocks (external lines as they come).
    input wire                 src_fault,
    input wire                 src_scrub_ue,
    input wire                 src_scrub_ce,
    input wire                 src_scrub_pass,
    input wire                 src_irqmon_alarm,
    input wire [EXT_IRQ_W-1:0] ext_irq,

    // Bus-error event from the bridge.
    input wire        err_valid,
    input wire [31:0] err_addr,
    input wire        err_write,
    input wire [ 1:0] err_kind,

    // System status levels.
    input wire core_rst,
    input wire init_done,
    input wire trace_frozen,
    input wire lockstep_error,
    input wire core_rst_req,

    // Masked status lines and the core's interrupt.
    output wire [8+EXT_IRQ_W-1:0] irq_pending,
    output wire                   core_irq
);

  `include "kss_defs.vh"

  localparam integer IRQ_N = KSS_IRQ_EXT_LSB + EXT_IRQ_W;
  // CONFIG fields: [3:0] EXT_IRQ_W, [5:4] DELAY, [12:8] RAM_BYTES_LOG2, [24:16] TIMEOUT.
  localparam [3:0] CFG_EXT_IRQ_W = EXT_IRQ_W[3:0];
  localparam [1:0] CFG_DELAY = DELAY[1:0];
  localparam [4:0] CFG_RAM = RAM_BYTES_LOG2[4:0];
  localparam [8:0] CFG_TIMEOUT = TIMEOUT[8:0];

  reg  [IRQ_N-1:0] mask_reg;
  wire [IRQ_N-1:0] mask_next;
  wire [IRQ_N-1:0] irq_status;

  reg              buserr_reg;
  wire             buserr_next;
  reg              buserr_write_reg;
  reg  [      1:0] buserr_kind_reg;
  reg  [     31:0] buserr_addr_reg;
  wire             buserr_take;

  reg              core_irq_reg;
  wire             core_irq_next;

  wire             apb_access;
  wire             apb_write;
  wire [      9:0] reg_word;
  reg  [     31:0] read_value;
  reg              reg_mapped;
  wire             write_mask;
  wire             clear_buserr;
  wire [     31:0] config_value;
  wire [     31:0] buserr_value;
  wire [     31:0] sys_value;

  assign irq_status = {
    ext_irq,
    2'b00,
    buserr_reg,
    src_irqmon_alarm,
    src_scrub_pass,
    src_scrub_ce,
    src_scrub_ue,
    src_fault
  };
  assign irq_pending = irq_status & mask_reg;
  assign core_irq_next = |irq_pending;
  assign core_irq = core_irq_reg;

  // Registers are words: the byte offset's low bits carry no meaning.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_paddr = &{1'b0, s_apb_paddr[1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  assign apb_access = s_apb_psel & s_apb_penable;
  assign apb_write = apb_access & s_apb_pwrite;
  assign reg_word = s_apb_paddr[11:2];

  assign write_mask = apb_write & (reg_word == KSS_REG_IRQ_MASK[11:2]);
  assign clear_buserr = apb_write & (reg_word == KSS_REG_BUSERR_STATUS[11:2]) &
      s_apb_pwdata[KSS_BUSERR_ERROR_BIT];
  assign mask_next = write_mask ? s_apb_pwdata[IRQ_N-1:0] : mask_reg;

  // The first error since ERROR was clear is kept; an event and a clear cannot meet, as
  // both are completions of the one bridge.
  assign buserr_take = err_valid & ~buserr_reg;
  assign buserr_next = err_valid | (buserr_reg & ~clear_buserr);

  always @(posedge clk) begin
    if (rst) begin
      mask_reg <= {IRQ_N{1'b0}};
      buserr_reg <= 1'b0;
      buserr_write_reg <= 1'b0;
      buserr_kind_reg <= 2'd0;
      buserr_addr_reg <= 32'd0;
      core_irq_reg <= 1'b0;
    end else begin
      mask_reg   <= mask_next;
      buserr_reg <= buserr_next;
      if (buserr_take) begin
        buserr_write_reg <= err_write;
        buserr_kind_reg  <= err_kind;
        buserr_addr_reg  <= err_addr;
      end
      core_irq_reg <= core_irq_next;
    end
  end

  assign config_value = {7'd0, CFG_TIMEOUT, 3'd0, CFG_RAM, 2'd0, CFG_DELAY, CFG_EXT_IRQ_W};
  assign buserr_value = {28'd0, buserr_kind_reg, buserr_write_reg, buserr_reg};
  assign sys_value = {
    26'd0, core_rst_req, lockstep_error, trace_frozen, src_fault, init_done, core_rst
  };

  always @(*) begin
    reg_mapped = 1'b1;
    case (reg_word)
      KSS_REG_ID[11:2]: read_value = KSS_ID_VALUE;
      KSS_REG_CONFIG[11:2]: read_value = config_value;
      KSS_REG_IRQ_MASK[11:2]: read_value = {{(32 - IRQ_N) {1'b0}}, mask_reg};
      KSS_REG_IRQ_STATUS[11:2]: read_value = {{(32 - IRQ_N) {1'b0}}, irq_status};
      KSS_REG_IRQ_PENDING[11:2]: read_value = {{(32 - IRQ_N) {1'b0}}, irq_pending};
      KSS_REG_BUSERR_STATUS[11:2]: read_value = buserr_value;
      KSS_REG_BUSERR_ADDR[11:2]: read_value = buserr_addr_reg;
      KSS_REG_SYS_STATUS[11:2]: read_value = sys_value;
      default: begin
        read_value = 32'd0;
        reg_mapped = 1'b0;
      end
    endcase
  end

  // Zero wait states; read data and error only in the access phase.
  assign s_apb_pready  = 1'b1;
  assign s_apb_prdata  = (apb_access & ~s_apb_pwrite & reg_mapped) ? read_value : 32'd0;
  assign s_apb_pslverr = apb_access & ~reg_mapped;

endmodule
