typedef pzl_programs_pkg::prog_t rp_prog_t;

localparam int unsigned RP_MAX_TYPES = 7;
localparam int unsigned RP_MAX_FIELDS = 6;
localparam int unsigned RP_MAX_SUCCS = 3;
localparam int unsigned RP_FLOWS = 24;
localparam int unsigned RP_ACTIONS = 5;
localparam int unsigned RP_AD_ROWS = 8;
localparam int unsigned RP_RES_POOL = 4;
localparam int unsigned RP_PHASES = 2;
localparam int unsigned RP_BACKLOG = 48;
localparam int unsigned RP_DRAWS = 16;
localparam int unsigned RP_GOAL_PCT = 10;
localparam int unsigned RP_GOALS = 18;
localparam string RP_MUST_COVER[RP_GOALS] = '{
    "exact hit",
    "kind 2 exact hit",
    "kind 2 ternary hit",
    "ternary hit",
    "chained ternary hit",
    "miss",
    "gateway skip",
    "gateway run 1",
    "salu run",
    "counter",
    "meter green",
    "meter red",
    "ternary region skip",
    "select primary",
    "select backup",
    "select fallback",
    "select miss",
    "select past a usable bucket outside the group"
};

// selectors: descriptors written by an earlier stage's action into one of two reserved
// containers, or parsed; bucket rows written for the flows, capped per stage
localparam int unsigned RP_DESC_CONTS[2] = '{W_BASE + 46, W_BASE + 47};
localparam int unsigned RP_SEL_ROWS_CI = 10;
localparam int unsigned RP_SEL_ROWS_FULL = 40;
localparam int unsigned RP_SEL_TRIES = 8;

// parse graph of one state per header type, the next type named by a 16-bit field
typedef struct {
  bit [7:0]    state;
  bit [15:0]   code;
  int unsigned len;
  int unsigned type_off;
  int unsigned fields;
  int unsigned field_cont[RP_MAX_FIELDS];
  int unsigned field_off[RP_MAX_FIELDS];
  int unsigned succs;
  int unsigned succ[RP_MAX_SUCCS];
  bit          catch_all;
} rp_hdr_t;

typedef struct {
  hdr_in_t     h;
  int unsigned hdr_bytes;
} rp_flow_t;

// one bank of one stage's registers
typedef struct {
  bit                                          enable;
  bit [2:0]                                    kind;
  bit [4:0]                                    key_len;
  bit [3:0]                                    hit_next;
  bit [3:0]                                    miss_next;
  bit [4:0]                                    miss_action;
  bit [11:0]                                   miss_ad;
  bit [13:0]                                   miss_res;
  bit [31:0]                                   seed0;
  bit [31:0]                                   seed1;
  bit [10:0]                                   mask0;
  bit [10:0]                                   base0;
  bit [10:0]                                   mask1;
  bit [10:0]                                   base1;
  bit [5:0]                                    tern_len;
  bit [7:0]                                    tern_first;
  bit [7:0]                                    tern_count;
  bit [7:0]                                    sel_desc;
  bit                                          sel_crc;
  bit [4:0]                                    sel_window;
  bit [8:0]                                    key_sel[EXACT_KEY_BYTES];
  bit [8:0]                                    tern_sel[TERN_KEY_BYTES];
  gw_cfg_t                                     gw;
  bit [7:0]                                    amap[NUM_ACTIONS];
  salu_instr_t [NUM_SALU-1:0][SALU_INSTRS-1:0] salu;
} rp_stage_t;

rp_hdr_t               rp_hdr          [RP_MAX_TYPES];
int unsigned           rp_types;
bit            [ 15:0] rp_end_code;
int unsigned           rp_parsed       [           $];
int unsigned           rp_outputs      [           $];
int unsigned           rp_meta_outs    [           $];
int unsigned           rp_pindex       [           $];
parser_entry_t         rp_pentry       [           $];
bit            [  7:0] rp_start_state;
bit            [  7:0] rp_start_la;

// the main and the variant program of a stage, and what each physical bank holds
rp_stage_t             rp_cfg          [  NUM_STAGES] [         2];
bit                    rp_variant      [  NUM_STAGES];
rp_stage_t             rp_bank_cfg     [  NUM_STAGES] [         2];
bit                    rp_bank_prog    [  NUM_STAGES] [         2];
bit            [  1:0] rp_dep          [  NUM_STAGES];
bit                    rp_deep;
int unsigned           rp_first;
int unsigned           rp_ad_rows      [  NUM_STAGES] [         $];
int unsigned           rp_res          [  NUM_STAGES] [         $];
cell_width_e           rp_shape_w      [  NUM_STAGES] [  NUM_SALU] [2];
bit                    rp_shape_p      [  NUM_STAGES] [  NUM_SALU] [2];
rp_flow_t              rp_flows        [           $];
bit            [ 47:0] rp_now;

pzl_model              rp_plan;
rp_prog_t              rp_pre;
rp_prog_t              rp_main;
rp_prog_t              rp_var;
rp_prog_t              rp_tables;
exact_entry_t          rp_exact_plan   [  NUM_STAGES] [         $];
exact_entry_t          rp_exact_reserve[  NUM_STAGES] [         $];
bit            [127:0] rp_resident     [  NUM_STAGES] [         $];
bit            [319:0] rp_tkeys        [  NUM_STAGES] [         $];
bit                    rp_tern_used    [  NUM_STAGES] [int];
bit                    rp_flip_back    [  NUM_STAGES];

// selector tables: the stage that writes the descriptor (-1 for a parsed one) and its
// action-data field, the groups drawn, the members' liveness indices, the LIVE words as
// software wrote them, the bucket rows written, and whether the other bank is an exact table
// in rows below 1024 while the groups lie above
bit                    rp_sel          [  NUM_STAGES];
int                    rp_sel_writer   [  NUM_STAGES];
int                    rp_desc_field   [  NUM_STAGES];
bit            [ 31:0] rp_sel_groups   [  NUM_STAGES] [         $];
bit            [  8:0] rp_sel_members  [  NUM_STAGES] [         $];
bit            [ 31:0] rp_live         [  NUM_STAGES] [LIVE_WORDS];
int unsigned           rp_sel_rows     [  NUM_STAGES] [         $];
bit                    rp_sel_twin     [  NUM_STAGES];
bit                    rp_sel_alt_crc  [  NUM_STAGES];
bit            [  4:0] rp_sel_alt_win  [  NUM_STAGES];
int                    rp_desc_parsed;
int unsigned           rp_group_max;
rp_prog_t              rp_sel_items;

// goal tables, and the flows that reach each planned goal in the planning model
bit                    rp_goal_stage   [  NUM_STAGES];
int unsigned           rp_gate_stage;
int unsigned           rp_region_stage;
int unsigned           rp_meter_stage;
int unsigned           rp_goal_flows   [    RP_GOALS] [         $];
int unsigned           rp_draws;

// share of the drawn ternary entries and action-data rows that is loaded, in percent
int unsigned           rp_fill;
bit                    rp_fill_seen    [string];

// statistics
longint                rp_ops          [string];
longint                rp_vliw_ops     [          16];
longint                rp_raced;
longint                rp_ctrl_total;
longint                rp_unplaced;
bit                    rp_traffic_on;

longint                rp_cov          [string];
longint                rp_stage_runs   [  NUM_STAGES];
bit                    rp_cov_on;
bit                    rp_cov_kept;
longint                rp_cov_pkts;

function automatic void rp_count(string kind);
  if (rp_ops.exists(kind)) rp_ops[kind]++;
  else rp_ops[kind] = 1;
endfunction

function automatic void rp_cover(string what);
  if (rp_cov.exists(what)) rp_cov[what]++;
  else rp_cov[what] = 1;
endfunction

// the result of one table for one packet, by the names of the goals
function automatic void rp_results(match_res_t r, rp_stage_t c, ref string names[$]);
  action_map_t m;
  names.delete();
  if (r.skipped) names.push_back("gateway skip");
  if (!r.ran) return;
  names.push_back("table run");
  if (c.gw.enable) names.push_back(r.pred[PRED_GATEWAY] ? "gateway run 1" : "gateway run 0");
  if (r.exact_hit)
    names.push_back((c.kind == MATCH_EXACT_TERNARY) ? "kind 2 exact hit" : "exact hit");
  if (r.tern_hit) begin
    if (c.kind == MATCH_EXACT_TERNARY) names.push_back("kind 2 ternary hit");
    else if (c.tern_len > TERN_HALF_BYTES) names.push_back("chained ternary hit");
    else names.push_back("ternary hit");
  end
  if (r.tern_outside) names.push_back("ternary region skip");
  if (r.selector) begin
    case (r.sel.choice)
      SEL_PRIMARY: names.push_back("select primary");
      SEL_BACKUP: names.push_back("select backup");
      SEL_FALLBACK: names.push_back("select fallback");
      default: names.push_back(r.sel.desc_valid ? "select miss" : "select without descriptor");
    endcase
    if (r.sel.outside && (r.sel.choice == SEL_FALLBACK || (r.sel.choice == SEL_MISS && r.sel.desc_valid)))
      names.push_back("select past a usable bucket outside the group");
  end
  if (!r.hit)
    names.push_back((c.kind == MATCH_KEYLESS || c.kind > MATCH_SELECT) ? "keyless" : "miss");
  m = action_map_t'(c.amap[r.action]);
  if (m.salu0_en || m.salu1_en) names.push_back("salu run");
  if (r.salu_out != 0) names.push_back("salu output");
  if (r.pred[PRED_SALU0] || r.pred[PRED_SALU1]) names.push_back("salu predicate 1");
  if (m.counter) names.push_back("counter");
  if (r.metered) begin
    case (r.color)
      COLOR_GREEN: names.push_back("meter green");
      COLOR_YELLOW: names.push_back("meter yellow");
      default: names.push_back("meter red");
    endcase
  end
endfunction

function automatic bit rp_chance(int unsigned pct);
  return $urandom_range(99, 0) < pct;
endfunction

function automatic int unsigned rp_pick(int unsigned list[$]);
  return list[$urandom_range(list.size()-1, 0)];
endfunction

function automatic int unsigned rp_group_base(int unsigned cont);
  if (cont < H_BASE) return B_BASE;
  if (cont < W_BASE) return H_BASE;
  return W_BASE;
endfunction

function automatic void rp_shuffle(ref int unsigned list[$]);
  for (int i = list.size() - 1; i > 0; i--) begin
    int unsigned j;
    int unsigned t;
    j = $urandom_range(i, 0);
    t = list[i];
    list[i] = list[j];
    list[j] = t;
  end
endfunction

// containers

function automatic void rp_make_containers();
  rp_outputs.delete();
  rp_meta_outs.delete();
  for (int i = 32; i < 60; i++) rp_outputs.push_back(cb(i));
  for (int i = 48; i < 86; i++) rp_outputs.push_back(ch(i));
  for (int i = 32; i < 46; i++) rp_outputs.push_back(cw(i));
  for (int i = 56; i < 62; i++) rp_outputs.push_back(cw(i));
  rp_meta_outs = '{C_DIGEST_TYPE, C_COLOR, C_FLAGS, C_QUEUE, C_MCAST, C_MIRROR, C_EGRESS_PORT};
  for (int i = 0; i < NUM_USER_META; i++) rp_meta_outs.push_back(cw(USER_META_FIRST_W + i));
endfunction

// any container that a program reads: parsed, written, fixed, or past the end
function automatic int unsigned rp_any_operand();
  int unsigned pick = $urandom_range(99, 0);
  int unsigned fixed[$] = '{
      C_TS_LO,
      C_TS_HI,
      C_MTIME_LO,
      C_IN_PORT,
      C_PKT_LEN,
      C_BYTE_COUNT,
      C_PARSE_ERR,
      C_PAYLOAD_OFF
  };
  if (pick < 50) return rp_pick(rp_parsed);
  if (pick < 78) return rp_pick(rp_outputs);
  if (pick < 88) return rp_pick(rp_meta_outs);
  if (pick < 96) return rp_pick(fixed);
  return $urandom_range(255, NUM_CONT);
endfunction

function automatic int unsigned rp_any_dst();
  int unsigned pick = $urandom_range(99, 0);
  if (pick < 62) return rp_pick(rp_outputs);
  if (pick < 90) return rp_pick(rp_meta_outs);
  return rp_pick(rp_parsed);
endfunction

// key bytes are mostly parsed bytes, which differ between flows
function automatic bit [8:0] rp_key_byte();
  int unsigned pick = $urandom_range(99, 0);
  int unsigned cont;
  if (pick < 84) cont = rp_pick(rp_parsed);
  else if (pick < 90) cont = ($urandom_range(1, 0)) ? C_IN_PORT : C_PKT_LEN;
  else if (pick < 97) cont = rp_pick(rp_outputs);
  else return 9'($urandom_range(PHV_BYTES - 1, 0));
  return 9'(phv_byte(cont, $urandom_range(cont_bytes(cont_idx_t'(cont)) - 1, 0)));
endfunction

// parse graph

function automatic void rp_make_graph();
  int unsigned pool[3][$];
  bit used_state[int];
  bit used_code[int];
  rp_parsed.delete();
  for (int i = 0; i < 32; i++) pool[0].push_back(cb(i));
  for (int i = 0; i < 48; i++) pool[1].push_back(ch(i));
  for (int i = 0; i < 32; i++) pool[2].push_back(cw(i));
  for (int g = 0; g < 3; g++) rp_shuffle(pool[g]);
  rp_types = $urandom_range(RP_MAX_TYPES, 4);
  rp_end_code = 16'($urandom_range(16'hFFFF, 1));
  used_code[rp_end_code] = 1'b1;
  for (int t = 0; t < rp_types; t++) begin
    rp_hdr_t h;
    do h.state = 8'($urandom); while (used_state.exists(h.state));
    used_state[h.state] = 1'b1;
    do h.code = 16'($urandom_range(16'hFFFF, 1)); while (used_code.exists(h.code));
    used_code[h.code] = 1'b1;
    h.len = $urandom_range(20, 4);
    h.type_off = $urandom_range(h.len - 2, 0);
    h.fields = $urandom_range(RP_MAX_FIELDS, 2);
    for (int f = 0; f < RP_MAX_FIELDS; f++) begin
      int unsigned group;
      int unsigned width;
      if (f >= h.fields) begin
        h.field_cont[f] = 0;
        h.field_off[f]  = 0;
        continue;
      end
      group = $urandom_range(2, 0);
      if (rp_parsed.size() != 0 && rp_chance(10)) h.field_cont[f] = rp_pick(rp_parsed);
      else if (pool[group].size() != 0) h.field_cont[f] = pool[group].pop_front();
      else h.field_cont[f] = rp_pick(rp_parsed);
      width = cont_bytes(cont_idx_t'(h.field_cont[f]));
      // now and then a field that reaches into the next header
      if (rp_chance(8) || width > h.len) h.field_off[f] = $urandom_range(h.len + 2, 0);
      else h.field_off[f] = $urandom_range(h.len - width, 0);
      rp_parsed.push_back(h.field_cont[f]);
    end
    h.catch_all = rp_chance(30);
    rp_hdr[t]   = h;
  end
  for (int t = 0; t < rp_types; t++) begin
    bit taken[int];
    rp_hdr[t].succs = $urandom_range(RP_MAX_SUCCS, 1);
    for (int s = 0; s < rp_hdr[t].succs; s++) begin
      int unsigned u;
      // stacks: a type followed by itself
      if (t != 0 && s == 0 && rp_chance(35)) u = t;
      else u = $urandom_range(rp_types - 1, 1);
      if (taken.exists(u)) u = (u % (rp_types - 1)) + 1;
      if (taken.exists(u)) begin
        rp_hdr[t].succs = s;
        break;
      end
      taken[u] = 1'b1;
      rp_hdr[t].succ[s] = u;
    end
    if (rp_hdr[t].succs == 0) begin
      rp_hdr[t].succs   = 1;
      rp_hdr[t].succ[0] = (t + 1) % rp_types;
    end
  end
  rp_start_state = rp_hdr[0].state;
  rp_start_la = 8'(rp_hdr[0].type_off);
endfunction

function automatic void rp_add_entry(int unsigned index, parser_entry_t e);
  rp_pindex.push_back(index);
  rp_pentry.push_back(e);
endfunction

function automatic parser_entry_t rp_graph_entry(int unsigned t, bit [31:0] la_value,
                                                 bit [31:0] la_mask, int unsigned fields);
  parser_entry_t e;
  e = pzl_programs_pkg::parser_entry(
      rp_hdr[t].state,
      la_value,
      la_mask,
      8'($urandom),
      rp_hdr[t].len,
      8'($urandom_range(
          8, 0
      )),
      1'b0
  );
  for (int f = 0; f < fields && f < rp_hdr[t].fields; f++) begin
    pzl_programs_pkg::add_extract(e, rp_hdr[t].field_cont[f], rp_hdr[t].field_off[f]);
  end
  return e;
endfunction

