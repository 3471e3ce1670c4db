// kite-lockstep compare unit A: the compare on the vectors as they are, its own enable
// gating and its registered result (active high). Kept as a hierarchy of its own through
// synthesis so that nothing of it is shared with unit B.
(* keep_hierarchy *)
module kl_unit_a #(
    parameter integer ADDR_W = 30,
    parameter integer AUX_W  = 8
) (
    input wire clk,
    input wire rst,

    // Armed with rst low, and the group enables of CTRL, from the register block.
    input wire       compare_on,
    input wire [4:0] field_en,

    // The delayed primary's and the shadow's vectors, this unit's self-test mask.
    input wire [37+ADDR_W+AUX_W-1:0] pri_cmp,
    input wire [37+ADDR_W+AUX_W-1:0] shd_cmp,
    input wire [37+ADDR_W+AUX_W-1:0] inj_mask,

    // This cycle's enabled real and test fields, and the self-test's qualification.
    output wire [4:0] real_enabled,
    output wire [4:0] test_enabled,
    output wire       inj_qualified,

    // Registered result of the cycle before: the fields, their OR and the real fields alone.
    output wire [4:0] result_fields,
    output wire       result_any,
    output wire [4:0] result_real
);

  `include "kl_defs.vh"

  wire [KL_FIELDS_W-1:0] real_fields;
  wire [KL_FIELDS_W-1:0] test_fields;
  wire [KL_FIELDS_W-1:0] result_next;

  reg  [KL_FIELDS_W-1:0] result_fields_reg;
  reg                    result_any_reg;
  reg  [KL_FIELDS_W-1:0] result_real_reg;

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

  assign real_enabled = real_fields & field_en & {KL_FIELDS_W{compare_on}};
  assign test_enabled = test_fields & field_en & {KL_FIELDS_W{compare_on}};
  assign result_next  = real_enabled | test_enabled;

  always @(posedge clk) begin
    if (rst) begin
      result_fields_reg <= {KL_FIELDS_W{1'b0}};
      result_any_reg <= 1'b0;
      result_real_reg <= {KL_FIELDS_W{1'b0}};
    end else begin
      result_fields_reg <= result_next;
      result_any_reg <= |result_next;
      result_real_reg <= real_enabled;
    end
  end

  assign result_fields = result_fields_reg;
  assign result_any = result_any_reg;
  assign result_real = result_real_reg;

endmodule
