// Concurrent twins of the kite-irqmon formal properties (kite-irqmon interrupt-latency monitor:
// specification, "Sign-off: formal properties"), one per proof, with the same line models
// (previous sample, measurement state, age t - r) and event counts as the proof harnesses;
// bound into kite_irqmon in every simulation. Mapping: formal/kite_irqmon/proofs.txt.
module ki_formal_twins_sva #(
    parameter integer IRQ_W = 4,
    parameter integer CNT_W = 16
) (
    input wire clk,
    input wire rst,
    input wire [IRQ_W-1:0] irq,
    input wire [IRQ_W-1:0] line_enable,
    input wire vector_fetch,
    input wire [CNT_W-1:0] limit,
    input wire [IRQ_W-1:0] pending,
    input wire [IRQ_W-1:0] answer_ready,
    input wire [IRQ_W-1:0] ev_answered,
    input wire [IRQ_W-1:0] ev_withdrawn,
    input wire [IRQ_W-1:0] ev_unanswered,
    input wire [IRQ_W-1:0] ev_served,
    input wire [IRQ_W*CNT_W-1:0] ev_latency,
    input wire [IRQ_W*CNT_W-1:0] ev_service,
    input wire [IRQ_W*CNT_W-1:0] line_threshold,
    input wire clear_stats,
    input wire [CNT_W-1:0] answered_count,
    input wire [CNT_W-1:0] withdrawn_count,
    input wire [CNT_W-1:0] unanswered_count,
    input wire [8*CNT_W-1:0] hist,
    input wire alarm_latency,
    input wire [IRQ_W-1:0] alarm_latency_lines
);
  localparam logic [CNT_W:0] CntMax = {1'b0, {CNT_W{1'b1}}};
  localparam logic [1:0] HIdle = 2'd0;
  localparam logic [1:0] HWait = 2'd1;
  localparam logic [1:0] HServe = 2'd2;
  localparam logic [1:0] HOverdue = 2'd3;

  // Simulation-only checker state: valid from the first reset edge, so this one flag needs a
  // known power-up value; the design's own state never relies on one.
  /* verilator lint_off PROCASSINIT */
  logic seen_reset_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk) if (rst) seen_reset_reg <= 1'b1;

  logic [CNT_W:0] limit_wide;
  assign limit_wide = {1'b0, limit};

  for (genvar line = 0; line < IRQ_W; line++) begin : g_line
    logic prev_reg;
    logic [1:0] state_reg;
    logic [CNT_W:0] age_reg;
    logic [CNT_W:0] serve_reg;
    logic closed_reg;
    logic stable_reg;
    logic [CNT_W-1:0] rise_limit_reg;
    logic past_enable_reg;
    logic high;
    logic enable;
    logic rise;
    logic in_wait;
    logic age_ok;
    logic m_answered;
    logic m_withdrawn;
    logic m_unanswered;
    logic m_served;
    logic [CNT_W:0] m_wait;
    logic stable_now;
    logic any_event;
    logic [CNT_W:0] latency;
    logic [CNT_W:0] service;

    assign high = irq[line];
    assign enable = line_enable[line];
    assign rise = high && !prev_reg;
    assign in_wait = state_reg == HWait;
    assign age_ok = age_reg <= limit_wide;
    assign m_answered = enable && in_wait && high && vector_fetch && age_ok;
    assign m_withdrawn = enable && in_wait && !high;
    assign m_unanswered = enable && ((state_reg == HIdle && rise && limit == 0) ||
        (in_wait && high && !(vector_fetch && age_ok) && age_reg >= limit_wide));
    assign m_served = enable && state_reg == HServe && !high;
    assign m_wait = in_wait ? age_reg : '0;
    assign stable_now = stable_reg && (limit == rise_limit_reg);
    assign any_event = ev_answered[line] || ev_withdrawn[line] || ev_unanswered[line] || ev_served[line];
    assign latency = {1'b0, ev_latency[line*CNT_W+:CNT_W]};
    assign service = {1'b0, ev_service[line*CNT_W+:CNT_W]};

    always_ff @(posedge clk) begin
      past_enable_reg <= enable || rst;
      if (rst) begin
        prev_reg   <= 1'b0;
        state_reg  <= HIdle;
        age_reg    <= '0;
        serve_reg  <= '0;
        closed_reg <= 1'b0;
        stable_reg <= 1'b0;
      end else begin
        prev_reg <= high;
        if (rise) closed_reg <= 1'b0;
        if (!enable) begin
          state_reg <= HIdle;
          age_reg   <= '0;
        end else begin
          case (state_reg)
            HIdle:
            if (rise) begin
              state_reg      <= (limit == 0) ? HOverdue : HWait;
              age_reg        <= 1;
              stable_reg     <= 1'b1;
              rise_limit_reg <= limit;
            end
            HWait:
            if (!high) begin
              state_reg  <= HIdle;
              closed_reg <= 1'b1;
            end else if (m_answered) begin
              state_reg <= HServe;
              serve_reg <= 1;
            end else if (age_reg >= limit_wide) begin
              state_reg <= HOverdue;
            end else begin
              age_reg    <= age_reg + 1'b1;
              stable_reg <= stable_now;
            end
            HServe:
            if (!high) state_reg <= HIdle;
            else if (serve_reg < CntMax) serve_reg <= serve_reg + 1'b1;
            default: if (!high) state_reg <= HIdle;
          endcase
        end
      end
    end

    a_twin_answered_rule :
    assert property (@(posedge clk) disable iff (rst || !seen_reset_reg) ev_answered[line] == m_answered)
    else $error("twin: line %0d answered %b, harness %b", line, ev_answered[line], m_answered);
    a_twin_answer_ready :
    assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
        ev_answered[line] == (answer_ready[line] && vector_fetch));
    a_twin_latency_exact :
    assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
        ev_answered[line] |-> (latency == age_reg && age_reg >= 1 && age_ok))
    else $error("twin: line %0d latency %0d, age %0d", line, latency, age_reg);
    a_twin_withdrawn_rule :
    assert property (@(posedge clk) disable iff (rst || !seen_reset_reg) ev_withdrawn[line] == m_withdrawn);
    a_twin_withdrawn_once :
    assert property (@(posedge clk) disable iff (rst || !seen_reset_reg) (closed_reg && !rise) |-> !any_event);
    a_twin_unanswered_rule :
    assert property (@(posedge clk) disable iff (rst || !seen_reset_reg) ev_unanswered[line] == m_unanswered);
    a_twin_unanswered_wait :
    assert property (@(posedge clk) disable iff (rst || !seen_reset_reg) ev_unanswered[line] |-> latency == m_wait);
    a_twin_unanswered_at_limit :
    assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
        (enable && in_wait && high && stable_now && !ev_answered[line])
        |-> (ev_unanswered[line] == (age_reg == limit_wide)));
    a_twin_served_rule :
    assert property (@(posedge clk) disable iff (rst || !seen_reset_reg) ev_served[line] == m_served);
    a_twin_service_time :
    assert property (@(posedge clk) disable iff (rst || !seen_reset_reg) ev_served[line] |-> service == serve_reg);
    a_twin_pending :
    assert property (@(posedge clk) disable iff (rst || !seen_reset_reg) pending[line] == in_wait);
    a_twin_disabled_quiet :
    assert property (@(posedge clk) disable iff (rst || !seen_reset_reg) !enable |-> !any_event);
    a_twin_disabled_idle_next :
    assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
        !past_enable_reg |-> (!pending[line] && !ev_withdrawn[line] && !ev_served[line] && !ev_answered[line]));
    a_twin_alarm_line :
    assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
        alarm_latency_lines[line] == (ev_answered[line] &&
            ev_latency[line*CNT_W+:CNT_W] > line_threshold[line*CNT_W+:CNT_W]));
  end

  // Statistics: the counts of the cycle before, the bins' total.
  logic past_check_reg;
  logic past_clear_reg;
  logic [CNT_W-1:0] past_withdrawn_reg;
  logic [CNT_W-1:0] past_unanswered_reg;
  logic [CNT_W+4:0] past_withdrawn_lines_reg;
  logic [CNT_W+4:0] past_unanswered_lines_reg;
  logic [CNT_W+4:0] withdrawn_lines;
  logic [CNT_W+4:0] unanswered_lines;
  logic [CNT_W+4:0] hist_total;
  always_comb begin
    withdrawn_lines  = '0;
    unanswered_lines = '0;
    for (int line = 0; line < IRQ_W; line++) begin
      withdrawn_lines  = withdrawn_lines + (CNT_W + 5)'(ev_withdrawn[line]);
      unanswered_lines = unanswered_lines + (CNT_W + 5)'(ev_unanswered[line]);
    end
    hist_total = '0;
    for (int bin = 0; bin < 8; bin++)
    hist_total = hist_total + (CNT_W + 5)'(hist[bin*CNT_W+:CNT_W]);
  end
  always_ff @(posedge clk) begin
    past_check_reg <= seen_reset_reg && !rst;
    past_clear_reg <= clear_stats;
    past_withdrawn_reg <= withdrawn_count;
    past_unanswered_reg <= unanswered_count;
    past_withdrawn_lines_reg <= withdrawn_lines;
    past_unanswered_lines_reg <= unanswered_lines;
  end
  logic [CNT_W+4:0] withdrawn_sum;
  logic [CNT_W+4:0] unanswered_sum;
  logic [CNT_W-1:0] withdrawn_want;
  logic [CNT_W-1:0] unanswered_want;
  assign withdrawn_sum = (CNT_W + 5)'(past_withdrawn_reg) + past_withdrawn_lines_reg;
  assign unanswered_sum = (CNT_W + 5)'(past_unanswered_reg) + past_unanswered_lines_reg;
  assign withdrawn_want = withdrawn_sum > (CNT_W + 5)'(CntMax) ? CntMax[CNT_W-1:0] : withdrawn_sum[CNT_W-1:0];
  assign unanswered_want = unanswered_sum > (CNT_W + 5)'(CntMax) ? CntMax[CNT_W-1:0] : unanswered_sum[CNT_W-1:0];

  a_twin_withdrawn_count :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      past_check_reg |-> withdrawn_count == (past_clear_reg ? '0 : withdrawn_want))
  else $error("twin: WITHDRAWN %0d, expected %0d", withdrawn_count, withdrawn_want);
  a_twin_unanswered_count :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      past_check_reg |-> unanswered_count == (past_clear_reg ? '0 : unanswered_want))
  else $error("twin: UNANSWERED %0d, expected %0d", unanswered_count, unanswered_want);
  a_twin_hist_total :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (answered_count != CntMax[CNT_W-1:0]) |-> hist_total == (CNT_W + 5)'(answered_count))
  else $error("twin: bins add up to %0d, COUNT %0d", hist_total, answered_count);
  a_twin_alarm_any :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg) alarm_latency == |alarm_latency_lines);
endmodule

bind kite_irqmon ki_formal_twins_sva #(
    .IRQ_W(IRQ_W),
    .CNT_W(CNT_W)
) u_ki_formal_twins_sva (
    .clk(clk),
    .rst(rst),
    .irq(irq),
    .line_enable(line_enable),
    .vector_fetch(vector_fetch),
    .limit(limit),
    .pending(pending),
    .answer_ready(answer_ready),
    .ev_answered(ev_answered),
    .ev_withdrawn(ev_withdrawn),
    .ev_unanswered(ev_unanswered),
    .ev_served(ev_served),
    .ev_latency(ev_latency),
    .ev_service(ev_service),
    .line_threshold(line_threshold),
    .clear_stats(clear_stats),
    .answered_count(answered_count),
    .withdrawn_count(withdrawn_count),
    .unanswered_count(unanswered_count),
    .hist(hist),
    .alarm_latency(alarm_latency),
    .alarm_latency_lines(alarm_latency_lines)
);
