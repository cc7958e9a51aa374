localparam int unsigned SEL_FEED_DEPTH = 4;
localparam int unsigned SEL_SETTLE_LIMIT = 20000;
localparam int unsigned SEL_MISS_CODE = 16'hFFFF;

typedef enum int {
  SEL_OP_ROW,
  SEL_OP_LIVE,
  SEL_OP_FENCE
} sel_op_kind_e;

typedef struct {
  sel_op_kind_e kind;
  int unsigned  t;
  int unsigned  way;
  int unsigned  row;
  int unsigned  word;
  sel_bucket_t  buckets[SEL_BUCKETS_PER_ROW];
  sel_bucket_t  old_buckets[SEL_BUCKETS_PER_ROW];
  bit [31:0]    live;
  bit [31:0]    old_live;
  bit           focus;
} sel_op_t;

typedef struct {
  string name;
  int    expected;
  int    moved;
  int    ops;
  longint clocks;
} sel_step_t;

// flows of the resilience phase and what the test's tables give for each
pkt_desc_t           sel_desc              [$];
int                  sel_route             [$];
bit          [127:0] flow_crc              [$];
int unsigned         sel_group             [$];
int                  sel_now               [$];
int unsigned         sel_erow              [$];
int                  sel_on_row            [int unsigned][$];

// feeder: a shuffled round over every flow, or the flows of one row while it is written
bit                  sel_feeding = 1'b0;
int                  sel_focus             [$];
int unsigned         sel_round             [$];
sel_op_t             sel_ops               [$];
sel_step_t           sel_steps             [$];
longint              sel_plan_errors = 0;
bit                  sel_no_fence = 1'b0;
bit                  sel_way1_first = 1'b0;

// control slots of table 0 at the parser input, by the number of packets ahead of them
typedef struct {
  longint      position;
  int unsigned stage;
  int unsigned addr;
} sel_slot_t;

bit        sel_watch = 1'b0;
longint    sel_packets_in = 0;
sel_slot_t sel_slots          [$];
longint    sel_distance       [2] [4];

always @(posedge tb.clk) begin
  if (!tb.rst_n) begin
    sel_packets_in = 0;
  end else if (tb.u_sb.i_parser_in.slot.kind == SLOT_PKT) begin
    sel_packets_in++;
  end else if (tb.u_sb.i_parser_in.slot.kind == SLOT_CTRL && sel_watch &&
         tb.u_sb.i_parser_in.slot.ctrl.op == OP_WRITE &&
         tb.u_sb.i_parser_in.slot.ctrl.tbl == TBL_EXACT) begin
    sel_slots.push_back('{sel_packets_in, tb.u_sb.i_parser_in.slot.ctrl.stage,
                        tb.u_sb.i_parser_in.slot.ctrl.addr});
  end
end

function automatic void sel_plan_fail(string msg);
  sel_plan_errors++;
  $error("test: plan: %s", msg);
endfunction

function automatic int sel_member(int f);
  return u_selprog.member(sel_route[f], flow_crc[f]);
endfunction

function automatic int unsigned sel_hop(int m);
  return m >> 16;
endfunction

// flows

function automatic int sel_add_flow(int route, int unsigned group_id);
  pkt_desc_t d;
  bit [95:0] id;
  d = u_prog.base_desc();
  d.vlans = 0;
  d.ethertype = 16'h0800;
  d.ip_version = 4'd4;
  d.proto = 8'd17;
  d.ttl = 8'($urandom_range(255, 2));
  d.src_ip = {8'd172, 24'($urandom)};
  d.dst_ip = (route >= 0) ? u_prog.ips[route] : {8'd11, 24'($urandom)};
  d.sport = 16'($urandom_range(65535, 3000));
  d.dport = 16'($urandom_range(65535, 10000));
  d.pkt_len = $urandom_range(1518, 64);
  id = u_flow.flow_id(d.src_ip, d.dst_ip, d.sport, d.dport);
  if (u_flow.flow_of.exists(id)) return -1;
  sel_desc.push_back(d);
  sel_route.push_back(route);
  flow_crc.push_back(u_selprog.flow_hash(d));
  sel_group.push_back(group_id);
  sel_now.push_back(sel_member(sel_desc.size() - 1));
  void'(u_flow.add_flow(id, sel_now[$]));
  return sel_desc.size() - 1;
endfunction

