// ternary tables retargeted by flips

localparam int unsigned TF_STAGE = 5;
localparam logic [NUM_STAGES-1:0] TF_MASK = 12'h020;
localparam int unsigned TF_POOL = 16;
localparam int unsigned TF_ROW_BASE = 1000;
localparam int unsigned TF_ROWS = 64;
localparam int unsigned TF_NEXT_EN = 9;
localparam int unsigned TF_FEED = 48;

// table 0 is unchained and counted in entries, table 1 chained and counted in pairs
localparam int unsigned TF_LEN[2] = '{13, 36};
localparam int unsigned TF_UNITS[2] = '{256, 128};
localparam int unsigned TF_HIT_NEXT[2] = '{6, 7};
localparam int unsigned TF_MISS_NEXT[2] = '{7, 6};
localparam int unsigned TF_MISS_ROW[2] = '{300, 301};

// action ids: contents of table 0 and table 1, decoys, and the miss action of each table
localparam int unsigned TF_ACT_TABLE[2] = '{1, 2};
localparam int unsigned TF_ACT_DECOY = 3;
localparam int unsigned TF_ACT_MISS[2] = '{4, 5};

// two regions per table; the second region of each runs past the end of the block
localparam int unsigned TF_FIRST[2][2] = '{'{96, 232}, '{16, 112}};
localparam int unsigned TF_COUNT[2][2] = '{'{40, 60}, '{20, 40}};

// decoys below every region, in the units of their own table
localparam int unsigned TF_LOW_DECOYS[2][4] = '{'{0, 2, 5, 7}, '{4, 5, 6, 7}};

sel_list_t   tf_sel             [2];
pkt_desc_t   tf_pool            [$];
int unsigned tf_place           [2];
bit          tf_bank            [2];
bit          tf_feeding;

// outcomes at the TM port per table, by action id of the stage, and packets the region decided
bit          tf_counting = 1'b0;
longint      tf_pkts            [2];
longint      tf_actions         [2] [8];
longint      tf_outside         [2];
longint      tf_model_pkts;

// the last phases: a count of 0 in each bank, then a chained region that starts past the end
localparam int unsigned TF_END_FIRST[3] = '{77, 177, 200};
localparam int unsigned TF_END_COUNT[3] = '{0, 0, 5};
int          tf_end_phase = -1;
int unsigned tf_end_table      [3];
longint      tf_end_pkts       [3];
longint      tf_end_actions    [3] [8];

function automatic int unsigned tf_table_of(bit bank);
  return (bank == tf_bank[0]) ? 0 : 1;
endfunction

always @(posedge tb.clk) begin
  if (tb.rst_n && tb.tm_valid && (tf_counting || tf_end_phase >= 0)) begin
    tm_meta_t m;
    bit [31:0] tag;
    int unsigned t;
    m   = tm_meta_t'(tb.tm_meta);
    t   = tf_table_of(m.bank[TF_STAGE]);
    tag = '0;
    void'(u_mprog.observed(tb.tm_hdr, TAG_FIRST + TF_STAGE, tag));
    if (tf_counting) begin
      tf_pkts[t]++;
      tf_actions[t][tag[14:12]]++;
    end else begin
      tf_end_pkts[tf_end_phase]++;
      tf_end_actions[tf_end_phase][tag[14:12]]++;
    end
  end
end

// packets for which a search of the whole table would give another result
always @(negedge tb.clk) begin
  if (tf_counting && tb.u_sb.pkts_in != tf_model_pkts) begin
    int unsigned t;
    t = tf_table_of(tb.u_sb.model.active[TF_STAGE]);
    if (tb.u_sb.model.last_result[TF_STAGE].tern_outside) tf_outside[t]++;
    tf_model_pkts = tb.u_sb.pkts_in;
  end
end

function automatic bit [TERN_KEY_W-1:0] tf_key(int unsigned t, pkt_desc_t d);
  phv_bits_t  data;
  phv_valid_t valid;
  u_mprog.parsed_phv(d, data, valid);
  return u_mprog.key_of(data, tf_sel[t], TF_LEN[t]);
endfunction

function automatic pkt_desc_t tf_flow();
  return tf_pool[$urandom_range(TF_POOL-1, 0)];
endfunction

// a random mask over the first bytes of a half, clear above them
function automatic bit [TERN_W-1:0] tf_mask(int unsigned bytes);
  bit [TERN_W-1:0] mask = '0;
  for (int unsigned j = 0; j < bytes; j++) begin
    int unsigned pick = $urandom_range(99, 0);
    if (pick < 55) mask[8*j+:8] = 8'hFF;
    else if (pick >= 80) mask[8*j+:8] = 8'($urandom);
  end
  return mask;
endfunction

