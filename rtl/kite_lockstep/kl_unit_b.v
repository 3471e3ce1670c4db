// kite-lockstep compare unit B: the compare on the complemented vectors, its own enable
// gating and its registered result held active low (each flop the inverse of its unit-A
// twin). Kept as a hierarchy of its own through synthesis.
(* keep_hierarchy *)
module kl_unit_b #(
    parameter integer ADDR_W = 30,
    parameter integer AUX_W  = 8
) (
    input wire clk,
    input wire rst,

    // Armed with rst low, and the group enables of CTRL, from the register block.
    input wire       compare_on,
    input wire [4:0] field_en,

    // Complements of the delayed primary's and the shadow's vectors, made outside this
    // unit; this unit's self-test mask, active high.
    input wire [37+ADDR_W+AUX_W-1:0] pri_cmp_n,
    input wire [37+ADDR_W+AUX_W-1:0] shd_cmp_n,
    input wire [37+ADDR_W+AUX_W-1:0] inj_mask,

    // This cycle's enabled real and test fields, and the self-test's qualification.
    output wire [4:0] real_enabled,
    output wire [4:0] test_enabled,
    output wire       inj_qualified,

    // Registered result of the cycle before, active low: the inverted fields, their OR
    // and the real fields alone.
    output wire [4:0] result_fields_n,
    output wire       result_any_n,
    output wire [4:0] result_real_n
);

  `include "kl_defs.vh"

  wire [KL_FIELDS_W-1:0] real_fields;
  wire [KL_FIELDS_W-1:0] test_fields;
  wire [KL_FIELDS_W-1:0] gate_n;
  wire [KL_FIELDS_W-1:0] result_next_n;

  reg  [KL_FIELDS_W-1:0] result_fields_n_reg;
  reg                    result_any_n_reg;
  reg  [KL_FIELDS_W-1:0] result_real_n_reg;

  kl_compare_inv #(
      .ADDR_W(ADDR_W),
      .AUX_W (AUX_W)
  ) u_compare_inv (
      .pri_cmp_n(pri_cmp_n),
      .shd_cmp_n(shd_cmp_n),
      .inj_mask(inj_mask),
      .real_fields(real_fields),
      .test_fields(test_fields),
      .inj_qualified(inj_qualified)
  );

  // A field is blocked when its group is disabled or nothing is compared.
  assign gate_n = ~field_en | {KL_FIELDS_W{~compare_on}};
  assign real_enabled = ~(~real_fields | gate_n);
  assign test_enabled = ~(~test_fields | gate_n);
  assign result_next_n = ~real_enabled & ~test_enabled;

  always @(posedge clk) begin
    if (rst) begin
      result_fields_n_reg <= {KL_FIELDS_W{1'b1}};
      result_any_n_reg <= 1'b1;
      result_real_n_reg <= {KL_FIELDS_W{1'b1}};
    end else begin
      result_fields_n_reg <= result_next_n;
      result_any_n_reg <= &result_next_n;
      result_real_n_reg <= ~real_enabled;
    end
  end

  assign result_fields_n = result_fields_n_reg;
  assign result_any_n = result_any_n_reg;
  assign result_real_n = result_real_n_reg;

endmodule
