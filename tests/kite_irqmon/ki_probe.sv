// Test probe bound into kite_irqmon: hands each cycle's line events (the line monitors'
// ev_* outputs of the specification's Units table) and alarm events to the harness through
// DPI, so the system runs compare the design's own latency, service time and alarm of every
// interrupt with the harness's event log.
module ki_probe #(
    parameter integer IRQ_W = 4,
    parameter integer CNT_W = 16
) (
    input wire clk,
    input wire rst,
    input wire [IRQ_W-1:0] ev_answered,
    input wire [IRQ_W-1:0] ev_withdrawn,
    input wire [IRQ_W-1:0] ev_unanswered,
    input wire [IRQ_W-1:0] ev_served,
    input wire [IRQ_W*CNT_W-1:0] ev_latency,
    input wire [IRQ_W*CNT_W-1:0] ev_service,
    input wire alarm_latency,
    input wire alarm_unanswered
);
  // Kinds in the order of the harness's EventKind.
  localparam int KindAnswered = 0;
  localparam int KindWithdrawn = 1;
  localparam int KindUnanswered = 2;
  localparam int KindServed = 3;

  import "DPI-C" function void ki_probe_event(
    input int line,
    input int kind,
    input int value
  );

  import "DPI-C" function void ki_probe_alarm(
    input int latency_alarm,
    input int unanswered_alarm
  );

  always @(posedge clk) begin
    if (!rst) begin
      ki_probe_alarm(int'(alarm_latency), int'(alarm_unanswered));
      for (int line = 0; line < IRQ_W; line++) begin
        if (ev_answered[line])
          ki_probe_event(line, KindAnswered, int'(ev_latency[line*CNT_W+:CNT_W]));
        if (ev_withdrawn[line])
          ki_probe_event(line, KindWithdrawn, int'(ev_latency[line*CNT_W+:CNT_W]));
        if (ev_unanswered[line])
          ki_probe_event(line, KindUnanswered, int'(ev_latency[line*CNT_W+:CNT_W]));
        if (ev_served[line]) ki_probe_event(line, KindServed, int'(ev_service[line*CNT_W+:CNT_W]));
      end
    end
  end
endmodule

bind kite_irqmon ki_probe #(
    .IRQ_W(IRQ_W),
    .CNT_W(CNT_W)
) u_ki_probe (
    .clk(clk),
    .rst(rst),
    .ev_answered(ev_answered),
    .ev_withdrawn(ev_withdrawn),
    .ev_unanswered(ev_unanswered),
    .ev_served(ev_served),
    .ev_latency(ev_latency),
    .ev_service(ev_service),
    .alarm_latency(alarm_latency),
    .alarm_unanswered(alarm_unanswered)
);
