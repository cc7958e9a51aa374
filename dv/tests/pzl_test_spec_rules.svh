localparam int unsigned SR_INIT_CLOCKS = 8193;
localparam int unsigned SR_MAX_CREDITS = 4095;
localparam int unsigned SR_COUNTER_MAX = 65535;
localparam logic [6:0] SR_ERR_CHECKED = 7'h6F;
localparam int unsigned SR_REENTRY_OFFSET = 20;
localparam int unsigned SR_STAGE = 9;
localparam int unsigned SR_AD_ROW = 4000;
localparam int unsigned SR_SALU_ROW = 200;

// causes of a clock with o_hdr_ready low
localparam int unsigned SR_CAUSE_SLOT = 0;
localparam int unsigned SR_CAUSE_CLEAR_IDLE = 1;
localparam int unsigned SR_CAUSE_REENTRY = 2;
localparam int unsigned SR_CAUSE_SETTING = 3;
localparam int unsigned SR_CAUSES = 4;

typedef struct {
  logic [19:0] addr;
  logic [31:0] data;
  logic [3:0]  strb;
  longint      check;
  longint      response;
  bit          slverr;
  bit          timed;
} sr_write_t;

typedef struct {
  logic [19:0] addr;
  longint      ar;
  logic [31:0] value;
  logic [31:0] mask;
  bit          known;
  bit          slverr;
  bit          global;
} sr_read_t;

typedef struct {
  logic [2:0] op;
  longint     response;
  longint     slot;
  longint     done;
} sr_cmd_t;

logic [11:0] sr_stage_regs[$] = '{
    SREG_TABLE_CTRL, SREG_EXACT_KEY, SREG_NEXT_TABLE, SREG_MISS_ACTION, SREG_MISS_RESOURCE,
    SREG_HASH_SEED0, SREG_HASH_SEED1, SREG_WAY0_ROWS, SREG_WAY1_ROWS, SREG_TERN_KEY, SREG_TERN_RANGE,
    SREG_EXACT_KEY_SEL, SREG_EXACT_KEY_SEL + 12'h03C, SREG_TERN_KEY_SEL, SREG_TERN_KEY_SEL + 12'h09C,
    SREG_GW_CTRL, SREG_GW_TABLE, SREG_GW_CMP, SREG_GW_CMP + 12'h004, SREG_GW_CMP + 12'h008,
    SREG_GW_CMP + 12'h030, SREG_GW_CMP + 12'h034, SREG_GW_CMP + 12'h038, SREG_ACTION_MAP,
    SREG_ACTION_MAP + 12'h01C, SREG_SALU, SREG_SALU + 12'h004, SREG_SALU + 12'h008,
    SREG_SALU + 12'h00C, SREG_SALU + 12'h070, SREG_SALU + 12'h074, SREG_SALU + 12'h078,
    SREG_SALU + 12'h07C, SREG_DEPENDENCY, SREG_STATUS
};
int unsigned sr_emit_checked[$] = '{0, 1, 63, 126, 127};
logic [11:0] sr_order_regs[$] = '{REG_IRQ_EN, REG_CTRL, REG_ERR_STATUS, REG_IRQ_EN, REG_CMD_ADDR, REG_CTRL};
logic [31:0] sr_order_values[$] = '{32'h21, 32'h11, 32'h7F, 32'h6F, 32'h0123, 32'h01};

bit          sr_on = 1'b0;
longint      sr_r = -1;

// state as a read in the current clock would return it
logic [6:0]  sr_err;
int unsigned sr_count     [ERR_BITS];
int unsigned sr_credits;
logic [31:0] sr_ctrl;
bit          sr_enable;
bit          sr_enable_next;
bit          sr_deep;
logic [6:0]  sr_irq_en;
logic [31:0] sr_cmd_reg;
logic [31:0] sr_cmd_addr;
bit          sr_unclaimed;
sr_cmd_t     sr_cmds      [$];
longint      sr_busy_end;

// future events by clock
int unsigned sr_claim     [longint];
logic [6:0]  sr_raise     [longint];
int unsigned sr_inc       [longint];
bit          sr_unc_set   [longint];

// bus state
bit          sr_aw_done = 1'b0;
bit          sr_w_done = 1'b0;
logic [19:0] sr_aw_addr;
logic [31:0] sr_w_data;
logic [3:0]  sr_w_strb;
bit          sr_b_wait = 1'b0;
bit          sr_r_wait = 1'b0;
sr_write_t   sr_wq        [$];
sr_read_t    sr_rq        [$];
longint      sr_last_check = -1;
longint      sr_last_ar = -1;
longint      sr_last_accept = -1;
longint      sr_last_slot = -1;
longint      sr_last_clear = -1;
int unsigned sr_next_seq = 0;
logic [6:0]  sr_status_clear = '0;
logic [6:0]  sr_count_clear = '0;
int unsigned sr_setting_hold = 0;
bit          sr_expect_refuse = 1'b0;

// results
longint      sr_clocks = 0;
longint      sr_ready_bad = 0;
longint      sr_irq_bad = 0;
longint      sr_read_checked = 0;
longint      sr_read_bad = 0;
longint      sr_resp_checked = 0;
longint      sr_resp_bad = 0;
longint      sr_low      [SR_CAUSES];
longint      sr_low_credit = 0;
longint      sr_offered_high = 0;
longint      sr_slots = 0;
longint      sr_slots_moved = 0;
longint      sr_idles_moved = 0;
longint      sr_held = 0;
longint      sr_reentries = 0;
longint      sr_bad_hdrs = 0;
longint      sr_bad_hdr_deep = 0;
longint      sr_overflows = 0;
longint      sr_full_accepts = 0;
longint      sr_timed_hits = 0;

// meter time carried by each packet
bit          sr_mt_on = 1'b0;
bit          sr_mt_set = 1'b0;
logic [47:0] sr_mt_held;
logic [47:0] sr_mt_q      [$];
longint      sr_mt_checked = 0;
longint      sr_mt_bad = 0;
int unsigned sr_mt_len = 0;

