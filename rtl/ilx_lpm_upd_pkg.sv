// Types and helpers private to the route update engine (ilx_lpm_upd and its
// submodules): copy jobs, the command plan, popcounts and block orders.
package ilx_lpm_upd_pkg;
  import ilx_pkg::*;

  localparam int unsigned CNT_W = 7;  // nodes 0..64, entries 0..126
  localparam int unsigned WORDS_W = 6;  // result words 0..32
  localparam int unsigned SUPER_CNT_W = 4;  // superseded blocks 0..12
  localparam int unsigned LPM_POOL_W = 4;  // pools 0..11

  // Node-bank copy: the new array is the old one with a node spliced in or out.
  typedef enum logic [1:0] {
    NODE_COPY   = 2'd0,  // new[j] = old[j]
    NODE_INSERT = 2'd1,  // new[pos] = inserted word, old[pos..] move up one
    NODE_REMOVE = 2'd2   // old[pos] dropped, old[pos+1..] move down one
  } node_mode_e;

  typedef struct packed {
    logic                  valid;
    node_mode_e            mode;
    logic [NODE_PTR_W-1:0] src_base;
    logic [CNT_W-1:0]      new_count;  // nodes written, 1..64
    logic [5:0]            pos;
  } node_job_t;

  // Result-bank copy: entries (lanes) shift across words.
  typedef enum logic [1:0] {
    RES_COPY    = 2'd0,
    RES_INSERT  = 2'd1,
    RES_REPLACE = 2'd2,
    RES_REMOVE  = 2'd3
  } res_mode_e;

  typedef struct packed {
    logic                    valid;
    res_mode_e               mode;
    logic [RESULT_PTR_W-1:0] src_base;
    logic [CNT_W-1:0]        old_count;  // entries
    logic [CNT_W-1:0]        new_count;  // entries, 1..126
    logic [CNT_W-1:0]        index;      // entry inserted, replaced or removed
    logic [NH_W-1:0]         nh;
  } res_job_t;

  typedef enum logic [2:0] {
    KIND_DONE     = 3'd0,  // complete with the status, nothing written
    KIND_VRF      = 3'd1,  // visible VRF entry only (len 0, flush)
    KIND_RESULT   = 3'd2,  // result array rebuilt, visible node L
    KIND_CHAIN    = 3'd3,  // child array grown plus a chain of new nodes
    KIND_COLLAPSE = 3'd4   // emptied chain cut off at the deepest kept ancestor
  } plan_kind_e;

  // Which pointer of the visible word takes the base of a new block.
  typedef enum logic [1:0] {
    PATCH_NONE   = 2'd0,
    PATCH_CHILD  = 2'd1,
    PATCH_RESULT = 2'd2,
    PATCH_ROOT   = 2'd3
  } patch_e;

  typedef struct packed {
    plan_kind_e                                kind;
    ilx_status_e                               status;
    logic [NUM_LPM_POOLS-1:0]                  alloc_need;
    logic [NUM_LPM_POOLS-1:0][ORDER_W-1:0]     alloc_order;
    logic [NUM_LPM_POOLS-1:0]                  super_valid;
    logic [NUM_LPM_POOLS-1:0][BLOCK_PTR_W-1:0] super_base;
    logic [NUM_LPM_POOLS-1:0][ORDER_W-1:0]     super_order;
    logic [SUPER_CNT_W-1:0]                    super_count;
    logic [LEVEL_W-1:0]                        copy_bank;       // the one real node copy
    node_job_t                                 copy_job;
    logic [LEVELS-1:0]                         single_mask;     // one-node arrays of new nodes
    res_job_t                                  res_job;
    logic                                      vis_is_vrf;
    logic [LEVEL_W-1:0]                        vis_bank;
    logic [NODE_PTR_W-1:0]                     vis_addr;
    ilx_node_t                                 vis_node;
    ilx_vrf_entry_t                            vis_vrf;
    patch_e                                    vis_patch;
    logic [LPM_POOL_W-1:0]                     vis_patch_pool;
    logic                                      scratch_ok;      // delete: build in scratch on OOM
    logic                                      walk;            // flush: walk the old root
  } plan_t;

  // Tree popcount of 64 bits (no long carry chain).
  function automatic logic [6:0] popcount64(input logic [63:0] v);
    logic [15:0][2:0] nib;
    logic [ 3:0][4:0] quad;
    for (int i = 0; i < 16; i++) begin
      nib[i] = 3'(v[4*i]) + 3'(v[4*i+1]) + 3'(v[4*i+2]) + 3'(v[4*i+3]);
    end
    for (int i = 0; i < 4; i++) begin
      quad[i] = 5'(nib[4*i]) + 5'(nib[4*i+1]) + 5'(nib[4*i+2]) + 5'(nib[4*i+3]);
    end
    return 7'(quad[0]) + 7'(quad[1]) + 7'(quad[2]) + 7'(quad[3]);
  endfunction

  // Order of the block for an array of n nodes (n = 1..64).
  function automatic logic [ORDER_W-1:0] node_order(input logic [CNT_W-1:0] n);
    if (n <= 7'd1) return 3'd0;
    else if (n <= 7'd2) return 3'd1;
    else if (n <= 7'd4) return 3'd2;
    else if (n <= 7'd8) return 3'd3;
    else if (n <= 7'd16) return 3'd4;
    else if (n <= 7'd32) return 3'd5;
    else return 3'd6;
  endfunction

  function automatic logic [WORDS_W-1:0] result_words(input logic [CNT_W-1:0] m);
    return WORDS_W'((8'(m) + 8'd3) >> 2);
  endfunction

  // Order of the block for a result array of m entries (m = 1..126).
  function automatic logic [ORDER_W-1:0] result_order(input logic [CNT_W-1:0] m);
    return node_order(CNT_W'(result_words(m)));
  endfunction

  // Level of the node that holds a prefix of length len >= 1: ceil(len/6)-1.
  function automatic logic [LEVEL_W-1:0] level_of_len(input logic [LEN_W-1:0] len);
    logic [LEVEL_W-1:0] level;
    level = '0;
    for (int t = 1; t < LEVELS; t++) begin
      if (len > LEN_W'(STRIDE * t)) level = level + 1'b1;
    end
    return level;
  endfunction

endpackage
