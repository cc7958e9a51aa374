localparam int unsigned MT_STAGE = 1;
localparam int unsigned MT_KEYS = 7;
localparam int unsigned MT_FIRST_ROW = 20;
localparam int unsigned MT_COMMITS = 32;

// Two rows a way, so that seven keys fill the ways and inserts move residents.
localparam logic [31:0] MT_WAY0_ROWS = 32'h0000_0001;
localparam logic [31:0] MT_WAY1_ROWS = 32'h0008_0001;

bit [31:0] mt_ips[MT_KEYS];
longint mt_cleared = 0;
longint mt_removed = 0;

function automatic exact_entry_t mt_entry(int unsigned n);
  exact_entry_t x;
  phv_bits_t data;
  data = '0;
  u_mprog.put_cont(data, cw(2), mt_ips[n]);
  x = '0;
  x.key = EXACT_KEY_W'(u_mprog.key_of(data, u_mprog.bytes_of(cw(2)), 4));
  x.action = 5'(1 + n % 3);
  x.ad_addr = 12'(MT_FIRST_ROW + n);
  x.res_idx = 14'(1100 + n);
  x.valid = 1'b1;
  return x;
endfunction

task automatic mt_insert(input int unsigned n);
  /*verilator no_inline_task*/
  bit placed;
  tb.u_drv.exact_insert(MT_STAGE, mt_entry(n), placed);
  expect_that(placed, $sformatf("exact key %0d not placed", n));
endtask

// every key that software no longer holds goes back in
task automatic mt_refill();
  /*verilator no_inline_task*/
  for (int n = 0; n < MT_KEYS; n++) begin
    int way;
    int row;
    int entry;
    tb.u_drv.exact_find(MT_STAGE, mt_entry(n).key, way, row, entry);
    if (way < 0) mt_insert(n);
  end
endtask

// a read-and-clear of the row that holds key n, checked against the model
task automatic mt_clear_row(input int unsigned n);
  /*verilator no_inline_task*/
  int way;
  int row;
  int entry;
  logic [CTRL_DATA_BITS-1:0] data;
  tb.u_drv.exact_find(MT_STAGE, mt_entry(n).key, way, row, entry);
  if (way < 0 || way > 1) return;
  tb.u_drv.table_read(MT_STAGE, TBL_EXACT, 16'((way << EXACT_ROW_W) | row), 10, 1'b1, data);
  tb.u_drv.exact_row_forget(MT_STAGE, way, row);
  mt_cleared++;
endtask

// one change of the exact table, by step
task automatic mt_exact_step(input int unsigned step);
  /*verilator no_inline_task*/
  bit done;
  if (step < MT_KEYS) begin
    mt_insert(step);
  end else begin
    case (step % 4)
      0: tb.u_drv.exact_move(MT_STAGE, mt_entry(step % 3).key, done);
      1: begin
        tb.u_drv.exact_remove(MT_STAGE, mt_entry(step % 3).key, done);
        if (done) mt_removed++;
        mt_refill();
      end
      2: begin
        mt_clear_row(step % 3);
        mt_refill();
      end
      default: tb.u_drv.exact_move(MT_STAGE, mt_entry((step + 1) % 3).key, done);
    endcase
  end
endtask

