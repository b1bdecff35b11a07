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
  expect_count = (p < POOL_RESULT) ? NODE_DEPTH / 64 - 1 : pool_depth(p) / 64 - (p == POOL_RESULT);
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

// Random traffic on one pool: allocs, frees, deferred frees, bad frees.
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
      if (!pending[p].exists(base)) pool_op(p, ALLOC_OP_FREE, order, base, status, base);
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
// error fails the operation and takes the superblock out of service.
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
  // double-bit error in superblock 0
  seen = ecc_seen[p];
  @(negedge clk);
  ilx_sram_fault_pkg::flip(path[0], 0, 3);
  ilx_sram_fault_pkg::flip(path[0], 0, 70);
  wait_cycles(2);
  pool_op(p, ALLOC_OP_FREE, 5, 0, status, base);
  if (status != ALLOC_BAD_BLOCK) error("free in an uncorrectable map word accepted");
  wait_cycles(2);
  expect_ecc(p, seen, 0, 1'b1);
  seen = ecc_seen[p];
  acl_defer(p, 32, 5, status);
  if (status != ALLOC_BAD_BLOCK) error("deferred free in an uncorrectable map word accepted");
  wait_cycles(2);
  expect_ecc(p, seen, 0, 1'b1);
  // the superblock is out of service: fill the rest, none lands in it
  count = 0;
  do begin
    pool_op(p, ALLOC_OP_ALLOC, 6, 0, status, base);
    if (status == ALLOC_OK) count++;
  end while (status == ALLOC_OK);
  if (count != CUT_DEPTH / 64 - 2)
    error($sformatf("%0d order-6 blocks with superblock 0 out of service", count));
  do pool_op(p, ALLOC_OP_ALLOC, 0, 0, status, base); while (status == ALLOC_OK);
  quiesce();
  allow_ecc[p] = 1'b0;
  // reset sweeps the map clean
  reset_dut();
  wait_init();
  quiesce();
  fill_and_drain(p);
  quiesce();
  end_test("map ECC", e);
endtask

task automatic run_tests();
  test_sweep();
  test_exhaust();
  test_bad_free();
  test_retry();
  test_lists_full();
  test_random(300);
  test_reset_traffic();
  test_map_ecc();
endtask
