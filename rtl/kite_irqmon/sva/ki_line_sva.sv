// Bound checker for ki_line, from the specification's Measurement section: every pending line
// has a running measurement, a measurement ends only at a fetch, a fall, the limit or a disable,
// and the line's events equal those of an independent rise-age model kept in this checker.
module ki_line_sva #(
    parameter integer CNT_W = 16
) (
    input wire clk,
    input wire rst,
    input wire irq_line,
    input wire line_enable,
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
  logic past_enable_reg;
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
    past_fetch_reg  <= vector_fetch;
    past_limit_reg  <= limit;
    past_enable_reg <= line_enable;
    past_state_reg  <= state_reg;
    past_count_reg  <= count_reg;
  end

  // Independent model of the specification's events: the rise (the previous sample is
  // past_irq_reg, reset low), whether a measurement is open, and its age t - r.
  logic open_reg;
  logic [CNT_W:0] age_reg;
  logic withdrawn_since_rise_reg;
  logic limit_changed_reg;
  logic model_rise;
  logic model_open;
  logic [CNT_W:0] model_age;
  logic [CNT_W:0] limit_ext;
  logic model_answered;
  logic model_withdrawn;
  logic model_unanswered;
  logic withdrawn_since_rise;
  logic limit_changed;

  assign limit_ext = {1'b0, limit};
  assign model_rise = line_enable && irq_line && !past_irq_reg;
  assign model_open = line_enable && (model_rise || open_reg);
  assign model_age = model_rise ? '0 : age_reg + 1'b1;
  assign model_answered = model_open && !model_rise && irq_line && vector_fetch
      && (model_age <= limit_ext);
  assign model_withdrawn = line_enable && open_reg && !irq_line;
  assign model_unanswered = model_open && irq_line && !model_answered && (model_age >= limit_ext);
  assign withdrawn_since_rise = withdrawn_since_rise_reg && !model_rise;
  assign limit_changed = !model_rise && (limit_changed_reg || (limit != past_limit_reg));

  always_ff @(posedge clk) begin
    if (rst) begin
      open_reg <= 1'b0;
      age_reg <= '0;
      withdrawn_since_rise_reg <= 1'b0;
      limit_changed_reg <= 1'b0;
    end else begin
      open_reg <= model_open && !model_answered && !model_withdrawn && !model_unanswered;
      age_reg <= model_open ? model_age : '0;
      withdrawn_since_rise_reg <= withdrawn_since_rise || ev_withdrawn;
      limit_changed_reg <= limit_changed;
    end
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
      |-> (!past_irq_reg || !past_enable_reg))
  else $error("line: measurement ended in state %0d with the line high", past_state_reg);

  a_line_disabled_quiet :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      !line_enable |-> (!ev_answered && !ev_withdrawn && !ev_unanswered && !ev_served
      && !answer_ready) ##1 (state_reg == KI_LINE_IDLE))
  else $error("line: a disabled line has an event or leaves IDLE");

  // The sign-off properties' concurrent twins: the events against the rise-age model.
  a_line_answered_rule :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      ev_answered == model_answered)
  else $error("line: answered %b, the rise-age model says %b", ev_answered, model_answered);

  a_line_latency_exact :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      ev_answered |-> ({1'b0, ev_latency} == model_age))
  else $error("line: answered latency %0d, %0d cycles since the rise", ev_latency, model_age);

  a_line_withdrawn_rule :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      ev_withdrawn == model_withdrawn)
  else $error("line: withdrawn %b, the rise-age model says %b", ev_withdrawn, model_withdrawn);

  a_line_withdrawn_once :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      withdrawn_since_rise |-> (!ev_withdrawn && !ev_answered && !ev_unanswered && !ev_served))
  else $error("line: an event after the line was withdrawn, before its next rise");

  a_line_unanswered_rule :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      ev_unanswered == model_unanswered)
  else $error("line: unanswered %b, the rise-age model says %b", ev_unanswered, model_unanswered);

  a_line_unanswered_at_limit :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      ev_unanswered |-> (({1'b0, ev_latency} == model_age)
      && (limit_changed || (model_age == limit_ext))))
  else $error("line: unanswered at wait %0d, age %0d, LIMIT %0d", ev_latency, model_age, limit);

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

  c_line_answered :
  cover property (@(posedge clk) disable iff (rst) ev_answered);
  c_line_answered_at_limit :
  cover property (@(posedge clk) disable iff (rst) ev_answered && (ev_latency == limit));
  c_line_withdrawn :
  cover property (@(posedge clk) disable iff (rst) ev_withdrawn);
  c_line_withdrawn_at_fetch :
  cover property (@(posedge clk) disable iff (rst) ev_withdrawn && vector_fetch);
  c_line_unanswered :
  cover property (@(posedge clk) disable iff (rst) ev_unanswered);
  c_line_unanswered_limit_zero :
  cover property (@(posedge clk) disable iff (rst) ev_unanswered && (limit == '0));
  c_line_disabled_in_wait :
  cover property (@(posedge clk) disable iff (rst) !line_enable && (state_reg == KI_LINE_WAIT));
  c_line_disabled_in_serve :
  cover property (@(posedge clk) disable iff (rst) !line_enable && (state_reg == KI_LINE_SERVE));
  c_line_disabled_in_overdue :
  cover property (@(posedge clk) disable iff (rst) !line_enable && (state_reg == KI_LINE_OVERDUE));
  c_line_enabled_while_high :
  cover property (@(posedge clk) disable iff (rst)
      past_valid_reg && line_enable && !past_enable_reg && irq_line && past_irq_reg);

endmodule

bind ki_line ki_line_sva #(
    .CNT_W(CNT_W)
) u_ki_line_sva (
    .clk(clk),
    .rst(rst),
    .irq_line(irq_line),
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
    .state_reg(state_reg),
    .count_reg(count_reg)
);
