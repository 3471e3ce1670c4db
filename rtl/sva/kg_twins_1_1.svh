// Concurrent twins of the release 1.1 formal properties (kite_guard and watch-pair proofs),
// included in the body of kg_formal_twins_sva after its
// declarations. It reads the checker's own core_first, owner_dbg, port_ungranted and
// seen_reset_reg, and needs the parameter TIMEOUT and these inputs besides the present ones:
// s_dbg_wdata [31:0], timeout_limit [8:0] (u_watchdog.limit), dreq_addr [ADDR_W-1:0],
// dreq_we [3:0], dreq_wdata [31:0] (u_dbg_port) and creq_we [3:0] (u_req_check).

// Write-protect windows: the windows as they stood when the core's current request and the
// bring-up's accepted request were first checked, as a hit of that request.
logic twin_core_window_now;
logic twin_core_window_first;
logic twin_core_window_reg;
logic twin_dbg_window_reg;
logic [ADDR_W-1:0] twin_dbg_addr_reg;
logic [3:0] twin_dbg_we_reg;
logic twin_dbg_pending_reg;
logic twin_port_is_core_request;
logic twin_port_is_dbg_request;

// Run-time timeout limit from the bring-up port: a full-word TIMEOUT_LIMIT write accepted in
// one cycle takes effect at the edge ending its slot cycle, the next one.
logic twin_limit_write;
logic twin_limit_pending_reg;
logic [31:0] twin_limit_data_reg;
logic [9:0] twin_limit_reg;
logic [9:0] twin_wait_reg;
logic twin_limit_changed_reg;
logic twin_limit_legal;

function automatic logic twin_window_hit(input logic [ADDR_W-1:0] addr, input logic [3:0] we,
                                         input logic [1:0] enable, input logic [2*WBW-1:0] base,
                                         input logic [2*WBW-1:0] limit);
  twin_window_hit =
      kg_windows_write(30'(addr), we, enable, 64'(base), 64'(limit), ADDR_W, RAM_BYTES_LOG2);
endfunction

always_comb begin
  twin_core_window_now =
      twin_window_hit(s_core_addr_next, s_core_we_next, win_enable, win_base, win_limit);
  twin_core_window_first = core_first ? twin_core_window_now : twin_core_window_reg;
  twin_port_is_core_request = s_core_req && (m_mem_addr == s_core_addr_next)
      && (m_mem_we == s_core_we_next);
  twin_port_is_dbg_request = twin_dbg_pending_reg && (m_mem_addr == twin_dbg_addr_reg)
      && (m_mem_we == twin_dbg_we_reg);
  twin_limit_write = s_dbg_req && s_dbg_grant && kg_in_regs(30'(s_dbg_addr), ADDR_W) &&
      ((s_dbg_addr >> 8) & ((ADDR_W'(1) << (ADDR_W - 11)) - ADDR_W'(1))) == '0 &&
      (s_dbg_addr[7:0] == KG_REG_TIMEOUT_LIMIT) && (s_dbg_we == 4'b1111);
  twin_limit_legal = twin_limit_pending_reg && (twin_limit_data_reg >= 32'd2)
      && (twin_limit_data_reg <= 32'(TIMEOUT));
end

always_ff @(posedge clk) begin
  if (core_first) twin_core_window_reg <= twin_core_window_now;
  twin_limit_data_reg <= s_dbg_wdata;
  if (s_dbg_req && s_dbg_grant) begin
    twin_dbg_addr_reg <= s_dbg_addr;
    twin_dbg_we_reg <= s_dbg_we;
    twin_dbg_window_reg <= twin_window_hit(s_dbg_addr, s_dbg_we, win_enable, win_base, win_limit);
  end
  if (rst) begin
    twin_dbg_pending_reg <= 1'b0;
    twin_limit_pending_reg <= 1'b0;
    twin_limit_reg <= 10'(TIMEOUT);
    twin_wait_reg <= '0;
    twin_limit_changed_reg <= 1'b0;
  end else begin
    if (s_dbg_req && s_dbg_grant) twin_dbg_pending_reg <= 1'b1;
    else if (s_dbg_rvalid) twin_dbg_pending_reg <= 1'b0;
    twin_limit_pending_reg <= twin_limit_write;
    if (twin_limit_legal) twin_limit_reg <= 10'(twin_limit_data_reg[8:0]);
    if (!port_ungranted) twin_wait_reg <= '0;
    else if (twin_wait_reg != 10'h3FF) twin_wait_reg <= twin_wait_reg + 10'd1;
    twin_limit_changed_reg <= port_ungranted && (twin_limit_changed_reg
        || (twin_limit_legal && (10'(twin_limit_data_reg[8:0]) != twin_limit_reg)));
  end
end

// Twin of window_no_write: any write on the port is the core's request outside its
// first-check windows or the bring-up's outside its accept-cycle windows.
a_twin_window_no_write :
assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
    (m_mem_req && (m_mem_we != 4'b0000)) |-> ((twin_port_is_core_request
    && !twin_core_window_first) || (twin_port_is_dbg_request && !twin_dbg_window_reg)))
else $error("twin: write %b at %h into a window as first checked", m_mem_we, m_mem_addr);

// Twins of abort_limit_value, abort_exact (at the limit in force) and abort_at_held_limit.
a_twin_limit_value :
assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
    10'(timeout_limit) == twin_limit_reg)
else $error("twin: timeout limit %0d, expected %0d", timeout_limit, twin_limit_reg);

a_twin_abort_at_limit :
assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
    abort_now == (twin_wait_reg >= twin_limit_reg))
else $error("twin: abort %b at count %0d, limit %0d", abort_now, twin_wait_reg, twin_limit_reg);

a_twin_abort_at_held_limit :
assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
    !twin_limit_changed_reg |-> (abort_now == (twin_wait_reg == twin_limit_reg)))
else
  $error("twin: abort %b at count %0d, held limit %0d", abort_now, twin_wait_reg, twin_limit_reg);

// Twin of the watch pair proof in one copy: the memory port is the arbiter's function of the
// owner's checked request and the abort alone, so no watch term reaches it. Weaker than the
// two-copy proof: it does not show that the checked request itself is free of the watch.
a_twin_watch_port_unchanged :
assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
    (m_mem_req == ((owner_dbg ? dreq_valid : s_core_req) && !abort_now))
    && (m_mem_addr == (owner_dbg ? dreq_addr : s_core_addr_next))
    && (m_mem_wdata == (owner_dbg ? dreq_wdata : s_core_wdata))
    && (m_mem_we == (m_mem_req ? (owner_dbg ? dreq_we : creq_we) : 4'b0000)))
else $error("twin: memory port differs from the owner's checked request");
