// Formal harness for kg_regs: fault and fault_code stay until a write-one-to-clear of
// FAULT_STATUS bit 0 or reset. Register accesses, fault events (the WATCH event fev_w
// included), records and the release 1.1 status inputs are free.
module kg_regs_props #(
    parameter integer ADDR_W = 30,
    parameter integer RAM_BYTES_LOG2 = 13,
    parameter integer TIMEOUT = 256,
    parameter integer TRACE_DEPTH = 32,
    parameter integer PROTECT_TOP = 64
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
    input wire [$clog2(TRACE_DEPTH+1)-1:0] trace_count,
    input wire [31:0] trace_rd_data,
    input wire trace_triggered,
    input wire [1:0] watch_hit,
    input wire [8:0] timeout_limit,
    input wire [159:0] event_count
);
  `include "kg_defs.vh"

  wire [31:0] reg_rdata;
  wire reg_decode_err;
  wire fault;
  wire [2:0] fault_code;
  wire [7:0] fault_mask;
  wire trace_rearm;
  wire trace_freeze;
  wire [$clog2(TRACE_DEPTH)-1:0] trace_rd_index;
  wire [1:0] trace_rd_word;
  wire [2:0] trace_filter;
  wire [$clog2(TRACE_DEPTH)-1:0] trace_post;
  wire [1:0] win_enable;
  wire [2*(RAM_BYTES_LOG2-1)-1:0] win_base;
  wire [2*(RAM_BYTES_LOG2-1)-1:0] win_limit;
  wire [9:0] watch_ctrl;
  wire [2*ADDR_W-1:0] watch_addr;
  wire [2*ADDR_W-1:0] watch_amask;
  wire [63:0] watch_data;
  wire [63:0] watch_dmask;
  wire timeout_wr;
  wire [31:0] timeout_wdata;
  wire [4:0] event_clear;

  kg_regs #(
      .ADDR_W(ADDR_W),
      .RAM_BYTES_LOG2(RAM_BYTES_LOG2),
      .TIMEOUT(TIMEOUT),
      .TRACE_DEPTH(TRACE_DEPTH),
      .PROTECT_TOP(PROTECT_TOP)
  ) u_dut (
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
      .trace_count(trace_count),
      .trace_rd_data(trace_rd_data),
      .trace_triggered(trace_triggered),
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

  wire fault_clear;
  reg fault_kept_reg;
  reg [2:0] fault_code_prev_reg;
  assign fault_clear = reg_valid & reg_write & (reg_offset == KG_REG_FAULT_STATUS) & reg_wdata[0];
  always @(posedge clk) begin
    fault_kept_reg <= fault & ~fault_clear & ~rst;
    fault_code_prev_reg <= fault_code;
  end

  always @* begin
    if (checks_on_reg & fault_kept_reg) begin
      regs_fault_sticky : assert (fault & (fault_code == fault_code_prev_reg));
    end
  end
endmodule
