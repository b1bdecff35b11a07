/* Ilex-LPM register map (APB4, 32-bit registers, byte offsets), reset values,
 * and the command and completion beat layouts (256-bit AXI4-Stream). */
#ifndef ILX_REGS_H
#define ILX_REGS_H

/* Register offsets */
#define ILX_REG_ID                0x000u
#define ILX_REG_VERSION           0x004u
#define ILX_REG_PARAM_VRF         0x008u
#define ILX_REG_PARAM_NODE        0x00Cu
#define ILX_REG_PARAM_RESULT      0x010u
#define ILX_REG_PARAM_ACL         0x014u
#define ILX_REG_PARAM_ACL_MEM     0x018u
#define ILX_REG_CTRL              0x020u
#define ILX_REG_STATUS            0x024u
#define ILX_REG_EPOCH             0x028u
#define ILX_REG_IRQ_STATUS        0x030u
#define ILX_REG_IRQ_ENABLE        0x034u
#define ILX_REG_ECC_CORR_COUNT    0x040u
#define ILX_REG_ECC_UNCORR_COUNT  0x044u
#define ILX_REG_ECC_CE_STATUS     0x048u /* corrected-error log */
#define ILX_REG_ECC_CE_HEAD0      0x04Cu
#define ILX_REG_ECC_CE_HEAD1      0x050u
#define ILX_REG_ECC_CE_HEAD2      0x054u
#define ILX_REG_ECC_CE_POP        0x058u /* write-only */
#define ILX_REG_ECC_FILTER_CLEAR  0x05Cu /* write-only */
#define ILX_REG_KEY_COUNT         0x060u
#define ILX_REG_RESULT_COUNT      0x064u
#define ILX_REG_CMD_COUNT         0x068u
#define ILX_REG_CPL_COUNT         0x06Cu
#define ILX_REG_STATUS_COUNT(s)   (0x080u + 4u * (unsigned)(s)) /* s = ILX_ST_* */
#define ILX_REG_ECC_UE_STATUS     0x0B0u /* uncorrectable-error log */
#define ILX_REG_ECC_UE_HEAD0      0x0B4u
#define ILX_REG_ECC_UE_HEAD1      0x0B8u
#define ILX_REG_ECC_UE_HEAD2      0x0BCu
#define ILX_REG_ECC_UE_POP        0x0C0u /* write-only */
#define ILX_REG_FREE_WORDS(p)     (0x100u + 4u * (unsigned)(p)) /* p = ILX_POOL_* */
#define ILX_REG_SPACE             0x1000u /* unlisted words are unmapped (pslverr) */

/* Fixed and default-build reset values */
#define ILX_ID_VALUE              0x494C5850u /* "ILXP" */
#define ILX_VERSION_VALUE         0x00010000u
#define ILX_DEF_VRF_COUNT         4096u
#define ILX_DEF_NODE_DEPTH        16384u
#define ILX_DEF_RESULT_DEPTH      98304u
#define ILX_DEF_CUT_DEPTH         4096u
#define ILX_DEF_RULE_ROWS         1024u
#define ILX_DEF_RULES_PER_BUCKET  8u
#define ILX_DEF_ACL_STAGE_DEPTH   4u
#define ILX_DEF_ACL_TABLES        64u
#define ILX_DEF_OUT_CREDITS       46u

/* PARAM_ACL, PARAM_ACL_MEM */
#define ILX_PARAM_ACL_RULES_PER_BUCKET_SHIFT 0
#define ILX_PARAM_ACL_RULES_PER_BUCKET_MASK  0x000000FFu
#define ILX_PARAM_ACL_STAGE_DEPTH_SHIFT      8
#define ILX_PARAM_ACL_STAGE_DEPTH_MASK       0x0000FF00u
#define ILX_PARAM_ACL_TABLES_SHIFT           16
#define ILX_PARAM_ACL_TABLES_MASK            0x00FF0000u
#define ILX_PARAM_ACL_OUT_CREDITS_SHIFT      24
#define ILX_PARAM_ACL_OUT_CREDITS_MASK       0xFF000000u
#define ILX_PARAM_ACL_MEM_CUT_DEPTH_SHIFT    0
#define ILX_PARAM_ACL_MEM_CUT_DEPTH_MASK     0x0000FFFFu
#define ILX_PARAM_ACL_MEM_RULE_ROWS_SHIFT    16
#define ILX_PARAM_ACL_MEM_RULE_ROWS_MASK     0xFFFF0000u

