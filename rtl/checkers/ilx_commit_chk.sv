// Assertions for ilx_commit: reserved-slot spacing, epoch and visible-write
// grant (V2), flip ordering, staging queues, write-port handshakes and the
// allocator requests and answers of ACL_ALLOC, ACL_REBUILD and ACL_CLAIM.
`ifndef SYNTHESIS
// disable iff samples the asynchronous reset: assertion-only use
// verilator lint_off SYNCASYNCNET
module ilx_commit_chk
  import ilx_pkg::*;
#(
    parameter int unsigned NUM_BANKS = CUT_LEVELS + DEF_RULES_PER_BUCKET
) (
    input logic                           clk,
    input logic                           rst_ni,
    input logic                           commit_key_reserved_o,
    input logic           [  EPOCH_W-1:0] commit_epoch_o,
    input logic                           key_commit_older_inflight_i,
    input logic                           upd_commit_vis_req_i,
    input logic                           commit_upd_vis_gnt_o,
    input logic                           lpm_commit_vis_done_i,
    input logic                           flip_gnt,
    input logic                           flip_done,
    input logic                           vis_write_done,
    // ACL command side
    input logic                           regs_commit_cmd_valid_i,
    input logic                           commit_regs_cmd_ready_o,
    input ilx_acl_cmd_t                   regs_commit_cmd_i,
    input logic                           commit_regs_cpl_valid_o,
    input logic                           regs_commit_cpl_ready_i,
    input ilx_cpl_t                       commit_regs_cpl_o,
    input logic                           commit_alloc_dfl_valid_o,
    input logic                           alloc_commit_dfl_ready_i,
    input ilx_dfl_entry_t                 commit_alloc_dfl_o,
    // verilator lint_off UNUSEDSIGNAL
    input ilx_root_wr_t                   commit_acl_root_wr_o,                        // valid only
    // verilator lint_on UNUSEDSIGNAL
    input logic                           flip_req,
    input logic                           all_stages_empty,
    input logic                           ord_load,
    input logic                           ord_valid_q,
    input logic           [NUM_BANKS-1:0] stage_push,
    input logic           [NUM_BANKS-1:0] stage_ready,
    input logic           [NUM_BANKS-1:0] stage_req_valid,
    input logic           [NUM_BANKS-1:0] stage_ack,
    input logic                           node_ok,
    input logic                           commit_alloc_req_valid_o   [NUM_ACL_POOLS],
    input ilx_alloc_req_t                 commit_alloc_req_o         [NUM_ACL_POOLS]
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

  // Flip ordering (R4): the root is written only with every earlier ACL write
  // in memory, and nothing behind a flip is taken until its epoch increments.
  a_flip_after_writes :
  assert property (commit_acl_root_wr_o.valid |-> all_stages_empty && flip_gnt);
  // A rule write lands in its macro the cycle after its ack (the bucket's
  // bank access register); its stage holds the completion through that
  // cycle, so no flip is requested, let alone granted, before it lands.
  a_flip_after_landing :
  assert property (|stage_ack |=> !flip_req && !flip_gnt);
  a_flip_holds_later :
  assert property (flip_req || flip_gnt |-> !commit_regs_cmd_ready_o);
  a_flip_completes_after_epoch :
  assert property (commit_acl_root_wr_o.valid |=> ord_load && commit_epoch_o == $past(
      commit_epoch_o
  ) + 1);
  // The in-order completion register is never overwritten.
  a_ord_no_overwrite :
  assert property (ord_load |-> !ord_valid_q);
  // Staging queues never overflow; write requests are held until acked.
  a_stage_no_overflow :
  assert property (commit_regs_cmd_ready_o |-> (stage_push & ~stage_ready) == '0);
  // Only node words that passed the ACL_WRITE_NODE check are staged.
  a_node_push_checked :
  assert property (|stage_push[CUT_LEVELS-1:0] |-> node_ok);
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    a_req_held :
    assert property (stage_req_valid[b] && !stage_ack[b] |=> stage_req_valid[b]);
    a_ack_has_req :
    assert property (stage_ack[b] |-> stage_req_valid[b]);
  end
  // Pool requests carry the command at the head: its pool, and the operation,
  // order and base its opcode names (ACL_REBUILD phase in order[0]).
  for (genvar p = 0; p < NUM_ACL_POOLS; p++) begin : g_pool_req
    a_pool_req_cmd :
    assert property (commit_alloc_req_valid_o[p] |-> regs_commit_cmd_valid_i &&
        32'(regs_commit_cmd_i.pool) == p && ((regs_commit_cmd_i.opcode == OP_ACL_ALLOC &&
        commit_alloc_req_o[p].op == ALLOC_OP_ALLOC &&
        commit_alloc_req_o[p].order == regs_commit_cmd_i.order) ||
        (regs_commit_cmd_i.opcode == OP_ACL_REBUILD && commit_alloc_req_o[p].op ==
        (regs_commit_cmd_i.order[0] ? ALLOC_OP_RB_END : ALLOC_OP_RB_OPEN)) ||
        (regs_commit_cmd_i.opcode == OP_ACL_CLAIM && commit_alloc_req_o[p].op == ALLOC_OP_CLAIM &&
        commit_alloc_req_o[p].order == regs_commit_cmd_i.order &&
        commit_alloc_req_o[p].base == BLOCK_PTR_W'(regs_commit_cmd_i.addr))));
  end
  // Completions of the repair commands: only the statuses they can have.
  a_rebuild_status :
  assert property (commit_regs_cpl_valid_o && commit_regs_cpl_o.opcode == OP_ACL_REBUILD |->
      commit_regs_cpl_o.status inside {ST_OK, ST_BAD_COMMAND});
  a_claim_status :
  assert property (commit_regs_cpl_valid_o && commit_regs_cpl_o.opcode == OP_ACL_CLAIM |->
      commit_regs_cpl_o.status inside {ST_OK, ST_BAD_BLOCK, ST_ECC_ERROR, ST_BAD_COMMAND} &&
      commit_regs_cpl_o.data == '0);
  // Stream rules at the command input, completion output and free request.
  m_cmd_hold :
  assert property (regs_commit_cmd_valid_i && !commit_regs_cmd_ready_o |=>
                   regs_commit_cmd_valid_i && $stable(
      regs_commit_cmd_i
  ));
  a_cpl_hold :
  assert property (commit_regs_cpl_valid_o && !regs_commit_cpl_ready_i |=>
                   commit_regs_cpl_valid_o && $stable(
      commit_regs_cpl_o
  ));
  a_dfl_hold :
  assert property (commit_alloc_dfl_valid_o && !alloc_commit_dfl_ready_i |=>
                   commit_alloc_dfl_valid_o && $stable(
      commit_alloc_dfl_o
  ));
endmodule
// verilator lint_on SYNCASYNCNET

bind ilx_commit ilx_commit_chk #(
    .NUM_BANKS(NUM_BANKS)
) u_ilx_commit_chk (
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
    .vis_write_done             (vis_write_done),
    .regs_commit_cmd_valid_i    (regs_commit_cmd_valid_i),
    .commit_regs_cmd_ready_o    (commit_regs_cmd_ready_o),
    .regs_commit_cmd_i          (regs_commit_cmd_i),
    .commit_regs_cpl_valid_o    (commit_regs_cpl_valid_o),
    .regs_commit_cpl_ready_i    (regs_commit_cpl_ready_i),
    .commit_regs_cpl_o          (commit_regs_cpl_o),
    .commit_alloc_dfl_valid_o   (commit_alloc_dfl_valid_o),
    .alloc_commit_dfl_ready_i   (alloc_commit_dfl_ready_i),
    .commit_alloc_dfl_o         (commit_alloc_dfl_o),
    .commit_acl_root_wr_o       (commit_acl_root_wr_o),
    .flip_req                   (flip_req),
    .all_stages_empty           (all_stages_empty),
    .ord_load                   (ord_load),
    .ord_valid_q                (ord_valid_q),
    .stage_push                 (stage_push),
    .stage_ready                (stage_ready),
    .stage_req_valid            (stage_req_valid),
    .stage_ack                  (stage_ack),
    .node_ok                    (node_ok),
    .commit_alloc_req_valid_o   (commit_alloc_req_valid_o),
    .commit_alloc_req_o         (commit_alloc_req_o)
);
`endif
