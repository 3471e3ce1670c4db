// Combinational check of one memory request: address window, RAM alias, enable
// legality and protected write, giving the check code and the sanitized enables.
module kg_req_classify #(
    parameter integer ADDR_W = 30,
    parameter integer RAM_BYTES_LOG2 = 13,
    parameter integer PROTECT_TOP = 0
) (
    input wire [ADDR_W-1:0] addr,
    input wire [3:0] we,
    input wire protect_armed,
    output wire in_ram,
    output wire in_regs,
    output reg [2:0] code,
    output wire [3:0] we_safe
);
  `include "kg_defs.vh"

  localparam integer RAM_WORDS_W = RAM_BYTES_LOG2 - 2;
  // One bit wider than the word index so that protecting the whole RAM
  // (PROTECT_TOP = 2**RAM_WORDS_W) still compares correctly.
  localparam [RAM_WORDS_W:0] PROTECT_LIMIT = PROTECT_TOP[RAM_WORDS_W:0];

  // The core has no unaligned accesses: only these enable patterns are legal.
  localparam [3:0] WE_READ = 4'b0000;
  localparam [3:0] WE_BYTE0 = 4'b0001;
  localparam [3:0] WE_BYTE1 = 4'b0010;
  localparam [3:0] WE_BYTE2 = 4'b0100;
  localparam [3:0] WE_BYTE3 = 4'b1000;
  localparam [3:0] WE_HALF_LOW = 4'b0011;
  localparam [3:0] WE_HALF_HIGH = 4'b1100;
  localparam [3:0] WE_WORD = 4'b1111;

  wire [2:0] window;
  wire [ADDR_W-4:RAM_WORDS_W] alias_field;
  wire [RAM_WORDS_W-1:0] word_index;
  wire alias_hit;
  wire protected_hit;
  wire legal_we;

  assign window = addr[ADDR_W-1:ADDR_W-3];
  assign alias_field = addr[ADDR_W-4:RAM_WORDS_W];
  assign word_index = addr[RAM_WORDS_W-1:0];

  assign in_ram = (window == KG_WINDOW_RAM);
  assign in_regs = (window == KG_WINDOW_REGS);
  // Bits between the window and the real RAM bits are not decoded by the RAM,
  // so a set bit would reach a RAM word under a different address.
  assign alias_hit = in_ram & (|alias_field);
  // With PROTECT_TOP = 0 (protection disabled, the default) the comparison is
  // constant false by design, which is what removes the check from the netlist.
  /* verilator lint_off UNSIGNED */
  assign protected_hit = in_ram & (|we) & protect_armed & ({1'b0, word_index} < PROTECT_LIMIT);
  /* verilator lint_on UNSIGNED */

  // Equality terms rather than a case: a constant case table becomes a ROM in
  // the Yosys front end, and this block keeps all its logic as plain gates.
  assign legal_we = (we == WE_READ) | (we == WE_BYTE0) | (we == WE_BYTE1) | (we == WE_BYTE2) |
      (we == WE_BYTE3) | (we == WE_HALF_LOW) | (we == WE_HALF_HIGH) | (we == WE_WORD);

  always @* begin
    if (!legal_we) begin
      code = KG_FAULT_ILLEGAL_BE;
    end else if (alias_hit) begin
      code = KG_FAULT_ALIAS;
    end else if (protected_hit) begin
      code = KG_FAULT_PROTECTED;
    end else begin
      code = KG_FAULT_NONE;
    end
  end

  // Every check fault blocks the write; the access still goes out as a read.
  assign we_safe = (code == KG_FAULT_NONE) ? we : 4'b0000;
endmodule
