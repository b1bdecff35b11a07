// Single-port table RAM with SECDED: encodes on write; a read returns the raw
// codeword and its syndrome in the next cycle (correct with ilx_secded_cor).
// Flops up to ilx_ram_pkg::FLOP_MAX_BITS, else a rows x cols tiling of one
// fakeram7 macro kind: word a in row a / MACRO_DEPTH, code bit i in column
// i / MACRO_WIDTH; macro instance g_tile_row[r].g_tile_col[c].g_macro.u_macro.
module ilx_ram_sp_ecc
  import ilx_pkg::*;
#(
    parameter  int unsigned DEPTH   = 1024,
    parameter  int unsigned DATA_W  = 64,
    localparam int unsigned CHECK_W = secded_check_w(DATA_W),
    localparam int unsigned CODE_W  = DATA_W + CHECK_W,
    localparam int unsigned AW      = $clog2(DEPTH)
) (
    input  logic               clk,
    input  logic               ce_i,
    input  logic               we_i,
    input  logic [     AW-1:0] addr_i,
    input  logic [ DATA_W-1:0] wdata_i,
    output logic [ CODE_W-1:0] rcode_o,
    output logic [CHECK_W-1:0] rsyndrome_o
);
  localparam bit USE_FLOPS = DEPTH * CODE_W <= ilx_ram_pkg::FLOP_MAX_BITS;
  localparam int unsigned KIND = ilx_ram_pkg::sp_pick(DEPTH, CODE_W);
  localparam int unsigned MACRO_DEPTH = ilx_ram_pkg::SP_DEPTH[KIND];
  localparam int unsigned MACRO_WIDTH = ilx_ram_pkg::SP_WIDTH[KIND];
  localparam int unsigned MACRO_AW = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = ilx_ram_pkg::tiles(DEPTH, MACRO_DEPTH);
  localparam int unsigned COLS = ilx_ram_pkg::tiles(CODE_W, MACRO_WIDTH);
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned TILE_W = COLS * MACRO_WIDTH;

  logic [CODE_W-1:0] wcode;

  ilx_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data_i(wdata_i),
      .code_o(wcode)
  );

  if (USE_FLOPS) begin : g_flops
    logic [CODE_W-1:0] mem_q[DEPTH];  // RAM array: no reset
    logic [CODE_W-1:0] rcode_q;

    always_ff @(posedge clk) begin
      if (ce_i && we_i) mem_q[addr_i] <= wcode;
    end

    always_ff @(posedge clk) begin
      if (ce_i && !we_i) rcode_q <= mem_q[addr_i];
    end

    assign rcode_o = rcode_q;
  end else begin : g_macros
    logic [   ROW_W-1:0] addr_row;
    logic [MACRO_AW-1:0] addr_macro;
    logic [  TILE_W-1:0] wtile;
    logic [  TILE_W-1:0] rtile                                                   [ROWS];
    logic [   ROW_W-1:0] rd_row_q;  // read mux select, aligned with macro rd_out

    if (ROWS > 1) begin : g_row_addr
      assign addr_row = ROW_W'(addr_i >> MACRO_AW);
    end else begin : g_one_row
      assign addr_row = '0;
    end
    assign addr_macro = MACRO_AW'(addr_i);
    assign wtile = TILE_W'(wcode);  // unused macro bits written 0

    always_ff @(posedge clk) begin
      if (ce_i && !we_i) rd_row_q <= addr_row;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_tile_row
      logic row_ce;
      assign row_ce = ce_i && (addr_row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_tile_col
        logic [MACRO_WIDTH-1:0] macro_wd;
        logic [MACRO_WIDTH-1:0] macro_rd;
        assign macro_wd = wtile[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign rtile[r][c*MACRO_WIDTH+:MACRO_WIDTH] = macro_rd;

        if (KIND == ilx_ram_pkg::SP_64X21) begin : g_macro
          fakeram7_64x21 u_macro (
              .rd_out (macro_rd),
              .addr_in(addr_macro),
              .we_in  (we_i),
              .wd_in  (macro_wd),
              .clk    (clk),
              .ce_in  (row_ce)
          );
        end else if (KIND == ilx_ram_pkg::SP_64X25) begin : g_macro
          fakeram7_64x25 u_macro (
              .rd_out (macro_rd),
              .addr_in(addr_macro),
              .we_in  (we_i),
              .wd_in  (macro_wd),
              .clk    (clk),
              .ce_in  (row_ce)
          );
        end else if (KIND == ilx_ram_pkg::SP_64X28) begin : g_macro
          fakeram7_64x28 u_macro (
              .rd_out (macro_rd),
              .addr_in(addr_macro),
              .we_in  (we_i),
              .wd_in  (macro_wd),
              .clk    (clk),
              .ce_in  (row_ce)
          );
        end else if (KIND == ilx_ram_pkg::SP_64X256) begin : g_macro
          fakeram7_64x256 u_macro (
              .rd_out (macro_rd),
              .addr_in(addr_macro),
              .we_in  (we_i),
              .wd_in  (macro_wd),
              .clk    (clk),
              .ce_in  (row_ce)
          );
        end else if (KIND == ilx_ram_pkg::SP_128X64) begin : g_macro
          fakeram7_128x64 u_macro (
              .rd_out (macro_rd),
              .addr_in(addr_macro),
              .we_in  (we_i),
              .wd_in  (macro_wd),
              .clk    (clk),
              .ce_in  (row_ce)
          );
        end else if (KIND == ilx_ram_pkg::SP_256X32) begin : g_macro
          fakeram7_256x32 u_macro (
              .rd_out (macro_rd),
              .addr_in(addr_macro),
              .we_in  (we_i),
              .wd_in  (macro_wd),
              .clk    (clk),
              .ce_in  (row_ce)
          );
        end else if (KIND == ilx_ram_pkg::SP_256X34) begin : g_macro
          fakeram7_256x34 u_macro (
              .rd_out (macro_rd),
              .addr_in(addr_macro),
              .we_in  (we_i),
              .wd_in  (macro_wd),
              .clk    (clk),
              .ce_in  (row_ce)
          );
        end else if (KIND == ilx_ram_pkg::SP_256X256) begin : g_macro
          fakeram7_256x256 u_macro (
              .rd_out (macro_rd),
              .addr_in(addr_macro),
              .we_in  (we_i),
              .wd_in  (macro_wd),
              .clk    (clk),
              .ce_in  (row_ce)
          );
        end else begin : g_macro
          fakeram7_2048x39 u_macro (
              .rd_out (macro_rd),
              .addr_in(addr_macro),
              .we_in  (we_i),
              .wd_in  (macro_wd),
              .clk    (clk),
              .ce_in  (row_ce)
          );
        end
      end
    end

    assign rcode_o = CODE_W'(rtile[rd_row_q]);
  end

  ilx_secded_syn #(
      .DATA_W(DATA_W)
  ) u_syn (
      .code_i    (rcode_o),
      .syndrome_o(rsyndrome_o)
  );
endmodule
