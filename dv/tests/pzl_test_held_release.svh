localparam int unsigned HR_STAGE = 6;
localparam int HR_FIRST_OFFSET = -4;
localparam int HR_LAST_OFFSET = 3;
localparam int unsigned HR_RING_DELAY = 17;
localparam int unsigned HR_HEADERS = 20;

logic        [11:0] hr_regs          [$] = '{SREG_TERN_RANGE, SREG_NEXT_TABLE, SREG_SALU + 12'h07C};

bit                 hr_on = 1'b0;
bit                 hr_r_wait = 1'b0;
longint             hr_r_first = -1;
int unsigned        hr_serial = 0;
longint             hr_latency = -1;

// results
int unsigned        hr_trials = 0;
int unsigned        hr_polls = 0;
int unsigned        hr_bad = 0;
int unsigned        hr_early_old = 0;
int unsigned        hr_early_new = 0;
int unsigned        hr_behind = 0;

// first clock of each read response
always @(posedge tb.clk) begin
  if (hr_on && tb.rst_n) begin
    if (tb.axil_rvalid && !hr_r_wait) hr_r_first = tb.cycle;
    hr_r_wait = tb.axil_rvalid && !tb.axil_rready;
  end
end

function automatic string hr_reg_name(logic [11:0] offset);
  case (offset)
    SREG_TERN_RANGE: return "TERN_RANGE";
    SREG_NEXT_TABLE: return "NEXT_TABLE";
    SREG_SALU + 12'h07C: return "SALU_OPER[1][3]";
    default: return $sformatf("stage register %03h", offset);
  endcase
endfunction

// An odd multiplier keeps consecutive values distinct in every field of at least 8 bits.
function automatic logic [31:0] hr_next_value();
  hr_serial++;
  return hr_serial * 32'h0B07_1D35 + 32'h0102_0304;
endfunction

function automatic void hr_check(bit ok, string msg);
  if (!ok) hr_bad++;
  expect_that(ok, {"held release: ", msg});
endfunction

// a stage register read with its address handshake aimed at one clock
task automatic hr_ring_read_at(input logic [19:0] addr, input longint target,
                               output logic [31:0] value, output logic [1:0] resp,
                               output longint ar, output longint response);
  /*verilator no_inline_task*/
  if (tb.cycle > target)
    hr_check(1'b0, $sformatf(
             "read of %05h aimed at clock %0d, already at %0d", addr, target, tb.cycle));
  while (tb.cycle < target) @(negedge tb.clk);
  tb.u_axil.read(addr, value, resp);
  @(negedge tb.clk);
  ar = sp_ar_clock;
  response = hr_r_first;
endtask

// ring grants of the held write, asking at the release clock, and the read
function automatic void hr_sends(input longint release_clock, input longint target,
                                 output longint write_send, output longint read_send);
  if (target <= release_clock) begin
    read_send  = target;
    write_send = release_clock;
    if (write_send < read_send + HR_RING_DELAY) write_send = read_send + HR_RING_DELAY;
  end else begin
    write_send = release_clock;
    read_send  = target;
    if (read_send < write_send + HR_RING_DELAY) read_send = write_send + HR_RING_DELAY;
  end
endfunction

