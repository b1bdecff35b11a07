// Exact-match block's APB4 register map: IDs, parameters, CONTROL, status, counters,
// entries and seeds; the access rules, interrupt and ECC log registers are the shared core's.
module ilx_em_regs_apb
  import ilx_pkg::*;
  import ilx_em_pkg::*;
#(
    parameter int unsigned EM_ROWS          = EM_DEF_ROWS,
    parameter int unsigned EM_SEARCH        = EM_DEF_SEARCH,
    parameter int unsigned OUT_CREDITS      = EM_DEF_OUT_CREDITS,
    parameter int unsigned SLOT_RATIO_RESET = EM_DEF_SLOT_RATIO
) (
    input logic clk,
    input logic rst_ni,
    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [11:0] paddr_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [31:0] pwdata_i,  // bits outside CONTROL's fields are ignored
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [3:0] pstrb_i,
    output logic [31:0] prdata_o,
    output logic pready_o,
    output logic pslverr_o,
    output logic irq_o,
    // control
    output logic [SLOT_RATIO_W-1:0] slot_ratio_o,
    output logic phase_ext_o,
    // ECC logs: index 0 corrected, 1 uncorrectable
    output logic ecc_pop_o[2],
    output logic ecc_clear_overflow_o[2],
    output logic ecc_filter_clear_o[2],
    // status
    input logic init_done_i,
    input logic busy_i,
    input logic filter_active_i,
    input logic cmd_empty_i,
    input logic [EPOCH_W-1:0] epoch_i,
    input logic cmd_error_i,
    input ilx_ecc_evt_t ecc_head_i[2],
    input logic ecc_head_damaged_i[2],
    input logic [4:0] ecc_count_i[2],
    input logic ecc_overflow_i[2],
    input logic ecc_uncorr_seen_i,
    input logic [31:0] ecc_corr_count_i,
    input logic [31:0] ecc_uncorr_count_i,
    input logic [31:0] key_count_i,
    input logic [31:0] result_count_i,
    input logic [31:0] cmd_count_i,
    input logic [31:0] cpl_count_i,
    input logic [31:0] hit_count_i,
    input logic [31:0] lookup_err_count_i,
    input logic [31:0] status_count_i[EM_NUM_STATUS],
    input logic [EM_COUNT_W-1:0] entries_i[EM_NUM_KINDS],
    input logic [EM_SEED_W-1:0] seed_i[EM_DEF_WAYS]
);
  // Register byte offsets (sw/ilx_em_regs.h has the same map).
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_VERSION = 12'h004;
  localparam logic [11:0] REG_PARAM_ROWS = 12'h008;
  localparam logic [11:0] REG_PARAM_EM = 12'h00C;
  localparam logic [11:0] REG_CONTROL = 12'h020;
  localparam logic [11:0] REG_STATUS = 12'h024;
  localparam logic [11:0] REG_EPOCH = 12'h028;
  localparam logic [11:0] REG_KEY_COUNT = 12'h060;
  localparam logic [11:0] REG_RESULT_COUNT = 12'h064;
  localparam logic [11:0] REG_CMD_COUNT = 12'h068;
  localparam logic [11:0] REG_CPL_COUNT = 12'h06C;
  localparam logic [11:0] REG_HIT_COUNT = 12'h070;
  localparam logic [11:0] REG_LOOKUP_ERR_COUNT = 12'h074;
  localparam logic [11:0] REG_STATUS_COUNT0 = 12'h080;  // + 4 * status
  localparam logic [11:0] REG_ENTRIES0 = 12'h100;  // + 4 * kind
  localparam logic [11:0] REG_SEED0 = 12'h120;  // + 8 * way: LO, then HI
  localparam logic [11:0] REG_SEED_END = REG_SEED0 + 12'(8 * EM_DEF_WAYS);

  localparam logic [31:0] ID_VALUE = 32'h494C_5845;  // "ILXE"
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam int unsigned PHASE_EXT_BIT = 16;

  logic [31:0] rdata;
  logic mapped;
  logic read_only;
  logic bad_value;
  logic control_write;
  logic [SLOT_RATIO_W-1:0] wr_ratio;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [11:0] seed_offset;  // way and word bits only
  /* verilator lint_on UNUSEDSIGNAL */
  logic [EM_SEED_W-1:0] seed_word;
  logic [SLOT_RATIO_W-1:0] slot_ratio_q;
  logic phase_ext_q;

  assign wr_ratio = pwdata_i[SLOT_RATIO_W-1:0];
  assign seed_offset = paddr_i - REG_SEED0;

  // Read mux and write checks of this block's addresses.
  always_comb begin
    rdata = '0;
    mapped = 1'b1;
    read_only = 1'b1;
    bad_value = 1'b0;
    seed_word = '0;
    case (paddr_i)
      REG_ID: rdata = ID_VALUE;
      REG_VERSION: rdata = VERSION_VALUE;
      REG_PARAM_ROWS: rdata = 32'(EM_ROWS);
      REG_PARAM_EM: rdata = {7'd0, 9'(EM_SEARCH), 8'(OUT_CREDITS), 8'(EM_DEF_WAYS)};
      REG_CONTROL: begin
        rdata = 32'(slot_ratio_q);
        rdata[PHASE_EXT_BIT] = phase_ext_q;
        read_only = 1'b0;
        bad_value = (wr_ratio < SLOT_RATIO_W'(MIN_SLOT_RATIO)) ||
            (wr_ratio > SLOT_RATIO_W'(MAX_SLOT_RATIO));
      end
      REG_STATUS: rdata = {28'd0, cmd_empty_i, filter_active_i, busy_i, init_done_i};
      REG_EPOCH: rdata = epoch_i;
      REG_KEY_COUNT: rdata = key_count_i;
      REG_RESULT_COUNT: rdata = result_count_i;
      REG_CMD_COUNT: rdata = cmd_count_i;
      REG_CPL_COUNT: rdata = cpl_count_i;
      REG_HIT_COUNT: rdata = hit_count_i;
      REG_LOOKUP_ERR_COUNT: rdata = lookup_err_count_i;
      default: begin
        // STATUS_COUNT[0..7] at 0x080..0x09C, ENTRIES[0..2] at 0x100..0x108,
        // SEED_LO/HI[0..4] at 0x120..0x144
        if ((paddr_i[11:5] == REG_STATUS_COUNT0[11:5]) && (paddr_i[1:0] == 2'd0)) begin
          rdata = status_count_i[paddr_i[4:2]];
        end else if ((paddr_i[11:4] == REG_ENTRIES0[11:4]) && (paddr_i[1:0] == 2'd0) &&
                     (32'(paddr_i[3:2]) < EM_NUM_KINDS)) begin
          rdata = 32'(entries_i[paddr_i[3:2]]);
        end else if ((paddr_i >= REG_SEED0) && (paddr_i < REG_SEED_END) &&
                     (paddr_i[1:0] == 2'd0)) begin
          seed_word = seed_i[seed_offset[5:3]];
          rdata = seed_offset[2] ? seed_word[63:32] : seed_word[31:0];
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
      .blk_write_o         (control_write),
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
      phase_ext_q  <= 1'b0;
    end else if (control_write) begin
      slot_ratio_q <= wr_ratio;
      phase_ext_q  <= pwdata_i[PHASE_EXT_BIT];
    end
  end

  assign slot_ratio_o = slot_ratio_q;
  assign phase_ext_o  = phase_ext_q;
endmodule
