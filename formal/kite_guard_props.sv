// Formal harness for kite_guard: key control properties that span units, as immediate
// assertions for SymbiYosys. Every input is free after a reset in the first cycle; the
// shadow state below is built from the ports only, as the specification states the rules.
module kite_guard_props #(
    parameter integer ADDR_W = 30,
    parameter integer RAM_BYTES_LOG2 = 13,
    parameter integer TIMEOUT = 256,
    parameter integer TRACE_DEPTH = 32,
    parameter integer PROTECT_TOP = 64
) (
    input wire clk,
    input wire rst,
    input wire boot_done,
    input wire s_core_req,
    input wire [ADDR_W-1:0] s_core_addr_next,
    input wire [3:0] s_core_we_next,
    input wire [31:0] s_core_wdata,
    input wire s_dbg_req,
    input wire [ADDR_W-1:0] s_dbg_addr,
    input wire [3:0] s_dbg_we,
    input wire [31:0] s_dbg_wdata,
    input wire m_mem_grant,
    input wire [31:0] m_mem_rdata
);
  `include "kg_defs.vh"

  localparam integer RAM_WORDS_W = RAM_BYTES_LOG2 - 2;
  // One count beyond TIMEOUT, so that a count that ran past the abort cycle shows.
  localparam integer WAIT_W = $clog2(TIMEOUT + 2);
  localparam [WAIT_W-1:0] WAIT_ABORT = TIMEOUT[WAIT_W-1:0];
  localparam [WAIT_W-1:0] WAIT_PAST = WAIT_ABORT + 1'b1;

  wire s_core_grant;
  wire s_core_pause;
  wire [31:0] s_core_rdata;
  wire s_dbg_grant;
  wire s_dbg_rvalid;
  wire [31:0] s_dbg_rdata;
  wire [1:0] s_dbg_rresp;
  wire m_mem_req;
  wire [ADDR_W-1:0] m_mem_addr;
  wire [3:0] m_mem_we;
  wire [31:0] m_mem_wdata;
  wire fault;
  wire [2:0] fault_code;
  wire trace_frozen;

  kite_guard #(
      .ADDR_W(ADDR_W),
      .RAM_BYTES_LOG2(RAM_BYTES_LOG2),
      .TIMEOUT(TIMEOUT),
      .TRACE_DEPTH(TRACE_DEPTH),
      .PROTECT_TOP(PROTECT_TOP)
  ) u_dut (
      .clk(clk),
      .rst(rst),
      .boot_done(boot_done),
      .s_core_req(s_core_req),
      .s_core_addr_next(s_core_addr_next),
      .s_core_we_next(s_core_we_next),
      .s_core_wdata(s_core_wdata),
      .s_core_grant(s_core_grant),
      .s_core_pause(s_core_pause),
      .s_core_rdata(s_core_rdata),
      .s_dbg_req(s_dbg_req),
      .s_dbg_addr(s_dbg_addr),
      .s_dbg_we(s_dbg_we),
      .s_dbg_wdata(s_dbg_wdata),
      .s_dbg_grant(s_dbg_grant),
      .s_dbg_rvalid(s_dbg_rvalid),
      .s_dbg_rdata(s_dbg_rdata),
      .s_dbg_rresp(s_dbg_rresp),
      .m_mem_req(m_mem_req),
      .m_mem_addr(m_mem_addr),
      .m_mem_we(m_mem_we),
      .m_mem_wdata(m_mem_wdata),
      .m_mem_grant(m_mem_grant),
      .m_mem_rdata(m_mem_rdata),
      .fault(fault),
      .fault_code(fault_code),
      .trace_frozen(trace_frozen)
  );

  // Harness-only state with a power-up value: the solver starts from any design state
  // and the first cycle is a reset cycle; checks start at the first reset edge.
  reg first_cycle_reg = 1'b1;
  reg checks_on_reg = 1'b0;
  always @(posedge clk) begin
    first_cycle_reg <= 1'b0;
    if (rst) checks_on_reg <= 1'b1;
  end
  always @* begin
    if (first_cycle_reg) assume (rst);
  end

  // Protection model: two synchronizer stages, then armed until reset.
  reg boot_meta_reg;
  reg boot_sync_reg;
  reg armed_reg;
  // Core request model: paused in the previous cycle, with the request it held.
  reg core_paused_reg;
  reg [ADDR_W-1:0] core_held_addr_reg;
  reg [3:0] core_held_we_reg;
  reg core_start_armed_reg;
  // Bring-up model: an accepted request not yet answered, as accepted.
  reg dbg_pending_reg;
  reg [ADDR_W-1:0] dbg_addr_reg;
  reg [3:0] dbg_we_reg;
  reg dbg_start_armed_reg;
  // Memory port in the previous cycle.
  reg [WAIT_W-1:0] wait_reg;
  reg rst_prev_reg;
  reg ungranted_prev_reg;
  reg [ADDR_W-1:0] addr_prev_reg;
  reg [3:0] we_prev_reg;
  reg [31:0] wdata_prev_reg;
  reg [31:0] core_wdata_prev_reg;

  wire core_first;
  wire core_armed_now;
  wire core_hold_break;
  wire port_ungranted;
  wire port_in_ram;
  wire port_alias;
  wire port_protected_write;
  wire port_is_core_request;
  wire port_is_dbg_request;
  wire legal_we;
  wire abort_cycle;
  wire port_stable;

  assign core_first = s_core_req & ~(core_paused_reg & (s_core_addr_next == core_held_addr_reg) &
      (s_core_we_next == core_held_we_reg));
  assign core_hold_break = core_paused_reg & ~(s_core_req & (s_core_addr_next == core_held_addr_reg)
      & (s_core_we_next == core_held_we_reg));
  assign core_armed_now = core_first ? armed_reg : core_start_armed_reg;

  assign port_ungranted = m_mem_req & ~m_mem_grant;
  assign port_in_ram = (m_mem_addr[ADDR_W-1:ADDR_W-3] == KG_WINDOW_RAM);
  assign port_alias = port_in_ram & (|m_mem_addr[ADDR_W-4:RAM_WORDS_W]);
  assign port_protected_write = m_mem_req & port_in_ram & (|m_mem_we) &
      ({1'b0, m_mem_addr[RAM_WORDS_W-1:0]} < PROTECT_TOP[RAM_WORDS_W:0]);
  assign port_is_core_request = s_core_req & (m_mem_addr == s_core_addr_next) &
      (m_mem_we == s_core_we_next);
  assign port_is_dbg_request = dbg_pending_reg & (m_mem_addr == dbg_addr_reg) &
      (m_mem_we == dbg_we_reg);
  assign legal_we = (m_mem_we == 4'b0000) | (m_mem_we == 4'b0001) | (m_mem_we == 4'b0010) |
      (m_mem_we == 4'b0100) | (m_mem_we == 4'b1000) | (m_mem_we == 4'b0011) |
      (m_mem_we == 4'b1100) | (m_mem_we == 4'b1111);
  // The abort cycle is the one after TIMEOUT consecutive un-granted cycles.
  assign abort_cycle = (wait_reg == WAIT_ABORT);
  // Write data is outside the core's hold rule, so a changed core write data passes through.
  assign port_stable = m_mem_req & (m_mem_addr == addr_prev_reg) & (m_mem_we == we_prev_reg) &
      ((m_mem_wdata == wdata_prev_reg) | (s_core_wdata != core_wdata_prev_reg));

  always @(posedge clk) begin
    rst_prev_reg <= rst;
    ungranted_prev_reg <= port_ungranted;
    addr_prev_reg <= m_mem_addr;
    we_prev_reg <= m_mem_we;
    wdata_prev_reg <= m_mem_wdata;
    core_wdata_prev_reg <= s_core_wdata;
    if (s_core_req & ~s_core_grant) begin
      core_held_addr_reg <= s_core_addr_next;
      core_held_we_reg   <= s_core_we_next;
    end
    if (core_first) core_start_armed_reg <= armed_reg;
    if (s_dbg_req & s_dbg_grant) begin
      dbg_addr_reg <= s_dbg_addr;
      dbg_we_reg <= s_dbg_we;
      dbg_start_armed_reg <= armed_reg;
    end
    if (rst) begin
      boot_meta_reg <= 1'b0;
      boot_sync_reg <= 1'b0;
      armed_reg <= 1'b0;
      core_paused_reg <= 1'b0;
      dbg_pending_reg <= 1'b0;
      wait_reg <= {WAIT_W{1'b0}};
    end else begin
      boot_meta_reg <= boot_done;
      boot_sync_reg <= boot_meta_reg;
      armed_reg <= armed_reg | boot_sync_reg;
      core_paused_reg <= s_core_req & ~s_core_grant;
      if (s_dbg_req & s_dbg_grant) dbg_pending_reg <= 1'b1;
      else if (s_dbg_rvalid) dbg_pending_reg <= 1'b0;
      if (!port_ungranted) wait_reg <= {WAIT_W{1'b0}};
      else if (wait_reg != WAIT_PAST) wait_reg <= wait_reg + 1'b1;
    end
  end

  always @* begin
    // Combinational rule of the top level, in every cycle.
    pause_rule : assert (s_core_pause == (s_core_req & ~s_core_grant));
    if (checks_on_reg) begin
      safe_we_legal : assert (legal_we);
      safe_we_zero_without_req : assert (m_mem_req | (m_mem_we == 4'b0000));
      safe_no_alias_write : assert (~(m_mem_req & port_alias) | (m_mem_we == 4'b0000));
      // A request checked before protection armed keeps its result (continuation for the
      // core, accept-cycle check for the bring-up), so only those may still write there.
      safe_no_protected_write :
      assert (~port_protected_write | (port_is_core_request & ~core_armed_now) |
          (port_is_dbg_request & ~dbg_start_armed_reg));
      abort_no_req : assert (~abort_cycle | ~m_mem_req);
      abort_exact : assert (u_dut.u_watchdog.abort_now == abort_cycle);
      abort_wait_bound : assert (wait_reg != WAIT_PAST);
    end
    if (checks_on_reg & ~rst_prev_reg & ungranted_prev_reg) begin
      // A hold break forwards the core's changed request as a read (or drops the request).
      stable_port :
      assert (abort_cycle | (core_hold_break & (m_mem_addr == s_core_addr_next) &
          (m_mem_we == 4'b0000)) | port_stable);
    end
    // Reachability of the conditions the proofs are about, so that no assumption or
    // parameter choice has made them vacuous.
    if (checks_on_reg & ~rst) begin
      cover_abort_with_grant : cover (abort_cycle & m_mem_grant & s_core_grant);
      cover_dbg_timeout : cover (s_dbg_rvalid & (s_dbg_rresp == KG_RESP_TIMEOUT));
      cover_protected_blocked :
      cover (armed_reg & core_first & (s_core_addr_next[ADDR_W-1:ADDR_W-3] == KG_WINDOW_RAM) &
          (s_core_we_next == 4'b1111) & m_mem_req & (m_mem_we == 4'b0000));
      cover_protected_continuation :
      cover (port_protected_write & port_is_core_request & armed_reg);
      cover_hold_break_forwarded : cover (ungranted_prev_reg & core_hold_break & m_mem_req);
    end
  end
endmodule
