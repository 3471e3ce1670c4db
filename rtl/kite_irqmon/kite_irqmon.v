// kite-irqmon top level: interrupt-latency monitor beside a Plasma-class core. Watches the
// interrupt lines and the core side of the memory port, drives nothing on that port.
// Holds the parameter checks, the vector-fetch decode and the unit instances.
module kite_irqmon #(
    parameter integer IRQ_W = 4,
    parameter integer ADDR_W = 30,
    parameter integer VECTOR_ADDR = 15,
    parameter integer CNT_W = 16
) (
    input wire clk,
    input wire rst,

    // Core side of the memory port, observed only.
    input wire              mon_req,
    input wire [ADDR_W-1:0] mon_addr,
    input wire [       3:0] mon_we,
    input wire              mon_grant,

    // Interrupt lines and the alarm.
    input  wire [IRQ_W-1:0] irq,
    output wire             alarm_irq,

    // APB completer.
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr
);

  `include "ki_defs.vh"

  // Verilog-2005 has no elaboration-time error task: a parameter out of range instantiates a
  // module that does not exist, so every tool stops and names the parameter.
  generate
    if (IRQ_W < KI_IRQ_W_MIN || IRQ_W > KI_IRQ_W_MAX) begin : g_bad_irq_w
      kite_irqmon_IRQ_W_out_of_range u_bad_param ();
    end
    if (ADDR_W < KI_ADDR_W_MIN || ADDR_W > KI_ADDR_W_MAX) begin : g_bad_addr_w
      kite_irqmon_ADDR_W_out_of_range u_bad_param ();
    end
    // The shift is evaluated only for a legal ADDR_W, which keeps it inside 32 bits.
    if (VECTOR_ADDR < 0 || (ADDR_W <= KI_ADDR_W_MAX && VECTOR_ADDR > (1 << ADDR_W) - 1))
    begin : g_bad_vector_addr
      kite_irqmon_VECTOR_ADDR_out_of_range u_bad_param ();
    end
    if (CNT_W < KI_CNT_W_MIN || CNT_W > KI_CNT_W_MAX) begin : g_bad_cnt_w
      kite_irqmon_CNT_W_out_of_range u_bad_param ();
    end
  endgenerate

  localparam [ADDR_W-1:0] VECTOR_WORD = VECTOR_ADDR[ADDR_W-1:0];

  // Vector fetch: a granted read of the vector word; a paused fetch counts when granted.
  wire vector_fetch;

  // Line events, line i at bit i or at bits i*CNT_W.
  wire [IRQ_W-1:0] pending;
  wire [IRQ_W-1:0] answer_ready;
  wire [IRQ_W-1:0] ev_answered;
  wire [IRQ_W-1:0] ev_withdrawn;
  wire [IRQ_W-1:0] ev_unanswered;
  wire [IRQ_W-1:0] ev_served;
  wire [IRQ_W*CNT_W-1:0] ev_latency;
  wire [IRQ_W*CNT_W-1:0] ev_service;

  // Control.
  wire [CNT_W-1:0] limit;
  wire [IRQ_W-1:0] line_enable;
  wire [IRQ_W*CNT_W-1:0] line_threshold;
  wire [CNT_W-1:0] bin_width;
  wire clear_stats;
  wire record_clear;

  // Statistics, alarm events, record and stamp.
  wire [IRQ_W*CNT_W-1:0] line_count;
  wire [IRQ_W*CNT_W-1:0] line_max;
  wire [CNT_W-1:0] last_latency;
  wire [CNT_W-1:0] min_latency;
  wire [CNT_W-1:0] max_latency;
  wire [CNT_W+KI_SUM_EXTRA_W-1:0] sum_latency;
  wire [CNT_W-1:0] answered_count;
  wire [CNT_W-1:0] service_last;
  wire [CNT_W-1:0] service_max;
  wire [CNT_W-1:0] withdrawn_count;
  wire [CNT_W-1:0] unanswered_count;
  wire [KI_HIST_BINS*CNT_W-1:0] hist;
  wire alarm_latency;
  wire alarm_unanswered;
  wire [IRQ_W-1:0] alarm_latency_lines;
  wire record_valid;
  wire [KI_LINE_INDEX_W-1:0] record_line;
  wire record_kind;
  wire [CNT_W-1:0] record_latency;
  wire [KI_STAMP_W-1:0] record_stamp;
  wire [KI_STAMP_W-1:0] stamp;

  assign vector_fetch = mon_req & mon_grant & (mon_we == 4'b0000) & (mon_addr == VECTOR_WORD);

  genvar line;
  generate
    for (line = 0; line < IRQ_W; line = line + 1) begin : g_line
      ki_line #(
          .CNT_W(CNT_W)
      ) u_line (
          .clk(clk),
          .rst(rst),
          .irq_line(irq[line]),
          .line_enable(line_enable[line]),
          .vector_fetch(vector_fetch),
          .limit(limit),
          .pending(pending[line]),
          .answer_ready(answer_ready[line]),
          .ev_answered(ev_answered[line]),
          .ev_withdrawn(ev_withdrawn[line]),
          .ev_unanswered(ev_unanswered[line]),
          .ev_served(ev_served[line]),
          .ev_latency(ev_latency[line*CNT_W+:CNT_W]),
          .ev_service(ev_service[line*CNT_W+:CNT_W])
      );
    end
  endgenerate

  ki_stats #(
      .IRQ_W(IRQ_W),
      .CNT_W(CNT_W)
  ) u_stats (
      .clk(clk),
      .rst(rst),
      .ev_answered(ev_answered),
      .answer_ready(answer_ready),
      .vector_fetch(vector_fetch),
      .ev_withdrawn(ev_withdrawn),
      .ev_unanswered(ev_unanswered),
      .ev_served(ev_served),
      .ev_latency(ev_latency),
      .ev_service(ev_service),
      .line_threshold(line_threshold),
      .bin_width(bin_width),
      .clear_stats(clear_stats),
      .record_clear(record_clear),
      .line_count(line_count),
      .line_max(line_max),
      .last_latency(last_latency),
      .min_latency(min_latency),
      .max_latency(max_latency),
      .sum_latency(sum_latency),
      .answered_count(answered_count),
      .service_last(service_last),
      .service_max(service_max),
      .withdrawn_count(withdrawn_count),
      .unanswered_count(unanswered_count),
      .hist(hist),
      .alarm_latency(alarm_latency),
      .alarm_unanswered(alarm_unanswered),
      .alarm_latency_lines(alarm_latency_lines),
      .record_valid(record_valid),
      .record_line(record_line),
      .record_kind(record_kind),
      .record_latency(record_latency),
      .record_stamp(record_stamp),
      .stamp(stamp)
  );

  ki_regs #(
      .IRQ_W(IRQ_W),
      .CNT_W(CNT_W)
  ) u_regs (
      .clk(clk),
      .rst(rst),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .line_count(line_count),
      .line_max(line_max),
      .last_latency(last_latency),
      .min_latency(min_latency),
      .max_latency(max_latency),
      .sum_latency(sum_latency),
      .answered_count(answered_count),
      .service_last(service_last),
      .service_max(service_max),
      .withdrawn_count(withdrawn_count),
      .unanswered_count(unanswered_count),
      .hist(hist),
      .record_valid(record_valid),
      .record_line(record_line),
      .record_kind(record_kind),
      .record_latency(record_latency),
      .record_stamp(record_stamp),
      .stamp(stamp),
      .pending(pending),
      .alarm_latency(alarm_latency),
      .alarm_unanswered(alarm_unanswered),
      .alarm_latency_lines(alarm_latency_lines),
      .alarm_unanswered_lines(ev_unanswered),
      .limit(limit),
      .line_enable(line_enable),
      .line_threshold(line_threshold),
      .bin_width(bin_width),
      .clear_stats(clear_stats),
      .record_clear(record_clear),
      .alarm_irq(alarm_irq)
  );

endmodule
