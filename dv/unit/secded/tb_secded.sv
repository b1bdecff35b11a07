// SECDED unit test over the widths the design uses.
module tb_secded;
  localparam int unsigned NUM_WIDTHS = 6;
  localparam int unsigned WIDTHS[NUM_WIDTHS] = '{36, 40, 80, 128, 231, 357};

  int unsigned passed[NUM_WIDTHS];
  int unsigned failed[NUM_WIDTHS];
  logic        done  [NUM_WIDTHS];

  for (genvar g = 0; g < NUM_WIDTHS; g++) begin : g_width
    tb_secded_width #(
        .DATA_W(WIDTHS[g])
    ) u_width (
        .passed_o(passed[g]),
        .failed_o(failed[g]),
        .done_o  (done[g])
    );
  end

  initial begin
    int unsigned total_passed;
    int unsigned total_failed;
    #10;
    wait (done.and());
    total_passed = 0;
    total_failed = 0;
    for (int unsigned g = 0; g < NUM_WIDTHS; g++) begin
      total_passed += passed[g];
      total_failed += failed[g];
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) $fatal(1, "secded unit test failed");
    $finish;
  end
endmodule
