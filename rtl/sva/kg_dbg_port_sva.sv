// Bound checker for kg_dbg_port, from the specification's Bring-up port section.
// A shadow of the accept slot, data phase and response predicts every output of the unit.
module kg_dbg_port_sva #(
    parameter integer ADDR_W = 30,
    parameter integer RAM_BYTES_LOG2 = 13,
    parameter integer PROTECT_TOP = 0
) (
    input wire clk,
    input wire rst,
    input wire s_dbg_req,
    input wire [ADDR_W-1:0] s_dbg_addr,
    input wire [3:0] s_dbg_we,
    input wire [31:0] s_dbg_wdata,
    input wire protect_armed,
    input wire [1:0] win_enable,
    input wire [2*(RAM_BYTES_LOG2-1)-1:0] win_base,
    input wire [2*(RAM_BYTES_LOG2-1)-1:0] win_limit,
    input wire dbg_done,
    input wire dbg_rdata_valid,
    input wire [31:0] dbg_rdata,
    input wire dbg_rdata_timeout,
    input wire [31:0] reg_rdata,
    input wire reg_decode_err,
    input wire s_dbg_grant,
    input wire s_dbg_rvalid,
    input wire [31:0] s_dbg_rdata,
    input wire [1:0] s_dbg_rresp,
    input wire dreq_valid,
    input wire [ADDR_W-1:0] dreq_addr,
    input wire [3:0] dreq_we,
    input wire [31:0] dreq_wdata,
    input wire reg_valid,
    input wire reg_write,
    input wire [7:0] reg_offset,
    input wire [31:0] reg_wdata,
    input wire [38:0] fev_b
);
  `include "kg_defs.vh"
  `include "sva/kg_sva_rules.svh"

  localparam [1:0] KindLocal = 2'd0;
  localparam [1:0] KindRegister = 2'd1;
  localparam [1:0] KindMemory = 2'd2;

  // Simulation-only checker state: the shadow model is valid from the first reset edge, so this
  // one flag needs a known power-up value; the unit's own state never relies on one.
  /* verilator lint_off PROCASSINIT */
  logic seen_reset_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk) if (rst) seen_reset_reg <= 1'b1;

  logic slot_full_reg;
  logic [1:0] slot_kind_reg;
  logic [1:0] slot_resp_reg;
  logic [2:0] slot_fault_reg;
  logic [ADDR_W-1:0] slot_addr_reg;
  logic [3:0] slot_we_reg;
  logic [31:0] slot_wdata_reg;
  logic dphase_reg;
  logic dphase_write_reg;
  logic resp_valid_reg;
  logic [1:0] resp_code_reg;
  logic [31:0] resp_data_reg;
  logic [1:0] outstanding_reg;

  logic accept;
  logic [2:0] class_code;
  logic class_window_write;

  logic [1:0] decide_kind;
  logic [1:0] decide_resp;
  logic model_grant;
  logic [38:0] model_fev;

  always_comb begin
    accept = s_dbg_req && s_dbg_grant;
    model_grant = !slot_full_reg && !dphase_reg;
    // Classifier model, evaluated with the protection state of the accept cycle.
    class_window_write = kg_windows_write(30'(s_dbg_addr), s_dbg_we, win_enable, 64'(win_base),
                                          64'(win_limit), ADDR_W, RAM_BYTES_LOG2);
    class_code = kg_check_code_win(
      30'(s_dbg_addr),
      s_dbg_we,
      protect_armed,
      class_window_write,
      ADDR_W,
      RAM_BYTES_LOG2,
      PROTECT_TOP
    );
    // Decision table of the specification, first matching row.
    decide_kind = KindLocal;
    decide_resp = KG_RESP_DECODE;
    if (kg_in_regs(30'(s_dbg_addr), ADDR_W)) begin
      if (s_dbg_addr[ADDR_W-4:8] != '0) decide_resp = KG_RESP_DECODE;
      else if ((s_dbg_we != 4'b0000) && (s_dbg_we != 4'b1111)) decide_resp = KG_RESP_BLOCKED;
      else decide_kind = KindRegister;
    end else if (kg_in_ram(30'(s_dbg_addr), ADDR_W)) begin
      if (class_code == KG_FAULT_ALIAS) decide_resp = KG_RESP_DECODE;
      else if (class_code != KG_FAULT_NONE) decide_resp = KG_RESP_BLOCKED;
      else decide_kind = KindMemory;
    end
    model_fev = '0;
    if (slot_full_reg && (slot_fault_reg != KG_FAULT_NONE)) begin
      model_fev[KG_FEV_VALID_BIT] = 1'b1;
      model_fev[KG_FEV_CODE_LSB+:3] = slot_fault_reg;
      model_fev[KG_FEV_OWNER_BIT] = KG_OWNER_DBG;
      model_fev[KG_FEV_ADDR_LSB+:KG_REC_ADDR_W] = KG_REC_ADDR_W'(slot_addr_reg);
      model_fev[KG_FEV_WE_LSB+:4] = slot_we_reg;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      slot_full_reg <= 1'b0;
      dphase_reg <= 1'b0;
      resp_valid_reg <= 1'b0;
      outstanding_reg <= 2'd0;
    end else begin
      outstanding_reg <= outstanding_reg + 2'(accept) - 2'(s_dbg_rvalid);
      dphase_reg <= slot_full_reg && (slot_kind_reg == KindMemory) && dbg_done;
      resp_valid_reg <= 1'b0;
      if (accept) slot_full_reg <= 1'b1;
      else if (slot_full_reg && ((slot_kind_reg != KindMemory) || dbg_done)) slot_full_reg <= 1'b0;
      if (slot_full_reg && (slot_kind_reg != KindMemory)) resp_valid_reg <= 1'b1;
      if (dphase_reg) resp_valid_reg <= 1'b1;
    end
    if (accept) begin
      slot_kind_reg <= decide_kind;
      slot_resp_reg <= decide_resp;
      slot_fault_reg <= kg_in_ram(30'(s_dbg_addr), ADDR_W) ? class_code : KG_FAULT_NONE;
      slot_addr_reg <= s_dbg_addr;
      slot_we_reg <= s_dbg_we;
      slot_wdata_reg <= s_dbg_wdata;
    end
    if (slot_full_reg && (slot_kind_reg == KindMemory) && dbg_done)
      dphase_write_reg <= slot_we_reg != 4'b0000;
    if (slot_full_reg && (slot_kind_reg == KindLocal)) begin
      resp_code_reg <= slot_resp_reg;
      resp_data_reg <= 32'd0;
    end else if (slot_full_reg && (slot_kind_reg == KindRegister)) begin
      resp_code_reg <= reg_decode_err ? KG_RESP_DECODE : KG_RESP_OKAY;
      resp_data_reg <= (reg_decode_err || (slot_we_reg != 4'b0000)) ? 32'd0 : reg_rdata;
    end else if (dphase_reg) begin
      resp_code_reg <= dbg_rdata_timeout ? KG_RESP_TIMEOUT : KG_RESP_OKAY;
      resp_data_reg <= (dbg_rdata_timeout || dphase_write_reg) ? 32'd0 : dbg_rdata;
    end
  end

  // The host may issue its next request in the cycle that carries the previous response.
  a_dbg_port_grant_when_idle :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      s_dbg_grant |-> ((outstanding_reg == 2'd0) || ((outstanding_reg == 2'd1) && s_dbg_rvalid)))
  else $error("dbg_port: s_dbg_grant with an access outstanding");

  // Nothing is accepted at a reset edge, so the grant is low in every reset cycle, also the first
  // one, whose other outputs still show the state from before.
  a_dbg_port_grant_in_reset :
  assert property (@(posedge clk) rst |-> !s_dbg_grant)
  else $error("dbg_port: s_dbg_grant high while rst is high");

  a_dbg_port_grant :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg) s_dbg_grant == model_grant)
  else $error("dbg_port: s_dbg_grant %b, expected %b", s_dbg_grant, model_grant);

  // Exactly one accepted request is open at each response, as in the formal proof: none is a
  // response without a request, two would mean a request left unanswered.
  a_dbg_port_response_per_request :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      s_dbg_rvalid |-> (outstanding_reg == 2'd1))
  else $error("dbg_port: response with %0d accepted requests open, not one", outstanding_reg);

  a_dbg_port_response_timing :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      s_dbg_rvalid == resp_valid_reg)
  else $error("dbg_port: s_dbg_rvalid %b, expected %b", s_dbg_rvalid, resp_valid_reg);

  a_dbg_port_response_content :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      s_dbg_rvalid |-> ((s_dbg_rresp == resp_code_reg) && (s_dbg_rdata == resp_data_reg)))
  else
    $error(
        "dbg_port: response %0d/%h, expected %0d/%h",
        s_dbg_rresp,
        s_dbg_rdata,
        resp_code_reg,
        resp_data_reg
    );

  a_dbg_port_response_idle_zero :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      !s_dbg_rvalid |-> ((s_dbg_rresp == KG_RESP_OKAY) && (s_dbg_rdata == 32'd0)))
  else $error("dbg_port: response bus not zero without s_dbg_rvalid");

  a_dbg_port_no_mem_for_refused :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      dreq_valid |-> (slot_full_reg && (slot_kind_reg == KindMemory)))
  else $error("dbg_port: memory request for a local, refused or register access");

  a_dbg_port_dreq :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (dreq_valid == (slot_full_reg && (slot_kind_reg == KindMemory)))
      && (!dreq_valid || ((dreq_addr == slot_addr_reg) && (dreq_we == slot_we_reg)
      && (dreq_wdata == slot_wdata_reg))))
  else $error("dbg_port: memory request does not carry the accepted request");

  a_dbg_port_dreq_stable :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (dreq_valid && !dbg_done) |=> dreq_valid && $stable(
      dreq_addr
  ) && $stable(
      dreq_we
  ) && $stable(
      dreq_wdata
  ))
  else $error("dbg_port: memory request dropped or changed before dbg_done");

  a_dbg_port_reg_access :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (reg_valid == (slot_full_reg && (slot_kind_reg == KindRegister)))
      && (!reg_valid || ((reg_write == (slot_we_reg == 4'b1111))
      && (reg_offset == slot_addr_reg[7:0]) && (!reg_write || (reg_wdata == slot_wdata_reg)))))
  else $error("dbg_port: register access does not carry the accepted request");

  // The event fields are defined only while its valid bit is set.
  a_dbg_port_fault_event :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (fev_b[KG_FEV_VALID_BIT] == model_fev[KG_FEV_VALID_BIT])
      && (!fev_b[KG_FEV_VALID_BIT] || (fev_b == model_fev)))
  else $error("dbg_port: fev_b %h, expected %h", fev_b, model_fev);

  // The arbiter's data phase follows each completion by one cycle.
  a_dbg_port_env_data_phase :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      dbg_rdata_valid == dphase_reg)
  else $error("dbg_port: dbg_rdata_valid %b not one cycle after a completion", dbg_rdata_valid);

  c_dbg_port_back_to_back :
  cover property (@(posedge clk) disable iff (rst) s_dbg_rvalid && s_dbg_req && s_dbg_grant);

endmodule

bind kg_dbg_port kg_dbg_port_sva #(
    .ADDR_W(ADDR_W),
    .RAM_BYTES_LOG2(RAM_BYTES_LOG2),
    .PROTECT_TOP(PROTECT_TOP)
) u_kg_dbg_port_sva (
    .clk(clk),
    .rst(rst),
    .s_dbg_req(s_dbg_req),
    .s_dbg_addr(s_dbg_addr),
    .s_dbg_we(s_dbg_we),
    .s_dbg_wdata(s_dbg_wdata),
    .protect_armed(protect_armed),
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