/* CTRL: a SLOT_RATIO outside MIN..MAX is refused with pslverr */
#define ILX_CTRL_SLOT_RATIO_SHIFT 0
#define ILX_CTRL_SLOT_RATIO_MASK  0x000001FFu
#define ILX_CTRL_RESET            64u
#define ILX_SLOT_RATIO_MIN        16u
#define ILX_SLOT_RATIO_MAX        256u

/* STATUS */
#define ILX_STATUS_INIT_DONE      (1u << 0)
#define ILX_STATUS_ROUTE_BUSY     (1u << 1)
#define ILX_STATUS_ACL_BUSY       (1u << 2)
#define ILX_STATUS_CMD_EMPTY      (1u << 3) /* command FIFO, framer and class queues */

/* IRQ_STATUS (bit 0 live; bits 1 and 2 sticky, write 1 to clear), IRQ_ENABLE */
#define ILX_IRQ_ECC_LOG           (1u << 0) /* either ECC log not empty */
#define ILX_IRQ_ECC_UNCORR        (1u << 1)
#define ILX_IRQ_CMD_ERROR         (1u << 2) /* a completion with status >= OUT_OF_MEMORY */
#define ILX_IRQ_MASK              0x00000007u
#define ILX_IRQ_W1C_MASK          (ILX_IRQ_ECC_UNCORR | ILX_IRQ_CMD_ERROR)

/* Both ECC logs (CE and UE) have the same layout: STATUS, HEAD0..HEAD2; any
 * write to its POP pops the head record. A log's filter holds the (RAM id,
 * address) of its last 16 logged records; a matching event is counted only. */
#define ILX_ECC_LOG_COUNT_SHIFT      0
#define ILX_ECC_LOG_COUNT_MASK       0x0000001Fu
#define ILX_ECC_LOG_OVERFLOW         (1u << 8) /* sticky, write 1 to clear */
#define ILX_ECC_LOG_DEPTH            16u
#define ILX_ECC_HEAD0_VALID          (1u << 31)
#define ILX_ECC_HEAD0_UNCORR         (1u << 30)
#define ILX_ECC_HEAD0_RAM_ID_SHIFT   24
#define ILX_ECC_HEAD0_RAM_ID_MASK    0x3F000000u
#define ILX_ECC_HEAD0_DAMAGED        (1u << 23) /* record unreadable in the log's RAM */
#define ILX_ECC_HEAD0_SYNDROME_SHIFT 0
#define ILX_ECC_HEAD0_SYNDROME_MASK  0x000003FFu
#define ILX_ECC_HEAD1_ADDR_SHIFT     0
#define ILX_ECC_HEAD1_ADDR_MASK      0x0001FFFFu
#define ILX_ECC_HEAD2_TABLE_VALID    (1u << 31) /* VRF, node and result RAMs */
#define ILX_ECC_HEAD2_AF             (1u << 12)
#define ILX_ECC_HEAD2_VRF_SHIFT      0
#define ILX_ECC_HEAD2_VRF_MASK       0x00000FFFu
#define ILX_ECC_FILTER_CLEAR_CE      (1u << 0)
#define ILX_ECC_FILTER_CLEAR_UE      (1u << 1)

/* RAM ids in ECC log records */
#define ILX_RAM_ID_VRF            0u
#define ILX_RAM_ID_NODE(k)        (1u + (unsigned)(k))  /* node bank k = 0..10 */
#define ILX_RAM_ID_RESULT         12u
#define ILX_RAM_ID_CUT(l)         (13u + (unsigned)(l)) /* cut bank l = 0..5 */
#define ILX_RAM_ID_RULE(b)        (19u + (unsigned)(b)) /* rule bank b = 0..7 */
#define ILX_RAM_ID_MAP(p)         (27u + (unsigned)(p)) /* allocator map of pool p */
#define ILX_RAM_ID_RESULT_FIFO    46u
#define ILX_RAM_ID_CMD_FIFO       47u
#define ILX_RAM_ID_CPL_FIFO       48u
#define ILX_RAM_ID_ACL_STAGE      49u /* staged rules of ACL_WRITE_RULE */
#define ILX_RAM_ID_CE_LOG         50u /* the corrected-error log's own RAM */
#define ILX_RAM_ID_UE_LOG         51u /* the uncorrectable-error log's own RAM */

