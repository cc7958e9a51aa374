module pzl_test
  import pzl_pkg::*;
  import pzl_phv_pkg::*;
  import pzl_cfg_pkg::*;
  import pzl_model_pkg::*;
  import pzl_tb_pkg::*;
();

  `include "pzl_test_common.svh"

  // L2/L3 program with its selector tables, random gaps, credits and tready, then the
  // resilience phase at full rate
  task automatic test_l2l3();
    /*verilator no_inline_task*/
    int unsigned packets = length_arg("packets", 3000);
    start(256, 70, 40, 30, 60);
    u_prog.load_l2l3(1'b0, 16384, 4, 11'h7FF, u_prog.NUM_IPS, 1'b1);
    tb.u_sb.new_program(LATENCY_SHALLOW);
    send_n(packets);
    // a slow digest sink for a while, so that the record FIFO fills
    wait (tb.u_src.accepted >= packets / 3);
    tb.u_sink.ready_pct = 2;
    wait (tb.u_src.accepted >= packets / 3 + 600);
    tb.u_sink.ready_pct = 60;
    drain();
    check_counters();
    expect_that(err_seen[0] > 1000 && err_seen[1] > 0, "clean parses and TCAM misses expected");
    sel_resilience();
    check_counters();
    finish(packets);
  endtask

  // deep parse: up to 13 tags, the last depth exceeding 16 transitions
  task automatic test_deep_parse();
    /*verilator no_inline_task*/
    int unsigned packets = length_arg("packets", 2000);
    start(256, 100, 4, 0, 100);
    u_prog.load_l2l3(1'b1);
    tb.u_sb.new_program(LATENCY_DEEP);
    for (int i = 0; i < packets; i++) begin
      pkt_desc_t d;
      d = u_prog.base_desc();
      d.proto = 8'd17;
      d.vlans = $urandom_range(13, 0);
      send(u_prog.packet(d));
    end
    drain();
    expect_that(err_seen[0] > 1000 && err_seen[3] > 0, "deep parses and DEPTH errors expected");
    finish(packets);
  endtask

  // packets cut inside an extracted field
  task automatic test_short();
    /*verilator no_inline_task*/
    start();
    u_prog.load_l2l3(1'b0);
    tb.u_sb.new_program(LATENCY_SHALLOW);
    for (int bc = 1; bc <= 60; bc++) begin
      for (int v = 0; v < 3; v++) begin
        pkt_desc_t d;
        hdr_in_t   h;
        d = u_prog.base_desc();
        d.proto = 8'd17;
        d.vlans = v;
        h = u_prog.packet(d);
        h.byte_count = 9'(bc);
        for (int i = bc; i < HDR_BYTES; i++) h.data[8*i+:8] = 8'hEE;
        send(h);
      end
    end
    drain();
    expect_that(err_seen[2] > 50, "SHORT errors expected");
    finish(180);
  endtask

  // TCAM miss, DEPTH in shallow mode, SHORT
  task automatic test_parse_errors();
    /*verilator no_inline_task*/
    start(256, 100, 4, 10, 100);
    u_prog.load_l2l3(1'b0);
    tb.u_sb.new_program(LATENCY_SHALLOW);
    for (int i = 0; i < 600; i++) begin
      pkt_desc_t d;
      hdr_in_t   h;
      d = u_prog.base_desc();
      case (i % 4)
        0: d.ethertype = 16'h86DD;
        1: d.vlans = $urandom_range(7, 4);
        2: d.ethertype = 16'($urandom);
        default: d.vlans = $urandom_range(2, 0);
      endcase
      h = u_prog.packet(d);
      if (i % 8 == 7) h.byte_count = 9'($urandom_range(40, 10));
      send(h);
    end
    drain();
    expect_that(err_seen[1] > 100 && err_seen[2] > 10 && err_seen[3] > 50,
                "TCAM_MISS, SHORT and DEPTH expected");
    finish(600);
  endtask

  // byte count 0, above 256, above the packet length
  task automatic test_hdr_violation();
    /*verilator no_inline_task*/
    logic [31:0] value;
    start(256, 100, 4, 20, 100);
    u_prog.load_l2l3(1'b0);
    tb.u_sb.new_program(LATENCY_SHALLOW);
    tb.u_drv.wr(GLOBAL_BASE + 20'(REG_IRQ_EN), 32'h3F);
    tb.u_drv.rd_expect(GLOBAL_BASE + 20'(REG_ERR_STATUS), 32'h0);
    expect_that(tb.irq == 1'b0, "o_irq before any error");
    send_n(50);
    drain();
    tb.u_drv.rd_expect(GLOBAL_BASE + 20'(REG_ERR_STATUS), 32'h0);
    for (int i = 0; i < 300; i++) begin
      hdr_in_t h;
      h = u_prog.mixed_packet();
      case (i % 5)
        0: h.byte_count = 9'd0;
        1: h.byte_count = 9'($urandom_range(511, 257));
        2: begin
          h.pkt_len = 14'($urandom_range(60, 1));
          h.byte_count = 9'(h.pkt_len + 1 + $urandom_range(100, 0));
        end
        default: ;
      endcase
      send(h);
    end
    drain();
    tb.u_drv.rd(GLOBAL_BASE + 20'(REG_ERR_STATUS), value);
    expect_that(value[ERR_BAD_HDR_BIT], "ERR_STATUS.bad_hdr not set");
    expect_that(tb.irq == 1'b1, "o_irq low with bad_hdr enabled");
    tb.u_drv.wr(GLOBAL_BASE + 20'(REG_ERR_STATUS), 32'(1) << ERR_BAD_HDR_BIT);
    tb.u_drv.rd(GLOBAL_BASE + 20'(REG_ERR_STATUS), value);
    expect_that(!value[ERR_BAD_HDR_BIT], "ERR_STATUS.bad_hdr not cleared");
    repeat (2) @(posedge tb.clk);
    expect_that(tb.irq == (value[5:0] != 0), "o_irq does not follow ERR_STATUS");
    expect_that(err_seen[4] == 180, $sformatf("BAD_HDR on %0d packets, 180 sent", err_seen[4]));
    finish(350);
  endtask

  // credits withheld, then returned a few at a time
  task automatic test_tm_backpressure();
    /*verilator no_inline_task*/
    logic [31:0] value;
    longint accepted_before;
    start(256, 100, 4, 0, 100, 1'b0);
    u_prog.load_l2l3(1'b0);
    tb.u_sb.new_program(LATENCY_SHALLOW);
    tb.u_drv.rd_expect(GLOBAL_BASE + 20'(REG_CREDITS), 32'd0);
    expect_that(tb.hdr_ready == 1'b0, "o_hdr_ready high with no credit");

    // eight credits only
    tb.u_tm.set_places(8);
    tb.u_tm.grant_enable = 1'b1;
    tb.u_tm.hold_min = 3000;
    tb.u_tm.hold_max = 3000;
    repeat (20) @(posedge tb.clk);
    tb.u_drv.rd_expect(GLOBAL_BASE + 20'(REG_CREDITS), 32'd8);
    send_n(400);
    repeat (1000) @(posedge tb.clk);
    expect_that(tb.u_src.accepted == 8, $sformatf(
                "%0d headers accepted on 8 credits", tb.u_src.accepted));
    tb.u_drv.rd_expect(GLOBAL_BASE + 20'(REG_CREDITS), 32'd0);
    expect_that(tb.u_tm.received == 8, "eight packets out");

    // a trickle of credits
    accepted_before = tb.u_src.accepted;
    tb.u_tm.set_places(64);
    tb.u_tm.credit_pct = 10;
    tb.u_tm.hold_min   = 0;
    tb.u_tm.hold_max   = 200;
    drain();
    expect_that(tb.u_tm.over_credit == 0, "packets beyond credits");
    repeat (300) @(posedge tb.clk);
    tb.u_drv.rd(GLOBAL_BASE + 20'(REG_CREDITS), value);
    expect_that(longint'(value) == tb.u_tm.outstanding(), $sformatf(
                "CREDITS %0d, TM outstanding %0d", value, tb.u_tm.outstanding()));
    finish(400);
  endtask

  // exact writes, moves and removals while packets look the keys up
  task automatic test_table_update();
    /*verilator no_inline_task*/
    int unsigned removals = 0;
    start(256, 90, 20, 10, 100);
    // four rows per way in stage 1, so that inserts collide and keys move
    u_prog.load_l2l3(1'b0, 65536, 16, 11'h003, 8);
    tb.u_sb.new_program(LATENCY_SHALLOW);
    tb.u_axil.max_delay = 2;
    tb.u_axil.ready_pct = 80;
    fork
      send_n(4000);
      begin
        for (int i = 8; i < u_prog.NUM_IPS; i++) begin
          exact_entry_t e;
          bit           placed;
          e = '0;
          e.key = u_prog.ip_key(u_prog.ips[i]);
          e.action = 5'd1;
          e.ad_addr = 12'(100 + i);
          e.res_idx = 14'(i);
          tb.u_drv.exact_insert(1, e, placed);
          if (!placed) begin
            // free a place in the new key's own way 0 row, then insert again
            int unsigned row;
            row = tb.u_drv.candidate_row(1, e.key, 0);
            tb.u_drv.exact_place(1, 0, row, 0, '0);
            removals++;
            tb.u_drv.exact_insert(1, e, placed);
          end
          expect_that(placed, "key not placed after a removal");
          begin
            bit moved;
            tb.u_drv.exact_move(1, u_prog.ip_key(u_prog.ips[$urandom_range(i, 0)]), moved);
          end
          repeat ($urandom_range(200, 20)) @(posedge tb.clk);
        end
      end
    join
    drain();
    $display("test: %0d removals under traffic", removals);
    expect_that(tb.u_drv.moves > 0, "no cuckoo move happened");
    finish(4000);
  endtask

  // a read of every kind of entry and register
  task automatic test_reads();
    /*verilator no_inline_task*/
    logic [CTRL_DATA_BITS-1:0] data;
    exact_entry_t e;
    vliw_slot_t slots[NUM_CONT];
    start(256, 100, 4, 50, 100);
    u_prog.load_l2l3(1'b0);
    tb.u_sb.new_program(LATENCY_SHALLOW);
    tb.u_axil.max_delay = 3;
    tb.u_axil.ready_pct = 60;
    fork
      send_n(1500);
      begin
        // tables
        for (int w = 0; w < 2; w++) begin
          int way, row, entry;
          tb.u_drv.exact_find(0, u_prog.mac_key(u_prog.macs[w]), way, row, entry);
          expect_that(way >= 0, "a stage 0 key is not resident");
          if (way == 2) tb.u_drv.table_read(0, TBL_STASH, 16'(row), 5, 1'b0, data);
          else if (way >= 0)
            tb.u_drv.table_read(0, TBL_EXACT, 16'((way << 11) | row), 10, 1'b0, data);
        end
        e = '0;
        e.valid = 1'b1;
        e.key = 128'h1234_5678;
        e.action = 5'd2;
        for (int b = 0; b < 2; b++) begin
          tb.u_drv.stash_write(5, b, 3, e);
          tb.u_drv.table_read(5, TBL_STASH, 16'(b * 4 + 3), 5, 1'b0, data);
        end
        tb.u_drv.table_read(1, TBL_ACTION_DATA, 16'd105, 8, 1'b0, data);
        tb.u_drv.table_read(1, TBL_INSTR, 16'(1 * 16 + 0), 20, 1'b0, data);
        tb.u_drv.table_read(11, TBL_INSTR, 16'(13 * 16 + 13), 20, 1'b0, data);
        // read-and-clear of an unused row, then read back
        tb.u_drv.exact_row_write(6, 1, 77, e, '0);
        tb.u_drv.table_read(6, TBL_EXACT, 16'((1 << 11) | 77), 10, 1'b1, data);
        tb.u_drv.table_read(6, TBL_EXACT, 16'((1 << 11) | 77), 10, 1'b0, data);
        tb.u_drv.ad_write(6, 4095, {8{32'hC0DE_0000}});
        tb.u_drv.table_read(6, TBL_ACTION_DATA, 16'd4095, 8, 1'b1, data);
        tb.u_drv.table_read(6, TBL_ACTION_DATA, 16'd4095, 8, 1'b0, data);
        // tables not built and addresses past the end answer unclaimed
        tb.u_drv.table_read(3, TBL_TCAM, 16'd5, 5, 1'b0, data);
        tb.u_drv.table_read(3, TBL_COUNTER, 16'd5, 4, 1'b0, data);
        tb.u_drv.table_read(3, TBL_ACTION_DATA, 16'd4096, 8, 1'b0, data);
        tb.u_drv.table_read(3, TBL_STASH, 16'd8, 5, 1'b0, data);

        // registers
        tb.u_drv.rd_expect(GLOBAL_BASE + 20'(REG_ID), ID_VALUE);
        tb.u_drv.rd_model(GLOBAL_BASE + 20'(REG_CTRL));
        tb.u_drv.rd_model(GLOBAL_BASE + 20'(REG_IRQ_EN));
        tb.u_drv.rd_model(PARSER_BASE + 20'(PREG_CFG));
        tb.u_drv.parser_load(6);
        for (int i = 0; i < PARSER_ENTRY_WORDS; i++)
        tb.u_drv.rd_model(PARSER_BASE + 20'(PREG_STAGING) + 20'(4 * i));
        for (int s = 0; s < NUM_STAGES; s += 3) begin
          for (int off = 0; off <= SREG_TERN_RANGE; off += 4)
          tb.u_drv.rd_model(tb.u_drv.stage_addr(s, 12'(off)));
          tb.u_drv.rd_model(tb.u_drv.stage_addr(s, SREG_EXACT_KEY_SEL + 12'h4));
          tb.u_drv.rd_model(tb.u_drv.stage_addr(s, SREG_DEPENDENCY));
          tb.u_drv.rd_model(tb.u_drv.stage_addr(s, SREG_STATUS));
        end
        for (int i = 0; i < 24; i++) tb.u_drv.rd_model(DEPARSER_BASE + 20'(4 * i));
        for (int i = 0; i < 4; i++) begin
          tb.u_drv.rd_model(DIGEST_BASE + 20'(GREG_FIELD) + 20'(4 * i));
          tb.u_drv.rd_model(DIGEST_BASE + 20'(GREG_FIELD) + 20'h40 + 20'(4 * i));
        end
        tb.u_drv.rd_model(DIGEST_BASE + 20'(GREG_RATE));
        tb.u_drv.rd_model(DIGEST_BASE + 20'(GREG_BURST));

        // refused accesses
        tb.u_drv.rd_expect(GLOBAL_BASE + 20'h080, 32'h0, RESP_SLVERR);
        tb.u_drv.rd_expect(20'h30000 - 20'h800, 32'h0, RESP_SLVERR);
        tb.u_drv.wr_expect(GLOBAL_BASE + 20'(REG_ID), 32'h1, 4'hF, RESP_SLVERR);
        tb.u_drv.wr_expect(GLOBAL_BASE + 20'(REG_IRQ_EN), 32'h3F, 4'h3, RESP_SLVERR);
        tb.u_drv.rd_model(GLOBAL_BASE + 20'(REG_IRQ_EN));
        tb.u_drv.wr_expect(GLOBAL_BASE + 20'(REG_CMD), 32'h0000_0036, 4'hF, RESP_SLVERR);
        tb.u_drv.wr_expect(GLOBAL_BASE + 20'(REG_CMD), 32'h0000_0F01, 4'hF, RESP_SLVERR);
        begin
          logic [31:0] status;
          tb.u_drv.rd(GLOBAL_BASE + 20'(REG_ERR_STATUS), status);
          expect_that(status[ERR_BAD_CMD_BIT] && status[ERR_UNCLAIMED_BIT], $sformatf(
                      "ERR_STATUS %02h after bad and unclaimed commands", status));
        end
        // deep mode while traffic runs is refused
        tb.u_drv.wr_expect(GLOBAL_BASE + 20'(REG_CTRL), 32'h3, 4'hF, RESP_SLVERR);
        tb.u_drv.rd_model(GLOBAL_BASE + 20'(REG_CTRL));
      end
    join
    drain();
    finish(1500);
  endtask

  // reset in mid-traffic, then an access on every port in the first clock after it
  task automatic test_reset();
    /*verilator no_inline_task*/
    logic [31:0] data;
    logic [ 1:0] wresp;
    logic [ 1:0] rresp;
    start(256, 80, 30, 0, 70);
    u_prog.load_l2l3(1'b0);
    tb.u_sb.new_program(LATENCY_SHALLOW);
    send_n(2000);
    wait (tb.u_src.accepted >= 700);
    tb.u_drv.flip(12'h0F0, 1'b0);
    repeat ($urandom_range(30, 0)) @(posedge tb.clk);
    $display("test: reset at clock %0d, %0d accepted, %0d out", tb.cycle, tb.u_src.accepted,
             tb.u_tm.received_total);

    // reset, with a credit, a header, a write and a read waiting for the first clock after it
    tb.u_sink.ready_pct = 100;
    tb.block_reset(5, 1'b1);
    sent_since_reset = 0;
    fork
      tb.u_axil.write(GLOBAL_BASE + 20'(REG_IRQ_EN), 32'h0000_0015, 4'hF, wresp);
      tb.u_axil.read(GLOBAL_BASE + 20'(REG_ID), data, rresp);
    join
    expect_that(wresp == 2'b00, "write in the first clock after reset");
    expect_that(rresp == 2'b00 && data == ID_VALUE, $sformatf(
                "read in the first clock after reset: %08h resp %0d", data, rresp));
    tb.u_sb.model.reg_write(GLOBAL_BASE + 20'(REG_IRQ_EN), 32'h15);
    tb.u_drv.rd_expect(GLOBAL_BASE + 20'(REG_CMD_STATUS), 32'h0);
    tb.u_drv.wait_init();
    expect_that(tb.u_src.accepted_q.size() == 0, "header accepted before enable");
    tb.u_drv.rd(GLOBAL_BASE + 20'(REG_CREDITS), data);
    expect_that(longint'(data) == tb.u_tm.granted, $sformatf(
                "CREDITS %0d after reset, %0d granted since", data, tb.u_tm.granted));
    tb.u_drv.rd_model(GLOBAL_BASE + 20'(REG_IRQ_EN));
    tb.u_drv.wait_idle();
    tb.u_drv.rd_expect(GLOBAL_BASE + 20'(REG_STATUS), 32'h3);

    // the same program again, and the rest of the traffic
    tb.u_sink.ready_pct = 70;
    u_prog.load_l2l3(1'b0);
    tb.u_sb.new_program(LATENCY_SHALLOW);
    send_n(500);
    drain();
    check_counters();
    expect_that(tb.u_sb.resets == 2, "two resets seen");
    finish(500);
  endtask

  // a flip under traffic, with the shadow written right behind it
  task automatic test_flip();
    /*verilator no_inline_task*/
    start(256, 100, 10, 5, 100);
    u_prog.load_l2l3(1'b0);
    tb.u_sb.new_program(LATENCY_SHALLOW);
    fork
      send_n(3000);
      begin
        for (int round = 0; round < 6; round++) begin
          repeat ($urandom_range(300, 100)) @(posedge tb.clk);
          // new shadow of stages 3 and 4, then flip both
          tb.u_drv.stage_write(3, SREG_MISS_ACTION, 32'(5 + round % 2));
          tb.u_drv.stage_write(4, SREG_NEXT_TABLE, (round % 2 == 1) ? 32'h00 : 32'h55);
          tb.u_drv.flip(12'h018, 1'b0);
          // held until the flip completes, then reach the new shadow
          tb.u_drv.stage_write(3, SREG_MISS_ACTION, 32'(4));
          tb.u_drv.stage_write(4, SREG_NEXT_TABLE, 32'h55);
          tb.u_drv.rd_model(tb.u_drv.stage_addr(3, SREG_MISS_ACTION));
          tb.u_drv.rd_model(tb.u_drv.stage_addr(4, SREG_NEXT_TABLE));
          tb.u_drv.rd_model(tb.u_drv.stage_addr(3, SREG_STATUS));
        end
      end
    join
    drain();
    expect_that(tb.u_sb.flips == 7, $sformatf("%0d flips seen, 7 issued", tb.u_sb.flips));
    finish(3000);
  endtask

  // 20,000 back-to-back packets through 12 executing stages
  task automatic test_throughput();
    /*verilator no_inline_task*/
    longint accept_span;
    longint out_gaps;
    start(512, 100, 16, 0, 100);
    u_prog.load_l2l3(1'b0);
    tb.u_sb.new_program(LATENCY_SHALLOW);
    send_n(20000, 1);
    tb.u_src.clear_stats();
    tb.u_tm.clear_stats();
    tb.u_src.count_stalls = 1'b1;
    tb.u_tm.count_gaps = 1'b1;
    drain();
    tb.u_src.count_stalls = 1'b0;
    accept_span = tb.u_src.last_accept - tb.u_src.first_accept + 1;
    out_gaps = (tb.u_tm.last_out - tb.u_tm.first_out + 1) - tb.u_tm.out_count;
    $display("test: 20000 headers accepted over %0d clocks, %0d input stalls (%0.4f%%)",
             accept_span, tb.u_src.stall_clocks,
             100.0 * real'(tb.u_src.stall_clocks) / real'(accept_span));
    $display("test: TM outputs over %0d clocks, %0d bubbles (%0.4f%%)",
             tb.u_tm.last_out - tb.u_tm.first_out + 1, out_gaps,
             100.0 * real'(out_gaps) / real'(tb.u_tm.out_count));
    expect_that(tb.u_tm.out_count == 20000, "20000 outputs counted");
    expect_that(tb.u_src.stall_clocks == 0 && accept_span == 20000, "input bubbles");
    expect_that(out_gaps == 0, "output bubbles");
    finish(20000);
  endtask

  // worst program: deep parse, all stages, back-to-back and with gaps
  task automatic test_latency();
    /*verilator no_inline_task*/
    start(256, 100, 4, 0, 100);
    u_prog.load_l2l3(1'b1);
    tb.u_sb.new_program(LATENCY_DEEP);
    for (int i = 0; i < 1500; i++) begin
      pkt_desc_t d;
      d = u_prog.base_desc();
      d.vlans = $urandom_range(12, 0);
      send(u_prog.packet(d));
      if (i == 750) tb.u_src.gap_pct = 60;
    end
    drain();
    $display("test: deep program latency %0d..%0d clocks, limit 160", tb.u_sb.lat_min,
             tb.u_sb.lat_max);
    expect_that(tb.u_sb.lat_max <= 160 && tb.u_sb.lat_min == tb.u_sb.lat_max, "latency");
    finish(1500);
  endtask

  // the program library's L2/L3 program with the packet files of the cases folder
  task automatic test_cases();
    /*verilator no_inline_task*/
    pzl_programs_pkg::prog_t prog;
    pzl_programs_pkg::pzl_l2l3 tables;
    hdr_in_t headers[$];
    string files[$];
    int count;
    bit ok;
    start(256, 80, 20, 20, 80);
    tables = new();
    pzl_programs_pkg::l2l3_base_prog(prog);
    ok = tables.router_mac(prog, 48'h0000_5e00_0101);
    for (int i = 1; i <= 16; i++) ok &= tables.l2_host(prog, {40'h02_0000_0000, 8'(i)}, 9'(i));
    for (int i = 1; i <= 24; i++) begin
      ok &= tables.ipv4_host(
          prog,
          {
            24'hC0A800, 8'(i)
          },
          {
            40'h02_0000_0000, 8'(i % 16 + 1)
          },
          48'h0000_5e00_0101,
          9'(32 + i)
      );
    end
    for (int i = 1; i <= 24; i++) begin
      ok &= tables.ipv6_host(
          prog,
          {
            112'h2001_0db8_0000_0000_0000_0000_0000, 16'(i)
          },
          {
            40'h02_0000_0000, 8'(i % 16 + 1)
          },
          48'h0000_5e00_0101,
          9'(64 + i)
      );
    end
    expect_that(ok, "program library could not place every entry");
    tb.u_drv.run_program(prog);
    tb.u_drv.wait_cmd_idle();
    tb.u_drv.wait_idle();
    tb.u_drv.set_ctrl(1'b1, 1'b0, 4'd0);
    tb.u_sb.new_program(LATENCY_SHALLOW);
    files = '{
        "bad_headers",
        "ipv4_options_udp",
        "ipv4_tcp",
        "ipv6_tcp_udp",
        "mpls",
        "random_mix",
        "short",
        "vlan"
    };
    foreach (files[i]) begin
      headers.delete();
      count = pzl_hex_reader_pkg::read_headers({"dv/tests/cases/", files[i], ".hex"}, headers);
      expect_that(count > 0, $sformatf("no headers read from %s", files[i]));
      foreach (headers[k]) send(headers[k]);
    end
    drain();
    check_counters();
    finish(1000);
  endtask

  // tests of the match features and of the stateful units
  `include "pzl_test_match.svh"
  `include "pzl_test_select.svh"
  `include "pzl_test_stateful.svh"
  `include "pzl_test_random.svh"
  `include "pzl_test_rewrite.svh"
  `include "pzl_test_errors.svh"
  `include "pzl_test_reset.svh"
  `include "pzl_test_saturation.svh"
  `include "pzl_test_setting_change.svh"
  `include "pzl_test_bounds.svh"
  `include "pzl_test_write_order.svh"
  `include "pzl_test_control_status.svh"
  `include "pzl_test_free_order.svh"
  `include "pzl_test_digest_drops.svh"
  `include "pzl_test_digest_head.svh"
  `include "pzl_test_reentry.svh"
  `include "pzl_test_clear_lost.svh"
  `include "pzl_test_table_meet.svh"
  `include "pzl_test_spec_timing.svh"
  `include "pzl_test_spec_rules.svh"
  `include "pzl_test_ternary_flip.svh"
  `include "pzl_test_held_release.svh"
  `include "pzl_test_live.svh"
  `include "pzl_test_reset_ring.svh"

  initial begin
    bit found;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "l2l3";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    $display("test: %s seed %0d", test_name, seed);
    case (test_name)
      "l2l3": test_l2l3();
      "deep_parse": test_deep_parse();
      "short": test_short();
      "parse_errors": test_parse_errors();
      "hdr_violation": test_hdr_violation();
      "tm_backpressure": test_tm_backpressure();
      "table_update": test_table_update();
      "reads": test_reads();
      "reset": test_reset();
      "flip": test_flip();
      "throughput": test_throughput();
      "latency": test_latency();
      "cases": test_cases();
      "parser_rewrite": test_parser_rewrite();
      "errors": test_error_handling();
      "reset_traffic": test_reset_traffic();
      "err_saturation": test_err_saturation();
      "err_clear_race": test_err_clear_race();
      "setting_change": test_setting_change();
      "table_meet": test_table_meet();
      default: begin
        found = 1'b0;
        dispatch_match(test_name, found);
        if (!found) dispatch_stateful(test_name, found);
        if (!found) dispatch_random(test_name, found);
        if (!found) dispatch_bounds(test_name, found);
        if (!found) dispatch_write_order(test_name, found);
        if (!found) dispatch_control_status(test_name, found);
        if (!found) dispatch_free_order(test_name, found);
        if (!found) dispatch_digest_drops(test_name, found);
        if (!found) dispatch_digest_head(test_name, found);
        if (!found) dispatch_reentry(test_name, found);
        if (!found) dispatch_clear_lost(test_name, found);
        if (!found) dispatch_spec_timing(test_name, found);
        if (!found) dispatch_spec_rules(test_name, found);
        if (!found) dispatch_ternary_flip(test_name, found);
        if (!found) dispatch_held_release(test_name, found);
        if (!found) dispatch_live(test_name, found);
        if (!found) dispatch_reset_ring(test_name, found);
        if (!found) begin
          $error("test: unknown test %s", test_name);
          $finish;
        end
      end
    endcase
  end

endmodule
