// Bound checker for kg_trace, from the specification's Trace section.
// A shadow trace (entries, pointer, count, frozen) predicts the count, the flag and the read-out;
// a reported refused bring-up request (fev_b) freezes it after the cycle's record is written.
module kg_trace_sva #(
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
    input wire frozen,
    input wire [$clog2(TRACE_DEPTH+1)-1:0] count,
    input wire [31:0] rd_data
);
  `include "kg_defs.vh"

  localparam integer IndexW = $clog2(TRACE_DEPTH);
  localparam integer CountW = $clog2(TRACE_DEPTH + 1);

  function automatic logic [31:0] entry_word(input logic [95:0] entry, input logic [1:0] word);
    case (word)
      2'd0: entry_word = entry[31:0];
      2'd1: entry_word = entry[63:32];
      2'd2: entry_word = entry[95:64];
      default: entry_word = 32'd0;
    endcase
  endfunction

  // Simulation-only checker state: the shadow model is valid from the first reset edge, so this
  // one flag needs a known power-up value; the unit's own state never relies on one.
  /* verilator lint_off PROCASSINIT */
  logic seen_reset_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk) if (rst) seen_reset_reg <= 1'b1;

  logic [95:0] shadow_entry_reg[TRACE_DEPTH];
  logic [IndexW-1:0] shadow_wr_ptr_reg;
  logic [CountW-1:0] shadow_count_reg;
  logic shadow_frozen_reg;
  logic frozen_by_fault_reg;
  logic [95:0] fault_entry_reg;
  logic [95:0] newest_entry_reg;

  logic [2:0] rec_code;
  logic rec_reported;
  logic [2:0] fev_b_code;
  logic fev_b_reported;
  logic shadow_write;
  logic [IndexW-1:0] shadow_rd_slot;
  logic [31:0] shadow_rd_data;

  always_comb begin
    rec_code = rec_data[KG_REC_CODE_LSB+:3];
    rec_reported = (rec_code != KG_FAULT_NONE) && fault_mask[rec_code];
    fev_b_code = fev_b[KG_FEV_CODE_LSB+:3];
    fev_b_reported = fev_b[KG_FEV_VALID_BIT] && (fev_b_code != KG_FAULT_NONE)
        && fault_mask[fev_b_code];
    shadow_write = !rearm && !shadow_frozen_reg && rec_valid;
    // Entry i sits i places after the oldest one, count places behind the write pointer.
    shadow_rd_slot = shadow_wr_ptr_reg - IndexW'(shadow_count_reg) + rd_index;
    if (CountW'(rd_index) < shadow_count_reg)
      shadow_rd_data = entry_word(shadow_entry_reg[shadow_rd_slot], rd_word);
    else shadow_rd_data = 32'd0;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      shadow_wr_ptr_reg <= '0;
      shadow_count_reg <= '0;
      shadow_frozen_reg <= 1'b0;
      frozen_by_fault_reg <= 1'b0;
    end else begin
      if (rearm) begin
        shadow_count_reg <= '0;
        shadow_frozen_reg <= 1'b0;
        frozen_by_fault_reg <= 1'b0;
      end else if (!shadow_frozen_reg) begin
        if (shadow_write) begin
          shadow_entry_reg[shadow_wr_ptr_reg] <= rec_data;
          newest_entry_reg <= rec_data;
          shadow_wr_ptr_reg <= shadow_wr_ptr_reg + 1'b1;
          if (shadow_count_reg != CountW'(TRACE_DEPTH)) shadow_count_reg <= shadow_count_reg + 1'b1;
        end
        // fev_a comes before fev_b: either freezes with the cycle's record, if any, as newest entry;
        // a refused request alone leaves the newest entry of the cycles before.
        if ((shadow_write && rec_reported) || fev_b_reported) begin
          shadow_frozen_reg <= 1'b1;
          frozen_by_fault_reg <= 1'b1;
          fault_entry_reg <= shadow_write ? rec_data : newest_entry_reg;
        end
      end
      if (freeze) shadow_frozen_reg <= 1'b1;
    end
  end

  a_trace_count_bound :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg) 32'(count) <= TRACE_DEPTH)
  else $error("trace: count %0d above TRACE_DEPTH", count);

  a_trace_count :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg) count == shadow_count_reg)
  else $error("trace: count %0d, expected %0d", count, shadow_count_reg);

  a_trace_frozen :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg) frozen == shadow_frozen_reg)
  else $error("trace: frozen %b, expected %b", frozen, shadow_frozen_reg);

  // Model-free form: while frozen, neither the count nor a read-out entry may change.
  a_trace_no_write_frozen :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (frozen && !rearm) ##1 ($stable(
      rd_index
  ) && $stable(
      rd_word
  )) |-> frozen && $stable(
      count
  ) && $stable(
      rd_data
  ))
  else $error("trace: written or released while frozen");

  // The first enabled fault's transaction, or for a refused bring-up request the last record up
  // to its cycle; an empty frozen trace has no newest entry.
  a_trace_newest_is_fault :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (frozen && frozen_by_fault_reg && (count != '0)
      && (CountW'(rd_index) == count - 1'b1)) |-> (rd_data == entry_word(
      fault_entry_reg, rd_word
  )))
  else $error("trace: newest entry of the frozen trace is not the last record before its fault");

  a_trace_rd_data :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg) rd_data == shadow_rd_data)
  else
    $error(
        "trace: entry %0d word %0d reads %h, expected %h",
        rd_index,
        rd_word,
        rd_data,
        shadow_rd_data
    );

  a_trace_reset :
  assert property (@(posedge clk) rst |=> (count == '0) && !frozen)
  else $error("trace: not empty and armed after reset");

  c_trace_frozen_by_fault :
  cover property (@(posedge clk) disable iff (rst) frozen && frozen_by_fault_reg);
  c_trace_frozen_by_fev_b :
  cover property (@(posedge clk) disable iff (rst) !frozen && !rearm && fev_b_reported);
  c_trace_fev_b_with_record :
  cover property (@(posedge clk) disable iff (rst) !frozen && !rearm && fev_b_reported && rec_valid);
  c_trace_wrapped :
  cover property (@(posedge clk) disable iff (rst) rec_valid && !frozen && (32'(count) == TRACE_DEPTH));

endmodule

bind kg_trace kg_trace_sva #(
    .TRACE_DEPTH(TRACE_DEPTH)
) u_kg_trace_sva (
    .clk(clk),
    .rst(rst),
    .rec_valid(rec_valid),
    .rec_data(rec_data),
    .fev_b(fev_b),
    .fault_mask(fault_mask),
    .rearm(rearm),
    .freeze(freeze),
    .rd_index(rd_index),
    .rd_word(rd_word),
    .frozen(frozen),
    .count(count),
    .rd_data(rd_data)
);
