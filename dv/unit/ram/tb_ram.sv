// ilx_ram_sp_ecc unit test over flop and macro sizes; fault package checks.
module tb_ram;
  localparam int unsigned NUM_CFGS = 8;

  logic        clk = 1'b0;
  int unsigned passed     [NUM_CFGS];
  int unsigned failed     [NUM_CFGS];
  logic        done       [NUM_CFGS];

  always #5 clk = ~clk;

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
    #20;
    wait (done.and());
    total_passed = 0;
    total_failed = 0;
    for (int unsigned g = 0; g < NUM_CFGS; g++) begin
      total_passed += passed[g];
      total_failed += failed[g];
    end
    if (ilx_sram_fault_pkg::macro_count() == 76) total_passed++;
    else begin
      total_failed++;
      $display("FAIL macro_count %0d, expected 76", ilx_sram_fault_pkg::macro_count());
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) $fatal(1, "ram unit test failed");
    $finish;
  end
endmodule
