// Superblock side of one allocator pool (ilx_alloc_pool): per-superblock summary
// and out-of-use and rebuilt flags, the best-fit pick over them, the recount and
// ACL repair scans, and the free-word counter.
module ilx_alloc_pool_sb
  import ilx_pkg::*;
  import ilx_alloc_pkg::*;
#(
    parameter  int unsigned DEPTH         = 1024,              // words, a multiple of 64
    parameter  bit          SCRATCH_EN    = 1'b0,
    parameter  int unsigned SCRATCH_BASE  = 0,
    parameter  int unsigned SCRATCH_ORDER = 0,
    parameter  bit          ACL_EN        = 1'b0,              // host-named repair
    localparam int unsigned NUM_SB        = DEPTH / SB_WORDS,
    localparam int unsigned SB_W          = $clog2(NUM_SB)
) (
    input logic clk,
    input logic rst_ni,
    // pool sequencer
    input ilx_pool_stage_e stage_i,
    input logic [SB_W-1:0] sweep_sb_i,  // sweep and scan index
    input logic sweep_start_i,  // a rebuild sweep starts
    input logic scan_go_i,
    input logic scan_open_i,  // with scan_go: the scan opens an ACL repair
    // operation in flight
    input ilx_pool_src_e op_src_i,
    input ilx_pool_kind_e op_kind_i,
    input logic [ORDER_W-1:0] op_order_i,
    input logic [BLOCK_PTR_W-1:0] op_base_i,
    input logic ok_i,  // at the write stage: the operation succeeds
    input logic recount_set_i,  // its read took a superblock in use out of use
    // map word correction, shared with the scans
    input logic cor_uncorr_i,  // correct stage: word under correction unreadable
    input logic uncorr_i,  // corrected word unreadable
    input logic [SB_WORDS-1:0] occ_i,  // corrected word's occupancy
    input logic [SB_WORDS-1:0] new_occ_i,  // occupancy written back
    // superblock of the operation and whether its map word is read
    output logic [SB_W-1:0] sb_o,
    output logic read_o,
    output logic dead_o,  // base in a superblock out of use
    output logic rb_read_o,  // ACL claim reading a superblock under rebuild
    output logic acl_open_o,
    output logic recount_o,
    // scans
    output logic scan_drained_o,
    output logic scan_take_o,  // write an empty map word at sweep_sb_i
    output logic scan_read_o,  // read the map word at sweep_sb_i
    output logic scan_rd1_o,  // scan read: RAM output valid
    output logic scan_rd2_o,  // scan read: code word valid
    output logic [SB_W-1:0] read_sb_o,  // superblock of the word under correction
    output logic rsp_scan_o,  // a repair step answers
    output logic rsp_late_o,  // an answer held for the recount
    output logic [BLOCK_PTR_W-1:0] scan_sum_o,  // a repair step's answer
    output logic [FREE_WORDS_W-1:0] free_words_o
);
  // Best-fit pick in two registered steps: per-order hit bits of 32-superblock
  // groups, then the group and the superblock inside it (1536 summaries at the
  // largest result bank).
  localparam int unsigned GROUP_W = (SB_W < 5) ? SB_W : 5;
  localparam int unsigned GROUP = 1 << GROUP_W;
  localparam int unsigned NUM_GROUPS = (NUM_SB + GROUP - 1) / GROUP;
  localparam int unsigned GROUP_IDX_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;
  localparam int unsigned SB_PAD = NUM_GROUPS * GROUP;

  localparam int unsigned SCRATCH_SB = SCRATCH_BASE / SB_WORDS;
  localparam ilx_map_word_t SCRATCH_WORD = init_word(
      SCRATCH_SB, SCRATCH_EN, SCRATCH_BASE, ORDER_W'(SCRATCH_ORDER)
  );
  localparam logic [ORDER_W-1:0] SCRATCH_SUMMARY = largest_free_order(SCRATCH_WORD.occ);
  localparam logic [FREE_WORDS_W-1:0] FREE_WORDS_INIT =
      FREE_WORDS_W'(DEPTH - (SCRATCH_EN ? (1 << SCRATCH_ORDER) : 0));

  // Scans step over every superblock and act on the flagged ones.
  typedef enum logic [1:0] {
    SCAN_TAKE   = 2'd0,  // out of use: write an empty map word, put under rebuild
    SCAN_COUNT  = 2'd1,  // in use: read and sum the free words (FREE_WORDS again)
    SCAN_RETURN = 2'd2   // under rebuild: read, back in use unless unreadable
  } scan_e;

  logic [ORDER_W-1:0] summary_q[NUM_SB];
  logic [ORDER_W-1:0] summary_pad[SB_PAD];
  logic [NUM_SB-1:0] out_of_use_q;  // map word found unreadable: no alloc, free or claim
  logic [NUM_SB-1:0] rebuilt_q;  // out of use, map rewritten: ACL claims go here
  logic acl_open_q;  // ACL repair between RB_OPEN and RB_END
  logic recount_q;  // a superblock went out of use: FREE_WORDS is recounted next
  logic defer_q;  // the response of the operation that found it waits for the recount
  scan_e scan_mode_q;
  logic scan_rd1_q;  // scan read pipeline: RAM output, code word, corrected word
  logic scan_rd2_q;
  logic scan_rd3_q;
  logic [SB_W-1:0] scan_sb1_q;
  logic [SB_W-1:0] scan_sb2_q;
  logic [SB_W-1:0] scan_sb3_q;
  logic scan_add_q;
  logic [SB_OFF_W:0] scan_free_q;
  logic [FREE_WORDS_W-1:0] scan_sum_q;  // free words read, or superblocks taken
  logic [NUM_ORDERS-1:0][NUM_GROUPS-1:0] group_hit_d, group_hit_q;
  logic [NUM_ORDERS-1:0] order_any_d;
  logic [NUM_ORDERS-1:0] order_any_q;
  logic found_q;  // alloc: a superblock has a fit
  logic [ORDER_W-1:0] pick_order_q;
  logic [GROUP_IDX_W-1:0] group_q;
  logic [SB_W-1:0] sb_q;
  logic read_q;  // the map word is read
  logic dead_q;  // the base's superblock is out of use
  logic rb_read_q;  // ACL claim reading a superblock under rebuild
  logic [FREE_WORDS_W-1:0] free_words_q;

  logic write_stage;
  logic scan_done;
  assign write_stage = stage_i == ST_WRITE;
  assign scan_done   = stage_i == ST_SCAN_END;

  // ---------------------------------------------------------------------------
  // Best-fit pick; a superblock out of use reads as having no free block
  // ---------------------------------------------------------------------------
  for (genvar s = 0; s < SB_PAD; s++) begin : g_summary_pad
    if (s < NUM_SB) begin : g_real
      assign summary_pad[s] = out_of_use_q[s] ? ORDER_NONE : summary_q[s];
    end else begin : g_pad
      assign summary_pad[s] = ORDER_NONE;
    end
  end

  always_comb begin
    for (int o = 0; o < NUM_ORDERS; o++) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        logic [GROUP-1:0] hit;
        for (int j = 0; j < GROUP; j++) hit[j] = summary_pad[g*GROUP+j] == ORDER_W'(o);
        group_hit_d[o][g] = |hit;
      end
      order_any_d[o] = |group_hit_d[o];
    end
  end

  // Recomputed every cycle; an operation reads them at least one cycle after
  // the previous one wrote its summary.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      group_hit_q <= '0;
      order_any_q <= '0;
    end else begin
      group_hit_q <= group_hit_d;
      order_any_q <= order_any_d;
    end
  end

  logic [NUM_ORDERS-1:0] order_cand;
  logic [NUM_ORDERS-1:0] order_first;
  logic [NUM_GROUPS-1:0] group_vec;
  logic [          63:0] group_first;
  logic [     GROUP-1:0] sb_hit;
  logic [          63:0] sb_first;
  logic [   GROUP_W-1:0] sb_in_group;
  logic                  base_valid;
  logic                  base_dead;

  always_comb begin
    for (int o = 0; o < NUM_ORDERS; o++) begin
      order_cand[o] = order_any_q[o] & (ORDER_W'(o) >= op_order_i);
    end
    order_first = NUM_ORDERS'(first_onehot64(64'(order_cand)));
    group_vec   = '0;
    for (int o = 0; o < NUM_ORDERS; o++) begin
      if (order_first[o]) group_vec = group_vec | group_hit_q[o];
    end
    group_first = first_onehot64(64'(group_vec));
    for (int j = 0; j < GROUP; j++) begin
      sb_hit[j] = summary_pad[int'(group_q)*GROUP+j] == pick_order_q;
    end
    sb_first = first_onehot64(64'(sb_hit));
    sb_in_group = GROUP_W'(encode64(sb_first));
  end

  // free, claim or check: base inside the pool and aligned to its order
  assign base_valid = (op_base_i < BLOCK_PTR_W'(DEPTH)) & (op_order_i <= ORDER_W'(MAX_ORDER)) &
      ((op_base_i[SB_OFF_W-1:0] & SB_OFF_W'((7'd1 << op_order_i) - 7'd1)) == '0);

  logic base_rebuilt;
  logic acl_claim;

  always_comb begin
    base_dead = 1'b0;
    base_rebuilt = 1'b0;
    for (int s = 0; s < NUM_SB; s++) begin
      if (op_base_i[SB_OFF_W+:SB_W] == SB_W'(s)) begin
        base_dead = out_of_use_q[s];
        base_rebuilt = rebuilt_q[s];
      end
    end
    base_dead = base_dead & base_valid;
    base_rebuilt = base_rebuilt & base_valid;
  end

  // ACL pools claim only into superblocks under rebuild (BAD_BLOCK otherwise,
  // ALLOC_ECC if out of use); route pools claim after a full rebuild, into
  // superblocks in use.
  assign acl_claim = ACL_EN & (op_kind_i == KIND_CLAIM);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      found_q <= 1'b0;
      pick_order_q <= '0;
      group_q <= '0;
      sb_q <= '0;
      read_q <= 1'b0;
      dead_q <= 1'b0;
      rb_read_q <= 1'b0;
    end else begin
      if (stage_i == ST_PICK_GROUP) begin
        found_q <= |order_cand;
        pick_order_q <= ORDER_W'(encode64(64'(order_first)));
        group_q <= GROUP_IDX_W'(encode64(group_first));
        dead_q <= 1'b0;
        rb_read_q <= 1'b0;
        if (acl_claim) begin
          sb_q <= op_base_i[SB_OFF_W+:SB_W];
          read_q <= acl_open_q & base_rebuilt;
          rb_read_q <= acl_open_q & base_rebuilt;
          // out of use and left out of the repair: known unreadable, ALLOC_ECC unread
          dead_q <= acl_open_q & base_dead & ~base_rebuilt;
        end else if (op_kind_i == KIND_RB_OPEN || op_kind_i == KIND_RB_END) begin
          read_q <= 1'b0;  // refused repair step: nothing read, nothing changes
        end else if (op_kind_i != KIND_ALLOC) begin
          sb_q   <= op_base_i[SB_OFF_W+:SB_W];
          read_q <= base_valid & ~base_dead;  // out of use: no read, nothing changes
          dead_q <= base_dead;
        end
      end
      if (stage_i == ST_PICK_SB && op_kind_i == KIND_ALLOC) begin
        sb_q   <= SB_W'({group_q, sb_in_group});  // group size is a power of two
        read_q <= found_q;
      end
    end
  end

  assign sb_o      = sb_q;
  assign read_o    = read_q;
  assign dead_o    = dead_q;
  assign rb_read_o = rb_read_q;

  // ---------------------------------------------------------------------------
  // Superblock flags. An uncorrectable map word takes the superblock out of use
  // until the next sweep (reset or rebuild) or ACL repair.
  // ---------------------------------------------------------------------------
  logic            op_read_fail;
  logic            scan_read_fail;
  logic [SB_W-1:0] read_sb;

  assign op_read_fail = (stage_i == ST_CORRECT) & read_q & cor_uncorr_i;
  assign scan_read_fail = scan_rd2_q & cor_uncorr_i;
  assign read_sb = scan_rd2_q ? scan_sb2_q : sb_q;
  assign read_sb_o = read_sb;

  // Out of use: set by an unreadable read (a recount follows, see below);
  // cleared by a sweep, or by the end of a repair for a rebuilt superblock
  // that reads back clean.
  logic scan_back;
  assign scan_back = scan_rd3_q & (scan_mode_q == SCAN_RETURN) & ~uncorr_i;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_use_q <= '0;
    end else if (sweep_start_i) begin
      out_of_use_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SB; s++) begin
        if ((op_read_fail || scan_read_fail) && read_sb == SB_W'(s)) out_of_use_q[s] <= 1'b1;
        if (scan_back && scan_sb3_q == SB_W'(s)) out_of_use_q[s] <= 1'b0;
      end
    end
  end

  // Under rebuild: out of use superblocks whose maps an ACL repair rewrote. A
  // claim that reads one back unreadable leaves it out of the repair.
  logic scan_take;
  assign scan_take = (stage_i == ST_SCAN) & (scan_mode_q == SCAN_TAKE) & out_of_use_q[sweep_sb_i];

  if (ACL_EN) begin : g_repair
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        rebuilt_q  <= '0;
        acl_open_q <= 1'b0;
      end else begin
        for (int s = 0; s < NUM_SB; s++) begin
          if (scan_take && sweep_sb_i == SB_W'(s)) rebuilt_q[s] <= 1'b1;
          if (op_read_fail && rb_read_q && sb_q == SB_W'(s)) rebuilt_q[s] <= 1'b0;
        end
        if (scan_done && scan_mode_q == SCAN_TAKE) acl_open_q <= 1'b1;
        if (scan_done && scan_mode_q == SCAN_RETURN) begin
          acl_open_q <= 1'b0;
          rebuilt_q  <= '0;
        end
      end
    end
  end else begin : g_no_repair
    assign rebuilt_q  = '0;
    assign acl_open_q = 1'b0;
  end

  assign acl_open_o = acl_open_q;

  // ---------------------------------------------------------------------------
  // Scans: TAKE writes, COUNT and RETURN read one superblock per cycle through
  // the correction stages the operations use (no operation runs meanwhile).
  // ---------------------------------------------------------------------------
  logic scan_read;
  logic scan_sel;

  always_comb begin
    unique case (scan_mode_q)
      SCAN_COUNT:  scan_sel = ~out_of_use_q[sweep_sb_i];
      SCAN_RETURN: scan_sel = rebuilt_q[sweep_sb_i];
      default:     scan_sel = 1'b0;
    endcase
  end
  assign scan_read = (stage_i == ST_SCAN) & scan_sel;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_mode_q <= SCAN_COUNT;
    end else if (scan_go_i) begin
      scan_mode_q <= recount_q ? SCAN_COUNT : scan_open_i ? SCAN_TAKE : SCAN_RETURN;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_rd1_q  <= 1'b0;
      scan_rd2_q  <= 1'b0;
      scan_rd3_q  <= 1'b0;
      scan_add_q  <= 1'b0;
      scan_sb1_q  <= '0;
      scan_sb2_q  <= '0;
      scan_sb3_q  <= '0;
      scan_free_q <= '0;
    end else begin
      scan_rd1_q <= scan_read;
      scan_rd2_q <= scan_rd1_q;
      scan_rd3_q <= scan_rd2_q;
      scan_add_q <= scan_rd3_q & ~uncorr_i;
      if (scan_read) scan_sb1_q <= sweep_sb_i;
      if (scan_rd1_q) scan_sb2_q <= scan_sb1_q;
      if (scan_rd2_q) scan_sb3_q <= scan_sb2_q;
      if (scan_rd3_q) scan_free_q <= (SB_OFF_W + 1)'(SB_WORDS - $countones(occ_i));
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_sum_q <= '0;
    end else if (scan_go_i) begin
      scan_sum_q <= '0;
    end else if (scan_take) begin
      scan_sum_q <= scan_sum_q + 1'b1;
    end else if (scan_add_q) begin
      scan_sum_q <= scan_sum_q + FREE_WORDS_W'(scan_free_q);
    end
  end

  assign scan_drained_o = ~scan_rd1_q & ~scan_rd2_q & ~scan_rd3_q & ~scan_add_q;
  assign scan_take_o    = scan_take;
  assign scan_read_o    = scan_read;
  assign scan_rd1_o     = scan_rd1_q;
  assign scan_rd2_o     = scan_rd2_q;
  assign scan_sum_o     = BLOCK_PTR_W'(scan_sum_q);

  // ---------------------------------------------------------------------------
  // Recount, summaries, free-word counter
  // ---------------------------------------------------------------------------
  logic                    summary_we;
  logic [        SB_W-1:0] summary_waddr;
  logic [     ORDER_W-1:0] summary_wdata;
  logic [FREE_WORDS_W-1:0] block_words;

  assign block_words = FREE_WORDS_W'(1) << op_order_i;

  // a superblock in use went out of use: its free words leave FREE_WORDS by a
  // recount, and the answer waits for it (a rebuilt one was out of use already)
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      recount_q <= 1'b0;
      defer_q   <= 1'b0;
    end else if (recount_set_i) begin
      recount_q <= 1'b1;
      defer_q   <= (op_kind_i != KIND_ALLOC) & (op_src_i != SRC_REL);
    end else if (scan_done && scan_mode_q == SCAN_COUNT) begin
      recount_q <= 1'b0;
      defer_q   <= 1'b0;
    end
  end
  assign recount_o = recount_q;

  always_comb begin
    summary_we = 1'b0;
    summary_waddr = sb_q;
    summary_wdata = largest_free_order(new_occ_i);
    if (stage_i == ST_SWEEP) begin
      summary_we = 1'b1;
      summary_waddr = sweep_sb_i;
      summary_wdata = (SCRATCH_EN && sweep_sb_i == SB_W'(SCRATCH_SB)) ? SCRATCH_SUMMARY :
          ORDER_W'(MAX_ORDER);
    end else if (scan_back) begin
      summary_we = 1'b1;
      summary_waddr = scan_sb3_q;
      summary_wdata = largest_free_order(occ_i);
    end else if (write_stage && read_q && !uncorr_i) begin
      summary_we = 1'b1;  // an unreadable word's summary is masked by its flag
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NUM_SB; s++) summary_q[s] <= ORDER_NONE;
    end else begin
      for (int s = 0; s < NUM_SB; s++) begin
        if (summary_we && summary_waddr == SB_W'(s)) summary_q[s] <= summary_wdata;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      free_words_q <= FREE_WORDS_INIT;
    end else if (sweep_start_i) begin
      free_words_q <= FREE_WORDS_INIT;
    end else if (scan_done && scan_mode_q == SCAN_COUNT) begin
      free_words_q <= scan_sum_q;
    end else if (scan_done && scan_mode_q == SCAN_RETURN) begin
      free_words_q <= free_words_q + scan_sum_q;
    end else if (write_stage && ok_i && (op_kind_i == KIND_ALLOC ||
                                         (op_kind_i == KIND_CLAIM && !ACL_EN))) begin
      // an ACL claim lands in a superblock out of use, not counted until RB_END
      free_words_q <= free_words_q - block_words;
    end else if (write_stage && ok_i && op_kind_i == KIND_FREE) begin
      free_words_q <= free_words_q + block_words;
    end
  end
  assign free_words_o = free_words_q;

  // Repair steps answer at the end of their scan; an answer held for the
  // recount at the end of the recount.
  assign rsp_scan_o   = scan_done & (scan_mode_q != SCAN_COUNT);
  assign rsp_late_o   = scan_done & (scan_mode_q == SCAN_COUNT) & defer_q;

endmodule
