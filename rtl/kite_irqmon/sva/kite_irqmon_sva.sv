// Bound checker for kite_irqmon at its ports, from the specification's Register map and Events
// sections: the APB completer's handshake and the vector-fetch decode.
module kite_irqmon_sva #(
    parameter integer ADDR_W = 30,
    parameter integer VECTOR_ADDR = 15
) (
    input wire clk,
    input wire rst,
    input wire mon_req,
    input wire [ADDR_W-1:0] mon_addr,
    input wire [3:0] mon_we,
    input wire mon_grant,
    input wire s_apb_psel,
    input wire s_apb_penable,
    input wire s_apb_pwrite,
    input wire [11:0] s_apb_paddr,
    input wire [31:0] s_apb_pwdata,
    input wire [31:0] s_apb_prdata,
    input wire s_apb_pready,
    input wire s_apb_pslverr,
    input wire vector_fetch
);
  `include "ki_defs.vh"

  // Simulation-only checker state: the shadow is valid from the first reset edge, so this one
  // flag needs a known power-up value; the unit's own state never relies on one.
  /* verilator lint_off PROCASSINIT */
  logic seen_reset_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk) if (rst) seen_reset_reg <= 1'b1;

  // Setup phase of the previous cycle, and the requester's fields in it.
  logic past_setup_reg;
  logic past_pwrite_reg;
  logic [11:0] past_paddr_reg;
  logic [31:0] past_pwdata_reg;
  logic setup_phase;
  logic access_phase;

  assign setup_phase  = s_apb_psel && !s_apb_penable;
  assign access_phase = s_apb_psel && s_apb_penable;

  always_ff @(posedge clk) begin
    if (rst) past_setup_reg <= 1'b0;
    else past_setup_reg <= setup_phase;
    past_pwrite_reg <= s_apb_pwrite;
    past_paddr_reg  <= s_apb_paddr;
    past_pwdata_reg <= s_apb_pwdata;
  end

  a_apb_pready_high :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg) s_apb_pready)
  else $error("apb: pready low");

  a_apb_quiet_outside_access :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      !past_setup_reg |-> ((s_apb_prdata == 32'd0) && !s_apb_pslverr))
  else
    $error(
        "apb: prdata %h pslverr %b in a cycle after no setup phase", s_apb_prdata, s_apb_pslverr
    );

  a_apb_write_reads_zero :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (past_setup_reg && past_pwrite_reg) |-> (s_apb_prdata == 32'd0))
  else $error("apb: prdata %h in the access phase of a write", s_apb_prdata);

  // The requester's side of the handshake: an assumption on the environment.
  a_apb_requester_stable :
  assume property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (past_setup_reg && access_phase) |-> ((s_apb_paddr == past_paddr_reg)
      && (s_apb_pwrite == past_pwrite_reg) && (s_apb_pwdata == past_pwdata_reg)))
  else $error("apb: the requester changed paddr, pwrite or pwdata between setup and access");

  a_vector_fetch_decode :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      vector_fetch == (mon_req && mon_grant && (mon_we == 4'b0000)
      && (mon_addr == ADDR_W'(VECTOR_ADDR))))
  else $error("top: vector fetch decode %b wrong", vector_fetch);

  c_apb_unmapped :
  cover property (@(posedge clk) disable iff (rst) s_apb_pslverr);
  c_vector_paused_then_granted :
  cover property (@(posedge clk) disable iff (rst) (mon_req && !mon_grant) ##1 vector_fetch);

endmodule

bind kite_irqmon kite_irqmon_sva #(
    .ADDR_W(ADDR_W),
    .VECTOR_ADDR(VECTOR_ADDR)
) u_kite_irqmon_sva (
    .clk(clk),
    .rst(rst),
    .mon_req(mon_req),
    .mon_addr(mon_addr),
    .mon_we(mon_we),
    .mon_grant(mon_grant),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite(s_apb_pwrite),
    .s_apb_paddr(s_apb_paddr),
    .s_apb_pwdata(s_apb_pwdata),
    .s_apb_prdata(s_apb_prdata),
    .s_apb_pready(s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .vector_fetch(vector_fetch)
);
