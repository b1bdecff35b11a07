// ACL lookup pipe internals: the walk state a key carries from the root through
// the cut levels to the bucket, and the key fields the cuts and rules look at.
package ilx_acl_pipe_pkg;
  import ilx_pkg::*;

  typedef enum logic [2:0] {
    WALK_IDLE      = 3'd0,  // not a key: reads nothing
    WALK_CUT       = 3'd1,  // next read: cut node `row` of this level
    WALK_LEAF      = 3'd2,  // bucket in row[RULE_ROW_W-1:0]; rides to the bucket read
    WALK_MISS      = 3'd3,  // empty node or root: default action, no hit
    WALK_ECC       = 3'd4,  // uncorrectable cut node: default action, acl_ecc
    WALK_BAD_TABLE = 3'd5   // table out of range or never flipped valid
  } ilx_acl_walk_e;

  typedef struct packed {
    ilx_acl_walk_e        kind;
    logic [CUT_PTR_W-1:0] row;
    logic [ACTION_W-1:0]  default_action;
  } ilx_acl_walk_t;

  // Fields seen by cuts and rules, right-aligned as the cut fields define them.
  typedef struct packed {
    logic              af;
    logic [ADDR_W-1:0] dst;
    logic [SRC_W-1:0]  src;
    logic [15:0]       sport;
    logic [15:0]       dport;
    logic [7:0]        proto;
    logic [5:0]        dscp;
    logic [7:0]        tcp_flags;
  } ilx_acl_key_t;

  // Cycles from the slot register to the registered bucket result: key
  // register, root read, 3 per cut level, bucket access register, bucket
  // read, correct, compare, priority select.
  localparam int unsigned ACL_CUT_STAGE_CYCLES = 3;
  localparam int unsigned ACL_RESULT_CYCLE = 2 + ACL_CUT_STAGE_CYCLES * CUT_LEVELS + 5;

  // verilator lint_off UNUSEDSIGNAL
  // tag, vrf, acl_table and reserved are not ACL match fields.
  function automatic ilx_acl_key_t acl_key_of(input ilx_key_t key);
    ilx_acl_key_t fields;
    fields.af        = key.af;
    fields.dst       = key.dst;
    fields.src       = key.src;
    fields.sport     = key.sport;
    fields.dport     = key.dport;
    fields.proto     = key.proto;
    fields.dscp      = key.dscp;
    fields.tcp_flags = key.tcp_flags;
    return fields;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
