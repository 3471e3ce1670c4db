// kite-scrub SECDED (13,8) encoder: one data byte to its code word, data in
// bits 7..0, Hamming checks c0..c3 in bits 11..8, overall parity in bit 12.
// Combinational, each bit one flat XOR tree, so the write path adds no cycle.
module ks_secded_enc (
    input  wire [ 7:0] data_in,
    output wire [12:0] code_out
);
  `include "ks_defs.vh"

  wire [3:0] check_bits;

  // Each check is the parity of the data bits whose Hamming position has that
  // check's bit set; the masks are the specification's.
  assign check_bits[0] = ^(data_in & KS_C0_DATA_MASK);
  assign check_bits[1] = ^(data_in & KS_C1_DATA_MASK);
  assign check_bits[2] = ^(data_in & KS_C2_DATA_MASK);
  assign check_bits[3] = ^(data_in & KS_C3_DATA_MASK);

  assign code_out[KS_CW_DATA_LSB+:KS_DATA_W] = data_in;
  assign code_out[KS_CW_C0_BIT] = check_bits[0];
  assign code_out[KS_CW_C1_BIT] = check_bits[1];
  assign code_out[KS_CW_C2_BIT] = check_bits[2];
  assign code_out[KS_CW_C3_BIT] = check_bits[3];
  // Even parity over all 13 bits, so the zero byte encodes to the zero word;
  // taken straight from the data bits, a flat tree beside the checks.
  assign code_out[KS_CW_PARITY_BIT] = ^(data_in & KS_P_DATA_MASK);

endmodule
