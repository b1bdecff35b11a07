// Update slots, global epoch and visible-write grant (rule V2); ACL commands in
// order: alloc/free, pool repair, staged bank writes drained in update slots,
// root flips.
module ilx_commit
  import ilx_pkg::*;
#(
    parameter int unsigned RULES_PER_BUCKET = DEF_RULES_PER_BUCKET,
    parameter int unsigned ACL_STAGE_DEPTH  = DEF_ACL_STAGE_DEPTH,
    parameter int unsigned ACL_TABLES       = DEF_ACL_TABLES,
    parameter int unsigned CUT_DEPTH        = DEF_CUT_DEPTH,
    parameter int unsigned RULE_ROWS        = DEF_RULE_ROWS
) (
    input  logic                                 clk,
    input  logic                                 rst_ni,
    input  logic                                 init_done_i,
    input  logic              [SLOT_RATIO_W-1:0] regs_commit_slot_ratio_i,
    // slots
    output logic                                 commit_key_reserved_o,
    output logic                                 commit_slot_phase_o,
    input  logic                                 upd_busy_i,
    // epoch and grant
    output logic              [     EPOCH_W-1:0] commit_epoch_o,
    input  logic                                 key_commit_older_inflight_i,
    input  logic                                 upd_commit_vis_req_i,
    output logic                                 commit_upd_vis_gnt_o,
    input  logic                                 lpm_commit_vis_done_i,
    // ACL commands and completions (ilx_regs)
    input  logic                                 regs_commit_cmd_valid_i,
    output logic                                 commit_regs_cmd_ready_o,
    input  ilx_acl_cmd_t                         regs_commit_cmd_i,
    output logic                                 commit_regs_cpl_valid_o,
    input  logic                                 regs_commit_cpl_ready_i,
    output ilx_cpl_t                             commit_regs_cpl_o,
    // ACL allocator ports, pools 12..18 (ilx_alloc)
    output logic                                 commit_alloc_req_valid_o    [   NUM_ACL_POOLS],
    input  logic                                 alloc_commit_req_ready_i    [   NUM_ACL_POOLS],
    output ilx_alloc_req_t                       commit_alloc_req_o          [   NUM_ACL_POOLS],
    input  logic                                 alloc_commit_rsp_valid_i    [   NUM_ACL_POOLS],
    input  ilx_alloc_rsp_t                       alloc_commit_rsp_i          [   NUM_ACL_POOLS],
    output logic                                 commit_alloc_dfl_valid_o,
    input  logic                                 alloc_commit_dfl_ready_i,
    output ilx_dfl_entry_t                       commit_alloc_dfl_o,
    input  logic                                 alloc_commit_dfl_rsp_valid_i,
    input  ilx_alloc_status_e                    alloc_commit_dfl_rsp_i,
    // ACL pipe write ports
    output ilx_cut_upd_req_t                     commit_acl_cut_req_o        [      CUT_LEVELS],
    input  logic                                 acl_commit_cut_ack_i        [      CUT_LEVELS],
    output ilx_rule_upd_req_t                    commit_acl_rule_req_o       [RULES_PER_BUCKET],
    input  logic                                 acl_commit_rule_ack_i       [RULES_PER_BUCKET],
    output ilx_root_wr_t                         commit_acl_root_wr_o,
    // status
    output logic                                 commit_acl_busy_o,
    // ECC events of the rule staging RAM
    output ilx_ecc_evt_t                         commit_regs_ecc_o
);
  // Cycles after an epoch increment in which no new grant is made: the
  // requester drops its request and the in-flight counters switch tag.
  localparam int unsigned GNT_GAP = 2;
  localparam int unsigned GAP_W = $clog2(GNT_GAP + 1);

  typedef enum logic {
    GNT_ROUTE = 1'b0,
    GNT_FLIP  = 1'b1
  } gnt_owner_e;

  // ---------------------------------------------------------------------------
  // Reserved slot: one cycle in every SLOT_RATIO while update work is pending
  // (the slot generator shared with ilx_em_top, on its own counter).
  // ---------------------------------------------------------------------------
  logic update_pending;
  logic acl_busy;

  assign update_pending = upd_busy_i | acl_busy;

  ilx_slot_gen u_slot_gen (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .enable_i        (init_done_i),
      .slot_ratio_i    (regs_commit_slot_ratio_i),
      .phase_ext_i     (1'b0),
      .phase_i         (1'b0),
      .update_pending_i(update_pending),
      .slot_phase_o    (commit_slot_phase_o),
      .reserved_o      (commit_key_reserved_o)
  );

  // ---------------------------------------------------------------------------
  // Epoch and visible-write grant (V2). One grant at a time, only with no older
  // key in flight; held until the write is performed. The epoch increments and
  // the grant drops on the same edge, the cycle after the write.
  // ---------------------------------------------------------------------------
  logic       [EPOCH_W-1:0] epoch_q;
  logic                     gnt_q;
  gnt_owner_e               gnt_owner_q;
  gnt_owner_e               gnt_last_q;
  logic       [  GAP_W-1:0] gnt_gap_q;
  logic                     gnt_free;
  logic                     gnt_issue;
  gnt_owner_e               gnt_pick;
  logic                     vis_write_done;
  logic                     flip_req;
  logic                     flip_gnt;
  logic                     flip_done;

  assign gnt_free  = !gnt_q && (gnt_gap_q == '0) && !key_commit_older_inflight_i;
  assign gnt_issue = gnt_free && (upd_commit_vis_req_i || flip_req);

  // Alternate when both ask: the one not granted last wins.
  always_comb begin
    if (upd_commit_vis_req_i && flip_req) begin
      gnt_pick = (gnt_last_q == GNT_ROUTE) ? GNT_FLIP : GNT_ROUTE;
    end else if (flip_req) begin
      gnt_pick = GNT_FLIP;
    end else begin
      gnt_pick = GNT_ROUTE;
    end
  end

  assign commit_upd_vis_gnt_o = gnt_q && (gnt_owner_q == GNT_ROUTE);
  assign flip_gnt = gnt_q && (gnt_owner_q == GNT_FLIP);
  assign vis_write_done = (commit_upd_vis_gnt_o && lpm_commit_vis_done_i) ||
                          (flip_gnt && flip_done);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q     <= '0;
      gnt_q       <= 1'b0;
      gnt_owner_q <= GNT_ROUTE;
      gnt_last_q  <= GNT_FLIP;
      gnt_gap_q   <= '0;
    end else begin
      if (vis_write_done) begin
        epoch_q   <= epoch_q + 1'b1;
        gnt_q     <= 1'b0;
        gnt_gap_q <= GAP_W'(GNT_GAP);
      end else if (gnt_issue) begin
        gnt_q       <= 1'b1;
        gnt_owner_q <= gnt_pick;
        gnt_last_q  <= gnt_pick;
      end else if (gnt_gap_q != '0) begin
        gnt_gap_q <= gnt_gap_q - 1'b1;
      end
    end
  end

  assign commit_epoch_o = epoch_q;

  // ---------------------------------------------------------------------------
  // ACL command head. Commands are taken in order from the input, which holds
  // a command stable until it is taken; one that can't proceed holds those
  // behind it. ALLOC, FREE and FLIP complete in order through one register;
  // writes complete from their bank once in memory.
  // ---------------------------------------------------------------------------
  localparam int unsigned NUM_BANKS = CUT_LEVELS + RULES_PER_BUCKET;
  localparam int unsigned NUM_CPL_SRC = 1 + NUM_BANKS;  // 0: in-order completions
  localparam int unsigned CPL_SRC_W = $clog2(NUM_CPL_SRC);

  typedef enum logic [1:0] {
    PH_START,     // first cycle(s): issue the request
    PH_WAIT,      // request taken, waiting for the allocator's answer
    PH_FLIP_DONE  // root written; the epoch has incremented
  } head_phase_e;

  ilx_acl_cmd_t                                           cmd;
  head_phase_e                                            phase_q;
  logic                                                   is_free;
  logic                                                   is_node;
  logic                                                   is_rule;
  logic                                                   is_flip;
  logic                                                   is_pool_op;
  ilx_alloc_op_e                                          pool_op;
  logic                                                   pool_ok;
  logic                                                   order_ok;
  logic                                                   base_ok;
  logic                                                   root_ok;
  logic                                                   node_ok;
  logic                                                   cmd_ok;
  logic                                                   head_retire;
  logic                                                   alloc_fire;
  logic                                                   alloc_rsp_hit;
  logic                                                   dfl_fire;
  logic                                                   dfl_rsp_hit;
  ilx_alloc_rsp_t                                         alloc_rsp;
  logic                                                   ord_valid_q;
  ilx_cpl_t                                               ord_cpl_q;
  logic                                                   ord_load;
  ilx_cpl_t                                               ord_cpl_d;
  logic           [       NUM_BANKS-1:0]                  stage_push;
  logic           [       NUM_BANKS-1:0]                  stage_ready;
  logic           [       NUM_BANKS-1:0]                  stage_empty;
  logic           [       NUM_BANKS-1:0]                  stage_req_valid;
  logic           [       NUM_BANKS-1:0]                  stage_ack;
  logic           [       NUM_BANKS-1:0]                  stage_done_valid;
  logic           [       NUM_BANKS-1:0][      TAG_W-1:0] stage_done_tag;
  logic           [       NUM_BANKS-1:0]                  stage_done_uncorr;
  logic           [       NUM_BANKS-1:0]                  stage_done_take;
  logic                                                   all_stages_empty;
  logic           [RULES_PER_BUCKET-1:0][RULE_DATA_W-1:0] rule_req_data;
  logic           [      CUT_LEVELS-1:0][ CUT_DATA_W-1:0] cut_req_data;

  assign cmd = regs_commit_cmd_i;
  assign is_free = regs_commit_cmd_valid_i && (cmd.opcode == OP_ACL_FREE);
  assign is_node = regs_commit_cmd_valid_i && (cmd.opcode == OP_ACL_WRITE_NODE);
  assign is_rule = regs_commit_cmd_valid_i && (cmd.opcode == OP_ACL_WRITE_RULE);
  assign is_flip = regs_commit_cmd_valid_i && (cmd.opcode == OP_ACL_FLIP);
  // ALLOC, REBUILD and CLAIM are one request and one answer of the pool
  assign is_pool_op = regs_commit_cmd_valid_i && ((cmd.opcode == OP_ACL_ALLOC) ||
                                                  (cmd.opcode == OP_ACL_REBUILD) ||
                                                  (cmd.opcode == OP_ACL_CLAIM));

  always_comb begin
    case (cmd.opcode)
      OP_ACL_REBUILD: pool_op = cmd.order[0] ? ALLOC_OP_RB_END : ALLOC_OP_RB_OPEN;  // phase
      OP_ACL_CLAIM:   pool_op = ALLOC_OP_CLAIM;
      default:        pool_op = ALLOC_OP_ALLOC;
    endcase
  end

  // Width of a cut field; 0 for a code that names no field.
  function automatic logic [7:0] cut_field_width(input ilx_acl_field_e field);
    case (field)
      ACL_FIELD_SRC:   return 8'd64;
      ACL_FIELD_DST:   return 8'd128;
      ACL_FIELD_SPORT: return 8'd16;
      ACL_FIELD_DPORT: return 8'd16;
      ACL_FIELD_PROTO: return 8'd8;
      ACL_FIELD_DSCP:  return 8'd6;
      ACL_FIELD_FLAGS: return 8'd8;
      default:         return 8'd0;
    endcase
  endfunction

  // One cut window: a field code in range, and its bits inside the field.
  function automatic logic cut_window_ok(input ilx_acl_field_e field, input logic [6:0] lsb,
                                         input logic [2:0] nbits);
    logic field_ok;
    logic bits_ok;
    field_ok = (field <= ACL_FIELD_FLAGS);
    bits_ok  = (nbits == '0) || ((8'(lsb) + 8'(nbits)) <= cut_field_width(field));
    return field_ok && bits_ok;
  endfunction

  // ACL_WRITE_NODE word check: a word the pipe can walk, with its child rows
  // (buckets at level 5) inside their bank.
  logic [          3:0] node_cut_bits;
  logic [CUT_PTR_W-1:0] node_last_child;
  logic                 node_last_level;

  always_comb begin
    node_cut_bits   = 4'(cmd.node.nbits_a) + 4'(cmd.node.nbits_b);
    node_last_child = cmd.node.child_base | ((CUT_PTR_W'(1) << node_cut_bits[2:0]) - 1'b1);
    node_last_level = (32'(cmd.pool) == CUT_LEVELS - 1);
    case (cmd.node.kind)
      ACL_KIND_EMPTY: node_ok = 1'b1;
      ACL_KIND_CUT: begin
        node_ok = cut_window_ok(cmd.node.field_a, cmd.node.lsb_a, cmd.node.nbits_a) &&
            cut_window_ok(cmd.node.field_b, cmd.node.lsb_b, cmd.node.nbits_b) &&
            (node_cut_bits <= 4'(CUT_MAX_BITS)) &&
            (32'(node_last_child) < (node_last_level ? RULE_ROWS : CUT_DEPTH));
      end
      ACL_KIND_LEAF: node_ok = 32'(cmd.node.child_base[RULE_ROW_W-1:0]) < RULE_ROWS;
      default: node_ok = 1'b0;
    endcase
  end

  // Range checks: an out-of-range field completes BAD_COMMAND, nothing done.
  always_comb begin
    pool_ok = 32'(cmd.pool) <= ACL_POOL_RULE;
    order_ok = 32'(cmd.order) <= MAX_ORDER;
    base_ok  = (32'(cmd.pool) == ACL_POOL_RULE) ? (32'(cmd.addr) < RULE_ROWS) :
                                                  (32'(cmd.addr) < CUT_DEPTH);
    root_ok = 1'b1;
    if (cmd.root.valid) begin
      case (cmd.root.kind)
        ACL_KIND_EMPTY: root_ok = 1'b1;
        ACL_KIND_CUT:   root_ok = 32'(cmd.root.row) < CUT_DEPTH;
        ACL_KIND_LEAF:  root_ok = 32'(cmd.root.row) < RULE_ROWS;
        default:        root_ok = 1'b0;
      endcase
    end
    cmd_ok = 1'b0;
    case (cmd.opcode)
      OP_ACL_ALLOC: cmd_ok = pool_ok && order_ok;
      OP_ACL_FREE: cmd_ok = pool_ok && order_ok && base_ok;
      OP_ACL_REBUILD: cmd_ok = pool_ok;
      // a base past the pool is the pool's BAD_BLOCK
      OP_ACL_CLAIM: cmd_ok = pool_ok && order_ok;
      OP_ACL_WRITE_NODE:
      cmd_ok = (32'(cmd.pool) < CUT_LEVELS) && (32'(cmd.addr) < CUT_DEPTH) && node_ok;
      OP_ACL_WRITE_RULE: cmd_ok = (32'(cmd.pool) < RULES_PER_BUCKET) && (32'(cmd.addr) < RULE_ROWS);
      OP_ACL_FLIP: cmd_ok = (32'(cmd.table_id) < ACL_TABLES) && root_ok;
      default: cmd_ok = 1'b0;
    endcase
  end

  // Allocator request for ALLOC, REBUILD and CLAIM, held until taken; the
  // answer may come in the same cycle. The request does not look at ready.
  logic alloc_issue;
  assign alloc_issue = is_pool_op && cmd_ok && (phase_q == PH_START) && !ord_valid_q;

  for (genvar p = 0; p < NUM_ACL_POOLS; p++) begin : g_alloc_port
    assign commit_alloc_req_valid_o[p] = alloc_issue && (32'(cmd.pool) == p);
    assign commit_alloc_req_o[p] = '{
            op: pool_op,
            order: (pool_op == ALLOC_OP_CLAIM || pool_op == ALLOC_OP_ALLOC) ? cmd.order : '0,
            base: (pool_op == ALLOC_OP_CLAIM) ? BLOCK_PTR_W'(cmd.addr) : '0
        };
  end

  always_comb begin
    alloc_rsp = '0;
    alloc_rsp_hit = 1'b0;
    alloc_fire = 1'b0;
    for (int p = 0; p < int'(NUM_ACL_POOLS); p++) begin
      if (32'(cmd.pool) == p) begin
        alloc_fire = alloc_issue && alloc_commit_req_ready_i[p];
        alloc_rsp = alloc_commit_rsp_i[p];
        alloc_rsp_hit = is_pool_op && cmd_ok && alloc_commit_rsp_valid_i[p];
      end
    end
    alloc_rsp_hit = alloc_rsp_hit && ((phase_q == PH_WAIT) || alloc_fire);
  end

  // ACL_FREE: the allocator checks the block now and releases it once no key
  // older than the current epoch is in flight.
  // The entry keeps the epoch of its first cycle while it waits to be taken.
  logic               dfl_held_q;
  logic [EPOCH_W-1:0] dfl_epoch_q;

  assign commit_alloc_dfl_valid_o = is_free && cmd_ok && (phase_q == PH_START) && !ord_valid_q;
  assign commit_alloc_dfl_o = '{
          pool: POOL_W'(POOL_CUT0 + 32'(cmd.pool)),
          base: BLOCK_PTR_W'(cmd.addr),
          order: cmd.order,
          epoch: dfl_held_q ? dfl_epoch_q : epoch_q
      };
  assign dfl_fire = commit_alloc_dfl_valid_o && alloc_commit_dfl_ready_i;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      dfl_held_q <= 1'b0;
    end else begin
      dfl_held_q <= commit_alloc_dfl_valid_o && !alloc_commit_dfl_ready_i;
    end
  end

  always_ff @(posedge clk) begin
    if (commit_alloc_dfl_valid_o && !dfl_held_q) dfl_epoch_q <= epoch_q;
  end
  assign dfl_rsp_hit = is_free && cmd_ok && alloc_commit_dfl_rsp_valid_i &&
                       ((phase_q == PH_WAIT) || dfl_fire);

  // FLIP: every earlier write in memory and its completion sent, then the
  // grant; the root is written in the first granted cycle.
  assign all_stages_empty = &stage_empty;
  assign flip_req = is_flip && cmd_ok && (phase_q == PH_START) && all_stages_empty && !ord_valid_q;
  assign flip_done = flip_gnt && flip_req;
  assign commit_acl_root_wr_o = '{valid: flip_done, table_id: cmd.table_id, root: cmd.root};

  // Staged writes: bank l for WRITE_NODE level l, CUT_LEVELS + b for rule bank b.
  always_comb begin
    for (int b = 0; b < int'(NUM_BANKS); b++) begin
      if (b < int'(CUT_LEVELS)) begin
        stage_push[b] = is_node && cmd_ok && (32'(cmd.pool) == b);
      end else begin
        stage_push[b] = is_rule && cmd_ok && (32'(cmd.pool) == b - int'(CUT_LEVELS));
      end
    end
  end

  // The in-order completion made by the head this cycle.
  always_comb begin
    ord_load  = 1'b0;
    ord_cpl_d = '{opcode: cmd.opcode, status: ST_OK, tag: cmd.tag, epoch: epoch_q, data: '0};
    if (regs_commit_cmd_valid_i && !cmd_ok) begin
      ord_load = !ord_valid_q;
      ord_cpl_d.status = ST_BAD_COMMAND;
    end else if (alloc_rsp_hit) begin
      ord_load = 1'b1;
      // ALLOC: base; REBUILD: superblocks taken, or free words returned
      ord_cpl_d.data = (alloc_rsp.status == ALLOC_OK && pool_op != ALLOC_OP_CLAIM) ?
          32'(alloc_rsp.base) : '0;
      if (alloc_rsp.status == ALLOC_OK) ord_cpl_d.status = ST_OK;
      else if (pool_op == ALLOC_OP_ALLOC) ord_cpl_d.status = ST_OUT_OF_MEMORY;
      // a repair opened twice or ended unopened
      else if (pool_op != ALLOC_OP_CLAIM) ord_cpl_d.status = ST_BAD_COMMAND;
      else if (alloc_rsp.status == ALLOC_ECC) ord_cpl_d.status = ST_ECC_ERROR;
      else ord_cpl_d.status = ST_BAD_BLOCK;
    end else if (dfl_rsp_hit) begin
      ord_load = 1'b1;
      // A free into a superblock whose map word is unreadable changes nothing.
      case (alloc_commit_dfl_rsp_i)
        ALLOC_OK:  ord_cpl_d.status = ST_OK;
        ALLOC_ECC: ord_cpl_d.status = ST_ECC_ERROR;
        default:   ord_cpl_d.status = ST_BAD_BLOCK;
      endcase
    end else if (is_flip && (phase_q == PH_FLIP_DONE)) begin
      ord_load = 1'b1;  // the epoch seen here is the flip's new epoch
    end
  end

  assign head_retire = ord_load || (|(stage_push & stage_ready));
  assign commit_regs_cmd_ready_o = head_retire;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PH_START;
    end else if (head_retire) begin
      phase_q <= PH_START;
    end else if (alloc_fire || dfl_fire) begin
      phase_q <= PH_WAIT;
    end else if (flip_done) begin
      phase_q <= PH_FLIP_DONE;
    end
  end

  // ---------------------------------------------------------------------------
  // Staging queues and bank write ports
  // ---------------------------------------------------------------------------
  for (genvar l = 0; l < CUT_LEVELS; l++) begin : g_cut_stage
    logic [CUT_PTR_W-1:0] req_row;
    ilx_commit_stage #(
        .DEPTH (ACL_STAGE_DEPTH),
        .ROW_W (CUT_PTR_W),
        .DATA_W(CUT_DATA_W)
    ) u_stage (
        .clk         (clk),
        .rst_ni      (rst_ni),
        .push_valid_i(stage_push[l]),
        .push_ready_o(stage_ready[l]),
        .push_tag_i  (cmd.tag),
        .push_addr_i (cmd.addr),
        .push_data_i (cmd.node),
        .req_valid_o (stage_req_valid[l]),
        .req_addr_o  (req_row),
        .req_data_o  (cut_req_data[l]),
        .ack_i       (stage_ack[l]),
        .done_valid_o(stage_done_valid[l]),
        .done_tag_o  (stage_done_tag[l]),
        .done_take_i (stage_done_take[l]),
        .empty_o     (stage_empty[l])
    );
    assign commit_acl_cut_req_o[l] = '{
            valid: stage_req_valid[l],
            addr: req_row,
            data: cut_req_data[l]
        };
    assign stage_ack[l] = acl_commit_cut_ack_i[l];
    assign stage_done_uncorr[l] = 1'b0;  // cut words are staged in flops
  end

  // Rule banks: one queue per bank, the rules in one shared RAM.
  logic [RULES_PER_BUCKET-1:0][RULE_ROW_W-1:0] rule_req_row;

  ilx_commit_rule_stage #(
      .BANKS(RULES_PER_BUCKET),
      .DEPTH(ACL_STAGE_DEPTH)
  ) u_rule_stage (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .push_valid_i (stage_push[NUM_BANKS-1:CUT_LEVELS]),
      .push_ready_o (stage_ready[NUM_BANKS-1:CUT_LEVELS]),
      .push_tag_i   (cmd.tag),
      .push_addr_i  (cmd.addr[RULE_ROW_W-1:0]),
      .push_data_i  (cmd.rule),
      .req_valid_o  (stage_req_valid[NUM_BANKS-1:CUT_LEVELS]),
      .req_addr_o   (rule_req_row),
      .req_data_o   (rule_req_data),
      .ack_i        (stage_ack[NUM_BANKS-1:CUT_LEVELS]),
      .done_valid_o (stage_done_valid[NUM_BANKS-1:CUT_LEVELS]),
      .done_tag_o   (stage_done_tag[NUM_BANKS-1:CUT_LEVELS]),
      .done_uncorr_o(stage_done_uncorr[NUM_BANKS-1:CUT_LEVELS]),
      .done_take_i  (stage_done_take[NUM_BANKS-1:CUT_LEVELS]),
      .empty_o      (stage_empty[NUM_BANKS-1:CUT_LEVELS]),
      .ecc_evt_o    (commit_regs_ecc_o)
  );

  for (genvar b = 0; b < RULES_PER_BUCKET; b++) begin : g_rule_port
    assign commit_acl_rule_req_o[b] = '{
            valid: stage_req_valid[CUT_LEVELS+b],
            addr: rule_req_row[b],
            data: rule_req_data[b]
        };
    assign stage_ack[CUT_LEVELS+b] = acl_commit_rule_ack_i[b];
  end

  // ---------------------------------------------------------------------------
  // Completions: the in-order register and one per bank, merged round robin
  // into the output register.
  // ---------------------------------------------------------------------------
  logic     [NUM_CPL_SRC-1:0] cpl_src_valid;
  logic     [  CPL_SRC_W-1:0] cpl_last_q;
  logic     [  CPL_SRC_W-1:0] cpl_pick;
  logic                       cpl_pick_valid;
  logic                       cpl_load;
  logic                       cpl_valid_q;
  ilx_cpl_t                   cpl_q;
  ilx_cpl_t                   cpl_pick_data;

  assign cpl_src_valid = {stage_done_valid, ord_valid_q};
  assign cpl_load = !cpl_valid_q || regs_commit_cpl_ready_i;

  // First valid source after the last one served, wrapping around.
  always_comb begin
    cpl_pick = '0;
    cpl_pick_valid = 1'b0;
    for (int i = NUM_CPL_SRC - 1; i >= 0; i--) begin
      if (cpl_src_valid[i]) begin
        cpl_pick = CPL_SRC_W'(i);
        cpl_pick_valid = 1'b1;
      end
    end
    for (int i = NUM_CPL_SRC - 1; i >= 0; i--) begin
      if (cpl_src_valid[i] && (i > int'(cpl_last_q))) cpl_pick = CPL_SRC_W'(i);
    end
  end

  always_comb begin
    cpl_pick_data = ord_cpl_q;
    if (cpl_pick != '0) begin
      cpl_pick_data.opcode = (32'(cpl_pick) <= CUT_LEVELS) ? OP_ACL_WRITE_NODE : OP_ACL_WRITE_RULE;
      // a staged rule found unreadable was written as no rule
      cpl_pick_data.status = stage_done_uncorr[cpl_pick-1'b1] ? ST_ECC_ERROR : ST_OK;
      cpl_pick_data.tag = stage_done_tag[cpl_pick-1'b1];
      cpl_pick_data.epoch = epoch_q;
      cpl_pick_data.data = '0;
    end
  end

  always_comb begin
    for (int b = 0; b < int'(NUM_BANKS); b++) begin
      stage_done_take[b] = cpl_load && cpl_pick_valid && (32'(cpl_pick) == b + 1);
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ord_valid_q <= 1'b0;
      cpl_valid_q <= 1'b0;
      cpl_last_q  <= '0;
    end else begin
      if (ord_load) ord_valid_q <= 1'b1;
      else if (cpl_load && cpl_pick_valid && (cpl_pick == '0)) ord_valid_q <= 1'b0;
      if (cpl_load) cpl_valid_q <= cpl_pick_valid;
      if (cpl_load && cpl_pick_valid) cpl_last_q <= cpl_pick;
    end
  end

  always_ff @(posedge clk) begin
    if (ord_load) ord_cpl_q <= ord_cpl_d;
    if (cpl_load && cpl_pick_valid) cpl_q <= cpl_pick_data;
  end

  assign commit_regs_cpl_valid_o = cpl_valid_q;
  assign commit_regs_cpl_o = cpl_q;

  // Work pending: a command presented or in progress, staged writes, or
  // completions not yet delivered.
  assign acl_busy = regs_commit_cmd_valid_i || (phase_q != PH_START) || ord_valid_q ||
                    !all_stages_empty || cpl_valid_q;
  assign commit_acl_busy_o = acl_busy;
endmodule
