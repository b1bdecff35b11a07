// Buddy allocator of one pool: a map word per 64-word superblock in an external
// SECDED RAM; best-fit alloc, exact-block free, claim, map rebuild. Superblock
// summaries, flags, pick, scans and FREE_WORDS are in ilx_alloc_pool_sb.
module ilx_alloc_pool
  import ilx_pkg::*;
  import ilx_alloc_pkg::*;
#(
    parameter  int unsigned DEPTH         = 1024,                        // words, a multiple of 64
    parameter  int unsigned POOL_ID       = 0,
    parameter  bit          SCRATCH_EN    = 1'b0,
    parameter  int unsigned SCRATCH_BASE  = 0,
    parameter  int unsigned SCRATCH_ORDER = 0,
    parameter  bit          ACL_EN        = 1'b0,                        // host-named repair
    localparam int unsigned NUM_SB        = DEPTH / SB_WORDS,
    localparam int unsigned SB_W          = $clog2(NUM_SB),
    localparam int unsigned MAP_CHECK_W   = secded_check_w(MAP_DATA_W),
    localparam int unsigned MAP_CODE_W    = MAP_DATA_W + MAP_CHECK_W
) (
    input logic clk,
    input logic rst_ni,
    // map rebuild: sweep the map again as after reset (pulse, pool idle)
    input logic rebuild_i,
    output logic rebuild_busy_o,
    // request port: one operation outstanding
    input logic req_valid_i,
    output logic req_ready_o,
    input ilx_alloc_req_t req_i,
    output logic rsp_valid_o,
    output ilx_alloc_rsp_t rsp_o,
    input logic pending_i,  // deferred blocks of this pool not yet released
    // release from a deferred-free list
    input logic rel_valid_i,
    output logic rel_ready_o,
    input logic [BLOCK_PTR_W-1:0] rel_base_i,
    input logic [ORDER_W-1:0] rel_order_i,
    output logic rel_done_o,
    // exact-block check (ACL deferred free), map unchanged
    input logic chk_valid_i,
    output logic chk_ready_o,
    input logic [BLOCK_PTR_W-1:0] chk_base_i,
    input logic [ORDER_W-1:0] chk_order_i,
    output logic chk_rsp_valid_o,
    output logic chk_rsp_ok_o,
    output logic chk_rsp_ecc_o,  // superblock out of use
    // map RAM (ilx_ram_sp_ecc): read data one cycle after ce & !we
    output logic map_ce_o,
    output logic map_we_o,
    output logic [SB_W-1:0] map_addr_o,
    output logic [MAP_DATA_W-1:0] map_wdata_o,
    input logic [MAP_CODE_W-1:0] map_rcode_i,
    input logic [MAP_CHECK_W-1:0] map_rsyndrome_i,
    // status
    output logic [FREE_WORDS_W-1:0] free_words_o,
    output logic init_done_o,
    output logic busy_o,
    output ilx_ecc_evt_t ecc_o
);
  localparam int unsigned SCRATCH_SB = SCRATCH_BASE / SB_WORDS;
  localparam ilx_map_word_t SCRATCH_WORD = init_word(
      SCRATCH_SB, SCRATCH_EN, SCRATCH_BASE, ORDER_W'(SCRATCH_ORDER)
  );

  ilx_pool_stage_e stage_q;
  logic [SB_W-1:0] sweep_sb_q;
  logic init_done_q;
  logic rebuild_pend_q;
  logic retry_q;  // alloc met an unreadable map word: pick again
  // from the superblock side (registered there)
  logic [SB_W-1:0] sb_q;
  logic read_q;  // the map word is read
  logic dead_q;  // the base's superblock is out of use
  logic rb_read_q;  // ACL claim reading a superblock under rebuild
  logic acl_open_q;  // ACL repair between RB_OPEN and RB_END
  logic recount_q;  // a superblock went out of use: FREE_WORDS is recounted next
  logic scan_rd1_q;  // scan read: RAM output, code word
  logic scan_rd2_q;
  logic [SB_W-1:0] read_sb;  // superblock of the word under correction
  logic [BLOCK_PTR_W-1:0] scan_sum;  // repair step: superblocks taken, or free words returned
  logic scan_drained;
  logic scan_take;
  logic scan_read;
  logic rsp_scan;
  logic rsp_late;

  // operation registers
  ilx_pool_src_e op_src_q;
  ilx_pool_kind_e op_kind_q;
  logic [ORDER_W-1:0] op_order_q;
  logic [BLOCK_PTR_W-1:0] op_base_q;
  ilx_alloc_req_t port_req_q;  // held for a retry
  logic parked_q;
  logic wake_q;
  logic [1:0] rr_last_q;
  logic ecc_fail_q;  // free, claim, check: answer ALLOC_ECC
  logic [MAP_CODE_W-1:0] code_q;
  logic [MAP_CHECK_W-1:0] syndrome_q;
  ilx_map_word_t map_q;
  logic corr_q;
  logic uncorr_q;
  logic [SB_WORDS-1:0] win_mask_q;  // free: words of the block
  logic [SB_WORDS-1:0] avail_q;
  logic [SB_WORDS-1:0] pref_q;
  logic [SB_WORDS-1:0] onehot_q;
  logic sel_any_q;
  logic ok_q;
  ilx_map_word_t new_map_q;
  logic write_q;
  logic park_q;
  logic [BLOCK_PTR_W-1:0] rsp_base_q;
  ilx_ecc_evt_t ecc_q;

  // ---------------------------------------------------------------------------
  // Arbitration: request port (or its parked retry), release, check; round
  // robin, one operation in flight.
  // ---------------------------------------------------------------------------
  logic [2:0] want;
  logic [2:0] grant;
  logic accept;
  logic retry_go;
  logic idle;
  logic hold_new;
  logic sweep_start;

  logic port_wait;
  logic scan_go;

  assign idle = (stage_q == ST_IDLE) & init_done_q;
  // A recount, a retry and a rebuild go before new work; a parked alloc may
  // still finish, but not ahead of a recount. A repair opens once no deferred
  // free of the pool is queued.
  assign hold_new = recount_q | retry_q | rebuild_i | rebuild_pend_q;
  assign port_wait = (req_i.op == ALLOC_OP_RB_OPEN) & pending_i;
  assign want[SRC_PORT] = parked_q ? wake_q & ~recount_q : req_valid_i & ~hold_new & ~port_wait;
  assign want[SRC_REL] = rel_valid_i & ~hold_new;
  assign want[SRC_CHK] = chk_valid_i & ~hold_new;
  assign retry_go = idle & retry_q & ~recount_q;
  assign sweep_start = idle & rebuild_pend_q & ~parked_q & ~retry_q & ~recount_q;

  function automatic logic [1:0] next_src(input logic [1:0] src);
    return (src == 2'd2) ? 2'd0 : src + 2'd1;
  endfunction

  always_comb begin
    logic [1:0] first_src;
    logic [1:0] second_src;
    first_src = next_src(rr_last_q);
    second_src = next_src(first_src);
    grant = '0;
    if (want[first_src]) grant[first_src] = 1'b1;
    else if (want[second_src]) grant[second_src] = 1'b1;
    else if (want[rr_last_q]) grant[rr_last_q] = 1'b1;
    if (!idle) grant = '0;
  end
  assign accept = |grant;

  assign req_ready_o = grant[SRC_PORT] & ~parked_q;
  assign rel_ready_o = grant[SRC_REL];
  assign chk_ready_o = grant[SRC_CHK];

  ilx_alloc_req_t                   port_req;
  ilx_pool_kind_e                   acc_kind;
  logic           [    ORDER_W-1:0] acc_order;
  logic           [BLOCK_PTR_W-1:0] acc_base;
  ilx_pool_src_e                    acc_src;

  assign port_req = parked_q ? port_req_q : req_i;

  always_comb begin
    acc_src = SRC_PORT;
    unique case (port_req.op)
      ALLOC_OP_ALLOC:   acc_kind = KIND_ALLOC;
      ALLOC_OP_CLAIM:   acc_kind = KIND_CLAIM;
      ALLOC_OP_RB_OPEN: acc_kind = KIND_RB_OPEN;
      ALLOC_OP_RB_END:  acc_kind = KIND_RB_END;
      default:          acc_kind = KIND_FREE;
    endcase
    acc_order = port_req.order;
    acc_base  = port_req.base;
    if (grant[SRC_REL]) begin
      acc_src   = SRC_REL;
      acc_kind  = KIND_FREE;
      acc_order = rel_order_i;
      acc_base  = rel_base_i;
    end else if (grant[SRC_CHK]) begin
      acc_src   = SRC_CHK;
      acc_kind  = KIND_CHECK;
      acc_order = chk_order_i;
      acc_base  = chk_base_i;
    end
  end

  // A repair open or end that is legal now runs as a scan; one that is not
  // (open twice, end without open, not an ACL pool) goes down the operation
  // stages, reads nothing and answers ALLOC_BAD_BLOCK.
  logic scan_open;
  logic scan_end;
  assign scan_open = ACL_EN & grant[SRC_PORT] & (acc_kind == KIND_RB_OPEN) & ~acl_open_q;
  assign scan_end  = ACL_EN & grant[SRC_PORT] & (acc_kind == KIND_RB_END) & acl_open_q;
  assign scan_go   = idle & (recount_q | scan_open | scan_end);

  // ---------------------------------------------------------------------------
  // Stage sequence
  // ---------------------------------------------------------------------------
  logic sweep_last;
  assign sweep_last = sweep_sb_q == SB_W'(NUM_SB - 1);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= ST_SWEEP;
      sweep_sb_q <= '0;
      init_done_q <= 1'b0;
    end else begin
      unique case (stage_q)
        ST_SWEEP: begin
          sweep_sb_q <= sweep_sb_q + 1'b1;
          if (sweep_last) begin
            stage_q <= ST_IDLE;
            init_done_q <= 1'b1;
          end
        end
        ST_IDLE: begin
          if (scan_go) begin
            stage_q <= ST_SCAN;
            sweep_sb_q <= '0;
          end else if (sweep_start) begin
            stage_q <= ST_SWEEP;
            sweep_sb_q <= '0;
          end else if (accept || retry_go) begin
            stage_q <= ST_PICK_GROUP;
          end
        end
        ST_SCAN: begin
          sweep_sb_q <= sweep_sb_q + 1'b1;
          if (sweep_last) stage_q <= ST_SCAN_DRAIN;
        end
        ST_SCAN_DRAIN: if (scan_drained) stage_q <= ST_SCAN_END;
        ST_PICK_GROUP: stage_q <= ST_PICK_SB;
        ST_PICK_SB:    stage_q <= ST_READ;
        ST_READ:       stage_q <= ST_CAPTURE;
        ST_CAPTURE:    stage_q <= ST_CORRECT;
        ST_CORRECT:    stage_q <= ST_EVAL;
        ST_EVAL:       stage_q <= ST_SELECT;
        ST_SELECT:     stage_q <= ST_PLACE;
        ST_PLACE:      stage_q <= ST_WRITE;
        ST_WRITE:      stage_q <= ST_IDLE;
        ST_SCAN_END:   stage_q <= ST_IDLE;
        default:       stage_q <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      op_src_q   <= SRC_PORT;
      op_kind_q  <= KIND_ALLOC;
      op_order_q <= '0;
      op_base_q  <= '0;
      rr_last_q  <= 2'd0;
    end else if (accept) begin
      op_src_q   <= acc_src;
      op_kind_q  <= acc_kind;
      op_order_q <= acc_order;
      op_base_q  <= acc_base;
      rr_last_q  <= acc_src;
    end
  end

  // Port request held while parked; an alloc that failed with deferred blocks
  // of this pool still queued waits for a release and retries.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      port_req_q <= '0;
    end else if (req_valid_i && req_ready_o) begin
      port_req_q <= req_i;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      parked_q <= 1'b0;
      wake_q   <= 1'b0;
    end else begin
      if (stage_q == ST_WRITE && op_src_q == SRC_PORT && park_q) begin
        parked_q <= 1'b1;
        wake_q   <= 1'b0;
      end else if (grant[SRC_PORT] && parked_q) begin
        parked_q <= 1'b0;
        wake_q   <= 1'b0;
      end else if (parked_q && (rel_done_o || !pending_i)) begin
        wake_q <= 1'b1;
      end
    end
  end

  // Rebuild waits for the operation in flight (the pulse comes while idle).
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rebuild_pend_q <= 1'b0;
    end else if (rebuild_i) begin
      rebuild_pend_q <= 1'b1;
    end else if (sweep_start) begin
      rebuild_pend_q <= 1'b0;
    end
  end
  assign rebuild_busy_o = rebuild_pend_q | ((stage_q == ST_SWEEP) & init_done_q);

  // free, claim or check: the words of the named block
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      win_mask_q <= '0;
    end else if (stage_q == ST_PICK_GROUP) begin
      win_mask_q <= block_mask(op_base_q[SB_OFF_W-1:0], op_order_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Map read and correction
  // ---------------------------------------------------------------------------
  logic [MAP_DATA_W-1:0] cor_data;
  logic                  cor_corr;
  logic                  cor_uncorr;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      code_q <= '0;
      syndrome_q <= '0;
    end else if ((stage_q == ST_CAPTURE && read_q) || scan_rd1_q) begin
      code_q <= map_rcode_i;
      syndrome_q <= map_rsyndrome_i;
    end
  end

  ilx_secded_cor #(
      .DATA_W(MAP_DATA_W)
  ) u_map_cor (
      .code_i    (code_q),
      .syndrome_i(syndrome_q),
      .data_o    (cor_data),
      .corr_o    (cor_corr),
      .uncorr_o  (cor_uncorr)
  );

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      map_q <= '0;
      corr_q <= 1'b0;
      uncorr_q <= 1'b0;
    end else if (stage_q == ST_CORRECT || scan_rd2_q) begin
      map_q <= (read_q || scan_rd2_q) ? ilx_map_word_t'(cor_data) : '0;
      corr_q <= (read_q | scan_rd2_q) & cor_corr;
      uncorr_q <= (read_q | scan_rd2_q) & cor_uncorr;
    end
  end

  // One event per map read that found an error. An uncorrectable map word
  // takes the superblock out of use until the next sweep (reset or rebuild) or
  // ACL repair: an alloc picks again, a free, claim or check answers ALLOC_ECC.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_q <= '0;
    end else begin
      ecc_q.valid <= (((stage_q == ST_CORRECT) & read_q) | scan_rd2_q) & (cor_corr | cor_uncorr);
      if (stage_q == ST_CORRECT || scan_rd2_q) begin
        ecc_q.uncorr <= cor_uncorr;
        ecc_q.ram_id <= 6'(RAM_ID_MAP0 + POOL_ID);
        ecc_q.addr <= ECC_ADDR_W'(read_sb);
        ecc_q.syndrome <= SYNDROME_W'(syndrome_q);
      end
    end
  end
  assign ecc_o = ecc_q;

  // ---------------------------------------------------------------------------
  // Block choice and new map word
  // ---------------------------------------------------------------------------
  ilx_order_vec_t                free_vec;
  logic           [SB_WORDS-1:0] avail_d;
  logic           [SB_WORDS-1:0] pref_d;
  logic           [SB_WORDS-1:0] sel_vec;
  logic           [SB_WORDS-1:0] place_mask;
  logic           [SB_WORDS-1:0] place_start;
  logic           [SB_OFF_W-1:0] place_off;
  logic                          alloc_ok;
  logic                          read_fail;

  always_comb begin
    free_vec = free_blocks(map_q.occ);
    avail_d  = '0;
    for (int o = 0; o < NUM_ORDERS; o++) begin
      if (op_order_q == ORDER_W'(o)) avail_d = free_vec[o];
    end
    // prefer a block whose buddy is in use, so larger free blocks stay whole
    pref_d = avail_d;
    if (op_order_q < ORDER_W'(MAX_ORDER)) begin
      for (int i = 0; i < SB_WORDS; i++) pref_d[i] = avail_d[i] & ~avail_d[i^1];
    end
  end

  assign sel_vec = (|pref_q) ? pref_q : avail_q;

  always_comb begin
    place_mask  = '0;
    place_start = '0;
    for (int w = 0; w < SB_WORDS; w++) begin
      place_mask[w] = onehot_q[w>>op_order_q];
      place_start[w] = place_mask[w] & ((SB_OFF_W'(w) & SB_OFF_W'((7'd1 << op_order_q) - 7'd1)) == '0);
    end
    place_off = SB_OFF_W'(encode64(onehot_q) << op_order_q);
  end

  assign read_fail = ~read_q | uncorr_q;
  assign alloc_ok  = ~read_fail & sel_any_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      avail_q <= '0;
      pref_q <= '0;
      onehot_q <= '0;
      sel_any_q <= 1'b0;
      ok_q <= 1'b0;
      ecc_fail_q <= 1'b0;
      new_map_q <= '0;
      write_q <= 1'b0;
      park_q <= 1'b0;
      rsp_base_q <= '0;
    end else begin
      if (stage_q == ST_EVAL) begin
        avail_q <= avail_d;
        pref_q <= pref_d;
        ecc_fail_q <= (op_kind_q != KIND_ALLOC) & (dead_q | (read_q & uncorr_q));
        if (op_kind_q == KIND_CLAIM) ok_q <= ~read_fail & ((map_q.occ & win_mask_q) == '0);
        else ok_q <= ~read_fail & exact_block(map_q, op_base_q[SB_OFF_W-1:0], op_order_q);
      end
      if (stage_q == ST_SELECT) begin
        onehot_q  <= first_onehot64(sel_vec);
        sel_any_q <= |sel_vec;
      end
      if (stage_q == ST_PLACE) begin
        new_map_q <= map_q;
        rsp_base_q <= '0;
        park_q <= 1'b0;
        if (op_kind_q == KIND_ALLOC) begin
          ok_q <= alloc_ok;
          if (alloc_ok) begin
            new_map_q.occ <= map_q.occ | place_mask;
            new_map_q.start <= map_q.start | place_start;
            rsp_base_q <= BLOCK_PTR_W'({sb_q, place_off});
          end
          park_q <= ~alloc_ok & ~(read_q & uncorr_q) & (op_order_q <= ORDER_W'(MAX_ORDER)) &
              (op_src_q == SRC_PORT) & pending_i;
          write_q <= alloc_ok | (read_q & ~uncorr_q & corr_q);
        end else if (op_kind_q == KIND_FREE) begin
          if (ok_q) begin
            new_map_q.occ   <= map_q.occ & ~win_mask_q;
            new_map_q.start <= map_q.start & ~win_mask_q;
          end
          write_q <= ok_q | (read_q & ~uncorr_q & corr_q);
        end else if (op_kind_q == KIND_CLAIM) begin
          // free words carry no start bit, so only the base's is set
          if (ok_q) begin
            new_map_q.occ   <= map_q.occ | win_mask_q;
            new_map_q.start <= map_q.start | (SB_WORDS'(1) << op_base_q[SB_OFF_W-1:0]);
          end
          write_q <= ok_q | (read_q & ~uncorr_q & corr_q);
        end else begin
          write_q <= read_q & ~uncorr_q & corr_q;  // scrub a corrected word
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write-back, retry, responses
  // ---------------------------------------------------------------------------
  logic write_stage;
  logic retry_set;
  logic recount_set;

  assign write_stage = stage_q == ST_WRITE;
  // bounded: each retry takes one more superblock out of use
  assign retry_set   = write_stage & (op_kind_q == KIND_ALLOC) & read_q & uncorr_q;
  // a superblock in use went out of use: its free words leave FREE_WORDS by a
  // recount, and the answer waits for it (a rebuilt one was out of use already)
  assign recount_set = write_stage & read_q & uncorr_q & ~rb_read_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_q <= 1'b0;
    end else if (retry_set) begin
      retry_q <= 1'b1;
    end else if (retry_go) begin
      retry_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Superblock side: summaries, flags, best-fit pick, scans, FREE_WORDS
  // ---------------------------------------------------------------------------
  ilx_alloc_pool_sb #(
      .DEPTH        (DEPTH),
      .SCRATCH_EN   (SCRATCH_EN),
      .SCRATCH_BASE (SCRATCH_BASE),
      .SCRATCH_ORDER(SCRATCH_ORDER),
      .ACL_EN       (ACL_EN)
  ) u_sb (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .stage_i       (stage_q),
      .sweep_sb_i    (sweep_sb_q),
      .sweep_start_i (sweep_start),
      .scan_go_i     (scan_go),
      .scan_open_i   (scan_open),
      .op_src_i      (op_src_q),
      .op_kind_i     (op_kind_q),
      .op_order_i    (op_order_q),
      .op_base_i     (op_base_q),
      .ok_i          (ok_q),
      .recount_set_i (recount_set),
      .cor_uncorr_i  (cor_uncorr),
      .uncorr_i      (uncorr_q),
      .occ_i         (map_q.occ),
      .new_occ_i     (new_map_q.occ),
      .sb_o          (sb_q),
      .read_o        (read_q),
      .dead_o        (dead_q),
      .rb_read_o     (rb_read_q),
      .acl_open_o    (acl_open_q),
      .recount_o     (recount_q),
      .scan_drained_o(scan_drained),
      .scan_take_o   (scan_take),
      .scan_read_o   (scan_read),
      .scan_rd1_o    (scan_rd1_q),
      .scan_rd2_o    (scan_rd2_q),
      .read_sb_o     (read_sb),
      .rsp_scan_o    (rsp_scan),
      .rsp_late_o    (rsp_late),
      .scan_sum_o    (scan_sum),
      .free_words_o  (free_words_o)
  );

  always_comb begin
    map_ce_o = 1'b0;
    map_we_o = 1'b0;
    map_addr_o = sb_q;
    map_wdata_o = new_map_q;
    if (stage_q == ST_SWEEP) begin
      map_ce_o = 1'b1;
      map_we_o = 1'b1;
      map_addr_o = sweep_sb_q;
      map_wdata_o = (SCRATCH_EN && sweep_sb_q == SB_W'(SCRATCH_SB)) ? SCRATCH_WORD : '0;
    end else if (stage_q == ST_SCAN) begin
      map_ce_o = scan_take | scan_read;
      map_we_o = scan_take;
      map_addr_o = sweep_sb_q;
      map_wdata_o = '0;  // ACL pools hold no reserved block
    end else if (stage_q == ST_READ) begin
      map_ce_o = read_q;
    end else if (write_stage) begin
      map_ce_o = write_q;
      map_we_o = write_q;
    end
  end

  // Responses at the write stage; a repair step at the end of its scan; one
  // whose read took a superblock out of use at the end of the recount.
  logic rsp_now;

  assign rsp_now = write_stage & ~recount_set;
  assign rsp_valid_o = (op_src_q == SRC_PORT) & ((rsp_now & ~park_q) | rsp_scan | rsp_late);
  assign rsp_o.status = (rsp_scan | ok_q) ? ALLOC_OK : ecc_fail_q ? ALLOC_ECC :
      (op_kind_q == KIND_ALLOC) ? ALLOC_OOM : ALLOC_BAD_BLOCK;
  assign rsp_o.base = rsp_scan ? scan_sum : rsp_base_q;
  assign rel_done_o = write_stage & (op_src_q == SRC_REL);
  assign chk_rsp_valid_o = (op_src_q == SRC_CHK) & (rsp_now | rsp_late);
  assign chk_rsp_ok_o = ok_q;
  assign chk_rsp_ecc_o = ecc_fail_q;

  assign init_done_o = init_done_q;
  assign busy_o = (stage_q != ST_IDLE && stage_q != ST_SWEEP) | parked_q | retry_q | recount_q |
      rebuild_busy_o;

endmodule
