// Directed and random tests of tb_alloc (included in the module).

task automatic test_sweep();
  int unsigned e = errors;
  start_test("sweep");
  reset_dut();
  wait_init();
  quiesce();
  if (busy) error("busy after init");
  end_test("sweep", e);
endtask

// Fill with order-6 blocks, then order 0, free everything, fill again: the
// scratch block is never handed out and buddies merge back.
task automatic fill_and_drain(int unsigned p);
  ilx_alloc_status_e status;
  int unsigned base;
  int unsigned order;
  int unsigned count = 0;
  int unsigned expect_count;
  expect_count = pool_depth(p) / 64 - (p <= POOL_RESULT);
  do begin
    pool_op(p, ALLOC_OP_ALLOC, 6, 0, status, base);
    if (status == ALLOC_OK) count++;
  end while (status == ALLOC_OK && count <= expect_count);
  if (count != expect_count) error($sformatf("pool %0d: %0d order-6 blocks, expected %0d", p, count,
                                             expect_count));
  do pool_op(p, ALLOC_OP_ALLOC, 0, 0, status, base); while (status == ALLOC_OK);
  quiesce();
  if (free_words[p] != 0) error($sformatf("pool %0d: %0d free words after filling", p,
                                          free_words[p]));
  while (pick_block(p, base, order)) pool_op(p, ALLOC_OP_FREE, order, base, status, base);
  quiesce();
  count = 0;
  do begin
    pool_op(p, ALLOC_OP_ALLOC, 6, 0, status, base);
    if (status == ALLOC_OK) count++;
  end while (status == ALLOC_OK && count <= expect_count);
  if (count != expect_count) error($sformatf("pool %0d: %0d order-6 blocks after drain", p, count));
  while (pick_block(p, base, order)) pool_op(p, ALLOC_OP_FREE, order, base, status, base);
endtask

task automatic test_exhaust();
  int unsigned e = errors;
  start_test("exhaust and scratch");
  fork
    fill_and_drain(0);
    fill_and_drain(10);
    fill_and_drain(POOL_RESULT);
    fill_and_drain(POOL_CUT0 + 2);
    fill_and_drain(POOL_RULE);
  join
  quiesce();
  end_test("exhaust and scratch", e);
endtask

// Bad frees change nothing (R7: order 1 at 10 inside an order-2 block at 8).
task automatic test_bad_free();
  int unsigned e = errors;
  int unsigned p = POOL_CUT0 + 1;
  int unsigned base;
  int unsigned words_before;
  ilx_alloc_status_e status;
  start_test("bad frees");
  for (int i = 0; i < 16; i++) begin
    pool_op(p, ALLOC_OP_ALLOC, 2, 0, status, base);
    if (base == 8) break;
  end
  if (!model[p].is_block(8, 2)) error("no order-2 block at 8");
  quiesce();
  words_before = free_words[p];
  pool_op(p, ALLOC_OP_FREE, 1, 10, status, base);
  if (status != ALLOC_BAD_BLOCK) error("free 10/1 inside 8/2 accepted");
  acl_defer(p, 10, 1, status);
  if (status != ALLOC_BAD_BLOCK) error("deferred free 10/1 inside 8/2 accepted");
  pool_op(p, ALLOC_OP_FREE, 1, 8, status, base);  // block shorter than the allocation
  if (status != ALLOC_BAD_BLOCK) error("free 8/1 of 8/2 accepted");
  pool_op(p, ALLOC_OP_FREE, 3, 8, status, base);  // misaligned and longer
  if (status != ALLOC_BAD_BLOCK) error("free 8/3 accepted");
  pool_op(p, ALLOC_OP_FREE, 0, 9, status, base);
  if (status != ALLOC_BAD_BLOCK) error("free 9/0 accepted");
  pool_op(p, ALLOC_OP_FREE, 7, 0, status, base);
  if (status != ALLOC_BAD_BLOCK) error("free of order 7 accepted");
  pool_op(p, ALLOC_OP_FREE, 0, CUT_DEPTH, status, base);
  if (status != ALLOC_BAD_BLOCK) error("free past the pool accepted");
  pool_op(p, ALLOC_OP_FREE, 2, 64, status, base);  // free words
  if (status != ALLOC_BAD_BLOCK) error("free of a free block accepted");
  pool_op(p, ALLOC_OP_ALLOC, 7, 0, status, base);
  if (status != ALLOC_OOM) error("alloc of order 7 not OOM");
  acl_defer(3, 0, 0, status);  // ACL list takes ACL pools only
  if (status != ALLOC_BAD_BLOCK) error("deferred free in a route pool accepted");
  quiesce();
  if (free_words[p] != words_before) error("a bad free changed the free-word count");
  pool_op(p, ALLOC_OP_FREE, 2, 8, status, base);
  if (status != ALLOC_OK) error("free 8/2 refused");
  pool_op(p, ALLOC_OP_FREE, 2, 8, status, base);
  if (status != ALLOC_BAD_BLOCK) error("second free of 8/2 accepted");
  while (pick_block(p, base, words_before)) pool_op(p, ALLOC_OP_FREE, words_before, base, status,
                                                    base);
  quiesce();
  end_test("bad frees", e);
endtask

// A random block of the pool still queued on a deferred list.
function automatic int unsigned pending_base(int unsigned p);
  int unsigned bases[$];
  foreach (pending[p][b]) bases.push_back(b);
  return bases[$urandom_range(bases.size() - 1)];
endfunction

// Random traffic on one pool: allocs, frees, deferred frees, claims, bad frees.
task automatic random_pool(int unsigned p, int unsigned n_ops);
  ilx_alloc_status_e status;
  int unsigned base;
  int unsigned order;
  int unsigned r;
  int unsigned fill;
  for (int unsigned i = 0; i < n_ops && !abort_traffic; i++) begin
    r = $urandom_range(99);
    fill = 100 * (model[p].depth - model[p].free_words()) / model[p].depth;
    if (r < 60 - fill / 3) begin
      pool_op(p, ALLOC_OP_ALLOC, rand_order(), 0, status, base);
    end else if (r < 95 && pick_block(p, base, order)) begin
      if ($urandom_range(2) == 0) begin
        if (p < NUM_LPM_POOLS) lpm_defer(p, base, order);
        else acl_defer(p, base, order, status);
      end else begin
        pool_op(p, ALLOC_OP_FREE, order, base, status, base);
      end
    end else begin
      base = $urandom_range(model[p].depth - 1);
      order = $urandom_range(7);
      base = base & ~((1 << (order % 7)) - 1);
      if ($urandom_range(3) == 0) base = base + 1;
      if ($urandom_range(1) == 0) pool_op(p, ALLOC_OP_CLAIM, order, base, status, base);
      else if (!pending[p].exists(base)) pool_op(p, ALLOC_OP_FREE, order, base, status, base);
    end
    // ACL_FREE again of a block still queued (its release may start meanwhile)
    if (acl_refree && p >= NUM_LPM_POOLS && pending[p].size() != 0 && $urandom_range(3) == 0) begin
      base = pending_base(p);
      acl_defer(p, base, model[p].order_of[base], status);
    end
    wait_cycles($urandom_range(3));
  end
endtask

task automatic test_random(int unsigned n_ops);
  int unsigned e = errors;
  start_test("random traffic");
  key_churn = 1'b1;
  for (int p = 0; p < NUM_POOLS; p++) begin
    fork
      automatic int unsigned pool = p;
      random_pool(pool, n_ops);
    join_none
  end
  wait fork;
  quiesce();
  key_churn = 1'b0;
  $display("%t releases so far: %0d", $time, releases);
  end_test("random traffic", e);
endtask

