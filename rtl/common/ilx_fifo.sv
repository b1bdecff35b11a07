// Synchronous FIFO on a 1R1W RAM (flops when small) with SECDED and optional
// bypass of the RAM when empty. The head sits in a two-entry output buffer
// (output register plus skid) fed by prefetch reads, so pops run at full
// rate. Latency push to pop_valid: 1 cycle through the bypass, 3 through the RAM.
// pop_uncorr_o marks a head word that was uncorrectable in the RAM.
module ilx_fifo
  import ilx_pkg::*;
#(
    parameter  int unsigned WIDTH        = 32,
    parameter  int unsigned DEPTH        = 16,
    parameter  int unsigned RAM_ID       = 0,
    parameter  bit          BYPASS       = 1'b0,
    parameter  bit          ALWAYS_MACRO = 1'b0,              // RAM in macros even when small
    localparam int unsigned CW           = $clog2(DEPTH + 1)
) (
    input  logic                     clk,
    input  logic                     rst_ni,
    input  logic                     push_valid_i,
    output logic                     push_ready_o,
    input  logic         [WIDTH-1:0] push_data_i,
    output logic                     pop_valid_o,
    input  logic                     pop_ready_i,
    output logic         [WIDTH-1:0] pop_data_o,
    output logic                     pop_uncorr_o,
    output logic         [   CW-1:0] count_o,
    output ilx_ecc_evt_t             ecc_evt_o
);
  localparam int unsigned CHECK_W = secded_check_w(WIDTH);
  localparam int unsigned CODE_W = WIDTH + CHECK_W;
  localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic               push_fire;
  logic               pop_fire;
  logic [     CW-1:0] count_q;
  logic [     AW-1:0] wr_ptr_q;
  logic [     AW-1:0] rd_ptr_q;
  logic [     CW-1:0] ram_count_q;  // words in the RAM not yet read
  logic               rd_pending_q;  // read issued last cycle: data at RAM output
  logic [     AW-1:0] rd_addr_q;
  logic [        1:0] buf_count_q;  // output buffer: head_q, then skid_q
  logic [  WIDTH-1:0] head_q;
  logic [  WIDTH-1:0] skid_q;
  logic               head_uncorr_q;
  logic               skid_uncorr_q;
  logic               bypass;
  logic               ram_write;
  logic               ram_read;
  logic [ CODE_W-1:0] wcode;
  logic [ CODE_W-1:0] rcode;
  logic [CHECK_W-1:0] rsyndrome;
  logic [  WIDTH-1:0] rdata_fixed;
  logic               rdata_corr;
  logic               rdata_uncorr;
  logic               buf_in_valid;
  logic [  WIDTH-1:0] buf_in_data;
  logic               buf_in_uncorr;
  logic [        1:0] buf_after_pop;

  assign push_ready_o = (count_q != CW'(DEPTH));
  assign push_fire = push_valid_i && push_ready_o;
  assign pop_valid_o = (buf_count_q != 2'd0);
  assign pop_fire = pop_valid_o && pop_ready_i;
  assign pop_data_o = head_q;
  assign pop_uncorr_o = head_uncorr_q;
  assign count_o = count_q;

  assign buf_after_pop = buf_count_q - 2'(pop_fire);

  // Bypass only when nothing older is in the RAM or on its read port.
  if (BYPASS) begin : g_bypass
    assign bypass = push_fire && (ram_count_q == '0) && !rd_pending_q && (buf_after_pop != 2'd2);
  end else begin : g_no_bypass
    assign bypass = 1'b0;
  end
  assign ram_write = push_fire && !bypass;

  // Prefetch when the buffer can take the word arriving next cycle.
  assign ram_read  = (ram_count_q != '0) && ((buf_after_pop + 2'(rd_pending_q)) < 2'd2);

  ilx_secded_enc #(
      .DATA_W(WIDTH)
  ) u_enc (
      .data_i(push_data_i),
      .code_o(wcode)
  );

  ilx_ram_1r1w #(
      .DEPTH       (DEPTH),
      .WIDTH       (CODE_W),
      .ALWAYS_MACRO(ALWAYS_MACRO)
  ) u_ram (
      .clk    (clk),
      .we_i   (ram_write),
      .waddr_i(wr_ptr_q),
      .wdata_i(wcode),
      .re_i   (ram_read),
      .raddr_i(rd_ptr_q),
      .rdata_o(rcode)
  );

  ilx_secded_syn #(
      .DATA_W(WIDTH)
  ) u_syn (
      .code_i    (rcode),
      .syndrome_o(rsyndrome)
  );

  ilx_secded_cor #(
      .DATA_W(WIDTH)
  ) u_cor (
      .code_i    (rcode),
      .syndrome_i(rsyndrome),
      .data_o    (rdata_fixed),
      .corr_o    (rdata_corr),
      .uncorr_o  (rdata_uncorr)
  );

  // One word enters the buffer per cycle: RAM data, else the bypassed push
  // (bypass requires no read pending).
  assign buf_in_valid  = rd_pending_q || bypass;
  assign buf_in_data   = rd_pending_q ? rdata_fixed : push_data_i;
  assign buf_in_uncorr = rd_pending_q && rdata_uncorr;  // a bypassed push is never marked

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      ram_count_q <= '0;
      rd_pending_q <= 1'b0;
      buf_count_q <= 2'd0;
    end else begin
      if (push_fire != pop_fire) count_q <= push_fire ? count_q + 1'b1 : count_q - 1'b1;
      if (ram_write) wr_ptr_q <= (wr_ptr_q == AW'(DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
      if (ram_read) rd_ptr_q <= (rd_ptr_q == AW'(DEPTH - 1)) ? '0 : rd_ptr_q + 1'b1;
      if (ram_write != ram_read) ram_count_q <= ram_write ? ram_count_q + 1'b1 : ram_count_q - 1'b1;
      rd_pending_q <= ram_read;
      buf_count_q  <= buf_after_pop + 2'(buf_in_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (ram_read) rd_addr_q <= rd_ptr_q;
  end

  // Buffer data: head_q is the oldest word. Not reset: qualified by buf_count_q.
  always_ff @(posedge clk) begin
    if (pop_fire) begin
      if (buf_count_q == 2'd2) head_q <= skid_q;
      else if (buf_in_valid) head_q <= buf_in_data;
    end else if (buf_count_q == 2'd0 && buf_in_valid) begin
      head_q <= buf_in_data;
    end
  end

  always_ff @(posedge clk) begin
    if (buf_in_valid && buf_after_pop == 2'd1) skid_q <= buf_in_data;
  end

  // The uncorrectable marks move with head_q and skid_q.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      head_uncorr_q <= 1'b0;
    end else if (pop_fire) begin
      if (buf_count_q == 2'd2) head_uncorr_q <= skid_uncorr_q;
      else if (buf_in_valid) head_uncorr_q <= buf_in_uncorr;
    end else if (buf_count_q == 2'd0 && buf_in_valid) begin
      head_uncorr_q <= buf_in_uncorr;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_uncorr_q <= 1'b0;
    end else if (buf_in_valid && buf_after_pop == 2'd1) begin
      skid_uncorr_q <= buf_in_uncorr;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_evt_o <= '0;
    end else begin
      ecc_evt_o.valid <= rd_pending_q && (rdata_corr || rdata_uncorr);
      if (rd_pending_q) begin
        ecc_evt_o.uncorr <= rdata_uncorr;
        ecc_evt_o.ram_id <= 6'(RAM_ID);
        ecc_evt_o.addr <= ECC_ADDR_W'(rd_addr_q);
        ecc_evt_o.syndrome <= SYNDROME_W'(rsyndrome);
      end
    end
  end
endmodule
