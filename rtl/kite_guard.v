// kite-guard top level: memory-port guard and bring-up monitor between a
// MIPS-I-class core and its byte-banked RAM. Holds the parameter checks, the
// unit instances, the protection-armed flop, the free-running cycle counter and
// the event terms of the counters.

module kite_guard #(
    parameter integer ADDR_W = 30,
    parameter integer RAM_BYTES_LOG2 = 13,
    parameter integer TIMEOUT = 256,
    parameter integer TRACE_DEPTH = 32,
    parameter integer PROTECT_TOP = 0
) (
    input wire clk,
    input wire rst,
    input wire boot_done,

    // Core port.
    input  wire              s_core_req,
    input  wire [ADDR_W-1:0] s_core_addr_next,
    input  wire [       3:0] s_core_we_next,
    input  wire [      31:0] s_core_wdata,
    output wire              s_core_grant,
    output wire              s_core_pause,
    output wire [      31:0] s_core_rdata,

    // Bring-up port.
    input  wire              s_dbg_req,
    input  wire [ADDR_W-1:0] s_dbg_addr,
    input  wire [       3:0] s_dbg_we,
    input  wire [      31:0] s_dbg_wdata,
    output wire              s_dbg_grant,
    output wire              s_dbg_rvalid,
    output wire [      31:0] s_dbg_rdata,
    output wire [       1:0] s_dbg_rresp,

    // Memory port.
    output wire              m_mem_req,
    output wire [ADDR_W-1:0] m_mem_addr,
    output wire [       3:0] m_mem_we,
    output wire [      31:0] m_mem_wdata,
    input  wire              m_mem_grant,
    input  wire [      31:0] m_mem_rdata,

    // Status.
    output wire       fault,
    output wire [2:0] fault_code,
    output wire       trace_frozen
);

  `include "kg_defs.vh"

  localparam integer TIW = $clog2(TRACE_DEPTH);
  localparam integer TCW = $clog2(TRACE_DEPTH + 1);
  localparam integer WBW = RAM_BYTES_LOG2 - 1;

  // Legal parameter ranges of the specification. The TIMEOUT limit keeps the
  // watchdog count inside the wait field of the transaction record.
  localparam integer ADDR_W_MIN = 12;
  localparam integer ADDR_W_MAX = 30;
  localparam integer RAM_BYTES_LOG2_MIN = 4;
  localparam integer TIMEOUT_MIN = 2;
  localparam integer TIMEOUT_MAX = 511;
  localparam integer TRACE_DEPTH_MIN = 2;
  localparam integer TRACE_DEPTH_MAX = 32;
  localparam integer RAM_WORDS_W = RAM_BYTES_LOG2 - 2;
  localparam integer RAM_WORDS = 1 << RAM_WORDS_W;

  // Field widths follow from the field positions of the shared header.
  localparam integer REC_WE_W = KG_REC_CODE_LSB - KG_REC_WE_LSB;
  localparam integer REC_CODE_W = KG_REC_WAIT_LSB - KG_REC_CODE_LSB;
  localparam integer FEV_WE_W = KG_FEV_ADDR_LSB - KG_FEV_WE_LSB;
  localparam integer FEV_ADDR_W = KG_FEV_OWNER_BIT - KG_FEV_ADDR_LSB;
  localparam integer FEV_CODE_W = KG_FEV_VALID_BIT - KG_FEV_CODE_LSB;

  // Verilog-2005 has no elaboration-time error task: a broken rule instantiates
  // a module that does not exist, so every tool stops and names the rule.
  generate
    if (ADDR_W < ADDR_W_MIN || ADDR_W > ADDR_W_MAX) begin : g_bad_addr_w
      kite_guard_ADDR_W_out_of_range u_bad_param ();
    end
    if (RAM_BYTES_LOG2 < RAM_BYTES_LOG2_MIN || RAM_BYTES_LOG2 > ADDR_W - 2) begin : g_bad_ram
      kite_guard_RAM_BYTES_LOG2_out_of_range u_bad_param ();
    end
    if (TIMEOUT < TIMEOUT_MIN || TIMEOUT > TIMEOUT_MAX) begin : g_bad_timeout
      kite_guard_TIMEOUT_out_of_range u_bad_param ();
    end
    if (TRACE_DEPTH < TRACE_DEPTH_MIN || TRACE_DEPTH > TRACE_DEPTH_MAX ||
        (TRACE_DEPTH & (TRACE_DEPTH - 1)) != 0) begin : g_bad_trace_depth
      kite_guard_TRACE_DEPTH_out_of_range u_bad_param ();
    end
    if (PROTECT_TOP < 0 || PROTECT_TOP > RAM_WORDS) begin : g_bad_protect_top
      kite_guard_PROTECT_TOP_out_of_range u_bad_param ();
    end
  endgenerate

  // Protection and cycle counter.
  wire                boot_done_sync;
  reg                 protect_armed_reg;
  wire                protect_armed_next;
  reg  [        31:0] cycle_count_reg;
  wire [        31:0] cycle_count_next;

  // Checked core request.
  wire                creq_valid;
  wire [  ADDR_W-1:0] creq_addr;
  wire [         3:0] creq_we;
  wire [         3:0] creq_we_orig;
  wire [        31:0] creq_wdata;
  wire [         2:0] creq_code;
  // The permit is inside creq_we; its own wire serves the bound checkers.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                creq_permit;
  /* verilator lint_on UNUSEDSIGNAL */
  // The first-cycle and hold-break flags are observed only by the bound
  // checkers; no logic downstream of the request checker uses them.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                creq_first;
  wire                creq_hold_break;
  /* verilator lint_on UNUSEDSIGNAL */

  // Bring-up memory request.
  wire                dreq_valid;
  wire [  ADDR_W-1:0] dreq_addr;
  wire [         3:0] dreq_we;
  wire [        31:0] dreq_wdata;

  // Watchdog.
  wire                abort_now;
  wire [         8:0] wait_count;
  wire [         8:0] timeout_limit;
  wire                timeout_wr;
  wire [        31:0] timeout_wdata;

  // Arbiter completions, data phase and record.
  wire                dbg_done;
  wire                dbg_rdata_valid;
  wire [        31:0] dbg_rdata;
  wire                dbg_rdata_timeout;
  wire                rec_valid;
  wire [KG_REC_W-1:0] rec_data;

  // Register window access.
  wire                reg_valid;
  wire                reg_write;
  wire [         7:0] reg_offset;
  wire [        31:0] reg_wdata;
  wire [        31:0] reg_rdata;
  wire                reg_decode_err;

  // Fault events and trace.
  wire                fev_a_valid;
  wire [KG_FEV_W-1:0] fev_a;
  wire [KG_FEV_W-1:0] fev_b;
  wire [         2:0] rec_code;
  wire [         7:0] fault_mask;
  wire                trace_rearm;
  wire                trace_freeze;
  wire [     TIW-1:0] trace_rd_index;
  wire [         1:0] trace_rd_word;
  wire [     TCW-1:0] trace_count;
  wire [        31:0] trace_rd_data;
  wire                trace_triggered;
  wire [         2:0] trace_filter;
  wire [     TIW-1:0] trace_post;

  // Write-protect windows and watchpoints, registered in the register block.
  wire [         1:0] win_enable;
  wire [   2*WBW-1:0] win_base;
  wire [   2*WBW-1:0] win_limit;
  wire [         9:0] watch_ctrl;
  wire [2*ADDR_W-1:0] watch_addr;
  wire [2*ADDR_W-1:0] watch_amask;
  wire [        63:0] watch_data;
  wire [        63:0] watch_dmask;
  wire [         1:0] watch_hit;
  wire [KG_FEV_W-1:0] fev_w;

  // Event counters.
  wire [         4:0] event_inc;
  wire [         4:0] event_clear;
  wire [       159:0] event_count;
  wire                rec_owner_dbg;
  wire                rec_timed_out;
  wire                rec_is_write;
  wire                rec_blocked_code;

  // Protection stays armed from the first synchronized boot_done until reset.
  assign protect_armed_next = protect_armed_reg | boot_done_sync;
  assign cycle_count_next   = cycle_count_reg + 32'd1;

  always @(posedge clk) begin
    if (rst) begin
      protect_armed_reg <= 1'b0;
      cycle_count_reg   <= 32'd0;
    end else begin
      protect_armed_reg <= protect_armed_next;
      cycle_count_reg   <= cycle_count_next;
    end
  end

  assign s_core_pause = s_core_req & ~s_core_grant;

  // A record with a check or timeout code is also the memory-port fault event.
  // The event bus is zero while not valid, like the bring-up response bus, so a
  // consumer never sees stale fields.
  assign rec_code = rec_data[KG_REC_CODE_LSB+:REC_CODE_W];
  assign fev_a_valid = rec_valid & (rec_code != KG_FAULT_NONE);
  assign fev_a[KG_FEV_WE_LSB+:FEV_WE_W] = fev_a_valid ? rec_data[KG_REC_WE_LSB+:REC_WE_W] :
      {FEV_WE_W{1'b0}};
  assign fev_a[KG_FEV_ADDR_LSB+:FEV_ADDR_W] = fev_a_valid ?
      rec_data[KG_REC_ADDR_LSB+:KG_REC_ADDR_W] : {FEV_ADDR_W{1'b0}};
  assign fev_a[KG_FEV_OWNER_BIT] = fev_a_valid & rec_data[KG_REC_OWNER_BIT];
  assign fev_a[KG_FEV_CODE_LSB+:FEV_CODE_W] = fev_a_valid ? rec_code : KG_FAULT_NONE;
  assign fev_a[KG_FEV_VALID_BIT] = fev_a_valid;

  // Counter events, each from one cycle's record or the pause output; the
  // counter block adds nothing in reset, which clears it.
  assign rec_owner_dbg = rec_data[KG_REC_OWNER_BIT];
  assign rec_timed_out = rec_data[KG_REC_TIMED_OUT_BIT];
  assign rec_is_write = (rec_data[KG_REC_WE_LSB+:REC_WE_W] != {REC_WE_W{1'b0}});
  // A check code forces the enables to zero; TIMEOUT and NONE do not.
  assign rec_blocked_code = (rec_code != KG_FAULT_NONE) & (rec_code != KG_FAULT_TIMEOUT);
  assign event_inc[KG_CNT_CORE_GRANT] = rec_valid & ~rec_owner_dbg & ~rec_timed_out;
  assign event_inc[KG_CNT_CORE_PAUSE] = s_core_pause & ~rst;
  assign event_inc[KG_CNT_DBG_ACCESS] = rec_valid & rec_owner_dbg;
  assign event_inc[KG_CNT_ABORT] = rec_valid & rec_timed_out;
  assign event_inc[KG_CNT_BLOCKED] = rec_valid & rec_is_write & rec_blocked_code;

  kg_sync2 u_sync_boot (
      .clk(clk),
      .rst(rst),
      .async_in(boot_done),
      .sync_out(boot_done_sync)
  );

  kg_req_check #(
      .ADDR_W(ADDR_W),
      .RAM_BYTES_LOG2(RAM_BYTES_LOG2),
      .PROTECT_TOP(PROTECT_TOP)
  ) u_req_check (
      .clk(clk),
      .rst(rst),
      .s_core_req(s_core_req),
      .s_core_addr_next(s_core_addr_next),
      .s_core_we_next(s_core_we_next),
      .s_core_wdata(s_core_wdata),
      .core_grant(s_core_grant),
      .protect_armed(protect_armed_reg),
      .win_enable(win_enable),
      .win_base(win_base),
      .win_limit(win_limit),
      .creq_valid(creq_valid),
      .creq_addr(creq_addr),
      .creq_we(creq_we),
      .creq_we_orig(creq_we_orig),
      .creq_wdata(creq_wdata),
      .creq_code(creq_code),
      .creq_first(creq_first),
      .creq_hold_break(creq_hold_break),
      .creq_permit(creq_permit)
  );

  kg_watchdog #(
      .TIMEOUT(TIMEOUT)
  ) u_watchdog (
      .clk(clk),
      .rst(rst),
      .port_req(m_mem_req),
      .port_grant(m_mem_grant),
      .limit_wr(timeout_wr),
      .limit_wdata(timeout_wdata),
      .abort_now(abort_now),
      .wait_count(wait_count),
      .limit(timeout_limit)
  );

  kg_arbiter #(
      .ADDR_W(ADDR_W)
  ) u_arbiter (
      .clk(clk),
      .rst(rst),
      .creq_valid(creq_valid),
      .creq_addr(creq_addr),
      .creq_we(creq_we),
      .creq_we_orig(creq_we_orig),
      .creq_wdata(creq_wdata),
      .creq_code(creq_code),
      .dreq_valid(dreq_valid),
      .dreq_addr(dreq_addr),
      .dreq_we(dreq_we),
      .dreq_wdata(dreq_wdata),
      .abort_now(abort_now),
      .wait_count(wait_count),
      .timestamp(cycle_count_reg[KG_REC_TS_W-1:0]),
      .m_mem_req(m_mem_req),
      .m_mem_addr(m_mem_addr),
      .m_mem_we(m_mem_we),
      .m_mem_wdata(m_mem_wdata),
      .m_mem_grant(m_mem_grant),
      .m_mem_rdata(m_mem_rdata),
      .core_grant(s_core_grant),
      .core_rdata(s_core_rdata),
      .dbg_done(dbg_done),
      .dbg_rdata_valid(dbg_rdata_valid),
      .dbg_rdata(dbg_rdata),
      .dbg_rdata_timeout(dbg_rdata_timeout),
      .rec_valid(rec_valid),
      .rec_data(rec_data)
  );

  kg_dbg_port #(
      .ADDR_W(ADDR_W),
      .RAM_BYTES_LOG2(RAM_BYTES_LOG2),
      .PROTECT_TOP(PROTECT_TOP)
  ) u_dbg_port (
      .clk(clk),
      .rst(rst),
      .s_dbg_req(s_dbg_req),
      .s_dbg_addr(s_dbg_addr),
      .s_dbg_we(s_dbg_we),
      .s_dbg_wdata(s_dbg_wdata),
      .protect_armed(protect_armed_reg),
      .win_enable(win_enable),
      .win_base(win_base),
      .win_limit(win_limit),
      .dbg_done(dbg_done),
      .dbg_rdata_valid(dbg_rdata_valid),
      .dbg_rdata(dbg_rdata),
      .dbg_rdata_timeout(dbg_rdata_timeout),
      .reg_rdata(reg_rdata),
      .reg_decode_err(reg_decode_err),
      .s_dbg_grant(s_dbg_grant),
      .s_dbg_rvalid(s_dbg_rvalid),
      .s_dbg_rdata(s_dbg_rdata),
      .s_dbg_rresp(s_dbg_rresp),
      .dreq_valid(dreq_valid),
      .dreq_addr(dreq_addr),
      .dreq_we(dreq_we),
      .dreq_wdata(dreq_wdata),
      .reg_valid(reg_valid),
      .reg_write(reg_write),
      .reg_offset(reg_offset),
      .reg_wdata(reg_wdata),
      .fev_b(fev_b)
  );

  kg_regs #(
      .ADDR_W(ADDR_W),
      .RAM_BYTES_LOG2(RAM_BYTES_LOG2),
      .TIMEOUT(TIMEOUT),
      .TRACE_DEPTH(TRACE_DEPTH),
      .PROTECT_TOP(PROTECT_TOP)
  ) u_regs (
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
      .rec_wait(rec_data[KG_REC_WAIT_LSB+:KG_REC_WAIT_W]),
      .protect_armed(protect_armed_reg),
      .cycle_count(cycle_count_reg),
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

  kg_trace #(
      .TRACE_DEPTH(TRACE_DEPTH)
  ) u_trace (
      .clk(clk),
      .rst(rst),
      .rec_valid(rec_valid),
      .rec_data(rec_data),
      .fev_w(fev_w),
      .fev_b(fev_b),
      .fault_mask(fault_mask),
      .rearm(trace_rearm),
      .freeze(trace_freeze),
      .filter(trace_filter),
      .post_count(trace_post),
      .rd_index(trace_rd_index),
      .rd_word(trace_rd_word),
      .frozen(trace_frozen),
      .triggered(trace_triggered),
      .count(trace_count),
      .rd_data(trace_rd_data)
  );

  kg_watch #(
      .ADDR_W(ADDR_W)
  ) u_watch (
      .clk(clk),
      .rst(rst),
      .rec_valid(rec_valid),
      .rec_data(rec_data),
      .watch_ctrl(watch_ctrl),
      .watch_addr(watch_addr),
      .watch_amask(watch_amask),
      .watch_data(watch_data),
      .watch_dmask(watch_dmask),
      .watch_hit(watch_hit),
      .fev_w(fev_w)
  );

  kg_counters u_counters (
      .clk(clk),
      .rst(rst),
      .event_inc(event_inc),
      .event_clear(event_clear),
      .event_count(event_count)
  );

endmodule