function automatic void sr_fail(string msg);
  expect_that(1'b0, {"spec rules: ", msg});
endfunction

function automatic bit sr_busy(longint t);
  foreach (sr_cmds[i]) if (sr_cmds[i].response <= t && t < sr_cmds[i].done) return 1'b1;
  return 1'b0;
endfunction

function automatic bit sr_flip_pending(longint t);
  foreach (sr_cmds[i])
    if (sr_cmds[i].op == OP_FLIP && sr_cmds[i].response <= t && t < sr_cmds[i].done) return 1'b1;
  return 1'b0;
endfunction

function automatic bit sr_init_done(longint t);
  return sr_r >= 0 && t >= sr_r + SR_INIT_CLOCKS;
endfunction

function automatic bit sr_claimed(longint t, int unsigned cause);
  return sr_claim.exists(t) && sr_claim[t][cause];
endfunction

function automatic void sr_add_claim(longint t, int unsigned cause);
  if (sr_claim.exists(t)) sr_claim[t] |= 1 << cause;
  else sr_claim[t] = 1 << cause;
endfunction

function automatic longint sr_free_clock(longint from_clock);
  longint t = from_clock;
  while (sr_claimed(t, SR_CAUSE_REENTRY)) t++;
  return t;
endfunction

function automatic void sr_add_raise(longint t, int unsigned bit_index);
  if (sr_raise.exists(t)) sr_raise[t][bit_index] = 1'b1;
  else sr_raise[t] = 7'(1 << bit_index);
  if (bit_index != ERR_DIGEST_DROP_BIT) begin
    if (sr_inc.exists(8 * t + bit_index)) sr_inc[8*t+bit_index]++;
    else sr_inc[8*t+bit_index] = 1;
  end
endfunction

// a command to an address past its table
function automatic bit sr_unclaimed_addr(logic [3:0] table_id, logic [15:0] addr);
  case (table_id)
    TBL_EXACT, TBL_ACTION_DATA, TBL_SALU0, TBL_SALU1: return addr >= 4096;
    TBL_STASH: return addr >= 8;
    TBL_INSTR: return addr >= 32 * 16 || addr[3:0] >= 14;
    TBL_TCAM: return addr >= 256;
    TBL_TCAM_PAIR: return addr >= 128;
    TBL_COUNTER: return addr >= 8192;
    default: return addr >= 1024;
  endcase
endfunction

function automatic bit sr_bad_cmd(logic [31:0] data);
  logic [2:0] op = data[2:0];
  if (op < OP_WRITE || op > OP_FLIP) return 1'b1;
  if (op == OP_FLIP) return 1'b0;
  return data[7:4] > 4'd9 || data[11:8] > 4'd11;
endfunction

function automatic bit sr_global_mapped(logic [11:0] offset);
  return offset <= REG_ERR_CLEAR || (offset >= REG_CMD && offset <= REG_CMD_STATUS) ||
      (offset >= REG_STAGING && offset < REG_STAGING + 12'(4 * STAGING_WORDS));
endfunction

function automatic bit sr_global_read_only(logic [11:0] offset);
  return offset == REG_ID || offset == REG_STATUS || (offset >= REG_REFUSED && offset <=
                                                       REG_BAD_ACCESS) || offset == REG_CMD_STATUS;
endfunction

// a global register as a read in clock t returns it
function automatic void sr_expect(input logic [19:0] addr, input longint t, output sr_read_t r);
  logic [11:0] offset = {addr[11:2], 2'b00};
  r.addr = addr;
  r.ar = t;
  r.value = '0;
  r.mask = '1;
  r.known = 1'b1;
  r.slverr = 1'b0;
  r.global = addr[19:12] == 0;
  if (!r.global) begin
    r.known = 1'b0;
    return;
  end
  if (!sr_global_mapped(offset)) begin
    r.slverr = 1'b1;
    return;
  end
  case (offset)
    REG_ID: r.value = ID_VALUE;
    REG_CTRL: r.value = sr_ctrl;
    REG_STATUS: begin
      r.value[STATUS_INIT_DONE_BIT] = sr_init_done(t);
      r.value[STATUS_CMD_BUSY_BIT] = sr_busy(t);
      r.value[STATUS_FLIP_PENDING_BIT] = sr_flip_pending(t);
      r.mask[STATUS_IDLE_BIT] = 1'b0;
    end
    REG_ERR_STATUS: begin
      r.value = 32'(sr_err);
      r.mask[ERR_DIGEST_DROP_BIT] = 1'b0;
    end
    REG_IRQ_EN: r.value = 32'(sr_irq_en);
    REG_REFUSED: r.value = sr_count[ERR_REFUSED_BIT];
    REG_CREDITS: r.value = sr_credits;
    REG_UNCLAIMED: r.value = sr_count[ERR_UNCLAIMED_BIT];
    REG_CREDIT_OVF: r.value = sr_count[ERR_CREDIT_OVF_BIT];
    REG_BAD_HDR: r.value = sr_count[ERR_BAD_HDR_BIT];
    REG_BAD_CMD: r.value = sr_count[ERR_BAD_CMD_BIT];
    REG_BAD_ACCESS: r.value = sr_count[ERR_BAD_ACCESS_BIT];
    REG_ERR_CLEAR: r.value = '0;
    REG_CMD: r.value = sr_cmd_reg;
    REG_CMD_ADDR: r.value = sr_cmd_addr;
    REG_CMD_STATUS: r.value = {30'd0, sr_unclaimed, sr_busy(t)};
    default: r.known = 1'b0;
  endcase
endfunction

function automatic void sr_clear_state();
  sr_err = '0;
  foreach (sr_count[i]) sr_count[i] = 0;
  sr_credits = 0;
  sr_ctrl = '0;
  sr_enable = 1'b0;
  sr_enable_next = 1'b0;
  sr_deep = 1'b0;
  sr_irq_en = '0;
  sr_cmd_reg = '0;
  sr_cmd_addr = '0;
  sr_unclaimed = 1'b0;
  sr_cmds.delete();
  sr_busy_end = -1;
  sr_claim.delete();
  sr_raise.delete();
  sr_inc.delete();
  sr_unc_set.delete();
  sr_aw_done = 1'b0;
  sr_w_done = 1'b0;
  sr_b_wait = 1'b0;
  sr_r_wait = 1'b0;
  sr_wq.delete();
  sr_rq.delete();
  sr_setting_hold = 0;
  sr_status_clear = '0;
  sr_count_clear = '0;
  sr_mt_set = 1'b0;
  sr_mt_q.delete();
endfunction

// a write whose later handshake falls in clock t
function automatic void sr_write_checked(longint t);
  sr_write_t   w;
  logic [11:0] offset;
  w.addr = sr_aw_addr;
  w.data = sr_w_data;
  w.strb = sr_w_strb;
  w.check = t;
  w.response = -1;
  w.slverr = 1'b0;
  offset = {sr_aw_addr[11:2], 2'b00};
  sr_last_check = t;
  if (sr_aw_addr[19:12] == 0) begin
    w.timed = 1'b1;
    w.response = t + 1;
    if (w.strb != 4'hF) begin
      w.slverr = 1'b1;
      sr_add_raise(t + 1, ERR_BAD_ACCESS_BIT);
    end else if (offset == REG_CMD || offset == REG_CMD_ADDR ||
                 (offset >= REG_STAGING && offset < REG_STAGING + 12'(4 * STAGING_WORDS))) begin
      longint apply = t;
      if (apply < sr_busy_end) apply = sr_busy_end;
      if (apply < sr_r + SR_INIT_CLOCKS) apply = sr_r + SR_INIT_CLOCKS;
      if (apply != t) sr_held++;
      w.response = apply + 1;
      if (offset == REG_CMD && sr_bad_cmd(w.data)) begin
        w.slverr = 1'b1;
        sr_add_raise(apply + 1, ERR_BAD_CMD_BIT);
      end
    end else if (!sr_global_mapped(offset) || sr_global_read_only(offset)) begin
      w.slverr = 1'b1;
      sr_add_raise(t + 1, ERR_BAD_ACCESS_BIT);
    end else if (offset == REG_CTRL && w.data[CTRL_DEEP_BIT] != sr_ctrl[CTRL_DEEP_BIT]) begin
      if (sr_expect_refuse) begin
        w.slverr = 1'b1;
        sr_add_raise(t + 1, ERR_REFUSED_BIT);
      end else begin
        sr_add_claim(t, SR_CAUSE_SETTING);
        sr_add_claim(t + 1, SR_CAUSE_SETTING);
      end
    end else if (offset == REG_ERR_STATUS) begin
      sr_status_clear |= w.data[6:0];
      sr_last_clear = t;
    end else if (offset == REG_ERR_CLEAR) begin
      sr_count_clear |= w.data[6:0];
    end
  end else begin
    w.timed = 1'b0;
    // a dependency write keeps the header port closed up to its response
    if (sr_aw_addr[19:16] == 4'h2 && offset == SREG_DEPENDENCY && !sr_expect_refuse)
      sr_setting_hold++;
  end
  sr_wq.push_back(w);
endfunction

// the first clock of a write's response
function automatic void sr_write_response(longint t, logic [1:0] resp);
  sr_write_t   w;
  logic [11:0] offset;
  if (sr_wq.size() == 0) begin
    sr_fail($sformatf("write response in clock %0d with no write taken", t));
    return;
  end
  w = sr_wq.pop_front();
  offset = {w.addr[11:2], 2'b00};
  sr_resp_checked++;
  if (w.timed && t != w.response) begin
    sr_resp_bad++;
    sr_fail($sformatf("write %05h of %08h checked in clock %0d: response in %0d, rule gives %0d",
                      w.addr, w.data, w.check, t, w.response));
  end
  if (w.addr[19:12] == 0 || w.slverr) begin
    if ((resp == RESP_SLVERR) != w.slverr) begin
      sr_resp_bad++;
      sr_fail($sformatf("write %05h of %08h strb %h in clock %0d answered %0d", w.addr, w.data,
                        w.strb, w.check, resp));
    end
  end
  if (!w.timed) begin
    if (w.addr[19:16] == 4'h2 && offset == SREG_DEPENDENCY && !sr_expect_refuse &&
        sr_setting_hold != 0) begin
      sr_add_claim(t, SR_CAUSE_SETTING);
      sr_setting_hold--;
    end
    return;
  end
  if (w.slverr || resp != 2'b00) return;
  case (offset)
    REG_CTRL: begin
      sr_ctrl = w.data & 32'hF3;
      sr_enable_next = w.data[CTRL_ENABLE_BIT];
      sr_deep = w.data[CTRL_DEEP_BIT];
    end
    REG_IRQ_EN: sr_irq_en = w.data[6:0];
    REG_CMD_ADDR: sr_cmd_addr = w.data & 32'hFFFF;
    REG_CMD: begin
      sr_cmd_t c;
      longint latency;
      latency = sr_deep ? LATENCY_DEEP : LATENCY_SHALLOW;
      sr_cmd_reg = w.data & 32'hF77;
      c.op = w.data[2:0];
      c.response = t;
      c.slot = sr_free_clock(t + 1);
      if (c.slot != t + 1) sr_slots_moved++;
      sr_add_claim(c.slot, SR_CAUSE_SLOT);
      sr_slots++;
      if (c.op == OP_READ_CLEAR) begin
        longint idle;
        idle = sr_free_clock(c.slot + 1);
        if (idle != c.slot + 1) sr_idles_moved++;
        sr_add_claim(idle, SR_CAUSE_CLEAR_IDLE);
      end
      c.done = (c.op == OP_WRITE) ? c.slot + 1 : c.slot + latency - 6;
      if (c.op != OP_FLIP && sr_unclaimed_addr(w.data[7:4], sr_cmd_addr[15:0])) begin
        sr_unc_set[c.slot+latency-6] = 1'b1;
        sr_add_raise(c.slot + latency - 6, ERR_UNCLAIMED_BIT);
      end
      sr_last_slot = c.slot;
      sr_busy_end = c.done;
      sr_cmds.push_back(c);
      while (sr_cmds.size() > 8) void'(sr_cmds.pop_front());
      sr_unclaimed = sr_unc_set.exists(t);
    end
    default: ;
  endcase
endfunction

always @(posedge tb.clk) begin
  if (sr_on) begin
    if (!tb.rst_n) begin
      sr_clear_state();
      sr_r = -1;
    end else begin
      longint t;
      bit accept;
      bit ready_rule;
      bit irq_rule;
      t = tb.cycle;
      if (sr_r < 0) sr_r = t;

      // values seen in clock t, after the clears applied in clock t - 1
      sr_enable = sr_enable_next;
      sr_err &= ~sr_status_clear;
      for (int b = 0; b < ERR_BITS; b++) if (sr_count_clear[b]) sr_count[b] = 0;
      sr_status_clear = '0;
      sr_count_clear = '0;
      if (sr_raise.exists(t)) begin
        sr_err |= sr_raise[t];
        sr_raise.delete(t);
      end
      for (int b = 0; b < ERR_BITS; b++) begin
        if (sr_inc.exists(8 * t + b)) begin
          sr_count[b] += sr_inc[8*t+b];
          if (sr_count[b] > SR_COUNTER_MAX) sr_count[b] = SR_COUNTER_MAX;
          sr_inc.delete(8 * t + b);
        end
      end
      if (sr_unc_set.exists(t)) sr_unclaimed = 1'b1;

      // write and read responses first valid in clock t
      if (tb.axil_bvalid && !sr_b_wait) sr_write_response(t, tb.axil_bresp);
      sr_b_wait = tb.axil_bvalid && !tb.axil_bready;
      if (tb.axil_rvalid && !sr_r_wait) begin
        sr_read_t r;
        if (sr_rq.size() == 0) begin
          sr_fail($sformatf("read response in clock %0d with no read taken", t));
        end else begin
          r = sr_rq.pop_front();
          sr_resp_checked++;
          if (r.global && t != r.ar + 1) begin
            sr_resp_bad++;
            sr_fail($sformatf("global read %05h in clock %0d answered in %0d", r.addr, r.ar, t));
          end
          if (r.global && (tb.axil_rresp == RESP_SLVERR) != r.slverr) begin
            sr_resp_bad++;
            sr_fail($sformatf("global read %05h in clock %0d answered %0d", r.addr, r.ar,
                              tb.axil_rresp));
          end
          if (r.known) begin
            sr_read_checked++;
            if ((tb.axil_rdata & r.mask) != (r.value & r.mask)) begin
              sr_read_bad++;
              sr_fail($sformatf("read %05h in clock %0d: %08h, rule gives %08h (mask %08h)",
                                r.addr, r.ar, tb.axil_rdata, r.value, r.mask));
            end
          end
        end
      end
      sr_r_wait = tb.axil_rvalid && !tb.axil_rready;

      // address handshakes of clock t
      if (tb.axil_arvalid && tb.axil_arready) begin
        sr_read_t r;
        sr_expect(tb.axil_araddr, t, r);
        if (r.global && r.slverr) sr_add_raise(t + 1, ERR_BAD_ACCESS_BIT);
        sr_rq.push_back(r);
        sr_last_ar = t;
      end
      if (tb.axil_awvalid && tb.axil_awready) begin
        sr_aw_addr = tb.axil_awaddr;
        sr_aw_done = 1'b1;
      end
      if (tb.axil_wvalid && tb.axil_wready) begin
        sr_w_data = tb.axil_wdata;
        sr_w_strb = tb.axil_wstrb;
        sr_w_done = 1'b1;
      end
      if (sr_aw_done && sr_w_done) begin
        sr_aw_done = 1'b0;
        sr_w_done  = 1'b0;
        sr_write_checked(t);
      end
      if (sr_setting_hold != 0) sr_add_claim(t, SR_CAUSE_SETTING);

      // the header port and the interrupt in clock t
      sr_clocks++;
      ready_rule = t > sr_r + SR_INIT_CLOCKS && sr_enable && sr_credits != 0 &&
          !(sr_claim.exists(t) && sr_claim[t] != 0);
      if (tb.hdr_ready !== ready_rule) begin
        sr_ready_bad++;
        if (sr_ready_bad <= 20)
          sr_fail($sformatf("o_hdr_ready %0b in clock %0d, rule gives %0b (causes %0h, credits %0d, enable %0d)",
                            tb.hdr_ready, t, ready_rule, sr_claim.exists(t) ? sr_claim[t] : 0,
                            sr_credits, sr_enable));
      end
      if (!ready_rule) begin
        if (sr_claim.exists(t))
          for (int c = 0; c < SR_CAUSES; c++) if (sr_claim[t][c]) sr_low[c]++;
        if (sr_credits == 0) sr_low_credit++;
      end else if (tb.hdr_valid) begin
        sr_offered_high++;
      end
      irq_rule = (sr_err & sr_irq_en) != 0;
      if (!sr_irq_en[ERR_DIGEST_DROP_BIT] && tb.irq !== irq_rule) begin
        sr_irq_bad++;
        if (sr_irq_bad <= 20)
          sr_fail($sformatf("o_irq %0b in clock %0d, rule gives %0b (ERR_STATUS %02h, IRQ_EN %02h, last ERR_STATUS clear applied in clock %0d)",
                            tb.irq, t, irq_rule, sr_err, sr_irq_en, sr_last_clear));
      end
      sr_claim.delete(t);

      // credits, bad headers and second passes from clock t
      accept = tb.hdr_valid && tb.hdr_ready;
      if (accept) sr_last_accept = t;
      begin
        int n;
        n = int'(sr_credits) + int'(tb.tm_credit) - int'(accept);
        if (n > int'(SR_MAX_CREDITS)) begin
          n = SR_MAX_CREDITS;
          sr_overflows++;
          sr_add_raise(t + 2, ERR_CREDIT_OVF_BIT);
        end
        if (tb.tm_credit && accept && sr_credits == SR_MAX_CREDITS) sr_full_accepts++;
        sr_credits = n;
      end

      // meter time in the last six emitted bytes
      if (tb.tm_valid && sr_mt_on && sr_mt_q.size() != 0) begin
        logic [47:0] carried;
        logic [47:0] rule;
        int unsigned len;
        len = tb.tm_hdr_len;
        rule = sr_mt_q.pop_front();
        carried = '0;
        // W62 then H94, each most significant byte first
        for (int i = 0; i < 6; i++) carried = {carried[39:0], tb.tm_hdr[8*(len-6+i)+:8]};
        carried = {carried[15:0], carried[47:16]};
        sr_mt_checked++;
        if (len < 6 || carried != rule) begin
          sr_mt_bad++;
          sr_fail($sformatf("packet out in clock %0d carries meter time %012h, rule gives %012h",
                            t, carried, rule));
        end
      end
    end
  end
end

// Accepted headers are taken from the source's own record between edges, because the
// source drives its next header at the edge that accepts one.
always @(negedge tb.clk) begin
  if (sr_on && tb.rst_n) begin
    foreach (tb.u_src.accepted_q[i]) begin
      if (tb.u_src.accepted_q[i].seq >= sr_next_seq) begin
        accepted_t a;
        a = tb.u_src.accepted_q[i];
        sr_next_seq = a.seq + 1;
        if (tb.u_sb.model.bad_header(a.hdr)) begin
          sr_bad_hdrs++;
          if (sr_deep) sr_bad_hdr_deep++;
          sr_add_raise(a.cycle + 3, ERR_BAD_HDR_BIT);
        end else if (sr_deep && re_second_pass(a.hdr)) begin
          sr_reentries++;
          sr_add_claim(a.cycle + SR_REENTRY_OFFSET, SR_CAUSE_REENTRY);
        end
        if (sr_mt_on) begin
          if (!sr_mt_set || (a.hdr.timestamp - sr_mt_held) < 48'h8000_0000_0000)
            sr_mt_held = a.hdr.timestamp;
          sr_mt_set = 1'b1;
          sr_mt_q.push_back(sr_mt_held);
        end
      end
    end
  end
end

// a read whose address handshake is aimed at one clock
task automatic sr_read_at(input logic [19:0] addr, input longint target, output logic [31:0] value);
  /*verilator no_inline_task*/
  logic [1:0] resp;
  if (tb.cycle > target) sr_fail($sformatf("read of %05h aimed at clock %0d, already at %0d", addr,
                                            target, tb.cycle));
  while (tb.cycle < target) @(negedge tb.clk);
  tb.u_axil.read(addr, value, resp);
  if (sr_last_ar == target) sr_timed_hits++;
  else sr_fail($sformatf("read of %05h taken in clock %0d, aimed at %0d", addr, sr_last_ar, target));
endtask

// a write whose address and data handshakes are aimed at one clock
task automatic sr_write_at(input logic [19:0] addr, input logic [31:0] data, input longint target,
                           input logic [3:0] strb = 4'hF);
  /*verilator no_inline_task*/
  logic [1:0] resp;
  if (tb.cycle > target) sr_fail($sformatf("write of %05h aimed at clock %0d, already at %0d",
                                            addr, target, tb.cycle));
  while (tb.cycle < target) @(negedge tb.clk);
  fork
    tb.u_drv.write_resp(addr, data, strb, resp);
  join_none
  @(negedge tb.clk);
  if (sr_last_check == target) sr_timed_hits++;
  else sr_fail($sformatf("write of %05h taken in clock %0d, aimed at %0d", addr, sr_last_check,
                         target));
endtask

task automatic sr_wait_writes();
  /*verilator no_inline_task*/
  while (tb.u_axil.write_busy) @(posedge tb.clk);
  @(negedge tb.clk);
endtask

function automatic logic [19:0] sr_global(logic [11:0] offset);
  return GLOBAL_BASE + 20'(offset);
endfunction

// reset values, writes held through initialization and the first clock of init_done
task automatic sr_reset_values();
  /*verilator no_inline_task*/
  logic [31:0] value;
  logic [11:0] globals[$];
  globals = '{REG_ID, REG_CTRL, REG_STATUS, REG_ERR_STATUS, REG_IRQ_EN, REG_REFUSED, REG_CREDITS,
              REG_IN_FLIGHT, REG_PKT_IN, REG_PKT_OUT, REG_UNCLAIMED, REG_CREDIT_OVF, REG_BAD_HDR,
              REG_BAD_CMD, REG_BAD_ACCESS, REG_ERR_CLEAR, REG_CMD, REG_CMD_ADDR, REG_CMD_STATUS};

  // ingress enabled at once, so the header port shows the end of initialization, then a
  // staging write held until initialization is done
  sr_write_at(sr_global(REG_CTRL), 32'h1, sr_r + 2);
  sr_wait_writes();
  sr_write_at(sr_global(REG_STAGING), 32'h5EED_0001, sr_r + 8);
  foreach (globals[i]) begin
    tb.u_drv.rd(sr_global(globals[i]), value);
    if (globals[i] == REG_PKT_IN || globals[i] == REG_PKT_OUT)
      expect_that(value == 0, $sformatf("global %03h reads %08h after reset", globals[i], value));
  end
  for (int i = 0; i < STAGING_WORDS; i++) begin
    tb.u_drv.rd(sr_global(REG_STAGING) + 20'(4 * i), value);
    expect_that(value == 0, $sformatf("STAGING[%0d] reads %08h during initialization", i, value));
  end

  // ring registers
  tb.u_drv.rd_expect(PARSER_BASE + 20'(PREG_CFG), 32'h0);
  for (int i = 0; i < PARSER_ENTRY_WORDS; i++)
    tb.u_drv.rd_expect(PARSER_BASE + 20'(PREG_STAGING) + 20'(4 * i), 32'h0);
  foreach (sr_stage_regs[i]) begin
    tb.u_drv.rd_expect(tb.u_drv.stage_addr(0, sr_stage_regs[i]), 32'h0);
    tb.u_drv.rd_expect(tb.u_drv.stage_addr(11, sr_stage_regs[i]), 32'h0);
  end
  for (int k = 1; k < NUM_STAGES - 1; k++) begin
    tb.u_drv.rd_expect(tb.u_drv.stage_addr(k, SREG_DEPENDENCY), 32'h0);
    tb.u_drv.rd_expect(tb.u_drv.stage_addr(k, SREG_STATUS), 32'h0);
  end
  foreach (sr_emit_checked[i])
    tb.u_drv.rd_expect(DEPARSER_BASE + 20'(DREG_EMIT) + 20'(4 * sr_emit_checked[i]), 32'h0);
  for (int t = 0; t < DIGEST_TYPES; t++) begin
    tb.u_drv.rd_expect(DIGEST_BASE + 20'(GREG_FIELD) + 20'(64 * t), 32'h0);
    tb.u_drv.rd_expect(DIGEST_BASE + 20'(GREG_FIELD) + 20'(64 * t + 60), 32'h0);
  end
  tb.u_drv.rd_expect(DIGEST_BASE + 20'(GREG_RATE), 32'd65536);
  tb.u_drv.rd_expect(DIGEST_BASE + 20'(GREG_BURST), 32'd16);
  tb.u_drv.rd_expect(DIGEST_BASE + 20'(GREG_SENT), 32'd0);
  tb.u_drv.rd_expect(DIGEST_BASE + 20'(GREG_DROP_TOKEN), 32'd0);
  tb.u_drv.rd_expect(DIGEST_BASE + 20'(GREG_DROP_FULL), 32'd0);
  expect_that(tb.cycle < sr_r + SR_INIT_CLOCKS - 40, $sformatf(
              "reset reads ran to clock %0d, past initialization", tb.cycle - sr_r));

  // busy during initialization, init_done around its first clock, and the held write applied
  // at its end
  sr_read_at(sr_global(REG_CMD_STATUS), sr_r + SR_INIT_CLOCKS - 20, value);
  sr_read_at(sr_global(REG_STAGING), sr_r + SR_INIT_CLOCKS - 4, value);
  expect_that(value == 0, $sformatf("STAGING[0] before its held write reads %08h", value));
  sr_read_at(sr_global(REG_STATUS), sr_r + SR_INIT_CLOCKS - 1, value);
  sr_read_at(sr_global(REG_STATUS), sr_r + SR_INIT_CLOCKS + 1, value);
  sr_read_at(sr_global(REG_STAGING), sr_r + SR_INIT_CLOCKS + 3, value);
  expect_that(value == 32'h5EED_0001, $sformatf("STAGING[0] after its held write reads %08h", value));
  sr_wait_writes();
  tb.u_drv.wr(sr_global(REG_CTRL), 32'h0);
  tb.u_drv.staging_known[0] = 1'b0;
endtask


// the first packets after reset, with the meter time emitted behind every header
task automatic sr_meter_time();
  /*verilator no_inline_task*/
  logic [47:0] stamps[$];
  logic [47:0] start_stamp;
  tb.u_drv.wr(DEPARSER_BASE + 20'(DREG_EMIT) + 20'(4 * 126), {1'b1, 15'd0, 8'(ch(91)), 8'(cw(62))});
  tb.u_drv.wr(DEPARSER_BASE + 20'(DREG_EMIT) + 20'(4 * 127), {1'b1, 15'd0, 8'(ch(91)), 8'(ch(94))});
  repeat (30) @(posedge tb.clk);
  start_stamp = 48'hFFFF_FFFF_FF00;
  stamps = '{start_stamp, start_stamp + 48'd40, start_stamp - 48'd5, start_stamp + 48'd41,
             48'd30, 48'd20, 48'd30 + 48'h8000_0000_0000, 48'd29 + 48'h8000_0000_0000, 48'd32,
             48'd28, 48'd900, 48'h1234_5678_9ABC};
  sr_mt_on = 1'b1;
  foreach (stamps[i]) begin
    hdr_in_t h;
    h = u_prog.mixed_packet();
    h.timestamp = stamps[i];
    // a bad header moves the meter time too
    if (i == 9) h.byte_count = 9'd0;
    send(h);
    if (i % 3 == 2) repeat (5) @(posedge tb.clk);
  end
  for (int i = 0; i < 200; i++) send(u_prog.mixed_packet());
  drain();
  sr_mt_on = 1'b0;
  expect_that(sr_mt_checked == stamps.size() + 200, $sformatf(
              "%0d meter times checked, %0d headers sent", sr_mt_checked, stamps.size() + 200));
  tb.u_drv.wr(DEPARSER_BASE + 20'(DREG_EMIT) + 20'(4 * 126), 32'h0);
  tb.u_drv.wr(DEPARSER_BASE + 20'(DREG_EMIT) + 20'(4 * 127), 32'h0);
  repeat (30) @(posedge tb.clk);
endtask

// one command with the control registers read at an offset from its response
task automatic sr_command_at(input ctrl_op_e op, input int unsigned table_id,
                             input logic [15:0] addr, input longint reg_offset,
                             input logic [19:0] reg_addr);
  /*verilator no_inline_task*/
  logic [31:0] value;
  longint check;
  longint latency;
  latency = sr_deep ? LATENCY_DEEP : LATENCY_SHALLOW;
  tb.u_drv.wr(sr_global(REG_CMD_ADDR), 32'(addr));
  @(negedge tb.clk);
  check = tb.cycle + 1;
  sr_write_at(sr_global(REG_CMD), (32'(SR_STAGE) << CMD_STAGE_LSB) |
                                  (32'(table_id) << CMD_TABLE_LSB) | 32'(op), check);
  // response in check + 1, slot in check + 2
  if (reg_offset < 0)
    sr_read_at(reg_addr, check + 2 + latency + reg_offset, value);
  else sr_read_at(reg_addr, check + 1 + reg_offset, value);
  sr_wait_writes();
  tb.u_drv.wait_cmd_idle();
  if (op == OP_READ || op == OP_READ_CLEAR) begin
    if (tb.u_sb.read_q.size() != 0) void'(tb.u_sb.read_q.pop_front());
    for (int i = 0; i < STAGING_WORDS; i++) tb.u_drv.staging_known[i] = 1'b0;
  end
endtask

// rule 1: the control slot, busy, the read return and held writes
task automatic sr_commands();
  /*verilator no_inline_task*/
  logic [31:0] value;
  logic [31:0] row_word;
  longint slot;
  longint latency;
  latency = sr_deep ? LATENCY_DEEP : LATENCY_SHALLOW;

  // busy from the response, slot in the next clock, clear after it
  for (int offset = 0; offset < 3; offset++)
    sr_command_at(OP_WRITE, TBL_ACTION_DATA, 16'(SR_AD_ROW), offset, sr_global(REG_CMD_STATUS));

  // a read: busy and staging around the return
  tb.u_drv.ad_write(SR_STAGE, SR_AD_ROW + 1, {8{32'hC0DE_0000 + 32'(SR_AD_ROW)}});
  row_word = 32'hC0DE_0000 + 32'(SR_AD_ROW);
  for (int offset = -8; offset <= -6; offset++) begin
    tb.u_drv.wr(sr_global(REG_STAGING), 32'hDEAD_0000 + 32'(offset + 8));
    sr_command_at(OP_READ, TBL_ACTION_DATA, 16'(SR_AD_ROW + 1), offset, sr_global(REG_CMD_STATUS));
  end
  for (int offset = -7; offset <= -6; offset++) begin
    tb.u_drv.wr(sr_global(REG_STAGING), 32'hBEEF_0000);
    tb.u_drv.staging_known[0] = 1'b0;
    tb.u_drv.wr(sr_global(REG_CMD_ADDR), 32'(SR_AD_ROW + 1));
    @(negedge tb.clk);
    slot = tb.cycle + 3;
    sr_write_at(sr_global(REG_CMD), (32'(SR_STAGE) << CMD_STAGE_LSB) |
                                    (32'(TBL_ACTION_DATA) << CMD_TABLE_LSB) | 32'(OP_READ),
                tb.cycle + 1);
    sr_read_at(sr_global(REG_STAGING), slot + latency + offset, value);
    expect_that(value == ((offset == -7) ? 32'hBEEF_0000 : row_word), $sformatf(
                "STAGING[0] read %0d clocks after the slot: %08h", latency + offset, value));
    sr_wait_writes();
    tb.u_drv.wait_cmd_idle();
    void'(tb.u_sb.read_q.pop_front());
  end

  // a staging write held behind a read, and a command held behind a write
  tb.u_drv.wr(sr_global(REG_CMD_ADDR), 32'(SR_AD_ROW + 1));
  @(negedge tb.clk);
  slot = tb.cycle + 3;
  sr_write_at(sr_global(REG_CMD), (32'(SR_STAGE) << CMD_STAGE_LSB) |
                                  (32'(TBL_ACTION_DATA) << CMD_TABLE_LSB) | 32'(OP_READ),
              tb.cycle + 1);
  sr_wait_writes();
  sr_write_at(sr_global(REG_STAGING), 32'h0DD0_0001, tb.cycle + 5);
  sr_read_at(sr_global(REG_STAGING), slot + latency - 6, value);
  expect_that(value == row_word, $sformatf("STAGING[0] as busy clears: %08h", value));
  sr_read_at(sr_global(REG_STAGING), slot + latency - 4, value);
  expect_that(value == 32'h0DD0_0001, $sformatf("STAGING[0] after the held write: %08h", value));
  sr_wait_writes();
  void'(tb.u_sb.read_q.pop_front());
  for (int i = 0; i < STAGING_WORDS; i++) tb.u_drv.staging_known[i] = 1'b0;
  for (int i = 0; i < 3; i++) tb.u_drv.ad_write(SR_STAGE, SR_AD_ROW + 2 + i, {8{32'(i)}});
  tb.u_drv.wait_cmd_idle();
endtask

// rule 1 again with the ingress disabled and with no credits
task automatic sr_commands_closed();
  /*verilator no_inline_task*/
  drain();
  tb.u_drv.set_ctrl(1'b0, 1'b0, 4'd0);
  for (int offset = 0; offset < 3; offset++)
    sr_command_at(OP_WRITE, TBL_ACTION_DATA, 16'(SR_AD_ROW), offset, sr_global(REG_CMD_STATUS));
  sr_command_at(OP_READ, TBL_ACTION_DATA, 16'(SR_AD_ROW), -6, sr_global(REG_CMD_STATUS));
  tb.u_drv.set_ctrl(1'b1, 1'b0, 4'd0);

  // credits run out
  tb.u_tm.grant_enable = 1'b0;
  repeat (20) @(posedge tb.clk);
  send_n(sr_credits + 40);
  while (sr_credits != 0) @(posedge tb.clk);
  repeat (200) @(posedge tb.clk);
  expect_that(sr_credits == 0 && tb.u_src.send_q.size() != 0, "credits never ran out");
  for (int offset = 0; offset < 3; offset++)
    sr_command_at(OP_WRITE, TBL_ACTION_DATA, 16'(SR_AD_ROW), offset, sr_global(REG_CMD_STATUS));
  sr_command_at(OP_READ, TBL_ACTION_DATA, 16'(SR_AD_ROW), -7, sr_global(REG_CMD_STATUS));
  tb.u_tm.grant_enable = 1'b1;
  drain();
endtask

// rule 2: back-to-back headers with commands and read-and-clears among them
task automatic sr_stretch(input int unsigned headers, input int unsigned max_vlans);
  /*verilator no_inline_task*/
  logic [CTRL_DATA_BITS-1:0] data;
  tb.u_src.gap_pct = 0;
  for (int i = 0; i < headers; i++) begin
    hdr_in_t h;
    pkt_desc_t d;
    if (max_vlans > 3) begin
      d = u_prog.base_desc();
      d.proto = 8'd17;
      d.vlans = (i % 7 == 6) ? 0 : $urandom_range(max_vlans, 0);
      h = u_prog.packet(d);
    end else begin
      h = u_prog.mixed_packet();
    end
    if (i % 50 == 17) h.byte_count = 9'd0;
    send(h);
  end
  while (tb.u_src.send_q.size() > 40) begin
    case ($urandom_range(5, 0))
      0, 1: tb.u_drv.ad_write(SR_STAGE, SR_AD_ROW + $urandom_range(7, 0), {8{$urandom}});
      2: tb.u_drv.table_read(SR_STAGE, TBL_ACTION_DATA, 16'(SR_AD_ROW + $urandom_range(7, 0)), 8,
                             1'b0, data);
      default:
      tb.u_drv.table_read(SR_STAGE, TBL_SALU0, 16'(SR_SALU_ROW + $urandom_range(3, 0)), 4, 1'b1,
                          data);
    endcase
    repeat ($urandom_range(6, 0)) @(posedge tb.clk);
  end
  drain();
endtask

task automatic sr_err_read(input logic [11:0] offset, input longint target);
  /*verilator no_inline_task*/
  logic [31:0] value;
  sr_read_at(sr_global(offset), target, value);
endtask

// rules 4 and 5: raise clocks, the interrupt, clears and access order
task automatic sr_errors();
  /*verilator no_inline_task*/
  logic [31:0] value;
  longint c;
  longint latency;
  latency = sr_deep ? LATENCY_DEEP : LATENCY_SHALLOW;
  tb.u_drv.wr(sr_global(REG_IRQ_EN), 32'h6F);

  // bad access and bad command: the response clock, and the clock before it
  for (int i = 0; i < 2; i++) begin
    @(negedge tb.clk);
    c = tb.cycle + 1;
    fork
      sr_write_at(sr_global(12'h0F0), 32'h1, c);
      sr_err_read(REG_ERR_STATUS, c + i);
    join
    sr_wait_writes();
    sr_err_read(REG_BAD_ACCESS, tb.cycle + 2);
    @(negedge tb.clk);
    c = tb.cycle + 1;
    fork
      sr_write_at(sr_global(REG_CMD), 32'h0000_0C01, c);
      sr_err_read(REG_ERR_STATUS, c + i);
    join
    sr_wait_writes();
    sr_err_read(REG_CMD, tb.cycle + 2);
    tb.u_drv.wr(sr_global(REG_ERR_STATUS), 32'h7F);
  end

  // wstrb other than all ones, to CMD while a command is busy
  tb.u_drv.wr(sr_global(REG_CMD_ADDR), 32'(SR_AD_ROW));
  tb.u_drv.wr(sr_global(REG_CMD), (32'(SR_STAGE) << CMD_STAGE_LSB) |
                                  (32'(TBL_ACTION_DATA) << CMD_TABLE_LSB) | 32'(OP_READ));
  @(negedge tb.clk);
  sr_write_at(sr_global(REG_CMD), 32'h1, tb.cycle + 1, 4'h3);
  sr_wait_writes();
  tb.u_drv.wait_cmd_idle();
  void'(tb.u_sb.read_q.pop_front());
  for (int i = 0; i < STAGING_WORDS; i++) tb.u_drv.staging_known[i] = 1'b0;

  // a read answered SLVERR and a write answered SLVERR in one clock count two
  @(negedge tb.clk);
  c = tb.cycle + 1;
  fork
    sr_write_at(sr_global(12'h0F4), 32'h1, c);
    sr_read_at(sr_global(12'h0F8), c, value);
  join
  sr_wait_writes();
  sr_err_read(REG_BAD_ACCESS, tb.cycle + 2);

  // unclaimed: S + L - 7 and S + L - 6
  for (int i = 0; i < 2; i++) begin
    tb.u_drv.wr(sr_global(REG_ERR_STATUS), 32'h7F);
    tb.u_drv.wr(sr_global(REG_CMD_ADDR), 32'(16'h0100 + 16'(i)));
    @(negedge tb.clk);
    c = tb.cycle + 1;
    sr_write_at(sr_global(REG_CMD), (32'(SR_STAGE) << CMD_STAGE_LSB) |
                                    (32'(TBL_STASH) << CMD_TABLE_LSB) | 32'(OP_WRITE), c);
    sr_err_read(REG_ERR_STATUS, c + 2 + latency - 7 + i);
    sr_err_read(REG_CMD_STATUS, tb.cycle + 2);
    sr_wait_writes();
  end

  // bad header: a + 2 and a + 3, and a clear in the raise clock keeps the bit
  for (int i = 0; i < 3; i++) begin
    hdr_in_t h;
    tb.u_drv.wr(sr_global(REG_ERR_STATUS), 32'h7F);
    repeat (4) @(posedge tb.clk);
    @(negedge tb.clk);
    c = tb.cycle + 1;
    h = u_prog.mixed_packet();
    h.byte_count = 9'd0;
    send(h);
    if (i < 2) begin
      sr_err_read(REG_ERR_STATUS, c + 2 + i);
    end else begin
      sr_write_at(sr_global(REG_ERR_STATUS), 32'h7F, c + 2);
      sr_err_read(REG_ERR_STATUS, tb.cycle + 1);
    end
    expect_that(sr_last_accept == c, $sformatf("bad header accepted in clock %0d, offered for %0d",
                                               sr_last_accept, c));
    sr_wait_writes();
  end

  // refused: a change of parse depth with packets in flight
  send_n(20);
  repeat (10) @(posedge tb.clk);
  sr_expect_refuse = 1'b1;
  for (int i = 0; i < 2; i++) begin
    @(negedge tb.clk);
    c = tb.cycle + 1;
    fork
      sr_write_at(sr_global(REG_CTRL), 32'h3, c);
      sr_err_read(REG_ERR_STATUS, c + i);
    join
    sr_wait_writes();
  end
  sr_expect_refuse = 1'b0;
  sr_err_read(REG_REFUSED, tb.cycle + 2);

  // ERR_CLEAR leaves the status alone
  tb.u_drv.wr(sr_global(REG_ERR_CLEAR), 32'h7F);
  sr_err_read(REG_ERR_STATUS, tb.cycle + 2);
  sr_err_read(REG_BAD_HDR, tb.cycle + 2);

  // a read in the check clock of a write returns the old value
  foreach (sr_order_regs[i]) begin
    @(negedge tb.clk);
    c = tb.cycle + 1;
    fork
      sr_write_at(sr_global(sr_order_regs[i]), sr_order_values[i], c);
      sr_read_at(sr_global(sr_order_regs[i]), c, value);
    join
    sr_wait_writes();
    sr_err_read(sr_order_regs[i], tb.cycle + 2);
  end
  tb.u_drv.wr(sr_global(REG_IRQ_EN), 32'h6F);
  drain();
endtask


// rule 8: bad commands leave CMD and the unclaimed bit, a flip ignores table, stage and high address
task automatic sr_bad_commands();
  /*verilator no_inline_task*/
  logic [31:0] value;
  logic [31:0] bad[$];
  bad = '{32'h0000_0000, 32'h0000_0005, 32'h0000_0006, 32'h0000_0007, 32'h0000_09A1,
          32'h0000_0C22, 32'h0000_0F03, 32'h0000_0AF1};
  tb.u_drv.command(OP_WRITE, SR_STAGE, TBL_INSTR, 16'(5 * 16 + 14));
  tb.u_drv.wait_cmd_idle();
  repeat (LATENCY_SHALLOW) @(posedge tb.clk);
  foreach (bad[i]) begin
    tb.u_drv.wr_expect(sr_global(REG_CMD), bad[i], 4'hF, RESP_SLVERR);
    sr_err_read(REG_CMD, tb.cycle + 2);
    sr_err_read(REG_CMD_STATUS, tb.cycle + 2);
  end
  sr_err_read(REG_BAD_CMD, tb.cycle + 2);
  expect_that(sr_unclaimed, "the unclaimed bit was never set before the bad commands");

  // flips with every ignored field set
  for (int i = 0; i < 2; i++) begin
    tb.u_drv.wr(sr_global(REG_CMD_ADDR), 32'hF800);
    tb.u_drv.wr(sr_global(REG_CMD), 32'h0000_0FF4);
    tb.u_drv.wait_cmd_idle();
    tb.u_drv.active_bank[11] = !tb.u_drv.active_bank[11];
    tb.u_drv.rd_expect(tb.u_drv.stage_addr(11, SREG_STATUS), 32'(tb.u_drv.active_bank[11]));
    tb.u_drv.rd_expect(tb.u_drv.stage_addr(10, SREG_STATUS), 32'(tb.u_drv.active_bank[10]));
    sr_err_read(REG_CMD_STATUS, tb.cycle + 2);
  end
  expect_that(sr_err[ERR_BAD_CMD_BIT] && !sr_err[ERR_BAD_ACCESS_BIT], "flips raised an error");
endtask

// rule 3: deep mode with second passes among commands
task automatic sr_deep_mode();
  /*verilator no_inline_task*/
  longint moved_before;
  drain();
  tb.u_drv.set_ctrl(1'b0, 1'b0, 4'd0);
  tb.u_drv.wait_idle();
  tb.u_drv.set_ctrl(1'b0, 1'b1, 4'd0);
  tb.u_drv.set_ctrl(1'b1, 1'b1, 4'd0);
  tb.u_sb.new_program(LATENCY_DEEP);
  moved_before = sr_slots_moved;
  sr_stretch(length_arg("sr_deep", 2000), 13);
  expect_that(sr_slots_moved > moved_before, "no command slot was moved by a second pass");
  drain();
  tb.u_drv.set_ctrl(1'b0, 1'b1, 4'd0);
  tb.u_drv.wait_idle();
  tb.u_drv.set_ctrl(1'b0, 1'b0, 4'd0);
  tb.u_drv.set_ctrl(1'b1, 1'b0, 4'd0);
  tb.u_sb.new_program(LATENCY_SHALLOW);
endtask

// rule 9: a credit returned at 4,095 in the clock a header is accepted, then one dropped
task automatic sr_credit_full();
  /*verilator no_inline_task*/
  longint c;
  longint accepts_before;
  drain();
  tb.u_tm.grant_enable = 1'b0;
  repeat (10) @(posedge tb.clk);
  tb.u_tm.places = SR_MAX_CREDITS;
  tb.u_tm.release_due.delete();
  tb.u_tm.free_places = SR_MAX_CREDITS - sr_credits;
  tb.u_tm.hold_min = 0;
  tb.u_tm.hold_max = 0;
  tb.u_tm.credit_pct = 100;
  tb.u_tm.grant_enable = 1'b1;
  while (sr_credits != SR_MAX_CREDITS) @(posedge tb.clk);
  repeat (10) @(posedge tb.clk);
  accepts_before = sr_full_accepts;
  for (int i = 0; i < 2; i++) begin
    @(negedge tb.clk);
    c = tb.cycle + 1;
    tb.u_tm.extra_credit_at = c - 1;
    send(u_prog.mixed_packet());
    sr_err_read(REG_CREDITS, c + 2);
    expect_that(sr_last_accept == c, $sformatf("header accepted in clock %0d, offered for %0d",
                                               sr_last_accept, c));
    // its place comes back and the credit is dropped
    sr_err_read(REG_ERR_STATUS, c + LATENCY_SHALLOW + 2 + i);
    sr_err_read(REG_CREDIT_OVF, tb.cycle + 2);
    drain();
    tb.u_drv.wr(sr_global(REG_ERR_STATUS), 32'h7F);
  end
  expect_that(sr_full_accepts - accepts_before == 2, $sformatf(
              "%0d credits returned at 4,095 with a header accepted", sr_full_accepts - accepts_before));
endtask

// a second reset: init_done in clock R + 8,193 itself, and a command held through initialization
task automatic sr_second_reset();
  /*verilator no_inline_task*/
  logic [31:0] value;
  tb.block_reset(8);
  @(negedge tb.clk);
  sr_write_at(sr_global(REG_CMD), (32'(SR_STAGE) << CMD_STAGE_LSB) |
                                  (32'(TBL_ACTION_DATA) << CMD_TABLE_LSB) | 32'(OP_WRITE),
              sr_r + 3);
  sr_read_at(sr_global(REG_CMD_STATUS), sr_r + 100, value);
  sr_read_at(sr_global(REG_STATUS), sr_r + SR_INIT_CLOCKS - 2, value);
  sr_read_at(sr_global(REG_STATUS), sr_r + SR_INIT_CLOCKS, value);
  sr_read_at(sr_global(REG_CMD_STATUS), sr_r + SR_INIT_CLOCKS + 2, value);
  sr_read_at(sr_global(REG_CMD_STATUS), sr_r + SR_INIT_CLOCKS + 4, value);
  sr_wait_writes();
  expect_that(sr_last_slot == sr_r + SR_INIT_CLOCKS + 2, $sformatf(
              "command held through initialization entered in clock R+%0d", sr_last_slot - sr_r));
  for (int i = 0; i < STAGING_WORDS; i++) tb.u_drv.staging_known[i] = 1'b0;
  repeat (200) @(posedge tb.clk);
endtask

task automatic test_spec_rules();
  /*verilator no_inline_task*/
  re_parse = new();
  tb.u_tm.set_places(512);
  tb.u_tm.credit_pct = 100;
  tb.u_tm.hold_min = 0;
  tb.u_tm.hold_max = 6;
  tb.u_tm.grant_enable = 1'b1;
  tb.u_src.gap_pct = 0;
  tb.u_sink.ready_pct = 100;
  tb.u_axil.max_delay = 0;
  tb.u_axil.ready_pct = 100;
  sr_on = 1'b1;
  tb.block_reset(8);
  sent_since_reset = 0;
  @(negedge tb.clk);
  expect_that(sr_r >= 0, "no clock R seen");
  sr_reset_values();

  u_prog.load_l2l3(1'b0);
  tb.u_sb.new_program(LATENCY_SHALLOW);
  $display("test: meter time at clock %0d", tb.cycle);
  sr_meter_time();
  $display("test: commands at clock %0d", tb.cycle);
  sr_commands();
  $display("test: commands closed at clock %0d", tb.cycle);
  sr_commands_closed();
  $display("test: stretch at clock %0d", tb.cycle);
  sr_stretch(length_arg("sr_headers", 3000), 3);
  $display("test: errors at clock %0d", tb.cycle);
  sr_errors();
  $display("test: bad commands at clock %0d", tb.cycle);
  sr_bad_commands();
  $display("test: deep mode at clock %0d", tb.cycle);
  sr_deep_mode();
  $display("test: credit full at clock %0d", tb.cycle);
  sr_credit_full();
  drain();
  $display("test: second reset at clock %0d", tb.cycle);
  sr_second_reset();

  $display("test: %0d clocks compared, o_hdr_ready low for slots %0d, clear idles %0d, second passes %0d, setting changes %0d, no credit %0d; %0d offered clocks with o_hdr_ready high",
           sr_clocks, sr_low[SR_CAUSE_SLOT], sr_low[SR_CAUSE_CLEAR_IDLE], sr_low[SR_CAUSE_REENTRY],
           sr_low[SR_CAUSE_SETTING], sr_low_credit, sr_offered_high);
  $display("test: %0d command slots (%0d moved by a second pass, %0d clear idles moved), %0d held writes, %0d second passes, %0d bad headers (%0d in deep mode)",
           sr_slots, sr_slots_moved, sr_idles_moved, sr_held, sr_reentries, sr_bad_hdrs,
           sr_bad_hdr_deep);
  $display("test: %0d reads and %0d responses checked, %0d aimed accesses, %0d meter times, %0d credits dropped, %0d credits at 4,095 beside an accept",
           sr_read_checked, sr_resp_checked, sr_timed_hits, sr_mt_checked, sr_overflows,
           sr_full_accepts);
  expect_that(sr_ready_bad == 0, $sformatf("%0d clocks of o_hdr_ready against the rule", sr_ready_bad));
  expect_that(sr_irq_bad == 0, $sformatf("%0d clocks of o_irq against the rule", sr_irq_bad));
  expect_that(sr_read_bad == 0 && sr_resp_bad == 0, $sformatf(
              "%0d reads and %0d responses against the rules", sr_read_bad, sr_resp_bad));
  expect_that(sr_mt_bad == 0, $sformatf("%0d meter times against the rule", sr_mt_bad));
  expect_that(sr_low[SR_CAUSE_SLOT] > 100 && sr_low[SR_CAUSE_CLEAR_IDLE] > 20 &&
              sr_low[SR_CAUSE_REENTRY] > 100 && sr_low[SR_CAUSE_SETTING] >= 4 &&
              sr_low_credit > 100,
              "a cause of o_hdr_ready low was not reached often enough");
  expect_that(sr_idles_moved > 0 && sr_held > 10 && sr_overflows == 2 && sr_bad_hdr_deep > 5,
              "a case of the rules was not reached");
  check_counters();
  finish(1000);
endtask

task automatic dispatch_spec_rules(input string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "spec_rules": test_spec_rules();
    default: found = 1'b0;
  endcase
endtask
