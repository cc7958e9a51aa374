localparam int unsigned RR_RESPONSE = 17;
localparam int unsigned RR_GLOBAL = 0;
localparam int unsigned RR_PARSER = 1;
localparam int unsigned RR_STAGE0 = 2;
localparam int unsigned RR_DEPARSER = RR_STAGE0 + NUM_STAGES;
localparam int unsigned RR_DIGEST = RR_DEPARSER + 1;
localparam int unsigned RR_UNITS = RR_DIGEST + 1;
localparam logic [31:0] RR_RATE_RESET = 32'h0001_0000;
localparam logic [1:0] RR_OKAY = 2'b00;

bit                 rr_watch = 1'b0;
bit                 rr_release = 1'b0;
longint             rr_aw_q               [       $];
longint             rr_w_q                [       $];
longint             rr_ar_q               [       $];
longint             rr_b_q                [       $];
longint             rr_r_q                [       $];
longint             rr_reset_clocks = 0;
longint             rr_release_clocks = 0;
longint             rr_offered = 0;
longint             rr_credit_pulses = 0;
longint             rr_faults = 0;
int unsigned        rr_cases = 0;
logic        [31:0] rr_value_now          [RR_UNITS];
logic        [11:0] rr_emit_offset;

function automatic void rr_fault(string msg);
  test_errors++;
  rr_faults++;
  if (rr_faults <= 20) $error("test: %s (cycle %0d)", msg, tb.cycle);
endfunction

function automatic void rr_level(logic value, logic expected, string name, string when);
  test_checks++;
  if (value !== expected) rr_fault($sformatf("%s is %b %s", name, value, when));
endfunction

function automatic void rr_clear();
  rr_aw_q.delete();
  rr_w_q.delete();
  rr_ar_q.delete();
  rr_b_q.delete();
  rr_r_q.delete();
endfunction

