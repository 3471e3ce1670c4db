// Bound checker for kss_apb_bridge, from the specification's "APB bridge": the AMBA 3 APB
// sequence (every SETUP of slots 0..3 with its ACCESS unless the write is aborted), address
// and data stable through ACCESS, one transfer per request, the grant only at a completion,
// a withdrawn request ended in its own cycle, and the flag of a kite_scrub CTRL.INIT write.
module kss_apb_bridge_sva #(
    parameter integer ADDR_W = 30
) (
    input wire clk,
    input wire rst,
    input wire s_req,
    input wire s_port_req,
    input wire s_core_req,
    input wire [ADDR_W-1:0] s_addr,
    input wire [3:0] s_we,
    // Only the INIT bit of the write data names the write that starts the init.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [31:0] s_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire s_grant,
    input wire [31:0] s_rdata,
    input wire [4:0] m_apb_psel,
    input wire m_apb_penable,
    input wire m_apb_pwrite,
    input wire [11:0] m_apb_paddr,
    input wire [31:0] m_apb_pwdata,
    input wire [4:0] m_apb_pready,
    input wire [4:0] m_apb_pslverr,
    input wire err_valid,
    input wire init_transfer,
    input wire [1:0] state_reg
);
  // Simulation-only checker state: valid from the first reset edge, so this one flag needs
  // a known power-up value; the design's own state never relies on one.
  /* verilator lint_off PROCASSINIT */
  logic seen_reset_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk) if (rst) seen_reset_reg <= 1'b1;

  // The bridge's states, and the write that starts kite_scrub's init written again from the
  // specification's register map (CTRL at byte 0x2001_0008, slot 0 offset 0x008, bit INIT).
  localparam logic [1:0] BR_IDLE = 2'd0;
  localparam logic [1:0] BR_SETUP = 2'd1;
  localparam logic [1:0] BR_ACCESS = 2'd2;
  localparam logic [1:0] BR_ERROR = 2'd3;
  localparam logic [29:0] SCRUB_CTRL_WORD = 30'h0800_4002;
  localparam integer SCRUB_CTRL_INIT_BIT = 8;

  logic apb_setup;
  logic apb_access;
  logic sel_pready;
  logic sel_pslverr;
  assign apb_setup   = (m_apb_psel != 5'b00000) && !m_apb_penable;
  assign apb_access  = (m_apb_psel != 5'b00000) && m_apb_penable;
  assign sel_pready  = |(m_apb_pready & m_apb_psel);
  assign sel_pslverr = |(m_apb_pslverr & m_apb_psel);

  // The guard's abort: the port's request low with the core's request at the guard high (a
  // low port request with the core's low is an idle port or a dropped paused request).
  logic port_abort;
  assign port_abort = !s_port_req && s_core_req;

  // Bus values of the previous cycle, and whether the request on the port already had its
  // SETUP (set by a SETUP, cleared by a grant or a withdrawal).
  logic [4:0] last_psel_reg;
  logic [11:0] last_paddr_reg;
  logic last_pwrite_reg;
  logic [31:0] last_pwdata_reg;
  logic last_setup_reg;
  logic last_waiting_reg;
  logic last_read_done_reg;
  logic last_foreign_access_reg;
  logic transfer_open_reg;
  // The transfer's own request (the specification's kept): the bridge request was high in
  // the SETUP cycle, and a waiting ACCESS keeps it. A request in the window in an ACCESS
  // after a SETUP without it (a new one after a moved request) is not this transfer's.
  logic transfer_kept_reg;
  logic own_request;
  logic last_req_reg;
  logic [3:0] last_we_reg;
  always_ff @(posedge clk) begin
    last_psel_reg <= m_apb_psel;
    last_paddr_reg <= m_apb_paddr;
    last_pwrite_reg <= m_apb_pwrite;
    last_pwdata_reg <= m_apb_pwdata;
    last_setup_reg <= !rst && apb_setup;
    last_waiting_reg <= !rst && (apb_setup || apb_access && !sel_pready);
    last_read_done_reg <= !rst && own_request && apb_access && sel_pready && !m_apb_pwrite &&
        !sel_pslverr;
    last_foreign_access_reg <= !rst && apb_access && !transfer_kept_reg;
    transfer_kept_reg <= !rst && ((apb_setup && s_req) ||
        (apb_access && !sel_pready && transfer_kept_reg));
    transfer_open_reg <= !rst && s_req && !s_grant && (transfer_open_reg || apb_setup);
    last_req_reg <= !rst && s_req;
    last_we_reg <= s_we;
  end
  assign own_request = s_req && transfer_kept_reg;

  // The checker's own copy of the flag: a SETUP carries the request of the cycle before (the
  // idle cycle that took it), and an ACCESS the transfer of its SETUP; in the window, word
  // 0x0800_4002 is slot 0 at PADDR 0x008.
  logic req_ctrl_init;
  logic last_req_ctrl_init_reg;
  logic exp_init_transfer;
  logic last_exp_init_transfer_reg;
  assign req_ctrl_init = (s_addr == SCRUB_CTRL_WORD) && (s_we != 4'b0000) &&
      s_wdata[SCRUB_CTRL_INIT_BIT];
  always_ff @(posedge clk) begin
    last_req_ctrl_init_reg <= req_ctrl_init;
    last_exp_init_transfer_reg <= exp_init_transfer;
  end
  assign exp_init_transfer = (state_reg == BR_SETUP) ? last_req_ctrl_init_reg :
      (state_reg == BR_ACCESS) ? last_exp_init_transfer_reg : 1'b0;

  a_penable_with_psel :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      m_apb_penable |-> (m_apb_psel != 5'b00000))
  else $error("bridge: PENABLE without PSEL");

  a_one_slot :
  assert property (@(posedge clk) disable iff (!seen_reset_reg) $onehot0(m_apb_psel))
  else $error("bridge: PSEL %b selects several slots", m_apb_psel);

  // A SETUP of slots 0..3 is followed by its ACCESS whatever became of the port's request
  // (hold break, moved request granted elsewhere, idle port), except an aborted write, whose
  // ACCESS is withheld so that it reaches no register.
  a_internal_setup_then_access :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      (last_setup_reg && !last_psel_reg[4]) |->
      ((last_pwrite_reg && port_abort) ? (m_apb_psel == 5'b00000) && !m_apb_penable :
                                         apb_access && (m_apb_psel == last_psel_reg)))
  else $error("bridge: SETUP of slots 0..3 not followed by its ACCESS, or an aborted write sent");

  // Slot 4's SETUP is followed by its ACCESS while still requested; an abort, an idle port or
  // a move ends the transfer.
  a_external_setup_then_access :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      (last_setup_reg && last_psel_reg[4]) |->
      (s_req ? apb_access && (m_apb_psel == last_psel_reg) :
               (m_apb_psel == 5'b00000) && !m_apb_penable))
  else $error("bridge: SETUP of slot 4 not followed by its ACCESS, or kept without the request");

  a_access_holds :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      apb_access |-> last_waiting_reg && (m_apb_psel == last_psel_reg) &&
                     (m_apb_paddr == last_paddr_reg) && (m_apb_pwrite == last_pwrite_reg) &&
                     (m_apb_pwdata == last_pwdata_reg))
  else $error("bridge: ACCESS without its SETUP, or address or data changed in it");

  // A waiting ACCESS goes on until PREADY or the request ends.
  a_waiting_access_continues :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      (last_waiting_reg && !last_setup_reg) |-> apb_access || !s_req)
  else $error("bridge: a waiting ACCESS dropped with the request still on the port");

  a_one_setup_per_request :
  assert property (@(posedge clk) disable iff (!seen_reset_reg) apb_setup |-> !transfer_open_reg)
  else $error("bridge: second SETUP for one request");

  // No transfer starts in the guard's abort or an idle cycle, and no write's ACCESS is sent
  // in the abort cycle; a read's ACCESS of slots 0..3 is (a register read changes nothing).
  a_no_setup_without_port_request :
  assert property (@(posedge clk) disable iff (!seen_reset_reg) !s_port_req |-> !apb_setup)
  else $error("bridge: SETUP in the guard's abort or an idle cycle");

  a_no_write_access_in_abort :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      port_abort |-> !(apb_access && m_apb_pwrite))
  else $error("bridge: a write's ACCESS sent in the guard's abort cycle");

  // The decode qualifies the bridge's grant with the bridge's request (its own checker).
  a_no_event_without_request :
  assert property (@(posedge clk) disable iff (!seen_reset_reg) !s_req |-> !err_valid)
  else $error("bridge: bus error for a withdrawn request");

  a_moved_request_only_internal :
  assert property (@(posedge clk) disable iff (!seen_reset_reg) !s_req |-> !m_apb_psel[4])
  else $error("bridge: slot 4 kept for a request moved out of the window");

  // The bus comes from flops: a SETUP never starts in the cycle the request arrives.
  a_setup_from_registered_request :
  assert property (@(posedge clk) disable iff (!seen_reset_reg) apb_setup |-> last_req_reg)
  else $error("bridge: SETUP without a request in the cycle before");

  // An ACCESS for a request that left the window in SETUP ends the transfer; a request in
  // the window then is captured anew from the next cycle.
  a_idle_after_foreign_access :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      last_foreign_access_reg |-> state_reg == BR_IDLE)
  else $error("bridge: not idle after an ACCESS whose request had left the window");

  // Only an internal slot's SETUP for a moved request goes on to its ACCESS.
  a_idle_after_withdrawal :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      (!s_req && !(apb_setup && !m_apb_psel[4])) |=> state_reg == BR_IDLE)
  else $error("bridge: not idle after a withdrawal");

  a_subword_never_sent :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      (apb_setup && m_apb_pwrite) |-> (last_we_reg == 4'b1111))
  else $error("bridge: sub-word write %b sent to APB", last_we_reg);

  a_grant_at_completion :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      s_grant |-> (apb_access && sel_pready && transfer_kept_reg) ||
                  ((m_apb_psel == 5'b00000) && (state_reg == BR_ERROR) && (err_valid || !s_req)))
  else $error("bridge: grant without a completion");

  a_error_is_completion :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      err_valid |-> s_grant && s_req && (!apb_access || sel_pslverr))
  else $error("bridge: bus error event without its completion");

  // The phase the flag's check reads is the one on the bus whenever PSEL is high.
  a_phase_on_bus :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      (m_apb_psel != 5'b00000) |-> (state_reg == (m_apb_penable ? BR_ACCESS : BR_SETUP)))
  else $error("bridge: PSEL high in state %0d with PENABLE %b", state_reg, m_apb_penable);

  // The flag, high in SETUP and ACCESS of a CTRL.INIT write (also in a SETUP whose PSEL the
  // abort keeps low, and after a hold break has moved the request away) and low otherwise.
  a_init_transfer_raised :
  assert property (@(posedge clk) disable iff (!seen_reset_reg) exp_init_transfer |-> init_transfer)
  else $error("bridge: init_transfer low in the SETUP or ACCESS of a CTRL.INIT write");

  a_init_transfer_only_init_write :
  assert property (@(posedge clk) disable iff (!seen_reset_reg) init_transfer |-> exp_init_transfer)
  else $error("bridge: init_transfer high in state %0d, no CTRL.INIT write", state_reg);

  a_rdata_only_in_data_phase :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      !last_read_done_reg |-> s_rdata == 32'd0)
  else $error("bridge: read data outside the data phase of a read");

  c_internal_access_port_idle :
  cover property (@(posedge clk) disable iff (!seen_reset_reg)
      last_setup_reg && !last_psel_reg[4] && apb_access && !s_port_req && !s_core_req);

  c_aborted_write_withheld :
  cover property (@(posedge clk) disable iff (!seen_reset_reg)
      last_setup_reg && !last_psel_reg[4] && last_pwrite_reg && port_abort &&
      (m_apb_psel == 5'b00000));

  c_read_access_in_abort :
  cover property (@(posedge clk) disable iff (!seen_reset_reg)
      last_setup_reg && !last_psel_reg[4] && apb_access && !m_apb_pwrite && port_abort);

  c_init_transfer_after_move :
  cover property (@(posedge clk) disable iff (!seen_reset_reg) init_transfer && !s_req);

  c_new_request_after_move :
  cover property (@(posedge clk) disable iff (!seen_reset_reg)
      apb_access && !transfer_kept_reg && s_req);

  // The word address is checked by the decode's checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_addr;
  assign unused_addr = ^s_addr;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

bind kss_apb_bridge kss_apb_bridge_sva #(
    .ADDR_W(ADDR_W)
) u_kss_apb_bridge_sva (
    .clk(clk),
    .rst(rst),
    .s_req(s_req),
    .s_port_req(s_port_req),
    .s_core_req(s_core_req),
    .s_addr(s_addr),
    .s_we(s_we),
    .s_wdata(s_wdata),
    .s_grant(s_grant),
    .s_rdata(s_rdata),
    .m_apb_psel(m_apb_psel),
    .m_apb_penable(m_apb_penable),
    .m_apb_pwrite(m_apb_pwrite),
    .m_apb_paddr(m_apb_paddr),
    .m_apb_pwdata(m_apb_pwdata),
    .m_apb_pready(m_apb_pready),
    .m_apb_pslverr(m_apb_pslverr),
    .err_valid(err_valid),
    .init_transfer(init_transfer),
    .state_reg(state_reg)
);
