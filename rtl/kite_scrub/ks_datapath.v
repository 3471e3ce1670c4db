// kite-scrub data path: lane encoders of the master's and the write-back data,
// error injection, the final code-word select by owner, four lane decoders and
// the master's data-phase gating. Combinational: it adds no cycle to an access.
module ks_datapath (
    // Write side.
    input  wire [31:0] s_mem_wdata,
    input  wire [31:0] wb_data,
    input  wire        wdata_master,
    input  wire        wdata_wb,
    input  wire [ 3:0] inject_master,
    input  wire [ 3:0] inject_engine,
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

  genvar lane;
  generate
    for (lane = 0; lane < KS_LANES; lane = lane + 1) begin : g_lane
      wire [KS_CODE_W-1:0] master_code;
      wire [KS_CODE_W-1:0] wb_code;
      wire [KS_CODE_W-1:0] master_word;
      wire [KS_CODE_W-1:0] engine_word;
      wire [KS_DATA_W-1:0] fixed_byte;
      wire                 lane_ue;

      // The master's data is encoded with no select in front, so its path is
      // the XOR tree, the injection XOR and one final select. The write-back's
      // code word comes from registers; init writes the zero code word.
      ks_secded_enc u_enc (
          .data_in (s_mem_wdata[lane*KS_DATA_W+:KS_DATA_W]),
          .code_out(master_code)
      );

      ks_secded_enc u_enc_wb (
          .data_in (wb_data[lane*KS_DATA_W+:KS_DATA_W]),
          .code_out(wb_code)
      );

      assign master_word = master_code ^ (inject_master[lane] ? inject_mask : {KS_CODE_W{1'b0}});
      assign engine_word = (wdata_wb ? wb_code : {KS_CODE_W{1'b0}}) ^
          (inject_engine[lane] ? inject_mask : {KS_CODE_W{1'b0}});
      assign m_ram_wdata[lane*KS_CODE_W+:KS_CODE_W] = wdata_master ? master_word : engine_word;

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