function automatic void rp_make_parser_entries();
  int unsigned low [$];
  int unsigned high[$];
  rp_pindex.delete();
  rp_pentry.delete();
  for (int i = 0; i < 200; i++) low.push_back(i);
  for (int i = 200; i < PARSER_ENTRIES; i++) high.push_back(i);
  rp_shuffle(low);
  rp_shuffle(high);
  for (int t = 0; t < rp_types; t++) begin
    parser_entry_t e;
    bit [31:0] mask;
    for (int s = 0; s < rp_hdr[t].succs; s++) begin
      int unsigned u = rp_hdr[t].succ[s];
      // a few entries ignore the low bits of the code, so they can shadow other codes
      mask = rp_chance(12) ? 32'hFFF0_0000 : 32'hFFFF_0000;
      e = rp_graph_entry(t, {rp_hdr[u].code, 16'h0}, mask, RP_MAX_FIELDS);
      e.next_state = rp_hdr[u].state;
      e.next_la_off = 8'(rp_hdr[u].type_off);
      rp_add_entry(low.pop_front(), e);
    end
    e = rp_graph_entry(t, {rp_end_code, 16'h0}, 32'hFFFF_0000, RP_MAX_FIELDS);
    e.done = 1'b1;
    rp_add_entry(low.pop_front(), e);
    if (rp_hdr[t].catch_all) begin
      e = rp_graph_entry(t, $urandom, 32'h0, $urandom_range(RP_MAX_FIELDS, 0));
      e.done = 1'b1;
      rp_add_entry(high.pop_front(), e);
    end

    // an invalid copy that must never match
    e = rp_graph_entry(t, {rp_end_code, 16'h0}, 32'hFFFF_0000, 2);
    e.valid = 1'b0;
    e.next_state = rp_hdr[0].state;
    rp_add_entry(low.pop_front(), e);
  end

  // a catch-all over half of the state space
  if (rp_chance(60)) begin
    parser_entry_t e;
    e = pzl_programs_pkg::parser_entry(8'($urandom), $urandom, 32'h0, 8'($urandom), 0, 0, 1'b1);
    e.state_mask = 8'h80;
    pzl_programs_pkg::add_extract(e, rp_pick(rp_parsed), $urandom_range(6, 0));
    rp_add_entry(high.pop_front(), e);
  end
endfunction

// packets along the graph

function automatic void rp_put_random(ref bit [HDR_BITS-1:0] data, input int unsigned from,
                                      input int unsigned count);
  for (int unsigned i = from; i < from + count && i < HDR_BYTES; i++) data[8*i+:8] = 8'($urandom);
endfunction

function automatic rp_flow_t rp_walk(bit deep_walk);
  rp_flow_t f;
  int unsigned t;
  int unsigned off;
  int unsigned n;
  int unsigned total;
  bit code_byte[int];
  int unsigned size_bytes[$];
  f.h.data = '0;
  t = 0;
  off = 0;
  n = deep_walk ? $urandom_range(18, 1) : $urandom_range(9, 1);
  for (int i = 0; i < n; i++) begin
    bit [15:0] code;
    int unsigned next;
    rp_put_random(f.h.data, off, rp_hdr[t].len);
    next = rp_hdr[t].succ[$urandom_range(rp_hdr[t].succs-1, 0)];
    if (i == n - 1) code = rp_chance(10) ? 16'($urandom) : rp_end_code;
    else code = rp_hdr[next].code;
    put_field(f.h.data, off + rp_hdr[t].type_off, 64'(code), 2);
    code_byte[off+rp_hdr[t].type_off]   = 1'b1;
    code_byte[off+rp_hdr[t].type_off+1] = 1'b1;
    // the byte that holds bits 23:16 of a parsed 32-bit descriptor
    for (int j = 0; j < rp_hdr[t].fields; j++) begin
      if (rp_hdr[t].field_cont[j] == rp_desc_parsed && cont_bytes(cont_idx_t'(rp_desc_parsed)) == 4)
        size_bytes.push_back(off + rp_hdr[t].field_off[j] + 1);
    end
    off += rp_hdr[t].len;
    t = next;
  end
  total = off + $urandom_range(400, 0);
  rp_put_random(f.h.data, off, total - off);
  // group sizes up to the form's largest, where the byte carries no type code
  foreach (size_bytes[i]) begin
    if (size_bytes[i] < HDR_BYTES && !code_byte.exists(size_bytes[i]))
      f.h.data[8*size_bytes[i]+:4] = 4'($urandom_range(rp_group_max, 0));
  end
  f.hdr_bytes = off;
  f.h.pkt_len = PKT_LEN_W'(total);
  f.h.byte_count = HDR_LEN_W'((total > HDR_BYTES) ? HDR_BYTES : total);
  f.h.port = PORT_W'($urandom_range(511, 0));
  f.h.timestamp = '0;
  return f;
endfunction

function automatic void rp_make_flows();
  rp_flows.delete();
  for (int i = 0; i < RP_FLOWS; i++) rp_flows.push_back(rp_walk(rp_chance(30)));
endfunction

function automatic hdr_in_t rp_stamp(hdr_in_t h);
  // now and then a stamp a little behind the one before
  if (rp_chance(3)) h.timestamp = rp_now - 48'($urandom_range(50, 1));
  else begin
    rp_now += 48'($urandom_range(300, 1));
    h.timestamp = rp_now;
  end
  return h;
endfunction

// a flow that reaches one of the planned goals, sent unchanged
function automatic bit rp_goal_packet(output hdr_in_t h);
  int unsigned goals[$];
  foreach (rp_goal_flows[g]) if (rp_goal_flows[g].size() != 0) goals.push_back(g);
  if (goals.size() == 0) return 1'b0;
  h = rp_stamp(rp_flows[rp_pick(rp_goal_flows[rp_pick(goals)])].h);
  return 1'b1;
endfunction

function automatic hdr_in_t rp_packet();
  rp_flow_t f;
  hdr_in_t directed;
  int unsigned pick;
  if (rp_chance(RP_GOAL_PCT) && rp_goal_packet(directed)) return directed;
  pick = $urandom_range(99, 0);
  if (pick < 62) begin
    f = rp_flows[$urandom_range(rp_flows.size()-1, 0)];
  end else if (pick < 77) begin
    f = rp_flows[$urandom_range(rp_flows.size()-1, 0)];
    if (rp_chance(50)) begin
      int unsigned at = $urandom_range(f.hdr_bytes + 3, 0);
      if (at < HDR_BYTES) f.h.data[8*at+:8] = 8'($urandom);
    end else begin
      f.h.pkt_len = PKT_LEN_W'(f.hdr_bytes + $urandom_range(900, 1));
      f.h.byte_count = HDR_LEN_W'((f.h.pkt_len > HDR_BYTES) ? HDR_BYTES : f.h.pkt_len);
    end
  end else begin
    f = rp_walk(rp_chance(40));
  end
  pick = $urandom_range(99, 0);
  if (pick < 5 && f.hdr_bytes > 1) begin
    // cut inside the headers
    f.h.byte_count =
        HDR_LEN_W'($urandom_range(((f.hdr_bytes > HDR_BYTES) ? HDR_BYTES : f.hdr_bytes) - 1, 1));
  end else if (pick == 5) begin
    case ($urandom_range(
        2, 0
    ))
      0: f.h.byte_count = '0;
      1: f.h.byte_count = HDR_LEN_W'($urandom_range(511, 257));
      default: f.h.pkt_len = PKT_LEN_W'(f.h.byte_count) - 1;
    endcase
  end
  return rp_stamp(f.h);
endfunction

// stages

function automatic bit [3:0] rp_next(int unsigned k);
  int unsigned pick = $urandom_range(99, 0);
  int unsigned next;
  if (pick < 60) next = k + 1;
  else if (pick < 74) next = k + 2;
  else if (pick < 80) next = k + 3;
  else if (pick < 87) next = TABLE_END;
  else if (pick < 93) next = $urandom_range(NUM_STAGES - 1, k + 1);
  else if (pick < 97) next = $urandom_range(k, 0);
  else next = $urandom_range(14, 12);
  return (next > TABLE_END) ? 4'(TABLE_END) : 4'(next);
endfunction

function automatic bit [7:0] rp_map_entry();
  action_map_t m;
  m.salu0_en = rp_chance(40);
  m.salu0_instr = 2'($urandom);
  m.salu1_en = rp_chance(40);
  m.salu1_instr = 2'($urandom);
  m.counter = rp_chance(50);
  m.meter = rp_chance(35);
  return 8'(m);
endfunction

function automatic salu_instr_t rp_salu(int unsigned k, int unsigned s);
  salu_instr_t x;
  bit [31:0] consts[5];
  int unsigned shape;
  consts = '{$urandom, 32'($urandom_range(300, 0)), 32'hFFFF_FFFF, 32'h8000_0000, 32'h1};
  shape = $urandom_range(1, 0);
  x = '0;
  x.ctrl.width = rp_shape_w[k][s][shape];
  x.ctrl.paired = rp_shape_p[k][s][shape];
  x.ctrl.cmp0_op = salu_cmp_e'($urandom_range(7, 0));
  x.ctrl.cmp0_hi = 1'($urandom);
  x.ctrl.cmp0_phv = 1'($urandom);
  x.ctrl.cmp1_op = salu_cmp_e'($urandom_range(7, 0));
  x.ctrl.cmp1_hi = 1'($urandom);
  x.ctrl.cmp1_phv = 1'($urandom);
  x.ctrl.lo_op = salu_upd_e'($urandom_range(7, 0));
  x.ctrl.lo_phv = 1'($urandom);
  x.ctrl.hi_op = salu_upd_e'($urandom_range(7, 0));
  x.ctrl.hi_phv = 1'($urandom);
  x.ctrl.out_sel = salu_out_e'($urandom_range(7, 0));
  x.ctrl.lo_cond = 4'($urandom);
  x.ctrl.hi_cond = 4'($urandom);
  x.const0 = consts[$urandom_range(4, 0)];
  x.const1 = consts[$urandom_range(4, 0)];
  x.operand = cont_idx_t'(rp_any_operand());
  x.out_cont = cont_idx_t'(rp_chance(10) ? $urandom_range(255, NUM_CONT) : rp_any_dst());
  return x;
endfunction

function automatic rp_stage_t rp_stage_zero();
  rp_stage_t c;
  c.enable = 1'b0;
  c.kind = '0;
  c.key_len = '0;
  c.hit_next = '0;
  c.miss_next = '0;
  c.miss_action = '0;
  c.miss_ad = '0;
  c.miss_res = '0;
  c.seed0 = '0;
  c.seed1 = '0;
  c.mask0 = '0;
  c.base0 = '0;
  c.mask1 = '0;
  c.base1 = '0;
  c.tern_len = '0;
  c.tern_first = '0;
  c.tern_count = '0;
  c.sel_desc = '0;
  c.sel_crc = '0;
  c.sel_window = '0;
  foreach (c.key_sel[j]) c.key_sel[j] = '0;
  foreach (c.tern_sel[j]) c.tern_sel[j] = '0;
  c.gw = '0;
  foreach (c.amap[a]) c.amap[a] = '0;
  c.salu = '0;
  return c;
endfunction

function automatic bit [10:0] rp_row_mask();
  bit [10:0] masks[7] = '{11'h7FF, 11'h7FF, 11'h3FF, 11'h0FF, 11'h03F, 11'h007, 11'h003};
  return masks[$urandom_range(6, 0)];
endfunction

function automatic void rp_make_stage(int unsigned k);
  rp_stage_t   c;
  int unsigned pick;
  c = rp_stage_zero();
  c.enable = rp_chance(88);
  pick = $urandom_range(99, 0);
  if (pick < 34) c.kind = MATCH_EXACT;
  else if (pick < 64) c.kind = MATCH_TERNARY;
  else if (pick < 86) c.kind = MATCH_EXACT_TERNARY;
  else if (pick < 97) c.kind = MATCH_KEYLESS;
  else c.kind = 3'($urandom_range(7, 5));
  c.hit_next  = rp_next(k);
  c.miss_next = rp_next(k);
  // one of the two goes on, so that later stages see traffic
  if (k + 1 < NUM_STAGES && !(c.hit_next > k && c.hit_next < NUM_STAGES) &&
      !(c.miss_next > k && c.miss_next < NUM_STAGES)) begin
    if (rp_chance(50)) c.hit_next = 4'(k + 1);
    else c.miss_next = 4'(k + 1);
  end

  // pools of action-data rows and resource indices
  rp_ad_rows[k].delete();
  rp_res[k].delete();
  for (int i = 0; i < RP_AD_ROWS; i++) rp_ad_rows[k].push_back($urandom_range(AD_ROWS - 1, 0));
  if (rp_chance(30)) rp_ad_rows[k][0] = AD_ROWS - 1;
  if (rp_fill < 100) begin
    int unsigned keep;
    keep = (RP_AD_ROWS * rp_fill + 99) / 100;
    if (keep < 2) keep = 2;
    while (rp_ad_rows[k].size() > keep) void'(rp_ad_rows[k].pop_back());
  end
  for (int i = 0; i < RP_RES_POOL; i++) begin
    int unsigned r;
    r = $urandom_range((1 << RES_IDX_W) - 1, 0);
    // the first two use different meters, and the others alias them in the counters and meters
    if (i == 1) begin
      while (r % METER_ROWS == rp_res[k][0] % METER_ROWS)
      r = $urandom_range((1 << RES_IDX_W) - 1, 0);
    end
    if (i == 2) r = (rp_res[k][0] + COUNTER_ROWS) % (1 << RES_IDX_W);
    if (i == 3) r = (rp_res[k][1] + METER_ROWS) % (1 << RES_IDX_W);
    rp_res[k].push_back(r);
  end
  c.miss_action = 5'($urandom_range(RP_ACTIONS - 1, 0));
  c.miss_ad = 12'(rp_pick(rp_ad_rows[k]));
  c.miss_res = 14'(rp_pick(rp_res[k]));

  // exact key and hash
  c.key_len = rp_chance(8) ? 5'($urandom_range(31, 17)) : 5'($urandom_range(16, 1));
  for (int j = 0; j < EXACT_KEY_BYTES; j++) begin
    if (j < c.key_len || rp_chance(25)) c.key_sel[j] = rp_key_byte();
  end
  c.seed0 = $urandom;
  c.seed1 = $urandom;
  c.mask0 = rp_row_mask();
  c.mask1 = rp_row_mask();
  c.base0 = 11'($urandom) & ~c.mask0;
  c.base1 = 11'($urandom) & ~c.mask1;

  // ternary key, unchained or chained
  pick = $urandom_range(99, 0);
  if (pick < 50) c.tern_len = 6'($urandom_range(TERN_HALF_BYTES, 1));
  else if (pick < 94) c.tern_len = 6'($urandom_range(TERN_KEY_BYTES, TERN_HALF_BYTES + 1));
  else c.tern_len = 6'($urandom_range(63, TERN_KEY_BYTES + 1));
  for (int j = 0; j < TERN_KEY_BYTES; j++) begin
    if (j < c.tern_len || rp_chance(10)) c.tern_sel[j] = rp_key_byte();
  end

  // gateway comparisons come from the planning pass
  c.gw = '0;
  c.gw.enable = rp_chance(45);
  c.gw.skip_next = rp_next(k);
  for (int r = 0; r < GW_ROWS; r++)
  c.gw.table_bits[r] = rp_chance(75) ? 2'($urandom_range(1, 0)) : 2'($urandom_range(3, 2));

  // stateful units
  // actions past the used ones map to nothing, and unused instructions stay zero
  for (int a = 0; a < RP_ACTIONS; a++) c.amap[a] = rp_map_entry();
  for (int s = 0; s < NUM_SALU; s++) begin
    for (int shape = 0; shape < 2; shape++) begin
      rp_shape_w[k][s][shape] = cell_width_e'($urandom_range(3, 0));
      rp_shape_p[k][s][shape] = 1'($urandom);
    end
    if (rp_chance(70)) begin
      rp_shape_w[k][s][1] = rp_shape_w[k][s][0];
      rp_shape_p[k][s][1] = rp_shape_p[k][s][0];
    end
    for (int a = 0; a < RP_ACTIONS; a++) begin
      action_map_t m;
      m = action_map_t'(c.amap[a]);
      if (s == 0 && m.salu0_en) c.salu[0][m.salu0_instr] = rp_salu(k, 0);
      if (s == 1 && m.salu1_en) c.salu[1][m.salu1_instr] = rp_salu(k, 1);
    end
  end
  rp_cfg[k][0] = c;
endfunction

// The ternary region: the whole table, a part of it, or one cut at the end or lying past it.
// An inner region leaves room below it, so that an entry placed there is skipped.
function automatic void rp_region(inout rp_stage_t c, input bit inner = 1'b0,
                                  input bit empty_ok = 1'b1);
  int unsigned total;
  int unsigned pick;
  total = (c.tern_len > TERN_HALF_BYTES) ? TERN_PAIRS : TERN_ENTRIES;
  c.tern_first = 8'($urandom);
  pick = inner ? 99 : $urandom_range(99, 0);
  if (pick < 20) begin
    c.tern_count = '0;
  end else if (pick < 23 && total < 256 && empty_ok) begin
    c.tern_first = 8'($urandom_range(255, total));
    c.tern_count = 8'($urandom_range(255, 1));
  end else if (pick < 40) begin
    c.tern_first = 8'($urandom_range(total - 1, total - total / 4));
    c.tern_count = 8'($urandom_range(255, total + 1 - c.tern_first));
  end else begin
    c.tern_count = 8'($urandom_range(total / 2, 4));
    c.tern_first = 8'($urandom_range(total - c.tern_count, inner ? 1 : 0));
  end
endfunction

// a new region for a bank, often the part of the table just past an earlier one
function automatic void rp_region_other(inout rp_stage_t c, input rp_stage_t main);
  int unsigned total;
  int unsigned stop;
  total = (c.tern_len > TERN_HALF_BYTES) ? TERN_PAIRS : TERN_ENTRIES;
  stop  = int'(main.tern_first) + int'(main.tern_count);
  if (main.tern_count != 0 && stop + 4 <= total && rp_chance(50)) begin
    c.tern_first = 8'(stop);
    c.tern_count = 8'($urandom_range(total - stop, 4));
  end else begin
    rp_region(c);
  end
endfunction

// units start to stop - 1 of a bank's region
function automatic void rp_region_units(input rp_stage_t c, output int unsigned start,
                                        output int unsigned stop);
  bit clipped;
  pzl_model_stage_pkg::tern_region(c.tern_len, c.tern_first, c.tern_count, start, stop, clipped);
endfunction

// an entry or pair index inside a bank's region, or outside it, below it where there is room
function automatic int unsigned rp_region_pick(int unsigned k, rp_stage_t c, bit in_region);
  int unsigned total;
  int unsigned start;
  int unsigned stop;
  total = (c.tern_len > TERN_HALF_BYTES) ? TERN_PAIRS : TERN_ENTRIES;
  if (c.tern_count == 0) return $urandom_range(total - 1, 0);
  rp_region_units(c, start, stop);
  if (in_region && start < stop) return $urandom_range(stop - 1, start);
  if (!in_region && start > 0) return $urandom_range(start - 1, 0);
  if (!in_region && stop < total) return $urandom_range(total - 1, stop);
  return $urandom_range(total - 1, 0);
endfunction

// most entries inside the region, the rest anywhere
function automatic int unsigned rp_tern_index(int unsigned k, rp_stage_t c);
  return rp_region_pick(k, c, !rp_chance(45));
endfunction

// a ternary key length of the other kind, chained against unchained, now and then above 40
function automatic bit [5:0] rp_tern_len_other(bit [5:0] len);
  bit [5:0] other;
  do begin
    if (rp_chance(15)) other = 6'($urandom_range(63, TERN_KEY_BYTES + 1));
    else if (len > TERN_HALF_BYTES) other = 6'($urandom_range(TERN_HALF_BYTES, 1));
    else other = 6'($urandom_range(TERN_KEY_BYTES, TERN_HALF_BYTES + 1));
  end while (other == len);
  return other;
endfunction

// the other bank of a stage: same hash and key selects, other paths, actions, stateful
// programs and another ternary key length
function automatic rp_stage_t rp_mutate(int unsigned k, rp_stage_t c, bit light);
  int unsigned changes;
  rp_stage_t   kept;
  bit          new_len;
  kept = c;
  changes = light ? 1 : $urandom_range(6, 3);
  repeat (changes) begin
    case ($urandom_range(
        light ? 5 : 7, 0
    ))
      0: c.hit_next = rp_next(k);
      1: c.miss_next = rp_next(k);
      2: begin
        c.miss_action = 5'($urandom_range(RP_ACTIONS - 1, 0));
        c.miss_res = 14'(rp_pick(rp_res[k]));
      end
      3: for (int r = 0; r < GW_ROWS; r++) c.gw.table_bits[r] = 2'($urandom);
      4: begin
        action_map_t m;
        int unsigned a = $urandom_range(RP_ACTIONS - 1, 0);
        c.amap[a] = rp_map_entry();
        m = action_map_t'(c.amap[a]);
        if (m.salu0_en && c.salu[0][m.salu0_instr] == '0) c.salu[0][m.salu0_instr] = rp_salu(k, 0);
        if (m.salu1_en && c.salu[1][m.salu1_instr] == '0) c.salu[1][m.salu1_instr] = rp_salu(k, 1);
      end
      5: begin
        int unsigned s = $urandom_range(1, 0);
        int unsigned i = $urandom_range(SALU_INSTRS - 1, 0);
        if (c.salu[s][i] == '0) c.salu[s][i] = rp_salu(k, s);
        c.salu[s][i].const0 = $urandom;
        c.salu[s][i].ctrl.lo_op = salu_upd_e'($urandom_range(7, 0));
      end
      6: c.enable = !c.enable;
      default: begin
        if (c.kind < MATCH_KEYLESS) c.kind = 3'($urandom_range(2, 0));
      end
    endcase
  end
  new_len = light ? rp_chance(20) : 1'b1;
  if (new_len) c.tern_len = rp_tern_len_other(c.tern_len);
  if (new_len || rp_chance(light ? 20 : 60)) rp_region_other(c, kept);

  // goal tables stay enabled with their kind, key length and region in both banks, and the
  // first keeps its gateway
  if (rp_goal_stage[k]) begin
    c.enable = kept.enable;
    c.kind = kept.kind;
    c.tern_len = kept.tern_len;
    c.tern_first = kept.tern_first;
    c.tern_count = kept.tern_count;
  end
  if (k == rp_gate_stage) c.gw = kept.gw;
  return c;
endfunction

// register writes of one bank; after reset both banks are zero, so zeros are left out
function automatic void rp_reg(ref rp_prog_t p, input int unsigned k, input bit [11:0] offset,
                               input bit [31:0] data, input bit always_write = 1'b0);
  if (data != 0 || always_write)
    p.push_back(pzl_programs_pkg::reg_item(pzl_programs_pkg::stage_addr(k, offset), data));
endfunction

function automatic void rp_gw_items(ref rp_prog_t p, input int unsigned k, input gw_cfg_t gw);
  rp_reg(p, k, SREG_GW_CTRL, {24'd0, gw.skip_next, 3'd0, gw.enable});
  rp_reg(p, k, SREG_GW_TABLE, gw.table_bits);
  for (int c = 0; c < GW_CMPS; c++) begin
    rp_reg(p, k, SREG_GW_CMP + 12'(16 * c), {
           12'd0, gw.cmp[c].b_cont, gw.cmp[c].op, gw.cmp[c].b_sel, gw.cmp[c].a_sel});
    rp_reg(p, k, SREG_GW_CMP + 12'(16 * c + 4), gw.cmp[c].mask);
    rp_reg(p, k, SREG_GW_CMP + 12'(16 * c + 8), gw.cmp[c].constant);
  end
endfunction

function automatic void rp_salu_items(ref rp_prog_t p, input int unsigned k, input int unsigned s,
                                      input int unsigned i, input salu_instr_t x,
                                      input bit always_write = 1'b0);
  bit [11:0] base;
  base = SREG_SALU + 12'(64 * s + 16 * i);
  rp_reg(p, k, base, x.ctrl, always_write);
  rp_reg(p, k, base + 12'h4, x.const0, always_write);
  rp_reg(p, k, base + 12'h8, x.const1, always_write);
  rp_reg(p, k, base + 12'hC, {16'd0, x.out_cont, x.operand}, always_write);
endfunction

function automatic bit [31:0] rp_map_word(rp_stage_t c, int unsigned m);
  return {c.amap[4*m+3], c.amap[4*m+2], c.amap[4*m+1], c.amap[4*m]};
endfunction

function automatic void rp_stage_items(ref rp_prog_t p, input int unsigned k, input rp_stage_t c,
                                       input bit with_gw);
  rp_reg(p, k, SREG_TABLE_CTRL, {28'd0, c.kind, c.enable});
  rp_reg(p, k, SREG_EXACT_KEY, 32'(c.key_len));
  rp_reg(p, k, SREG_SELECT, {11'd0, c.sel_window, 7'd0, c.sel_crc, c.sel_desc});
  rp_reg(p, k, SREG_NEXT_TABLE, {24'd0, c.miss_next, c.hit_next});
  rp_reg(p, k, SREG_MISS_ACTION, {12'd0, c.miss_ad, 3'd0, c.miss_action});
  rp_reg(p, k, SREG_MISS_RESOURCE, 32'(c.miss_res));
  rp_reg(p, k, SREG_HASH_SEED0, c.seed0);
  rp_reg(p, k, SREG_HASH_SEED1, c.seed1);
  rp_reg(p, k, SREG_WAY0_ROWS, {5'd0, c.base0, 5'd0, c.mask0});
  rp_reg(p, k, SREG_WAY1_ROWS, {5'd0, c.base1, 5'd0, c.mask1});
  rp_reg(p, k, SREG_TERN_KEY, 32'(c.tern_len));
  rp_reg(p, k, SREG_TERN_RANGE, {16'd0, c.tern_count, c.tern_first});
  // key selects of a kind that does not use them are left at zero
  if (c.kind == MATCH_EXACT || c.kind == MATCH_EXACT_TERNARY || c.kind == MATCH_SELECT) begin
    for (int j = 0; j < EXACT_KEY_BYTES; j++)
    rp_reg(p, k, SREG_EXACT_KEY_SEL + 12'(4 * j), 32'(c.key_sel[j]));
  end
  if (c.kind == MATCH_TERNARY || c.kind == MATCH_EXACT_TERNARY) begin
    for (int j = 0; j < TERN_KEY_BYTES; j++)
    rp_reg(p, k, SREG_TERN_KEY_SEL + 12'(4 * j), 32'(c.tern_sel[j]));
  end
  if (with_gw) rp_gw_items(p, k, c.gw);
  for (int m = 0; m < NUM_ACTIONS / 4; m++)
  rp_reg(p, k, SREG_ACTION_MAP + 12'(4 * m), rp_map_word(c, m));
  for (int s = 0; s < NUM_SALU; s++) begin
    for (int i = 0; i < SALU_INSTRS; i++) rp_salu_items(p, k, s, i, c.salu[s][i]);
  end
endfunction

// actions

function automatic vliw_slot_t rp_slot(int unsigned dst);
  vliw_slot_t  s;
  int unsigned width;
  int unsigned group;
  s = '0;
  width = 8 * cont_bytes(cont_idx_t'(dst));
  group = rp_group_base(dst);
  s.op = vliw_op_e'($urandom_range(15, 1));
  s.b_src = b_src_e'($urandom_range(3, 0));
  s.imm = 16'($urandom);
  if ((s.op == VOP_SHL || s.op == VOP_SHR) && rp_chance(70))
    s.imm = 16'($urandom_range(width + 1, 0));
  if (rp_chance(75)) begin
    int unsigned a;
    int unsigned tries = 0;
    do begin
      a = rp_any_operand();
      tries++;
    end while ((a >= NUM_CONT || rp_group_base(
        a
    ) != group) && tries < 20);
    s.a_sel = (a < NUM_CONT && rp_group_base(a) == group) ? 7'(a - group) : 7'($urandom);
  end else begin
    s.a_sel = 7'($urandom);
  end
  s.b_field = 5'($urandom);
  if (rp_chance(25)) begin
    s.pred_en  = 1'b1;
    s.pred_idx = 2'($urandom);
    s.pred_inv = 1'($urandom);
  end
  // digest types 1 to 8 ask for a record
  if (dst == C_DIGEST_TYPE && rp_chance(70)) begin
    s.op = VOP_SET;
    s.b_src = BSRC_IMM;
    s.imm = 16'($urandom_range(9, 0));
  end
  rp_vliw_ops[s.op]++;
  return s;
endfunction

function automatic void rp_instr(ref vliw_slot_t slots[NUM_CONT]);
  int unsigned n;
  foreach (slots[i]) slots[i] = '0;
  n = $urandom_range(7, 2);
  if (rp_chance(45)) slots[C_DIGEST_TYPE] = rp_slot(C_DIGEST_TYPE);
  for (int i = 0; i < n; i++) begin
    int unsigned dst;
    dst = rp_any_dst();
    slots[dst] = rp_slot(dst);
  end
endfunction

function automatic void rp_instr_items(ref rp_prog_t p, input int unsigned k, input int unsigned a,
                                       input vliw_slot_t slots[NUM_CONT]);
  for (int c = 0; c < VLIW_CHUNKS; c++) begin
    bit [CTRL_DATA_BITS-1:0] data;
    data = '0;
    for (int i = 0; i < VLIW_CHUNK_SLOTS; i++)
    data[VLIW_SLOT_W*i+:VLIW_SLOT_W] = slots[VLIW_CHUNK_SLOTS*c+i];
    if (data != '0)
      p.push_back(pzl_programs_pkg::cmd_item(
                  OP_WRITE, k, TBL_INSTR, a * 16 + c, data, VLIW_CHUNK_W / 32));
  end
endfunction

function automatic bit [AD_W-1:0] rp_ad_data();
  bit [AD_W-1:0] d;
  for (int i = 0; i < AD_W / 32; i++)
  d[32*i+:32] = rp_chance(20) ? 32'($urandom_range(40, 0)) : $urandom;
  return d;
endfunction

// a row of a stage whose actions write a descriptor carries one of its selector's groups
function automatic bit [AD_W-1:0] rp_ad_row(int unsigned k);
  bit [AD_W-1:0] d;
  d = rp_ad_data();
  for (int t = k + 1; t < NUM_STAGES; t++) begin
    if (rp_sel[t] && rp_sel_writer[t] == int'(k) && rp_sel_groups[t].size() != 0 && rp_chance(92))
      d[32*rp_desc_field[k]+:32] = rp_sel_groups[t][$urandom_range(rp_sel_groups[t].size()-1, 0)];
  end
  return d;
endfunction

// the descriptor container that a stage's actions write, -1 for none
function automatic int rp_desc_cont(int unsigned k);
  for (int t = k + 1; t < NUM_STAGES; t++) begin
    if (rp_sel[t] && rp_sel_writer[t] == int'(k)) return rp_cfg[t][0].sel_desc;
  end
  return -1;
endfunction

function automatic vliw_slot_t rp_desc_slot(int unsigned k);
  vliw_slot_t slot;
  slot = '0;
  slot.op = VOP_SET;
  slot.b_src = BSRC_ACTION_DATA;
  slot.b_field = 5'(rp_desc_field[k]);
  return slot;
endfunction

// stateful rows

function automatic int unsigned rp_unit_row(int unsigned index, cell_width_e width, bit paired);
  int unsigned row;
  int unsigned offset;
  pzl_model_stage_pkg::salu_place(width, paired, index, row, offset);
  return row;
endfunction

function automatic meter_row_t rp_profile();
  meter_row_t m;
  bit [3:0] cexp;
  m.reserved = {15'($urandom), $urandom};
  m.aware = 1'($urandom);
  if (rp_chance(40)) begin
    // slow and shallow buckets, which run dry
    cexp  = 4'($urandom_range(3, 0));
    m.cbs = 24'($urandom_range(1500, 0));
    m.pbs = m.cbs + 24'($urandom_range(1500, 0));
  end else begin
    cexp  = 4'($urandom_range(13, 3));
    m.cbs = 24'($urandom_range(6000, 0));
    m.pbs = m.cbs + 24'($urandom_range(9000, 0));
  end
  m.cir = {cexp, 12'($urandom_range(4095, 1))};
  m.pir = {4'($urandom_range(cexp + 2, cexp)), 12'($urandom_range(4095, 1))};
  m.tc = 40'($urandom_range(m.cbs, 0)) << METER_TOKEN_FRAC;
  m.tp = 40'($urandom_range(m.pbs, 0)) << METER_TOKEN_FRAC;
  m.last = rp_chance(10) ? rp_now + 48'($urandom_range(3000, 1)) :
      rp_now - 48'($urandom_range(5000, 0));
  return m;
endfunction

// One meter row that is always red, with no peak burst, and one that is always green,
// full and refilled at the highest rate. Neither depends on the packets' timing.
function automatic meter_row_t rp_fixed_profile(bit green);
  meter_row_t m;
  m = rp_profile();
  m.aware = 1'b0;
  if (green) begin
    m.cir = 16'hFFFF;
    m.pir = 16'hFFFF;
    m.cbs = 24'hFF_FFFF;
    m.pbs = 24'hFF_FFFF;
  end else begin
    m.cbs = '0;
    m.pbs = '0;
  end
  m.tc = 40'(m.cbs) << METER_TOKEN_FRAC;
  m.tp = 40'(m.pbs) << METER_TOKEN_FRAC;
  return m;
endfunction

function automatic bit [SALU_ROW_W-1:0] rp_row128();
  bit [SALU_ROW_W-1:0] r;
  r = {$urandom, $urandom, $urandom, $urandom};
  // small cells now and then, so that comparisons go both ways
  if (rp_chance(30)) r &= {4{32'h0000_00FF}};
  return r;
endfunction

function automatic bit [COUNTER_ROW_W-1:0] rp_counter_row();
  if (rp_chance(50))
    return {
      64'hFFFF_FFFF_FFFF_F000 + 64'($urandom_range(4095, 0)),
      64'hFFFF_FFFF_FFFF_FFFF - 64'($urandom_range(20, 0))
    };
  return {32'h0, $urandom, 32'h0, $urandom};
endfunction

function automatic void rp_state_items(ref rp_prog_t p, input int unsigned k);
  for (int i = 0; i < rp_res[k].size(); i++) begin
    int unsigned n = rp_res[k][i];
    p.push_back(
        pzl_programs_pkg::cmd_item(
        OP_WRITE, k, TBL_METER, n % METER_ROWS, CTRL_DATA_BITS'(rp_profile()), METER_ROW_W / 32));
    if (rp_chance(40))
      p.push_back(pzl_programs_pkg::cmd_item(
                  OP_WRITE, k, TBL_COUNTER, n % COUNTER_ROWS, CTRL_DATA_BITS'(rp_counter_row()), 4
                  ));
    for (int s = 0; s < NUM_SALU; s++) begin
      int unsigned shape = $urandom_range(1, 0);
      if (rp_chance(50)) begin
        p.push_back(pzl_programs_pkg::cmd_item(
                    OP_WRITE,
                    k,
                    s ? TBL_SALU1 : TBL_SALU0,
                    rp_unit_row(
                        n, rp_shape_w[k][s][shape], rp_shape_p[k][s][shape]
                    ),
                    CTRL_DATA_BITS'(rp_row128()),
                    4
                    ));
      end
    end
  end
endfunction

// a model of the program alone gives the PHV each stage matches on

function automatic void rp_plan_items(rp_prog_t p);
  void'(pzl_programs_pkg::load_model(rp_plan, p));
endfunction

function automatic void rp_plan_stage_phvs(int unsigned k, ref model_phv_t phvs[$]);
  tm_out_t e;
  digest_rec_t d;
  match_res_t r;
  phvs.delete();
  foreach (rp_flows[i]) begin
    rp_plan.packet(rp_flows[i].h, e, d);
    r = rp_plan.last_match(k);
    if (r.ran) phvs.push_back(rp_plan.last_match_phv(k));
  end
endfunction

function automatic gw_cmp_t rp_gw_cmp(model_phv_t phvs[$]);
  gw_cmp_t c;
  int unsigned pick;
  c = '0;
  pick = $urandom_range(99, 0);
  if (pick < 22) c.op = GW_EQ;
  else if (pick < 35) c.op = GW_NE;
  else if (pick < 50) c.op = GW_LT;
  else if (pick < 65) c.op = GW_GT;
  else if (pick < 85) c.op = GW_VALID;
  else if (pick < 90) c.op = GW_FALSE;
  else if (pick < 95) c.op = GW_TRUE;
  else c.op = gw_op_e'(3'd7);
  c.a_sel = cont_idx_t'(rp_any_operand());
  if (rp_chance(25)) begin
    c.b_cont = 1'b1;
    c.b_sel  = cont_idx_t'(rp_any_operand());
  end else begin
    c.b_sel = 8'($urandom);
  end
  pick = $urandom_range(99, 0);
  if (pick < 40) c.mask = 32'hFFFF_FFFF;
  else if (pick < 60) c.mask = 32'h0000_00FF;
  else if (pick < 75) c.mask = 32'h0000_FF00;
  else c.mask = $urandom;
  if (phvs.size() != 0 && rp_chance(65)) begin
    c.constant = cont_get(phvs[$urandom_range(phvs.size()-1, 0)], c.a_sel);
    if (rp_chance(30)) c.constant += 32'($urandom_range(2, 0)) - 32'd1;
  end else begin
    c.constant = $urandom;
  end
  return c;
endfunction

// an equality on a parsed container that splits the flows where their values differ
function automatic gw_cmp_t rp_gw_split(model_phv_t phvs[$]);
  gw_cmp_t c;
  c = '0;
  c.op = GW_EQ;
  c.mask = 32'hFFFF_FFFF;
  c.a_sel = cont_idx_t'(rp_pick(rp_parsed));
  c.constant = $urandom;
  if (phvs.size() == 0) return c;
  for (int tries = 0; tries < 20; tries++) begin
    int unsigned cont;
    int unsigned same;
    bit [31:0] value;
    cont  = rp_pick(rp_parsed);
    value = cont_get(phvs[$urandom_range(phvs.size()-1, 0)], cont);
    same  = 0;
    foreach (phvs[i]) if (cont_get(phvs[i], cont) == value) same++;
    c.a_sel = cont_idx_t'(cont);
    c.constant = value;
    if (same < phvs.size()) break;
  end
  return c;
endfunction

function automatic exact_entry_t rp_exact_entry(int unsigned k, bit [EXACT_KEY_W-1:0] key);
  exact_entry_t e;
  e = '0;
  e.valid = 1'b1;
  e.key = key;
  e.action = 5'($urandom_range(RP_ACTIONS - 1, 0));
  e.ad_addr = 12'(rp_pick(rp_ad_rows[k]));
  e.res_idx = 14'(rp_pick(rp_res[k]));
  return e;
endfunction

// a place in the planning model, looked up as the block would
function automatic bit rp_plan_exact(int unsigned k, exact_entry_t e);
  stage_cfg_t cfg;
  bit bank;
  bank = rp_plan.active_bank(k);
  cfg  = rp_plan.stage_cfg(k, bank);
  for (int w = 0; w < EXACT_WAYS; w++) begin
    bit [EXACT_ROW_W-1:0] row;
    bit [EXACT_RAM_W-1:0] words;
    row = (w == 0) ? hash_row(0, e.key, cfg.seed0, cfg.row_mask0, cfg.row_base0) :
        hash_row(1, e.key, cfg.seed1, cfg.row_mask1, cfg.row_base1);
    words = rp_plan.exact_row(k, w, row);
    for (int i = 0; i < EXACT_ENTRIES_PER_ROW; i++) begin
      exact_entry_t cur;
      cur = words[EXACT_ENTRY_W*i+:EXACT_ENTRY_W];
      if (!cur.valid) begin
        rp_plan.exact_place(k, w, row, i, e);
        return 1'b1;
      end
    end
  end
  for (int i = 0; i < STASH_ENTRIES; i++) begin
    exact_entry_t cur;
    cur = rp_plan.stash(k, bank, i);
    if (!cur.valid) begin
      rp_plan.stash_place(k, bank, i, e);
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

function automatic tern_action_t rp_tern_act(int unsigned k);
  tern_action_t a;
  a = '0;
  a.valid = rp_chance(85);
  a.action = 5'($urandom_range(RP_ACTIONS - 1, 0));
  a.ad_addr = 12'(rp_pick(rp_ad_rows[k]));
  a.res_idx = 14'(rp_pick(rp_res[k]));
  if (rp_chance(25)) begin
    a.next_en = 1'b1;
    a.next_table = rp_next(k);
  end
  return a;
endfunction

// whole bytes mostly, some bytes ignored and some masked bit by bit
function automatic bit [TERN_W-1:0] rp_tern_mask(int unsigned used_bytes);
  bit [TERN_W-1:0] mask;
  if (rp_chance(3)) return '0;
  for (int unsigned j = 0; j < TERN_HALF_BYTES; j++) begin
    int unsigned pick = $urandom_range(99, 0);
    if (j >= used_bytes) mask[8*j+:8] = 8'($urandom);
    else if (pick < 72) mask[8*j+:8] = 8'hFF;
    else if (pick < 84) mask[8*j+:8] = 8'h00;
    else mask[8*j+:8] = 8'($urandom);
  end
  return mask;
endfunction

// a key as a table of key length len sees it, zero past the length
function automatic bit [TERN_KEY_W-1:0] rp_key_cut(bit [TERN_KEY_W-1:0] key, int unsigned len);
  for (int unsigned j = len; j < TERN_KEY_BYTES; j++) key[8*j+:8] = '0;
  return key;
endfunction

// an entry or a chained pair built around the key of a flow, for a bank of key length len
function automatic pzl_programs_pkg::prog_item_t rp_tern_item(int unsigned k, bit chained,
                                                              int unsigned index, int unsigned len);
  bit [TERN_KEY_W-1:0] key;
  bit [TERN_KEY_W-1:0] other;
  key = (rp_tkeys[k].size() != 0) ?
      rp_tkeys[k][$urandom_range(rp_tkeys[k].size()-1, 0)] : {10{$urandom}};
  other = (rp_tkeys[k].size() != 0) ?
      rp_tkeys[k][$urandom_range(rp_tkeys[k].size()-1, 0)] : {10{$urandom}};
  key = rp_key_cut(key, len);
  other = rp_key_cut(other, len);
  if (!chained) begin
    tern_entry_t e;
    if (len > TERN_HALF_BYTES && index % 2 == 1) begin
      // the high half of a chained pair
      e.mask  = rp_tern_mask((len > TERN_KEY_BYTES) ? TERN_HALF_BYTES : len - TERN_HALF_BYTES);
      e.value = u_mprog.value_for(key[TERN_W+:TERN_W], e.mask);
    end else begin
      e.mask  = rp_tern_mask((len > TERN_HALF_BYTES) ? TERN_HALF_BYTES : len);
      e.value = u_mprog.value_for(key[TERN_W-1:0], e.mask);
    end
    e.act = rp_tern_act(k);
    rp_tern_used[k][index] = 1'b1;
    return pzl_programs_pkg::cmd_item(OP_WRITE, k, TBL_TCAM, index, CTRL_DATA_BITS'(e), 12);
  end else begin
    tern_pair_t  p;
    int unsigned hi_bytes;
    hi_bytes = (len > TERN_KEY_BYTES) ? TERN_HALF_BYTES : len - TERN_HALF_BYTES;
    p.lo_mask = rp_tern_mask(TERN_HALF_BYTES);
    p.lo_value = u_mprog.value_for(key[TERN_W-1:0], p.lo_mask);
    p.hi_mask = rp_tern_mask(hi_bytes);
    // the high half from another flow now and then, so that one half matches alone
    p.hi_value =
        u_mprog.value_for(rp_chance(20) ? other[TERN_W+:TERN_W] : key[TERN_W+:TERN_W], p.hi_mask);
    p.act = rp_tern_act(k);
    rp_tern_used[k][2*index] = 1'b1;
    return pzl_programs_pkg::cmd_item(OP_WRITE, k, TBL_TCAM_PAIR, index, CTRL_DATA_BITS'(p), 22);
  end
endfunction

// a valid entry, or a chained pair, that matches the whole key, at an index in the units
// of the table
function automatic pzl_programs_pkg::prog_item_t rp_tern_sure(
    int unsigned k, bit [TERN_KEY_W-1:0] key, int unsigned index);
  tern_action_t act;
  int unsigned  len;
  len = rp_cfg[k][0].tern_len;
  key = rp_key_cut(key, len);
  act = rp_tern_act(k);
  act.valid = 1'b1;
  if (rp_chained(k)) begin
    tern_pair_t p;
    p.lo_mask = rp_tern_mask(TERN_HALF_BYTES);
    p.lo_value = u_mprog.value_for(key[TERN_W-1:0], p.lo_mask);
    p.hi_mask = rp_tern_mask((len > TERN_KEY_BYTES) ? TERN_HALF_BYTES : len - TERN_HALF_BYTES);
    p.hi_value = u_mprog.value_for(key[TERN_W+:TERN_W], p.hi_mask);
    p.act = act;
    rp_tern_used[k][2*index] = 1'b1;
    return pzl_programs_pkg::cmd_item(OP_WRITE, k, TBL_TCAM_PAIR, index, CTRL_DATA_BITS'(p), 22);
  end else begin
    tern_entry_t e;
    e.mask = rp_tern_mask((len > TERN_HALF_BYTES) ? TERN_HALF_BYTES : len);
    e.value = u_mprog.value_for(key[TERN_W-1:0], e.mask);
    e.act = act;
    rp_tern_used[k][index] = 1'b1;
    return pzl_programs_pkg::cmd_item(OP_WRITE, k, TBL_TCAM, index, CTRL_DATA_BITS'(e), 12);
  end
endfunction

// A share of the draws is loaded, spread evenly, and also the first draw of each case
// of shape, region side, action and mask, so that a partial fill keeps every case.
function automatic bit rp_keep_draw(int unsigned n, rp_stage_t c, int unsigned index,
                                    rp_prog_t drawn);
  string       what;
  bit          valid;
  bit          next_en;
  bit          zero_mask;
  bit          inner;
  int unsigned start;
  int unsigned stop;
  if (rp_fill >= 100) return 1'b1;
  valid = 1'b1;
  next_en = 1'b0;
  zero_mask = 1'b0;
  foreach (drawn[i]) begin
    if (drawn[i].tbl == TBL_TCAM_PAIR) begin
      tern_pair_t pair;
      pair = drawn[i].cmd_data[$bits(tern_pair_t)-1:0];
      valid &= pair.act.valid;
      next_en |= pair.act.next_en;
      zero_mask |= (pair.lo_mask == '0) || (pair.hi_mask == '0);
    end else begin
      tern_entry_t entry;
      entry = drawn[i].cmd_data[$bits(tern_entry_t)-1:0];
      valid &= entry.act.valid;
      next_en |= entry.act.next_en;
      zero_mask |= (entry.mask == '0);
    end
  end
  rp_region_units(c, start, stop);
  inner = (c.tern_count != 0) && (index >= start) && (index < stop);
  what = $sformatf("%0d %0d %0d %0d %0d %0d", drawn.size(), drawn[0].tbl, inner, valid, next_en,
                   zero_mask);
  if (!rp_fill_seen.exists(what)) begin
    rp_fill_seen[what] = 1'b1;
    return 1'b1;
  end
  return (n * rp_fill) % 100 < rp_fill;
endfunction

// the entries in use of a stage, after draws were left out
function automatic void rp_mark_used(int unsigned k, bit earlier[int], rp_prog_t items);
  rp_tern_used[k] = earlier;
  foreach (items[i]) begin
    if (items[i].tbl == TBL_TCAM_PAIR) rp_tern_used[k][2*items[i].cmd_addr] = 1'b1;
    else rp_tern_used[k][items[i].cmd_addr] = 1'b1;
  end
endfunction

function automatic bit rp_chained(int unsigned k, int unsigned bank = 0);
  return rp_cfg[k][bank].tern_len > TERN_HALF_BYTES;
endfunction

// The first table skips wherever its equality holds and runs with gateway 1 for one flow
// that fails it. Only parsed values reach the first table, so a flow's row stays the same
// under traffic, apart from comparisons that read per-packet values.
function automatic void rp_gate(int unsigned k, bit bank, model_phv_t phvs[$], inout gw_cfg_t gw);
  stage_cfg_t cfg;
  gw.cmp[0] = rp_gw_split(phvs);
  cfg = rp_plan.stage_cfg(k, bank);
  cfg.gw = gw;
  for (int r = 1; r < GW_ROWS; r += 2) gw.table_bits[r] = 2'($urandom_range(3, 2));
  foreach (phvs[i]) begin
    int unsigned row;
    row = rp_plan.gateway_row(cfg, phvs[i]);
    if (row % 2 == 0) begin
      gw.table_bits[row] = 2'd1;
      break;
    end
  end
endfunction

function automatic void rp_plan_stage(int unsigned k);
  model_phv_t phvs[$];
  rp_stage_t c;
  stage_cfg_t cfg;
  rp_prog_t items;
  bit seen[bit [EXACT_KEY_W-1:0]];
  bit tseen[bit [TERN_KEY_W-1:0]];
  bit [TERN_KEY_W-1:0] sure_keys[$];
  bit earlier[int];
  bit bank;
  c = rp_cfg[k][0];
  bank = rp_plan.active_bank(k);

  // gateway constants from the values that reach the stage
  rp_plan_stage_phvs(k, phvs);
  if (c.gw.enable) begin
    rp_prog_t gw_items;
    for (int i = 0; i < GW_CMPS; i++) c.gw.cmp[i] = rp_gw_cmp(phvs);
    if (k == rp_gate_stage) rp_gate(k, bank, phvs, c.gw);
    rp_cfg[k][0].gw = c.gw;
    rp_gw_items(gw_items, k, c.gw);
    foreach (gw_items[n]) begin
      rp_plan.stage_reg_place(k, bank, gw_items[n].addr[11:0] / 4, gw_items[n].data);
    end
    rp_plan_stage_phvs(k, phvs);
  end
  if (!c.enable || (c.kind >= MATCH_KEYLESS && c.kind != MATCH_SELECT)) return;
  cfg = rp_plan.stage_cfg(k, bank);
  if (c.kind == MATCH_SELECT) begin
    rp_sel_key(k, bank, cfg, phvs);
    rp_plan_select(k, cfg, phvs);
  end

  // exact entries for most flows that run the table, the rest kept for traffic-time inserts;
  // a selector's exact bank gets them in its own rows
  if (c.kind == MATCH_EXACT || c.kind == MATCH_EXACT_TERNARY || rp_sel_twin[k]) begin
    foreach (phvs[i]) begin
      bit [EXACT_KEY_W-1:0] key;
      key = rp_plan.exact_key(cfg, phvs[i]);
      if (seen.exists(key)) continue;
      seen[key] = 1'b1;
      if (rp_chance((c.kind == MATCH_EXACT_TERNARY) ? 45 : 70)) begin
        rp_exact_plan[k].push_back(rp_exact_entry(k, key));
        void'(rp_plan_exact(k, rp_exact_plan[k][$]));
      end else begin
        rp_exact_reserve[k].push_back(rp_exact_entry(k, key));
      end
    end
    repeat ($urandom_range(
        6, 2
    )) begin
      rp_exact_plan[k].push_back(rp_exact_entry(k, {$urandom, $urandom, $urandom, $urandom}));
      void'(rp_plan_exact(k, rp_exact_plan[k][$]));
    end
  end

  // ternary entries around the flows' keys, at random indices
  if (c.kind == MATCH_TERNARY || c.kind == MATCH_EXACT_TERNARY) begin
    int unsigned count;
    stage_cfg_t  whole;
    // keys of all 40 bytes, which the entries of each bank cut to its own length
    whole = cfg;
    whole.tern_len = 6'(TERN_KEY_BYTES);
    foreach (phvs[i]) begin
      bit [TERN_KEY_W-1:0] key;
      key = rp_plan.ternary_key(whole, phvs[i]);
      if (!tseen.exists(key)) rp_tkeys[k].push_back(key);
      tseen[key] = 1'b1;
      // a kind 2 table reaches its ternary block only for keys without an exact entry
      if (c.kind == MATCH_TERNARY || !rp_exact_planned(k, rp_plan.exact_key(cfg, phvs[i])))
        sure_keys.push_back(key);
    end
    count   = $urandom_range(24, 6);
    earlier = rp_tern_used[k];
    for (int n = 0; n < count; n++) begin
      int unsigned index;
      rp_prog_t    drawn;
      index = rp_tern_index(k, c);
      if (rp_chained(k)) begin
        // a chained table written one half at a time, with other fields in the high half
        if (rp_chance(15)) begin
          drawn.push_back(rp_tern_item(k, 1'b0, 2 * index, c.tern_len));
          drawn.push_back(rp_tern_item(k, 1'b0, 2 * index + 1, c.tern_len));
        end else begin
          drawn.push_back(rp_tern_item(k, 1'b1, index, c.tern_len));
        end
      end else begin
        drawn.push_back(rp_tern_item(k, 1'b0, index, c.tern_len));
      end
      if (rp_keep_draw(n, c, index, drawn)) items = {items, drawn};
    end
    if (rp_fill < 100) rp_mark_used(k, earlier, items);

    // a sure hit inside the region, and one outside it that the region hides
    if (rp_goal_stage[k] && sure_keys.size() != 0)
      items.push_back(
          rp_tern_sure(
          k, sure_keys[$urandom_range(sure_keys.size()-1, 0)], rp_region_pick(k, c, 1'b1)));
    if (c.tern_count != 0 && sure_keys.size() != 0 && (k == rp_region_stage || rp_chance(60)))
      items.push_back(
          rp_tern_sure(
          k, sure_keys[$urandom_range(sure_keys.size()-1, 0)], rp_region_pick(k, c, 1'b0)));
    foreach (items[i]) rp_tables.push_back(items[i]);
    rp_plan_items(items);
  end
endfunction

function automatic bit rp_exact_planned(int unsigned k, bit [EXACT_KEY_W-1:0] key);
  for (int i = 0; i < rp_exact_plan[k].size(); i++) if (rp_exact_plan[k][i].key == key) return 1'b1;
  return 1'b0;
endfunction

// selectors

function automatic bit [31:0] rp_group(bit twin);
  bit [31:0] desc;
  int unsigned size;
  size = $urandom_range(twin && rp_group_max > 13 ? 13 : rp_group_max, 0);
  desc = {12'd0, 4'(size), 2'd0, 14'($urandom)};
  if (twin) desc[13] = 1'b1;
  // bits outside the two fields are ignored
  if (rp_chance(20)) desc |= {12'($urandom), 4'd0, 2'($urandom), 14'd0};
  return desc;
endfunction

function automatic sel_bucket_t rp_bucket(int unsigned k);
  sel_bucket_t b;
  b.valid = rp_chance(85);
  b.action = 5'($urandom_range(RP_ACTIONS - 1, 0));
  b.ad_addr = 12'(rp_pick(rp_ad_rows[k]));
  b.live_idx = (rp_sel_members[k].size() != 0 && rp_chance(90)) ?
      rp_sel_members[k][$urandom_range(rp_sel_members[k].size()-1, 0)] : 9'($urandom);
  b.reserved = 13'($urandom);
  return b;
endfunction

function automatic bit [EXACT_RAM_W-1:0] rp_bucket_row(int unsigned k);
  bit [EXACT_RAM_W-1:0] row;
  for (int b = 0; b < SEL_BUCKETS_PER_ROW; b++) row[SEL_BUCKET_W*b+:SEL_BUCKET_W] = rp_bucket(k);
  return row;
endfunction

// LIVE words of random bits, with each member live or down and at least one of each
function automatic void rp_draw_live(int unsigned k);
  int unsigned live;
  live = 0;
  foreach (rp_live[k][n]) rp_live[k][n] = rp_chance(50) ? $urandom : 32'h0;
  foreach (rp_sel_members[k][i]) begin
    bit [8:0] m = rp_sel_members[k][i];
    bit up;
    up = (i == 0) || (i != 1 && rp_chance(70));
    rp_live[k][m/32][m%32] = up;
  end
endfunction

// whether a member's liveness bit is set, as software wrote it
function automatic bit rp_member_up(int unsigned k, bit [8:0] m);
  return rp_live[k][m/32][m%32];
endfunction

function automatic sel_bucket_t rp_member_bucket(int unsigned k, bit up);
  sel_bucket_t b;
  b = rp_bucket(k);
  b.valid = 1'b1;
  foreach (rp_sel_members[k][i]) begin
    if (rp_member_up(k, rp_sel_members[k][i]) == up) b.live_idx = rp_sel_members[k][i];
  end
  if (rp_member_up(k, b.live_idx) != up) b.valid = 1'b0;
  return b;
endfunction

function automatic void rp_set_bucket(ref bit [EXACT_RAM_W-1:0] row, input int unsigned slot,
                                      input sel_bucket_t b);
  row[SEL_BUCKET_W*slot+:SEL_BUCKET_W] = b;
endfunction

// the descriptor comes from an earlier stage's action data or from the parser
function automatic void rp_make_selectors(int unsigned spot);
  int unsigned candidates[$];
  int unsigned chosen[$];
  int unsigned count;
  int unsigned writers;
  bit taken[int];
  foreach (rp_sel[k]) begin
    rp_sel[k] = 1'b0;
    rp_sel_writer[k] = -1;
    rp_desc_field[k] = -1;
    rp_sel_groups[k].delete();
    rp_sel_members[k].delete();
    rp_sel_rows[k].delete();
    rp_sel_twin[k] = 1'b0;
    foreach (rp_live[k][n]) rp_live[k][n] = '0;
  end
  for (int k = rp_first + 6; k < NUM_STAGES; k++) candidates.push_back(k);
  rp_shuffle(candidates);
  if (candidates.size() == 0 || rp_chance(60)) chosen.push_back(spot);
  count = 1 + rp_chance(50) + (rp_fill >= 100 && rp_chance(30));
  while (chosen.size() < count && candidates.size() != 0) chosen.push_back(candidates.pop_front());
  chosen.sort();
  writers = 0;
  foreach (chosen[i]) begin
    int unsigned k = chosen[i];
    int unsigned earlier[$];
    rp_stage_t c;
    c = rp_cfg[k][0];
    rp_sel[k] = 1'b1;
    c.enable = 1'b1;
    c.kind = MATCH_SELECT;
    c.sel_crc = 1'($urandom);
    c.sel_window = rp_chance(75) ? 5'($urandom_range(SEL_WINDOW_MAX, 0)) :
        5'($urandom_range(31, SEL_WINDOW_MAX + 1));
    for (int j = rp_first; j < k; j++)
    if (rp_cfg[j][0].enable && !taken.exists(j) && !rp_sel[j]) earlier.push_back(j);
    if (writers < 2 && earlier.size() != 0 && (rp_desc_parsed < 0 || rp_chance(70))) begin
      rp_sel_writer[k] = rp_pick(earlier);
      taken[rp_sel_writer[k]] = 1'b1;
      rp_desc_field[rp_sel_writer[k]] = $urandom_range(AD_W / 32 - 1, 0);
      c.sel_desc = cont_idx_t'(RP_DESC_CONTS[writers]);
      writers++;
      // the first of these flips against an exact table in the rows below 1024
      rp_sel_twin[k] = (writers == 1) || rp_chance(40);
      repeat ($urandom_range(3, 1)) rp_sel_groups[k].push_back(rp_group(rp_sel_twin[k]));
      if (rp_dep[k] == DEP_ACTION || rp_dep[k] == DEP_NONE) rp_dep[k] = DEP_MATCH;
    end else if (rp_desc_parsed >= 0) begin
      c.sel_desc = cont_idx_t'(rp_desc_parsed);
    end else begin
      c.sel_desc = cont_idx_t'($urandom_range(255, NUM_CONT));
    end
    if (rp_sel_twin[k]) begin
      rp_variant[k] = 1'b1;
      c.mask0 &= 11'h3FF;
      c.mask1 &= 11'h3FF;
      c.base0 = 11'($urandom) & 11'h3FF & ~c.mask0;
      c.base1 = 11'($urandom) & 11'h3FF & ~c.mask1;
    end
    rp_sel_alt_crc[k] = !c.sel_crc;
    rp_sel_alt_win[k] = 5'($urandom_range(31, 0));
    while (rp_sel_members[k].size() < $urandom_range(
        6, 3
    )) begin
      bit [8:0] m;
      bit fresh;
      m = 9'($urandom);
      fresh = 1'b1;
      foreach (rp_sel_members[k][i]) if (rp_sel_members[k][i] == m) fresh = 1'b0;
      if (fresh) rp_sel_members[k].push_back(m);
    end
    rp_cfg[k][0] = c;
  end
endfunction

// the other bank of a selector: an exact table, or a selector hashing with other bits
function automatic rp_stage_t rp_sel_variant(int unsigned k, rp_stage_t v);
  v.kind = rp_sel_twin[k] ? MATCH_EXACT : MATCH_SELECT;
  v.enable = 1'b1;
  v.sel_desc = rp_cfg[k][0].sel_desc;
  if (!rp_sel_twin[k]) begin
    v.sel_crc = rp_sel_alt_crc[k];
    v.sel_window = rp_sel_alt_win[k];
  end
  return v;
endfunction

// A descriptor's stage feeds the selector's match PHV only through a stage under match
// dependency, so the selector's own stage stays under match.
function automatic void rp_sel_deps();
  foreach (rp_sel[k]) begin
    if (rp_sel[k] && rp_sel_writer[k] >= 0 && (rp_dep[k] == DEP_ACTION || rp_dep[k] == DEP_NONE))
      rp_dep[k] = rp_chance(50) ? DEP_MATCH : 2'd3;
  end
endfunction

// A selector whose key hashes the flows to fewer than three values takes instead the parsed
// bytes whose values differ most between the flows, so that they spread over its groups.
function automatic void rp_sel_key(int unsigned k, bit bank, inout stage_cfg_t cfg,
                                   input model_phv_t phvs[$]);
  bit seen_hash[int];
  int unsigned bytes[$];
  int unsigned spread[$];
  int unsigned len;
  bit taken[int];
  foreach (phvs[i]) begin
    bit [SEL_IDX_W-1:0] hash;
    hash = sel_hash(
        rp_plan.exact_key(
            cfg, phvs[i]
        ),
        cfg.sel_crc,
        cfg.sel_crc ? cfg.seed1 : cfg.seed0,
        cfg.sel_window
    );
    seen_hash[hash] = 1'b1;
  end
  if (seen_hash.size() >= 3 || phvs.size() < 3) return;
  foreach (rp_parsed[i]) begin
    for (int b = 0; b < cont_bytes(cont_idx_t'(rp_parsed[i])); b++) begin
      bit values[int];
      int unsigned at;
      at = phv_byte(rp_parsed[i], b);
      if (taken.exists(at)) continue;
      taken[at] = 1'b1;
      foreach (phvs[j]) values[phvs[j].data[8*at+:8]] = 1'b1;
      bytes.push_back(at);
      spread.push_back(values.size());
    end
  end
  len = (cfg.key_len > EXACT_KEY_BYTES) ? EXACT_KEY_BYTES : cfg.key_len;
  for (int j = 0; j < int'(len) && bytes.size() != 0; j++) begin
    int unsigned best;
    best = 0;
    foreach (spread[i]) if (spread[i] > spread[best]) best = i;
    cfg.key_sel[j] = 9'(bytes[best]);
    rp_cfg[k][0].key_sel[j] = 9'(bytes[best]);
    rp_plan.stage_reg_place(k, bank, (SREG_EXACT_KEY_SEL + 4 * j) / 4, 32'(bytes[best]));
    bytes.delete(best);
    spread.delete(best);
  end
endfunction

// Bucket rows for the rows that the flows reach, capped, and LIVE words, drawn until the
// flows take every choice. A choice that no flow takes is then set up on a row of its own:
// a usable primary, a backup behind a down primary, a usable primary of the group behind
// both, or nothing usable in the group. The last two go to a group of one, two or four
// buckets where there is one, with usable primaries in the rest of its row, so that a
// choice taken outside the group shows.
function automatic void rp_plan_select(int unsigned k, stage_cfg_t cfg, model_phv_t phvs[$]);
  stage_cfg_t cfgs[$];
  bit seen_row[int];
  int unsigned rows[$];
  bit [EXACT_RAM_W-1:0] primary[$];
  bit [EXACT_RAM_W-1:0] backup[$];
  bit [3:0] choices;
  bit outside;
  bit narrow;
  bit done;
  cfgs.push_back(cfg);
  if (rp_variant[k] && !rp_sel_twin[k]) begin
    stage_cfg_t other;
    other = cfg;
    other.sel_crc = rp_sel_alt_crc[k];
    other.sel_window = rp_sel_alt_win[k];
    cfgs.push_back(other);
  end
  foreach (phvs[i]) begin
    foreach (cfgs[c]) begin
      sel_result_t r;
      r = rp_plan.select_lookup(k, cfgs[c], phvs[i], '0);
      if (r.desc_valid && !seen_row.exists(r.index / SEL_BUCKETS_PER_ROW)) begin
        seen_row[r.index/SEL_BUCKETS_PER_ROW] = 1'b1;
        rows.push_back(r.index / SEL_BUCKETS_PER_ROW);
      end
    end
  end
  while (rows.size() > ((rp_fill < 100) ? RP_SEL_ROWS_CI : RP_SEL_ROWS_FULL)) void'(rows.pop_back());
  rp_sel_rows[k] = rows;

  for (int tries = 0; tries < RP_SEL_TRIES; tries++) begin
    bit pinned[int];
    rp_draw_live(k);
    primary.delete();
    backup.delete();
    foreach (rows[i]) begin
      primary.push_back(rp_bucket_row(k));
      backup.push_back(rp_bucket_row(k));
    end
    for (int pass = 0; pass < 2; pass++) begin
      for (int n = 0; n < LIVE_WORDS; n++)
      rp_plan.reg_write(pzl_programs_pkg::stage_addr(k, SREG_LIVE + 12'(4 * n)), rp_live[k][n]);
      foreach (rows[i]) begin
        rp_plan.exact_ram[k][0][rows[i]] = primary[i];
        rp_plan.exact_ram[k][1][rows[i]] = backup[i];
      end
      choices = '0;
      outside = 1'b0;
      narrow  = 1'b0;
      foreach (phvs[i]) begin
        sel_result_t r;
        r = rp_plan.select_lookup(k, cfg, phvs[i], rp_plan.live_vector(k));
        if (!r.desc_valid) continue;
        choices[r.choice] = 1'b1;
        if (r.outside && (r.choice == SEL_FALLBACK || r.choice == SEL_MISS)) outside = 1'b1;
        if (sel_size(r.desc) < 3) narrow = 1'b1;
      end
      done = choices == '1 && (outside || !narrow);
      if (done || pass == 1) break;

      // the fifth want is a miss in a group of one, two or four past a usable bucket outside it
      for (int want = 0; want < 5; want++) begin
        int unsigned goal;
        bit placed;
        if (want < 4 && choices[want]) continue;
        if (want == 4 && (outside || !narrow)) continue;
        goal   = (want == 4) ? SEL_MISS : want;
        placed = 1'b0;
        for (int prefer = 1; prefer >= 0 && !placed; prefer--) begin
          foreach (phvs[i]) begin
            sel_result_t r;
            int at;
            int unsigned slot;
            int unsigned group_slots[$];
            r  = rp_plan.select_lookup(k, cfg, phvs[i], '0);
            at = -1;
            foreach (rows[j]) if (rows[j] == r.index / SEL_BUCKETS_PER_ROW) at = j;
            if (!r.desc_valid || at < 0 || pinned.exists(at)) continue;
            if ((prefer || want == 4) && goal != SEL_PRIMARY && goal != SEL_BACKUP && sel_size(
                    r.desc
                ) >= 3)
              continue;
            slot = r.index % SEL_BUCKETS_PER_ROW;
            for (int t = 0; t < SEL_BUCKETS_PER_ROW; t++)
            if (t != slot && sel_group_slot(r.desc, r.index, t)) group_slots.push_back(t);
            if (goal == SEL_FALLBACK && group_slots.size() == 0) continue;
            pinned[at] = 1'b1;
            placed = 1'b1;
            case (goal)
              SEL_PRIMARY: rp_set_bucket(primary[at], slot, rp_member_bucket(k, 1'b1));
              SEL_BACKUP: begin
                rp_set_bucket(primary[at], slot, rp_member_bucket(k, 1'b0));
                rp_set_bucket(backup[at], slot, rp_member_bucket(k, 1'b1));
              end
              default: begin
                // usable primaries outside a group of one, two or four, which the choice passes
                for (int t = 0; t < SEL_BUCKETS_PER_ROW; t++)
                if (!sel_group_slot(r.desc, r.index, t))
                  rp_set_bucket(primary[at], t, rp_member_bucket(k, 1'b1));
                rp_set_bucket(primary[at], slot, rp_member_bucket(k, 1'b0));
                rp_set_bucket(backup[at], slot, rp_member_bucket(k, 1'b0));
                foreach (group_slots[g]) rp_set_bucket(primary[at], group_slots[g], '0);
                if (goal == SEL_FALLBACK)
                  rp_set_bucket(primary[at], group_slots[$urandom_range(group_slots.size()-1, 0)],
                                rp_member_bucket(k, 1'b1));
              end
            endcase
            break;
          end
          if (want == 4) break;
        end
      end
    end
    if (done) break;
  end

  // way-0 rows ahead of way-1 rows, as software changes primaries
  foreach (rows[i])
  rp_sel_items.push_back(pzl_programs_pkg::cmd_item(
                         OP_WRITE, k, TBL_EXACT, rows[i], CTRL_DATA_BITS'(primary[i]), 10));
  foreach (rows[i])
  rp_sel_items.push_back(
      pzl_programs_pkg::cmd_item(
      OP_WRITE, k, TBL_EXACT, (1 << EXACT_ROW_W) | rows[i], CTRL_DATA_BITS'(backup[i]), 10));
  for (int n = 0; n < LIVE_WORDS; n++)
  if (rp_live[k][n] != 0)
    rp_sel_items.push_back(pzl_programs_pkg::reg_item(
                           pzl_programs_pkg::stage_addr(k, SREG_LIVE + 12'(4 * n)), rp_live[k][n]));
endfunction

function automatic bit [3:0] rp_past_disabled(int unsigned k, bit [3:0] next);
  int unsigned t = next;
  if (t <= k || t >= NUM_STAGES || rp_cfg[t][0].enable || !rp_chance(80)) return next;
  while (t < NUM_STAGES && !rp_cfg[t][0].enable) t++;
  return (t >= NUM_STAGES) ? 4'(TABLE_END) : 4'(t);
endfunction

// the whole program

function automatic void rp_make_program();
  vliw_slot_t slots[NUM_CONT];
  rp_prog_t p;
  bit [NUM_STAGES-1:0] all;
  int unsigned sel_spot;
  rp_pre.delete();
  rp_main.delete();
  rp_var.delete();
  rp_tables.delete();
  rp_sel_items.delete();
  rp_fill_seen.delete();
  if (!$value$plusargs("rp_fill=%d", rp_fill) || rp_fill > 100) rp_fill = 100;
  foreach (rp_vliw_ops[i]) rp_vliw_ops[i] = 0;
  foreach (rp_goal_stage[k]) rp_goal_stage[k] = 1'b0;
  all = '1;
  rp_make_containers();
  rp_make_graph();
  rp_make_parser_entries();

  // a parsed container that can hold a descriptor, with group sizes up to 64 buckets in the
  // CI form, which loads a part of the draws
  rp_group_max   = (rp_fill < 100) ? 6 : 15;
  rp_desc_parsed = -1;
  foreach (rp_parsed[i]) if (rp_parsed[i] >= W_BASE) rp_desc_parsed = rp_parsed[i];
  if (rp_desc_parsed < 0 && rp_parsed.size() != 0) rp_desc_parsed = rp_pick(rp_parsed);
  rp_make_flows();
  rp_deep  = rp_chance(40);
  rp_first = rp_chance(80) ? 0 : $urandom_range(2, 1);
  foreach (rp_dep[k]) rp_dep[k] = 2'($urandom_range(3, 0));

  // deparser: parsed headers, written containers and metadata, some behind other conditions
  begin
    int unsigned conts[$];
    int unsigned seen [int];
    foreach (rp_parsed[i])
    if (!seen.exists(rp_parsed[i])) begin
      seen[rp_parsed[i]] = 1;
      conts.push_back(rp_parsed[i]);
    end
    repeat (30) conts.push_back(rp_pick(rp_outputs));
    conts = {conts, rp_meta_outs};
    rp_shuffle(conts);
    foreach (conts[i]) begin
      emit_entry_t e;
      if (i >= EMIT_ENTRIES) break;
      e.enable = !rp_chance(5);
      e.cont   = cont_idx_t'(rp_chance(2) ? $urandom_range(255, NUM_CONT) : conts[i]);
      e.cond   = cont_idx_t'(rp_chance(75) ? conts[i] : rp_any_operand());
      rp_pre.push_back(
          pzl_programs_pkg::reg_item(
          DEPARSER_BASE + 20'(DREG_EMIT) + 20'(4 * i), {e.enable, 15'd0, e.cond, e.cont}));
    end
  end

  // digest field lists and limiter
  for (int t = 0; t < DIGEST_TYPES; t++) begin
    int unsigned n = $urandom_range(DIGEST_FIELDS, 0);
    for (int i = 0; i < n; i++) begin
      rp_pre.push_back(pzl_programs_pkg::reg_item(
                       DIGEST_BASE + 20'(GREG_FIELD) + 20'(64 * t + 4 * i),
                       {
                         !rp_chance(10),
                         23'd0,
                         8'(rp_chance(4) ? $urandom_range(255, NUM_CONT) : rp_any_operand())
                       }
                       ));
    end
  end
  rp_pre.push_back(pzl_programs_pkg::reg_item(
                   DIGEST_BASE + 20'(GREG_RATE), 32'($urandom_range(40000, 300))));
  rp_pre.push_back(pzl_programs_pkg::reg_item(
                   DIGEST_BASE + 20'(GREG_BURST), 32'($urandom_range(16, 1))));

  // stages
  for (int k = 0; k < NUM_STAGES; k++) begin
    rp_exact_plan[k].delete();
    rp_exact_reserve[k].delete();
    rp_resident[k].delete();
    rp_tkeys[k].delete();
    rp_tern_used[k].delete();
    rp_flip_back[k] = 1'b0;
    rp_make_stage(k);
    rp_variant[k] = rp_chance(45);
  end

  // every match kind among the first six tables, and some gateways
  begin
    int unsigned early[$];
    for (int k = 0; k < 6; k++) early.push_back(rp_first + k);
    rp_shuffle(early);
    for (int i = 0; i < 6; i++) begin
      if (early[i] == rp_first) begin
        early[i] = early[4];
        early[4] = rp_first;
        break;
      end
    end
    rp_gate_stage = rp_first;
    rp_cfg[rp_gate_stage][0].enable = 1'b1;
    for (int i = 0; i < 5; i++) rp_goal_stage[early[i]] = 1'b1;
    rp_cfg[early[0]][0].kind = MATCH_EXACT;

    // every action of the exact table uses a meter, and rows of its first two resources
    // get one color each below
    rp_meter_stage = early[0];
    for (int a = 0; a < RP_ACTIONS; a++) begin
      action_map_t m;
      m = action_map_t'(rp_cfg[rp_meter_stage][0].amap[a]);
      m.meter = 1'b1;
      rp_cfg[rp_meter_stage][0].amap[a] = 8'(m);
    end
    rp_cfg[early[1]][0].kind = MATCH_TERNARY;
    rp_cfg[early[1]][0].tern_len = 6'($urandom_range(TERN_HALF_BYTES, 1));
    rp_cfg[early[2]][0].kind = MATCH_TERNARY;
    rp_cfg[early[2]][0].tern_len = 6'($urandom_range(TERN_KEY_BYTES, TERN_HALF_BYTES + 1));
    rp_cfg[early[3]][0].kind = MATCH_EXACT_TERNARY;
    for (int i = 0; i < 4; i++) begin
      rp_cfg[early[i]][0].enable = 1'b1;
      rp_cfg[early[i]][0].gw.enable = 1'b0;
      for (int j = 0; j < TERN_KEY_BYTES; j++) begin
        if (j < rp_cfg[early[i]][0].tern_len && rp_cfg[early[i]][0].tern_sel[j] == 0)
          rp_cfg[early[i]][0].tern_sel[j] = rp_key_byte();
      end
    end
    rp_cfg[early[4]][0].gw.enable = 1'b1;
    rp_cfg[early[5]][0].gw.enable = 1'b1;
    sel_spot = early[5];

    // ternary regions in about half the tables, and always in one of the two ternary tables
    for (int k = 0; k < NUM_STAGES; k++) begin
      if (rp_chance(50)) rp_region(rp_cfg[k][0], 1'b0, !rp_goal_stage[k]);
    end
    rp_region_stage = early[$urandom_range(2, 1)];
    rp_region(rp_cfg[rp_region_stage][0], 1'b1);

    // The first six stages lead on to each other, so that traffic reaches all of them.
    // A hit may jump a table only from the last of them, because most flows hit in some
    // of these tables and would then never reach the table jumped over.
    for (int k = rp_first; k < rp_first + 6; k++) begin
      rp_cfg[k][0].miss_next = 4'(k + 1);
      rp_cfg[k][0].hit_next = 4'((k + 1 < rp_first + 6 || rp_chance(70)) ? k + 1 : k + 2);
      rp_cfg[k][0].gw.skip_next = 4'(k + 1);
    end
  end

  rp_make_selectors(sel_spot);

  // most paths into a disabled stage go on to the next enabled one instead
  for (int k = 0; k < NUM_STAGES; k++) begin
    rp_cfg[k][0].hit_next = rp_past_disabled(k, rp_cfg[k][0].hit_next);
    rp_cfg[k][0].miss_next = rp_past_disabled(k, rp_cfg[k][0].miss_next);
    rp_cfg[k][0].gw.skip_next = rp_past_disabled(k, rp_cfg[k][0].gw.skip_next);
  end

  // tables that do not depend on the flows
  for (int k = 0; k < NUM_STAGES; k++) begin
    for (int a = 0; a < RP_ACTIONS; a++) begin
      rp_instr(slots);
      // most actions of a descriptor's stage write it, so that a few packets miss without one
      if (rp_desc_cont(k) >= 0 && (a == 0 || rp_chance(75)))
        slots[rp_desc_cont(k)] = rp_desc_slot(k);
      rp_instr_items(rp_tables, k, a, slots);
    end
    for (int i = 0; i < rp_ad_rows[k].size(); i++)
    rp_tables.push_back(
        pzl_programs_pkg::cmd_item(
        OP_WRITE, k, TBL_ACTION_DATA, rp_ad_rows[k][i], CTRL_DATA_BITS'(rp_ad_row(k)), AD_W / 32));
    rp_state_items(rp_tables, k);
    if (k == rp_meter_stage) begin
      for (int i = 0; i < 2; i++) begin
        meter_row_t fixed;
        fixed = rp_fixed_profile(i);
        rp_tables.push_back(pzl_programs_pkg::cmd_item(
                            OP_WRITE,
                            k,
                            TBL_METER,
                            rp_res[k][i] % METER_ROWS,
                            CTRL_DATA_BITS'(fixed),
                            METER_ROW_W / 32
                            ));
      end
    end
  end

  // the planning model gets the parser, the registers without gateways, a flip and the tables
  rp_plan = new();
  foreach (rp_pentry[i]) pzl_programs_pkg::parser_entry_prog(p, rp_pindex[i], rp_pentry[i]);
  p.push_back(pzl_programs_pkg::reg_item(
              PARSER_BASE + 20'(PREG_CFG), {16'd0, rp_start_la, rp_start_state}));
  p.push_back(pzl_programs_pkg::reg_item(
              GLOBAL_BASE + 20'(REG_CTRL), {24'd0, 4'(rp_first), 2'd0, rp_deep, 1'b0}));
  foreach (rp_dep[k])
  p.push_back(pzl_programs_pkg::reg_item(
              pzl_programs_pkg::stage_addr(k, SREG_DEPENDENCY), 32'(rp_dep[k])));
  for (int k = 0; k < NUM_STAGES; k++) rp_stage_items(p, k, rp_cfg[k][0], 1'b0);
  p.push_back(pzl_programs_pkg::flip_item(all));
  rp_plan_items(p);
  rp_plan_items(rp_tables);

  // stage by stage: gateway constants and entries from the flows that reach each stage
  for (int k = 0; k < NUM_STAGES; k++) rp_plan_stage(k);

  // registers of both banks, the second only for the stages that flip
  for (int k = 0; k < NUM_STAGES; k++) rp_stage_items(rp_main, k, rp_cfg[k][0], 1'b1);
  for (int k = 0; k < NUM_STAGES; k++) begin
    if (rp_variant[k]) begin
      rp_cfg[k][1] = rp_mutate(k, rp_cfg[k][0], 1'b0);
      if (rp_sel[k]) rp_cfg[k][1] = rp_sel_variant(k, rp_cfg[k][1]);
      rp_stage_items(rp_var, k, rp_cfg[k][1], 1'b1);
      rp_variant_entries(k);
    end else begin
      rp_cfg[k][1] = rp_stage_zero();
    end
  end
endfunction

// Entries in the region of a variant bank whose key length differs from the main bank's,
// built for that length. The planning model gets them too, because both banks share the
// entries.
function automatic void rp_variant_entries(int unsigned k);
  rp_stage_t   c;
  rp_prog_t    items;
  int unsigned count;
  bit          earlier[int];
  c = rp_cfg[k][1];
  if (c.tern_len == rp_cfg[k][0].tern_len) return;
  if (c.kind != MATCH_TERNARY && c.kind != MATCH_EXACT_TERNARY) return;
  count   = $urandom_range(10, 4);
  earlier = rp_tern_used[k];
  for (int n = 0; n < count; n++) begin
    int unsigned index;
    rp_prog_t    drawn;
    index = rp_tern_index(k, c);
    drawn.push_back(rp_tern_item(k, c.tern_len > TERN_HALF_BYTES, index, c.tern_len));
    if (rp_keep_draw(n, c, index, drawn)) items = {items, drawn};
  end
  if (rp_fill < 100) rp_mark_used(k, earlier, items);
  foreach (items[i]) rp_tables.push_back(items[i]);
  rp_plan_items(items);
endfunction

// the flows of the planning model that reach each planned goal, and the goals none reaches
function automatic void rp_plan_goals(ref string missing[$]);
  tm_out_t e;
  digest_rec_t d;
  string names[$];
  foreach (rp_goal_flows[g]) rp_goal_flows[g].delete();
  foreach (rp_flows[i]) begin
    bit reached[RP_GOALS];
    foreach (reached[g]) reached[g] = 1'b0;
    rp_plan.packet(rp_flows[i].h, e, d);
    for (int k = 0; k < NUM_STAGES; k++) begin
      rp_results(rp_plan.last_match(k), rp_cfg[k][0], names);
      foreach (names[n]) begin
        foreach (RP_MUST_COVER[g]) begin
          if (names[n] == RP_MUST_COVER[g] && !reached[g]) begin
            reached[g] = 1'b1;
            rp_goal_flows[g].push_back(i);
          end
        end
      end
    end
  end
  missing.delete();
  foreach (RP_MUST_COVER[g]) if (rp_goal_flows[g].size() == 0) missing.push_back(RP_MUST_COVER[g]);
endfunction

// loading through the control port

task automatic rp_exact_insert(input int unsigned k, input exact_entry_t e, output bit placed);
  /*verilator no_inline_task*/
  int way;
  int row;
  int entry;
  tb.u_drv.exact_insert(k, e, placed);
  if (!placed) return;
  rp_resident[k].push_back(e.key);

  // the stash of the other bank gets the entry too, so a flip keeps the key
  tb.u_drv.exact_find(k, e.key, way, row, entry);
  if (way == 2) begin
    int unsigned bank;
    int unsigned index;
    bank  = row / STASH_ENTRIES;
    index = row % STASH_ENTRIES;
    if (rp_bank_prog[k][1-bank])
      tb.u_drv.stash_write(k, 1 - bank, index, tb.u_drv.stash_get(k, bank, index));
  end
endtask

task automatic rp_load();
  /*verilator no_inline_task*/
  bit placed;
  foreach (rp_pentry[i]) tb.u_drv.parser_write(rp_pindex[i], rp_pentry[i]);
  tb.u_drv.wr(PARSER_BASE + 20'(PREG_CFG), {16'd0, rp_start_la, rp_start_state});
  tb.u_drv.run_program(rp_pre);
  tb.u_drv.run_program(rp_main);
  tb.u_drv.flip(12'hFFF);
  for (int k = 0; k < NUM_STAGES; k++) begin
    bit active;
    active = tb.u_drv.bank_active(k);
    rp_bank_cfg[k][active] = rp_cfg[k][0];
    rp_bank_cfg[k][!active] = rp_cfg[k][1];
    rp_bank_prog[k][active] = 1'b1;
    rp_bank_prog[k][!active] = rp_variant[k];
  end
  tb.u_drv.run_program(rp_var);
  tb.u_drv.run_program(rp_tables);
  tb.u_drv.run_program(rp_sel_items);
  rp_unplaced = 0;
  for (int k = 0; k < NUM_STAGES; k++) begin
    for (int i = 0; i < rp_exact_plan[k].size(); i++) begin
      rp_exact_insert(k, rp_exact_plan[k][i], placed);
      if (!placed) rp_unplaced++;
    end
  end
  tb.u_drv.wait_cmd_idle();
endtask

// settings that change only while the pipeline is idle
task automatic rp_idle_settings(input bit first_time);
  /*verilator no_inline_task*/
  int unsigned latency;
  tb.u_drv.set_ctrl(1'b0, tb.u_sb.model.deep_mode(), tb.u_sb.model.first_table());
  tb.u_drv.wait_cmd_idle();
  tb.u_drv.wait_idle();
  if (!first_time) begin
    foreach (rp_dep[k]) rp_dep[k] = 2'($urandom_range(3, 0));
    rp_sel_deps();
    rp_deep = !rp_deep;
    if (rp_chance(50)) rp_first = rp_chance(70) ? 0 : $urandom_range(3, 1);
    // a new limiter and a few emit entries, with nothing in flight
    tb.u_drv.wr(DIGEST_BASE + 20'(GREG_RATE), 32'($urandom_range(70000, 300)));
    tb.u_drv.wr(DIGEST_BASE + 20'(GREG_BURST), 32'($urandom_range(16, 1)));
    repeat (4) begin
      tb.u_drv.wr(DEPARSER_BASE + 20'(DREG_EMIT) + 20'(4 * $urandom_range(EMIT_ENTRIES - 1, 0)), {
                  1'b1, 15'd0, 8'(rp_any_operand()), 8'(rp_any_dst())});
    end
  end
  foreach (rp_dep[k]) begin
    tb.u_drv.wr(tb.u_drv.stage_addr(k, SREG_DEPENDENCY), 32'(rp_dep[k]));
    tb.u_drv.rd_model(tb.u_drv.stage_addr(k, SREG_DEPENDENCY));
  end
  tb.u_drv.set_ctrl(1'b0, rp_deep, 4'(rp_first));
  tb.u_drv.set_ctrl(1'b1, rp_deep, 4'(rp_first));
  latency = tb.u_sb.model.program_latency();
  begin
    bit [1:0] deps[NUM_STAGES];
    foreach (deps[k]) deps[k] = rp_dep[k];
    expect_that(latency == u_mprog.formula_latency(deps, rp_deep), $sformatf(
                "model latency %0d, formula %0d", latency, u_mprog.formula_latency(deps, rp_deep)));
  end
  tb.u_sb.new_program(latency);
  $display("test: program settings deep %0d first table %0d latency %0d", rp_deep, rp_first,
           latency);
endtask

// control operations under traffic

function automatic int rp_stage_where(int unsigned what);
  int unsigned list[$];
  for (int k = 0; k < NUM_STAGES; k++) begin
    bit active;
    active = tb.u_drv.bank_active(k);
    case (what)
      0:
      if (rp_bank_prog[k][active] && (rp_cfg[k][0].kind == MATCH_EXACT ||
                                          rp_cfg[k][0].kind == MATCH_EXACT_TERNARY))
        list.push_back(k);
      1:
      if (rp_cfg[k][0].kind == MATCH_TERNARY || rp_cfg[k][0].kind == MATCH_EXACT_TERNARY)
        list.push_back(k);
      2: if (rp_sel[k]) list.push_back(k);
      default: list.push_back(k);
    endcase
  end
  if (list.size() == 0) return -1;
  return rp_pick(list);
endfunction

task automatic rp_read(input int unsigned k, input table_e tbl, input int unsigned addr,
                       input int unsigned words, input bit clear, input string kind);
  /*verilator no_inline_task*/
  logic [CTRL_DATA_BITS-1:0] data;
  tb.u_drv.table_read(k, tbl, 16'(addr), words, clear, data);
  rp_count(kind);
endtask

task automatic rp_write(input int unsigned k, input table_e tbl, input int unsigned addr,
                        input logic [CTRL_DATA_BITS-1:0] data, input int unsigned words,
                        input string kind);
  /*verilator no_inline_task*/
  tb.u_drv.table_write(k, tbl, 16'(addr), data, words);
  rp_count(kind);
endtask

task automatic rp_op_exact();
  /*verilator no_inline_task*/
  int k;
  int way;
  int row;
  int entry;
  bit done;
  k = rp_stage_where(0);
  if (k < 0) return;
  case ($urandom_range(
      10, 0
  ))
    0, 1, 2: begin
      exact_entry_t e;
      bit placed;
      if (rp_exact_reserve[k].size() != 0) e = rp_exact_reserve[k].pop_front();
      else e = rp_exact_entry(k, {$urandom, $urandom, $urandom, $urandom});
      tb.u_drv.exact_find(k, e.key, way, row, entry);
      if (way >= 0) return;
      rp_exact_insert(k, e, placed);
      rp_count(placed ? "exact insert" : "exact insert refused");
    end
    3: begin
      if (rp_resident[k].size() == 0) return;
      begin
        int unsigned i;
        bit [EXACT_KEY_W-1:0] key;
        i   = $urandom_range(rp_resident[k].size() - 1, 0);
        key = rp_resident[k][i];
        tb.u_drv.exact_remove(k, key, done);
        if (done) begin
          rp_resident[k].delete(i);
          rp_exact_reserve[k].push_back(rp_exact_entry(k, key));
          rp_count("exact remove");
        end
      end
    end
    4, 5, 6: begin
      if (rp_resident[k].size() == 0) return;
      tb.u_drv.exact_move(k, rp_resident[k][$urandom_range(rp_resident[k].size()-1, 0)], done);
      if (done) rp_count("cuckoo move");
    end
    9: begin
      // a key straight into the stash of both banks
      exact_entry_t e;
      int unsigned  index;
      if (rp_exact_reserve[k].size() == 0) return;
      e = rp_exact_reserve[k].pop_front();
      tb.u_drv.exact_find(k, e.key, way, row, entry);
      if (way >= 0) return;
      index = $urandom_range(STASH_ENTRIES - 1, 0);
      for (int b = 0; b < 2; b++) begin
        if (rp_bank_prog[k][b]) begin
          tb.u_drv.stash_write(k, b, index, e);
          rp_count("stash write");
        end
      end
      rp_resident[k].push_back(e.key);
      rp_read(k, TBL_STASH, tb.u_drv.bank_active(k) * STASH_ENTRIES + index, EXACT_ENTRY_W / 32,
              1'b0, "stash read");
    end
    7, 8: begin
      int unsigned addr;
      if (rp_resident[k].size() != 0 && rp_chance(70)) begin
        tb.u_drv.exact_find(k, rp_resident[k][$urandom_range(rp_resident[k].size()-1, 0)], way, row,
                            entry);
        if (way == 2) begin
          rp_read(k, TBL_STASH, row, EXACT_ENTRY_W / 32, 1'b0, "stash read");
          return;
        end
        if (way < 0) return;
        addr = (way << EXACT_ROW_W) | row;
      end else begin
        addr = $urandom_range(EXACT_TABLE_ADDRS - 1, 0);
      end
      rp_read(k, TBL_EXACT, addr, 10, 1'b0, "exact read");
    end
    default: begin
      // after a read-and-clear the keys of the row are gone, and software forgets them
      int unsigned addr;
      if (rp_chance(50)) begin
        addr = $urandom_range(STASH_ADDRS - 1, 0);
        rp_read(k, TBL_STASH, addr, EXACT_ENTRY_W / 32, 1'b1, "stash read-and-clear");
        tb.u_drv.stash_forget(k, addr / STASH_ENTRIES, addr % STASH_ENTRIES);
      end else begin
        addr = $urandom_range(EXACT_TABLE_ADDRS - 1, 0);
        rp_read(k, TBL_EXACT, addr, 10, 1'b1, "exact read-and-clear");
        tb.u_drv.exact_row_forget(k, addr / EXACT_ROWS, addr % EXACT_ROWS);
      end
    end
  endcase
endtask

task automatic rp_op_tern();
  /*verilator no_inline_task*/
  int k;
  k = rp_stage_where(1);
  if (k < 0) return;
  case ($urandom_range(
      9, 0
  ))
    0, 1, 2, 3, 4: begin
      pzl_programs_pkg::prog_item_t item;
      bit bank;
      int unsigned len;
      bank = 1'($urandom);
      if (!rp_bank_prog[k][bank]) bank = !bank;
      len = rp_bank_cfg[k][bank].tern_len;
      if (len > TERN_HALF_BYTES) begin
        if (rp_chance(85))
          item = rp_tern_item(k, 1'b1, rp_tern_index(k, rp_bank_cfg[k][bank]), len);
        else item = rp_tern_item(k, 1'b0, $urandom_range(TERN_ENTRIES - 1, 0), len);
      end else begin
        item = rp_tern_item(k, 1'b0, rp_tern_index(k, rp_bank_cfg[k][bank]), len);
      end
      rp_write(k, item.tbl, item.cmd_addr, item.cmd_data, item.words,
               (item.tbl == TBL_TCAM_PAIR) ? "ternary pair commit" : "ternary commit");
    end
    5, 6: begin
      int unsigned used[$];
      bit marks[int];
      marks = rp_tern_used[k];
      foreach (marks[i]) used.push_back(i);
      rp_read(k, TBL_TCAM, (used.size() != 0) ? rp_pick(used) : $urandom_range(255, 0), 12, 1'b0,
              "ternary read");
    end
    7, 8:
    rp_read(k, TBL_TCAM_PAIR, $urandom_range(TERN_PAIRS - 1, 0), 22, 1'b0, "ternary pair read");
    default: begin
      if (rp_chance(50))
        rp_read(k, TBL_TCAM, $urandom_range(TERN_ENTRIES - 1, 0), 12, 1'b1,
                "ternary read-and-clear");
      else
        rp_read(k, TBL_TCAM_PAIR, $urandom_range(TERN_PAIRS - 1, 0), 22, 1'b1,
                "ternary pair read-and-clear");
    end
  endcase
endtask

task automatic rp_op_action();
  /*verilator no_inline_task*/
  int unsigned k;
  int unsigned row;
  k   = $urandom_range(NUM_STAGES - 1, 0);
  row = rp_chance(80) ? rp_pick(rp_ad_rows[k]) : $urandom_range(AD_ROWS - 1, 0);
  case ($urandom_range(
      9, 0
  ))
    0, 1, 2:
    rp_write(k, TBL_ACTION_DATA, row, CTRL_DATA_BITS'(rp_ad_row(k)), AD_W / 32,
             "action data write");
    3, 4: rp_read(k, TBL_ACTION_DATA, row, AD_W / 32, 1'b0, "action data read");
    5: rp_read(k, TBL_ACTION_DATA, row, AD_W / 32, 1'b1, "action data read-and-clear");
    6, 7: begin
      vliw_slot_t slots[NUM_CONT];
      logic [CTRL_DATA_BITS-1:0] data;
      int unsigned chunk;
      int unsigned action;
      rp_instr(slots);
      chunk = $urandom_range(VLIW_CHUNKS - 1, 0);
      action = rp_chance(85) ? $urandom_range(RP_ACTIONS - 1, 0) :
          $urandom_range(NUM_ACTIONS - 1, 0);
      data = '0;
      for (int i = 0; i < VLIW_CHUNK_SLOTS; i++) begin
        int unsigned dst = VLIW_CHUNK_SLOTS * chunk + i;
        if (rp_chance(30)) data[VLIW_SLOT_W*i+:VLIW_SLOT_W] = rp_slot(dst);
        if (int'(dst) == rp_desc_cont(k) && rp_chance(85))
          data[VLIW_SLOT_W*i+:VLIW_SLOT_W] = rp_desc_slot(k);
      end
      rp_write(k, TBL_INSTR, action * 16 + chunk, data, VLIW_CHUNK_W / 32, "instruction write");
    end
    8:
    rp_read(k, TBL_INSTR, $urandom_range(RP_ACTIONS - 1, 0) * 16 + $urandom_range(VLIW_CHUNKS - 1, 0
            ), VLIW_CHUNK_W / 32, 1'b0, "instruction read");
    default:
    rp_read(k, TBL_INSTR, $urandom_range(RP_ACTIONS - 1, 0) * 16 + $urandom_range(VLIW_CHUNKS - 1, 0
            ), VLIW_CHUNK_W / 32, 1'b1, "instruction read-and-clear");
  endcase
endtask

task automatic rp_op_state();
  /*verilator no_inline_task*/
  int unsigned k;
  int unsigned n;
  int unsigned s;
  int unsigned shape;
  int unsigned pick;
  k = $urandom_range(NUM_STAGES - 1, 0);
  n = rp_chance(90) ? rp_pick(rp_res[k]) : $urandom_range((1 << RES_IDX_W) - 1, 0);
  s = $urandom_range(NUM_SALU - 1, 0);
  shape = $urandom_range(1, 0);
  pick = $urandom_range(11, 0);
  case (pick)
    0, 1, 2, 3: begin
      int unsigned row;
      table_e tbl;
      tbl = s ? TBL_SALU1 : TBL_SALU0;
      row = rp_unit_row(n, rp_shape_w[k][s][shape], rp_shape_p[k][s][shape]);
      case (pick)
        0: rp_write(k, tbl, row, CTRL_DATA_BITS'(rp_row128()), 4, "salu write");
        1, 2: rp_read(k, tbl, row, 4, 1'b0, "salu read");
        default: rp_read(k, tbl, row, 4, 1'b1, "salu read-and-clear");
      endcase
    end
    4, 5, 6: begin
      case (pick)
        4:
        rp_write(k, TBL_COUNTER, n % COUNTER_ROWS, CTRL_DATA_BITS'(rp_counter_row()), 4,
                 "counter write");
        5: rp_read(k, TBL_COUNTER, n % COUNTER_ROWS, 4, 1'b0, "counter read");
        default: rp_read(k, TBL_COUNTER, n % COUNTER_ROWS, 4, 1'b1, "counter read-and-clear");
      endcase
    end
    7, 8, 9: begin
      case (pick)
        7:
        rp_write(k, TBL_METER, n % METER_ROWS, CTRL_DATA_BITS'(rp_profile()), METER_ROW_W / 32,
                 "meter write");
        8: rp_read(k, TBL_METER, n % METER_ROWS, METER_ROW_W / 32, 1'b0, "meter read");
        default:
        rp_read(k, TBL_METER, n % METER_ROWS, METER_ROW_W / 32, 1'b1, "meter read-and-clear");
      endcase
    end
    default: begin
      // addresses past the end of a table answer unclaimed
      case ($urandom_range(
          3, 0
      ))
        0: rp_read(k, TBL_ACTION_DATA, AD_ROWS + $urandom_range(100, 0), 8, 1'b0, "unclaimed read");
        1: rp_read(k, TBL_METER, METER_ROWS + $urandom_range(100, 0), 8, 1'b0, "unclaimed read");
        2:
        rp_read(k, TBL_INSTR, $urandom_range(NUM_ACTIONS - 1, 0) * 16 + 14 + $urandom_range(1, 0),
                20, 1'b0, "unclaimed read");
        default:
        rp_read(k, TBL_TCAM_PAIR, TERN_PAIRS + $urandom_range(100, 0), 22, 1'b0, "unclaimed read");
      endcase
    end
  endcase
endtask

// a member down or back up through LIVE under traffic, bucket rows rewritten way 0 first,
// and both read back
task automatic rp_op_select();
  /*verilator no_inline_task*/
  int k;
  int unsigned row;
  k = rp_stage_where(2);
  if (k < 0) return;
  if (rp_sel_rows[k].size() != 0 && rp_chance(85)) row = rp_pick(rp_sel_rows[k]);
  else row = $urandom_range(EXACT_ROWS - 1, rp_sel_twin[k] ? EXACT_ROWS / 2 : 0);
  case ($urandom_range(
      9, 0
  ))
    0, 1, 2, 3: begin
      bit [8:0] index;
      int unsigned word;
      logic [31:0] value;
      index = (rp_sel_members[k].size() != 0 && rp_chance(85)) ?
          rp_sel_members[k][$urandom_range(rp_sel_members[k].size()-1, 0)] : 9'($urandom);
      word = index / 32;
      value = rp_live[k][word] ^ (32'h1 << (index % 32));
      tb.u_drv.live_write(k, word, value);
      rp_live[k][word] = value;
      rp_count("live write");
      if (rp_chance(30)) begin
        tb.u_drv.rd_model(tb.u_drv.stage_addr(k, SREG_LIVE + 12'(4 * word)));
        rp_count("live read");
      end
    end
    4, 5, 6: begin
      rp_write(k, TBL_EXACT, row, CTRL_DATA_BITS'(rp_bucket_row(k)), 10, "bucket row write");
      rp_write(k, TBL_EXACT, (1 << EXACT_ROW_W) | row, CTRL_DATA_BITS'(rp_bucket_row(k)), 10,
               "bucket row write");
    end
    7, 8:
    rp_read(k, TBL_EXACT, ($urandom_range(1, 0) << EXACT_ROW_W) | row, 10, 1'b0, "bucket row read");
    default: begin
      tb.u_drv.rd_model(tb.u_drv.stage_addr(
                        k, SREG_LIVE + 12'(4 * $urandom_range(LIVE_WORDS - 1, 0))));
      rp_count("live read");
    end
  endcase
endtask

// a flip of some stages, and the new shadow of each written at once behind it
task automatic rp_op_flip();
  /*verilator no_inline_task*/
  bit [NUM_STAGES-1:0] mask;
  int unsigned list[$];
  int unsigned saved_gap;
  mask = '0;
  for (int k = 0; k < NUM_STAGES; k++) begin
    if (rp_flip_back[k]) begin
      mask[k] = 1'b1;
      rp_flip_back[k] = 1'b0;
    end else if (rp_variant[k] && rp_chance(50)) begin
      mask[k] = 1'b1;
    end
  end
  // a stage whose other bank is empty is switched off for a while
  if (rp_chance(15)) begin
    int unsigned k = $urandom_range(NUM_STAGES - 1, 0);
    if (!rp_variant[k] && !mask[k]) begin
      mask[k] = 1'b1;
      rp_flip_back[k] = 1'b1;
    end
  end
  if (mask == '0) mask[$urandom_range(NUM_STAGES-1, 0)] = 1'b1;
  // Headers wait at the port from the flip's response on, so that the clock of its slot is
  // one that a header wants.
  saved_gap = tb.u_src.gap_pct;
  if (rp_traffic_on) tb.u_src.gap_pct = 0;
  tb.u_drv.flip(mask, 1'b0);
  repeat (2) @(posedge tb.clk);
  tb.u_src.gap_pct = saved_gap;
  rp_count("flip");
  for (int k = 0; k < NUM_STAGES; k++) if (mask[k]) list.push_back(k);
  foreach (list[i]) begin
    int unsigned k = list[i];
    bit shadow;
    rp_stage_t c;
    rp_prog_t old_items;
    rp_prog_t new_items;
    int unsigned changed[$];
    shadow = !tb.u_drv.bank_active(k);
    if (!rp_bank_prog[k][shadow]) continue;
    c = rp_mutate(k, rp_bank_cfg[k][shadow], 1'b1);
    rp_shadow_items(old_items, k, rp_bank_cfg[k][shadow]);
    rp_shadow_items(new_items, k, c);
    rp_bank_cfg[k][shadow] = c;
    foreach (new_items[n]) if (new_items[n].data != old_items[n].data) changed.push_back(n);
    if (changed.size() == 0) changed.push_back(0);
    // the first write is held until the flip completes, then read back from the shadow
    foreach (changed[n]) begin
      tb.u_drv.stage_write(k, new_items[changed[n]].addr[11:0], new_items[changed[n]].data);
      rp_count("shadow write");
      if (n == 0) tb.u_drv.rd_model(new_items[changed[n]].addr);
    end
  end
  tb.u_drv.wait_cmd_idle();
  foreach (list[i]) tb.u_drv.rd_model(tb.u_drv.stage_addr(list[i], SREG_STATUS));
endtask

function automatic void rp_shadow_items(ref rp_prog_t p, input int unsigned k, input rp_stage_t c);
  rp_reg(p, k, SREG_NEXT_TABLE, {24'd0, c.miss_next, c.hit_next}, 1'b1);
  rp_reg(p, k, SREG_MISS_ACTION, {12'd0, c.miss_ad, 3'd0, c.miss_action}, 1'b1);
  rp_reg(p, k, SREG_MISS_RESOURCE, 32'(c.miss_res), 1'b1);
  rp_reg(p, k, SREG_GW_TABLE, c.gw.table_bits, 1'b1);
  rp_reg(p, k, SREG_TABLE_CTRL, {28'd0, c.kind, c.enable}, 1'b1);
  rp_reg(p, k, SREG_SELECT, {11'd0, c.sel_window, 7'd0, c.sel_crc, c.sel_desc}, 1'b1);
  rp_reg(p, k, SREG_TERN_KEY, 32'(c.tern_len), 1'b1);
  rp_reg(p, k, SREG_TERN_RANGE, {16'd0, c.tern_count, c.tern_first}, 1'b1);
  for (int m = 0; m < NUM_ACTIONS / 4; m++)
  rp_reg(p, k, SREG_ACTION_MAP + 12'(4 * m), rp_map_word(c, m), 1'b1);
  for (int s = 0; s < NUM_SALU; s++)
  for (int j = 0; j < SALU_INSTRS; j++) rp_salu_items(p, k, s, j, c.salu[s][j], 1'b1);
endfunction

task automatic rp_ctrl_op();
  /*verilator no_inline_task*/
  int unsigned pick;
  longint accepted_before;
  bit in_flight;
  accepted_before = tb.u_src.accepted;
  in_flight = tb.u_sb.exp_q.size() != 0;
  rp_ctrl_total++;
  pick = $urandom_range(99, 0);
  if (pick < 24) rp_op_exact();
  else if (pick < 42) rp_op_tern();
  else if (pick < 58) rp_op_action();
  else if (pick < 82) rp_op_state();
  else if (pick < 92) rp_op_select();
  else rp_op_flip();
  // the operation met packets when some were in flight or entered while it ran
  if (in_flight || tb.u_src.accepted > accepted_before || tb.u_sb.exp_q.size() != 0) rp_raced++;
endtask

// traffic, control and backpressure together
task automatic rp_traffic(input int unsigned packets);
  /*verilator no_inline_task*/
  bit feeding;
  feeding = 1'b1;
  rp_traffic_on = 1'b1;
  fork
    begin
      // bursts back to back, and sparse stretches in which the control port does most
      int unsigned gaps[6] = '{0, 0, 50, 90, 95, 98};
      for (int unsigned i = 0; i < packets; i++) begin
        if (i % 64 == 0) tb.u_src.gap_pct = gaps[$urandom_range(5, 0)];
        while (tb.u_src.send_q.size() >= RP_BACKLOG) @(posedge tb.clk);
        send(rp_packet());
      end
      tb.u_src.wait_empty();
      feeding = 1'b0;
    end
    begin
      while (feeding) begin
        rp_ctrl_op();
        repeat ($urandom_range(40, 0)) @(posedge tb.clk);
      end
    end
    begin
      while (feeding) begin
        case ($urandom_range(
            6, 0
        ))
          0: begin
            tb.u_tm.credit_pct = 8;
            tb.u_tm.hold_max   = 600;
          end
          1: tb.u_tm.grant_enable = 1'b0;
          2: tb.u_sink.ready_pct = 3;
          3: tb.u_sink.ready_pct = 0;
          4: begin
            tb.u_tm.credit_pct  = 30;
            tb.u_sink.ready_pct = 20;
          end
          default: ;
        endcase
        tb.u_axil.max_delay = $urandom_range(3, 0);
        tb.u_axil.ready_pct = $urandom_range(100, 50);
        repeat ($urandom_range(1500, 200)) @(posedge tb.clk);
        tb.u_tm.credit_pct = 100;
        tb.u_tm.hold_max = 16;
        tb.u_tm.grant_enable = 1'b1;
        tb.u_sink.ready_pct = 100;
        repeat ($urandom_range(1000, 100)) @(posedge tb.clk);
      end
    end
  join
  rp_traffic_on = 1'b0;
  tb.u_src.gap_pct = 0;
  tb.u_axil.max_delay = 0;
  tb.u_axil.ready_pct = 100;
  drain();
endtask

// a few entries of every table kind read back at rest
task automatic rp_sweep();
  /*verilator no_inline_task*/
  for (int k = 0; k < NUM_STAGES; k++) begin
    int way;
    int row;
    int entry;
    bit marks[int];
    int unsigned used[$];
    if (rp_resident[k].size() != 0) begin
      tb.u_drv.exact_find(k, rp_resident[k][$urandom_range(rp_resident[k].size()-1, 0)], way, row,
                          entry);
      if (way == 2) rp_read(k, TBL_STASH, row, EXACT_ENTRY_W / 32, 1'b0, "final stash read");
      else if (way >= 0)
        rp_read(k, TBL_EXACT, (way << EXACT_ROW_W) | row, 10, 1'b0, "final exact read");
    end
    marks = rp_tern_used[k];
    foreach (marks[i]) used.push_back(i);
    if (used.size() != 0) begin
      int unsigned index = rp_pick(used);
      if (rp_chained(k)) rp_read(k, TBL_TCAM_PAIR, index / 2, 22, 1'b0, "final ternary pair read");
      else rp_read(k, TBL_TCAM, index, 12, 1'b0, "final ternary read");
    end
    rp_read(k, TBL_ACTION_DATA, rp_pick(rp_ad_rows[k]), AD_W / 32, 1'b0, "final action data read");
    // a bucket row and the LIVE words that hold members
    if (rp_sel[k] && rp_sel_rows[k].size() != 0) begin
      bit word_read[int];
      rp_read(k, TBL_EXACT, rp_pick(rp_sel_rows[k]), 10, 1'b0, "final bucket row read");
      foreach (rp_sel_members[k][i]) begin
        int unsigned n = rp_sel_members[k][i] / 32;
        if (!word_read.exists(n)) tb.u_drv.rd_model(tb.u_drv.stage_addr(k, SREG_LIVE + 12'(4 * n)));
        word_read[n] = 1'b1;
      end
    end
  end
endtask

// what the model did with each packet, in the stages that ran
always @(negedge tb.clk) begin
  if (rp_cov_on) tb.u_sb.keep_results = 1'b1;
  else if (rp_cov_kept) begin
    tb.u_sb.keep_results = 1'b0;
    tb.u_sb.result_q.delete();
  end
  rp_cov_kept = rp_cov_on;
  while (rp_cov_on && tb.u_sb.result_q.size() != 0) begin
    string names[$];
    pkt_result_t p;
    p = tb.u_sb.result_q.pop_front();
    rp_cov_pkts = tb.u_sb.pkts_in;
    for (int k = 0; k < NUM_STAGES; k++) begin
      match_res_t r;
      rp_stage_t  c;
      r = p.result[k];
      c = rp_bank_cfg[k][p.bank[k]];
      rp_results(r, c, names);
      foreach (names[i]) rp_cover(names[i]);
      // ternary lookups of a bank whose key length the other bank does not share
      if (r.ran && rp_bank_prog[k][0] && rp_bank_prog[k][1] &&
          rp_bank_cfg[k][0].tern_len != rp_bank_cfg[k][1].tern_len &&
          (c.kind == MATCH_TERNARY || (c.kind == MATCH_EXACT_TERNARY && !r.exact_hit)))
        rp_cover(
            r.tern_hit ? "ternary hit beside another key length" :
                     "ternary miss beside another key length");
      if (r.exact_hit && rp_sel_twin[k]) rp_cover("exact hit in a selector's other bank");
      if (r.ran) rp_stage_runs[k]++;
    end
  end
end

task automatic test_random_program();
  /*verilator no_inline_task*/
  int unsigned reads;
  int unsigned packets;
  longint start_cycle;
  longint axi_writes;
  string ops;
  string missing[$];
  packets = 800;
  void'($value$plusargs("rp_packets=%d", packets));
  rp_raced = 0;
  rp_ctrl_total = 0;
  start(256, 100, 16, 0, 100);
  rp_now = {$urandom, 16'($urandom)};
  if (seed % 4 == 3) rp_now = 48'hFFFF_FFFF_FFFF - 48'($urandom_range(200000, 0));

  // a new program until the planning model shows every planned goal reached
  rp_draws = 0;
  do begin
    rp_make_program();
    rp_plan_goals(missing);
    rp_draws++;
  end while (missing.size() != 0 && rp_draws < RP_DRAWS);
  foreach (missing[i])
    expect_that(1'b0, $sformatf(
                "no program of %0d drawn reaches in planning: %s", rp_draws, missing[i]));
  ops = "";
  foreach (RP_MUST_COVER[g])
    ops = {ops, $sformatf(" %s %0d,", RP_MUST_COVER[g], rp_goal_flows[g].size())};
  $display("test: program drawn %0d times, first table %0d with the gateway, flows per goal:%s",
           rp_draws, rp_gate_stage, ops);
  $display("test: parse graph of %0d header types, %0d parser entries, %0d containers parsed",
           rp_types, rp_pentry.size(), rp_parsed.size());
  for (int k = 0; k < NUM_STAGES; k++) begin
    $display(
        "test: stage %0d enable %0d kind %0d key %0d tern %0d region %0d+%0d gateway %0d next %0d/%0d dependency %0d variant %0d (kind %0d tern %0d region %0d+%0d), %0d exact entries, %0d reserved, %0d ternary keys",
        k, rp_cfg[k][0].enable, rp_cfg[k][0].kind, rp_cfg[k][0].key_len, rp_cfg[k][0].tern_len,
        rp_cfg[k][0].tern_first, rp_cfg[k][0].tern_count, rp_cfg[k][0].gw.enable,
        rp_cfg[k][0].hit_next, rp_cfg[k][0].miss_next, rp_dep[k], rp_variant[k], rp_cfg[k][1].kind,
        rp_cfg[k][1].tern_len, rp_cfg[k][1].tern_first, rp_cfg[k][1].tern_count,
        rp_exact_plan[k].size(), rp_exact_reserve[k].size(), rp_tkeys[k].size());
    if (rp_sel[k])
      $display(
          "test: stage %0d selector descriptor in %0d from stage %0d field %0d, crc %0d window %0d, groups %p, exact bank %0d, %0d bucket rows, members %p",
          k,
          rp_cfg[k][0].sel_desc,
          rp_sel_writer[k],
          (rp_sel_writer[k] >= 0) ? rp_desc_field[rp_sel_writer[k]] : -1,
          rp_cfg[k][0].sel_crc,
          rp_cfg[k][0].sel_window,
          rp_sel_groups[k],
          rp_sel_twin[k],
          rp_sel_rows[k].size(),
          rp_sel_members[k]
      );
  end
  start_cycle = tb.cycle;
  axi_writes  = tb.u_axil.writes;
  tb.u_drv.wait_idle();
  rp_load();
  $display("test: program loaded in %0d clocks by %0d register writes, %0d entries not placed",
           tb.cycle - start_cycle, tb.u_axil.writes - axi_writes, rp_unplaced);
  rp_cov.delete();
  foreach (rp_stage_runs[k]) rp_stage_runs[k] = 0;
  rp_cov_pkts = tb.u_sb.pkts_in;
  rp_cov_on   = 1'b1;
  for (int phase = 0; phase < RP_PHASES; phase++) begin
    rp_idle_settings(phase == 0);
    start_cycle = tb.cycle;
    rp_traffic(packets);
    $display("test: phase %0d took %0d clocks", phase, tb.cycle - start_cycle);
  end

  // every stateful row against the model, then the touched ones through the control port
  tb.u_drv.set_ctrl(1'b0, rp_deep, 4'(rp_first));
  tb.u_drv.wait_cmd_idle();
  tb.u_drv.wait_idle();
  u_sprog.compare_arrays();
  expect_that(u_sprog.compare_rows == u_sprog.all_rows(), $sformatf(
              "%0d stateful rows compared", u_sprog.compare_rows));
  expect_that(u_sprog.compare_bad == 0, $sformatf(
              "%0d stateful rows differ from the model", u_sprog.compare_bad));
  expect_that(u_sprog.compare_nonzero > 0, "no stateful row holds state");
  rp_sweep();
  start_cycle = tb.cycle;
  u_sprog.read_touched(reads);
  expect_that(reads > 0, "the model marks no row as touched");
  $display("test: touched rows read in %0d clocks", tb.cycle - start_cycle);
  check_counters();

  // the stimulus reached what it aims at
  for (int op = 1; op < 16; op++)
    expect_that(rp_vliw_ops[op] > 0, $sformatf("VLIW operation %0d never programmed", op));
  expect_that(rp_raced * 10 >= rp_ctrl_total * 7, $sformatf(
              "only %0d of %0d control operations met traffic", rp_raced, rp_ctrl_total));
  expect_that(tb.u_sb.flip_offers > 0,
              "no flip met a header offered in the clock after its response");
  rp_cov_on = 1'b0;
  ops = "";
  foreach (rp_cov[what]) ops = {ops, $sformatf(" %s %0d,", what, rp_cov[what])};
  $display("test: stage results:%s", ops);
  ops = "";
  foreach (rp_stage_runs[k]) ops = {ops, $sformatf(" %0d", rp_stage_runs[k])};
  $display("test: table runs per stage:%s", ops);
  rp_sel_report();
  foreach (RP_MUST_COVER[i])
    expect_that(rp_cov.exists(RP_MUST_COVER[i]), $sformatf("no packet reached: %s", RP_MUST_COVER[i]
                ));
  ops = "";
  foreach (rp_ops[kind]) ops = {ops, $sformatf(" %s %0d,", kind, rp_ops[kind])};
  $display("test: control operations:%s", ops);
  $display(
      "test: random_program summary: packets %0d compared %0d, control operations %0d (%0d met traffic), checks %0d, mismatches %0d",
      sent, tb.u_sb.compared, rp_ctrl_total, rp_raced,
      test_checks + tb.u_drv.check_count() + tb.u_sb.compared + u_sprog.compare_rows,
      tb.u_sb.errors() + tb.u_drv.error_count() + test_errors + u_sprog.compare_bad);
  finish(RP_PHASES * packets);
endtask

// selector lookups of the model since the last reset, by stage and choice
function automatic void rp_sel_report();
  longint unsigned lookups;
  lookups = 0;
  foreach (rp_sel[k]) begin
    if (!rp_sel[k]) continue;
    $display(
        "test: stage %0d selector: primary %0d, backup %0d, fallback %0d, miss %0d, of them %0d without a descriptor",
        k, tb.u_sb.model.sel_count(k, SEL_PRIMARY), tb.u_sb.model.sel_count(k, SEL_BACKUP),
        tb.u_sb.model.sel_count(k, SEL_FALLBACK), tb.u_sb.model.sel_count(k, SEL_MISS),
        tb.u_sb.model.sel_no_desc(k));
    for (int c = 0; c < 4; c++) lookups += tb.u_sb.model.sel_count(k, sel_choice_e'(c));
  end
  expect_that(lookups > 0, "no selector lookup ran");
endfunction

task automatic dispatch_random(input string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "random_program": test_random_program();
    default: found = 1'b0;
  endcase
endtask
