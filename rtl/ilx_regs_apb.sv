// ilx_top's APB4 register map: IDs, parameters, CTRL, status and counters; the
// access rules, interrupt and ECC log registers are the shared core's.
module ilx_regs_apb
  import ilx_pkg::*;
#(
    parameter int unsigned VRF_COUNT        = DEF_VRF_COUNT,
    parameter int unsigned NODE_DEPTH       = DEF_NODE_DEPTH,
    parameter int unsigned RESULT_DEPTH     = DEF_RESULT_DEPTH,
    parameter int unsigned CUT_DEPTH        = DEF_CUT_DEPTH,
    parameter int unsigned RULE_ROWS        = DEF_RULE_ROWS,
    parameter int unsigned RULES_PER_BUCKET = DEF_RULES_PER_BUCKET,
    parameter int unsigned ACL_TABLES       = DEF_ACL_TABLES,
    parameter int unsigned OUT_CREDITS      = DEF_OUT_CREDITS,
    parameter int unsigned ACL_STAGE_DEPTH  = DEF_ACL_STAGE_DEPTH,
    parameter int unsigned SLOT_RATIO_RESET = DEF_SLOT_RATIO
) (
    input logic clk,
    input logic rst_ni,
    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [11:0] paddr_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [31:0] pwdata_i,  // bits above each field are ignored
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [3:0] pstrb_i,
    output logic [31:0] prdata_o,
    output logic pready_o,
    output logic pslverr_o,
    output logic irq_o,
    // control
    output logic [SLOT_RATIO_W-1:0] slot_ratio_o,
    // ECC logs: index 0 corrected, 1 uncorrectable
    output logic ecc_pop_o[2],
    output logic ecc_clear_overflow_o[2],
    output logic ecc_filter_clear_o[2],
    // status
    input logic init_done_i,
    input logic route_busy_i,
    input logic acl_busy_i,
    input logic cmd_empty_i,
    input logic [EPOCH_W-1:0] epoch_i,
    input logic cmd_error_i,
    input ilx_ecc_evt_t ecc_head_i[2],
    input logic ecc_head_damaged_i[2],  // head record unreadable in its log RAM
    input logic [4:0] ecc_count_i[2],
    input logic ecc_overflow_i[2],
    input logic ecc_uncorr_seen_i,
    input logic [31:0] ecc_corr_count_i,
    input logic [31:0] ecc_uncorr_count_i,
    input logic [31:0] key_count_i,
    input logic [31:0] result_count_i,
    input logic [31:0] cmd_count_i,
    input logic [31:0] cpl_count_i,
    input logic [31:0] status_count_i[NUM_STATUS],
    input logic [FREE_WORDS_W-1:0] free_words_i[NUM_POOLS]
);
  // Register byte offsets (the C register header has the same map).
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_VERSION = 12'h004;
  localparam logic [11:0] REG_PARAM_VRF = 12'h008;
  localparam logic [11:0] REG_PARAM_NODE = 12'h00C;
  localparam logic [11:0] REG_PARAM_RESULT = 12'h010;
  localparam logic [11:0] REG_PARAM_ACL = 12'h014;
  localparam logic [11:0] REG_PARAM_ACL_MEM = 12'h018;
  localparam logic [11:0] REG_CTRL = 12'h020;
  localparam logic [11:0] REG_STATUS = 12'h024;
  localparam logic [11:0] REG_EPOCH = 12'h028;
  localparam logic [11:0] REG_KEY_COUNT = 12'h060;
  localparam logic [11:0] REG_RESULT_COUNT = 12'h064;
  localparam logic [11:0] REG_CMD_COUNT = 12'h068;
  localparam logic [11:0] REG_CPL_COUNT = 12'h06C;
  localparam logic [11:0] REG_STATUS_COUNT0 = 12'h080;  // + 4 * status
  localparam logic [11:0] REG_FREE_WORDS0 = 12'h100;  // + 4 * pool

  localparam logic [31:0] ID_VALUE = 32'h494C_5850;  // "ILXP"
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  logic [31:0] rdata;
  logic mapped;
  logic read_only;
  logic bad_value;
  logic ctrl_write;
  logic [SLOT_RATIO_W-1:0] wr_ratio;
  logic [SLOT_RATIO_W-1:0] slot_ratio_q;

  assign wr_ratio = pwdata_i[SLOT_RATIO_W-1:0];

  // Read mux and write checks of this block's addresses.
  always_comb begin
    rdata = '0;
    mapped = 1'b1;
    read_only = 1'b1;
    bad_value = 1'b0;
    case (paddr_i)
      REG_ID: rdata = ID_VALUE;
      REG_VERSION: rdata = VERSION_VALUE;
      REG_PARAM_VRF: rdata = 32'(VRF_COUNT);
      REG_PARAM_NODE: rdata = 32'(NODE_DEPTH);
      REG_PARAM_RESULT: rdata = 32'(RESULT_DEPTH);
      REG_PARAM_ACL:
      rdata = {8'(OUT_CREDITS), 8'(ACL_TABLES), 8'(ACL_STAGE_DEPTH), 8'(RULES_PER_BUCKET)};
      REG_PARAM_ACL_MEM: rdata = {16'(RULE_ROWS), 16'(CUT_DEPTH)};
      REG_CTRL: begin
        rdata = 32'(slot_ratio_q);
        read_only = 1'b0;
        bad_value = (wr_ratio < SLOT_RATIO_W'(MIN_SLOT_RATIO)) ||
            (wr_ratio > SLOT_RATIO_W'(MAX_SLOT_RATIO));
      end
      REG_STATUS: rdata = {28'd0, cmd_empty_i, acl_busy_i, route_busy_i, init_done_i};
      REG_EPOCH: rdata = epoch_i;
      REG_KEY_COUNT: rdata = key_count_i;
      REG_RESULT_COUNT: rdata = result_count_i;
      REG_CMD_COUNT: rdata = cmd_count_i;
      REG_CPL_COUNT: rdata = cpl_count_i;
      default: begin
        // STATUS_COUNT[0..8] at 0x080..0x0A0, FREE_WORDS[0..18] at 0x100..0x148
        if ((paddr_i[11:6] == REG_STATUS_COUNT0[11:6]) && (paddr_i[1:0] == 2'd0) &&
            (32'(paddr_i[5:2]) < NUM_STATUS)) begin
          rdata = status_count_i[paddr_i[5:2]];
        end else if ((paddr_i[11:7] == REG_FREE_WORDS0[11:7]) && (paddr_i[1:0] == 2'd0) &&
                     (32'(paddr_i[6:2]) < NUM_POOLS)) begin
          rdata = 32'(free_words_i[paddr_i[6:2]]);
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  ilx_regs_apb_core u_core (
      .clk                 (clk),
      .rst_ni              (rst_ni),
      .psel_i              (psel_i),
      .penable_i           (penable_i),
      .pwrite_i            (pwrite_i),
      .paddr_i             (paddr_i),
      .pwdata_i            (pwdata_i),
      .pstrb_i             (pstrb_i),
      .prdata_o            (prdata_o),
      .pready_o            (pready_o),
      .pslverr_o           (pslverr_o),
      .irq_o               (irq_o),
      .blk_rdata_i         (rdata),
      .blk_mapped_i        (mapped),
      .blk_read_only_i     (read_only),
      .blk_bad_value_i     (bad_value),
      .blk_write_o         (ctrl_write),
      .cmd_error_i         (cmd_error_i),
      .ecc_uncorr_seen_i   (ecc_uncorr_seen_i),
      .ecc_pop_o           (ecc_pop_o),
      .ecc_clear_overflow_o(ecc_clear_overflow_o),
      .ecc_filter_clear_o  (ecc_filter_clear_o),
      .ecc_head_i          (ecc_head_i),
      .ecc_head_damaged_i  (ecc_head_damaged_i),
      .ecc_count_i         (ecc_count_i),
      .ecc_overflow_i      (ecc_overflow_i),
      .ecc_corr_count_i    (ecc_corr_count_i),
      .ecc_uncorr_count_i  (ecc_uncorr_count_i)
  );

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_ratio_q <= SLOT_RATIO_W'(SLOT_RATIO_RESET);
    end else if (ctrl_write) begin
      slot_ratio_q <= wr_ratio;
    end
  end

  assign slot_ratio_o = slot_ratio_q;
endmodule
