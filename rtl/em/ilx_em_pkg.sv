// Exact-match block (ilx_em_top) shared definitions: build limits, key, result and
// table entry formats, command and completion layouts, H3 seed expansion constants
// and the structs of the interfaces between its units.
package ilx_em_pkg;
  import ilx_pkg::TAG_W;
  import ilx_pkg::NH_W;
  import ilx_pkg::EPOCH_W;
  import ilx_pkg::RES_EPOCH_W;
  import ilx_pkg::AXIS_W;
  import ilx_pkg::ilx_cmd_hdr_t;

  // ---------------------------------------------------------------------------
  // Build limits and defaults. Struct fields are sized for the largest build;
  // smaller builds use the low row bits only.
  // ---------------------------------------------------------------------------
  localparam int unsigned EM_MAX_WAYS = 5;  // structs; the block has 5 ways
  localparam int unsigned EM_DEF_WAYS = 5;  // unit parameter WAYS: 3..5 for proof builds only
  localparam int unsigned EM_WAY_W = 3;
  localparam int unsigned EM_MIN_ROWS = 1024;  // EM_ROWS: a power of two, 1K..16K
  localparam int unsigned EM_MAX_ROWS = 16384;
  localparam int unsigned EM_DEF_ROWS = 16384;
  localparam int unsigned EM_ROW_W = $clog2(EM_MAX_ROWS);  // 14: row fields, hash rows
  localparam int unsigned EM_MIN_SEARCH = 16;  // EM_SEARCH: rows a search may read
  localparam int unsigned EM_MAX_SEARCH = 256;
  localparam int unsigned EM_DEF_SEARCH = 128;
  localparam int unsigned EM_NODE_W = $clog2(EM_MAX_SEARCH + EM_MAX_WAYS);  // search node index
  localparam int unsigned EM_MAX_DEPTH = 8;  // search tree depth limit: at most 7 moves
  localparam int unsigned EM_DEPTH_W = 3;  // a node keeps depth - 1 (0..7)
  localparam int unsigned EM_DEF_OUT_CREDITS = 10;
  localparam int unsigned EM_RESULT_FIFO_DEPTH = 10;  // holds every credited result
  localparam int unsigned EM_DEF_SLOT_RATIO = ilx_pkg::DEF_SLOT_RATIO;  // 64, range 16..256

  // Timing (cycles). A key accepted in cycle t is in the intake register in t+1
  // (hash cycle), reads the ways in t+2 (observation cycle) and its result is
  // valid in t+7 through the FIFO bypass.
  localparam int unsigned EM_KEY_TO_RESULT_LAT = 7;
  localparam int unsigned EM_PIPE_LAT = 5;  // intake register -> pipe result valid
  localparam int unsigned EM_UPD_RD_LAT = 2;  // engine read: ack -> rsp valid
  localparam int unsigned EM_ENG_HASH_LAT = 1;  // engine hash port: req -> rsp valid
  localparam int unsigned EM_QUIET_CYCLES = 4;  // after a matrix change, no write to the way

  // ---------------------------------------------------------------------------
  // Key kinds and value widths. value is MSB-aligned; bits below a kind's width
  // are masked to zero before hashing, storing and comparing.
  // ---------------------------------------------------------------------------
  localparam int unsigned EM_KIND_W = 2;
  localparam int unsigned EM_TABLE_W = 12;
  localparam int unsigned EM_VALUE_W = 128;
  localparam int unsigned EM_DATA_W = 12;  // opaque payload beside the next hop

  typedef enum logic [EM_KIND_W-1:0] {
    EM_KIND_IPV4     = 2'd0,  // value[127:96]
    EM_KIND_IPV6     = 2'd1,  // value[127:0]
    EM_KIND_LABEL    = 2'd2,  // value[127:108]
    EM_KIND_RESERVED = 2'd3   // lookup: bad_kind; command: BAD_COMMAND
  } ilx_em_kind_e;

  localparam int unsigned EM_IPV4_W = 32;
  localparam int unsigned EM_LABEL_W = 20;

  // ---------------------------------------------------------------------------
  // Key and result streams
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [TAG_W-1:0]      tag;
    ilx_em_kind_e          kind;
    logic [EM_TABLE_W-1:0] table_id;  // VRF for hosts, label space for labels
    logic [EM_VALUE_W-1:0] value;
  } ilx_em_key_t;  // 158 bits

  // Hash and compare key: key[141:0] with the value masked.
  typedef struct packed {
    ilx_em_kind_e          kind;
    logic [EM_TABLE_W-1:0] table_id;
    logic [EM_VALUE_W-1:0] value;
  } ilx_em_hkey_t;  // 142 bits

  localparam int unsigned EM_HKEY_W = $bits(ilx_em_hkey_t);

  typedef struct packed {
    logic ecc;       // an uncorrectable candidate word and no readable match, or
                     // the result was uncorrectable in the result FIFO
    logic bad_kind;  // kind 3
  } ilx_em_res_err_t;

  typedef struct packed {
    logic [TAG_W-1:0]       tag;
    logic                   hit;
    logic [NH_W-1:0]        next_hop;
    logic [EM_DATA_W-1:0]   data;
    logic [RES_EPOCH_W-1:0] epoch;     // epoch of the observation cycle, low bits
    ilx_em_res_err_t        errors;
  } ilx_em_result_t;  // 59 bits

  localparam int unsigned EM_KEY_W = $bits(ilx_em_key_t);
  localparam int unsigned EM_RESULT_W = $bits(ilx_em_result_t);

  // ---------------------------------------------------------------------------
  // Table entry: one format for all kinds (data bits; SECDED added by the RAM
  // wrapper, 9 check bits above them: 184-bit codeword).
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                  valid;
    ilx_em_kind_e          kind;
    logic [EM_TABLE_W-1:0] table_id;
    logic [EM_VALUE_W-1:0] value;     // masked
    logic [NH_W-1:0]       next_hop;
    logic [EM_DATA_W-1:0]  data;
  } ilx_em_entry_t;  // 175 bits

  localparam int unsigned EM_ENTRY_W = $bits(ilx_em_entry_t);
  localparam int unsigned EM_CHECK_W = ilx_pkg::secded_check_w(EM_ENTRY_W);  // 9
  localparam int unsigned EM_CODE_W = EM_ENTRY_W + EM_CHECK_W;  // 184

  // ---------------------------------------------------------------------------
  // H3 row hash: row bit i of way w = parity(M_w[i] & hkey). M_w is expanded from
  // a 64-bit seed by xoroshiro128++ (exact-match block interface, hash generator):
  //   state: s0 = seed, s1 = seed + EM_SEED_ADD (mod 2^64)
  //   output: rotl(s0 + s1, 17) + s0, then the state step
  //   step: t = s1 ^ s0; s0 = rotl(s0, 49) ^ t ^ (t << 21); s1 = rotl(t, 28)
  //   the first EM_SEED_WARMUP outputs are dropped; of the next words W_n,
  //   M_w[i][j] = W_{3i + j/64}[j mod 64], j = 0..141 (hkey bit j)
  // ---------------------------------------------------------------------------
  localparam logic [63:0] EM_SEED_ADD = 64'h9E37_79B9_7F4A_7C15;
  localparam int unsigned EM_SEED_WARMUP = 8;
  localparam int unsigned EM_WORDS_PER_ROW = 3;
  localparam int unsigned EM_ROT_SUM = 17;
  localparam int unsigned EM_ROT_S0 = 49;
  localparam int unsigned EM_SHIFT_T = 21;
  localparam int unsigned EM_ROT_S1 = 28;
  localparam int unsigned EM_SEED_W = 64;

  // Reset seeds (hexadecimal digits of pi); distinct and non-zero.
  localparam logic [EM_SEED_W-1:0] EM_RESET_SEED[EM_MAX_WAYS] = '{
      64'h243F_6A88_85A3_08D3,
      64'h1319_8A2E_0370_7344,
      64'hA409_3822_299F_31D0,
      64'h082E_FA98_EC4E_6C89,
      64'h4528_21E6_38D0_1377
  };

  typedef logic [EM_MAX_WAYS-1:0][EM_ROW_W-1:0] ilx_em_rows_t;  // rows[w]: candidate in way w

  // ---------------------------------------------------------------------------
  // Command and completion streams (256-bit AXI4-Stream beats; header as
  // ilx_top's ilx_cmd_hdr_t in tdata[31:0]; every command is one beat)
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    EM_OP_NONE   = 4'h0,
    EM_INSERT    = 4'h1,
    EM_DELETE    = 4'h2,
    EM_REHASH    = 4'h3,
    EM_FLUSH     = 4'h4,
    EM_CLEAR_ROW = 4'h5,
    EM_READ_ROW  = 4'h6,  // read one row, no change
    EM_OP_CONT   = 4'hF   // continuation code; never an opcode
  } ilx_em_opcode_e;

  // Status codes shared with ilx_top where the meaning is the same.
  typedef enum logic [3:0] {
    EM_ST_OK          = 4'd0,
    EM_ST_REPLACED    = 4'd1,
    EM_ST_NOT_FOUND   = 4'd2,
    EM_ST_TABLE_FULL  = 4'd3,
    EM_ST_BAD_COMMAND = 4'd6,
    EM_ST_ECC_ERROR   = 4'd7
  } ilx_em_status_e;
  localparam int unsigned EM_NUM_STATUS = 8;  // STATUS_COUNT registers 0..7

  localparam int unsigned EM_CMD_BODY_W = AXIS_W - $bits(ilx_cmd_hdr_t);  // 224

  typedef struct packed {
    logic [EM_CMD_BODY_W-175:0] pad;
    ilx_em_kind_e               kind;      // [205:204]
    logic [EM_TABLE_W-1:0]      table_id;  // [203:192]
    logic [EM_VALUE_W-1:0]      value;     // [191:64]
    logic [NH_W-1:0]            next_hop;  // [63:44]
    logic [EM_DATA_W-1:0]       data;      // [43:32]
  } ilx_em_cmd_entry_body_t;  // EM_INSERT, EM_DELETE (next_hop, data ignored)

  typedef struct packed {
    logic [EM_CMD_BODY_W-68:0] pad;
    logic [EM_WAY_W-1:0]       way;   // [98:96]
    logic [EM_SEED_W-1:0]      seed;  // [95:32]
  } ilx_em_cmd_rehash_body_t;

  typedef struct packed {
    logic [EM_CMD_BODY_W-15:0] pad;
    ilx_em_kind_e              kind;      // [45:44]
    logic [EM_TABLE_W-1:0]     table_id;  // [43:32]
  } ilx_em_cmd_flush_body_t;

  typedef struct packed {
    logic [EM_CMD_BODY_W-18:0] pad;
    logic [EM_WAY_W-1:0]       way;  // [48:46]
    logic [EM_ROW_W-1:0]       row;  // [45:32]
  } ilx_em_cmd_row_body_t;  // EM_CLEAR_ROW, EM_READ_ROW

  // Row state in a row command's completion data[13:12].
  typedef enum logic [1:0] {
    EM_ROW_EMPTY  = 2'd0,
    EM_ROW_VALID  = 2'd1,
    EM_ROW_UNCORR = 2'd2   // fields as read, uncorrected
  } ilx_em_row_state_e;

  // Completion beat: the low 89 bits as ilx_top's ilx_cpl_beat_t; above them the
  // entry read by a row command (zero for other commands).
  typedef struct packed {
    logic [3:0]            pad;
    logic                  changed;       // [251] the set changed: epoch advanced by one
    logic [NH_W-1:0]       row_next_hop;  // [250:231]
    logic [EM_VALUE_W-1:0] row_value;     // [230:103]
    logic [EM_TABLE_W-1:0] row_table_id;  // [102:91]
    ilx_em_kind_e          row_kind;      // [90:89]
    logic                  ecc;           // [88] uncorrectable in the completion FIFO
    logic [31:0]           data;          // [87:56]
    logic [EPOCH_W-1:0]    epoch;         // [55:24]
    logic [TAG_W-1:0]      tag;           // [23:8]
    ilx_em_status_e        status;        // [7:4]
    ilx_em_opcode_e        opcode;        // [3:0]
  } ilx_em_cpl_beat_t;  // 256 bits

  // Completion data for EM_INSERT and EM_DELETE: where the key was written or cleared.
  typedef struct packed {
    logic [7:0]          reserved;
    logic [3:0]          moves;        // entries moved by the insert's path
    logic [2:0]          reserved_lo;
    logic [EM_WAY_W-1:0] way;
    logic [EM_ROW_W-1:0] row;
  } ilx_em_cpl_place_t;  // 32 bits

  // Completion data for the row commands.
  typedef struct packed {
    logic [14:0]          reserved;
    logic [EM_WAY_W-1:0]  way;
    ilx_em_row_state_e    row_state;
    logic [EM_DATA_W-1:0] row_data;
  } ilx_em_cpl_row_t;  // 32 bits

  // ---------------------------------------------------------------------------
  // Internal: decoded command (ilx_em_regs -> ilx_em_upd). Every packet, good or
  // bad, reaches the engine in order; a rejected one completes with `reject`.
  // ---------------------------------------------------------------------------
  typedef struct packed {
    ilx_em_opcode_e        opcode;    // received code for a rejected packet
    logic [TAG_W-1:0]      tag;
    ilx_em_status_e        reject;    // EM_ST_OK: execute; else complete with it
    ilx_em_kind_e          kind;
    logic [EM_TABLE_W-1:0] table_id;
    logic [EM_VALUE_W-1:0] value;     // masked by kind
    logic [NH_W-1:0]       next_hop;
    logic [EM_DATA_W-1:0]  data;
    logic [EM_WAY_W-1:0]   way;
    logic [EM_ROW_W-1:0]   row;
    logic [EM_SEED_W-1:0]  seed;
  } ilx_em_cmd_t;

  typedef struct packed {
    ilx_em_opcode_e     opcode;
    ilx_em_status_e     status;
    logic [TAG_W-1:0]   tag;
    logic [EPOCH_W-1:0] epoch;
    logic [31:0]        data;
    logic               changed;
    ilx_em_entry_t      row_entry;  // row commands: the entry read (valid unused)
  } ilx_em_cpl_t;

  // ---------------------------------------------------------------------------
  // Internal: way bank update ports (ilx_em_upd <-> ilx_em_pipe). The requester
  // holds req.valid until ack, the cycle the access is performed at the bank (an
  // update slot's observation cycle). A read returns corrected data through the
  // lookup ECC path EM_UPD_RD_LAT cycles after its ack.
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                valid;
    logic                write;
    logic [EM_ROW_W-1:0] row;
    ilx_em_entry_t       data;
  } ilx_em_way_req_t;

  typedef struct packed {
    logic          valid;
    ilx_em_entry_t data;        // corrected; raw data bits when uncorrectable
    logic          ecc_corr;
    logic          ecc_uncorr;
  } ilx_em_way_rsp_t;

  // Engine hash port (ilx_em_upd <-> ilx_em_hash): one key per cycle, all five
  // rows EM_ENG_HASH_LAT cycles later with the request's id.
  typedef struct packed {
    logic                 valid;
    ilx_em_hkey_t         hkey;
    logic [EM_NODE_W-1:0] id;
  } ilx_em_hash_req_t;

  typedef struct packed {
    logic                 valid;
    ilx_em_rows_t         rows;
    logic [EM_NODE_W-1:0] id;
  } ilx_em_hash_rsp_t;

  // Seed load: the way must hold no valid entry; the hash unit reports done
  // when the matrix is in force.
  typedef struct packed {
    logic                 valid;
    logic [EM_WAY_W-1:0]  way;
    logic [EM_SEED_W-1:0] seed;
  } ilx_em_seed_load_t;

  // Flush filter, compared with each key in its observation cycle.
  typedef struct packed {
    logic                  active;
    ilx_em_kind_e          kind;
    logic [EM_TABLE_W-1:0] table_id;
  } ilx_em_filter_t;

  // Entries held per kind (kinds 0..2), for the ENTRIES registers.
  localparam int unsigned EM_NUM_KINDS = 3;
  localparam int unsigned EM_COUNT_W = $clog2(EM_MAX_WAYS * EM_MAX_ROWS + 1);  // 17

  // ---------------------------------------------------------------------------
  // RAM ids in the ECC log (ilx_pkg::ilx_ecc_evt_t; addr = row or entry).
  // ---------------------------------------------------------------------------
  localparam int unsigned EM_RAM_ID_WAY0 = 0;  // way w: w
  localparam int unsigned EM_RAM_ID_RESULT_FIFO = 5;
  localparam int unsigned EM_RAM_ID_CMD_FIFO = 6;
  localparam int unsigned EM_RAM_ID_CPL_FIFO = 7;
  localparam int unsigned EM_RAM_ID_CE_LOG = 8;
  localparam int unsigned EM_RAM_ID_UE_LOG = 9;
  localparam int unsigned EM_NUM_ECC_SRC = 6;  // ways and result FIFO, at ilx_em_regs' port
  localparam int unsigned EM_NUM_LOG_SRC = 8;  // and the two FIFOs inside ilx_em_regs

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // Value with the bits below the kind's width cleared (kind 3: all cleared).
  function automatic logic [EM_VALUE_W-1:0] em_mask_value(input ilx_em_kind_e kind,
                                                          input logic [EM_VALUE_W-1:0] value);
    logic [EM_VALUE_W-1:0] mask;
    case (kind)
      EM_KIND_IPV4:  mask = {{EM_IPV4_W{1'b1}}, {(EM_VALUE_W - EM_IPV4_W) {1'b0}}};
      EM_KIND_IPV6:  mask = '1;
      EM_KIND_LABEL: mask = {{EM_LABEL_W{1'b1}}, {(EM_VALUE_W - EM_LABEL_W) {1'b0}}};
      default:       mask = '0;
    endcase
    return value & mask;
  endfunction

  // Hash and compare key of a key's low 142 bits (kind, table, value as given).
  function automatic ilx_em_hkey_t em_mask_hkey(input ilx_em_hkey_t raw);
    ilx_em_hkey_t hkey;
    hkey = raw;
    hkey.value = em_mask_value(raw.kind, raw.value);
    return hkey;
  endfunction

endpackage
