// Formal harness for the whole of kite_scrub (kite-scrub memory scrubber: specification,
// "Verification plan for release 1.0"). Master port, RAM grant and read data, APB and rst are
// free; the APB requester keeps its transfer stable from setup to access phase. With
// ZERO_WAIT the RAM grants every request in its cycle and FORCE_AFTER is at least 1. The
// design starts in any state; checks start at the first reset edge. The restart flag, gap and
// starvation counts and the newer-lane record are harness shadows written from the
// specification's rules, read from the block's nets named in section "Units". GROUP 1 asserts
// only the properties that compare the owner with the shadow starvation count
// (idle_steal_no_pause), with the invariants that equate those shadows and the lock with the
// engine's registers (asserted, so proved with it and making it inductive), GROUP 0 all others;
// GROUP 2 is GROUP 0 without the two properties over whole word addresses.
module kite_scrub_props #(
    parameter integer RAM_BYTES_LOG2 = 13,
    parameter integer INIT_ON_RESET = 1,
    parameter integer ZERO_WAIT = 0,
    parameter integer GROUP = 0
) (
    input wire clk,
    input wire rst,
    input wire s_mem_req,
    input wire [RAM_BYTES_LOG2-3:0] s_mem_addr,
    input wire [3:0] s_mem_we,
    input wire [31:0] s_mem_wdata,
    input wire m_ram_grant,
    input wire [51:0] m_ram_rdata,
    input wire s_apb_psel,
    input wire s_apb_penable,
    input wire s_apb_pwrite,
    input wire [11:0] s_apb_paddr,
    input wire [31:0] s_apb_pwdata
);
  localparam integer AW = RAM_BYTES_LOG2 - 2;
  localparam [1:0] OWNER_MASTER = 2'd0;
  localparam [1:0] OWNER_SCRUB = 2'd1;
  localparam [1:0] OWNER_WRITEBACK = 2'd2;
  localparam [1:0] OWNER_INIT = 2'd3;
  localparam [15:0] COUNT_MAX = 16'hFFFF;

  wire s_mem_grant;
  wire [31:0] s_mem_rdata;
  wire [3:0] s_mem_rerr;
  wire m_ram_req;
  wire [AW-1:0] m_ram_addr;
  wire [3:0] m_ram_we;
  wire [51:0] m_ram_wdata;
  wire init_done;
  wire irq_uncorrectable;
  wire irq_correctable;
  wire irq_pass;
  wire [31:0] s_apb_prdata;
  wire s_apb_pready;
  wire s_apb_pslverr;

  kite_scrub #(
      .RAM_BYTES_LOG2(RAM_BYTES_LOG2),
      .INIT_ON_RESET (INIT_ON_RESET)
  ) u_dut (
      .clk(clk),
      .rst(rst),
      .s_mem_req(s_mem_req),
      .s_mem_addr(s_mem_addr),
      .s_mem_we(s_mem_we),
      .s_mem_wdata(s_mem_wdata),
      .s_mem_grant(s_mem_grant),
      .s_mem_rdata(s_mem_rdata),
      .s_mem_rerr(s_mem_rerr),
      .m_ram_req(m_ram_req),
      .m_ram_addr(m_ram_addr),
      .m_ram_we(m_ram_we),
      .m_ram_wdata(m_ram_wdata),
      .m_ram_grant(m_ram_grant),
      .m_ram_rdata(m_ram_rdata),
      .init_done(init_done),
      .irq_uncorrectable(irq_uncorrectable),
      .irq_correctable(irq_correctable),
      .irq_pass(irq_pass),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr)
  );

  // Nets of section "Units": the owner and the engine's state, the registers' outputs.
  wire [1:0] owner = u_dut.owner;
  wire init_active = u_dut.init_active;
  wire wb_pending = u_dut.wb_pending;
  wire [AW-1:0] scrub_addr = u_dut.scrub_addr;
  wire pass_active = u_dut.pass_active;
  wire pass_done = u_dut.pass_done;
  wire pass_end = u_dut.pass_end;
  wire dphase_valid = u_dut.dphase_valid;
  wire [AW-1:0] dphase_addr = u_dut.dphase_addr;
  wire [3:0] rd_lane_ce = u_dut.rd_lane_ce;
  wire scrub_en = u_dut.scrub_en;
  wire wb_en = u_dut.wb_en;
  wire [15:0] interval = u_dut.interval;
  wire [15:0] force_after = u_dut.force_after;
  wire [AW-1:0] scrub_start = u_dut.scrub_start;
  wire [AW-1:0] scrub_end = u_dut.scrub_end;
  wire range_write = u_dut.range_write;
  wire one_pass = u_dut.one_pass;
  wire pass_start = u_dut.pass_start;
  // The engine's own lock, restart flag and counts, for the shadow invariants only.
  wire eng_lock = u_dut.u_engine.lock_reg;
  wire eng_restart = u_dut.u_engine.restart_pending_reg;
  wire [15:0] eng_gap = u_dut.u_engine.gap_count_reg;
  wire [15:0] eng_starve = u_dut.u_engine.starve_count_reg;

  // ---------------------------------------------------------------- environment
  reg prev_psel = 1'b0;
  reg prev_penable = 1'b0;
  reg prev_pwrite = 1'b0;
  reg [11:0] prev_paddr = 12'd0;
  reg [31:0] prev_pwdata = 32'd0;
  always @(posedge clk) begin
    prev_psel <= s_apb_psel;
    prev_penable <= s_apb_penable;
    prev_pwrite <= s_apb_pwrite;
    prev_paddr <= s_apb_paddr;
    prev_pwdata <= s_apb_pwdata;
  end
  // An access phase follows its setup phase with the same transfer.
  always @* begin
    if (s_apb_psel && s_apb_penable) begin
      assume (prev_psel && !prev_penable && s_apb_pwrite == prev_pwrite && s_apb_paddr == prev_paddr &&
              s_apb_pwdata == prev_pwdata);
    end
    if (ZERO_WAIT != 0) begin
      assume (m_ram_grant == m_ram_req);
      assume (force_after != 16'd0);
    end
  end

  // ---------------------------------------------------------------- shadows
  reg armed = 1'b0;  // a reset edge has passed
  reg prev_armed = 1'b0;
  reg prev_rst = 1'b0;
  reg prev_req = 1'b0;
  reg prev_grant = 1'b0;
  reg [1:0] prev_owner = 2'd0;
  reg [AW-1:0] prev_addr = {AW{1'b0}};
  reg [3:0] prev_we = 4'd0;
  reg prev_mem_req = 1'b0;
  reg prev_mem_grant = 1'b0;
  reg sh_restart = 1'b0;
  reg [15:0] sh_gap = 16'd0;
  reg [15:0] sh_starve = 16'd0;
  reg [AW-1:0] tr_addr = {AW{1'b0}};
  reg [3:0] tr_newer = 4'd0;

  wire sh_lock = prev_armed && !prev_rst && prev_req && !prev_grant;
  wire scrub_waiting = owner == OWNER_SCRUB && !m_ram_grant;
  wire restart_now = sh_restart && !scrub_waiting;
  wire sh_due = scrub_en && sh_gap >= interval && !sh_restart && (!one_pass || pass_active);
  wire sh_wanted = !init_active && (wb_pending || sh_due);
  wire sh_forced = sh_wanted && sh_starve >= force_after;
  wire engine_owner = owner == OWNER_SCRUB || owner == OWNER_WRITEBACK;
  wire granted = m_ram_req && m_ram_grant;
  wire [3:0] newer_lanes = granted && (owner == OWNER_MASTER || owner == OWNER_INIT) ? m_ram_we : 4'd0;
  wire [AW-1:0] range_offset = scrub_addr - scrub_start;
  wire [AW-1:0] range_span = scrub_end - scrub_start;

  always @(posedge clk) begin
    if (rst) armed <= 1'b1;
    prev_armed <= armed || rst;
    prev_rst <= rst;
    prev_req <= m_ram_req;
    prev_grant <= m_ram_grant;
    prev_owner <= owner;
    prev_addr <= m_ram_addr;
    prev_we <= m_ram_we;
    prev_mem_req <= s_mem_req;
    prev_mem_grant <= s_mem_grant;
    if (rst) begin
      sh_restart <= 1'b0;
      sh_gap <= 16'd0;
      sh_starve <= 16'd0;
    end else begin
      sh_restart <= range_write || pass_start || (sh_restart && !restart_now);
      sh_gap <= owner == OWNER_SCRUB && m_ram_grant ? 16'd1 : (sh_gap == COUNT_MAX ? COUNT_MAX : sh_gap + 16'd1);
      sh_starve <= !sh_wanted || engine_owner ? 16'd0 : (sh_starve == COUNT_MAX ? COUNT_MAX : sh_starve + 16'd1);
    end
    // The read that may find a write-back, and the lanes written since (its data phase included).
    if (dphase_valid && !wb_pending) begin
      tr_addr  <= dphase_addr;
      tr_newer <= m_ram_addr == dphase_addr ? newer_lanes : 4'd0;
    end else if (m_ram_addr == tr_addr) begin
      tr_newer <= tr_newer | newer_lanes;
    end
  end

  // ---------------------------------------------------------------- properties
  always @* begin
    if (armed && GROUP == 1) begin
      // Shadow invariants: from the first reset edge the shadows follow the engine's registers.
      f_shadow_lock : assert (sh_lock == eng_lock);
      f_shadow_restart : assert (sh_restart == eng_restart);
      f_shadow_gap : assert (sh_gap == eng_gap);
      f_shadow_starve : assert (sh_starve == eng_starve);
      // idle_steal_no_pause
      if (s_mem_req && !sh_lock && !init_active && engine_owner) begin
        f_idle_steal_no_pause : assert (sh_forced);
      end
      if (ZERO_WAIT != 0 && s_mem_req && !s_mem_grant) begin
        f_zero_wait_pause : assert (owner == OWNER_INIT || (engine_owner && sh_forced));
      end
    end
    if (armed && GROUP != 1) begin
      // master_same_cycle
      if (owner == OWNER_MASTER && s_mem_req) begin
        f_master_same_cycle :
        assert (s_mem_grant == m_ram_grant && m_ram_req && m_ram_addr == s_mem_addr && m_ram_we == s_mem_we);
      end
      // owner_locked
      if (sh_lock) begin
        f_owner_locked :
        assert (owner == prev_owner &&
                (prev_owner == OWNER_MASTER ? (s_mem_req || !m_ram_req) :
                 (m_ram_req && m_ram_addr == prev_addr && m_ram_we == prev_we)));
      end
      // forced_steal_one_pause
      if (ZERO_WAIT != 0 && prev_armed && !prev_rst && prev_mem_req && !prev_mem_grant && prev_grant &&
          (prev_owner == OWNER_SCRUB || prev_owner == OWNER_WRITEBACK) && s_mem_req && !init_active) begin
        f_forced_steal_one_pause : assert (s_mem_grant);
      end
      // wb_no_newer_data
      if (GROUP == 0 && owner == OWNER_WRITEBACK && granted) begin
        f_wb_no_newer_data : assert (m_ram_addr == tr_addr && (m_ram_we & tr_newer) == 4'd0);
      end
      // scrub_addr_in_range
      if (GROUP == 0 && !sh_restart) begin
        f_scrub_addr_in_range : assert (range_offset <= range_span);
      end
      // one_pass_stops
      if (one_pass && !pass_active && !sh_lock) begin
        f_one_pass_stops : assert (owner != OWNER_SCRUB);
      end
      // pass_end_at_end
      if (!rst && pass_done) begin
        f_pass_done_at_end :
        assert (owner == OWNER_SCRUB && granted && m_ram_addr == scrub_end && !sh_restart);
      end
      if (!rst && pass_end) begin
        f_pass_end_active : assert (pass_done && pass_active && one_pass);
      end
    end
  end

  // ---------------------------------------------------------------- covers
  always @* begin
    if (armed && !rst) begin
      c_forced_steal : cover (s_mem_req && engine_owner && m_ram_grant);
      c_wb_granted : cover (owner == OWNER_WRITEBACK && granted);
      c_master_waits_behind_scrub :
      cover (sh_lock && owner == OWNER_SCRUB && s_mem_req && !s_mem_grant);
      c_range_write_locked : cover (range_write && owner == OWNER_SCRUB && sh_lock);
      c_one_pass_done : cover (pass_end);
      c_wb_refused_slot_full : cover (dphase_valid && rd_lane_ce != 4'd0 && wb_en && wb_pending);
    end
  end

endmodule
