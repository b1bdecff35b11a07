// Unit test of ilx_lpm_upd against behavioural neighbours: table memories
// behind the bank ports served in update slots with random gaps, a probe that
// walks those memories, an exact-block allocator with a deferred-free list and
// the map rebuild, the visible-write grant and epoch, and keys in flight.
module tb_lpm_upd;
  import ilx_pkg::*;

  localparam int unsigned VRF_COUNT = 64;
  localparam int unsigned NODE_DEPTH = 1024;
  localparam int unsigned RESULT_DEPTH = 2048;
  // Node bank k holds BANK_QUARTERS[k] quarters of NODE_DEPTH (Ilex-LPM interface).
  localparam int unsigned BANK_QUARTERS[LEVELS] = '{4, 3, 3, 8, 6, 4, 3, 6, 2, 2, 2};
  localparam int unsigned MAX_NODE_BANK = NODE_DEPTH / 4 * 8;
  localparam int unsigned MAX_DEPTH = (RESULT_DEPTH > MAX_NODE_BANK) ? RESULT_DEPTH : MAX_NODE_BANK;
  localparam int unsigned VRF_ENTRIES = 2 * VRF_COUNT;
  localparam int unsigned RES_SCRATCH = RESULT_DEPTH - 32;
  localparam int unsigned DFL_DEPTH = 32;
  // Cycle in which a slot reaches each bank, counted from its entry.
  localparam int unsigned OFF_VRF = 1;
  localparam int unsigned OFF_NODE0 = 3;
  localparam int unsigned OFF_RES = 36;
  localparam int unsigned SR_LEN = 40;
  localparam int unsigned CMD_TIMEOUT = 400000;
  localparam longint unsigned SIM_CYCLE_LIMIT = 5000000;  // a full run takes about 0.6M

  // Allocator word owners
  localparam byte OWN_FREE = 0;
  localparam byte OWN_DUT = 1;
  localparam byte OWN_FILL = 2;
  localparam byte OWN_SCRATCH = 3;
  localparam byte OWN_LEAKED = 4;
  localparam byte OWN_OUT = 5;  // superblock taken out of use (unreadable map word)

  logic clk;
  logic rst_n;
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                              init_done;
  logic                              cmd_valid;
  logic                              cmd_ready;
  ilx_route_cmd_t                    cmd;
  logic                              cpl_valid;
  logic                              cpl_ready;
  ilx_cpl_t                          cpl;
  logic                              probe_valid;
  logic                              probe_ready;
  ilx_probe_req_t                    probe;
  ilx_probe_rsp_t                    probe_rsp;
  ilx_vrf_upd_req_t                  vrf_req;
  logic                              vrf_ack;
  ilx_vrf_upd_rsp_t                  vrf_rsp;
  ilx_node_upd_req_t                 node_req       [       LEVELS];
  logic                              node_ack       [       LEVELS];
  ilx_node_upd_rsp_t                 node_rsp       [       LEVELS];
  ilx_result_upd_req_t               res_req;
  logic                              res_ack;
  ilx_result_upd_rsp_t               res_rsp;
  logic                              alloc_valid    [NUM_LPM_POOLS];
  logic                              alloc_ready    [NUM_LPM_POOLS];
  ilx_alloc_req_t                    alloc_req      [NUM_LPM_POOLS];
  logic                              alloc_rsp_valid[NUM_LPM_POOLS];
  ilx_alloc_rsp_t                    alloc_rsp      [NUM_LPM_POOLS];
  logic                              dfl_valid;
  logic                              dfl_ready;
  ilx_dfl_entry_t                    dfl;
  logic                [        5:0] dfl_space;
  logic                              vis_req;
  logic                              vis_gnt;
  logic                [EPOCH_W-1:0] epoch;
  logic                              older_inflight;
  logic                              upd_busy;
  logic                              rebuild;
  logic                              rebuild_busy;
  logic                              route_idle;

  ilx_lpm_upd #(
      .VRF_COUNT   (VRF_COUNT),
      .NODE_DEPTH  (NODE_DEPTH),
      .RESULT_DEPTH(RESULT_DEPTH)
  ) u_dut (
      .clk                     (clk),
      .rst_ni                  (rst_n),
      .init_done_i             (init_done),
      .regs_upd_cmd_valid_i    (cmd_valid),
      .upd_regs_cmd_ready_o    (cmd_ready),
      .regs_upd_cmd_i          (cmd),
      .upd_regs_cpl_valid_o    (cpl_valid),
      .regs_upd_cpl_ready_i    (cpl_ready),
      .upd_regs_cpl_o          (cpl),
      .upd_key_probe_valid_o   (probe_valid),
      .key_upd_probe_ready_i   (probe_ready),
      .upd_key_probe_o         (probe),
      .lpm_upd_probe_rsp_i     (probe_rsp),
      .upd_lpm_vrf_req_o       (vrf_req),
      .lpm_upd_vrf_ack_i       (vrf_ack),
      .lpm_upd_vrf_rsp_i       (vrf_rsp),
      .upd_lpm_node_req_o      (node_req),
      .lpm_upd_node_ack_i      (node_ack),
      .lpm_upd_node_rsp_i      (node_rsp),
      .upd_lpm_result_req_o    (res_req),
      .lpm_upd_result_ack_i    (res_ack),
      .lpm_upd_result_rsp_i    (res_rsp),
      .upd_alloc_req_valid_o   (alloc_valid),
      .alloc_upd_req_ready_i   (alloc_ready),
      .upd_alloc_req_o         (alloc_req),
      .alloc_upd_rsp_valid_i   (alloc_rsp_valid),
      .alloc_upd_rsp_i         (alloc_rsp),
      .upd_alloc_dfl_valid_o   (dfl_valid),
      .alloc_upd_dfl_ready_i   (dfl_ready),
      .upd_alloc_dfl_o         (dfl),
      .alloc_upd_dfl_space_i   (dfl_space),
      .upd_alloc_rebuild_o     (rebuild),
      .alloc_upd_rebuild_busy_i(rebuild_busy),
      .alloc_upd_route_idle_i  (route_idle),
      .upd_commit_vis_req_o    (vis_req),
      .commit_upd_vis_gnt_i    (vis_gnt),
      .commit_upd_epoch_i      (epoch),
      .key_upd_older_inflight_i(older_inflight),
      .upd_busy_o              (upd_busy)
  );

  // ---------------------------------------------------------------------------
  // Errors and test bookkeeping
  // ---------------------------------------------------------------------------
  int unsigned errors = 0;
  int unsigned tests_passed = 0;
  int unsigned tests_failed = 0;
  string       test_name = "";

  function automatic void fail(string msg);
    errors++;
    if (errors <= 40) $display("ERROR [%s] t=%0t: %s", test_name, $time, msg);
  endfunction

  // ---------------------------------------------------------------------------
  // Memories (data as the pipe would return it corrected) and their faults:
  // 0 clean, 1 correctable, 2 uncorrectable. A write stores a clean word.
  // ---------------------------------------------------------------------------
  ilx_vrf_entry_t vrf_mem[VRF_ENTRIES];
  byte vrf_bad[VRF_ENTRIES];
  ilx_node_t node_mem[LEVELS][MAX_NODE_BANK];
  byte node_bad[LEVELS][MAX_NODE_BANK];
  ilx_result_word_t res_mem[RESULT_DEPTH];
  byte res_bad[RESULT_DEPTH];

  // Allocator model, per pool and word
  byte owner[NUM_LPM_POOLS][MAX_DEPTH];
  byte blk_order[NUM_LPM_POOLS][MAX_DEPTH];  // order at a block start, else -1
  // Write legality: fresh = inside a block this command allocated and not yet
  // made visible; reach = reachable from a VRF entry now; drop epoch = epoch in
  // which a word stopped being reachable.
  bit fresh[NUM_LPM_POOLS][MAX_DEPTH];
  bit reach[NUM_LPM_POOLS][MAX_DEPTH];
  bit reach_new[NUM_LPM_POOLS][MAX_DEPTH];
  bit was_reach[NUM_LPM_POOLS][MAX_DEPTH];
  logic [EPOCH_W-1:0] drop_epoch[NUM_LPM_POOLS][MAX_DEPTH];

  function automatic int unsigned pool_depth(int unsigned pool);
    return (pool == POOL_RESULT) ? RESULT_DEPTH : NODE_DEPTH / 4 * BANK_QUARTERS[pool];
  endfunction

  function automatic int unsigned scratch_of(int unsigned pool);
    return (pool == POOL_RESULT) ? RES_SCRATCH : pool_depth(pool) - 64;
  endfunction

  function automatic bit in_scratch(int unsigned pool, int unsigned addr);
    return (addr >= scratch_of(pool)) && (addr < pool_depth(pool));
  endfunction

  function automatic int unsigned popcount(logic [127:0] v);
    int unsigned n = 0;
    for (int i = 0; i < 128; i++) n += int'(v[i]);
    return n;
  endfunction

  function automatic int unsigned order_of_nodes(int unsigned n);
    int unsigned o = 0;
    while ((1 << o) < n) o++;
    return o;
  endfunction

  function automatic int unsigned order_of_entries(int unsigned m);
    return order_of_nodes((m + 3) / 4);
  endfunction

  function automatic logic [5:0] chunk_of(logic [63:0] prefix, int unsigned level);
    logic [69:0] ext;
    ext = {prefix, 6'b0};
    return ext[69-6*level-:6];
  endfunction

  // ---------------------------------------------------------------------------
  // Keys in flight and the grant (the commit unit's part)
  // ---------------------------------------------------------------------------
  logic            [EPOCH_W-1:0] epoch_q;
  logic                          gnt_q;
  int unsigned                   drain_timer;  // older keys in flight for this many cycles
  int unsigned                   drain_min = 0;
  int unsigned                   drain_max = 40;
  int unsigned                   flip_pct = 0;  // epoch moves by other visible writes (ACL flips)
  // Flips granted ahead of the engine's waiting request (the arbiter alternates).
  int unsigned                   flips_under_req = 0;
  int unsigned                   gnt_delay;
  logic                          older_q;
  // One long-lived key: armed, it enters right after the next visible write
  // (tagged with the new epoch) and retires key_life cycles later.
  bit                            key_arm = 1'b0;
  bit                            key_active;
  logic            [EPOCH_W-1:0] key_epoch;
  int unsigned                   key_life = 0;
  longint unsigned               key_retire_cyc = 0;
  assign epoch          = epoch_q;
  assign vis_gnt        = gnt_q;
  assign older_inflight = older_q;

  int unsigned vis_writes = 0;
  logic [EPOCH_W-1:0] last_vis_epoch;  // epoch after the latest visible write
  logic [EPOCH_W-1:0] first_vis_epoch;  // after the first visible write of a command
  bit cmd_vis_seen;
  int unsigned dfl_room_at_vis;  // free list entries when the command's first write was made
  int unsigned cmd_pushes;
  int unsigned cmd_allocs;  // allocations asked for by the command
  int unsigned cmd_bank_writes;  // node and result words written (visible writes aside)
  logic [EPOCH_W-1:0] cmd_epoch_start;  // epoch when the command was taken
  logic [EPOCH_W-1:0] cmd_epoch_cpl;  // epoch at its completion handshake
  int unsigned dfl_max = 0;  // fullest the deferred list got
  int unsigned dfl_room_waits;  // cycles the engine waited for room

  // ---------------------------------------------------------------------------
  // Slots. Mode 0: every cycle free; 1: one in slot_ratio (saturating keys);
  // 2: free with probability free_pct.
  // ---------------------------------------------------------------------------
  int unsigned slot_mode = 0;
  int unsigned slot_ratio = 64;
  int unsigned free_pct = 50;
  longint unsigned cyc;
  logic slot_free_q;
  ilx_slot_kind_e slot_sr[SR_LEN];

  assign probe_ready = probe_valid && slot_free_q && init_done;

  // Probe walk state
  bit                               probe_walking;
  bit                               probe_at_vrf;
  longint unsigned                  probe_t0;
  ilx_probe_req_t                   probe_q;
  int unsigned                      probe_level;
  logic            [NODE_PTR_W-1:0] probe_ptr;
  ilx_probe_rsp_t                   probe_pipe;

  // Copies of model state seen by the DUT's inputs, updated after the edge
  // (non-blocking) so that the DUT samples them race-free.
  bit                               probe_walking_q;
  bit                               probe_at_vrf_q;
  int unsigned                      probe_level_q;
  longint unsigned                  probe_t0_q;
  longint unsigned                  cyc_q;

  function automatic bit probe_reads_node(int unsigned k);
    return probe_walking_q && !probe_at_vrf_q && (probe_level_q == k) &&
        ((cyc_q - probe_t0_q) == longint'(OFF_NODE0 + 3 * k));
  endfunction

  // A bank serves an update access when an empty slot passes, or a probe slot
  // the probe does not read there.
  logic vrf_free;
  logic node_free[LEVELS];
  logic res_free;
  always_comb begin
    vrf_free = (slot_sr[OFF_VRF-1] == SLOT_EMPTY);
    res_free = (slot_sr[OFF_RES-1] == SLOT_EMPTY) || (slot_sr[OFF_RES-1] == SLOT_PROBE);
    for (int k = 0; k < LEVELS; k++) begin
      node_free[k] = (slot_sr[OFF_NODE0+3*k-1] == SLOT_EMPTY) ||
          ((slot_sr[OFF_NODE0+3*k-1] == SLOT_PROBE) && !probe_reads_node(k));
    end
  end

  assign vrf_ack = vrf_req.valid && vrf_free;
  assign res_ack = res_req.valid && res_free;
  for (genvar k = 0; k < LEVELS; k++) begin : g_ack
    assign node_ack[k] = node_req[k].valid && node_free[k];
  end

  // Read pipes (UPD_RD_LAT = 2: ack, stage, response)
  ilx_node_upd_rsp_t node_stage[LEVELS];
  ilx_result_upd_rsp_t res_stage;
  ilx_vrf_upd_rsp_t vrf_stage;

  // ---------------------------------------------------------------------------
  // Allocator and deferred-free list
  // ---------------------------------------------------------------------------
  bit alloc_busy[NUM_LPM_POOLS];
  int unsigned alloc_timer[NUM_LPM_POOLS];
  ilx_alloc_req_t alloc_req_q[NUM_LPM_POOLS];
  logic alloc_rdy_q[NUM_LPM_POOLS];
  int unsigned alloc_cursor[NUM_LPM_POOLS];
  ilx_dfl_entry_t dfl_list[$];
  logic dfl_rdy_q;
  int unsigned allocs_ok = 0;
  int unsigned allocs_oom = 0;
  int unsigned scratch_writes = 0;
  longint unsigned first_scratch_cyc = 0;  // cycle of the first scratch write since cleared
  // Corner-case knobs: corrupt the next scratch word written in this pool;
  // answer OOM without waiting for deferred blocks; hold deferred releases.
  int corrupt_scratch_pool = -1;
  bit alloc_no_wait = 1'b0;
  int unsigned dfl_hold = 0;
  int unsigned dfl_hold_cnt = 0;
  bit scratch_in_use[NUM_LPM_POOLS];  // a live array is expected in scratch

  logic alloc_busy_q[NUM_LPM_POOLS];
  int unsigned dfl_count_q;

  // Map rebuild and claims (ROUTE_RECLAIM). A claim into the superblock
  // claim_fail_super of pool claim_fail_pool is answered claim_fail_status.
  bit reclaim_open = 1'b0;  // a reclaim command is in progress
  int unsigned rebuild_timer;
  int unsigned rebuild_pulses = 0;
  int unsigned reclaim_vrf_reads = 0;
  int claim_fail_pool = -1;
  int unsigned claim_fail_super = 0;
  ilx_alloc_status_e claim_fail_status = ALLOC_ECC;
  typedef struct {
    int unsigned pool;
    int unsigned base;
    int unsigned order;
    ilx_alloc_status_e status;
  } claim_t;
  claim_t claims[$];
  assign rebuild_busy = (rebuild_timer != 0);
  // Pools count as busy for a few cycles after a deferred release (its map write).
  int unsigned release_timer;
  assign route_idle = (release_timer == 0) && !rebuild_busy;

  // Route-table context of bank accesses: the command's, or the walked table's.
  ilx_route_ctx_t cmd_ctx_cur;
  ilx_route_ctx_t walk_ctx_expect;
  ilx_route_ctx_t flush_walk_ctx;
  int unsigned    ctx_errors = 0;
  logic           walk_sel        [LEVELS];
  for (genvar k = 0; k < LEVELS; k++) begin : g_walk_sel
    assign walk_sel[k] = (u_dut.g_node_port[k].owner_q == 2'd2);  // the walk owns the held request
  end

  function automatic void check_ctx(ilx_route_ctx_t ctx, bit from_walk, string what);
    ilx_route_ctx_t want = from_walk ? walk_ctx_expect : cmd_ctx_cur;
    if (ctx != want) begin
      ctx_errors++;
      fail($sformatf(
           "%s access with table context vrf %0d af %0d, expected vrf %0d af %0d (%s)",
           what,
           ctx.vrf,
           ctx.af,
           want.vrf,
           want.af,
           from_walk ? "walk" : "command"
           ));
    end
  endfunction
  for (genvar p = 0; p < NUM_LPM_POOLS; p++) begin : g_alloc_ready
    assign alloc_ready[p] = !alloc_busy_q[p] && alloc_rdy_q[p];
  end
  assign dfl_ready = (dfl_count_q < DFL_DEPTH) && dfl_rdy_q;
  assign dfl_space = 6'(DFL_DEPTH - dfl_count_q);

  function automatic bit drained(int unsigned pool, int unsigned addr);
    return !was_reach[pool][addr] || (epoch_q != drop_epoch[pool][addr]) || !older_q;
  endfunction

  function automatic bit dfl_holds(int unsigned pool);
    foreach (dfl_list[i]) if (dfl_list[i].pool == POOL_W'(pool)) return 1'b1;
    return 1'b0;
  endfunction

  // Exact allocated block of the DUT, not reachable and no older key can reach it.
  function automatic bit release_ok(int unsigned pool, int unsigned base, int unsigned order,
                                    string what);
    int unsigned size = 1 << order;
    if ((base % size) != 0 || base + size > pool_depth(pool)) begin
      fail($sformatf("%s: pool %0d base %0d order %0d out of range", what, pool, base, order));
      return 1'b0;
    end
    if (owner[pool][base] != OWN_DUT || blk_order[pool][base] != byte'(order)) begin
      fail($sformatf(
           "%s: pool %0d base %0d order %0d is not an allocated block (owner %0d order %0d)",
           what,
           pool,
           base,
           order,
           owner[pool][base],
           blk_order[pool][base]
           ));
      return 1'b0;
    end
    for (int unsigned w = base; w < base + size; w++) begin
      if (reach[pool][w]) begin
        fail($sformatf("%s: pool %0d word %0d still reachable", what, pool, w));
        return 1'b0;
      end
      if (!drained(pool, w)) begin
        fail($sformatf("%s: pool %0d word %0d freed while older keys may read it", what, pool, w));
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic void block_free(int unsigned pool, int unsigned base, int unsigned order);
    for (int unsigned w = base; w < base + (1 << order); w++) begin
      owner[pool][w] = OWN_FREE;
      blk_order[pool][w] = -1;
      fresh[pool][w] = 1'b0;
    end
  endfunction

  function automatic void block_take(int unsigned pool, int unsigned base, int unsigned order,
                                     byte who);
    for (int unsigned w = base; w < base + (1 << order); w++) begin
      if (owner[pool][w] != OWN_FREE)
        fail($sformatf("double allocation pool %0d word %0d", pool, w));
      owner[pool][w] = who;
      blk_order[pool][w] = -1;
      fresh[pool][w] = (who == OWN_DUT);
    end
    blk_order[pool][base] = byte'(order);
  endfunction

  // First fit from a moving cursor so that placement varies.
  function automatic int alloc_find(int unsigned pool, int unsigned order);
    int unsigned size = 1 << order;
    int unsigned slots = pool_depth(pool) / size;
    for (int unsigned i = 0; i < slots; i++) begin
      int unsigned base = ((alloc_cursor[pool] + i) % slots) * size;
      bit ok = 1'b1;
      for (int unsigned w = base; w < base + size; w++) begin
        if (owner[pool][w] != OWN_FREE) begin
          ok = 1'b0;
          break;
        end
      end
      if (ok) begin
        alloc_cursor[pool] = (alloc_cursor[pool] + i + 1) % slots;
        return int'(base);
      end
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Trie walk over the memories (the reference view of what a key can reach)
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [11:0] vrf;
    logic        af;
    logic [6:0]  len;
    logic [63:0] prefix;
  } rkey_t;

  typedef struct {
    int unsigned pool;
    int unsigned base;
    int unsigned order;
  } blk_t;

  rkey_t       walk_keys   [$];
  int unsigned walk_nhs    [$];
  blk_t        walk_blocks [$];
  int unsigned walk_faults;

  // Depth-first from one node; collects routes, the arrays below and checks
  // the format (no empty node, nothing below the last level, aligned blocks).
  function automatic void walk_from(int unsigned vrf, bit af, int unsigned level0,
                                    int unsigned addr0, logic [69:0] path0, bit collect_routes);
    ilx_node_t          fr_node                                     [LEVELS];
    logic        [69:0] fr_path                                     [LEVELS];
    int                 fr_c                                        [LEVELS];
    int                 lv;
    int unsigned        max_level = af ? LEVELS - 1 : V4_LEVELS - 1;
    lv = int'(level0);
    fr_node[lv] = node_mem[lv][addr0];
    fr_path[lv] = path0;
    fr_c[lv] = -1;  // -1: node just entered
    while (lv >= int'(level0)) begin
      if (fr_c[lv] < 0) begin
        ilx_node_t   n = fr_node[lv];
        int unsigned m = popcount({2'b0, n.int_bitmap});
        int unsigned kids = popcount({64'b0, n.ext_bitmap});
        fr_c[lv] = 0;
        if (m == 0 && kids == 0) begin
          fail($sformatf("empty node at level %0d (vrf %0d af %0d)", lv, vrf, af));
          walk_faults++;
        end
        if (kids != 0 && lv == int'(max_level)) begin
          fail($sformatf("children below the last level %0d", lv));
          walk_faults++;
          n.ext_bitmap = '0;
          fr_node[lv] = n;
          kids = 0;
        end
        if (m != 0) begin
          walk_blocks.push_back('{POOL_RESULT, n.result_base, order_of_entries(m)});
          if ((n.result_base % (1 << order_of_entries(m))) != 0) fail("unaligned result array");
          if (collect_routes) begin
            for (int j = 1; j <= 6; j++) begin
              for (int r = 0; r < (1 << j); r++) begin
                int unsigned bitn = (1 << j) - 2 + r;
                if (n.int_bitmap[bitn]) begin
                  int unsigned idx = popcount({2'b0, n.int_bitmap & ((126'(1) << bitn) - 1)});
                  logic [69:0] p = fr_path[lv] | (70'(r << (6 - j)) << (64 - 6 * lv));
                  rkey_t key;
                  key.vrf = 12'(vrf);
                  key.af = af;
                  key.len = 7'(6 * lv + j);
                  key.prefix = p[69:6];
                  if (6 * lv + j > (af ? 64 : 32)) begin
                    fail($sformatf("prefix longer than the family allows: /%0d", 6 * lv + j));
                  end
                  walk_keys.push_back(key);
                  walk_nhs.push_back(int'(res_mem[n.result_base|17'(idx/4)].nh[idx%4]));
                end
              end
            end
          end
        end
        if (kids != 0) begin
          walk_blocks.push_back('{lv + 1, n.child_base, order_of_nodes(kids)});
          if ((n.child_base % (1 << order_of_nodes(kids))) != 0) fail("unaligned child array");
        end
      end else if (fr_c[lv] >= 64) begin
        lv--;
      end else begin
        int c = fr_c[lv];
        fr_c[lv]++;
        if (fr_node[lv].ext_bitmap[c]) begin
          int unsigned child = fr_node[lv].child_base | NODE_PTR_W'(popcount(
              {64'b0, fr_node[lv].ext_bitmap & ((64'(1) << c) - 1)}
          ));
          fr_node[lv+1] = node_mem[lv+1][child];
          fr_path[lv+1] = fr_path[lv] | (70'(c) << (64 - 6 * lv));
          fr_c[lv+1] = -1;
          lv++;
        end
      end
    end
  endfunction

  function automatic void walk_table(int unsigned vrf, bit af, bit collect_routes);
    ilx_vrf_entry_t e = vrf_mem[{vrf[VRF_W-1:0], af}];
    walk_keys.delete();
    walk_nhs.delete();
    walk_blocks.delete();
    walk_faults = 0;
    if (e.root_valid) begin
      walk_blocks.push_back('{0, e.root_ptr, 0});
      walk_from(vrf, af, 0, e.root_ptr, '0, collect_routes);
    end
  endfunction

  // Reachability after a visible write; words that stop being reachable get
  // the epoch in which that happened.
  function automatic void recompute_reach(logic [EPOCH_W-1:0] new_epoch);
    for (int p = 0; p < NUM_LPM_POOLS; p++) for (int w = 0; w < MAX_DEPTH; w++) reach_new[p][w] = 0;
    for (int unsigned i = 0; i < VRF_ENTRIES; i++) begin
      if (vrf_mem[i].root_valid) begin
        walk_table(i / 2, i[0], 1'b0);
        foreach (walk_blocks[b]) begin
          for (
              int unsigned w = walk_blocks[b].base;
              w < walk_blocks[b].base + (1 << walk_blocks[b].order);
              w++
          ) begin
            if (w < MAX_DEPTH) reach_new[walk_blocks[b].pool][w] = 1'b1;
          end
        end
      end
    end
    for (int p = 0; p < NUM_LPM_POOLS; p++) begin
      for (int w = 0; w < MAX_DEPTH; w++) begin
        if (reach[p][w] && !reach_new[p][w]) begin
          was_reach[p][w]  = 1'b1;
          drop_epoch[p][w] = new_epoch;
        end
        reach[p][w] = reach_new[p][w];
      end
    end
  endfunction

  // A non-visible write: only into a block of this command not yet visible,
  // or into scratch that no key can reach.
  function automatic void check_write(int unsigned pool, int unsigned addr);
    if (reach[pool][addr]) begin
      fail($sformatf("write to reachable word: pool %0d addr %0d", pool, addr));
    end else if (in_scratch(pool, addr)) begin
      scratch_writes++;
      if (first_scratch_cyc == 0) first_scratch_cyc = cyc;
      if (!drained(pool, addr))
        fail($sformatf("scratch write while older keys may read it: pool %0d", pool));
    end else if (!fresh[pool][addr]) begin
      fail($sformatf("write outside this command's new blocks: pool %0d addr %0d", pool, addr));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Model reset (the table sweep and allocator init after reset)
  // ---------------------------------------------------------------------------
  function automatic void models_init();
    for (int i = 0; i < VRF_ENTRIES; i++) begin
      vrf_mem[i] = '0;
      vrf_bad[i] = 0;
    end
    for (int k = 0; k < LEVELS; k++) begin
      for (int a = 0; a < MAX_NODE_BANK; a++) begin
        node_mem[k][a] = '0;
        node_bad[k][a] = 0;
      end
    end
    for (int a = 0; a < RESULT_DEPTH; a++) begin
      res_mem[a] = '0;
      res_bad[a] = 0;
    end
    for (int p = 0; p < NUM_LPM_POOLS; p++) begin
      for (int w = 0; w < MAX_DEPTH; w++) begin
        owner[p][w] = OWN_FREE;
        blk_order[p][w] = -1;
        fresh[p][w] = 0;
        reach[p][w] = 0;
        was_reach[p][w] = 0;
        drop_epoch[p][w] = '0;
      end
      block_take(p, scratch_of(p), (p == POOL_RESULT) ? 5 : 6, OWN_SCRATCH);
      scratch_in_use[p] = 1'b0;
      alloc_busy[p] = 0;
      alloc_cursor[p] = $urandom_range(0, 15);
    end
    dfl_list.delete();
    probe_walking = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Neighbours, one clocked process in a fixed order
  // ---------------------------------------------------------------------------
  function automatic void serve_probe();
    ilx_probe_rsp_t r = '0;
    if (probe_valid && probe_ready) begin
      if (probe_walking) fail("probe accepted while another is in flight");
      probe_walking = 1'b1;
      probe_at_vrf  = 1'b1;
      probe_t0      = cyc;
      probe_q       = probe;
      probe_level   = 0;
    end else if (probe_walking) begin
      longint unsigned age = cyc - probe_t0;
      if (probe_at_vrf && age == OFF_VRF) begin
        int unsigned idx = {probe_q.vrf, probe_q.af};
        r.valid      = 1'b1;
        r.is_vrf     = 1'b1;
        r.vrf_entry  = vrf_mem[idx];
        r.ecc_corr   = (vrf_bad[idx] == 1);
        r.ecc_uncorr = (vrf_bad[idx] == 2);
        if (r.ecc_uncorr) r.vrf_entry = r.vrf_entry ^ 36'h5_A5A5_A5A5;
        r.last = r.ecc_uncorr || !r.vrf_entry.root_valid;
        probe_at_vrf = 1'b0;
        probe_ptr = r.vrf_entry.root_ptr;
        if (r.last) probe_walking = 1'b0;
      end else if (!probe_at_vrf && age == longint'(OFF_NODE0 + 3 * probe_level)) begin
        ilx_node_t n = node_mem[probe_level][probe_ptr];
        logic [5:0] c = chunk_of(probe_q.prefix, probe_level);
        r.valid      = 1'b1;
        r.level      = LEVEL_W'(probe_level);
        r.addr       = probe_ptr;
        r.ecc_corr   = (node_bad[probe_level][probe_ptr] == 1);
        r.ecc_uncorr = (node_bad[probe_level][probe_ptr] == 2);
        if (r.ecc_uncorr) n.int_bitmap = n.int_bitmap ^ 126'h3_0000_F0F0;
        r.node = n;
        r.last = r.ecc_uncorr || (probe_level == 32'(probe_q.last_level)) ||
            (!probe_q.af && probe_level == V4_LEVELS - 1) || (probe_level == LEVELS - 1) ||
            !n.ext_bitmap[c];
        if (r.last) begin
          probe_walking = 1'b0;
        end else begin
          probe_ptr = n.child_base |
              NODE_PTR_W'(popcount({64'b0, n.ext_bitmap & ((64'(1) << c) - 1)}));
          probe_level++;
        end
      end
    end
    probe_pipe      <= r;
    probe_rsp       <= probe_pipe;
    probe_walking_q <= probe_walking;
    probe_at_vrf_q  <= probe_at_vrf;
    probe_level_q   <= probe_level;
    probe_t0_q      <= probe_t0;
  endfunction

  function automatic void serve_ports();
    bit vis = 1'b0;
    ilx_vrf_upd_rsp_t vr = '0;
    // VRF port: visible writes, and reads of the reclaim walk
    if (vrf_ack) begin
      if (vrf_req.addr >= VRF_ENTRIES) begin
        fail("VRF access out of range");
      end else if (!vrf_req.write) begin
        if (vrf_req.visible) fail("visible VRF read");
        if (!reclaim_open) fail("VRF entry read outside a reclaim");
        vr.valid      = 1'b1;
        vr.data       = vrf_mem[vrf_req.addr];
        vr.ecc_corr   = (vrf_bad[vrf_req.addr] == 1);
        vr.ecc_uncorr = (vrf_bad[vrf_req.addr] == 2);
        if (vr.ecc_uncorr) vr.data = vr.data ^ 36'h5_A5A5_A5A5;
        reclaim_vrf_reads++;
        walk_ctx_expect = ilx_route_ctx_t'(vrf_req.addr);
      end else begin
        if (!vrf_req.visible) fail("VRF write that is not the visible write");
        if (!gnt_q) fail("visible VRF write without the grant");
        vrf_mem[vrf_req.addr] = vrf_req.data;
        vrf_bad[vrf_req.addr] = 0;
        vis = 1'b1;
      end
    end
    vrf_stage <= vr;
    vrf_rsp   <= vrf_stage;
    for (int k = 0; k < LEVELS; k++) begin
      ilx_node_upd_rsp_t r = '0;
      if (node_ack[k]) begin
        check_ctx(node_req[k].ctx, walk_sel[k], $sformatf("node %0d", k));
        if (node_req[k].addr >= pool_depth(k)) begin
          fail($sformatf("node %0d access out of range", k));
        end else if (node_req[k].write) begin
          if (node_req[k].visible) begin
            if (!gnt_q) fail("visible node write without the grant");
            vis = 1'b1;
          end else begin
            check_write(k, node_req[k].addr);
            cmd_bank_writes++;
          end
          node_mem[k][node_req[k].addr] = node_req[k].data;
          node_bad[k][node_req[k].addr] = 0;
          if (!node_req[k].visible) begin
            if (corrupt_scratch_pool == k && in_scratch(k, node_req[k].addr)) begin
              node_bad[k][node_req[k].addr] = 2;
              corrupt_scratch_pool = -1;
            end
          end
        end else begin
          r.valid      = 1'b1;
          r.data       = node_mem[k][node_req[k].addr];
          r.ecc_corr   = (node_bad[k][node_req[k].addr] == 1);
          r.ecc_uncorr = (node_bad[k][node_req[k].addr] == 2);
          if (r.ecc_uncorr) r.data.ext_bitmap = r.data.ext_bitmap ^ 64'hFF00_0000_0000_0FF0;
        end
      end
      node_stage[k] <= r;
      node_rsp[k]   <= node_stage[k];
    end
    begin
      ilx_result_upd_rsp_t r = '0;
      if (res_ack) begin
        check_ctx(res_req.ctx, 1'b0, "result");
        if (res_req.addr >= RESULT_DEPTH) begin
          fail("result access out of range");
        end else if (res_req.write) begin
          check_write(POOL_RESULT, res_req.addr);
          cmd_bank_writes++;
          if (corrupt_scratch_pool == POOL_RESULT && in_scratch(POOL_RESULT, res_req.addr)) begin
            corrupt_scratch_pool  = -1;
            res_mem[res_req.addr] = res_req.data;
            res_bad[res_req.addr] = 2;
          end else begin
            res_mem[res_req.addr] = res_req.data;
            res_bad[res_req.addr] = 0;
          end
        end else begin
          r.valid      = 1'b1;
          r.data       = res_mem[res_req.addr];
          r.ecc_corr   = (res_bad[res_req.addr] == 1);
          r.ecc_uncorr = (res_bad[res_req.addr] == 2);
          if (r.ecc_uncorr) r.data = r.data ^ 80'h1234_0000_0000_0000_5678;
        end
      end
      res_stage <= r;
      res_rsp   <= res_stage;
    end
    // Visible write performed: the epoch moves in the next cycle, the grant
    // drops with it; every block still fresh is now reachable or was freed.
    if (vis) begin
      vis_writes++;
      epoch_q <= epoch_q + 1;
      gnt_q   <= 1'b0;
      last_vis_epoch = epoch_q + 1;
      if (!cmd_vis_seen) begin
        first_vis_epoch = epoch_q + 1;
        dfl_room_at_vis = DFL_DEPTH - dfl_list.size();
      end
      cmd_vis_seen = 1'b1;
      drain_timer  = $urandom_range(drain_min, drain_max);
      if (key_arm) begin
        key_arm = 1'b0;
        key_active = 1'b1;
        key_epoch = epoch_q + 1;
        key_retire_cyc = cyc + key_life;
      end
      recompute_reach(epoch_q + 1);
      for (int p = 0; p < NUM_LPM_POOLS; p++) for (int w = 0; w < MAX_DEPTH; w++) fresh[p][w] = 0;
    end else begin
      if (!gnt_q && vis_req && !older_q && flips_under_req != 0) begin
        epoch_q <= epoch_q + 1;
        flips_under_req--;
        drain_timer = $urandom_range(drain_min, drain_max);
      end else if (!gnt_q && vis_req && !older_q && gnt_delay == 0) begin
        gnt_q <= 1'b1;
      end else if (!gnt_q && !vis_req && !older_q && flip_pct != 0 && $urandom_range(
              0, 999
          ) < flip_pct) begin
        epoch_q <= epoch_q + 1;  // someone else's visible write
        drain_timer = $urandom_range(drain_min, drain_max);
      end
    end
    if (gnt_q && !vis_req) fail("grant held without a request");
  endfunction

  // Exact free aligned block after the rebuild: mark it allocated.
  function automatic ilx_alloc_status_e claim_block(int unsigned pool, int unsigned base,
                                                    int unsigned order);
    int unsigned size = 1 << order;
    ilx_alloc_status_e st = ALLOC_OK;
    if (claim_fail_pool == int'(pool) && (base / 64) == claim_fail_super) begin
      st = claim_fail_status;
      if (st == ALLOC_ECC) begin
        for (int unsigned w = claim_fail_super * 64; w < claim_fail_super * 64 + 64; w++) begin
          if (owner[pool][w] == OWN_FREE) owner[pool][w] = OWN_OUT;
        end
      end
    end else if ((base % size) != 0 || base + size > pool_depth(pool)) begin
      st = ALLOC_BAD_BLOCK;
    end else begin
      for (int unsigned w = base; w < base + size; w++) begin
        if (owner[pool][w] != OWN_FREE) st = ALLOC_BAD_BLOCK;
      end
      if (st == ALLOC_OK) block_take(pool, base, order, OWN_DUT);
    end
    claims.push_back('{pool, base, order, st});
    return st;
  endfunction

  // Rebuild pulse: the maps of pools 0..11 are cleared but for scratch.
  function automatic void serve_rebuild();
    if (rebuild) begin
      rebuild_pulses++;
      if (!reclaim_open) fail("map rebuild outside a reclaim");
      if (rebuild_busy) fail("map rebuild pulse while the rebuild runs");
      if (release_timer != 0) fail("map rebuild pulse while a release is in its pool");
      if (dfl_list.size() != 0) fail("map rebuild while deferred blocks wait");
      if (u_dut.walk_busy) fail("map rebuild while a flush walk runs");
      for (int p = 0; p < NUM_LPM_POOLS; p++) begin
        if (alloc_busy[p]) fail($sformatf("map rebuild while pool %0d works", p));
        for (int w = 0; w < pool_depth(p); w++) begin
          if (owner[p][w] != OWN_SCRATCH) begin
            owner[p][w] = OWN_FREE;
            blk_order[p][w] = -1;
            fresh[p][w] = 1'b0;
          end
        end
      end
      rebuild_timer = $urandom_range(2, 40);
    end else if (rebuild_timer != 0) begin
      rebuild_timer--;
    end
    if (release_timer != 0) release_timer--;
  endfunction

  function automatic void serve_alloc();
    for (int p = 0; p < NUM_LPM_POOLS; p++) begin
      ilx_alloc_rsp_t r = '0;
      logic rv = 1'b0;
      if (alloc_valid[p] && alloc_ready[p]) begin
        if (alloc_req[p].op == ALLOC_OP_CLAIM && (!reclaim_open || rebuild_busy))
          fail($sformatf("claim in pool %0d outside the reclaim walk", p));
        if (rebuild_busy) fail($sformatf("pool %0d request during the map rebuild", p));
        alloc_busy[p]  = 1'b1;
        alloc_timer[p] = $urandom_range(1, 4);
        alloc_req_q[p] = alloc_req[p];
        if (alloc_req[p].op == ALLOC_OP_ALLOC) cmd_allocs++;
      end else if (alloc_busy[p]) begin
        if (alloc_timer[p] > 1) begin
          alloc_timer[p]--;
        end else if (alloc_req_q[p].op == ALLOC_OP_CLAIM) begin
          r.status = claim_block(p, alloc_req_q[p].base, alloc_req_q[p].order);
          r.base = alloc_req_q[p].base;
          rv = 1'b1;
          alloc_busy[p] = 1'b0;
        end else if (alloc_req_q[p].op == ALLOC_OP_FREE) begin
          if (release_ok(p, alloc_req_q[p].base, alloc_req_q[p].order, "free")) begin
            block_free(p, alloc_req_q[p].base, alloc_req_q[p].order);
            r.status = ALLOC_OK;
          end else begin
            r.status = ALLOC_BAD_BLOCK;
          end
          r.base = alloc_req_q[p].base;
          rv = 1'b1;
          alloc_busy[p] = 1'b0;
        end else begin
          int base = alloc_find(p, alloc_req_q[p].order);
          if (base >= 0) begin
            block_take(p, base, alloc_req_q[p].order, OWN_DUT);
            r.status = ALLOC_OK;
            r.base = 17'(base);
            rv = 1'b1;
            alloc_busy[p] = 1'b0;
            allocs_ok++;
          end else if (!dfl_holds(p) || alloc_no_wait) begin
            r.status = ALLOC_OOM;
            rv = 1'b1;
            alloc_busy[p] = 1'b0;
            allocs_oom++;
          end
          // else: wait for the deferred list to release a block of this pool
        end
      end
      alloc_rsp_valid[p] <= rv;
      alloc_rsp[p]       <= r;
      alloc_busy_q[p]    <= alloc_busy[p];
      alloc_rdy_q[p]     <= ($urandom_range(0, 99) < 70);
    end
  endfunction

  function automatic void serve_dfl();
    if (dfl_valid && dfl_ready) begin
      if (dfl.epoch != last_vis_epoch)
        fail("deferred entry does not carry the epoch of its visible write");
      if (dfl.pool >= NUM_LPM_POOLS) fail("deferred entry pool out of range");
      else if (owner[dfl.pool][dfl.base] != OWN_DUT || blk_order[dfl.pool][dfl.base] != byte'(dfl.order))
        fail($sformatf(
             "deferred entry is not an allocated block: pool %0d base %0d order %0d",
             dfl.pool,
             dfl.base,
             dfl.order
             ));
      foreach (dfl_list[i]) begin
        if (dfl_list[i].pool == dfl.pool && dfl_list[i].base == dfl.base)
          fail("block queued twice");
      end
      dfl_list.push_back(dfl);
      if (dfl_list.size() > dfl_max) dfl_max = dfl_list.size();
      cmd_pushes++;
    end
    if (dfl_list.size() != 0) begin
      ilx_dfl_entry_t h = dfl_list[0];
      if (epoch_q != h.epoch || !older_q) dfl_hold_cnt++;
      if (dfl_hold_cnt > dfl_hold) begin
        dfl_hold_cnt = 0;
        if (release_ok(h.pool, h.base, h.order, "deferred release"))
          block_free(h.pool, h.base, h.order);
        void'(dfl_list.pop_front());
        release_timer = $urandom_range(1, 6);
      end
    end
    dfl_rdy_q   <= ($urandom_range(0, 99) < 80);
    dfl_count_q <= dfl_list.size();
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_q     <= '0;
      gnt_q       <= 1'b0;
      older_q     <= 1'b0;
      slot_free_q <= 1'b0;
      probe_rsp   <= '0;
      probe_pipe  <= '0;
      res_rsp     <= '0;
      res_stage   <= '0;
      vrf_rsp     <= '0;
      vrf_stage   <= '0;
      rebuild_timer = 0;
      release_timer = 0;
      dfl_rdy_q <= 1'b0;
      for (int k = 0; k < LEVELS; k++) begin
        node_rsp[k]   <= '0;
        node_stage[k] <= '0;
      end
      for (int p = 0; p < NUM_LPM_POOLS; p++) begin
        alloc_rsp_valid[p] <= 1'b0;
        alloc_rsp[p]       <= '0;
        alloc_rdy_q[p]     <= 1'b0;
      end
      for (int i = 0; i < SR_LEN; i++) slot_sr[i] <= SLOT_KEY;
      drain_timer = 0;
      key_active = 1'b0;
      cyc = 0;
      dfl_count_q <= 0;
      probe_walking_q <= 1'b0;
      for (int p = 0; p < NUM_LPM_POOLS; p++) alloc_busy_q[p] <= 1'b0;
      gnt_delay = 0;
    end else begin
      if (cyc == SIM_CYCLE_LIMIT) begin
        fail("simulation cycle limit reached");
        $display("%0d passed, %0d failed", tests_passed, tests_failed + 1);
        $finish;
      end
      // A flush walk works for the flushed table (its start is observed only
      // to know when the expectation changes).
      if (u_dut.ctrl_walk_start && !u_dut.ctrl_walk_reclaim) walk_ctx_expect = flush_walk_ctx;
      serve_probe();
      serve_ports();
      serve_alloc();
      serve_dfl();
      serve_rebuild();
      // (the engine's state compared by name: enum constants across the
      // hierarchy do not compare reliably in this simulator)
      if (!u_dut.u_ctrl.move_q && 32'(dfl_space) < 32'(u_dut.u_ctrl.plan.super_count) &&
          u_dut.u_ctrl.state_q.name() == "S_DFL_WAIT") begin
        dfl_room_waits++;
      end
      // slot entering now, then the next cycle's free/busy decision
      slot_sr[0] <= (probe_valid && probe_ready) ? SLOT_PROBE :
          (slot_free_q ? SLOT_EMPTY : SLOT_KEY);
      for (int i = 1; i < SR_LEN; i++) slot_sr[i] <= slot_sr[i-1];
      case (slot_mode)
        0: slot_free_q <= 1'b1;
        1: slot_free_q <= ((cyc + 1) % slot_ratio) == 0;
        default: slot_free_q <= ($urandom_range(0, 99) < free_pct);
      endcase
      if (drain_timer != 0) drain_timer--;
      if (key_active && cyc >= key_retire_cyc) key_active = 1'b0;
      older_q <= (drain_timer != 0) || (key_active && (epoch_q != key_epoch));
      gnt_delay = (gnt_delay != 0) ? gnt_delay - 1 : (vis_req && !gnt_q ? $urandom_range(0, 6) : 0);
      cyc++;
    end
    cyc_q <= cyc;
  end

  // A flush may start its probe only once the previous walk has finished.
  always @(posedge clk) begin
    if (rst_n && probe_valid && probe_ready && cmd.opcode == OP_ROUTE_FLUSH && u_dut.walk_busy) begin
      fail("flush probed while a walk runs");
    end
  end

  // ---------------------------------------------------------------------------
  // Reference model of the route set
  // ---------------------------------------------------------------------------
  int unsigned ref_nh       [     rkey_t];
  bit          ref_def_valid[VRF_ENTRIES];
  int unsigned ref_def_nh   [VRF_ENTRIES];

  function automatic rkey_t mk_key(int unsigned vrf, bit af, int unsigned len, logic [63:0] prefix);
    rkey_t k;
    k.vrf = 12'(vrf);
    k.af = af;
    k.len = 7'(len);
    k.prefix = prefix & ~(64'hFFFF_FFFF_FFFF_FFFF >> len);
    if (len == 0) k.prefix = '0;
    return k;
  endfunction

  // The memory trie of (vrf, af) holds exactly the reference routes.
  function automatic void check_table(int unsigned vrf, bit af);
    int unsigned idx = {vrf[VRF_W-1:0], af};
    int unsigned expected = 0;
    walk_table(vrf, af, 1'b1);
    foreach (walk_keys[i]) begin
      if (!ref_nh.exists(walk_keys[i])) begin
        fail($sformatf(
             "table holds /%0d %h (vrf %0d af %0d) not in the reference",
             walk_keys[i].len,
             walk_keys[i].prefix,
             vrf,
             af
             ));
      end else if (ref_nh[walk_keys[i]] != walk_nhs[i]) begin
        fail($sformatf(
             "next hop of /%0d %h: table %0d, reference %0d",
             walk_keys[i].len,
             walk_keys[i].prefix,
             walk_nhs[i],
             ref_nh[walk_keys[i]]
             ));
      end
    end
    foreach (ref_nh[k]) if (k.vrf == 12'(vrf) && k.af == af) expected++;
    if (expected != walk_keys.size()) begin
      fail(
          $sformatf(
          "vrf %0d af %0d: table has %0d routes, reference %0d", vrf, af, walk_keys.size(), expected
          ));
    end
    if (vrf_mem[idx].default_valid != ref_def_valid[idx] ||
        (ref_def_valid[idx] && vrf_mem[idx].default_nh != NH_W'(ref_def_nh[idx]))) begin
      fail($sformatf("vrf %0d af %0d default differs", vrf, af));
    end
  endfunction

  // Every block the DUT holds is reachable (or, with pending, still on the
  // deferred list), and every reachable block is held.
  function automatic void check_accounting(bit pending);
    int unsigned held[int unsigned];
    int unsigned seen[int unsigned];
    if (pending)
      foreach (dfl_list[i]) seen[(int'(dfl_list[i].pool)<<20)|int'(dfl_list[i].base)] = 1;
    for (int p = 0; p < NUM_LPM_POOLS; p++) begin
      for (int w = 0; w < pool_depth(p); w++) begin
        if (owner[p][w] == OWN_DUT && blk_order[p][w] >= 0) held[(p<<20)|w] = blk_order[p][w];
      end
    end
    for (int unsigned i = 0; i < VRF_ENTRIES; i++) begin
      if (vrf_mem[i].root_valid) begin
        walk_table(i / 2, i[0], 1'b0);
        foreach (walk_blocks[b]) begin
          int unsigned key = (walk_blocks[b].pool << 20) | walk_blocks[b].base;
          if (in_scratch(walk_blocks[b].pool, walk_blocks[b].base)) begin
            if (!scratch_in_use[walk_blocks[b].pool]) begin
              fail($sformatf("a table still points into scratch of pool %0d", walk_blocks[b].pool));
            end
            continue;
          end
          if (seen.exists(key))
            fail($sformatf(
                 "block reached twice: pool %0d base %0d", walk_blocks[b].pool, walk_blocks[b].base
                 ));
          seen[key] = 1;
          if (!held.exists(key) || held[key] != walk_blocks[b].order) begin
            fail($sformatf(
                 "reachable block not allocated: pool %0d base %0d order %0d",
                 walk_blocks[b].pool,
                 walk_blocks[b].base,
                 walk_blocks[b].order
                 ));
          end
        end
      end
    end
    foreach (held[key]) begin
      if (!seen.exists(key)) begin
        fail($sformatf(
             "block leaked: pool %0d base %0d order %0d", key >> 20, key & 20'hFFFFF, held[key]));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Command driver
  // ---------------------------------------------------------------------------
  int unsigned cpl_ready_pct = 80;
  longint unsigned last_cycles;
  longint unsigned cmd_cycles[$];

  task automatic route_cmd(input ilx_opcode_e op, input int unsigned vrf, input bit af,
                           input int unsigned len, input logic [63:0] prefix, input int unsigned nh,
                           input bit default_valid, output ilx_cpl_t result);
    longint unsigned t0;
    int unsigned wait_cycles = 0;
    @(negedge clk);
    cmd = '0;
    cmd.opcode = op;
    cmd.tag = 16'($urandom());
    cmd.vrf = 12'(vrf);
    cmd.af = af;
    cmd.len = 7'(len);
    cmd.prefix = prefix;
    cmd.next_hop = 20'(nh);
    cmd.default_valid = default_valid;
    cmd_valid = 1'b1;
    cmd_vis_seen = 1'b0;
    cmd_ctx_cur.vrf = 12'(vrf);
    cmd_ctx_cur.af = af;
    if (op == OP_ROUTE_FLUSH) flush_walk_ctx = cmd_ctx_cur;
    reclaim_open = (op == OP_ROUTE_RECLAIM);
    cmd_pushes   = 0;
    cmd_allocs   = 0;
    cmd_bank_writes = 0;
    while (!cmd_ready) @(negedge clk);
    t0 = cyc;
    cmd_epoch_start = epoch_q;
    @(negedge clk);
    cmd_valid = 1'b0;
    forever begin
      cpl_ready = ($urandom_range(0, 99) < cpl_ready_pct);
      #1;
      if (cpl_valid && cpl_ready) break;
      @(negedge clk);
      if (++wait_cycles > CMD_TIMEOUT) begin
        fail($sformatf("command %0s timed out", op.name()));
        break;
      end
    end
    result = cpl;
    cmd_epoch_cpl = epoch_q;
    if (cpl.tag != cmd.tag || cpl.opcode != op) fail("completion tag or opcode mismatch");
    if (cmd_pushes > dfl_room_at_vis) begin
      fail($sformatf(
           "%0d blocks pushed, only %0d free list entries at the visible write",
           cmd_pushes,
           dfl_room_at_vis
           ));
    end
    @(negedge clk);
    cpl_ready = 1'b0;
    last_cycles = cyc - t0;
    reclaim_open = 1'b0;
  endtask

  `include "tb_lpm_upd_tests.svh"

endmodule