function automatic tern_action_t tf_act(int unsigned action, int unsigned entry, bit valid);
  tern_action_t a;
  a = '0;
  a.valid = valid;
  a.action = 5'(action);
  a.ad_addr = 12'(TF_ROW_BASE + entry % TF_ROWS);
  a.res_idx = 14'(entry);
  if ($urandom_range(99, 0) < 15) begin
    a.next_en = 1'b1;
    a.next_table = 4'(TF_NEXT_EN);
  end
  return a;
endfunction

// last unit of a region, cut at the end of the block
function automatic int unsigned tf_last(int unsigned t, int unsigned place);
  int unsigned stop = TF_FIRST[t][place] + TF_COUNT[t][place];
  return ((stop > TF_UNITS[t]) ? TF_UNITS[t] : stop) - 1;
endfunction

function automatic int unsigned tf_random_unit(int unsigned t);
  return $urandom_range(tf_last(t, tf_place[t]), TF_FIRST[t][tf_place[t]]);
endfunction

// unchained entry from one flow of the pool
task automatic tf_write_entry(input int unsigned index, input int unsigned action);
  /*verilator no_inline_task*/
  tern_entry_t e;
  bit [TERN_KEY_W-1:0] key;
  key = tf_key(0, tf_flow());
  e.mask = tf_mask(TF_LEN[0]);
  e.value = u_mprog.value_for(key[TERN_W-1:0], e.mask);
  e.act = tf_act(action, index, $urandom_range(99, 0) < 90);
  u_mprog.tern_write(TF_STAGE, index, e);
endtask

