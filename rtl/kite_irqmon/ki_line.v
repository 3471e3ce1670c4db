// kite-irqmon line monitor: previous sample, measurement state and wait or service count of
// one interrupt line, and the event the line has in this cycle (from the state and the inputs).
// A disabled line drops its measurement and has no event.
module ki_line #(
    parameter integer CNT_W = 16
) (
    input wire clk,
    input wire rst,
    input wire irq_line,
    // LINE_EN bit of this line, from a register.
    input wire line_enable,
    input wire vector_fetch,
    input wire [CNT_W-1:0] limit,
    output wire pending,
    // High when a vector fetch in this cycle answers the line, so that ev_answered is
    // answer_ready & vector_fetch; the statistics form their wide sums from it.
    output wire answer_ready,
    output wire ev_answered,
    output wire ev_withdrawn,
    output wire ev_unanswered,
    output wire ev_served,
    output wire [CNT_W-1:0] ev_latency,
    output wire [CNT_W-1:0] ev_service
);
  `include "ki_defs.vh"

  localparam [CNT_W-1:0] CNT_ZERO = {CNT_W{1'b0}};
  localparam [CNT_W-1:0] CNT_ONE = {{(CNT_W - 1) {1'b0}}, 1'b1};
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};

  reg prev_reg;
  reg [1:0] state_reg;
  reg [1:0] state_next;
  // Wait count t - r in WAIT, service count t - f in SERVE, zero in IDLE and OVERDUE, so the
  // unanswered wait of a rise with LIMIT 0 reads as zero.
  reg [CNT_W-1:0] count_reg;
  reg [CNT_W-1:0] count_next;
  reg answered;
  reg withdrawn;
  reg unanswered;
  reg served;

  wire rise;
  wire limit_zero;
  wire wait_within_limit;
  wire wait_at_limit;

  assign rise = irq_line & ~prev_reg;
  assign limit_zero = (limit == CNT_ZERO);
  // A fetch in cycle r + LIMIT still answers; from then on the line is unanswered.
  assign wait_within_limit = (count_reg <= limit);
  assign wait_at_limit = (count_reg >= limit);

  // First matching row of the specification's per-line table.
  always @* begin
    state_next = state_reg;
    count_next = count_reg;
    answered = 1'b0;
    withdrawn = 1'b0;
    unanswered = 1'b0;
    served = 1'b0;
    if (!line_enable) begin
      // A measurement in flight is dropped and counted nowhere.
      state_next = KI_LINE_IDLE;
      count_next = CNT_ZERO;
    end else begin
      case (state_reg)
        KI_LINE_IDLE: begin
          if (rise) begin
            if (limit_zero) begin
              unanswered = 1'b1;
              state_next = KI_LINE_OVERDUE;
            end else begin
              state_next = KI_LINE_WAIT;
              count_next = CNT_ONE;
            end
          end
        end
        KI_LINE_WAIT: begin
          if (!irq_line) begin
            withdrawn  = 1'b1;
            state_next = KI_LINE_IDLE;
            count_next = CNT_ZERO;
          end else if (vector_fetch && wait_within_limit) begin
            answered   = 1'b1;
            state_next = KI_LINE_SERVE;
            count_next = CNT_ONE;
          end else if (wait_at_limit) begin
            unanswered = 1'b1;
            state_next = KI_LINE_OVERDUE;
            count_next = CNT_ZERO;
          end else begin
            // The wait stays below LIMIT, itself at most CNT_MAX, so this never wraps.
            count_next = count_reg + CNT_ONE;
          end
        end
        KI_LINE_SERVE: begin
          if (!irq_line) begin
            served = 1'b1;
            state_next = KI_LINE_IDLE;
            count_next = CNT_ZERO;
          end else if (count_reg != CNT_MAX) begin
            count_next = count_reg + CNT_ONE;
          end
        end
        default: begin
          // OVERDUE: nothing is measured until the fall.
          if (!irq_line) begin
            state_next = KI_LINE_IDLE;
          end
        end
      endcase
    end
  end

  // The previous sample follows the line whether enabled or not, so a line enabled while high
  // is measured from its next rise, never from the cycle of the enable.
  always @(posedge clk) begin
    if (rst) begin
      prev_reg  <= 1'b0;
      state_reg <= KI_LINE_IDLE;
      count_reg <= CNT_ZERO;
    end else begin
      prev_reg  <= irq_line;
      state_reg <= state_next;
      count_reg <= count_next;
    end
  end

  // Nothing is observed in a cycle with rst high.
  assign pending = (state_reg == KI_LINE_WAIT);
  assign answer_ready = pending & irq_line & line_enable & wait_within_limit & ~rst;
  assign ev_answered = answered & ~rst;
  assign ev_withdrawn = withdrawn & ~rst;
  assign ev_unanswered = unanswered & ~rst;
  assign ev_served = served & ~rst;
  assign ev_latency = count_reg;
  assign ev_service = count_reg;

endmodule
