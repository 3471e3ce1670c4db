// Bound checker for the register-programmed behaviour of kite_guard, from the specification's
// Write-protect windows, Run-time timeout limit, Watchpoints and Event counters sections. Models
// built from the ports and the register writes predict the window rule, the abort at the
// programmed limit, the watch events and the five counters.
module kg_programmed_sva #(
    parameter integer ADDR_W = 30,
    parameter integer RAM_BYTES_LOG2 = 13,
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
    input wire s_dbg_req,
    input wire s_dbg_grant,
    input wire m_mem_req,
    input wire [ADDR_W-1:0] m_mem_addr,
    input wire [3:0] m_mem_we,
    input wire m_mem_grant,
    input wire dreq_valid,
    input wire reg_valid,
    input wire reg_write,
    input wire [7:0] reg_offset,
    input wire [31:0] reg_wdata,
    input wire [1:0] win_enable,
    input wire [2*(RAM_BYTES_LOG2-1)-1:0] win_base,
    input wire [2*(RAM_BYTES_LOG2-1)-1:0] win_limit,
    input wire [9:0] watch_ctrl,
    input wire [2*ADDR_W-1:0] watch_addr,
    input wire [2*ADDR_W-1:0] watch_amask,
    input wire [63:0] watch_data,
    input wire [63:0] watch_dmask,
    input wire abort_now,
    input wire [8:0] timeout_limit,
    input wire rec_valid,
    input wire [95:0] rec_data,
    input wire [1:0] watch_hit,
    input wire [38:0] fev_w,
    input wire [159:0] event_count
);
  `include "kg_defs.vh"
  `include "sva/kg_sva_rules.svh"

  localparam integer WBW = RAM_BYTES_LOG2 - 1;

  // Simulation-only checker state: the models are valid from the first reset edge, so this one
  // flag needs a known power-up value; the design's own state never relies on one.
  /* verilator lint_off PROCASSINIT */
  logic seen_reset_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk) if (rst) seen_reset_reg <= 1'b1;

  // The windows as they stood when the current core request, and the bring-up request in the
  // slot, were first checked.
  logic [1:0] core_win_enable_reg;
  logic [2*WBW-1:0] core_win_base_reg;
  logic [2*WBW-1:0] core_win_limit_reg;
  logic [1:0] dbg_win_enable_reg;
  logic [2*WBW-1:0] dbg_win_base_reg;
  logic [2*WBW-1:0] dbg_win_limit_reg;
  logic [1:0] core_win_enable;
  logic [2*WBW-1:0] core_win_base;
  logic [2*WBW-1:0] core_win_limit;

  // The core's hold rule from the port alone (only the first-cycle flag is used here).
  /* verilator lint_off UNUSEDSIGNAL */
  logic [3:0] core_held_we;
  logic [31:0] core_held_wdata;
  logic core_same_place;
  logic core_continuation;
  logic core_hold_break;
  logic core_data_break;
  logic core_protocol_now;
  /* verilator lint_on UNUSEDSIGNAL */
  logic core_first;

  // Port owner by the Arbiter section's rules.
  logic ungranted_prev_reg;
  logic owner_dbg_prev_reg;
  logic owner_dbg;
  logic port_window_write;

  // Timeout limit and the count of consecutive un-granted cycles, from the register writes.
  logic [9:0] limit_model_reg;
  logic [9:0] wait_model_reg;
  logic limit_changed_in_wait_reg;
  logic limit_write;
  logic limit_write_legal;
  logic port_ungranted;

  // Watch events one cycle after their record, from the watch registers of the record's cycle.
  logic [1:0] watch_model;
  logic [1:0] watch_model_reg;
  logic [38:0] fev_w_model_reg;

  // Event counters.
  logic [31:0] count_model_reg[KG_CNT_COUNT];
  logic [KG_CNT_COUNT-1:0] count_event;
  logic [KG_CNT_COUNT-1:0] count_clear;
  logic [2:0] rec_code;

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

  function automatic logic window_write(input logic [ADDR_W-1:0] addr, input logic [3:0] enables,
                                        input logic [1:0] enable, input logic [2*WBW-1:0] base,
                                        input logic [2*WBW-1:0] limit);
    window_write =
        kg_windows_write(30'(addr), enables, enable, 64'(base), 64'(limit), ADDR_W, RAM_BYTES_LOG2);
  endfunction

  function automatic logic watch_match(input integer point, input logic [95:0] rec);
    logic [4:0] ctrl;
    logic is_write;
    logic [ADDR_W-1:0] addr;
    logic [31:0] wdata;
    logic [31:0] dmask;
    ctrl = watch_ctrl[point*5+:5];
    addr = rec[KG_REC_ADDR_LSB+:ADDR_W];
    wdata = rec[KG_REC_WDATA_LSB+:32];
    dmask = watch_dmask[point*32+:32];
    is_write = rec[KG_REC_WE_LSB+:4] != 4'b0000;
    watch_match = ctrl[0] && (is_write ? ctrl[2] : ctrl[1])
        && (rec[KG_REC_OWNER_BIT] ? ctrl[4] : ctrl[3])
        && (((addr ^ watch_addr[point*ADDR_W+:ADDR_W]) & watch_amask[point*ADDR_W+:ADDR_W]) == '0)
        && ((dmask == 32'd0) || (is_write && (((wdata ^ watch_data[point*32+:32]) & dmask) == '0)));
  endfunction

  always_comb begin
    core_win_enable = core_first ? win_enable : core_win_enable_reg;
    core_win_base = core_first ? win_base : core_win_base_reg;
    core_win_limit = core_first ? win_limit : core_win_limit_reg;
    owner_dbg = ungranted_prev_reg ? owner_dbg_prev_reg
        : (dreq_valid && !(s_core_req && owner_dbg_prev_reg));
    port_window_write = owner_dbg ? window_write(m_mem_addr, m_mem_we, dbg_win_enable_reg,
                                                 dbg_win_base_reg, dbg_win_limit_reg) :
        window_write(m_mem_addr, m_mem_we, core_win_enable, core_win_base, core_win_limit);
    port_ungranted = m_mem_req && !m_mem_grant;
    limit_write = reg_valid && reg_write && (reg_offset == KG_REG_TIMEOUT_LIMIT);
    limit_write_legal = limit_write && (reg_wdata >= 32'd2) && (reg_wdata <= 32'(TIMEOUT));
    watch_model[0] = rec_valid && watch_match(0, rec_data);
    watch_model[1] = rec_valid && watch_match(1, rec_data);
    rec_code = rec_data[KG_REC_CODE_LSB+:3];
    count_event[KG_CNT_CORE_GRANT] = rec_valid && !rec_data[KG_REC_OWNER_BIT]
        && !rec_data[KG_REC_TIMED_OUT_BIT];
    count_event[KG_CNT_CORE_PAUSE] = s_core_pause;
    count_event[KG_CNT_DBG_ACCESS] = rec_valid && rec_data[KG_REC_OWNER_BIT];
    count_event[KG_CNT_ABORT] = rec_valid && rec_data[KG_REC_TIMED_OUT_BIT];
    count_event[KG_CNT_BLOCKED] = rec_valid && (rec_data[KG_REC_WE_LSB+:4] != 4'b0000)
        && (rec_code inside {KG_FAULT_PROTOCOL, KG_FAULT_ILLEGAL_BE, KG_FAULT_ALIAS,
                             KG_FAULT_PROTECTED});
    count_clear[KG_CNT_CORE_GRANT] = reg_valid && reg_write
        && (reg_offset == KG_REG_CNT_CORE_GRANT);
    count_clear[KG_CNT_CORE_PAUSE] = reg_valid && reg_write
        && (reg_offset == KG_REG_CNT_CORE_PAUSE);
    count_clear[KG_CNT_DBG_ACCESS] = reg_valid && reg_write
        && (reg_offset == KG_REG_CNT_DBG_ACCESS);
    count_clear[KG_CNT_ABORT] = reg_valid && reg_write && (reg_offset == KG_REG_CNT_ABORT);
    count_clear[KG_CNT_BLOCKED] = reg_valid && reg_write && (reg_offset == KG_REG_CNT_BLOCKED);
  end

  always_ff @(posedge clk) begin
    core_win_enable_reg <= core_win_enable;
    core_win_base_reg   <= core_win_base;
    core_win_limit_reg  <= core_win_limit;
    if (s_dbg_req && s_dbg_grant) begin
      dbg_win_enable_reg <= win_enable;
      dbg_win_base_reg   <= win_base;
      dbg_win_limit_reg  <= win_limit;
    end
    if (rst) begin
      ungranted_prev_reg <= 1'b0;
      owner_dbg_prev_reg <= 1'b0;
      limit_model_reg <= 10'(TIMEOUT);
      wait_model_reg <= '0;
      limit_changed_in_wait_reg <= 1'b0;
      watch_model_reg <= '0;
      fev_w_model_reg <= '0;
      for (int counter = 0; counter < KG_CNT_COUNT; counter++) count_model_reg[counter] <= '0;
    end else begin
      ungranted_prev_reg <= port_ungranted;
      owner_dbg_prev_reg <= owner_dbg;
      if (limit_write_legal) limit_model_reg <= 10'(reg_wdata);
      // The count holds once the abort is due.
      if (!port_ungranted) wait_model_reg <= '0;
      else if (wait_model_reg < limit_model_reg) wait_model_reg <= wait_model_reg + 10'd1;
      limit_changed_in_wait_reg <= port_ungranted
          && (limit_changed_in_wait_reg || (limit_write_legal && 10'(reg_wdata) != limit_model_reg));
      watch_model_reg <= watch_model;
      fev_w_model_reg <= '0;
      if (watch_model != 2'b00) begin
        fev_w_model_reg[KG_FEV_VALID_BIT] <= 1'b1;
        fev_w_model_reg[KG_FEV_CODE_LSB+:3] <= KG_FAULT_WATCH;
        fev_w_model_reg[KG_FEV_OWNER_BIT] <= rec_data[KG_REC_OWNER_BIT];
        fev_w_model_reg[KG_FEV_ADDR_LSB+:30] <= rec_data[KG_REC_ADDR_LSB+:30];
        fev_w_model_reg[KG_FEV_WE_LSB+:4] <= rec_data[KG_REC_WE_LSB+:4];
      end
      for (int counter = 0; counter < KG_CNT_COUNT; counter++) begin
        if (count_clear[counter]) count_model_reg[counter] <= 32'(count_event[counter]);
        else if (count_event[counter] && (count_model_reg[counter] != 32'hFFFF_FFFF))
          count_model_reg[counter] <= count_model_reg[counter] + 32'd1;
      end
    end
  end

  // Twin of the formal window rule: no write into a window, as it stood when the request was
  // first checked (the core's first cycle, the bring-up's accept cycle), reaches m_mem_we. The
  // owner is printed as a bit: a ?: on this variable in the action block stops Verilator 5.052
  // with an internal error when expression coverage is compiled in.
  a_prog_no_window_write :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (m_mem_req && (m_mem_we != 4'b0000)) |-> !port_window_write)
  else
    $error(
        "programmed: write %b into an enabled window at %h reached m_mem_we (bring-up owner %b)",
        m_mem_we,
        m_mem_addr,
        owner_dbg
    );

  a_prog_limit :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      10'(timeout_limit) == limit_model_reg)
  else $error("programmed: timeout limit %0d, expected %0d", timeout_limit, limit_model_reg);

  // Twin of the formal programmed-timeout rule: the abort comes exactly when the count of
  // consecutive un-granted cycles reaches the registered limit, and at the limit itself when the
  // limit did not change during the wait.
  a_prog_abort_at_limit :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      abort_now == (wait_model_reg >= limit_model_reg))
  else
    $error(
        "programmed: abort %b at count %0d with limit %0d",
        abort_now,
        wait_model_reg,
        limit_model_reg
    );

  a_prog_abort_exact :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (abort_now && !limit_changed_in_wait_reg) |-> (wait_model_reg == limit_model_reg))
  else $error("programmed: abort at count %0d, limit %0d", wait_model_reg, limit_model_reg);

  a_prog_abort_no_req :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg) abort_now |-> !m_mem_req)
  else $error("programmed: m_mem_req high in the abort cycle");

  a_prog_watch_hit :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (watch_hit == watch_model_reg) && (fev_w == fev_w_model_reg))
  else
    $error(
        "programmed: watch hit %b fev_w %h, expected %b %h",
        watch_hit,
        fev_w,
        watch_model_reg,
        fev_w_model_reg
    );

  a_prog_counters :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (event_count[0+:32] == count_model_reg[0]) && (event_count[32+:32] == count_model_reg[1])
      && (event_count[64+:32] == count_model_reg[2]) && (event_count[96+:32] == count_model_reg[3])
      && (event_count[128+:32] == count_model_reg[4]))
  else
    $error(
        "programmed: counters %h differ from %h %h %h %h %h",
        event_count,
        count_model_reg[4],
        count_model_reg[3],
        count_model_reg[2],
        count_model_reg[1],
        count_model_reg[0]
    );

endmodule

bind kite_guard kg_programmed_sva #(
    .ADDR_W(ADDR_W),
    .RAM_BYTES_LOG2(RAM_BYTES_LOG2),
    .TIMEOUT(TIMEOUT)
) u_kg_programmed_sva (
    .clk(clk),
    .rst(rst),
    .s_core_req(s_core_req),
    .s_core_addr_next(s_core_addr_next),
    .s_core_we_next(s_core_we_next),
    .s_core_wdata(s_core_wdata),
    .s_core_grant(s_core_grant),
    .s_core_pause(s_core_pause),
    .s_dbg_req(s_dbg_req),
    .s_dbg_grant(s_dbg_grant),
    .m_mem_req(m_mem_req),
    .m_mem_addr(m_mem_addr),
    .m_mem_we(m_mem_we),
    .m_mem_grant(m_mem_grant),
    .dreq_valid(u_dbg_port.dreq_valid),
    .reg_valid(reg_valid),
    .reg_write(reg_write),
    .reg_offset(reg_offset),
    .reg_wdata(reg_wdata),
    .win_enable(win_enable),
    .win_base(win_base),
    .win_limit(win_limit),
    .watch_ctrl(watch_ctrl),
    .watch_addr(watch_addr),
    .watch_amask(watch_amask),
    .watch_data(watch_data),
    .watch_dmask(watch_dmask),
    .abort_now(u_watchdog.abort_now),
    .timeout_limit(u_watchdog.limit),
    .rec_valid(rec_valid),
    .rec_data(rec_data),
    .watch_hit(watch_hit),
    .fev_w(fev_w),
    .event_count(event_count)
);
