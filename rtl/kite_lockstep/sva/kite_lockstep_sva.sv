// Bound checker for kite_lockstep, from the specification's Delay lines, Compare groups,
// Redundant compare, Detection and Registers sections. Models the delayed primary, the warm-up,
// CTRL and both units' results from the ports; checks the units' agreement and the two-rail pair.
module kite_lockstep_sva #(
    parameter integer DELAY  = 2,
    parameter integer IN_W   = 35,
    parameter integer ADDR_W = 30,
    parameter integer AUX_W  = 8
) (
    input wire clk,
    input wire rst,
    input wire [IN_W-1:0] pri_in,
    input wire [IN_W-1:0] shd_in,
    input wire pri_req,
    input wire [ADDR_W-1:0] pri_addr,
    input wire [3:0] pri_we,
    input wire [31:0] pri_wdata,
    input wire [AUX_W-1:0] pri_aux,
    input wire shd_req,
    input wire [ADDR_W-1:0] shd_addr,
    input wire [3:0] shd_we,
    input wire [31:0] shd_wdata,
    input wire [AUX_W-1:0] shd_aux,
    input wire mismatch,
    input wire [4:0] mismatch_fields,
    input wire lockstep_error,
    input wire lockstep_error_p,
    input wire lockstep_error_n,
    input wire s_apb_psel,
    input wire s_apb_penable,
    input wire s_apb_pwrite,
    input wire [9:0] s_apb_paddr_word,
    input wire [31:0] s_apb_pwdata,
    input wire [31:0] s_apb_prdata,
    input wire s_apb_pready,
    input wire s_apb_pslverr,
    input wire [37+ADDR_W+AUX_W-1:0] inj_mask_a,
    input wire [37+ADDR_W+AUX_W-1:0] inj_mask_b,
    input wire [4:0] result_a_fields,
    input wire result_a_any,
    input wire [4:0] result_a_real,
    input wire [4:0] result_b_fields_n,
    input wire result_b_any_n,
    input wire [4:0] result_b_real_n
);
  `include "kl_defs.vh"

  localparam integer CMP_W = KL_CMP_FIXED_W + ADDR_W + AUX_W;
  localparam integer WE_LSB = KL_CMP_ADDR_LSB + ADDR_W;
  localparam integer WDATA_LSB = WE_LSB + KL_WE_W;
  localparam integer AUX_LSB = WDATA_LSB + KL_WDATA_W;
  localparam integer HIST_DEPTH = KL_DELAY_MAX;
  // Highest register select of the map; every select above it is unmapped.
  localparam logic [9:0] SEL_LAST = KL_REG_CHECK[11:2];

  // Simulation-only checker state: the models are valid from the first reset edge, so this
  // one flag needs a known power-up value; the design's own state never relies on one.
  /* verilator lint_off PROCASSINIT */
  logic seen_reset_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk) if (rst) seen_reset_reg <= 1'b1;

  // Cycles since the last reset edge, saturating above DELAY.
  logic [2:0] since_reset_reg;
  always_ff @(posedge clk) begin
    if (rst) since_reset_reg <= 3'd0;
    else if (since_reset_reg <= 3'(DELAY)) since_reset_reg <= since_reset_reg + 3'd1;
  end
  logic model_armed;
  generate
    if (DELAY == 0) begin : g_armed_always
      assign model_armed = 1'b1;
    end else begin : g_armed_after_delay
      assign model_armed = since_reset_reg >= 3'(DELAY);
    end
  endgenerate

  // CTRL as written through the register port.
  logic [KL_CTRL_W-1:0] model_ctrl_reg;
  wire apb_access = s_apb_psel && s_apb_penable;
  wire [9:0] apb_sel = s_apb_paddr_word;
  wire apb_write = apb_access && s_apb_pwrite;
  always_ff @(posedge clk) begin
    if (rst) model_ctrl_reg <= KL_CTRL_RESET;
    else if (apb_write && apb_sel == KL_REG_CTRL[11:2]) model_ctrl_reg <= s_apb_pwdata[2:0];
  end
  wire clear_error_write = apb_write && (apb_sel == KL_REG_STATUS[11:2])
      && s_apb_pwdata[KL_STATUS_ERROR_BIT];

  // The primary's outputs of the last HIST_DEPTH cycles, taken from its ports.
  wire [CMP_W-1:0] pri_now = {pri_aux, pri_wdata, pri_we, pri_addr, pri_req};
  wire [CMP_W-1:0] shd_now = {shd_aux, shd_wdata, shd_we, shd_addr, shd_req};
  logic [CMP_W-1:0] pri_hist[HIST_DEPTH];
  always_ff @(posedge clk) begin
    pri_hist[0] <= pri_now;
    for (int stage = 1; stage < HIST_DEPTH; stage++) pri_hist[stage] <= pri_hist[stage-1];
  end
  logic [CMP_W-1:0] model_pri;
  generate
    if (DELAY == 0) begin : g_pri_now
      assign model_pri = pri_now;
    end else begin : g_pri_hist
      assign model_pri = pri_hist[DELAY-1];
    end
  endgenerate

  // Qualified differing fields of the primary's and the shadow's vectors.
  function automatic logic [4:0] diff_fields(input logic [CMP_W-1:0] pri_side,
                                             input logic [CMP_W-1:0] shd_side, input logic req_both,
                                             input logic write_both);
    diff_fields[KL_FIELD_REQ] = pri_side[0] != shd_side[0];
    diff_fields[KL_FIELD_ADDR] = req_both && (pri_side[ADDR_W:1] != shd_side[ADDR_W:1]);
    diff_fields[KL_FIELD_WE] = req_both && (pri_side[WE_LSB+:4] != shd_side[WE_LSB+:4]);
    diff_fields[KL_FIELD_WDATA] = write_both && (pri_side[WDATA_LSB+:32] != shd_side[WDATA_LSB+:32]);
    diff_fields[KL_FIELD_AUX] = pri_side[CMP_W-1:AUX_LSB] != shd_side[CMP_W-1:AUX_LSB];
  endfunction

  function automatic logic [4:0] field_of_mask(input logic [CMP_W-1:0] mask);
    field_of_mask[KL_FIELD_REQ] = mask[0];
    field_of_mask[KL_FIELD_ADDR] = |mask[ADDR_W:1];
    field_of_mask[KL_FIELD_WE] = |mask[WE_LSB+:4];
    field_of_mask[KL_FIELD_WDATA] = |mask[WDATA_LSB+:32];
    field_of_mask[KL_FIELD_AUX] = |mask[CMP_W-1:AUX_LSB];
  endfunction

  wire [4:0] model_en = {
    model_ctrl_reg[KL_CTRL_AUX_EN_BIT], {4{model_ctrl_reg[KL_CTRL_MEM_EN_BIT]}}
  };
  wire model_on = model_armed && !rst;
  // Qualification from the un-inverted primary and the shadow.
  wire req_both = model_pri[0] && shd_now[0];
  wire write_both = req_both && (model_pri[WE_LSB+:4] != 4'b0) && (shd_now[WE_LSB+:4] != 4'b0);
  wire [4:0] model_real = diff_fields(model_pri, shd_now, req_both, write_both) & model_en;
  wire [4:0] model_test_a = diff_fields(
      model_pri ^ inj_mask_a, shd_now, req_both, write_both
  ) & model_en;
  wire [4:0] model_test_b = diff_fields(
      model_pri ^ inj_mask_b, shd_now, req_both, write_both
  ) & model_en;
  // A pending self-test's field shows in the test fields only in a cycle that compares it.
  wire [4:0] inj_field = field_of_mask(inj_mask_a | inj_mask_b);
  wire [4:0] qualified_now = {1'b1, write_both, req_both, req_both, 1'b1};
  wire [4:0] expected_fields = model_on ? (model_real | model_test_a) : 5'b0;
  wire [4:0] expected_fields_b = model_on ? (model_real | model_test_b) : 5'b0;
  wire model_real_event = model_on && (model_real != 5'b0);
  wire model_inj_event = model_on && (((model_test_a | model_test_b) & inj_field) != 5'b0);
  // A self-test of one unit only: exactly one of the two masks is set.
  wire model_single_applied = model_on && ((inj_mask_a == '0) != (inj_mask_b == '0))
      && ((inj_field & qualified_now) != 5'b0);

  logic [4:0] expected_fields_reg;
  logic [4:0] expected_fields_b_reg;
  logic [4:0] expected_real_reg;
  logic single_applied_reg;
  always_ff @(posedge clk) begin
    expected_fields_reg <= expected_fields;
    expected_fields_b_reg <= expected_fields_b;
    expected_real_reg <= model_on ? model_real : 5'b0;
    single_applied_reg <= !rst && model_single_applied;
  end

  // Cross-check of the two registered results, as the specification defines a disagreement.
  wire units_disagree = ((result_a_fields ~^ result_b_fields_n) != 5'b0) ||
      (result_a_any == result_b_any_n) || ((result_a_real ~^ result_b_real_n) != 5'b0);
  wire model_cmp_fault = units_disagree && !rst;
  wire model_error_cause = model_real_event ||
      (model_inj_event && model_ctrl_reg[KL_CTRL_INJ_ERR_BIT]) ||
      (model_cmp_fault && (!single_applied_reg || model_ctrl_reg[KL_CTRL_INJ_ERR_BIT]));

  a_lockstep_no_alarm_without_cause :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      ((mismatch_fields & ~expected_fields_reg) == 5'b0) && (mismatch == (mismatch_fields != 5'b0)))
  else
    $error(
        "lockstep: mismatch %b fields %b without cause (expected %b)",
        mismatch,
        mismatch_fields,
        expected_fields_reg
    );

  a_lockstep_no_miss :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      (expected_fields_reg & ~mismatch_fields) == 5'b0)
  else
    $error(
        "lockstep: qualified difference %b missed (mismatch_fields %b)",
        expected_fields_reg,
        mismatch_fields
    );

  a_lockstep_no_alarm_before_delay :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      (since_reset_reg <= 3'(DELAY)) |-> !mismatch && !lockstep_error)
  else
    $error(
        "lockstep: alarm %b %b in cycle %0d after reset", mismatch, lockstep_error, since_reset_reg
    );

  a_lockstep_error_sticky :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      (lockstep_error && !rst && !clear_error_write) |=> lockstep_error)
  else $error("lockstep: lockstep_error fell without a clearing write or reset");

  a_lockstep_error_cause :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      (!lockstep_error && !model_error_cause) |=> !lockstep_error)
  else $error("lockstep: lockstep_error rose without a real or configured injected event");

  a_lockstep_error_set :
  assert property (@(posedge clk) disable iff (!seen_reset_reg) model_error_cause |=> lockstep_error)
  else $error("lockstep: an event did not set lockstep_error");

  a_lockstep_inj_mask_onehot0 :
  assert property (@(posedge clk) disable iff (!seen_reset_reg) $onehot0(
      inj_mask_a
  ) && $onehot0(
      inj_mask_b
  ) && ((inj_mask_a == '0) || (inj_mask_b == '0) || (inj_mask_a == inj_mask_b)))
  else $error("lockstep: self-test masks %h %h not one bit of one index", inj_mask_a, inj_mask_b);

  a_lockstep_unit_b_result :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      (~result_b_fields_n == expected_fields_b_reg)
      && (result_b_any_n == (expected_fields_b_reg == 5'b0)))
  else
    $error(
        "lockstep: unit B result %b (active low), expected fields %b",
        result_b_fields_n,
        expected_fields_b_reg
    );

  a_lockstep_real_results :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      (result_a_real == expected_real_reg) && (~result_b_real_n == expected_real_reg))
  else
    $error(
        "lockstep: real results A %b B %b (active low), expected %b",
        result_a_real,
        result_b_real_n,
        expected_real_reg
    );

  a_lockstep_units_agree :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      units_disagree |-> single_applied_reg)
  else
    $error(
        "lockstep: units disagree (A %b, B %b active low) without a single-unit self-test",
        result_a_fields,
        result_b_fields_n
    );

  a_lockstep_pair_complement :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      (lockstep_error_p != lockstep_error_n) == !lockstep_error)
  else
    $error(
        "lockstep: pair %b%b with lockstep_error %b",
        lockstep_error_p,
        lockstep_error_n,
        lockstep_error
    );

  a_lockstep_pair_alternates :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      !rst |=> (lockstep_error_p == !$past(
      lockstep_error_p
  )))
  else $error("lockstep: lockstep_error_p did not invert at an edge out of reset");

  a_lockstep_pair_reset :
  assert property (@(posedge clk) rst |=> !lockstep_error_p && lockstep_error_n)
  else $error("lockstep: pair %b%b after a reset edge", lockstep_error_p, lockstep_error_n);

  a_lockstep_apb_pready :
  assert property (@(posedge clk) disable iff (!seen_reset_reg) s_apb_pready)
  else $error("lockstep: s_apb_pready low");

  a_lockstep_apb_pslverr :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      s_apb_pslverr == (apb_access && (apb_sel > SEL_LAST)))
  else $error("lockstep: s_apb_pslverr %b at select %h", s_apb_pslverr, apb_sel);

  a_lockstep_apb_prdata_idle :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      !(apb_access && !s_apb_pwrite) |-> (s_apb_prdata == 32'd0))
  else $error("lockstep: s_apb_prdata %h outside a read access phase", s_apb_prdata);

  generate
    if (DELAY == 0) begin : g_shd_in_wire
      a_lockstep_shd_in_wire :
      assert property (@(posedge clk) shd_in == pri_in)
      else $error("lockstep: shd_in differs from pri_in at DELAY 0");
    end else begin : g_shd_in_delayed
      a_lockstep_shd_in_delayed :
      assert property (@(posedge clk) disable iff (!seen_reset_reg)
          (since_reset_reg >= 3'(DELAY)) |-> (shd_in == $past(
          pri_in, DELAY
      )))
      else $error("lockstep: shd_in is not pri_in of %0d cycles earlier", DELAY);

      a_lockstep_shd_in_reset :
      assert property (@(posedge clk) disable iff (!seen_reset_reg)
          (since_reset_reg < 3'(DELAY)) |-> shd_in[KL_IN_RESET_BIT])
      else $error("lockstep: shadow core out of reset while its input line fills");
    end
  endgenerate

  // Qualified differences per field, and a write of both cores with every field equal.
  wire [4:0] model_diff = model_on ? model_real : 5'b0;
  wire model_equal_write = model_on && write_both && (inj_mask_a == '0) && (inj_mask_b == '0)
      && (model_pri == shd_now);

  c_lockstep_real_event :
  cover property (@(posedge clk) model_real_event);
  c_lockstep_inj_event :
  cover property (@(posedge clk) model_inj_event);
  c_lockstep_equal_write :
  cover property (@(posedge clk) model_equal_write);
  c_lockstep_diff_req :
  cover property (@(posedge clk) model_diff[KL_FIELD_REQ]);
  c_lockstep_diff_addr :
  cover property (@(posedge clk) model_diff[KL_FIELD_ADDR]);
  c_lockstep_diff_we :
  cover property (@(posedge clk) model_diff[KL_FIELD_WE]);
  c_lockstep_diff_wdata :
  cover property (@(posedge clk) model_diff[KL_FIELD_WDATA]);
  c_lockstep_diff_aux :
  cover property (@(posedge clk) model_diff[KL_FIELD_AUX]);

endmodule

bind kite_lockstep kite_lockstep_sva #(
    .DELAY (DELAY),
    .IN_W  (IN_W),
    .ADDR_W(ADDR_W),
    .AUX_W (AUX_W)
) u_kite_lockstep_sva (
    .clk(clk),
    .rst(rst),
    .pri_in(pri_in),
    .shd_in(shd_in),
    .pri_req(pri_req),
    .pri_addr(pri_addr),
    .pri_we(pri_we),
    .pri_wdata(pri_wdata),
    .pri_aux(pri_aux),
    .shd_req(shd_req),
    .shd_addr(shd_addr),
    .shd_we(shd_we),
    .shd_wdata(shd_wdata),
    .shd_aux(shd_aux),
    .mismatch(mismatch),
    .mismatch_fields(mismatch_fields),
    .lockstep_error(lockstep_error),
    .lockstep_error_p(lockstep_error_p),
    .lockstep_error_n(lockstep_error_n),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite(s_apb_pwrite),
    .s_apb_paddr_word(s_apb_paddr[11:2]),
    .s_apb_pwdata(s_apb_pwdata),
    .s_apb_prdata(s_apb_prdata),
    .s_apb_pready(s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .inj_mask_a(inj_mask_a),
    .inj_mask_b(inj_mask_b),
    .result_a_fields(result_a_fields),
    .result_a_any(result_a_any),
    .result_a_real(result_a_real),
    .result_b_fields_n(result_b_fields_n),
    .result_b_any_n(result_b_any_n),
    .result_b_real_n(result_b_real_n)
);
