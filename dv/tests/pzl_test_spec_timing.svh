// registers written under traffic
typedef enum int {
  SP_PARSER_CFG,
  SP_EMIT,
  SP_FIELD,
  SP_FIRST_TABLE,
  SP_LIMITER
} sp_reg_e;

typedef struct {
  longint      accept;
  tm_out_t     old_out;
  tm_out_t     new_out;
  digest_rec_t old_dig;
  digest_rec_t new_dig;
} sp_cand_t;

typedef struct {
  longint      accept;
  longint      out;
  bit          is_new;
  bit          differ;
  digest_rec_t dig;
  int          status;
} sp_rec_exp_t;

localparam int unsigned SP_LATENCY = 136;
localparam int unsigned SP_WINDOW = 24;
localparam int unsigned SP_RING_DELAY = 17;
localparam longint SP_RECORD_UNITS = 65536;
localparam int unsigned SP_FIFO_RECORDS = 16;

// limiter outcome of a record
localparam int SP_REC_PENDING = -1;
localparam int SP_REC_SENT = 0;
localparam int SP_REC_TOKEN = 1;
localparam int SP_REC_FULL = 2;

bit          sp_active = 1'b0;

// port log
bit          sp_watch = 1'b0;
bit          sp_reads_held = 1'b0;
int unsigned sp_reads = 0;
longint      sp_hdr_clocks      [$];
longint      sp_ctrl_clocks     [$];
longint      sp_out_clocks      [$];
longint      sp_accept_q        [$];
longint      sp_pkt_in_base;
longint      sp_pkt_out_base;
int unsigned sp_cmds = 0;

// AXI4-Lite handshake clocks
longint      sp_ar_clock = -1;
longint      sp_aw_clock = -1;
longint      sp_w_clock = -1;
bit          sp_b_wait = 1'b0;
bit          sp_b_track = 1'b0;
longint      sp_r = -1;

// flips as seen at the ports: slot clock and mask
longint      sp_flip_clock      [$];
bit   [11:0] sp_flip_mask       [$];
bit   [11:0] sp_bank_start;
longint      sp_bank_checked = 0;
longint      sp_bank_bad = 0;

// one ring write under traffic
sp_reg_e     sp_reg;
bit   [31:0] sp_old;
bit   [31:0] sp_new;
sp_cand_t    sp_cand_q          [$];
bit          sp_old_seen        [longint];
bit          sp_new_seen        [longint];
longint      sp_out_bad = 0;

// records and the limiter, from the port
bit          sp_limiter_on = 1'b0;
longint      sp_edge;
longint      sp_bucket;
int unsigned sp_fifo;
longint      sp_rate;
longint      sp_burst;
longint      sp_param_edge      [$];
longint      sp_param_rate      [$];
longint      sp_param_burst     [$];
longint      sp_arrive          [longint];
int unsigned sp_leave           [longint];
sp_rec_exp_t sp_rec             [longint];
digest_rec_t sp_seen_q          [$];
byte unsigned sp_partial        [$];
longint      sp_pred            [3];

function automatic longint sp_count_window(bit control, longint from_clock, longint to_clock);
  longint n = 0;
  if (control) begin
    foreach (sp_ctrl_clocks[i]) if (sp_ctrl_clocks[i] >= from_clock && sp_ctrl_clocks[i] <= to_clock) n++;
  end else begin
    foreach (sp_hdr_clocks[i]) if (sp_hdr_clocks[i] >= from_clock && sp_hdr_clocks[i] <= to_clock) n++;
  end
  return n;
endfunction

function automatic bit sp_has_header(longint clock);
  foreach (sp_hdr_clocks[i]) if (sp_hdr_clocks[i] == clock) return 1'b1;
  return 1'b0;
endfunction

function automatic longint sp_count_outputs(longint to_clock);
  longint n = 0;
  foreach (sp_out_clocks[i]) if (sp_out_clocks[i] <= to_clock) n++;
  return n;
endfunction

// IN_FLIGHT, PKT_IN and PKT_OUT by their rules at a read's address handshake
function automatic logic [31:0] sp_rule_value(logic [11:0] register, longint ar);
  case (register)
    REG_IN_FLIGHT:
    return 32'(sp_count_window(1'b0, ar - SP_LATENCY, ar - 1) +
               sp_count_window(1'b1, ar - SP_LATENCY, ar - 1));
    REG_PKT_IN: return 32'(sp_pkt_in_base + sp_count_window(1'b0, 0, ar - 1));
    default: return 32'(sp_pkt_out_base + sp_count_outputs(ar - 1));
  endcase
endfunction

function automatic string sp_reg_name(logic [11:0] register);
  case (register)
    REG_IN_FLIGHT: return "IN_FLIGHT";
    REG_PKT_IN: return "PKT_IN";
    REG_PKT_OUT: return "PKT_OUT";
    default: return "STATUS";
  endcase
