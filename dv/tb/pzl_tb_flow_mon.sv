module pzl_tb_flow_mon
  import pzl_pkg::*;
  import pzl_phv_pkg::*;
  import pzl_tb_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input longint                 i_cycle,
    input logic                   i_valid,
    input logic   [ HDR_BITS-1:0] i_hdr,
    input logic   [META_BITS-1:0] i_meta
);

  // a member is {next hop, port}, each 0xFFFF for a miss of its table
  localparam int unsigned MISS = 16'hFFFF;
  localparam bit [3:0] TAG_HOP = 4'hA;
  localparam bit [3:0] TAG_HOP_BACKUP = 4'hB;
  localparam bit [3:0] TAG_PORT = 4'hC;
  localparam bit [3:0] TAG_PORT_BACKUP = 4'hD;
  localparam bit [31:0] HOP_MISS_WORD = 32'h0000_7E00;
  localparam bit [31:0] PORT_MISS_WORD = 32'h0000_7F00;
  localparam int unsigned HOP_USER = 5;
  localparam int unsigned PORT_USER = 4;

  typedef struct {
    int     origin;
    int     target;
    int     last;
    bit     seen_once;
    int     changes;
    bit     settled;
    longint packets;
  } flow_t;

  typedef struct {
    string  name;
    int     expected;
    int     moved;
    longint packets;
    longint backups;
  } step_log_t;

  bit          enable = 1'b0;
  longint      errors = 0;
  longint      observed = 0;
  longint      foreign = 0;
  longint      outputs = 0;
  int unsigned report_limit = 20;

  flow_t       flows              [$];
  int          flow_of            [bit       [95:0]];
  bit          step_open = 1'b0;
  string       step_name = "load";
  longint      strict_from = 0;
  longint      step_packets = 0;
  longint      step_backups = 0;
  step_log_t   steps              [$];

  // packets per member, for outputs in clocks count_from to count_to - 1
  longint      count_from = -1;
  longint      count_to = -1;
  longint      member_packets     [int];

  // flow of each output by its index since reset, while tracking is on
  bit          tracking = 1'b0;
  int          out_flow           [longint];

  function automatic void fail(string msg);
    errors++;
    if (errors <= report_limit) $error("flow_mon: %s", msg);
    else if (errors == report_limit + 1) $error("flow_mon: further errors not printed");
  endfunction

  function automatic int member(int unsigned hop, int unsigned port);
    return int'({16'(hop), 16'(port)});
  endfunction

  function automatic string member_name(int m);
    bit [15:0] hop = 16'(m >> 16);
    bit [15:0] port = 16'(m);
    string h = (hop == 16'(MISS)) ? "miss" : $sformatf("%0d", hop);
    string p = (port == 16'(MISS)) ? "miss" : $sformatf("%0d", port);
    return {"hop ", h, " port ", p};
  endfunction

  // {source, destination, source port, destination port}
  function automatic bit [95:0] flow_id(bit [31:0] src, bit [31:0] dst, bit [15:0] sport,
                                        bit [15:0] dport);
    return {src, dst, sport, dport};
  endfunction

  function automatic void clear();
    flows.delete();
    flow_of.delete();
    steps.delete();
    member_packets.delete();
    out_flow.delete();
    step_open = 1'b0;
    step_name = "load";
    strict_from = 0;
    step_packets = 0;
    step_backups = 0;
  endfunction

  function automatic int add_flow(bit [95:0] id, int m);
    flow_t f;
    f.origin = m;
    f.target = m;
    f.last = 0;
    f.seen_once = 1'b0;
    f.changes = 0;
    f.settled = 1'b0;
    f.packets = 0;
    flows.push_back(f);
    flow_of[id] = flows.size() - 1;
    return flows.size() - 1;
  endfunction

  // the members each flow may move to in the next step, in flow order
  function automatic void step_begin(string name, int after[$]);
    if (step_open) fail($sformatf("step %s begun while %s is open", name, step_name));
    if (after.size() != flows.size())
      fail($sformatf("step %s gives %0d members for %0d flows", name, after.size(), flows.size()));
    foreach (flows[i]) begin
      flows[i].origin  = flows[i].target;
      flows[i].target  = (i < after.size()) ? after[i] : flows[i].target;
      flows[i].changes = 0;
      flows[i].settled = 1'b0;
    end
    step_name = name;
    step_open = 1'b1;
    strict_from = -1;
    step_packets = 0;
    step_backups = 0;
  endfunction

  // outputs from this clock on must show the new member
  function automatic void step_close(longint from_cycle);
    strict_from = from_cycle;
  endfunction

  function automatic int unsettled();
    int n = 0;
    foreach (flows[i]) if (!flows[i].settled) n++;
    return n;
  endfunction

  // the flows that changed member once, against the count that the test's tables give
  function automatic int step_end(int expected);
    step_log_t log;
    int moved = 0;
    foreach (flows[i]) begin
      if (!flows[i].settled)
        fail($sformatf("step %s: flow %0d not seen after the step", step_name, i));
      if (flows[i].origin != flows[i].target && flows[i].changes != 1)
        fail($sformatf(
             "step %s: flow %0d changed %0d times from %s to %s",
             step_name,
             i,
             flows[i].changes,
             member_name(
                 flows[i].origin
             ),
             member_name(
                 flows[i].target
             )
             ));
      if (flows[i].changes == 1 && flows[i].last == flows[i].target) moved++;
    end
    if (moved != expected)
      fail($sformatf("step %s: %0d flows moved, %0d expected", step_name, moved, expected));
    log.name = step_name;
    log.expected = expected;
    log.moved = moved;
    log.packets = step_packets;
    log.backups = step_backups;
    steps.push_back(log);
    step_open   = 1'b0;
    strict_from = 0;
    return moved;
  endfunction

  function automatic bit decode_word(bit [31:0] word, bit [3:0] tag, bit [3:0] backup_tag,
                                     bit [31:0] miss_word, output int unsigned value,
                                     output bit backup);
    backup = word[31:28] == backup_tag;
    value  = word[15:0];
    if (word == miss_word) begin
      value = MISS;
      return 1'b1;
    end
    return (word[31:28] == tag || word[31:28] == backup_tag) && word[27:16] == 0 &&
        word[15:0] != 16'(MISS);
  endfunction

  function automatic void observe(bit [HDR_BITS-1:0] hdr, bit [META_BITS-1:0] meta, longint cycle);
    tm_meta_t           m;
    bit          [95:0] id;
    int unsigned        hop;
    int unsigned        port;
    bit                 hop_backup;
    bit                 port_backup;
    int                 seen;
    int                 f;
    bit                 strict;
    bit          [31:0] src;
    bit          [31:0] dst;
    bit          [15:0] sport;
    bit          [15:0] dport;
    bit                 plain;
    bit                 hop_known;
    bit                 port_known;
    m = tm_meta_t'(meta);
    // plain IPv4 UDP as the L2/L3 deparser emits it
    src = 32'(get_field(hdr, 26, 4));
    dst = 32'(get_field(hdr, 30, 4));
    sport = 16'(get_field(hdr, 34, 2));
    dport = 16'(get_field(hdr, 36, 2));
    plain = get_field(hdr, 12, 2) == 16'h0800 && get_field(hdr, 23, 1) == 8'd17;
    id = flow_id(src, dst, sport, dport);
    if (!plain || !flow_of.exists(id)) begin
      foreign++;
      return;
    end
    f = flow_of[id];
    observed++;
    step_packets++;
    if (tracking) out_flow[outputs] = f;
    hop_known =
        decode_word(m.user[HOP_USER], TAG_HOP, TAG_HOP_BACKUP, HOP_MISS_WORD, hop, hop_backup);
    port_known = decode_word(m.user[PORT_USER], TAG_PORT, TAG_PORT_BACKUP, PORT_MISS_WORD, port,
                             port_backup);
    if (!hop_known || !port_known) begin
      fail($sformatf(
           "flow %0d: next hop word %08h, port word %08h name no member",
           f,
           m.user[HOP_USER],
           m.user[PORT_USER]
           ));
      return;
    end
    if (hop_backup || port_backup) step_backups++;
    seen = member(hop, port);
    if (cycle >= count_from && cycle < count_to) begin
      if (member_packets.exists(seen)) member_packets[seen]++;
      else member_packets[seen] = 1;
    end
    strict = !step_open || (strict_from >= 0 && cycle >= strict_from);
    if (strict && seen != flows[f].target) begin
      fail($sformatf(
           "step %s: flow %0d on %s at clock %0d, %s expected",
           step_name,
           f,
           member_name(
               seen
           ),
           cycle,
           member_name(
               flows[f].target
           )
           ));
    end else if (!strict && seen != flows[f].origin && seen != flows[f].target) begin
      fail($sformatf(
           "step %s: flow %0d on %s at clock %0d, only %s or %s allowed",
           step_name,
           f,
           member_name(
               seen
           ),
           cycle,
           member_name(
               flows[f].origin
           ),
           member_name(
               flows[f].target
           )
           ));
    end
    if (flows[f].seen_once && seen != flows[f].last) begin
      flows[f].changes++;
      if (step_open && flows[f].changes > 1)
        fail($sformatf(
             "step %s: flow %0d changed a second time, to %s at clock %0d",
             step_name,
             f,
             member_name(
                 seen
             ),
             cycle
             ));
    end
    flows[f].last = seen;
    flows[f].seen_once = 1'b1;
    flows[f].packets++;
    if (strict) flows[f].settled = 1'b1;
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      outputs = 0;
    end else if (i_valid) begin
      if (enable) observe(i_hdr, i_meta, i_cycle);
      outputs++;
    end
  end

endmodule
