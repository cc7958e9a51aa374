module pzl_sys_test
  import pzl_pkg::*;
  import pzl_phv_pkg::*;
  import pzl_cfg_pkg::*;
  import pzl_model_pkg::*;
  import pzl_programs_pkg::*;
  import pzl_tb_pkg::*;
  import pzl_sys_pkg::*;
();

  localparam int unsigned INGRESS_BLOCK = 0;
  localparam int unsigned EGRESS_BLOCK = 1;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam int unsigned NUM_TABLES = 4;
  localparam table_e STATEFUL_TABLES[NUM_TABLES] = '{TBL_SALU0, TBL_SALU1, TBL_COUNTER, TBL_METER};
  localparam int unsigned COPY_W = 256;
  localparam string BLOCK_NAMES[2] = '{"ingress", "egress"};

  // the stage that both programs run in, and its miss resources
  localparam int unsigned PROG_STAGE = 0;
  localparam bit [4:0] SYS_ACT_MISS = 5'd1;
  localparam int unsigned MISS_AD_ROW = 7;
  localparam int unsigned MISS_RES_IDX = 5;
  localparam bit [15:0] PUSHED_VID = 16'h0ABC;

  // later tables: a ternary and an exact table in each block, in stages apart
  localparam int unsigned INGRESS_TERN_STAGE = 3;
  localparam int unsigned INGRESS_EXACT_STAGE = 6;
  localparam int unsigned EGRESS_TERN_STAGE = 2;
  localparam int unsigned EGRESS_EXACT_STAGE = 7;
  localparam bit [4:0] SYS_ACT_ROUTE = 5'd2;
  localparam bit [4:0] SYS_ACT_DROP = 5'd3;
  localparam bit [4:0] SYS_ACT_MCAST = 5'd4;
  localparam bit [4:0] SYS_ACT_MIRROR = 5'd5;
  localparam int unsigned TERN_MCAST_GROUP = 2;
  localparam int unsigned TERN_MIRROR_SESSION = 2;
  localparam bit [RID_W-1:0] DROPPED_RID = 16'h0201;

  // routes of the ingress exact table, and addresses the egress exact table drops
  localparam bit [31:0] ROUTE_BASE = 32'h0A01_0000;
  localparam int unsigned ROUTE_COUNT = 12;

  // routes from ROUTE_STATIC on, and the addresses past the first ROUTE_COUNT, are inserted,
  // deleted or given new action data under traffic, as is one more address of the egress table
  localparam int unsigned ROUTE_STATIC = 8;
  localparam int unsigned ROUTE_ADDRESSES = 16;
  localparam int unsigned CHURN_EVERY = 15;

  // headers that break the interface rules, and the parser error they get
  localparam int unsigned BAD_PCT = 5;
  localparam bit [7:0] PARSE_ERR_BAD_HDR = 8'd4;

  // digest types: a routed packet in the ingress, a packet dropped by either egress table
  localparam bit [7:0] DIGEST_ROUTE = 8'd1;
  localparam bit [7:0] DIGEST_RID = 8'd2;
  localparam bit [7:0] DIGEST_BLOCKED = 8'd3;
  localparam int unsigned ROUTE_AD_BASE = 16;
  localparam bit [31:0] BLOCKED_BASE = 32'h0A02_0000;
  localparam int unsigned BLOCKED_COUNT = 4;

  // route ports avoid the mirror sessions' ports, so that no route makes a mirror copy share
  // its original's port
  localparam int unsigned ROUTE_PORTS[4] = '{1, 2, 4, 5};

  string       test_name = "system";
  int unsigned seed = 1;
  longint      test_errors = 0;
  longint      test_checks = 0;
  longint      sent = 0;
  longint      rows_compared = 0;
  longint      rows_nonzero = 0;
  longint      rows_bad = 0;
  longint      touched_reads = 0;

  // packets planned of each kind
  int unsigned planned_oversize = 0;
  int unsigned planned_same_port_mirror = 0;
  int unsigned planned_routed = 0;
  int unsigned planned_tern                 [3] = '{default: 0};
  int unsigned planned_blocked = 0;

  // the exact tables as software holds them
  typedef struct {
    bit [PORT_W-1:0]  port;
    bit [QUEUE_W-1:0] queue;
  } route_t;

  pzl_cuckoo   route_table;
  pzl_cuckoo   blocked_table;
  route_t      routes               [bit                 [31:0]];
  bit          blocked              [bit                 [31:0]];

  // addresses whose entries change under traffic; packets to them are checked against the
  // models only, which apply each write at its place in the stream
  bit          churned              [bit                 [31:0]];
  int unsigned churn_ops            [4] = '{default: 0};
  int unsigned planned_churned = 0;

  // bad headers: byte count 0, above 256, above the packet length
  int unsigned planned_bad          [3] = '{default: 0};
  longint      digests_compared = 0;

  function automatic void expect_that(bit ok, string msg);
    test_checks++;
    if (!ok) begin
      test_errors++;
      $error("test: %s", msg);
    end
  endfunction

  function automatic pzl_model block_model(int unsigned block);
    return (block == INGRESS_BLOCK) ? tb.u_sb_ingress.model : tb.u_sb_egress.model;
  endfunction

  // register access of one block
  logic   [31:0] cmd_addr         [2] = '{default: '0};
  longint        writes_noted = 0;

  task automatic write_resp(input int unsigned block, input logic [19:0] addr,
                            input logic [31:0] data, output logic [1:0] resp);
    if (block == INGRESS_BLOCK) tb.u_axil_ingress.write(addr, data, 4'hF, resp);
    else tb.u_axil_egress.write(addr, data, 4'hF, resp);
    if (resp == RESP_OKAY) block_model(block).reg_write(addr, data);
    if (resp == RESP_OKAY && addr == GLOBAL_BASE + 20'(REG_CMD_ADDR)) cmd_addr[block] = data;
    if (resp == RESP_OKAY && addr == GLOBAL_BASE + 20'(REG_CMD) && data[CMD_OP_LSB+:3] == OP_WRITE)
      note_write(block, data);
  endtask

  // a table write as issued, with the staging words as the model holds them
  function automatic void note_write(int unsigned block, logic [31:0] cmd);
    issued_write_t w;
    pzl_model      model;
    model = block_model(block);
    w.ctrl = '0;
    w.ctrl.op = OP_WRITE;
    w.ctrl.stage = STAGE_IDX_W'(cmd[CMD_STAGE_LSB+:4]);
    w.ctrl.tbl = table_e'(cmd[CMD_TABLE_LSB+:4]);
    w.ctrl.addr = CTRL_ADDR_W'(cmd_addr[block]);
    for (int i = 0; i < STAGING_WORDS; i++) w.data[32*i+:32] = model.staging[i];
    if (tb.u_sb_ingress.selftest && writes_noted == 0) w.ctrl.addr ^= 1'b1;
    writes_noted++;
    if (block == INGRESS_BLOCK) tb.u_sb_ingress.issued_q.push_back(w);
    else tb.u_sb_egress.issued_q.push_back(w);
  endfunction

  task automatic wr(input int unsigned block, input logic [19:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    write_resp(block, addr, data, resp);
    expect_that(resp == RESP_OKAY, $sformatf(
                "%s: write %05h answered %0d", BLOCK_NAMES[block], addr, resp));
  endtask

  task automatic rd(input int unsigned block, input logic [19:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    if (block == INGRESS_BLOCK) tb.u_axil_ingress.read(addr, data, resp);
    else tb.u_axil_egress.read(addr, data, resp);
    expect_that(resp == RESP_OKAY, $sformatf(
                "%s: read %05h answered %0d", BLOCK_NAMES[block], addr, resp));
  endtask

  task automatic rd_expect(input int unsigned block, input logic [19:0] addr,
                           input logic [31:0] expected, input string what);
    logic [31:0] data;
    rd(block, addr, data);
    expect_that(data == expected, $sformatf(
                "%s: %s read %08h, expected %08h", BLOCK_NAMES[block], what, data, expected));
  endtask

  task automatic wait_status(input int unsigned block, input int unsigned bit_index,
                             input string what);
    logic [31:0] status;
    int unsigned polls = 0;
    do begin
      if (polls != 0) repeat (32) @(posedge tb.clk);
      rd(block, GLOBAL_BASE + 20'(REG_STATUS), status);
      polls++;
    end while (!status[bit_index] && polls < 2000);
    expect_that(status[bit_index], $sformatf("%s: STATUS.%s never set", BLOCK_NAMES[block], what));
  endtask

  task automatic wait_cmd_idle(input int unsigned block);
    logic [31:0] status;
    int unsigned polls = 0;
    do begin
      rd(block, GLOBAL_BASE + 20'(REG_CMD_STATUS), status);
      polls++;
    end while (status[0] && polls < 5000);
    expect_that(!status[0], $sformatf("%s: CMD_STATUS.busy never cleared", BLOCK_NAMES[block]));
  endtask

  // a program item by item; instruction chunks of all zeros are left as initialization wrote them
  task automatic run_program(input int unsigned block, input prog_t prog);
    /*verilator no_inline_task*/
    reg_write_t writes[$];
    prog_t      kept;
    foreach (prog[n]) begin
      if (!(prog[n].kind == ITEM_CMD && prog[n].op == OP_WRITE && prog[n].tbl == TBL_INSTR &&
            prog[n].cmd_data == '0))
        kept.push_back(prog[n]);
    end
    expand(kept, writes);
    foreach (writes[i]) wr(block, writes[i].addr, writes[i].data);
  endtask

  // a table row read through the staging registers, against the model at its slot
  task automatic table_read(input int unsigned block, input int unsigned stage, input table_e tbl,
                            input int unsigned row, input int unsigned words);
    /*verilator no_inline_task*/
    logic      [31:0] word;
    read_ret_t        expected;
    wr(block, GLOBAL_BASE + 20'(REG_CMD_ADDR), 32'(row));
    wr(block, GLOBAL_BASE + 20'(REG_CMD),
       (32'(stage) << CMD_STAGE_LSB) | (32'(tbl) << CMD_TABLE_LSB) | (32'(OP_READ) << CMD_OP_LSB));
    wait_cmd_idle(block);
    if (block == INGRESS_BLOCK) begin
      expect_that(tb.u_sb_ingress.read_q.size() != 0, "ingress: read with no read slot");
      if (tb.u_sb_ingress.read_q.size() != 0) expected = tb.u_sb_ingress.read_q.pop_front();
    end else begin
      expect_that(tb.u_sb_egress.read_q.size() != 0, "egress: read with no read slot");
      if (tb.u_sb_egress.read_q.size() != 0) expected = tb.u_sb_egress.read_q.pop_front();
    end
    for (int unsigned i = 0; i < words; i++) begin
      rd(block, GLOBAL_BASE + 20'(REG_STAGING) + 20'(4 * i), word);
      expect_that(word == expected.data[32*i+:32], $sformatf(
                  "%s: stage %0d table %0d row %0d word %0d read %08h, model %08h",
                  BLOCK_NAMES[block],
                  stage,
                  tbl,
                  row,
                  i,
                  word,
                  expected.data[32*i+:32]
                  ));
    end
    touched_reads++;
  endtask

  // programs

  function automatic void parse_prog(inout prog_t prog);
    parser_entry_t entries[$];
    parser_entry_t entry;
    entries.push_back(ethernet_entry(ST_ETH, 16'h8100, 1, ST_VLAN0, 2, 0));
    entries.push_back(ethernet_entry(ST_ETH, 16'h0800, 1, ST_IPV4, 0, 0));
    entries.push_back(ethernet_entry(ST_ETH, 16'h0000, 0, ST_END, 0, 1));
    entries.push_back(vlan_entry(0, 16'h0800, 1, ST_IPV4, 0, 0));
    entries.push_back(vlan_entry(0, 16'h0000, 0, ST_END, 0, 1));
    entry = parser_entry(ST_IPV4, {4'h4, 4'd5, 24'h0}, 32'hFF00_0000, ST_IPV4_REST + 5, 8, 1, 0);
    add_extract(entry, C_IPV4_VER_IHL, 0);
    add_extract(entry, C_IPV4_TOS, 1);
    add_extract(entry, C_IPV4_LEN, 2);
    add_extract(entry, C_IPV4_ID, 4);
    add_extract(entry, C_IPV4_FRAG, 6);
    entries.push_back(entry);
    entries.push_back(ipv4_rest_entry(5, 8'd17, 1, ST_UDP, 0));
    entries.push_back(ipv4_rest_entry(5, 8'd0, 0, ST_END, 1));
    entry = parser_entry(ST_UDP, 0, 0, ST_END, 8, 0, 1);
    add_extract(entry, C_UDP_SPORT, 0);
    add_extract(entry, C_UDP_DPORT, 2);
    add_extract(entry, C_UDP_LEN, 4);
    add_extract(entry, C_UDP_CSUM, 6);
    entries.push_back(entry);
    foreach (entries[i]) parser_entry_prog(prog, i, entries[i]);
    prog.push_back(reg_item(PARSER_BASE + PREG_CFG, {16'h0, ETH_TYPE_LA_OFFSET, ST_ETH}));
  endfunction

  // every packet misses the empty exact table of the stage and runs the miss action, which
  // counts and meters it on one resource
  function automatic void miss_stage_prog(inout prog_t prog, input vliw_slot_t slots[NUM_CONT],
                                          input bit [AD_W-1:0] ad, input int unsigned next);
    int unsigned conts[$];
    stage_cfg_t  cfg;
    mac_key(conts);
    cfg = exact_cfg(conts, 32'h5EED_0001, 4'(next), 4'(next), SYS_ACT_MISS);
    cfg.miss_ad_addr = MISS_AD_ROW;
    cfg.miss_res_idx = MISS_RES_IDX;
    stage_cfg_prog(prog, PROG_STAGE, cfg);
    prog.push_back(reg_item(stage_addr(PROG_STAGE, SREG_ACTION_MAP), 32'h0000_C000));
    instr_prog(prog, PROG_STAGE, SYS_ACT_MISS, slots);
    ad_prog(prog, PROG_STAGE, MISS_AD_ROW, ad);
  endfunction

  // a ternary table on one container; its entries go in with the table
  function automatic void tern_stage_prog(inout prog_t prog, input int unsigned stage,
                                          input int unsigned cont, input int unsigned next);
    int unsigned                      conts  [              $];
    int unsigned                      length;
    bit          [PHV_BYTE_IDX_W-1:0] sel    [EXACT_KEY_BYTES];
    conts = '{cont};
    key_select(conts, length, sel);
    prog.push_back(reg_item(stage_addr(stage, SREG_TABLE_CTRL), {29'h0, MATCH_TERNARY, 1'b1}));
    prog.push_back(reg_item(stage_addr(stage, SREG_TERN_KEY), 32'(length)));
    prog.push_back(reg_item(stage_addr(stage, SREG_NEXT_TABLE), {24'h0, 4'(next), 4'(next)}));
    prog.push_back(reg_item(stage_addr(stage, SREG_MISS_ACTION), 32'h0));
    for (int j = 0; j < length; j++)
    prog.push_back(reg_item(stage_addr(stage, SREG_TERN_KEY_SEL + 12'(4 * j)), 32'(sel[j])));
  endfunction

  function automatic void tern_entry_prog(inout prog_t prog, input int unsigned stage,
                                          input int unsigned index, input bit [15:0] value,
                                          input bit [15:0] mask, input bit [4:0] action);
    tern_entry_t e;
    e = '0;
    e.value = TERN_W'(value);
    e.mask = TERN_W'(mask);
    e.act.valid = 1'b1;
    e.act.action = action;
    prog.push_back(cmd_item(OP_WRITE, stage, TBL_TCAM, index, CTRL_DATA_BITS'(e), 12));
  endfunction

  function automatic stage_cfg_t exact_stage_cfg(int unsigned next);
    int unsigned conts[$];
    ipv4_key(conts);
    return exact_cfg(conts, 32'h5EED_0002, 4'(next), 4'(next), 5'd0);
  endfunction

  function automatic void one_slot_prog(inout prog_t prog, input int unsigned stage,
                                        input bit [4:0] action, input int unsigned cont,
                                        input vliw_slot_t slot);
    vliw_slot_t slots[NUM_CONT];
    foreach (slots[c]) slots[c] = '0;
    slots[cont] = slot;
    instr_prog(prog, stage, action, slots);
  endfunction

  function automatic vliw_slot_t drop_slot();
    return vliw_slot(VOP_OR, BSRC_IMM, 0, 16'(1 << FLAG_DROP_BIT), group_index(C_FLAGS));
  endfunction

  // a drop that also asks for a digest record
  function automatic void drop_digest_prog(inout prog_t prog, input int unsigned stage,
                                           input bit [4:0] action, input bit [7:0] kind);
    vliw_slot_t slots[NUM_CONT];
    foreach (slots[c]) slots[c] = '0;
    slots[C_FLAGS] = drop_slot();
    slots[C_DIGEST_TYPE] = vliw_slot(VOP_SET, BSRC_IMM, 0, 16'(kind));
    instr_prog(prog, stage, action, slots);
  endfunction

  function automatic void digest_list_prog(inout prog_t prog, input bit [7:0] kind,
                                           input int unsigned conts[$]);
    foreach (conts[i]) begin
      prog.push_back(reg_item(
                     DIGEST_BASE + GREG_FIELD + DIGEST_FIELD_SPAN * (kind - 1) + 4 * i,
                     {
                       1'b1, 23'h0, 8'(conts[i])
                     }
                     ));
    end
  endfunction

  // port in action-data half 0 and queue in byte 2
  function automatic bit [AD_W-1:0] route_ad(route_t r);
    bit [AD_W-1:0] ad;
    ad = '0;
    ad[15:0] = 16'(r.port);
    ad[23:16] = 8'(r.queue);
    return ad;
  endfunction

  function automatic void route_prog(inout prog_t prog, input int unsigned index, input route_t r);
    bit [31:0] addr;
    addr = ROUTE_BASE + 32'(index);
    ad_prog(prog, INGRESS_EXACT_STAGE, ROUTE_AD_BASE + index, route_ad(r));
    void'(route_table.insert(
        prog, EXACT_KEY_W'(addr), SYS_ACT_ROUTE, AD_ADDR_W'(ROUTE_AD_BASE + index), 0
    ));
    routes[addr] = r;
  endfunction

  // ingress tables past stage 0: the ternary table on the UDP destination port's high byte
  // drops, multicasts or mirrors, and the exact table on the IPv4 destination picks port and
  // queue
  function automatic void ingress_tables_prog(inout prog_t prog);
    vliw_slot_t slots[NUM_CONT];
    tern_stage_prog(prog, INGRESS_TERN_STAGE, C_UDP_DPORT, INGRESS_EXACT_STAGE);
    stage_cfg_prog(prog, INGRESS_EXACT_STAGE, exact_stage_cfg(TABLE_END));
    prog.push_back(
        flip_item(12'((1 << PROG_STAGE) | (1 << INGRESS_TERN_STAGE) | (1 << INGRESS_EXACT_STAGE))));

    one_slot_prog(prog, INGRESS_TERN_STAGE, SYS_ACT_DROP, C_FLAGS, drop_slot());
    one_slot_prog(prog, INGRESS_TERN_STAGE, SYS_ACT_MCAST, C_MCAST, vliw_slot(
                  VOP_SET, BSRC_IMM, 0, 16'(TERN_MCAST_GROUP)));
    one_slot_prog(prog, INGRESS_TERN_STAGE, SYS_ACT_MIRROR, C_MIRROR, vliw_slot(
                  VOP_SET, BSRC_IMM, 0, 16'(TERN_MIRROR_SESSION)));
    tern_entry_prog(prog, INGRESS_TERN_STAGE, 0, 16'hD000, 16'hFF00, SYS_ACT_DROP);
    tern_entry_prog(prog, INGRESS_TERN_STAGE, 1, 16'hD200, 16'hFE00, SYS_ACT_MCAST);
    tern_entry_prog(prog, INGRESS_TERN_STAGE, 2, 16'hD000, 16'hF000, SYS_ACT_MIRROR);

    foreach (slots[c]) slots[c] = '0;
    slots[C_EGRESS_PORT] = vliw_slot(VOP_SET, BSRC_ACTION_DATA, 0);
    slots[C_QUEUE] = vliw_slot(VOP_SET, BSRC_ACTION_DATA, 2);
    slots[C_DIGEST_TYPE] = vliw_slot(VOP_SET, BSRC_IMM, 0, 16'(DIGEST_ROUTE));
    instr_prog(prog, INGRESS_EXACT_STAGE, SYS_ACT_ROUTE, slots);
    digest_list_prog(prog, DIGEST_ROUTE, '{C_IPV4_DST, C_EGRESS_PORT, C_QUEUE});
    route_table = new(INGRESS_EXACT_STAGE, exact_stage_cfg(TABLE_END));
    for (int i = 0; i < ROUTE_COUNT; i++) begin
      route_t r;
      r.port  = PORT_W'(route_port(i));
      r.queue = QUEUE_W'($urandom_range(TM_QUEUES - 1, 0));
      route_prog(prog, i, r);
    end
  endfunction

  // egress tables past stage 0: the ternary table drops one replication id and the exact
  // table drops a few IPv4 destinations
  function automatic void egress_tables_prog(inout prog_t prog);
    tern_stage_prog(prog, EGRESS_TERN_STAGE, C_RID, EGRESS_EXACT_STAGE);
    stage_cfg_prog(prog, EGRESS_EXACT_STAGE, exact_stage_cfg(TABLE_END));
    prog.push_back(flip_item(
                   12'((1 << PROG_STAGE) | (1 << EGRESS_TERN_STAGE) | (1 << EGRESS_EXACT_STAGE))));

    drop_digest_prog(prog, EGRESS_TERN_STAGE, SYS_ACT_DROP, DIGEST_RID);
    tern_entry_prog(prog, EGRESS_TERN_STAGE, 0, 16'(DROPPED_RID), 16'hFFFF, SYS_ACT_DROP);
    digest_list_prog(prog, DIGEST_RID, '{C_RID, C_EGRESS_PORT});

    drop_digest_prog(prog, EGRESS_EXACT_STAGE, SYS_ACT_DROP, DIGEST_BLOCKED);
    digest_list_prog(prog, DIGEST_BLOCKED, '{C_IPV4_DST, C_DEQ_DEPTH, C_COPY});
    blocked_table = new(EGRESS_EXACT_STAGE, exact_stage_cfg(TABLE_END));
    for (int i = 0; i < BLOCKED_COUNT; i++) begin
      void'(blocked_table.insert(prog, EXACT_KEY_W'(BLOCKED_BASE + 32'(i)), SYS_ACT_DROP, 0, 0));
      blocked[BLOCKED_BASE+32'(i)] = 1'b1;
    end
  endfunction

  function automatic int unsigned route_port(int unsigned index);
    return ROUTE_PORTS[(index*7+$urandom_range(3, 0))%4];
  endfunction

  // a VLAN tag pushed on every packet, and the TM's decisions taken from header fields
  function automatic void ingress_prog(inout prog_t prog);
    vliw_slot_t    slots[NUM_CONT];
    bit [AD_W-1:0] ad;
    parse_prog(prog);
    deparser_prog(prog);
    foreach (slots[c]) slots[c] = '0;
    slots[C_ETH_TYPE] = vliw_slot(VOP_SET, BSRC_IMM, 0, 16'h8100);
    slots[C_VLAN0_TCI] = vliw_slot(VOP_SET, BSRC_IMM, 0, PUSHED_VID);
    slots[C_VLAN0_TYPE] = vliw_slot(VOP_SET, BSRC_IMM, 0, 16'h0800);
    slots[C_EGRESS_PORT] =
        vliw_slot(VOP_AND, BSRC_IMM, 0, 16'(TM_PORTS - 1), group_index(C_UDP_SPORT));
    slots[C_QUEUE] = vliw_slot(VOP_AND, BSRC_IMM, 0, 16'(TM_QUEUES - 1), group_index(C_IPV4_TOS));
    slots[C_MCAST] = vliw_slot(VOP_AND, BSRC_IMM, 0, 16'h3, group_index(C_UDP_DPORT));
    slots[C_MIRROR] = vliw_slot(VOP_AND, BSRC_IMM, 0, 16'h3, group_index(C_IPV4_ID));
    slots[C_FLAGS] = vliw_slot(VOP_COPY, BSRC_ZERO, 0, 0, group_index(C_IPV4_TTL));
    slots[W_BASE+48] = vliw_slot(VOP_COPY, BSRC_ZERO, 0, 0, group_index(C_IPV4_SRC));
    slots[W_BASE+49] = vliw_slot(VOP_COPY, BSRC_ZERO, 0, 0, group_index(C_IPV4_DST));
    slots[W_BASE+50] = vliw_slot(VOP_SET, BSRC_ACTION_DATA, 0);
    slots[W_BASE+51] = vliw_slot(VOP_COPY, BSRC_ZERO, 0, 0, group_index(C_TS_LO));
    ad = '0;
    ad[31:0] = 32'hB21D_6E00;
    miss_stage_prog(prog, slots, ad, INGRESS_TERN_STAGE);
    ingress_tables_prog(prog);
  endfunction

  // the egress intrinsic containers written into the header and the user words, and a drop
  // from bit 1 of the ttl
  function automatic void egress_prog(inout prog_t prog);
    vliw_slot_t slots[NUM_CONT];
    parse_prog(prog);
    deparser_prog(prog);
    foreach (slots[c]) slots[c] = '0;
    slots[C_UDP_CSUM] = vliw_slot(VOP_COPY, BSRC_ZERO, 0, 0, group_index(C_RID));
    slots[C_UDP_LEN] = vliw_slot(VOP_COPY, BSRC_ZERO, 0, 0, group_index(C_DEQ_DEPTH));
    slots[C_IPV4_CSUM] = vliw_slot(VOP_COPY, BSRC_ZERO, 0, 0, group_index(C_ENQ_DEPTH));
    slots[C_IPV4_ID] = vliw_slot(VOP_COPY, BSRC_ZERO, 0, 0, group_index(C_IN_PORT));
    slots[C_IPV4_LEN] = vliw_slot(VOP_COPY, BSRC_ZERO, 0, 0, group_index(C_PKT_LEN));
    slots[C_VLAN0_TCI] = vliw_slot(VOP_COPY, BSRC_ZERO, 0, 0, group_index(C_EGRESS_PORT));
    slots[C_ETH_DST_LO] = vliw_slot(VOP_COPY, BSRC_ZERO, 0, 0, group_index(C_ENQ_TS_HI));
    slots[C_ETH_SRC_LO] = vliw_slot(VOP_COPY, BSRC_ZERO, 0, 0, group_index(C_ARRIVAL_HI));
    slots[C_IPV4_TOS] = vliw_slot(VOP_COPY, BSRC_ZERO, 0, 0, group_index(C_COPY));
    slots[C_IPV4_TTL] = vliw_slot(VOP_COPY, BSRC_ZERO, 0, 0, group_index(C_QUEUE));
    slots[C_IPV4_PROTO] = vliw_slot(VOP_COPY, BSRC_ZERO, 0, 0, group_index(C_IN_PARSE_ERR));
    slots[C_FLAGS] = vliw_slot(VOP_SHR, BSRC_IMM, 0, 16'h1, group_index(C_IPV4_TTL));
    slots[W_BASE+48] = vliw_slot(VOP_COPY, BSRC_ZERO, 0, 0, group_index(C_ENQ_TS_LO));
    slots[W_BASE+49] = vliw_slot(VOP_COPY, BSRC_ZERO, 0, 0, group_index(C_ARRIVAL_LO));
    slots[W_BASE+50] = vliw_slot(VOP_COPY, BSRC_ZERO, 0, 0, group_index(C_TS_LO));
    slots[W_BASE+51] = vliw_slot(VOP_COPY, BSRC_ZERO, 0, 0, group_index(C_MTIME_LO));
    slots[W_BASE+52] = vliw_slot(VOP_ADD, BSRC_IMM, 0, 16'h1, 48);
    slots[W_BASE+53] = vliw_slot(VOP_COPY, BSRC_ZERO, 0, 0, 50);
    miss_stage_prog(prog, slots, '0, EGRESS_TERN_STAGE);
    egress_tables_prog(prog);
  endfunction

  // the TM's groups and sessions; session 1 sends to the port that its originals mostly use
  localparam int unsigned SAME_PORT_SESSION = 1;
  localparam int unsigned SAME_PORT = 3;
  localparam int unsigned SESSION_PORTS[4] = '{0, SAME_PORT, 6, 7};

  function automatic tm_target_t target(int unsigned port, int unsigned queue, int unsigned rid);
    tm_target_t t;
    t.port  = PORT_W'(port);
    t.queue = QUEUE_W'(queue);
    t.rid   = RID_W'(rid);
    return t;
  endfunction

  function automatic void tm_tables();
    tb.u_tm.groups[1] = '{target(1, 0, 16'h0101), target(2, 1, 16'h0102), target(5, 0, 16'h0105)};
    tb.u_tm.groups[2] = '{target(0, 2, 16'h0200), target(4, 3, 16'h0201)};
    tb.u_tm.groups[3] = '{target(3, 0, 16'h0300), target(3, 0, 16'h0301), target(7, 1, 16'hFFFF)};
    tb.u_tm.sessions[SAME_PORT_SESSION] = target(SESSION_PORTS[1], 0, 0);
    tb.u_tm.sessions[2] = target(SESSION_PORTS[2], 1, 0);
    tb.u_tm.sessions[3] = target(SESSION_PORTS[3], 3, 0);
  endfunction

  // packets: untagged IPv4 and UDP, with the TM's decisions in header fields

  function automatic int unsigned draw_length();
    int unsigned pick;
    pick = $urandom_range(99, 0);
    if (pick < 55) return $urandom_range(300, 64);
    if (pick < 80) return $urandom_range(2000, 301);
    if (pick < 92) return $urandom_range(16369, 2001);
    return $urandom_range(MAX_QUEUED_LEN, 16370);
  endfunction

  // what the programs decide for a packet, from the stimulus and the tables as software holds
  // them
  typedef struct {
    bit [PORT_W-1:0]  port;
    bit [QUEUE_W-1:0] queue;
    bit [15:0]        mcast;
    bit [15:0]        mirror;
    bit               drop;
    int               tern_hit;
    bit               routed;
    bit               settled;
  } decision_t;

  function automatic decision_t ingress_decision(byte unsigned bytes[$]);
    decision_t        d;
    bit        [ 7:0] high;
    bit        [31:0] dst;
    d.port = PORT_W'(bytes[35] & 8'h07);
    d.queue = QUEUE_W'(bytes[15] & 8'h03);
    d.mcast = 16'(bytes[37] & 8'h03);
    d.mirror = 16'(bytes[19] & 8'h03);
    d.drop = bytes[22][0];
    d.tern_hit = -1;
    d.routed = 1'b0;
    d.settled = 1'b1;
    high = bytes[36];
    if (high == 8'hD0) begin
      d.drop = 1'b1;
      d.tern_hit = 0;
    end else if ((high & 8'hFE) == 8'hD2) begin
      d.mcast = 16'(TERN_MCAST_GROUP);
      d.tern_hit = 1;
    end else if ((high & 8'hF0) == 8'hD0) begin
      d.mirror   = 16'(TERN_MIRROR_SESSION);
      d.tern_hit = 2;
    end
    dst = bytes32(bytes, 30);
    if (churned.exists(dst)) begin
      d.settled = 1'b0;
    end else if (routes.exists(dst)) begin
      d.port   = routes[dst].port;
      d.queue  = routes[dst].queue;
      d.routed = 1'b1;
    end
    return d;
  endfunction

  // a packet queued by the ingress, dropped by the egress
  function automatic bit egress_drop(tm_copy_t c, byte unsigned queued[$]);
    return queued[26][1] || c.rid == DROPPED_RID || blocked.exists(bytes32(queued, 34));
  endfunction

  function automatic bit egress_settled(byte unsigned queued[$]);
    return !churned.exists(bytes32(queued, 34));
  endfunction

  task automatic send_packet();
    byte unsigned        bytes      [$];
    hdr_in_t             h;
    int unsigned         length;
    int unsigned         session;
    int unsigned         port;
    int unsigned         group;
    bit           [ 7:0] ttl;
    bit           [ 7:0] tos;
    bit           [ 7:0] dport_high;
    bit           [31:0] dst;
    decision_t           d;
    int unsigned         pick;
    int                  bad;
    bad = ($urandom_range(99, 0) < BAD_PCT) ? int'($urandom_range(2, 0)) : -1;
    length = (bad >= 0) ? $urandom_range(200, 64) : draw_length();
    session = ($urandom_range(99, 0) < 30) ? $urandom_range(3, 1) : 0;
    group = ($urandom_range(99, 0) < 20) ? $urandom_range(3, 1) : 0;
    port = $urandom_range(TM_PORTS - 1, 0);
    if (session == SAME_PORT_SESSION && group == 0 && $urandom_range(99, 0) < 80) port = SAME_PORT;
    ttl = 8'($urandom_range(255, 16)) & 8'hFC;
    if ($urandom_range(99, 0) < 5) ttl[0] = 1'b1;
    if ($urandom_range(99, 0) < 6) ttl[1] = 1'b1;
    tos  = 8'($urandom);

    // destinations: routes, addresses the egress drops, others
    pick = $urandom_range(99, 0);
    if (pick < 30) dst = ROUTE_BASE + 32'($urandom_range(ROUTE_ADDRESSES - 1, 0));
    else if (pick < 35) dst = BLOCKED_BASE + 32'($urandom_range(BLOCKED_COUNT, 0));
    else dst = {8'd192, 8'd168, 16'($urandom)};

    // a packet to a churned route keeps to the route ports whichever entry it meets, so that
    // the mirror copies that share their original's port stay known
    if (churned.exists(dst)) port = ROUTE_PORTS[$urandom_range(3, 0)];
    dport_high = 8'($urandom);
    if ($urandom_range(99, 0) < 12) dport_high = 8'hD0 | 8'($urandom_range(15, 0));

    // ethernet, ipv4 and udp headers, then the payload
    repeat (6) bytes.push_back(8'($urandom));
    repeat (6) bytes.push_back(8'($urandom));
    bytes.push_back(8'h08);
    bytes.push_back(8'h00);
    bytes.push_back(8'h45);
    bytes.push_back(tos);
    bytes.push_back(8'((length - 14) >> 8));
    bytes.push_back(8'(length - 14));
    bytes.push_back(8'($urandom));
    bytes.push_back(8'({$urandom_range(63, 0), 2'(session)}));
    bytes.push_back(8'h40);
    bytes.push_back(8'h00);
    bytes.push_back(ttl);
    bytes.push_back(8'd17);
    repeat (6) bytes.push_back(8'($urandom));
    for (int i = 3; i >= 0; i--) bytes.push_back(dst[8*i+:8]);
    bytes.push_back(8'($urandom));
    bytes.push_back(8'({$urandom_range(31, 0), 3'(port)}));
    bytes.push_back(dport_high);
    bytes.push_back(8'({$urandom_range(63, 0), 2'(group)}));
    bytes.push_back(8'((length - 34) >> 8));
    bytes.push_back(8'(length - 34));
    repeat (2) bytes.push_back(8'($urandom));
    while (bytes.size() < length) bytes.push_back(8'($urandom));

    d = ingress_decision(bytes);
    if (bad < 0) begin
      if (!d.drop && length + 4 > MAX_QUEUED_LEN) planned_oversize++;
      if (!d.drop && length + 4 <= MAX_QUEUED_LEN && d.mirror != 0 && d.mcast == 0 &&
        d.port == SESSION_PORTS[d.mirror])
        planned_same_port_mirror++;
      if (d.routed) planned_routed++;
      if (!d.settled) planned_churned++;
      if (d.tern_hit >= 0) planned_tern[d.tern_hit]++;
      if (blocked.exists(dst)) planned_blocked++;
    end

    h = '{default: '0};
    for (int i = 0; i < HDR_BYTES && i < length; i++) h.data[8*i+:8] = bytes[i];
    h.byte_count = HDR_LEN_W'((length > HDR_BYTES) ? HDR_BYTES : length);
    if (bad == 0) h.byte_count = '0;
    if (bad == 1) h.byte_count = HDR_LEN_W'($urandom_range((1 << HDR_LEN_W) - 1, HDR_BYTES + 1));
    if (bad == 2) h.byte_count = HDR_LEN_W'($urandom_range(HDR_BYTES, length + 1));
    if (bad >= 0) planned_bad[bad]++;
    h.pkt_len = PKT_LEN_W'(length);
    h.port = PORT_W'($urandom_range(63, 0));
    // the MAC's stamp, now and then a little behind the last one
    h.timestamp = tb.u_tm.now(tb.cycle) - TS_W'($urandom_range(3, 0));

    while (tb.u_src.send_q.size() >= 4) @(posedge tb.clk);
    tb.u_tm.orig_q.push_back(bytes);
    tb.u_src.push(h);
    sent++;
  endtask

  // What both programs do to each packet follows from the stimulus, the tables as the test wrote
  // them and the TM's record of the copy. These checks use neither model.

  longint stimulus_checks = 0;
  longint stimulus_errors = 0;

  function automatic void stimulus_check(bit ok, string msg);
    stimulus_checks++;
    if (!ok) begin
      stimulus_errors++;
      if (stimulus_errors <= 20) $error("test: %s", msg);
    end
  endfunction

  function automatic bit [15:0] bytes16(byte unsigned bytes[$], int unsigned at);
    return {bytes[at], bytes[at+1]};
  endfunction

  function automatic bit [31:0] bytes32(byte unsigned bytes[$], int unsigned at);
    return {bytes[at], bytes[at+1], bytes[at+2], bytes[at+3]};
  endfunction

  // ingress: a VLAN tag pushed after the source MAC, the TM's decisions from header fields
  function automatic void check_ingress(block_out_t o, byte unsigned original[$]);
    tm_meta_t  word;
    string     what;
    decision_t d;
    word = tm_meta_t'(o.seen.meta);
    what = $sformatf("ingress packet %0d:", o.seq);
    if (bad_header(o.hdr)) begin
      check_bad_ingress(o, word, what, original.size());
      return;
    end
    stimulus_check(
        word.payload_off == 42 && word.emitted_len == 46 && o.seen.hdr_len == 46 &&
                   word.parse_err == 0,
        $sformatf(
        "%s payload_off %0d, emitted_len %0d, length %0d, parse error %0d",
        what,
        word.payload_off,
        word.emitted_len,
        o.seen.hdr_len,
        word.parse_err
        ));
    for (int i = 0; i < 12; i++) begin
      stimulus_check(o.seen.hdr[8*i+:8] == original[i], $sformatf("%s MAC byte %0d", what, i));
    end
    stimulus_check(
        {o.seen.hdr[8*12+:8], o.seen.hdr[8*13+:8]} == 16'h8100 &&
                   {o.seen.hdr[8*14+:8], o.seen.hdr[8*15+:8]} == PUSHED_VID &&
                   {o.seen.hdr[8*16+:8], o.seen.hdr[8*17+:8]} == 16'h0800,
        $sformatf("%s VLAN tag", what));
    for (int i = 14; i < 42; i++) begin
      stimulus_check(o.seen.hdr[8*(i+4)+:8] == original[i], $sformatf(
                     "%s header byte %0d moved to %0d", what, i, i + 4));
    end
    d = ingress_decision(original);
    if (d.settled) begin
      stimulus_check(word.egress_port == d.port, $sformatf(
                     "%s egress_port %0d, expected %0d", what, word.egress_port, d.port));
      stimulus_check(word.egress_queue == d.queue, $sformatf(
                     "%s egress_queue %0d, expected %0d", what, word.egress_queue, d.queue));
    end
    stimulus_check(word.mcast == d.mcast, $sformatf(
                   "%s mcast %0d, expected %0d", what, word.mcast, d.mcast));
    stimulus_check(word.mirror == d.mirror, $sformatf(
                   "%s mirror %0d, expected %0d", what, word.mirror, d.mirror));
    stimulus_check(word.drop == d.drop, $sformatf("%s drop %0d", what, word.drop));
    stimulus_check(
        word.in_port == o.hdr.port && word.pkt_len == PKT_LEN_W'(original.size()) &&
                   word.timestamp == o.hdr.timestamp,
        $sformatf("%s in_port, pkt_len or timestamp", what));
    stimulus_check(word.user[0] == bytes32(original, 26) && word.user[1] == bytes32(original, 30
                   ) && word.user[2] == 32'hB21D_6E00 && word.user[3] == o.hdr.timestamp[31:0],
                   $sformatf("%s user words", what));
  endfunction

  function automatic bit bad_header(hdr_in_t h);
    return h.byte_count == 0 || h.byte_count > HDR_BYTES || h.byte_count > h.pkt_len;
  endfunction

  // a bad header is not parsed, so only what the ingress writes can be foretold; the TM's
  // count of mirror copies on their original's port takes such a packet from its checked word
  function automatic void check_bad_ingress(block_out_t o, tm_meta_t word, string what,
                                            int unsigned length);
    stimulus_check(
        word.parse_err == PARSE_ERR_BAD_HDR && word.payload_off == 0, $sformatf(
        "%s bad header: parse error %0d, payload_off %0d", what, word.parse_err, word.payload_off));
    stimulus_check(
        word.in_port == o.hdr.port && word.pkt_len == PKT_LEN_W'(length) &&
                   word.timestamp == o.hdr.timestamp,
        $sformatf("%s bad header: in_port, pkt_len or timestamp", what));
    stimulus_check(word.user[2] == 32'hB21D_6E00 && word.user[3] == o.hdr.timestamp[31:0],
                   $sformatf("%s bad header: user words", what));
    if (!word.drop && word.mirror >= 1 && word.mirror <= 3 && word.mcast == 0 &&
        word.egress_port == SESSION_PORTS[word.mirror])
      planned_same_port_mirror++;
  endfunction

  // egress: the TM's record of the copy written into the header and the user words
  function automatic void check_egress(block_out_t o, tm_copy_t c, tm_packet_t p);
    tm_meta_t        word;
    tm_meta_t        ingress_word;
    string           what;
    bit       [15:0] queued_len;
    bit              bad;
    word = tm_meta_t'(o.seen.meta);
    ingress_word = tm_meta_t'(p.meta);
    queued_len = 16'(p.bytes.size());
    what = $sformatf("egress packet %0d (copy %0d of packet %0d):", o.seq, c.copy, c.packet);
    bad = ingress_word.parse_err != 0;
    if (egress_settled(p.bytes) && !bad)
      stimulus_check(word.drop == egress_drop(c, p.bytes), $sformatf("%s drop %0d", what, word.drop
                     ));
    stimulus_check(
        word.egress_port == c.port && word.egress_queue == c.queue &&
                   word.mcast == ingress_word.mcast && word.mirror == ingress_word.mirror &&
                   word.in_port == ingress_word.in_port && word.pkt_len == PKT_LEN_W'(queued_len) &&
                   word.timestamp == c.deq_timestamp && (bad || word.parse_err == 0),
        $sformatf("%s metadata fields", what));
    stimulus_check(
        word.user[0] == c.enq_timestamp[31:0] &&
                   word.user[1] == ingress_word.timestamp[31:0] &&
                   word.user[2] == c.deq_timestamp[31:0] &&
                   word.user[4] == ingress_word.user[0] + 32'd1 &&
                   word.user[5] == ingress_word.user[2] &&
                   word.user[6] == ingress_word.user[6] && word.user[7] == ingress_word.user[7],
        $sformatf("%s user words", what));
    if (word.drop || bad) return;
    stimulus_check(o.seen.hdr_len == 46 && word.payload_off == 46, $sformatf(
                   "%s length %0d, payload_off %0d", what, o.seen.hdr_len, word.payload_off));
    stimulus_check(
        o.seen.hdr[8*4+:16] == {c.enq_timestamp[39:32], c.enq_timestamp[47:40]} &&
                   o.seen.hdr[8*10+:16] ==
                   {ingress_word.timestamp[39:32], ingress_word.timestamp[47:40]},
        $sformatf("%s times in the MAC addresses", what));
    stimulus_check(bytes16(p.bytes, 12) == 16'h8100 && bytes16(p.bytes, 16) == 16'h0800, $sformatf(
                   "%s queued VLAN tag", what));
    stimulus_check({o.seen.hdr[8*14+:8], o.seen.hdr[8*15+:8]} == 16'(c.port), $sformatf(
                   "%s port in the VLAN tag", what));
    stimulus_check(o.seen.hdr[8*19+:8] == 8'(c.copy), $sformatf("%s kind of copy", what));
    stimulus_check({o.seen.hdr[8*20+:8], o.seen.hdr[8*21+:8]} == queued_len, $sformatf(
                   "%s queued length", what));
    stimulus_check({o.seen.hdr[8*22+:8], o.seen.hdr[8*23+:8]} == 16'(ingress_word.in_port),
                   $sformatf("%s ingress port", what));
    stimulus_check(o.seen.hdr[8*26+:8] == c.queue && o.seen.hdr[8*27+:8] == 8'h00, $sformatf(
                   "%s queue and ingress parse error", what));
    stimulus_check(
        {o.seen.hdr[8*28+:8], o.seen.hdr[8*29+:8]} == c.enq_depth &&
                   {o.seen.hdr[8*42+:8], o.seen.hdr[8*43+:8]} == c.deq_depth,
        $sformatf("%s queue depths", what));
    stimulus_check({o.seen.hdr[8*44+:8], o.seen.hdr[8*45+:8]} == c.rid, $sformatf(
                   "%s replication id", what));
  endfunction

  // every register cell of both blocks against the models

`ifdef VERILATOR
  import "DPI-C" function int pzl_peek_row(
    input  int              stage,
    input  int              unit,
    input  int              row,
    output bit [COPY_W-1:0] value
  );

  // the peek keeps the egress block's copies from stage 16 on
  localparam int unsigned PEEK_EGRESS_STAGE = 16;

  function automatic logic [COPY_W-1:0] copied_row(int unsigned block, int unsigned stage,
                                                   int unsigned t, int unsigned row);
    bit [COPY_W-1:0] value;
    if (pzl_peek_row(stage + block * PEEK_EGRESS_STAGE, t, row, value) == 0) begin
      tb_error($sformatf(
               "%s: stage %0d table %0d row %0d has no copy",
               BLOCK_NAMES[block],
               stage,
               STATEFUL_TABLES[t],
               row
               ));
      return 'x;
    end
    return value;
  endfunction
`endif

  function automatic void compare_row(int unsigned block, int unsigned stage, int unsigned t,
                                      int unsigned row, logic [COPY_W-1:0] seen,
                                      bit [COPY_W-1:0] expected);
    rows_compared++;
    if (expected != '0) rows_nonzero++;
    if (seen !== expected) begin
      rows_bad++;
      if (rows_bad <= 20)
        tb_error($sformatf(
                 "%s: stage %0d table %0d row %0d holds %0h, model %0h",
                 BLOCK_NAMES[block],
                 stage,
                 STATEFUL_TABLES[t],
                 row,
                 seen,
                 expected
                 ));
    end
  endfunction

  function automatic bit [COPY_W-1:0] model_row(int unsigned block, int unsigned stage,
                                                int unsigned t, int unsigned row);
    case (t)
      0: return COPY_W'(block_model(block).salu_row(stage, 0, row));
      1: return COPY_W'(block_model(block).salu_row(stage, 1, row));
      2: return COPY_W'(block_model(block).counter_row(stage, row));
      default: return COPY_W'(block_model(block).meter_row(stage, row));
    endcase
  endfunction

`ifdef VERILATOR
  task automatic compare_arrays();
    /*verilator no_inline_task*/
    // a copy trails the write of its row by one clock
    repeat (2) @(posedge tb.clk);
    for (int b = 0; b < 2; b++) begin
      for (int k = 0; k < NUM_STAGES; k++) begin
        for (int r = 0; r < SALU_ROWS; r++) begin
          compare_row(b, k, 0, r, copied_row(b, k, 0, r), model_row(b, k, 0, r));
          compare_row(b, k, 1, r, copied_row(b, k, 1, r), model_row(b, k, 1, r));
        end
        for (int r = 0; r < COUNTER_ROWS; r++)
        compare_row(b, k, 2, r, copied_row(b, k, 2, r), model_row(b, k, 2, r));
        for (int r = 0; r < METER_ROWS; r++)
        compare_row(b, k, 3, r, copied_row(b, k, 3, r), model_row(b, k, 3, r));
      end
    end
  endtask
`else
  event compare_start;
  int   compare_done = 0;

  for (genvar k = 0; k < NUM_STAGES; k++) begin : g_arrays
    always @(compare_start) begin
      for (int r = 0; r < SALU_ROWS; r++) begin
        compare_row(INGRESS_BLOCK, k, 0, r,
                    COPY_W'(tb.u_ingress_block.u_core.g_stage[k].u_stage.u_state.u_salu0.u_ram.g_flop.mem_r[r]),
                    model_row(INGRESS_BLOCK, k, 0, r));
        compare_row(INGRESS_BLOCK, k, 1, r,
                    COPY_W'(tb.u_ingress_block.u_core.g_stage[k].u_stage.u_state.u_salu1.u_ram.g_flop.mem_r[r]),
                    model_row(INGRESS_BLOCK, k, 1, r));
        compare_row(EGRESS_BLOCK, k, 0, r,
                    COPY_W'(tb.u_egress_block.u_core.g_stage[k].u_stage.u_state.u_salu0.u_ram.g_flop.mem_r[r]),
                    model_row(EGRESS_BLOCK, k, 0, r));
        compare_row(EGRESS_BLOCK, k, 1, r,
                    COPY_W'(tb.u_egress_block.u_core.g_stage[k].u_stage.u_state.u_salu1.u_ram.g_flop.mem_r[r]),
                    model_row(EGRESS_BLOCK, k, 1, r));
      end
      for (int r = 0; r < COUNTER_ROWS; r++) begin
        compare_row(INGRESS_BLOCK, k, 2, r,
                    COPY_W'(tb.u_ingress_block.u_core.g_stage[k].u_stage.u_state.u_counter.u_ram.g_flop.mem_r[r]),
                    model_row(INGRESS_BLOCK, k, 2, r));
        compare_row(EGRESS_BLOCK, k, 2, r,
                    COPY_W'(tb.u_egress_block.u_core.g_stage[k].u_stage.u_state.u_counter.u_ram.g_flop.mem_r[r]),
                    model_row(EGRESS_BLOCK, k, 2, r));
      end
      for (int r = 0; r < METER_ROWS; r++) begin
        compare_row(INGRESS_BLOCK, k, 3, r,
                    COPY_W'(tb.u_ingress_block.u_core.g_stage[k].u_stage.u_state.u_meter.u_ram.g_flop.mem_r[r]),
                    model_row(INGRESS_BLOCK, k, 3, r));
        compare_row(EGRESS_BLOCK, k, 3, r,
                    COPY_W'(tb.u_egress_block.u_core.g_stage[k].u_stage.u_state.u_meter.u_ram.g_flop.mem_r[r]),
                    model_row(EGRESS_BLOCK, k, 3, r));
      end
      compare_done++;
    end
  end

  task automatic compare_arrays();
    compare_done = 0;
    ->compare_start;
    wait (compare_done == NUM_STAGES);
  endtask
`endif

  function automatic int unsigned table_words(table_e tbl);
    case (tbl)
      TBL_SALU0, TBL_SALU1: return SALU_ROW_W / 32;
      TBL_COUNTER: return COUNTER_ROW_W / 32;
      default: return METER_ROW_W / 32;
    endcase
  endfunction

  // rows that packets changed, also read through the control port
  task automatic read_touched(input int unsigned block);
    /*verilator no_inline_task*/
    int unsigned rows[$];
    for (int k = 0; k < NUM_STAGES; k++) begin
      foreach (STATEFUL_TABLES[t]) begin
        block_model(block).touched_rows(k, STATEFUL_TABLES[t], rows);
        foreach (rows[i])
        table_read(block, k, STATEFUL_TABLES[t], rows[i], table_words(STATEFUL_TABLES[t]));
      end
    end
  endtask

  // table writes under traffic

  // commands one at a time, as software waits for each before staging the next
  task automatic issue(input int unsigned block, input prog_t prog);
    /*verilator no_inline_task*/
    reg_write_t writes[$];
    prog_t      one;
    foreach (prog[n]) begin
      one = '{prog[n]};
      writes.delete();
      expand(one, writes);
      foreach (writes[i]) wr(block, writes[i].addr, writes[i].data);
      if (prog[n].kind == ITEM_CMD) wait_cmd_idle(block);
    end
  endtask

  // one change: a route inserted, deleted or given new action data, or the extra egress
  // address inserted or deleted
  task automatic churn_once();
    /*verilator no_inline_task*/
    prog_t              prog;
    int unsigned        index;
    bit          [31:0] addr;
    route_t             r;
    if ($urandom_range(3, 0) == 0) begin
      addr = BLOCKED_BASE + 32'(BLOCKED_COUNT);
      if (blocked.exists(addr)) begin
        void'(blocked_table.remove(prog, EXACT_KEY_W'(addr)));
        blocked.delete(addr);
      end else begin
        void'(blocked_table.insert(prog, EXACT_KEY_W'(addr), SYS_ACT_DROP, 0, 0));
        blocked[addr] = 1'b1;
      end
      issue(EGRESS_BLOCK, prog);
      churn_ops[3]++;
      return;
    end
    index = $urandom_range(ROUTE_ADDRESSES - 1, ROUTE_STATIC);
    addr = ROUTE_BASE + 32'(index);
    r.port = PORT_W'(route_port(index));
    r.queue = QUEUE_W'($urandom_range(TM_QUEUES - 1, 0));
    if (!routes.exists(addr)) begin
      route_prog(prog, index, r);
      churn_ops[0]++;
    end else if ($urandom_range(1, 0) == 0) begin
      void'(route_table.remove(prog, EXACT_KEY_W'(addr)));
      routes.delete(addr);
      churn_ops[1]++;
    end else begin
      ad_prog(prog, INGRESS_EXACT_STAGE, ROUTE_AD_BASE + index, route_ad(r));
      routes[addr] = r;
      churn_ops[2]++;
    end
    issue(INGRESS_BLOCK, prog);
  endtask

  task automatic churn(input int unsigned packets);
    /*verilator no_inline_task*/
    longint next = CHURN_EVERY;
    while (sent < longint'(packets)) begin
      if (sent >= next) begin
        churn_once();
        next = sent + CHURN_EVERY;
      end else begin
        @(posedge tb.clk);
      end
    end
  endtask

  // run

  task automatic start_blocks();
    /*verilator no_inline_task*/
    prog_t prog_ingress;
    prog_t prog_egress;
    tb.block_reset(8);
    fork
      rd_expect(INGRESS_BLOCK, GLOBAL_BASE + 20'(REG_ID), ID_VALUE, "ID");
      rd_expect(EGRESS_BLOCK, GLOBAL_BASE + 20'(REG_ID), ID_EGRESS_VALUE, "ID");
    join
    ingress_prog(prog_ingress);
    egress_prog(prog_egress);
    fork
      begin
        run_program(INGRESS_BLOCK, prog_ingress);
        wait_status(INGRESS_BLOCK, STATUS_INIT_DONE_BIT, "init_done");
        wait_cmd_idle(INGRESS_BLOCK);
        wait_status(INGRESS_BLOCK, STATUS_IDLE_BIT, "idle");
        wr(INGRESS_BLOCK, GLOBAL_BASE + 20'(REG_CTRL), 32'(1) << CTRL_ENABLE_BIT);
      end
      begin
        run_program(EGRESS_BLOCK, prog_egress);
        wait_status(EGRESS_BLOCK, STATUS_INIT_DONE_BIT, "init_done");
        wait_cmd_idle(EGRESS_BLOCK);
        wait_status(EGRESS_BLOCK, STATUS_IDLE_BIT, "idle");
        wr(EGRESS_BLOCK, GLOBAL_BASE + 20'(REG_CTRL), 32'(1) << CTRL_ENABLE_BIT);
      end
    join
    $display("test: both blocks programmed and enabled at clock %0d", tb.cycle);
  endtask

  function automatic bit all_done();
    return tb.u_src.send_q.size() == 0 && tb.u_sb_ingress.accepted_q.size() == 0 &&
        tb.u_sb_ingress.exp_q.size() == 0 && tb.u_sb_ingress.out_q.size() == 0 &&
        tb.u_tm.orig_q.size() == 0 && tb.u_tm.held_packets() == 0 &&
        tb.u_sb_egress.accepted_q.size() == 0 && tb.u_sb_egress.exp_q.size() == 0 &&
        tb.u_sb_egress.out_q.size() == 0;
  endfunction

  task automatic drain(input longint limit);
    /*verilator no_inline_task*/
    longint start_cycle = tb.cycle;
    while (!all_done() && tb.cycle - start_cycle < limit) @(posedge tb.clk);
    expect_that(all_done(), $sformatf(
                "not drained: %0d to send, %0d held by the TM, %0d queued, %0d in the egress",
                tb.u_src.send_q.size(),
                tb.u_tm.held_packets(),
                tb.u_tm.queued_copies(),
                tb.u_sb_egress.exp_q.size()
                ));
    repeat (20) @(posedge tb.clk);
  endtask

  // digest records of one block in order against its model
  function automatic void compare_digests(int unsigned block);
    digest_rec_t seen_q          [$];
    digest_rec_t expected_q      [$];
    int unsigned bad_records = 0;
    if (block == INGRESS_BLOCK) begin
      seen_q = tb.u_sink_ingress.rec_q;
      expected_q = tb.u_sb_ingress.dig_q;
    end else begin
      seen_q = tb.u_sink_egress.rec_q;
      expected_q = tb.u_sb_egress.dig_q;
    end
    expect_that(
        seen_q.size() == expected_q.size(), $sformatf(
        "%s: %0d digest records, model %0d", BLOCK_NAMES[block], seen_q.size(), expected_q.size()));
    if (tb.u_sb_ingress.selftest && expected_q.size() != 0) expected_q[0].bytes[0] ^= 8'h01;
    for (int i = 0; i < seen_q.size() && i < expected_q.size(); i++) begin
      digests_compared++;
      if (seen_q[i].bytes != expected_q[i].bytes) begin
        bad_records++;
        if (bad_records <= 5) begin
          string text = "";
          for (int b = 0; b < seen_q[i].bytes.size(); b++)
          text = {text, $sformatf(" %02h", seen_q[i].bytes[b])};
          text = {text, " /"};
          for (int b = 0; b < expected_q[i].bytes.size(); b++)
          text = {text, $sformatf(" %02h", expected_q[i].bytes[b])};
          $display("test: %s digest %0d (seen / model):%s", BLOCK_NAMES[block], i, text);
        end
      end
    end
    expect_that(bad_records == 0, $sformatf(
                "%s: %0d digest records differ from the model", BLOCK_NAMES[block], bad_records));
  endfunction

  task automatic check_block_registers(input int unsigned block);
    /*verilator no_inline_task*/
    logic        [31:0] value;
    longint             ins;
    longint             outs;
    longint             outstanding;
    int unsigned        bad_sent;
    ins = (block == INGRESS_BLOCK) ? tb.u_sb_ingress.pkts_in : tb.u_sb_egress.pkts_in;
    outs = (block == INGRESS_BLOCK) ? tb.u_sb_ingress.pkts_out : tb.u_sb_egress.pkts_out;
    outstanding = (block == INGRESS_BLOCK) ? tb.u_tm.granted - tb.u_tm.received :
        tb.u_tm.tx_granted - tb.u_tm.tx_received;
    rd_expect(block, GLOBAL_BASE + 20'(REG_PKT_IN), 32'(ins), "PKT_IN");
    rd_expect(block, GLOBAL_BASE + 20'(REG_PKT_OUT), 32'(outs), "PKT_OUT");
    rd(block, GLOBAL_BASE + 20'(REG_CREDITS), value);
    expect_that(longint'(value) == outstanding, $sformatf(
                "%s: CREDITS %0d, %0d outstanding", BLOCK_NAMES[block], value, outstanding));
    bad_sent = (block == INGRESS_BLOCK) ? planned_bad[0] + planned_bad[1] + planned_bad[2] : 0;
    rd_expect(block, GLOBAL_BASE + 20'(REG_ERR_STATUS),
              (bad_sent != 0) ? 32'(1) << ERR_BAD_HDR_BIT : 32'h0, "ERR_STATUS");
    rd_expect(block, GLOBAL_BASE + 20'(REG_BAD_HDR), 32'(bad_sent), "BAD_HDR");
    rd_expect(block, GLOBAL_BASE + 20'(REG_ID),
              (block == INGRESS_BLOCK) ? ID_VALUE : ID_EGRESS_VALUE, "ID");
  endtask

  task automatic test_system();
    /*verilator no_inline_task*/
    int unsigned packets;
    longint      errors;
    longint      traffic_start;
    packets = 300;
    void'($value$plusargs("packets=%d", packets));
    if ($test$plusargs("time_wrap")) tb.u_tm.time_base = 48'hFFFF_FFFF_B1E0;
    else tb.u_tm.time_base = 48'h0012_3456_0000;
    tb.u_tm.places = 256;
    tb.u_tm.credit_pct = 90;
    tb.u_tm.tx_places = 48;
    tb.u_tm.tx_credit_pct = 85;
    tb.u_tm.tx_hold_max = 30;
    tb.u_tm.deq_gap_pct = 20;
    tb.u_src.gap_pct = 10;
    tm_tables();

    start_blocks();
    for (int i = ROUTE_STATIC; i < ROUTE_ADDRESSES; i++) churned[ROUTE_BASE+32'(i)] = 1'b1;
    churned[BLOCKED_BASE+32'(BLOCKED_COUNT)] = 1'b1;
    traffic_start = tb.cycle;
    fork
      for (int unsigned i = 0; i < packets; i++) begin
        send_packet();
        // the dequeue side slows for a while, so that queues fill
        if (i == packets / 3) tb.u_tm.deq_gap_pct = 85;
        if (i == packets / 2) tb.u_tm.deq_gap_pct = 5;
      end
      churn(packets);
    join
    drain(200000 + 200 * longint'(packets));
    $display("test: traffic took %0d clocks", tb.cycle - traffic_start);

    check_block_registers(INGRESS_BLOCK);
    check_block_registers(EGRESS_BLOCK);
    compare_digests(INGRESS_BLOCK);
    compare_digests(EGRESS_BLOCK);
    compare_arrays();
    read_touched(INGRESS_BLOCK);
    read_touched(EGRESS_BLOCK);

    // what the run covered
    expect_that(tb.u_sb_ingress.compared == longint'(packets), $sformatf(
                "ingress compared %0d of %0d", tb.u_sb_ingress.compared, packets));
    expect_that(tb.u_sb_egress.compared == tb.u_tm.dequeued, $sformatf(
                "egress compared %0d, TM dequeued %0d", tb.u_sb_egress.compared, tb.u_tm.dequeued));
    expect_that(tb.u_tm.transmitted + tb.u_tm.egress_drops == tb.u_tm.dequeued,
                "every dequeued copy sent or dropped");
    expect_that(
        tb.u_tm.copies[COPY_ORIGINAL] + tb.u_tm.copies[COPY_MCAST] +
                tb.u_tm.copies[COPY_MIRROR] == tb.u_tm.dequeued,
        "every queued copy dequeued");
    expect_that(tb.u_tm.oversize_drops == planned_oversize, $sformatf(
                "%0d packets dropped past %0d bytes, %0d planned",
                tb.u_tm.oversize_drops,
                MAX_QUEUED_LEN,
                planned_oversize
                ));
    expect_that(tb.u_tm.same_port_mirrors == planned_same_port_mirror, $sformatf(
                "%0d mirror copies on the original's port, %0d planned",
                tb.u_tm.same_port_mirrors,
                planned_same_port_mirror
                ));
    if (packets >= 200) begin
      expect_that(
          tb.u_tm.oversize_drops > 0 && tb.u_tm.ingress_drops > 0 && tb.u_tm.egress_drops > 0,
          "drops of every kind");
      expect_that(
          tb.u_tm.copies[COPY_MCAST] > 0 && tb.u_tm.copies[COPY_MIRROR] > 0 &&
                  tb.u_tm.same_port_mirrors > 0,
          "multicast and mirror copies");
    end
    if (packets >= 200) begin
      expect_that(planned_routed != 0, "no packet routed by the ingress exact table");
      expect_that(planned_blocked != 0, "no packet to an address that the egress drops");
      foreach (planned_tern[i])
      expect_that(planned_tern[i] != 0, $sformatf("no packet for ternary entry %0d", i));
      foreach (churn_ops[i])
      expect_that(churn_ops[i] != 0, $sformatf("no table change of kind %0d under traffic", i));
      expect_that(planned_churned != 0, "no packet to a churned address");
    end
    if ($test$plusargs("time_wrap"))
      expect_that(tb.u_tm.now(tb.cycle) < tb.u_tm.time_base, "time stamps never wrapped");
    expect_that(rows_nonzero >= 4, $sformatf("%0d register rows hold state", rows_nonzero));
    expect_that(
        tb.u_sb_ingress.issued_q.size() == 0 && tb.u_sb_egress.issued_q.size() == 0 &&
            tb.u_sb_ingress.writes_compared + tb.u_sb_egress.writes_compared == writes_noted &&
            writes_noted != 0,
        $sformatf(
        "%0d table writes issued, %0d and %0d write slots compared",
        writes_noted,
        tb.u_sb_ingress.writes_compared,
        tb.u_sb_egress.writes_compared
        ));
    if (packets >= 200) begin
      expect_that(tb.u_sb_ingress.dig_expected != 0 && tb.u_sb_egress.dig_expected != 0,
                  "digest records from both programs");
      foreach (planned_bad[i])
      expect_that(planned_bad[i] != 0, $sformatf("no bad header of kind %0d", i));
    end
    $display(
        "test: %0d bad headers (byte count 0, above %0d, above the packet length), %0d and %0d digest records, %0d compared",
        planned_bad[0] + planned_bad[1] + planned_bad[2], HDR_BYTES, tb.u_sink_ingress.records,
        tb.u_sink_egress.records, digests_compared);

    $display("test: packets sent %0d, ingress compared %0d, latency %0d..%0d", sent,
             tb.u_sb_ingress.compared, tb.u_sb_ingress.lat_min, tb.u_sb_ingress.lat_max);
    $display(
        "test: TM enqueued %0d, ingress drops %0d, oversize drops %0d, copies %0d original %0d multicast %0d mirror (%0d on the original's port), deepest queue %0d cells, longest packet %0d bytes",
        tb.u_tm.enqueued, tb.u_tm.ingress_drops, tb.u_tm.oversize_drops,
        tb.u_tm.copies[COPY_ORIGINAL], tb.u_tm.copies[COPY_MCAST], tb.u_tm.copies[COPY_MIRROR],
        tb.u_tm.same_port_mirrors, tb.u_tm.max_cells, tb.u_tm.longest_queued);
    $display(
        "test: egress compared %0d, latency %0d..%0d, transmitted %0d (%0d bytes), egress drops %0d",
        tb.u_sb_egress.compared, tb.u_sb_egress.lat_min, tb.u_sb_egress.lat_max,
        tb.u_tm.transmitted, tb.u_tm.wire_bytes, tb.u_tm.egress_drops);
    $display(
        "test: planned %0d routed, %0d ternary drops, %0d ternary multicasts, %0d ternary mirrors, %0d to egress-dropped addresses",
        planned_routed, planned_tern[0], planned_tern[1], planned_tern[2], planned_blocked);
    $display(
        "test: under traffic %0d route inserts, %0d deletes, %0d action-data changes, %0d egress table changes, %0d packets to churned addresses",
        churn_ops[0], churn_ops[1], churn_ops[2], churn_ops[3], planned_churned);
    $display("test: %0d table writes issued, %0d and %0d write slots compared", writes_noted,
             tb.u_sb_ingress.writes_compared, tb.u_sb_egress.writes_compared);
    $display("test: %0d register rows compared, %0d hold state, %0d differ, %0d rows read back",
             rows_compared, rows_nonzero, rows_bad, touched_reads);

    expect_that(stimulus_checks > 0, "no check against the stimulus ran");
    $display("test: %0d checks against the stimulus and the TM's records, %0d failed",
             stimulus_checks, stimulus_errors);

    errors = test_errors + stimulus_errors + tb.u_sb_ingress.errors() + tb.u_sb_egress.errors() +
        tb.u_tm.tm_errors + tb.u_tm.wire_mismatches + tb.u_sink_ingress.rule_errors +
        tb.u_sink_egress.rule_errors + tb_error_count;
    if (errors == 0 && test_checks > 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  endtask

  initial begin
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    $display("test: %s seed %0d", test_name, seed);
    test_system();
  end

endmodule
