/* Ilex-LPM exact-match block (ilx_em_top) register map (APB4, 32-bit registers,
 * byte offsets), reset values, command and completion beat layouts and the H3
 * seed-expansion constants. */
#ifndef ILX_EM_REGS_H
#define ILX_EM_REGS_H

/* Register offsets */
#define ILX_EM_REG_ID                0x000u
#define ILX_EM_REG_VERSION           0x004u
#define ILX_EM_REG_PARAM_ROWS        0x008u
#define ILX_EM_REG_PARAM_EM          0x00Cu
#define ILX_EM_REG_CONTROL           0x020u
#define ILX_EM_REG_STATUS            0x024u
#define ILX_EM_REG_EPOCH             0x028u
#define ILX_EM_REG_IRQ_STATUS        0x030u
#define ILX_EM_REG_IRQ_ENABLE        0x034u
#define ILX_EM_REG_ECC_CORR_COUNT    0x040u
#define ILX_EM_REG_ECC_UNCORR_COUNT  0x044u
#define ILX_EM_REG_ECC_CE_STATUS     0x048u /* corrected-error log */
#define ILX_EM_REG_ECC_CE_HEAD0      0x04Cu
#define ILX_EM_REG_ECC_CE_HEAD1      0x050u
#define ILX_EM_REG_ECC_CE_HEAD2      0x054u /* reads 0 */
#define ILX_EM_REG_ECC_CE_POP        0x058u /* write-only */
#define ILX_EM_REG_ECC_FILTER_CLEAR  0x05Cu /* write-only */
#define ILX_EM_REG_KEY_COUNT         0x060u
#define ILX_EM_REG_RESULT_COUNT      0x064u
#define ILX_EM_REG_CMD_COUNT         0x068u
#define ILX_EM_REG_CPL_COUNT         0x06Cu
#define ILX_EM_REG_HIT_COUNT         0x070u
#define ILX_EM_REG_LOOKUP_ERR_COUNT  0x074u /* lookups with ecc or bad_kind */
#define ILX_EM_REG_STATUS_COUNT(s)   (0x080u + 4u * (unsigned)(s)) /* s = ILX_EM_ST_* */
#define ILX_EM_REG_ECC_UE_STATUS     0x0B0u /* uncorrectable-error log */
#define ILX_EM_REG_ECC_UE_HEAD0      0x0B4u
#define ILX_EM_REG_ECC_UE_HEAD1      0x0B8u
#define ILX_EM_REG_ECC_UE_HEAD2      0x0BCu /* reads 0 */
#define ILX_EM_REG_ECC_UE_POP        0x0C0u /* write-only */
#define ILX_EM_REG_ENTRIES(k)        (0x100u + 4u * (unsigned)(k)) /* k = ILX_EM_KIND_* */
#define ILX_EM_REG_SEED_LO(w)        (0x120u + 8u * (unsigned)(w)) /* way w = 0..4 */
#define ILX_EM_REG_SEED_HI(w)        (0x124u + 8u * (unsigned)(w))
#define ILX_EM_REG_SPACE             0x1000u /* unlisted words are unmapped (pslverr) */

/* Fixed and default-build values */
#define ILX_EM_ID_VALUE              0x494C5845u /* "ILXE" */
#define ILX_EM_VERSION_VALUE         0x00010000u
#define ILX_EM_WAYS                  5u
#define ILX_EM_DEF_ROWS              16384u
#define ILX_EM_MIN_ROWS              1024u
#define ILX_EM_MAX_ROWS              16384u
#define ILX_EM_DEF_SEARCH            128u
#define ILX_EM_MIN_SEARCH            16u
#define ILX_EM_MAX_SEARCH            256u
#define ILX_EM_DEF_OUT_CREDITS       10u
#define ILX_EM_NUM_STATUS            8u

/* PARAM_EM */
#define ILX_EM_PARAM_WAYS_SHIFT        0
#define ILX_EM_PARAM_WAYS_MASK         0x000000FFu
#define ILX_EM_PARAM_OUT_CREDITS_SHIFT 8
#define ILX_EM_PARAM_OUT_CREDITS_MASK  0x0000FF00u
#define ILX_EM_PARAM_SEARCH_SHIFT      16
#define ILX_EM_PARAM_SEARCH_MASK       0x01FF0000u

/* CONTROL: a SLOT_RATIO outside MIN..MAX is refused with pslverr */
#define ILX_EM_CONTROL_SLOT_RATIO_SHIFT 0
#define ILX_EM_CONTROL_SLOT_RATIO_MASK  0x000001FFu
#define ILX_EM_CONTROL_PHASE_EXT        (1u << 16) /* slot cycles from slot_phase_i */
#define ILX_EM_CONTROL_RESET            64u
#define ILX_EM_SLOT_RATIO_MIN           16u
#define ILX_EM_SLOT_RATIO_MAX           256u

