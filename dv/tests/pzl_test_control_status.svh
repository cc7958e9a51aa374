// rows and stage the commands use
localparam int unsigned CS_STAGE = 9;
localparam int unsigned CS_AD_ROW = 4000;
localparam int unsigned CS_SALU_ROW = 123;
localparam logic [NUM_STAGES-1:0] CS_FLIP_MASK = 12'h400;
localparam int unsigned CS_BURST = 20;

// a read or read-and-clear already issued, checked once it has returned
task automatic cs_read_back(input int unsigned stage, input table_e tbl, input logic [15:0] addr,
                            input int unsigned words);
  /*verilator no_inline_task*/
  read_ret_t expected;
  tb.u_drv.wait_cmd_idle();
  for (int unsigned i = 0; i < STAGING_WORDS; i++) tb.u_drv.staging_known[i] = 1'b0;
  if (tb.u_sb.read_q.size() == 0) begin
    expect_that(1'b0, $sformatf("stage %0d table %0d: no read slot seen", stage, tbl));
    return;
  end
  expected = tb.u_sb.read_q.pop_front();
  for (int unsigned i = 0; i < words; i++)
    tb.u_drv.rd_expect(GLOBAL_BASE + 20'(REG_STAGING) + 20'(4 * i), expected.data[32*i+:32]);
endtask

task automatic cs_status(input string when, input bit busy, input bit flip_pending);
  /*verilator no_inline_task*/
  logic [31:0] status;
  logic [31:0] cmd_status;
  tb.u_drv.rd(GLOBAL_BASE + 20'(REG_STATUS), status);
  tb.u_drv.rd(GLOBAL_BASE + 20'(REG_CMD_STATUS), cmd_status);
  expect_that(status[STATUS_CMD_BUSY_BIT] == busy && cmd_status[0] == busy, $sformatf(
              "%s: STATUS.busy %0d, CMD_STATUS.busy %0d, expected %0d", when,
              status[STATUS_CMD_BUSY_BIT], cmd_status[0], busy));
  expect_that(status[STATUS_FLIP_PENDING_BIT] == flip_pending, $sformatf(
              "%s: STATUS.flip_pending %0d, expected %0d", when, status[STATUS_FLIP_PENDING_BIT],
              flip_pending));
endtask

// every clock that the header port gives to a control slot or flip, and the idle clock
// behind each read-and-clear, under headers offered on every clock
task automatic cs_arbitration();
  /*verilator no_inline_task*/
  logic [CTRL_DATA_BITS-1:0] data;
  longint slots_before;
  longint flips_before;
  int unsigned writes = 0;
  int unsigned reads = 0;
  int unsigned clears = 0;
  int unsigned flips = 0;
  longint expected_stalls;

  send_n(6000, 1);
  wait (tb.u_src.accepted >= 300);
  @(posedge tb.clk);
  slots_before = tb.u_sb.ctrl_slots;
  flips_before = tb.u_sb.flips;
  tb.u_src.clear_stats();
  tb.u_src.count_stalls = 1'b1;
  for (int i = 0; i < 24; i++) begin
    case (i % 6)
      0, 3: begin
        tb.u_drv.ad_write(CS_STAGE, CS_AD_ROW + i, {8{$urandom}});
        writes++;
      end
      1: begin
        tb.u_drv.table_read(CS_STAGE, TBL_ACTION_DATA, 16'(CS_AD_ROW + i - 1), 8, 1'b0, data);
        reads++;
      end
      2, 5: begin
        tb.u_drv.table_read(CS_STAGE, TBL_SALU0, 16'(CS_SALU_ROW + i), 4, 1'b1, data);
        clears++;
      end
      default: begin
        tb.u_drv.flip(CS_FLIP_MASK);
        flips++;
      end
    endcase
    repeat ($urandom_range(40, 3)) @(posedge tb.clk);
  end
  tb.u_drv.wait_cmd_idle();
  repeat (4) @(posedge tb.clk);
  tb.u_src.count_stalls = 1'b0;

  expected_stalls = writes + reads + 2 * clears + flips;
  $display(
      "test: %0d writes, %0d reads, %0d read-and-clears, %0d flips; %0d clocks with a header refused over %0d offered",
      writes, reads, clears, flips, tb.u_src.stall_clocks, tb.u_src.busy_clocks);
  expect_that(tb.u_src.send_q.size() != 0, "the header source ran dry during the commands");
  expect_that(tb.u_sb.ctrl_slots - slots_before == writes + reads + clears, $sformatf(
              "%0d control slots seen, %0d issued", tb.u_sb.ctrl_slots - slots_before,
              writes + reads + clears));
  expect_that(tb.u_sb.flips - flips_before == flips, $sformatf(
              "%0d flips seen, %0d issued", tb.u_sb.flips - flips_before, flips));
  expect_that(tb.u_src.stall_clocks == expected_stalls, $sformatf(
              "o_hdr_ready low in %0d clocks with a header offered, %0d expected",
              tb.u_src.stall_clocks, expected_stalls));
endtask

// busy and flip pending while a read and a flip are outstanding
task automatic cs_busy_bits();
  /*verilator no_inline_task*/
  cs_status("before the commands", 1'b0, 1'b0);

  tb.u_drv.command(OP_READ, CS_STAGE, TBL_ACTION_DATA, 16'(CS_AD_ROW));
  cs_status("read outstanding", 1'b1, 1'b0);
  cs_read_back(CS_STAGE, TBL_ACTION_DATA, 16'(CS_AD_ROW), 8);
  cs_status("read returned", 1'b0, 1'b0);

  tb.u_drv.flip(CS_FLIP_MASK, 1'b0);
  cs_status("flip outstanding", 1'b1, 1'b1);
  tb.u_drv.wait_cmd_idle();
  cs_status("flip returned", 1'b0, 1'b0);
endtask

// staging writes and a second command issued while a read is outstanding are held until it
// returns, so the returning read never overwrites what software wrote; the poll that sees
// busy clear may come one poll, about 10 clocks, after the held answer
task automatic cs_held_writes();
  /*verilator no_inline_task*/
  logic [31:0] pattern[8];
  logic [31:0] status;
  longint busy_cleared = -1;
  longint first_answer = -1;
  longint command_answer = -1;
  foreach (pattern[i]) pattern[i] = $urandom;
  tb.u_drv.command(OP_READ, CS_STAGE, TBL_ACTION_DATA, 16'(CS_AD_ROW));
  fork
    begin
      foreach (pattern[i]) begin
        tb.u_drv.wr(GLOBAL_BASE + 20'(REG_STAGING) + 20'(4 * i), pattern[i]);
        tb.u_drv.staging_shadow[i] = pattern[i];
        if (i == 0) first_answer = tb.cycle;
      end
    end
    begin
      do begin
        tb.u_drv.rd(GLOBAL_BASE + 20'(REG_CMD_STATUS), status);
      end while (status[0]);
      busy_cleared = tb.cycle;
    end
  join
  $display("test: staging write answered at clock %0d, busy seen clear at clock %0d",
           first_answer, busy_cleared);
  expect_that(first_answer + 10 >= busy_cleared, $sformatf(
              "staging write answered at clock %0d while the read was outstanding until %0d",
              first_answer, busy_cleared));
  if (tb.u_sb.read_q.size() != 0) void'(tb.u_sb.read_q.pop_front());
  else expect_that(1'b0, "no read slot seen for the read under staging writes");
  foreach (pattern[i])
    tb.u_drv.rd_expect(GLOBAL_BASE + 20'(REG_STAGING) + 20'(4 * i), pattern[i]);

  // a command behind an outstanding read is answered only once that read is back
  tb.u_drv.command(OP_READ, CS_STAGE, TBL_ACTION_DATA, 16'(CS_AD_ROW));
  fork
    begin
      tb.u_drv.command(OP_READ, CS_STAGE, TBL_ACTION_DATA, 16'(CS_AD_ROW + 3));
      command_answer = tb.cycle;
    end
    begin
      do begin
        tb.u_drv.rd(GLOBAL_BASE + 20'(REG_CMD_STATUS), status);
      end while (status[0]);
      busy_cleared = tb.cycle;
    end
  join
  expect_that(command_answer + 10 >= busy_cleared, $sformatf(
              "second command answered at clock %0d, first read outstanding until %0d",
              command_answer, busy_cleared));
  if (tb.u_sb.read_q.size() != 0) void'(tb.u_sb.read_q.pop_front());
  else expect_that(1'b0, "no read slot seen for the first of two reads");
  cs_read_back(CS_STAGE, TBL_ACTION_DATA, 16'(CS_AD_ROW + 3), 8);
endtask

// slots in flight, read while a burst of headers and one read are all inside the pipeline
task automatic cs_in_flight();
  /*verilator no_inline_task*/
  logic [31:0] value;
  longint accepted_before;
  longint out_before;
  longint read_start;
  longint last_accept;

  drain();
  tb.u_drv.rd_expect(GLOBAL_BASE + 20'(REG_IN_FLIGHT), 32'd0);

  for (int with_read = 0; with_read < 2; with_read++) begin
    accepted_before = tb.u_src.accepted;
    out_before = tb.u_tm.received;
    if (with_read) tb.u_drv.command(OP_READ, CS_STAGE, TBL_ACTION_DATA, 16'(CS_AD_ROW));
    send_n(CS_BURST, 1);
    wait (tb.u_src.accepted == accepted_before + CS_BURST);
    last_accept = tb.cycle;
    repeat (8) @(posedge tb.clk);
    read_start = tb.cycle;
    tb.u_drv.rd(GLOBAL_BASE + 20'(REG_IN_FLIGHT), value);
    $display("test: IN_FLIGHT %0d, read from clock %0d to %0d, last header accepted at %0d",
             value, read_start, tb.cycle, last_accept);
    expect_that(tb.u_tm.received == out_before, "a packet left before IN_FLIGHT was read");
    expect_that(value == CS_BURST + with_read, $sformatf(
                "IN_FLIGHT %0d with %0d headers and %0d reads in flight", value, CS_BURST,
                with_read));
    if (with_read) cs_read_back(CS_STAGE, TBL_ACTION_DATA, 16'(CS_AD_ROW), 8);
    drain();
    tb.u_drv.rd_expect(GLOBAL_BASE + 20'(REG_IN_FLIGHT), 32'd0);
  end
endtask

task automatic test_control_status();
  /*verilator no_inline_task*/
  start(512, 100, 4, 0, 100);
  u_prog.load_l2l3(1'b0);
  tb.u_sb.new_program(LATENCY_SHALLOW);
  cs_arbitration();
  cs_busy_bits();
  cs_held_writes();
  cs_in_flight();
  check_counters();
  finish(6000 + 2 * CS_BURST);
endtask

task automatic dispatch_control_status(input string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "control_status": test_control_status();
    default: found = 1'b0;
  endcase
endtask
