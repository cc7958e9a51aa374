localparam int unsigned LATENCY_SHALLOW = 136;
localparam int unsigned LATENCY_DEEP = 156;
localparam logic [1:0] RESP_SLVERR = 2'b10;
localparam int unsigned RES_IDX_MAX = (1 << RES_IDX_W) - 1;

string       test_name;
int unsigned seed = 1;
longint      test_errors = 0;
longint      test_checks = 0;
longint      sent = 0;
longint      sent_since_reset = 0;
int unsigned err_seen             [5];

pzl_test_prog u_prog ();
pzl_test_prog_match u_mprog ();
pzl_test_prog_select u_selprog ();

pzl_tb_flow_mon u_flow (
    .i_clk  (tb.clk),
    .i_rst_n(tb.rst_n),
    .i_cycle(tb.cycle),
    .i_valid(tb.tm_valid),
    .i_hdr  (tb.tm_hdr),
    .i_meta (tb.tm_meta)
);

pzl_test_prog_stateful u_sprog ();

function automatic void expect_that(bit ok, string msg);
  test_checks++;
  if (!ok) begin
    test_errors++;
    $error("test: %s", msg);
  end
endfunction

function automatic void send(hdr_in_t h);
  tb.u_src.push(h);
  sent++;
  sent_since_reset++;
endfunction

// a length of the test's stimulus, shortened by the plusarg NAME=N
function automatic int unsigned length_arg(string name, int unsigned full);
  int unsigned n = full;
  void'($value$plusargs({name, "=%d"}, n));
  return n;
endfunction

task automatic send_n(int unsigned n, int unsigned max_vlans = 3);
  /*verilator no_inline_task*/
  for (int unsigned i = 0; i < n; i++) send(u_prog.mixed_packet(max_vlans));
endtask

