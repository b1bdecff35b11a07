// Test sequences of tb_lpm_upd (included in the module): each case of the
// route update engine for IPv4 and IPv6, checked against the reference set.

int unsigned errors_at_start;
int unsigned same_nh_cmds = 0;  // inserts that repeated a next hop

task automatic start_test(string name);
  test_name = name;
  errors_at_start = errors;
endtask

task automatic end_test();
  if (errors == errors_at_start) begin
    tests_passed++;
    $display("PASS %s", test_name);
  end else begin
    tests_failed++;
    $display("FAIL %s (%0d errors)", test_name, errors - errors_at_start);
  end
  $fflush();
endtask

function automatic logic [63:0] v4(logic [7:0] a, logic [7:0] b, logic [7:0] c, logic [7:0] d);
  return {a, b, c, d, 32'b0};
endfunction

function automatic bit status_visible(ilx_status_e s);
  return (s == ST_OK) || (s == ST_REPLACED);
endfunction

// One insert or delete, status predicted from the reference unless given.
task automatic route_op_body(input ilx_opcode_e op, input int unsigned vrf, input bit af,
                             input int unsigned len, input logic [63:0] prefix,
                             input int unsigned nh, input int expect_status = -1);
  ilx_cpl_t    c;
  ilx_status_e exp;
  rkey_t       key = mk_key(vrf, af, len, prefix);
  int unsigned idx = {vrf[VRF_W-1:0], af};
  bit          present = (len == 0) ? ref_def_valid[idx] : ref_nh.exists(key);
  // An insert that repeats the next hop is REPLACED and changes nothing.
  bit          same_nh = (op == OP_ROUTE_INSERT) && present &&
      (((len == 0) ? ref_def_nh[idx] : ref_nh[key]) == nh);
  if (expect_status >= 0) exp = ilx_status_e'(expect_status);
  else if (op == OP_ROUTE_INSERT) exp = present ? ST_REPLACED : ST_OK;
  else exp = present ? ST_OK : ST_NOT_FOUND;
  route_cmd(op, vrf, af, len, prefix, nh, 1'b0, c);
  if (c.status != exp) begin
    fail($sformatf(
         "%0s vrf %0d af %0d /%0d %h: status %0s, expected %0s",
         op.name(),
         vrf,
         af,
         len,
         prefix,
         c.status.name(),
         exp.name()
         ));
  end
  if (same_nh && c.status == ST_REPLACED) begin
    same_nh_cmds++;
    if (cmd_vis_seen) fail("same next hop: a visible write was made");
    if (cmd_allocs != 0) fail($sformatf("same next hop: %0d allocations asked for", cmd_allocs));
    if (cmd_bank_writes != 0) fail($sformatf("same next hop: %0d bank writes", cmd_bank_writes));
    if (cmd_pushes != 0) fail($sformatf("same next hop: %0d blocks queued for free", cmd_pushes));
    // the epoch when the command completed (others' writes may move it meanwhile)
    if (c.epoch < cmd_epoch_start || c.epoch > cmd_epoch_cpl)
      fail($sformatf(
           "same next hop: completion epoch %0d outside %0d..%0d",
           c.epoch,
           cmd_epoch_start,
           cmd_epoch_cpl
           ));
    if (flip_pct == 0 && cmd_epoch_cpl != cmd_epoch_start) fail("same next hop: the epoch moved");
  end else if (status_visible(c.status) && (op == OP_ROUTE_INSERT || op == OP_ROUTE_DELETE)) begin
    if (op == OP_ROUTE_INSERT) begin
      if (len == 0) begin
        ref_def_valid[idx] = 1'b1;
        ref_def_nh[idx] = nh;
      end else begin
        ref_nh[key] = nh;
      end
    end else begin
      if (len == 0) begin
        ref_def_valid[idx] = 1'b0;
        ref_def_nh[idx] = 0;
      end else begin
        ref_nh.delete(key);
      end
    end
    if (!cmd_vis_seen) fail("completed OK without a visible write");
    else if (c.epoch != first_vis_epoch)
      fail($sformatf("completion epoch %0d, visible write made %0d", c.epoch, first_vis_epoch));
  end else if (cmd_vis_seen) begin
    fail($sformatf("status %0s but a visible write happened", c.status.name()));
  end
  if (32'(vrf) < VRF_COUNT) check_table(vrf, af);
endtask

// The heavy checks run in one executor process so that the simulator builds
// them once rather than at every call site.
typedef enum int {
  X_ROUTE,
  X_FLUSH,
  X_ACCOUNT,
  X_WALK_FROM,
  X_WALK_TABLE
} xop_e;

xop_e x_op;
ilx_opcode_e x_cmd;
int unsigned x_vrf;
bit x_af;
int unsigned x_len;
logic [63:0] x_prefix;
int unsigned x_nh;
int x_expect;
bit x_dv;
int unsigned x_level;
int unsigned x_addr;
bit x_busy = 1'b0;

task automatic exec_wait();
  x_busy = 1'b1;
  wait (!x_busy);
endtask

task automatic route_op(input ilx_opcode_e op, input int unsigned vrf, input bit af,
                        input int unsigned len, input logic [63:0] prefix, input int unsigned nh,
                        input int expect_status = -1);
  x_op = X_ROUTE;
  x_cmd = op;
  x_vrf = vrf;
  x_af = af;
  x_len = len;
  x_prefix = prefix;
  x_nh = nh;
  x_expect = expect_status;
  exec_wait();
endtask

task automatic flush(int unsigned vrf, bit af, bit dv, int unsigned dnh);
  x_op  = X_FLUSH;
  x_vrf = vrf;
  x_af  = af;
  x_dv  = dv;
  x_nh  = dnh;
  exec_wait();
endtask

task automatic exec_account();
  x_op = X_ACCOUNT;
  exec_wait();
endtask

// Blocks below one node (into walk_blocks).
task automatic exec_walk_from(int unsigned vrf, bit af, int unsigned level, int unsigned addr);
  x_op = X_WALK_FROM;
  x_vrf = vrf;
  x_af = af;
  x_level = level;
  x_addr = addr;
  exec_wait();
endtask

task automatic exec_walk_table(int unsigned vrf, bit af);
  x_op  = X_WALK_TABLE;
  x_vrf = vrf;
  x_af  = af;
  exec_wait();
endtask

initial begin
  forever begin
    wait (x_busy);
    case (x_op)
      X_ROUTE: route_op_body(x_cmd, x_vrf, x_af, x_len, x_prefix, x_nh, x_expect);
      X_FLUSH: flush_body(x_vrf, x_af, x_dv, x_nh);

      X_WALK_FROM: begin
        walk_keys.delete();
        walk_blocks.delete();
        walk_from(x_vrf, x_af, x_level, x_addr, '0, 1'b0);
      end
      X_WALK_TABLE: walk_table(x_vrf, x_af, 1'b0);
      default: ;
    endcase
    // block accounting at quiet points and after every route command (blocks
    // on the deferred list count as pending); not while a flush walk frees
    if (x_op == X_ACCOUNT || (x_op == X_ROUTE && !u_dut.walk_busy))
      check_accounting(x_op == X_ROUTE);
    x_busy = 1'b0;
  end
end

task automatic ins(int unsigned vrf, bit af, int unsigned len, logic [63:0] prefix,
                   int unsigned nh);
  route_op(OP_ROUTE_INSERT, vrf, af, len, prefix, nh);
endtask

task automatic del(int unsigned vrf, bit af, int unsigned len, logic [63:0] prefix);
  route_op(OP_ROUTE_DELETE, vrf, af, len, prefix, 0);
endtask

task automatic flush_body(int unsigned vrf, bit af, bit dv, int unsigned dnh);
  ilx_cpl_t c;
  int unsigned idx = {vrf[VRF_W-1:0], af};
  rkey_t gone[$];
  route_cmd(OP_ROUTE_FLUSH, vrf, af, 0, '0, dnh, dv, c);
  if (c.status != ST_OK) fail($sformatf("flush status %0s", c.status.name()));
  if (!cmd_vis_seen || c.epoch != first_vis_epoch) fail("flush completion epoch");
  foreach (ref_nh[k]) if (k.vrf == 12'(vrf) && k.af == af) gone.push_back(k);
  foreach (gone[i]) ref_nh.delete(gone[i]);
  ref_def_valid[idx] = dv;
  ref_def_nh[idx] = dv ? dnh : 0;
  if (vrf_mem[idx].root_valid) fail("flush left a root");
  check_table(vrf, af);
endtask

// Wait until the engine, its walk, the allocator and the deferred list are idle.
task automatic wait_quiet();
  int unsigned n = 0;
  bit idle;
  do begin
    @(negedge clk);
    idle = !upd_busy && dfl_list.size() == 0;
    for (int p = 0; p < NUM_LPM_POOLS; p++) idle &= !alloc_busy[p];
    n++;
  end while (!idle && n < 2000000);
  if (!idle) fail("engine never went idle");
  repeat (4) @(negedge clk);
endtask

task automatic quiet_and_account();
  wait_quiet();
  exec_account();
endtask

function automatic void fill_pool(int unsigned p);
  for (int unsigned w = 0; w < pool_depth(p); w++) begin
    if (owner[p][w] == OWN_FREE) block_take(p, w, 0, OWN_FILL);
  end
endfunction

function automatic void unfill_pool(int unsigned p);
  for (int unsigned w = 0; w < pool_depth(p); w++) begin
    if (owner[p][w] == OWN_FILL) block_free(p, w, 0);
  end
endfunction

// Address of the node at `level` on the path of prefix, or -1.
function automatic int path_addr(int unsigned vrf, bit af, logic [63:0] prefix, int unsigned level);
  ilx_vrf_entry_t e = vrf_mem[{vrf[VRF_W-1:0], af}];
  int unsigned a;
  if (!e.root_valid) return -1;
  a = e.root_ptr;
  for (int unsigned k = 0; k < level; k++) begin
    ilx_node_t n = node_mem[k][a];
    logic [5:0] c = chunk_of(prefix, k);
    if (!n.ext_bitmap[c]) return -1;
    a = n.child_base | NODE_PTR_W'(popcount({64'b0, n.ext_bitmap & ((64'(1) << c) - 1)}));
  end
  return int'(a);
endfunction

// Mark blocks the flush is expected to leave allocated.
function automatic void mark_leaked(ref blk_t blocks[$]);
  foreach (blocks[b]) begin
    if (owner[blocks[b].pool][blocks[b].base] != OWN_DUT ||
        blk_order[blocks[b].pool][blocks[b].base] != byte'(blocks[b].order)) begin
      fail($sformatf(
           "block expected to stay allocated was freed: pool %0d base %0d",
           blocks[b].pool,
           blocks[b].base
           ));
    end
    for (int unsigned w = blocks[b].base; w < blocks[b].base + (1 << blocks[b].order); w++) begin
      owner[blocks[b].pool][w] = OWN_LEAKED;
    end
  end
endfunction

function automatic logic [63:0] rand_prefix(bit af);
  logic [63:0] p;
  p = {$urandom(), $urandom()};
  // clustered placement: a few /8 (IPv4) or /32 (IPv6) bases
  if (!af) p[63:56] = 8'(10 + $urandom_range(0, 2));
  else p[63:32] = 32'h2001_0db8 + 32'($urandom_range(0, 1));
  return p;
endfunction

function automatic int unsigned rand_len(bit af);
  int unsigned r = $urandom_range(0, 99);
  if (!af) begin
    if (r < 10) return $urandom_range(1, 32);
    if (r < 40) return 24;
    if (r < 55) return $urandom_range(17, 23);
    if (r < 70) return $urandom_range(9, 16);
    if (r < 80) return 32;
    return $urandom_range(25, 31);
  end
  if (r < 10) return $urandom_range(1, 64);
  if (r < 35) return 48;
  if (r < 55) return 64;
  if (r < 70) return $urandom_range(33, 47);
  return $urandom_range(49, 63);
endfunction

// Random insert/delete mix over a few tables.
task automatic churn(int unsigned n, int unsigned vrf_lo, int unsigned vrf_hi);
  for (int unsigned i = 0; i < n; i++) begin
    int unsigned vrf = $urandom_range(vrf_lo, vrf_hi);
    bit af = $urandom_range(0, 1);
    int unsigned r = $urandom_range(0, 99);
    rkey_t cand[$];
    if (r < 35) begin
      foreach (ref_nh[k]) if (k.vrf == 12'(vrf) && k.af == af) cand.push_back(k);
    end
    if (cand.size() != 0) begin
      rkey_t k = cand[$urandom_range(0, cand.size()-1)];
      del(vrf, af, k.len, k.prefix);
    end else if (r < 40) begin
      del(vrf, af, rand_len(af), rand_prefix(af));  // mostly absent
    end else if (r < 42) begin
      ins(vrf, af, 0, '0, $urandom_range(1, 1000));
    end else begin
      ins(vrf, af, rand_len(af), rand_prefix(af), $urandom_range(1, 1 << 20 - 1));
    end
  end
endtask

// ---------------------------------------------------------------------------

task automatic test_checks();
  ilx_cpl_t c;
  start_test("command checks and prefix masking");
  route_op(OP_ROUTE_INSERT, VRF_COUNT, 0, 8, v4(10, 0, 0, 0), 1, ST_BAD_VRF);
  route_op(OP_ROUTE_DELETE, 4095, 1, 8, '0, 1, ST_BAD_VRF);
  route_op(OP_ROUTE_INSERT, 1, 0, 33, v4(10, 0, 0, 0), 1, ST_BAD_LENGTH);
  route_op(OP_ROUTE_DELETE, 1, 1, 65, '0, 1, ST_BAD_LENGTH);
  route_op(OP_ROUTE_INSERT, 1, 0, 127, '0, 1, ST_BAD_LENGTH);
  route_op(OP_ACL_ALLOC, 1, 0, 8, '0, 1, ST_BAD_COMMAND);
  route_op(OP_NONE, 1, 0, 8, '0, 1, ST_BAD_COMMAND);
  route_op(OP_CONT, 1, 0, 8, '0, 1, ST_BAD_COMMAND);
  // bits past len are ignored
  ins(1, 0, 8, v4(10, 1, 2, 3), 5);
  ins(1, 0, 8, v4(10, 9, 9, 9), 6);
  del(1, 0, 8, v4(10, 200, 0, 0));
  ins(1, 1, 64, 64'h2001_0db8_0000_0001, 7);
  ins(1, 1, 33, 64'h2001_0db8_ffff_ffff, 8);
  del(1, 1, 64, 64'h2001_0db8_0000_0001);
  del(1, 1, 33, 64'h2001_0db8_8000_0000);
  if (vrf_mem[{12'd1, 1'b0}].root_valid || vrf_mem[{12'd1, 1'b1}].root_valid)
    fail("root left behind");
  // flush ignores the length field
  route_cmd(OP_ROUTE_FLUSH, 1, 0, 99, '0, 0, 1'b0, c);
  if (c.status != ST_OK) fail("flush with a length field");
  quiet_and_account();
  end_test();
endtask

task automatic test_default(bit af);
  start_test($sformatf("VRF default (len 0), af %0d", af));
  del(2, af, 0, '0);
  ins(2, af, 0, '0, 7);
  ins(2, af, 0, '0, 8);
  ins(2, af, 16, af ? 64'h2001_0000_0000_0000 : v4(10, 1, 0, 0), 9);
  del(2, af, 0, '0);
  del(2, af, 0, '0);
  del(2, af, 16, af ? 64'h2001_0000_0000_0000 : v4(10, 1, 0, 0));
  if (vrf_mem[{12'd2, af}].root_valid) fail("root left after the last delete");
  ins(2, af, 0, '0, 11);
  // the last route under a default: the root goes, the default stays (checked at accounting)
  ins(2, af, 16, af ? 64'h2001_0000_0000_0000 : v4(10, 1, 0, 0), 12);
  del(2, af, 16, af ? 64'h2001_0000_0000_0000 : v4(10, 1, 0, 0));
  if (vrf_mem[{12'd2, af}].root_valid) fail("root left after the last delete under a default");
  quiet_and_account();
  end_test();
endtask

// Every level, replacements, then deletes down to an empty VRF.
task automatic test_levels(bit af);
  rkey_t       keys                   [$];
  int unsigned max_len = af ? 64 : 32;
  start_test($sformatf("all levels, replace, collapse to empty VRF, af %0d", af));
  for (int unsigned len = 1; len <= max_len; len++) begin
    logic [63:0] p = af ? 64'h2001_0db8_85a3_1234 : v4(172, 16, 254, 3);
    ins(3, af, len, p, len);
    keys.push_back(mk_key(3, af, len, p));
    // a sibling branch every few lengths
    if (len % 5 == 0) begin
      p[63-len+1] = ~p[63-len+1];
      ins(3, af, len, p, 1000 + len);
      keys.push_back(mk_key(3, af, len, p));
    end
  end
  for (int i = 0; i < 8; i++) begin
    rkey_t k = keys[$urandom_range(0, keys.size()-1)];
    ins(3, af, k.len, k.prefix, 50000 + i);
  end
  keys.shuffle();
  foreach (keys[i]) del(3, af, keys[i].len, keys[i].prefix);
  if (vrf_mem[{12'd3, af}].root_valid) fail("root left after the last delete");
  quiet_and_account();
  end_test();
endtask

// A child array grown to 64 nodes and a result array to 126 entries (32 words).
task automatic test_grow(bit af);
  rkey_t keys[$];
  int    order[$];
  logic [63:0] base = af ? 64'h2001_0db8_0000_0000 : '0;
  int unsigned lvl = af ? 8 : 0;  // node whose arrays grow
  start_test($sformatf("growth to 64 children and 126 entries, af %0d", af));
  for (int c = 0; c < 64; c++) order.push_back(c);
  order.shuffle();
  foreach (order[i]) begin
    logic [69:0] p70 = {base, 6'b0};
    logic [63:0] p;
    p70 = p70 | (70'(order[i]) << (64 - 6 * lvl));
    p = p70[69:6];
    p[63-6*(lvl+1)] = $urandom_range(0, 1);  // one bit into the next level
    ins(4, af, 6 * lvl + 7, p, 100 + i);
    keys.push_back(mk_key(4, af, 6 * lvl + 7, p));
  end
  for (int j = 1; j <= 6; j++) begin
    for (int r = 0; r < (1 << j); r++) begin
      logic [69:0] p70 = {base, 6'b0};
      logic [63:0] p;
      p70 = p70 | (70'(r << (6 - j)) << (64 - 6 * lvl));
      p   = p70[69:6];
      ins(4, af, 6 * lvl + j, p, 2000 + j * 64 + r);
      keys.push_back(mk_key(4, af, 6 * lvl + j, p));
    end
  end
  if (af) begin
    // level 10 holds /61../64 only: 30 entries
    for (int j = 1; j <= 4; j++) begin
      for (int r = 0; r < (1 << j); r++) begin
        logic [63:0] p = 64'h2001_0db8_0000_0fc0 | 64'(r << (4 - j));
        ins(4, af, 60 + j, p, 3000 + j * 16 + r);
        keys.push_back(mk_key(4, af, 60 + j, p));
      end
    end
  end
  keys.shuffle();
  foreach (keys[i]) del(4, af, keys[i].len, keys[i].prefix);
  if (vrf_mem[{12'd4, af}].root_valid) fail("root left after the last delete");
  quiet_and_account();
  end_test();
endtask

task automatic test_churn();
  start_test("random churn, random slot gaps, epoch moves by others");
  slot_mode = 2;
  free_pct = 30;
  flip_pct = 5;
  drain_max = 60;
  cpl_ready_pct = 60;
  churn(500, 5, 7);
  quiet_and_account();
  slot_mode = 0;
  flip_pct = 0;
  cpl_ready_pct = 80;
  end_test();
endtask

// Command time with one update slot in 64 (saturating lookups).
task automatic test_timing();
  longint unsigned sum = 0;
  longint unsigned worst = 0;
  int unsigned n = 0;
  start_test("route command time at one slot in 64");
  // preload in dense slots: a root with 63 children and some churned tables
  for (int c = 0; c < 63; c++) ins(20, 0, 7, {6'(c), 58'b0}, c + 1);
  churn(150, 21, 22);
  slot_mode  = 1;
  slot_ratio = 64;
  for (int i = 0; i < 60; i++) begin
    churn(1, 21, 22);
    sum += last_cycles;
    n++;
    if (last_cycles > worst) worst = last_cycles;
  end
  ins(20, 0, 7, {6'd63, 58'b0}, 64);  // 63 -> 64 children: the largest copy
  if (last_cycles > worst) worst = last_cycles;
  $display(
      "route command cycles at 1/64: mean %0d over %0d churn commands, worst %0d (64-node growth %0d)",
      sum / n, n, worst, last_cycles);
  if (sum / n > 4000) fail("mean route command time above 4,000 cycles");
  if (worst > 40000) fail("worst route command time above 40,000 cycles");
  slot_mode = 0;
  quiet_and_account();
  end_test();
endtask

task automatic test_oom();
  start_test("out of memory aborts, blocks returned, nothing changed");
  ins(8, 0, 24, v4(10, 0, 0, 0), 1);
  ins(8, 1, 48, 64'h2001_0db8_0001_0000, 2);
  wait_quiet();
  fill_pool(POOL_RESULT);
  route_op(OP_ROUTE_INSERT, 8, 0, 24, v4(10, 0, 1, 0), 3, ST_OUT_OF_MEMORY);  // result array 1 -> 2
  route_op(OP_ROUTE_INSERT, 8, 0, 24, v4(10, 0, 0, 0), 4, ST_OUT_OF_MEMORY);  // replace copies too
  route_op(OP_ROUTE_INSERT, 8, 1, 64, 64'h2001_0db8_0001_0000, 5, ST_OUT_OF_MEMORY);  // chain
  unfill_pool(POOL_RESULT);
  // one pool of a chain fails while the others succeed
  fill_pool(5);
  route_op(OP_ROUTE_INSERT, 8, 0, 32, v4(10, 0, 0, 77), 6, ST_OUT_OF_MEMORY);
  unfill_pool(5);
  fill_pool(9);
  route_op(OP_ROUTE_INSERT, 8, 1, 64, 64'h2001_0db8_0001_0000, 7, ST_OUT_OF_MEMORY);
  wait_quiet();
  exec_account();
  unfill_pool(9);
  fill_pool(0);
  route_op(OP_ROUTE_INSERT, 9, 0, 8, v4(10, 0, 0, 0), 8, ST_OUT_OF_MEMORY);  // no root block
  unfill_pool(0);
  ins(8, 0, 24, v4(10, 0, 1, 0), 3);
  ins(8, 0, 32, v4(10, 0, 0, 77), 6);
  ins(8, 1, 64, 64'h2001_0db8_0001_0000, 7);
  quiet_and_account();
  end_test();
endtask

// An insert that repeats a route's next hop (or the default's) is REPLACED and
// changes nothing: no allocation, no bank or visible write, nothing queued, the
// epoch stays; also with the result bank full. A real change after it works.
task automatic test_same_nh(bit af);
  logic [63:0] base = af ? 64'h2001_0000_0000_0000 : v4(10, 2, 0, 0);
  logic [63:0] p0 = base;
  logic [63:0] p1 = base | 64'(1) << 40;  // entry 2 (after the /20 and p0): word 0, lane 2
  logic [63:0] p2 = base | 64'(2) << 40;
  int unsigned idx = {12'd40, af};
  int unsigned vis0;
  int unsigned rb;
  int a;
  start_test($sformatf("insert of the same next hop changes nothing, af %0d", af));
  ins(40, af, 24, p0, 5);
  ins(40, af, 24, p1, 6);
  ins(40, af, 20, base, 7);
  ins(40, af, 0, '0, 9);
  if (af) ins(40, af, 64, 64'h2001_0000_0000_00ff, 3);
  vis0 = vis_writes;
  ins(40, af, 24, p1, 6);
  ins(40, af, 20, base, 7);
  ins(40, af, 0, '0, 9);
  if (af) ins(40, af, 64, 64'h2001_0000_0000_00ff, 3);
  if (vis_writes != vis0) fail("a same next hop insert made a visible write");
  // result bank full: still REPLACED, a new next hop is OUT_OF_MEMORY
  wait_quiet();
  fill_pool(POOL_RESULT);
  ins(40, af, 24, p0, 5);
  ins(40, af, 0, '0, 9);
  route_op(OP_ROUTE_INSERT, 40, af, 24, p0, 55, ST_OUT_OF_MEMORY);
  unfill_pool(POOL_RESULT);
  // correctable result word: decided on the corrected lane, left as it was
  a  = path_addr(40, af, p1, 3);
  rb = node_mem[3][a].result_base;
  res_bad[rb] = 1;
  ins(40, af, 24, p1, 6);
  if (res_bad[rb] != 1) fail("same next hop rewrote the result word");
  // uncorrectable: ECC_ERROR before any allocation, also where the bad word's lane
  // reads as the same next hop (the model garbles lanes 0 and 3 only)
  res_bad[rb] = 2;
  route_op(OP_ROUTE_INSERT, 40, af, 24, p1, 6, ST_ECC_ERROR);
  if (cmd_allocs != 0) fail("unreadable replaced word: allocation asked for");
  route_op(OP_ROUTE_INSERT, 40, af, 24, p0, 77, ST_ECC_ERROR);
  if (cmd_allocs != 0) fail("unreadable replaced word: allocation asked for");
  res_bad[rb] = 0;
  // correctable VRF entry: same default changes nothing
  vrf_bad[idx] = 1;
  ins(40, af, 0, '0, 9);
  if (vrf_bad[idx] != 1) fail("same default rewrote the VRF entry");
  vrf_bad[idx] = 0;
  // real changes after it
  ins(40, af, 24, p1, 66);
  ins(40, af, 0, '0, 10);
  ins(40, af, 24, p2, 8);
  del(40, af, 24, p0);
  ins(40, af, 24, p0, 5);
  // the default's next hop of an absent default is no match
  del(40, af, 0, '0);
  ins(40, af, 0, '0, 0);
  del(40, af, 0, '0);
  ins(40, af, 0, '0, 0);
  quiet_and_account();
  end_test();
endtask

// Random inserts that repeat next hops, between real changes, with slot gaps
// and the epoch moved by others.
task automatic test_same_nh_churn();
  int unsigned same_at_start = same_nh_cmds;
  start_test("random churn with repeated next hops");
  slot_mode = 2;
  free_pct = 30;
  flip_pct = 5;
  cpl_ready_pct = 60;
  for (int i = 0; i < 300; i++) begin
    int unsigned vrf = $urandom_range(41, 42);
    bit af = $urandom_range(0, 1);
    int unsigned r = $urandom_range(0, 99);
    int unsigned didx = {vrf[VRF_W-1:0], af};
    rkey_t cand[$];
    foreach (ref_nh[k]) if (k.vrf == 12'(vrf) && k.af == af) cand.push_back(k);
    if (r < 40 && cand.size() != 0) begin
      rkey_t k = cand[$urandom_range(0, cand.size()-1)];
      ins(vrf, af, k.len, k.prefix, ref_nh[k]);
    end else if (r < 45) begin
      ins(vrf, af, 0, '0, ref_def_valid[didx] ? ref_def_nh[didx] : $urandom_range(1, 3));
    end else if (r < 60 && cand.size() != 0) begin
      rkey_t k = cand[$urandom_range(0, cand.size()-1)];
      ins(vrf, af, k.len, k.prefix, $urandom_range(1, 1000));
    end else if (r < 75 && cand.size() != 0) begin
      rkey_t k = cand[$urandom_range(0, cand.size()-1)];
      del(vrf, af, k.len, k.prefix);
    end else begin
      ins(vrf, af, rand_len(af), rand_prefix(af), $urandom_range(1, 1000));
    end
  end
  slot_mode = 0;
  flip_pct = 0;
  cpl_ready_pct = 80;
  quiet_and_account();
  $display("same next hop inserts: %0d", same_nh_cmds - same_at_start);
  if (same_nh_cmds - same_at_start < 50) fail("too few same next hop inserts: case not set up");
  end_test();
endtask

task automatic test_scratch();
  int unsigned writes0;
  start_test("deletes on a full bank build in scratch");
  ins(9, 0, 24, v4(10, 0, 0, 0), 1);
  ins(9, 0, 24, v4(10, 0, 1, 0), 2);
  ins(9, 0, 24, v4(10, 0, 2, 0), 3);
  ins(9, 0, 24, v4(10, 0, 3, 0), 4);
  ins(9, 0, 24, v4(10, 0, 4, 0), 5);
  ins(9, 0, 8, v4(10, 0, 0, 0), 6);
  ins(9, 0, 8, v4(20, 0, 0, 0), 7);
  ins(9, 0, 8, v4(30, 0, 0, 0), 8);
  ins(9, 1, 20, 64'h2001_0000_0000_0000, 9);
  ins(9, 1, 20, 64'h2002_0000_0000_0000, 10);
  ins(9, 1, 20, 64'h3000_0000_0000_0000, 11);
  wait_quiet();
  // Result bank full: 5 entries (2 words) -> 4 (1 word). Long drains keep the
  // scratch block busy after each move, so the next delete, finding the bank
  // full again, waits for it.
  drain_min = 300;
  drain_max = 600;
  fill_pool(POOL_RESULT);
  writes0 = scratch_writes;
  del(9, 0, 24, v4(10, 0, 1, 0));
  if (scratch_writes == writes0) fail("delete on a full result bank did not use scratch");
  fill_pool(POOL_RESULT);
  writes0 = scratch_writes;
  del(9, 0, 24, v4(10, 0, 3, 0));
  if (scratch_writes == writes0) fail("second delete did not use scratch");
  fill_pool(POOL_RESULT);
  del(9, 0, 24, v4(10, 0, 4, 0));
  drain_min = 0;
  drain_max = 40;
  unfill_pool(POOL_RESULT);
  // node bank 1 full: collapse shrinks the root's child array 3 -> 2
  wait_quiet();
  fill_pool(1);
  writes0 = scratch_writes;
  del(9, 0, 8, v4(20, 0, 0, 0));
  if (scratch_writes == writes0) fail("collapse on a full node bank did not use scratch");
  unfill_pool(1);
  // IPv6: node bank 3 (level of /20 is 3) full
  wait_quiet();
  fill_pool(3);
  fill_pool(2);
  fill_pool(1);
  writes0 = scratch_writes;
  del(9, 1, 20, 64'h2002_0000_0000_0000);
  del(9, 1, 20, 64'h3000_0000_0000_0000);
  if (scratch_writes == writes0) fail("IPv6 delete on full banks did not use scratch");
  unfill_pool(1);
  unfill_pool(2);
  unfill_pool(3);
  quiet_and_account();
  end_test();
endtask

task automatic test_ecc();
  int a;
  start_test("uncorrectable words abort with ECC_ERROR, correctable ones are copied clean");
  // path node
  ins(11, 0, 24, v4(10, 0, 0, 0), 1);
  ins(11, 0, 30, v4(10, 0, 0, 0), 2);
  a = path_addr(11, 0, v4(10, 0, 0, 0), 1);
  node_bad[1][a] = 2;
  route_op(OP_ROUTE_INSERT, 11, 0, 25, v4(10, 0, 0, 128), 3, ST_ECC_ERROR);
  route_op(OP_ROUTE_DELETE, 11, 0, 24, v4(10, 0, 0, 0), 0, ST_ECC_ERROR);
  // result array being copied
  for (int i = 0; i < 8; i++) ins(12, 0, 24, v4(10, 0, 8'(i), 0), 10 + i);
  a = path_addr(12, 0, v4(10, 0, 0, 0), 3);
  res_bad[node_mem[3][a].result_base|17'd1] = 2;
  route_op(OP_ROUTE_INSERT, 12, 0, 24, v4(10, 0, 9, 0), 20, ST_ECC_ERROR);
  route_op(OP_ROUTE_DELETE, 12, 0, 24, v4(10, 0, 2, 0), 0, ST_ECC_ERROR);
  route_op(OP_ROUTE_INSERT, 12, 0, 24, v4(10, 0, 2, 0), 21, ST_ECC_ERROR);  // replace copies
  // correctable words are corrected and rewritten clean
  res_bad[node_mem[3][a].result_base|17'd1] = 1;
  ins(12, 0, 24, v4(10, 0, 9, 0), 22);
  a = path_addr(12, 0, v4(10, 0, 0, 0), 3);
  for (int w = 0; w < 3; w++)
    if (res_bad[node_mem[3][a].result_base|17'(w)] != 0) fail("copy not clean");
  // child array being copied
  ins(13, 0, 8, v4(10, 0, 0, 0), 30);
  ins(13, 0, 8, v4(20, 0, 0, 0), 31);
  ins(13, 0, 8, v4(30, 0, 0, 0), 32);
  a = path_addr(13, 0, v4(20, 0, 0, 0), 1);
  node_bad[1][a] = 2;
  route_op(OP_ROUTE_INSERT, 13, 0, 8, v4(40, 0, 0, 0), 33, ST_ECC_ERROR);
  route_op(OP_ROUTE_DELETE, 13, 0, 8, v4(30, 0, 0, 0), 0, ST_ECC_ERROR);  // collapse copies
  a = path_addr(13, 0, v4(10, 0, 0, 0), 1);
  node_bad[1][a] = 1;
  route_op(OP_ROUTE_INSERT, 13, 0, 8, v4(40, 0, 0, 0), 33, ST_ECC_ERROR);  // still the bad one
  // VRF entry
  ins(14, 1, 48, 64'h2001_0db8_0001_0000, 40);
  ins(14, 1, 64, 64'h2001_0db8_0001_0001, 41);
  vrf_bad[{12'd14, 1'b1}] = 2;
  route_op(OP_ROUTE_INSERT, 14, 1, 56, 64'h2001_0db8_0001_0000, 42, ST_ECC_ERROR);
  route_op(OP_ROUTE_DELETE, 14, 1, 48, 64'h2001_0db8_0001_0000, 0, ST_ECC_ERROR);
  route_op(OP_ROUTE_INSERT, 14, 1, 0, '0, 43, ST_ECC_ERROR);
  // IPv6 path node at level 7, correctable on the probe path
  ins(15, 1, 64, 64'h2001_0db8_aaaa_bbbb, 50);
  a = path_addr(15, 1, 64'h2001_0db8_aaaa_bbbb, 7);
  node_bad[7][a] = 1;
  ins(15, 1, 63, 64'h2001_0db8_aaaa_bbba, 51);
  node_bad[7][a] = 2;
  route_op(OP_ROUTE_DELETE, 15, 1, 64, 64'h2001_0db8_aaaa_bbbb, 0, ST_ECC_ERROR);
  wait_quiet();
  exec_account();
  end_test();
endtask

// Flushes, clean and over unreadable words (uses the tables broken above).
task automatic test_flush();
  blk_t leak[$];
  int   a;
  start_test("flush: walk frees what it can read, skips what it cannot");
  // clean table; long drains: the walk must not free before older keys are gone
  for (int i = 0; i < 40; i++) ins(16, 1, rand_len(1), rand_prefix(1), i + 1);
  drain_min = 200;
  drain_max = 400;
  flush(16, 1, 1'b1, 99);
  quiet_and_account();
  drain_min = 0;
  drain_max = 40;
  // table with an unreadable level-1 node: its subtree stays allocated
  a = path_addr(11, 0, v4(10, 0, 0, 0), 1);
  exec_walk_from(11, 0, 1, a);
  leak = walk_blocks;
  flush(11, 0, 1'b0, 0);
  wait_quiet();
  mark_leaked(leak);
  exec_account();
  // unreadable result words do not stop the walk
  flush(12, 0, 1'b1, 5);
  wait_quiet();
  exec_account();
  // sibling node unreadable: only its own arrays stay
  a = path_addr(13, 0, v4(20, 0, 0, 0), 1);
  exec_walk_from(13, 0, 1, a);
  leak = walk_blocks;
  flush(13, 0, 1'b0, 0);
  wait_quiet();
  mark_leaked(leak);
  exec_account();
  // unreadable VRF entry: the whole trie stays
  exec_walk_table(14, 1);
  leak = walk_blocks;
  flush(14, 1, 1'b1, 77);
  wait_quiet();
  mark_leaked(leak);
  exec_account();
  // IPv6 node at level 7 unreadable: the arrays below it stay
  a = path_addr(15, 1, 64'h2001_0db8_aaaa_bbbb, 7);
  exec_walk_from(15, 1, 7, a);
  leak = walk_blocks;
  flush(15, 1, 1'b0, 0);
  wait_quiet();
  mark_leaked(leak);
  exec_account();
  // empty table
  flush(17, 0, 1'b0, 0);
  quiet_and_account();
  end_test();
endtask

// Background walk: later commands run beside it, a second flush waits for it.
task automatic test_flush_background();
  bit walked_beside = 1'b0;
  start_test("flush walk in the background; a second flush waits");
  for (int i = 0; i < 60; i++) ins(18, 0, rand_len(0), rand_prefix(0), i + 1);
  for (int i = 0; i < 20; i++) ins(19, 0, rand_len(0), rand_prefix(0), i + 1);
  wait_quiet();
  slot_mode  = 1;
  slot_ratio = 16;
  flush(18, 0, 1'b0, 0);
  if (!u_dut.walk_busy) fail("walk not running after the flush completed");
  ins(23, 1, 48, 64'h2001_0db8_0005_0000, 5);
  if (u_dut.walk_busy) walked_beside = 1'b1;
  if (!walked_beside) fail("insert did not complete beside the walk");
  flush(19, 0, 1'b0, 0);
  slot_mode = 0;
  quiet_and_account();
  end_test();
endtask

// Scratch corners: the move-out allocation retried after early OOMs; a
// scratch word that goes bad before the move-out (the delete stands, that
// scratch is retired until the array in it is superseded or flushed).
task automatic test_scratch_corners();
  int unsigned oom0;
  int unsigned writes0;
  start_test("scratch corners: early OOM retry, scratch word lost before the move");
  // vrf 25 and 27: a level-3 node with two /24 entries and a child (a /30)
  for (int v = 25; v <= 27; v += 2) begin
    ins(v, 0, 24, v4(10, 0, 0, 0), 1);
    ins(v, 0, 24, v4(10, 0, 1, 0), 2);
    ins(v, 0, 30, v4(10, 0, 0, 4), 3);
  end
  for (int i = 0; i < 6; i++) ins(26, 0, 24, v4(10, 0, 8'(i), 0), 1 + i);
  wait_quiet();
  // the allocator answers OOM at once and releases deferred blocks late
  alloc_no_wait = 1'b1;
  dfl_hold = 80;
  fill_pool(POOL_RESULT);
  oom0 = allocs_oom;
  del(26, 0, 24, v4(10, 0, 5, 0));  // 6 -> 5 entries, 2 words
  if (allocs_oom < oom0 + 2) fail("the move out of scratch was not retried");
  alloc_no_wait = 1'b0;
  dfl_hold = 0;
  unfill_pool(POOL_RESULT);
  wait_quiet();
  // the word written to scratch goes bad: the move-out cannot copy it
  fill_pool(POOL_RESULT);
  corrupt_scratch_pool = POOL_RESULT;
  scratch_in_use[POOL_RESULT] = 1'b1;
  del(25, 0, 24, v4(10, 0, 1, 0));  // 2 -> 1 entry
  fill_pool(POOL_RESULT);
  route_op(OP_ROUTE_DELETE, 26, 0, 24, v4(10, 0, 0, 0), 0, ST_OUT_OF_MEMORY);  // scratch retired
  unfill_pool(POOL_RESULT);
  quiet_and_account();
  // the last entry goes: the array in scratch is superseded unread, scratch is back
  del(25, 0, 24, v4(10, 0, 0, 0));
  scratch_in_use[POOL_RESULT] = 1'b0;
  wait_quiet();
  fill_pool(POOL_RESULT);
  writes0 = scratch_writes;
  del(26, 0, 24, v4(10, 0, 0, 0));  // 5 -> 4 entries, 2 words -> 1
  if (scratch_writes == writes0) fail("scratch not back after its array was superseded");
  unfill_pool(POOL_RESULT);
  wait_quiet();
  // again, then the flush walk meets the array in scratch
  fill_pool(POOL_RESULT);
  corrupt_scratch_pool = POOL_RESULT;
  scratch_in_use[POOL_RESULT] = 1'b1;
  del(27, 0, 24, v4(10, 0, 1, 0));
  unfill_pool(POOL_RESULT);
  flush(27, 0, 1'b0, 0);
  wait_quiet();
  scratch_in_use[POOL_RESULT] = 1'b0;
  exec_account();
  fill_pool(POOL_RESULT);
  writes0 = scratch_writes;
  del(26, 0, 24, v4(10, 0, 2, 0));  // 4 -> 3 entries, 1 word
  if (scratch_writes == writes0) fail("scratch not back after the flush walk");
  unfill_pool(POOL_RESULT);
  quiet_and_account();
  end_test();
endtask

// Deferred list nearly full (releases held back): the visible write waits
// until the list has room for every block the command supersedes.
task automatic test_dfl_room();
  start_test("deferred-free room checked before the visible write");
  dfl_hold = 3000;
  for (int i = 0; i < 24; i++) ins(28, 1, 64, 64'h2001_0db8_0000_0000 | 64'(i << 20), i + 1);
  for (int i = 0; i < 24; i++) del(28, 1, 64, 64'h2001_0db8_0000_0000 | 64'(i << 20));
  dfl_hold = 0;
  if (dfl_room_waits == 0) fail("the engine never had to wait for deferred-list room");
  quiet_and_account();
  end_test();
endtask

// Reset in the middle of a command: the engine comes back idle.
task automatic test_reset();
  start_test("reset during a command");
  slot_mode  = 1;
  slot_ratio = 64;
  @(negedge clk);
  cmd = '0;
  cmd.opcode = OP_ROUTE_INSERT;
  cmd.vrf = 12'd20;
  cmd.len = 7'd24;
  cmd.prefix = v4(99, 0, 0, 0);
  cmd.next_hop = 20'd5;
  cmd_ctx_cur = {12'd20, 1'b0};
  cmd_valid = 1'b1;
  while (!cmd_ready) @(negedge clk);
  @(negedge clk);
  cmd_valid = 1'b0;
  repeat (700) @(negedge clk);
  rst_n = 1'b0;
  repeat (3) @(negedge clk);
  if (vis_req || dfl_valid || probe_valid || cpl_valid) fail("requests during reset");
  for (int k = 0; k < LEVELS; k++) if (node_req[k].valid) fail("node request during reset");
  models_init();
  ref_nh.delete();
  for (int i = 0; i < VRF_ENTRIES; i++) begin
    ref_def_valid[i] = 0;
    ref_def_nh[i] = 0;
  end
  rst_n = 1'b1;
  slot_mode = 0;
  repeat (5) @(negedge clk);
  if (upd_busy) fail("busy after reset");
  ins(20, 0, 24, v4(99, 0, 0, 0), 5);
  ins(20, 1, 64, 64'h2001_0db8_0000_0001, 6);
  del(20, 0, 24, v4(99, 0, 0, 0));
  quiet_and_account();
  end_test();
endtask


// Plan review, S1: a later delete must not rewrite scratch while a key older
// than the move-out epoch is in flight. Result bank full, two level-0 deletes
// back to back, idle slots; one key enters after the first delete's visible
// write (it reads the root pointing into scratch) and outlives the move-out.
task automatic test_scratch_reuse();
  longint unsigned move_cyc;
  int unsigned writes0;
  start_test("scratch reuse: a later delete waits for keys older than the move-out");
  for (int i = 1; i <= 5; i++) ins(36, 0, 6, v4(8'(4 * i), 0, 0, 0), i);  // 5 entries, 2 words
  for (int i = 1; i <= 9; i++) ins(37, 0, 6, v4(8'(4 * i), 0, 0, 0), 10 + i);  // 9 entries, 3 words
  wait_quiet();
  slot_mode = 0;
  drain_min = 0;
  drain_max = 0;
  key_life  = 1500;
  key_arm   = 1'b1;
  fill_pool(POOL_RESULT);
  first_scratch_cyc = 0;
  writes0 = scratch_writes;
  fork
    del(36, 0, 6, v4(8'(4 * 3), 0, 0, 0));  // 2 words -> 1: built in scratch, moved out
  join
  move_cyc = cyc;
  if (scratch_writes == writes0) fail("first delete did not build in scratch");
  if (!key_active) fail("the old key retired before the move-out: case not set up");
  if (!u_dut.scratch_busy[POOL_RESULT]) fail("scratch not marked busy after the move-out");
  first_scratch_cyc = 0;
  writes0 = scratch_writes;
  del(37, 0, 6, v4(8'(4 * 5), 0, 0, 0));  // 3 words -> 2: no 2-word block left, scratch again
  if (scratch_writes == writes0) fail("second delete did not build in scratch");
  else if (first_scratch_cyc <= key_retire_cyc)
    fail($sformatf(
         "second delete wrote scratch at cycle %0d, old key in flight until %0d",
         first_scratch_cyc,
         key_retire_cyc
         ));
  $display(
      "scratch reuse: move-out done by cycle %0d, old key retired at %0d, next scratch write at %0d",
      move_cyc, key_retire_cyc, first_scratch_cyc);
  unfill_pool(POOL_RESULT);
  drain_min = 0;
  drain_max = 40;
  quiet_and_account();
  end_test();
endtask

// Blocks a reclaim is expected to claim: every array a readable trie reaches,
// nothing below an unreadable VRF entry or node word, nothing in scratch.
int unsigned exp_claim[int unsigned];  // (pool << 20 | base) -> order

function automatic void expect_claims();
  exp_claim.delete();
  for (int unsigned i = 0; i < VRF_ENTRIES; i++) begin
    int unsigned stack_level[$];
    int unsigned stack_addr[$];
    bit af = i[0];
    int unsigned max_level = af ? LEVELS - 1 : V4_LEVELS - 1;
    if (vrf_bad[i] == 2 || !vrf_mem[i].root_valid) continue;
    exp_claim[vrf_mem[i].root_ptr] = 0;
    stack_level.push_back(0);
    stack_addr.push_back(vrf_mem[i].root_ptr);
    while (stack_level.size() != 0) begin
      int unsigned lv = stack_level.pop_back();
      int unsigned a = stack_addr.pop_back();
      ilx_node_t   n = node_mem[lv][a];
      int unsigned m = popcount({2'b0, n.int_bitmap});
      int unsigned kids = popcount({64'b0, n.ext_bitmap});
      if (node_bad[lv][a] == 2) continue;
      if (m != 0 && !in_scratch(POOL_RESULT, n.result_base))
        exp_claim[(POOL_RESULT<<20)|n.result_base] = order_of_entries(m);
      if (kids != 0 && lv < max_level) begin
        if (!in_scratch(lv + 1, n.child_base))
          exp_claim[((lv+1)<<20)|n.child_base] = order_of_nodes(kids);
        for (int unsigned c = 0; c < kids; c++) begin
          stack_level.push_back(lv + 1);
          stack_addr.push_back(n.child_base | c);
        end
      end
    end
  end
endfunction

// One ROUTE_RECLAIM: the claims are exactly the expected blocks, data counts
// the words of those answered OK, and the maps hold exactly those (and scratch).
task automatic reclaim_check(string what);
  ilx_cpl_t c;
  int unsigned seen[int unsigned];
  longint unsigned words_ok = 0;
  expect_claims();
  claims.delete();
  reclaim_vrf_reads = 0;
  route_cmd(OP_ROUTE_RECLAIM, 0, 0, 0, '0, 0, 1'b0, c);
  if (c.status != ST_OK) fail($sformatf("%s: reclaim status %0s", what, c.status.name()));
  if (cmd_vis_seen) fail($sformatf("%s: reclaim made a visible write", what));
  if (c.epoch != epoch_q) fail($sformatf("%s: reclaim epoch %0d, now %0d", what, c.epoch, epoch_q));
  foreach (claims[i]) begin
    int unsigned key = (claims[i].pool << 20) | claims[i].base;
    if (!exp_claim.exists(key) || exp_claim[key] != claims[i].order) begin
      fail($sformatf(
           "%s: unexpected claim pool %0d base %0d order %0d",
           what,
           claims[i].pool,
           claims[i].base,
           claims[i].order
           ));
    end
    if (seen.exists(key))
      fail($sformatf("%s: pool %0d base %0d claimed twice", what, claims[i].pool, claims[i].base));
    seen[key] = 1;
    if (claims[i].status == ALLOC_OK) words_ok += 1 << claims[i].order;
  end
  foreach (exp_claim[key]) begin
    if (!seen.exists(key))
      fail($sformatf("%s: block not claimed: pool %0d base %0d", what, key >> 20, key & 20'hFFFFF));
  end
  if (reclaim_vrf_reads != VRF_ENTRIES)
    fail($sformatf("%s: %0d VRF entries read, expected %0d", what, reclaim_vrf_reads, VRF_ENTRIES));
  if (64'(c.data) != words_ok)
    fail($sformatf("%s: reclaim data %0d, words claimed %0d", what, c.data, words_ok));
  for (int p = 0; p < NUM_LPM_POOLS; p++) begin
    for (int w = 0; w < pool_depth(p); w++) begin
      if (owner[p][w] == OWN_DUT && blk_order[p][w] >= 0 && !exp_claim.exists((p << 20) | w))
        fail($sformatf("%s: pool %0d block %0d allocated, no live trie holds it", what, p, w));
      if (owner[p][w] == OWN_LEAKED || owner[p][w] == OWN_FILL)
        fail($sformatf("%s: pool %0d word %0d not cleared by the rebuild", what, p, w));
    end
  end
  $display("%s: %0d claims, %0d words, %0d VRF reads, %0d cycles", what, claims.size(), c.data,
           reclaim_vrf_reads, last_cycles);
endtask

// Flush orphans (unreadable root node; unreadable words left by test_flush)
// are free after a reclaim started right behind the flush walk.
task automatic test_reclaim_basic();
  blk_t leak[$];
  int unsigned leaked_words = 0;
  int a;
  start_test("reclaim: maps rebuilt from the live tries, flush orphans free again");
  for (int i = 0; i < 30; i++) ins(32, 0, rand_len(0), rand_prefix(0), i + 1);
  ins(32, 0, 16, v4(10, 1, 0, 0), 100);
  wait_quiet();
  exec_walk_table(32, 0);
  for (int i = 1; i < walk_blocks.size(); i++) leak.push_back(walk_blocks[i]);  // all but the root
  a = vrf_mem[{12'd32, 1'b0}].root_ptr;
  node_bad[0][a] = 2;
  for (int p = 0; p < NUM_LPM_POOLS; p++)
    for (int w = 0; w < pool_depth(p); w++) if (owner[p][w] == OWN_LEAKED) leaked_words++;
  if (leaked_words == 0) fail("no orphans left by the flush test: case not set up");
  slot_mode = 2;
  free_pct  = 40;
  drain_min = 100;
  drain_max = 300;
  flush(32, 0, 1'b0, 0);
  reclaim_check("reclaim behind a flush");  // waits for the walk and the deferred list
  foreach (leak[b]) begin
    for (int unsigned w = leak[b].base; w < leak[b].base + (1 << leak[b].order); w++) begin
      if (owner[leak[b].pool][w] != OWN_FREE)
        fail($sformatf("orphan pool %0d word %0d not free after the reclaim", leak[b].pool, w));
    end
  end
  slot_mode = 0;
  drain_min = 0;
  drain_max = 40;
  quiet_and_account();
  churn(60, 5, 7);
  quiet_and_account();
  end_test();
endtask

// Unreadable node word and VRF entry: nothing below them is claimed; the
// tables are then flushed (the flush walk cannot read them either).
task automatic test_reclaim_faults();
  int a;
  start_test("reclaim: unreadable node word and VRF entry skipped");
  for (int i = 0; i < 20; i++) ins(33, 1, rand_len(1), rand_prefix(1), i + 1);
  ins(33, 1, 48, 64'h2001_0db8_0001_0000, 50);
  ins(33, 1, 64, 64'h2001_0db8_0001_0001, 51);
  for (int i = 0; i < 12; i++) ins(34, 0, rand_len(0), rand_prefix(0), i + 1);
  for (int i = 0; i < 8; i++) ins(35, 0, rand_len(0), rand_prefix(0), i + 1);
  wait_quiet();
  a = path_addr(33, 1, 64'h2001_0db8_0001_0000, 2);
  node_bad[2][a] = 2;
  vrf_bad[{12'd34, 1'b0}] = 2;
  vrf_bad[{12'd35, 1'b0}] = 1;  // corrected: walked as usual
  slot_mode = 2;
  free_pct = 30;
  reclaim_check("reclaim with faults");
  slot_mode = 0;
  vrf_bad[{12'd35, 1'b0}] = 0;
  flush(34, 0, 1'b0, 0);
  flush(33, 1, 1'b0, 0);
  quiet_and_account();
  end_test();
endtask

// Claims answered ALLOC_ECC or BAD_BLOCK are skipped, not counted; the
// status stays OK; a clean reclaim afterwards restores the maps.
task automatic test_reclaim_claim_errors();
  ilx_vrf_entry_t e;
  start_test("reclaim: failed claims skipped and not counted");
  ins(38, 0, 24, v4(10, 0, 0, 0), 1);
  ins(38, 0, 24, v4(10, 0, 1, 0), 2);
  ins(38, 0, 8, v4(20, 0, 0, 0), 3);
  wait_quiet();
  e = vrf_mem[{12'd38, 1'b0}];
  claim_fail_pool = POOL_RESULT;
  claim_fail_super = node_mem[0][e.root_ptr].result_base / 64;
  claim_fail_status = ALLOC_ECC;
  reclaim_check("reclaim, result superblock unreadable");
  claim_fail_pool   = 1;
  claim_fail_super  = node_mem[0][e.root_ptr].child_base / 64;
  claim_fail_status = ALLOC_BAD_BLOCK;
  reclaim_check("reclaim, child claim refused");
  claim_fail_pool = -1;
  reclaim_check("reclaim, clean");
  quiet_and_account();
  end_test();
endtask

// Reclaim in one update slot in 64; later commands queue behind it.
task automatic test_reclaim_slots();
  start_test("reclaim at one slot in 64, commands after it");
  slot_mode  = 1;
  slot_ratio = 64;
  reclaim_check("reclaim at 1/64");
  ins(39, 1, 64, 64'h2001_0db8_0000_0001, 6);
  del(39, 1, 64, 64'h2001_0db8_0000_0001);
  slot_mode = 2;
  free_pct  = 50;
  churn(40, 5, 7);
  slot_mode = 0;
  quiet_and_account();
  if (ctx_errors != 0) fail("table context errors seen");
  end_test();
endtask

// ROUTE_RECLAIM reads every VRF entry and writes none visibly. Right behind
// it, a same next hop insert is REPLACED with no write and the epoch unchanged;
// a new route is written with another unit's write moving the epoch while its
// request waits for the grant.
task automatic test_reclaim_then_insert();
  int unsigned same_at_start;
  start_test("reclaim, then a same next hop insert and a new route under an epoch move");
  for (int i = 0; i < 20; i++) ins(44, 0, 8 + i, v4(8'(10 + i), 8'(i), 8'(3 * i), 0), i + 1);
  wait_quiet();
  reclaim_check("reclaim before a same next hop insert");
  same_at_start = same_nh_cmds;
  ins(44, 0, 17, v4(19, 9, 27, 0), 10);
  if (same_nh_cmds != same_at_start + 1) fail("insert behind the reclaim was not a same next hop");
  wait_quiet();
  reclaim_check("reclaim before a new route");
  flips_under_req = 1;
  ins(44, 0, 30, v4(10, 0, 0, 4), 200);
  if (flips_under_req != 0) fail("no epoch move under the insert's request: case not set up");
  flips_under_req = 0;
  quiet_and_account();
  end_test();
endtask

initial begin
  int unsigned seed;
  seed = 1;
  dfl_room_waits = 0;
  void'($value$plusargs("seed=%d", seed));
  void'($urandom(seed));
  rst_n = 1'b0;
  init_done = 1'b0;
  cmd_valid = 1'b0;
  cmd = '0;
  cpl_ready = 1'b0;
  models_init();
  for (int i = 0; i < VRF_ENTRIES; i++) begin
    ref_def_valid[i] = 0;
    ref_def_nh[i] = 0;
  end
  repeat (4) @(negedge clk);
  rst_n = 1'b1;
  repeat (4) @(negedge clk);
  init_done = 1'b1;

  test_checks();
  test_default(0);
  test_default(1);
  test_levels(0);
  test_levels(1);
  test_grow(0);
  test_grow(1);
  test_churn();
  test_timing();
  test_oom();
  test_same_nh(0);
  test_same_nh(1);
  test_same_nh_churn();
  test_scratch();
  test_ecc();
  test_flush();
  test_flush_background();
  test_scratch_corners();
  test_dfl_room();
  test_scratch_reuse();
  test_reclaim_basic();
  test_reclaim_faults();
  test_reclaim_claim_errors();
  test_reclaim_slots();
  test_reclaim_then_insert();
  test_reset();

  $display("visible writes %0d, allocations %0d (%0d out of memory), scratch writes %0d",
           vis_writes, allocs_ok, allocs_oom, scratch_writes);
  $display("deferred list: fullest %0d of %0d, %0d cycles waited for room", dfl_max, DFL_DEPTH,
           dfl_room_waits);
  $display("%0d passed, %0d failed", tests_passed, tests_failed);
  $finish;
end
