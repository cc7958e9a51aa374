typedef bit [PHV_BITS-1:0] phv_bits_t;
typedef bit [NUM_CONT-1:0] phv_valid_t;
typedef int unsigned sel_list_t[$];

localparam int unsigned MISS_AD_ROW = 300;

// containers seen at the TM port, each allowed one of two values
typedef struct {
  bit          checked;
  int unsigned conts[$];
  bit [31:0]   allowed0[$];
  bit [31:0]   allowed1[$];
} obs_expect_t;

obs_expect_t obs_q           [$];
bit          obs_on = 1'b0;
longint      obs_checked = 0;
longint      obs_bad = 0;

function automatic void obs_begin();
  obs_q.delete();
  obs_on = 1'b1;
  obs_checked = 0;
  obs_bad = 0;
  u_mprog.forget();
endfunction

function automatic void obs_allow(ref obs_expect_t e, input int unsigned cont,
                                  input bit [31:0] value0, input bit [31:0] value1);
  e.checked = 1'b1;
  e.conts.push_back(cont);
  e.allowed0.push_back(value0);
  e.allowed1.push_back(value1);
endfunction

function automatic void send_observed(hdr_in_t h, obs_expect_t e);
  obs_q.push_back(e);
  send(h);
endfunction

always @(posedge tb.clk) begin
  if (tb.rst_n && tb.tm_valid && obs_on) begin
    if (obs_q.size() == 0) begin
      obs_bad++;
      $error("test: TM output with no observation expected");
    end else begin
      obs_expect_t e;
      string       msg;
      e   = obs_q.pop_front();
      msg = "";
      if (e.checked) begin
        obs_checked++;
        foreach (e.conts[i]) begin
          bit [31:0] value;
          if (!u_mprog.observed(tb.tm_hdr, e.conts[i], value))
            msg = {msg, $sformatf(" container %0d not observed", e.conts[i])};
          else if (value != e.allowed0[i] && value != e.allowed1[i])
            msg = {
              msg,
              $sformatf(
                  " container %0d %08h, expected %08h or %08h",
                  e.conts[i],
                  value,
                  e.allowed0[i],
                  e.allowed1[i]
              )
            };
        end
        if (msg != "") begin
          obs_bad++;
          if (obs_bad <= 20) $error("test: observed packet %0d:%s", obs_checked - 1, msg);
        end
      end
    end
  end
end

function automatic void obs_finish();
  expect_that(obs_q.size() == 0, $sformatf("%0d observations never met", obs_q.size()));
  expect_that(obs_checked > 0, "no packet observed");
  expect_that(obs_bad == 0, $sformatf(
              "%0d of %0d observed packets differ from the program", obs_bad, obs_checked));
  $display("test: observed %0d packets, %0d differ", obs_checked, obs_bad);
endfunction

function automatic hdr_in_t flow_packet(pkt_desc_t d);
  return u_prog.packet(d);
endfunction

// the program's latency from the model, checked against the formula, for the scoreboard
function automatic int unsigned use_latency(bit [1:0] deps[NUM_STAGES], bit deep);
  int unsigned model_latency;
  int unsigned formula;
  model_latency = tb.u_sb.model.program_latency();
  formula = u_mprog.formula_latency(deps, deep);
  expect_that(model_latency == formula, $sformatf(
              "model latency %0d, formula %0d", model_latency, formula));
  tb.u_sb.new_program(model_latency);
  return model_latency;
endfunction

task automatic enable_ingress(input bit deep, input int unsigned first_table);
  /*verilator no_inline_task*/
  tb.u_drv.wait_cmd_idle();
  tb.u_drv.wait_idle();
  tb.u_drv.set_ctrl(1'b0, deep, 4'(first_table));
  tb.u_drv.set_ctrl(1'b1, deep, 4'(first_table));
endtask

// ternary

localparam int unsigned TAG_FIRST = W_BASE + 36;
localparam int unsigned TERN_POOL = 12;

match_kind_e  tt_kind             [NUM_STAGES];
int unsigned  tt_len              [NUM_STAGES];
sel_list_t    tt_sel              [NUM_STAGES];
sel_list_t    tt_exact_sel        [NUM_STAGES];
int unsigned  tt_hit_next         [NUM_STAGES];
int unsigned  tt_miss_next        [NUM_STAGES];
bit           tt_counted          [NUM_STAGES];
exact_entry_t tt_exact            [bit          [EXACT_KEY_W-1:0]];
pkt_desc_t    tt_pool             [         $];
bit           tt_rows             [NUM_STAGES]                     [int];
longint       tt_count_pkts       [int];
longint       tt_count_bytes      [int];
int unsigned  tt_wins             [NUM_STAGES]                     [int];
int unsigned  tt_written2         [         $];
int unsigned  tt_combo            [NUM_STAGES];

// coverage of the ternary program
longint       cov_ran             [NUM_STAGES];
longint       cov_tern_hit        [NUM_STAGES];
longint       cov_tern_miss       [NUM_STAGES];
longint       cov_overlap;
longint       cov_invalid_above;
longint       cov_half_above;
longint       cov_next_en         [int];
longint       cov_exact_over_tern;
longint       cov_tern_in_kind2;
longint       cov_kind2_miss;

function automatic void tt_clear_cov();
  foreach (cov_tern_hit[k]) begin
    tt_combo[k] = 0;
    cov_ran[k] = 0;
    cov_tern_hit[k] = 0;
    cov_tern_miss[k] = 0;
    tt_wins[k].delete();
    tt_rows[k].delete();
  end
  cov_overlap = 0;
  cov_invalid_above = 0;
  cov_half_above = 0;
  cov_next_en.delete();
  cov_exact_over_tern = 0;
  cov_tern_in_kind2 = 0;
  cov_kind2_miss = 0;
  tt_exact.delete();
  tt_count_pkts.delete();
  tt_count_bytes.delete();
endfunction

function automatic int unsigned tt_res(int unsigned stage, int unsigned index);
  return stage * 600 + index;
endfunction

// every entry of a stage gets its own pair of action-data row and action id
function automatic tern_action_t tt_act(int unsigned stage, int unsigned index, bit valid);
  tern_action_t a;
  int unsigned  combo;
  combo = tt_combo[stage]++;
  a = '0;
  a.valid = valid;
  a.action = 5'(1 + (combo / 8) % 7);
  a.ad_addr = 12'(8 + combo % 8);
  a.res_idx = 14'(tt_res(stage, index));
  tt_rows[stage][a.ad_addr] = 1'b1;
  return a;
endfunction

// expected tag of every stage for a plain flow
function automatic obs_expect_t tt_expect(pkt_desc_t d);
  obs_expect_t e;
  phv_bits_t   data;
  phv_valid_t  valid;
  int unsigned next;
  u_mprog.parsed_phv(d, data, valid);
  next = 0;
  for (int k = 0; k < NUM_STAGES; k++) begin
    bit [31:0] tag;
    tag = '0;
    if (next == k) begin
      bit hit;
      bit tern;
      tern_action_t act;
      tern_action_t tern_act;
      int index;
      int unsigned match_count;
      bit invalid_above;
      bit half_above;
      cov_ran[k]++;
      hit  = 1'b0;
      tern = 1'b0;
      act  = '0;
      if (tt_kind[k] == MATCH_EXACT_TERNARY) begin
        bit [EXACT_KEY_W-1:0] key;
        bit tern_would;
        key = EXACT_KEY_W'(u_mprog.key_of(data, tt_exact_sel[k], 4));
        tern_would = u_mprog.tern_eval(
            k,
            u_mprog.key_of(
                data, tt_sel[k], tt_len[k]
            ),
            tt_len[k],
            index,
            tern_act,
            match_count,
            invalid_above,
            half_above
        );
        if (tt_exact.exists(key)) begin
          hit = 1'b1;
          act.action = tt_exact[key].action;
          act.ad_addr = tt_exact[key].ad_addr;
          act.res_idx = tt_exact[key].res_idx;
          if (tern_would) cov_exact_over_tern++;
        end else if (tern_would) begin
          hit  = 1'b1;
          tern = 1'b1;
          act  = tern_act;
          cov_tern_in_kind2++;
        end else begin
          cov_kind2_miss++;
        end
      end else if (tt_kind[k] == MATCH_TERNARY) begin
        hit = u_mprog.tern_eval(
            k,
            u_mprog.key_of(
                data, tt_sel[k], tt_len[k]
            ),
            tt_len[k],
            index,
            tern_act,
            match_count,
            invalid_above,
            half_above
        );
        tern = hit;
        act = tern_act;
        if (invalid_above) cov_invalid_above++;
        if (half_above) cov_half_above++;
        if (match_count > 1) cov_overlap++;
      end
      if (hit) begin
        tag = u_mprog.tag_value(k, act.ad_addr, act.action);
        if (tern) begin
          cov_tern_hit[k]++;
          if (tt_wins[k].exists(index)) tt_wins[k][index]++;
          else tt_wins[k][index] = 1;
        end
        if (tern && act.next_en) begin
          next = act.next_table;
          if (cov_next_en.exists(next)) cov_next_en[next]++;
          else cov_next_en[next] = 1;
        end else begin
          next = tt_hit_next[k];
        end
        if (tt_counted[k] && act.action != 0) begin
          int n = int'(act.res_idx) % COUNTER_ROWS + k * COUNTER_ROWS;
          if (!tt_count_pkts.exists(n)) begin
            tt_count_pkts[n]  = 0;
            tt_count_bytes[n] = 0;
          end
          tt_count_pkts[n]++;
          tt_count_bytes[n] += d.pkt_len;
        end
      end else begin
        tag  = u_mprog.tag_value(k, MISS_AD_ROW, 0);
        next = tt_miss_next[k];
        if (tt_kind[k] == MATCH_TERNARY) cov_tern_miss[k]++;
      end
    end
    obs_allow(e, TAG_FIRST + k, tag, tag);
  end
  return e;
