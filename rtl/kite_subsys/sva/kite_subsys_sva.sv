// Bound checker for the kite_subsys top, from the specification's "Core reset": the init
// never meets a loader access that the guard has accepted. In the cycle before init_done
// falls (rst low) the guard holds no accepted bring-up access without its response, and
// accepts none, so no accepted access is paused by the init and aborted at the guard's limit.
module kite_subsys_sva (
    input wire clk,
    input wire rst,
    input wire init_done,
    // The loader's request before the hold, and the guard's bring-up port after it.
    input wire loader_req,
    input wire s_dbg_req,
    input wire s_dbg_grant,
    input wire s_dbg_rvalid
);
  // Simulation-only checker state: valid from the first reset edge, so this one flag needs
  // a known power-up value; the design's own state never relies on one.
  /* verilator lint_off PROCASSINIT */
  logic seen_reset_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk) if (rst) seen_reset_reg <= 1'b1;

  // The guard's bring-up port: an access is accepted in a cycle with request and grant, and
  // every accepted access gets exactly one response, in order, one outstanding at most (the
  // guard's "Bring-up port"). Open: accepted in an earlier cycle, its response not yet given
  // (a response in this cycle closes it). A rst cycle accepts nothing and clears the port.
  logic accept;
  logic open_reg;
  logic open_access;
  assign accept = s_dbg_req && s_dbg_grant;
  assign open_access = open_reg && !s_dbg_rvalid;
  always_ff @(posedge clk) open_reg <= !rst && (accept || open_access);

  // The previous cycle's terms: the rule is checked in the cycle in which init_done is low
  // after a cycle with it high and rst low, from the cycle after the first reset edge.
  logic last_rst_reg;
  logic last_init_done_reg;
  logic last_open_reg;
  logic last_accept_reg;
  logic last_loader_req_reg;
  always_ff @(posedge clk) begin
    last_rst_reg <= rst;
    last_init_done_reg <= init_done;
    last_open_reg <= open_access;
    last_accept_reg <= accept;
    last_loader_req_reg <= loader_req;
  end

  logic init_starts;
  assign init_starts = !last_rst_reg && last_init_done_reg && !init_done;

  a_init_meets_no_open_access :
  assert property (@(posedge clk) disable iff (!seen_reset_reg) init_starts |-> !last_open_reg)
  else $error("subsys: init started with an accepted bring-up access awaiting its response");

  a_init_meets_no_accept :
  assert property (@(posedge clk) disable iff (!seen_reset_reg) init_starts |-> !last_accept_reg)
  else $error("subsys: bring-up access accepted in the cycle before init_done fell");

  // The rule met with the loader requesting at the edge at which the init starts.
  c_init_starts_loader_requesting :
  cover property (@(posedge clk) disable iff (!seen_reset_reg) init_starts && last_loader_req_reg);

endmodule

bind kite_subsys kite_subsys_sva u_kite_subsys_sva (
    .clk(clk),
    .rst(rst),
    .init_done(init_done),
    .loader_req(jtag_dbg_req),
    .s_dbg_req(dbg_req),
    .s_dbg_grant(dbg_grant),
    .s_dbg_rvalid(dbg_rvalid)
);
