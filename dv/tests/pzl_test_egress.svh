localparam int unsigned EGR_INTRINSICS = 33;
localparam int unsigned EGR_INTRINSIC_LIST[EGR_INTRINSICS] = '{
    C_TS_LO,
    C_TS_HI,
    C_MTIME_LO,
    C_MTIME_HI,
    C_IN_PORT,
    C_PKT_LEN,
    C_BYTE_COUNT,
    C_EGRESS_PORT,
    C_MIRROR,
    C_MCAST,
    C_QUEUE,
    C_FLAGS,
    C_COLOR,
    C_DIGEST_TYPE,
    W_BASE + 48,
    W_BASE + 49,
    W_BASE + 50,
    W_BASE + 51,
    W_BASE + 52,
    W_BASE + 53,
    W_BASE + 54,
    W_BASE + 55,
    C_ARRIVAL_LO,
    C_ARRIVAL_HI,
    C_ENQ_TS_LO,
    C_ENQ_TS_HI,
    C_ENQ_DEPTH,
    C_DEQ_DEPTH,
    C_RID,
    C_COPY,
    C_IN_PARSE_ERR,
    C_PARSE_ERR,
    C_PAYLOAD_OFF
};

// stateful operands, all egress intrinsic containers
localparam int unsigned EGR_OPERANDS = 12;
localparam int unsigned EGR_OPERAND_LIST[EGR_OPERANDS] = '{
    C_DEQ_DEPTH,
    C_PKT_LEN,
    C_TS_LO,
    C_ENQ_DEPTH,
    C_RID,
    C_COPY,
    W_BASE + 48,
    C_ARRIVAL_LO,
    C_IN_PORT,
    C_ENQ_TS_LO,
    C_QUEUE,
    C_EGRESS_PORT
};

// containers written by the egress program
localparam int unsigned EGR_FLAG_FIRST = B_BASE + 16;
localparam int unsigned EGR_COLOR_COPY = B_BASE + 41;
localparam int unsigned EGR_COPY_TAG = B_BASE + 42;
localparam int unsigned EGR_SALU_FIRST = H_BASE + 20;
localparam int unsigned EGR_ENCAP0 = W_BASE + 40;
localparam int unsigned EGR_ENCAP1 = W_BASE + 41;
localparam int unsigned EGR_ENCAP_TYPE = H_BASE + 60;
localparam int unsigned EGR_ENCAP_SESSION = H_BASE + 61;
localparam int unsigned EGR_RID_COPY = H_BASE + 62;

// the parsed headers of the common parse graph, in packet order
localparam int unsigned EGR_PARSED_CONTS = 19;
localparam int unsigned EGR_PARSED_LIST[EGR_PARSED_CONTS] = '{
    H_BASE + 0,
    H_BASE + 1,
    H_BASE + 2,
    H_BASE + 3,
    H_BASE + 4,
    H_BASE + 5,
    H_BASE + 12,
    H_BASE + 6,
    W_BASE + 0,
    W_BASE + 1,
    B_BASE + 0,
    B_BASE + 1,
    H_BASE + 7,
    W_BASE + 2,
    W_BASE + 3,
    H_BASE + 8,
    H_BASE + 9,
    H_BASE + 10,
    H_BASE + 11
};

localparam bit [15:0] EGR_DROP_DEPTH = 16'hC000;
localparam bit [15:0] EGR_ENCAP_TYPE_VALUE = 16'h88BE;
localparam bit [31:0] EGR_ENCAP_WORD0 = 32'h1000_2000;
localparam bit [31:0] EGR_ENCAP_WORD1 = 32'hE5A0_0C01;
localparam int unsigned EGR_MIRROR_ROW = 9;
localparam int unsigned EGR_PARSED_BYTES = 42;
localparam bit [7:0] EGR_COPY_TAG_VALUE[4] = '{8'h4F, 8'h4D, 8'h52, 8'h3F};

// every stage match-dependent, in shallow and in deep mode
localparam int unsigned EGR_LATENCY_SHALLOW = 2 + 18 + 9 + 11 * 9 + 8;
localparam int unsigned EGR_LATENCY = 2 + 38 + 9 + 11 * 9 + 8;

typedef struct {
  hdr_in_t   hdr;
  bit [47:0] meter_time;
  int        vlans;
  bit        bad;
} egr_sent_t;

egr_sent_t          egr_sent_q                    [         $];
bit                 egr_watch = 1'b0;
// a corrupted expectation, to show that a difference fails the test
bit                 egr_selftest = 1'b0;
bit          [47:0] egr_meter_time;
bit                 egr_meter_time_set = 1'b0;
bit          [47:0] egr_time = 48'h0000_3000_0000;
int unsigned        egr_index                     [NUM_STAGES];

