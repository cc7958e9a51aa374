module tb
  import pzl_pkg::*;
  import pzl_phv_pkg::*;
  import pzl_cfg_pkg::*;
#(
    parameter int unsigned ENTRIES = TERN_ENTRIES
);

  localparam int unsigned PAIRS = ENTRIES / 2;

  localparam int unsigned OUT_LAT = 3;
  localparam int unsigned RING = 8;
  localparam int unsigned DRAIN_CLOCKS = 12;
  localparam int unsigned DEFAULT_RANDOM_CLOCKS = 12000;
  localparam int unsigned WATCHDOG_CLOCKS = 200000;
  localparam int unsigned MAX_REPORTED = 20;
  localparam int unsigned POOL = 48;
  localparam int unsigned ENTRY_W = $bits(tern_entry_t);
  localparam int unsigned PAIR_W = $bits(tern_pair_t);

  typedef logic [TERN_W-1:0] half_t;
  typedef logic [TERN_KEY_W-1:0] key_t;
  typedef logic [PAIR_W-1:0] wide_t;

  typedef enum logic [2:0] {
    REQ_IDLE,
    REQ_LOOK,
    REQ_WRITE,
    REQ_READ,
    REQ_CLEAR,
    REQ_INIT
  } req_kind_e;

  typedef struct {
    req_kind_e   kind;
    key_t        key;
    int unsigned len;
    logic        bank;
    logic        pair;
    int unsigned idx;
    wide_t       wdata;
  } req_t;

  typedef struct {
    logic         live;
    req_kind_e    kind;
    logic         pair;
    logic         hit;
    tern_action_t act;
    wide_t        rdata;
    wide_t        rcare;
    int unsigned  cycle;
    int unsigned  winner;
    logic         bank;
  } exp_t;

  // a key with its length in bytes
  typedef struct {
    key_t        key;
    int unsigned len;
  } pool_key_t;

  // dut
  logic                          clk;
  logic                          rst_n;
  logic                          look;
  logic                          bank;
  logic                          chained;
  key_t                          key;
  logic                          ctrl;
  logic                          ctrl_pair;
  logic         [TERN_IDX_W-1:0] ctrl_idx;
  logic                          ctrl_write;
  logic                          ctrl_read;
  logic                          ctrl_clear;
  wide_t                         ctrl_wdata;
  logic                          init;
  logic         [TERN_IDX_W-1:0] init_row;
  tern_region_t [           1:0] region;
  logic                          hit_out;
  tern_action_t                  act_out;
  wide_t                         ctrl_rdata;

  pzl_ternary #(
      .ENTRIES(ENTRIES)
  ) u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_look      (look),
      .i_bank      (bank),
      .i_chained   (chained),
      .i_key       (key),
      .i_ctrl      (ctrl),
      .i_ctrl_pair (ctrl_pair),
      .i_ctrl_idx  (ctrl_idx),
      .i_ctrl_write(ctrl_write),
      .i_ctrl_read (ctrl_read),
      .i_ctrl_clear(ctrl_clear),
      .i_ctrl_wdata(ctrl_wdata),
      .i_init      (init),
      .i_init_row  (init_row),
      .i_region    (region),
      .o_hit       (hit_out),
      .o_act       (act_out),
      .o_ctrl_rdata(ctrl_rdata)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // run length, seed and watchdog
  int unsigned random_clocks;
  int unsigned ctrl_gap;
  bit trace;
  longint unsigned seed;
  int unsigned cyc = 0;

  initial begin
    if (!$value$plusargs("cycles=%d", random_clocks)) random_clocks = DEFAULT_RANDOM_CLOCKS;
    if (!$value$plusargs("seed=%d", seed)) seed = 64'($urandom);
    // control slots may come every clock; +ctrl_gap=N spaces them N clocks apart for diagnosis
    if (!$value$plusargs("ctrl_gap=%d", ctrl_gap)) ctrl_gap = 1;
    trace = $test$plusargs("trace");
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

  function automatic half_t rand_half();
    return {rand64(), rand64(), rand64()};
  endfunction

  function automatic wide_t rand_wide();
    wide_t w;
    for (int i = 0; i < PAIR_W; i += 64) w = (w << 64) | wide_t'(rand64());
    return w;
  endfunction

  // mask with about density/8 of its bits set
  function automatic half_t rand_mask(int unsigned density);
    half_t m = '0;
    case (density)
      0: m = '0;
      8: m = '1;
      default: begin
        m = rand_half();
        for (int unsigned d = 4; d > density; d--) m &= rand_half();
        for (int unsigned d = 4; d < density; d++) m |= rand_half();
      end
    endcase
    return m;
  endfunction

  // reference state
  half_t model_value[ENTRIES];
  half_t model_mask[ENTRIES];
  logic model_valid[ENTRIES];
  tern_action_t model_act[ENTRIES];
  // after init only the action fields are known, until the entry is written again
  logic model_unknown[ENTRIES];
  exp_t exp_ring[RING];
  pool_key_t pool[POOL];
  int unsigned pool_fill = 0;

  int errors = 0;
  int checks = 0;
  int n_look = 0;
  int n_hit = 0;
  int n_ctrl = 0;
  int unsigned last_ctrl = 0;

  // Region of each bank as driven on i_region, and the clocks of its last change and of
  // the last lookup of that bank. The block registers each bank's entry mask from
  // i_region, so the mask trails a change of i_region by one clock: a lookup is gated by
  // the region of its own clock, which must still stand the clock after. The stage
  // changes a bank's region (a ring write of TERN_RANGE or TERN_KEY reaches the shadow
  // bank, which a flip makes active far later) only while no lookup of that bank lies
  // within 2 clocks of the change, and so does the bench: set_region waits until the
  // bank's last lookup is more than 2 clocks back, and step holds a lookup of a bank until
  // that bank's last change is more than 2 clocks back. Lookups of the other bank go on
  // meanwhile. The model takes the region of the lookup's clock.
  tern_region_t region_now[2];
  tern_region_t region_next[2];
  logic region_pending[2] = '{1'b0, 1'b0};
  int region_at[2] = '{-100, -100};
  int last_look[2] = '{-100, -100};
  int n_region_changes = 0;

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

  function automatic key_t cut_key(key_t k, int unsigned len);
    for (int unsigned b = len; b < TERN_KEY_BYTES; b++) k[8*b+:8] = 8'd0;
    return k;
  endfunction

  function automatic tern_action_t fields_of(tern_action_t a);
    a.valid = 1'b0;
    return a;
  endfunction

  function automatic logic entry_matches(int unsigned i, half_t x);
    return model_valid[i] && (((x ^ model_value[i]) & model_mask[i]) == '0);
  endfunction

  function automatic logic value_matches(int unsigned i, half_t x);
    return ((x ^ model_value[i]) & model_mask[i]) == '0;
  endfunction

  // The region rules of the specification: a count of 0 is the whole table and first is
  // ignored; otherwise the region is n_units first to first + count - 1, counted in entries
  // for an unchained table and in pairs for a chained one, and whatever of it lies past
  // the last entry or pair does not exist (the caller only asks about n_units that exist).
  function automatic logic unit_inside(int unsigned unit, tern_region_t r);
    int unsigned lo = r.first;
    int unsigned count = r.count;
    if (count == 0) return 1'b1;
    return (unit >= lo) && (unit < lo + count);
  endfunction

  function automatic int unsigned units_of(logic chained_table);
    return chained_table ? PAIRS : ENTRIES;
  endfunction

  // the region runs past the last unit of its table
  function automatic logic region_clipped(tern_region_t r);
    int unsigned lo = r.first;
    int unsigned count = r.count;
    return (count != 0) && (lo + count > units_of(r.chained));
  endfunction

  // does unit u of the lookup's table match, an entry or both entries of a pair
  function automatic logic unit_matches(int unsigned u, logic chained_key, half_t lo, half_t hi);
    if (!chained_key) return entry_matches(u, lo);
    return entry_matches(2 * u, lo) && entry_matches(2 * u + 1, hi);
  endfunction

  // lookup in the model, among the n_units inside the region of the lookup's bank; notes
  // what the stimulus reached on the way
  function automatic void model_look(key_t k, int unsigned len, logic look_bank, output logic hit_o,
                                     output int unsigned winner);
    half_t lo = k[TERN_W-1:0];
    half_t hi = k[TERN_KEY_W-1:TERN_W];
    tern_region_t r = region_now[look_bank];
    logic chained_key = len > TERN_HALF_BYTES;
    int unsigned n_units = units_of(chained_key);
    int unsigned first = r.first;
    int unsigned count = r.count;
    logic whole = count == 0;
    string pre = chained_key ? "pair_region_" : "region_";
    int unsigned n_match = 0;
    logic raw_seen = 1'b0;
    logic raw_lowest_outside = 1'b0;
    logic half_inside = 1'b0;
    hit_o  = 1'b0;
    winner = 0;
    if (r.chained != chained_key) begin
      $display("FAIL: bench looked up a %0d-byte key in bank %0d, whose region is %s", len,
               look_bank, choose(r.chained, "chained", "unchained"));
      $error("bench sequence");
      errors++;
    end
    if (!chained_key) begin
      for (int unsigned i = 0; i < ENTRIES; i++) begin
        logic in_reg = unit_inside(i, r);
        if (entry_matches(i, lo)) begin
          if (!raw_seen && !in_reg) raw_lowest_outside = 1'b1;
          raw_seen = 1'b1;
          if (in_reg) begin
            if (!hit_o) winner = i;
            hit_o = 1'b1;
            n_match++;
          end
        end else if (!hit_o && in_reg && value_matches(i, lo)) begin
          hit("invalid_entry_skipped");
        end
      end
      if (hit_o) begin
        hit($sformatf("winner_%0d", winner));
        if (n_match > 1) hit("several_matches");
      end
    end else begin
      for (int unsigned p = 0; p < PAIRS; p++) begin
        logic in_reg = unit_inside(p, r);
        logic lo_ok = entry_matches(2 * p, lo);
        logic hi_ok = entry_matches(2 * p + 1, hi);
        if (lo_ok && hi_ok) begin
          if (!raw_seen && !in_reg) raw_lowest_outside = 1'b1;
          raw_seen = 1'b1;
          if (in_reg) begin
            if (!hit_o) winner = 2 * p;
            hit_o = 1'b1;
            n_match++;
          end
        end else if (!hit_o && in_reg) begin
          if (lo_ok != hi_ok) half_inside = 1'b1;
          if (lo_ok && !value_matches(2 * p + 1, hi)) hit("chained_low_half_only");
          if (hi_ok && !value_matches(2 * p, lo)) hit("chained_high_half_only");
          if (value_matches(2 * p, lo) && value_matches(2 * p + 1, hi)) hit("chained_half_invalid");
          if (entry_matches(2 * p + 1, lo) && entry_matches(2 * p, hi))
            hit("chained_halves_swapped");
        end
      end
      if (hit_o) begin
        hit($sformatf("pair_winner_%0d", winner / 2));
        if (n_match > 1) hit("several_pair_matches");
      end
    end
    if (len == 5 || len == 20 || len == 21 || len == 40) begin
      hit($sformatf("len%0d_%s", len, choose(hit_o, "hit", "miss")));
    end

    // what the region did to this lookup
    begin
      int unsigned w = chained_key ? winner / 2 : winner;
      if (hit_o) hit($sformatf("bank%0d_%s_hit", look_bank, choose(whole, "whole", "region")));
      if (raw_lowest_outside && hit_o) hit({pre, "lowest_raw_outside_hit"});
      if (raw_seen && !hit_o) hit({pre, "outside_only_miss"});
      if (half_inside) hit({pre, "half_inside_", choose(hit_o, "hit", "miss")});
      if (!whole && hit_o) begin
        if (first > 0 && unit_matches(first - 1, chained_key, lo, hi))
          hit({pre, "just_below_skipped"});
        if (first + count < n_units && unit_matches(first + count, chained_key, lo, hi))
          hit({pre, "just_above_skipped"});
        if (first == 0 && w == 0) hit({pre, "first_0_hit"});
        if (first == n_units - 1 && count == 1 && w == n_units - 1) hit({pre, "last_unit_hit"});
        if (region_clipped(r) && w == n_units - 1) hit({pre, "clipped_hit"});
      end
      if (count == 1) hit({pre, "count_1_", choose(hit_o, "hit", "miss")});
      if (whole && first != 0 && hit_o && w < first) hit({pre, "whole_first_ignored"});
      // a region cut at the end must not wrap round to unit 0
      if (region_clipped(r) && first > 0 && unit_matches(0, chained_key, lo, hi))
        hit({pre, "clipped_no_wrap"});
      if (!whole && first >= n_units && raw_seen) hit({pre, "past_end_miss"});
    end
  endfunction

  // bins of unchained and chained lookups alike, then of chained lookups only
  string region_bins[11] = '{
      "lowest_raw_outside_hit",
      "outside_only_miss",
      "just_below_skipped",
      "just_above_skipped",
      "first_0_hit",
      "last_unit_hit",
      "clipped_hit",
      "count_1_hit",
      "count_1_miss",
      "whole_first_ignored",
      "clipped_no_wrap"
  };
  string pair_region_bins[3] = '{"half_inside_hit", "half_inside_miss", "past_end_miss"};

  string op_names[6] = '{
      "write_single",
      "write_pair",
      "read_single",
      "read_pair",
      "clear_single",
      "clear_pair"
  };

  function automatic void plan_bins();
    for (int i = 0; i < ENTRIES; i++) plan($sformatf("winner_%0d", i));
    for (int p = 0; p < PAIRS; p++) plan($sformatf("pair_winner_%0d", p));
    plan("several_matches");
    plan("several_pair_matches");
    plan("invalid_entry_skipped");
    plan("chained_low_half_only");
    plan("chained_high_half_only");
    plan("chained_half_invalid");
    plan("chained_halves_swapped");
    plan("len5_hit");
    plan("len5_miss");
    plan("len20_hit");
    plan("len20_miss");
    plan("len21_hit");
    plan("len21_miss");
    plan("len40_hit");
    plan("len40_miss");
    for (int d = 1; d <= 4; d++) begin
      foreach (op_names[o]) begin
        plan($sformatf("look_before_%s_d%0d", op_names[o], d));
        plan($sformatf("look_after_%s_d%0d", op_names[o], d));
      end
      plan($sformatf("read_after_write_d%0d", d));
      plan($sformatf("write_after_write_d%0d", d));
    end
    plan("change_action_only");
    plan("change_value_only");
    plan("change_to_invalid");
    plan("change_to_valid");
    plan("change_winner_to_fallback");
    plan("init_zeroes_action");
    for (int b = 0; b < 2; b++) begin
      plan($sformatf("bank%0d_whole_hit", b));
      plan($sformatf("bank%0d_region_hit", b));
    end
    foreach (region_bins[n]) begin
      plan({"region_", region_bins[n]});
      plan({"pair_region_", region_bins[n]});
    end
    foreach (pair_region_bins[n]) plan({"pair_region_", pair_region_bins[n]});
    plan("banks_alternate_regions");
    plan("region_change_beside_other_bank");
  endfunction

  function automatic string op_name(req_kind_e k, logic pair);
    string base;
    case (k)
      REQ_WRITE: base = "write";
      REQ_READ:  base = "read";
      REQ_CLEAR: base = "clear";
      REQ_INIT:  base = "init";
      REQ_LOOK:  base = "look";
      default:   base = "idle";
    endcase
    if (k == REQ_WRITE || k == REQ_READ || k == REQ_CLEAR) begin
      base = {base, choose(pair, "_pair", "_single")};
    end
    return base;
  endfunction

  // model of one control slot in stream order
  function automatic wide_t model_ctrl(req_t r);
    wide_t rdata = '0;
    tern_entry_t e;
    tern_pair_t p;
    int unsigned i = r.pair ? 2 * (r.idx % PAIRS) : r.idx;
    if (r.kind == REQ_READ || r.kind == REQ_CLEAR) begin
      if (r.pair) begin
        p.lo_value = model_value[i];
        p.lo_mask = model_mask[i];
        p.hi_value = model_value[i+1];
        p.hi_mask = model_mask[i+1];
        p.act = model_act[i];
        p.act.valid = model_valid[i] & model_valid[i+1];
        rdata = wide_t'(p);
      end else begin
        e.value = model_value[i];
        e.mask = model_mask[i];
        e.act = model_act[i];
        e.act.valid = model_valid[i];
        rdata = wide_t'(e);
      end
    end
    if (r.kind == REQ_WRITE || r.kind == REQ_CLEAR) begin
      for (int unsigned j = i; j < i + (r.pair ? 2 : 1); j++) model_unknown[j] = 1'b0;
    end
    if (r.kind == REQ_CLEAR) begin
      for (int unsigned j = i; j < i + (r.pair ? 2 : 1); j++) begin
        model_value[j] = '0;
        model_mask[j]  = '0;
        model_valid[j] = 1'b0;
        model_act[j]   = '0;
      end
    end
    if (r.kind == REQ_WRITE) begin
      if (r.pair) begin
        p = tern_pair_t'(r.wdata);
        model_value[i] = p.lo_value;
        model_mask[i] = p.lo_mask;
        model_value[i+1] = p.hi_value;
        model_mask[i+1] = p.hi_mask;
        model_valid[i] = p.act.valid;
        model_valid[i+1] = p.act.valid;
        model_act[i] = fields_of(p.act);
        model_act[i+1] = fields_of(p.act);
      end else begin
        e = tern_entry_t'(r.wdata[ENTRY_W-1:0]);
        model_value[i] = e.value;
        model_mask[i] = e.mask;
        model_valid[i] = e.act.valid;
        model_act[i] = fields_of(e.act);
      end
    end
    if (r.kind == REQ_INIT) begin
      model_act[r.idx] = '0;
      model_unknown[r.idx] = 1'b1;
    end
    return rdata;
  endfunction

  // outputs of the request three clocks back
  function automatic void check_outputs();
    exp_t e = exp_ring[(cyc+RING-OUT_LAT)%RING];
    if (!e.live) return;
    if (e.kind == REQ_LOOK) begin
      checks++;
      if (hit_out !== e.hit) begin
        mismatch($sformatf(
                 "o_hit %b, expected %b (lookup of clock %0d in bank %0d, winner %0d)",
                 hit_out,
                 e.hit,
                 e.cycle,
                 e.bank,
                 e.winner
                 ));
      end else if (e.hit && fields_of(act_out) !== e.act) begin
        mismatch($sformatf(
                 "o_act %h, expected %h of entry %0d (lookup of clock %0d)",
                 fields_of(
                     act_out
                 ),
                 e.act,
                 e.winner,
                 e.cycle
                 ));
      end
    end
    if (e.kind == REQ_READ || e.kind == REQ_CLEAR) begin
      checks++;
      if ((ctrl_rdata & e.rcare) !== (e.rdata & e.rcare)) begin
        mismatch($sformatf(
                 "o_ctrl_rdata %h, expected %h (%s of clock %0d)",
                 ctrl_rdata,
                 e.rdata,
                 op_name(
                     e.kind, e.pair
                 ),
                 e.cycle
                 ));
      end
    end
  endfunction

  // one clock: check, then drive and model this clock's request
  task automatic step(input req_t r);
    exp_t e;
    if (r.kind == REQ_WRITE || r.kind == REQ_READ || r.kind == REQ_CLEAR) begin
      while (cyc - last_ctrl < ctrl_gap) step(idle_req());
      last_ctrl = cyc;
    end
    // a lookup waits until its bank's region has stood for 2 clocks
    if (r.kind == REQ_LOOK) begin
      while (region_pending[r.bank] || (int'(cyc) - region_at[r.bank] <= 2)) step(idle_req());
    end
    @(negedge clk);
    check_outputs();
    rst_n = 1'b1;

    // a region change asked for by set_region, with no lookup of its bank within 2 clocks
    for (int b = 0; b < 2; b++) begin
      if (region_pending[b]) begin
        if ((int'(cyc) - last_look[b] <= 2) || (r.kind == REQ_LOOK && r.bank == b)) begin
          $display("FAIL: bench changed the region of bank %0d beside a lookup of it", b);
          $error("bench sequence");
          errors++;
        end
        if (r.kind == REQ_LOOK && r.bank != b && int'(cyc) - last_look[!b] == 1) begin
          hit("region_change_beside_other_bank");
        end
        region[b] = region_next[b];
        region_now[b] = region_next[b];
        region_pending[b] = 1'b0;
        region_at[b] = cyc;
        n_region_changes++;
      end
    end

    // inputs that the request does not use carry noise
    look = 1'b0;
    ctrl = 1'b0;
    init = 1'b0;
    bank = rand64();
    chained = rand64();
    key = {rand_half(), rand_half()};
    ctrl_pair = rand64();
    ctrl_idx = rand64();
    ctrl_wdata = rand_wide();
    init_row = rand64();
    // an idle clock may be a control slot for another table
    {ctrl_write, ctrl_read, ctrl_clear} = (r.kind == REQ_IDLE) ? 3'(rand64()) : 3'b000;

    e.live = 1'b1;
    e.kind = r.kind;
    e.pair = r.pair;
    e.hit = 1'b0;
    e.act = '0;
    e.rdata = '0;
    e.rcare = '0;
    e.cycle = cyc;
    e.winner = 0;
    e.bank = r.bank;

    case (r.kind)
      REQ_LOOK: begin
        foreach (model_unknown[i]) begin
          if (model_unknown[i]) begin
            $display("FAIL: bench issued a lookup while entry %0d is unknown", i);
            $error("bench sequence");
            errors++;
            break;
          end
        end
        look = 1'b1;
        bank = r.bank;
        chained = r.len > TERN_HALF_BYTES;
        key = r.key;
        model_look(r.key, r.len, r.bank, e.hit, e.winner);
        // lookups of both banks, each region its own, in consecutive clocks
        if (e.hit && int'(cyc) - last_look[!r.bank] == 1 && region_now[0] != region_now[1] &&
            region_now[0].count != 0 && region_now[1].count != 0 &&
            exp_ring[(cyc+RING-1)%RING].hit) begin
          hit("banks_alternate_regions");
        end
        last_look[r.bank] = cyc;
        if (e.hit) e.act = model_act[e.winner];
        n_look++;
        if (e.hit) n_hit++;
      end
      REQ_WRITE, REQ_READ, REQ_CLEAR: begin
        ctrl = 1'b1;
        ctrl_pair = r.pair;
        ctrl_idx = TERN_IDX_W'(r.idx);
        ctrl_write = r.kind == REQ_WRITE;
        ctrl_read = r.kind != REQ_WRITE;
        ctrl_clear = r.kind == REQ_CLEAR;
        if (r.kind == REQ_WRITE) ctrl_wdata = r.wdata;
        e.rcare = r.pair ? '1 : wide_t'({ENTRY_W{1'b1}});
        if (!r.pair && model_unknown[r.idx]) begin
          e.rcare = wide_t'(tern_entry_t'{act: fields_of('1), mask: '0, value: '0});
        end
        if (r.pair && (model_unknown[2*r.idx] || model_unknown[2*r.idx+1])) e.rcare = '0;
        e.rdata = model_ctrl(r);
        n_ctrl++;
      end
      REQ_INIT: begin
        init = 1'b1;
        init_row = TERN_IDX_W'(r.idx);
        void'(model_ctrl(r));
      end
      default: ;
    endcase
    if (trace) begin
      $display("trace %0d %s bank %0d idx %0d hit %b winner %0d act %h", cyc, op_name(
               r.kind, r.pair), r.bank, r.idx, e.hit, e.winner, e.act);
    end
    exp_ring[cyc%RING] = e;
    cyc++;
  endtask

  // request builders
  function automatic req_t idle_req();
    req_t r;
    r.kind  = REQ_IDLE;
    r.key   = '0;
    r.len   = 0;
    r.bank  = 1'b0;
    r.pair  = 1'b0;
    r.idx   = 0;
    r.wdata = '0;
    return r;
  endfunction

  // a lookup in the given bank, whose region must be chained as the key is
  function automatic req_t look_req_on(pool_key_t k, logic b);
    req_t r = idle_req();
    r.kind = REQ_LOOK;
    r.key  = cut_key(k.key, k.len);
    r.len  = k.len;
    r.bank = b;
    return r;
  endfunction

  // a lookup in a bank whose region is chained as the key is; where neither bank's is,
  // the key is cut or lengthened to suit a bank drawn at random
  function automatic req_t look_req(pool_key_t k);
    logic chained_key = k.len > TERN_HALF_BYTES;
    logic b = rand64();
    if (region_now[b].chained != chained_key) b = !b;
    if (region_now[b].chained != chained_key) begin
      k.len = region_now[b].chained ? TERN_HALF_BYTES + 1 +
          rand_below(TERN_KEY_BYTES - TERN_HALF_BYTES) : 1 + rand_below(TERN_HALF_BYTES);
    end
    return look_req_on(k, b);
  endfunction

  function automatic req_t ctrl_req(req_kind_e kind, logic pair, int unsigned idx, wide_t data);
    req_t r = idle_req();
    r.kind  = kind;
    r.pair  = pair;
    r.idx   = idx;
    r.wdata = data;
    return r;
  endfunction

  function automatic tern_action_t rand_act(logic valid);
    tern_action_t a = tern_action_t'(rand64());
    a.valid = valid;
    return a;
  endfunction

  // a half whose masked bits agree with x
  function automatic half_t value_for(half_t x, half_t mask);
    return (x & mask) | (rand_half() & ~mask);
  endfunction

  // a half that disagrees with x in at least one masked bit
  function automatic half_t value_against(half_t x, half_t mask);
    half_t v = value_for(x, mask);
    int unsigned b;
    if (mask == '0) mask[0] = 1'b1;
    do b = rand_below(TERN_W); while (!mask[b]);
    v[b] = ~x[b];
    return v;
  endfunction

  // single entry data, with noise above the entry
  function automatic wide_t entry_data(half_t value, half_t mask, tern_action_t act);
    tern_entry_t e;
    wide_t w = rand_wide();
    e.value = value;
    e.mask = mask;
    e.act = act;
    w[ENTRY_W-1:0] = e;
    return w;
  endfunction

  function automatic wide_t pair_data(half_t lo_value, half_t lo_mask, half_t hi_value,
                                      half_t hi_mask, tern_action_t act);
    tern_pair_t p;
    p.lo_value = lo_value;
    p.lo_mask = lo_mask;
    p.hi_value = hi_value;
    p.hi_mask = hi_mask;
    p.act = act;
    return wide_t'(p);
  endfunction

  function automatic pool_key_t new_key(int unsigned len);
    pool_key_t k;
    k.len = len;
    k.key = cut_key({rand_half(), rand_half()}, len);
    pool[pool_fill%POOL] = k;
    pool_fill++;
    return k;
  endfunction

  function automatic int unsigned rand_len();
    case (rand_below(
        6
    ))
      0: return 5;
      1: return 20;
      2: return 21;
      3: return 40;
      default: return 1 + rand_below(TERN_KEY_BYTES);
    endcase
  endfunction

  function automatic pool_key_t pool_pick();
    if (pool_fill == 0 || rand_below(5) == 0) return new_key(rand_len());
    return pool[rand_below((pool_fill<POOL)?pool_fill : POOL)];
  endfunction

  // a unit of the region's table, inside the region three times in four
  function automatic int unsigned region_unit(tern_region_t r);
    int unsigned n_units = units_of(r.chained);
    int unsigned lo = r.first;
    int unsigned hi = lo + r.count;
    if (hi > n_units) hi = n_units;
    if (r.count == 0 || lo >= hi || rand_below(4) == 0) return rand_below(n_units);
    return lo + rand_below(hi - lo);
  endfunction

  // a lookup from the pool, or a key that matches an entry or pair of a bank's region
  function automatic req_t random_look();
    pool_key_t   k = pool_pick();
    int unsigned u;
    logic        b;
    if (rand_below(3) == 0) begin
      b = rand64();
      u = region_unit(region_now[b]);
      if (region_now[b].chained) begin
        k.len = TERN_KEY_BYTES;
        k.key = {
          value_for(model_value[2*u+1], model_mask[2*u+1]),
          value_for(model_value[2*u], model_mask[2*u])
        };
      end else begin
        k.len = TERN_HALF_BYTES;
        k.key = {rand_half(), value_for(model_value[u], model_mask[u])};
      end
      return look_req_on(k, b);
    end
    return look_req(k);
  endfunction

  // a region drawn at random: the whole table, one unit, one cut at the end, long,
  // starting past the last pair, or short
  function automatic tern_region_t rand_region(logic chained_reg);
    tern_region_t r;
    int unsigned  n_units = units_of(chained_reg);
    r.chained = chained_reg;
    r.first   = rand64();
    r.count   = 0;
    case (rand_below(
        8
    ))
      0, 1: r.count = 0;
      2: begin
        r.first = rand_below(n_units);
        r.count = 1;
      end
      3: begin
        r.first = n_units - 1 - rand_below(8);
        r.count = (n_units - r.first) + 1 + rand_below(255 - (n_units - r.first));
      end
      4: begin
        r.first = rand_below(n_units);
        r.count = 255;
      end
      5: begin
        r.first = chained_reg ? rand_below(256) : 0;
        r.count = 1 + rand_below(32);
      end
      default: begin
        r.first = rand_below(n_units);
        r.count = 1 + rand_below(n_units / 4);
      end
    endcase
    return r;
  endfunction

  // a region with the given chaining, first unit and count
  function automatic tern_region_t region_of(logic chained_reg, int unsigned first,
                                             int unsigned count);
    tern_region_t r;
    r.chained = chained_reg;
    r.first   = first;
    r.count   = count;
    return r;
  endfunction

  // change the region of bank b once its last lookup is more than 2 clocks back; the
  // clocks in between and the clock of the change carry lookups of the other bank when
  // with_looks is set, else nothing
  task automatic set_region(logic b, tern_region_t r, logic with_looks = 1'b0);
    while (int'(cyc) - last_look[b] <= 2) begin
      step(with_looks ? random_look_on(!b) : idle_req());
    end
    region_next[b] = r;
    region_pending[b] = 1'b1;
    step(with_looks ? random_look_on(!b) : idle_req());
  endtask

  // a random lookup in bank b
  function automatic req_t random_look_on(logic b);
    req_t r;
    do r = random_look(); while (r.bank != b);
    return r;
  endfunction

  // phases
  task automatic phase_init();
    for (int unsigned r = 0; r < ENTRIES; r++) step(ctrl_req(REQ_INIT, 1'b0, r, '0));
    repeat (DRAIN_CLOCKS) step(idle_req());
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      step(ctrl_req(
           REQ_WRITE,
           1'b0,
           i,
           entry_data(
               rand_half(), rand_mask(1 + rand_below(7)), rand_act(rand_below(4) != 0))
           ));
    end
    for (int unsigned i = 0; i < ENTRIES; i++) step(ctrl_req(REQ_READ, 1'b0, i, '0));
    for (int unsigned p = 0; p < PAIRS; p++) step(ctrl_req(REQ_READ, 1'b1, p, '0));
  endtask

  // init zeroes the action fields of its row
  task automatic phase_init_effect();
    pool_key_t   k;
    int unsigned rows[4];
    repeat (DRAIN_CLOCKS) step(idle_req());
    for (int j = 0; j < 4; j++) begin
      rows[j] = (j == 0) ? 0 : ((j == 3) ? ENTRIES - 1 : 1 + rand_below(ENTRIES - 2));
      step(ctrl_req(REQ_WRITE, 1'b0, rows[j], entry_data(rand_half(), rand_mask(4), rand_act(1'b1))
           ));
    end
    repeat (DRAIN_CLOCKS) step(idle_req());
    for (int j = 0; j < 4; j++) step(ctrl_req(REQ_INIT, 1'b0, rows[j], '0));
    repeat (DRAIN_CLOCKS) step(idle_req());
    for (int j = 0; j < 4; j++) step(ctrl_req(REQ_READ, 1'b0, rows[j], '0));
    for (int j = 0; j < 4; j++) begin
      k = new_key(TERN_HALF_BYTES);
      step(
          ctrl_req(
          REQ_WRITE, 1'b0, rows[j], entry_data(value_for(k.key[TERN_W-1:0], '1), '1, rand_act(1'b1))
          ));
    end
    for (int j = 0; j < 4; j++) begin
      k.len = TERN_HALF_BYTES;
      k.key = {rand_half(), model_value[rows[j]]};
      step(look_req(k));
    end
    hit("init_zeroes_action");
  endtask

  function automatic logic matched_below(half_t x, int unsigned limit);
    for (int unsigned j = 0; j < limit; j++) if (entry_matches(j, x)) return 1'b1;
    return 1'b0;
  endfunction

  // every index wins once: matching entries above it, invalid matching ones below
  task automatic phase_priority();
    int unsigned order[ENTRIES];
    int unsigned i;
    int unsigned j;
    pool_key_t k;
    half_t m;
    foreach (order[n]) order[n] = n;
    for (int n = ENTRIES - 1; n > 0; n--) begin
      j = rand_below(n + 1);
      i = order[n];
      order[n] = order[j];
      order[j] = i;
    end
    foreach (order[n]) begin
      i = order[n];
      // a key that no valid entry below i matches, so that i wins
      do k = new_key((rand_below(2) == 0) ? 5 : 20); while (matched_below(k.key[TERN_W-1:0], i));
      m = rand_mask(2 + rand_below(6));
      step(ctrl_req(
           REQ_WRITE, 1'b0, i, entry_data(value_for(k.key[TERN_W-1:0], m), m, rand_act(1'b1))));
      repeat (rand_below(
          3
      )) begin
        j = i + 1 + rand_below(ENTRIES - i);
        if (j < ENTRIES) begin
          m = rand_mask(1 + rand_below(7));
          step(ctrl_req(
               REQ_WRITE, 1'b0, j, entry_data(value_for(k.key[TERN_W-1:0], m), m, rand_act(1'b1))));
        end
      end
      if (i > 0 && rand_below(2) == 0) begin
        j = rand_below(i);
        m = rand_mask(1 + rand_below(7));
        step(ctrl_req(
             REQ_WRITE, 1'b0, j, entry_data(value_for(k.key[TERN_W-1:0], m), m, rand_act(1'b0))));
      end
      step(look_req(k));
      if (rand_below(2) == 0) step(idle_req());
      step(look_req(k));
      step(random_look());
    end
  endtask

  // chained pairs: full matches, one half alone, an invalid half, halves swapped
  task automatic phase_chained();
    pool_key_t k;
    half_t lo;
    half_t hi;
    half_t m_lo;
    half_t m_hi;
    int unsigned p;
    int unsigned q;
    for (int round = 0; round < 3 * PAIRS; round++) begin
      p = (round < PAIRS) ? round : rand_below(PAIRS);
      k = new_key((rand_below(2) == 0) ? 21 : 40);
      lo = k.key[TERN_W-1:0];
      hi = k.key[TERN_KEY_W-1:TERN_W];
      m_lo = rand_mask(2 + rand_below(6));
      m_hi = rand_mask(2 + rand_below(6));
      if (rand_below(2) == 0) begin
        step(ctrl_req(
             REQ_WRITE,
             1'b1,
             p,
             pair_data(
                 value_for(lo, m_lo), m_lo, value_for(hi, m_hi), m_hi, rand_act(1'b1))
             ));
      end else begin
        step(ctrl_req(REQ_WRITE, 1'b0, 2 * p, entry_data(value_for(lo, m_lo), m_lo, rand_act(1'b1))
             ));
        step(ctrl_req(
             REQ_WRITE, 1'b0, 2 * p + 1, entry_data(value_for(hi, m_hi), m_hi, rand_act(1'b1))));
      end
      // a lower pair that must not win
      if (p > 0) begin
        q = rand_below(p);
        m_lo = rand_mask(2 + rand_below(5));
        m_hi = rand_mask(2 + rand_below(5));
        case (round % 5)
          0:
          step(ctrl_req(
               REQ_WRITE,
               1'b1,
               q,
               pair_data(
                   value_for(lo, m_lo), m_lo, value_against(hi, m_hi), m_hi, rand_act(1'b1))
               ));
          1:
          step(ctrl_req(
               REQ_WRITE,
               1'b1,
               q,
               pair_data(
                   value_against(lo, m_lo), m_lo, value_for(hi, m_hi), m_hi, rand_act(1'b1))
               ));
          2: begin
            step(ctrl_req(
                 REQ_WRITE,
                 1'b1,
                 q,
                 pair_data(
                     value_for(lo, m_lo), m_lo, value_for(hi, m_hi), m_hi, rand_act(1'b1))
                 ));
            if (rand_below(2) == 0) begin
              step(ctrl_req(
                   REQ_WRITE, 1'b0, 2 * q, entry_data(value_for(lo, m_lo), m_lo, rand_act(1'b0))));
            end else begin
              step(ctrl_req(
                   REQ_WRITE, 1'b0, 2 * q + 1, entry_data(value_for(hi, m_hi), m_hi, rand_act(1'b0))
                   ));
            end
          end
          3:
          step(ctrl_req(
               REQ_WRITE,
               1'b1,
               q,
               pair_data(
                   value_for(hi, m_hi), m_hi, value_for(lo, m_lo), m_lo, rand_act(1'b1))
               ));
          default:
          step(ctrl_req(
               REQ_WRITE,
               1'b1,
               q,
               pair_data(
                   value_for(lo, m_lo), m_lo, value_for(hi, m_hi), m_hi, rand_act(1'b0))
               ));
        endcase
      end
      step(look_req(k));
      step(look_req(k));
      // the low half alone as a short key
      k.len = TERN_HALF_BYTES;
      step(look_req(k));
      if (rand_below(3) == 0) step(random_look());
    end
  endtask

  // a control slot with lookups of the old and the new entry in every clock around it
  task automatic around(req_t op, pool_key_t k_old, pool_key_t k_new, string tag);
    int unsigned flip = rand_below(2);
    string name = op_name(op.kind, op.pair);
    for (int d = 6; d >= 1; d--) begin
      step(look_req(((d + flip) % 2 == 0) ? k_old : k_new));
      if (d <= 4) hit($sformatf("look_before_%s_d%0d", name, d));
    end
    step(op);
    for (int d = 1; d <= 6; d++) begin
      step(look_req(((d + flip) % 2 == 0) ? k_old : k_new));
      if (d <= 4) hit($sformatf("look_after_%s_d%0d", name, d));
    end
    if (tag != "") hit(tag);
  endtask

  task automatic phase_interleave();
    pool_key_t k_old;
    pool_key_t k_new;
    half_t m;
    half_t m2;
    tern_action_t a;
    int unsigned i;
    int unsigned j;
    int unsigned p;
    for (int rep = 0; rep < 8; rep++) begin
      // single entry: new value and mask
      i = rand_below(ENTRIES - 1);
      k_old = new_key(20);
      k_new = new_key(20);
      m = rand_mask(3 + rand_below(5));
      step(ctrl_req(
           REQ_WRITE, 1'b0, i, entry_data(value_for(k_old.key[TERN_W-1:0], m), m, rand_act(1'b1))));
      m = rand_mask(3 + rand_below(5));
      around(ctrl_req(
             REQ_WRITE, 1'b0, i, entry_data(value_for(k_new.key[TERN_W-1:0], m), m, rand_act(1'b1))
             ), k_old, k_new, "");

      // same value and mask, new action
      around(ctrl_req(REQ_WRITE, 1'b0, i, entry_data(model_value[i], model_mask[i], rand_act(1'b1))
             ), k_new, k_new, "change_action_only");

      // new value, same action
      k_old = k_new;
      k_new = new_key(5);
      a = model_act[i];
      a.valid = 1'b1;
      m = rand_mask(4);
      around(ctrl_req(REQ_WRITE, 1'b0, i, entry_data(value_for(k_new.key[TERN_W-1:0], m), m, a)),
             k_old, k_new, "change_value_only");

      // a higher entry matching the same key takes over when i goes invalid
      j  = i + 1 + rand_below(ENTRIES - 1 - i);
      m2 = rand_mask(3);
      step(ctrl_req(
           REQ_WRITE, 1'b0, j, entry_data(value_for(k_new.key[TERN_W-1:0], m2), m2, rand_act(1'b1))
           ));
      a = model_act[i];
      a.valid = 1'b0;
      around(ctrl_req(REQ_WRITE, 1'b0, i, entry_data(model_value[i], model_mask[i], a)), k_new,
             k_old, "change_to_invalid");
      hit("change_winner_to_fallback");
      a.valid = 1'b1;
      around(ctrl_req(REQ_WRITE, 1'b0, i, entry_data(model_value[i], model_mask[i], a)), k_new,
             k_old, "change_to_valid");

      // reads and clears of the winner
      around(ctrl_req(REQ_READ, 1'b0, i, '0), k_new, k_old, "");
      around(ctrl_req(REQ_CLEAR, 1'b0, i, '0), k_new, k_old, "");

      // chained pair: rewrite both halves, read, clear
      p = rand_below(PAIRS);
      k_old = new_key(40);
      k_new = new_key(21);
      m = rand_mask(4 + rand_below(4));
      m2 = rand_mask(4 + rand_below(4));
      step(ctrl_req(
           REQ_WRITE,
           1'b1,
           p,
           pair_data(
               value_for(
                   k_old.key[TERN_W-1:0], m
               ),
               m,
               value_for(
                   k_old.key[TERN_KEY_W-1:TERN_W], m2
               ),
               m2,
               rand_act(
                   1'b1))
           ));
      m  = rand_mask(4 + rand_below(4));
      m2 = rand_mask(4 + rand_below(4));
      around(ctrl_req(
             REQ_WRITE,
             1'b1,
             p,
             pair_data(
                 value_for(
                     k_new.key[TERN_W-1:0], m
                 ),
                 m,
                 value_for(
                     k_new.key[TERN_KEY_W-1:TERN_W], m2
                 ),
                 m2,
                 rand_act(
                     1'b1))
             ), k_old, k_new, "");
      around(ctrl_req(REQ_READ, 1'b1, p, '0), k_new, k_old, "");
      around(ctrl_req(REQ_CLEAR, 1'b1, p, '0), k_new, k_old, "");
    end

    // back-to-back control slots on one entry
    for (int d = 1; d <= 4; d++) begin
      for (int rep = 0; rep < 3; rep++) begin
        i = rand_below(ENTRIES);
        k_old = new_key(20);
        m = rand_mask(4);
        step(ctrl_req(
             REQ_WRITE, 1'b0, i, entry_data(value_for(k_old.key[TERN_W-1:0], m), m, rand_act(1'b1))
             ));
        for (int g = 1; g < d; g++) step(look_req(k_old));
        hit($sformatf("read_after_write_d%0d", d));
        step(ctrl_req(REQ_READ, 1'b0, i, '0));
        m = rand_mask(4);
        step(ctrl_req(
             REQ_WRITE, 1'b0, i, entry_data(value_for(k_old.key[TERN_W-1:0], m), m, rand_act(1'b1))
             ));
        for (int g = 1; g < d; g++) step(look_req(k_old));
        hit($sformatf("write_after_write_d%0d", d));
        m = rand_mask(4);
        step(ctrl_req(
             REQ_WRITE,
             1'b0,
             i,
             entry_data(
                 value_for(k_old.key[TERN_W-1:0], m), m, rand_act(rand_below(2)))
             ));
        step(look_req(k_old));
        step(ctrl_req(REQ_READ, 1'b0, i, '0));
        step(look_req(k_old));
      end
    end
  endtask

  // region cases: entries written to match a fresh key at chosen n_units, lookups of it
  function automatic half_t lo_of(pool_key_t k);
    return k.key[TERN_W-1:0];
  endfunction

  function automatic half_t hi_of(pool_key_t k);
    return k.key[TERN_KEY_W-1:TERN_W];
  endfunction

  // a fresh key for a chained or an unchained table
  function automatic pool_key_t region_key(logic ch);
    if (ch) return new_key((rand_below(2) == 0) ? 40 : 21 + rand_below(19));
    return new_key((rand_below(2) == 0) ? 5 : 20);
  endfunction

  // write pair p to match k, either half made to miss when lo_ok or hi_ok is clear
  task automatic put_pair(int unsigned p, pool_key_t k, logic valid, logic lo_ok = 1'b1,
                          logic hi_ok = 1'b1);
    half_t m_lo = rand_mask(3 + rand_below(6));
    half_t m_hi = rand_mask(3 + rand_below(6));
    half_t v_lo = lo_ok ? value_for(lo_of(k), m_lo) : value_against(lo_of(k), m_lo);
    half_t v_hi = hi_ok ? value_for(hi_of(k), m_hi) : value_against(hi_of(k), m_hi);
    step(ctrl_req(REQ_WRITE, 1'b1, p, pair_data(v_lo, m_lo, v_hi, m_hi, rand_act(valid))));
  endtask

  // write unit u (an entry, or a pair when ch is set) to match k
  task automatic put_unit(logic ch, int unsigned u, pool_key_t k, logic valid = 1'b1);
    half_t m;
    if (ch) begin
      put_pair(u, k, valid);
    end else begin
      m = rand_mask(3 + rand_below(6));
      step(ctrl_req(REQ_WRITE, 1'b0, u, entry_data(value_for(lo_of(k), m), m, rand_act(valid))));
    end
  endtask

  task automatic look_twice(pool_key_t k, logic b);
    step(look_req_on(k, b));
    if (rand_below(2) == 0) step(idle_req());
    step(look_req_on(k, b));
  endtask

  // The cases of one chaining: first unit 0, the last unit alone, one unit, the whole
  // table with first ignored, a region cut at the end, matches just outside, and the
  // lowest unit inside winning over a lower one outside.
  task automatic region_cases(logic ch);
    int unsigned n_units = units_of(ch);
    pool_key_t k;
    int unsigned f;
    int unsigned n;
    int unsigned i;
    int unsigned j;
    logic b;

    // first unit 0: unit 0 wins over n - 1 inside and n just above, then n - 1 alone
    b = rand64();
    n = 2 + rand_below(6);
    set_region(b, region_of(ch, 0, n));
    k = region_key(ch);
    put_unit(ch, n, k);
    put_unit(ch, n - 1, k);
    put_unit(ch, 0, k);
    look_twice(k, b);
    put_unit(ch, 0, k, 1'b0);
    look_twice(k, b);

    // the last unit alone (entry 255, pair 127), the unit below it matching too, then
    // the unit below alone
    b = rand64();
    set_region(b, region_of(ch, n_units - 1, 1));
    k = region_key(ch);
    put_unit(ch, n_units - 2, k);
    put_unit(ch, n_units - 1, k);
    look_twice(k, b);
    k = region_key(ch);
    put_unit(ch, n_units - 2, k);
    look_twice(k, b);

    // one unit in the middle, its neighbours matching too, then the neighbours alone
    b = rand64();
    f = 1 + rand_below(n_units - 2);
    set_region(b, region_of(ch, f, 1));
    k = region_key(ch);
    put_unit(ch, f - 1, k);
    put_unit(ch, f + 1, k);
    put_unit(ch, f, k);
    look_twice(k, b);
    k = region_key(ch);
    put_unit(ch, f - 1, k);
    put_unit(ch, f + 1, k);
    look_twice(k, b);

    // count 0: the whole table, first ignored
    b = rand64();
    f = 128 + rand_below(128);
    set_region(b, region_of(ch, f, 0));
    k = region_key(ch);
    j = rand_below(64);
    put_unit(ch, n_units - 1, k);
    put_unit(ch, j, k);
    look_twice(k, b);

    // a region running past the last unit, cut there: the last unit wins, unit 0 (where
    // a region that wrapped round would reach) and the unit below first never do
    for (int rep = 0; rep < 2; rep++) begin
      b = rand64();
      f = n_units - 1 - rand_below(8);
      n = (rep == 0) ? (n_units - f) + 1 + rand_below(20) : 255;
      set_region(b, region_of(ch, f, n));
      k = region_key(ch);
      put_unit(ch, 0, k);
      put_unit(ch, f - 1, k);
      put_unit(ch, n_units - 1, k);
      look_twice(k, b);
      put_unit(ch, n_units - 1, k, 1'b0);
      look_twice(k, b);
    end

    // matches just below first and at first + count never win over a match inside, and
    // without it the lookup misses
    b = rand64();
    f = 1 + rand_below(n_units - 20);
    n = 2 + rand_below(8);
    set_region(b, region_of(ch, f, n));
    k = region_key(ch);
    i = f + rand_below(n);
    put_unit(ch, f - 1, k);
    put_unit(ch, f + n, k);
    put_unit(ch, i, k);
    look_twice(k, b);
    put_unit(ch, i, k, 1'b0);
    look_twice(k, b);

    // the lowest match inside wins while a lower unit outside matches too, with an
    // invalid matching unit inside below it
    b = rand64();
    f = 8 + rand_below(n_units - 32);
    n = 4 + rand_below(8);
    set_region(b, region_of(ch, f, n));
    k = region_key(ch);
    j = rand_below(f);
    i = f + 1 + rand_below(n - 2);
    put_unit(ch, j, k);
    put_unit(ch, f + n - 1, k);
    put_unit(ch, i, k);
    put_unit(ch, f, k, 1'b0);
    look_twice(k, b);
  endtask

  // a block cut down for layout: matches just below and just above a region of two units,
  // the lower one the lowest raw match, and the unit inside winning, then missing; two
  // matches in a region at unit 0, and the last unit alone
  task automatic phase_region_small();
    pool_key_t k;
    logic b;
    repeat (DRAIN_CLOCKS) step(idle_req());
    for (int unsigned e = 0; e < ENTRIES; e++) step(ctrl_req(REQ_CLEAR, 1'b0, e, '0));
    for (int ch = 0; ch < 2; ch++) begin
      b = rand64();
      set_region(b, region_of(ch[0], 2, 2));
      k = region_key(ch[0]);
      put_unit(ch[0], 1, k);
      put_unit(ch[0], 4, k);
      put_unit(ch[0], 3, k);
      look_twice(k, b);
      put_unit(ch[0], 3, k, 1'b0);
      look_twice(k, b);
      b = rand64();
      set_region(b, region_of(ch[0], 0, 2));
      k = region_key(ch[0]);
      put_unit(ch[0], 1, k);
      put_unit(ch[0], 0, k);
      look_twice(k, b);
      b = rand64();
      set_region(b, region_of(ch[0], units_of(ch[0]) - 1, 1));
      k = region_key(ch[0]);
      put_unit(ch[0], units_of(ch[0]) - 2, k);
      put_unit(ch[0], units_of(ch[0]) - 1, k);
      look_twice(k, b);
    end
  endtask

  task automatic phase_region();
    pool_key_t k;
    pool_key_t kc;
    int unsigned f;
    int unsigned n;
    int unsigned p;
    int unsigned fa;
    int unsigned na;
    int unsigned fb;
    int unsigned nb;
    logic b;

    // the table cleared, so that only the entries written here match
    repeat (DRAIN_CLOCKS) step(idle_req());
    for (int unsigned e = 0; e < ENTRIES; e++) step(ctrl_req(REQ_CLEAR, 1'b0, e, '0));

    region_cases(1'b0);
    region_cases(1'b1);

    // a chained region: one half alone matching in pairs inside, full matches just
    // outside, and a full match inside that wins; then without it the lookup misses
    b = rand64();
    p = 1 + rand_below(PAIRS - 12);
    n = 4 + rand_below(6);
    set_region(b, region_of(1'b1, p, n));
    k = region_key(1'b1);
    put_pair(p - 1, k, 1'b1);
    put_pair(p + n, k, 1'b1);
    put_pair(p, k, 1'b1, 1'b1, 1'b0);
    put_pair(p + 1, k, 1'b1, 1'b0, 1'b1);
    put_pair(p + 2, k, 1'b1);
    look_twice(k, b);
    put_pair(p + 2, k, 1'b0);
    look_twice(k, b);

    // a chained region starting past the last pair holds nothing
    b = rand64();
    set_region(b, region_of(1'b1, PAIRS + rand_below(256 - PAIRS), 1 + rand_below(16)));
    k = region_key(1'b1);
    put_pair(PAIRS - 1, k, 1'b1);
    put_pair(rand_below(PAIRS), k, 1'b1);
    look_twice(k, b);

    // both banks, each its own region, lookups alternating bank every clock
    fa = 8 + rand_below(48);
    na = 4 + rand_below(8);
    fb = 128 + rand_below(64);
    nb = 4 + rand_below(8);
    set_region(1'b0, region_of(1'b0, fa, na));
    set_region(1'b1, region_of(1'b0, fb, nb));
    k = region_key(1'b0);
    put_unit(1'b0, fa - 1, k);
    put_unit(1'b0, fb + nb, k);
    put_unit(1'b0, fa + rand_below(na), k);
    put_unit(1'b0, fb + rand_below(nb), k);
    b = rand64();
    for (int c = 0; c < 16; c++) step(look_req_on(k, b ^ c[0]));

    // bank 1 turned chained while bank 0 looks up every clock, then the two alternate
    // with a short key in bank 0 and a long one in bank 1
    f = 8 + rand_below(PAIRS - 24);
    n = 2 + rand_below(8);
    while (int'(cyc) - last_look[1] <= 2) step(look_req_on(k, 1'b0));
    region_next[1] = region_of(1'b1, f, n);
    region_pending[1] = 1'b1;
    step(look_req_on(k, 1'b0));
    kc = region_key(1'b1);
    put_pair(f - 1, kc, 1'b1);
    put_pair(f + rand_below(n), kc, 1'b1);
    put_pair(f + n, kc, 1'b1);
    step(look_req_on(k, 1'b0));
    for (int c = 0; c < 16; c++) step(c[0] ? look_req_on(kc, 1'b1) : look_req_on(k, 1'b0));
  endtask

  // random streams: lookups most clocks, control slots on the entries they hit, and now
  // and then a new region for a bank, drawn at random
  task automatic phase_random(int unsigned clocks);
    pool_key_t k;
    half_t m;
    half_t m2;
    int unsigned pick;
    int unsigned i;
    set_region(1'b0, rand_region(rand64()));
    set_region(1'b1, rand_region(rand64()));
    for (int unsigned c = 0; c < clocks; c++) begin
      if (rand_below(100) == 0) begin
        i = rand_below(2);
        set_region(i[0], rand_region(rand64()), 1'b1);
      end
      pick = rand_below(100);
      if (pick < 65) begin
        step(random_look());
      end else if (pick < 80) begin
        k  = pool_pick();
        m  = rand_mask(1 + rand_below(7));
        m2 = rand_mask(1 + rand_below(7));
        if (k.len > TERN_HALF_BYTES || rand_below(4) == 0) begin
          step(ctrl_req(
               REQ_WRITE,
               1'b1,
               rand_below(
                   PAIRS
               ),
               pair_data(
                   value_for(
                       k.key[TERN_W-1:0], m
                   ),
                   m,
                   value_for(
                       k.key[TERN_KEY_W-1:TERN_W], m2
                   ),
                   m2,
                   rand_act(
                       rand_below(8) != 0))
               ));
        end else begin
          step(ctrl_req(
               REQ_WRITE,
               1'b0,
               rand_below(
                   ENTRIES
               ),
               entry_data(
                   value_for(k.key[TERN_W-1:0], m), m, rand_act(rand_below(8) != 0))
               ));
        end
      end else if (pick < 87) begin
        i = rand_below(2);
        step(ctrl_req(REQ_READ, i[0], rand_below(i ? PAIRS : ENTRIES), '0));
      end else if (pick < 90) begin
        i = rand_below(2);
        step(ctrl_req(REQ_CLEAR, i[0], rand_below(i ? PAIRS : ENTRIES), '0));
      end else begin
        step(idle_req());
      end
    end
  endtask

  // every entry read back at the end
  task automatic phase_final_reads();
    repeat (DRAIN_CLOCKS) step(idle_req());
    for (int unsigned i = 0; i < ENTRIES; i++) step(ctrl_req(REQ_READ, 1'b0, i, '0));
    repeat (DRAIN_CLOCKS) step(idle_req());
  endtask

  initial begin
    int missing;
    missing = 0;
    #0;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ (seed * 64'h2545_F491_4F6C_DD1D);
    if (rng_state == 0) rng_state = 64'd1;
    plan_bins();
    foreach (exp_ring[i]) exp_ring[i].live = 1'b0;
    foreach (model_unknown[i]) model_unknown[i] = 1'b1;

    rst_n = 1'b0;
    look = 1'b0;
    ctrl = 1'b0;
    init = 1'b0;
    chained = 1'b0;
    key = '0;
    ctrl_pair = 1'b0;
    ctrl_idx = '0;
    ctrl_write = 1'b0;
    ctrl_read = 1'b0;
    ctrl_clear = 1'b0;
    ctrl_wdata = '0;
    init_row = '0;
    // whole tables after reset, unchained in bank 0 and chained in bank 1; first is noise
    bank = 1'b0;
    region_now[0] = region_of(1'b0, rand_below(256), 0);
    region_now[1] = region_of(1'b1, rand_below(256), 0);
    region = {region_now[1], region_now[0]};
    repeat (4) @(negedge clk);

    phase_init();
    phase_init_effect();
    phase_priority();
    phase_chained();
    phase_interleave();
    // the directed region cases place units by the full table's indices, so a block cut
    // down for layout takes its regions from the random part only
    if (ENTRIES >= 64) phase_region();
    else phase_region_small();
    phase_random(random_clocks);
    phase_final_reads();

    foreach (cover_bins[name]) begin
      if (!cover_bins[name]) begin
        if (missing < MAX_REPORTED) $display("  bin not hit: %s", name);
        missing++;
      end
    end
    $display("seed %0d: %0d lookups (%0d hits), %0d control slots, %0d region changes, %0d checks",
             seed, n_look, n_hit, n_ctrl, n_region_changes, checks);
    $display("%0d mismatches, %0d of %0d bins hit", errors, cover_bins.size() - missing,
             cover_bins.size());
    if (errors != 0 || missing != 0 || checks == 0 || n_hit == 0) begin
      $display("FAIL");
      $error("ternary bench failed");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
