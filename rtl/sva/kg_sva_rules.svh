// Request classification of the specification's Request checks section, for the bound checkers.
// Included inside each checker's module body after kg_defs.vh. Addresses are word addresses
// zero-extended to 30 bits, the widest ADDR_W; the build parameters are arguments.

// The seven legal write patterns and 0000, the read.
function automatic logic kg_legal_we(input logic [3:0] enables);
  case (enables)
    4'b0000, 4'b0001, 4'b0010, 4'b0100, 4'b1000, 4'b0011, 4'b1100, 4'b1111: kg_legal_we = 1'b1;
    default: kg_legal_we = 1'b0;
  endcase
endfunction

// The window: the top three address bits.
function automatic logic [2:0] kg_window(input logic [29:0] word_addr, input integer addr_w);
  kg_window = 3'(word_addr >> (addr_w - 3));
endfunction

function automatic logic kg_in_ram(input logic [29:0] word_addr, input integer addr_w);
  kg_in_ram = kg_window(word_addr, addr_w) == KG_WINDOW_RAM;
endfunction

function automatic logic kg_in_regs(input logic [29:0] word_addr, input integer addr_w);
  kg_in_regs = kg_window(word_addr, addr_w) == KG_WINDOW_REGS;
endfunction

// RAM window with a bit set in the alias field, addr[ADDR_W-4:RAM_BYTES_LOG2-2].
function automatic logic kg_alias(input logic [29:0] word_addr, input integer addr_w,
                                  input integer ram_bytes_log2);
  logic [29:0] alias_mask;
  logic [29:0] alias_field;
  alias_mask = (30'd1 << (addr_w - 1 - ram_bytes_log2)) - 30'd1;
  alias_field = (word_addr >> (ram_bytes_log2 - 2)) & alias_mask;
  kg_alias = kg_in_ram(word_addr, addr_w) && (alias_field != '0);
endfunction

// RAM window with a RAM word index, addr[RAM_BYTES_LOG2-3:0], below PROTECT_TOP.
function automatic logic kg_protected_word(input logic [29:0] word_addr, input integer addr_w,
                                           input integer ram_bytes_log2, input integer protect_top);
  logic [29:0] word_index;
  word_index = word_addr & ((30'd1 << (ram_bytes_log2 - 2)) - 30'd1);
  kg_protected_word = kg_in_ram(word_addr, addr_w) && (32'(word_index) < protect_top);
endfunction

// A write into the protected words while protection is armed.
function automatic logic kg_protected_hit(input logic [29:0] word_addr, input logic [3:0] enables,
                                          input logic armed, input integer addr_w,
                                          input integer ram_bytes_log2, input integer protect_top);
  kg_protected_hit = (enables != 4'b0000) && armed &&
      kg_protected_word(word_addr, addr_w, ram_bytes_log2, protect_top);
endfunction

// The check code, first in priority order: ILLEGAL_BE, ALIAS, PROTECTED, else NONE.
function automatic logic [2:0] kg_check_code(
    input logic [29:0] word_addr, input logic [3:0] enables, input logic armed,
    input integer addr_w, input integer ram_bytes_log2, input integer protect_top);
  if (!kg_legal_we(enables)) kg_check_code = KG_FAULT_ILLEGAL_BE;
  else if (kg_alias(word_addr, addr_w, ram_bytes_log2)) kg_check_code = KG_FAULT_ALIAS;
  else if (kg_protected_hit(word_addr, enables, armed, addr_w, ram_bytes_log2, protect_top))
    kg_check_code = KG_FAULT_PROTECTED;
  else kg_check_code = KG_FAULT_NONE;
endfunction

// The data part of the hold rule: a paused write (held enables not zero, legal or not) holds
// its data; the data of a paused read is not compared.
function automatic logic kg_write_data_held(
    input logic [3:0] held_enables, input logic [31:0] held_wdata, input logic [31:0] wdata);
  kg_write_data_held = (held_enables == 4'b0000) || (wdata == held_wdata);
endfunction

// A write into one write-protect window: RAM window, enables not zero, window enabled and
// base <= RAM word index < limit (bounds zero-extended to 30 bits).
function automatic logic kg_window_write(input logic [29:0] word_addr, input logic [3:0] enables,
                                         input logic enable, input logic [29:0] base,
                                         input logic [29:0] limit, input integer addr_w,
                                         input integer ram_bytes_log2);
  logic [29:0] word_index;
  word_index = word_addr & ((30'd1 << (ram_bytes_log2 - 2)) - 30'd1);
  kg_window_write = kg_in_ram(word_addr, addr_w) && (enables != 4'b0000) && enable &&
      (word_index >= base) && (word_index < limit);
endfunction

// A write into either write-protect window. The window bounds come as the guard carries them,
// window n's in bits [n*WBW +: WBW] with WBW = ram_bytes_log2 - 1, zero-extended to 64 bits.
function automatic logic kg_windows_write(input logic [29:0] word_addr, input logic [3:0] enables,
                                          input logic [1:0] enable, input logic [63:0] base,
                                          input logic [63:0] limit, input integer addr_w,
                                          input integer ram_bytes_log2);
  logic [63:0] bound_mask;
  bound_mask = (64'd1 << (ram_bytes_log2 - 1)) - 64'd1;
  kg_windows_write = kg_window_write(
      word_addr,
      enables,
      enable[0],
      30'(base & bound_mask),
      30'(limit & bound_mask),
      addr_w,
      ram_bytes_log2
  ) || kg_window_write(
      word_addr,
      enables,
      enable[1],
      30'((base >> (ram_bytes_log2 - 1)) & bound_mask),
      30'((limit >> (ram_bytes_log2 - 1)) & bound_mask),
      addr_w,
      ram_bytes_log2
  );
endfunction

// The check code with the windows: a window write is PROTECTED, after ILLEGAL_BE and ALIAS.
function automatic logic [2:0] kg_check_code_win(
    input logic [29:0] word_addr, input logic [3:0] enables, input logic armed,
    input logic window_write, input integer addr_w, input integer ram_bytes_log2,
    input integer protect_top);
  kg_check_code_win = kg_check_code(word_addr, enables, armed, addr_w, ram_bytes_log2, protect_top);
  if (kg_check_code_win == KG_FAULT_NONE && window_write) kg_check_code_win = KG_FAULT_PROTECTED;
endfunction
