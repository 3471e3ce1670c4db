// Cover points of the test plan, bound to kite_guard: each counts one named corner case or
// feature of the specification in the top-level tests. Nothing here asserts; the coverage
// target fails when one of them is never hit.
module kg_cover #(
    parameter integer ADDR_W = 30,
    parameter integer RAM_BYTES_LOG2 = 13,
    parameter integer TIMEOUT = 256,
    parameter integer TRACE_DEPTH = 32,
    parameter integer PROTECT_TOP = 0
) (
    input wire clk,
    input wire rst,
    input wire s_core_req,
    input wire [ADDR_W-1:0] s_core_addr_next,
    input wire [3:0] s_core_we_next,
    input wire [31:0] s_core_wdata,
    input wire s_core_grant,
    input wire s_core_pause,
    input wire s_dbg_req,
    input wire [ADDR_W-1:0] s_dbg_addr,
    input wire [3:0] s_dbg_we,
    input wire s_dbg_grant,
    input wire s_dbg_rvalid,
    input wire [1:0] s_dbg_rresp,
    input wire m_mem_req,
    input wire [3:0] m_mem_we,
    input wire m_mem_grant,
    input wire fault,
    input wire [2:0] fault_code,
    input wire trace_frozen,
    input wire protect_armed_reg,
    input wire [1:0] win_enable,
    input wire [2*(RAM_BYTES_LOG2-1)-1:0] win_base,
    input wire [2*(RAM_BYTES_LOG2-1)-1:0] win_limit,
    input wire rec_valid,
    input wire [2:0] rec_code,
    input wire abort_now,
    input wire [8:0] wait_count,
    input wire dreq_valid,
    input wire dbg_done,
    input wire reg_valid,
    input wire reg_write,
    input wire reg_decode_err,
    input wire [7:0] fault_mask,
    input wire [$clog2(TRACE_DEPTH+1)-1:0] trace_count,
    input wire [7:0] reg_offset,
    input wire [31:0] reg_wdata,
    // Window control pairs {lock, enable}; only the lock bits are counted here.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [3:0] win_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire fev_w_valid,
    input wire trace_triggered,
    input wire trace_rearm,
    input wire trace_rec_kept,
    input wire trace_rec_passes,
    input wire [8:0] timeout_limit,
    input wire [4:0] event_inc,
    input wire [4:0] event_clear
);
  `include "kg_defs.vh"
  `include "sva/kg_sva_rules.svh"

  logic core_alias;
  logic core_protected_word;
  logic core_write_out_as_read;
  logic core_we_legal;
  logic core_recorded;
  logic dbg_in_ram;
  logic dbg_write_performed;
  logic idle_now;
  // Previous-cycle values, for the edges and the hold-rule changes below.
  logic [ADDR_W-1:0] core_addr_prev_reg;
  logic [3:0] core_we_prev_reg;
  logic [31:0] core_wdata_prev_reg;
  logic fault_prev_reg;
  logic frozen_prev_reg;
  logic armed_prev_reg;
  logic core_addr_changed;
  logic core_we_changed;
  logic core_data_changed;
  logic core_store_data_blocked;
  logic fault_rose;
  logic frozen_rose;
  logic frozen_fell;
  logic armed_rose;

  always_ff @(posedge clk) begin
    core_addr_prev_reg <= s_core_addr_next;
    core_we_prev_reg <= s_core_we_next;
    core_wdata_prev_reg <= s_core_wdata;
    fault_prev_reg <= fault;
    frozen_prev_reg <= trace_frozen;
    armed_prev_reg <= protect_armed_reg;
  end

  // A bring-up write into an enabled window is refused at accept, like a protected one.
  logic dbg_window_write;
  assign dbg_window_write = kg_windows_write(
      30'(s_dbg_addr), s_dbg_we, win_enable, 64'(win_base), 64'(win_limit), ADDR_W, RAM_BYTES_LOG2
  );
  logic core_window_write;
  assign core_window_write = kg_windows_write(
      30'(s_core_addr_next),
      s_core_we_next,
      win_enable,
      64'(win_base),
      64'(win_limit),
      ADDR_W,
      RAM_BYTES_LOG2
  );
  logic reg_wr;
  logic win_locked_write;
  logic timeout_write;
  logic timeout_write_legal;
  assign reg_wr = reg_valid && reg_write;
  assign win_locked_write = reg_wr && (
      (win_ctrl[1] && (reg_offset inside {KG_REG_WIN0_CTRL, KG_REG_WIN0_BASE, KG_REG_WIN0_LIMIT}))
      || (win_ctrl[3] && (reg_offset inside {KG_REG_WIN1_CTRL, KG_REG_WIN1_BASE,
                                            KG_REG_WIN1_LIMIT})));
  assign timeout_write = reg_wr && (reg_offset == KG_REG_TIMEOUT_LIMIT);
  assign timeout_write_legal = timeout_write && (reg_wdata >= 32'd2) && (reg_wdata <= 32'(TIMEOUT));

  always_comb begin
    core_alias = kg_alias(30'(s_core_addr_next), ADDR_W, RAM_BYTES_LOG2);
    core_protected_word =
        kg_protected_word(30'(s_core_addr_next), ADDR_W, RAM_BYTES_LOG2, PROTECT_TOP);
    // A granted core write that went to memory with its enables forced to zero.
    core_write_out_as_read = s_core_grant && m_mem_req && (s_core_we_next != 4'b0000)
        && (m_mem_we == 4'b0000);
    core_recorded = s_core_grant && rec_valid;
    core_we_legal = kg_legal_we(s_core_we_next);
    core_addr_changed = s_core_addr_next != core_addr_prev_reg;
    core_we_changed = s_core_we_next != core_we_prev_reg;
    core_data_changed = s_core_wdata != core_wdata_prev_reg;
    // The core presents its paused store again with only the write data changed, and the port
    // carries it with enables zero.
    core_store_data_blocked = s_core_req && !core_addr_changed && !core_we_changed
        && core_data_changed && m_mem_req && (m_mem_we == 4'b0000);
    fault_rose = fault && !fault_prev_reg;
    frozen_rose = trace_frozen && !frozen_prev_reg;
    frozen_fell = !trace_frozen && frozen_prev_reg;
    armed_rose = protect_armed_reg && !armed_prev_reg;
    dbg_in_ram = kg_in_ram(30'(s_dbg_addr), ADDR_W);
    // A bring-up write the port accepts and will perform: in the RAM window and passing the
    // request checks with the protection state of its accept cycle, so not refused.
    dbg_write_performed = (s_dbg_we != 4'b0000) && dbg_in_ram && (kg_check_code_win(
      30'(s_dbg_addr),
      s_dbg_we,
      protect_armed_reg,
      dbg_window_write,
      ADDR_W,
      RAM_BYTES_LOG2,
      PROTECT_TOP
    ) == KG_FAULT_NONE);
    idle_now = s_dbg_grant && !s_dbg_rvalid && !dreq_valid && (wait_count == 9'd0) && !fault
        && !trace_frozen && (trace_count == '0);
  end

  // Request checks on the core port: each blocked or flagged access is recorded with its code.
  cp_core_illegal_be_blocked :
  cover property (@(posedge clk) disable iff (rst)
      core_write_out_as_read && !core_we_legal && core_recorded
      && (rec_code == KG_FAULT_ILLEGAL_BE));
  cp_core_be0110_blocked :
  cover property (@(posedge clk) disable iff (rst)
      core_write_out_as_read && (s_core_we_next == 4'b0110) && core_recorded
      && (rec_code == KG_FAULT_ILLEGAL_BE));
  cp_core_alias_read_flagged :
  cover property (@(posedge clk) disable iff (rst)
      (s_core_we_next == 4'b0000) && core_alias && m_mem_req && m_mem_grant && core_recorded
      && (rec_code == KG_FAULT_ALIAS));
  cp_core_alias_write_blocked :
  cover property (@(posedge clk) disable iff (rst)
      core_write_out_as_read && core_we_legal && core_alias && core_recorded
      && (rec_code == KG_FAULT_ALIAS));
  cp_core_protected_write_blocked :
  cover property (@(posedge clk) disable iff (rst)
      core_write_out_as_read && core_we_legal && !core_alias && core_protected_word
      && protect_armed_reg && core_recorded && (rec_code == KG_FAULT_PROTECTED));
  cp_protect_arms :
  cover property (@(posedge clk) disable iff (rst) armed_rose);

  // Hold rule: the paused core changes its address or enables, or drops its request.
  cp_core_hold_addr_change :
  cover property (@(posedge clk) disable iff (rst)
      s_core_pause ##1 (s_core_req && core_addr_changed));
  cp_core_hold_we_change :
  cover property (@(posedge clk) disable iff (rst)
      s_core_pause ##1 (s_core_req && !core_addr_changed
      && core_we_changed));
  cp_core_hold_drop :
  cover property (@(posedge clk) disable iff (rst) s_core_pause ##1 !s_core_req);
  // Hold rule for a paused store's data, per store width, and a paused read's data (not
  // compared).
  cp_core_hold_data_word :
  cover property (@(posedge clk) disable iff (rst)
      s_core_pause ##1 (core_store_data_blocked && (s_core_we_next == 4'b1111)));
  cp_core_hold_data_half :
  cover property (@(posedge clk) disable iff (rst)
      s_core_pause ##1 (core_store_data_blocked
      && ((s_core_we_next == 4'b0011) || (s_core_we_next == 4'b1100))));
  cp_core_hold_data_byte :
  cover property (@(posedge clk) disable iff (rst)
      s_core_pause ##1 (core_store_data_blocked && $onehot(
      s_core_we_next
  )));
  cp_core_hold_read_data_ignored :
  cover property (@(posedge clk) disable iff (rst)
      s_core_pause ##1 (s_core_req && !core_addr_changed && (s_core_we_next == 4'b0000)
      && (core_we_prev_reg == 4'b0000) && core_data_changed && s_core_pause));

  // Arbiter: cycle steal, same-word writes, a bring-up request behind a core in wait states.
  // Each counts a transfer only with m_mem_req high: an abort completes an access without one.
  cp_dbg_steals_core_cycle :
  cover property (@(posedge clk) disable iff (rst)
      dbg_done && m_mem_req && m_mem_grant && s_core_pause);
  cp_same_word_write :
  cover property (@(posedge clk) disable iff (rst)
      s_core_grant && m_mem_req && m_mem_grant && (m_mem_we != 4'b0000) && s_dbg_req
      && s_dbg_grant && dbg_write_performed && (s_dbg_addr == s_core_addr_next));
  cp_dbg_behind_core_wait :
  cover property (@(posedge clk) disable iff (rst)
      dreq_valid && s_core_grant && m_mem_req && m_mem_grant && (wait_count != 9'd0));
  cp_dbg_latency_3 :
  cover property (@(posedge clk) disable iff (rst)
      (s_dbg_req && s_dbg_grant && dbg_in_ram && s_core_req) ##3
      (s_dbg_rvalid && (s_dbg_rresp == KG_RESP_OKAY)));
  cp_dbg_back_to_back :
  cover property (@(posedge clk) disable iff (rst) s_dbg_rvalid && s_dbg_req && s_dbg_grant);

  // Watchdog and abort: the grant one cycle early, in the abort cycle and one cycle late, for
  // each master (a late grant belongs to whatever is then on the port, or to nothing), and an
  // abort with a bring-up request waiting.
  cp_core_grant_before_timeout :
  cover property (@(posedge clk) disable iff (rst)
      s_core_grant && m_mem_req && m_mem_grant && (32'(wait_count) == TIMEOUT - 1));
  cp_core_abort_with_grant :
  cover property (@(posedge clk) disable iff (rst) abort_now && m_mem_grant && s_core_grant);
  cp_core_grant_after_abort :
  cover property (@(posedge clk) disable iff (rst) (abort_now && s_core_grant) ##1 m_mem_grant);
  cp_dbg_grant_before_timeout :
  cover property (@(posedge clk) disable iff (rst)
      dbg_done && m_mem_req && m_mem_grant && (32'(wait_count) == TIMEOUT - 1));
  cp_dbg_abort_with_grant :
  cover property (@(posedge clk) disable iff (rst) abort_now && m_mem_grant && dbg_done);
  cp_dbg_grant_after_abort :
  cover property (@(posedge clk) disable iff (rst) (abort_now && dbg_done) ##1 m_mem_grant);
  cp_core_abort_dbg_pending :
  cover property (@(posedge clk) disable iff (rst) abort_now && s_core_grant && dreq_valid);
  cp_core_hold_break_abort :
  cover property (@(posedge clk) disable iff (rst)
      s_core_pause ##1 (abort_now && s_core_req && core_addr_changed && s_core_grant));
  cp_core_hold_data_abort :
  cover property (@(posedge clk) disable iff (rst)
      s_core_pause ##1 (abort_now && s_core_req && !core_addr_changed && !core_we_changed
      && (s_core_we_next != 4'b0000) && core_data_changed && s_core_grant && (m_mem_we == 4'b0000)));

  // Bring-up responses and register writes.
  cp_dbg_resp_okay :
  cover property (@(posedge clk) disable iff (rst) s_dbg_rvalid && (s_dbg_rresp == KG_RESP_OKAY));
  cp_dbg_resp_decode :
  cover property (@(posedge clk) disable iff (rst) s_dbg_rvalid && (s_dbg_rresp == KG_RESP_DECODE));
  cp_dbg_resp_blocked :
  cover property (@(posedge clk) disable iff (rst)
      s_dbg_rvalid && (s_dbg_rresp == KG_RESP_BLOCKED));
  cp_dbg_resp_timeout :
  cover property (@(posedge clk) disable iff (rst)
      s_dbg_rvalid && (s_dbg_rresp == KG_RESP_TIMEOUT));
  cp_dbg_register_write :
  cover property (@(posedge clk) disable iff (rst) reg_valid && reg_write && !reg_decode_err);

  // Fault logger and trace: every first-fault code, a masked fault, freeze, re-arm, wrap.
  cp_fault_protocol :
  cover property (@(posedge clk) disable iff (rst) fault_rose && (fault_code == KG_FAULT_PROTOCOL));
  cp_fault_illegal_be :
  cover property (@(posedge clk) disable iff (rst)
      fault_rose && (fault_code == KG_FAULT_ILLEGAL_BE));
  cp_fault_alias :
  cover property (@(posedge clk) disable iff (rst) fault_rose && (fault_code == KG_FAULT_ALIAS));
  cp_fault_protected :
  cover property (@(posedge clk) disable iff (rst)
      fault_rose && (fault_code == KG_FAULT_PROTECTED));
  cp_fault_timeout :
  cover property (@(posedge clk) disable iff (rst) fault_rose && (fault_code == KG_FAULT_TIMEOUT));
  cp_fault_masked :
  cover property (@(posedge clk) disable iff (rst)
      rec_valid && (rec_code != KG_FAULT_NONE) && !fault_mask[rec_code]);
  cp_trace_freeze :
  cover property (@(posedge clk) disable iff (rst) frozen_rose);
  cp_trace_rearm :
  cover property (@(posedge clk) disable iff (rst) frozen_fell);
  cp_trace_wrap :
  cover property (@(posedge clk) disable iff (rst)
      rec_valid && !trace_frozen && (32'(trace_count) == TRACE_DEPTH));

  // Reset in operation and idle after reset.
  cp_reset_mid_pause :
  cover property (@(posedge clk) (!rst && s_core_pause) ##1 rst);
  // Write-protect windows: a core write blocked in its first cycle, a refused bring-up write, a
  // window enabled over a paused core write (which keeps its first cycle's result), a write to
  // a locked window's register.
  cp_win_core_blocked :
  cover property (@(posedge clk) disable iff (rst)
      core_window_write && !core_protected_word && core_write_out_as_read && core_recorded
      && (rec_code == KG_FAULT_PROTECTED));
  cp_win_dbg_blocked :
  cover property (@(posedge clk) disable iff (rst)
      s_dbg_req && s_dbg_grant && dbg_in_ram && dbg_window_write && kg_legal_we(
      s_dbg_we
  ) && !kg_alias(
      30'(s_dbg_addr), ADDR_W, RAM_BYTES_LOG2
  ));
  cp_win_enabled_while_paused :
  cover property (@(posedge clk) disable iff (rst)
      (s_core_pause && (s_core_we_next != 4'b0000) && !core_window_write) ##1 (s_core_req
      && !core_addr_changed && !core_we_changed && core_window_write));
  cp_win_locked_write :
  cover property (@(posedge clk) disable iff (rst) win_locked_write);

  // Watchpoints: a hit reported and one masked, a hit on a record that carried a check code.
  cp_watch_hit_reported :
  cover property (@(posedge clk) disable iff (rst) fev_w_valid && fault_mask[KG_FAULT_WATCH]);
  cp_watch_hit_masked :
  cover property (@(posedge clk) disable iff (rst) fev_w_valid && !fault_mask[KG_FAULT_WATCH]);
  cp_watch_with_code :
  cover property (@(posedge clk) disable iff (rst)
      (rec_valid && (rec_code != KG_FAULT_NONE)) ##1 fev_w_valid);

  // Trace filter and post-trigger count.
  cp_trace_filter_drop :
  cover property (@(posedge clk) disable iff (rst)
      rec_valid && !trace_frozen && !trace_rearm && !trace_rec_passes && !trace_rec_kept);
  cp_trace_post_trigger :
  cover property (@(posedge clk) disable iff (rst) trace_triggered && trace_rec_kept);
  cp_trace_post_freeze :
  cover property (@(posedge clk) disable iff (rst) trace_triggered ##1 (trace_frozen
      && !trace_triggered));
  cp_trace_trigger_filtered :
  cover property (@(posedge clk) disable iff (rst)
      !trace_triggered && trace_rec_kept && !trace_rec_passes);

  // Run-time timeout limit.
  cp_timeout_programmed :
  cover property (@(posedge clk) disable iff (rst) abort_now && (32'(timeout_limit) != TIMEOUT));
  cp_timeout_changed_while_waiting :
  cover property (@(posedge clk) disable iff (rst)
      m_mem_req && !m_mem_grant && timeout_write_legal && (32'(reg_wdata) != 32'(timeout_limit)));
  cp_timeout_write_ignored :
  cover property (@(posedge clk) disable iff (rst) timeout_write && !timeout_write_legal);

  // Event counters: each one counting, and a clear in a cycle with its event.
  cp_counter_core_grant :
  cover property (@(posedge clk) disable iff (rst) event_inc[KG_CNT_CORE_GRANT]);
  cp_counter_core_pause :
  cover property (@(posedge clk) disable iff (rst) event_inc[KG_CNT_CORE_PAUSE]);
  cp_counter_dbg_access :
  cover property (@(posedge clk) disable iff (rst) event_inc[KG_CNT_DBG_ACCESS]);
  cp_counter_abort :
  cover property (@(posedge clk) disable iff (rst) event_inc[KG_CNT_ABORT]);
  cp_counter_blocked :
  cover property (@(posedge clk) disable iff (rst) event_inc[KG_CNT_BLOCKED]);
  cp_counter_clear_with_event :
  cover property (@(posedge clk) disable iff (rst) (event_clear & event_inc) != 5'b00000);

  cp_reset_mid_dbg :
  cover property (@(posedge clk) (!rst && dreq_valid) ##1 rst);
  cp_idle_after_reset :
  cover property (@(posedge clk) rst ##1 (!rst && idle_now));

endmodule

bind kite_guard kg_cover #(
    .ADDR_W(ADDR_W),
    .RAM_BYTES_LOG2(RAM_BYTES_LOG2),
    .TIMEOUT(TIMEOUT),
    .TRACE_DEPTH(TRACE_DEPTH),
    .PROTECT_TOP(PROTECT_TOP)
) u_kg_cover (
    .clk(clk),
    .rst(rst),
    .s_core_req(s_core_req),
    .s_core_addr_next(s_core_addr_next),
    .s_core_we_next(s_core_we_next),
    .s_core_wdata(s_core_wdata),
    .s_core_grant(s_core_grant),
    .s_core_pause(s_core_pause),
    .s_dbg_req(s_dbg_req),
    .s_dbg_addr(s_dbg_addr),
    .s_dbg_we(s_dbg_we),
    .s_dbg_grant(s_dbg_grant),
    .s_dbg_rvalid(s_dbg_rvalid),
    .s_dbg_rresp(s_dbg_rresp),
    .m_mem_req(m_mem_req),
    .m_mem_we(m_mem_we),
    .m_mem_grant(m_mem_grant),
    .fault(fault),
    .fault_code(fault_code),
    .trace_frozen(trace_frozen),
    .protect_armed_reg(protect_armed_reg),
    .win_enable(win_enable),
    .win_base(win_base),
    .win_limit(win_limit),
    .rec_valid(rec_valid),
    .rec_code(rec_data[KG_REC_CODE_LSB+:3]),
    .abort_now(u_watchdog.abort_now),
    .wait_count(u_watchdog.wait_count),
    .dreq_valid(u_dbg_port.dreq_valid),
    .dbg_done(u_arbiter.dbg_done),
    .reg_valid(reg_valid),
    .reg_write(reg_write),
    .reg_decode_err(reg_decode_err),
    .fault_mask(u_regs.fault_mask),
    .trace_count(u_trace.count),
    .reg_offset(reg_offset),
    .reg_wdata(reg_wdata),
    .win_ctrl(u_regs.win_ctrl_bus),
    .fev_w_valid(fev_w[KG_FEV_VALID_BIT]),
    .trace_triggered(u_trace.triggered),
    .trace_rearm(trace_rearm),
    .trace_rec_kept(u_trace.rec_kept),
    .trace_rec_passes(u_trace.rec_passes),
    .timeout_limit(u_watchdog.limit),
    .event_inc(event_inc),
    .event_clear(event_clear)
);
