// Route command control: check, probe, plan, allocate in parallel across
// pools, start the per-bank copies, visible write under the epoch grant,
// deferred-free push, completion; scratch builds for deletes that find no room;
// ROUTE_RECLAIM (allocator map rebuild, then the claim walk).
module ilx_lpm_upd_ctrl
  import ilx_pkg::*;
  import ilx_lpm_upd_pkg::*;
#(
    parameter int unsigned VRF_COUNT    = DEF_VRF_COUNT,
    parameter int unsigned NODE_DEPTH   = DEF_NODE_DEPTH,
    parameter int unsigned RESULT_DEPTH = DEF_RESULT_DEPTH
) (
    input logic clk,
    input logic rst_ni,
    input logic init_done_i,
    // commands and completions
    input logic cmd_valid_i,
    output logic cmd_ready_o,
    input ilx_route_cmd_t cmd_i,
    output logic cpl_valid_o,
    input logic cpl_ready_i,
    output ilx_cpl_t cpl_o,
    // probe
    output logic probe_valid_o,
    input logic probe_ready_i,
    output ilx_probe_req_t probe_o,
    input ilx_probe_rsp_t probe_rsp_i,
    // copy engines
    output logic node_start_o[LEVELS],
    output node_job_t node_job_o[LEVELS],
    output logic [NODE_PTR_W-1:0] node_dst_o[LEVELS],
    output ilx_node_t node_ins_o[LEVELS],
    input logic node_busy_i[LEVELS],
    input logic node_err_i[LEVELS],
    output logic res_start_o,
    output res_job_t res_job_o,
    output logic [RESULT_PTR_W-1:0] res_dst_o,
    input logic res_busy_i,
    input logic res_err_i,
    // planner's read of a replaced entry's result word
    output ilx_result_upd_req_t nh_rd_req_o,
    input logic nh_rd_ack_i,
    input ilx_result_upd_rsp_t nh_rd_rsp_i,
    // visible writes
    output ilx_vrf_upd_req_t vis_vrf_req_o,
    input logic vis_vrf_ack_i,
    output ilx_node_upd_req_t vis_node_req_o,
    output logic [LEVEL_W-1:0] vis_node_bank_o,
    input logic vis_node_ack_i,
    // allocator, command side of pools 0..11
    output logic alloc_valid_o[NUM_LPM_POOLS],
    input logic alloc_ready_i[NUM_LPM_POOLS],
    output ilx_alloc_req_t alloc_req_o[NUM_LPM_POOLS],
    input logic alloc_rsp_valid_i[NUM_LPM_POOLS],
    input ilx_alloc_rsp_t alloc_rsp_i[NUM_LPM_POOLS],
    // deferred free
    output logic dfl_valid_o,
    input logic dfl_ready_i,
    output ilx_dfl_entry_t dfl_o,
    input logic [5:0] dfl_space_i,
    // grant and epoch
    output logic vis_req_o,
    input logic vis_gnt_i,
    input logic [EPOCH_W-1:0] epoch_i,
    input logic older_inflight_i,
    // flush and reclaim walks
    output logic walk_start_o,
    output logic walk_reclaim_o,
    output logic [NODE_PTR_W-1:0] walk_root_o,
    output logic [VRF_W-1:0] walk_vrf_o,
    output logic walk_af_o,
    output logic [EPOCH_W-1:0] walk_epoch_o,
    input logic walk_busy_i,
    input logic [NUM_LPM_POOLS-1:0] walk_scratch_met_i,  // walk met an array in scratch
    input logic [31:0] walk_words_i,  // reclaim: words claimed
    // allocator map rebuild (reclaim): busy from the cycle after the pulse
    output logic rebuild_o,
    input logic rebuild_busy_i,
    input logic alloc_idle_i,  // route pools idle: the last release has reached its map
    // scratch tracking (ilx_lpm_upd_scratch)
    output logic scratch_mark_valid_o,
    output logic [LPM_POOL_W-1:0] scratch_mark_pool_o,
    output logic [EPOCH_W-1:0] scratch_mark_epoch_o,
    input logic [NUM_LPM_POOLS-1:0] scratch_busy_i,
    output ilx_route_ctx_t ctx_o,  // table of the command, for its bank accesses
    output logic busy_o
);

  localparam logic [RESULT_PTR_W-1:0] ResScratch = RESULT_PTR_W'(result_scratch_base(RESULT_DEPTH));

  typedef enum logic [4:0] {
    S_IDLE,
    S_CHECK,
    S_PROBE_REQ,
    S_PROBE_WAIT,
    S_PLAN,
    S_PLAN_WAIT,
    S_ROUTE,
    S_ALLOC,
    S_ALLOC_DONE,
    S_SCRATCH_WAIT,
    S_BUILD,
    S_BUILD_WAIT,
    S_FREE,
    S_DFL_WAIT,
    S_VIS_REQ,
    S_VIS_WR,
    S_VIS_EPOCH,
    S_PUSH,
    S_MOVE_WAIT,
    S_MOVE_ALLOC,
    S_MOVE_BUILD,
    S_MOVE_BUILD_WAIT,
    S_MOVE_FREE,
    S_RCL_WAIT,
    S_RCL_PULSE,
    S_RCL_SWEEP,
    S_RCL_START,
    S_RCL_WALK,
    S_CPL
  } state_e;

  state_e state_q;
  state_e state_d;

  // Command
  ilx_route_cmd_t cmd_q;
  logic [PREFIX_W-1:0] prefix_q;  // masked to len
  logic [LEVEL_W-1:0] level_q;  // L
  logic [6:0] int_bit_q;
  logic [2:0] rem_q;  // remainder length 1..6 at L
  ilx_status_e status_q;
  logic is_flush;
  logic is_reclaim;

  // Probe path (ilx_lpm_upd_probe)
  logic probe_req;
  logic probe_wait;
  logic [LEVEL_W-1:0] probe_req_last_level;  // deepest level to read
  logic probe_done;
  ilx_vrf_entry_t probe_vrf;
  logic probe_vrf_uncorr;
  logic probe_node_uncorr;
  logic [LEVEL_W-1:0] probe_last_level;
  ilx_node_t probe_last_node;
  logic probe_keep_valid;
  logic [LEVEL_W-1:0] probe_keep_level;
  ilx_node_t probe_keep_node;
  logic [NODE_PTR_W-1:0] probe_addr[LEVELS];

  // Plan
  logic plan_start;
  logic plan_done;
  plan_t plan;

  // Pools: requests to present, responses awaited, blocks held
  // Pools (ilx_lpm_upd_pools): requests, responses, blocks held, block bases
  logic pool_alloc_start;
  logic [NUM_LPM_POOLS-1:0] pool_alloc_mask;
  logic pool_free_start;
  logic pool_clear_held;
  logic scratch_take;
  logic pool_idle;
  logic pool_fail;
  logic [BLOCK_PTR_W-1:0] pool_base[NUM_LPM_POOLS];

  // Scratch
  logic move_q;  // building the move out of scratch
  logic scratch_used_q;
  logic [LPM_POOL_W-1:0] scratch_pool_q;
  logic [NUM_LPM_POOLS-1:0] scratch_stuck_q;
  logic [LPM_POOL_W-1:0] need_pool;

  // Visible write and completion
  logic [EPOCH_W-1:0] ack_epoch_q;
  logic [EPOCH_W-1:0] cpl_epoch_q;
  logic vis_done_q;
  logic [NUM_LPM_POOLS-1:0] push_left_q;
  logic [LPM_POOL_W-1:0] push_pool;
  logic push_any;
  logic push_scratch;  // superseded array that sits in scratch
  logic epoch_moved;
  logic build_busy;
  logic build_err;
  logic vis_acked;

  assign is_flush = (cmd_q.opcode == OP_ROUTE_FLUSH);
  assign is_reclaim = (cmd_q.opcode == OP_ROUTE_RECLAIM);
  assign epoch_moved = (epoch_i != ack_epoch_q);

  // ---------------------------------------------------------------------------
  // Command check and derived fields
  // ---------------------------------------------------------------------------
  logic                cmd_bad_op;
  logic                cmd_bad_vrf;
  logic                cmd_bad_len;
  logic [PREFIX_W-1:0] len_mask;
  logic [ LEVEL_W-1:0] cmd_level;
  logic [         2:0] cmd_rem;

  assign cmd_bad_op = !((cmd_q.opcode == OP_ROUTE_INSERT) || (cmd_q.opcode == OP_ROUTE_DELETE) ||
                        (cmd_q.opcode == OP_ROUTE_FLUSH) || is_reclaim);
  assign cmd_bad_vrf = !is_reclaim && (32'(cmd_q.vrf) >= VRF_COUNT);  // reclaim has no body
  assign cmd_bad_len = !is_flush && !is_reclaim &&
      (cmd_q.af ? (cmd_q.len > 7'd64) : (cmd_q.len > 7'd32));
  assign len_mask = ~({PREFIX_W{1'b1}} >> cmd_q.len);
  assign cmd_level = level_of_len(cmd_q.len);
  // remainder length 1..6 of the prefix inside node L (6L = 4L + 2L)
  assign cmd_rem = 3'(cmd_q.len - ((LEN_W'(cmd_level) << 2) + (LEN_W'(cmd_level) << 1)));

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    case (state_q)
      S_IDLE: if (cmd_valid_i && init_done_i) state_d = S_CHECK;
      S_CHECK: begin
        if (cmd_bad_op || cmd_bad_vrf || cmd_bad_len) state_d = S_CPL;
        else if (is_reclaim) state_d = S_RCL_WAIT;
        else if (!(is_flush && walk_busy_i)) state_d = S_PROBE_REQ;  // one walk at a time
      end
      S_PROBE_REQ: if (probe_ready_i) state_d = S_PROBE_WAIT;
      S_PROBE_WAIT: if (probe_done) state_d = S_PLAN;
      S_PLAN: state_d = S_PLAN_WAIT;
      S_PLAN_WAIT: if (plan_done) state_d = S_ROUTE;
      S_ROUTE: begin
        case (plan.kind)
          KIND_DONE: state_d = S_CPL;
          KIND_VRF:  state_d = S_DFL_WAIT;
          default:   state_d = (plan.alloc_need != '0) ? S_ALLOC : S_BUILD;
        endcase
      end
      S_ALLOC: if (pool_idle) state_d = S_ALLOC_DONE;
      S_ALLOC_DONE: begin
        if (!pool_fail) state_d = S_BUILD;
        else if (!plan.scratch_ok) state_d = S_FREE;  // OOM: return what was taken
        else if (scratch_stuck_q[need_pool]) state_d = S_CPL;
        else state_d = S_SCRATCH_WAIT;
      end
      S_SCRATCH_WAIT: if (!scratch_busy_i[need_pool]) state_d = S_BUILD;
      S_BUILD: state_d = S_BUILD_WAIT;
      S_BUILD_WAIT: begin
        if (!build_busy) state_d = build_err ? S_FREE : S_DFL_WAIT;
      end
      S_FREE: if (pool_idle) state_d = S_CPL;
      S_DFL_WAIT: if (move_q || (dfl_space_i >= 6'(plan.super_count))) state_d = S_VIS_REQ;
      S_VIS_REQ: if (vis_gnt_i) state_d = S_VIS_WR;
      S_VIS_WR: if (vis_acked) state_d = S_VIS_EPOCH;
      S_VIS_EPOCH: if (epoch_moved) state_d = move_q ? S_CPL : S_PUSH;
      S_PUSH: begin
        if (!push_any) state_d = scratch_used_q ? S_MOVE_WAIT : S_CPL;
      end
      S_MOVE_WAIT: if ((epoch_i != cpl_epoch_q) || !older_inflight_i) state_d = S_MOVE_ALLOC;
      S_MOVE_ALLOC: begin
        // The old block is on the deferred list; the allocator retries until
        // it is released, and an early OOM is simply asked again.
        if (pool_idle) state_d = pool_fail ? S_MOVE_WAIT : S_MOVE_BUILD;
      end
      S_MOVE_BUILD: state_d = S_MOVE_BUILD_WAIT;
      S_MOVE_BUILD_WAIT: if (!build_busy) state_d = build_err ? S_MOVE_FREE : S_DFL_WAIT;
      S_MOVE_FREE: if (pool_idle) state_d = S_CPL;
      // Reclaim: flush walks done and every superseded block released, so the
      // maps hold only live blocks and leaks; the sweep clears them, the walk
      // claims what the live tries reach.
      S_RCL_WAIT: begin
        // An empty list is not enough: its last entry may still be in a pool's
        // read-modify-write, which the sweep must not overtake.
        if (!walk_busy_i && (dfl_space_i == 6'(LPM_DFL_DEPTH)) && alloc_idle_i) begin
          state_d = S_RCL_PULSE;
        end
      end
      S_RCL_PULSE: state_d = S_RCL_SWEEP;
      S_RCL_SWEEP: if (!rebuild_busy_i) state_d = S_RCL_START;
      S_RCL_START: state_d = S_RCL_WALK;
      S_RCL_WALK: if (!walk_busy_i) state_d = S_CPL;
      S_CPL: if (cpl_ready_i) state_d = S_IDLE;
      default: state_d = S_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= S_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  assign cmd_ready_o = (state_q == S_IDLE) && init_done_i;
  assign busy_o = (state_q != S_IDLE);

  // ---------------------------------------------------------------------------
  // Command registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (cmd_valid_i && cmd_ready_o) begin
      cmd_q <= cmd_i;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == S_CHECK) begin
      prefix_q <= cmd_q.prefix & len_mask;
      level_q  <= cmd_level;
      rem_q    <= cmd_rem;
    end
    // needed from the plan on; a cycle after the level (short paths)
    if (state_q == S_PROBE_REQ) begin
      int_bit_q <= int_bit_index(rem_q, prefix_chunk(prefix_q, level_q));
    end
  end

  // Status: set by the check, then by the plan, then by aborts.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= ST_OK;
    end else if (state_q == S_CHECK) begin
      if (cmd_bad_op) status_q <= ST_BAD_COMMAND;
      else if (cmd_bad_vrf) status_q <= ST_BAD_VRF;
      else if (cmd_bad_len) status_q <= ST_BAD_LENGTH;
      else status_q <= ST_OK;
    end else if (state_q == S_ROUTE) begin
      status_q <= plan.status;
    end else if ((state_q == S_ALLOC_DONE) && pool_fail &&
                 (!plan.scratch_ok || scratch_stuck_q[need_pool])) begin
      status_q <= ST_OUT_OF_MEMORY;
    end else if ((state_q == S_BUILD_WAIT) && !build_busy && build_err) begin
      status_q <= ST_ECC_ERROR;
    end
  end

  // ---------------------------------------------------------------------------
  // Probe
  // ---------------------------------------------------------------------------
  assign probe_req = (state_q == S_PROBE_REQ);
  assign probe_wait = (state_q == S_PROBE_WAIT);
  assign probe_req_last_level = (is_flush || (cmd_q.len == '0)) ? '0 : level_q;

  ilx_lpm_upd_probe u_probe (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .req_i        (probe_req),
      .vrf_i        (cmd_q.vrf),
      .af_i         (cmd_q.af),
      .prefix_i     (prefix_q),
      .level_i      (level_q),
      .last_level_i (probe_req_last_level),
      .wait_i       (probe_wait),
      .probe_valid_o(probe_valid_o),
      .probe_ready_i(probe_ready_i),
      .probe_o      (probe_o),
      .probe_rsp_i  (probe_rsp_i),
      .done_o       (probe_done),
      .vrf_entry_o  (probe_vrf),
      .vrf_uncorr_o (probe_vrf_uncorr),
      .node_uncorr_o(probe_node_uncorr),
      .last_level_o (probe_last_level),
      .last_node_o  (probe_last_node),
      .keep_valid_o (probe_keep_valid),
      .keep_level_o (probe_keep_level),
      .keep_node_o  (probe_keep_node),
      .addr_o       (probe_addr)
  );

  // ---------------------------------------------------------------------------
  // Plan
  // ---------------------------------------------------------------------------
  assign plan_start = (state_q == S_PLAN);

  ilx_lpm_upd_plan u_plan (
      .clk                (clk),
      .rst_ni             (rst_ni),
      .start_i            (plan_start),
      .done_o             (plan_done),
      .plan_o             (plan),
      .cmd_op_i           (cmd_q.opcode),
      .cmd_len_i          (cmd_q.len),
      .cmd_level_i        (level_q),
      .cmd_int_bit_i      (int_bit_q),
      .cmd_prefix_i       (prefix_q),
      .cmd_nh_i           (cmd_q.next_hop),
      .cmd_default_valid_i(cmd_q.default_valid),
      .probe_vrf_i        (probe_vrf),
      .probe_vrf_uncorr_i (probe_vrf_uncorr),
      .probe_node_uncorr_i(probe_node_uncorr),
      .probe_last_level_i (probe_last_level),
      .probe_last_node_i  (probe_last_node),
      .probe_keep_valid_i (probe_keep_valid),
      .probe_keep_level_i (probe_keep_level),
      .probe_keep_node_i  (probe_keep_node),
      .probe_addr_i       (probe_addr),
      .nh_rd_req_o        (nh_rd_req_o),
      .nh_rd_ack_i        (nh_rd_ack_i),
      .nh_rd_rsp_i        (nh_rd_rsp_i)
  );

  // The one pool a delete allocates from (lowest set bit of alloc_need).
  always_comb begin
    need_pool = '0;
    for (int p = NUM_LPM_POOLS - 1; p >= 0; p--) begin
      if (plan.alloc_need[p]) need_pool = LPM_POOL_W'(p);
    end
  end

  // ---------------------------------------------------------------------------
  // Allocator requests: all pools in parallel, one request each
  // ---------------------------------------------------------------------------
  assign pool_alloc_start = ((state_q == S_ROUTE) && (state_d == S_ALLOC)) ||
      ((state_q == S_MOVE_WAIT) && (state_d == S_MOVE_ALLOC));
  // the move out of scratch allocates in the scratch block's pool only
  assign pool_alloc_mask = (state_q == S_MOVE_WAIT) ? (NUM_LPM_POOLS'(1) << scratch_pool_q) :
      plan.alloc_need;
  // an abort gives back what was taken
  assign pool_free_start = ((state_q == S_ALLOC_DONE) && (state_d == S_FREE)) ||
      ((state_q == S_BUILD_WAIT) && (state_d == S_FREE)) ||
      ((state_q == S_MOVE_BUILD_WAIT) && (state_d == S_MOVE_FREE));
  // blocks made reachable by the visible write are no longer held here
  assign pool_clear_held = (state_q == S_IDLE) || ((state_q == S_VIS_EPOCH) && epoch_moved);
  assign scratch_take = (state_q == S_SCRATCH_WAIT) && (state_d == S_BUILD);

  ilx_lpm_upd_pools #(
      .NODE_DEPTH  (NODE_DEPTH),
      .RESULT_DEPTH(RESULT_DEPTH)
  ) u_pools (
      .clk              (clk),
      .rst_ni           (rst_ni),
      .alloc_start_i    (pool_alloc_start),
      .alloc_mask_i     (pool_alloc_mask),
      .alloc_order_i    (plan.alloc_order),
      .free_start_i     (pool_free_start),
      .clear_held_i     (pool_clear_held),
      .scratch_take_i   (scratch_take),
      .scratch_pool_i   (need_pool),
      .idle_o           (pool_idle),
      .fail_o           (pool_fail),
      .base_o           (pool_base),
      .alloc_valid_o    (alloc_valid_o),
      .alloc_ready_i    (alloc_ready_i),
      .alloc_req_o      (alloc_req_o),
      .alloc_rsp_valid_i(alloc_rsp_valid_i),
      .alloc_rsp_i      (alloc_rsp_i)
  );

  // Superseded block inside pool p's scratch block (top of the bank).
  logic [NUM_LPM_POOLS-1:0] super_in_scratch;

  for (genvar p = 0; p < NUM_LPM_POOLS; p++) begin : g_pool
    localparam logic [BLOCK_PTR_W-1:0] Scratch = (p == POOL_RESULT) ? result_scratch_base(
        RESULT_DEPTH
    ) : scratch_base(
        node_bank_depth(NODE_DEPTH, p)
    );

    assign super_in_scratch[p] = plan.super_base[p] >= Scratch;
  end

  // ---------------------------------------------------------------------------
  // Scratch blocks (delete only): one per pool; which build uses it and when
  // it is retired. Busy (old keys may read it) is tracked in ilx_lpm_upd_scratch.
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      move_q          <= 1'b0;
      scratch_used_q  <= 1'b0;
      scratch_pool_q  <= '0;
      scratch_stuck_q <= '0;
    end else begin
      // The walk runs after the drain: no key can reach what it met.
      scratch_stuck_q <= scratch_stuck_q & ~walk_scratch_met_i;
      if (state_q == S_IDLE) begin
        move_q         <= 1'b0;
        scratch_used_q <= 1'b0;
      end
      if (scratch_take) begin
        scratch_used_q <= 1'b1;
        scratch_pool_q <= need_pool;
      end
      if ((state_q == S_BUILD_WAIT) && (state_d == S_FREE)) begin
        scratch_used_q <= 1'b0;  // never made visible
      end
      if ((state_q == S_MOVE_ALLOC) && (state_d == S_MOVE_BUILD)) begin
        move_q <= 1'b1;
      end
      if ((state_q == S_PUSH) && push_any && push_scratch) begin
        scratch_stuck_q[push_pool] <= 1'b0;
      end
      if ((state_q == S_MOVE_FREE) && (state_d == S_CPL)) begin
        // Scratch went bad under the moved array: the delete stands (it was made
        // visible), the array stays in scratch and that scratch is retired.
        scratch_stuck_q[scratch_pool_q] <= 1'b1;
      end
    end
  end

  // Scratch goes out of reach of new keys: after the move-out write (its
  // epoch), or when an array left in a retired scratch block is superseded
  // (the epoch of this command's write). Old keys may still read it.
  always_comb begin
    scratch_mark_valid_o = 1'b0;
    scratch_mark_pool_o  = scratch_pool_q;
    scratch_mark_epoch_o = epoch_i;
    if ((state_q == S_VIS_EPOCH) && epoch_moved && move_q) begin
      scratch_mark_valid_o = 1'b1;
    end else if ((state_q == S_PUSH) && push_any && push_scratch) begin
      scratch_mark_valid_o = 1'b1;
      scratch_mark_pool_o  = push_pool;
      scratch_mark_epoch_o = cpl_epoch_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Copy jobs: the plan's, or the move out of scratch
  // ---------------------------------------------------------------------------
  logic [INT_BM_W-1:0] int_onehot;
  assign int_onehot = INT_BM_W'(1) << int_bit_q;

  for (genvar k = 0; k < LEVELS; k++) begin : g_jobs
    localparam logic [NODE_PTR_W-1:0] NodeScratch = NODE_PTR_W'(scratch_base(
        node_bank_depth(NODE_DEPTH, k)
    ));

    always_comb begin
      node_job_o[k] = '0;
      if (!move_q) begin
        if (plan.copy_job.valid && (plan.copy_bank == LEVEL_W'(k))) begin
          node_job_o[k] = plan.copy_job;
        end else if (plan.single_mask[k]) begin
          node_job_o[k].valid     = 1'b1;
          node_job_o[k].mode      = NODE_INSERT;
          node_job_o[k].new_count = 7'd1;
        end
      end else if (scratch_pool_q == LPM_POOL_W'(k)) begin
        node_job_o[k].valid     = 1'b1;
        node_job_o[k].mode      = NODE_COPY;
        node_job_o[k].src_base  = NodeScratch;
        node_job_o[k].new_count = plan.copy_job.new_count;
      end
    end
    assign node_start_o[k] = ((state_q == S_BUILD) || (state_q == S_MOVE_BUILD)) &&
        node_job_o[k].valid;
    assign node_dst_o[k] = pool_base[k][NODE_PTR_W-1:0];

    // New node at level k of a chain: the prefix's bit at L, else the path
    // child's ext bit and the next level's new block.
    always_comb begin
      node_ins_o[k] = '0;
      if (LEVEL_W'(k) == level_q) begin
        node_ins_o[k].int_bitmap  = int_onehot;
        node_ins_o[k].result_base = pool_base[POOL_RESULT];
      end else if (k + 1 < LEVELS) begin
        node_ins_o[k].ext_bitmap = EXT_BM_W'(1) << prefix_chunk(prefix_q, LEVEL_W'(k));
        node_ins_o[k].child_base = pool_base[(k+1)%LEVELS][NODE_PTR_W-1:0];
      end
    end
  end

  always_comb begin
    res_job_o = '0;
    if (!move_q) begin
      res_job_o = plan.res_job;
    end else if (scratch_pool_q == LPM_POOL_W'(POOL_RESULT)) begin
      res_job_o.valid     = 1'b1;
      res_job_o.mode      = RES_COPY;
      res_job_o.src_base  = ResScratch;
      res_job_o.old_count = plan.res_job.new_count;
      res_job_o.new_count = plan.res_job.new_count;
    end
  end
  assign res_start_o = ((state_q == S_BUILD) || (state_q == S_MOVE_BUILD)) && res_job_o.valid;
  assign res_dst_o   = pool_base[POOL_RESULT];

  always_comb begin
    build_busy = res_busy_i;
    build_err  = res_job_o.valid && res_err_i;
    for (int k = 0; k < LEVELS; k++) begin
      build_busy = build_busy || node_busy_i[k];
      build_err  = build_err || (node_job_o[k].valid && node_err_i[k]);
    end
  end

  // ---------------------------------------------------------------------------
  // Visible write (V1: every copy acked; V2: under the grant)
  // ---------------------------------------------------------------------------
  ilx_node_t      vis_node;
  ilx_vrf_entry_t vis_vrf;
  always_comb begin
    vis_node = plan.vis_node;
    vis_vrf  = plan.vis_vrf;
    case (plan.vis_patch)
      PATCH_CHILD:  vis_node.child_base = pool_base[plan.vis_patch_pool][NODE_PTR_W-1:0];
      PATCH_RESULT: vis_node.result_base = pool_base[POOL_RESULT];
      PATCH_ROOT:   vis_vrf.root_ptr = pool_base[0][ROOT_PTR_W-1:0];
      default:      ;
    endcase
  end

  always_comb begin
    vis_vrf_req_o          = '0;
    vis_vrf_req_o.valid    = (state_q == S_VIS_WR) && plan.vis_is_vrf;
    vis_vrf_req_o.write    = 1'b1;
    vis_vrf_req_o.visible  = 1'b1;
    vis_vrf_req_o.addr     = {cmd_q.vrf, cmd_q.af};
    vis_vrf_req_o.data     = vis_vrf;
    vis_node_req_o         = '0;
    vis_node_req_o.valid   = (state_q == S_VIS_WR) && !plan.vis_is_vrf;
    vis_node_req_o.write   = 1'b1;
    vis_node_req_o.visible = 1'b1;
    vis_node_req_o.addr    = plan.vis_addr;
    vis_node_req_o.data    = vis_node;
  end
  assign vis_node_bank_o = plan.vis_bank;
  assign vis_acked = plan.vis_is_vrf ? vis_vrf_ack_i : vis_node_ack_i;

  // Held from V1 until the epoch has moved past the write. A scratch delete
  // completes with the epoch of its first write (the one that removed the
  // route); the second only moves the array out of scratch.
  assign vis_req_o = (state_q == S_VIS_REQ) || (state_q == S_VIS_WR) ||
      ((state_q == S_VIS_EPOCH) && !epoch_moved);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_epoch_q <= '0;
      cpl_epoch_q <= '0;
      vis_done_q  <= 1'b0;
      push_left_q <= '0;
    end else begin
      if (state_q == S_IDLE) begin
        vis_done_q <= 1'b0;
      end
      if ((state_q == S_VIS_WR) && vis_acked) begin
        ack_epoch_q <= epoch_i;  // increments in the next cycle
      end
      if ((state_q == S_VIS_EPOCH) && epoch_moved && !move_q) begin
        cpl_epoch_q <= epoch_i;
        vis_done_q  <= 1'b1;
        push_left_q <= plan.super_valid;
      end
      if ((state_d == S_CPL) && (state_q != S_CPL) && !vis_done_q) begin
        cpl_epoch_q <= epoch_i;
      end
      if (dfl_valid_o && dfl_ready_i) begin
        push_left_q[push_pool] <= 1'b0;
      end
      if ((state_q == S_PUSH) && push_any && push_scratch) begin
        push_left_q[push_pool] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Deferred-free push of superseded blocks, after the epoch moved (R1)
  // ---------------------------------------------------------------------------
  always_comb begin
    push_pool = '0;
    push_any  = 1'b0;
    for (int p = NUM_LPM_POOLS - 1; p >= 0; p--) begin
      if (push_left_q[p]) begin
        push_pool = LPM_POOL_W'(p);
        push_any  = 1'b1;
      end
    end
  end

  // An array left in a retired scratch block (see S_MOVE_FREE) is not the
  // allocator's block: when it is superseded, scratch is given back instead.
  assign push_scratch = super_in_scratch[push_pool];
  assign dfl_valid_o  = (state_q == S_PUSH) && push_any && !push_scratch;
  always_comb begin
    dfl_o       = '0;
    dfl_o.pool  = POOL_W'(push_pool);
    dfl_o.base  = plan.super_base[push_pool];
    dfl_o.order = plan.super_order[push_pool];
    dfl_o.epoch = cpl_epoch_q;
  end

  // ---------------------------------------------------------------------------
  // Flush walk hand-off and completion
  // ---------------------------------------------------------------------------
  logic push_last;
  assign push_last      = (state_q == S_PUSH) && !push_any;
  assign walk_start_o   = (push_last && is_flush && plan.walk) || (state_q == S_RCL_START);
  assign walk_reclaim_o = is_reclaim;
  assign walk_root_o    = NODE_PTR_W'(probe_vrf.root_ptr);
  assign walk_vrf_o     = cmd_q.vrf;
  assign walk_af_o      = cmd_q.af;
  assign walk_epoch_o   = cpl_epoch_q;
  assign rebuild_o      = (state_q == S_RCL_PULSE);
  assign ctx_o          = {cmd_q.vrf, cmd_q.af};

  assign cpl_valid_o    = (state_q == S_CPL);
  always_comb begin
    cpl_o        = '0;
    cpl_o.opcode = cmd_q.opcode;
    cpl_o.status = status_q;
    cpl_o.tag    = cmd_q.tag;
    cpl_o.epoch  = cpl_epoch_q;
    cpl_o.data   = is_reclaim ? walk_words_i : '0;
  end

endmodule
