// Bound checker for kg_watch, from the specification's Watchpoints section: a model of the hit
// table on the record of one cycle predicts the hit flags and the WATCH event of the next.
module kg_watch_sva #(
    parameter integer ADDR_W = 30
) (
    input wire clk,
    input wire rst,
    input wire rec_valid,
    input wire [95:0] rec_data,
    input wire [9:0] watch_ctrl,
    input wire [2*ADDR_W-1:0] watch_addr,
    input wire [2*ADDR_W-1:0] watch_amask,
    input wire [63:0] watch_data,
    input wire [63:0] watch_dmask,
    input wire [1:0] watch_hit,
    input wire [38:0] fev_w
);
  `include "kg_defs.vh"

  // Simulation-only checker state: the model is valid from the first reset edge, so this one
  // flag needs a known power-up value; the unit's own state never relies on one.
  /* verilator lint_off PROCASSINIT */
  logic seen_reset_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk) if (rst) seen_reset_reg <= 1'b1;

  logic [ 1:0] model_hit;
  logic [ 1:0] model_hit_reg;
  logic [38:0] model_fev_reg;

  function automatic logic point_match(input integer point);
    logic [4:0] ctrl;
    logic is_write;
    logic [31:0] dmask;
    ctrl = watch_ctrl[point*5+:5];
    dmask = watch_dmask[point*32+:32];
    is_write = rec_data[KG_REC_WE_LSB+:4] != 4'b0000;
    point_match = ctrl[0] && (is_write ? ctrl[2] : ctrl[1])
        && (rec_data[KG_REC_OWNER_BIT] ? ctrl[4] : ctrl[3])
        && (((rec_data[KG_REC_ADDR_LSB+:ADDR_W] ^ watch_addr[point*ADDR_W+:ADDR_W])
        & watch_amask[point*ADDR_W+:ADDR_W]) == '0) && ((dmask == 32'd0) || (is_write
        && (((rec_data[KG_REC_WDATA_LSB+:32] ^ watch_data[point*32+:32]) & dmask) == '0)));
  endfunction

  always_comb begin
    model_hit[0] = rec_valid && point_match(0);
    model_hit[1] = rec_valid && point_match(1);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      model_hit_reg <= '0;
      model_fev_reg <= '0;
    end else begin
      model_hit_reg <= model_hit;
      model_fev_reg <= '0;
      if (model_hit != 2'b00) begin
        model_fev_reg[KG_FEV_VALID_BIT] <= 1'b1;
        model_fev_reg[KG_FEV_CODE_LSB+:3] <= KG_FAULT_WATCH;
        model_fev_reg[KG_FEV_OWNER_BIT] <= rec_data[KG_REC_OWNER_BIT];
        model_fev_reg[KG_FEV_ADDR_LSB+:30] <= rec_data[KG_REC_ADDR_LSB+:30];
        model_fev_reg[KG_FEV_WE_LSB+:4] <= rec_data[KG_REC_WE_LSB+:4];
      end
    end
  end

  a_watch_hit :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg) watch_hit == model_hit_reg)
  else $error("watch: hit %b, expected %b", watch_hit, model_hit_reg);

  a_watch_event :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg) fev_w == model_fev_reg)
  else $error("watch: fev_w %h, expected %h", fev_w, model_fev_reg);

  // Model-free forms: one event per hit cycle, never without a record the cycle before.
  a_watch_event_valid :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      fev_w[KG_FEV_VALID_BIT] == (watch_hit != 2'b00))
  else $error("watch: fev_w valid %b with hit flags %b", fev_w[KG_FEV_VALID_BIT], watch_hit);

  a_watch_needs_record :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      !rec_valid |=> (watch_hit == 2'b00))
  else $error("watch: hit without a record in the cycle before");

  a_watch_reset :
  assert property (@(posedge clk) rst |=> (watch_hit == 2'b00) && (fev_w == '0))
  else $error("watch: hit left after reset");

  c_watch_both :
  cover property (@(posedge clk) disable iff (rst) watch_hit == 2'b11);
  c_watch_with_code :
  cover property (@(posedge clk) disable iff (rst)
      (model_hit != 2'b00) && (rec_data[KG_REC_CODE_LSB+:3] != KG_FAULT_NONE));

endmodule

bind kg_watch kg_watch_sva #(
    .ADDR_W(ADDR_W)
) u_kg_watch_sva (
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
