// Bound checker for kg_req_check, from the specification's Hold rule and once-per-request section.
// A shadow of the paused request (a write's data included) and the drop-pending flag predicts
// every checked-request field.
module kg_req_check_sva #(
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
    input wire creq_valid,
    input wire [ADDR_W-1:0] creq_addr,
    input wire [3:0] creq_we,
    input wire [3:0] creq_we_orig,
    input wire [31:0] creq_wdata,
    input wire [2:0] creq_code,
    input wire creq_first,
    input wire creq_hold_break,
    input wire creq_permit
);
  `include "kg_defs.vh"
  `include "sva/kg_sva_rules.svh"

  // Simulation-only checker state: the shadow model is valid from the first reset edge, so this
  // one flag needs a known power-up value; the unit's own state never relies on one.
  /* verilator lint_off PROCASSINIT */
  logic seen_reset_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk) if (rst) seen_reset_reg <= 1'b1;

  // Shadow of the registered hold state.
  logic paused_reg;
  logic drop_pending_reg;
  logic [ADDR_W-1:0] held_addr_reg;
  logic [3:0] held_we_reg;
  logic [31:0] held_wdata_reg;
  logic [2:0] held_code_reg;
  logic model_window_write;

  logic model_alias;
  logic model_protected;
  logic [2:0] model_class_code;
  logic model_same_place;
  logic model_data_break;
  logic model_read_data_change;
  logic model_continuation;
  logic model_hold_break;
  logic model_first;
  logic [2:0] model_code;

  always_comb begin
    model_alias = kg_alias(30'(s_core_addr_next), ADDR_W, RAM_BYTES_LOG2);
    model_protected = kg_protected_hit(30'(s_core_addr_next), s_core_we_next, protect_armed, ADDR_W,
                                       RAM_BYTES_LOG2, PROTECT_TOP);
    model_window_write = kg_windows_write(
      30'(s_core_addr_next),
      s_core_we_next,
      win_enable,
      64'(win_base),
      64'(win_limit),
      ADDR_W,
      RAM_BYTES_LOG2
    );
    model_class_code = kg_check_code_win(
      30'(s_core_addr_next),
      s_core_we_next,
      protect_armed,
      model_window_write,
      ADDR_W,
      RAM_BYTES_LOG2,
      PROTECT_TOP
    );
    // Address and enables held: the data alone then decides between continuation and break.
    model_same_place = paused_reg && s_core_req && (s_core_addr_next == held_addr_reg)
        && (s_core_we_next == held_we_reg);
    model_continuation = model_same_place &&
        kg_write_data_held(held_we_reg, held_wdata_reg, s_core_wdata);
    model_data_break = model_same_place && !model_continuation;
    model_read_data_change = model_same_place && (held_we_reg == 4'b0000)
        && (s_core_wdata != held_wdata_reg);
    model_hold_break = paused_reg && !model_continuation;
    model_first = s_core_req && !model_continuation;
    if (model_continuation) model_code = held_code_reg;
    else if (model_hold_break || drop_pending_reg) model_code = KG_FAULT_PROTOCOL;
    else model_code = model_class_code;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      paused_reg <= 1'b0;
      drop_pending_reg <= 1'b0;
    end else begin
      paused_reg <= s_core_req && !core_grant;
      if (model_hold_break && !s_core_req) drop_pending_reg <= 1'b1;
      else if (s_core_req) drop_pending_reg <= 1'b0;
    end
    if (s_core_req && !core_grant) begin
      held_addr_reg <= s_core_addr_next;
      held_we_reg <= s_core_we_next;
      held_wdata_reg <= s_core_wdata;
      held_code_reg <= model_code;
    end
  end

  // The combinational path is live in reset too, so the write-safety rules hold in every cycle.
  a_req_check_we_legal :
  assert property (@(posedge clk) disable iff (!seen_reset_reg) kg_legal_we(creq_we))
  else $error("req_check: creq_we carries illegal enable pattern %b", creq_we);

  a_req_check_no_alias_write :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      (s_core_req && model_alias) |-> (creq_we == 4'b0000))
  else
    $error(
        "req_check: write enables %b forwarded on an aliased address %h", creq_we, s_core_addr_next
    );

  // A continuation keeps the code of its first cycle, so only a first cycle is judged afresh.
  a_req_check_no_protected_write :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (model_first && model_protected) |-> (creq_we == 4'b0000))
  else
    $error(
        "req_check: write enables %b forwarded into the protected region at %h",
        creq_we,
        s_core_addr_next
    );

  // A window write of a request first checked in this cycle never goes out; a paused one keeps
  // the result of its first cycle, like a protected write across arming.
  a_req_check_no_window_write :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (model_first && model_window_write) |-> (creq_we == 4'b0000))
  else
    $error(
        "req_check: write enables %b forwarded into an enabled window at %h",
        creq_we,
        s_core_addr_next
    );

  // The flat permit is exactly "a request with code NONE".
  a_req_check_permit :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      creq_permit == (s_core_req && (creq_code == KG_FAULT_NONE)))
  else
    $error(
        "req_check: creq_permit %b with request %b code %0d", creq_permit, s_core_req, creq_code
    );

  a_req_check_we_sanitized :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      s_core_req |-> (creq_we == ((creq_code == KG_FAULT_NONE) ? s_core_we_next : 4'b0000)))
  else $error("req_check: creq_we %b does not follow code %0d", creq_we, creq_code);

  a_req_check_continuation_code :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      model_continuation |-> (creq_code == held_code_reg))
  else $error("req_check: continuation changed the held code %0d to %0d", held_code_reg, creq_code);

  a_req_check_code :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      s_core_req |-> (creq_code == model_code))
  else $error("req_check: creq_code %0d, expected %0d", creq_code, model_code);

  a_req_check_first :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg) creq_first == model_first)
  else $error("req_check: creq_first %b, expected %b", creq_first, model_first);

  // Model-free form: a paused request presented again unchanged (a write with its data) is not
  // a new request.
  a_req_check_one_first_per_request :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (s_core_req && !core_grant) ##1 (s_core_req && $stable(
      s_core_addr_next
  ) && $stable(
      s_core_we_next
  ) && (s_core_we_next == 4'b0000 || $stable(
      s_core_wdata
  ))) |-> !creq_first)
  else $error("req_check: second first cycle for one paused request");

  // A paused write whose data changed is a hold break: a new request, PROTOCOL, no write.
  a_req_check_data_break :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      model_data_break |-> (creq_hold_break && creq_first && (creq_code == KG_FAULT_PROTOCOL)
      && (creq_we == 4'b0000)))
  else
    $error(
        "req_check: paused write's data changed %h -> %h without a hold break",
        held_wdata_reg,
        s_core_wdata
    );

  // A paused read's data is not compared: its change alone is a continuation.
  a_req_check_read_data_ignored :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      model_read_data_change |-> (!creq_hold_break && !creq_first))
  else $error("req_check: a paused read's data change was taken as a hold break");

  a_req_check_hold_break :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      creq_hold_break == model_hold_break)
  else $error("req_check: creq_hold_break %b, expected %b", creq_hold_break, model_hold_break);

  a_req_check_passthrough :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      (creq_valid == s_core_req) && (creq_addr == s_core_addr_next)
      && (creq_we_orig == s_core_we_next) && (creq_wdata == s_core_wdata))
  else $error("req_check: checked request does not carry the core request unchanged");

  c_req_check_drop_charged :
  cover property (@(posedge clk) disable iff (rst) s_core_req && drop_pending_reg);
  c_req_check_data_break :
  cover property (@(posedge clk) disable iff (rst) model_data_break);
  c_req_check_read_data_change :
  cover property (@(posedge clk) disable iff (rst) model_read_data_change);
  c_req_check_protect_during_pause :
  cover property (@(posedge clk) disable iff (rst) model_continuation && model_protected);
  c_req_check_window_during_pause :
  cover property (@(posedge clk) disable iff (rst) model_continuation && model_window_write);
  c_req_check_window_blocked :
  cover property (@(posedge clk) disable iff (rst) model_first && model_window_write);

endmodule

bind kg_req_check kg_req_check_sva #(
    .ADDR_W(ADDR_W),
    .RAM_BYTES_LOG2(RAM_BYTES_LOG2),
    .PROTECT_TOP(PROTECT_TOP)
) u_kg_req_check_sva (
    .clk(clk),
    .rst(rst),
    .s_core_req(s_core_req),
    .s_core_addr_next(s_core_addr_next),
    .s_core_we_next(s_core_we_next),
    .s_core_wdata(s_core_wdata),
    .core_grant(core_grant),
    .protect_armed(protect_armed),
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
