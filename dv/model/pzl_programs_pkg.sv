package pzl_programs_pkg;

  import pzl_pkg::*;
  import pzl_phv_pkg::*;
  import pzl_cfg_pkg::*;
  import pzl_model_pkg::*;

  typedef enum int {
    ITEM_REG,
    ITEM_CMD
  } item_kind_e;

  // one register write, or one command issued through the staging registers
  typedef struct {
    item_kind_e              kind;
    bit [AXIL_ADDR_W-1:0]    addr;
    bit [31:0]               data;
    ctrl_op_e                op;
    bit [3:0]                stage;
    table_e                  tbl;
    bit [CTRL_ADDR_W-1:0]    cmd_addr;
    bit [CTRL_DATA_BITS-1:0] cmd_data;
    int unsigned             words;
  } prog_item_t;

  typedef prog_item_t prog_t[$];

  typedef struct {
    bit [AXIL_ADDR_W-1:0] addr;
    bit [31:0]            data;
  } reg_write_t;

  // parse graph states
  localparam bit [7:0] ST_ETH = 8'h10;
  localparam bit [7:0] ST_VLAN0 = 8'h11;
  localparam bit [7:0] ST_VLAN1 = 8'h12;
  localparam bit [7:0] ST_MPLS = 8'h20;
  localparam bit [7:0] ST_MPLS_LOOP = 8'h2C;
  localparam bit [7:0] ST_IPV4 = 8'h30;
  localparam bit [7:0] ST_IPV4_REST = 8'h40;
  localparam bit [7:0] ST_IPV6 = 8'h50;
  localparam bit [7:0] ST_TCP = 8'h60;
  localparam bit [7:0] ST_UDP = 8'h61;
  localparam bit [7:0] ST_END = 8'hFF;
  localparam bit [7:0] ETH_TYPE_LA_OFFSET = 8'd12;
  localparam int unsigned MPLS_LABELS = 12;
  localparam int unsigned IPV4_MAX_OPTION_WORDS = 10;

  // container allocation of the parse graph
  localparam int unsigned C_ETH_DST_HI = W_BASE + 0;
  localparam int unsigned C_ETH_DST_LO = H_BASE + 0;
  localparam int unsigned C_ETH_SRC_HI = W_BASE + 1;
  localparam int unsigned C_ETH_SRC_LO = H_BASE + 1;
  localparam int unsigned C_ETH_TYPE = H_BASE + 2;
  localparam int unsigned C_VLAN0_TCI = H_BASE + 3;
  localparam int unsigned C_VLAN0_TYPE = H_BASE + 4;
  localparam int unsigned C_VLAN1_TCI = H_BASE + 5;
  localparam int unsigned C_VLAN1_TYPE = H_BASE + 6;
  localparam int unsigned C_MPLS0 = W_BASE + 2;
  localparam int unsigned C_IPV4_VER_IHL = B_BASE + 0;
  localparam int unsigned C_IPV4_TOS = B_BASE + 1;
  localparam int unsigned C_IPV4_LEN = H_BASE + 7;
  localparam int unsigned C_IPV4_ID = H_BASE + 8;
  localparam int unsigned C_IPV4_FRAG = H_BASE + 9;
  localparam int unsigned C_IPV4_TTL = B_BASE + 2;
  localparam int unsigned C_IPV4_PROTO = B_BASE + 3;
  localparam int unsigned C_IPV4_CSUM = H_BASE + 10;
  localparam int unsigned C_IPV4_SRC = W_BASE + 14;
  localparam int unsigned C_IPV4_DST = W_BASE + 15;
  localparam int unsigned C_IPV4_OPT0 = W_BASE + 16;
  localparam int unsigned C_IPV6_FLOW = W_BASE + 26;
  localparam int unsigned C_IPV6_LEN = H_BASE + 11;
  localparam int unsigned C_IPV6_NEXT = B_BASE + 4;
  localparam int unsigned C_IPV6_HOPS = B_BASE + 5;
  localparam int unsigned C_IPV6_SRC0 = W_BASE + 27;
  localparam int unsigned C_IPV6_DST0 = W_BASE + 31;
  localparam int unsigned C_TCP_SPORT = H_BASE + 12;
  localparam int unsigned C_TCP_DPORT = H_BASE + 13;
  localparam int unsigned C_TCP_SEQ = W_BASE + 35;
  localparam int unsigned C_TCP_ACK = W_BASE + 36;
  localparam int unsigned C_TCP_FLAGS = H_BASE + 14;
  localparam int unsigned C_TCP_WINDOW = H_BASE + 15;
  localparam int unsigned C_TCP_CSUM = H_BASE + 16;
  localparam int unsigned C_TCP_URG = H_BASE + 17;
  localparam int unsigned C_UDP_SPORT = H_BASE + 18;
  localparam int unsigned C_UDP_DPORT = H_BASE + 19;
  localparam int unsigned C_UDP_LEN = H_BASE + 20;
  localparam int unsigned C_UDP_CSUM = H_BASE + 21;

  // l2/l3 program layout
  localparam int unsigned STAGE_ROUTER_MAC = 0;
  localparam int unsigned STAGE_L2 = 1;
  localparam int unsigned STAGE_IPV4 = 2;
  localparam int unsigned STAGE_IPV6 = 4;
  localparam bit [4:0] ACT_NOP = 5'd0;
  localparam bit [4:0] ACT_FORWARD = 5'd1;
  localparam bit [4:0] ACT_DROP = 5'd2;
  localparam bit [31:0] L2L3_SEED[NUM_STAGES] = '{
      32'h1357_9BDF,
      32'h2468_ACE0,
      32'hDEAD_BEEF,
      32'h0,
      32'h0BAD_F00D,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0
  };

  // action-data fields of the forward actions
  localparam int unsigned AD_W_DMAC_HI = 0;
  localparam int unsigned AD_H_DMAC_LO = 2;
  localparam int unsigned AD_W_SMAC_HI = 2;
  localparam int unsigned AD_H_SMAC_LO = 6;
  localparam int unsigned AD_H_PORT = 7;

  // item builders

  function automatic prog_item_t reg_item(bit [AXIL_ADDR_W-1:0] addr, bit [31:0] data);
    prog_item_t item;
    item = '{ITEM_REG, '0, '0, OP_NOP, '0, TBL_EXACT, '0, '0, 0};
    item.kind = ITEM_REG;
    item.addr = addr;
    item.data = data;
    return item;
  endfunction

  function automatic prog_item_t cmd_item(ctrl_op_e op, int unsigned stage, table_e tbl,
                                          int unsigned addr, bit [CTRL_DATA_BITS-1:0] data,
                                          int unsigned words);
    prog_item_t item;
    item = '{ITEM_REG, '0, '0, OP_NOP, '0, TBL_EXACT, '0, '0, 0};
    item.kind = ITEM_CMD;
    item.op = op;
    item.stage = stage;
    item.tbl = tbl;
    item.cmd_addr = addr;
    item.cmd_data = data;
    item.words = words;
    return item;
  endfunction

  function automatic prog_item_t flip_item(bit [NUM_STAGES-1:0] mask);
    return cmd_item(OP_FLIP, 0, TBL_EXACT, mask, '0, 0);
  endfunction

  function automatic bit [AXIL_ADDR_W-1:0] stage_addr(int unsigned stage, bit [11:0] offset);
    return STAGE_BASE + stage * STAGE_STRIDE + offset;
  endfunction

  // the register writes that software issues for a program
  function automatic void expand(prog_t prog, ref reg_write_t writes[$]);
    foreach (prog[n]) begin
      if (prog[n].kind == ITEM_REG) begin
        writes.push_back('{prog[n].addr, prog[n].data});
      end else begin
        for (int i = 0; i < prog[n].words; i++) begin
          writes.push_back('{GLOBAL_BASE + REG_STAGING + 4 * i, prog[n].cmd_data[32*i+:32]});
        end
        writes.push_back('{GLOBAL_BASE + REG_CMD_ADDR, {16'h0, prog[n].cmd_addr}});
        writes.push_back('{GLOBAL_BASE + REG_CMD,
                         {20'h0, prog[n].stage, prog[n].tbl, 1'b0, prog[n].op}});
      end
    end
  endfunction

  // control slot that a command item turns into
  function automatic ctrl_t cmd_ctrl(prog_item_t item);
    ctrl_t ctrl;
    ctrl = '0;
    ctrl.op = item.op;
    ctrl.stage = item.stage;
    ctrl.tbl = item.tbl;
    ctrl.addr = item.cmd_addr;
    if (item.op == OP_FLIP) ctrl.flip_mask = item.cmd_addr[NUM_STAGES-1:0];
    return ctrl;
  endfunction

  // applies a program straight to the model, as the block would see it with no traffic
  function automatic int unsigned load_model(pzl_model model, prog_t prog);
    bit [CTRL_DATA_BITS-1:0] rdata;
    bit claimed;
    int unsigned unclaimed;
    unclaimed = 0;
    foreach (prog[n]) begin
      if (prog[n].kind == ITEM_REG) begin
        model.reg_write(prog[n].addr, prog[n].data);
      end else begin
        for (int i = 0; i < prog[n].words; i++) begin
          model.reg_write(GLOBAL_BASE + REG_STAGING + 4 * i, prog[n].cmd_data[32*i+:32]);
        end
        model.ctrl_slot(cmd_ctrl(prog[n]), prog[n].cmd_data, rdata, claimed);
        if (!claimed) unclaimed++;
      end
    end
    return unclaimed;
  endfunction

  // parser entries

  function automatic parser_entry_t parser_entry(
      bit [7:0] state, bit [31:0] la_value, bit [31:0] la_mask, bit [7:0] next_state,
      int unsigned advance, bit [7:0] next_la_off, bit done);
    parser_entry_t entry;
    entry = '0;
    entry.valid = 1;
    entry.state_value = state;
    entry.state_mask = 8'hFF;
    entry.la_value = la_value;
    entry.la_mask = la_mask;
    entry.next_state = next_state;
    entry.advance = advance;
    entry.next_la_off = next_la_off;
    entry.done = done;
    return entry;
  endfunction

  function automatic void add_extract(inout parser_entry_t entry, input int unsigned cont,
                                      input int unsigned offset);
    for (int e = 0; e < PARSER_EXTRACTS; e++) begin
      if (!entry.extract[e].enable) begin
        entry.extract[e].enable = 1;
        entry.extract[e].cont   = cont;
        entry.extract[e].offset = offset;
        return;
      end
    end
    $error("parser entry has no free extraction for container %0d", cont);
  endfunction

  function automatic bit [31:0] parser_entry_word(parser_entry_t entry, int unsigned word);
    case (word)
      0: return entry.la_value;
      1: return entry.la_mask;
      2: return {entry.valid, 15'h0, entry.state_mask, entry.state_value};
      3: return {7'h0, entry.done, entry.next_la_off, entry.advance, entry.next_state};
      default: begin
        return {
          entry.extract[word-4].enable,
          15'h0,
          entry.extract[word-4].cont,
          entry.extract[word-4].offset
        };
      end
    endcase
  endfunction

  function automatic void parser_entry_prog(inout prog_t prog, input int unsigned index,
                                            input parser_entry_t entry);
    for (int w = 0; w < PARSER_ENTRY_WORDS; w++) begin
      prog.push_back(reg_item(PARSER_BASE + PREG_STAGING + 4 * w, parser_entry_word(entry, w)));
    end
    prog.push_back(reg_item(PARSER_BASE + PREG_COMMIT, index));
  endfunction

  function automatic parser_entry_t ethernet_entry(bit [7:0] state, bit [15:0] eth_type,
                                                   bit match_type, bit [7:0] next_state,
                                                   bit [7:0] next_la_off, bit done);
    parser_entry_t entry;
    entry = parser_entry(
        state,
        {
          eth_type, 16'h0
        },
        match_type ? 32'hFFFF_0000 : 32'h0,
        next_state,
        14,
        next_la_off,
        done
    );
    add_extract(entry, C_ETH_DST_HI, 0);
    add_extract(entry, C_ETH_DST_LO, 4);
    add_extract(entry, C_ETH_SRC_HI, 6);
    add_extract(entry, C_ETH_SRC_LO, 10);
    add_extract(entry, C_ETH_TYPE, 12);
    return entry;
  endfunction

  function automatic parser_entry_t vlan_entry(int unsigned tag, bit [15:0] eth_type,
                                               bit match_type, bit [7:0] next_state,
                                               bit [7:0] next_la_off, bit done);
    parser_entry_t entry;
    entry = parser_entry(
        (tag == 0) ? ST_VLAN0 : ST_VLAN1,
        {
          eth_type, 16'h0
        },
        match_type ? 32'hFFFF_0000 : 32'h0,
        next_state,
        4,
        next_la_off,
        done
    );
    add_extract(entry, (tag == 0) ? C_VLAN0_TCI : C_VLAN1_TCI, 0);
    add_extract(entry, (tag == 0) ? C_VLAN0_TYPE : C_VLAN1_TYPE, 2);
    return entry;
  endfunction

  // the lookahead of an mpls state starts at byte 2 of the label: bottom of stack in bit 24,
  // first nibble after the label in bits 15:12
  function automatic parser_entry_t mpls_entry(int unsigned depth, bit [31:0] la_value,
                                               bit [31:0] la_mask, bit [7:0] next_state,
                                               bit [7:0] next_la_off, bit done);
    parser_entry_t entry;
    entry = parser_entry(ST_MPLS + depth, la_value, la_mask, next_state, 4, next_la_off, done);
    add_extract(entry, C_MPLS0 + depth, 0);
    return entry;
  endfunction

  function automatic parser_entry_t ipv4_rest_entry(
      int unsigned ihl, bit [7:0] proto, bit match_proto, bit [7:0] next_state, bit done);
    parser_entry_t entry;
    entry = parser_entry(
        ST_IPV4_REST + ihl,
        {
          proto, 24'h0
        },
        match_proto ? 32'hFF00_0000 : 32'h0,
        next_state,
        4 * ihl - 8,
        0,
        done
    );
    add_extract(entry, C_IPV4_TTL, 0);
    add_extract(entry, C_IPV4_PROTO, 1);
    add_extract(entry, C_IPV4_CSUM, 2);
    add_extract(entry, C_IPV4_SRC, 4);
    add_extract(entry, C_IPV4_DST, 8);
    for (int i = 0; i < ihl - 5; i++) add_extract(entry, C_IPV4_OPT0 + i, 12 + 4 * i);
    return entry;
  endfunction

  function automatic parser_entry_t ipv6_entry(bit [7:0] next_header, bit match_next,
                                               bit [7:0] next_state, bit done);
    parser_entry_t entry;
    entry = parser_entry(
        ST_IPV6,
        {
          16'h0, next_header, 8'h0
        },
        match_next ? 32'h0000_FF00 : 32'h0,
        next_state,
        40,
        0,
        done
    );
    add_extract(entry, C_IPV6_FLOW, 0);
    add_extract(entry, C_IPV6_LEN, 4);
    add_extract(entry, C_IPV6_NEXT, 6);
    add_extract(entry, C_IPV6_HOPS, 7);
    for (int i = 0; i < 4; i++) add_extract(entry, C_IPV6_SRC0 + i, 8 + 4 * i);
    for (int i = 0; i < 4; i++) add_extract(entry, C_IPV6_DST0 + i, 24 + 4 * i);
    return entry;
  endfunction

  // entries in priority order for ethernet, two vlans, mpls, ipv4 with options, ipv6, tcp, udp
  function automatic void parse_graph_entries(ref parser_entry_t entries[$]);
    parser_entry_t entry;
    entries.delete();

    // ethernet and vlan tags
    entries.push_back(ethernet_entry(ST_ETH, 16'h8100, 1, ST_VLAN0, 2, 0));
    entries.push_back(ethernet_entry(ST_ETH, 16'h0800, 1, ST_IPV4, 0, 0));
    entries.push_back(ethernet_entry(ST_ETH, 16'h86DD, 1, ST_IPV6, 4, 0));
    entries.push_back(ethernet_entry(ST_ETH, 16'h8847, 1, ST_MPLS, 2, 0));
    entries.push_back(ethernet_entry(ST_ETH, 16'h0000, 0, ST_END, 0, 1));
    for (int tag = 0; tag < 2; tag++) begin
      if (tag == 0) entries.push_back(vlan_entry(tag, 16'h8100, 1, ST_VLAN1, 2, 0));
      entries.push_back(vlan_entry(tag, 16'h0800, 1, ST_IPV4, 0, 0));
      entries.push_back(vlan_entry(tag, 16'h86DD, 1, ST_IPV6, 4, 0));
      entries.push_back(vlan_entry(tag, 16'h8847, 1, ST_MPLS, 2, 0));
      entries.push_back(vlan_entry(tag, 16'h0000, 0, ST_END, 0, 1));
    end

    // mpls labels, then a state that loops until the depth limit
    for (int depth = 0; depth < MPLS_LABELS; depth++) begin
      entries.push_back(mpls_entry(
                        depth,
                        32'h0000_0000,
                        32'h0100_0000,
                        (depth + 1 < MPLS_LABELS) ? ST_MPLS + depth + 1 : ST_MPLS_LOOP,
                        2,
                        0
                        ));
      entries.push_back(mpls_entry(depth, 32'h0100_4000, 32'h0100_F000, ST_IPV4, 0, 0));
      entries.push_back(mpls_entry(depth, 32'h0100_6000, 32'h0100_F000, ST_IPV6, 4, 0));
      entries.push_back(mpls_entry(depth, 32'h0100_0000, 32'h0100_0000, ST_END, 0, 1));
    end
    entries.push_back(parser_entry(ST_MPLS_LOOP, 0, 0, ST_MPLS_LOOP, 0, 2, 0));

    // ipv4 in two transitions, the second chosen by the header length
    for (int ihl = 5; ihl < 16; ihl++) begin
      entry =
          parser_entry(ST_IPV4, {4'h4, 4'(ihl), 24'h0}, 32'hFF00_0000, ST_IPV4_REST + ihl, 8, 1, 0);
      add_extract(entry, C_IPV4_VER_IHL, 0);
      add_extract(entry, C_IPV4_TOS, 1);
      add_extract(entry, C_IPV4_LEN, 2);
      add_extract(entry, C_IPV4_ID, 4);
      add_extract(entry, C_IPV4_FRAG, 6);
      entries.push_back(entry);
    end
    for (int ihl = 5; ihl < 16; ihl++) begin
      entries.push_back(ipv4_rest_entry(ihl, 8'd6, 1, ST_TCP, 0));
      entries.push_back(ipv4_rest_entry(ihl, 8'd17, 1, ST_UDP, 0));
      entries.push_back(ipv4_rest_entry(ihl, 8'd0, 0, ST_END, 1));
    end

    // ipv6
    entries.push_back(ipv6_entry(8'd6, 1, ST_TCP, 0));
    entries.push_back(ipv6_entry(8'd17, 1, ST_UDP, 0));
    entries.push_back(ipv6_entry(8'd0, 0, ST_END, 1));

    // transport
    entry = parser_entry(ST_TCP, 0, 0, ST_END, 20, 0, 1);
    add_extract(entry, C_TCP_SPORT, 0);
    add_extract(entry, C_TCP_DPORT, 2);
    add_extract(entry, C_TCP_SEQ, 4);
    add_extract(entry, C_TCP_ACK, 8);
    add_extract(entry, C_TCP_FLAGS, 12);
    add_extract(entry, C_TCP_WINDOW, 14);
    add_extract(entry, C_TCP_CSUM, 16);
    add_extract(entry, C_TCP_URG, 18);
    entries.push_back(entry);
    entry = parser_entry(ST_UDP, 0, 0, ST_END, 8, 0, 1);
    add_extract(entry, C_UDP_SPORT, 0);
    add_extract(entry, C_UDP_DPORT, 2);
    add_extract(entry, C_UDP_LEN, 4);
    add_extract(entry, C_UDP_CSUM, 6);
    entries.push_back(entry);
  endfunction

  function automatic void parse_graph_prog(inout prog_t prog);
    parser_entry_t entries[$];
    parse_graph_entries(entries);
    foreach (entries[i]) parser_entry_prog(prog, i, entries[i]);
    prog.push_back(reg_item(PARSER_BASE + PREG_CFG, {16'h0, ETH_TYPE_LA_OFFSET, ST_ETH}));
  endfunction

  // deparser emits every parsed container in packet order

  function automatic void emit_order(ref int unsigned conts[$]);
    conts = '{C_ETH_DST_HI, C_ETH_DST_LO, C_ETH_SRC_HI, C_ETH_SRC_LO, C_ETH_TYPE};
    conts.push_back(C_VLAN0_TCI);
    conts.push_back(C_VLAN0_TYPE);
    conts.push_back(C_VLAN1_TCI);
    conts.push_back(C_VLAN1_TYPE);
    for (int i = 0; i < MPLS_LABELS; i++) conts.push_back(C_MPLS0 + i);
    conts.push_back(C_IPV4_VER_IHL);
    conts.push_back(C_IPV4_TOS);
    conts.push_back(C_IPV4_LEN);
    conts.push_back(C_IPV4_ID);
    conts.push_back(C_IPV4_FRAG);
    conts.push_back(C_IPV4_TTL);
    conts.push_back(C_IPV4_PROTO);
    conts.push_back(C_IPV4_CSUM);
    conts.push_back(C_IPV4_SRC);
    conts.push_back(C_IPV4_DST);
    for (int i = 0; i < IPV4_MAX_OPTION_WORDS; i++) conts.push_back(C_IPV4_OPT0 + i);
    conts.push_back(C_IPV6_FLOW);
    conts.push_back(C_IPV6_LEN);
    conts.push_back(C_IPV6_NEXT);
    conts.push_back(C_IPV6_HOPS);
    for (int i = 0; i < 8; i++) conts.push_back(C_IPV6_SRC0 + i);
    conts.push_back(C_TCP_SPORT);
    conts.push_back(C_TCP_DPORT);
    conts.push_back(C_TCP_SEQ);
    conts.push_back(C_TCP_ACK);
    conts.push_back(C_TCP_FLAGS);
    conts.push_back(C_TCP_WINDOW);
    conts.push_back(C_TCP_CSUM);
    conts.push_back(C_TCP_URG);
    conts.push_back(C_UDP_SPORT);
    conts.push_back(C_UDP_DPORT);
    conts.push_back(C_UDP_LEN);
    conts.push_back(C_UDP_CSUM);
  endfunction

  function automatic void deparser_prog(inout prog_t prog);
    int unsigned conts[$];
    emit_order(conts);
    for (int i = 0; i < EMIT_ENTRIES; i++) begin
      if (i < conts.size()) begin
        prog.push_back(
            reg_item(DEPARSER_BASE + DREG_EMIT + 4 * i, {1'b1, 15'h0, 8'(conts[i]), 8'(conts[i])}));
      end else begin
        prog.push_back(reg_item(DEPARSER_BASE + DREG_EMIT + 4 * i, 0));
      end
    end
  endfunction

  // stage configuration

  function automatic void key_select(ref int unsigned conts[$], output int unsigned length,
                                     output bit [PHV_BYTE_IDX_W-1:0] sel[EXACT_KEY_BYTES]);
    int unsigned j;
    foreach (sel[i]) sel[i] = 0;
    j = 0;
    for (int n = int'(conts.size()) - 1; n >= 0; n--) begin
      for (int b = 0; b < cont_width(conts[n]) / 8; b++) begin
        sel[j] = cont_byte_base(cont_idx_t'(conts[n])) + b;
        j++;
      end
    end
    length = j;
  endfunction

  function automatic void stage_cfg_prog(inout prog_t prog, input int unsigned stage,
                                         input stage_cfg_t cfg);
    prog.push_back(reg_item(stage_addr(stage, SREG_TABLE_CTRL), {29'h0, cfg.kind, cfg.enable}));
    prog.push_back(reg_item(stage_addr(stage, SREG_EXACT_KEY), {27'h0, cfg.key_len}));
    prog.push_back(reg_item(stage_addr(stage, SREG_NEXT_TABLE), {24'h0, cfg.miss_next, cfg.hit_next}
                   ));
    prog.push_back(
        reg_item(
        stage_addr(stage, SREG_MISS_ACTION), {12'h0, cfg.miss_ad_addr, 3'h0, cfg.miss_action}));
    prog.push_back(reg_item(stage_addr(stage, SREG_MISS_RESOURCE), {18'h0, cfg.miss_res_idx}));
    prog.push_back(reg_item(stage_addr(stage, SREG_HASH_SEED0), cfg.seed0));
    prog.push_back(reg_item(stage_addr(stage, SREG_HASH_SEED1), cfg.seed1));
    prog.push_back(reg_item(
                   stage_addr(stage, SREG_WAY0_ROWS), {5'h0, cfg.row_base0, 5'h0, cfg.row_mask0}));
    prog.push_back(reg_item(
                   stage_addr(stage, SREG_WAY1_ROWS), {5'h0, cfg.row_base1, 5'h0, cfg.row_mask1}));
    for (int j = 0; j < EXACT_KEY_BYTES; j++) begin
      prog.push_back(reg_item(stage_addr(stage, SREG_EXACT_KEY_SEL + 4 * j), {23'h0, cfg.key_sel[j]}
                     ));
    end
  endfunction

  function automatic stage_cfg_t exact_cfg(ref int unsigned key_conts[$], input bit [31:0] seed,
                                           input bit [3:0] hit_next, input bit [3:0] miss_next,
                                           input bit [4:0] miss_action);
    stage_cfg_t cfg;
    int unsigned length;
    bit [PHV_BYTE_IDX_W-1:0] sel[EXACT_KEY_BYTES];
    cfg = '0;
    key_select(key_conts, length, sel);
    cfg.enable = 1;
    cfg.kind = MATCH_EXACT;
    cfg.key_len = length;
    cfg.hit_next = hit_next;
    cfg.miss_next = miss_next;
    cfg.miss_action = miss_action;
    cfg.seed0 = seed;
    cfg.seed1 = ~seed;
    cfg.row_mask0 = '1;
    cfg.row_mask1 = '1;
    for (int j = 0; j < EXACT_KEY_BYTES; j++) cfg.key_sel[j] = sel[j];
    return cfg;
  endfunction

  function automatic void mac_key(ref int unsigned conts[$]);
    conts = '{C_ETH_DST_HI, C_ETH_DST_LO};
  endfunction

  function automatic void ipv4_key(ref int unsigned conts[$]);
    conts = '{C_IPV4_DST};
  endfunction

  function automatic void ipv6_key(ref int unsigned conts[$]);
    conts = '{C_IPV6_DST0, C_IPV6_DST0 + 1, C_IPV6_DST0 + 2, C_IPV6_DST0 + 3};
  endfunction

  function automatic stage_cfg_t l2l3_stage_cfg(int unsigned stage);
    int unsigned conts[$];
    stage_cfg_t  cfg;
    cfg = '0;
    case (stage)
      STAGE_ROUTER_MAC: begin
        mac_key(conts);
        cfg = exact_cfg(conts, L2L3_SEED[stage], STAGE_IPV4, STAGE_L2, ACT_NOP);
      end
      STAGE_L2: begin
        mac_key(conts);
        cfg = exact_cfg(conts, L2L3_SEED[stage], TABLE_END, TABLE_END, ACT_DROP);
      end
      STAGE_IPV4: begin
        ipv4_key(conts);
        cfg = exact_cfg(conts, L2L3_SEED[stage], TABLE_END, STAGE_IPV6, ACT_NOP);
      end
      STAGE_IPV6: begin
        ipv6_key(conts);
        cfg = exact_cfg(conts, L2L3_SEED[stage], TABLE_END, TABLE_END, ACT_FORWARD);
      end
      default: ;
    endcase
    return cfg;
  endfunction

  // all stages, written into the shadow bank and flipped in; both_banks also refills the new
  // shadow so that a later flip keeps the program
  function automatic void l2l3_stage_prog(inout prog_t prog, input bit both_banks = 1);
    for (int pass = 0; pass < (both_banks ? 2 : 1); pass++) begin
      for (int k = 0; k < NUM_STAGES; k++) stage_cfg_prog(prog, k, l2l3_stage_cfg(k));
      if (pass == 0) prog.push_back(flip_item('1));
    end
  endfunction

  // instructions

  function automatic vliw_slot_t vliw_slot(
      vliw_op_e op, b_src_e b_src = BSRC_ZERO, int unsigned b_field = 0, bit [15:0] imm = 0,
      int unsigned a_sel = 0, bit pred_en = 0, bit pred_inv = 0, int unsigned pred_idx = 0);
    vliw_slot_t slot;
    slot = '0;
    slot.op = op;
    slot.b_src = b_src;
    slot.b_field = b_field;
    slot.imm = imm;
    slot.a_sel = a_sel;
    slot.pred_en = pred_en;
    slot.pred_inv = pred_inv;
    slot.pred_idx = pred_idx;
    return slot;
  endfunction

  // index of a container within its width group, for a_sel
  function automatic int unsigned group_index(int unsigned cont);
    if (cont < H_BASE) return cont - B_BASE;
    if (cont < W_BASE) return cont - H_BASE;
    return cont - W_BASE;
  endfunction

  function automatic void instr_prog(inout prog_t prog, input int unsigned stage,
                                     input int unsigned action, input vliw_slot_t slots[NUM_CONT]);
    bit [CTRL_DATA_BITS-1:0] data;
    for (int chunk = 0; chunk < VLIW_CHUNKS; chunk++) begin
      data = '0;
      for (int i = 0; i < VLIW_CHUNK_SLOTS; i++) begin
        data[VLIW_SLOT_W*i+:VLIW_SLOT_W] = slots[VLIW_CHUNK_SLOTS*chunk+i];
      end
      prog.push_back(cmd_item(
                     OP_WRITE, stage, TBL_INSTR, 16 * action + chunk, data, VLIW_CHUNK_W / 32));
    end
  endfunction

  function automatic void ad_prog(inout prog_t prog, input int unsigned stage,
                                  input int unsigned row, input bit [AD_W-1:0] ad);
    prog.push_back(cmd_item(OP_WRITE, stage, TBL_ACTION_DATA, row, CTRL_DATA_BITS'(ad), AD_W / 32));
  endfunction

  // mac rewrite, egress port and ttl or hop-limit decrement; with predicated set the slots run
  // on a hit and the drop flag is raised on a miss
  function automatic void forward_slots(output vliw_slot_t slots[NUM_CONT],
                                        input int unsigned ttl_cont, input bit predicated);
    foreach (slots[c]) slots[c] = '0;
    slots[C_ETH_DST_HI] = vliw_slot(VOP_SET, BSRC_ACTION_DATA, AD_W_DMAC_HI, 0, 0, predicated);
    slots[C_ETH_DST_LO] = vliw_slot(VOP_SET, BSRC_ACTION_DATA, AD_H_DMAC_LO, 0, 0, predicated);
    slots[C_ETH_SRC_HI] = vliw_slot(VOP_SET, BSRC_ACTION_DATA, AD_W_SMAC_HI, 0, 0, predicated);
    slots[C_ETH_SRC_LO] = vliw_slot(VOP_SET, BSRC_ACTION_DATA, AD_H_SMAC_LO, 0, 0, predicated);
    slots[C_EGRESS_PORT] = vliw_slot(VOP_SET, BSRC_ACTION_DATA, AD_H_PORT, 0, 0, predicated);
    slots[ttl_cont] = vliw_slot(VOP_SUB, BSRC_IMM, 0, 1, group_index(ttl_cont), predicated);
    if (predicated) slots[C_FLAGS] = vliw_slot(VOP_SET, BSRC_IMM, 0, 1, 0, 1, 1, PRED_HIT);
  endfunction

  function automatic void l2l3_action_prog(inout prog_t prog);
    vliw_slot_t slots[NUM_CONT];

    foreach (slots[c]) slots[c] = '0;
    slots[C_EGRESS_PORT] = vliw_slot(VOP_SET, BSRC_ACTION_DATA, AD_H_PORT);
    instr_prog(prog, STAGE_L2, ACT_FORWARD, slots);

    foreach (slots[c]) slots[c] = '0;
    slots[C_FLAGS] = vliw_slot(VOP_OR, BSRC_IMM, 0, 1 << FLAG_DROP_BIT, group_index(C_FLAGS));
    instr_prog(prog, STAGE_L2, ACT_DROP, slots);

    forward_slots(slots, C_IPV4_TTL, 0);
    instr_prog(prog, STAGE_IPV4, ACT_FORWARD, slots);

    forward_slots(slots, C_IPV6_HOPS, 1);
    instr_prog(prog, STAGE_IPV6, ACT_FORWARD, slots);
  endfunction

  function automatic bit [AD_W-1:0] forward_ad(bit [47:0] dst_mac, bit [47:0] src_mac,
                                               bit [8:0] port);
    bit [AD_W-1:0] ad;
    ad = '0;
    ad[32*AD_W_DMAC_HI+:32] = dst_mac[47:16];
    ad[16*AD_H_DMAC_LO+:16] = dst_mac[15:0];
    ad[32*AD_W_SMAC_HI+:32] = src_mac[47:16];
    ad[16*AD_H_SMAC_LO+:16] = src_mac[15:0];
    ad[16*AD_H_PORT+:16] = {7'h0, port};
    return ad;
  endfunction

  // cuckoo placement that mirrors one stage's exact table

  class pzl_cuckoo;
    int unsigned stage;
    stage_cfg_t cfg;
    bit [EXACT_RAM_W-1:0] rows[EXACT_WAYS][EXACT_ROWS];
    exact_entry_t stash[STASH_ENTRIES];
    int unsigned max_depth;
    int unsigned moves;
    int unsigned stashed;

    function new(int unsigned stage_id, stage_cfg_t stage_cfg, int unsigned depth_limit = 4);
      stage = stage_id;
      cfg = stage_cfg;
      max_depth = depth_limit;
      foreach (rows[w, r]) rows[w][r] = '0;
      foreach (stash[e]) stash[e] = '0;
      moves   = 0;
      stashed = 0;
    endfunction

    function bit [EXACT_ROW_W-1:0] row_of(int unsigned way, bit [EXACT_KEY_W-1:0] key);
      if (way == 0) return hash_row(0, key, cfg.seed0, cfg.row_mask0, cfg.row_base0);
      return hash_row(1, key, cfg.seed1, cfg.row_mask1, cfg.row_base1);
    endfunction

    function exact_entry_t get(int unsigned way, int unsigned row, int unsigned slot);
      return rows[way][row][EXACT_ENTRY_W*slot+:EXACT_ENTRY_W];
    endfunction

    function void put(inout prog_t prog, input int unsigned way, input int unsigned row,
                      input int unsigned slot, input exact_entry_t entry);
      rows[way][row][EXACT_ENTRY_W*slot+:EXACT_ENTRY_W] = entry;
      prog.push_back(cmd_item(
                     OP_WRITE,
                     stage,
                     TBL_EXACT,
                     way * EXACT_ROWS + row,
                     CTRL_DATA_BITS'(rows[way][row]),
                     EXACT_RAM_W / 32
                     ));
    endfunction

    // a stash entry goes into both banks so that a flip keeps it
    function void put_stash(inout prog_t prog, input int unsigned index, input exact_entry_t entry);
      stash[index] = entry;
      for (int bank = 0; bank < 2; bank++) begin
        prog.push_back(
            cmd_item(
            OP_WRITE, stage, TBL_STASH, bank * STASH_ENTRIES + index, CTRL_DATA_BITS'(entry), 5));
      end
    endfunction

    function bit find(bit [EXACT_KEY_W-1:0] key, output int unsigned way, output int unsigned row,
                      output int unsigned slot);
      exact_entry_t entry;
      for (int w = 0; w < EXACT_WAYS; w++) begin
        for (int s = 0; s < EXACT_ENTRIES_PER_ROW; s++) begin
          entry = get(w, row_of(w, key), s);
          if (entry.valid && entry.key == key) begin
            way  = w;
            row  = row_of(w, key);
            slot = s;
            return 1;
          end
        end
      end
      return 0;
    endfunction

    // breadth-first search for a chain of moves that ends in a free entry
    function bit insert(inout prog_t prog, input bit [EXACT_KEY_W-1:0] key,
                        input bit [ACTION_ID_W-1:0] action, input bit [AD_ADDR_W-1:0] ad_addr,
                        input bit [RES_IDX_W-1:0] res_idx);
      exact_entry_t entry;
      exact_entry_t resident;
      int unsigned way;
      int unsigned row;
      int unsigned slot;
      int unsigned node_way[$];
      int unsigned node_row[$];
      int unsigned node_slot[$];
      int node_parent[$];
      int unsigned node_depth[$];
      int goal;
      int unsigned alt_way;
      int unsigned alt_row;
      int path[$];
      int n;
      bit seen[int unsigned];

      entry = '0;
      entry.valid = 1;
      entry.res_idx = res_idx;
      entry.ad_addr = ad_addr;
      entry.action = action;
      entry.key = key;

      if (find(key, way, row, slot)) begin
        put(prog, way, row, slot, entry);
        return 1;
      end
      foreach (stash[e]) begin
        if (stash[e].valid && stash[e].key == key) begin
          put_stash(prog, e, entry);
          return 1;
        end
      end

      goal = -1;
      for (int w = 0; w < EXACT_WAYS && goal < 0; w++) begin
        for (int s = 0; s < EXACT_ENTRIES_PER_ROW && goal < 0; s++) begin
          node_way.push_back(w);
          node_row.push_back(row_of(w, key));
          node_slot.push_back(s);
          node_parent.push_back(-1);
          node_depth.push_back(0);
          seen[EXACT_ENTRIES_PER_ROW*(EXACT_ROWS*w+row_of(w, key))+s] = 1;
          resident = get(w, row_of(w, key), s);
          if (!resident.valid) goal = node_way.size() - 1;
        end
      end
      for (int i = 0; i < node_way.size() && goal < 0; i++) begin
        if (node_depth[i] >= max_depth) continue;
        resident = get(node_way[i], node_row[i], node_slot[i]);
        alt_way  = 1 - node_way[i];
        alt_row  = row_of(alt_way, resident.key);
        for (int s = 0; s < EXACT_ENTRIES_PER_ROW && goal < 0; s++) begin
          if (seen.exists(EXACT_ENTRIES_PER_ROW * (EXACT_ROWS * alt_way + alt_row) + s)) continue;
          seen[EXACT_ENTRIES_PER_ROW*(EXACT_ROWS*alt_way+alt_row)+s] = 1;
          node_way.push_back(alt_way);
          node_row.push_back(alt_row);
          node_slot.push_back(s);
          node_parent.push_back(i);
          node_depth.push_back(node_depth[i] + 1);
          resident = get(alt_way, alt_row, s);
          if (!resident.valid) goal = node_way.size() - 1;
        end
      end

      if (goal >= 0) begin
        n = goal;
        while (n >= 0) begin
          path.push_front(n);
          n = node_parent[n];
        end
        // copy each resident forward before its old place is overwritten
        for (int p = int'(path.size()) - 1; p > 0; p--) begin
          resident = get(node_way[path[p-1]], node_row[path[p-1]], node_slot[path[p-1]]);
          put(prog, node_way[path[p]], node_row[path[p]], node_slot[path[p]], resident);
          moves++;
        end
        put(prog, node_way[path[0]], node_row[path[0]], node_slot[path[0]], entry);
        return 1;
      end

      foreach (stash[e]) begin
        if (!stash[e].valid) begin
          put_stash(prog, e, entry);
          stashed++;
          return 1;
        end
      end
      return 0;
    endfunction

    function bit remove(inout prog_t prog, input bit [EXACT_KEY_W-1:0] key);
      int unsigned way;
      int unsigned row;
      int unsigned slot;
      if (find(key, way, row, slot)) begin
        put(prog, way, row, slot, '0);
        return 1;
      end
      foreach (stash[e]) begin
        if (stash[e].valid && stash[e].key == key) begin
          put_stash(prog, e, '0);
          return 1;
        end
      end
      return 0;
    endfunction

  endclass

  // l2/l3 table contents

  class pzl_l2l3;
    pzl_cuckoo   table_of[NUM_STAGES];
    int unsigned next_ad [NUM_STAGES];

    function new();
      foreach (table_of[k]) begin
        table_of[k] = new(k, l2l3_stage_cfg(k));
        next_ad[k]  = 1;
      end
    endfunction

    function bit router_mac(inout prog_t prog, input bit [47:0] mac);
      return table_of[STAGE_ROUTER_MAC].insert(prog, EXACT_KEY_W'(mac), ACT_NOP, 0, 0);
    endfunction

    function bit l2_host(inout prog_t prog, input bit [47:0] mac, input bit [8:0] port);
      ad_prog(prog, STAGE_L2, next_ad[STAGE_L2], forward_ad(0, 0, port));
      next_ad[STAGE_L2]++;
      return table_of[STAGE_L2].insert(
          prog, EXACT_KEY_W'(mac), ACT_FORWARD, next_ad[STAGE_L2] - 1, 0
      );
    endfunction

    function bit ipv4_host(inout prog_t prog, input bit [31:0] addr, input bit [47:0] dst_mac,
                           input bit [47:0] src_mac, input bit [8:0] port);
      ad_prog(prog, STAGE_IPV4, next_ad[STAGE_IPV4], forward_ad(dst_mac, src_mac, port));
      next_ad[STAGE_IPV4]++;
      return table_of[STAGE_IPV4].insert(
          prog, EXACT_KEY_W'(addr), ACT_FORWARD, next_ad[STAGE_IPV4] - 1, 0
      );
    endfunction

    function bit ipv6_host(inout prog_t prog, input bit [127:0] addr, input bit [47:0] dst_mac,
                           input bit [47:0] src_mac, input bit [8:0] port);
      ad_prog(prog, STAGE_IPV6, next_ad[STAGE_IPV6], forward_ad(dst_mac, src_mac, port));
      next_ad[STAGE_IPV6]++;
      return table_of[STAGE_IPV6].insert(prog, addr, ACT_FORWARD, next_ad[STAGE_IPV6] - 1, 0);
    endfunction
  endclass

  // parse graph, deparser, stage configuration and actions of the l2/l3 program
  function automatic void l2l3_base_prog(inout prog_t prog);
    parse_graph_prog(prog);
    deparser_prog(prog);
    l2l3_stage_prog(prog, 1);
    l2l3_action_prog(prog);
  endfunction

endpackage
