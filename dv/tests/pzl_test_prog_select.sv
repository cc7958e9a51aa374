module pzl_test_prog_select
  import pzl_pkg::*;
  import pzl_phv_pkg::*;
  import pzl_cfg_pkg::*;
  import pzl_model_pkg::*;
  import pzl_tb_pkg::*;
();

  // the two selector tables of the L2/L3 program: next hop behind the IPv4 route, then port
  localparam int unsigned ECMP = 0;
  localparam int unsigned LAG = 1;
  localparam int unsigned ECMP_STAGE = 5;
  localparam int unsigned LAG_STAGE = 8;

  localparam int unsigned CEcmpDesc = W_BASE + 20;
  localparam int unsigned CLagDesc = W_BASE + 21;
  localparam int unsigned CPortTag = W_BASE + 52;
  localparam int unsigned CHopTag = W_BASE + 53;

  localparam int unsigned ACT_HOP = 20;
  localparam int unsigned ACT_HOP_BACKUP = 21;
  localparam int unsigned ACT_HOP_MISS = 22;
  localparam int unsigned ACT_PORT = 24;
  localparam int unsigned ACT_PORT_BACKUP = 25;
  localparam int unsigned ACT_PORT_MISS = 26;
  localparam int unsigned ROUTE_DESC_FIELD = 4;
  localparam int unsigned HOP_AD = 400;
  localparam int unsigned PORT_AD = 600;
  localparam int unsigned KEY_LEN = 13;

  localparam int unsigned NUM_HOPS = 16;
  localparam int unsigned LAG_PORTS = 4;
  localparam int unsigned PORT_BASE = 128;
  localparam int unsigned BUCKETS = 1 << SEL_IDX_W;
  localparam int unsigned MISS_CODE = 16'hFFFF;

  // ECMP groups; the size-14 and size-15 descriptors hold every bucket of the table
  localparam int unsigned GMain = 0;
  localparam int unsigned GSpread = 1;
  localparam int unsigned GSingle = 2;
  localparam int unsigned GPair = 3;
  localparam int unsigned GSlot = 4;
  localparam int unsigned GWhole = 5;
  localparam int unsigned GWhole15 = 6;
  localparam int unsigned NUM_GROUPS = 7;

  // next hops of the groups, the one added later, and their liveness indices
  localparam int unsigned MAIN_HOPS = 6;
  localparam int unsigned SPREAD_FIRST = 6;
  localparam int unsigned SINGLE_HOP = 10;
  localparam int unsigned PAIR_FIRST = 11;
  localparam int unsigned SLOT_HOP = 13;
  localparam int unsigned NEW_HOP = 14;
  localparam int unsigned HOP_LIVE[NUM_HOPS] = '{
      60,
      65,
      70,
      75,
      80,
      85,
      200,
      233,
      266,
      299,
      320,
      352,
      383,
      480,
      70,
      511
  };

  function automatic int unsigned hop_live(int unsigned hop);
    return HOP_LIVE[hop];
  endfunction

  function automatic int unsigned stage_of(int unsigned t);
    return (t == ECMP) ? ECMP_STAGE : LAG_STAGE;
  endfunction

  typedef struct {
    int unsigned size;
    int unsigned base;
    bit [31:0]   word;
  } group_t;

  // the test's own copy of the bucket tables, liveness and descriptors
  sel_bucket_t bucket[2][2][BUCKETS];
  bit [LIVE_BITS-1:0] live[2];
  bit row_used[2][EXACT_ROWS];
  group_t group[NUM_GROUPS];
  int unsigned route_group[int unsigned];
  bit [31:0] lag_desc[NUM_HOPS];
  bit [31:0] seed[2][2];
  bit crc_sel[2];
  int unsigned window[2];
  int unsigned main_size = 6;
  bit full = 1'b1;

  // rows written and liveness words written, in order, for the reports
  longint row_writes = 0;
  longint live_writes = 0;

  function automatic bit [31:0] desc_word(int unsigned size, int unsigned base, bit [31:0] noise);
    bit [31:0] m = (32'h1 << ((size > SEL_SIZE_MAX) ? SEL_SIZE_MAX : size)) - 1;
    // bits under the mask and outside the two fields are ignored, so they carry noise
    return (noise & ~32'h000F_3FFF) | (32'(size) << SEL_DESC_SIZE_LSB) | ((32'(base) & ~m) & 32'h3FFF) |
        (noise & m & 32'h3FFF);
  endfunction

  function automatic bit [31:0] select_word(int unsigned t);
    return (32'(window[t]) << 16) | (32'(crc_sel[t]) << 8) | 32'((t == ECMP) ? CEcmpDesc : CLagDesc);
  endfunction

  function automatic int unsigned port_of(int unsigned hop, int unsigned j);
    return PORT_BASE + LAG_PORTS * hop + j;
  endfunction

  function automatic sel_bucket_t make_bucket(int unsigned t, int unsigned member, bit backup,
                                              int reserved = -1);
    sel_bucket_t b;
    b.valid = 1'b1;
    if (t == ECMP) begin
      b.action   = ACTION_ID_W'(backup ? ACT_HOP_BACKUP : ACT_HOP);
      b.ad_addr  = AD_ADDR_W'(HOP_AD + member);
      b.live_idx = LIVE_IDX_W'(HOP_LIVE[member]);
    end else begin
      b.action   = ACTION_ID_W'(backup ? ACT_PORT_BACKUP : ACT_PORT);
      b.ad_addr  = AD_ADDR_W'(PORT_AD + member);
      b.live_idx = LIVE_IDX_W'(member);
    end
    b.reserved = (reserved < 0) ? 13'($urandom) : 13'(reserved);
    return b;
  endfunction

  // member named by a bucket: next hop for ECMP, port for LAG
  function automatic int unsigned member_of(int unsigned t, sel_bucket_t b);
    return b.ad_addr - ((t == ECMP) ? HOP_AD : PORT_AD);
  endfunction

  function automatic void set_bucket(int unsigned t, int unsigned way, int unsigned index,
                                     sel_bucket_t b);
    bucket[t][way][index] = b;
    row_used[t][index>>SEL_SLOT_W] = 1'b1;
  endfunction

  // groups of the program; the main group holds 64 buckets in the CI form and 512 in the full one
  function automatic void configure();
    full = !$test$plusargs("sel_ci");
    main_size = full ? 9 : 6;
    group[GMain] = '{main_size, full ? 16'h0200 : 16'h0040, 0};
    group[GSpread] = '{4, 16'h0010, 0};
    group[GSingle] = '{0, 16'h0005, 0};
    group[GPair] = '{1, 16'h0002, 0};
    group[GSlot] = '{1, 16'h0000, 0};
    group[GWhole] = '{14, 16'h1234, 0};
    group[GWhole15] = '{15, 16'h2BCD, 0};
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group[g].word = desc_word(group[g].size, group[g].base, (g == GSingle) ? 32'h0 : $urandom);
    end
    crc_sel = '{1'b0, 1'b1};
    window  = '{0, full ? 31 : 18};
  endfunction

  // routes 0 to 47 of the L2/L3 program, by group
  function automatic void assign_routes(int unsigned num_ips);
    int unsigned plan  [NUM_GROUPS] = '{14, 14, 4, 4, 4, 4, 4};
    int unsigned r = 0;
    route_group.delete();
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int unsigned i = 0; i < plan[g] && r < num_ips; i++) route_group[r++] = g;
    end
  endfunction

  function automatic bit [31:0] route_desc(int unsigned route);
    return route_group.exists(route) ? group[route_group[route]].word : 32'h0;
  endfunction

  function automatic void clear_table(int unsigned t);
    for (int unsigned w = 0; w < 2; w++) begin
      for (int unsigned i = 0; i < BUCKETS; i++) bucket[t][w][i] = '0;
    end
    for (int unsigned r = 0; r < EXACT_ROWS; r++) row_used[t][r] = 1'b0;
  endfunction

  // bucket layouts at load
  function automatic void layout_ecmp();
    int unsigned n;
    int unsigned base;
    clear_table(ECMP);

    // main group: primaries round robin, backups another member drawn along the group
    n = 1 << group[GMain].size;
    base = group[GMain].base;
    for (int unsigned b = 0; b < n; b++) begin
      int unsigned p = b % MAIN_HOPS;
      int unsigned k = (p + 1 + (b / MAIN_HOPS) % (MAIN_HOPS - 1)) % MAIN_HOPS;
      set_bucket(ECMP, 0, base + b, make_bucket(ECMP, p, 1'b0));
      set_bucket(ECMP, 1, base + b, make_bucket(ECMP, k, 1'b1));
    end

    // bucket b to next hop b mod 4 in both stages, the case where equal hashes tie port to hop
    for (int unsigned b = 0; b < 16; b++) begin
      set_bucket(ECMP, 0, group[GSpread].base + b, make_bucket(ECMP, SPREAD_FIRST + b % 4, 1'b0));
      set_bucket(ECMP, 1, group[GSpread].base + b, make_bucket(
                 ECMP, SPREAD_FIRST + (b + 1) % 4, 1'b1));
    end

    // row 0: two-bucket groups in slots 0 and 1 and in 2 and 3, the one-bucket group in slot 5
    set_bucket(ECMP, 0, 0, make_bucket(ECMP, SLOT_HOP, 1'b0));
    set_bucket(ECMP, 0, 1, make_bucket(ECMP, SLOT_HOP, 1'b0));
    set_bucket(ECMP, 1, 0, make_bucket(ECMP, SINGLE_HOP, 1'b1));
    set_bucket(ECMP, 1, 1, make_bucket(ECMP, SINGLE_HOP, 1'b1));
    set_bucket(ECMP, 0, 2, make_bucket(ECMP, PAIR_FIRST, 1'b0));
    set_bucket(ECMP, 0, 3, make_bucket(ECMP, PAIR_FIRST + 1, 1'b0));
    set_bucket(ECMP, 1, 2, make_bucket(ECMP, PAIR_FIRST + 1, 1'b1));
    set_bucket(ECMP, 1, 3, make_bucket(ECMP, PAIR_FIRST, 1'b1));
    set_bucket(ECMP, 0, 5, make_bucket(ECMP, SINGLE_HOP, 1'b0));
    set_bucket(ECMP, 1, 5, make_bucket(ECMP, PAIR_FIRST, 1'b1));
    // slot 4: a live member but no valid bit, slot 6 a backup alone
    bucket[ECMP][0][4] = make_bucket(ECMP, SLOT_HOP, 1'b0);
    bucket[ECMP][0][4].valid = 1'b0;
    set_bucket(ECMP, 1, 6, make_bucket(ECMP, SINGLE_HOP, 1'b1));
  endfunction

  // one group of 16 buckets per next hop, ports round robin, backup the next port
  function automatic void layout_lag();
    clear_table(LAG);
    for (int unsigned h = 0; h < NUM_HOPS; h++) begin
      int unsigned base = 16 * (h + 1);
      lag_desc[h] = desc_word(4, base, $urandom);
      for (int unsigned b = 0; b < 16; b++) begin
        set_bucket(LAG, 0, base + b, make_bucket(LAG, port_of(h, b % LAG_PORTS), 1'b0));
        set_bucket(LAG, 1, base + b, make_bucket(LAG, port_of(h, (b + 1) % LAG_PORTS), 1'b1));
      end
    end
  endfunction

  function automatic void live_at_load();
    live[ECMP] = '0;
    live[LAG]  = '0;
    for (int unsigned h = 0; h < NUM_HOPS; h++) begin
      if (h != NEW_HOP) live[ECMP][HOP_LIVE[h]] = 1'b1;
      for (int unsigned j = 0; j < LAG_PORTS; j++) live[LAG][port_of(h, j)] = 1'b1;
    end
  endfunction

  // hashing and the choice rule, as the specification gives them

  function automatic bit [EXACT_KEY_W-1:0] flow_key(pkt_desc_t d);
    bit [7:0] bytes[KEY_LEN];
    bit [EXACT_KEY_W-1:0] key = '0;
    bytes = '{
        d.src_ip[31:24],
        d.src_ip[23:16],
        d.src_ip[15:8],
        d.src_ip[7:0],
        d.dst_ip[31:24],
        d.dst_ip[23:16],
        d.dst_ip[15:8],
        d.dst_ip[7:0],
        d.sport[15:8],
        d.sport[7:0],
        d.dport[15:8],
        d.dport[7:0],
        d.proto
    };
    for (int j = 0; j < KEY_LEN; j++) key[8*j+:8] = bytes[j];
    return key;
  endfunction

  // CRC of table t and way w in bits 64t+32w+31:64t+32w
  function automatic bit [127:0] flow_hash(pkt_desc_t d);
    bit [127:0] fh;
    bit [EXACT_KEY_W-1:0] key = flow_key(d);
    for (int t = 0; t < 2; t++) begin
      fh[64*t+:32] = crc32(key ^ {4{seed[t][0]}}, HASH_POLY0);
      fh[64*t+32+:32] = crc32(key ^ {4{seed[t][1]}}, HASH_POLY1);
    end
    return fh;
  endfunction

  function automatic int unsigned bucket_index(int unsigned t, bit [127:0] fh, bit [31:0] desc);
    int unsigned size = desc[SEL_DESC_SIZE_LSB+:SEL_SIZE_W];
    int unsigned w = (window[t] > SEL_WINDOW_MAX) ? SEL_WINDOW_MAX : window[t];
    bit [SEL_IDX_W-1:0] m;
    bit [SEL_IDX_W-1:0] h;
    if (size > SEL_SIZE_MAX) size = SEL_SIZE_MAX;
    m = SEL_IDX_W'((32'h1 << size) - 1);
    h = SEL_IDX_W'(fh[64*t+32*crc_sel[t]+:32] >> w);
    return (desc[SEL_IDX_W-1:0] & ~m) | (h & m);
  endfunction

  function automatic bit usable(int unsigned t, sel_bucket_t b);
    return b.valid && live[t][b.live_idx];
  endfunction

  // 0 miss, 1 primary, 2 backup, 3 row fallback
  function automatic int unsigned choose(input int unsigned t, input int unsigned index,
                                         input bit [31:0] desc, output sel_bucket_t chosen);
    int unsigned size = desc[SEL_DESC_SIZE_LSB+:SEL_SIZE_W];
    int unsigned row = index >> SEL_SLOT_W;
    bit [SEL_SLOT_W-1:0] slot = SEL_SLOT_W'(index);
    bit [SEL_SLOT_W-1:0] own = (size >= SEL_SLOT_W) ? '0 : ~SEL_SLOT_W'((1 << size) - 1);
    chosen = '0;
    if (usable(t, bucket[t][0][index])) begin
      chosen = bucket[t][0][index];
      return 1;
    end
    if (usable(t, bucket[t][1][index])) begin
      chosen = bucket[t][1][index];
      return 2;
    end
    for (int unsigned s = 0; s < SEL_BUCKETS_PER_ROW; s++) begin
      int unsigned i = (row << SEL_SLOT_W) | s;
      if ((SEL_SLOT_W'(s) & own) == (slot & own) && usable(t, bucket[t][0][i])) begin
        chosen = bucket[t][0][i];
        return 3;
      end
    end
    return 0;
  endfunction

  // {next hop, port} of a flow routed by route, each MISS_CODE for a miss
  function automatic int member(int route, bit [127:0] fh);
    sel_bucket_t b;
    int unsigned hop;
    int unsigned port;
    if (route < 0 || !route_group.exists(route)) return int'({16'(MISS_CODE), 16'(MISS_CODE)});
    if (choose(ECMP, bucket_index(ECMP, fh, route_desc(route)), route_desc(route), b) == 0)
      return int'({16'(MISS_CODE), 16'(MISS_CODE)});
    hop = member_of(ECMP, b);
    if (choose(LAG, bucket_index(LAG, fh, lag_desc[hop]), lag_desc[hop], b) == 0)
      return int'({16'(hop), 16'(MISS_CODE)});
    port = member_of(LAG, b);
    return int'({16'(hop), 16'(port)});
  endfunction

  // table writes

  task automatic write_row(input int unsigned t, input int unsigned way, input int unsigned row);
    /*verilator no_inline_task*/
    logic [CTRL_DATA_BITS-1:0] data;
    data = '0;
    for (int unsigned s = 0; s < SEL_BUCKETS_PER_ROW; s++)
      data[SEL_BUCKET_W*s+:SEL_BUCKET_W] = bucket[t][way][(row<<SEL_SLOT_W)|s];
    tb.u_drv.table_write(stage_of(t), TBL_EXACT, 16'((way << EXACT_ROW_W) | row), data,
                         EXACT_RAM_W / 32);
    row_writes++;
  endtask

  task automatic write_live(input int unsigned t, input int unsigned word);
    /*verilator no_inline_task*/
    tb.u_drv.stage_write(stage_of(t), SREG_LIVE + 12'(4 * word), live[t][32*word+:32]);
    live_writes++;
  endtask

  // stage registers and instructions of the two tables, with the program's other stages
  task automatic load_stages();
    /*verilator no_inline_task*/
    vliw_slot_t slots[NUM_CONT];
    int unsigned sel[$];
    sel = tb.u_test.u_mprog.bytes_of_list(
        '{
            tb.u_test.u_prog.TEST_C_SRC_IP,
            tb.u_test.u_prog.TEST_C_DST_IP,
            tb.u_test.u_prog.TEST_C_SPORT,
            tb.u_test.u_prog.TEST_C_DPORT,
            tb.u_test.u_prog.TEST_C_PROTO
        }
    );

    // next hop
    tb.u_test.u_prog.stage_common(ECMP_STAGE, MATCH_SELECT, KEY_LEN, ACT_HOP_MISS, 0,
                                  ECMP_STAGE + 1, ECMP_STAGE + 1, 11'h7FF);
    tb.u_test.u_prog.key_select(ECMP_STAGE, sel);
    tb.u_drv.stage_write(ECMP_STAGE, SREG_SELECT, select_word(ECMP));
    // bucket counters: hits by bucket index, misses in the miss resource
    tb.u_drv.stage_write(ECMP_STAGE, SREG_ACTION_MAP + 12'(4 * (ACT_HOP / 4)), 32'h0040_4040);
    foreach (slots[i]) slots[i] = '0;
    slots[CHopTag]  = vslot(VOP_SET, BSRC_ACTION_DATA, 0, 0, 5'd0);
    slots[CLagDesc] = vslot(VOP_SET, BSRC_ACTION_DATA, 0, 0, 5'd2);
    slots[H_BASE+1] = vslot(VOP_SET, BSRC_ACTION_DATA, 0, 0, 5'd6);
    slots[H_BASE+2] = vslot(VOP_SET, BSRC_ACTION_DATA, 0, 0, 5'd7);
    tb.u_test.u_prog.instr_later(ECMP_STAGE, ACT_HOP, slots);
    slots[CHopTag] = vslot(VOP_SET, BSRC_ACTION_DATA, 0, 0, 5'd1);
    tb.u_test.u_prog.instr_later(ECMP_STAGE, ACT_HOP_BACKUP, slots);
    foreach (slots[i]) slots[i] = '0;
    slots[CHopTag] = vslot(VOP_SET, BSRC_IMM, 16'h7E00);
    slots[C_FLAGS] = vslot(VOP_SET, BSRC_IMM, 16'd1);
    tb.u_test.u_prog.instr_later(ECMP_STAGE, ACT_HOP_MISS, slots);

    // port
    tb.u_test.u_prog.stage_common(LAG_STAGE, MATCH_SELECT, KEY_LEN, ACT_PORT_MISS, 0, LAG_STAGE + 1,
                                  LAG_STAGE + 1, 11'h7FF);
    tb.u_test.u_prog.key_select(LAG_STAGE, sel);
    tb.u_drv.stage_write(LAG_STAGE, SREG_SELECT, select_word(LAG));
    foreach (slots[i]) slots[i] = '0;
    slots[C_EGRESS_PORT] = vslot(VOP_SET, BSRC_ACTION_DATA, 0, 0, 5'd0);
    slots[CPortTag] = vslot(VOP_SET, BSRC_ACTION_DATA, 0, 0, 5'd1);
    tb.u_test.u_prog.instr_later(LAG_STAGE, ACT_PORT, slots);
    slots[CPortTag] = vslot(VOP_SET, BSRC_ACTION_DATA, 0, 0, 5'd2);
    tb.u_test.u_prog.instr_later(LAG_STAGE, ACT_PORT_BACKUP, slots);
    foreach (slots[i]) slots[i] = '0;
    slots[CPortTag] = vslot(VOP_SET, BSRC_IMM, 16'h7F00);
    slots[C_FLAGS]  = vslot(VOP_SET, BSRC_IMM, 16'd1);
    tb.u_test.u_prog.instr_later(LAG_STAGE, ACT_PORT_MISS, slots);

    for (int t = 0; t < 2; t++) begin
      seed[t][0] = tb.u_test.u_prog.seeds[stage_of(t)][0];
      seed[t][1] = tb.u_test.u_prog.seeds[stage_of(t)][1];
    end
  endtask

  // liveness words of every member, before the flip that enables the tables
  task automatic load_live();
    /*verilator no_inline_task*/
    live_at_load();
    for (int t = 0; t < 2; t++) begin
      for (int unsigned n = 0; n < LIVE_WORDS; n++) if (live[t][32*n+:32] != 0) write_live(t, n);
    end
  endtask

  task automatic load_action_data();
    /*verilator no_inline_task*/
    for (int unsigned h = 0; h < NUM_HOPS; h++) begin
      tb.u_drv.ad_write(ECMP_STAGE, HOP_AD + h, {
                        128'd0,
                        16'(16'h0100 + h),
                        16'(16'h5E00 | h),
                        lag_desc[h],
                        32'hB000_0000 | 32'(h),
                        32'hA000_0000 | 32'(h)
                        });
      for (int unsigned j = 0; j < LAG_PORTS; j++) begin
        int unsigned p = port_of(h, j);
        tb.u_drv.ad_write(LAG_STAGE, PORT_AD + p, {
                          160'd0, 32'hD000_0000 | 32'(p), 32'hC000_0000 | 32'(p), 16'd0, 16'(p)});
      end
    end
  endtask

  task automatic load_buckets();
    /*verilator no_inline_task*/
    for (int t = 0; t < 2; t++) begin
      for (int unsigned r = 0; r < EXACT_ROWS; r++) begin
        if (row_used[t][r]) begin
          write_row(t, 0, r);
          write_row(t, 1, r);
        end
      end
    end
  endtask

  // table state of the whole program, drawn before the program is loaded
  function automatic void plan(int unsigned num_ips);
    configure();
    assign_routes(num_ips);
    layout_ecmp();
    layout_lag();
  endfunction

endmodule
