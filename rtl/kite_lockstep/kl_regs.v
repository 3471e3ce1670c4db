// kite-lockstep registers and detection: warm-up, cross-check of the two compare units,
// sticky status and error level, two-rail error pair, saturating count, first-mismatch
// record, self-test state, cycle counter and the APB completer.
module kl_regs #(
    parameter integer DELAY   = 2,
    parameter integer ADDR_W  = 30,
    parameter integer AUX_W   = 8,
    parameter integer COUNT_W = 16
) (
    input wire clk,
    input wire rst,

    // APB completer.
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,

    // Unit A: enabled real and test fields of this cycle, its registered result.
    input wire [4:0] real_fields_a,
    input wire [4:0] test_fields_a,
    input wire       inj_qualified_a,
    input wire [4:0] result_a_fields,
    input wire       result_a_any,
    input wire [4:0] result_a_real,

    // Unit B: enabled real and test fields of this cycle, its registered result (active low).
    input wire [4:0] real_fields_b,
    input wire [4:0] test_fields_b,
    input wire       inj_qualified_b,
    input wire [4:0] result_b_fields_n,
    input wire       result_b_any_n,
    input wire [4:0] result_b_real_n,

    // The compared requests and addresses of this cycle.
    input wire              cmp_pri_req,
    input wire              cmp_shd_req,
    input wire [ADDR_W-1:0] cmp_pri_addr,
    input wire [ADDR_W-1:0] cmp_shd_addr,

    // Compare gating and self-test inversion of both units, warm-up and alarms.
    output wire                       compare_on,
    output wire [                4:0] field_en,
    output wire [37+ADDR_W+AUX_W-1:0] inj_mask_a,
    output wire [37+ADDR_W+AUX_W-1:0] inj_mask_b,
    output wire                       armed,
    output wire                       mismatch,
    output wire [                4:0] mismatch_fields,
    output wire                       lockstep_error,
    output wire                       lockstep_error_p,
    output wire                       lockstep_error_n
);

  `include "kl_defs.vh"

  localparam integer CMP_W = KL_CMP_FIXED_W + ADDR_W + AUX_W;
  // Last vector bit of each field, for the field of the self-test index.
  localparam integer ADDR_MSB = KL_CMP_ADDR_LSB + ADDR_W - 1;
  localparam integer WE_MSB = ADDR_MSB + KL_WE_W;
  localparam integer WDATA_MSB = WE_MSB + KL_WDATA_W;
  localparam integer WARM_W = $clog2(KL_DELAY_MAX + 1);
  localparam integer REG_SEL_W = KL_APB_ADDR_W - 2;
  localparam integer STAMP_W = KL_STAMP_W;

  localparam [WARM_W-1:0] WARM_DONE = DELAY[WARM_W-1:0];
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};
  localparam [KL_INJ_INDEX_W-1:0] INJ_INDEX_END = CMP_W[KL_INJ_INDEX_W-1:0];
  localparam [KL_INJ_INDEX_W-1:0] INJ_REQ_BIT = KL_CMP_REQ_BIT[KL_INJ_INDEX_W-1:0];
  localparam [KL_INJ_INDEX_W-1:0] INJ_ADDR_MSB = ADDR_MSB[KL_INJ_INDEX_W-1:0];
  localparam [KL_INJ_INDEX_W-1:0] INJ_WE_MSB = WE_MSB[KL_INJ_INDEX_W-1:0];
  localparam [KL_INJ_INDEX_W-1:0] INJ_WDATA_MSB = WDATA_MSB[KL_INJ_INDEX_W-1:0];
  localparam [31:0] CONFIG_VALUE = (COUNT_W << KL_CONFIG_COUNT_W_LSB) |
      (ADDR_W << KL_CONFIG_ADDR_W_LSB) | (AUX_W << KL_CONFIG_AUX_W_LSB) |
      (DELAY << KL_CONFIG_DELAY_LSB);

  // Register selects: byte offset bits 11:2.
  localparam [REG_SEL_W-1:0] SEL_ID = KL_REG_ID[11:2];
  localparam [REG_SEL_W-1:0] SEL_CONFIG = KL_REG_CONFIG[11:2];
  localparam [REG_SEL_W-1:0] SEL_CTRL = KL_REG_CTRL[11:2];
  localparam [REG_SEL_W-1:0] SEL_STATUS = KL_REG_STATUS[11:2];
  localparam [REG_SEL_W-1:0] SEL_COUNT = KL_REG_COUNT[11:2];
  localparam [REG_SEL_W-1:0] SEL_FIRST_INFO = KL_REG_FIRST_INFO[11:2];
  localparam [REG_SEL_W-1:0] SEL_FIRST_STAMP = KL_REG_FIRST_STAMP[11:2];
  localparam [REG_SEL_W-1:0] SEL_FIRST_PRI_ADDR = KL_REG_FIRST_PRI_ADDR[11:2];
  localparam [REG_SEL_W-1:0] SEL_FIRST_SHD_ADDR = KL_REG_FIRST_SHD_ADDR[11:2];
  localparam [REG_SEL_W-1:0] SEL_INJECT = KL_REG_INJECT[11:2];
  localparam [REG_SEL_W-1:0] SEL_CYCLE = KL_REG_CYCLE[11:2];
  localparam [REG_SEL_W-1:0] SEL_CHECK = KL_REG_CHECK[11:2];

  // Warm-up: counts cycles out of reset up to DELAY, when both pipelines hold
  // post-reset values.
  reg [WARM_W-1:0] warm_count_reg;
  wire [WARM_W-1:0] warm_count_next;

  // Cross-check of the two units' registered results.
  wire units_disagree;
  wire cmp_fault_event;
  wire cmp_fault_error;
  reg inj_single_reg;
  wire inj_single_next;

  // Two-rail error pair: its own copy of the error state (equal rails).
  reg error_p_reg;
  wire error_p_next;
  reg error_n_reg;
  wire error_n_next;
  wire pair_error;
  wire pair_error_next;

  // Control and status.
  reg [KL_CTRL_W-1:0] ctrl_reg;
  wire [KL_CTRL_W-1:0] ctrl_next;
  reg status_mismatch_reg;
  wire status_mismatch_next;
  reg status_injected_reg;
  wire status_injected_next;
  reg status_error_reg;
  wire status_error_next;
  reg status_cmp_fault_reg;
  wire status_cmp_fault_next;
  reg [COUNT_W-1:0] count_reg;
  wire [COUNT_W-1:0] count_next;
  reg [STAMP_W-1:0] cycle_reg;
  wire [STAMP_W-1:0] cycle_next;

  // First-mismatch record: data only, read as zero while STATUS.MISMATCH is clear.
  reg [KL_FIELDS_W-1:0] first_fields_reg;
  reg [KL_GROUPS_W-1:0] first_groups_reg;
  reg first_pri_req_reg;
  reg first_shd_req_reg;
  reg [ADDR_W-1:0] first_pri_addr_reg;
  reg [ADDR_W-1:0] first_shd_addr_reg;
  reg [STAMP_W-1:0] first_stamp_reg;

  // Self-test.
  reg inj_pending_reg;
  wire inj_pending_next;
  reg [KL_INJ_INDEX_W-1:0] inj_index_reg;
  wire [KL_INJ_INDEX_W-1:0] inj_index_next;
  reg inj_only_a_reg;
  wire inj_only_a_next;
  reg inj_only_b_reg;
  wire inj_only_b_next;
  reg [KL_FIELDS_W-1:0] inj_fields_reg;
  wire [KL_FIELDS_W-1:0] inj_fields_next;

  // APB decode.
  wire apb_access;
  wire [REG_SEL_W-1:0] reg_sel;
  reg reg_mapped;
  reg [31:0] read_value;
  wire reg_write;
  wire wr_ctrl;
  wire wr_status;
  wire wr_count;
  wire wr_inject;
  wire [KL_INJ_INDEX_W-1:0] wr_inj_index;
  wire wr_inj_arm;
  wire wr_inj_only_a;
  wire wr_inj_only_b;
  wire wr_inj_accept;
  wire wr_inj_cancel;

  // Detection.
  wire [KL_FIELDS_W-1:0] test_either;
  reg [KL_FIELDS_W-1:0] inj_field;
  wire real_event;
  wire real_event_b;
  wire inj_applied;
  wire inj_event;
  wire error_set;
  wire pair_error_set;
  wire error_clear;
  wire status_mismatch_kept;
  wire record_now;
  wire [COUNT_W-1:0] count_base;
  wire [CMP_W-1:0] inj_onehot;

  // Only the low fields of a write and the word offset of the address carry meaning.
  wire unused_apb = &{
    1'b0,
    s_apb_paddr[1:0],
    s_apb_pwdata[31:KL_INJ_ONLY_B_BIT+1],
    s_apb_pwdata[KL_INJ_ONLY_A_BIT-1:KL_INJ_ARM_BIT+1]
  };

  // APB decode.
  assign apb_access = s_apb_psel & s_apb_penable;
  assign reg_sel = s_apb_paddr[KL_APB_ADDR_W-1:2];
  // Each write select below is a mapped offset, so an unmapped write has no effect.
  assign reg_write = apb_access & s_apb_pwrite;
  assign wr_ctrl = reg_write & (reg_sel == SEL_CTRL);
  assign wr_status = reg_write & (reg_sel == SEL_STATUS);
  assign wr_count = reg_write & (reg_sel == SEL_COUNT);
  assign wr_inject = reg_write & (reg_sel == SEL_INJECT);
  assign wr_inj_index = s_apb_pwdata[KL_INJ_INDEX_LSB+:KL_INJ_INDEX_W];
  assign wr_inj_arm = s_apb_pwdata[KL_INJ_ARM_BIT];
  assign wr_inj_only_a = s_apb_pwdata[KL_INJ_ONLY_A_BIT];
  assign wr_inj_only_b = s_apb_pwdata[KL_INJ_ONLY_B_BIT];
  // An arm with an index outside the vector, or with both ONLY bits set, is ignored.
  assign wr_inj_accept = wr_inject & wr_inj_arm & (wr_inj_index < INJ_INDEX_END) &
      ~(wr_inj_only_a & wr_inj_only_b);
  assign wr_inj_cancel = wr_inject & ~wr_inj_arm;

  always @* begin
    reg_mapped = 1'b1;
    read_value = 32'd0;
    case (reg_sel)
      SEL_ID: read_value = KL_ID_VALUE;
      SEL_CONFIG: read_value = CONFIG_VALUE;
      SEL_CTRL: read_value[KL_CTRL_W-1:0] = ctrl_reg;
      SEL_STATUS: begin
        read_value[KL_STATUS_MISMATCH_BIT] = status_mismatch_reg;
        read_value[KL_STATUS_INJECTED_BIT] = status_injected_reg;
        read_value[KL_STATUS_ERROR_BIT] = status_error_reg;
        read_value[KL_STATUS_CMP_FAULT_BIT] = status_cmp_fault_reg;
      end
      SEL_COUNT: read_value[COUNT_W-1:0] = count_reg;
      SEL_FIRST_INFO: begin
        if (status_mismatch_reg) begin
          read_value[KL_INFO_FIELDS_LSB+:KL_FIELDS_W] = first_fields_reg;
          read_value[KL_INFO_GROUPS_LSB+:KL_GROUPS_W] = first_groups_reg;
          read_value[KL_INFO_PRI_REQ_BIT] = first_pri_req_reg;
          read_value[KL_INFO_SHD_REQ_BIT] = first_shd_req_reg;
        end
      end
      SEL_FIRST_STAMP: begin
        if (status_mismatch_reg) read_value = first_stamp_reg;
      end
      SEL_FIRST_PRI_ADDR: begin
        if (status_mismatch_reg) read_value[ADDR_W-1:0] = first_pri_addr_reg;
      end
      SEL_FIRST_SHD_ADDR: begin
        if (status_mismatch_reg) read_value[ADDR_W-1:0] = first_shd_addr_reg;
      end
      SEL_INJECT: begin
        read_value[KL_INJ_INDEX_LSB+:KL_INJ_INDEX_W] = inj_index_reg;
        read_value[KL_INJ_PENDING_BIT] = inj_pending_reg;
        read_value[KL_INJ_ONLY_A_BIT] = inj_only_a_reg;
        read_value[KL_INJ_ONLY_B_BIT] = inj_only_b_reg;
        read_value[KL_INJ_FIELDS_LSB+:KL_FIELDS_W] = inj_fields_reg;
      end
      SEL_CYCLE: read_value = cycle_reg;
      SEL_CHECK: begin
        read_value[KL_CHECK_A_FIELDS_LSB+:KL_FIELDS_W] = result_a_fields;
        read_value[KL_CHECK_A_ANY_BIT] = result_a_any;
        read_value[KL_CHECK_B_FIELDS_LSB+:KL_FIELDS_W] = ~result_b_fields_n;
        read_value[KL_CHECK_B_ANY_BIT] = ~result_b_any_n;
        read_value[KL_CHECK_ERROR_P_BIT] = error_p_reg;
        read_value[KL_CHECK_ERROR_N_BIT] = error_n_reg;
      end
      default: reg_mapped = 1'b0;
    endcase
  end

  // Zero wait states; data only in the access phase of a mapped read.
  assign s_apb_pready = 1'b1;
  assign s_apb_prdata = (apb_access & ~s_apb_pwrite & reg_mapped) ? read_value : 32'd0;
  assign s_apb_pslverr = apb_access & ~reg_mapped;

  // Detection.
  assign armed = warm_count_reg == WARM_DONE;
  assign warm_count_next = armed ? warm_count_reg : warm_count_reg + 1'b1;
  // Nothing is compared while reset is applied.
  assign compare_on = armed & ~rst;

  assign field_en = {
    ctrl_reg[KL_CTRL_AUX_EN_BIT], {(KL_FIELDS_W - 1) {ctrl_reg[KL_CTRL_MEM_EN_BIT]}}
  };

  // Field of the self-test index, from registered state only.
  always @* begin
    inj_field = {KL_FIELDS_W{1'b0}};
    if (inj_index_reg == INJ_REQ_BIT) inj_field[KL_FIELD_REQ] = 1'b1;
    else if (inj_index_reg <= INJ_ADDR_MSB) inj_field[KL_FIELD_ADDR] = 1'b1;
    else if (inj_index_reg <= INJ_WE_MSB) inj_field[KL_FIELD_WE] = 1'b1;
    else if (inj_index_reg <= INJ_WDATA_MSB) inj_field[KL_FIELD_WDATA] = 1'b1;
    else inj_field[KL_FIELD_AUX] = 1'b1;
  end

  // Each unit inverts the chosen bit unless the other unit alone was chosen.
  assign inj_onehot = {{(CMP_W - 1) {1'b0}}, 1'b1} << inj_index_reg;
  assign inj_mask_a = (inj_pending_reg & ~inj_only_b_reg) ? inj_onehot : {CMP_W{1'b0}};
  assign inj_mask_b = (inj_pending_reg & ~inj_only_a_reg) ? inj_onehot : {CMP_W{1'b0}};

  // The units gate their fields with compare_on; the record and count follow unit A.
  assign real_event = |real_fields_a;
  assign real_event_b = |real_fields_b;
  assign test_either = test_fields_a | test_fields_b;
  assign inj_applied = compare_on & inj_pending_reg & (inj_qualified_a | inj_qualified_b);
  assign inj_event = inj_applied & (|(test_either & inj_field));

  // Cross-check: a result bit equal to its active-low twin is a disagreement. After a
  // self-test of one unit only the disagreement is expected and alarms only with INJ_ERR.
  assign units_disagree = (|(result_a_fields ~^ result_b_fields_n)) |
      (result_a_any ~^ result_b_any_n) | (|(result_a_real ~^ result_b_real_n));
  assign cmp_fault_event = units_disagree & ~rst;
  assign cmp_fault_error = cmp_fault_event & (~inj_single_reg | ctrl_reg[KL_CTRL_INJ_ERR_BIT]);
  assign inj_single_next = inj_applied & (inj_only_a_reg | inj_only_b_reg);

  // Status, count and record: the writes of a cycle act first, then its events.
  assign status_mismatch_kept = status_mismatch_reg &
      ~(wr_status & s_apb_pwdata[KL_STATUS_MISMATCH_BIT]);
  assign status_mismatch_next = status_mismatch_kept | real_event;
  assign status_injected_next = (status_injected_reg &
      ~(wr_status & s_apb_pwdata[KL_STATUS_INJECTED_BIT])) | inj_event;
  assign error_set = real_event | (inj_event & ctrl_reg[KL_CTRL_INJ_ERR_BIT]) | cmp_fault_error;
  assign error_clear = wr_status & s_apb_pwdata[KL_STATUS_ERROR_BIT];
  assign status_error_next = (status_error_reg & ~error_clear) | error_set;
  assign status_cmp_fault_next = (status_cmp_fault_reg &
      ~(wr_status & s_apb_pwdata[KL_STATUS_CMP_FAULT_BIT])) | cmp_fault_event;

  // The pair holds the error state in its own flops: equal rails are an error. Its real
  // events come from unit B, STATUS.ERROR's from unit A, so neither chain silences both.
  // The true rail alternates, so a rail stuck at either value breaks the complement.
  assign pair_error = error_p_reg ~^ error_n_reg;
  assign pair_error_set = real_event_b | (inj_event & ctrl_reg[KL_CTRL_INJ_ERR_BIT]) |
      cmp_fault_error;
  assign pair_error_next = (pair_error & ~error_clear) | pair_error_set;
  assign error_p_next = ~error_p_reg;
  assign error_n_next = pair_error_next ? error_p_next : ~error_p_next;
  assign record_now = real_event & ~status_mismatch_kept;

  assign count_base = wr_count ? {COUNT_W{1'b0}} : count_reg;
  assign count_next = (real_event && count_base != COUNT_MAX) ? count_base + 1'b1 : count_base;

  assign ctrl_next = wr_ctrl ? s_apb_pwdata[KL_CTRL_W-1:0] : ctrl_reg;
  assign cycle_next = cycle_reg + 1'b1;

  // A new write in the applied cycle decides the pending flag for later cycles.
  assign inj_pending_next = wr_inj_accept ? 1'b1 : (wr_inj_cancel | inj_applied) ? 1'b0 :
      inj_pending_reg;
  assign inj_index_next = wr_inj_accept ? wr_inj_index : inj_index_reg;
  assign inj_only_a_next = wr_inj_accept ? wr_inj_only_a : inj_only_a_reg;
  assign inj_only_b_next = wr_inj_accept ? wr_inj_only_b : inj_only_b_reg;
  assign inj_fields_next = inj_applied ? test_either : inj_fields_reg;

  always @(posedge clk) begin
    if (rst) begin
      warm_count_reg <= {WARM_W{1'b0}};
      inj_single_reg <= 1'b0;
      error_p_reg <= KL_ERROR_P_RESET;
      error_n_reg <= KL_ERROR_N_RESET;
      ctrl_reg <= KL_CTRL_RESET;
      status_mismatch_reg <= 1'b0;
      status_injected_reg <= 1'b0;
      status_error_reg <= 1'b0;
      status_cmp_fault_reg <= 1'b0;
      count_reg <= {COUNT_W{1'b0}};
      cycle_reg <= {STAMP_W{1'b0}};
      inj_pending_reg <= 1'b0;
      inj_index_reg <= {KL_INJ_INDEX_W{1'b0}};
      inj_only_a_reg <= 1'b0;
      inj_only_b_reg <= 1'b0;
      inj_fields_reg <= {KL_FIELDS_W{1'b0}};
    end else begin
      warm_count_reg <= warm_count_next;
      inj_single_reg <= inj_single_next;
      error_p_reg <= error_p_next;
      error_n_reg <= error_n_next;
      ctrl_reg <= ctrl_next;
      status_mismatch_reg <= status_mismatch_next;
      status_injected_reg <= status_injected_next;
      status_error_reg <= status_error_next;
      status_cmp_fault_reg <= status_cmp_fault_next;
      count_reg <= count_next;
      cycle_reg <= cycle_next;
      inj_pending_reg <= inj_pending_next;
      inj_index_reg <= inj_index_next;
      inj_only_a_reg <= inj_only_a_next;
      inj_only_b_reg <= inj_only_b_next;
      inj_fields_reg <= inj_fields_next;
    end
  end

  // The record is data: nothing reads it before its first write, and the
  // registers show zero while STATUS.MISMATCH is clear, so it needs no reset.
  always @(posedge clk) begin
    if (record_now) begin
      first_fields_reg <= real_fields_a;
      first_groups_reg[KL_GROUP_MEM] <= |real_fields_a[KL_FIELD_WDATA:KL_FIELD_REQ];
      first_groups_reg[KL_GROUP_AUX] <= real_fields_a[KL_FIELD_AUX];
      first_pri_req_reg <= cmp_pri_req;
      first_shd_req_reg <= cmp_shd_req;
      first_pri_addr_reg <= cmp_pri_addr;
      first_shd_addr_reg <= cmp_shd_addr;
      first_stamp_reg <= cycle_reg;
    end
  end

  // The alarm outputs are unit A's result flops; unit B's checks them.
  assign mismatch = result_a_any;
  assign mismatch_fields = result_a_fields;
  assign lockstep_error = status_error_reg;
  assign lockstep_error_p = error_p_reg;
  assign lockstep_error_n = error_n_reg;

endmodule
