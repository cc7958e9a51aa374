module tb;

  import pzl_phv_pkg::*;
  import pzl_pkg::*;
  import pzl_cfg_pkg::*;

  // definitions in the register header, the include guard left out
  localparam int unsigned HEADER_DEFINITIONS = 257;
  localparam int unsigned MIN_ITEMS = 917;
  localparam longint unsigned ALL = 32'hFFFF_FFFF;

  import "DPI-C" function int pzl_layout_known(input string name);
  import "DPI-C" function longint unsigned pzl_layout_value(
    input string name,
    output int found
  );
  import "DPI-C" function longint unsigned pzl_layout_call(
    input string name,
    input int unsigned a0,
    input int unsigned a1,
    input int unsigned a2,
    input int unsigned a3,
    input int unsigned a4,
    input int unsigned a5,
    input int unsigned a6,
    input int unsigned a7,
    output int found
  );
  import "DPI-C" function int pzl_layout_exported();
  import "DPI-C" function string pzl_layout_unused(input int index);

  int unsigned compared;
  int unsigned mismatches;

  // header access

  function automatic longint unsigned hdr(string name);
    int found;
    longint unsigned result;
    result = pzl_layout_value(name, found);
    if (found == 0) begin
      mismatches++;
      $error("%s: not exported from the header", name);
    end
    return result;
  endfunction

  function automatic longint unsigned hdr_call(
      string name, int unsigned a0 = 0, int unsigned a1 = 0, int unsigned a2 = 0,
      int unsigned a3 = 0, int unsigned a4 = 0, int unsigned a5 = 0, int unsigned a6 = 0,
      int unsigned a7 = 0);
    int found;
    longint unsigned result;
    result = pzl_layout_call(name, a0, a1, a2, a3, a4, a5, a6, a7, found);
    if (found == 0) begin
      mismatches++;
      $error("%s: not exported from the header", name);
    end
    return result;
  endfunction

  function automatic longint unsigned ones(int unsigned width);
    return (width >= 64) ? '1 : ((64'd1 << width) - 1);
  endfunction

  // comparisons, one item each

  function automatic void check_all(string item, longint unsigned header,
                                    longint unsigned package_value, longint unsigned spec);
    compared++;
    if (header != package_value || header != spec) begin
      mismatches++;
      $error("%s: header 0x%0h, package 0x%0h, specification 0x%0h", item, header, package_value,
             spec);
    end
  endfunction

  function automatic void check_package(string item, longint unsigned header,
                                        longint unsigned package_value);
    compared++;
    if (header != package_value) begin
      mismatches++;
      $error("%s: header 0x%0h, package 0x%0h", item, header, package_value);
    end
  endfunction

  function automatic void check_spec(string item, longint unsigned header, longint unsigned spec);
    compared++;
    if (header != spec) begin
      mismatches++;
      $error("%s: header 0x%0h, specification 0x%0h", item, header, spec);
    end
  endfunction

  function automatic void check_package_spec(string item, longint unsigned package_value,
                                             longint unsigned spec);
    compared++;
    if (package_value != spec) begin
      mismatches++;
      $error("%s: package 0x%0h, specification 0x%0h", item, package_value, spec);
    end
  endfunction

  // a register field where the package gives only its width
  function automatic void check_field(string item, longint unsigned header_mask,
                                      int unsigned package_width, longint unsigned spec_mask);
    compared++;
    if (header_mask != spec_mask || $countones(header_mask) != package_width) begin
      mismatches++;
      $error("%s: header mask 0x%0h, package width %0d, specification mask 0x%0h", item,
             header_mask, package_width, spec_mask);
    end
  endfunction

  // lowest set bit and width of a field found by setting it to ones
  function automatic void check_position(string item, logic [1023:0] bits, int unsigned spec_lsb,
                                         int unsigned spec_width);
    int unsigned lsb = 0;
    int unsigned width = $countones(bits);
    while (lsb < 1024 && !bits[lsb]) lsb++;
    compared++;
    if (lsb != spec_lsb || width != spec_width || (bits >> lsb) != ((1024'd1 << width) - 1)) begin
      mismatches++;
      $error("%s: package bits %0d +: %0d, specification %0d +: %0d", item, lsb, width, spec_lsb,
             spec_width);
    end
  endfunction

  // header coverage

  int unsigned header_definitions;

  function automatic bit is_name_char(byte c);
    return (c >= "A" && c <= "Z") || (c >= "a" && c <= "z") || (c >= "0" && c <= "9") || c == "_";
  endfunction

  function automatic void scan_header(string path);
    int fd;
    string line;
    string name;
    int first;
    int last;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      mismatches++;
      $error("register header %s cannot be read", path);
      return;
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      name = "";
      if (line.len() > 12 && line.substr(0, 11) == "#define PZL_") begin
        last = 8;
        while (last < line.len() && is_name_char(line[last])) last++;
        name = line.substr(8, last - 1);
      end else if (line.len() > 14 && line.substr(0, 13) == "static inline ") begin
        last = 14;
        while (last < line.len() && line[last] != "(") last++;
        first = last;
        while (first > 0 && is_name_char(line[first-1])) first--;
        name = line.substr(first, last - 1);
      end
      if (name == "" || name == "PZL_REGS_H") continue;
      header_definitions++;
      if (pzl_layout_known(name) == 0) begin
        mismatches++;
        $error("%s: defined in the header but not exported to the bench", name);
      end
    end
    $fclose(fd);
  endfunction

  // packed images for field positions
  slot_t         slot;
  tern_entry_t   tern_entry;
  tern_pair_t    tern_pair;
  exact_entry_t  exact_entry;
  meter_row_t    meter_row;
  gw_cfg_t       gw_cfg;
  gw_cmp_t       gw_cmp;
  action_map_t   action_map;
  salu_ctrl_t    salu_ctrl;
  vliw_slot_t    vliw_slot;
  ctrl_t         ctrl;
  parser_entry_t parser_entry;
  extract_t      extraction;
  stage_cfg_t    stage_cfg;
  emit_entry_t   emit_entry;
  digest_field_t digest_field;
  sel_bucket_t   bucket;

  // ternary action fields by name, into both staging images
  task automatic tern_action_field(string field, int unsigned valid, int unsigned res_idx,
                                   int unsigned ad_addr, int unsigned action, int unsigned next_en,
                                   int unsigned next_table, longint unsigned spec);
    logic [31:0] act_word;
    logic [31:0] next_word;
    tern_entry = '0;
    tern_pair = '0;
    tern_entry.act.valid = 1'(valid);
    tern_entry.act.res_idx = RES_IDX_W'(res_idx);
    tern_entry.act.ad_addr = AD_ADDR_W'(ad_addr);
    tern_entry.act.action = ACTION_ID_W'(action);
    tern_entry.act.next_en = 1'(next_en);
    tern_entry.act.next_table = 4'(next_table);
    tern_pair.act = tern_entry.act;
    act_word = 32'(hdr_call("PZL_TERN_ACT_WORD", valid, res_idx, ad_addr, action));
    next_word = 32'(hdr_call("PZL_TERN_NEXT_WORD", next_en, next_table));
    check_all({"ternary entry words 10 and 11, ", field}, {next_word, act_word},
              64'(tern_entry >> (10 * 32)), spec);
    check_all({"chained entry words 20 and 21, ", field}, {next_word, act_word},
              64'(tern_pair >> (20 * 32)), spec);
  endtask

  initial begin
    string header_path;
    longint unsigned mask;
    string unused;
    int unsigned unused_count;

    if (!$value$plusargs("header=%s", header_path)) header_path = "sw/pzl_regs.h";
    scan_header(header_path);

    // The last value of each check_all and check_spec was typed from the Pozzuoli-MAP interface
    // specification, in the section named above its group.

    // Control plane, Configuration ring: unit bases
    check_all("PZL_GLOBAL_BASE", hdr("PZL_GLOBAL_BASE"), GLOBAL_BASE, 'h00000);
    check_all("PZL_PARSER_BASE", hdr("PZL_PARSER_BASE"), PARSER_BASE, 'h10000);
    check_all("PZL_DEPARSER_BASE", hdr("PZL_DEPARSER_BASE"), DEPARSER_BASE, 'hE0000);
    check_all("PZL_DIGEST_BASE", hdr("PZL_DIGEST_BASE"), DIGEST_BASE, 'hF0000);
    check_all("PZL_NUM_STAGES", hdr("PZL_NUM_STAGES"), NUM_STAGES, 12);
    for (int k = 0; k < NUM_STAGES; k++) begin
      check_all($sformatf("PZL_STAGE_BASE(%0d)", k), hdr_call("PZL_STAGE_BASE", k),
                STAGE_BASE + STAGE_STRIDE * k, 'h20000 + 'h1000 * k);
    end

    // Control plane, Error handling: global registers
    check_all("PZL_ID", hdr("PZL_ID"), REG_ID, 'h000);
    check_all("PZL_CTRL", hdr("PZL_CTRL"), REG_CTRL, 'h004);
    check_all("PZL_STATUS", hdr("PZL_STATUS"), REG_STATUS, 'h008);
    check_all("PZL_ERR_STATUS", hdr("PZL_ERR_STATUS"), REG_ERR_STATUS, 'h00C);
    check_all("PZL_IRQ_EN", hdr("PZL_IRQ_EN"), REG_IRQ_EN, 'h010);
    check_all("PZL_REFUSED", hdr("PZL_REFUSED"), REG_REFUSED, 'h014);
    check_all("PZL_CREDITS", hdr("PZL_CREDITS"), REG_CREDITS, 'h018);
    check_all("PZL_IN_FLIGHT", hdr("PZL_IN_FLIGHT"), REG_IN_FLIGHT, 'h01C);
    check_all("PZL_PKT_IN", hdr("PZL_PKT_IN"), REG_PKT_IN, 'h020);
    check_all("PZL_PKT_OUT", hdr("PZL_PKT_OUT"), REG_PKT_OUT, 'h024);
    check_all("PZL_UNCLAIMED", hdr("PZL_UNCLAIMED"), REG_UNCLAIMED, 'h028);
    check_all("PZL_CREDIT_OVF", hdr("PZL_CREDIT_OVF"), REG_CREDIT_OVF, 'h02C);
    check_all("PZL_BAD_HDR", hdr("PZL_BAD_HDR"), REG_BAD_HDR, 'h030);
    check_all("PZL_BAD_CMD", hdr("PZL_BAD_CMD"), REG_BAD_CMD, 'h034);
    check_all("PZL_BAD_ACCESS", hdr("PZL_BAD_ACCESS"), REG_BAD_ACCESS, 'h038);
    check_all("PZL_ERR_CLEAR", hdr("PZL_ERR_CLEAR"), REG_ERR_CLEAR, 'h03C);
    check_all("PZL_CMD", hdr("PZL_CMD"), REG_CMD, 'h100);
    check_all("PZL_CMD_ADDR", hdr("PZL_CMD_ADDR"), REG_CMD_ADDR, 'h104);
    check_all("PZL_CMD_STATUS", hdr("PZL_CMD_STATUS"), REG_CMD_STATUS, 'h108);
    check_all("PZL_STAGING_WORDS", hdr("PZL_STAGING_WORDS"), STAGING_WORDS, 24);
    for (int i = 0; i < STAGING_WORDS; i++) begin
      check_all($sformatf("PZL_STAGING(%0d)", i), hdr_call("PZL_STAGING", i), REG_STAGING + 4 * i,
                'h200 + 4 * i);
    end
    check_spec("PZL_STAGING(23), last staging word", hdr_call("PZL_STAGING", 23), 'h25C);
    check_all("PZL_ID_VALUE", hdr("PZL_ID_VALUE"), ID_VALUE, 'h505A_4C01);
    check_all("PZL_ID_EGRESS_VALUE", hdr("PZL_ID_EGRESS_VALUE"), ID_EGRESS_VALUE, 'h505A_4C02);

    check_all("PZL_CTRL_ENABLE", hdr("PZL_CTRL_ENABLE"), 1 << CTRL_ENABLE_BIT, 'h1);
    check_all("PZL_CTRL_DEEP", hdr("PZL_CTRL_DEEP"), 1 << CTRL_DEEP_BIT, 'h2);
    check_all("PZL_CTRL_FIRST_TABLE field", hdr_call("PZL_CTRL_FIRST_TABLE", ALL), ones(
              $bits(slot.next_table)) << CTRL_FIRST_TABLE_LSB, 'hF0);

    check_all("PZL_STATUS_INIT_DONE", hdr("PZL_STATUS_INIT_DONE"), 1 << STATUS_INIT_DONE_BIT, 'h1);
    check_all("PZL_STATUS_IDLE", hdr("PZL_STATUS_IDLE"), 1 << STATUS_IDLE_BIT, 'h2);
    check_all("PZL_STATUS_CMD_BUSY", hdr("PZL_STATUS_CMD_BUSY"), 1 << STATUS_CMD_BUSY_BIT, 'h4);
    check_all("PZL_STATUS_FLIP_PENDING", hdr("PZL_STATUS_FLIP_PENDING"),
              1 << STATUS_FLIP_PENDING_BIT, 'h8);

    check_all("PZL_CREDITS_MASK", hdr("PZL_CREDITS_MASK"), ones(CREDIT_W), 'hFFF);
    // the packages give the in-flight count no width
    check_spec("PZL_IN_FLIGHT_MASK", hdr("PZL_IN_FLIGHT_MASK"), 'hFFFF);

    check_all("PZL_ERR_REFUSED", hdr("PZL_ERR_REFUSED"), 1 << ERR_REFUSED_BIT, 'h01);
    check_all("PZL_ERR_UNCLAIMED", hdr("PZL_ERR_UNCLAIMED"), 1 << ERR_UNCLAIMED_BIT, 'h02);
    check_all("PZL_ERR_CREDIT_OVF", hdr("PZL_ERR_CREDIT_OVF"), 1 << ERR_CREDIT_OVF_BIT, 'h04);
    check_all("PZL_ERR_BAD_HDR", hdr("PZL_ERR_BAD_HDR"), 1 << ERR_BAD_HDR_BIT, 'h08);
    check_all("PZL_ERR_DIGEST_DROP", hdr("PZL_ERR_DIGEST_DROP"), 1 << ERR_DIGEST_DROP_BIT, 'h10);
    check_all("PZL_ERR_BAD_CMD", hdr("PZL_ERR_BAD_CMD"), 1 << ERR_BAD_CMD_BIT, 'h20);
    check_all("PZL_ERR_BAD_ACCESS", hdr("PZL_ERR_BAD_ACCESS"), 1 << ERR_BAD_ACCESS_BIT, 'h40);
    check_all("PZL_ERR_ALL", hdr("PZL_ERR_ALL"), ones(ERR_BITS), 'h7F);
    check_spec("PZL_ERR_COUNT_MAX", hdr("PZL_ERR_COUNT_MAX"), 65535);

    check_spec("PZL_CMD_STATUS_BUSY", hdr("PZL_CMD_STATUS_BUSY"), 'h1);
    check_spec("PZL_CMD_STATUS_UNCLAIMED", hdr("PZL_CMD_STATUS_UNCLAIMED"), 'h2);

    // Control plane, Indirect table access: command word and ops
    check_all("PZL_OP_WRITE", hdr("PZL_OP_WRITE"), OP_WRITE, 1);
    check_all("PZL_OP_READ", hdr("PZL_OP_READ"), OP_READ, 2);
    check_all("PZL_OP_READ_CLEAR", hdr("PZL_OP_READ_CLEAR"), OP_READ_CLEAR, 3);
    check_all("PZL_OP_FLIP", hdr("PZL_OP_FLIP"), OP_FLIP, 4);
    check_all("PZL_CMD_WORD op field", hdr_call("PZL_CMD_WORD", ALL, 0, 0), ones($bits(ctrl_op_e)
              ) << CMD_OP_LSB, 'h007);
    check_all("PZL_CMD_WORD table field", hdr_call("PZL_CMD_WORD", 0, ALL, 0), ones($bits(table_e)
              ) << CMD_TABLE_LSB, 'h0F0);
    check_all("PZL_CMD_WORD stage field", hdr_call("PZL_CMD_WORD", 0, 0, ALL), ones(STAGE_IDX_W
              ) << CMD_STAGE_LSB, 'hF00);

    // Control plane, Error handling and Flips: CMD_ADDR
    check_all("PZL_CMD_ADDR_MASK", hdr("PZL_CMD_ADDR_MASK"), ones($bits(ctrl.addr)), 'hFFFF);
    for (int k = 0; k < NUM_STAGES; k++) begin
      ctrl = '0;
      ctrl.flip_mask[k] = 1'b1;
      check_all($sformatf("PZL_FLIP_STAGE(%0d)", k), hdr_call("PZL_FLIP_STAGE", k),
                64'(ctrl.flip_mask), 64'd1 << k);
    end
    check_all("PZL_FLIP_ALL", hdr("PZL_FLIP_ALL"), ones($bits(ctrl.flip_mask)), 'hFFF);

    // table ids
    check_all("PZL_TBL_EXACT", hdr("PZL_TBL_EXACT"), TBL_EXACT, 0);
    check_all("PZL_TBL_STASH", hdr("PZL_TBL_STASH"), TBL_STASH, 1);
    check_all("PZL_TBL_ACTION_DATA", hdr("PZL_TBL_ACTION_DATA"), TBL_ACTION_DATA, 2);
    check_all("PZL_TBL_INSTR", hdr("PZL_TBL_INSTR"), TBL_INSTR, 3);
    check_all("PZL_TBL_TCAM", hdr("PZL_TBL_TCAM"), TBL_TCAM, 4);
    check_all("PZL_TBL_TCAM_PAIR", hdr("PZL_TBL_TCAM_PAIR"), TBL_TCAM_PAIR, 5);
    check_all("PZL_TBL_SALU0", hdr("PZL_TBL_SALU0"), TBL_SALU0, 6);
    check_all("PZL_TBL_SALU1", hdr("PZL_TBL_SALU1"), TBL_SALU1, 7);
    check_all("PZL_TBL_COUNTER", hdr("PZL_TBL_COUNTER"), TBL_COUNTER, 8);
    check_all("PZL_TBL_METER", hdr("PZL_TBL_METER"), TBL_METER, 9);

    // table addresses
    check_all("PZL_EXACT_ADDR way field", hdr_call("PZL_EXACT_ADDR", ALL, 0), ones(
              $clog2(EXACT_WAYS)) << EXACT_ROW_W, 'h800);
    check_all("PZL_EXACT_ADDR row field", hdr_call("PZL_EXACT_ADDR", 0, ALL), EXACT_ROWS - 1,
              'h7FF);
    check_all("PZL_STASH_ADDR bank field", hdr_call("PZL_STASH_ADDR", ALL, 0), 1 << $clog2(
              STASH_ENTRIES), 1 * 4);
    check_all("PZL_STASH_ADDR entry field", hdr_call("PZL_STASH_ADDR", 0, ALL), STASH_ENTRIES - 1,
              3);
    check_all("PZL_INSTR_ADDR action field", hdr_call("PZL_INSTR_ADDR", ALL, 0), ones(ACTION_ID_W
              ) << $clog2(VLIW_CHUNKS), 31 * 16);
    check_all("PZL_INSTR_ADDR chunk field", hdr_call("PZL_INSTR_ADDR", 0, ALL), ones(
              $clog2(VLIW_CHUNKS)), 'hF);
    check_all("PZL_TERN_ENTRIES", hdr("PZL_TERN_ENTRIES"), TERN_ENTRIES, 256);
    check_all("PZL_SALU_ROWS", hdr("PZL_SALU_ROWS"), SALU_ROWS, 4096);
    check_all("PZL_COUNTER_PAIRS", hdr("PZL_COUNTER_PAIRS"), COUNTER_ROWS, 8192);
    check_all("PZL_METERS", hdr("PZL_METERS"), METER_ROWS, 1024);
    check_all("PZL_INSTR_CHUNKS", hdr("PZL_INSTR_CHUNKS"), VLIW_CHUNKS, 14);
    check_all("PZL_INSTR_WORDS", hdr("PZL_INSTR_WORDS"), VLIW_CHUNK_W / 32, 20);
    check_all("PZL_AD_ROWS", hdr("PZL_AD_ROWS"), AD_ROWS, 4096);
    check_all("PZL_AD_WORDS", hdr("PZL_AD_WORDS"), AD_W / 32, 8);
    check_all("PZL_SALU_ROW_WORDS", hdr("PZL_SALU_ROW_WORDS"), SALU_ROW_W / 32, 4);
    check_package_spec("slots per instruction chunk", VLIW_CHUNK_SLOTS, 16);

    // staging words of a ternary entry and a chained entry
    check_all("PZL_TERN_WORDS", hdr("PZL_TERN_WORDS"), ($bits(tern_entry_t) + 31) / 32, 12);
    check_all("PZL_TERN_PAIR_WORDS", hdr("PZL_TERN_PAIR_WORDS"), ($bits(tern_pair_t) + 31) / 32,
              22);
    tern_action_field("action", 0, 0, 0, ALL, 0, 0, 'h0000_0000_0000_001F);
    tern_action_field("ad_addr", 0, 0, ALL, 0, 0, 0, 'h0000_0000_0001_FFE0);
    tern_action_field("res_idx", 0, ALL, 0, 0, 0, 0, 'h0000_0000_7FFE_0000);
    tern_action_field("valid", ALL, 0, 0, 0, 0, 0, 'h0000_0000_8000_0000);
    tern_action_field("next_table", 0, 0, 0, 0, 0, ALL, 'h0000_000F_0000_0000);
    tern_action_field("next_en", 0, 0, 0, 0, ALL, 0, 'h0000_0010_0000_0000);
    tern_entry = '0;
    tern_entry.value = '1;
    check_position("ternary entry value, words 0 to 4", 1024'(tern_entry), 0, 160);
    tern_entry = '0;
    tern_entry.mask = '1;
    check_position("ternary entry mask, words 5 to 9", 1024'(tern_entry), 5 * 32, 160);
    tern_pair = '0;
    tern_pair.lo_value = '1;
    check_position("chained entry low value, words 0 to 4", 1024'(tern_pair), 0, 160);
    tern_pair = '0;
    tern_pair.lo_mask = '1;
    check_position("chained entry low mask, words 5 to 9", 1024'(tern_pair), 5 * 32, 160);
    tern_pair = '0;
    tern_pair.hi_value = '1;
    check_position("chained entry high value, words 10 to 14", 1024'(tern_pair), 10 * 32, 160);
    tern_pair = '0;
    tern_pair.hi_mask = '1;
    check_position("chained entry high mask, words 15 to 19", 1024'(tern_pair), 15 * 32, 160);

    // exact entry: key in words 0 to 3, the rest in word 4
    check_package_spec("exact entry width", $bits(exact_entry_t), 160);
    check_all("PZL_EXACT_WORDS", hdr("PZL_EXACT_WORDS"), $bits(exact_entry_t) / 32, 5);
    exact_entry = '0;
    exact_entry.action = '1;
    check_all("PZL_EXACT_ACT_WORD action field", hdr_call("PZL_EXACT_ACT_WORD", 0, 0, 0, ALL),
              32'(exact_entry >> (4 * 32)), 'h0000_001F);
    exact_entry = '0;
    exact_entry.ad_addr = '1;
    check_all("PZL_EXACT_ACT_WORD ad_addr field", hdr_call("PZL_EXACT_ACT_WORD", 0, 0, ALL, 0),
              32'(exact_entry >> (4 * 32)), 'h0001_FFE0);
    exact_entry = '0;
    exact_entry.res_idx = '1;
    check_all("PZL_EXACT_ACT_WORD res_idx field", hdr_call("PZL_EXACT_ACT_WORD", 0, ALL, 0, 0),
              32'(exact_entry >> (4 * 32)), 'h7FFE_0000);
    exact_entry = '0;
    exact_entry.valid = '1;
    check_all("PZL_EXACT_ACT_WORD valid field", hdr_call("PZL_EXACT_ACT_WORD", ALL, 0, 0, 0),
              32'(exact_entry >> (4 * 32)), 'h8000_0000);
    exact_entry = '0;
    exact_entry.key = '1;
    check_position("exact entry key", 1024'(exact_entry), 0, 128);
    exact_entry = '0;
    exact_entry.action = '1;
    check_position("exact entry action", 1024'(exact_entry), 128, 5);
    exact_entry = '0;
    exact_entry.ad_addr = '1;
    check_position("exact entry ad_addr", 1024'(exact_entry), 133, 12);
    exact_entry = '0;
    exact_entry.res_idx = '1;
    check_position("exact entry res_idx", 1024'(exact_entry), 145, 14);
    exact_entry = '0;
    exact_entry.valid = '1;
    check_position("exact entry valid", 1024'(exact_entry), 159, 1);

    // Match-action stages, Counters and Meters
    check_all("PZL_COUNTER_WORDS", hdr("PZL_COUNTER_WORDS"), COUNTER_ROW_W / 32, 4);
    check_all("PZL_METER_WORDS", hdr("PZL_METER_WORDS"), $bits(meter_row_t) / 32, 8);
    check_package_spec("meter row width", METER_ROW_W, 256);
    meter_row = '0;
    meter_row.tc = '1;
    check_position("meter row tc", 1024'(meter_row), 0, 40);
    meter_row = '0;
    meter_row.tp = '1;
    check_position("meter row tp", 1024'(meter_row), 40, 40);
    meter_row = '0;
    meter_row.last = '1;
    check_position("meter row last", 1024'(meter_row), 80, 48);
    meter_row = '0;
    meter_row.cir = '1;
    check_position("meter row cir", 1024'(meter_row), 128, 16);
    meter_row = '0;
    meter_row.pir = '1;
    check_position("meter row pir", 1024'(meter_row), 144, 16);
    meter_row = '0;
    meter_row.cbs = '1;
    check_position("meter row cbs", 1024'(meter_row), 160, 24);
    meter_row = '0;
    meter_row.pbs = '1;
    check_position("meter row pbs", 1024'(meter_row), 184, 24);
    meter_row = '0;
    meter_row.aware = '1;
    check_position("meter row aware", 1024'(meter_row), 208, 1);
    check_field("PZL_METER_RATE exp field", hdr_call("PZL_METER_RATE", ALL, 0), 4, 'hF000);
    check_field("PZL_METER_RATE mant field", hdr_call("PZL_METER_RATE", 0, ALL), 12, 'h0FFF);
    check_package("PZL_METER_RATE fields against the rate width", hdr_call(
                  "PZL_METER_RATE", ALL, ALL), ones($bits(meter_row.cir)));
    check_all("PZL_COLOR_GREEN", hdr("PZL_COLOR_GREEN"), COLOR_GREEN, 0);
    check_all("PZL_COLOR_YELLOW", hdr("PZL_COLOR_YELLOW"), COLOR_YELLOW, 1);
    check_all("PZL_COLOR_RED", hdr("PZL_COLOR_RED"), COLOR_RED, 2);

    // Control plane, Configuration ring: parser registers
    check_all("PZL_PARSER_CFG", hdr("PZL_PARSER_CFG"), PREG_CFG, 'h000);
    check_all("PZL_PSTAGING_WORDS", hdr("PZL_PSTAGING_WORDS"), PARSER_ENTRY_WORDS, 20);
    for (int i = 0; i < PARSER_ENTRY_WORDS; i++) begin
      check_all($sformatf("PZL_PSTAGING(%0d)", i), hdr_call("PZL_PSTAGING", i),
                PREG_STAGING + 4 * i, 'h100 + 4 * i);
    end
    check_spec("PZL_PSTAGING(19), last parser staging word", hdr_call("PZL_PSTAGING", 19), 'h14C);
    check_all("PZL_PCOMMIT", hdr("PZL_PCOMMIT"), PREG_COMMIT, 'h180);
    check_all("PZL_PLOAD", hdr("PZL_PLOAD"), PREG_LOAD, 'h184);
    check_field("PZL_PARSER_CFG_WORD state field", hdr_call("PZL_PARSER_CFG_WORD", ALL, 0),
                PARSER_STATE_W, 'h00FF);
    check_field("PZL_PARSER_CFG_WORD la_off field", hdr_call("PZL_PARSER_CFG_WORD", 0, ALL), $bits(
                parser_entry.next_la_off), 'hFF00);

    // Parser: entry count
    check_all("PZL_PARSER_ENTRIES", hdr("PZL_PARSER_ENTRIES"), PARSER_ENTRIES, 256);

    // Control plane, Configuration ring: parser entry words
    // parser_entry_t is the stored entry, not the staging image, so word numbers come from
    // the specification alone and fields are checked by width
    check_spec("PZL_PENTRY_LA_VALUE", hdr("PZL_PENTRY_LA_VALUE"), 0);
    check_spec("PZL_PENTRY_LA_MASK", hdr("PZL_PENTRY_LA_MASK"), 1);
    check_spec("PZL_PENTRY_MATCH", hdr("PZL_PENTRY_MATCH"), 2);
    check_spec("PZL_PENTRY_NEXT", hdr("PZL_PENTRY_NEXT"), 3);
    check_package_spec("lookahead value width", $bits(parser_entry.la_value), 32);
    check_package_spec("lookahead mask width", $bits(parser_entry.la_mask), 32);
    check_package_spec("parser extractions", PARSER_EXTRACTS, 16);
    for (int i = 0; i < PARSER_EXTRACTS; i++) begin
      check_spec($sformatf("PZL_PENTRY_EXTRACT(%0d)", i), hdr_call("PZL_PENTRY_EXTRACT", i), 4 + i);
    end
    check_all("PZL_PENTRY_EXTRACT(15), last parser staging word", hdr_call(
              "PZL_PENTRY_EXTRACT", PARSER_EXTRACTS - 1), PARSER_ENTRY_WORDS - 1, 19);
    check_field("PZL_PENTRY_MATCH_WORD valid field", hdr_call("PZL_PENTRY_MATCH_WORD", ALL, 0, 0),
                $bits(parser_entry.valid), 'h8000_0000);
    check_field("PZL_PENTRY_MATCH_WORD state_mask field", hdr_call(
                "PZL_PENTRY_MATCH_WORD", 0, ALL, 0), $bits(parser_entry.state_mask), 'h0000_FF00);
    check_field("PZL_PENTRY_MATCH_WORD state_value field", hdr_call(
                "PZL_PENTRY_MATCH_WORD", 0, 0, ALL), $bits(parser_entry.state_value), 'h0000_00FF);
    check_field("PZL_PENTRY_NEXT_WORD done field", hdr_call("PZL_PENTRY_NEXT_WORD", ALL, 0, 0, 0),
                $bits(parser_entry.done), 'h0100_0000);
    check_field("PZL_PENTRY_NEXT_WORD next_la_off field", hdr_call(
                "PZL_PENTRY_NEXT_WORD", 0, ALL, 0, 0), $bits(parser_entry.next_la_off),
                'h00FF_0000);
    check_field("PZL_PENTRY_NEXT_WORD advance field", hdr_call("PZL_PENTRY_NEXT_WORD", 0, 0, ALL, 0
                ), $bits(parser_entry.advance), 'h0000_FF00);
    check_field("PZL_PENTRY_NEXT_WORD next_state field", hdr_call(
                "PZL_PENTRY_NEXT_WORD", 0, 0, 0, ALL), $bits(parser_entry.next_state), 'h0000_00FF);
    check_field("PZL_EXTRACT_WORD enable field", hdr_call("PZL_EXTRACT_WORD", ALL, 0, 0), $bits(
                extraction.enable), 'h8000_0000);
    check_field("PZL_EXTRACT_WORD cont field", hdr_call("PZL_EXTRACT_WORD", 0, ALL, 0), $bits(
                extraction.cont), 'h0000_FF00);
    check_field("PZL_EXTRACT_WORD offset field", hdr_call("PZL_EXTRACT_WORD", 0, 0, ALL), $bits(
                extraction.offset), 'h0000_00FF);

    // stage registers
    check_all("PZL_TABLE_CTRL", hdr("PZL_TABLE_CTRL"), SREG_TABLE_CTRL, 'h000);
    check_all("PZL_EXACT_KEY", hdr("PZL_EXACT_KEY"), SREG_EXACT_KEY, 'h004);
    check_all("PZL_NEXT_TABLE", hdr("PZL_NEXT_TABLE"), SREG_NEXT_TABLE, 'h008);
    check_all("PZL_MISS_ACTION", hdr("PZL_MISS_ACTION"), SREG_MISS_ACTION, 'h00C);
    check_all("PZL_MISS_RESOURCE", hdr("PZL_MISS_RESOURCE"), SREG_MISS_RESOURCE, 'h010);
    check_all("PZL_HASH_SEED0", hdr("PZL_HASH_SEED0"), SREG_HASH_SEED0, 'h014);
    check_all("PZL_HASH_SEED1", hdr("PZL_HASH_SEED1"), SREG_HASH_SEED1, 'h018);
    check_all("PZL_WAY0_ROWS", hdr("PZL_WAY0_ROWS"), SREG_WAY0_ROWS, 'h01C);
    check_all("PZL_WAY1_ROWS", hdr("PZL_WAY1_ROWS"), SREG_WAY1_ROWS, 'h020);
    check_all("PZL_TERN_KEY", hdr("PZL_TERN_KEY"), SREG_TERN_KEY, 'h024);
    check_all("PZL_TERN_RANGE", hdr("PZL_TERN_RANGE"), SREG_TERN_RANGE, 'h028);
    check_all("PZL_SELECT", hdr("PZL_SELECT"), SREG_SELECT, 'h02C);
    check_all("PZL_EXACT_KEY_BYTES", hdr("PZL_EXACT_KEY_BYTES"), EXACT_KEY_BYTES, 16);
    for (int j = 0; j < EXACT_KEY_BYTES; j++) begin
      check_all($sformatf("PZL_EXACT_KEY_SEL(%0d)", j), hdr_call("PZL_EXACT_KEY_SEL", j),
                SREG_EXACT_KEY_SEL + 4 * j, 'h040 + 4 * j);
    end
    check_all("PZL_TERN_KEY_BYTES", hdr("PZL_TERN_KEY_BYTES"), TERN_KEY_BYTES, 40);
    for (int j = 0; j < TERN_KEY_BYTES; j++) begin
      check_all($sformatf("PZL_TERN_KEY_SEL(%0d)", j), hdr_call("PZL_TERN_KEY_SEL", j),
                SREG_TERN_KEY_SEL + 4 * j, 'h080 + 4 * j);
    end
    check_all("PZL_GW_CTRL", hdr("PZL_GW_CTRL"), SREG_GW_CTRL, 'h140);
    check_all("PZL_GW_TABLE", hdr("PZL_GW_TABLE"), SREG_GW_TABLE, 'h144);
    check_package_spec("gateway comparisons", GW_CMPS, 4);
    for (int c = 0; c < GW_CMPS; c++) begin
      check_all($sformatf("PZL_GW_CMP(%0d)", c), hdr_call("PZL_GW_CMP", c), SREG_GW_CMP + 'h10 * c,
                'h180 + 'h10 * c);
      check_spec($sformatf("PZL_GW_MASK(%0d)", c), hdr_call("PZL_GW_MASK", c), 'h184 + 'h10 * c);
      check_spec($sformatf("PZL_GW_CONST(%0d)", c), hdr_call("PZL_GW_CONST", c), 'h188 + 'h10 * c);
    end
    for (int m = 0; m < NUM_ACTIONS / 4; m++) begin
      check_all($sformatf("PZL_ACTION_MAP(%0d)", m), hdr_call("PZL_ACTION_MAP", m),
                SREG_ACTION_MAP + 4 * m, 'h200 + 4 * m);
    end
    check_spec("PZL_ACTION_MAP(7), last action map word", hdr_call("PZL_ACTION_MAP", 7), 'h21C);
    for (int s = 0; s < NUM_SALU; s++) begin
      for (int i = 0; i < SALU_INSTRS; i++) begin
        check_spec($sformatf("PZL_SALU_CTRL(%0d, %0d)", s, i), hdr_call("PZL_SALU_CTRL", s, i),
                   'h240 + 'h40 * s + 'h10 * i);
        check_spec($sformatf("PZL_SALU_CONST0(%0d, %0d)", s, i), hdr_call("PZL_SALU_CONST0", s, i),
                   'h244 + 'h40 * s + 'h10 * i);
        check_spec($sformatf("PZL_SALU_CONST1(%0d, %0d)", s, i), hdr_call("PZL_SALU_CONST1", s, i),
                   'h248 + 'h40 * s + 'h10 * i);
        check_spec($sformatf("PZL_SALU_OPER(%0d, %0d)", s, i), hdr_call("PZL_SALU_OPER", s, i),
                   'h24C + 'h40 * s + 'h10 * i);
      end
    end
    check_package("PZL_SALU_CTRL(0, 0) at the SALU block", hdr_call("PZL_SALU_CTRL", 0, 0),
                  SREG_SALU);
    check_package("SALU block below the banked end", 64'(hdr_call(
                  "PZL_SALU_OPER", NUM_SALU - 1, SALU_INSTRS - 1) < SREG_BANKED_END), 1);
    check_package_spec("banked stage registers end", SREG_BANKED_END, 'h800);
    check_all("PZL_DEPENDENCY", hdr("PZL_DEPENDENCY"), SREG_DEPENDENCY, 'h800);
    check_all("PZL_STAGE_STATUS", hdr("PZL_STAGE_STATUS"), SREG_STATUS, 'h804);
    check_all("PZL_LIVE_WORDS", hdr("PZL_LIVE_WORDS"), LIVE_WORDS, 16);
    for (int n = 0; n < LIVE_WORDS; n++) begin
      check_all($sformatf("PZL_LIVE(%0d)", n), hdr_call("PZL_LIVE", n), SREG_LIVE + 4 * n,
                'h840 + 4 * n);
    end
    check_package("LIVE words above the banked end", 64'(SREG_LIVE >= SREG_BANKED_END), 1);

    // Control plane, Configuration ring: stage register fields
    check_field("PZL_KEY_SEL_MASK, exact key select", hdr("PZL_KEY_SEL_MASK"), $bits(
                stage_cfg.key_sel[0]), 'h1FF);
    check_field("PZL_KEY_SEL_MASK, ternary key select", hdr("PZL_KEY_SEL_MASK"), $bits(
                stage_cfg.tern_sel[0]), 'h1FF);
    check_field("PZL_TABLE_CTRL_WORD enable field", hdr_call("PZL_TABLE_CTRL_WORD", ALL, 0), $bits(
                stage_cfg.enable), 'h1);
    check_field("PZL_TABLE_CTRL_WORD kind field", hdr_call("PZL_TABLE_CTRL_WORD", 0, ALL), $bits(
                stage_cfg.kind), 'hE);
    check_field("PZL_NEXT_TABLE_WORD hit field", hdr_call("PZL_NEXT_TABLE_WORD", ALL, 0), $bits(
                stage_cfg.hit_next), 'h0F);
    check_field("PZL_NEXT_TABLE_WORD miss field", hdr_call("PZL_NEXT_TABLE_WORD", 0, ALL), $bits(
                stage_cfg.miss_next), 'hF0);
    check_field("PZL_MISS_ACTION_WORD action field", hdr_call("PZL_MISS_ACTION_WORD", ALL, 0),
                $bits(stage_cfg.miss_action), 'h0_001F);
    check_field("PZL_MISS_ACTION_WORD ad_addr field", hdr_call("PZL_MISS_ACTION_WORD", 0, ALL),
                $bits(stage_cfg.miss_ad_addr), 'hF_FF00);
    check_field("PZL_MISS_RESOURCE_MASK", hdr("PZL_MISS_RESOURCE_MASK"), $bits(
                stage_cfg.miss_res_idx), 'h3FFF);
    check_field("PZL_WAY_ROWS_WORD mask field, way 0", hdr_call("PZL_WAY_ROWS_WORD", ALL, 0), $bits(
                stage_cfg.row_mask0), 'h0000_07FF);
    check_field("PZL_WAY_ROWS_WORD base field, way 0", hdr_call("PZL_WAY_ROWS_WORD", 0, ALL), $bits(
                stage_cfg.row_base0), 'h07FF_0000);
    check_field("PZL_WAY_ROWS_WORD mask field, way 1", hdr_call("PZL_WAY_ROWS_WORD", ALL, 0), $bits(
                stage_cfg.row_mask1), 'h0000_07FF);
    check_field("PZL_WAY_ROWS_WORD base field, way 1", hdr_call("PZL_WAY_ROWS_WORD", 0, ALL), $bits(
                stage_cfg.row_base1), 'h07FF_0000);
    check_field("PZL_TERN_RANGE_WORD first field", hdr_call("PZL_TERN_RANGE_WORD", ALL, 0), $bits(
                stage_cfg.tern_first), 'h0000_00FF);
    check_field("PZL_TERN_RANGE_WORD count field", hdr_call("PZL_TERN_RANGE_WORD", 0, ALL), $bits(
                stage_cfg.tern_count), 'h0000_FF00);
    check_all("PZL_TERN_RANGE_WORD first position", hdr_call("PZL_TERN_RANGE_WORD", ALL, 0), ones(
              TERN_RANGE_W) << TERN_RANGE_FIRST_LSB, 'h0000_00FF);
    check_all("PZL_TERN_RANGE_WORD count position", hdr_call("PZL_TERN_RANGE_WORD", 0, ALL), ones(
              TERN_RANGE_W) << TERN_RANGE_COUNT_LSB, 'h0000_FF00);
    check_all("PZL_TERN_RANGE_CLIPPED", hdr("PZL_TERN_RANGE_CLIPPED"),
              64'd1 << TERN_RANGE_CLIPPED_BIT, 'h0001_0000);
    check_spec("PZL_TERN_RANGE_WORD never sets clipped", hdr_call("PZL_TERN_RANGE_WORD", ALL, ALL
               ) & hdr("PZL_TERN_RANGE_CLIPPED"), 0);
    check_field("PZL_SELECT_WORD desc field", hdr_call("PZL_SELECT_WORD", ALL, 0, 0), $bits(
                stage_cfg.sel_desc), 'h0000_00FF);
    check_field("PZL_SELECT_WORD crc field", hdr_call("PZL_SELECT_WORD", 0, ALL, 0), $bits(
                stage_cfg.sel_crc), 'h0000_0100);
    check_field("PZL_SELECT_WORD window field", hdr_call("PZL_SELECT_WORD", 0, 0, ALL), $bits(
                stage_cfg.sel_window), 'h001F_0000);
    // the packages give LIVE no field beyond its word count
    check_spec("PZL_LIVE_WORD(0)", hdr_call("PZL_LIVE_WORD", 0), 0);
    check_spec("PZL_LIVE_WORD(31)", hdr_call("PZL_LIVE_WORD", 31), 0);
    check_spec("PZL_LIVE_WORD(32)", hdr_call("PZL_LIVE_WORD", 32), 1);
    check_all("PZL_LIVE_WORD(511)", hdr_call("PZL_LIVE_WORD", 511), LIVE_BITS / 32 - 1, 15);
    check_spec("PZL_LIVE_BIT(0)", hdr_call("PZL_LIVE_BIT", 0), 'h1);
    check_spec("PZL_LIVE_BIT(33)", hdr_call("PZL_LIVE_BIT", 33), 'h2);
    check_spec("PZL_LIVE_BIT(511)", hdr_call("PZL_LIVE_BIT", 511), 'h8000_0000);
    // the packages give STAGE_STATUS no field
    check_spec("PZL_STAGE_STATUS_ACTIVE_BANK", hdr("PZL_STAGE_STATUS_ACTIVE_BANK"), 'h1);

    // Match-action stages, Match kinds, and the DEPENDENCY register
    check_all("PZL_MATCH_EXACT", hdr("PZL_MATCH_EXACT"), MATCH_EXACT, 0);
    check_all("PZL_MATCH_TERNARY", hdr("PZL_MATCH_TERNARY"), MATCH_TERNARY, 1);
    check_all("PZL_MATCH_EXACT_TERNARY", hdr("PZL_MATCH_EXACT_TERNARY"), MATCH_EXACT_TERNARY, 2);
    check_all("PZL_MATCH_KEYLESS", hdr("PZL_MATCH_KEYLESS"), MATCH_KEYLESS, 3);
    check_all("PZL_MATCH_SELECT", hdr("PZL_MATCH_SELECT"), MATCH_SELECT, 4);

    // Match-action stages, Selector match
    check_all("PZL_SEL_WINDOW_MAX", hdr("PZL_SEL_WINDOW_MAX"), SEL_WINDOW_MAX, 18);
    check_all("PZL_SEL_SIZE_MAX", hdr("PZL_SEL_SIZE_MAX"), SEL_SIZE_MAX, 14);
    check_field("PZL_SEL_DESC size field", hdr_call("PZL_SEL_DESC", ALL, 0), SEL_SIZE_W,
                'h000F_0000);
    check_all("PZL_SEL_DESC size position", hdr_call("PZL_SEL_DESC", ALL, 0), ones(SEL_SIZE_W
              ) << SEL_DESC_SIZE_LSB, 'h000F_0000);
    check_field("PZL_SEL_DESC base field", hdr_call("PZL_SEL_DESC", 0, ALL), SEL_IDX_W,
                'h0000_3FFF);
    check_all("PZL_SEL_BUCKETS_PER_ROW", hdr("PZL_SEL_BUCKETS_PER_ROW"), SEL_BUCKETS_PER_ROW, 8);
    check_package_spec("bucket width", SEL_BUCKET_W, 40);
    check_package_spec("way row width in buckets", EXACT_RAM_W / SEL_BUCKET_W, 8);
    bucket = '0;
    bucket.valid = '1;
    check_all("PZL_SEL_BUCKET valid field", hdr_call("PZL_SEL_BUCKET", ALL, 0, 0, 0), 64'(bucket),
              64'h80_0000_0000);
    bucket = '0;
    bucket.action = '1;
    check_all("PZL_SEL_BUCKET action field", hdr_call("PZL_SEL_BUCKET", 0, ALL, 0, 0), 64'(bucket),
              64'h7C_0000_0000);
    bucket = '0;
    bucket.ad_addr = '1;
    check_all("PZL_SEL_BUCKET ad_addr field", hdr_call("PZL_SEL_BUCKET", 0, 0, ALL, 0), 64'(bucket),
              64'h03_FFC0_0000);
    bucket = '0;
    bucket.live_idx = '1;
    check_all("PZL_SEL_BUCKET live_idx field", hdr_call("PZL_SEL_BUCKET", 0, 0, 0, ALL),
              64'(bucket), 64'h00_003F_E000);
    bucket = '0;
    bucket.reserved = '1;
    check_position("bucket reserved", 1024'(bucket), 0, 13);
    check_all("PZL_DEP_MATCH", hdr("PZL_DEP_MATCH"), DEP_MATCH, 0);
    check_all("PZL_DEP_ACTION", hdr("PZL_DEP_ACTION"), DEP_ACTION, 1);
    check_all("PZL_DEP_NONE", hdr("PZL_DEP_NONE"), DEP_NONE, 2);

    // Match-action stages, Gateway
    check_field("PZL_GW_CTRL_WORD enable field", hdr_call("PZL_GW_CTRL_WORD", ALL, 0), $bits(
                gw_cfg.enable), 'h01);
    check_field("PZL_GW_CTRL_WORD skip_next field", hdr_call("PZL_GW_CTRL_WORD", 0, ALL), $bits(
                gw_cfg.skip_next), 'hF0);
    check_all("PZL_GW_EQ", hdr("PZL_GW_EQ"), GW_EQ, 0);
    check_all("PZL_GW_NE", hdr("PZL_GW_NE"), GW_NE, 1);
    check_all("PZL_GW_LT", hdr("PZL_GW_LT"), GW_LT, 2);
    check_all("PZL_GW_GT", hdr("PZL_GW_GT"), GW_GT, 3);
    check_all("PZL_GW_VALID", hdr("PZL_GW_VALID"), GW_VALID, 4);
    check_all("PZL_GW_FALSE", hdr("PZL_GW_FALSE"), GW_FALSE, 5);
    check_all("PZL_GW_TRUE", hdr("PZL_GW_TRUE"), GW_TRUE, 6);
    check_all("PZL_GW_RUN_0", hdr("PZL_GW_RUN_0"), GW_RUN_0, 0);
    check_all("PZL_GW_RUN_1", hdr("PZL_GW_RUN_1"), GW_RUN_1, 1);
    check_all("PZL_GW_SKIP", hdr("PZL_GW_SKIP"), GW_SKIP, 2);
    check_package_spec("gateway truth-table rows", GW_ROWS, 16);
    for (int r = 0; r < GW_ROWS; r++) begin
      gw_cfg = '0;
      gw_cfg.table_bits[r] = '1;
      check_all($sformatf("PZL_GW_TABLE_ROW(%0d) field", r), hdr_call("PZL_GW_TABLE_ROW", r, ALL),
                32'(gw_cfg.table_bits), 64'h3 << (2 * r));
    end
    gw_cmp = '0;
    gw_cmp.a_sel = '1;
    check_all("PZL_GW_CMP_WORD a field", hdr_call("PZL_GW_CMP_WORD", ALL, 0, 0, 0), 32'(gw_cmp),
              'h000FF);
    gw_cmp = '0;
    gw_cmp.b_sel = '1;
    check_all("PZL_GW_CMP_WORD b field", hdr_call("PZL_GW_CMP_WORD", 0, ALL, 0, 0), 32'(gw_cmp),
              'h0FF00);
    gw_cmp = '0;
    gw_cmp.op = gw_op_e'('1);
    check_all("PZL_GW_CMP_WORD op field", hdr_call("PZL_GW_CMP_WORD", 0, 0, ALL, 0), 32'(gw_cmp),
              'h70000);
    gw_cmp = '0;
    gw_cmp.b_cont = '1;
    check_all("PZL_GW_CMP_WORD b_cont field", hdr_call("PZL_GW_CMP_WORD", 0, 0, 0, ALL),
              32'(gw_cmp), 'h80000);

    // Match-action stages, Action map
    check_package_spec("action map entry width", $bits(action_map_t), 8);
    check_package_spec("action ids", NUM_ACTIONS, 32);
    action_map = '0;
    action_map.salu0_en = '1;
    check_all("PZL_MAP_SALU0 enable", hdr_call("PZL_MAP_SALU0", 0), 8'(action_map), 'h04);
    action_map = '0;
    action_map.salu0_instr = '1;
    mask = hdr_call("PZL_MAP_SALU0", ALL) & ~hdr_call("PZL_MAP_SALU0", 0);
    check_all("PZL_MAP_SALU0 instruction field", mask, 8'(action_map), 'h03);
    action_map = '0;
    action_map.salu1_en = '1;
    check_all("PZL_MAP_SALU1 enable", hdr_call("PZL_MAP_SALU1", 0), 8'(action_map), 'h20);
    action_map = '0;
    action_map.salu1_instr = '1;
    mask = hdr_call("PZL_MAP_SALU1", ALL) & ~hdr_call("PZL_MAP_SALU1", 0);
    check_all("PZL_MAP_SALU1 instruction field", mask, 8'(action_map), 'h18);
    action_map = '0;
    action_map.counter = '1;
    check_all("PZL_MAP_COUNTER", hdr("PZL_MAP_COUNTER"), 8'(action_map), 'h40);
    action_map = '0;
    action_map.meter = '1;
    check_all("PZL_MAP_METER", hdr("PZL_MAP_METER"), 8'(action_map), 'h80);
    // The word is taken by a part-select, because a right shift of this packed array by 32 or
    // more under a size cast gave zero in Verilator 5.052.
    for (int a = 0; a < NUM_ACTIONS; a++) begin
      stage_cfg.action_map = '0;
      stage_cfg.action_map[a] = '1;
      check_all($sformatf("PZL_MAP_SHIFT(%0d) in ACTION_MAP(%0d)", a, a / 4), ones(
                $bits(action_map_t)) << hdr_call("PZL_MAP_SHIFT", a),
                32'(stage_cfg.action_map[4*(a/4)+:4]), 64'hFF << (8 * (a % 4)));
    end

    // Match-action stages, Stateful ALUs
    check_all("PZL_CELL_8", hdr("PZL_CELL_8"), CELL_8, 0);
    check_all("PZL_CELL_16", hdr("PZL_CELL_16"), CELL_16, 1);
    check_all("PZL_CELL_32", hdr("PZL_CELL_32"), CELL_32, 2);
    check_all("PZL_CELL_64", hdr("PZL_CELL_64"), CELL_64, 3);
    check_all("PZL_SCMP_FALSE", hdr("PZL_SCMP_FALSE"), SCMP_FALSE, 0);
    check_all("PZL_SCMP_TRUE", hdr("PZL_SCMP_TRUE"), SCMP_TRUE, 1);
    check_all("PZL_SCMP_EQ", hdr("PZL_SCMP_EQ"), SCMP_EQ, 2);
    check_all("PZL_SCMP_NE", hdr("PZL_SCMP_NE"), SCMP_NE, 3);
    check_all("PZL_SCMP_LT", hdr("PZL_SCMP_LT"), SCMP_LT, 4);
    check_all("PZL_SCMP_GE", hdr("PZL_SCMP_GE"), SCMP_GE, 5);
    check_all("PZL_SCMP_GT", hdr("PZL_SCMP_GT"), SCMP_GT, 6);
    check_all("PZL_SCMP_LE", hdr("PZL_SCMP_LE"), SCMP_LE, 7);
    check_all("PZL_SUPD_KEEP", hdr("PZL_SUPD_KEEP"), SUPD_KEEP, 0);
    check_all("PZL_SUPD_SET", hdr("PZL_SUPD_SET"), SUPD_SET, 1);
    check_all("PZL_SUPD_ADD", hdr("PZL_SUPD_ADD"), SUPD_ADD, 2);
    check_all("PZL_SUPD_SUB", hdr("PZL_SUPD_SUB"), SUPD_SUB, 3);
    check_all("PZL_SUPD_SADD", hdr("PZL_SUPD_SADD"), SUPD_SADD, 4);
    check_all("PZL_SUPD_SSUB", hdr("PZL_SUPD_SSUB"), SUPD_SSUB, 5);
    check_all("PZL_SUPD_RSUB", hdr("PZL_SUPD_RSUB"), SUPD_RSUB, 6);
    check_all("PZL_SOUT_NONE", hdr("PZL_SOUT_NONE"), SOUT_NONE, 0);
    check_all("PZL_SOUT_OLD_LO", hdr("PZL_SOUT_OLD_LO"), SOUT_OLD_LO, 1);
    check_all("PZL_SOUT_OLD_HI", hdr("PZL_SOUT_OLD_HI"), SOUT_OLD_HI, 2);
    check_all("PZL_SOUT_NEW_LO", hdr("PZL_SOUT_NEW_LO"), SOUT_NEW_LO, 3);
    check_all("PZL_SOUT_NEW_HI", hdr("PZL_SOUT_NEW_HI"), SOUT_NEW_HI, 4);
    check_all("PZL_SOUT_CMP0", hdr("PZL_SOUT_CMP0"), SOUT_CMP0, 5);
    check_all("PZL_SOUT_CMP1", hdr("PZL_SOUT_CMP1"), SOUT_CMP1, 6);
    check_all("PZL_SOUT_COND", hdr("PZL_SOUT_COND"), SOUT_COND, 7);

    check_package_spec("SALU control word width", $bits(salu_ctrl_t), 32);
    salu_ctrl = '0;
    salu_ctrl.width = cell_width_e'('1);
    check_all("PZL_SALU_WIDTH field", hdr_call("PZL_SALU_WIDTH", ALL), 32'(salu_ctrl), 'h0000_0003);
    salu_ctrl = '0;
    salu_ctrl.paired = '1;
    check_all("PZL_SALU_PAIRED", hdr("PZL_SALU_PAIRED"), 32'(salu_ctrl), 'h0000_0004);
    salu_ctrl = '0;
    salu_ctrl.cmp0_op = salu_cmp_e'('1);
    check_all("PZL_SALU_CMP0 op field", hdr_call("PZL_SALU_CMP0", ALL, 0, 0), 32'(salu_ctrl),
              'h0000_0038);
    salu_ctrl = '0;
    salu_ctrl.cmp0_hi = '1;
    check_all("PZL_SALU_CMP0 hi field", hdr_call("PZL_SALU_CMP0", 0, ALL, 0), 32'(salu_ctrl),
              'h0000_0040);
    salu_ctrl = '0;
    salu_ctrl.cmp0_phv = '1;
    check_all("PZL_SALU_CMP0 phv field", hdr_call("PZL_SALU_CMP0", 0, 0, ALL), 32'(salu_ctrl),
              'h0000_0080);
    salu_ctrl = '0;
    salu_ctrl.cmp1_op = salu_cmp_e'('1);
    check_all("PZL_SALU_CMP1 op field", hdr_call("PZL_SALU_CMP1", ALL, 0, 0), 32'(salu_ctrl),
              'h0000_0700);
    salu_ctrl = '0;
    salu_ctrl.cmp1_hi = '1;
    check_all("PZL_SALU_CMP1 hi field", hdr_call("PZL_SALU_CMP1", 0, ALL, 0), 32'(salu_ctrl),
              'h0000_0800);
    salu_ctrl = '0;
    salu_ctrl.cmp1_phv = '1;
    check_all("PZL_SALU_CMP1 phv field", hdr_call("PZL_SALU_CMP1", 0, 0, ALL), 32'(salu_ctrl),
              'h0000_1000);
    salu_ctrl = '0;
    salu_ctrl.lo_op = salu_upd_e'('1);
    check_all("PZL_SALU_LO op field", hdr_call("PZL_SALU_LO", ALL, 0), 32'(salu_ctrl), 'h0000_E000);
    salu_ctrl = '0;
    salu_ctrl.lo_phv = '1;
    check_all("PZL_SALU_LO phv field", hdr_call("PZL_SALU_LO", 0, ALL), 32'(salu_ctrl),
              'h0001_0000);
    salu_ctrl = '0;
    salu_ctrl.hi_op = salu_upd_e'('1);
    check_all("PZL_SALU_HI op field", hdr_call("PZL_SALU_HI", ALL, 0), 32'(salu_ctrl), 'h000E_0000);
    salu_ctrl = '0;
    salu_ctrl.hi_phv = '1;
    check_all("PZL_SALU_HI phv field", hdr_call("PZL_SALU_HI", 0, ALL), 32'(salu_ctrl),
              'h0010_0000);
    salu_ctrl = '0;
    salu_ctrl.out_sel = salu_out_e'('1);
    check_all("PZL_SALU_OUT field", hdr_call("PZL_SALU_OUT", ALL), 32'(salu_ctrl), 'h00E0_0000);
    salu_ctrl = '0;
    salu_ctrl.lo_cond = '1;
    check_all("PZL_SALU_LO_COND field", hdr_call("PZL_SALU_LO_COND", ALL), 32'(salu_ctrl),
              'h0F00_0000);
    salu_ctrl = '0;
    salu_ctrl.hi_cond = '1;
    check_all("PZL_SALU_HI_COND field", hdr_call("PZL_SALU_HI_COND", ALL), 32'(salu_ctrl),
              'hF000_0000);
    check_field("PZL_SALU_OPER_WORD operand field", hdr_call("PZL_SALU_OPER_WORD", ALL, 0),
                CONT_IDX_W, 'h00FF);
    check_field("PZL_SALU_OPER_WORD out_cont field", hdr_call("PZL_SALU_OPER_WORD", 0, ALL),
                CONT_IDX_W, 'hFF00);
    check_package_spec("SALU instructions", SALU_INSTRS, 4);
    check_package_spec("SALU row width", SALU_ROW_W, 128);

    // Deparser and Digests
    check_all("PZL_EMIT_ENTRIES", hdr("PZL_EMIT_ENTRIES"), EMIT_ENTRIES, 128);
    for (int e = 0; e < EMIT_ENTRIES; e++) begin
      check_all($sformatf("PZL_EMIT(%0d)", e), hdr_call("PZL_EMIT", e), DREG_EMIT + 4 * e, 4 * e);
    end
    check_spec("PZL_EMIT(127), last emit entry", hdr_call("PZL_EMIT", 127), 'h1FC);
    check_field("PZL_EMIT_WORD enable field", hdr_call("PZL_EMIT_WORD", ALL, 0, 0), $bits(
                emit_entry.enable), 'h8000_0000);
    check_field("PZL_EMIT_WORD cond field", hdr_call("PZL_EMIT_WORD", 0, ALL, 0), $bits(
                emit_entry.cond), 'h0000_FF00);
    check_field("PZL_EMIT_WORD cont field", hdr_call("PZL_EMIT_WORD", 0, 0, ALL), $bits(
                emit_entry.cont), 'h0000_00FF);
    check_all("PZL_DIGEST_TYPES", hdr("PZL_DIGEST_TYPES"), DIGEST_TYPES, 8);
    check_all("PZL_DIGEST_FIELDS", hdr("PZL_DIGEST_FIELDS"), DIGEST_FIELDS, 16);
    for (int t = 0; t < DIGEST_TYPES; t++) begin
      for (int i = 0; i < DIGEST_FIELDS; i++) begin
        check_all($sformatf("PZL_DIGEST_FIELD(%0d, %0d)", t, i), hdr_call("PZL_DIGEST_FIELD", t, i),
                  GREG_FIELD + 4 * (DIGEST_FIELDS * t + i), 'h040 * t + 4 * i);
      end
    end
    check_all("PZL_DIGEST_RATE", hdr("PZL_DIGEST_RATE"), GREG_RATE, 'h200);
    check_all("PZL_DIGEST_BURST", hdr("PZL_DIGEST_BURST"), GREG_BURST, 'h204);
    check_all("PZL_DIGEST_SENT", hdr("PZL_DIGEST_SENT"), GREG_SENT, 'h208);
    check_all("PZL_DIGEST_DROP_TOKEN", hdr("PZL_DIGEST_DROP_TOKEN"), GREG_DROP_TOKEN, 'h20C);
    check_all("PZL_DIGEST_DROP_FULL", hdr("PZL_DIGEST_DROP_FULL"), GREG_DROP_FULL, 'h210);
    check_field("PZL_DIGEST_FIELD_WORD enable field", hdr_call("PZL_DIGEST_FIELD_WORD", ALL, 0),
                $bits(digest_field.enable), 'h8000_0000);
    check_field("PZL_DIGEST_FIELD_WORD cont field", hdr_call("PZL_DIGEST_FIELD_WORD", 0, ALL),
                $bits(digest_field.cont), 'h0000_00FF);
    check_all("PZL_DIGEST_RECORD_UNITS", hdr("PZL_DIGEST_RECORD_UNITS"), TOKEN_ONE, 65536);
    // the packages give RATE and BURST neither a width nor a reset value
    check_spec("PZL_DIGEST_RATE_MASK", hdr("PZL_DIGEST_RATE_MASK"), 'hFF_FFFF);
    check_spec("PZL_DIGEST_BURST_MASK", hdr("PZL_DIGEST_BURST_MASK"), 'hFFFF);
    check_spec("PZL_DIGEST_RATE_RESET", hdr("PZL_DIGEST_RATE_RESET"), 65536);
    check_spec("PZL_DIGEST_BURST_RESET", hdr("PZL_DIGEST_BURST_RESET"), 16);

    // Match-action stages, Actions
    check_all("PZL_VOP_NOP", hdr("PZL_VOP_NOP"), VOP_NOP, 0);
    check_all("PZL_VOP_SET", hdr("PZL_VOP_SET"), VOP_SET, 1);
    check_all("PZL_VOP_COPY", hdr("PZL_VOP_COPY"), VOP_COPY, 2);
    check_all("PZL_VOP_ADD", hdr("PZL_VOP_ADD"), VOP_ADD, 3);
    check_all("PZL_VOP_SUB", hdr("PZL_VOP_SUB"), VOP_SUB, 4);
    check_all("PZL_VOP_SADD", hdr("PZL_VOP_SADD"), VOP_SADD, 5);
    check_all("PZL_VOP_MIN", hdr("PZL_VOP_MIN"), VOP_MIN, 6);
    check_all("PZL_VOP_MAX", hdr("PZL_VOP_MAX"), VOP_MAX, 7);
    check_all("PZL_VOP_AND", hdr("PZL_VOP_AND"), VOP_AND, 8);
    check_all("PZL_VOP_OR", hdr("PZL_VOP_OR"), VOP_OR, 9);
    check_all("PZL_VOP_XOR", hdr("PZL_VOP_XOR"), VOP_XOR, 10);
    check_all("PZL_VOP_NOT", hdr("PZL_VOP_NOT"), VOP_NOT, 11);
    check_all("PZL_VOP_SHL", hdr("PZL_VOP_SHL"), VOP_SHL, 12);
    check_all("PZL_VOP_SHR", hdr("PZL_VOP_SHR"), VOP_SHR, 13);
    check_all("PZL_VOP_DEPOSIT", hdr("PZL_VOP_DEPOSIT"), VOP_DEPOSIT, 14);
    check_all("PZL_VOP_INVALID", hdr("PZL_VOP_INVALID"), VOP_INVALID, 15);

    // Interface specification, Actions: the slot table gives the b_src codes
    check_all("PZL_BSRC_ACTION_DATA", hdr("PZL_BSRC_ACTION_DATA"), BSRC_ACTION_DATA, 0);
    check_all("PZL_BSRC_IMM", hdr("PZL_BSRC_IMM"), BSRC_IMM, 1);
    check_all("PZL_BSRC_OWN", hdr("PZL_BSRC_OWN"), BSRC_OWN, 2);
    check_all("PZL_BSRC_ZERO", hdr("PZL_BSRC_ZERO"), BSRC_ZERO, 3);

    // Interface specification, Actions: the slot table gives every field's bits
    check_package_spec("VLIW slot width", $bits(vliw_slot_t), 40);
    check_package_spec("VLIW slot width constant", VLIW_SLOT_W, 40);
    vliw_slot = '0;
    vliw_slot.op = vliw_op_e'('1);
    check_all("pzl_vliw_slot op field", hdr_call("pzl_vliw_slot", ALL), 40'(vliw_slot), 'hF);
    vliw_slot = '0;
    vliw_slot.pred_en = '1;
    check_all("pzl_vliw_slot pred_en field", hdr_call("pzl_vliw_slot", 0, ALL), 40'(vliw_slot),
              40'h10);
    vliw_slot = '0;
    vliw_slot.pred_inv = '1;
    check_all("pzl_vliw_slot pred_inv field", hdr_call("pzl_vliw_slot", 0, 0, ALL), 40'(vliw_slot),
              40'h20);
    vliw_slot = '0;
    vliw_slot.pred_idx = '1;
    check_all("pzl_vliw_slot pred_idx field", hdr_call("pzl_vliw_slot", 0, 0, 0, ALL),
              40'(vliw_slot), 40'hC0);
    vliw_slot = '0;
    vliw_slot.b_src = b_src_e'('1);
    check_all("pzl_vliw_slot b_src field", hdr_call("pzl_vliw_slot", 0, 0, 0, 0, ALL),
              40'(vliw_slot), 40'h300);
    vliw_slot = '0;
    vliw_slot.a_sel = '1;
    check_all("pzl_vliw_slot a_sel field", hdr_call("pzl_vliw_slot", 0, 0, 0, 0, 0, ALL),
              40'(vliw_slot), 40'h1_FC00);
    vliw_slot = '0;
    vliw_slot.b_field = '1;
    check_all("pzl_vliw_slot b_field field", hdr_call("pzl_vliw_slot", 0, 0, 0, 0, 0, 0, ALL),
              40'(vliw_slot), 40'h3E_0000);
    vliw_slot = '0;
    vliw_slot.imm = '1;
    check_all("pzl_vliw_slot imm field", hdr_call("pzl_vliw_slot", 0, 0, 0, 0, 0, 0, 0, ALL),
              40'(vliw_slot), 40'h3F_FFC0_0000);
    vliw_slot = '1;
    vliw_slot.reserved = '0;
    check_all("pzl_vliw_slot all fields", hdr_call(
              "pzl_vliw_slot", ALL, ALL, ALL, ALL, ALL, ALL, ALL, ALL), 40'(vliw_slot),
              40'h3F_FFFF_FFFF);
    check_spec("pzl_vliw_slot a_sel reaches the largest group", $countones(
               hdr_call("pzl_vliw_slot", 0, 0, 0, 0, 0, ALL)) >= $clog2(96), 1);

    // Packet header vector: container selects and PHV bytes
    check_package_spec("B containers", NUM_B, 64);
    check_package_spec("H containers", NUM_H, 96);
    check_package_spec("W containers", NUM_W, 64);
    check_all("PZL_CONT_B(0)", hdr_call("PZL_CONT_B", 0), B_BASE, 0);
    check_all("PZL_CONT_B(63)", hdr_call("PZL_CONT_B", 63), B_BASE + 63, 63);
    check_all("PZL_CONT_H(0)", hdr_call("PZL_CONT_H", 0), H_BASE, 64);
    check_all("PZL_CONT_H(95)", hdr_call("PZL_CONT_H", 95), H_BASE + 95, 159);
    check_all("PZL_CONT_W(0)", hdr_call("PZL_CONT_W", 0), W_BASE, 160);
    check_all("PZL_CONT_W(63)", hdr_call("PZL_CONT_W", 63), W_BASE + 63, 223);
    check_package_spec("container select width", CONT_IDX_W, 8);
    check_package_spec("PHV byte of B63", cont_byte_base(cont_idx_t'(B_BASE + 63)), 63);
    check_package_spec("PHV low byte of H0", cont_byte_base(cont_idx_t'(H_BASE)), 64);
    check_package_spec("PHV low byte of H95", cont_byte_base(cont_idx_t'(H_BASE + 95)),
                       64 + 2 * 95);
    check_package_spec("PHV low byte of W0", cont_byte_base(cont_idx_t'(W_BASE)), 256);
    check_package_spec("PHV low byte of W63", cont_byte_base(cont_idx_t'(W_BASE + 63)),
                       256 + 4 * 63);
    check_package_spec("timestamp low container W63", C_TS_LO, 160 + 63);
    check_package_spec("timestamp high container H95", C_TS_HI, 64 + 95);
    check_package_spec("meter time low container W62", C_MTIME_LO, 160 + 62);
    check_package_spec("meter time high container H94", C_MTIME_HI, 64 + 94);
    check_package_spec("ingress port container H93", C_IN_PORT, 64 + 93);
    check_package_spec("packet length container H92", C_PKT_LEN, 64 + 92);
    check_package_spec("byte count container H91", C_BYTE_COUNT, 64 + 91);
    check_package_spec("parser error container H90", C_PARSE_ERR, 64 + 90);
    check_package_spec("payload offset container H89", C_PAYLOAD_OFF, 64 + 89);
    check_package_spec("egress port container H88", C_EGRESS_PORT, 64 + 88);
    check_package_spec("mirror container H87", C_MIRROR, 64 + 87);
    check_package_spec("multicast container H86", C_MCAST, 64 + 86);
    check_package_spec("queue container B63", C_QUEUE, 63);
    check_package_spec("flags container B62", C_FLAGS, 62);
    check_package_spec("color container B61", C_COLOR, 61);
    check_package_spec("digest type container B60", C_DIGEST_TYPE, 60);

    // egress admission
    check_package_spec("ingress arrival time low container W61", C_ARRIVAL_LO, 160 + 61);
    check_package_spec("ingress arrival time high container H85", C_ARRIVAL_HI, 64 + 85);
    check_package_spec("enqueue time low container W60", C_ENQ_TS_LO, 160 + 60);
    check_package_spec("enqueue time high container H84", C_ENQ_TS_HI, 64 + 84);
    check_package_spec("enqueue depth container H83", C_ENQ_DEPTH, 64 + 83);
    check_package_spec("dequeue depth container H82", C_DEQ_DEPTH, 64 + 82);
    check_package_spec("replication id container H81", C_RID, 64 + 81);
    check_package_spec("kind of copy container B59", C_COPY, 59);
    check_package_spec("ingress parse error container B58", C_IN_PARSE_ERR, 58);
    check_package_spec("first user metadata container W48", W_BASE + USER_META_FIRST_W, 160 + 48);
    check_package_spec("i_hdr_queue width", QUEUE_W, 8);
    check_package_spec("i_hdr_rid width", RID_W, 16);
    check_package_spec("queue depth width", QDEPTH_W, 16);
    check_package_spec("i_hdr_copy width", $bits(copy_kind_e), 2);
    check_package_spec("original copy code", COPY_ORIGINAL, 0);
    check_package_spec("multicast copy code", COPY_MCAST, 1);
    check_package_spec("mirror copy code", COPY_MIRROR, 2);
    check_package_spec("egress ingress word width", $bits(tm_meta_t), 512);

    // every header definition exported and every export read
    unused_count = 0;
    for (int i = 0; i < pzl_layout_exported(); i++) begin
      unused = pzl_layout_unused(i);
      if (unused != "") begin
        unused_count++;
        $error("%s: exported from the header but never compared", unused);
      end
    end
    $display("layout: %0d header definitions, %0d exported, %0d items compared, %0d mismatches",
             header_definitions, pzl_layout_exported(), compared, mismatches);
    if (header_definitions != HEADER_DEFINITIONS) begin
      $error("header defines %0d names, the bench expects %0d", header_definitions,
             HEADER_DEFINITIONS);
    end
    if (pzl_layout_exported() != HEADER_DEFINITIONS) begin
      $error("%0d names exported, the header defines %0d", pzl_layout_exported(),
             HEADER_DEFINITIONS);
    end
    if (compared < MIN_ITEMS)
      $error("only %0d items compared, at least %0d expected", compared, MIN_ITEMS);

    if (mismatches != 0 || unused_count != 0 || header_definitions != HEADER_DEFINITIONS ||
        pzl_layout_exported() != HEADER_DEFINITIONS || compared < MIN_ITEMS) begin
      $display("FAIL");
      $error("layout bench failed");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
