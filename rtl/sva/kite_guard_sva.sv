// Bound checker for kite_guard, from the specification's port protocols, Arbiter and Reset sections.
// It sees the top ports, the named nets and the ports of the named instances, nothing inside units.
module kite_guard_sva #(
    parameter integer ADDR_W = 30,
    parameter integer RAM_BYTES_LOG2 = 13,
    parameter integer TIMEOUT = 256,
    parameter integer TRACE_DEPTH = 32,
    parameter integer PROTECT_TOP = 0
) (
    input wire clk,
    input wire rst,
    input wire boot_done,
    input wire s_core_req,
    input wire [ADDR_W-1:0] s_core_addr_next,
    input wire [3:0] s_core_we_next,
    input wire [31:0] s_core_wdata,
    input wire s_core_grant,
    input wire s_core_pause,
    input wire [31:0] s_core_rdata,
    input wire s_dbg_req,
    input wire [2:0] s_dbg_window,
    input wire s_dbg_grant,
    input wire s_dbg_rvalid,
    input wire [31:0] s_dbg_rdata,
    input wire [1:0] s_dbg_rresp,
    input wire m_mem_req,
    input wire [ADDR_W-1:0] m_mem_addr,
    input wire [3:0] m_mem_we,
    input wire [31:0] m_mem_wdata,
    input wire m_mem_grant,
    input wire fault,
    input wire [2:0] fault_code,
    input wire trace_frozen,
    input wire protect_armed_reg,
    input wire [31:0] cycle_count_reg,
    input wire [38:0] fev_a,
    input wire rec_valid,
    input wire [95:0] rec_data,
    input wire boot_done_sync,
    input wire abort_now,
    input wire [8:0] wait_count,
    input wire [8:0] timeout_limit,
    input wire dreq_valid,
    input wire [ADDR_W-1:0] dreq_addr,
    input wire [3:0] dreq_we,
    input wire [31:0] dreq_wdata,
    input wire dbg_done,
    input wire dbg_rdata_valid,
    input wire [$clog2(TRACE_DEPTH+1)-1:0] trace_count
);
  `include "kg_defs.vh"
  `include "sva/kg_sva_rules.svh"

  localparam integer LatencyBound = 3;
  localparam integer IdleBound = 4;

  // Simulation-only checker state: the shadow model is valid from the first reset edge, so this
  // one flag needs a known power-up value; the design's own state never relies on one.
  /* verilator lint_off PROCASSINIT */
  logic seen_reset_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk) if (rst) seen_reset_reg <= 1'b1;

  logic port_ungranted;
  // The core's hold rule, modelled from the core port alone (kg_core_hold_model) rather than
  // taken from the request checker.
  logic [3:0] core_held_we;
  logic [31:0] core_held_wdata;
  logic core_same_place;
  logic core_continuation;
  logic core_first;
  logic core_hold_break;
  logic core_data_break;
  logic core_read_data_change;
  // PROTOCOL is charged to a request that starts with a hold break or a pending drop, and kept
  // by its continuations; each request has one record, at its completion.
  logic core_protocol_now;
  logic port_alias;
  logic port_protected_write;
  logic core_armed_now;
  logic port_is_core_request;
  logic port_is_dbg_request;
  logic idle_now;
  logic dbg_accept;
  logic dbg_first_req;
  logic owner_dbg;
  logic [38:0] model_fev_a;

  // Protection state at the start of each master's current request: a request checked before
  // protection armed keeps its result (continuation, or the bring-up accept-cycle check).
  logic core_start_armed_reg;
  logic dbg_start_armed_reg;
  logic ungranted_prev_reg;
  logic owner_dbg_prev_reg;
  logic host_waiting_reg;
  logic [1:0] dbg_outstanding_reg;
  logic latency_active_reg;
  logic latency_ok_reg;
  logic [2:0] latency_cycle_reg;
  logic [2:0] since_reset_reg;
  logic idle_seen_reg;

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

  always_comb begin
    port_ungranted = m_mem_req && !m_mem_grant;
    port_alias = kg_alias(30'(m_mem_addr), ADDR_W, RAM_BYTES_LOG2);
    port_protected_write = m_mem_req && (m_mem_we != 4'b0000) &&
        kg_protected_word(30'(m_mem_addr), ADDR_W, RAM_BYTES_LOG2, PROTECT_TOP);
    core_read_data_change = core_same_place && (core_held_we == 4'b0000)
        && (s_core_wdata != core_held_wdata);
    core_armed_now = core_first ? protect_armed_reg : core_start_armed_reg;
    port_is_core_request = s_core_req && (m_mem_addr == s_core_addr_next)
        && (m_mem_we == s_core_we_next);
    port_is_dbg_request = dreq_valid && (m_mem_addr == dreq_addr) && (m_mem_we == dreq_we);
    // Port owner by the Arbiter section's rules: locked to last cycle's owner after an
    // un-granted cycle, else the bring-up wins unless it owned the port last cycle.
    owner_dbg = ungranted_prev_reg ? owner_dbg_prev_reg
        : (dreq_valid && !(s_core_req && owner_dbg_prev_reg));
    // The grant is held low in reset, so there it does not show the slot; after reset it does.
    idle_now = (s_dbg_grant || rst) && !dreq_valid && !s_dbg_rvalid && !dbg_rdata_valid
        && (wait_count == 9'd0) && !abort_now && (s_core_rdata == 32'd0) && !fault
        && (fault_code == KG_FAULT_NONE) && (trace_count == '0) && !trace_frozen;
    dbg_accept = s_dbg_req && s_dbg_grant;
    dbg_first_req = s_dbg_req && !host_waiting_reg;
    model_fev_a = '0;
    if (rec_valid && (rec_data[KG_REC_CODE_LSB+:3] != KG_FAULT_NONE)) begin
      model_fev_a[KG_FEV_VALID_BIT] = 1'b1;
      model_fev_a[KG_FEV_CODE_LSB+:3] = rec_data[KG_REC_CODE_LSB+:3];
      model_fev_a[KG_FEV_OWNER_BIT] = rec_data[KG_REC_OWNER_BIT];
      model_fev_a[KG_FEV_ADDR_LSB+:KG_REC_ADDR_W] = rec_data[KG_REC_ADDR_LSB+:KG_REC_ADDR_W];
      model_fev_a[KG_FEV_WE_LSB+:4] = rec_data[KG_REC_WE_LSB+:4];
    end
  end

  always_ff @(posedge clk) begin
    if (core_first) core_start_armed_reg <= protect_armed_reg;
    if (dbg_accept) dbg_start_armed_reg <= protect_armed_reg;
    if (rst) begin
      ungranted_prev_reg <= 1'b0;
      owner_dbg_prev_reg <= 1'b0;
      host_waiting_reg <= 1'b0;
      dbg_outstanding_reg <= 2'd0;
      latency_active_reg <= 1'b0;
      since_reset_reg <= 3'd1;
      idle_seen_reg <= 1'b0;
    end else begin
      ungranted_prev_reg <= port_ungranted;
      owner_dbg_prev_reg <= owner_dbg;
      host_waiting_reg <= s_dbg_req && !s_dbg_grant;
      dbg_outstanding_reg <= dbg_outstanding_reg + 2'(dbg_accept) - 2'(s_dbg_rvalid);
      if (since_reset_reg != 3'd0) begin
        since_reset_reg <= (since_reset_reg == 3'(IdleBound)) ? 3'd0 : since_reset_reg + 3'd1;
        idle_seen_reg   <= idle_seen_reg || idle_now;
      end
      // Bring-up latency, counted from the first cycle of s_dbg_req, under the stated conditions:
      // zero-wait memory (no un-granted cycle from the cycle before) and no access outstanding.
      if (!latency_active_reg) begin
        if (dbg_first_req && (s_dbg_window == KG_WINDOW_RAM)) begin
          latency_active_reg <= 1'b1;
          latency_cycle_reg <= 3'd1;
          latency_ok_reg <= !ungranted_prev_reg && !port_ungranted
              && ((dbg_outstanding_reg == 2'd0) || ((dbg_outstanding_reg == 2'd1) && s_dbg_rvalid));
        end
      end else begin
        latency_cycle_reg <= latency_cycle_reg + 3'd1;
        latency_ok_reg <= latency_ok_reg && !port_ungranted;
        if (s_dbg_rvalid || (latency_cycle_reg == 3'(LatencyBound))) latency_active_reg <= 1'b0;
      end
    end
  end

  a_top_pause :
  assert property (@(posedge clk) s_core_pause == (s_core_req && !s_core_grant))
  else $error("top: s_core_pause is not s_core_req & ~s_core_grant");

  a_top_core_grant_needs_req :
  assert property (@(posedge clk) disable iff (!seen_reset_reg) !s_core_req |-> !s_core_grant)
  else $error("top: s_core_grant without s_core_req");

  a_top_mem_we_legal :
  assert property (@(posedge clk) disable iff (!seen_reset_reg) kg_legal_we(m_mem_we))
  else $error("top: illegal enable pattern %b reached m_mem_we", m_mem_we);

  a_top_mem_we_zero_without_req :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      !m_mem_req |-> (m_mem_we == 4'b0000))
  else $error("top: m_mem_we %b with m_mem_req low", m_mem_we);

  a_top_no_alias_write :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      (m_mem_req && port_alias) |-> (m_mem_we == 4'b0000))
  else $error("top: write %b reached memory on aliased address %h", m_mem_we, m_mem_addr);

  a_top_no_protected_write :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      port_protected_write |-> ((port_is_core_request && !core_armed_now)
      || (port_is_dbg_request && !dbg_start_armed_reg)))
  else $error("top: write %b reached the protected region at %h", m_mem_we, m_mem_addr);

  // Address and write data show the owner's request, also while m_mem_req is low.
  a_top_port_owner :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      owner_dbg ? ((m_mem_addr == dreq_addr) && (m_mem_wdata == dreq_wdata))
      : ((m_mem_addr == s_core_addr_next) && (m_mem_wdata == s_core_wdata)))
  else $error("top: memory port does not show the %s request", owner_dbg ? "bring-up" : "core");

  // A paused write's data is held by the hold rule (a change is a hold break); only a paused
  // read's data, which is not compared, may change on the port. A bring-up request's data comes
  // from its slot and stays.
  a_top_port_stable :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      port_ungranted |=> abort_now || (core_hold_break && (m_mem_addr == s_core_addr_next))
      || (m_mem_req && $stable(
      m_mem_addr
  ) && $stable(
      m_mem_we
  ) && ($stable(
      m_mem_wdata
  ) || (!owner_dbg && core_continuation && (core_held_we == 4'b0000)))))
  else $error("top: memory-port request changed while un-granted");

  // A core owner that breaks its hold rule has its changed request forwarded with enables zero.
  a_top_hold_break_no_write :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (core_hold_break && !owner_dbg) |-> (m_mem_we == 4'b0000))
  else $error("top: hold break forwarded with enables %b", m_mem_we);

  // The data part of the hold rule: a paused write whose data changed goes out with enables zero
  // in that cycle, so the changed data never reaches a bank.
  a_top_data_break_no_write :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (core_data_break && !owner_dbg) |-> ((m_mem_req || abort_now)
      && (m_mem_wdata == s_core_wdata) && (m_mem_we == 4'b0000)))
  else
    $error(
        "top: paused write's data changed %h -> %h, forwarded with enables %b",
        core_held_wdata,
        s_core_wdata,
        m_mem_we
    );

  // Charged once: the one record of a core request carries PROTOCOL exactly when the request
  // started with a hold break (a write's data change included) or a pending drop; a paused
  // read's data change starts nothing.
  a_top_protocol_charged_once :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (rec_valid && (rec_data[KG_REC_OWNER_BIT] == KG_OWNER_CORE))
      |-> ((rec_data[KG_REC_CODE_LSB+:3] == KG_FAULT_PROTOCOL) == core_protocol_now))
  else
    $error(
        "top: core record code %0d, PROTOCOL expected %b",
        rec_data[KG_REC_CODE_LSB+:3],
        core_protocol_now
    );

  a_top_rdata_after_reset :
  assert property (@(posedge clk) rst |=> (s_core_rdata == 32'd0))
  else $error("top: s_core_rdata %h in the cycle after a reset cycle", s_core_rdata);

  // The abort cycle comes at the limit in force (TIMEOUT unless programmed lower); a limit
  // lowered below a waiting request's count aborts it in the first cycle with the new limit.
  a_top_abort_at_timeout :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      abort_now |-> ((wait_count >= timeout_limit) && (32'(wait_count) <= TIMEOUT) && !m_mem_req))
  else $error("top: abort at count %0d, not at the timeout limit %0d", wait_count, timeout_limit);

  a_top_idle_reset_held :
  assert property (@(posedge clk) rst [* IdleBound] |=> idle_now)
  else $error("top: not idle %0d cycles into reset", IdleBound);

  a_top_idle_after_reset :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (since_reset_reg == 3'(IdleBound)) |-> (idle_seen_reg || idle_now))
  else $error("top: no idle cycle within %0d cycles of a reset edge", IdleBound);

  a_top_dbg_latency :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (latency_active_reg && latency_ok_reg && (latency_cycle_reg == 3'(LatencyBound)))
      |-> s_dbg_rvalid)
  else $error("top: bring-up RAM access not answered within %0d cycles", LatencyBound);

  // With a zero-wait memory the core is paused only by the bring-up access completing that cycle.
  a_top_core_cost :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (!ungranted_prev_reg && !port_ungranted && s_core_pause) |-> dbg_done)
  else $error("top: core paused with a zero-wait memory and no bring-up access completing");

  a_top_core_cost_once :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (!ungranted_prev_reg && !port_ungranted && s_core_pause) |=> (port_ungranted || !s_core_pause))
  else $error("top: two consecutive core pause cycles with a zero-wait memory");

  a_top_response_idle_zero :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      !s_dbg_rvalid |-> ((s_dbg_rresp == KG_RESP_OKAY) && (s_dbg_rdata == 32'd0)))
  else $error("top: bring-up response bus not zero without s_dbg_rvalid");

  a_top_fault_code_zero :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      !fault |-> (fault_code == KG_FAULT_NONE))
  else $error("top: fault_code %0d while fault is low", fault_code);

  // The event fields are defined only while its valid bit is set.
  a_top_fev_a :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (fev_a[KG_FEV_VALID_BIT] == model_fev_a[KG_FEV_VALID_BIT])
      && (!fev_a[KG_FEV_VALID_BIT] || (fev_a == model_fev_a)))
  else $error("top: fev_a %h not built from the record, expected %h", fev_a, model_fev_a);

  a_top_protect_sticky :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      protect_armed_reg |=> protect_armed_reg)
  else $error("top: protection disarmed without reset");

  a_top_protect_arms :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      boot_done_sync |=> protect_armed_reg)
  else $error("top: protection not armed the cycle after synchronized boot_done");

  a_top_protect_not_early :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (!protect_armed_reg && !boot_done_sync) |=> !protect_armed_reg)
  else $error("top: protection armed without synchronized boot_done");

  a_top_boot_done_sync :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      boot_done [* 3] |=> protect_armed_reg)
  else $error("top: boot_done held three cycles did not arm protection");

  a_top_protect_reset :
  assert property (@(posedge clk) rst |=> !protect_armed_reg && (cycle_count_reg == 32'd0))
  else $error("top: protection or cycle counter not cleared by reset");

  a_top_cycle_count :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      1'b1 |=> (cycle_count_reg == $past(
      cycle_count_reg
  ) + 32'd1))
  else $error("top: cycle counter did not advance by one");

  // The measured targets' conditions do occur: the bounds above are not vacuous.
  c_top_latency_met :
  cover property (@(posedge clk) disable iff (rst) latency_active_reg && latency_ok_reg
      && s_dbg_rvalid && (latency_cycle_reg == 3'(LatencyBound)));
  c_top_core_cost_paid :
  cover property (@(posedge clk) disable iff (rst) !ungranted_prev_reg && !port_ungranted
      && s_core_pause && dbg_done);
  c_top_data_break :
  cover property (@(posedge clk) disable iff (rst) core_data_break && !owner_dbg && m_mem_req);
  c_top_read_data_change :
  cover property (@(posedge clk) disable iff (rst) core_read_data_change && !owner_dbg);
  c_top_idle_after_reset :
  cover property (@(posedge clk) (since_reset_reg == 3'(IdleBound)) && idle_seen_reg);

endmodule

bind kite_guard kite_guard_sva #(
    .ADDR_W(ADDR_W),
    .RAM_BYTES_LOG2(RAM_BYTES_LOG2),
    .TIMEOUT(TIMEOUT),
    .TRACE_DEPTH(TRACE_DEPTH),
    .PROTECT_TOP(PROTECT_TOP)
) u_kite_guard_sva (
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
    .s_dbg_window(s_dbg_addr[ADDR_W-1-:3]),
    .s_dbg_grant(s_dbg_grant),
    .s_dbg_rvalid(s_dbg_rvalid),
    .s_dbg_rdata(s_dbg_rdata),
    .s_dbg_rresp(s_dbg_rresp),
    .m_mem_req(m_mem_req),
    .m_mem_addr(m_mem_addr),
    .m_mem_we(m_mem_we),
    .m_mem_wdata(m_mem_wdata),
    .m_mem_grant(m_mem_grant),
    .fault(fault),
    .fault_code(fault_code),
    .trace_frozen(trace_frozen),
    .protect_armed_reg(protect_armed_reg),
    .cycle_count_reg(cycle_count_reg),
    .fev_a(fev_a),
    .rec_valid(rec_valid),
    .rec_data(rec_data),
    .boot_done_sync(u_sync_boot.sync_out),
    .abort_now(u_watchdog.abort_now),
    .wait_count(u_watchdog.wait_count),
    .timeout_limit(u_watchdog.limit),
    .dreq_valid(u_dbg_port.dreq_valid),
    .dreq_addr(u_dbg_port.dreq_addr),
    .dreq_we(u_dbg_port.dreq_we),
    .dreq_wdata(u_dbg_port.dreq_wdata),
    .dbg_done(u_arbiter.dbg_done),
    .dbg_rdata_valid(u_arbiter.dbg_rdata_valid),
    .trace_count(u_trace.count)
);
