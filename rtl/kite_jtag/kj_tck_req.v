// TCK-side request holder: launches accesses from Update-DR, holds the payload
// for the crossing, takes the response back and keeps the STATUS flags, the
// STREAM template and the previous access's status. Falling-edge flops.
module kj_tck_req #(
    parameter integer ADDR_W = 30
) (
    input wire tck,
    input wire tap_rst,
    input wire test_logic_reset,
    input wire capture_dr,
    input wire update_dr,
    input wire [4:0] instruction,
    input wire [67:0] dr_value,
    input wire ack_sync,
    input wire [31:0] resp_rdata,
    input wire [1:0] resp_code,
    input wire lost_sync,
    output wire req_level,
    output wire [ADDR_W-1:0] req_addr,
    output wire [3:0] req_we,
    output wire [31:0] req_wdata,
    output wire [67:0] cap_access,
    output wire [37:0] cap_stream,
    output wire [23:0] cap_status
);
  `include "kj_defs.vh"

  // Control and status, reset by the TAP reset.
  reg req_level_reg;
  reg answer_taken_reg;
  reg [1:0] acc_state_reg;
  reg template_valid_reg;
  reg template_write_reg;
  reg [3:0] template_we_reg;
  reg overrun_reg;
  reg error_reg;
  reg [1:0] error_code_reg;
  reg lost_reg;
  reg tap_reset_reg;
  reg [KJ_STAT_COUNT_W-1:0] count_reg;

  // Data: the payload (read by the clk side only while req_level is high, and
  // loaded with it), the previous access's address and its response (shown
  // only in the access states that give them meaning).
  reg [ADDR_W-1:0] req_addr_reg;
  reg [3:0] req_we_reg;
  reg [31:0] req_wdata_reg;
  reg [ADDR_W-1:0] prev_addr_reg;
  reg [31:0] resp_data_reg;
  reg [1:0] resp_code_reg;

  wire take_response;
  wire response_done;
  wire response_lost;
  wire [1:0] state_after_response;
  wire in_flight;
  wire [1:0] access_op;
  wire access_launch_request;
  wire stream_launch_request;
  wire launch_request;
  wire launch;
  wire refused_in_flight;
  wire stream_overrun;
  wire status_update;
  wire clear_overrun;
  wire clear_error;
  wire clear_lost;
  wire clear_tap_reset;
  wire clear_count;
  wire error_response;
  wire [ADDR_W-1:0] launch_addr;
  wire [3:0] launch_we;
  wire [31:0] launch_wdata;
  wire [KJ_CAP_STATUS_W-1:0] capture_status;
  wire [31:0] capture_data;
  wire [KJ_ACC_ADDR_W-1:0] capture_addr;

  // Response, first of the holder's acts on an edge: the answer is taken once
  // the clk side's acknowledge has been seen through the synchronizer, or the
  // access is taken as lost from the lost line. An acknowledge seen together
  // with the lost line wins: the response registers then hold a complete
  // answer to this request, left unchanged by the clk side's reset.
  assign take_response = req_level_reg & (ack_sync | lost_sync);
  assign response_done = req_level_reg & ack_sync;
  assign response_lost = req_level_reg & ~ack_sync & lost_sync;
  assign state_after_response = response_done ? KJ_ACC_DONE :
      (response_lost ? KJ_ACC_LOST : acc_state_reg);
  assign error_response = response_done & (resp_code != KJ_RESP_OKAY);

  // STREAM capture: one that would lose the previous access's result.
  assign stream_overrun = capture_dr & (instruction == KJ_INSN_STREAM) &
      (state_after_response == KJ_ACC_BUSY);

  // Update: launch requests and STATUS clears.
  assign access_op = dr_value[KJ_ACC_OP_LSB+:KJ_ACC_OP_W];
  assign access_launch_request = update_dr & (instruction == KJ_INSN_ACCESS) &
      ((access_op == KJ_OP_READ) | (access_op == KJ_OP_WRITE));
  assign stream_launch_request = update_dr & (instruction == KJ_INSN_STREAM) & template_valid_reg;
  assign launch_request = access_launch_request | stream_launch_request;
  // In flight until the handshake is back to idle on both sides, so the
  // payload never changes while the clk side may still look at it, and no old
  // acknowledge or lost level can answer the next request. The tck cycle after
  // an answer is taken counts too: a clk side leaving reset may still see the
  // answered request through its synchronizer and raise a short lost pulse,
  // which only the first rising edge after the take can catch and the second
  // then shows.
  assign in_flight = req_level_reg | ack_sync | lost_sync | answer_taken_reg;
  assign launch = launch_request & ~overrun_reg & ~in_flight;
  assign refused_in_flight = launch_request & in_flight;

  assign status_update = update_dr & (instruction == KJ_INSN_STATUS);
  assign clear_overrun = status_update & dr_value[KJ_STAT_OVERRUN_BIT];
  assign clear_error = status_update & dr_value[KJ_STAT_ERROR_BIT];
  assign clear_lost = status_update & dr_value[KJ_STAT_LOST_BIT];
  assign clear_tap_reset = status_update & dr_value[KJ_STAT_TAP_RESET_BIT];
  assign clear_count = status_update & dr_value[KJ_STAT_COUNT_CLEAR_BIT];

  // An ACCESS launch takes its fields; a STREAM launch the next word of the
  // template, with the shifted data.
  assign launch_addr = access_launch_request ? dr_value[KJ_ACC_ADDR_LSB+:ADDR_W] :
      prev_addr_reg + 1'b1;
  assign launch_we = access_launch_request ?
      ((access_op == KJ_OP_WRITE) ? dr_value[KJ_ACC_WE_LSB+:KJ_ACC_WE_W] : 4'b0000) :
      (template_write_reg ? template_we_reg : 4'b0000);
  assign launch_wdata = access_launch_request ? dr_value[KJ_ACC_DATA_LSB+:KJ_DATA_W] :
      dr_value[KJ_STR_DATA_LSB+:KJ_DATA_W];

  always @(negedge tck or posedge tap_rst) begin
    if (tap_rst) begin
      req_level_reg <= 1'b0;
      answer_taken_reg <= 1'b0;
      acc_state_reg <= KJ_ACC_NONE;
      template_valid_reg <= 1'b0;
      template_write_reg <= 1'b0;
      template_we_reg <= 4'b0000;
      overrun_reg <= 1'b0;
      error_reg <= 1'b0;
      error_code_reg <= KJ_RESP_OKAY;
      lost_reg <= 1'b0;
      tap_reset_reg <= 1'b1;
      count_reg <= {KJ_STAT_COUNT_W{1'b0}};
    end else if (test_logic_reset) begin
      // Test-Logic-Reset acts as the TAP reset and nothing else happens on
      // that edge. The asynchronous branch above cannot take this synchronous
      // condition, hence the same assignments twice.
      req_level_reg <= 1'b0;
      answer_taken_reg <= 1'b0;
      acc_state_reg <= KJ_ACC_NONE;
      template_valid_reg <= 1'b0;
      template_write_reg <= 1'b0;
      template_we_reg <= 4'b0000;
      overrun_reg <= 1'b0;
      error_reg <= 1'b0;
      error_code_reg <= KJ_RESP_OKAY;
      lost_reg <= 1'b0;
      tap_reset_reg <= 1'b1;
      count_reg <= {KJ_STAT_COUNT_W{1'b0}};
    end else begin
      // A flag set by an event of this edge wins over its clear.
      req_level_reg <= launch | (req_level_reg & ~take_response);
      answer_taken_reg <= take_response;
      acc_state_reg <= launch ? KJ_ACC_BUSY : state_after_response;
      overrun_reg <= (overrun_reg & ~clear_overrun) | stream_overrun | refused_in_flight;
      error_reg <= (error_reg & ~clear_error) | error_response;
      if (error_response) begin
        error_code_reg <= resp_code;
      end else if (clear_error) begin
        error_code_reg <= KJ_RESP_OKAY;
      end
      lost_reg <= (lost_reg & ~clear_lost) | response_lost;
      tap_reset_reg <= tap_reset_reg & ~clear_tap_reset;
      count_reg <= (clear_count ? {KJ_STAT_COUNT_W{1'b0}} : count_reg) +
          {{(KJ_STAT_COUNT_W - 1) {1'b0}}, response_done};
      if (launch & access_launch_request) begin
        template_valid_reg <= 1'b1;
        template_write_reg <= (access_op == KJ_OP_WRITE);
        template_we_reg <= dr_value[KJ_ACC_WE_LSB+:KJ_ACC_WE_W];
      end
    end
  end

  always @(negedge tck) begin
    // An Update-DR edge is never a Test-Logic-Reset edge.
    if (launch) begin
      req_addr_reg <= launch_addr;
      req_we_reg <= launch_we;
      req_wdata_reg <= launch_wdata;
      prev_addr_reg <= launch_addr;
    end
    if (response_done & ~test_logic_reset) begin
      resp_data_reg <= resp_rdata;
      resp_code_reg <= resp_code;
    end
  end

  // Captured status of the previous access: code and data only when DONE,
  // the address once an access has been launched.
  assign capture_status = {
    error_reg, overrun_reg, (acc_state_reg == KJ_ACC_DONE) ? resp_code_reg : 2'b00, acc_state_reg
  };
  assign capture_data = (acc_state_reg == KJ_ACC_DONE) ? resp_data_reg : 32'h0000_0000;
  generate
    if (ADDR_W == KJ_ACC_ADDR_W) begin : g_addr_full
      assign capture_addr = (acc_state_reg == KJ_ACC_NONE) ? {KJ_ACC_ADDR_W{1'b0}} : prev_addr_reg;
    end else begin : g_addr_extended
      assign capture_addr = (acc_state_reg == KJ_ACC_NONE) ? {KJ_ACC_ADDR_W{1'b0}} :
          {{(KJ_ACC_ADDR_W - ADDR_W) {1'b0}}, prev_addr_reg};
    end
  endgenerate

  assign cap_access = {capture_data, capture_addr, capture_status};
  assign cap_stream = {capture_data, capture_status};
  assign cap_status = {
    count_reg, 1'b0, in_flight, tap_reset_reg, lost_reg, error_code_reg, error_reg, overrun_reg
  };

  assign req_level = req_level_reg;
  assign req_addr = req_addr_reg;
  assign req_we = req_we_reg;
  assign req_wdata = req_wdata_reg;
endmodule
