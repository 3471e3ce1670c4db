// Bound checker for kg_regs, from the specification's Fault logger and Register window sections.
// A shadow of the fault logger and writable registers predicts fault, the mask and every read.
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
    input wire [38:0] fev_b,
    input wire rec_valid,
    input wire [8:0] rec_wait,
    input wire protect_armed,
    input wire [31:0] cycle_count,
    input wire trace_frozen,
    input wire [$clog2(TRACE_DEPTH+1)-1:0] trace_count,
    input wire [31:0] trace_rd_data,
    input wire [31:0] reg_rdata,
    input wire reg_decode_err,
    input wire fault,
    input wire [2:0] fault_code,
    input wire [7:0] fault_mask,
    input wire trace_rearm,
    input wire trace_freeze,
    input wire [$clog2(TRACE_DEPTH)-1:0] trace_rd_index,
    input wire [1:0] trace_rd_word
);
  `include "kg_defs.vh"

  localparam integer IndexW = $clog2(TRACE_DEPTH);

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
  logic [5:1] sticky_reg;
  logic [7:0] mask_reg;
  logic [15:0] count_reg;
  logic [8:0] max_wait_reg;

  logic write_status;
  logic write_count;
  logic write_max_wait;
  logic write_mask;
  logic write_trace_ctrl;
  logic clear_fault;
  logic report_a;
  logic report_b;
  // Indexed by the 3-bit code; codes 0, 6 and 7 are never reported, so those bits stay unread.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [7:0] code_bits;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [16:0] count_sum;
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
    // Reporting uses the mask as registered, the same value the trace sees in that cycle.
    report_a = fev_a[KG_FEV_VALID_BIT] && mask_reg[fev_a[KG_FEV_CODE_LSB+:3]];
    report_b = fev_b[KG_FEV_VALID_BIT] && mask_reg[fev_b[KG_FEV_CODE_LSB+:3]];
    code_bits = '0;
    if (report_a) code_bits[fev_a[KG_FEV_CODE_LSB+:3]] = 1'b1;
    if (report_b) code_bits[fev_b[KG_FEV_CODE_LSB+:3]] = 1'b1;
    count_base = write_count ? 16'd0 : count_reg;
    count_sum = 17'(count_base) + 17'(report_a) + 17'(report_b);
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
      KG_REG_FAULT_STATUS: model_rdata = {26'd0, sticky_reg, fault_reg};
      KG_REG_FAULT_INFO:
      model_rdata = fault_reg ? {24'd0, first_we_reg, first_owner_reg, first_code_reg} : 32'd0;
      KG_REG_FAULT_ADDR: model_rdata = fault_reg ? {2'd0, first_addr_reg} : 32'd0;
      KG_REG_FAULT_TIME: model_rdata = fault_reg ? first_time_reg : 32'd0;
      KG_REG_FAULT_COUNT: model_rdata = {16'd0, count_reg};
      KG_REG_MAX_WAIT: model_rdata = {23'd0, max_wait_reg};
      KG_REG_FAULT_MASK: model_rdata = {24'd0, mask_reg};
      KG_REG_TRACE_CTRL: model_rdata = {16'd0, 8'(trace_count), 7'd0, trace_frozen};
      KG_REG_CYCLE: model_rdata = cycle_count;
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
      // Writes of the cycle act first, then its reported events, fev_a before fev_b.
      if ((!fault_reg || clear_fault) && (report_a || report_b)) begin
        fault_reg <= 1'b1;
        first_time_reg <= cycle_count;
        if (report_a) begin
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
      sticky_reg <= (sticky_reg & ~(write_status ? reg_wdata[5:1] : 5'd0)) | code_bits[5:1];
      if (write_mask) mask_reg <= {2'd0, reg_wdata[5:1], 1'b0};
      count_reg <= count_sum[16] ? 16'hFFFF : count_sum[15:0];
      max_wait_reg <= (rec_valid && (rec_wait > wait_base)) ? rec_wait : wait_base;
    end
  end

  a_regs_fault_sticky :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (fault && !clear_fault) |=> fault)
  else $error("regs: fault dropped without a clear or reset");

  a_regs_fault_needs_event :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (!fault && !report_a && !report_b) |=> !fault)
  else $error("regs: fault set without a reported event");

  a_regs_fault_w1c :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (clear_fault && !report_a && !report_b) |=> !fault && (fault_code == KG_FAULT_NONE))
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
  cover property (@(posedge clk) disable iff (rst) fault && clear_fault && (report_a || report_b));
  c_regs_two_events :
  cover property (@(posedge clk) disable iff (rst) report_a && report_b);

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
    .fev_b(fev_b),
    .rec_valid(rec_valid),
    .rec_wait(rec_wait),
    .protect_armed(protect_armed),
    .cycle_count(cycle_count),
    .trace_frozen(trace_frozen),
    .trace_count(trace_count),
    .trace_rd_data(trace_rd_data),
    .reg_rdata(reg_rdata),
    .reg_decode_err(reg_decode_err),
    .fault(fault),
    .fault_code(fault_code),
    .fault_mask(fault_mask),
    .trace_rearm(trace_rearm),
    .trace_freeze(trace_freeze),
    .trace_rd_index(trace_rd_index),
    .trace_rd_word(trace_rd_word)
);