endfunction

function automatic pkt_desc_t tt_packet_desc();
  pkt_desc_t   d;
  int unsigned pick;
  pick = $urandom_range(99, 0);
  if (pick < 70) begin
    d = tt_pool[$urandom_range(TERN_POOL-1, 0)];
  end else if (pick < 92) begin
    d = tt_pool[$urandom_range(TERN_POOL-1, 0)];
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
  end else begin
    d = u_mprog.plain_flow();
  end
  return d;
endfunction

task automatic tt_traffic(input int unsigned n);
  /*verilator no_inline_task*/
  for (int unsigned i = 0; i < n; i++) begin
    pkt_desc_t d;
    d = tt_packet_desc();
    send_observed(flow_packet(d), tt_expect(d));
  end
endtask

// entries of an unchained stage from the pool, some invalid
task automatic tt_unchained_entries(input int unsigned stage, input int unsigned count,
                                    input bit next_en = 1'b0);
  /*verilator no_inline_task*/
  bit used[int];
  int unsigned n = 0;
  int unsigned key_bytes = (tt_len[stage] > TERN_HALF_BYTES) ? TERN_HALF_BYTES : tt_len[stage];
  while (n < count) begin
    int unsigned index;
    tern_entry_t e;
    phv_bits_t data;
    phv_valid_t valid;
    bit [TERN_KEY_W-1:0] key;
    index = (n == 0) ? 0 : (n == 1) ? 255 : $urandom_range(TERN_ENTRIES - 1, 0);
    if (used.exists(index)) continue;
    used[index] = 1'b1;
    u_mprog.parsed_phv(tt_pool[$urandom_range(TERN_POOL-1, 0)], data, valid);
    key = u_mprog.key_of(data, tt_sel[stage], tt_len[stage]);
    e.mask = u_mprog.random_mask(key_bytes);
    if (next_en) e.mask[8*(key_bytes-1)+:8] = 8'hFF;
    e.value = u_mprog.value_for(key[TERN_W-1:0], e.mask);
    e.act   = tt_act(stage, index, $urandom_range(99, 0) < 85);
    if (next_en && $urandom_range(99, 0) < 60) begin
      int unsigned choices[5] = '{7, 8, 9, 3, 15};
      e.act.next_en = 1'b1;
      e.act.next_table = 4'(choices[$urandom_range(4, 0)]);
    end
    u_mprog.tern_write(stage, index, e);
    n++;
  end
endtask

// chained pairs: whole pairs, halves from two flows, and halves written one entry at a time
task automatic tt_chained_entries(input int unsigned stage, input int unsigned count,
                                  output int unsigned written[$], output int unsigned singles[$]);
  /*verilator no_inline_task*/
  bit used[int];
  int unsigned n = 0;
  int unsigned hi_bytes = tt_len[stage] - TERN_HALF_BYTES;
  if (hi_bytes > TERN_HALF_BYTES) hi_bytes = TERN_HALF_BYTES;
  singles.delete();
  written.delete();
  while (n < count) begin
    int unsigned pair;
    int unsigned pick;
    tern_pair_t p;
    phv_bits_t data;
    phv_valid_t valid;
    bit [TERN_KEY_W-1:0] lo_key;
    bit [TERN_KEY_W-1:0] hi_key;
    pair = (n == 0) ? 0 : $urandom_range(TERN_PAIRS - 2, 0);
    if (used.exists(pair)) continue;
    used[pair] = 1'b1;
    written.push_back(pair);
    pick = $urandom_range(99, 0);
    u_mprog.parsed_phv(tt_pool[$urandom_range(TERN_POOL-1, 0)], data, valid);
    lo_key = u_mprog.key_of(data, tt_sel[stage], tt_len[stage]);
    if (pick >= 60 && pick < 80)
      u_mprog.parsed_phv(tt_pool[$urandom_range(TERN_POOL-1, 0)], data, valid);
    hi_key = u_mprog.key_of(data, tt_sel[stage], tt_len[stage]);
    p.lo_mask = u_mprog.random_mask(TERN_HALF_BYTES);
    p.lo_value = u_mprog.value_for(lo_key[TERN_W-1:0], p.lo_mask);
    p.hi_mask = u_mprog.random_mask(hi_bytes);
    p.hi_value = u_mprog.value_for(hi_key[TERN_KEY_W-1:TERN_W], p.hi_mask);
    if (pick < 80) begin
      p.act = tt_act(stage, 2 * pair, $urandom_range(99, 0) < 85);
      u_mprog.tern_pair_write(stage, pair, p);
    end else begin
      // each half its own entry, the high one with other action fields and maybe invalid
      tern_entry_t e;
      e.value = p.lo_value;
      e.mask  = p.lo_mask;
      e.act   = tt_act(stage, 2 * pair, 1'b1);
      u_mprog.tern_write(stage, 2 * pair, e);
      e.value = p.hi_value;
      e.mask  = p.hi_mask;
      e.act   = tt_act(stage, 2 * pair + 1, $urandom_range(99, 0) < 60);
      u_mprog.tern_write(stage, 2 * pair + 1, e);
      singles.push_back(pair);
    end
    n++;
  end
endtask

task automatic tt_row_data(input int unsigned stage);
  /*verilator no_inline_task*/
  bit rows[int];
  rows = tt_rows[stage];
  foreach (rows[row]) u_mprog.ad_tags(stage, row);
endtask

task automatic tt_program();
  /*verilator no_inline_task*/
  int unsigned singles2[$];
  int unsigned singles3[$];
  int unsigned singles9[$];
  int unsigned written3[$];
  int unsigned written9[$];
  sel_list_t lo;
  sel_list_t hi;
  sel_list_t sel;
  action_map_t map[NUM_ACTIONS];

  // key selects
  lo = u_mprog.bytes_of_list('{cw(2), cw(3), ch(8), ch(9), cb(0), cb(1), ch(0), ch(1), ch(2)});
  hi = u_mprog.bytes_of_list('{ch(3), ch(4), ch(5), cw(0), cw(1), ch(6), ch(7), ch(10)});
  for (int k = 0; k < NUM_STAGES; k++) begin
    tt_kind[k] = MATCH_KEYLESS;
    tt_len[k]  = 0;
    tt_sel[k].delete();
    tt_exact_sel[k].delete();
    tt_hit_next[k]  = k + 1;
    tt_miss_next[k] = k + 1;
    tt_counted[k]   = 1'b0;
  end
  tt_hit_next[11] = TABLE_END;
  tt_miss_next[11] = TABLE_END;

  tt_kind[0] = MATCH_TERNARY;
  tt_len[0] = 5;
  tt_sel[0] = {u_mprog.bytes_of(cw(3)), u_mprog.bytes_of(cb(1))};
  tt_kind[1] = MATCH_TERNARY;
  tt_len[1] = 20;
  tt_sel[1] = lo;
  tt_counted[1] = 1'b1;
  tt_kind[2] = MATCH_TERNARY;
  tt_len[2] = 21;
  sel = u_mprog.bytes_of_list('{cw(3), cw(2), ch(9), ch(8), cb(1), cb(0), ch(3), ch(4), ch(5)});
  tt_sel[2] = sel;
  tt_sel[2].push_back(phv_byte(cw(3), 0));
  tt_kind[3] = MATCH_TERNARY;
  tt_len[3] = 40;
  tt_sel[3] = {lo, hi};
  tt_counted[3] = 1'b1;
  tt_kind[4] = MATCH_EXACT_TERNARY;
  tt_len[4] = 8;
  tt_sel[4] = u_mprog.bytes_of_list('{cw(2), cw(3)});
  tt_exact_sel[4] = u_mprog.bytes_of(cw(3));
  tt_kind[5] = MATCH_TERNARY;
  tt_len[5] = 4;
  tt_sel[5] = u_mprog.bytes_of(cw(2));
  tt_hit_next[5] = 6;
  tt_miss_next[5] = 7;
  tt_miss_next[6] = 7;
  tt_hit_next[6] = 7;
  tt_kind[8] = MATCH_TERNARY;
  tt_len[8] = 0;
  tt_kind[9] = MATCH_TERNARY;
  tt_len[9] = 50;
  tt_sel[9] = {sel, hi};
  tt_kind[11] = MATCH_TERNARY;
  tt_len[11] = 20;
  for (int j = lo.size() - 1; j >= 0; j--) tt_sel[11].push_back(lo[j]);

  // stage registers, one flip
  for (int k = 0; k < NUM_STAGES; k++) begin
    u_mprog.stage_setup(k, 1'b1, tt_kind[k], tt_hit_next[k], tt_miss_next[k], 0, MISS_AD_ROW,
                        7000 + k);
    if (tt_kind[k] == MATCH_TERNARY || tt_kind[k] == MATCH_EXACT_TERNARY)
      u_mprog.tern_select(k, tt_sel[k], tt_len[k]);
    if (tt_kind[k] == MATCH_EXACT_TERNARY)
      u_mprog.exact_select(k, tt_exact_sel[k], 4, $urandom, $urandom);
    for (int a = 0; a < NUM_ACTIONS; a++) begin
      map[a] = '0;
      map[a].counter = tt_counted[k] && a != 0;
    end
    if (tt_counted[k]) u_mprog.action_map(k, map);
  end
  tb.u_drv.flip(12'hFFF);

  // instructions and the miss rows
  for (int k = 0; k < NUM_STAGES; k++) begin
    for (int a = 0; a < 8; a++) u_mprog.tag_instr(k, a, TAG_FIRST + k);
    u_mprog.ad_tags(k, MISS_AD_ROW);
  end

  // entries
  tt_unchained_entries(0, 16);
  tt_unchained_entries(1, 18);
  begin
    // a catch-all near the end, and a pair written into an unchained table
    tern_entry_t e;
    tern_pair_t p;
    phv_bits_t data;
    phv_valid_t valid;
    bit [TERN_KEY_W-1:0] key;
    e.value = '0;
    e.mask  = '0;
    e.act   = tt_act(1, 254, 1'b1);
    u_mprog.tern_write(1, 254, e);
    u_mprog.parsed_phv(tt_pool[0], data, valid);
    key = u_mprog.key_of(data, tt_sel[1], 20);
    p.lo_mask = u_mprog.byte_mask(0, 8);
    p.lo_value = key[TERN_W-1:0] & p.lo_mask;
    u_mprog.parsed_phv(tt_pool[1], data, valid);
    key = u_mprog.key_of(data, tt_sel[1], 20);
    p.hi_mask = u_mprog.byte_mask(0, 4);
    p.hi_value = key[TERN_W-1:0] & p.hi_mask;
    p.act = tt_act(1, 120, 1'b1);
    u_mprog.tern_pair_write(1, 60, p);
  end
  tt_chained_entries(2, 12, tt_written2, singles2);
  tt_chained_entries(3, 12, written3, singles3);
  begin
    tern_pair_t p;
    p = '0;
    p.act = tt_act(3, 254, 1'b1);
    u_mprog.tern_pair_write(3, 127, p);
  end
  tt_unchained_entries(5, 16, 1'b1);
  begin
    // stage 8 keys are all zero
    tern_entry_t e;
    e.value = '0;
    e.mask  = '1;
    e.act   = tt_act(8, 1, 1'b0);
    u_mprog.tern_write(8, 1, e);
    e.value = 160'h55;
    e.act   = tt_act(8, 3, 1'b1);
    u_mprog.tern_write(8, 3, e);
    e.value = '0;
    e.mask  = u_mprog.random_mask(20);
    e.act   = tt_act(8, 7, 1'b1);
    u_mprog.tern_write(8, 7, e);
  end
  tt_chained_entries(9, 10, written9, singles9);
  tt_unchained_entries(11, 12);

  // stage 4: exact entries for some flows, ternary entries that overlap them
  for (int i = 0; i < 4; i++) begin
    exact_entry_t x;
    phv_bits_t data;
    phv_valid_t valid;
    bit placed;
    u_mprog.parsed_phv(tt_pool[i], data, valid);
    x = '0;
    x.key = EXACT_KEY_W'(u_mprog.key_of(data, tt_exact_sel[4], 4));
    x.action = 5'(5 + i % 3);
    x.ad_addr = 12'(400 + i);
    x.res_idx = 14'(4400 + i);
    x.valid = 1'b1;
    tb.u_drv.exact_insert(4, x, placed);
    expect_that(placed, "stage 4 exact entry not placed");
    tt_exact[x.key]   = x;
    tt_rows[4][400+i] = 1'b1;
  end
  tt_unchained_entries(4, 8);
  begin
    tern_entry_t e;
    e.mask  = u_mprog.byte_mask(0, 3);
    e.value = {136'd0, 8'd1, 8'd168, 8'd192};
    e.act   = tt_act(4, 200, 1'b1);
    u_mprog.tern_write(4, 200, e);
  end

  // action data of every row that an entry names
  for (int k = 0; k < NUM_STAGES; k++) tt_row_data(k);

  // reads of what was written
  for (int k = 0; k <= 1; k++) begin
    int count = 0;
    for (int i = 0; i < TERN_ENTRIES && count < 2; i++) begin
      if (u_mprog.tern_shadow[k][i] != '0) begin
        u_mprog.tern_read_check(k, i);
        count++;
      end
    end
  end
  u_mprog.tern_read_check(1, 121);
  u_mprog.tern_pair_read_check(1, 60);
  u_mprog.tern_pair_read_check(3, 127);
  if (singles2.size() != 0) u_mprog.tern_pair_read_check(2, singles2[0]);
  if (singles3.size() != 0) begin
    u_mprog.tern_pair_read_check(3, singles3[0]);
    u_mprog.tern_read_check(3, 2 * singles3[0] + 1);
  end
  u_mprog.tern_pair_read_check(9, written9[0]);
endtask

// the test

task automatic test_ternary();
  /*verilator no_inline_task*/
  logic [31:0] status;
  start(512, 100, 8, 10, 100);
  obs_begin();
  tt_clear_cov();
  u_prog.load_parser();
  begin
    int unsigned conts[$];
    for (int k = 0; k < NUM_STAGES; k++) conts.push_back(TAG_FIRST + k);
    conts = {conts, cw(2), cw(3), ch(8), ch(9)};
    u_mprog.load_observe(conts);
  end
  tt_pool.delete();
  for (int i = 0; i < TERN_POOL; i++) tt_pool.push_back(u_mprog.plain_flow());
  tt_program();
  enable_ingress(1'b0, 0);
  begin
    bit [1:0] deps[NUM_STAGES];
    foreach (deps[k]) deps[k] = 2'd0;
    void'(use_latency(deps, 1'b0));
  end

  // phase 1
  tt_traffic(1000);
  drain();

  // phase 2: entries that won are invalidated or changed, one is read and cleared
  for (int k = 0; k <= 1; k++) begin
    int unsigned best;
    int unsigned best_count;
    int unsigned wins[int];
    best = 0;
    best_count = 0;
    wins = tt_wins[k];
    foreach (wins[i]) begin
      if (wins[i] > best_count) begin
        best = i;
        best_count = wins[i];
      end
    end
    if (best_count > 0) begin
      tern_entry_t e;
      e = u_mprog.tern_shadow[k][best];
      e.act.valid = 1'b0;
      u_mprog.tern_write(k, best, e);
      u_mprog.tern_read_check(k, best);
    end
  end
  begin
    int unsigned victim;
    victim = 0;
    for (int i = 0; i < TERN_ENTRIES; i++) begin
      if (u_mprog.tern_shadow[0][i].act.valid) victim = i;
    end
    u_mprog.tern_read_check(0, victim, 1'b1);
    u_mprog.tern_read_check(0, victim);
  end
  tt_unchained_entries(5, 6, 1'b1);
  tt_row_data(5);

  // unclaimed addresses
  begin
    logic [CTRL_DATA_BITS-1:0] data;
    tb.u_drv.wr(GLOBAL_BASE + 20'(REG_ERR_STATUS), 32'h3F);
    tb.u_drv.table_read(2, TBL_TCAM_PAIR, 16'(TERN_PAIRS), 22, 1'b0, data);
    tb.u_drv.table_read(2, TBL_TCAM, 16'(TERN_ENTRIES), 12, 1'b0, data);
    tb.u_drv.rd(GLOBAL_BASE + 20'(REG_ERR_STATUS), status);
    expect_that(status[ERR_UNCLAIMED_BIT], "ternary addresses past the end not unclaimed");
  end

  fork
    tt_traffic(800);
    begin
      // reads while traffic looks the entries up
      repeat (200) @(posedge tb.clk);
      u_mprog.tern_pair_read_check(2, tt_written2[0]);
      u_mprog.tern_read_check(11, 255);
    end
  join
  drain();

  // counters of the entries that won in stages 1 and 3
  begin
    int reads = 0;
    foreach (tt_count_pkts[n]) begin
      logic [CTRL_DATA_BITS-1:0] data;
      int unsigned stage;
      if (reads >= 8) break;
      stage = n / COUNTER_ROWS;
      tb.u_drv.table_read(stage, TBL_COUNTER, 16'(n % COUNTER_ROWS), 4, 1'b0, data);
      expect_that(data[63:0] == 64'(tt_count_pkts[n]) && data[127:64] == 64'(tt_count_bytes[n]),
                  $sformatf(
                  "stage %0d counter %0d: %0d packets %0d bytes, program gives %0d and %0d",
                  stage,
                  n % COUNTER_ROWS,
                  data[63:0],
                  data[127:64],
                  tt_count_pkts[n],
                  tt_count_bytes[n]
                  ));
      reads++;
    end
    expect_that(reads > 4, "too few counters hit");
  end

  // coverage of the program
  $display("test: ternary hits per stage %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
           cov_tern_hit[0], cov_tern_hit[1], cov_tern_hit[2], cov_tern_hit[3], cov_tern_hit[4],
           cov_tern_hit[5], cov_tern_hit[6], cov_tern_hit[7], cov_tern_hit[8], cov_tern_hit[9],
           cov_tern_hit[10], cov_tern_hit[11]);
  $display("test: overlaps %0d, invalid entries passed %0d, chained halves alone %0d",
           cov_overlap, cov_invalid_above, cov_half_above);
  $display("test: kind 2 exact over ternary %0d, ternary %0d, miss %0d", cov_exact_over_tern,
           cov_tern_in_kind2, cov_kind2_miss);
  $display("test: runs per stage %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", cov_ran[0],
           cov_ran[1], cov_ran[2], cov_ran[3], cov_ran[4], cov_ran[5], cov_ran[6], cov_ran[7],
           cov_ran[8], cov_ran[9], cov_ran[10], cov_ran[11]);
  foreach (cov_next_en[n]) $display("test: next_en to table %0d: %0d packets", n, cov_next_en[n]);
  for (int k = 6; k < NUM_STAGES; k++)
    expect_that(cov_ran[k] > 50 && cov_ran[k] < cov_ran[0] - 50, $sformatf(
                "stage %0d ran on %0d of %0d packets", k, cov_ran[k], cov_ran[0]));
  expect_that(cov_tern_miss[5] > 50, "stage 5 rarely misses");
  foreach (tt_kind[k]) begin
    if (tt_kind[k] == MATCH_TERNARY && k != 8)
      expect_that(cov_tern_hit[k] > 20 && cov_tern_miss[k] + cov_tern_hit[k] > 100, $sformatf(
                  "stage %0d: %0d hits %0d misses", k, cov_tern_hit[k], cov_tern_miss[k]));
  end
  expect_that(cov_tern_hit[8] > 0, "stage 8 zero key never hit");
  expect_that(cov_overlap > 100, "too few overlapping match_count");
  expect_that(cov_invalid_above > 10, "too few invalid entries passed over");
  expect_that(cov_half_above > 10, "too few chained entries with one half matching");
  expect_that(cov_exact_over_tern > 10 && cov_tern_in_kind2 > 10 && cov_kind2_miss > 10,
              "kind 2 outcomes missing");
  expect_that(cov_next_en.size() >= 3, "too few next_en targets taken");
  obs_finish();
  $display("test: %0d clocks", tb.cycle);
  finish(1800);
endtask

// ternary commits under full traffic

localparam bit [31:0] CM_IP_A = 32'hC0A8_010A;
localparam bit [31:0] CM_IP_B = 32'hC0A8_0214;
localparam bit [31:0] CM_IP_C = 32'hC0A8_031E;
localparam bit [31:0] CM_DST_A = 32'h0A01_0001;
localparam bit [31:0] CM_DST_B = 32'h0A02_0002;
localparam int unsigned CM_UNCHAINED[2] = '{0, 6};
localparam int unsigned CM_CHAINED[2] = '{3, 9};
localparam int unsigned CM_ROWS[5] = '{2, 5, 6, 9, 255};

sel_list_t   cm_sel;
tern_entry_t cm_entry  [         2];
tern_pair_t  cm_pair   [         2];
bit          cm_version[NUM_STAGES];

function automatic bit [TERN_KEY_W-1:0] cm_key(bit [31:0] src, bit [31:0] dst, bit [7:0] proto);
  phv_bits_t data;
  data = '0;
  u_mprog.put_cont(data, cw(2), src);
  u_mprog.put_cont(data, cw(3), dst);
  u_mprog.put_cont(data, cb(1), 32'(proto));
  return u_mprog.key_of(data, cm_sel, 40);
endfunction

function automatic tern_action_t cm_action(int unsigned action, int unsigned row);
  tern_action_t a;
  a = '0;
  a.valid = 1'b1;
  a.action = 5'(action);
  a.ad_addr = 12'(row);
  a.res_idx = 14'(row);
  return a;
endfunction

// allowed tags of the target stages for a packet
function automatic obs_expect_t cm_expect(pkt_desc_t d);
  obs_expect_t e;
  bit in_16;
  bit dst_in_8;
  in_16 = d.src_ip[31:16] == 16'hC0A8;
  dst_in_8 = d.dst_ip[31:24] == 8'h0A;
  foreach (CM_UNCHAINED[i]) begin
    int unsigned k = CM_UNCHAINED[i];
    bit [31:0] t0;
    bit [31:0] t1;
    if (d.src_ip == CM_IP_C) begin
      t0 = u_mprog.tag_value(k, 2, 4);
      t1 = t0;
    end else if (in_16) begin
      t0 = u_mprog.tag_value(k, 9, 3);
      t1 = t0;
      if (d.proto == 8'd17 && d.src_ip == CM_IP_A) t1 = u_mprog.tag_value(k, 5, 1);
      if (d.proto == 8'd17 && d.src_ip == CM_IP_B) t1 = u_mprog.tag_value(k, 6, 2);
    end else begin
      t0 = u_mprog.tag_value(k, 255, 5);
      t1 = t0;
    end
    obs_allow(e, TAG_FIRST + k, t0, t1);
  end
  foreach (CM_CHAINED[i]) begin
    int unsigned k = CM_CHAINED[i];
    bit [31:0] t0;
    bit [31:0] t1;
    if (d.src_ip == CM_IP_C) begin
      t0 = u_mprog.tag_value(k, 2, 4);
      t1 = t0;
    end else if (in_16 && dst_in_8) begin
      t0 = u_mprog.tag_value(k, 9, 3);
      t1 = t0;
      if (d.proto == 8'd17 && d.src_ip == CM_IP_A && d.dst_ip == CM_DST_A)
        t1 = u_mprog.tag_value(k, 5, 1);
      if (d.proto == 8'd17 && d.src_ip == CM_IP_B && d.dst_ip == CM_DST_B)
        t1 = u_mprog.tag_value(k, 6, 2);
    end else begin
      t0 = u_mprog.tag_value(k, 255, 5);
      t1 = t0;
    end
    obs_allow(e, TAG_FIRST + k, t0, t1);
  end
  return e;
endfunction

function automatic pkt_desc_t cm_packet_desc();
  pkt_desc_t   d;
  int unsigned pick;
  d = u_mprog.plain_flow();
  d.proto = ($urandom_range(99, 0) < 90) ? 8'd17 : 8'd6;
  pick = $urandom_range(99, 0);
  if (pick < 35) d.src_ip = CM_IP_A;
  else if (pick < 70) d.src_ip = CM_IP_B;
  else if (pick < 80) d.src_ip = CM_IP_C;
  else if (pick < 90) d.src_ip = {16'hC0A8, 16'($urandom)};
  else d.src_ip = {16'hAC10, 16'($urandom)};
  pick = $urandom_range(99, 0);
  if (pick < 40) d.dst_ip = CM_DST_A;
  else if (pick < 80) d.dst_ip = CM_DST_B;
  else if (pick < 90) d.dst_ip = {8'h0A, 24'($urandom)};
  else d.dst_ip = {8'hAC, 24'($urandom)};
  return d;
endfunction

task automatic cm_program();
  /*verilator no_inline_task*/
  sel_list_t lo;
  sel_list_t hi;
  tern_entry_t e;
  tern_pair_t p;
  bit [TERN_KEY_W-1:0] key;
  lo = u_mprog.bytes_of_list('{cw(2), cb(1), cw(3), ch(8), ch(9), cb(0), ch(0), ch(1), ch(2)});
  hi = u_mprog.bytes_of_list('{cw(3), ch(3), ch(4), ch(5), cw(0), cw(1), ch(7)});
  cm_sel = {lo, hi};

  // every stage runs; the targets are ternary, the rest keyless
  for (int k = 0; k < NUM_STAGES; k++) begin
    bit chained;
    bit target;
    chained = k == CM_CHAINED[0] || k == CM_CHAINED[1];
    target  = chained || k == CM_UNCHAINED[0] || k == CM_UNCHAINED[1];
    u_mprog.stage_setup(k, 1'b1, target ? MATCH_TERNARY : MATCH_KEYLESS,
                        (k == 11) ? TABLE_END : k + 1, (k == 11) ? TABLE_END : k + 1, 0,
                        MISS_AD_ROW, 0);
    if (target) begin
      u_mprog.stage_put(k, SREG_TERN_KEY, chained ? 40 : 20);
      for (int j = 0; j < (chained ? 24 : 5); j++) begin
        if (j < 5 || j >= 20) u_mprog.stage_put(k, SREG_TERN_KEY_SEL + 12'(4 * j), cm_sel[j]);
      end
    end
  end
  tb.u_drv.flip(12'hFFF);
  for (int k = 0; k < NUM_STAGES; k++) begin
    u_mprog.tag_instr(k, 0, TAG_FIRST + k);
    u_mprog.ad_tags(k, MISS_AD_ROW);
  end

  // target versions: A match_count source A with UDP, B source B; chained also needs the destination
  key = cm_key(CM_IP_A, CM_DST_A, 8'd17);
  cm_entry[0].mask = u_mprog.byte_mask(0, 5);
  cm_entry[0].value = key[TERN_W-1:0] & cm_entry[0].mask;
  cm_entry[0].act = cm_action(1, 5);
  cm_pair[0].lo_mask = cm_entry[0].mask;
  cm_pair[0].lo_value = cm_entry[0].value;
  cm_pair[0].hi_mask = u_mprog.byte_mask(0, 4);
  cm_pair[0].hi_value = key[TERN_KEY_W-1:TERN_W] & cm_pair[0].hi_mask;
  cm_pair[0].act = cm_entry[0].act;
  key = cm_key(CM_IP_B, CM_DST_B, 8'd17);
  cm_entry[1].mask = cm_entry[0].mask;
  cm_entry[1].value = key[TERN_W-1:0] & cm_entry[1].mask;
  cm_entry[1].act = cm_action(2, 6);
  cm_pair[1].lo_mask = cm_entry[1].mask;
  cm_pair[1].lo_value = cm_entry[1].value;
  cm_pair[1].hi_mask = cm_pair[0].hi_mask;
  cm_pair[1].hi_value = key[TERN_KEY_W-1:TERN_W] & cm_pair[1].hi_mask;
  cm_pair[1].act = cm_entry[1].act;

  foreach (CM_UNCHAINED[i]) begin
    int unsigned k = CM_UNCHAINED[i];
    key = cm_key(CM_IP_C, 0, 0);
    e.mask = u_mprog.byte_mask(0, 4);
    e.value = key[TERN_W-1:0] & e.mask;
    e.act = cm_action(4, 2);
    u_mprog.tern_write(k, 2, e);
    u_mprog.tern_write(k, 5, cm_entry[0]);
    e.mask  = u_mprog.byte_mask(0, 2);
    e.value = key[TERN_W-1:0] & e.mask;
    e.act   = cm_action(3, 9);
    u_mprog.tern_write(k, 9, e);
    e.mask  = '0;
    e.value = '0;
    e.act   = cm_action(5, 255);
    u_mprog.tern_write(k, 255, e);
    cm_version[k] = 1'b0;
  end
  foreach (CM_CHAINED[i]) begin
    int unsigned k = CM_CHAINED[i];
    key = cm_key(CM_IP_C, 0, 0);
    p = '0;
    p.lo_mask = u_mprog.byte_mask(0, 4);
    p.lo_value = key[TERN_W-1:0] & p.lo_mask;
    p.act = cm_action(4, 2);
    u_mprog.tern_pair_write(k, 1, p);
    u_mprog.tern_pair_write(k, 2, cm_pair[0]);
    key = cm_key(CM_IP_C, CM_DST_A, 0);
    p.lo_mask = u_mprog.byte_mask(0, 2);
    p.lo_value = key[TERN_W-1:0] & p.lo_mask;
    p.hi_mask = u_mprog.byte_mask(0, 1);
    p.hi_value = key[TERN_KEY_W-1:TERN_W] & p.hi_mask;
    p.act = cm_action(3, 9);
    u_mprog.tern_pair_write(k, 4, p);
    p = '0;
    p.act = cm_action(5, 255);
    u_mprog.tern_pair_write(k, 127, p);
    cm_version[k] = 1'b0;
  end
  for (int k = 0; k < NUM_STAGES; k++) begin
    if (k == CM_UNCHAINED[0] || k == CM_UNCHAINED[1] || k == CM_CHAINED[0] || k == CM_CHAINED[1]) begin
      for (int a = 1; a <= 5; a++) u_mprog.tag_instr(k, a, TAG_FIRST + k);
      foreach (CM_ROWS[i]) u_mprog.ad_tags(k, CM_ROWS[i]);
    end
  end
endtask

// the other version of a target entry
task automatic cm_commit(input int unsigned stage);
  /*verilator no_inline_task*/
  bit chained;
  chained = stage == CM_CHAINED[0] || stage == CM_CHAINED[1];
  cm_version[stage] = !cm_version[stage];
  if (chained) u_mprog.tern_pair_write(stage, 2, cm_pair[cm_version[stage]]);
  else u_mprog.tern_write(stage, 5, cm_entry[cm_version[stage]]);
endtask

task automatic test_ternary_commit();
  /*verilator no_inline_task*/
  int unsigned order           [$];
  int unsigned full_from;
  bit          feeding;
  longint      first_cycle;
  longint      full_cycle;
  longint      last_cycle;
  longint      longest;
  longint      accepted_before;
  longint      slots_before;
  longint      packets;
  longint      slots;
  real         rate;
  real         full_rate;
  start(512, 100, 4, 0, 100);
  obs_begin();
  u_prog.load_parser();
  begin
    int unsigned conts[$];
    for (int k = 0; k < NUM_STAGES; k++) conts.push_back(TAG_FIRST + k);
    u_mprog.load_observe(conts);
  end
  cm_program();
  enable_ingress(1'b0, 0);
  begin
    bit [1:0] deps[NUM_STAGES];
    foreach (deps[k]) deps[k] = 2'd0;
    void'(use_latency(deps, 1'b0));
  end

  // unchained targets, then chained, then all four in turn, the last ones with every staging word
  for (int i = 0; i < 120; i++) order.push_back(CM_UNCHAINED[i%2]);
  for (int i = 0; i < 120; i++) order.push_back(CM_CHAINED[i%2]);
  full_from = 304;
  for (int i = 0; i < 128; i++)
    order.push_back(i % 2 ? CM_CHAINED[(i/2)%2] : CM_UNCHAINED[(i/2)%2]);

  feeding = 1'b1;
  fork
    begin
      while (feeding) begin
        if (tb.u_src.send_q.size() < 48) begin
          pkt_desc_t d;
          d = cm_packet_desc();
          send_observed(flow_packet(d), cm_expect(d));
        end else begin
          @(posedge tb.clk);
        end
      end
    end
    begin
      wait (tb.u_src.accepted >= 300);
      @(posedge tb.clk);
      accepted_before = tb.u_src.accepted;
      slots_before = tb.u_sb.ctrl_slots;
      tb.u_src.clear_stats();
      tb.u_src.count_stalls = 1'b1;
      first_cycle = tb.cycle;
      longest = 0;
      foreach (order[i]) begin
        longint begin_cycle;
        if (i == full_from) full_cycle = tb.cycle;
        if (i >= full_from) begin
          for (int w = 0; w < STAGING_WORDS; w++) tb.u_drv.staging_known[w] = 1'b0;
        end
        begin_cycle = tb.cycle;
        cm_commit(order[i]);
        if (tb.cycle - begin_cycle > longest) longest = tb.cycle - begin_cycle;
        expect_that(tb.u_src.send_q.size() != 0, "traffic ran dry during the commits");
      end
      last_cycle = tb.cycle;
      repeat (8) @(posedge tb.clk);
      tb.u_src.count_stalls = 1'b0;
      packets = tb.u_src.accepted - accepted_before;
      slots = tb.u_sb.ctrl_slots - slots_before;
      repeat (400) @(posedge tb.clk);
      feeding = 1'b0;
    end
  join
  drain();

  // the last version of each target reads back
  foreach (CM_UNCHAINED[i]) u_mprog.tern_read_check(CM_UNCHAINED[i], 5);
  foreach (CM_CHAINED[i]) u_mprog.tern_pair_read_check(CM_CHAINED[i], 2);

  rate = real'(last_cycle - first_cycle) / real'(order.size());
  full_rate = real'(last_cycle - full_cycle) / real'(order.size() - full_from);
  $display("test: %0d commits over %0d clocks, %0.1f clocks per commit, longest %0d",
           order.size(), last_cycle - first_cycle, rate, longest);
  $display("test: the last %0d commits with every staging word written: %0.1f clocks per commit",
           order.size() - full_from, full_rate);
  $display("test: %0d packets accepted during the commits, %0d control slots, %0d stall clocks",
           packets, slots, tb.u_src.stall_clocks);
  $display("test: %0d packets observed, %0d torn lookups", obs_checked, obs_bad);
  expect_that(order.size() >= 200, "fewer than 200 commits");
  expect_that(rate <= 64.0, $sformatf("commit rate %0.1f clocks per commit, limit 64", rate));
  expect_that(full_rate <= 64.0, $sformatf(
              "commit rate with full staging %0.1f clocks per commit, limit 64", full_rate));
  obs_finish();
  $display("test: %0d clocks", tb.cycle);
  finish(packets);
endtask

// gateway

localparam int unsigned GW_STAGES = 6;
localparam int unsigned GW_RAN = H_BASE + 40;
localparam int unsigned GW_BIT_ONE = H_BASE + 52;
localparam int unsigned GW_BIT_ZERO = H_BASE + 64;

gw_cfg_t gw_cfg           [NUM_STAGES];
longint  gw_op_true       [         8];
longint  gw_op_false      [         8];
longint  gw_outcomes      [         4];
longint  gw_ran_pkts      [NUM_STAGES];
longint  gw_ran_bytes     [NUM_STAGES];
longint  gw_skip_runs;
longint  gw_disabled_runs;

function automatic gw_cmp_t gw_random_cmp(int unsigned stage, int unsigned op);
  gw_cmp_t c;
  int unsigned pattern;
  c = '0;
  c.op = gw_op_e'(op);
  c.mask = 32'hFFFF_FFFF;
  pattern = $urandom_range(6, 0);
  if (pattern == 3 && stage == 0) pattern = 0;
  if (op == GW_VALID) begin
    int unsigned conts[5] = '{ch(8), cw(3), 230, cb(60), 0};
    conts[4] = (stage == 0) ? ch(9) : GW_RAN + $urandom_range(stage - 1, 0);
    c.a_sel  = cont_idx_t'(conts[$urandom_range(4, 0)]);
    return c;
  end
  case (pattern)
    0: begin
      c.a_sel = cb(0);
      c.constant = 32'($urandom_range(250, 5));
      if ($urandom_range(1, 0)) c.mask = 32'h0000_00F0;
    end
    1: begin
      c.a_sel = cw(3);
      c.constant = tt_pool[$urandom_range(TERN_POOL-1, 0)].dst_ip;
      case ($urandom_range(
          2, 0
      ))
        0: c.mask = 32'hFFFF_0000;
        1: c.mask = 32'hFFFF_FF00;
        default: ;
      endcase
    end
    2: begin
      c.a_sel  = ch(8);
      c.b_sel  = ch(9);
      c.b_cont = 1'b1;
      c.mask   = 32'h0000_0003;
    end
    3: begin
      int unsigned j = $urandom_range(stage - 1, 0);
      c.a_sel = GW_RAN + j;
      c.constant = 32'h100 + j;
      c.mask = 32'h0000_FFFF;
    end
    4: begin
      c.a_sel = 230;
      c.constant = 32'($urandom_range(1, 0));
      if ($urandom_range(1, 0)) begin
        c.a_sel  = cb(0);
        c.b_cont = 1'b1;
        c.b_sel  = 240;
        c.mask   = 32'h0000_0080;
      end
    end
    5: begin
      c.a_sel = cb(1);
      c.constant = 32'd17;
      c.mask = 32'h0000_00FF;
    end
    default: begin
      c.a_sel  = cw(2);
      c.b_sel  = cw(3);
      c.b_cont = 1'b1;
      c.mask   = 32'h0000_0003;
    end
  endcase
  return c;
endfunction

function automatic gw_cfg_t gw_random(int unsigned stage, int unsigned phase);
  gw_cfg_t g;
  int unsigned choices[5];
  g = '0;
  g.enable = !(phase == 1 && stage == 3);
  choices = '{
      stage + 1,
      stage + 2,
      11,
      TABLE_END,
      (stage == 0) ? 0 : $urandom_range(stage - 1, 0)
  };
  g.skip_next = 4'(choices[$urandom_range(4, 0)]);
  g.table_bits = $urandom;
  for (int c = 0; c < GW_CMPS; c++) g.cmp[c] = gw_random_cmp(stage, (stage * 4 + c + phase) % 8);
  return g;
endfunction

function automatic bit gw_compare_ref(gw_cmp_t c, phv_bits_t data, phv_valid_t valid);
  bit [31:0] a;
  bit [31:0] b;
  a = (c.a_sel < NUM_CONT) ? u_mprog.get_cont(data, c.a_sel) : 32'h0;
  if (c.b_cont) b = (c.b_sel < NUM_CONT) ? u_mprog.get_cont(data, c.b_sel) : 32'h0;
  else b = c.constant;
  case (c.op)
    3'd0: return (a & c.mask) == (b & c.mask);
    3'd1: return (a & c.mask) != (b & c.mask);
    3'd2: return (a & c.mask) < (b & c.mask);
    3'd3: return (a & c.mask) > (b & c.mask);
    3'd4: return (c.a_sel < NUM_CONT) && valid[c.a_sel];
    3'd6: return 1'b1;
    default: return 1'b0;
  endcase
endfunction

function automatic obs_expect_t gw_expect(pkt_desc_t d);
  obs_expect_t e;
  phv_bits_t   data;
  phv_valid_t  valid;
  int unsigned next;
  u_mprog.parsed_phv(d, data, valid);
  next = 0;
  for (int k = 0; k < NUM_STAGES; k++) begin
    if (next == k) begin
      bit [1:0] outcome;
      outcome = 2'd0;
      if (k < GW_STAGES && gw_cfg[k].enable) begin
        int unsigned row;
        row = 0;
        for (int c = 0; c < GW_CMPS; c++) begin
          bit r;
          r = gw_compare_ref(gw_cfg[k].cmp[c], data, valid);
          if (r) begin
            row += 1 << c;
            gw_op_true[gw_cfg[k].cmp[c].op]++;
          end else begin
            gw_op_false[gw_cfg[k].cmp[c].op]++;
          end
        end
        outcome = gw_cfg[k].table_bits[row];
        gw_outcomes[outcome]++;
      end else if (k < GW_STAGES) begin
        gw_disabled_runs++;
      end
      if (outcome[1]) begin
        next = gw_cfg[k].skip_next;
        gw_skip_runs++;
      end else begin
        u_mprog.put_cont(data, GW_RAN + k, 32'h100 + k);
        valid[GW_RAN+k] = 1'b1;
        if (outcome[0]) begin
          u_mprog.put_cont(data, GW_BIT_ONE + k, 32'h200 + k);
          valid[GW_BIT_ONE+k] = 1'b1;
        end else begin
          u_mprog.put_cont(data, GW_BIT_ZERO + k, 32'h300 + k);
          valid[GW_BIT_ZERO+k] = 1'b1;
        end
        next = (k == 11) ? TABLE_END : k + 1;
        gw_ran_pkts[k]++;
        gw_ran_bytes[k] += d.pkt_len;
      end
    end
  end
  for (int k = 0; k < NUM_STAGES; k++) begin
    obs_allow(e, GW_RAN + k, u_mprog.get_cont(data, GW_RAN + k), u_mprog.get_cont(data, GW_RAN + k
              ));
    obs_allow(e, GW_BIT_ONE + k, u_mprog.get_cont(data, GW_BIT_ONE + k), u_mprog.get_cont(
              data, GW_BIT_ONE + k));
    obs_allow(e, GW_BIT_ZERO + k, u_mprog.get_cont(data, GW_BIT_ZERO + k), u_mprog.get_cont(
              data, GW_BIT_ZERO + k));
  end
  return e;
endfunction

task automatic test_gateway();
  /*verilator no_inline_task*/
  action_map_t map[NUM_ACTIONS];
  start(512, 100, 8, 10, 100);
  obs_begin();
  foreach (gw_ran_pkts[k]) begin
    gw_ran_pkts[k]  = 0;
    gw_ran_bytes[k] = 0;
  end
  foreach (gw_op_true[i]) begin
    gw_op_true[i]  = 0;
    gw_op_false[i] = 0;
  end
  foreach (gw_outcomes[i]) gw_outcomes[i] = 0;
  gw_skip_runs = 0;
  gw_disabled_runs = 0;
  u_prog.load_parser();
  begin
    int unsigned conts[$];
    for (int k = 0; k < NUM_STAGES; k++)
    conts = {conts, GW_RAN + k, GW_BIT_ONE + k, GW_BIT_ZERO + k};
    u_mprog.load_observe(conts);
  end
  tt_pool.delete();
  for (int i = 0; i < TERN_POOL; i++) tt_pool.push_back(u_mprog.plain_flow());

  // keyless stages in both banks; each run writes its containers and counts
  foreach (map[a]) map[a] = '0;
  map[0].counter = 1'b1;
  for (int bank = 0; bank < 2; bank++) begin
    for (int k = 0; k < NUM_STAGES; k++) begin
      u_mprog.stage_setup(k, 1'b1, MATCH_KEYLESS, (k == 11) ? TABLE_END : k + 1,
                          (k == 11) ? TABLE_END : k + 1, 0, 0, 50 + k);
      if (k < GW_STAGES) u_mprog.action_map(k, map);
    end
    tb.u_drv.flip(12'hFFF);
  end
  for (int k = 0; k < NUM_STAGES; k++) begin
    vliw_slot_t slots[NUM_CONT];
    foreach (slots[i]) slots[i] = '0;
    slots[GW_RAN+k] = vslot(VOP_SET, BSRC_IMM, 16'(32'h100 + k));
    slots[GW_BIT_ONE+k] =
        vslot(VOP_SET, BSRC_IMM, 16'(32'h200 + k), 0, 0, 1'b1, 2'(PRED_GATEWAY), 1'b0);
    slots[GW_BIT_ZERO+k] =
        vslot(VOP_SET, BSRC_IMM, 16'(32'h300 + k), 0, 0, 1'b1, 2'(PRED_GATEWAY), 1'b1);
    tb.u_drv.instr_write(k, 0, slots);
  end

  for (int phase = 0; phase < 4; phase++) begin
    for (int k = 0; k < GW_STAGES; k++) begin
      gw_cfg[k] = gw_random(k, phase);
      u_mprog.gateway(k, gw_cfg[k]);
    end
    tb.u_drv.flip(12'hFFF);
    if (phase == 0) begin
      enable_ingress(1'b0, 0);
      begin
        bit [1:0] deps[NUM_STAGES];
        foreach (deps[k]) deps[k] = 2'd0;
        void'(use_latency(deps, 1'b0));
      end
    end
    for (int i = 0; i < 600; i++) begin
      pkt_desc_t d;
      d = ($urandom_range(99, 0) < 60) ? tt_pool[$urandom_range(TERN_POOL-1, 0)] :
          u_mprog.plain_flow();
      d.ttl = 8'($urandom_range(255, 1));
      send_observed(flow_packet(d), gw_expect(d));
    end
    drain();
  end

  // skipped runs counted nothing
  for (int k = 0; k < GW_STAGES; k++) begin
    logic [CTRL_DATA_BITS-1:0] data;
    tb.u_drv.table_read(k, TBL_COUNTER, 16'(50 + k), 4, 1'b0, data);
    expect_that(data[63:0] == 64'(gw_ran_pkts[k]) && data[127:64] == 64'(gw_ran_bytes[k]),
                $sformatf(
                "stage %0d counter: %0d packets %0d bytes, program gives %0d and %0d",
                k,
                data[63:0],
                data[127:64],
                gw_ran_pkts[k],
                gw_ran_bytes[k]
                ));
  end

  for (int op = 0; op < 8; op++)
    $display("test: gateway op %0d true %0d false %0d", op, gw_op_true[op], gw_op_false[op]);
  $display("test: outcomes %0d %0d %0d %0d, skips %0d, runs with the gateway disabled %0d",
           gw_outcomes[0], gw_outcomes[1], gw_outcomes[2], gw_outcomes[3], gw_skip_runs,
           gw_disabled_runs);
  for (int op = 0; op < 5; op++)
    expect_that(gw_op_true[op] > 20 && gw_op_false[op] > 20, $sformatf(
                "gateway op %0d true %0d false %0d", op, gw_op_true[op], gw_op_false[op]));
  expect_that(gw_op_false[5] > 0 && gw_op_true[6] > 0 && gw_op_false[7] > 0,
              "constant comparisons not evaluated");
  foreach (gw_outcomes[i]) expect_that(gw_outcomes[i] > 20, $sformatf("outcome %0d rare", i));
  expect_that(gw_disabled_runs > 0, "no run with the gateway disabled");
  obs_finish();
  $display("test: %0d clocks", tb.cycle);
  finish(2400);
endtask

// dependencies

localparam int unsigned DEP_CHAIN = W_BASE + 20;
localparam int unsigned DEP_LAST = W_BASE + 21;
localparam int unsigned DEP_MARK = H_BASE + 20;
localparam int unsigned DEP_HIT = H_BASE + 32;

typedef struct {
  bit [1:0]    dep[NUM_STAGES];
  bit          deep;
  int unsigned first;
  bit          enable[NUM_STAGES];
  int unsigned hit_next[NUM_STAGES];
  int unsigned miss_next[NUM_STAGES];
} dep_prog_t;

dep_prog_t dep_cur;
longint    dep_pairs [3][3];
longint    dep_vis   [4][2];

function automatic bit [15:0] dep_mark(int unsigned stage);
  return 16'h5A00 + 16'(stage);
endfunction

function automatic int unsigned dep_class(bit [1:0] setting);
  return (setting == 2'd3) ? 0 : setting;
endfunction

function automatic dep_prog_t dep_plain(bit [1:0] setting, bit deep);
  dep_prog_t p;
  foreach (p.dep[k]) p.dep[k] = setting;
  p.deep  = deep;
  p.first = 0;
  for (int k = 0; k < NUM_STAGES; k++) begin
    p.enable[k] = 1'b1;
    p.hit_next[k] = (k == 11) ? TABLE_END : k + 1;
    p.miss_next[k] = p.hit_next[k];
  end
  return p;
endfunction

function automatic int unsigned dep_random_next(int unsigned stage);
  int unsigned pick = $urandom_range(99, 0);
  int unsigned next;
  if (pick < 55) next = stage + 1;
  else if (pick < 70) next = stage + 2;
  else if (pick < 80) next = stage + 3;
  else if (pick < 92) next = TABLE_END;
  else next = $urandom_range(stage, 0);
  return (next > TABLE_END) ? TABLE_END : next;
endfunction

function automatic dep_prog_t dep_random(bit subsets);
  dep_prog_t p;
  p = dep_plain(2'd0, $urandom_range(99, 0) < 20);
  foreach (p.dep[k]) p.dep[k] = 2'($urandom_range(3, 0));
  if (subsets) begin
    p.first = ($urandom_range(99, 0) < 70) ? 0 : $urandom_range(2, 1);
    for (int k = 0; k < NUM_STAGES; k++) begin
      p.enable[k] = $urandom_range(99, 0) < 75;
      p.hit_next[k] = dep_random_next(k);
      p.miss_next[k] = dep_random_next(k);
    end
  end
  return p;
endfunction

// the observed containers after the program, with the PHVs of each setting
function automatic obs_expect_t dep_expect(pkt_desc_t d);
  obs_expect_t e;
  phv_bits_t parsed;
  phv_valid_t valid;
  phv_bits_t match_phv[NUM_STAGES];
  phv_bits_t action_phv[NUM_STAGES];
  phv_bits_t out_phv[NUM_STAGES];
  bit ran[NUM_STAGES];
  int unsigned next;
  u_mprog.parsed_phv(d, parsed, valid);
  next = dep_cur.first;
  for (int k = 0; k < NUM_STAGES; k++) begin
    int unsigned setting;
    setting = (k == 0) ? 0 : dep_class(dep_cur.dep[k]);
    case (setting)
      1: begin
        match_phv[k]  = match_phv[k-1];
        action_phv[k] = out_phv[k-1];
        out_phv[k]    = action_phv[k];
      end
      2: begin
        match_phv[k]  = match_phv[k-1];
        action_phv[k] = action_phv[k-1];
        out_phv[k]    = out_phv[k-1];
      end
      default: begin
        match_phv[k]  = (k == 0) ? parsed : out_phv[k-1];
        action_phv[k] = match_phv[k];
        out_phv[k]    = match_phv[k];
      end
    endcase
    ran[k] = dep_cur.enable[k] && next == k;
    if (ran[k]) begin
      bit hit;
      if (k == 0) hit = u_mprog.get_cont(match_phv[k], cb(1)) == 32'd17;
      else hit = u_mprog.get_cont(match_phv[k], DEP_MARK + k - 1) == 32'(dep_mark(k - 1));
      u_mprog.put_cont(out_phv[k], DEP_CHAIN, u_mprog.get_cont(action_phv[k], DEP_CHAIN
                       ) + (32'h1 << k));
      u_mprog.put_cont(out_phv[k], DEP_LAST, 32'h100 + k);
      u_mprog.put_cont(out_phv[k], DEP_MARK + k, 32'(dep_mark(k)));
      u_mprog.put_cont(out_phv[k], DEP_HIT + k, hit ? 32'hA00 + k : 32'hB00 + k);
      next = hit ? dep_cur.hit_next[k] : dep_cur.miss_next[k];
      if (k > 0 && ran[k-1]) dep_vis[dep_cur.dep[k]][hit]++;
      if (k > 1 && ran[k-1] && ran[k-2])
        dep_pairs[dep_class(dep_cur.dep[k-1])][dep_class(dep_cur.dep[k])]++;
    end
  end
  obs_allow(e, DEP_CHAIN, u_mprog.get_cont(out_phv[11], DEP_CHAIN), u_mprog.get_cont(
            out_phv[11], DEP_CHAIN));
  obs_allow(e, DEP_LAST, u_mprog.get_cont(out_phv[11], DEP_LAST), u_mprog.get_cont(
            out_phv[11], DEP_LAST));
  for (int k = 0; k < NUM_STAGES; k++) begin
    obs_allow(e, DEP_MARK + k, u_mprog.get_cont(out_phv[11], DEP_MARK + k), u_mprog.get_cont(
              out_phv[11], DEP_MARK + k));
    obs_allow(e, DEP_HIT + k, u_mprog.get_cont(out_phv[11], DEP_HIT + k), u_mprog.get_cont(
              out_phv[11], DEP_HIT + k));
  end
  return e;
endfunction

// exact tables keyed on the previous stage's mark, written into both banks
task automatic dep_template();
  /*verilator no_inline_task*/
  int unsigned conts[$];
  conts = {DEP_CHAIN, DEP_LAST};
  for (int k = 0; k < NUM_STAGES; k++) conts.push_back(DEP_MARK + k);
  for (int k = 0; k < NUM_STAGES; k++) conts.push_back(DEP_HIT + k);
  u_mprog.load_observe(conts);
  for (int bank = 0; bank < 2; bank++) begin
    for (int k = 0; k < NUM_STAGES; k++) begin
      u_mprog.stage_setup(k, 1'b0, MATCH_EXACT, (k == 11) ? TABLE_END : k + 1,
                          (k == 11) ? TABLE_END : k + 1, 0, 0, 0);
      if (k == 0) u_mprog.exact_select(k, u_mprog.bytes_of(cb(1)), 1, '0, '0);
      else u_mprog.exact_select(k, u_mprog.bytes_of(DEP_MARK + k - 1), 2, '0, 32'h2468_0000 + k);
    end
    tb.u_drv.flip(12'hFFF);
  end
  for (int k = 0; k < NUM_STAGES; k++) begin
    exact_entry_t x;
    phv_bits_t data;
    bit placed;
    for (int hit = 0; hit < 2; hit++) begin
      vliw_slot_t slots[NUM_CONT];
      foreach (slots[i]) slots[i] = '0;
      slots[DEP_CHAIN]  = vslot(VOP_ADD, BSRC_IMM, 16'(1 << k), 7'(DEP_CHAIN - W_BASE));
      slots[DEP_LAST]   = vslot(VOP_SET, BSRC_IMM, 16'(32'h100 + k));
      slots[DEP_MARK+k] = vslot(VOP_SET, BSRC_IMM, dep_mark(k));
      slots[DEP_HIT+k]  = vslot(VOP_SET, BSRC_IMM, 16'(hit ? 32'hA00 + k : 32'hB00 + k));
      tb.u_drv.instr_write(k, hit, slots);
    end
    data = '0;
    if (k == 0) begin
      u_mprog.put_cont(data, cb(1), 32'd17);
      x.key = EXACT_KEY_W'(u_mprog.key_of(data, u_mprog.bytes_of(cb(1)), 1));
    end else begin
      u_mprog.put_cont(data, DEP_MARK + k - 1, 32'(dep_mark(k - 1)));
      x.key = EXACT_KEY_W'(u_mprog.key_of(data, u_mprog.bytes_of(DEP_MARK + k - 1), 2));
    end
    x.valid   = 1'b1;
    x.action  = 5'd1;
    x.ad_addr = '0;
    x.res_idx = '0;
    tb.u_drv.exact_insert(k, x, placed);
    expect_that(placed, "dependency entry not placed");
  end
endtask

// a program at idle: dependencies, then the banked registers and a flip
task automatic dep_load(input dep_prog_t p, output int unsigned latency);
  /*verilator no_inline_task*/
  tb.u_drv.set_ctrl(1'b0, dep_cur.deep, 4'(dep_cur.first));
  tb.u_drv.wait_cmd_idle();
  tb.u_drv.wait_idle();
  for (int k = 0; k < NUM_STAGES; k++) begin
    if (p.dep[k] != dep_cur.dep[k]) dep_write(k, p.dep[k]);
  end
  for (int k = 0; k < NUM_STAGES; k++) begin
    u_mprog.stage_put(k, SREG_TABLE_CTRL, {29'd0, MATCH_EXACT, p.enable[k]});
    u_mprog.stage_put(k, SREG_NEXT_TABLE, {24'd0, 4'(p.miss_next[k]), 4'(p.hit_next[k])});
  end
  tb.u_drv.flip(12'hFFF);
  dep_cur = p;
  enable_ingress(p.deep, p.first);
  latency = use_latency(p.dep, p.deep);
endtask

task automatic dep_write(input int unsigned stage, input bit [1:0] setting);
  /*verilator no_inline_task*/
  tb.u_drv.wr(tb.u_drv.stage_addr(stage, SREG_DEPENDENCY), 32'(setting));
  if (stage % 4 == 1) tb.u_drv.rd_model(tb.u_drv.stage_addr(stage, SREG_DEPENDENCY));
endtask

task automatic dep_traffic(input int unsigned n);
  /*verilator no_inline_task*/
  for (int unsigned i = 0; i < n; i++) begin
    pkt_desc_t d;
    d = u_mprog.plain_flow();
    send_observed(flow_packet(d), dep_expect(d));
  end
endtask

function automatic void dep_clear_cov();
  foreach (dep_pairs[i, j]) dep_pairs[i][j] = 0;
  foreach (dep_vis[i, j]) dep_vis[i][j] = 0;
endfunction

function automatic void dep_report_cov();
  for (int i = 0; i < 3; i++)
  $display(
      "test: settings pair %0d->x: %0d %0d %0d",
      i,
      dep_pairs[i][0],
      dep_pairs[i][1],
      dep_pairs[i][2]
  );
  for (int s = 0; s < 4; s++)
  $display("test: setting %0d after a run: %0d misses %0d hits", s, dep_vis[s][0], dep_vis[s][1]);
endfunction

task automatic test_dependencies();
  /*verilator no_inline_task*/
  dep_prog_t programs[$];
  int unsigned spec[$];
  int measured[$];
  int shortest;
  int longest;
  start(512, 100, 8, 5, 100);
  obs_begin();
  dep_clear_cov();
  u_prog.load_parser();
  dep_template();
  dep_cur = dep_plain(2'd0, 1'b0);

  // every ordered pair of settings, and the value 3
  begin
    dep_prog_t p;
    bit [1:0] walk[NUM_STAGES] = '{2, 0, 0, 1, 1, 2, 2, 0, 2, 1, 0, 3};
    p = dep_plain(2'd0, 1'b0);
    p.dep = walk;
    programs.push_back(p);
  end
  programs.push_back(dep_plain(2'd0, 1'b1));
  programs.push_back(dep_plain(2'd2, 1'b0));
  programs.push_back(dep_plain(2'd1, 1'b0));
  programs.push_back(dep_random(1'b0));
  for (int i = 0; i < 7; i++) programs.push_back(dep_random(1'b1));

  foreach (programs[i]) begin
    int unsigned latency;
    string deps;
    dep_load(programs[i], latency);
    deps = "";
    foreach (programs[i].dep[k]) deps = {deps, $sformatf("%0d", programs[i].dep[k])};
    dep_traffic(150);
    drain();
    spec.push_back(latency);
    measured.push_back(tb.u_sb.lat_ref);
    $display("test: program %0d settings %s deep %0d first %0d latency %0d measured %0d", i,
             deps, programs[i].deep, programs[i].first, latency, tb.u_sb.lat_ref);
    expect_that(tb.u_sb.lat_ref == int'(latency), $sformatf(
                "program %0d latency %0d, specified %0d", i, tb.u_sb.lat_ref, latency));
  end

  shortest = measured[0];
  longest  = measured[0];
  foreach (measured[i]) begin
    if (measured[i] < shortest) shortest = measured[i];
    if (measured[i] > longest) longest = measured[i];
  end
  $display("test: shortest program latency %0d clocks, longest %0d clocks (limit 160)", shortest,
           longest);
  expect_that(longest <= 160 && longest > 0, $sformatf("longest program latency %0d", longest));
  dep_report_cov();
  for (int i = 0; i < 3; i++) begin
    for (int j = 0; j < 3; j++)
    expect_that(dep_pairs[i][j] > 0, $sformatf("settings %0d then %0d not run", i, j));
  end
  for (int s = 0; s < 4; s++)
    expect_that(dep_vis[s][0] + dep_vis[s][1] > 0, $sformatf("setting %0d not run", s));
  obs_finish();
  $display("test: %0d clocks", tb.cycle);
  finish(12 * 150);
endtask

// refused dependency writes

task automatic test_dep_refused();
  /*verilator no_inline_task*/
  dep_prog_t   old_prog;
  dep_prog_t   new_prog;
  int unsigned old_latency;
  int unsigned new_latency;
  int unsigned changed[3] = '{3, 6, 10};
  bit [1:0]    wanted[3] = '{2'd2, 2'd0, 2'd1};
  logic [31:0] refused_before;
  logic [31:0] value;
  start(512, 100, 8, 0, 100);
  obs_begin();
  dep_clear_cov();
  u_prog.load_parser();
  dep_template();
  dep_cur = dep_plain(2'd0, 1'b0);
  old_prog = dep_plain(2'd0, 1'b0);
  old_prog.dep = '{0, 0, 0, 1, 1, 2, 2, 0, 0, 1, 2, 0};
  new_prog = old_prog;
  foreach (changed[i]) new_prog.dep[changed[i]] = wanted[i];
  dep_load(old_prog, old_latency);
  tb.u_drv.rd(GLOBAL_BASE + 20'(REG_REFUSED), refused_before);
  tb.u_drv.wr(GLOBAL_BASE + 20'(REG_ERR_STATUS), 32'h3F);
  tb.u_drv.wr(GLOBAL_BASE + 20'(REG_IRQ_EN), 32'h1);

  // writes while packets are in flight
  fork
    dep_traffic(1000);
    begin
      wait (tb.u_src.accepted >= 200);
      tb.u_drv.rd(GLOBAL_BASE + 20'(REG_STATUS), value);
      expect_that(!value[STATUS_IDLE_BIT], "STATUS.idle set under traffic");
      foreach (changed[i]) begin
        tb.u_drv.wr_expect(tb.u_drv.stage_addr(changed[i], SREG_DEPENDENCY), 32'(wanted[i]), 4'hF,
                           RESP_SLVERR);
        expect_that(tb.u_sb.exp_q.size() != 0, "no packet in flight at the refused write");
      end
      foreach (changed[i]) tb.u_drv.rd_model(tb.u_drv.stage_addr(changed[i], SREG_DEPENDENCY));
      tb.u_drv.rd(GLOBAL_BASE + 20'(REG_ERR_STATUS), value);
      expect_that(value[ERR_REFUSED_BIT], "ERR_STATUS.refused not set");
      tb.u_drv.rd_expect(GLOBAL_BASE + 20'(REG_REFUSED), refused_before + 3);
      expect_that(tb.irq == 1'b1, "o_irq low with refused enabled");
      tb.u_drv.wr(GLOBAL_BASE + 20'(REG_ERR_STATUS), 32'(1) << ERR_REFUSED_BIT);
      tb.u_drv.rd(GLOBAL_BASE + 20'(REG_ERR_STATUS), value);
      expect_that(!value[ERR_REFUSED_BIT], "ERR_STATUS.refused not cleared");
      repeat (2) @(posedge tb.clk);
      expect_that(tb.irq == 1'b0, "o_irq high after refused was cleared");
    end
  join
  drain();
  $display("test: after refused writes latency %0d, old program %0d, new would be %0d",
           tb.u_sb.lat_ref, old_latency, u_mprog.formula_latency(new_prog.dep, 1'b0));
  expect_that(tb.u_sb.lat_ref == int'(old_latency), "latency changed by a refused write");

  // ingress enabled with nothing in flight is not idle either
  @(negedge tb.clk);
  expect_that(tb.hdr_ready == 1'b1, "o_hdr_ready low with ingress enabled and credits");
  tb.u_drv.rd(GLOBAL_BASE + 20'(REG_STATUS), value);
  expect_that(!value[STATUS_IDLE_BIT], "STATUS.idle set with the ingress enabled");
  tb.u_drv.wr_expect(tb.u_drv.stage_addr(changed[0], SREG_DEPENDENCY), 32'(wanted[0]), 4'hF,
                     RESP_SLVERR);
  tb.u_drv.rd_expect(GLOBAL_BASE + 20'(REG_REFUSED), refused_before + 4);
  tb.u_drv.rd_model(tb.u_drv.stage_addr(changed[0], SREG_DEPENDENCY));
  dep_traffic(200);
  drain();
  expect_that(tb.u_sb.lat_ref == int'(old_latency), "latency changed by a refused write at rest");

  // the same writes at idle take effect
  dep_load(new_prog, new_latency);
  expect_that(new_latency != old_latency, "the refused settings would not change the latency");
  dep_traffic(300);
  drain();
  $display("test: after the accepted writes latency %0d, specified %0d", tb.u_sb.lat_ref,
           new_latency);
  tb.u_drv.rd_expect(GLOBAL_BASE + 20'(REG_REFUSED), refused_before + 4);
  dep_report_cov();
  obs_finish();
  $display("test: %0d clocks", tb.cycle);
  finish(1500);
endtask

task automatic dispatch_match(input string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "ternary": test_ternary();
    "ternary_commit": test_ternary_commit();
    "gateway": test_gateway();
    "dependencies": test_dependencies();
    "dep_refused": test_dep_refused();
    default: found = 1'b0;
  endcase
endtask
