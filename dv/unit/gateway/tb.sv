module tb;

  import pzl_pkg::*;
  import pzl_phv_pkg::*;
  import pzl_cfg_pkg::*;

  localparam int unsigned OUT_LAT = 3;
  localparam int unsigned RING = 8;
  localparam int unsigned DEFAULT_RANDOM_CLOCKS = 20000;
  localparam int unsigned WATCHDOG_CLOCKS = 100000;
  localparam int unsigned MAX_REPORTED = 20;

  typedef struct {
    logic        live;
    logic        skip;
    logic        gw_bit;
    int unsigned row;
    int unsigned cycle;
  } exp_t;

  // dut
  logic    clk;
  logic    rst_n;
  phv_t    phv;
  gw_cfg_t cfg;
  logic    skip;
  logic    gw_bit;

  pzl_gateway u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_phv  (phv),
      .i_cfg  (cfg),
      .o_skip (skip),
      .o_bit  (gw_bit)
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

  exp_t exp_ring[RING];
  int errors = 0;
  int checks = 0;
  int n_skip = 0;
  int n_run = 0;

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

  // container value zero-extended to 32 bits; selects past the last container read zero
  function automatic logic [31:0] cont_value(phv_t p, cont_idx_t sel);
    if (32'(sel) < H_BASE) return 32'(p.data.b[sel]);
    if (32'(sel) < W_BASE) return 32'(p.data.h[32'(sel)-H_BASE]);
    if (32'(sel) < NUM_CONT) return p.data.w[32'(sel)-W_BASE];
    return '0;
  endfunction

  function automatic logic cont_valid(phv_t p, cont_idx_t sel);
    if (32'(sel) >= NUM_CONT) return 1'b0;
    return p.valid[sel];
  endfunction

  function automatic void put_cont(ref phv_t p, input cont_idx_t sel, input logic [31:0] v);
    if (32'(sel) < H_BASE) p.data.b[sel] = v[7:0];
    else if (32'(sel) < W_BASE) p.data.h[32'(sel)-H_BASE] = v[15:0];
    else if (32'(sel) < NUM_CONT) p.data.w[32'(sel)-W_BASE] = v;
  endfunction

  function automatic string op_name(gw_op_e op);
    case (op)
      GW_EQ:    return "eq";
      GW_NE:    return "ne";
      GW_LT:    return "lt";
      GW_GT:    return "gt";
      GW_VALID: return "valid";
      GW_TRUE:  return "true";
      GW_FALSE: return "false5";
      default:  return "false7";
    endcase
  endfunction

  // one comparison of the gateway
  function automatic logic compare(phv_t p, gw_cmp_t c, int unsigned idx);
    logic [31:0] a = cont_value(p, c.a_sel) & c.mask;
    logic [31:0] b = (c.b_cont ? cont_value(p, c.b_sel) : c.constant) & c.mask;
    logic r;
    case (c.op)
      GW_EQ:    r = a == b;
      GW_NE:    r = a != b;
      GW_LT:    r = a < b;
      GW_GT:    r = a > b;
      GW_VALID: r = cont_valid(p, c.a_sel);
      GW_TRUE:  r = 1'b1;
      default:  r = 1'b0;
    endcase
    hit($sformatf("cmp%0d_%s_%0d", idx, op_name(c.op), r));
    if (c.op inside {GW_EQ, GW_NE, GW_LT, GW_GT}) begin
      hit($sformatf("%s_b_%s", op_name(c.op), choose(c.b_cont, "container", "constant")));
      if (32'(c.a_sel) >= NUM_CONT) hit("a_past_end");
      if (c.b_cont && 32'(c.b_sel) >= NUM_CONT) hit("b_past_end");
      if (c.mask == '0) hit("mask_zero");
      if (c.mask == '1) hit("mask_full");
      if (a == b && cont_value(
              p, c.a_sel
          ) != (c.b_cont ? cont_value(
              p, c.b_sel
          ) : c.constant)) begin
        hit($sformatf("%s_equal_under_mask", op_name(c.op)));
      end
      if (c.b_cont && 32'(c.a_sel) < NUM_CONT && 32'(c.b_sel) < NUM_CONT && cont_bytes(
              c.a_sel
          ) != cont_bytes(
              c.b_sel
          )) begin
        hit("widths_differ");
      end
    end
    if (c.op == GW_VALID) begin
      if (32'(c.a_sel) >= NUM_CONT) hit("valid_past_end");
      else hit($sformatf("valid_of_%0d_byte", cont_bytes(c.a_sel)));
    end
    return r;
  endfunction

  function automatic void plan_bins();
    string ops[8] = '{"eq", "ne", "lt", "gt", "valid", "false5", "true", "false7"};
    for (int c = 0; c < GW_CMPS; c++) begin
      foreach (ops[o]) begin
        if (ops[o] != "true") plan($sformatf("cmp%0d_%s_0", c, ops[o]));
        if (ops[o] != "false5" && ops[o] != "false7") plan($sformatf("cmp%0d_%s_1", c, ops[o]));
      end
    end
    for (int o = 0; o < 4; o++) begin
      plan($sformatf("%s_b_container", ops[o]));
      plan($sformatf("%s_b_constant", ops[o]));
      plan($sformatf("%s_equal_under_mask", ops[o]));
    end
    plan("a_past_end");
    plan("b_past_end");
    plan("mask_zero");
    plan("mask_full");
    plan("widths_differ");
    plan("valid_past_end");
    plan("valid_of_1_byte");
    plan("valid_of_2_byte");
    plan("valid_of_4_byte");
    for (int r = 0; r < GW_ROWS; r++) begin
      for (int o = 0; o < 4; o++) plan($sformatf("row%0d_outcome%0d", r, o));
    end
    plan("disabled");
    plan("reset_then_request");
  endfunction

  function automatic void check_outputs();
    exp_t e = exp_ring[(cyc+RING-OUT_LAT)%RING];
    if (!e.live) return;
    checks++;
    if (skip !== e.skip) begin
      mismatch($sformatf("o_skip %b, expected %b (clock %0d, row %0d)", skip, e.skip, e.cycle, e.row
               ));
    end else if (!e.skip && gw_bit !== e.gw_bit) begin
      mismatch($sformatf(
               "o_bit %b, expected %b (clock %0d, row %0d)", gw_bit, e.gw_bit, e.cycle, e.row));
    end
  endfunction

  // one clock: check, then drive and model this clock's packet
  task automatic step(input phv_t p, input gw_cfg_t c);
    exp_t e;
    logic [1:0] outcome;
    @(negedge clk);
    check_outputs();
    rst_n = 1'b1;
    phv = p;
    cfg = c;
    e.live = 1'b1;
    e.cycle = cyc;
    e.row = 0;
    for (int k = 0; k < GW_CMPS; k++) e.row |= int'(compare(p, c.cmp[k], k)) << k;
    outcome = c.table_bits[e.row];
    if (!c.enable) begin
      hit("disabled");
      e.skip   = 1'b0;
      e.gw_bit = 1'b0;
    end else begin
      hit($sformatf("row%0d_outcome%0d", e.row, outcome));
      e.skip   = outcome[1];
      e.gw_bit = outcome == GW_RUN_1;
    end
    if (e.skip) n_skip++;
    else n_run++;
    exp_ring[cyc%RING] = e;
    cyc++;
  endtask

  function automatic phv_t rand_phv();
    logic [$bits(phv_t)-1:0] bits;
    for (int i = 0; i < $bits(phv_t); i += 64) bits = (bits << 64) | $bits(phv_t)'(rand64());
    return phv_t'(bits);
  endfunction

  function automatic cont_idx_t rand_sel();
    if (rand_below(10) == 0) return cont_idx_t'(NUM_CONT + rand_below(256 - NUM_CONT));
    return cont_idx_t'(rand_below(NUM_CONT));
  endfunction

  function automatic logic [31:0] rand_mask();
    case (rand_below(
        6
    ))
      0: return '0;
      1: return '1;
      2: return 32'(rand64()) & 32'(rand64());
      default: return 32'(rand64());
    endcase
  endfunction

  // a configuration and a packet whose fields meet on some comparisons
  task automatic make_case(output phv_t p, output gw_cfg_t c);
    logic [31:0] a;
    logic [31:0] delta;
    p = rand_phv();
    c = gw_cfg_t'({rand64(), rand64(), rand64(), rand64(), rand64(), rand64()});
    c.enable = rand_below(16) != 0;
    for (int k = 0; k < GW_CMPS; k++) begin
      c.cmp[k].a_sel = rand_sel();
      c.cmp[k].b_sel = rand_sel();
      c.cmp[k].op = gw_op_e'(rand_below(8));
      c.cmp[k].mask = rand_mask();
      a = cont_value(p, c.cmp[k].a_sel);
      case (rand_below(
          6
      ))
        0: delta = '0;
        1: delta = 32'd1;
        2: delta = '1;
        3: delta = 32'(rand64()) & ~c.cmp[k].mask;
        default: delta = 32'(rand64());
      endcase
      // B close to A, in the container or the constant
      if (c.cmp[k].b_cont) begin
        if (rand_below(2) == 0 && 32'(c.cmp[k].b_sel) < NUM_CONT)
          put_cont(p, c.cmp[k].b_sel, a + delta);
        else if (rand_below(4) == 0) c.cmp[k].b_sel = c.cmp[k].a_sel;
      end else begin
        c.cmp[k].constant = a + delta;
      end
    end
  endtask

  // each row of the table with each outcome: the comparisons forced by TRUE and FALSE ops
  task automatic phase_rows();
    phv_t p;
    gw_cfg_t c;
    for (int r = 0; r < GW_ROWS; r++) begin
      for (int o = 0; o < 4; o++) begin
        make_case(p, c);
        c.enable = 1'b1;
        for (int k = 0; k < GW_CMPS; k++)
        c.cmp[k].op = r[k] ? GW_TRUE : ((k % 2) ? GW_FALSE : gw_op_e'(7));
        c.table_bits[r] = 2'(o);
        step(p, c);
      end
    end
  endtask

  task automatic phase_random(int unsigned clocks);
    phv_t p;
    gw_cfg_t c;
    for (int unsigned i = 0; i < clocks; i++) begin
      make_case(p, c);
      step(p, c);
    end
  endtask

  task automatic phase_reset();
    repeat (4) begin
      @(negedge clk);
      rst_n = 1'b0;
      exp_ring[cyc%RING].live = 1'b0;
      cyc++;
    end
    hit("reset_then_request");
    phase_random(50);
  endtask

  initial begin
    int missing;
    missing = 0;
    #0;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ (seed * 64'h2545_F491_4F6C_DD1D);
    if (rng_state == 0) rng_state = 64'd1;
    plan_bins();
    foreach (exp_ring[i]) exp_ring[i].live = 1'b0;
    rst_n = 1'b0;
    phv   = '0;
    cfg   = '0;
    repeat (4) @(negedge clk);

    phase_rows();
    phase_random(random_clocks);
    phase_reset();
    repeat (OUT_LAT + 2) begin
      @(negedge clk);
      check_outputs();
      exp_ring[cyc%RING].live = 1'b0;
      cyc++;
    end

    foreach (cover_bins[name]) begin
      if (!cover_bins[name]) begin
        if (missing < MAX_REPORTED) $display("  bin not hit: %s", name);
        missing++;
      end
    end
    $display("seed %0d: %0d packets (%0d run, %0d skipped), %0d checks", seed, n_run + n_skip,
             n_run, n_skip, checks);
    $display("%0d mismatches, %0d of %0d bins hit", errors, cover_bins.size() - missing,
             cover_bins.size());
    if (errors != 0 || missing != 0 || checks == 0) begin
      $display("FAIL");
      $error("gateway bench failed");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
