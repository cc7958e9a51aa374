module tb;

  import pzl_pkg::*;
  import pzl_phv_pkg::*;
  import pzl_cfg_pkg::*;

  localparam int unsigned OUT_LAT = 2;
  localparam int unsigned RING = 8;
  localparam int unsigned DRAIN_CLOCKS = 16;
  localparam int unsigned DEFAULT_RANDOM_CLOCKS = 20000;
  localparam int unsigned WATCHDOG_CLOCKS = 200000;
  localparam int unsigned MAX_REPORTED = 20;
  localparam int unsigned HOT_PAIRS = 6;
  localparam int unsigned NEVER = 32'h7fff_0000;

  typedef logic [COUNTER_ROW_W-1:0] row_t;
  typedef logic [COUNTER_IDX_W-1:0] counter_idx_t;

  typedef enum logic [2:0] {
    REQ_IDLE,
    REQ_PKT,
    REQ_WRITE,
    REQ_READ,
    REQ_CLEAR
  } req_kind_e;

  typedef struct {
    req_kind_e            kind;
    int unsigned          pair;
    logic [PKT_LEN_W-1:0] bytes;
    row_t                 wdata;
  } req_t;

  typedef struct {
    logic        live;
    req_kind_e   kind;
    row_t        rdata;
    int unsigned cycle;
    int unsigned pair;
  } exp_t;

  // dut
  logic                         clk;
  logic                         rst_n;
  logic                         pkt;
  counter_idx_t                 index;
  logic         [PKT_LEN_W-1:0] bytes;
  logic                         ctrl_write;
  logic                         ctrl_read;
  logic                         ctrl_clear;
  counter_idx_t                 ctrl_row;
  row_t                         ctrl_wdata;
  row_t                         ctrl_rdata;

  pzl_counter u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_pkt       (pkt),
      .i_index     (index),
      .i_bytes     (bytes),
      .i_ctrl_write(ctrl_write),
      .i_ctrl_read (ctrl_read),
      .i_ctrl_clear(ctrl_clear),
      .i_ctrl_row  (ctrl_row),
      .i_ctrl_wdata(ctrl_wdata),
      .o_ctrl_rdata(ctrl_rdata)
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

  // reference state
  row_t model_mem[COUNTER_ROWS];
  exp_t exp_ring[RING];
  int unsigned last_pkt_cyc[COUNTER_ROWS];
  int unsigned last_ctrl_cyc[COUNTER_ROWS];
  req_kind_e last_ctrl_kind[COUNTER_ROWS];
  int unsigned hot[HOT_PAIRS];

  int errors = 0;
  int checks = 0;
  int n_pkt = 0;
  int n_ctrl = 0;
  int n_rows_checked = 0;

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

  // packet count in bits 63:0, byte count in bits 127:64, both modulo 2^64
  function automatic void model_pkt(int unsigned n, logic [PKT_LEN_W-1:0] len);
    logic [63:0] packets = model_mem[n][63:0];
    logic [63:0] byte_sum = model_mem[n][127:64];
    logic [64:0] wide = {1'b0, byte_sum} + 65'(len);
    if (wide[64]) hit("bytes_wrap");
    if (packets == '1) hit("packets_wrap");
    if (len == 0) hit("zero_length");
    if (len == (1 << PKT_LEN_W) - 1) hit("max_length");
    model_mem[n] = {wide[63:0], packets + 64'd1};
  endfunction

  function automatic void cover_distance(req_kind_e k, int unsigned n);
    int unsigned dp = cyc - last_pkt_cyc[n];
    int unsigned dc = cyc - last_ctrl_cyc[n];
    if (k == REQ_PKT) begin
      if (dp >= 1 && dp <= 6) hit($sformatf("pkt_after_pkt_d%0d", dp));
      if (dc >= 1 && dc <= 4) hit($sformatf("pkt_after_%s_d%0d", kind_name(last_ctrl_kind[n]), dc));
      last_pkt_cyc[n] = cyc;
    end else begin
      if (dp >= 1 && dp <= 4) hit($sformatf("%s_after_pkt_d%0d", kind_name(k), dp));
      last_ctrl_cyc[n]  = cyc;
      last_ctrl_kind[n] = k;
    end
  endfunction

  function automatic void plan_bins();
    string kinds[3] = '{"write", "read", "clear"};
    plan("bytes_wrap");
    plan("packets_wrap");
    plan("zero_length");
    plan("max_length");
    for (int d = 1; d <= 6; d++) plan($sformatf("pkt_after_pkt_d%0d", d));
    for (int d = 1; d <= 4; d++) begin
      foreach (kinds[k]) begin
        plan($sformatf("pkt_after_%s_d%0d", kinds[k], d));
        plan($sformatf("%s_after_pkt_d%0d", kinds[k], d));
      end
    end
    for (int p = 1; p <= 5; p++) begin
      for (int k = 1; k < p || (p == 1 && k == 1); k++) begin
        plan($sformatf("alternate_p%0d_k%0d", p, k));
      end
    end
    plan("reset_then_request");
  endfunction

  // outputs of the request two clocks back
  function automatic void check_outputs();
    exp_t e = exp_ring[(cyc+RING-OUT_LAT)%RING];
    if (!e.live) return;
    if (e.kind == REQ_READ || e.kind == REQ_CLEAR) begin
      checks++;
      if (ctrl_rdata !== e.rdata) begin
        mismatch($sformatf(
                 "o_ctrl_rdata %h, expected %h (%s of pair %0d, clock %0d)",
                 ctrl_rdata,
                 e.rdata,
                 kind_name(
                     e.kind
                 ),
                 e.pair,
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
    index = counter_idx_t'(rand64());
    bytes = PKT_LEN_W'(rand64());
    ctrl_row = counter_idx_t'(rand64());
    ctrl_wdata = {rand64(), rand64()};

    e.live = 1'b1;
    e.kind = r.kind;
    e.rdata = '0;
    e.cycle = cyc;
    e.pair = r.pair;

    case (r.kind)
      REQ_PKT: begin
        pkt   = 1'b1;
        index = counter_idx_t'(r.pair);
        bytes = r.bytes;
        cover_distance(r.kind, r.pair);
        model_pkt(r.pair, r.bytes);
        n_pkt++;
      end
      REQ_WRITE: begin
        ctrl_write = 1'b1;
        ctrl_row   = counter_idx_t'(r.pair);
        ctrl_wdata = r.wdata;
        cover_distance(r.kind, r.pair);
        model_mem[r.pair] = r.wdata;
        n_ctrl++;
      end
      REQ_READ, REQ_CLEAR: begin
        ctrl_read  = 1'b1;
        ctrl_clear = r.kind == REQ_CLEAR;
        ctrl_row   = counter_idx_t'(r.pair);
        cover_distance(r.kind, r.pair);
        e.rdata = model_mem[r.pair];
        if (r.kind == REQ_CLEAR) model_mem[r.pair] = '0;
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
    r.pair  = 0;
    r.bytes = '0;
    r.wdata = '0;
    return r;
  endfunction

  function automatic req_t pkt_req(int unsigned n, int unsigned len);
    req_t r = idle_req();
    r.kind  = REQ_PKT;
    r.pair  = n;
    r.bytes = PKT_LEN_W'(len);
    return r;
  endfunction

  function automatic req_t ctrl_req(req_kind_e k, int unsigned n, row_t data);
    req_t r = idle_req();
    r.kind  = k;
    r.pair  = n;
    r.wdata = data;
    return r;
  endfunction

  function automatic int unsigned rand_len();
    case (rand_below(
        10
    ))
      0: return 0;
      1: return (1 << PKT_LEN_W) - 1;
      default: return 64 + rand_below(9000);
    endcase
  endfunction

  // counts near the wrap of either half, or anywhere
  function automatic row_t rand_counts();
    logic [63:0] packets = rand64();
    logic [63:0] byte_sum = rand64();
    if (rand_below(3) == 0) packets = '1 - 64'(rand_below(4));
    if (rand_below(3) == 0) byte_sum = '1 - 64'(rand_below(20000));
    return {byte_sum, packets};
  endfunction

  // phases
  task automatic phase_init();
    for (int unsigned n = 0; n < COUNTER_ROWS; n++) begin
      step(ctrl_req(REQ_WRITE, n, (n % 8 == 0) ? '0 : {rand64(), rand64()}));
    end
  endtask

  // both counts taken across 2^64
  task automatic phase_wrap();
    int unsigned n;
    for (int k = 0; k < 16; k++) begin
      n = hot[k%HOT_PAIRS];
      step(ctrl_req(REQ_WRITE, n, {'1 - 64'(rand_below(3000)), '1 - 64'(k % 3)}));
      repeat (k % 4) step(idle_req());
      for (int i = 0; i < 6; i++) step(pkt_req(n, 1000 + rand_below(6000)));
      step(ctrl_req(REQ_READ, n, '0));
    end
  endtask

  // the same pair every clock
  task automatic phase_same_index();
    int unsigned n;
    for (int run = 0; run < 8; run++) begin
      n = hot[run%HOT_PAIRS];
      if (run % 2 == 0) step(ctrl_req(REQ_WRITE, n, rand_counts()));
      for (int i = 0; i < 40; i++) step(pkt_req(n, rand_len()));
      step(ctrl_req(REQ_READ, n, '0));
    end
  endtask

  // A at i mod p == 0 and B at i mod p == k, other clocks idle or other pairs
  task automatic phase_alternate();
    int unsigned a;
    int unsigned b;
    int unsigned other;
    for (int rep = 0; rep < 3; rep++) begin
      for (int p = 1; p <= 5; p++) begin
        for (int k = 1; k < p || (p == 1 && k == 1); k++) begin
          a = hot[rand_below(HOT_PAIRS)];
          do b = hot[rand_below(HOT_PAIRS)]; while (b == a);
          hit($sformatf("alternate_p%0d_k%0d", p, k));
          for (int i = 0; i < 6 * p + 1; i++) begin
            if (i % p == 0) begin
              step(pkt_req(a, rand_len()));
            end else if (i % p == k) begin
              step(pkt_req(b, rand_len()));
            end else if (rand_below(2) == 0) begin
              step(idle_req());
            end else begin
              do other = rand_below(COUNTER_ROWS); while (other == a || other == b);
              step(pkt_req(other, rand_len()));
            end
          end
          if (p == 1) begin
            for (int i = 0; i < 8; i++) begin
              step(pkt_req(a, rand_len()));
              step(pkt_req(b, rand_len()));
            end
          end
        end
      end
    end
  endtask

  task automatic filler_clocks(int unsigned n, int unsigned avoid);
    int unsigned other;
    for (int unsigned i = 0; i < n; i++) begin
      if (rand_below(2) == 0) begin
        step(idle_req());
      end else begin
        do other = rand_below(COUNTER_ROWS); while (other == avoid);
        step(pkt_req(other, rand_len()));
      end
    end
  endtask

  // writes, reads and read-and-clears between updates of their pair
  task automatic phase_ctrl_between();
    int unsigned n;
    req_kind_e   kinds[3] = '{REQ_WRITE, REQ_READ, REQ_CLEAR};
    for (int rep = 0; rep < 2; rep++) begin
      foreach (kinds[k]) begin
        for (int d1 = 1; d1 <= 4; d1++) begin
          for (int d2 = 1; d2 <= 4; d2++) begin
            n = hot[rand_below(HOT_PAIRS)];
            step(pkt_req(n, rand_len()));
            filler_clocks(d1 - 1, n);
            step(ctrl_req(kinds[k], n, rand_counts()));
            filler_clocks(d2 - 1, n);
            step(pkt_req(n, rand_len()));
            step(pkt_req(n, rand_len()));
            step(ctrl_req(REQ_READ, n, '0));
          end
        end
      end
    end
    // read-and-clear every fourth clock under updates every other clock
    n = hot[0];
    for (int i = 0; i < 64; i++) begin
      if (i % 4 == 3) step(ctrl_req(REQ_CLEAR, n, '0));
      else if (i % 2 == 0) step(pkt_req(n, rand_len()));
      else step(pkt_req(hot[1], rand_len()));
    end
  endtask

  task automatic phase_random(int unsigned clocks);
    int unsigned n;
    int unsigned pick;
    for (int unsigned i = 0; i < clocks; i++) begin
      n = (rand_below(8) == 0) ? rand_below(COUNTER_ROWS) : hot[rand_below(HOT_PAIRS)];
      pick = rand_below(100);
      if (pick < 70) step(pkt_req(n, rand_len()));
      else if (pick < 76) step(ctrl_req(REQ_WRITE, n, rand_counts()));
      else if (pick < 83) step(ctrl_req(REQ_READ, n, '0));
      else if (pick < 87) step(ctrl_req(REQ_CLEAR, n, '0));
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
    step(pkt_req(hot[0], rand_len()));
    step(ctrl_req(REQ_READ, hot[0], '0));
    phase_random(200);
  endtask

  task automatic compare_array();
    row_t dut_row;
    for (int unsigned n = 0; n < COUNTER_ROWS; n++) begin
      dut_row = u_dut.u_ram.g_flop.mem_r[n];
      checks++;
      n_rows_checked++;
      if (dut_row !== model_mem[n]) begin
        mismatch($sformatf("pair %0d holds %h, expected %h", n, dut_row, model_mem[n]));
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
    foreach (last_pkt_cyc[n]) begin
      last_pkt_cyc[n]   = NEVER;
      last_ctrl_cyc[n]  = NEVER;
      last_ctrl_kind[n] = REQ_IDLE;
    end
    for (int i = 0; i < HOT_PAIRS; i++) hot[i] = (i == 0) ? 0 : 1 + rand_below(COUNTER_ROWS - 2);
    hot[HOT_PAIRS-1] = COUNTER_ROWS - 1;

    rst_n = 1'b0;
    pkt = 1'b0;
    index = '0;
    bytes = '0;
    ctrl_write = 1'b0;
    ctrl_read = 1'b0;
    ctrl_clear = 1'b0;
    ctrl_row = '0;
    ctrl_wdata = '0;
    repeat (4) @(negedge clk);

    phase_init();
    phase_wrap();
    phase_same_index();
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
    $display("seed %0d: %0d packets, %0d control slots, %0d checks, %0d rows compared", seed,
             n_pkt, n_ctrl, checks, n_rows_checked);
    $display("%0d mismatches, %0d of %0d bins hit", errors, cover_bins.size() - missing,
             cover_bins.size());
    if (errors != 0 || missing != 0 || checks == 0 || n_rows_checked != COUNTER_ROWS) begin
      $display("FAIL");
      $error("counter bench failed");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
