// Formal harness of ilx_alloc_pool: two superblocks, a map RAM whose words can
// turn unreadable, rebuilds (or, with ACL_EN, repairs), and a shadow of the
// allocated blocks (start word -> order) and of the superblocks out of use;
// immediate assertions.
module alloc_pool_fv
  import ilx_pkg::*;
  import ilx_alloc_pkg::*;
#(
    parameter int unsigned DEPTH         = 128,
    parameter bit          SCRATCH_EN    = 1'b1,
    parameter int unsigned SCRATCH_BASE  = 96,
    parameter int unsigned SCRATCH_ORDER = 5,
    parameter bit          ACL_EN        = 1'b0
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
    input logic [    ORDER_W-1:0] chk_order,
    input logic                   rebuild,
    input logic                   fault_valid,  // the map word turns unreadable
    input logic [$clog2(DEPTH/SB_WORDS)-1:0] fault_sb
);
  localparam int unsigned NUM_SB = DEPTH / SB_WORDS;
  localparam int unsigned SB_W = $clog2(NUM_SB);
  localparam int unsigned MAP_CHECK_W = secded_check_w(MAP_DATA_W);
  localparam int unsigned OP_LAT = 9;
  localparam int unsigned ACCEPT_BOUND = 3 * (OP_LAT + 1);
  // even weight: no Hsiao column, not a check bit, so uncorrectable
  localparam logic [MAP_CHECK_W-1:0] UNCORR_SYNDROME = MAP_CHECK_W'(3);

  logic                          req_ready;
  logic                          rsp_valid;
  ilx_alloc_rsp_t                rsp;
  logic                          rel_ready;
  logic                          rel_done;
  logic                          chk_ready;
  logic                          chk_rsp_valid;
  logic                          chk_rsp_ok;
  logic                          chk_rsp_ecc;
  logic                          rebuild_busy;
  logic [       MAP_CHECK_W-1:0] map_rsyndrome_q;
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
      .SCRATCH_ORDER(SCRATCH_ORDER),
      .ACL_EN       (ACL_EN)
  ) u_pool (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .rebuild_i      (rebuild),
      .rebuild_busy_o (rebuild_busy),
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
      .chk_rsp_ecc_o  (chk_rsp_ecc),
      .map_ce_o       (map_ce),
      .map_we_o       (map_we),
      .map_addr_o     (map_addr),
      .map_wdata_o    (map_wdata),
      .map_rcode_i    ({{MAP_CHECK_W{1'b0}}, map_rdata_q}),
      .map_rsyndrome_i(map_rsyndrome_q),
      .free_words_o   (free_words),
      .init_done_o    (init_done),
      .busy_o         (busy),
      .ecc_o          (ecc)
  );

  // Map RAM, contents arbitrary until the sweep writes them. A word hit by a
  // fault reads with an uncorrectable syndrome until it is written again.
  logic [NUM_SB-1:0][MAP_DATA_W-1:0] mem;
  logic [NUM_SB-1:0]                 bad_q;
  always_ff @(posedge clk) begin
    if (map_ce && map_we) mem[map_addr] <= map_wdata;
    if (map_ce && !map_we) map_rdata_q <= mem[map_addr];
    if (map_ce && !map_we) map_rsyndrome_q <= bad_q[map_addr] ? UNCORR_SYNDROME : '0;
    for (int sb = 0; sb < NUM_SB; sb++) begin
      if (fault_valid && fault_sb == SB_W'(sb)) bad_q[sb] <= 1'b1;
      else if (map_ce && map_we && map_addr == SB_W'(sb)) bad_q[sb] <= 1'b0;
    end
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

  // The route engine rebuilds only while the pool is idle and nothing is
  // queued for it, and queues nothing until the sweep ends.
  always_comb begin
    assume (rst_ni == !first_q);
    if (req_wait_q) assume (req_valid && req == req_q);
    if (rel_wait_q) assume (rel_valid && rel_base == rel_base_q && rel_order == rel_order_q);
    if (chk_wait_q) assume (chk_valid && chk_base == chk_base_q && chk_order == chk_order_q);
    if (!ACL_EN) assume (req.op <= ALLOC_OP_CLAIM);  // route pool: no repair steps
    else assume (req.op <= ALLOC_OP_RB_END && !rebuild);  // ACL pool: repairs, no sweeps
    if (rebuild) assume (init_done && !busy);
    if (rebuild || rebuild_busy) assume (!rel_valid && !chk_valid && !pending);
`ifdef BASIC_OPS  // alloc, free, release and check only: no claim, map error or rebuild
    assume (!fault_valid && !rebuild && req.op != ALLOC_OP_CLAIM);
`endif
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
  logic                                   op_claim;
  logic                                   op_rb_open;  // ACL repair steps
  logic                                   op_rb_end;
  logic [         NUM_SB-1:0]             rb_s;  // under an open repair
  logic                                   open_s;
  int unsigned                            free_in_use;  // free words of superblocks in use
  int unsigned                            dead_used;  // allocated words of those out of use
  int unsigned                            rb_free;  // free words of those under repair
  logic [         NUM_SB-1:0]             dead_s;  // out of use: map word read unreadable
  logic [         NUM_SB-1:0]             dead_now;  // with this cycle's event
  logic                                   swept_q;  // a rebuild sweep ended last cycle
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

  // A recount scan (stages 11..13) follows every read that took a superblock
  // out of use; an answer held for it comes at its end.
  logic scanning;
  logic late_rsp;
  logic stale_q;  // FREE_WORDS waits for the recount
  assign scanning = u_pool.stage_q >= 4'd11;
  logic scan_wait;  // a recount cycle, or the idle cycle that starts it
  assign scan_wait = scanning || (u_pool.stage_q == 4'd1 && u_pool.recount_q);
  assign late_rsp = u_pool.stage_q == 4'd13 && u_pool.u_sb.defer_q;

  logic port_fire;
  logic retry_fire;
  logic pick_again;
  logic rel_fire;
  logic chk_fire;
  logic sweep_start;
  assign port_fire = req_valid & req_ready;
  assign retry_fire = u_pool.grant[0] & u_pool.parked_q;
  assign pick_again = u_pool.retry_go;  // alloc after an unreadable map word
  assign rel_fire = rel_valid & rel_ready;
  assign chk_fire = chk_valid & chk_ready;
  assign sweep_start = u_pool.sweep_start;

  always_comb begin
    dead_now = dead_s;
    if (ecc.valid && ecc.uncorr) dead_now[ecc.addr[SB_W-1:0]] = 1'b1;
  end

  function automatic logic valid_block(input logic [BLOCK_PTR_W-1:0] base,
                                       input logic [ORDER_W-1:0] order);
    return base < BLOCK_PTR_W'(DEPTH) && order <= ORDER_W'(MAX_ORDER) &&
        (base & BLOCK_PTR_W'((1 << order) - 1)) == '0;
  endfunction

  function automatic logic block_dead(input logic [BLOCK_PTR_W-1:0] base,
                                      input logic [ORDER_W-1:0] order);
    return valid_block(base, order) && dead_s[base[SB_OFF_W+:SB_W]];
  endfunction

  // an aligned free block of the order in a superblock in use
  logic [NUM_ORDERS-1:0] fit_in_use;
  always_comb begin
    for (int o = 0; o < NUM_ORDERS; o++) begin
      fit_in_use[o] = 1'b0;
      for (int i = 0; i < (DEPTH >> o); i++) begin
        if (free_block[o][i] && !dead_s[(i<<o)/SB_WORDS]) fit_in_use[o] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      start_s <= '0;
      order_s <= '0;
      if (SCRATCH_EN) begin
        start_s[SCRATCH_BASE] <= 1'b1;
        order_s[SCRATCH_BASE] <= ORDER_W'(SCRATCH_ORDER);
      end
      used_words <= SCRATCH_EN ? (1 << SCRATCH_ORDER) : 0;
      dead_s <= '0;
      swept_q <= 1'b0;
      stale_q <= 1'b0;
      op_live <= 1'b0;
      op_age <= '0;
      op_src <= '0;
      op_alloc <= 1'b0;
      op_claim <= 1'b0;
      op_rb_open <= 1'b0;
      op_rb_end <= 1'b0;
      rb_s <= '0;
      open_s <= 1'b0;
      op_base <= '0;
      op_order <= '0;
    end else begin
      swept_q <= u_pool.stage_q == 4'd0 && u_pool.sweep_last && init_done;
      dead_s <= dead_now;
      if (ecc.valid && ecc.uncorr) rb_s[ecc.addr[SB_W-1:0]] <= 1'b0;  // left out of the repair
      if (ecc.valid && ecc.uncorr && !dead_s[ecc.addr[SB_W-1:0]]) stale_q <= 1'b1;
      else if (u_pool.stage_q == 4'd13) stale_q <= 1'b0;
      if (op_live) op_age <= op_age + 1'b1;
      if (op_live && op_age == 4'(OP_LAT)) op_live <= 1'b0;
      if (port_fire || retry_fire || pick_again || rel_fire || chk_fire) begin
        op_live <= 1'b1;
        op_age <= 4'd1;  // cycles since the accept
      end
      // a parked alloc retries with the request the pool holds
      if (port_fire || retry_fire) begin
        op_src <= 2'd0;
        op_alloc <= (port_fire ? req.op : u_pool.port_req_q.op) == ALLOC_OP_ALLOC;
        op_claim <= (port_fire ? req.op : u_pool.port_req_q.op) == ALLOC_OP_CLAIM;
        op_rb_open <= (port_fire ? req.op : u_pool.port_req_q.op) == ALLOC_OP_RB_OPEN;
        op_rb_end <= (port_fire ? req.op : u_pool.port_req_q.op) == ALLOC_OP_RB_END;
        op_base <= port_fire ? req.base : u_pool.port_req_q.base;
        op_order <= port_fire ? req.order : u_pool.port_req_q.order;
      end
      if (rel_fire) begin
        op_src <= 2'd1;
        op_alloc <= 1'b0;
        op_claim <= 1'b0;
        op_rb_open <= 1'b0;
        op_rb_end <= 1'b0;
        op_base <= rel_base;
        op_order <= rel_order;
      end
      if (chk_fire) begin
        op_src <= 2'd2;
        op_alloc <= 1'b0;
        op_claim <= 1'b0;
        op_rb_open <= 1'b0;
        op_rb_end <= 1'b0;
        op_base <= chk_base;
        op_order <= chk_order;
      end
      if (rsp_valid && rsp.status == ALLOC_OK) begin
        if (op_alloc) begin
          start_s[rsp.base] <= 1'b1;
          order_s[rsp.base] <= op_order;
          used_words <= used_words + (1 << op_order);
        end else if (op_claim) begin
          start_s[op_base] <= 1'b1;
          order_s[op_base] <= op_order;
          used_words <= used_words + (1 << op_order);
        end else if (op_rb_open) begin
          // the maps out of use are rewritten empty and put under repair
          for (int w = 0; w < DEPTH; w++) if (dead_s[w/SB_WORDS]) start_s[w] <= 1'b0;
          used_words <= used_words - dead_used;
          rb_s <= dead_s;
          open_s <= 1'b1;
        end else if (op_rb_end) begin
          dead_s <= dead_now & ~rb_s;
          rb_s <= '0;
          open_s <= 1'b0;
        end else begin
          start_s[op_base] <= 1'b0;
          used_words <= used_words - (1 << op_order);
        end
      end
      if (rel_done && shadow_exact(op_base, op_order) && !block_dead(op_base, op_order)) begin
        start_s[op_base] <= 1'b0;
        used_words <= used_words - (1 << op_order);
      end
      // rebuild: back to the map after reset
      if (sweep_start) begin
        start_s <= '0;
        order_s <= '0;
        if (SCRATCH_EN) begin
          start_s[SCRATCH_BASE] <= 1'b1;
          order_s[SCRATCH_BASE] <= ORDER_W'(SCRATCH_ORDER);
        end
        used_words <= SCRATCH_EN ? (1 << SCRATCH_ORDER) : 0;
        dead_s <= '0;
        stale_q <= 1'b0;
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
    free_in_use = 0;
    dead_used = 0;
    rb_free = 0;
    for (int w = 0; w < DEPTH; w++) begin
      free_in_use += 32'(!occ_s[w] && !dead_s[w/SB_WORDS]);
      dead_used += 32'(occ_s[w] && dead_s[w/SB_WORDS]);
      rb_free += 32'(!occ_s[w] && rb_s[w/SB_WORDS]);
    end
  end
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
  int unsigned rel_retried;  // picks again meanwhile: each took a superblock out of use
  int unsigned chk_retried;
  int unsigned rel_scan_cycles;  // recount cycles meanwhile
  int unsigned chk_scan_cycles;
  int unsigned rel_scans_done;  // recounts ended meanwhile
  int unsigned chk_scans_done;
  int unsigned scan_elapsed;  // cycles of the current recount before this one
  localparam int unsigned SCAN_CYCLES = NUM_SB + 7;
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
      rel_retried <= 0;
      chk_retried <= 0;
      rel_scan_cycles <= 0;
      chk_scan_cycles <= 0;
      rel_scans_done <= 0;
      chk_scans_done <= 0;
      scan_elapsed <= 0;
    end else begin
      scan_elapsed <= (scan_wait && u_pool.stage_q != 4'd13) ? scan_elapsed + 1 : 0;
      rel_scans_done <= !rel_waiting ? 0 : rel_scans_done + 32'(u_pool.stage_q == 4'd13);
      chk_scans_done <= !chk_waiting ? 0 : chk_scans_done + 32'(u_pool.stage_q == 4'd13);
      rel_scan_cycles <= !rel_waiting ? 0 : rel_scan_cycles + 32'(scan_wait);
      chk_scan_cycles <= !chk_waiting ? 0 : chk_scan_cycles + 32'(scan_wait);
      rel_retried <= !rel_waiting ? 0 : rel_retried + 32'(pick_again);
      chk_retried <= !chk_waiting ? 0 : chk_retried + 32'(pick_again);
      rel_wait_cycles <= rel_waiting ? rel_wait_cycles + 1 : 0;
      chk_wait_cycles <= chk_waiting ? chk_wait_cycles + 1 : 0;
      rel_passed <= !rel_waiting ? 0 : rel_passed + 32'(port_fire || retry_fire || chk_fire);
      chk_passed <= !chk_waiting ? 0 : chk_passed + 32'(port_fire || retry_fire || rel_fire);
    end
  end

  // Cycles a source can have waited: the rest of the operation in flight when
  // it started waiting (up to OP_LAT), then OP_LAT + 1 per operation let pass
  // or alloc picking again.
  function automatic logic wait_ok(input int unsigned waited, input int unsigned passed);
    if (op_live && passed == 0) return waited + 1 <= 32'(op_age);
    if (op_live) return waited <= OP_LAT + (OP_LAT + 1) * (passed - 1) + 32'(op_age);
    return waited <= OP_LAT + (OP_LAT + 1) * passed;
  endfunction

`ifdef COVER
  // Reachability of the new paths (the assumptions leave them open).
  logic op_retried_q;
  logic rebuilt_dead_q;
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      op_retried_q   <= 1'b0;
      rebuilt_dead_q <= 1'b0;
    end else begin
      if (port_fire || retry_fire || rel_fire || chk_fire) op_retried_q <= 1'b0;
      if (pick_again) op_retried_q <= 1'b1;
      if (sweep_start) rebuilt_dead_q <= dead_s != '0;
    end
  end
  always_comb begin
    if (rst_ni && !ACL_EN) begin
      c_alloc_after_pick_again : cover (rsp_valid && op_alloc && rsp.status == ALLOC_OK && op_retried_q);
      c_free_ecc : cover (rsp_valid && !op_alloc && !op_claim && rsp.status == ALLOC_ECC);
      c_claim_ok : cover (rsp_valid && op_claim && rsp.status == ALLOC_OK);
      c_claim_bad : cover (rsp_valid && op_claim && rsp.status == ALLOC_BAD_BLOCK);
      c_release_dropped : cover (rel_done && block_dead(op_base, op_order));
      // a release whose own read finds the word unreadable, retired at the write stage
      c_release_read_uncorr : cover (rel_done && u_pool.read_q && u_pool.uncorr_q);
      c_check_ecc : cover (chk_rsp_valid && chk_rsp_ecc);
      c_rebuild_after_error : cover (swept_q && rebuilt_dead_q);
      c_late_free_ecc : cover (late_rsp && rsp_valid && !op_alloc && rsp.status == ALLOC_ECC);
      c_late_check_ecc : cover (late_rsp && chk_rsp_valid && chk_rsp_ecc);
      c_recount_done : cover (u_pool.stage_q == 4'd13 && free_words != 0 && dead_s != '0);
    end
    if (rst_ni && ACL_EN) begin
      c_acl_claim_ok : cover (rsp_valid && op_claim && rsp.status == ALLOC_OK);
      c_acl_claim_ecc : cover (rsp_valid && op_claim && rsp.status == ALLOC_ECC);
      // a claim into a superblock already left out of the repair: answered unread
      c_acl_claim_dropped : cover (rsp_valid && op_claim && rsp.status == ALLOC_ECC &&
                                   !u_pool.rb_read_q);
      c_acl_end_words : cover (rsp_valid && op_rb_end && rsp.status == ALLOC_OK && rsp.base != 0 &&
                               rsp.base != 64);
    end
  end
`endif

  logic retry_coming;
  assign retry_coming = u_pool.retry_q | (op_live && op_alloc && u_pool.stage_q >= 4'd7 &&
                                          u_pool.read_q && u_pool.uncorr_q);

  logic rebuild_q;
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) rebuild_q <= 1'b0;
    else rebuild_q <= rebuild;
  end

  always_comb begin
`ifndef COUNT  // the counting run checks conservation only
    if (rst_ni) begin
      // never handed out twice: aligned, inside the pool, no overlap, and
      // never in a superblock out of use
      if (rsp_valid && op_alloc && rsp.status == ALLOC_OK) begin
        a_alloc_aligned :
        assert (op_order <= ORDER_W'(MAX_ORDER) && rsp.base < BLOCK_PTR_W'(DEPTH) &&
                (rsp.base & BLOCK_PTR_W'((1 << op_order) - 1)) == '0);
        a_alloc_no_overlap : assert (shadow_block_free(rsp.base, op_order));
        a_alloc_in_use : assert (!dead_s[rsp.base[SB_OFF_W+:SB_W]]);
      end
      // an alloc reads only a superblock in use
      if (u_pool.stage_q == 4'd4 && op_alloc && map_ce) begin
        a_pick_in_use : assert (!map_we && !dead_now[map_addr]);
      end
      // out of memory only when no aligned free block is left in a superblock
      // in use, and not while deferred blocks of the pool are queued
      if (rsp_valid && op_alloc && rsp.status != ALLOC_OK) begin
        a_oom_no_fit : assert (op_order > ORDER_W'(MAX_ORDER) || !fit_in_use[op_order]);
        a_oom_status : assert (rsp.status == ALLOC_OOM);
        if (op_order <= ORDER_W'(MAX_ORDER)) a_oom_not_pending : assert (!pending_q);
      end
      // exact frees: accepted exactly when the block is allocated and its
      // superblock in use; ALLOC_ECC exactly when that superblock is out of use
      if (rsp_valid && !op_alloc && !op_claim) begin
        a_free_exact :
        assert ((rsp.status == ALLOC_OK) == (shadow_exact(op_base, op_order) &&
                                             !block_dead(op_base, op_order)));
        a_free_ecc : assert ((rsp.status == ALLOC_ECC) == block_dead(op_base, op_order));
        if (rsp.status != ALLOC_OK && rsp.status != ALLOC_ECC) begin
          a_free_status : assert (rsp.status == ALLOC_BAD_BLOCK);
        end
        // a refused free changes nothing (map, counter and shadow below agree)
        if (rsp.status != ALLOC_OK) a_bad_free_no_write : assert (!map_we);
      end
      // claims: exactly the named block, only when every word of it is free
      if (rsp_valid && op_claim) begin
        a_claim_free :
        assert ((rsp.status == ALLOC_OK) == (valid_block(op_base, op_order) &&
                                             shadow_block_free(op_base, op_order) &&
                                             !block_dead(op_base, op_order)));
        a_claim_ecc : assert ((rsp.status == ALLOC_ECC) == block_dead(op_base, op_order));
        if (rsp.status != ALLOC_OK && rsp.status != ALLOC_ECC) begin
          a_claim_status : assert (rsp.status == ALLOC_BAD_BLOCK);
        end
        if (rsp.status != ALLOC_OK) a_bad_claim_no_write : assert (!map_we);
      end
      if (rel_done) begin
        a_release_exact :
        assert (u_pool.ok_q == (shadow_exact(op_base, op_order) && !block_dead(op_base, op_order)));
        if (!u_pool.ok_q) a_release_no_write : assert (!map_we);
      end
      if (chk_rsp_valid) begin
        a_check_exact :
        assert (chk_rsp_ok == (shadow_exact(op_base, op_order) && !block_dead(op_base, op_order)));
        a_check_ecc : assert (chk_rsp_ecc == block_dead(op_base, op_order));
        a_check_no_write : assert (!map_we);
      end
      // superblocks out of use: exactly those read unreadable since the last
      // sweep; written by nothing but a sweep
      a_out_of_use : assert (u_pool.u_sb.out_of_use_q == dead_now);
      if (map_ce && map_we && u_pool.stage_q != 4'd0) begin
        a_no_write_out_of_use : assert (!dead_now[map_addr]);
      end
      // rebuild: busy from the next cycle; the map after it is the reset map
      if (rebuild_q) a_rebuild_busy : assert (rebuild_busy);
      if (swept_q) begin
        // a_rebuild_map: every map word and summary as after reset
        for (int sb = 0; sb < NUM_SB; sb++) begin
          assert (mem[sb] == init_word(sb, SCRATCH_EN, SCRATCH_BASE, ORDER_W'(SCRATCH_ORDER)) &&
                  u_pool.u_sb.summary_q[sb] == largest_free_order(
                      init_word(sb, SCRATCH_EN, SCRATCH_BASE, ORDER_W'(SCRATCH_ORDER)).occ));
        end
        a_rebuild_state :
        assert (u_pool.u_sb.out_of_use_q == '0 &&
                32'(free_words) == DEPTH - (SCRATCH_EN ? (1 << SCRATCH_ORDER) : 0) && init_done);
      end
      // responses come from the operation in flight, at fixed latency
      a_rsp_latency :
      assert (!rsp_valid || (op_src == 2'd0 && ((op_live && op_age == 4'(OP_LAT)) || late_rsp)));
      a_rel_latency : assert (!rel_done || (op_live && op_src == 2'd1 && op_age == 4'(OP_LAT)));
      a_chk_latency :
      assert (!chk_rsp_valid || (op_src == 2'd2 && ((op_live && op_age == 4'(OP_LAT)) || late_rsp)));
      a_op_done :
      assert (!(op_live && op_age == 4'(OP_LAT)) || rsp_valid || rel_done || chk_rsp_valid ||
              u_pool.park_q || u_pool.recount_set);
      a_late_done : assert (!late_rsp || rsp_valid || chk_rsp_valid);
      a_one_op : assert (!(op_live && (port_fire || retry_fire || pick_again || rel_fire ||
                                       chk_fire)));
      // progress: a waiting release or check is taken within the bound (each
      // pick again takes a superblock out of use, so at most NUM_SB of them)
      a_rel_accept_bound :
      assert (64'(rel_wait_cycles) <= 64'(ACCEPT_BOUND + (OP_LAT + 1) * NUM_SB) +
              64'(rel_scan_cycles));
      a_chk_accept_bound :
      assert (64'(chk_wait_cycles) <= 64'(ACCEPT_BOUND + (OP_LAT + 1) * NUM_SB) +
              64'(chk_scan_cycles));
      // a recount scan per superblock that went out of use while waiting
      // helpers: the length of a recount, and one per operation that found an
      // unreadable word
      if (!scan_wait) assert (scan_elapsed == 0);
      if (u_pool.stage_q == 4'd1 && u_pool.recount_q) assert (scan_elapsed == 0);
      if (u_pool.stage_q == 4'd11) assert (scan_elapsed == 32'(u_pool.sweep_sb_q) + 1);
      if (u_pool.stage_q == 4'd12) begin
        assert (scan_elapsed <= NUM_SB + 1 + (u_pool.scan_rd1_q ? 0 : u_pool.scan_rd2_q ? 1 :
                                              u_pool.u_sb.scan_rd3_q ? 2 :
                                              u_pool.u_sb.scan_add_q ? 3 : 4));
      end
      if (u_pool.stage_q == 4'd13) assert (scan_elapsed <= NUM_SB + 6);
      // (64-bit sums: no wrap)
      assert (64'(rel_scan_cycles) <= 64'(SCAN_CYCLES) * 64'(rel_scans_done) +
              64'(scan_wait ? scan_elapsed : 0));
      assert (64'(chk_scan_cycles) <= 64'(SCAN_CYCLES) * 64'(chk_scans_done) +
              64'(scan_wait ? scan_elapsed : 0));
      assert (64'(rel_scans_done) + 64'(scan_wait) + 64'(op_live) <=
              64'(rel_passed) + 64'(rel_retried) + 1);
      assert (64'(chk_scans_done) + 64'(scan_wait) + 64'(op_live) <=
              64'(chk_passed) + 64'(chk_retried) + 1);
      // scans while waiting: one per operation let pass or alloc picking again, and one for
      // the work the pool holds when the wait starts (a recount after an unreadable word it
      // met, or a repair step; ilx_alloc_chk counts it by that cause)
      a_rel_scan_bound :
      assert (64'(rel_scan_cycles) <= 64'(SCAN_CYCLES) * (64'(rel_passed) + 64'(rel_retried) + 1));
      a_chk_scan_bound :
      assert (64'(chk_scan_cycles) <= 64'(SCAN_CYCLES) * (64'(chk_passed) + 64'(chk_retried) + 1));
      // a pick again still to come counts its superblock already
      assert (rel_retried <= NUM_SB && chk_retried <= NUM_SB);
      assert (64'(rel_retried) + 64'(retry_coming) <= 64'($countones(dead_now)));
      assert (64'(chk_retried) + 64'(retry_coming) <= 64'($countones(dead_now)));
      a_rel_passed : assert (rel_passed <= 2 && (rel_passed < 2 || u_pool.rr_last_q == 2'd0));
      a_chk_passed : assert (chk_passed <= 2 && (chk_passed < 2 || u_pool.rr_last_q == 2'd1));
      assert (rel_passed == 0 || u_pool.rr_last_q != 2'd1);
      assert (chk_passed == 0 || u_pool.rr_last_q != 2'd2);
      assert (!(op_live || u_pool.recount_q || u_pool.retry_q) || u_pool.rr_last_q == op_src);
      if (rel_wait_cycles != 0) begin
        assert (rel_scan_cycles <= rel_wait_cycles &&
                wait_ok(rel_wait_cycles - rel_scan_cycles, rel_passed + rel_retried));
      end
      if (chk_wait_cycles != 0) begin
        assert (chk_scan_cycles <= chk_wait_cycles &&
                wait_ok(chk_wait_cycles - chk_scan_cycles, chk_passed + chk_retried));
      end
    end
    // invariants: the operation tracked here is the one in the pool
    if (rst_ni) begin
      assert (u_pool.stage_q <= 4'd13);  // ST_SCAN_END
      assert (u_pool.rr_last_q <= 2'd2 && u_pool.op_src_q <= 2'd2 && op_src <= 2'd2);
      if (!init_done) assert (u_pool.stage_q == 4'd0 && !u_pool.rebuild_pend_q && !u_pool.retry_q);
      assert (op_live == (u_pool.stage_q >= 4'd2 && u_pool.stage_q <= 4'd10));
      // recount: out of the way of every operation, one per superblock lost
      if (scanning) assert (u_pool.recount_q && u_pool.u_sb.scan_mode_q == 2'd1 && init_done);
      if (u_pool.recount_q) begin
        assert ((u_pool.stage_q == 4'd1 || scanning) && !u_pool.rebuild_pend_q);
      end
      if (u_pool.u_sb.defer_q) begin
        assert (u_pool.recount_q && !op_alloc && op_src != 2'd1 && !u_pool.ok_q &&
                u_pool.ecc_fail_q && block_dead(op_base, op_order) && !u_pool.park_q);
      end
      if (!(u_pool.stage_q == 4'd11 || u_pool.stage_q == 4'd12)) begin
        assert (!u_pool.scan_rd1_q && !u_pool.scan_rd2_q && !u_pool.u_sb.scan_rd3_q &&
                !u_pool.u_sb.scan_add_q);
      end
      // scan reads in the pipeline: in sweep order, behind the pointer
      if (u_pool.scan_rd1_q && u_pool.scan_rd2_q) begin
        assert (u_pool.u_sb.scan_sb2_q < u_pool.u_sb.scan_sb1_q);
      end
      if (u_pool.scan_rd2_q && u_pool.u_sb.scan_rd3_q) begin
        assert (u_pool.u_sb.scan_sb3_q < u_pool.u_sb.scan_sb2_q);
      end
      if (u_pool.scan_rd1_q && u_pool.u_sb.scan_rd3_q) begin
        assert (u_pool.u_sb.scan_sb3_q < u_pool.u_sb.scan_sb1_q);
      end
      if (u_pool.stage_q == 4'd11) begin
        if (u_pool.scan_rd1_q) assert (u_pool.u_sb.scan_sb1_q < u_pool.sweep_sb_q);
        if (u_pool.scan_rd2_q) assert (u_pool.u_sb.scan_sb2_q < u_pool.sweep_sb_q);
        if (u_pool.u_sb.scan_rd3_q) assert (u_pool.u_sb.scan_sb3_q < u_pool.sweep_sb_q);
        if (u_pool.sweep_sb_q == '0) assert (!u_pool.u_sb.scan_add_q);
      end
      if (u_pool.scan_rd1_q) begin
        assert (!u_pool.u_sb.out_of_use_q[u_pool.u_sb.scan_sb1_q] &&
                (map_rsyndrome_q == '0 || map_rsyndrome_q == UNCORR_SYNDROME));
      end
      if (u_pool.scan_rd2_q) begin
        assert (!u_pool.u_sb.out_of_use_q[u_pool.u_sb.scan_sb2_q] &&
                (u_pool.syndrome_q == '0 || u_pool.syndrome_q == UNCORR_SYNDROME));
      end
      if (u_pool.u_sb.scan_rd3_q) begin
        assert (!u_pool.corr_q &&
                u_pool.u_sb.out_of_use_q[u_pool.u_sb.scan_sb3_q] == u_pool.uncorr_q);
      end
      if (op_live) begin
        assert (32'(u_pool.stage_q) == 32'(op_age) + 1);
      end
      if (op_live || u_pool.retry_q || u_pool.u_sb.defer_q) begin
        assert (u_pool.op_src_q == op_src && u_pool.op_base_q == op_base &&
                u_pool.op_order_q == op_order && (u_pool.op_kind_q == 2'd0) == op_alloc &&
                (u_pool.op_kind_q == 2'd3) == op_claim);
      end
      assert (!(op_alloc && op_claim));
      if (!ACL_EN) begin
        assert (!op_rb_open && !op_rb_end && rb_s == '0 && !open_s && !u_pool.rb_read_q &&
                u_pool.u_sb.rebuilt_q == '0 && !u_pool.acl_open_q);
      end
      assert (!u_pool.parked_q || u_pool.port_req_q.op == ALLOC_OP_ALLOC);
      if ((op_live || u_pool.retry_q || u_pool.u_sb.defer_q) && op_src == 2'd0) begin
        assert ((u_pool.port_req_q.op == ALLOC_OP_ALLOC) == op_alloc &&
                (u_pool.port_req_q.op == ALLOC_OP_CLAIM) == op_claim &&
                u_pool.port_req_q.op != 2'd3 &&
                u_pool.port_req_q.order == op_order && u_pool.port_req_q.base == op_base);
      end
      assert (!(u_pool.parked_q && op_live && op_src == 2'd0));
      // pick again: right after the alloc's write stage, nothing else waits in
      if (u_pool.retry_q) begin
        assert ((u_pool.stage_q == 4'd1 || scanning) && u_pool.recount_q | (u_pool.stage_q == 4'd1)
                && init_done && !u_pool.parked_q && op_src == 2'd0 && op_alloc &&
                !u_pool.rebuild_pend_q && !u_pool.u_sb.defer_q);
      end
      // a rebuild waits one cycle in idle, then sweeps
      if (u_pool.rebuild_pend_q) begin
        assert (u_pool.stage_q == 4'd1 && !u_pool.parked_q && !u_pool.retry_q);
      end
      // one event per unreadable read, in the stage after the correction
      assert (ecc.valid == ((u_pool.stage_q == 4'd7 && u_pool.read_q && u_pool.uncorr_q) ||
                            (u_pool.u_sb.scan_rd3_q && u_pool.uncorr_q)));
      if (ecc.valid) begin
        assert (ecc.uncorr && ecc.addr == ECC_ADDR_W'(u_pool.u_sb.scan_rd3_q ?
                                                      u_pool.u_sb.scan_sb3_q : u_pool.sb_q));
      end
      // releases free, checks check, the port allocates, frees or claims
      if (op_live) begin
        assert (op_src <= 2'd2);
        assert (u_pool.op_kind_q == ((op_src == 2'd1) ? 2'd1 : (op_src == 2'd2) ? 2'd2 :
                                     op_alloc ? 2'd0 : op_claim ? 2'd3 : 2'd1));
      end
    end
    // invariants: each stage register holds what its stage computed
    if (rst_ni && op_live) begin
      if (u_pool.stage_q >= 4'd2 && u_pool.stage_q != 4'd7) begin
        for (int o = 0; o < NUM_ORDERS; o++) begin
          assert (u_pool.u_sb.group_hit_q[o][0] == (u_pool.u_sb.summary_pad[0] == ORDER_W'(o) ||
                                               u_pool.u_sb.summary_pad[1] == ORDER_W'(o)));
        end
      end
      for (int o = 0; o < NUM_ORDERS; o++) begin
        assert (u_pool.u_sb.order_any_q[o] == u_pool.u_sb.group_hit_q[o][0]);
      end
      if (u_pool.stage_q >= 4'd3 && !op_alloc) begin
        assert (u_pool.sb_q == op_base[SB_OFF_W+:SB_W] &&
                u_pool.read_q == (u_pool.u_sb.base_valid && !u_pool.dead_q) &&
                u_pool.win_mask_q == block_mask(op_base[SB_OFF_W-1:0], op_order));
        assert (u_pool.dead_q == (u_pool.u_sb.base_valid && u_pool.u_sb.out_of_use_q[u_pool.sb_q] &&
                                  !(u_pool.stage_q >= 4'd7 && u_pool.read_q && u_pool.uncorr_q)));
      end
      // a superblock read is in use until this read finds it unreadable
      if (u_pool.stage_q >= 4'd4 && u_pool.read_q) begin
        if (u_pool.stage_q <= 4'd6) assert (!u_pool.u_sb.out_of_use_q[u_pool.sb_q]);
        else assert (u_pool.u_sb.out_of_use_q[u_pool.sb_q] == u_pool.uncorr_q);
      end
      if (u_pool.stage_q >= 4'd3 && op_alloc) begin
        assert (!u_pool.dead_q);
        // within an operation free blocks only go out of use, never come back
        if (u_pool.stage_q <= 4'd7) assert (u_pool.u_sb.found_q == |u_pool.u_sb.order_cand);
        else if (!u_pool.u_sb.found_q) assert (!(|u_pool.u_sb.order_cand));
        if (u_pool.u_sb.found_q) begin
          assert (u_pool.u_sb.pick_order_q <= ORDER_W'(MAX_ORDER) &&
                  u_pool.u_sb.pick_order_q >= op_order);
          if (u_pool.stage_q <= 4'd7) assert (u_pool.u_sb.order_first[u_pool.u_sb.pick_order_q]);
        end
      end
      if (u_pool.stage_q >= 4'd4 && op_alloc) begin
        assert (u_pool.read_q == u_pool.u_sb.found_q);
        if (u_pool.read_q) begin
          assert (u_pool.u_sb.summary_q[u_pool.sb_q] == u_pool.u_sb.pick_order_q);
          if (u_pool.stage_q <= 4'd6) assert (!u_pool.u_sb.out_of_use_q[u_pool.sb_q]);
          else assert (u_pool.u_sb.out_of_use_q[u_pool.sb_q] == u_pool.uncorr_q);
        end
      end
      if (u_pool.stage_q == 4'd5 && u_pool.read_q) begin
        assert (map_rdata_q == mem[u_pool.sb_q] &&
                (map_rsyndrome_q == '0 || map_rsyndrome_q == UNCORR_SYNDROME));
      end
      if (u_pool.stage_q >= 4'd6 && u_pool.read_q) begin
        assert (u_pool.code_q[MAP_DATA_W-1:0] == mem[u_pool.sb_q] &&
                (u_pool.syndrome_q == '0 || u_pool.syndrome_q == UNCORR_SYNDROME));
      end
      if (u_pool.stage_q >= 4'd7) begin
        assert (u_pool.map_q == (u_pool.read_q ? mem[u_pool.sb_q] : '0) && !u_pool.corr_q &&
                u_pool.uncorr_q == (u_pool.read_q && u_pool.syndrome_q == UNCORR_SYNDROME));
      end
      if (u_pool.stage_q >= 4'd8 && op_alloc) begin
        assert (u_pool.avail_q == u_pool.avail_d && u_pool.pref_q == u_pool.pref_d);
        assert (!u_pool.ecc_fail_q);
      end
      if (u_pool.stage_q >= 4'd8 && !op_alloc) begin
        if (op_claim) begin
          assert (u_pool.ok_q == (u_pool.read_q && !u_pool.uncorr_q &&
                                  (u_pool.map_q.occ & u_pool.win_mask_q) == '0));
        end else begin
          assert (u_pool.ok_q == (u_pool.read_q && !u_pool.uncorr_q &&
                                  exact_block(u_pool.map_q, op_base[SB_OFF_W-1:0], op_order)));
        end
        assert (u_pool.ecc_fail_q == (u_pool.dead_q || (u_pool.read_q && u_pool.uncorr_q)));
      end
      if (u_pool.stage_q >= 4'd9 && op_alloc) begin
        assert (u_pool.onehot_q == first_onehot64(u_pool.sel_vec) &&
                u_pool.sel_any_q == |u_pool.sel_vec);
      end
      if (u_pool.stage_q == 4'd10 && op_alloc) begin
        assert (u_pool.ok_q == u_pool.alloc_ok && u_pool.write_q == u_pool.alloc_ok);
        assert (u_pool.park_q == (!u_pool.alloc_ok && !(u_pool.read_q && u_pool.uncorr_q) &&
                                  op_order <= ORDER_W'(MAX_ORDER) && op_src == 2'd0 && pending_q));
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
        if (op_src != 2'd2 && u_pool.ok_q && !op_claim) begin
          assert (u_pool.write_q && u_pool.new_map_q.occ == (u_pool.map_q.occ & ~u_pool.win_mask_q)
                  && u_pool.new_map_q.start == (u_pool.map_q.start & ~u_pool.win_mask_q));
        end else if (op_claim && u_pool.ok_q) begin
          assert (u_pool.write_q && u_pool.new_map_q.occ == (u_pool.map_q.occ | u_pool.win_mask_q)
                  && u_pool.new_map_q.start == (u_pool.map_q.start |
                                                (SB_WORDS'(1) << op_base[SB_OFF_W-1:0])));
        end else begin
          assert (!u_pool.write_q && u_pool.new_map_q == u_pool.map_q);
        end
      end
    end
    // invariants of the sweep (reset or rebuild): words below the sweep pointer
    // are initialized, nothing is allocated but the scratch block, nothing is
    // out of use
    if (rst_ni && u_pool.stage_q == 4'd0) begin
      for (int sb = 0; sb < NUM_SB; sb++) begin
        if (sb < 32'(u_pool.sweep_sb_q)) begin
          assert (mem[sb] == init_word(sb, SCRATCH_EN, SCRATCH_BASE, ORDER_W'(SCRATCH_ORDER)));
          assert (u_pool.u_sb.summary_q[sb] == largest_free_order(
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
      assert (!u_pool.parked_q && !u_pool.retry_q && !u_pool.rebuild_pend_q);
      assert (u_pool.u_sb.out_of_use_q == '0 && dead_s == '0);
    end
`endif
    if (rst_ni && init_done) begin
`ifdef COUNT
      // never lost: free words plus allocated words (scratch included) is the
      // pool (counting: bounded proof)
      // (FREE_WORDS leaves out superblocks out of use once their recount is done)
      if (!stale_q && !(ecc.valid && ecc.uncorr)) begin
        a_conservation : assert (32'(free_words) == free_in_use);
      end
      if (dead_s == '0) a_conservation_all : assert (32'(free_words) + 32'(used_words) == DEPTH);
      a_used_words : assert (used_words == 32'(occ_count));
      // the open waits for the pool's deferred frees
      if (ACL_EN && port_fire && req.op == ALLOC_OP_RB_OPEN) a_acl_open_wait : assert (!pending);
      if (ACL_EN && rsp_valid) begin
        // ACL repair: allocs only in use, claims only under an open repair into
        // free words, the open takes every superblock out of use, the end
        // returns the free words under repair
        if (op_alloc && rsp.status == ALLOC_OK) begin
          a_acl_alloc_in_use :
          assert (!dead_s[rsp.base[SB_OFF_W+:SB_W]] &&
                  !u_pool.u_sb.rebuilt_q[rsp.base[SB_OFF_W+:SB_W]] &&
                  shadow_block_free(rsp.base, op_order));
        end
        if (op_claim && rsp.status == ALLOC_OK) begin
          a_acl_claim_rebuilt :
          assert (valid_block(op_base, op_order) && open_s && rb_s[op_base[SB_OFF_W+:SB_W]] &&
                  shadow_block_free(op_base, op_order));
        end
        if (op_claim && rsp.status != ALLOC_OK) begin
          a_acl_claim_refused :
          assert (rsp.status == ALLOC_BAD_BLOCK || (rsp.status == ALLOC_ECC && open_s &&
                                                   valid_block(op_base, op_order) &&
                                                   dead_s[op_base[SB_OFF_W+:SB_W]]));
          if (rsp.status == ALLOC_BAD_BLOCK) begin
            a_acl_claim_bad :
            assert (!(valid_block(op_base, op_order) && open_s && rb_s[op_base[SB_OFF_W+:SB_W]] &&
                      shadow_block_free(op_base, op_order)));
          end
        end
        // ALLOC_ECC exactly for a superblock out of use and left out of the repair,
        // whether this claim read it unreadable or an earlier operation did
        if (op_claim && open_s && valid_block(op_base, op_order)) begin
          a_acl_claim_ecc :
          assert ((rsp.status == ALLOC_ECC) == (dead_s[op_base[SB_OFF_W+:SB_W]] &&
                                                !rb_s[op_base[SB_OFF_W+:SB_W]]));
        end
        if (op_rb_open) begin
          a_acl_open :
          assert (rsp.status == (open_s ? ALLOC_BAD_BLOCK : ALLOC_OK) &&
                  (open_s || 32'(rsp.base) == $countones(dead_s)));
        end
        if (op_rb_end) begin
          a_acl_end :
          assert (rsp.status == (open_s ? ALLOC_OK : ALLOC_BAD_BLOCK) &&
                  (!open_s || 32'(rsp.base) == rb_free));
        end
      end
`endif
`ifndef COUNT
      // invariants: map words and summaries agree with the shadow (outside a
      // rebuild sweep)
      if (u_pool.stage_q != 4'd0) begin
        for (int w = 0; w < DEPTH; w++) begin
          assert (mem[w/SB_WORDS][w%SB_WORDS] == occ_s[w]);
          assert (mem[w/SB_WORDS][SB_WORDS+w%SB_WORDS] == start_s[w]);
        end
        for (int s = 0; s < NUM_SB; s++) begin
          assert (u_pool.u_sb.summary_q[s] == largest_free_order(mem[s][SB_WORDS-1:0]));
        end
      end
      for (int w = 0; w < DEPTH; w++) begin
        assert ((cover_s[w] & (cover_s[w] - 1'b1)) == '0);  // at most one block
        assert (!start_s[w] || (order_s[w] <= ORDER_W'(MAX_ORDER) &&
                                (w & ((1 << order_s[w]) - 1)) == 0));  // aligned block
      end
`endif
    end
  end

endmodule
