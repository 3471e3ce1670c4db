// Formal harness for the whole of kite_lockstep (kite-lockstep lockstep comparator:
// specification, "Verification plan of release 1.0"). Every input is free; the design starts in
// any state and checks start at the first reset edge. The warm-up, CTRL and the compare rules
// are harness models written from sections "Compare start", "Compare groups" and "Registers";
// the block's nets named in section "Unit interfaces" are read by name. FREE_B marks the run
// whose unit-B result nets are cut (a faulty unit): only the comparator-fault rule holds there.
module kite_lockstep_props #(
    parameter integer DELAY  = 2,
    parameter integer IN_W   = 35,
    parameter integer ADDR_W = 30,
    parameter integer AUX_W  = 8,
    parameter integer FREE_B = 0
) (
    input wire clk,
    input wire rst,
    input wire [IN_W-1:0] pri_in,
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
    input wire s_apb_psel,
    input wire s_apb_penable,
    input wire s_apb_pwrite,
    input wire [11:0] s_apb_paddr,
    input wire [31:0] s_apb_pwdata
);
  localparam integer CMP_W = 37 + ADDR_W + AUX_W;
  localparam integer WE_LSB = ADDR_W + 1;
  localparam integer WDATA_LSB = ADDR_W + 5;
  localparam integer AUX_LSB = ADDR_W + 37;
  localparam [1:0] WARM_END = DELAY;

  wire [IN_W-1:0] shd_in;
  wire mismatch;
  wire [4:0] mismatch_fields;
  wire lockstep_error;
  wire lockstep_error_p;
  wire lockstep_error_n;
  wire [31:0] s_apb_prdata;
  wire s_apb_pready;
  wire s_apb_pslverr;

  kite_lockstep #(
      .DELAY (DELAY),
      .IN_W  (IN_W),
      .ADDR_W(ADDR_W),
      .AUX_W (AUX_W)
  ) u_dut (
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
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr)
  );

  // Nets of the block, by the names of section "Unit interfaces".
  wire [CMP_W-1:0] pri_cmp = u_dut.pri_cmp;
  wire [CMP_W-1:0] inj_mask_a = u_dut.inj_mask_a;
  wire [CMP_W-1:0] inj_mask_b = u_dut.inj_mask_b;
  wire [4:0] field_en = u_dut.field_en;
  wire armed = u_dut.armed;
  wire [4:0] result_a_fields = u_dut.result_a_fields;
  wire result_a_any = u_dut.result_a_any;
  wire [4:0] result_a_real = u_dut.result_a_real;
  wire [4:0] result_b_fields_n = u_dut.result_b_fields_n;
  wire result_b_any_n = u_dut.result_b_any_n;
  wire [4:0] result_b_real_n = u_dut.result_b_real_n;

  // Checks start at the first reset edge; this harness flag and its one-cycle copy alone have a
  // power-up value.
  reg seen_reset_reg = 1'b0;
  always @(posedge clk) if (rst) seen_reset_reg <= 1'b1;

  // Compare start: the warm-up counter, reset to 0, counts rst-low cycles up to DELAY.
  reg [1:0] warm_reg;
  always @(posedge clk) begin
    if (rst) warm_reg <= 2'd0;
    else if (warm_reg != WARM_END) warm_reg <= warm_reg + 2'd1;
  end
  wire armed_model = warm_reg == WARM_END;

  // Registers: CTRL, reset 0x3, written at the edge ending a write access to 0x08.
  wire apb_access = s_apb_psel && s_apb_penable;
  wire ctrl_write = apb_access && s_apb_pwrite && s_apb_paddr[11:2] == 10'h002;
  wire status_read = apb_access && !s_apb_pwrite && s_apb_paddr[11:2] == 10'h003;
  reg [2:0] ctrl_reg;
  always @(posedge clk) begin
    if (rst) ctrl_reg <= 3'b011;
    else if (ctrl_write) ctrl_reg <= s_apb_pwdata[2:0];
  end
  wire [4:0] enables = {ctrl_reg[1], {4{ctrl_reg[0]}}};

  // Compare groups on the packed vectors: the delayed primary and the shadow of this cycle.
  wire [CMP_W-1:0] shd_cmp = {shd_aux, shd_wdata, shd_we, shd_addr, shd_req};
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

  // Self-test: pending is a mask set; the chosen bit's field and whether it is compared.
  wire [CMP_W-1:0] mask_any = inj_mask_a | inj_mask_b;
  wire pending = mask_any != {CMP_W{1'b0}};
  wire single = (inj_mask_a == {CMP_W{1'b0}}) != (inj_mask_b == {CMP_W{1'b0}});
  wire chosen_qualified = mask_any[0] || mask_any[AUX_LSB+:AUX_W] != {AUX_W{1'b0}} ||
      (both_req && (mask_any[ADDR_W:1] != {ADDR_W{1'b0}} || mask_any[WE_LSB+:4] != 4'd0)) ||
      (both_write && mask_any[WDATA_LSB+:32] != 32'd0);
  wire single_applied = pending && single && compared && chosen_qualified;

  // Cross-check: a result bit equal to its active-low twin.
  wire disagree = (result_a_fields ^ result_b_fields_n) != 5'h1F || result_a_any == result_b_any_n ||
      (result_a_real ^ result_b_real_n) != 5'h1F;

  // The cycle before, for checks of the cycle after.
  reg prev_valid_reg = 1'b0;
  reg prev_rst_reg;
  reg prev_equal_reg;
  reg prev_differs_reg;
  reg [4:0] prev_real_reg;
  reg prev_disagree_reg;
  reg prev_fault_quiet_reg;
  reg single_applied_reg;
  reg prev_p_reg;
  reg prev_error_reg;
  always @(posedge clk) begin
    prev_valid_reg <= seen_reset_reg;
    prev_rst_reg <= rst;
    prev_equal_reg <= !pending && real_enabled == 5'd0;
    prev_differs_reg <= compared && !pending && real_enabled != 5'd0;
    prev_real_reg <= real_enabled;
    prev_disagree_reg <= !rst && disagree;
    prev_fault_quiet_reg <= single_applied_reg && !ctrl_reg[2];
    single_applied_reg <= single_applied;
    prev_p_reg <= lockstep_error_p;
    prev_error_reg <= lockstep_error;
  end
  wire agree = !disagree;

  always @* begin
    if (seen_reset_reg) begin
      // Two-rail pair: complementary exactly while STATUS.ERROR is clear.
      f_pair_complement : assert ((lockstep_error_p != lockstep_error_n) == !lockstep_error);
      // The warm-up counter and CTRL's group enables as specified.
      f_armed : assert (armed == armed_model);
      f_field_en : assert (field_en == enables);
    end
    if (prev_valid_reg) begin
      // Two-rail pair: (0, 1) after an edge with rst high, the true rail inverting otherwise.
      if (prev_rst_reg)
        f_pair_reset :
        assert (!lockstep_error_p && lockstep_error_n);
        else f_pair_toggle : assert (lockstep_error_p == !prev_p_reg);
      // A disagreement raises the comparator fault and, unless injected with INJ_ERR clear, the
      // error.
      if (prev_disagree_reg && status_read) f_cmp_fault : assert (s_apb_prdata[3]);
      if (prev_disagree_reg && !prev_fault_quiet_reg) f_cmp_fault_error : assert (lockstep_error);
      if (FREE_B == 0) begin
        // Equal outputs, no alarm, and the units agree.
        if (prev_equal_reg) f_equal_quiet : assert (!mismatch && mismatch_fields == 5'd0 && agree);
        // A difference is flagged with exactly its fields.
        if (prev_differs_reg)
          f_diff_flagged : assert (mismatch && mismatch_fields == prev_real_reg);
      end
    end
    // The units agree unless the cycle before applied a self-test of one unit only.
    if (FREE_B == 0 && seen_reset_reg && !single_applied_reg) f_units_agree : assert (agree);
  end

  // Cover runs: each property's condition reached.
  always @* begin
    if (prev_valid_reg) begin
      c_f_equal_write : cover (prev_equal_reg && !prev_rst_reg && both_write);
      c_f_diff_req : cover (prev_differs_reg && prev_real_reg[0]);
      c_f_diff_addr : cover (prev_differs_reg && prev_real_reg[1]);
      c_f_diff_we : cover (prev_differs_reg && prev_real_reg[2]);
      c_f_diff_wdata : cover (prev_differs_reg && prev_real_reg[3]);
      c_f_diff_aux : cover (prev_differs_reg && prev_real_reg[4]);
      c_f_cmp_fault_quiet : cover (prev_disagree_reg && prev_fault_quiet_reg && !lockstep_error);
      c_f_cmp_fault_error : cover (prev_disagree_reg && status_read && lockstep_error);
      c_f_pair_equal : cover (lockstep_error_p == lockstep_error_n);
      c_f_pair_cleared :
      cover (prev_error_reg && !prev_rst_reg && lockstep_error_p != lockstep_error_n);
    end
  end

endmodule
