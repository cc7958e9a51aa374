package pzl_model_pkg;

  import pzl_pkg::*;
  import pzl_phv_pkg::*;
  import pzl_cfg_pkg::*;
  import pzl_model_stage_pkg::*;

  typedef struct {
    bit [HDR_BITS-1:0]  data;
    bit [HDR_LEN_W-1:0] byte_count;
    bit [PORT_W-1:0]    port;
    bit [PKT_LEN_W-1:0] pkt_len;
    bit [TS_W-1:0]      timestamp;
    // fields from the TM, read by the egress admission only
    bit [META_BITS-1:0] meta;
    bit [QUEUE_W-1:0]   queue;
    bit [1:0]           copy;
    bit [RID_W-1:0]     rid;
    bit [QDEPTH_W-1:0]  enq_depth;
    bit [QDEPTH_W-1:0]  deq_depth;
    bit [TS_W-1:0]      enq_timestamp;
  } hdr_in_t;

  typedef struct {
    bit [HDR_BITS-1:0]  hdr;
    bit [HDR_LEN_W-1:0] hdr_len;
    bit [META_BITS-1:0] meta;
  } tm_out_t;

  typedef struct {
    bit           valid;
    byte unsigned bytes[$];
  } digest_rec_t;

  typedef struct {
    bit [PHV_BITS-1:0] data;
    bit [NUM_CONT-1:0] valid;
  } model_phv_t;

  // selector lookup of one packet; slot and way name the bucket taken, and outside is set
  // when a usable primary of the way-0 row lies outside the packet's group
  typedef struct {
    bit                 desc_valid;
    bit [31:0]          desc;
    bit [SEL_IDX_W-1:0] index;
    sel_choice_e        choice;
    int unsigned        slot;
    int unsigned        way;
    sel_bucket_t        bucket;
    bit                 outside;
  } sel_result_t;

  typedef struct {
    bit                   ran;
    bit                   skipped;
    bit                   hit;
    bit                   exact_hit;
    bit                   tern_hit;
    int                   tern_index;
    bit                   tern_outside;
    bit                   selector;
    sel_result_t          sel;
    bit [ACTION_ID_W-1:0] action;
    bit [AD_ADDR_W-1:0]   ad_addr;
    bit [RES_IDX_W-1:0]   res_idx;
    bit [NUM_PRED-1:0]    pred;
    bit [3:0]             next_table;
    bit [NUM_SALU-1:0]    salu_out;
    bit [63:0]            salu_value[NUM_SALU];
    bit                   metered;
    bit [1:0]             color;
  } match_res_t;

  // phv is the parser output, then the output PHV of the last stage done; accept is the
  // clock that accepted the header, -1 when unknown
  typedef struct {
    model_phv_t          phv;
    bit [3:0]            next_table;
    bit [NUM_STAGES-1:0] bank;
    longint              accept;
    model_phv_t          match_phv[NUM_STAGES];
    model_phv_t          action_phv[NUM_STAGES];
    model_phv_t          out_phv[NUM_STAGES];
    match_res_t          result[NUM_STAGES];
  } pkt_ctx_t;

  // a LIVE word that packets see from clock from on
  typedef struct {
    longint from;
    int unsigned  word;
    bit [31:0]    value;
  } live_change_t;

  typedef enum int {
    REG_NONE,
    REG_RW,
    REG_RO,
    REG_WO,
    REG_W1C
  } reg_access_e;

  localparam int unsigned STAGE_REG_WORDS = SREG_BANKED_END / 4;
  localparam int unsigned INSTR_CHUNKS = VLIW_CHUNKS;
  localparam int unsigned EXACT_TABLE_ADDRS = EXACT_WAYS * EXACT_ROWS;
  localparam int unsigned STASH_ADDRS = 2 * STASH_ENTRIES;
  localparam int unsigned INSTR_ADDRS = NUM_ACTIONS * 16;
  localparam int unsigned DIGEST_FIELD_SPAN = 12'h040;
  localparam int unsigned GW_CMP_SPAN = 12'h010;
  localparam int unsigned SALU_SPAN = 12'h040;
  localparam int unsigned SALU_INSTR_SPAN = 12'h010;

  // tables with per-row state, indexed from TBL_SALU0
  localparam int unsigned STATE_TABLES = 4;

  // error handling of the global block
  typedef enum int unsigned {
    ESRC_REFUSED     = 0,
    ESRC_UNCLAIMED   = 1,
    ESRC_CREDIT_OVF  = 2,
    ESRC_BAD_HDR     = 3,
    ESRC_DIGEST_DROP = 4,
    ESRC_BAD_CMD     = 5,
    ESRC_BAD_ACCESS  = 6
  } err_source_e;

  localparam int unsigned ERR_SOURCES = 7;
  localparam bit [11:0] EREG_UNCLAIMED = 12'h028;
  localparam bit [11:0] EREG_CREDIT_OVF = 12'h02C;
  localparam bit [11:0] EREG_BAD_HDR = 12'h030;
  localparam bit [11:0] EREG_BAD_CMD = 12'h034;
  localparam bit [11:0] EREG_BAD_ACCESS = 12'h038;
  localparam bit [11:0] EREG_CLEAR = 12'h03C;
  localparam int unsigned ERR_COUNT_MAX = 65535;
  localparam int unsigned CREDITS_MAX = 4095;

  // counter register of an error source, 0 for the digest drops counted in the digest unit
  function automatic bit [11:0] err_counter_offset(err_source_e source);
    case (source)
      ESRC_REFUSED: return REG_REFUSED;
      ESRC_UNCLAIMED: return EREG_UNCLAIMED;
      ESRC_CREDIT_OVF: return EREG_CREDIT_OVF;
      ESRC_BAD_HDR: return EREG_BAD_HDR;
      ESRC_BAD_CMD: return EREG_BAD_CMD;
      ESRC_BAD_ACCESS: return EREG_BAD_ACCESS;
      default: return 12'h000;
    endcase
  endfunction

  // container access

  function automatic int unsigned cont_width(int unsigned idx);
    if (idx >= NUM_CONT) return 32;
    return 8 * cont_bytes(cont_idx_t'(idx));
  endfunction

  function automatic bit [31:0] cont_get(model_phv_t phv, int unsigned idx);
    bit [31:0] value;
    int unsigned base;
    value = '0;
    if (idx >= NUM_CONT) return value;
    base = cont_byte_base(cont_idx_t'(idx));
    for (int unsigned b = 0; b < cont_bytes(cont_idx_t'(idx)); b++) begin
      value[8*b+:8] = phv.data[8*(base+b)+:8];
    end
    return value;
  endfunction

  function automatic void cont_set(inout model_phv_t phv, input int unsigned idx,
                                   input bit [31:0] value);
    int unsigned base;
    if (idx >= NUM_CONT) return;
    base = cont_byte_base(cont_idx_t'(idx));
    for (int unsigned b = 0; b < cont_bytes(cont_idx_t'(idx)); b++) begin
      phv.data[8*(base+b)+:8] = value[8*b+:8];
    end
    phv.valid[idx] = 1'b1;
  endfunction

  function automatic bit cont_valid(model_phv_t phv, int unsigned idx);
    if (idx >= NUM_CONT) return 1'b0;
    return phv.valid[idx];
  endfunction

  // container bytes in network order, most significant first
  function automatic void cont_push_bytes(model_phv_t phv, int unsigned idx,
                                          inout byte unsigned bytes[$]);
    bit [31:0] value;
    int unsigned width;
    if (idx >= NUM_CONT) return;
    value = cont_get(phv, idx);
    width = cont_width(idx) / 8;
    for (int b = int'(width) - 1; b >= 0; b--) bytes.push_back(value[8*b+:8]);
  endfunction

  // exact-match hash

  function automatic bit [31:0] hash_crc32(bit [EXACT_KEY_W-1:0] data, bit [31:0] poly);
    bit [31:0] crc;
    bit feedback;
    crc = '0;
    for (int i = EXACT_KEY_W - 1; i >= 0; i--) begin
      feedback = crc[31] ^ data[i];
      crc = {crc[30:0], 1'b0} ^ (feedback ? poly : 32'h0);
    end
    return crc;
  endfunction

  function automatic bit [EXACT_ROW_W-1:0] hash_row(int way, bit [EXACT_KEY_W-1:0] key,
                                                    bit [31:0] seed, bit [EXACT_ROW_W-1:0] mask,
                                                    bit [EXACT_ROW_W-1:0] base);
    bit [31:0] crc;
    crc = hash_crc32(key ^ {4{seed}}, (way == 0) ? HASH_POLY0 : HASH_POLY1);
    return (crc[EXACT_ROW_W-1:0] & mask) | base;
  endfunction

  // selector

  // 14-bit window of the chosen way's CRC, a window above 18 taken as 18
  function automatic bit [SEL_IDX_W-1:0] sel_hash(bit [EXACT_KEY_W-1:0] key, bit crc_way,
                                                  bit [31:0] seed, bit [SEL_WINDOW_W-1:0] window);
    bit [31:0] crc;
    int unsigned low;
    crc = hash_crc32(key ^ {4{seed}}, crc_way ? HASH_POLY1 : HASH_POLY0);
    low = (window > SEL_WINDOW_MAX) ? SEL_WINDOW_MAX : window;
    return crc[low+:SEL_IDX_W];
  endfunction

  function automatic int unsigned sel_size(bit [31:0] desc);
    int unsigned size;
    size = desc[SEL_DESC_SIZE_LSB+:SEL_SIZE_W];
    return (size > SEL_SIZE_MAX) ? SEL_SIZE_MAX : size;
  endfunction

  function automatic bit [SEL_IDX_W-1:0] sel_group_mask(bit [31:0] desc);
    return SEL_IDX_W'((1 << sel_size(desc)) - 1);
  endfunction

  function automatic bit [SEL_IDX_W-1:0] sel_index(bit [31:0] desc, bit [SEL_IDX_W-1:0] hash);
    bit [SEL_IDX_W-1:0] mask;
    mask = sel_group_mask(desc);
    return (desc[SEL_IDX_W-1:0] & ~mask) | (hash & mask);
  endfunction

  // slot of the packet's way-0 row that belongs to its group
  function automatic bit sel_group_slot(bit [31:0] desc, bit [SEL_IDX_W-1:0] index,
                                        int unsigned slot);
    bit [SEL_SLOT_W-1:0] mask;
    mask = SEL_SLOT_W'(sel_group_mask(desc));
    return (SEL_SLOT_W'(slot) & ~mask) == (index[SEL_SLOT_W-1:0] & ~mask);
  endfunction

  function automatic sel_bucket_t sel_row_bucket(bit [EXACT_RAM_W-1:0] row, int unsigned slot);
    return sel_bucket_t'(row[SEL_BUCKET_W*slot+:SEL_BUCKET_W]);
  endfunction

  function automatic bit sel_usable(sel_bucket_t bucket, bit [LIVE_BITS-1:0] live);
    return bucket.valid && live[bucket.live_idx];
  endfunction

  // vliw alu

  function automatic bit [31:0] width_mask(int unsigned width);
    return (width >= 32) ? 32'hFFFF_FFFF : ((32'h1 << width) - 1);
  endfunction

  function automatic bit [31:0] rotate_left(bit [31:0] value, int unsigned amount,
                                            int unsigned width);
    bit [31:0] mask;
    mask = width_mask(width);
    value &= mask;
    if (amount == 0) return value;
    return ((value << amount) | (value >> (width - amount))) & mask;
  endfunction

  function automatic bit [31:0] deposit_mask(bit [15:0] imm, int unsigned width);
    bit [31:0] mask;
    int unsigned low;
    int unsigned high;
    mask = '0;
    low  = imm[9:5];
    high = imm[14:10];
    for (int unsigned i = low; i <= high; i++) begin
      if (i < width) mask[i] = 1'b1;
    end
    return mask;
  endfunction

  function automatic bit [31:0] vliw_alu(bit [3:0] op, int unsigned width, bit [31:0] a,
                                         bit [31:0] b, bit [31:0] dst, bit [15:0] imm);
    bit [31:0] mask;
    bit [32:0] sum;
    bit [31:0] result;
    mask = width_mask(width);
    a &= mask;
    b &= mask;
    dst &= mask;
    case (op)
      VOP_SET:  result = b;
      VOP_COPY: result = a;
      VOP_ADD:  result = a + b;
      VOP_SUB:  result = a - b;
      VOP_SADD: begin
        sum = {1'b0, a} + {1'b0, b};
        result = (sum > {1'b0, mask}) ? mask : sum[31:0];
      end
      VOP_MIN:  result = (a < b) ? a : b;
      VOP_MAX:  result = (a > b) ? a : b;
      VOP_AND:  result = a & b;
      VOP_OR:   result = a | b;
      VOP_XOR:  result = a ^ b;
      VOP_NOT:  result = ~a;
      VOP_SHL:  result = (b >= width) ? 32'h0 : (a << b);
      VOP_SHR:  result = (b >= width) ? 32'h0 : (a >> b);
      VOP_DEPOSIT: begin
        result = (rotate_left(a, int'(imm[4:0]) % width, width) & deposit_mask(imm, width)) |
            (dst & ~deposit_mask(imm, width));
      end
      default:  result = dst;
    endcase
    return result & mask;
  endfunction

  // operand b from the action-data word
  function automatic bit [31:0] action_field(bit [AD_W-1:0] ad, int unsigned width,
                                             int unsigned field);
    int unsigned index;
    index = field % (AD_W / width);
    return (ad >> (width * index)) & width_mask(width);
  endfunction

  class pzl_model;

    // the block modelled, kept across resets
    direction_e direction;

    // global registers
    bit ctrl_enable;
    bit ctrl_deep;
    bit [3:0] ctrl_first_table;
    bit [ERR_SOURCES-1:0] irq_en;
    bit [11:0] cmd_reg;
    bit [15:0] cmd_addr;
    bit [31:0] staging[STAGING_WORDS];

    // parser
    bit [15:0] parser_cfg;
    bit [31:0] pstaging[PARSER_ENTRY_WORDS];
    bit [31:0] parser_entry[PARSER_ENTRIES][PARSER_ENTRY_WORDS];

    // stages
    bit [31:0] stage_reg[NUM_STAGES][2][STAGE_REG_WORDS];
    bit [1:0] dependency[NUM_STAGES];
    bit active[NUM_STAGES];
    bit [EXACT_RAM_W-1:0] exact_ram[NUM_STAGES][EXACT_WAYS][EXACT_ROWS];
    bit [EXACT_ENTRY_W-1:0] stash_reg[NUM_STAGES][2][STASH_ENTRIES];
    bit [AD_W-1:0] ad_ram[NUM_STAGES][AD_ROWS];
    bit [VLIW_SLOT_W-1:0] instr_ram[NUM_STAGES][NUM_ACTIONS][NUM_CONT];
    bit [TERN_W-1:0] tern_value[NUM_STAGES][TERN_ENTRIES];
    bit [TERN_W-1:0] tern_mask[NUM_STAGES][TERN_ENTRIES];
    bit [31:0] tern_fields[NUM_STAGES][TERN_ENTRIES];
    bit [4:0] tern_next[NUM_STAGES][TERN_ENTRIES];
    bit [SALU_ROW_W-1:0] salu_ram[NUM_STAGES][NUM_SALU][SALU_ROWS];
    bit [COUNTER_ROW_W-1:0] counter_ram[NUM_STAGES][COUNTER_ROWS];
    bit [METER_ROW_W-1:0] meter_ram[NUM_STAGES][METER_ROWS];
    bit touched[NUM_STAGES][STATE_TABLES][int unsigned];

    // LIVE as written, the words that packets read, and writes that packets have not reached
    bit [31:0] live_reg[NUM_STAGES][LIVE_WORDS];
    bit [31:0] live_seen[NUM_STAGES][LIVE_WORDS];
    live_change_t live_q[NUM_STAGES][$];
    // clock in which the last selector lookup of each stage read LIVE, -1 for none known
    longint live_read_last[NUM_STAGES];

    // deparser and digest
    bit [31:0] emit_reg[EMIT_ENTRIES];
    bit [31:0] digest_field[DIGEST_TYPES][DIGEST_FIELDS];
    bit [23:0] digest_rate;
    bit [15:0] digest_burst;

    // ingress state
    bit [TS_W-1:0] meter_time;
    bit meter_time_set;
    int credits;

    // error status and counters
    bit [ERR_SOURCES-1:0] err_status;
    int unsigned err_count[ERR_SOURCES];

    // statistics
    int unsigned packets;
    int unsigned bad_headers;
    int unsigned ctrl_slots;
    int unsigned unclaimed_slots;
    int unsigned digests;
    longint unsigned sel_tally[NUM_STAGES][4];
    longint unsigned sel_undescribed[NUM_STAGES];
    model_phv_t last_phv;
    match_res_t last_result[NUM_STAGES];
    pkt_ctx_t last_ctx;

    function new(direction_e block = DIR_INGRESS);
      direction = block;
      reset();
    endfunction

    function bit [31:0] id_value();
      return (direction == DIR_EGRESS) ? ID_EGRESS_VALUE : ID_VALUE;
    endfunction

    function void reset();
      ctrl_enable = 0;
      ctrl_deep = 0;
      ctrl_first_table = 0;
      irq_en = 0;
      cmd_reg = 0;
      cmd_addr = 0;
      foreach (staging[i]) staging[i] = 0;
      parser_cfg = 0;
      foreach (pstaging[i]) pstaging[i] = 0;
      foreach (parser_entry[i, j]) parser_entry[i][j] = 0;
      foreach (stage_reg[k, b, i]) stage_reg[k][b][i] = 0;
      foreach (dependency[k]) dependency[k] = 0;
      foreach (active[k]) active[k] = 0;
      foreach (exact_ram[k, w, r]) exact_ram[k][w][r] = 0;
      foreach (stash_reg[k, b, e]) stash_reg[k][b][e] = 0;
      foreach (ad_ram[k, r]) ad_ram[k][r] = 0;
      foreach (instr_ram[k, a, s]) instr_ram[k][a][s] = 0;
      foreach (tern_value[k, e]) begin
        tern_value[k][e]  = 0;
        tern_mask[k][e]   = 0;
        tern_fields[k][e] = 0;
        tern_next[k][e]   = 0;
      end
      foreach (salu_ram[k, s, r]) salu_ram[k][s][r] = 0;
      foreach (counter_ram[k, r]) counter_ram[k][r] = 0;
      foreach (meter_ram[k, r]) meter_ram[k][r] = 0;
      for (int k = 0; k < NUM_STAGES; k++) begin
        for (int t = 0; t < STATE_TABLES; t++) touched[k][t].delete();
        live_q[k].delete();
        live_read_last[k]  = -1;
        sel_undescribed[k] = 0;
      end
      foreach (live_reg[k, n]) begin
        live_reg[k][n]  = 0;
        live_seen[k][n] = 0;
      end
      foreach (sel_tally[k, c]) sel_tally[k][c] = 0;
      foreach (emit_reg[i]) emit_reg[i] = 0;
      foreach (digest_field[t, i]) digest_field[t][i] = 0;
      digest_rate = 24'd65536;
      digest_burst = 16'd16;
      meter_time = 0;
      meter_time_set = 0;
      credits = 0;
      err_status = 0;
      foreach (err_count[i]) err_count[i] = 0;
      packets = 0;
      bad_headers = 0;
      ctrl_slots = 0;
      unclaimed_slots = 0;
      digests = 0;
      last_phv = '{default: '0};
      foreach (last_result[k]) last_result[k] = '{default: '0};
      last_ctx = '{default: '0};
    endfunction

    // register decode

    function reg_access_e reg_access(bit [19:0] addr, output bit [31:0] mask);
      bit [11:0] offset;
      offset = {addr[11:2], 2'b00};
      mask   = 32'hFFFF_FFFF;
      if (addr[19:12] == 8'h00) begin
        case (offset)
          REG_ID: return REG_RO;
          REG_CTRL: begin
            mask = 32'h0000_00F3;
            return REG_RW;
          end
          REG_STATUS, REG_REFUSED, REG_CREDITS, REG_IN_FLIGHT, REG_PKT_IN, REG_PKT_OUT,
          REG_CMD_STATUS, EREG_UNCLAIMED, EREG_CREDIT_OVF, EREG_BAD_HDR, EREG_BAD_CMD,
          EREG_BAD_ACCESS:
          return REG_RO;
          REG_ERR_STATUS: begin
            mask = 32'h0000_007F;
            return REG_W1C;
          end
          REG_IRQ_EN: begin
            mask = 32'h0000_007F;
            return REG_RW;
          end
          EREG_CLEAR: begin
            mask = 32'h0000_007F;
            return REG_WO;
          end
          REG_CMD: begin
            mask = 32'h0000_0FF7;
            return REG_RW;
          end
          REG_CMD_ADDR: begin
            mask = 32'h0000_FFFF;
            return REG_RW;
          end
          default: begin
            if (offset >= REG_STAGING && offset < REG_STAGING + 4 * STAGING_WORDS) return REG_RW;
            return REG_NONE;
          end
        endcase
      end
      if (addr[19:12] == PARSER_BASE[19:12]) begin
        if (offset == PREG_CFG) begin
          mask = 32'h0000_FFFF;
          return REG_RW;
        end
        if (offset >= PREG_STAGING && offset < PREG_STAGING + 4 * PARSER_ENTRY_WORDS) begin
          mask = pstaging_mask((offset - PREG_STAGING) / 4);
          return REG_RW;
        end
        if (offset == PREG_COMMIT || offset == PREG_LOAD) begin
          mask = 32'h0000_00FF;
          return REG_WO;
        end
        return REG_NONE;
      end
      if (addr[19:12] >= STAGE_BASE[19:12] && addr[19:12] < STAGE_BASE[19:12] + NUM_STAGES) begin
        if (offset < SREG_BANKED_END) begin
          mask = stage_reg_mask(offset);
          return (mask == 0) ? REG_NONE : REG_RW;
        end
        if (offset == SREG_DEPENDENCY) begin
          mask = 32'h0000_0003;
          return REG_RW;
        end
        if (offset == SREG_STATUS) return REG_RO;
        if (offset >= SREG_LIVE && offset < SREG_LIVE + 4 * LIVE_WORDS) return REG_RW;
        return REG_NONE;
      end
      if (addr[19:12] == DEPARSER_BASE[19:12]) begin
        if (offset < DREG_EMIT + 4 * EMIT_ENTRIES) begin
          mask = 32'h8000_FFFF;
          return REG_RW;
        end
        return REG_NONE;
      end
      if (addr[19:12] == DIGEST_BASE[19:12]) begin
        if (offset < GREG_FIELD + DIGEST_FIELD_SPAN * DIGEST_TYPES) begin
          mask = 32'h8000_00FF;
          return REG_RW;
        end
        case (offset)
          GREG_RATE: begin
            mask = 32'h00FF_FFFF;
            return REG_RW;
          end
          GREG_BURST: begin
            mask = 32'h0000_FFFF;
            return REG_RW;
          end
          GREG_SENT, GREG_DROP_TOKEN, GREG_DROP_FULL: return REG_RO;
          default: return REG_NONE;
        endcase
      end
      return REG_NONE;
    endfunction

    function bit [31:0] pstaging_mask(int unsigned word);
      case (word)
        0, 1: return 32'hFFFF_FFFF;
        2: return 32'h8000_FFFF;
        3: return 32'h01FF_FFFF;
        default: return 32'h8000_FFFF;
      endcase
    endfunction

    function bit [31:0] stage_reg_mask(bit [11:0] offset);
      if (offset >= SREG_EXACT_KEY_SEL && offset < SREG_EXACT_KEY_SEL + 4 * EXACT_KEY_BYTES)
        return 32'h0000_01FF;
      if (offset >= SREG_TERN_KEY_SEL && offset < SREG_TERN_KEY_SEL + 4 * TERN_KEY_BYTES)
        return 32'h0000_01FF;
      if (offset >= SREG_GW_CMP && offset < SREG_GW_CMP + GW_CMP_SPAN * GW_CMPS) begin
        case (offset % GW_CMP_SPAN)
          0: return 32'h000F_FFFF;
          4, 8: return 32'hFFFF_FFFF;
          default: return 32'h0;
        endcase
      end
      if (offset >= SREG_ACTION_MAP && offset < SREG_ACTION_MAP + NUM_ACTIONS) return 32'hFFFF_FFFF;
      if (offset >= SREG_SALU && offset < SREG_SALU + SALU_SPAN * NUM_SALU)
        return ((offset % SALU_INSTR_SPAN) == 12) ? 32'h0000_FFFF : 32'hFFFF_FFFF;
      case (offset)
        SREG_TABLE_CTRL: return 32'h0000_000F;
        SREG_EXACT_KEY: return 32'h0000_001F;
        SREG_NEXT_TABLE: return 32'h0000_00FF;
        SREG_MISS_ACTION: return 32'h000F_FF1F;
        SREG_MISS_RESOURCE: return 32'h0000_3FFF;
        SREG_HASH_SEED0, SREG_HASH_SEED1: return 32'hFFFF_FFFF;
        SREG_WAY0_ROWS, SREG_WAY1_ROWS: return 32'h07FF_07FF;
        SREG_TERN_KEY: return 32'h0000_003F;
        SREG_TERN_RANGE: return 32'h0000_FFFF;
        SREG_SELECT: return 32'h001F_01FF;
        SREG_GW_CTRL: return 32'h0000_00F1;
        SREG_GW_TABLE: return 32'hFFFF_FFFF;
        default: return 32'h0;
      endcase
    endfunction

    // expected answer of a register access: OKAY or SLVERR, ignoring refusals and holds
    function bit reg_okay(bit [19:0] addr, bit write, bit [3:0] wstrb = 4'hF);
      bit [31:0] mask;
      reg_access_e access;
      access = reg_access(addr, mask);
      if (write)
        return wstrb == 4'hF && (access == REG_RW || access == REG_WO || access == REG_W1C);
      return access != REG_NONE;
    endfunction

    // whether reg_read gives the value the block must return
    function bit reg_predictable(bit [19:0] addr);
      bit [31:0] mask;
      reg_access_e access;
      access = reg_access(addr, mask);
      if (access == REG_RW) return 1;
      if (access == REG_RO) begin
        if (addr[19:12] == 8'h00) return {addr[11:2], 2'b00} == REG_ID;
        if (addr[19:12] >= STAGE_BASE[19:12] && addr[19:12] < STAGE_BASE[19:12] + NUM_STAGES)
          return {addr[11:2], 2'b00} == SREG_STATUS;
      end
      return 0;
    endfunction

    function void reg_write(bit [19:0] addr, bit [31:0] data);
      bit [31:0] mask;
      bit [11:0] offset;
      int unsigned stage;
      reg_access_e access;
      access = reg_access(addr, mask);
      offset = {addr[11:2], 2'b00};
      data &= mask;
      if (access != REG_RW && access != REG_WO && access != REG_W1C) return;
      if (addr[19:12] == 8'h00) begin
        case (offset)
          REG_CTRL: begin
            ctrl_enable = data[CTRL_ENABLE_BIT];
            ctrl_deep = data[CTRL_DEEP_BIT];
            ctrl_first_table = data[CTRL_FIRST_TABLE_LSB+:4];
          end
          REG_IRQ_EN: irq_en = data[ERR_SOURCES-1:0];
          REG_ERR_STATUS: err_status &= ~data[ERR_SOURCES-1:0];
          EREG_CLEAR: begin
            for (int i = 0; i < ERR_SOURCES; i++) begin
              if (data[i]) err_count[i] = 0;
            end
          end
          REG_CMD: cmd_reg = data[11:0];
          REG_CMD_ADDR: cmd_addr = data[15:0];
          default: staging[(offset-REG_STAGING)/4] = data;
        endcase
      end else if (addr[19:12] == PARSER_BASE[19:12]) begin
        if (offset == PREG_CFG) parser_cfg = data[15:0];
        else if (offset == PREG_COMMIT) parser_entry[data[7:0]] = pstaging;
        else if (offset == PREG_LOAD) pstaging = parser_entry[data[7:0]];
        else pstaging[(offset-PREG_STAGING)/4] = data;
      end else if (addr[19:12] == DEPARSER_BASE[19:12]) begin
        emit_reg[offset/4] = data;
      end else if (addr[19:12] == DIGEST_BASE[19:12]) begin
        if (offset == GREG_RATE) digest_rate = data[23:0];
        else if (offset == GREG_BURST) digest_burst = data[15:0];
        else digest_field[offset/DIGEST_FIELD_SPAN][(offset%DIGEST_FIELD_SPAN)/4] = data;
      end else begin
        stage = addr[19:12] - STAGE_BASE[19:12];
        if (offset == SREG_DEPENDENCY) dependency[stage] = data[1:0];
        else if (offset >= SREG_LIVE) live_set(stage, (offset - SREG_LIVE) / 4, data);
        else stage_reg[stage][!active[stage]][offset/4] = data;
      end
    endfunction

    function bit [31:0] reg_read(bit [19:0] addr);
      bit [31:0] mask;
      bit [11:0] offset;
      int unsigned stage;
      reg_access_e access;
      access = reg_access(addr, mask);
      offset = {addr[11:2], 2'b00};
      if (addr[19:12] == 8'h00) begin
        case (offset)
          REG_ID: return id_value();
          REG_CTRL: return {24'h0, ctrl_first_table, 2'b00, ctrl_deep, ctrl_enable};
          REG_IRQ_EN: return 32'(irq_en);
          REG_ERR_STATUS: return 32'(err_status);
          REG_REFUSED: return err_count[ESRC_REFUSED];
          REG_CREDITS: return 32'(credits);
          EREG_UNCLAIMED: return err_count[ESRC_UNCLAIMED];
          EREG_CREDIT_OVF: return err_count[ESRC_CREDIT_OVF];
          EREG_BAD_HDR: return err_count[ESRC_BAD_HDR];
          EREG_BAD_CMD: return err_count[ESRC_BAD_CMD];
          EREG_BAD_ACCESS: return err_count[ESRC_BAD_ACCESS];
          REG_CMD: return {20'h0, cmd_reg};
          REG_CMD_ADDR: return {16'h0, cmd_addr};
          default: begin
            if (access == REG_RW) return staging[(offset-REG_STAGING)/4];
            return 0;
          end
        endcase
      end
      if (access != REG_RW && access != REG_RO) return 0;
      if (addr[19:12] == PARSER_BASE[19:12]) begin
        if (offset == PREG_CFG) return {16'h0, parser_cfg};
        return pstaging[(offset-PREG_STAGING)/4];
      end
      if (addr[19:12] == DEPARSER_BASE[19:12]) return emit_reg[offset/4];
      if (addr[19:12] == DIGEST_BASE[19:12]) begin
        if (offset == GREG_RATE) return {8'h0, digest_rate};
        if (offset == GREG_BURST) return {16'h0, digest_burst};
        if (access == REG_RW)
          return digest_field[offset/DIGEST_FIELD_SPAN][(offset%DIGEST_FIELD_SPAN)/4];
        return 0;
      end
      stage = addr[19:12] - STAGE_BASE[19:12];
      if (offset == SREG_DEPENDENCY) return {30'h0, dependency[stage]};
      if (offset == SREG_STATUS) return {31'h0, active[stage]};
      if (offset >= SREG_LIVE) return live_reg[stage][(offset-SREG_LIVE)/4];
      if (offset == SREG_TERN_RANGE) return tern_range_read(stage, !active[stage]);
      return stage_reg[stage][!active[stage]][offset/4];
    endfunction

    // clipped follows the first, count and key length of the same bank
    function bit [31:0] tern_range_read(int unsigned stage, bit bank);
      bit [31:0] word;
      int unsigned start;
      int unsigned stop;
      bit clipped;
      word = stage_reg[stage][bank][SREG_TERN_RANGE/4];
      tern_region(stage_reg[stage][bank][SREG_TERN_KEY/4][5:0], word[7:0], word[15:8], start, stop,
                  clipped);
      word[TERN_RANGE_CLIPPED_BIT] = clipped;
      return word;
    endfunction

    // liveness

    // a write that every packet modelled from now on sees
    function void live_set(int unsigned stage, int unsigned word, bit [31:0] value);
      live_reg[stage][word]  = value;
      live_seen[stage][word] = value;
      for (int i = live_q[stage].size() - 1; i >= 0; i--) begin
        if (live_q[stage][i].word == word) live_q[stage].delete(i);
      end
    endfunction

    // A ring write whose response is first valid in clock response. Stage k holds the new
    // word from clock response - 14 + k, so a packet that reads LIVE in that clock or later
    // sees it.
    function void live_write(bit [19:0] addr, bit [31:0] data, longint response);
      live_change_t change;
      int unsigned stage;
      bit [11:0] offset;
      stage  = addr[19:12] - STAGE_BASE[19:12];
      offset = {addr[11:2], 2'b00};
      if (stage >= NUM_STAGES || offset < SREG_LIVE || offset >= SREG_LIVE + 4 * LIVE_WORDS) begin
        reg_write(addr, data);
        return;
      end
      change.from = response - 14 + longint'(stage);
      change.word = (offset - SREG_LIVE) / 4;
      change.value = data;
      live_reg[stage][change.word] = data;
      live_q[stage].push_back(change);
    endfunction

    // clock in which a header accepted in clock accept reads LIVE of a stage
    function longint live_clock(int unsigned stage, longint accept);
      longint clock;
      clock = accept + (ctrl_deep ? LAT_PARSER_DEEP : LAT_PARSER_SHALLOW) + 6;
      for (int k = 1; k <= int'(stage); k++) clock += dependency_clocks(dependency[k]);
      return clock;
    endfunction

    // the vector as a packet reads it in clock, every write if the clock is unknown
    function bit [LIVE_BITS-1:0] live_vector(int unsigned stage, longint clock = -1);
      bit [LIVE_BITS-1:0] vector;
      while (live_q[stage].size() != 0 && (clock < 0 || live_q[stage][0].from <= clock)) begin
        live_seen[stage][live_q[stage][0].word] = live_q[stage][0].value;
        void'(live_q[stage].pop_front());
      end
      for (int n = 0; n < LIVE_WORDS; n++) vector[32*n+:32] = live_seen[stage][n];
      return vector;
    endfunction

    function bit live_bit(int unsigned stage, int unsigned index);
      return live_reg[stage][index/32][index%32];
    endfunction

    // errors: the status bit, and the counter saturating, except for digest drops
    function void raise_error(err_source_e source);
      err_status[source] = 1;
      if (source != ESRC_DIGEST_DROP && err_count[source] < ERR_COUNT_MAX) err_count[source]++;
    endfunction

    function bit irq();
      return (err_status & irq_en) != 0;
    endfunction

    // credits at one clock edge; a credit taken by a header in the same edge is never dropped
    function void credit_edge(bit accepted, bit returned);
      int held;
      held = credits - int'(accepted) + int'(returned);
      if (held < 0) held = 0;
      if (held > CREDITS_MAX) begin
        held = CREDITS_MAX;
        raise_error(ESRC_CREDIT_OVF);
      end
      credits = held;
    endfunction

    // banked configuration

    function stage_cfg_t stage_cfg(int unsigned stage, bit bank);
      stage_cfg_t cfg;
      bit [31:0] word;
      cfg = '0;
      word = stage_reg[stage][bank][SREG_TABLE_CTRL/4];
      cfg.enable = word[0];
      cfg.kind = match_kind_e'(word[MATCH_KIND_W:1]);
      cfg.key_len = stage_reg[stage][bank][SREG_EXACT_KEY/4][4:0];
      word = stage_reg[stage][bank][SREG_NEXT_TABLE/4];
      cfg.hit_next = word[3:0];
      cfg.miss_next = word[7:4];
      word = stage_reg[stage][bank][SREG_MISS_ACTION/4];
      cfg.miss_action = word[4:0];
      cfg.miss_ad_addr = word[19:8];
      cfg.miss_res_idx = stage_reg[stage][bank][SREG_MISS_RESOURCE/4][13:0];
      cfg.seed0 = stage_reg[stage][bank][SREG_HASH_SEED0/4];
      cfg.seed1 = stage_reg[stage][bank][SREG_HASH_SEED1/4];
      word = stage_reg[stage][bank][SREG_WAY0_ROWS/4];
      cfg.row_mask0 = word[10:0];
      cfg.row_base0 = word[26:16];
      word = stage_reg[stage][bank][SREG_WAY1_ROWS/4];
      cfg.row_mask1 = word[10:0];
      cfg.row_base1 = word[26:16];
      for (int j = 0; j < EXACT_KEY_BYTES; j++) begin
        cfg.key_sel[j] = stage_reg[stage][bank][SREG_EXACT_KEY_SEL/4+j][8:0];
      end
      cfg.tern_len = stage_reg[stage][bank][SREG_TERN_KEY/4][5:0];
      word = stage_reg[stage][bank][SREG_TERN_RANGE/4];
      cfg.tern_first = word[7:0];
      cfg.tern_count = word[15:8];
      word = stage_reg[stage][bank][SREG_SELECT/4];
      cfg.sel_desc = word[7:0];
      cfg.sel_crc = word[8];
      cfg.sel_window = word[20:16];
      for (int j = 0; j < TERN_KEY_BYTES; j++) begin
        cfg.tern_sel[j] = stage_reg[stage][bank][SREG_TERN_KEY_SEL/4+j][8:0];
      end

      // gateway
      word = stage_reg[stage][bank][SREG_GW_CTRL/4];
      cfg.gw.enable = word[0];
      cfg.gw.skip_next = word[7:4];
      cfg.gw.table_bits = stage_reg[stage][bank][SREG_GW_TABLE/4];
      for (int c = 0; c < GW_CMPS; c++) begin
        word = stage_reg[stage][bank][(SREG_GW_CMP+GW_CMP_SPAN*c)/4];
        cfg.gw.cmp[c].a_sel = word[7:0];
        cfg.gw.cmp[c].b_sel = word[15:8];
        cfg.gw.cmp[c].op = gw_op_e'(word[18:16]);
        cfg.gw.cmp[c].b_cont = word[19];
        cfg.gw.cmp[c].mask = stage_reg[stage][bank][(SREG_GW_CMP+GW_CMP_SPAN*c)/4+1];
        cfg.gw.cmp[c].constant = stage_reg[stage][bank][(SREG_GW_CMP+GW_CMP_SPAN*c)/4+2];
      end

      // action map and stateful instructions
      for (int a = 0; a < NUM_ACTIONS; a++) begin
        word = stage_reg[stage][bank][SREG_ACTION_MAP/4+a/4] >> (8 * (a % 4));
        cfg.action_map[a].salu0_instr = word[1:0];
        cfg.action_map[a].salu0_en = word[2];
        cfg.action_map[a].salu1_instr = word[4:3];
        cfg.action_map[a].salu1_en = word[5];
        cfg.action_map[a].counter = word[6];
        cfg.action_map[a].meter = word[7];
      end
      for (int u = 0; u < NUM_SALU; u++) begin
        for (int i = 0; i < SALU_INSTRS; i++) begin
          int unsigned base;
          base = (SREG_SALU + SALU_SPAN * u + SALU_INSTR_SPAN * i) / 4;
          cfg.salu[u][i] = salu_decode(
              stage_reg[stage][bank][base],
              stage_reg[stage][bank][base+1],
              stage_reg[stage][bank][base+2],
              stage_reg[stage][bank][base+3]
          );
        end
      end
      return cfg;
    endfunction

    function void flip(bit [NUM_STAGES-1:0] mask);
      for (int k = 0; k < NUM_STAGES; k++) begin
        if (mask[k]) active[k] = !active[k];
      end
    endfunction

    // control slots

    function void ctrl_slot(ctrl_t ctrl, bit [CTRL_DATA_BITS-1:0] data,
                            output bit [CTRL_DATA_BITS-1:0] rdata, output bit claimed);
      rdata   = '0;
      claimed = 0;
      ctrl_slots++;
      case (ctrl.op)
        OP_FLIP: begin
          flip(ctrl.flip_mask);
          claimed = 1;
        end
        OP_INIT: begin
          init_row(ctrl.addr);
          claimed = 1;
        end
        OP_WRITE, OP_READ, OP_READ_CLEAR: begin
          if (ctrl.stage < NUM_STAGES) table_access(ctrl, data, rdata, claimed);
          if (ctrl.op != OP_WRITE) begin
            for (int i = 0; i < STAGING_WORDS; i++) staging[i] = rdata[32*i+:32];
          end
        end
        default: ;
      endcase
      if (!claimed) begin
        unclaimed_slots++;
        if (ctrl.op inside {OP_WRITE, OP_READ, OP_READ_CLEAR}) raise_error(ESRC_UNCLAIMED);
      end
    endfunction

    function void table_access(ctrl_t ctrl, bit [CTRL_DATA_BITS-1:0] data,
                               inout bit [CTRL_DATA_BITS-1:0] rdata, inout bit claimed);
      int unsigned stage;
      int unsigned addr;
      bit write;
      bit clear;
      stage = ctrl.stage;
      addr  = ctrl.addr;
      write = ctrl.op == OP_WRITE;
      clear = ctrl.op == OP_READ_CLEAR;
      case (ctrl.tbl)
        TBL_EXACT: begin
          if (addr < EXACT_TABLE_ADDRS) begin
            claimed = 1;
            rdata[EXACT_RAM_W-1:0] = exact_ram[stage][addr/EXACT_ROWS][addr%EXACT_ROWS];
            if (write) exact_ram[stage][addr/EXACT_ROWS][addr%EXACT_ROWS] = data[EXACT_RAM_W-1:0];
            if (clear) exact_ram[stage][addr/EXACT_ROWS][addr%EXACT_ROWS] = '0;
          end
        end
        TBL_STASH: begin
          if (addr < STASH_ADDRS) begin
            claimed = 1;
            rdata[EXACT_ENTRY_W-1:0] = stash_reg[stage][addr/STASH_ENTRIES][addr%STASH_ENTRIES];
            if (write)
              stash_reg[stage][addr/STASH_ENTRIES][addr%STASH_ENTRIES] = data[EXACT_ENTRY_W-1:0];
            if (clear) stash_reg[stage][addr/STASH_ENTRIES][addr%STASH_ENTRIES] = '0;
          end
        end
        TBL_ACTION_DATA: begin
          if (addr < AD_ROWS) begin
            claimed = 1;
            rdata[AD_W-1:0] = ad_ram[stage][addr];
            if (write) ad_ram[stage][addr] = data[AD_W-1:0];
            if (clear) ad_ram[stage][addr] = '0;
          end
        end
        TBL_INSTR: begin
          if (addr < INSTR_ADDRS && addr % 16 < INSTR_CHUNKS) begin
            claimed = 1;
            for (int i = 0; i < VLIW_CHUNK_SLOTS; i++) begin
              rdata[VLIW_SLOT_W*i+:VLIW_SLOT_W] =
                  instr_ram[stage][addr/16][VLIW_CHUNK_SLOTS*(addr%16)+i];
              if (write)
                instr_ram[stage][addr/16][VLIW_CHUNK_SLOTS*(addr%16)+i] =
                    data[VLIW_SLOT_W*i+:VLIW_SLOT_W];
              if (clear) instr_ram[stage][addr/16][VLIW_CHUNK_SLOTS*(addr%16)+i] = '0;
            end
          end
        end
        TBL_TCAM: begin
          if (addr < TERN_ENTRIES) begin
            claimed = 1;
            rdata[TERN_W-1:0] = tern_value[stage][addr];
            rdata[TERN_W+:TERN_W] = tern_mask[stage][addr];
            rdata[TERN_FIELDS_LSB+:32] = tern_fields[stage][addr];
            rdata[TERN_NEXT_LSB+:5] = tern_next[stage][addr];
            if (write) begin
              tern_value[stage][addr]  = data[TERN_W-1:0];
              tern_mask[stage][addr]   = data[TERN_W+:TERN_W];
              tern_fields[stage][addr] = data[TERN_FIELDS_LSB+:32];
              tern_next[stage][addr]   = data[TERN_NEXT_LSB+:5];
            end
            if (clear) tern_clear(stage, addr);
          end
        end
        TBL_TCAM_PAIR: begin
          if (addr < TERN_PAIRS) begin
            claimed = 1;
            rdata[TERN_W-1:0] = tern_value[stage][2*addr];
            rdata[TERN_W+:TERN_W] = tern_mask[stage][2*addr];
            rdata[2*TERN_W+:TERN_W] = tern_value[stage][2*addr+1];
            rdata[3*TERN_W+:TERN_W] = tern_mask[stage][2*addr+1];
            rdata[TERN_PAIR_FIELDS_LSB+:32] = tern_fields[stage][2*addr];
            rdata[TERN_PAIR_FIELDS_LSB+31] = tern_fields_valid(tern_fields[stage][2*addr]) &&
                tern_fields_valid(tern_fields[stage][2*addr+1]);
            rdata[TERN_PAIR_NEXT_LSB+:5] = tern_next[stage][2*addr];
            if (write) begin
              for (int half = 0; half < 2; half++) begin
                tern_value[stage][2*addr+half]  = data[2*TERN_W*half+:TERN_W];
                tern_mask[stage][2*addr+half]   = data[2*TERN_W*half+TERN_W+:TERN_W];
                tern_fields[stage][2*addr+half] = data[TERN_PAIR_FIELDS_LSB+:32];
                tern_next[stage][2*addr+half]   = data[TERN_PAIR_NEXT_LSB+:5];
              end
            end
            if (clear) begin
              tern_clear(stage, 2 * addr);
              tern_clear(stage, 2 * addr + 1);
            end
          end
        end
        TBL_SALU0, TBL_SALU1: begin
          if (addr < SALU_ROWS) begin
            claimed = 1;
            rdata[SALU_ROW_W-1:0] = salu_ram[stage][ctrl.tbl-TBL_SALU0][addr];
            if (write) salu_store(stage, ctrl.tbl - TBL_SALU0, addr, data[SALU_ROW_W-1:0]);
            if (clear) salu_store(stage, ctrl.tbl - TBL_SALU0, addr, '0);
          end
        end
        TBL_COUNTER: begin
          if (addr < COUNTER_ROWS) begin
            claimed = 1;
            rdata[COUNTER_ROW_W-1:0] = counter_ram[stage][addr];
            if (write) counter_store(stage, addr, data[COUNTER_ROW_W-1:0]);
            if (clear) counter_store(stage, addr, '0);
          end
        end
        TBL_METER: begin
          if (addr < METER_ROWS) begin
            claimed = 1;
            rdata[METER_ROW_W-1:0] = meter_ram[stage][addr];
            if (write) meter_store(stage, addr, data[METER_ROW_W-1:0]);
            if (clear) meter_store(stage, addr, '0);
          end
        end
        default: ;
      endcase
    endfunction

    function void tern_clear(int unsigned stage, int unsigned entry);
      tern_value[stage][entry]  = '0;
      tern_mask[stage][entry]   = '0;
      tern_fields[stage][entry] = '0;
      tern_next[stage][entry]   = '0;
    endfunction

    // stateful rows, remembered when a packet or a control slot changes them

    function void salu_store(int unsigned stage, int unsigned salu, int unsigned row,
                             bit [SALU_ROW_W-1:0] value);
      if (salu_ram[stage][salu][row] != value) touched[stage][salu][row] = 1;
      salu_ram[stage][salu][row] = value;
    endfunction

    function void counter_store(int unsigned stage, int unsigned row,
                                bit [COUNTER_ROW_W-1:0] value);
      if (counter_ram[stage][row] != value) touched[stage][TBL_COUNTER-TBL_SALU0][row] = 1;
      counter_ram[stage][row] = value;
    endfunction

    function void meter_store(int unsigned stage, int unsigned row, bit [METER_ROW_W-1:0] value);
      if (meter_ram[stage][row] != value) touched[stage][TBL_METER-TBL_SALU0][row] = 1;
      meter_ram[stage][row] = value;
    endfunction

    // initialization slot: row r of every stage ram that has it
    function void init_row(int unsigned row);
      for (int k = 0; k < NUM_STAGES; k++) begin
        if (row < EXACT_ROWS) begin
          for (int w = 0; w < EXACT_WAYS; w++) exact_ram[k][w][row] = '0;
        end
        if (row < AD_ROWS) ad_ram[k][row] = '0;
        if (row < INSTR_ADDRS && row % 16 < INSTR_CHUNKS) begin
          for (int i = 0; i < VLIW_CHUNK_SLOTS; i++)
          instr_ram[k][row/16][VLIW_CHUNK_SLOTS*(row%16)+i] = '0;
        end

        // the ternary value and mask are not a RAM, so only the action fields are zeroed
        if (row < TERN_ENTRIES) begin
          tern_fields[k][row] = '0;
          tern_next[k][row]   = '0;
        end
        if (row < SALU_ROWS) begin
          for (int s = 0; s < NUM_SALU; s++) salu_ram[k][s][row] = '0;
        end
        if (row < COUNTER_ROWS) counter_ram[k][row] = '0;
        if (row < METER_ROWS) meter_ram[k][row] = '0;
      end
    endfunction

    // packets

    // accept is the clock that accepted the header, which decides the LIVE words it reads
    function void packet(hdr_in_t h, output tm_out_t exp, output digest_rec_t dig,
                         input longint accept = -1);
      pkt_ctx_t ctx;
      packets++;
      ingress(h, ctx);
      ctx.accept = accept;
      parse(h, ctx);
      for (int k = 0; k < NUM_STAGES; k++) stage_run(k, ctx);
      last_phv = ctx.phv;
      last_ctx = ctx;
      deparse(ctx, exp);
      digest(ctx, dig);
    endfunction

    function bit bad_header(hdr_in_t h);
      return h.byte_count == 0 || h.byte_count > HDR_BYTES || h.byte_count > h.pkt_len;
    endfunction

    function void ingress(hdr_in_t h, output pkt_ctx_t ctx);
      bit [TS_W-1:0] advance;
      advance = h.timestamp - meter_time;
      ctx.phv = '{default: '0};
      ctx.next_table = ctrl_first_table;
      ctx.bank = '0;
      if (!meter_time_set || !advance[TS_W-1]) meter_time = h.timestamp;
      meter_time_set = 1;
      cont_set(ctx.phv, C_TS_LO, h.timestamp[31:0]);
      cont_set(ctx.phv, C_TS_HI, {16'h0, h.timestamp[47:32]});
      cont_set(ctx.phv, C_MTIME_LO, meter_time[31:0]);
      cont_set(ctx.phv, C_MTIME_HI, {16'h0, meter_time[47:32]});
      cont_set(ctx.phv, C_IN_PORT, {23'h0, h.port});
      cont_set(ctx.phv, C_PKT_LEN, {18'h0, h.pkt_len});
      cont_set(ctx.phv, C_BYTE_COUNT, {23'h0, h.byte_count});
      if (direction == DIR_EGRESS) egress_admission(h, ctx);
    endfunction

    // egress containers from the TM fields and the ingress word
    function void egress_admission(hdr_in_t h, inout pkt_ctx_t ctx);
      tm_meta_t word;
      word = tm_meta_t'(h.meta);
      cont_set(ctx.phv, C_IN_PORT, {23'h0, word.in_port});
      cont_set(ctx.phv, C_EGRESS_PORT, {23'h0, h.port});
      cont_set(ctx.phv, C_MIRROR, {16'h0, word.mirror});
      cont_set(ctx.phv, C_MCAST, {16'h0, word.mcast});
      cont_set(ctx.phv, C_QUEUE, {24'h0, h.queue});
      cont_set(ctx.phv, C_FLAGS, 0);
      cont_set(ctx.phv, C_DIGEST_TYPE, 0);
      cont_set(ctx.phv, C_COLOR, {24'h0, word.color});
      for (int i = 0; i < NUM_USER_META; i++) begin
        cont_set(ctx.phv, W_BASE + USER_META_FIRST_W + i, word.user[i]);
      end
      cont_set(ctx.phv, C_ARRIVAL_LO, word.timestamp[31:0]);
      cont_set(ctx.phv, C_ARRIVAL_HI, {16'h0, word.timestamp[47:32]});
      cont_set(ctx.phv, C_ENQ_TS_LO, h.enq_timestamp[31:0]);
      cont_set(ctx.phv, C_ENQ_TS_HI, {16'h0, h.enq_timestamp[47:32]});
      cont_set(ctx.phv, C_ENQ_DEPTH, {16'h0, h.enq_depth});
      cont_set(ctx.phv, C_DEQ_DEPTH, {16'h0, h.deq_depth});
      cont_set(ctx.phv, C_RID, {16'h0, h.rid});
      cont_set(ctx.phv, C_COPY, {30'h0, h.copy});
      cont_set(ctx.phv, C_IN_PARSE_ERR, {24'h0, word.parse_err});
    endfunction

    // parser

    function bit [7:0] slice_byte(hdr_in_t h, int unsigned index);
      if (index >= h.byte_count || index >= HDR_BYTES) return 8'h0;
      return h.data[8*index+:8];
    endfunction

    virtual function int parser_lookup(bit [7:0] state, bit [31:0] lookahead);
      bit [31:0] word;
      for (int i = 0; i < PARSER_ENTRIES; i++) begin
        word = parser_entry[i][2];
        if (word[31] && ((state ^ word[7:0]) & word[15:8]) == 0 &&
            ((lookahead ^ parser_entry[i][0]) & parser_entry[i][1]) == 0)
          return i;
      end
      return -1;
    endfunction

    function void parse(hdr_in_t h, inout pkt_ctx_t ctx);
      bit [7:0] state;
      bit [7:0] la_offset;
      int unsigned offset;
      bit [31:0] lookahead;
      bit [7:0] error;
      int entry;
      bit too_short;
      bit [31:0] word;
      bit [31:0] value;
      int unsigned start;
      int unsigned width;
      int unsigned limit;
      bit finished;

      if (bad_header(h)) begin
        bad_headers++;
        raise_error(ESRC_BAD_HDR);
        cont_set(ctx.phv, C_PARSE_ERR, PERR_BAD_HDR);
        cont_set(ctx.phv, C_PAYLOAD_OFF, 0);
        return;
      end

      state = parser_cfg[7:0];
      la_offset = parser_cfg[15:8];
      offset = 0;
      error = PERR_DEPTH;
      finished = 0;
      limit = ctrl_deep ? 16 : 8;
      for (int n = 0; n < limit && !finished; n++) begin
        for (int b = 0; b < 4; b++) begin
          lookahead[31-8*b-:8] = slice_byte(h, offset + la_offset + b);
        end
        entry = parser_lookup(state, lookahead);
        if (entry < 0) begin
          error = PERR_TCAM_MISS;
          finished = 1;
        end else begin
          word = parser_entry[entry][3];
          too_short = offset + word[15:8] > h.byte_count;
          for (int e = 0; e < PARSER_EXTRACTS; e++) begin
            if (parser_entry[entry][4+e][31] && parser_entry[entry][4+e][15:8] < NUM_CONT) begin
              start = offset + parser_entry[entry][4+e][7:0];
              width = cont_width(parser_entry[entry][4+e][15:8]) / 8;
              if (start + width > h.byte_count) too_short = 1;
            end
          end
          if (too_short) begin
            error = PERR_SHORT;
            finished = 1;
          end else begin
            for (int e = 0; e < PARSER_EXTRACTS; e++) begin
              if (parser_entry[entry][4+e][31] && parser_entry[entry][4+e][15:8] < NUM_CONT) begin
                start = offset + parser_entry[entry][4+e][7:0];
                width = cont_width(parser_entry[entry][4+e][15:8]) / 8;
                value = '0;
                for (int b = 0; b < width; b++) value = {value[23:0], slice_byte(h, start + b)};
                cont_set(ctx.phv, parser_entry[entry][4+e][15:8], value);
              end
            end
            offset += word[15:8];
            state = word[7:0];
            la_offset = word[23:16];
            if (word[24]) begin
              error = PERR_NONE;
              finished = 1;
            end
          end
        end
      end
      cont_set(ctx.phv, C_PARSE_ERR, error);
      cont_set(ctx.phv, C_PAYLOAD_OFF, offset);
    endfunction

    // stages

    // the three PHVs of a stage follow the table of dependency settings whether or not it runs
    function void stage_run(int unsigned stage, ref pkt_ctx_t ctx);
      bit bank;
      stage_cfg_t cfg;
      match_res_t result;
      model_phv_t match_phv;
      model_phv_t action_phv;
      model_phv_t out_phv;
      bit [1:0] outcome;

      if (stage == 0) begin
        match_phv = ctx.phv;
        action_phv = ctx.phv;
        out_phv = ctx.phv;
      end else begin
        case (dependency[stage])
          DEP_ACTION: begin
            match_phv = ctx.match_phv[stage-1];
            action_phv = ctx.out_phv[stage-1];
            out_phv = action_phv;
          end
          DEP_NONE: begin
            match_phv = ctx.match_phv[stage-1];
            action_phv = ctx.action_phv[stage-1];
            out_phv = ctx.out_phv[stage-1];
          end
          default: begin
            match_phv = ctx.out_phv[stage-1];
            action_phv = match_phv;
            out_phv = match_phv;
          end
        endcase
      end

      bank = active[stage];
      ctx.bank[stage] = bank;
      cfg = stage_cfg(stage, bank);
      result = '{default: '0};
      result.tern_index = -1;
      if (cfg.enable && ctx.next_table == stage) begin
        outcome = cfg.gw.enable ? gateway(cfg, match_phv) : GW_RUN_0;
        if (outcome[1]) begin
          result.skipped = 1;
          ctx.next_table = cfg.gw.skip_next;
        end else begin
          result = stage_match(stage, bank, cfg, match_phv,
                               (ctx.accept < 0) ? -1 : live_clock(stage, ctx.accept));
          result.ran = 1;
          result.pred[PRED_GATEWAY] = outcome[0];
          ctx.next_table = result.next_table;
          stage_state(stage, cfg, match_phv, result);
          stage_action(stage, result, action_phv, out_phv);
          stage_outputs(cfg, result, out_phv);
        end
      end
      last_result[stage] = result;
      ctx.result[stage] = result;
      ctx.match_phv[stage] = match_phv;
      ctx.action_phv[stage] = action_phv;
      ctx.out_phv[stage] = out_phv;
      ctx.phv = out_phv;
    endfunction

    // outcome of the selected truth-table row
    function bit [1:0] gateway(stage_cfg_t cfg, model_phv_t phv);
      return cfg.gw.table_bits[gateway_row(cfg, phv)];
    endfunction

    // truth-table row that the four comparisons select
    function int unsigned gateway_row(stage_cfg_t cfg, model_phv_t phv);
      int unsigned row;
      bit [31:0] b;
      bit result;
      row = 0;
      for (int c = 0; c < GW_CMPS; c++) begin
        b = cfg.gw.cmp[c].b_cont ? cont_get(phv, cfg.gw.cmp[c].b_sel) : cfg.gw.cmp[c].constant;
        result = gw_compare(
            cfg.gw.cmp[c].op,
            cont_get(
                phv, cfg.gw.cmp[c].a_sel
            ),
            b,
            cfg.gw.cmp[c].mask,
            cont_valid(
                phv, cfg.gw.cmp[c].a_sel)
        );
        if (result) row += 1 << c;
      end
      return row;
    endfunction

    function bit [EXACT_KEY_W-1:0] exact_key(stage_cfg_t cfg, model_phv_t phv);
      bit [EXACT_KEY_W-1:0] key;
      int unsigned length;
      key = '0;
      length = (cfg.key_len > EXACT_KEY_BYTES) ? EXACT_KEY_BYTES : cfg.key_len;
      for (int j = 0; j < length; j++) key[8*j+:8] = phv.data[8*cfg.key_sel[j]+:8];
      return key;
    endfunction

    function bit exact_lookup(int unsigned stage, bit bank, stage_cfg_t cfg,
                              bit [EXACT_KEY_W-1:0] key, output exact_entry_t hit_entry);
      exact_entry_t candidate[2*EXACT_WAYS+STASH_ENTRIES];
      bit [EXACT_ROW_W-1:0] row;
      row = hash_row(0, key, cfg.seed0, cfg.row_mask0, cfg.row_base0);
      candidate[0] = exact_ram[stage][0][row][EXACT_ENTRY_W-1:0];
      candidate[1] = exact_ram[stage][0][row][EXACT_RAM_W-1:EXACT_ENTRY_W];
      row = hash_row(1, key, cfg.seed1, cfg.row_mask1, cfg.row_base1);
      candidate[2] = exact_ram[stage][1][row][EXACT_ENTRY_W-1:0];
      candidate[3] = exact_ram[stage][1][row][EXACT_RAM_W-1:EXACT_ENTRY_W];
      for (int e = 0; e < STASH_ENTRIES; e++) candidate[4+e] = stash_reg[stage][bank][e];
      hit_entry = '0;
      foreach (candidate[i]) begin
        if (candidate[i].valid && candidate[i].key == key) begin
          hit_entry = candidate[i];
          return 1;
        end
      end
      return 0;
    endfunction

    function bit [TERN_KEY_W-1:0] ternary_key(stage_cfg_t cfg, model_phv_t phv);
      bit [TERN_KEY_W-1:0] key;
      int unsigned length;
      key = '0;
      length = (cfg.tern_len > TERN_KEY_BYTES) ? TERN_KEY_BYTES : cfg.tern_len;
      for (int j = 0; j < length; j++) key[8*j+:8] = phv.data[8*cfg.tern_sel[j]+:8];
      return key;
    endfunction

    // winning entry, entry 2p for chained pair p, or -1; units outside the region never hit
    function int ternary_lookup(int unsigned stage, stage_cfg_t cfg, model_phv_t phv,
                                bit whole_table = 0);
      bit [TERN_KEY_W-1:0] key;
      int unsigned start;
      int unsigned stop;
      bit clipped;
      bit low;
      bit high;
      key = ternary_key(cfg, phv);
      tern_region(cfg.tern_len, cfg.tern_first, cfg.tern_count, start, stop, clipped);
      if (whole_table) begin
        start = 0;
        stop  = tern_chained(cfg.tern_len) ? TERN_PAIRS : TERN_ENTRIES;
      end
      if (!tern_chained(cfg.tern_len)) begin
        for (int e = start; e < stop; e++) begin
          if (tern_half_match(
                  tern_fields_valid(
                      tern_fields[stage][e]
                  ),
                  tern_value[stage][e],
                  tern_mask[stage][e],
                  key[TERN_W-1:0]
              ))
            return e;
        end
        return -1;
      end
      for (int p = start; p < stop; p++) begin
        low = tern_half_match(
            tern_fields_valid(
                tern_fields[stage][2*p]
            ),
            tern_value[stage][2*p],
            tern_mask[stage][2*p],
            key[TERN_W-1:0]
        );
        high = tern_half_match(
            tern_fields_valid(
                tern_fields[stage][2*p+1]
            ),
            tern_value[stage][2*p+1],
            tern_mask[stage][2*p+1],
            key[TERN_W+:TERN_W]
        );
        if (low && high) return 2 * p;
      end
      return -1;
    endfunction

    // a bucket of a way, by its 14-bit index
    function sel_bucket_t bucket(int unsigned stage, int unsigned way, int unsigned index);
      return sel_row_bucket(exact_ram[stage][way][index/SEL_BUCKETS_PER_ROW],
                            index % SEL_BUCKETS_PER_ROW);
    endfunction

    // the bucket a packet takes: primary, backup, lowest usable primary of its group in the
    // way-0 row, or none
    function sel_result_t select_lookup(int unsigned stage, stage_cfg_t cfg, model_phv_t phv,
                                        bit [LIVE_BITS-1:0] live);
      sel_result_t result;
      bit [EXACT_RAM_W-1:0] primaries;
      bit [EXACT_RAM_W-1:0] backups;
      sel_bucket_t candidate;
      result = '{choice: SEL_MISS, default: '0};
      result.desc_valid = cont_valid(phv, cfg.sel_desc);
      if (!result.desc_valid) return result;
      result.desc = cont_get(phv, cfg.sel_desc);
      result.index = sel_index(
          result.desc,
          sel_hash(
              exact_key(cfg, phv), cfg.sel_crc, cfg.sel_crc ? cfg.seed1 : cfg.seed0, cfg.sel_window)
      );
      primaries = exact_ram[stage][0][result.index/SEL_BUCKETS_PER_ROW];
      backups = exact_ram[stage][1][result.index/SEL_BUCKETS_PER_ROW];
      result.slot = result.index % SEL_BUCKETS_PER_ROW;
      for (int t = 0; t < SEL_BUCKETS_PER_ROW; t++) begin
        if (!sel_group_slot(
                result.desc, result.index, t
            ) && sel_usable(
                sel_row_bucket(primaries, t), live
            ))
          result.outside = 1;
      end
      candidate = sel_row_bucket(primaries, result.slot);
      if (sel_usable(candidate, live)) begin
        result.choice = SEL_PRIMARY;
        result.bucket = candidate;
        return result;
      end
      candidate = sel_row_bucket(backups, result.slot);
      if (sel_usable(candidate, live)) begin
        result.choice = SEL_BACKUP;
        result.way = 1;
        result.bucket = candidate;
        return result;
      end
      for (int t = 0; t < SEL_BUCKETS_PER_ROW; t++) begin
        candidate = sel_row_bucket(primaries, t);
        if (sel_group_slot(result.desc, result.index, t) && sel_usable(candidate, live)) begin
          result.choice = SEL_FALLBACK;
          result.slot   = t;
          result.bucket = candidate;
          return result;
        end
      end
      return result;
    endfunction

    // live_at is the clock in which the packet reads LIVE, -1 for every write made so far
    function match_res_t stage_match(int unsigned stage, bit bank, stage_cfg_t cfg, model_phv_t phv,
                                     longint live_at = -1);
      match_res_t result;
      exact_entry_t entry;
      bit [31:0] fields;
      bit [4:0] next;
      result = '{default: '0};
      result.tern_index = -1;
      if (cfg.kind == MATCH_SELECT) begin
        result.selector = 1;
        result.sel = select_lookup(stage, cfg, phv, live_vector(stage, live_at));
        if (live_at > live_read_last[stage]) live_read_last[stage] = live_at;
        if (!result.sel.desc_valid) sel_undescribed[stage]++;
        sel_tally[stage][result.sel.choice]++;
        if (result.sel.choice != SEL_MISS) begin
          result.action  = result.sel.bucket.action;
          result.ad_addr = result.sel.bucket.ad_addr;
          result.res_idx = result.sel.index;
        end
      end
      if (cfg.kind == MATCH_EXACT || cfg.kind == MATCH_EXACT_TERNARY) begin
        result.exact_hit = exact_lookup(stage, bank, cfg, exact_key(cfg, phv), entry);
        if (result.exact_hit) begin
          result.action  = entry.action;
          result.ad_addr = entry.ad_addr;
          result.res_idx = entry.res_idx;
        end
      end
      if (!result.exact_hit && (cfg.kind == MATCH_TERNARY || cfg.kind == MATCH_EXACT_TERNARY)) begin
        result.tern_index   = ternary_lookup(stage, cfg, phv);
        result.tern_outside = ternary_lookup(stage, cfg, phv, 1) != result.tern_index;
        if (result.tern_index >= 0) begin
          result.tern_hit = 1;
          fields = tern_fields[stage][result.tern_index];
          result.action = fields[4:0];
          result.ad_addr = fields[16:5];
          result.res_idx = fields[30:17];
        end
      end
      result.hit = result.exact_hit || result.tern_hit ||
          (result.selector && result.sel.choice != SEL_MISS);
      if (!result.hit) begin
        result.action = cfg.miss_action;
        result.ad_addr = cfg.miss_ad_addr;
        result.res_idx = cfg.miss_res_idx;
        result.next_table = cfg.miss_next;
      end else begin
        result.next_table = cfg.hit_next;
        if (result.tern_hit) begin
          next = tern_next[stage][result.tern_index];
          if (next[4]) result.next_table = next[3:0];
        end
      end
      result.pred = '0;
      result.pred[PRED_HIT] = result.hit;
      return result;
    endfunction

    // SALUs, counter and meter of the selected action, operands from the match PHV
    function void stage_state(int unsigned stage, stage_cfg_t cfg, model_phv_t phv,
                              inout match_res_t result);
      action_map_t map;
      bit [NUM_SALU-1:0] enabled;
      bit [1:0] instr_index[NUM_SALU];
      salu_instr_t instr;
      int unsigned row;
      int unsigned offset;
      bit [SALU_ROW_W-1:0] salu_new;
      bit [METER_ROW_W-1:0] meter_new;
      bit [31:0] length;
      bit [31:0] time_lo;
      bit [31:0] time_hi;
      bit [31:0] color_in;
      bit has_value;

      map = cfg.action_map[result.action];
      enabled = {map.salu1_en, map.salu0_en};
      instr_index = '{map.salu0_instr, map.salu1_instr};
      for (int s = 0; s < NUM_SALU; s++) begin
        if (!enabled[s]) continue;
        instr = cfg.salu[s][instr_index[s]];
        salu_place(instr.ctrl.width, instr.ctrl.paired, result.res_idx, row, offset);
        salu_execute(instr, cont_get(phv, instr.operand), salu_ram[stage][s][row], offset, salu_new,
                     result.salu_value[s], has_value);
        salu_store(stage, s, row, salu_new);
        result.salu_out[s] = has_value;
        result.pred[PRED_SALU0+s] = salu_pred(has_value, result.salu_value[s], instr.ctrl.width);
      end

      length = cont_get(phv, C_PKT_LEN);
      if (map.counter) begin
        row = result.res_idx % COUNTER_ROWS;
        counter_store(stage, row, counter_update(counter_ram[stage][row], length[PKT_LEN_W-1:0]));
      end
      if (map.meter) begin
        row = result.res_idx % METER_ROWS;
        time_lo = cont_get(phv, C_MTIME_LO);
        time_hi = cont_get(phv, C_MTIME_HI);
        color_in = cont_get(phv, C_COLOR);
        meter_execute(meter_ram[stage][row], {time_hi[15:0], time_lo}, length[PKT_LEN_W-1:0],
                      color_in[1:0], meter_new, result.color);
        meter_store(stage, row, meter_new);
        result.metered = 1;
      end
    endfunction

    // stateful outputs over the VLIW results: SALU 0, then SALU 1, then the meter color
    function void stage_outputs(stage_cfg_t cfg, match_res_t result, inout model_phv_t phv);
      action_map_t map;
      bit [1:0] instr_index[NUM_SALU];
      salu_instr_t instr;
      map = cfg.action_map[result.action];
      instr_index = '{map.salu0_instr, map.salu1_instr};
      for (int s = 0; s < NUM_SALU; s++) begin
        instr = cfg.salu[s][instr_index[s]];
        if (result.salu_out[s]) cont_set(phv, instr.out_cont, result.salu_value[s][31:0]);
      end
      if (result.metered) cont_set(phv, C_COLOR, 32'(result.color));
    endfunction

    function void stage_action(int unsigned stage, match_res_t result, model_phv_t action_phv,
                               inout model_phv_t out_phv);
      vliw_slot_t slot;
      bit [AD_W-1:0] ad;
      int unsigned width;
      int unsigned group_base;
      int unsigned group_size;
      bit [31:0] a;
      bit [31:0] b;
      bit [31:0] dst;
      ad = ad_ram[stage][result.ad_addr];
      for (int c = 0; c < NUM_CONT; c++) begin
        slot = vliw_slot_t'(instr_ram[stage][result.action][c]);
        if (slot.op == VOP_NOP) continue;
        if (slot.pred_en && result.pred[slot.pred_idx] == slot.pred_inv) continue;
        if (slot.op == VOP_INVALID) begin
          out_phv.valid[c] = 1'b0;
          continue;
        end
        width = cont_width(c);
        if (c < H_BASE) begin
          group_base = B_BASE;
          group_size = NUM_B;
        end else if (c < W_BASE) begin
          group_base = H_BASE;
          group_size = NUM_H;
        end else begin
          group_base = W_BASE;
          group_size = NUM_W;
        end
        a   = (slot.a_sel < group_size) ? cont_get(action_phv, group_base + slot.a_sel) : 32'h0;
        dst = cont_get(action_phv, c);
        case (slot.b_src)
          BSRC_ACTION_DATA: b = action_field(ad, width, slot.b_field);
          BSRC_IMM: b = {{16{slot.imm[15]}}, slot.imm};
          BSRC_OWN: b = dst;
          default: b = 32'h0;
        endcase
        cont_set(out_phv, c, vliw_alu(slot.op, width, a, b, dst, slot.imm));
      end
    endfunction

    // deparser and metadata

    function void deparse(pkt_ctx_t ctx, output tm_out_t exp);
      byte unsigned bytes[$];
      bit [31:0] word;
      tm_meta_t meta;
      model_phv_t phv;
      phv = ctx.phv;
      foreach (emit_reg[i]) begin
        word = emit_reg[i];
        if (word[31] && cont_valid(phv, word[15:8])) cont_push_bytes(phv, word[7:0], bytes);
      end
      exp.hdr = '0;
      exp.hdr_len = (bytes.size() > HDR_BYTES) ? HDR_BYTES : bytes.size();
      for (int i = 0; i < exp.hdr_len; i++) exp.hdr[8*i+:8] = bytes[i];

      meta = '0;
      meta.egress_port = cont_get(phv, C_EGRESS_PORT);
      meta.egress_queue = cont_get(phv, C_QUEUE);
      meta.drop = cont_get(phv, C_FLAGS) >> FLAG_DROP_BIT;
      meta.mirror = cont_get(phv, C_MIRROR);
      meta.mcast = cont_get(phv, C_MCAST);
      meta.color = cont_get(phv, C_COLOR);
      meta.digest_type = cont_get(phv, C_DIGEST_TYPE);
      meta.timestamp = {cont_get(phv, C_TS_HI), cont_get(phv, C_TS_LO)};
      meta.in_port = cont_get(phv, C_IN_PORT);
      meta.pkt_len = cont_get(phv, C_PKT_LEN);
      meta.byte_count = cont_get(phv, C_BYTE_COUNT);
      meta.payload_off = cont_get(phv, C_PAYLOAD_OFF);
      meta.emitted_len = exp.hdr_len;
      meta.truncated = bytes.size() > HDR_BYTES;
      meta.parse_err = cont_get(phv, C_PARSE_ERR);
      meta.bank = ctx.bank;
      for (int i = 0; i < NUM_USER_META; i++) begin
        meta.user[i] = cont_get(phv, W_BASE + USER_META_FIRST_W + i);
      end
      exp.meta = meta;
    endfunction

    function void digest(pkt_ctx_t ctx, output digest_rec_t dig);
      bit [7:0] kind;
      bit [31:0] word;
      bit [15:0] port;
      bit [47:0] stamp;
      byte unsigned fields[$];
      dig.valid = 0;
      dig.bytes.delete();
      kind = cont_get(ctx.phv, C_DIGEST_TYPE);
      if (kind < 1 || kind > DIGEST_TYPES) return;
      for (int i = 0; i < DIGEST_FIELDS; i++) begin
        word = digest_field[kind-1][i];
        if (word[31]) cont_push_bytes(ctx.phv, word[7:0], fields);
      end
      port = 16'(cont_get(ctx.phv, C_IN_PORT));
      stamp = {cont_get(ctx.phv, C_TS_HI), cont_get(ctx.phv, C_TS_LO)};
      dig.valid = 1;
      dig.bytes.push_back(kind);
      dig.bytes.push_back(fields.size());
      dig.bytes.push_back(port[15:8]);
      dig.bytes.push_back(port[7:0]);
      for (int b = 5; b >= 0; b--) dig.bytes.push_back(stamp[8*b+:8]);
      repeat (6) dig.bytes.push_back(8'h0);
      foreach (fields[i]) dig.bytes.push_back(fields[i]);
      digests++;
    endfunction

    // accessors for end-of-test comparison

    function bit [EXACT_RAM_W-1:0] exact_row(int unsigned stage, int unsigned way,
                                             int unsigned row);
      return exact_ram[stage][way][row];
    endfunction

    function bit [AD_W-1:0] ad_row(int unsigned stage, int unsigned row);
      return ad_ram[stage][row];
    endfunction

    function bit [EXACT_ENTRY_W-1:0] stash(int unsigned stage, int unsigned bank,
                                           int unsigned entry);
      return stash_reg[stage][bank][entry];
    endfunction

    function bit [VLIW_SLOT_W-1:0] instr_slot(int unsigned stage, int unsigned action,
                                              int unsigned cont);
      return instr_ram[stage][action][cont];
    endfunction

    function bit active_bank(int unsigned stage);
      return active[stage];
    endfunction

    // direct placement, for a model that only plans a program
    function void exact_place(int unsigned stage, int unsigned way, int unsigned row,
                              int unsigned entry, bit [EXACT_ENTRY_W-1:0] value);
      exact_ram[stage][way][row][EXACT_ENTRY_W*entry+:EXACT_ENTRY_W] = value;
    endfunction

    function void stash_place(int unsigned stage, int unsigned bank, int unsigned entry,
                              bit [EXACT_ENTRY_W-1:0] value);
      stash_reg[stage][bank][entry] = value;
    endfunction

    function void stage_reg_place(int unsigned stage, int unsigned bank, int unsigned word,
                                  bit [31:0] value);
      stage_reg[stage][bank][word] = value;
    endfunction

    // entry in the staging layout of table 4
    function bit [CTRL_DATA_BITS-1:0] tern_entry(int unsigned stage, int unsigned entry);
      bit [CTRL_DATA_BITS-1:0] words;
      words = '0;
      words[TERN_W-1:0] = tern_value[stage][entry];
      words[TERN_W+:TERN_W] = tern_mask[stage][entry];
      words[TERN_FIELDS_LSB+:32] = tern_fields[stage][entry];
      words[TERN_NEXT_LSB+:5] = tern_next[stage][entry];
      return words;
    endfunction

    function bit [127:0] salu_row(int unsigned stage, int unsigned salu, int unsigned row);
      return salu_ram[stage][salu][row];
    endfunction

    function bit [127:0] counter_row(int unsigned stage, int unsigned pair);
      return counter_ram[stage][pair];
    endfunction

    function bit [255:0] meter_row(int unsigned stage, int unsigned meter);
      return meter_ram[stage][meter];
    endfunction

    // rows of tables 6 to 9 whose content a packet or a control slot changed, ascending
    function void touched_rows(int unsigned stage, int unsigned table_id, ref int unsigned rows[$]);
      bit rowset[int unsigned];
      rows.delete();
      if (stage >= NUM_STAGES || table_id < TBL_SALU0 || table_id > TBL_METER) return;
      rowset = touched[stage][table_id-TBL_SALU0];
      foreach (rowset[r]) rows.push_back(r);
    endfunction

    function int unsigned program_latency();
      int unsigned total;
      total = LAT_INGRESS + (ctrl_deep ? LAT_PARSER_DEEP : LAT_PARSER_SHALLOW) + LAT_STAGE0 +
          LAT_DEPARSER;
      for (int k = 1; k < NUM_STAGES; k++) total += dependency_clocks(dependency[k]);
      return total;
    endfunction

    function bit deep_mode();
      return ctrl_deep;
    endfunction

    function bit [3:0] first_table();
      return ctrl_first_table;
    endfunction

    // selector lookups of a stage since reset, by choice, and those without a descriptor
    function longint unsigned sel_count(int unsigned stage, sel_choice_e choice);
      return sel_tally[stage][choice];
    endfunction

    function longint unsigned sel_no_desc(int unsigned stage);
      return sel_undescribed[stage];
    endfunction

    // match result and bank of each stage for the last packet
    function match_res_t last_match(int unsigned stage);
      return last_result[stage];
    endfunction

    function bit last_bank(int unsigned stage);
      return last_ctx.bank[stage];
    endfunction

    // PHVs of each stage for the last packet
    function model_phv_t last_match_phv(int unsigned stage);
      return last_ctx.match_phv[stage];
    endfunction

    function model_phv_t last_action_phv(int unsigned stage);
      return last_ctx.action_phv[stage];
    endfunction

    function model_phv_t last_out_phv(int unsigned stage);
      return last_ctx.out_phv[stage];
    endfunction

  endclass

endpackage
