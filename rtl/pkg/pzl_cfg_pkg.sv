package pzl_cfg_pkg;

  import pzl_phv_pkg::*;
  import pzl_pkg::*;

  // address map, 20-bit byte addresses
  localparam logic [19:0] GLOBAL_BASE = 20'h00000;
  localparam logic [19:0] PARSER_BASE = 20'h10000;
  localparam logic [19:0] STAGE_BASE = 20'h20000;
  localparam logic [19:0] STAGE_STRIDE = 20'h01000;
  localparam logic [19:0] DEPARSER_BASE = 20'hE0000;
  localparam logic [19:0] DIGEST_BASE = 20'hF0000;
  localparam logic [19:0] UNIT_SPAN = 20'h01000;

  // global registers
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CTRL = 12'h004;
  localparam logic [11:0] REG_STATUS = 12'h008;
  localparam logic [11:0] REG_ERR_STATUS = 12'h00C;
  localparam logic [11:0] REG_IRQ_EN = 12'h010;
  localparam logic [11:0] REG_REFUSED = 12'h014;
  localparam logic [11:0] REG_CREDITS = 12'h018;
  localparam logic [11:0] REG_IN_FLIGHT = 12'h01C;
  localparam logic [11:0] REG_PKT_IN = 12'h020;
  localparam logic [11:0] REG_PKT_OUT = 12'h024;
  localparam logic [11:0] REG_UNCLAIMED = 12'h028;
  localparam logic [11:0] REG_CREDIT_OVF = 12'h02C;
  localparam logic [11:0] REG_BAD_HDR = 12'h030;
  localparam logic [11:0] REG_BAD_CMD = 12'h034;
  localparam logic [11:0] REG_BAD_ACCESS = 12'h038;
  localparam logic [11:0] REG_ERR_CLEAR = 12'h03C;
  localparam logic [11:0] REG_CMD = 12'h100;
  localparam logic [11:0] REG_CMD_ADDR = 12'h104;
  localparam logic [11:0] REG_CMD_STATUS = 12'h108;
  localparam logic [11:0] REG_STAGING = 12'h200;

  localparam logic [31:0] ID_VALUE = 32'h505A_4C01;
  localparam logic [31:0] ID_EGRESS_VALUE = 32'h505A_4C02;

  // REG_CTRL fields
  localparam int unsigned CTRL_ENABLE_BIT = 0;
  localparam int unsigned CTRL_DEEP_BIT = 1;
  localparam int unsigned CTRL_FIRST_TABLE_LSB = 4;

  // REG_STATUS fields
  localparam int unsigned STATUS_INIT_DONE_BIT = 0;
  localparam int unsigned STATUS_IDLE_BIT = 1;
  localparam int unsigned STATUS_CMD_BUSY_BIT = 2;
  localparam int unsigned STATUS_FLIP_PENDING_BIT = 3;

  // REG_ERR_STATUS bits, write one to clear
  localparam int unsigned ERR_REFUSED_BIT = 0;
  localparam int unsigned ERR_UNCLAIMED_BIT = 1;
  localparam int unsigned ERR_CREDIT_OVF_BIT = 2;
  localparam int unsigned ERR_BAD_HDR_BIT = 3;
  localparam int unsigned ERR_DIGEST_DROP_BIT = 4;
  localparam int unsigned ERR_BAD_CMD_BIT = 5;
  localparam int unsigned ERR_BAD_ACCESS_BIT = 6;
  localparam int unsigned ERR_BITS = 7;

  // REG_CMD fields
  localparam int unsigned CMD_OP_LSB = 0;
  localparam int unsigned CMD_TABLE_LSB = 4;
  localparam int unsigned CMD_STAGE_LSB = 8;

  // parser registers
  localparam logic [11:0] PREG_CFG = 12'h000;
  localparam logic [11:0] PREG_STAGING = 12'h100;
  localparam logic [11:0] PREG_COMMIT = 12'h180;
  localparam logic [11:0] PREG_LOAD = 12'h184;
  localparam int unsigned PARSER_ENTRIES = 256;
  localparam int unsigned PARSER_EXTRACTS = 16;
  localparam int unsigned PARSER_ENTRY_WORDS = 20;
  localparam int unsigned PARSER_STATE_W = 8;
  localparam int unsigned LOOKAHEAD_W = 32;

  typedef struct packed {
    logic       enable;
    cont_idx_t  cont;
    logic [7:0] offset;
  } extract_t;

  typedef struct packed {
    logic                           valid;
    logic [PARSER_STATE_W-1:0]      state_value;
    logic [PARSER_STATE_W-1:0]      state_mask;
    logic [LOOKAHEAD_W-1:0]         la_value;
    logic [LOOKAHEAD_W-1:0]         la_mask;
    logic [PARSER_STATE_W-1:0]      next_state;
    logic [7:0]                     advance;
    logic [7:0]                     next_la_off;
    logic                           done;
    extract_t [PARSER_EXTRACTS-1:0] extract;
  } parser_entry_t;

  // stage registers; offsets below 0x800 are banked and reach the shadow bank
  localparam logic [11:0] SREG_TABLE_CTRL = 12'h000;
  localparam logic [11:0] SREG_EXACT_KEY = 12'h004;
  localparam logic [11:0] SREG_NEXT_TABLE = 12'h008;
  localparam logic [11:0] SREG_MISS_ACTION = 12'h00C;
  localparam logic [11:0] SREG_MISS_RESOURCE = 12'h010;
  localparam logic [11:0] SREG_HASH_SEED0 = 12'h014;
  localparam logic [11:0] SREG_HASH_SEED1 = 12'h018;
  localparam logic [11:0] SREG_WAY0_ROWS = 12'h01C;
  localparam logic [11:0] SREG_WAY1_ROWS = 12'h020;
  localparam logic [11:0] SREG_TERN_KEY = 12'h024;
  localparam logic [11:0] SREG_TERN_RANGE = 12'h028;
  localparam logic [11:0] SREG_SELECT = 12'h02C;
  localparam logic [11:0] SREG_EXACT_KEY_SEL = 12'h040;
  localparam logic [11:0] SREG_TERN_KEY_SEL = 12'h080;
  localparam logic [11:0] SREG_GW_CTRL = 12'h140;
  localparam logic [11:0] SREG_GW_TABLE = 12'h144;
  localparam logic [11:0] SREG_GW_CMP = 12'h180;
  localparam logic [11:0] SREG_ACTION_MAP = 12'h200;
  localparam logic [11:0] SREG_SALU = 12'h240;
  localparam logic [11:0] SREG_BANKED_END = 12'h800;
  localparam logic [11:0] SREG_DEPENDENCY = 12'h800;
  localparam logic [11:0] SREG_STATUS = 12'h804;
  localparam logic [11:0] SREG_LIVE = 12'h840;

  // kinds 5 to 7 read back as written and act as keyless
  localparam int unsigned MATCH_KIND_W = 3;

  typedef enum logic [MATCH_KIND_W-1:0] {
    MATCH_EXACT         = 3'd0,
    MATCH_TERNARY       = 3'd1,
    MATCH_EXACT_TERNARY = 3'd2,
    MATCH_KEYLESS       = 3'd3,
    MATCH_SELECT        = 3'd4
  } match_kind_e;

  typedef enum logic [1:0] {
    DEP_MATCH  = 2'd0,
    DEP_ACTION = 2'd1,
    DEP_NONE   = 2'd2
  } dependency_e;

  // exact match
  localparam int unsigned EXACT_KEY_BYTES = 16;
  localparam int unsigned EXACT_KEY_W = EXACT_KEY_BYTES * 8;
  localparam int unsigned EXACT_WAYS = 2;
  localparam int unsigned EXACT_ROWS = 2048;
  localparam int unsigned EXACT_ROW_W = 11;
  localparam int unsigned EXACT_ENTRIES_PER_ROW = 2;
  localparam int unsigned STASH_ENTRIES = 4;
  localparam logic [31:0] HASH_POLY0 = 32'h04C1_1DB7;
  localparam logic [31:0] HASH_POLY1 = 32'h1EDC_6F41;

  localparam int unsigned ACTION_ID_W = 5;
  localparam int unsigned NUM_ACTIONS = 1 << ACTION_ID_W;
  localparam int unsigned AD_ADDR_W = 12;
  localparam int unsigned RES_IDX_W = 14;

  typedef struct packed {
    logic                   valid;
    logic [RES_IDX_W-1:0]   res_idx;
    logic [AD_ADDR_W-1:0]   ad_addr;
    logic [ACTION_ID_W-1:0] action;
    logic [EXACT_KEY_W-1:0] key;
  } exact_entry_t;

  localparam int unsigned EXACT_ENTRY_W = $bits(exact_entry_t);
  localparam int unsigned EXACT_RAM_W = EXACT_ENTRY_W * EXACT_ENTRIES_PER_ROW;

  // selector buckets in the exact ways, eight to a way row
  localparam int unsigned SEL_BUCKETS_PER_ROW = 8;
  localparam int unsigned SEL_SLOT_W = $clog2(SEL_BUCKETS_PER_ROW);
  localparam int unsigned SEL_IDX_W = EXACT_ROW_W + SEL_SLOT_W;
  localparam int unsigned SEL_WINDOW_W = 5;
  localparam int unsigned SEL_WINDOW_MAX = 32 - SEL_IDX_W;
  localparam int unsigned SEL_SIZE_W = 4;
  localparam int unsigned SEL_SIZE_MAX = SEL_IDX_W;
  localparam int unsigned SEL_DESC_SIZE_LSB = 16;
  localparam int unsigned LIVE_BITS = 512;
  localparam int unsigned LIVE_IDX_W = $clog2(LIVE_BITS);
  localparam int unsigned LIVE_WORDS = LIVE_BITS / 32;

  typedef struct packed {
    logic                   valid;
    logic [ACTION_ID_W-1:0] action;
    logic [AD_ADDR_W-1:0]   ad_addr;
    logic [LIVE_IDX_W-1:0]  live_idx;
    logic [12:0]            reserved;
  } sel_bucket_t;

  localparam int unsigned SEL_BUCKET_W = $bits(sel_bucket_t);

  // which candidate a selector lookup took
  typedef enum logic [1:0] {
    SEL_MISS     = 2'd0,
    SEL_PRIMARY  = 2'd1,
    SEL_BACKUP   = 2'd2,
    SEL_FALLBACK = 2'd3
  } sel_choice_e;

  // ternary match
  localparam int unsigned TERN_ENTRIES = 256;
  localparam int unsigned TERN_IDX_W = $clog2(TERN_ENTRIES);
  localparam int unsigned TERN_PAIRS = TERN_ENTRIES / 2;
  localparam int unsigned TERN_W = 160;
  localparam int unsigned TERN_KEY_BYTES = 40;
  localparam int unsigned TERN_KEY_W = TERN_KEY_BYTES * 8;
  localparam int unsigned TERN_HALF_BYTES = TERN_W / 8;
  localparam int unsigned TERN_KEY_LEN_W = 6;

  // ternary region of a bank, in entries or in chained pairs; a count of 0 is the whole table
  localparam int unsigned TERN_RANGE_W = 8;
  localparam int unsigned TERN_RANGE_FIRST_LSB = 0;
  localparam int unsigned TERN_RANGE_COUNT_LSB = 8;
  localparam int unsigned TERN_RANGE_CLIPPED_BIT = 16;

  typedef struct packed {
    logic                    chained;
    logic [TERN_RANGE_W-1:0] first;
    logic [TERN_RANGE_W-1:0] count;
  } tern_region_t;

  // action fields of a ternary entry, read by the winning index at result select
  typedef struct packed {
    logic                   next_en;
    logic [3:0]             next_table;
    logic                   valid;
    logic [RES_IDX_W-1:0]   res_idx;
    logic [AD_ADDR_W-1:0]   ad_addr;
    logic [ACTION_ID_W-1:0] action;
  } tern_action_t;

  // staging layout of one entry (table TBL_TCAM)
  typedef struct packed {
    tern_action_t      act;
    logic [TERN_W-1:0] mask;
    logic [TERN_W-1:0] value;
  } tern_entry_t;

  // staging layout of a chained pair (table TBL_TCAM_PAIR), entries 2i and 2i+1
  typedef struct packed {
    tern_action_t      act;
    logic [TERN_W-1:0] hi_mask;
    logic [TERN_W-1:0] hi_value;
    logic [TERN_W-1:0] lo_mask;
    logic [TERN_W-1:0] lo_value;
  } tern_pair_t;

  localparam int unsigned TERN_ACT_W = $bits(tern_action_t) - 1;

  // gateway
  localparam int unsigned GW_CMPS = 4;
  localparam int unsigned GW_ROWS = 1 << GW_CMPS;

  typedef enum logic [2:0] {
    GW_EQ    = 3'd0,
    GW_NE    = 3'd1,
    GW_LT    = 3'd2,
    GW_GT    = 3'd3,
    GW_VALID = 3'd4,
    GW_FALSE = 3'd5,
    GW_TRUE  = 3'd6
  } gw_op_e;

  // outcome of one truth-table row
  typedef enum logic [1:0] {
    GW_RUN_0 = 2'd0,
    GW_RUN_1 = 2'd1,
    GW_SKIP  = 2'd2,
    GW_SKIP2 = 2'd3
  } gw_outcome_e;

  typedef struct packed {
    logic [31:0] constant;
    logic [31:0] mask;
    logic        b_cont;
    gw_op_e      op;
    cont_idx_t   b_sel;
    cont_idx_t   a_sel;
  } gw_cmp_t;

  typedef struct packed {
    logic                    enable;
    logic [3:0]              skip_next;
    logic [GW_ROWS-1:0][1:0] table_bits;
    gw_cmp_t [GW_CMPS-1:0]   cmp;
  } gw_cfg_t;

  // stateful units chosen by the action
  localparam int unsigned NUM_SALU = 2;
  localparam int unsigned SALU_INSTRS = 4;
  localparam int unsigned SALU_ROWS = 4096;
  localparam int unsigned SALU_ROW_W = 128;
  localparam int unsigned SALU_ROW_IDX_W = $clog2(SALU_ROWS);
  localparam int unsigned COUNTER_ROWS = 8192;
  localparam int unsigned COUNTER_ROW_W = 128;
  localparam int unsigned COUNTER_IDX_W = $clog2(COUNTER_ROWS);
  localparam int unsigned METER_ROWS = 1024;
  localparam int unsigned METER_ROW_W = 256;
  localparam int unsigned METER_IDX_W = $clog2(METER_ROWS);

  typedef struct packed {
    logic       meter;
    logic       counter;
    logic       salu1_en;
    logic [1:0] salu1_instr;
    logic       salu0_en;
    logic [1:0] salu0_instr;
  } action_map_t;

  typedef enum logic [1:0] {
    CELL_8  = 2'd0,
    CELL_16 = 2'd1,
    CELL_32 = 2'd2,
    CELL_64 = 2'd3
  } cell_width_e;

  typedef enum logic [2:0] {
    SCMP_FALSE = 3'd0,
    SCMP_TRUE  = 3'd1,
    SCMP_EQ    = 3'd2,
    SCMP_NE    = 3'd3,
    SCMP_LT    = 3'd4,
    SCMP_GE    = 3'd5,
    SCMP_GT    = 3'd6,
    SCMP_LE    = 3'd7
  } salu_cmp_e;

  typedef enum logic [2:0] {
    SUPD_KEEP  = 3'd0,
    SUPD_SET   = 3'd1,
    SUPD_ADD   = 3'd2,
    SUPD_SUB   = 3'd3,
    SUPD_SADD  = 3'd4,
    SUPD_SSUB  = 3'd5,
    SUPD_RSUB  = 3'd6,
    SUPD_KEEP2 = 3'd7
  } salu_upd_e;

  typedef enum logic [2:0] {
    SOUT_NONE   = 3'd0,
    SOUT_OLD_LO = 3'd1,
    SOUT_OLD_HI = 3'd2,
    SOUT_NEW_LO = 3'd3,
    SOUT_NEW_HI = 3'd4,
    SOUT_CMP0   = 3'd5,
    SOUT_CMP1   = 3'd6,
    SOUT_COND   = 3'd7
  } salu_out_e;

  // control word of one instruction, bit 0 upwards as in SALU_CTRL
  typedef struct packed {
    logic [3:0]  hi_cond;
    logic [3:0]  lo_cond;
    salu_out_e   out_sel;
    logic        hi_phv;
    salu_upd_e   hi_op;
    logic        lo_phv;
    salu_upd_e   lo_op;
    logic        cmp1_phv;
    logic        cmp1_hi;
    salu_cmp_e   cmp1_op;
    logic        cmp0_phv;
    logic        cmp0_hi;
    salu_cmp_e   cmp0_op;
    logic        paired;
    cell_width_e width;
  } salu_ctrl_t;

  typedef struct packed {
    cont_idx_t   out_cont;
    cont_idx_t   operand;
    logic [31:0] const1;
    logic [31:0] const0;
    salu_ctrl_t  ctrl;
  } salu_instr_t;

  // meter row, bit 0 upwards
  typedef struct packed {
    logic [46:0] reserved;
    logic        aware;
    logic [23:0] pbs;
    logic [23:0] cbs;
    logic [15:0] pir;
    logic [15:0] cir;
    logic [47:0] last;
    logic [39:0] tp;
    logic [39:0] tc;
  } meter_row_t;

  typedef enum logic [1:0] {
    COLOR_GREEN  = 2'd0,
    COLOR_YELLOW = 2'd1,
    COLOR_RED    = 2'd2
  } color_e;

  localparam int unsigned METER_TOKEN_FRAC = 16;
  localparam int unsigned METER_ELAPSED_MAX = (1 << 24) - 1;

  typedef struct packed {
    logic                                           enable;
    match_kind_e                                    kind;
    logic [4:0]                                     key_len;
    logic [3:0]                                     hit_next;
    logic [3:0]                                     miss_next;
    logic [ACTION_ID_W-1:0]                         miss_action;
    logic [AD_ADDR_W-1:0]                           miss_ad_addr;
    logic [RES_IDX_W-1:0]                           miss_res_idx;
    logic [31:0]                                    seed0;
    logic [31:0]                                    seed1;
    logic [EXACT_ROW_W-1:0]                         row_mask0;
    logic [EXACT_ROW_W-1:0]                         row_base0;
    logic [EXACT_ROW_W-1:0]                         row_mask1;
    logic [EXACT_ROW_W-1:0]                         row_base1;
    cont_idx_t                                      sel_desc;
    logic                                           sel_crc;
    logic [SEL_WINDOW_W-1:0]                        sel_window;
    logic [EXACT_KEY_BYTES-1:0][PHV_BYTE_IDX_W-1:0] key_sel;
    logic [TERN_KEY_LEN_W-1:0]                      tern_len;
    logic [TERN_RANGE_W-1:0]                        tern_first;
    logic [TERN_RANGE_W-1:0]                        tern_count;
    logic [TERN_KEY_BYTES-1:0][PHV_BYTE_IDX_W-1:0]  tern_sel;
    gw_cfg_t                                        gw;
    action_map_t [NUM_ACTIONS-1:0]                  action_map;
    salu_instr_t [NUM_SALU-1:0][SALU_INSTRS-1:0]    salu;
  } stage_cfg_t;

  function automatic tern_region_t tern_region_of(input logic [TERN_KEY_LEN_W-1:0] len,
                                                  input logic [TERN_RANGE_W-1:0] first,
                                                  input logic [TERN_RANGE_W-1:0] count);
    return '{chained: 32'(len) > TERN_HALF_BYTES, first: first, count: count};
  endfunction

  // the region runs past the last entry or pair and is cut there
  function automatic logic tern_clipped(input tern_region_t region);
    logic [TERN_RANGE_W:0] limit;
    limit = region.chained ? (TERN_RANGE_W + 1)'(TERN_PAIRS) : (TERN_RANGE_W + 1)'(TERN_ENTRIES);
    return (region.count != '0) && (({1'b0, region.first} + {1'b0, region.count}) > limit);
  endfunction

  // action data and instructions
  localparam int unsigned AD_ROWS = 4096;
  localparam int unsigned AD_W = 256;
  localparam int unsigned VLIW_SLOT_W = 40;
  localparam int unsigned VLIW_CHUNK_SLOTS = 16;
  localparam int unsigned VLIW_CHUNKS = NUM_CONT / VLIW_CHUNK_SLOTS;
  localparam int unsigned VLIW_CHUNK_W = VLIW_SLOT_W * VLIW_CHUNK_SLOTS;
  localparam int unsigned NUM_PRED = 4;

  typedef enum logic [3:0] {
    VOP_NOP     = 4'd0,
    VOP_SET     = 4'd1,
    VOP_COPY    = 4'd2,
    VOP_ADD     = 4'd3,
    VOP_SUB     = 4'd4,
    VOP_SADD    = 4'd5,
    VOP_MIN     = 4'd6,
    VOP_MAX     = 4'd7,
    VOP_AND     = 4'd8,
    VOP_OR      = 4'd9,
    VOP_XOR     = 4'd10,
    VOP_NOT     = 4'd11,
    VOP_SHL     = 4'd12,
    VOP_SHR     = 4'd13,
    VOP_DEPOSIT = 4'd14,
    VOP_INVALID = 4'd15
  } vliw_op_e;

  typedef enum logic [1:0] {
    BSRC_ACTION_DATA = 2'd0,
    BSRC_IMM         = 2'd1,
    BSRC_OWN         = 2'd2,
    BSRC_ZERO        = 2'd3
  } b_src_e;

  typedef struct packed {
    logic [1:0]  reserved;
    logic [15:0] imm;
    logic [4:0]  b_field;
    logic [6:0]  a_sel;
    b_src_e      b_src;
    logic [1:0]  pred_idx;
    logic        pred_inv;
    logic        pred_en;
    vliw_op_e    op;
  } vliw_slot_t;

  // predicate bits seen by the action slots
  localparam int unsigned PRED_HIT = 0;
  localparam int unsigned PRED_GATEWAY = 1;
  localparam int unsigned PRED_SALU0 = 2;
  localparam int unsigned PRED_SALU1 = 3;

  // deparser registers
  localparam logic [11:0] DREG_EMIT = 12'h000;
  localparam int unsigned EMIT_ENTRIES = 128;

  typedef struct packed {
    logic      enable;
    cont_idx_t cond;
    cont_idx_t cont;
  } emit_entry_t;

  // digest registers
  localparam logic [11:0] GREG_FIELD = 12'h000;
  localparam logic [11:0] GREG_RATE = 12'h200;
  localparam logic [11:0] GREG_BURST = 12'h204;
  localparam logic [11:0] GREG_SENT = 12'h208;
  localparam logic [11:0] GREG_DROP_TOKEN = 12'h20C;
  localparam logic [11:0] GREG_DROP_FULL = 12'h210;
  localparam int unsigned DIGEST_TYPES = 8;
  localparam int unsigned DIGEST_FIELDS = 16;
  localparam int unsigned DIGEST_HDR_BYTES = 16;
  localparam int unsigned DIGEST_MAX_BYTES = DIGEST_HDR_BYTES + DIGEST_FIELDS * 4;
  localparam int unsigned DIGEST_FIFO_RECORDS = 16;
  localparam int unsigned TOKEN_ONE = 1 << 16;

  typedef struct packed {
    logic      enable;
    cont_idx_t cont;
  } digest_field_t;

endpackage
