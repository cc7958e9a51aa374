#ifndef PZL_REGS_H
#define PZL_REGS_H

#include <stdint.h>

/* unit bases, each unit 0x1000 bytes */
#define PZL_GLOBAL_BASE 0x00000u
#define PZL_PARSER_BASE 0x10000u
#define PZL_STAGE_BASE(k) (0x20000u + 0x1000u * (uint32_t)(k))
#define PZL_DEPARSER_BASE 0xE0000u
#define PZL_DIGEST_BASE 0xF0000u
#define PZL_NUM_STAGES 12u

/* global registers */
#define PZL_ID 0x000u
#define PZL_CTRL 0x004u
#define PZL_STATUS 0x008u
#define PZL_ERR_STATUS 0x00Cu /* write one to clear */
#define PZL_IRQ_EN 0x010u
#define PZL_REFUSED 0x014u
#define PZL_CREDITS 0x018u
#define PZL_IN_FLIGHT 0x01Cu
#define PZL_PKT_IN 0x020u
#define PZL_PKT_OUT 0x024u
#define PZL_UNCLAIMED 0x028u
#define PZL_CREDIT_OVF 0x02Cu
#define PZL_BAD_HDR 0x030u
#define PZL_BAD_CMD 0x034u
#define PZL_BAD_ACCESS 0x038u
#define PZL_ERR_CLEAR 0x03Cu /* write only */
#define PZL_CMD 0x100u
#define PZL_CMD_ADDR 0x104u
#define PZL_CMD_STATUS 0x108u
#define PZL_STAGING(i) (0x200u + 4u * (uint32_t)(i))
#define PZL_STAGING_WORDS 24u

#define PZL_ID_VALUE 0x505A4C01u
#define PZL_ID_EGRESS_VALUE 0x505A4C02u

#define PZL_CTRL_ENABLE (1u << 0)
#define PZL_CTRL_DEEP (1u << 1)
#define PZL_CTRL_FIRST_TABLE(t) (((uint32_t)(t) & 0xFu) << 4)

#define PZL_STATUS_INIT_DONE (1u << 0)
#define PZL_STATUS_IDLE (1u << 1)
#define PZL_STATUS_CMD_BUSY (1u << 2)
#define PZL_STATUS_FLIP_PENDING (1u << 3)

#define PZL_CREDITS_MASK 0xFFFu
#define PZL_IN_FLIGHT_MASK 0xFFFFu

#define PZL_ERR_REFUSED (1u << 0)
#define PZL_ERR_UNCLAIMED (1u << 1)
#define PZL_ERR_CREDIT_OVF (1u << 2)
#define PZL_ERR_BAD_HDR (1u << 3)
#define PZL_ERR_DIGEST_DROP (1u << 4)
#define PZL_ERR_BAD_CMD (1u << 5)
#define PZL_ERR_BAD_ACCESS (1u << 6)
#define PZL_ERR_ALL 0x7Fu

/* saturation value of the error counters */
#define PZL_ERR_COUNT_MAX 0xFFFFu

#define PZL_CMD_STATUS_BUSY (1u << 0)
#define PZL_CMD_STATUS_UNCLAIMED (1u << 1)

/* command word */
#define PZL_OP_WRITE 1u
#define PZL_OP_READ 2u
#define PZL_OP_READ_CLEAR 3u
#define PZL_OP_FLIP 4u
#define PZL_CMD_WORD(op, table, stage) \
  (((uint32_t)(op) & 0x7u) | (((uint32_t)(table) & 0xFu) << 4) | (((uint32_t)(stage) & 0xFu) << 8))
#define PZL_CMD_ADDR_MASK 0xFFFFu
#define PZL_FLIP_STAGE(k) (1u << ((uint32_t)(k) & 0xFu))
#define PZL_FLIP_ALL 0xFFFu

/* tables */
#define PZL_TBL_EXACT 0u
#define PZL_TBL_STASH 1u
#define PZL_TBL_ACTION_DATA 2u
#define PZL_TBL_INSTR 3u
#define PZL_TBL_TCAM 4u
#define PZL_TBL_TCAM_PAIR 5u
#define PZL_TBL_SALU0 6u
#define PZL_TBL_SALU1 7u
#define PZL_TBL_COUNTER 8u
#define PZL_TBL_METER 9u

