// kite-jtag: a debug TAP whose data registers launch accesses on the guard's
// bring-up port, across a four-phase handshake between the tck and clk domains,
// and hold a core-reset request and read the system's status.
module kite_jtag #(
    // Version 1.0 in bits 31:28 (major 31:30, minor 29:28).
    parameter [31:0] IDCODE = 32'h44B4_A001,
    parameter integer ADDR_W = 30,
    parameter integer SYS_STATUS_W = 4
) (
    input wire tck,
    input wire tms,
    input wire tdi,
    output wire tdo,
    output wire tdo_oe,
    input wire trst_n,
    input wire [SYS_STATUS_W-1:0] sys_status,
    input wire clk,
    input wire rst,
    output wire m_dbg_req,
    output wire [ADDR_W-1:0] m_dbg_addr,
    output wire [3:0] m_dbg_we,
    output wire [31:0] m_dbg_wdata,
    input wire m_dbg_grant,
    input wire m_dbg_rvalid,
    input wire [31:0] m_dbg_rdata,
    input wire [1:0] m_dbg_rresp,
    output wire busy,
    output wire core_rst_req
);
  `include "kj_defs.vh"

  // Verilog-2005 has no elaboration-time error task: a broken rule instantiates
  // a module that does not exist, so every tool stops and names the rule.
  generate
    if (IDCODE[0] != 1'b1) begin : g_bad_idcode
      kite_jtag_IDCODE_bit0_clear u_bad_param ();
    end
    if (ADDR_W < KJ_ADDR_W_MIN || ADDR_W > KJ_ADDR_W_MAX) begin : g_bad_addr_w
      kite_jtag_ADDR_W_out_of_range u_bad_param ();
    end
    if (SYS_STATUS_W < KJ_SYS_STATUS_W_MIN || SYS_STATUS_W > KJ_SYS_STATUS_W_MAX) begin : g_bad_status_w
      kite_jtag_SYS_STATUS_W_out_of_range u_bad_param ();
    end
  endgenerate

  wire tap_rst;
  // The state code serves the bound checker of the controller only; the
  // units act on its decodes.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3:0] tap_state;
  /* verilator lint_on UNUSEDSIGNAL */
  wire test_logic_reset;
  wire capture_dr;
  wire shift_dr;
  wire update_dr;
  wire capture_ir;
  wire shift_ir;
  wire update_ir;
  wire [4:0] instruction;
  wire ir_tdo;
  wire dr_tdo;
  wire [67:0] dr_value;
  wire [67:0] cap_access;
  wire [37:0] cap_stream;
  wire [KJ_HOLDER_STATUS_W-1:0] holder_status;
  wire [KJ_STATUS_LEN-1:0] cap_status;
  wire [KJ_SYSCTL_LEN-1:0] cap_sysctl;
  wire [KJ_SYS_STATUS_FIELD_W-1:0] status_field;
  wire [SYS_STATUS_W-1:0] status_sync;
  wire core_reset;
  wire req_level;
  wire [ADDR_W-1:0] req_addr;
  wire [3:0] req_we;
  wire [31:0] req_wdata;
  wire req_sync;
  wire ack;
  wire ack_sync;
  wire [31:0] resp_rdata;
  wire [1:0] resp_code;
  wire lost;
  wire lost_sync;

  reg tdo_reg;
  reg tdo_oe_reg;

  kj_reset_sync u_reset_sync (
      .tck(tck),
      .trst_n(trst_n),
      .tap_rst(tap_rst)
  );

  kj_tap_ctrl u_tap (
      .tck(tck),
      .tap_rst(tap_rst),
      .tms(tms),
      .state(tap_state),
      .test_logic_reset(test_logic_reset),
      .capture_dr(capture_dr),
      .shift_dr(shift_dr),
      .update_dr(update_dr),
      .capture_ir(capture_ir),
      .shift_ir(shift_ir),
      .update_ir(update_ir)
  );

  kj_ir u_ir (
      .tck(tck),
      .tap_rst(tap_rst),
      .tdi(tdi),
      .test_logic_reset(test_logic_reset),
      .capture_ir(capture_ir),
      .shift_ir(shift_ir),
      .update_ir(update_ir),
      .instruction(instruction),
      .ir_tdo(ir_tdo)
  );

  kj_dr #(
      .IDCODE(IDCODE)
  ) u_dr (
      .tck(tck),
      .tdi(tdi),
      .instruction(instruction),
      .capture_dr(capture_dr),
      .shift_dr(shift_dr),
      .cap_access(cap_access),
      .cap_stream(cap_stream),
      .cap_status(cap_status),
      .cap_sysctl(cap_sysctl),
      .dr_tdo(dr_tdo),
      .dr_value(dr_value)
  );

  kj_tck_req #(
      .ADDR_W(ADDR_W)
  ) u_tck_req (
      .tck(tck),
      .tap_rst(tap_rst),
      .test_logic_reset(test_logic_reset),
      .capture_dr(capture_dr),
      .update_dr(update_dr),
      .instruction(instruction),
      .dr_value(dr_value),
      .ack_sync(ack_sync),
      .resp_rdata(resp_rdata),
      .resp_code(resp_code),
      .lost_sync(lost_sync),
      .req_level(req_level),
      .req_addr(req_addr),
      .req_we(req_we),
      .req_wdata(req_wdata),
      .cap_access(cap_access),
      .cap_stream(cap_stream),
      .cap_status(holder_status)
  );

  // Each status bit is a level of its own, not part of one value, so a
  // synchronizer per bit is enough.
  genvar status_bit;
  generate
    for (status_bit = 0; status_bit < SYS_STATUS_W; status_bit = status_bit + 1) begin : g_status
      kj_tck_sync2 u_sync_status (
          .tck(tck),
          .tap_rst(tap_rst),
          .async_in(sys_status[status_bit]),
          .sync_out(status_sync[status_bit])
      );
    end
  endgenerate

  kj_sysctl #(
      .SYS_STATUS_W(SYS_STATUS_W)
  ) u_sysctl (
      .tck(tck),
      .tap_rst(tap_rst),
      .test_logic_reset(test_logic_reset),
      .update_dr(update_dr),
      .instruction(instruction),
      .dr_value(dr_value[1:0]),
      .status_sync(status_sync),
      .core_reset(core_reset),
      .cap_sysctl(cap_sysctl),
      .status_field(status_field)
  );

  assign cap_status = {status_field, holder_status};

  // The request's reset is the TAP reset at its source; rst must not drop
  // it, so its clk-side flops have none.
  kj_sync2_noreset u_sync_core_reset (
      .clk(clk),
      .async_in(core_reset),
      .sync_out(core_rst_req)
  );

  kj_sync2 u_sync_req (
      .clk(clk),
      .rst(rst),
      .async_in(req_level),
      .sync_out(req_sync)
  );

  kj_tck_sync2 u_sync_ack (
      .tck(tck),
      .tap_rst(tap_rst),
      .async_in(ack),
      .sync_out(ack_sync)
  );

  kj_tck_sync2 u_sync_lost (
      .tck(tck),
      .tap_rst(tap_rst),
      .async_in(lost),
      .sync_out(lost_sync)
  );

  kj_clk_master #(
      .ADDR_W(ADDR_W)
  ) u_master (
      .clk(clk),
      .rst(rst),
      .req_sync(req_sync),
      .req_addr(req_addr),
      .req_we(req_we),
      .req_wdata(req_wdata),
      .m_dbg_req(m_dbg_req),
      .m_dbg_addr(m_dbg_addr),
      .m_dbg_we(m_dbg_we),
      .m_dbg_wdata(m_dbg_wdata),
      .m_dbg_grant(m_dbg_grant),
      .m_dbg_rvalid(m_dbg_rvalid),
      .m_dbg_rdata(m_dbg_rdata),
      .m_dbg_rresp(m_dbg_rresp),
      .ack(ack),
      .lost(lost),
      .resp_rdata(resp_rdata),
      .resp_code(resp_code),
      .busy(busy)
  );

  // TDO and its enable change on falling edges only, so the probe samples a
  // settled value on the rising edge; zero whenever the pad is not driven.
  always @(negedge tck or posedge tap_rst) begin
    if (tap_rst) begin
      tdo_reg <= 1'b0;
      tdo_oe_reg <= 1'b0;
    end else if (shift_ir) begin
      tdo_reg <= ir_tdo;
      tdo_oe_reg <= 1'b1;
    end else if (shift_dr) begin
      tdo_reg <= dr_tdo;
      tdo_oe_reg <= 1'b1;
    end else begin
      tdo_reg <= 1'b0;
      tdo_oe_reg <= 1'b0;
    end
  end

  assign tdo = tdo_reg;
  assign tdo_oe = tdo_oe_reg;
endmodule
