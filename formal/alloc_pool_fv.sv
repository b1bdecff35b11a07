// Formal harness of ilx_alloc_pool: two superblocks, a fault-free map RAM and a
// shadow of the allocated blocks (start word -> order), immediate assertions.
module alloc_pool_fv
  import ilx_pkg::*;
  import ilx_alloc_pkg::*;
#(
    parameter int unsigned DEPTH         = 128,
    parameter bit          SCRATCH_EN    = 1'b1,
    parameter int unsigned SCRATCH_BASE  = 96,
    parameter int unsigned SCRATCH_ORDER = 5
) (
    input logic                   clk,
    input logic                   rst_ni,
    input logic                   req_valid,
    input ilx_alloc_req_t         req,
    input logic                   pending,
    input logic                   rel_valid,
    input logic [BLOCK_PTR_W-1:0] rel_base,
    input logic [    ORDER_W-1:0] rel_order,
    input logic                   chk_valid,
    input logic [BLOCK_PTR_W-1:0] chk_base,
    input logic [    ORDER_W-1:0] chk_order
);
  localparam int unsigned NUM_SB = DEPTH / SB_WORDS;
  localparam int unsigned SB_W = $clog2(NUM_SB);
  localparam int unsigned MAP_CHECK_W = secded_check_w(MAP_DATA_W);
  localparam int unsigned OP_LAT = 9;
  localparam int unsigned ACCEPT_BOUND = 3 * (OP_LAT + 1);

  logic                          req_ready;
  logic                          rsp_valid;
  ilx_alloc_rsp_t                rsp;
  logic                          rel_ready;
  logic                          rel_done;
  logic                          chk_ready;
  logic                          chk_rsp_valid;
  logic                          chk_rsp_ok;
  logic                          map_ce;
  logic                          map_we;
  logic [              SB_W-1:0] map_addr;
  logic [        MAP_DATA_W-1:0] map_wdata;
  logic [        MAP_DATA_W-1:0] map_rdata_q;
  logic [      FREE_WORDS_W-1:0] free_words;
  logic                          init_done;
  logic                          busy;
  ilx_ecc_evt_t                  ecc;

  ilx_alloc_pool #(
      .DEPTH        (DEPTH),
      .POOL_ID      (0),
      .SCRATCH_EN   (SCRATCH_EN),
      .SCRATCH_BASE (SCRATCH_BASE),
      .SCRATCH_ORDER(SCRATCH_ORDER)
  ) u_pool (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .req_valid_i    (req_valid),
      .req_ready_o    (req_ready),
      .req_i          (req),
      .rsp_valid_o    (rsp_valid),
      .rsp_o          (rsp),
      .pending_i      (pending),
      .rel_valid_i    (rel_valid),
      .rel_ready_o    (rel_ready),
      .rel_base_i     (rel_base),
      .rel_order_i    (rel_order),
      .rel_done_o     (rel_done),
      .chk_valid_i    (chk_valid),
      .chk_ready_o    (chk_ready),
      .chk_base_i     (chk_base),
      .chk_order_i    (chk_order),
      .chk_rsp_valid_o(chk_rsp_valid),
      .chk_rsp_ok_o   (chk_rsp_ok),
      .map_ce_o       (map_ce),
      .map_we_o       (map_we),
      .map_addr_o     (map_addr),
      .map_wdata_o    (map_wdata),
      .map_rcode_i    ({{MAP_CHECK_W{1'b0}}, map_rdata_q}),
      .map_rsyndrome_i('0),
      .free_words_o   (free_words),
      .init_done_o    (init_done),
      .busy_o         (busy),
      .ecc_o          (ecc)
  );

  // Fault-free map RAM, contents arbitrary until the sweep writes them.
  logic [NUM_SB-1:0][MAP_DATA_W-1:0] mem;
  always_ff @(posedge clk) begin
    if (map_ce && map_we) mem[map_addr] <= map_wdata;
    if (map_ce && !map_we) map_rdata_q <= mem[map_addr];
  end

  // ---------------------------------------------------------------------------
  // Environment: reset in the first cycle; requesters hold until taken.
  // ---------------------------------------------------------------------------
  logic           first_q = 1'b1;
  logic           req_wait_q;
  logic           rel_wait_q;
  logic           chk_wait_q;
  ilx_alloc_req_t req_q;
  logic [BLOCK_PTR_W-1:0] rel_base_q, chk_base_q;
  logic [ORDER_W-1:0] rel_order_q, chk_order_q;
  logic           pending_q;
  always_ff @(posedge clk) begin
    first_q <= 1'b0;
    req_wait_q <= rst_ni & req_valid & ~req_ready;
    rel_wait_q <= rst_ni & rel_valid & ~rel_ready;
    chk_wait_q <= rst_ni & chk_valid & ~chk_ready;
    req_q <= req;
    rel_base_q <= rel_base;
    rel_order_q <= rel_order;
    chk_base_q <= chk_base;
    chk_order_q <= chk_order;
    pending_q <= pending;
  end

  always_comb begin
    assume (rst_ni == !first_q);
    if (req_wait_q) assume (req_valid && req == req_q);
    if (rel_wait_q) assume (rel_valid && rel_base == rel_base_q && rel_order == rel_order_q);
    if (chk_wait_q) assume (chk_valid && chk_base == chk_base_q && chk_order == chk_order_q);
  end

  // ---------------------------------------------------------------------------
  // Shadow of the allocated blocks and the operation in flight
  // ---------------------------------------------------------------------------
  logic [      DEPTH-1:0]                 start_s;
  logic [      DEPTH-1:0][   ORDER_W-1:0] order_s;
  logic [      DEPTH-1:0]                 occ_s;  // derived
  logic [      DEPTH-1:0][NUM_ORDERS-1:0] cover_s;  // blocks covering each word
  logic [            1:0]                 op_src;  // 0 port, 1 release, 2 check
  logic                                   op_alloc;
  logic [BLOCK_PTR_W-1:0]                 op_base;
  logic [    ORDER_W-1:0]                 op_order;
  logic                                   op_live;
  logic [            3:0]                 op_age;
  logic [ NUM_ORDERS-1:0]                 fit;  // an aligned free block of the order
  logic [           31:0]                 used_words;  // allocated words, scratch included

  always_comb begin
    for (int w = 0; w < DEPTH; w++) begin
      for (int o = 0; o < NUM_ORDERS; o++) begin
        int start;
        start = w & ~((1 << o) - 1);
        cover_s[w][o] = start_s[start] && order_s[start] == ORDER_W'(o);
      end
      occ_s[w] = |cover_s[w];
    end
  end

  function automatic logic shadow_exact(input logic [BLOCK_PTR_W-1:0] base,
                                        input logic [ORDER_W-1:0] order);
    return base < BLOCK_PTR_W'(DEPTH) && order <= ORDER_W'(MAX_ORDER) && start_s[base] &&
        order_s[base] == order;
  endfunction

  // free_block[o][i]: every word of aligned block i of order o is free
  logic [NUM_ORDERS-1:0][DEPTH-1:0] free_block;
  always_comb begin
    free_block = '0;
    for (int o = 0; o < NUM_ORDERS; o++) begin
      for (int i = 0; i < (DEPTH >> o); i++) begin
        free_block[o][i] = 1'b1;
        for (int w = i << o; w < (i + 1) << o; w++) if (occ_s[w]) free_block[o][i] = 1'b0;
      end
      fit[o] = |free_block[o];
    end
  end

  function automatic logic shadow_block_free(input logic [BLOCK_PTR_W-1:0] base,
                                             input logic [ORDER_W-1:0] order);
    return order <= ORDER_W'(MAX_ORDER) && base < BLOCK_PTR_W'(DEPTH) &&
        free_block[order][base>>order];
  endfunction

  logic port_fire;
  logic retry_fire;
  logic rel_fire;
  logic chk_fire;
  assign port_fire = req_valid & req_ready;
  assign retry_fire = u_pool.grant[0] & u_pool.parked_q;
  assign rel_fire = rel_valid & rel_ready;
  assign chk_fire = chk_valid & chk_ready;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      start_s <= '0;
      order_s <= '0;
      if (SCRATCH_EN) begin
        start_s[SCRATCH_BASE] <= 1'b1;
        order_s[SCRATCH_BASE] <= ORDER_W'(SCRATCH_ORDER);
      end
      used_words <= SCRATCH_EN ? (1 << SCRATCH_ORDER) : 0;
      op_live <= 1'b0;
      op_age <= '0;
      op_src <= '0;
      op_alloc <= 1'b0;
      op_base <= '0;
      op_order <= '0;
    end else begin
      if (op_live) op_age <= op_age + 1'b1;
      if (op_live && op_age == 4'(OP_LAT)) op_live <= 1'b0;
      if (port_fire || retry_fire || rel_fire || chk_fire) begin
        op_live <= 1'b1;
        op_age <= 4'd1;  // cycles since the accept
      end
      // a parked alloc retries with the request the pool holds
      if (port_fire || retry_fire) begin
        op_src <= 2'd0;
        op_alloc <= (port_fire ? req.op : u_pool.port_req_q.op) == ALLOC_OP_ALLOC;
        op_base <= port_fire ? req.base : u_pool.port_req_q.base;
        op_order <= port_fire ? req.order : u_pool.port_req_q.order;
      end
      if (rel_fire) begin
        op_src <= 2'd1;
        op_alloc <= 1'b0;
        op_base <= rel_base;
        op_order <= rel_order;
      end
      if (chk_fire) begin
        op_src <= 2'd2;
        op_alloc <= 1'b0;
        op_base <= chk_base;
        op_order <= chk_order;
      end
      if (rsp_valid && rsp.status == ALLOC_OK) begin
        if (op_alloc) begin
          start_s[rsp.base] <= 1'b1;
          order_s[rsp.base] <= op_order;
          used_words <= used_words + (1 << op_order);
        end else begin
          start_s[op_base] <= 1'b0;
          used_words <= used_words - (1 << op_order);
        end
      end
      if (rel_done && shadow_exact(op_base, op_order)) begin
        start_s[op_base] <= 1'b0;
        used_words <= used_words - (1 << op_order);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // Allocated words counted from the shadow: a sum tree over aligned blocks,
  // so a block allocated or freed changes one subtree.
  localparam int unsigned LOG_DEPTH = $clog2(DEPTH);
  logic [LOG_DEPTH:0][DEPTH-1:0][LOG_DEPTH:0] occ_sum;
  logic [LOG_DEPTH:0] occ_count;
  always_comb begin
    occ_sum = '0;
    for (int w = 0; w < DEPTH; w++) occ_sum[0][w] = (LOG_DEPTH + 1)'(occ_s[w]);
    for (int l = 1; l <= LOG_DEPTH; l++) begin
      for (int i = 0; i < (DEPTH >> l); i++) begin
        occ_sum[l][i] = occ_sum[l-1][2*i] + occ_sum[l-1][2*i+1];
      end
    end
    occ_count = occ_sum[LOG_DEPTH][0];
  end

  // Waiting release and check: cycles waited, and operations of the other
  // sources taken meanwhile (round robin lets at most two pass).
  int unsigned rel_wait_cycles;
  int unsigned chk_wait_cycles;
  int unsigned rel_passed;
  int unsigned chk_passed;
  logic        rel_waiting;
  logic        chk_waiting;
  assign rel_waiting = rel_valid & ~rel_ready & init_done;
  assign chk_waiting = chk_valid & ~chk_ready & init_done;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_wait_cycles <= 0;
      chk_wait_cycles <= 0;
      rel_passed <= 0;
      chk_passed <= 0;
    end else begin
      rel_wait_cycles <= rel_waiting ? rel_wait_cycles + 1 : 0;
      chk_wait_cycles <= chk_waiting ? chk_wait_cycles + 1 : 0;
      rel_passed <= !rel_waiting ? 0 : rel_passed + 32'(port_fire || retry_fire || chk_fire);
      chk_passed <= !chk_waiting ? 0 : chk_passed + 32'(port_fire || retry_fire || rel_fire);
    end
  end

  // Cycles a source can have waited: the rest of the operation in flight when
  // it started waiting (up to OP_LAT), then OP_LAT + 1 per operation let pass.
  function automatic logic wait_ok(input int unsigned waited, input int unsigned passed);
    if (op_live && passed == 0) return waited + 1 <= 32'(op_age);
    if (op_live) return waited <= OP_LAT + (OP_LAT + 1) * (passed - 1) + 32'(op_age);
    return waited <= OP_LAT + (OP_LAT + 1) * passed;
  endfunction

  always_comb begin
`ifndef COUNT  // the counting run checks conservation only
    if (rst_ni) begin
      // never handed out twice: aligned, inside the pool, no overlap
      if (rsp_valid && op_alloc && rsp.status == ALLOC_OK) begin
        a_alloc_aligned :
        assert (op_order <= ORDER_W'(MAX_ORDER) && rsp.base < BLOCK_PTR_W'(DEPTH) &&
                (rsp.base & BLOCK_PTR_W'((1 << op_order) - 1)) == '0);
        a_alloc_no_overlap : assert (shadow_block_free(rsp.base, op_order));
      end
      // out of memory only when no aligned free block is left, and not while
      // deferred blocks of the pool are queued
      if (rsp_valid && op_alloc && rsp.status != ALLOC_OK) begin
        a_oom_no_fit : assert (op_order > ORDER_W'(MAX_ORDER) || !fit[op_order]);
        a_oom_status : assert (rsp.status == ALLOC_OOM);
        if (op_order <= ORDER_W'(MAX_ORDER)) a_oom_not_pending : assert (!pending_q);
      end
      // exact frees: accepted exactly when the block is allocated; so every
      // allocated block can be freed, once
      if (rsp_valid && !op_alloc) begin
        a_free_exact : assert ((rsp.status == ALLOC_OK) == shadow_exact(op_base, op_order));
        if (rsp.status != ALLOC_OK) begin
          a_free_status : assert (rsp.status == ALLOC_BAD_BLOCK);
          // a bad free changes nothing (map, counter and shadow below agree)
          a_bad_free_no_write : assert (!map_we);
        end
      end
      if (rel_done) a_release_exact : assert (u_pool.ok_q == shadow_exact(op_base, op_order));
      if (chk_rsp_valid) begin
        a_check_exact : assert (chk_rsp_ok == shadow_exact(op_base, op_order));
        a_check_no_write : assert (!map_we);
      end
      // responses come from the operation in flight, at fixed latency
      a_rsp_latency : assert (!rsp_valid || (op_live && op_src == 2'd0 && op_age == 4'(OP_LAT)));
      a_rel_latency : assert (!rel_done || (op_live && op_src == 2'd1 && op_age == 4'(OP_LAT)));
      a_chk_latency :
      assert (!chk_rsp_valid || (op_live && op_src == 2'd2 && op_age == 4'(OP_LAT)));
      a_op_done :
      assert (!(op_live && op_age == 4'(OP_LAT)) || rsp_valid || rel_done || chk_rsp_valid ||
              u_pool.park_q);
      a_one_op : assert (!(op_live && (port_fire || retry_fire || rel_fire || chk_fire)));
      // progress: a waiting release or check is taken within the bound
      a_rel_accept_bound : assert (rel_wait_cycles <= ACCEPT_BOUND);
      a_chk_accept_bound : assert (chk_wait_cycles <= ACCEPT_BOUND);
      a_rel_passed : assert (rel_passed <= 2 && (rel_passed < 2 || u_pool.rr_last_q == 2'd0));
      a_chk_passed : assert (chk_passed <= 2 && (chk_passed < 2 || u_pool.rr_last_q == 2'd1));
      assert (rel_passed == 0 || u_pool.rr_last_q != 2'd1);
      assert (chk_passed == 0 || u_pool.rr_last_q != 2'd2);
      assert (!op_live || u_pool.rr_last_q == op_src);
      if (rel_wait_cycles != 0) assert (wait_ok(rel_wait_cycles, rel_passed));
      if (chk_wait_cycles != 0) assert (wait_ok(chk_wait_cycles, chk_passed));
    end
    // invariants: the operation tracked here is the one in the pool
    if (rst_ni) begin
      assert (u_pool.stage_q <= 4'd10);  // ST_WRITE
      assert (u_pool.rr_last_q <= 2'd2);
      assert (init_done == (u_pool.stage_q != 4'd0));
      assert (op_live == (u_pool.stage_q >= 4'd2));
      if (op_live) begin
        assert (32'(u_pool.stage_q) == 32'(op_age) + 1);
        assert (u_pool.op_src_q == op_src && u_pool.op_base_q == op_base &&
                u_pool.op_order_q == op_order && (u_pool.op_kind_q == 2'd0) == op_alloc);
      end
      assert (!u_pool.parked_q || u_pool.port_req_q.op == ALLOC_OP_ALLOC);
      if (op_live && op_src == 2'd0) begin
        assert ((u_pool.port_req_q.op == ALLOC_OP_ALLOC) == op_alloc &&
                u_pool.port_req_q.order == op_order && u_pool.port_req_q.base == op_base);
      end
      assert (!(u_pool.parked_q && op_live && op_src == 2'd0));
      // releases free, checks check, the port allocates or frees
      if (op_live) begin
        assert (op_src <= 2'd2);
        assert (u_pool.op_kind_q == ((op_src == 2'd1) ? 2'd1 : (op_src == 2'd2) ? 2'd2 :
                                     op_alloc ? 2'd0 : 2'd1));
      end
    end
    // invariants: each stage register holds what its stage computed
    if (rst_ni && op_live) begin
      if (u_pool.stage_q >= 4'd2) begin
        for (int o = 0; o < NUM_ORDERS; o++) begin
          assert (u_pool.group_hit_q[o][0] == (u_pool.summary_q[0] == ORDER_W'(o) ||
                                               u_pool.summary_q[1] == ORDER_W'(o)));
          assert (u_pool.order_any_q[o] == u_pool.group_hit_q[o][0]);
        end
      end
      if (u_pool.stage_q >= 4'd3 && !op_alloc) begin
        assert (u_pool.sb_q == op_base[SB_OFF_W+:SB_W] && u_pool.read_q == u_pool.base_valid &&
                u_pool.win_mask_q == block_mask(op_base[SB_OFF_W-1:0], op_order));
      end
      if (u_pool.stage_q >= 4'd3 && op_alloc) begin
        assert (u_pool.found_q == |u_pool.order_cand);
        if (u_pool.found_q) begin
          assert (u_pool.pick_order_q <= ORDER_W'(MAX_ORDER) &&
                  u_pool.order_first[u_pool.pick_order_q]);
        end
      end
      if (u_pool.stage_q >= 4'd4 && op_alloc) begin
        assert (u_pool.read_q == u_pool.found_q);
        if (u_pool.read_q) assert (u_pool.summary_q[u_pool.sb_q] == u_pool.pick_order_q);
      end
      if (u_pool.stage_q == 4'd5 && u_pool.read_q) assert (map_rdata_q == mem[u_pool.sb_q]);
      if (u_pool.stage_q >= 4'd6 && u_pool.read_q) begin
        assert (u_pool.code_q[MAP_DATA_W-1:0] == mem[u_pool.sb_q] && u_pool.syndrome_q == '0);
      end
      if (u_pool.stage_q >= 4'd7) begin
        assert (u_pool.map_q == (u_pool.read_q ? mem[u_pool.sb_q] : '0) && !u_pool.corr_q &&
                !u_pool.uncorr_q);
      end
      if (u_pool.stage_q >= 4'd8 && op_alloc) begin
        assert (u_pool.avail_q == u_pool.avail_d && u_pool.pref_q == u_pool.pref_d);
      end
      if (u_pool.stage_q >= 4'd8 && !op_alloc) begin
        assert (u_pool.ok_q == (u_pool.read_q &&
                                exact_block(u_pool.map_q, op_base[SB_OFF_W-1:0], op_order)));
      end
      if (u_pool.stage_q >= 4'd9 && op_alloc) begin
        assert (u_pool.onehot_q == first_onehot64(u_pool.sel_vec) &&
                u_pool.sel_any_q == |u_pool.sel_vec);
      end
      if (u_pool.stage_q == 4'd10 && op_alloc) begin
        assert (u_pool.ok_q == u_pool.alloc_ok && u_pool.write_q == u_pool.alloc_ok);
        assert (u_pool.park_q == (!u_pool.alloc_ok && op_order <= ORDER_W'(MAX_ORDER) &&
                                  op_src == 2'd0 && pending_q));
        if (u_pool.alloc_ok) begin
          assert (u_pool.new_map_q.occ == (u_pool.map_q.occ | u_pool.place_mask) &&
                  u_pool.new_map_q.start == (u_pool.map_q.start | u_pool.place_start) &&
                  u_pool.rsp_base_q == BLOCK_PTR_W'({u_pool.sb_q, u_pool.place_off}));
        end else begin
          assert (u_pool.new_map_q == u_pool.map_q && u_pool.rsp_base_q == '0);
        end
      end
      if (u_pool.stage_q == 4'd10 && !op_alloc) begin
        assert (!u_pool.park_q && u_pool.rsp_base_q == '0);
        if (op_src != 2'd2 && u_pool.ok_q) begin
          assert (u_pool.write_q && u_pool.new_map_q.occ == (u_pool.map_q.occ & ~u_pool.win_mask_q)
                  && u_pool.new_map_q.start == (u_pool.map_q.start & ~u_pool.win_mask_q));
        end else begin
          assert (!u_pool.write_q && u_pool.new_map_q == u_pool.map_q);
        end
      end
    end
    // invariants of the sweep: words below the sweep pointer are initialized,
    // nothing is allocated but the scratch block
    if (rst_ni && u_pool.stage_q == 4'd0) begin
      for (int sb = 0; sb < NUM_SB; sb++) begin
        if (sb < 32'(u_pool.sweep_sb_q)) begin
          assert (mem[sb] == init_word(sb, SCRATCH_EN, SCRATCH_BASE, ORDER_W'(SCRATCH_ORDER)));
          assert (u_pool.summary_q[sb] == largest_free_order(
                  init_word(sb, SCRATCH_EN, SCRATCH_BASE, ORDER_W'(SCRATCH_ORDER)).occ));
        end
      end
      for (int w = 0; w < DEPTH; w++) begin
        if (SCRATCH_EN && w == SCRATCH_BASE) begin
          assert (start_s[w] && order_s[w] == ORDER_W'(SCRATCH_ORDER));
        end else begin
          assert (!start_s[w]);
        end
      end
      assert (32'(free_words) == DEPTH - (SCRATCH_EN ? (1 << SCRATCH_ORDER) : 0));
      assert (used_words == (SCRATCH_EN ? (1 << SCRATCH_ORDER) : 0));
      assert (!u_pool.parked_q);
    end
`endif
    if (rst_ni && init_done) begin
`ifdef COUNT
      // never lost: free words plus allocated words (scratch included) is the
      // pool (counting: bounded proof)
      a_conservation : assert (32'(free_words) + 32'(used_words) == DEPTH);
      a_used_words : assert (used_words == 32'(occ_count));
`endif
`ifndef COUNT
      // invariants: map words and summaries agree with the shadow
      for (int w = 0; w < DEPTH; w++) begin
        assert (mem[w/SB_WORDS][w%SB_WORDS] == occ_s[w]);
        assert (mem[w/SB_WORDS][SB_WORDS+w%SB_WORDS] == start_s[w]);
        assert ((cover_s[w] & (cover_s[w] - 1'b1)) == '0);  // at most one block
        assert (!start_s[w] || (order_s[w] <= ORDER_W'(MAX_ORDER) &&
                                (w & ((1 << order_s[w]) - 1)) == 0));  // aligned block
      end
      for (int s = 0; s < NUM_SB; s++) begin
        assert (u_pool.summary_q[s] == largest_free_order(mem[s][SB_WORDS-1:0]));
      end
`endif
    end
  end

endmodule