#define PZL_EXACT_ADDR(way, row) ((((uint32_t)(way) & 1u) << 11) | ((uint32_t)(row) & 0x7FFu))
#define PZL_STASH_ADDR(bank, entry) ((((uint32_t)(bank) & 1u) << 2) | ((uint32_t)(entry) & 3u))
#define PZL_INSTR_ADDR(action, chunk) ((((uint32_t)(action) & 0x1Fu) << 4) | ((uint32_t)(chunk) & 0xFu))
#define PZL_INSTR_CHUNKS 14u
#define PZL_INSTR_WORDS 20u
#define PZL_AD_ROWS 4096u
#define PZL_AD_WORDS 8u
#define PZL_SALU_ROW_WORDS 4u

/* exact entry in staging, key in words 0-3 and PZL_EXACT_ACT_WORD in word 4, entry 1 in words 5-9 */
#define PZL_EXACT_WORDS 5u
#define PZL_EXACT_ACT_WORD(valid, res_idx, ad_addr, action) PZL_TERN_ACT_WORD(valid, res_idx, ad_addr, action)

#define PZL_TERN_ENTRIES 256u
#define PZL_SALU_ROWS 4096u
#define PZL_COUNTER_PAIRS 8192u
#define PZL_METERS 1024u

/* ternary entry in staging: value words 0-4, mask 5-9, word 10 below, word 11 next table;
   a chained entry: low value 0-4, low mask 5-9, high value 10-14, high mask 15-19, words 20 and 21 */
#define PZL_TERN_WORDS 12u
#define PZL_TERN_PAIR_WORDS 22u
#define PZL_TERN_ACT_WORD(valid, res_idx, ad_addr, action)                                 \
  ((((uint32_t)(valid) & 1u) << 31) | (((uint32_t)(res_idx) & 0x3FFFu) << 17) |            \
   (((uint32_t)(ad_addr) & 0xFFFu) << 5) | ((uint32_t)(action) & 0x1Fu))
#define PZL_TERN_NEXT_WORD(next_en, next_table) ((((uint32_t)(next_en) & 1u) << 4) | ((uint32_t)(next_table) & 0xFu))

/* counter pair in staging: packets in words 0 and 1, bytes in words 2 and 3 */
#define PZL_COUNTER_WORDS 4u

/* meter row in staging, 8 words, bit 0 upwards: tc[39:0], tp[39:0], last[47:0], cir, pir, cbs[23:0],
   pbs[23:0], aware; tokens in units of 2^-16 byte, rates mant * 2^exp such units per time unit */
#define PZL_METER_WORDS 8u
#define PZL_METER_RATE(exp, mant) ((((uint32_t)(exp) & 0xFu) << 12) | ((uint32_t)(mant) & 0xFFFu))
#define PZL_COLOR_GREEN 0u
#define PZL_COLOR_YELLOW 1u
#define PZL_COLOR_RED 2u

/* parser registers */
#define PZL_PARSER_CFG 0x000u
#define PZL_PSTAGING(i) (0x100u + 4u * (uint32_t)(i))
#define PZL_PSTAGING_WORDS 20u
#define PZL_PCOMMIT 0x180u /* write only */
#define PZL_PLOAD 0x184u /* write only */
#define PZL_PARSER_ENTRIES 256u

#define PZL_PARSER_CFG_WORD(state, la_off) (((uint32_t)(state) & 0xFFu) | (((uint32_t)(la_off) & 0xFFu) << 8))

/* parser entry in staging: word 0 lookahead value, word 1 lookahead mask, then these */
#define PZL_PENTRY_LA_VALUE 0u
#define PZL_PENTRY_LA_MASK 1u
#define PZL_PENTRY_MATCH 2u
#define PZL_PENTRY_NEXT 3u
#define PZL_PENTRY_EXTRACT(i) (4u + ((uint32_t)(i) & 0xFu))
#define PZL_PENTRY_MATCH_WORD(valid, state_mask, state_value) \
  ((((uint32_t)(valid) & 1u) << 31) | (((uint32_t)(state_mask) & 0xFFu) << 8) | ((uint32_t)(state_value) & 0xFFu))
#define PZL_PENTRY_NEXT_WORD(done, next_la_off, advance, next_state)                                  \
  ((((uint32_t)(done) & 1u) << 24) | (((uint32_t)(next_la_off) & 0xFFu) << 16) |                     \
   (((uint32_t)(advance) & 0xFFu) << 8) | ((uint32_t)(next_state) & 0xFFu))
