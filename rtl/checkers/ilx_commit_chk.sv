// Assertions for ilx_commit: reserved-slot spacing, epoch and visible-write
// grant (V2), flip ordering, staging queues and write-port handshakes.
`ifndef SYNTHESIS
module ilx_commit_chk
  import ilx_pkg::*;
(
    input logic               clk,
    input logic               rst_ni,
    input logic               commit_key_reserved_o,
    input logic [EPOCH_W-1:0] commit_epoch_o,
    input logic               key_commit_older_inflight_i,
    input logic               upd_commit_vis_req_i,
    input logic               commit_upd_vis_gnt_o,
    input logic               lpm_commit_vis_done_i,
    input logic               flip_gnt,
    input logic               flip_done,
    input logic               vis_write_done
);
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_ni);

  // At most one reserved cycle in any MIN_SLOT_RATIO cycles.
  a_reserved_spacing :
  assert property (commit_key_reserved_o |=> !commit_key_reserved_o [* (MIN_SLOT_RATIO - 1)]);

  // One grant at a time.
  a_gnt_exclusive :
  assert property (!(commit_upd_vis_gnt_o && flip_gnt));
  // A grant starts only when no older key was in flight.
  a_gnt_no_older :
  assert property ($rose(
      commit_upd_vis_gnt_o
  ) || $rose(
      flip_gnt
  ) |-> $past(
      !key_commit_older_inflight_i
  ));
  // The route engine is granted only on request and holds it while granted.
  a_gnt_route_requested :
  assert property ($rose(commit_upd_vis_gnt_o) |-> $past(upd_commit_vis_req_i));
  m_route_req_held :
  assert property (commit_upd_vis_gnt_o |-> upd_commit_vis_req_i);
  // The grant stays until the write is performed, and drops right after it.
  a_gnt_held_route :
  assert property (commit_upd_vis_gnt_o && !lpm_commit_vis_done_i |=> commit_upd_vis_gnt_o);
  a_gnt_held_flip :
  assert property (flip_gnt && !flip_done |=> flip_gnt);
  a_gnt_drop :
  assert property (vis_write_done |=> !commit_upd_vis_gnt_o && !flip_gnt);
  // A visible write is performed only under the grant.
  m_vis_done_granted :
  assert property (lpm_commit_vis_done_i |-> commit_upd_vis_gnt_o);
  // The epoch moves by one, and only in the cycle after a performed write.
  a_epoch_after_write :
  assert property (commit_epoch_o != $past(commit_epoch_o) |-> $past(vis_write_done));
  a_epoch_step :
  assert property (vis_write_done |=> commit_epoch_o == $past(commit_epoch_o) + 1);
endmodule

bind ilx_commit ilx_commit_chk u_ilx_commit_chk (
    .clk                        (clk),
    .rst_ni                     (rst_ni),
    .commit_key_reserved_o      (commit_key_reserved_o),
    .commit_epoch_o             (commit_epoch_o),
    .key_commit_older_inflight_i(key_commit_older_inflight_i),
    .upd_commit_vis_req_i       (upd_commit_vis_req_i),
    .commit_upd_vis_gnt_o       (commit_upd_vis_gnt_o),
    .lpm_commit_vis_done_i      (lpm_commit_vis_done_i),
    .flip_gnt                   (flip_gnt),
    .flip_done                  (flip_done),
    .vis_write_done             (vis_write_done)
);
`endif
