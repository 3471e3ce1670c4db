// Formal harness of the SECDED encoder and decoder against the specification function of
// section "SECDED code": any data byte, no error or one or two flipped bits at any positions.
module ks_secded_props (
    input wire [7:0] data,
    input wire [3:0] first_bit,
    input wire [3:0] second_bit,
    input wire [1:0] errors
);
  wire [12:0] code;
  wire [12:0] received;
  wire [7:0] data_out;
  wire [4:0] syndrome;
  wire err_correctable;
  wire err_uncorrectable;

  ks_secded_enc u_enc (
      .data_in (data),
      .code_out(code)
  );
  ks_secded_dec u_dec (
      .code_in(received),
      .data_out(data_out),
      .syndrome(syndrome),
      .err_correctable(err_correctable),
      .err_uncorrectable(err_uncorrectable)
  );

  // The specification's equations: c0..c3 and p, layout {p, c3, c2, c1, c0, d7..d0}.
  wire c0 = data[0] ^ data[1] ^ data[3] ^ data[4] ^ data[6];
  wire c1 = data[0] ^ data[2] ^ data[3] ^ data[5] ^ data[6];
  wire c2 = data[1] ^ data[2] ^ data[3] ^ data[7];
  wire c3 = data[4] ^ data[5] ^ data[6] ^ data[7];
  wire parity = ^{data, c3, c2, c1, c0};
  wire [12:0] spec_code = {parity, c3, c2, c1, c0, data};

  wire [12:0] first_mask = 13'd1 << first_bit;
  wire [12:0] second_mask = 13'd1 << second_bit;
  assign received = code ^ (errors == 2'd0 ? 13'd0 : (errors == 2'd1 ? first_mask : first_mask ^ second_mask));

  always @* begin
    assume (first_bit < 4'd13 && second_bit < 4'd13 && errors != 2'd3);
    if (errors == 2'd2) assume (first_bit != second_bit);
    f_encoder_spec : assert (code == spec_code);
    // secded_correct: no error, or any single-bit error, returns the byte.
    if (errors == 2'd0) begin
      f_secded_clean : assert (data_out == data && !err_correctable && !err_uncorrectable && syndrome == 5'd0);
    end
    if (errors == 2'd1) begin
      f_secded_correct : assert (data_out == data && err_correctable && !err_uncorrectable);
    end
    // secded_detect: every double-bit error flagged, never corrected.
    if (errors == 2'd2) begin
      f_secded_detect : assert (err_uncorrectable && !err_correctable);
    end
  end

endmodule
