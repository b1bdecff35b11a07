// Ilex-LPM shared definitions: widths, table word formats, stream structs and
// the internal interfaces between units. Struct widths are fixed at the largest
// build; smaller builds use fewer low address bits.
package ilx_pkg;

  // ---------------------------------------------------------------------------
  // Build limits and defaults
  // ---------------------------------------------------------------------------
  localparam int unsigned VRF_W = 12;  // VRF_COUNT 64..4096
  localparam int unsigned DEF_VRF_COUNT = 4096;
  localparam int unsigned MIN_NODE_DEPTH = 1024;  // NODE_DEPTH 1K..16K words
  localparam int unsigned MAX_NODE_DEPTH = 16384;
  localparam int unsigned DEF_NODE_DEPTH = 16384;
  localparam int unsigned RESULT_PTR_W = 17;  // RESULT_DEPTH up to 128K words
  localparam int unsigned DEF_RESULT_DEPTH = 98304;
  localparam int unsigned CUT_PTR_W = 12;
  localparam int unsigned DEF_CUT_DEPTH = 4096;
  localparam int unsigned RULE_ROW_W = 10;
  localparam int unsigned DEF_RULE_ROWS = 1024;
  localparam int unsigned MAX_RULE_BANKS = 8;  // RULES_PER_BUCKET is 4 or 8
  localparam int unsigned DEF_RULES_PER_BUCKET = 8;
  localparam int unsigned ACL_TABLE_W = 6;
  localparam int unsigned DEF_ACL_TABLES = 64;
  localparam int unsigned DEF_OUT_CREDITS = 46;
  localparam int unsigned RESULT_FIFO_DEPTH = 48;
  localparam int unsigned DEF_ACL_STAGE_DEPTH = 4;
  localparam int unsigned SLOT_RATIO_W = 9;  // 16..256
  localparam int unsigned DEF_SLOT_RATIO = 64;
  localparam int unsigned MIN_SLOT_RATIO = 16;
  localparam int unsigned MAX_SLOT_RATIO = 256;

  // ---------------------------------------------------------------------------
  // Common field widths
  // ---------------------------------------------------------------------------
  localparam int unsigned TAG_W = 16;
  localparam int unsigned NH_W = 20;
  localparam int unsigned EPOCH_W = 32;
  localparam int unsigned RES_EPOCH_W = 8;  // entry epoch low bits in a result
  localparam int unsigned ADDR_W = 128;
  localparam int unsigned SRC_W = 64;
  localparam int unsigned PREFIX_W = 64;  // route prefixes: IPv4 /32, IPv6 /64
  localparam int unsigned LEN_W = 7;
  localparam int unsigned ACTION_W = 16;
  localparam int unsigned RULE_NUM_W = 11;
  localparam int unsigned PRIO_W = 12;

  // ---------------------------------------------------------------------------
  // Tree bitmap geometry
  // ---------------------------------------------------------------------------
  localparam int unsigned STRIDE = 6;
  localparam int unsigned LEVELS = 11;  // node stages; IPv6 uses all
  localparam int unsigned V4_LEVELS = 6;  // IPv4 finishes after level 5
  localparam int unsigned LEVEL_W = 4;
  localparam int unsigned INT_BM_W = 126;  // prefix lengths 1..6 inside a node
  localparam int unsigned EXT_BM_W = 64;
  localparam int unsigned LANES = 4;  // next hops per result word
  localparam int unsigned MAX_ORDER = 6;  // blocks of 1..64 words
  localparam int unsigned ORDER_W = 3;
  localparam int unsigned SUPERBLOCK = 64;

  // Node bank depth per level in quarters of NODE_DEPTH, sized from the prefix-length
  // mix: IPv4 /19../24 land in level 3, IPv6 /25../48 in levels 4..7; bank 0 holds
  // the roots (2 x VRF_COUNT at most) and bank 1 a word for each of those tables.
  localparam int unsigned NODE_BANK_QUARTERS[LEVELS] = '{4, 3, 3, 8, 6, 4, 3, 6, 2, 2, 2};

  function automatic int unsigned node_bank_depth(input int unsigned node_depth,
                                                  input int unsigned level);
    if (level >= LEVELS) return 0;
    return (node_depth / 4) * NODE_BANK_QUARTERS[level];
  endfunction

  function automatic int unsigned node_bank_max_depth(input int unsigned node_depth);
    int unsigned deepest;
    deepest = 0;
    for (int unsigned k = 0; k < LEVELS; k++)
    if (node_bank_depth(node_depth, k) > deepest) deepest = node_bank_depth(node_depth, k);
    return deepest;
  endfunction

  // Node pointers reach the deepest bank of the largest build (15 bits); roots are
  // in bank 0 only (14 bits).
  localparam int unsigned NODE_PTR_W = $clog2(node_bank_max_depth(MAX_NODE_DEPTH));
  localparam int unsigned ROOT_PTR_W = $clog2(node_bank_depth(MAX_NODE_DEPTH, 0));

  // ---------------------------------------------------------------------------
  // Pipeline timing (cycles). A key accepted in cycle t is in the slot register
  // in t+1; the LPM and ACL pipes present their results in t+1+PIPE_LAT; the
  // merge registers in the next cycle and the result leaves the FIFO bypass in
  // t+40.
  // ---------------------------------------------------------------------------
  localparam int unsigned VRF_STAGE_CYCLES = 2;
  localparam int unsigned NODE_STAGE_CYCLES = 3;
  localparam int unsigned RESULT_STAGE_CYCLES = 2;
  localparam int unsigned PIPE_LAT = 38;  // slot register -> pipe result valid
  localparam int unsigned KEY_TO_RESULT_LAT = 40;  // accept -> result_valid
  localparam int unsigned UPD_RD_LAT = 2;  // update read: ack -> rsp_valid

  // ---------------------------------------------------------------------------
  // SECDED (Hsiao) check width: smallest r with 2^r >= k + r + 1, plus overall
  // parity.
  // ---------------------------------------------------------------------------
  function automatic int unsigned secded_check_w(input int unsigned data_w);
    int unsigned r;
    r = 1;
    while ((1 << r) < (data_w + r + 1)) r++;
    return r + 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Key and result streams
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [TAG_W-1:0]       tag;
    logic [VRF_W-1:0]       vrf;
    logic [ACL_TABLE_W-1:0] acl_table;
    logic                   af;         // 0 IPv4, 1 IPv6
    logic [ADDR_W-1:0]      dst;        // MSB-aligned; IPv4 in [127:96]
    logic [SRC_W-1:0]       src;        // upper 64 bits; IPv4 in [63:32]
    logic [15:0]            sport;
    logic [15:0]            dport;
    logic [7:0]             proto;
    logic [5:0]             dscp;
    logic [7:0]             tcp_flags;
    logic [38:0]            reserved;
  } ilx_key_t;  // 320 bits

  typedef struct packed {
    logic lpm_ecc;
    logic acl_ecc;
    logic bad_vrf;
    logic bad_acl_table;
  } ilx_res_err_t;

  typedef struct packed {
    logic [TAG_W-1:0]       tag;
    logic [NH_W-1:0]        next_hop;
    logic [LEN_W-1:0]       route_len;   // 0 = VRF default
    logic                   route_hit;
    logic [ACTION_W-1:0]    acl_action;
    logic [RULE_NUM_W-1:0]  acl_rule;
    logic                   acl_hit;
    logic [RES_EPOCH_W-1:0] epoch;       // entry epoch, low bits
    ilx_res_err_t           errors;
  } ilx_result_t;  // 84 bits

  localparam int unsigned KEY_W = $bits(ilx_key_t);
  localparam int unsigned RESULT_W = $bits(ilx_result_t);

  // ---------------------------------------------------------------------------
  // Route table words (data bits; SECDED is added by the RAM wrapper)
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [INT_BM_W-1:0]     int_bitmap;   // bit (2^j - 2) + r for j-bit remainder r
    logic [EXT_BM_W-1:0]     ext_bitmap;   // bit c: child for chunk c
    logic [NODE_PTR_W-1:0]   child_base;   // block in bank level+1
    logic [RESULT_PTR_W-1:0] result_base;  // block in the result bank
    logic [8:0]              reserved;
  } ilx_node_t;  // 231 bits, 240 with SECDED

  typedef struct packed {
    logic                  default_valid;
    logic [NH_W-1:0]       default_nh;
    logic                  root_valid;
    logic [ROOT_PTR_W-1:0] root_ptr;      // 1-word array in node bank 0
  } ilx_vrf_entry_t;  // 36 bits, 43 with SECDED

  typedef struct packed {
    logic [LANES-1:0][NH_W-1:0] nh;  // lane i = nh[i]
  } ilx_result_word_t;  // 80 bits, 88 with SECDED

  localparam int unsigned NODE_DATA_W = $bits(ilx_node_t);
  localparam int unsigned VRF_DATA_W = $bits(ilx_vrf_entry_t);
  localparam int unsigned RESULT_DATA_W = $bits(ilx_result_word_t);

  // ---------------------------------------------------------------------------
  // ACL words
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    ACL_KIND_EMPTY = 2'd0,
    ACL_KIND_CUT   = 2'd1,
    ACL_KIND_LEAF  = 2'd2
  } ilx_acl_kind_e;

  // Cut fields: bits = field_value[lsb +: nbits], values right-aligned.
  typedef enum logic [2:0] {
    ACL_FIELD_SRC   = 3'd0,  // 64 bits
    ACL_FIELD_DST   = 3'd1,  // 128 bits
    ACL_FIELD_SPORT = 3'd2,
    ACL_FIELD_DPORT = 3'd3,
    ACL_FIELD_PROTO = 3'd4,
    ACL_FIELD_DSCP  = 3'd5,
    ACL_FIELD_FLAGS = 3'd6
  } ilx_acl_field_e;

  localparam int unsigned CUT_LEVELS = 6;
  localparam int unsigned CUT_MAX_BITS = 6;

  // A leaf keeps its bucket in child_base[RULE_ROW_W-1:0]; other fields zero.
  // Child index is {bits_a, bits_b}; child row = child_base | index.
  typedef struct packed {
    ilx_acl_kind_e        kind;
    ilx_acl_field_e       field_a;
    logic [6:0]           lsb_a;
    logic [2:0]           nbits_a;
    ilx_acl_field_e       field_b;
    logic [6:0]           lsb_b;
    logic [2:0]           nbits_b;
    logic [CUT_PTR_W-1:0] child_base;
  } ilx_cut_node_t;  // 40 bits, 47 with SECDED

  // Table root (flops). Kind cut: row in cut bank 0; kind leaf: row[9:0] bucket.
  typedef struct packed {
    logic                 valid;
    ilx_acl_kind_e        kind;
    logic [CUT_PTR_W-1:0] row;
    logic [ACTION_W-1:0]  default_action;
  } ilx_acl_root_t;  // 31 bits

  typedef struct packed {
    logic                  valid;
    logic                  af;
    logic                  af_care;
    logic [SRC_W-1:0]      src_prefix;
    logic [6:0]            src_len;     // 0..64
    logic [ADDR_W-1:0]     dst_prefix;
    logic [7:0]            dst_len;     // 0..128
    logic [15:0]           sport_lo;
    logic [15:0]           sport_hi;
    logic [15:0]           dport_lo;
    logic [15:0]           dport_hi;
    logic [7:0]            proto;
    logic [7:0]            proto_mask;
    logic [5:0]            dscp;
    logic [5:0]            dscp_mask;
    logic [7:0]            tcp_flags;
    logic [7:0]            tcp_flags_mask;
    logic [PRIO_W-1:0]     prio;        // lower value wins
    logic [ACTION_W-1:0]   action;
    logic [RULE_NUM_W-1:0] rule_num;
  } ilx_rule_t;  // 357 bits, 367 with SECDED

  localparam int unsigned CUT_DATA_W = $bits(ilx_cut_node_t);
  localparam int unsigned RULE_DATA_W = $bits(ilx_rule_t);

  // ---------------------------------------------------------------------------
  // Command and completion streams (256-bit AXI4-Stream beats)
  // ---------------------------------------------------------------------------
  localparam int unsigned AXIS_W = 256;

  typedef enum logic [3:0] {
    OP_NONE           = 4'h0,
    OP_ROUTE_INSERT   = 4'h1,
    OP_ROUTE_DELETE   = 4'h2,
    OP_ROUTE_FLUSH    = 4'h3,
    OP_ACL_ALLOC      = 4'h4,
    OP_ACL_FREE       = 4'h5,
    OP_ACL_WRITE_NODE = 4'h6,
    OP_ACL_WRITE_RULE = 4'h7,
    OP_ACL_FLIP       = 4'h8,
    OP_ROUTE_RECLAIM  = 4'h9,  // rebuild the LPM allocator maps from the live tries
    OP_ACL_REBUILD    = 4'hA,  // ACL pool superblocks out of use: start or end their repair
    OP_ACL_CLAIM      = 4'hB,  // mark a live block allocated during a repair
    OP_CONT           = 4'hF   // continuation beat; never an opcode
  } ilx_opcode_e;

  typedef enum logic [3:0] {
    ST_OK            = 4'd0,
    ST_REPLACED      = 4'd1,
    ST_NOT_FOUND     = 4'd2,
    ST_OUT_OF_MEMORY = 4'd3,
    ST_BAD_LENGTH    = 4'd4,
    ST_BAD_VRF       = 4'd5,
    ST_BAD_COMMAND   = 4'd6,
    ST_ECC_ERROR     = 4'd7,
    ST_BAD_BLOCK     = 4'd8
  } ilx_status_e;
  localparam int unsigned NUM_STATUS = 9;

  // Beat header in tdata[31:0]; later beats carry OP_CONT in code.
  typedef struct packed {
    logic [7:0]       reserved_hi;
    logic [TAG_W-1:0] tag;
    logic [1:0]       reserved_lo;
    logic [1:0]       beats;         // 1 or 2 (first beat only)
    ilx_opcode_e      code;
  } ilx_cmd_hdr_t;  // 32 bits

  localparam int unsigned CMD_BODY_W = AXIS_W - $bits(ilx_cmd_hdr_t);  // 224

  typedef struct packed {
    logic [CMD_BODY_W-105:0] pad;
    logic [VRF_W-1:0]        vrf;
    logic                    af;
    logic [LEN_W-1:0]        len;
    logic [PREFIX_W-1:0]     prefix;     // MSB-aligned; IPv4 in [63:32]
    logic [NH_W-1:0]         next_hop;
  } ilx_cmd_route_body_t;  // INSERT, DELETE

  typedef struct packed {
    logic [CMD_BODY_W-35:0] pad;
    logic [VRF_W-1:0]       vrf;
    logic                   af;
    logic                   default_valid;
    logic [NH_W-1:0]        default_nh;
  } ilx_cmd_flush_body_t;

  // ACL pools: 0..5 cut bank of that level, 6 rule rows (buckets).
  localparam int unsigned ACL_POOL_RULE = 6;

  typedef struct packed {
    logic [CMD_BODY_W-7:0] pad;
    logic [2:0]            pool;
    logic [ORDER_W-1:0]    order;
  } ilx_cmd_alloc_body_t;

  typedef struct packed {
    logic [CMD_BODY_W-19:0] pad;
    logic [2:0]             pool;
    logic [CUT_PTR_W-1:0]   base;
    logic [ORDER_W-1:0]     order;
  } ilx_cmd_free_body_t;

  typedef struct packed {
    logic [CMD_BODY_W-56:0] pad;
    logic [2:0]             level;
    logic [CUT_PTR_W-1:0]   row;
    ilx_cut_node_t          node;
  } ilx_cmd_node_body_t;

  localparam int unsigned RULE_LO_W = AXIS_W - 4;  // 252 bits in beat 1
  localparam int unsigned RULE_HI_W = RULE_DATA_W - RULE_LO_W;  // 105 in beat 0

  typedef struct packed {
    logic [CMD_BODY_W-RULE_HI_W-14:0] pad;
    logic [2:0]                       bank;
    logic [RULE_ROW_W-1:0]            row;
    logic [RULE_HI_W-1:0]             rule_hi;
  } ilx_cmd_rule_body_t;

  typedef struct packed {
    logic [RULE_LO_W-1:0] rule_lo;
    ilx_opcode_e          code;      // OP_CONT
  } ilx_cmd_rule_beat1_t;

  typedef struct packed {
    logic [CMD_BODY_W-38:0] pad;
    logic [ACL_TABLE_W-1:0] table_id;
    ilx_acl_root_t          root;
  } ilx_cmd_flip_body_t;

  typedef struct packed {
    logic [AXIS_W-90:0]   pad;
    logic                 ecc;       // uncorrectable in the completion FIFO
    logic [31:0]          data;      // ACL_ALLOC: base
    logic [EPOCH_W-1:0]   epoch;
    logic [TAG_W-1:0]     tag;
    ilx_status_e          status;
    ilx_opcode_e          opcode;
  } ilx_cpl_beat_t;

  // ---------------------------------------------------------------------------
  // Internal: decoded commands and completions
  // ---------------------------------------------------------------------------
  typedef struct packed {
    ilx_opcode_e         opcode;         // INSERT, DELETE, FLUSH
    logic [TAG_W-1:0]    tag;
    logic [VRF_W-1:0]    vrf;
    logic                af;
    logic [LEN_W-1:0]    len;
    logic [PREFIX_W-1:0] prefix;
    logic [NH_W-1:0]     next_hop;       // FLUSH: new default next hop
    logic                default_valid;  // FLUSH only
  } ilx_route_cmd_t;

  typedef struct packed {
    ilx_opcode_e            opcode;      // ALLOC, FREE, WRITE_NODE, WRITE_RULE, FLIP
    logic [TAG_W-1:0]       tag;
    logic [2:0]             pool;        // ALLOC/FREE pool, node level, rule bank
    logic [CUT_PTR_W-1:0]   addr;        // FREE base, node row, rule row
    logic [ORDER_W-1:0]     order;
    ilx_cut_node_t          node;
    ilx_rule_t              rule;
    logic [ACL_TABLE_W-1:0] table_id;
    ilx_acl_root_t          root;
  } ilx_acl_cmd_t;

  typedef struct packed {
    ilx_opcode_e        opcode;
    ilx_status_e        status;
    logic [TAG_W-1:0]   tag;
    logic [EPOCH_W-1:0] epoch;
    logic [31:0]        data;
  } ilx_cpl_t;  // 88 bits

  // ---------------------------------------------------------------------------
  // Internal: lookup slot (ilx_key -> pipes). Every cycle carries one slot.
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    SLOT_EMPTY = 2'd0,  // update slot: each bank serves one queued access
    SLOT_KEY   = 2'd1,
    SLOT_PROBE = 2'd2
  } ilx_slot_kind_e;

  typedef struct packed {
    logic [VRF_W-1:0]    vrf;
    logic                af;
    logic [PREFIX_W-1:0] prefix;      // walked like dst[127:64]
    logic [LEVEL_W-1:0]  last_level;  // stop after reading this level
  } ilx_probe_req_t;

  typedef struct packed {
    ilx_slot_kind_e         kind;
    logic [RES_EPOCH_W-1:0] epoch;       // entry epoch; bit 0 is the in-flight tag
    ilx_key_t               key;         // probe: vrf, af, dst[127:64] = prefix
    logic [LEVEL_W-1:0]     last_level;  // probe only
  } ilx_slot_t;

  // Probe return: one bus, at most one level per cycle, levels in order.
  typedef struct packed {
    logic                  valid;
    logic                  is_vrf;      // VRF entry (level field unused)
    logic [LEVEL_W-1:0]    level;
    logic [NODE_PTR_W-1:0] addr;        // node address in bank `level`
    ilx_vrf_entry_t        vrf_entry;
    ilx_node_t             node;        // corrected
    logic                  ecc_corr;
    logic                  ecc_uncorr;  // data meaningless; walk stops
    logic                  last;        // no further return for this probe
  } ilx_probe_rsp_t;

  // ---------------------------------------------------------------------------
  // Internal: lookup pipe outputs, aligned at PIPE_LAT
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                   valid;
    logic [TAG_W-1:0]       tag;
    logic [RES_EPOCH_W-1:0] epoch;
    logic [NH_W-1:0]        next_hop;
    logic [LEN_W-1:0]       route_len;
    logic                   route_hit;
    logic                   lpm_ecc;
    logic                   bad_vrf;
  } ilx_lpm_res_t;

  typedef struct packed {
    logic                  valid;
    logic [ACTION_W-1:0]   action;
    logic [RULE_NUM_W-1:0] rule_num;
    logic                  hit;
    logic                  acl_ecc;
    logic                  bad_acl_table;
  } ilx_acl_res_t;

  // ---------------------------------------------------------------------------
  // Internal: bank update ports. The requester holds req.valid until ack (the
  // cycle the access is performed at the macro, when an update slot passes).
  // A read's response is valid UPD_RD_LAT cycles after its ack.
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                  valid;
    logic                  write;
    logic                  visible;  // the granted visible write (rule V2)
    logic [VRF_W:0]        addr;     // {vrf, af}
    ilx_vrf_entry_t        data;
  } ilx_vrf_upd_req_t;

  typedef struct packed {
    logic                  valid;
    ilx_vrf_entry_t        data;
    logic                  ecc_corr;
    logic                  ecc_uncorr;
  } ilx_vrf_upd_rsp_t;

  // Route table an update access works for: named in its ECC log record.
  typedef struct packed {
    logic [VRF_W-1:0] vrf;
    logic             af;
  } ilx_route_ctx_t;

  typedef struct packed {
    logic                  valid;
    logic                  write;
    logic                  visible;
    logic [NODE_PTR_W-1:0] addr;
    ilx_node_t             data;
    ilx_route_ctx_t        ctx;
  } ilx_node_upd_req_t;

  typedef struct packed {
    logic      valid;
    ilx_node_t data;
    logic      ecc_corr;
    logic      ecc_uncorr;
  } ilx_node_upd_rsp_t;

  typedef struct packed {
    logic                    valid;
    logic                    write;
    logic [RESULT_PTR_W-1:0] addr;
    ilx_result_word_t        data;
    ilx_route_ctx_t          ctx;
  } ilx_result_upd_req_t;  // result words are never a visible write

  typedef struct packed {
    logic             valid;
    ilx_result_word_t data;
    logic             ecc_corr;
    logic             ecc_uncorr;
  } ilx_result_upd_rsp_t;

  // ACL banks are written only (host-driven contents).
  typedef struct packed {
    logic                 valid;
    logic [CUT_PTR_W-1:0] addr;
    ilx_cut_node_t        data;
  } ilx_cut_upd_req_t;

  typedef struct packed {
    logic                  valid;
    logic [RULE_ROW_W-1:0] addr;
    ilx_rule_t             data;
  } ilx_rule_upd_req_t;

  typedef struct packed {
    logic                   valid;
    logic [ACL_TABLE_W-1:0] table_id;
    ilx_acl_root_t          root;
  } ilx_root_wr_t;  // performed in the cycle it is valid

  // ---------------------------------------------------------------------------
  // Internal: allocator. Pools 0..10 node banks, 11 result bank, 12..17 cut
  // banks, 18 rule rows.
  // ---------------------------------------------------------------------------
  localparam int unsigned NUM_POOLS = 19;
  localparam int unsigned POOL_W = 5;
  localparam int unsigned POOL_RESULT = 11;
  localparam int unsigned POOL_CUT0 = 12;
  localparam int unsigned POOL_RULE = 18;
  localparam int unsigned NUM_LPM_POOLS = 12;
  localparam int unsigned NUM_ACL_POOLS = 7;
  localparam int unsigned BLOCK_PTR_W = RESULT_PTR_W;
  localparam int unsigned FREE_WORDS_W = RESULT_PTR_W + 1;
  localparam int unsigned LPM_DFL_DEPTH = 32;
  localparam int unsigned ACL_DFL_DEPTH = 16;

  typedef enum logic [2:0] {
    ALLOC_OP_ALLOC   = 3'd0,
    ALLOC_OP_FREE    = 3'd1,  // immediate free (abort of a command never visible)
    ALLOC_OP_CLAIM   = 3'd2,  // map rebuild: mark the exact block (base, order) allocated
    ALLOC_OP_RB_OPEN = 3'd3,  // ACL pools: clear the maps out of use, open claims
    ALLOC_OP_RB_END  = 3'd4   // ACL pools: put the rebuilt superblocks back in use
  } ilx_alloc_op_e;

  typedef struct packed {
    ilx_alloc_op_e          op;
    logic [ORDER_W-1:0]     order;
    logic [BLOCK_PTR_W-1:0] base;   // FREE and CLAIM only
  } ilx_alloc_req_t;

  typedef enum logic [1:0] {
    ALLOC_OK        = 2'd0,
    ALLOC_OOM       = 2'd1,
    ALLOC_BAD_BLOCK = 2'd2,
    ALLOC_ECC       = 2'd3   // the superblock's map word was unreadable: it is out of use
  } ilx_alloc_status_e;

  typedef struct packed {
    ilx_alloc_status_e      status;
    logic [BLOCK_PTR_W-1:0] base;    // ALLOC: block; RB_OPEN: superblocks; RB_END: free words
  } ilx_alloc_rsp_t;

  // Deferred free: released once no key older than `epoch` is in flight.
  typedef struct packed {
    logic [POOL_W-1:0]      pool;
    logic [BLOCK_PTR_W-1:0] base;
    logic [ORDER_W-1:0]     order;
    logic [EPOCH_W-1:0]     epoch;
  } ilx_dfl_entry_t;

  // Delete-only scratch blocks, reserved at the top of each LPM bank at init.
  function automatic logic [BLOCK_PTR_W-1:0] scratch_base(input int unsigned depth);
    return BLOCK_PTR_W'(depth - 64);
  endfunction
  function automatic logic [BLOCK_PTR_W-1:0] result_scratch_base(input int unsigned depth);
    return BLOCK_PTR_W'(depth - 32);
  endfunction
  localparam int unsigned NODE_SCRATCH_ORDER = 6;
  localparam int unsigned RESULT_SCRATCH_ORDER = 5;

  // ---------------------------------------------------------------------------
  // Internal: ECC events, one record per RAM read that found an error
  // ---------------------------------------------------------------------------
  localparam int unsigned SYNDROME_W = 10;
  localparam int unsigned ECC_ADDR_W = 17;

  typedef struct packed {
    logic                  valid;
    logic                  uncorr;
    logic [5:0]            ram_id;
    logic [ECC_ADDR_W-1:0] addr;
    logic [SYNDROME_W-1:0] syndrome;
    logic                  ctx_valid;  // route-table RAMs: the key's or command's table
    ilx_route_ctx_t        ctx;
  } ilx_ecc_evt_t;

  // RAM ids in the ECC log
  localparam int unsigned RAM_ID_VRF = 0;
  localparam int unsigned RAM_ID_NODE0 = 1;  // node bank k: 1 + k
  localparam int unsigned RAM_ID_RESULT = 12;
  localparam int unsigned RAM_ID_CUT0 = 13;  // cut bank l: 13 + l
  localparam int unsigned RAM_ID_RULE0 = 19;  // rule bank b: 19 + b
  localparam int unsigned RAM_ID_MAP0 = 27;  // allocator map of pool p: 27 + p
  localparam int unsigned RAM_ID_RESULT_FIFO = 46;
  localparam int unsigned RAM_ID_CMD_FIFO = 47;
  localparam int unsigned RAM_ID_CPL_FIFO = 48;
  localparam int unsigned RAM_ID_ACL_STAGE = 49;  // staged rules of ACL_WRITE_RULE (ilx_commit)
  localparam int unsigned RAM_ID_CE_LOG = 50;  // the ECC logs' own RAMs
  localparam int unsigned RAM_ID_UE_LOG = 51;

  localparam int unsigned NUM_LPM_ECC = 13;  // VRF, node 0..10, result
  localparam int unsigned NUM_ACL_ECC = CUT_LEVELS + MAX_RULE_BANKS;
  localparam int unsigned NUM_ECC_SRC = NUM_LPM_ECC + NUM_ACL_ECC + NUM_POOLS + 2;

  // ---------------------------------------------------------------------------
  // Tree bitmap helpers
  // ---------------------------------------------------------------------------
  // Bit of the internal bitmap for a j-bit remainder r (j = 1..6).
  function automatic logic [6:0] int_bit_index(input logic [2:0] j, input logic [5:0] chunk);
    return 7'((7'd1 << j) - 7'd2) + 7'(chunk >> (3'd6 - j));
  endfunction

  // 6-bit chunk of a 64-bit MSB-aligned prefix at level (bits past 63 are 0).
  function automatic logic [STRIDE-1:0] prefix_chunk(input logic [PREFIX_W-1:0] prefix,
                                                     input logic [LEVEL_W-1:0] level);
    logic [PREFIX_W+STRIDE-1:0] ext;
    ext = {prefix, {STRIDE{1'b0}}};
    return ext[PREFIX_W+STRIDE-1-STRIDE*level-:STRIDE];
  endfunction

endpackage
