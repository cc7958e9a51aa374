localparam int unsigned RW_STATES = 6;
localparam int unsigned RW_PER_STATE = 3;
localparam int unsigned RW_SLOTS = 6;
localparam int unsigned RW_TEMPLATE_BASE = 200;
localparam int unsigned RW_WORD_BITS = PARSER_ENTRY_WORDS * 32;
localparam int unsigned RW_EMIT_POOL = 104;
localparam int unsigned RW_EMIT_MAX_PENDING = 10;
localparam int unsigned RW_REPORT_LIMIT = 20;
localparam int unsigned RW_NEVER = 1000;

// clocks from a write's answer after which every accepted packet must see it
localparam int unsigned RW_RING_CLOCKS = 20;

// clocks from acceptance to the end of the parse, ingress plus parser, with two spare
localparam int unsigned RW_PARSE_SHALLOW = 2 + 18 + 2;
localparam int unsigned RW_PARSE_DEEP = 2 + 38 + 2;

// commits and emit writes per phase
localparam int unsigned RW_COMMITS = 450;
localparam int unsigned RW_EMIT_WRITES = 250;

typedef bit [RW_WORD_BITS-1:0] rw_words_t;

typedef struct {
  int unsigned index;
  rw_words_t   words;
  rw_words_t   previous;
  longint      issued;
  longint      answered;
} rw_change_t;

