module tb_model;

  import pzl_pkg::*;
  import pzl_phv_pkg::*;
  import pzl_cfg_pkg::*;
  import pzl_model_pkg::*;
  import pzl_programs_pkg::*;
  import pzl_hex_reader_pkg::*;

  localparam int unsigned EXPECTED_CHECKS = 143;

  int unsigned checks;
  int unsigned failures;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      failures++;
      $error("check failed: %s", what);
    end
  endfunction

  function automatic void check_value(bit [63:0] got, bit [63:0] want, string what);
    checks++;
    if (got !== want) begin
      failures++;
      $error("check failed: %s, got %0h, want %0h", what, got, want);
    end
  endfunction

  function automatic hdr_in_t make_header(byte unsigned bytes[$], int unsigned byte_count,
                                          int unsigned port, bit [47:0] timestamp);
    hdr_in_t h;
    h.data = '0;
    foreach (bytes[i]) h.data[8*i+:8] = bytes[i];
    h.byte_count = byte_count;
    h.port = port;
    h.pkt_len = bytes.size();
    h.timestamp = timestamp;
    return h;
  endfunction

  function automatic void write_parser_entry(pzl_model model, int unsigned index,
                                             parser_entry_t entry);
    prog_t prog;
    parser_entry_prog(prog, index, entry);
    void'(load_model(model, prog));
  endfunction

  // crc values from polynomial division of key * x^32, computed outside the simulator
  task automatic test_crc();
    bit [127:0] key  [4];
    bit [ 31:0] seed [4];
    bit [ 31:0] want0[4];
    bit [ 31:0] want1[4];
    key   = '{128'h0123456789ABCDEF_FEDCBA9876543210, 128'h1, 128'hC0A80001, '1};
    seed  = '{32'h0, 32'hDEADBEEF, 32'h13579BDF, 32'h5A5A5A5A};
    want0 = '{32'h43cc38ca, 32'h80dc4386, 32'h8efbaeac, 32'h720470ea};
    want1 = '{32'hf37390a2, 32'hac816068, 32'h59fe0a94, 32'hd9daebb8};
    for (int i = 0; i < 4; i++) begin
      check_value(hash_crc32(key[i] ^ {4{seed[i]}}, HASH_POLY0), want0[i], "crc way 0");
      check_value(hash_crc32(key[i] ^ {4{seed[i]}}, HASH_POLY1), want1[i], "crc way 1");
    end
    check_value(hash_row(0, 128'hC0A80001, 32'h13579BDF, 11'h7FF, 11'h0), 11'h6AC, "row way 0");
    check_value(hash_row(1, 128'hC0A80001, 32'h13579BDF, 11'h0F0, 11'h400), 11'h490,
                "row way 1 with mask and base");
  endtask

  task automatic test_parse();
    pzl_model model;
    parser_entry_t entry;
    byte unsigned bytes[$];
    hdr_in_t h;
    tm_out_t out;
    digest_rec_t dig;
    model = new();

    // ethernet on ethertype 0800, then four bytes of ipv4
    entry = parser_entry(8'h01, 32'h0800_0000, 32'hFFFF_0000, 8'h02, 14, 0, 0);
    add_extract(entry, W_BASE + 0, 0);
    add_extract(entry, H_BASE + 0, 12);
    write_parser_entry(model, 0, entry);
    entry = parser_entry(8'h02, 0, 0, 8'h00, 20, 0, 1);
    add_extract(entry, B_BASE + 0, 0);
    add_extract(entry, W_BASE + 1, 16);
    add_extract(entry, B_BASE + 0, 8);
    write_parser_entry(model, 1, entry);
    model.reg_write(PARSER_BASE + PREG_CFG, 32'h0000_0C01);

    for (int i = 0; i < 12; i++) bytes.push_back(i);
    bytes = {bytes, 8'h08, 8'h00, 8'h45, 8'h00, 8'h00, 8'h28, 8'h00, 8'h01, 8'h00, 8'h00};
    bytes = {bytes, 8'h40, 8'h06, 8'hAB, 8'hCD, 8'h0A, 8'h00, 8'h00, 8'h01};
    bytes = {bytes, 8'hC0, 8'hA8, 8'h00, 8'h01, 8'h55, 8'h66};
    h = make_header(bytes, bytes.size(), 3, 48'h1000);
    model.packet(h, out, dig);
    check_value(cont_get(model.last_phv, W_BASE + 0), 32'h0001_0203, "parse first extraction");
    check_value(cont_get(model.last_phv, H_BASE + 0), 16'h0800, "parse ethertype");
    check_value(cont_get(model.last_phv, B_BASE + 0), 8'h40, "higher extraction index wins");
    check_value(cont_get(model.last_phv, W_BASE + 1), 32'hC0A8_0001, "parse second transition");
    check_value(cont_get(model.last_phv, C_PARSE_ERR), PERR_NONE, "clean parse");
    check_value(cont_get(model.last_phv, C_PAYLOAD_OFF), 34, "payload offset after done");
    check_value(model.last_phv.valid[B_BASE+1], 0, "untouched container invalid");
    check(dig.valid == 0 && out.hdr_len == 0, "no emit and no digest without a program");

    // second transition reaches past the byte count
    h.byte_count = 32;
    model.packet(h, out, dig);
    check_value(cont_get(model.last_phv, C_PARSE_ERR), PERR_SHORT, "short extraction");
    check_value(cont_get(model.last_phv, C_PAYLOAD_OFF), 14, "short payload offset");
    check_value(model.last_phv.valid[W_BASE+1], 0, "short transition writes nothing");
    check_value(model.last_phv.valid[W_BASE+0], 1, "earlier transition kept");

    // advance past the byte count alone
    h.byte_count = 33;
    model.packet(h, out, dig);
    check_value(cont_get(model.last_phv, C_PARSE_ERR), PERR_SHORT, "short advance");

    // lookahead beyond the byte count reads zero and misses
    h.byte_count = 12;
    model.packet(h, out, dig);
    check_value(cont_get(model.last_phv, C_PARSE_ERR), PERR_TCAM_MISS, "zero-padded lookahead");
    check_value(cont_get(model.last_phv, C_PAYLOAD_OFF), 0, "miss payload offset");

    // interface rule broken
    h.byte_count = 0;
    model.packet(h, out, dig);
    check_value(cont_get(model.last_phv, C_PARSE_ERR), PERR_BAD_HDR, "bad header");
    check_value(model.last_phv.valid[W_BASE+0], 0, "bad header not parsed");
    check_value(cont_get(model.last_phv, C_BYTE_COUNT), 0, "bad header byte count");

    // self loop runs into the depth limit, shallow and deep
    entry = parser_entry(8'h02, 0, 0, 8'h02, 1, 0, 0);
    write_parser_entry(model, 1, entry);
    h.byte_count = bytes.size();
    model.packet(h, out, dig);
    check_value(cont_get(model.last_phv, C_PARSE_ERR), PERR_DEPTH, "shallow depth");
    check_value(cont_get(model.last_phv, C_PAYLOAD_OFF), 14 + 7, "shallow depth offset");
    model.reg_write(GLOBAL_BASE + REG_CTRL, 32'h2);
    model.packet(h, out, dig);
    check_value(cont_get(model.last_phv, C_PAYLOAD_OFF), 14 + 15, "deep depth offset");

    // load an entry back into the staging registers
    model.reg_write(PARSER_BASE + PREG_LOAD, 0);
    check_value(model.reg_read(PARSER_BASE + PREG_STAGING + 12), 32'h0000_0E02, "PLOAD word 3");
    check_value(model.reg_read(PARSER_BASE + PREG_STAGING + 20), 32'h8000_400C,
                "PLOAD extraction 1");
  endtask

  task automatic test_actions();
    pzl_model model;
    parser_entry_t entry;
    vliw_slot_t slots[NUM_CONT];
    prog_t prog;
    stage_cfg_t cfg;
    bit [AD_W-1:0] ad;
    byte unsigned bytes[$];
    hdr_in_t h;
    tm_out_t out;
    digest_rec_t dig;
    tm_meta_t meta;
    byte unsigned want[$];
    model = new();

    entry = parser_entry(8'h00, 0, 0, 8'h00, 7, 0, 1);
    add_extract(entry, B_BASE + 10, 0);
    add_extract(entry, H_BASE + 20, 1);
    add_extract(entry, W_BASE + 5, 3);
    parser_entry_prog(prog, 0, entry);

    // keyless stage 3 runs its miss action
    cfg = '0;
    cfg.enable = 1;
    cfg.kind = MATCH_KEYLESS;
    cfg.hit_next = 4'd9;
    cfg.miss_next = 4'd15;
    cfg.miss_action = 5'd3;
    cfg.miss_ad_addr = 12'd5;
    stage_cfg_prog(prog, 3, cfg);
    prog.push_back(flip_item(12'h008));
    prog.push_back(reg_item(GLOBAL_BASE + REG_CTRL, 32'h31));

    foreach (slots[c]) slots[c] = '0;
    slots[B_BASE+10] = vliw_slot(VOP_SADD, BSRC_IMM, 0, 16'h0020, 10);
    slots[B_BASE+11] = vliw_slot(VOP_ADD, BSRC_IMM, 0, 16'h0020, 10);
    slots[B_BASE+12] = vliw_slot(VOP_SET, BSRC_IMM, 0, 7, 0, 1, 0, PRED_HIT);
    slots[B_BASE+13] = vliw_slot(VOP_SET, BSRC_IMM, 0, 9, 0, 1, 1, PRED_HIT);
    slots[H_BASE+20] = vliw_slot(VOP_SADD, BSRC_ACTION_DATA, 3, 0, 20);
    slots[H_BASE+21] = vliw_slot(VOP_SADD, BSRC_ACTION_DATA, 4 + 16, 0, 20);
    slots[H_BASE+22] = vliw_slot(VOP_DEPOSIT, BSRC_ZERO, 0, 16'h2C84, 20);
    slots[W_BASE+5] = vliw_slot(VOP_SUB, BSRC_IMM, 0, 16'hFFFF, 5);
    slots[W_BASE+6] = vliw_slot(VOP_SADD, BSRC_IMM, 0, 16'h8000, 5);
    slots[W_BASE+7] = vliw_slot(VOP_SADD, BSRC_ACTION_DATA, 4, 0, 5);
    slots[W_BASE+8] = vliw_slot(VOP_SHL, BSRC_IMM, 0, 32, 5);
    slots[W_BASE+9] = vliw_slot(VOP_SHR, BSRC_OWN, 0, 0, 5);
    slots[B_BASE+14] = vliw_slot(VOP_INVALID);
    slots[C_DIGEST_TYPE] = vliw_slot(VOP_SET, BSRC_IMM, 0, 2);
    instr_prog(prog, 3, 3, slots);
    ad = '0;
    ad[16*3+:16] = 16'h0005;
    ad[16*4+:16] = 16'h0020;
    ad[32*4+:32] = 32'hFFFF_FFFC;
    ad_prog(prog, 3, 5, ad);

    prog.push_back(
        reg_item(DEPARSER_BASE + DREG_EMIT + 0, 32'h8000_0000 | ((B_BASE + 10) << 8) | (B_BASE + 10)
        ));
    prog.push_back(
        reg_item(DEPARSER_BASE + DREG_EMIT + 4, 32'h8000_0000 | ((B_BASE + 12) << 8) | (B_BASE + 12)
        ));
    prog.push_back(
        reg_item(DEPARSER_BASE + DREG_EMIT + 8, 32'h8000_0000 | ((H_BASE + 20) << 8) | (H_BASE + 20)
        ));
    prog.push_back(
        reg_item(DEPARSER_BASE + DREG_EMIT + 12, 32'h8000_0000 | ((W_BASE + 5) << 8) | (W_BASE + 5)
        ));
    prog.push_back(reg_item(DIGEST_BASE + GREG_FIELD + 32'h40 + 0, 32'h8000_0000 | (W_BASE + 5)));
    prog.push_back(reg_item(DIGEST_BASE + GREG_FIELD + 32'h40 + 4, 32'h0000_0000 | (B_BASE + 11)));
    prog.push_back(reg_item(DIGEST_BASE + GREG_FIELD + 32'h40 + 8, 32'h8000_0000 | (B_BASE + 10)));
    check_value(load_model(model, prog), 0, "action program claimed");

    bytes = '{8'hF0, 8'hFF, 8'hF0, 8'h00, 8'h00, 8'h00, 8'h05, 8'h99};
    h = make_header(bytes, bytes.size(), 9'h123, 48'hABCD_0123_4567);
    h.pkt_len = 1500;
    model.packet(h, out, dig);
    check_value(cont_get(model.last_phv, B_BASE + 10), 8'hFF, "SADD saturates 8 bits");
    check_value(cont_get(model.last_phv, B_BASE + 11), 8'h10, "ADD wraps 8 bits");
    check_value(model.last_phv.valid[B_BASE+12], 0, "predicated on hit, skipped on miss");
    check_value(cont_get(model.last_phv, B_BASE + 13), 9, "inverted predicate runs on miss");
    check_value(cont_get(model.last_phv, H_BASE + 20), 16'hFFF5, "SADD 16 bits below limit");
    check_value(cont_get(model.last_phv, H_BASE + 21), 16'hFFFF, "SADD saturates 16 bits");
    check_value(cont_get(model.last_phv, H_BASE + 22), 16'h0F00, "DEPOSIT");
    check_value(cont_get(model.last_phv, W_BASE + 5), 32'h6, "SUB of sign-extended immediate");
    check_value(cont_get(model.last_phv, W_BASE + 6), 32'hFFFF_8005, "SADD 32 bits below limit");
    check_value(cont_get(model.last_phv, W_BASE + 7), 32'hFFFF_FFFF, "SADD saturates 32 bits");
    check_value(cont_get(model.last_phv, W_BASE + 8), 32'h0, "SHL by the width");
    check_value(model.last_phv.valid[W_BASE+8], 1, "a running slot sets valid");
    check_value(cont_get(model.last_phv, W_BASE + 9), 32'h5, "SHR by own value 0");
    check_value(model.last_phv.valid[B_BASE+14], 0, "INVALID");

    // emitted header and metadata
    want = '{8'hFF, 8'hFF, 8'hF5, 8'h00, 8'h00, 8'h00, 8'h06};
    check_value(out.hdr_len, 7, "emitted length");
    check_value(out.hdr[55:0], 56'h06_0000_00F5_FFFF, "emitted bytes");
    check_value(out.hdr[HDR_BITS-1:56], 0, "zero past the header");
    meta = out.meta;
    check_value(meta.parse_err, 0, "meta parse error");
    check_value(meta.payload_off, 7, "meta payload offset");
    check_value(meta.in_port, 9'h123, "meta port");
    check_value(meta.pkt_len, 1500, "meta length");
    check_value(meta.byte_count, 8, "meta byte count");
    check_value(meta.timestamp, 48'hABCD_0123_4567, "meta timestamp");
    check_value(meta.emitted_len, 7, "meta emitted length");
    check_value(meta.bank, 12'h008, "meta bank after flip of stage 3");
    check_value(meta.digest_type, 2, "meta digest type");
    check_value(meta.truncated, 0, "not truncated");

    // digest from field list 1
    want = '{2, 5, 8'h01, 8'h23, 8'hAB, 8'hCD, 8'h01, 8'h23, 8'h45, 8'h67, 0, 0, 0, 0, 0, 0};
    want = {want, 8'h00, 8'h00, 8'h00, 8'h06, 8'hFF};
    check(dig.valid, "digest produced");
    check(dig.bytes == want, "digest bytes");

    // 128 emits of a word are cut at 256 bytes
    for (int i = 0; i < EMIT_ENTRIES; i++) begin
      model.reg_write(DEPARSER_BASE + DREG_EMIT + 4 * i,
                      32'h8000_0000 | ((W_BASE + 5) << 8) | (W_BASE + 6));
    end
    model.packet(h, out, dig);
    meta = out.meta;
    check_value(out.hdr_len, 256, "truncated length");
    check_value(meta.truncated, 1, "truncated flag");
    check_value(out.hdr[8*255+:8], 8'h05, "last byte kept");

    // the shadow bank of stage 3 holds the reset configuration after the flip
    check_value(model.reg_read(stage_addr(3, SREG_TABLE_CTRL)), 0, "shadow after flip");
    check_value(model.reg_read(stage_addr(3, SREG_STATUS)), 1, "active bank");
    model.flip(12'h008);
    model.packet(h, out, dig);
    check_value(cont_get(model.last_phv, B_BASE + 10), 8'hF0, "stage off after second flip");
    check_value(model.reg_read(stage_addr(3, SREG_NEXT_TABLE)), 8'hF9, "shadow after second flip");
  endtask

  task automatic test_control();
    pzl_model model;
    ctrl_t ctrl;
    bit [CTRL_DATA_BITS-1:0] data;
    bit [CTRL_DATA_BITS-1:0] rdata;
    bit claimed;
    model = new();

    ctrl = '0;
    ctrl.op = OP_WRITE;
    ctrl.stage = 4'd7;
    ctrl.tbl = TBL_ACTION_DATA;
    ctrl.addr = 16'd4095;
    data = {CTRL_DATA_BITS / 32{32'hA5A5_0001}};
    model.ctrl_slot(ctrl, data, rdata, claimed);
    check(claimed, "action-data write claimed");
    check_value(model.ad_row(7, 4095), {8{32'hA5A5_0001}}, "action data written");
    ctrl.op = OP_READ_CLEAR;
    model.ctrl_slot(ctrl, '0, rdata, claimed);
    check(claimed && rdata == CTRL_DATA_BITS'({8{32'hA5A5_0001}}), "read-and-clear returns row");
    check_value(model.reg_read(GLOBAL_BASE + REG_STAGING + 28), 32'hA5A5_0001,
                "read data in staging");
    check_value(model.reg_read(GLOBAL_BASE + REG_STAGING + 32), 0, "staging above the row");
    check_value(model.ad_row(7, 4095), 0, "row cleared");
    ctrl.addr = 16'd4096;
    model.ctrl_slot(ctrl, '0, rdata, claimed);
    check(!claimed, "address beyond the table unclaimed");
    ctrl.op   = OP_WRITE;
    ctrl.tbl  = TBL_INSTR;
    ctrl.addr = 16 * 31 + 14;
    model.ctrl_slot(ctrl, data, rdata, claimed);
    check(!claimed, "instruction chunk 14 unclaimed");
    ctrl.addr = 16 * 31 + 13;
    model.ctrl_slot(ctrl, data, rdata, claimed);
    check(claimed, "instruction chunk 13 claimed");
    check_value(model.instr_slot(7, 31, 223), 40'hA5_A500_01A5, "last instruction slot");
    ctrl.tbl  = TBL_TCAM;
    ctrl.addr = 0;
    model.ctrl_slot(ctrl, data, rdata, claimed);
    check(!claimed, "ternary table unclaimed");
    ctrl.tbl  = TBL_STASH;
    ctrl.addr = 7;
    model.ctrl_slot(ctrl, data, rdata, claimed);
    check(claimed && model.stash(7, 1, 3) == data[EXACT_ENTRY_W-1:0], "stash bank 1 entry 3");

    check_value(model.reg_read(GLOBAL_BASE + REG_ID), ID_VALUE, "ID");
    model.reg_write(GLOBAL_BASE + REG_CTRL, 32'hFFFF_FFFF);
    check_value(model.reg_read(GLOBAL_BASE + REG_CTRL), 32'hF3, "CTRL fields");
    check_value(model.reg_read(DIGEST_BASE + GREG_RATE), 65536, "RATE reset value");
    check_value(model.reg_read(DIGEST_BASE + GREG_BURST), 16, "BURST reset value");
    check(!model.reg_okay(GLOBAL_BASE + REG_STATUS, 1), "write to read-only answers SLVERR");
    check(!model.reg_okay(stage_addr(12, SREG_TABLE_CTRL), 0), "stage 12 has no registers");
    check(!model.reg_okay(stage_addr(0, 12'h024), 1), "hole in stage registers");
    check(!model.reg_okay(GLOBAL_BASE + REG_CTRL, 1, 4'h7), "partial strobe");
  endtask

  task automatic test_meter_time();
    pzl_model model;
    hdr_in_t h;
    tm_out_t out;
    digest_rec_t dig;
    bit [47:0] stamp[6];
    bit [47:0] want[6];
    model = new();
    stamp = '{
        48'h0000_0000_1000,
        48'h0000_0000_0FFB,
        48'h8000_0000_1000,
        48'h7FFF_FFFF_FFFF,
        48'hFFFF_FFFF_FFF0,
        48'h0000_0000_0003
    };
    want = '{
        48'h0000_0000_1000,
        48'h0000_0000_1000,
        48'h0000_0000_1000,
        48'h7FFF_FFFF_FFFF,
        48'hFFFF_FFFF_FFF0,
        48'h0000_0000_0003
    };
    h = make_header('{8'h00}, 1, 0, 0);
    foreach (stamp[i]) begin
      h.timestamp = stamp[i];
      model.packet(h, out, dig);
      check_value({cont_get(model.last_phv, C_MTIME_HI), cont_get(model.last_phv, C_MTIME_LO)},
                  want[i], "meter time");
    end
  endtask

  task automatic test_l2l3();
    pzl_model model;
    pzl_l2l3 tables;
    prog_t prog;
    byte unsigned bytes[$];
    byte unsigned want[$];
    hdr_in_t h;
    tm_out_t out;
    digest_rec_t dig;
    tm_meta_t meta;
    bit ok;
    model  = new();
    tables = new();

    l2l3_base_prog(prog);
    ok = tables.router_mac(prog, 48'h00005E000101);
    ok &= tables.ipv4_host(prog, 32'hC0A80001, 48'h02AABBCCDDEE, 48'h00005E000101, 9'd17);
    ok &= tables.ipv6_host(
        prog, 128'h20010DB8_00000000_00000000_00000001, 48'h02AABBCCDDEF, 48'h00005E000101, 9'd18
    );
    ok &= tables.l2_host(prog, 48'h020000000009, 9'd5);
    check(ok, "l2/l3 entries placed");
    prog.push_back(reg_item(GLOBAL_BASE + REG_CTRL, 32'h1));
    check_value(load_model(model, prog), 0, "l2/l3 program claimed");

    // routed ipv4 tcp: macs rewritten, ttl decremented, port from action data
    bytes = '{8'h00, 8'h00, 8'h5E, 8'h00, 8'h01, 8'h01, 8'h02, 8'h00, 8'h00, 8'h00, 8'h00, 8'h02};
    bytes = {bytes, 8'h08, 8'h00, 8'h45, 8'h00, 8'h00, 8'h28, 8'h00, 8'h01, 8'h00, 8'h00};
    bytes = {bytes, 8'h40, 8'h06, 8'h12, 8'h34, 8'h0A, 8'h00, 8'h00, 8'h01};
    bytes = {bytes, 8'hC0, 8'hA8, 8'h00, 8'h01};
    for (int i = 0; i < 20; i++) bytes.push_back(8'h30 + i);
    bytes = {bytes, 8'hEE, 8'hEE};
    h = make_header(bytes, bytes.size(), 1, 48'h10);
    model.packet(h, out, dig);
    meta = out.meta;
    want = bytes[0:53];
    want[0] = 8'h02;
    want[1] = 8'hAA;
    want[2] = 8'hBB;
    want[3] = 8'hCC;
    want[4] = 8'hDD;
    want[5] = 8'hEE;
    want[6] = 8'h00;
    want[7] = 8'h00;
    want[8] = 8'h5E;
    want[9] = 8'h00;
    want[10] = 8'h01;
    want[11] = 8'h01;
    want[22] = 8'h3F;
    check_value(out.hdr_len, 54, "routed header length");
    check_value(meta.payload_off, 54, "routed payload offset");
    ok = 1;
    for (int i = 0; i < 54; i++) ok &= out.hdr[8*i+:8] == want[i];
    check(ok, "routed header bytes");
    check_value(meta.egress_port, 17, "routed egress port");
    check_value(meta.drop, 0, "routed not dropped");
    check_value(meta.bank, 12'hFFF, "all stages on bank 1");

    // unknown ipv4 host: ipv6 stage misses and drops, header unchanged
    h.data[8*33+:8] = 8'h02;
    model.packet(h, out, dig);
    meta = out.meta;
    check_value(meta.drop, 1, "unknown host dropped");
    check_value(out.hdr[8*22+:8], 8'h40, "dropped ttl unchanged");
    check_value(model.last_result[STAGE_IPV6].hit, 0, "ipv6 stage ran and missed");

    // l2 hit on a host mac
    h.data[47:0] = 48'h09_00_00_00_00_02;
    model.packet(h, out, dig);
    meta = out.meta;
    check_value(meta.egress_port, 5, "l2 forward");
    check_value(meta.drop, 0, "l2 forward not dropped");
    check_value(out.hdr[8*22+:8], 8'h40, "l2 ttl unchanged");

    // routed ipv6 udp with one vlan tag
    bytes = '{8'h00, 8'h00, 8'h5E, 8'h00, 8'h01, 8'h01, 8'h02, 8'h00, 8'h00, 8'h00, 8'h00, 8'h03};
    bytes = {bytes, 8'h81, 8'h00, 8'h00, 8'h64, 8'h86, 8'hDD};
    bytes = {bytes, 8'h60, 8'h00, 8'h00, 8'h00, 8'h00, 8'h08, 8'd17, 8'd64};
    for (int i = 0; i < 16; i++) bytes.push_back(8'hF0 + i);
    bytes = {bytes, 8'h20, 8'h01, 8'h0D, 8'hB8, 8'h00, 8'h00, 8'h00, 8'h00};
    bytes = {bytes, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h01};
    bytes = {bytes, 8'h12, 8'h34, 8'h00, 8'h35, 8'h00, 8'h08, 8'h00, 8'h00};
    h = make_header(bytes, bytes.size(), 2, 48'h20);
    model.packet(h, out, dig);
    meta = out.meta;
    check_value(out.hdr_len, 66, "routed ipv6 length");
    check_value(meta.parse_err, 0, "ipv6 parse");
    check_value(out.hdr[8*25+:8], 8'd63, "hop limit decremented");
    check_value(out.hdr[8*5+:8], 8'hEF, "ipv6 next-hop mac");
    check_value(meta.egress_port, 18, "ipv6 egress port");
    check_value(meta.drop, 0, "ipv6 not dropped");
  endtask


  // a clean parse of the graph emits exactly the bytes before the payload offset
  function automatic bit round_trip(hdr_in_t h, tm_out_t out);
    tm_meta_t meta;
    meta = out.meta;
    if (meta.parse_err != PERR_NONE) return 1;
    if (out.hdr_len != meta.payload_off || meta.payload_off > h.byte_count) return 0;
    for (int i = 0; i < out.hdr_len; i++) begin
      if (out.hdr[8*i+:8] != h.data[8*i+:8]) return 0;
    end
    return 1;
  endfunction

  task automatic run_file(string dir, string name, bit deep, ref hdr_in_t headers[$],
                          ref bit [7:0] errors[$], ref bit [8:0] offsets[$], output bit trips);
    pzl_model model;
    prog_t prog;
    tm_out_t out;
    digest_rec_t dig;
    tm_meta_t meta;
    model = new();
    parse_graph_prog(prog);
    deparser_prog(prog);
    prog.push_back(reg_item(GLOBAL_BASE + REG_CTRL, {30'h1, deep, 1'b1}));
    void'(load_model(model, prog));
    headers.delete();
    errors.delete();
    offsets.delete();
    check(read_headers({dir, "/", name, ".hex"}, headers) > 0, {"read ", name});
    trips = 1;
    foreach (headers[i]) begin
      model.packet(headers[i], out, dig);
      meta = out.meta;
      errors.push_back(meta.parse_err);
      offsets.push_back(meta.payload_off);
      trips &= round_trip(headers[i], out);
    end
  endtask

  task automatic test_files();
    string dir;
    hdr_in_t headers[$];
    bit [7:0] errors[$];
    bit [8:0] offsets[$];
    bit trips;
    bit ok;
    string clean_files[4];
    if (!$value$plusargs("cases=%s", dir)) dir = "dv/tests/cases";
    clean_files = '{"ipv4_tcp", "ipv6_tcp_udp", "vlan", "mpls"};

    foreach (clean_files[f]) begin
      run_file(dir, clean_files[f], 1, headers, errors, offsets, trips);
      ok = headers.size() > 0;
      foreach (errors[i]) ok &= errors[i] == PERR_NONE;
      check(ok && trips, {clean_files[f], " parses clean and round-trips"});
    end

    run_file(dir, "ipv4_options_udp", 1, headers, errors, offsets, trips);
    ok = headers.size() == 11;
    foreach (errors[i]) ok &= errors[i] == PERR_NONE && offsets[i] == 42 + 4 * i;
    check(ok && trips, "ipv4 options 0 to 10 words");

    run_file(dir, "mpls", 0, headers, errors, offsets, trips);
    ok = headers.size() == 24;
    foreach (errors[i]) begin
      if (i % 2 == 0) ok &= errors[i] == ((i / 2 + 1 <= 4) ? PERR_NONE : PERR_DEPTH);
      else ok &= errors[i] == ((i / 2 + 1 <= 5) ? PERR_NONE : PERR_DEPTH);
    end
    check(ok && trips, "mpls stacks in shallow mode");

    // a slice ending right after ethernet misses on the zero lookahead, and an mpls stack that
    // ends at the byte count parses clean
    run_file(dir, "short", 1, headers, errors, offsets, trips);
    ok = headers.size() == 19;
    foreach (errors[i]) begin
      if (i == 3) ok &= errors[i] == PERR_TCAM_MISS;
      else if (i == 17) ok &= errors[i] == PERR_NONE;
      else ok &= errors[i] == PERR_SHORT;
    end
    check(ok && trips, "short packets");

    run_file(dir, "bad_headers", 1, headers, errors, offsets, trips);
    ok = headers.size() == 5;
    foreach (errors[i]) ok &= errors[i] == ((i < 4) ? PERR_BAD_HDR : PERR_NONE);
    check(ok && trips, "bad headers");

    run_file(dir, "random_mix", 1, headers, errors, offsets, trips);
    ok = headers.size() == 1000;
    foreach (errors[i]) ok &= errors[i] inside {PERR_NONE, PERR_TCAM_MISS, PERR_SHORT};
    check(ok && trips, "random mix parses and round-trips");
  endtask

  // a small table forces moves and the stash, and every resident key stays visible after each
  // slot of a move
  task automatic test_cuckoo();
    pzl_model model;
    pzl_cuckoo cuckoo;
    stage_cfg_t cfg;
    prog_t prog;
    prog_t one;
    exact_entry_t entry;
    bit [EXACT_KEY_W-1:0] keys[$];
    reg_write_t writes[$];
    bit placed;
    bit visible;
    bit found;
    model = new();
    cfg = '0;
    cfg.enable = 1;
    cfg.kind = MATCH_EXACT;
    cfg.key_len = 4;
    cfg.seed0 = 32'h0123_4567;
    cfg.seed1 = 32'h89AB_CDEF;
    cfg.row_mask0 = 11'h001;
    cfg.row_mask1 = 11'h001;
    cfg.row_base1 = 11'h100;
    cuckoo = new(5, cfg);
    placed = 1;
    visible = 1;
    for (int i = 0; i < 12; i++) begin
      prog.delete();
      placed &= cuckoo.insert(prog, 32'h1000 + 7 * i, 5'(i), 12'(i), 14'(i));
      foreach (prog[n]) begin
        one = '{prog[n]};
        void'(load_model(model, one));
        foreach (keys[j]) begin
          found = model.exact_lookup(5, 0, cfg, keys[j], entry);
          visible &= found && entry.action == 5'(j);
          found = model.exact_lookup(5, 1, cfg, keys[j], entry);
          visible &= found && entry.action == 5'(j);
        end
      end
      keys.push_back(32'h1000 + 7 * i);
    end
    check(placed, "twelve keys fit two rows per way and the stash");
    check(visible, "resident keys found after every slot");
    check(cuckoo.moves > 0 && cuckoo.stashed > 0, "moves and stash exercised");
    prog.delete();
    check(!cuckoo.insert(prog, 32'hFFFF, 0, 0, 0) && prog.size() == 0, "full table refuses");
    check(model.exact_lookup(5, 0, cfg, keys[0], entry) && entry.ad_addr == 0, "first key kept");

    prog.delete();
    check(cuckoo.remove(prog, keys[3]) && load_model(model, prog) == 0 && !model.exact_lookup(
          5, 0, cfg, keys[3], entry) && model.exact_lookup(5, 0, cfg, keys[4], entry),
          "remove one key");

    // register writes of a command and of a flip
    prog.delete();
    prog.push_back(cmd_item(OP_READ_CLEAR, 11, TBL_INSTR, 16'h01F3, '0, 20));
    prog.push_back(flip_item(12'h821));
    writes.delete();
    expand(prog, writes);
    check(
        writes.size() == 24 && writes[20].addr == REG_CMD_ADDR && writes[20].data == 32'h1F3 &&
              writes[21].addr == REG_CMD && writes[21].data == 32'hB33 &&
              writes[22].data == 32'h821 && writes[23].data == 32'h004,
        "command register writes");

    // a stash entry of bank 1 alone
    model = new();
    entry = '0;
    entry.valid = 1;
    entry.key = 128'h4242;
    prog.delete();
    prog.push_back(cmd_item(OP_WRITE, 5, TBL_STASH, STASH_ENTRIES + 2, CTRL_DATA_BITS'(entry), 5));
    void'(load_model(model, prog));
    check(!model.exact_lookup(5, 0, cfg, 128'h4242, entry), "stash of bank 1 unseen in bank 0");
    check(model.exact_lookup(5, 1, cfg, 128'h4242, entry), "stash of bank 1 seen in bank 1");
  endtask

  initial begin
    checks   = 0;
    failures = 0;
    test_crc();
    test_parse();
    test_actions();
    test_control();
    test_meter_time();
    test_l2l3();
    test_cuckoo();
    test_files();
    if (failures == 0 && checks == EXPECTED_CHECKS) begin
      $display("PASS: %0d checks", checks);
    end else begin
      $error("FAIL: %0d of %0d checks failed, %0d expected to run", failures, checks,
             EXPECTED_CHECKS);
    end
    $finish;
  end

endmodule
