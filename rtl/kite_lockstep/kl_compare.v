// kite-lockstep compare: qualifies the five fields of the delayed primary's and the
// shadow's packed output vectors and flags the differing ones, once as they are
// (real fields) and once with the self-test bit of the primary inverted (test fields).
// Combinational; the enables, the warm-up and the registering are in kl_regs.
module kl_compare #(
    parameter integer ADDR_W = 30,
    parameter integer AUX_W  = 8
) (
    input  wire [37+ADDR_W+AUX_W-1:0] pri_cmp,
    input  wire [37+ADDR_W+AUX_W-1:0] shd_cmp,
    input  wire [37+ADDR_W+AUX_W-1:0] inj_mask,
    output wire [                4:0] real_fields,
    output wire [                4:0] test_fields,
    output wire                       inj_qualified
);

  `include "kl_defs.vh"

  localparam integer CMP_W = KL_CMP_FIXED_W + ADDR_W + AUX_W;
  // Field positions of the compared output vector.
  localparam integer WE_LSB = KL_CMP_ADDR_LSB + ADDR_W;
  localparam integer WDATA_LSB = WE_LSB + KL_WE_W;
  localparam integer AUX_LSB = WDATA_LSB + KL_WDATA_W;

  wire [      CMP_W-1:0] pri_test;
  wire [      CMP_W-1:0] real_diff;
  wire [      CMP_W-1:0] test_diff;
  wire                   both_req;
  wire                   both_write;
  wire [KL_FIELDS_W-1:0] qualified;
  wire [KL_FIELDS_W-1:0] real_differs;
  wire [KL_FIELDS_W-1:0] test_differs;
  wire [KL_FIELDS_W-1:0] inj_field;

  // The self-test inverts one bit of the primary's side at this input only.
  assign pri_test = pri_cmp ^ inj_mask;
  assign real_diff = pri_cmp ^ shd_cmp;
  assign test_diff = pri_test ^ shd_cmp;

  // Qualification always from the un-inverted vectors: a field that carries no
  // meaning on either side is never compared.
  assign both_req = pri_cmp[KL_CMP_REQ_BIT] & shd_cmp[KL_CMP_REQ_BIT];
  assign both_write = both_req & (|pri_cmp[WE_LSB+:KL_WE_W]) & (|shd_cmp[WE_LSB+:KL_WE_W]);

  assign qualified[KL_FIELD_REQ] = 1'b1;
  assign qualified[KL_FIELD_ADDR] = both_req;
  assign qualified[KL_FIELD_WE] = both_req;
  assign qualified[KL_FIELD_WDATA] = both_write;
  assign qualified[KL_FIELD_AUX] = 1'b1;

  assign real_differs[KL_FIELD_REQ] = real_diff[KL_CMP_REQ_BIT];
  assign real_differs[KL_FIELD_ADDR] = |real_diff[KL_CMP_ADDR_LSB+:ADDR_W];
  assign real_differs[KL_FIELD_WE] = |real_diff[WE_LSB+:KL_WE_W];
  assign real_differs[KL_FIELD_WDATA] = |real_diff[WDATA_LSB+:KL_WDATA_W];
  assign real_differs[KL_FIELD_AUX] = |real_diff[AUX_LSB+:AUX_W];

  assign test_differs[KL_FIELD_REQ] = test_diff[KL_CMP_REQ_BIT];
  assign test_differs[KL_FIELD_ADDR] = |test_diff[KL_CMP_ADDR_LSB+:ADDR_W];
  assign test_differs[KL_FIELD_WE] = |test_diff[WE_LSB+:KL_WE_W];
  assign test_differs[KL_FIELD_WDATA] = |test_diff[WDATA_LSB+:KL_WDATA_W];
  assign test_differs[KL_FIELD_AUX] = |test_diff[AUX_LSB+:AUX_W];

  // The field that holds the self-test bit, if one is set.
  assign inj_field[KL_FIELD_REQ] = inj_mask[KL_CMP_REQ_BIT];
  assign inj_field[KL_FIELD_ADDR] = |inj_mask[KL_CMP_ADDR_LSB+:ADDR_W];
  assign inj_field[KL_FIELD_WE] = |inj_mask[WE_LSB+:KL_WE_W];
  assign inj_field[KL_FIELD_WDATA] = |inj_mask[WDATA_LSB+:KL_WDATA_W];
  assign inj_field[KL_FIELD_AUX] = |inj_mask[AUX_LSB+:AUX_W];

  assign real_fields = real_differs & qualified;
  assign test_fields = test_differs & qualified;
  assign inj_qualified = |(inj_field & qualified);

endmodule
