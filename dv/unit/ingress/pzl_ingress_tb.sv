module pzl_ingress_tb
  import pzl_pkg::*;
  import pzl_phv_pkg::*;
#(
    // 0 the ingress build, 1 the egress build
    parameter int unsigned DIRECTION = 0
);

  localparam direction_e DUT_DIRECTION = direction_e'(DIRECTION);
  localparam bit EGRESS = (DUT_DIRECTION == DIR_EGRESS);

  localparam int unsigned PLANNED_CHECKS = 40000;
  localparam int unsigned WATCHDOG_CYCLES = 60000;
  localparam int unsigned CREDIT_MAX = 4095;
  localparam logic [TS_W-1:0] HALF_RANGE = 48'h8000_0000_0000;

  logic                       clk;
  logic                       rst_n;
  logic                       hdr_valid;
  logic                       hdr_ready;
  logic       [ HDR_BITS-1:0] hdr_data;
  logic       [HDR_LEN_W-1:0] hdr_byte_count;
  logic       [   PORT_W-1:0] hdr_port;
  logic       [PKT_LEN_W-1:0] hdr_pkt_len;
  logic       [     TS_W-1:0] hdr_timestamp;
  tm_deq_t                    hdr_deq;
  logic       [META_BITS-1:0] hdr_word;
  logic                       tm_credit;
  logic                       enable;
  logic                       init_done;
  logic                       setting_hold;
  logic       [          3:0] first_table;
  logic                       claim;
  logic                       ctrl_req_valid;
  ctrl_req_t                  ctrl_req;
  logic                       ctrl_req_ready;
  parser_in_t                 parser_in;
  logic       [ CREDIT_W-1:0] credits;
  logic                       credit_overflow;
  logic                       bad_hdr;
  logic                       pkt_in;
  logic                       admit;

  // the ingress build takes no parameter, so that its netlist can stand in for it
  if (EGRESS) begin : g_egress
    pzl_ingress #(
        .DIRECTION(DIR_EGRESS)
    ) dut (
        .i_clk            (clk),
        .i_rst_n          (rst_n),
        .i_hdr_valid      (hdr_valid),
        .o_hdr_ready      (hdr_ready),
        .i_hdr_data       (hdr_data),
        .i_hdr_byte_count (hdr_byte_count),
        .i_hdr_port       (hdr_port),
        .i_hdr_pkt_len    (hdr_pkt_len),
        .i_hdr_timestamp  (hdr_timestamp),
        .i_hdr_deq        (hdr_deq),
        .i_tm_credit      (tm_credit),
        .i_enable         (enable),
        .i_init_done      (init_done),
        .i_setting_hold   (setting_hold),
        .i_first_table    (first_table),
        .i_claim          (claim),
        .i_ctrl_req_valid (ctrl_req_valid),
        .i_ctrl_req       (ctrl_req),
        .o_ctrl_req_ready (ctrl_req_ready),
        .o_parser_in      (parser_in),
        .o_credits        (credits),
        .o_credit_overflow(credit_overflow),
        .o_bad_hdr        (bad_hdr),
        .o_pkt_in         (pkt_in),
        .o_admit          (admit)
    );
  end else begin : g_ingress
    pzl_ingress dut (
        .i_clk            (clk),
        .i_rst_n          (rst_n),
        .i_hdr_valid      (hdr_valid),
        .o_hdr_ready      (hdr_ready),
        .i_hdr_data       (hdr_data),
        .i_hdr_byte_count (hdr_byte_count),
        .i_hdr_port       (hdr_port),
        .i_hdr_pkt_len    (hdr_pkt_len),
        .i_hdr_timestamp  (hdr_timestamp),
        .i_hdr_deq        (hdr_deq),
        .i_tm_credit      (tm_credit),
        .i_enable         (enable),
        .i_init_done      (init_done),
        .i_setting_hold   (setting_hold),
        .i_first_table    (first_table),
        .i_claim          (claim),
        .i_ctrl_req_valid (ctrl_req_valid),
        .i_ctrl_req       (ctrl_req),
        .o_ctrl_req_ready (ctrl_req_ready),
        .o_parser_in      (parser_in),
        .o_credits        (credits),
        .o_credit_overflow(credit_overflow),
        .o_bad_hdr        (bad_hdr),
        .o_pkt_in         (pkt_in),
        .o_admit          (admit)
    );
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // bookkeeping
  int unsigned checks;
  int unsigned errors;
  int unsigned cycle;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // stimulus intent, applied at each falling edge
  int unsigned                hdr_pct;
  int unsigned                credit_pct;
  int unsigned                credit_left;
  int unsigned                claim_pct;
  int unsigned                ctrl_pct;
  int unsigned                ts_mode;
  int unsigned                bad_pct;
  int unsigned                hold_pct;
  int unsigned                hold_left;
  bit                         claim_force;
  bit                         credit_on_ready;
  bit                         ctrl_force;
  bit                         ctrl_op_fixed;
  ctrl_op_e                   ctrl_op_next;
  bit                         last_accept;
  bit                         last_take;
  logic        [    TS_W-1:0] ts_base;

  // reference state
  int unsigned                credit_model;
  bit                         overflow_expected;
  bit                         mtime_seen;
  logic        [    TS_W-1:0] mtime_model;
  bit                         prev_rst;
  bit                         prev_enable;
  bit                         prev_init_done;
  bit                         prev_hold;
  bit                         prev_ctrl_valid;
  bit                         prev_take;
  bit                         prev_clear;
  bit                         this_claimed;
  int                         clear_gaps;
  int                         gaps_moved;
  bit          [CLAIM_LEAD:1] claim_hist;
  parser_in_t                 exp_pipe           [INGRESS_LAT];
  bit                         exp_bad_pipe       [INGRESS_LAT];

  // counters for the directed checks
  int unsigned                accepted;
  int unsigned                taken;
  int unsigned                overflows;
  int unsigned                ctrl_wins;
  int unsigned                claim_blocks;
  int unsigned                mtime_held;
  int unsigned                bad_seen;
  int unsigned                held_clocks;
  slot_kind_e                 kind_at            [int unsigned];
  int unsigned                copies_seen        [          4];
  int unsigned                egress_bad_seen;
  int unsigned                records_checked;
  int unsigned                forced_claim_cycle;

  // container write by the package's byte numbering
  function automatic void put_cont(inout phv_t phv, input cont_idx_t idx, input logic [31:0] value);
    int unsigned base;
    int unsigned width;
    base  = cont_byte_base(idx);
    width = cont_bytes(idx);
    for (int i = 0; i < 4; i++) begin
      if (i < width) begin
        phv.data[8*(base+i)+:8] = value[8*i+:8];
      end
    end
    phv.valid[idx] = 1'b1;
  endfunction

  function automatic logic [31:0] cont_value(phv_t phv, cont_idx_t idx);
    logic [31:0] value;
    value = '0;
    for (int i = 0; i < cont_bytes(idx); i++) begin
      value[8*i+:8] = phv.data[8*(cont_byte_base(idx)+i)+:8];
    end
    return value;
  endfunction

  function automatic bit rule_broken(logic [HDR_LEN_W-1:0] count, logic [PKT_LEN_W-1:0] len);
    return (count == 0) || (count > 256) || (int'(count) > int'(len));
  endfunction

  function automatic logic [TS_W-1:0] next_timestamp();
    logic [TS_W-1:0] t;
    unique case (ts_mode)
      0: t = ts_base + TS_W'($urandom_range(0, 20));
      1: t = ts_base - TS_W'($urandom_range(0, 30)) + TS_W'($urandom_range(0, 40));
      default:
      t = ($urandom_range(0, 9) == 0) ? ts_base + HALF_RANGE + TS_W'($urandom_range(0, 3)) :
          ts_base + TS_W'($urandom_range(0, 5));
    endcase
    return t;
  endfunction

  task automatic new_header();
    hdr_data = '0;
    for (int i = 0; i < HDR_BITS / 32; i++) begin
      hdr_data[32*i+:32] = $urandom();
    end
    hdr_port = PORT_W'($urandom());
    hdr_pkt_len = PKT_LEN_W'($urandom_range(60, 9000));
    hdr_byte_count = HDR_LEN_W'($urandom_range(1, 256));
    if (int'(hdr_byte_count) > int'(hdr_pkt_len)) begin
      hdr_byte_count = HDR_LEN_W'(hdr_pkt_len);
    end
    if ($urandom_range(0, 99) < bad_pct) begin
      unique case ($urandom_range(
          0, 3
      ))
        0: hdr_byte_count = '0;
        1: hdr_byte_count = HDR_LEN_W'($urandom_range(257, 511));
        2: begin
          hdr_pkt_len = PKT_LEN_W'($urandom_range(1, 255));
          hdr_byte_count = HDR_LEN_W'(hdr_pkt_len) +
              HDR_LEN_W'($urandom_range(1, 256 - int'(hdr_pkt_len)));
        end
        default: hdr_byte_count = 9'd257;
      endcase
    end
    hdr_timestamp = next_timestamp();
    if (EGRESS) new_deq();
  endtask

  // TM fields and the ingress word of a dequeued copy; kind 3 is never sent but is carried
  task automatic new_deq();
    for (int i = 0; i < META_BITS / 32; i++) begin
      hdr_word[32*i+:32] = $urandom();
    end
    hdr_deq.meta = tm_meta_t'(hdr_word);
    hdr_deq.queue_id = QUEUE_W'($urandom());
    hdr_deq.copy = copy_kind_e'(($urandom_range(0, 19) == 0) ? 2'd3 : 2'($urandom_range(0, 2)));
    hdr_deq.rid = (hdr_deq.copy == COPY_MCAST) ? RID_W'($urandom()) : '0;
    hdr_deq.enq_depth = QDEPTH_W'($urandom());
    hdr_deq.deq_depth = QDEPTH_W'($urandom());
    hdr_deq.enq_timestamp = hdr_timestamp - TS_W'($urandom_range(0, 5000));
  endtask

  task automatic new_ctrl();
    ctrl_req = '0;
    ctrl_req.ctrl.op = ctrl_op_fixed ? ctrl_op_next : ctrl_op_e'($urandom_range(1, 5));
    ctrl_req.ctrl.stage = 4'($urandom_range(0, 11));
    ctrl_req.ctrl.tbl = table_e'($urandom_range(0, 3));
    ctrl_req.ctrl.addr = 16'($urandom());
    ctrl_req.ctrl.flip_mask = 12'($urandom());
    for (int i = 0; i < CTRL_DATA_BITS / 32; i++) begin
      ctrl_req.data[32*i+:32] = $urandom();
    end
  endtask

  // drive the inputs of the coming clock
  task automatic drive();
    // an offered header may be kept or replaced
    if (hdr_valid && !last_accept && ($urandom_range(0, 3) != 0)) begin
      hdr_valid = 1'b1;
    end else begin
      hdr_valid = ($urandom_range(0, 99) < hdr_pct);
      new_header();
    end

    tm_credit = 1'b0;
    if (credit_left > 0) begin
      tm_credit = 1'b1;
      credit_left--;
    end else if ($urandom_range(0, 99) < credit_pct) begin
      tm_credit = 1'b1;
    end
    if (credit_on_ready && hdr_ready) begin
      tm_credit = 1'b1;
    end

    setting_hold = (hold_left > 0) || ($urandom_range(0, 99) < hold_pct);
    if (hold_left > 0) hold_left--;

    claim = claim_force || ($urandom_range(0, 99) < claim_pct);
    if (claim_force) begin
      forced_claim_cycle = cycle;
    end
    claim_force = 1'b0;

    if (!(ctrl_req_valid && !last_take)) begin
      ctrl_req_valid = ctrl_force || ($urandom_range(0, 99) < ctrl_pct);
      ctrl_force = 1'b0;
      new_ctrl();
    end
  endtask

  function automatic parser_in_t expected_header();
    parser_in_t e;
    logic [TS_W-1:0] diff;
    e = '0;
    diff = hdr_timestamp - mtime_model;
    if (!mtime_seen || (diff < HALF_RANGE)) begin
      mtime_model = hdr_timestamp;
    end else begin
      mtime_held++;
    end
    mtime_seen = 1'b1;
    e.slot.kind = SLOT_PKT;
    e.slot.next_table = first_table;
    put_cont(e.slot.phv, C_TS_LO, hdr_timestamp[31:0]);
    put_cont(e.slot.phv, C_TS_HI, 32'(hdr_timestamp[47:32]));
    put_cont(e.slot.phv, C_MTIME_LO, mtime_model[31:0]);
    put_cont(e.slot.phv, C_MTIME_HI, 32'(mtime_model[47:32]));
    put_cont(e.slot.phv, C_PKT_LEN, 32'(hdr_pkt_len));
    put_cont(e.slot.phv, C_BYTE_COUNT, 32'(hdr_byte_count));
    if (EGRESS) begin
      put_egress(e.slot.phv);
    end else begin
      put_cont(e.slot.phv, C_IN_PORT, 32'(hdr_port));
    end
    e.slice = hdr_data;
    e.byte_count = hdr_byte_count;
    e.bad_hdr = rule_broken(hdr_byte_count, hdr_pkt_len);
    return e;
  endfunction

  // egress admission table: the ingress word, the copy's port and the TM fields
  function automatic void put_egress(inout phv_t phv);
    put_cont(phv, C_IN_PORT, 32'(hdr_deq.meta.in_port));
    put_cont(phv, C_EGRESS_PORT, 32'(hdr_port));
    put_cont(phv, C_MIRROR, 32'(hdr_deq.meta.mirror));
    put_cont(phv, C_MCAST, 32'(hdr_deq.meta.mcast));
    put_cont(phv, C_QUEUE, 32'(hdr_deq.queue_id));
    put_cont(phv, C_FLAGS, 32'd0);
    put_cont(phv, C_COLOR, 32'(hdr_deq.meta.color));
    put_cont(phv, C_DIGEST_TYPE, 32'd0);
    // user metadata by its bit positions in the word, W48 from bits 287:256
    for (int i = 0; i < NUM_USER_META; i++) begin
      put_cont(phv, cont_idx_t'(W_BASE + USER_META_FIRST_W + i), hdr_word[256+32*i+:32]);
    end
    put_cont(phv, C_ARRIVAL_LO, hdr_deq.meta.timestamp[31:0]);
    put_cont(phv, C_ARRIVAL_HI, 32'(hdr_deq.meta.timestamp[47:32]));
    put_cont(phv, C_ENQ_TS_LO, hdr_deq.enq_timestamp[31:0]);
    put_cont(phv, C_ENQ_TS_HI, 32'(hdr_deq.enq_timestamp[47:32]));
    put_cont(phv, C_ENQ_DEPTH, 32'(hdr_deq.enq_depth));
    put_cont(phv, C_DEQ_DEPTH, 32'(hdr_deq.deq_depth));
    put_cont(phv, C_RID, 32'(hdr_deq.rid));
    put_cont(phv, C_COPY, 32'(hdr_deq.copy));
    put_cont(phv, C_IN_PARSE_ERR, 32'(hdr_deq.meta.parse_err));
    copies_seen[hdr_deq.copy]++;
    if (rule_broken(hdr_byte_count, hdr_pkt_len)) egress_bad_seen++;
  endfunction

  function automatic parser_in_t expected_ctrl();
    parser_in_t e;
    e = '0;
    e.slot.kind = (ctrl_req.ctrl.op == OP_FLIP) ? SLOT_FLIP : SLOT_CTRL;
    e.slot.ctrl = ctrl_req.ctrl;
    e.slot.phv.data[CTRL_DATA_BITS-1:0] = ctrl_req.data;
    return e;
  endfunction

  task automatic compare_slot(parser_in_t e);
    bit same;
    logic [31:0] got;
    logic [31:0] want;
    same = (parser_in === e);
    if (!same) begin
      $display("  kind %0d exp %0d, next_table %0d exp %0d, bad %0b exp %0b, count %0d exp %0d",
               parser_in.slot.kind, e.slot.kind, parser_in.slot.next_table, e.slot.next_table,
               parser_in.bad_hdr, e.bad_hdr, parser_in.byte_count, e.byte_count);
      $display("  valid differs %0b, data differs %0b, slice differs %0b, ctrl differs %0b",
               parser_in.slot.phv.valid !== e.slot.phv.valid,
               parser_in.slot.phv.data !== e.slot.phv.data, parser_in.slice !== e.slice,
               parser_in.slot.ctrl !== e.slot.ctrl);
      for (int c = 0; c < NUM_CONT; c++) begin
        got  = cont_value(parser_in.slot.phv, cont_idx_t'(c));
        want = cont_value(e.slot.phv, cont_idx_t'(c));
        if (got !== want || parser_in.slot.phv.valid[c] !== e.slot.phv.valid[c]) begin
          $display("  container %0d: %h valid %b, expected %h valid %b", c, got,
                   parser_in.slot.phv.valid[c], want, e.slot.phv.valid[c]);
        end
      end
    end
    if (e.slot.kind == SLOT_PKT) records_checked++;
    check(same, "parser input slot differs from the expected one");
  endtask

  // one clock of checks and reference updates, after the inputs settled
  task automatic check_cycle();
    bit exp_ready;
    bit exp_ctrl_ready;
    bit reserved;
    bit accept;
    bit take;
    int sum;
    parser_in_t e;

    if (!rst_n) begin
      check(!hdr_ready && !ctrl_req_ready, "ready during reset");
      credit_model = 0;
      overflow_expected = 1'b0;
      mtime_seen = 1'b0;
      claim_hist = '0;
      for (int i = 0; i < INGRESS_LAT; i++) begin
        exp_pipe[i] = '0;
        exp_bad_pipe[i] = 1'b0;
      end
      prev_rst = 1'b1;
      prev_ctrl_valid = 1'b0;
      prev_take = 1'b0;
      prev_clear = 1'b0;
      prev_hold = 1'b0;
      last_accept = 1'b0;
      last_take = 1'b0;
      return;
    end

    // A request seen last clock holds this clock. After initialization a taken
    // request frees it, so only init slots run back to back.
    reserved = prev_ctrl_valid && !(prev_take && prev_init_done);

    // registered ready from last clock's state
    exp_ready = !prev_rst && prev_enable && prev_init_done && (credit_model > 0) &&
        !claim_hist[INGRESS_LAT] && !reserved && !prev_clear && !prev_hold;
    exp_ctrl_ready = !prev_rst && reserved && ctrl_req_valid && !claim_hist[INGRESS_LAT] &&
        !prev_clear;
    check(hdr_ready == exp_ready, $sformatf("hdr_ready %0b expected %0b", hdr_ready, exp_ready));
    check(ctrl_req_ready == exp_ctrl_ready, "ctrl_req_ready");
    check(credits == CREDIT_W'(credit_model), $sformatf(
          "credits %0d expected %0d", credits, credit_model));
    check(credit_overflow == overflow_expected, "credit overflow pulse");

    // output slot from two clocks back
    compare_slot(exp_pipe[INGRESS_LAT-1]);
    check(bad_hdr == exp_bad_pipe[INGRESS_LAT-1], "bad header pulse");
    if (claim_hist[CLAIM_LEAD]) begin
      check(parser_in.slot.kind == SLOT_IDLE, "slot in a claimed clock");
    end
    kind_at[cycle] = parser_in.slot.kind;

    accept = hdr_valid && hdr_ready;
    take = ctrl_req_valid && ctrl_req_ready;
    check(!(accept && take), "header and control slot together");
    last_accept = accept;
    last_take   = take;
    check(pkt_in == accept, "pkt_in pulse");
    check(admit == (accept || take), "admit pulse");
    if (accept) accepted++;
    if (take) taken++;
    if (hdr_valid && ctrl_req_valid && prev_ctrl_valid && take) ctrl_wins++;
    if (hdr_valid && claim_hist[INGRESS_LAT] && prev_enable && credit_model > 0) claim_blocks++;
    if (hdr_valid && prev_hold && prev_enable && prev_init_done && credit_model > 0) held_clocks++;

    // credit count, a credit at 4095 held is dropped
    sum = int'(credit_model) + int'(tm_credit) - int'(accept);
    overflow_expected = (sum > int'(CREDIT_MAX));
    if (overflow_expected) begin
      overflows++;
      sum = CREDIT_MAX;
    end
    credit_model = sum;

    // slot entering now
    for (int i = INGRESS_LAT - 1; i > 0; i--) begin
      exp_pipe[i] = exp_pipe[i-1];
      exp_bad_pipe[i] = exp_bad_pipe[i-1];
    end
    e = '0;
    exp_bad_pipe[0] = 1'b0;
    if (take) begin
      e = expected_ctrl();
    end else if (accept) begin
      e = expected_header();
      exp_bad_pipe[0] = e.bad_hdr;
      if (e.bad_hdr) bad_seen++;
      if (hdr_timestamp > ts_base) ts_base = hdr_timestamp;
    end
    exp_pipe[0]  = e;

    this_claimed = claim_hist[INGRESS_LAT];
    for (int i = CLAIM_LEAD; i > 1; i--) begin
      claim_hist[i] = claim_hist[i-1];
    end
    claim_hist[1] = claim;
    prev_rst = 1'b0;
    prev_enable = enable;
    prev_init_done = init_done;
    prev_hold = setting_hold;
    prev_ctrl_valid = ctrl_req_valid;
    prev_take = take;
    // the clock behind a read-and-clear stays idle, and a claimed clock does not count as idle
    if (prev_clear && this_claimed) gaps_moved++;
    prev_clear = (take && (ctrl_req.ctrl.op == OP_READ_CLEAR)) || (prev_clear && this_claimed);
    if (take && (ctrl_req.ctrl.op == OP_READ_CLEAR)) clear_gaps++;
  endtask

  always @(negedge clk) begin
    cycle++;
    drive();
    #1;
    check_cycle();
  end

  initial begin
    #(10 * WATCHDOG_CYCLES);
    $error("watchdog: bench did not finish");
    $fatal(1, "FAIL");
  end

  task automatic quiet();
    hdr_pct = 0;
    credit_pct = 0;
    claim_pct = 0;
    ctrl_pct = 0;
    bad_pct = 0;
    hold_pct = 0;
    credit_left = 0;
  endtask

  task automatic clocks(int unsigned n);
    repeat (n) @(negedge clk);
  endtask

  task automatic do_reset(int unsigned n);
    @(negedge clk);
    rst_n = 1'b0;
    clocks(n);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // slot kinds seen at the parser input over a window of clocks
  int unsigned seen_pkt;
  int unsigned seen_ctrl;
  int unsigned seen_idle;
  int unsigned seen_first_ctrl;

  task automatic count_window(input int unsigned from, input int unsigned upto);
    seen_pkt = 0;
    seen_ctrl = 0;
    seen_idle = 0;
    seen_first_ctrl = 0;
    for (int unsigned c = from; c < upto; c++) begin
      if (!kind_at.exists(c)) continue;
      unique case (kind_at[c])
        SLOT_PKT:  seen_pkt++;
        SLOT_IDLE: seen_idle++;
        default: begin
          if (seen_ctrl == 0) seen_first_ctrl = c;
          seen_ctrl++;
        end
      endcase
    end
  endtask

  // one command under full header pressure, gap idle clocks expected behind it
  task automatic isolated_command(input ctrl_op_e op, input int unsigned gap);
    int unsigned from;
    int unsigned upto;
    int unsigned at;
    int unsigned taken_before;
    string what;
    quiet();
    hdr_pct = 100;
    credit_left = 20;
    credit_on_ready = 1'b1;
    ctrl_op_fixed = 1'b1;
    ctrl_op_next = op;
    clocks(20);
    from = cycle;
    taken_before = taken;
    ctrl_force = 1'b1;
    clocks(30);
    upto = cycle;

    count_window(from, upto);
    at = seen_first_ctrl;
    what = $sformatf(
        "%s: %0d headers, %0d control and %0d idle slots in %0d clocks",
        op.name(),
        seen_pkt,
        seen_ctrl,
        seen_idle,
        upto - from
    );
    check(taken == taken_before + 1, what);
    check(seen_ctrl == 1 && seen_idle == gap && seen_pkt == upto - from - 1 - gap, what);
    check(at > from && (at + gap + 1 < upto), $sformatf("%s: slot outside its window", op.name()));
    check(kind_at[at] == ((op == OP_FLIP) ? SLOT_FLIP : SLOT_CTRL), $sformatf(
          "%s: slot of the wrong kind", op.name()));
    check(kind_at[at-1] == SLOT_PKT && kind_at[at+gap+1] == SLOT_PKT, $sformatf(
          "%s: no header right around the slot and its gap", op.name()));
    for (int unsigned c = at + 1; c <= at + gap; c++) begin
      check(kind_at[c] == SLOT_IDLE, $sformatf(
            "%s: clock %0d behind the slot not idle", op.name(), c - at));
    end

    credit_on_ready = 1'b0;
    ctrl_op_fixed   = 1'b0;
  endtask

  int unsigned mark;
  int unsigned mark_ovf;
  int unsigned window_from;
  int unsigned window_to;

  initial begin
    rst_n = 1'b0;
    hdr_valid = 1'b0;
    hdr_deq = '0;
    last_accept = 1'b0;
    last_take = 1'b0;
    tm_credit = 1'b0;
    claim = 1'b0;
    claim_force = 1'b0;
    credit_on_ready = 1'b0;
    ctrl_force = 1'b0;
    ctrl_op_fixed = 1'b0;
    ctrl_op_next = OP_WRITE;
    ctrl_req_valid = 1'b0;
    ctrl_req = '0;
    setting_hold = 1'b0;
    hold_left = 0;
    enable = 1'b0;
    init_done = 1'b0;
    first_table = 4'd0;
    ts_mode = 0;
    ts_base = 48'h1000;
    quiet();

    // reset with traffic offered
    hdr_pct = 100;
    credit_pct = 100;
    clocks(6);
    do_reset(2);
    check(credits == 0, "credits counted during reset");

    // no credit, then exactly three
    quiet();
    hdr_pct = 100;
    enable = 1'b1;
    init_done = 1'b1;
    clocks(5);
    check(credits == 0, "credits left from the reset section");
    mark = accepted;
    clocks(30);
    check(accepted == mark, "header accepted without credit");
    credit_left = 3;
    clocks(30);
    check(accepted == mark + 3, $sformatf("three credits gave %0d headers", accepted - mark));
    check(credits == 0, "credits left after three headers");

    // credits but no init or no enable
    quiet();
    credit_left = 10;
    hdr_pct = 100;
    init_done = 1'b0;
    mark = accepted;
    clocks(30);
    enable = 1'b0;
    init_done = 1'b1;
    clocks(30);
    check(accepted == mark, "header accepted mark init done or while disabled");
    check(credits == 10, "ten credits held");

    // fill to the maximum and overflow
    quiet();
    credit_left = CREDIT_MAX + 5;
    mark = overflows;
    clocks(CREDIT_MAX + 20);
    check(credits == CREDIT_W'(CREDIT_MAX), "credits at the maximum");
    check(overflows == mark + 15, $sformatf("overflow count %0d", overflows - mark));

    // credit and header in one clock at the maximum
    mark_ovf = overflows;
    enable = 1'b1;
    hdr_pct = 100;
    credit_on_ready = 1'b1;
    mark = accepted;
    clocks(50);
    check(overflows == mark_ovf, "overflow while a header takes a credit");
    check(accepted > mark + 40, "headers at the maximum not accepted");
    check(credits == CREDIT_W'(CREDIT_MAX), "credits left the maximum");
    credit_on_ready = 1'b0;
    quiet();
    clocks(5);

    // claim exactly four ahead
    hdr_pct = 100;
    credit_left = 400;
    clocks(10);
    claim_force = 1'b1;
    clocks(12);
    check(kind_at[forced_claim_cycle+CLAIM_LEAD] == SLOT_IDLE, "claimed slot not idle");
    check(
        kind_at[forced_claim_cycle+CLAIM_LEAD-1] == SLOT_PKT &&
          kind_at[forced_claim_cycle+CLAIM_LEAD+1] == SLOT_PKT,
        "header slot lost next to a claim");

    // control before header
    @(negedge clk);
    ctrl_force = 1'b1;
    mark = taken;
    clocks(8);
    check(taken == mark + 1, "control request not taken");
    check(ctrl_wins > 0, "control request never met a header");

    // claim against a control request
    @(negedge clk);
    claim_force = 1'b1;
    @(negedge clk);
    ctrl_force = 1'b1;
    clocks(10);

    // one header clock per command, two behind a read-and-clear
    isolated_command(OP_WRITE, 0);
    isolated_command(OP_READ, 0);
    isolated_command(OP_FLIP, 0);
    isolated_command(OP_READ_CLEAR, 1);

    // setting change hold under full header pressure
    quiet();
    hdr_pct = 100;
    credit_left = 60;
    credit_on_ready = 1'b1;
    clocks(10);
    window_from = cycle;
    hold_left   = 17;
    clocks(30);
    window_to = cycle;
    count_window(window_from, window_to);
    check(seen_pkt == window_to - window_from - 17 && seen_idle == 17 && seen_ctrl == 0, $sformatf(
          "setting hold of 17 clocks: %0d headers and %0d idle slots in %0d clocks",
          seen_pkt,
          seen_idle,
          window_to - window_from
          ));
    credit_on_ready = 1'b0;
    quiet();
    clocks(5);

    // initialization slots back to back, headers held off
    quiet();
    hdr_pct = 100;
    credit_left = 20;
    credit_on_ready = 1'b1;
    init_done = 1'b0;
    ctrl_op_fixed = 1'b1;
    ctrl_op_next = OP_INIT;
    ctrl_pct = 100;
    clocks(10);
    window_from = cycle;
    clocks(60);
    window_to = cycle;
    count_window(window_from, window_to);
    check(seen_ctrl == window_to - window_from, $sformatf(
          "%0d init slots in %0d clocks", seen_ctrl, window_to - window_from));

    // headers resume once initialization is done
    ctrl_pct  = 0;
    init_done = 1'b1;
    clocks(10);
    window_from = cycle;
    clocks(30);
    window_to = cycle;
    count_window(window_from, window_to);
    check(seen_pkt == window_to - window_from, $sformatf(
          "%0d headers in %0d clocks after initialization", seen_pkt, window_to - window_from));

    // requests back to back after initialization leave no clock idle
    ctrl_op_next = OP_WRITE;
    ctrl_pct = 100;
    clocks(10);
    window_from = cycle;
    clocks(60);
    window_to = cycle;
    count_window(window_from, window_to);
    check(
        seen_idle == 0 && seen_ctrl >= (window_to - window_from) / 2 &&
          seen_pkt >= (window_to - window_from) / 2,
        $sformatf(
        "back-to-back requests: %0d headers, %0d control and %0d idle slots in %0d clocks",
        seen_pkt,
        seen_ctrl,
        seen_idle,
        window_to - window_from
        ));
    ctrl_pct = 0;
    ctrl_op_fixed = 1'b0;
    credit_on_ready = 1'b0;
    clocks(5);

    // timestamps out of order and across the wrap
    quiet();
    hdr_pct = 80;
    credit_pct = 90;
    ts_mode = 1;
    ts_base = 48'hFFFF_FFFF_FF00;
    clocks(600);
    ts_mode = 2;
    clocks(600);
    check(mtime_held > 20, $sformatf("meter time held only %0d times", mtime_held));
    ts_mode = 1;

    // bad headers
    bad_pct = 40;
    clocks(600);
    check(bad_seen > 50, $sformatf("only %0d bad headers", bad_seen));

    // everything at once
    hdr_pct = 70;
    credit_pct = 60;
    claim_pct = 15;
    ctrl_pct = 10;
    bad_pct = 5;
    clocks(8000);
    hold_pct = 10;
    clocks(2000);
    hold_pct = 0;
    first_table = 4'd7;
    claim_pct = 40;
    clocks(4000);

    // reset in mid-traffic, then traffic in the first clock after it
    @(negedge clk);
    rst_n = 1'b0;
    clocks(3);
    @(negedge clk);
    rst_n = 1'b1;
    ctrl_force = 1'b1;
    credit_left = 1;
    @(posedge clk);
    #2;
    check(credits == 1, "credit in the first clock after reset not counted");
    clocks(4000);

    quiet();
    clocks(20);
    $display("checks %0d errors %0d accepted %0d control %0d overflows %0d clear gaps %0d", checks,
             errors, accepted, taken, overflows, clear_gaps);
    $display("header clocks held by a setting change %0d", held_clocks);
    $display("idle clocks of a read-and-clear moved past a claim %0d", gaps_moved);
    $display("packet records compared %0d", records_checked);
    if (EGRESS) begin
      $display("egress copies: %0d original, %0d multicast, %0d mirror, %0d of kind 3",
               copies_seen[0], copies_seen[1], copies_seen[2], copies_seen[3]);
      $display("egress bad headers %0d", egress_bad_seen);
      check(
          copies_seen[COPY_ORIGINAL] > 100 && copies_seen[COPY_MCAST] > 100 &&
                copies_seen[COPY_MIRROR] > 100 && copies_seen[3] > 10,
          "a kind of copy rarely sent");
      check(egress_bad_seen > 50, $sformatf("only %0d egress bad headers", egress_bad_seen));
    end
    if (errors == 0 && checks >= PLANNED_CHECKS && clear_gaps > 0 && gaps_moved > 0 &&
        held_clocks > 100 && records_checked > 1000) begin
      $display("PASS");
      $finish;
    end else begin
      $error("FAIL: %0d errors, %0d of %0d planned checks", errors, checks, PLANNED_CHECKS);
      $fatal(1, "FAIL");
    end
  end

endmodule
