// Testbench side of the ACL unit test: rule matching and linear priority scan,
// a small tree compiler (cuts, regions, complete rule placement) and a tree
// walk over the words written, all from the Ilex-LPM interface.

localparam int NUM_FIELDS = 7;
localparam int F_SRC = 0;
localparam int F_DST = 1;
localparam int F_SPORT = 2;
localparam int F_DPORT = 3;
localparam int F_PROTO = 4;
localparam int F_DSCP = 5;
localparam int F_FLAGS = 6;

function automatic int field_width(input int field);
  case (field)
    F_SRC:   return 64;
    F_DST:   return 128;
    F_SPORT: return 16;
    F_DPORT: return 16;
    F_PROTO: return 8;
    F_DSCP:  return 6;
    default: return 8;
  endcase
endfunction

// Prefix and range fields are cut from the top down; masked fields anywhere.
function automatic bit field_top_down(input int field);
  return field <= F_DPORT;
endfunction

function automatic logic [127:0] low_ones(input int n);
  logic [127:0] ones;
  ones = '0;
  for (int i = 0; i < n && i < 128; i++) ones[i] = 1'b1;
  return ones;
endfunction

// Top len bits of a width-bit field.
function automatic logic [127:0] top_mask(input int len, input int width);
  int l;
  l = (len > width) ? width : len;
  return low_ones(width) & ~low_ones(width - l);
endfunction

function automatic logic [127:0] key_field(input ilx_key_t key, input int field);
  case (field)
    F_SRC:   return 128'(key.src);
    F_DST:   return key.dst;
    F_SPORT: return 128'(key.sport);
    F_DPORT: return 128'(key.dport);
    F_PROTO: return 128'(key.proto);
    F_DSCP:  return 128'(key.dscp);
    default: return 128'(key.tcp_flags);
  endcase
endfunction

// Rule match exactly as the Ilex-LPM interface words it.
function automatic bit rule_matches(input ilx_rule_t rule, input ilx_key_t key);
  if (!rule.valid) return 0;
  if (rule.af_care && (rule.af != key.af)) return 0;
  if (((128'(rule.src_prefix) ^ 128'(key.src)) & top_mask(int'(rule.src_len), 64)) != 0) return 0;
  if (((rule.dst_prefix ^ key.dst) & top_mask(int'(rule.dst_len), 128)) != 0) return 0;
  if (key.sport < rule.sport_lo || key.sport > rule.sport_hi) return 0;
  if (key.dport < rule.dport_lo || key.dport > rule.dport_hi) return 0;
  if (((rule.proto ^ key.proto) & rule.proto_mask) != 0) return 0;
  if (((rule.dscp ^ key.dscp) & rule.dscp_mask) != 0) return 0;
  if (((rule.tcp_flags ^ key.tcp_flags) & rule.tcp_flags_mask) != 0) return 0;
  return 1;
endfunction

// Bits fixed along a tree path, per field.
class acl_region;
  logic [127:0] mask[NUM_FIELDS];
  logic [127:0] val [NUM_FIELDS];

  function new();
    for (int f = 0; f < NUM_FIELDS; f++) begin
      mask[f] = '0;
      val[f]  = '0;
    end
  endfunction

  function acl_region copy();
    acl_region r = new();
    r.mask = mask;
    r.val  = val;
    return r;
  endfunction

  function int top_fixed(input int field);
    int n = 0;
    for (int i = field_width(field) - 1; i >= 0; i--) begin
      if (!mask[field][i]) break;
      n++;
    end
    return n;
  endfunction

  function void fix(input int field, input int lsb, input int nbits, input int value);
    mask[field] |= low_ones(nbits) << lsb;
    val[field] |= (128'(value) & low_ones(nbits)) << lsb;
  endfunction

  // Can some key in this region match the rule?
  function bit meets(input ilx_rule_t rule);
    logic [127:0] lo;
    logic [127:0] hi;
    if (!rule.valid) return 0;
    if (((128'(rule.src_prefix) ^ val[F_SRC]) & mask[F_SRC] & top_mask(
            int'(rule.src_len), 64
        )) != 0)
      return 0;
    if (((rule.dst_prefix ^ val[F_DST]) & mask[F_DST] & top_mask(int'(rule.dst_len), 128)) != 0)
      return 0;
    // ports: the region is the interval of its fixed top bits
    lo = val[F_SPORT];
    hi = val[F_SPORT] | (low_ones(16) & ~mask[F_SPORT]);
    if (128'(rule.sport_lo) > hi || 128'(rule.sport_hi) < lo || rule.sport_lo > rule.sport_hi)
      return 0;
    lo = val[F_DPORT];
    hi = val[F_DPORT] | (low_ones(16) & ~mask[F_DPORT]);
    if (128'(rule.dport_lo) > hi || 128'(rule.dport_hi) < lo || rule.dport_lo > rule.dport_hi)
      return 0;
    if (((128'(rule.proto) ^ val[F_PROTO]) & mask[F_PROTO] & 128'(rule.proto_mask)) != 0) return 0;
    if (((128'(rule.dscp) ^ val[F_DSCP]) & mask[F_DSCP] & 128'(rule.dscp_mask)) != 0) return 0;
    if (((128'(rule.tcp_flags) ^ val[F_FLAGS]) & mask[F_FLAGS] & 128'(rule.tcp_flags_mask)) != 0)
      return 0;
    return 1;
  endfunction
endclass

// One version of one ACL table: its root, the rule list in placement order
// (bank order inside every bucket), and the compiled leaves.
class acl_table;
  int table_id;
  ilx_acl_root_t root;
  ilx_rule_t rules[$];
  acl_region leaf_region[$];
  int leaf_row[$];
  int leaf_fill[$];
  acl_region empty_region[$];
  int cut_rows[CUT_LEVELS][$];  // rows written per level
  bit ones_keys;  // keys of the leading-ones example

  function new(input int id);
    table_id = id;
    root = '0;
  endfunction

  // Accept a rule only if every leaf it can reach has room and no empty
  // region can hold a key it matches.
  function bit place(input ilx_rule_t rule, input int rules_per_bucket);
    int hits[$];
    foreach (empty_region[e]) if (empty_region[e].meets(rule)) return 0;
    foreach (leaf_region[i]) begin
      if (leaf_region[i].meets(rule)) begin
        if (leaf_fill[i] >= rules_per_bucket) return 0;
        hits.push_back(i);
      end
    end
    foreach (hits[h]) leaf_fill[hits[h]]++;
    rules.push_back(rule);
    return 1;
  endfunction
endclass

typedef struct packed {
  logic                  hit;
  logic [ACTION_W-1:0]   action;
  logic [RULE_NUM_W-1:0] rule_num;
} scan_result_t;

// Linear priority scan: lowest prio value; the first in list order on a tie.
function automatic scan_result_t linear_scan(input acl_table tbl, input ilx_key_t key);
  scan_result_t res;
  int best;
  best = -1;
  foreach (tbl.rules[i]) begin
    if (rule_matches(tbl.rules[i], key)) begin
      if (best < 0 || tbl.rules[i].prio < tbl.rules[best].prio) best = i;
    end
  end
  res.hit = (best >= 0);
  res.action = (best >= 0) ? tbl.rules[best].action : tbl.root.default_action;
  res.rule_num = (best >= 0) ? tbl.rules[best].rule_num : '0;
  return res;
endfunction
