localparam int unsigned DH_PACKETS = 2000;
localparam int unsigned DH_SCRATCH = H_BASE + 40;
localparam int unsigned DH_SRC_MAC_LOW = H_BASE + 5;
localparam int unsigned DH_LATE_STAGE = 5;
localparam logic [15:0] DH_MAC_MASK = 16'hE000;

// digest packets by the source of the upper bits of h93
longint dh_parser_only = 0;
longint dh_action_only = 0;
longint dh_both = 0;
longint dh_neither = 0;

// last beats, whose bytes above tkeep must be zero
bit dh_watch = 1'b0;
longint dh_last_beats = 0;
longint dh_bad_tails = 0;

always @(posedge tb.clk) begin
  if (dh_watch && tb.rst_n && tb.axis_tvalid && tb.axis_tready && tb.axis_tlast) begin
    dh_last_beats++;
    for (int k = 0; k < AXIS_KEEP_W; k++) begin
      if (!tb.axis_tkeep[k] && tb.axis_tdata[8*k+:8] != 8'h00) begin
        dh_bad_tails++;
        if (dh_bad_tails <= 5)
          $error(
              "test: last beat byte %0d is %02h above tkeep %h",
              k,
              tb.axis_tdata[8*k+:8],
              tb.axis_tkeep
          );
        break;
      end
    end
  end
end

// The udp entry of the l2l3 parser also copies the source port into h93.
task automatic dh_parser();
  /*verilator no_inline_task*/
  parser_entry_t e;
  u_prog.load_parser();
  e = u_prog.pentry(u_prog.TEST_ST_UDP, 32'h0, 32'h0, u_prog.TEST_ST_ETH, 8, 0, 1'b1);
  e.extract[0] = u_prog.ext(u_prog.TEST_C_SPORT, 0);
  e.extract[1] = u_prog.ext(u_prog.TEST_C_DPORT, 2);
  e.extract[2] = u_prog.ext(u_prog.TEST_C_UDP_LEN, 4);
  e.extract[3] = u_prog.ext(u_prog.TEST_C_UDP_CSUM, 6);
  e.extract[4] = u_prog.ext(C_IN_PORT, 0);
  tb.u_drv.parser_write(8, e);
endtask

// stage 0 masks the source MAC and sets the digest type from the ttl, the late stage
// ors the masked bits into h93, and the stages between are disabled
task automatic dh_stages();
  /*verilator no_inline_task*/
  vliw_slot_t slots[NUM_CONT];

  u_prog.stage_common(0, MATCH_KEYLESS, 0, 0, 0, DH_LATE_STAGE, DH_LATE_STAGE, 11'h7FF);
  u_prog.clear_slots(slots);
  slots[DH_SCRATCH] = vslot(VOP_AND, BSRC_IMM, DH_MAC_MASK, 7'(DH_SRC_MAC_LOW - H_BASE));
  slots[C_DIGEST_TYPE] = vslot(VOP_AND, BSRC_IMM, 16'd3, 7'(u_prog.TEST_C_TTL - B_BASE));
  u_prog.instr_later(0, 0, slots);

  u_prog.stage_common(DH_LATE_STAGE, MATCH_KEYLESS, 0, 1, 0, TABLE_END, TABLE_END, 11'h7FF);
  u_prog.clear_slots(slots);
  slots[C_IN_PORT] = vslot(VOP_OR, BSRC_OWN, 0, 7'(DH_SCRATCH - H_BASE));
  u_prog.instr_later(DH_LATE_STAGE, 1, slots);
endtask

task automatic dh_deparser_digest();
  /*verilator no_inline_task*/
  int unsigned list0[$];
  int unsigned list1[$];
  u_prog.load_deparser();
  tb.u_drv.wr(DEPARSER_BASE + 20'(DREG_EMIT) + 20'(4 * 21), {
              1'b1, 15'd0, 8'(C_IN_PORT), 8'(C_IN_PORT)});
  tb.u_drv.wr(DEPARSER_BASE + 20'(DREG_EMIT) + 20'(4 * 22), {
              1'b1, 15'd0, 8'(DH_SCRATCH), 8'(DH_SCRATCH)});

  // type 1 and 2 carry h93 as a field too, type 3 is the head alone
  list0 = '{u_prog.TEST_C_DPORT, C_IN_PORT};
  list1 = '{u_prog.TEST_C_SRC_IP, C_IN_PORT, u_prog.TEST_C_TTL};
  foreach (list0[i])
    tb.u_drv.wr(DIGEST_BASE + 20'(GREG_FIELD) + 20'(4 * i), {1'b1, 23'd0, 8'(list0[i])});
  foreach (list1[i])
    tb.u_drv.wr(DIGEST_BASE + 20'(GREG_FIELD) + 20'h40 + 20'(4 * i), {1'b1, 23'd0, 8'(list1[i])});
  tb.u_drv.wr(DIGEST_BASE + 20'(GREG_FIELD) + 20'h80, {1'b0, 23'd0, 8'(C_IN_PORT)});

  // the largest rate, so that no record finds the bucket empty
  tb.u_drv.wr(DIGEST_BASE + 20'(GREG_RATE), 32'h00FF_FFFF);
  tb.u_drv.wr(DIGEST_BASE + 20'(GREG_BURST), 32'd16);
endtask

// ipv4 udp and tcp and a few non-ip packets, with the upper bits of the source port
// and of the masked MAC bits each clear in about a third of the packets
function automatic hdr_in_t dh_packet();
  pkt_desc_t d;
  hdr_in_t h;
  bit parser_high;
  bit action_high;
  d = u_prog.base_desc();
  if ($urandom_range(99, 0) < 10) d.ethertype = 16'h88CC;
  d.sport   = ($urandom_range(99, 0) < 35) ? 16'($urandom_range(511, 0)) : 16'($urandom);
  d.src_mac = {16'h0600, 32'($urandom)};
  if ($urandom_range(99, 0) < 35) d.src_mac[15:13] = 3'd0;
  h = u_prog.packet(d);
  h.port = 9'($urandom);

  if (d.ethertype == 16'h0800 && d.ttl[1:0] != 2'd0) begin
    parser_high = d.proto == 8'd17 && d.sport[15:9] != 0;
    action_high = (d.src_mac[15:0] & DH_MAC_MASK) != 0;
    if (parser_high && action_high) dh_both++;
    else if (parser_high) dh_parser_only++;
    else if (action_high) dh_action_only++;
    else dh_neither++;
  end
  return h;
endfunction

task automatic test_digest_head();
  /*verilator no_inline_task*/
  longint wide_heads;
  logic [31:0] value;
  start(256, 100, 4, 60, 100);
  dh_parser();
  dh_stages();
  dh_deparser_digest();
  u_prog.load_instructions();
  tb.u_drv.flip(12'hFFF);
  tb.u_drv.wait_cmd_idle();
  tb.u_drv.wait_idle();
  tb.u_drv.set_ctrl(1'b0, 1'b0, 4'd0);
  tb.u_drv.set_ctrl(1'b1, 1'b0, 4'd0);
  expect_that(tb.u_sb.model.program_latency() == LATENCY_SHALLOW, $sformatf(
              "model latency %0d, %0d expected", tb.u_sb.model.program_latency(), LATENCY_SHALLOW));
  tb.u_sb.new_program(LATENCY_SHALLOW);
  dh_watch = 1'b1;

  for (int i = 0; i < DH_PACKETS; i++) send(dh_packet());
  drain();
  check_counters();

  // every expected record arrives and matches, none dropped or skipped
  wide_heads = dh_parser_only + dh_action_only + dh_both;
  $display(
      "test: digest packets: h93 high from the parser %0d, the action %0d, both %0d, neither %0d",
      dh_parser_only, dh_action_only, dh_both, dh_neither);
  expect_that(dh_parser_only >= 100 && dh_action_only >= 100 && dh_both >= 100 && dh_neither >= 100,
              "too few digest packets in one of the four groups");
  dd_wait_records(wide_heads + dh_neither);
  expect_that(
      tb.u_sb.dig_expected == wide_heads + dh_neither, $sformatf(
      "model made %0d records, the stimulus %0d", tb.u_sb.dig_expected, wide_heads + dh_neither));
  expect_that(tb.u_sb.dig_skipped == 0 && tb.u_sb.dig_mismatches == 0, $sformatf(
              "%0d records skipped, %0d unmatched", tb.u_sb.dig_skipped, tb.u_sb.dig_mismatches));
  expect_that(
      tb.u_sb.dig_head_high == wide_heads, $sformatf(
      "%0d matched records with h93 bits 15:9 set, %0d expected", tb.u_sb.dig_head_high, wide_heads
      ));
  expect_that(dh_last_beats == tb.u_sb.dig_seen && dh_bad_tails == 0, $sformatf(
              "%0d last beats for %0d records, %0d with bytes above tkeep not zero",
              dh_last_beats,
              tb.u_sb.dig_seen,
              dh_bad_tails
              ));
  tb.u_drv.rd(GLOBAL_BASE + 20'(REG_ERR_STATUS), value);
  expect_that(!value[ERR_DIGEST_DROP_BIT], "a digest record was dropped");
  $display("test: %0d digest records compared, %0d with h93 bits 15:9 set", tb.u_sb.dig_seen,
           tb.u_sb.dig_head_high);
  finish(DH_PACKETS);
endtask

task automatic dispatch_digest_head(input string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "digest_head": test_digest_head();
    default: found = 1'b0;
  endcase
endtask