// the commit test's program with an exact table on the source address in stage 1
task automatic mt_program();
  /*verilator no_inline_task*/
  cm_program();

  // stage 1 turns from keyless into the exact table
  mt_ips = '{CM_IP_A, CM_IP_B, CM_IP_C, 32'hC0A8_0A01, 32'hC0A8_0A02, 32'hC0A8_0A03, 32'hC0A8_0A04};
  u_mprog.stage_setup(MT_STAGE, 1'b1, MATCH_EXACT, MT_STAGE + 1, MT_STAGE + 1, 0, MISS_AD_ROW, 0);
  u_mprog.exact_select(MT_STAGE, u_mprog.bytes_of(cw(2)), 4, $urandom, $urandom);
  u_mprog.stage_put(MT_STAGE, SREG_WAY0_ROWS, MT_WAY0_ROWS);
  u_mprog.stage_put(MT_STAGE, SREG_WAY1_ROWS, MT_WAY1_ROWS);
  tb.u_drv.flip(12'(1 << MT_STAGE));
  for (int a = 1; a <= 3; a++) u_mprog.tag_instr(MT_STAGE, a, TAG_FIRST + MT_STAGE);
  for (int n = 0; n < MT_KEYS; n++) u_mprog.ad_tags(MT_STAGE, MT_FIRST_ROW + n);
endtask

task automatic test_table_meet();
  /*verilator no_inline_task*/
  bit     feeding;
  longint moves_before;
  longint accepted_before;
  longint packets;
  start(512, 100, 4, 0, 100);
  obs_begin();
  u_prog.load_parser();
  begin
    int unsigned conts[$];
    for (int k = 0; k < NUM_STAGES; k++) conts.push_back(TAG_FIRST + k);
    u_mprog.load_observe(conts);
  end
  mt_program();
  enable_ingress(1'b0, 0);
  begin
    bit [1:0] deps[NUM_STAGES];
    foreach (deps[k]) deps[k] = 2'd0;
    void'(use_latency(deps, 1'b0));
  end
  moves_before = tb.u_drv.moves;

  feeding = 1'b1;
  fork
    begin
      while (feeding) begin
        if (tb.u_src.send_q.size() < 48) begin
          pkt_desc_t d;
          d = cm_packet_desc();
          send_observed(flow_packet(d), cm_expect(d));
        end else begin
          @(posedge tb.clk);
        end
      end
    end
    begin
      wait (tb.u_src.accepted >= 200);
      accepted_before = tb.u_src.accepted;

      // ternary commits to the entries the traffic hits, each followed by an exact change
      for (int i = 0; i < MT_COMMITS; i++) begin
        cm_commit((i % 2) ? CM_CHAINED[(i/2)%2] : CM_UNCHAINED[(i/2)%2]);
        expect_that(tb.u_src.send_q.size() != 0, "traffic ran dry during a ternary commit");
        mt_exact_step(i);
        expect_that(tb.u_src.send_q.size() != 0, "traffic ran dry during an exact change");
      end
      packets = tb.u_src.accepted - accepted_before;
      repeat (400) @(posedge tb.clk);
      feeding = 1'b0;
    end
  join
  drain();

  // the last version of every entry reads back as the model holds it
  foreach (CM_UNCHAINED[i]) u_mprog.tern_read_check(CM_UNCHAINED[i], 5);
  foreach (CM_CHAINED[i]) u_mprog.tern_pair_read_check(CM_CHAINED[i], 2);
  for (int n = 0; n < MT_KEYS; n++) begin
    int way;
    int row;
    int entry;
    logic [CTRL_DATA_BITS-1:0] data;
    tb.u_drv.exact_find(MT_STAGE, mt_entry(n).key, way, row, entry);
    expect_that(way >= 0, $sformatf("exact key %0d lost by software", n));
    if (way == 0 || way == 1)
      tb.u_drv.table_read(MT_STAGE, TBL_EXACT, 16'((way << EXACT_ROW_W) | row), 10, 1'b0, data);
  end

  $display("test: %0d ternary commits, %0d cuckoo moves, %0d removals, %0d rows read and cleared",
           MT_COMMITS, tb.u_drv.moves - moves_before, mt_removed, mt_cleared);
  $display("test: %0d packets accepted during the changes", packets);
  expect_that(tb.u_drv.moves > moves_before, "no cuckoo move happened");
  expect_that(mt_removed > 0, "no exact entry was removed");
  expect_that(mt_cleared > 0, "no exact row was read and cleared");
  obs_finish();
  finish(packets);
endtask
