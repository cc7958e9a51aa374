// packets with stacks, then untagged ones
localparam int unsigned RE_MEASURED = 5000;
localparam int unsigned RE_TAIL = 300;
localparam int unsigned RE_SHALLOW_DEPTH = 8;

// the model's parse alone, counting its lookups
class re_count_model extends pzl_model;
  int unsigned lookups;

  virtual function int parser_lookup(bit [7:0] state, bit [31:0] lookahead);
    lookups++;
    return super.parser_lookup(state, lookahead);
  endfunction

  function int unsigned transitions(hdr_in_t h);
    pkt_ctx_t ctx;
    lookups = 0;
    ingress(h, ctx);
    parse(h, ctx);
    return lookups;
  endfunction
endclass

re_count_model re_parse;

// A parse still running after the eight transitions of one pass takes one input clock
// for its second pass.
function automatic bit re_second_pass(hdr_in_t h);
  re_parse.parser_entry = tb.u_sb.model.parser_entry;
  re_parse.parser_cfg = tb.u_sb.model.parser_cfg;
  re_parse.ctrl_deep = tb.u_sb.model.ctrl_deep;
  return re_parse.transitions(h) > RE_SHALLOW_DEPTH;
endfunction

task automatic test_reentry();
  /*verilator no_inline_task*/
  logic [CTRL_DATA_BITS-1:0] data;
  int unsigned claims = 0;
  int unsigned writes = 0;
  int unsigned reads = 0;
  int unsigned clears = 0;
  int unsigned flips = 0;
  longint slots_before;
  longint flips_before;
  longint expected_stalls;
  re_parse = new();
  start(512, 100, 4, 0, 100);
  u_prog.load_l2l3(1'b1);
  tb.u_sb.new_program(LATENCY_DEEP);

  // deep stacks for the second pass, then shallow packets that keep a header offered
  // until every second pass of the measured packets has claimed its clock
  for (int i = 0; i < RE_MEASURED + RE_TAIL; i++) begin
    pkt_desc_t d;
    hdr_in_t   h;
    d = u_prog.base_desc();
    d.proto = 8'd17;
    d.vlans = (i < RE_MEASURED) ? $urandom_range(13, 0) : 0;
    h = u_prog.packet(d);
    if (re_second_pass(h)) begin
      expect_that(i < RE_MEASURED, "a tail packet needs a second pass");
      claims++;
    end
    send(h);
  end
  wait (tb.u_src.accepted >= 1);
  slots_before = tb.u_sb.ctrl_slots;
  flips_before = tb.u_sb.flips;
  tb.u_src.clear_stats();
  tb.u_src.count_stalls = 1'b1;

  // commands spread over the measured packets
  while (tb.u_src.accepted < RE_MEASURED - 200) begin
    case ($urandom_range(9, 0))
      0, 1, 2: begin
        tb.u_drv.ad_write(CS_STAGE, CS_AD_ROW + $urandom_range(15, 0), {8{$urandom}});
        writes++;
      end
      3: begin
        tb.u_drv.table_read(CS_STAGE, TBL_ACTION_DATA, 16'(CS_AD_ROW + $urandom_range(15, 0)), 8,
                            1'b0, data);
        reads++;
      end
      4, 5, 6, 7, 8: begin
        tb.u_drv.table_read(CS_STAGE, TBL_SALU0, 16'(CS_SALU_ROW + $urandom_range(15, 0)), 4, 1'b1,
                            data);
        clears++;
      end
      default: begin
        tb.u_drv.flip(CS_FLIP_MASK);
        flips++;
      end
    endcase
    repeat ($urandom_range(12, 0)) @(posedge tb.clk);
  end
  tb.u_drv.wait_cmd_idle();
  wait (tb.u_src.accepted >= RE_MEASURED + RE_TAIL - 20);
  tb.u_src.count_stalls = 1'b0;

  expected_stalls = claims + writes + reads + 2 * clears + flips;
  $display(
      "test: %0d second passes, %0d writes, %0d reads, %0d read-and-clears, %0d flips; %0d clocks with a header refused over %0d offered",
      claims, writes, reads, clears, flips, tb.u_src.stall_clocks, tb.u_src.busy_clocks);
  expect_that(claims > 300, $sformatf("only %0d packets need a second pass", claims));
  expect_that(clears >= 20, $sformatf("only %0d read-and-clears beside the second passes", clears));
  expect_that(tb.u_sb.ctrl_slots - slots_before == writes + reads + clears, $sformatf(
              "%0d control slots seen, %0d issued", tb.u_sb.ctrl_slots - slots_before,
              writes + reads + clears));
  expect_that(tb.u_sb.flips - flips_before == flips, $sformatf(
              "%0d flips seen, %0d issued", tb.u_sb.flips - flips_before, flips));
  expect_that(tb.u_src.stall_clocks == expected_stalls, $sformatf(
              "o_hdr_ready low in %0d clocks with a header offered, %0d expected",
              tb.u_src.stall_clocks, expected_stalls));
  drain();
  expect_that(err_seen[3] > 0, "no parse ran out of depth");
  check_counters();
  finish(RE_MEASURED + RE_TAIL);
endtask

// read-and-clears of an action-data row that the traffic reads, beside second passes, so
// that the clock behind a clear meets a claimed clock now and then
localparam int unsigned RE_CLEARS = 60;
localparam int unsigned RE_CLEAR_STAGE = 1;
localparam int unsigned RE_CLEAR_IP = 1;

// idle slots at the parser input while counting is on
bit          re_count_idle = 1'b0;
int unsigned re_idle_slots = 0;

always @(posedge tb.clk) begin
  if (re_count_idle && tb.rst_n && tb.dut.u_core.parser_in.slot.kind == SLOT_IDLE) re_idle_slots++;
end

task automatic test_reentry_clear();
  /*verilator no_inline_task*/
  logic [CTRL_DATA_BITS-1:0] data;
  logic [AD_W-1:0] row;
  int unsigned row_index;
  int unsigned claims = 0;
  re_parse = new();
  start(512, 100, 4, 0, 100);
  u_prog.load_l2l3(1'b1);
  tb.u_sb.new_program(LATENCY_DEEP);
  row_index = 100 + RE_CLEAR_IP;
  row = tb.u_sb.model.ad_row(RE_CLEAR_STAGE, row_index);
  expect_that(row != '0, "the cleared row holds no data");

  for (int i = 0; i < 200 * RE_CLEARS + RE_TAIL; i++) begin
    pkt_desc_t d;
    hdr_in_t   h;
    d = u_prog.base_desc();
    d.proto = 8'd17;
    d.vlans = (i < 200 * RE_CLEARS) ? $urandom_range(12, 0) : 0;
    d.dst_ip = u_prog.ips[($urandom_range(99, 0) < 80) ? RE_CLEAR_IP : 0];
    h = u_prog.packet(d);
    if (re_second_pass(h)) claims++;
    send(h);
  end
  wait (tb.u_src.accepted >= 1);
  repeat (2) @(posedge tb.clk);
  re_count_idle = 1'b1;
  wait (tb.u_src.accepted >= 200);

  // clear the row, then write it back, each in stream order with the packets around it
  for (int n = 0; n < RE_CLEARS; n++) begin
    tb.u_drv.table_read(RE_CLEAR_STAGE, TBL_ACTION_DATA, 16'(row_index), AD_W / 32, 1'b1, data);
    repeat ($urandom_range(30, 0)) @(posedge tb.clk);
    tb.u_drv.ad_write(RE_CLEAR_STAGE, row_index, row);
    repeat ($urandom_range(30, 0)) @(posedge tb.clk);
  end
  expect_that(tb.u_src.send_q.size() > RE_TAIL, "the traffic ended before the last clear");
  wait (tb.u_src.accepted >= 200 * RE_CLEARS + RE_TAIL - 20);
  repeat (2) @(posedge tb.clk);
  re_count_idle = 1'b0;
  drain();

  // An idle slot that serves both a clear and a second pass counts once, so the
  // shortfall is the number of clears that met a claimed clock.
  $display(
      "test: %0d read-and-clears of stage %0d action-data row %0d beside %0d second passes, %0d idle slots at the parser input, %0d clears met a claim",
      RE_CLEARS, RE_CLEAR_STAGE, row_index, claims, re_idle_slots,
      int'(claims + RE_CLEARS) - int'(re_idle_slots));
  check_counters();
  finish(200 * RE_CLEARS + RE_TAIL);
endtask

task automatic dispatch_reentry(input string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "reentry": test_reentry();
    "reentry_clear": test_reentry_clear();
    default: found = 1'b0;
  endcase
endtask
