// Formal harness for the whole of kite_jtag, both clocks free (multiclock): the four-phase
// handshake's order, the payload held while announced, one bring-up request per launch
// and none after either side's reset without a new launch, and core_rst_req two clk
// edges behind the tck side's request whatever rst does. Assumptions (specification,
// "Verification plan for release 1.0"): every tck high and low phase holds at least two
// rising clk edges; m_dbg_rvalid only in a cycle after a grant with no response since;
// trst_n, rst, tms, tdi, sys_status, grant and the response data free. The design starts
// in any state; checks start once TRST* has been low and an rst edge has passed.
module kite_jtag_props #(
    parameter [31:0] IDCODE = 32'h44B4_A001,
    parameter integer ADDR_W = 30,
    parameter integer SYS_STATUS_W = 4
) (
    input wire tck,
    input wire tms,
    input wire tdi,
    input wire trst_n,
    input wire [SYS_STATUS_W-1:0] sys_status,
    input wire clk,
    input wire rst,
    input wire m_dbg_grant,
    input wire m_dbg_rvalid,
    input wire [31:0] m_dbg_rdata,
    input wire [1:0] m_dbg_rresp
);
  `include "kj_defs.vh"

  wire tdo;
  wire tdo_oe;
  wire m_dbg_req;
  wire [ADDR_W-1:0] m_dbg_addr;
  wire [3:0] m_dbg_we;
  wire [31:0] m_dbg_wdata;
  wire busy;
  wire core_rst_req;

  kite_jtag #(
      .IDCODE(IDCODE),
      .ADDR_W(ADDR_W),
      .SYS_STATUS_W(SYS_STATUS_W)
  ) u_dut (
      .tck(tck),
      .tms(tms),
      .tdi(tdi),
      .tdo(tdo),
      .tdo_oe(tdo_oe),
      .trst_n(trst_n),
      .sys_status(sys_status),
      .clk(clk),
      .rst(rst),
      .m_dbg_req(m_dbg_req),
      .m_dbg_addr(m_dbg_addr),
      .m_dbg_we(m_dbg_we),
      .m_dbg_wdata(m_dbg_wdata),
      .m_dbg_grant(m_dbg_grant),
      .m_dbg_rvalid(m_dbg_rvalid),
      .m_dbg_rdata(m_dbg_rdata),
      .m_dbg_rresp(m_dbg_rresp),
      .busy(busy),
      .core_rst_req(core_rst_req)
  );

  // The crossing's nets, by the names of section "Units"; the answer-taken flag of the holder.
  wire tap_rst = u_dut.tap_rst;
  wire test_logic_reset = u_dut.test_logic_reset;
  wire req_level = u_dut.req_level;
  wire [ADDR_W-1:0] req_addr = u_dut.req_addr;
  wire [3:0] req_we = u_dut.req_we;
  wire [31:0] req_wdata = u_dut.req_wdata;
  wire req_sync = u_dut.req_sync;
  wire ack = u_dut.ack;
  wire ack_sync = u_dut.ack_sync;
  wire lost = u_dut.lost;
  wire lost_sync = u_dut.lost_sync;
  wire core_reset = u_dut.core_reset;
  wire answer_taken = u_dut.u_tck_req.answer_taken_reg;

  // ---------------------------------------------------------------- environment
  // Harness-only state with power-up values.
  // tck edges counted in the tck domain (modulo 4), and the rising clk edges since the clk
  // side last saw that count change (saturating at 3).
  reg [1:0] tck_rises_reg = 2'd0;
  reg [1:0] tck_falls_reg = 2'd0;
  always @(posedge tck) tck_rises_reg <= tck_rises_reg + 2'd1;
  always @(negedge tck) tck_falls_reg <= tck_falls_reg + 2'd1;
  wire [1:0] tck_edges = tck_rises_reg + tck_falls_reg;
  reg [1:0] tck_edges_seen_reg = 2'd0;
  reg [1:0] clk_rises_reg = 2'd3;
  reg outstanding_reg = 1'b0;
  always @(posedge clk) begin
    tck_edges_seen_reg <= tck_edges;
    if (tck_edges != tck_edges_seen_reg) clk_rises_reg <= 2'd1;
    else if (clk_rises_reg != 2'd3) clk_rises_reg <= clk_rises_reg + 2'd1;
    if (m_dbg_req && m_dbg_grant) outstanding_reg <= 1'b1;
    else if (m_dbg_rvalid) outstanding_reg <= 1'b0;
  end
  always @* begin
    // A tck edge ends a phase that held at least two rising clk edges, so no second tck
    // edge comes before the clk side has seen the first.
    if (tck_edges != tck_edges_seen_reg) begin
      assume (tck_edges == tck_edges_seen_reg + 2'd1);
      assume (clk_rises_reg >= 2'd2);
    end
    if (m_dbg_rvalid) assume (outstanding_reg);
  end

  // Checks start once both sides have been reset.
  reg trst_seen_reg = 1'b0;
  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) trst_seen_reg <= 1'b1;
    else trst_seen_reg <= trst_seen_reg;
  end
  reg checks_on_reg = 1'b0;
  always @(posedge clk) begin
    if (rst && trst_seen_reg) checks_on_reg <= 1'b1;
  end

  // ---------------------------------------------------------------- tck side, sampled at falling edges
  reg req_level_n = 1'b0;
  reg ack_sync_n = 1'b0;
  reg lost_sync_n = 1'b0;
  reg answer_taken_n = 1'b0;
  reg test_logic_reset_n = 1'b0;
  reg [ADDR_W-1:0] req_addr_n = {ADDR_W{1'b0}};
  reg [3:0] req_we_n = 4'd0;
  reg [31:0] req_wdata_n = 32'd0;
  always @(negedge tck) begin
    req_level_n <= req_level;
    ack_sync_n <= ack_sync;
    lost_sync_n <= lost_sync;
    answer_taken_n <= answer_taken;
    test_logic_reset_n <= test_logic_reset;
    req_addr_n <= req_addr;
    req_we_n <= req_we;
    req_wdata_n <= req_wdata;
  end
  // A TAP reset since the last falling edge (TRST* acts at once).
  reg tap_rst_since_reg = 1'b0;
  always @(negedge tck or posedge tap_rst) begin
    if (tap_rst) tap_rst_since_reg <= 1'b1;
    else tap_rst_since_reg <= 1'b0;
  end
  wire tck_checks = checks_on_reg && !tap_rst && !tap_rst_since_reg;

  // ---------------------------------------------------------------- clk side, sampled at rising edges
  reg ack_c = 1'b0;
  reg lost_c = 1'b0;
  reg req_sync_c = 1'b0;
  reg rst_c = 1'b0;
  reg m_req_c = 1'b0;
  reg grant_c = 1'b0;
  reg [ADDR_W-1:0] m_addr_c = {ADDR_W{1'b0}};
  reg [3:0] m_we_c = 4'd0;
  reg [31:0] m_wdata_c = 32'd0;
  reg req_level_c = 1'b0;
  reg credit_reg = 1'b0;
  reg tap_reset_pending_reg = 1'b0;
  reg core_reset_c1 = 1'b0;
  reg core_reset_c2 = 1'b0;
  reg [1:0] clk_edges_reg = 2'd0;
  always @(posedge clk) begin
    ack_c <= ack;
    lost_c <= lost;
    req_sync_c <= req_sync;
    rst_c <= rst;
    m_req_c <= m_dbg_req;
    grant_c <= m_dbg_grant;
    m_addr_c <= m_dbg_addr;
    m_we_c <= m_dbg_we;
    m_wdata_c <= m_dbg_wdata;
    req_level_c <= req_level;
    // One request per launch: a launch (req_level seen rising) gives one credit; a rise
    // of m_dbg_req (seen one edge later) takes it; an rst edge takes it; after a TAP
    // reset, an edge at which the master samples req_sync low with no request left in
    // the synchronizer (req_level low at the edge before) takes it.
    if (rst) begin
      credit_reg <= 1'b0;
    end else begin
      if (m_dbg_req && !m_req_c) credit_reg <= 1'b0;
      if (tap_reset_pending_reg && !tap_rst && !test_logic_reset && !req_sync && !req_level_c && !req_level) begin
        credit_reg <= 1'b0;
      end
      if (req_level && !req_level_c) credit_reg <= 1'b1;
    end
    if (tap_rst || test_logic_reset) tap_reset_pending_reg <= 1'b1;
    else if (!req_sync && !req_level_c && !req_level) tap_reset_pending_reg <= 1'b0;
    core_reset_c1 <= core_reset;
    core_reset_c2 <= core_reset_c1;
    if (clk_edges_reg != 2'd2) clk_edges_reg <= clk_edges_reg + 2'd1;
  end

  always @* begin
    if (tck_checks) begin
      // req_level rises only while ack_sync, lost_sync and the answer-taken flag are low.
      f_handshake_order_launch : assert (!(req_level && !req_level_n) || (!ack_sync_n && !lost_sync_n && !answer_taken_n));
      // req_level falls only with ack_sync or lost_sync high, or at a TAP reset.
      f_handshake_order_take : assert (!(!req_level && req_level_n) || ack_sync_n || lost_sync_n || test_logic_reset_n);
      // The payload does not change while req_level is high.
      f_payload_stable_tck : assert (!(req_level && req_level_n) ||
                                     (req_addr == req_addr_n && req_we == req_we_n && req_wdata == req_wdata_n));
    end
    if (checks_on_reg) begin
      // ack rises only with req_sync high; ack and lost fall only with req_sync low or at rst.
      f_handshake_order_ack : assert (!(ack && !ack_c) || req_sync_c);
      f_handshake_order_ack_fall : assert (!(!ack && ack_c) || !req_sync_c || rst_c);
      f_handshake_order_lost_fall : assert (!(!lost && lost_c) || !req_sync_c || rst_c);
      f_handshake_order_exclusive : assert (!(ack && lost));
      // An un-granted request holds, with its payload.
      f_payload_stable_clk : assert (!(m_req_c && !grant_c) || ((m_dbg_req || rst_c) && m_dbg_addr == m_addr_c &&
                                                                 m_dbg_we == m_we_c && m_dbg_wdata == m_wdata_c));
      f_one_request_per_launch : assert (!(m_dbg_req && !m_req_c) || credit_reg);
    end
    if (clk_edges_reg == 2'd2) begin
      f_core_reset_rst : assert (core_rst_req == core_reset_c2);
    end
  end

  // ---------------------------------------------------------------- covers
  always @* begin
    c_handshake_done : cover (tck_checks && !req_level && req_level_n && ack_sync_n);
    c_handshake_lost : cover (tck_checks && !req_level && req_level_n && lost_sync_n && !ack_sync_n);
    c_payload_held_tck : cover (tck_checks && req_level && req_level_n);
    c_payload_held_clk : cover (checks_on_reg && m_req_c && !grant_c && m_dbg_req);
    c_request_issued : cover (checks_on_reg && m_dbg_req && !m_req_c);
    c_core_reset_through_rst : cover (clk_edges_reg == 2'd2 && rst_c && core_rst_req && core_reset_c2);
  end
endmodule
