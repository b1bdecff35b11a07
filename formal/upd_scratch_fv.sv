// Formal harness of ilx_lpm_upd_scratch: a pool's scratch stays busy while
// any key older than the epoch that took it out of reach is in flight, and
// frees the cycle after none is. Abstract key side as in the deferred-free
// harness (epoch counter, keys per live tag, V2); one pool is watched.
module upd_scratch_fv
  import ilx_pkg::*;
#(
    parameter int unsigned POOLS = 2
) (
    input logic                     clk,
    input logic                     rst_ni,
    input logic                     mark_valid,
    input logic [$clog2(POOLS)-1:0] mark_pool,
    input logic                     mark_prev,   // mark with the epoch before the current one
    input logic [$clog2(POOLS)-1:0] watch_pool,
    // key side: accept, retire a key of the current or the older tag, advance
    input logic                     key_accept,
    input logic                     key_retire_cur,
    input logic                     key_retire_old,
    input logic                     epoch_step
);
  localparam int unsigned IDX_W = $clog2(POOLS);

  logic [EPOCH_W-1:0] epoch_q;
  logic [        2:0] keys_cur_q;  // in flight, tagged with the current epoch
  logic [        2:0] keys_old_q;  // in flight, tagged with the previous one
  logic               older_inflight;
  logic [EPOCH_W-1:0] mark_epoch;
  logic [  POOLS-1:0] busy;

  assign older_inflight = keys_old_q != '0;
  // A mark carries the epoch of the write that took scratch out of reach: the
  // current one (move-out), or an earlier one (array superseded, epoch moved on).
  assign mark_epoch = (mark_prev && epoch_q != '0) ? epoch_q - 1'b1 : epoch_q;

  ilx_lpm_upd_scratch #(
      .POOLS(POOLS),
      .IDX_W(IDX_W)
  ) u_scratch (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .mark_valid_i    (mark_valid),
      .mark_pool_i     (mark_pool),
      .mark_epoch_i    (mark_epoch),
      .epoch_i         (epoch_q),
      .older_inflight_i(older_inflight),
      .busy_o          (busy)
  );

  logic step;
  // V2: the epoch advances only when no key older than it is in flight
  assign step = epoch_step & ~older_inflight;

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  logic first_q = 1'b1;
  logic [IDX_W-1:0] watch_q;
  always_ff @(posedge clk) begin
    first_q <= 1'b0;
    watch_q <= watch_pool;
  end

  always_comb begin
    assume (rst_ni == !first_q);
    if (!first_q) assume (watch_pool == watch_q);  // one pool, fixed
    assume (!(key_accept && keys_cur_q == 3'd7));
    assume (!(key_retire_cur && keys_cur_q == '0));
    assume (!(key_retire_old && keys_old_q == '0));
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q    <= '0;
      keys_cur_q <= '0;
      keys_old_q <= '0;
    end else begin
      if (step) begin
        epoch_q    <= epoch_q + 1'b1;
        keys_old_q <= keys_cur_q - 3'(key_retire_cur) + 3'(key_accept);
        keys_cur_q <= '0;
      end else begin
        keys_cur_q <= keys_cur_q + 3'(key_accept) - 3'(key_retire_cur);
        keys_old_q <= keys_old_q - 3'(key_retire_old);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Keys older than the watched pool's latest mark, still in flight. Only the
  // previous tag can be older than the current epoch; once V2 lets the epoch
  // move on, none remain and no new key is older.
  // ---------------------------------------------------------------------------
  logic       marked_q;
  logic [2:0] older_keys_q;
  logic       watch_mark;
  assign watch_mark = mark_valid && (mark_pool == watch_pool);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      marked_q     <= 1'b0;
      older_keys_q <= '0;
    end else if (watch_mark) begin
      marked_q     <= 1'b1;
      older_keys_q <= (step || mark_epoch != epoch_q) ? '0 : keys_old_q - 3'(key_retire_old);
    end else if (step) begin
      older_keys_q <= '0;
    end else if (key_retire_old && older_keys_q != '0) begin
      older_keys_q <= older_keys_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic busy_prev_q;
  logic release_due_q;  // last cycle: busy, no older key, no new mark
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_prev_q   <= 1'b0;
      release_due_q <= 1'b0;
    end else begin
      busy_prev_q   <= busy[watch_pool];
      release_due_q <= busy[watch_pool] && !older_inflight && !watch_mark;
    end
  end

  always_comb begin
    if (rst_ni) begin
      // exclusive use: never free for a new build while an older key may read it
      a_busy_while_older : assert (older_keys_q == '0 || busy[watch_pool]);
      // progress: free the cycle after no older key is in flight
      a_release : assert (!release_due_q || !busy[watch_pool]);
      // invariants for the induction
      a_older_bound : assert (older_keys_q <= keys_old_q);
      a_older_marked : assert (older_keys_q == '0 || marked_q);
      if (older_keys_q != '0) begin
        a_epoch_kept : assert (u_scratch.epoch_q[watch_pool] == epoch_q);
        a_all_old : assert (older_keys_q == keys_old_q);
      end
    end
  end

endmodule
