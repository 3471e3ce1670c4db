// Combinational check of one memory request: address window, RAM alias, enable
// legality, protected write and the two write-protect windows, giving the check
// code, the sanitized enables and the flat write-permit term.
module kg_req_classify #(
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
    output wire in_ram,
    output wire in_regs,
    output reg [2:0] code,
    output wire [3:0] we_safe,
    output wire check_ok
);
  `include "kg_defs.vh"

  localparam integer RAM_WORDS_W = RAM_BYTES_LOG2 - 2;
  // A window bound is one bit wider than the word index, so that a limit can
  // name the end of the RAM.
  localparam integer WBW = RAM_WORDS_W + 1;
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

  // Magnitude compare as a flat sum of products: lhs < rhs when some bit has lhs 0 and rhs 1
  // and no higher bit has lhs 1 and rhs 0 (the highest differing bit decides). It maps to plain
  // gates in parallel; it forms no per-bit equality (an exclusive-or beside an and of the same
  // two bits), which the synthesis flow would extract as adder cells on the core path.
  function automatic less_than;
    input [WBW-1:0] lhs;
    input [WBW-1:0] rhs;
    integer bit_index;
    integer high_index;
    reg term;
    begin
      less_than = 1'b0;
      for (bit_index = 0; bit_index < WBW; bit_index = bit_index + 1) begin
        term = ~lhs[bit_index] & rhs[bit_index];
        for (high_index = bit_index + 1; high_index < WBW; high_index = high_index + 1) begin
          term = term & (~lhs[high_index] | rhs[high_index]);
        end
        less_than = less_than | term;
      end
    end
  endfunction

  wire [2:0] window;
  wire [ADDR_W-4:RAM_WORDS_W] alias_field;
  wire [RAM_WORDS_W-1:0] word_index;
  wire [WBW-1:0] word_index_wide;
  wire ram_write;
  wire alias_hit;
  wire protected_hit;
  wire [1:0] win_hit;
  wire legal_we;

  assign window = addr[ADDR_W-1:ADDR_W-3];
  assign alias_field = addr[ADDR_W-4:RAM_WORDS_W];
  assign word_index = addr[RAM_WORDS_W-1:0];
  assign word_index_wide = {1'b0, word_index};

  assign in_ram = (window == KG_WINDOW_RAM);
  assign in_regs = (window == KG_WINDOW_REGS);
  assign ram_write = in_ram & (|we);
  // Bits between the window and the real RAM bits are not decoded by the RAM,
  // so a set bit would reach a RAM word under a different address.
  assign alias_hit = in_ram & (|alias_field);
  // With PROTECT_TOP = 0 (protection disabled, the default) the comparison is
  // constant false by design, which is what removes the check from the netlist.
  /* verilator lint_off UNSIGNED */
  assign protected_hit = ram_write & protect_armed & less_than(word_index_wide, PROTECT_LIMIT);
  /* verilator lint_on UNSIGNED */

  // Each window is two compares of the port against registers, side by side
  // with the other checks rather than after them.
  genvar win;
  generate
    for (win = 0; win < 2; win = win + 1) begin : g_window
      assign win_hit[win] = ram_write & win_enable[win] & ~less_than(
          word_index_wide, win_base[win*WBW+:WBW]
      ) & less_than(
          word_index_wide, win_limit[win*WBW+:WBW]
      );
    end
  endgenerate

  // Equality terms rather than a case: a constant case table becomes a ROM in
  // the Yosys front end, and this block keeps all its logic as plain gates.
  assign legal_we = (we == WE_READ) | (we == WE_BYTE0) | (we == WE_BYTE1) | (we == WE_BYTE2) |
      (we == WE_BYTE3) | (we == WE_HALF_LOW) | (we == WE_HALF_HIGH) | (we == WE_WORD);

  // The code is for the record and the fault logger; the write path takes the
  // flat AND below, which never waits for the priority encoding.
  always @* begin
    if (!legal_we) begin
      code = KG_FAULT_ILLEGAL_BE;
    end else if (alias_hit) begin
      code = KG_FAULT_ALIAS;
    end else if (protected_hit | (|win_hit)) begin
      code = KG_FAULT_PROTECTED;
    end else begin
      code = KG_FAULT_NONE;
    end
  end

  assign check_ok = legal_we & ~alias_hit & ~protected_hit & ~win_hit[0] & ~win_hit[1];

  // Every check fault blocks the write; the access still goes out as a read.
  assign we_safe  = we & {4{check_ok}};
endmodule
