// Bound checker for kg_req_classify, from the specification's Request checks and Write-protect
// windows sections.
// The unit is combinational, so its rules are deferred immediate assertions.
module kg_req_classify_sva #(
    parameter integer ADDR_W = 30,
    parameter integer RAM_BYTES_LOG2 = 13,
    parameter integer PROTECT_TOP = 0
) (
    input wire [ADDR_W-1:0] addr,
    input wire [3:0] we,
    input wire protect_armed,
    input wire [1:0] win_enable,
    input wire [2*(RAM_BYTES_LOG2-1)-1:0] win_base,
    input wire [2*(RAM_BYTES_LOG2-1)-1:0] win_limit,
    input wire in_ram,
    input wire in_regs,
    input wire [2:0] code,
    input wire [3:0] we_safe,
    input wire check_ok
);
  `include "kg_defs.vh"
  `include "sva/kg_sva_rules.svh"

  // Model of the classification from the shared checker rules, independent of the RTL.
  logic model_in_ram;
  logic model_in_regs;
  logic [2:0] model_code;
  logic model_window_write;

  always_comb begin
    model_in_ram = kg_in_ram(30'(addr), ADDR_W);
    model_in_regs = kg_in_regs(30'(addr), ADDR_W);
    model_window_write = kg_windows_write(30'(addr), we, win_enable, 64'(win_base), 64'(win_limit),
                                          ADDR_W, RAM_BYTES_LOG2);
    model_code = kg_check_code_win(30'(addr), we, protect_armed, model_window_write, ADDR_W,
                                   RAM_BYTES_LOG2, PROTECT_TOP);
  end

  a_classify_we_safe_legal :
  assert final (kg_legal_we(we_safe))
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

  // The flat permit term of the core path is the code's NONE, computed apart from it.
  a_classify_check_ok :
  assert final (check_ok == (code == KG_FAULT_NONE))
  else $error("classify: check_ok %b with code %0d", check_ok, code);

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
    .win_enable(win_enable),
    .win_base(win_base),
    .win_limit(win_limit),
    .in_ram(in_ram),
    .in_regs(in_regs),
    .code(code),
    .we_safe(we_safe),
    .check_ok(check_ok)
);