/* STATUS */
#define ILX_EM_STATUS_INIT_DONE      (1u << 0)
#define ILX_EM_STATUS_BUSY           (1u << 1) /* a command in progress */
#define ILX_EM_STATUS_FILTER         (1u << 2) /* flush filter active */
#define ILX_EM_STATUS_CMD_EMPTY      (1u << 3) /* FIFO, framer, engine idle, completion pushed */

/* IRQ_STATUS (bit 0 live; bits 1 and 2 sticky, write 1 to clear), IRQ_ENABLE */
#define ILX_EM_IRQ_ECC_LOG           (1u << 0) /* either ECC log not empty */
#define ILX_EM_IRQ_ECC_UNCORR        (1u << 1)
#define ILX_EM_IRQ_CMD_ERROR         (1u << 2) /* a completion with status >= TABLE_FULL */
#define ILX_EM_IRQ_MASK              0x00000007u
#define ILX_EM_IRQ_W1C_MASK          (ILX_EM_IRQ_ECC_UNCORR | ILX_EM_IRQ_CMD_ERROR)

/* ECC logs: the layout of ilx_regs.h (ILX_ECC_LOG_*, ILX_ECC_HEAD0_*, HEAD1 address,
 * ILX_ECC_FILTER_CLEAR_*); HEAD1 holds the row for a way, the entry otherwise. */
#define ILX_EM_RAM_ID_WAY(w)         ((unsigned)(w)) /* way w = 0..4 */
#define ILX_EM_RAM_ID_RESULT_FIFO    5u
#define ILX_EM_RAM_ID_CMD_FIFO       6u
#define ILX_EM_RAM_ID_CPL_FIFO       7u
#define ILX_EM_RAM_ID_CE_LOG         8u
#define ILX_EM_RAM_ID_UE_LOG         9u

/* Key kinds; value is MSB-aligned in 128 bits, bits below the kind's width ignored */
#define ILX_EM_KIND_IPV4             0u /* value[127:96] */
#define ILX_EM_KIND_IPV6             1u /* value[127:0] */
#define ILX_EM_KIND_LABEL            2u /* value[127:108] */
#define ILX_EM_NUM_KINDS             3u

/* Opcodes (command code field); every command is one beat */
#define ILX_EM_OP_INSERT             1u
#define ILX_EM_OP_DELETE             2u
#define ILX_EM_OP_REHASH             3u
#define ILX_EM_OP_FLUSH              4u
#define ILX_EM_OP_CLEAR_ROW          5u
#define ILX_EM_OP_READ_ROW           6u
#define ILX_EM_OP_CONT               15u /* never an opcode */

/* Completion status */
#define ILX_EM_ST_OK                 0u
#define ILX_EM_ST_REPLACED           1u
#define ILX_EM_ST_NOT_FOUND          2u
#define ILX_EM_ST_TABLE_FULL         3u
#define ILX_EM_ST_BAD_COMMAND        6u
#define ILX_EM_ST_ECC_ERROR          7u

/* Beat fields: bit position (LSB) and width inside the 256-bit tdata. Bit b of
 * a beat is bit (b % 32) of 32-bit word b / 32. Header as ilx_regs.h
 * (ILX_CMD_CODE_*, ILX_CMD_BEATS_* = 1, ILX_CMD_TAG_*). */

/* EM_INSERT, EM_DELETE (next_hop and data ignored by a delete) */
#define ILX_EM_CMD_DATA_LSB          32
#define ILX_EM_CMD_DATA_W            12
#define ILX_EM_CMD_NEXT_HOP_LSB      44
#define ILX_EM_CMD_NEXT_HOP_W        20
#define ILX_EM_CMD_VALUE_LSB         64
#define ILX_EM_CMD_VALUE_W           128
#define ILX_EM_CMD_TABLE_LSB         192
#define ILX_EM_CMD_TABLE_W           12
#define ILX_EM_CMD_KIND_LSB          204
#define ILX_EM_CMD_KIND_W            2

/* EM_REHASH: seed 0 is BAD_COMMAND */
#define ILX_EM_CMD_SEED_LSB          32
#define ILX_EM_CMD_SEED_W            64
#define ILX_EM_CMD_REHASH_WAY_LSB    96
#define ILX_EM_CMD_REHASH_WAY_W      3

/* EM_FLUSH */
#define ILX_EM_CMD_FLUSH_TABLE_LSB   32
#define ILX_EM_CMD_FLUSH_TABLE_W     12
#define ILX_EM_CMD_FLUSH_KIND_LSB    44
#define ILX_EM_CMD_FLUSH_KIND_W      2

