// kite-scrub engine: RAM-port owner choice and lock, scrub engine with its range,
// restart, one-pass mode and starvation bound, write-back slot, init engine and
// the data-phase flags. The owner depends on registered state and this cycle's
// s_mem_req only, never on m_ram_grant, so no combinational loop forms through the RAM.
module ks_engine #(
    parameter integer RAM_BYTES_LOG2 = 13,
    parameter integer INIT_ON_RESET  = 1
) (
    input wire clk,
    input wire rst,

    // Master port, request side.
    input  wire                      s_mem_req,
    input  wire [RAM_BYTES_LOG2-3:0] s_mem_addr,
    input  wire [               3:0] s_mem_we,
    output wire                      s_mem_grant,

    // RAM port, request side.
    output wire                      m_ram_req,
    output wire [RAM_BYTES_LOG2-3:0] m_ram_addr,
    output wire [               3:0] m_ram_we,
    input  wire                      m_ram_grant,

    // Control from the registers.
    input wire                      scrub_en,
    input wire                      wb_en,
    input wire [              15:0] interval,
    input wire [              15:0] force_after,
    input wire                      init_start,
    input wire [RAM_BYTES_LOG2-3:0] scrub_start,
    input wire [RAM_BYTES_LOG2-3:0] scrub_end,
    input wire                      range_write,
    input wire                      one_pass,
    input wire                      pass_start,
    input wire                      inject_armed,
    input wire [               1:0] inject_lane,

    // Decoded read data of this cycle.
    input wire [ 3:0] rd_lane_ce,
    input wire [31:0] rd_data_fixed,

    // Owner, write-data select and injection for the data path.
    output wire [ 1:0] owner,
    output wire        wdata_master,
    output wire        wdata_wb,
    output wire [31:0] wb_data,
    output wire [ 3:0] inject_master,
    output wire [ 3:0] inject_engine,
    output wire [ 3:0] inject_apply,

    // Data phase of this cycle.
    output wire                      dphase_valid,
    output wire                      dphase_master,
    output wire                      dphase_scrub,
    output wire [RAM_BYTES_LOG2-3:0] dphase_addr,

    // State levels and events of the edge ending this cycle.
    output wire                      init_active,
    output wire                      wb_pending,
    output wire [RAM_BYTES_LOG2-3:0] scrub_addr,
    output wire                      pass_active,
    output wire                      pass_done,
    output wire                      pass_end,
    output wire                      wb_done,
    output wire [               1:0] wb_dropped,
    output wire                      inject_taken
);
  `include "ks_defs.vh"

  localparam integer AW = RAM_BYTES_LOG2 - 2;
  localparam INIT_ACTIVE_RESET = (INIT_ON_RESET != 0);

  // Owner lock: the port carried an un-granted request in the previous cycle.
  reg                   lock_reg;
  reg  [           1:0] lock_owner_reg;
  // Data phase: which read, if any, returns data in this cycle, and its word.
  reg                   dphase_master_reg;
  reg                   dphase_scrub_reg;
  reg  [        AW-1:0] dphase_addr_reg;
  // Write-back slot. Address, lanes and data are loaded with the pending flag
  // and read only while it is set, so they need no reset.
  reg                   wb_pending_reg;
  reg                   wb_pending_next;
  reg  [        AW-1:0] wb_addr_reg;
  reg  [        AW-1:0] wb_addr_next;
  reg  [           3:0] wb_lanes_reg;
  reg  [           3:0] wb_lanes_next;
  reg  [          31:0] wb_data_reg;
  reg  [          31:0] wb_data_next;
  // Scrub engine.
  reg  [        AW-1:0] scrub_addr_reg;
  reg  [        AW-1:0] scrub_addr_next;
  reg  [KS_COUNT_W-1:0] gap_count_reg;
  wire [KS_COUNT_W-1:0] gap_count_next;
  reg  [KS_COUNT_W-1:0] starve_count_reg;
  wire [KS_COUNT_W-1:0] starve_count_next;
  reg                   restart_pending_reg;
  wire                  restart_pending_next;
  reg                   pass_active_reg;
  reg                   pass_active_next;
  // Init engine.
  reg                   init_active_reg;
  reg                   init_active_next;
  reg  [        AW-1:0] init_addr_reg;
  reg  [        AW-1:0] init_addr_next;

  // Owner choice: one candidate for an idle and one for a requesting master.
  wire                  scrub_due;
  wire                  steal_wanted;
  wire                  steal_forced;
  wire [           1:0] steal_owner;
  wire [           1:0] idle_owner;
  wire [           1:0] busy_owner;
  wire                  idle_is_master;
  wire                  busy_is_master;
  reg  [        AW-1:0] idle_engine_addr;
  reg  [        AW-1:0] busy_engine_addr;
  reg  [           3:0] idle_engine_we;
  reg  [           3:0] busy_engine_we;
  wire                  master_addr_sel;
  wire                  master_we_sel;
  wire [        AW-1:0] engine_addr;
  wire [           3:0] engine_we;
  wire                  owner_scrub;
  wire                  owner_wb;
  wire                  owner_init;

  // Grants of this cycle.
  wire                  scrub_granted;
  wire                  wb_granted;
  wire                  init_granted;
  wire                  master_read_granted;
  wire                  master_write_granted;

  // Scrub range and restart.
  wire                  scrub_at_end;
  wire                  scrub_held;
  wire                  restart_now;

  // Write-back bookkeeping.
  wire                  init_cmd_taken;
  wire                  wb_found;
  wire [           3:0] dphase_overwritten;
  wire [           3:0] found_lanes;
  wire                  wb_take;
  wire                  wb_refused;
  wire [           3:0] slot_overwritten;
  wire [           3:0] slot_lanes_left;
  wire                  wb_cancel;
  wire                  wb_lost;

  // Injection.
  wire [           3:0] inject_lane_onehot;

  // A steal is wanted once init is over and a write-back waits or a scrub
  // read is due; it waits for an idle master cycle unless starved too long.
  // No read is due while a restart waits, nor in one-pass mode between passes.
  assign scrub_due = scrub_en & (gap_count_reg >= interval) & ~restart_pending_reg &
      (~one_pass | pass_active_reg);
  assign steal_wanted = ~init_active_reg & (wb_pending_reg | scrub_due);
  assign steal_forced = steal_wanted & (starve_count_reg >= force_after);
  assign steal_owner = wb_pending_reg ? KS_OWNER_WRITEBACK : KS_OWNER_SCRUB;

  // Everything but s_mem_req is registered, so both candidates, with their
  // engine address and enables, are ready early and the late request only
  // picks one of them.
  assign idle_owner = lock_reg ? lock_owner_reg : init_active_reg ? KS_OWNER_INIT :
      steal_wanted ? steal_owner : KS_OWNER_MASTER;
  assign busy_owner = lock_reg ? lock_owner_reg : init_active_reg ? KS_OWNER_INIT :
      steal_forced ? steal_owner : KS_OWNER_MASTER;
  assign idle_is_master = (idle_owner == KS_OWNER_MASTER);
  assign busy_is_master = (busy_owner == KS_OWNER_MASTER);
  assign owner = s_mem_req ? busy_owner : idle_owner;

  assign owner_scrub = (owner == KS_OWNER_SCRUB);
  assign owner_wb = (owner == KS_OWNER_WRITEBACK);
  assign owner_init = (owner == KS_OWNER_INIT);

  always @(*) begin
    case (idle_owner)
      KS_OWNER_WRITEBACK: begin
        idle_engine_addr = wb_addr_reg;
        idle_engine_we   = wb_lanes_reg;
      end
      KS_OWNER_INIT: begin
        idle_engine_addr = init_addr_reg;
        idle_engine_we   = 4'b1111;
      end
      default: begin
        idle_engine_addr = scrub_addr_reg;
        idle_engine_we   = 4'b0000;
      end
    endcase
    case (busy_owner)
      KS_OWNER_WRITEBACK: begin
        busy_engine_addr = wb_addr_reg;
        busy_engine_we   = wb_lanes_reg;
      end
      KS_OWNER_INIT: begin
        busy_engine_addr = init_addr_reg;
        busy_engine_we   = 4'b1111;
      end
      default: begin
        busy_engine_addr = scrub_addr_reg;
        busy_engine_we   = 4'b0000;
      end
    endcase
  end

  // RAM port: the master's address and enables pass one select level, whose
  // select and other input are ready in parallel. A locked master that
  // withdraws its request leaves the port without a request for that cycle;
  // only the master can drop m_ram_req.
  assign master_addr_sel = s_mem_req ? busy_is_master : idle_is_master;
  assign master_we_sel = s_mem_req & busy_is_master;
  assign engine_addr = s_mem_req ? busy_engine_addr : idle_engine_addr;
  assign engine_we = s_mem_req ? busy_engine_we : idle_engine_we;

  assign m_ram_req = s_mem_req | ~idle_is_master;
  assign m_ram_addr = master_addr_sel ? s_mem_addr : engine_addr;
  assign m_ram_we = master_we_sel ? s_mem_we : engine_we;
  assign s_mem_grant = master_we_sel & m_ram_grant;

  // Write data: the master's code word under MASTER and SCRUB (a scrub read
  // writes nothing), else the engine's.
  assign wdata_master = s_mem_req ? (busy_is_master | (busy_owner == KS_OWNER_SCRUB)) :
      (idle_is_master | (idle_owner == KS_OWNER_SCRUB));
  assign wdata_wb = s_mem_req ? (busy_owner == KS_OWNER_WRITEBACK) :
      (idle_owner == KS_OWNER_WRITEBACK);

  assign scrub_granted = owner_scrub & m_ram_grant;
  assign wb_granted = owner_wb & m_ram_grant;
  assign init_granted = owner_init & m_ram_grant;
  assign master_read_granted = s_mem_grant & (s_mem_we == 4'b0000);
  assign master_write_granted = s_mem_grant & (s_mem_we != 4'b0000);

  // Scrub engine: the address walks the circular range [start, end] and a
  // pass ends at the grant of the end word; the gap count paces the reads and
  // the starvation count bounds how long a wanted steal may wait.
  assign gap_count_next = scrub_granted ? {{(KS_COUNT_W - 1) {1'b0}}, 1'b1} :
      (gap_count_reg == KS_COUNT_MAX) ? gap_count_reg : gap_count_reg + 1'b1;
  assign starve_count_next = (~steal_wanted | owner_scrub | owner_wb) ? {KS_COUNT_W{1'b0}} :
      (starve_count_reg == KS_COUNT_MAX) ? starve_count_reg : starve_count_reg + 1'b1;

  // A range write or a pass command restarts the walk at the new start, but
  // never moves a scrub read that is on the port un-granted: the restart
  // waits for its grant.
  assign scrub_at_end = (scrub_addr_reg == scrub_end);
  assign scrub_held = owner_scrub & ~m_ram_grant;
  assign restart_now = restart_pending_reg & ~scrub_held;
  assign restart_pending_next = range_write | pass_start | (restart_pending_reg & scrub_held);

  always @(*) begin
    scrub_addr_next = scrub_addr_reg;
    if (restart_now) begin
      scrub_addr_next = scrub_start;
    end else if (scrub_granted) begin
      scrub_addr_next = scrub_at_end ? scrub_start : scrub_addr_reg + 1'b1;
    end
  end

  // One-pass mode: a command starts a pass, the grant of the end word ends
  // it; continuous mode keeps no pass active.
  always @(*) begin
    pass_active_next = pass_active_reg;
    if (pass_start) begin
      pass_active_next = 1'b1;
    end else if (~one_pass | pass_end) begin
      pass_active_next = 1'b0;
    end
  end

  // A command while init runs is ignored.
  assign init_cmd_taken = init_start & ~init_active_reg;

  // Write-back found in this data phase: the correctable lanes, less those a
  // master write granted in this same cycle to the same word makes newer.
  assign wb_found = dphase_valid & wb_en & (rd_lane_ce != 4'b0000);
  assign dphase_overwritten = (master_write_granted & (s_mem_addr == dphase_addr_reg)) ?
      s_mem_we : 4'b0000;
  assign found_lanes = rd_lane_ce & ~dphase_overwritten;
  assign wb_take = wb_found & ~wb_pending_reg & ~init_active_reg & ~init_cmd_taken &
      (found_lanes != 4'b0000);
  assign wb_refused = wb_found & ~wb_take;

  // Pending slot: a granted master write to its word removes the lanes it
  // writes; an init command cancels it unless the write-back is on the port.
  assign slot_overwritten = (master_write_granted & (s_mem_addr == wb_addr_reg)) ?
      s_mem_we : 4'b0000;
  assign slot_lanes_left = wb_lanes_reg & ~slot_overwritten;
  assign wb_cancel = init_cmd_taken & ~owner_wb;
  assign wb_lost = wb_pending_reg & ~wb_granted & ((slot_lanes_left == 4'b0000) | wb_cancel);

  always @(*) begin
    wb_pending_next = wb_pending_reg;
    wb_addr_next = wb_addr_reg;
    wb_lanes_next = wb_lanes_reg;
    wb_data_next = wb_data_reg;
    if (wb_pending_reg) begin
      if (wb_granted | wb_lost) begin
        wb_pending_next = 1'b0;
      end else begin
        wb_lanes_next = slot_lanes_left;
      end
    end else if (wb_take) begin
      wb_pending_next = 1'b1;
      wb_addr_next = dphase_addr_reg;
      wb_lanes_next = found_lanes;
      wb_data_next = rd_data_fixed;
    end
  end

  // Init engine: one word per grant from word 0, ending at the grant of the
  // last word, when the address has wrapped back to 0.
  always @(*) begin
    init_active_next = init_active_reg;
    init_addr_next   = init_addr_reg;
    if (init_cmd_taken) begin
      init_active_next = 1'b1;
      init_addr_next   = {AW{1'b0}};
    end else if (init_granted) begin
      init_addr_next = init_addr_reg + 1'b1;
      if (&init_addr_reg) begin
        init_active_next = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      lock_reg <= 1'b0;
      lock_owner_reg <= KS_OWNER_MASTER;
      dphase_master_reg <= 1'b0;
      dphase_scrub_reg <= 1'b0;
      wb_pending_reg <= 1'b0;
      scrub_addr_reg <= {AW{1'b0}};
      gap_count_reg <= {KS_COUNT_W{1'b0}};
      starve_count_reg <= {KS_COUNT_W{1'b0}};
      restart_pending_reg <= 1'b0;
      pass_active_reg <= 1'b0;
      init_active_reg <= INIT_ACTIVE_RESET;
      init_addr_reg <= {AW{1'b0}};
    end else begin
      lock_reg <= m_ram_req & ~m_ram_grant;
      lock_owner_reg <= owner;
      dphase_master_reg <= master_read_granted;
      dphase_scrub_reg <= scrub_granted;
      wb_pending_reg <= wb_pending_next;
      scrub_addr_reg <= scrub_addr_next;
      gap_count_reg <= gap_count_next;
      starve_count_reg <= starve_count_next;
      restart_pending_reg <= restart_pending_next;
      pass_active_reg <= pass_active_next;
      init_active_reg <= init_active_next;
      init_addr_reg <= init_addr_next;
    end
  end

  // Data-path registers without reset: each is read only under a flag that is.
  always @(posedge clk) begin
    if (master_read_granted | scrub_granted) begin
      dphase_addr_reg <= m_ram_addr;
    end
    wb_addr_reg  <= wb_addr_next;
    wb_lanes_reg <= wb_lanes_next;
    wb_data_reg  <= wb_data_next;
  end

  // Injection applies to the armed lane of a master or init write on the port.
  assign inject_lane_onehot = inject_armed ? (4'b0001 << inject_lane) : 4'b0000;
  assign inject_master = master_we_sel ? (inject_lane_onehot & s_mem_we) : 4'b0000;
  assign inject_engine = owner_init ? inject_lane_onehot : 4'b0000;
  assign inject_apply = inject_master | inject_engine;

  // Data phase and state levels.
  assign dphase_master = dphase_master_reg;
  assign dphase_scrub = dphase_scrub_reg;
  assign dphase_valid = dphase_master_reg | dphase_scrub_reg;
  assign dphase_addr = dphase_addr_reg;
  assign init_active = init_active_reg;
  assign wb_pending = wb_pending_reg;
  assign scrub_addr = scrub_addr_reg;
  assign pass_active = pass_active_reg;
  assign wb_data = wb_data_reg;

  // Events of the edge ending this cycle; nothing counts at a reset edge, and
  // a locked read granted at a restart completes no pass.
  assign pass_done = ~rst & scrub_granted & scrub_at_end & ~restart_now;
  assign pass_end = pass_done & one_pass & pass_active_reg;
  assign wb_done = ~rst & wb_granted;
  assign wb_dropped = rst ? 2'd0 : ({1'b0, wb_refused} + {1'b0, wb_lost});
  assign inject_taken = ~rst & m_ram_grant & (inject_apply != 4'b0000);

endmodule