// reset, initialization and the BFM settings of a test
task automatic start(input int unsigned places = 256, input int unsigned credit_pct = 100,
                     input int unsigned hold_max = 8, input int unsigned gap_pct = 0,
                     input int unsigned tready_pct = 100, input bit grant = 1'b1);
  /*verilator no_inline_task*/
  tb.u_tm.set_places(places);
  tb.u_tm.credit_pct = credit_pct;
  tb.u_tm.hold_min = 0;
  tb.u_tm.hold_max = hold_max;
  tb.u_tm.grant_enable = grant;
  tb.u_src.gap_pct = gap_pct;
  tb.u_sink.ready_pct = tready_pct;
  tb.block_reset(8);
  sent_since_reset = 0;
  // Register writes work from the first clock after reset and commands are held until
  // initialization is done, so the test goes on loading while it runs.
  fork
    tb.u_drv.wait_init(20000, 64);
  join_none
  tb.u_drv.rd_expect(GLOBAL_BASE + 20'(REG_ID), tb.u_sb.model.id_value());
endtask

// every header out, every record counted
task automatic drain(input longint limit = 200000);
  /*verilator no_inline_task*/
  longint start_cycle = tb.cycle;
  while ((tb.u_src.send_q.size() != 0 || tb.u_src.accepted_q.size() != 0 ||
          tb.u_sb.exp_q.size() != 0 || tb.u_sb.held() != 0) && tb.cycle - start_cycle < limit)
    @(posedge tb.clk);
  expect_that(tb.u_src.send_q.size() == 0, $sformatf(
              "%0d headers never accepted", tb.u_src.send_q.size()));
  expect_that(tb.u_sb.exp_q.size() == 0 && tb.u_src.accepted_q.size() == 0, $sformatf(
              "%0d packets never left", tb.u_sb.exp_q.size() + tb.u_src.accepted_q.size()));
  repeat (20) @(posedge tb.clk);
endtask

task automatic check_digests();
  /*verilator no_inline_task*/
  logic   [31:0] sent_records;
  logic   [31:0] drop_token;
  logic   [31:0] drop_full;
  longint        start_cycle;
  tb.u_drv.rd(DIGEST_BASE + 20'(GREG_SENT), sent_records);
  tb.u_drv.rd(DIGEST_BASE + 20'(GREG_DROP_TOKEN), drop_token);
  tb.u_drv.rd(DIGEST_BASE + 20'(GREG_DROP_FULL), drop_full);
  start_cycle = tb.cycle;
  while (tb.u_sb.dig_seen < longint'(sent_records) && tb.cycle - start_cycle < 20000)
    @(posedge tb.clk);
  @(negedge tb.clk);
  expect_that(
      longint'(sent_records) + longint'(drop_token) + longint'(drop_full) == tb.u_sb.dig_expected,
      $sformatf(
      "digest SENT %0d + DROP_TOKEN %0d + DROP_FULL %0d, model records %0d",
      sent_records,
      drop_token,
      drop_full,
      tb.u_sb.dig_expected
      ));
  expect_that(tb.u_sb.dig_seen == longint'(sent_records), $sformatf(
              "digest records received %0d, SENT %0d", tb.u_sb.dig_seen, sent_records));
  $display("test: digests expected %0d sent %0d drop_token %0d drop_full %0d",
           tb.u_sb.dig_expected, sent_records, drop_token, drop_full);
endtask

task automatic check_counters();
  /*verilator no_inline_task*/
  logic [31:0] value;
  tb.u_drv.rd(GLOBAL_BASE + 20'(REG_PKT_IN), value);
  expect_that(value == 32'(tb.u_sb.pkts_in), $sformatf(
              "PKT_IN %0d, expected %0d", value, tb.u_sb.pkts_in));
  tb.u_drv.rd(GLOBAL_BASE + 20'(REG_PKT_OUT), value);
  expect_that(value == 32'(tb.u_tm.received), $sformatf(
              "PKT_OUT %0d, TM received %0d", value, tb.u_tm.received));
endtask

// parse errors seen at the TM port
always @(posedge tb.clk) begin
  if (tb.rst_n && tb.tm_valid) begin
    tm_meta_t m;
    m = tm_meta_t'(tb.tm_meta);
    if (m.parse_err < 5) err_seen[3'(m.parse_err)]++;
  end
end

task automatic finish(input longint min_packets);
  /*verilator no_inline_task*/
  longint errors;
  check_digests();
  if (test_name == "l2l3") expect_that(tb.u_sb.dig_skipped > 0, "no digest record dropped");
  expect_that(tb.u_sb.compared >= min_packets, $sformatf(
              "%0d packets compared, %0d planned", tb.u_sb.compared, min_packets));
  expect_that(tb.u_sb.lat_checked == tb.u_sb.compared, "latency not checked on every packet");
  $display("test: packets sent %0d compared %0d mismatches %0d latency %0d..%0d", sent,
           tb.u_sb.compared, tb.u_sb.mismatches, tb.u_sb.lat_min, tb.u_sb.lat_max);
  $display(
      "test: flips at the control port %0d, %0d with a header offered in the clock after their response, stream order errors %0d",
      tb.u_sb.port_flips, tb.u_sb.flip_offers, tb.u_sb.order_errors);
  $display("test: parse errors none %0d miss %0d short %0d depth %0d bad_hdr %0d", err_seen[0],
           err_seen[1], err_seen[2], err_seen[3], err_seen[4]);
  $display("test: moves %0d stash inserts %0d flips %0d", tb.u_drv.moves, tb.u_drv.stash_inserts,
           tb.u_sb.flips);
  expect_that(tb.u_sb.port_flip_q.size() == 0 && tb.u_sb.port_flips == tb.u_sb.flips, $sformatf(
              "%0d flips issued at the control port reached the model, %0d pending, %0d slots",
              tb.u_sb.port_flips,
              tb.u_sb.port_flip_q.size(),
              tb.u_sb.flips
              ));
  errors = test_errors + tb.u_drv.errors + tb.u_sb.errors() + tb.u_tm.over_credit +
      tb.u_sink.rule_errors + tb_error_count + u_flow.errors;
  if (errors == 0 && test_checks > 0 && tb.u_drv.checks > 0) $display("PASS %s", test_name);
  else $display("FAIL %s: %0d errors", test_name, errors);
  $finish;
endtask
