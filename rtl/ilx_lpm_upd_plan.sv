// Route update planner: from the command and its probe path, decide the case
// (architecture section 8 table), the new and superseded blocks, the copy jobs
// and the visible word. Four registered steps, and for a replace a read of the
// old entry's result word; inputs are held by the caller.
module ilx_lpm_upd_plan
  import ilx_pkg::*;
  import ilx_lpm_upd_pkg::*;
(
    input logic clk,
    input logic rst_ni,
    input logic start_i,
    output logic done_o,
    output plan_t plan_o,
    // command, checked and masked
    input ilx_opcode_e cmd_op_i,
    input logic [LEN_W-1:0] cmd_len_i,
    input logic [LEVEL_W-1:0] cmd_level_i,  // L = ceil(len/6)-1
    input logic [6:0] cmd_int_bit_i,  // int_bitmap bit of the prefix at L
    input logic [PREFIX_W-1:0] cmd_prefix_i,
    input logic [NH_W-1:0] cmd_nh_i,
    input logic cmd_default_valid_i,
    // probe path
    input ilx_vrf_entry_t probe_vrf_i,
    input logic probe_vrf_uncorr_i,
    input logic probe_node_uncorr_i,
    input logic [LEVEL_W-1:0] probe_last_level_i,  // deepest node returned
    input ilx_node_t probe_last_node_i,
    input logic probe_keep_valid_i,  // an ancestor above L keeps content
    input logic [LEVEL_W-1:0] probe_keep_level_i,
    input ilx_node_t probe_keep_node_i,
    input logic [NODE_PTR_W-1:0] probe_addr_i[LEVELS],
    // replace: read of the old entry's result word (result update port)
    output ilx_result_upd_req_t nh_rd_req_o,
    input logic nh_rd_ack_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input ilx_result_upd_rsp_t nh_rd_rsp_i  // a corrected word needs nothing more
    /* verilator lint_on UNUSEDSIGNAL */
);

  typedef enum logic [2:0] {
    P_IDLE,
    P_MASK,
    P_COUNT,
    P_SUM,
    P_NH_REQ,
    P_NH_WAIT,
    P_NH_CMP,
    P_DECIDE
  } plan_state_e;

  plan_state_e                state_q;
  plan_state_e                state_d;

  // Step 1: masked bitmaps
  logic                       hit_q;
  logic        [INT_BM_W-1:0] int_all_q;
  logic        [INT_BM_W-1:0] int_below_q;
  logic        [EXT_BM_W-1:0] ext_last_below_q;
  logic        [EXT_BM_W-1:0] ext_keep_below_q;
  logic        [  STRIDE-1:0] chunk_last_q;
  logic        [  STRIDE-1:0] chunk_keep_q;
  // Step 2: partial popcounts (126-bit counts split in two halves)
  logic        [         6:0] int_all_lo_q;
  logic        [         6:0] int_all_hi_q;
  logic        [         6:0] int_below_lo_q;
  logic        [         6:0] int_below_hi_q;
  logic        [         6:0] n_last_q;
  // An index below a chunk is at most 63: bit 6 of these counts is always 0.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [         6:0] p_last_q;
  logic        [         6:0] n_keep_q;
  logic        [         6:0] p_keep_q;
  /* verilator lint_on UNUSEDSIGNAL */
  // Step 3: totals
  logic        [   CNT_W-1:0] m_q;  // entries of node L
  logic        [   CNT_W-1:0] i_q;  // index of the prefix's entry
  // Old next hop of the entry an insert replaces
  logic                       same_default_q;  // len 0: default set to this next hop
  logic                       nh_read;
  logic                       nh_uncorr_q;
  logic        [    NH_W-1:0] old_nh_q;
  logic                       same_nh_q;

  plan_t                      plan_q;
  plan_t                      plan_d;
  logic                       done_q;

  logic                       step_mask;
  logic                       step_count;
  logic                       step_sum;
  logic                       step_decide;

  assign step_mask   = (state_q == P_MASK);
  assign step_count  = (state_q == P_COUNT);
  assign step_sum    = (state_q == P_SUM);
  assign step_decide = (state_q == P_DECIDE);

  always_comb begin
    state_d = state_q;
    case (state_q)
      P_IDLE:    if (start_i) state_d = P_MASK;
      P_MASK:    state_d = P_COUNT;
      P_COUNT:   state_d = P_SUM;
      P_SUM:     state_d = nh_read ? P_NH_REQ : P_DECIDE;
      P_NH_REQ:  if (nh_rd_ack_i) state_d = P_NH_WAIT;
      P_NH_WAIT: if (nh_rd_rsp_i.valid) state_d = P_NH_CMP;
      P_NH_CMP:  state_d = P_DECIDE;
      P_DECIDE:  state_d = P_IDLE;
      default:   state_d = P_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= P_IDLE;
      done_q  <= 1'b0;
    end else begin
      state_q <= state_d;
      done_q  <= step_decide;
    end
  end

  // Step 1
  logic [STRIDE-1:0] chunk_last;
  logic [STRIDE-1:0] chunk_keep;
  assign chunk_last = prefix_chunk(cmd_prefix_i, probe_last_level_i);
  assign chunk_keep = prefix_chunk(cmd_prefix_i, probe_keep_level_i);

  always_ff @(posedge clk) begin
    if (step_mask) begin
      hit_q            <= probe_last_node_i.int_bitmap[cmd_int_bit_i];
      int_all_q        <= probe_last_node_i.int_bitmap;
      int_below_q      <= probe_last_node_i.int_bitmap & ((INT_BM_W'(1) << cmd_int_bit_i) - 1'b1);
      ext_last_below_q <= probe_last_node_i.ext_bitmap & ((EXT_BM_W'(1) << chunk_last) - 1'b1);
      ext_keep_below_q <= probe_keep_node_i.ext_bitmap & ((EXT_BM_W'(1) << chunk_keep) - 1'b1);
      chunk_last_q     <= chunk_last;
      chunk_keep_q     <= chunk_keep;
      same_default_q   <= probe_vrf_i.default_valid && (probe_vrf_i.default_nh == cmd_nh_i);
    end
  end

  // Step 2
  always_ff @(posedge clk) begin
    if (step_count) begin
      int_all_lo_q   <= popcount64(int_all_q[63:0]);
      int_all_hi_q   <= popcount64({2'b00, int_all_q[INT_BM_W-1:64]});
      int_below_lo_q <= popcount64(int_below_q[63:0]);
      int_below_hi_q <= popcount64({2'b00, int_below_q[INT_BM_W-1:64]});
      n_last_q       <= popcount64(probe_last_node_i.ext_bitmap);
      p_last_q       <= popcount64(ext_last_below_q);
      n_keep_q       <= popcount64(probe_keep_node_i.ext_bitmap);
      p_keep_q       <= popcount64(ext_keep_below_q);
    end
  end

  // Step 3
  always_ff @(posedge clk) begin
    if (step_sum) begin
      m_q <= int_all_lo_q + int_all_hi_q;
      i_q <= int_below_lo_q + int_below_hi_q;
    end
  end

  // Replace (node L holds the prefix, path readable): read the entry's result
  // word, so that the same next hop changes nothing. The copy would read the
  // word anyway; the decision waits on a flop of the corrected lane.
  assign nh_read = (cmd_op_i == OP_ROUTE_INSERT) && hit_q && (cmd_len_i != '0) &&
      !probe_vrf_uncorr_i && probe_vrf_i.root_valid && !probe_node_uncorr_i &&
      !(probe_last_level_i < cmd_level_i);

  always_comb begin
    nh_rd_req_o       = '0;
    nh_rd_req_o.valid = (state_q == P_NH_REQ);
    nh_rd_req_o.addr  = probe_last_node_i.result_base | RESULT_PTR_W'(i_q[CNT_W-1:2]);
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      nh_uncorr_q <= 1'b0;
      same_nh_q   <= 1'b0;
    end else if (step_sum) begin
      nh_uncorr_q <= 1'b0;
      same_nh_q   <= 1'b0;
    end else begin
      if ((state_q == P_NH_WAIT) && nh_rd_rsp_i.valid) nh_uncorr_q <= nh_rd_rsp_i.ecc_uncorr;
      if (state_q == P_NH_CMP) same_nh_q <= !nh_uncorr_q && (old_nh_q == cmd_nh_i);
    end
  end
  always_ff @(posedge clk) begin
    if ((state_q == P_NH_WAIT) && nh_rd_rsp_i.valid) old_nh_q <= nh_rd_rsp_i.data.nh[i_q[1:0]];
  end

  // Step 4: the case table
  logic                is_insert;
  logic                is_delete;
  logic                root_valid;
  logic [ LEVEL_W-1:0] level_l;  // L
  logic [   CNT_W-1:0] m_new;
  logic [   CNT_W-1:0] n_keep_new;
  logic                from_root;  // chain starts at a new root / collapse reaches the VRF
  logic [ LEVEL_W-1:0] first_new;  // level of the first new node (chain)
  logic [ LEVEL_W-1:0] first_gone;  // first emptied single-node array (collapse)
  logic [ LEVEL_W-1:0] keep_next;  // A+1
  logic [INT_BM_W-1:0] int_onehot;
  logic [EXT_BM_W-1:0] ext_last_onehot;
  logic [EXT_BM_W-1:0] ext_keep_onehot;

  assign is_insert       = (cmd_op_i == OP_ROUTE_INSERT);
  assign is_delete       = (cmd_op_i == OP_ROUTE_DELETE);
  assign root_valid      = probe_vrf_i.root_valid;
  assign level_l         = cmd_level_i;
  assign int_onehot      = INT_BM_W'(1) << cmd_int_bit_i;
  assign ext_last_onehot = EXT_BM_W'(1) << chunk_last_q;
  assign ext_keep_onehot = EXT_BM_W'(1) << chunk_keep_q;
  assign n_keep_new      = n_keep_q - 1'b1;
  assign keep_next       = probe_keep_level_i + 1'b1;

  always_comb begin
    plan_d           = '0;
    plan_d.kind      = KIND_DONE;
    plan_d.status    = ST_OK;
    plan_d.vis_patch = PATCH_NONE;
    m_new            = m_q;
    from_root        = 1'b0;
    first_new        = '0;
    first_gone       = '0;

    if (cmd_op_i == OP_ROUTE_FLUSH) begin
      // The new entry does not depend on the old one, readable or not.
      plan_d.kind                  = KIND_VRF;
      plan_d.vis_is_vrf            = 1'b1;
      plan_d.vis_vrf.default_valid = cmd_default_valid_i;
      plan_d.vis_vrf.default_nh    = cmd_default_valid_i ? cmd_nh_i : '0;
      plan_d.walk                  = !probe_vrf_uncorr_i && root_valid;
    end else if (probe_vrf_uncorr_i) begin
      plan_d.status = ST_ECC_ERROR;
    end else if (cmd_len_i == '0) begin
      plan_d.vis_is_vrf = 1'b1;
      plan_d.vis_vrf    = probe_vrf_i;
      if (is_insert && same_default_q) begin
        plan_d.status = ST_REPLACED;  // same default: nothing to write
      end else if (is_insert) begin
        plan_d.kind                  = KIND_VRF;
        plan_d.status                = probe_vrf_i.default_valid ? ST_REPLACED : ST_OK;
        plan_d.vis_vrf.default_valid = 1'b1;
        plan_d.vis_vrf.default_nh    = cmd_nh_i;
      end else if (probe_vrf_i.default_valid) begin
        plan_d.kind                  = KIND_VRF;
        plan_d.vis_vrf.default_valid = 1'b0;
        plan_d.vis_vrf.default_nh    = '0;
      end else begin
        plan_d.status = ST_NOT_FOUND;
      end
    end else if (root_valid && probe_node_uncorr_i) begin
      plan_d.status = ST_ECC_ERROR;
    end else if (!root_valid || (probe_last_level_i < level_l)) begin
      if (is_delete) begin
        plan_d.status = ST_NOT_FOUND;
      end else begin
        // Case 4: grow the child array of the last node (or add a root) and
        // hang a chain of single nodes down to L with a one-entry result array.
        plan_d.kind = KIND_CHAIN;
        from_root   = !root_valid;
        first_new   = from_root ? '0 : probe_last_level_i + 1'b1;
        for (int k = 0; k < LEVELS; k++) begin
          if ((k >= 32'(first_new)) && (k <= 32'(level_l))) begin
            plan_d.alloc_need[k]  = 1'b1;
            plan_d.alloc_order[k] = '0;
            plan_d.single_mask[k] = 1'b1;
          end
        end
        if (!from_root) begin
          plan_d.copy_bank              = first_new;
          plan_d.single_mask[first_new] = 1'b0;
          plan_d.alloc_order[first_new] = node_order(n_last_q + 1'b1);
          plan_d.copy_job.valid         = 1'b1;
          plan_d.copy_job.mode          = NODE_INSERT;
          plan_d.copy_job.src_base      = probe_last_node_i.child_base;
          plan_d.copy_job.new_count     = n_last_q + 1'b1;
          plan_d.copy_job.pos           = 6'(p_last_q);
          if (n_last_q != '0) begin
            plan_d.super_valid[first_new] = 1'b1;
            plan_d.super_base[first_new]  = BLOCK_PTR_W'(probe_last_node_i.child_base);
            plan_d.super_order[first_new] = node_order(n_last_q);
          end
          plan_d.vis_bank            = probe_last_level_i;
          plan_d.vis_addr            = probe_addr_i[probe_last_level_i];
          plan_d.vis_node            = probe_last_node_i;
          plan_d.vis_node.ext_bitmap = probe_last_node_i.ext_bitmap | ext_last_onehot;
          plan_d.vis_patch           = PATCH_CHILD;
          plan_d.vis_patch_pool      = LPM_POOL_W'(first_new);
        end else begin
          plan_d.vis_is_vrf         = 1'b1;
          plan_d.vis_vrf            = probe_vrf_i;
          plan_d.vis_vrf.root_valid = 1'b1;
          plan_d.vis_patch          = PATCH_ROOT;
          plan_d.vis_patch_pool     = '0;
        end
        plan_d.alloc_need[POOL_RESULT]  = 1'b1;
        plan_d.alloc_order[POOL_RESULT] = '0;
        plan_d.res_job.valid            = 1'b1;
        plan_d.res_job.mode             = RES_INSERT;
        plan_d.res_job.new_count        = 7'd1;
        plan_d.res_job.nh               = cmd_nh_i;
      end
    end else if (nh_uncorr_q) begin
      // Set only by this command's replace read, as is same_nh_q.
      plan_d.status = ST_ECC_ERROR;  // the replaced entry's word is unreadable
    end else if (same_nh_q) begin
      plan_d.status = ST_REPLACED;  // same next hop: nothing to build or write
    end else if (is_insert || hit_q) begin
      // Node L exists. Cases 3 and 5: rebuild its result array.
      if (is_insert && hit_q) begin
        plan_d.status       = ST_REPLACED;
        plan_d.res_job.mode = RES_REPLACE;
        m_new               = m_q;
      end else if (is_insert) begin
        plan_d.res_job.mode = RES_INSERT;
        m_new               = m_q + 1'b1;
      end else begin
        plan_d.res_job.mode = RES_REMOVE;
        m_new               = m_q - 1'b1;
      end
      plan_d.vis_bank = level_l;
      plan_d.vis_addr = probe_addr_i[level_l];
      plan_d.vis_node = probe_last_node_i;
      if (is_delete && (m_new == '0) && (n_last_q == '0)) begin
        // Case 6: node L empties; cut the chain at the deepest kept ancestor A.
        plan_d.kind       = KIND_COLLAPSE;
        plan_d.scratch_ok = 1'b1;
        from_root         = !probe_keep_valid_i;
        first_gone        = from_root ? LEVEL_W'(1) : keep_next + 1'b1;
        for (int k = 1; k < LEVELS; k++) begin
          if ((k >= 32'(first_gone)) && (k <= 32'(level_l))) begin
            plan_d.super_valid[k] = 1'b1;
            plan_d.super_base[k]  = BLOCK_PTR_W'(probe_addr_i[k]);
            plan_d.super_order[k] = '0;
          end
        end
        plan_d.super_valid[POOL_RESULT] = 1'b1;
        plan_d.super_base[POOL_RESULT]  = probe_last_node_i.result_base;
        plan_d.super_order[POOL_RESULT] = '0;
        if (from_root) begin
          plan_d.super_valid[0]     = 1'b1;
          plan_d.super_base[0]      = BLOCK_PTR_W'(probe_addr_i[0]);
          plan_d.super_order[0]     = '0;
          plan_d.vis_is_vrf         = 1'b1;
          plan_d.vis_vrf            = probe_vrf_i;
          plan_d.vis_vrf.root_valid = 1'b0;
          plan_d.vis_vrf.root_ptr   = '0;
        end else begin
          plan_d.super_valid[keep_next] = 1'b1;
          plan_d.super_base[keep_next]  = BLOCK_PTR_W'(probe_keep_node_i.child_base);
          plan_d.super_order[keep_next] = node_order(n_keep_q);
          plan_d.vis_bank               = probe_keep_level_i;
          plan_d.vis_addr               = probe_addr_i[probe_keep_level_i];
          plan_d.vis_node               = probe_keep_node_i;
          plan_d.vis_node.ext_bitmap    = probe_keep_node_i.ext_bitmap & ~ext_keep_onehot;
          if (n_keep_new != '0) begin
            plan_d.alloc_need[keep_next]  = 1'b1;
            plan_d.alloc_order[keep_next] = node_order(n_keep_new);
            plan_d.copy_bank              = keep_next;
            plan_d.copy_job.valid         = 1'b1;
            plan_d.copy_job.mode          = NODE_REMOVE;
            plan_d.copy_job.src_base      = probe_keep_node_i.child_base;
            plan_d.copy_job.new_count     = n_keep_new;
            plan_d.copy_job.pos           = 6'(p_keep_q);
            plan_d.vis_patch              = PATCH_CHILD;
            plan_d.vis_patch_pool         = LPM_POOL_W'(keep_next);
          end else begin
            plan_d.vis_node.child_base = '0;
          end
        end
      end else begin
        plan_d.kind       = KIND_RESULT;
        plan_d.scratch_ok = is_delete;
        if (plan_d.res_job.mode == RES_INSERT) begin
          plan_d.vis_node.int_bitmap = probe_last_node_i.int_bitmap | int_onehot;
        end else if (plan_d.res_job.mode == RES_REMOVE) begin
          plan_d.vis_node.int_bitmap = probe_last_node_i.int_bitmap & ~int_onehot;
        end
        if (m_q != '0) begin
          plan_d.super_valid[POOL_RESULT] = 1'b1;
          plan_d.super_base[POOL_RESULT]  = probe_last_node_i.result_base;
          plan_d.super_order[POOL_RESULT] = result_order(m_q);
        end
        if (m_new != '0) begin
          plan_d.alloc_need[POOL_RESULT]  = 1'b1;
          plan_d.alloc_order[POOL_RESULT] = result_order(m_new);
          plan_d.res_job.valid            = 1'b1;
          plan_d.res_job.src_base         = probe_last_node_i.result_base;
          plan_d.res_job.old_count        = m_q;
          plan_d.res_job.new_count        = m_new;
          plan_d.res_job.index            = i_q;
          plan_d.res_job.nh               = cmd_nh_i;
          plan_d.vis_patch                = PATCH_RESULT;
          plan_d.vis_patch_pool           = LPM_POOL_W'(POOL_RESULT);
        end else begin
          plan_d.vis_node.result_base = '0;
        end
      end
    end else begin
      plan_d.status = ST_NOT_FOUND;  // delete: node L holds no such prefix
    end

    plan_d.super_count = '0;
    for (int p = 0; p < NUM_LPM_POOLS; p++) begin
      plan_d.super_count = plan_d.super_count + SUPER_CNT_W'(plan_d.super_valid[p]);
    end
  end

  always_ff @(posedge clk) begin
    if (step_decide) begin
      plan_q <= plan_d;
    end
  end

  assign done_o = done_q;
  assign plan_o = plan_q;

endmodule
