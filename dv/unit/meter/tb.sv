module tb;

  import pzl_pkg::*;
  import pzl_phv_pkg::*;
  import pzl_cfg_pkg::*;

  localparam int unsigned OUT_LAT = 4;
  localparam int unsigned RING = 8;
  localparam int unsigned DRAIN_CLOCKS = 16;
  localparam int unsigned DEFAULT_RANDOM_CLOCKS = 20000;
  localparam int unsigned WATCHDOG_CLOCKS = 200000;
  localparam int unsigned MAX_REPORTED = 20;
  localparam int unsigned HOT_METERS = 6;
  localparam int unsigned NEVER = 32'h7fff_0000;
  localparam longint unsigned TIME_MASK = (64'd1 << TS_W) - 1;
  localparam longint unsigned HALF_RANGE = 64'd1 << (TS_W - 1);
  localparam longint unsigned ELAPSED_MAX = 64'(METER_ELAPSED_MAX);
  localparam logic [23:0] BURST_MAX = '1;

  typedef logic [METER_IDX_W-1:0] meter_idx_t;
  typedef logic [TS_W-1:0] time_t;

  typedef enum logic [2:0] {
    REQ_IDLE,
    REQ_PKT,
    REQ_WRITE,
    REQ_READ,
    REQ_CLEAR
  } req_kind_e;

  typedef struct {
    req_kind_e            kind;
    int unsigned          meter;
    time_t                now;
    logic [PKT_LEN_W-1:0] bytes;
    logic [1:0]           pre;
    meter_row_t           wdata;
  } req_t;

  typedef struct {
    logic        live;
    req_kind_e   kind;
    logic [1:0]  color;
    meter_row_t  rdata;
    int unsigned cycle;
    int unsigned meter;
  } exp_t;

  // dut
  logic                         clk;
  logic                         rst_n;
  logic                         pkt;
  meter_idx_t                   index;
  time_t                        now;
  logic       [  PKT_LEN_W-1:0] bytes;
  logic       [            1:0] pre_color;
  logic                         ctrl_write;
  logic                         ctrl_read;
  logic                         ctrl_clear;
  meter_idx_t                   ctrl_row;
  logic       [METER_ROW_W-1:0] ctrl_wdata;
  logic                         color_valid;
  logic       [            1:0] color;
  logic       [METER_ROW_W-1:0] ctrl_rdata;

  pzl_meter u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_pkt        (pkt),
      .i_index      (index),
      .i_now        (now),
      .i_bytes      (bytes),
      .i_pre_color  (pre_color),
      .i_ctrl_write (ctrl_write),
      .i_ctrl_read  (ctrl_read),
      .i_ctrl_clear (ctrl_clear),
      .i_ctrl_row   (ctrl_row),
      .i_ctrl_wdata (ctrl_wdata),
      .o_color_valid(color_valid),
      .o_color      (color),
      .o_ctrl_rdata (ctrl_rdata)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // run length, seed and watchdog
  int unsigned random_clocks;
  longint unsigned seed;
  int unsigned cyc = 0;

  initial begin
    if (!$value$plusargs("cycles=%d", random_clocks)) random_clocks = DEFAULT_RANDOM_CLOCKS;
    if (!$value$plusargs("seed=%d", seed)) seed = 64'($urandom);
  end

  initial begin
    #1;
    repeat (WATCHDOG_CLOCKS + random_clocks) @(posedge clk);
    $display("FAIL: watchdog expired after %0d clocks", WATCHDOG_CLOCKS + random_clocks);
    $fatal(1, "watchdog expired");
  end

  // xorshift generator, identical on every simulator
  logic [63:0] rng_state;

  function automatic logic [63:0] rand64();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state;
  endfunction

  function automatic int unsigned rand_below(int unsigned limit);
    return int'(rand64() % 64'(limit));
  endfunction

  // string select that keeps each name its own length
  function automatic string choose(logic sel, string when_set, string when_clear);
    if (sel) return when_set;
    return when_clear;
  endfunction

  // reference state
  meter_row_t model_mem[METER_ROWS];
  exp_t exp_ring[RING];
  int unsigned last_pkt_cyc[METER_ROWS];
  int unsigned last_ctrl_cyc[METER_ROWS];
  req_kind_e last_ctrl_kind[METER_ROWS];
  int unsigned hot[HOT_METERS];
  time_t clock_time;

  int errors = 0;
  int checks = 0;
  int n_pkt = 0;
  int n_ctrl = 0;
  int n_rows_checked = 0;
  int n_color[3] = '{0, 0, 0};

  // coverage bins, all planned up front
  bit cover_bins[string];

  function automatic void plan(string name);
    cover_bins[name] = 1'b0;
  endfunction

  function automatic void hit(string name);
    if (!cover_bins.exists(name)) begin
      $display("FAIL: unplanned bin %s", name);
      $error("unplanned bin");
      errors++;
    end
    cover_bins[name] = 1'b1;
  endfunction

  function automatic void mismatch(string what);
    errors++;
    if (errors <= MAX_REPORTED) $error("clock %0d: %s", cyc, what);
  endfunction

  function automatic string kind_name(req_kind_e k);
    case (k)
      REQ_WRITE: return "write";
      REQ_READ:  return "read";
      REQ_CLEAR: return "clear";
      REQ_PKT:   return "pkt";
      default:   return "idle";
    endcase
  endfunction

  function automatic string color_name(logic [1:0] c);
    case (c)
      COLOR_GREEN:  return "green";
      COLOR_YELLOW: return "yellow";
      default:      return "red";
    endcase
  endfunction

  // refill of one bucket: (e * mant) << exp, exact
  function automatic longint unsigned refill(longint unsigned e, logic [15:0] rate);
    return (e * 64'(rate[11:0])) << rate[15:12];
  endfunction

  // two-rate three-color marker in the units of the meter row, applied in stream order
  function automatic logic [1:0] model_pkt(int unsigned m, time_t t, logic [PKT_LEN_W-1:0] len,
                                           logic [1:0] pre_in);
    meter_row_t r = model_mem[m];
    longint unsigned raw = (64'(t) - 64'(r.last)) & TIME_MASK;
    longint unsigned e = raw;
    longint unsigned cap_c = 64'(r.cbs) << METER_TOKEN_FRAC;
    longint unsigned cap_p = 64'(r.pbs) << METER_TOKEN_FRAC;
    longint unsigned sum_c;
    longint unsigned sum_p;
    longint unsigned tc;
    longint unsigned tp;
    longint unsigned b = 64'(len) << METER_TOKEN_FRAC;
    logic [1:0] pre;
    logic [1:0] c;

    // elapsed time
    if (raw >= HALF_RANGE) e = 0;
    else if (raw > ELAPSED_MAX) e = ELAPSED_MAX;
    if (raw == 0) hit("elapsed_zero");
    if (raw >= HALF_RANGE) hit("elapsed_backwards");
    if (raw == HALF_RANGE) hit("elapsed_half_range");
    if (raw == HALF_RANGE - 1) hit("elapsed_below_half_range");
    if (raw > ELAPSED_MAX && raw < HALF_RANGE) hit("elapsed_limited");
    if (raw == ELAPSED_MAX) hit("elapsed_at_limit");
    if (raw == ELAPSED_MAX + 1) hit("elapsed_limit_plus_one");
    if (64'(t) < 64'(r.last) && raw < HALF_RANGE && raw != 0) hit("time_wraps");

    // refill, capped at the burst sizes
    sum_c = 64'(r.tc) + refill(e, r.cir);
    sum_p = 64'(r.tp) + refill(e, r.pir);
    tc = (sum_c < cap_c) ? sum_c : cap_c;
    tp = (sum_p < cap_p) ? sum_p : cap_p;
    if (sum_c == cap_c) hit("committed_fills_to_cap");
    if (sum_c == cap_c + 1) hit("committed_over_cap_by_one");
    if (sum_p == cap_p) hit("peak_fills_to_cap");
    if (sum_p == cap_p + 1) hit("peak_over_cap_by_one");
    if (e == ELAPSED_MAX && sum_c > cap_c && sum_p > cap_p) hit("idle_gap_fills_both");
    if (e == ELAPSED_MAX && sum_c < cap_c) hit("idle_gap_limits_refill");
    if (r.cir[15:12] == 4'hF && r.cir[11:0] == 12'hFFF && e != 0) hit("rate_max_refill");

    // color
    pre = r.aware ? pre_in : COLOR_GREEN;
    if (pre == 2'd3) pre = COLOR_RED;
    if (pre == COLOR_RED || tp < b) begin
      c = COLOR_RED;
    end else if (pre == COLOR_YELLOW || tc < b) begin
      c  = COLOR_YELLOW;
      tp = tp - b;
    end else begin
      c  = COLOR_GREEN;
      tc = tc - b;
      tp = tp - b;
    end
    hit($sformatf(
        "%s_%s", color_name(c), choose(r.aware, $sformatf("aware_pre%0d", pre_in), "blind")));
    if (pre != COLOR_RED) begin
      if (sum_p >= b && ((sum_p < cap_p) ? sum_p : cap_p) == b) hit("peak_exactly_b");
      if (((sum_p < cap_p) ? sum_p : cap_p) + 1 == b) hit("peak_b_minus_one");
      if (pre == COLOR_GREEN && ((sum_p < cap_p) ? sum_p : cap_p) >= b) begin
        if (((sum_c < cap_c) ? sum_c : cap_c) == b) hit("committed_exactly_b");
        if (((sum_c < cap_c) ? sum_c : cap_c) + 1 == b) hit("committed_b_minus_one");
      end
    end
    if (len == 0) hit("zero_length");

    r.tc = tc[39:0];
    r.tp = tp[39:0];
    r.last = t;
    model_mem[m] = r;
    return c;
  endfunction

  function automatic void cover_distance(req_kind_e k, int unsigned m);
    int unsigned dp = cyc - last_pkt_cyc[m];
    int unsigned dc = cyc - last_ctrl_cyc[m];
    if (k == REQ_PKT) begin
      if (dp >= 1 && dp <= 6) hit($sformatf("pkt_after_pkt_d%0d", dp));
      if (dc >= 1 && dc <= 6) hit($sformatf("pkt_after_%s_d%0d", kind_name(last_ctrl_kind[m]), dc));
      last_pkt_cyc[m] = cyc;
    end else begin
      if (dp >= 1 && dp <= 6) hit($sformatf("%s_after_pkt_d%0d", kind_name(k), dp));
      last_ctrl_cyc[m]  = cyc;
      last_ctrl_kind[m] = k;
    end
  endfunction

  function automatic void plan_bins();
    string names[3] = '{"green", "yellow", "red"};
    string kinds[3] = '{"write", "read", "clear"};
    foreach (names[c]) begin
      plan($sformatf("%s_blind", names[c]));
      for (int p = 0; p < 4; p++) begin
        // a pre-color of yellow or red never comes out green, nor red ever lighter
        if (c == 0 && p != 0) continue;
        if (c == 1 && p >= 2) continue;
        plan($sformatf("%s_aware_pre%0d", names[c], p));
      end
    end
    plan("elapsed_zero");
    plan("elapsed_backwards");
    plan("elapsed_half_range");
    plan("elapsed_below_half_range");
    plan("elapsed_limited");
    plan("elapsed_at_limit");
    plan("elapsed_limit_plus_one");
    plan("time_wraps");
    plan("committed_fills_to_cap");
    plan("committed_over_cap_by_one");
    plan("peak_fills_to_cap");
    plan("peak_over_cap_by_one");
    plan("idle_gap_fills_both");
    plan("idle_gap_limits_refill");
    plan("rate_max_refill");
    plan("peak_exactly_b");
    plan("peak_b_minus_one");
    plan("committed_exactly_b");
    plan("committed_b_minus_one");
    plan("zero_length");
    for (int d = 1; d <= 6; d++) begin
      plan($sformatf("pkt_after_pkt_d%0d", d));
      foreach (kinds[k]) begin
        plan($sformatf("pkt_after_%s_d%0d", kinds[k], d));
        plan($sformatf("%s_after_pkt_d%0d", kinds[k], d));
      end
    end
    for (int p = 1; p <= 7; p++) begin
      for (int k = 1; k < p || (p == 1 && k == 1); k++) begin
        plan($sformatf("alternate_p%0d_k%0d", p, k));
      end
    end
    plan("reset_then_request");
  endfunction

  // outputs of the request four clocks back; o_color_valid is checked on every clock
  function automatic void check_outputs();
    exp_t e = exp_ring[(cyc+RING-OUT_LAT)%RING];
    if (!e.live) return;
    checks++;
    if (color_valid !== (e.kind == REQ_PKT)) begin
      mismatch($sformatf(
               "o_color_valid %b for the %s of clock %0d", color_valid, kind_name(e.kind), e.cycle
               ));
    end else if (e.kind == REQ_PKT && color !== e.color) begin
      mismatch($sformatf(
               "o_color %0d, expected %0d (packet of clock %0d on meter %0d)",
               color,
               e.color,
               e.cycle,
               e.meter
               ));
    end
    if (e.kind == REQ_READ || e.kind == REQ_CLEAR) begin
      checks++;
      if (ctrl_rdata !== e.rdata) begin
        mismatch($sformatf(
                 "o_ctrl_rdata %h, expected %h (%s of meter %0d, clock %0d)",
                 ctrl_rdata,
                 e.rdata,
                 kind_name(
                     e.kind
                 ),
                 e.meter,
                 e.cycle
                 ));
      end
    end
  endfunction

  // one clock: check, then drive and model this clock's request
  task automatic step(input req_t r);
    exp_t e;
    @(negedge clk);
    check_outputs();
    rst_n = 1'b1;

    // inputs that the request does not use carry noise
    pkt = 1'b0;
    ctrl_write = 1'b0;
    ctrl_read = 1'b0;
    ctrl_clear = 1'b0;
    index = meter_idx_t'(rand64());
    now = time_t'(rand64());
    bytes = PKT_LEN_W'(rand64());
    pre_color = 2'(rand64());
    ctrl_row = meter_idx_t'(rand64());
    ctrl_wdata = {rand64(), rand64(), rand64(), rand64()};

    e.live = 1'b1;
    e.kind = r.kind;
    e.color = '0;
    e.rdata = '0;
    e.cycle = cyc;
    e.meter = r.meter;

    case (r.kind)
      REQ_PKT: begin
        pkt = 1'b1;
        index = meter_idx_t'(r.meter);
        now = r.now;
        bytes = r.bytes;
        pre_color = r.pre;
        cover_distance(r.kind, r.meter);
        e.color = model_pkt(r.meter, r.now, r.bytes, r.pre);
        n_color[e.color]++;
        n_pkt++;
      end
      REQ_WRITE: begin
        ctrl_write = 1'b1;
        ctrl_row   = meter_idx_t'(r.meter);
        ctrl_wdata = r.wdata;
        cover_distance(r.kind, r.meter);
        model_mem[r.meter] = r.wdata;
        n_ctrl++;
      end
      REQ_READ, REQ_CLEAR: begin
        ctrl_read  = 1'b1;
        ctrl_clear = r.kind == REQ_CLEAR;
        ctrl_row   = meter_idx_t'(r.meter);
        cover_distance(r.kind, r.meter);
        e.rdata = model_mem[r.meter];
        if (r.kind == REQ_CLEAR) model_mem[r.meter] = '0;
        n_ctrl++;
      end
      default: ;
    endcase
    exp_ring[cyc%RING] = e;
    cyc++;
  endtask

  // request builders
  function automatic req_t idle_req();
    req_t r;
    r.kind  = REQ_IDLE;
    r.meter = 0;
    r.now   = '0;
    r.bytes = '0;
    r.pre   = '0;
    r.wdata = '0;
    return r;
  endfunction

  function automatic req_t pkt_req(int unsigned m, time_t t, int unsigned len, logic [1:0] pre);
    req_t r = idle_req();
    r.kind  = REQ_PKT;
    r.meter = m;
    r.now   = t;
    r.bytes = PKT_LEN_W'(len);
    r.pre   = pre;
    return r;
  endfunction

  function automatic req_t ctrl_req(req_kind_e k, int unsigned m, meter_row_t data);
    req_t r = idle_req();
    r.kind  = k;
    r.meter = m;
    r.wdata = data;
    return r;
  endfunction

  function automatic logic [15:0] rand_rate();
    case (rand_below(
        8
    ))
      0: return 16'h0000;
      1: return 16'hFFFF;
      2: return {4'(rand_below(16)), 12'hFFF};
      default: return {4'(rand_below(6)), 12'(rand64())};
    endcase
  endfunction

  function automatic logic [23:0] rand_burst();
    case (rand_below(
        6
    ))
      0: return '0;
      1: return BURST_MAX;
      2: return 24'(rand64());
      default: return 24'(64 + rand_below(20000));
    endcase
  endfunction

  function automatic int unsigned rand_len();
    case (rand_below(
        8
    ))
      0: return 0;
      1: return (1 << PKT_LEN_W) - 1;
      default: return 64 + rand_below(1500);
    endcase
  endfunction

  // a profile with buckets somewhere below their caps
  function automatic meter_row_t rand_profile();
    meter_row_t r;
    r.reserved = {rand64(), rand64()};
    r.aware = rand64();
    r.cir = rand_rate();
    r.pir = rand_rate();
    r.cbs = rand_burst();
    r.pbs = rand_burst();
    r.tc = (rand_below(4) == 0) ? 40'(rand64()) : 40'(rand64() % ((64'(r.cbs) << 16) + 1));
    r.tp = (rand_below(4) == 0) ? 40'(rand64()) : 40'(rand64() % ((64'(r.pbs) << 16) + 1));
    r.last = clock_time - time_t'(rand_below(4096));
    return r;
  endfunction

  // meter time of a packet: mostly forward in small steps, sometimes equal or slightly behind
  function automatic time_t next_time();
    case (rand_below(
        16
    ))
      0: clock_time = clock_time;
      1: return clock_time - time_t'(rand_below(8));
      2: clock_time = clock_time + time_t'(rand_below(1 << 20));
      default: clock_time = clock_time + time_t'(rand_below(64));
    endcase
    return clock_time;
  endfunction

  function automatic logic [1:0] rand_pre();
    return 2'(rand64());
  endfunction

  // phases
  task automatic phase_init();
    for (int unsigned m = 0; m < METER_ROWS; m++) begin
      step(ctrl_req(REQ_WRITE, m, (m % 16 == 0) ? '0 : rand_profile()));
    end
  endtask

  // a packet on a row that a control write sets just ahead of it
  task automatic staged(int unsigned m, meter_row_t row, time_t t, int unsigned len,
                        logic [1:0] pre, int unsigned gap);
    step(ctrl_req(REQ_WRITE, m, row));
    repeat (gap - 1) step(idle_req());
    step(pkt_req(m, t, len, pre));
    if (rand_below(2) == 0) repeat (rand_below(6)) step(idle_req());
    step(ctrl_req(REQ_READ, m, '0));
  endtask

  // each bucket at b and b - 1 tokens, blind and aware with every pre-color
  task automatic phase_boundaries();
    meter_row_t r;
    longint unsigned b;
    longint unsigned e;
    int unsigned len;
    time_t t;
    for (int pre = 0; pre < 5; pre++) begin
      for (int state = 0; state < 8; state++) begin
        for (int refilled = 0; refilled < 2; refilled++) begin
          len = 1 + rand_below((1 << PKT_LEN_W) - 1);
          b = 64'(len) << 16;
          r = rand_profile();
          r.aware = pre < 4;
          r.cbs = BURST_MAX;
          r.pbs = BURST_MAX;
          t = next_time();
          e = refilled ? 1 + rand_below(1000) : 0;
          r.last = t - time_t'(e);
          if (refilled == 0) begin
            r.cir = rand_rate();
            r.pir = rand_rate();
          end else begin
            r.cir = {4'(rand_below(4)), 12'(rand64())};
            r.pir = {4'(rand_below(4)), 12'(rand64())};
          end
          // token counts after the refill, set through the row
          case (state)
            0: begin
              r.tp = 40'(b);
              r.tc = 40'(b);
            end
            1: begin
              r.tp = 40'(b);
              r.tc = 40'(b - 1);
            end
            2: begin
              r.tp = 40'(b - 1);
              r.tc = 40'(b + rand_below(1 << 20));
            end
            3: begin
              r.tp = 40'(b - 1);
              r.tc = 40'(b - 1);
            end
            4: begin
              r.tp = 40'(b + rand_below(1 << 20));
              r.tc = 40'(b);
            end
            5: begin
              r.tp = 40'(b + rand_below(1 << 20));
              r.tc = 40'(b - 1);
            end
            6: begin
              r.tp = 40'(b);
              r.tc = 40'(b + 1 + rand_below(1 << 20));
            end
            default: begin
              r.tp = 40'(b + 1);
              r.tc = 40'(b + 1);
            end
          endcase
          if (refilled) begin
            if (refill(e, r.cir) > 64'(r.tc) || refill(e, r.pir) > 64'(r.tp)) begin
              r.cir = '0;
              r.pir = '0;
            end
            r.tc = 40'(64'(r.tc) - refill(e, r.cir));
            r.tp = 40'(64'(r.tp) - refill(e, r.pir));
          end
          staged(hot[rand_below(HOT_METERS)], r, t, len, 2'(pre % 4), 1 + rand_below(6));
        end
      end
    end

    // caps of exactly b and one byte below b
    for (int k = 0; k < 16; k++) begin
      len = 64 + rand_below(9000);
      r = rand_profile();
      r.aware = 1'b0;
      t = next_time();
      r.last = t - time_t'(rand_below(100));
      r.cbs = 24'(len - (k % 2));
      r.pbs = (k % 4 < 2) ? BURST_MAX : 24'(len - ((k / 2) % 2));
      r.tc = 40'(rand64());
      r.tp = 40'(rand64());
      staged(hot[rand_below(HOT_METERS)], r, t, len, 2'd0, 1 + rand_below(6));
    end

    // refills that land on the cap and one over it
    for (int k = 0; k < 24; k++) begin
      len = 64 + rand_below(1000);
      r = rand_profile();
      r.aware = 1'b0;
      t = next_time();
      e = 1 + rand_below(5000);
      r.last = t - time_t'(e);
      r.cir = {4'(rand_below(3)), 12'(1 + rand_below(4095))};
      r.pir = {4'(rand_below(3)), 12'(1 + rand_below(4095))};
      r.cbs = 24'((refill(e, r.cir) >> 16) + 1 + rand_below(100));
      r.pbs = 24'((refill(e, r.pir) >> 16) + 1 + rand_below(100));
      r.tc = 40'((64'(r.cbs) << 16) - refill(e, r.cir) + (k % 2));
      r.tp = 40'((64'(r.pbs) << 16) - refill(e, r.pir) + ((k / 2) % 2));
      staged(hot[rand_below(HOT_METERS)], r, t, len, 2'd0, 1 + rand_below(6));
    end
  endtask

  // elapsed times at the limit, backwards, across half the range and across the wrap
  task automatic phase_elapsed();
    longint unsigned gaps[12] = '{
        0,
        1,
        ELAPSED_MAX - 1,
        ELAPSED_MAX,
        ELAPSED_MAX + 1,
        ELAPSED_MAX + 2,
        64'd1 << 40,
        HALF_RANGE - 1,
        HALF_RANGE,
        HALF_RANGE + 1,
        TIME_MASK,
        TIME_MASK - 100
    };
    meter_row_t r;
    time_t t;
    foreach (gaps[g]) begin
      for (int k = 0; k < 6; k++) begin
        r = rand_profile();
        r.aware = 1'b0;
        r.tc = 40'(rand_below(1 << 20));
        r.tp = 40'(rand_below(1 << 20));
        case (k)
          0: begin
            r.cir = 16'hFFFF;
            r.pir = 16'hFFFF;
            r.cbs = BURST_MAX;
            r.pbs = BURST_MAX;
          end
          1: begin
            r.cir = 16'h0001;
            r.pir = 16'h0003;
            r.cbs = BURST_MAX;
            r.pbs = BURST_MAX;
          end
          2: begin
            r.cir = 16'h2FFF;
            r.pir = 16'h4FFF;
            r.cbs = BURST_MAX;
            r.pbs = BURST_MAX;
          end
          default: ;
        endcase
        // the last update near the top of the range, so that some gaps wrap
        if (k % 2 == 0) r.last = TIME_MASK - time_t'(rand_below(1 << 16));
        else r.last = time_t'(rand64());
        t = r.last + time_t'(gaps[g]);
        staged(hot[rand_below(HOT_METERS)], r, t, rand_len(), 2'd0, 1 + rand_below(6));
      end
    end
    // a wrap with a small forward step
    for (int k = 0; k < 8; k++) begin
      r = rand_profile();
      r.last = TIME_MASK - time_t'(rand_below(50));
      t = time_t'(rand_below(50));
      staged(hot[rand_below(HOT_METERS)], r, t, rand_len(), rand_pre(), 1 + rand_below(6));
    end
  endtask

  // the same meter every clock
  task automatic phase_same_meter();
    int unsigned m;
    meter_row_t  r;
    for (int run = 0; run < 12; run++) begin
      m = hot[run%HOT_METERS];
      r = rand_profile();
      r.cir = {4'(rand_below(2)), 12'(rand64())};
      r.pir = {4'(1 + rand_below(2)), 12'(rand64())};
      r.cbs = 24'(2000 + rand_below(20000));
      r.pbs = 24'(r.cbs + rand_below(20000));
      step(ctrl_req(REQ_WRITE, m, r));
      for (int i = 0; i < 32; i++) begin
        step(pkt_req(m, next_time(), 64 + rand_below(1500), rand_pre()));
      end
      step(ctrl_req(REQ_READ, m, '0));
    end
  endtask

  // A at i mod p == 0 and B at i mod p == k, other clocks idle or other meters
  task automatic phase_alternate();
    int unsigned a;
    int unsigned b;
    int unsigned other;
    for (int rep = 0; rep < 3; rep++) begin
      for (int p = 1; p <= 7; p++) begin
        for (int k = 1; k < p || (p == 1 && k == 1); k++) begin
          a = hot[rand_below(HOT_METERS)];
          do b = hot[rand_below(HOT_METERS)]; while (b == a);
          hit($sformatf("alternate_p%0d_k%0d", p, k));
          for (int i = 0; i < 6 * p + 1; i++) begin
            if (i % p == 0) begin
              step(pkt_req(a, next_time(), 64 + rand_below(1500), rand_pre()));
            end else if (i % p == k) begin
              step(pkt_req(b, next_time(), 64 + rand_below(1500), rand_pre()));
            end else if (rand_below(2) == 0) begin
              step(idle_req());
            end else begin
              do other = rand_below(METER_ROWS); while (other == a || other == b);
              step(pkt_req(other, next_time(), rand_len(), rand_pre()));
            end
          end
          if (p == 1) begin
            for (int i = 0; i < 8; i++) begin
              step(pkt_req(a, next_time(), 64 + rand_below(1500), rand_pre()));
              step(pkt_req(b, next_time(), 64 + rand_below(1500), rand_pre()));
            end
          end
        end
      end
    end
  endtask

  // clocks between the requests of one meter: idle or a packet on another meter
  task automatic filler_clocks(int unsigned n, int unsigned avoid);
    int unsigned other;
    for (int unsigned i = 0; i < n; i++) begin
      if (rand_below(2) == 0) begin
        step(idle_req());
      end else begin
        do other = rand_below(METER_ROWS); while (other == avoid);
        step(pkt_req(other, next_time(), rand_len(), rand_pre()));
      end
    end
  endtask

  // profile writes, reads and read-and-clears at every distance from packets of the meter
  task automatic phase_ctrl_between();
    int unsigned m;
    req_kind_e   kinds[3] = '{REQ_WRITE, REQ_READ, REQ_CLEAR};
    meter_row_t  r;
    foreach (kinds[k]) begin
      for (int d1 = 1; d1 <= 6; d1++) begin
        for (int d2 = 1; d2 <= 6; d2++) begin
          m = hot[rand_below(HOT_METERS)];
          step(pkt_req(m, next_time(), 64 + rand_below(1500), rand_pre()));
          filler_clocks(d1 - 1, m);
          r = rand_profile();
          // a new profile whose rates differ from the old in both buckets
          r.cir = {4'(rand_below(3)), 12'(rand64())};
          r.pir = {4'(rand_below(3)), 12'(rand64())};
          r.last = clock_time - time_t'(rand_below(2000));
          step(ctrl_req(kinds[k], m, r));
          filler_clocks(d2 - 1, m);
          step(pkt_req(m, next_time(), 64 + rand_below(1500), rand_pre()));
          step(pkt_req(m, next_time(), 64 + rand_below(1500), rand_pre()));
          step(ctrl_req(REQ_READ, m, '0));
        end
      end
    end
  endtask

  // random streams over a few hot meters
  task automatic phase_random(int unsigned clocks);
    int unsigned m;
    int unsigned pick;
    for (int unsigned i = 0; i < clocks; i++) begin
      m = (rand_below(8) == 0) ? rand_below(METER_ROWS) : hot[rand_below(HOT_METERS)];
      pick = rand_below(100);
      if (pick < 70) step(pkt_req(m, next_time(), rand_len(), rand_pre()));
      else if (pick < 77) step(ctrl_req(REQ_WRITE, m, rand_profile()));
      else if (pick < 83) step(ctrl_req(REQ_READ, m, '0));
      else if (pick < 86) step(ctrl_req(REQ_CLEAR, m, '0));
      else step(idle_req());
    end
  endtask

  // reset with the pipeline empty, then a request in the first clock after it
  task automatic phase_reset();
    repeat (DRAIN_CLOCKS) step(idle_req());
    repeat (4) begin
      @(negedge clk);
      rst_n = 1'b0;
      pkt = 1'b0;
      ctrl_write = 1'b0;
      ctrl_read = 1'b0;
      ctrl_clear = 1'b0;
      exp_ring[cyc%RING].live = 1'b0;
      cyc++;
    end
    hit("reset_then_request");
    step(pkt_req(hot[0], next_time(), 100, 2'd0));
    step(ctrl_req(REQ_READ, hot[0], '0));
    phase_random(200);
  endtask

  task automatic compare_array();
    meter_row_t dut_row;
    for (int unsigned m = 0; m < METER_ROWS; m++) begin
      dut_row = u_dut.u_ram.g_flop.mem_r[m];
      checks++;
      n_rows_checked++;
      if (dut_row !== model_mem[m]) begin
        mismatch($sformatf("meter %0d holds %h, expected %h", m, dut_row, model_mem[m]));
      end
    end
  endtask

  initial begin
    int missing;
    missing = 0;
    #0;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ (seed * 64'h2545_F491_4F6C_DD1D);
    if (rng_state == 0) rng_state = 64'd1;
    plan_bins();
    foreach (exp_ring[i]) exp_ring[i].live = 1'b0;
    foreach (last_pkt_cyc[m]) begin
      last_pkt_cyc[m]   = NEVER;
      last_ctrl_cyc[m]  = NEVER;
      last_ctrl_kind[m] = REQ_IDLE;
    end
    for (int i = 0; i < HOT_METERS; i++) hot[i] = (i == 0) ? 0 : 1 + rand_below(METER_ROWS - 2);
    hot[HOT_METERS-1] = METER_ROWS - 1;
    clock_time = time_t'(rand64());

    rst_n = 1'b0;
    pkt = 1'b0;
    index = '0;
    now = '0;
    bytes = '0;
    pre_color = '0;
    ctrl_write = 1'b0;
    ctrl_read = 1'b0;
    ctrl_clear = 1'b0;
    ctrl_row = '0;
    ctrl_wdata = '0;
    repeat (4) @(negedge clk);

    phase_init();
    phase_boundaries();
    phase_elapsed();
    phase_same_meter();
    phase_alternate();
    phase_ctrl_between();
    phase_random(random_clocks);
    phase_reset();
    repeat (DRAIN_CLOCKS) step(idle_req());
    compare_array();

    foreach (cover_bins[name]) begin
      if (!cover_bins[name]) begin
        if (missing < MAX_REPORTED) $display("  bin not hit: %s", name);
        missing++;
      end
    end
    $display("seed %0d: %0d packets (%0d green, %0d yellow, %0d red), %0d control slots", seed,
             n_pkt, n_color[0], n_color[1], n_color[2], n_ctrl);
    $display("%0d checks, %0d rows compared, %0d mismatches, %0d of %0d bins hit", checks,
             n_rows_checked, errors, cover_bins.size() - missing, cover_bins.size());
    if (errors != 0 || missing != 0 || checks == 0 || n_rows_checked != METER_ROWS) begin
      $display("FAIL");
      $error("meter bench failed");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
