// Bound checker for ki_regs, from the specification's Alarm section: alarm_irq follows an alarm
// status bit by one flop, an alarm status bit (STATUS or LINE_ALARM) is set by its event and
// sticky until written one, and a THRESHOLD write sets every line's threshold.
module ki_regs_sva #(
    parameter integer IRQ_W = 4,
    parameter integer CNT_W = 16
) (
    input wire clk,
    input wire rst,
    input wire s_apb_psel,
    input wire s_apb_penable,
    input wire s_apb_pwrite,
    input wire [9:0] s_apb_word,
    input wire [31:0] s_apb_pwdata,
    input wire alarm_latency,
    input wire alarm_unanswered,
    input wire [IRQ_W-1:0] alarm_latency_lines,
    input wire [IRQ_W-1:0] alarm_unanswered_lines,
    input wire alarm_irq,
    input wire alarm_en_reg,
    input wire status_latency_reg,
    input wire status_unanswered_reg,
    input wire [IRQ_W-1:0] line_alarm_latency_reg,
    input wire [IRQ_W-1:0] line_alarm_unanswered_reg,
    input wire [IRQ_W*CNT_W-1:0] line_threshold_reg
);
  `include "ki_defs.vh"

  // Simulation-only checker state: the shadow is valid from the first reset edge, so this one
  // flag needs a known power-up value; the unit's own state never relies on one.
  /* verilator lint_off PROCASSINIT */
  logic seen_reset_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk) if (rst) seen_reset_reg <= 1'b1;

  logic past_valid_reg;
  logic past_alarm_reg;
  logic past_latency_reg;
  logic past_unanswered_reg;
  logic past_clear_latency_reg;
  logic past_clear_unanswered_reg;
  logic write_status;
  logic write_line_alarm;
  logic write_threshold;
  logic past_write_threshold_reg;
  logic [CNT_W-1:0] past_pwdata_reg;
  logic [IRQ_W-1:0] past_line_latency_reg;
  logic [IRQ_W-1:0] past_line_unanswered_reg;
  logic [IRQ_W-1:0] past_line_set_latency_reg;
  logic [IRQ_W-1:0] past_line_set_unanswered_reg;
  logic [IRQ_W-1:0] past_line_clear_latency_reg;
  logic [IRQ_W-1:0] past_line_clear_unanswered_reg;
  logic [IRQ_W*CNT_W-1:0] threshold_all;

  assign write_status = s_apb_psel && s_apb_penable && s_apb_pwrite
      && (s_apb_word == KI_OFF_STATUS[11:2]);
  assign write_line_alarm = s_apb_psel && s_apb_penable && s_apb_pwrite
      && (s_apb_word == KI_OFF_LINE_ALARM[11:2]);
  assign write_threshold = s_apb_psel && s_apb_penable && s_apb_pwrite
      && (s_apb_word == KI_OFF_THRESHOLD[11:2]);
  assign threshold_all = {IRQ_W{past_pwdata_reg}};

  always_ff @(posedge clk) begin
    if (rst) past_valid_reg <= 1'b0;
    else past_valid_reg <= 1'b1;
    past_alarm_reg <= alarm_en_reg && (status_latency_reg || status_unanswered_reg);
    past_latency_reg <= status_latency_reg;
    past_unanswered_reg <= status_unanswered_reg;
    past_clear_latency_reg <= write_status && s_apb_pwdata[KI_STATUS_LATENCY_BIT];
    past_clear_unanswered_reg <= write_status && s_apb_pwdata[KI_STATUS_UNANSWERED_BIT];
    past_write_threshold_reg <= write_threshold && !rst;
    past_pwdata_reg <= s_apb_pwdata[CNT_W-1:0];
    past_line_latency_reg <= line_alarm_latency_reg;
    past_line_unanswered_reg <= line_alarm_unanswered_reg;
    past_line_set_latency_reg <= alarm_latency_lines;
    past_line_set_unanswered_reg <= alarm_unanswered_lines;
    past_line_clear_latency_reg <= {IRQ_W{write_line_alarm}}
        & s_apb_pwdata[KI_LINE_ALARM_LATENCY_LSB+:IRQ_W];
    past_line_clear_unanswered_reg <= {IRQ_W{write_line_alarm}}
        & s_apb_pwdata[KI_LINE_ALARM_UNANSWERED_LSB+:IRQ_W];
  end

  a_regs_alarm_irq_from_status :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      past_valid_reg |-> (alarm_irq == past_alarm_reg))
  else
    $error("regs: alarm_irq %b, expected %b from the previous status", alarm_irq, past_alarm_reg);

  a_regs_status_set_by_event :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (alarm_latency |=> status_latency_reg) and (alarm_unanswered |=> status_unanswered_reg))
  else $error("regs: an alarm event did not set its status bit");

  a_regs_status_sticky :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      past_valid_reg |-> ((!past_latency_reg || past_clear_latency_reg || status_latency_reg)
      && (!past_unanswered_reg || past_clear_unanswered_reg || status_unanswered_reg)))
  else $error("regs: an alarm status bit fell without a write of one");

  // Per line and kind: set by the event (set wins over a clear), falls only on a write of one.
  a_regs_line_alarm_rule :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      past_valid_reg |-> ((line_alarm_latency_reg == (past_line_set_latency_reg
      | (past_line_latency_reg & ~past_line_clear_latency_reg)))
      && (line_alarm_unanswered_reg == (past_line_set_unanswered_reg
      | (past_line_unanswered_reg & ~past_line_clear_unanswered_reg)))))
  else $error("regs: LINE_ALARM %b/%b", line_alarm_latency_reg, line_alarm_unanswered_reg);

  a_regs_threshold_sets_every_line :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      past_write_threshold_reg |-> (line_threshold_reg == threshold_all))
  else $error("regs: a THRESHOLD write left the line thresholds at %h", line_threshold_reg);

  c_regs_line_alarm_set_wins :
  cover property (@(posedge clk) disable iff (rst)
      write_line_alarm && |(alarm_latency_lines & s_apb_pwdata[KI_LINE_ALARM_LATENCY_LSB+:IRQ_W]));
  c_regs_threshold_write :
  cover property (@(posedge clk) disable iff (rst) write_threshold);

endmodule

bind ki_regs ki_regs_sva #(
    .IRQ_W(IRQ_W),
    .CNT_W(CNT_W)
) u_ki_regs_sva (
    .clk(clk),
    .rst(rst),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite(s_apb_pwrite),
    // Registers are words: the byte address bits 1..0 are ignored.
    .s_apb_word(s_apb_paddr[11:2]),
    .s_apb_pwdata(s_apb_pwdata),
    .alarm_latency(alarm_latency),
    .alarm_unanswered(alarm_unanswered),
    .alarm_latency_lines(alarm_latency_lines),
    .alarm_unanswered_lines(alarm_unanswered_lines),
    .alarm_irq(alarm_irq),
    .alarm_en_reg(alarm_en_reg),
    .status_latency_reg(status_latency_reg),
    .status_unanswered_reg(status_unanswered_reg),
    .line_alarm_latency_reg(line_alarm_latency_reg),
    .line_alarm_unanswered_reg(line_alarm_unanswered_reg),
    .line_threshold_reg(line_threshold_reg)
);
