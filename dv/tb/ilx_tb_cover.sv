// Test-plan cover points (coverage notes, Test plan): a monitor of the ilx_top ports, bound
// into the testbench top, one `cover` per point; counted with --coverage-user.
`timescale 1ps / 1ps
`include "ilx_tb_defs.svh"

module ilx_tb_cover
  import ilx_pkg::*;
(
    input logic                     clk,
    input logic                     rst_ni,
    input logic                     key_valid,
    input logic                     key_ready,
    input ilx_key_t                 key,
    input logic                     result_valid,
    input logic                     result_ready,
    input ilx_result_t              result,
    input logic                     cmd_tvalid,
    input logic                     cmd_tready,
    input logic        [AXIS_W-1:0] cmd_tdata,
    input logic                     cmd_tlast,
    input logic                     cpl_tvalid,
    input logic                     cpl_tready,
    input logic        [AXIS_W-1:0] cpl_tdata,
    input logic                     psel,
    input logic                     penable,
    input logic                     pwrite,
    input logic        [      11:0] paddr,
    input logic        [      31:0] pwdata,
    input logic        [      31:0] prdata,
    input logic                     pready,
    input logic                     pslverr,
    input logic                     irq
);
  localparam int unsigned WINDOW = 64;  // intake window of the throughput target
  localparam int unsigned LONG_STALL = 64;  // output stall long enough to use every credit
  localparam int unsigned EPOCH_SETTLE = 1024;  // cycles for every completion of an epoch
  localparam int unsigned ROUTE_POOLS = 12;  // FREE_WORDS pools 0..11: node and result banks

  // Register map (Ilex-LPM interface, Registers).
  localparam logic [11:0] REG_CTRL = 12'h020;
  localparam logic [11:0] REG_STATUS = 12'h024;
  localparam logic [11:0] REG_CORR_COUNT = 12'h040;
  localparam logic [11:0] REG_UNCORR_COUNT = 12'h044;
  localparam logic [11:0] REG_CE_STATUS = 12'h048;
  localparam logic [11:0] REG_CE_HEAD0 = 12'h04C;
  localparam logic [11:0] REG_CE_HEAD1 = 12'h050;
  localparam logic [11:0] REG_CE_HEAD2 = 12'h054;
  localparam logic [11:0] REG_CE_POP = 12'h058;
  localparam logic [11:0] REG_FILTER_CLEAR = 12'h05C;
  localparam logic [11:0] REG_UE_STATUS = 12'h0B0;
  localparam logic [11:0] REG_UE_HEAD0 = 12'h0B4;
  localparam logic [11:0] REG_UE_HEAD1 = 12'h0B8;
  localparam logic [11:0] REG_UE_HEAD2 = 12'h0BC;
  localparam logic [11:0] REG_UE_POP = 12'h0C0;
  localparam logic [11:0] REG_FREE_WORDS0 = 12'h100;

  localparam int unsigned RAM_ID_MAP_LAST = RAM_ID_RESULT_FIFO - 1;  // map of pool 18
  // ACL allocator repair opcodes and the completion FIFO error bit (Ilex-LPM interface,
  // Commands).
  localparam logic [3:0] CODE_ACL_REBUILD = 4'hA;
  localparam logic [3:0] CODE_ACL_CLAIM = 4'hB;
  localparam int unsigned CPL_ECC_BIT = 88;

  typedef logic [VRF_W:0] table_id_t;  // {vrf, af}
  typedef logic [VRF_W+1+LEVEL_W+PREFIX_W-1:0] node_id_t;  // {vrf, af, level, path bits}
  typedef struct packed {
    logic [VRF_W-1:0]    vrf;
    logic                af;
    logic [LEN_W-1:0]    len;
    logic [PREFIX_W-1:0] prefix;
  } route_id_t;

  typedef struct {
    ilx_opcode_e       code;
    logic [AXIS_W-1:0] beat0;
  } cmd_rec_t;

  // One pulse per observed event; each has a cover point below.
  typedef struct packed {
    // corner cases of the requirements
    logic delete_output_stalled;
    logic grow64_looked_up;
    logic delete_last_prefix;
    logic acl_oom_partway;
    logic acl_oom_freed;
    logic node_ue_lookup;
    logic node_ue_logged;
    // commands and completions
    logic [15:0] cmd_code;  // first beat accepted with this code
    logic [NUM_STATUS-1:0] cpl_status;
    logic insert_ok;
    logic insert_replaced;
    logic insert_oom;
    logic insert_bad_length;
    logic insert_bad_vrf;
    logic insert_ecc_error;
    logic delete_ok;
    logic delete_not_found;
    logic delete_ecc_error;
    logic default_insert;
    logic flush_ok;
    logic acl_alloc_ok;
    logic acl_alloc_oom;
    logic acl_free_ok;
    logic acl_free_bad_block;
    logic acl_free_ecc_error;
    logic acl_node_bad_command;
    logic acl_flip_ok;
    logic bad_command_framing;
    // reclaim, map errors, scratch reuse, level-5 cuts
    logic reclaim_ok;
    logic key_during_reclaim;
    logic full_rate_reclaim;
    logic reclaim_after_route_ue;
    logic reclaim_returns_words;
    logic reclaim_after_map_ue;
    logic insert_after_map_ue;
    logic map_ue_route_logged;
    logic map_ue_acl_logged;
    logic delete_scratch;
    logic delete_scratch_again;
    logic acl_level5_cut_written;
    logic acl_level5_hit;
    // ACL allocator repair, queue errors
    logic acl_rebuild_start_ok;
    logic acl_rebuild_end_ok;
    logic acl_rebuild_bad_command;
    logic acl_claim_ok;
    logic acl_claim_bad_block;
    logic acl_claim_ecc_error;
    logic result_fifo_marked;
    logic cmd_fifo_ue_packet;
    logic cpl_fifo_ecc;
    logic fifo_ue_logged;
    // ECC log
    logic ce_log_nonempty;
    logic ce_log_overflow;
    logic ue_log_nonempty;
    logic ue_log_overflow;
    logic ce_repeat_filtered;
    logic ue_repeat_filtered;
    logic ce_relogged_after_clear;
    logic ecc_ctx_route;
    logic ecc_ctx_v6;
    logic ecc_ctx_none;
    // traffic
    logic key_during_route_cmd;
    logic full_rate_route_churn;
    logic key_during_acl_flip;
    logic full_rate_acl_flip;
    logic no_credit_stall;
    logic reset_keys_in_flight;
    logic reset_cmd_outstanding;
    logic ratio16;
    logic ratio64;
    logic ratio256;
    // results
    logic v4_hit;
    logic v6_hit;
    logic v4_hit_32;
    logic v6_hit_deep;
    logic vpn_hit;
    logic default_hit;
    logic route_miss;
    logic acl_hit;
    logic acl_miss;
    logic acl_hit_rpb4;
    logic lpm_ecc;
    logic acl_ecc;
    logic bad_vrf;
    logic bad_acl_table;
    // registers
    logic apb_error;
    logic irq_high;
  } events_t;

  events_t ev;

  // ---------------------------------------------------------------------------------------
  // Port-level state
  // ---------------------------------------------------------------------------------------
  longint unsigned cycle;
  bit init_done;
  bit rst_seen_high;
  bit in_packet;
  ilx_key_t keys_in_flight[$];
  cmd_rec_t pending[logic [TAG_W-1:0]];
  int unsigned route_outstanding, flip_outstanding, reclaim_outstanding;
  int unsigned route_busy_run, reclaim_busy_run, stall_run, refuse_run;
  longint unsigned last_flip_cycle;
  bit flip_seen;
  logic [WINDOW-1:0] accept_history;
  int unsigned accepts_in_window;
  int unsigned slot_ratio;

  // Route set, child counts per node (for the 64-child growth) and routes per table.
  bit routes[route_id_t];
  int unsigned child_refs[node_id_t];  // routes under one child chunk of a node
  int unsigned child_count[node_id_t];  // child chunks of a node in use
  int unsigned table_routes[table_id_t];

  // ACL trees as written by the host (for the level-5 cut point).
  ilx_cut_node_t cut_nodes[logic [14:0]];
  ilx_acl_root_t acl_roots[logic [ACL_TABLE_W-1:0]];
  int unsigned acl_allocs_since_flip;
  bit acl_oom_since_flip;

  // Epochs claimed by completions; an epoch no completion claims is a scratch move-out.
  bit claimed_epoch[longint unsigned];
  longint unsigned claim_cycle[$];
  longint unsigned claim_epoch[$];
  longint unsigned checked_epoch;
  int unsigned moveouts;

  // ECC log reads.
  logic [31:0] corr_count_read, uncorr_count_read;
  int unsigned ce_pops, ue_pops;
  bit ce_overflow_cleared, ue_overflow_cleared;
  logic [31:0] ce_head0, ue_head0;
  int unsigned ce_filter_gen;
  int unsigned ce_seen[logic [22:0]];  // {ram id, address} -> filter generation when read
  bit route_ue_seen, map_ue_route_seen;

  // FREE_WORDS around a reclaim.
  bit route_quiet;
  logic [31:0] fw_quiet[ROUTE_POOLS];
  bit fw_quiet_valid[ROUTE_POOLS];
  logic [31:0] fw_before_reclaim[ROUTE_POOLS];
  bit fw_before_valid[ROUTE_POOLS];
  bit reclaim_armed;

  function automatic bit is_route_code(ilx_opcode_e code);
    return code inside {OP_ROUTE_INSERT, OP_ROUTE_DELETE, OP_ROUTE_FLUSH, OP_ROUTE_RECLAIM};
  endfunction

  function automatic logic [PREFIX_W-1:0] top_bits(logic [PREFIX_W-1:0] value, int unsigned n);
    return n == 0 ? '0 : value & ~(PREFIX_W'({PREFIX_W{1'b1}}) >> n);
  endfunction

  function automatic node_id_t node_id(logic [VRF_W-1:0] vrf, logic af, int unsigned level,
                                       logic [PREFIX_W-1:0] path);
    return {vrf, af, LEVEL_W'(level), path};
  endfunction

  // Returns 1 when a node reached its 64th child chunk.
  function automatic bit add_route(logic [VRF_W-1:0] vrf, logic af, int unsigned len,
                                   logic [PREFIX_W-1:0] prefix);
    bit grew = 0;
    route_id_t rid = '{vrf, af, LEN_W'(len), top_bits(prefix, len)};
    if (len == 0 || routes.exists(rid)) return 0;
    routes[rid] = 1;
    table_routes[{vrf, af}] = table_routes.exists({vrf, af}) ? table_routes[{vrf, af}] + 1 : 1;
    for (int unsigned level = 0; STRIDE * (level + 1) < len; level++) begin
      node_id_t chunk = node_id(vrf, af, level, top_bits(prefix, STRIDE * (level + 1)));
      node_id_t parent = node_id(vrf, af, level, top_bits(prefix, STRIDE * level));
      if (!child_refs.exists(chunk) || child_refs[chunk] == 0) begin
        child_refs[chunk]   = 1;
        child_count[parent] = child_count.exists(parent) ? child_count[parent] + 1 : 1;
        if (child_count[parent] == 64) grew = 1;
      end else child_refs[chunk] = child_refs[chunk] + 1;
    end
    return grew;
  endfunction

  // Returns 1 when the table has no route of length >= 1 left.
  function automatic bit remove_route(logic [VRF_W-1:0] vrf, logic af, int unsigned len,
                                      logic [PREFIX_W-1:0] prefix);
    route_id_t rid = '{vrf, af, LEN_W'(len), top_bits(prefix, len)};
    if (len == 0 || !routes.exists(rid)) return 0;
    routes.delete(rid);
    table_routes[{vrf, af}] = table_routes[{vrf, af}] - 1;
    for (int unsigned level = 0; STRIDE * (level + 1) < len; level++) begin
      node_id_t chunk = node_id(vrf, af, level, top_bits(prefix, STRIDE * (level + 1)));
      node_id_t parent = node_id(vrf, af, level, top_bits(prefix, STRIDE * level));
      if (child_refs.exists(chunk) && child_refs[chunk] > 0) begin
        child_refs[chunk] = child_refs[chunk] - 1;
        if (child_refs[chunk] == 0) child_count[parent] = child_count[parent] - 1;
      end
    end
    return table_routes[{vrf, af}] == 0;
  endfunction

  function automatic void flush_table(logic [VRF_W-1:0] vrf, logic af);
    route_id_t doomed[$];
    foreach (routes[rid]) if (rid.vrf == vrf && rid.af == af) doomed.push_back(rid);
    foreach (doomed[i]) begin
      route_id_t rid = doomed[i];
      void'(remove_route(rid.vrf, rid.af, int'(rid.len), rid.prefix));
    end
  endfunction

  // A key in flight that walks through the node {vrf, af, level, path}.
  function automatic bit key_through_node(logic [VRF_W-1:0] vrf, logic af, int unsigned level,
                                          logic [PREFIX_W-1:0] path);
    foreach (keys_in_flight[i]) begin
      ilx_key_t k = keys_in_flight[i];
      logic [PREFIX_W-1:0] key_path = top_bits(k.dst[ADDR_W-1-:PREFIX_W], STRIDE * level);
      if (k.vrf == vrf && k.af == af && key_path == path) return 1;
    end
    return 0;
  endfunction

  function automatic logic [ADDR_W-1:0] acl_field(ilx_key_t k, ilx_acl_field_e field);
    case (field)
      ACL_FIELD_SRC:   return ADDR_W'(k.src);
      ACL_FIELD_DST:   return k.dst;
      ACL_FIELD_SPORT: return ADDR_W'(k.sport);
      ACL_FIELD_DPORT: return ADDR_W'(k.dport);
      ACL_FIELD_PROTO: return ADDR_W'(k.proto);
      ACL_FIELD_DSCP:  return ADDR_W'(k.dscp);
      ACL_FIELD_FLAGS: return ADDR_W'(k.tcp_flags);
      default:         return '0;
    endcase
  endfunction

  function automatic logic [5:0] cut_bits(ilx_key_t k, ilx_acl_field_e field, logic [6:0] lsb,
                                          logic [2:0] nbits);
    logic [ADDR_W-1:0] value = acl_field(k, field) >> lsb;
    return 6'(value) & 6'((1 << nbits) - 1);
  endfunction

  // The key's walk of the host-written tree of its table ends at a level-5 cut.
  function automatic bit walk_ends_level5_cut(ilx_key_t k);
    ilx_acl_root_t root;
    logic [CUT_PTR_W-1:0] row;
    if (!acl_roots.exists(k.acl_table)) return 0;
    root = acl_roots[k.acl_table];
    if (!root.valid || root.kind != ACL_KIND_CUT) return 0;
    row = root.row;
    for (int unsigned level = 0; level < CUT_LEVELS; level++) begin
      ilx_cut_node_t node;
      logic [5:0] index;
      if (!cut_nodes.exists({3'(level), row})) return 0;
      node = cut_nodes[{3'(level), row}];
      if (node.kind != ACL_KIND_CUT) return 0;
      if (level == CUT_LEVELS - 1) return 1;
      index = (cut_bits(k, node.field_a, node.lsb_a, node.nbits_a) << node.nbits_b) |
          cut_bits(k, node.field_b, node.lsb_b, node.nbits_b);
      row = node.child_base | CUT_PTR_W'(index);
    end
    return 0;
  endfunction

  function automatic void clear_state();
    keys_in_flight.delete();
    pending.delete();
    routes.delete();
    child_refs.delete();
    child_count.delete();
    table_routes.delete();
    cut_nodes.delete();
    acl_roots.delete();
    claimed_epoch.delete();
    claim_cycle.delete();
    claim_epoch.delete();
    ce_seen.delete();
    init_done = 0;
    in_packet = 0;
    route_outstanding = 0;
    flip_outstanding = 0;
    reclaim_outstanding = 0;
    route_busy_run = 0;
    reclaim_busy_run = 0;
    stall_run = 0;
    refuse_run = 0;
    flip_seen = 0;
    accept_history = '0;
    accepts_in_window = 0;
    slot_ratio = `ILX_SLOT_RATIO;
    acl_allocs_since_flip = 0;
    acl_oom_since_flip = 0;
    checked_epoch = 0;
    moveouts = 0;
    corr_count_read = 0;
    uncorr_count_read = 0;
    ce_pops = 0;
    ue_pops = 0;
    ce_overflow_cleared = 0;
    ue_overflow_cleared = 0;
    ce_head0 = '0;
    ue_head0 = '0;
    ce_filter_gen = 0;
    route_ue_seen = 0;
    map_ue_route_seen = 0;
    route_quiet = 0;
    reclaim_armed = 0;
    foreach (fw_quiet_valid[p]) begin
      fw_quiet_valid[p]  = 0;
      fw_before_valid[p] = 0;
    end
  endfunction

  initial begin
    cycle = 0;
    rst_seen_high = 0;
    ev = '0;
    clear_state();
  end

  // Completion of a command: model updates and the events it shows.
  function automatic void on_completion(inout events_t e, input logic [AXIS_W-1:0] beat);
    ilx_cpl_beat_t cpl = ilx_cpl_beat_t'(beat);
    cmd_rec_t cmd;
    bit known;
    ilx_cmd_route_body_t rb;
    ilx_cmd_flush_body_t fb;
    ilx_cmd_node_body_t nb;
    ilx_cmd_flip_body_t pb;
    bit visible = 0;
    known = pending.exists(cpl.tag) && pending[cpl.tag].code == cpl.opcode;
    e.cpl_fifo_ecc = beat[CPL_ECC_BIT];
    if (known) begin
      cmd = pending[cpl.tag];
      pending.delete(cpl.tag);
    end
    if (int'(cpl.status) < NUM_STATUS) e.cpl_status[cpl.status] = 1;
    if (cpl.status == ST_ECC_ERROR && is_route_code(cpl.opcode)) route_ue_seen = 1;
    if (!known) return;
    if (is_route_code(cmd.code)) begin
      if (route_outstanding > 0) route_outstanding--;
      route_quiet = 0;
      foreach (fw_quiet_valid[p]) fw_quiet_valid[p] = 0;
    end
    rb = ilx_cmd_route_body_t'(cmd.beat0[AXIS_W-1:32]);
    fb = ilx_cmd_flush_body_t'(cmd.beat0[AXIS_W-1:32]);
    nb = ilx_cmd_node_body_t'(cmd.beat0[AXIS_W-1:32]);
    pb = ilx_cmd_flip_body_t'(cmd.beat0[AXIS_W-1:32]);
    case (cmd.code)
      OP_ROUTE_INSERT: begin
        e.insert_ok = cpl.status == ST_OK;
        e.insert_replaced = cpl.status == ST_REPLACED;
        e.insert_oom = cpl.status == ST_OUT_OF_MEMORY;
        e.insert_bad_length = cpl.status == ST_BAD_LENGTH;
        e.insert_bad_vrf = cpl.status == ST_BAD_VRF;
        e.insert_ecc_error = cpl.status == ST_ECC_ERROR;
        e.default_insert = cpl.status inside {ST_OK, ST_REPLACED} && rb.len == 0;
        e.insert_after_map_ue = cpl.status == ST_OK && map_ue_route_seen;
        visible = cpl.status inside {ST_OK, ST_REPLACED};
        if (cpl.status == ST_OK && add_route(rb.vrf, rb.af, int'(rb.len), rb.prefix)) begin
          // Which node on the new route's path has 64 children now, and is a key walking it?
          for (int unsigned level = 0; STRIDE * (level + 1) < int'(rb.len); level++) begin
            logic [PREFIX_W-1:0] path = top_bits(rb.prefix, STRIDE * level);
            node_id_t parent = node_id(rb.vrf, rb.af, level, path);
            if (child_count[parent] == 64 && key_through_node(rb.vrf, rb.af, level, path))
              e.grow64_looked_up = 1;
          end
        end
      end
      OP_ROUTE_DELETE: begin
        e.delete_ok = cpl.status == ST_OK;
        e.delete_not_found = cpl.status == ST_NOT_FOUND;
        e.delete_ecc_error = cpl.status == ST_ECC_ERROR;
        e.delete_output_stalled = cpl.status == ST_OK && stall_run >= LONG_STALL;
        visible = cpl.status == ST_OK;
        if (cpl.status == ST_OK && remove_route(rb.vrf, rb.af, int'(rb.len), rb.prefix))
          e.delete_last_prefix = 1;
      end
      OP_ROUTE_FLUSH: begin
        e.flush_ok = cpl.status == ST_OK;
        visible = cpl.status == ST_OK;
        if (cpl.status == ST_OK) flush_table(fb.vrf, fb.af);
      end
      OP_ROUTE_RECLAIM: begin
        if (reclaim_outstanding > 0) reclaim_outstanding--;
        if (cpl.status == ST_OK) begin
          e.reclaim_ok = cpl.data != 0;
          e.reclaim_after_route_ue = route_ue_seen;
          e.reclaim_after_map_ue = map_ue_route_seen;
          reclaim_armed = 1;
        end
      end
      OP_ACL_ALLOC: begin
        e.acl_alloc_ok  = cpl.status == ST_OK;
        e.acl_alloc_oom = cpl.status == ST_OUT_OF_MEMORY;
        if (cpl.status == ST_OK) acl_allocs_since_flip++;
        if (cpl.status == ST_OUT_OF_MEMORY && acl_allocs_since_flip > 0) begin
          e.acl_oom_partway  = 1;
          acl_oom_since_flip = 1;
        end
      end
      OP_ACL_FREE: begin
        e.acl_free_ok = cpl.status == ST_OK;
        e.acl_free_bad_block = cpl.status == ST_BAD_BLOCK;
        e.acl_free_ecc_error = cpl.status == ST_ECC_ERROR;
        e.acl_oom_freed = cpl.status == ST_OK && acl_oom_since_flip;
      end
      OP_ACL_WRITE_NODE: begin
        e.acl_node_bad_command = cpl.status == ST_BAD_COMMAND;
        if (cpl.status == ST_OK) begin
          cut_nodes[{nb.level, nb.row}] = nb.node;
          e.acl_level5_cut_written = nb.level == 3'(CUT_LEVELS - 1) && nb.node.kind == ACL_KIND_CUT;
        end
      end
      OP_ACL_FLIP: begin
        if (flip_outstanding > 0) flip_outstanding--;
        e.acl_flip_ok = cpl.status == ST_OK;
        visible = cpl.status == ST_OK;
        if (cpl.status == ST_OK) acl_roots[pb.table_id] = pb.root;
        acl_allocs_since_flip = 0;
        acl_oom_since_flip = 0;
      end
      default:
      if (cmd.code == CODE_ACL_REBUILD) begin
        e.acl_rebuild_start_ok = cpl.status == ST_OK && !cmd.beat0[32] && cpl.data != 0;
        e.acl_rebuild_end_ok = cpl.status == ST_OK && cmd.beat0[32] && cpl.data != 0;
        e.acl_rebuild_bad_command = cpl.status == ST_BAD_COMMAND;
      end else if (cmd.code == CODE_ACL_CLAIM) begin
        e.acl_claim_ok = cpl.status == ST_OK;
        e.acl_claim_bad_block = cpl.status == ST_BAD_BLOCK;
        e.acl_claim_ecc_error = cpl.status == ST_ECC_ERROR;
      end
    endcase
    // Only an uncorrectable command FIFO beat makes a rule write fail ECC_ERROR.
    e.cmd_fifo_ue_packet = cpl.status == ST_ECC_ERROR && cmd.code == OP_ACL_WRITE_RULE;
    if (cpl.status == ST_BAD_COMMAND && cmd.code != OP_ACL_WRITE_NODE) e.bad_command_framing = 1;
    if (visible) begin
      claimed_epoch[longint'(cpl.epoch)] = 1;
      claim_cycle.push_back(cycle);
      claim_epoch.push_back(longint'(cpl.epoch));
    end
  endfunction

  // A completed APB access.
  function automatic void on_apb(inout events_t e);
    int unsigned pool;
    if (pslverr) begin
      e.apb_error = 1;
      return;
    end
    if (pwrite) begin
      case (paddr)
        REG_CTRL: slot_ratio = int'(pwdata[8:0]);
        REG_CE_POP: ce_pops++;
        REG_UE_POP: ue_pops++;
        REG_CE_STATUS: if (pwdata[8]) ce_overflow_cleared = 1;
        REG_UE_STATUS: if (pwdata[8]) ue_overflow_cleared = 1;
        REG_FILTER_CLEAR: if (pwdata[0]) ce_filter_gen++;
        default: ;
      endcase
      return;
    end
    case (paddr)
      REG_STATUS: route_quiet = prdata[0] && !prdata[1];
      REG_CORR_COUNT: corr_count_read = prdata;
      REG_UNCORR_COUNT: uncorr_count_read = prdata;
      REG_CE_STATUS: begin
        e.ce_log_nonempty = prdata[4:0] != 0;
        e.ce_log_overflow = prdata[8];
        // More corrected events counted than records ever logged, with no record lost to a
        // full log: repeats were filtered.
        e.ce_repeat_filtered = !prdata[8] && !ce_overflow_cleared &&
            corr_count_read >= 32'(prdata[4:0]) + ce_pops + 16;
      end
      REG_UE_STATUS: begin
        e.ue_log_nonempty = prdata[4:0] != 0;
        e.ue_log_overflow = prdata[8];
        e.ue_repeat_filtered = !prdata[8] && !ue_overflow_cleared &&
            uncorr_count_read >= 32'(prdata[4:0]) + ue_pops + 16;
      end
      REG_CE_HEAD0: ce_head0 = prdata;
      REG_UE_HEAD0: begin
        ue_head0 = prdata;
        if (prdata[31]) begin
          if (prdata[29:24] inside {[RAM_ID_NODE0 : RAM_ID_NODE0 + LEVELS - 1]})
            e.node_ue_logged = 1;
          if (int'(prdata[29:24]) <= RAM_ID_RESULT) route_ue_seen = 1;
          if (prdata[29:24] inside {[RAM_ID_MAP0 : RAM_ID_MAP0 + ROUTE_POOLS - 1]}) begin
            e.map_ue_route_logged = 1;
            route_ue_seen = 1;
            map_ue_route_seen = 1;
          end
          if (prdata[29:24] inside {[RAM_ID_MAP0 + ROUTE_POOLS : RAM_ID_MAP_LAST]})
            e.map_ue_acl_logged = 1;
          if (prdata[29:24] inside {RAM_ID_RESULT_FIFO, RAM_ID_CMD_FIFO, RAM_ID_CPL_FIFO})
            e.fifo_ue_logged = 1;
        end
      end
      REG_CE_HEAD1: begin
        logic [22:0] rec = {ce_head0[29:24], prdata[16:0]};
        if (ce_head0[31]) begin
          if (ce_seen.exists(rec) && ce_seen[rec] < ce_filter_gen) e.ce_relogged_after_clear = 1;
          ce_seen[rec] = ce_filter_gen;
        end
      end
      REG_CE_HEAD2, REG_UE_HEAD2: begin
        logic [31:0] head0 = paddr == REG_CE_HEAD2 ? ce_head0 : ue_head0;
        if (head0[31]) begin
          if (int'(head0[29:24]) <= RAM_ID_RESULT) begin
            e.ecc_ctx_route = prdata[31];
            e.ecc_ctx_v6 = prdata[31] && prdata[12];
          end else e.ecc_ctx_none = !prdata[31];
        end
      end
      default:
      if (paddr >= REG_FREE_WORDS0 && paddr < REG_FREE_WORDS0 + 12'(4 * ROUTE_POOLS)) begin
        pool = int'(paddr - REG_FREE_WORDS0) / 4;
        if (route_quiet) begin
          fw_quiet[pool] = prdata;
          fw_quiet_valid[pool] = 1;
        end
        if (reclaim_armed && fw_before_valid[pool] && prdata > fw_before_reclaim[pool])
          e.reclaim_returns_words = 1;
      end
    endcase
  endfunction

  always @(posedge clk) begin
    events_t e;
    ilx_key_t k;
    ilx_res_err_t err;
    ilx_opcode_e code;
    longint unsigned upto;
    e = '0;
    cycle++;
    if (!rst_ni) begin
      // Reset falling while traffic was under way.
      if (rst_seen_high && init_done) begin
        e.reset_keys_in_flight  = keys_in_flight.size() > 0;
        e.reset_cmd_outstanding = pending.size() > 0;
      end
      rst_seen_high = 0;
      clear_state();
      ev <= e;
    end else begin
      rst_seen_high = 1;
      if (key_ready || cmd_tready) init_done = 1;

      // Keys
      if (key_valid && key_ready) keys_in_flight.push_back(key);
      accepts_in_window = accepts_in_window + int'(key_valid && key_ready) -
          int'(accept_history[WINDOW-1]);
      accept_history = {accept_history[WINDOW-2:0], key_valid && key_ready};
      if (key_valid && key_ready) begin
        e.key_during_route_cmd = route_outstanding > 0;
        e.key_during_acl_flip  = flip_outstanding > 0;
        e.key_during_reclaim   = reclaim_outstanding > 0;
      end
      refuse_run = init_done && key_valid && !key_ready ? refuse_run + 1 : 0;
      stall_run = result_valid && !result_ready ? stall_run + 1 : 0;
      e.no_credit_stall = stall_run >= LONG_STALL && refuse_run >= 8;

      // Results, in key order
      if (result_valid && result_ready && keys_in_flight.size() > 0) begin
        k = keys_in_flight.pop_front();
        err = result.errors;
        e.v4_hit = result.route_hit && result.route_len != 0 && !k.af;
        e.v6_hit = result.route_hit && result.route_len != 0 && k.af;
        e.v4_hit_32 = result.route_hit && result.route_len == 32 && !k.af;
        e.v6_hit_deep = result.route_hit && result.route_len > 60 && k.af;
        e.vpn_hit = result.route_hit && result.route_len != 0 && k.vrf != 0;
        e.default_hit = result.route_hit && result.route_len == 0 && !err.lpm_ecc && !err.bad_vrf;
        e.route_miss = !result.route_hit && !err.lpm_ecc && !err.bad_vrf;
        e.acl_hit = result.acl_hit;
        e.acl_miss = !result.acl_hit && !err.acl_ecc && !err.bad_acl_table;
        e.acl_hit_rpb4 = result.acl_hit && `ILX_RULES_PER_BUCKET == 4;
        e.acl_level5_hit = result.acl_hit && walk_ends_level5_cut(k);
        e.lpm_ecc = err.lpm_ecc;
        e.acl_ecc = err.acl_ecc;
        e.bad_vrf = err.bad_vrf;
        e.bad_acl_table = err.bad_acl_table;
        // Only a bad node word leaves a route answer beside lpm_ecc (a bad VRF entry or
        // result word gives route_hit 0).
        e.node_ue_lookup = err.lpm_ecc && result.route_hit;
        // The marked form of an uncorrectable result FIFO entry.
        e.result_fifo_marked = err.lpm_ecc && err.acl_ecc && !result.route_hit &&
            result.next_hop == '0 && result.route_len == '0 && !result.acl_hit &&
            result.acl_rule == '0 && result.acl_action == '0;
        if (err.lpm_ecc) route_ue_seen = 1;
      end

      // Commands: the first beat of each packet
      if (cmd_tvalid && cmd_tready) begin
        if (!in_packet) begin
          code = ilx_opcode_e'(cmd_tdata[3:0]);
          e.cmd_code[cmd_tdata[3:0]] = 1;
          pending[cmd_tdata[23:8]] = '{code: code, beat0: cmd_tdata};
          if (is_route_code(code)) begin
            route_outstanding++;
            route_quiet   = 0;
            reclaim_armed = 0;
            if (code == OP_ROUTE_RECLAIM) begin
              reclaim_outstanding++;
              fw_before_reclaim = fw_quiet;
              fw_before_valid   = fw_quiet_valid;
            end
            foreach (fw_quiet_valid[p]) fw_quiet_valid[p] = 0;
          end
          if (code == OP_ACL_FLIP) flip_outstanding++;
        end
        in_packet = !cmd_tlast;
      end
      if (cpl_tvalid && cpl_tready) on_completion(e, cpl_tdata);
      if (psel && penable && pready) on_apb(e);
      e.irq_high = irq;

      // Throughput windows
      route_busy_run = route_outstanding > 0 ? route_busy_run + 1 : 0;
      reclaim_busy_run = reclaim_outstanding > 0 ? reclaim_busy_run + 1 : 0;
      if (flip_outstanding > 0) begin
        flip_seen = 1;
        last_flip_cycle = cycle;
      end
      e.full_rate_route_churn = route_busy_run >= WINDOW && accepts_in_window >= WINDOW - 1;
      e.full_rate_reclaim = reclaim_busy_run >= WINDOW && accepts_in_window >= WINDOW - 1;
      e.full_rate_acl_flip = flip_seen && cycle - last_flip_cycle < WINDOW &&
          accepts_in_window >= WINDOW - 1;

      // A route command completing at each slot ratio under traffic
      if (cpl_tvalid && cpl_tready && is_route_code(
              ilx_opcode_e'(cpl_tdata[3:0])
          ) && accepts_in_window >= WINDOW / 2) begin
        e.ratio16  = slot_ratio == 16;
        e.ratio64  = slot_ratio == 64;
        e.ratio256 = slot_ratio == 256;
      end

      // Epochs no completion claimed, once every completion of them has had time to arrive
      while (claim_cycle.size() > 0 && cycle - claim_cycle[0] > EPOCH_SETTLE) begin
        upto = claim_epoch[0];
        void'(claim_cycle.pop_front());
        void'(claim_epoch.pop_front());
        for (longint unsigned epoch = checked_epoch + 1; epoch < upto; epoch++)
        if (!claimed_epoch.exists(epoch)) begin
          moveouts++;
          if (moveouts == 1) e.delete_scratch = 1;
          else e.delete_scratch_again = 1;
        end
        if (upto > checked_epoch) checked_epoch = upto;
      end
      ev <= e;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------------------
  // Immediate covers in one clocked block: ev changes only by NBA, so each reads the value
  // a concurrent cover would sample, and the block checks assertion control once a cycle,
  // not once a point.
  always @(posedge clk) begin
    cp_delete_output_stalled : cover (ev.delete_output_stalled);
    cp_grow64_looked_up : cover (ev.grow64_looked_up);
    cp_delete_last_prefix : cover (ev.delete_last_prefix);
    cp_acl_oom_partway : cover (ev.acl_oom_partway);
    cp_acl_oom_freed : cover (ev.acl_oom_freed);
    cp_node_ue_lookup : cover (ev.node_ue_lookup);
    cp_node_ue_logged : cover (ev.node_ue_logged);

    cp_cmd_route_insert : cover (ev.cmd_code[OP_ROUTE_INSERT]);
    cp_cmd_route_delete : cover (ev.cmd_code[OP_ROUTE_DELETE]);
    cp_cmd_route_flush : cover (ev.cmd_code[OP_ROUTE_FLUSH]);
    cp_cmd_acl_alloc : cover (ev.cmd_code[OP_ACL_ALLOC]);
    cp_cmd_acl_free : cover (ev.cmd_code[OP_ACL_FREE]);
    cp_cmd_acl_write_node : cover (ev.cmd_code[OP_ACL_WRITE_NODE]);
    cp_cmd_acl_write_rule : cover (ev.cmd_code[OP_ACL_WRITE_RULE]);
    cp_cmd_acl_flip : cover (ev.cmd_code[OP_ACL_FLIP]);
    cp_cmd_route_reclaim : cover (ev.cmd_code[OP_ROUTE_RECLAIM]);
    cp_cmd_unknown_code : cover (ev.cmd_code[0] || (|ev.cmd_code[14:12]));
    cp_cmd_acl_rebuild : cover (ev.cmd_code[CODE_ACL_REBUILD]);
    cp_cmd_acl_claim : cover (ev.cmd_code[CODE_ACL_CLAIM]);
    cp_cmd_stray_continuation : cover (ev.cmd_code[OP_CONT]);

    cp_cpl_ok : cover (ev.cpl_status[ST_OK]);
    cp_cpl_replaced : cover (ev.cpl_status[ST_REPLACED]);
    cp_cpl_not_found : cover (ev.cpl_status[ST_NOT_FOUND]);
    cp_cpl_out_of_memory : cover (ev.cpl_status[ST_OUT_OF_MEMORY]);
    cp_cpl_bad_length : cover (ev.cpl_status[ST_BAD_LENGTH]);
    cp_cpl_bad_vrf : cover (ev.cpl_status[ST_BAD_VRF]);
    cp_cpl_bad_command : cover (ev.cpl_status[ST_BAD_COMMAND]);
    cp_cpl_ecc_error : cover (ev.cpl_status[ST_ECC_ERROR]);
    cp_cpl_bad_block : cover (ev.cpl_status[ST_BAD_BLOCK]);

    cp_insert_ok : cover (ev.insert_ok);
    cp_insert_replaced : cover (ev.insert_replaced);
    cp_insert_oom : cover (ev.insert_oom);
    cp_insert_bad_length : cover (ev.insert_bad_length);
    cp_insert_bad_vrf : cover (ev.insert_bad_vrf);
    cp_insert_ecc_error : cover (ev.insert_ecc_error);
    cp_delete_ok : cover (ev.delete_ok);
    cp_delete_not_found : cover (ev.delete_not_found);
    cp_delete_ecc_error : cover (ev.delete_ecc_error);
    cp_default_insert : cover (ev.default_insert);
    cp_flush_ok : cover (ev.flush_ok);
    cp_acl_alloc_ok : cover (ev.acl_alloc_ok);
    cp_acl_alloc_oom : cover (ev.acl_alloc_oom);
    cp_acl_free_ok : cover (ev.acl_free_ok);
    cp_acl_free_bad_block : cover (ev.acl_free_bad_block);
    cp_acl_free_ecc_error : cover (ev.acl_free_ecc_error);
    cp_acl_node_bad_command : cover (ev.acl_node_bad_command);
    cp_acl_flip_ok : cover (ev.acl_flip_ok);
    cp_bad_command_framing : cover (ev.bad_command_framing);

    cp_reclaim_ok : cover (ev.reclaim_ok);
    cp_key_during_reclaim : cover (ev.key_during_reclaim);
    cp_full_rate_reclaim : cover (ev.full_rate_reclaim);
    cp_reclaim_after_route_ue : cover (ev.reclaim_after_route_ue);
    cp_reclaim_returns_words : cover (ev.reclaim_returns_words);
    cp_reclaim_after_map_ue : cover (ev.reclaim_after_map_ue);
    cp_insert_after_map_ue : cover (ev.insert_after_map_ue);
    cp_map_ue_route_logged : cover (ev.map_ue_route_logged);
    cp_map_ue_acl_logged : cover (ev.map_ue_acl_logged);
    cp_delete_scratch : cover (ev.delete_scratch);
    cp_delete_scratch_again : cover (ev.delete_scratch_again);
    cp_acl_level5_cut_written : cover (ev.acl_level5_cut_written);
    cp_acl_level5_hit : cover (ev.acl_level5_hit);

    cp_acl_rebuild_start_ok : cover (ev.acl_rebuild_start_ok);
    cp_acl_rebuild_end_ok : cover (ev.acl_rebuild_end_ok);
    cp_acl_rebuild_bad_command : cover (ev.acl_rebuild_bad_command);
    cp_acl_claim_ok : cover (ev.acl_claim_ok);
    cp_acl_claim_bad_block : cover (ev.acl_claim_bad_block);
    cp_acl_claim_ecc_error : cover (ev.acl_claim_ecc_error);
    cp_result_fifo_marked : cover (ev.result_fifo_marked);
    cp_cmd_fifo_ue_packet : cover (ev.cmd_fifo_ue_packet);
    cp_cpl_fifo_ecc : cover (ev.cpl_fifo_ecc);
    cp_fifo_ue_logged : cover (ev.fifo_ue_logged);

    cp_ce_log_nonempty : cover (ev.ce_log_nonempty);
    cp_ce_log_overflow : cover (ev.ce_log_overflow);
    cp_ue_log_nonempty : cover (ev.ue_log_nonempty);
    cp_ue_log_overflow : cover (ev.ue_log_overflow);
    cp_ce_repeat_filtered : cover (ev.ce_repeat_filtered);
    cp_ue_repeat_filtered : cover (ev.ue_repeat_filtered);
    cp_ce_relogged_after_clear : cover (ev.ce_relogged_after_clear);
    cp_ecc_ctx_route : cover (ev.ecc_ctx_route);
    cp_ecc_ctx_v6 : cover (ev.ecc_ctx_v6);
    cp_ecc_ctx_none : cover (ev.ecc_ctx_none);

    cp_key_during_route_cmd : cover (ev.key_during_route_cmd);
    cp_full_rate_route_churn : cover (ev.full_rate_route_churn);
    cp_key_during_acl_flip : cover (ev.key_during_acl_flip);
    cp_full_rate_acl_flip : cover (ev.full_rate_acl_flip);
    cp_no_credit_stall : cover (ev.no_credit_stall);
    cp_reset_keys_in_flight : cover (ev.reset_keys_in_flight);
    cp_reset_cmd_outstanding : cover (ev.reset_cmd_outstanding);
    cp_slot_ratio_16 : cover (ev.ratio16);
    cp_slot_ratio_64 : cover (ev.ratio64);
    cp_slot_ratio_256 : cover (ev.ratio256);

    cp_v4_hit : cover (ev.v4_hit);
    cp_v6_hit : cover (ev.v6_hit);
    cp_v4_hit_32 : cover (ev.v4_hit_32);
    cp_v6_hit_deep : cover (ev.v6_hit_deep);
    cp_vpn_hit : cover (ev.vpn_hit);
    cp_default_hit : cover (ev.default_hit);
    cp_route_miss : cover (ev.route_miss);
    cp_acl_hit : cover (ev.acl_hit);
    cp_acl_miss : cover (ev.acl_miss);
    cp_acl_hit_rpb4 : cover (ev.acl_hit_rpb4);
    cp_lpm_ecc : cover (ev.lpm_ecc);
    cp_acl_ecc : cover (ev.acl_ecc);
    cp_bad_vrf : cover (ev.bad_vrf);
    cp_bad_acl_table : cover (ev.bad_acl_table);
    cp_apb_error : cover (ev.apb_error);
    cp_irq_high : cover (ev.irq_high);
  end

endmodule

// Into the testbench top, on the ilx_top ports.
bind ilx_tb ilx_tb_cover u_cover (
    .clk         (clk),
    .rst_ni      (tb_if.rst_ni),
    .key_valid   (tb_if.key_valid),
    .key_ready   (tb_if.key_ready),
    .key         (tb_if.key),
    .result_valid(tb_if.result_valid),
    .result_ready(tb_if.result_ready),
    .result      (tb_if.result),
    .cmd_tvalid  (tb_if.cmd_tvalid),
    .cmd_tready  (tb_if.cmd_tready),
    .cmd_tdata   (tb_if.cmd_tdata),
    .cmd_tlast   (tb_if.cmd_tlast),
    .cpl_tvalid  (tb_if.cpl_tvalid),
    .cpl_tready  (tb_if.cpl_tready),
    .cpl_tdata   (tb_if.cpl_tdata),
    .psel        (tb_if.psel),
    .penable     (tb_if.penable),
    .pwrite      (tb_if.pwrite),
    .paddr       (tb_if.paddr),
    .pwdata      (tb_if.pwdata),
    .prdata      (tb_if.prdata),
    .pready      (tb_if.pready),
    .pslverr     (tb_if.pslverr),
    .irq         (tb_if.irq)
);
