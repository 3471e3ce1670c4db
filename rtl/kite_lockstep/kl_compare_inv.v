// kite-lockstep complement compare: the rules of kl_compare on the complemented vectors,
// built from equalities (XNOR, AND trees) and active-low qualification, so that it shares
// no structure with kl_compare. Combinational; outputs active high, as kl_compare's.
module kl_compare_inv #(
    parameter integer ADDR_W = 30,
    parameter integer AUX_W  = 8
) (
    input  wire [37+ADDR_W+AUX_W-1:0] pri_cmp_n,
    input  wire [37+ADDR_W+AUX_W-1:0] shd_cmp_n,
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

  wire [      CMP_W-1:0] pri_test_n;
  wire [      CMP_W-1:0] real_equal;
  wire [      CMP_W-1:0] test_equal;
  wire                   both_req;
  wire                   both_write;
  wire [KL_FIELDS_W-1:0] qualified;
  wire [KL_FIELDS_W-1:0] real_same;
  wire [KL_FIELDS_W-1:0] test_same;
  wire [KL_FIELDS_W-1:0] inj_field;

  // The self-test inverts one bit of the primary's complemented side.
  assign pri_test_n = pri_cmp_n ^ inj_mask;
  assign real_equal = pri_cmp_n ~^ shd_cmp_n;
  assign test_equal = pri_test_n ~^ shd_cmp_n;

  // Active-low request bits: both request when neither complement is high; a side
  // writes when its complemented enables are not all ones.
  assign both_req = ~(pri_cmp_n[KL_CMP_REQ_BIT] | shd_cmp_n[KL_CMP_REQ_BIT]);
  assign both_write = both_req & ~(&pri_cmp_n[WE_LSB+:KL_WE_W]) & ~(&shd_cmp_n[WE_LSB+:KL_WE_W]);

  assign qualified[KL_FIELD_REQ] = 1'b1;
  assign qualified[KL_FIELD_ADDR] = both_req;
  assign qualified[KL_FIELD_WE] = both_req;
  assign qualified[KL_FIELD_WDATA] = both_write;
  assign qualified[KL_FIELD_AUX] = 1'b1;

  assign real_same[KL_FIELD_REQ] = real_equal[KL_CMP_REQ_BIT];
  assign real_same[KL_FIELD_ADDR] = &real_equal[KL_CMP_ADDR_LSB+:ADDR_W];
  assign real_same[KL_FIELD_WE] = &real_equal[WE_LSB+:KL_WE_W];
  assign real_same[KL_FIELD_WDATA] = &real_equal[WDATA_LSB+:KL_WDATA_W];
  assign real_same[KL_FIELD_AUX] = &real_equal[AUX_LSB+:AUX_W];

  assign test_same[KL_FIELD_REQ] = test_equal[KL_CMP_REQ_BIT];
  assign test_same[KL_FIELD_ADDR] = &test_equal[KL_CMP_ADDR_LSB+:ADDR_W];
  assign test_same[KL_FIELD_WE] = &test_equal[WE_LSB+:KL_WE_W];
  assign test_same[KL_FIELD_WDATA] = &test_equal[WDATA_LSB+:KL_WDATA_W];
  assign test_same[KL_FIELD_AUX] = &test_equal[AUX_LSB+:AUX_W];

  // The field that holds the self-test bit, if one is set.
  assign inj_field[KL_FIELD_REQ] = inj_mask[KL_CMP_REQ_BIT];
  assign inj_field[KL_FIELD_ADDR] = |inj_mask[KL_CMP_ADDR_LSB+:ADDR_W];
  assign inj_field[KL_FIELD_WE] = |inj_mask[WE_LSB+:KL_WE_W];
  assign inj_field[KL_FIELD_WDATA] = |inj_mask[WDATA_LSB+:KL_WDATA_W];
  assign inj_field[KL_FIELD_AUX] = |inj_mask[AUX_LSB+:AUX_W];

  assign real_fields = ~real_same & qualified;
  assign test_fields = ~test_same & qualified;
  assign inj_qualified = |(inj_field & qualified);

endmodule
