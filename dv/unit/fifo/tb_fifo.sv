// ilx_fifo unit test: flop and macro storage, with and without bypass.
module tb_fifo;
  localparam int unsigned NUM_CFGS = 5;

  logic        clk = 1'b0;
  int unsigned passed     [NUM_CFGS];
  int unsigned failed     [NUM_CFGS];
  logic        done       [NUM_CFGS];

  always #5 clk = ~clk;

  // result FIFO shape: fakeregfile_64x64 x 2
  tb_fifo_cfg #(
      .WIDTH (84),
      .DEPTH (48),
      .BYPASS(1'b1),
      .SEED  (11)
  ) u_result (
      .clk(clk),
      .passed_o(passed[0]),
      .failed_o(failed[0]),
      .done_o(done[0])
  );
  // command FIFO shape: fakeregfile_32x46 x 6
  tb_fifo_cfg #(
      .WIDTH (257),
      .DEPTH (16),
      .BYPASS(1'b0),
      .SEED  (12)
  ) u_cmd (
      .clk(clk),
      .passed_o(passed[1]),
      .failed_o(failed[1]),
      .done_o(done[1])
  );
  // two rows of fakeregfile_128x64
  tb_fifo_cfg #(
      .WIDTH (60),
      .DEPTH (200),
      .BYPASS(1'b1),
      .SEED  (13)
  ) u_deep (
      .clk(clk),
      .passed_o(passed[2]),
      .failed_o(failed[2]),
      .done_o(done[2])
  );
  // flops
  tb_fifo_cfg #(
      .WIDTH (32),
      .DEPTH (16),
      .BYPASS(1'b0),
      .SEED  (14)
  ) u_small (
      .clk(clk),
      .passed_o(passed[3]),
      .failed_o(failed[3]),
      .done_o(done[3])
  );
  tb_fifo_cfg #(
      .WIDTH (8),
      .DEPTH (3),
      .BYPASS(1'b1),
      .SEED  (15)
  ) u_tiny (
      .clk(clk),
      .passed_o(passed[4]),
      .failed_o(failed[4]),
      .done_o(done[4])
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
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) $fatal(1, "fifo unit test failed");
    $finish;
  end

  initial begin
    #2000000;
    $display("0 passed, 1 failed");
    $fatal(1, "fifo unit test timed out");
  end
endmodule
