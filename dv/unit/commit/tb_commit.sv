// Unit test of ilx_commit: reserved-slot ratio, visible-write grant and epoch,
// ACL command ordering against a stub allocator and stub ACL pipe ports.
module tb_commit
  import ilx_pkg::*;
#(
    parameter int unsigned RULES_PER_BUCKET = 8  // 4 in the second build of the Makefile
);
  localparam int unsigned ACL_STAGE_DEPTH = 4;
  localparam int unsigned ACL_TABLES = 16;
  localparam int unsigned CUT_DEPTH = 512;
  localparam int unsigned RULE_ROWS = 256;
  localparam int unsigned NUM_BANKS = CUT_LEVELS + RULES_PER_BUCKET;

  logic clk;
  logic rst_n;
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic                                 init_done;
  logic              [SLOT_RATIO_W-1:0] slot_ratio;
  logic                                 reserved;
  logic                                 slot_phase;
  logic                                 upd_busy;
  logic              [     EPOCH_W-1:0] epoch;
  logic                                 older_inflight;
  logic                                 route_req;
  logic                                 route_gnt;
  logic                                 route_vis_done;
  logic                                 cmd_valid;
  logic                                 cmd_ready;
  ilx_acl_cmd_t                         cmd;
  logic                                 cpl_valid;
  logic                                 cpl_ready;
  ilx_cpl_t                             cpl;
  logic                                 alloc_req_valid[   NUM_ACL_POOLS];
  logic                                 alloc_req_ready[   NUM_ACL_POOLS];
  ilx_alloc_req_t                       alloc_req      [   NUM_ACL_POOLS];
  logic                                 alloc_rsp_valid[   NUM_ACL_POOLS];
  ilx_alloc_rsp_t                       alloc_rsp      [   NUM_ACL_POOLS];
  logic                                 dfl_valid;
  logic                                 dfl_ready;
  ilx_dfl_entry_t                       dfl;
  logic                                 dfl_rsp_valid;
  ilx_alloc_status_e                    dfl_rsp;
  ilx_cut_upd_req_t                     cut_req        [      CUT_LEVELS];
  logic                                 cut_ack        [      CUT_LEVELS];
  ilx_rule_upd_req_t                    rule_req       [RULES_PER_BUCKET];
  logic                                 rule_ack       [RULES_PER_BUCKET];
  ilx_root_wr_t                         root_wr;
  logic                                 acl_busy;
  ilx_ecc_evt_t                         stage_ecc;

  ilx_commit #(
      .RULES_PER_BUCKET(RULES_PER_BUCKET),
      .ACL_STAGE_DEPTH (ACL_STAGE_DEPTH),
      .ACL_TABLES      (ACL_TABLES),
      .CUT_DEPTH       (CUT_DEPTH),
      .RULE_ROWS       (RULE_ROWS)
  ) u_dut (
      .clk                         (clk),
      .rst_ni                      (rst_n),
      .init_done_i                 (init_done),
      .regs_commit_slot_ratio_i    (slot_ratio),
      .commit_key_reserved_o       (reserved),
      .commit_slot_phase_o         (slot_phase),
      .upd_busy_i                  (upd_busy),
      .commit_epoch_o              (epoch),
      .key_commit_older_inflight_i (older_inflight),
      .upd_commit_vis_req_i        (route_req),
      .commit_upd_vis_gnt_o        (route_gnt),
      .lpm_commit_vis_done_i       (route_vis_done),
      .regs_commit_cmd_valid_i     (cmd_valid),
      .commit_regs_cmd_ready_o     (cmd_ready),
      .regs_commit_cmd_i           (cmd),
      .commit_regs_cpl_valid_o     (cpl_valid),
      .regs_commit_cpl_ready_i     (cpl_ready),
      .commit_regs_cpl_o           (cpl),
      .commit_alloc_req_valid_o    (alloc_req_valid),
      .alloc_commit_req_ready_i    (alloc_req_ready),
      .commit_alloc_req_o          (alloc_req),
      .alloc_commit_rsp_valid_i    (alloc_rsp_valid),
      .alloc_commit_rsp_i          (alloc_rsp),
      .commit_alloc_dfl_valid_o    (dfl_valid),
      .alloc_commit_dfl_ready_i    (dfl_ready),
      .commit_alloc_dfl_o          (dfl),
      .alloc_commit_dfl_rsp_valid_i(dfl_rsp_valid),
      .alloc_commit_dfl_rsp_i      (dfl_rsp),
      .commit_acl_cut_req_o        (cut_req),
      .acl_commit_cut_ack_i        (cut_ack),
      .commit_acl_rule_req_o       (rule_req),
      .acl_commit_rule_ack_i       (rule_ack),
      .commit_acl_root_wr_o        (root_wr),
      .commit_acl_busy_o           (acl_busy),
      .commit_regs_ecc_o           (stage_ecc)
  );

  int unsigned tests_passed = 0;
  int unsigned tests_failed = 0;

  // Errors of the running test. A class, as Verilator keeps class methods out of line and
  // check has several hundred call sites.
  class error_log;
    int unsigned count = 0;
    function void check(input bit cond, input string what, input time at);
      if (!cond) begin
        count++;
        if (count <= 20) $display("%0t ERROR: %s", at, what);
      end
    endfunction
  endclass

  error_log errors = new;

  function automatic void check(input bit cond, input string what);
    errors.check(cond, what, $time);
  endfunction

  task automatic finish_test(input string name);
    if (errors.count == 0) begin
      tests_passed++;
      $display("PASS %s", name);
    end else begin
      tests_failed++;
      $display("FAIL %s (%0d errors)", name, errors.count);
    end
    errors.count = 0;
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    @(negedge clk);  // stimulus changes on the falling edge only
  endtask

  // ---------------------------------------------------------------------------
  // Slot ratio: with work pending, exactly one reserved cycle every `ratio`
  // cycles; none when idle.
  // ---------------------------------------------------------------------------
  task automatic test_slot_ratio(input int unsigned ratio);
    int unsigned periods = 8;
    int unsigned pulses = 0;
    int last_pulse = -1;
    slot_ratio = SLOT_RATIO_W'(ratio);
    upd_busy   = 1'b0;
    reset_dut();
    repeat (2 * ratio) begin
      @(negedge clk);
      check(!reserved, $sformatf("reserved while idle (ratio %0d)", ratio));
    end
    upd_busy = 1'b1;
    // The first period may be partial; skip to the first pulse.
    for (int cycle = 0; cycle < int'(ratio * (periods + 1)); cycle++) begin
      @(negedge clk);
      if (reserved) begin
        if (last_pulse >= 0) begin
          check(cycle - last_pulse == int'(ratio), $sformatf(
                "ratio %0d: pulses %0d cycles apart", ratio, cycle - last_pulse));
        end
        last_pulse = cycle;
        pulses++;
      end
    end
    check(pulses >= periods, $sformatf(
          "ratio %0d: %0d pulses in %0d periods", ratio, pulses, periods + 1));
    upd_busy = 1'b0;
    @(negedge clk);
    repeat (2 * ratio) begin
      @(negedge clk);
      check(!reserved, $sformatf("reserved after work ended (ratio %0d)", ratio));
    end
    finish_test($sformatf("slot_ratio_%0d", ratio));
  endtask

  // ---------------------------------------------------------------------------
  // Route visible-write protocol: the engine raises its request, waits for the
  // grant, performs the write some cycles later, then sees the epoch increment
  // and the grant drop in the same cycle, and drops its request.
  // ---------------------------------------------------------------------------
  task automatic test_route_grant(input int unsigned writes, input int unsigned seed);
    int unsigned done_writes = 0;
    int unsigned rng = seed;
    logic [EPOCH_W-1:0] epoch_before;
    logic older_prev;
    logic gnt_prev;
    int unsigned wait_cycles;
    slot_ratio = SLOT_RATIO_W'(64);
    reset_dut();
    check(epoch == 0, "epoch not 0 after reset");
    route_req  = 1'b0;
    gnt_prev   = 1'b0;
    older_prev = 1'b0;
    while (done_writes < writes) begin
      // random gap before the next request
      rng = rng * 1103515245 + 12345;
      repeat (rng % 4) begin
        @(negedge clk);
        older_inflight = ($urandom % 3) == 0;
        check(!route_gnt, "grant without request");
      end
      route_req = 1'b1;
      // wait for the grant; older_inflight toggles randomly meanwhile
      forever begin
        older_prev = older_inflight;
        gnt_prev   = route_gnt;
        @(negedge clk);
        if (route_gnt) break;
        older_inflight = ($urandom % 3) == 0;
      end
      check(!older_prev, "grant rose with an older key in flight");
      epoch_before = epoch;
      // the write lands some cycles later; the epoch must not move before it
      wait_cycles  = $urandom % 12;
      repeat (wait_cycles) begin
        @(negedge clk);
        check(route_gnt, "grant dropped before the write");
        check(epoch == epoch_before, "epoch moved before the write");
      end
      route_vis_done = 1'b1;
      @(negedge clk);
      route_vis_done = 1'b0;
      check(epoch == epoch_before + 1, $sformatf(
            "epoch %0d after write, expected %0d", epoch, epoch_before + 1));
      check(!route_gnt, "grant not dropped in the increment cycle");
      done_writes++;
      // the engine drops its request one cycle after seeing the new epoch
      @(negedge clk);
      check(!route_gnt, "grant reissued to a stale request");
      route_req = 1'b0;
    end
    check(epoch == EPOCH_W'(writes), $sformatf("final epoch %0d, expected %0d", epoch, writes));
    finish_test("route_grant_epoch");
  endtask

  // Grant waits for older keys to drain, however long.
  task automatic test_grant_waits_older();
    slot_ratio = SLOT_RATIO_W'(64);
    reset_dut();
    older_inflight = 1'b1;
    route_req = 1'b1;
    repeat (200) begin
      @(negedge clk);
      check(!route_gnt, "granted while an older key is in flight");
    end
    older_inflight = 1'b0;
    @(negedge clk);
    @(negedge clk);
    check(route_gnt, "no grant after the older keys drained");
    // the grant stays while older keys reappear (they are not older than the
    // epoch in force while the grant is held)
    older_inflight = 1'b1;
    repeat (10) begin
      @(negedge clk);
      check(route_gnt, "grant dropped without a write");
    end
    route_vis_done = 1'b1;
    @(negedge clk);
    route_vis_done = 1'b0;
    check(epoch == 1 && !route_gnt, "epoch or grant wrong after the write");
    route_req = 1'b0;
    older_inflight = 1'b0;
    finish_test("grant_waits_older");
  endtask

  // ---------------------------------------------------------------------------
  // ACL commands against a stub allocator and stub bank write ports. One
  // process per cycle: inputs change at the falling edge; 1 time unit later
  // the DUT's combinational outputs show what transfers at the next edge.
  // ---------------------------------------------------------------------------
  typedef struct {
    ilx_acl_cmd_t       cmd;
    bit                 bad;               // an out-of-range field: BAD_COMMAND expected
    int                 accept_cycle;
    int                 done_cycle;        // write acked at its bank / root written
    int                 cpl_cycle;
    bit                 presented;
    logic [EPOCH_W-1:0] accept_epoch;
    logic [EPOCH_W-1:0] accept_epoch_min;  // epoch when first presented
    logic [EPOCH_W-1:0] flip_epoch;        // epoch after the flip's increment
    ilx_status_e        exp_status;        // ALLOC/FREE: what the stub answered
    logic [31:0]        exp_data;
  } acl_cmd_rec_t;

  acl_cmd_rec_t cmds[$];
  ilx_acl_cmd_t directed[$];  // commands of a directed run, in place of random ones
  ilx_status_e directed_status[$];  // and the allocator's answer to each
  int next_cmd;  // next command to present
  int gap;  // idle cycles before presenting it
  int cyc;
  bit acl_on = 0;
  int acl_errors_seen;
  int last_ordered;  // index of the last in-order completion
  int bank_last_cpl[NUM_BANKS];
  int bank_writes[NUM_BANKS][$];  // accepted write commands per bank, in order
  int bank_outstanding[NUM_BANKS];
  int alloc_wait_cmd[NUM_ACL_POOLS];  // command whose answer is due, or -1
  int alloc_due[NUM_ACL_POOLS];
  int dfl_wait_cmd;
  int dfl_due;
  int ack_percent;
  int cpl_ready_percent;
  bit obey_depth;  // host keeps at most ACL_STAGE_DEPTH writes per bank
  int route_state;  // 0 idle, 1 requesting, 2 granted
  int route_delay;
  int route_grants;
  int flips_done;
  bit route_always;  // request again right after each write

  function automatic int bank_of(input ilx_acl_cmd_t acl_cmd);
    return (acl_cmd.opcode == OP_ACL_WRITE_NODE) ? int'(acl_cmd.pool) : int'(CUT_LEVELS) + int'(acl_cmd.pool);
  endfunction

  function automatic bit is_write(input ilx_acl_cmd_t acl_cmd);
    return acl_cmd.opcode == OP_ACL_WRITE_NODE || acl_cmd.opcode == OP_ACL_WRITE_RULE;
  endfunction

  // Cut field widths of the interface spec: src, dst, sport, dport, proto,
  // dscp, tcp_flags.
  function automatic int spec_field_width(input int field);
    case (field)
      0: return 64;
      1: return 128;
      2: return 16;
      3: return 16;
      4: return 8;
      5: return 6;
      6: return 8;
      default: return 0;
    endcase
  endfunction

  // ACL_WRITE_NODE word check of the interface spec (level and row aside).
  function automatic bit node_is_bad(input int level, input ilx_cut_node_t node);
    int nbits;
    int last_row;
    int limit;
    case (node.kind)
      ACL_KIND_EMPTY: return 0;
      ACL_KIND_LEAF: return int'(node.child_base[RULE_ROW_W-1:0]) >= int'(RULE_ROWS);
      ACL_KIND_CUT: begin
        if (int'(node.field_a) > 6 || int'(node.field_b) > 6) return 1;
        nbits = int'(node.nbits_a) + int'(node.nbits_b);
        if (nbits > 6) return 1;
        if (node.nbits_a > 0 && int'(node.lsb_a) + int'(node.nbits_a) > spec_field_width(
                int'(node.field_a)
            ))
          return 1;
        if (node.nbits_b > 0 && int'(node.lsb_b) + int'(node.nbits_b) > spec_field_width(
                int'(node.field_b)
            ))
          return 1;
        last_row = int'(node.child_base) | ((1 << nbits) - 1);
        limit = (level == 5) ? int'(RULE_ROWS) : int'(CUT_DEPTH);
        return last_row >= limit;
      end
      default: return 1;
    endcase
  endfunction

  // Expected range check, from the command table of the interface spec.
  function automatic bit cmd_is_bad(input ilx_acl_cmd_t acl_cmd);
    /*verilator no_inline_task*/  // pure; one C++ function rather than a copy per call
    case (acl_cmd.opcode)
      OP_ACL_ALLOC: return acl_cmd.pool > 6 || acl_cmd.order > 6;
      OP_ACL_REBUILD: return acl_cmd.pool > 6;
      // a claim base past the pool is the allocator's BAD_BLOCK
      OP_ACL_CLAIM: return acl_cmd.pool > 6 || acl_cmd.order > 6;
      OP_ACL_FREE:
      return acl_cmd.pool > 6 || acl_cmd.order > 6 ||
               int'(acl_cmd.addr) >= ((acl_cmd.pool == 6) ? int'(RULE_ROWS) : int'(CUT_DEPTH));
      OP_ACL_WRITE_NODE:
      return int'(acl_cmd.pool) >= int'(CUT_LEVELS) || int'(acl_cmd.addr) >= int'(CUT_DEPTH) ||
          node_is_bad(
          int'(acl_cmd.pool), acl_cmd.node
      );
      OP_ACL_WRITE_RULE:
      return int'(acl_cmd.pool) >= int'(RULES_PER_BUCKET) || int'(acl_cmd.addr) >= int'(RULE_ROWS);
      OP_ACL_FLIP: begin
        if (int'(acl_cmd.table_id) >= int'(ACL_TABLES)) return 1;
        if (!acl_cmd.root.valid) return 0;
        case (acl_cmd.root.kind)
          ACL_KIND_EMPTY: return 0;
          ACL_KIND_CUT:   return int'(acl_cmd.root.row) >= int'(CUT_DEPTH);
          ACL_KIND_LEAF:  return int'(acl_cmd.root.row) >= int'(RULE_ROWS);
          default:        return 1;
        endcase
      end
      default: return 1;
    endcase
  endfunction

  // A node word that passes the checks, junk in the fields its kind ignores.
  function automatic ilx_cut_node_t random_node(input int level);
    ilx_cut_node_t node;
    int width_a;
    int width_b;
    int rows;
    int limit;
    node = ilx_cut_node_t'({$urandom, $urandom});
    node.kind = ilx_acl_kind_e'($urandom_range(2, 0));
    if (node.kind == ACL_KIND_LEAF) begin
      node.child_base[RULE_ROW_W-1:0] = RULE_ROW_W'($urandom_range(RULE_ROWS - 1, 0));
    end else if (node.kind == ACL_KIND_CUT) begin
      node.field_a = ilx_acl_field_e'($urandom_range(6, 0));
      node.field_b = ilx_acl_field_e'($urandom_range(6, 0));
      width_a = spec_field_width(int'(node.field_a));
      width_b = spec_field_width(int'(node.field_b));
      node.nbits_a = 3'($urandom_range(6, 0));
      node.nbits_b = 3'($urandom_range(6 - int'(node.nbits_a), 0));
      node.lsb_a = 7'($urandom_range(width_a - int'(node.nbits_a), 0));
      if (node.nbits_b > 0) node.lsb_b = 7'($urandom_range(width_b - int'(node.nbits_b), 0));
      rows = 1 << (int'(node.nbits_a) + int'(node.nbits_b));
      limit = (level == 5) ? int'(RULE_ROWS) : int'(CUT_DEPTH);
      node.child_base = CUT_PTR_W'($urandom_range(limit / rows - 1, 0) * rows);
    end
    return node;
  endfunction

  // One way to break a node command's word or level.
  function automatic void break_node(inout ilx_acl_cmd_t acl_cmd);
    int limit;
    limit = (acl_cmd.pool == 3'd5) ? int'(RULE_ROWS) : int'(CUT_DEPTH);
    case ($urandom_range(
        6, 0
    ))
      0: acl_cmd.pool = 3'($urandom_range(7, 6));
      1: acl_cmd.node.kind = ilx_acl_kind_e'(2'd3);
      2: begin
        acl_cmd.node.kind = ACL_KIND_CUT;
        if ($urandom_range(1, 0) == 1) acl_cmd.node.field_a = ilx_acl_field_e'(3'd7);
        else acl_cmd.node.field_b = ilx_acl_field_e'(3'd7);
      end
      3: begin
        acl_cmd.node.kind = ACL_KIND_CUT;
        acl_cmd.node.nbits_a = 3'($urandom_range(7, 1));
        acl_cmd.node.nbits_b = 3'($urandom_range(7, 7 - int'(acl_cmd.node.nbits_a)));
      end
      4: begin
        acl_cmd.node.kind = ACL_KIND_CUT;
        acl_cmd.node.nbits_a = 3'($urandom_range(6, 1));
        acl_cmd.node.lsb_a = 7'($urandom_range(127, spec_field_width(int'(acl_cmd.node.field_a)) -
                                               int'(acl_cmd.node.nbits_a) + 1));
      end
      5: begin
        acl_cmd.node.kind = ACL_KIND_CUT;
        acl_cmd.node.child_base = CUT_PTR_W'($urandom_range(4095, limit));
      end
      default: begin
        acl_cmd.node.kind = ACL_KIND_LEAF;
        acl_cmd.node.child_base[RULE_ROW_W-1:0] = RULE_ROW_W'($urandom_range(1023, RULE_ROWS));
      end
    endcase
  endfunction

  function automatic ilx_acl_cmd_t random_acl_cmd(input int tag, input int bad_percent,
                                                  input int flip_percent);
    ilx_acl_cmd_t acl_cmd;
    int pick;
    bit make_bad;
    acl_cmd = ilx_acl_cmd_t'({
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    });
    acl_cmd.tag = TAG_W'(tag);
    make_bad = $urandom_range(99, 0) < bad_percent;
    pick = $urandom_range(99, 0);
    if (pick < flip_percent) acl_cmd.opcode = OP_ACL_FLIP;
    else if (pick < flip_percent + 12) acl_cmd.opcode = OP_ACL_ALLOC;
    else if (pick < flip_percent + 22) acl_cmd.opcode = OP_ACL_FREE;
    else if (pick < flip_percent + 60) acl_cmd.opcode = OP_ACL_WRITE_NODE;
    else acl_cmd.opcode = OP_ACL_WRITE_RULE;
    acl_cmd.order = 3'($urandom_range(6, 0));
    case (acl_cmd.opcode)
      OP_ACL_ALLOC, OP_ACL_FREE: acl_cmd.pool = 3'($urandom_range(6, 0));
      OP_ACL_WRITE_NODE: acl_cmd.pool = 3'($urandom_range(CUT_LEVELS - 1, 0));
      default: acl_cmd.pool = 3'($urandom_range(RULES_PER_BUCKET - 1, 0));
    endcase
    acl_cmd.addr = CUT_PTR_W'($urandom_range(
        (acl_cmd.opcode == OP_ACL_WRITE_RULE ||
                                          (acl_cmd.opcode == OP_ACL_FREE && acl_cmd.pool == 6)) ?
                                         RULE_ROWS - 1 : CUT_DEPTH - 1,
        0
    ));
    acl_cmd.table_id = ACL_TABLE_W'($urandom_range(ACL_TABLES - 1, 0));
    acl_cmd.root.kind = ilx_acl_kind_e'($urandom_range(2, 0));
    acl_cmd.root.row = CUT_PTR_W'($urandom_range(RULE_ROWS - 1, 0));
    if (acl_cmd.opcode == OP_ACL_WRITE_NODE) acl_cmd.node = random_node(int'(acl_cmd.pool));
    if (make_bad && acl_cmd.opcode == OP_ACL_WRITE_NODE && $urandom_range(1, 0) == 1) begin
      break_node(acl_cmd);
    end else if (make_bad) begin
      case ($urandom_range(
          5, 0
      ))
        0:
        acl_cmd.pool = (acl_cmd.opcode == OP_ACL_WRITE_RULE) ?
            3'($urandom_range(7, (RULES_PER_BUCKET < 8) ? RULES_PER_BUCKET : 7)) : 3'd7;
        1: acl_cmd.order = 3'd7;
        2: acl_cmd.addr = CUT_PTR_W'($urandom_range(4095, CUT_DEPTH));
        3: acl_cmd.table_id = ACL_TABLE_W'($urandom_range(63, ACL_TABLES));
        4: begin
          acl_cmd.root.valid = 1'b1;
          acl_cmd.root.kind  = ilx_acl_kind_e'(2'd3);
        end
        default: acl_cmd.opcode = OP_ROUTE_INSERT;  // not an ACL opcode
      endcase
    end
    return acl_cmd;
  endfunction

  function automatic bit acl_all_done();
    foreach (cmds[i]) if (cmds[i].cpl_cycle < 0) return 0;
    return next_cmd >= cmds.size();
  endfunction

  // One cycle of every stub and monitor.
  task automatic acl_cycle();
    ilx_acl_cmd_t head;
    bit present;
    int b;
    cyc++;
    // --- inputs for this cycle ------------------------------------------------
    present = 0;
    if (next_cmd < cmds.size()) begin
      head = cmds[next_cmd].cmd;
      if (gap > 0) begin
        gap--;
      end else if (!obey_depth || !is_write(
              head
          ) || cmds[next_cmd].bad || bank_outstanding[bank_of(
              head
          )] < int'(ACL_STAGE_DEPTH)) begin
        present = 1;
      end
    end
    cmd_valid = present;
    if (present && !cmds[next_cmd].presented) begin
      cmds[next_cmd].presented = 1;
      cmds[next_cmd].accept_epoch_min = epoch;
    end
    cmd = present ? cmds[next_cmd].cmd : ilx_acl_cmd_t'({$urandom, $urandom});
    cpl_ready = $urandom_range(99, 0) < cpl_ready_percent;
    for (int p = 0; p < int'(NUM_ACL_POOLS); p++) begin
      alloc_req_ready[p] = $urandom_range(2, 0) != 0;
      alloc_rsp_valid[p] = (alloc_wait_cmd[p] >= 0) && (alloc_due[p] == cyc);
      alloc_rsp[p] = '0;
      if (alloc_rsp_valid[p]) begin
        case (cmds[alloc_wait_cmd[p]].exp_status)
          ST_OK:        alloc_rsp[p].status = ALLOC_OK;
          ST_ECC_ERROR: alloc_rsp[p].status = ALLOC_ECC;
          // a claim refused, or a repair step the pool refuses
          ST_BAD_BLOCK, ST_BAD_COMMAND: alloc_rsp[p].status = ALLOC_BAD_BLOCK;
          default:      alloc_rsp[p].status = ALLOC_OOM;
        endcase
        alloc_rsp[p].base   = BLOCK_PTR_W'(cmds[alloc_wait_cmd[p]].exp_data);
        alloc_wait_cmd[p]   = -1;
      end
    end
    dfl_ready = $urandom_range(2, 0) != 0;
    dfl_rsp_valid = (dfl_wait_cmd >= 0) && (dfl_due == cyc);
    dfl_rsp = ALLOC_OK;
    if (dfl_rsp_valid) begin
      case (cmds[dfl_wait_cmd].exp_status)
        ST_OK:        dfl_rsp = ALLOC_OK;
        ST_ECC_ERROR: dfl_rsp = ALLOC_ECC;
        default:      dfl_rsp = ALLOC_BAD_BLOCK;
      endcase
      dfl_wait_cmd = -1;
    end
    for (int l = 0; l < int'(CUT_LEVELS); l++) begin
      cut_ack[l] = cut_req[l].valid && ($urandom_range(99, 0) < ack_percent);
    end
    for (int r = 0; r < int'(RULES_PER_BUCKET); r++) begin
      rule_ack[r] = rule_req[r].valid && ($urandom_range(99, 0) < ack_percent);
    end
    older_inflight = $urandom_range(3, 0) == 0;
    // route engine: request, wait for the grant, write a few cycles later
    route_vis_done = 1'b0;
    case (route_state)
      0:
      if (route_always || $urandom_range(19, 0) == 0) begin
        route_req   = 1'b1;
        route_state = 1;
      end
      1:
      if (route_gnt) begin
        route_state = 2;
        route_delay = $urandom_range(6, 0);
      end
      2: begin
        if (route_delay == 0) begin
          route_vis_done = 1'b1;
          route_state = 3;
        end else begin
          route_delay--;
        end
      end
      default: begin
        // the cycle after the write: the new epoch is seen, the request drops
        route_req   = 1'b0;
        route_state = 0;
      end
    endcase
    #1;
    // --- what transfers at the coming edge --------------------------------------
    check(!(route_gnt && root_wr.valid), "route grant and flip root write together");
    if (route_vis_done) route_grants++;
    for (int l = 0; l < int'(NUM_BANKS); l++) begin
      bit ack;
      logic [CUT_PTR_W-1:0] addr;
      int idx;
      if (l < int'(CUT_LEVELS)) begin
        ack  = cut_ack[l];
        addr = cut_req[l].addr;
      end else begin
        ack  = rule_ack[l-CUT_LEVELS];
        addr = CUT_PTR_W'(rule_req[l-CUT_LEVELS].addr);
      end
      if (ack) begin
        check(bank_writes[l].size() > 0, $sformatf("bank %0d wrote with nothing staged", l));
        if (bank_writes[l].size() > 0) begin
          idx = bank_writes[l].pop_front();
          check(addr == cmds[idx].cmd.addr, $sformatf(
                "bank %0d write to row %0d, expected %0d", l, addr, cmds[idx].cmd.addr));
          if (l < int'(CUT_LEVELS)) begin
            check(cut_req[l].data == cmds[idx].cmd.node, $sformatf("bank %0d node data", l));
          end else begin
            check(rule_req[l-CUT_LEVELS].data == cmds[idx].cmd.rule, $sformatf(
                  "bank %0d rule data", l));
          end
          cmds[idx].done_cycle = cyc;
        end
      end
    end
    for (int p = 0; p < int'(NUM_ACL_POOLS); p++) begin
      if (alloc_req_valid[p] && alloc_req_ready[p]) begin
        bit req_ok;
        case (cmd.opcode)
          OP_ACL_ALLOC: req_ok = alloc_req[p].op == ALLOC_OP_ALLOC && alloc_req[p].order == cmd.order;
          OP_ACL_REBUILD:
          req_ok = alloc_req[p].op == (cmd.order[0] ? ALLOC_OP_RB_END : ALLOC_OP_RB_OPEN);
          OP_ACL_CLAIM:
          req_ok = alloc_req[p].op == ALLOC_OP_CLAIM && alloc_req[p].order == cmd.order &&
              alloc_req[p].base == BLOCK_PTR_W'(cmd.addr);
          default: req_ok = 0;
        endcase
        check(present && int'(cmd.pool) == p && req_ok,
              $sformatf("allocator request on pool %0d does not match the command", p));
        alloc_wait_cmd[p] = next_cmd;
        alloc_due[p] = cyc + $urandom_range(4, 1);
      end
    end
    if (dfl_valid && dfl_ready) begin
      check(
          present && cmd.opcode == OP_ACL_FREE &&
            int'(dfl.pool) == int'(POOL_CUT0) + int'(cmd.pool) &&
            dfl.base == BLOCK_PTR_W'(cmd.addr) && dfl.order == cmd.order &&
            dfl.epoch >= cmds[next_cmd].accept_epoch_min && dfl.epoch <= epoch,
          "deferred free entry does not match the command and epoch");
      dfl_wait_cmd = next_cmd;
      dfl_due = cyc + $urandom_range(3, 1);
    end
    if (root_wr.valid) begin
      check(
          present && cmd.opcode == OP_ACL_FLIP && root_wr.table_id == cmd.table_id &&
            root_wr.root == cmd.root,
          "root write does not match the flip at the head");
      for (int i = 0; i < next_cmd; i++) begin
        if (is_write(cmds[i].cmd) && !cmds[i].bad) begin
          check(cmds[i].done_cycle >= 0 && cmds[i].done_cycle < cyc, $sformatf(
                "flip %0d before write %0d was in memory", next_cmd, i));
        end
      end
      cmds[next_cmd].done_cycle = cyc;
      cmds[next_cmd].flip_epoch = epoch + 1;
      flips_done++;
    end
    if (present && cmd_ready) begin
      cmds[next_cmd].accept_cycle = cyc;
      cmds[next_cmd].accept_epoch = epoch;
      for (int i = 0; i < next_cmd; i++) begin
        if (cmds[i].cmd.opcode == OP_ACL_FLIP && !cmds[i].bad) begin
          check(cmds[i].done_cycle >= 0 && cmds[i].done_cycle < cyc, $sformatf(
                "command %0d taken before flip %0d took effect", next_cmd, i));
        end
      end
      if (is_write(cmd) && !cmds[next_cmd].bad) begin
        bank_writes[bank_of(cmd)].push_back(next_cmd);
        bank_outstanding[bank_of(cmd)]++;
      end
      next_cmd++;
      gap = ($urandom_range(3, 0) == 0) ? $urandom_range(5, 1) : 0;
    end
    if (cpl_valid && cpl_ready) begin
      int idx = int'(cpl.tag);
      check(idx < cmds.size() && cmds[idx].cpl_cycle < 0, $sformatf(
            "completion for tag %0d unexpected or repeated", idx));
      if (idx < cmds.size() && cmds[idx].cpl_cycle < 0) begin
        acl_cmd_rec_t rec = cmds[idx];
        cmds[idx].cpl_cycle = cyc;
        check(rec.accept_cycle >= 0, $sformatf("completion of %0d before it was taken", idx));
        check(cpl.opcode == rec.cmd.opcode, $sformatf("completion %0d opcode %0d", idx, cpl.opcode
              ));
        if (rec.bad) begin
          check(cpl.status == ST_BAD_COMMAND, $sformatf(
                "command %0d: status %0d, expected BAD_COMMAND", idx, cpl.status));
        end else begin
          case (rec.cmd.opcode)
            OP_ACL_ALLOC: begin
              check(cpl.status == rec.exp_status, $sformatf("ALLOC %0d status %0d", idx, cpl.status
                    ));
              check(cpl.data == ((rec.exp_status == ST_OK) ? rec.exp_data : 32'd0), $sformatf(
                    "ALLOC %0d data %0h", idx, cpl.data));
            end
            OP_ACL_FREE:
            check(cpl.status == rec.exp_status, $sformatf("FREE %0d status %0d", idx, cpl.status));
            OP_ACL_REBUILD, OP_ACL_CLAIM: begin
              check(cpl.status == rec.exp_status, $sformatf("REBUILD/CLAIM %0d status %0d", idx,
                                                            cpl.status));
              check(cpl.data == ((rec.exp_status == ST_OK && rec.cmd.opcode == OP_ACL_REBUILD) ?
                                 rec.exp_data : 32'd0), $sformatf("REBUILD/CLAIM %0d data %0h", idx,
                                                                  cpl.data));
            end
            OP_ACL_FLIP: begin
              check(cpl.status == ST_OK, $sformatf("FLIP %0d status %0d", idx, cpl.status));
              for (int i = 0; i < idx; i++) begin
                check(!is_write(cmds[i].cmd) || cmds[i].cpl_cycle >= 0, $sformatf(
                      "FLIP %0d completed before write %0d", idx, i));
              end
              check(rec.done_cycle >= 0 && cpl.epoch == rec.flip_epoch, $sformatf(
                    "FLIP %0d epoch %0d, expected %0d", idx, cpl.epoch, rec.flip_epoch));
            end
            default: begin
              check(cpl.status == ST_OK, $sformatf("write %0d status %0d", idx, cpl.status));
              check(rec.done_cycle >= 0 && rec.done_cycle < cyc, $sformatf(
                    "write %0d completed before it was in memory", idx));
            end
          endcase
        end
        if (rec.cmd.opcode != OP_ACL_FLIP || rec.bad) begin
          check(cpl.epoch >= rec.accept_epoch_min && cpl.epoch <= epoch, $sformatf(
                "completion %0d epoch %0d outside [%0d, %0d]",
                idx,
                cpl.epoch,
                rec.accept_epoch_min,
                epoch
                ));
        end
        if (is_write(rec.cmd) && !rec.bad) begin
          b = bank_of(rec.cmd);
          check(idx > bank_last_cpl[b], $sformatf("bank %0d completions out of order", b));
          bank_last_cpl[b] = idx;
          bank_outstanding[b]--;
        end else begin
          check(idx > last_ordered, $sformatf(
                "completion %0d after %0d: out of order", idx, last_ordered));
          last_ordered = idx;
        end
      end
    end
    // busy while any taken command has not completed
    begin
      bit open = 0;
      foreach (cmds[i]) if (cmds[i].accept_cycle >= 0 && cmds[i].cpl_cycle < 0) open = 1;
      check(!open || acl_busy, "ACL busy low with a command outstanding");
    end
  endtask

  task automatic test_acl_commands(input string name, input int count, input int bad_percent,
                                   input int flip_percent, input int ack_pct, input int ready_pct,
                                   input bit obey, input bit route_busy);
    int limit;
    slot_ratio = SLOT_RATIO_W'(16);
    reset_dut();
    cmds.delete();
    if (directed.size() > 0) count = directed.size();
    for (int i = 0; i < count; i++) begin
      acl_cmd_rec_t rec;
      rec.cmd = random_acl_cmd(i, bad_percent, flip_percent);
      if (directed.size() > 0) begin
        rec.cmd = directed[i];
        rec.cmd.tag = TAG_W'(i);
      end
      rec.bad = cmd_is_bad(rec.cmd);
      rec.accept_cycle = -1;
      rec.done_cycle = -1;
      rec.cpl_cycle = -1;
      rec.accept_epoch = '0;
      rec.accept_epoch_min = '0;
      rec.presented = 0;
      rec.flip_epoch = '0;
      rec.exp_status = ($urandom_range(4, 0) == 0) ?
          ((rec.cmd.opcode == OP_ACL_ALLOC) ? ST_OUT_OF_MEMORY : ST_BAD_BLOCK) : ST_OK;
      // a free into a superblock with an unreadable map word
      if (rec.cmd.opcode == OP_ACL_FREE && $urandom_range(5, 0) == 0) rec.exp_status = ST_ECC_ERROR;
      if (directed.size() > 0) rec.exp_status = directed_status[i];
      rec.exp_data = 32'($urandom_range((rec.cmd.pool == 6) ? RULE_ROWS - 1 : CUT_DEPTH - 1, 0));
      cmds.push_back(rec);
    end
    next_cmd = 0;
    gap = 0;
    cyc = 0;
    last_ordered = -1;
    for (int b = 0; b < int'(NUM_BANKS); b++) begin
      bank_last_cpl[b] = -1;
      bank_writes[b].delete();
      bank_outstanding[b] = 0;
    end
    for (int p = 0; p < int'(NUM_ACL_POOLS); p++) alloc_wait_cmd[p] = -1;
    dfl_wait_cmd = -1;
    ack_percent = ack_pct;
    cpl_ready_percent = ready_pct;
    obey_depth = obey;
    route_state = 0;
    route_grants = 0;
    flips_done = 0;
    route_always = route_busy;
    route_req = 1'b0;
    limit = 400 * cmds.size() + 1000;
    while (!acl_all_done() && cyc < limit) begin
      acl_cycle();
      @(negedge clk);
    end
    check(acl_all_done(), $sformatf(
          "%s: %0d of %0d commands taken, not all completed", name, next_cmd, count));
    // finish any route write in progress, then all quiet
    while (route_state != 0) begin
      route_always = 0;
      acl_cycle();
      @(negedge clk);
    end
    cmd_valid = 1'b0;
    repeat (4) @(negedge clk);
    check(!acl_busy, "ACL busy after every command completed");
    $display("%s: %0d commands, %0d flips, %0d route writes, %0d cycles, epoch %0d", name, count,
             flips_done, route_grants, cyc, epoch);
    check(epoch == EPOCH_W'(flips_done + route_grants), "epoch is not the count of visible writes");
    route_req = 1'b0;
    older_inflight = 1'b0;
    directed.delete();
    directed_status.delete();
    finish_test(name);
  endtask

  // ---------------------------------------------------------------------------
  // Directed ACL_WRITE_NODE range cases at the limits of each check, and the
  // allocator answers to ACL_FREE. Expectations are the spec's, and the model
  // in cmd_is_bad must agree with each.
  // ---------------------------------------------------------------------------
  function automatic ilx_cut_node_t cut_word(input int field_a, input int lsb_a, input int nbits_a,
                                             input int field_b, input int lsb_b, input int nbits_b,
                                             input int child_base);
    ilx_cut_node_t node;
    node = '0;
    node.kind = ACL_KIND_CUT;
    node.field_a = ilx_acl_field_e'(field_a);
    node.lsb_a = 7'(lsb_a);
    node.nbits_a = 3'(nbits_a);
    node.field_b = ilx_acl_field_e'(field_b);
    node.lsb_b = 7'(lsb_b);
    node.nbits_b = 3'(nbits_b);
    node.child_base = CUT_PTR_W'(child_base);
    return node;
  endfunction

  function automatic ilx_cut_node_t leaf_word(input int child_base);
    ilx_cut_node_t node;
    node = ilx_cut_node_t'({$urandom, $urandom});  // a leaf ignores all but its bucket
    node.kind = ACL_KIND_LEAF;
    node.child_base = CUT_PTR_W'(child_base);
    return node;
  endfunction

  task automatic add_node(input int level, input int row, input ilx_cut_node_t node,
                          input bit expect_bad);
    ilx_acl_cmd_t acl_cmd;
    acl_cmd = '0;
    acl_cmd.opcode = OP_ACL_WRITE_NODE;
    acl_cmd.pool = 3'(level);
    acl_cmd.addr = CUT_PTR_W'(row);
    acl_cmd.node = node;
    check(cmd_is_bad(acl_cmd) == expect_bad, $sformatf(
          "model: node case %0d (level %0d row %0d %p) bad %0d, spec says %0d",
          directed.size(),
          level,
          row,
          node,
          cmd_is_bad(
              acl_cmd
          ),
          expect_bad
          ));
    directed.push_back(acl_cmd);
    directed_status.push_back(ST_OK);
  endtask

  task automatic test_node_ranges();
    ilx_cut_node_t node;
    // field widths: lsb + nbits at the width passes, one past fails
    add_node(0, 0, cut_word(1, 122, 6, 0, 0, 0, 448), 0);  // dst, rows 448..511
    add_node(0, 1, cut_word(1, 123, 6, 0, 0, 0, 448), 1);
    add_node(1, 0, cut_word(0, 58, 6, 0, 0, 0, 0), 0);  // src
    add_node(1, 1, cut_word(0, 59, 6, 0, 0, 0, 0), 1);
    add_node(2, 0, cut_word(2, 10, 6, 0, 0, 0, 64), 0);  // sport
    add_node(2, 1, cut_word(2, 11, 6, 0, 0, 0, 64), 1);
    add_node(2, 2, cut_word(3, 15, 1, 0, 0, 0, 2), 0);  // dport
    add_node(2, 3, cut_word(3, 16, 1, 0, 0, 0, 2), 1);
    add_node(3, 0, cut_word(4, 2, 6, 0, 0, 0, 0), 0);  // proto
    add_node(3, 1, cut_word(4, 3, 6, 0, 0, 0, 0), 1);
    add_node(3, 2, cut_word(5, 0, 6, 0, 0, 0, 0), 0);  // dscp
    add_node(3, 3, cut_word(5, 1, 6, 0, 0, 0, 0), 1);
    add_node(3, 4, cut_word(6, 7, 1, 0, 0, 0, 0), 0);  // tcp_flags
    add_node(3, 5, cut_word(6, 8, 1, 0, 0, 0, 0), 1);
    add_node(3, 6, cut_word(6, 2, 3, 5, 3, 3, 0), 0);  // two fields, at both limits
    add_node(3, 7, cut_word(6, 2, 3, 5, 4, 3, 0), 1);
    // a window of 0 bits: lsb is free, the field code is not
    add_node(4, 0, cut_word(1, 0, 2, 3, 127, 0, 4), 0);
    add_node(4, 1, cut_word(1, 0, 2, 7, 0, 0, 4), 1);
    add_node(4, 2, cut_word(7, 0, 0, 1, 0, 2, 4), 1);
    add_node(4, 3, cut_word(7, 0, 2, 1, 0, 2, 4), 1);
    // at most 6 bits in all
    add_node(4, 4, cut_word(1, 0, 3, 0, 0, 3, 64), 0);
    add_node(4, 5, cut_word(1, 0, 4, 0, 0, 3, 128), 1);
    add_node(4, 6, cut_word(1, 0, 7, 0, 0, 0, 128), 1);
    add_node(4, 7, cut_word(1, 0, 0, 0, 0, 7, 128), 1);
    // child rows inside the next cut bank (CUT_DEPTH rows)
    add_node(4, 8, cut_word(1, 0, 6, 0, 0, 0, 449), 0);  // 449 | 63 = 511
    add_node(4, 9, cut_word(1, 0, 0, 0, 0, 0, 511), 0);
    add_node(4, 10, cut_word(1, 0, 0, 0, 0, 0, 512), 1);
    add_node(4, 11, cut_word(1, 0, 5, 0, 0, 0, 496), 0);
    add_node(4, 12, cut_word(1, 0, 1, 0, 0, 0, 4095), 1);
    add_node(0, 2, cut_word(1, 0, 1, 0, 0, 0, 2048), 1);
    // level 5: a cut names buckets, inside RULE_ROWS rows
    add_node(5, 0, cut_word(1, 60, 6, 0, 0, 0, 192), 0);  // buckets 192..255
    add_node(5, 1, cut_word(1, 60, 6, 0, 0, 0, 448), 1);  // fine one level up
    add_node(5, 2, cut_word(1, 60, 1, 0, 0, 0, 256), 1);
    add_node(5, 3, cut_word(1, 60, 1, 0, 0, 0, 254), 0);
    add_node(5, 4, cut_word(1, 60, 0, 0, 0, 0, 255), 0);
    add_node(5, 5, cut_word(2, 0, 3, 4, 0, 3, 128), 0);
    add_node(5, 6, cut_word(2, 0, 3, 4, 0, 3, 1024), 1);
    // leaves: bucket inside RULE_ROWS; other fields ignored
    add_node(1, 2, leaf_word(255), 0);
    add_node(1, 3, leaf_word(256), 1);
    add_node(5, 7, leaf_word(0), 0);
    add_node(5, 8, leaf_word(1023), 1);
    add_node(2, 4, leaf_word('hC05), 0);  // bucket 5
    // kind, level and row
    node = ilx_cut_node_t'({$urandom, $urandom});
    node.kind = ACL_KIND_EMPTY;
    add_node(2, 5, node, 0);  // empty: fields ignored
    node.kind = ilx_acl_kind_e'(2'd3);
    add_node(2, 6, node, 1);
    add_node(6, 0, leaf_word(1), 1);
    add_node(7, 0, leaf_word(1), 1);
    add_node(3, 511, leaf_word(1), 0);
    add_node(3, 512, leaf_word(1), 1);
    add_node(0, 4095, leaf_word(1), 1);
    // writes keep their order with the bad ones dropped between them
    test_acl_commands("acl_write_node_ranges", 0, 0, 0, 60, 80, 1'b1, 1'b0);
  endtask

  // ACL_WRITE_RULE range cases: every bank of the 3-bit field (banks at or past
  // RULES_PER_BUCKET complete BAD_COMMAND, nothing staged), rows at RULE_ROWS - 1
  // and RULE_ROWS; a flip behind them waits only for the good writes.
  task automatic add_rule(input int bank, input int row, input bit expect_bad);
    ilx_acl_cmd_t acl_cmd;
    acl_cmd = '0;
    acl_cmd.opcode = OP_ACL_WRITE_RULE;
    acl_cmd.pool = 3'(bank);
    acl_cmd.addr = CUT_PTR_W'(row);
    acl_cmd.rule = ilx_rule_t'({12{$urandom}});
    check(cmd_is_bad(acl_cmd) == expect_bad, $sformatf(
          "model: rule case bank %0d row %0d bad %0d, spec says %0d",
          bank,
          row,
          cmd_is_bad(
              acl_cmd
          ),
          expect_bad
          ));
    directed.push_back(acl_cmd);
    directed_status.push_back(ST_OK);
  endtask

  task automatic test_rule_ranges();
    ilx_acl_cmd_t flip;
    for (int round = 0; round < 2; round++) begin
      for (int bank = 0; bank < 8; bank++) begin
        add_rule(bank, RULE_ROWS - 1 - round, bank >= int'(RULES_PER_BUCKET));
        add_rule(bank, RULE_ROWS + round, 1);
        add_rule(bank, 1023, 1);
      end
      for (int bank = 7; bank >= 0; bank--) begin
        add_rule(bank, bank + 8 * round, bank >= int'(RULES_PER_BUCKET));
      end
      flip = '0;
      flip.opcode = OP_ACL_FLIP;
      flip.table_id = ACL_TABLE_W'(round);
      flip.root = '{
          valid: 1'b1,
          kind: ACL_KIND_LEAF,
          row: CUT_PTR_W'(3),
          default_action: 16'h1234
      };
      directed.push_back(flip);
      directed_status.push_back(ST_OK);
    end
    test_acl_commands("acl_write_rule_ranges", 0, 0, 0, 60, 80, 1'b1, 1'b0);
  endtask

  // ACL_FREE completions from the allocator's check: OK, BAD_BLOCK, and
  // ECC_ERROR when the superblock's map word was unreadable.
  task automatic test_free_status();
    ilx_status_e answers[3] = '{ST_OK, ST_BAD_BLOCK, ST_ECC_ERROR};
    for (int i = 0; i < 24; i++) begin
      ilx_acl_cmd_t acl_cmd;
      acl_cmd = '0;
      acl_cmd.opcode = OP_ACL_FREE;
      acl_cmd.pool = 3'(i % 7);
      acl_cmd.order = 3'(i % 3);
      acl_cmd.addr = CUT_PTR_W'(4 * i);
      directed.push_back(acl_cmd);
      directed_status.push_back(answers[i%3]);
    end
    test_acl_commands("acl_free_ecc", 0, 0, 0, 60, 80, 1'b1, 1'b0);
  endtask

  // Pool repair: ACL_REBUILD start/end and ACL_CLAIM go to the named pool's
  // port with their phase, base and order; the allocator's answers map to OK,
  // BAD_COMMAND (a step the pool refuses), BAD_BLOCK and ECC_ERROR; range
  // errors are BAD_COMMAND; they keep their place among ALLOC, FREE, writes
  // and flips.
  task automatic add_acl(input ilx_opcode_e opcode, input int pool, input int order,
                         input int addr, input ilx_status_e answer);
    ilx_acl_cmd_t acl_cmd;
    acl_cmd = '0;
    acl_cmd.opcode = opcode;
    acl_cmd.pool = 3'(pool);
    acl_cmd.order = 3'(order);
    acl_cmd.addr = CUT_PTR_W'(addr);
    if (opcode == OP_ACL_WRITE_RULE) acl_cmd.rule = ilx_rule_t'({12{$urandom}});
    directed.push_back(acl_cmd);
    directed_status.push_back(answer);
  endtask

  task automatic test_repair_commands();
    for (int round = 0; round < 3; round++) begin
      for (int p = 0; p < 7; p++) begin
        add_acl(OP_ACL_REBUILD, p, 0, 0, ST_OK);  // start
        add_acl(OP_ACL_CLAIM, p, 3, 8 * p, ST_OK);
        add_acl(OP_ACL_CLAIM, p, 0, 4095, ST_BAD_BLOCK);  // past the pool: the allocator's
        add_acl(OP_ACL_CLAIM, p, 2, 64, ST_ECC_ERROR);
        add_acl(OP_ACL_WRITE_RULE, p, 0, 5 + p, ST_OK);
        add_acl(OP_ACL_ALLOC, p, 1, 0, ST_OK);
        add_acl(OP_ACL_REBUILD, p, 0, 0, ST_BAD_COMMAND);  // start twice
        add_acl(OP_ACL_REBUILD, p, 1, 0, ST_OK);  // end
        add_acl(OP_ACL_REBUILD, p, 1, 0, ST_BAD_COMMAND);  // end twice
        add_acl(OP_ACL_FREE, p, 3, 8 * p, ST_OK);
      end
      add_acl(OP_ACL_REBUILD, 7, 0, 0, ST_OK);  // pool out of range
      add_acl(OP_ACL_CLAIM, 7, 0, 0, ST_OK);
      add_acl(OP_ACL_CLAIM, 2, 7, 0, ST_OK);  // order out of range
    end
    test_acl_commands("acl_repair_commands", 0, 0, 0, 60, 80, 1'b1, 1'b0);
  endtask

  // ACL work pending and no route work: reserved slots still come.
  task automatic test_acl_reserved();
    int pulses = 0;
    slot_ratio = SLOT_RATIO_W'(16);
    reset_dut();
    cmd = '0;
    cmd.opcode = OP_ACL_WRITE_RULE;
    cmd.pool = 3'd2;
    cmd.addr = CUT_PTR_W'(5);
    cmd.tag = 16'd77;
    cmd_valid = 1'b1;
    for (int l = 0; l < int'(CUT_LEVELS); l++) cut_ack[l] = 1'b0;
    for (int b = 0; b < int'(RULES_PER_BUCKET); b++) rule_ack[b] = 1'b0;
    #1;
    check(cmd_ready, "write not taken into an empty queue");
    @(negedge clk);
    cmd_valid = 1'b0;
    repeat (160) begin
      @(negedge clk);
      if (reserved) pulses++;
      check(acl_busy, "ACL busy low with a write staged");
      check(rule_req[2].valid && rule_req[2].addr == 10'd5, "staged write not presented");
    end
    check(pulses == 10, $sformatf("%0d reserved cycles in 160 at ratio 16", pulses));
    rule_ack[2] = 1'b1;
    @(negedge clk);
    rule_ack[2] = 1'b0;
    repeat (3) @(negedge clk);
    check(!acl_busy, "ACL busy after the write completed");
    finish_test("acl_reserved_slots");
  endtask


  // ---------------------------------------------------------------------------
  // Rule staging RAM. Directed writes into rule banks whose ports are held,
  // then released with every slot free and the completion output ready.
  // ---------------------------------------------------------------------------
  ilx_ecc_evt_t ecc_seen[$];  // staging ECC events, in order

  always @(posedge clk) begin
    if (rst_n && stage_ecc.valid) ecc_seen.push_back(stage_ecc);
  end

  function automatic ilx_rule_t random_rule();
    ilx_rule_t rule;
    rule = ilx_rule_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                        $urandom, $urandom, $urandom, $urandom, $urandom});
    rule.valid = 1'b1;
    return rule;
  endfunction

  // Presents one ACL_WRITE_RULE until taken.
  task automatic stage_rule(input int bank, input int row, input ilx_rule_t rule,
                            input int tag);
    cmd = '0;
    cmd.opcode = OP_ACL_WRITE_RULE;
    cmd.pool = 3'(bank);
    cmd.addr = CUT_PTR_W'(row);
    cmd.rule = rule;
    cmd.tag = TAG_W'(tag);
    cmd_valid = 1'b1;
    #1;
    while (!cmd_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    cmd_valid = 1'b0;
  endtask

  typedef struct {
    int          bank;
    int          row;
    ilx_rule_t   rule;      // as the bank must see it
    ilx_status_e status;
  } staged_t;

  // Acks every request at once and takes every completion; checks each bank's
  // writes in order with their data, and each completion's status. Returns
  // the cycles from the release to the last completion.
  task automatic drain_rules(ref staged_t expect_q[$], output int cycles);
    staged_t     per_bank [RULES_PER_BUCKET][$];
    ilx_status_e status_of[int];
    int          acked = 0;
    int          completed = 0;
    int          total;
    foreach (expect_q[i]) begin
      per_bank[expect_q[i].bank].push_back(expect_q[i]);
      status_of[i] = expect_q[i].status;
    end
    total = expect_q.size();
    cpl_ready = 1'b1;
    cycles = 0;
    while (completed < total && cycles < 20 * total + 50) begin
      for (int b = 0; b < int'(RULES_PER_BUCKET); b++) rule_ack[b] = rule_req[b].valid;
      #1;
      for (int b = 0; b < int'(RULES_PER_BUCKET); b++) begin
        if (rule_ack[b]) begin
          check(per_bank[b].size() > 0, $sformatf("rule bank %0d wrote with nothing staged", b));
          if (per_bank[b].size() > 0) begin
            staged_t w = per_bank[b].pop_front();
            check(int'(rule_req[b].addr) == w.row, $sformatf(
                  "rule bank %0d row %0d, expected %0d", b, rule_req[b].addr, w.row));
            check(rule_req[b].data == w.rule, $sformatf("rule bank %0d data of row %0d", b, w.row));
            acked++;
          end
        end
      end
      if (cpl_valid) begin
        check(cpl.opcode == OP_ACL_WRITE_RULE && status_of.exists(int'(cpl.tag)), $sformatf(
              "unexpected completion tag %0d opcode %0d", cpl.tag, cpl.opcode));
        if (status_of.exists(int'(cpl.tag))) begin
          check(cpl.status == status_of[int'(cpl.tag)], $sformatf(
                "write tag %0d status %0d, expected %0d", cpl.tag, cpl.status,
                status_of[int'(cpl.tag)]));
          status_of.delete(int'(cpl.tag));
        end
        completed++;
      end
      @(negedge clk);
      cycles++;
    end
    for (int b = 0; b < int'(RULES_PER_BUCKET); b++) rule_ack[b] = 1'b0;
    check(completed == total && acked == total, $sformatf(
          "%0d of %0d writes done, %0d completed", acked, total, completed));
  endtask

  // Every rule bank full, then released: the writes leave at the completion
  // port's rate of one a cycle.
  task automatic test_rule_burst();
    staged_t expect_q[$];
    int      cycles;
    int      total = int'(RULES_PER_BUCKET * ACL_STAGE_DEPTH);
    slot_ratio = SLOT_RATIO_W'(64);
    reset_dut();
    for (int b = 0; b < int'(RULES_PER_BUCKET); b++) rule_ack[b] = 1'b0;
    for (int d = 0; d < int'(ACL_STAGE_DEPTH); d++) begin
      for (int b = 0; b < int'(RULES_PER_BUCKET); b++) begin
        staged_t w;
        w.bank = b;
        w.row = $urandom_range(RULE_ROWS - 1, 0);
        w.rule = random_rule();
        w.status = ST_OK;
        stage_rule(b, w.row, w.rule, expect_q.size());
        expect_q.push_back(w);
      end
    end
    drain_rules(expect_q, cycles);
    $display("rule_burst: %0d writes over %0d banks drained in %0d cycles", total,
             RULES_PER_BUCKET, cycles);
    check(cycles <= total + 3, $sformatf("%0d writes took %0d cycles, more than %0d", total, cycles,
                                         total + 3));
    check(ecc_seen.size() == 0, "ECC event without a flipped bit");
    ecc_seen.delete();
    finish_test("rule_burst");
  endtask

  // Bit flips in staged rules: one flipped bit is corrected (OK, logged as
  // corrected); two make the rule unreadable: it is written with valid 0 and
  // completes ECC_ERROR, logged as uncorrectable. Rows name the staging RAM
  // word (bank region of ACL_STAGE_DEPTH words).
  task automatic test_stage_ecc();
    ilx_sram_fault_pkg::path_list_t rams;
    staged_t                        expect_q[$];
    int                             cycles;
    int                             bank = int'(RULES_PER_BUCKET) - 1;
    int                             base = bank * int'(ACL_STAGE_DEPTH);
    slot_ratio = SLOT_RATIO_W'(64);
    reset_dut();
    ecc_seen.delete();
    rams = ilx_sram_fault_pkg::find_ram("u_rule_stage.u_ram");
    check(rams.size() == 1, $sformatf("%0d staging RAMs found", rams.size()));
    for (int b = 0; b < int'(RULES_PER_BUCKET); b++) rule_ack[b] = 1'b0;
    // entry 0 goes straight to the head register; entries 1..3 wait in the RAM
    for (int d = 0; d < 4; d++) begin
      staged_t w;
      w.bank = bank;
      w.row = 10 + d;
      w.rule = random_rule();
      w.status = ST_OK;
      stage_rule(bank, w.row, w.rule, d);
      expect_q.push_back(w);
    end
    if (rams.size() == 1) begin
      ilx_sram_fault_pkg::flip(rams[0], base + 1, 5);  // data bit: corrected
      ilx_sram_fault_pkg::flip(rams[0], base + 2, 100);  // two data bits: uncorrectable
      ilx_sram_fault_pkg::flip(rams[0], base + 2, 200);
      ilx_sram_fault_pkg::flip(rams[0], base + 3, RULE_DATA_W + 1);  // check bit: corrected
    end
    @(negedge clk);
    expect_q[2].rule[100] = !expect_q[2].rule[100];
    expect_q[2].rule[200] = !expect_q[2].rule[200];
    expect_q[2].rule.valid = 1'b0;
    expect_q[2].status = ST_ECC_ERROR;
    drain_rules(expect_q, cycles);
    repeat (3) @(negedge clk);
    check(ecc_seen.size() == 3, $sformatf("%0d staging ECC events, expected 3", ecc_seen.size()));
    if (ecc_seen.size() == 3) begin
      for (int i = 0; i < 3; i++) begin
        check(ecc_seen[i].ram_id == 6'(RAM_ID_ACL_STAGE) && !ecc_seen[i].ctx_valid,
              $sformatf("event %0d RAM id %0d", i, ecc_seen[i].ram_id));
        check(int'(ecc_seen[i].addr) == base + 1 + i, $sformatf(
              "event %0d address %0d, expected %0d", i, ecc_seen[i].addr, base + 1 + i));
        check(ecc_seen[i].uncorr == (i == 1), $sformatf(
              "event %0d uncorrectable %0d", i, ecc_seen[i].uncorr));
      end
    end
    ecc_seen.delete();
    finish_test("stage_ecc");
  endtask

  initial begin
    rst_n = 1'b0;
    init_done = 1'b1;
    slot_ratio = SLOT_RATIO_W'(64);
    upd_busy = 1'b0;
    older_inflight = 1'b0;
    route_req = 1'b0;
    route_vis_done = 1'b0;
    cmd_valid = 1'b0;
    cmd = '0;
    cpl_ready = 1'b1;
    dfl_ready = 1'b0;
    dfl_rsp_valid = 1'b0;
    dfl_rsp = ALLOC_OK;
    for (int p = 0; p < int'(NUM_ACL_POOLS); p++) begin
      alloc_req_ready[p] = 1'b0;
      alloc_rsp_valid[p] = 1'b0;
      alloc_rsp[p] = '0;
    end
    for (int l = 0; l < int'(CUT_LEVELS); l++) cut_ack[l] = 1'b0;
    for (int b = 0; b < int'(RULES_PER_BUCKET); b++) rule_ack[b] = 1'b0;

    test_slot_ratio(16);
    test_slot_ratio(64);
    test_slot_ratio(256);
    test_route_grant(200, 7);
    test_grant_waits_older();
    test_acl_reserved();
    test_acl_commands("acl_in_order", 400, 0, 8, 60, 80, 1'b1, 1'b0);
    test_acl_commands("acl_bad_fields", 300, 30, 8, 60, 80, 1'b1, 1'b0);
    test_acl_commands("acl_slow_ports", 300, 5, 8, 10, 30, 1'b1, 1'b0);
    test_acl_commands("acl_overfull_host", 300, 5, 5, 20, 70, 1'b0, 1'b0);
    test_acl_commands("acl_flips_vs_route", 200, 0, 40, 80, 90, 1'b1, 1'b1);
    test_node_ranges();
    test_rule_ranges();
    test_free_status();
    test_repair_commands();
    test_rule_burst();
    test_stage_ecc();

    $display("RULES_PER_BUCKET %0d: %0d passed, %0d failed", RULES_PER_BUCKET, tests_passed,
             tests_failed);
    $finish;
  end

  initial begin
    #50ms;
    $display("TIMEOUT");
    $display("%0d passed, %0d failed", tests_passed, tests_failed + 1);
    $finish;
  end
endmodule
