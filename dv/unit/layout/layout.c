#include <stdint.h>
#include <string.h>

#include "../../../sw/pzl_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

struct header_name {
  const char* name;
  int uses;
};

struct header_value {
  const char* name;
  uint64_t value;
};

/* object-like macros */
#define VALUE(m) {#m, (uint64_t)(m)}
static const struct header_value values[] = {
    VALUE(PZL_GLOBAL_BASE),
    VALUE(PZL_PARSER_BASE),
    VALUE(PZL_DEPARSER_BASE),
    VALUE(PZL_DIGEST_BASE),
    VALUE(PZL_NUM_STAGES),
    VALUE(PZL_ID),
    VALUE(PZL_CTRL),
    VALUE(PZL_STATUS),
    VALUE(PZL_ERR_STATUS),
    VALUE(PZL_IRQ_EN),
    VALUE(PZL_REFUSED),
    VALUE(PZL_CREDITS),
    VALUE(PZL_IN_FLIGHT),
    VALUE(PZL_PKT_IN),
    VALUE(PZL_PKT_OUT),
    VALUE(PZL_UNCLAIMED),
    VALUE(PZL_CREDIT_OVF),
    VALUE(PZL_BAD_HDR),
    VALUE(PZL_BAD_CMD),
    VALUE(PZL_BAD_ACCESS),
    VALUE(PZL_ERR_CLEAR),
    VALUE(PZL_CMD),
    VALUE(PZL_CMD_ADDR),
    VALUE(PZL_CMD_STATUS),
    VALUE(PZL_STAGING_WORDS),
    VALUE(PZL_ID_VALUE),
    VALUE(PZL_ID_EGRESS_VALUE),
    VALUE(PZL_CTRL_ENABLE),
    VALUE(PZL_CTRL_DEEP),
    VALUE(PZL_STATUS_INIT_DONE),
    VALUE(PZL_STATUS_IDLE),
    VALUE(PZL_STATUS_CMD_BUSY),
    VALUE(PZL_STATUS_FLIP_PENDING),
    VALUE(PZL_CREDITS_MASK),
    VALUE(PZL_IN_FLIGHT_MASK),
    VALUE(PZL_ERR_REFUSED),
    VALUE(PZL_ERR_UNCLAIMED),
    VALUE(PZL_ERR_CREDIT_OVF),
    VALUE(PZL_ERR_BAD_HDR),
    VALUE(PZL_ERR_DIGEST_DROP),
    VALUE(PZL_ERR_BAD_CMD),
    VALUE(PZL_ERR_BAD_ACCESS),
    VALUE(PZL_ERR_ALL),
    VALUE(PZL_ERR_COUNT_MAX),
    VALUE(PZL_CMD_STATUS_BUSY),
    VALUE(PZL_CMD_STATUS_UNCLAIMED),
    VALUE(PZL_OP_WRITE),
    VALUE(PZL_OP_READ),
    VALUE(PZL_OP_READ_CLEAR),
    VALUE(PZL_OP_FLIP),
    VALUE(PZL_CMD_ADDR_MASK),
    VALUE(PZL_FLIP_ALL),
    VALUE(PZL_TBL_EXACT),
    VALUE(PZL_TBL_STASH),
    VALUE(PZL_TBL_ACTION_DATA),
    VALUE(PZL_TBL_INSTR),
    VALUE(PZL_TBL_TCAM),
    VALUE(PZL_TBL_TCAM_PAIR),
    VALUE(PZL_TBL_SALU0),
    VALUE(PZL_TBL_SALU1),
    VALUE(PZL_TBL_COUNTER),
    VALUE(PZL_TBL_METER),
    VALUE(PZL_TERN_ENTRIES),
    VALUE(PZL_SALU_ROWS),
    VALUE(PZL_COUNTER_PAIRS),
    VALUE(PZL_METERS),
    VALUE(PZL_INSTR_CHUNKS),
    VALUE(PZL_INSTR_WORDS),
    VALUE(PZL_AD_ROWS),
    VALUE(PZL_AD_WORDS),
    VALUE(PZL_SALU_ROW_WORDS),
    VALUE(PZL_EXACT_WORDS),
    VALUE(PZL_TERN_WORDS),
    VALUE(PZL_TERN_PAIR_WORDS),
    VALUE(PZL_COUNTER_WORDS),
    VALUE(PZL_METER_WORDS),
    VALUE(PZL_COLOR_GREEN),
    VALUE(PZL_COLOR_YELLOW),
    VALUE(PZL_COLOR_RED),
    VALUE(PZL_PARSER_CFG),
    VALUE(PZL_PSTAGING_WORDS),
    VALUE(PZL_PCOMMIT),
    VALUE(PZL_PLOAD),
    VALUE(PZL_PARSER_ENTRIES),
    VALUE(PZL_PENTRY_LA_VALUE),
    VALUE(PZL_PENTRY_LA_MASK),
    VALUE(PZL_PENTRY_MATCH),
    VALUE(PZL_PENTRY_NEXT),
    VALUE(PZL_TABLE_CTRL),
    VALUE(PZL_EXACT_KEY),
    VALUE(PZL_NEXT_TABLE),
    VALUE(PZL_MISS_ACTION),
    VALUE(PZL_MISS_RESOURCE),
    VALUE(PZL_HASH_SEED0),
    VALUE(PZL_HASH_SEED1),
    VALUE(PZL_WAY0_ROWS),
    VALUE(PZL_WAY1_ROWS),
    VALUE(PZL_TERN_KEY),
    VALUE(PZL_TERN_RANGE),
    VALUE(PZL_SELECT),
    VALUE(PZL_GW_CTRL),
    VALUE(PZL_GW_TABLE),
    VALUE(PZL_DEPENDENCY),
    VALUE(PZL_STAGE_STATUS),
    VALUE(PZL_LIVE_WORDS),
    VALUE(PZL_EXACT_KEY_BYTES),
    VALUE(PZL_TERN_KEY_BYTES),
    VALUE(PZL_KEY_SEL_MASK),
    VALUE(PZL_MISS_RESOURCE_MASK),
    VALUE(PZL_TERN_RANGE_CLIPPED),
    VALUE(PZL_STAGE_STATUS_ACTIVE_BANK),
    VALUE(PZL_MATCH_EXACT),
    VALUE(PZL_MATCH_TERNARY),
    VALUE(PZL_MATCH_EXACT_TERNARY),
    VALUE(PZL_MATCH_KEYLESS),
    VALUE(PZL_MATCH_SELECT),
    VALUE(PZL_SEL_WINDOW_MAX),
    VALUE(PZL_SEL_SIZE_MAX),
    VALUE(PZL_SEL_BUCKETS_PER_ROW),
    VALUE(PZL_DEP_MATCH),
    VALUE(PZL_DEP_ACTION),
    VALUE(PZL_DEP_NONE),
    VALUE(PZL_GW_EQ),
    VALUE(PZL_GW_NE),
    VALUE(PZL_GW_LT),
    VALUE(PZL_GW_GT),
    VALUE(PZL_GW_VALID),
    VALUE(PZL_GW_FALSE),
    VALUE(PZL_GW_TRUE),
    VALUE(PZL_GW_RUN_0),
    VALUE(PZL_GW_RUN_1),
    VALUE(PZL_GW_SKIP),
    VALUE(PZL_MAP_COUNTER),
    VALUE(PZL_MAP_METER),
    VALUE(PZL_CELL_8),
    VALUE(PZL_CELL_16),
    VALUE(PZL_CELL_32),
    VALUE(PZL_CELL_64),
    VALUE(PZL_SCMP_FALSE),
    VALUE(PZL_SCMP_TRUE),
    VALUE(PZL_SCMP_EQ),
    VALUE(PZL_SCMP_NE),
    VALUE(PZL_SCMP_LT),
    VALUE(PZL_SCMP_GE),
    VALUE(PZL_SCMP_GT),
    VALUE(PZL_SCMP_LE),
    VALUE(PZL_SUPD_KEEP),
    VALUE(PZL_SUPD_SET),
    VALUE(PZL_SUPD_ADD),
    VALUE(PZL_SUPD_SUB),
    VALUE(PZL_SUPD_SADD),
    VALUE(PZL_SUPD_SSUB),
    VALUE(PZL_SUPD_RSUB),
    VALUE(PZL_SOUT_NONE),
    VALUE(PZL_SOUT_OLD_LO),
    VALUE(PZL_SOUT_OLD_HI),
    VALUE(PZL_SOUT_NEW_LO),
    VALUE(PZL_SOUT_NEW_HI),
    VALUE(PZL_SOUT_CMP0),
    VALUE(PZL_SOUT_CMP1),
    VALUE(PZL_SOUT_COND),
    VALUE(PZL_SALU_PAIRED),
    VALUE(PZL_EMIT_ENTRIES),
    VALUE(PZL_DIGEST_RATE),
    VALUE(PZL_DIGEST_BURST),
    VALUE(PZL_DIGEST_SENT),
    VALUE(PZL_DIGEST_DROP_TOKEN),
    VALUE(PZL_DIGEST_DROP_FULL),
    VALUE(PZL_DIGEST_TYPES),
    VALUE(PZL_DIGEST_FIELDS),
    VALUE(PZL_DIGEST_RATE_MASK),
    VALUE(PZL_DIGEST_BURST_MASK),
    VALUE(PZL_DIGEST_RECORD_UNITS),
    VALUE(PZL_DIGEST_RATE_RESET),
    VALUE(PZL_DIGEST_BURST_RESET),
    VALUE(PZL_VOP_NOP),
    VALUE(PZL_VOP_SET),
    VALUE(PZL_VOP_COPY),
    VALUE(PZL_VOP_ADD),
    VALUE(PZL_VOP_SUB),
    VALUE(PZL_VOP_SADD),
    VALUE(PZL_VOP_MIN),
    VALUE(PZL_VOP_MAX),
    VALUE(PZL_VOP_AND),
    VALUE(PZL_VOP_OR),
    VALUE(PZL_VOP_XOR),
    VALUE(PZL_VOP_NOT),
    VALUE(PZL_VOP_SHL),
    VALUE(PZL_VOP_SHR),
    VALUE(PZL_VOP_DEPOSIT),
    VALUE(PZL_VOP_INVALID),
    VALUE(PZL_BSRC_ACTION_DATA),
    VALUE(PZL_BSRC_IMM),
    VALUE(PZL_BSRC_OWN),
    VALUE(PZL_BSRC_ZERO),
};
#define NUM_VALUES (int)(sizeof(values) / sizeof(values[0]))

