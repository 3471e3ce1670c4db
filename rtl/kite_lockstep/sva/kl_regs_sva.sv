// Bound checker for kl_regs, from the specification's First-mismatch record and count and
// Self-test sections: the count's monotony and saturation, the self-test state from the APB writes.
module kl_regs_sva #(
    parameter integer ADDR_W  = 30,
    parameter integer AUX_W   = 8,
    parameter integer COUNT_W = 16
) (
    input wire clk,
    input wire rst,
    input wire s_apb_psel,
    input wire s_apb_penable,
    input wire s_apb_pwrite,
    input wire [9:0] s_apb_paddr_word,
    input wire [31:0] s_apb_pwdata,
    input wire inj_qualified,
    input wire armed,
    input wire [37+ADDR_W+AUX_W-1:0] inj_mask,
    input wire [COUNT_W-1:0] count_value
);
  `include "kl_defs.vh"

  localparam integer CMP_W = KL_CMP_FIXED_W + ADDR_W + AUX_W;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  // Simulation-only checker state, valid from the first reset edge (see kite_lockstep_sva).
  /* verilator lint_off PROCASSINIT */
  logic seen_reset_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk) if (rst) seen_reset_reg <= 1'b1;

  wire apb_write = s_apb_psel && s_apb_penable && s_apb_pwrite;
  wire count_write = apb_write && (s_apb_paddr_word == KL_REG_COUNT[11:2]);
  wire inject_write = apb_write && (s_apb_paddr_word == KL_REG_INJECT[11:2]);
  wire [6:0] write_index = s_apb_pwdata[KL_INJ_INDEX_LSB+:KL_INJ_INDEX_W];
  wire write_arm = s_apb_pwdata[KL_INJ_ARM_BIT];

  // Self-test state from the register writes: pending until applied or cancelled.
  logic model_pending_reg;
  logic [6:0] model_index_reg;
  wire model_applied = model_pending_reg && armed && !rst && inj_qualified;
  always_ff @(posedge clk) begin
    if (rst) begin
      model_pending_reg <= 1'b0;
      model_index_reg   <= 7'd0;
    end else if (inject_write && write_arm && (32'(write_index) < CMP_W)) begin
      model_pending_reg <= 1'b1;
      model_index_reg   <= write_index;
    end else if ((inject_write && !write_arm) || model_applied) begin
      model_pending_reg <= 1'b0;
    end
  end

  a_regs_count_monotonic :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      (!rst && !count_write) |=> (count_value >= $past(
      count_value
  )) && (count_value - $past(
      count_value
  ) <= COUNT_W'(1)))
  else $error("regs: COUNT went from %0d to %0d without a write", $past(count_value), count_value);

  a_regs_count_saturates :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      (!rst && !count_write && (count_value == COUNT_MAX)) |=> (count_value == COUNT_MAX))
  else $error("regs: COUNT wrapped from its maximum");

  a_regs_count_write_clears :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      (rst || count_write) |=> (count_value <= COUNT_W'(1)))
  else $error("regs: COUNT %0d after a clearing write or reset", count_value);

  a_regs_inj_mask :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      inj_mask == (model_pending_reg ? (CMP_W'(1) << model_index_reg) : CMP_W'(0)))
  else
    $error(
        "regs: inj_mask %h, expected pending %b index %0d",
        inj_mask,
        model_pending_reg,
        model_index_reg
    );

  c_regs_count_saturated :
  cover property (@(posedge clk) count_value == COUNT_MAX);

endmodule

bind kl_regs kl_regs_sva #(
    .ADDR_W (ADDR_W),
    .AUX_W  (AUX_W),
    .COUNT_W(COUNT_W)
) u_kl_regs_sva (
    .clk(clk),
    .rst(rst),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite(s_apb_pwrite),
    .s_apb_paddr_word(s_apb_paddr[11:2]),
    .s_apb_pwdata(s_apb_pwdata),
    .inj_qualified(inj_qualified),
    .armed(armed),
    .inj_mask(inj_mask),
    .count_value(count_reg)
);
