// ilx_key output credits: key ready follows a credit count kept by the testbench
// (credits less keys taken plus credits returned), outside reserved cycles.
module tb_key_credit;
  import ilx_pkg::*;

  localparam int unsigned OUT_CREDITS = 4;
  localparam int unsigned NUM_CYCLES = 20000;

  logic clk;
  logic rst_n;
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic      init_done;
  logic      key_valid;
  logic      key_ready;
  logic      reserved;
  logic      retire_valid;
  logic      credit_return;
  logic      probe_ready;
  logic      older_inflight;
  logic      key_accept;
  ilx_slot_t slot;

  ilx_key #(
      .OUT_CREDITS(OUT_CREDITS)
  ) u_dut (
      .clk                    (clk),
      .rst_ni                 (rst_n),
      .init_done_i            (init_done),
      .key_valid_i            (key_valid),
      .key_ready_o            (key_ready),
      .key_i                  ('0),
      .commit_key_reserved_i  (reserved),
      .commit_key_epoch_i     ('0),
      .upd_key_probe_valid_i  (1'b0),
      .key_upd_probe_ready_o  (probe_ready),
      .upd_key_probe_i        ('0),
      .key_pipe_slot_o        (slot),
      .lpm_key_retire_valid_i (retire_valid),
      .lpm_key_retire_tag_i   (1'b0),
      .top_key_credit_return_i(credit_return),
      .key_older_inflight_o   (older_inflight),
      .key_accept_o           (key_accept)
  );

  // Each key taken retires after a random delay, and its credit returns later;
  // at most one retire and one return a cycle.
  int unsigned retire_due            [$];
  int unsigned return_due            [$];
  int          credits = OUT_CREDITS;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned taken = 0;
  int unsigned stalled = 0;
  logic        take = 1'b0;

  initial begin
    rst_n = 1'b0;
    init_done = 1'b0;
    key_valid = 1'b0;
    reserved = 1'b0;
    retire_valid = 1'b0;
    credit_return = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    init_done = 1'b1;
    @(negedge clk);
    while (cycle < NUM_CYCLES) begin
      // inputs for the coming edge
      cycle++;
      if (!key_valid || take) key_valid = ($urandom_range(0, 99) < 90);  // held until taken
      reserved = ($urandom_range(0, 99) < 10);
      retire_valid = (retire_due.size() > 0 && retire_due[0] <= cycle);
      credit_return = (return_due.size() > 0 && return_due[0] <= cycle);
      #1;
      if (key_ready !== (credits > 0 && !reserved)) begin
        errors++;
        if (errors <= 10)
          $display(
              "FAIL: cycle %0d: key ready %b with %0d credits, reserved %b",
              cycle,
              key_ready,
              credits,
              reserved
          );
      end
      if (key_valid && !key_ready) stalled++;
      take = key_valid && key_ready;  // sampled before the edge
      @(posedge clk);
      if (take) begin
        taken++;
        credits--;
        retire_due.push_back(cycle + $urandom_range(3, 30));
      end
      if (retire_valid) begin
        void'(retire_due.pop_front());
        return_due.push_back(cycle + $urandom_range(1, 10));
      end
      if (credit_return) begin
        void'(return_due.pop_front());
        credits++;
      end
      @(negedge clk);
    end
    $display("%0d keys taken, %0d cycles stalled on credit or reservation", taken, stalled);
    if (taken < NUM_CYCLES / 10) begin
      errors++;
      $display("FAIL: only %0d keys taken", taken);
    end
    if (errors == 0) $display("PASS key_credit\n1 passed, 0 failed");
    else begin
      $display("FAIL key_credit (%0d errors)\n0 passed, 1 failed", errors);
      $fatal(1, "key_credit failed");
    end
    $finish;
  end
endmodule
