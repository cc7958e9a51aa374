module tb;

  import pzl_cfg_pkg::*;

  localparam int unsigned OUT_LAT = 3;
  localparam int unsigned ROW_LAT = 2;
  localparam int unsigned RING = 8;
  localparam int unsigned SLOTS = 8;
  localparam int unsigned BUCKET_W = 40;
  localparam int unsigned INDEX_W = 14;
  localparam int unsigned SIZE_LIMIT = 14;
  localparam int unsigned WINDOW_LIMIT = 18;
  localparam int unsigned ROWS = 2048;
  localparam int unsigned LIVE_POOL = 16;
  localparam int unsigned DEFAULT_LOOKUPS = 60000;
  localparam int unsigned WATCHDOG_CLOCKS = 20000;
  localparam int unsigned MAX_REPORTED = 10;

  // bucket fields and descriptor fields, bit positions as specified
  localparam int unsigned VALID_BIT = 39;
  localparam int unsigned ACTION_LSB = 34;
  localparam int unsigned AD_LSB = 22;
  localparam int unsigned LIVE_LSB = 13;
  localparam int unsigned LIVE_W = 9;
  localparam int unsigned SIZE_LSB = 16;

  // fallback patterns of the way-0 row
  localparam int PAT_NONE = 0;
  localparam int PAT_ONE = 1;
  localparam int PAT_SEVERAL = 2;
  localparam int PAT_OUTSIDE = 3;
  localparam int PAT_OUTSIDE_BELOW = 4;

  typedef logic [BUCKET_W-1:0] bucket_t;
  typedef logic [EXACT_RAM_W-1:0] row_t;
  typedef logic [LIVE_BITS-1:0] live_t;

  // one clock of the hash stage, with its rows and liveness and the result it must give
  typedef struct {
    logic                    check;
    logic                    reset;
    logic                    look;
    logic                    accepted;
    logic                    desc_valid;
    logic [31:0]             crc0;
    logic [31:0]             crc1;
    logic                    crc_sel;
    logic [SEL_WINDOW_W-1:0] window;
    logic [31:0]             desc;
    row_t                    row0;
    row_t                    row1;
    row_t                    read0;
    row_t                    read1;
    live_t                   live;
    logic [EXACT_ROW_W-1:0]  row_seen;
    int                      index;
    int                      slot;
    logic                    hit;
    sel_choice_e             choice;
    logic [ACTION_ID_W-1:0]  action;
    logic [AD_ADDR_W-1:0]    ad_addr;
    logic [RES_IDX_W-1:0]    res_idx;
    int                      fallback;
    int unsigned             cycle;
    string                   phase;
  } look_t;

  // dut
  logic                           clk;
  logic                           rst_n;
  logic                           look;
  logic        [            31:0] crc0;
  logic        [            31:0] crc1;
  logic                           crc_sel;
  logic        [SEL_WINDOW_W-1:0] window;
  logic        [            31:0] desc;
  logic                           desc_valid;
  logic        [ EXACT_ROW_W-1:0] row;
  row_t                           row0;
  row_t                           row1;
  live_t                          live;
  logic                           hit;
  sel_choice_e                    choice;
  logic        [ ACTION_ID_W-1:0] action;
  logic        [   AD_ADDR_W-1:0] ad_addr;
  logic        [   RES_IDX_W-1:0] res_idx;

  pzl_select u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_look      (look),
      .i_crc0      (crc0),
      .i_crc1      (crc1),
      .i_crc_sel   (crc_sel),
      .i_window    (window),
      .i_desc      (desc),
      .i_desc_valid(desc_valid),
      .o_row       (row),
      .i_row0      (row0),
      .i_row1      (row1),
      .i_live      (live),
      .o_hit       (hit),
      .o_choice    (choice),
      .o_action    (action),
      .o_ad_addr   (ad_addr),
      .o_res_idx   (res_idx)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // run length, seed and watchdog
  int unsigned random_lookups;
  longint unsigned seed;
  int unsigned cyc = 0;

  initial begin
    if (!$value$plusargs("lookups=%d", random_lookups)) random_lookups = DEFAULT_LOOKUPS;
    if (!$value$plusargs("seed=%d", seed)) seed = 64'($urandom);
  end

  initial begin
    #1;
    repeat (WATCHDOG_CLOCKS + random_lookups) @(posedge clk);
    $display("FAIL: watchdog expired after %0d clocks", WATCHDOG_CLOCKS + random_lookups);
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

  function automatic logic [31:0] rand32();
    return 32'(rand64());
  endfunction

  function automatic row_t rand_row();
    /*verilator no_inline_task*/
    row_t r;
    for (int i = 0; i < EXACT_RAM_W; i += 64) r = (r << 64) | EXACT_RAM_W'(rand64());
    return r;
  endfunction

  function automatic live_t rand_live();
    live_t v;
    for (int i = 0; i < LIVE_BITS; i += 64) v = (v << 64) | LIVE_BITS'(rand64());
    return v;
  endfunction

  // way RAMs, liveness and the record of every clock in flight
  row_t way0[ROWS];
  row_t way1[ROWS];
  look_t ring[RING];
  live_t live_last;
  int unsigned live_pool[LIVE_POOL];

  int errors = 0;
  int checks = 0;
  int row_checks = 0;
  int n_look = 0;
  int n_idle = 0;
  int n_invalid = 0;
  int n_choice[string];
  int n_class[string];
  int window_rotor = 0;
  logic reset_drive = 1'b0;

  // coverage bins, all planned up front
  bit cover_bins[string];

  function automatic void plan(string name);
    cover_bins[name] = 1'b0;
  endfunction

  function automatic void hit_bin(string name);
    if (!cover_bins.exists(name)) begin
      $display("FAIL: unplanned bin %s", name);
      $error("unplanned bin");
      errors++;
    end
    cover_bins[name] = 1'b1;
  endfunction

  // reference rule
  function automatic bucket_t bucket_of(row_t r, int slot);
    return r[slot*BUCKET_W+:BUCKET_W];
  endfunction

  function automatic int live_idx(bucket_t b);
    return int'(b[LIVE_LSB+:LIVE_W]);
  endfunction

  function automatic logic usable(bucket_t b, live_t v);
    return b[VALID_BIT] && v[live_idx(b)];
  endfunction

  function automatic int size_of(logic [31:0] d);
    int size = int'(d[SIZE_LSB+:4]);
    if (size > SIZE_LIMIT) size = SIZE_LIMIT;
    return size;
  endfunction

  function automatic int shift_of(logic [SEL_WINDOW_W-1:0] w);
    if (int'(w) > WINDOW_LIMIT) return WINDOW_LIMIT;
    return int'(w);
  endfunction

  function automatic int index_of(look_t r);
    int span = 1 << size_of(r.desc);
    int base = int'(r.desc[INDEX_W-1:0]);
    logic [31:0] crc = r.crc_sel ? r.crc1 : r.crc0;
    int h = int'(INDEX_W'(crc >> shift_of(r.window)));
    return base - base % span + h % span;
  endfunction

  // the group's own slots of a row: all of them from eight buckets up
  function automatic logic same_group(int size, int slot, int t);
    if (size >= 3) return 1'b1;
    return (t >> size) == (slot >> size);
  endfunction

  function automatic void take(ref look_t r, input bucket_t b, input sel_choice_e c);
    r.hit = 1'b1;
    r.choice = c;
    r.action = b[ACTION_LSB+:ACTION_ID_W];
    r.ad_addr = b[AD_LSB+:AD_ADDR_W];
    r.res_idx = RES_IDX_W'(r.index);
  endfunction

  function automatic look_t predict(look_t r, live_t v);
    /*verilator no_inline_task*/
    int size;
    r.hit = 1'b0;
    r.choice = SEL_MISS;
    r.action = '0;
    r.ad_addr = '0;
    r.res_idx = '0;
    r.fallback = -1;
    r.index = index_of(r);
    r.slot = r.index % SLOTS;
    if (!r.accepted || !r.desc_valid) return r;
    size = size_of(r.desc);
    if (usable(bucket_of(r.row0, r.slot), v)) begin
      take(r, bucket_of(r.row0, r.slot), SEL_PRIMARY);
    end else if (usable(bucket_of(r.row1, r.slot), v)) begin
      take(r, bucket_of(r.row1, r.slot), SEL_BACKUP);
    end else begin
      for (int t = 0; t < SLOTS; t++) begin
        if (same_group(size, r.slot, t) && usable(bucket_of(r.row0, t), v)) begin
          take(r, bucket_of(r.row0, t), SEL_FALLBACK);
          r.fallback = t;
          break;
        end
      end
    end
    return r;
  endfunction

  function automatic string choice_name(sel_choice_e c);
    case (c)
      SEL_PRIMARY:  return "primary";
      SEL_BACKUP:   return "backup";
      SEL_FALLBACK: return "fallback";
      default:      return "miss";
    endcase
  endfunction

  function automatic string seen_choice(logic [1:0] c);
    if ($isunknown(c)) return $sformatf("%b", c);
    return choice_name(sel_choice_e'(c));
  endfunction

  function automatic string class_name(int size);
    if (size >= 3) return "large";
    return "small";
  endfunction

  function automatic string bucket_text(bucket_t b, live_t v);
    int index = live_idx(b);
    return $sformatf(
        "{valid %0d live_idx %0d live %0d action %0d ad %0d}",
        b[VALID_BIT],
        index,
        v[index],
        b[ACTION_LSB+:ACTION_ID_W],
        b[AD_LSB+:AD_ADDR_W]
    );
  endfunction

  function automatic string usable_mask(row_t r, live_t v);
    /*verilator no_inline_task*/
    string text = "";
    for (int t = SLOTS - 1; t >= 0; t--) begin
      if (usable(bucket_of(r, t), v)) text = {text, "1"};
      else text = {text, "0"};
    end
    return text;
  endfunction

  function automatic string stimulus_text(look_t r);
    /*verilator no_inline_task*/
    string primary = bucket_text(bucket_of(r.row0, r.slot), r.live);
    string backup = bucket_text(bucket_of(r.row1, r.slot), r.live);
    string usable_slots = usable_mask(r.row0, r.live);
    return $sformatf(
        {
          "%s clock %0d: look %0d desc_valid %0d desc %h (size %0d base %0d) window %0d crc_sel %0d ",
          "crc0 %h crc1 %h, index %0d (row %0d slot %0d), P %s, B %s, usable way-0 slots %s"
        },
        r.phase,
        r.cycle,
        r.look,
        r.desc_valid,
        r.desc,
        r.desc[SIZE_LSB+:4],
        r.desc[INDEX_W-1:0],
        r.window,
        r.crc_sel,
        r.crc0,
        r.crc1,
        r.index,
        r.index / SLOTS,
        r.slot,
        primary,
        backup,
        usable_slots
    );
  endfunction

  function automatic void mismatch(string what);
    errors++;
    if (errors <= MAX_REPORTED) $display("MISMATCH clock %0d: %s", cyc, what);
  endfunction

  // coverage of one checked lookup; the vectors of the clocks around its compare clock
  // show whether a design that took i_live a clock early or late would have differed
  function automatic void tally(look_t r, live_t earlier, live_t later);
    /*verilator no_inline_task*/
    int size;
    string cls;
    logic [3:0] combo;
    int in_group;
    int out_group;
    int lowest;
    int single;
    string pattern;
    bucket_t p;
    bucket_t b;
    look_t other;
    if (!r.accepted) begin
      n_idle++;
      if (r.reset) hit_bin("reset_in_flight");
      else if (r.phase == "gaps" && r.desc_valid && usable(bucket_of(r.row0, r.slot), r.live))
        hit_bin("look_low");
      return;
    end
    if (!r.desc_valid) begin
      n_invalid++;
      if (usable(bucket_of(r.row0, r.slot), r.live)) hit_bin("desc_invalid");
      return;
    end
    n_look++;
    size = size_of(r.desc);
    cls = class_name(size);
    p = bucket_of(r.row0, r.slot);
    b = bucket_of(r.row1, r.slot);
    combo = {p[VALID_BIT], r.live[live_idx(p)], b[VALID_BIT], r.live[live_idx(b)]};
    in_group = 0;
    out_group = 0;
    lowest = -1;
    single = -1;
    for (int t = 0; t < SLOTS; t++) begin
      if (t == r.slot || !usable(bucket_of(r.row0, t), r.live)) continue;
      if (lowest < 0) lowest = t;
      if (same_group(size, r.slot, t)) begin
        in_group++;
        single = t;
      end else begin
        out_group++;
      end
    end
    if (in_group == 0 && out_group > 0) pattern = "outside";
    else if (in_group == 0) pattern = "none";
    else if (in_group == 1 && size >= 3) pattern = $sformatf("one%0d", single);
    else if (in_group == 1) pattern = "one";
    else pattern = "several";
    hit_bin($sformatf("c%b_%s_%s", combo, cls, pattern));
    hit_bin($sformatf("%s_%s", choice_name(r.choice), cls));
    n_choice[choice_name(r.choice)]++;
    n_choice[{choice_name(r.choice), "_", cls}]++;
    n_class[cls]++;
    hit_bin($sformatf("size%0d", r.desc[SIZE_LSB+:4]));
    if (r.choice == SEL_FALLBACK && size >= 3) hit_bin($sformatf("fallback%0d_large", r.fallback));
    else if (r.choice == SEL_FALLBACK) hit_bin($sformatf("fallback%0d_size%0d", r.fallback, size));
    if (r.phase == "first clock after reset" && r.hit) hit_bin("first_clock_after_reset");
    if (size < 3 && r.choice != SEL_PRIMARY && r.choice != SEL_BACKUP && out_group > 0) begin
      if (r.choice == SEL_MISS) hit_bin("outside_ignored_miss");
      else if (lowest < r.fallback) hit_bin("outside_below_ignored");
    end
    if (int'(r.window) == 0) hit_bin($sformatf("crc%0d_window_zero", r.crc_sel));
    else if (int'(r.window) < WINDOW_LIMIT) hit_bin($sformatf("crc%0d_window_mid", r.crc_sel));
    else if (int'(r.window) == WINDOW_LIMIT) hit_bin($sformatf("crc%0d_window_max", r.crc_sel));
    else hit_bin($sformatf("crc%0d_window_above", r.crc_sel));
    if (size > 0 && (int'(r.desc[INDEX_W-1:0]) % (1 << size)) != 0)
      hit_bin($sformatf("base_unaligned_%s", cls));
    other = predict(r, earlier);
    if (other.choice != r.choice || other.action != r.action) hit_bin("live_earlier_differs");
    other = predict(r, later);
    if (other.choice != r.choice || other.action != r.action) hit_bin("live_later_differs");
  endfunction

  function automatic int tally_of(string choice_text, string cls);
    return n_choice[{choice_text, "_", cls}];
  endfunction

  function automatic void plan_bins();
    string patterns_large[$];
    string choices[4] = '{"primary", "backup", "fallback", "miss"};
    string classes[2] = '{"small", "large"};
    patterns_large = '{"none", "several"};
    for (int t = 0; t < SLOTS; t++) patterns_large.push_back($sformatf("one%0d", t));
    for (int c = 0; c < 16; c++) begin
      foreach (patterns_large[k]) plan($sformatf("c%b_large_%s", 4'(c), patterns_large[k]));
      plan($sformatf("c%b_small_none", 4'(c)));
      plan($sformatf("c%b_small_one", 4'(c)));
      plan($sformatf("c%b_small_several", 4'(c)));
      plan($sformatf("c%b_small_outside", 4'(c)));
    end
    foreach (choices[k]) begin
      n_choice[choices[k]] = 0;
      foreach (classes[j]) begin
        plan($sformatf("%s_%s", choices[k], classes[j]));
        n_choice[$sformatf("%s_%s", choices[k], classes[j])] = 0;
      end
    end
    foreach (classes[j]) n_class[classes[j]] = 0;
    for (int t = 0; t < SLOTS; t++) begin
      plan($sformatf("fallback%0d_size1", t));
      plan($sformatf("fallback%0d_size2", t));
      plan($sformatf("fallback%0d_large", t));
    end
    for (int s = 0; s < 16; s++) plan($sformatf("size%0d", s));
    for (int c = 0; c < 2; c++) begin
      plan($sformatf("crc%0d_window_zero", c));
      plan($sformatf("crc%0d_window_mid", c));
      plan($sformatf("crc%0d_window_max", c));
      plan($sformatf("crc%0d_window_above", c));
    end
    plan("base_unaligned_small");
    plan("base_unaligned_large");
    plan("outside_ignored_miss");
    plan("outside_below_ignored");
    plan("live_earlier_differs");
    plan("live_later_differs");
    plan("same_row_changed");
    plan("desc_invalid");
    plan("look_low");
    plan("reset_in_flight");
    plan("first_clock_after_reset");
  endfunction

  // result of the lookup three clocks back, every clock
  look_t last_checked;

  function automatic void check_outputs();
    /*verilator no_inline_task*/
    look_t r = ring[(cyc+RING-OUT_LAT)%RING];
    look_t earlier = ring[(cyc+RING-OUT_LAT-1)%RING];
    look_t later = ring[(cyc+RING-OUT_LAT+1)%RING];
    if (!r.check) return;
    checks++;
    if (hit !== r.hit || choice !== r.choice || action !== r.action || ad_addr !== r.ad_addr ||
        res_idx !== r.res_idx) begin
      mismatch($sformatf(
               {
                 "%s; expected hit %0d choice %s action %0d ad_addr %0d res_idx %0d, ",
                 "seen hit %b choice %s action %0d ad_addr %0d res_idx %0d"
               },
               stimulus_text(
                   r
               ),
               r.hit,
               choice_name(
                   r.choice
               ),
               r.action,
               r.ad_addr,
               r.res_idx,
               hit,
               seen_choice(
                   choice
               ),
               action,
               ad_addr,
               res_idx
               ));
    end
    tally(r, earlier.live, later.live);
    if (r.accepted && last_checked.accepted && r.desc_valid && last_checked.desc_valid &&
        last_checked.cycle + 1 == r.cycle && last_checked.index == r.index &&
        (last_checked.choice != r.choice || last_checked.action != r.action ||
         last_checked.ad_addr != r.ad_addr)) begin
      hit_bin("same_row_changed");
    end
    last_checked = r;
  endfunction

  function automatic look_t blank();
    /*verilator no_inline_task*/
    look_t r;
    r.check = 1'b1;
    r.reset = 1'b0;
    r.look = 1'b0;
    r.accepted = 1'b0;
    r.desc_valid = 1'b0;
    r.crc0 = rand32();
    r.crc1 = rand32();
    r.crc_sel = rand64() % 2 == 1;
    r.window = SEL_WINDOW_W'(rand64());
    r.desc = rand32();
    r.row0 = '0;
    r.row1 = '0;
    r.read0 = '0;
    r.read1 = '0;
    r.live = '0;
    r.row_seen = '0;
    r.index = 0;
    r.slot = 0;
    r.cycle = 0;
    r.phase = "";
    return predict(r, r.live);
  endfunction

  // one clock: check the result of H-3, return the rows of H-2 with this clock's
  // liveness, then drive and model this clock's lookup
  task automatic step(input look_t r);
    look_t c;
    @(negedge clk);
    check_outputs();

    c = ring[(cyc+RING-ROW_LAT)%RING];
    row0 = c.read0;
    row1 = c.read1;
    live = c.live;
    rst_n = !reset_drive;

    // lookups in flight when reset is taken give nothing
    if (reset_drive) begin
      for (int k = 1; k < OUT_LAT; k++) begin
        c = ring[(cyc+RING-k)%RING];
        if (c.accepted) begin
          c.accepted = 1'b0;
          c.reset = 1'b1;
          ring[(cyc+RING-k)%RING] = predict(c, c.live);
        end
      end
    end

    look = r.look;
    crc0 = r.crc0;
    crc1 = r.crc1;
    crc_sel = r.crc_sel;
    window = r.window;
    desc = r.desc;
    desc_valid = r.desc_valid;
    r.cycle = cyc;
    r.accepted = r.look && !reset_drive;
    r = predict(r, r.live);

    // the bench's own row goes into the RAM, and the RAM answers whatever o_row asks for
    if (r.accepted && r.desc_valid) begin
      way0[r.index/SLOTS] = r.row0;
      way1[r.index/SLOTS] = r.row1;
    end
    #1;
    r.row_seen = row;
    if (r.accepted && r.desc_valid) begin
      row_checks++;
      if (row !== EXACT_ROW_W'(r.index / SLOTS))
        mismatch($sformatf("o_row %0d, expected %0d; %s", row, r.index / SLOTS, stimulus_text(r)));
    end
    if ($isunknown(row)) begin
      r.read0 = rand_row();
      r.read1 = rand_row();
    end else begin
      r.read0 = way0[row];
      r.read1 = way1[row];
    end
    ring[cyc%RING] = r;
    live_last = r.live;
    cyc++;
  endtask

  // stimulus
  function automatic bucket_t make_bucket(logic valid, int live_index);
    bucket_t b = bucket_t'(rand64());
    b[VALID_BIT] = valid;
    b[LIVE_LSB+:LIVE_W] = LIVE_W'(live_index);
    return b;
  endfunction

  function automatic void put_bucket(ref row_t r, input int slot, input bucket_t b);
    r[slot*BUCKET_W+:BUCKET_W] = b;
  endfunction

  // hash inputs that land a lookup of the given size on the given index, with the bits
  // that the rule ignores (base under the mask, hash above it, other crc bits) random
  function automatic void aim(ref look_t r, input int size_field, input int index);
    int size;
    int span;
    int base;
    int h;
    logic [31:0] crc;
    size = (size_field > int'(SIZE_LIMIT)) ? int'(SIZE_LIMIT) : size_field;
    span = 1 << size;
    case (window_rotor % 4)
      0: r.window = '0;
      1: r.window = SEL_WINDOW_W'(WINDOW_LIMIT);
      2: r.window = SEL_WINDOW_W'(WINDOW_LIMIT + 1 + rand_below(31 - WINDOW_LIMIT));
      default: r.window = SEL_WINDOW_W'(1 + rand_below(WINDOW_LIMIT - 1));
    endcase
    r.crc_sel = (window_rotor / 4) % 2 == 1;
    window_rotor++;
    base = int'(rand_below(1 << INDEX_W));
    base = index - index % span + base % span;
    h = int'(rand_below(1 << INDEX_W));
    h = h - h % span + index % span;
    crc = rand32();
    crc[shift_of(r.window)+:INDEX_W] = INDEX_W'(h);
    if (r.crc_sel) r.crc1 = crc;
    else r.crc0 = crc;
    r.desc = rand32();
    r.desc[SIZE_LSB+:4] = 4'(size_field);
    r.desc[INDEX_W-1:0] = INDEX_W'(base);
    r.look = 1'b1;
    r.desc_valid = 1'b1;
  endfunction

  // rows and liveness for a lookup at slot s: P and B from the four combo bits
  // {P valid, P live, B valid, B live}, the way-0 slots of mask usable_slots usable and
  // every other way-0 slot unusable; each examined bucket has a liveness index of its own
  function automatic void fill(ref look_t r, input int slot, input logic [3:0] combo,
                               input logic [SLOTS-1:0] usable_slots);
    int unsigned index[SLOTS+1];
    logic fresh;
    bucket_t bucket;
    for (int k = 0; k <= SLOTS; k++) begin
      do begin
        index[k] = rand_below(LIVE_BITS);
        fresh = 1'b1;
        for (int j = 0; j < k; j++) if (index[j] == index[k]) fresh = 1'b0;
      end while (!fresh);
    end
    r.row0 = rand_row();
    r.row1 = rand_row();

    // the compare clock's vector is the inverse of the one before it, so a design that
    // takes i_live from a neighbouring clock sees the examined bits flipped
    r.live = ~live_last;
    for (int t = 0; t < SLOTS; t++) begin
      if (t == slot) begin
        bucket = make_bucket(combo[3], index[t]);
        r.live[index[t]] = combo[2];
      end else if (usable_slots[t]) begin
        bucket = make_bucket(1'b1, index[t]);
        r.live[index[t]] = 1'b1;
      end else if (rand_below(2) == 0) begin
        bucket = make_bucket(1'b0, index[t]);
        r.live[index[t]] = rand_below(4) != 0;
      end else begin
        bucket = make_bucket(1'b1, index[t]);
        r.live[index[t]] = 1'b0;
      end
      put_bucket(r.row0, t, bucket);
    end
    put_bucket(r.row1, slot, make_bucket(combo[1], index[SLOTS]));
    r.live[index[SLOTS]] = combo[0];
  endfunction

  function automatic int pick_other(int slot);
    int t;
    do t = int'(rand_below(SLOTS)); while (t == slot);
    return t;
  endfunction

  // slot of the lookup and usable way-0 slots for one fallback pattern
  function automatic void shape(input int size, input int pattern, input int target,
                                output int slot, output logic [SLOTS-1:0] usable_slots);
    int span = (size >= 3) ? SLOTS : (1 << size);
    int first;
    int groups = SLOTS / span;
    usable_slots = '0;
    case (pattern)
      PAT_NONE: slot = int'(rand_below(SLOTS));
      PAT_ONE: begin
        // for a small group the usable slot is inside or outside the group, by turns
        slot = pick_other(target);
        if (span > 1 && span < SLOTS && rand_below(2) == 0) begin
          do slot = target - target % span + int'(rand_below(span)); while (slot == target);
        end
        usable_slots[target] = 1'b1;
      end
      PAT_SEVERAL: begin
        slot = int'(rand_below(SLOTS));
        if (span == SLOTS) begin
          usable_slots = SLOTS'(rand64());
          usable_slots[slot] = 1'b0;
          while ($countones(usable_slots) < 2) usable_slots[pick_other(slot)] = 1'b1;
        end else begin
          usable_slots = '1;
          usable_slots[slot] = 1'b0;
        end
      end
      PAT_OUTSIDE: begin
        slot = int'(rand_below(SLOTS));
        for (int t = 0; t < SLOTS; t++) usable_slots[t] = (t / span) != (slot / span);
      end
      default: begin
        // an outside slot below the group and one inside it above the outside one
        if (span == 1 || span == SLOTS) begin
          slot = int'(rand_below(SLOTS));
          for (int t = 0; t < SLOTS; t++) usable_slots[t] = (t / span) != (slot / span);
        end else begin
          first = span * (1 + int'(rand_below(groups - 1)));
          slot = first + int'(rand_below(span));
          usable_slots[int'(rand_below(first))] = 1'b1;
          usable_slots[first+(slot-first+1+int'(rand_below(span-1)))%span] = 1'b1;
        end
      end
    endcase
  endfunction

  function automatic look_t directed(int size_field, logic [3:0] combo, int pattern, int target,
                                     string phase);
    /*verilator no_inline_task*/
    look_t r = blank();
    int size = (size_field > int'(SIZE_LIMIT)) ? int'(SIZE_LIMIT) : size_field;
    int slot;
    logic [SLOTS-1:0] usable_slots;
    shape(size, pattern, target, slot, usable_slots);
    aim(r, size_field, int'(rand_below(ROWS)) * SLOTS + slot);
    fill(r, slot, combo, usable_slots);
    r.phase = phase;
    return r;
  endfunction

  // phases
  task automatic phase_reset(int unsigned clocks);
    look_t r;
    reset_drive = 1'b1;
    for (int unsigned i = 0; i < clocks; i++) begin
      r = directed(int'(rand_below(16)), 4'b1100, PAT_NONE, 0, "reset");
      r.look = rand_below(2) == 0;
      step(r);
    end
    reset_drive = 1'b0;
    r = directed(int'(rand_below(16)), 4'b1100, PAT_NONE, 0, "first clock after reset");
    step(r);
  endtask

  // every combo with every fallback pattern, for sizes on both sides of eight buckets,
  // a lookup every clock
  task automatic phase_matrix();
    int sizes[7] = '{0, 1, 2, 3, 4, 14, 15};
    foreach (sizes[k]) begin
      for (int c = 0; c < 16; c++) begin
        step(directed(sizes[k], 4'(c), PAT_NONE, 0, "matrix"));
        for (int t = 0; t < SLOTS; t++) step(directed(sizes[k], 4'(c), PAT_ONE, t, "matrix"));
        step(directed(sizes[k], 4'(c), PAT_SEVERAL, 0, "matrix"));
        if (sizes[k] < 3) begin
          step(directed(sizes[k], 4'(c), PAT_OUTSIDE, 0, "matrix"));
          step(directed(sizes[k], 4'(c), PAT_OUTSIDE_BELOW, 0, "matrix"));
        end
      end
    end
  endtask

  // lookups with i_look low or the descriptor invalid, on rows that would hit
  task automatic phase_gaps(int unsigned clocks);
    look_t r;
    int unsigned gap;
    for (int unsigned i = 0; i < clocks; i++) begin
      r   = directed(int'(rand_below(16)), 4'(rand_below(16)), PAT_SEVERAL, 0, "gaps");
      gap = rand_below(3);
      case (gap)
        0: r.look = 1'b0;
        1: r.desc_valid = 1'b0;
        default: ;
      endcase
      step(r);
    end
  endtask

  // runs of lookups on one index whose rows and liveness change every clock
  task automatic phase_same_row(int unsigned runs);
    look_t first;
    look_t r;
    int slot;
    int size;
    logic [SLOTS-1:0] usable_slots;
    for (int unsigned i = 0; i < runs; i++) begin
      first = directed(int'(rand_below(16)), 4'(rand_below(16)), PAT_SEVERAL, 0, "same row");
      step(first);
      size = size_of(first.desc);
      for (int k = 0; k < 3; k++) begin
        r = first;
        usable_slots = SLOTS'(rand64());
        usable_slots[first.slot] = 1'b0;
        if (rand_below(2) == 0) usable_slots = '0;
        fill(r, first.slot, 4'(rand_below(16)), usable_slots);
        step(r);
      end
    end
  endtask

  function automatic bucket_t random_bucket();
    int unsigned index = live_pool[rand_below(LIVE_POOL)];
    if (rand_below(5) == 0) index = rand_below(LIVE_BITS);
    return make_bucket(rand_below(4) != 0, int'(index));
  endfunction

  // random lookups: groups of any size, rows refreshed at random, liveness indices
  // drawn from a small pool so that buckets share them
  task automatic phase_random(int unsigned lookups);
    look_t r;
    int size_field;
    int line;
    int unsigned draw;
    live_t noise;
    for (int unsigned i = 0; i < lookups; i++) begin
      if (i % 500 == 0) foreach (live_pool[k]) live_pool[k] = rand_below(LIVE_BITS);
      r = blank();
      r.phase = "random";
      r.look = rand_below(10) != 0;
      r.desc_valid = rand_below(20) != 0;
      draw = rand_below(10);
      case (draw)
        0, 1, 2, 3: size_field = int'(rand_below(3));
        4, 5, 6, 7: size_field = 3 + int'(rand_below(13));
        default: size_field = 14 + int'(rand_below(2));
      endcase
      r.desc[SIZE_LSB+:4] = 4'(size_field);
      line = index_of(r) / SLOTS;
      if (rand_below(2) == 0) begin
        for (int t = 0; t < SLOTS; t++) begin
          put_bucket(way0[line], t, random_bucket());
          put_bucket(way1[line], t, random_bucket());
        end
      end
      r.row0 = way0[line];
      r.row1 = way1[line];
      draw   = rand_below(4);
      case (draw)
        0: r.live = ~live_last;
        1: r.live = rand_live() & rand_live();
        2: r.live = rand_live() | rand_live();
        default: r.live = rand_live();
      endcase
      noise = rand_live();
      foreach (live_pool[k]) if (rand_below(3) == 0) r.live[live_pool[k]] = noise[k];
      step(r);
    end
  endtask

  task automatic phase_drain();
    repeat (OUT_LAT + 2) step(blank());
  endtask

  initial begin
    int missing;
    look_t r;
    string classes[2];
    string choices[4];
    int counts[4];
    missing = 0;
    #0;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ (seed * 64'h2545_F491_4F6C_DD1D);
    if (rng_state == 0) rng_state = 64'd1;
    plan_bins();
    foreach (way0[i]) way0[i] = rand_row();
    foreach (way1[i]) way1[i] = rand_row();
    foreach (live_pool[k]) live_pool[k] = rand_below(LIVE_BITS);
    live_last = rand_live();
    r = blank();
    foreach (ring[i]) ring[i] = r;
    last_checked = r;
    rst_n = 1'b0;
    look = 1'b0;
    crc0 = '0;
    crc1 = '0;
    crc_sel = 1'b0;
    window = '0;
    desc = '0;
    desc_valid = 1'b0;
    row0 = '0;
    row1 = '0;
    live = '0;

    // the first edge is taken in reset, so every output is checked from the first clock
    phase_reset(4);
    phase_matrix();
    phase_gaps(200);
    phase_same_row(64);
    phase_random(random_lookups / 2);
    repeat (OUT_LAT - 1) step(directed(int'(rand_below(16)), 4'b1100, PAT_NONE, 0, "in flight"));
    phase_reset(2);
    phase_random(random_lookups - random_lookups / 2);
    phase_drain();

    foreach (cover_bins[name]) begin
      if (!cover_bins[name]) begin
        if (missing < MAX_REPORTED) $display("  bin not hit: %s", name);
        missing++;
      end
    end
    $display("tb: %0d clocks", cyc);
    $display("seed %0d: %0d lookups checked (%0d small groups, %0d large), %0d idle, %0d invalid",
             seed, n_look, n_class["small"], n_class["large"], n_idle, n_invalid);
    $display("choices: %0d primary, %0d backup, %0d fallback, %0d miss", n_choice["primary"],
             n_choice["backup"], n_choice["fallback"], n_choice["miss"]);
    classes = '{"small", "large"};
    choices = '{"primary", "backup", "fallback", "miss"};
    foreach (classes[j]) begin
      foreach (counts[k]) counts[k] = tally_of(choices[k], classes[j]);
      $display("  %s groups: %0d primary, %0d backup, %0d fallback, %0d miss", classes[j],
               counts[0], counts[1], counts[2], counts[3]);
    end
    $display("%0d result checks, %0d row checks, %0d mismatches, %0d of %0d bins hit", checks,
             row_checks, errors, cover_bins.size() - missing, cover_bins.size());
    if (errors != 0 || missing != 0 || checks == 0 || row_checks == 0) begin
      $display("FAIL");
      $error("selector bench failed");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