endfunction

function automatic bit [11:0] sp_bank_at(longint accept);
  bit [11:0] bank = sp_bank_start;
  foreach (sp_flip_clock[i]) if (sp_flip_clock[i] < accept) bank ^= sp_flip_mask[i];
  return bank;
endfunction

// ports
always @(posedge tb.clk) begin
  if (sp_active && tb.rst_n) begin
    if (tb.axil_arvalid && tb.axil_arready) sp_ar_clock = tb.cycle;
    if (tb.axil_awvalid && tb.axil_awready) sp_aw_clock = tb.cycle;
    if (tb.axil_wvalid && tb.axil_wready) sp_w_clock = tb.cycle;
    if (tb.axil_bvalid && !sp_b_wait && sp_b_track && sp_r < 0) sp_r = tb.cycle;
    sp_b_wait = tb.axil_bvalid && !tb.axil_bready;

    if (sp_watch) begin
      if (tb.hdr_valid && tb.hdr_ready) begin
        sp_hdr_clocks.push_back(tb.cycle);
        sp_accept_q.push_back(tb.cycle);
      end
      if (!tb.hdr_ready) sp_ctrl_clocks.push_back(tb.cycle);

      // bank bits against the flips seen so far
      if (tb.tm_valid) begin
        tm_meta_t m;
        longint   accept;
        bit [11:0] bank;
        m = tm_meta_t'(tb.tm_meta);
        sp_out_clocks.push_back(tb.cycle);
        accept = (sp_accept_q.size() != 0) ? sp_accept_q.pop_front() : -1;
        bank = sp_bank_at(accept);
        sp_bank_checked++;
        if (m.bank != bank) begin
          sp_bank_bad++;
          if (sp_bank_bad <= 10)
            tb_error($sformatf("spec timing: packet accepted in clock %0d, out in %0d: bank %03h, rule gives %03h",
                               accept, tb.cycle, m.bank, bank));
        end
      end
    end

    // digest records
    if (tb.axis_tvalid && tb.axis_tready) begin
      for (int k = 0; k < AXIS_KEEP_W; k++) if (tb.axis_tkeep[k]) sp_partial.push_back(tb.axis_tdata[8*k+:8]);
      if (tb.axis_tlast) begin
        digest_rec_t d;
        d.valid = 1'b1;
        d.bytes = sp_partial;
        sp_partial.delete();
        if (sp_limiter_on) begin
          sp_seen_q.push_back(d);
          if (sp_leave.exists(tb.cycle)) sp_leave[tb.cycle]++;
          else sp_leave[tb.cycle] = 1;
        end
      end
    end
  end
end

function automatic longint sp_stamp(digest_rec_t d);
  longint stamp = 0;
  for (int b = 4; b < 10; b++) stamp = (stamp << 8) | longint'(d.bytes[b]);
  return stamp;
endfunction

function automatic string sp_ring_name(sp_reg_e which);
  case (which)
    SP_PARSER_CFG: return "PARSER_CFG";
    SP_EMIT: return "EMIT[0]";
    SP_FIELD: return "FIELD[0][0]";
    SP_FIRST_TABLE: return "CTRL.first_table";
    default: return "RATE/BURST";
  endcase
endfunction

function automatic bit [31:0] sp_model_value();
  case (sp_reg)
    SP_PARSER_CFG: return 32'(tb.u_sb.model.parser_cfg);
    SP_EMIT: return tb.u_sb.model.emit_reg[0];
    SP_FIELD: return tb.u_sb.model.digest_field[0][0];
    SP_FIRST_TABLE: return 32'(tb.u_sb.model.ctrl_first_table);
    default: return '0;
  endcase
endfunction

function automatic void sp_model_set(bit [31:0] value);
  case (sp_reg)
    SP_PARSER_CFG: tb.u_sb.model.parser_cfg = value[15:0];
    SP_EMIT: tb.u_sb.model.emit_reg[0] = value;
    SP_FIELD: tb.u_sb.model.digest_field[0][0] = value;
    SP_FIRST_TABLE: tb.u_sb.model.ctrl_first_table = value[3:0];
    default: ;
  endcase
endfunction

// the clock that decides, and the first clock that sees the new value
function automatic longint sp_decider(longint accept, longint out);
  return (sp_reg == SP_EMIT || sp_reg == SP_FIELD) ? out : accept;
endfunction

function automatic longint sp_boundary();
  case (sp_reg)
    SP_PARSER_CFG: return sp_r - 17;
    SP_EMIT: return sp_r + 6;
    SP_FIELD: return sp_r + 7;
    default: return sp_r;
  endcase
endfunction

