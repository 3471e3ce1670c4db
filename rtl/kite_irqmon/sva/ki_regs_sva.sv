// Bound checker for ki_regs, from the specification's Alarm section: alarm_irq follows an alarm
// status bit by one flop, and an alarm status bit is sticky until written one.
module ki_regs_sva (
    input wire clk,
    input wire rst,
    input wire s_apb_psel,
    input wire s_apb_penable,
    input wire s_apb_pwrite,
    input wire [9:0] s_apb_word,
    input wire [31:0] s_apb_pwdata,
    input wire alarm_latency,
    input wire alarm_unanswered,
    input wire alarm_irq,
    input wire alarm_en_reg,
    input wire status_latency_reg,
    input wire status_unanswered_reg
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

  assign write_status = s_apb_psel && s_apb_penable && s_apb_pwrite
      && (s_apb_word == KI_OFF_STATUS[11:2]);

  always_ff @(posedge clk) begin
    if (rst) past_valid_reg <= 1'b0;
    else past_valid_reg <= 1'b1;
    past_alarm_reg <= alarm_en_reg && (status_latency_reg || status_unanswered_reg);
    past_latency_reg <= status_latency_reg;
    past_unanswered_reg <= status_unanswered_reg;
    past_clear_latency_reg <= write_status && s_apb_pwdata[KI_STATUS_LATENCY_BIT];
    past_clear_unanswered_reg <= write_status && s_apb_pwdata[KI_STATUS_UNANSWERED_BIT];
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

endmodule

bind ki_regs ki_regs_sva u_ki_regs_sva (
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
    .alarm_irq(alarm_irq),
    .alarm_en_reg(alarm_en_reg),
    .status_latency_reg(status_latency_reg),
    .status_unanswered_reg(status_unanswered_reg)
);