function automatic int sel_route_of(int unsigned group_id);
  int routes[$];
  foreach (u_selprog.route_group[r])
  if (u_selprog.route_group[r] == group_id) routes.push_back(r);
  return routes[$urandom_range(routes.size()-1, 0)];
endfunction

// row of the ECMP table that each flow reads, for the feeder and the plan checks
function automatic void sel_index_rows();
  sel_erow.delete();
  sel_on_row.delete();
  foreach (sel_desc[f]) begin
    int unsigned row = 0;
    if (sel_route[f] >= 0)
      row = u_selprog.bucket_index(
          u_selprog.ECMP, flow_crc[f], u_selprog.route_desc(sel_route[f])
      ) >> SEL_SLOT_W;
    sel_erow.push_back(row);
    if (sel_route[f] >= 0) sel_on_row[row].push_back(f);
  end
endfunction

function automatic void sel_make_flows(bit full);
  int unsigned plan[$];
  int unsigned spread_min = full ? 40 : 24;
  int unsigned per_hop[int unsigned];
  int unsigned tries = 0;
  // flows of each group, the spread group's drawn below
  if (full) plan = '{192, 0, 16, 16, 12, 40, 16};
  else plan = '{72, 0, 8, 16, 8, 12, 6};
  foreach (plan[g]) begin
    for (int unsigned i = 0; i < plan[g]; i++) void'(sel_add_flow(sel_route_of(g), g));
  end
  // enough flows on each next hop of the spread group to reach every port of its LAG
  for (int unsigned h = 0; h < 4; h++) per_hop[u_selprog.SPREAD_FIRST+h] = 0;
  while (tries < 2000) begin
    int f;
    bit short_hop = 1'b0;
    foreach (per_hop[h]) if (per_hop[h] < spread_min) short_hop = 1'b1;
    if (!short_hop) break;
    f = sel_add_flow(sel_route_of(u_selprog.GSpread), u_selprog.GSpread);
    if (f >= 0 && per_hop.exists(sel_hop(sel_now[f]))) per_hop[sel_hop(sel_now[f])]++;
    tries++;
  end
  for (int unsigned i = 0; i < (full ? 16 : 8); i++) void'(sel_add_flow(-1, u_selprog.NUM_GROUPS));
  sel_index_rows();
endfunction

function automatic hdr_in_t sel_packet(int f);
  return u_prog.packet(sel_desc[f]);
endfunction

function automatic int sel_pick();
  if (sel_focus.size() != 0) return sel_focus[$urandom_range(sel_focus.size()-1, 0)];
  if (sel_round.size() == 0) begin
    foreach (sel_desc[f]) sel_round.push_back(f);
    sel_round.shuffle();
  end
  return sel_round.pop_front();
endfunction

task automatic sel_feed();
  /*verilator no_inline_task*/
  while (sel_feeding) begin
    if (tb.u_src.send_q.size() < SEL_FEED_DEPTH) send(sel_packet(sel_pick()));
    else @(posedge tb.clk);
  end
endtask

// plans: operations on the test's tables, applied in order

function automatic sel_op_t sel_row_op(int unsigned t, int unsigned way, int unsigned row,
                                       sel_bucket_t buckets[SEL_BUCKETS_PER_ROW]);
  sel_op_t op;
  op = '{kind: SEL_OP_ROW, default: '0};
  op.t = t;
  op.way = way;
  op.row = row;
  op.buckets = buckets;
  return op;
endfunction

function automatic sel_op_t sel_live_op(int unsigned t, int unsigned word, bit [31:0] value);
  sel_op_t op;
  op = '{kind: SEL_OP_LIVE, default: '0};
  op.t = t;
  op.word = word;
  op.live = value;
  return op;
endfunction

function automatic sel_op_t sel_fence_op();
  sel_op_t op;
  op = '{kind: SEL_OP_FENCE, default: '0};
  return op;
endfunction

function automatic void sel_apply(ref sel_op_t op);
  case (op.kind)
    SEL_OP_ROW: begin
      for (int unsigned s = 0; s < SEL_BUCKETS_PER_ROW; s++) begin
        op.old_buckets[s] = u_selprog.bucket[op.t][op.way][(op.row<<SEL_SLOT_W)|s];
        u_selprog.bucket[op.t][op.way][(op.row<<SEL_SLOT_W)|s] = op.buckets[s];
      end
      u_selprog.row_used[op.t][op.row] = 1'b1;
    end
    SEL_OP_LIVE: begin
      op.old_live = u_selprog.live[op.t][32*op.word+:32];
      u_selprog.live[op.t][32*op.word+:32] = op.live;
    end
    default: ;
  endcase
