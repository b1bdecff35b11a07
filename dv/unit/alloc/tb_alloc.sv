// Unit test of ilx_alloc: random and directed alloc/free/claim/deferred traffic
// and map rebuilds on all 19 pools against a per-word reference model and an
// epoch-tagged key model.
module tb_alloc;
  import ilx_pkg::*;

  localparam int unsigned NODE_DEPTH = 1024;
  localparam int unsigned RESULT_DEPTH = 6144;  // 96 superblocks: three pick groups
  localparam int unsigned CUT_DEPTH = 4096;
  localparam int unsigned RULE_ROWS = 1024;
  localparam int unsigned OP_CYCLES = 10;  // accept to accept, one operation per pool
  // A releasable head waits for the pool's current operation and, round robin,
  // at most one request and one check: 3 operations.
  localparam int unsigned RELEASE_BOUND = 3 * OP_CYCLES;
  localparam int unsigned TIMEOUT = 20000;

`include "alloc_model.svh"

  logic clk;
  logic rst_n;
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic                    req_valid       [NUM_POOLS];
  logic                    req_ready       [NUM_POOLS];
  ilx_alloc_req_t          req             [NUM_POOLS];
  logic                    rsp_valid       [NUM_POOLS];
  ilx_alloc_rsp_t          rsp             [NUM_POOLS];
  logic                    upd_dfl_valid;
  logic                    upd_dfl_ready;
  ilx_dfl_entry_t          upd_dfl;
  logic [             5:0] upd_dfl_space;
  logic                    commit_dfl_valid;
  logic                    commit_dfl_ready;
  ilx_dfl_entry_t          commit_dfl;
  logic                    commit_dfl_rsp_valid;
  ilx_alloc_status_e       commit_dfl_rsp;
  logic                    upd_rebuild;
  logic                    rebuild_busy;
  logic                    route_idle;
  logic [     EPOCH_W-1:0] epoch;
  logic                    older_inflight;
  logic [FREE_WORDS_W-1:0] free_words      [NUM_POOLS];
  logic                    init_done;
  logic                    busy;
  ilx_ecc_evt_t            ecc             [NUM_POOLS];

  ilx_alloc #(
      .NODE_DEPTH  (NODE_DEPTH),
      .RESULT_DEPTH(RESULT_DEPTH),
      .CUT_DEPTH   (CUT_DEPTH),
      .RULE_ROWS   (RULE_ROWS)
  ) dut (
      .clk                         (clk),
      .rst_ni                      (rst_n),
      .req_valid_i                 (req_valid),
      .req_ready_o                 (req_ready),
      .req_i                       (req),
      .rsp_valid_o                 (rsp_valid),
      .rsp_o                       (rsp),
      .upd_alloc_dfl_valid_i       (upd_dfl_valid),
      .alloc_upd_dfl_ready_o       (upd_dfl_ready),
      .upd_alloc_dfl_i             (upd_dfl),
      .alloc_upd_dfl_space_o       (upd_dfl_space),
      .commit_alloc_dfl_valid_i    (commit_dfl_valid),
      .alloc_commit_dfl_ready_o    (commit_dfl_ready),
      .commit_alloc_dfl_i          (commit_dfl),
      .alloc_commit_dfl_rsp_valid_o(commit_dfl_rsp_valid),
      .alloc_commit_dfl_rsp_o      (commit_dfl_rsp),
      .upd_alloc_rebuild_i         (upd_rebuild),
      .alloc_upd_rebuild_busy_o    (rebuild_busy),
      .alloc_upd_route_idle_o      (route_idle),
      .commit_alloc_epoch_i        (epoch),
      .key_alloc_older_inflight_i  (older_inflight),
      .alloc_regs_free_words_o     (free_words),
      .alloc_init_done_o           (init_done),
      .alloc_busy_o                (busy),
      .alloc_regs_ecc_o            (ecc)
  );

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  int unsigned      errors = 0;
  int unsigned      test_errors = 0;  // errors of the running test
  int unsigned      tests_passed = 0;
  int unsigned      tests_failed = 0;
  alloc_pool_model  model          [NUM_POOLS];
  bit               pending        [NUM_POOLS][int unsigned];  // base -> in a deferred list
  ilx_dfl_entry_t   lpm_fifo       [$];
  ilx_dfl_entry_t   acl_fifo       [$];
  int unsigned      outstanding = 0;  // requests in flight from the drivers
  bit               abort_traffic = 1'b0;  // reset under traffic: drivers give up
  bit               acl_refree = 1'b0;  // random traffic repeats ACL frees of queued blocks
  int unsigned      lpm_wait = 0;
  int unsigned      acl_wait = 0;
  int unsigned      releases = 0;
  bit               allow_ecc      [NUM_POOLS];
  int unsigned      ecc_seen       [NUM_POOLS];
  bit               uncorr_seen    [NUM_POOLS];
  int unsigned      uncorr_events  [NUM_POOLS];
  ilx_ecc_evt_t     last_ecc       [NUM_POOLS];
  semaphore         upd_port = new(1);
  semaphore         commit_port = new(1);

  // Node bank k holds BANK_QUARTERS[k] quarters of NODE_DEPTH (interface
  // specification, SRAM macros).
  localparam int unsigned BANK_QUARTERS[LEVELS] = '{4, 3, 3, 8, 6, 4, 3, 6, 2, 2, 2};

  function automatic int unsigned pool_depth(int unsigned pool);
    if (pool < POOL_RESULT) return NODE_DEPTH / 4 * BANK_QUARTERS[pool];
    if (pool == POOL_RESULT) return RESULT_DEPTH;
    if (pool < POOL_RULE) return CUT_DEPTH;
    return RULE_ROWS;
  endfunction

  function automatic void error(string msg);
    errors++;
    test_errors++;
    if (test_errors <= 10) $display("%t ERROR: %s", $time, msg);
  endfunction

  // One pool back to its state after init: empty map, scratch reserved, no repair.
  function automatic void model_pool_reset(int unsigned p);
    model[p].reset();
    if (p < POOL_RESULT) model[p].reserve(pool_depth(p) - 64, NODE_SCRATCH_ORDER);
    if (p == POOL_RESULT) model[p].reserve(RESULT_DEPTH - 32, RESULT_SCRATCH_ORDER);
  endfunction

  function automatic void model_reset();
    for (int p = 0; p < NUM_POOLS; p++) begin
      model_pool_reset(p);
      pending[p].delete();
      allow_ecc[p] = 1'b0;
      ecc_seen[p] = 0;
      uncorr_seen[p] = 1'b0;
      uncorr_events[p] = 0;
    end
    lpm_fifo.delete();
    acl_fifo.delete();
  endfunction

  // ---------------------------------------------------------------------------
  // Key side: keys carry the epoch they entered with; the epoch advances only
  // when no key older than it is in flight (V2).
  // ---------------------------------------------------------------------------
  int unsigned keys_inflight[int unsigned];  // epoch -> keys in flight
  bit          key_churn = 1'b0;
  bit          hold_keys = 1'b0;  // keep older keys in flight (directed tests)
  int unsigned epoch_now = 0;

  function automatic bit older_than(int unsigned e);
    foreach (keys_inflight[k]) if (k < e && keys_inflight[k] != 0) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void key_step();
    if (key_churn) begin
      if ($urandom_range(3) == 0) keys_inflight[epoch_now]++;
      foreach (keys_inflight[k]) begin
        if (keys_inflight[k] != 0 && (!hold_keys || k == epoch_now) && $urandom_range(5) == 0)
          keys_inflight[k]--;
      end
      if (!older_than(epoch_now) && $urandom_range(40) == 0) epoch_now++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Monitor: deferred pushes, releases (rule and order), progress bound, ECC
  // events. Runs before the key model steps, on the values of the cycle ending.
  // ---------------------------------------------------------------------------
  function automatic void release_entry(ref ilx_dfl_entry_t fifo[$], input ilx_dfl_entry_t entry,
                                        input string list);
    ilx_dfl_entry_t expect_entry;
    if (fifo.size() == 0) begin
      error($sformatf("%s list released %p while the model list is empty", list, entry));
      return;
    end
    expect_entry = fifo.pop_front();
    if (entry != expect_entry) error($sformatf("%s list released %p, expected %p", list, entry,
                                               expect_entry));
    if (older_than(entry.epoch))
      error($sformatf("%s list released %p while a key older than epoch %0d is in flight", list,
                      entry, entry.epoch));
    if (!pending[entry.pool].exists(entry.base))
      error($sformatf("%s list released pool %0d %0d/%0d, a block not queued", list, entry.pool,
                      entry.base, entry.order));
    // a release into a superblock out of use is dropped: the block stays
    if (model[entry.pool].dead_sb[entry.base/64]) begin
    end else if (model[entry.pool].is_block(entry.base, entry.order)) begin
      model[entry.pool].release_block(entry.base, entry.order);
    end else begin
      error($sformatf("%s list released %p, not an allocated block", list, entry));
    end
    pending[entry.pool].delete(entry.base);
    releases++;
  endfunction

  function automatic bit head_releasable(ref ilx_dfl_entry_t fifo[$]);
    return fifo.size() != 0 && (epoch != fifo[0].epoch || !older_inflight);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      lpm_wait <= 0;
      acl_wait <= 0;
    end else begin
      if (upd_dfl_space != 6'(LPM_DFL_DEPTH - lpm_fifo.size()))
        error($sformatf("dfl space %0d, model list holds %0d", upd_dfl_space, lpm_fifo.size()));
      if (upd_dfl_ready != (lpm_fifo.size() < LPM_DFL_DEPTH))
        error($sformatf("dfl ready %0d with %0d queued", upd_dfl_ready, lpm_fifo.size()));
      // progress: a releasable head leaves within the bound
      if (head_releasable(lpm_fifo) && !(dut.lpm_pop_valid && dut.lpm_pop_ready)) lpm_wait <= lpm_wait + 1;
      else lpm_wait <= 0;
      if (head_releasable(acl_fifo) && !(dut.acl_pop_valid && dut.acl_pop_ready)) acl_wait <= acl_wait + 1;
      else acl_wait <= 0;
      if (lpm_wait > RELEASE_BOUND) error($sformatf("LPM head releasable for %0d cycles", lpm_wait));
      if (acl_wait > RELEASE_BOUND) error($sformatf("ACL head releasable for %0d cycles", acl_wait));
      if (commit_dfl_rsp_valid && commit_dfl_rsp == ALLOC_OK) acl_fifo.push_back(dut.chk_entry_q);
      if (dut.lpm_pop_valid && dut.lpm_pop_ready) release_entry(lpm_fifo, dut.lpm_head, "LPM");
      if (dut.acl_pop_valid && dut.acl_pop_ready) release_entry(acl_fifo, dut.acl_head, "ACL");
      if (upd_dfl_valid && upd_dfl_ready) lpm_fifo.push_back(upd_dfl);
      for (int p = 0; p < NUM_POOLS; p++) begin
        if (ecc[p].valid) begin
          ecc_seen[p]++;
          last_ecc[p] = ecc[p];
          if (ecc[p].uncorr) begin
            uncorr_seen[p] = 1'b1;
            uncorr_events[p]++;
            model[p].dead_sb[ecc[p].addr] = 1'b1;
            model[p].rb_sb[ecc[p].addr] = 1'b0;  // left out of an ACL repair
          end
          if (!allow_ecc[p]) error($sformatf("pool %0d: unexpected ECC event %p", p, ecc[p]));
          if (ecc[p].ram_id != 6'(RAM_ID_MAP0 + p))
            error($sformatf("pool %0d: ECC event ram_id %0d", p, ecc[p].ram_id));
        end
      end
      key_step();
    end
    epoch <= epoch_now;
    older_inflight <= older_than(epoch_now);
  end

  // ---------------------------------------------------------------------------
  // Drivers: inputs change at the falling edge, outputs are sampled at the
  // rising edge.
  // ---------------------------------------------------------------------------
  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // One request on a pool port; checks the answer against the model.
  task automatic pool_op(input int unsigned p, input ilx_alloc_op_e op,
                         input int unsigned order, input int unsigned base,
                         output ilx_alloc_status_e status, output int unsigned rsp_base);
    int unsigned cycles;
    bit          uncorr_before;
    int unsigned events_before;
    string       found[$];
    outstanding++;
    @(negedge clk);
    req[p] = '{op: op, order: ORDER_W'(order), base: BLOCK_PTR_W'(base)};
    req_valid[p] = 1'b1;
    cycles = 0;
    do begin
      @(posedge clk);
      cycles++;
    end while (!req_ready[p] && cycles < TIMEOUT && !abort_traffic);
    @(negedge clk);
    req_valid[p] = 1'b0;
    uncorr_before = uncorr_seen[p];
    events_before = uncorr_events[p];
    cycles = 0;
    while (!abort_traffic) begin
      @(posedge clk);
      cycles++;
      if (rsp_valid[p] || cycles >= TIMEOUT) break;
    end
    outstanding--;
    if (abort_traffic) begin
      status = ALLOC_OOM;
      rsp_base = 0;
      return;
    end
    if (cycles >= TIMEOUT) begin
      error($sformatf("pool %0d: no response to %s order %0d base %0d", p, op.name(), order, base));
      status = ALLOC_OOM;
      rsp_base = 0;
      return;
    end
    status = rsp[p].status;
    rsp_base = rsp[p].base;
    rsp_check::check_rsp(model[p], pending[p].size(), pending[p].exists(base), allow_ecc[p], p,
                         op, order, base, status, rsp_base, uncorr_events[p] != events_before,
                         found);
    foreach (found[i]) error(found[i]);
  endtask

  // Response checks against a pool's model, in a class so that Verilator keeps them out of
  // line: inlined into each of the pool_op calls, they were a large part of the C++.
  class rsp_check;
    // Expected answer of a free or claim from the model: ALLOC_ECC when the
    // block's superblock is out of use (also when this operation found it so).
    static function ilx_alloc_status_e expect_status(alloc_pool_model pool_model, bit queued,
                                                        int unsigned p, ilx_alloc_op_e op,
                                                        int unsigned order, int unsigned base);
      if (!pool_model.valid_block(base, order)) return ALLOC_BAD_BLOCK;
      // ACL pools claim only under an open repair, into a superblock under rebuild;
      // one out of use and left out of the repair answers ALLOC_ECC
      if (op == ALLOC_OP_CLAIM && p >= NUM_LPM_POOLS) begin
        if (!pool_model.rb_open) return ALLOC_BAD_BLOCK;
        if (pool_model.dead_sb[base/64] && !pool_model.rb_sb[base/64]) return ALLOC_ECC;
        if (!pool_model.rb_sb[base/64]) return ALLOC_BAD_BLOCK;
        return pool_model.block_free(base, order) ? ALLOC_OK : ALLOC_BAD_BLOCK;
      end
      if (pool_model.dead_sb[base/64]) return ALLOC_ECC;
      if (op == ALLOC_OP_CLAIM)
        return pool_model.block_free(base, order) ? ALLOC_OK : ALLOC_BAD_BLOCK;
      return (pool_model.is_block(base, order) && !queued) ? ALLOC_OK : ALLOC_BAD_BLOCK;
    endfunction

    // One response against the pool's model, which it updates; the failures come back in found.
    static function void check_rsp(alloc_pool_model pool_model, int unsigned queued_count,
                                      bit base_queued, bit ecc_allowed, int unsigned p,
                                      ilx_alloc_op_e op, int unsigned order, int unsigned base,
                                      ilx_alloc_status_e status, int unsigned rsp_base,
                                      bit uncorr_now, output string found[$]);
      string msg;
      ilx_alloc_status_e expect_st;
      if (op == ALLOC_OP_ALLOC) begin
        if (status == ALLOC_OK) begin
          msg = pool_model.take(rsp_base, order);
          if (msg != "") found.push_back($sformatf("pool %0d alloc order %0d: %s", p, order, msg));
        end else if (status == ALLOC_OOM) begin
          // an unreadable map word makes the alloc pick again, so no exemption
          if (pool_model.has_fit(order))
            found.push_back($sformatf("pool %0d alloc order %0d: OOM with a free block", p, order));
          if (queued_count != 0 && order <= 6)
            found.push_back($sformatf(
                "pool %0d alloc order %0d: OOM with %0d deferred blocks queued", p, order,
                queued_count));
        end else begin
          found.push_back($sformatf("pool %0d alloc: status %s", p, status.name()));
        end
      end else if (op == ALLOC_OP_RB_OPEN || op == ALLOC_OP_RB_END) begin
        if (p < NUM_LPM_POOLS || pool_model.rb_open != (op == ALLOC_OP_RB_END)) begin
          if (status != ALLOC_BAD_BLOCK)
            found.push_back($sformatf("pool %0d %s: %s, expected ALLOC_BAD_BLOCK", p, op.name(),
                                      status.name()));
        end else if (status != ALLOC_OK) begin
          found.push_back($sformatf("pool %0d %s: %s", p, op.name(), status.name()));
        end else if (op == ALLOC_OP_RB_OPEN) begin
          if (queued_count != 0)
            found.push_back($sformatf("pool %0d repair opened with %0d deferred frees queued", p,
                                      queued_count));
          expect_st = ALLOC_OK;
          if (rsp_base != pool_model.repair_open())
            found.push_back($sformatf("pool %0d repair open: %0d superblocks taken", p, rsp_base));
        end else begin
          if (rsp_base != pool_model.repair_end())
            found.push_back($sformatf("pool %0d repair end: %0d free words returned", p, rsp_base));
        end
      end else if (op == ALLOC_OP_CLAIM && p >= NUM_LPM_POOLS && uncorr_now) begin
        // the claim read its rebuilt map word back unreadable: left out
        if (status != ALLOC_ECC || pool_model.rb_sb[base/64])
          found.push_back($sformatf("pool %0d claim %0d/%0d reading an unreadable word: %s", p,
                                    base, order, status.name()));
      end else begin
        expect_st = expect_status(pool_model, base_queued, p, op, order, base);
        if (status != expect_st) begin
          found.push_back($sformatf("pool %0d %s %0d/%0d: %s, expected %s", p, op.name(), base,
                                    order, status.name(), expect_st.name()));
        end else if (status == ALLOC_OK && op == ALLOC_OP_CLAIM) begin
          msg = (p >= NUM_LPM_POOLS) ? pool_model.claim(base, order) : pool_model.take(base, order);
          if (msg != "")
            found.push_back($sformatf("pool %0d claim %0d/%0d: %s", p, base, order, msg));
        end else if (status == ALLOC_OK) begin
          pool_model.release_block(base, order);
        end
      end
      if (uncorr_now && !ecc_allowed)
        found.push_back($sformatf("pool %0d: unexpected uncorrectable read", p));
    endfunction
  endclass

  task automatic lpm_defer(input int unsigned p, input int unsigned base, input int unsigned order);
    int unsigned cycles;
    upd_port.get();
    pending[p][base] = 1'b1;
    @(negedge clk);
    upd_dfl = '{pool: POOL_W'(p), base: BLOCK_PTR_W'(base), order: ORDER_W'(order),
                epoch: epoch_now};
    upd_dfl_valid = 1'b1;
    cycles = 0;
    do begin
      @(posedge clk);
      cycles++;
    end while (!upd_dfl_ready && cycles < TIMEOUT && !abort_traffic);
    if (cycles >= TIMEOUT) error("LPM deferred push never accepted");
    @(negedge clk);
    upd_dfl_valid = 1'b0;
    upd_port.put();
  endtask

  // ACL deferred free: checked now, OK means queued.
  task automatic acl_defer(input int unsigned p, input int unsigned base, input int unsigned order,
                           output ilx_alloc_status_e status);
    int unsigned cycles;
    bit expect_ok;
    ilx_alloc_status_e expect_st;
    commit_port.get();
    outstanding++;
    @(negedge clk);
    commit_dfl = '{pool: POOL_W'(p), base: BLOCK_PTR_W'(base), order: ORDER_W'(order),
                   epoch: epoch_now};
    commit_dfl_valid = 1'b1;
    cycles = 0;
    do begin
      @(posedge clk);
      cycles++;
    end while (!commit_dfl_ready && cycles < TIMEOUT && !abort_traffic);
    @(negedge clk);
    commit_dfl_valid = 1'b0;
    expect_ok = p >= POOL_CUT0 && p <= POOL_RULE && model[p].is_block(base, order) &&
        !pending[p].exists(base) && !model[p].dead_sb[base/64];
    expect_st = !(p >= POOL_CUT0 && p <= POOL_RULE) ? ALLOC_BAD_BLOCK :
        rsp_check::expect_status(model[p], pending[p].exists(base), p, ALLOC_OP_FREE, order, base);
    if (expect_ok) pending[p][base] = 1'b1;
    cycles = 0;
    while (!abort_traffic) begin
      @(posedge clk);
      cycles++;
      if (commit_dfl_rsp_valid || cycles >= TIMEOUT) break;
    end
    outstanding--;
    status = commit_dfl_rsp;
    if (abort_traffic) begin
      commit_port.put();
      return;
    end
    // the check may itself find the map word unreadable (model updated by now)
    if (p >= POOL_CUT0 && p <= POOL_RULE && model[p].valid_block(base, order) &&
        model[p].dead_sb[base/64])
      expect_st = ALLOC_ECC;
    if (cycles >= TIMEOUT) error("ACL deferred free: no response");
    else if (status != expect_st)
      error($sformatf("ACL deferred free pool %0d %0d/%0d: %s, expected %s", p, base, order,
                      status.name(), expect_st.name()));
    if (expect_ok && status != ALLOC_OK) pending[p].delete(base);
    commit_port.put();
  endtask

  // ---------------------------------------------------------------------------
  // Checks and helpers
  // ---------------------------------------------------------------------------
  task automatic quiesce();
    int unsigned cycles = 0;
    while ((busy || outstanding != 0 || lpm_fifo.size() != 0 || acl_fifo.size() != 0) &&
           cycles < TIMEOUT) begin
      @(posedge clk);
      cycles++;
    end
    @(posedge clk);
    if (cycles >= TIMEOUT) error("allocator never went idle");
    for (int p = 0; p < NUM_POOLS; p++) begin
      if (32'(free_words[p]) != model[p].free_words())
        error($sformatf("pool %0d: free words %0d, model %0d", p, free_words[p],
                        model[p].free_words()));
    end
  endtask

  function automatic int unsigned rand_order();
    int unsigned r = $urandom_range(99);
    if (r < 35) return 0;
    if (r < 55) return 1;
    if (r < 70) return 2;
    if (r < 80) return 3;
    if (r < 88) return 4;
    if (r < 95) return 5;
    return 6;
  endfunction

  // A random allocated block that the test owns (not reserved, not queued).
  function automatic bit pick_block(int unsigned p, output int unsigned base,
                                    output int unsigned order);
    int unsigned bases[$];
    int unsigned orders[$];
    int unsigned reserved_base;
    int unsigned idx;
    reserved_base = (p < POOL_RESULT) ? pool_depth(p) - 64 : (p == POOL_RESULT) ? RESULT_DEPTH - 32 :
        32'hFFFF_FFFF;
    model[p].blocks(bases, orders, int'(reserved_base));
    for (int i = bases.size() - 1; i >= 0; i--) begin
      if (pending[p].exists(bases[i]) || model[p].dead_sb[bases[i]/64]) begin
        bases.delete(i);
        orders.delete(i);
      end
    end
    if (bases.size() == 0) return 1'b0;
    idx = $urandom_range(bases.size() - 1);
    base = bases[idx];
    order = orders[idx];
    return 1'b1;
  endfunction

  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    for (int p = 0; p < NUM_POOLS; p++) req_valid[p] = 1'b0;
    upd_rebuild = 1'b0;
    upd_dfl_valid = 1'b0;
    commit_dfl_valid = 1'b0;
    wait_cycles(3);
    model_reset();
    outstanding = 0;
    keys_inflight.delete();
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic wait_init();
    int unsigned cycles = 0;
    while (!init_done && cycles < TIMEOUT) begin
      @(posedge clk);
      cycles++;
    end
    // the sweep writes one map word per cycle: the result pool is the longest
    if (cycles > RESULT_DEPTH / 64 + 4) error($sformatf("init took %0d cycles", cycles));
  endtask

  task automatic start_test(string name);
    test_errors = 0;
    $display("%t --- %s", $time, name);
  endtask

  task automatic end_test(string name, int unsigned errors_before);
    if (errors == errors_before) begin
      tests_passed++;
      $display("%t PASS %s", $time, name);
    end else begin
      tests_failed++;
      $display("%t FAIL %s (%0d errors)", $time, name, errors - errors_before);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  `include "alloc_tests.svh"

  initial begin
    for (int p = 0; p < NUM_POOLS; p++) begin
      model[p] = new(pool_depth(p));
      req_valid[p] = 1'b0;
      req[p] = '0;
    end
    upd_dfl_valid = 1'b0;
    upd_dfl = '0;
    upd_rebuild = 1'b0;
    commit_dfl_valid = 1'b0;
    commit_dfl = '0;
    epoch = '0;
    older_inflight = 1'b0;
    rst_n = 1'b0;
    model_reset();
    run_tests();
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) $fatal(1, "ilx_alloc unit test failed");
    $finish;
  end

  initial begin
    #(5_000_000);
    $display("watchdog: simulation too long");
    $display("%0d passed, %0d failed", tests_passed, tests_failed + 1);
    $fatal(1, "ilx_alloc unit test timed out");
  end

endmodule