// ports in reset and in the first clock after it, and the clock of every handshake
always @(posedge tb.clk) begin
  if (rr_watch && !tb.rst_n) begin
    rr_reset_clocks++;
    rr_release = 1'b1;
    if (tb.axil_awvalid && tb.axil_wvalid && tb.axil_arvalid && tb.hdr_valid) rr_offered++;
    if (tb.tm_credit === 1'b1) rr_credit_pulses++;
    rr_level(tb.axil_awready, 1'b0, "o_axil_awready", "in reset");
    rr_level(tb.axil_wready, 1'b0, "o_axil_wready", "in reset");
    rr_level(tb.axil_arready, 1'b0, "o_axil_arready", "in reset");
    rr_level(tb.axil_bvalid, 1'b0, "o_axil_bvalid", "in reset");
    rr_level(tb.axil_rvalid, 1'b0, "o_axil_rvalid", "in reset");
    rr_level(tb.hdr_ready, 1'b0, "o_hdr_ready", "in reset");
    rr_level(tb.tm_valid, 1'b0, "o_tm_valid", "in reset");
    rr_level(tb.axis_tvalid, 1'b0, "o_axis_tvalid", "in reset");
    rr_level(tb.irq, 1'b0, "o_irq", "in reset");
    rr_clear();
  end else if (rr_watch) begin
    if (rr_release) begin
      rr_release = 1'b0;
      rr_release_clocks++;
      rr_level(tb.axil_awready, 1'b1, "o_axil_awready", "in the first clock after reset");
      rr_level(tb.axil_wready, 1'b1, "o_axil_wready", "in the first clock after reset");
      rr_level(tb.axil_arready, 1'b1, "o_axil_arready", "in the first clock after reset");
      rr_level(tb.axil_bvalid, 1'b0, "o_axil_bvalid", "in the first clock after reset");
      rr_level(tb.axil_rvalid, 1'b0, "o_axil_rvalid", "in the first clock after reset");
      rr_level(tb.hdr_ready, 1'b0, "o_hdr_ready", "in the first clock after reset");
      rr_level(tb.tm_valid, 1'b0, "o_tm_valid", "in the first clock after reset");
      rr_level(tb.axis_tvalid, 1'b0, "o_axis_tvalid", "in the first clock after reset");
      rr_level(tb.irq, 1'b0, "o_irq", "in the first clock after reset");
    end
    if (tb.axil_awvalid && tb.axil_awready) rr_aw_q.push_back(tb.cycle);
    if (tb.axil_wvalid && tb.axil_wready) rr_w_q.push_back(tb.cycle);
    if (tb.axil_arvalid && tb.axil_arready) rr_ar_q.push_back(tb.cycle);
    if (tb.axil_bvalid && tb.axil_bready) rr_b_q.push_back(tb.cycle);
    if (tb.axil_rvalid && tb.axil_rready) rr_r_q.push_back(tb.cycle);
  end
end

// a response of a dropped access would come with nothing outstanding
always @(negedge tb.clk) begin
  if (rr_watch && tb.rst_n) begin
    if (tb.axil_bvalid === 1'b1 && !tb.u_axil.write_busy)
      rr_fault("o_axil_bvalid with no write outstanding");
    if (tb.axil_rvalid === 1'b1 && !tb.u_axil.read_busy)
      rr_fault("o_axil_rvalid with no read outstanding");
  end
end

// units in ring order, one register each

function automatic string rr_name(int unsigned unit);
  if (unit == RR_GLOBAL) return "global";
  if (unit == RR_PARSER) return "parser";
  if (unit == RR_DEPARSER) return "deparser";
  if (unit == RR_DIGEST) return "digest";
  return $sformatf("stage %0d", unit - RR_STAGE0);
endfunction

function automatic logic [19:0] rr_addr(int unsigned unit);
  if (unit == RR_GLOBAL) return GLOBAL_BASE + 20'(REG_IRQ_EN);
  if (unit == RR_PARSER) return PARSER_BASE + 20'(PREG_CFG);
  if (unit == RR_DEPARSER) return DEPARSER_BASE + 20'(DREG_EMIT) + 20'(rr_emit_offset);
  if (unit == RR_DIGEST) return DIGEST_BASE + 20'(GREG_RATE);
  return STAGE_BASE + STAGE_STRIDE * 20'(unit - RR_STAGE0) + 20'(SREG_MISS_ACTION);
endfunction

function automatic logic [31:0] rr_mask(int unsigned unit);
  if (unit == RR_GLOBAL) return 32'h0000_007F;
  if (unit == RR_PARSER) return 32'h0000_FFFF;
  if (unit == RR_DEPARSER) return 32'h8000_FFFF;
  if (unit == RR_DIGEST) return 32'h00FF_FFFF;
  return 32'h000F_FF1F;
endfunction

function automatic logic [31:0] rr_reset_value(int unsigned unit);
  return (unit == RR_DIGEST) ? RR_RATE_RESET : 32'h0;
endfunction

// clock in which the unit meets an access, counted from its send clock. A global register
// is not on the ring, so its access is reset in the clock of its response.
function automatic int rr_position(int unsigned unit);
  if (unit == RR_GLOBAL) return 1;
  if (unit == RR_PARSER) return RR_RESPONSE - 16;
  if (unit == RR_DEPARSER) return RR_RESPONSE - 3;
  if (unit == RR_DIGEST) return RR_RESPONSE - 2;
  return RR_RESPONSE - 15 + int'(unit - RR_STAGE0);
endfunction

// units also reset in the clock before the access meets them, which for the parser would be
// the send clock itself
function automatic bit rr_before(int unsigned unit);
  return unit == RR_STAGE0 || unit == RR_STAGE0 + 1 || unit == RR_STAGE0 + 6 ||
      unit == RR_STAGE0 + NUM_STAGES - 1 || unit == RR_DEPARSER || unit == RR_DIGEST;
endfunction

function automatic bit rr_fresh(int unsigned unit, logic [31:0] value);
  return value != rr_reset_value(unit) && value != rr_value_now[unit];
endfunction

function automatic logic [31:0] rr_new_value(int unsigned unit);
  logic [31:0] value;
  value = rr_reset_value(unit);
  while (!rr_fresh(unit, value)) value = $urandom & rr_mask(unit);
  return value;
endfunction

function automatic bit rr_taken(bit write);
  if (write) return rr_aw_q.size() != 0 && rr_w_q.size() != 0;
  return rr_ar_q.size() != 0;
endfunction

// BFMs forget the access that the reset drops
function automatic void rr_bfm_idle();
  test_checks++;
  if (tb.u_axil.o_awvalid || tb.u_axil.o_wvalid || tb.u_axil.o_arvalid)
    rr_fault("an address or data channel still valid when the reset came");
  tb.u_axil.o_bready <= 1'b0;
  tb.u_axil.o_rready <= 1'b0;
  tb.u_axil.write_busy = 1'b0;
  tb.u_axil.read_busy  = 1'b0;
endfunction

// From the first clock after reset: a read of the register and a write of a new value,
// both taken in that clock, so the read goes first on the ring, then a read back. Called
// at the falling edge in reset or in the first clock after it.
task automatic rr_after(input int unsigned unit, input longint release_clock);
  /*verilator no_inline_task*/
  logic  [19:0] addr;
  logic  [31:0] value;
  logic  [31:0] first;
  logic  [31:0] back;
  logic  [31:0] credits;
  logic  [ 1:0] wresp;
  logic  [ 1:0] first_resp;
  logic  [ 1:0] back_resp;
  logic  [ 1:0] credits_resp;
  string        what;
  addr = rr_addr(unit);
  value = rr_new_value(unit);
  what = $sformatf("%s %05h after the reset ending in clock %0d", rr_name(unit), addr,
                   release_clock - 1);
  fork
    tb.u_axil.write(addr, value, 4'hF, wresp);
    begin
      tb.u_axil.read(addr, first, first_resp);
      tb.u_axil.read(addr, back, back_resp);
    end
  join
  tb.u_axil.read(GLOBAL_BASE + 20'(REG_CREDITS), credits, credits_resp);
  @(negedge tb.clk);

  // values and responses
  expect_that(
      first_resp == RR_OKAY && first == rr_reset_value(unit), $sformatf(
      "%s: read %08h resp %0d, reset value %08h", what, first, first_resp, rr_reset_value(unit)));
  expect_that(wresp == RR_OKAY, $sformatf("%s: write answered %0d", what, wresp));
  expect_that(back_resp == RR_OKAY && back == value, $sformatf(
              "%s: read back %08h resp %0d, written %08h", what, back, back_resp, value));
  expect_that(credits_resp == RR_OKAY && longint'(credits) == tb.u_tm.granted, $sformatf(
              "%s: CREDITS %0d resp %0d, %0d granted since reset",
              what,
              credits,
              credits_resp,
              tb.u_tm.granted
              ));
  if (wresp == RR_OKAY) tb.u_sb.model.reg_write(addr, value);
  rr_value_now[unit] = value;

  // handshakes in the first clock, and the ring free from it
  if (rr_aw_q.size() != 1 || rr_w_q.size() != 1 || rr_b_q.size() != 1 || rr_ar_q.size() != 3 ||
      rr_r_q.size() != 3) begin
    rr_fault($sformatf(
             "%s: %0d AW, %0d W, %0d B, %0d AR and %0d R handshakes, expected 1, 1, 1, 3, 3",
             what,
             rr_aw_q.size(),
             rr_w_q.size(),
             rr_b_q.size(),
             rr_ar_q.size(),
             rr_r_q.size()
             ));
    return;
  end
  expect_that(
      rr_aw_q[0] == release_clock && rr_w_q[0] == release_clock && rr_ar_q[0] == release_clock,
      $sformatf(
      "%s: AW, W and AR taken in clocks %0d, %0d and %0d", what, rr_aw_q[0], rr_w_q[0], rr_ar_q[0]
      ));
  if (unit == RR_GLOBAL) begin
    expect_that(rr_b_q[0] == rr_w_q[0] + 1, $sformatf(
                "%s: write response in clock %0d, taken in %0d", what, rr_b_q[0], rr_w_q[0]));
  end else begin
    longint write_response;
    longint back_response;
    write_response = rr_ar_q[0] + 2 * RR_RESPONSE;
    back_response  = ((rr_ar_q[1] > write_response) ? rr_ar_q[1] : write_response) + RR_RESPONSE;
    expect_that(
        rr_r_q[0] == rr_ar_q[0] + RR_RESPONSE && rr_b_q[0] == write_response &&
                    rr_r_q[1] == back_response,
        $sformatf(
        "%s: responses of the read, write and read back in clocks %0d, %0d, %0d, ring timing gives %0d, %0d, %0d",
        what,
        rr_r_q[0],
        rr_b_q[0],
        rr_r_q[1],
        rr_ar_q[0] + RR_RESPONSE,
        write_response,
        back_response
        ));
  end
endtask

// one clock of reset at the falling edge that starts it, with a credit pulse in it where the
// TM model had time to schedule one
task automatic rr_reset(input int unsigned unit);
  /*verilator no_inline_task*/
  longint release_clock;
  rr_bfm_idle();
  tb.u_tm.release_credit = 1'b1;
  tb.rst_n = 1'b0;
  release_clock = tb.cycle + 1;
  fork
    rr_after(unit, release_clock);
    begin
      @(negedge tb.clk);
      tb.rst_n = 1'b1;
      tb.u_drv.forget();
    end
  join
  tb.u_tm.extra_credit_at = -1;
endtask

// an access to the unit's register, and the reset placed by the ring timing from the clock in
// which it was taken
task automatic rr_case(input int unsigned unit, input bit write, input int offset);
  /*verilator no_inline_task*/
  logic   [19:0] addr;
  logic   [31:0] dropped;
  logic   [31:0] data;
  logic   [ 1:0] resp;
  longint        taken;
  longint        reset_clock;
  string         kind;
  kind = "read";
  if (write) kind = "write";
  addr    = rr_addr(unit);
  dropped = rr_new_value(unit);
  @(negedge tb.clk);
  rr_clear();
  fork
    begin
      fork
        begin
          if (write) tb.u_axil.write(addr, dropped, 4'hF, resp);
          else tb.u_axil.read(addr, data, resp);
        end
      join_none
      @(negedge tb.clk);
      while (!rr_taken(write)) @(negedge tb.clk);
      if (write) taken = (rr_aw_q[0] > rr_w_q[0]) ? rr_aw_q[0] : rr_w_q[0];
      else taken = rr_ar_q[0];
      reset_clock = taken + longint'(rr_position(unit) + offset);
      if (reset_clock > tb.cycle) tb.u_tm.extra_credit_at = reset_clock - 1;
      while (tb.cycle < reset_clock) @(negedge tb.clk);
      disable fork;
    end
  join
  expect_that(tb.cycle == reset_clock, $sformatf(
              "stimulus: %s of %05h taken in clock %0d, reset due in clock %0d came in %0d",
              kind,
              addr,
              taken,
              reset_clock,
              tb.cycle
              ));
  expect_that(rr_b_q.size() == 0 && rr_r_q.size() == 0, $sformatf(
              "stimulus: %s of %05h answered before the reset in clock %0d", kind, addr, tb.cycle));
  $display(
      "test: reset_ring %s of %s %05h taken in clock %0d, reset in clock %0d (%0d from its meeting)",
      kind, rr_name(unit), addr, taken, tb.cycle, offset);
  rr_cases++;
  rr_reset(unit);
endtask

task automatic test_reset_ring();
  /*verilator no_inline_task*/
  int unsigned power_clocks = length_arg("rr_power_clocks", 1);
  int unsigned planned = 0;
  longint      start_cycle;
  tb.u_axil.max_delay = 0;
  tb.u_axil.ready_pct = 100;
  tb.u_src.gap_pct = 0;
  tb.u_sink.ready_pct = 100;
  tb.u_tm.grant_enable = 1'b0;
  rr_emit_offset = 12'(4 * $urandom_range(EMIT_ENTRIES - 1, 0));
  foreach (rr_value_now[unit]) rr_value_now[unit] = rr_reset_value(unit);
  rr_watch = 1'b1;

  // power-up from the random start state, reset low from time 0, with the TM model's credit
  // for the first clock after it set in the last reset clock
  if (power_clocks > 1) begin
    repeat (power_clocks - 1) @(posedge tb.clk);
    @(negedge tb.clk);
  end
  tb.u_tm.release_credit = 1'b1;
  @(posedge tb.clk);
  @(negedge tb.clk);
  tb.rst_n = 1'b1;
  tb.u_drv.forget();
  $display("test: reset_ring power-up reset of %0d clock, first clock after it %0d", power_clocks,
           tb.cycle);
  rr_after(RR_DIGEST, tb.cycle);
  tb.u_drv.rd_expect(GLOBAL_BASE + 20'(REG_ID), tb.u_sb.model.id_value());

  // a header offered in every reset clock, never taken with the ingress disabled
  tb.u_src.push(u_prog.mixed_packet());

  // each unit in ring order, a write then a read
  start_cycle = tb.cycle;
  for (int unsigned unit = 0; unit < RR_UNITS; unit++) begin
    int first_offset;
    int last_offset;
    first_offset = rr_before(unit) ? -1 : 0;
    last_offset  = (unit == RR_GLOBAL) ? 0 : 1;
    for (int kind = 1; kind >= 0; kind--) begin
      for (int offset = first_offset; offset <= last_offset; offset++) begin
        rr_case(unit, 1'(kind), offset);
        planned++;
      end
    end
  end
  $display("test: reset_ring %0d resets on ring accesses in %0d clocks", rr_cases,
           tb.cycle - start_cycle);
  tb.u_drv.rd_expect(GLOBAL_BASE + 20'(REG_ID), tb.u_sb.model.id_value());

  // what the stimulus reached
  expect_that(rr_cases == planned && tb.u_sb.resets == rr_cases + 1, $sformatf(
              "%0d resets seen, %0d cases and the power-up reset planned", tb.u_sb.resets, planned
              ));
  expect_that(rr_reset_clocks == power_clocks + rr_cases, $sformatf(
              "%0d reset clocks, %0d expected", rr_reset_clocks, power_clocks + rr_cases));
  expect_that(rr_release_clocks == rr_cases + 1, $sformatf(
              "%0d first clocks after reset checked", rr_release_clocks));
  expect_that(rr_offered == rr_cases, $sformatf(
              "stimulus: a write, a read and a header offered in %0d of %0d reset clocks",
              rr_offered,
              rr_cases
              ));
  expect_that(rr_credit_pulses > 0, "stimulus: no credit pulse in reset");
  expect_that(tb.u_src.accepted == 0, $sformatf(
              "%0d headers accepted with the ingress disabled", tb.u_src.accepted));
  $display("test: reset_ring %0d reset clocks checked, %0d with a credit pulse", rr_reset_clocks,
           rr_credit_pulses);
  tb.u_src.send_q.delete();
  rr_watch = 1'b0;
  finish(0);
endtask

task automatic dispatch_reset_ring(input string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "reset_ring": test_reset_ring();
    default: found = 1'b0;
  endcase
endtask