/* function-like macros and the inline function, called with up to eight arguments */
static const char* const calls[] = {
    "PZL_STAGE_BASE",
    "PZL_STAGING",
    "PZL_CTRL_FIRST_TABLE",
    "PZL_CMD_WORD",
    "PZL_FLIP_STAGE",
    "PZL_EXACT_ADDR",
    "PZL_STASH_ADDR",
    "PZL_INSTR_ADDR",
    "PZL_TERN_ACT_WORD",
    "PZL_TERN_NEXT_WORD",
    "PZL_EXACT_ACT_WORD",
    "PZL_METER_RATE",
    "PZL_PSTAGING",
    "PZL_PARSER_CFG_WORD",
    "PZL_PENTRY_EXTRACT",
    "PZL_PENTRY_MATCH_WORD",
    "PZL_PENTRY_NEXT_WORD",
    "PZL_EXTRACT_WORD",
    "PZL_EXACT_KEY_SEL",
    "PZL_TERN_KEY_SEL",
    "PZL_GW_CMP",
    "PZL_GW_MASK",
    "PZL_GW_CONST",
    "PZL_ACTION_MAP",
    "PZL_SALU_CTRL",
    "PZL_SALU_CONST0",
    "PZL_SALU_CONST1",
    "PZL_SALU_OPER",
    "PZL_TABLE_CTRL_WORD",
    "PZL_NEXT_TABLE_WORD",
    "PZL_MISS_ACTION_WORD",
    "PZL_WAY_ROWS_WORD",
    "PZL_TERN_RANGE_WORD",
    "PZL_LIVE",
    "PZL_SELECT_WORD",
    "PZL_SEL_DESC",
    "PZL_LIVE_WORD",
    "PZL_LIVE_BIT",
    "PZL_SEL_BUCKET",
    "PZL_GW_CTRL_WORD",
    "PZL_GW_CMP_WORD",
    "PZL_GW_TABLE_ROW",
    "PZL_MAP_SALU0",
    "PZL_MAP_SALU1",
    "PZL_MAP_SHIFT",
    "PZL_SALU_WIDTH",
    "PZL_SALU_CMP0",
    "PZL_SALU_CMP1",
    "PZL_SALU_LO",
    "PZL_SALU_HI",
    "PZL_SALU_OUT",
    "PZL_SALU_LO_COND",
    "PZL_SALU_HI_COND",
    "PZL_SALU_OPER_WORD",
    "PZL_EMIT",
    "PZL_EMIT_WORD",
    "PZL_DIGEST_FIELD",
    "PZL_DIGEST_FIELD_WORD",
    "PZL_CONT_B",
    "PZL_CONT_H",
    "PZL_CONT_W",
    "pzl_vliw_slot",
};
#define NUM_CALLS (int)(sizeof(calls) / sizeof(calls[0]))

