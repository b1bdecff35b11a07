// Allocator map word format, pool stage encodings, pending ACL free slot and buddy
// helpers, shared by the allocator's modules, their checkers and the formal harnesses.
// All vectors are one 64-word superblock.
package ilx_alloc_pkg;
  import ilx_pkg::*;

  localparam int unsigned SB_WORDS = SUPERBLOCK;
  localparam int unsigned SB_OFF_W = 6;
  localparam int unsigned NUM_ORDERS = MAX_ORDER + 1;
  localparam int unsigned MAP_DATA_W = 2 * SB_WORDS;
  localparam logic [ORDER_W-1:0] ORDER_NONE = 3'd7;  // summary: no free block

  typedef struct packed {
    logic [SB_WORDS-1:0] start;  // a block starts at this word
    logic [SB_WORDS-1:0] occ;    // word allocated
  } ilx_map_word_t;

  // Pending ACL free: map blocks are disjoint, so pool and base name the block.
  typedef struct packed {
    logic [POOL_W-1:0]      pool;
    logic [BLOCK_PTR_W-1:0] base;
  } ilx_acl_pend_t;

  // free[o][i]: aligned block i of order o is entirely free (bits past
  // SB_WORDS >> o are zero).
  typedef logic [NUM_ORDERS-1:0][SB_WORDS-1:0] ilx_order_vec_t;

  // Pool sequencer (ilx_alloc_pool) stages, request sources and operation
  // kinds, which its superblock side (ilx_alloc_pool_sb) also decodes.
  typedef enum logic [3:0] {
    ST_SWEEP,       // init and rebuild: clear map words, set summaries
    ST_IDLE,
    ST_PICK_GROUP,  // alloc: best order and group; others: superblock from base
    ST_PICK_SB,     // alloc: superblock inside the group
    ST_READ,        // map address to the RAM
    ST_CAPTURE,     // RAM code word and syndrome
    ST_CORRECT,     // SECDED correction
    ST_EVAL,        // alloc: free block vectors; free: exact-block check; claim: all free
    ST_SELECT,      // alloc: first preferred block
    ST_PLACE,       // new map word
    ST_WRITE,       // map write-back, summary, counter, response
    ST_SCAN,        // repair and recount: one superblock per cycle
    ST_SCAN_DRAIN,  // scan reads still in the pipeline
    ST_SCAN_END     // counter, flags, response
  } ilx_pool_stage_e;

  typedef enum logic [1:0] {
    SRC_PORT = 2'd0,
    SRC_REL  = 2'd1,
    SRC_CHK  = 2'd2
  } ilx_pool_src_e;

  typedef enum logic [2:0] {
    KIND_ALLOC   = 3'd0,
    KIND_FREE    = 3'd1,
    KIND_CHECK   = 3'd2,
    KIND_CLAIM   = 3'd3,
    KIND_RB_OPEN = 3'd4,
    KIND_RB_END  = 3'd5
  } ilx_pool_kind_e;

  function automatic ilx_order_vec_t free_blocks(input logic [SB_WORDS-1:0] occ);
    ilx_order_vec_t free_vec;
    free_vec = '0;
    free_vec[0] = ~occ;
    for (int o = 1; o < NUM_ORDERS; o++) begin
      for (int i = 0; i < (SB_WORDS >> o); i++) begin
        free_vec[o][i] = free_vec[o-1][2*i] & free_vec[o-1][2*i+1];
      end
    end
    return free_vec;
  endfunction

  // Largest order with a free aligned block, or ORDER_NONE.
  function automatic logic [ORDER_W-1:0] largest_free_order(input logic [SB_WORDS-1:0] occ);
    ilx_order_vec_t               free_vec;
    logic           [ORDER_W-1:0] order;
    free_vec = free_blocks(occ);
    order = ORDER_NONE;
    for (int o = 0; o < NUM_ORDERS; o++) begin
      if (|free_vec[o]) order = ORDER_W'(o);
    end
    return order;
  endfunction

  // Words of the aligned order-`order` block that holds word `off` (order <= 6).
  function automatic logic [SB_WORDS-1:0] block_mask(input logic [SB_OFF_W-1:0] off,
                                                     input logic [ORDER_W-1:0] order);
    logic [SB_WORDS-1:0] mask;
    for (int w = 0; w < SB_WORDS; w++) begin
      mask[w] = ((SB_OFF_W'(w) ^ off) >> order) == '0;
    end
    return mask;
  endfunction

  // Exact allocated block: start bit at the base, every word occupied, no start
  // inside, and the block ends at a start bit, a free word or the superblock end.
  function automatic logic exact_block(input ilx_map_word_t map, input logic [SB_OFF_W-1:0] off,
                                       input logic [ORDER_W-1:0] order);
    logic [SB_WORDS-1:0] mask;
    logic [  SB_OFF_W:0] end_off;
    logic                end_ok;
    logic                aligned;
    mask = block_mask(off, order);
    aligned = (off & SB_OFF_W'((7'd1 << order) - 7'd1)) == '0;
    end_off = {1'b0, off} + (7'd1 << order);
    end_ok = end_off[SB_OFF_W] | map.start[end_off[SB_OFF_W-1:0]] | ~map.occ[end_off[SB_OFF_W-1:0]];
    return (order <= ORDER_W'(MAX_ORDER)) & aligned & map.start[off] & ((map.occ & mask) == mask) &
        ((map.start & mask) == (SB_WORDS'(1) << off)) & end_ok;
  endfunction

  // Map word after init: empty, or holding the reserved (scratch) block.
  function automatic ilx_map_word_t init_word(input int unsigned sb, input bit reserved_en,
                                              input int unsigned reserved_base,
                                              input logic [ORDER_W-1:0] reserved_order);
    ilx_map_word_t word;
    word = '0;
    if (reserved_en && (reserved_base / SB_WORDS) == sb) begin
      word.occ = block_mask(SB_OFF_W'(reserved_base % SB_WORDS), reserved_order);
      word.start[reserved_base%SB_WORDS] = 1'b1;
    end
    return word;
  endfunction

  // Log-depth prefix OR: bit i is the OR of bits 0..i.
  function automatic logic [63:0] prefix_or64(input logic [63:0] vec);
    logic [63:0] acc;
    acc = vec;
    for (int shift = 1; shift < 64; shift = shift * 2) acc = acc | (acc << shift);
    return acc;
  endfunction

  // Lowest set bit as a one-hot vector.
  function automatic logic [63:0] first_onehot64(input logic [63:0] vec);
    return vec & ~(prefix_or64(vec) << 1);
  endfunction

  // Index of a one-hot vector (OR trees, one per index bit).
  function automatic logic [5:0] encode64(input logic [63:0] onehot);
    logic [5:0] index;
    for (int b = 0; b < 6; b++) begin
      logic [63:0] sel;
      for (int i = 0; i < 64; i++) sel[i] = onehot[i] & (((i >> b) & 1) == 1);
      index[b] = |sel;
    end
    return index;
  endfunction

endpackage