/* EM_CLEAR_ROW, EM_READ_ROW */
#define ILX_EM_CMD_ROW_LSB           32
#define ILX_EM_CMD_ROW_W             14
#define ILX_EM_CMD_ROW_WAY_LSB       46
#define ILX_EM_CMD_ROW_WAY_W         3

/* Completion beat (bits 88..0 as ilx_regs.h ILX_CPL_*) */
#define ILX_EM_CPL_OPCODE_LSB        0
#define ILX_EM_CPL_OPCODE_W          4
#define ILX_EM_CPL_STATUS_LSB        4
#define ILX_EM_CPL_STATUS_W          4
#define ILX_EM_CPL_TAG_LSB           8
#define ILX_EM_CPL_TAG_W             16
#define ILX_EM_CPL_EPOCH_LSB         24
#define ILX_EM_CPL_EPOCH_W           32
#define ILX_EM_CPL_DATA_LSB          56
#define ILX_EM_CPL_DATA_W            32
#define ILX_EM_CPL_ECC_LSB           88 /* word was uncorrectable: every field may be wrong */
#define ILX_EM_CPL_ECC_W             1
#define ILX_EM_CPL_ROW_KIND_LSB      89 /* row commands: the entry read */
#define ILX_EM_CPL_ROW_KIND_W        2
#define ILX_EM_CPL_ROW_TABLE_LSB     91
#define ILX_EM_CPL_ROW_TABLE_W       12
#define ILX_EM_CPL_ROW_VALUE_LSB     103
#define ILX_EM_CPL_ROW_VALUE_W       128
#define ILX_EM_CPL_ROW_NEXT_HOP_LSB  231
#define ILX_EM_CPL_ROW_NEXT_HOP_W    20
#define ILX_EM_CPL_CHANGED_LSB       251 /* the table changed: epoch advanced by one */
#define ILX_EM_CPL_CHANGED_W         1

/* Completion data (bit positions inside the 32-bit data field) */
#define ILX_EM_DATA_ROW_LSB          0  /* INSERT, DELETE: where written or cleared */
#define ILX_EM_DATA_ROW_W            14 /* ECC_ERROR: the uncorrectable word */
#define ILX_EM_DATA_WAY_LSB          14
#define ILX_EM_DATA_WAY_W            3
#define ILX_EM_DATA_MOVES_LSB        20
#define ILX_EM_DATA_MOVES_W          4
#define ILX_EM_DATA_SEARCH_READS_LSB 0  /* INSERT TABLE_FULL */
#define ILX_EM_DATA_SEARCH_READS_W   9
#define ILX_EM_DATA_MOVED_LSB        0  /* REHASH */
#define ILX_EM_DATA_MOVED_W          16
#define ILX_EM_DATA_CLEARED_LSB      0  /* FLUSH */
#define ILX_EM_DATA_CLEARED_W        17
#define ILX_EM_DATA_SKIPPED_LSB      17 /* FLUSH: uncorrectable rows, saturating */
#define ILX_EM_DATA_SKIPPED_W        15
#define ILX_EM_DATA_ROW_DATA_LSB     0  /* CLEAR_ROW, READ_ROW: the entry's data */
#define ILX_EM_DATA_ROW_DATA_W       12
#define ILX_EM_DATA_ROW_STATE_LSB    12
#define ILX_EM_DATA_ROW_STATE_W      2
#define ILX_EM_DATA_ROW_WAY_LSB      14
#define ILX_EM_DATA_ROW_WAY_W        3
#define ILX_EM_ROW_EMPTY             0u
#define ILX_EM_ROW_VALID             1u
#define ILX_EM_ROW_UNCORR            2u /* fields as read, uncorrected */

/* H3 matrix expansion (xoroshiro128++): s0 = seed, s1 = seed + ILX_EM_SEED_ADD;
 * the first ILX_EM_SEED_WARMUP outputs dropped; row i of a way's matrix is bit
 * j = 0..141 of word 3i + j/64 (bit j % 64). */
#define ILX_EM_SEED_ADD              0x9E3779B97F4A7C15ull
#define ILX_EM_SEED_WARMUP           8u
#define ILX_EM_WORDS_PER_ROW         3u
#define ILX_EM_HKEY_W                142u
#define ILX_EM_RESET_SEED(w)                                              \
  ((w) == 0 ? 0x243F6A8885A308D3ull : (w) == 1 ? 0x13198A2E03707344ull : \
   (w) == 2 ? 0xA4093822299F31D0ull : (w) == 3 ? 0x082EFA98EC4E6C89ull : \
              0x452821E638D01377ull)

#endif /* ILX_EM_REGS_H */
