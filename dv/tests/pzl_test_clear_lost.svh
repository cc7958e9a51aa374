// two rows of one stage 1 RAM, cleared back to back under deep traffic
localparam int unsigned CL_STAGE = 1;
localparam int unsigned CL_ROUNDS = 12;
localparam int unsigned CL_MAX_ROUNDS = 32;
localparam int unsigned CL_CALIBRATION = 60;
localparam int unsigned CL_MIN_BOTH = 2;

typedef struct {
  longint      clock;
  table_e      tbl;
  int unsigned addr;
  bit          met;
} cl_clear_t;

// re-entry offset at the parser input, measured once from a lone second pass
longint      cl_offset = -1;
longint      cl_first_pass = -1;
bit          cl_watch = 1'b0;
bit          cl_flags             [$];
bit          cl_claimed           [longint];
cl_clear_t   cl_clears            [$];

// command write to parser input, the shortest seen, for aiming a slot at a second pass
longint      cl_issued            [$];
longint      cl_latency = -1;

// traffic
bit          cl_feeding = 1'b0;
bit          cl_deep = 1'b1;
int unsigned cl_focus             [2];
int unsigned cl_sent_two_pass = 0;
int unsigned cl_sent_one_pass = 0;

always @(posedge tb.clk) begin
  if (cl_watch && tb.rst_n) begin
    slot_t slot;
    slot = tb.dut.u_core.parser_in.slot;

    // A second pass takes its input clock ahead of any slot, so that clock must stay empty.
    if (cl_claimed.exists(tb.cycle) && slot.kind != SLOT_IDLE) begin
      expect_that(1'b0, $sformatf(
                  "clock %0d: a slot of kind %0d at the parser input where a second pass is due",
                  tb.cycle,
                  slot.kind
                  ));
    end

    case (slot.kind)
      SLOT_PKT: begin
        bit two_pass;
        two_pass = (cl_flags.size() != 0) ? cl_flags.pop_front() : 1'b0;
        if (two_pass) begin
          if (cl_offset > 0) cl_claimed[tb.cycle+cl_offset] = 1'b1;
          else if (cl_first_pass < 0) cl_first_pass = tb.cycle;
        end
      end
      SLOT_CTRL: begin
        if (slot.ctrl.op == OP_READ_CLEAR && slot.ctrl.stage == CL_STAGE) begin
          cl_clear_t c;
          if (cl_issued.size() != 0) begin
            longint latency;
            latency = tb.cycle - cl_issued.pop_front();
            if (cl_latency < 0 || latency < cl_latency) cl_latency = latency;
          end
          c.clock = tb.cycle;
          c.tbl   = slot.ctrl.tbl;
          c.addr  = slot.ctrl.addr;
          c.met   = cl_claimed.exists(tb.cycle + 1);
          cl_clears.push_back(c);
        end
      end
      SLOT_IDLE: begin
        if (cl_offset < 0 && cl_first_pass >= 0) begin
          cl_offset = tb.cycle - cl_first_pass;
          cl_claimed[tb.cycle] = 1'b1;
        end
      end
      default: ;
    endcase
  end
end

function automatic void cl_send(hdr_in_t h);
  bit two_pass;
  two_pass = re_second_pass(h);
  if (two_pass) cl_sent_two_pass++;
  else cl_sent_one_pass++;
  cl_flags.push_back(two_pass);
  send(h);
endfunction

// deep stacks that need a second pass, half of them to the two focused addresses
function automatic hdr_in_t cl_packet();
  pkt_desc_t   d;
  int unsigned pick;
  d = u_prog.base_desc();
  d.proto = 8'd17;
  d.vlans = cl_deep ? $urandom_range(12, 6) : 0;
  pick = $urandom_range(99, 0);
  if (pick < 30) d.dst_ip = u_prog.ips[cl_focus[0]];
  else if (pick < 50) d.dst_ip = u_prog.ips[cl_focus[1]];
  else d.dst_ip = u_prog.ips[$urandom_range(u_prog.NUM_IPS-1, 0)];
  return u_prog.packet(d);
