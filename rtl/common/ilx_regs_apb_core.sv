// APB4 slave core shared by both blocks: access checks in the setup phase, read data
// and pslverr registered for the access phase, the interrupt and ECC log registers at
// their common addresses; the block's own map decodes every other address.
module ilx_regs_apb_core
  import ilx_pkg::*;
(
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
    // the block's map at paddr_i (not consulted at the common addresses); its one
    // writable register is its control register
    input logic [31:0] blk_rdata_i,
    input logic blk_mapped_i,
    input logic blk_read_only_i,
    input logic blk_bad_value_i,  // refused write value (pslverr)
    output logic blk_write_o,  // access phase of an accepted write to the block's map
    // interrupt causes
    input logic cmd_error_i,
    input logic ecc_uncorr_seen_i,
    // ECC logs: index 0 corrected, 1 uncorrectable
    output logic ecc_pop_o[2],
    output logic ecc_clear_overflow_o[2],
    output logic ecc_filter_clear_o[2],
    input ilx_ecc_evt_t ecc_head_i[2],
    input logic ecc_head_damaged_i[2],  // head record unreadable in its log RAM
    input logic [4:0] ecc_count_i[2],
    input logic ecc_overflow_i[2],
    input logic [31:0] ecc_corr_count_i,
    input logic [31:0] ecc_uncorr_count_i
);
  // Common register byte offsets (both C register headers have them).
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

  localparam int unsigned IRQ_W = 3;
  localparam int unsigned LOG_CE = 0;
  localparam int unsigned LOG_UE = 1;

  typedef enum logic [3:0] {
    WR_NONE,
    WR_BLOCK,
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
  logic [31:0] rdata_q;
  logic error_q;
  ilx_regs_wr_sel_e wr_sel_q;
  logic write_ok;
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

  // Read mux and access checks, from the address held through both phases.
  always_comb begin
    rdata = '0;
    mapped = 1'b1;
    read_only = 1'b1;
    write_only = 1'b0;
    bad_value = 1'b0;
    wr_sel = WR_NONE;
    case (paddr_i)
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
      default: begin
        rdata = blk_rdata_i;
        mapped = blk_mapped_i;
        read_only = blk_read_only_i;
        bad_value = blk_bad_value_i;
        wr_sel = blk_read_only_i ? WR_NONE : WR_BLOCK;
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

  assign blk_write_o = write_ok && (wr_sel_q == WR_BLOCK);
  assign ecc_pop_o[LOG_CE] = write_ok && (wr_sel_q == WR_ECC_CE_POP);
  assign ecc_pop_o[LOG_UE] = write_ok && (wr_sel_q == WR_ECC_UE_POP);
  assign ecc_clear_overflow_o[LOG_CE] = write_ok && (wr_sel_q == WR_ECC_CE_STATUS) && pwdata_i[8];
  assign ecc_clear_overflow_o[LOG_UE] = write_ok && (wr_sel_q == WR_ECC_UE_STATUS) && pwdata_i[8];
  assign ecc_filter_clear_o[LOG_CE] = write_ok && (wr_sel_q == WR_ECC_FILTER_CLEAR) && pwdata_i[0];
  assign ecc_filter_clear_o[LOG_UE] = write_ok && (wr_sel_q == WR_ECC_FILTER_CLEAR) && pwdata_i[1];
  assign prdata_o = rdata_q;
  assign pready_o = 1'b1;
  assign pslverr_o = access & error_q;
  assign irq_o = irq_q;
endmodule
