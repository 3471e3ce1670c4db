// Bound checker for kg_req_classify, from the specification's Request checks section.
// The unit is combinational, so its rules are deferred immediate assertions.
module kg_req_classify_sva #(
    parameter integer ADDR_W = 30,
    parameter integer RAM_BYTES_LOG2 = 13,
    parameter integer PROTECT_TOP = 0
) (
    input wire [ADDR_W-1:0] addr,
    input wire [3:0] we,
    input wire protect_armed,
    input wire in_ram,
    input wire in_regs,
    input wire [2:0] code,
    input wire [3:0] we_safe
);
  `include "kg_defs.vh"

  localparam integer RamWordsW = RAM_BYTES_LOG2 - 2;

  function automatic logic legal_we(input logic [3:0] enables);
    case (enables)
      4'b0000, 4'b0001, 4'b0010, 4'b0100, 4'b1000, 4'b0011, 4'b1100, 4'b1111: legal_we = 1'b1;
      default: legal_we = 1'b0;
    endcase
  endfunction

  // Independent model of the classification, straight from the specification's list.
  logic model_in_ram;
  logic model_in_regs;
  logic model_alias;
  logic model_protected;
  logic [2:0] model_code;

  always_comb begin
    model_in_ram = addr[ADDR_W-1-:3] == KG_WINDOW_RAM;
    model_in_regs = addr[ADDR_W-1-:3] == KG_WINDOW_REGS;
    model_alias = model_in_ram && (addr[ADDR_W-4:RamWordsW] != '0);
    // With the default PROTECT_TOP of 0 the bound compare is constant false by design.
    /* verilator lint_off UNSIGNED */
    model_protected = model_in_ram && (we != 4'b0000) && protect_armed
        && (32'(addr[RamWordsW-1:0]) < PROTECT_TOP);
    /* verilator lint_on UNSIGNED */
    if (!legal_we(we)) model_code = KG_FAULT_ILLEGAL_BE;
    else if (model_alias) model_code = KG_FAULT_ALIAS;
    else if (model_protected) model_code = KG_FAULT_PROTECTED;
    else model_code = KG_FAULT_NONE;
  end

  a_classify_we_safe_legal :
  assert final (legal_we(we_safe))
  else $error("classify: illegal enable pattern %b on we_safe", we_safe);

  a_classify_we_safe_zero_on_fault :
  assert final ((code == KG_FAULT_NONE) || (we_safe == 4'b0000))
  else $error("classify: we_safe %b not zero with code %0d", we_safe, code);

  a_classify_we_safe_pass :
  assert final ((code != KG_FAULT_NONE) || (we_safe == we))
  else $error("classify: we_safe %b differs from we %b with code NONE", we_safe, we);

  a_classify_code_priority :
  assert final (code == model_code)
  else
    $error(
        "classify: code %0d, priority order gives %0d (addr %h we %b)", code, model_code, addr, we
    );

  a_classify_windows :
  assert final ((in_ram == model_in_ram) && (in_regs == model_in_regs))
  else
    $error("classify: window flags in_ram %b in_regs %b wrong for addr %h", in_ram, in_regs, addr);

endmodule

bind kg_req_classify kg_req_classify_sva #(
    .ADDR_W(ADDR_W),
    .RAM_BYTES_LOG2(RAM_BYTES_LOG2),
    .PROTECT_TOP(PROTECT_TOP)
) u_kg_req_classify_sva (
    .addr(addr),
    .we(we),
    .protect_armed(protect_armed),
    .in_ram(in_ram),
    .in_regs(in_regs),
    .code(code),
    .we_safe(we_safe)
);