// An alloc that fails while the deferred list holds blocks of its pool waits
// for their release, then retries; only then OOM.
task automatic test_retry();
  int unsigned e = errors;
  int unsigned p = 1;
  int unsigned base;
  int unsigned order;
  int unsigned victim;
  ilx_alloc_status_e status;
  bit answered;
  start_test("retry on deferred free");
  quiesce();
  // an older key in flight: entries queued now are not releasable
  keys_inflight[epoch_now]++;
  wait_cycles(2);
  epoch_now++;
  hold_keys = 1'b1;
  wait_cycles(2);
  do pool_op(p, ALLOC_OP_ALLOC, 1, 0, status, base); while (status == ALLOC_OK);
  do pool_op(p, ALLOC_OP_ALLOC, 0, 0, status, base); while (status == ALLOC_OK);
  for (int tries = 0; tries < 1000; tries++) begin
    if (pick_block(p, victim, order) && order == 1) break;
  end
  if (order != 1) error("retry: no order-1 block to defer");
  lpm_defer(p, victim, 1);
  answered = 1'b0;
  fork
    begin
      pool_op(p, ALLOC_OP_ALLOC, 1, 0, status, base);
      answered = 1'b1;
      if (status != ALLOC_OK || base != victim)
        error($sformatf("retry: %s at %0d, expected OK at %0d", status.name(), base, victim));
    end
    begin
      wait_cycles(200);
      if (answered) error("alloc answered while its deferred block was held");
      keys_inflight.delete();
      hold_keys = 1'b0;
    end
  join
  // nothing queued: an alloc fails at once
  pool_op(p, ALLOC_OP_ALLOC, 0, 0, status, base);
  if (status != ALLOC_OOM) error("alloc on a full pool did not fail");
  // a released block too small for the request: retry, then OOM
  pool_op(p, ALLOC_OP_FREE, 1, victim, status, base);
  pool_op(p, ALLOC_OP_ALLOC, 0, 0, status, victim);
  pool_op(p, ALLOC_OP_ALLOC, 0, 0, status, base);
  if (status != ALLOC_OK) error("order-0 allocs after a free failed");
  keys_inflight[epoch_now]++;
  wait_cycles(2);
  epoch_now++;
  hold_keys = 1'b1;
  lpm_defer(p, victim, 0);
  fork
    pool_op(p, ALLOC_OP_ALLOC, 1, 0, status, base);
    begin
      wait_cycles(100);
      keys_inflight.delete();
      hold_keys = 1'b0;
    end
  join
  if (status != ALLOC_OOM) error("retry with a too small block did not fail");
  while (pick_block(p, base, order)) pool_op(p, ALLOC_OP_FREE, order, base, status, base);
  quiesce();
  end_test("retry on deferred free", e);
endtask

// Deferred lists fill while an older key is in flight; ready and space follow.
task automatic test_lists_full();
  int unsigned e = errors;
  int unsigned base;
  ilx_alloc_status_e status;
  int unsigned blocks_lpm[$];
  int unsigned blocks_acl[$];
  start_test("deferred lists full");
  quiesce();
  for (int i = 0; i < LPM_DFL_DEPTH + 1; i++) begin
    pool_op(i % NUM_LPM_POOLS, ALLOC_OP_ALLOC, 0, 0, status, base);
    blocks_lpm.push_back(base);
  end
  for (int i = 0; i < ACL_DFL_DEPTH + 1; i++) begin
    pool_op(POOL_CUT0 + i % NUM_ACL_POOLS, ALLOC_OP_ALLOC, 0, 0, status, base);
    blocks_acl.push_back(base);
  end
  keys_inflight[epoch_now]++;
  wait_cycles(2);
  epoch_now++;
  hold_keys = 1'b1;
  wait_cycles(2);
  for (int i = 0; i < LPM_DFL_DEPTH; i++) lpm_defer(i % NUM_LPM_POOLS, blocks_lpm[i], 0);
  for (int i = 0; i < ACL_DFL_DEPTH; i++)
    acl_defer(POOL_CUT0 + i % NUM_ACL_POOLS, blocks_acl[i], 0, status);
  wait_cycles(20);
  if (upd_dfl_ready || upd_dfl_space != 0)
    error($sformatf("LPM list full but ready: space %0d, model %0d", upd_dfl_space,
                    lpm_fifo.size()));
  if (commit_dfl_ready) error("ACL list full but ready");
  if (!busy) error("not busy with entries queued");
  fork
    lpm_defer(LPM_DFL_DEPTH % NUM_LPM_POOLS, blocks_lpm[LPM_DFL_DEPTH], 0);
    acl_defer(POOL_CUT0 + ACL_DFL_DEPTH % NUM_ACL_POOLS, blocks_acl[ACL_DFL_DEPTH], 0, status);
    begin
      wait_cycles(50);
      keys_inflight.delete();
      hold_keys = 1'b0;
    end
  join
  quiesce();
  end_test("deferred lists full", e);
endtask

// Reset in the middle of traffic: everything is free again after the sweep.
task automatic test_reset_traffic();
  int unsigned e = errors;
  start_test("reset under traffic");
  key_churn = 1'b1;
  fork
    begin
      for (int p = 0; p < NUM_POOLS; p++) begin
        fork
          automatic int unsigned pool = p;
          random_pool(pool, 1000);
        join_none
      end
      wait fork;
    end
    begin
      wait_cycles(300 + $urandom_range(200));
      @(negedge clk);
      rst_n = 1'b0;
      abort_traffic = 1'b1;
    end
  join
  key_churn = 1'b0;
  reset_dut();
  abort_traffic = 1'b0;
  wait_init();
  quiesce();
  test_random(50);
  end_test("reset under traffic", e);
endtask

