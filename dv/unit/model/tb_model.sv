module tb_model;

  import pzl_pkg::*;
  import pzl_phv_pkg::*;
  import pzl_cfg_pkg::*;
  import pzl_model_pkg::*;
  import pzl_programs_pkg::*;
  import pzl_hex_reader_pkg::*;

  localparam int unsigned EXPECTED_CHECKS = 535;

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

  task automatic test_digest_head();
    pzl_model model;
    parser_entry_t entry;
    hdr_in_t h;
    tm_out_t out;
    digest_rec_t dig;
    tm_meta_t meta;
    byte unsigned want[$];
    model = new();

    // h93 and the digest type taken from the packet
    entry = parser_entry(8'h00, 0, 0, 8'h00, 3, 0, 1);
    add_extract(entry, C_IN_PORT, 0);
    add_extract(entry, C_DIGEST_TYPE, 2);
    write_parser_entry(model, 0, entry);
    model.reg_write(DIGEST_BASE + GREG_FIELD + 32'h80, 32'h8000_0000 | C_IN_PORT);

    h = make_header('{8'hB6, 8'h5E, 8'h03}, 3, 9'h0A1, 48'h0102_0304_0506);
    model.packet(h, out, dig);
    meta = out.meta;
    want = '{3, 2, 8'hB6, 8'h5E, 8'h01, 8'h02, 8'h03, 8'h04, 8'h05, 8'h06, 0, 0, 0, 0, 0, 0};
    want = {want, 8'hB6, 8'h5E};
    check(dig.valid && dig.bytes == want, "record head carries all 16 bits of h93");
    check_value(meta.in_port, 9'h05E, "metadata port from h93 bits 8:0");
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
    ctrl.addr = 256;
    model.ctrl_slot(ctrl, data, rdata, claimed);
    check(!claimed, "ternary entry 256 unclaimed");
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
    check(!model.reg_okay(stage_addr(0, 12'h030), 1), "hole in stage registers");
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

  // helpers for the stage tests

  function automatic void check_row(bit [255:0] got, bit [255:0] want, string what);
    checks++;
    if (got !== want) begin
      failures++;
      $error("check failed: %s, got %0h, want %0h", what, got, want);
    end
  endfunction

  // a banked register written into both banks, so that later flips keep it
  function automatic void stage_set(pzl_model model, int unsigned stage, bit [11:0] offset,
                                    bit [31:0] value);
    model.reg_write(stage_addr(stage, offset), value);
    model.flip(NUM_STAGES'(1) << stage);
    model.reg_write(stage_addr(stage, offset), value);
  endfunction

  function automatic bit [CTRL_DATA_BITS-1:0] table_op(
      pzl_model model, ctrl_op_e op, int unsigned stage, table_e tbl, int unsigned addr,
      bit [CTRL_DATA_BITS-1:0] data = '0);
    ctrl_t ctrl;
    bit [CTRL_DATA_BITS-1:0] rdata;
    bit claimed;
    ctrl = '0;
    ctrl.op = op;
    ctrl.stage = stage;
    ctrl.tbl = tbl;
    ctrl.addr = addr;
    model.ctrl_slot(ctrl, data, rdata, claimed);
    if (!claimed) begin
      failures++;
      $error("table %0d address %0d unclaimed", tbl, addr);
    end
    return rdata;
  endfunction

  function automatic bit table_claimed(pzl_model model, table_e tbl, int unsigned addr);
    ctrl_t ctrl;
    bit [CTRL_DATA_BITS-1:0] rdata;
    bit claimed;
    ctrl = '0;
    ctrl.op = OP_READ;
    ctrl.tbl = tbl;
    ctrl.addr = addr;
    model.ctrl_slot(ctrl, '0, rdata, claimed);
    return claimed;
  endfunction

  // enabled keyless stage whose miss action runs every time
  function automatic void keyless_stage(pzl_model model, int unsigned stage, bit [4:0] action,
                                        bit [13:0] resource, bit [3:0] next);
    stage_set(model, stage, SREG_TABLE_CTRL, 32'h7);
    stage_set(model, stage, SREG_NEXT_TABLE, {24'h0, next, next});
    stage_set(model, stage, SREG_MISS_ACTION, {27'h0, action});
    stage_set(model, stage, SREG_MISS_RESOURCE, {18'h0, resource});
  endfunction

  function automatic void write_instr(pzl_model model, int unsigned stage, int unsigned action,
                                      vliw_slot_t slots[NUM_CONT]);
    prog_t prog;
    instr_prog(prog, stage, action, slots);
    void'(load_model(model, prog));
  endfunction

  function automatic void clear_slots(output vliw_slot_t slots[NUM_CONT]);
    foreach (slots[c]) slots[c] = '0;
  endfunction

  // one transition extracting W0 to W3 from bytes 0 to 15 and the color container from byte 16
  function automatic pzl_model word_model();
    pzl_model model;
    parser_entry_t entry;
    model = new();
    entry = parser_entry(8'h00, 0, 0, 8'h00, 17, 0, 1);
    add_extract(entry, W_BASE + 0, 0);
    add_extract(entry, W_BASE + 1, 4);
    add_extract(entry, W_BASE + 2, 8);
    add_extract(entry, W_BASE + 3, 12);
    add_extract(entry, C_COLOR, 16);
    write_parser_entry(model, 0, entry);
    return model;
  endfunction

  function automatic hdr_in_t word_header(bit [31:0] w0, bit [31:0] w1 = 0, bit [31:0] w2 = 0,
                                          bit [31:0] w3 = 0, bit [7:0] color = 0,
                                          int unsigned pkt_len = 64, bit [47:0] stamp = 48'h100);
    byte unsigned bytes[$];
    bit [31:0] words[4];
    hdr_in_t h;
    words = '{w0, w1, w2, w3};
    foreach (words[i]) for (int b = 3; b >= 0; b--) bytes.push_back(words[i][8*b+:8]);
    bytes.push_back(color);
    h = make_header(bytes, (pkt_len < 17) ? pkt_len : 17, 0, stamp);
    h.pkt_len = pkt_len;
    return h;
  endfunction

  function automatic void run(pzl_model model, hdr_in_t h);
    tm_out_t out;
    digest_rec_t dig;
    model.packet(h, out, dig);
  endfunction

  function automatic bit [31:0] last_cont(pzl_model model, int unsigned cont);
    return model.last_phv.valid[cont] ? cont_get(model.last_phv, cont) : 32'hDEAD_BEEF;
  endfunction

  // ternary entry in the staging words: value, mask, word 10 and word 11
  function automatic bit [CTRL_DATA_BITS-1:0] tern_words(bit [159:0] value, bit [159:0] mask,
                                                         bit [31:0] word10, bit [31:0] word11);
    bit [CTRL_DATA_BITS-1:0] data;
    data = '0;
    data[159:0] = value;
    data[319:160] = mask;
    data[32*10+:32] = word10;
    data[32*11+:32] = word11;
    return data;
  endfunction

  function automatic bit [CTRL_DATA_BITS-1:0] pair_words(bit [159:0] lo_value, bit [159:0] lo_mask,
                                                         bit [159:0] hi_value, bit [159:0] hi_mask,
                                                         bit [31:0] word20, bit [31:0] word21);
    bit [CTRL_DATA_BITS-1:0] data;
    data = '0;
    data[159:0] = lo_value;
    data[319:160] = lo_mask;
    data[479:320] = hi_value;
    data[639:480] = hi_mask;
    data[32*20+:32] = word20;
    data[32*21+:32] = word21;
    return data;
  endfunction

  task automatic test_ternary();
    pzl_model model;
    vliw_slot_t slots[NUM_CONT];
    bit [CTRL_DATA_BITS-1:0] data;
    bit [CTRL_DATA_BITS-1:0] want;
    bit [CTRL_DATA_BITS-1:0] rdata;
    model = word_model();

    // key bytes 0 to 3 are W0, low byte first
    stage_set(model, 0, SREG_TABLE_CTRL, 32'h3);
    stage_set(model, 0, SREG_TERN_KEY, 4);
    for (int j = 0; j < 4; j++) stage_set(model, 0, SREG_TERN_KEY_SEL + 4 * j, 256 + j);
    stage_set(model, 0, SREG_NEXT_TABLE, 32'hFF);
    stage_set(model, 0, SREG_MISS_RESOURCE, 32'h3FFF);
    clear_slots(slots);
    slots[B_BASE+5] = vliw_slot(VOP_SET, BSRC_IMM, 0, 16'h11);
    write_instr(model, 0, 1, slots);
    slots[B_BASE+5] = vliw_slot(VOP_SET, BSRC_IMM, 0, 16'h22);
    write_instr(model, 0, 2, slots);
    slots[B_BASE+5] = vliw_slot(VOP_SET, BSRC_IMM, 0, 16'h33);
    write_instr(model, 0, 3, slots);
    keyless_stage(model, 7, 1, 0, 15);
    clear_slots(slots);
    slots[B_BASE+20] = vliw_slot(VOP_SET, BSRC_IMM, 0, 16'h70);
    write_instr(model, 7, 1, slots);

    // entry 3 invalid, entry 5 exact with next_en to stage 7, entry 9 on the top byte
    void'(table_op(
        model, OP_WRITE, 0, TBL_TCAM, 3, tern_words(32'h0A00_0001, 32'hFFFF_FFFF, 32'h0000_0003, 0)
    ));
    data = tern_words(32'h0A00_0001, 32'hFFFF_FFFF, 32'h8246_08A1, 32'hABCD_EF17);
    for (int i = 12; i < STAGING_WORDS; i++) data[32*i+:32] = 32'h5A5A_5A5A;
    void'(table_op(model, OP_WRITE, 0, TBL_TCAM, 5, data));
    void'(table_op(
        model, OP_WRITE, 0, TBL_TCAM, 9, tern_words(32'h0A00_0000, 32'hFF00_0000, 32'h8004_0022, 0)
    ));

    run(model, word_header(32'h0A00_0001));
    check(model.last_result[0].tern_hit && model.last_result[0].tern_index == 5,
          "lowest valid matching entry wins");
    check_value(
        {model.last_result[0].action, model.last_result[0].ad_addr, model.last_result[0].res_idx}, {
        5'd1, 12'h045, 14'h0123}, "entry action fields");
    check_value(last_cont(model, B_BASE + 5), 8'h11, "action of entry 5");
    check_value(last_cont(model, B_BASE + 20), 8'h70, "next_en sends the packet to stage 7");

    run(model, word_header(32'h0A00_00FF));
    check_value(last_cont(model, B_BASE + 5), 8'h22, "masked entry 9");
    check_value(last_cont(model, B_BASE + 20), 32'hDEAD_BEEF, "NEXT_TABLE.hit without next_en");
    check_value(model.last_result[0].res_idx, 14'h0002, "entry 9 resource");

    run(model, word_header(32'h0B00_0001));
    check(!model.last_result[0].hit && model.last_result[0].res_idx == 14'h3FFF,
          "ternary miss takes the miss resource");
    check_value(last_cont(model, B_BASE + 5), 32'hDEAD_BEEF, "miss action writes nothing");

    // readback in the staging layout, zero above bit 4 of word 11 and above word 11
    rdata = table_op(model, OP_READ, 0, TBL_TCAM, 5);
    want = '0;
    want[31:0] = 32'h0A00_0001;
    want[32*5+:32] = 32'hFFFF_FFFF;
    want[32*10+:32] = 32'h8246_08A1;
    want[32*11+:32] = 32'h0000_0017;
    check(rdata == want, "ternary entry readback");
    check_value(model.reg_read(GLOBAL_BASE + REG_STAGING + 4 * 11), 32'h17, "read into staging");

    // entry 3 made valid takes over
    void'(table_op(
        model, OP_WRITE, 0, TBL_TCAM, 3, tern_words(32'h0A00_0001, 32'hFFFF_FFFF, 32'h8000_0003, 0)
    ));
    run(model, word_header(32'h0A00_0001));
    check_value(last_cont(model, B_BASE + 5), 8'h33, "entry 3 now valid and lowest");

    // read-and-clear leaves entry 9 empty
    rdata = table_op(model, OP_READ_CLEAR, 0, TBL_TCAM, 9);
    check_value(rdata[32*10+:32], 32'h8004_0022, "read-and-clear returns the entry");
    run(model, word_header(32'h0A00_00FF));
    check(!model.last_result[0].hit, "cleared entry misses");
    check(table_op(model, OP_READ, 0, TBL_TCAM, 9) == '0, "cleared entry reads zero");
    check(!table_claimed(model, TBL_TCAM, 256) && !table_claimed(model, TBL_TCAM_PAIR, 128),
          "ternary addresses beyond the table unclaimed");

    // a 20-byte key still compares every entry with the low half, a 21-byte key chains
    stage_set(model, 0, SREG_TERN_KEY, 20);
    stage_set(model, 0, SREG_TERN_KEY_SEL + 4 * 19, 259);
    void'(table_op(
        model,
        OP_WRITE,
        0,
        TBL_TCAM,
        1,
        tern_words(
            160'h0A << 152, 160'hFF << 152, 32'h8000_0002, 0)
    ));
    run(model, word_header(32'h0A00_0000));
    check(model.last_result[0].tern_hit && model.last_result[0].tern_index == 1,
          "odd entry hits with a 20-byte key");
    stage_set(model, 0, SREG_TERN_KEY, 21);
    run(model, word_header(32'h0A00_0000));
    check(!model.last_result[0].hit, "21-byte key chains entry 1 behind invalid entry 0");
  endtask

  task automatic test_chained();
    pzl_model model;
    bit [CTRL_DATA_BITS-1:0] rdata;
    bit [CTRL_DATA_BITS-1:0] want;
    model = word_model();

    // 24-byte key: W0 in bytes 0 to 3, W1 in bytes 20 to 23
    stage_set(model, 0, SREG_TABLE_CTRL, 32'h3);
    stage_set(model, 0, SREG_TERN_KEY, 24);
    for (int j = 0; j < 4; j++) begin
      stage_set(model, 0, SREG_TERN_KEY_SEL + 4 * j, 256 + j);
      stage_set(model, 0, SREG_TERN_KEY_SEL + 4 * (20 + j), 260 + j);
    end
    stage_set(model, 0, SREG_NEXT_TABLE, 32'hFF);

    void'(table_op(
        model,
        OP_WRITE,
        0,
        TBL_TCAM_PAIR,
        2,
        pair_words(
            32'h1111_1111, 32'hFFFF_FFFF, 32'h2222_2222, 32'hFFFF_FFFF, 32'h800E_0063, 0)
    ));
    run(model, word_header(32'h1111_1111, 32'h2222_2222));
    check(
        model.last_result[0].hit && model.last_result[0].action == 3 &&
          model.last_result[0].res_idx == 7,
        "chained entry with both halves matching");
    run(model, word_header(32'h1111_1111, 32'h3333_3333));
    check(!model.last_result[0].hit, "chained entry with only the low half matching misses");
    run(model, word_header(32'h1211_1111, 32'h2222_2222));
    check(!model.last_result[0].hit, "chained entry with only the high half matching misses");

    // pair 6 ignores the high half
    void'(table_op(
        model,
        OP_WRITE,
        0,
        TBL_TCAM_PAIR,
        6,
        pair_words(
            32'h1111_1111, 32'hFFFF_FFFF, 0, 0, 32'h8000_0004, 0)
    ));
    run(model, word_header(32'h1111_1111, 32'h3333_3333));
    check(model.last_result[0].action == 4 && model.last_result[0].tern_index == 12,
          "pair 6 matches when pair 2 has only its low half");
    run(model, word_header(32'h1111_1111, 32'h2222_2222));
    check(model.last_result[0].action == 3, "lowest of two matching pairs");

    // entry 2p+1 carries the high half and the same action fields
    rdata = table_op(model, OP_READ, 0, TBL_TCAM, 5);
    check(
        rdata[159:0] == 32'h2222_2222 && rdata[319:160] == 32'hFFFF_FFFF &&
          rdata[32*10+:32] == 32'h800E_0063,
        "pair write fills entry 2p+1");

    // clearing the valid bit of entry 5 alone breaks pair 2, and the pair reads invalid
    void'(table_op(
        model, OP_WRITE, 0, TBL_TCAM, 5, tern_words(32'h2222_2222, 32'hFFFF_FFFF, 32'h000E_0063, 0)
    ));
    rdata = table_op(model, OP_READ, 0, TBL_TCAM_PAIR, 2);
    want = pair_words(32'h1111_1111, 32'hFFFF_FFFF, 32'h2222_2222, 32'hFFFF_FFFF, 32'h000E_0063, 0);
    check(rdata == want, "pair readback with one entry invalid");
    run(model, word_header(32'h1111_1111, 32'h2222_2222));
    check_value(model.last_result[0].action, 4, "broken pair skipped");

    rdata = table_op(model, OP_READ_CLEAR, 0, TBL_TCAM_PAIR, 6);
    check_value(rdata[32*20+:32], 32'h8000_0004, "pair read-and-clear returns the pair");
    run(model, word_header(32'h1111_1111, 32'h2222_2222));
    check(!model.last_result[0].hit, "cleared pair misses");
    check(table_op(model, OP_READ, 0, TBL_TCAM, 12) == '0 && table_op(
          model, OP_READ, 0, TBL_TCAM, 13) == '0, "both entries of a cleared pair zero");
  endtask

  // exact with ternary on miss
  task automatic test_exact_ternary();
    pzl_model model;
    bit [CTRL_DATA_BITS-1:0] data;
    model = word_model();
    stage_set(model, 0, SREG_TABLE_CTRL, 32'h5);
    stage_set(model, 0, SREG_EXACT_KEY, 4);
    stage_set(model, 0, SREG_TERN_KEY, 4);
    for (int j = 0; j < 4; j++) begin
      stage_set(model, 0, SREG_EXACT_KEY_SEL + 4 * j, 256 + j);
      stage_set(model, 0, SREG_TERN_KEY_SEL + 4 * j, 256 + j);
    end
    stage_set(model, 0, SREG_NEXT_TABLE, 32'h64);
    stage_set(model, 0, SREG_MISS_ACTION, 32'h0000_0107);

    // both ways use row 0 whatever the hash
    data = '0;
    data[127:0] = 128'h0A00_0001;
    data[32*4+:32] = 32'h8000_0005;
    void'(table_op(model, OP_WRITE, 0, TBL_EXACT, 0, data));
    void'(table_op(
        model,
        OP_WRITE,
        0,
        TBL_TCAM,
        0,
        tern_words(
            32'h0A00_0000, 32'hFF00_0000, 32'h8000_0006, 32'h19)
    ));
    run(model, word_header(32'h0A00_0001));
    check(
        model.last_result[0].exact_hit && model.last_result[0].action == 5 &&
          model.last_result[0].next_table == 4,
        "exact hit first");
    run(model, word_header(32'h0A00_0002));
    check(
        model.last_result[0].tern_hit && model.last_result[0].action == 6 &&
          model.last_result[0].next_table == 9,
        "ternary on exact miss, with next_en");
    run(model, word_header(32'h0B00_0002));
    check(
        !model.last_result[0].hit && model.last_result[0].action == 7 &&
          model.last_result[0].ad_addr == 1 && model.last_result[0].next_table == 6,
        "miss of both");
  endtask

  function automatic void region_set(pzl_model model, int unsigned stage, bit [7:0] first,
                                     bit [7:0] count);
    stage_set(model, stage, SREG_TERN_RANGE, {16'h0, count, first});
  endfunction

  // winning index of one packet, -1 for a miss
  function automatic void check_region(pzl_model model, bit [31:0] w0, bit [31:0] w1, int want,
                                       bit outside, string what);
    run(model, word_header(w0, w1));
    check(model.last_result[0].tern_hit == (want >= 0) && model.last_result[0].tern_index == want,
          $sformatf("%s, index %0d", what, model.last_result[0].tern_index));
    check(model.last_result[0].tern_outside == outside, {what, ", entry outside the region"});
  endfunction

  function automatic bit [31:0] range_read(pzl_model model, int unsigned stage);
    return model.reg_read(stage_addr(stage, SREG_TERN_RANGE));
  endfunction

  // key bytes 0 to 3 from W0, and 20 to 23 from W1 once the key is chained
  function automatic pzl_model region_model();
    pzl_model model;
    model = word_model();
    stage_set(model, 0, SREG_TABLE_CTRL, 32'h3);
    stage_set(model, 0, SREG_TERN_KEY, 4);
    for (int j = 0; j < 4; j++) begin
      stage_set(model, 0, SREG_TERN_KEY_SEL + 4 * j, 256 + j);
      stage_set(model, 0, SREG_TERN_KEY_SEL + 4 * (20 + j), 260 + j);
    end
    stage_set(model, 0, SREG_NEXT_TABLE, 32'hFF);
    return model;
  endfunction

  task automatic test_region();
    pzl_model model;
    int unsigned matching[5];
    model = region_model();

    // entries 2, 10, 250 and 255 match 0x0A000001, entry 6 is invalid
    matching = '{2, 10, 250, 255, 6};
    foreach (matching[i]) begin
      void'(table_op(
          model,
          OP_WRITE,
          0,
          TBL_TCAM,
          matching[i],
          tern_words(
              32'h0A00_0001, 32'hFFFF_FFFF, (i == 4) ? 32'h1 : 32'h8000_0001, 0)
      ));
    end

    region_set(model, 0, 100, 0);
    check_region(model, 32'h0A00_0001, 0, 2, 0, "count 0 ignores first");
    check_value(range_read(model, 0), 32'h0000_0064, "count 0 never clipped");
    region_set(model, 0, 3, 7);
    check_region(model, 32'h0A00_0001, 0, -1, 1, "entry just past the region");
    region_set(model, 0, 3, 8);
    check_region(model, 32'h0A00_0001, 0, 10, 1, "last entry of the region");
    region_set(model, 0, 10, 1);
    check_region(model, 32'h0A00_0001, 0, 10, 1, "one entry at first");
    region_set(model, 0, 2, 1);
    check_region(model, 32'h0A00_0001, 0, 2, 0, "region of the overall winner");
    region_set(model, 0, 6, 1);
    check_region(model, 32'h0A00_0001, 0, -1, 1, "invalid entry alone in the region");
    region_set(model, 0, 11, 255);
    check_region(model, 32'h0A00_0001, 0, 250, 1, "clipped region keeps its entries");
    check_value(range_read(model, 0), 32'h0001_FF0B, "clipped past entry 255");
    region_set(model, 0, 251, 4);
    check_region(model, 32'h0A00_0001, 0, -1, 1, "entries 251 to 254");
    check_value(range_read(model, 0), 32'h0000_04FB, "region ending at entry 254");
    region_set(model, 0, 255, 1);
    check_region(model, 32'h0A00_0001, 0, 255, 1, "last entry alone");
    check_value(range_read(model, 0), 32'h0000_01FF, "region ending at entry 255 not clipped");
    region_set(model, 0, 255, 2);
    check_region(model, 32'h0A00_0001, 0, 255, 1, "clipped at the last entry");
    check_value(range_read(model, 0), 32'h0001_02FF, "one entry past the end clipped");
    check_region(model, 32'h0B00_0001, 0, -1, 0, "no match anywhere");

    // the same word counted in pairs once the key is chained
    region_set(model, 0, 128, 1);
    check_value(range_read(model, 0), 32'h0000_0180, "entry 128 inside an unchained table");
    stage_set(model, 0, SREG_TERN_KEY, 24);
    check_value(range_read(model, 0), 32'h0001_0180, "pair 128 past a chained table");
    stage_set(model, 0, SREG_TERN_KEY, 4);
    region_set(model, 0, 100, 100);
    check_value(range_read(model, 0), 32'h0000_6464, "entries 100 to 199");
    stage_set(model, 0, SREG_TERN_KEY, 63);
    check_value(range_read(model, 0), 32'h0001_6464,
                "pairs 100 to 199 clipped at any chained length");
    stage_set(model, 0, SREG_TERN_KEY, 21);
    region_set(model, 0, 27, 101);
    check_value(range_read(model, 0), 32'h0000_651B, "pairs 27 to 127");
  endtask

  task automatic test_region_chained();
    pzl_model model;
    int unsigned pairs[3];
    model = region_model();
    stage_set(model, 0, SREG_TERN_KEY, 24);

    // pairs 1, 5 and 127 match, pair 3 has its high half only
    pairs = '{1, 5, 127};
    foreach (pairs[i]) begin
      void'(table_op(
          model,
          OP_WRITE,
          0,
          TBL_TCAM_PAIR,
          pairs[i],
          pair_words(
              32'h1111_1111, 32'hFFFF_FFFF, 32'h2222_2222, 32'hFFFF_FFFF, 32'h8000_0001, 0)
      ));
    end
    void'(table_op(
        model,
        OP_WRITE,
        0,
        TBL_TCAM_PAIR,
        3,
        pair_words(
            32'h3333_3333, 32'hFFFF_FFFF, 32'h2222_2222, 32'hFFFF_FFFF, 32'h8000_0001, 0)
    ));

    check_region(model, 32'h1111_1111, 32'h2222_2222, 2, 0, "whole chained table");
    region_set(model, 0, 2, 3);
    check_region(model, 32'h1111_1111, 32'h2222_2222, -1, 1, "pairs 2 to 4");
    region_set(model, 0, 2, 4);
    check_region(model, 32'h1111_1111, 32'h2222_2222, 10, 1, "pair 5 last in the region");
    region_set(model, 0, 3, 1);
    check_region(model, 32'h1111_1111, 32'h2222_2222, -1, 1, "half-matching pair alone");

    // first 5 is pair 5, entries 10 and 11, not entry 5
    region_set(model, 0, 5, 1);
    check_region(model, 32'h1111_1111, 32'h2222_2222, 10, 1, "region counted in pairs");
    region_set(model, 0, 127, 1);
    check_region(model, 32'h1111_1111, 32'h2222_2222, 254, 1, "last pair");
    check_value(range_read(model, 0), 32'h0000_017F, "pair 127 alone not clipped");
    region_set(model, 0, 126, 2);
    check_value(range_read(model, 0), 32'h0000_027E, "pairs 126 and 127 not clipped");
    region_set(model, 0, 127, 2);
    check_region(model, 32'h1111_1111, 32'h2222_2222, 254, 1, "clipped at the last pair");
    check_value(range_read(model, 0), 32'h0001_027F, "one pair past the end clipped");
    region_set(model, 0, 128, 1);
    check_region(model, 32'h1111_1111, 32'h2222_2222, -1, 1, "region wholly past the last pair");
    region_set(model, 0, 255, 255);
    check_region(model, 32'h1111_1111, 32'h2222_2222, -1, 1, "largest first and count");
    check_value(range_read(model, 0), 32'h0001_FFFF, "largest first and count clipped");

    // an unchained key over the same entries: entry 5 is empty, entry 3 is the high half of pair 1
    stage_set(model, 0, SREG_TERN_KEY, 4);
    region_set(model, 0, 5, 1);
    check_region(model, 32'h1111_1111, 0, -1, 1, "region counted in entries");
    region_set(model, 0, 3, 1);
    check_region(model, 32'h2222_2222, 0, 3, 0, "high half alone as an entry");
    region_set(model, 0, 10, 1);
    check_region(model, 32'h1111_1111, 0, 10, 1, "entry 10 alone");
  endtask

  // each bank keeps its own region and chaining, and reads show the shadow bank
  task automatic test_region_banks();
    pzl_model model;
    bit [31:0] word;
    bit bank;
    model = region_model();
    bank  = model.active_bank(0);
    check_value(range_read(model, 0), 0, "shadow region after reset");
    model.flip(12'h001);
    check_value(range_read(model, 0), 0, "other region after reset");
    model.flip(12'h001);
    model.reg_write(stage_addr(0, SREG_TERN_RANGE), 32'hFFFF_FFFF);
    check_value(range_read(model, 0), 32'h0001_FFFF, "writable bits and clipped");
    model.reg_write(stage_addr(0, SREG_TERN_RANGE), 32'h0001_0000);
    check_value(range_read(model, 0), 0, "clipped is not written");

    // entries 4 and 40 both match, and pair 20 holds entries 40 and 41
    void'(table_op(
        model, OP_WRITE, 0, TBL_TCAM, 4, tern_words(32'h0A00_0001, 32'hFFFF_FFFF, 32'h8000_0001, 0)
    ));
    void'(table_op(
        model,
        OP_WRITE,
        0,
        TBL_TCAM_PAIR,
        20,
        pair_words(
            32'h0A00_0001, 32'hFFFF_FFFF, 32'h2222_2222, 32'hFFFF_FFFF, 32'h8000_0002, 0)
    ));

    // one bank with pairs 120 to 139 chained, the active one with entries 30 to 49 unchained
    model.reg_write(stage_addr(0, SREG_TERN_KEY), 24);
    model.reg_write(stage_addr(0, SREG_TERN_RANGE), 32'h0000_1478);
    model.flip(12'h001);
    model.reg_write(stage_addr(0, SREG_TERN_KEY), 4);
    model.reg_write(stage_addr(0, SREG_TERN_RANGE), 32'h0000_141E);
    model.flip(12'h001);
    check_value(model.active_bank(0), bank, "two flips");
    check_value(range_read(model, 0), 32'h0001_1478, "shadow clipped by its own chaining");
    check_region(model, 32'h0A00_0001, 32'h2222_2222, 40, 1, "unchained region");
    check_value(model.last_bank(0), bank, "packet carries the unchained bank");

    model.flip(12'h001);
    check_value(range_read(model, 0), 32'h0000_141E, "shadow region after the flip");
    check_region(model, 32'h0A00_0001, 32'h2222_2222, -1, 1, "chained region");
    check_value(model.last_bank(0), !bank, "packet carries the chained bank");

    // the shadow becomes pairs 0 to 19, where pair 2 has only its low half
    model.reg_write(stage_addr(0, SREG_TERN_KEY), 24);
    model.reg_write(stage_addr(0, SREG_TERN_RANGE), 32'h0000_1400);
    check_value(range_read(model, 0), 32'h0000_1400, "shadow rewritten under an active region");
    check_region(model, 32'h0A00_0001, 32'h2222_2222, -1, 1, "shadow write unseen");
    model.flip(12'h001);
    check_region(model, 32'h0A00_0001, 32'h2222_2222, -1, 1, "pair 20 past pairs 0 to 19");
    check_value(model.last_bank(0), bank, "first bank again");
    model.reg_write(stage_addr(0, SREG_TERN_RANGE), 32'h0000_1500);
    model.flip(12'h001);
    check_region(model, 32'h0A00_0001, 32'h2222_2222, 40, 0, "pair 20 in pairs 0 to 20");

    // another stage keeps its own region
    word = range_read(model, 1);
    check_value(word, 0, "region of stage 1 untouched");
  endtask

  task automatic test_gateway();
    pzl_model   model;
    vliw_slot_t slots [NUM_CONT];
    model = word_model();
    keyless_stage(model, 0, 1, 0, 15);
    clear_slots(slots);
    slots[B_BASE+5] = vliw_slot(VOP_SET, BSRC_IMM, 0, 1, 0, 1, 0, PRED_GATEWAY);
    slots[B_BASE+6] = vliw_slot(VOP_SET, BSRC_IMM, 0, 2);
    write_instr(model, 0, 1, slots);
    keyless_stage(model, 5, 1, 0, 15);
    clear_slots(slots);
    slots[B_BASE+7] = vliw_slot(VOP_SET, BSRC_IMM, 0, 16'h55);
    write_instr(model, 5, 1, slots);

    // W0[15:0] == 0x1234, W1 > W2, W3 valid, false
    stage_set(model, 0, SREG_GW_CTRL, 32'h51);
    stage_set(model, 0, SREG_GW_CMP + 12'h00, 32'h0000_00A0);
    stage_set(model, 0, SREG_GW_CMP + 12'h04, 32'h0000_FFFF);
    stage_set(model, 0, SREG_GW_CMP + 12'h08, 32'h0000_1234);
    stage_set(model, 0, SREG_GW_CMP + 12'h10, 32'h000B_A2A1);
    stage_set(model, 0, SREG_GW_CMP + 12'h14, 32'hFFFF_FFFF);
    stage_set(model, 0, SREG_GW_CMP + 12'h20, 32'h0004_00A3);
    stage_set(model, 0, SREG_GW_CMP + 12'h30, 32'h0007_0000);
    stage_set(model, 0, SREG_GW_TABLE, 32'hFF00_B400);

    run(model, word_header(32'hABCD_1234, 5, 9));
    check(model.last_result[0].ran && model.last_result[0].pred[PRED_GATEWAY],
          "row 5 runs with gateway 1");
    check(last_cont(model, B_BASE + 5) == 1 && last_cont(model, B_BASE + 6) == 2 && last_cont(
          model, B_BASE + 7) == 32'hDEAD_BEEF, "row 5 slots");
    run(model, word_header(32'h0000_1235, 5, 9));
    check(last_cont(model, B_BASE + 5) == 32'hDEAD_BEEF && last_cont(model, B_BASE + 6) == 2,
          "row 4 runs with gateway 0");
    run(model, word_header(32'h0000_1234, 10, 9));
    check(model.last_result[0].skipped && !model.last_result[0].ran, "row 7 skips");
    check(last_cont(model, B_BASE + 6) == 32'hDEAD_BEEF && last_cont(model, B_BASE + 7) == 8'h55,
          "skip runs no action and goes to GW_CTRL.next");
    run(model, word_header(32'h0000_0000, 10, 9));
    check(model.last_result[0].skipped && last_cont(model, B_BASE + 7) == 8'h55,
          "row 6 outcome 3 skips");
    stage_set(model, 0, SREG_GW_CTRL, 32'h50);
    run(model, word_header(32'h0000_1234, 10, 9));
    check(last_cont(model, B_BASE + 5) == 32'hDEAD_BEEF && last_cont(model, B_BASE + 6
          ) == 2 && last_cont(model, B_BASE + 7) == 32'hDEAD_BEEF,
          "disabled gateway runs with gateway 0");
  endtask

  task automatic test_dependency();
    pzl_model model;
    vliw_slot_t slots[NUM_CONT];
    bit [1:0] setting1[6];
    bit [1:0] setting2[6];
    bit [31:0] want_w5[6];
    bit [31:0] want_w7[6];
    bit [31:0] want_b10[6];
    model_phv_t match1;
    model_phv_t match2;
    model_phv_t action2;
    model_phv_t out2;
    model = word_model();

    keyless_stage(model, 0, 1, 0, 1);
    clear_slots(slots);
    slots[W_BASE+4]  = vliw_slot(VOP_ADD, BSRC_IMM, 0, 1, 0);
    slots[W_BASE+6]  = vliw_slot(VOP_SET, BSRC_IMM, 0, 16'h1111);
    slots[B_BASE+12] = vliw_slot(VOP_SET, BSRC_IMM, 0, 16'h0C);
    write_instr(model, 0, 1, slots);

    // stage 1 sees W4 == 0x11 in its match PHV only when it follows stage 0 by match
    keyless_stage(model, 1, 1, 0, 2);
    clear_slots(slots);
    slots[W_BASE+5]  = vliw_slot(VOP_COPY, BSRC_ZERO, 0, 0, 4);
    slots[W_BASE+6]  = vliw_slot(VOP_SET, BSRC_IMM, 0, 16'h2222);
    slots[B_BASE+12] = vliw_slot(VOP_INVALID);
    slots[B_BASE+10] = vliw_slot(VOP_SET, BSRC_IMM, 0, 1, 0, 1, 0, PRED_GATEWAY);
    write_instr(model, 1, 1, slots);
    stage_set(model, 1, SREG_GW_CTRL, 32'h1);
    stage_set(model, 1, SREG_GW_CMP + 12'h00, 32'h0000_00A4);
    stage_set(model, 1, SREG_GW_CMP + 12'h04, 32'hFFFF_FFFF);
    stage_set(model, 1, SREG_GW_CMP + 12'h08, 32'h11);
    for (int c = 1; c < 4; c++) stage_set(model, 1, SREG_GW_CMP + 12'h10 * c, 32'h0005_0000);
    stage_set(model, 1, SREG_GW_TABLE, 32'h4);

    keyless_stage(model, 2, 1, 0, 15);
    clear_slots(slots);
    slots[W_BASE+7] = vliw_slot(VOP_COPY, BSRC_ZERO, 0, 0, 5);
    write_instr(model, 2, 1, slots);

    setting1 = '{0, 1, 2, 2, 0, 0};
    setting2 = '{0, 0, 0, 2, 2, 1};
    want_w5  = '{32'h11, 32'h11, 32'h0, 32'h0, 32'h11, 32'h11};
    want_w7  = '{32'h11, 32'h11, 32'h0, 32'h0, 32'h0, 32'h11};
    want_b10 = '{1, 32'hDEAD_BEEF, 32'hDEAD_BEEF, 32'hDEAD_BEEF, 1, 1};
    foreach (setting1[i]) begin
      model.reg_write(stage_addr(1, SREG_DEPENDENCY), setting1[i]);
      model.reg_write(stage_addr(2, SREG_DEPENDENCY), setting2[i]);
      run(model, word_header(32'h10));
      check(last_cont(model, W_BASE + 4) == 32'h11 && last_cont(model, W_BASE + 6
            ) == 32'h2222 && !model.last_phv.valid[B_BASE+12] && cont_get(
            model.last_phv, B_BASE + 12) == 8'h0C, $sformatf(
            "settings %0d/%0d: stage 1 write stays", setting1[i], setting2[i]));
      check(last_cont(model, W_BASE + 5) == want_w5[i] && last_cont(model, W_BASE + 7
            ) == want_w7[i] && last_cont(model, B_BASE + 10) == want_b10[i], $sformatf(
            "settings %0d/%0d: operands", setting1[i], setting2[i]));
    end

    // the PHVs of the last packet, match then action
    match1 = model.last_match_phv(1);
    match2 = model.last_match_phv(2);
    action2 = model.last_action_phv(2);
    out2 = model.last_out_phv(2);
    check(match1.valid[W_BASE+4] && cont_get(match1, W_BASE + 4
          ) == 32'h11 && !match2.valid[W_BASE+5] && cont_get(action2, W_BASE + 5
          ) == 32'h11 && cont_get(out2, W_BASE + 7) == 32'h11, "stage PHVs kept per packet");
    model.reg_write(stage_addr(1, SREG_DEPENDENCY), 2);
    model.reg_write(stage_addr(2, SREG_DEPENDENCY), 2);
    run(model, word_header(32'h10));
    match2 = model.last_match_phv(2);
    action2 = model.last_action_phv(2);
    out2 = model.last_out_phv(2);
    check(!match2.valid[W_BASE+4] && !action2.valid[W_BASE+4] && cont_get(out2, W_BASE + 4
          ) == 32'h11, "none after none");

    // stage 0 skips stage 1; the run decision follows the next-table value under none
    stage_set(model, 0, SREG_NEXT_TABLE, 32'h22);
    run(model, word_header(32'h10));
    check(!model.last_result[1].ran && model.last_result[2].ran && last_cont(model, W_BASE + 6
          ) == 32'h1111 && last_cont(model, W_BASE + 7) == 0, "stage 1 not run under none");
  endtask

  task automatic test_latency();
    pzl_model model;
    model = new();
    check_value(model.program_latency(), 136, "all match, shallow");
    model.reg_write(GLOBAL_BASE + REG_CTRL, 32'h2);
    check_value(model.program_latency(), 156, "all match, deep");
    model.reg_write(GLOBAL_BASE + REG_CTRL, 32'h0);
    for (int k = 0; k < NUM_STAGES; k++) model.reg_write(stage_addr(k, SREG_DEPENDENCY), 2);
    check_value(model.program_latency(), 48, "all none, shallow");
    for (int k = 1; k < 6; k++) model.reg_write(stage_addr(k, SREG_DEPENDENCY), 1);
    check_value(model.program_latency(), 58, "five action and six none");
    model.reg_write(stage_addr(1, SREG_DEPENDENCY), 3);
    check_value(model.program_latency(), 64, "setting 3 counts as match");
  endtask

  // SALU_CTRL from its fields
  function automatic bit [31:0] salu_ctrl(
      int unsigned width, bit paired, int unsigned cmp0, bit cmp0_hi, bit cmp0_p, int unsigned cmp1,
      bit cmp1_hi, bit cmp1_p, int unsigned lo_op, bit lo_p, int unsigned hi_op, bit hi_p,
      int unsigned out, bit [3:0] lo_cond, bit [3:0] hi_cond);
    return (width << 0) | (paired << 2) | (cmp0 << 3) | (cmp0_hi << 6) | (cmp0_p << 7) |
        (cmp1 << 8) | (cmp1_hi << 11) | (cmp1_p << 12) | (lo_op << 13) | (lo_p << 16) |
        (hi_op << 17) | (hi_p << 20) | (out << 21) | (lo_cond << 24) | (hi_cond << 28);
  endfunction

  function automatic void salu_instr(pzl_model model, int unsigned stage, int unsigned salu,
                                     int unsigned index, bit [31:0] ctrl, bit [31:0] const0,
                                     bit [31:0] const1, bit [31:0] oper);
    bit [11:0] base;
    base = SREG_SALU + 12'h40 * salu + 12'h10 * index;
    stage_set(model, stage, base, ctrl);
    stage_set(model, stage, base + 4, const0);
    stage_set(model, stage, base + 8, const1);
    stage_set(model, stage, base + 12, oper);
  endfunction

  // action map entries of actions 0 to 7
  function automatic void action_map(pzl_model model, int unsigned stage, bit [63:0] entries);
    stage_set(model, stage, SREG_ACTION_MAP, entries[31:0]);
    stage_set(model, stage, SREG_ACTION_MAP + 4, entries[63:32]);
  endfunction

  task automatic test_salu();
    pzl_model model;
    vliw_slot_t slots[NUM_CONT];
    int unsigned rows[$];
    int unsigned want_rows[$];
    bit [31:0] want_out[8];
    bit [31:0] operands[4];
    bit [31:0] want_cond[4];
    bit [CTRL_DATA_BITS-1:0] rdata;
    model = word_model();

    // action 1 SALU 0 instr 0, 2 SALU 0 instr 1, 3 SALU 1 instr 2, 4 SALU 0 instr 3,
    // 5 SALU 1 instr 0, 6 SALU 1 instr 1
    action_map(model, 0, 64'h0028_2007_3005_0400);
    keyless_stage(model, 0, 1, 5, 15);
    clear_slots(slots);
    slots[B_BASE+9]  = vliw_slot(VOP_SET, BSRC_IMM, 0, 16'h77, 0, 1, 0, PRED_SALU0);
    slots[B_BASE+10] = vliw_slot(VOP_SET, BSRC_IMM, 0, 16'h33, 0, 1, 0, PRED_SALU1);
    for (int a = 1; a < 7; a++) write_instr(model, 0, a, slots);

    // 8-bit SADD of P into byte 5 of row 0
    salu_instr(model, 0, 0, 0, 32'h0F61_8000, 0, 0, 32'h0000_08A0);
    check_value(salu_ctrl(0, 0, 0, 0, 0, 0, 0, 0, 4, 1, 0, 0, 3, 4'hF, 4'h0), 32'h0F61_8000,
                "SALU_CTRL encoder");
    void'(table_op(model, OP_WRITE, 0, TBL_SALU0, 0, 128'h00112233_44556677_8899AABB_CCDDEEFF));
    run(model, word_header(32'h0000_0010));
    check_value(last_cont(model, B_BASE + 8), 8'hBA, "8-bit SADD below the limit");
    check_value(last_cont(model, B_BASE + 9), 8'h77, "predicate bit 2 set");
    check_value(last_cont(model, B_BASE + 10), 32'hDEAD_BEEF, "predicate bit 3 clear when off");
    run(model, word_header(32'hFFFF_FF60));
    check_value(last_cont(model, B_BASE + 8), 8'hFF, "8-bit SADD saturates, P cut to 8 bits");
    check_row(model.salu_row(0, 0, 0), 128'h00112233_44556677_8899FFBB_CCDDEEFF,
              "only byte 5 of row 0 changes");

    // paired 64-bit: lo + C0 (all ones), hi + P; unit 4097 is row 1
    stage_set(model, 0, SREG_MISS_ACTION, 2);
    stage_set(model, 0, SREG_MISS_RESOURCE, 4097);
    salu_instr(model, 0, 0, 1, salu_ctrl(3, 1, 0, 0, 0, 0, 0, 0, 2, 0, 2, 1, 4, 4'hF, 4'hF),
               32'hFFFF_FFFF, 0, 32'h0000_A8A0);
    void'(table_op(model, OP_WRITE, 0, TBL_SALU0, 1, 128'h00000001_FFFFFFFF_00000000_00000000));
    run(model, word_header(32'h1));
    check_row(model.salu_row(0, 0, 1), 128'h00000002_00000000_FFFFFFFF_FFFFFFFF,
              "paired 64-bit update with carry");
    check_value(last_cont(model, W_BASE + 8), 0, "new hi cut to the container");
    check_value(last_cont(model, B_BASE + 9), 8'h77, "predicate over 64 bits");

    // RSUB on SALU 1: C0 - cell, output old lo
    stage_set(model, 0, SREG_MISS_ACTION, 3);
    stage_set(model, 0, SREG_MISS_RESOURCE, 3);
    salu_instr(model, 0, 1, 2, 32'h0F20_C001, 32'h10, 0, 32'h0000_5EA0);
    void'(table_op(model, OP_WRITE, 0, TBL_SALU1, 0, 128'h00000000_00000000_00300000_00000000));
    run(model, word_header(32'h1));
    check_row(model.salu_row(0, 1, 0), 128'h00000000_00000000_FFE00000_00000000, "RSUB");
    check_value(last_cont(model, H_BASE + 30), 16'h0030, "old lo");
    check(last_cont(model, B_BASE + 10) == 8'h33 && last_cont(model, B_BASE + 9) == 32'hDEAD_BEEF,
          "predicate bit 3 set, bit 2 clear");

    // SSUB saturating at zero and SUB wrapping in an 8-bit pair, output old hi
    stage_set(model, 0, SREG_MISS_ACTION, 6);
    stage_set(model, 0, SREG_MISS_RESOURCE, 0);
    salu_instr(model, 0, 1, 1, 32'hFF46_A004, 32'h10, 32'h10, 32'h0000_0CA0);
    void'(table_op(model, OP_WRITE, 0, TBL_SALU1, 0, 128'h00000000_00000000_FFE00000_00000508));
    run(model, word_header(32'h1));
    check_row(model.salu_row(0, 1, 0), 128'h00000000_00000000_FFE00000_0000F500,
              "SSUB to zero, SUB wraps");
    check_value(last_cont(model, B_BASE + 12), 8'h05, "old hi");

    // every output kind, from a 16-bit pair at unit 10 (row 2, bits 95:64)
    stage_set(model, 0, SREG_MISS_ACTION, 4);
    stage_set(model, 0, SREG_MISS_RESOURCE, 10);
    void'(table_op(model, OP_WRITE, 0, TBL_SALU0, 2, 128'h00000000_01000005_00000000_00000000));
    want_out = '{32'hDEAD_BEEF, 6, 16'hFE, 9, 16'hFB, 1, 0, 1};
    for (int k = 0; k < 8; k++) begin
      salu_instr(model, 0, 0, 3, 32'hFF06_4AB5 | (k << 21), 1, 1, 32'h0000_5EA0);
      run(model, word_header(32'h7));
      check_value(last_cont(model, H_BASE + 30), want_out[k], $sformatf("output kind %0d", k));
      check_value(model.last_result[0].pred[PRED_SALU0], !(k inside {0, 6}), $sformatf(
                  "predicate of output kind %0d", k));
    end
    check_row(model.salu_row(0, 0, 2), 128'h00000000_00F8000D_00000000_00000000,
              "pair after eight updates");

    // conditions: SET P when lo < P and lo != C1
    stage_set(model, 0, SREG_MISS_ACTION, 5);
    stage_set(model, 0, SREG_MISS_RESOURCE, 100);
    salu_instr(model, 0, 1, 0, 32'hD261_22A2, 0, 32'h50, 32'h0000_A9A0);
    operands  = '{32'h30, 32'h20, 32'h50, 32'h90};
    want_cond = '{32'h30, 32'h30, 32'h50, 32'h50};
    foreach (operands[i]) begin
      run(model, word_header(operands[i]));
      check_value(last_cont(model, W_BASE + 9), want_cond[i], $sformatf("condition step %0d", i));
    end

    // output cond_lo where hi_cond differs, on the frozen value
    salu_instr(model, 0, 1, 0, 32'hD2E1_22A2, 0, 32'h50, 32'h0000_A9A0);
    run(model, word_header(32'h90));
    check(last_cont(model, W_BASE + 9) == 0 && !model.last_result[0].pred[PRED_SALU1],
          "cond_lo output of table entry 3");
    check_row(model.salu_row(0, 1, 25), 128'h50, "unit 100 is row 25");

    // the rows changed, and a write of an unchanged value is not listed
    void'(table_op(model, OP_WRITE, 0, TBL_SALU0, 7, '0));
    model.touched_rows(0, TBL_SALU0, rows);
    want_rows = '{0, 1, 2};
    check(rows == want_rows, "touched rows of SALU 0");
    model.touched_rows(0, TBL_SALU1, rows);
    want_rows = '{0, 25};
    check(rows == want_rows, "touched rows of SALU 1");
    model.touched_rows(1, TBL_SALU0, rows);
    check(rows.size() == 0, "no rows touched in stage 1");

    // read-and-clear in stream order
    rdata = table_op(model, OP_READ_CLEAR, 0, TBL_SALU1, 25);
    check_value(rdata[127:0], 128'h50, "SALU read-and-clear returns the row");
    run(model, word_header(32'h40));
    check_row(model.salu_row(0, 1, 25), 128'h40, "packet behind the clear sees zero");
  endtask

  task automatic test_output_order();
    pzl_model model;
    vliw_slot_t slots[NUM_CONT];
    bit [7:0] entries[5];
    bit [7:0] want[5];
    model = word_model();
    keyless_stage(model, 0, 1, 0, 15);
    clear_slots(slots);
    slots[C_COLOR] = vliw_slot(VOP_SET, BSRC_IMM, 0, 16'h40);
    write_instr(model, 0, 1, slots);
    salu_instr(model, 0, 0, 0, 32'h0F60_2000, 32'h11, 0, 32'h0000_3D00);
    salu_instr(model, 0, 1, 0, 32'h0F60_2000, 32'h22, 0, 32'h0000_3D00);

    // meter 0 has no bucket, so every packet is red
    entries = '{8'hA4, 8'h24, 8'h04, 8'h00, 8'h80};
    want = '{8'h02, 8'h22, 8'h11, 8'h40, 8'h02};
    foreach (entries[i]) begin
      action_map(model, 0, {48'h0, entries[i], 8'h0});
      run(model, word_header(32'h1));
      check_value(last_cont(model, C_COLOR), want[i], $sformatf("output order, map %02h", entries[i]
                  ));
    end
  endtask

  task automatic test_counter();
    pzl_model model;
    bit [CTRL_DATA_BITS-1:0] rdata;
    int unsigned rows[$];
    model = word_model();
    keyless_stage(model, 0, 1, 8195, 15);
    action_map(model, 0, 64'h4000);
    run(model, word_header(1, 0, 0, 0, 0, 100));
    run(model, word_header(1, 0, 0, 0, 0, 1500));
    check_row(model.counter_row(0, 3), 128'h00000000_00000640_00000000_00000002,
              "pair 3 after two packets");
    rdata = table_op(model, OP_READ_CLEAR, 0, TBL_COUNTER, 3);
    check(rdata[127:0] == 128'h00000000_00000640_00000000_00000002 && rdata[767:128] == '0,
          "counter read-and-clear");
    run(model, word_header(1, 0, 0, 0, 0, 64));
    check_row(model.counter_row(0, 3), 128'h00000000_00000040_00000000_00000001,
              "counter after clear");
    void'(table_op(model, OP_WRITE, 0, TBL_COUNTER, 3, 128'hFFFFFFFF_FFFFFFF0_FFFFFFFF_FFFFFFFF));
    run(model, word_header(1, 0, 0, 0, 0, 32));
    check_row(model.counter_row(0, 3), 128'h00000000_00000010_00000000_00000000, "counters wrap");
    model.touched_rows(0, TBL_COUNTER, rows);
    check(rows.size() == 1 && rows[0] == 3, "touched counter pair");
  endtask

  function automatic bit [255:0] meter_bits(bit [39:0] tc, bit [39:0] tp, bit [47:0] last,
                                            bit [15:0] cir, bit [15:0] pir, bit [23:0] cbs,
                                            bit [23:0] pbs, bit aware);
    bit [255:0] row;
    row = '0;
    row[39:0] = tc;
    row[79:40] = tp;
    row[127:80] = last;
    row[143:128] = cir;
    row[159:144] = pir;
    row[183:160] = cbs;
    row[207:184] = pbs;
    row[208] = aware;
    return row;
  endfunction

  task automatic test_meter();
    pzl_model model;
    int unsigned lengths[6];
    bit [47:0] stamps[6];
    bit [1:0] colors[6];
    bit [7:0] pre[5];
    bit [1:0] aware_colors[5];
    int unsigned rows[$];
    model = word_model();
    keyless_stage(model, 0, 1, 1024 + 4, 15);
    action_map(model, 0, 64'h8000);

    // 1 and 2 bytes per meter-time unit, 1000 and 2000 byte bursts, empty at time 0
    void'(table_op(
        model,
        OP_WRITE,
        0,
        TBL_METER,
        4,
        meter_bits(
            0, 0, 0, 16'hF002, 16'hF004, 1000, 2000, 0) | (256'h5 << 250)
    ));
    lengths = '{500, 500, 17, 983, 17, 100};
    stamps  = '{1000, 1000, 1000, 1000, 1000, 1100};
    colors  = '{COLOR_GREEN, COLOR_GREEN, COLOR_YELLOW, COLOR_YELLOW, COLOR_RED, COLOR_GREEN};
    foreach (lengths[i]) begin
      run(model, word_header(1, 0, 0, 0, 0, lengths[i], stamps[i]));
      check_value(last_cont(model, C_COLOR), colors[i], $sformatf("meter packet %0d", i));
    end
    check_row(model.meter_row(0, 4), meter_bits(
              0, 40'd6553600, 1100, 16'hF002, 16'hF004, 1000, 2000, 0) | (256'h5 << 250),
              "meter row after six packets, reserved bits kept");

    // committed bucket one unit short of the packet, then exactly the packet
    stage_set(model, 0, SREG_MISS_RESOURCE, 5);
    void'(table_op(
        model,
        OP_WRITE,
        0,
        TBL_METER,
        5,
        meter_bits(
            40'h10_FFFF, 40'h10_0000_0000, 0, 0, 0, 24'hFFFFFF, 24'hFFFFFF, 0)
    ));
    run(model, word_header(1, 0, 0, 0, 0, 17, 1200));
    check_value(last_cont(model, C_COLOR), COLOR_YELLOW, "one unit short is yellow");
    check_row(model.meter_row(0, 5), meter_bits(
              40'h10_FFFF, 40'h0F_FFEF_0000, 1200, 0, 0, 24'hFFFFFF, 24'hFFFFFF, 0),
              "yellow takes Tp");
    void'(table_op(
        model,
        OP_WRITE,
        0,
        TBL_METER,
        5,
        meter_bits(
            40'h11_0000, 40'h10_0000_0000, 0, 0, 0, 24'hFFFFFF, 24'hFFFFFF, 0)
    ));
    run(model, word_header(1, 0, 0, 0, 0, 17, 1200));
    check_value(last_cont(model, C_COLOR), COLOR_GREEN, "exact committed bucket is green");
    check_row(model.meter_row(0, 5), meter_bits(
              0, 40'h0F_FFEF_0000, 1200, 0, 0, 24'hFFFFFF, 24'hFFFFFF, 0), "green takes both");

    // elapsed time limited to 2^24 - 1 units
    stage_set(model, 0, SREG_MISS_RESOURCE, 6);
    void'(table_op(
        model,
        OP_WRITE,
        0,
        TBL_METER,
        6,
        meter_bits(
            0, 0, 0, 16'h0001, 16'hFFFF, 24'hFFFFFF, 24'hFFFFFF, 0)
    ));
    run(model, word_header(1, 0, 0, 0, 0, 256, 48'h4000_0000));
    check_value(last_cont(model, C_COLOR), COLOR_YELLOW, "refill limited by the elapsed limit");
    check_row(
        model.meter_row(0, 6), meter_bits(
        40'hFF_FFFF, 40'hFF_FEFF_0000, 48'h4000_0000, 16'h0001, 16'hFFFF, 24'hFFFFFF, 24'hFFFFFF, 0
        ), "limited refill row");

    // a last time ahead of the meter time refills nothing
    stage_set(model, 0, SREG_MISS_RESOURCE, 7);
    void'(table_op(
        model,
        OP_WRITE,
        0,
        TBL_METER,
        7,
        meter_bits(
            0, 40'h3E8_0000, 48'h4000_0005, 16'hF002, 16'hF002, 1000, 1000, 0)
    ));
    run(model, word_header(1, 0, 0, 0, 0, 17, 48'h4000_0000));
    check_value(last_cont(model, C_COLOR), COLOR_YELLOW, "no refill across a backward gap");
    check_row(model.meter_row(0, 7), meter_bits(
              0, 40'h3E8_0000 - 40'h11_0000, 48'h4000_0000, 16'hF002, 16'hF002, 1000, 1000, 0),
              "last follows the meter time");

    // color-aware: pre-color from B61 of the match PHV
    stage_set(model, 0, SREG_MISS_RESOURCE, 8);
    void'(table_op(
        model,
        OP_WRITE,
        0,
        TBL_METER,
        8,
        meter_bits(
            40'h3E8_0000, 40'h3E8_0000, 0, 0, 0, 1000, 1000, 1)
    ));
    pre = '{1, 2, 3, 0, 4};
    aware_colors = '{COLOR_YELLOW, COLOR_RED, COLOR_RED, COLOR_GREEN, COLOR_GREEN};
    foreach (pre[i]) begin
      run(model, word_header(1, 0, 0, 0, pre[i], 100, 48'h4000_0000));
      check_value(last_cont(model, C_COLOR), aware_colors[i], $sformatf(
                  "aware, pre-color %0d", pre[i]));
    end
    check_row(model.meter_row(0, 8), meter_bits(
              40'd800 << 16, 40'd700 << 16, 48'h4000_0000, 0, 0, 1000, 1000, 1),
              "aware meter buckets");
    model.touched_rows(0, TBL_METER, rows);
    check(rows.size() == 5 && rows[0] == 4 && rows[4] == 8, "touched meters");
  endtask

  task automatic test_stage_regs();
    pzl_model model;
    bit [11:0] offsets[12];
    bit [31:0] want[12];
    bit [11:0] holes[8];
    stage_cfg_t bank0;
    stage_cfg_t bank1;
    model = new();
    offsets = '{
        SREG_TERN_KEY,
        SREG_TERN_RANGE,
        SREG_TERN_KEY_SEL + 12'h09C,
        SREG_GW_CTRL,
        SREG_GW_TABLE,
        12'h1B0,
        12'h1B4,
        12'h1B8,
        12'h21C,
        12'h2B0,
        12'h2B8,
        12'h2BC
    };
    want = '{32'h3F, 32'h1_FFFF, 32'h1FF, 32'hF1, '1, 32'h000F_FFFF, '1, '1, '1, '1, '1, 32'hFFFF};
    foreach (offsets[i]) begin
      check(model.reg_okay(stage_addr(11, offsets[i]), 1), $sformatf("register %03h", offsets[i]));
      model.reg_write(stage_addr(11, offsets[i]), '1);
      check_value(model.reg_read(stage_addr(11, offsets[i])), want[i], $sformatf(
                  "fields of %03h", offsets[i]));
    end
    holes = '{12'h030, 12'h120, 12'h13C, 12'h148, 12'h18C, 12'h1BC, 12'h220, 12'h2C0};
    foreach (holes[i]) begin
      check(!model.reg_okay(stage_addr(11, holes[i]), 0), $sformatf("hole %03h", holes[i]));
    end
    model.flip(12'h800);
    check_value(model.reg_read(stage_addr(11, 12'h2B0)), 0, "SALU_CTRL in the shadow after a flip");
    model.reg_write(stage_addr(11, 12'h2B0), 32'h1234_5678);
    bank1 = model.stage_cfg(11, 1);
    bank0 = model.stage_cfg(11, 0);
    check(
        bank1.salu[1][3].const1 == '1 && bank1.salu[1][3].out_cont == 8'hFF &&
          bank0.salu[1][3].ctrl == 32'h1234_5678 && bank0.salu[1][3].const1 == 0,
        "SALU instructions banked");
  endtask

  // selector: bucket rows, descriptors and liveness, with the hashes from polynomial division
  // of key * x^32 computed outside the simulator

  localparam bit [31:0] SEL_SEED0 = 32'h1357_9BDF;
  localparam bit [31:0] SEL_SEED1 = 32'h2468_ACE0;
  localparam bit [11:0] SEL_LIVE = 12'h840;

  // {valid, action, ad_addr, live_idx, reserved} at bits 39, 38:34, 33:22, 21:13, 12:0
  function automatic bit [39:0] sel_bucket_bits(bit valid, bit [4:0] action, bit [11:0] ad_addr,
                                                bit [8:0] live_idx, bit [12:0] reserved = 0);
    return (40'(valid) << 39) | (40'(action) << 34) | (40'(ad_addr) << 22) |
        (40'(live_idx) << 13) | 40'(reserved);
  endfunction

  function automatic void sel_row(pzl_model model, int unsigned stage, int unsigned way,
                                  int unsigned row, bit [39:0] buckets[8]);
    bit [CTRL_DATA_BITS-1:0] data;
    data = '0;
    for (int b = 0; b < 8; b++) data[40*b+:40] = buckets[b];
    void'(table_op(model, OP_WRITE, stage, TBL_EXACT, (way << 11) | row, data));
  endfunction

  // selector in a stage, keyed on W1 and with its descriptor in W0
  function automatic void sel_stage(pzl_model model, int unsigned stage);
    stage_set(model, stage, SREG_TABLE_CTRL, 32'h9);
    stage_set(model, stage, SREG_EXACT_KEY, 4);
    for (int j = 0; j < 4; j++) stage_set(model, stage, SREG_EXACT_KEY_SEL + 4 * j, 260 + j);
    stage_set(model, stage, SREG_HASH_SEED0, SEL_SEED0);
    stage_set(model, stage, SREG_HASH_SEED1, SEL_SEED1);
    stage_set(model, stage, SREG_SELECT, W_BASE);
    stage_set(model, stage, SREG_NEXT_TABLE, 32'h95);
    stage_set(model, stage, SREG_MISS_ACTION, 32'h000A_B02);
    stage_set(model, stage, SREG_MISS_RESOURCE, 32'h77);
  endfunction

  // a hit of the stage: choice, action, action-data address and resource index
  function automatic void sel_expect(pzl_model model, int unsigned stage, sel_choice_e choice,
                                     bit [4:0] action, bit [11:0] ad_addr, bit [13:0] res_idx,
                                     string what);
    match_res_t r;
    r = model.last_match(stage);
    check_value(model.last_ctx.result[stage].sel.choice, choice, {what, ": choice"});
    check_value({r.hit, r.action, r.ad_addr, r.res_idx, r.next_table}, {
                (choice != SEL_MISS), action, ad_addr, res_idx, (choice != SEL_MISS) ? 4'h5 : 4'h9},
                {what, ": result"});
  endfunction

  task automatic test_select();
    pzl_model model;
    bit [39:0] row[8];
    bit [39:0] empty[8];
    hdr_in_t h;
    tm_out_t out;
    digest_rec_t dig;
    longint unsigned undescribed;
    model = word_model();
    sel_stage(model, 0);
    foreach (empty[b]) empty[b] = '0;

    // key C0A80001: way-0 CRC 8EFBAEAC, window 0 gives 2EAC; group of 8 at 0x100, index 0x104
    foreach (row[b]) row[b] = '0;
    row[0] = sel_bucket_bits(0, 8, 12'h088, 42);
    row[1] = sel_bucket_bits(1, 6, 12'h011, 40);
    row[4] = sel_bucket_bits(1, 3, 12'h155, 37, 13'h1ABC);
    row[6] = sel_bucket_bits(1, 7, 12'h066, 41);
    sel_row(model, 0, 0, 12'h20, row);
    foreach (row[b]) row[b] = '0;
    row[4] = sel_bucket_bits(1, 4, 12'h244, 38);
    sel_row(model, 0, 1, 12'h20, row);
    model.reg_write(stage_addr(0, SEL_LIVE + 4), 32'h760);
    run(model, word_header(32'h0003_0100, 32'hC0A8_0001));
    sel_expect(model, 0, SEL_PRIMARY, 3, 12'h155, 14'h104, "primary");
    model.reg_write(stage_addr(0, SEL_LIVE + 4), 32'h740);
    run(model, word_header(32'h0003_0100, 32'hC0A8_0001));
    sel_expect(model, 0, SEL_BACKUP, 4, 12'h244, 14'h104, "backup");
    model.reg_write(stage_addr(0, SEL_LIVE + 4), 32'h700);
    run(model, word_header(32'h0003_0100, 32'hC0A8_0001));
    sel_expect(model, 0, SEL_FALLBACK, 6, 12'h011, 14'h104, "fallback to the lowest slot");
    model.reg_write(stage_addr(0, SEL_LIVE + 4), 32'h600);
    run(model, word_header(32'h0003_0100, 32'hC0A8_0001));
    sel_expect(model, 0, SEL_FALLBACK, 7, 12'h066, 14'h104, "fallback past a dead slot");
    model.reg_write(stage_addr(0, SEL_LIVE + 4), 32'h400);
    run(model, word_header(32'h0003_0100, 32'hC0A8_0001));
    sel_expect(model, 0, SEL_MISS, 2, 12'h0AB, 14'h77, "invalid bucket live, the rest dead");
    check(model.sel_count(0, SEL_PRIMARY) == 1 && model.sel_count(0, SEL_BACKUP
          ) == 1 && model.sel_count(0, SEL_FALLBACK) == 2 && model.sel_count(0, SEL_MISS) == 1,
          "choices counted");

    // groups of 4 and 2 in the same row: base bits under the mask are ignored, and only the
    // group's own slots fall back (4 to 7, then 4 and 5)
    model.reg_write(stage_addr(0, SEL_LIVE + 4), 32'h700);
    run(model, word_header(32'h0002_0106, 32'hC0A8_0001));
    sel_expect(model, 0, SEL_FALLBACK, 7, 12'h066, 14'h104, "group of 4 at an unaligned base");
    check(model.last_ctx.result[0].sel.outside, "slot 1 usable outside the group of 4");
    run(model, word_header(32'h0001_0105, 32'hC0A8_0001));
    sel_expect(model, 0, SEL_MISS, 2, 12'h0AB, 14'h77, "group of 2, its other slot empty");
    check(model.last_ctx.result[0].sel.outside, "slots 1 and 6 usable outside the group of 2");
    run(model, word_header(32'h0003_0100, 32'hC0A8_0001));
    check(!model.last_ctx.result[0].sel.outside, "a group of 8 leaves no slot outside");

    // a group of one bucket at 0x123, row 0x24 slot 3, with a usable bucket beside it
    foreach (row[b]) row[b] = '0;
    row[2] = sel_bucket_bits(1, 13, 12'h013, 40);
    row[3] = sel_bucket_bits(1, 14, 12'h014, 50);
    sel_row(model, 0, 0, 12'h24, row);
    run(model, word_header(32'h0000_0123, 32'hC0A8_0001));
    sel_expect(model, 0, SEL_MISS, 2, 12'h0AB, 14'h77, "size 0 has no other slot");
    model.reg_write(stage_addr(0, SEL_LIVE + 4), 32'h4_0700);
    run(model, word_header(32'h0000_0123, 32'hC0A8_0001));
    sel_expect(model, 0, SEL_PRIMARY, 14, 12'h014, 14'h123, "size 0 primary");

    // key 0A000001: way-0 CRC 6578046F; sizes 14 and 15 index 0x046F whatever the base
    foreach (row[b]) row[b] = '0;
    row[7] = sel_bucket_bits(1, 9, 12'h909, 40);
    sel_row(model, 0, 0, 12'h08D, row);
    run(model, word_header(32'h000E_3FFF, 32'h0A00_0001));
    sel_expect(model, 0, SEL_PRIMARY, 9, 12'h909, 14'h046F, "size 14");
    run(model, word_header(32'h000F_0000, 32'h0A00_0001));
    sel_expect(model, 0, SEL_PRIMARY, 9, 12'h909, 14'h046F, "size 15 as 14");
    run(model, word_header(32'hFFFE_C000, 32'h0A00_0001));
    sel_expect(model, 0, SEL_PRIMARY, 9, 12'h909, 14'h046F, "descriptor bits outside the fields");

    // window 25 counts as 18: C0A80001 gives 8EFBAEAC[31:18] = 0x23BE, row 0x477 slot 6
    foreach (row[b]) row[b] = '0;
    row[6] = sel_bucket_bits(1, 10, 12'hA0A, 40);
    sel_row(model, 0, 0, 12'h477, row);
    stage_set(model, 0, SREG_SELECT, 32'h0019_0000 | W_BASE);
    run(model, word_header(32'h000E_0000, 32'hC0A8_0001));
    sel_expect(model, 0, SEL_PRIMARY, 10, 12'hA0A, 14'h23BE, "window above 18");
    stage_set(model, 0, SREG_SELECT, 32'h0012_0000 | W_BASE);
    run(model, word_header(32'h000E_0000, 32'hC0A8_0001));
    sel_expect(model, 0, SEL_PRIMARY, 10, 12'hA0A, 14'h23BE, "window 18");

    // way-1 CRC with its own seed: D3054E73, window 9 gives 0x02A7, row 0x54 slot 7
    foreach (row[b]) row[b] = '0;
    row[7] = sel_bucket_bits(1, 11, 12'hB0B, 40);
    sel_row(model, 0, 0, 12'h054, row);
    stage_set(model, 0, SREG_SELECT, 32'h0009_0100 | W_BASE);
    run(model, word_header(32'h000E_0000, 32'hC0A8_0001));
    sel_expect(model, 0, SEL_PRIMARY, 11, 12'hB0B, 14'h02A7, "way-1 CRC");

    // 12345678: 3CC7FE5B gives index 0x3E5B, whose counter pair is 0x1E5B and meter 0x25B
    stage_set(model, 0, SREG_SELECT, W_BASE);
    stage_set(model, 0, SREG_ACTION_MAP + 12, 32'h00C0_0000);
    foreach (row[b]) row[b] = '0;
    row[3] = sel_bucket_bits(1, 14, 12'h0E0, 40);
    sel_row(model, 0, 0, 12'h7CB, row);
    run(model, word_header(32'h000E_0000, 32'h1234_5678, 0, 0, 0, 300));
    sel_expect(model, 0, SEL_PRIMARY, 14, 12'h0E0, 14'h3E5B, "index above the counter array");
    check_row(model.counter_row(0, 'h1E5B), {64'd300, 64'd1}, "counter of the bucket index");
    check(model.meter_row(0, 'h25B) != 0, "meter of the bucket index");

    // descriptors that are not valid, and an 8-bit one zero-extended
    undescribed = model.sel_no_desc(0);
    stage_set(model, 0, SREG_SELECT, W_BASE + 10);
    run(model, word_header(32'h0003_0100, 32'hC0A8_0001));
    sel_expect(model, 0, SEL_MISS, 2, 12'h0AB, 14'h77, "descriptor container not valid");
    stage_set(model, 0, SREG_SELECT, 224);
    run(model, word_header(32'h0003_0100, 32'hC0A8_0001));
    sel_expect(model, 0, SEL_MISS, 2, 12'h0AB, 14'h77, "descriptor select past the containers");
    check_value(model.sel_no_desc(0) - undescribed, 2, "misses without a descriptor counted");
    foreach (row[b]) row[b] = '0;
    row[5] = sel_bucket_bits(1, 15, 12'h0F0, 40);
    sel_row(model, 0, 0, 0, row);
    stage_set(model, 0, SREG_SELECT, C_COLOR);
    run(model, word_header(32'h0003_0100, 32'hC0A8_0001, 0, 0, 8'h05));
    sel_expect(model, 0, SEL_PRIMARY, 15, 12'h0F0, 14'h005, "8-bit descriptor");

    // kinds 5 to 7 read back and act as keyless
    for (int kind = 5; kind < 8; kind++) begin
      stage_set(model, 0, SREG_TABLE_CTRL, 1 | (kind << 1));
      check_value(model.reg_read(stage_addr(0, SREG_TABLE_CTRL)), 1 | (kind << 1), $sformatf(
                  "kind %0d read back", kind));
      run(model, word_header(32'h0003_0100, 32'hC0A8_0001, 0, 0, 8'h05));
      check_value({
                  model.last_match(0).ran,
                  model.last_match(0).hit,
                  model.last_match(0).action,
                  model.last_match(0).next_table
                  }, {1'b1, 1'b0, 5'd2, 4'h9}, $sformatf("kind %0d takes the miss result", kind));
    end

    // LIVE: sixteen words of 32 bits, reset to zero, not banked
    model = new();
    check_value(model.reg_read(stage_addr(4, SEL_LIVE + 60)), 0, "LIVE reset value");
    check(model.reg_okay(stage_addr(4, SEL_LIVE), 1) && model.reg_okay(
          stage_addr(4, SEL_LIVE + 60), 0), "LIVE[0] and LIVE[15] answer");
    check(!model.reg_okay(stage_addr(4, SEL_LIVE + 64), 0), "no register past LIVE[15]");
    model.reg_write(stage_addr(4, SEL_LIVE + 60), '1);
    model.reg_write(stage_addr(4, SEL_LIVE + 8), 32'h8000_0001);
    model.flip(12'h010);
    check_value(
        {model.reg_read(stage_addr(4, SEL_LIVE + 60)), model.reg_read(stage_addr(4, SEL_LIVE + 8))},
        {32'hFFFF_FFFF, 32'h8000_0001}, "LIVE read back across a flip");
    check(model.live_bit(4, 511) && model.live_bit(4, 64) && model.live_bit(4, 95
          ) && !model.live_bit(4, 96), "LIVE bit numbering");
    model.reg_write(stage_addr(4, SREG_SELECT), '1);
    model.reg_write(stage_addr(4, SREG_TABLE_CTRL), '1);
    check_value(
        {model.reg_read(stage_addr(4, SREG_SELECT)), model.reg_read(stage_addr(4, SREG_TABLE_CTRL))
        }, {32'h001F_01FF, 32'h0000_000F}, "SELECT and TABLE_CTRL fields");
  endtask

  // A LIVE write whose response is first valid in clock 1000. Stage 0 holds it from clock 986
  // and a packet reads it in clock a + 24 (shallow) or a + 44 (deep); stage 2 behind an
  // action and a none stage holds it from 988 and reads in a + 28.
  task automatic test_live_timing();
    pzl_model model;
    bit [39:0] row[8];
    tm_out_t out;
    digest_rec_t dig;
    model = word_model();
    sel_stage(model, 0);
    foreach (row[b]) row[b] = '0;
    row[4] = sel_bucket_bits(1, 3, 12'h155, 37);
    sel_row(model, 0, 0, 12'h20, row);
    row[4] = sel_bucket_bits(1, 4, 12'h244, 38);
    sel_row(model, 0, 1, 12'h20, row);
    model.reg_write(stage_addr(0, SEL_LIVE + 4), 32'h60);

    model.live_write(stage_addr(0, SEL_LIVE + 4), 32'h40, 1000);
    check_value(model.reg_read(stage_addr(0, SEL_LIVE + 4)), 32'h40, "timed LIVE write read back");
    model.packet(word_header(32'h0003_0100, 32'hC0A8_0001), out, dig, 961);
    sel_expect(model, 0, SEL_PRIMARY, 3, 12'h155, 14'h104, "accepted in 961, old word");
    model.packet(word_header(32'h0003_0100, 32'hC0A8_0001), out, dig, 962);
    sel_expect(model, 0, SEL_BACKUP, 4, 12'h244, 14'h104, "accepted in 962, new word");

    model.reg_write(GLOBAL_BASE + REG_CTRL, 32'h2);
    model.live_write(stage_addr(0, SEL_LIVE + 4), 32'h60, 2000);
    model.packet(word_header(32'h0003_0100, 32'hC0A8_0001), out, dig, 1941);
    sel_expect(model, 0, SEL_BACKUP, 4, 12'h244, 14'h104, "deep, accepted in 1941, old word");
    model.packet(word_header(32'h0003_0100, 32'hC0A8_0001), out, dig, 1942);
    sel_expect(model, 0, SEL_PRIMARY, 3, 12'h155, 14'h104, "deep, accepted in 1942, new word");

    model = word_model();
    sel_stage(model, 2);
    foreach (row[b]) row[b] = '0;
    row[4] = sel_bucket_bits(1, 3, 12'h155, 37);
    sel_row(model, 2, 0, 12'h20, row);
    model.reg_write(stage_addr(1, SREG_DEPENDENCY), 1);
    model.reg_write(stage_addr(2, SREG_DEPENDENCY), 2);
    model.reg_write(GLOBAL_BASE + REG_CTRL, 32'h20);
    model.live_write(stage_addr(2, SEL_LIVE + 4), 32'h20, 1000);
    model.packet(word_header(32'h0003_0100, 32'hC0A8_0001), out, dig, 959);
    sel_expect(model, 2, SEL_MISS, 2, 12'h0AB, 14'h77, "stage 2, accepted in 959, old word");
    model.packet(word_header(32'h0003_0100, 32'hC0A8_0001), out, dig, 960);
    sel_expect(model, 2, SEL_PRIMARY, 3, 12'h155, 14'h104, "stage 2, accepted in 960, new word");
  endtask

  task automatic test_init();
    pzl_model model;
    bit [CTRL_DATA_BITS-1:0] rdata;
    model = new();
    void'(table_op(
        model, OP_WRITE, 3, TBL_TCAM, 10, tern_words(32'h77, 32'hFF, 32'h8000_0001, 32'h1F)
    ));
    void'(table_op(model, OP_WRITE, 3, TBL_SALU0, 4095, '1));
    void'(table_op(model, OP_WRITE, 3, TBL_SALU1, 10, '1));
    void'(table_op(model, OP_WRITE, 3, TBL_COUNTER, 8191, '1));
    void'(table_op(model, OP_WRITE, 3, TBL_COUNTER, 10, '1));
    void'(table_op(model, OP_WRITE, 3, TBL_METER, 1023, '1));
    check(!table_claimed(model, TBL_SALU0, 4096) && !table_claimed(model, TBL_SALU1, 4096
          ) && !table_claimed(model, TBL_COUNTER, 8192) && !table_claimed(model, TBL_METER, 1024),
          "stateful addresses beyond the tables unclaimed");
    void'(table_op(model, OP_INIT, 0, TBL_EXACT, 10));
    rdata = table_op(model, OP_READ, 3, TBL_TCAM, 10);
    check(rdata == tern_words(32'h77, 32'hFF, 0, 0), "init zeroes the ternary action fields only");
    check(model.salu_row(3, 1, 10) == 0 && model.counter_row(3, 10) == 0,
          "init zeroes SALU and counter rows");
    void'(table_op(model, OP_INIT, 0, TBL_EXACT, 4095));
    void'(table_op(model, OP_INIT, 0, TBL_EXACT, 8191));
    check(model.salu_row(3, 0, 4095) == 0 && model.counter_row(3, 8191) == 0 && model.meter_row(
          3, 1023) == '1, "init rows beyond a table leave it");
    void'(table_op(model, OP_INIT, 0, TBL_EXACT, 1023));
    check(model.meter_row(3, 1023) == 0, "init zeroes a meter row");
  endtask

  // egress admission, values written out from the table of the specification

  // ingress word placed by the bit positions of the metadata table
  function automatic bit [META_BITS-1:0] ingress_word(
      bit [8:0] in_port, bit [15:0] mirror, bit [15:0] mcast, bit [7:0] color, bit [47:0] arrival,
      bit [7:0] parse_err, bit [31:0] user0);
    bit [META_BITS-1:0] word;
    word          = '0;
    word[8:0]     = 9'h1FF;
    word[16:9]    = 8'hEE;
    word[17]      = 1'b1;
    word[33:18]   = mirror;
    word[49:34]   = mcast;
    word[57:50]   = color;
    word[65:58]   = 8'h77;
    word[113:66]  = arrival;
    word[122:114] = in_port;
    word[136:123] = 14'd3000;
    word[145:137] = 9'd200;
    word[154:146] = 9'd54;
    word[163:155] = 9'd60;
    word[172:165] = parse_err;
    word[184:173] = 12'hABC;
    for (int i = 0; i < 8; i++) word[256+32*i+:32] = user0 + 32'(i);
    return word;
  endfunction

  function automatic hdr_in_t egress_header(bit [47:0] dequeue, bit [8:0] byte_count);
    hdr_in_t h;
    h = make_header('{8'h10, 8'h20, 8'h30, 8'h40}, byte_count, 9'h123, dequeue);
    h.pkt_len = 14'd1500;
    h.meta =
        ingress_word(9'h1A5, 16'hB00C, 16'h0D0E, 8'h02, 48'h9000_1234_5678, 8'h03, 32'hC0DE_0000);
    h.queue = 8'h5A;
    h.copy = 2'd1;
    h.rid = 16'hBEEF;
    h.enq_depth = 16'h0400;
    h.deq_depth = 16'h0011;
    h.enq_timestamp = 48'h0000_0000_4000;
    return h;
  endfunction

  // the containers valid on every egress packet before any stage
  function automatic void egress_valid_set(output bit [NUM_CONT-1:0] set);
    int unsigned conts[$];
    conts = '{
        W_BASE + 63,
        H_BASE + 95,
        W_BASE + 62,
        H_BASE + 94,
        H_BASE + 93,
        H_BASE + 92,
        H_BASE + 91,
        H_BASE + 90,
        H_BASE + 89,
        H_BASE + 88,
        H_BASE + 87,
        H_BASE + 86,
        B_BASE + 63,
        B_BASE + 62,
        B_BASE + 61,
        B_BASE + 60,
        W_BASE + 61,
        H_BASE + 85,
        W_BASE + 60,
        H_BASE + 84,
        H_BASE + 83,
        H_BASE + 82,
        H_BASE + 81,
        B_BASE + 59,
        B_BASE + 58
    };
    set = '0;
    foreach (conts[i]) set[conts[i]] = 1'b1;
    for (int i = 48; i <= 55; i++) set[W_BASE+i] = 1'b1;
  endfunction

  task automatic test_egress();
    pzl_model model;
    pzl_model ingress;
    hdr_in_t h;
    tm_out_t out;
    digest_rec_t dig;
    bit [NUM_CONT-1:0] valid_set;
    bit [NUM_CONT-1:0] ingress_set;
    model   = new(DIR_EGRESS);
    ingress = new();

    check_value(model.reg_read(GLOBAL_BASE + REG_ID), 32'h505A_4C02, "egress ID");
    model.reset();
    check_value(model.reg_read(GLOBAL_BASE + REG_ID), 32'h505A_4C02, "egress ID after reset");
    check_value(ingress.reg_read(GLOBAL_BASE + REG_ID), 32'h505A_4C01, "ingress ID");

    // every admitted container, no parser entry so the parse misses
    h = egress_header(48'h0001_0000_5000, 4);
    model.packet(h, out, dig);
    egress_valid_set(valid_set);
    check_value(model.last_phv.valid[NUM_CONT-1:128], valid_set[NUM_CONT-1:128],
                "egress valid bits 223:128");
    check_value(model.last_phv.valid[127:64], valid_set[127:64], "egress valid bits 127:64");
    check_value(model.last_phv.valid[63:0], valid_set[63:0], "egress valid bits 63:0");
    check_value(cont_get(model.last_phv, W_BASE + 63), 32'h0000_5000, "W63 dequeue time");
    check_value(cont_get(model.last_phv, H_BASE + 95), 16'h0001, "H95 dequeue time");
    check_value(cont_get(model.last_phv, W_BASE + 62), 32'h0000_5000, "W62 meter time");
    check_value(cont_get(model.last_phv, H_BASE + 94), 16'h0001, "H94 meter time");
    check_value(cont_get(model.last_phv, H_BASE + 93), 16'h01A5, "H93 ingress port of the word");
    check_value(cont_get(model.last_phv, H_BASE + 92), 16'd1500, "H92 queued length");
    check_value(cont_get(model.last_phv, H_BASE + 91), 16'd4, "H91 byte count");
    check_value(cont_get(model.last_phv, H_BASE + 90), 16'd1, "H90 parser miss");
    check_value(cont_get(model.last_phv, H_BASE + 89), 16'd0, "H89 payload offset");
    check_value(cont_get(model.last_phv, H_BASE + 88), 16'h0123, "H88 egress port");
    check_value(cont_get(model.last_phv, H_BASE + 87), 16'hB00C, "H87 mirror");
    check_value(cont_get(model.last_phv, H_BASE + 86), 16'h0D0E, "H86 multicast group");
    check_value(cont_get(model.last_phv, B_BASE + 63), 8'h5A, "B63 queue");
    check_value(cont_get(model.last_phv, B_BASE + 62), 8'h00, "B62 no drop");
    check_value(cont_get(model.last_phv, B_BASE + 61), 8'h02, "B61 color");
    check_value(cont_get(model.last_phv, B_BASE + 60), 8'h00, "B60 no digest");
    for (int i = 0; i < 8; i++) begin
      check_value(cont_get(model.last_phv, W_BASE + 48 + i), 32'hC0DE_0000 + 32'(i), $sformatf(
                  "W%0d user word", 48 + i));
    end
    check_value(cont_get(model.last_phv, W_BASE + 61), 32'h1234_5678, "W61 arrival time");
    check_value(cont_get(model.last_phv, H_BASE + 85), 16'h9000, "H85 arrival time");
    check_value(cont_get(model.last_phv, W_BASE + 60), 32'h0000_4000, "W60 enqueue time");
    check_value(cont_get(model.last_phv, H_BASE + 84), 16'h0000, "H84 enqueue time");
    check_value(cont_get(model.last_phv, H_BASE + 83), 16'h0400, "H83 enqueue depth");
    check_value(cont_get(model.last_phv, H_BASE + 82), 16'h0011, "H82 dequeue depth");
    check_value(cont_get(model.last_phv, H_BASE + 81), 16'hBEEF, "H81 replication id");
    check_value(cont_get(model.last_phv, B_BASE + 59), 8'h01, "B59 kind of copy");
    check_value(cont_get(model.last_phv, B_BASE + 58), 8'h03, "B58 ingress parse error");
    check_value(cont_get(model.last_phv, H_BASE + 80), 0, "H80 untouched");
    check_value(cont_get(model.last_phv, W_BASE + 59), 0, "W59 untouched");
    check_value(cont_get(model.last_phv, B_BASE + 57), 0, "B57 untouched");

    // the metadata word that leaves with no program
    check_value(out.meta[8:0], 9'h123, "egress_port out");
    check_value(out.meta[16:9], 8'h5A, "egress_queue out");
    check_value(out.meta[17], 0, "drop out");
    check_value(out.meta[65:58], 0, "digest_type out");
    check_value(out.meta[113:66], 48'h0001_0000_5000, "timestamp out");
    check_value(out.meta[122:114], 9'h1A5, "in_port out");
    check_value(out.meta[136:123], 14'd1500, "pkt_len out");
    check_value(out.meta[287:256], 32'hC0DE_0000, "user word 0 out");

    // a copy of kind 3 is carried as received
    h.copy = 2'd3;
    model.packet(h, out, dig);
    check_value(cont_get(model.last_phv, B_BASE + 59), 8'h03, "B59 kind 3 carried");

    // the meter time follows the dequeue times only
    h.timestamp = 48'h0001_0000_4FF0;
    h.enq_timestamp = 48'h7000_0000_0000;
    model.packet(h, out, dig);
    check_value(cont_get(model.last_phv, W_BASE + 63), 32'h0000_4FF0, "earlier dequeue time");
    check_value(cont_get(model.last_phv, W_BASE + 62), 32'h0000_5000, "meter time held");
    h.timestamp = 48'h0001_0000_6000;
    model.packet(h, out, dig);
    check_value(cont_get(model.last_phv, W_BASE + 62), 32'h0000_6000, "meter time advances");

    // bad headers: byte count 0 and above the queued length, only the admitted containers valid
    h.byte_count = 0;
    model.packet(h, out, dig);
    check_value(model.last_phv.valid[NUM_CONT-1:128], valid_set[NUM_CONT-1:128],
                "bad header valid bits 223:128");
    check_value(model.last_phv.valid[127:0], valid_set[127:0], "bad header valid bits 127:0");
    check_value(cont_get(model.last_phv, H_BASE + 90), 16'd4, "bad header BAD_HDR");
    check_value(cont_get(model.last_phv, H_BASE + 91), 16'd0, "bad header byte count");
    check_value(cont_get(model.last_phv, H_BASE + 81), 16'hBEEF, "bad header admitted rid");
    h.byte_count = 9'd4;
    h.pkt_len = 14'd3;
    model.packet(h, out, dig);
    check_value(cont_get(model.last_phv, H_BASE + 90), 16'd4, "byte count above queued length");
    check(model.err_status[ESRC_BAD_HDR] && model.err_count[ESRC_BAD_HDR] == 2,
          "bad_hdr raised twice");

    // the ingress ignores the TM fields
    h = egress_header(48'h0001_0000_5000, 4);
    ingress.packet(h, out, dig);
    ingress_set = '0;
    ingress_set[W_BASE+63] = 1'b1;
    ingress_set[H_BASE+95] = 1'b1;
    ingress_set[W_BASE+62] = 1'b1;
    ingress_set[H_BASE+94] = 1'b1;
    ingress_set[H_BASE+93] = 1'b1;
    ingress_set[H_BASE+92] = 1'b1;
    ingress_set[H_BASE+91] = 1'b1;
    ingress_set[H_BASE+90] = 1'b1;
    ingress_set[H_BASE+89] = 1'b1;
    check_value(ingress.last_phv.valid[NUM_CONT-1:128], ingress_set[NUM_CONT-1:128],
                "ingress valid bits 223:128");
    check_value(ingress.last_phv.valid[127:0], ingress_set[127:0], "ingress valid bits 127:0");
    check_value(cont_get(ingress.last_phv, H_BASE + 93), 16'h0123, "ingress port from the port");
    check_value(cont_get(ingress.last_phv, H_BASE + 81), 0, "ingress H81 zero");
    check_value(cont_get(ingress.last_phv, W_BASE + 48), 0, "ingress W48 zero");
  endtask

  initial begin
    checks   = 0;
    failures = 0;
    test_crc();
    test_parse();
    test_actions();
    test_digest_head();
    test_control();
    test_meter_time();
    test_l2l3();
    test_cuckoo();
    test_files();
    test_ternary();
    test_chained();
    test_exact_ternary();
    test_region();
    test_region_chained();
    test_region_banks();
    test_gateway();
    test_dependency();
    test_latency();
    test_salu();
    test_output_order();
    test_counter();
    test_meter();
    test_stage_regs();
    test_select();
    test_live_timing();
    test_init();
    test_egress();
    if (failures == 0 && checks == EXPECTED_CHECKS) begin
      $display("PASS: %0d checks", checks);
    end else begin
      $error("FAIL: %0d of %0d checks failed, %0d expected to run", failures, checks,
             EXPECTED_CHECKS);
    end
    $finish;
  end

endmodule