#define PZL_EXTRACT_WORD(enable, cont, offset) \
  ((((uint32_t)(enable) & 1u) << 31) | (((uint32_t)(cont) & 0xFFu) << 8) | ((uint32_t)(offset) & 0xFFu))

/* stage registers, offsets below 0x800 reach the shadow bank */
#define PZL_TABLE_CTRL 0x000u
#define PZL_EXACT_KEY 0x004u
#define PZL_NEXT_TABLE 0x008u
#define PZL_MISS_ACTION 0x00Cu
#define PZL_MISS_RESOURCE 0x010u
#define PZL_HASH_SEED0 0x014u
#define PZL_HASH_SEED1 0x018u
#define PZL_WAY0_ROWS 0x01Cu
#define PZL_WAY1_ROWS 0x020u
#define PZL_TERN_KEY 0x024u
#define PZL_TERN_RANGE 0x028u
#define PZL_SELECT 0x02Cu
#define PZL_EXACT_KEY_SEL(j) (0x040u + 4u * (uint32_t)(j))
#define PZL_TERN_KEY_SEL(j) (0x080u + 4u * (uint32_t)(j))
#define PZL_GW_CTRL 0x140u
#define PZL_GW_TABLE 0x144u
#define PZL_GW_CMP(c) (0x180u + 0x10u * (uint32_t)(c))
#define PZL_GW_MASK(c) (0x184u + 0x10u * (uint32_t)(c))
#define PZL_GW_CONST(c) (0x188u + 0x10u * (uint32_t)(c))
#define PZL_ACTION_MAP(m) (0x200u + 4u * (uint32_t)(m))
#define PZL_SALU_CTRL(s, i) (0x240u + 0x40u * (uint32_t)(s) + 0x10u * (uint32_t)(i))
#define PZL_SALU_CONST0(s, i) (0x244u + 0x40u * (uint32_t)(s) + 0x10u * (uint32_t)(i))
#define PZL_SALU_CONST1(s, i) (0x248u + 0x40u * (uint32_t)(s) + 0x10u * (uint32_t)(i))
#define PZL_SALU_OPER(s, i) (0x24Cu + 0x40u * (uint32_t)(s) + 0x10u * (uint32_t)(i))
#define PZL_DEPENDENCY 0x800u
#define PZL_STAGE_STATUS 0x804u
#define PZL_LIVE(n) (0x840u + 4u * (uint32_t)(n)) /* not banked */
#define PZL_LIVE_WORDS 16u

#define PZL_EXACT_KEY_BYTES 16u
#define PZL_TERN_KEY_BYTES 40u
#define PZL_KEY_SEL_MASK 0x1FFu
#define PZL_TABLE_CTRL_WORD(enable, kind) (((uint32_t)(enable) & 1u) | (((uint32_t)(kind) & 7u) << 1))
#define PZL_NEXT_TABLE_WORD(hit, miss) (((uint32_t)(hit) & 0xFu) | (((uint32_t)(miss) & 0xFu) << 4))
#define PZL_MISS_ACTION_WORD(action, ad_addr) (((uint32_t)(action) & 0x1Fu) | (((uint32_t)(ad_addr) & 0xFFFu) << 8))
#define PZL_MISS_RESOURCE_MASK 0x3FFFu
#define PZL_WAY_ROWS_WORD(mask, base) (((uint32_t)(mask) & 0x7FFu) | (((uint32_t)(base) & 0x7FFu) << 16))
#define PZL_TERN_RANGE_WORD(first, count) (((uint32_t)(first) & 0xFFu) | (((uint32_t)(count) & 0xFFu) << 8))
#define PZL_TERN_RANGE_CLIPPED (1u << 16)
#define PZL_STAGE_STATUS_ACTIVE_BANK (1u << 0)

#define PZL_MATCH_EXACT 0u
#define PZL_MATCH_TERNARY 1u
#define PZL_MATCH_EXACT_TERNARY 2u
#define PZL_MATCH_KEYLESS 3u
#define PZL_MATCH_SELECT 4u

/* selector: SELECT word, group descriptor in the container SELECT names, and the liveness bit
   of live_idx i, bit PZL_LIVE_BIT(i) of LIVE(PZL_LIVE_WORD(i)) */
#define PZL_SELECT_WORD(desc, crc, window) \
  (((uint32_t)(desc) & 0xFFu) | (((uint32_t)(crc) & 1u) << 8) | (((uint32_t)(window) & 0x1Fu) << 16))
