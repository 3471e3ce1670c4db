// Transaction trace: records the memory-port transaction records that pass the
// capture filter, triggers on the first fault enabled in the mask (a record's
// code, a watch hit, or a refused bring-up request), records a programmed
// number of records more, then freezes; reads out oldest entry first.
module kg_trace #(
    parameter integer TRACE_DEPTH = 32
) (
    input wire clk,
    input wire rst,
    input wire rec_valid,
    input wire [95:0] rec_data,
    input wire [38:0] fev_w,
    input wire [38:0] fev_b,
    input wire [7:0] fault_mask,
    input wire rearm,
    input wire freeze,
    input wire [2:0] filter,
    input wire [$clog2(TRACE_DEPTH)-1:0] post_count,
    input wire [$clog2(TRACE_DEPTH)-1:0] rd_index,
    input wire [1:0] rd_word,
    output wire frozen,
    output wire triggered,
    output wire [$clog2(TRACE_DEPTH+1)-1:0] count,
    output reg [31:0] rd_data
);
  `include "kg_defs.vh"

  localparam integer TIW = $clog2(TRACE_DEPTH);
  localparam integer TCW = $clog2(TRACE_DEPTH + 1);
  localparam integer WORD_W = 32;
  localparam integer REC_CODE_W = KG_REC_WAIT_LSB - KG_REC_CODE_LSB;
  localparam integer REC_WE_W = KG_REC_CODE_LSB - KG_REC_WE_LSB;
  localparam integer FEV_CODE_W = KG_FEV_VALID_BIT - KG_FEV_CODE_LSB;
  localparam [TIW-1:0] PTR_STEP = 1;
  localparam [TCW-1:0] COUNT_STEP = 1;
  localparam [TCW-1:0] COUNT_FULL = TRACE_DEPTH[TCW-1:0];
  localparam [TIW-1:0] POST_NONE = 0;
  localparam [TIW-1:0] POST_LAST = 1;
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
  // Post-trigger state: set from the trigger until the last of the post-trigger
  // records is stored; post_left_reg counts the records still to store.
  reg triggered_reg;
  reg triggered_next;
  reg [TIW-1:0] post_left_reg;
  reg [TIW-1:0] post_left_next;
  // Landing entry: a kept record is registered here at its edge and copied into the array
  // at the next one, so the array's wide write enable comes from flops alone, never from the
  // filter's or the trigger's decision. The read-out takes the landing entry for its slot
  // while the copy is pending, so the trace reads as if written at the record's edge.
  reg land_pending_reg;
  reg [TIW-1:0] land_slot_reg;
  reg [KG_REC_W-1:0] land_data_reg;

  wire [REC_CODE_W-1:0] rec_code;
  wire [REC_WE_W-1:0] rec_we;
  wire rec_reported;
  wire [FEV_CODE_W-1:0] fev_w_code;
  wire watch_reported;
  wire [FEV_CODE_W-1:0] fev_b_code;
  wire fev_b_reported;
  reg rec_passes;
  wire armed;
  wire rec_trigger;
  wire cycle_trigger;
  wire rec_lands;
  wire rec_kept;
  wire [TIW-1:0] oldest_ptr;
  wire [TIW-1:0] store_rd_addr;
  wire [KG_REC_W-1:0] store_rd_data;
  wire [KG_REC_W-1:0] entry_rd_data;
  wire rd_index_valid;

  assign rec_code = rec_data[KG_REC_CODE_LSB+:REC_CODE_W];
  assign rec_we = rec_data[KG_REC_WE_LSB+:REC_WE_W];
  assign rec_reported = (rec_code != KG_FAULT_NONE) & fault_mask[rec_code];

  // A watch hit arrives registered, in the cycle after its record, which the
  // trace has already taken or dropped; only its valid flag and code matter
  // here, the fault logger keeps its fields.
  assign fev_w_code = fev_w[KG_FEV_CODE_LSB+:FEV_CODE_W];
  assign watch_reported = fev_w[KG_FEV_VALID_BIT] & fault_mask[fev_w_code];
  wire unused_fev_w_fields = &{1'b0, fev_w[KG_FEV_OWNER_BIT:KG_FEV_WE_LSB]};

  // A refused bring-up request never makes a record; only its valid flag and
  // code decide a trigger, and the fault logger keeps its other fields.
  assign fev_b_code = fev_b[KG_FEV_CODE_LSB+:FEV_CODE_W];
  assign fev_b_reported = fev_b[KG_FEV_VALID_BIT] & fault_mask[fev_b_code];
  wire unused_fev_b_fields = &{1'b0, fev_b[KG_FEV_OWNER_BIT:KG_FEV_WE_LSB]};

  // Capture filter: what is stored, never what is reported.
  always @* begin
    case (filter[KG_TRACE_CFG_OWNER_BIT-1:KG_TRACE_CFG_MODE_LSB])
      KG_FILTER_WRITES: rec_passes = (rec_we != {REC_WE_W{1'b0}});
      KG_FILTER_FAULTS: rec_passes = (rec_code != KG_FAULT_NONE);
      KG_FILTER_OWNER: rec_passes = (rec_data[KG_REC_OWNER_BIT] == filter[KG_TRACE_CFG_OWNER_BIT]);
      default: rec_passes = 1'b1;
    endcase
  end

  // Only the armed state takes a trigger; a record whose own code triggers is
  // stored even where the filter would drop it, so the frozen trace shows it.
  assign armed = ~frozen_reg & ~triggered_reg;
  assign rec_trigger = rec_valid & rec_reported;
  assign cycle_trigger = armed & (rec_trigger | watch_reported | fev_b_reported);

  // A re-arm discards the record of its own cycle together with the old content.
  assign rec_lands = rec_valid & ~frozen_reg & ~rearm;
  assign rec_kept = rec_lands & (rec_passes | (armed & rec_trigger));

  always @* begin
    wr_ptr_next = wr_ptr_reg;
    count_next = count_reg;
    frozen_next = frozen_reg;
    triggered_next = triggered_reg;
    post_left_next = post_left_reg;
    if (rearm) begin
      count_next = {TCW{1'b0}};
      frozen_next = 1'b0;
      triggered_next = 1'b0;
      post_left_next = POST_NONE;
    end else begin
      if (rec_kept) begin
        wr_ptr_next = wr_ptr_reg + PTR_STEP;
        if (count_reg != COUNT_FULL) begin
          count_next = count_reg + COUNT_STEP;
        end
      end
      if (cycle_trigger) begin
        // The cycle's record, if it passes, is stored with the trigger, so the
        // trace ends with the transactions of this cycle.
        if (post_count == POST_NONE) begin
          frozen_next = 1'b1;
        end else begin
          triggered_next = 1'b1;
          post_left_next = post_count;
        end
      end else if (triggered_reg && rec_kept) begin
        post_left_next = post_left_reg - PTR_STEP;
        if (post_left_reg == POST_LAST) begin
          frozen_next = 1'b1;
          triggered_next = 1'b0;
        end
      end
    end
    // Freeze-now acts last, so a re-arm and a freeze in one write leave the
    // trace empty and frozen.
    if (freeze) begin
      frozen_next = 1'b1;
      triggered_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg <= {TIW{1'b0}};
      count_reg <= {TCW{1'b0}};
      frozen_reg <= 1'b0;
      triggered_reg <= 1'b0;
      post_left_reg <= POST_NONE;
      land_pending_reg <= 1'b0;
    end else begin
      land_pending_reg <= rec_kept;
      wr_ptr_reg <= wr_ptr_next;
      count_reg <= count_next;
      frozen_reg <= frozen_next;
      triggered_reg <= triggered_next;
      post_left_reg <= post_left_next;
    end
  end

  // The landing entry is data: loaded with every record, read only while a copy is pending.
  always @(posedge clk) begin
    land_slot_reg <= wr_ptr_reg;
    land_data_reg <= rec_data;
  end

  kg_trace_store #(
      .DEPTH(TRACE_DEPTH),
      .WIDTH(KG_REC_W)
  ) u_store (
      .clk(clk),
      .wr_en(land_pending_reg),
      .wr_addr(land_slot_reg),
      .wr_data(land_data_reg),
      .rd_addr(store_rd_addr),
      .rd_data(store_rd_data)
  );

  // The oldest entry sits count places behind the write pointer; a full trace
  // wraps to the pointer itself because TRACE_DEPTH is a power of two.
  assign oldest_ptr = wr_ptr_reg - count_reg[TIW-1:0];
  assign store_rd_addr = oldest_ptr + rd_index;
  assign rd_index_valid = ({1'b0, rd_index} < count_reg);
  assign entry_rd_data = (land_pending_reg && (store_rd_addr == land_slot_reg)) ? land_data_reg :
      store_rd_data;

  always @* begin
    rd_data = {WORD_W{1'b0}};
    if (rd_index_valid) begin
      case (rd_word)
        WORD_ADDR: rd_data = entry_rd_data[0*WORD_W+:WORD_W];
        WORD_WDATA: rd_data = entry_rd_data[1*WORD_W+:WORD_W];
        WORD_INFO: rd_data = entry_rd_data[2*WORD_W+:WORD_W];
        default: rd_data = {WORD_W{1'b0}};
      endcase
    end
  end

  assign frozen = frozen_reg;
  assign triggered = triggered_reg;
  assign count = count_reg;
endmodule
