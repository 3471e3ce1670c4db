// kite-lockstep top level: lockstep comparator for a primary and a delayed shadow
// core. Holds the parameter checks, the packing of both compared output vectors and
// their complements, and the delay line, compare unit and register instances.
module kite_lockstep #(
    parameter integer DELAY   = 2,
    parameter integer IN_W    = 35,
    parameter integer ADDR_W  = 30,
    parameter integer AUX_W   = 8,
    parameter integer COUNT_W = 16
) (
    input wire clk,
    input wire rst,

    // Core inputs: the primary's bundle of this cycle, the shadow's delayed copy.
    input  wire [IN_W-1:0] pri_in,
    output wire [IN_W-1:0] shd_in,

    // Primary core outputs.
    input wire              pri_req,
    input wire [ADDR_W-1:0] pri_addr,
    input wire [       3:0] pri_we,
    input wire [      31:0] pri_wdata,
    input wire [ AUX_W-1:0] pri_aux,

    // Shadow core outputs.
    input wire              shd_req,
    input wire [ADDR_W-1:0] shd_addr,
    input wire [       3:0] shd_we,
    input wire [      31:0] shd_wdata,
    input wire [ AUX_W-1:0] shd_aux,

    // Alarms: the interrupt level and its two-rail copy.
    output wire       mismatch,
    output wire [4:0] mismatch_fields,
    output wire       lockstep_error,
    output wire       lockstep_error_p,
    output wire       lockstep_error_n,

    // APB completer.
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr
);

  `include "kl_defs.vh"

  localparam integer CMP_W = KL_CMP_FIXED_W + ADDR_W + AUX_W;
  // The shadow is held in reset while its input line fills.
  localparam [IN_W-1:0] IN_RESET_VALUE = {{(IN_W - 1) {1'b0}}, 1'b1} << KL_IN_RESET_BIT;

  // Verilog-2005 has no elaboration-time error task: a broken rule instantiates
  // a module that does not exist, so every tool stops and names the rule.
  generate
    if (DELAY < KL_DELAY_MIN || DELAY > KL_DELAY_MAX) begin : g_bad_delay
      kite_lockstep_DELAY_out_of_range u_bad_param ();
    end
    if (IN_W < KL_IN_W_MIN || IN_W > KL_IN_W_MAX) begin : g_bad_in_w
      kite_lockstep_IN_W_out_of_range u_bad_param ();
    end
    if (ADDR_W < KL_ADDR_W_MIN || ADDR_W > KL_ADDR_W_MAX) begin : g_bad_addr_w
      kite_lockstep_ADDR_W_out_of_range u_bad_param ();
    end
    if (AUX_W < KL_AUX_W_MIN || AUX_W > KL_AUX_W_MAX) begin : g_bad_aux_w
      kite_lockstep_AUX_W_out_of_range u_bad_param ();
    end
    if (COUNT_W < KL_COUNT_W_MIN || COUNT_W > KL_COUNT_W_MAX) begin : g_bad_count_w
      kite_lockstep_COUNT_W_out_of_range u_bad_param ();
    end
  endgenerate

  wire [      CMP_W-1:0] pri_pack;
  wire [      CMP_W-1:0] pri_cmp;
  wire [      CMP_W-1:0] shd_cmp;
  wire [      CMP_W-1:0] pri_cmp_n;
  wire [      CMP_W-1:0] shd_cmp_n;
  wire [      CMP_W-1:0] inj_mask_a;
  wire [      CMP_W-1:0] inj_mask_b;
  wire                   compare_on;
  wire [KL_FIELDS_W-1:0] field_en;
  wire [KL_FIELDS_W-1:0] real_fields_a;
  wire [KL_FIELDS_W-1:0] test_fields_a;
  wire                   inj_qualified_a;
  wire [KL_FIELDS_W-1:0] result_a_fields;
  wire                   result_a_any;
  wire [KL_FIELDS_W-1:0] result_a_real;
  wire [KL_FIELDS_W-1:0] real_fields_b;
  wire [KL_FIELDS_W-1:0] result_b_real_n;
  wire [KL_FIELDS_W-1:0] test_fields_b;
  wire                   inj_qualified_b;
  wire [KL_FIELDS_W-1:0] result_b_fields_n;
  wire                   result_b_any_n;
  // The warm-up state is observed only by the bound checkers.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   armed;
  /* verilator lint_on UNUSEDSIGNAL */

  // Compared output vectors: request, address, enables, write data, auxiliary.
  assign pri_pack  = {pri_aux, pri_wdata, pri_we, pri_addr, pri_req};
  assign shd_cmp   = {shd_aux, shd_wdata, shd_we, shd_addr, shd_req};
  // Unit B compares the complements, made here outside it, so the two units share no net
  // inside their hierarchies.
  assign pri_cmp_n = ~pri_cmp;
  assign shd_cmp_n = ~shd_cmp;

  kl_delay_line #(
      .WIDTH(IN_W),
      .DEPTH(DELAY),
      .RESET_VALUE(IN_RESET_VALUE)
  ) u_in_delay (
      .clk (clk),
      .rst (rst),
      .din (pri_in),
      .dout(shd_in)
  );

  kl_delay_line #(
      .WIDTH(CMP_W),
      .DEPTH(DELAY),
      .RESET_VALUE({CMP_W{1'b0}})
  ) u_out_delay (
      .clk (clk),
      .rst (rst),
      .din (pri_pack),
      .dout(pri_cmp)
  );

  kl_unit_a #(
      .ADDR_W(ADDR_W),
      .AUX_W (AUX_W)
  ) u_unit_a (
      .clk(clk),
      .rst(rst),
      .compare_on(compare_on),
      .field_en(field_en),
      .pri_cmp(pri_cmp),
      .shd_cmp(shd_cmp),
      .inj_mask(inj_mask_a),
      .real_enabled(real_fields_a),
      .test_enabled(test_fields_a),
      .inj_qualified(inj_qualified_a),
      .result_fields(result_a_fields),
      .result_any(result_a_any),
      .result_real(result_a_real)
  );

  kl_unit_b #(
      .ADDR_W(ADDR_W),
      .AUX_W (AUX_W)
  ) u_unit_b (
      .clk(clk),
      .rst(rst),
      .compare_on(compare_on),
      .field_en(field_en),
      .pri_cmp_n(pri_cmp_n),
      .shd_cmp_n(shd_cmp_n),
      .inj_mask(inj_mask_b),
      .real_enabled(real_fields_b),
      .test_enabled(test_fields_b),
      .inj_qualified(inj_qualified_b),
      .result_fields_n(result_b_fields_n),
      .result_any_n(result_b_any_n),
      .result_real_n(result_b_real_n)
  );

  kl_regs #(
      .DELAY  (DELAY),
      .ADDR_W (ADDR_W),
      .AUX_W  (AUX_W),
      .COUNT_W(COUNT_W)
  ) u_regs (
      .clk(clk),
      .rst(rst),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .real_fields_a(real_fields_a),
      .test_fields_a(test_fields_a),
      .inj_qualified_a(inj_qualified_a),
      .result_a_fields(result_a_fields),
      .result_a_any(result_a_any),
      .result_a_real(result_a_real),
      .real_fields_b(real_fields_b),
      .test_fields_b(test_fields_b),
      .inj_qualified_b(inj_qualified_b),
      .result_b_fields_n(result_b_fields_n),
      .result_b_any_n(result_b_any_n),
      .result_b_real_n(result_b_real_n),
      .cmp_pri_req(pri_cmp[KL_CMP_REQ_BIT]),
      .cmp_shd_req(shd_cmp[KL_CMP_REQ_BIT]),
      .cmp_pri_addr(pri_cmp[KL_CMP_ADDR_LSB+:ADDR_W]),
      .cmp_shd_addr(shd_cmp[KL_CMP_ADDR_LSB+:ADDR_W]),
      .compare_on(compare_on),
      .field_en(field_en),
      .inj_mask_a(inj_mask_a),
      .inj_mask_b(inj_mask_b),
      .armed(armed),
      .mismatch(mismatch),
      .mismatch_fields(mismatch_fields),
      .lockstep_error(lockstep_error),
      .lockstep_error_p(lockstep_error_p),
      .lockstep_error_n(lockstep_error_n)
  );

endmodule