#define PZL_SEL_WINDOW_MAX 18u
#define PZL_SEL_DESC(size, base) ((((uint32_t)(size) & 0xFu) << 16) | ((uint32_t)(base) & 0x3FFFu))
#define PZL_SEL_SIZE_MAX 14u
#define PZL_LIVE_WORD(live_idx) (((uint32_t)(live_idx) >> 5) & 0xFu)
#define PZL_LIVE_BIT(live_idx) (1u << ((uint32_t)(live_idx) & 31u))

/* selector bucket, 40 bits; bucket b of a way row in row bits 40b+39:40b, bucket index i in slot
   i % 8 of row i / 8 */
#define PZL_SEL_BUCKETS_PER_ROW 8u
#define PZL_SEL_BUCKET(valid, action, ad_addr, live_idx)                                         \
  ((((uint64_t)(valid) & 1u) << 39) | (((uint64_t)(action) & 0x1Fu) << 34) |                     \
   (((uint64_t)(ad_addr) & 0xFFFu) << 22) | (((uint64_t)(live_idx) & 0x1FFu) << 13))

#define PZL_DEP_MATCH 0u
#define PZL_DEP_ACTION 1u
#define PZL_DEP_NONE 2u

/* gateway */
#define PZL_GW_CTRL_WORD(enable, skip_next) (((uint32_t)(enable) & 1u) | (((uint32_t)(skip_next) & 0xFu) << 4))
#define PZL_GW_EQ 0u
#define PZL_GW_NE 1u
#define PZL_GW_LT 2u
#define PZL_GW_GT 3u
#define PZL_GW_VALID 4u
#define PZL_GW_FALSE 5u
#define PZL_GW_TRUE 6u
#define PZL_GW_RUN_0 0u
#define PZL_GW_RUN_1 1u
#define PZL_GW_SKIP 2u
#define PZL_GW_TABLE_ROW(r, outcome) (((uint32_t)(outcome) & 3u) << (2u * ((uint32_t)(r) & 0xFu)))
#define PZL_GW_CMP_WORD(a, b, op, b_cont)                                                  \
  (((uint32_t)(a) & 0xFFu) | (((uint32_t)(b) & 0xFFu) << 8) | (((uint32_t)(op) & 7u) << 16) | \
   (((uint32_t)(b_cont) & 1u) << 19))

/* action map entry, 8 bits per action, four actions per word */
#define PZL_MAP_SALU0(instr) (0x4u | ((uint32_t)(instr) & 3u))
#define PZL_MAP_SALU1(instr) (0x20u | (((uint32_t)(instr) & 3u) << 3))
#define PZL_MAP_COUNTER 0x40u
#define PZL_MAP_METER 0x80u
#define PZL_MAP_SHIFT(action) (8u * ((uint32_t)(action) & 3u))

/* stateful ALU instruction control word */
#define PZL_CELL_8 0u
#define PZL_CELL_16 1u
#define PZL_CELL_32 2u
#define PZL_CELL_64 3u
#define PZL_SCMP_FALSE 0u
#define PZL_SCMP_TRUE 1u
#define PZL_SCMP_EQ 2u
#define PZL_SCMP_NE 3u
#define PZL_SCMP_LT 4u
#define PZL_SCMP_GE 5u
#define PZL_SCMP_GT 6u
#define PZL_SCMP_LE 7u
#define PZL_SUPD_KEEP 0u
#define PZL_SUPD_SET 1u
#define PZL_SUPD_ADD 2u
#define PZL_SUPD_SUB 3u
#define PZL_SUPD_SADD 4u
#define PZL_SUPD_SSUB 5u
#define PZL_SUPD_RSUB 6u
#define PZL_SOUT_NONE 0u
#define PZL_SOUT_OLD_LO 1u
#define PZL_SOUT_OLD_HI 2u
#define PZL_SOUT_NEW_LO 3u
#define PZL_SOUT_NEW_HI 4u
#define PZL_SOUT_CMP0 5u
#define PZL_SOUT_CMP1 6u
#define PZL_SOUT_COND 7u
#define PZL_SALU_WIDTH(w) ((uint32_t)(w) & 3u)
#define PZL_SALU_PAIRED (1u << 2)
#define PZL_SALU_CMP0(op, hi, phv) ((((uint32_t)(op) & 7u) << 3) | (((uint32_t)(hi) & 1u) << 6) | (((uint32_t)(phv) & 1u) << 7))
#define PZL_SALU_CMP1(op, hi, phv) ((((uint32_t)(op) & 7u) << 8) | (((uint32_t)(hi) & 1u) << 11) | (((uint32_t)(phv) & 1u) << 12))
#define PZL_SALU_LO(op, phv) ((((uint32_t)(op) & 7u) << 13) | (((uint32_t)(phv) & 1u) << 16))
#define PZL_SALU_HI(op, phv) ((((uint32_t)(op) & 7u) << 17) | (((uint32_t)(phv) & 1u) << 20))
#define PZL_SALU_OUT(sel) (((uint32_t)(sel) & 7u) << 21)
#define PZL_SALU_LO_COND(tt) (((uint32_t)(tt) & 0xFu) << 24)
#define PZL_SALU_HI_COND(tt) (((uint32_t)(tt) & 0xFu) << 28)
#define PZL_SALU_OPER_WORD(operand, out_cont) (((uint32_t)(operand) & 0xFFu) | (((uint32_t)(out_cont) & 0xFFu) << 8))

