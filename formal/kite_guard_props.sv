// Formal harness for kite_guard: key control properties that span units, as immediate
// assertions for SymbiYosys, release 1.1's windows and run-time timeout limit included. Every input is free after a reset in the first cycle, unless
// BRINGUP_ENV adds the zero-wait memory and the bring-up host; the shadow state below is
// built from the ports only, as the specification states the rules.
module kite_guard_props #(
    parameter integer ADDR_W = 30,
    parameter integer RAM_BYTES_LOG2 = 13,
    parameter integer TIMEOUT = 256,
    parameter integer TRACE_DEPTH = 32,
    parameter integer PROTECT_TOP = 64,
    parameter integer BRINGUP_ENV = 0,
    parameter integer LIMIT_FROM_PORT = 0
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
  // A write-protect window bound, which reaches 2**RAM_WORDS_W.
  localparam integer WBW = RAM_WORDS_W + 1;
  // One count beyond TIMEOUT, so that a count that ran past the abort cycle shows.
  localparam integer WAIT_W = $clog2(TIMEOUT + 2);
  localparam [WAIT_W-1:0] WAIT_TOP = TIMEOUT[WAIT_W-1:0];
  localparam [WAIT_W-1:0] WAIT_PAST = WAIT_TOP + 1'b1;
  // Targets of the specification: bring-up latency, and idle after a reset's first edge.
  localparam [2:0] LATENCY_BOUND = 3'd3;
  localparam [2:0] IDLE_BOUND = 3'd4;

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
  // Core request model: paused in the previous cycle, with the request it held (a write's
  // data too); PROTOCOL charged to the current request, and a drop not yet charged.
  reg core_paused_reg;
  reg [ADDR_W-1:0] core_held_addr_reg;
  reg [3:0] core_held_we_reg;
  reg [31:0] core_held_wdata_reg;
  reg core_start_armed_reg;
  reg core_drop_pending_reg;
  reg core_protocol_reg;
  // Port owner in the previous cycle, by the Arbiter section's rules.
  reg owner_dbg_prev_reg;
  // Bring-up model: an accepted request not yet answered, as accepted.
  reg dbg_pending_reg;
  reg [ADDR_W-1:0] dbg_addr_reg;
  reg [3:0] dbg_we_reg;
  reg dbg_start_armed_reg;
  // Run-time timeout limit from the register writes: with LIMIT_FROM_PORT from the bring-up
  // port itself (a full-word TIMEOUT_LIMIT write accepted in one cycle takes effect at the edge
  // ending the next, its slot cycle), otherwise from the register access of the cycle
  // (kg_dbg_port's reg_valid, reg_write, reg_offset, reg_wdata), whose timing the bring-up
  // port's proofs and tests cover; the port form is the harder one for the solver.
  // accepted in one cycle takes effect at the edge ending the next (its slot cycle).
  reg limit_write_pending_reg;
  reg [31:0] limit_write_data_reg;
  reg [WAIT_W-1:0] limit_reg;
  reg limit_changed_in_wait_reg;
  // Write-protect windows as they stood when the core's current request and the bring-up's
  // accepted request were first checked: whether the request's word index lay inside.
  reg core_start_window_reg;
  reg dbg_start_window_reg;
  // Memory port in the previous cycle.
  reg [WAIT_W-1:0] wait_reg;
  reg rst_prev_reg;
  reg ungranted_prev_reg;
  reg [ADDR_W-1:0] addr_prev_reg;
  reg [3:0] we_prev_reg;
  reg [31:0] wdata_prev_reg;
  // Bring-up host: waiting for s_dbg_grant with the request it presented, or an accepted
  // request not yet answered.
  reg host_waiting_reg;
  reg [ADDR_W-1:0] host_addr_reg;
  reg [3:0] host_we_reg;
  reg [31:0] host_wdata_reg;
  reg [1:0] dbg_outstanding_reg;
  // Idle: no non-reset request since the latest reset edge; window from a reset's first edge.
  reg quiet_reg;
  reg idle_window_reg;
  reg [2:0] idle_cycle_reg;
  reg idle_seen_reg;
  // Bring-up latency, from the first cycle of a RAM-window request of code NONE.
  reg latency_active_reg;
  reg latency_zero_wait_reg;
  reg [2:0] latency_cycle_reg;
  // Core cost: a RAM-window request of code NONE accepted and not yet answered.
  reg access_open_reg;
  reg access_zero_wait_reg;
  reg access_paused_reg;

  wire core_same_place;
  wire core_continuation;
  wire core_first;
  wire core_armed_now;
  wire core_hold_break;
  wire core_data_break;
  wire core_read_continuation;
  wire core_protocol_now;
  wire owner_dbg;
  wire port_ungranted;
  wire port_in_ram;
  wire port_alias;
  wire port_protected_write;
  wire port_is_core_request;
  wire port_is_dbg_request;
  wire legal_we;
  wire abort_cycle;
  wire port_stable;
  wire dbg_in_ram;
  wire dbg_legal_we;
  wire dbg_ram_none;
  wire dbg_accept;
  wire dbg_first_req;
  wire idle_now;
  wire dbg_limit_write;
  wire limit_write_now;
  wire [31:0] limit_write_value;
  wire limit_write_legal;
  wire core_window_now;
  wire core_window_first;
  wire dbg_window_now;
  wire port_window_now;

  // Hold rule: a paused write (held enables not zero, legal or not) holds its data too; the
  // data of a paused read is not compared.
  assign core_same_place = core_paused_reg & s_core_req & (s_core_addr_next == core_held_addr_reg) &
      (s_core_we_next == core_held_we_reg);
  assign core_continuation = core_same_place &
      ((core_held_we_reg == 4'b0000) | (s_core_wdata == core_held_wdata_reg));
  assign core_first = s_core_req & ~core_continuation;
  assign core_hold_break = core_paused_reg & ~core_continuation;
  assign core_data_break = core_same_place & ~core_continuation;
  assign core_read_continuation = core_continuation & (core_held_we_reg == 4'b0000);
  assign core_protocol_now = core_first ? (core_hold_break | core_drop_pending_reg) :
      core_protocol_reg;
  assign core_armed_now = core_first ? armed_reg : core_start_armed_reg;
  // Locked to last cycle's owner after an un-granted cycle outside reset; otherwise the
  // bring-up wins unless it owned the port last cycle and the core requests.
  assign owner_dbg = (ungranted_prev_reg & ~rst_prev_reg) ? owner_dbg_prev_reg :
      (u_dut.u_dbg_port.dreq_valid & ~(s_core_req & owner_dbg_prev_reg));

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
  // The abort cycle: the count of consecutive un-granted cycles has reached the limit in force
  // (TIMEOUT from reset, then the programmed one).
  assign abort_cycle = (wait_reg >= limit_reg);
  // A paused write's data is held by the hold rule; only a core owner's paused read, whose data
  // is not compared, may show other write data.
  assign port_stable = m_mem_req & (m_mem_addr == addr_prev_reg) & (m_mem_we == we_prev_reg) &
      ((m_mem_wdata == wdata_prev_reg) | (~owner_dbg & core_read_continuation));

  // The bring-up request's check at accept, with the protection state of that cycle.
  assign dbg_in_ram = (s_dbg_addr[ADDR_W-1:ADDR_W-3] == KG_WINDOW_RAM);
  assign dbg_legal_we = (s_dbg_we == 4'b0000) | (s_dbg_we == 4'b0001) | (s_dbg_we == 4'b0010) |
      (s_dbg_we == 4'b0100) | (s_dbg_we == 4'b1000) | (s_dbg_we == 4'b0011) |
      (s_dbg_we == 4'b1100) | (s_dbg_we == 4'b1111);
  assign dbg_ram_none = dbg_in_ram & dbg_legal_we & ~(|s_dbg_addr[ADDR_W-4:RAM_WORDS_W]) &
      ~(armed_reg & (|s_dbg_we) &
      ({1'b0, s_dbg_addr[RAM_WORDS_W-1:0]} < PROTECT_TOP[RAM_WORDS_W:0]));
  assign dbg_accept = s_dbg_req & s_dbg_grant;
  assign dbg_first_req = s_dbg_req & ~host_waiting_reg;
  // The specification's idle, seen through the ports and the named instance ports; the grant
  // is held low in reset, so there it does not show the slot. A core data phase shows as
  // non-zero s_core_rdata, since m_mem_rdata is free.
  assign idle_now = (rst | s_dbg_grant) & ~u_dut.u_dbg_port.dreq_valid & ~s_dbg_rvalid &
      ~u_dut.u_arbiter.dbg_rdata_valid & (u_dut.u_watchdog.wait_count == 9'd0) &
      ~u_dut.u_watchdog.abort_now & (s_core_rdata == 32'd0) & ~fault &
      (fault_code == KG_FAULT_NONE) & ~trace_frozen & (u_dut.u_trace.count == 0);

  // Window hit, by the Write-protect windows section: a write in the RAM window whose word index
  // lies in an enabled window [base, limit), from the register block's registered windows.
  function automatic window_hit(input [ADDR_W-1:0] addr, input [3:0] we, input [1:0] enable,
                                input [2*WBW-1:0] base, input [2*WBW-1:0] limit);
    reg [WBW-1:0] index;
    begin
      index = {1'b0, addr[RAM_WORDS_W-1:0]};
      window_hit = (addr[ADDR_W-1:ADDR_W-3] == KG_WINDOW_RAM) & (|we) &
          ((enable[0] & (base[0+:WBW] <= index) & (index < limit[0+:WBW])) |
          (enable[1] & (base[WBW+:WBW] <= index) & (index < limit[WBW+:WBW])));
    end
  endfunction

  assign core_window_now = window_hit(
      s_core_addr_next,
      s_core_we_next,
      u_dut.u_regs.win_enable,
      u_dut.u_regs.win_base,
      u_dut.u_regs.win_limit
  );
  assign core_window_first = core_first ? core_window_now : core_start_window_reg;
  assign dbg_window_now = window_hit(
      s_dbg_addr, s_dbg_we, u_dut.u_regs.win_enable, u_dut.u_regs.win_base, u_dut.u_regs.win_limit
  );
  assign port_window_now = window_hit(
      m_mem_addr, m_mem_we, u_dut.u_regs.win_enable, u_dut.u_regs.win_base, u_dut.u_regs.win_limit
  );
  // A full-word register-window write of TIMEOUT_LIMIT (upper address bits zero) accepted now.
  assign dbg_limit_write = dbg_accept & (s_dbg_addr[ADDR_W-1:ADDR_W-3] == KG_WINDOW_REGS) &
      ~(|s_dbg_addr[ADDR_W-4:8]) & (s_dbg_addr[7:0] == KG_REG_TIMEOUT_LIMIT) &
      (s_dbg_we == 4'b1111);
  assign limit_write_now = (LIMIT_FROM_PORT != 0) ? limit_write_pending_reg :
      (u_dut.reg_valid & u_dut.reg_write & (u_dut.reg_offset == KG_REG_TIMEOUT_LIMIT));
  assign limit_write_value = (LIMIT_FROM_PORT != 0) ? limit_write_data_reg : u_dut.reg_wdata;
  assign limit_write_legal = limit_write_now & (limit_write_value >= 32'd2) &
      (limit_write_value <= TIMEOUT);

  always @(posedge clk) begin
    rst_prev_reg <= rst;
    if (rst & (first_cycle_reg | ~rst_prev_reg)) begin
      idle_window_reg <= 1'b1;
      idle_cycle_reg  <= 3'd0;
      idle_seen_reg   <= 1'b0;
    end else if (idle_window_reg) begin
      idle_cycle_reg <= idle_cycle_reg + 1'b1;
      idle_seen_reg  <= idle_seen_reg | idle_now;
      if (idle_cycle_reg == IDLE_BOUND) idle_window_reg <= 1'b0;
    end
    if (s_dbg_req & ~s_dbg_grant) begin
      host_addr_reg  <= s_dbg_addr;
      host_we_reg    <= s_dbg_we;
      host_wdata_reg <= s_dbg_wdata;
    end
    ungranted_prev_reg <= port_ungranted;
    addr_prev_reg <= m_mem_addr;
    we_prev_reg <= m_mem_we;
    wdata_prev_reg <= m_mem_wdata;
    if (s_core_req & ~s_core_grant) begin
      core_held_addr_reg <= s_core_addr_next;
      core_held_we_reg <= s_core_we_next;
      core_held_wdata_reg <= s_core_wdata;
    end
    if (s_core_req) core_protocol_reg <= core_protocol_now;
    if (core_first) core_start_armed_reg <= armed_reg;
    if (core_first) core_start_window_reg <= core_window_now;
    limit_write_data_reg <= s_dbg_wdata;
    if (s_dbg_req & s_dbg_grant) begin
      dbg_addr_reg <= s_dbg_addr;
      dbg_we_reg <= s_dbg_we;
      dbg_start_armed_reg <= armed_reg;
      dbg_start_window_reg <= dbg_window_now;
    end
    if (rst) begin
      boot_meta_reg <= 1'b0;
      boot_sync_reg <= 1'b0;
      armed_reg <= 1'b0;
      core_paused_reg <= 1'b0;
      core_drop_pending_reg <= 1'b0;
      owner_dbg_prev_reg <= 1'b0;
      dbg_pending_reg <= 1'b0;
      wait_reg <= {WAIT_W{1'b0}};
      limit_write_pending_reg <= 1'b0;
      limit_reg <= WAIT_TOP;
      limit_changed_in_wait_reg <= 1'b0;
      quiet_reg <= 1'b1;
      host_waiting_reg <= 1'b0;
      dbg_outstanding_reg <= 2'd0;
      latency_active_reg <= 1'b0;
      access_open_reg <= 1'b0;
    end else begin
      boot_meta_reg <= boot_done;
      boot_sync_reg <= boot_meta_reg;
      armed_reg <= armed_reg | boot_sync_reg;
      core_paused_reg <= s_core_req & ~s_core_grant;
      if (s_core_req) core_drop_pending_reg <= 1'b0;
      else if (core_hold_break) core_drop_pending_reg <= 1'b1;
      owner_dbg_prev_reg <= owner_dbg;
      if (s_dbg_req & s_dbg_grant) dbg_pending_reg <= 1'b1;
      else if (s_dbg_rvalid) dbg_pending_reg <= 1'b0;
      if (!port_ungranted) wait_reg <= {WAIT_W{1'b0}};
      else if (wait_reg != WAIT_PAST) wait_reg <= wait_reg + 1'b1;
      limit_write_pending_reg <= dbg_limit_write;
      if (limit_write_legal) limit_reg <= limit_write_value[WAIT_W-1:0];
      limit_changed_in_wait_reg <= port_ungranted & (limit_changed_in_wait_reg |
          (limit_write_legal & (limit_write_value[WAIT_W-1:0] != limit_reg)));
      if (s_core_req | s_dbg_req) quiet_reg <= 1'b0;
      host_waiting_reg <= s_dbg_req & ~s_dbg_grant;
      dbg_outstanding_reg <= dbg_outstanding_reg + {1'b0, dbg_accept} - {1'b0, s_dbg_rvalid};
      // Counted only with nothing else outstanding, as one bring-up access is the rule.
      if (dbg_first_req & dbg_ram_none &
          ((dbg_outstanding_reg == 2'd0) | ((dbg_outstanding_reg == 2'd1) & s_dbg_rvalid))) begin
        latency_active_reg <= 1'b1;
        latency_cycle_reg <= 3'd1;
        latency_zero_wait_reg <= ~port_ungranted;
      end else if (latency_active_reg) begin
        latency_cycle_reg <= latency_cycle_reg + 1'b1;
        latency_zero_wait_reg <= latency_zero_wait_reg & ~port_ungranted;
        if (s_dbg_rvalid | (latency_cycle_reg == LATENCY_BOUND)) latency_active_reg <= 1'b0;
      end
      if (dbg_accept & dbg_ram_none) begin
        access_open_reg <= 1'b1;
        access_zero_wait_reg <= 1'b1;
        access_paused_reg <= 1'b0;
      end else if (access_open_reg) begin
        access_zero_wait_reg <= access_zero_wait_reg & ~port_ungranted;
        if (s_core_pause) access_paused_reg <= 1'b1;
        if (s_dbg_rvalid) access_open_reg <= 1'b0;
      end
    end
  end

  // Environment of the bring-up proofs, as the specification's figures assume it: a memory
  // that grants every request in its cycle, and a host that holds its request until
  // s_dbg_grant and issues the next one no earlier than the cycle of the previous response.
  generate
    if (BRINGUP_ENV != 0) begin : g_bringup_env
      always @* begin
        if (!first_cycle_reg) begin
          env_zero_wait : assume (~m_mem_req | m_mem_grant);
          if (host_waiting_reg) begin
            env_host_holds :
            assume (s_dbg_req & (s_dbg_addr == host_addr_reg) & (s_dbg_we == host_we_reg) &
                (s_dbg_wdata == host_wdata_reg));
          end
          if (dbg_outstanding_reg != 2'd0) begin
            env_host_one_outstanding : assume (~s_dbg_req | s_dbg_rvalid);
          end
        end
      end
    end
  endgenerate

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
      // The registered limit takes exactly the legal TIMEOUT_LIMIT writes; with the limit held
      // through a wait, the abort comes at the programmed count itself.
      abort_limit_value : assert (u_dut.u_watchdog.limit == {{(9 - WAIT_W) {1'b0}}, limit_reg});
      abort_at_held_limit :
      assert (limit_changed_in_wait_reg | (u_dut.u_watchdog.abort_now == (wait_reg == limit_reg)));
      // No write into a window, as it stood when the request was first checked (the core's
      // first cycle, the bring-up's accept cycle), reaches m_mem_we: any write on the port is
      // the core's request outside its first-check windows or the bring-up's outside its
      // accept-cycle windows.
      window_no_write :
      assert (~(m_mem_req & (|m_mem_we)) | (port_is_core_request & ~core_window_first) |
          (port_is_dbg_request & ~dbg_start_window_reg));
    end
    if (checks_on_reg & ~rst_prev_reg & ungranted_prev_reg) begin
      // A hold break of the core owner (address, enables or a write's data changed, or the
      // request dropped) forwards the changed request as a read, or drops the request. The
      // abort cycle is the watchdog's abort_now, which abort_exact proves to come at the limit.
      stable_port :
      assert (u_dut.u_watchdog.abort_now | (~owner_dbg & core_hold_break &
          (m_mem_addr == s_core_addr_next) &
          (m_mem_we == 4'b0000)) | port_stable);
    end
    if (checks_on_reg & ~rst) begin
      // Hold rule for a paused write's data: with the core on the port, the changed write goes
      // out in that cycle with enables zero (no request in the abort cycle, which abort_exact
      // proves to be the watchdog's abort_now), so the changed data never reaches a bank.
      hold_data_break :
      assert (~(core_data_break & ~owner_dbg) | ((m_mem_req | u_dut.u_watchdog.abort_now) &
          (m_mem_addr == s_core_addr_next) & (m_mem_wdata == s_core_wdata) &
          (m_mem_we == 4'b0000)));
      // Charged once: the one record of a core request carries PROTOCOL exactly when the
      // request began with a hold break (a write's data change included) or a pending drop; a
      // paused read's data change begins nothing.
      hold_protocol_once :
      assert (~(u_dut.rec_valid & (u_dut.rec_data[KG_REC_OWNER_BIT] == KG_OWNER_CORE)) |
          ((u_dut.rec_data[KG_REC_CODE_LSB+:3] == KG_FAULT_PROTOCOL) == core_protocol_now));
    end
    if (checks_on_reg) begin
      // Reset and idle: idle in every cycle from a reset edge until the first request (core or
      // bring-up) in a cycle with rst low; by design the guard is idle after the first edge.
      idle_until_request : assert (~quiet_reg | idle_now);
      // The target's form: idle at most IDLE_BOUND cycles after the first edge at which rst is
      // sampled high (cycle 0 starts at that edge), whatever the inputs do.
      idle_within_bound :
      assert (~(idle_window_reg & (idle_cycle_reg == IDLE_BOUND)) | idle_seen_reg | idle_now);
      // Bring-up latency: a RAM-window request of code NONE whose first s_dbg_req cycle is
      // outside reset, with no other bring-up access outstanding (or its response in that
      // cycle) and no reset until its response, gets s_dbg_rvalid no more than LATENCY_BOUND
      // cycles after that first cycle, when no memory-port cycle from the first cycle on is
      // un-granted (always, under the bring-up environment); the core is free.
      latency_bound :
      assert (~(latency_active_reg & latency_zero_wait_reg & (latency_cycle_reg == LATENCY_BOUND))
          | s_dbg_rvalid);
      // Core cost: in a memory-port cycle that is not un-granted, s_core_pause is high only
      // while a RAM-window bring-up request of code NONE is between its accept cycle
      // (exclusive) and its response cycle (inclusive), and, with no un-granted cycle since
      // the accept, in at most one cycle per such request. Refused and register-window
      // requests therefore cost the core nothing.
      cost_in_access : assert (~(s_core_pause & ~port_ungranted) | access_open_reg);
      cost_once :
      assert (~(s_core_pause & access_open_reg & access_zero_wait_reg & ~port_ungranted) |
          ~access_paused_reg);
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
      cover_hold_data_break :
      cover (ungranted_prev_reg & core_data_break & ~owner_dbg & m_mem_req & (m_mem_we == 4'b0000));
      cover_hold_read_data_change :
      cover (ungranted_prev_reg & core_read_continuation & ~owner_dbg &
          (m_mem_wdata != wdata_prev_reg));
      // Under the bring-up environment too: a bring-up access answered at the bound while the
      // core requests, the core paused once for it, and the idle window ending with rst low.
      cover_bu_latency_met :
      cover (latency_active_reg & latency_zero_wait_reg & (latency_cycle_reg == LATENCY_BOUND) &
          s_dbg_rvalid & s_core_req);
      cover_bu_cost_paid : cover (access_open_reg & s_core_pause & ~port_ungranted);
      // Release 1.1: a core and a bring-up write blocked by a window (protection not armed), a
      // window enabled over a paused core write that still goes out, an abort at a programmed
      // limit below TIMEOUT, an abort after the limit changed during the wait, a watch hit.
      cover11_window_core_blocked :
      cover (~armed_reg & core_first & core_window_now & (s_core_we_next == 4'b1111) &
          m_mem_req & (m_mem_addr == s_core_addr_next) & (m_mem_we == 4'b0000));
      cover11_window_dbg_blocked :
      cover (~dbg_start_armed_reg & dbg_start_window_reg & s_dbg_rvalid &
          (s_dbg_rresp == KG_RESP_BLOCKED) & (dbg_we_reg == 4'b1111));
      cover11_window_enabled_while_paused :
      cover (~core_first & port_is_core_request & ~core_window_first & port_window_now &
          (|m_mem_we) & m_mem_grant);
      cover11_limit_abort : cover (abort_cycle & (limit_reg < WAIT_TOP) & s_core_grant);
      cover11_limit_changed_abort : cover (abort_cycle & limit_changed_in_wait_reg);
      cover11_watch_hit : cover ((u_dut.u_watch.watch_hit != 2'b00) & m_mem_req);
      cover_bu_idle_window_end :
      cover (idle_window_reg & (idle_cycle_reg == IDLE_BOUND) & quiet_reg & ~rst_prev_reg);
    end
  end
endmodule