/* Allocator pools (FREE_WORDS index) */
#define ILX_POOL_NODE(k)          ((unsigned)(k))        /* node bank k = 0..10 */
/* Node bank k holds a fixed share of PARAM_NODE in quarters: 4 3 3 8 6 4 3 6 2 2 2
 * for k = 0..10 (one hex digit per bank, bank 0 lowest). FREE_WORDS after init
 * is the bank depth minus the 64-word delete scratch block. */
#define ILX_NODE_BANK_QUARTERS(k) ((unsigned)((0x22263468334ull >> (4u * (unsigned)(k))) & 0xFu))
#define ILX_NODE_BANK_DEPTH(param_node, k) \
  ((unsigned)(param_node) / 4u * ILX_NODE_BANK_QUARTERS(k))
#define ILX_POOL_RESULT           11u
#define ILX_POOL_CUT(l)           (12u + (unsigned)(l))  /* cut bank l = 0..5 */
#define ILX_POOL_RULE             18u
#define ILX_NUM_POOLS             19u
/* ACL command pool field: 0..5 cut bank of that level, 6 rule rows */
#define ILX_ACL_POOL_RULE         6u

/* Opcodes (command code field) */
#define ILX_OP_ROUTE_INSERT       1u
#define ILX_OP_ROUTE_DELETE       2u
#define ILX_OP_ROUTE_FLUSH        3u
#define ILX_OP_ACL_ALLOC          4u
#define ILX_OP_ACL_FREE           5u
#define ILX_OP_ACL_WRITE_NODE     6u
#define ILX_OP_ACL_WRITE_RULE     7u /* two beats */
#define ILX_OP_ACL_FLIP           8u
#define ILX_OP_ROUTE_RECLAIM      9u /* no body */
#define ILX_OP_ACL_REBUILD        10u /* repair of superblocks out of use: start, end */
#define ILX_OP_ACL_CLAIM          11u /* a live block of the repair */
#define ILX_OP_CONT               15u /* code of every later beat */

/* Completion status */
#define ILX_ST_OK                 0u
#define ILX_ST_REPLACED           1u
#define ILX_ST_NOT_FOUND          2u
#define ILX_ST_OUT_OF_MEMORY      3u
#define ILX_ST_BAD_LENGTH         4u
#define ILX_ST_BAD_VRF            5u
#define ILX_ST_BAD_COMMAND        6u
#define ILX_ST_ECC_ERROR          7u
#define ILX_ST_BAD_BLOCK          8u
#define ILX_NUM_STATUS            9u

/* Beat fields: bit position (LSB) and width inside the 256-bit tdata. Bit b
 * of a beat is bit (b % 32) of 32-bit word b / 32. */
#define ILX_CMD_CODE_LSB          0
#define ILX_CMD_CODE_W            4
#define ILX_CMD_BEATS_LSB         4
#define ILX_CMD_BEATS_W           2
#define ILX_CMD_TAG_LSB           8
#define ILX_CMD_TAG_W             16

/* ROUTE_INSERT, ROUTE_DELETE (prefix MSB-aligned; IPv4 in its upper 32 bits) */
#define ILX_CMD_ROUTE_NEXT_HOP_LSB 32
#define ILX_CMD_ROUTE_NEXT_HOP_W   20
#define ILX_CMD_ROUTE_PREFIX_LSB   52
#define ILX_CMD_ROUTE_PREFIX_W     64
#define ILX_CMD_ROUTE_LEN_LSB      116
#define ILX_CMD_ROUTE_LEN_W        7
#define ILX_CMD_ROUTE_AF_LSB       123
#define ILX_CMD_ROUTE_AF_W         1
#define ILX_CMD_ROUTE_VRF_LSB      124
#define ILX_CMD_ROUTE_VRF_W        12

