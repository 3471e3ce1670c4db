// Formal harness for ki_stats (kite-irqmon interrupt-latency monitor: specification, section
// "Sign-off: formal properties"): free line events constrained as ki_line gives them (at most
// one event per line and cycle, the answer as answer_ready & vector_fetch, an answered latency
// of at least 1); the unit starts in any state and checks start at the first reset edge.
// HIST 1 checks the histogram sum alone (k-induction), HIST 0 the other properties (pdr).
module ki_stats_props #(
    parameter integer IRQ_W = 2,
    parameter integer CNT_W = 4,
    parameter integer HIST  = 0
) (
    input wire clk,
    input wire rst,
    input wire [IRQ_W-1:0] answer_ready,
    input wire vector_fetch,
    input wire [IRQ_W-1:0] ev_withdrawn,
    input wire [IRQ_W-1:0] ev_unanswered,
    input wire [IRQ_W-1:0] ev_served,
    input wire [IRQ_W*CNT_W-1:0] ev_latency,
    input wire [IRQ_W*CNT_W-1:0] ev_service,
    input wire [IRQ_W*CNT_W-1:0] line_threshold,
    input wire [CNT_W-1:0] bin_width,
    input wire clear_stats,
    input wire record_clear
);
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};

  wire [IRQ_W-1:0] ev_answered = answer_ready & {IRQ_W{vector_fetch}};
  wire [IRQ_W*CNT_W-1:0] line_count;
  wire [IRQ_W*CNT_W-1:0] line_max;
  wire [CNT_W-1:0] last_latency;
  wire [CNT_W-1:0] min_latency;
  wire [CNT_W-1:0] max_latency;
  wire [CNT_W+7:0] sum_latency;
  wire [CNT_W-1:0] answered_count;
  wire [CNT_W-1:0] service_last;
  wire [CNT_W-1:0] service_max;
  wire [CNT_W-1:0] withdrawn_count;
  wire [CNT_W-1:0] unanswered_count;
  wire [8*CNT_W-1:0] hist;
  wire alarm_latency;
  wire alarm_unanswered;
  wire [IRQ_W-1:0] alarm_latency_lines;
  wire record_valid;
  wire [2:0] record_line;
  wire record_kind;
  wire [CNT_W-1:0] record_latency;
  wire [31:0] record_stamp;
  wire [31:0] stamp;

  ki_stats #(
      .IRQ_W(IRQ_W),
      .CNT_W(CNT_W)
  ) u_dut (
      .clk(clk),
      .rst(rst),
      .ev_answered(ev_answered),
      .answer_ready(answer_ready),
      .vector_fetch(vector_fetch),
      .ev_withdrawn(ev_withdrawn),
      .ev_unanswered(ev_unanswered),
      .ev_served(ev_served),
      .ev_latency(ev_latency),
      .ev_service(ev_service),
      .line_threshold(line_threshold),
      .bin_width(bin_width),
      .clear_stats(clear_stats),
      .record_clear(record_clear),
      .line_count(line_count),
      .line_max(line_max),
      .last_latency(last_latency),
      .min_latency(min_latency),
      .max_latency(max_latency),
      .sum_latency(sum_latency),
      .answered_count(answered_count),
      .service_last(service_last),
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

  // Input constraints: each line gives at most one event a cycle; a line ready to be answered
  // has waited at least one cycle.
  integer line;
  always @(*) begin
    for (line = 0; line < IRQ_W; line = line + 1) begin
      assume ((32'(answer_ready[line]) + 32'(ev_withdrawn[line]) + 32'(ev_unanswered[line]) +
               32'(ev_served[line])) <= 1);
      assume (!answer_ready[line] || ev_latency[line*CNT_W+:CNT_W] != 0);
    end
  end

  reg seen_reset_reg = 1'b0;
  reg past_check_reg;
  reg past_clear_reg;
  reg [CNT_W-1:0] past_withdrawn_reg;
  reg [CNT_W-1:0] past_unanswered_reg;
  reg [3:0] past_withdrawn_lines_reg;
  reg [3:0] past_unanswered_lines_reg;
  wire check = seen_reset_reg & ~rst;

  // Events of the cycle counted, and the saturated sums the counters must reach.
  reg [3:0] withdrawn_lines;
  reg [3:0] unanswered_lines;
  reg [CNT_W+3:0] hist_total;
  reg [IRQ_W-1:0] m_alarm_lines;
  integer index;
  always @(*) begin
    withdrawn_lines  = 0;
    unanswered_lines = 0;
    m_alarm_lines    = 0;
    for (index = 0; index < IRQ_W; index = index + 1) begin
      withdrawn_lines  = withdrawn_lines + 4'(ev_withdrawn[index]);
      unanswered_lines = unanswered_lines + 4'(ev_unanswered[index]);
      m_alarm_lines[index] = ev_answered[index] &&
          (ev_latency[index*CNT_W+:CNT_W] > line_threshold[index*CNT_W+:CNT_W]);
    end
    hist_total = 0;
    for (index = 0; index < 8; index = index + 1) hist_total = hist_total + (CNT_W + 4)'(hist[index*CNT_W+:CNT_W]);
  end
  wire [CNT_W+4:0] withdrawn_sum = (CNT_W + 5)'(past_withdrawn_reg) + (CNT_W + 5)'(past_withdrawn_lines_reg);
  wire [CNT_W+4:0] unanswered_sum = (CNT_W + 5)'(past_unanswered_reg) + (CNT_W + 5)'(past_unanswered_lines_reg);
  wire [CNT_W-1:0] withdrawn_want = withdrawn_sum > (CNT_W + 5)'(CNT_MAX) ? CNT_MAX : withdrawn_sum[CNT_W-1:0];
  wire [CNT_W-1:0] unanswered_want = unanswered_sum > (CNT_W + 5)'(CNT_MAX) ? CNT_MAX : unanswered_sum[CNT_W-1:0];

  always @(posedge clk) begin
    if (rst) seen_reset_reg <= 1'b1;
    past_check_reg <= check;
    past_clear_reg <= clear_stats;
    past_withdrawn_reg <= withdrawn_count;
    past_unanswered_reg <= unanswered_count;
    past_withdrawn_lines_reg <= withdrawn_lines;
    past_unanswered_lines_reg <= unanswered_lines;
  end

  generate
    if (HIST != 0) begin : g_hist
      always @(*) begin
        if (check) begin
          f_hist_total : assert (answered_count == CNT_MAX || hist_total == (CNT_W + 4)'(answered_count));
        end
      end
    end else begin : g_other
      always @(*) begin
        if (check && past_check_reg) begin
          f_withdrawn_count : assert (withdrawn_count == (past_clear_reg ? {CNT_W{1'b0}} : withdrawn_want));
          f_unanswered_count : assert (unanswered_count == (past_clear_reg ? {CNT_W{1'b0}} : unanswered_want));
        end
        if (check) begin
          f_alarm_lines : assert (alarm_latency_lines == m_alarm_lines);
          f_alarm_any : assert (alarm_latency == |m_alarm_lines);
        end
      end
    end
  endgenerate

  always @(*) begin
    if (check) begin
      c_f_two_answered : cover (ev_answered == {IRQ_W{1'b1}});
      c_f_open_bin : cover (hist[7*CNT_W+:CNT_W] != 0 && bin_width != 0);
      c_f_latency_at_threshold : cover (ev_answered[0] && ev_latency[0+:CNT_W] == line_threshold[0+:CNT_W]);
      c_f_latency_above_threshold : cover (alarm_latency_lines[1] && !alarm_latency_lines[0]);
      c_f_withdrawn_two : cover (withdrawn_lines == 2 && past_check_reg);
      c_f_hist_sum_reached : cover (answered_count == 4'd5 && hist[0+:CNT_W] != 0 && hist[CNT_W+:CNT_W] != 0);
    end
  end
endmodule
