// kite-subsys core reset and masters' hold: the system reset, the loader's core-reset
// request or a running RAM init hold the core through one flop, which rises only at an
// access boundary of the core port; the core's request is held from the guard while the
// core is held, and the loader's request and grant while the init runs or the core's
// write of kite_scrub CTRL.INIT is in flight.

module kss_reset (
    input  wire        clk,
    input  wire        rst,
    input  wire        core_rst_req,
    input  wire        init_done,
    // The core's request as the core drives it; the request to the guard through the hold;
    // the guard's grant to the core.
    input  wire        s_core_req,
    output wire        m_core_req,
    input  wire        m_core_grant,
    // The core's request fields as the core drives them, for the CTRL.INIT compare. Only
    // the INIT bit of the write data tells the init's start from another CTRL write.
    input  wire [29:0] s_core_addr,
    input  wire [ 3:0] s_core_we,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [31:0] s_core_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    // The bridge's flag: its transfer in SETUP or ACCESS is a write of kite_scrub CTRL.INIT.
    input  wire        init_transfer,
    // The loader's request to the guard and the guard's grant back, held during the init
    // and the write that starts it.
    input  wire        s_dbg_req,
    output wire        s_dbg_grant,
    output wire        m_dbg_req,
    input  wire        m_dbg_grant,
    output wire        core_rst
);

  `include "kss_defs.vh"

  reg  core_rst_reg;
  wire core_rst_next;
  wire reset_due;
  wire core_run;
  wire core_paused;
  wire core_init_req;
  wire init_write;
  wire loader_run;

  // The request is an input only: the core reset this flop drives never clears it.
  assign reset_due = core_rst_req | ~init_done;

  // Paused at the guard: the request the guard receives, un-granted. Raising the reset
  // then would cut the paused access and break the guard's hold rule, so a reset due waits
  // for the grant or the guard's abort; falling needs no such wait. A held core is never
  // paused at the guard (its request is held off below), so one expression serves both
  // the held and the running core.
  assign core_paused = m_core_req & ~m_core_grant;
  assign core_rst_next = reset_due & ~core_paused;

  always @(posedge clk) begin
    if (rst) begin
      core_rst_reg <= 1'b1;
    end else begin
      core_rst_reg <= core_rst_next;
    end
  end

  // A held core may keep requesting, and a request during the init would be paused past
  // any legal TIMEOUT and aborted by the guard, so neither reaches the guard. Both terms
  // are flops, so the core's late request passes a single AND on its way to the guard.
  assign core_run = ~core_rst_reg & init_done;
  assign m_core_req = s_core_req & core_run;

  // The write that starts the init, in flight: the core's request at the guard in every
  // cycle the core presents it, and the bridge's SETUP and ACCESS. A loader access
  // accepted meanwhile would wait behind the core's write, meet the init on the RAM and
  // time out, so the loader is held until init_done takes over. The compare reads the
  // request as the core presents it, before the guard's checks, and branches off after
  // the guard's request gate, so the core's path to the guard stays one AND; it ends in
  // the guard's bring-up slot and the loader's flops, a register path, not a feed-through.
  assign core_init_req = m_core_req & (s_core_addr == KSS_SCRUB_CTRL_WORD) &
      (s_core_we == 4'b1111) & s_core_wdata[KSS_SCRUB_CTRL_INIT_BIT];
  assign init_write = core_init_req | init_transfer;

  // The guard's bring-up grant comes from its empty slot, not from the request, so it is
  // held with the request: a loader access presented during the init or the write that
  // starts it waits for the first cycle free of both.
  assign loader_run = init_done & ~init_write;
  assign m_dbg_req = s_dbg_req & loader_run;
  assign s_dbg_grant = m_dbg_grant & loader_run;

  assign core_rst = core_rst_reg;

endmodule
