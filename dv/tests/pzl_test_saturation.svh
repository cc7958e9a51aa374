localparam int unsigned SAT_OVER = 3;
localparam logic [15:0] SAT_PAST_END = 16'd1024;
localparam int unsigned SAT_METER_STAGE = 4;
localparam logic [11:0] SAT_HOLE_READ = 12'h060;
localparam logic [3:0] SAT_BAD_OP = 4'd6;

longint sat_answer_errors = 0;
longint sat_edge_ar = -1;
longint cr_answer_edge = -1;

always @(posedge tb.clk) begin
  if (tb.rst_n === 1'b1 && tb.axil_arvalid === 1'b1 && tb.axil_arready === 1'b1)
    sat_edge_ar = tb.cycle;
end

// a header that breaks the interface rules, in three ways in turn
function automatic hdr_in_t sat_bad_header(int unsigned index);
  hdr_in_t h;
  h.data = '0;
  h.data[31:0] = 32'(index);
  h.port = 9'(index % 64);
  h.timestamp = 48'(2 * index + 1);
  h.pkt_len = 14'd64;
  case (index % 3)
    0: h.byte_count = 9'd0;
    1: h.byte_count = 9'(257 + index % 255);
    default: begin
      h.pkt_len = 14'(1 + index % 60);
      h.byte_count = 9'(h.pkt_len + 1);
    end
  endcase
  return h;
endfunction

function automatic logic [31:0] sat_refused_ctrl();
  return (32'(1) << CTRL_ENABLE_BIT) | (32'(!tb.u_sb.model.deep_mode()) << CTRL_DEEP_BIT);
endfunction

function automatic void sat_answer(logic [1:0] resp, logic [1:0] expected, err_source_e source);
  if (resp != expected) begin
    sat_answer_errors++;
    if (sat_answer_errors <= 10)
      $error("test: %s access answered %0d, expected %0d", source.name(), resp, expected);
  end else if (expected == RESP_SLVERR) begin
    tb.u_sb.model.raise_error(source);
  end
endfunction

// one error of a source, as fast as its port takes them
task automatic sat_one(input err_source_e source, input int unsigned index);
  logic [ 1:0] resp;
  logic [31:0] data;
  case (source)
    ESRC_REFUSED: begin
      tb.u_axil.write(GLOBAL_BASE + 20'(REG_CTRL), sat_refused_ctrl(), 4'hF, resp);
      sat_answer(resp, RESP_SLVERR, source);
    end
    ESRC_UNCLAIMED: begin
      tb.u_axil.write(GLOBAL_BASE + 20'(REG_CMD), eh_cmd(OP_WRITE, SAT_METER_STAGE, TBL_METER),
                      4'hF, resp);
      sat_answer(resp, EH_RESP_OKAY, source);
    end
    ESRC_BAD_CMD: begin
      tb.u_axil.write(GLOBAL_BASE + 20'(REG_CMD), eh_cmd(SAT_BAD_OP, 1, TBL_ACTION_DATA), 4'hF,
                      resp);
      sat_answer(resp, RESP_SLVERR, source);
    end
    ESRC_BAD_ACCESS: begin
      tb.u_axil.read(GLOBAL_BASE + 20'(SAT_HOLE_READ), data, resp);
      sat_answer(resp, RESP_SLVERR, source);
    end
    ESRC_BAD_HDR: begin
      while (tb.u_src.send_q.size() >= 16) @(posedge tb.clk);
      send(sat_bad_header(index));
    end
    default: ;
  endcase
endtask

// credits returned one per clock while the block holds the maximum
task automatic sat_credits(input int unsigned overflows);
  @(negedge tb.clk);
  tb.u_tm.grant_enable = 1'b1;
  tb.u_tm.credit_pct   = 100;
  tb.u_tm.free_places += CREDITS_MAX - tb.u_sb.model.credits + overflows;
  wait (tb.u_tm.free_places == 0);
  repeat (10) @(posedge tb.clk);
endtask

task automatic sat_drive(input err_source_e source, input int unsigned count);
  if (source == ESRC_CREDIT_OVF) sat_credits(count);
  else for (int unsigned i = 0; i < count; i++) sat_one(source, i);
endtask

function automatic bit sat_selected(string list, err_source_e source);
  string name;
  name = source.name();
  name = name.substr(5, name.len() - 1).tolower();
  if (list == "all") return 1'b1;
  for (int i = 0; i + name.len() <= list.len(); i++) begin
    if (list.substr(i, i + name.len() - 1) == name) return 1'b1;
  end
  return 1'b0;
endfunction

task automatic sat_read_counter(input err_source_e source, input logic [31:0] expected,
                                input string where);
  logic [31:0] value;
  tb.u_drv.rd(GLOBAL_BASE + 20'(err_counter_offset(source)), value);
  expect_that(value == expected, $sformatf(
              "%s: %s reads %0d, expected %0d", where, source.name(), value, expected));
endtask

// every selected counter driven past 65,535, then cleared and counted again
task automatic test_err_saturation();
  /*verilator no_inline_task*/
  string list;
  err_source_e sources[$];
  longint started;
  if (!$value$plusargs("sat=%s", list)) list = "all";
  sources = '{
      ESRC_REFUSED,
      ESRC_UNCLAIMED,
      ESRC_CREDIT_OVF,
      ESRC_BAD_HDR,
      ESRC_BAD_CMD,
      ESRC_BAD_ACCESS
  };
  eh_watch = 1'b1;
  start(256, 100, 0, 0, 100);
  tb.u_tm.hold_min = 0;
  tb.u_tm.hold_max = 0;
  tb.u_axil.max_delay = 0;
  tb.u_axil.ready_pct = 100;
  tb.u_drv.set_ctrl(1'b1, 1'b0, 4'd0);
  tb.u_sb.new_program(LATENCY_SHALLOW);
  tb.u_drv.wr(GLOBAL_BASE + 20'(REG_CMD_ADDR), 32'(SAT_PAST_END));
  tb.u_drv.wr(GLOBAL_BASE + 20'(REG_IRQ_EN), 32'h7F);
  eh_check("before saturation");
  started = tb.cycle;

  // credits first, so that the bad headers do not take the ones that overflow
  fork
    begin
      if (sat_selected(list, ESRC_CREDIT_OVF)) sat_drive(ESRC_CREDIT_OVF, ERR_COUNT_MAX + SAT_OVER);
      if (sat_selected(list, ESRC_BAD_HDR)) sat_drive(ESRC_BAD_HDR, ERR_COUNT_MAX + SAT_OVER);
    end
    begin
      foreach (sources[i]) begin
        if (sources[i] inside {ESRC_REFUSED, ESRC_UNCLAIMED, ESRC_BAD_CMD} && sat_selected(
                list, sources[i]
            ))
          sat_drive(sources[i], ERR_COUNT_MAX + SAT_OVER);
      end
    end
    if (sat_selected(list, ESRC_BAD_ACCESS)) sat_drive(ESRC_BAD_ACCESS, ERR_COUNT_MAX + SAT_OVER);
  join
  drain(400000);
  repeat (EH_SETTLE) @(posedge tb.clk);
  $display("test: %s driven %0d times each in %0d clocks", list, ERR_COUNT_MAX + SAT_OVER,
           tb.cycle - started);
  expect_that(sat_answer_errors == 0, $sformatf("%0d accesses answered wrongly", sat_answer_errors
              ));

  // held at the maximum
  foreach (sources[i]) begin
    if (sat_selected(list, sources[i])) sat_read_counter(sources[i], ERR_COUNT_MAX, "saturated");
  end
  eh_check("saturated");
  foreach (sources[i]) if (sat_selected(list, sources[i])) sat_drive(sources[i], 2);
  drain();
  repeat (EH_SETTLE) @(posedge tb.clk);
  foreach (sources[i]) begin
    if (sat_selected(list, sources[i]))
      sat_read_counter(sources[i], ERR_COUNT_MAX, "two more errors");
  end
  eh_check("saturated, two more errors");

  // cleared, then counting from zero
  foreach (sources[i]) begin
    if (!sat_selected(list, sources[i])) continue;
    tb.u_drv.wr(GLOBAL_BASE + 20'(EREG_CLEAR), 32'(1) << sources[i]);
    sat_read_counter(sources[i], 0, "cleared");
    sat_drive(sources[i], 1);
    drain();
    repeat (EH_SETTLE) @(posedge tb.clk);
    sat_read_counter(sources[i], 1, "cleared, one error");
  end
  eh_check("cleared");
  check_counters();
  finish(0);
endtask

// one error at edge at: the credit, the header or the request is taken there
task automatic cr_fire(input err_source_e source, input longint at, output longint taken);
  logic [ 1:0] resp;
  logic [31:0] data;
  taken = -1;
  case (source)
    ESRC_CREDIT_OVF: begin
      tb.u_tm.extra_credit_at = at - 1;
      while (tb.cycle <= at) @(negedge tb.clk);
      taken = eh_edge_credit;
    end
    ESRC_BAD_HDR: begin
      while (tb.cycle < at - 1) @(negedge tb.clk);
      send(sat_bad_header($urandom));
      while (tb.cycle <= at) @(negedge tb.clk);
      taken = tb.u_src.last_accept;
    end
    ESRC_BAD_ACCESS: begin
      while (tb.cycle < at) @(negedge tb.clk);
      tb.u_axil.read(GLOBAL_BASE + 20'(SAT_HOLE_READ), data, resp);
      taken = sat_edge_ar;
    end
    default: begin
      logic [31:0] value;
      logic [19:0] addr;
      addr  = GLOBAL_BASE + 20'(REG_CMD);
      value = eh_cmd(OP_WRITE, SAT_METER_STAGE, TBL_METER);
      if (source == ESRC_REFUSED) begin
        addr  = GLOBAL_BASE + 20'(REG_CTRL);
        value = sat_refused_ctrl();
      end else if (source == ESRC_BAD_CMD) begin
        value = eh_cmd(SAT_BAD_OP, 1, TBL_ACTION_DATA);
      end
      while (tb.cycle < at) @(negedge tb.clk);
      tb.u_axil.write(addr, value, 4'hF, resp);
      cr_answer_edge = tb.cycle;
      taken = eh_edge_aw > eh_edge_w ? eh_edge_aw : eh_edge_w;
    end
  endcase
endtask

// W1C of ERR_STATUS or a write of ERR_CLEAR, taken at edge at
task automatic cr_clear(input logic [11:0] offset, input err_source_e source, input longint at,
                        output longint taken);
  logic [1:0] resp;
  while (tb.cycle < at) @(negedge tb.clk);
  tb.u_axil.write(GLOBAL_BASE + 20'(offset), 32'(1) << source, 4'hF, resp);
  cr_answer_edge = tb.cycle;
  taken = eh_edge_aw > eh_edge_w ? eh_edge_aw : eh_edge_w;
  expect_that(resp == EH_RESP_OKAY, $sformatf("clear write %03h answered %0d", offset, resp));
endtask

task automatic cr_quiet(input err_source_e source);
  if (source == ESRC_UNCLAIMED) tb.u_drv.wait_cmd_idle();
  repeat (EH_SETTLE) @(posedge tb.clk);
endtask

// edges from the port event of an error to o_irq rising, and from it to its write answer
task automatic cr_raise_lag(input err_source_e source, output int raise_lag, output int answer_lag);
  longint at;
  longint taken;
  eh_clear_all();
  tb.u_drv.wr(GLOBAL_BASE + 20'(REG_IRQ_EN), 32'(1) << source);
  repeat (20) @(posedge tb.clk);
  @(negedge tb.clk);
  at = tb.cycle + 4;
  eh_edge_irq_rise = -1;
  cr_answer_edge = -1;
  cr_fire(source, at, taken);
  answer_lag = int'(cr_answer_edge - taken);
  cr_quiet(source);
  raise_lag = int'(eh_edge_irq_rise - taken);
  expect_that(
      taken == at && eh_edge_irq_rise > taken, $sformatf(
      "%s: taken at %0d for %0d, o_irq rose at %0d", source.name(), taken, at, eh_edge_irq_rise));
  tb.u_drv.wr(GLOBAL_BASE + 20'(REG_IRQ_EN), 32'h0);
endtask

// edges from a W1C write being taken to o_irq falling
task automatic cr_clear_lag(output int clear_lag, output int answer_lag);
  longint at;
  longint taken;
  cr_fire(ESRC_BAD_ACCESS, tb.cycle + 2, taken);
  tb.u_sb.model.raise_error(ESRC_BAD_ACCESS);
  tb.u_drv.wr(GLOBAL_BASE + 20'(REG_IRQ_EN), 32'(1) << ESRC_BAD_ACCESS);
  repeat (20) @(posedge tb.clk);
  @(negedge tb.clk);
  at = tb.cycle + 4;
  eh_edge_irq_fall = -1;
  cr_clear(REG_ERR_STATUS, ESRC_BAD_ACCESS, at, taken);
  answer_lag = int'(cr_answer_edge - taken);
  repeat (20) @(posedge tb.clk);
  clear_lag = int'(eh_edge_irq_fall - taken);
  expect_that(taken == at && eh_edge_irq_fall >= taken, $sformatf(
              "W1C taken at %0d for %0d, o_irq fell at %0d", taken, at, eh_edge_irq_fall));
  tb.u_sb.model.err_status[ESRC_BAD_ACCESS] = 1'b0;
  tb.u_drv.wr(GLOBAL_BASE + 20'(REG_IRQ_EN), 32'h0);
endtask

// one error and one clear, the clear taken offset edges after the error's port event
task automatic cr_trial(input err_source_e source, input logic [11:0] clear_reg, input int offset,
                        output bit lined_up, output logic [31:0] status, output logic [31:0] count);
  longint base;
  longint fire_at;
  longint clear_at;
  longint fired;
  longint cleared;
  eh_clear_all();
  repeat (10) @(posedge tb.clk);
  @(negedge tb.clk);
  base = tb.cycle + 6;
  fire_at = offset < 0 ? base - offset : base;
  clear_at = fire_at + offset;
  fork
    cr_fire(source, fire_at, fired);
    cr_clear(clear_reg, source, clear_at, cleared);
  join
  cr_quiet(source);
  lined_up = fired == fire_at && cleared == clear_at;
  tb.u_drv.rd(GLOBAL_BASE + 20'(REG_ERR_STATUS), status);
  tb.u_drv.rd(GLOBAL_BASE + 20'(err_counter_offset(source)), count);
endtask

// an error in the clock of its W1C stays set, and one in the clock of ERR_CLEAR is counted
task automatic cr_source(input err_source_e source, input int clear_lag, input int clear_answer,
                         output int meeting, output bit reachable, output bit reached);
  int raise_lag;
  int answer_lag;
  int offsets[$];
  bit by_write;
  cr_raise_lag(source, raise_lag, answer_lag);
  meeting   = raise_lag - clear_lag;
  by_write  = source inside {ESRC_REFUSED, ESRC_UNCLAIMED, ESRC_BAD_CMD};
  reached   = 1'b0;

  // an error raised by a write meets a clear only outside that write's own handshake
  reachable = !by_write || meeting > answer_lag || meeting < -clear_answer;
  for (int offset = meeting - 2; offset <= meeting + 2; offset++) offsets.push_back(offset);
  if (by_write) begin
    // one write at a time: the clear follows the error's answer or precedes it with its own
    offsets = offsets.find(x) with (x > answer_lag || x < -clear_answer);
    offsets.push_back(answer_lag + 1);
    offsets.push_back(answer_lag + 2);
    offsets.push_back(-clear_answer - 1);
    offsets.push_back(-clear_answer - 2);
    offsets = offsets.unique();
  end
  $display(
      "test: %s raises o_irq %0d edges after its port event, meets a clear taken %0d edges later",
      source.name(), raise_lag, meeting);
  foreach (offsets[i]) begin
    logic [31:0] status;
    logic [31:0] count;
    bit          lined_up;
    bit          kept;
    kept = offsets[i] <= meeting;
    cr_trial(source, REG_ERR_STATUS, offsets[i], lined_up, status, count);
    expect_that(lined_up, $sformatf(
                "%s: W1C %0d edges after the error could not be lined up", source.name(), offsets[i]
                ));
    expect_that(status[source] == kept && count == 1, $sformatf(
                "%s: W1C %0d edges after the error: bit %0d counter %0d, expected %0d and 1",
                source.name(),
                offsets[i],
                status[source],
                count,
                kept
                ));
    cr_trial(source, EREG_CLEAR, offsets[i], lined_up, status, count);
    expect_that(
        lined_up, $sformatf(
        "%s: ERR_CLEAR %0d edges after the error could not be lined up", source.name(), offsets[i]
        ));
    expect_that(status[source] && count == 32'(kept), $sformatf(
                "%s: ERR_CLEAR %0d edges after the error: bit %0d counter %0d, expected 1 and %0d",
                source.name(),
                offsets[i],
                status[source],
                count,
                kept
                ));
    if (offsets[i] == meeting && lined_up) reached = 1'b1;
    tb.u_sb.model.err_status[source] = 1'b1;
    tb.u_sb.model.err_count[source]  = count;
  end
  expect_that(reached || !reachable, $sformatf(
              "%s: the clear was never lined up with the error's own clock", source.name()));
  eh_check($sformatf("%s clears", source.name()));
endtask

task automatic test_err_clear_race();
  /*verilator no_inline_task*/
  err_source_e sources[$];
  int clear_lag;
  int clear_answer;
  string summary;
  sources = '{
      ESRC_REFUSED,
      ESRC_UNCLAIMED,
      ESRC_CREDIT_OVF,
      ESRC_BAD_HDR,
      ESRC_BAD_CMD,
      ESRC_BAD_ACCESS
  };
  eh_watch = 1'b1;
  start(256, 100, 0, 0, 100);
  tb.u_tm.hold_min = 0;
  tb.u_tm.hold_max = 0;
  tb.u_axil.max_delay = 0;
  tb.u_axil.ready_pct = 100;
  tb.u_drv.set_ctrl(1'b1, 1'b0, 4'd0);
  tb.u_sb.new_program(LATENCY_SHALLOW);
  tb.u_drv.wr(GLOBAL_BASE + 20'(REG_CMD_ADDR), 32'(SAT_PAST_END));
  sat_credits(0);
  tb.u_drv.rd_expect(GLOBAL_BASE + 20'(REG_CREDITS), 32'(CREDITS_MAX));
  cr_clear_lag(clear_lag, clear_answer);
  $display("test: o_irq falls %0d edges after a W1C is taken, answered after %0d", clear_lag,
           clear_answer);
  summary = "";
  foreach (sources[i]) begin
    int meeting;
    bit reachable;
    bit reached;
    cr_source(sources[i], clear_lag, clear_answer, meeting, reachable, reached);
    summary = {
      summary,
      $sformatf(
          " %s:%0d:%s",
          sources[i].name(),
          meeting,
          reached ? "met" : (reachable ? "not met" : "unreachable")
      )
    };
  end
  $display("test: same-clock clears%s", summary);
  drain();
  check_counters();
  finish(0);
endtask