// Map ECC: a single-bit error is corrected, logged and scrubbed; a double-bit
// error takes the superblock out of use (ALLOC_ECC for frees, checks, claims).
task automatic expect_ecc(int unsigned p, int unsigned count_before, int unsigned sb, bit uncorr);
  if (ecc_seen[p] != count_before + 1)
    error($sformatf("pool %0d: %0d ECC events, expected 1", p, ecc_seen[p] - count_before));
  else if (last_ecc[p].addr != ECC_ADDR_W'(sb) || last_ecc[p].uncorr != uncorr)
    error($sformatf("pool %0d: ECC event %p, expected superblock %0d uncorr %0d", p, last_ecc[p],
                    sb, uncorr));
endtask

task automatic test_map_ecc();
  int unsigned e = errors;
  int unsigned p = POOL_CUT0;
  int unsigned base;
  int unsigned seen;
  int unsigned count;
  string path[$];
  ilx_alloc_status_e status;
  start_test("map ECC");
  reset_dut();
  wait_init();
  path = ilx_sram_fault_pkg::find_ram("dut.g_pool[12].u_map");
  if (path.size() != 1) begin
    error($sformatf("map RAM of pool %0d not found among the macro models", p));
    end_test("map ECC", e);
    return;
  end
  allow_ecc[p] = 1'b1;
  // superblock 0: 0/5, 32/5; superblock 1: 64/5, 96/4 (best fit keeps order)
  pool_op(p, ALLOC_OP_ALLOC, 5, 0, status, base);
  pool_op(p, ALLOC_OP_ALLOC, 5, 0, status, base);
  pool_op(p, ALLOC_OP_ALLOC, 5, 0, status, base);
  pool_op(p, ALLOC_OP_ALLOC, 4, 0, status, base);
  if (!model[p].is_block(0, 5) || !model[p].is_block(32, 5) || !model[p].is_block(64, 5) ||
      !model[p].is_block(96, 4))
    error("best-fit placement: blocks not at 0, 32, 64, 96");
  // single-bit error in a start bit of superblock 1, then one in a check bit
  seen = ecc_seen[p];
  @(negedge clk);
  ilx_sram_fault_pkg::flip(path[0], 1, 64);
  wait_cycles(2);
  pool_op(p, ALLOC_OP_FREE, 4, 96, status, base);
  if (status != ALLOC_OK) error("free with a corrected map word refused");
  wait_cycles(2);
  expect_ecc(p, seen, 1, 1'b0);
  seen = ecc_seen[p];
  pool_op(p, ALLOC_OP_ALLOC, 4, 0, status, base);  // scrubbed: no event
  if (ecc_seen[p] != seen) error("corrected map word not written back clean");
  @(negedge clk);
  ilx_sram_fault_pkg::flip(path[0], 1, 130);
  wait_cycles(2);
  acl_defer(p, 64, 5, status);
  wait_cycles(2);
  expect_ecc(p, seen, 1, 1'b0);
  keys_inflight.delete();
  quiesce();
  pool_op(p, ALLOC_OP_FREE, 5, 32, status, base);
  if (status != ALLOC_OK) error("free 32/5 refused");
  // double-bit error in superblock 0: the check that reads it answers
  // ALLOC_ECC and logs; the superblock is out of use, so later frees and
  // checks into it read nothing, log nothing and change nothing
  seen = ecc_seen[p];
  @(negedge clk);
  ilx_sram_fault_pkg::flip(path[0], 0, 3);
  ilx_sram_fault_pkg::flip(path[0], 0, 70);
  wait_cycles(2);
  acl_defer(p, 0, 5, status);
  if (status != ALLOC_ECC) error("deferred free in an unreadable map word not ALLOC_ECC");
  wait_cycles(2);
  expect_ecc(p, seen, 0, 1'b1);
  seen = ecc_seen[p];
  pool_op(p, ALLOC_OP_FREE, 5, 0, status, base);
  if (status != ALLOC_ECC) error("free into a superblock out of use not ALLOC_ECC");
  acl_defer(p, 0, 5, status);
  if (status != ALLOC_ECC) error("deferred free into a superblock out of use not ALLOC_ECC");
  pool_op(p, ALLOC_OP_CLAIM, 0, 16, status, base);
  if (status != ALLOC_BAD_BLOCK) error("ACL claim without a repair open not ALLOC_BAD_BLOCK");
  wait_cycles(2);
  if (ecc_seen[p] != seen) error("an operation read a superblock out of use");
  // fill the rest: none lands in superblock 0, every alloc answers
  count = 0;
  do begin
    pool_op(p, ALLOC_OP_ALLOC, 6, 0, status, base);
    if (status == ALLOC_OK) count++;
  end while (status == ALLOC_OK);
  if (count != CUT_DEPTH / 64 - 2)
    error($sformatf("%0d order-6 blocks with superblock 0 out of use", count));
  do pool_op(p, ALLOC_OP_ALLOC, 0, 0, status, base); while (status == ALLOC_OK);
  quiesce();
  // FREE_WORDS leaves out the 32 free words of superblock 0
  if (free_words[p] != 0) error($sformatf("free words %0d with superblock 0 out of use, expected 0",
                                          free_words[p]));
  // a rebuild pulse leaves ACL pools alone
  rebuild_pulse();
  quiesce();
  pool_op(p, ALLOC_OP_ALLOC, 0, 0, status, base);
  if (status != ALLOC_OOM) error("rebuild gave an ACL pool its superblock back");
  allow_ecc[p] = 1'b0;
  // reset sweeps the map clean
  reset_dut();
  wait_init();
  quiesce();
  fill_and_drain(p);
  quiesce();
  end_test("map ECC", e);
endtask

// Rebuild pulse: busy from the next cycle for one sweep of the largest route
// pool; init_done stays high; route pools start again from the reset map.
task automatic rebuild_pulse();
  int unsigned cycles = 0;
  if (lpm_fifo.size() != 0) error("rebuild with the LPM list not empty");
  @(negedge clk);
  upd_rebuild = 1'b1;
  @(posedge clk);
  for (int p = 0; p < NUM_LPM_POOLS; p++) begin
    model_pool_reset(p);
    pending[p].delete();
  end
  @(negedge clk);
  upd_rebuild = 1'b0;
  while (cycles < TIMEOUT) begin
    @(posedge clk);
    if (!init_done) error("init_done low during a rebuild");
    if (!rebuild_busy) break;
    cycles++;
  end
  if (cycles != RESULT_DEPTH / 64 + 1)
    error($sformatf("rebuild busy for %0d cycles, expected %0d", cycles, RESULT_DEPTH / 64 + 1));
endtask

// Claims: exactly the aligned block named, only when all its words are free.
task automatic test_claim();
  int unsigned e = errors;
  int unsigned p = 3;
  int unsigned base;
  int unsigned words;
  ilx_alloc_status_e status;
  start_test("claim");
  reset_dut();
  wait_init();
  quiesce();
  for (int unsigned order = 0; order <= 6; order++) begin
    int unsigned claim_base;
    claim_base = 128 * order;  // superblocks 0, 2, .. 12: all free
    quiesce();  // the counter follows the last response
    words = free_words[p];
    pool_op(p, ALLOC_OP_CLAIM, order, claim_base, status, base);
    if (status != ALLOC_OK) error($sformatf("claim %0d/%0d refused", claim_base, order));
    quiesce();
    if (free_words[p] != words - (1 << order)) error("claim did not take its words");
    pool_op(p, ALLOC_OP_CLAIM, order, claim_base, status, base);  // again: occupied
    if (status != ALLOC_BAD_BLOCK) error($sformatf("claim %0d/%0d twice", claim_base, order));
    if (order > 0) begin
      pool_op(p, ALLOC_OP_CLAIM, order - 1, claim_base + (1 << (order - 1)), status, base);
      if (status != ALLOC_BAD_BLOCK) error("claim of the upper half of a claimed block");
      pool_op(p, ALLOC_OP_CLAIM, order, claim_base + 1, status, base);  // misaligned
      if (status != ALLOC_BAD_BLOCK) error("misaligned claim accepted");
    end
    if (order < 6) begin
      pool_op(p, ALLOC_OP_CLAIM, order + 1, claim_base, status, base);  // covers it
      if (status != ALLOC_BAD_BLOCK) error("claim over a claimed block accepted");
      // its buddy is free: claim it, then free both exactly
      pool_op(p, ALLOC_OP_CLAIM, order, claim_base + (1 << order), status, base);
      if (status != ALLOC_OK) error("claim of the free buddy refused");
      pool_op(p, ALLOC_OP_FREE, order + 1, claim_base, status, base);
      if (status != ALLOC_BAD_BLOCK) error("free of two claimed buddies as one block");
      pool_op(p, ALLOC_OP_FREE, order, claim_base + (1 << order), status, base);
      if (status != ALLOC_OK) error("free of a claimed block refused");
    end
  end
  pool_op(p, ALLOC_OP_CLAIM, 7, 0, status, base);
  if (status != ALLOC_BAD_BLOCK) error("claim of order 7 accepted");
  pool_op(p, ALLOC_OP_CLAIM, 0, pool_depth(p), status, base);
  if (status != ALLOC_BAD_BLOCK) error("claim past the pool accepted");
  pool_op(p, ALLOC_OP_CLAIM, 6, pool_depth(p) - 64, status, base);  // the scratch block
  if (status != ALLOC_BAD_BLOCK) error("claim of the scratch block accepted");
  pool_op(p, ALLOC_OP_CLAIM, 5, pool_depth(p) - 32, status, base);
  if (status != ALLOC_BAD_BLOCK) error("claim inside the scratch block accepted");
  // allocs work around the claimed blocks (the model checks every answer)
  do pool_op(p, ALLOC_OP_ALLOC, 2, 0, status, base); while (status == ALLOC_OK);
  do pool_op(p, ALLOC_OP_ALLOC, 0, 0, status, base); while (status == ALLOC_OK);
  quiesce();
  if (free_words[p] != 0) error("free words left after filling around claims");
  for (int unsigned order = 0; order <= 6; order++) begin
    pool_op(p, ALLOC_OP_FREE, order, 128 * order, status, base);
    if (status != ALLOC_OK) error($sformatf("free of claimed %0d/%0d refused", 128 * order, order));
  end
  while (pick_block(p, base, words)) pool_op(p, ALLOC_OP_FREE, words, base, status, base);
  quiesce();
  end_test("claim", e);
endtask

// Rebuild while ACL pools run requests and deferred frees; a route request
// raised during the sweep waits for it.
task automatic test_rebuild();
  int unsigned e = errors;
  int unsigned base;
  int unsigned order;
  ilx_alloc_status_e status;
  start_test("rebuild");
  quiesce();
  for (int p = 0; p < NUM_LPM_POOLS; p++) begin
    for (int i = 0; i < 12; i++) pool_op(p, ALLOC_OP_ALLOC, rand_order(), 0, status, base);
  end
  key_churn = 1'b1;
  fork
    begin
      for (int p = NUM_LPM_POOLS; p < NUM_POOLS; p++) begin
        fork
          automatic int unsigned pool = p;
          random_pool(pool, 60);
        join_none
      end
      wait fork;
    end
    begin
      wait_cycles(150);
      rebuild_pulse();
    end
    begin
      // route alloc issued right after the pulse: held until the sweep ends
      wait_cycles(152);
      @(negedge clk);
      if (!rebuild_busy) error("rebuild not busy after the pulse");
      pool_op(POOL_RESULT, ALLOC_OP_ALLOC, 3, 0, status, base);
      if (status != ALLOC_OK || rebuild_busy) error("route alloc answered during the rebuild");
      pool_op(POOL_RESULT, ALLOC_OP_FREE, 3, base, status, base);
    end
  join
  quiesce();
  key_churn = 1'b0;
  // route pools are empty again; claim a few blocks, as a rebuild walk does
  for (int p = 0; p < NUM_LPM_POOLS; p++) begin
    pool_op(p, ALLOC_OP_CLAIM, 6, 0, status, base);
    if (status != ALLOC_OK) error($sformatf("pool %0d: claim 0/6 after rebuild refused", p));
    pool_op(p, ALLOC_OP_CLAIM, 1, 66, status, base);
    if (status != ALLOC_OK) error($sformatf("pool %0d: claim 66/1 after rebuild refused", p));
  end
  quiesce();
  for (int p = 0; p < NUM_POOLS; p++) begin
    while (pick_block(p, base, order)) pool_op(p, ALLOC_OP_FREE, order, base, status, base);
  end
  quiesce();
  end_test("rebuild", e);
endtask

// Route pool (result bank, 96 superblocks): a double-bit error in a map word;
// allocs never land in that superblock and always answer; frees, claims and
// releases into it change nothing; a rebuild gives it back.
task automatic test_map_ecc_route();
  int unsigned e = errors;
  int unsigned p = POOL_RESULT;
  int unsigned base;
  int unsigned victim;
  int unsigned bad_sb;
  int unsigned seen;
  int unsigned count;
  int unsigned in_bad;
  int unsigned words;
  string path[$];
  ilx_alloc_status_e status;
  start_test("map ECC in a route pool");
  reset_dut();
  wait_init();
  path = ilx_sram_fault_pkg::find_ram("dut.g_pool[11].u_map");
  if (path.size() != 1) begin
    error("map RAM of the result pool not found among the macro models");
    end_test("map ECC in a route pool", e);
    return;
  end
  allow_ecc[p] = 1'b1;
  // fill the scratch superblock's free half, so the first order-0 block lands
  // in superblock 0
  pool_op(p, ALLOC_OP_ALLOC, 5, 0, status, base);
  pool_op(p, ALLOC_OP_ALLOC, 0, 0, status, victim);
  bad_sb = victim / 64;
  if (bad_sb != 0) error($sformatf("first order-0 block at %0d, expected superblock 0", victim));
  // the next order-0 alloc picks the same superblock (best fit), reads it
  // unreadable, takes it out of use and allocates elsewhere
  seen = ecc_seen[p];
  @(negedge clk);
  ilx_sram_fault_pkg::flip(path[0], bad_sb, 5);
  ilx_sram_fault_pkg::flip(path[0], bad_sb, 77);
  wait_cycles(2);
  pool_op(p, ALLOC_OP_ALLOC, 0, 0, status, base);
  if (status != ALLOC_OK || base / 64 == bad_sb)
    error($sformatf("alloc after the map error: %s at %0d (superblock %0d out of use)",
                    status.name(), base, bad_sb));
  expect_ecc(p, seen, bad_sb, 1'b1);
  if (!model[p].dead_sb[bad_sb]) error("superblock not taken out of use");
  seen = ecc_seen[p];
  quiesce();
  words = free_words[p];
  pool_op(p, ALLOC_OP_FREE, 0, victim, status, base);
  if (status != ALLOC_ECC) error("free into a superblock out of use not ALLOC_ECC");
  pool_op(p, ALLOC_OP_CLAIM, 2, bad_sb * 64 + 8, status, base);
  if (status != ALLOC_ECC) error("claim into a superblock out of use not ALLOC_ECC");
  lpm_defer(p, victim, 0);  // released later, dropped: nothing changes
  quiesce();
  if (ecc_seen[p] != seen) error("an operation read a superblock out of use");
  if (free_words[p] != words) error("free words changed by frees into a superblock out of use");
  // a free and a claim that read another unreadable word: ALLOC_ECC, logged
  pool_op(p, ALLOC_OP_ALLOC, 6, 0, status, victim);
  @(negedge clk);
  ilx_sram_fault_pkg::flip(path[0], victim / 64, 100);
  ilx_sram_fault_pkg::flip(path[0], victim / 64, 101);
  wait_cycles(2);
  seen = ecc_seen[p];
  pool_op(p, ALLOC_OP_FREE, 6, victim, status, base);
  if (status != ALLOC_ECC) error("free reading an unreadable map word not ALLOC_ECC");
  expect_ecc(p, seen, victim / 64, 1'b1);
  pool_op(p, ALLOC_OP_ALLOC, 6, 0, status, victim);
  @(negedge clk);
  ilx_sram_fault_pkg::flip(path[0], victim / 64 + 1, 0);
  ilx_sram_fault_pkg::flip(path[0], victim / 64 + 1, 1);
  wait_cycles(2);
  seen = ecc_seen[p];
  pool_op(p, ALLOC_OP_CLAIM, 6, victim + 64, status, base);
  if (status != ALLOC_ECC) error("claim reading an unreadable map word not ALLOC_ECC");
  expect_ecc(p, seen, victim / 64 + 1, 1'b1);
  // fill: order 6, then order 0; every alloc answers, none in a dead superblock
  count = 0;
  do begin
    pool_op(p, ALLOC_OP_ALLOC, 6, 0, status, base);
    if (status == ALLOC_OK) count++;
  end while (status == ALLOC_OK && count < RESULT_DEPTH / 64);
  do pool_op(p, ALLOC_OP_ALLOC, 0, 0, status, base); while (status == ALLOC_OK);
  quiesce();
  // rebuild: every superblock in use again, the map as after reset
  rebuild_pulse();
  quiesce();
  count = 0;
  in_bad = 0;
  do begin
    pool_op(p, ALLOC_OP_ALLOC, 6, 0, status, base);
    if (status == ALLOC_OK) begin
      count++;
      if (base / 64 == bad_sb) in_bad++;
    end
  end while (status == ALLOC_OK && count < RESULT_DEPTH / 64);
  if (count != RESULT_DEPTH / 64 - 1)
    error($sformatf("%0d order-6 blocks after the rebuild, expected %0d", count,
                    RESULT_DEPTH / 64 - 1));
  if (in_bad != 1) error("the superblock out of use did not come back after the rebuild");
  quiesce();
  allow_ecc[p] = 1'b0;
  while (pick_block(p, base, words)) pool_op(p, ALLOC_OP_FREE, words, base, status, base);
  quiesce();
  end_test("map ECC in a route pool", e);
endtask

// Break one map word of the rule-row pool (two bits: uncorrectable until
// rewritten). Its map (16 words) is flops inside the RAM wrapper, not a macro.
task automatic break_rule_map(int unsigned sb);
  @(negedge clk);
  dut.g_pool[POOL_RULE].u_map.g_flops.mem_q[sb][9] ^= 1'b1;
  dut.g_pool[POOL_RULE].u_map.g_flops.mem_q[sb][70] ^= 1'b1;
  wait_cycles(2);
endtask

// ACL repair of the rule-row pool: an alloc that reads an unreadable map word
// takes its superblock out of use and FREE_WORDS drops its free words; the
// open waits for the pool's deferred frees, rewrites the maps, the host claims
// its live blocks (every refusal), and the end returns the rest.
task automatic test_acl_repair();
  int unsigned e = errors;
  int unsigned p = POOL_RULE;
  int unsigned base;
  int unsigned live[$];
  int unsigned words;
  int unsigned seen;
  int unsigned count;
  int unsigned bad_sb;
  longint unsigned t_release;
  longint unsigned t_open;
  ilx_alloc_status_e status;
  start_test("ACL repair");
  reset_dut();
  wait_init();
  allow_ecc[p] = 1'b1;
  // superblock 0: 0/3, 8/3, 16/2 live (20 rows); superblock 1: 64/6
  for (int i = 0; i < 3; i++) begin
    pool_op(p, ALLOC_OP_ALLOC, (i < 2) ? 3 : 2, 0, status, base);
    live.push_back(base);
  end
  if (live[0] != 0 || live[1] != 8 || live[2] != 16) error("live blocks not at 0, 8, 16");
  pool_op(p, ALLOC_OP_ALLOC, 6, 0, status, base);
  quiesce();
  words = free_words[p];
  // the next small alloc picks superblock 0 (best fit) and reads it unreadable
  break_rule_map(0);
  seen = ecc_seen[p];
  pool_op(p, ALLOC_OP_ALLOC, 2, 0, status, base);
  if (status != ALLOC_OK || base / 64 == 0) error("alloc after the map error in superblock 0");
  expect_ecc(p, seen, 0, 1'b1);
  quiesce();
  if (free_words[p] != words - 44 - 4)
    error($sformatf("free words %0d after superblock 0 went out of use, expected %0d",
                    free_words[p], words - 48));
  // a second superblock out of use (a deferred free reads it)
  pool_op(p, ALLOC_OP_ALLOC, 6, 0, status, base);
  bad_sb = base / 64;
  break_rule_map(bad_sb);
  acl_defer(p, base, 6, status);
  if (status != ALLOC_ECC) error("deferred free reading an unreadable word not ALLOC_ECC");
  quiesce();
  // claims before the open: refused
  pool_op(p, ALLOC_OP_CLAIM, 3, 0, status, base);
  if (status != ALLOC_BAD_BLOCK) error("claim with no repair open not refused");
  // the open waits for a deferred free of the pool (keys hold it)
  keys_inflight[epoch_now]++;
  wait_cycles(2);
  epoch_now++;
  hold_keys = 1'b1;
  wait_cycles(2);
  acl_defer(p, 64, 6, status);
  fork
    begin
      wait_cycles(200);
      t_release = $time;
      keys_inflight.delete();
      hold_keys = 1'b0;
    end
    begin
      pool_op(p, ALLOC_OP_RB_OPEN, 0, 0, status, count);
      t_open = $time;
    end
  join
  if (t_open < t_release) error("repair opened with a deferred free queued");
  if (count != 2) error($sformatf("repair open took %0d superblocks, expected 2", count));
  quiesce();
  pool_op(p, ALLOC_OP_RB_OPEN, 0, 0, status, count);  // second open refused
  // claims: refusals, then the live blocks
  pool_op(p, ALLOC_OP_CLAIM, 3, 4, status, base);  // not aligned
  if (status != ALLOC_BAD_BLOCK) error("misaligned claim not refused");
  pool_op(p, ALLOC_OP_CLAIM, 0, RULE_ROWS, status, base);  // past the pool
  if (status != ALLOC_BAD_BLOCK) error("claim past the pool not refused");
  pool_op(p, ALLOC_OP_CLAIM, 6, 64, status, base);  // superblock in use
  if (status != ALLOC_BAD_BLOCK) error("claim into a superblock in use not refused");
  foreach (live[i]) pool_op(p, ALLOC_OP_CLAIM, (i < 2) ? 3 : 2, live[i], status, base);
  pool_op(p, ALLOC_OP_CLAIM, 3, 8, status, base);  // claimed twice
  if (status != ALLOC_BAD_BLOCK) error("second claim of a block not refused");
  pool_op(p, ALLOC_OP_CLAIM, 5, 0, status, base);  // overlaps the claimed blocks
  if (status != ALLOC_BAD_BLOCK) error("claim overlapping claimed blocks not refused");
  // the other rebuilt word turns unreadable: its claim answers ALLOC_ECC
  break_rule_map(bad_sb);
  seen = ecc_seen[p];
  pool_op(p, ALLOC_OP_CLAIM, 4, bad_sb * 64, status, base);
  if (status != ALLOC_ECC) error("claim reading an unreadable rebuilt word not ALLOC_ECC");
  expect_ecc(p, seen, bad_sb, 1'b1);
  // later claims into it (the block again, another, the whole superblock, one
  // misaligned) read nothing: ALLOC_ECC except the misaligned one, nothing changes
  quiesce();
  seen = ecc_seen[p];
  words = free_words[p];
  pool_op(p, ALLOC_OP_CLAIM, 4, bad_sb * 64, status, base);
  if (status != ALLOC_ECC) error("second claim of a block left out not ALLOC_ECC");
  pool_op(p, ALLOC_OP_CLAIM, 0, bad_sb * 64 + 32, status, base);
  if (status != ALLOC_ECC) error("claim into a superblock left out not ALLOC_ECC");
  pool_op(p, ALLOC_OP_CLAIM, 6, bad_sb * 64, status, base);
  if (status != ALLOC_ECC) error("claim of a whole superblock left out not ALLOC_ECC");
  pool_op(p, ALLOC_OP_CLAIM, 2, bad_sb * 64 + 2, status, base);
  if (status != ALLOC_BAD_BLOCK) error("misaligned claim into a superblock left out not refused");
  quiesce();
  if (ecc_seen[p] != seen) error("a claim read a superblock left out of the repair");
  if (free_words[p] != words) error("free words changed by claims into a superblock left out");
  // frees into a superblock under rebuild change nothing
  acl_defer(p, 0, 3, status);
  if (status != ALLOC_ECC) error("deferred free into a superblock under rebuild not ALLOC_ECC");
  // allocs during the repair use superblocks in use only (model checks)
  words = free_words[p];
  count = 0;
  do begin
    pool_op(p, ALLOC_OP_ALLOC, 6, 0, status, base);
    if (status == ALLOC_OK) count++;
  end while (status == ALLOC_OK);
  quiesce();
  if (free_words[p] != words - 64 * count) error("FREE_WORDS changed by claims or repair allocs");
  words = free_words[p];
  // end: superblock 0 back with 44 free rows, the other stays out
  pool_op(p, ALLOC_OP_RB_END, 0, 0, status, count);
  if (status != ALLOC_OK || count != 44)
    error($sformatf("repair end: %s, %0d rows returned, expected 44", status.name(), count));
  quiesce();
  if (free_words[p] != words + 44)
    error($sformatf("free words %0d after the repair end, expected %0d", free_words[p],
                    words + 44));
  pool_op(p, ALLOC_OP_RB_END, 0, 0, status, count);  // end without open refused
  // allocs never return a claimed block (model checks each one)
  do pool_op(p, ALLOC_OP_ALLOC, 0, 0, status, base); while (status == ALLOC_OK);
  quiesce();
  foreach (live[i]) begin
    acl_defer(p, live[i], (i < 2) ? 3 : 2, status);
    if (status != ALLOC_OK) error($sformatf("free of claimed block %0d refused", live[i]));
  end
  quiesce();
  // a second repair brings the other back whole
  pool_op(p, ALLOC_OP_RB_OPEN, 0, 0, status, count);
  if (count != 1) error($sformatf("second repair took %0d superblocks, expected 1", count));
  pool_op(p, ALLOC_OP_RB_END, 0, 0, status, count);
  if (count != 64) error($sformatf("second repair returned %0d rows, expected 64", count));
  quiesce();
  allow_ecc[p] = 1'b0;
  while (pick_block(p, base, words)) pool_op(p, ALLOC_OP_FREE, words, base, status, base);
  quiesce();
  if (free_words[p] != RULE_ROWS) error("rule-row pool not whole after the repairs");
  end_test("ACL repair", e);
endtask

// Keys of an older epoch stay in flight: deferred frees queued now are held.
task automatic hold_releases();
  keys_inflight[epoch_now]++;
  wait_cycles(2);
  epoch_now++;
  hold_keys = 1'b1;
  wait_cycles(2);
endtask

task automatic allow_releases();
  keys_inflight.delete();
  hold_keys = 1'b0;
endtask

// ACL_FREE of a block already queued for release, or being released, completes
// ALLOC_BAD_BLOCK and changes nothing; no later alloc hands the block out twice.
task automatic test_acl_double_free();
  int unsigned e = errors;
  int unsigned p = POOL_RULE;
  int unsigned base;
  int unsigned block;
  int unsigned spare;
  int unsigned order;
  int unsigned got[3];
  ilx_alloc_status_e got_status[3];
  ilx_alloc_status_e status;
  start_test("ACL double free");
  reset_dut();
  wait_init();
  // The rule rows full: order-6 blocks, then the last superblock row by row.
  for (int i = 0; i < RULE_ROWS / 64 - 1; i++) pool_op(p, ALLOC_OP_ALLOC, 6, 0, status, base);
  pool_op(p, ALLOC_OP_ALLOC, 0, 0, status, block);
  pool_op(p, ALLOC_OP_ALLOC, 0, 0, status, spare);
  do pool_op(p, ALLOC_OP_ALLOC, 0, 0, status, base); while (status == ALLOC_OK);
  quiesce();
  if (free_words[p] != 0) error($sformatf("rule rows not full: %0d free", free_words[p]));
  // the second free while the first is queued
  hold_releases();
  acl_defer(p, block, 0, status);
  if (status != ALLOC_OK) error($sformatf("ACL free of row %0d: %s", block, status.name()));
  acl_defer(p, block, 0, status);
  if (status != ALLOC_BAD_BLOCK)
    error($sformatf("second ACL free of queued row %0d: %s", block, status.name()));
  // one other row free: the first alloc takes it, the second waits for the
  // release and takes the freed row, the third finds the pool full
  pool_op(p, ALLOC_OP_FREE, 0, spare, status, base);
  pool_op(p, ALLOC_OP_ALLOC, 0, 0, got_status[0], got[0]);
  fork
    pool_op(p, ALLOC_OP_ALLOC, 0, 0, got_status[1], got[1]);
    begin
      wait_cycles(100);
      allow_releases();
    end
  join
  pool_op(p, ALLOC_OP_ALLOC, 0, 0, got_status[2], got[2]);
  for (int i = 0; i < 3; i++) begin
    for (int j = i + 1; j < 3; j++) begin
      if (got_status[i] == ALLOC_OK && got_status[j] == ALLOC_OK && got[i] == got[j])
        error($sformatf("allocs %0d and %0d both returned row %0d", i + 1, j + 1, got[i]));
    end
  end
  quiesce();
  while (pick_block(p, base, order)) pool_op(p, ALLOC_OP_FREE, order, base, status, base);
  quiesce();
  // The second free at every offset from the first one's release: before it,
  // between its pop and its map write, and after it (the row reads free).
  for (int offset = -3; offset <= 14; offset++) begin
    pool_op(p, ALLOC_OP_ALLOC, 0, 0, status, block);
    hold_releases();
    acl_defer(p, block, 0, status);
    if (status != ALLOC_OK) error($sformatf("ACL free of row %0d: %s", block, status.name()));
    fork
      begin
        wait_cycles((offset < 0) ? -offset : 0);
        allow_releases();
      end
      begin
        wait_cycles((offset > 0) ? offset : 0);
        acl_defer(p, block, 0, status);
        if (status != ALLOC_BAD_BLOCK)
          error($sformatf("second ACL free of row %0d, %0d cycles after the release: %s", block,
                          offset, status.name()));
      end
    join
    for (int i = 0; i < 3; i++) pool_op(p, ALLOC_OP_ALLOC, 0, 0, got_status[i], got[i]);
    quiesce();
    while (pick_block(p, base, order)) pool_op(p, ALLOC_OP_FREE, order, base, status, base);
    quiesce();
  end
  // random traffic on the ACL pools with frees repeated while their blocks are queued
  key_churn = 1'b1;
  acl_refree = 1'b1;
  for (int q = NUM_LPM_POOLS; q < NUM_POOLS; q++) begin
    fork
      automatic int unsigned pool = q;
      random_pool(pool, 150);
    join_none
  end
  wait fork;
  acl_refree = 1'b0;
  quiesce();
  key_churn = 1'b0;
  for (int q = NUM_LPM_POOLS; q < NUM_POOLS; q++) begin
    while (pick_block(q, base, order)) pool_op(q, ALLOC_OP_FREE, order, base, status, base);
  end
  quiesce();
  end_test("ACL double free", e);
endtask

// A repeated ACL_FREE naming another order or offset inside a block whose free is pending:
// each is refused, nothing queued and FREE_WORDS unchanged; after the release the block is
// handed out again and its next owner's free is accepted.
task automatic test_acl_refree_shape();
  int unsigned e = errors;
  int unsigned p = POOL_RULE;  // ACL pool 6
  int unsigned block;
  int unsigned buddy;
  int unsigned base;
  int unsigned list_count;
  int unsigned words;
  ilx_alloc_status_e status;
  // {offset, order} of each repeated free
  int unsigned refree[5][2] = '{'{0, 1}, '{2, 1}, '{0, 0}, '{1, 0}, '{0, 3}};
  start_test("ACL repeated free, other order or offset");
  reset_dut();
  wait_init();
  pool_op(p, ALLOC_OP_ALLOC, 2, 0, status, block);
  pool_op(p, ALLOC_OP_ALLOC, 2, 0, status, buddy);
  if (buddy != block + 4)
    error($sformatf("order-2 allocs returned %0d and %0d, not adjacent", block, buddy));
  hold_releases();
  acl_defer(p, block, 2, status);
  if (status != ALLOC_OK) error($sformatf("ACL free of %0d/2: %s", block, status.name()));
  list_count = 32'(dut.acl_count);
  words = 32'(free_words[p]);
  if (list_count != 1) error($sformatf("ACL list holds %0d after one free", list_count));
  foreach (refree[i]) begin
    acl_defer(p, block + refree[i][0], refree[i][1], status);
    if (status != ALLOC_BAD_BLOCK)
      error($sformatf("repeated ACL free %0d/%0d: %s", block + refree[i][0], refree[i][1],
                      status.name()));
    if (32'(dut.acl_count) != list_count || 32'(free_words[p]) != words)
      error($sformatf("repeated ACL free %0d/%0d: list %0d, FREE_WORDS %0d (were %0d, %0d)",
                      block + refree[i][0], refree[i][1], dut.acl_count, free_words[p],
                      list_count, words));
  end
  allow_releases();
  quiesce();
  pool_op(p, ALLOC_OP_ALLOC, 2, 0, status, base);
  if (status != ALLOC_OK || base != block)
    error($sformatf("alloc after the release: %s %0d, expected %0d", status.name(), base, block));
  acl_defer(p, block, 2, status);
  if (status != ALLOC_OK)
    error($sformatf("ACL free of the reallocated %0d/2: %s", block, status.name()));
  quiesce();
  pool_op(p, ALLOC_OP_FREE, 2, buddy, status, base);
  quiesce();
  if (32'(free_words[p]) != RULE_ROWS) error("rule-row pool not whole at the end");
  end_test("ACL repeated free, other order or offset", e);
endtask

// A repeated ACL_FREE of a pending block whose superblock went out of use after the first
// free: ALLOC_ECC, not ALLOC_BAD_BLOCK, both when the check reads the unreadable word and
// once the superblock is out of use; nothing queued.
task automatic test_acl_refree_dead();
  int unsigned e = errors;
  int unsigned p = POOL_RULE;
  int unsigned block;
  int unsigned seen;
  ilx_alloc_status_e status;
  start_test("ACL repeated free, superblock out of use");
  reset_dut();
  wait_init();
  allow_ecc[p] = 1'b1;
  pool_op(p, ALLOC_OP_ALLOC, 2, 0, status, block);
  hold_releases();
  acl_defer(p, block, 2, status);
  if (status != ALLOC_OK) error($sformatf("ACL free of %0d/2: %s", block, status.name()));
  break_rule_map(block / 64);
  seen = ecc_seen[p];
  for (int i = 0; i < 2; i++) begin
    acl_defer(p, block, 2, status);
    if (status != ALLOC_ECC)
      error($sformatf("repeated ACL free %0d of %0d/2, superblock out of use: %s", i + 1, block,
                      status.name()));
    if (dut.acl_count != 1) error($sformatf("ACL list holds %0d", dut.acl_count));
  end
  expect_ecc(p, seen, block / 64, 1'b1);  // logged once, by the read
  allow_releases();
  quiesce();
  end_test("ACL repeated free, superblock out of use", e);
endtask

// A deferred release whose map read finds the word unreadable: logged once, the superblock
// out of use and recounted, the release dropped (list entry and pending slot retire), a
// parked alloc woken; the block comes back free with its superblock (rebuild, ACL repair).
task automatic test_release_map_ecc();
  int unsigned e = errors;
  int unsigned p = POOL_RESULT;
  int unsigned q = POOL_RULE;
  int unsigned base;
  int unsigned victim;
  int unsigned order;
  int unsigned seen;
  int unsigned count;
  int unsigned words;
  bit answered;
  string path[$];
  ilx_alloc_status_e status;
  start_test("release reading an unreadable map word");
  reset_dut();
  wait_init();
  path = ilx_sram_fault_pkg::find_ram("dut.g_pool[11].u_map");
  if (path.size() != 1) begin
    error("map RAM of the result pool not found among the macro models");
    end_test("release reading an unreadable map word", e);
    return;
  end
  allow_ecc[p] = 1'b1;
  allow_ecc[q] = 1'b1;
  // route pool: the scratch superblock's free half, then an order-0 block in superblock 0,
  // then the pool full
  pool_op(p, ALLOC_OP_ALLOC, 5, 0, status, base);
  pool_op(p, ALLOC_OP_ALLOC, 0, 0, status, victim);
  if (victim / 64 != 0) error($sformatf("first order-0 block at %0d, expected superblock 0", victim));
  count = 0;
  do begin
    pool_op(p, ALLOC_OP_ALLOC, 6, 0, status, base);
    if (status == ALLOC_OK) count++;
  end while (status == ALLOC_OK && count < RESULT_DEPTH / 64);
  do pool_op(p, ALLOC_OP_ALLOC, 0, 0, status, base); while (status == ALLOC_OK);
  quiesce();
  if (free_words[p] != 0) error($sformatf("result pool not full: %0d free", free_words[p]));
  // the victim queued, its map word broken, an alloc parked on the release
  hold_releases();
  lpm_defer(p, victim, 0);
  @(negedge clk);
  ilx_sram_fault_pkg::flip(path[0], victim / 64, 9);
  ilx_sram_fault_pkg::flip(path[0], victim / 64, 70);
  wait_cycles(2);
  seen = ecc_seen[p];
  answered = 1'b0;
  fork
    begin
      pool_op(p, ALLOC_OP_ALLOC, 0, 0, status, base);
      answered = 1'b1;
    end
    begin
      wait_cycles(100);
      if (answered) error("alloc answered while the victim's release was held");
      if (ecc_seen[p] != seen) error("release read the map before its keys drained");
      allow_releases();
    end
  join
  if (status != ALLOC_OOM) error($sformatf("parked alloc after a dropped release: %s at %0d",
                                           status.name(), base));
  quiesce();
  expect_ecc(p, seen, victim / 64, 1'b1);
  if (!model[p].dead_sb[victim/64]) error("release did not take its superblock out of use");
  if (!route_idle || upd_dfl_space != 6'(LPM_DFL_DEPTH)) error("route pools not idle after it");
  // a free and a second release of the block read nothing
  seen = ecc_seen[p];
  pool_op(p, ALLOC_OP_FREE, 0, victim, status, base);
  if (status != ALLOC_ECC) error($sformatf("free into the superblock out of use: %s",
                                           status.name()));
  lpm_defer(p, victim, 0);
  quiesce();
  if (ecc_seen[p] != seen) error("a free or release read a superblock out of use");
  rebuild_pulse();
  quiesce();
  if (free_words[p] != RESULT_DEPTH - 32) error("result pool not whole after the rebuild");
  // ACL pool: a released row block whose word breaks while it waits
  pool_op(q, ALLOC_OP_ALLOC, 3, 0, status, base);
  pool_op(q, ALLOC_OP_ALLOC, 2, 0, status, victim);
  if (base != 0 || victim != 8) error($sformatf("rule blocks at %0d and %0d, expected 0 and 8",
                                                base, victim));
  quiesce();
  words = free_words[q];
  hold_releases();
  acl_defer(q, victim, 2, status);
  if (status != ALLOC_OK) error($sformatf("ACL free of %0d/2: %s", victim, status.name()));
  break_rule_map(0);
  seen = ecc_seen[q];
  allow_releases();
  quiesce();
  expect_ecc(q, seen, 0, 1'b1);
  if (dut.acl_count != 0 || dut.u_acl_pend.valid_q != '0)
    error("dropped ACL release left its list entry or pending slot");
  if (free_words[q] != words - 52)
    error($sformatf("free words %0d, expected %0d without superblock 0", free_words[q],
                    words - 52));
  // the repair: the host claims only its live block; the released one comes back free
  pool_op(q, ALLOC_OP_RB_OPEN, 0, 0, status, count);
  if (count != 1) error($sformatf("repair took %0d superblocks, expected 1", count));
  pool_op(q, ALLOC_OP_CLAIM, 3, 0, status, base);
  if (status != ALLOC_OK) error($sformatf("claim of the live block: %s", status.name()));
  pool_op(q, ALLOC_OP_RB_END, 0, 0, status, count);
  if (count != 56) error($sformatf("repair returned %0d rows, expected 56", count));
  quiesce();
  if (free_words[q] != RULE_ROWS - 8) error("rule rows after the repair: the freed block lost");
  allow_ecc[p] = 1'b0;
  allow_ecc[q] = 1'b0;
  while (pick_block(q, base, order)) pool_op(q, ALLOC_OP_FREE, order, base, status, base);
  quiesce();
  end_test("release reading an unreadable map word", e);
endtask

// ACL_CLAIM and ACL_FREE while a repair is open. A block freed before the open (its release
// done, or dropped on the unreadable word) is free after it unless claimed, and a claim of it
// is taken like any other. A free into a superblock under rebuild answers ALLOC_ECC without a
// read, claimed block or not: the block stays claimed and is freed after the end. A free into
// a superblock in use is queued and released as usual; a claim of that block answers
// ALLOC_BAD_BLOCK before and after its release, or ALLOC_ECC unread once a release's read
// took that superblock out of use.
task automatic test_repair_frees();
  int unsigned e = errors;
  int unsigned p = POOL_RULE;
  int unsigned blocks[6];  // 0/3, 8/3 live; 16/2 freed and released; 20/2 freed, dropped;
                           // 64/6 and 128/6 in use
  int unsigned orders[6] = '{3, 3, 2, 2, 6, 6};
  int unsigned expect_base[6] = '{0, 8, 16, 20, 64, 128};
  int unsigned base;
  int unsigned order;
  int unsigned seen;
  int unsigned count;
  int unsigned words;
  ilx_alloc_status_e status;
  start_test("frees and claims under an ACL repair");
  reset_dut();
  wait_init();
  allow_ecc[p] = 1'b1;
  foreach (blocks[i]) begin
    pool_op(p, ALLOC_OP_ALLOC, orders[i], 0, status, blocks[i]);
    if (status != ALLOC_OK || blocks[i] != expect_base[i])
      error($sformatf("alloc %0d: %s at %0d, expected %0d", i, status.name(), blocks[i],
                      expect_base[i]));
  end
  acl_defer(p, 16, 2, status);
  quiesce();
  hold_releases();
  acl_defer(p, 20, 2, status);
  break_rule_map(0);
  allow_releases();
  quiesce();
  if (!model[p].dead_sb[0]) error("superblock 0 not out of use");
  pool_op(p, ALLOC_OP_RB_OPEN, 0, 0, status, count);
  if (count != 1) error($sformatf("repair took %0d superblocks, expected 1", count));
  foreach (blocks[i]) begin
    if (i < 2) pool_op(p, ALLOC_OP_CLAIM, orders[i], blocks[i], status, base);
  end
  // a block freed before the open: the allocator cannot tell it from a live one
  pool_op(p, ALLOC_OP_CLAIM, 2, 16, status, base);
  if (status != ALLOC_OK) error($sformatf("claim of freed 16/2: %s", status.name()));
  // frees into the superblock under rebuild: claimed, unclaimed, covering free rows
  quiesce();
  seen = ecc_seen[p];
  words = free_words[p];
  acl_defer(p, 0, 3, status);
  if (status != ALLOC_ECC) error($sformatf("free of claimed 0/3 under rebuild: %s", status.name()));
  acl_defer(p, 20, 2, status);
  if (status != ALLOC_ECC) error($sformatf("free of unclaimed 20/2 under rebuild: %s",
                                           status.name()));
  acl_defer(p, 32, 5, status);
  if (status != ALLOC_ECC) error($sformatf("free of free 32/5 under rebuild: %s", status.name()));
  quiesce();
  if (ecc_seen[p] != seen) error("a free read a superblock under rebuild");
  if (dut.acl_count != 0 || free_words[p] != words) error("a free under rebuild changed something");
  // a free into a superblock in use; its claim before and after the release
  hold_releases();
  acl_defer(p, 64, 6, status);
  if (status != ALLOC_OK) error($sformatf("free of 64/6 in use during the repair: %s",
                                          status.name()));
  pool_op(p, ALLOC_OP_CLAIM, 6, 64, status, base);
  if (status != ALLOC_BAD_BLOCK) error($sformatf("claim of queued 64/6: %s", status.name()));
  pool_op(p, ALLOC_OP_CLAIM, 0, 70, status, base);
  if (status != ALLOC_BAD_BLOCK) error($sformatf("claim inside queued 64/6: %s", status.name()));
  allow_releases();
  quiesce();
  pool_op(p, ALLOC_OP_CLAIM, 6, 64, status, base);
  if (status != ALLOC_BAD_BLOCK) error($sformatf("claim of released 64/6: %s", status.name()));
  // a free into a superblock in use whose release reads its word unreadable
  hold_releases();
  acl_defer(p, 128, 6, status);
  break_rule_map(2);
  seen = ecc_seen[p];
  allow_releases();
  quiesce();
  expect_ecc(p, seen, 2, 1'b1);
  seen = ecc_seen[p];
  pool_op(p, ALLOC_OP_CLAIM, 6, 128, status, base);
  if (status != ALLOC_ECC) error($sformatf("claim of 128/6 after its release's error: %s",
                                           status.name()));
  quiesce();
  if (ecc_seen[p] != seen) error("a claim read a superblock left out of the repair");
  // the end returns superblock 0 less the three claims
  pool_op(p, ALLOC_OP_RB_END, 0, 0, status, count);
  if (status != ALLOC_OK || count != 44)
    error($sformatf("repair end: %s, %0d rows, expected 44", status.name(), count));
  quiesce();
  // the claims hold until freed; the unclaimed 20/2 is handed out once (model checks)
  acl_defer(p, 0, 3, status);
  if (status != ALLOC_OK) error($sformatf("free of claimed 0/3 after the end: %s", status.name()));
  acl_defer(p, 16, 2, status);
  if (status != ALLOC_OK) error($sformatf("free of claimed 16/2 after the end: %s",
                                          status.name()));
  quiesce();
  do pool_op(p, ALLOC_OP_ALLOC, 2, 0, status, base); while (status == ALLOC_OK);
  do pool_op(p, ALLOC_OP_ALLOC, 0, 0, status, base); while (status == ALLOC_OK);
  quiesce();
  if (free_words[p] != 0) error("rule rows in use not full");
  // superblock 2 comes back whole at the next repair (128/6 was freed)
  pool_op(p, ALLOC_OP_RB_OPEN, 0, 0, status, count);
  if (count != 1) error($sformatf("second repair took %0d superblocks, expected 1", count));
  pool_op(p, ALLOC_OP_RB_END, 0, 0, status, count);
  if (count != 64) error($sformatf("second repair returned %0d rows, expected 64", count));
  allow_ecc[p] = 1'b0;
  quiesce();
  while (pick_block(p, base, order)) pool_op(p, ALLOC_OP_FREE, order, base, status, base);
  quiesce();
  if (free_words[p] != RULE_ROWS) error("rule-row pool not whole at the end");
  end_test("frees and claims under an ACL repair", e);
endtask

task automatic run_tests();
  test_sweep();
  test_exhaust();
  test_bad_free();
  test_retry();
  test_lists_full();
  test_random(300);
  test_reset_traffic();
  test_claim();
  test_rebuild();
  test_map_ecc();
  test_map_ecc_route();
  test_acl_repair();
  test_acl_double_free();
  test_acl_refree_shape();
  test_acl_refree_dead();
  test_release_map_ecc();
  test_repair_frees();
endtask
