localparam int unsigned SC_STAGE = 1;
localparam int unsigned SC_AFTER = 400;

bit sc_feed = 1'b0;
int unsigned sc_accepted_writes = 0;
int unsigned sc_refused_writes = 0;
int unsigned sc_window_clocks = 0;

// a header offered on every clock, some of them deeper than eight transitions
task automatic sc_feed_start();
  sc_feed = 1'b1;
  fork
    while (sc_feed) begin
      if (tb.u_src.send_q.size() < 4) send(u_prog.mixed_packet(10));
      @(posedge tb.clk);
    end
  join_none
endtask

// the write is taken at the edge that has seen both its address and its data; the model
// changes there if the pipeline is idle, which the ports show as no header since the drain
// and o_hdr_ready low; ready_edge is the first edge with o_hdr_ready high up to the response,
// idle_clocks the clocks of that span with no header offered
task automatic sc_watch(input logic [19:0] addr, input logic [31:0] data,
                        input longint drained_edge, output bit expect_okay, output longint taken,
                        output longint ready_edge, output int unsigned idle_clocks);
  longint address_edge;
  longint data_edge;
  int unsigned window;
  address_edge = -1;
  data_edge = -1;
  do begin
    @(posedge tb.clk);
    if (tb.axil_awvalid === 1'b1 && tb.axil_awready === 1'b1) address_edge = tb.cycle;
    if (tb.axil_wvalid === 1'b1 && tb.axil_wready === 1'b1) data_edge = tb.cycle;
  end while (address_edge < 0 || data_edge < 0);
  taken = tb.cycle;
  expect_okay = tb.hdr_ready !== 1'b1 && tb.u_src.last_accept < drained_edge;
  idle_clocks = tb.hdr_valid !== 1'b1;
  window = 1;
  if (expect_okay) begin
    tb.u_sb.model.reg_write(addr, data);
    tb.u_sb.new_program(tb.u_sb.model.program_latency());
  end

  // the header port stays low up to the first clock of the write's response
  ready_edge = -1;
  while (tb.axil_bvalid !== 1'b1) begin
    @(posedge tb.clk);
    if (tb.hdr_ready === 1'b1 && ready_edge < 0) ready_edge = tb.cycle;
    if (tb.hdr_valid !== 1'b1) idle_clocks++;
    window++;
  end
  sc_window_clocks += window;
endtask

// edges that accepted a header during a trial
longint sc_accept_edges[$];

always @(posedge tb.clk) begin
  if (sc_feed && tb.rst_n === 1'b1 && tb.hdr_valid === 1'b1 && tb.hdr_ready === 1'b1)
    sc_accept_edges.push_back(tb.cycle);
end

function automatic longint sc_next_accept(longint from);
  foreach (sc_accept_edges[i]) if (sc_accept_edges[i] >= from) return sc_accept_edges[i];
  return -1;
endfunction

// credits stop, the pipeline drains with headers waiting, and the write meets credits
// coming back offset edges after the write is issued
task automatic sc_trial(input bit parse_depth, input int offset);
  logic        [19:0] addr;
  logic        [31:0] data;
  logic        [ 1:0] resp;
  longint             drained_edge;
  longint             write_at;
  longint             taken;
  longint             answered;
  longint             ready_edge;
  int unsigned        idle_clocks;
  bit                 expect_okay;
  if (parse_depth) begin
    addr = GLOBAL_BASE + 20'(REG_CTRL);
    data = (32'(1) << CTRL_ENABLE_BIT) | (32'(!tb.u_sb.model.deep_mode()) << CTRL_DEEP_BIT);
  end else begin
    addr = tb.u_drv.stage_addr(SC_STAGE, SREG_DEPENDENCY);
    data = tb.u_sb.model.reg_read(addr) == 32'd0 ? 32'd2 : 32'd0;
  end

  @(negedge tb.clk);
  tb.u_tm.grant_enable = 1'b0;
  tb.u_drv.wait_idle();
  expect_that(tb.u_src.send_q.size() != 0, "no header waiting at the drained pipeline");
  drained_edge = tb.cycle;
  sc_accept_edges.delete();
  @(negedge tb.clk);
  write_at = tb.cycle + 8;
  fork
    begin
      while (tb.cycle < write_at + offset - 1) @(negedge tb.clk);
      tb.u_tm.grant_enable = 1'b1;
    end

    // a ring read just ahead of the write, so that the write waits on the ring
    begin
      while (tb.cycle < write_at - 1) @(negedge tb.clk);
      tb.u_drv.rd_model(tb.u_drv.stage_addr(NUM_STAGES - 1, SREG_DEPENDENCY));
    end
    begin
      while (tb.cycle < write_at) @(negedge tb.clk);
      fork
        begin
          tb.u_axil.write(addr, data, 4'hF, resp);
          answered = tb.cycle;
        end
        sc_watch(addr, data, drained_edge, expect_okay, taken, ready_edge, idle_clocks);
      join
    end
  join
  expect_that(resp == (expect_okay ? EH_RESP_OKAY : RESP_SLVERR), $sformatf(
              "%s write taken at %0d, credits from %0d: answered %0d, expected %0d",
              parse_depth ? "parse depth" : "dependency",
              taken,
              write_at + offset,
              resp,
              expect_okay ? EH_RESP_OKAY : RESP_SLVERR
              ));
  expect_that(!expect_okay || ready_edge < 0, $sformatf(
              "%s write taken at %0d and answered at %0d: o_hdr_ready high at %0d",
              parse_depth ? "parse depth" : "dependency",
              taken,
              answered,
              ready_edge
              ));
  expect_that(idle_clocks == 0, $sformatf(
              "%s write taken at %0d: no header offered in %0d clocks up to its response",
              parse_depth ? "parse depth" : "dependency",
              taken,
              idle_clocks
              ));
  if (resp == RESP_SLVERR) tb.u_sb.model.raise_error(ESRC_REFUSED);
  if (expect_okay) sc_accepted_writes++;
  else sc_refused_writes++;
  repeat (SC_AFTER) @(posedge tb.clk);
  $display("test: %s write taken at %0d, credits from %0d, answered %0d at %0d, next header at %0d",
           parse_depth ? "parse depth" : "dependency", taken, write_at + offset, resp, answered,
           sc_next_accept(taken));
  tb.u_drv.rd_model(addr);
endtask

// parse depth and dependency writes with headers offered before, during and after them
task automatic test_setting_change();
  /*verilator no_inline_task*/
  int offsets[$];
  start(64, 100, 8, 0, 100);
  u_prog.load_l2l3(1'b0);
  tb.u_sb.new_program(LATENCY_SHALLOW);
  tb.u_axil.max_delay = 0;
  tb.u_axil.ready_pct = 100;
  sc_feed_start();
  repeat (300) @(posedge tb.clk);
  offsets = '{-4, -3, -2, -1, 0, 1, 2, 3, 4, 6, 8, 12, 16, 20, 24, 32};
  foreach (offsets[i]) begin
    sc_trial(1'b0, offsets[i]);
    sc_trial(1'b1, offsets[i]);
  end
  sc_feed = 1'b0;
  tb.u_tm.grant_enable = 1'b1;
  drain();
  $display("test: %0d setting writes taken, %0d refused, a header waiting in %0d write clocks",
           sc_accepted_writes, sc_refused_writes, sc_window_clocks);
  expect_that(sc_accepted_writes > 0 && sc_refused_writes > 0,
              "the writes did not fall on both sides of the returning credits");
  tb.u_drv.rd_expect(GLOBAL_BASE + 20'(REG_REFUSED), tb.u_sb.model.err_count[ESRC_REFUSED]);
  finish(1000);
endtask
