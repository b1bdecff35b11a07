/* DPI-C side of the ilx_regs unit test: exports the C register header's
 * offsets, reset values, codes and beat field positions to the SV test. */
#include <stdint.h>
#include <string.h>
#include "svdpi.h"
#include "../../../sw/ilx_regs.h"

/* The simulator may build this file as C++; the DPI names stay unmangled. */
#ifdef __cplusplus
extern "C" {
#endif

enum { ACC_RO = 0, ACC_RW = 1, ACC_W1C = 2, ACC_WO = 3, ACC_INPUT = 4 };

struct reg_entry {
  unsigned offset;
  unsigned reset_value;
  int access;
  unsigned write_mask;
};

#define PARAM_ACL_RESET                                                       \
  ((ILX_DEF_RULES_PER_BUCKET << ILX_PARAM_ACL_RULES_PER_BUCKET_SHIFT) |       \
   (ILX_DEF_ACL_STAGE_DEPTH << ILX_PARAM_ACL_STAGE_DEPTH_SHIFT) |             \
   (ILX_DEF_ACL_TABLES << ILX_PARAM_ACL_TABLES_SHIFT) |                       \
   (ILX_DEF_OUT_CREDITS << ILX_PARAM_ACL_OUT_CREDITS_SHIFT))
#define PARAM_ACL_MEM_RESET                                                   \
  ((ILX_DEF_CUT_DEPTH << ILX_PARAM_ACL_MEM_CUT_DEPTH_SHIFT) |                 \
   (ILX_DEF_RULE_ROWS << ILX_PARAM_ACL_MEM_RULE_ROWS_SHIFT))

/* Default build, after reset with every unit input idle (STATUS: command
 * path empty, init not done). */
static const struct reg_entry regs[] = {
    {ILX_REG_ID, ILX_ID_VALUE, ACC_RO, 0},
    {ILX_REG_VERSION, ILX_VERSION_VALUE, ACC_RO, 0},
    {ILX_REG_PARAM_VRF, ILX_DEF_VRF_COUNT, ACC_RO, 0},
    {ILX_REG_PARAM_NODE, ILX_DEF_NODE_DEPTH, ACC_RO, 0},
    {ILX_REG_PARAM_RESULT, ILX_DEF_RESULT_DEPTH, ACC_RO, 0},
    {ILX_REG_PARAM_ACL, PARAM_ACL_RESET, ACC_RO, 0},
    {ILX_REG_PARAM_ACL_MEM, PARAM_ACL_MEM_RESET, ACC_RO, 0},
    {ILX_REG_CTRL, ILX_CTRL_RESET, ACC_RW, ILX_CTRL_SLOT_RATIO_MASK},
    {ILX_REG_STATUS, ILX_STATUS_CMD_EMPTY, ACC_RO, 0},
    {ILX_REG_EPOCH, 0, ACC_INPUT, 0},
    {ILX_REG_IRQ_STATUS, 0, ACC_W1C, ILX_IRQ_W1C_MASK},
    {ILX_REG_IRQ_ENABLE, 0, ACC_RW, ILX_IRQ_MASK},
    {ILX_REG_ECC_CORR_COUNT, 0, ACC_RO, 0},
    {ILX_REG_ECC_UNCORR_COUNT, 0, ACC_RO, 0},
    {ILX_REG_ECC_CE_STATUS, 0, ACC_W1C, ILX_ECC_LOG_OVERFLOW},
    {ILX_REG_ECC_CE_HEAD0, 0, ACC_RO, 0},
    {ILX_REG_ECC_CE_HEAD1, 0, ACC_RO, 0},
    {ILX_REG_ECC_CE_HEAD2, 0, ACC_RO, 0},
    {ILX_REG_ECC_CE_POP, 0, ACC_WO, 0},
    {ILX_REG_ECC_FILTER_CLEAR, 0, ACC_WO, 0},
    {ILX_REG_ECC_UE_STATUS, 0, ACC_W1C, ILX_ECC_LOG_OVERFLOW},
    {ILX_REG_ECC_UE_HEAD0, 0, ACC_RO, 0},
    {ILX_REG_ECC_UE_HEAD1, 0, ACC_RO, 0},
    {ILX_REG_ECC_UE_HEAD2, 0, ACC_RO, 0},
    {ILX_REG_ECC_UE_POP, 0, ACC_WO, 0},
    {ILX_REG_KEY_COUNT, 0, ACC_RO, 0},
    {ILX_REG_RESULT_COUNT, 0, ACC_RO, 0},
    {ILX_REG_CMD_COUNT, 0, ACC_RO, 0},
    {ILX_REG_CPL_COUNT, 0, ACC_RO, 0},
    {ILX_REG_STATUS_COUNT(0), 0, ACC_RO, 0},
    {ILX_REG_STATUS_COUNT(1), 0, ACC_RO, 0},
    {ILX_REG_STATUS_COUNT(2), 0, ACC_RO, 0},
    {ILX_REG_STATUS_COUNT(3), 0, ACC_RO, 0},
    {ILX_REG_STATUS_COUNT(4), 0, ACC_RO, 0},
    {ILX_REG_STATUS_COUNT(5), 0, ACC_RO, 0},
    {ILX_REG_STATUS_COUNT(6), 0, ACC_RO, 0},
    {ILX_REG_STATUS_COUNT(7), 0, ACC_RO, 0},
    {ILX_REG_STATUS_COUNT(8), 0, ACC_RO, 0},
#define FREE_ENTRY(p) {ILX_REG_FREE_WORDS(p), 0, ACC_INPUT, 0}
    FREE_ENTRY(0), FREE_ENTRY(1), FREE_ENTRY(2), FREE_ENTRY(3), FREE_ENTRY(4),
    FREE_ENTRY(5), FREE_ENTRY(6), FREE_ENTRY(7), FREE_ENTRY(8), FREE_ENTRY(9),
    FREE_ENTRY(10), FREE_ENTRY(11), FREE_ENTRY(12), FREE_ENTRY(13),
    FREE_ENTRY(14), FREE_ENTRY(15), FREE_ENTRY(16), FREE_ENTRY(17),
    FREE_ENTRY(18),
#undef FREE_ENTRY
};

int hdr_reg_count(void) { return (int)(sizeof regs / sizeof regs[0]); }

void hdr_reg(int index, int *offset, int *reset_value, int *access, int *write_mask) {
  *offset = (int)regs[index].offset;
  *reset_value = (int)regs[index].reset_value;
  *access = regs[index].access;
  *write_mask = (int)regs[index].write_mask;
}

struct named_value {
  const char *name;
  unsigned value;
};

#define NV(x) {#x, (unsigned)(ILX_##x)}
static const struct named_value values[] = {
    NV(REG_ID), NV(REG_VERSION), NV(REG_PARAM_VRF), NV(REG_PARAM_NODE),
    NV(REG_PARAM_RESULT), NV(REG_PARAM_ACL), NV(REG_PARAM_ACL_MEM), NV(REG_CTRL),
    NV(REG_STATUS), NV(REG_EPOCH), NV(REG_IRQ_STATUS),
    NV(REG_IRQ_ENABLE), NV(REG_ECC_CORR_COUNT), NV(REG_ECC_UNCORR_COUNT),
    NV(REG_ECC_CE_STATUS), NV(REG_ECC_CE_HEAD0), NV(REG_ECC_CE_HEAD1),
    NV(REG_ECC_CE_HEAD2), NV(REG_ECC_CE_POP), NV(REG_ECC_FILTER_CLEAR),
    NV(REG_ECC_UE_STATUS), NV(REG_ECC_UE_HEAD0), NV(REG_ECC_UE_HEAD1),
    NV(REG_ECC_UE_HEAD2), NV(REG_ECC_UE_POP), NV(REG_KEY_COUNT), NV(REG_RESULT_COUNT), NV(REG_CMD_COUNT),
    NV(REG_CPL_COUNT), NV(REG_SPACE), {"REG_STATUS_COUNT0", ILX_REG_STATUS_COUNT(0)},
    {"REG_FREE_WORDS0", ILX_REG_FREE_WORDS(0)},
    NV(CTRL_RESET), NV(SLOT_RATIO_MIN), NV(SLOT_RATIO_MAX), NV(CTRL_SLOT_RATIO_MASK),
    NV(STATUS_INIT_DONE), NV(STATUS_ROUTE_BUSY), NV(STATUS_ACL_BUSY), NV(STATUS_CMD_EMPTY),
    NV(IRQ_ECC_LOG), NV(IRQ_ECC_UNCORR), NV(IRQ_CMD_ERROR), NV(IRQ_MASK),
    NV(ECC_LOG_COUNT_MASK), NV(ECC_LOG_OVERFLOW), NV(ECC_LOG_DEPTH),
    NV(ECC_HEAD0_VALID), NV(ECC_HEAD0_UNCORR), NV(ECC_HEAD0_RAM_ID_SHIFT),
    NV(ECC_HEAD0_RAM_ID_MASK), NV(ECC_HEAD0_DAMAGED), NV(ECC_HEAD0_SYNDROME_MASK),
    NV(ECC_HEAD1_ADDR_MASK),
    NV(ECC_HEAD2_TABLE_VALID), NV(ECC_HEAD2_AF), NV(ECC_HEAD2_VRF_SHIFT), NV(ECC_HEAD2_VRF_MASK),
    NV(ECC_FILTER_CLEAR_CE), NV(ECC_FILTER_CLEAR_UE),
    NV(RAM_ID_VRF), {"RAM_ID_NODE0", ILX_RAM_ID_NODE(0)}, NV(RAM_ID_RESULT),
    {"RAM_ID_CUT0", ILX_RAM_ID_CUT(0)}, {"RAM_ID_RULE0", ILX_RAM_ID_RULE(0)},
    {"RAM_ID_MAP0", ILX_RAM_ID_MAP(0)}, NV(RAM_ID_RESULT_FIFO), NV(RAM_ID_CMD_FIFO),
    NV(RAM_ID_CPL_FIFO), NV(RAM_ID_CE_LOG), NV(RAM_ID_UE_LOG), NV(RAM_ID_ACL_STAGE),
    NV(POOL_RESULT), {"POOL_CUT0", ILX_POOL_CUT(0)}, NV(POOL_RULE),
    NV(NUM_POOLS), NV(ACL_POOL_RULE),
    {"NODE_BANK_DEPTH0", ILX_NODE_BANK_DEPTH(ILX_DEF_NODE_DEPTH, 0)},
    {"NODE_BANK_DEPTH1", ILX_NODE_BANK_DEPTH(ILX_DEF_NODE_DEPTH, 1)},
    {"NODE_BANK_DEPTH2", ILX_NODE_BANK_DEPTH(ILX_DEF_NODE_DEPTH, 2)},
    {"NODE_BANK_DEPTH3", ILX_NODE_BANK_DEPTH(ILX_DEF_NODE_DEPTH, 3)},
    {"NODE_BANK_DEPTH4", ILX_NODE_BANK_DEPTH(ILX_DEF_NODE_DEPTH, 4)},
    {"NODE_BANK_DEPTH5", ILX_NODE_BANK_DEPTH(ILX_DEF_NODE_DEPTH, 5)},
    {"NODE_BANK_DEPTH6", ILX_NODE_BANK_DEPTH(ILX_DEF_NODE_DEPTH, 6)},
    {"NODE_BANK_DEPTH7", ILX_NODE_BANK_DEPTH(ILX_DEF_NODE_DEPTH, 7)},
    {"NODE_BANK_DEPTH8", ILX_NODE_BANK_DEPTH(ILX_DEF_NODE_DEPTH, 8)},
    {"NODE_BANK_DEPTH9", ILX_NODE_BANK_DEPTH(ILX_DEF_NODE_DEPTH, 9)},
    {"NODE_BANK_DEPTH10", ILX_NODE_BANK_DEPTH(ILX_DEF_NODE_DEPTH, 10)},
    NV(OP_ROUTE_INSERT), NV(OP_ROUTE_DELETE), NV(OP_ROUTE_FLUSH), NV(OP_ACL_ALLOC),
    NV(OP_ACL_FREE), NV(OP_ACL_WRITE_NODE), NV(OP_ACL_WRITE_RULE), NV(OP_ACL_FLIP),
    NV(OP_ROUTE_RECLAIM), NV(OP_ACL_REBUILD), NV(OP_ACL_CLAIM), NV(OP_CONT),
    NV(ST_OK), NV(ST_REPLACED), NV(ST_NOT_FOUND), NV(ST_OUT_OF_MEMORY), NV(ST_BAD_LENGTH),
    NV(ST_BAD_VRF), NV(ST_BAD_COMMAND), NV(ST_ECC_ERROR), NV(ST_BAD_BLOCK), NV(NUM_STATUS),
    NV(RULE_W),
};
#undef NV

/* Unknown names return -1, which no test expects. */
int hdr_value(const char *name) {
  for (size_t i = 0; i < sizeof values / sizeof values[0]; i++) {
    if (strcmp(values[i].name, name) == 0) return (int)values[i].value;
  }
  return -1;
}

struct field_pos {
  const char *name;
  int lsb;
  int width;
};

#define FP(x) {#x, ILX_##x##_LSB, ILX_##x##_W}
static const struct field_pos fields[] = {
    FP(RULE_VALID),
    FP(RULE_AF),
    FP(RULE_AF_CARE),
    FP(RULE_SRC_PREFIX),
    FP(RULE_SRC_LEN),
    FP(RULE_DST_PREFIX),
    FP(RULE_DST_LEN),
    FP(RULE_SPORT_LO),
    FP(RULE_SPORT_HI),
    FP(RULE_DPORT_LO),
    FP(RULE_DPORT_HI),
    FP(RULE_PROTO),
    FP(RULE_PROTO_MASK),
    FP(RULE_DSCP),
    FP(RULE_DSCP_MASK),
    FP(RULE_TCP_FLAGS),
    FP(RULE_TCP_FLAGS_MASK),
    FP(RULE_PRIO),
    FP(RULE_ACTION),
    FP(RULE_NUM),
    FP(CUT_KIND),
    FP(CUT_FIELD_A),
    FP(CUT_LSB_A),
    FP(CUT_NBITS_A),
    FP(CUT_FIELD_B),
    FP(CUT_LSB_B),
    FP(CUT_NBITS_B),
    FP(CUT_CHILD_BASE),
    FP(ROOT_VALID),
    FP(ROOT_KIND),
    FP(ROOT_ROW),
    FP(ROOT_DEFAULT_ACTION),
};
#undef FP

int hdr_field_count(void) { return (int)(sizeof fields / sizeof fields[0]); }

void hdr_field(int index, const char **name, int *lsb, int *width) {
  *name = fields[index].name;
  *lsb = fields[index].lsb;
  *width = fields[index].width;
}

static void set_field(svBitVecVal *beat, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1u) beat[bit / 32] |= mask;
    else beat[bit / 32] &= ~mask;
  }
}

