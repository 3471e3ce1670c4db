// Bound checker for ki_line, from the specification's Measurement section: every pending line
// has a running measurement, and a measurement ends only at a vector fetch, a fall or the limit.
// The previous cycle's inputs and state are kept here; the line's own state is read through bind.
module ki_line_sva #(
    parameter integer CNT_W = 16
) (
    input wire clk,
    input wire rst,
    input wire irq_line,
    input wire vector_fetch,
    input wire [CNT_W-1:0] limit,
    input wire pending,
    input wire answer_ready,
    input wire ev_answered,
    input wire ev_withdrawn,
    input wire ev_unanswered,
    input wire ev_served,
    input wire [CNT_W-1:0] ev_latency,
    input wire [CNT_W-1:0] ev_service,
    input wire [1:0] state_reg,
    input wire [CNT_W-1:0] count_reg
);
  `include "ki_defs.vh"

  // Simulation-only checker state: the shadow is valid from the first reset edge, so this one
  // flag needs a known power-up value; the unit's own state never relies on one.
  /* verilator lint_off PROCASSINIT */
  logic seen_reset_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk) if (rst) seen_reset_reg <= 1'b1;

  // The previous cycle, valid once a cycle without reset has passed.
  logic past_valid_reg;
  logic past_irq_reg;
  logic past_fetch_reg;
  logic [CNT_W-1:0] past_limit_reg;
  logic [1:0] past_state_reg;
  logic [CNT_W-1:0] past_count_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      past_valid_reg <= 1'b0;
      past_irq_reg   <= 1'b0;
    end else begin
      past_valid_reg <= 1'b1;
      past_irq_reg   <= irq_line;
    end
    past_fetch_reg <= vector_fetch;
    past_limit_reg <= limit;
    past_state_reg <= state_reg;
    past_count_reg <= count_reg;
  end

  logic in_wait;
  logic was_wait;
  assign in_wait  = (state_reg == KI_LINE_WAIT);
  assign was_wait = past_valid_reg && (past_state_reg == KI_LINE_WAIT);

  a_line_pending_is_wait :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg) pending == in_wait)
  else $error("line: pending %b in state %0d", pending, state_reg);

  // A line in WAIT was high in the cycle before (it rose then or stayed high since).
  a_line_wait_was_high :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg) in_wait |-> past_irq_reg)
  else $error("line: in WAIT although the line was low in the previous cycle");

  a_line_wait_count_running :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      in_wait |-> (count_reg != '0))
  else $error("line: in WAIT with a wait count of zero");

  a_line_wait_count_grows :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (was_wait && in_wait) |-> (count_reg == past_count_reg + 1'b1))
  else $error("line: wait count %0d after %0d in WAIT", count_reg, past_count_reg);

  a_line_idle_count_zero :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (state_reg == KI_LINE_IDLE) |-> (count_reg == '0))
  else $error("line: count %0d in IDLE", count_reg);

  a_line_serve_only_at_fetch :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (was_wait && (state_reg == KI_LINE_SERVE)) |-> (past_fetch_reg && past_irq_reg))
  else $error("line: WAIT to SERVE without a vector fetch");

  a_line_idle_only_at_fall :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (past_valid_reg && (past_state_reg != KI_LINE_IDLE) && (state_reg == KI_LINE_IDLE))
      |-> !past_irq_reg)
  else $error("line: measurement ended in state %0d with the line high", past_state_reg);

  a_line_overdue_only_at_limit :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (was_wait && (state_reg == KI_LINE_OVERDUE)) |-> (past_count_reg >= past_limit_reg))
  else $error("line: WAIT to OVERDUE at wait %0d below LIMIT %0d", past_count_reg, past_limit_reg);

  a_line_overdue_from_idle_at_limit_zero :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (past_valid_reg && (past_state_reg == KI_LINE_IDLE) && (state_reg == KI_LINE_OVERDUE))
      |-> (past_limit_reg == '0))
  else $error("line: IDLE to OVERDUE with LIMIT %0d", past_limit_reg);

  a_line_service_never_wraps :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (past_valid_reg && (past_state_reg == KI_LINE_SERVE) && (state_reg == KI_LINE_SERVE))
      |-> (count_reg >= past_count_reg))
  else $error("line: service count %0d after %0d", count_reg, past_count_reg);

  a_line_one_event :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg) $onehot0(
      {ev_answered, ev_withdrawn, ev_unanswered, ev_served}
  ))
  else $error("line: more than one event in a cycle");

  a_line_answer_factored :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      ev_answered == (answer_ready && vector_fetch))
  else $error("line: ev_answered %b differs from answer_ready and vector_fetch", ev_answered);

  a_line_answered_latency :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      ev_answered |-> ((ev_latency != '0) && (ev_latency <= limit)))
  else $error("line: answered latency %0d outside 1 .. LIMIT %0d", ev_latency, limit);

  a_line_served_time :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      ev_served |-> (ev_service != '0))
  else $error("line: served with a service time of zero");

  c_line_answered_at_limit :
  cover property (@(posedge clk) disable iff (rst) ev_answered && (ev_latency == limit));
  c_line_withdrawn :
  cover property (@(posedge clk) disable iff (rst) ev_withdrawn);
  c_line_unanswered :
  cover property (@(posedge clk) disable iff (rst) ev_unanswered);

endmodule

bind ki_line ki_line_sva #(
    .CNT_W(CNT_W)
) u_ki_line_sva (
    .clk(clk),
    .rst(rst),
    .irq_line(irq_line),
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
    .state_reg(state_reg),
    .count_reg(count_reg)
);
