// Bound checker for kg_regs, from the specification's Fault logger, Register window, Write-protect
// windows, Watchpoints and Event counters sections. A shadow of the fault logger and writable
// registers predicts fault, the mask, every configuration output and every read.
module kg_regs_sva #(
    parameter integer ADDR_W = 30,
    parameter integer RAM_BYTES_LOG2 = 13,
    parameter integer TIMEOUT = 256,
    parameter integer TRACE_DEPTH = 32,
    parameter integer PROTECT_TOP = 0
) (
    input wire clk,
    input wire rst,
    input wire reg_valid,
    input wire reg_write,
    input wire [7:0] reg_offset,
    input wire [31:0] reg_wdata,
    input wire [38:0] fev_a,
    input wire [38:0] fev_w,
    input wire [38:0] fev_b,
    input wire rec_valid,
    input wire [8:0] rec_wait,
    input wire protect_armed,
    input wire [31:0] cycle_count,
    input wire trace_frozen,
    input wire trace_triggered,
    input wire [$clog2(TRACE_DEPTH+1)-1:0] trace_count,
    input wire [31:0] trace_rd_data,
    input wire [1:0] watch_hit,
    input wire [8:0] timeout_limit,
    input wire [159:0] event_count,
    input wire [31:0] reg_rdata,
    input wire reg_decode_err,
    input wire fault,
    input wire [2:0] fault_code,
    input wire [7:0] fault_mask,
    input wire trace_rearm,
    input wire trace_freeze,
    input wire [$clog2(TRACE_DEPTH)-1:0] trace_rd_index,
    input wire [1:0] trace_rd_word,
    input wire [2:0] trace_filter,
    input wire [$clog2(TRACE_DEPTH)-1:0] trace_post,
    input wire [1:0] win_enable,
    input wire [2*(RAM_BYTES_LOG2-1)-1:0] win_base,
    input wire [2*(RAM_BYTES_LOG2-1)-1:0] win_limit,
    input wire [9:0] watch_ctrl,
    input wire [2*ADDR_W-1:0] watch_addr,
    input wire [2*ADDR_W-1:0] watch_amask,
    input wire [63:0] watch_data,
    input wire [63:0] watch_dmask,
    input wire timeout_wr,
    input wire [31:0] timeout_wdata,
    input wire [4:0] event_clear
);
  `include "kg_defs.vh"

  localparam integer IndexW = $clog2(TRACE_DEPTH);
  localparam integer WBW = RAM_BYTES_LOG2 - 1;

  // Simulation-only checker state: the shadow model is valid from the first reset edge, so this
  // one flag needs a known power-up value; the unit's own state never relies on one.
  /* verilator lint_off PROCASSINIT */
  logic seen_reset_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk) if (rst) seen_reset_reg <= 1'b1;

  logic fault_reg;
  logic [2:0] first_code_reg;
  logic first_owner_reg;
  logic [29:0] first_addr_reg;
  logic [3:0] first_we_reg;
  logic [31:0] first_time_reg;
  logic [6:1] sticky_reg;
  logic [7:0] mask_reg;
  logic [15:0] count_reg;
  logic [8:0] max_wait_reg;
  // Window, watchpoint and trace configuration registers.
  logic [2:0] filter_reg;
  logic [IndexW-1:0] post_reg;
  logic [1:0] win_ctrl_reg[2];
  logic [WBW-1:0] win_base_reg[2];
  logic [WBW-1:0] win_limit_reg[2];
  logic [4:0] watch_ctrl_reg[2];
  logic [ADDR_W-1:0] watch_addr_reg[2];
  logic [ADDR_W-1:0] watch_amask_reg[2];
  logic [31:0] watch_data_reg[2];
  logic [31:0] watch_dmask_reg[2];
  logic [1:0] watch_status_reg;
  logic reg_wr;
  logic report_w;

  logic write_status;
  logic write_count;
  logic write_max_wait;
  logic write_mask;
  logic write_trace_ctrl;
  logic clear_fault;
  logic report_a;
  logic report_b;
  // Indexed by the 3-bit code; codes 0 and 7 are never reported, so those bits stay unread.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [7:0] code_bits;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [17:0] count_sum;
  logic [15:0] count_base;
  logic [8:0] wait_base;
  logic trace_offset;
  logic [5:0] trace_entry;
  logic model_decode;
  logic [31:0] model_rdata;

  always_comb begin
    write_status = reg_valid && reg_write && (reg_offset == KG_REG_FAULT_STATUS);
    write_count = reg_valid && reg_write && (reg_offset == KG_REG_FAULT_COUNT);
    write_max_wait = reg_valid && reg_write && (reg_offset == KG_REG_MAX_WAIT);
    write_mask = reg_valid && reg_write && (reg_offset == KG_REG_FAULT_MASK);
    write_trace_ctrl = reg_valid && reg_write && (reg_offset == KG_REG_TRACE_CTRL);
    clear_fault = write_status && reg_wdata[0];
    reg_wr = reg_valid && reg_write;
    // Reporting uses the mask as registered, the same value the trace sees in that cycle.
    report_a = fev_a[KG_FEV_VALID_BIT] && mask_reg[fev_a[KG_FEV_CODE_LSB+:3]];
    report_w = fev_w[KG_FEV_VALID_BIT] && mask_reg[fev_w[KG_FEV_CODE_LSB+:3]];
    report_b = fev_b[KG_FEV_VALID_BIT] && mask_reg[fev_b[KG_FEV_CODE_LSB+:3]];
    code_bits = '0;
    if (report_a) code_bits[fev_a[KG_FEV_CODE_LSB+:3]] = 1'b1;
    if (report_w) code_bits[fev_w[KG_FEV_CODE_LSB+:3]] = 1'b1;
    if (report_b) code_bits[fev_b[KG_FEV_CODE_LSB+:3]] = 1'b1;
    count_base = write_count ? 16'd0 : count_reg;
    count_sum = 18'(count_base) + 18'(report_a) + 18'(report_w) + 18'(report_b);
    wait_base = write_max_wait ? 9'd0 : max_wait_reg;
    trace_offset = reg_offset >= KG_REG_TRACE_BASE;
    trace_entry = 6'((reg_offset - KG_REG_TRACE_BASE) >> 2);
    model_decode = 1'b0;
    model_rdata = 32'd0;
    case (reg_offset)
      KG_REG_ID: model_rdata = KG_ID_VALUE;
      KG_REG_CONFIG0: model_rdata = {16'(TRACE_DEPTH), 8'(RAM_BYTES_LOG2), 8'(ADDR_W)};
      KG_REG_CONFIG1: model_rdata = 32'(TIMEOUT);
      KG_REG_PROTECT: model_rdata = {protect_armed, 31'(PROTECT_TOP)};
      KG_REG_FAULT_STATUS: model_rdata = {25'd0, sticky_reg, fault_reg};
      KG_REG_FAULT_INFO:
      model_rdata = fault_reg ? {24'd0, first_we_reg, first_owner_reg, first_code_reg} : 32'd0;
      KG_REG_FAULT_ADDR: model_rdata = fault_reg ? {2'd0, first_addr_reg} : 32'd0;
      KG_REG_FAULT_TIME: model_rdata = fault_reg ? first_time_reg : 32'd0;
      KG_REG_FAULT_COUNT: model_rdata = {16'd0, count_reg};
      KG_REG_MAX_WAIT: model_rdata = {23'd0, max_wait_reg};
      KG_REG_FAULT_MASK: model_rdata = {24'd0, mask_reg};
      KG_REG_TRACE_CTRL:
      model_rdata = {16'd0, 8'(trace_count), 6'd0, trace_triggered, trace_frozen};
      KG_REG_CYCLE: model_rdata = cycle_count;
      KG_REG_CONFIG2: model_rdata = 32'h0005_0202;
      KG_REG_TIMEOUT_LIMIT: model_rdata = 32'(timeout_limit);
      KG_REG_TRACE_CFG: model_rdata = 32'(filter_reg) | (32'(post_reg) << 8);
      KG_REG_WIN0_CTRL: model_rdata = 32'(win_ctrl_reg[0]);
      KG_REG_WIN0_BASE: model_rdata = 32'(win_base_reg[0]);
      KG_REG_WIN0_LIMIT: model_rdata = 32'(win_limit_reg[0]);
      KG_REG_WIN1_CTRL: model_rdata = 32'(win_ctrl_reg[1]);
      KG_REG_WIN1_BASE: model_rdata = 32'(win_base_reg[1]);
      KG_REG_WIN1_LIMIT: model_rdata = 32'(win_limit_reg[1]);
      KG_REG_WATCH0_CTRL: model_rdata = 32'(watch_ctrl_reg[0]);
      KG_REG_WATCH0_ADDR: model_rdata = 32'(watch_addr_reg[0]);
      KG_REG_WATCH0_AMASK: model_rdata = 32'(watch_amask_reg[0]);
      KG_REG_WATCH0_DATA: model_rdata = watch_data_reg[0];
      KG_REG_WATCH0_DMASK: model_rdata = watch_dmask_reg[0];
      KG_REG_WATCH1_CTRL: model_rdata = 32'(watch_ctrl_reg[1]);
      KG_REG_WATCH1_ADDR: model_rdata = 32'(watch_addr_reg[1]);
      KG_REG_WATCH1_AMASK: model_rdata = 32'(watch_amask_reg[1]);
      KG_REG_WATCH1_DATA: model_rdata = watch_data_reg[1];
      KG_REG_WATCH1_DMASK: model_rdata = watch_dmask_reg[1];
      KG_REG_WATCH_STATUS: model_rdata = 32'(watch_status_reg);
      KG_REG_CNT_CORE_GRANT: model_rdata = event_count[31:0];
      KG_REG_CNT_CORE_PAUSE: model_rdata = event_count[63:32];
      KG_REG_CNT_DBG_ACCESS: model_rdata = event_count[95:64];
      KG_REG_CNT_ABORT: model_rdata = event_count[127:96];
      KG_REG_CNT_BLOCKED: model_rdata = event_count[159:128];
      default: begin
        if (trace_offset && (32'(trace_entry) < TRACE_DEPTH))
          model_rdata = (reg_offset[1:0] == 2'd3) ? 32'd0 : trace_rd_data;
        else model_decode = 1'b1;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      fault_reg <= 1'b0;
      sticky_reg <= '0;
      mask_reg <= KG_FAULT_MASK_RESET;
      count_reg <= '0;
      max_wait_reg <= '0;
    end else begin
      // Writes of the cycle act first, then its reported events in record order: fev_w, fev_a,
      // fev_b.
      if ((!fault_reg || clear_fault) && (report_a || report_w || report_b)) begin
        fault_reg <= 1'b1;
        first_time_reg <= cycle_count;
        if (report_w) begin
          first_code_reg <= fev_w[KG_FEV_CODE_LSB+:3];
          first_owner_reg <= fev_w[KG_FEV_OWNER_BIT];
          first_addr_reg <= fev_w[KG_FEV_ADDR_LSB+:30];
          first_we_reg <= fev_w[KG_FEV_WE_LSB+:4];
        end else if (report_a) begin
          first_code_reg <= fev_a[KG_FEV_CODE_LSB+:3];
          first_owner_reg <= fev_a[KG_FEV_OWNER_BIT];
          first_addr_reg <= fev_a[KG_FEV_ADDR_LSB+:30];
          first_we_reg <= fev_a[KG_FEV_WE_LSB+:4];
        end else begin
          first_code_reg <= fev_b[KG_FEV_CODE_LSB+:3];
          first_owner_reg <= fev_b[KG_FEV_OWNER_BIT];
          first_addr_reg <= fev_b[KG_FEV_ADDR_LSB+:30];
          first_we_reg <= fev_b[KG_FEV_WE_LSB+:4];
        end
      end else if (clear_fault) begin
        fault_reg <= 1'b0;
      end
      sticky_reg <= (sticky_reg & ~(write_status ? reg_wdata[6:1] : 6'd0)) | code_bits[6:1];
      if (write_mask) mask_reg <= {1'd0, reg_wdata[6:1], 1'b0};
      count_reg <= (count_sum[17:16] != 2'b00) ? 16'hFFFF : count_sum[15:0];
      max_wait_reg <= (rec_valid && (rec_wait > wait_base)) ? rec_wait : wait_base;
    end
  end

  // Configuration registers: a locked window ignores writes to its three registers until reset.
  always_ff @(posedge clk) begin
    if (rst) begin
      filter_reg <= '0;
      post_reg <= '0;
      watch_status_reg <= '0;
      for (int unit = 0; unit < 2; unit++) begin
        win_ctrl_reg[unit] <= '0;
        win_base_reg[unit] <= '0;
        win_limit_reg[unit] <= '0;
        watch_ctrl_reg[unit] <= '0;
        watch_addr_reg[unit] <= '0;
        watch_amask_reg[unit] <= '0;
        watch_data_reg[unit] <= '0;
        watch_dmask_reg[unit] <= '0;
      end
    end else begin
      if (reg_wr && reg_offset == KG_REG_TRACE_CFG) begin
        filter_reg <= reg_wdata[2:0];
        post_reg   <= reg_wdata[8+:IndexW];
      end
      watch_status_reg <= ((reg_wr && reg_offset == KG_REG_WATCH_STATUS) ?
          (watch_status_reg & ~reg_wdata[1:0]) : watch_status_reg) | watch_hit;
      for (int unit = 0; unit < 2; unit++) begin
        if (reg_wr && !win_ctrl_reg[unit][1]) begin
          if (reg_offset == 8'(KG_REG_WIN0_CTRL + 3 * unit)) win_ctrl_reg[unit] <= reg_wdata[1:0];
          if (reg_offset == 8'(KG_REG_WIN0_BASE + 3 * unit))
            win_base_reg[unit] <= reg_wdata[WBW-1:0];
          if (reg_offset == 8'(KG_REG_WIN0_LIMIT + 3 * unit))
            win_limit_reg[unit] <= reg_wdata[WBW-1:0];
        end
        if (reg_wr) begin
          if (reg_offset == 8'(KG_REG_WATCH0_CTRL + 5 * unit))
            watch_ctrl_reg[unit] <= reg_wdata[4:0];
          if (reg_offset == 8'(KG_REG_WATCH0_ADDR + 5 * unit))
            watch_addr_reg[unit] <= reg_wdata[ADDR_W-1:0];
          if (reg_offset == 8'(KG_REG_WATCH0_AMASK + 5 * unit))
            watch_amask_reg[unit] <= reg_wdata[ADDR_W-1:0];
          if (reg_offset == 8'(KG_REG_WATCH0_DATA + 5 * unit)) watch_data_reg[unit] <= reg_wdata;
          if (reg_offset == 8'(KG_REG_WATCH0_DMASK + 5 * unit)) watch_dmask_reg[unit] <= reg_wdata;
        end
      end
    end
  end

  a_regs_windows_out :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (win_enable == {win_ctrl_reg[1][0], win_ctrl_reg[0][0]})
      && (win_base == {win_base_reg[1], win_base_reg[0]})
      && (win_limit == {win_limit_reg[1], win_limit_reg[0]}))
  else $error("regs: window outputs differ from the registers written");

  a_regs_watch_out :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (watch_ctrl == {watch_ctrl_reg[1], watch_ctrl_reg[0]})
      && (watch_addr == {watch_addr_reg[1], watch_addr_reg[0]})
      && (watch_amask == {watch_amask_reg[1], watch_amask_reg[0]})
      && (watch_data == {watch_data_reg[1], watch_data_reg[0]})
      && (watch_dmask == {watch_dmask_reg[1], watch_dmask_reg[0]}))
  else $error("regs: watchpoint outputs differ from the registers written");

  a_regs_trace_cfg_out :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (trace_filter == filter_reg) && (trace_post == post_reg))
  else $error("regs: trace filter %0d post %0d differ from TRACE_CFG", trace_filter, trace_post);

  // Model-free form: a locked window's registers stay as they are whatever is written.
  a_regs_window_locked :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (win_ctrl_reg[0][1] && win_ctrl_reg[1][1]) |=> $stable(
      win_enable
  ) && $stable(
      win_base
  ) && $stable(
      win_limit
  ))
  else $error("regs: a locked window changed");

  a_regs_strobes_1v1 :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (timeout_wr == (reg_wr && reg_offset == KG_REG_TIMEOUT_LIMIT))
      && (!timeout_wr || timeout_wdata == reg_wdata)
      && (event_clear == {reg_wr && reg_offset == KG_REG_CNT_BLOCKED,
      reg_wr && reg_offset == KG_REG_CNT_ABORT, reg_wr && reg_offset == KG_REG_CNT_DBG_ACCESS,
      reg_wr && reg_offset == KG_REG_CNT_CORE_PAUSE, reg_wr && reg_offset == KG_REG_CNT_CORE_GRANT}))
  else $error("regs: timeout or counter clear strobes wrong at offset %h", reg_offset);

  a_regs_fault_sticky :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (fault && !clear_fault) |=> fault)
  else $error("regs: fault dropped without a clear or reset");

  a_regs_fault_needs_event :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (!fault && !report_a && !report_w && !report_b) |=> !fault)
  else $error("regs: fault set without a reported event");

  a_regs_fault_w1c :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (clear_fault && !report_a && !report_w && !report_b) |=> !fault
      && (fault_code == KG_FAULT_NONE))
  else $error("regs: write-one-to-clear of FAULT_STATUS did not clear fault");

  a_regs_fault_code_zero :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      fault ? (fault_code != KG_FAULT_NONE) : (fault_code == KG_FAULT_NONE))
  else $error("regs: fault_code %0d with fault %b", fault_code, fault);

  a_regs_fault_model :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (fault == fault_reg) && (!fault || (fault_code == first_code_reg)))
  else
    $error(
        "regs: fault %b code %0d, expected %b %0d", fault, fault_code, fault_reg, first_code_reg
    );

  a_regs_fault_mask :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg) fault_mask == mask_reg)
  else $error("regs: fault_mask %h, expected %h", fault_mask, mask_reg);

  a_regs_decode :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      reg_valid |-> (reg_decode_err == model_decode))
  else
    $error(
        "regs: offset %h decode error %b, expected %b", reg_offset, reg_decode_err, model_decode
    );

  a_regs_read :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (reg_valid && !reg_write && !model_decode) |-> (reg_rdata == model_rdata))
  else $error("regs: offset %h reads %h, expected %h", reg_offset, reg_rdata, model_rdata);

  a_regs_trace_index :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (reg_valid && !reg_write && trace_offset && !model_decode)
      |-> ((trace_rd_index == IndexW'(trace_entry)) && (trace_rd_word == reg_offset[1:0])))
  else
    $error(
        "regs: trace read index %0d word %0d for offset %h",
        trace_rd_index,
        trace_rd_word,
        reg_offset
    );

  a_regs_trace_strobes :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (trace_rearm == (write_trace_ctrl && reg_wdata[5'(KG_TRACE_CTRL_REARM_BIT)]))
      && (trace_freeze == (write_trace_ctrl && reg_wdata[5'(KG_TRACE_CTRL_FREEZE_BIT)])))
  else $error("regs: trace re-arm %b freeze %b strobes wrong", trace_rearm, trace_freeze);

  a_regs_reset :
  assert property (@(posedge clk) rst |=> !fault && (fault_code == KG_FAULT_NONE)
      && (fault_mask == KG_FAULT_MASK_RESET))
  else $error("regs: fault or mask not at reset value after reset");

  c_regs_clear_and_event :
  cover property (@(posedge clk) disable iff (rst)
      fault && clear_fault && (report_a || report_w || report_b));
  c_regs_two_events :
  cover property (@(posedge clk) disable iff (rst) report_a && report_b);
  c_regs_watch_and_check :
  cover property (@(posedge clk) disable iff (rst) report_w && report_a);
  c_regs_window_locked_write :
  cover property (@(posedge clk) disable iff (rst)
      reg_wr && win_ctrl_reg[0][1] && (reg_offset == KG_REG_WIN0_BASE));

endmodule

bind kg_regs kg_regs_sva #(
    .ADDR_W(ADDR_W),
    .RAM_BYTES_LOG2(RAM_BYTES_LOG2),
    .TIMEOUT(TIMEOUT),
    .TRACE_DEPTH(TRACE_DEPTH),
    .PROTECT_TOP(PROTECT_TOP)
) u_kg_regs_sva (
    .clk(clk),
    .rst(rst),
    .reg_valid(reg_valid),
    .reg_write(reg_write),
    .reg_offset(reg_offset),
    .reg_wdata(reg_wdata),
    .fev_a(fev_a),
    .fev_w(fev_w),
    .fev_b(fev_b),
    .rec_valid(rec_valid),
    .rec_wait(rec_wait),
    .protect_armed(protect_armed),
    .cycle_count(cycle_count),
    .trace_frozen(trace_frozen),
    .trace_triggered(trace_triggered),
    .trace_count(trace_count),
    .trace_rd_data(trace_rd_data),
    .watch_hit(watch_hit),
    .timeout_limit(timeout_limit),
    .event_count(event_count),
    .reg_rdata(reg_rdata),
    .reg_decode_err(reg_decode_err),
    .fault(fault),
    .fault_code(fault_code),
    .fault_mask(fault_mask),
    .trace_rearm(trace_rearm),
    .trace_freeze(trace_freeze),
    .trace_rd_index(trace_rd_index),
    .trace_rd_word(trace_rd_word),
    .trace_filter(trace_filter),
    .trace_post(trace_post),
    .win_enable(win_enable),
    .win_base(win_base),
    .win_limit(win_limit),
    .watch_ctrl(watch_ctrl),
    .watch_addr(watch_addr),
    .watch_amask(watch_amask),
    .watch_data(watch_data),
    .watch_dmask(watch_dmask),
    .timeout_wr(timeout_wr),
    .timeout_wdata(timeout_wdata),
    .event_clear(event_clear)
);
