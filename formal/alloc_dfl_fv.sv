// Formal harness of ilx_alloc_dfl: epoch reclamation against an abstract key
// side (epoch counter, keys per live tag, V2), FIFO order and a release bound.
// One pushed entry, chosen freely, is watched from push to release.
module alloc_dfl_fv
  import ilx_pkg::*;
#(
    parameter int unsigned DEPTH      = 4,
    parameter int unsigned POOL_BOUND = 3  // the pool takes a release within this
) (
    input logic           clk,
    input logic           rst_ni,
    input logic           push_valid,
    input ilx_dfl_entry_t push_entry,
    input logic           pop_ready,
    input logic           watch_sel,
    // key side: accept, retire a key of the current or the older tag, advance
    input logic           key_accept,
    input logic           key_retire_cur,
    input logic           key_retire_old,
    input logic           epoch_step
);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned PTR_W = $clog2(DEPTH);
  // A releasable entry waits for at most every entry ahead of it and itself.
  localparam int unsigned RELEASE_BOUND = DEPTH * (POOL_BOUND + 1);

  logic                 push_ready;
  logic                 pop_valid;
  ilx_dfl_entry_t       head;
  logic [  COUNT_W-1:0] count;
  logic [  EPOCH_W-1:0] epoch_q;
  logic [          2:0] keys_cur_q;  // in flight, tagged with the current epoch
  logic [          2:0] keys_old_q;  // in flight, tagged with the previous one
  logic                 older_inflight;

  assign older_inflight = keys_old_q != '0;

  ilx_alloc_dfl #(
      .DEPTH(DEPTH)
  ) u_dfl (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .push_valid_i    (push_valid),
      .push_ready_o    (push_ready),
      .push_i          (push_entry),
      .pop_valid_o     (pop_valid),
      .pop_ready_i     (pop_ready),
      .head_o          (head),
      .count_o         (count),
      .epoch_i         (epoch_q),
      .older_inflight_i(older_inflight)
  );

  logic push;
  logic pop;
  logic step;
  assign push = push_valid & push_ready;
  assign pop = pop_valid & pop_ready;
  // V2: the epoch advances only when no key older than it is in flight
  assign step = epoch_step & ~older_inflight;

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  logic       first_q = 1'b1;
  logic [7:0] pop_wait_q;  // cycles the head has been offered and not taken
  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    assume (rst_ni == !first_q);
    // blocks are queued with the epoch in force (after their visible write)
    if (push_valid) assume (push_entry.epoch == epoch_q);
    assume (!(key_accept && keys_cur_q == 3'd7));
    assume (!(key_retire_cur && keys_cur_q == '0));
    assume (!(key_retire_old && keys_old_q == '0));
    // the pool takes an offered release within its bound
    if (pop_wait_q >= 8'(POOL_BOUND)) assume (pop_ready);
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= '0;
      keys_cur_q <= '0;
      keys_old_q <= '0;
      pop_wait_q <= '0;
    end else begin
      pop_wait_q <= (pop_valid && !pop_ready) ? pop_wait_q + 1'b1 : '0;
      if (step) begin
        epoch_q <= epoch_q + 1'b1;
        keys_old_q <= keys_cur_q - 3'(key_retire_cur) + 3'(key_accept);
        keys_cur_q <= '0;
      end else begin
        keys_cur_q <= keys_cur_q + 3'(key_accept) - 3'(key_retire_cur);
        keys_old_q <= keys_old_q - 3'(key_retire_old);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Watched entry: its place in the list and the keys older than its epoch
  // ---------------------------------------------------------------------------
  logic                 watching_q;
  ilx_dfl_entry_t       watched_q;
  logic [  COUNT_W-1:0] ahead_q;  // entries in front of it
  logic [          2:0] older_keys_q;  // in-flight keys with an epoch before its own
  logic                 moved_q;  // the epoch has advanced since it was queued
  logic [          7:0] release_wait_q;
  logic                 watched_releasable;

  assign watched_releasable = watching_q && (epoch_q != watched_q.epoch || older_keys_q == '0);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      watching_q <= 1'b0;
      watched_q <= '0;
      ahead_q <= '0;
      older_keys_q <= '0;
      moved_q <= 1'b0;
      release_wait_q <= '0;
    end else begin
      if (watching_q) begin
        if (pop) begin
          if (ahead_q == '0) watching_q <= 1'b0;
          else ahead_q <= ahead_q - 1'b1;
        end
        // keys older than the watched epoch only leave; once V2 lets the
        // epoch move on, none remain (and no new key is older)
        if (step) moved_q <= 1'b1;
        if (key_retire_old && !step && !moved_q) older_keys_q <= older_keys_q - 1'b1;
      end else if (push && watch_sel) begin
        watching_q <= 1'b1;
        watched_q <= push_entry;
        ahead_q <= count - COUNT_W'(pop);
        older_keys_q <= step ? '0 : keys_old_q - 3'(key_retire_old);
        moved_q <= step;
      end
      release_wait_q <= (watched_releasable && !(pop && ahead_q == '0)) ? release_wait_q + 1'b1 :
          '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_ni) begin
      if (watching_q && pop && ahead_q == '0) begin
        // released in order, unchanged, and only once no older key is in flight
        a_order : assert (head == watched_q);
        a_no_older_key : assert (older_keys_q == '0);
      end
`ifdef PROGRESS
      // progress: a releasable entry leaves within the bound
      a_release_bound : assert (release_wait_q <= 8'(RELEASE_BOUND));
`endif
      // invariants
      a_count : assert (32'(count) <= DEPTH);
      if (watching_q) begin
        a_ahead : assert (ahead_q < count);
        a_stored : assert (u_dfl.entries_q[PTR_W'((32'(u_dfl.rd_ptr_q) + 32'(ahead_q)) % DEPTH)] ==
                           watched_q);
        a_epoch_same : assert (moved_q || (watched_q.epoch == epoch_q && older_keys_q == keys_old_q));
        a_epoch_moved : assert (!moved_q || older_keys_q == '0);
      end
      a_ptrs :
      assert (32'(u_dfl.wr_ptr_q) == (32'(u_dfl.rd_ptr_q) + 32'(count)) % DEPTH &&
              32'(u_dfl.rd_ptr_q) < DEPTH);
    end
  end

endmodule
