// clk-side master: takes a request announced across the crossing, issues it on
// the bring-up port exactly once, holds the response for the tck side and
// answers a request of unknown fate after a reset on the lost line.
module kj_clk_master #(
    parameter integer ADDR_W = 30
) (
    input wire clk,
    input wire rst,
    input wire req_sync,
    input wire [ADDR_W-1:0] req_addr,
    input wire [3:0] req_we,
    input wire [31:0] req_wdata,
    output wire m_dbg_req,
    output wire [ADDR_W-1:0] m_dbg_addr,
    output wire [3:0] m_dbg_we,
    output wire [31:0] m_dbg_wdata,
    input wire m_dbg_grant,
    input wire m_dbg_rvalid,
    input wire [31:0] m_dbg_rdata,
    input wire [1:0] m_dbg_rresp,
    output wire ack,
    output wire lost,
    output wire [31:0] resp_rdata,
    output wire [1:0] resp_code,
    output wire busy
);
  `include "kj_defs.vh"

  // Control, reset.
  reg [2:0] state_reg;
  reg [2:0] state_next;
  reg [KJ_FLUSH_W-1:0] flush_count_reg;
  reg [KJ_FLUSH_W-1:0] flush_count_next;
  reg req_reg;
  reg req_next;
  reg ack_reg;
  reg ack_next;
  reg lost_reg;
  reg lost_next;
  reg abandoned_reg;
  reg abandoned_next;
  // busy leaves the block from a flop (a system may use it in another
  // domain); loaded from the next state, so it moves with the state register.
  reg busy_reg;

  // Data: the request on the port (meaningful while req_reg is high) and the
  // response for the tck side (read only while ack is high, written only at
  // the edge that raises it). A reset leaves the response as it is: the tck
  // side may still take it through an ack its synchronizer caught.
  reg [ADDR_W-1:0] addr_reg;
  reg [3:0] we_reg;
  reg [31:0] wdata_reg;
  reg [31:0] resp_rdata_reg;
  reg [1:0] resp_code_reg;

  reg load_request;
  reg load_response;

  always @* begin
    state_next = state_reg;
    flush_count_next = flush_count_reg;
    req_next = req_reg;
    ack_next = ack_reg;
    lost_next = lost_reg;
    abandoned_next = abandoned_reg;
    load_request = 1'b0;
    load_response = 1'b0;
    case (state_reg)
      // Long enough for the synchronizer to show the level the tck side
      // really drives.
      KJ_MST_FLUSH: begin
        if (flush_count_reg == KJ_FLUSH_CYCLES - 1'b1) begin
          state_next = KJ_MST_RESYNC;
        end else begin
          flush_count_next = flush_count_reg + 1'b1;
        end
      end
      // A request still announced after a reset may have been issued, even
      // answered, before it: never replay it, and answer it on the lost line,
      // which carries no data, so the response registers are never rewritten
      // while the tck side may be taking them.
      KJ_MST_RESYNC: begin
        if (req_sync) begin
          lost_next  = 1'b1;
          state_next = KJ_MST_LOST;
        end else begin
          state_next = KJ_MST_IDLE;
        end
      end
      KJ_MST_IDLE: begin
        if (req_sync) begin
          load_request = 1'b1;
          req_next = 1'b1;
          abandoned_next = 1'b0;
          state_next = KJ_MST_ISSUE;
        end
      end
      KJ_MST_ISSUE: begin
        abandoned_next = abandoned_reg | ~req_sync;
        if (m_dbg_grant) begin
          req_next   = 1'b0;
          state_next = KJ_MST_WAIT_RESP;
        end
      end
      // The response is the first strobe after the grant edge.
      KJ_MST_WAIT_RESP: begin
        abandoned_next = abandoned_reg | ~req_sync;
        if (m_dbg_rvalid) begin
          if (abandoned_reg | ~req_sync) begin
            state_next = KJ_MST_IDLE;
          end else begin
            load_response = 1'b1;
            ack_next = 1'b1;
            state_next = KJ_MST_ACK;
          end
        end
      end
      KJ_MST_ACK: begin
        if (!req_sync) begin
          ack_next   = 1'b0;
          state_next = KJ_MST_IDLE;
        end
      end
      KJ_MST_LOST: begin
        if (!req_sync) begin
          lost_next  = 1'b0;
          state_next = KJ_MST_IDLE;
        end
      end
      default: begin
        req_next   = 1'b0;
        ack_next   = 1'b0;
        lost_next  = 1'b0;
        state_next = KJ_MST_FLUSH;
      end
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= KJ_MST_FLUSH;
      flush_count_reg <= {KJ_FLUSH_W{1'b0}};
      req_reg <= 1'b0;
      ack_reg <= 1'b0;
      lost_reg <= 1'b0;
      abandoned_reg <= 1'b0;
      busy_reg <= 1'b1;
    end else begin
      state_reg <= state_next;
      flush_count_reg <= flush_count_next;
      req_reg <= req_next;
      ack_reg <= ack_next;
      lost_reg <= lost_next;
      abandoned_reg <= abandoned_next;
      busy_reg <= (state_next != KJ_MST_IDLE);
    end
  end

  // The payload is sampled only here, after req_sync has been seen high: the
  // tck side holds it from before req_level rose.
  always @(posedge clk) begin
    if (load_request & ~rst) begin
      addr_reg  <= req_addr;
      we_reg    <= req_we;
      wdata_reg <= req_wdata;
    end
  end

  always @(posedge clk) begin
    if (load_response & ~rst) begin
      resp_rdata_reg <= m_dbg_rdata;
      resp_code_reg  <= m_dbg_rresp;
    end
  end

  assign m_dbg_req = req_reg;
  assign m_dbg_addr = addr_reg;
  assign m_dbg_we = we_reg;
  assign m_dbg_wdata = wdata_reg;
  assign ack = ack_reg;
  assign lost = lost_reg;
  assign resp_rdata = resp_rdata_reg;
  assign resp_code = resp_code_reg;
  assign busy = busy_reg;
endmodule