endfunction

function automatic void sel_undo(sel_op_t op);
  case (op.kind)
    SEL_OP_ROW: begin
      for (int unsigned s = 0; s < SEL_BUCKETS_PER_ROW; s++)
      u_selprog.bucket[op.t][op.way][(op.row<<SEL_SLOT_W)|s] = op.old_buckets[s];
    end
    SEL_OP_LIVE: u_selprog.live[op.t][32*op.word+:32] = op.old_live;
    default: ;
  endcase
endfunction

// liveness words with the bits of these members set or cleared
function automatic void sel_plan_live(int unsigned t, int unsigned members[$], bit value);
  bit [LIVE_BITS-1:0] next = u_selprog.live[t];
  foreach (members[i]) begin
    next[(t==u_selprog.ECMP)?u_selprog.hop_live(members[i]) : members[i]] = value;
  end
  if (value && !sel_no_fence) sel_ops.push_back(sel_fence_op());
  for (int unsigned n = 0; n < LIVE_WORDS; n++) begin
    if (next[32*n+:32] != u_selprog.live[t][32*n+:32])
      sel_ops.push_back(sel_live_op(t, n, next[32*n+:32]));
  end
endfunction

// Rows whose buckets change, way 0 before way 1 of each row (the other way round when the
// test is told to break the rule). With block_rows above 1, the way-0 rows of each block of
// that many rows go first and its way-1 rows follow, so that equal rows keep the staging
// registers.
function automatic void sel_plan_rows(int unsigned t, ref sel_bucket_t next[2][int unsigned],
                                      input bit focus_last = 1'b0,
                                      input int unsigned block_rows = 1);
  int unsigned rows[$];
  bit seen[int unsigned];
  for (int unsigned w = 0; w < 2; w++) begin
    int unsigned i;
    bit more;
    more = next[w].first(i);
    while (more) begin
      if (!seen.exists(i >> SEL_SLOT_W)) begin
        seen[i>>SEL_SLOT_W] = 1'b1;
        rows.push_back(i >> SEL_SLOT_W);
      end
      more = next[w].next(i);
    end
  end
  rows.sort();
  for (int unsigned first = 0; first < rows.size(); first += block_rows) begin
    for (int unsigned k = 0; k < 2; k++) begin
      int unsigned way = sel_way1_first ? 1 - k : k;
      for (int unsigned j = first; j < first + block_rows && j < rows.size(); j++) begin
        sel_bucket_t row_buckets[SEL_BUCKETS_PER_ROW];
        bit changed = 1'b0;
        for (int unsigned s = 0; s < SEL_BUCKETS_PER_ROW; s++) begin
          int unsigned i = (rows[j] << SEL_SLOT_W) | s;
          row_buckets[s] = next[way].exists(i) ? next[way][i] : u_selprog.bucket[t][way][i];
          if (row_buckets[s] != u_selprog.bucket[t][way][i]) changed = 1'b1;
        end
        if (changed) begin
          sel_ops.push_back(sel_row_op(t, way, rows[j], row_buckets));
          if (focus_last && j == rows.size() - 1) sel_ops[$].focus = 1'b1;
        end
      end
    end
  end
endfunction

function automatic bit sel_dead(int unsigned t, sel_bucket_t b);
  return !b.valid || !u_selprog.live[t][b.live_idx];
endfunction

