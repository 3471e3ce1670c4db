// Bound checker for kite_guard: concurrent twins of formal properties that the other checkers
// state only in a weaker form, from the specification's Memory port, Hold rule, Arbiter and Reset
// sections.
module kg_formal_twins_sva #(
    parameter integer ADDR_W = 30,
    parameter integer RAM_BYTES_LOG2 = 13,
    parameter integer TRACE_DEPTH = 32,
    parameter integer PROTECT_TOP = 0,
    parameter integer TIMEOUT = 256
) (
    input wire clk,
    input wire rst,
    input wire s_core_req,
    input wire [ADDR_W-1:0] s_core_addr_next,
    input wire [3:0] s_core_we_next,
    input wire [31:0] s_core_wdata,
    input wire s_core_grant,
    input wire s_core_pause,
    input wire [31:0] s_core_rdata,
    input wire s_dbg_req,
    input wire [ADDR_W-1:0] s_dbg_addr,
    input wire [3:0] s_dbg_we,
    input wire [31:0] s_dbg_wdata,
    input wire s_dbg_grant,
    input wire s_dbg_rvalid,
    input wire m_mem_req,
    input wire [ADDR_W-1:0] m_mem_addr,
    input wire [3:0] m_mem_we,
    input wire [31:0] m_mem_wdata,
    input wire m_mem_grant,
    input wire fault,
    input wire [2:0] fault_code,
    input wire trace_frozen,
    input wire protect_armed_reg,
    input wire [1:0] win_enable,
    input wire [2*(RAM_BYTES_LOG2-1)-1:0] win_base,
    input wire [2*(RAM_BYTES_LOG2-1)-1:0] win_limit,
    input wire rec_valid,
    input wire [95:0] rec_data,
    input wire abort_now,
    input wire [8:0] wait_count,
    input wire dreq_valid,
    input wire [ADDR_W-1:0] dreq_addr,
    input wire [3:0] dreq_we,
    input wire [31:0] dreq_wdata,
    input wire [3:0] creq_we,
    input wire [8:0] timeout_limit,
    input wire dbg_rdata_valid,
    input wire [$clog2(TRACE_DEPTH+1)-1:0] trace_count
);
  `include "kg_defs.vh"
  `include "sva/kg_sva_rules.svh"

  localparam integer LatencyBound = 3;
  localparam integer IdleBound = 4;

  // Simulation-only checker state: valid from the first reset edge, so this one flag needs a
  // known power-up value; the design's own state never relies on one.
  /* verilator lint_off PROCASSINIT */
  logic seen_reset_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk) if (rst) seen_reset_reg <= 1'b1;

  logic port_ungranted;
  // The core's hold rule from the core port alone, the same model the top checker uses
  // (kg_core_hold_model).
  logic [3:0] core_held_we;
  logic core_continuation;
  logic core_hold_break;
  // Outputs of the shared model that only the top checker reads.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] core_held_wdata;
  logic core_same_place;
  logic core_first;
  /* verilator lint_on UNUSEDSIGNAL */
  logic core_data_break;
  logic core_read_continuation;
  logic core_protocol_now;
  // Port owner by the Arbiter section's rules: locked after an un-granted cycle outside reset.
  logic ungranted_prev_reg;
  logic owner_dbg_prev_reg;
  logic owner_dbg;
  logic dbg_ram_none;
  logic dbg_accept_memory;
  logic dbg_first_req;
  logic idle_now;
  logic rst_prev_reg;
  logic host_waiting_reg;
  logic [1:0] dbg_outstanding_reg;
  // Idle: no non-reset request since the latest reset edge; window from a reset's first edge.
  logic quiet_reg;
  logic idle_window_reg;
  logic [2:0] idle_cycle_reg;
  logic idle_seen_reg;
  // Bring-up latency, from the first cycle of a RAM-window request of code NONE.
  logic latency_active_reg;
  logic latency_zero_wait_reg;
  logic [2:0] latency_cycle_reg;
  // Core cost: a RAM-window request of code NONE accepted and not yet answered.
  logic access_open_reg;
  logic access_zero_wait_reg;
  logic access_paused_reg;

  kg_core_hold_model #(
      .ADDR_W(ADDR_W)
  ) u_core_hold (
      .clk(clk),
      .rst(rst),
      .s_core_req(s_core_req),
      .s_core_addr_next(s_core_addr_next),
      .s_core_we_next(s_core_we_next),
      .s_core_wdata(s_core_wdata),
      .s_core_grant(s_core_grant),
      .hold_we(core_held_we),
      .hold_wdata(core_held_wdata),
      .same_place(core_same_place),
      .continuation(core_continuation),
      .first(core_first),
      .hold_break(core_hold_break),
      .data_break(core_data_break),
      .protocol_now(core_protocol_now)
  );

  localparam integer WBW = RAM_BYTES_LOG2 - 1;
  // A bring-up write into an enabled window is refused at accept, like a protected one.
  logic dbg_window_write;
  assign dbg_window_write = kg_windows_write(
      30'(s_dbg_addr), s_dbg_we, win_enable, 64'(win_base), 64'(win_limit), ADDR_W, RAM_BYTES_LOG2
  );

  always_comb begin
    port_ungranted = m_mem_req && !m_mem_grant;
    core_read_continuation = core_continuation && (core_held_we == 4'b0000);
    owner_dbg = (ungranted_prev_reg && !rst_prev_reg) ? owner_dbg_prev_reg
        : (dreq_valid && !(s_core_req && owner_dbg_prev_reg));
    dbg_ram_none = kg_in_ram(
      30'(s_dbg_addr), ADDR_W
    ) && (kg_check_code_win(
      30'(s_dbg_addr),
      s_dbg_we,
      protect_armed_reg,
      dbg_window_write,
      ADDR_W,
      RAM_BYTES_LOG2,
      PROTECT_TOP
    ) == KG_FAULT_NONE);
    dbg_accept_memory = s_dbg_req && s_dbg_grant && dbg_ram_none;
    dbg_first_req = s_dbg_req && !host_waiting_reg;
    // The specification's idle, seen through the ports and the named instance ports; the grant
    // is held low in reset, so there it does not show the slot.
    idle_now = (s_dbg_grant || rst) && !dreq_valid && !s_dbg_rvalid && !dbg_rdata_valid
        && (wait_count == 9'd0) && !abort_now && (s_core_rdata == 32'd0) && !fault
        && (fault_code == KG_FAULT_NONE) && (trace_count == '0) && !trace_frozen;
  end

  always_ff @(posedge clk) begin
    rst_prev_reg <= rst;
    ungranted_prev_reg <= port_ungranted;
    if (rst && (!seen_reset_reg || !rst_prev_reg)) begin
      idle_window_reg <= 1'b1;
      idle_cycle_reg  <= 3'd0;
      idle_seen_reg   <= 1'b0;
    end else if (idle_window_reg) begin
      idle_cycle_reg <= idle_cycle_reg + 3'd1;
      idle_seen_reg  <= idle_seen_reg || idle_now;
      if (idle_cycle_reg == 3'(IdleBound)) idle_window_reg <= 1'b0;
    end
    if (rst) begin
      owner_dbg_prev_reg <= 1'b0;
      quiet_reg <= 1'b1;
      host_waiting_reg <= 1'b0;
      dbg_outstanding_reg <= 2'd0;
      latency_active_reg <= 1'b0;
      access_open_reg <= 1'b0;
    end else begin
      owner_dbg_prev_reg <= owner_dbg;
      if (s_core_req || s_dbg_req) quiet_reg <= 1'b0;
      host_waiting_reg <= s_dbg_req && !s_dbg_grant;
      dbg_outstanding_reg <= dbg_outstanding_reg + 2'(s_dbg_req && s_dbg_grant) - 2'(s_dbg_rvalid);
      // Counted only with nothing else outstanding, as one bring-up access is the rule.
      if (dbg_first_req && dbg_ram_none
          && ((dbg_outstanding_reg == 2'd0) || ((dbg_outstanding_reg == 2'd1) && s_dbg_rvalid))) begin
        latency_active_reg <= 1'b1;
        latency_cycle_reg <= 3'd1;
        latency_zero_wait_reg <= !port_ungranted;
      end else if (latency_active_reg) begin
        latency_cycle_reg <= latency_cycle_reg + 3'd1;
        latency_zero_wait_reg <= latency_zero_wait_reg && !port_ungranted;
        if (s_dbg_rvalid || (latency_cycle_reg == 3'(LatencyBound))) latency_active_reg <= 1'b0;
      end
      if (dbg_accept_memory) begin
        access_open_reg <= 1'b1;
        access_zero_wait_reg <= 1'b1;
        access_paused_reg <= 1'b0;
      end else if (access_open_reg) begin
        access_zero_wait_reg <= access_zero_wait_reg && !port_ungranted;
        if (s_core_pause) access_paused_reg <= 1'b1;
        if (s_dbg_rvalid) access_open_reg <= 1'b0;
      end
    end
  end

  // A core that breaks its hold rule on the port it owns (address, enables or a write's data
  // changed, or the request dropped) has its changed request forwarded with enables zero, so
  // the exception to request stability never carries a write; only a core owner's paused
  // read, whose data is not compared, may show other write data.
  a_twin_port_stable_hold_break_read :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (m_mem_req && !m_mem_grant) |=> abort_now
      || (!owner_dbg && core_hold_break && (m_mem_addr == s_core_addr_next)
      && (m_mem_we == 4'b0000)) || (m_mem_req && $stable(
      m_mem_addr
  ) && $stable(
      m_mem_we
  ) && ($stable(
      m_mem_wdata
  ) || (!owner_dbg && core_read_continuation))))
  else $error("twin: memory-port request changed while un-granted, or a hold break wrote");

  // Hold rule for a paused write's data: with the core on the port, the changed write goes
  // out in that cycle with enables zero (no request in the abort cycle).
  a_twin_hold_data_break :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (core_data_break && !owner_dbg) |-> ((m_mem_req || abort_now)
      && (m_mem_addr == s_core_addr_next) && (m_mem_wdata == s_core_wdata)
      && (m_mem_we == 4'b0000)))
  else $error("twin: a paused write's changed data was forwarded with enables %b", m_mem_we);

  // Charged once: a core record carries PROTOCOL exactly when its request began with a hold
  // break (a write's data change included) or a pending drop.
  a_twin_hold_protocol_once :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (rec_valid && (rec_data[KG_REC_OWNER_BIT] == KG_OWNER_CORE))
      |-> ((rec_data[KG_REC_CODE_LSB+:3] == KG_FAULT_PROTOCOL) == core_protocol_now))
  else
    $error(
        "twin: core record code %0d, PROTOCOL expected %b",
        rec_data[KG_REC_CODE_LSB+:3],
        core_protocol_now
    );

  // Reset and idle: idle in every cycle from a reset edge until the first request after reset.
  a_twin_idle_until_request :
  assert property (@(posedge clk) disable iff (!seen_reset_reg) quiet_reg |-> idle_now)
  else $error("twin: not idle after a reset edge with no request since");

  // The target's form: idle at most IdleBound cycles after the first edge with rst sampled high.
  a_twin_idle_within_bound :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      (idle_window_reg && (idle_cycle_reg == 3'(IdleBound))) |-> (idle_seen_reg || idle_now))
  else $error("twin: no idle cycle within %0d cycles of a reset's first edge", IdleBound);

  // A RAM-window bring-up request of code NONE, first presented outside reset with no other
  // bring-up access outstanding, is answered no more than LatencyBound cycles after the first
  // cycle of its s_dbg_req when no memory-port cycle from that first cycle on is un-granted.
  a_twin_dbg_latency :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (latency_active_reg && latency_zero_wait_reg && (latency_cycle_reg == 3'(LatencyBound)))
      |-> s_dbg_rvalid)
  else $error("twin: bring-up RAM access not answered within %0d cycles", LatencyBound);

  // The core pauses in a granted or idle port cycle only for a RAM-window bring-up access of
  // code NONE between its accept and its response, and then once per access if the port had
  // no un-granted cycle since the accept.
  a_twin_core_cost_in_access :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      (s_core_pause && !port_ungranted) |-> access_open_reg)
  else $error("twin: core paused with no bring-up RAM access outstanding");

  a_twin_core_cost_once :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      (s_core_pause && access_open_reg && access_zero_wait_reg && !port_ungranted)
      |-> !access_paused_reg)
  else $error("twin: core paused twice for one bring-up RAM access");

  // Twins of the release 1.1 proofs: windows, run-time timeout limit, watch non-interference.
  `include "sva/kg_twins_1_1.svh"
endmodule

bind kite_guard kg_formal_twins_sva #(
    .ADDR_W(ADDR_W),
    .RAM_BYTES_LOG2(RAM_BYTES_LOG2),
    .TRACE_DEPTH(TRACE_DEPTH),
    .PROTECT_TOP(PROTECT_TOP),
    .TIMEOUT(TIMEOUT)
) u_kg_formal_twins_sva (
    .clk(clk),
    .rst(rst),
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
    .m_mem_req(m_mem_req),
    .m_mem_addr(m_mem_addr),
    .m_mem_we(m_mem_we),
    .m_mem_wdata(m_mem_wdata),
    .m_mem_grant(m_mem_grant),
    .fault(fault),
    .fault_code(fault_code),
    .trace_frozen(trace_frozen),
    .protect_armed_reg(protect_armed_reg),
    .win_enable(win_enable),
    .win_base(win_base),
    .win_limit(win_limit),
    .rec_valid(rec_valid),
    .rec_data(rec_data),
    .abort_now(u_watchdog.abort_now),
    .wait_count(u_watchdog.wait_count),
    .dreq_valid(u_dbg_port.dreq_valid),
    .dreq_addr(u_dbg_port.dreq_addr),
    .dreq_we(u_dbg_port.dreq_we),
    .dreq_wdata(u_dbg_port.dreq_wdata),
    .creq_we(u_req_check.creq_we),
    .timeout_limit(u_watchdog.limit),
    .dbg_rdata_valid(u_arbiter.dbg_rdata_valid),
    .trace_count(u_trace.count)
);
