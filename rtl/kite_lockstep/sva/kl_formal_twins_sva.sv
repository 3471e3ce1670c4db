// Concurrent twins of the kite-lockstep formal properties (kite-lockstep lockstep comparator:
// specification, "Verification plan of release 1.0"), one per proof, with the same models of
// the warm-up, CTRL and the compare rules as the proof harness; bound into kite_lockstep in
// every simulation. Mapping: formal/kite_lockstep/proofs.txt.
module kl_formal_twins_sva #(
    parameter integer DELAY  = 2,
    parameter integer ADDR_W = 30,
    parameter integer AUX_W  = 8
) (
    input wire clk,
    input wire rst,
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
    input wire [9:0] apb_word,
    input wire [2:0] ctrl_wdata,
    input wire prdata_cmp_fault,
    input wire [36+ADDR_W+AUX_W:0] pri_cmp,
    input wire [36+ADDR_W+AUX_W:0] inj_mask_a,
    input wire [36+ADDR_W+AUX_W:0] inj_mask_b,
    input wire [4:0] field_en,
    input wire armed,
    input wire [4:0] result_a_fields,
    input wire result_a_any,
    input wire [4:0] result_a_real,
    input wire [4:0] result_b_fields_n,
    input wire result_b_any_n,
    input wire [4:0] result_b_real_n
);
  localparam integer CMP_W = 37 + ADDR_W + AUX_W;
  localparam integer WE_LSB = ADDR_W + 1;
  localparam integer WDATA_LSB = ADDR_W + 5;
  localparam integer AUX_LSB = ADDR_W + 37;
  localparam [1:0] WARM_END = 2'(DELAY);

  // Simulation-only checker state: valid from the first reset edge, so this one flag needs a
  // known power-up value; the design's own state never relies on one.
  /* verilator lint_off PROCASSINIT */
  logic seen_reset_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk) if (rst) seen_reset_reg <= 1'b1;

  // Compare start: the warm-up counter.
  logic [1:0] warm_reg;
  always_ff @(posedge clk) begin
    if (rst) warm_reg <= 2'd0;
    else if (warm_reg != WARM_END) warm_reg <= warm_reg + 2'd1;
  end
  wire armed_model = warm_reg == WARM_END;

  // Registers: CTRL and the reads of STATUS (the word offset, CTRL's bits and STATUS.CMP_FAULT's
  // read-data bit come in alone).
  wire apb_access = s_apb_psel && s_apb_penable;
  wire ctrl_write = apb_access && s_apb_pwrite && apb_word == 10'h002;
  wire status_read = apb_access && !s_apb_pwrite && apb_word == 10'h003;
  logic [2:0] ctrl_reg;
  always_ff @(posedge clk) begin
    if (rst) ctrl_reg <= 3'b011;
    else if (ctrl_write) ctrl_reg <= ctrl_wdata;
  end
  wire [4:0] enables = {ctrl_reg[1], {4{ctrl_reg[0]}}};

  // Compare groups.
  wire p_req = pri_cmp[0];
  wire [ADDR_W-1:0] p_addr = pri_cmp[ADDR_W:1];
  wire [3:0] p_we = pri_cmp[WE_LSB+:4];
  wire [31:0] p_wdata = pri_cmp[WDATA_LSB+:32];
  wire [AUX_W-1:0] p_aux = pri_cmp[AUX_LSB+:AUX_W];
  wire both_req = p_req && shd_req;
  wire both_write = both_req && p_we != 4'd0 && shd_we != 4'd0;
  wire [4:0] diff_fields = {
    p_aux != shd_aux,
    both_write && p_wdata != shd_wdata,
    both_req && p_we != shd_we,
    both_req && p_addr != shd_addr,
    p_req != shd_req
  };
  wire compared = armed_model && !rst;
  wire [4:0] real_enabled = compared ? diff_fields & enables : 5'd0;

  // Self-test state seen through the masks.
  wire [CMP_W-1:0] mask_any = inj_mask_a | inj_mask_b;
  wire pending = mask_any != {CMP_W{1'b0}};
  wire single = (inj_mask_a == {CMP_W{1'b0}}) != (inj_mask_b == {CMP_W{1'b0}});
  wire chosen_qualified = mask_any[0] || mask_any[AUX_LSB+:AUX_W] != {AUX_W{1'b0}} ||
      (both_req && (mask_any[ADDR_W:1] != {ADDR_W{1'b0}} || mask_any[WE_LSB+:4] != 4'd0)) ||
      (both_write && mask_any[WDATA_LSB+:32] != 32'd0);
  wire single_applied = pending && single && compared && chosen_qualified;
  logic single_applied_reg;
  always_ff @(posedge clk) single_applied_reg <= single_applied;

  // Cross-check.
  wire disagree = (result_a_fields ^ result_b_fields_n) != 5'h1F || result_a_any == result_b_any_n ||
      (result_a_real ^ result_b_real_n) != 5'h1F;

  a_twin_pair_complement :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      (lockstep_error_p != lockstep_error_n) == !lockstep_error);
  a_twin_pair_reset :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      rst |=> !lockstep_error_p && lockstep_error_n);
  a_twin_pair_toggle :
  assert property (@(posedge clk) disable iff (!seen_reset_reg) !rst |=> lockstep_error_p != $past(
      lockstep_error_p
  ));
  a_twin_armed :
  assert property (@(posedge clk) disable iff (!seen_reset_reg) armed == armed_model);
  a_twin_field_en :
  assert property (@(posedge clk) disable iff (!seen_reset_reg) field_en == enables);
  a_twin_cmp_fault :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      !rst && disagree ##1 status_read |-> prdata_cmp_fault);
  a_twin_cmp_fault_error :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      !rst && disagree && !(single_applied_reg && !ctrl_reg[2]) |=> lockstep_error);
  a_twin_equal_quiet :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      !pending && real_enabled == 5'd0 |=> !mismatch && mismatch_fields == 5'd0 && !disagree);
  a_twin_diff_flagged :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      compared && !pending && real_enabled != 5'd0
      |=> mismatch && mismatch_fields == $past(
      real_enabled
  ));
  a_twin_units_agree :
  assert property (@(posedge clk) disable iff (!seen_reset_reg) !single_applied_reg |-> !disagree);

endmodule

bind kite_lockstep kl_formal_twins_sva #(
    .DELAY (DELAY),
    .ADDR_W(ADDR_W),
    .AUX_W (AUX_W)
) u_kl_formal_twins_sva (
    .clk(clk),
    .rst(rst),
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
    .apb_word(s_apb_paddr[11:2]),
    .ctrl_wdata(s_apb_pwdata[2:0]),
    .prdata_cmp_fault(s_apb_prdata[3]),
    .pri_cmp(pri_cmp),
    .inj_mask_a(inj_mask_a),
    .inj_mask_b(inj_mask_b),
    .field_en(field_en),
    .armed(armed),
    .result_a_fields(result_a_fields),
    .result_a_any(result_a_any),
    .result_a_real(result_a_real),
    .result_b_fields_n(result_b_fields_n),
    .result_b_any_n(result_b_any_n),
    .result_b_real_n(result_b_real_n)
);
