// Formal harness for ki_line (kite-irqmon interrupt-latency monitor: specification, section
// "Sign-off: formal properties"): the line, its enable, the fetch and LIMIT are free; the unit
// starts in any state and checks start at the first reset edge. The harness keeps its own
// previous sample, measurement state and age t - r from the Measurement section's table.
module ki_line_props #(
    parameter integer CNT_W = 4
) (
    input wire clk,
    input wire rst,
    input wire irq_line,
    input wire line_enable,
    input wire vector_fetch,
    input wire [CNT_W-1:0] limit
);
  localparam [CNT_W:0] CNT_MAX = {1'b0, {CNT_W{1'b1}}};
  localparam [1:0] H_IDLE = 2'd0;
  localparam [1:0] H_WAIT = 2'd1;
  localparam [1:0] H_SERVE = 2'd2;
  localparam [1:0] H_OVERDUE = 2'd3;

  wire pending;
  wire answer_ready;
  wire ev_answered;
  wire ev_withdrawn;
  wire ev_unanswered;
  wire ev_served;
  wire [CNT_W-1:0] ev_latency;
  wire [CNT_W-1:0] ev_service;

  ki_line #(
      .CNT_W(CNT_W)
  ) u_dut (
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
      .ev_service(ev_service)
  );

  // Harness state; only the first-reset flag has a power-up value (formal initial state).
  reg seen_reset_reg = 1'b0;
  reg prev_reg;
  reg [1:0] state_reg;
  reg [CNT_W:0] age_reg;
  reg [CNT_W:0] serve_reg;
  reg closed_reg;
  reg stable_reg;
  reg [CNT_W-1:0] rise_limit_reg;
  reg past_enable_reg;

  wire [CNT_W:0] limit_wide = {1'b0, limit};
  wire rise = irq_line & ~prev_reg;
  wire in_wait = state_reg == H_WAIT;
  wire age_ok = age_reg <= limit_wide;
  wire m_answered = line_enable & in_wait & irq_line & vector_fetch & age_ok;
  wire m_withdrawn = line_enable & in_wait & ~irq_line;
  wire m_unanswered_idle = line_enable & (state_reg == H_IDLE) & rise & (limit == 0);
  wire m_unanswered_wait = line_enable & in_wait & irq_line & ~(vector_fetch & age_ok) & (age_reg >= limit_wide);
  wire m_unanswered = m_unanswered_idle | m_unanswered_wait;
  wire m_served = line_enable & (state_reg == H_SERVE) & ~irq_line;
  wire [CNT_W:0] m_wait = in_wait ? age_reg : {(CNT_W + 1) {1'b0}};
  wire stable_now = stable_reg & (limit == rise_limit_reg);
  wire any_event = ev_answered | ev_withdrawn | ev_unanswered | ev_served;
  wire check = seen_reset_reg & ~rst;

  always @(posedge clk) begin
    if (rst) seen_reset_reg <= 1'b1;
    past_enable_reg <= line_enable | rst;
    if (rst) begin
      prev_reg   <= 1'b0;
      state_reg  <= H_IDLE;
      age_reg    <= 0;
      serve_reg  <= 0;
      closed_reg <= 1'b0;
      stable_reg <= 1'b0;
    end else begin
      prev_reg <= irq_line;
      if (rise) closed_reg <= 1'b0;
      if (!line_enable) begin
        state_reg <= H_IDLE;
        age_reg   <= 0;
      end else begin
        case (state_reg)
          H_IDLE:
          if (rise) begin
            state_reg      <= (limit == 0) ? H_OVERDUE : H_WAIT;
            age_reg        <= 1;
            stable_reg     <= 1'b1;
            rise_limit_reg <= limit;
          end
          H_WAIT:
          if (!irq_line) begin
            state_reg  <= H_IDLE;
            closed_reg <= 1'b1;
          end else if (m_answered) begin
            state_reg <= H_SERVE;
            serve_reg <= 1;
          end else if (age_reg >= limit_wide) begin
            state_reg <= H_OVERDUE;
          end else begin
            age_reg    <= age_reg + 1'b1;
            stable_reg <= stable_now;
          end
          H_SERVE:
          if (!irq_line) state_reg <= H_IDLE;
          else if (serve_reg < CNT_MAX) serve_reg <= serve_reg + 1'b1;
          default: if (!irq_line) state_reg <= H_IDLE;
        endcase
      end
    end
  end

  always @(*) begin
    if (check) begin
      // Answered latency: answered exactly by the rule, with the age from the rise.
      f_answered_rule : assert (ev_answered == m_answered);
      f_answer_ready : assert (ev_answered == (answer_ready & vector_fetch));
      f_latency_exact : assert (!ev_answered || ({1'b0, ev_latency} == age_reg && age_reg >= 1 && age_ok));
      // Withdrawn once, never measured.
      f_withdrawn_rule : assert (ev_withdrawn == m_withdrawn);
      f_withdrawn_once : assert (!(closed_reg && !rise) || !any_event);
      // Unanswered at its limit.
      f_unanswered_rule : assert (ev_unanswered == m_unanswered);
      f_unanswered_wait : assert (!ev_unanswered || {1'b0, ev_latency} == m_wait);
      f_unanswered_at_limit :
      assert (!(line_enable && in_wait && irq_line && stable_now && !ev_answered) ||
              (ev_unanswered == (age_reg == limit_wide)));
      // Served and the service time (the state model the other rules rely on).
      f_served_rule : assert (ev_served == m_served);
      f_service_time : assert (!ev_served || {1'b0, ev_service} == serve_reg);
      f_pending : assert (pending == in_wait);
      // Disabled line quiet: no event, and IDLE (not pending, no event) in the next cycle.
      f_disabled_quiet : assert (line_enable || !any_event);
      f_disabled_idle_next : assert (past_enable_reg || (!pending && !ev_withdrawn && !ev_served && !ev_answered));
    end
  end

  always @(*) begin
    if (check) begin
      c_f_answered : cover (ev_answered && age_reg > 1);
      c_f_answered_at_limit : cover (ev_answered && age_reg == limit_wide && limit > 1);
      c_f_withdrawn : cover (ev_withdrawn);
      c_f_withdrawn_at_fetch : cover (ev_withdrawn && vector_fetch);
      c_f_unanswered : cover (ev_unanswered && limit > 1);
      c_f_unanswered_limit_zero : cover (ev_unanswered && limit == 0);
      c_f_disabled_in_wait : cover (!line_enable && in_wait);
      c_f_disabled_in_serve : cover (!line_enable && state_reg == H_SERVE);
    end
  end
endmodule
