// Concurrent twins of the kite-scrub formal properties (kite-scrub memory scrubber:
// specification, "Verification plan for release 1.0"), one per proof, with the same shadows of
// the restart flag, gap and starvation counts and newer lanes; zero-wait forms hold in cycles
// where the grant equals the request and nothing is locked from the cycle before. Mapping: formal/kite_scrub/proofs.txt.
module ks_formal_twins_sva #(
    parameter integer RAM_BYTES_LOG2 = 13
) (
    input wire clk,
    input wire rst,
    input wire s_mem_req,
    input wire [RAM_BYTES_LOG2-3:0] s_mem_addr,
    input wire [3:0] s_mem_we,
    input wire s_mem_grant,
    input wire m_ram_req,
    input wire [RAM_BYTES_LOG2-3:0] m_ram_addr,
    input wire [3:0] m_ram_we,
    input wire m_ram_grant,
    input wire [1:0] owner,
    input wire init_active,
    input wire wb_pending,
    input wire [RAM_BYTES_LOG2-3:0] scrub_addr,
    input wire pass_active,
    input wire pass_done,
    input wire pass_end,
    input wire dphase_valid,
    input wire [RAM_BYTES_LOG2-3:0] dphase_addr,
    input wire scrub_en,
    input wire [15:0] interval,
    input wire [15:0] force_after,
    input wire [RAM_BYTES_LOG2-3:0] scrub_start,
    input wire [RAM_BYTES_LOG2-3:0] scrub_end,
    input wire range_write,
    input wire one_pass,
    input wire pass_start
);
  `include "ks_defs.vh"

  localparam integer AW = RAM_BYTES_LOG2 - 2;

  // Simulation-only checker state: valid from the first reset edge, so this one flag needs a
  // known power-up value; the design's own state never relies on one.
  /* verilator lint_off PROCASSINIT */
  logic armed_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk) if (rst) armed_reg <= 1'b1;

  logic prev_armed_reg;
  logic prev_rst_reg;
  logic prev_req_reg;
  logic prev_grant_reg;
  logic [1:0] prev_owner_reg;
  logic [AW-1:0] prev_addr_reg;
  logic [3:0] prev_we_reg;
  logic prev_mem_req_reg;
  logic prev_mem_grant_reg;
  logic prev_zero_wait_reg;
  logic restart_reg;
  logic [KS_COUNT_W-1:0] gap_reg;
  logic [KS_COUNT_W-1:0] starve_reg;
  logic [AW-1:0] tracked_addr_reg;
  logic [3:0] tracked_newer_reg;

  wire locked = prev_armed_reg && !prev_rst_reg && prev_req_reg && !prev_grant_reg;
  wire owner_master = owner == KS_OWNER_MASTER;
  wire owner_scrub = owner == KS_OWNER_SCRUB;
  wire owner_wb = owner == KS_OWNER_WRITEBACK;
  wire owner_init = owner == KS_OWNER_INIT;
  wire owner_engine = owner_scrub || owner_wb;
  wire granted = m_ram_req && m_ram_grant;
  wire restart_now = restart_reg && !(owner_scrub && !m_ram_grant);
  wire scrub_due = scrub_en && gap_reg >= interval && !restart_reg && (!one_pass || pass_active);
  wire steal_wanted = !init_active && (wb_pending || scrub_due);
  wire steal_forced = steal_wanted && starve_reg >= force_after;
  wire zero_wait = m_ram_grant == m_ram_req;
  wire [3:0] newer_lanes = granted && (owner_master || owner_init) ? m_ram_we : 4'b0000;
  wire [AW-1:0] range_offset = scrub_addr - scrub_start;
  wire [AW-1:0] range_span = scrub_end - scrub_start;

  always_ff @(posedge clk) begin
    prev_armed_reg <= armed_reg || rst;
    prev_rst_reg <= rst;
    prev_req_reg <= m_ram_req;
    prev_grant_reg <= m_ram_grant;
    prev_owner_reg <= owner;
    prev_addr_reg <= m_ram_addr;
    prev_we_reg <= m_ram_we;
    prev_mem_req_reg <= s_mem_req;
    prev_mem_grant_reg <= s_mem_grant;
    prev_zero_wait_reg <= zero_wait;
    if (rst) begin
      restart_reg <= 1'b0;
      gap_reg <= {KS_COUNT_W{1'b0}};
      starve_reg <= {KS_COUNT_W{1'b0}};
    end else begin
      restart_reg <= range_write || pass_start || (restart_reg && !restart_now);
      if (owner_scrub && m_ram_grant) gap_reg <= {{(KS_COUNT_W - 1) {1'b0}}, 1'b1};
      else if (gap_reg != KS_COUNT_MAX) gap_reg <= gap_reg + 1'b1;
      if (!steal_wanted || owner_engine) starve_reg <= {KS_COUNT_W{1'b0}};
      else if (starve_reg != KS_COUNT_MAX) starve_reg <= starve_reg + 1'b1;
    end
    if (dphase_valid && !wb_pending) begin
      tracked_addr_reg  <= dphase_addr;
      tracked_newer_reg <= m_ram_addr == dphase_addr ? newer_lanes : 4'b0000;
    end else if (m_ram_addr == tracked_addr_reg) begin
      tracked_newer_reg <= tracked_newer_reg | newer_lanes;
    end
  end

  a_twin_master_same_cycle :
  assert property (@(posedge clk) armed_reg && owner_master && s_mem_req |->
      s_mem_grant == m_ram_grant && m_ram_req && m_ram_addr == s_mem_addr && m_ram_we == s_mem_we);
  a_twin_owner_locked :
  assert property (@(posedge clk) armed_reg && locked |-> owner == prev_owner_reg &&
      (prev_owner_reg == KS_OWNER_MASTER ? (s_mem_req || !m_ram_req) :
       (m_ram_req && m_ram_addr == prev_addr_reg && m_ram_we == prev_we_reg)));
  a_twin_idle_steal_no_pause :
  assert property (@(posedge clk) armed_reg && s_mem_req && !locked && !init_active && owner_engine |->
      steal_forced);
  a_twin_zero_wait_pause :
  assert property (@(posedge clk) armed_reg && zero_wait && !locked && s_mem_req && !s_mem_grant |->
      owner_init || (owner_engine && steal_forced));
  a_twin_forced_steal_one_pause :
  assert property (@(posedge clk) armed_reg && prev_armed_reg && !prev_rst_reg && prev_zero_wait_reg &&
      zero_wait && force_after != 16'd0 && prev_mem_req_reg && !prev_mem_grant_reg && prev_grant_reg &&
      (prev_owner_reg == KS_OWNER_SCRUB || prev_owner_reg == KS_OWNER_WRITEBACK) && s_mem_req &&
      !init_active |-> s_mem_grant);
  a_twin_wb_no_newer_data :
  assert property (@(posedge clk) armed_reg && owner_wb && granted |->
      m_ram_addr == tracked_addr_reg && (m_ram_we & tracked_newer_reg) == 4'b0000);
  a_twin_scrub_addr_in_range :
  assert property (@(posedge clk) armed_reg && !restart_reg |-> range_offset <= range_span);
  a_twin_one_pass_stops :
  assert property (@(posedge clk) armed_reg && one_pass && !pass_active && !locked |-> !owner_scrub);
  a_twin_pass_done_at_end :
  assert property (@(posedge clk) armed_reg && !rst && pass_done |->
      owner_scrub && granted && m_ram_addr == scrub_end && !restart_reg);
  a_twin_pass_end_active :
  assert property (@(posedge clk) armed_reg && !rst && pass_end |-> pass_done && pass_active && one_pass);

endmodule

bind kite_scrub ks_formal_twins_sva #(
    .RAM_BYTES_LOG2(RAM_BYTES_LOG2)
) u_ks_formal_twins_sva (
    .clk(clk),
    .rst(rst),
    .s_mem_req(s_mem_req),
    .s_mem_addr(s_mem_addr),
    .s_mem_we(s_mem_we),
    .s_mem_grant(s_mem_grant),
    .m_ram_req(m_ram_req),
    .m_ram_addr(m_ram_addr),
    .m_ram_we(m_ram_we),
    .m_ram_grant(m_ram_grant),
    .owner(owner),
    .init_active(init_active),
    .wb_pending(wb_pending),
    .scrub_addr(scrub_addr),
    .pass_active(pass_active),
    .pass_done(pass_done),
    .pass_end(pass_end),
    .dphase_valid(dphase_valid),
    .dphase_addr(dphase_addr),
    .scrub_en(scrub_en),
    .interval(interval),
    .force_after(force_after),
    .scrub_start(scrub_start),
    .scrub_end(scrub_end),
    .range_write(range_write),
    .one_pass(one_pass),
    .pass_start(pass_start)
);
