localparam int unsigned SALU_OPERANDS = 8;
localparam int unsigned SALU_OPERAND_LIST[SALU_OPERANDS] = '{
    B_BASE + 0,
    H_BASE + 9,
    W_BASE + 2,
    W_BASE + 3,
    H_BASE + 92,
    W_BASE + 63,
    H_BASE + 10,
    H_BASE + 93
};

// reset, the parse graph and the deparser of the stateful programs
task automatic stateful_start(input int unsigned gap_pct = 0);
  /*verilator no_inline_task*/
  start(512, 100, 16, gap_pct, 100);
  u_prog.load_parser();
  u_sprog.load_deparser();
endtask

// the ingress on once the flipped configuration and the row writes are in
task automatic stateful_enable(input int unsigned first_table = 0);
  /*verilator no_inline_task*/
  tb.u_drv.wait_cmd_idle();
  tb.u_drv.wait_idle();
  tb.u_drv.set_ctrl(1'b1, 1'b0, 4'(first_table));
  expect_that(tb.u_sb.model.program_latency() == LATENCY_SHALLOW, $sformatf(
              "model latency %0d, %0d specified", tb.u_sb.model.program_latency(), LATENCY_SHALLOW
              ));
  tb.u_sb.new_program(LATENCY_SHALLOW);
endtask

// every array row against the model, then the touched rows through the control port
task automatic stateful_finish(input longint min_packets, input int unsigned first_table = 0);
  /*verilator no_inline_task*/
  int unsigned reads;
  drain();
  tb.u_drv.set_ctrl(1'b0, 1'b0, 4'(first_table));
  tb.u_drv.wait_cmd_idle();
  tb.u_drv.wait_idle();
  u_sprog.compare_arrays();
  expect_that(u_sprog.compare_rows == u_sprog.all_rows(), $sformatf(
              "%0d stateful rows compared", u_sprog.compare_rows));
  expect_that(u_sprog.compare_bad == 0, $sformatf(
              "%0d stateful rows differ from the model", u_sprog.compare_bad));
  expect_that(u_sprog.compare_nonzero > 0, "no stateful row holds state");
  expect_that(u_sprog.active_changed > 0, "packets changed no row that the test had written");
  expect_that(u_sprog.idle_bad == 0, $sformatf(
              "%0d rows of stages that never ran changed", u_sprog.idle_bad));
  u_sprog.read_touched(reads);
  expect_that(reads > 0, "the model marks no row as touched");
  check_counters();
  finish(min_packets);
endtask

// 20,000 back-to-back packets, all 24 SALUs on one index each, adding and comparing
task automatic test_salu_throughput();
  /*verilator no_inline_task*/
  int unsigned packets = 20000;
  int unsigned index           [NUM_STAGES];
  longint      out_span;
  longint      out_gaps;
  longint      clocks;
  stateful_start();
  for (int k = 0; k < NUM_STAGES; k++) begin
    int unsigned next;
    next = (k == NUM_STAGES - 1) ? TABLE_END : k + 1;
    index[k] = $urandom_range(RES_IDX_MAX, 0);
    u_sprog.stage_table(k, MATCH_KEYLESS, next, next, k + 1, index[k]);
    for (int s = 0; s < NUM_SALU; s++) begin
      int unsigned operand;
      // SALU 1 of odd stages adds the SALU 1 output of the stage before
      operand = (s == 1 && k % 2 == 1) ? u_sprog.salu_out(k - 1, 1) :
          SALU_OPERAND_LIST[(2*k+s)%SALU_OPERANDS];
      u_sprog.salu_write(k, s, (k + s) % SALU_INSTRS, u_sprog.add_compare(
                         2 * k + s, operand, u_sprog.salu_out(k, s)));
    end
    u_sprog.map_action(k, k + 1, u_sprog.map_entry(1'b1, k % 4, 1'b1, (k + 1) % 4));
    u_sprog.flag_action(k, k + 1);
  end
  tb.u_drv.flip(12'hFFF);

  // starting values in the rows the traffic updates
  for (int k = 0; k < NUM_STAGES; k++) begin
    for (int s = 0; s < NUM_SALU; s++) begin
      salu_instr_t instr;
      instr = u_sprog.add_compare(2 * k + s, 0, 0);
      u_sprog.row_write(k, s ? TBL_SALU1 : TBL_SALU0, u_sprog.unit_row(
                        index[k], instr.ctrl.width, instr.ctrl.paired), u_sprog.random_row());
    end
  end
  stateful_enable();

  u_sprog.measure_begin(packets);
  tb.u_tm.clear_stats();
  tb.u_tm.count_gaps = 1'b1;
  for (int i = 0; i < packets; i++) send(u_sprog.udp(16'($urandom)));
  drain();
  tb.u_tm.count_gaps = 1'b0;

  clocks = u_sprog.measure_last - u_sprog.measure_first + 1;
  out_span = tb.u_tm.last_out - tb.u_tm.first_out + 1;
  out_gaps = out_span - tb.u_tm.out_count;
  $display(
      "test: salu_throughput packets %0d clocks %0d stalls %0d bubbles %0d, TM outputs %0d over %0d clocks, %0d bubbles, latency %0d..%0d",
      u_sprog.measure_accepts, clocks, u_sprog.measure_stalls, u_sprog.measure_bubbles,
      tb.u_tm.out_count, out_span, out_gaps, tb.u_sb.lat_min, tb.u_sb.lat_max);
  expect_that(u_sprog.measure_accepts == packets, $sformatf(
              "%0d headers accepted, %0d sent", u_sprog.measure_accepts, packets));
  expect_that(u_sprog.measure_stalls == 0, $sformatf(
              "%0d stalls on the header port", u_sprog.measure_stalls));
  expect_that(u_sprog.measure_bubbles == 0 && clocks == packets, $sformatf(
              "%0d bubbles on the header port", u_sprog.measure_bubbles));
  expect_that(tb.u_tm.out_count == packets && out_gaps == 0, $sformatf(
              "%0d TM outputs with %0d bubbles", tb.u_tm.out_count, out_gaps));
  expect_that(tb.u_sb.lat_min == tb.u_sb.lat_max, "latency not constant");

  // every SALU moved its cell away from the starting value
  for (int k = 0; k < NUM_STAGES; k++) begin
    for (int s = 0; s < NUM_SALU; s++) begin
      salu_instr_t instr;
      int unsigned row;
      instr = u_sprog.add_compare(2 * k + s, 0, 0);
      row   = u_sprog.unit_row(index[k], instr.ctrl.width, instr.ctrl.paired);
      expect_that(tb.u_sb.model.salu_row(k, s, row) != u_sprog.written[k][s][row], $sformatf(
                  "stage %0d SALU %0d row %0d never changed", k, s, row));
    end
  end
  stateful_finish(packets);
endtask

// alternating index pairs at distances 1 to 4, through six stages of mixed cell shapes
localparam int unsigned DIST_STAGES = 6;
localparam int unsigned DIST_KEYS = 8;
localparam bit [15:0] DIST_KEY_BASE = 16'h5000;

task automatic dist_packet(input int key);
  /*verilator no_inline_task*/
  if (key >= 0) send(u_sprog.udp(DIST_KEY_BASE + 16'(key)));
  else if ($urandom_range(1, 0)) send(u_sprog.udp(16'h7000 + 16'($urandom_range(4095, 0))));
  else send(u_sprog.udp(DIST_KEY_BASE + 16'd6));
endtask

task automatic test_salu_distances();
  /*verilator no_inline_task*/
  cell_width_e widths[DIST_STAGES][SALU_INSTRS] = '{
      '{CELL_8, CELL_8, CELL_16, CELL_32},
      '{CELL_16, CELL_16, CELL_8, CELL_64},
      '{CELL_32, CELL_32, CELL_16, CELL_8},
      '{CELL_64, CELL_64, CELL_32, CELL_16},
      '{CELL_8, CELL_16, CELL_32, CELL_64},
      '{CELL_64, CELL_8, CELL_32, CELL_16}
  };
  bit paired[DIST_STAGES][SALU_INSTRS] = '{
      '{1'b0, 1'b1, 1'b0, 1'b0},
      '{1'b0, 1'b1, 1'b0, 1'b0},
      '{1'b0, 1'b1, 1'b1, 1'b1},
      '{1'b0, 1'b1, 1'b0, 1'b0},
      '{1'b0, 1'b0, 1'b0, 1'b1},
      '{1'b1, 1'b0, 1'b1, 1'b1}
  };
  // unit offset of each key inside its row
  int unsigned jump[DIST_KEYS] = '{0, 1, 0, 0, 2, 1, 3, 0};
  int pairs[11][2] = '{
      '{0, 1},
      '{0, 2},
      '{0, 3},
      '{0, 4},
      '{1, 5},
      '{0, 6},
      '{2, 3},
      '{0, 7},
      '{4, 5},
      '{3, 3},
      '{0, 0}
  };
  int unsigned index[DIST_STAGES][DIST_KEYS];

  stateful_start();
  for (int k = 0; k < DIST_STAGES; k++) begin
    int unsigned next;
    int unsigned row;
    next = (k == DIST_STAGES - 1) ? TABLE_END : k + 1;
    u_sprog.stage_table(k, MATCH_EXACT, next, next, 0, $urandom_range(RES_IDX_MAX, 0));
    u_sprog.sport_key(k);
    for (int i = 0; i < SALU_INSTRS; i++) begin
      u_sprog.salu_write(k, 0, i, u_sprog.random_salu(
                         widths[k][i], paired[k][i], u_sprog.salu_out(k, 0)));
      u_sprog.salu_write(k, 1, i, u_sprog.random_salu(
                         widths[k][(i+2)%4], paired[k][(i+2)%4], u_sprog.salu_out(k, 1)));
    end
    for (int i = 0; i < 7; i++) begin
      u_sprog.map_action(k, i + 1, u_sprog.map_entry(1'b1, i % 4, i != 6, (i + 1) % 4));
      u_sprog.flag_action(k, i + 1);
    end

    // units of SALU 0 in row R, or R + 1 for key 6; key 7 aliases key 0 in 128-bit units
    row = $urandom_range(1022, 0);
    for (int i = 0; i < 7; i++) begin
      int unsigned bits;
      bits = u_sprog.unit_bits(widths[k][i%4], paired[k][i%4]);
      index[k][i] = ((row + ((i == 6) ? 1 : 0)) * SALU_ROW_W) / bits + jump[i];
    end
    index[k][7] = (index[k][0] + SALU_ROWS) % (RES_IDX_MAX + 1);
  end
  tb.u_drv.flip(12'hFFF);

  for (int k = 0; k < DIST_STAGES; k++) begin
    for (int i = 0; i < DIST_KEYS; i++) begin
      int unsigned action;
      action = (i == 7) ? 1 : i + 1;
      u_sprog.sport_entry(k, DIST_KEY_BASE + 16'(i), action, index[k][i]);
      u_sprog.row_write(k, TBL_SALU0, u_sprog.unit_row(
                        index[k][i], widths[k][(action-1)%4], paired[k][(action-1)%4]),
                        u_sprog.random_row());
      u_sprog.row_write(k, TBL_SALU1, u_sprog.unit_row(
                        index[k][i], widths[k][(action+2)%4], paired[k][(action+2)%4]),
                        u_sprog.random_row());
    end
  end
  stateful_enable();

  // A B A B, A x B A x B, A x x B A x x B, A x x x B, back to back
  u_sprog.measure_begin(2600);
  for (int p = 0; p < 11; p++) begin
    for (int d = 1; d <= 4; d++) begin
      repeat (5) begin
        dist_packet(pairs[p][0]);
        repeat (d - 1) dist_packet(-1);
        dist_packet(pairs[p][1]);
        repeat (d - 1) dist_packet(-1);
      end
    end
  end

  // random keys and misses, back to back, then with gaps
  repeat (1500) dist_packet($urandom_range(8, 0) == 8 ? -1 : int'($urandom_range(7, 0)));
  tb.u_src.wait_empty();
  $display("test: %0d back-to-back packets, %0d stalls, %0d bubbles", u_sprog.measure_accepts,
           u_sprog.measure_stalls, u_sprog.measure_bubbles);
  expect_that(u_sprog.measure_bubbles == 0, "the pattern packets did not enter back to back");
  tb.u_src.gap_pct = 40;
  repeat (600) dist_packet($urandom_range(8, 0) == 8 ? -1 : int'($urandom_range(7, 0)));
  stateful_finish(3100);
endtask

// control writes, reads and read-and-clears of rows that packets update every clock
localparam int unsigned RACE_STAGES = 3;

task automatic test_salu_ctrl_race();
  /*verilator no_inline_task*/
  int unsigned used[RACE_STAGES] = '{2, 6, 10};
  cell_width_e widths[RACE_STAGES][NUM_SALU] = '{
      '{CELL_64, CELL_8},
      '{CELL_32, CELL_16},
      '{CELL_8, CELL_64}
  };
  bit paired[RACE_STAGES][NUM_SALU] = '{'{1'b1, 1'b0}, '{1'b0, 1'b1}, '{1'b1, 1'b0}};
  int unsigned spacing[9] = '{0, 1, 2, 3, 5, 8, 13, 40, 150};
  int unsigned index[RACE_STAGES];
  int unsigned hot[RACE_STAGES][NUM_SALU];
  int unsigned ops = 80;
  int unsigned raced = 0;
  int unsigned kinds[4] = '{0, 0, 0, 0};
  bit done = 1'b0;
  salu_ctrl_t adder;
  logic [CTRL_DATA_BITS-1:0] data;

  stateful_start();
  for (int u = 0; u < RACE_STAGES; u++) begin
    int unsigned k;
    int unsigned next;
    k = used[u];
    next = (u == RACE_STAGES - 1) ? TABLE_END : used[u+1];
    index[u] = $urandom_range(RES_IDX_MAX, 0);
    u_sprog.stage_table(k, MATCH_KEYLESS, next, next, 1, index[u]);
    // SALU 0 adds on every packet, SALU 1 runs a random instruction
    adder = u_sprog.salu_ctrl(
        widths[u][0],
        paired[u][0],
        SCMP_LT,
        1'b0,
        1'b1,
        SCMP_TRUE,
        1'b0,
        1'b0,
        SUPD_ADD,
        1'b1,
        4'hF,
        SUPD_ADD,
        1'b0,
        4'hF,
        SOUT_OLD_LO
    );
    u_sprog.salu_write(k, 0, 0, u_sprog.salu_instr(
                       adder, 32'h0, 32'h1, SALU_OPERAND_LIST[u], u_sprog.salu_out(k, 0)));
    u_sprog.salu_write(k, 1, 0, u_sprog.random_salu(
                       widths[u][1], paired[u][1], u_sprog.salu_out(k, 1)));
    u_sprog.map_action(k, 1, u_sprog.map_entry(1'b1, 0, 1'b1, 0));
    u_sprog.flag_action(k, 1);
    for (int s = 0; s < NUM_SALU; s++) begin
      hot[u][s] = u_sprog.unit_row(index[u], widths[u][s], paired[u][s]);
    end
  end
  tb.u_drv.flip(12'hFFF);
  stateful_enable(used[0]);

  fork
    begin
      while (!done) begin
        if (tb.u_src.send_q.size() < 32) send(u_sprog.udp(16'($urandom)));
        @(posedge tb.clk);
      end
    end
    begin
      repeat (200) @(posedge tb.clk);
      for (int op = 0; op < ops; op++) begin
        int unsigned u;
        int unsigned s;
        int unsigned row;
        int unsigned kind;
        int unsigned accepted_before;
        table_e      tbl;
        u    = $urandom_range(RACE_STAGES - 1, 0);
        s    = $urandom_range(1, 0);
        tbl  = s ? TBL_SALU1 : TBL_SALU0;
        row  = ($urandom_range(99, 0) < 75) ? hot[u][s] : (hot[u][s] + 1) % SALU_ROWS;
        kind = $urandom_range(3, 0);
        kinds[kind]++;
        // a quarter of the operations meet packets spread out by gaps
        tb.u_src.gap_pct = (op % 40 >= 30) ? 50 : 0;
        accepted_before  = tb.u_src.accepted;
        case (kind)
          0: u_sprog.row_write(used[u], tbl, row, u_sprog.random_row());
          1: tb.u_drv.table_read(used[u], tbl, 16'(row), 4, 1'b0, data);
          2: tb.u_drv.table_read(used[u], tbl, 16'(row), 4, 1'b1, data);
          default: begin
            // a write, and right behind it a read or a read-and-clear of the same row
            u_sprog.row_write(used[u], tbl, row, u_sprog.random_row());
            tb.u_drv.table_read(used[u], tbl, 16'(row), 4, 1'($urandom_range(1, 0)), data);
          end
        endcase
        if (tb.u_src.accepted > accepted_before) raced++;
        repeat (spacing[$urandom_range(8, 0)]) @(posedge tb.clk);
      end
      done = 1'b1;
    end
  join
  $display(
      "test: %0d control operations (%0d writes, %0d reads, %0d read-and-clears, %0d pairs), %0d with packets accepted meanwhile",
      ops, kinds[0], kinds[1], kinds[2], kinds[3], raced);
  expect_that(raced * 10 >= ops * 9, $sformatf(
              "only %0d of %0d control operations met traffic", raced, ops));
  stateful_finish(1000, used[0]);
endtask

// counters and meters under full traffic, with read-and-clear of a counter in between
localparam bit [15:0] METER_KEY_BASE = 16'h3000;
localparam int unsigned METER_KEYS = 6;

task automatic meter_packet(ref longint pkts, ref longint bytes);
  /*verilator no_inline_task*/
  hdr_in_t h;
  int unsigned key;
  key = $urandom_range(METER_KEYS, 0);
  h = u_sprog.udp((key == METER_KEYS) ? 16'h7777 : METER_KEY_BASE + 16'(key), 0,
                  $urandom_range(20, 1));
  // a stamp slightly behind the meter time now and then
  if ($urandom_range(99, 0) < 5) h.timestamp -= 48'($urandom_range(60, 1));
  pkts++;
  bytes += h.pkt_len;
  send(h);
endtask

task automatic test_counters_meters();
  /*verilator no_inline_task*/
  int unsigned pair0;
  int unsigned key_res[METER_KEYS];
  longint sent_pkts = 0;
  longint sent_bytes = 0;
  longint cleared_pkts = 0;
  longint cleared_bytes = 0;
  int unsigned clears = 0;
  logic [CTRL_DATA_BITS-1:0] data;
  meter_row_t profile;
  vliw_slot_t slots[NUM_CONT];

  // meter time wraps during the test
  u_sprog.now = 48'hFFFF_FFFF_0000 - 48'd20000;
  stateful_start();
  pair0 = $urandom_range(RES_IDX_MAX, 0);

  // stage 0: counter and color-blind meter on one pair and one meter
  u_sprog.stage_table(0, MATCH_KEYLESS, 1, 1, 1, pair0);
  u_sprog.map_action(0, 1, u_sprog.map_entry(1'b0, 0, 1'b0, 0, 1'b1, 1'b1));

  // stage 1: a counter and a meter per key; keys 4 and 5 alias keys 0 and 1
  u_sprog.stage_table(1, MATCH_EXACT, 2, 2, 2, $urandom_range(RES_IDX_MAX, 0));
  u_sprog.sport_key(1);
  u_sprog.map_action(1, 1, u_sprog.map_entry(1'b0, 0, 1'b0, 0, 1'b1, 1'b1));
  u_sprog.map_action(1, 2, u_sprog.map_entry(1'b0, 0, 1'b0, 0, 1'b1, 1'b0));
  foreach (slots[i]) slots[i] = '0;
  slots[u_sprog.copy_cont(0)] = vslot(VOP_COPY, BSRC_ZERO, 0, 7'(C_COLOR - B_BASE));
  tb.u_drv.instr_write(1, 1, slots);
  tb.u_drv.instr_write(1, 2, slots);
  for (int i = 0; i < 4; i++) key_res[i] = $urandom_range(RES_IDX_MAX, 0);
  key_res[4] = (key_res[0] + COUNTER_ROWS) % (RES_IDX_MAX + 1);
  key_res[5] = (key_res[1] + METER_ROWS) % (RES_IDX_MAX + 1);

  // stage 2: the TTL becomes the pre-color of stage 3
  u_sprog.stage_table(2, MATCH_KEYLESS, 3, 3, 3, $urandom_range(RES_IDX_MAX, 0));
  u_sprog.map_action(2, 3, u_sprog.map_entry(1'b0, 0, 1'b0, 0, 1'b1, 1'b0));
  foreach (slots[i]) slots[i] = '0;
  slots[u_sprog.copy_cont(1)] = vslot(VOP_COPY, BSRC_ZERO, 0, 7'(C_COLOR - B_BASE));
  slots[C_COLOR] = vslot(VOP_COPY, BSRC_ZERO, 0, 7'd0);
  tb.u_drv.instr_write(2, 3, slots);

  // stages 3 to 5: color-aware meters, each seeing the color before it
  for (int k = 3; k <= 5; k++) begin
    u_sprog.stage_table(k, MATCH_KEYLESS, (k == 5) ? TABLE_END : k + 1,
                        (k == 5) ? TABLE_END : k + 1, 4, $urandom_range(RES_IDX_MAX, 0));
    u_sprog.map_action(k, 4, u_sprog.map_entry(1'b0, 0, 1'b0, 0, k != 4, 1'b1));
    foreach (slots[i]) slots[i] = '0;
    slots[u_sprog.copy_cont(k-1)] = vslot(VOP_COPY, BSRC_ZERO, 0, 7'(C_COLOR - B_BASE));
    tb.u_drv.instr_write(k, 4, slots);
  end
  tb.u_drv.flip(12'hFFF);
  for (int i = 0; i < METER_KEYS; i++) begin
    u_sprog.sport_entry(1, METER_KEY_BASE + 16'(i), 1, key_res[i]);
  end

  // profiles
  u_sprog.row_write(0, TBL_METER, pair0 % METER_ROWS, u_sprog.meter_profile(
                    10, 2560, 10, 3840, 3000, 6000, 1'b0));
  u_sprog.row_write(1, TBL_METER, key_res[0] % METER_ROWS, u_sprog.meter_profile(
                    10, 1280, 10, 3200, 2000, 2500, 1'b0));
  u_sprog.row_write(1, TBL_METER, key_res[1] % METER_ROWS, u_sprog.meter_profile(
                    0, 4095, 15, 4095, 1500, 24'hFF_FFFF, 1'b0));
  u_sprog.row_write(1, TBL_METER, key_res[2] % METER_ROWS, u_sprog.meter_profile(
                    3, 100, 3, 200, 0, 0, 1'b0));
  u_sprog.row_write(1, TBL_METER, key_res[3] % METER_ROWS, u_sprog.meter_profile(
                    15, 4095, 15, 4095, 24'hFF_FFFF, 24'hFF_FFFF, 1'b1));
  u_sprog.row_write(1, TBL_METER, key_res[5] % METER_ROWS, u_sprog.meter_profile(
                    8, 3000, 9, 3000, 800, 1600, 1'b0));
  u_sprog.row_write(3, TBL_METER, u_sprog.stage_res(3) % METER_ROWS, u_sprog.meter_profile(
                    10, 1920, 11, 2560, 4000, 9000, 1'b1));
  u_sprog.row_write(4, TBL_METER, u_sprog.stage_res(4) % METER_ROWS, u_sprog.meter_profile(
                    9, 2048, 11, 2048, 1600, 5000, 1'b1));
  u_sprog.row_write(5, TBL_METER, u_sprog.stage_res(5) % METER_ROWS, u_sprog.meter_profile(
                    10, 1280, 10, 2560, 2000, 3000, 1'b1));

  // counters near their wrap
  u_sprog.row_write(2, TBL_COUNTER, u_sprog.stage_res(2) % COUNTER_ROWS, {
                    64'hFFFF_FFFF_FFFF_0000, 64'hFFFF_FFFF_FFFF_FFF0});
  u_sprog.row_write(3, TBL_COUNTER, u_sprog.stage_res(3) % COUNTER_ROWS, {
                    64'hFFFF_FFFF_FFFF_FFFF, 64'h0});
  stateful_enable();
  for (int k = 0; k < NUM_STAGES; k++) u_sprog.meter_stage[k] = k == 0 || (k >= 3 && k <= 5);
  u_sprog.color_begin();

  fork
    begin
      repeat (2500) meter_packet(sent_pkts, sent_bytes);
      // an idle gap longer than the elapsed-time limit, then one just at it
      u_sprog.now += 48'h200_0000;
      repeat (1200) meter_packet(sent_pkts, sent_bytes);
      u_sprog.now += 48'(METER_ELAPSED_MAX);
      repeat (1300) meter_packet(sent_pkts, sent_bytes);
    end
    begin
      repeat (100) @(posedge tb.clk);
      while (tb.u_src.send_q.size() > 100) begin
        int unsigned pick;
        pick = $urandom_range(9, 0);
        if (pick < 6) begin
          tb.u_drv.table_read(0, TBL_COUNTER, 16'(pair0 % COUNTER_ROWS), 4, 1'b1, data);
          cleared_pkts += longint'(data[63:0]);
          cleared_bytes += longint'(data[127:64]);
          clears++;
        end else if (pick == 6) begin
          // a new profile for stage 3, with its last update in the future now and then
          profile = u_sprog.meter_profile(
              $urandom_range(
                  12, 6
              ),
              $urandom_range(
                  4095, 1
              ),
              $urandom_range(
                  12, 8
              ),
              $urandom_range(
                  4095, 1
              ),
              $urandom_range(
                  9000, 0
              ),
              $urandom_range(
                  20000, 0
              ),
              1'b1
          );
          if ($urandom_range(1, 0)) profile.last = u_sprog.now + 48'($urandom_range(2000, 1));
          u_sprog.row_write(3, TBL_METER, u_sprog.stage_res(3) % METER_ROWS, profile);
        end else if (pick == 7) begin
          tb.u_drv.table_read(5, TBL_METER, 16'(u_sprog.stage_res(5) % METER_ROWS), 8, 1'b0,
                              data);
        end else if (pick == 8) begin
          u_sprog.row_write(2, TBL_COUNTER, u_sprog.stage_res(2) % COUNTER_ROWS, {
                            64'($urandom), 64'($urandom)});
        end else begin
          tb.u_drv.table_read(1, TBL_COUNTER, 16'(key_res[$urandom_range(3, 0)] % COUNTER_ROWS),
                              4, 1'b0, data);
        end
        repeat ($urandom_range(60, 0)) @(posedge tb.clk);
      end
    end
  join
  drain();

  // what the clears returned and what is left add up to every packet once
  tb.u_drv.table_read(0, TBL_COUNTER, 16'(pair0 % COUNTER_ROWS), 4, 1'b0, data);
  $display(
      "test: %0d read-and-clears returned %0d packets %0d bytes, %0d and %0d left, %0d and %0d sent",
      clears, cleared_pkts, cleared_bytes, data[63:0], data[127:64], sent_pkts, sent_bytes);
  expect_that(clears >= 5, $sformatf("only %0d read-and-clears under traffic", clears));
  expect_that(cleared_pkts + longint'(data[63:0]) == sent_pkts, $sformatf(
              "counted %0d packets, %0d sent", cleared_pkts + longint'(data[63:0]), sent_pkts));
  expect_that(cleared_bytes + longint'(data[127:64]) == sent_bytes, $sformatf(
              "counted %0d bytes, %0d sent", cleared_bytes + longint'(data[127:64]), sent_bytes));
  expect_that(tb.u_sb.model.counter_row(0, pair0 % COUNTER_ROWS) == data[127:0],
              "model and final read of the cleared pair differ");

  // the stimulus reached every color in every meter stage
  u_sprog.color_watch = 1'b0;
  for (int k = 0; k < NUM_STAGES; k++) begin
    if (u_sprog.meter_stage[k]) begin
      $display(
          "test: stage %0d colors green %0d yellow %0d red %0d, %0d changed from the stage before",
          k, u_sprog.colors[k][0], u_sprog.colors[k][1], u_sprog.colors[k][2],
          u_sprog.recolored[k]);
      expect_that(
          u_sprog.colors[k][0] > 0 && u_sprog.colors[k][1] > 0 && u_sprog.colors[k][2] > 0,
          $sformatf("stage %0d meter did not give every color", k));
    end
  end
  for (int k = 4; k <= 5; k++) begin
    expect_that(u_sprog.recolored[k] > 0, $sformatf(
                "stage %0d meter never changed the color it was given", k));
  end
  stateful_finish(5000);
endtask

// stages that do not run leave every cell unchanged
task automatic test_stateful_idle();
  /*verilator no_inline_task*/
  int unsigned res[NUM_STAGES];
  // SALU and instruction of the units the actions use
  int unsigned used[3][2] = '{'{0, 1}, '{1, 2}, '{0, 3}};
  action_map_t all;
  stateful_start(10);
  all = u_sprog.map_entry(1'b1, 1, 1'b1, 2, 1'b1, 1'b1);

  // every stage holds a full stateful program, and only stages 1, 3 and 5 run:
  // 0 lies before the first table, 2 is jumped over, 4 is skipped by its gateway,
  // 5 goes on to disabled stage 7 or ends with a next table below its own
  for (int k = 0; k < NUM_STAGES; k++) begin
    int unsigned next;
    res[k] = $urandom_range(RES_IDX_MAX, 0);
    next   = (k == NUM_STAGES - 1) ? TABLE_END : k + 1;
    case (k)
      1: u_sprog.stage_table(k, MATCH_KEYLESS, 3, 3, 1, res[k]);
      3: begin
        u_sprog.stage_table(k, MATCH_EXACT, 4, 4, 2, res[k]);
        u_sprog.sport_key(k);
      end
      5: begin
        u_sprog.stage_table(k, MATCH_EXACT, 7, 2, 1, res[k]);
        u_sprog.sport_key(k);
      end
      7: u_sprog.stage_table(k, MATCH_KEYLESS, next, next, 1, res[k], 1'b0);
      default: u_sprog.stage_table(k, MATCH_KEYLESS, next, next, 1, res[k]);
    endcase
    if (k == 4) begin
      tb.u_drv.stage_write(k, SREG_GW_CTRL, 32'h0000_0051);
      tb.u_drv.stage_write(k, SREG_GW_TABLE, 32'hAAAA_AAAA);
    end
    for (int i = 0; i < SALU_INSTRS; i++) begin
      u_sprog.salu_write(k, 0, i, u_sprog.add_compare(
                         k + 3 * i, SALU_OPERAND_LIST[i], u_sprog.salu_out(k, 0)));
      u_sprog.salu_write(k, 1, i, u_sprog.add_compare(
                         k + 3 * i + 1, SALU_OPERAND_LIST[i+1], u_sprog.salu_out(k, 1)));
    end
    u_sprog.map_action(k, 1, all);
    u_sprog.map_action(k, 2, u_sprog.map_entry(1'b1, 3, 1'b0, 0, 1'b1, 1'b0));
    u_sprog.flag_action(k, 1);
    u_sprog.flag_action(k, 2);
    u_sprog.idle_stage[k] = !(k == 1 || k == 3 || k == 5);
  end
  tb.u_drv.flip(12'hFFF);
  for (int i = 0; i < 4; i++) begin
    u_sprog.sport_entry(3, METER_KEY_BASE + 16'(i), 1, $urandom_range(RES_IDX_MAX, 0));
    u_sprog.sport_entry(5, METER_KEY_BASE + 16'(i), 1, $urandom_range(RES_IDX_MAX, 0));
  end

  // nonzero rows where each stage would update
  for (int k = 0; k < NUM_STAGES; k++) begin
    foreach (used[u]) begin
      salu_instr_t instr;
      instr = u_sprog.add_compare(k + 3 * used[u][1] + used[u][0], 0, 0);
      u_sprog.row_write(k, used[u][0] ? TBL_SALU1 : TBL_SALU0, u_sprog.unit_row(
                        res[k], instr.ctrl.width, instr.ctrl.paired), u_sprog.random_row());
    end
    u_sprog.row_write(k, TBL_COUNTER, res[k] % COUNTER_ROWS, u_sprog.random_row());
    u_sprog.row_write(k, TBL_METER, res[k] % METER_ROWS, u_sprog.meter_profile(
                      10, 2000, 11, 2000, 3000, 6000, 1'($urandom_range(1, 0))));
  end
  stateful_enable(1);

  for (int i = 0; i < 1500; i++) begin
    int unsigned key;
    key = $urandom_range(5, 0);
    send(u_sprog.udp((key < 4) ? METER_KEY_BASE + 16'(key) : 16'($urandom_range(2000, 1))));
  end
  stateful_finish(1500, 1);
endtask

task automatic dispatch_stateful(input string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "salu_throughput": test_salu_throughput();
    "salu_distances": test_salu_distances();
    "salu_ctrl_race": test_salu_ctrl_race();
    "counters_meters": test_counters_meters();
    "stateful_idle": test_stateful_idle();
    default: found = 1'b0;
  endcase
endtask
