// Two watchpoints on the transaction record: address and data with bit masks,
// access kind and owner. A hit is registered and becomes a WATCH fault event in
// the cycle after its record, so the compare ends in flops and adds nothing to
// the trace's or the fault logger's paths; it never changes the access.
module kg_watch #(
    parameter integer ADDR_W = 30
) (
    input wire clk,
    input wire rst,
    input wire rec_valid,
    input wire [95:0] rec_data,
    input wire [9:0] watch_ctrl,
    input wire [2*ADDR_W-1:0] watch_addr,
    input wire [2*ADDR_W-1:0] watch_amask,
    input wire [63:0] watch_data,
    input wire [63:0] watch_dmask,
    output wire [1:0] watch_hit,
    output reg [38:0] fev_w
);
  `include "kg_defs.vh"

  localparam integer REC_WDATA_W = KG_REC_WE_LSB - KG_REC_WDATA_LSB;
  localparam integer REC_WE_W = KG_REC_CODE_LSB - KG_REC_WE_LSB;
  localparam integer FEV_WE_W = KG_FEV_ADDR_LSB - KG_FEV_WE_LSB;
  localparam integer FEV_ADDR_W = KG_FEV_OWNER_BIT - KG_FEV_ADDR_LSB;
  localparam integer FEV_CODE_W = KG_FEV_VALID_BIT - KG_FEV_CODE_LSB;
  localparam integer CW = KG_WATCH_CTRL_W;

  wire [ADDR_W-1:0] rec_addr;
  wire [REC_WDATA_W-1:0] rec_wdata;
  wire [REC_WE_W-1:0] rec_we;
  wire rec_owner_dbg;
  wire rec_is_write;
  wire [1:0] hit_now;

  // Hit flags are control state (reset); the record's fields are data, loaded
  // in every cycle (no enable waits for the compare) and read only in the cycle
  // after, while a hit flag is set.
  reg [1:0] hit_reg;
  reg [FEV_WE_W-1:0] hit_we_reg;
  reg [FEV_ADDR_W-1:0] hit_addr_reg;
  reg hit_owner_reg;

  // The record's other fields (timed-out flag, code, wait, timestamp and the
  // address bits above ADDR_W) are not watched.
  wire unused_rec_fields = &{1'b0, rec_data};

  assign rec_addr = rec_data[KG_REC_ADDR_LSB+:ADDR_W];
  assign rec_wdata = rec_data[KG_REC_WDATA_LSB+:REC_WDATA_W];
  assign rec_we = rec_data[KG_REC_WE_LSB+:REC_WE_W];
  assign rec_owner_dbg = rec_data[KG_REC_OWNER_BIT];
  // The kind is the requested one: a write blocked to a read is still a write.
  assign rec_is_write = (rec_we != {REC_WE_W{1'b0}});

  genvar point;
  generate
    for (point = 0; point < 2; point = point + 1) begin : g_point
      wire [CW-1:0] ctrl = watch_ctrl[point*CW+:CW];
      wire [31:0] dmask = watch_dmask[point*32+:32];
      wire kind_match = rec_is_write ? ctrl[KG_WATCH_CTRL_WRITE_BIT] : ctrl[KG_WATCH_CTRL_READ_BIT];
      wire owner_match = rec_owner_dbg ? ctrl[KG_WATCH_CTRL_DBG_BIT] : ctrl[KG_WATCH_CTRL_CORE_BIT];
      wire addr_match = ~(|((rec_addr ^ watch_addr[point*ADDR_W+:ADDR_W]) &
          watch_amask[point*ADDR_W+:ADDR_W]));
      // A data compare applies to writes only: a read's write data is not data.
      wire data_match = ~(|dmask) |
          (rec_is_write & ~(|((rec_wdata ^ watch_data[point*32+:32]) & dmask)));
      assign hit_now[point] = rec_valid & ctrl[KG_WATCH_CTRL_ENABLE_BIT] & kind_match &
          owner_match & addr_match & data_match;
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      hit_reg <= 2'b00;
    end else begin
      hit_reg <= hit_now;
    end
  end

  always @(posedge clk) begin
    hit_we_reg <= rec_we;
    hit_addr_reg <= rec_data[KG_REC_ADDR_LSB+:KG_REC_ADDR_W];
    hit_owner_reg <= rec_owner_dbg;
  end

  assign watch_hit = hit_reg;

  // One event for the record however many watchpoints hit it; all zero otherwise.
  always @* begin
    fev_w = {KG_FEV_W{1'b0}};
    if (|hit_reg) begin
      fev_w[KG_FEV_WE_LSB+:FEV_WE_W] = hit_we_reg;
      fev_w[KG_FEV_ADDR_LSB+:FEV_ADDR_W] = hit_addr_reg;
      fev_w[KG_FEV_OWNER_BIT] = hit_owner_reg;
      fev_w[KG_FEV_CODE_LSB+:FEV_CODE_W] = KG_FAULT_WATCH;
      fev_w[KG_FEV_VALID_BIT] = 1'b1;
    end
  end
endmodule
