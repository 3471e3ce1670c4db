// Transaction trace: records every memory-port transaction record, freezes on
// the first fault enabled in the mask (a record's or a refused bring-up
// request's), and reads out oldest entry first.
module kg_trace #(
    parameter integer TRACE_DEPTH = 32
) (
    input wire clk,
    input wire rst,
    input wire rec_valid,
    input wire [95:0] rec_data,
    input wire [38:0] fev_b,
    input wire [7:0] fault_mask,
    input wire rearm,
    input wire freeze,
    input wire [$clog2(TRACE_DEPTH)-1:0] rd_index,
    input wire [1:0] rd_word,
    output wire frozen,
    output wire [$clog2(TRACE_DEPTH+1)-1:0] count,
    output reg [31:0] rd_data
);
  `include "kg_defs.vh"

  localparam integer TIW = $clog2(TRACE_DEPTH);
  localparam integer TCW = $clog2(TRACE_DEPTH + 1);
  localparam integer WORD_W = 32;
  localparam integer REC_CODE_W = KG_REC_WAIT_LSB - KG_REC_CODE_LSB;
  localparam integer FEV_CODE_W = KG_FEV_VALID_BIT - KG_FEV_CODE_LSB;
  localparam [TIW-1:0] PTR_STEP = 1;
  localparam [TCW-1:0] COUNT_STEP = 1;
  localparam [TCW-1:0] COUNT_FULL = TRACE_DEPTH[TCW-1:0];
  // Read-out words of one entry; word 3 is mapped but holds nothing.
  localparam [1:0] WORD_ADDR = 2'd0;
  localparam [1:0] WORD_WDATA = 2'd1;
  localparam [1:0] WORD_INFO = 2'd2;

  reg [TIW-1:0] wr_ptr_reg;
  reg [TIW-1:0] wr_ptr_next;
  reg [TCW-1:0] count_reg;
  reg [TCW-1:0] count_next;
  reg frozen_reg;
  reg frozen_next;

  wire [REC_CODE_W-1:0] rec_code;
  wire rec_reported;
  wire [FEV_CODE_W-1:0] fev_b_code;
  wire fev_b_reported;
  wire store_wr_en;
  wire [TIW-1:0] oldest_ptr;
  wire [TIW-1:0] store_rd_addr;
  wire [KG_REC_W-1:0] store_rd_data;
  wire rd_index_valid;

  assign rec_code = rec_data[KG_REC_CODE_LSB+:REC_CODE_W];
  assign rec_reported = (rec_code != KG_FAULT_NONE) & fault_mask[rec_code];

  // A refused bring-up request never makes a record; only its valid flag and
  // code decide a freeze, and the fault logger keeps its other fields.
  assign fev_b_code = fev_b[KG_FEV_CODE_LSB+:FEV_CODE_W];
  assign fev_b_reported = fev_b[KG_FEV_VALID_BIT] & fault_mask[fev_b_code];
  wire unused_fev_b_fields = &{1'b0, fev_b[KG_FEV_OWNER_BIT:KG_FEV_WE_LSB]};

  // A re-arm discards the record of its own cycle together with the old content.
  assign store_wr_en = rec_valid & ~frozen_reg & ~rearm;

  always @* begin
    wr_ptr_next = wr_ptr_reg;
    count_next  = count_reg;
    frozen_next = frozen_reg;
    if (rearm) begin
      count_next  = {TCW{1'b0}};
      frozen_next = 1'b0;
    end else if (store_wr_en) begin
      wr_ptr_next = wr_ptr_reg + PTR_STEP;
      if (count_reg != COUNT_FULL) begin
        count_next = count_reg + COUNT_STEP;
      end
      if (rec_reported) begin
        frozen_next = 1'b1;
      end
    end
    // The cycle's record, if any, is still written (the store enable ignores
    // fev_b), so the frozen trace ends with the transactions of this cycle.
    if (!rearm && !frozen_reg && fev_b_reported) begin
      frozen_next = 1'b1;
    end
    // Freeze-now acts last, so a re-arm and a freeze in one write leave the
    // trace empty and frozen.
    if (freeze) begin
      frozen_next = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg <= {TIW{1'b0}};
      count_reg  <= {TCW{1'b0}};
      frozen_reg <= 1'b0;
    end else begin
      wr_ptr_reg <= wr_ptr_next;
      count_reg  <= count_next;
      frozen_reg <= frozen_next;
    end
  end

  kg_trace_store #(
      .DEPTH(TRACE_DEPTH),
      .WIDTH(KG_REC_W)
  ) u_store (
      .clk(clk),
      .wr_en(store_wr_en),
      .wr_addr(wr_ptr_reg),
      .wr_data(rec_data),
      .rd_addr(store_rd_addr),
      .rd_data(store_rd_data)
  );

  // The oldest entry sits count places behind the write pointer; a full trace
  // wraps to the pointer itself because TRACE_DEPTH is a power of two.
  assign oldest_ptr = wr_ptr_reg - count_reg[TIW-1:0];
  assign store_rd_addr = oldest_ptr + rd_index;
  assign rd_index_valid = ({1'b0, rd_index} < count_reg);

  always @* begin
    rd_data = {WORD_W{1'b0}};
    if (rd_index_valid) begin
      case (rd_word)
        WORD_ADDR: rd_data = store_rd_data[0*WORD_W+:WORD_W];
        WORD_WDATA: rd_data = store_rd_data[1*WORD_W+:WORD_W];
        WORD_INFO: rd_data = store_rd_data[2*WORD_W+:WORD_W];
        default: rd_data = {WORD_W{1'b0}};
      endcase
    end
  end

  assign frozen = frozen_reg;
  assign count  = count_reg;
endmodule
