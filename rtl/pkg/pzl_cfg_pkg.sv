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
  localparam logic [11:0] REG_CMD = 12'h100;
  localparam logic [11:0] REG_CMD_ADDR = 12'h104;
  localparam logic [11:0] REG_CMD_STATUS = 12'h108;
  localparam logic [11:0] REG_STAGING = 12'h200;

  localparam logic [31:0] ID_VALUE = 32'h505A_4C01;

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
  localparam int unsigned ERR_BITS = 6;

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
    logic      enable;
    cont_idx_t cont;
    logic [7:0] offset;
  } extract_t;

  typedef struct packed {
    logic                            valid;
    logic [PARSER_STATE_W-1:0]       state_value;
    logic [PARSER_STATE_W-1:0]       state_mask;
    logic [LOOKAHEAD_W-1:0]          la_value;
    logic [LOOKAHEAD_W-1:0]          la_mask;
    logic [PARSER_STATE_W-1:0]       next_state;
    logic [7:0]                      advance;
    logic [7:0]                      next_la_off;
    logic                            done;
    extract_t [PARSER_EXTRACTS-1:0]  extract;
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
  localparam logic [11:0] SREG_EXACT_KEY_SEL = 12'h040;
  localparam logic [11:0] SREG_BANKED_END = 12'h800;
  localparam logic [11:0] SREG_DEPENDENCY = 12'h800;
  localparam logic [11:0] SREG_STATUS = 12'h804;

  typedef enum logic [1:0] {
    MATCH_EXACT         = 2'd0,
    MATCH_TERNARY       = 2'd1,
    MATCH_EXACT_TERNARY = 2'd2,
    MATCH_KEYLESS       = 2'd3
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

  typedef struct packed {
    logic                            enable;
    match_kind_e                     kind;
    logic [4:0]                      key_len;
    logic [3:0]                      hit_next;
    logic [3:0]                      miss_next;
    logic [ACTION_ID_W-1:0]          miss_action;
    logic [AD_ADDR_W-1:0]            miss_ad_addr;
    logic [RES_IDX_W-1:0]            miss_res_idx;
    logic [31:0]                     seed0;
    logic [31:0]                     seed1;
    logic [EXACT_ROW_W-1:0]          row_mask0;
    logic [EXACT_ROW_W-1:0]          row_base0;
    logic [EXACT_ROW_W-1:0]          row_mask1;
    logic [EXACT_ROW_W-1:0]          row_base1;
    logic [EXACT_KEY_BYTES-1:0][PHV_BYTE_IDX_W-1:0] key_sel;
  } stage_cfg_t;

  // action data and instructions
  localparam int unsigned AD_ROWS = 4096;
  localparam int unsigned AD_W = 256;
  localparam int unsigned NUM_ACTIONS = 32;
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
