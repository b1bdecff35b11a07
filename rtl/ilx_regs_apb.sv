// APB4 register file: decode and checks in the setup phase, read data and
// pslverr registered for the access phase; CTRL, interrupt status and enable.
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
  localparam logic [11:0] REG_IRQ_STATUS = 12'h030;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h034;
  localparam logic [11:0] REG_ECC_CORR_COUNT = 12'h040;
  localparam logic [11:0] REG_ECC_UNCORR_COUNT = 12'h044;
  localparam logic [11:0] REG_ECC_CE_STATUS = 12'h048;
  localparam logic [11:0] REG_ECC_CE_HEAD0 = 12'h04C;
  localparam logic [11:0] REG_ECC_CE_HEAD1 = 12'h050;
  localparam logic [11:0] REG_ECC_CE_HEAD2 = 12'h054;
  localparam logic [11:0] REG_ECC_CE_POP = 12'h058;
  localparam logic [11:0] REG_ECC_FILTER_CLEAR = 12'h05C;
  localparam logic [11:0] REG_ECC_UE_STATUS = 12'h0B0;
  localparam logic [11:0] REG_ECC_UE_HEAD0 = 12'h0B4;
  localparam logic [11:0] REG_ECC_UE_HEAD1 = 12'h0B8;
  localparam logic [11:0] REG_ECC_UE_HEAD2 = 12'h0BC;
  localparam logic [11:0] REG_ECC_UE_POP = 12'h0C0;
  localparam logic [11:0] REG_KEY_COUNT = 12'h060;
  localparam logic [11:0] REG_RESULT_COUNT = 12'h064;
  localparam logic [11:0] REG_CMD_COUNT = 12'h068;
  localparam logic [11:0] REG_CPL_COUNT = 12'h06C;
  localparam logic [11:0] REG_STATUS_COUNT0 = 12'h080;  // + 4 * status
  localparam logic [11:0] REG_FREE_WORDS0 = 12'h100;  // + 4 * pool

  localparam logic [31:0] ID_VALUE = 32'h494C_5850;  // "ILXP"
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam int unsigned IRQ_W = 3;
  localparam int unsigned LOG_CE = 0;
  localparam int unsigned LOG_UE = 1;

  typedef enum logic [3:0] {
    WR_NONE,
    WR_CTRL,
    WR_IRQ_STATUS,
    WR_IRQ_ENABLE,
    WR_ECC_CE_STATUS,
    WR_ECC_CE_POP,
    WR_ECC_UE_STATUS,
    WR_ECC_UE_POP,
    WR_ECC_FILTER_CLEAR
  } ilx_regs_wr_sel_e;

  // ECC log register views: STATUS, HEAD0, HEAD1, HEAD2 of each log.
  logic [31:0] ecc_status_view[2];
  logic [31:0] ecc_head0_view [2];
  logic [31:0] ecc_head1_view [2];
  logic [31:0] ecc_head2_view [2];

  for (genvar g = 0; g < 2; g++) begin : g_log_view
    assign ecc_status_view[g] = {23'd0, ecc_overflow_i[g], 3'd0, ecc_count_i[g]};
    assign ecc_head0_view[g] = {
      ecc_head_i[g].valid,
      ecc_head_i[g].uncorr,
      ecc_head_i[g].ram_id,
      ecc_head_damaged_i[g],
      13'd0,
      ecc_head_i[g].syndrome
    };
    assign ecc_head1_view[g] = 32'(ecc_head_i[g].addr);
    assign ecc_head2_view[g] = {
      ecc_head_i[g].ctx_valid, 18'd0, ecc_head_i[g].ctx.af, ecc_head_i[g].ctx.vrf
    };
  end

  logic setup;
  logic access;
  logic [31:0] rdata;
  logic mapped;
  logic read_only;
  logic write_only;
  logic bad_value;
  logic access_error;
  ilx_regs_wr_sel_e wr_sel;
  logic [SLOT_RATIO_W-1:0] wr_ratio;
  logic [31:0] rdata_q;
  logic error_q;
  ilx_regs_wr_sel_e wr_sel_q;
  logic write_ok;
  logic [SLOT_RATIO_W-1:0] slot_ratio_q;
  logic [IRQ_W-1:0] irq_enable_q;
  logic uncorr_seen_q;
  logic cmd_error_seen_q;
  logic [IRQ_W-1:0] irq_status;
  logic irq_q;

  assign setup = psel_i & !penable_i;
  assign access = psel_i & penable_i;
  assign irq_status = {
    cmd_error_seen_q, uncorr_seen_q, ecc_head_i[LOG_CE].valid | ecc_head_i[LOG_UE].valid
  };
  assign wr_ratio = pwdata_i[SLOT_RATIO_W-1:0];

  // Read mux and access checks, from the address held through both phases.
  always_comb begin
    rdata = '0;
    mapped = 1'b1;
    read_only = 1'b1;
    write_only = 1'b0;
    bad_value = 1'b0;
    wr_sel = WR_NONE;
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
        wr_sel = WR_CTRL;
        bad_value = (wr_ratio < SLOT_RATIO_W'(MIN_SLOT_RATIO)) ||
            (wr_ratio > SLOT_RATIO_W'(MAX_SLOT_RATIO));
      end
      REG_STATUS: rdata = {28'd0, cmd_empty_i, acl_busy_i, route_busy_i, init_done_i};
      REG_EPOCH: rdata = epoch_i;
      REG_IRQ_STATUS: begin
        rdata = 32'(irq_status);
        read_only = 1'b0;
        wr_sel = WR_IRQ_STATUS;
      end
      REG_IRQ_ENABLE: begin
        rdata = 32'(irq_enable_q);
        read_only = 1'b0;
        wr_sel = WR_IRQ_ENABLE;
      end
      REG_ECC_CORR_COUNT: rdata = ecc_corr_count_i;
      REG_ECC_UNCORR_COUNT: rdata = ecc_uncorr_count_i;
      REG_ECC_CE_STATUS: begin
        rdata = ecc_status_view[LOG_CE];
        read_only = 1'b0;
        wr_sel = WR_ECC_CE_STATUS;
      end
      REG_ECC_CE_HEAD0: rdata = ecc_head0_view[LOG_CE];
      REG_ECC_CE_HEAD1: rdata = ecc_head1_view[LOG_CE];
      REG_ECC_CE_HEAD2: rdata = ecc_head2_view[LOG_CE];
      REG_ECC_CE_POP: begin
        read_only = 1'b0;
        write_only = 1'b1;
        wr_sel = WR_ECC_CE_POP;
      end
      REG_ECC_FILTER_CLEAR: begin
        read_only = 1'b0;
        write_only = 1'b1;
        wr_sel = WR_ECC_FILTER_CLEAR;
      end
      REG_ECC_UE_STATUS: begin
        rdata = ecc_status_view[LOG_UE];
        read_only = 1'b0;
        wr_sel = WR_ECC_UE_STATUS;
      end
      REG_ECC_UE_HEAD0: rdata = ecc_head0_view[LOG_UE];
      REG_ECC_UE_HEAD1: rdata = ecc_head1_view[LOG_UE];
      REG_ECC_UE_HEAD2: rdata = ecc_head2_view[LOG_UE];
      REG_ECC_UE_POP: begin
        read_only = 1'b0;
        write_only = 1'b1;
        wr_sel = WR_ECC_UE_POP;
      end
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

  assign access_error = !mapped ||
      (pwrite_i ? (read_only || (pstrb_i != 4'hF) || bad_value) : write_only);

  // Capture in the setup phase; pready is always high, so the access phase
  // is the next cycle.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q  <= '0;
      error_q  <= 1'b0;
      wr_sel_q <= WR_NONE;
    end else if (setup) begin
      rdata_q  <= pwrite_i ? '0 : rdata;
      error_q  <= access_error;
      wr_sel_q <= pwrite_i ? wr_sel : WR_NONE;
    end
  end

  assign write_ok = access & pwrite_i & !error_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_ratio_q <= SLOT_RATIO_W'(SLOT_RATIO_RESET);
    end else if (write_ok && (wr_sel_q == WR_CTRL)) begin
      slot_ratio_q <= wr_ratio;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q <= '0;
    end else if (write_ok && (wr_sel_q == WR_IRQ_ENABLE)) begin
      irq_enable_q <= pwdata_i[IRQ_W-1:0];
    end
  end

  // Sticky interrupt causes: a new event wins over a clear in the same cycle.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      uncorr_seen_q <= 1'b0;
    end else if (ecc_uncorr_seen_i) begin
      uncorr_seen_q <= 1'b1;
    end else if (write_ok && (wr_sel_q == WR_IRQ_STATUS) && pwdata_i[1]) begin
      uncorr_seen_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_error_seen_q <= 1'b0;
    end else if (cmd_error_i) begin
      cmd_error_seen_q <= 1'b1;
    end else if (write_ok && (wr_sel_q == WR_IRQ_STATUS) && pwdata_i[2]) begin
      cmd_error_seen_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status & irq_enable_q);
    end
  end

  assign ecc_pop_o[LOG_CE] = write_ok && (wr_sel_q == WR_ECC_CE_POP);
  assign ecc_pop_o[LOG_UE] = write_ok && (wr_sel_q == WR_ECC_UE_POP);
  assign ecc_clear_overflow_o[LOG_CE] = write_ok && (wr_sel_q == WR_ECC_CE_STATUS) && pwdata_i[8];
  assign ecc_clear_overflow_o[LOG_UE] = write_ok && (wr_sel_q == WR_ECC_UE_STATUS) && pwdata_i[8];
  assign ecc_filter_clear_o[LOG_CE] = write_ok && (wr_sel_q == WR_ECC_FILTER_CLEAR) && pwdata_i[0];
  assign ecc_filter_clear_o[LOG_UE] = write_ok && (wr_sel_q == WR_ECC_FILTER_CLEAR) && pwdata_i[1];
  assign slot_ratio_o = slot_ratio_q;
  assign prdata_o = rdata_q;
  assign pready_o = 1'b1;
  assign pslverr_o = access & error_q;
  assign irq_o = irq_q;
endmodule
