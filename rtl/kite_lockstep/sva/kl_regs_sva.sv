// Bound checker for kl_regs, from the specification's Cross-check, Two-rail error pair, First-mismatch
// record and count and Self-test sections: the comparator fault status, the pair's error state against
// STATUS.ERROR while the units' real events agree, the count's monotony and saturation, the self-test
// state of both units from the APB writes.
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
    input wire inj_qualified_a,
    input wire inj_qualified_b,
    input wire armed,
    input wire [37+ADDR_W+AUX_W-1:0] inj_mask_a,
    input wire [37+ADDR_W+AUX_W-1:0] inj_mask_b,
    input wire [COUNT_W-1:0] count_value,
    input wire [4:0] real_fields_a,
    input wire [4:0] real_fields_b,
    input wire [4:0] result_a_fields,
    input wire result_a_any,
    input wire [4:0] result_a_real,
    input wire [4:0] result_b_fields_n,
    input wire result_b_any_n,
    input wire [4:0] result_b_real_n,
    input wire inj_err,
    input wire status_error,
    input wire status_cmp_fault,
    input wire lockstep_error_p,
    input wire lockstep_error_n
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
  wire status_write = apb_write && (s_apb_paddr_word == KL_REG_STATUS[11:2]);
  wire clear_cmp_fault = status_write && s_apb_pwdata[KL_STATUS_CMP_FAULT_BIT];
  wire clear_error = status_write && s_apb_pwdata[KL_STATUS_ERROR_BIT];
  wire inject_write = apb_write && (s_apb_paddr_word == KL_REG_INJECT[11:2]);
  wire [6:0] write_index = s_apb_pwdata[KL_INJ_INDEX_LSB+:KL_INJ_INDEX_W];
  wire write_arm = s_apb_pwdata[KL_INJ_ARM_BIT];
  wire write_only_a = s_apb_pwdata[KL_INJ_ONLY_A_BIT];
  wire write_only_b = s_apb_pwdata[KL_INJ_ONLY_B_BIT];

  // Self-test state from the register writes: pending until applied or cancelled.
  logic model_pending_reg;
  logic [6:0] model_index_reg;
  logic model_only_a_reg;
  logic model_only_b_reg;
  wire model_applied = model_pending_reg && armed && !rst && (inj_qualified_a || inj_qualified_b);
  always_ff @(posedge clk) begin
    if (rst) begin
      model_pending_reg <= 1'b0;
      model_index_reg   <= 7'd0;
      model_only_a_reg  <= 1'b0;
      model_only_b_reg  <= 1'b0;
    end else if (inject_write && write_arm && (32'(write_index) < CMP_W)
        && !(write_only_a && write_only_b)) begin
      model_pending_reg <= 1'b1;
      model_index_reg   <= write_index;
      model_only_a_reg  <= write_only_a;
      model_only_b_reg  <= write_only_b;
    end else if ((inject_write && !write_arm) || model_applied) begin
      model_pending_reg <= 1'b0;
    end
  end

  // The last applied self-test was of one unit only, and which.
  logic after_only_a_reg;
  logic after_only_b_reg;
  always_ff @(posedge clk) begin
    after_only_a_reg <= !rst && model_applied && model_only_a_reg;
    after_only_b_reg <= !rst && model_applied && model_only_b_reg;
  end
  wire units_disagree = ((result_a_fields ~^ result_b_fields_n) != 5'b0) ||
      (result_a_any == result_b_any_n) || ((result_a_real ~^ result_b_real_n) != 5'b0);
  wire cmp_fault_now = units_disagree && !rst;
  wire cmp_fault_alarms = cmp_fault_now && (!(after_only_a_reg || after_only_b_reg) || inj_err);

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
      (inj_mask_a == ((model_pending_reg && !model_only_b_reg) ?
          (CMP_W'(1) << model_index_reg) : CMP_W'(0)))
      && (inj_mask_b == ((model_pending_reg && !model_only_a_reg) ?
          (CMP_W'(1) << model_index_reg) : CMP_W'(0))))
  else
    $error(
        "regs: inj_mask %h %h, expected pending %b index %0d only %b%b",
        inj_mask_a,
        inj_mask_b,
        model_pending_reg,
        model_index_reg,
        model_only_a_reg,
        model_only_b_reg
    );

  a_regs_cmp_fault_set :
  assert property (@(posedge clk) disable iff (!seen_reset_reg) cmp_fault_now |=> status_cmp_fault)
  else $error("regs: a disagreement of the units did not set STATUS.CMP_FAULT");

  a_regs_cmp_fault_error :
  assert property (@(posedge clk) disable iff (!seen_reset_reg) cmp_fault_alarms |=> status_error)
  else $error("regs: a comparator fault did not set STATUS.ERROR");

  a_regs_cmp_fault_sticky :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      (status_cmp_fault && !rst && !clear_cmp_fault) |=> status_cmp_fault)
  else $error("regs: STATUS.CMP_FAULT fell without a clearing write or reset");

  a_regs_cmp_fault_cause :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      (!status_cmp_fault && !cmp_fault_now) |=> !status_cmp_fault)
  else $error("regs: STATUS.CMP_FAULT rose without a disagreement of the units");

  // STATUS.ERROR takes its real events from unit A, the pair from unit B, with the
  // same clear and every other set term: the two error states stay equal while the
  // units' real events agree, and a clear with agreeing events makes them equal again.
  wire pair_error = lockstep_error_p == lockstep_error_n;
  wire real_events_agree = (|real_fields_a) == (|real_fields_b);
  wire pair_follows_status = rst || (real_events_agree && ((pair_error == status_error) || clear_error));

  a_regs_pair_is_error :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      pair_follows_status |=> (pair_error == status_error))
  else
    $error(
        "regs: pair %b%b disagrees with STATUS.ERROR %b",
        lockstep_error_p,
        lockstep_error_n,
        status_error
    );

  a_regs_pair_unit_b_event :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      (!rst && (|real_fields_b)) |=> pair_error)
  else $error("regs: a real event of unit B did not make the pair equal");

  a_regs_error_unit_a_event :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      (!rst && (|real_fields_a)) |=> status_error)
  else $error("regs: a real event of unit A did not set STATUS.ERROR");

  c_regs_count_saturated :
  cover property (@(posedge clk) count_value == COUNT_MAX);
  c_regs_cmp_fault_only_a :
  cover property (@(posedge clk) cmp_fault_now && after_only_a_reg);
  c_regs_cmp_fault_only_b :
  cover property (@(posedge clk) cmp_fault_now && after_only_b_reg);
  c_regs_cmp_fault_error :
  cover property (@(posedge clk) cmp_fault_alarms);
  c_regs_pair_equal :
  cover property (@(posedge clk) !rst && (lockstep_error_p == lockstep_error_n));
  c_regs_pair_cleared :
  cover property (@(posedge clk) disable iff (rst)
      (lockstep_error_p == lockstep_error_n) && clear_error ##1
      (lockstep_error_p != lockstep_error_n));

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
    .inj_qualified_a(inj_qualified_a),
    .inj_qualified_b(inj_qualified_b),
    .armed(armed),
    .inj_mask_a(inj_mask_a),
    .inj_mask_b(inj_mask_b),
    .count_value(count_reg),
    .real_fields_a(real_fields_a),
    .real_fields_b(real_fields_b),
    .result_a_fields(result_a_fields),
    .result_a_any(result_a_any),
    .result_a_real(result_a_real),
    .result_b_fields_n(result_b_fields_n),
    .result_b_any_n(result_b_any_n),
    .result_b_real_n(result_b_real_n),
    .inj_err(ctrl_reg[KL_CTRL_INJ_ERR_BIT]),
    .status_error(status_error_reg),
    .status_cmp_fault(status_cmp_fault_reg),
    .lockstep_error_p(lockstep_error_p),
    .lockstep_error_n(lockstep_error_n)
);
