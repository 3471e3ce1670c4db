// kite-subsys monitor stage: one register stage on everything kite_irqmon observes, so
// the core port's late grant never reaches the monitor's statistics in its own cycle.
// Every observed signal is delayed alike, so the measured cycle differences are kept.

module kss_mon_pipe #(
    parameter integer ADDR_W = 30,
    parameter integer IRQ_W  = 8
) (
    input wire clk,
    input wire rst,

    // Core side of the guard and the interrupt lines, as they are this cycle.
    input wire              s_req,
    input wire [ADDR_W-1:0] s_addr,
    input wire [       3:0] s_we,
    input wire              s_grant,
    input wire [ IRQ_W-1:0] s_irq,

    // The same, one cycle later.
    output wire              m_req,
    output wire [ADDR_W-1:0] m_addr,
    output wire [       3:0] m_we,
    output wire              m_grant,
    output wire [ IRQ_W-1:0] m_irq
);

  reg              req_reg;
  reg              grant_reg;
  reg [ IRQ_W-1:0] irq_reg;
  reg [ADDR_W-1:0] addr_reg;
  reg [       3:0] we_reg;

  always @(posedge clk) begin
    if (rst) begin
      req_reg   <= 1'b0;
      grant_reg <= 1'b0;
      irq_reg   <= {IRQ_W{1'b0}};
    end else begin
      req_reg   <= s_req;
      grant_reg <= s_grant;
      irq_reg   <= s_irq;
    end
  end

  // Address and enables are data: the monitor reads them only with a request.
  always @(posedge clk) begin
    addr_reg <= s_addr;
    we_reg   <= s_we;
  end

  assign m_req = req_reg;
  assign m_addr = addr_reg;
  assign m_we = we_reg;
  assign m_grant = grant_reg;
  assign m_irq = irq_reg;

endmodule