// flip, shadow write held by it, STATUS polls and one ring read aimed near the release
task automatic hr_trial(input logic [11:0] offset, input int read_offset);
  /*verilator no_inline_task*/
  logic        [19:0] addr;
  logic        [31:0] held_value;
  logic        [31:0] before_flip;
  logic        [31:0] after_flip;
  logic        [31:0] written;
  logic        [31:0] value;
  logic        [ 1:0] resp;
  longint             cmd_check;
  longint             cmd_response;
  longint             slot;
  longint             release_clock;
  longint             target;
  longint             first_poll;
  longint             write_check;
  longint             write_response;
  longint             write_send;
  longint             read_send;
  longint             ar;
  longint             read_response;
  int unsigned        slots_seen;
  longint             flips_before;
  bit                 write_done;
  string              name;
  if (read_offset < 0) name = $sformatf("%s, read at R-%0d", hr_reg_name(offset), -read_offset);
  else name = $sformatf("%s, read at R+%0d", hr_reg_name(offset), read_offset);
  addr = tb.u_drv.stage_addr(HR_STAGE, offset);

  // shadow that the flip makes active
  tb.u_drv.stage_write(HR_STAGE, offset, hr_next_value());
  before_flip = tb.u_sb.model.reg_read(addr);
  held_value  = hr_next_value();

  // flip of the stage, its response clock B
  tb.u_drv.wr(GLOBAL_BASE + 20'(REG_CMD_ADDR), 32'(1 << HR_STAGE));
  slots_seen   = sp_ctrl_clocks.size();
  flips_before = tb.u_sb.flips;
  @(negedge tb.clk);
  sp_r = -1;
  sp_b_track = 1'b1;
  tb.u_drv.wr(GLOBAL_BASE + 20'(REG_CMD), 32'(OP_FLIP) << CMD_OP_LSB);
  @(negedge tb.clk);
  sp_b_track = 1'b0;
  cmd_check = (sp_aw_clock > sp_w_clock) ? sp_aw_clock : sp_w_clock;
  cmd_response = sp_r;
  tb.u_drv.active_bank[HR_STAGE] = !tb.u_drv.active_bank[HR_STAGE];

  // new shadow written at once, held by the flip
  sp_r = -1;
  sp_b_track = 1'b1;
  write_done = 1'b0;
  fork
    begin
      tb.u_drv.stage_write(HR_STAGE, offset, held_value);
      write_done = 1'b1;
    end
  join_none

  sp_slot_clock(slots_seen, slot);
  sp_flip_clock.push_back(slot);
  sp_flip_mask.push_back(12'(1 << HR_STAGE));
  release_clock = slot + hr_latency - 6;
  target = release_clock + read_offset;
  hr_check(cmd_response == cmd_check + 1 && slot == cmd_response + 1, $sformatf(
           "%s: flip checked in clock %0d, response in %0d, slot in %0d",
           name,
           cmd_check,
           cmd_response,
           slot
           ));

  // STATUS every other clock, the last poll two clocks before the ring read
  first_poll = target - 2;
  while (first_poll - 2 > tb.cycle) first_poll -= 2;
  for (longint t = first_poll; t <= target - 2; t += 2) begin
    sp_status_at(t, t < release_clock, t < release_clock);
    hr_polls++;
  end

  // the model has taken the flip and not yet the held write
  after_flip = tb.u_sb.model.reg_read(addr);
  hr_check(tb.u_sb.flips == flips_before + 1, $sformatf(
           "%s: %0d flip slots seen by the model, one issued", name, tb.u_sb.flips - flips_before));
  hr_ring_read_at(addr, target, value, resp, ar, read_response);
  wait (write_done);
  @(negedge tb.clk);
  sp_b_track = 1'b0;
  write_check = (sp_aw_clock > sp_w_clock) ? sp_aw_clock : sp_w_clock;
  write_response = sp_r;
  written = tb.u_sb.model.reg_read(addr);
  tb.u_drv.wait_cmd_idle();

  // values and clocks by the rules
  hr_sends(release_clock, target, write_send, read_send);
  if (write_send != release_clock) hr_behind++;
  hr_check(before_flip != after_flip && after_flip != written && before_flip != written, $sformatf(
           "%s: values %08h, %08h and %08h not distinct", name, before_flip, after_flip, written));
  hr_check(write_check < release_clock - HR_RING_DELAY, $sformatf(
           "%s: shadow write checked in clock %0d, release in %0d", name, write_check, release_clock
           ));
  hr_check(ar == target, $sformatf("%s: read handshake in clock %0d, aimed at %0d", name, ar, target
           ));
  hr_check(resp == 2'b00, $sformatf("%s: read answered %0d", name, resp));
  hr_check(read_response == read_send + HR_RING_DELAY, $sformatf(
           "%s: read response in clock %0d, rule gives %0d (sent in %0d)",
           name,
           read_response,
           read_send + HR_RING_DELAY,
           read_send
           ));
  hr_check(write_response == write_send + HR_RING_DELAY, $sformatf(
           "%s: write response in clock %0d, rule gives %0d (sent in %0d, release in %0d)",
           name,
           write_response,
           write_send + HR_RING_DELAY,
           write_send,
           release_clock
           ));
  if (target < release_clock) begin
    // either shadow bank while flip_pending reads 1, never the held value
    hr_check(value == before_flip || value == after_flip, $sformatf(
             "%s: %08h, rule gives %08h or %08h (shadow before or after the flip)",
             name,
             value,
             before_flip,
             after_flip
             ));
    if (value == before_flip) hr_early_old++;
    if (value == after_flip) hr_early_new++;
  end else if (target == release_clock) begin
    hr_check(value == after_flip, $sformatf(
             "%s: %08h, rule gives %08h (shadow after the flip)", name, value, after_flip));
  end else begin
    hr_check(value == written, $sformatf(
             "%s: %08h, rule gives %08h (the held write)", name, value, written));
  end
  hr_trials++;
  $display(
      "test: %s: slot %0d, release %0d, read %0d answered %0d with %08h, write checked %0d answered %0d",
      name, slot, release_clock, ar, read_response, value, write_check, write_response);
endtask

task automatic test_held_release();
  /*verilator no_inline_task*/
  longint accept;
  sp_active = 1'b1;
  hr_on = 1'b1;
  start(512, 100, 4, 0, 100);
  tb.u_axil.max_delay = 0;
  tb.u_axil.ready_pct = 100;
  tb.u_drv.set_ctrl(1'b1, 1'b0, 4'd0);
  tb.u_sb.new_program(tb.u_sb.model.program_latency());

  // initialization over and its STATUS poller gone
  while (tb.hdr_ready !== 1'b1) @(posedge tb.clk);
  repeat (150) @(posedge tb.clk);
  expect_that(tb.hdr_ready === 1'b1, "o_hdr_ready low with the ingress enabled and idle");
  for (int k = 0; k < NUM_STAGES; k++) sp_bank_start[k] = tb.u_drv.bank_active(k);
  @(negedge tb.clk);
  sp_watch = 1'b1;

  // L from a lone header at the ports
  send(u_prog.mixed_packet());
  drain();
  expect_that(
      sp_hdr_clocks.size() == 1 && sp_out_clocks.size() == 1, $sformatf(
      "lone header: %0d accepts and %0d outputs seen", sp_hdr_clocks.size(), sp_out_clocks.size()));
  accept = sp_hdr_clocks[0];
  hr_latency = sp_out_clocks[0] - accept;
  expect_that(
      hr_latency == longint'(tb.u_sb.model.program_latency()), $sformatf(
      "latency %0d at the ports, program latency %0d", hr_latency, tb.u_sb.model.program_latency()
      ));

  foreach (hr_regs[i])
    for (int read_offset = HR_FIRST_OFFSET; read_offset <= HR_LAST_OFFSET; read_offset++)
      hr_trial(hr_regs[i], read_offset);

  // headers behind the flips carry the banks they left
  for (int i = 0; i < HR_HEADERS; i++) send(u_prog.mixed_packet());
  drain();
  @(negedge tb.clk);
  sp_watch = 1'b0;

  $display("test: latency %0d, %0d trials, %0d STATUS polls, %0d writes sent behind a read",
           hr_latency, hr_trials, hr_polls, hr_behind);
  $display(
      "test: reads before the release returned the shadow before the flip %0d times, after it %0d times",
      hr_early_old, hr_early_new);
  expect_that(hr_trials == hr_regs.size() * (HR_LAST_OFFSET - HR_FIRST_OFFSET + 1),
              "trials missing");
  expect_that(hr_bad == 0, $sformatf("%0d trial checks against the rules", hr_bad));
  expect_that(sp_ctrl_clocks.size() == sp_cmds, $sformatf(
              "%0d clocks with o_hdr_ready low, %0d flip slots sent", sp_ctrl_clocks.size(), sp_cmds
              ));
  expect_that(sp_bank_bad == 0 && sp_bank_checked == HR_HEADERS + 1, $sformatf(
              "%0d of %0d bank fields against the flips", sp_bank_bad, sp_bank_checked));
  check_counters();
  finish(HR_HEADERS + 1);
endtask

task automatic dispatch_held_release(input string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "held_release": test_held_release();
    default: found = 1'b0;
  endcase
endtask
