// ACL side of the top-level testbench: the host that allocates, stages and flips compiled
// trees through the command port, the ACL result checker, an ACL-aware key generator, and
// the base class of the ACL, ECC, register, command and fit tests.
package ilx_acl_tb_pkg;
  import ilx_pkg::*;
  import ilx_tb_pkg::*;
  import ilx_acl_pkg::*;
  import ilx_ref_acl_pkg::*;

  // ---------------------------------------------------------------------------
  // ECC log registers (Ilex-LPM interface, Registers): a corrected (CE) and an
  // uncorrectable (UE) log, each with status, a three-word head record and a pop.
  // ---------------------------------------------------------------------------
  localparam logic [11:0] ADDR_ECC_CE_STATUS = 12'h048;
  localparam logic [11:0] ADDR_ECC_CE_HEAD0 = 12'h04C;
  localparam logic [11:0] ADDR_ECC_CE_HEAD1 = 12'h050;
  localparam logic [11:0] ADDR_ECC_CE_HEAD2 = 12'h054;
  localparam logic [11:0] ADDR_ECC_CE_POP = 12'h058;
  localparam logic [11:0] ADDR_ECC_FILTER_CLEAR = 12'h05C;
  localparam logic [11:0] ADDR_ECC_UE_STATUS = 12'h0B0;
  localparam logic [11:0] ADDR_ECC_UE_HEAD0 = 12'h0B4;
  localparam logic [11:0] ADDR_ECC_UE_HEAD1 = 12'h0B8;
  localparam logic [11:0] ADDR_ECC_UE_HEAD2 = 12'h0BC;
  localparam logic [11:0] ADDR_ECC_UE_POP = 12'h0C0;
  localparam logic [11:0] ADDR_OLD_LOST_WORDS = 12'h02C;  // dropped from the map: unmapped

  typedef struct {
    bit          valid;
    bit          uncorr;
    int unsigned ram_id;
    int unsigned syndrome;
    int unsigned addr;
    bit          table_valid;
    bit          af;
    int unsigned vrf;
  } ecc_record_t;

  function automatic string record_str(ecc_record_t r);
    return $sformatf(
        "RAM %0d address %0d syndrome %03h uncorr %0d table %0d/%0d/%0d",
        r.ram_id,
        r.addr,
        r.syndrome,
        r.uncorr,
        r.table_valid,
        r.vrf,
        r.af
    );
  endfunction

  // RAM ids whose records name a route table.
  function automatic bit route_ram_id(int unsigned ram_id);
    return ram_id <= RAM_ID_RESULT;
  endfunction

  // ---------------------------------------------------------------------------
  // Command encoding (Ilex-LPM interface, Commands)
  // ---------------------------------------------------------------------------
  function automatic logic [AXIS_W-1:0] acl_header(ilx_opcode_e code, int unsigned nbeats);
    /*verilator no_inline_task*/  // called at many sites: one copy
    ilx_cmd_hdr_t h;
    h = '0;
    h.code = code;
    h.beats = 2'(nbeats);
    return AXIS_W'(h);
  endfunction

  function automatic logic [AXIS_W-1:0] alloc_beat(int unsigned pool, int unsigned order);
    /*verilator no_inline_task*/  // called at many sites: one copy
    ilx_cmd_alloc_body_t b;
    b = '0;
    b.pool = 3'(pool);
    b.order = ORDER_W'(order);
    return {b, acl_header(OP_ACL_ALLOC, 1) [31:0]};
  endfunction

  function automatic logic [AXIS_W-1:0] free_beat(int unsigned pool, int unsigned base,
                                                  int unsigned order);
    /*verilator no_inline_task*/  // called at many sites: one copy
    ilx_cmd_free_body_t b;
    b = '0;
    b.pool = 3'(pool);
    b.base = CUT_PTR_W'(base);
    b.order = ORDER_W'(order);
    return {b, acl_header(OP_ACL_FREE, 1) [31:0]};
  endfunction

  function automatic logic [AXIS_W-1:0] node_beat(int unsigned level, int unsigned row,
                                                  ilx_cut_node_t node);
    /*verilator no_inline_task*/  // called at many sites: one copy
    ilx_cmd_node_body_t b;
    b = '0;
    b.level = 3'(level);
    b.row = CUT_PTR_W'(row);
    b.node = node;
    return {b, acl_header(OP_ACL_WRITE_NODE, 1) [31:0]};
  endfunction

  function automatic void rule_beats(int unsigned bank, int unsigned row, ilx_rule_t rule,
                                     output logic [AXIS_W-1:0] beat0,
                                     output logic [AXIS_W-1:0] beat1);
    /*verilator no_inline_task*/  // called at many sites: one copy
    ilx_cmd_rule_body_t b;
    ilx_cmd_rule_beat1_t b1;
    logic [RULE_DATA_W-1:0] bits;
    bits = rule;
    b = '0;
    b.bank = 3'(bank);
    b.row = RULE_ROW_W'(row);
    b.rule_hi = bits[RULE_DATA_W-1:RULE_LO_W];
    beat0 = {b, acl_header(OP_ACL_WRITE_RULE, 2) [31:0]};
    b1.rule_lo = bits[RULE_LO_W-1:0];
    b1.code = OP_CONT;
    beat1 = b1;
  endfunction

  // A valid table root of `kind` at `row` (cut-bank-0 row or bucket row).
  function automatic ilx_acl_root_t acl_root(ilx_acl_kind_e kind, int unsigned row,
                                             logic [ACTION_W-1:0] default_action);
    ilx_acl_root_t root = '0;
    root.valid = 1;
    root.kind = kind;
    root.row = CUT_PTR_W'(row);
    root.default_action = default_action;
    return root;
  endfunction

  function automatic logic [AXIS_W-1:0] flip_beat(int unsigned table_id, ilx_acl_root_t root);
    /*verilator no_inline_task*/  // called at many sites: one copy
    ilx_cmd_flip_body_t b;
    b = '0;
    b.table_id = ACL_TABLE_W'(table_id);
    b.root = root;
    return {b, acl_header(OP_ACL_FLIP, 1) [31:0]};
  endfunction

  // ACL_REBUILD: phase [32] (0 start, 1 end), pool [37:35].
  function automatic logic [AXIS_W-1:0] rebuild_beat(int unsigned pool, bit phase_end);
    /*verilator no_inline_task*/  // called at many sites: one copy
    logic [AXIS_W-1:0] b;
    b = acl_header(OP_ACL_REBUILD_CODE, 1);
    b[32] = phase_end;
    b[37:35] = 3'(pool);
    return b;
  endfunction

  // ACL_CLAIM: order [34:32], base [46:35], pool [49:47] (as ACL_FREE).
  function automatic logic [AXIS_W-1:0] claim_beat(int unsigned pool, int unsigned base,
                                                   int unsigned order);
    /*verilator no_inline_task*/  // called at many sites: one copy
    logic [AXIS_W-1:0] b;
    b = acl_header(OP_ACL_CLAIM_CODE, 1);
    b[34:32] = 3'(order);
    b[46:35] = 12'(base);
    b[49:47] = 3'(pool);
    return b;
  endfunction

  // ---------------------------------------------------------------------------
  // ACL host
  // ---------------------------------------------------------------------------
  typedef struct {
    int unsigned pool;
    int unsigned base;
    int unsigned order;
  } acl_held_block_t;

  class ilx_acl_host extends ilx_cpl_listener;
    ilx_env env;
    ilx_ref_acl model;
    int unsigned rules_per_bucket;
    int unsigned stage_depth;
    // Writes sent and not yet complete, per bank: 0..5 cut banks, 6.. rule banks.
    ilx_cmd in_flight[CUT_LEVELS+MAX_RULE_BANKS][$];
    int unsigned held_rows[NUM_ACL_POOLS];  // rows allocated and not freed
    acl_held_block_t live_blocks[int unsigned][$];  // per table: blocks of its live tree
    int unsigned n_writes;
    int unsigned n_allocs;
    int unsigned n_frees;
    int unsigned max_in_flight;  // most writes seen outstanding in one bank
    longint unsigned commit_cycles;  // last replacement: first ALLOC to FLIP completion
    ilx_acl_image images[int unsigned];  // per table: the live tree as written
    ilx_acl_root_t roots[int unsigned];
    // With track_blocks set: every block the host holds (allocated, not yet freed), by pool
    // and base. An ACL_ALLOC that returns a block overlapping one of them is an error.
    bit track_blocks;
    int unsigned held_order[NUM_ACL_POOLS][int unsigned];

    function new(ilx_env env, ilx_ref_acl model);
      this.env = env;
      this.model = model;
      rules_per_bucket = TB_RULES_PER_BUCKET;
      stage_depth = TB_ACL_STAGE_DEPTH;
      env.host.listeners.push_back(this);
    endfunction

    // Statuses of well-formed ACL commands (Ilex-LPM interface, Completion).
    virtual function void on_cpl(ilx_cmd c);
      if (c.raw || c.aborted) return;
      case (c.opcode)
        OP_ACL_WRITE_NODE, OP_ACL_WRITE_RULE:
        if (c.status != ST_OK) tb_error($sformatf("ACL write tag %0h: %s", c.tag, c.status.name()));
        OP_ACL_ALLOC:
        if (!(c.status inside {ST_OK, ST_OUT_OF_MEMORY}))
          tb_error($sformatf("ACL_ALLOC tag %0h: %s", c.tag, c.status.name()));
        OP_ACL_FLIP: begin
          if (c.status != ST_OK)
            tb_error($sformatf("ACL_FLIP tag %0h: %s", c.tag, c.status.name()));
          // The model learns the table in the same cycle as the scoreboard learns the epoch.
          if (c.status == ST_OK && flip_table.exists(c.tag)) begin
            ilx_rule_t rules[$];
            rules = flip_rules[c.tag];
            model.set_table(flip_table[c.tag], int'(c.epoch), rules, flip_default[c.tag],
                            flip_valid[c.tag]);
          end
          flip_table.delete(c.tag);
          flip_rules.delete(c.tag);
          flip_default.delete(c.tag);
          flip_valid.delete(c.tag);
        end
        default: ;
      endcase
    endfunction

    function void on_reset();
      foreach (in_flight[b]) in_flight[b].delete();
      foreach (held_rows[p]) held_rows[p] = 0;
      foreach (held_order[p]) held_order[p].delete();
      live_blocks.delete();
    endfunction

    task send(logic [AXIS_W-1:0] beats[$], bit lasts[$], output ilx_cmd c);
      c = env.host.packet(beats, lasts, 0);
    endtask

    // Completion wait with a bound, so a command the block never completes is named.
    longint unsigned cmd_timeout = 200_000;
    task wait_cmd(ilx_cmd c);
      longint unsigned t0;
      t0 = tb_cycle;
      while (!c.done) begin
        @(posedge env.vif.clk);
        if (tb_cycle - t0 > cmd_timeout) begin
          tb_error($sformatf(
                   "ACL command tag %0h (%s, queued cycle %0d, first beat accepted %0d) has no completion after %0d cycles",
                   c.tag,
                   c.opcode.name(),
                   c.t_queued,
                   c.accepted ? longint'(c.t_first) : -1,
                   cmd_timeout
                   ));
          tb_stop_request = 1;
          wait (0);
        end
      end
    endtask

    // Blocks until the bank has room under the staging limit.
    task wait_bank(int unsigned bank);
      forever begin
        while (in_flight[bank].size() != 0 && in_flight[bank][0].done)
        void'(in_flight[bank].pop_front());
        foreach (in_flight[bank][i])
        if (in_flight[bank][i].done) begin
          in_flight[bank].delete(i);
          break;
        end
        if (in_flight[bank].size() < stage_depth) return;
        wait_cmd(in_flight[bank][0]);
      end
    endtask

    task write_node(int unsigned level, int unsigned row, ilx_cut_node_t node);
      logic [AXIS_W-1:0] beats[$];
      bit lasts[$];
      ilx_cmd c;
      wait_bank(level);
      beats.push_back(node_beat(level, row, node));
      lasts.push_back(1);
      send(beats, lasts, c);
      in_flight[level].push_back(c);
      if (in_flight[level].size() > max_in_flight) max_in_flight = in_flight[level].size();
      n_writes++;
    endtask

    task write_rule(int unsigned bank, int unsigned row, ilx_rule_t rule);
      logic [AXIS_W-1:0] beats[$];
      bit lasts[$];
      logic [AXIS_W-1:0] b0, b1;
      ilx_cmd c;
      wait_bank(CUT_LEVELS + bank);
      rule_beats(bank, row, rule, b0, b1);
      beats = '{b0, b1};
      lasts = '{0, 1};
      send(beats, lasts, c);
      in_flight[CUT_LEVELS+bank].push_back(c);
      if (in_flight[CUT_LEVELS+bank].size() > max_in_flight)
        max_in_flight = in_flight[CUT_LEVELS+bank].size();
      n_writes++;
    endtask

    task wait_writes();
      foreach (in_flight[b]) foreach (in_flight[b][i]) wait_cmd(in_flight[b][i]);
      foreach (in_flight[b]) in_flight[b].delete();
    endtask

    task alloc(int unsigned pool, int unsigned order, output ilx_status_e st,
               output int unsigned base);
      logic [AXIS_W-1:0] beats[$];
      bit lasts[$];
      ilx_cmd c;
      beats.push_back(alloc_beat(pool, order));
      lasts.push_back(1);
      send(beats, lasts, c);
      wait_cmd(c);
      st   = c.status;
      base = c.data;
      n_allocs++;
      if (st == ST_OK) begin
        held_rows[pool] += 1 << order;
        if (base % (1 << order) != 0)
          tb_error($sformatf("ACL_ALLOC pool %0d order %0d: base %0d not aligned", pool, order, base
                   ));
        if (track_blocks) begin
          int found;
          found = held_overlap(pool, base, order);
          if (found >= 0)
            tb_error($sformatf(
                     "ACL_ALLOC pool %0d order %0d returned base %0d: overlaps held block %0d/%0d",
                     pool,
                     order,
                     base,
                     found,
                     held_order[pool][found]
                     ));
          held_order[pool][base] = order;
        end
      end
    endtask

    // Base of a held block of `pool` that overlaps [base, base + 2^order), or -1.
    function int held_overlap(int unsigned pool, int unsigned base, int unsigned order);
      int unsigned blocks[int unsigned];
      blocks = held_order[pool];
      foreach (blocks[b])
      if (b < base + (1 << order) && base < b + (1 << blocks[b])) return int'(b);
      return -1;
    endfunction

    // Words of `pool` held by the host in superblock sb.
    function int unsigned held_in_superblock(int unsigned pool, int unsigned sb);
      int unsigned blocks[int unsigned];
      int unsigned n;
      blocks = held_order[pool];
      n = 0;
      foreach (blocks[b]) if (b / SUPERBLOCK == sb) n += 1 << blocks[b];
      return n;
    endfunction

    task rebuild(int unsigned pool, bit phase_end, output ilx_cmd c);
      logic [AXIS_W-1:0] beats[$];
      bit lasts[$];
      beats.push_back(rebuild_beat(pool, phase_end));
      lasts.push_back(1);
      send(beats, lasts, c);
    endtask

    task claim(int unsigned pool, int unsigned base, int unsigned order, output ilx_cmd c);
      logic [AXIS_W-1:0] beats[$];
      bit lasts[$];
      beats.push_back(claim_beat(pool, base, order));
      lasts.push_back(1);
      send(beats, lasts, c);
    endtask

    task free(int unsigned pool, int unsigned base, int unsigned order, output ilx_cmd c);
      logic [AXIS_W-1:0] beats[$];
      bit lasts[$];
      beats.push_back(free_beat(pool, base, order));
      lasts.push_back(1);
      send(beats, lasts, c);
      n_frees++;
      held_rows[pool] -= 1 << order;
      if (track_blocks) held_order[pool].delete(base);
    endtask

    // Tables of flips in flight, applied to the model by on_cpl.
    int unsigned flip_table[logic [TAG_W-1:0]];
    ilx_rule_t flip_rules[logic [TAG_W-1:0]][$];
    logic [ACTION_W-1:0] flip_default[logic [TAG_W-1:0]];
    bit flip_valid[logic [TAG_W-1:0]];

    task flip(int unsigned table_id, ilx_acl_root_t root, ref ilx_rule_t rules[$],
              output ilx_cmd c);
      logic [AXIS_W-1:0] beats[$];
      bit lasts[$];
      beats.push_back(flip_beat(table_id, root));
      lasts.push_back(1);
      send(beats, lasts, c);
      flip_table[c.tag]   = table_id;
      flip_rules[c.tag]   = rules;
      flip_default[c.tag] = root.default_action;
      flip_valid[c.tag]   = root.valid;
    endtask

    // Frees every block in `blocks` (not waiting for completions unless asked).
    task free_blocks(ref acl_held_block_t blocks[$], input bit wait_all = 1);
      ilx_cmd cs[$];
      foreach (blocks[i]) begin
        ilx_cmd c;
        free(blocks[i].pool, blocks[i].base, blocks[i].order, c);
        cs.push_back(c);
      end
      if (wait_all)
        foreach (cs[i]) begin
          wait_cmd(cs[i]);
          if (cs[i].status != ST_OK)
            tb_error($sformatf(
                     "ACL_FREE pool %0d base %0d order %0d: %s",
                     blocks[i].pool,
                     blocks[i].base,
                     blocks[i].order,
                     cs[i].status.name()
                     ));
        end
    endtask

    // Right behind a flip and the frees of the old tree: take rule rows as they come back
    // and fill them with a rule that matches every key. A free that took effect while keys
    // of the old epoch could still read the rows would show this rule in their results.
    int unsigned scribble_rows;
    acl_held_block_t scribbled[$];
    // Single-beat packets sent right behind the frees of the old tree (their records in
    // post_flip_cmds), and the statuses of those frees; free_ecc_ok accepts ECC_ERROR for
    // frees into a superblock whose allocator map word is unreadable.
    logic [AXIS_W-1:0] post_flip_beats[$];
    ilx_cmd post_flip_cmds[$];
    ilx_status_e free_status[$];
    bit free_ecc_ok;

    task scribble();
      ilx_rule_t junk;
      junk = '0;
      junk.valid = 1;
      junk.sport_hi = '1;
      junk.dport_hi = '1;
      junk.action = 16'hBAD0;
      junk.rule_num = '1;
      for (int i = 0; i < scribble_rows; i++) begin
        ilx_status_e st;
        int unsigned base;
        for (int tries = 0; tries < 20; tries++) begin
          alloc(ACL_POOL_RULE, 0, st, base);
          if (st == ST_OK) break;
          env.wait_cycles(50);
        end
        if (st != ST_OK) break;
        scribbled.push_back('{pool: ACL_POOL_RULE, base: base, order: 0});
        for (int b = 0; b < rules_per_bucket; b++) write_rule(b, base, junk);
      end
      scribble_rows = 0;
    endtask

    // The image about to be written answers like the linear scan (a compiler fault would
    // otherwise show up as a block fault).
    function void self_check(
        ilx_acl_compiler comp, ref ilx_rule_t rules[$], ref acl_node_write_t node_writes[$],
        ref acl_rule_write_t rule_writes[$], input logic [ACTION_W-1:0] default_action);
      ilx_acl_image img;
      ilx_acl_rule_gen keys;
      img  = new(rules_per_bucket);
      keys = new(rules.size() + 7, rules_per_bucket);
      foreach (node_writes[i])
      img.write_node(node_writes[i].level, node_writes[i].row, node_writes[i].node);
      foreach (rule_writes[i])
      img.write_rule(rule_writes[i].bank, rule_writes[i].row, rule_writes[i].rule);
      for (int i = 0; i < 256; i++) begin
        ilx_key_t k;
        acl_answer_t want, got;
        string why;
        k = keys.key_for(rules, 80);
        want = linear_scan(rules, k, default_action);
        if (!img.walk(comp.root, k, got, why) || got != want) begin
          tb_error($sformatf(
                   "ACL compiler: image answers %s, rules say %s %s",
                   answer_str(
                       got
                   ),
                   answer_str(
                       want
                   ),
                   why
                   ));
          return;
        end
      end
    endfunction

    // Replace table `table_id` by `rules`: compile, allocate, stage every write, flip, then
    // free the old tree right after the flip. st is OUT_OF_MEMORY when an allocation failed
    // (the host then frees what it took, and the live table is unchanged).
    task replace(int unsigned table_id, ref ilx_rule_t rules[$],
                 input logic [ACTION_W-1:0] default_action, output ilx_status_e st,
                 output ilx_cmd flip_cmd, input int unsigned max_buckets = 0);
      ilx_acl_compiler comp;
      acl_node_write_t node_writes[$];
      acl_rule_write_t rule_writes[$];
      acl_held_block_t taken[$];
      acl_held_block_t old[$];
      ilx_cmd frees[$];
      longint unsigned t0;
      comp = new(rules_per_bucket, TB_CUT_DEPTH, (max_buckets != 0) ? max_buckets : TB_RULE_ROWS);
      free_status.delete();
      post_flip_cmds.delete();
      st = ST_OK;
      flip_cmd = null;
      if (!comp.compile(rules, default_action)) begin
        tb_error($sformatf("ACL compile of %0d rules failed: %s", rules.size(), comp.error));
        st = ST_BAD_COMMAND;
        return;
      end
      t0 = tb_cycle;
      tb_info($sformatf(
              "ACL table %0d: %0d rules compiled to %0d bucket rows, %0d blocks, deepest cut at level %0d",
              table_id,
              rules.size(),
              comp.bucket_rows(),
              comp.blocks.size(),
              comp.deepest_cut()
              ));
      foreach (comp.blocks[i]) begin
        int unsigned base;
        alloc(comp.blocks[i].pool, comp.blocks[i].order, st, base);
        if (st != ST_OK) break;
        comp.blocks[i].base = base;
        taken.push_back('{pool: comp.blocks[i].pool, base: base, order: comp.blocks[i].order});
      end
      if (st != ST_OK) begin
        free_blocks(taken);
        return;
      end
      comp.emit(node_writes, rule_writes);
      self_check(comp, rules, node_writes, rule_writes, default_action);
      // Interleave the banks so every bank's queue is fed.
      begin
        int unsigned ni, ri;
        ni = 0;
        ri = 0;
        while (ni < node_writes.size() || ri < rule_writes.size()) begin
          if (ri < rule_writes.size()) begin
            write_rule(rule_writes[ri].bank, rule_writes[ri].row, rule_writes[ri].rule);
            ri++;
          end
          if (ni < node_writes.size() && (ri % rules_per_bucket == 0 || ri >= rule_writes.size())) begin
            write_node(node_writes[ni].level, node_writes[ni].row, node_writes[ni].node);
            ni++;
          end
        end
      end
      tb_info($sformatf(
              "ACL table %0d: %0d node and %0d rule writes sent, flipping",
              table_id,
              node_writes.size(),
              rule_writes.size()
              ));
      flip(table_id, comp.root, rules, flip_cmd);
      // The old tree is freed right behind the flip: the block defers it past the flip's epoch.
      if (live_blocks.exists(table_id)) old = live_blocks[table_id];
      foreach (old[i]) begin
        ilx_cmd c;
        free(old[i].pool, old[i].base, old[i].order, c);
        frees.push_back(c);
      end
      live_blocks[table_id] = taken;
      foreach (post_flip_beats[i]) begin
        logic [AXIS_W-1:0] pf_beats[$];
        bit pf_lasts[$];
        ilx_cmd c;
        pf_beats.push_back(post_flip_beats[i]);
        pf_lasts.push_back(1);
        send(pf_beats, pf_lasts, c);
        post_flip_cmds.push_back(c);
      end
      post_flip_beats.delete();
      if (scribble_rows != 0) scribble();
      wait_cmd(flip_cmd);
      commit_cycles = tb_cycle - t0;
      if (flip_cmd.status == ST_OK) begin
        ilx_acl_image img;
        img = new(rules_per_bucket);
        foreach (node_writes[i])
        img.write_node(node_writes[i].level, node_writes[i].row, node_writes[i].node);
        foreach (rule_writes[i])
        img.write_rule(rule_writes[i].bank, rule_writes[i].row, rule_writes[i].rule);
        images[table_id] = img;
        roots[table_id]  = comp.root;
      end
      wait_writes();
      foreach (frees[i]) begin
        wait_cmd(frees[i]);
        free_status.push_back(frees[i].status);
        if (frees[i].status != ST_OK && !(free_ecc_ok && frees[i].status == ST_ECC_ERROR))
          tb_error($sformatf(
                   "ACL_FREE pool %0d base %0d order %0d: %s",
                   old[i].pool,
                   old[i].base,
                   old[i].order,
                   frees[i].status.name()
                   ));
      end
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // ACL half of the scoreboard
  // ---------------------------------------------------------------------------
  class ilx_acl_check extends ilx_acl_checker;
    ilx_ref_acl model;
    bit acl_ecc_ok;  // results flagged acl_ecc carry the default action (ECC tests)
    longint unsigned n_checked;
    longint unsigned n_hits;
    longint unsigned n_acl_ecc;

    function new(ilx_ref_acl model);
      this.model = model;
    endfunction

    virtual function bit acl_ok(ilx_key_t key, ilx_result_t res, epoch_t e);
      string why;
      bit ok;
      bit bad;
      acl_answer_t ans;
      if (res.errors.acl_ecc) begin
        // Interface: an uncorrectable cut node or rule word gives the default action.
        ilx_ref_acl_version v;
        if (!acl_ecc_ok) return 0;
        if (key.acl_table >= model.num_tables) return 0;
        v = model.version_at(key.acl_table, int'(e));
        ok = v.valid && !res.acl_hit && res.acl_action == v.default_action && !res.errors.bad_acl_table;
        if (ok) n_acl_ecc++;
        return ok;
      end
      ok = model.result_ok(key, res, int'(e), why);
      if (ok) begin
        n_checked++;
        if (res.acl_hit) n_hits++;
      end
      return ok;
    endfunction

    virtual function string expected(ilx_key_t key, epoch_t e);
      acl_answer_t ans;
      bit bad;
      ans = model.answer(key.acl_table, key, int'(e), bad);
      return $sformatf("table %0d bad %0d %s", key.acl_table, bad, answer_str(ans));
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Keys: the route mix of the framework, with ACL fields aimed at the rules of the
  // tables in use for acl_pct of the keys.
  // ---------------------------------------------------------------------------
  class ilx_acl_key_gen extends ilx_key_gen;
    ilx_acl_rule_gen rule_gen;  // key_for() draws keys inside rules
    ilx_rule_t table_rules[int unsigned][$];  // the rules each table holds or will hold
    int unsigned tables[$];
    int unsigned acl_pct = 70;
    int unsigned hit_pct = 85;

    function new(int unsigned seed);
      rule_gen = new(seed, TB_RULES_PER_BUCKET);
    endfunction

    function void aim(int unsigned table_id, ref ilx_rule_t rules[$]);
      if (!table_rules.exists(table_id)) tables.push_back(table_id);
      table_rules[table_id] = rules;
    endfunction

    virtual function void fill_acl(ref ilx_key_t k);
      ilx_key_t a;
      int unsigned t;
      super.fill_acl(k);
      if (tables.size() == 0 || !tb_chance(acl_pct)) return;
      t = tables[tb_rand(0, tables.size()-1)];
      if (table_rules[t].size() == 0) a = rule_gen.key_for_rule('0, 0);
      else
        a = rule_gen.key_for_rule(
            table_rules[t][rule_gen.rng.below(table_rules[t].size())], tb_chance(hit_pct)
        );
      k.acl_table = ACL_TABLE_W'(t);
      k.af = a.af;
      k.dst = a.dst;
      k.src = a.src;
      k.sport = a.sport;
      k.dport = a.dport;
      k.proto = a.proto;
      k.dscp = a.dscp;
      k.tcp_flags = a.tcp_flags;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Chains of nested destination prefixes: a set that needs all six cut levels (the design
  // deep-tree case of Plan review, S3), and keys biased to long runs of equal leading bits.
  // ---------------------------------------------------------------------------
  localparam int unsigned DEEP_RULES = 40;

  // Destinations with a run of `run` equal bits from the top, the opposite bit next, the rest
  // random.
  function automatic logic [127:0] run_addr(int unsigned run, bit ones);
    logic [127:0] rest, top;
    rest = {tb_rand64(), tb_rand64()} >> (run + 1);
    top  = (run == 0) ? '0 : ~(~128'h0 >> run);
    return ones ? (top | rest) : ~(top | rest);
  endfunction

  class deep_key_gen extends ilx_acl_key_gen;
    int unsigned table_id;
    bit ones = 1;  // runs of ones (first rule set) or of zeros (complement)
    int unsigned n_deep;  // keys whose run reaches a level-5 cut (run >= 30)

    function new(int unsigned seed);
      super.new(seed);
    endfunction

    function int unsigned pick_run();
      int unsigned pick;
      pick = tb_rand(0, 99);
      if (pick < 45) return tb_rand(28, 41);  // the rules under the level-4 and level-5 cuts
      if (pick < 60) return tb_rand(35, 40);  // last cut bits and the first unmatched run
      if (pick < 90) return tb_rand(0, 47);
      return tb_rand(48, 127);
    endfunction

    virtual function void fill_acl(ref ilx_key_t k);
      int unsigned run;
      super.fill_acl(k);
      k.acl_table = ACL_TABLE_W'(table_id);
      if (tb_chance(10)) return;  // random destination
      run = pick_run();
      if (run >= 30) n_deep++;
      k.dst = run_addr(run, ones);
      // Mostly IPv6: the rules care for the address family, so IPv4 keys get the default.
      k.af  = !tb_chance(8);
    endfunction
  endclass

  // Rule i: i equal bits (ones or zeros) from the top of dst, then the opposite bit. 40
  // rules need cuts of dst bits 0..35 (six levels); 34 fit in five, with leaves at level 5.
  function automatic void make_chain(bit ones, ref ilx_rule_t rules[$],
                                     input int unsigned count = DEEP_RULES);
    rules.delete();
    for (int i = 0; i < count; i++) begin
      ilx_rule_t r;
      logic [127:0] p;
      r = '0;
      r.valid = 1;
      r.af_care = 1;
      r.af = 1;
      r.sport_hi = '1;
      r.dport_hi = '1;
      p = (i == 0) ? '0 : ~(~128'h0 >> i);  // i ones; bit i is 0
      r.dst_prefix = ones ? p : (~p & ~(~128'h0 >> (i + 1)));
      r.dst_len = 8'(i + 1);
      r.prio = PRIO_W'(ones ? 200 + i : 900 - 3 * i);
      r.rule_num = RULE_NUM_W'(ones ? i : 100 + i);
      r.action = ACTION_W'(ones ? 16'hD000 + i : 16'hE000 + i);
      rules.push_back(r);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Test base
  // ---------------------------------------------------------------------------
  virtual class ilx_acl_test extends ilx_test;
    ilx_ref_acl acl_model;
    ilx_acl_host acl;
    ilx_acl_check acl_check;
    ilx_acl_key_gen acl_keys;

    function new(string name);
      super.new(name);
    endfunction

    // Saturating keys with ACL fields, random backpressure, ACL results checked.
    virtual function void configure();
      acl_model = new(TB_ACL_TABLES);
      acl = new(env, acl_model);
      acl_check = new(acl_model);
      env.sb.acl = acl_check;
      acl_keys = new($urandom());
      env.keys.gen = acl_keys;
      env.keys.gap_pct = 0;
      env.keys.enabled = 1;
      env.sink.stall_pct = 15;
      env.sink.burst_max = 8;
    endfunction

    task wait_for_quiet(int unsigned cycles = 300);
      env.host.wait_idle();
      env.wait_cycles(cycles);
    endtask

    // ---- ECC logs ------------------------------------------------------------------
    task ecc_head(bit uncorr_log, output ecc_record_t rec);
      logic [31:0] h0, h1, h2;
      env.apb.rd(uncorr_log ? ADDR_ECC_UE_HEAD0 : ADDR_ECC_CE_HEAD0, h0);
      env.apb.rd(uncorr_log ? ADDR_ECC_UE_HEAD1 : ADDR_ECC_CE_HEAD1, h1);
      env.apb.rd(uncorr_log ? ADDR_ECC_UE_HEAD2 : ADDR_ECC_CE_HEAD2, h2);
      rec.valid = h0[31];
      rec.uncorr = h0[30];
      rec.ram_id = h0[29:24];
      rec.syndrome = h0[9:0];
      rec.addr = h1[16:0];
      rec.table_valid = h2[31];
      rec.af = h2[12];
      rec.vrf = h2[11:0];
    endtask

    task ecc_pop(bit uncorr_log);
      env.apb.wr(uncorr_log ? ADDR_ECC_UE_POP : ADDR_ECC_CE_POP, 0);
    endtask

    task ecc_status(bit uncorr_log, output int unsigned held, output bit overflow);
      logic [31:0] v;
      env.apb.rd(uncorr_log ? ADDR_ECC_UE_STATUS : ADDR_ECC_CE_STATUS, v);
      held = v[4:0];
      overflow = v[8];
    endtask

    task ecc_clear_overflow(bit uncorr_log);
      env.apb.wr(uncorr_log ? ADDR_ECC_UE_STATUS : ADDR_ECC_CE_STATUS, 32'h100);
    endtask

    // [0] empties the corrected filter, [1] the uncorrectable one.
    task ecc_filter_clear(bit corr_filter, bit uncorr_filter);
      env.apb.wr(ADDR_ECC_FILTER_CLEAR, {30'h0, uncorr_filter, corr_filter});
    endtask

    // Pops every record of one log (at most `limit`) into recs.
    task ecc_drain(bit uncorr_log, ref ecc_record_t recs[$], input int unsigned limit = 40);
      for (int i = 0; i < limit; i++) begin
        ecc_record_t r;
        ecc_head(uncorr_log, r);
        if (!r.valid) break;
        recs.push_back(r);
        ecc_pop(uncorr_log);
      end
    endtask

    task set_slot_ratio(int unsigned ratio);
      env.apb.wr(REG_CTRL, ratio);
    endtask

    function void make_rules(int unsigned seed, int unsigned count, ref ilx_rule_t rules[$]);
      ilx_acl_rule_gen g;
      g = new(seed, TB_RULES_PER_BUCKET);
      g.make(count, rules);
    endfunction

    // Blocks of `pool` taken, largest first, while `spare` (counted down by what is taken)
    // stays at `leave` rows or more.
    task take_spare(int unsigned pool, int unsigned spare, int unsigned leave,
                    ref acl_held_block_t held[$]);
      for (int order = MAX_ORDER; order >= 0; order--)
        while (spare >= leave + (1 << order)) begin
          ilx_status_e st;
          int unsigned base;
          acl.alloc(pool, order, st, base);
          if (st != ST_OK) break;
          held.push_back('{pool: pool, base: base, order: order});
          spare -= 1 << order;
        end
    endtask

    task expect_free_words_acl(int unsigned want[NUM_POOLS], string where);
      int unsigned fw[NUM_POOLS];
      wait_for_quiet();
      env.read_free_words(fw);
      for (int p = POOL_CUT0; p < NUM_POOLS; p++)
        if (fw[p] != want[p])
          tb_error($sformatf("%s: FREE_WORDS[%0d] = %0d, expected %0d", where, p, fw[p], want[p]));
    endtask

    // FREE_WORDS of the ACL pools from the rows the host holds.
    function void acl_free_prediction(output int unsigned want[NUM_POOLS]);
      foreach (want[p]) want[p] = init_free_words(p);
      for (int p = 0; p < NUM_ACL_POOLS; p++)
      want[POOL_CUT0+p] = init_free_words(POOL_CUT0 + p) - acl.held_rows[p];
    endfunction
  endclass

  // An ACL test whose keys come from a deep_key_gen aimed at one table.
  virtual class ilx_deep_acl_test extends ilx_acl_test;
    int unsigned deep_table;
    deep_key_gen deep_keys;

    function new(string name, int unsigned table_id);
      super.new(name);
      deep_table = table_id;
    endfunction

    virtual function void configure();
      super.configure();
      deep_keys = new($urandom());
      deep_keys.table_id = deep_table;
      env.keys.gen = deep_keys;
    endfunction
  endclass

endpackage
