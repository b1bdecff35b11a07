// Route lookup pipe internals: the walk state that a slot carries from the VRF
// stage through the node stages to the result read.
package ilx_lpm_pkg;
  import ilx_pkg::*;

  typedef struct packed {
    ilx_slot_kind_e          kind;
    logic [RES_EPOCH_W-1:0]  epoch;
    logic [TAG_W-1:0]        tag;
    logic                    af;
    logic [LEVEL_W-1:0]      last_level;     // probe: stop after this level
    logic [PREFIX_W-1:0]     prefix;         // key dst[127:64]
    logic                    active;         // walk reads the next bank
    logic [NODE_PTR_W-1:0]   node_addr;      // valid with active
    logic                    match_valid;    // deepest match so far
    logic [RESULT_PTR_W-1:0] match_word;
    logic [1:0]              match_lane;
    logic [LEN_W-1:0]        match_len;
    logic                    default_valid;
    logic [NH_W-1:0]         default_nh;
    logic                    bad_vrf;
    logic                    ecc_err;        // uncorrectable word stopped the walk
  } ilx_lpm_walk_t;

  localparam int unsigned POPCNT_GRP_W = 8;  // popcount groups in node cycle 2
  localparam int unsigned POPCNT_GRP_CNT_W = 4;

  // Popcount of one 8-bit group as an adder tree.
  function automatic logic [POPCNT_GRP_CNT_W-1:0] popcount8(input logic [POPCNT_GRP_W-1:0] bits);
    logic [1:0] pair[4];
    logic [2:0] quad[2];
    for (int i = 0; i < 4; i++) pair[i] = 2'(bits[2*i]) + 2'(bits[2*i+1]);
    for (int i = 0; i < 2; i++) quad[i] = 3'(pair[2*i]) + 3'(pair[2*i+1]);
    return POPCNT_GRP_CNT_W'(quad[0]) + POPCNT_GRP_CNT_W'(quad[1]);
  endfunction

endpackage
