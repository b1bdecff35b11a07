// ilx_ram_1r1w check at one size: every word written, then random same-cycle reads and
// writes against an array model (a read of the word being written returns the old word),
// read data held between reads.
module tb_ram_1r1w_cfg #(
    parameter int unsigned DEPTH        = 64,
    parameter int unsigned WIDTH        = 64,
    parameter int unsigned SEED         = 1,
    parameter bit          MULTI_ROW    = 0,   // the size is chosen to need several macro rows
    parameter bit          ALWAYS_MACRO = 0    // a small array in macros
) (
    input  logic        clk,
    output int unsigned passed_o,
    output int unsigned failed_o,
    output int unsigned macros_o,  // tiles of the choice table (0 for flops)
    output logic        done_o
);
  localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam bit USE_FLOPS = !ALWAYS_MACRO && (DEPTH * WIDTH <= ilx_ram_pkg::FLOP_MAX_BITS);
  localparam int unsigned KIND = ilx_ram_pkg::rf_pick(DEPTH, WIDTH);
  localparam int unsigned ROWS = ilx_ram_pkg::tiles(DEPTH, ilx_ram_pkg::RF_DEPTH[KIND]);
  localparam int unsigned COLS = ilx_ram_pkg::tiles(WIDTH, ilx_ram_pkg::RF_WIDTH[KIND]);

  logic             we;
  logic [   AW-1:0] waddr;
  logic [WIDTH-1:0] wdata;
  logic             re;
  logic [   AW-1:0] raddr;
  logic [WIDTH-1:0] rdata;

  ilx_ram_1r1w #(
      .DEPTH       (DEPTH),
      .WIDTH       (WIDTH),
      .ALWAYS_MACRO(ALWAYS_MACRO)
  ) u_ram (
      .clk    (clk),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  logic [WIDTH-1:0] model[DEPTH];

  localparam int unsigned CHUNKS = (WIDTH + 31) / 32;

  function automatic logic [WIDTH-1:0] random_word();
    logic [32*CHUNKS-1:0] w;
    for (int i = 0; i < int'(CHUNKS); i++) w[32*i+:32] = $urandom;
    return WIDTH'(w);
  endfunction

  initial begin
    int unsigned errors;
    int unsigned reads;
    logic [WIDTH-1:0] expected;
    bit read_done;
    string name;
    errors = 0;
    reads = 0;
    expected = '0;
    read_done = 0;
    name = USE_FLOPS ? "flops" : $sformatf("%0d x %0d macros", ROWS, COLS);
    void'($urandom(SEED));
    macros_o = USE_FLOPS ? 0 : ROWS * COLS;
    passed_o = 0;
    failed_o = 0;
    done_o = 1'b0;
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    @(negedge clk);
    for (int unsigned w = 0; w < DEPTH; w++) begin
      we = 1'b1;
      waddr = AW'(w);
      wdata = random_word();
      model[w] = wdata;
      @(negedge clk);
    end
    we = 1'b0;
    for (int n = 0; n < 8 * DEPTH + 2000; n++) begin
      // the read issued last cycle, or the held word
      if (read_done && rdata !== expected) begin
        errors++;
        if (errors < 5)
          $display(
              "ERROR ram1r1w %0dx%0d: cycle %0d read %h, expected %h",
              DEPTH,
              WIDTH,
              n,
              rdata,
              expected
          );
      end
      re = ($urandom_range(0, 99) < 60);
      we = ($urandom_range(0, 99) < 60);
      raddr = AW'($urandom_range(0, DEPTH - 1));
      // same address in one cycle in ten: the read returns the old word
      waddr = ($urandom_range(0, 9) == 0) ? raddr : AW'($urandom_range(0, DEPTH - 1));
      wdata = random_word();
      if (re) begin
        expected  = model[raddr];
        read_done = 1;
        reads++;
      end
      if (we) model[waddr] = wdata;
      @(negedge clk);
    end
    re = 1'b0;
    we = 1'b0;
    if (MULTI_ROW && (USE_FLOPS || ROWS < 2)) begin
      errors++;
      $display("ERROR ram1r1w %0dx%0d: %s, expected several macro rows", DEPTH, WIDTH, name);
    end
    if (errors == 0) begin
      passed_o = 1;
      $display("PASS ram1r1w %0dx%0d %s, %0d reads", DEPTH, WIDTH, name, reads);
    end else begin
      failed_o = 1;
      $display("FAIL ram1r1w %0dx%0d %s (%0d errors)", DEPTH, WIDTH, name, errors);
    end
    done_o = 1'b1;
  end
endmodule