function automatic bit sp_same(tm_out_t e, tm_rx_t r);
  return e.hdr == r.hdr && e.hdr_len == r.hdr_len && e.meta == r.meta;
endfunction

function automatic bit sp_same_out(tm_out_t a, tm_out_t b);
  return a.hdr == b.hdr && a.hdr_len == b.hdr_len && a.meta == b.meta;
endfunction

function automatic bit sp_same_dig(digest_rec_t a, digest_rec_t b);
  return a.valid == b.valid && (!a.valid || a.bytes == b.bytes);
endfunction

// both outcomes of each handed packet, then the one the rule picks
always @(negedge tb.clk) begin
  while (sp_active && tb.u_sb.hand_in_q.size() != 0) begin
    accepted_t a;
    sp_cand_t  c;
    bit [31:0] held;
    a = tb.u_sb.hand_in_q.pop_front();
    c.accept = a.cycle;
    held = sp_model_value();
    sp_model_set(sp_old);
    tb.u_sb.model.packet(a.hdr, c.old_out, c.old_dig);
    sp_model_set(sp_new);
    tb.u_sb.model.packet(a.hdr, c.new_out, c.new_dig);
    sp_model_set(held);
    if (c.old_dig.valid) tb.u_sb.exp_dig_q.push_back(c.old_dig);
    if (c.new_dig.valid && !sp_same_dig(c.old_dig, c.new_dig)) tb.u_sb.exp_dig_q.push_back(c.new_dig);
    sp_cand_q.push_back(c);
  end
  while (sp_active && tb.u_sb.hand_rx_q.size() != 0 && sp_cand_q.size() != 0) begin
    tm_rx_t      r;
    sp_cand_t    c;
    sp_rec_exp_t e;
    longint      decider;
    r = tb.u_sb.hand_rx_q.pop_front();
    c = sp_cand_q.pop_front();
    decider = sp_decider(c.accept, r.cycle);
    e.accept = c.accept;
    e.out = r.cycle;
    e.is_new = sp_r >= 0 && decider >= sp_boundary();
    e.differ = !sp_same_out(c.old_out, c.new_out) || !sp_same_dig(c.old_dig, c.new_dig);
    e.dig = e.is_new ? c.new_dig : c.old_dig;
    e.status = SP_REC_PENDING;
    if (!sp_same(e.is_new ? c.new_out : c.old_out, r)) begin
      sp_out_bad++;
      if (sp_out_bad <= 10)
        tb_error($sformatf(
                 "spec timing: %s, packet accepted in %0d, out in %0d, response in %0d: output is not the %s value's%s",
                 sp_ring_name(sp_reg), c.accept, r.cycle, sp_r, e.is_new ? "new" : "old",
                 meta_diff(r.meta, e.is_new ? c.new_out.meta : c.old_out.meta)));
    end
    if (!sp_same_out(c.old_out, c.new_out)) begin
      if (e.is_new) sp_new_seen[decider] = 1'b1;
      else sp_old_seen[decider] = 1'b1;
    end
    if (e.dig.valid) begin
      tb.u_sb.dig_expected++;
      if (sp_limiter_on) begin
        sp_rec[sp_stamp(e.dig)] = e;
        sp_arrive[r.cycle-3] = sp_stamp(e.dig);
      end
    end
  end
end

// the limiter, one edge at a time once every record arriving at that edge is known
always @(negedge tb.clk) begin
  while (sp_limiter_on && sp_edge + 8 <= tb.cycle) begin
    while (sp_param_edge.size() != 0 && sp_param_edge[0] <= sp_edge) begin
      void'(sp_param_edge.pop_front());
      sp_rate  = sp_param_rate.pop_front();
      sp_burst = sp_param_burst.pop_front();
    end
    if (sp_arrive.exists(sp_edge)) begin
      longint stamp;
      int     status;
      stamp = sp_arrive[sp_edge];
      if (sp_bucket >= SP_RECORD_UNITS && sp_fifo < SP_FIFO_RECORDS) begin
        status = SP_REC_SENT;
        sp_bucket -= SP_RECORD_UNITS;
        sp_fifo++;
      end else if (sp_bucket < SP_RECORD_UNITS) begin
        status = SP_REC_TOKEN;
      end else begin
        status = SP_REC_FULL;
      end
      if (sp_rec.exists(stamp)) sp_rec[stamp].status = status;
      else tb_error($sformatf("spec timing: record arriving at edge %0d has no packet", sp_edge));
      sp_pred[status]++;
    end
    sp_bucket += sp_rate;
    if (sp_bucket > sp_burst * SP_RECORD_UNITS) sp_bucket = sp_burst * SP_RECORD_UNITS;
    if (sp_leave.exists(sp_edge)) sp_fifo -= sp_leave[sp_edge];
    sp_edge++;
  end
end