/* ROUTE_FLUSH */
#define ILX_CMD_FLUSH_DEFAULT_NH_LSB    32
#define ILX_CMD_FLUSH_DEFAULT_NH_W      20
#define ILX_CMD_FLUSH_DEFAULT_VALID_LSB 52
#define ILX_CMD_FLUSH_DEFAULT_VALID_W   1
#define ILX_CMD_FLUSH_AF_LSB            53
#define ILX_CMD_FLUSH_AF_W              1
#define ILX_CMD_FLUSH_VRF_LSB           54
#define ILX_CMD_FLUSH_VRF_W             12

/* ACL_ALLOC, ACL_FREE */
#define ILX_CMD_ALLOC_ORDER_LSB   32
#define ILX_CMD_ALLOC_ORDER_W     3
#define ILX_CMD_ALLOC_POOL_LSB    35
#define ILX_CMD_ALLOC_POOL_W      3
#define ILX_CMD_FREE_ORDER_LSB    32
#define ILX_CMD_FREE_ORDER_W      3
#define ILX_CMD_FREE_BASE_LSB     35
#define ILX_CMD_FREE_BASE_W       12
#define ILX_CMD_FREE_POOL_LSB     47
#define ILX_CMD_FREE_POOL_W       3

/* ACL_REBUILD: phase 0 start, 1 end; ACL_CLAIM has the ACL_FREE layout */
#define ILX_CMD_REBUILD_PHASE_LSB 32
#define ILX_CMD_REBUILD_PHASE_W   1
#define ILX_CMD_REBUILD_POOL_LSB  35
#define ILX_CMD_REBUILD_POOL_W    3
#define ILX_REBUILD_START         0u
#define ILX_REBUILD_END           1u
#define ILX_CMD_CLAIM_ORDER_LSB   32
#define ILX_CMD_CLAIM_ORDER_W     3
#define ILX_CMD_CLAIM_BASE_LSB    35
#define ILX_CMD_CLAIM_BASE_W      12
#define ILX_CMD_CLAIM_POOL_LSB    47
#define ILX_CMD_CLAIM_POOL_W      3

/* ACL_WRITE_NODE: node is the 40-bit cut node word */
#define ILX_CMD_NODE_WORD_LSB     32
#define ILX_CMD_NODE_WORD_W       40
#define ILX_CMD_NODE_ROW_LSB      72
#define ILX_CMD_NODE_ROW_W        12
#define ILX_CMD_NODE_LEVEL_LSB    84
#define ILX_CMD_NODE_LEVEL_W      3

/* ACL_WRITE_RULE: the 357-bit rule word; beat 0 holds rule[356:252], beat 1
 * holds rule[251:0] above its continuation code */
#define ILX_RULE_W                357
#define ILX_CMD_RULE_HI_LSB       32
#define ILX_CMD_RULE_HI_W         105
#define ILX_CMD_RULE_ROW_LSB      137
#define ILX_CMD_RULE_ROW_W        10
#define ILX_CMD_RULE_BANK_LSB     147
#define ILX_CMD_RULE_BANK_W       3
#define ILX_CMD_RULE_LO_LSB       4   /* beat 1 */
#define ILX_CMD_RULE_LO_W         252

/* ACL_FLIP: root is {valid, kind 2, row 12, default_action 16} */
#define ILX_CMD_FLIP_ROOT_LSB     32
#define ILX_CMD_FLIP_ROOT_W       31
#define ILX_CMD_FLIP_TABLE_LSB    63
#define ILX_CMD_FLIP_TABLE_W      6

/* Completion beat */
#define ILX_CPL_OPCODE_LSB        0
#define ILX_CPL_OPCODE_W          4
#define ILX_CPL_STATUS_LSB        4
#define ILX_CPL_STATUS_W          4
#define ILX_CPL_TAG_LSB           8
#define ILX_CPL_TAG_W             16
#define ILX_CPL_EPOCH_LSB         24
#define ILX_CPL_EPOCH_W           32
#define ILX_CPL_DATA_LSB          56 /* ACL_ALLOC base; ROUTE_RECLAIM live words;
                                        ACL_REBUILD superblocks taken (start) or
                                        rows returned (end) */
