// ilx_ram_sp_ecc and ilx_ram_1r1w unit test over flop and macro sizes; fault package checks.
module tb_ram;
  localparam int unsigned NUM_CFGS = 8;

  logic        clk = 1'b0;
  int unsigned passed     [NUM_CFGS];
  int unsigned failed     [NUM_CFGS];
  logic        done       [NUM_CFGS];
  // ilx_ram_1r1w (FIFO storage): two multi-row tilings, the FIFO shapes, flops, and
  // small arrays held in macros (the completion FIFO, an ECC log), shallower than the macro
  localparam int unsigned NUM_1R1W = 7;
  localparam int unsigned DEPTH_1R1W[NUM_1R1W] = '{300, 200, 16, 48, 16, 16, 16};
  localparam int unsigned WIDTH_1R1W[NUM_1R1W] = '{40, 130, 266, 92, 104, 96, 54};
  localparam bit MULTI_1R1W[NUM_1R1W] = '{1, 1, 0, 0, 0, 0, 0};
  localparam bit MACRO_1R1W[NUM_1R1W] = '{0, 0, 0, 0, 0, 1, 1};
  int unsigned passed_1r1w[NUM_1R1W];
  int unsigned failed_1r1w[NUM_1R1W];
  int unsigned macros_1r1w[NUM_1R1W];
  logic        done_1r1w  [NUM_1R1W];

  always #5 clk = ~clk;

  for (genvar g = 0; g < NUM_1R1W; g++) begin : g_1r1w
    tb_ram_1r1w_cfg #(
        .DEPTH       (DEPTH_1R1W[g]),
        .WIDTH       (WIDTH_1R1W[g]),
        .SEED        (40 + g),
        .MULTI_ROW   (MULTI_1R1W[g]),
        .ALWAYS_MACRO(MACRO_1R1W[g])
    ) u_cfg (
        .clk     (clk),
        .passed_o(passed_1r1w[g]),
        .failed_o(failed_1r1w[g]),
        .macros_o(macros_1r1w[g]),
        .done_o  (done_1r1w[g])
    );
  end

  // Expected tilings from the choice table in ilx_ram_pkg.
  tb_ram_cfg #(
      .DEPTH (64),
      .DATA_W(36),
      .MACROS(0),
      .SEED  (21)
  ) u_c0 (
      .clk(clk),
      .passed_o(passed[0]),
      .failed_o(failed[0]),
      .done_o(done[0])
  );
  tb_ram_cfg #(
      .DEPTH (8192),
      .DATA_W(36),
      .MACROS(8),
      .SEED  (22)
  ) u_c1 (  // 2048x39, 4 x 2
      .clk(clk),
      .passed_o(passed[1]),
      .failed_o(failed[1]),
      .done_o(done[1])
  );
  tb_ram_cfg #(
      .DEPTH (1024),
      .DATA_W(357),
      .MACROS(8),
      .SEED  (23)
  ) u_c2 (  // 256x256, 4 x 2
      .clk(clk),
      .passed_o(passed[2]),
      .failed_o(failed[2]),
      .done_o(done[2])
  );
  tb_ram_cfg #(
      .DEPTH (4096),
      .DATA_W(40),
      .MACROS(4),
      .SEED  (24)
  ) u_c3 (  // 2048x39, 2 x 2
      .clk(clk),
      .passed_o(passed[3]),
      .failed_o(failed[3]),
      .done_o(done[3])
  );
  tb_ram_cfg #(
      .DEPTH (1024),
      .DATA_W(231),
      .MACROS(4),
      .SEED  (25)
  ) u_c4 (  // 256x256, 4 x 1
      .clk(clk),
      .passed_o(passed[4]),
      .failed_o(failed[4]),
      .done_o(done[4])
  );
  tb_ram_cfg #(
      .DEPTH (128),
      .DATA_W(36),
      .MACROS(1),
      .SEED  (26)
  ) u_c5 (  // 128x64, 1 x 1
      .clk(clk),
      .passed_o(passed[5]),
      .failed_o(failed[5]),
      .done_o(done[5])
  );
  // Node banks of three and six quarters: row counts that are not a power of two.
  tb_ram_cfg #(
      .DEPTH (768),
      .DATA_W(231),
      .MACROS(3),
      .SEED  (27)
  ) u_c6 (  // 256x256, 3 x 1
      .clk(clk),
      .passed_o(passed[6]),
      .failed_o(failed[6]),
      .done_o(done[6])
  );
  tb_ram_cfg #(
      .DEPTH (12288),
      .DATA_W(231),
      .MACROS(48),
      .SEED  (28)
  ) u_c7 (  // 256x256, 48 x 1
      .clk(clk),
      .passed_o(passed[7]),
      .failed_o(failed[7]),
      .done_o(done[7])
  );

  initial begin
    int unsigned total_passed;
    int unsigned total_failed;
    int unsigned macros_expected;
    #20;
    wait (done.and() && done_1r1w.and());
    total_passed = 0;
    total_failed = 0;
    macros_expected = 76;  // the single-port configurations
    for (int unsigned g = 0; g < NUM_CFGS; g++) begin
      total_passed += passed[g];
      total_failed += failed[g];
    end
    for (int unsigned g = 0; g < NUM_1R1W; g++) begin
      total_passed += passed_1r1w[g];
      total_failed += failed_1r1w[g];
      macros_expected += macros_1r1w[g];
    end
    if (ilx_sram_fault_pkg::macro_count() == macros_expected) total_passed++;
    else begin
      total_failed++;
      $display("FAIL macro_count %0d, expected %0d", ilx_sram_fault_pkg::macro_count(),
               macros_expected);
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) $fatal(1, "ram unit test failed");
    $finish;
  end
endmodule
