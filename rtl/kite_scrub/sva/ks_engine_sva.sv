// Bound checker for kite_scrub's engine, from the specification's Ownership and cycle rules
// and Scrub engine sections: the concurrent twins of the formal properties on stealing, the
// scrub range and one-pass mode, and the test plan's engine cover points.
module ks_engine_sva #(
    parameter integer RAM_BYTES_LOG2 = 13
) (
    input wire clk,
    input wire rst,
    input wire s_mem_req,
    input wire s_mem_grant,
    input wire m_ram_req,
    input wire [RAM_BYTES_LOG2-3:0] m_ram_addr,
    input wire m_ram_grant,
    input wire [1:0] owner,
    input wire lock_reg,
    input wire init_active_reg,
    input wire steal_forced,
    input wire scrub_due,
    input wire [15:0] force_after,
    input wire wb_pending_reg,
    input wire wb_found,
    input wire wb_cancel,
    input wire wb_granted,
    input wire restart_pending_reg,
    input wire [RAM_BYTES_LOG2-3:0] scrub_addr_reg,
    input wire [RAM_BYTES_LOG2-3:0] scrub_start,
    input wire [RAM_BYTES_LOG2-3:0] scrub_end,
    input wire range_write,
    input wire one_pass,
    input wire pass_start,
    input wire pass_active_reg,
    input wire pass_done,
    input wire pass_end
);
  `include "ks_defs.vh"

  localparam integer AW = RAM_BYTES_LOG2 - 2;
  localparam [AW-1:0] LAST_WORD = {AW{1'b1}};

  // Simulation-only checker state: valid from the first reset edge, so this one flag needs
  // a known power-up value; the design's own state never relies on one.
  /* verilator lint_off PROCASSINIT */
  logic seen_reset_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk) if (rst) seen_reset_reg <= 1'b1;

  logic owner_master;
  logic owner_steal;
  logic scrub_read_granted;
  logic [AW-1:0] addr_offset;
  logic [AW-1:0] range_span;
  logic steal_paused_master_reg;

  always_comb begin
    owner_master = (owner == KS_OWNER_MASTER);
    owner_steal = (owner == KS_OWNER_SCRUB) || (owner == KS_OWNER_WRITEBACK);
    scrub_read_granted = (owner == KS_OWNER_SCRUB) && m_ram_req && m_ram_grant;
    // Position of the scrub address in the circular range, and the range's last position.
    addr_offset = scrub_addr_reg - scrub_start;
    range_span = scrub_end - scrub_start;
  end

  // A granted steal that paused a requesting master in the previous cycle.
  always_ff @(posedge clk) begin
    if (rst) steal_paused_master_reg <= 1'b0;
    else steal_paused_master_reg <= s_mem_req && owner_steal && m_ram_grant;
  end

  // Twin of idle_steal_no_pause: under a requesting master, with no lock and init not active,
  // the engine takes the port only with a forced steal, so an idle-cycle scrub read or
  // write-back never pauses the master.
  a_idle_steal_no_pause :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      (s_mem_req && !lock_reg && !init_active_reg && !owner_master) |-> steal_forced)
  else $error("scrub: engine took the port from a requesting master without a forced steal");

  // Twin of forced_steal_one_pause: after a granted steal paused it, a master that still
  // requests is granted in the next cycle by a RAM that grants in that cycle, when
  // FORCE_AFTER is at least 1 and init has not started.
  a_forced_steal_one_pause :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (steal_paused_master_reg && s_mem_req && m_ram_grant && !init_active_reg
      && (force_after != 16'd0)) |-> s_mem_grant)
  else $error("scrub: master paused a second cycle after a forced steal");

  // Twin of scrub_addr_in_range.
  a_scrub_addr_in_range :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      !restart_pending_reg |-> (addr_offset <= range_span))
  else
    $error(
        "scrub: scrub address %h outside the range %h..%h", scrub_addr_reg, scrub_start, scrub_end
    );

  // Twin of one_pass_stops: between passes no scrub read is presented unless locked.
  a_one_pass_stops :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (one_pass && !pass_active_reg && !lock_reg) |-> (owner != KS_OWNER_SCRUB))
  else $error("scrub: scrub read presented in one-pass mode with no pass active");

  // Twin of pass_end_at_end: a pass completes only at the grant of a read of the end word,
  // never at a restart, and a one-pass pass ends only while active in one-pass mode.
  a_pass_end_at_end :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      pass_done |-> (scrub_read_granted && (m_ram_addr == scrub_end) && !restart_pending_reg))
  else $error("scrub: pass completed at word %h, range end %h", m_ram_addr, scrub_end);

  a_pass_end_one_pass :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      pass_end |-> (pass_done && one_pass && pass_active_reg))
  else $error("scrub: one-pass pass ended outside an active pass");

  // Cover points of the test plan.
  c_wb_refused_slot_full :
  cover property (@(posedge clk) disable iff (rst) wb_found && wb_pending_reg);
  c_wb_found_in_init :
  cover property (@(posedge clk) disable iff (rst) wb_found && init_active_reg);
  c_wb_cancelled_by_init :
  cover property (@(posedge clk) disable iff (rst) wb_pending_reg && wb_cancel && !wb_granted);
  c_range_write_idle :
  cover property (@(posedge clk) disable iff (rst)
      range_write && !scrub_due && (owner != KS_OWNER_SCRUB));
  c_range_write_wanted :
  cover property (@(posedge clk) disable iff (rst)
      range_write && scrub_due && (owner != KS_OWNER_SCRUB));
  c_range_write_granted :
  cover property (@(posedge clk) disable iff (rst) range_write && scrub_read_granted);
  c_range_write_locked :
  cover property (@(posedge clk) disable iff (rst)
      range_write && (owner == KS_OWNER_SCRUB) && !m_ram_grant);
  c_restart_at_locked_grant :
  cover property (@(posedge clk) disable iff (rst) restart_pending_reg && scrub_read_granted);
  c_range_wrap_through_top :
  cover property (@(posedge clk) disable iff (rst)
      scrub_read_granted && (m_ram_addr == LAST_WORD) && (scrub_start > scrub_end));
  c_range_one_word :
  cover property (@(posedge clk) disable iff (rst) pass_done && (scrub_start == scrub_end));
  c_one_pass_done :
  cover property (@(posedge clk) disable iff (rst) pass_end);
  c_one_pass_forced :
  cover property (@(posedge clk) disable iff (rst)
      one_pass && pass_active_reg && s_mem_req && scrub_read_granted);
  c_pass_cmd_while_active :
  cover property (@(posedge clk) disable iff (rst) pass_start && pass_active_reg);
  c_one_pass_cleared :
  cover property (@(posedge clk) disable iff (rst) pass_active_reg && !one_pass && !pass_start);

endmodule

bind ks_engine ks_engine_sva #(
    .RAM_BYTES_LOG2(RAM_BYTES_LOG2)
) u_ks_engine_sva (
    .clk(clk),
    .rst(rst),
    .s_mem_req(s_mem_req),
    .s_mem_grant(s_mem_grant),
    .m_ram_req(m_ram_req),
    .m_ram_addr(m_ram_addr),
    .m_ram_grant(m_ram_grant),
    .owner(owner),
    .lock_reg(lock_reg),
    .init_active_reg(init_active_reg),
    .steal_forced(steal_forced),
    .scrub_due(scrub_due),
    .force_after(force_after),
    .wb_pending_reg(wb_pending_reg),
    .wb_found(wb_found),
    .wb_cancel(wb_cancel),
    .wb_granted(wb_granted),
    .restart_pending_reg(restart_pending_reg),
    .scrub_addr_reg(scrub_addr_reg),
    .scrub_start(scrub_start),
    .scrub_end(scrub_end),
    .range_write(range_write),
    .one_pass(one_pass),
    .pass_start(pass_start),
    .pass_active_reg(pass_active_reg),
    .pass_done(pass_done),
    .pass_end(pass_end)
);
