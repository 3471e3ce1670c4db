// Bound checker for kg_trace, from the specification's Trace section.
// A shadow trace (entries, pointer, count, armed, post-trigger and frozen states, capture filter)
// predicts the count, the flags and the read-out; a reported watch hit (fev_w) or refused
// bring-up request (fev_b) triggers after the cycle's record, if it passes, is written.
module kg_trace_sva #(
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
    input wire frozen,
    input wire triggered,
    input wire [$clog2(TRACE_DEPTH+1)-1:0] count,
    input wire [31:0] rd_data,
    input wire store_write_en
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
  logic shadow_triggered_reg;
  logic [IndexW-1:0] shadow_post_left_reg;
  // The trigger's entry (its record, or the newest entry up to the trigger cycle) and how many
  // entries were stored after it.
  logic frozen_by_fault_reg;
  logic [95:0] fault_entry_reg;
  logic [CountW-1:0] after_fault_reg;
  logic [95:0] newest_entry_reg;

  logic [2:0] rec_code;
  logic rec_reported;
  logic [2:0] fev_w_code;
  logic watch_reported;
  logic [2:0] fev_b_code;
  logic fev_b_reported;
  logic shadow_armed;
  logic rec_passes;
  logic rec_trigger;
  logic cycle_trigger;
  logic shadow_write;
  logic [IndexW-1:0] shadow_rd_slot;
  logic [31:0] shadow_rd_data;
  logic [CountW-1:0] fault_index;

  always_comb begin
    rec_code = rec_data[KG_REC_CODE_LSB+:3];
    rec_reported = (rec_code != KG_FAULT_NONE) && fault_mask[rec_code];
    fev_w_code = fev_w[KG_FEV_CODE_LSB+:3];
    watch_reported = fev_w[KG_FEV_VALID_BIT] && (fev_w_code != KG_FAULT_NONE)
        && fault_mask[fev_w_code];
    fev_b_code = fev_b[KG_FEV_CODE_LSB+:3];
    fev_b_reported = fev_b[KG_FEV_VALID_BIT] && (fev_b_code != KG_FAULT_NONE)
        && fault_mask[fev_b_code];
    case (filter[1:0])
      KG_FILTER_WRITES: rec_passes = rec_data[KG_REC_WE_LSB+:4] != 4'b0000;
      KG_FILTER_FAULTS: rec_passes = rec_code != KG_FAULT_NONE;
      KG_FILTER_OWNER: rec_passes = rec_data[KG_REC_OWNER_BIT] == filter[2];
      default: rec_passes = 1'b1;
    endcase
    shadow_armed = !shadow_frozen_reg && !shadow_triggered_reg;
    rec_trigger = rec_valid && rec_reported;
    cycle_trigger = !rearm && shadow_armed && (rec_trigger || watch_reported || fev_b_reported);
    // The triggering record is stored even where the filter would drop it.
    shadow_write = !rearm && !shadow_frozen_reg && rec_valid
        && (rec_passes || (shadow_armed && rec_trigger));
    // Entry i sits i places after the oldest one, count places behind the write pointer.
    shadow_rd_slot = shadow_wr_ptr_reg - IndexW'(shadow_count_reg) + rd_index;
    if (CountW'(rd_index) < shadow_count_reg)
      shadow_rd_data = entry_word(shadow_entry_reg[shadow_rd_slot], rd_word);
    else shadow_rd_data = 32'd0;
    fault_index = shadow_count_reg - after_fault_reg - 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      shadow_wr_ptr_reg <= '0;
      shadow_count_reg <= '0;
      shadow_frozen_reg <= 1'b0;
      shadow_triggered_reg <= 1'b0;
      shadow_post_left_reg <= '0;
      frozen_by_fault_reg <= 1'b0;
      after_fault_reg <= '0;
    end else begin
      if (rearm) begin
        shadow_count_reg <= '0;
        shadow_frozen_reg <= 1'b0;
        shadow_triggered_reg <= 1'b0;
        frozen_by_fault_reg <= 1'b0;
      end else begin
        if (shadow_write) begin
          shadow_entry_reg[shadow_wr_ptr_reg] <= rec_data;
          newest_entry_reg <= rec_data;
          shadow_wr_ptr_reg <= shadow_wr_ptr_reg + 1'b1;
          if (shadow_count_reg != CountW'(TRACE_DEPTH)) shadow_count_reg <= shadow_count_reg + 1'b1;
        end
        if (cycle_trigger) begin
          frozen_by_fault_reg <= 1'b1;
          fault_entry_reg <= shadow_write ? rec_data : newest_entry_reg;
          after_fault_reg <= '0;
          if (post_count == '0) shadow_frozen_reg <= 1'b1;
          else begin
            shadow_triggered_reg <= 1'b1;
            shadow_post_left_reg <= post_count;
          end
        end else if (shadow_triggered_reg && shadow_write) begin
          after_fault_reg <= after_fault_reg + 1'b1;
          shadow_post_left_reg <= shadow_post_left_reg - 1'b1;
          if (shadow_post_left_reg == IndexW'(1)) begin
            shadow_frozen_reg <= 1'b1;
            shadow_triggered_reg <= 1'b0;
          end
        end
      end
      if (freeze) begin
        shadow_frozen_reg <= 1'b1;
        shadow_triggered_reg <= 1'b0;
      end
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

  a_trace_triggered :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      triggered == shadow_triggered_reg)
  else $error("trace: post-trigger state %b, expected %b", triggered, shadow_triggered_reg);

  a_trace_not_triggered_and_frozen :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg) !(triggered && frozen))
  else $error("trace: post-trigger and frozen at once");

  // A post-trigger phase stores at most TRACE_DEPTH-1 more records, so the trigger's entry is
  // never overwritten before the freeze.
  a_trace_post_bound :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      32'(after_fault_reg) < TRACE_DEPTH)
  else $error("trace: %0d records stored after the trigger", after_fault_reg);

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

  // The first enabled fault's transaction, or for a watch hit or a refused bring-up request the
  // last record up to its cycle, followed by the post-trigger records; a trace empty at the
  // trigger has no such entry.
  a_trace_newest_is_fault :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      ((frozen || triggered) && frozen_by_fault_reg && (count > after_fault_reg)
      && (CountW'(rd_index) == fault_index)) |-> (rd_data == entry_word(
      fault_entry_reg, rd_word
  )))
  else $error("trace: the trigger's entry of the trace is not the last record up to its fault");

  // Model-free form of the landing entry: the array is written only in the cycle after a kept
  // record, so never in a cycle that follows a frozen one.
  a_trace_no_copy_after_frozen :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (frozen && !rearm) |=> !store_write_en)
  else $error("trace: entry array written in a cycle after the trace was frozen");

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
  c_trace_post_trigger :
  cover property (@(posedge clk) disable iff (rst) triggered && shadow_write);
  c_trace_post_freeze :
  cover property (@(posedge clk) disable iff (rst) $fell(triggered) && frozen && !$past(freeze));
  c_trace_trigger_filtered :
  cover property (@(posedge clk) disable iff (rst) shadow_armed && rec_trigger && !rec_passes);
  c_trace_filter_drop :
  cover property (@(posedge clk) disable iff (rst) !frozen && rec_valid && !rec_passes);
  c_trace_watch_trigger :
  cover property (@(posedge clk) disable iff (rst) shadow_armed && watch_reported);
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
    .fev_w(fev_w),
    .fev_b(fev_b),
    .fault_mask(fault_mask),
    .rearm(rearm),
    .freeze(freeze),
    .filter(filter),
    .post_count(post_count),
    .rd_index(rd_index),
    .rd_word(rd_word),
    .frozen(frozen),
    .triggered(triggered),
    .count(count),
    .rd_data(rd_data),
    .store_write_en(u_store.wr_en)
);