// a read whose address handshake is aimed at one clock
task automatic sp_read_at(input logic [11:0] register, input longint target,
                          output logic [31:0] value, output longint ar);
  /*verilator no_inline_task*/
  logic [1:0] resp;
  // called within a clock, so an address set now is taken at the edge that ends it
  while (tb.cycle < target) @(negedge tb.clk);
  tb.u_axil.read(GLOBAL_BASE + 20'(register), value, resp);
  ar = sp_ar_clock;
  expect_that(resp == 2'b00, $sformatf("%s read answered %0d", sp_reg_name(register), resp));
  expect_that(ar == target, $sformatf("%s read handshake in clock %0d, aimed at %0d",
                                      sp_reg_name(register), ar, target));
endtask

task automatic sp_counter_at(input logic [11:0] register, input longint target);
  /*verilator no_inline_task*/
  logic [31:0] value;
  longint ar;
  logic [31:0] rule;
  sp_read_at(register, target, value, ar);
  rule = sp_rule_value(register, ar);
  sp_reads++;
  expect_that(value == rule, $sformatf("%s read in clock %0d: %0d, rule gives %0d",
                                       sp_reg_name(register), ar, value, rule));
endtask

task automatic sp_status_at(input longint target, input bit busy, input bit flip_pending);
  /*verilator no_inline_task*/
  logic [31:0] value;
  longint ar;
  sp_read_at(REG_STATUS, target, value, ar);
  expect_that(value[STATUS_CMD_BUSY_BIT] == busy && value[STATUS_FLIP_PENDING_BIT] == flip_pending,
              $sformatf("STATUS read in clock %0d: busy %0d flip pending %0d, rule gives %0d %0d",
                        ar, value[STATUS_CMD_BUSY_BIT], value[STATUS_FLIP_PENDING_BIT], busy,
                        flip_pending));
endtask

// the clock of the control slot that the last command sent
task automatic sp_slot_clock(input int unsigned slots_seen, output longint slot);
  /*verilator no_inline_task*/
  longint start_cycle = tb.cycle;
  sp_cmds++;
  while (sp_ctrl_clocks.size() <= slots_seen && tb.cycle - start_cycle < 2000) @(negedge tb.clk);
  expect_that(sp_ctrl_clocks.size() > slots_seen, "no clock with o_hdr_ready low for a control slot");
  slot = (sp_ctrl_clocks.size() > slots_seen) ? sp_ctrl_clocks[slots_seen] : tb.cycle;
endtask

// one header alone in the pipeline, with reads at offsets from its accept and output clocks
task automatic sp_single(input logic [11:0] first_reg, input int first_offset,
                         input logic [11:0] second_reg, input int second_offset);
  /*verilator no_inline_task*/
  longint predicted;
  longint accept;
  @(negedge tb.clk);
  predicted = tb.cycle + 1;
  send(u_prog.mixed_packet());
  fork
    sp_counter_at(first_reg, predicted + first_offset);
    wait (tb.u_src.send_q.size() == 0);
  join
  accept = sp_hdr_clocks[$];
  expect_that(accept == predicted, $sformatf("lone header accepted in clock %0d, offered for %0d",
                                             accept, predicted));
  sp_counter_at(second_reg, accept + SP_LATENCY + second_offset);
  repeat (10) @(posedge tb.clk);
endtask

// a read or flip command, and the busy bits and count around its return
task automatic sp_outstanding(input bit is_flip, input logic [11:0] mask, input int offset);
  /*verilator no_inline_task*/
  int unsigned slots_seen;
  longint slot;
  slots_seen = sp_ctrl_clocks.size();
  if (is_flip) begin
    tb.u_drv.flip(mask, 1'b0);
  end else begin
    tb.u_drv.command(OP_READ, 4, TBL_ACTION_DATA, 16'd900);
  end
  sp_slot_clock(slots_seen, slot);
  if (is_flip) begin
    sp_flip_clock.push_back(slot);
    sp_flip_mask.push_back(mask);
  end
  sp_status_at(slot + SP_LATENCY - 7 + offset, offset == 0, is_flip && offset == 0);
  sp_counter_at(REG_IN_FLIGHT, slot + SP_LATENCY + offset);
  tb.u_drv.wait_cmd_idle();
  if (is_flip) begin
    repeat (SP_LATENCY + 10) @(posedge tb.clk);
    expect_that(sp_has_header(slot - 1) && sp_has_header(slot + 1), $sformatf(
                "flip in clock %0d: no headers accepted in the clocks either side", slot));
  end else begin
    expect_that(tb.u_sb.read_q.size() != 0, "read command returned with no read slot seen");
    if (tb.u_sb.read_q.size() != 0) void'(tb.u_sb.read_q.pop_front());
    for (int i = 0; i < STAGING_WORDS; i++) tb.u_drv.staging_known[i] = 1'b0;
  end
  $display("test: %s slot in clock %0d, STATUS read %0d clocks after it", is_flip ? "flip" : "read",
           slot, SP_LATENCY - 7 + offset);
endtask

// a header that every register below changes: stage 0 and stage 1 hit, digest type 1
function automatic hdr_in_t sp_packet();
  pkt_desc_t d;
  d = u_prog.base_desc();
  d.dst_mac = u_prog.macs[$urandom_range(u_prog.NUM_MACS - 1, 0)];
  d.dst_ip = u_prog.ips[3*$urandom_range(u_prog.NUM_IPS / 3 - 1, 0)+1];
  d.proto = 8'd17;
  d.vlans = 0;
  d.ethertype = 16'h0800;
  return u_prog.packet(d);
endfunction

task automatic sp_wait_out();
  /*verilator no_inline_task*/
  longint start_cycle = tb.cycle;
  while ((tb.u_src.send_q.size() != 0 || tb.u_src.accepted_q.size() != 0 ||
          tb.u_sb.exp_q.size() != 0) && tb.cycle - start_cycle < 5000)
    @(posedge tb.clk);
  expect_that(tb.u_sb.exp_q.size() == 0, "packets of a window never left");
endtask

// SP_WINDOW headers on consecutive clocks with the write's boundary near the middle
task automatic sp_window(input sp_reg_e which, input logic [19:0] addr, input bit [31:0] reg_value,
                         input bit [31:0] model_value, input bit global, input int boundary_offset,
                         input longint rate, input longint burst);
  /*verilator no_inline_task*/
  longint lead;
  longint check_clock;
  longint boundary;
  int     delay;
  string  clock_kind;
  delay = global ? 1 : SP_RING_DELAY;
  lead = longint'(SP_WINDOW / 2) - longint'(boundary_offset + delay + 1);
  @(negedge tb.clk);
  sp_reg = which;
  sp_old = sp_model_value();
  sp_new = model_value;
  sp_old_seen.delete();
  sp_new_seen.delete();
  sp_r = -1;
  tb.u_sb.hand_off = 1'b1;
  for (int i = 0; i < SP_WINDOW; i++) send(sp_packet());
  repeat (lead) @(posedge tb.clk);

  sp_b_track = 1'b1;
  tb.u_drv.wr(addr, reg_value);
  @(negedge tb.clk);
  sp_b_track = 1'b0;
  check_clock = (sp_aw_clock > sp_w_clock) ? sp_aw_clock : sp_w_clock;
  expect_that(sp_r == check_clock + delay, $sformatf(
              "%s: response in clock %0d, check clock %0d", sp_ring_name(which), sp_r, check_clock));
  if (which == SP_LIMITER) begin
    sp_param_edge.push_back(sp_r + 1);
    sp_param_rate.push_back(rate);
    sp_param_burst.push_back(burst);
  end
  sp_wait_out();
  @(negedge tb.clk);
  tb.u_sb.hand_off = 1'b0;
  repeat (60) @(posedge tb.clk);

  boundary = sp_boundary();
  if (which != SP_FIELD && which != SP_LIMITER) begin
    expect_that(sp_old_seen.exists(boundary - 1) && sp_new_seen.exists(boundary), $sformatf(
                "%s: packets deciding in clocks %0d (old) and %0d (new) not both seen",
                sp_ring_name(which), boundary - 1, boundary));
  end
  if (which == SP_LIMITER) begin
    bit every_edge = 1'b1;
    for (longint e = sp_r - 2; e <= sp_r + 6; e++) if (!sp_arrive.exists(e)) every_edge = 1'b0;
    expect_that(every_edge, $sformatf("limiter: no record at some edge from %0d to %0d", sp_r - 2,
                                      sp_r + 6));
  end
  if (which == SP_EMIT || which == SP_FIELD) clock_kind = "o_tm_valid";
  else if (which == SP_LIMITER) clock_kind = "record edge";
  else clock_kind = "acceptance";
  $display("test: %s written %08h, response in clock %0d, first new value in clock %0d (%s)",
           sp_ring_name(which), reg_value, sp_r, (which == SP_LIMITER) ? sp_r + 1 : boundary,
           clock_kind);
  sp_records(which, boundary);
endtask

// records seen at the stream port against the rule and the limiter
task automatic sp_records(input sp_reg_e which, input longint boundary);
  /*verilator no_inline_task*/
  int unsigned bad = 0;
  bit old_edge = 1'b0;
  bit new_edge = 1'b0;
  while (sp_seen_q.size() != 0) begin
    digest_rec_t seen;
    longint stamp;
    seen  = sp_seen_q.pop_front();
    stamp = sp_stamp(seen);
    if (!sp_rec.exists(stamp)) begin
      bad++;
      tb_error($sformatf("spec timing: record with timestamp %0h from no handed packet", stamp));
    end else begin
      sp_rec_exp_t e;
      e = sp_rec[stamp];
      if (e.status != SP_REC_SENT) begin
        bad++;
        tb_error($sformatf("spec timing: record of the packet out in clock %0d left, limiter rule gives %0s",
                           e.out, e.status == SP_REC_TOKEN ? "a token drop" :
                           e.status == SP_REC_FULL ? "a full drop" : "nothing yet"));
      end
      if (seen.bytes != e.dig.bytes) begin
        bad++;
        tb_error($sformatf("spec timing: record of the packet out in clock %0d is not the %s field list's",
                           e.out, e.is_new ? "new" : "old"));
      end else if (which == SP_FIELD && e.differ) begin
        if (!e.is_new && e.out == boundary - 1) old_edge = 1'b1;
        if (e.is_new && e.out == boundary) new_edge = 1'b1;
      end
      sp_rec[stamp].status = -2;
    end
  end
  foreach (sp_rec[stamp]) begin
    if (sp_rec[stamp].status == SP_REC_SENT) begin
      bad++;
      tb_error($sformatf("spec timing: record of the packet out in clock %0d never left",
                         sp_rec[stamp].out));
    end
  end
  if (which == SP_FIELD)
    expect_that(old_edge && new_edge, $sformatf(
                "FIELD: records of packets out in clocks %0d (old) and %0d (new) not both seen",
                boundary - 1, boundary));
  expect_that(bad == 0, $sformatf("%s: %0d record errors", sp_ring_name(which), bad));
  sp_rec.delete();
endtask

task automatic sp_limiter_counts(input logic [31:0] start_sent, input logic [31:0] start_token,
                                 input logic [31:0] start_full);
  /*verilator no_inline_task*/
  logic [31:0] sent;
  logic [31:0] token;
  logic [31:0] full;
  tb.u_drv.rd(DIGEST_BASE + 20'(GREG_SENT), sent);
  tb.u_drv.rd(DIGEST_BASE + 20'(GREG_DROP_TOKEN), token);
  tb.u_drv.rd(DIGEST_BASE + 20'(GREG_DROP_FULL), full);
  $display("test: limiter rule: %0d sent, %0d token drops, %0d full drops", sp_pred[SP_REC_SENT],
           sp_pred[SP_REC_TOKEN], sp_pred[SP_REC_FULL]);
  expect_that(longint'(sent - start_sent) == sp_pred[SP_REC_SENT] &&
              longint'(token - start_token) == sp_pred[SP_REC_TOKEN] &&
              longint'(full - start_full) == sp_pred[SP_REC_FULL],
              $sformatf("SENT, DROP_TOKEN, DROP_FULL moved by %0d %0d %0d", sent - start_sent,
                        token - start_token, full - start_full));
  expect_that(sp_pred[SP_REC_TOKEN] > 0 && sp_pred[SP_REC_SENT] > 0,
              "no token drop in the limiter steps");
endtask

// bank configurations in which stages 2 to 6 do not run: gateway skip to 4, not named,
// keyless to 6, not named, disabled
task automatic sp_bank_cases();
  /*verilator no_inline_task*/
  tb.u_drv.stage_write(2, SREG_TABLE_CTRL, 32'h1);
  tb.u_drv.stage_write(2, SREG_GW_CTRL, 32'h41);
  tb.u_drv.stage_write(2, SREG_GW_TABLE, 32'hAAAA_AAAA);
  tb.u_drv.stage_write(3, SREG_TABLE_CTRL, 32'h7);
  tb.u_drv.stage_write(3, SREG_NEXT_TABLE, 32'h44);
  tb.u_drv.stage_write(4, SREG_TABLE_CTRL, 32'h7);
  tb.u_drv.stage_write(4, SREG_NEXT_TABLE, 32'h66);
  tb.u_drv.stage_write(4, SREG_MISS_ACTION, 32'h0);
  tb.u_drv.stage_write(5, SREG_TABLE_CTRL, 32'h7);
  tb.u_drv.stage_write(5, SREG_NEXT_TABLE, 32'h77);
  tb.u_drv.stage_write(6, SREG_TABLE_CTRL, 32'h0);
endtask

task automatic sp_bank_scenario_check();
  /*verilator no_inline_task*/
  tm_out_t     out;
  digest_rec_t dig;
  bit          ran      [NUM_STAGES];
  bit          skipped  [NUM_STAGES];
  string       text = "";
  tb.u_sb.model.packet(u_prog.packet(u_prog.base_desc()), out, dig);
  for (int k = 0; k < NUM_STAGES; k++) begin
    ran[k] = tb.u_sb.model.last_match(k).ran;
    skipped[k] = tb.u_sb.model.last_match(k).skipped;
    text = {text, $sformatf(" %0d%s", k, ran[k] ? "r" : skipped[k] ? "s" : "-")};
  end
  $display("test: stages run (r), skipped by the gateway (s) or not run (-):%s", text);
  expect_that(!ran[0] && ran[1] && skipped[2] && !ran[3] && ran[4] && !ran[5] && !ran[6] &&
              !ran[7] && !ran[11], "bank cases are not the planned ones");
endtask

task automatic test_spec_timing();
  /*verilator no_inline_task*/
  logic [31:0] value;
  logic [31:0] parser_cfg;
  logic [31:0] emit0;
  logic [31:0] field;
  logic [31:0] start_sent;
  logic [31:0] start_token;
  logic [31:0] start_full;
  int unsigned traffic;
  sp_active = 1'b1;
  start(512, 100, 4, 0, 100);
  tb.u_axil.max_delay = 0;
  tb.u_axil.ready_pct = 100;
  u_prog.load_l2l3(1'b0);
  tb.u_sb.new_program(LATENCY_SHALLOW);
  expect_that(tb.u_sb.model.program_latency() == SP_LATENCY, "program latency");

  // the log starts with the pipeline empty and the ingress ready
  repeat (40) @(posedge tb.clk);
  expect_that(tb.hdr_ready === 1'b1, "o_hdr_ready low with the ingress enabled and idle");
  tb.u_drv.rd(GLOBAL_BASE + 20'(REG_PKT_IN), value);
  sp_pkt_in_base = value;
  tb.u_drv.rd(GLOBAL_BASE + 20'(REG_PKT_OUT), value);
  sp_pkt_out_base = value;
  for (int k = 0; k < NUM_STAGES; k++) sp_bank_start[k] = tb.u_drv.bank_active(k);
  @(negedge tb.clk);
  sp_watch = 1'b1;
  sp_counter_at(REG_IN_FLIGHT, tb.cycle + 2);

  // lone headers: the accept clock, the clock after, the output clock and the clock after
  sp_single(REG_IN_FLIGHT, 0, REG_IN_FLIGHT, 0);
  sp_single(REG_IN_FLIGHT, 1, REG_IN_FLIGHT, 1);
  sp_single(REG_PKT_IN, 0, REG_PKT_OUT, 0);
  sp_single(REG_PKT_IN, 1, REG_PKT_OUT, 1);

  // gapped traffic, posted writes and counters read back to back
  traffic = length_arg("sp_packets", 400);
  tb.u_src.gap_pct = 60;
  send_n(traffic);
  fork
    for (int i = 0; i < 4; i++) begin
      int unsigned slots_seen;
      longint slot;
      repeat ($urandom_range(150, 40)) @(posedge tb.clk);
      sp_reads_held = 1'b1;
      repeat (8) @(posedge tb.clk);
      slots_seen = sp_ctrl_clocks.size();
      tb.u_drv.ad_write(4, 900 + i, {8{32'(i) * 32'h1111_1111}});
      sp_slot_clock(slots_seen, slot);
      sp_counter_at(REG_IN_FLIGHT, slot + 1 + longint'(i % 2) * (SP_LATENCY - 1));
      sp_reads_held = 1'b0;
    end
    while (tb.u_src.send_q.size() != 0) begin
      logic [11:0] register;
      while (sp_reads_held) @(posedge tb.clk);
      case ($urandom_range(2, 0))
        0: register = REG_IN_FLIGHT;
        1: register = REG_PKT_IN;
        default: register = REG_PKT_OUT;
      endcase
      sp_counter_at(register, tb.cycle + 2 + $urandom_range(5, 0));
    end
  join
  drain();

  // read commands: the busy bit and the count around the return
  tb.u_src.gap_pct = 50;
  send_n(250);
  repeat (60) @(posedge tb.clk);
  sp_outstanding(1'b0, '0, 0);
  sp_outstanding(1'b0, '0, 1);
  drain();
  tb.u_src.gap_pct = 0;

  // ring writes, each with headers on every clock around its boundary
  repeat (200) @(posedge tb.clk);
  tb.u_drv.rd(DIGEST_BASE + 20'(GREG_SENT), start_sent);
  tb.u_drv.rd(DIGEST_BASE + 20'(GREG_DROP_TOKEN), start_token);
  tb.u_drv.rd(DIGEST_BASE + 20'(GREG_DROP_FULL), start_full);
  @(negedge tb.clk);
  sp_edge = tb.cycle;
  sp_bucket = 16 * SP_RECORD_UNITS;
  sp_fifo = 0;
  sp_rate = 65536;
  sp_burst = 16;
  sp_limiter_on = 1'b1;
  parser_cfg = 32'(tb.u_sb.model.parser_cfg);
  emit0 = tb.u_sb.model.emit_reg[0];
  field = tb.u_sb.model.digest_field[0][0];
  sp_window(SP_PARSER_CFG, PARSER_BASE + 20'(PREG_CFG), parser_cfg + 32'h0400,
            parser_cfg + 32'h0400, 1'b0, -17, 0, 0);
  sp_window(SP_PARSER_CFG, PARSER_BASE + 20'(PREG_CFG), parser_cfg, parser_cfg, 1'b0, -17, 0, 0);
  sp_window(SP_EMIT, DEPARSER_BASE + 20'(DREG_EMIT), 32'h0, 32'h0, 1'b0,
            6 - int'(SP_LATENCY), 0, 0);
  sp_window(SP_EMIT, DEPARSER_BASE + 20'(DREG_EMIT), emit0, emit0, 1'b0, 6 - int'(SP_LATENCY), 0,
            0);
  sp_window(SP_FIELD, DIGEST_BASE + 20'(GREG_FIELD), {1'b1, 23'd0, 8'(cw(2))},
            {1'b1, 23'd0, 8'(cw(2))}, 1'b0, 7 - int'(SP_LATENCY), 0, 0);
  sp_window(SP_FIELD, DIGEST_BASE + 20'(GREG_FIELD), field, field, 1'b0, 7 - int'(SP_LATENCY), 0,
            0);
  sp_window(SP_FIRST_TABLE, GLOBAL_BASE + 20'(REG_CTRL), 32'h0000_0011, 32'd1, 1'b1, 0, 0, 0);
  sp_window(SP_FIRST_TABLE, GLOBAL_BASE + 20'(REG_CTRL), 32'h0000_0001, 32'd0, 1'b1, 0, 0, 0);

  // the limiter: cap 4 without traffic, then rate 0, rate back, cap 0 and cap 16
  sp_b_track = 1'b1;
  sp_r = -1;
  tb.u_drv.wr(DIGEST_BASE + 20'(GREG_BURST), 32'd4);
  @(negedge tb.clk);
  sp_b_track = 1'b0;
  sp_param_edge.push_back(sp_r + 1);
  sp_param_rate.push_back(65536);
  sp_param_burst.push_back(4);
  repeat (40) @(posedge tb.clk);
  sp_window(SP_LIMITER, DIGEST_BASE + 20'(GREG_RATE), 32'd0, 32'd0, 1'b0, 4 - int'(SP_LATENCY), 0,
            4);
  sp_window(SP_LIMITER, DIGEST_BASE + 20'(GREG_RATE), 32'd65536, 32'd0, 1'b0,
            4 - int'(SP_LATENCY), 65536, 4);
  repeat (40) @(posedge tb.clk);
  sp_window(SP_LIMITER, DIGEST_BASE + 20'(GREG_BURST), 32'd0, 32'd0, 1'b0, 4 - int'(SP_LATENCY),
            65536, 0);
  sp_window(SP_LIMITER, DIGEST_BASE + 20'(GREG_BURST), 32'd16, 32'd0, 1'b0, 4 - int'(SP_LATENCY),
            65536, 16);
  repeat (100) @(posedge tb.clk);
  sp_limiter_on = 1'b0;
  sp_limiter_counts(start_sent, start_token, start_full);

  // flips under traffic with stages 2 to 6 not running in the new bank
  tb.u_drv.set_ctrl(1'b1, 1'b0, 4'd1);
  sp_bank_cases();
  send_n(300);
  repeat (80) @(posedge tb.clk);
  sp_outstanding(1'b1, 12'h07C, 0);
  drain();
  sp_bank_scenario_check();
  send_n(300);
  repeat (80) @(posedge tb.clk);
  sp_outstanding(1'b1, 12'h07C, 1);
  drain();
  tb.u_drv.set_ctrl(1'b1, 1'b0, 4'd0);

  @(negedge tb.clk);
  sp_watch = 1'b0;
  $display("test: %0d header clocks, %0d control slot clocks, %0d outputs, %0d counter reads, %0d bank fields checked",
           sp_hdr_clocks.size(), sp_ctrl_clocks.size(), sp_out_clocks.size(), sp_reads,
           sp_bank_checked);
  expect_that(sp_ctrl_clocks.size() == sp_cmds, $sformatf(
              "%0d clocks with o_hdr_ready low, %0d control slots sent", sp_ctrl_clocks.size(),
              sp_cmds));
  expect_that(sp_bank_bad == 0, $sformatf("%0d bank fields against the rule", sp_bank_bad));
  expect_that(sp_out_bad == 0, $sformatf("%0d packets against the ring timing", sp_out_bad));
  expect_that(sp_cand_q.size() == 0, "handed packets never left");
  check_counters();
  finish(1000);
endtask

task automatic dispatch_spec_timing(input string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "spec_timing": test_spec_timing();
    default: found = 1'b0;
  endcase
endtask