endfunction

task automatic cl_feed();
  /*verilator no_inline_task*/
  while (cl_feeding) begin
    while (tb.u_src.send_q.size() < 16) cl_send(cl_packet());
    @(posedge tb.clk);
  end
endtask

// Two read-and-clears as fast as the port takes them: the second command's address write
// is held while the first is busy, and its command write follows after gap clocks. The
// staging registers then hold the second row, so the first row's returned data is not
// checked here and a plain read of it follows.
function automatic bit cl_on_target();
  return !cl_claimed.exists(tb.cycle + cl_latency) && cl_claimed.exists(tb.cycle + cl_latency + 1);
endfunction

task automatic cl_issue(input table_e tbl, input int unsigned addr, input int unsigned gap,
                        input bit aim);
  /*verilator no_inline_task*/
  tb.u_drv.wr(GLOBAL_BASE + 20'(REG_CMD_ADDR), 32'(addr));
  repeat (gap) @(posedge tb.clk);

  // the slot should take the last free clock before one that a second pass claims
  if (aim && cl_latency > 0 && cl_latency < cl_offset) begin
    int unsigned waited = 0;
    while (!cl_on_target() && waited < 4 * cl_offset) begin
      @(posedge tb.clk);
      waited++;
    end
  end
  cl_issued.push_back(tb.cycle);
  tb.u_drv.wr(GLOBAL_BASE + 20'(REG_CMD),
              (32'(CL_STAGE) << CMD_STAGE_LSB) | (32'(tbl) << CMD_TABLE_LSB) |
              (32'(OP_READ_CLEAR) << CMD_OP_LSB));
endtask

task automatic cl_clear_pair(input table_e tbl, input int unsigned first, input int unsigned second,
                             input int unsigned words, input int unsigned gap, input bit aim);
  /*verilator no_inline_task*/
  read_ret_t expected;
  logic [31:0] word;
  logic [31:0] status;
  cl_issue(tbl, first, 0, aim);
  cl_issue(tbl, second, gap, aim);
  tb.u_drv.wait_cmd_idle();
  for (int unsigned i = 0; i < STAGING_WORDS; i++) tb.u_drv.staging_known[i] = 1'b0;
  expect_that(tb.u_sb.read_q.size() == 2, $sformatf(
              "%0d read slots seen for two read-and-clears", tb.u_sb.read_q.size()));
  if (tb.u_sb.read_q.size() != 2) return;
  void'(tb.u_sb.read_q.pop_front());
  expected = tb.u_sb.read_q.pop_front();
  for (int unsigned i = 0; i < words; i++) begin
    tb.u_drv.rd(GLOBAL_BASE + 20'(REG_STAGING) + 20'(4 * i), word);
    tb.u_drv.check(word == expected.data[32*i+:32], $sformatf(
                   "read-and-clear of stage %0d table %0d addr %0h word %0d: %08h, expected %08h",
                   CL_STAGE,
                   tbl,
                   second,
                   i,
                   word,
                   expected.data[32*i+:32]
                   ));
  end
  tb.u_drv.rd(GLOBAL_BASE + 20'(REG_CMD_STATUS), status);
  tb.u_drv.check(!status[1], "a read-and-clear of a listed row was unclaimed");
endtask

function automatic void cl_report(string what, int unsigned round);
  while (cl_clears.size() != 0) begin
    cl_clear_t c;
    string where;
    c = cl_clears.pop_front();
    if (c.tbl == TBL_EXACT)
      where = $sformatf("way %0d row %0d", c.addr / EXACT_ROWS, c.addr % EXACT_ROWS);
    else where = $sformatf("row %0d", c.addr);
    $display("test: %s round %0d, read-and-clear of %s at clock %0d, idle clock %s", what, round,
             where, c.clock, c.met ? "claimed by a second pass" : "free");
  end
endfunction

function automatic int unsigned cl_count_met(int unsigned first_index);
  int unsigned n = 0;
  for (int unsigned i = first_index; i < cl_clears.size(); i++) n += cl_clears[i].met;
  return n;
endfunction

// claimed idle clocks of one pair
task automatic cl_tally(input int unsigned first_index, inout int unsigned met,
                        inout int unsigned both);
  int unsigned pair_met;
  expect_that(cl_clears.size() == first_index + 2, $sformatf(
              "%0d read-and-clear slots seen for one pair", cl_clears.size() - first_index));
  pair_met = cl_count_met(first_index);
  met += pair_met;
  if (pair_met == 2) both++;
endtask

task automatic test_clear_lost();
  /*verilator no_inline_task*/
  logic [CTRL_DATA_BITS-1:0] data;
  logic [AD_W-1:0] saved[2];
  int unsigned rows[2];
  int unsigned met_data = 0;
  int unsigned met_exact = 0;
  int unsigned both_data = 0;
  int unsigned both_exact = 0;
  int unsigned pairs = 0;
  int unsigned way;
  exact_entry_t entries[2][2];
  int unsigned exact_rows[2];
  int unsigned exact_ips[2];
  int found = 0;
  re_parse = new();
  start(512, 100, 4, 0, 100);
  u_prog.load_l2l3(1'b1);
  tb.u_sb.new_program(LATENCY_DEEP);
  cl_watch = 1'b1;

  // re-entry offset from one second pass among single passes
  cl_deep  = 1'b0;
  cl_focus = '{0, 0};
  begin
    pkt_desc_t d;
    hdr_in_t   h;
    d = u_prog.base_desc();
    d.proto = 8'd17;
    d.vlans = 8;
    h = u_prog.packet(d);
    expect_that(re_second_pass(h), "the calibration packet needs no second pass");
    cl_send(h);
  end
  for (int i = 0; i < CL_CALIBRATION; i++) cl_send(cl_packet());
  wait (tb.u_src.accepted >= CL_CALIBRATION);
  repeat (10) @(posedge tb.clk);
  expect_that(cl_offset > 0, "no idle clock at the parser input behind the lone second pass");
  $display("test: a second pass takes the input clock %0d clocks behind its first", cl_offset);
  cl_sent_two_pass = 0;
  cl_sent_one_pass = 0;

  // action data rows read by the focused addresses
  cl_focus = '{1, 2};
  rows = '{100 + cl_focus[0], 100 + cl_focus[1]};
  cl_deep = 1'b1;
  cl_feeding = 1'b1;
  fork
    cl_feed();
  join_none
  wait (tb.u_src.accepted >= CL_CALIBRATION + 300);
  // Rounds go on past the twelfth until two pairs had both idle clocks claimed, because
  // the phase of the second passes against the command port drifts with every slot.
  for (int n = 0; n < CL_MAX_ROUNDS && (n < CL_ROUNDS || both_data < CL_MIN_BOTH); n++) begin
    int unsigned first_index;
    for (int k = 0; k < 2; k++) begin
      saved[k] = tb.u_sb.model.ad_row(CL_STAGE, rows[k]);
      expect_that(saved[k] != '0, $sformatf("action-data row %0d holds no data", rows[k]));
    end
    repeat ((11 * n) % 40 + $urandom_range(3, 0)) @(posedge tb.clk);
    first_index = cl_clears.size();
    cl_clear_pair(TBL_ACTION_DATA, rows[0], rows[1], AD_W / 32, n % 4, n % 2 == 1);
    pairs++;
    cl_tally(first_index, met_data, both_data);

    // the first row must read zero, by control read and by the packets behind
    expect_that(tb.u_sb.model.ad_row(CL_STAGE, rows[0]) == '0, "the model kept the cleared row");
    tb.u_drv.table_read(CL_STAGE, TBL_ACTION_DATA, 16'(rows[0]), AD_W / 32, 1'b0, data);
    tb.u_drv.table_read(CL_STAGE, TBL_ACTION_DATA, 16'(rows[1]), AD_W / 32, 1'b0, data);
    cl_report("action data", n);
    repeat (100) @(posedge tb.clk);
    tb.u_drv.ad_write(CL_STAGE, rows[0], saved[0]);
    tb.u_drv.ad_write(CL_STAGE, rows[1], saved[1]);
    repeat (50) @(posedge tb.clk);
  end

  // two rows of one exact way, each holding a key that the traffic sends to
  for (int k = 1; k < u_prog.NUM_IPS && found < 2; k++) begin
    int w;
    int r;
    int e;
    tb.u_drv.exact_find(CL_STAGE, u_prog.ip_key(u_prog.ips[k]), w, r, e);
    if (w == 0 || w == 1) begin
      if (found == 0) begin
        way = w;
        exact_rows[0] = r;
        exact_ips[0] = k;
        found = 1;
      end else if (w == way && r != exact_rows[0]) begin
        exact_rows[1] = r;
        exact_ips[1] = k;
        found = 2;
      end
    end
  end
  expect_that(found == 2, "no two stage 1 keys in two rows of one way");
  if (found == 2) begin
    cl_focus = '{exact_ips[0], exact_ips[1]};
    for (int n = 0; n < CL_MAX_ROUNDS && (n < CL_ROUNDS || both_exact < CL_MIN_BOTH); n++) begin
      int unsigned first_index;
      int unsigned addr[2];
      for (int k = 0; k < 2; k++) begin
        addr[k] = (way << EXACT_ROW_W) | exact_rows[k];
        for (int e = 0; e < EXACT_ENTRIES_PER_ROW; e++) begin
          entries[k][e] = tb.u_drv.exact_get(CL_STAGE, way, exact_rows[k], e);
        end
      end
      repeat (200 + (11 * n) % 40 + $urandom_range(3, 0)) @(posedge tb.clk);
      first_index = cl_clears.size();
      cl_clear_pair(TBL_EXACT, addr[0], addr[1], 10, n % 4, n % 2 == 1);
      pairs++;
      cl_tally(first_index, met_exact, both_exact);
      for (int k = 0; k < 2; k++) tb.u_drv.exact_row_forget(CL_STAGE, way, exact_rows[k]);

      // the keys of the first row must miss, and the row read zero
      expect_that(tb.u_sb.model.exact_ram[CL_STAGE][way][exact_rows[0]] == '0,
                  "the model kept the cleared exact row");
      tb.u_drv.table_read(CL_STAGE, TBL_EXACT, 16'(addr[0]), 10, 1'b0, data);
      tb.u_drv.table_read(CL_STAGE, TBL_EXACT, 16'(addr[1]), 10, 1'b0, data);
      cl_report("exact way", n);
      repeat (100) @(posedge tb.clk);
      for (int k = 0; k < 2; k++) begin
        tb.u_drv.exact_row_write(CL_STAGE, way, exact_rows[k], entries[k][0], entries[k][1]);
      end
    end
  end
  repeat (200) @(posedge tb.clk);
  cl_feeding = 1'b0;
  tb.u_drv.wait_cmd_idle();
  drain();
  cl_watch = 1'b0;

  $display(
      "test: %0d read-and-clear pairs, idle clock claimed behind %0d action-data clears (%0d pairs both) and %0d exact clears (%0d pairs both), %0d headers with a second pass and %0d without",
      pairs, met_data, both_data, met_exact, both_exact, cl_sent_two_pass, cl_sent_one_pass);
  $display("test: a command write reaches the parser input in %0d clocks or more", cl_latency);
  expect_that(cl_sent_two_pass > 10 * cl_sent_one_pass,
              "fewer than ten in eleven headers take a second pass");
  expect_that(both_data >= CL_MIN_BOTH, $sformatf(
              "only %0d action-data pairs met a second pass at both clears", both_data));
  expect_that(both_exact >= CL_MIN_BOTH, $sformatf(
              "only %0d exact pairs met a second pass at both clears", both_exact));
  check_counters();
  finish(CL_CALIBRATION + 1000);
endtask

task automatic dispatch_clear_lost(input string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "clear_lost": test_clear_lost();
    default: found = 1'b0;
  endcase
endtask
