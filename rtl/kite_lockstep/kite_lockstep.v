// kite-lockstep top level: lockstep comparator for a primary and a delayed shadow
// core. Holds the parameter checks, the packing of both compared output vectors
// and the input delay line, output delay line, compare and register instances.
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

    // Alarms.
    output wire       mismatch,
    output wire [4:0] mismatch_fields,
    output wire       lockstep_error,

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
  wire [      CMP_W-1:0] inj_mask;
  wire [KL_FIELDS_W-1:0] real_fields;
  wire [KL_FIELDS_W-1:0] test_fields;
  wire                   inj_qualified;
  // The warm-up state is observed only by the bound checkers.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   armed;
  /* verilator lint_on UNUSEDSIGNAL */

  // Compared output vectors: request, address, enables, write data, auxiliary.
  assign pri_pack = {pri_aux, pri_wdata, pri_we, pri_addr, pri_req};
  assign shd_cmp  = {shd_aux, shd_wdata, shd_we, shd_addr, shd_req};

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

  kl_compare #(
      .ADDR_W(ADDR_W),
      .AUX_W (AUX_W)
  ) u_compare (
      .pri_cmp(pri_cmp),
      .shd_cmp(shd_cmp),
      .inj_mask(inj_mask),
      .real_fields(real_fields),
      .test_fields(test_fields),
      .inj_qualified(inj_qualified)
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
      .real_fields(real_fields),
      .test_fields(test_fields),
      .inj_qualified(inj_qualified),
      .cmp_pri_req(pri_cmp[KL_CMP_REQ_BIT]),
      .cmp_shd_req(shd_cmp[KL_CMP_REQ_BIT]),
      .cmp_pri_addr(pri_cmp[KL_CMP_ADDR_LSB+:ADDR_W]),
      .cmp_shd_addr(shd_cmp[KL_CMP_ADDR_LSB+:ADDR_W]),
      .inj_mask(inj_mask),
      .armed(armed),
      .mismatch(mismatch),
      .mismatch_fields(mismatch_fields),
      .lockstep_error(lockstep_error)
  );

endmodule