#define ILX_CPL_DATA_W            32
#define ILX_CPL_ECC_LSB           88 /* word was uncorrectable: every field may be wrong */
#define ILX_CPL_ECC_W             1

/* ACL words carried by commands: bit positions (LSB) and widths */
#define ILX_RULE_VALID_LSB          356
#define ILX_RULE_VALID_W            1
#define ILX_RULE_AF_LSB             355
#define ILX_RULE_AF_W               1
#define ILX_RULE_AF_CARE_LSB        354
#define ILX_RULE_AF_CARE_W          1
#define ILX_RULE_SRC_PREFIX_LSB     290
#define ILX_RULE_SRC_PREFIX_W       64
#define ILX_RULE_SRC_LEN_LSB        283
#define ILX_RULE_SRC_LEN_W          7
#define ILX_RULE_DST_PREFIX_LSB     155
#define ILX_RULE_DST_PREFIX_W       128
#define ILX_RULE_DST_LEN_LSB        147
#define ILX_RULE_DST_LEN_W          8
#define ILX_RULE_SPORT_LO_LSB       131
#define ILX_RULE_SPORT_LO_W         16
#define ILX_RULE_SPORT_HI_LSB       115
#define ILX_RULE_SPORT_HI_W         16
#define ILX_RULE_DPORT_LO_LSB       99
#define ILX_RULE_DPORT_LO_W         16
#define ILX_RULE_DPORT_HI_LSB       83
#define ILX_RULE_DPORT_HI_W         16
#define ILX_RULE_PROTO_LSB          75
#define ILX_RULE_PROTO_W            8
#define ILX_RULE_PROTO_MASK_LSB     67
#define ILX_RULE_PROTO_MASK_W       8
#define ILX_RULE_DSCP_LSB           61
#define ILX_RULE_DSCP_W             6
#define ILX_RULE_DSCP_MASK_LSB      55
#define ILX_RULE_DSCP_MASK_W        6
#define ILX_RULE_TCP_FLAGS_LSB      47
#define ILX_RULE_TCP_FLAGS_W        8
#define ILX_RULE_TCP_FLAGS_MASK_LSB 39
#define ILX_RULE_TCP_FLAGS_MASK_W   8
#define ILX_RULE_PRIO_LSB           27
#define ILX_RULE_PRIO_W             12
#define ILX_RULE_ACTION_LSB         11
#define ILX_RULE_ACTION_W           16
#define ILX_RULE_NUM_LSB            0
#define ILX_RULE_NUM_W              11

/* Cut node word (40 bits); a leaf keeps its bucket in child_base */
#define ILX_CUT_KIND_LSB            38
#define ILX_CUT_KIND_W              2
#define ILX_CUT_FIELD_A_LSB         35
#define ILX_CUT_FIELD_A_W           3
#define ILX_CUT_LSB_A_LSB           28
#define ILX_CUT_LSB_A_W             7
#define ILX_CUT_NBITS_A_LSB         25
#define ILX_CUT_NBITS_A_W           3
#define ILX_CUT_FIELD_B_LSB         22
#define ILX_CUT_FIELD_B_W           3
#define ILX_CUT_LSB_B_LSB           15
#define ILX_CUT_LSB_B_W             7
#define ILX_CUT_NBITS_B_LSB         12
#define ILX_CUT_NBITS_B_W           3
#define ILX_CUT_CHILD_BASE_LSB      0
#define ILX_CUT_CHILD_BASE_W        12
#define ILX_ACL_KIND_EMPTY          0u
#define ILX_ACL_KIND_CUT            1u
#define ILX_ACL_KIND_LEAF           2u
/* Cut fields: 0 src, 1 dst, 2 sport, 3 dport, 4 proto, 5 dscp, 6 tcp_flags */

/* ACL table root (31 bits, in ACL_FLIP) */
#define ILX_ROOT_VALID_LSB          30
#define ILX_ROOT_VALID_W            1
#define ILX_ROOT_KIND_LSB           28
#define ILX_ROOT_KIND_W             2
#define ILX_ROOT_ROW_LSB            16
#define ILX_ROOT_ROW_W              12
#define ILX_ROOT_DEFAULT_ACTION_LSB 0
#define ILX_ROOT_DEFAULT_ACTION_W   16

#endif /* ILX_REGS_H */
