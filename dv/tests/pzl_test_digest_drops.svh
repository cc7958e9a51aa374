// packets per phase, bucket cap and FIFO depth in records
localparam int unsigned DD_PACKETS = 300;
localparam int unsigned DD_BURST = 16;
localparam int unsigned DD_FIFO = 16;

task automatic dd_counters(input string when, input longint sent, input longint drop_token,
                           input longint drop_full);
  /*verilator no_inline_task*/
  tb.u_drv.rd_expect(DIGEST_BASE + 20'(GREG_SENT), 32'(sent));
  tb.u_drv.rd_expect(DIGEST_BASE + 20'(GREG_DROP_TOKEN), 32'(drop_token));
  tb.u_drv.rd_expect(DIGEST_BASE + 20'(GREG_DROP_FULL), 32'(drop_full));
  $display("test: %s: SENT %0d DROP_TOKEN %0d DROP_FULL %0d expected", when, sent, drop_token,
           drop_full);
endtask

task automatic dd_wait_records(input longint count);
  /*verilator no_inline_task*/
  longint start_cycle = tb.cycle;
  while (tb.u_sb.dig_seen < count && tb.cycle - start_cycle < 20000) @(posedge tb.clk);
  expect_that(tb.u_sb.dig_seen == count, $sformatf(
              "%0d digest records received, %0d expected", tb.u_sb.dig_seen, count));
endtask

task automatic test_digest_drops();
  /*verilator no_inline_task*/
  logic [31:0] value;
  longint records_before;
  longint empty_bucket;
  longint full_fifo;
  start(512, 100, 4, 0, 100);
  u_prog.load_l2l3(1'b0, 65536, DD_BURST);
  tb.u_sb.new_program(LATENCY_SHALLOW);
  tb.u_drv.wr(GLOBAL_BASE + 20'(REG_ERR_STATUS), 32'h7F);
  dd_counters("after the load", 0, 0, 0);

  // The bucket filled to its cap during the load, and with no refill it
  // passes exactly that many records.
  tb.u_drv.wr(DIGEST_BASE + 20'(GREG_RATE), 32'd0);
  records_before = tb.u_sb.dig_expected;
  send_n(DD_PACKETS);
  drain();
  empty_bucket = tb.u_sb.dig_expected - records_before;
  expect_that(empty_bucket > DD_BURST, $sformatf(
              "%0d records for an empty bucket, more than %0d needed", empty_bucket, DD_BURST));
  dd_wait_records(DD_BURST);
  dd_counters("bucket run dry", DD_BURST, empty_bucket - DD_BURST, 0);
  tb.u_drv.rd(GLOBAL_BASE + 20'(REG_ERR_STATUS), value);
  expect_that(value[ERR_DIGEST_DROP_BIT], "ERR_STATUS.digest_drop not set by token drops");
  tb.u_drv.wr(GLOBAL_BASE + 20'(REG_ERR_STATUS), 32'h7F);

  // the largest rate refills the bucket at once, and tready held low fills the FIFO
  tb.u_drv.wr(DIGEST_BASE + 20'(GREG_RATE), 32'h00FF_FFFF);
  tb.u_sink.ready_pct = 0;
  repeat (4) @(posedge tb.clk);
  records_before = tb.u_sb.dig_expected;
  send_n(DD_PACKETS);
  drain();
  full_fifo = tb.u_sb.dig_expected - records_before;
  expect_that(full_fifo > DD_FIFO, $sformatf(
              "%0d records for a full FIFO, more than %0d needed", full_fifo, DD_FIFO));
  dd_counters("FIFO full", DD_BURST + DD_FIFO, empty_bucket - DD_BURST, full_fifo - DD_FIFO);
  tb.u_drv.rd(GLOBAL_BASE + 20'(REG_ERR_STATUS), value);
  expect_that(value[ERR_DIGEST_DROP_BIT], "ERR_STATUS.digest_drop not set by FIFO drops");
  expect_that(tb.u_sb.dig_seen == DD_BURST, "a record left while tready was low");

  // the held records leave once the sink takes them
  tb.u_sink.ready_pct = 100;
  dd_wait_records(DD_BURST + DD_FIFO);
  check_counters();
  finish(2 * DD_PACKETS);
endtask

task automatic dispatch_digest_drops(input string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "digest_drops": test_digest_drops();
    default: found = 1'b0;
  endcase
endtask
