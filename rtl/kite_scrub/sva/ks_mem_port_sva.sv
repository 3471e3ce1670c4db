// Bound checker for kite_scrub's memory ports, from the specification's Port protocols,
// Ownership and cycle rules, Write-back engine, Init engine and SECDED code sections.
// Shadow state is built from the ports; the owner and the slot flag come from the design.
module ks_mem_port_sva #(
    parameter integer RAM_BYTES_LOG2 = 13
) (
    input wire clk,
    input wire rst,
    input wire s_mem_req,
    input wire [RAM_BYTES_LOG2-3:0] s_mem_addr,
    input wire [3:0] s_mem_we,
    input wire [31:0] s_mem_wdata,
    input wire s_mem_grant,
    input wire m_ram_req,
    input wire [RAM_BYTES_LOG2-3:0] m_ram_addr,
    input wire [3:0] m_ram_we,
    input wire [51:0] m_ram_wdata,
    input wire m_ram_grant,
    input wire [51:0] m_ram_rdata,
    input wire init_done,
    input wire irq_pass,
    input wire [1:0] owner,
    input wire [3:0] inject_apply,
    input wire [12:0] inject_mask,
    input wire wb_pending,
    input wire [3:0] rd_lane_ce,
    input wire [3:0] rd_lane_ue,
    input wire [31:0] rd_data_fixed
);
  `include "ks_defs.vh"

  localparam integer AW = RAM_BYTES_LOG2 - 2;
  localparam [AW-1:0] LAST_WORD = {AW{1'b1}};

  // Simulation-only checker state: the shadow is valid from the first reset edge, so this
  // one flag needs a known power-up value; the design's own state never relies on one.
  /* verilator lint_off PROCASSINIT */
  logic seen_reset_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk) if (rst) seen_reset_reg <= 1'b1;

  // Port values of the previous cycle.
  logic prev_rst_reg;
  logic ram_waiting_reg;
  logic [1:0] prev_owner_reg;
  logic [AW-1:0] prev_ram_addr_reg;
  logic [3:0] prev_ram_we_reg;
  logic [51:0] prev_ram_wdata_reg;
  logic [3:0] prev_inject_apply_reg;
  logic [12:0] prev_inject_mask_reg;
  logic master_paused_reg;
  logic [AW-1:0] prev_mem_addr_reg;
  logic [3:0] prev_mem_we_reg;
  logic [31:0] prev_mem_wdata_reg;
  logic prev_init_done_reg;
  logic prev_irq_pass_reg;

  // Shadow of the read data phase, the write-back's word and the lanes the master wrote.
  logic dphase_read_reg;
  logic [AW-1:0] dphase_addr_reg;
  logic [AW-1:0] wb_word_reg;
  logic [3:0] wb_found_lanes_reg;
  logic [3:0] wb_newer_lanes_reg;
  // Shadow of the init engine: the word its next grant must write.
  logic [AW-1:0] init_expect_addr_reg;
  logic last_init_grant_reg;

  // The code as the specification's SECDED code section writes it, bit by bit, so the
  // decoder is checked against the specification function and not against itself.
  function automatic logic [12:0] spec_encode(input logic [7:0] data);
    logic [3:0] checks;
    checks[0] = data[0] ^ data[1] ^ data[3] ^ data[4] ^ data[6];
    checks[1] = data[0] ^ data[2] ^ data[3] ^ data[5] ^ data[6];
    checks[2] = data[1] ^ data[2] ^ data[3] ^ data[7];
    checks[3] = data[4] ^ data[5] ^ data[6] ^ data[7];
    return {^{data, checks}, checks, data};
  endfunction

  // Per lane: the received word is a code word, one bit from a code word (whose data is
  // then the corrected byte), or further away (the received byte stands).
  logic [ 3:0] lane_clean;
  logic [ 3:0] lane_single;
  logic [31:0] lane_single_data;

  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      logic [12:0] received;
      logic [12:0] flipped;
      received = m_ram_rdata[13*lane+:13];
      lane_clean[lane] = (spec_encode(received[7:0]) == received);
      lane_single[lane] = 1'b0;
      lane_single_data[8*lane+:8] = received[7:0];
      for (int position = 0; position < 13; position++) begin
        flipped = received ^ (13'd1 << position);
        if (spec_encode(flipped[7:0]) == flipped) begin
          lane_single[lane] = 1'b1;
          lane_single_data[8*lane+:8] = flipped[7:0];
        end
      end
    end
  end

  logic owner_master;
  logic owner_scrub;
  logic owner_wb;
  logic owner_init;
  logic grant_scrub;
  logic grant_wb;
  logic grant_init;
  logic master_write_granted;
  logic [3:0] newer_at_dphase;
  logic [3:0] newer_at_slot;
  logic master_hold_break;
  logic inject_changed;

  always_comb begin
    owner_master = (owner == KS_OWNER_MASTER);
    owner_scrub = (owner == KS_OWNER_SCRUB);
    owner_wb = (owner == KS_OWNER_WRITEBACK);
    owner_init = (owner == KS_OWNER_INIT);
    grant_scrub = owner_scrub && m_ram_req && m_ram_grant;
    grant_wb = owner_wb && m_ram_req && m_ram_grant;
    grant_init = owner_init && m_ram_req && m_ram_grant;
    master_write_granted = s_mem_grant && (s_mem_we != 4'b0000);
    // Lanes a granted master write or init write makes newer in this cycle, at the data
    // phase's word and at the word of the write-back being tracked.
    newer_at_dphase = ((master_write_granted && (s_mem_addr == dphase_addr_reg)) ?
        s_mem_we : 4'b0000) | ((grant_init && (m_ram_addr == dphase_addr_reg)) ?
        4'b1111 : 4'b0000);
    newer_at_slot = ((master_write_granted && (s_mem_addr == wb_word_reg)) ?
        s_mem_we : 4'b0000) | ((grant_init && (m_ram_addr == wb_word_reg)) ?
        4'b1111 : 4'b0000);
    // A paused master that changes its request breaks its own hold rule; the scrubber
    // forwards it as it is.
    master_hold_break = master_paused_reg && s_mem_req && ((s_mem_addr != prev_mem_addr_reg)
        || (s_mem_we != prev_mem_we_reg)
        || ((s_mem_we != 4'b0000) && (s_mem_wdata != prev_mem_wdata_reg)));
    // A software write of INJECT changes the code word of a write on the port.
    inject_changed = (inject_apply != prev_inject_apply_reg)
        || ((inject_apply != 4'b0000) && (inject_mask != prev_inject_mask_reg));
  end

  always_ff @(posedge clk) begin
    prev_rst_reg <= rst;
    prev_owner_reg <= owner;
    prev_ram_addr_reg <= m_ram_addr;
    prev_ram_we_reg <= m_ram_we;
    prev_ram_wdata_reg <= m_ram_wdata;
    prev_inject_apply_reg <= inject_apply;
    prev_inject_mask_reg <= inject_mask;
    prev_mem_addr_reg <= s_mem_addr;
    prev_mem_we_reg <= s_mem_we;
    prev_mem_wdata_reg <= s_mem_wdata;
    prev_init_done_reg <= init_done;
    prev_irq_pass_reg <= irq_pass;
    dphase_addr_reg <= m_ram_addr;
    if (rst) begin
      ram_waiting_reg <= 1'b0;
      master_paused_reg <= 1'b0;
      dphase_read_reg <= 1'b0;
      init_expect_addr_reg <= '0;
      last_init_grant_reg <= 1'b0;
    end else begin
      ram_waiting_reg <= m_ram_req && !m_ram_grant;
      master_paused_reg <= s_mem_req && !s_mem_grant;
      dphase_read_reg <= m_ram_req && m_ram_grant && (m_ram_we == 4'b0000);
      last_init_grant_reg <= grant_init && (m_ram_addr == LAST_WORD);
      if (grant_init) init_expect_addr_reg <= m_ram_addr + 1'b1;
      else if (init_done) init_expect_addr_reg <= '0;
    end
    // A write-back can only be found by a data phase with the slot empty; from then on
    // every master write and every init write granted to its word makes lanes newer.
    if (dphase_read_reg && !wb_pending) begin
      wb_word_reg <= dphase_addr_reg;
      wb_found_lanes_reg <= rd_lane_ce;
      wb_newer_lanes_reg <= newer_at_dphase;
    end else begin
      wb_newer_lanes_reg <= wb_newer_lanes_reg | newer_at_slot;
    end
  end

  // Twin of the formal property owner_locked: an un-granted request keeps its owner and
  // stays the same request, except that a master owner may withdraw it (then the port
  // carries no request) or change it.
  a_owner_locked :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      ram_waiting_reg |-> (owner == prev_owner_reg) && ((owner_master && !s_mem_req) ?
      !m_ram_req : (m_ram_req && ((owner_master && master_hold_break)
      || ((m_ram_addr == prev_ram_addr_reg) && (m_ram_we == prev_ram_we_reg)
      && ((m_ram_wdata == prev_ram_wdata_reg) || (m_ram_we == 4'b0000) || inject_changed))))))
  else $error("scrub: RAM request changed while un-granted (owner %0d)", prev_owner_reg);

  a_ram_we_zero_without_req :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      !m_ram_req |-> (m_ram_we == 4'b0000))
  else $error("scrub: m_ram_we %b with m_ram_req low", m_ram_we);

  a_ram_req_only_master_low :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      !m_ram_req |-> (owner_master && !s_mem_req))
  else $error("scrub: m_ram_req low under owner %0d", owner);

  // Master port.
  a_master_grant_legal :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      s_mem_grant |-> (s_mem_req && m_ram_grant && owner_master))
  else $error("scrub: s_mem_grant without request, RAM grant or master ownership");

  a_master_grant_given :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      (owner_master && s_mem_req && m_ram_grant) |-> s_mem_grant)
  else $error("scrub: master owns a granted RAM request but s_mem_grant is low");

  // Twin of the formal property master_same_cycle: no cycle added while the master owns
  // the port and requests.
  a_master_same_cycle :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      (owner_master && s_mem_req) |-> (s_mem_grant == m_ram_grant) && m_ram_req
      && (m_ram_addr == s_mem_addr) && (m_ram_we == s_mem_we))
  else $error("scrub: master request on the port with a grant or request that differs");

  a_master_path :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      owner_master |-> (m_ram_req == s_mem_req) && (m_ram_addr == s_mem_addr)
      && (m_ram_we == (s_mem_req ? s_mem_we : 4'b0000)))
  else $error("scrub: master request not passed through to the RAM port");

  // A paused master that changes its request is legal input (the guard above
  // forwards a core's hold break that way, enables zero): the scrubber passes
  // it on as it is, so it is a case to reach, not a rule of the environment.
  c_master_hold_break :
  cover property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      master_paused_reg && s_mem_req && master_hold_break);

  // One owner per transfer, and the enables each owner drives.
  a_one_owner_per_transfer :
  assert property (@(posedge clk) disable iff (!seen_reset_reg) $onehot0(
      {s_mem_grant, grant_scrub, grant_wb, grant_init}
  ))
  else $error("scrub: more than one requester granted in one cycle");

  a_init_enables :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      owner_init |-> (m_ram_req && (m_ram_we == 4'b1111)))
  else $error("scrub: init owns the port with m_ram_we %b", m_ram_we);

  a_scrub_enables :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      owner_scrub |-> (m_ram_req && (m_ram_we == 4'b0000)))
  else $error("scrub: scrub read with m_ram_we %b", m_ram_we);

  a_wb_enables :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      owner_wb |-> (m_ram_req && wb_pending && (m_ram_we != 4'b0000)
      && ((m_ram_we & ~wb_found_lanes_reg) == 4'b0000)))
  else
    $error("scrub: write-back lanes %b not among the lanes found %b", m_ram_we, wb_found_lanes_reg);

  // Twin of the formal property wb_no_newer_data: no write-back over newer master or
  // init data.
  a_wb_no_newer_data :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      grant_wb |-> ((m_ram_addr == wb_word_reg) && ((m_ram_we & wb_newer_lanes_reg) == 4'b0000)))
  else
    $error(
        "scrub: write-back of lanes %b to word %h over newer lanes %b of word %h",
        m_ram_we,
        m_ram_addr,
        wb_newer_lanes_reg,
        wb_word_reg
    );

  // Init engine.
  a_init_pauses_master :
  assert property (@(posedge clk) disable iff (!seen_reset_reg) owner_init |-> !s_mem_grant)
  else $error("scrub: master granted while init owns the port");

  a_init_address_sequence :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      grant_init |-> (m_ram_addr == init_expect_addr_reg))
  else $error("scrub: init wrote word %h, expected %h", m_ram_addr, init_expect_addr_reg);

  a_init_done_after_last_word :
  assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
      (init_done && !prev_init_done_reg && !prev_rst_reg) |-> last_init_grant_reg)
  else $error("scrub: init_done rose without the grant of the last word");

  // Twins of the formal properties secded_correct and secded_detect, on the four decoders
  // in every cycle: a code word passes unflagged, a word one bit from a code word is
  // corrected to its data and flagged correctable, every other word (a double error among
  // them) is flagged uncorrectable and passed as received, never corrected.
  a_secded_correct :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      (rd_data_fixed == lane_single_data) && (rd_lane_ce == lane_single))
  else
    $error(
        "scrub: decoder data %h flags %b, expected %h for correctable lanes %b",
        rd_data_fixed,
        rd_lane_ce,
        lane_single_data,
        lane_single
    );

  a_secded_detect :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      rd_lane_ue == ~(lane_clean | lane_single))
  else
    $error(
        "scrub: decoder uncorrectable flags %b, expected %b",
        rd_lane_ue,
        ~(lane_clean | lane_single)
    );

  // Decoder: a lane is never both correctable and uncorrectable.
  a_dec_classes_exclusive :
  assert property (@(posedge clk) disable iff (!seen_reset_reg)
      (rd_lane_ce & rd_lane_ue) == 4'b0000)
  else $error("scrub: lanes %b both correctable and uncorrectable", rd_lane_ce & rd_lane_ue);

  // Corner cases of the specification's Verification section, for the coverage report.
  c_forced_steal :
  cover property (@(posedge clk) disable iff (rst) s_mem_req && (grant_scrub || grant_wb));
  c_master_withdraws_locked :
  cover property (@(posedge clk) disable iff (rst) ram_waiting_reg && owner_master && !s_mem_req);
  c_master_waits_behind_scrub :
  cover property (@(posedge clk) disable iff (rst)
      ram_waiting_reg && owner_scrub && s_mem_req && !s_mem_grant);
  c_wb_granted :
  cover property (@(posedge clk) disable iff (rst) grant_wb);
  c_wb_after_newer_lane :
  cover property (@(posedge clk) disable iff (rst) grant_wb && (wb_newer_lanes_reg != 4'b0000));
  c_init_locked_out :
  cover property (@(posedge clk) disable iff (rst) ram_waiting_reg && !init_done && !owner_init);
  c_irq_pass :
  cover property (@(posedge clk) disable iff (rst || !seen_reset_reg) irq_pass && !prev_irq_pass_reg);

endmodule

bind kite_scrub ks_mem_port_sva #(
    .RAM_BYTES_LOG2(RAM_BYTES_LOG2)
) u_ks_mem_port_sva (
    .clk(clk),
    .rst(rst),
    .s_mem_req(s_mem_req),
    .s_mem_addr(s_mem_addr),
    .s_mem_we(s_mem_we),
    .s_mem_wdata(s_mem_wdata),
    .s_mem_grant(s_mem_grant),
    .m_ram_req(m_ram_req),
    .m_ram_addr(m_ram_addr),
    .m_ram_we(m_ram_we),
    .m_ram_wdata(m_ram_wdata),
    .m_ram_grant(m_ram_grant),
    .m_ram_rdata(m_ram_rdata),
    .init_done(init_done),
    .irq_pass(irq_pass),
    .owner(owner),
    .inject_apply(inject_apply),
    .inject_mask(inject_mask),
    .wb_pending(wb_pending),
    .rd_lane_ce(rd_lane_ce),
    .rd_lane_ue(rd_lane_ue),
    .rd_data_fixed(rd_data_fixed)
);