// Chained pair whose low half often ignores the bytes past the five-tuple, so that it also
// matches the unchained key. A quarter take their halves from two flows, and some are
// written as two entries, the high one with its own action fields.
task automatic tf_write_pair(input int unsigned pair, input int unsigned action);
  /*verilator no_inline_task*/
  tern_pair_t p;
  bit [TERN_KEY_W-1:0] lo_key;
  bit [TERN_KEY_W-1:0] hi_key;
  int unsigned pick;
  pick = $urandom_range(99, 0);
  lo_key = tf_key(1, tf_flow());
  hi_key = (pick < 25) ? tf_key(1, tf_flow()) : lo_key;
  p.lo_mask = tf_mask(($urandom_range(1, 0) == 0) ? TF_LEN[0] : TERN_HALF_BYTES);
  p.lo_value = u_mprog.value_for(lo_key[TERN_W-1:0], p.lo_mask);
  p.hi_mask = tf_mask(TF_LEN[1] - TERN_HALF_BYTES);
  p.hi_value = u_mprog.value_for(hi_key[TERN_KEY_W-1:TERN_W], p.hi_mask);
  if (pick >= 85) begin
    tern_entry_t e;
    e.value = p.lo_value;
    e.mask  = p.lo_mask;
    e.act   = tf_act(action, 2 * pair, 1'b1);
    u_mprog.tern_write(TF_STAGE, 2 * pair, e);
    e.value = p.hi_value;
    e.mask  = p.hi_mask;
    e.act   = tf_act(action, 2 * pair + 1, $urandom_range(99, 0) < 70);
    u_mprog.tern_write(TF_STAGE, 2 * pair + 1, e);
  end else begin
    p.act = tf_act(action, 2 * pair, $urandom_range(99, 0) < 90);
    u_mprog.tern_pair_write(TF_STAGE, pair, p);
  end
endtask

task automatic tf_write_unit(input int unsigned t, input int unsigned unit);
  /*verilator no_inline_task*/
  if (t == 0) tf_write_entry(unit, TF_ACT_TABLE[0]);
  else tf_write_pair(unit, TF_ACT_TABLE[1]);
endtask

// a unit that matches every key
task automatic tf_write_catch_all(input int unsigned t, input int unsigned unit);
  /*verilator no_inline_task*/
  if (t == 0) begin
    tern_entry_t e;
    e.value = '0;
    e.mask  = '0;
    e.act   = tf_act(TF_ACT_DECOY, unit, 1'b1);
    u_mprog.tern_write(TF_STAGE, unit, e);
  end else begin
    tern_pair_t p;
    p = '0;
    p.act = tf_act(TF_ACT_DECOY, 2 * unit, 1'b1);
    u_mprog.tern_pair_write(TF_STAGE, unit, p);
  end
endtask

// a copy of a unit of the table's region, with the decoy action
task automatic tf_write_copy(input int unsigned t, input int unsigned unit);
  /*verilator no_inline_task*/
  int unsigned source;
  source = tf_random_unit(t);
  if (t == 0) begin
    tern_entry_t e;
    e = u_mprog.tern_shadow[TF_STAGE][source];
    e.act = tf_act(TF_ACT_DECOY, unit, 1'b1);
    u_mprog.tern_write(TF_STAGE, unit, e);
  end else begin
    tern_pair_t p;
    p.lo_value = u_mprog.tern_shadow[TF_STAGE][2*source].value;
    p.lo_mask = u_mprog.tern_shadow[TF_STAGE][2*source].mask;
    p.hi_value = u_mprog.tern_shadow[TF_STAGE][2*source+1].value;
    p.hi_mask = u_mprog.tern_shadow[TF_STAGE][2*source+1].mask;
    p.act = tf_act(TF_ACT_DECOY, 2 * unit, 1'b1);
    u_mprog.tern_pair_write(TF_STAGE, unit, p);
  end
endtask

function automatic logic [31:0] tf_range_word(int unsigned first, int unsigned count);
  return {16'd0, 8'(count), 8'(first)};
endfunction

// Fill a region of a table in the shadow bank and point the bank at it. The catch-all units
// just outside the region catch a region that starts or ends one unit off.
task automatic tf_place_table(input int unsigned t, input int unsigned place);
  /*verilator no_inline_task*/
  int unsigned first;
  int unsigned last;
  tf_place[t] = place;
  first = TF_FIRST[t][place];
  last = tf_last(t, place);
  u_mprog.stage_put(TF_STAGE, SREG_TERN_RANGE, tf_range_word(first, TF_COUNT[t][place]));
  tb.u_drv.rd_model(tb.u_drv.stage_addr(TF_STAGE, SREG_TERN_RANGE));
  for (int unsigned u = first; u <= last; u++) tf_write_unit(t, u);
  tf_write_catch_all(t, first - 1);
  if (last + 1 < TF_UNITS[t]) tf_write_catch_all(t, last + 1);
endtask

// registers of one table in the shadow bank of the stage
task automatic tf_table_regs(input int unsigned t);
  /*verilator no_inline_task*/
  u_mprog.stage_setup(TF_STAGE, 1'b1, MATCH_TERNARY, TF_HIT_NEXT[t], TF_MISS_NEXT[t],
                      TF_ACT_MISS[t], TF_MISS_ROW[t], 7000 + t);
  u_mprog.tern_select(TF_STAGE, tf_sel[t], TF_LEN[t]);
endtask

task automatic tf_program();
  /*verilator no_inline_task*/
  tf_sel[0] = u_mprog.bytes_of_list('{cw(2), cw(3), cb(1), ch(8), ch(9)});
  tf_sel[1] = {
    tf_sel[0],
    u_mprog.bytes_of_list('{cb(0), ch(0), ch(1), ch(2), ch(3), ch(4), ch(5), cw(0), cw(1), ch(7)})
  };

  // keyless stages around the target, table 0 in the bank made active by the flip
  for (int k = 0; k < NUM_STAGES; k++) begin
    if (k == TF_STAGE) tf_table_regs(0);
    else
      u_mprog.stage_setup(k, 1'b1, MATCH_KEYLESS, (k == 11) ? TABLE_END : k + 1,
                          (k == 11) ? TABLE_END : k + 1, 0, MISS_AD_ROW, 0);
  end
  tf_place[0] = 0;
  u_mprog.stage_put(TF_STAGE, SREG_TERN_RANGE, tf_range_word(TF_FIRST[0][0], TF_COUNT[0][0]));
  tb.u_drv.flip(12'hFFF);
  tf_bank[0] = tb.u_drv.bank_active(TF_STAGE);
  tf_bank[1] = !tf_bank[0];
  tf_table_regs(1);

  // tags
  for (int k = 0; k < NUM_STAGES; k++) begin
    if (k == TF_STAGE) begin
      for (int a = 1; a <= 5; a++) u_mprog.tag_instr(k, a, TAG_FIRST + k);
      for (int t = 0; t < 2; t++) u_mprog.ad_tags(k, TF_MISS_ROW[t]);
      for (int r = 0; r < TF_ROWS; r++) u_mprog.ad_tags(k, TF_ROW_BASE + r);
    end else begin
      u_mprog.tag_instr(k, 0, TAG_FIRST + k);
      u_mprog.ad_tags(k, MISS_AD_ROW);
    end
  end

  // both regions and the decoys below them
  tf_place_table(1, 0);
  tf_place[0] = 0;
  for (int unsigned u = TF_FIRST[0][0]; u <= tf_last(0, 0); u++) tf_write_unit(0, u);
  tf_write_catch_all(0, TF_FIRST[0][0] - 1);
  tf_write_catch_all(0, tf_last(0, 0) + 1);
  for (int t = 0; t < 2; t++) begin
    for (int i = 0; i < 4; i++) tf_write_copy(t, TF_LOW_DECOYS[t][i]);
  end
endtask

function automatic pkt_desc_t tf_packet_desc();
  pkt_desc_t   d;
  int unsigned pick;
  pick = $urandom_range(99, 0);
  d = tf_flow();
  if (pick >= 92) begin
    d = u_mprog.plain_flow();
  end else if (pick >= 70) begin
    case ($urandom_range(
        5, 0
    ))
      0: d.src_ip[7:0] = 8'($urandom);
      1: d.dst_ip[15:0] = 16'($urandom);
      2: d.sport = 16'($urandom);
      3: d.ttl = 8'($urandom_range(255, 1));
      4: d.proto = (d.proto == 8'd17) ? 8'd6 : 8'd17;
      default: d.dst_mac = {16'h0200, 32'($urandom)};
    endcase
  end
  return d;
endfunction

// a header waiting at the port in every clock
task automatic tf_feed();
  /*verilator no_inline_task*/
  while (tf_feeding) begin
    if (tb.u_src.send_q.size() < TF_FEED) send(flow_packet(tf_packet_desc()));
    else @(posedge tb.clk);
  end
endtask

// TERN_RANGE of a keyless stage's shadow bank: clipped follows first, count and key length
task automatic tf_clipped_reads();
  /*verilator no_inline_task*/
  int unsigned cases[14][3] = '{
      '{13, 250, 6},
      '{13, 250, 7},
      '{13, 200, 0},
      '{13, 255, 255},
      '{20, 200, 100},
      '{21, 200, 100},
      '{21, 64, 64},
      '{20, 64, 64},
      '{36, 120, 8},
      '{36, 120, 9},
      '{36, 100, 40},
      '{13, 100, 40},
      '{63, 127, 1},
      '{63, 127, 2}
  };
  logic [19:0] addr;
  addr = tb.u_drv.stage_addr(2, SREG_TERN_RANGE);
  foreach (cases[i]) begin
    tb.u_drv.stage_write(2, SREG_TERN_KEY, 32'(cases[i][0]));
    tb.u_drv.stage_write(2, SREG_TERN_RANGE, tf_range_word(cases[i][1], cases[i][2]));
    tb.u_drv.rd_model(addr);
  end

  // the key length changes under a region that stays
  tb.u_drv.stage_write(2, SREG_TERN_KEY, 32'd13);
  tb.u_drv.stage_write(2, SREG_TERN_RANGE, tf_range_word(100, 40));
  tb.u_drv.rd_model(addr);
  tb.u_drv.stage_write(2, SREG_TERN_KEY, 32'd36);
  tb.u_drv.rd_model(addr);
  tb.u_drv.stage_write(2, SREG_TERN_KEY, 32'd20);
  tb.u_drv.rd_model(addr);

  // the clipped bit and the bits above it ignore writes
  tb.u_drv.stage_write(2, SREG_TERN_RANGE, 32'hFFFF_FFFF);
  tb.u_drv.rd_model(addr);
  tb.u_drv.stage_write(2, SREG_TERN_RANGE, 32'h0001_0010);
  tb.u_drv.rd_model(addr);
endtask

task automatic test_ternary_flip();
  /*verilator no_inline_task*/
  int unsigned flips = length_arg("tf_flips", 48);
  int unsigned rewrites = length_arg("tf_rewrites", 6);
  int unsigned end_packets = length_arg("tf_end_packets", 300);
  longint first_cycle;
  longint clocks;
  longint accepted_before;
  longint slots_before;
  longint flips_before;
  longint accepted;
  longint slots;
  longint flip_slots;
  longint stalls;
  longint busy;
  longint hit_floor;
  longint miss_floor;
  start(512, 100, 4, 0, 100);
  u_mprog.forget();
  u_prog.load_parser();
  begin
    int unsigned conts[$];
    for (int k = 0; k < NUM_STAGES; k++) conts.push_back(TAG_FIRST + k);
    u_mprog.load_observe(conts);
  end
  tf_pool.delete();
  for (int i = 0; i < TF_POOL; i++) tf_pool.push_back(u_mprog.plain_flow());
  tf_program();
  enable_ingress(1'b0, 0);
  begin
    bit [1:0] deps[NUM_STAGES];
    foreach (deps[k]) deps[k] = 2'd0;
    void'(use_latency(deps, 1'b0));
  end

  for (int t = 0; t < 2; t++) begin
    tf_pkts[t] = 0;
    tf_outside[t] = 0;
    for (int a = 0; a < 8; a++) tf_actions[t][a] = 0;
  end
  tf_model_pkts = tb.u_sb.pkts_in;
  tf_counting = 1'b1;
  tf_feeding = 1'b1;
  fork
    tf_feed();
    begin
      tf_clipped_reads();
      wait (tb.u_src.accepted >= 300);
      tb.u_drv.wait_cmd_idle();
      repeat (16) @(posedge tb.clk);

      // the header port from here to the last flip, read between edges
      @(negedge tb.clk);
      tb.u_src.clear_stats();
      tb.u_src.count_stalls = 1'b1;
      first_cycle = tb.cycle;
      accepted_before = tb.u_src.accepted;
      slots_before = tb.u_sb.ctrl_slots + tb.u_sb.flips + tb.u_sb.init_slots;
      flips_before = tb.u_sb.flips;

      // shadow of table 1 rewritten before the first flip
      for (int unsigned i = 0; i < rewrites; i++) tf_write_unit(1, tf_random_unit(1));

      // Table 0 moves to its clipped region in the second quarter, table 1 in the third, each
      // while its bank is the shadow, so the two regions in use never share an entry.
      for (int unsigned n = 0; n < flips; n++) begin
        int unsigned t;
        int unsigned place;
        tb.u_drv.flip(TF_MASK, 1'b0);
        t = (n % 2 == 0) ? 0 : 1;
        if (t == 0) place = (n >= flips / 4 && n < flips / 2) ? 1 : 0;
        else place = (n >= flips / 2 && n < 3 * flips / 4) ? 1 : 0;
        if (place != tf_place[t]) begin
          tf_place_table(t, place);
        end else begin
          // the first staging write waits for the flip, so the read after it sees the new banks
          for (int unsigned i = 0; i < rewrites; i++) tf_write_unit(t, tf_random_unit(t));
          tb.u_drv.rd_model(tb.u_drv.stage_addr(TF_STAGE, SREG_TERN_RANGE));
        end
        tf_write_copy(t, TF_LOW_DECOYS[t][n/2%4]);
        expect_that(tb.u_src.send_q.size() != 0, "traffic ran dry during the flips");
        repeat ($urandom_range(60, 20)) @(posedge tb.clk);
      end
      tb.u_drv.wait_cmd_idle();
      repeat (16) @(posedge tb.clk);
      @(negedge tb.clk);
      tb.u_src.count_stalls = 1'b0;
      clocks = tb.cycle - first_cycle;
      accepted = tb.u_src.accepted - accepted_before;
      slots = tb.u_sb.ctrl_slots + tb.u_sb.flips + tb.u_sb.init_slots - slots_before;
      flip_slots = tb.u_sb.flips - flips_before;
      stalls = tb.u_src.stall_clocks;
      busy = tb.u_src.busy_clocks;
      tf_feeding = 1'b0;
    end
  join
  drain();
  tf_counting = 1'b0;

  // A count of 0 searches the whole table whatever first says, decoys included. A chained
  // region that starts past the last pair holds no pair.
  for (int i = 0; i < 3; i++) begin
    for (int a = 0; a < 8; a++) tf_end_actions[i][a] = 0;
    tf_end_pkts[i] = 0;
    tf_end_phase   = i;
    u_mprog.stage_put(TF_STAGE, SREG_TERN_RANGE, tf_range_word(TF_END_FIRST[i], TF_END_COUNT[i]));
    tb.u_drv.rd_model(tb.u_drv.stage_addr(TF_STAGE, SREG_TERN_RANGE));
    tb.u_drv.flip(TF_MASK);
    tf_end_table[i] = tf_table_of(tb.u_drv.bank_active(TF_STAGE));
    for (int unsigned p = 0; p < end_packets; p++) send(flow_packet(tf_packet_desc()));
    drain();
  end
  tf_end_phase = -1;

  // entries read back as written
  for (int i = 0; i < 2; i++) begin
    u_mprog.tern_read_check(TF_STAGE, tf_random_unit(0));
    u_mprog.tern_pair_read_check(TF_STAGE, tf_random_unit(1));
  end
  u_mprog.tern_read_check(TF_STAGE, TF_LOW_DECOYS[0][0]);

  $display("test: %0d flips over %0d clocks, %0d packets accepted, %0d control slots (%0d flips)",
           flip_slots, clocks, accepted, slots, flip_slots);
  $display("test: header port busy %0d clocks, not ready %0d clocks, %0d beyond the slots", busy,
           stalls, stalls - slots);
  for (int t = 0; t < 2; t++) begin
    $display(
        "test: table %0d (bank %0d) %0d packets, %0d hits, %0d misses, %0d decided by the region",
        t, tf_bank[t], tf_pkts[t], tf_actions[t][TF_ACT_TABLE[t]], tf_actions[t][TF_ACT_MISS[t]],
        tf_outside[t]);
  end
  for (int i = 0; i < 3; i++) begin
    $display("test: table %0d with first %0d count %0d: %0d packets, %0d hits, %0d decoy hits",
             tf_end_table[i], TF_END_FIRST[i], TF_END_COUNT[i], tf_end_pkts[i],
             tf_end_actions[i][TF_ACT_TABLE[0]] + tf_end_actions[i][TF_ACT_TABLE[1]],
             tf_end_actions[i][TF_ACT_DECOY]);
  end
  expect_that(flip_slots == flips, $sformatf("%0d flips seen, %0d issued", flip_slots, flips));
  expect_that(busy == clocks, $sformatf("a header waited in %0d of %0d clocks", busy, clocks));
  expect_that(stalls == slots && accepted + slots == clocks, $sformatf(
              "%0d headers in %0d clocks with %0d control slots, %0d clocks not ready",
              accepted,
              clocks,
              slots,
              stalls
              ));
  hit_floor  = 1000 * longint'(flips) / 48;
  miss_floor = 100 * longint'(flips) / 48;
  for (int t = 0; t < 2; t++) begin
    longint others;
    others = tf_pkts[t] - tf_actions[t][TF_ACT_TABLE[t]] - tf_actions[t][TF_ACT_MISS[t]];
    expect_that(others == 0, $sformatf(
                "table %0d: %0d packets with the result of a decoy or of the other table", t, others
                ));
    // 1,000 hits and 100 misses over the 48 flips of the full test
    expect_that(
        tf_actions[t][TF_ACT_TABLE[t]] > hit_floor && tf_actions[t][TF_ACT_MISS[t]] > miss_floor,
        $sformatf("table %0d: too few hits or misses", t));
    expect_that(
        tf_outside[t] > tf_pkts[t] / 4, $sformatf(
        "table %0d: the region decided only %0d of %0d packets", t, tf_outside[t], tf_pkts[t]));
  end
  expect_that(tf_end_actions[0][TF_ACT_DECOY] > 0 && tf_end_actions[1][TF_ACT_DECOY] > 0,
              "no decoy hit with a count of 0");
  $display("test: %0d clocks", tb.cycle);
  finish(accepted);
endtask

// regions at the edges of the block, each made active by a flip under traffic
typedef struct packed {
  int unsigned len;
  int unsigned first;
  int unsigned count;
  int unsigned fill;
} te_phase_t;

// What a phase writes before its flip. The plan keeps the match-all entries of each phase
// outside the region still in use, so that no packet finds one inside its region.
localparam int unsigned TE_FILL_NONE = 0;
localparam int unsigned TE_FILL_REGION = 1;

localparam int unsigned TE_PHASES = 21;
// verilog_format: off
localparam te_phase_t TE_PLAN[TE_PHASES] = '{
    // the last entry alone, then regions of one to three entries and pairs
    '{13, 255, 1, TE_FILL_REGION},
    '{13, 40, 1, TE_FILL_REGION},
    '{13, 40, 2, TE_FILL_REGION},
    '{13, 40, 3, TE_FILL_REGION},
    '{36, 70, 1, TE_FILL_REGION},
    '{36, 70, 2, TE_FILL_REGION},
    '{36, 70, 3, TE_FILL_REGION},
    // chained regions that end at pair 127, and two that start at 128 and hold no pair
    '{36, 127, 1, TE_FILL_REGION},
    '{36, 125, 3, TE_FILL_REGION},
    '{36, 128, 1, TE_FILL_NONE},
    '{36, 128, 9, TE_FILL_NONE},
    // one TERN_RANGE, the key length switched between chained and unchained
    '{13, 100, 3, TE_FILL_REGION},
    '{36, 100, 3, TE_FILL_REGION},
    '{20, 100, 3, TE_FILL_NONE},
    '{21, 100, 3, TE_FILL_REGION},
    '{13, 100, 3, TE_FILL_NONE},
    '{40, 100, 3, TE_FILL_NONE},
    // key lengths above 40 count as 40
    '{41, 30, 4, TE_FILL_REGION},
    '{52, 30, 4, TE_FILL_NONE},
    '{63, 126, 2, TE_FILL_REGION},
    '{63, 127, 1, TE_FILL_NONE}
};
// verilog_format: on

sel_list_t   te_sel;
int          te_entry_flow      [TERN_ENTRIES];
int unsigned te_hot             [           $];
int          te_bank_phase      [           2];
bit          te_counting = 1'b0;
longint      te_model_pkts;

// per phase: packets, hits and region-decided packets in the model, hits outside the region,
// and at the TM port packets, hits and actions other than the region's and the miss action
longint      te_pkts            [   TE_PHASES];
longint      te_hits            [   TE_PHASES];
longint      te_outside         [   TE_PHASES];
longint      te_stray           [   TE_PHASES];
longint      te_tm_pkts         [   TE_PHASES];
longint      te_tm_hits         [   TE_PHASES];
longint      te_tm_other        [   TE_PHASES];

function automatic bit te_chained(int unsigned len);
  return len > TERN_HALF_BYTES;
endfunction

// entries start to stop - 1 of a phase's region, counted here apart from the model
function automatic void te_bounds(int unsigned p, output int unsigned start,
                                  output int unsigned stop);
  int unsigned total;
  int unsigned last;
  total = te_chained(TE_PLAN[p].len) ? TERN_PAIRS : TERN_ENTRIES;
  if (TE_PLAN[p].count == 0) begin
    start = 0;
    stop  = TERN_ENTRIES;
    return;
  end
  last = TE_PLAN[p].first + TE_PLAN[p].count;
  if (last > total) last = total;
  if (TE_PLAN[p].first >= last) last = TE_PLAN[p].first;
  start = te_chained(TE_PLAN[p].len) ? 2 * TE_PLAN[p].first : TE_PLAN[p].first;
  stop  = te_chained(TE_PLAN[p].len) ? 2 * last : last;
  if (start > stop) start = stop;
endfunction

always @(negedge tb.clk) begin
  if (te_counting && tb.u_sb.pkts_in != te_model_pkts) begin
    int p;
    match_res_t r;
    int unsigned start;
    int unsigned stop;
    te_model_pkts = tb.u_sb.pkts_in;
    p = te_bank_phase[tb.u_sb.model.last_bank(TF_STAGE)];
    r = tb.u_sb.model.last_match(TF_STAGE);
    if (p >= 0 && r.ran) begin
      te_pkts[p]++;
      if (r.tern_outside) te_outside[p]++;
      if (r.tern_hit) begin
        te_hits[p]++;
        te_bounds(p, start, stop);
        if (r.tern_index < int'(start) || r.tern_index >= int'(stop)) te_stray[p]++;
      end
    end
  end
end

always @(posedge tb.clk) begin
  if (tb.rst_n && tb.tm_valid && te_counting) begin
    tm_meta_t m;
    bit [31:0] tag;
    int p;
    m   = tm_meta_t'(tb.tm_meta);
    p   = te_bank_phase[m.bank[TF_STAGE]];
    tag = '0;
    void'(u_mprog.observed(tb.tm_hdr, TAG_FIRST + TF_STAGE, tag));
    if (p >= 0) begin
      te_tm_pkts[p]++;
      if (tag[14:12] == TF_ACT_TABLE[0]) te_tm_hits[p]++;
      else if (tag[14:12] != TF_ACT_MISS[0]) te_tm_other[p]++;
    end
  end
end

// a valid entry or pair built around one flow of the pool, hit by that flow's packets
task automatic te_write_unit(input int unsigned len, input int unsigned unit);
  /*verilator no_inline_task*/
  phv_bits_t data;
  phv_valid_t valid;
  bit [TERN_KEY_W-1:0] key;
  int unsigned flow;
  int unsigned bytes;
  flow = $urandom_range(TF_POOL - 1, 0);
  u_mprog.parsed_phv(tf_pool[flow], data, valid);
  key   = u_mprog.key_of(data, te_sel, len);
  bytes = (len > TERN_KEY_BYTES) ? TERN_KEY_BYTES : len;
  if (!te_chained(len)) begin
    tern_entry_t e;
    e.mask  = tf_mask(bytes);
    e.value = u_mprog.value_for(key[TERN_W-1:0], e.mask);
    e.act   = tf_act(TF_ACT_TABLE[0], unit, 1'b1);
    u_mprog.tern_write(TF_STAGE, unit, e);
    te_entry_flow[unit] = flow;
  end else begin
    tern_pair_t pair;
    pair.lo_mask  = tf_mask(TERN_HALF_BYTES);
    pair.lo_value = u_mprog.value_for(key[TERN_W-1:0], pair.lo_mask);
    pair.hi_mask  = tf_mask(bytes - TERN_HALF_BYTES);
    pair.hi_value = u_mprog.value_for(key[TERN_KEY_W-1:TERN_W], pair.hi_mask);
    pair.act      = tf_act(TF_ACT_TABLE[0], 2 * unit, 1'b1);
    u_mprog.tern_pair_write(TF_STAGE, unit, pair);
    te_entry_flow[2*unit]   = flow;
    te_entry_flow[2*unit+1] = flow;
  end
endtask

// the shadow bank and the entries of one phase
task automatic te_prepare(input int unsigned p);
  /*verilator no_inline_task*/
  int unsigned total;
  int unsigned last;
  total = te_chained(TE_PLAN[p].len) ? TERN_PAIRS : TERN_ENTRIES;
  u_mprog.stage_setup(TF_STAGE, 1'b1, MATCH_TERNARY, TF_HIT_NEXT[0], TF_MISS_NEXT[0],
                      TF_ACT_MISS[0], TF_MISS_ROW[0], 7000);
  u_mprog.tern_select(TF_STAGE, te_sel, TE_PLAN[p].len);
  u_mprog.stage_put(TF_STAGE, SREG_TERN_RANGE, tf_range_word(TE_PLAN[p].first, TE_PLAN[p].count));
  tb.u_drv.rd_model(tb.u_drv.stage_addr(TF_STAGE, SREG_TERN_RANGE));
  case (TE_PLAN[p].fill)
    TE_FILL_REGION: begin
      last = TE_PLAN[p].first + TE_PLAN[p].count - 1;
      if (last >= total) last = total - 1;
      for (int unsigned u = TE_PLAN[p].first; u <= last; u++) te_write_unit(TE_PLAN[p].len, u);
      // catch-alls next to the region, which only a region one unit off lets hit
      if (TE_PLAN[p].first > 0)
        tf_write_catch_all(te_chained(TE_PLAN[p].len), TE_PLAN[p].first - 1);
      if (last + 1 < total) tf_write_catch_all(te_chained(TE_PLAN[p].len), last + 1);
    end
    default: ;
  endcase
endtask

// flows whose entries lie in the region of a phase
function automatic void te_hot_flows(int unsigned p);
  int unsigned start;
  int unsigned stop;
  te_bounds(p, start, stop);
  te_hot.delete();
  for (int unsigned i = start; i < stop; i++) if (te_entry_flow[i] >= 0) te_hot.push_back(i);
endfunction

function automatic pkt_desc_t te_packet_desc();
  if (te_hot.size() != 0 && $urandom_range(1, 0) == 0)
    return tf_pool[te_entry_flow[te_hot[$urandom_range(te_hot.size()-1, 0)]]];
  return tf_packet_desc();
endfunction

task automatic te_feed();
  /*verilator no_inline_task*/
  while (tf_feeding) begin
    if (tb.u_src.send_q.size() < TF_FEED) send(flow_packet(te_packet_desc()));
    else @(posedge tb.clk);
  end
endtask

task automatic test_ternary_edges();
  /*verilator no_inline_task*/
  int unsigned per_phase = length_arg("te_packets", 150);
  start(512, 100, 4, 0, 100);
  u_mprog.forget();
  u_prog.load_parser();
  begin
    int unsigned conts[$];
    for (int k = 0; k < NUM_STAGES; k++) conts.push_back(TAG_FIRST + k);
    u_mprog.load_observe(conts);
  end
  tf_pool.delete();
  for (int i = 0; i < TF_POOL; i++) tf_pool.push_back(u_mprog.plain_flow());
  tf_program();
  te_sel = {tf_sel[1], u_mprog.bytes_of_list('{ch(10), ch(6)})};
  foreach (te_entry_flow[i]) te_entry_flow[i] = -1;
  te_hot.delete();
  enable_ingress(1'b0, 0);
  begin
    bit [1:0] deps[NUM_STAGES];
    foreach (deps[k]) deps[k] = 2'd0;
    void'(use_latency(deps, 1'b0));
  end
  for (int p = 0; p < TE_PHASES; p++) begin
    te_pkts[p] = 0;
    te_hits[p] = 0;
    te_outside[p] = 0;
    te_stray[p] = 0;
    te_tm_pkts[p] = 0;
    te_tm_hits[p] = 0;
    te_tm_other[p] = 0;
  end
  te_bank_phase[0] = -1;
  te_bank_phase[1] = -1;
  te_model_pkts = tb.u_sb.pkts_in;
  te_counting = 1'b1;
  tf_feeding = 1'b1;
  fork
    te_feed();
    begin
      for (int p = 0; p < TE_PHASES; p++) begin
        bit shadow;
        longint wait_start;
        te_prepare(p);
        // packets of the bank's last phase have left before the bank takes the new one
        repeat (2 * LATENCY_SHALLOW) @(posedge tb.clk);
        shadow = !tb.u_drv.bank_active(TF_STAGE);
        te_bank_phase[shadow] = p;
        tb.u_drv.flip(TF_MASK);
        te_hot_flows(p);
        wait_start = tb.cycle;
        while (te_pkts[p] < per_phase && tb.cycle - wait_start < 20 * per_phase) @(posedge tb.clk);
        expect_that(tb.u_src.send_q.size() != 0, "traffic ran dry during the phases");
      end
      tf_feeding = 1'b0;
    end
  join
  drain();
  te_counting = 1'b0;

  for (int p = 0; p < TE_PHASES; p++) begin
    int unsigned start;
    int unsigned stop;
    bit empty;
    te_bounds(p, start, stop);
    empty = start == stop;
    $display(
        "test: key %0d first %0d count %0d, %0d entries from %0d: %0d packets, %0d hits, %0d decided by the region, TM %0d packets, %0d hits, %0d other actions",
        TE_PLAN[p].len, TE_PLAN[p].first, TE_PLAN[p].count, stop - start, start, te_pkts[p],
        te_hits[p], te_outside[p], te_tm_pkts[p], te_tm_hits[p], te_tm_other[p]);
    expect_that(te_pkts[p] >= per_phase, $sformatf(
                "phase %0d: %0d packets, %0d planned", p, te_pkts[p], per_phase));
    expect_that(te_stray[p] == 0, $sformatf(
                "phase %0d: the model hit %0d times outside the region", p, te_stray[p]));
    expect_that(te_outside[p] > 0, $sformatf("phase %0d: the region decided no packet", p));
    expect_that(te_tm_other[p] == 0, $sformatf(
                "phase %0d: %0d packets with an action from outside the region", p, te_tm_other[p]
                ));
    if (empty) begin
      expect_that(te_hits[p] == 0 && te_tm_hits[p] == 0, $sformatf(
                  "phase %0d: %0d hits in the model and %0d at the TM in an empty region",
                  p,
                  te_hits[p],
                  te_tm_hits[p]
                  ));
    end else begin
      expect_that(te_hits[p] > 0 && te_tm_hits[p] > 0, $sformatf(
                  "phase %0d: no hit in the region", p));
    end
  end
  $display("test: %0d clocks", tb.cycle);
  finish(TE_PHASES * per_phase);
endtask

task automatic dispatch_ternary_flip(input string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "ternary_flip": test_ternary_flip();
    "ternary_edges": test_ternary_edges();
    default: found = 1'b0;
  endcase
endtask
