// Core-side request checker: classifies the core request in the cycle it is
// presented, tracks the last paused request (a write's data included) for the
// hold rule, charges a hold break or a dropped request as PROTOCOL, and builds
// the write permit of the zero-latency path as a flat AND.
module kg_req_check #(
    parameter integer ADDR_W = 30,
    parameter integer RAM_BYTES_LOG2 = 13,
    parameter integer PROTECT_TOP = 0
) (
    input wire clk,
    input wire rst,
    input wire s_core_req,
    input wire [ADDR_W-1:0] s_core_addr_next,
    input wire [3:0] s_core_we_next,
    input wire [31:0] s_core_wdata,
    input wire core_grant,
    input wire protect_armed,
    input wire [1:0] win_enable,
    input wire [2*(RAM_BYTES_LOG2-1)-1:0] win_base,
    input wire [2*(RAM_BYTES_LOG2-1)-1:0] win_limit,
    output wire creq_valid,
    output wire [ADDR_W-1:0] creq_addr,
    output wire [3:0] creq_we,
    output wire [3:0] creq_we_orig,
    output wire [31:0] creq_wdata,
    output reg [2:0] creq_code,
    output wire creq_first,
    output wire creq_hold_break,
    output wire creq_permit
);
  `include "kg_defs.vh"

  // Control flags, reset.
  reg paused_reg;
  reg drop_pending_reg;
  wire paused_next;
  wire drop_pending_next;

  // The request held in the last paused cycle. Not reset: read only while
  // paused_reg is set, and every edge that sets paused_reg also loads these.
  reg [ADDR_W-1:0] held_addr_reg;
  reg [3:0] held_we_reg;
  reg [31:0] held_wdata_reg;
  reg [2:0] held_code_reg;
  // The held code's permit, registered beside it, so that a continuation's
  // enables never wait for a compare of the held code.
  reg held_permit_reg;

  wire [2:0] class_code;
  wire class_ok;
  // The core path takes only the code and the permit term; the window flags and
  // the classifier's own sanitized enables serve the bring-up port's classifier.
  /* verilator lint_off UNUSEDSIGNAL */
  wire class_in_ram;
  wire class_in_regs;
  wire [3:0] class_we_safe;
  /* verilator lint_on UNUSEDSIGNAL */

  wire core_paused;
  wire held_is_write;
  wire same_request;
  wire continuation;
  wire hold_break;
  wire permit_fresh;
  wire permit_held;
  wire permit;

  kg_req_classify #(
      .ADDR_W(ADDR_W),
      .RAM_BYTES_LOG2(RAM_BYTES_LOG2),
      .PROTECT_TOP(PROTECT_TOP)
  ) u_classify (
      .addr(s_core_addr_next),
      .we(s_core_we_next),
      .protect_armed(protect_armed),
      .win_enable(win_enable),
      .win_base(win_base),
      .win_limit(win_limit),
      .in_ram(class_in_ram),
      .in_regs(class_in_regs),
      .code(class_code),
      .we_safe(class_we_safe),
      .check_ok(class_ok)
  );

  // A paused write holds its data too; a paused read's data carries nothing.
  // Both compares take the port against registers and sit side by side, so
  // the data compare adds no depth in series on the core path.
  assign held_is_write = (held_we_reg != 4'b0000);
  assign same_request = (s_core_addr_next == held_addr_reg) & (s_core_we_next == held_we_reg) &
      (~held_is_write | (s_core_wdata == held_wdata_reg));
  assign continuation = paused_reg & s_core_req & same_request;
  assign hold_break = paused_reg & ~continuation;

  // A continuation keeps its held code, so nothing (protection arming and
  // window changes included) can change the check result of a request the
  // memory has seen. The code feeds only the record; the permit below decides.
  always @* begin
    if (!s_core_req) begin
      creq_code = KG_FAULT_NONE;
    end else if (continuation) begin
      creq_code = held_code_reg;
    end else if (hold_break | drop_pending_reg) begin
      creq_code = KG_FAULT_PROTOCOL;
    end else begin
      creq_code = class_code;
    end
  end

  // The write permit is creq_code == NONE with a request, written as two
  // AND terms chosen by the registered paused flag: a fresh request needs its
  // classifier terms and no pending drop; a paused one needs to be the same
  // request with a held permit. Each term is computed in parallel from the
  // port and registers only.
  assign permit_fresh = ~paused_reg & ~drop_pending_reg & class_ok;
  assign permit_held = paused_reg & held_permit_reg & same_request;
  assign permit = s_core_req & (permit_fresh | permit_held);

  assign creq_valid = s_core_req;
  assign creq_addr = s_core_addr_next;
  assign creq_we_orig = s_core_we_next;
  assign creq_wdata = s_core_wdata;
  // Without a request there is nothing to write: the sanitized enables are then
  // zero, so they never carry an illegal pattern, whatever the core drives.
  assign creq_we = s_core_we_next & {4{permit}};
  assign creq_permit = permit;
  assign creq_first = s_core_req & ~continuation;
  assign creq_hold_break = hold_break;

  // core_grant reaches only the registered state, never an output, so the
  // checker adds no path from the memory grant back to the request.
  assign core_paused = s_core_req & ~core_grant;
  assign paused_next = core_paused;
  // A request dropped while paused is charged to the next cycle with a request.
  assign drop_pending_next = ~s_core_req & (drop_pending_reg | paused_reg);

  always @(posedge clk) begin
    if (rst) begin
      paused_reg <= 1'b0;
      drop_pending_reg <= 1'b0;
    end else begin
      paused_reg <= paused_next;
      drop_pending_reg <= drop_pending_next;
    end
  end

  always @(posedge clk) begin
    if (core_paused) begin
      held_addr_reg   <= s_core_addr_next;
      held_we_reg     <= s_core_we_next;
      held_wdata_reg  <= s_core_wdata;
      held_code_reg   <= creq_code;
      held_permit_reg <= permit;
    end
  end
endmodule
