// kite-subsys APB bridge: one memory-port request to one AMBA 3 APB transfer on five
// slots, with the bus driven from flops (SETUP in the request's second cycle); the grant
// comes with PREADY. A SETUP sent to the blocks' completers (slots 0..3) gets its ACCESS
// unless the guard aborts a write; slot 4's transfer ends with its request. Bus errors go
// out as events; a flag marks a transfer that is the write starting kite_scrub's init.

module kss_apb_bridge #(
    parameter integer ADDR_W = 30
) (
    input wire clk,
    input wire rst,

    // Memory-port request, already qualified by the bridge's window, and the port's own
    // request (low only in the guard's abort cycle, a dropped request or an idle cycle).
    input  wire              s_req,
    input  wire              s_port_req,
    // The core's request as the guard receives it (kss_reset's m_core_req): with the port's
    // request low it tells the guard's abort (core still requesting) from a dropped request.
    input  wire              s_core_req,
    input  wire [ADDR_W-1:0] s_addr,
    input  wire [       3:0] s_we,
    input  wire [      31:0] s_wdata,
    output wire              s_grant,
    output wire [      31:0] s_rdata,

    // APB requester: one select per slot, the rest shared.
    output wire [  4:0] m_apb_psel,
    output wire         m_apb_penable,
    output wire         m_apb_pwrite,
    output wire [ 11:0] m_apb_paddr,
    output wire [ 31:0] m_apb_pwdata,
    input  wire [159:0] m_apb_prdata,
    input  wire [  4:0] m_apb_pready,
    input  wire [  4:0] m_apb_pslverr,

    // Bus-error event, in the cycle of its completion.
    output wire        err_valid,
    output wire [31:0] err_addr,
    output wire        err_write,
    output wire [ 1:0] err_kind,

    // High in SETUP and ACCESS when the captured transfer is a write of kite_scrub CTRL with
    // bit INIT set: the write that starts the init (from flops only).
    output wire init_transfer
);

  `include "kss_defs.vh"

  reg     [               1:0] state_reg;
  reg     [               1:0] state_next;
  reg     [              31:0] rdata_reg;
  wire    [              31:0] rdata_next;
  // The bridge request was still there in SETUP: only then is a request in ACCESS the
  // transfer's own (a new one after a moved request must not take the old result).
  reg                          kept_reg;
  wire                         transfer_req;

  // Captured request: data registers, loaded in every IDLE cycle.
  reg     [        ADDR_W-1:0] addr_reg;
  reg     [ KSS_APB_SLOTS-1:0] slot_reg;
  reg     [              11:0] paddr_reg;
  reg                          write_reg;
  reg     [              31:0] wdata_reg;
  wire                         capture;

  // Decode of the request on the port.
  wire                         plasma_mask;
  wire                         plasma_status;
  wire                         plasma_hit;
  wire    [KSS_APB_SLOT_W-1:0] slot_num;
  wire    [ KSS_APB_SLOTS-1:0] req_slot;
  wire    [              11:0] req_paddr;
  wire                         req_write;
  wire                         req_subword;
  wire                         req_ok;

  // Phases and completion.
  wire                         state_idle;
  wire                         state_setup;
  wire                         state_access;
  wire                         state_error;
  wire                         slot_internal;
  wire                         aborted_write;
  wire                         setup_on;
  wire                         access_on;
  wire                         bus_on;
  wire                         sel_pready;
  wire                         sel_pslverr;
  reg     [              31:0] sel_prdata;
  wire                         access_ends;
  wire                         access_done;
  wire                         error_done;
  wire                         scrub_ctrl_init;
  integer                      slot;

  assign state_idle = (state_reg == KSS_BR_IDLE);
  assign state_setup = (state_reg == KSS_BR_SETUP);
  assign state_access = (state_reg == KSS_BR_ACCESS);
  assign state_error = (state_reg == KSS_BR_ERROR);

  assign plasma_mask = (s_addr == KSS_PLASMA_IRQ_MASK_WORD);
  assign plasma_status = (s_addr == KSS_PLASMA_IRQ_STATUS_WORD);
  assign plasma_hit = plasma_mask | plasma_status;
  assign slot_num = plasma_hit ? KSS_SLOT_REGS_NUM : s_addr[KSS_APB_SLOT_LSB+:KSS_APB_SLOT_W];
  // An empty select names an unmapped slot.
  assign req_slot = (slot_num <= KSS_SLOT_LAST_NUM) ? (5'b00001 << slot_num) : 5'b00000;
  assign req_paddr = plasma_mask ? KSS_PLASMA_MASK_OFFSET :
      plasma_status ? KSS_PLASMA_STATUS_OFFSET : {s_addr[KSS_APB_OFFSET_W-1:0], 2'b00};
  assign req_write = (s_we != 4'b0000);
  // APB3 has no write strobes: only a full-word write is sent.
  assign req_subword = req_write & (s_we != 4'b1111);
  assign req_ok = (req_slot != 5'b00000) & ~req_subword;

  // Every idle cycle loads the data registers; only the cycle that takes a request leaves
  // the bridge, so the enable is a state flop rather than the late request.
  assign capture = state_idle;

  // Slot 4's completer may hold PREADY low, so its transfer ends in the first cycle without
  // the bridge request: the guard's abort, a move or a drop. The blocks' completers
  // (slots 0..3) answer in the ACCESS cycle and leave nothing in flight, so a SETUP sent to
  // them is not withdrawn: the port's request qualifies only the SETUP itself, and the
  // ACCESS follows whatever becomes of the request, its result discarded. The one exception
  // is the guard's abort of a write, whose ACCESS is not sent so that the aborted write
  // reaches no register. Only the core reaches the bridge, and with the core still
  // requesting at the guard a low port request is the abort, not a drop.
  assign slot_internal = ~slot_reg[KSS_SLOT_EXT];
  assign aborted_write = write_reg & ~s_port_req & s_core_req;
  assign setup_on = slot_internal ? s_port_req : s_req;
  assign access_on = slot_internal ? ~aborted_write : s_req;
  assign bus_on = (state_setup & setup_on) | (state_access & access_on);

  assign sel_pready = |(m_apb_pready & slot_reg);
  assign sel_pslverr = |(m_apb_pslverr & slot_reg);
  always @(*) begin
    sel_prdata = 32'd0;
    for (slot = 0; slot < KSS_APB_SLOTS; slot = slot + 1) begin
      sel_prdata = sel_prdata | ({32{slot_reg[slot]}} & m_apb_prdata[32*slot+:32]);
    end
  end

  // The grant leaves without the window term: the decode qualifies every target's grant
  // with that target's request, so a moved or dropped request is never granted, and the
  // window's compare stays off this feed-through path; kept_reg, a flop, keeps a request
  // that entered the window after SETUP from taking this transfer's end. The completion
  // itself needs the transfer's own request.
  assign transfer_req = s_req & kept_reg;
  assign access_ends = state_access & bus_on & sel_pready;
  assign access_done = access_ends & transfer_req;
  assign error_done = state_error & s_req;

  assign m_apb_psel = bus_on ? slot_reg : 5'b00000;
  assign m_apb_penable = state_access & bus_on;
  assign m_apb_pwrite = write_reg;
  assign m_apb_paddr = paddr_reg;
  assign m_apb_pwdata = wdata_reg;

  assign s_grant = (access_ends & kept_reg) | state_error;
  assign rdata_next = (access_done & ~write_reg & ~sel_pslverr) ? sel_prdata : 32'd0;
  assign s_rdata = rdata_reg;

  assign err_valid = (access_done & sel_pslverr) | error_done;
  assign err_addr = {addr_reg, 2'b00};
  assign err_write = write_reg;
  assign err_kind = state_access ? KSS_BUSERR_PSLVERR :
      (slot_reg == 5'b00000) ? KSS_BUSERR_UNMAPPED : KSS_BUSERR_SUBWORD;

  // The write that starts kite_scrub's init at the edge ending its ACCESS; kss_reset holds
  // the loader with it, also after a hold break has moved the core's request away in SETUP
  // (the ACCESS still performs the write). Only state and captured registers feed it, never
  // the bus qualifier, so it adds no path from the core port's late inputs and is high
  // also in a SETUP whose PSEL the abort keeps low.
  assign scrub_ctrl_init = slot_reg[KSS_SLOT_SCRUB] & write_reg &
      (paddr_reg == KSS_SCRUB_CTRL_OFFSET) & wdata_reg[KSS_SCRUB_CTRL_INIT_BIT];
  assign init_transfer = (state_setup | state_access) & scrub_ctrl_init;

  always @(*) begin
    case (state_reg)
      KSS_BR_IDLE: state_next = s_req ? (req_ok ? KSS_BR_SETUP : KSS_BR_ERROR) : KSS_BR_IDLE;
      KSS_BR_SETUP: state_next = bus_on ? KSS_BR_ACCESS : KSS_BR_IDLE;
      KSS_BR_ACCESS:
      state_next = (bus_on & transfer_req & ~sel_pready) ? KSS_BR_ACCESS : KSS_BR_IDLE;
      default: state_next = KSS_BR_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= KSS_BR_IDLE;
      rdata_reg <= 32'd0;
      kept_reg  <= 1'b0;
    end else begin
      state_reg <= state_next;
      rdata_reg <= rdata_next;
      if (state_setup) begin
        kept_reg <= s_req;
      end
    end
  end

  always @(posedge clk) begin
    if (capture) begin
      addr_reg  <= s_addr;
      slot_reg  <= req_slot;
      paddr_reg <= req_paddr;
      write_reg <= req_write;
      wdata_reg <= s_wdata;
    end
  end

endmodule