static int value_uses[NUM_VALUES];
static int call_uses[NUM_CALLS];

static int find_value(const char* name) {
  for (int i = 0; i < NUM_VALUES; i++)
    if (strcmp(values[i].name, name) == 0) return i;
  return -1;
}

static int find_call(const char* name) {
  for (int i = 0; i < NUM_CALLS; i++)
    if (strcmp(calls[i], name) == 0) return i;
  return -1;
}

/* 1 when the C side exports the name at all, whether as a value or a call */
int pzl_layout_known(const char* name) { return find_value(name) >= 0 || find_call(name) >= 0; }

/* value of an object-like macro; *found is 0 for a name the table lacks */
uint64_t pzl_layout_value(const char* name, int* found) {
  int index = find_value(name);
  *found = index >= 0;
  if (index < 0) return 0;
  value_uses[index]++;
  return values[index].value;
}

#define CALL1(m) \
  if (strcmp(name, #m) == 0) return (uint64_t)m(a0);
#define CALL2(m) \
  if (strcmp(name, #m) == 0) return (uint64_t)m(a0, a1);
#define CALL3(m) \
  if (strcmp(name, #m) == 0) return (uint64_t)m(a0, a1, a2);
#define CALL4(m) \
  if (strcmp(name, #m) == 0) return (uint64_t)m(a0, a1, a2, a3);

static uint64_t evaluate(const char* name, uint32_t a0, uint32_t a1, uint32_t a2, uint32_t a3, uint32_t a4,
                         uint32_t a5, uint32_t a6, uint32_t a7) {
  CALL1(PZL_STAGE_BASE)
  CALL1(PZL_STAGING)
  CALL1(PZL_CTRL_FIRST_TABLE)
  CALL3(PZL_CMD_WORD)
  CALL1(PZL_FLIP_STAGE)
  CALL2(PZL_EXACT_ADDR)
  CALL2(PZL_STASH_ADDR)
  CALL2(PZL_INSTR_ADDR)
  CALL4(PZL_TERN_ACT_WORD)
  CALL2(PZL_TERN_NEXT_WORD)
  CALL4(PZL_EXACT_ACT_WORD)
  CALL2(PZL_METER_RATE)
  CALL1(PZL_PSTAGING)
  CALL2(PZL_PARSER_CFG_WORD)
  CALL1(PZL_PENTRY_EXTRACT)
  CALL3(PZL_PENTRY_MATCH_WORD)
  CALL4(PZL_PENTRY_NEXT_WORD)
  CALL3(PZL_EXTRACT_WORD)
  CALL1(PZL_EXACT_KEY_SEL)
  CALL1(PZL_TERN_KEY_SEL)
  CALL1(PZL_GW_CMP)
  CALL1(PZL_GW_MASK)
  CALL1(PZL_GW_CONST)
  CALL1(PZL_ACTION_MAP)
  CALL2(PZL_SALU_CTRL)
  CALL2(PZL_SALU_CONST0)
  CALL2(PZL_SALU_CONST1)
  CALL2(PZL_SALU_OPER)
  CALL2(PZL_TABLE_CTRL_WORD)
  CALL2(PZL_NEXT_TABLE_WORD)
  CALL2(PZL_MISS_ACTION_WORD)
  CALL2(PZL_WAY_ROWS_WORD)
  CALL2(PZL_TERN_RANGE_WORD)
  CALL1(PZL_LIVE)
  CALL3(PZL_SELECT_WORD)
  CALL2(PZL_SEL_DESC)
  CALL1(PZL_LIVE_WORD)
  CALL1(PZL_LIVE_BIT)
  CALL4(PZL_SEL_BUCKET)
  CALL2(PZL_GW_CTRL_WORD)
  CALL4(PZL_GW_CMP_WORD)
  CALL2(PZL_GW_TABLE_ROW)
  CALL1(PZL_MAP_SALU0)
  CALL1(PZL_MAP_SALU1)
  CALL1(PZL_MAP_SHIFT)
  CALL1(PZL_SALU_WIDTH)
  CALL3(PZL_SALU_CMP0)
  CALL3(PZL_SALU_CMP1)
  CALL2(PZL_SALU_LO)
  CALL2(PZL_SALU_HI)
  CALL1(PZL_SALU_OUT)
  CALL1(PZL_SALU_LO_COND)
  CALL1(PZL_SALU_HI_COND)
  CALL2(PZL_SALU_OPER_WORD)
  CALL1(PZL_EMIT)
  CALL3(PZL_EMIT_WORD)
  CALL2(PZL_DIGEST_FIELD)
  CALL2(PZL_DIGEST_FIELD_WORD)
  CALL1(PZL_CONT_B)
  CALL1(PZL_CONT_H)
  CALL1(PZL_CONT_W)
  if (strcmp(name, "pzl_vliw_slot") == 0) return pzl_vliw_slot(a0, a1, a2, a3, a4, a5, a6, a7);
  return 0;
}

/* a function-like macro at the given arguments; *found is 0 for a name the table lacks */
uint64_t pzl_layout_call(const char* name, uint32_t a0, uint32_t a1, uint32_t a2, uint32_t a3, uint32_t a4,
                         uint32_t a5, uint32_t a6, uint32_t a7, int* found) {
  int index = find_call(name);
  *found = index >= 0;
  if (index < 0) return 0;
  call_uses[index]++;
  return evaluate(name, a0, a1, a2, a3, a4, a5, a6, a7);
}

int pzl_layout_exported(void) { return NUM_VALUES + NUM_CALLS; }

/* name of export i that was never read, or an empty string */
const char* pzl_layout_unused(int i) {
  if (i < NUM_VALUES) return value_uses[i] ? "" : values[i].name;
  if (i < NUM_VALUES + NUM_CALLS) return call_uses[i - NUM_VALUES] ? "" : calls[i - NUM_VALUES];
  return "";
}

#ifdef __cplusplus
}
#endif
