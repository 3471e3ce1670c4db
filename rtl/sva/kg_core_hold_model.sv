// The core's hold rule modelled from the core port alone, shared by the top checker and the
// formal twins: a paused cycle holds address, enables and a write's data; the next cycle
// presents them again (a continuation) or breaks the hold, by a change or by dropping the
// request; PROTOCOL is charged to a request that starts with a break or a pending drop.
module kg_core_hold_model #(
    parameter integer ADDR_W = 30
) (
    input wire clk,
    input wire rst,
    input wire s_core_req,
    input wire [ADDR_W-1:0] s_core_addr_next,
    input wire [3:0] s_core_we_next,
    input wire [31:0] s_core_wdata,
    input wire s_core_grant,
    output logic [3:0] hold_we,
    output logic [31:0] hold_wdata,
    output logic same_place,
    output logic continuation,
    output logic first,
    output logic hold_break,
    output logic data_break,
    output logic protocol_now
);
  `include "kg_defs.vh"
  `include "sva/kg_sva_rules.svh"

  logic paused_reg;
  logic [ADDR_W-1:0] held_addr_reg;
  logic [3:0] held_we_reg;
  logic [31:0] held_wdata_reg;
  logic drop_pending_reg;
  logic protocol_reg;

  always_comb begin
    same_place = paused_reg && s_core_req && (s_core_addr_next == held_addr_reg)
        && (s_core_we_next == held_we_reg);
    continuation = same_place && kg_write_data_held(held_we_reg, held_wdata_reg, s_core_wdata);
    first = s_core_req && !continuation;
    hold_break = paused_reg && !continuation;
    data_break = same_place && !continuation;
    protocol_now = first ? (hold_break || drop_pending_reg) : protocol_reg;
  end

  always_ff @(posedge clk) begin
    // Held request: loaded in every paused cycle, read only while paused_reg is set.
    if (s_core_req && !s_core_grant) begin
      held_addr_reg <= s_core_addr_next;
      held_we_reg <= s_core_we_next;
      held_wdata_reg <= s_core_wdata;
    end
    if (s_core_req) protocol_reg <= protocol_now;
    if (rst) begin
      paused_reg <= 1'b0;
      drop_pending_reg <= 1'b0;
    end else begin
      paused_reg <= s_core_req && !s_core_grant;
      if (s_core_req) drop_pending_reg <= 1'b0;
      else if (hold_break) drop_pending_reg <= 1'b1;
    end
  end

  assign hold_we = held_we_reg;
  assign hold_wdata = held_wdata_reg;
endmodule
