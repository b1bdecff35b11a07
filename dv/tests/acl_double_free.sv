// A repeated ACL_FREE of a block whose release is deferred behind a root flip completes
// BAD_BLOCK and changes nothing, and no later ACL_ALLOC hands out a block the host holds
// (Ilex-LPM interface, ACL commands). One case per run, chosen by the test's name.
package acl_double_free_pkg;
  import ilx_pkg::*;
  import ilx_tb_pkg::*;
  import ilx_acl_pkg::*;
  import ilx_acl_tb_pkg::*;

  localparam int unsigned TABLE_A = 4;
  localparam int unsigned TABLE_B = 5;
  localparam int unsigned TABLE_C = 6;
  localparam int unsigned TABLE_SPARE = 7;  // flipped to an empty root to open a new epoch

  // Last cycle a key was accepted under each epoch: how long keys older than a free's epoch
  // can have stayed in flight (logged, not checked).
  class accept_epochs extends ilx_cycle_observer;
    longint unsigned last_accept[longint unsigned];
    virtual function void on_cycle(virtual ilx_tb_if vif);
      if (vif.rst_ni === 1'b1 && vif.key_valid === 1'b1 && vif.key_ready === 1'b1)
        last_accept[longint'(vif.epoch)] = tb_cycle;
    endfunction
    function longint unsigned last_before(longint unsigned epoch);
      longint unsigned t = 0;
      foreach (last_accept[e]) if (e < epoch && last_accept[e] > t) t = last_accept[e];
      return t;
    endfunction
  endclass

  // A free the host sends again: the block is no longer allocated, so BAD_BLOCK.
  class repeat_free;
    ilx_cmd c;
    int unsigned pool;
    int unsigned base;
    int unsigned order;
    string what;
  endclass

  class acl_double_free_test extends ilx_acl_test;
    string scenario;
    accept_epochs accepts;
    ilx_rule_t none[$];
    ilx_cmd firsts[$];  // the host's frees of the case (OK)
    repeat_free repeats[$];
    epoch_t flip_epoch;  // of the case's last flip: the frees make no visible write

    function new(string name, string scenario_i);
      super.new(name);
      scenario   = scenario_i;
      max_cycles = 1_500_000;
    endfunction

    virtual function void configure();
      super.configure();
      env.sink.stall_pct = 0;  // keys offered in every cycle, output ready
      accepts = new();
      env.observers.push_back(accepts);
    endfunction

    function int unsigned pool_rows(int unsigned pool);
      return (pool == ACL_POOL_RULE) ? TB_RULE_ROWS : TB_CUT_DEPTH;
    endfunction

    task take(int unsigned pool, int unsigned order, output int unsigned base);
      ilx_status_e st;
      acl.alloc(pool, order, st, base);
      if (st != ST_OK)
        tb_error($sformatf("ACL_ALLOC pool %0d order %0d: %s, expected OK", pool, order, st.name()
                 ));
    endtask

    task flip(int unsigned table_id, ilx_acl_root_t root, ref ilx_rule_t rules[$],
              output ilx_cmd c);
      acl.flip(table_id, root, rules, c);
    endtask

    task flip_empty(int unsigned table_id, output ilx_cmd c);
      flip(table_id, acl_root(ACL_KIND_EMPTY, 0, ACTION_W'(16'hE000 | table_id)), none, c);
    endtask

    // One rule in every rule bank of `row`, so that the bucket is full.
    task write_bucket(int unsigned row, int unsigned seed, output ilx_rule_t rules[$]);
      make_rules(seed, TB_RULES_PER_BUCKET, rules);
      foreach (rules[b]) acl.write_rule(b, row, rules[b]);
    endtask

    // Keys aimed at `rules` and table `table_id` flipped to a root of `kind` at `row`. No wait
    // here: in Verilator a task that waits starts a random stream of its own, which would
    // shift the random stimulus of its callers.
    task flip_live(int unsigned table_id, ilx_acl_kind_e kind, int unsigned row,
                   ref ilx_rule_t rules[$], output ilx_cmd c);
      acl_keys.aim(table_id, rules);
      flip(table_id, acl_root(kind, row, ACTION_W'(16'hD000 | table_id)), rules, c);
    endtask

    // Table `table_id` live as a leaf root at bucket row `row`.
    task load_leaf(int unsigned table_id, int unsigned row, int unsigned seed);
      ilx_rule_t rules[$];
      ilx_cmd c;
      write_bucket(row, seed, rules);
      acl.wait_writes();
      flip_live(table_id, ACL_KIND_LEAF, row, rules, c);
      acl.wait_cmd(c);
      tb_info($sformatf("table %0d: leaf root at rule row %0d, epoch %0d", table_id, row, c.epoch));
    endtask

    // Table A live as a cut root at cut-bank-0 row `root_row`, splitting sport bit 0 into two
    // leaves (cut bank 1 rows child_base, +1) of bucket `bucket`.
    task load_cut(int unsigned root_row, int unsigned child_base, int unsigned bucket,
                  int unsigned seed);
      ilx_rule_t rules[$];
      ilx_cut_node_t node;
      ilx_cmd c;
      write_bucket(bucket, seed, rules);
      node = '0;
      node.kind = ACL_KIND_LEAF;
      node.child_base = CUT_PTR_W'(bucket);
      acl.write_node(1, child_base, node);
      acl.write_node(1, child_base + 1, node);
      node = '0;
      node.kind = ACL_KIND_CUT;
      node.field_a = ACL_FIELD_SPORT;
      node.lsb_a = 0;
      node.nbits_a = 1;
      node.child_base = CUT_PTR_W'(child_base);
      acl.write_node(0, root_row, node);
      acl.wait_writes();
      flip_live(TABLE_A, ACL_KIND_CUT, root_row, rules, c);
      acl.wait_cmd(c);
      tb_info($sformatf(
              "table %0d: cut root at cut row %0d, leaves at cut bank 1 rows %0d, %0d",
              TABLE_A,
              root_row,
              child_base,
              child_base + 1
              ));
    endtask

    task free_first(int unsigned pool, int unsigned base, int unsigned order);
      ilx_cmd c;
      acl.free(pool, base, order, c);  // the host's record drops the block here
      firsts.push_back(c);
    endtask

    function void free_again(int unsigned pool, int unsigned base, int unsigned order, string what);
      repeat_free r = new();
      r.c = env.host.packet('{free_beat(pool, base, order)}, '{1}, 1);
      r.pool = pool;
      r.base = base;
      r.order = order;
      r.what = what;
      repeats.push_back(r);
    endfunction

    // Completions of the case's frees: the host's OK, every repeat BAD_BLOCK.
    task check_frees(ilx_cmd flip_cmd);
      longint unsigned last_old_key;
      foreach (firsts[i]) begin
        acl.wait_cmd(firsts[i]);
        if (firsts[i].status != ST_OK)
          tb_error($sformatf(
                   "ACL_FREE pool %0d base %0d order %0d: %s, expected OK",
                   firsts[i].beats[0][49:47],
                   firsts[i].beats[0][46:35],
                   firsts[i].beats[0][34:32],
                   firsts[i].status.name()
                   ));
      end
      foreach (repeats[i]) begin
        repeat_free r = repeats[i];
        acl.wait_cmd(r.c);
        tb_info($sformatf(
                "repeat ACL_FREE pool %0d base %0d order %0d (%s): taken cycle %0d, done %0d, %s",
                r.pool,
                r.base,
                r.order,
                r.what,
                r.c.t_first,
                r.c.t_done,
                r.c.status.name()
                ));
        if (r.c.status != ST_BAD_BLOCK)
          tb_error($sformatf(
                   "repeat ACL_FREE pool %0d base %0d order %0d (%s) completed %s, expected BAD_BLOCK: the block was freed already",
                   r.pool,
                   r.base,
                   r.order,
                   r.what,
                   r.c.status.name()
                   ));
      end
      acl.wait_cmd(flip_cmd);
      flip_epoch   = flip_cmd.epoch;
      last_old_key = accepts.last_before(flip_cmd.epoch);
      tb_info($sformatf(
              "flip to epoch %0d done cycle %0d; last key of an older epoch accepted cycle %0d",
              flip_cmd.epoch,
              flip_cmd.t_done,
              last_old_key
              ));
      foreach (firsts[i])
        tb_info($sformatf(
                "ACL_FREE pool %0d base %0d order %0d: taken cycle %0d, done %0d, %s",
                firsts[i].beats[0][49:47],
                firsts[i].beats[0][46:35],
                firsts[i].beats[0][34:32],
                firsts[i].t_first,
                firsts[i].t_done,
                firsts[i].status.name()
                ));
      firsts.delete();
      repeats.delete();
    endtask

    // Once every release is through: no visible write since the case's last flip.
    task check_epoch(string where);
      logic [31:0] e;
      wait_for_quiet();
      env.apb.rd(REG_EPOCH, e);
      if (epoch_t'(e) != flip_epoch)
        tb_error($sformatf(
                 "%s: EPOCH %0d, expected %0d (frees make no visible write)", where, e, flip_epoch
                 ));
    endtask

    // Every row of the pool allocated, largest blocks first, to OUT_OF_MEMORY at order 0: no
    // block may overlap one the host holds (acl.track_blocks), FREE_WORDS must read 0 and the
    // host must hold every row. Then all returned, and FREE_WORDS equal to the host's record.
    task audit_pool(int unsigned pool, string where);
      acl_held_block_t taken[$];
      logic [31:0] fw;
      int unsigned want[NUM_POOLS];
      int unsigned rows = pool_rows(pool);
      for (int order = MAX_ORDER; order >= 0; order--)
        forever begin
          ilx_status_e st;
          int unsigned base;
          acl.alloc(pool, order, st, base);
          if (st != ST_OK) break;
          taken.push_back('{pool: pool, base: base, order: order});
          if (base + (1 << order) > rows)
            tb_error($sformatf(
                     "%s: pool %0d order %0d block at %0d past the pool's %0d rows",
                     where,
                     pool,
                     order,
                     base,
                     rows
                     ));
          if (taken.size() > rows) break;  // more blocks than rows: stop
        end
      wait_for_quiet();
      env.apb.rd(reg_free_words(POOL_CUT0 + pool), fw);
      if (fw != 0)
        tb_error($sformatf(
                 "%s: pool %0d at OUT_OF_MEMORY for order 0: FREE_WORDS = %0d, expected 0",
                 where,
                 pool,
                 fw
                 ));
      if (acl.held_rows[pool] != rows)
        tb_error($sformatf(
                 "%s: pool %0d at OUT_OF_MEMORY for order 0: the host holds %0d of its %0d rows",
                 where,
                 pool,
                 acl.held_rows[pool],
                 rows
                 ));
      tb_info($sformatf("%s: pool %0d filled with %0d blocks", where, pool, taken.size()));
      acl.free_blocks(taken);
      acl_free_prediction(want);
      expect_free_words_acl(want, $sformatf("%s, pool %0d given back", where, pool));
    endtask

    // Output conditions over the frees of the reported case.
    typedef enum {
      OUT_READY,  // result_ready high: keys accepted in every cycle
      OUT_STALLED,  // heavy random backpressure: keys accepted as results leave
      OUT_HELD  // result_ready low: keys stop at the credit limit, none old left in flight
    } out_mode_e;

    // A leaf at row r flipped away and r freed twice in a row; then three order-0 allocations,
    // of which none may be a row the host holds.
    task leaf_case(out_mode_e mode);
      int unsigned r;
      int unsigned bases[3];
      ilx_cmd flip_cmd;
      take(ACL_POOL_RULE, 0, r);
      load_leaf(TABLE_A, r, 31);
      if (mode == OUT_STALLED) begin
        env.sink.stall_pct = 80;
        env.sink.burst_max = 16;
      end
      if (mode == OUT_HELD) env.sink.hold = 1;
      flip_empty(TABLE_A, flip_cmd);
      free_first(ACL_POOL_RULE, r, 0);
      free_again(ACL_POOL_RULE, r, 0, "right behind the first");
      check_frees(flip_cmd);
      foreach (bases[i]) take(ACL_POOL_RULE, 0, bases[i]);  // track_blocks: none may be held
      tb_info($sformatf(
              "order-0 allocations after the frees of row %0d: %0d, %0d, %0d",
              r,
              bases[0],
              bases[1],
              bases[2]
              ));
      env.sink.hold = 0;
      env.sink.stall_pct = 0;
      check_epoch("after the frees");
      audit_pool(ACL_POOL_RULE, "after the frees");
    endtask

    // The repeat sent once the first free's completion is seen (its release still waits for
    // the keys of the old epoch), or once it is released.
    task later_case(bit after_release);
      int unsigned r;
      ilx_cmd flip_cmd;
      take(ACL_POOL_RULE, 0, r);
      load_leaf(TABLE_A, r, 32);
      flip_empty(TABLE_A, flip_cmd);
      free_first(ACL_POOL_RULE, r, 0);
      acl.wait_cmd(firsts[0]);
      if (after_release) begin
        wait_for_quiet();
        free_again(ACL_POOL_RULE, r, 0, "after the first's release");
      end else free_again(ACL_POOL_RULE, r, 0, "at the first's completion");
      check_frees(flip_cmd);
      check_epoch("after the frees");
      audit_pool(ACL_POOL_RULE, "after the frees");
    endtask

    // Another block's free queued between the two frees of r.
    task between_case();
      int unsigned r, s;
      ilx_cmd flip_a, flip_b;
      take(ACL_POOL_RULE, 0, r);
      take(ACL_POOL_RULE, 0, s);
      load_leaf(TABLE_A, r, 33);
      load_leaf(TABLE_B, s, 34);
      flip_empty(TABLE_A, flip_a);
      flip_empty(TABLE_B, flip_b);
      free_first(ACL_POOL_RULE, r, 0);
      free_first(ACL_POOL_RULE, s, 0);
      free_again(ACL_POOL_RULE, r, 0, "behind the free of another row");
      acl.wait_cmd(flip_a);
      check_frees(flip_b);
      check_epoch("after the frees");
      audit_pool(ACL_POOL_RULE, "after the frees");
    endtask

    // A block freed twice in a row right behind a flip of `table_id` to an empty root, so
    // that the first free's release waits for the keys of the old epoch.
    task pair_behind_flip(int unsigned table_id, int unsigned pool, int unsigned base,
                          int unsigned order, string what);
      ilx_cmd flip_cmd;
      flip_empty(table_id, flip_cmd);
      free_first(pool, base, order);
      free_again(pool, base, order, what);
      check_frees(flip_cmd);
    endtask

    // Cut pools and orders above 0: table A a cut root (cut bank 0, order 0) splitting sport
    // bit 0 into two leaves (cut bank 1, order 1) of one bucket; tables B and C leaves inside
    // an order-2 and an order-6 rule block. Each block freed twice behind a flip of its
    // table (of the spare table for the second block of table A).
    task pools_case();
      int unsigned root_row, child_base, bucket, quad, big;
      take(0, 0, root_row);
      take(1, 1, child_base);
      take(ACL_POOL_RULE, 0, bucket);
      take(ACL_POOL_RULE, 2, quad);
      take(ACL_POOL_RULE, 6, big);
      load_cut(root_row, child_base, bucket, 35);
      load_leaf(TABLE_B, quad + 1, 36);
      load_leaf(TABLE_C, big + 63, 37);
      pair_behind_flip(TABLE_A, 0, root_row, 0, "cut bank 0, right behind the first");
      pair_behind_flip(TABLE_SPARE, 1, child_base, 1, "cut bank 1 order 1, right behind the first");
      free_first(ACL_POOL_RULE, bucket, 0);
      pair_behind_flip(TABLE_B, ACL_POOL_RULE, quad, 2, "order 2, right behind the first");
      pair_behind_flip(TABLE_C, ACL_POOL_RULE, big, 6, "order 6, right behind the first");
      check_epoch("after the frees");
      audit_pool(0, "after the frees");
      audit_pool(1, "after the frees");
      audit_pool(ACL_POOL_RULE, "after the frees");
    endtask

    // A compiled tree (blocks in cut pools and the rule pool, of several orders) flipped away,
    // each of its blocks freed twice in a row.
    task tree_case();
      ilx_rule_t rules[$];
      acl_held_block_t old[$];
      bit used[NUM_ACL_POOLS];
      ilx_status_e st;
      ilx_cmd flip_cmd;
      make_rules(37, (TB_RULES_PER_BUCKET >= 8) ? 400 : 200, rules);
      acl_keys.aim(TABLE_A, rules);
      acl.replace(TABLE_A, rules, 16'hD0D0, st, flip_cmd);
      if (st != ST_OK) begin
        tb_error($sformatf("loading table %0d: %s", TABLE_A, st.name()));
        return;
      end
      old = acl.live_blocks[TABLE_A];
      tb_info($sformatf("table %0d: tree of %0d blocks live", TABLE_A, old.size()));
      // The first pair behind the table's flip, each later one behind a flip of the spare
      // table, so that every first free's release is deferred.
      acl.live_blocks.delete(TABLE_A);
      foreach (old[i]) begin
        pair_behind_flip((i == 0) ? TABLE_A : TABLE_SPARE, old[i].pool, old[i].base, old[i].order,
                         "tree block, right behind the first");
        used[old[i].pool] = 1;
      end
      check_epoch("after the frees");
      for (int p = 0; p < int'(NUM_ACL_POOLS); p++)
        if (used[p]) audit_pool(p, "after the frees of the tree");
    endtask

    virtual task run();
      acl.track_blocks = 1;  // an ALLOC overlapping a block the host holds is an error
      case (scenario)
        "ready": leaf_case(OUT_READY);
        "stall": leaf_case(OUT_STALLED);
        "hold": leaf_case(OUT_HELD);
        "after_cpl": later_case(0);
        "released": later_case(1);
        "between": between_case();
        "pools": pools_case();
        "tree": tree_case();
        default: tb_error($sformatf("unknown case %s", scenario));
      endcase
    endtask
  endclass

  acl_double_free_test acl_double_free_inst = new("acl_double_free", "ready");
  acl_double_free_test acl_double_free_stall_inst = new("acl_double_free_stall", "stall");
  acl_double_free_test acl_double_free_hold_inst = new("acl_double_free_hold", "hold");
  acl_double_free_test acl_double_free_after_cpl_inst = new(
      "acl_double_free_after_cpl", "after_cpl"
  );
  acl_double_free_test acl_double_free_released_inst = new("acl_double_free_released", "released");
  acl_double_free_test acl_double_free_between_inst = new("acl_double_free_between", "between");
  acl_double_free_test acl_double_free_pools_inst = new("acl_double_free_pools", "pools");
  acl_double_free_test acl_double_free_tree_inst = new("acl_double_free_tree", "tree");
  acl_double_free_test acl_double_free_rpb4_inst = new("acl_double_free_rpb4", "ready");
endpackage