// the model, with parser entries that change between two transitions of one packet
class rw_model extends pzl_model;
  int unsigned lookups;
  int unsigned applied;
  int          switch_at[$];
  rw_change_t  pending  [$];
  rw_words_t   saved    [$];

  function void put_entry(int unsigned index, rw_words_t words);
    for (int w = 0; w < PARSER_ENTRY_WORDS; w++) parser_entry[index][w] = words[32*w+:32];
  endfunction

  function rw_words_t get_entry(int unsigned index);
    rw_words_t words;
    for (int w = 0; w < PARSER_ENTRY_WORDS; w++) words[32*w+:32] = parser_entry[index][w];
    return words;
  endfunction

  // commit i applies from transition switch_at[i] on
  virtual function int parser_lookup(bit [7:0] state, bit [31:0] lookahead);
    while (applied < pending.size() && switch_at[applied] <= int'(lookups)) begin
      saved.push_back(get_entry(pending[applied].index));
      put_entry(pending[applied].index, pending[applied].words);
      applied++;
    end
    lookups++;
    return super.parser_lookup(state, lookahead);
  endfunction

  function void run(hdr_in_t h, output pkt_ctx_t ctx, output int unsigned transitions);
    tm_out_t     exp;
    digest_rec_t dig;
    lookups = 0;
    applied = 0;
    saved.delete();
    packet(h, exp, dig);
    ctx = last_ctx;
    transitions = lookups;
    while (applied > 0) begin
      applied--;
      put_entry(pending[applied].index, saved.pop_back());
    end
  endfunction
endclass

rw_model rw_chk;

// parse graph
bit [7:0] rw_state[RW_STATES];
bit [7:0] rw_start_la;
parser_entry_t rw_entry[$];
int unsigned rw_slot_index[RW_SLOTS];
parser_entry_t rw_version[RW_SLOTS][2];
int unsigned rw_cur_version[RW_SLOTS];
bit rw_cur_valid[RW_SLOTS];
int unsigned rw_pool[$];
bit [31:0] rw_emit[EMIT_ENTRIES];
bit rw_deep = 1'b0;
bit rw_each_kind = 1'b0;

// writes in flight, and the last write every packet has seen
rw_change_t rw_pq[$];
rw_change_t rw_eq[$];
rw_change_t rw_p_retired[$];
rw_change_t rw_e_retired[$];
bit rw_stop;

// counts of the phase
string rw_phase_name;
longint rw_commits;
longint rw_toggles;
longint rw_template_commits;
longint rw_staged_commits;
longint rw_readbacks;
longint rw_emit_writes;
longint rw_checked;
longint rw_errors;
longint rw_deep_parses;
longint rw_p_old;
longint rw_p_new;
longint rw_p_mixed;
longint rw_p_alike;
longint rw_p_none;
longint rw_e_old;
longint rw_e_new;
longint rw_e_alike;
longint rw_e_none;
longint rw_e_unordered;
longint rw_ring_sum;
longint rw_ring_max;
longint rw_p_lag_max;
longint rw_p_early_min;
longint rw_e_lag_max;
longint rw_e_early_min;
longint rw_total_commits = 0;
longint rw_total_emit = 0;
longint rw_total_packets = 0;

function automatic rw_words_t rw_pack(parser_entry_t e);
  rw_words_t words;
  words = '0;
  words[31:0] = e.la_value;
  words[63:32] = e.la_mask;
  words[95:64] = {e.valid, 15'd0, e.state_mask, e.state_value};
  words[127:96] = {7'd0, e.done, e.next_la_off, e.advance, e.next_state};
  for (int i = 0; i < PARSER_EXTRACTS; i++) begin
    words[128+32*i+:32] = {e.extract[i].enable, 15'd0, e.extract[i].cont, e.extract[i].offset};
  end
  return words;
endfunction

function automatic int unsigned rw_rand(int unsigned n);
  return $urandom_range(n - 1, 0);
endfunction

function automatic cont_idx_t rw_pool_cont();
  return cont_idx_t'(rw_pool[rw_rand(rw_pool.size())]);
endfunction

// a mask of 4 to 8 lookahead bits
function automatic bit [31:0] rw_la_mask();
  bit [31:0] mask;
  int unsigned bits;
  mask = '0;
  bits = 4 + rw_rand(5);
  while ($countones(mask) < bits) mask[rw_rand(32)] = 1'b1;
  return mask;
endfunction

function automatic parser_entry_t rw_random_entry(bit [7:0] state, bit specific);
  parser_entry_t e;
  int unsigned   extracts;
  e             = '0;
  e.valid       = 1'b1;
  e.state_value = state;
  e.state_mask  = 8'hFF;
  if (specific) begin
    e.la_mask  = rw_la_mask();
    e.la_value = $urandom & e.la_mask;
  end
  e.next_state  = rw_state[rw_rand(RW_STATES)];
  e.advance     = 8'(1 + rw_rand(12));
  e.next_la_off = 8'(rw_rand(10));
  e.done        = specific ? (rw_rand(6) == 0) : (rw_rand(3) == 0);
  extracts      = rw_rand(7);
  for (int i = 0; i < extracts; i++) begin
    e.extract[rw_rand(PARSER_EXTRACTS)] = '{enable: 1'b1, cont: rw_pool_cont(),
                                            offset: 8'(rw_rand(21))};
  end
  return e;
endfunction

// the second version of a rewritten entry differs from the first in every field
function automatic void rw_make_versions(int unsigned slot);
  parser_entry_t a;
  parser_entry_t b;
  bit [7:0] other;
  a = rw_entry[rw_slot_index[slot]];
  for (int i = 0; i < PARSER_EXTRACTS; i++) begin
    a.extract[i] = '0;
    if (rw_rand(4) != 0)
      a.extract[i] = '{enable: 1'b1, cont: rw_pool_cont(), offset: 8'(rw_rand(21))};
  end
  b = a;
  do other = rw_state[rw_rand(RW_STATES-1)]; while (other == a.state_value);
  b.state_value = other;
  do
  b.state_mask = 8'hFF ^ (8'h1 << rw_rand(8));
  while (((b.state_value ^ rw_state[RW_STATES-1]) & b.state_mask) == 0);
  do b.la_mask = rw_la_mask(); while (b.la_mask == a.la_mask);
  do b.la_value = $urandom & b.la_mask; while (((b.la_value ^ a.la_value) & a.la_mask) == 0);
  do b.next_state = rw_state[rw_rand(RW_STATES)]; while (b.next_state == a.next_state);
  do b.advance = 8'(1 + rw_rand(12)); while (b.advance == a.advance);
  do b.next_la_off = 8'(rw_rand(10)); while (b.next_la_off == a.next_la_off);
  b.done = !a.done;
  for (int i = 0; i < PARSER_EXTRACTS; i++) begin
    b.extract[i] = '0;
    if (rw_rand(4) != 0) begin
      b.extract[i].enable = 1'b1;
      do b.extract[i].cont = rw_pool_cont(); while (b.extract[i].cont == a.extract[i].cont);
      do b.extract[i].offset = 8'(rw_rand(21)); while (b.extract[i].offset == a.extract[i].offset);
    end
  end
  rw_version[slot][0] = a;
  rw_version[slot][1] = b;
endfunction

function automatic void rw_make_graph();
  int unsigned picked[$];
  rw_pool.delete();
  for (int i = 0; i < 40; i++) rw_pool.push_back(cb(i));
  for (int i = 0; i < 40; i++) rw_pool.push_back(ch(i));
  for (int i = 0; i < 24; i++) rw_pool.push_back(cw(i));
  for (int i = 48; i < 56; i++) rw_pool.push_back(cw(i));
  for (int s = 0; s < RW_STATES; s++) begin
    bit fresh;
    do begin
      rw_state[s] = 8'($urandom);
      fresh = 1'b1;
      for (int t = 0; t < s; t++) if (rw_state[t] == rw_state[s]) fresh = 1'b0;
    end while (!fresh);
  end
  rw_start_la = 8'(12 + rw_rand(4));

  // specific entries of every state first, then a catch-all for all states but the last
  rw_entry.delete();
  for (int s = 0; s < RW_STATES; s++) begin
    for (int k = 0; k < RW_PER_STATE; k++) rw_entry.push_back(rw_random_entry(rw_state[s], 1'b1));
  end
  for (int s = 0; s < RW_STATES; s++) begin
    if (s != RW_STATES - 1) rw_entry.push_back(rw_random_entry(rw_state[s], 1'b0));
  end

  for (int slot = 0; slot < RW_SLOTS; slot++) begin
    int unsigned index;
    bit          fresh;
    do begin
      index = rw_rand((RW_STATES - 1) * RW_PER_STATE);
      fresh = 1'b1;
      foreach (picked[i]) if (picked[i] == index) fresh = 1'b0;
    end while (!fresh);
    picked.push_back(index);
    rw_slot_index[slot] = index;
    rw_make_versions(slot);
    rw_entry[index] = rw_version[slot][0];
    rw_cur_version[slot] = 0;
    rw_cur_valid[slot] = 1'b1;
  end
endfunction

// every pool container once, valid-gated by itself, in random order, then fixed containers
function automatic void rw_make_emit();
  int unsigned order[$];
  order = rw_pool[0:RW_EMIT_POOL-1];
  order.shuffle();
  for (int i = 0; i < EMIT_ENTRIES; i++) begin
    if (i < RW_EMIT_POOL) rw_emit[i] = {1'b1, 15'd0, 8'(order[i]), 8'(order[i])};
    else if (i % 3 == 0) rw_emit[i] = {1'b1, 15'd0, 8'(C_PARSE_ERR), 8'(C_PAYLOAD_OFF)};
    else rw_emit[i] = {1'b0, 15'd0, 8'(rw_pool_cont()), 8'(rw_pool_cont())};
  end
endfunction

// a container for an emit rewrite: pool, ingress and parser containers, or no container
function automatic bit [7:0] rw_emit_cont();
  case (rw_rand(
      8
  ))
    0: return 8'(H_BASE + 89 + rw_rand(5));
    1: return 8'(NUM_CONT + rw_rand(256 - NUM_CONT));
    default: return 8'(rw_pool_cont());
  endcase
endfunction

function automatic bit [31:0] rw_emit_version(bit [31:0] old);
  bit [31:0] word;
  word = '0;
  word[31] = (rw_rand(10) < 3) ? !old[31] : 1'b1;
  do word[7:0] = rw_emit_cont(); while (word[7:0] == old[7:0]);
  do word[15:8] = (rw_rand(2) == 0) ? word[7:0] : rw_emit_cont(); while (word[15:8] == old[15:8]);
  return word;
endfunction

// whether an entry's lookahead can be placed at pos without changing bytes placed before
function automatic bit rw_fits(parser_entry_t e, int unsigned pos, bit [HDR_BITS-1:0] data,
                               bit [HDR_BYTES-1:0] placed);
  for (int b = 0; b < 4; b++) begin
    bit [7:0] m = e.la_mask[31-8*b-:8];
    if (pos + b < HDR_BYTES && placed[pos+b] &&
        ((data[8*(pos+b)+:8] ^ e.la_value[31-8*b-:8]) & m) != 0)
      return 1'b0;
  end
  return 1'b1;
endfunction

// a packet that walks the graph, taking either version of a rewritten entry, longer in deep mode
function automatic hdr_in_t rw_packet();
  hdr_in_t                       h;
  bit            [          7:0] state;
  int unsigned                   offset;
  int unsigned                   la;
  bit            [HDR_BYTES-1:0] placed;
  parser_entry_t                 cand   [$];
  parser_entry_t                 open   [$];
  parser_entry_t                 e;
  h.data = '0;
  for (int i = 0; i < HDR_BYTES / 4; i++) h.data[32*i+:32] = $urandom;
  placed = '0;
  state  = rw_state[0];
  offset = 0;
  la     = rw_start_la;
  for (int n = 0; n < (rw_deep ? 16 : 8); n++) begin
    cand.delete();
    foreach (rw_entry[i]) cand.push_back(rw_entry[i]);
    for (int slot = 0; slot < RW_SLOTS; slot++) cand.push_back(rw_version[slot][1]);
    cand = cand.find(x) with (x.la_mask != 0 && ((state ^ x.state_value) & x.state_mask) == 0 &&
                              rw_fits(x, offset + la, h.data, placed));
    open = cand.find(x) with (!x.done);
    if (cand.size() == 0 || (!rw_deep && rw_rand(8) == 0)) break;
    if (rw_deep && open.size() != 0 && rw_rand(8) != 0) e = open[rw_rand(open.size())];
    else e = cand[rw_rand(cand.size())];
    for (int b = 0; b < 4; b++) begin
      int unsigned pos = offset + la + b;
      bit [7:0] m = e.la_mask[31-8*b-:8];
      if (pos < HDR_BYTES) begin
        h.data[8*pos+:8] = (e.la_value[31-8*b-:8] & m) | (h.data[8*pos+:8] & ~m);
        placed[pos] = 1'b1;
      end
    end
    offset += e.advance;
    state = e.next_state;
    la = e.next_la_off;
    if (e.done || offset > 240) break;
  end
  h.pkt_len    = PKT_LEN_W'((rw_rand(5) == 0) ? 20 + rw_rand(236) : 256 + rw_rand(1245));
  h.byte_count = HDR_LEN_W'((h.pkt_len > HDR_BYTES) ? HDR_BYTES : h.pkt_len);
  h.port       = PORT_W'(rw_rand(64));
  u_prog.timestamp += 48'(1 + rw_rand(400));
  h.timestamp = u_prog.timestamp;
  return h;
endfunction

// templates of every version, valid and not, at indices that no packet reaches: a valid
// template's state is one whose catch-all sits at a lower index
function automatic int unsigned rw_template(int unsigned slot, int unsigned version, bit valid);
  return RW_TEMPLATE_BASE + 4 * slot + 2 * version + (valid ? 0 : 1);
endfunction

// program: parse graph, templates of every rewritten entry, emit list
task automatic rw_load();
  /*verilator no_inline_task*/
  for (int i = 0; i < rw_entry.size(); i++) tb.u_drv.parser_write(i, rw_entry[i]);
  for (int slot = 0; slot < RW_SLOTS; slot++) begin
    for (int v = 0; v < 2; v++) begin
      for (int valid = 0; valid < 2; valid++) begin
        parser_entry_t e;
        e = rw_version[slot][v];
        e.valid = valid[0];
        tb.u_drv.parser_write(rw_template(slot, v, valid[0]), e);
      end
    end
  end
  tb.u_drv.wr(PARSER_BASE + 20'(PREG_CFG), {16'd0, rw_start_la, rw_state[0]});
  for (int i = 0; i < EMIT_ENTRIES; i++)
    tb.u_drv.wr(DEPARSER_BASE + 20'(DREG_EMIT) + 20'(4 * i), rw_emit[i]);
endtask

// the checker's model starts from the scoreboard model's registers
function automatic void rw_sync_model();
  rw_chk = new();
  rw_chk.ctrl_enable = tb.u_sb.model.ctrl_enable;
  rw_chk.ctrl_deep = tb.u_sb.model.ctrl_deep;
  rw_chk.ctrl_first_table = tb.u_sb.model.ctrl_first_table;
  rw_chk.parser_cfg = tb.u_sb.model.parser_cfg;
  rw_chk.parser_entry = tb.u_sb.model.parser_entry;
  rw_chk.emit_reg = tb.u_sb.model.emit_reg;
  rw_chk.stage_reg = tb.u_sb.model.stage_reg;
  rw_chk.dependency = tb.u_sb.model.dependency;
  rw_chk.active = tb.u_sb.model.active;
  rw_chk.digest_field = tb.u_sb.model.digest_field;
endfunction

// parser staging words that software does not know to hold the value, then the commit
task automatic rw_stage(parser_entry_t e);
  /*verilator no_inline_task*/
  rw_words_t words;
  words = rw_pack(e);
  for (int w = 0; w < PARSER_ENTRY_WORDS; w++) begin
    if (!(tb.u_drv.pstaging_known[w] && tb.u_drv.pstaging_shadow[w] == words[32*w+:32])) begin
      tb.u_drv.wr(PARSER_BASE + 20'(PREG_STAGING) + 20'(4 * w), words[32*w+:32]);
      tb.u_drv.pstaging_shadow[w] = words[32*w+:32];
      tb.u_drv.pstaging_known[w]  = 1'b1;
    end
  end
endtask

task automatic rw_stage_word2(parser_entry_t e);
  /*verilator no_inline_task*/
  rw_words_t words;
  words = rw_pack(e);
  tb.u_drv.wr(PARSER_BASE + 20'(PREG_STAGING) + 20'h8, words[95:64]);
  tb.u_drv.pstaging_shadow[2] = words[95:64];
  tb.u_drv.pstaging_known[2]  = 1'b1;
endtask

task automatic rw_commit_write(int unsigned index, parser_entry_t e);
  /*verilator no_inline_task*/
  rw_change_t c;
  longint     ring;
  c.index = index;
  c.words = rw_pack(e);
  c.previous = '0;
  c.issued = tb.cycle;
  c.answered = -1;
  rw_pq.push_back(c);
  tb.u_drv.wr(PARSER_BASE + 20'(PREG_COMMIT), 32'(index));
  rw_pq[rw_pq.size()-1].answered = tb.cycle;
  ring = tb.cycle - c.issued;
  rw_ring_sum += ring;
  if (ring > rw_ring_max) rw_ring_max = ring;
  rw_commits++;
endtask

// staging of the committed entry read back through PLOAD
task automatic rw_readback(int unsigned slot);
  /*verilator no_inline_task*/
  int unsigned   index;
  parser_entry_t e;
  rw_words_t     words;
  index = rw_slot_index[slot];
  e = rw_version[slot][rw_cur_version[slot]];
  e.valid = rw_cur_valid[slot];
  words = rw_pack(e);
  tb.u_drv.parser_load(index);
  for (int w = 0; w < PARSER_ENTRY_WORDS; w++) begin
    tb.u_drv.rd_expect(PARSER_BASE + 20'(PREG_STAGING) + 20'(4 * w), words[32*w+:32]);
  end
  rw_readbacks++;
endtask

// one rewrite: the other version from its template or by staging writes, or the valid bit flipped
task automatic rw_rewrite(int unsigned slot);
  /*verilator no_inline_task*/
  int unsigned   index;
  int unsigned   pick;
  bit            readback;
  parser_entry_t e;
  index = rw_slot_index[slot];
  pick  = rw_rand(20);

  // A short run starts each phase with a rewrite of every kind, because a few dozen random picks
  // can miss the staged one (one pick in 20).
  if (rw_each_kind && rw_commits < 4) begin
    int unsigned kinds[4];
    kinds = '{5, 6, 2, 0};
    pick  = kinds[rw_commits];
  end
  if (pick < 5) begin
    e = rw_version[slot][rw_cur_version[slot]];
    e.valid = !rw_cur_valid[slot];
    if (pick < 2) begin
      tb.u_drv.parser_load(index);
      rw_stage_word2(e);
    end else begin
      tb.u_drv.parser_load(rw_template(slot, rw_cur_version[slot], e.valid));
    end
    rw_commit_write(index, e);
    rw_cur_valid[slot] = e.valid;
    rw_toggles++;
  end else begin
    int unsigned v;
    v = 1 - rw_cur_version[slot];
    e = rw_version[slot][v];
    e.valid = 1'b1;
    if (pick < 6) begin
      rw_stage(e);
      rw_staged_commits++;
    end else begin
      tb.u_drv.parser_load(rw_template(slot, v, 1'b1));
      rw_template_commits++;
    end
    rw_commit_write(index, e);
    rw_cur_version[slot] = v;
    rw_cur_valid[slot]   = 1'b1;
  end
  // the first commit of a phase is always read back, the others by chance
  readback = (rw_rand(40) == 0);
  if (readback || rw_readbacks == 0) rw_readback(slot);
endtask

task automatic rw_parser_writer(int unsigned commits);
  /*verilator no_inline_task*/
  for (int n = 0; n < commits; n++) rw_rewrite(rw_rand(RW_SLOTS));
  // every entry valid again, each in its current version
  for (int slot = 0; slot < RW_SLOTS; slot++) begin
    if (!rw_cur_valid[slot]) begin
      parser_entry_t e;
      e = rw_version[slot][rw_cur_version[slot]];
      e.valid = 1'b1;
      tb.u_drv.parser_load(rw_slot_index[slot]);
      rw_stage_word2(e);
      rw_commit_write(rw_slot_index[slot], e);
      rw_cur_valid[slot] = 1'b1;
      rw_toggles++;
    end
  end
endtask

// emit writes, spaced so that a packet meets only a few
task automatic rw_emit_writer(int unsigned writes);
  /*verilator no_inline_task*/
  for (int n = 0; n < writes; n++) begin
    int unsigned index;
    rw_change_t c;
    bit [31:0] word;
    index = rw_rand(EMIT_ENTRIES);
    word = rw_emit_version(rw_emit[index]);
    c.index = index;
    c.words = RW_WORD_BITS'(word);
    c.previous = '0;
    c.issued = tb.cycle;
    c.answered = -1;
    rw_eq.push_back(c);
    tb.u_drv.wr(DEPARSER_BASE + 20'(DREG_EMIT) + 20'(4 * index), word);
    rw_eq[rw_eq.size()-1].answered = tb.cycle;
    rw_emit[index] = word;
    rw_emit_writes++;
    if (rw_rand(10) == 0 || (rw_each_kind && n == 0)) begin
      tb.u_drv.rd_expect(DEPARSER_BASE + 20'(DREG_EMIT) + 20'(4 * index), word & 32'h8000_FFFF);
      rw_readbacks++;
    end
    repeat (8 + rw_rand(24)) @(posedge tb.clk);
  end
endtask

task automatic rw_traffic();
  /*verilator no_inline_task*/
  while (!rw_stop) begin
    while (tb.u_src.send_q.size() < 16) send(rw_packet());
    @(posedge tb.clk);
  end
endtask

function automatic bit rw_same(tm_out_t e, tm_rx_t r);
  return e.hdr == r.hdr && e.hdr_len == r.hdr_len && e.meta == r.meta;
endfunction

function automatic bit rw_equal(tm_out_t a, tm_out_t b);
  return a.hdr == b.hdr && a.hdr_len == b.hdr_len && a.meta == b.meta;
endfunction

function automatic string rw_diff(tm_out_t e, tm_rx_t r);
  string msg;
  msg = "";
  if (r.hdr_len != e.hdr_len) msg = {msg, $sformatf(" hdr_len %0d/%0d", r.hdr_len, e.hdr_len)};
  for (int i = 0; i < HDR_BYTES; i++) begin
    if (r.hdr[8*i+:8] != e.hdr[8*i+:8]) begin
      msg = {msg, $sformatf(" hdr byte %0d %02h/%02h", i, r.hdr[8*i+:8], e.hdr[8*i+:8])};
      break;
    end
  end
  if (r.meta != e.meta) msg = {msg, meta_diff(r.meta, e.meta)};
  return (msg == "") ? " none" : msg;
endfunction

// the emit list with a subset of the pending emit writes applied
function automatic void rw_deparse(pkt_ctx_t ctx, ref rw_change_t epend[$],
                                   input int unsigned subset, output tm_out_t exp);
  bit [31:0] kept[$];
  foreach (epend[i]) kept.push_back(rw_chk.emit_reg[epend[i].index]);
  foreach (epend[i]) if (subset[i]) rw_chk.emit_reg[epend[i].index] = epend[i].words[31:0];
  rw_chk.deparse(ctx, exp);
  for (int i = epend.size() - 1; i >= 0; i--) rw_chk.emit_reg[epend[i].index] = kept[i];
endfunction

// any subset of the pending emit writes, none and all first
function automatic bit rw_emit_match(pkt_ctx_t ctx, ref rw_change_t epend[$], input tm_rx_t r,
                                     output int unsigned subset);
  tm_out_t     exp;
  int unsigned full;
  full   = (1 << epend.size()) - 1;
  subset = 0;
  rw_deparse(ctx, epend, subset, exp);
  if (rw_same(exp, r)) return 1'b1;
  if (full == 0) return 1'b0;
  subset = full;
  rw_deparse(ctx, epend, subset, exp);
  if (rw_same(exp, r)) return 1'b1;
  for (subset = 1; subset < full; subset++) begin
    rw_deparse(ctx, epend, subset, exp);
    if (rw_same(exp, r)) return 1'b1;
  end
  return 1'b0;
endfunction

// commits of level and later take effect at one transition or later, never before the level ahead
function automatic bit rw_schedules(
    hdr_in_t h, int unsigned level, int unsigned from, int unsigned transitions,
    ref rw_change_t epend[$], input tm_rx_t r, output int unsigned subset, output pkt_ctx_t ctx);
  int unsigned taken;
  for (int unsigned s = from; s < transitions; s++) begin
    rw_chk.switch_at[level] = s;
    rw_chk.run(h, ctx, taken);
    if (rw_emit_match(ctx, epend, r, subset)) return 1'b1;
    if (level + 1 < rw_chk.pending.size()) begin
      if (rw_schedules(h, level + 1, s, taken, epend, r, subset, ctx)) return 1'b1;
    end
    rw_chk.switch_at[level] = RW_NEVER;
  end
  return 1'b0;
endfunction

// the packet under the first k parser commits of its window, applied from its first transition
function automatic void rw_prefix_run(hdr_in_t h, int unsigned k, output pkt_ctx_t ctx,
                                      output int unsigned transitions);
  rw_chk.switch_at.delete();
  foreach (rw_chk.pending[i]) rw_chk.switch_at.push_back((i < k) ? 0 : RW_NEVER);
  rw_chk.run(h, ctx, transitions);
endfunction

// whole-entry outcomes: every prefix of the parser commits, then commits that switch between two
// transitions, each with any subset of the emit writes
function automatic bit rw_search(
    hdr_in_t h, ref rw_change_t epend[$], input tm_rx_t r, ref pkt_ctx_t ctxs[$], output int prefix,
    output int unsigned subset, output pkt_ctx_t matched, output int unsigned transitions);
  pkt_ctx_t    ctx;
  int unsigned taken;
  int unsigned first;
  ctxs.delete();
  prefix = -1;
  for (int k = 0; k <= rw_chk.pending.size(); k++) begin
    rw_prefix_run(h, k, ctx, taken);
    ctxs.push_back(ctx);
    if (k == 0) first = taken;
    if (prefix < 0 && rw_emit_match(ctx, epend, r, subset)) begin
      prefix = k;
      matched = ctx;
      transitions = taken;
    end
  end
  if (prefix >= 0) return 1'b1;
  transitions = first;
  if (rw_chk.pending.size() == 0) return 1'b0;
  foreach (rw_chk.switch_at[i]) rw_chk.switch_at[i] = RW_NEVER;
  return rw_schedules(h, 0, 0, first, epend, r, subset, matched);
endfunction

// per write whose two versions give this packet different outputs: which one it saw, or neither
// when the matching outputs fall on both sides
function automatic void rw_sides(tm_out_t outs[$], tm_rx_t r, ref int side[$]);
  int low;
  int high;
  low  = -1;
  high = -1;
  foreach (outs[k]) begin
    if (rw_same(outs[k], r)) begin
      if (low < 0) low = k;
      high = k;
    end
  end
  side.delete();
  for (int j = 1; j < outs.size(); j++) begin
    if (rw_equal(outs[j-1], outs[j]) || low < 0) side.push_back(0);
    else if (high < j) side.push_back(-1);
    else if (low >= j) side.push_back(1);
    else side.push_back(0);
  end
endfunction

function automatic string rw_names(ref rw_change_t q[$]);
  string s;
  s = "";
  foreach (q[i]) s = {s, $sformatf(" %0d", q[i].index)};
  return (s == "") ? " none" : s;
endfunction

function automatic void rw_fail(string msg);
  rw_errors++;
  test_errors++;
  if (rw_errors <= RW_REPORT_LIMIT) $error("test: %s", msg);
  else if (rw_errors == RW_REPORT_LIMIT + 1) $error("test: further rewrite errors not printed");
endfunction

function automatic void rw_check(accepted_t a, tm_rx_t r);
  rw_change_t  epend       [$];
  pkt_ctx_t    ctxs        [$];
  pkt_ctx_t    matched;
  tm_out_t     outs        [$];
  tm_out_t     exp;
  int          side        [$];
  int          prefix;
  int unsigned subset;
  int unsigned transitions;
  int unsigned span;

  // writes answered long enough before acceptance are part of every packet from here on
  while (rw_pq.size() != 0 && rw_pq[0].answered >= 0 &&
         rw_pq[0].answered + RW_RING_CLOCKS <= a.cycle) begin
    rw_change_t c;
    c = rw_pq.pop_front();
    c.previous = rw_chk.get_entry(c.index);
    rw_chk.put_entry(c.index, c.words);
    rw_p_retired.push_back(c);
    if (rw_p_retired.size() > 2) void'(rw_p_retired.pop_front());
  end
  while (rw_eq.size() != 0 && rw_eq[0].answered >= 0 &&
         rw_eq[0].answered + RW_RING_CLOCKS <= a.cycle) begin
    rw_change_t c;
    c = rw_eq.pop_front();
    c.previous = RW_WORD_BITS'(rw_chk.emit_reg[c.index]);
    rw_chk.emit_reg[c.index] = c.words[31:0];
    rw_e_retired.push_back(c);
    if (rw_e_retired.size() > 2) void'(rw_e_retired.pop_front());
  end

  // writes that may meet the packet: parser commits issued before its parse ended, emit writes
  // issued before it left
  span = rw_deep ? RW_PARSE_DEEP : RW_PARSE_SHALLOW;
  rw_chk.pending.delete();
  foreach (rw_pq[i]) begin
    if (rw_pq[i].issued >= a.cycle + span) break;
    rw_chk.pending.push_back(rw_pq[i]);
  end
  foreach (rw_eq[i]) begin
    if (rw_eq[i].issued > r.cycle) break;
    epend.push_back(rw_eq[i]);
  end
  if (epend.size() > RW_EMIT_MAX_PENDING) begin
    rw_fail(
        $sformatf(
        "packet %0d meets %0d emit writes, the stimulus spaces them too little", a.seq, epend.size()
        ));
    return;
  end

  rw_checked++;
  if (rw_search(a.hdr, epend, r, ctxs, prefix, subset, matched, transitions)) begin
    if (transitions > 8) rw_deep_parses++;

    // parser commits, judged with the emit writes that the packet met
    if (rw_chk.pending.size() == 0) rw_p_none++;
    else if (prefix < 0) rw_p_mixed++;
    else begin
      outs.delete();
      foreach (ctxs[k]) begin
        rw_deparse(ctxs[k], epend, subset, exp);
        outs.push_back(exp);
      end
      rw_sides(outs, r, side);
      foreach (side[j]) begin
        if (side[j] < 0) begin
          rw_p_old++;
          if (a.cycle - rw_chk.pending[j].answered > rw_p_lag_max)
            rw_p_lag_max = a.cycle - rw_chk.pending[j].answered;
        end else if (side[j] > 0) begin
          rw_p_new++;
          if (a.cycle - rw_chk.pending[j].issued < rw_p_early_min)
            rw_p_early_min = a.cycle - rw_chk.pending[j].issued;
        end else rw_p_alike++;
      end
    end

    // emit writes in their order, judged with the parse that the packet met
    if (epend.size() == 0) rw_e_none++;
    else begin
      outs.delete();
      for (int i = 0; i <= epend.size(); i++) begin
        rw_deparse(matched, epend, (1 << i) - 1, exp);
        outs.push_back(exp);
      end
      rw_sides(outs, r, side);
      if (side.size() != 0 && !rw_same(outs[0], r) && !rw_same(outs[$], r)) begin
        bit prefix_match;
        prefix_match = 1'b0;
        foreach (outs[i]) if (rw_same(outs[i], r)) prefix_match = 1'b1;
        if (!prefix_match) rw_e_unordered++;
      end
      foreach (side[i]) begin
        if (side[i] < 0) begin
          rw_e_old++;
          if (epend[i].answered >= 0 && r.cycle - epend[i].answered > rw_e_lag_max)
            rw_e_lag_max = r.cycle - epend[i].answered;
        end else if (side[i] > 0) begin
          rw_e_new++;
          if (r.cycle - epend[i].issued < rw_e_early_min)
            rw_e_early_min = r.cycle - epend[i].issued;
        end else rw_e_alike++;
      end
    end
    return;
  end

  // a packet explained only by a write retired too early saw it late
  begin
    string       late;
    pkt_ctx_t    ctxs2        [$];
    pkt_ctx_t    matched2;
    int          prefix2;
    int unsigned subset2;
    int unsigned transitions2;
    tm_out_t     old_out;
    tm_out_t     new_out;
    late = "";
    rw_deparse(ctxs[0], epend, 0, old_out);
    rw_deparse(ctxs[$], epend, (1 << epend.size()) - 1, new_out);
    if (rw_p_retired.size() != 0) begin
      rw_change_t c;
      c = rw_p_retired[$];
      rw_chk.put_entry(c.index, c.previous);
      rw_chk.pending.push_front(c);
      if (rw_search(a.hdr, epend, r, ctxs2, prefix2, subset2, matched2, transitions2))
        late = $sformatf(
            ", but matches the old parser entry %0d whose commit answered %0d clocks before acceptance",
            c.index,
            a.cycle - c.answered
        );
      void'(rw_chk.pending.pop_front());
      rw_chk.put_entry(c.index, c.words);
    end
    if (late == "" && rw_e_retired.size() != 0) begin
      rw_change_t c;
      c = rw_e_retired[$];
      rw_chk.emit_reg[c.index] = c.previous[31:0];
      epend.push_front(c);
      if (rw_search(a.hdr, epend, r, ctxs2, prefix2, subset2, matched2, transitions2))
        late = $sformatf(
            ", but matches the old EMIT[%0d] whose write answered %0d clocks before acceptance",
            c.index,
            a.cycle - c.answered
        );
      void'(epend.pop_front());
      rw_chk.emit_reg[c.index] = c.words[31:0];
    end
    rw_fail($sformatf(
            "%s: packet %0d accepted at %0d matches no whole-entry outcome of parser entries%s and EMIT%s%s; seen/old:%s; seen/new:%s",
            rw_phase_name,
            a.seq,
            a.cycle,
            rw_names(
                rw_chk.pending
            ),
            rw_names(
                epend
            ),
            late,
            rw_diff(
                old_out, r
            ),
            rw_diff(
                new_out, r
            )
            ));
  end
endfunction

task automatic rw_checker();
  /*verilator no_inline_task*/
  longint idle_start;
  idle_start = -1;
  forever begin
    while (tb.u_sb.hand_in_q.size() != 0 && tb.u_sb.hand_rx_q.size() != 0) begin
      rw_check(tb.u_sb.hand_in_q.pop_front(), tb.u_sb.hand_rx_q.pop_front());
      idle_start = -1;
    end
    if (rw_stop && tb.u_src.send_q.size() == 0 && tb.u_src.accepted_q.size() == 0 &&
        tb.u_sb.exp_q.size() == 0 && tb.u_sb.hand_in_q.size() == 0)
      break;
    if (idle_start < 0) idle_start = tb.cycle;
    if (tb.cycle - idle_start > 5000) begin
      rw_fail($sformatf(
              "%s: no packet out for 5000 clocks, %0d waiting", rw_phase_name, tb.u_sb.exp_q.size()
              ));
      break;
    end
    @(negedge tb.clk);
  end
endtask

// writes still queued at the end of a phase have all been answered
function automatic void rw_retire_all();
  while (rw_pq.size() != 0) begin
    rw_change_t c;
    c = rw_pq.pop_front();
    rw_chk.put_entry(c.index, c.words);
  end
  while (rw_eq.size() != 0) begin
    rw_change_t c;
    c = rw_eq.pop_front();
    rw_chk.emit_reg[c.index] = c.words[31:0];
  end
  rw_p_retired.delete();
  rw_e_retired.delete();
endfunction

task automatic rw_phase(string name, int unsigned commits, int unsigned emit_writes);
  /*verilator no_inline_task*/
  longint start_cycle;
  rw_phase_name = name;
  rw_commits = 0;
  rw_toggles = 0;
  rw_template_commits = 0;
  rw_staged_commits = 0;
  rw_readbacks = 0;
  rw_emit_writes = 0;
  rw_checked = 0;
  rw_deep_parses = 0;
  rw_ring_sum = 0;
  rw_ring_max = 0;
  rw_p_lag_max = -1000000;
  rw_p_early_min = 1000000;
  rw_e_lag_max = -1000000;
  rw_e_early_min = 1000000;
  rw_p_old = 0;
  rw_p_new = 0;
  rw_p_mixed = 0;
  rw_p_alike = 0;
  rw_p_none = 0;
  rw_e_old = 0;
  rw_e_new = 0;
  rw_e_alike = 0;
  rw_e_none = 0;
  rw_e_unordered = 0;
  rw_stop = 1'b0;
  start_cycle = tb.cycle;
  fork
    rw_traffic();
    rw_checker();
    begin
      fork
        rw_parser_writer(commits);
        rw_emit_writer(emit_writes);
      join
      repeat (300) @(posedge tb.clk);
      rw_stop = 1'b1;
    end
  join
  rw_retire_all();
  rw_total_commits += rw_commits;
  rw_total_emit += rw_emit_writes;
  rw_total_packets += rw_checked;

  $display(
      "test: %s: %0d clocks, %0d packets checked, %0d parser commits (%0d from templates, %0d staged, %0d valid flips, ring %0d clocks on average, at most %0d), %0d emit writes, %0d readbacks",
      name, tb.cycle - start_cycle, rw_checked, rw_commits, rw_template_commits, rw_staged_commits,
      rw_toggles, (rw_commits != 0) ? rw_ring_sum / rw_commits : 0, rw_ring_max, rw_emit_writes,
      rw_readbacks);
  $display(
      "test: %s: packets over a parser commit that it changes: %0d saw the old entry, %0d the new, %0d switched between transitions; %0d unchanged by it, %0d with no commit in flight; %0d parses over 8 transitions",
      name, rw_p_old, rw_p_new, rw_p_mixed, rw_p_alike, rw_p_none, rw_deep_parses);
  $display(
      "test: %s: packets over an emit write that it changes: %0d saw the old entry, %0d the new, %0d out of write order; %0d unchanged by it, %0d with no write in flight",
      name, rw_e_old, rw_e_new, rw_e_unordered, rw_e_alike, rw_e_none);
  if (commits != 0)
    $display(
        "test: %s: old parser entry seen by a packet accepted up to %0d clocks after the commit answered, new entry from %0d clocks after it was issued",
        name,
        rw_p_lag_max,
        rw_p_early_min
    );
  if (emit_writes != 0)
    $display(
        "test: %s: old EMIT seen by a packet out up to %0d clocks after the write answered, new EMIT from %0d clocks after it was issued",
        name,
        rw_e_lag_max,
        rw_e_early_min
    );

  expect_that(rw_checked > 0 && rw_checked == tb.u_src.accepted - (rw_total_packets - rw_checked),
              $sformatf(
              "%s: %0d packets checked, %0d accepted in all", name, rw_checked, tb.u_src.accepted));
  if (commits != 0) begin
    expect_that(rw_commits >= commits, $sformatf("%s: %0d commits", name, rw_commits));
    expect_that(rw_p_old > 0 && rw_p_new > 0, $sformatf(
                "%s: packets over a commit saw the old entry %0d times and the new %0d",
                name,
                rw_p_old,
                rw_p_new
                ));
    expect_that(rw_toggles > 0, $sformatf("%s: no valid flip", name));
    expect_that(rw_readbacks > 0, $sformatf("%s: no PLOAD read back", name));
  end
  if (emit_writes != 0) begin
    expect_that(rw_e_old > 0 && rw_e_new > 0, $sformatf(
                "%s: packets over an emit write saw the old entry %0d times and the new %0d",
                name,
                rw_e_old,
                rw_e_new
                ));
  end
  if (rw_deep) expect_that(rw_deep_parses > 0, $sformatf("%s: no parse needed a re-entry", name));

  // the checker's entries against the scoreboard model's, both written from this test's writes
  for (int i = 0; i < PARSER_ENTRIES; i++) begin
    for (int w = 0; w < PARSER_ENTRY_WORDS; w++) begin
      expect_that(rw_chk.parser_entry[i][w] == tb.u_sb.model.parser_entry[i][w], $sformatf(
                  "%s: checker parser entry %0d word %0d %08h, model %08h",
                  name,
                  i,
                  w,
                  rw_chk.parser_entry[i][w],
                  tb.u_sb.model.parser_entry[i][w]
                  ));
    end
  end
  for (int i = 0; i < EMIT_ENTRIES; i++) begin
    expect_that(rw_chk.emit_reg[i] == tb.u_sb.model.emit_reg[i], $sformatf(
                "%s: checker EMIT[%0d] %08h, model %08h",
                name,
                i,
                rw_chk.emit_reg[i],
                tb.u_sb.model.emit_reg[i]
                ));
  end
endtask

// back-to-back traffic through a parse graph and emit list rewritten entry by entry
task automatic test_parser_rewrite();
  /*verilator no_inline_task*/
  int unsigned commits = length_arg("rw_commits", RW_COMMITS);
  int unsigned emit_writes = length_arg("rw_emit_writes", RW_EMIT_WRITES);
  rw_each_kind = $test$plusargs("rw_each_kind");
  start(512, 100, 4, 0, 100);
  rw_make_graph();
  rw_make_emit();
  rw_load();
  tb.u_drv.wait_idle();
  tb.u_drv.set_ctrl(1'b1, 1'b0, 4'd0);
  tb.u_sb.new_program(LATENCY_SHALLOW);
  tb.u_sb.hand_off = 1'b1;
  rw_sync_model();
  rw_deep = 1'b0;

  rw_phase("shallow parser", commits, 0);
  rw_phase("shallow emit", 0, emit_writes);

  // deep mode is set while the pipeline is idle
  tb.u_drv.set_ctrl(1'b0, 1'b0, 4'd0);
  tb.u_drv.wait_idle();
  tb.u_drv.set_ctrl(1'b0, 1'b1, 4'd0);
  tb.u_drv.set_ctrl(1'b1, 1'b1, 4'd0);
  tb.u_sb.new_program(LATENCY_DEEP);
  rw_chk.ctrl_deep = 1'b1;
  rw_deep = 1'b1;

  rw_phase("deep parser", commits, 0);
  rw_phase("deep parser and emit", commits / 2, emit_writes / 2);

  $display("test: %0d parser commits, %0d emit writes, %0d packets checked in all",
           rw_total_commits, rw_total_emit, rw_total_packets);
  check_counters();
  finish(rw_total_packets);
endtask