// After a failure: a bucket whose primary is down takes the member it uses now (its backup,
// or in a double failure the row's fallback) as primary, and a bucket whose primary or backup
// is down gets a new backup among the live members of its group.
function automatic void sel_plan_rewrite(int unsigned t, int unsigned base, int unsigned size,
                                         int unsigned members[$], bit focus_last = 1'b0,
                                         int unsigned block_rows = 1);
  sel_bucket_t next[2][int unsigned];
  int unsigned alive[$];
  bit [31:0] desc = u_selprog.desc_word(size, base, 0);
  foreach (members[i]) begin
    sel_bucket_t probe = u_selprog.make_bucket(t, members[i], 1'b0, 0);
    if (!sel_dead(t, probe)) alive.push_back(members[i]);
  end
  for (int unsigned b = 0; b < (1 << size); b++) begin
    int unsigned i = base + b;
    sel_bucket_t p = u_selprog.bucket[t][0][i];
    sel_bucket_t k = u_selprog.bucket[t][1][i];
    sel_bucket_t chosen;
    int unsigned keep;
    int unsigned pick;
    int unsigned reserved = (block_rows > 1) ? b % SEL_BUCKETS_PER_ROW : -1;
    if (!p.valid) continue;
    if (sel_dead(t, p)) begin
      if (u_selprog.choose(t, i, desc, chosen) == 0) continue;
      keep = u_selprog.member_of(t, chosen);
      next[0][i] = u_selprog.make_bucket(t, keep, 1'b0, int'(reserved));
    end else begin
      keep = u_selprog.member_of(t, p);
    end
    if (sel_dead(t, k) || u_selprog.member_of(t, k) == keep || next[0].exists(i)) begin
      int unsigned others[$];
      foreach (alive[j]) if (alive[j] != keep) others.push_back(alive[j]);
      if (others.size() == 0) continue;
      pick = others[((block_rows>1)?b%SEL_BUCKETS_PER_ROW+(i>>11) : b)%others.size()];
      if (!sel_dead(t, k) && u_selprog.member_of(t, k) != keep) pick = u_selprog.member_of(t, k);
      next[1][i] = u_selprog.make_bucket(t, pick, 1'b1, int'(reserved));
    end
  end
  sel_plan_rows(t, next, focus_last, block_rows);
endfunction

// A fair share of the group's buckets moves to the new member, taken from the members with
// the most primaries; the old primary becomes the backup.
function automatic void sel_plan_add(int unsigned t, int unsigned base, int unsigned size,
                                     int unsigned added, bit focus_row = 1'b0,
                                     int unsigned block_rows = 1);
  sel_bucket_t next[2][int unsigned];
  int unsigned count[int unsigned];
  int unsigned live_members = 1;
  int unsigned share;
  int unsigned moved = 0;
  int unsigned n = 1 << size;
  for (int unsigned b = 0; b < n; b++) begin
    sel_bucket_t p = u_selprog.bucket[t][0][base+b];
    if (!p.valid || sel_dead(t, p)) continue;
    if (!count.exists(u_selprog.member_of(t, p))) begin
      count[u_selprog.member_of(t, p)] = 0;
      live_members++;
    end
    count[u_selprog.member_of(t, p)]++;
  end
  share = n / live_members;
  for (int unsigned b = 0; b < n && moved < share; b++) begin
    // rows are visited in the same slot order, so that equal rows stay equal
    int unsigned i = base + b;
    sel_bucket_t p = u_selprog.bucket[t][0][i];
    int unsigned reserved = (block_rows > 1) ? b % SEL_BUCKETS_PER_ROW : -1;
    if (!p.valid || sel_dead(t, p) || count[u_selprog.member_of(t, p)] <= share) continue;
    if (block_rows > 1 && b % SEL_BUCKETS_PER_ROW >= SEL_BUCKETS_PER_ROW / live_members + 1)
      continue;
    count[u_selprog.member_of(t, p)]--;
    next[0][i] = u_selprog.make_bucket(t, added, 1'b0, int'(reserved));
    next[1][i] = u_selprog.make_bucket(t, u_selprog.member_of(t, p), 1'b1, int'(reserved));
    moved++;
  end
  sel_plan_rows(t, next, 1'b0, block_rows);
  // the row written while its flows are offered: the main group's row with most flows
  if (focus_row) begin
    int best = -1;
    foreach (sel_ops[i]) begin
      bit candidate;
      candidate = sel_ops[i].kind == SEL_OP_ROW && sel_ops[i].t == u_selprog.ECMP;
      candidate = candidate && sel_on_row.exists(sel_ops[i].row);
      if (candidate && best >= 0)
        candidate = sel_on_row[sel_ops[i].row].size() > sel_on_row[sel_ops[best].row].size();
      if (candidate) best = i;
    end
    foreach (sel_ops[i]) begin
      if (best >= 0 && sel_ops[i].kind == SEL_OP_ROW && sel_ops[i].row == sel_ops[best].row)
        sel_ops[i].focus = 1'b1;
    end
  end
endfunction

// a step: the flows' members after it, the writes in order with the test's own check of every
// state between them, then every flow seen once after the last write took effect

function automatic void sel_check_between(int unsigned t, int unsigned row, bit every_flow,
                                          int after[$], ref bit reached[$]);
  int flows[$];
  if (every_flow || t != u_selprog.ECMP) foreach (sel_desc[f]) flows.push_back(f);
  else if (sel_on_row.exists(row)) flows = sel_on_row[row];
  foreach (flows[n]) begin
    int f = flows[n];
    int m = sel_member(f);
    if (m != sel_now[f] && m != after[f]) begin
      sel_plan_fail($sformatf("flow %0d meets %s between two writes", f, u_flow.member_name(m)));
    end else if (m == after[f] && m != sel_now[f]) begin
      reached[f] = 1'b1;
    end else if (reached[f] && m == sel_now[f]) begin
      sel_plan_fail($sformatf("flow %0d moves back between two writes", f));
    end
  end
endfunction

task automatic sel_fence();
  /*verilator no_inline_task*/
  logic [CTRL_DATA_BITS-1:0] data;
  tb.u_drv.table_read(u_selprog.ECMP_STAGE, TBL_ACTION_DATA, 16'(u_selprog.HOP_AD), 8, 1'b0, data);
endtask

task automatic sel_run_step(input string name);
  /*verilator no_inline_task*/
  int after[$];
  int expected = 0;
  bit reached[$];
  longint start_cycle = tb.cycle;
  longint limit;
  bit focused = 1'b0;
  sel_step_t log;

  // the members that the tables give once every write is done
  foreach (sel_ops[i]) sel_apply(sel_ops[i]);
  foreach (sel_desc[f]) begin
    after.push_back(sel_member(f));
    reached.push_back(1'b0);
    if (after[f] != sel_now[f]) expected++;
  end
  for (int i = int'(sel_ops.size()) - 1; i >= 0; i--) sel_undo(sel_ops[i]);
  u_flow.step_begin(name, after);

  foreach (sel_ops[i]) begin
    if (sel_ops[i].focus && !focused) begin
      sel_focus = (sel_on_row.exists(sel_ops[i].row)) ? sel_on_row[sel_ops[i].row] : sel_focus;
      focused   = 1'b1;
      repeat (SEL_FEED_DEPTH + 2) @(posedge tb.clk);
    end
    sel_apply(sel_ops[i]);
    case (sel_ops[i].kind)
      SEL_OP_ROW: u_selprog.write_row(sel_ops[i].t, sel_ops[i].way, sel_ops[i].row);
      SEL_OP_LIVE: u_selprog.write_live(sel_ops[i].t, sel_ops[i].word);
      default: sel_fence();
    endcase
    if (!sel_way1_first)
      sel_check_between(sel_ops[i].t, sel_ops[i].row, sel_ops[i].kind != SEL_OP_ROW, after,
                        reached);
    if (focused && (i == sel_ops.size() - 1 || !sel_ops[i+1].focus)) begin
      repeat (SEL_FEED_DEPTH + 4) @(posedge tb.clk);
      sel_focus.delete();
      focused = 1'b0;
    end
  end

  // outputs of headers accepted after the last write took effect
  tb.u_drv.wait_cmd_idle();
  u_flow.step_close(tb.cycle + LATENCY_SHALLOW + 2);
  limit = tb.cycle + SEL_SETTLE_LIMIT;
  while (u_flow.unsettled() != 0 && tb.cycle < limit) @(posedge tb.clk);
  log.name = name;
  log.expected = expected;
  log.moved = u_flow.step_end(expected);
  log.ops = sel_ops.size();
  log.clocks = tb.cycle - start_cycle;
  sel_steps.push_back(log);
  sel_now = after;
  sel_ops.delete();
endtask

// packets at distances 0 to 3 ahead of and behind each row write that reads their row
function automatic void sel_count_distances();
  foreach (sel_slots[n]) begin
    int unsigned row = sel_slots[n].addr % EXACT_ROWS;
    if (sel_slots[n].stage != u_selprog.ECMP_STAGE) continue;
    for (int d = 0; d < 4; d++) begin
      longint places[2] = '{sel_slots[n].position - 1 - d, sel_slots[n].position + d};
      for (int side = 0; side < 2; side++) begin
        int f = u_flow.out_flow.exists(places[side]) ? u_flow.out_flow[places[side]] : -1;
        if (f >= 0 && sel_route[f] >= 0 && sel_erow[f] == row) sel_distance[side][d]++;
      end
    end
  end
endfunction

// Packets by member in one window of accept clocks, from the outputs and from the
// reference model's choices, and the spread of each next hop of the spread group over its
// LAG ports. Equal hashes in the two stages would put all flows of a next hop on one port.
function automatic void sel_check_spread();
  int model_packets[int];
  foreach (tb.u_sb.pick_count[key]) begin
    int unsigned hop = key[31] ? key[30:16] - u_selprog.HOP_AD : SEL_MISS_CODE;
    int unsigned port = key[15] ? key[14:0] - u_selprog.PORT_AD : SEL_MISS_CODE;
    model_packets[u_flow.member(hop, port)] = tb.u_sb.pick_count[key];
  end
  foreach (model_packets[m]) begin
    longint seen = u_flow.member_packets.exists(m) ? u_flow.member_packets[m] : 0;
    string  name = u_flow.member_name(m);
    expect_that(seen == model_packets[m], $sformatf(
                "%s: %0d packets out, %0d chosen by the model", name, seen, model_packets[m]));
  end
  foreach (u_flow.member_packets[m]) begin
    string name = u_flow.member_name(m);
    expect_that(model_packets.exists(m), $sformatf(
                "%s: %0d packets out, none chosen by the model", name, u_flow.member_packets[m]));
  end
  for (int unsigned h = 0; h < 4; h++) begin
    int unsigned hop = u_selprog.SPREAD_FIRST + h;
    string line = $sformatf("test: next hop %0d packets by LAG port (model, flows):", hop);
    for (int unsigned j = 0; j < u_selprog.LAG_PORTS; j++) begin
      int m = u_flow.member(hop, u_selprog.port_of(hop, j));
      longint seen = u_flow.member_packets.exists(m) ? u_flow.member_packets[m] : 0;
      int flows = 0;
      foreach (sel_now[f]) if (sel_now[f] == m) flows++;
      line = {
        line,
        $sformatf(" %0d (%0d, %0d)", seen, model_packets.exists(m) ? model_packets[m] : 0, flows)
      };
      expect_that(seen > 0 && flows > 0, $sformatf(
                  "next hop %0d: no packet on LAG port %0d", hop, u_selprog.port_of(hop, j)));
    end
    $display("%s", line);
  end
endfunction

// the one group of 16K buckets over the whole ECMP table (full form)
task automatic sel_whole_table();
  /*verilator no_inline_task*/
  sel_bucket_t next[2][int unsigned];
  int unsigned members[$] = '{0, 4, 5, 13, 14};
  int unsigned base = 0;
  int unsigned size = SEL_SIZE_MAX;

  // rows equal within each block of 256, so that most writes keep the staging registers
  for (int unsigned i = 0; i < u_selprog.BUCKETS; i++) begin
    int unsigned slot = i % SEL_BUCKETS_PER_ROW;
    int unsigned block = i >> 11;
    next[0][i] = u_selprog.make_bucket(u_selprog.ECMP, members[(slot+block)%5], 1'b0, slot);
    next[1][i] =
        u_selprog.make_bucket(u_selprog.ECMP, members[(slot+block+1+slot%3)%5], 1'b1, slot);
  end
  sel_plan_rows(u_selprog.ECMP, next, 1'b0, 256);
  sel_run_step("whole table written as one group");

  sel_plan_live(u_selprog.ECMP, '{4}, 1'b0);
  sel_run_step("whole table: hop 4 fails");
  sel_plan_rewrite(u_selprog.ECMP, base, size, members, 1'b0, 256);
  sel_run_step("whole table: rewrite after hop 4");

  sel_plan_live(u_selprog.ECMP, '{15}, 1'b1);
  sel_plan_add(u_selprog.ECMP, base, size, 15, 1'b0, 256);
  sel_run_step("whole table: hop 15 added");
endtask

// the resilience phase, a header offered every clock
task automatic sel_resilience();
  /*verilator no_inline_task*/
  bit full = u_selprog.full;
  int unsigned main_members[$] = '{0, 1, 2, 3, 4, 5};
  int unsigned lag_members[$];
  longint first_cycle;
  longint accepted_before;
  longint slots_before;
  longint clocks;
  longint accepted;
  longint slots;
  logic [CTRL_DATA_BITS-1:0] data;

  sel_no_fence   = $test$plusargs("sel_no_fence");
  sel_way1_first = $test$plusargs("sel_way1_first");
  u_flow.clear();
  sel_make_flows(full);
  $display("test: resilience phase with %0d flows, main group of %0d buckets", sel_desc.size(),
           1 << u_selprog.group[u_selprog.GMain].size);

  // full rate: credits for more than the pipeline holds, no gaps
  tb.u_tm.set_places(512);
  tb.u_tm.credit_pct = 100;
  tb.u_tm.hold_max = 4;
  tb.u_src.gap_pct = 0;
  tb.u_sink.ready_pct = 100;
  tb.u_sb.defer = 1'b1;
  tb.u_sb.pick_stage = '{u_selprog.ECMP_STAGE, u_selprog.LAG_STAGE};
  u_flow.enable = 1'b1;
  sel_feeding = 1'b1;
  fork
    sel_feed();
    begin
      longint limit;
      repeat (LATENCY_SHALLOW + 20) @(posedge tb.clk);
      @(negedge tb.clk);
      tb.u_src.clear_stats();
      tb.u_src.count_stalls = 1'b1;
      first_cycle = tb.cycle;
      accepted_before = tb.u_src.accepted;
      slots_before = tb.u_sb.ctrl_slots + tb.u_sb.flips + tb.u_sb.init_slots;

      // every flow on the member that the tables give, and packets counted by member over
      // three rounds of the flows
      tb.u_sb.pick_from = first_cycle;
      tb.u_sb.pick_to = first_cycle + 3 * sel_desc.size();
      u_flow.count_from = tb.u_sb.pick_from + LATENCY_SHALLOW;
      u_flow.count_to = tb.u_sb.pick_to + LATENCY_SHALLOW;
      limit = tb.cycle + SEL_SETTLE_LIMIT;
      while ((u_flow.unsettled() != 0 || tb.cycle < u_flow.count_to + 2) && tb.cycle < limit)
      @(posedge tb.clk);
      void'(u_flow.step_end(0));
      sel_check_spread();

      sel_plan_live(u_selprog.ECMP, '{1}, 1'b0);
      sel_run_step("hop 1 fails");
      sel_plan_rewrite(u_selprog.ECMP, u_selprog.group[u_selprog.GMain].base,
                       u_selprog.group[u_selprog.GMain].size, main_members);
      sel_run_step("rewrite after hop 1");

      sel_plan_live(u_selprog.ECMP, '{2, 3}, 1'b0);
      sel_run_step("hops 2 and 3 fail together");
      sel_plan_rewrite(u_selprog.ECMP, u_selprog.group[u_selprog.GMain].base,
                       u_selprog.group[u_selprog.GMain].size, main_members, 1'b1);
      sel_plan_live(u_selprog.ECMP, '{u_selprog.NEW_HOP}, 1'b1);
      if (sel_ops[$].kind == SEL_OP_LIVE) sel_ops[$].focus = 1'b1;
      if (sel_ops.size() > 1 && sel_ops[$-1].kind == SEL_OP_FENCE) sel_ops[$-1].focus = 1'b1;
      sel_run_step("rewrite after hops 2 and 3, index of hop 2 reused for hop 14");

      sel_watch = 1'b1;
      u_flow.tracking = 1'b1;
      sel_plan_add(u_selprog.ECMP, u_selprog.group[u_selprog.GMain].base,
                   u_selprog.group[u_selprog.GMain].size, u_selprog.NEW_HOP, 1'b1);
      sel_run_step("hop 14 added");
      sel_watch = 1'b0;
      u_flow.tracking = 1'b0;
      sel_count_distances();
      u_flow.out_flow.delete();

      sel_plan_live(u_selprog.ECMP, '{u_selprog.PAIR_FIRST, u_selprog.PAIR_FIRST + 1}, 1'b0);
      sel_run_step("both members of a two-bucket group fail");
      sel_plan_live(u_selprog.ECMP, '{u_selprog.PAIR_FIRST, u_selprog.PAIR_FIRST + 1}, 1'b1);
      sel_run_step("both members return");

      for (int unsigned j = 0; j < u_selprog.LAG_PORTS; j++)
      lag_members.push_back(u_selprog.port_of(u_selprog.SPREAD_FIRST, j));
      sel_plan_live(u_selprog.LAG, '{u_selprog.port_of(u_selprog.SPREAD_FIRST, 1)}, 1'b0);
      sel_run_step("LAG port fails");
      sel_plan_rewrite(u_selprog.LAG, 16 * (u_selprog.SPREAD_FIRST + 1), 4, lag_members);
      sel_run_step("rewrite after the LAG port");

      if (full) sel_whole_table();

      // rows and bucket counters read back in stream order
      tb.u_drv.table_read(u_selprog.ECMP_STAGE, TBL_EXACT, 16'(0), 10, 1'b0, data);
      tb.u_drv.table_read(u_selprog.ECMP_STAGE, TBL_EXACT, 16'((1 << EXACT_ROW_W) | 2), 10, 1'b0,
                          data);
      tb.u_drv.table_read(u_selprog.LAG_STAGE, TBL_EXACT, 16'(2), 10, 1'b0, data);
      tb.u_drv.table_read(u_selprog.ECMP_STAGE, TBL_COUNTER,
                          16'(u_selprog.group[u_selprog.GSpread].base + 3), 4, 1'b0, data);
      tb.u_drv.table_read(u_selprog.ECMP_STAGE, TBL_COUNTER, 16'(u_selprog.ECMP_STAGE * 100), 4,
                          1'b0, data);

      tb.u_drv.wait_cmd_idle();
      repeat (16) @(posedge tb.clk);
      @(negedge tb.clk);
      tb.u_src.count_stalls = 1'b0;
      clocks = tb.cycle - first_cycle;
      accepted = tb.u_src.accepted - accepted_before;
      slots = tb.u_sb.ctrl_slots + tb.u_sb.flips + tb.u_sb.init_slots - slots_before;
      sel_feeding = 1'b0;
    end
  join
  drain();
  u_flow.enable = 1'b0;
  tb.u_sb.defer = 1'b0;
  @(posedge tb.clk);

  // liveness as the model holds it after the last write
  for (int t = 0; t < 2; t++) begin
    for (int unsigned n = 0; n < LIVE_WORDS; n++)
    tb.u_drv.rd_expect(tb.u_drv.stage_addr(u_selprog.stage_of(t), SREG_LIVE + 12'(4 * n)),
                       u_selprog.live[t][32*n+:32]);
  end

  $display(
      "test: resilience phase %0d clocks, %0d headers, %0d control slots, %0d clocks not ready",
      clocks, accepted, slots, tb.u_src.stall_clocks);
  $display("test: %0d row writes, %0d LIVE writes, %0d LIVE writes placed by the scoreboard",
           u_selprog.row_writes, u_selprog.live_writes, tb.u_sb.live_writes);
  foreach (sel_steps[i]) begin
    $display("test: step %s: %0d flows moved of %0d expected, %0d writes, %0d clocks",
             sel_steps[i].name, sel_steps[i].moved, sel_steps[i].expected, sel_steps[i].ops,
             sel_steps[i].clocks);
  end
  foreach (u_flow.steps[i]) begin
    $display("test: monitor %s: %0d packets, %0d by a backup", u_flow.steps[i].name,
             u_flow.steps[i].packets, u_flow.steps[i].backups);
  end
  $display(
      "test: row written under its flows, packets on the row by distance ahead %0d %0d %0d %0d, behind %0d %0d %0d %0d",
      sel_distance[0][0], sel_distance[0][1], sel_distance[0][2], sel_distance[0][3],
      sel_distance[1][0], sel_distance[1][1], sel_distance[1][2], sel_distance[1][3]);
  $display("test: flow monitor %0d packets of the flows, %0d others, %0d errors",
           u_flow.observed, u_flow.foreign, u_flow.errors);

  expect_that(tb.u_src.busy_clocks == clocks, $sformatf(
              "a header waited in %0d of %0d clocks", tb.u_src.busy_clocks, clocks));
  expect_that(tb.u_src.stall_clocks == slots && accepted + slots == clocks, $sformatf(
              "%0d headers in %0d clocks with %0d control slots, %0d clocks not ready",
              accepted,
              clocks,
              slots,
              tb.u_src.stall_clocks
              ));
  for (int side = 0; side < 2; side++) begin
    for (int d = 0; d < 4; d++) begin
      expect_that(sel_distance[side][d] > 0, $sformatf(
                  "no packet on a written row at distance %0d %s its write",
                  d,
                  side ? "behind" : "ahead of"
                  ));
    end
  end
  expect_that(sel_plan_errors == 0, "the test's own procedure breaks its rules");
  expect_that(u_flow.errors == 0 && u_flow.steps.size() == sel_steps.size() + 1,
              "flow monitor errors");
  foreach (sel_steps[i]) begin
    if (sel_steps[i].name == "hop 1 fails" || sel_steps[i].name == "hop 14 added")
      expect_that(sel_steps[i].expected > 0, $sformatf(
                  "no flow moves in step %s", sel_steps[i].name));
  end
endtask
