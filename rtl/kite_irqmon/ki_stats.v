// kite-irqmon statistics: per-line and global latency figures, service time, event counts,
// the eight-bin latency histogram, alarm events, first-alarm record and the cycle stamp.
// Every counter saturates; several lines with events in one cycle are recorded together.
module ki_stats #(
    parameter integer IRQ_W = 4,
    parameter integer CNT_W = 16
) (
    input wire clk,
    input wire rst,

    // Line events of this cycle, line i at bit i or at bits i*CNT_W.
    input wire [      IRQ_W-1:0] ev_answered,
    // The answered event factored: answer_ready of a line is its answer if this cycle is a
    // vector fetch (ev_answered = answer_ready & vector_fetch). The wide sums form from
    // answer_ready while the address decode of the fetch settles, and the fetch gates them last.
    input wire [      IRQ_W-1:0] answer_ready,
    input wire                   vector_fetch,
    input wire [      IRQ_W-1:0] ev_withdrawn,
    input wire [      IRQ_W-1:0] ev_unanswered,
    input wire [      IRQ_W-1:0] ev_served,
    input wire [IRQ_W*CNT_W-1:0] ev_latency,
    input wire [IRQ_W*CNT_W-1:0] ev_service,

    // Control; each line's latency alarm threshold, line i at bits i*CNT_W.
    input wire [IRQ_W*CNT_W-1:0] line_threshold,
    input wire [      CNT_W-1:0] bin_width,
    input wire                   clear_stats,
    input wire                   record_clear,

    // Statistics.
    output wire [IRQ_W*CNT_W-1:0] line_count,
    output wire [IRQ_W*CNT_W-1:0] line_max,
    output wire [      CNT_W-1:0] last_latency,
    output wire [      CNT_W-1:0] min_latency,
    output wire [      CNT_W-1:0] max_latency,
    output wire [      CNT_W+7:0] sum_latency,       // SUM_W bits
    output wire [      CNT_W-1:0] answered_count,
    output wire [      CNT_W-1:0] service_last,
    output wire [      CNT_W-1:0] service_max,
    output wire [      CNT_W-1:0] withdrawn_count,
    output wire [      CNT_W-1:0] unanswered_count,
    output wire [    8*CNT_W-1:0] hist,              // eight bins, bin b at bits b*CNT_W

    // Alarm events of this cycle, by kind and by line, and the first-alarm record.
    output wire             alarm_latency,
    output wire             alarm_unanswered,
    output wire [IRQ_W-1:0] alarm_latency_lines,
    output wire             record_valid,
    output wire [      2:0] record_line,
    output wire             record_kind,
    output wire [CNT_W-1:0] record_latency,
    output wire [     31:0] record_stamp,

    // Free-running cycle stamp.
    output wire [31:0] stamp
);
  `include "ki_defs.vh"

  localparam integer SUM_W = CNT_W + KI_SUM_EXTRA_W;
  // Bin edges k * BIN_WIDTH, k up to 7, at full width so that no edge wraps.
  localparam integer EDGE_W = CNT_W + 3;
  // Up to eight lines add up to eight per cycle to a count.
  localparam integer ADD_W = 4;
  // Up to eight latencies of CNT_W bits add up to CNT_W + 3 bits per cycle.
  localparam integer TOTAL_W = CNT_W + 3;
  localparam [CNT_W-1:0] CNT_ZERO = {CNT_W{1'b0}};
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};
  localparam [SUM_W-1:0] SUM_ZERO = {SUM_W{1'b0}};
  localparam [SUM_W-1:0] SUM_MAX = {SUM_W{1'b1}};
  localparam [KI_STAMP_W-1:0] STAMP_ONE = {{(KI_STAMP_W - 1) {1'b0}}, 1'b1};

  integer line;
  integer bin;
  integer edge_index;
  integer line_first;
  integer line_next;
  integer bin_next;

  // Statistics state.
  reg [IRQ_W*CNT_W-1:0] line_count_reg;
  reg [IRQ_W*CNT_W-1:0] line_count_next;
  reg [IRQ_W*CNT_W-1:0] line_max_reg;
  reg [IRQ_W*CNT_W-1:0] line_max_next;
  reg [CNT_W-1:0] last_reg;
  reg [CNT_W-1:0] last_next;
  reg [CNT_W-1:0] min_reg;
  reg [CNT_W-1:0] min_next;
  reg [CNT_W-1:0] max_reg;
  reg [CNT_W-1:0] max_next;
  // SUM is held as a base and the latency total of the previous cycle, still to be added: the
  // wide saturating addition then starts from flops, away from the inputs. SUM itself, base
  // plus pending total, takes the specification's value in every cycle.
  reg [SUM_W-1:0] sum_base_reg;
  wire [SUM_W-1:0] sum_base_next;
  reg [TOTAL_W-1:0] sum_pending_reg;
  reg [CNT_W-1:0] count_reg;
  reg [CNT_W-1:0] count_next;
  reg [CNT_W-1:0] service_last_reg;
  reg [CNT_W-1:0] service_last_next;
  reg [CNT_W-1:0] service_max_reg;
  reg [CNT_W-1:0] service_max_next;
  reg [CNT_W-1:0] withdrawn_reg;
  reg [CNT_W-1:0] withdrawn_next;
  reg [CNT_W-1:0] unanswered_reg;
  reg [CNT_W-1:0] unanswered_next;
  // Each bin, like SUM, is a base and the previous cycle's count still to be added.
  reg [KI_HIST_BINS*CNT_W-1:0] hist_base_reg;
  reg [KI_HIST_BINS*CNT_W-1:0] hist_base_next;
  reg [KI_HIST_BINS*ADD_W-1:0] hist_pending_reg;

  // First-alarm record and stamp.
  reg record_valid_reg;
  reg record_valid_next;
  reg [KI_LINE_INDEX_W-1:0] record_line_reg;
  reg [KI_LINE_INDEX_W-1:0] record_line_next;
  reg record_kind_reg;
  reg record_kind_next;
  reg [CNT_W-1:0] record_latency_reg;
  reg [CNT_W-1:0] record_latency_next;
  reg [KI_STAMP_W-1:0] record_stamp_reg;
  reg [KI_STAMP_W-1:0] record_stamp_next;
  reg [KI_STAMP_W-1:0] stamp_reg;
  wire [KI_STAMP_W-1:0] stamp_next;

  // Per-cycle figures over all lines.
  reg [ADD_W-1:0] ready_add;
  wire [ADD_W-1:0] answered_add;
  reg [ADD_W-1:0] withdrawn_add;
  reg [ADD_W-1:0] unanswered_add;
  wire [TOTAL_W-1:0] latency_total;
  reg [CNT_W-1:0] cycle_last;
  wire [IRQ_W-1:0] min_wins;
  wire [IRQ_W-1:0] max_wins;
  wire [IRQ_W-1:0] service_max_wins;
  reg [CNT_W-1:0] cycle_service_last;
  reg [KI_HIST_BINS*ADD_W-1:0] ready_hist_add;
  wire [KI_HIST_BINS*ADD_W-1:0] hist_add;
  reg [TOTAL_W-1:0] ready_latency_total;
  reg [KI_HIST_BINS-1:0] line_bin;
  reg [KI_HIST_BINS-1:0] above_edge;
  reg [KI_HIST_BINS*EDGE_W-1:0] bin_edges;
  reg [CNT_W-1:0] latency;
  reg [CNT_W-1:0] service;
  reg [IRQ_W-1:0] latency_alarm_line;
  reg [IRQ_W-1:0] alarm_line;
  reg first_found;
  reg [KI_LINE_INDEX_W-1:0] first_line;
  reg first_kind;
  reg [CNT_W-1:0] first_latency;

  // Saturating additions of a per-cycle amount.
  function [CNT_W-1:0] add_count;
    input [CNT_W-1:0] value;
    input [ADD_W-1:0] amount;
    reg [CNT_W:0] total;
    begin
      total = {1'b0, value} + {{(CNT_W + 1 - ADD_W) {1'b0}}, amount};
      add_count = total[CNT_W] ? CNT_MAX : total[CNT_W-1:0];
    end
  endfunction

  function [SUM_W-1:0] add_sum;
    input [SUM_W-1:0] value;
    input [TOTAL_W-1:0] amount;
    reg [SUM_W:0] total;
    begin
      total   = {1'b0, value} + {{(SUM_W + 1 - TOTAL_W) {1'b0}}, amount};
      add_sum = total[SUM_W] ? SUM_MAX : total[SUM_W-1:0];
    end
  endfunction

  // Histogram edge k * W, formed with at most one adder.
  function [EDGE_W-1:0] bin_edge;
    input integer multiple;
    input [CNT_W-1:0] width;
    reg [EDGE_W-1:0] width_ext;
    begin
      width_ext = {3'b000, width};
      case (multiple)
        1: bin_edge = width_ext;
        2: bin_edge = width_ext << 1;
        3: bin_edge = (width_ext << 1) + width_ext;
        4: bin_edge = width_ext << 2;
        5: bin_edge = (width_ext << 2) + width_ext;
        6: bin_edge = (width_ext << 2) + (width_ext << 1);
        7: bin_edge = (width_ext << 3) - width_ext;
        default: bin_edge = {EDGE_W{1'b0}};
      endcase
    end
  endfunction

  always @* begin
    bin_edges = {(KI_HIST_BINS * EDGE_W) {1'b0}};
    for (edge_index = 1; edge_index < KI_HIST_BINS; edge_index = edge_index + 1) begin
      bin_edges[edge_index*EDGE_W+:EDGE_W] = bin_edge(edge_index, bin_width);
    end
  end

  // The line whose value becomes the new minimum or maximum. Every comparison is between
  // registered values (the lines' wait or service counts and the statistic), so the events,
  // which depend on this cycle's inputs, only gate the result: line i wins if it has an
  // event, beats the statistic and beats every other line with an event (ties go to the
  // lowest-numbered line).
  function [IRQ_W-1:0] extreme_wins;
    input [IRQ_W*CNT_W-1:0] values;
    input [IRQ_W-1:0] valid;
    input [CNT_W-1:0] reference;
    input want_max;
    integer candidate;
    integer rival;
    reg [CNT_W-1:0] own;
    reg [CNT_W-1:0] other;
    reg beats;
    begin
      for (candidate = 0; candidate < IRQ_W; candidate = candidate + 1) begin
        own   = values[candidate*CNT_W+:CNT_W];
        beats = want_max ? (own > reference) : (own < reference);
        for (rival = 0; rival < IRQ_W; rival = rival + 1) begin
          other = values[rival*CNT_W+:CNT_W];
          if (rival < candidate) begin
            beats = beats & (~valid[rival] | (want_max ? (own > other) : (own < other)));
          end else if (rival > candidate) begin
            beats = beats & (~valid[rival] | (want_max ? (own >= other) : (own <= other)));
          end
        end
        extreme_wins[candidate] = valid[candidate] & beats;
      end
    end
  endfunction

  // The value of the one winning line; zero when none wins.
  function [CNT_W-1:0] select_value;
    input [IRQ_W*CNT_W-1:0] values;
    input [IRQ_W-1:0] wins;
    integer candidate;
    begin
      select_value = CNT_ZERO;
      for (candidate = 0; candidate < IRQ_W; candidate = candidate + 1) begin
        select_value = select_value | (values[candidate*CNT_W+:CNT_W] & {CNT_W{wins[candidate]}});
      end
    end
  endfunction

  assign min_wins = extreme_wins(ev_latency, ev_answered, min_reg, 1'b0);
  assign max_wins = extreme_wins(ev_latency, ev_answered, max_reg, 1'b1);
  assign service_max_wins = extreme_wins(ev_service, ev_served, service_max_reg, 1'b1);

  // Figures of this cycle's events.
  always @* begin
    ready_add = {ADD_W{1'b0}};
    withdrawn_add = {ADD_W{1'b0}};
    unanswered_add = {ADD_W{1'b0}};
    ready_latency_total = {TOTAL_W{1'b0}};
    cycle_last = CNT_ZERO;
    cycle_service_last = CNT_ZERO;
    ready_hist_add = {(KI_HIST_BINS * ADD_W) {1'b0}};
    latency_alarm_line = {IRQ_W{1'b0}};
    alarm_line = {IRQ_W{1'b0}};
    line_bin = {KI_HIST_BINS{1'b0}};
    above_edge = {KI_HIST_BINS{1'b0}};
    latency = CNT_ZERO;
    service = CNT_ZERO;
    for (line = 0; line < IRQ_W; line = line + 1) begin
      latency = ev_latency[line*CNT_W+:CNT_W];
      service = ev_service[line*CNT_W+:CNT_W];
      ready_add = ready_add + {{(ADD_W - 1) {1'b0}}, answer_ready[line]};
      withdrawn_add = withdrawn_add + {{(ADD_W - 1) {1'b0}}, ev_withdrawn[line]};
      unanswered_add = unanswered_add + {{(ADD_W - 1) {1'b0}}, ev_unanswered[line]};
      // Bin b is the number of edges k * W, k = 1..7, at or below the latency.
      above_edge = {KI_HIST_BINS{1'b0}};
      above_edge[0] = 1'b1;
      for (bin = 1; bin < KI_HIST_BINS; bin = bin + 1) begin
        above_edge[bin] = ({3'b000, latency} >= bin_edges[bin*EDGE_W+:EDGE_W]);
      end
      for (bin = 0; bin < KI_HIST_BINS; bin = bin + 1) begin
        if (bin == KI_HIST_BINS - 1) begin
          line_bin[bin] = above_edge[bin];
        end else begin
          line_bin[bin] = above_edge[bin] & ~above_edge[bin+1];
        end
      end
      // Masked terms in one sum let synthesis build a carry-save tree.
      ready_latency_total = ready_latency_total +
          ({3'b000, latency} & {TOTAL_W{answer_ready[line]}});
      for (bin = 0; bin < KI_HIST_BINS; bin = bin + 1) begin
        ready_hist_add[bin*ADD_W+:ADD_W] = ready_hist_add[bin*ADD_W+:ADD_W] +
            {{(ADD_W - 1) {1'b0}}, line_bin[bin] & answer_ready[line]};
      end
      // The highest-numbered line of the cycle gives LAST.
      if (ev_answered[line]) begin
        cycle_last = latency;
      end
      if (ev_served[line]) begin
        cycle_service_last = service;
      end
      // Both sides of the compare are registers; the answered event only gates the result.
      latency_alarm_line[line] = ev_answered[line] & (latency > line_threshold[line*CNT_W+:CNT_W]);
      alarm_line[line] = latency_alarm_line[line] | ev_unanswered[line];
    end
  end

  assign answered_add = vector_fetch ? ready_add : {ADD_W{1'b0}};
  assign latency_total = vector_fetch ? ready_latency_total : {TOTAL_W{1'b0}};
  assign hist_add = vector_fetch ? ready_hist_add : {(KI_HIST_BINS * ADD_W) {1'b0}};

  // The lowest-numbered line with an alarm event gives the first-alarm record.
  always @* begin
    first_found = 1'b0;
    first_line = {KI_LINE_INDEX_W{1'b0}};
    first_kind = KI_KIND_LATENCY;
    first_latency = CNT_ZERO;
    for (line_first = IRQ_W - 1; line_first >= 0; line_first = line_first - 1) begin
      if (alarm_line[line_first]) begin
        first_found = 1'b1;
        first_line = line_first[KI_LINE_INDEX_W-1:0];
        first_kind = ev_unanswered[line_first] ? KI_KIND_UNANSWERED : KI_KIND_LATENCY;
        first_latency = ev_latency[line_first*CNT_W+:CNT_W];
      end
    end
  end

  always @* begin
    for (line_next = 0; line_next < IRQ_W; line_next = line_next + 1) begin
      line_count_next[line_next*CNT_W+:CNT_W] = add_count(
          line_count_reg[line_next*CNT_W+:CNT_W], {{(ADD_W - 1) {1'b0}}, ev_answered[line_next]});
      line_max_next[line_next*CNT_W+:CNT_W] = line_max_reg[line_next*CNT_W+:CNT_W];
      if (ev_answered[line_next] &&
          (ev_latency[line_next*CNT_W+:CNT_W] > line_max_reg[line_next*CNT_W+:CNT_W])) begin
        line_max_next[line_next*CNT_W+:CNT_W] = ev_latency[line_next*CNT_W+:CNT_W];
      end
    end
    for (bin_next = 0; bin_next < KI_HIST_BINS; bin_next = bin_next + 1) begin
      hist_base_next[bin_next*CNT_W+:CNT_W] =
          add_count(hist_base_reg[bin_next*CNT_W+:CNT_W], hist_pending_reg[bin_next*ADD_W+:ADD_W]);
    end
    last_next = (|ev_answered) ? cycle_last : last_reg;
    min_next = (|min_wins) ? select_value(ev_latency, min_wins) : min_reg;
    max_next = (|max_wins) ? select_value(ev_latency, max_wins) : max_reg;
    count_next = add_count(count_reg, answered_add);
    service_last_next = (|ev_served) ? cycle_service_last : service_last_reg;
    service_max_next = (|service_max_wins) ? select_value(ev_service, service_max_wins) :
        service_max_reg;
    withdrawn_next = add_count(withdrawn_reg, withdrawn_add);
    unanswered_next = add_count(unanswered_reg, unanswered_add);
  end

  // A new alarm event wins over the record's clear in the same cycle.
  always @* begin
    record_valid_next = record_valid_reg;
    record_line_next = record_line_reg;
    record_kind_next = record_kind_reg;
    record_latency_next = record_latency_reg;
    record_stamp_next = record_stamp_reg;
    if (first_found && (!record_valid_reg || record_clear)) begin
      record_valid_next = 1'b1;
      record_line_next = first_line;
      record_kind_next = first_kind;
      record_latency_next = first_latency;
      record_stamp_next = stamp_reg;
    end else if (record_clear) begin
      record_valid_next = 1'b0;
      record_line_next = {KI_LINE_INDEX_W{1'b0}};
      record_kind_next = KI_KIND_LATENCY;
      record_latency_next = CNT_ZERO;
      record_stamp_next = {KI_STAMP_W{1'b0}};
    end
  end

  assign sum_base_next = add_sum(sum_base_reg, sum_pending_reg);
  assign stamp_next = stamp_reg + STAMP_ONE;

  // The clear wins over an event of the same cycle.
  always @(posedge clk) begin
    if (rst || clear_stats) begin
      line_count_reg <= {(IRQ_W * CNT_W) {1'b0}};
      line_max_reg <= {(IRQ_W * CNT_W) {1'b0}};
      last_reg <= CNT_ZERO;
      min_reg <= CNT_MAX;
      max_reg <= CNT_ZERO;
      sum_base_reg <= SUM_ZERO;
      sum_pending_reg <= {TOTAL_W{1'b0}};
      count_reg <= CNT_ZERO;
      service_last_reg <= CNT_ZERO;
      service_max_reg <= CNT_ZERO;
      withdrawn_reg <= CNT_ZERO;
      unanswered_reg <= CNT_ZERO;
      hist_base_reg <= {(KI_HIST_BINS * CNT_W) {1'b0}};
      hist_pending_reg <= {(KI_HIST_BINS * ADD_W) {1'b0}};
    end else begin
      line_count_reg <= line_count_next;
      line_max_reg <= line_max_next;
      last_reg <= last_next;
      min_reg <= min_next;
      max_reg <= max_next;
      sum_base_reg <= sum_base_next;
      sum_pending_reg <= latency_total;
      count_reg <= count_next;
      service_last_reg <= service_last_next;
      service_max_reg <= service_max_next;
      withdrawn_reg <= withdrawn_next;
      unanswered_reg <= unanswered_next;
      hist_base_reg <= hist_base_next;
      hist_pending_reg <= hist_add;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      record_valid_reg <= 1'b0;
      record_line_reg <= {KI_LINE_INDEX_W{1'b0}};
      record_kind_reg <= KI_KIND_LATENCY;
      record_latency_reg <= CNT_ZERO;
      record_stamp_reg <= {KI_STAMP_W{1'b0}};
      stamp_reg <= {KI_STAMP_W{1'b0}};
    end else begin
      record_valid_reg <= record_valid_next;
      record_line_reg <= record_line_next;
      record_kind_reg <= record_kind_next;
      record_latency_reg <= record_latency_next;
      record_stamp_reg <= record_stamp_next;
      stamp_reg <= stamp_next;
    end
  end

  assign line_count = line_count_reg;
  assign line_max = line_max_reg;
  assign last_latency = last_reg;
  assign min_latency = min_reg;
  assign max_latency = max_reg;
  assign sum_latency = sum_base_next;
  assign answered_count = count_reg;
  assign service_last = service_last_reg;
  assign service_max = service_max_reg;
  assign withdrawn_count = withdrawn_reg;
  assign unanswered_count = unanswered_reg;
  assign hist = hist_base_next;
  assign alarm_latency = |latency_alarm_line;
  assign alarm_latency_lines = latency_alarm_line;
  assign alarm_unanswered = |ev_unanswered;
  assign record_valid = record_valid_reg;
  assign record_line = record_line_reg;
  assign record_kind = record_kind_reg;
  assign record_latency = record_latency_reg;
  assign record_stamp = record_stamp_reg;
  assign stamp = stamp_reg;

endmodule
