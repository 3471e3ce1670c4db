// Gate-level reset from X: the routed netlist starts with every flop unknown, its
// inputs held at known values; every control output must be known from the first
// reset edge on, idle and then with a core and a bring-up request held every cycle.
`timescale 1ns / 1ps
module tb_reset_from_x;
  // Unit-delay cells need a settling time far above the deepest cone, so the
  // simulated period is longer than the real one.
  localparam integer CLOCK_HALF_NS = 100;
  localparam integer INPUT_SETUP_NS = 50;
  localparam integer RESET_EDGES = 1;
  localparam integer IDLE_CYCLES = 16;
  localparam integer TRAFFIC_CYCLES = 16;
  localparam integer CONTROL_W = 16;
  // Word addresses: RAM word 4 and the register window's identity word.
  localparam [29:0] RAM_WORD_ADDR = 30'h0000_0004;
  localparam [29:0] REG_ID_ADDR = 30'h3800_0000;

  reg                     clk;
  reg                     rst;
  reg                     boot_done;
  reg                     s_core_req;
  reg     [         29:0] s_core_addr_next;
  reg     [          3:0] s_core_we_next;
  reg     [         31:0] s_core_wdata;
  reg                     s_dbg_req;
  reg     [         29:0] s_dbg_addr;
  reg     [          3:0] s_dbg_we;
  reg     [         31:0] s_dbg_wdata;
  reg                     m_mem_grant;
  reg     [         31:0] m_mem_rdata;
  wire                    s_core_grant;
  wire                    s_core_pause;
  wire    [         31:0] s_core_rdata;
  wire                    s_dbg_grant;
  wire                    s_dbg_rvalid;
  wire    [         31:0] s_dbg_rdata;
  wire    [          1:0] s_dbg_rresp;
  wire                    m_mem_req;
  wire    [         29:0] m_mem_addr;
  wire    [          3:0] m_mem_we;
  wire    [         31:0] m_mem_wdata;
  wire                    fault;
  wire    [          2:0] fault_code;
  wire                    trace_frozen;
  wire    [CONTROL_W-1:0] control_outputs;

  integer                 cycle;
  integer                 unknown_cycles;

  kite_guard dut (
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
      .s_dbg_addr(s_dbg_addr),
      .s_dbg_we(s_dbg_we),
      .s_dbg_wdata(s_dbg_wdata),
      .s_dbg_grant(s_dbg_grant),
      .s_dbg_rvalid(s_dbg_rvalid),
      .s_dbg_rdata(s_dbg_rdata),
      .s_dbg_rresp(s_dbg_rresp),
      .m_mem_req(m_mem_req),
      .m_mem_addr(m_mem_addr),
      .m_mem_we(m_mem_we),
      .m_mem_wdata(m_mem_wdata),
      .m_mem_grant(m_mem_grant),
      .m_mem_rdata(m_mem_rdata),
      .fault(fault),
      .fault_code(fault_code),
      .trace_frozen(trace_frozen)
  );

  assign control_outputs = {
    s_core_grant,
    s_core_pause,
    s_dbg_grant,
    s_dbg_rvalid,
    s_dbg_rresp,
    m_mem_req,
    m_mem_we,
    fault,
    fault_code,
    trace_frozen
  };

  always #(CLOCK_HALF_NS) clk = ~clk;

  initial begin
    clk = 1'b0;
    rst = 1'b1;
    boot_done = 1'b0;
    s_core_req = 1'b0;
    s_core_addr_next = 30'd0;
    s_core_we_next = 4'd0;
    s_core_wdata = 32'd0;
    s_dbg_req = 1'b0;
    s_dbg_addr = 30'd0;
    s_dbg_we = 4'd0;
    s_dbg_wdata = 32'd0;
    m_mem_grant = 1'b0;
    m_mem_rdata = 32'd0;
    unknown_cycles = 0;
    // Before any edge the registered outputs must be unknown, or the run would
    // not start from X and could prove nothing.
    #(CLOCK_HALF_NS - 1);
    if (^control_outputs !== 1'bx) begin
      $display("FAIL control outputs %b known before the first edge: not started from X",
               control_outputs);
      $finish;
    end
    $display("before reset: control outputs %b", control_outputs);
    for (cycle = 0; cycle < IDLE_CYCLES + TRAFFIC_CYCLES; cycle = cycle + 1) begin
      @(posedge clk);
      #(INPUT_SETUP_NS);
      rst = (cycle + 1 < RESET_EDGES);
      if (cycle + 1 == IDLE_CYCLES) begin
        // A core read of RAM granted every cycle, a bring-up register read held.
        s_core_req = 1'b1;
        s_core_addr_next = RAM_WORD_ADDR;
        m_mem_grant = 1'b1;
        m_mem_rdata = 32'h1234_5678;
        s_dbg_req = 1'b1;
        s_dbg_addr = REG_ID_ADDR;
      end
      #(2 * CLOCK_HALF_NS - INPUT_SETUP_NS - 1);
      if (^control_outputs === 1'bx) begin
        $display("FAIL cycle %0d after the first reset edge: control outputs %b", cycle + 1,
                 control_outputs);
        unknown_cycles = unknown_cycles + 1;
      end
    end
    if (unknown_cycles == 0) begin
      $display("PASS every control output known in the %0d cycles after the first reset edge",
               IDLE_CYCLES + TRAFFIC_CYCLES);
    end else begin
      $display("FAIL %0d cycles with an unknown control output", unknown_cycles);
    end
    $finish;
  end
endmodule
