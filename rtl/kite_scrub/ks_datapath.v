// kite-scrub data path: write-data select by port owner, four lane encoders,
// error injection, four lane decoders and the master's data-phase gating.
// Entirely combinational: it adds no cycle to a master access.
module ks_datapath (
    // Write side.
    input  wire [31:0] s_mem_wdata,
    input  wire [31:0] wb_data,
    input  wire [ 1:0] owner,
    input  wire [ 3:0] inject_apply,
    input  wire [12:0] inject_mask,
    output wire [51:0] m_ram_wdata,

    // Read side.
    input  wire [51:0] m_ram_rdata,
    input  wire        dphase_master,
    output wire [31:0] s_mem_rdata,
    output wire [ 3:0] s_mem_rerr,
    output wire [31:0] rd_data_fixed,
    output wire [ 3:0] rd_lane_ce,
    output wire [ 3:0] rd_lane_ue,
    output wire [19:0] rd_lane_syndrome
);
  `include "ks_defs.vh"

  // Selected write data: the master's bytes also under a scrub read, which
  // writes nothing, so the master's write path keeps one select term less.
  reg [31:0] write_data;

  always @(*) begin
    case (owner)
      KS_OWNER_WRITEBACK: write_data = wb_data;
      KS_OWNER_INIT: write_data = 32'd0;
      default: write_data = s_mem_wdata;
    endcase
  end

  genvar lane;
  generate
    for (lane = 0; lane < KS_LANES; lane = lane + 1) begin : g_lane
      wire [KS_CODE_W-1:0] code_word;
      wire [KS_DATA_W-1:0] fixed_byte;
      wire                 lane_ue;

      ks_secded_enc u_enc (
          .data_in (write_data[lane*KS_DATA_W+:KS_DATA_W]),
          .code_out(code_word)
      );

      assign m_ram_wdata[lane*KS_CODE_W+:KS_CODE_W] =
          code_word ^ (inject_apply[lane] ? inject_mask : {KS_CODE_W{1'b0}});

      ks_secded_dec u_dec (
          .code_in(m_ram_rdata[lane*KS_CODE_W+:KS_CODE_W]),
          .data_out(fixed_byte),
          .syndrome(rd_lane_syndrome[lane*KS_SYNDROME_W+:KS_SYNDROME_W]),
          .err_correctable(rd_lane_ce[lane]),
          .err_uncorrectable(lane_ue)
      );

      assign rd_lane_ue[lane] = lane_ue;
      assign rd_data_fixed[lane*KS_DATA_W+:KS_DATA_W] = fixed_byte;
      // The master sees read data only in the data phase of its own read.
      assign s_mem_rdata[lane*KS_DATA_W+:KS_DATA_W] =
          dphase_master ? fixed_byte : {KS_DATA_W{1'b0}};
      assign s_mem_rerr[lane] = dphase_master & lane_ue;
    end
  endgenerate

endmodule
