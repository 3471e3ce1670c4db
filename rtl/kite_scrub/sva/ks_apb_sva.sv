// Bound checker for kite_scrub's APB completer, from the specification's Register map:
// zero wait states, and read data and error answered only in the access phase.
module ks_apb_sva (
    input wire clk,
    input wire rst,
    input wire s_apb_psel,
    input wire s_apb_penable,
    input wire s_apb_pwrite,
    input wire [11:0] s_apb_paddr,
    input wire [31:0] s_apb_pwdata,
    input wire [31:0] s_apb_prdata,
    input wire s_apb_pready,
    input wire s_apb_pslverr
);
  // Simulation-only checker state: valid from the first reset edge, so this one flag needs
  // a known power-up value; the design's own state never relies on one.
  /* verilator lint_off PROCASSINIT */
  logic seen_reset_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk) if (rst) seen_reset_reg <= 1'b1;

  logic apb_setup;
  logic apb_access;
  assign apb_setup  = s_apb_psel && !s_apb_penable;
  assign apb_access = s_apb_psel && s_apb_penable;

  a_apb_pready_high :
  assert property (@(posedge clk) disable iff (!seen_reset_reg) s_apb_pready)
  else $error("scrub APB: pready low");

  a_apb_quiet_outside_access :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      !apb_access |-> ((s_apb_prdata == 32'd0) && !s_apb_pslverr))
  else
    $error("scrub APB: prdata %h pslverr %b outside an access phase", s_apb_prdata, s_apb_pslverr);

  // The requester's side of AMBA 3 APB: a setup phase is followed by its access phase with
  // the same address, direction and write data.
  m_apb_transfer_held :
  assume property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      apb_setup |=> (apb_access && $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && $stable(
      s_apb_pwdata
  )))
  else $error("scrub APB environment: transfer changed between setup and access phase");

endmodule

bind ks_regs ks_apb_sva u_ks_apb_sva (
    .clk(clk),
    .rst(rst),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite(s_apb_pwrite),
    .s_apb_paddr(s_apb_paddr),
    .s_apb_pwdata(s_apb_pwdata),
    .s_apb_prdata(s_apb_prdata),
    .s_apb_pready(s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr)
);