// results of the check against the stimulus
longint             egr_checked = 0;
longint             egr_bad = 0;
longint             egr_kind_seen                 [         4];
longint             egr_drops_seen = 0;
longint             egr_bad_hdr_seen = 0;
longint             egr_color_seen                [         4];
longint             egr_meter_back = 0;

function automatic gw_cmp_t egr_cmp(gw_op_e op, int unsigned a_sel, bit [31:0] constant = '0);
  gw_cmp_t c;
  c          = '0;
  c.op       = op;
  c.a_sel    = cont_idx_t'(a_sel);
  c.mask     = 32'hFFFF_FFFF;
  c.constant = constant;
  return c;
endfunction

task automatic egr_gateway(input int unsigned stage, input gw_cmp_t cmp[GW_CMPS],
                           input int unsigned run_row, input int unsigned run_row_0 = GW_ROWS);
  /*verilator no_inline_task*/
  logic [31:0] table_bits;
  int unsigned next;
  next = (stage == NUM_STAGES - 1) ? TABLE_END : stage + 1;
  for (int r = 0; r < GW_ROWS; r++) begin
    table_bits[2*r+:2] = (r == run_row) ? GW_RUN_1 : (r == run_row_0) ? GW_RUN_0 : GW_SKIP;
  end
  tb.u_drv.stage_write(stage, SREG_GW_CTRL, {24'd0, 4'(next), 3'd0, 1'b1});
  tb.u_drv.stage_write(stage, SREG_GW_TABLE, table_bits);
  for (int c = 0; c < GW_CMPS; c++) begin
    tb.u_drv.stage_write(stage, SREG_GW_CMP + 12'(16 * c), {
                         12'd0, cmp[c].b_cont, cmp[c].op, cmp[c].b_sel, cmp[c].a_sel});
    tb.u_drv.stage_write(stage, SREG_GW_CMP + 12'(16 * c + 4), cmp[c].mask);
    tb.u_drv.stage_write(stage, SREG_GW_CMP + 12'(16 * c + 8), cmp[c].constant);
  end
endtask

// Each stage runs only when its four comparisons give the expected valid bits, so a stage
// flag in the header shows that every intrinsic container of its group was valid.
task automatic egr_gateways();
  /*verilator no_inline_task*/
  gw_cmp_t cmp[GW_CMPS];
  for (int k = 0; k < 8; k++) begin
    for (int c = 0; c < GW_CMPS; c++) cmp[c] = egr_cmp(GW_VALID, EGR_INTRINSIC_LIST[4*k+c]);
    egr_gateway(k, cmp, GW_ROWS - 1);
  end

  // drop on a deep queue: row 15 drops, row 13 passes
  cmp[0] = egr_cmp(GW_VALID, C_PAYLOAD_OFF);
  cmp[1] = egr_cmp(GW_GT, C_DEQ_DEPTH, 32'(EGR_DROP_DEPTH));
  cmp[2] = egr_cmp(GW_VALID, C_DEQ_DEPTH);
  cmp[3] = egr_cmp(GW_VALID, C_COPY);
  egr_gateway(8, cmp, 15, 13);

  cmp[0] = egr_cmp(GW_VALID, C_RID);
  cmp[1] = egr_cmp(GW_VALID, C_ENQ_DEPTH);
  cmp[2] = egr_cmp(GW_VALID, C_ARRIVAL_LO);
  cmp[3] = egr_cmp(GW_VALID, W_BASE + 55);
  egr_gateway(9, cmp, 15);

  // B60 was made invalid by stage 9, so stage 10 runs on row 14 only
  cmp[0] = egr_cmp(GW_VALID, C_DIGEST_TYPE);
  cmp[1] = egr_cmp(GW_VALID, C_EGRESS_PORT);
  cmp[2] = egr_cmp(GW_VALID, C_IN_PORT);
  cmp[3] = egr_cmp(GW_VALID, C_ENQ_TS_HI);
  egr_gateway(10, cmp, 14);

  cmp[0] = egr_cmp(GW_VALID, C_TS_LO);
  cmp[1] = egr_cmp(GW_VALID, C_MTIME_HI);
  cmp[2] = egr_cmp(GW_VALID, C_IN_PARSE_ERR);
  cmp[3] = egr_cmp(GW_VALID, C_QUEUE);
  egr_gateway(11, cmp, 15);
endtask

function automatic int unsigned egr_salu_out(int unsigned stage, int unsigned salu);
  return EGR_SALU_FIRST + 2 * stage + salu;
endfunction

// action ids: 1 in the keyless stages, 2 to 4 for the kinds of copy in stage 1 and 5 on a miss
function automatic int unsigned egr_action(int unsigned stage, int unsigned copy);
  if (stage != 1) return 1;
  return 2 + copy;
endfunction

task automatic egr_instructions(input int unsigned stage);
  /*verilator no_inline_task*/
  vliw_slot_t  slots [NUM_CONT];
  int unsigned kinds;
  kinds = (stage == 1) ? 4 : 1;
  for (int copy = 0; copy < kinds; copy++) begin
    foreach (slots[i]) slots[i] = '0;
    slots[EGR_FLAG_FIRST+stage] = vslot(VOP_SET, BSRC_IMM, 16'(8'hA0 + stage));
    case (stage)
      0: slots[EGR_COLOR_COPY] = vslot(VOP_COPY, BSRC_ZERO, 0, 7'(C_COLOR - B_BASE));
      1: begin
        slots[EGR_COPY_TAG] = vslot(VOP_SET, BSRC_IMM, 16'(EGR_COPY_TAG_VALUE[copy]));
        if (copy == COPY_MCAST)
          slots[EGR_RID_COPY] = vslot(VOP_COPY, BSRC_ZERO, 0, 7'(C_RID - H_BASE));
        if (copy == COPY_MIRROR) begin
          slots[EGR_ENCAP0] = vslot(VOP_SET, BSRC_ACTION_DATA, 0, 0, 5'd0);
          slots[EGR_ENCAP1] = vslot(VOP_SET, BSRC_ACTION_DATA, 0, 0, 5'd1);
          slots[EGR_ENCAP_TYPE] = vslot(VOP_SET, BSRC_IMM, EGR_ENCAP_TYPE_VALUE);
          slots[EGR_ENCAP_SESSION] = vslot(VOP_COPY, BSRC_ZERO, 0, 7'(C_MIRROR - H_BASE));
        end
      end
      8: slots[C_FLAGS] = vslot(VOP_SET, BSRC_IMM, 16'd1, 0, 0, 1'b1, 2'(PRED_GATEWAY), 1'b0);
      9: slots[C_DIGEST_TYPE] = vslot(VOP_INVALID);
      default: ;
    endcase
    tb.u_drv.instr_write(stage, egr_action(stage, copy), slots);
  end
endtask

// emit list: encapsulation, copy tags, every intrinsic container, the flags, the stateful
// outputs, then the parsed headers
task automatic egr_deparser();
  /*verilator no_inline_task*/
  int unsigned conts[$];
  conts = '{EGR_ENCAP0, EGR_ENCAP1, EGR_ENCAP_TYPE, EGR_ENCAP_SESSION, EGR_COPY_TAG, EGR_RID_COPY};
  for (int i = 0; i < EGR_INTRINSICS; i++) conts.push_back(EGR_INTRINSIC_LIST[i]);
  conts.push_back(EGR_COLOR_COPY);
  for (int k = 0; k < NUM_STAGES; k++) conts.push_back(EGR_FLAG_FIRST + k);
  for (int i = 0; i < 2 * NUM_STAGES; i++) conts.push_back(EGR_SALU_FIRST + i);
  for (int i = 0; i < EGR_PARSED_CONTS; i++) conts.push_back(EGR_PARSED_LIST[i]);
  foreach (conts[i]) begin
    tb.u_drv.wr(DEPARSER_BASE + 20'(DREG_EMIT) + 20'(4 * i), {
                1'b1, 15'd0, 8'(conts[i]), 8'(conts[i])});
  end
endtask

// twelve stages, both SALUs of each on one index, meters in stages 2 and 6 and a counter in
// stages 1 and 4
task automatic egr_load();
  /*verilator no_inline_task*/
  u_prog.load_parser();
  egr_deparser();
  egr_gateways();
  for (int k = 0; k < NUM_STAGES; k++) begin
    int unsigned next;
    bit          meter;
    bit          counter;
    next = (k == NUM_STAGES - 1) ? TABLE_END : k + 1;
    meter = (k == 2 || k == 6);
    counter = (k == 1 || k == 4);
    egr_index[k] = $urandom_range(RES_IDX_MAX, 0);
    tb.u_drv.stage_write(k, SREG_TABLE_CTRL, {29'd0, (k == 1) ? MATCH_EXACT : MATCH_KEYLESS, 1'b1});
    tb.u_drv.stage_write(k, SREG_NEXT_TABLE, {24'd0, 4'(next), 4'(next)});
    tb.u_drv.stage_write(k, SREG_MISS_ACTION, {27'd0, 5'(egr_action(k, 3))});
    tb.u_drv.stage_write(k, SREG_MISS_RESOURCE, 32'(egr_index[k]));
    for (int s = 0; s < NUM_SALU; s++) begin
      int unsigned operand;
      // SALU 1 of odd stages adds the SALU 1 output of the stage before
      operand = (s == 1 && k % 2 == 1) ? egr_salu_out(k - 1, 1) :
          EGR_OPERAND_LIST[(2*k+s)%EGR_OPERANDS];
      u_sprog.salu_write(k, s, (k + s) % SALU_INSTRS, u_sprog.add_compare(
                         2 * k + s, operand, egr_salu_out(k, s)));
    end
    for (int copy = 0; copy < ((k == 1) ? 4 : 1); copy++) begin
      u_sprog.map_action(k, egr_action(k, copy), u_sprog.map_entry(
                         1'b1, k % 4, 1'b1, (k + 1) % 4, counter, meter));
    end
    egr_instructions(k);
  end

  // stage 1 matches the kind of copy
  tb.u_drv.stage_write(1, SREG_EXACT_KEY, 32'd1);
  tb.u_drv.stage_write(1, SREG_EXACT_KEY_SEL, 32'(phv_byte(C_COPY, 0)));
  tb.u_drv.stage_write(1, SREG_HASH_SEED0, $urandom);
  tb.u_drv.stage_write(1, SREG_HASH_SEED1, $urandom);
  tb.u_drv.stage_write(1, SREG_WAY0_ROWS, 32'h0000_07FF);
  tb.u_drv.stage_write(1, SREG_WAY1_ROWS, 32'h0000_07FF);
  tb.u_drv.ad_write(1, EGR_MIRROR_ROW, {192'd0, EGR_ENCAP_WORD1, EGR_ENCAP_WORD0});
  tb.u_drv.flip(12'hFFF);

  for (int copy = 0; copy < 3; copy++) begin
    exact_entry_t e;
    bit           placed;
    e         = '0;
    e.key     = EXACT_KEY_W'(copy);
    e.action  = ACTION_ID_W'(egr_action(1, copy));
    e.ad_addr = AD_ADDR_W'((copy == COPY_MIRROR) ? EGR_MIRROR_ROW : 0);
    e.res_idx = RES_IDX_W'(egr_index[1]);
    tb.u_drv.exact_insert(1, e, placed);
    expect_that(placed, $sformatf("stage 1 entry of copy kind %0d not placed", copy));
  end

  // Starting values of the rows that the traffic updates. Two shapes start at zero so that
  // their cells move: the 32-bit one adds only while its cell is below an operand that may
  // stay small, and the 64-bit pair raises its high cell only from below 0x4000 while its low
  // cell, with a steady operand, returns to its start every second packet.
  u_sprog.now = egr_time;
  for (int k = 0; k < NUM_STAGES; k++) begin
    for (int s = 0; s < NUM_SALU; s++) begin
      salu_instr_t instr;
      instr = u_sprog.add_compare(2 * k + s, 0, 0);
      u_sprog.row_write(k, s ? TBL_SALU1 : TBL_SALU0, u_sprog.unit_row(
                        egr_index[k], instr.ctrl.width, instr.ctrl.paired),
                        ((2 * k + s) % 8 == 2 || (2 * k + s) % 8 == 3) ? '0 : u_sprog.random_row());
    end
  end
  // about 40 bytes per time unit offered against 10 and 25 committed and peak in stage 2, and
  // 20 and 35 in the color-aware meter of stage 6
  u_sprog.row_write(2, TBL_METER, egr_index[2] % METER_ROWS, u_sprog.meter_profile(
                    4'd8, 12'hA00, 4'd9, 12'hC80, 24'd4000, 24'd8000, 1'b0));
  u_sprog.row_write(6, TBL_METER, egr_index[6] % METER_ROWS, u_sprog.meter_profile(
                    4'd9, 12'hA00, 4'd10, 12'h8C0, 24'd6000, 24'd12000, 1'b1));

  tb.u_drv.wait_cmd_idle();
  tb.u_drv.wait_idle();
endtask

// The parse mode changes only while the block is idle, so the block is disabled and drained
// first. Each packet's latency is then checked against the model's.
task automatic egr_mode(input bit deep, input int unsigned formula);
  /*verilator no_inline_task*/
  tb.u_drv.set_ctrl(1'b0, tb.u_sb.model.deep_mode(), 4'd0);
  tb.u_drv.wait_cmd_idle();
  tb.u_drv.wait_idle();
  tb.u_drv.set_ctrl(1'b0, deep, 4'd0);
  tb.u_drv.set_ctrl(1'b1, deep, 4'd0);
  expect_that(tb.u_sb.model.program_latency() == formula, $sformatf(
              "model latency %0d, formula %0d", tb.u_sb.model.program_latency(), formula));
  tb.u_sb.new_program(tb.u_sb.model.program_latency());
  tb.u_sb.clear_latency();
endtask

// every kind of copy, deep parses, bad headers and drops
task automatic egr_mixed(input int unsigned count);
  /*verilator no_inline_task*/
  for (int i = 0; i < count; i++) begin
    int unsigned vlans;
    bit          bad;
    vlans = ($urandom_range(9, 0) == 0) ? $urandom_range(10, 1) : 0;
    bad   = $urandom_range(19, 0) == 0;
    egr_send(egr_header(egr_pick_copy(), vlans, bad), vlans, bad);
  end
endtask

// an egress header: the packet as queued, the ingress word and the TM's fields
function automatic hdr_in_t egr_header(int unsigned copy, int unsigned vlans, bit bad);
  pkt_desc_t   d;
  hdr_in_t     h;
  tm_meta_t    word;
  int unsigned bad_kind;
  d = u_prog.base_desc();
  d.proto = 8'd17;
  d.vlans = vlans;

  // Dequeue times mostly rise, and one in ten steps back, so the meter time holds its maximum.
  // Arrival and enqueue times trail by random and unordered amounts.
  if ($urandom_range(9, 0) == 0) egr_time -= 48'($urandom_range(50, 1));
  else egr_time += 48'($urandom_range(40, 1));
  h = build_packet(d, egr_time, 9'($urandom_range(511, 0)));
  h = random_tm_fields(h);
  h.copy = 2'(copy);
  h.rid = (copy == COPY_MCAST) ? RID_W'($urandom_range(65535, 1)) : '0;
  h.enq_timestamp = h.timestamp - 48'($urandom_range(200000, 0));
  word = tm_meta_t'(h.meta);
  word.timestamp = h.enq_timestamp - 48'($urandom_range(5000, 0));
  word.color = 8'($urandom_range(2, 0));
  h.meta = word;
  if (bad) begin
    bad_kind = $urandom_range(2, 0);
    case (bad_kind)
      0: h.byte_count = '0;
      1: h.byte_count = HDR_LEN_W'($urandom_range(511, HDR_BYTES + 1));
      default: begin
        h.pkt_len = PKT_LEN_W'($urandom_range(60, 1));
        h.byte_count = HDR_LEN_W'(h.pkt_len + $urandom_range(100, 1));
      end
    endcase
  end
  return h;
endfunction

function automatic void egr_send(hdr_in_t h, int vlans, bit bad);
  egr_sent_t s;
  bit [47:0] advance;
  advance = h.timestamp - egr_meter_time;
  if (!egr_meter_time_set || !advance[47]) egr_meter_time = h.timestamp;
  else egr_meter_back++;
  egr_meter_time_set = 1'b1;
  s.hdr = h;
  s.meter_time = egr_meter_time;
  s.vlans = vlans;
  s.bad = bad;
  egr_sent_q.push_back(s);
  send(h);
endfunction

function automatic int unsigned egr_pick_copy();
  int unsigned pick;
  pick = $urandom_range(99, 0);
  if (pick < 40) return COPY_ORIGINAL;
  if (pick < 70) return COPY_MCAST;
  if (pick < 95) return COPY_MIRROR;
  return 3;
endfunction

// expected header bytes, with a mask of the bytes that the stimulus decides
function automatic void egr_push(ref byte unsigned bytes[$], ref bit known[$],
                                 input bit [31:0] value, input int unsigned width,
                                 input bit is_known);
  for (int b = width - 1; b >= 0; b--) begin
    bytes.push_back(value[8*b+:8]);
    known.push_back(is_known);
  end
endfunction

function automatic bit [31:0] egr_intrinsic(egr_sent_t s, int unsigned cont, output bit is_known);
  tm_meta_t word;
  word = tm_meta_t'(s.hdr.meta);
  is_known = 1'b1;
  case (cont)
    C_TS_LO: return s.hdr.timestamp[31:0];
    C_TS_HI: return 32'(s.hdr.timestamp[47:32]);
    C_MTIME_LO: return s.meter_time[31:0];
    C_MTIME_HI: return 32'(s.meter_time[47:32]);
    C_IN_PORT: return 32'(word.in_port);
    C_PKT_LEN: return 32'(s.hdr.pkt_len);
    C_BYTE_COUNT: return 32'(s.hdr.byte_count);
    C_EGRESS_PORT: return 32'(s.hdr.port);
    C_MIRROR: return 32'(word.mirror);
    C_MCAST: return 32'(word.mcast);
    C_QUEUE: return 32'(s.hdr.queue);
    C_FLAGS: return 32'(s.hdr.deq_depth > EGR_DROP_DEPTH);
    C_ARRIVAL_LO: return word.timestamp[31:0];
    C_ARRIVAL_HI: return 32'(word.timestamp[47:32]);
    C_ENQ_TS_LO: return s.hdr.enq_timestamp[31:0];
    C_ENQ_TS_HI: return 32'(s.hdr.enq_timestamp[47:32]);
    C_ENQ_DEPTH: return 32'(s.hdr.enq_depth);
    C_DEQ_DEPTH: return 32'(s.hdr.deq_depth);
    C_RID: return 32'(s.hdr.rid);
    C_COPY: return 32'(s.hdr.copy);
    C_IN_PARSE_ERR: return 32'(word.parse_err);
    C_PARSE_ERR: begin
      is_known = s.bad || s.vlans == 0;
      return s.bad ? 32'(PERR_BAD_HDR) : 32'(PERR_NONE);
    end
    C_PAYLOAD_OFF: begin
      is_known = s.bad || s.vlans == 0;
      return s.bad ? 0 : EGR_PARSED_BYTES;
    end
    default: begin
      if (cont >= W_BASE + USER_META_FIRST_W && cont < W_BASE + USER_META_FIRST_W + NUM_USER_META)
        return word.user[cont-W_BASE-USER_META_FIRST_W];
      // the color after the meters
      is_known = 1'b0;
      return 0;
    end
  endcase
endfunction

function automatic void egr_report(string msg);
  egr_bad++;
  if (egr_bad <= 10) tb_error($sformatf("egress: packet %0d %s", egr_checked, msg));
endfunction

// every transmitted packet against the stimulus, apart from the model
function automatic void egr_check(bit [HDR_BITS-1:0] hdr, bit [HDR_LEN_W-1:0] hdr_len,
                                  bit [META_BITS-1:0] meta_bits);
  egr_sent_t           s;
  tm_meta_t            meta;
  tm_meta_t            word;
  byte unsigned        bytes    [$];
  bit                  known    [$];
  bit                  is_known;
  bit           [31:0] value;
  bit                  drop;
  int unsigned         length;
  if (egr_sent_q.size() == 0) begin
    egr_report("transmitted with no header sent");
    return;
  end
  s = egr_sent_q.pop_front();
  meta = tm_meta_t'(meta_bits);
  word = tm_meta_t'(s.hdr.meta);
  drop = s.hdr.deq_depth > EGR_DROP_DEPTH;
  if (egr_selftest && egr_checked == 10) drop = !drop;

  if (s.hdr.copy == COPY_MIRROR) begin
    egr_push(bytes, known, EGR_ENCAP_WORD0, 4, 1'b1);
    egr_push(bytes, known, EGR_ENCAP_WORD1, 4, 1'b1);
    egr_push(bytes, known, 32'(EGR_ENCAP_TYPE_VALUE), 2, 1'b1);
    egr_push(bytes, known, 32'(word.mirror), 2, 1'b1);
  end
  egr_push(bytes, known, 32'(EGR_COPY_TAG_VALUE[s.hdr.copy]), 1, 1'b1);
  if (s.hdr.copy == COPY_MCAST) egr_push(bytes, known, 32'(s.hdr.rid), 2, 1'b1);
  for (int i = 0; i < EGR_INTRINSICS; i++) begin
    if (EGR_INTRINSIC_LIST[i] == C_DIGEST_TYPE) continue;
    value = egr_intrinsic(s, EGR_INTRINSIC_LIST[i], is_known);
    egr_push(bytes, known, value, cont_width(EGR_INTRINSIC_LIST[i]) / 8, is_known);
  end
  egr_push(bytes, known, 32'(word.color), 1, 1'b1);
  for (int k = 0; k < NUM_STAGES; k++) egr_push(bytes, known, 32'(8'hA0 + k), 1, 1'b1);
  for (int i = 0; i < 2 * NUM_STAGES; i++) egr_push(bytes, known, 0, 2, 1'b0);
  length = bytes.size();
  if (!s.bad && s.vlans == 0) begin
    for (int i = 0; i < EGR_PARSED_BYTES; i++)
    egr_push(bytes, known, 32'(s.hdr.data[8*i+:8]), 1, 1'b1);
    length = bytes.size();
  end else if (!s.bad) begin
    length = 0;
  end

  if (length != 0 && hdr_len != HDR_LEN_W'(length))
    egr_report($sformatf("header length %0d, %0d expected", hdr_len, length));
  foreach (bytes[i]) begin
    if (known[i] && i < int'(hdr_len) && hdr[8*i+:8] != bytes[i]) begin
      egr_report($sformatf("header byte %0d is %02h, %02h expected", i, hdr[8*i+:8], bytes[i]));
      break;
    end
  end

  if (meta.egress_port != s.hdr.port) egr_report("egress_port is not the copy's port");
  if (meta.egress_queue != 8'(s.hdr.queue)) egr_report("egress_queue is not the queue");
  if (meta.drop != drop)
    egr_report($sformatf("drop %0d at dequeue depth %04h", meta.drop, s.hdr.deq_depth));
  if (meta.mirror != word.mirror || meta.mcast != word.mcast)
    egr_report("mirror or mcast differs from the ingress word");
  if (meta.timestamp != s.hdr.timestamp) egr_report("timestamp is not the dequeue time");
  if (meta.in_port != word.in_port) egr_report("in_port differs from the ingress word");
  if (meta.pkt_len != s.hdr.pkt_len || meta.byte_count != s.hdr.byte_count)
    egr_report("pkt_len or byte_count differs from the header");
  if (meta.user != word.user) egr_report("user differs from the ingress word");
  if (meta.digest_type != '0) egr_report("digest_type not zero");
  if (meta.reserved != '0) egr_report("reserved bits set");
  if (meta.emitted_len != hdr_len) egr_report("emitted_len differs from the header length");
  if (s.bad && (meta.parse_err != PERR_BAD_HDR || meta.payload_off != '0))
    egr_report("bad header without BAD_HDR and payload offset 0");
  if (!s.bad && s.vlans == 0 && (meta.parse_err != PERR_NONE ||
                                 meta.payload_off != HDR_LEN_W'(EGR_PARSED_BYTES)))
    egr_report("clean parse expected");

  egr_checked++;
  egr_kind_seen[s.hdr.copy]++;
  if (meta.drop) egr_drops_seen++;
  if (s.bad) egr_bad_hdr_seen++;
  egr_color_seen[meta.color[1:0]]++;
endfunction

initial egr_selftest = $test$plusargs("egr_selftest");

always @(posedge tb.clk) begin
  if (egr_watch && tb.rst_n && tb.tm_valid) egr_check(tb.tm_hdr, tb.tm_hdr_len, tb.tm_meta);
end

task automatic test_egress();
  /*verilator no_inline_task*/
  int unsigned        packets = 20000;
  int unsigned        mixed = 800;
  int                 shallow_min;
  int                 shallow_max;
  longint             clocks;
  longint             out_span;
  longint             out_gaps;
  logic        [31:0] id;
  int unsigned        reads;

  if (tb.DIRECTION != DIR_EGRESS) begin
    tb_error("egress: the test needs the egress bench");
    finish(1);
  end
  start(512, 100, 16, 0, 100);
  tb.u_drv.rd(GLOBAL_BASE + 20'(REG_ID), id);
  expect_that(id == ID_EGRESS_VALUE, $sformatf("ID %08h", id));
  egr_load();
  egr_watch = 1'b1;

  // half of the mixed traffic in shallow mode, where a parse of more than 8 transitions ends
  // with DEPTH, with gaps and few credits
  egr_mode(1'b0, EGR_LATENCY_SHALLOW);
  tb.u_src.gap_pct = 20;
  egr_mixed(mixed / 2);
  drain();
  shallow_min = tb.u_sb.lat_min;
  shallow_max = tb.u_sb.lat_max;
  $display("test: egress shallow program latency %0d..%0d clocks, formula %0d, limit 160",
           shallow_min, shallow_max, EGR_LATENCY_SHALLOW);
  expect_that(shallow_min == EGR_LATENCY_SHALLOW && shallow_max == EGR_LATENCY_SHALLOW,
              "shallow latency");

  // the rest in deep mode
  egr_mode(1'b1, EGR_LATENCY);
  egr_mixed(mixed - mixed / 2);
  drain();
  $display(
      "test: egress copies original %0d mcast %0d mirror %0d kind 3 %0d, drops %0d, bad headers %0d, meter time held %0d times",
      egr_kind_seen[0], egr_kind_seen[1], egr_kind_seen[2], egr_kind_seen[3], egr_drops_seen,
      egr_bad_hdr_seen, egr_meter_back);
  expect_that(
      egr_kind_seen[0] > 0 && egr_kind_seen[1] > 0 && egr_kind_seen[2] > 0 && egr_kind_seen[3] > 0,
      "a kind of copy was never sent");
  expect_that(egr_drops_seen > 0 && egr_bad_hdr_seen > 0 && egr_meter_back > 0,
              "no drop, bad header or backward dequeue time");
  expect_that(err_seen[4] == egr_bad_hdr_seen, "BAD_HDR count at the transmit port");

  // back to back, every SALU on one index every clock
  tb.u_src.gap_pct = 0;
  u_sprog.measure_begin(packets);
  tb.u_tm.clear_stats();
  tb.u_tm.count_gaps = 1'b1;
  for (int i = 0; i < packets; i++) egr_send(egr_header(egr_pick_copy(), 0, 1'b0), 0, 1'b0);
  drain();
  tb.u_tm.count_gaps = 1'b0;

  clocks = u_sprog.measure_last - u_sprog.measure_first + 1;
  out_span = tb.u_tm.last_out - tb.u_tm.first_out + 1;
  out_gaps = out_span - tb.u_tm.out_count;
  $display(
      "test: egress_throughput packets %0d clocks %0d stalls %0d bubbles %0d, TX outputs %0d over %0d clocks, %0d bubbles, latency %0d..%0d",
      u_sprog.measure_accepts, clocks, u_sprog.measure_stalls, u_sprog.measure_bubbles,
      tb.u_tm.out_count, out_span, out_gaps, tb.u_sb.lat_min, tb.u_sb.lat_max);
  $display("test: egress deep program latency %0d..%0d clocks, formula %0d, limit 160",
           tb.u_sb.lat_min, tb.u_sb.lat_max, EGR_LATENCY);
  expect_that(u_sprog.measure_accepts == packets, $sformatf(
              "%0d headers accepted, %0d sent", u_sprog.measure_accepts, packets));
  expect_that(u_sprog.measure_stalls == 0, $sformatf(
              "%0d stalls on the header port", u_sprog.measure_stalls));
  expect_that(u_sprog.measure_bubbles == 0 && clocks == packets, $sformatf(
              "%0d bubbles on the header port", u_sprog.measure_bubbles));
  expect_that(tb.u_tm.out_count == packets && out_gaps == 0, $sformatf(
              "%0d transmit outputs with %0d bubbles", tb.u_tm.out_count, out_gaps));
  expect_that(
      tb.u_sb.lat_min == EGR_LATENCY && tb.u_sb.lat_max == EGR_LATENCY && EGR_LATENCY <= 160,
      "deep latency");

  // every SALU moved its cell away from the starting value
  for (int k = 0; k < NUM_STAGES; k++) begin
    for (int s = 0; s < NUM_SALU; s++) begin
      salu_instr_t instr;
      int unsigned row;
      instr = u_sprog.add_compare(2 * k + s, 0, 0);
      row   = u_sprog.unit_row(egr_index[k], instr.ctrl.width, instr.ctrl.paired);
      expect_that(tb.u_sb.model.salu_row(k, s, row) != u_sprog.written[k][s][row], $sformatf(
                  "stage %0d SALU %0d row %0d never changed", k, s, row));
    end
  end

  $display("test: egress %0d packets checked against the stimulus, %0d differ, colors %0d %0d %0d",
           egr_checked, egr_bad, egr_color_seen[0], egr_color_seen[1], egr_color_seen[2]);
  expect_that(egr_checked == mixed + packets && egr_sent_q.size() == 0, $sformatf(
              "%0d packets checked against the stimulus, %0d sent", egr_checked, mixed + packets));
  expect_that(egr_bad == 0, "transmitted packets differ from the stimulus");
  expect_that(egr_color_seen[0] > 0 && egr_color_seen[1] > 0 && egr_color_seen[2] > 0,
              "the meters never gave one of the colors");

  // stateful rows against the model, with the block disabled and idle
  tb.u_drv.set_ctrl(1'b0, 1'b1, 4'd0);
  tb.u_drv.wait_cmd_idle();
  tb.u_drv.wait_idle();
  u_sprog.compare_arrays();
  expect_that(u_sprog.compare_rows == u_sprog.all_rows(), $sformatf(
              "%0d stateful rows compared", u_sprog.compare_rows));
  expect_that(u_sprog.compare_bad == 0, $sformatf(
              "%0d stateful rows differ from the model", u_sprog.compare_bad));
  expect_that(u_sprog.active_changed > 0, "packets changed no row that the test had written");
  u_sprog.read_touched(reads);
  expect_that(reads > 0, "the model marks no row as touched");
  check_counters();
  finish(mixed + packets);
endtask

task automatic dispatch_egress(input string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "egress": test_egress();
    default:  found = 1'b0;
  endcase
endtask
