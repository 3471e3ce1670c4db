// kite-subsys address decode: routes the guard's memory port by window to kite_scrub,
// the APB bridge or the system port, returns the selected target's grant, and selects
// the data phase's read data from a register set with the grant.

module kss_decode #(
    parameter integer ADDR_W = 30,
    parameter integer RAM_BYTES_LOG2 = 13
) (
    input wire clk,
    input wire rst,

    // Upstream: the guard's memory port.
    input  wire              s_mem_req,
    input  wire [ADDR_W-1:0] s_mem_addr,
    input  wire [       3:0] s_mem_we,
    input  wire [      31:0] s_mem_wdata,
    output wire              s_mem_grant,
    output wire [      31:0] s_mem_rdata,

    // RAM window: kite_scrub's master port.
    output wire                      m_scr_req,
    output wire [RAM_BYTES_LOG2-3:0] m_scr_addr,
    output wire [               3:0] m_scr_we,
    output wire [              31:0] m_scr_wdata,
    input  wire                      m_scr_grant,
    input  wire [              31:0] m_scr_rdata,

    // APB window and the Plasma interrupt words: the bridge.
    output wire              m_br_req,
    output wire [ADDR_W-1:0] m_br_addr,
    output wire [       3:0] m_br_we,
    output wire [      31:0] m_br_wdata,
    input  wire              m_br_grant,
    input  wire [      31:0] m_br_rdata,

    // Everything else: the system port.
    output wire              m_sys_req,
    output wire [ADDR_W-1:0] m_sys_addr,
    output wire [       3:0] m_sys_we,
    output wire [      31:0] m_sys_wdata,
    input  wire              m_sys_grant,
    input  wire [      31:0] m_sys_rdata
);

  `include "kss_defs.vh"

  localparam integer AW = RAM_BYTES_LOG2 - 2;

  // Window terms from the address alone; exactly one is high in every cycle.
  wire       ram_hit;
  wire       apb_hit;
  wire       plasma_hit;
  wire       bridge_hit;
  wire       sys_hit;

  // Grant terms, each qualified by its own target's request.
  wire       scr_granted;
  wire       br_granted;
  wire       sys_granted;

  // Data-phase target, one-hot or none: bit 0 RAM, 1 bridge, 2 system.
  reg  [2:0] dsel_reg;
  wire [2:0] dsel_next;

  assign ram_hit = (s_mem_addr[ADDR_W-1:KSS_RAM_TOP_LSB] == KSS_RAM_TOP);
  assign apb_hit = (s_mem_addr[ADDR_W-1:KSS_APB_BASE_LSB] == KSS_APB_BASE);
  assign plasma_hit = (s_mem_addr == KSS_PLASMA_IRQ_MASK_WORD) |
      (s_mem_addr == KSS_PLASMA_IRQ_STATUS_WORD);
  assign bridge_hit = apb_hit | plasma_hit;
  assign sys_hit = ~ram_hit & ~bridge_hit;

  // Only the requests are qualified; address, enables and data fan out as they are, so
  // the decode adds no gate in series on the enable path into the scrubber.
  assign m_scr_req = s_mem_req & ram_hit;
  assign m_scr_addr = s_mem_addr[AW-1:0];
  assign m_scr_we = s_mem_we;
  assign m_scr_wdata = s_mem_wdata;

  assign m_br_req = s_mem_req & bridge_hit;
  assign m_br_addr = s_mem_addr;
  assign m_br_we = s_mem_we;
  assign m_br_wdata = s_mem_wdata;

  assign m_sys_req = s_mem_req & sys_hit;
  assign m_sys_addr = s_mem_addr;
  assign m_sys_we = s_mem_we;
  assign m_sys_wdata = s_mem_wdata;

  assign scr_granted = m_scr_req & m_scr_grant;
  assign br_granted = m_br_req & m_br_grant;
  assign sys_granted = m_sys_req & m_sys_grant;
  assign s_mem_grant = scr_granted | br_granted | sys_granted;

  assign dsel_next = {sys_granted, br_granted, scr_granted};

  always @(posedge clk) begin
    if (rst) begin
      dsel_reg <= 3'b000;
    end else begin
      dsel_reg <= dsel_next;
    end
  end

  assign s_mem_rdata = ({32{dsel_reg[0]}} & m_scr_rdata) | ({32{dsel_reg[1]}} & m_br_rdata) |
      ({32{dsel_reg[2]}} & m_sys_rdata);

endmodule
