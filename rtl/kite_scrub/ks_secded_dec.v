// kite-scrub SECDED (13,8) decoder: syndrome, single-error correction of the
// data byte and the correctable / uncorrectable classification of one lane.
// Combinational, so the read path adds no cycle.
module ks_secded_dec (
    input  wire [12:0] code_in,
    output wire [ 7:0] data_out,
    output wire [ 4:0] syndrome,
    output wire        err_correctable,
    output wire        err_uncorrectable
);
  `include "ks_defs.vh"

  wire [7:0] data_bits;
  wire [3:0] hamming_syndrome;
  wire       parity_error;
  wire       position_valid;
  wire [7:0] flip_mask;

  assign data_bits = code_in[KS_CW_DATA_LSB+:KS_DATA_W];

  assign hamming_syndrome[0] = code_in[KS_CW_C0_BIT] ^ (^(data_bits & KS_C0_DATA_MASK));
  assign hamming_syndrome[1] = code_in[KS_CW_C1_BIT] ^ (^(data_bits & KS_C1_DATA_MASK));
  assign hamming_syndrome[2] = code_in[KS_CW_C2_BIT] ^ (^(data_bits & KS_C2_DATA_MASK));
  assign hamming_syndrome[3] = code_in[KS_CW_C3_BIT] ^ (^(data_bits & KS_C3_DATA_MASK));
  assign parity_error = ^code_in;

  assign syndrome[3:0] = hamming_syndrome;
  assign syndrome[KS_SYN_PARITY_BIT] = parity_error;

  // A single error sits at a Hamming position 1..12 or in the parity bit
  // (syndrome 0); 13..15 name no position and so mean three or more errors.
  assign position_valid = (hamming_syndrome <= KS_POS_LAST);

  // Only a single error in a data position flips a data bit; a double error
  // has even overall parity and is never corrected.
  assign flip_mask[0] = parity_error & (hamming_syndrome == KS_POS_D0);
  assign flip_mask[1] = parity_error & (hamming_syndrome == KS_POS_D1);
  assign flip_mask[2] = parity_error & (hamming_syndrome == KS_POS_D2);
  assign flip_mask[3] = parity_error & (hamming_syndrome == KS_POS_D3);
  assign flip_mask[4] = parity_error & (hamming_syndrome == KS_POS_D4);
  assign flip_mask[5] = parity_error & (hamming_syndrome == KS_POS_D5);
  assign flip_mask[6] = parity_error & (hamming_syndrome == KS_POS_D6);
  assign flip_mask[7] = parity_error & (hamming_syndrome == KS_POS_D7);

  assign data_out = data_bits ^ flip_mask;
  assign err_correctable = parity_error & position_valid;
  assign err_uncorrectable = parity_error ? ~position_valid : (hamming_syndrome != 4'd0);

endmodule