static uint64_t get_field(const svBitVecVal *beat, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    value |= (uint64_t)((beat[bit / 32] >> (bit % 32)) & 1u) << i;
  }
  return value;
}

static void clear_beat(svBitVecVal *beat) { memset(beat, 0, 8 * sizeof(svBitVecVal)); }

static void set_header(svBitVecVal *beat, int code, int beats, int tag) {
  set_field(beat, ILX_CMD_CODE_LSB, ILX_CMD_CODE_W, (uint64_t)code);
  set_field(beat, ILX_CMD_BEATS_LSB, ILX_CMD_BEATS_W, (uint64_t)beats);
  set_field(beat, ILX_CMD_TAG_LSB, ILX_CMD_TAG_W, (uint64_t)tag);
}

void hdr_encode_route(int code, int tag, int vrf, int af, int len, int64_t prefix, int next_hop,
                      int default_valid, svBitVecVal *beat) {
  clear_beat(beat);
  set_header(beat, code, 1, tag);
  if ((unsigned)code == ILX_OP_ROUTE_RECLAIM) {
    return; /* no body */
  } else if ((unsigned)code == ILX_OP_ROUTE_FLUSH) {
    set_field(beat, ILX_CMD_FLUSH_DEFAULT_NH_LSB, ILX_CMD_FLUSH_DEFAULT_NH_W, (uint64_t)next_hop);
    set_field(beat, ILX_CMD_FLUSH_DEFAULT_VALID_LSB, ILX_CMD_FLUSH_DEFAULT_VALID_W,
              (uint64_t)default_valid);
    set_field(beat, ILX_CMD_FLUSH_AF_LSB, ILX_CMD_FLUSH_AF_W, (uint64_t)af);
    set_field(beat, ILX_CMD_FLUSH_VRF_LSB, ILX_CMD_FLUSH_VRF_W, (uint64_t)vrf);
  } else {
    set_field(beat, ILX_CMD_ROUTE_NEXT_HOP_LSB, ILX_CMD_ROUTE_NEXT_HOP_W, (uint64_t)next_hop);
    set_field(beat, ILX_CMD_ROUTE_PREFIX_LSB, ILX_CMD_ROUTE_PREFIX_W, (uint64_t)prefix);
    set_field(beat, ILX_CMD_ROUTE_LEN_LSB, ILX_CMD_ROUTE_LEN_W, (uint64_t)len);
    set_field(beat, ILX_CMD_ROUTE_AF_LSB, ILX_CMD_ROUTE_AF_W, (uint64_t)af);
    set_field(beat, ILX_CMD_ROUTE_VRF_LSB, ILX_CMD_ROUTE_VRF_W, (uint64_t)vrf);
  }
}