/* deparser registers */
#define PZL_EMIT(e) (0x000u + 4u * (uint32_t)(e))
#define PZL_EMIT_ENTRIES 128u
#define PZL_EMIT_WORD(enable, cond, cont) \
  ((((uint32_t)(enable) & 1u) << 31) | (((uint32_t)(cond) & 0xFFu) << 8) | ((uint32_t)(cont) & 0xFFu))

/* digest registers */
#define PZL_DIGEST_FIELD(t, i) (0x040u * (uint32_t)(t) + 4u * (uint32_t)(i))
#define PZL_DIGEST_RATE 0x200u
#define PZL_DIGEST_BURST 0x204u
#define PZL_DIGEST_SENT 0x208u
#define PZL_DIGEST_DROP_TOKEN 0x20Cu
#define PZL_DIGEST_DROP_FULL 0x210u
#define PZL_DIGEST_TYPES 8u
#define PZL_DIGEST_FIELDS 16u
#define PZL_DIGEST_FIELD_WORD(enable, cont) ((((uint32_t)(enable) & 1u) << 31) | ((uint32_t)(cont) & 0xFFu))
#define PZL_DIGEST_RATE_MASK 0xFFFFFFu
#define PZL_DIGEST_BURST_MASK 0xFFFFu

/* token units per record, and reset values */
#define PZL_DIGEST_RECORD_UNITS 0x10000u
#define PZL_DIGEST_RATE_RESET 0x10000u
#define PZL_DIGEST_BURST_RESET 16u

/* VLIW slot, 40 bits */
#define PZL_VOP_NOP 0u
#define PZL_VOP_SET 1u
#define PZL_VOP_COPY 2u
#define PZL_VOP_ADD 3u
#define PZL_VOP_SUB 4u
#define PZL_VOP_SADD 5u
#define PZL_VOP_MIN 6u
#define PZL_VOP_MAX 7u
#define PZL_VOP_AND 8u
#define PZL_VOP_OR 9u
#define PZL_VOP_XOR 10u
#define PZL_VOP_NOT 11u
#define PZL_VOP_SHL 12u
#define PZL_VOP_SHR 13u
#define PZL_VOP_DEPOSIT 14u
#define PZL_VOP_INVALID 15u

#define PZL_BSRC_ACTION_DATA 0u
#define PZL_BSRC_IMM 1u
#define PZL_BSRC_OWN 2u
#define PZL_BSRC_ZERO 3u

static inline uint64_t pzl_vliw_slot(uint32_t op, uint32_t pred_en, uint32_t pred_inv, uint32_t pred_idx,
                                     uint32_t b_src, uint32_t a_sel, uint32_t b_field, uint32_t imm) {
  return ((uint64_t)(op & 0xFu)) | ((uint64_t)(pred_en & 1u) << 4) | ((uint64_t)(pred_inv & 1u) << 5) |
         ((uint64_t)(pred_idx & 3u) << 6) | ((uint64_t)(b_src & 3u) << 8) | ((uint64_t)(a_sel & 0x7Fu) << 10) |
         ((uint64_t)(b_field & 0x1Fu) << 17) | ((uint64_t)(imm & 0xFFFFu) << 22);
}

/* containers */
#define PZL_CONT_B(i) ((uint32_t)(i))
#define PZL_CONT_H(i) (64u + (uint32_t)(i))
#define PZL_CONT_W(i) (160u + (uint32_t)(i))

#endif
