// One-read, one-write RAM for FIFOs; read data valid the cycle after re_i and
// held otherwise. Flops up to ilx_ram_pkg::FLOP_MAX_BITS unless ALWAYS_MACRO, else
// a rows x cols tiling of one fakeregfile kind (rclk and wclk both on clk), macro
// instance g_tile_row[r].g_tile_col[c].g_macro.u_macro. A read of the word written
// in the same cycle returns the old word.
module ilx_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    parameter bit ALWAYS_MACRO = 1'b0,  // macros even for a small array
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             we_i,
    input  logic [   AW-1:0] waddr_i,
    input  logic [WIDTH-1:0] wdata_i,
    input  logic             re_i,
    input  logic [   AW-1:0] raddr_i,
    output logic [WIDTH-1:0] rdata_o
);
  localparam bit USE_FLOPS = !ALWAYS_MACRO && (DEPTH * WIDTH <= ilx_ram_pkg::FLOP_MAX_BITS);
  localparam int unsigned KIND = ilx_ram_pkg::rf_pick(DEPTH, WIDTH);
  localparam int unsigned MACRO_DEPTH = ilx_ram_pkg::RF_DEPTH[KIND];
  localparam int unsigned MACRO_WIDTH = ilx_ram_pkg::RF_WIDTH[KIND];
  localparam int unsigned MACRO_AW = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = ilx_ram_pkg::tiles(DEPTH, MACRO_DEPTH);
  localparam int unsigned COLS = ilx_ram_pkg::tiles(WIDTH, MACRO_WIDTH);
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned TILE_W = COLS * MACRO_WIDTH;

  if (USE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];  // RAM array: no reset
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (we_i) mem_q[waddr_i] <= wdata_i;
    end

    always_ff @(posedge clk) begin
      if (re_i) rdata_q <= mem_q[raddr_i];
    end

    assign rdata_o = rdata_q;
  end else begin : g_macros
    logic [   ROW_W-1:0] waddr_row;
    logic [   ROW_W-1:0] raddr_row;
    logic [MACRO_AW-1:0] waddr_macro;
    logic [MACRO_AW-1:0] raddr_macro;
    logic [  TILE_W-1:0] wtile;
    logic [  TILE_W-1:0] rtile                                                [ROWS];
    logic [   ROW_W-1:0] rd_row_q;  // read mux select, aligned with rdata_out

    if (ROWS > 1) begin : g_row_addr
      assign waddr_row = ROW_W'(waddr_i >> MACRO_AW);
      assign raddr_row = ROW_W'(raddr_i >> MACRO_AW);
    end else begin : g_one_row
      assign waddr_row = '0;
      assign raddr_row = '0;
    end
    assign waddr_macro = MACRO_AW'(waddr_i);
    assign raddr_macro = MACRO_AW'(raddr_i);
    assign wtile = TILE_W'(wdata_i);  // unused macro bits written 0

    always_ff @(posedge clk) begin
      if (re_i) rd_row_q <= raddr_row;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_tile_row
      logic row_we;
      logic row_re;
      assign row_we = we_i && (waddr_row == ROW_W'(r));
      assign row_re = re_i && (raddr_row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_tile_col
        logic [MACRO_WIDTH-1:0] macro_wd;
        logic [MACRO_WIDTH-1:0] macro_rd;
        assign macro_wd = wtile[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign rtile[r][c*MACRO_WIDTH+:MACRO_WIDTH] = macro_rd;

        if (KIND == ilx_ram_pkg::RF_32X46) begin : g_macro
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .rdata_out(macro_rd),
              .ren_in   (row_re),
              .raddr_in (raddr_macro),
              .wen_in   (row_we),
              .waddr_in (waddr_macro),
              .wdata_in (macro_wd),
              .wmask_in ('1)
          );
        end else if (KIND == ilx_ram_pkg::RF_64X64) begin : g_macro
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .rdata_out(macro_rd),
              .ren_in   (row_re),
              .raddr_in (raddr_macro),
              .wen_in   (row_we),
              .waddr_in (waddr_macro),
              .wdata_in (macro_wd),
              .wmask_in ('1)
          );
        end else begin : g_macro
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .rdata_out(macro_rd),
              .ren_in   (row_re),
              .raddr_in (raddr_macro),
              .wen_in   (row_we),
              .waddr_in (waddr_macro),
              .wdata_in (macro_wd),
              .wmask_in ('1)
          );
        end
      end
    end

    assign rdata_o = WIDTH'(rtile[rd_row_q]);
  end
endmodule
