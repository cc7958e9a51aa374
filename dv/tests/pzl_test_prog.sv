module pzl_test_prog
  import pzl_pkg::*;
  import pzl_phv_pkg::*;
  import pzl_cfg_pkg::*;
  import pzl_model_pkg::*;
  import pzl_tb_pkg::*;
();

  // parse states
  localparam bit [7:0] TEST_ST_ETH = 8'd0;
  localparam bit [7:0] TEST_ST_IPV4 = 8'd1;
  localparam bit [7:0] TEST_ST_UDP = 8'd2;
  localparam bit [7:0] TEST_ST_VLAN = 8'd3;

  // containers of the parsed fields
  localparam int unsigned TEST_C_ETH_TYPE = H_BASE + 6;
  localparam int unsigned TEST_C_VLAN_TCI = H_BASE + 12;
  localparam int unsigned TEST_C_TTL = B_BASE + 0;
  localparam int unsigned TEST_C_PROTO = B_BASE + 1;
  localparam int unsigned TEST_C_IP_CSUM = H_BASE + 7;
  localparam int unsigned TEST_C_SRC_IP = W_BASE + 2;
  localparam int unsigned TEST_C_DST_IP = W_BASE + 3;
  localparam int unsigned TEST_C_SPORT = H_BASE + 8;
  localparam int unsigned TEST_C_DPORT = H_BASE + 9;
  localparam int unsigned TEST_C_UDP_LEN = H_BASE + 10;
  localparam int unsigned TEST_C_UDP_CSUM = H_BASE + 11;

  localparam int unsigned NUM_MACS = 24;
  localparam int unsigned NUM_IPS = 48;
  localparam int unsigned NUM_PORTS = 12;

  bit [47:0] macs                           [  NUM_MACS];
  bit [31:0] ips                            [   NUM_IPS];
  bit [15:0] sports                         [ NUM_PORTS];
  bit [15:0] dports                         [         4];
  bit [47:0] timestamp = 48'h0000_1000_0000;
  bit [31:0] seeds                          [NUM_STAGES] [2];

  // key values in the layout the key selects give
  function automatic logic [EXACT_KEY_W-1:0] mac_key(bit [47:0] mac);
    return EXACT_KEY_W'(mac);
  endfunction

  function automatic logic [EXACT_KEY_W-1:0] ip_key(bit [31:0] ip);
    return EXACT_KEY_W'(ip);
  endfunction

  function automatic logic [EXACT_KEY_W-1:0] dport_key(bit [15:0] dport, bit [7:0] proto);
    return EXACT_KEY_W'({proto, dport});
  endfunction

  function automatic void make_keys();
    for (int i = 0; i < NUM_MACS; i++) macs[i] = {16'h0200, 32'($urandom)};
    for (int i = 0; i < NUM_IPS; i++) ips[i] = {8'd10, 24'($urandom)};
    for (int i = 0; i < NUM_PORTS; i++) sports[i] = 16'(1024 + 97 * i);
    dports = '{16'd53, 16'd4789, 16'd443, 16'd8080};
  endfunction

  initial make_keys();

  function automatic extract_t ext(int unsigned cont, int unsigned offset);
    extract_t x;
    x.enable = 1'b1;
    x.cont   = cont_idx_t'(cont);
    x.offset = 8'(offset);
    return x;
  endfunction

  function automatic parser_entry_t pentry(bit [7:0] state, bit [31:0] la_value, bit [31:0] la_mask,
                                           bit [7:0] next_state, int unsigned advance,
                                           int unsigned next_la, bit done);
    parser_entry_t e;
    e             = '0;
    e.valid       = 1'b1;
    e.state_value = state;
    e.state_mask  = 8'hFF;
    e.la_value    = la_value;
    e.la_mask     = la_mask;
    e.next_state  = next_state;
    e.advance     = 8'(advance);
    e.next_la_off = 8'(next_la);
    e.done        = done;
    return e;
  endfunction

  function automatic void eth_extracts(ref parser_entry_t e, input bit with_type);
    for (int i = 0; i < 6; i++) e.extract[i] = ext(H_BASE + i, 2 * i);
    if (with_type) e.extract[6] = ext(TEST_C_ETH_TYPE, 12);
  endfunction

  function automatic void ipv4_extracts(ref parser_entry_t e);
    e.extract[0] = ext(W_BASE + 0, 0);
    e.extract[1] = ext(W_BASE + 1, 4);
    e.extract[2] = ext(TEST_C_TTL, 8);
    e.extract[3] = ext(TEST_C_PROTO, 9);
    e.extract[4] = ext(TEST_C_IP_CSUM, 10);
    e.extract[5] = ext(TEST_C_SRC_IP, 12);
    e.extract[6] = ext(TEST_C_DST_IP, 16);
  endfunction

  task automatic load_parser();
    /*verilator no_inline_task*/
    parser_entry_t e;

    // ethernet
    e = pentry(TEST_ST_ETH, 32'h8100_0000, 32'hFFFF_0000, TEST_ST_VLAN, 12, 0, 1'b0);
    eth_extracts(e, 1'b0);
    tb.u_drv.parser_write(0, e);
    e = pentry(TEST_ST_ETH, 32'h0800_0000, 32'hFFFF_0000, TEST_ST_IPV4, 14, 8, 1'b0);
    eth_extracts(e, 1'b1);
    tb.u_drv.parser_write(1, e);
    e = pentry(TEST_ST_ETH, 32'h88CC_0000, 32'hFFFF_0000, TEST_ST_ETH, 14, 0, 1'b1);
    eth_extracts(e, 1'b1);
    tb.u_drv.parser_write(2, e);

    // vlan stack
    e = pentry(TEST_ST_VLAN, 32'h8100_0000, 32'hFFFF_0000, TEST_ST_VLAN, 4, 0, 1'b0);
    e.extract[0] = ext(TEST_C_VLAN_TCI, 2);
    tb.u_drv.parser_write(3, e);
    e = pentry(TEST_ST_VLAN, 32'h0800_0000, 32'hFFFF_0000, TEST_ST_IPV4, 2, 8, 1'b0);
    e.extract[0] = ext(TEST_C_ETH_TYPE, 0);
    tb.u_drv.parser_write(4, e);
    e = pentry(TEST_ST_VLAN, 32'h0, 32'h0, TEST_ST_ETH, 2, 0, 1'b1);
    e.extract[0] = ext(TEST_C_ETH_TYPE, 0);
    tb.u_drv.parser_write(5, e);

    // ipv4, then udp when the protocol byte says so
    e = pentry(TEST_ST_IPV4, 32'h0011_0000, 32'h00FF_0000, TEST_ST_UDP, 20, 0, 1'b0);
    ipv4_extracts(e);
    tb.u_drv.parser_write(6, e);
    e = pentry(TEST_ST_IPV4, 32'h0, 32'h0, TEST_ST_ETH, 20, 0, 1'b1);
    ipv4_extracts(e);
    tb.u_drv.parser_write(7, e);
    e = pentry(TEST_ST_UDP, 32'h0, 32'h0, TEST_ST_ETH, 8, 0, 1'b1);
    e.extract[0] = ext(TEST_C_SPORT, 0);
    e.extract[1] = ext(TEST_C_DPORT, 2);
    e.extract[2] = ext(TEST_C_UDP_LEN, 4);
    e.extract[3] = ext(TEST_C_UDP_CSUM, 6);
    tb.u_drv.parser_write(8, e);

    tb.u_drv.wr(PARSER_BASE + 20'(PREG_CFG), {16'd0, 8'd12, TEST_ST_ETH});
  endtask

  // common registers of a stage, written to its shadow bank
  task automatic stage_common(input int unsigned stage, input match_kind_e kind,
                              input int unsigned key_len, input int unsigned miss_action,
                              input int unsigned miss_ad, input int unsigned hit_next,
                              input int unsigned miss_next, input int unsigned row_mask);
    /*verilator no_inline_task*/
    tb.u_drv.stage_write(stage, SREG_TABLE_CTRL, {29'd0, kind, 1'b1});
    tb.u_drv.stage_write(stage, SREG_EXACT_KEY, 32'(key_len));
    tb.u_drv.stage_write(stage, SREG_NEXT_TABLE, {24'd0, 4'(miss_next), 4'(hit_next)});
    tb.u_drv.stage_write(stage, SREG_MISS_ACTION, {12'd0, 12'(miss_ad), 3'd0, 5'(miss_action)});
    tb.u_drv.stage_write(stage, SREG_MISS_RESOURCE, 32'(stage * 100));
    seeds[stage][0] = $urandom;
    seeds[stage][1] = $urandom;
    tb.u_drv.stage_write(stage, SREG_HASH_SEED0, seeds[stage][0]);
    tb.u_drv.stage_write(stage, SREG_HASH_SEED1, seeds[stage][1]);
    tb.u_drv.stage_write(stage, SREG_WAY0_ROWS, 32'(row_mask));
    tb.u_drv.stage_write(stage, SREG_WAY1_ROWS, 32'(row_mask) | (32'h0008 << 16));
  endtask

  task automatic key_select(input int unsigned stage, input int unsigned bytes[]);
    /*verilator no_inline_task*/
    for (int j = 0; j < bytes.size(); j++) begin
      tb.u_drv.stage_write(stage, SREG_EXACT_KEY_SEL + 12'(4 * j), 32'(bytes[j]));
    end
  endtask

  function automatic void clear_slots(ref vliw_slot_t slots[NUM_CONT]);
    for (int i = 0; i < NUM_CONT; i++) slots[i] = '0;
  endfunction

  // instruction writes of the stage programs, issued after the register writes
  typedef struct {
    int unsigned stage;
    int unsigned action;
    vliw_slot_t  slots[NUM_CONT];
  } instr_item_t;

  instr_item_t instr_q[$];

  function automatic void instr_later(input int unsigned stage, input int unsigned action,
                                      input vliw_slot_t slots[NUM_CONT]);
    instr_item_t item;
    item.stage  = stage;
    item.action = action;
    item.slots  = slots;
    instr_q.push_back(item);
  endfunction

  task automatic load_instructions();
    /*verilator no_inline_task*/
    while (instr_q.size() != 0) begin
      instr_item_t item;
      item = instr_q.pop_front();
      tb.u_drv.instr_write(item.stage, item.action, item.slots);
    end
  endtask

  // the stage programs
  task automatic load_stages(input int unsigned row_mask_s1 = 11'h7FF, input bit selectors = 1'b0);
    /*verilator no_inline_task*/
    vliw_slot_t  slots[NUM_CONT];
    int unsigned next;

    // stage 0, exact on the destination MAC
    stage_common(0, MATCH_EXACT, 6, 0, 0, 1, 1, 11'h7FF);
    key_select(0,
               '{
                   phv_byte(H_BASE + 2, 0),
                   phv_byte(H_BASE + 2, 1),
                   phv_byte(H_BASE + 1, 0),
                   phv_byte(H_BASE + 1, 1),
                   phv_byte(H_BASE + 0, 0),
                   phv_byte(H_BASE + 0, 1)
               });
    clear_slots(slots);
    slots[C_EGRESS_PORT] = vslot(VOP_SET, BSRC_IMM, 16'h01FF);
    instr_later(0, 0, slots);
    clear_slots(slots);
    slots[C_EGRESS_PORT] = vslot(VOP_SET, BSRC_ACTION_DATA, 0, 0, 5'd0);
    slots[C_QUEUE] = vslot(VOP_SET, BSRC_IMM, 16'd3);
    slots[W_BASE+48] = vslot(VOP_SET, BSRC_ACTION_DATA, 0, 0, 5'd1);
    instr_later(0, 1, slots);

    // stage 1, exact on the destination address
    stage_common(1, MATCH_EXACT, 4, 2, 0, 2, 2, row_mask_s1);
    key_select(1,
               '{
                   phv_byte(TEST_C_DST_IP, 0),
                   phv_byte(TEST_C_DST_IP, 1),
                   phv_byte(TEST_C_DST_IP, 2),
                   phv_byte(TEST_C_DST_IP, 3)
               });
    clear_slots(slots);
    slots[C_EGRESS_PORT] = vslot(VOP_SET, BSRC_ACTION_DATA, 0, 0, 5'd0);
    slots[TEST_C_TTL] = vslot(VOP_SUB, BSRC_IMM, 16'd1, 7'd0);
    slots[C_DIGEST_TYPE] = vslot(VOP_SET, BSRC_ACTION_DATA, 0, 0, 5'd8);
    slots[W_BASE+49] = vslot(VOP_SET, BSRC_ACTION_DATA, 0, 0, 5'd3);
    if (selectors) begin
      slots[tb.u_test.u_selprog.CEcmpDesc] =
          vslot(VOP_SET, BSRC_ACTION_DATA, 0, 0, 5'(tb.u_test.u_selprog.ROUTE_DESC_FIELD));
    end
    instr_later(1, 1, slots);
    clear_slots(slots);
    slots[C_FLAGS] = vslot(VOP_SET, BSRC_IMM, 16'd1, 0, 0, 1'b1, 2'(PRED_HIT), 1'b1);
    slots[C_COLOR] = vslot(VOP_SET, BSRC_IMM, 16'd5, 0, 0, 1'b1, 2'(PRED_HIT), 1'b0);
    instr_later(1, 2, slots);

    // stage 2, exact on destination port and protocol
    stage_common(2, MATCH_EXACT, 3, 0, 0, 3, 3, 11'h7FF);
    key_select(2,
               '{phv_byte(TEST_C_DPORT, 0), phv_byte(TEST_C_DPORT, 1), phv_byte(TEST_C_PROTO, 0)});
    clear_slots(slots);
    slots[W_BASE+50] = vslot(VOP_XOR, BSRC_ACTION_DATA, 0, 7'd2, 5'd0);
    slots[C_MIRROR]  = vslot(VOP_SET, BSRC_IMM, 16'h0077);
    instr_later(2, 3, slots);

    // stages 3 to 10, keyless
    stage_common(3, MATCH_KEYLESS, 0, 4, 0, 4, 4, 11'h7FF);
    clear_slots(slots);
    slots[W_BASE+51] = vslot(VOP_COPY, BSRC_ZERO, 0, 7'd2);
    slots[W_BASE+52] = vslot(VOP_ADD, BSRC_IMM, 16'h1234, 7'd3);
    instr_later(3, 4, slots);

    stage_common(4, MATCH_KEYLESS, 0, 5, 7, 5, 5, 11'h7FF);
    clear_slots(slots);
    slots[W_BASE+53] = vslot(VOP_SADD, BSRC_ACTION_DATA, 0, 7'd0, 5'd2);
    instr_later(4, 5, slots);

    if (!selectors) begin
      stage_common(5, MATCH_KEYLESS, 0, 6, 0, 6, 6, 11'h7FF);
      clear_slots(slots);
      slots[W_BASE+54] = vslot(VOP_MIN, BSRC_IMM, 16'h7FFF, 7'd2);
      slots[W_BASE+55] = vslot(VOP_MAX, BSRC_IMM, 16'h8000, 7'd3);
      instr_later(5, 6, slots);
    end

    stage_common(6, MATCH_KEYLESS, 0, 7, 0, 7, 7, 11'h7FF);
    clear_slots(slots);
    slots[W_BASE+51] = vslot(VOP_ADD, BSRC_OWN, 0, 7'd3);
    instr_later(6, 7, slots);

    stage_common(7, MATCH_KEYLESS, 0, 8, 0, 8, 8, 11'h7FF);
    clear_slots(slots);
    slots[W_BASE+52] = vslot(VOP_SHL, BSRC_IMM, 16'd3, 7'd52);
    slots[C_MCAST]   = vslot(VOP_SHR, BSRC_IMM, 16'd4, 7'd9);
    slots[B_BASE+2]  = vslot(VOP_SHL, BSRC_IMM, 16'd9, 7'd1);
    instr_later(7, 8, slots);

    if (!selectors) begin
      stage_common(8, MATCH_KEYLESS, 0, 9, 0, 9, 9, 11'h7FF);
      clear_slots(slots);
      slots[W_BASE+53] = vslot(VOP_DEPOSIT, BSRC_ZERO, 16'(8 | (4 << 5) | (19 << 10)), 7'd2);
      instr_later(8, 9, slots);
    end else begin
      // next hop in stage 5 and port in stage 8, both selector tables
      tb.u_test.u_selprog.load_stages();
    end

    stage_common(9, MATCH_KEYLESS, 0, 10, 0, 10, 10, 11'h7FF);
    clear_slots(slots);
    slots[W_BASE+54] = vslot(VOP_NOT, BSRC_ZERO, 0, 7'd54);
    slots[TEST_C_VLAN_TCI] = vslot(VOP_INVALID);
    instr_later(9, 10, slots);

    stage_common(10, MATCH_KEYLESS, 0, 11, 0, 11, 11, 11'h7FF);
    clear_slots(slots);
    slots[W_BASE+55]  = vslot(VOP_AND, BSRC_IMM, 16'hF0F0, 7'd55);
    slots[TEST_C_TTL] = vslot(VOP_OR, BSRC_IMM, 16'h0080, 7'd0);
    instr_later(10, 11, slots);

    // stage 11, exact on the source port
    stage_common(11, MATCH_EXACT, 2, 13, 0, TABLE_END, TABLE_END, 11'h7FF);
    key_select(11, '{phv_byte(TEST_C_SPORT, 0), phv_byte(TEST_C_SPORT, 1)});
    clear_slots(slots);
    slots[C_EGRESS_PORT] = vslot(VOP_SET, BSRC_ACTION_DATA, 0, 0, 5'd0);
    slots[C_MCAST] = vslot(VOP_XOR, BSRC_ACTION_DATA, 0, 7'd86, 5'd1);
    instr_later(11, 12, slots);
    clear_slots(slots);
    slots[W_BASE+48] = vslot(VOP_SUB, BSRC_IMM, 16'd1, 7'd48);
    slots[C_QUEUE]   = vslot(VOP_MAX, BSRC_IMM, 16'd2, 7'd63);
    instr_later(11, 13, slots);
  endtask

  task automatic load_action_data(input bit selectors = 1'b0);
    /*verilator no_inline_task*/
    tb.u_drv.ad_write(4, 7, {160'd0, 32'hFFFF_0000, 64'd0});
    for (int i = 0; i < NUM_MACS; i++) begin
      tb.u_drv.ad_write(0, 16 + i, {192'd0, 32'hA000_0000 | 32'(i), 32'(i + 1)});
    end
    // a route's group descriptor in field 4, shared by the routes of the group
    for (int i = 0; i < NUM_IPS; i++) begin
      tb.u_drv.ad_write(1, 100 + i, {
                        96'd0,
                        selectors ? tb.u_test.u_selprog.route_desc(i) : 32'd0,
                        32'(i) * 32'h0101_0101,
                        24'd0,
                        8'(i % 3),
                        64'(16'h40 + 16'(i))
                        });
    end
    for (int i = 0; i < 4; i++) begin
      tb.u_drv.ad_write(2, 200 + i, {224'd0, 32'h5A5A_0000 | 32'(i)});
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      tb.u_drv.ad_write(11, 300 + i, {224'd0, 16'hC000 | 16'(i), 16'h0100 + 16'(i)});
    end
    if (selectors) tb.u_test.u_selprog.load_action_data();
  endtask

  task automatic insert_entries(input int unsigned num_ips = NUM_IPS);
    /*verilator no_inline_task*/
    exact_entry_t e;
    bit placed;
    for (int i = 0; i < NUM_MACS; i++) begin
      e = '0;
      e.key = mac_key(macs[i]);
      e.action = 5'd1;
      e.ad_addr = 12'(16 + i);
      e.res_idx = 14'(i);
      tb.u_drv.exact_insert(0, e, placed);
      tb.u_drv.check(placed, "stage 0 entry not placed");
    end
    for (int i = 0; i < num_ips; i++) begin
      e = '0;
      e.key = ip_key(ips[i]);
      e.action = 5'd1;
      e.ad_addr = 12'(100 + i);
      e.res_idx = 14'(i);
      tb.u_drv.exact_insert(1, e, placed);
      tb.u_drv.check(placed, "stage 1 entry not placed");
    end
    for (int i = 0; i < 4; i++) begin
      e = '0;
      e.key = dport_key(dports[i], 8'd17);
      e.action = 5'd3;
      e.ad_addr = 12'(200 + i);
      tb.u_drv.exact_insert(2, e, placed);
      tb.u_drv.check(placed, "stage 2 entry not placed");
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      e = '0;
      e.key = EXACT_KEY_W'(sports[i]);
      e.action = 5'd12;
      e.ad_addr = 12'(300 + i);
      tb.u_drv.exact_insert(11, e, placed);
      tb.u_drv.check(placed, "stage 11 entry not placed");
    end
  endtask

  task automatic load_deparser();
    /*verilator no_inline_task*/
    int unsigned conts[$];
    conts = '{
        H_BASE + 0,
        H_BASE + 1,
        H_BASE + 2,
        H_BASE + 3,
        H_BASE + 4,
        H_BASE + 5,
        TEST_C_VLAN_TCI,
        TEST_C_ETH_TYPE,
        W_BASE + 0,
        W_BASE + 1,
        TEST_C_TTL,
        TEST_C_PROTO,
        TEST_C_IP_CSUM,
        TEST_C_SRC_IP,
        TEST_C_DST_IP,
        TEST_C_SPORT,
        TEST_C_DPORT,
        TEST_C_UDP_LEN,
        TEST_C_UDP_CSUM,
        W_BASE + 50,
        W_BASE + 51
    };
    foreach (conts[i]) begin
      tb.u_drv.wr(DEPARSER_BASE + 20'(DREG_EMIT) + 20'(4 * i), {
                  1'b1, 15'd0, 8'(conts[i]), 8'(conts[i])});
    end
  endtask

  task automatic load_digest(input int unsigned rate, input int unsigned burst);
    /*verilator no_inline_task*/
    int unsigned list0[$];
    int unsigned list1[$];
    list0 = '{TEST_C_DST_IP, TEST_C_DPORT, TEST_C_PROTO};
    list1 = '{TEST_C_SRC_IP, W_BASE + 48, C_EGRESS_PORT};
    foreach (list0[i])
      tb.u_drv.wr(DIGEST_BASE + 20'(GREG_FIELD) + 20'(4 * i), {1'b1, 23'd0, 8'(list0[i])});
    foreach (list1[i]) begin
      tb.u_drv.wr(DIGEST_BASE + 20'(GREG_FIELD) + 20'h40 + 20'(4 * i), {1'b1, 23'd0, 8'(list1[i])});
    end
    tb.u_drv.wr(DIGEST_BASE + 20'(GREG_RATE), 32'(rate));
    tb.u_drv.wr(DIGEST_BASE + 20'(GREG_BURST), 32'(burst));
  endtask

  // the whole L2/L3 program, all 12 stages executing, then enable
  task automatic load_l2l3(input bit deep, input int unsigned rate = 65536,
                           input int unsigned burst = 16, input int unsigned row_mask_s1 = 11'h7FF,
                           input int unsigned num_ips = NUM_IPS, input bit selectors = 1'b0);
    /*verilator no_inline_task*/
    // Commands are held until initialization is done, so every register write goes
    // first and overlaps the initialization, and the table writes follow.
    if (selectors) tb.u_test.u_selprog.plan(num_ips);
    load_parser();
    load_stages(row_mask_s1, selectors);
    if (selectors) tb.u_test.u_selprog.load_live();
    load_deparser();
    load_digest(rate, burst);
    load_instructions();
    load_action_data(selectors);
    tb.u_drv.flip(12'hFFF);
    insert_entries(num_ips);
    if (selectors) tb.u_test.u_selprog.load_buckets();
    tb.u_drv.wait_cmd_idle();
    tb.u_drv.wait_idle();
    tb.u_drv.set_ctrl(1'b0, deep, 4'd0);
    tb.u_drv.set_ctrl(1'b1, deep, 4'd0);
  endtask

  // packets
  function automatic pkt_desc_t base_desc();
    pkt_desc_t d;
    d.dst_mac = ($urandom_range(99, 0) < 80) ?
        macs[$urandom_range(NUM_MACS-1, 0)] : {16'h0200, 32'($urandom)};
    d.src_mac = {16'h0600, 32'($urandom)};
    d.vlans = 0;
    d.ethertype = 16'h0800;
    d.ip_version = 4'd4;
    d.ttl = 8'($urandom_range(255, 1));
    d.proto = ($urandom_range(99, 0) < 85) ? 8'd17 : 8'd6;
    d.src_ip = $urandom;
    d.dst_ip = ($urandom_range(99, 0) < 75) ? ips[$urandom_range(NUM_IPS-1, 0)] : $urandom;
    d.sport = ($urandom_range(99, 0) < 50) ? sports[$urandom_range(NUM_PORTS-1, 0)] : 16'($urandom);
    d.dport = ($urandom_range(99, 0) < 60) ? dports[$urandom_range(3, 0)] : 16'($urandom);
    d.pkt_len = $urandom_range(1518, 64);
    return d;
  endfunction

  function automatic hdr_in_t packet(pkt_desc_t d);
    timestamp += 48'($urandom_range(400, 1));
    return build_packet(d, timestamp, 9'($urandom_range(63, 0)));
  endfunction

  // a mix of the parse paths
  function automatic hdr_in_t mixed_packet(int unsigned max_vlans = 3);
    pkt_desc_t   d;
    int unsigned pick;
    d = base_desc();
    pick = $urandom_range(99, 0);
    if (pick < 15) d.vlans = $urandom_range(max_vlans, 1);
    else if (pick < 20) d.ethertype = 16'h88CC;
    else if (pick < 24) d.ethertype = 16'h86DD;
    else if (pick < 27) d.ethertype = 16'($urandom);
    return packet(d);
  endfunction

endmodule
