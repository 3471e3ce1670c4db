// Bound checker for ki_stats, from the specification's Statistics and Alarm sections: counters
// never wrap, event counts grow by the cycle's events, extremes only move outwards, the
// histogram adds up to COUNT while nothing saturates, a latency alarm comes exactly above the
// line's threshold, and the first-alarm record holds while valid except on its clear.
module ki_stats_sva #(
    parameter integer IRQ_W = 4,
    parameter integer CNT_W = 16
) (
    input wire clk,
    input wire rst,
    input wire [IRQ_W-1:0] ev_answered,
    input wire [IRQ_W-1:0] ev_withdrawn,
    input wire [IRQ_W-1:0] ev_unanswered,
    input wire [IRQ_W*CNT_W-1:0] ev_latency,
    input wire [IRQ_W*CNT_W-1:0] line_threshold,
    input wire clear_stats,
    input wire record_clear,
    input wire [IRQ_W*CNT_W-1:0] line_count,
    input wire [IRQ_W*CNT_W-1:0] line_max,
    input wire [CNT_W-1:0] min_latency,
    input wire [CNT_W-1:0] max_latency,
    input wire [CNT_W+7:0] sum_latency,
    input wire [CNT_W-1:0] answered_count,
    input wire [CNT_W-1:0] service_max,
    input wire [CNT_W-1:0] withdrawn_count,
    input wire [CNT_W-1:0] unanswered_count,
    input wire [8*CNT_W-1:0] hist,
    input wire alarm_latency,
    input wire alarm_unanswered,
    input wire [IRQ_W-1:0] alarm_latency_lines,
    input wire record_valid,
    input wire [2:0] record_line,
    input wire record_kind,
    input wire [CNT_W-1:0] record_latency,
    input wire [31:0] record_stamp,
    input wire [31:0] stamp
);
  `include "ki_defs.vh"

  localparam integer SumW = CNT_W + KI_SUM_EXTRA_W;
  localparam integer RecordW = 1 + KI_LINE_INDEX_W + 1 + CNT_W + KI_STAMP_W;
  localparam logic [CNT_W-1:0] CntMax = '1;

  // Simulation-only checker state: the shadow is valid from the first reset edge, so this one
  // flag needs a known power-up value; the unit's own state never relies on one.
  /* verilator lint_off PROCASSINIT */
  logic seen_reset_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk) if (rst) seen_reset_reg <= 1'b1;

  logic past_valid_reg;
  logic past_clear_reg;
  logic past_record_clear_reg;
  logic [IRQ_W*CNT_W-1:0] past_line_count_reg;
  logic [IRQ_W*CNT_W-1:0] past_line_max_reg;
  logic [CNT_W-1:0] past_min_reg;
  logic [CNT_W-1:0] past_max_reg;
  logic [SumW-1:0] past_sum_reg;
  logic [CNT_W-1:0] past_count_reg;
  logic [CNT_W-1:0] past_service_max_reg;
  logic [CNT_W-1:0] past_withdrawn_reg;
  logic [CNT_W-1:0] past_unanswered_reg;
  logic [8*CNT_W-1:0] past_hist_reg;
  logic [RecordW-1:0] past_record_reg;
  logic [31:0] past_stamp_reg;
  logic [3:0] past_withdrawn_add_reg;
  logic [3:0] past_unanswered_add_reg;

  logic [RecordW-1:0] record;
  logic [CNT_W+3:0] hist_total;
  logic counters_ok;
  logic extremes_ok;
  logic [IRQ_W-1:0] above_threshold;
  logic [IRQ_W-1:0] at_threshold;
  logic [3:0] withdrawn_add;
  logic [3:0] unanswered_add;
  logic [CNT_W:0] withdrawn_sum;
  logic [CNT_W:0] unanswered_sum;
  logic [CNT_W-1:0] withdrawn_expected;
  logic [CNT_W-1:0] unanswered_expected;

  assign record = {record_valid, record_line, record_kind, record_latency, record_stamp};

  always_ff @(posedge clk) begin
    if (rst) past_valid_reg <= 1'b0;
    else past_valid_reg <= 1'b1;
    past_clear_reg <= clear_stats;
    past_record_clear_reg <= record_clear;
    past_line_count_reg <= line_count;
    past_line_max_reg <= line_max;
    past_min_reg <= min_latency;
    past_max_reg <= max_latency;
    past_sum_reg <= sum_latency;
    past_count_reg <= answered_count;
    past_service_max_reg <= service_max;
    past_withdrawn_reg <= withdrawn_count;
    past_unanswered_reg <= unanswered_count;
    past_hist_reg <= hist;
    past_record_reg <= record;
    past_stamp_reg <= stamp;
    past_withdrawn_add_reg <= withdrawn_add;
    past_unanswered_add_reg <= unanswered_add;
  end

  always_comb begin
    counters_ok = (sum_latency >= past_sum_reg) && (answered_count >= past_count_reg)
        && (withdrawn_count >= past_withdrawn_reg) && (unanswered_count >= past_unanswered_reg);
    extremes_ok = (min_latency <= past_min_reg) && (max_latency >= past_max_reg)
        && (service_max >= past_service_max_reg);
    for (int line = 0; line < IRQ_W; line++) begin
      if (line_count[line*CNT_W+:CNT_W] < past_line_count_reg[line*CNT_W+:CNT_W])
        counters_ok = 1'b0;
      if (line_max[line*CNT_W+:CNT_W] < past_line_max_reg[line*CNT_W+:CNT_W]) extremes_ok = 1'b0;
    end
    withdrawn_add  = '0;
    unanswered_add = '0;
    for (int line = 0; line < IRQ_W; line++) begin
      above_threshold[line] = ev_answered[line]
          && (ev_latency[line*CNT_W+:CNT_W] > line_threshold[line*CNT_W+:CNT_W]);
      at_threshold[line] = ev_answered[line]
          && (ev_latency[line*CNT_W+:CNT_W] == line_threshold[line*CNT_W+:CNT_W]);
      withdrawn_add = withdrawn_add + 4'(ev_withdrawn[line]);
      unanswered_add = unanswered_add + 4'(ev_unanswered[line]);
    end
    withdrawn_sum = (CNT_W + 1)'(past_withdrawn_reg) + (CNT_W + 1)'(past_withdrawn_add_reg);
    unanswered_sum = (CNT_W + 1)'(past_unanswered_reg) + (CNT_W + 1)'(past_unanswered_add_reg);
    withdrawn_expected = withdrawn_sum[CNT_W] ? CntMax : withdrawn_sum[CNT_W-1:0];
    unanswered_expected = unanswered_sum[CNT_W] ? CntMax : unanswered_sum[CNT_W-1:0];
    hist_total = '0;
    for (int bin = 0; bin < KI_HIST_BINS; bin++) begin
      if (hist[bin*CNT_W+:CNT_W] < past_hist_reg[bin*CNT_W+:CNT_W]) counters_ok = 1'b0;
      hist_total = hist_total + (CNT_W + 4)'(hist[bin*CNT_W+:CNT_W]);
    end
  end

  a_stats_counters_never_wrap :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (past_valid_reg && !past_clear_reg) |-> counters_ok)
  else $error("stats: a counter fell without a clear");

  a_stats_extremes_only_widen :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (past_valid_reg && !past_clear_reg) |-> extremes_ok)
  else $error("stats: a minimum rose or a maximum fell without a clear");

  // While COUNT is below CNT_MAX no bin has saturated, so the bins add up to COUNT.
  a_stats_hist_total :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (answered_count != CntMax) |-> (hist_total == (CNT_W + 4)'(answered_count)))
  else $error("stats: histogram total %0d, COUNT %0d", hist_total, answered_count);

  // Sign-off twins: event counts and the latency alarm.
  a_stats_withdrawn_count :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (past_valid_reg && !past_clear_reg) |-> (withdrawn_count == withdrawn_expected))
  else $error("stats: WITHDRAWN %0d, expected %0d", withdrawn_count, withdrawn_expected);

  a_stats_unanswered_count :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (past_valid_reg && !past_clear_reg) |-> (unanswered_count == unanswered_expected))
  else $error("stats: UNANSWERED %0d, expected %0d", unanswered_count, unanswered_expected);

  a_stats_alarm_above_threshold :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (alarm_latency_lines == above_threshold) && (alarm_latency == (|above_threshold)))
  else
    $error(
        "stats: latency alarms %b, above the line thresholds %b",
        alarm_latency_lines,
        above_threshold
    );

  a_stats_record_holds :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (past_valid_reg && past_record_reg[RecordW-1] && !past_record_clear_reg)
      |-> (record == past_record_reg))
  else $error("stats: first-alarm record changed while valid");

  a_stats_alarm_events :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (alarm_unanswered == (|ev_unanswered)) && (!alarm_latency || (|ev_answered)))
  else $error("stats: alarm events without their line events");

  a_stats_stamp_runs :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      past_valid_reg |-> (stamp == past_stamp_reg + 32'd1))
  else $error("stats: stamp %0d after %0d", stamp, past_stamp_reg);

  c_stats_two_answered :
  cover property (@(posedge clk) disable iff (rst) !$onehot0(ev_answered));
  // The open bin counts (bins add up before this cycle's clear, if any, applies).
  c_stats_open_bin :
  cover property (@(posedge clk) disable iff (rst)
      past_valid_reg && !past_clear_reg && (hist[7*CNT_W+:CNT_W] != past_hist_reg[7*CNT_W+:CNT_W]));
  c_stats_latency_at_threshold :
  cover property (@(posedge clk) disable iff (rst) |at_threshold);
  c_stats_latency_above_threshold :
  cover property (@(posedge clk) disable iff (rst) |above_threshold);
  c_stats_record_clear_with_event :
  cover property (@(posedge clk) disable iff (rst)
      record_clear && (alarm_latency || alarm_unanswered));

endmodule

bind ki_stats ki_stats_sva #(
    .IRQ_W(IRQ_W),
    .CNT_W(CNT_W)
) u_ki_stats_sva (
    .clk(clk),
    .rst(rst),
    .ev_answered(ev_answered),
    .ev_withdrawn(ev_withdrawn),
    .ev_unanswered(ev_unanswered),
    .ev_latency(ev_latency),
    .line_threshold(line_threshold),
    .clear_stats(clear_stats),
    .record_clear(record_clear),
    .line_count(line_count),
    .line_max(line_max),
    .min_latency(min_latency),
    .max_latency(max_latency),
    .sum_latency(sum_latency),
    .answered_count(answered_count),
    .service_max(service_max),
    .withdrawn_count(withdrawn_count),
    .unanswered_count(unanswered_count),
    .hist(hist),
    .alarm_latency(alarm_latency),
    .alarm_unanswered(alarm_unanswered),
    .alarm_latency_lines(alarm_latency_lines),
    .record_valid(record_valid),
    .record_line(record_line),
    .record_kind(record_kind),
    .record_latency(record_latency),
    .record_stamp(record_stamp),
    .stamp(stamp)
);