/* rule is the 357-bit rule word (12 words, LSB first). */
void hdr_encode_acl(int code, int tag, int pool, int addr, int order, int64_t node, int table_id,
                    int root, const svBitVecVal *rule, svBitVecVal *beat0, svBitVecVal *beat1) {
  clear_beat(beat0);
  clear_beat(beat1);
  set_header(beat0, code, (unsigned)code == ILX_OP_ACL_WRITE_RULE ? 2 : 1, tag);
  switch ((unsigned)code) {
    case ILX_OP_ACL_ALLOC:
      set_field(beat0, ILX_CMD_ALLOC_ORDER_LSB, ILX_CMD_ALLOC_ORDER_W, (uint64_t)order);
      set_field(beat0, ILX_CMD_ALLOC_POOL_LSB, ILX_CMD_ALLOC_POOL_W, (uint64_t)pool);
      break;
    case ILX_OP_ACL_FREE:
      set_field(beat0, ILX_CMD_FREE_ORDER_LSB, ILX_CMD_FREE_ORDER_W, (uint64_t)order);
      set_field(beat0, ILX_CMD_FREE_BASE_LSB, ILX_CMD_FREE_BASE_W, (uint64_t)addr);
      set_field(beat0, ILX_CMD_FREE_POOL_LSB, ILX_CMD_FREE_POOL_W, (uint64_t)pool);
      break;
    case ILX_OP_ACL_WRITE_NODE:
      set_field(beat0, ILX_CMD_NODE_WORD_LSB, ILX_CMD_NODE_WORD_W, (uint64_t)node);
      set_field(beat0, ILX_CMD_NODE_ROW_LSB, ILX_CMD_NODE_ROW_W, (uint64_t)addr);
      set_field(beat0, ILX_CMD_NODE_LEVEL_LSB, ILX_CMD_NODE_LEVEL_W, (uint64_t)pool);
      break;
    case ILX_OP_ACL_WRITE_RULE:
      for (int i = 0; i < ILX_CMD_RULE_HI_W; i++) {
        set_field(beat0, ILX_CMD_RULE_HI_LSB + i, 1, get_field(rule, ILX_CMD_RULE_LO_W + i, 1));
      }
      set_field(beat0, ILX_CMD_RULE_ROW_LSB, ILX_CMD_RULE_ROW_W, (uint64_t)addr);
      set_field(beat0, ILX_CMD_RULE_BANK_LSB, ILX_CMD_RULE_BANK_W, (uint64_t)pool);
      set_field(beat1, ILX_CMD_CODE_LSB, ILX_CMD_CODE_W, ILX_OP_CONT);
      for (int i = 0; i < ILX_CMD_RULE_LO_W; i++) {
        set_field(beat1, ILX_CMD_RULE_LO_LSB + i, 1, get_field(rule, i, 1));
      }
      break;
    case ILX_OP_ACL_FLIP:
      set_field(beat0, ILX_CMD_FLIP_ROOT_LSB, ILX_CMD_FLIP_ROOT_W, (uint64_t)(uint32_t)root);
      set_field(beat0, ILX_CMD_FLIP_TABLE_LSB, ILX_CMD_FLIP_TABLE_W, (uint64_t)table_id);
      break;
    default:
      break;
  }
}

void hdr_decode_cpl(const svBitVecVal *beat, int *opcode, int *status, int *tag, int *epoch,
                    int *data) {
  *opcode = (int)get_field(beat, ILX_CPL_OPCODE_LSB, ILX_CPL_OPCODE_W);
  *status = (int)get_field(beat, ILX_CPL_STATUS_LSB, ILX_CPL_STATUS_W);
  *tag = (int)get_field(beat, ILX_CPL_TAG_LSB, ILX_CPL_TAG_W);
  *epoch = (int)get_field(beat, ILX_CPL_EPOCH_LSB, ILX_CPL_EPOCH_W);
  *data = (int)get_field(beat, ILX_CPL_DATA_LSB, ILX_CPL_DATA_W);
}

int hdr_cpl_ecc(const svBitVecVal *beat) {
  return (int)get_field(beat, ILX_CPL_ECC_LSB, ILX_CPL_ECC_W);
}

#ifdef __cplusplus
}
#endif
