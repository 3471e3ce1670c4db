// Bring-up port front end: one accept slot, window decode and checks at accept
// (protection and write-protect windows as they stand then), register-window
// access, memory request towards the arbiter, response register.
module kg_dbg_port #(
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
    output wire s_dbg_grant,
    output wire s_dbg_rvalid,
    output wire [31:0] s_dbg_rdata,
    output wire [1:0] s_dbg_rresp,
    input wire protect_armed,
    input wire [1:0] win_enable,
    input wire [2*(RAM_BYTES_LOG2-1)-1:0] win_base,
    input wire [2*(RAM_BYTES_LOG2-1)-1:0] win_limit,
    output wire dreq_valid,
    output wire [ADDR_W-1:0] dreq_addr,
    output wire [3:0] dreq_we,
    output wire [31:0] dreq_wdata,
    input wire dbg_done,
    input wire dbg_rdata_valid,
    input wire [31:0] dbg_rdata,
    input wire dbg_rdata_timeout,
    output wire reg_valid,
    output wire reg_write,
    output wire [7:0] reg_offset,
    output wire [31:0] reg_wdata,
    input wire [31:0] reg_rdata,
    input wire reg_decode_err,
    output wire [38:0] fev_b
);
  `include "kg_defs.vh"

  // What the slot does with the request it holds, decided at accept.
  localparam [1:0] KIND_LOCAL = 2'd0;  // answered from the slot in cycle 1
  localparam [1:0] KIND_REGISTER = 2'd1;  // served by the register block in cycle 1
  localparam [1:0] KIND_MEMORY = 2'd2;  // presented to the arbiter until done

  // Register-window accesses are full-word only.
  localparam [3:0] WE_READ = 4'b0000;
  localparam [3:0] WE_WORD = 4'b1111;

  localparam integer REG_OFFSET_W = 8;
  localparam integer FEV_ADDR_W = KG_FEV_OWNER_BIT - KG_FEV_ADDR_LSB;
  localparam integer FEV_CODE_W = KG_FEV_VALID_BIT - KG_FEV_CODE_LSB;
  localparam integer FEV_WE_W = KG_FEV_ADDR_LSB - KG_FEV_WE_LSB;

  // Slot: control state is reset, the held request fields are data.
  reg slot_valid_reg;
  reg slot_valid_next;
  reg [1:0] slot_kind_reg;
  reg [1:0] slot_kind_next;
  reg [1:0] slot_resp_reg;
  reg [1:0] slot_resp_next;
  reg [FEV_CODE_W-1:0] slot_fault_reg;
  reg [FEV_CODE_W-1:0] slot_fault_next;
  reg [ADDR_W-1:0] slot_addr_reg;
  reg [3:0] slot_we_reg;
  reg [31:0] slot_wdata_reg;

  // Bring-up data phase: the cycle after the arbiter completed the slot.
  reg dphase_reg;
  wire dphase_next;

  // Response register; data and code are zero whenever no response is shown.
  reg resp_valid_reg;
  reg resp_valid_next;
  reg [1:0] resp_code_reg;
  reg [1:0] resp_code_next;
  reg [31:0] resp_data_reg;
  reg [31:0] resp_data_next;

  wire accept;
  wire slot_is_read;
  wire slot_local;
  wire slot_register;
  wire slot_memory;
  wire cls_in_ram;
  wire cls_in_regs;
  wire [2:0] cls_code;
  wire [3:0] cls_we_safe;
  wire cls_check_ok;
  wire regs_page_zero;
  wire regs_we_legal;
  reg [FEV_ADDR_W-1:0] fev_addr;
  reg [KG_FEV_W-1:0] fev_bus;

  kg_req_classify #(
      .ADDR_W(ADDR_W),
      .RAM_BYTES_LOG2(RAM_BYTES_LOG2),
      .PROTECT_TOP(PROTECT_TOP)
  ) u_classify (
      .addr(s_dbg_addr),
      .we(s_dbg_we),
      .protect_armed(protect_armed),
      .win_enable(win_enable),
      .win_base(win_base),
      .win_limit(win_limit),
      .in_ram(cls_in_ram),
      .in_regs(cls_in_regs),
      .code(cls_code),
      .we_safe(cls_we_safe),
      .check_ok(cls_check_ok)
  );

  // A memory-kind request only ever carries legal enables, so the sanitized
  // enables equal the requested ones and the slot keeps the requested ones; the
  // accept decision is registered, off any port path, so it takes the code.
  wire unused_we_safe = &{1'b0, cls_we_safe, cls_check_ok};

  // Registered state only: the slot is free and no bring-up read data is still
  // due. Held low in reset, as the reset edge clears the slot and would drop a
  // request accepted there without a response.
  assign s_dbg_grant = ~slot_valid_reg & ~dphase_reg & ~rst;
  assign accept = s_dbg_req & s_dbg_grant;

  // The register window decodes only the low page; anything above it is no
  // register, whatever the offset.
  assign regs_page_zero = ~(|s_dbg_addr[ADDR_W-4:REG_OFFSET_W]);
  assign regs_we_legal = (s_dbg_we == WE_READ) | (s_dbg_we == WE_WORD);

  // Decision table at accept, first matching row; the classifier sees the
  // protection state of the accept cycle.
  always @* begin
    slot_kind_next  = KIND_LOCAL;
    slot_resp_next  = KG_RESP_DECODE;
    slot_fault_next = KG_FAULT_NONE;
    if (cls_in_regs) begin
      if (!regs_page_zero) begin
        slot_resp_next = KG_RESP_DECODE;
      end else if (!regs_we_legal) begin
        slot_resp_next = KG_RESP_BLOCKED;
      end else begin
        slot_kind_next = KIND_REGISTER;
        slot_resp_next = KG_RESP_OKAY;
      end
    end else if (cls_in_ram) begin
      if (cls_code == KG_FAULT_NONE) begin
        slot_kind_next = KIND_MEMORY;
        slot_resp_next = KG_RESP_OKAY;
      end else begin
        slot_fault_next = cls_code;
        slot_resp_next  = (cls_code == KG_FAULT_ALIAS) ? KG_RESP_DECODE : KG_RESP_BLOCKED;
      end
    end
  end

  assign slot_local = slot_valid_reg & (slot_kind_reg == KIND_LOCAL);
  assign slot_register = slot_valid_reg & (slot_kind_reg == KIND_REGISTER);
  assign slot_memory = slot_valid_reg & (slot_kind_reg == KIND_MEMORY);
  assign slot_is_read = (slot_we_reg == WE_READ);

  // Local and register kinds live in the slot for exactly one cycle; the
  // memory kind stays until the arbiter completes it (grant or abort).
  always @* begin
    slot_valid_next = slot_valid_reg;
    if (accept) begin
      slot_valid_next = 1'b1;
    end else if (slot_local | slot_register | (slot_memory & dbg_done)) begin
      slot_valid_next = 1'b0;
    end
  end

  assign dphase_next = slot_memory & dbg_done;

  // Exactly one response per accepted request: one cycle after a local or
  // register slot, or one cycle after the bring-up data phase.
  always @* begin
    resp_valid_next = 1'b0;
    resp_code_next  = KG_RESP_OKAY;
    resp_data_next  = 32'd0;
    if (slot_local) begin
      resp_valid_next = 1'b1;
      resp_code_next  = slot_resp_reg;
    end else if (slot_register) begin
      resp_valid_next = 1'b1;
      resp_code_next  = reg_decode_err ? KG_RESP_DECODE : KG_RESP_OKAY;
      if (slot_is_read & ~reg_decode_err) begin
        resp_data_next = reg_rdata;
      end
    end else if (dphase_reg) begin
      resp_valid_next = 1'b1;
      resp_code_next  = dbg_rdata_timeout ? KG_RESP_TIMEOUT : KG_RESP_OKAY;
      if (slot_is_read & dbg_rdata_valid & ~dbg_rdata_timeout) begin
        resp_data_next = dbg_rdata;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      slot_valid_reg <= 1'b0;
      slot_kind_reg  <= KIND_LOCAL;
      slot_resp_reg  <= KG_RESP_OKAY;
      slot_fault_reg <= KG_FAULT_NONE;
      dphase_reg     <= 1'b0;
      resp_valid_reg <= 1'b0;
      resp_code_reg  <= KG_RESP_OKAY;
      resp_data_reg  <= 32'd0;
    end else begin
      slot_valid_reg <= slot_valid_next;
      if (accept) begin
        slot_kind_reg  <= slot_kind_next;
        slot_resp_reg  <= slot_resp_next;
        slot_fault_reg <= slot_fault_next;
      end
      dphase_reg     <= dphase_next;
      resp_valid_reg <= resp_valid_next;
      resp_code_reg  <= resp_code_next;
      resp_data_reg  <= resp_data_next;
    end
  end

  // The held request is data: written at accept, read only while the slot or
  // its data phase is live, and stable then because no accept can happen.
  always @(posedge clk) begin
    if (accept) begin
      slot_addr_reg  <= s_dbg_addr;
      slot_we_reg    <= s_dbg_we;
      slot_wdata_reg <= s_dbg_wdata;
    end
  end

  assign s_dbg_rvalid = resp_valid_reg;
  assign s_dbg_rdata = resp_data_reg;
  assign s_dbg_rresp = resp_code_reg;

  assign dreq_valid = slot_memory;
  assign dreq_addr = slot_addr_reg;
  assign dreq_we = slot_we_reg;
  assign dreq_wdata = slot_wdata_reg;

  assign reg_valid = slot_register;
  assign reg_write = slot_register & (slot_we_reg == WE_WORD);
  assign reg_offset = slot_addr_reg[REG_OFFSET_W-1:0];
  assign reg_wdata = slot_wdata_reg;

  // A refused RAM-window request is a fault event in its slot cycle; the bus is
  // all zero otherwise so that no stale field can be mistaken for an event.
  always @* begin
    fev_addr = {FEV_ADDR_W{1'b0}};
    fev_addr[ADDR_W-1:0] = slot_addr_reg;
    fev_bus = {KG_FEV_W{1'b0}};
    if (slot_local & (slot_fault_reg != KG_FAULT_NONE)) begin
      fev_bus[KG_FEV_WE_LSB+:FEV_WE_W] = slot_we_reg;
      fev_bus[KG_FEV_ADDR_LSB+:FEV_ADDR_W] = fev_addr;
      fev_bus[KG_FEV_OWNER_BIT] = KG_OWNER_DBG;
      fev_bus[KG_FEV_CODE_LSB+:FEV_CODE_W] = slot_fault_reg;
      fev_bus[KG_FEV_VALID_BIT] = 1'b1;
    end
  end

  assign fev_b = fev_bus;
endmodule
