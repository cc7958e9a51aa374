localparam int unsigned RS_KINDS = 7;
localparam int unsigned RS_TABLES = 10;
localparam string RS_KIND_NAME[RS_KINDS] = '{
    "state read",
    "ternary read",
    "state write",
    "ternary commit",
    "flip",
    "parser write",
    "ring write"
};
localparam string RS_MUST_COVER[6] = '{
    "table run",
    "miss",
    "salu run",
    "counter",
    "meter green",
    "meter red"
};
localparam int unsigned RS_SHORT_EMIT_STEP = 8;
localparam logic [1:0] RS_OKAY = 2'b00;
localparam logic [1:0] RS_SLVERR = 2'b10;

// output checks in and after reset
bit                 rs_watch = 1'b0;
bit                 rs_quiet = 1'b0;
bit                 rs_first_clock = 1'b0;
bit                 rs_first_seen         [         5];
longint             rs_reset_clocks = 0;
longint             rs_quiet_clocks = 0;
longint             rs_out_errors = 0;
bit                 rs_noise = 1'b0;
longint             rs_noise_pulses = 0;

// rows to read back after reset
int unsigned        rs_written            [NUM_STAGES] [RS_TABLES][$];
int unsigned        rs_target_stage       [         $];
table_e             rs_target_table       [         $];
int unsigned        rs_target_addr        [         $];

// operations in flight at the reset
bit                 rs_arm = 1'b0;
int                 rs_launch_kind = -1;
int unsigned        rs_answered = 0;
`ifdef VERILATOR
// A wait inside a fork is evaluated by Verilator before the task runs, so the step it waits
// for must not be a variable of the task
int unsigned        rs_step = 0;
`endif
longint             rs_issued             [   RS_KINDS];
int unsigned        rs_in_flight = 0;
int unsigned        rs_pkts_at_reset = 0;

// first-clock write
logic        [19:0] rs_first_waddr;
bit                 rs_first_wstage;

bit          [11:0] rs_stage_offsets      [         $];
bit                 rs_short_readback = 1'b0;
int unsigned        rs_full_stage = 0;
int unsigned        rs_resets = 0;
int unsigned        rs_sweeps = 0;
longint             rs_reg_reads = 0;
longint             rs_table_reads = 0;
longint             rs_notes = 0;
longint             rs_pokes = 0;
int unsigned        rs_irq_at_reset = 0;

function automatic void rs_fault(string msg);
  test_errors++;
  rs_out_errors++;
  if (rs_out_errors <= 20) $error("test: %s (cycle %0d)", msg, tb.cycle);
endfunction

function automatic void rs_low(logic value, string name, string when);
  if (value !== 1'b0) rs_fault($sformatf("%s is %b %s", name, value, when));
endfunction

// a field the specification leaves open differs from the model
function automatic void rs_note(string msg);
  rs_notes++;
  if (rs_notes <= 10) $display("test: note: %s", msg);
endfunction

// outputs in reset
always @(posedge tb.clk) begin
  if (rs_watch && !tb.rst_n) begin
    rs_reset_clocks++;
    if (tb.tm_credit === 1'b1) rs_noise_pulses++;
    rs_low(tb.hdr_ready, "o_hdr_ready", "in reset");
    rs_low(tb.tm_valid, "o_tm_valid", "in reset");
    rs_low(tb.axis_tvalid, "o_axis_tvalid", "in reset");
    rs_low(tb.irq, "o_irq", "in reset");
    rs_low(tb.axil_awready, "o_axil_awready", "in reset");
    rs_low(tb.axil_wready, "o_axil_wready", "in reset");
    rs_low(tb.axil_arready, "o_axil_arready", "in reset");
    rs_low(tb.axil_bvalid, "o_axil_bvalid", "in reset");
    rs_low(tb.axil_rvalid, "o_axil_rvalid", "in reset");
  end
  if (rs_first_clock && tb.rst_n) begin
    rs_first_clock = 1'b0;
    rs_first_seen = '{tb.hdr_valid, tb.axil_awvalid, tb.axil_wvalid, tb.axil_arvalid, tb.tm_credit};
  end

  // quiet until the next program
  if (rs_quiet && tb.rst_n) begin
    rs_quiet_clocks++;
    rs_low(tb.hdr_ready, "o_hdr_ready", "after reset with the ingress disabled");
    rs_low(tb.tm_valid, "o_tm_valid", "after reset before any header was accepted");
    rs_low(tb.axis_tvalid, "o_axis_tvalid", "after reset before any header was accepted");
    rs_low(tb.irq, "o_irq", "after reset with no error raised");
  end
end

// no stray AXI response
always @(negedge tb.clk) begin
  if (rs_watch && tb.rst_n) begin
    if (tb.axil_bvalid === 1'b1 && !tb.u_axil.write_busy)
      rs_fault("o_axil_bvalid with no write outstanding");
    if (tb.axil_rvalid === 1'b1 && !tb.u_axil.read_busy)
      rs_fault("o_axil_rvalid with no read outstanding");
  end
end

// tables

function automatic int unsigned rs_table_size(table_e tbl);
  case (tbl)
    TBL_EXACT: return EXACT_TABLE_ADDRS;
    TBL_STASH: return STASH_ADDRS;
    TBL_ACTION_DATA: return AD_ROWS;
    TBL_INSTR: return NUM_ACTIONS * INSTR_CHUNKS;
    TBL_TCAM: return TERN_ENTRIES;
    TBL_TCAM_PAIR: return TERN_PAIRS;
    TBL_SALU0, TBL_SALU1: return SALU_ROWS;
    TBL_COUNTER: return COUNTER_ROWS;
    default: return METER_ROWS;
  endcase
endfunction

function automatic int unsigned rs_table_words(table_e tbl);
  case (tbl)
    TBL_EXACT: return 10;
    TBL_STASH: return EXACT_ENTRY_W / 32;
    TBL_ACTION_DATA: return AD_W / 32;
    TBL_INSTR: return VLIW_CHUNK_W / 32;
    TBL_TCAM: return 12;
    TBL_TCAM_PAIR: return 22;
    TBL_SALU0, TBL_SALU1, TBL_COUNTER: return 4;
    default: return METER_ROW_W / 32;
  endcase
endfunction

// instruction chunks are addressed as action * 16 + chunk
function automatic int unsigned rs_table_addr(table_e tbl, int unsigned index);
  if (tbl == TBL_INSTR) return (index / INSTR_CHUNKS) * 16 + index % INSTR_CHUNKS;
  return index;
endfunction

function automatic void rs_target(int unsigned k, table_e tbl, int unsigned addr);
  rs_target_stage.push_back(k);
  rs_target_table.push_back(tbl);
  rs_target_addr.push_back(addr);
endfunction

// rows holding data before a reset
function automatic void rs_snapshot();
  pzl_model m;
  m = tb.u_sb.model;
  for (int k = 0; k < NUM_STAGES; k++) begin
    for (int w = 0; w < EXACT_WAYS; w++) begin
      for (int r = 0; r < EXACT_ROWS; r++)
      if (m.exact_ram[k][w][r] != 0) rs_written[k][TBL_EXACT].push_back(w * EXACT_ROWS + r);
    end
    for (int b = 0; b < 2; b++) begin
      for (int e = 0; e < STASH_ENTRIES; e++)
      if (m.stash_reg[k][b][e] != 0) rs_written[k][TBL_STASH].push_back(b * STASH_ENTRIES + e);
    end
    for (int r = 0; r < AD_ROWS; r++)
    if (m.ad_ram[k][r] != 0) rs_written[k][TBL_ACTION_DATA].push_back(r);
    for (int a = 0; a < NUM_ACTIONS; a++) begin
      for (int c = 0; c < INSTR_CHUNKS; c++) begin
        bit used = 1'b0;
        for (int i = 0; i < VLIW_CHUNK_SLOTS; i++)
        if (m.instr_ram[k][a][VLIW_CHUNK_SLOTS*c+i] != 0) used = 1'b1;
        if (used) rs_written[k][TBL_INSTR].push_back(a * INSTR_CHUNKS + c);
      end
    end
    for (int e = 0; e < TERN_ENTRIES; e++) begin
      if (m.tern_value[k][e] != 0 || m.tern_mask[k][e] != 0 || m.tern_fields[k][e] != 0) begin
        rs_written[k][TBL_TCAM].push_back(e);
        if (e % 2 == 0 || rs_written[k][TBL_TCAM_PAIR].size() == 0 ||
            rs_written[k][TBL_TCAM_PAIR][$] != e / 2)
          rs_written[k][TBL_TCAM_PAIR].push_back(e / 2);
      end
    end
    for (int s = 0; s < NUM_SALU; s++) begin
      for (int r = 0; r < SALU_ROWS; r++)
      if (m.salu_ram[k][s][r] != 0) rs_written[k][TBL_SALU0+s].push_back(r);
    end
    for (int r = 0; r < COUNTER_ROWS; r++)
    if (m.counter_ram[k][r] != 0) rs_written[k][TBL_COUNTER].push_back(r);
    for (int r = 0; r < METER_ROWS; r++)
    if (m.meter_ram[k][r] != 0) rs_written[k][TBL_METER].push_back(r);
  end
endfunction

// BFMs idle again after their threads were stopped mid-access
function automatic void rs_bfm_idle();
  tb.u_axil.o_awvalid <= 1'b0;
  tb.u_axil.o_wvalid  <= 1'b0;
  tb.u_axil.o_arvalid <= 1'b0;
  tb.u_axil.o_bready  <= 1'b0;
  tb.u_axil.o_rready  <= 1'b0;
  tb.u_axil.write_busy = 1'b0;
  tb.u_axil.read_busy  = 1'b0;
  tb.u_axil.max_delay  = 0;
endfunction

// reset of the block with credit pulses that it must not count, released at a falling edge
task automatic rs_block_reset(input string why, input int unsigned clocks,
                              input bit first_clock_credit);
  /*verilator no_inline_task*/
  @(negedge tb.clk);
  rs_bfm_idle();
  rs_snapshot();
  if (tb.irq === 1'b1) rs_irq_at_reset++;
  $display("test: reset %0d (%s) at clock %0d for %0d clocks, %0d accepted and %0d out before it",
           rs_resets, why, tb.cycle, clocks + 1, tb.u_sb.pkts_in, tb.u_tm.received);
  tb.rst_n = 1'b0;
  rs_resets++;
  rs_quiet = 1'b1;

`ifdef VERILATOR
  // The noise overwrites the TM model's credit output at each falling edge instead of forcing
  // it, because Verilator refuses a force in a task kept out of line. The model drives the
  // output low in reset, so the block samples exactly the noise at each rising edge. The
  // simulator keeps the force: a write into the model from here more than doubled the
  // processor time and memory of every top-level run in it.
  rs_noise = 1'b0;
  tb.u_tm.o_tm_credit <= rs_noise;
  repeat (clocks) begin
    @(negedge tb.clk);
    rs_noise = $urandom_range(1, 0);
    tb.u_tm.o_tm_credit <= rs_noise;
  end
  rs_noise = 1'b0;
  tb.u_tm.o_tm_credit <= rs_noise;
`else
  rs_noise = 1'b0;
  force tb.tm_credit = rs_noise;
  repeat (clocks) begin
    @(negedge tb.clk);
    rs_noise = $urandom_range(1, 0);
  end
  rs_noise = 1'b0;
  release tb.tm_credit;
`endif
  tb.u_tm.release_credit = first_clock_credit;
  @(negedge tb.clk);
  tb.rst_n = 1'b1;
  rs_first_clock = 1'b1;
  tb.u_drv.forget();
endtask

// registers

function automatic void rs_make_offsets();
  rs_stage_offsets.delete();
  for (int off = 0; off < SREG_BANKED_END; off += 4) begin
    if (tb.u_sb.model.stage_reg_mask(12'(off)) != 0) rs_stage_offsets.push_back(12'(off));
  end
endfunction

function automatic bit rs_global(logic [19:0] addr, logic [11:0] offset);
  return addr[19:12] == GLOBAL_BASE[19:12] && {addr[11:2], 2'b00} == offset;
endfunction

// value just after reset: the identification, zero for every other global register, and the
// model's reset state for the rest
function automatic logic [31:0] rs_reset_value(logic [19:0] addr);
  if (rs_global(addr, REG_ID)) return ID_VALUE;
  if (addr[19:12] == GLOBAL_BASE[19:12]) return 32'h0;
  return tb.u_sb.model.reg_read(addr);
endfunction

function automatic logic [19:0] rs_global_addr(logic [11:0] offset);
  return GLOBAL_BASE + 20'(offset);
endfunction

task automatic rs_read_check(input logic [19:0] addr, input logic [31:0] expected,
                             input logic [31:0] strict, input string what);
  /*verilator no_inline_task*/
  logic [31:0] data;
  tb.u_drv.rd(addr, data);
  rs_reg_reads++;
  expect_that(((data ^ expected) & strict) == 0, $sformatf(
              "%s at %05h after reset: %08h, expected %08h", what, addr, data, expected));
  if (((data ^ expected) & ~strict) != 0)
    rs_note($sformatf(
            "%s at %05h reads %08h, model %08h, in bits the specification leaves open",
            what,
            addr,
            data,
            expected
            ));
endtask

task automatic rs_read_model(input logic [19:0] addr);
  /*verilator no_inline_task*/
  tb.u_drv.rd_model(addr);
  rs_reg_reads++;
endtask

// first-clock accesses

task automatic rs_pick_write(output logic [19:0] addr, output logic [31:0] data, output bit stage);
  /*verilator no_inline_task*/
  bit [31:0] mask;
  int unsigned k;
  int unsigned pick;
  stage = 1'b0;
  pick  = $urandom_range(7, 0);
  case (pick)
    0: begin
      addr = rs_global_addr(REG_IRQ_EN);
      mask = 32'h3F;
    end
    1: begin
      addr = PARSER_BASE + 20'(PREG_CFG);
      mask = 32'hFFFF;
    end
    2: begin
      int unsigned word = $urandom_range(PARSER_ENTRY_WORDS - 1, 0);
      addr = PARSER_BASE + 20'(PREG_STAGING) + 20'(4 * word);
      mask = tb.u_sb.model.pstaging_mask(word);
    end
    3, 4: begin
      bit [11:0] offset;
      k      = $urandom_range(NUM_STAGES - 1, 0);
      offset = rs_stage_offsets[$urandom_range(rs_stage_offsets.size()-1, 0)];
      addr   = tb.u_drv.stage_addr(k, offset);
      mask   = tb.u_sb.model.stage_reg_mask(offset);
      stage  = 1'b1;
    end
    5: begin
      addr = DEPARSER_BASE + 20'(DREG_EMIT) + 20'(4 * $urandom_range(EMIT_ENTRIES - 1, 0));
      mask = 32'h8000_FFFF;
    end
    6: begin
      addr = DIGEST_BASE + 20'(GREG_FIELD) +
          20'(DIGEST_FIELD_SPAN * $urandom_range(DIGEST_TYPES - 1, 0) +
              4 * $urandom_range(DIGEST_FIELDS - 1, 0));
      mask = 32'h8000_00FF;
    end
    default: begin
      bit rate = 1'($urandom_range(1, 0));
      addr = DIGEST_BASE + 20'(rate ? GREG_RATE : GREG_BURST);
      mask = rate ? 32'hFF_FFFF : 32'hFFFF;
    end
  endcase
  do data = $urandom & mask; while (data == 0);
endtask

function automatic logic [19:0] rs_pick_read();
  logic [11:0] globals[16] = '{
      REG_ID,
      REG_CTRL,
      REG_ERR_STATUS,
      REG_IRQ_EN,
      REG_REFUSED,
      REG_PKT_IN,
      REG_PKT_OUT,
      REG_UNCLAIMED,
      REG_CREDIT_OVF,
      REG_BAD_HDR,
      REG_BAD_CMD,
      REG_BAD_ACCESS,
      REG_ERR_CLEAR,
      REG_CMD,
      REG_CMD_ADDR,
      REG_CMD_STATUS
  };
  logic [11:0] digest[5] = '{GREG_RATE, GREG_BURST, GREG_SENT, GREG_DROP_TOKEN, GREG_DROP_FULL};
  int unsigned k;
  int unsigned word;
  int unsigned field;
  int unsigned pick;
  k     = $urandom_range(NUM_STAGES - 1, 0);
  word  = $urandom_range(PARSER_ENTRY_WORDS - 1, 0);
  field = $urandom_range(DIGEST_TYPES * DIGEST_FIELDS - 1, 0);
  pick  = $urandom_range(10, 0);
  case (pick)
    0, 1, 2: return rs_global_addr(globals[$urandom_range(15, 0)]);
    3: return rs_global_addr(REG_STAGING) + 20'(4 * $urandom_range(STAGING_WORDS - 1, 0));
    4: return PARSER_BASE + 20'(PREG_CFG);
    5: return PARSER_BASE + 20'(PREG_STAGING) + 20'(4 * word);
    6:
    return tb.u_drv.stage_addr(k, rs_stage_offsets[$urandom_range(rs_stage_offsets.size()-1, 0)]);
    7: return tb.u_drv.stage_addr(k, $urandom_range(1, 0) ? SREG_DEPENDENCY : SREG_STATUS);
    8: return DEPARSER_BASE + 20'(DREG_EMIT) + 20'(4 * $urandom_range(EMIT_ENTRIES - 1, 0));
    9:
    return DIGEST_BASE + 20'(GREG_FIELD) +
        20'(DIGEST_FIELD_SPAN * (field / DIGEST_FIELDS) + 4 * (field % DIGEST_FIELDS));
    default: return DIGEST_BASE + 20'(digest[$urandom_range(4, 0)]);
  endcase
endfunction

// a write, a read and a header in the first clock after reset
task automatic rs_first_access();
  /*verilator no_inline_task*/
  logic [19:0] waddr;
  logic [31:0] wdata;
  logic [ 1:0] wresp;
  logic [19:0] raddr;
  logic [31:0] rdata;
  logic [31:0] rexpected;
  logic [ 1:0] rresp;
  logic [31:0] status;
  bit          stage;
  rs_pick_write(waddr, wdata, stage);
  do raddr = rs_pick_read(); while (raddr == waddr);
  rexpected = rs_reset_value(raddr);
  fork
    tb.u_axil.write(waddr, wdata, 4'hF, wresp);
    tb.u_axil.read(raddr, rdata, rresp);
  join
  expect_that(rs_first_seen[0] && rs_first_seen[1] && rs_first_seen[2] && rs_first_seen[3],
              $sformatf(
              "stimulus: header valid %0d, awvalid %0d, wvalid %0d, arvalid %0d in the first clock",
              rs_first_seen[0],
              rs_first_seen[1],
              rs_first_seen[2],
              rs_first_seen[3]
              ));
  expect_that(wresp == RS_OKAY, $sformatf(
              "write of %05h in the first clock after reset answered %0d", waddr, wresp));
  expect_that(rresp == RS_OKAY && rdata == rexpected, $sformatf(
              "read of %05h in the first clock after reset: %08h resp %0d, expected %08h",
              raddr,
              rdata,
              rresp,
              rexpected
              ));
  if (wresp == RS_OKAY) begin
    tb.u_sb.model.reg_write(waddr, wdata);
    if (stage)
      tb.u_drv.stage_reg_shadow[(waddr-STAGE_BASE)/STAGE_STRIDE][1][int'(waddr[11:0])] = wdata;
  end
  rs_first_waddr  = waddr;
  rs_first_wstage = stage;
  $display(
      "test: first clock after reset: write %05h %08h resp %0d, read %05h %08h resp %0d, credit %0d",
      waddr, wdata, wresp, raddr, rdata, rresp, rs_first_seen[4]);

  // the written register reads back, and initialization is still running
  tb.u_drv.rd_model(waddr);
  tb.u_drv.rd(rs_global_addr(REG_STATUS), status);
  expect_that(
      !status[STATUS_INIT_DONE_BIT] && !status[STATUS_CMD_BUSY_BIT] &&
                  !status[STATUS_FLIP_PENDING_BIT],
      $sformatf("STATUS %02h just after reset, initialization cannot be done", status));
endtask

// first-clock write undone
task automatic rs_restore_first_write();
  /*verilator no_inline_task*/
  logic [31:0] value;
  value = 32'h0;
  if (rs_first_waddr == DIGEST_BASE + 20'(GREG_RATE)) value = 32'd65536;
  if (rs_first_waddr == DIGEST_BASE + 20'(GREG_BURST)) value = 32'd16;
  if (rs_first_wstage)
    tb.u_drv.stage_write((rs_first_waddr - STAGE_BASE) / STAGE_STRIDE, rs_first_waddr[11:0], value);
  else tb.u_drv.wr(rs_first_waddr, value);
endtask

// table reads after reset

// a read checked against the model; stash fields other than the valid bit are left open
task automatic rs_table_read(input int unsigned k, input table_e tbl, input int unsigned addr);
  /*verilator no_inline_task*/
  logic        [CTRL_DATA_BITS-1:0] data;
  logic        [CTRL_DATA_BITS-1:0] used;
  logic        [CTRL_DATA_BITS-1:0] loose;
  logic        [CTRL_DATA_BITS-1:0] strict;
  logic        [              31:0] word;
  logic        [              31:0] status;
  read_ret_t                        expected;
  int unsigned                      words;
  words = rs_table_words(tbl);
  used  = '0;
  for (int unsigned i = 0; i < words; i++) used[32*i+:32] = '1;
  loose = '0;
  if (tbl == TBL_STASH) loose[EXACT_ENTRY_W-2:0] = '1;
  strict = used & ~loose;
  data   = '0;
  tb.u_drv.command(OP_READ, k, tbl, 16'(addr));
  tb.u_drv.wait_cmd_idle();
  for (int i = 0; i < STAGING_WORDS; i++) tb.u_drv.staging_known[i] = 1'b0;
  for (int unsigned i = 0; i < words; i++) begin
    tb.u_drv.rd(rs_global_addr(REG_STAGING) + 20'(4 * i), word);
    data[32*i+:32] = word;
  end
  tb.u_drv.rd(rs_global_addr(REG_CMD_STATUS), status);
  rs_table_reads++;
  if (tb.u_sb.read_q.size() == 0) begin
    expect_that(
        1'b0, $sformatf(
        "read of stage %0d table %0d address %0d returned with no read slot seen", k, tbl, addr));
    return;
  end
  expected = tb.u_sb.read_q.pop_front();
  expect_that((expected.data & strict) == 0 && expected.claimed, $sformatf(
              "model: stage %0d table %0d address %0d not zero after initialization", k, tbl, addr
              ));
  expect_that(((data ^ expected.data) & strict) == 0, $sformatf(
              "stage %0d table %0d address %0d after reset: %0h, expected %0h",
              k,
              tbl,
              addr,
              data & used,
              expected.data & used
              ));
  expect_that(!status[1], $sformatf(
              "stage %0d table %0d address %0d: CMD_STATUS.unclaimed after a read", k, tbl, addr));
  if (((data ^ expected.data) & loose) != 0)
    rs_note($sformatf(
            "stage %0d table %0d address %0d reads %0h in fields left open, model %0h",
            k,
            tbl,
            addr,
            data & loose,
            expected.data & loose
            ));
endtask

// the one table read in a stage of a short run: one with rows written before the reset if any
function automatic int unsigned rs_sweep_table(int unsigned k);
  int unsigned written[$];
  for (int t = 0; t < RS_TABLES; t++) if (rs_written[k][t].size() != 0) written.push_back(t);
  if (written.size() != 0) return written[(rs_sweeps + k) % written.size()];
  return (rs_sweeps + k) % RS_TABLES;
endfunction

// one row per stage and table
task automatic rs_table_sweep(input int unsigned first, input int unsigned last, input bit targets);
  /*verilator no_inline_task*/
  for (int k = first; k <= last; k++) begin
    for (int t = 0; t < RS_TABLES; t++) begin
      table_e      tbl;
      int unsigned size;
      int unsigned quarter;
      int unsigned rows    [$];
      if (rs_short_readback && k != rs_full_stage && t != rs_sweep_table(k)) continue;
      tbl = table_e'(t);
      size = rs_table_size(tbl);
      quarter = (rs_sweeps + k + t) % 4;
      if (rs_written[k][t].size() != 0)
        rows.push_back(rs_written[k][t][$urandom_range(rs_written[k][t].size()-1, 0)]);
      else rows.push_back($urandom_range((quarter + 1) * size / 4 - 1, quarter * size / 4));
      foreach (rows[i]) rs_table_read(k, tbl, rs_table_addr(tbl, rows[i]));
    end
  end
  if (!targets) return;
  foreach (rs_target_stage[i])
    rs_table_read(rs_target_stage[i], rs_target_table[i], rs_target_addr[i]);
  rs_target_stage.delete();
  rs_target_table.delete();
  rs_target_addr.delete();
endtask

// error status and counters
task automatic rs_error_regs();
  /*verilator no_inline_task*/
  logic [11:0] counters[7] = '{
      REG_REFUSED,
      REG_UNCLAIMED,
      REG_CREDIT_OVF,
      REG_BAD_HDR,
      REG_BAD_CMD,
      REG_BAD_ACCESS,
      REG_ERR_CLEAR
  };
  rs_read_check(rs_global_addr(REG_ERR_STATUS), 32'h0, 32'hFFFF_FFFF, "ERR_STATUS");
  foreach (counters[i])
    rs_read_check(rs_global_addr(counters[i]), 32'h0, 32'hFFFF_FFFF, "error counter");
  rs_read_check(DIGEST_BASE + 20'(GREG_SENT), 32'h0, 32'hFFFF_FFFF, "SENT");
  rs_read_check(DIGEST_BASE + 20'(GREG_DROP_TOKEN), 32'h0, 32'hFFFF_FFFF, "DROP_TOKEN");
  rs_read_check(DIGEST_BASE + 20'(GREG_DROP_FULL), 32'h0, 32'hFFFF_FFFF, "DROP_FULL");
endtask

// parser registers and entries
task automatic rs_parser_regs();
  /*verilator no_inline_task*/
  int unsigned entries[$];
  rs_read_model(PARSER_BASE + 20'(PREG_CFG));
  for (int i = 0; i < PARSER_ENTRY_WORDS; i++)
    rs_read_model(PARSER_BASE + 20'(PREG_STAGING) + 20'(4 * i));
  entries = rp_pindex;
  if (rs_short_readback)
    while (entries.size() > 4) entries.delete($urandom_range(entries.size() - 1, 0));
  repeat (4) entries.push_back($urandom_range(PARSER_ENTRIES - 1, 0));
  foreach (entries[i]) begin
    tb.u_drv.parser_load(entries[i]);
    rs_read_check(PARSER_BASE + 20'(PREG_STAGING) + 20'(8), 32'h0, 32'h8000_0000, $sformatf(
                  "parser entry %0d word 2", entries[i]));
  end
endtask

// shadow bank of every stage, or of one stage and a single register of each other one
task automatic rs_stage_regs(input bit [31:0] active);
  /*verilator no_inline_task*/
  for (int k = 0; k < NUM_STAGES; k++) begin
    if (!rs_short_readback || active == 0) rs_read_model(tb.u_drv.stage_addr(k, SREG_DEPENDENCY));
    rs_read_check(tb.u_drv.stage_addr(k, SREG_STATUS), active, 32'hFFFF_FFFF, "STAGE_STATUS");
    if (!rs_short_readback || k == rs_full_stage)
      foreach (rs_stage_offsets[i]) rs_read_model(tb.u_drv.stage_addr(k, rs_stage_offsets[i]));
    else
      rs_read_model(tb.u_drv.stage_addr(
                    k, rs_stage_offsets[$urandom_range(rs_stage_offsets.size()-1, 0)]));
  end
endtask

// deparser and digest registers
task automatic rs_output_regs();
  /*verilator no_inline_task*/
  int unsigned emit_step;
  int unsigned field_step;
  emit_step  = rs_short_readback ? RS_SHORT_EMIT_STEP : 1;
  field_step = rs_short_readback ? DIGEST_FIELDS : 1;
  for (int first = 0; first < EMIT_ENTRIES; first += emit_step) begin
    logic [19:0] addr;
    int unsigned i;
    i = first + ((emit_step > 1) ? $urandom_range(emit_step - 1, 0) : 0);
    addr = DEPARSER_BASE + 20'(DREG_EMIT) + 20'(4 * i);
    rs_read_check(addr, tb.u_sb.model.reg_read(addr), 32'h8000_0000, "EMIT");
  end
  for (int t = 0; t < DIGEST_TYPES; t++) begin
    for (int first = 0; first < DIGEST_FIELDS; first += field_step) begin
      int unsigned i;
      i = first + ((field_step > 1) ? $urandom_range(field_step - 1, 0) : 0);
      rs_read_model(DIGEST_BASE + 20'(GREG_FIELD) + 20'(DIGEST_FIELD_SPAN * t + 4 * i));
    end
  end
  rs_read_model(DIGEST_BASE + 20'(GREG_RATE));
  rs_read_model(DIGEST_BASE + 20'(GREG_BURST));
endtask

// checks after reset
task automatic rs_after_reset();
  /*verilator no_inline_task*/
  logic   [31:0] value;
  longint        start_cycle;
  start_cycle = tb.cycle;

  // normal shaping again
  tb.u_tm.credit_pct = 100;
  tb.u_tm.hold_max = 16;
  tb.u_tm.grant_enable = 1'b1;
  tb.u_sink.ready_pct = 100;
  tb.u_axil.ready_pct = 100;

  // a read issued during initialization is held until it is done, and finds its row zeroed even
  // where initialization reaches it late
  begin
    int unsigned k;
    int unsigned row;
    table_e      tbl;
    k   = $urandom_range(NUM_STAGES - 1, 0);
    tbl = table_e'($urandom_range(TBL_METER, TBL_SALU0));
    row = (rs_written[k][tbl].size() != 0) ? rs_written[k][tbl][$] : rs_table_size(tbl) - 1;
    rs_table_read(k, tbl, row);
  end
  tb.u_drv.wait_init();
  tb.u_drv.wait_idle();
  tb.u_drv.rd_expect(rs_global_addr(REG_STATUS), 32'h3);
  tb.u_drv.rd_expect(rs_global_addr(REG_IN_FLIGHT), 32'h0);

  // credits granted since reset, grants paused
  tb.u_tm.grant_enable = 1'b0;
  repeat (4) @(posedge tb.clk);
  tb.u_drv.rd(rs_global_addr(REG_CREDITS), value);
  expect_that(longint'(value) == tb.u_tm.granted, $sformatf(
              "CREDITS %0d after reset, %0d granted since", value, tb.u_tm.granted));
  expect_that(tb.u_tm.granted > 0, "stimulus: no credit granted after reset");
  tb.u_tm.grant_enable = 1'b1;

  // global registers, before any command changes the staging
  rs_error_regs();
  rs_read_check(rs_global_addr(REG_ID), ID_VALUE, 32'hFFFF_FFFF, "ID");
  rs_read_check(rs_global_addr(REG_PKT_IN), 32'h0, 32'hFFFF_FFFF, "PKT_IN");
  rs_read_check(rs_global_addr(REG_PKT_OUT), 32'h0, 32'hFFFF_FFFF, "PKT_OUT");
  rs_read_check(rs_global_addr(REG_CMD_STATUS), 32'h0, 32'hFFFF_FFFF, "CMD_STATUS");
  rs_read_model(rs_global_addr(REG_CTRL));
  rs_read_model(rs_global_addr(REG_IRQ_EN));
  rs_read_model(rs_global_addr(REG_CMD));
  rs_read_model(rs_global_addr(REG_CMD_ADDR));
  for (int i = 0; i < STAGING_WORDS; i++) rs_read_model(rs_global_addr(REG_STAGING) + 20'(4 * i));

  // the stage read in full in a short run
  if (rs_short_readback) begin
    rs_full_stage = $urandom_range(NUM_STAGES - 1, 0);
    $display("test: shadow banks and tables read in full in stage %0d", rs_full_stage);
  end

  // ring registers, with table reads in the clocks that their slots spend in the pipeline; the
  // flip between the two banks goes alone, so that no command meets it
  fork
    begin
      rs_parser_regs();
      rs_stage_regs(32'h0);
      if (rs_first_wstage) rs_restore_first_write();
      rs_output_regs();
    end
    rs_table_sweep(0, NUM_STAGES / 2 - 1, 1'b0);
  join
  tb.u_drv.flip(12'hFFF);
  fork
    rs_stage_regs(32'h1);
    rs_table_sweep(NUM_STAGES / 2, NUM_STAGES - 1, 1'b1);
  join
  rs_sweeps++;
  foreach (rs_written[k, t]) rs_written[k][t].delete();
  if (!rs_first_wstage) rs_restore_first_write();
  $display("test: registers and tables after reset %0d checked in %0d clocks", rs_resets,
           tb.cycle - start_cycle);

  // every stateful row in the design
  u_sprog.compare_arrays();
  expect_that(u_sprog.compare_rows == u_sprog.all_rows() && u_sprog.compare_bad == 0, $sformatf(
              "%0d of %0d stateful rows differ from zero after reset",
              u_sprog.compare_bad,
              u_sprog.compare_rows
              ));

  // no error and no output
  rs_error_regs();
  expect_that(tb.u_tm.received == 0 && tb.u_sb.dig_seen == 0, $sformatf(
              "%0d packets and %0d digest records after reset with the ingress disabled",
              tb.u_tm.received,
              tb.u_sb.dig_seen
              ));
endtask

// operations left in flight

function automatic int unsigned rs_free_state();
  bit used[int];
  int unsigned state;
  for (int t = 0; t < rp_types; t++) used[rp_hdr[t].state] = 1'b1;
  do state = $urandom_range(255, 0); while (used.exists(state));
  return state;
endfunction

task automatic rs_launch_one(input int unsigned kind);
  /*verilator no_inline_task*/
  int unsigned k;
  int unsigned n;
  table_e      tbl;
  k = $urandom_range(NUM_STAGES - 1, 0);
  n = rp_pick(rp_res[k]);
  case (kind)
    0: begin
      int unsigned s = $urandom_range(3, 0);
      int unsigned row;
      tbl = table_e'(TBL_SALU0 + s);
      case (tbl)
        TBL_SALU0, TBL_SALU1: row = rp_unit_row(n, rp_shape_w[k][s][0], rp_shape_p[k][s][0]);
        TBL_COUNTER: row = n % COUNTER_ROWS;
        default: row = n % METER_ROWS;
      endcase
      tb.u_drv.command($urandom_range(1, 0) ? OP_READ_CLEAR : OP_READ, k, tbl, 16'(row));
      rs_target(k, tbl, row);
    end
    1: begin
      int t = rp_stage_where(1);
      int unsigned addr;
      if (t >= 0) k = t;
      tbl  = $urandom_range(1, 0) ? TBL_TCAM_PAIR : TBL_TCAM;
      addr = $urandom_range(rs_table_size(tbl) - 1, 0);
      tb.u_drv.command($urandom_range(1, 0) ? OP_READ_CLEAR : OP_READ, k, tbl, 16'(addr));
      rs_target(k, tbl, addr);
    end
    2: begin
      int unsigned s = $urandom_range(3, 0);
      int unsigned row;
      logic [CTRL_DATA_BITS-1:0] data;
      tbl = table_e'(TBL_SALU0 + s);
      case (tbl)
        TBL_SALU0, TBL_SALU1: begin
          row  = rp_unit_row(n, rp_shape_w[k][s][1], rp_shape_p[k][s][1]);
          data = CTRL_DATA_BITS'(rp_row128());
        end
        TBL_COUNTER: begin
          row  = n % COUNTER_ROWS;
          data = CTRL_DATA_BITS'(rp_counter_row());
        end
        default: begin
          row  = n % METER_ROWS;
          data = CTRL_DATA_BITS'(rp_profile());
        end
      endcase
      tb.u_drv.table_write(k, tbl, 16'(row), data, rs_table_words(tbl));
      rs_target(k, tbl, row);
    end
    3: begin
      int t = rp_stage_where(1);
      bit chained;
      int unsigned index;
      pzl_programs_pkg::prog_item_t item;
      if (t >= 0) k = t;
      chained = rp_chained(k);
      index = $urandom_range((chained ? TERN_PAIRS : TERN_ENTRIES) - 1, 0);
      item = rp_tern_item(k, chained, index, rp_cfg[k][0].tern_len);
      tb.u_drv.table_write(k, item.tbl, item.cmd_addr, item.cmd_data, item.words);
      rs_target(k, item.tbl, item.cmd_addr);
    end
    4: begin
      // the shadow write right behind the flip is held until the flip completes
      bit [NUM_STAGES-1:0] mask;
      mask = 12'($urandom_range(12'hFFF, 1));
      mask[k] = 1'b1;
      tb.u_drv.flip(mask, 1'b0);
      tb.u_drv.stage_write(k, SREG_MISS_RESOURCE, 32'(rp_pick(rp_res[k])));
    end
    5: begin
      // a valid entry in a state that no packet reaches, at an index the program leaves free
      parser_entry_t e;
      int unsigned   index;
      int unsigned   advance;
      bit            taken   [int];
      foreach (rp_pindex[i]) taken[rp_pindex[i]] = 1'b1;
      do index = $urandom_range(PARSER_ENTRIES - 1, 0); while (taken.exists(index));
      advance = $urandom_range(20, 1);
      e = pzl_programs_pkg::parser_entry(8'(rs_free_state()), $urandom, $urandom, 8'($urandom),
                                         advance, 8'(advance % 8), 1'b1);
      pzl_programs_pkg::add_extract(e, rp_pick(rp_parsed), $urandom_range(16, 0));
      tb.u_drv.parser_write(index, e);
      rp_pindex.push_back(index);
      rp_pentry.push_back(e);
    end
    default: begin
      // ring writes that leave what packets see unchanged
      int unsigned i = $urandom_range(EMIT_ENTRIES - 1, 0);
      int unsigned t = $urandom_range(DIGEST_TYPES - 1, 0);
      int unsigned f = $urandom_range(DIGEST_FIELDS - 1, 0);
      tb.u_drv.stage_write(k, SREG_HASH_SEED1, $urandom);
      tb.u_drv.wr(DEPARSER_BASE + 20'(DREG_EMIT) + 20'(4 * i), tb.u_sb.model.emit_reg[i]);
      tb.u_drv.wr(DIGEST_BASE + 20'(GREG_FIELD) + 20'(DIGEST_FIELD_SPAN * t + 4 * f),
                  tb.u_sb.model.digest_field[t][f]);
      tb.u_drv.wr(PARSER_BASE + 20'(PREG_CFG), 32'(tb.u_sb.model.parser_cfg));
    end
  endcase
endtask

// a read or a flip first, the ring writes while it is outstanding, the other reads and the flip
// each held until the one before returns, and the posted writes last, back to back
task automatic rs_launch();
  /*verilator no_inline_task*/
  int unsigned outstanding[$] = '{0, 1, 4};
  int unsigned ring[$] = '{5, 6};
  int unsigned posted[$] = '{2, 3};
  int unsigned order[$];
  rp_shuffle(outstanding);
  rp_shuffle(ring);
  rp_shuffle(posted);
  order = {outstanding[0], ring, outstanding[1:2], posted};
  foreach (order[i]) begin
    rs_launch_kind = order[i];
    rs_launch_one(order[i]);
    rs_issued[order[i]] = tb.cycle;
    rs_launch_kind = -1;
    rs_answered++;
    repeat ($urandom_range(4, 0)) @(posedge tb.clk);
  end
endtask

// accesses that the block answers SLVERR, so that the error counters hold counts at the reset
task automatic rs_error_poke(input int kind = -1);
  /*verilator no_inline_task*/
  rs_pokes++;
  if (kind < 0) kind = $urandom_range(3, 0);
  case (kind)
    0: tb.u_drv.rd_expect(rs_global_addr(12'h080), 32'h0, RS_SLVERR);
    1:
    tb.u_drv.wr_expect(rs_global_addr(REG_IRQ_EN), 32'h3F, 4'(1 << $urandom_range(3, 0)),
                       RS_SLVERR);
    2: tb.u_drv.wr_expect(rs_global_addr(REG_ID), $urandom, 4'hF, RS_SLVERR);
    default: begin
      logic [31:0] cmd;
      int unsigned field;
      field = $urandom_range(2, 0);
      case (field)
        0:
        cmd = {20'd0, 4'($urandom_range(NUM_STAGES - 1, 0)), 4'd2, 1'b0, 3'($urandom_range(7, 5))};
        1: cmd = {20'd0, 4'($urandom_range(15, NUM_STAGES)), 4'd2, 4'd2};
        default: cmd = {20'd0, 4'd0, 4'($urandom_range(15, RS_TABLES)), 4'd2};
      endcase
      tb.u_drv.wr_expect(rs_global_addr(REG_CMD), cmd, 4'hF, RS_SLVERR);
    end
  endcase
endtask

// traffic, then a reset in mid-traffic
task automatic rs_traffic_reset(input int unsigned traffic_clocks);
  /*verilator no_inline_task*/
  int unsigned clocks;
  int unsigned step;
  bit          credit;
  rs_arm = 1'b0;
  rs_launch_kind = -1;
  rs_answered = 0;
  foreach (rs_issued[i]) rs_issued[i] = -1;
  tb.u_drv.wr(rs_global_addr(REG_IRQ_EN), 32'h3F);
  for (int kind = 0; kind < 4; kind++) rs_error_poke(kind);
  fork
    begin
      fork
        begin
          int unsigned gaps[6] = '{0, 0, 50, 90, 95, 98};
          int unsigned count = 0;
          forever begin
            if (count % 64 == 0) tb.u_src.gap_pct = gaps[$urandom_range(rs_arm?2 : 5, 0)];
            while (tb.u_src.send_q.size() >= RP_BACKLOG) @(posedge tb.clk);
            send(rp_packet());
            count++;
          end
        end
        begin
          while (!rs_arm) begin
            if (rp_chance(10)) rs_error_poke();
            else rp_ctrl_op();
            repeat ($urandom_range(40, 0)) @(posedge tb.clk);
          end
          rs_launch();
          forever @(posedge tb.clk);
        end
        begin
          while (!rs_arm) begin
            int unsigned pattern;
            pattern = $urandom_range(6, 0);
            case (pattern)
              0: begin
                tb.u_tm.credit_pct = 8;
                tb.u_tm.hold_max   = 600;
              end
              1: tb.u_tm.grant_enable = 1'b0;
              2: tb.u_sink.ready_pct = 3;
              3: tb.u_sink.ready_pct = 0;
              4: begin
                tb.u_tm.credit_pct  = 30;
                tb.u_sink.ready_pct = 20;
              end
              default: ;
            endcase
            tb.u_axil.max_delay = $urandom_range(3, 0);
            tb.u_axil.ready_pct = $urandom_range(100, 50);
            repeat ($urandom_range(1500, 200)) @(posedge tb.clk);
            tb.u_tm.credit_pct = 100;
            tb.u_tm.hold_max = 16;
            tb.u_tm.grant_enable = 1'b1;
            tb.u_sink.ready_pct = 100;
            repeat ($urandom_range(1000, 100)) @(posedge tb.clk);
          end
        end
      join_none

      // milder backpressure from here, so that packets are in flight at the reset
      repeat (traffic_clocks) @(posedge tb.clk);
      rs_arm = 1'b1;
      tb.u_tm.grant_enable = 1'b1;
      tb.u_tm.credit_pct = $urandom_range(100, 30);
      tb.u_tm.hold_max = $urandom_range(200, 16);
      tb.u_sink.ready_pct = $urandom_range(100, 10);
      if (tb.u_src.gap_pct > 50) tb.u_src.gap_pct = 50;

      // the reset a few clocks after a random step of the launch
      step = $urandom_range(RS_KINDS, 1);
`ifdef VERILATOR
      rs_step = step;
`endif
      fork
`ifdef VERILATOR
        wait (rs_answered >= rs_step);
`else
        wait (rs_answered >= step);
`endif
        repeat (5000) @(posedge tb.clk);
      join_any
      repeat ($urandom_range(40, 0)) @(posedge tb.clk);
      fork
        wait (tb.u_sb.exp_q.size() >= 2);
        repeat (2000) @(posedge tb.clk);
      join_any
      @(posedge tb.clk);
      disable fork;
    end
  join

  // in flight at the reset: answered within the pipeline latency before it, or still being issued
  begin
    string       list = "";
    int unsigned latency;
    latency = tb.u_sb.model.program_latency();
    foreach (rs_issued[i]) begin
      if (rs_issued[i] < 0) continue;
      list = {list, $sformatf(" %s %0d clocks before,", RS_KIND_NAME[i], tb.cycle - rs_issued[i])};
      if (tb.cycle - rs_issued[i] <= latency) rs_in_flight++;
    end
    if (rs_launch_kind >= 0) rs_in_flight++;
    $display("test: answered:%s being issued: %s; %0d in flight at latency %0d", list,
             (rs_launch_kind >= 0) ? RS_KIND_NAME[rs_launch_kind] : "none", rs_in_flight, latency);
  end

  rs_pkts_at_reset = tb.u_sb.exp_q.size();

  // a header waiting, so that one is offered in the first clock after the reset
  tb.u_src.gap_pct = 0;
  if (tb.u_src.send_q.size() == 0) send(rp_packet());

  // one clock of reset on odd seeds, the shortest that the port allows
  clocks = (seed % 2 == 1) ? 0 : $urandom_range(12, 2);
  credit = 1'(rp_chance(50));
  rs_block_reset("mid-traffic", clocks, credit);
  rs_first_access();
endtask

// reset during initialization
task automatic rs_reset_during_init();
  /*verilator no_inline_task*/
  int unsigned clocks;
  bit          credit;
  int unsigned k;
  int unsigned row;
  k   = $urandom_range(NUM_STAGES - 1, 0);
  row = $urandom_range(SALU_ROWS - 1, 0);
  fork
    begin
      fork
        tb.u_drv.table_write(k, TBL_SALU0, 16'(row), CTRL_DATA_BITS'(rp_row128()), 4);
      join_none
      repeat ($urandom_range(6000, 50)) @(posedge tb.clk);
      @(posedge tb.clk);
      disable fork;
    end
  join
  rs_target(k, TBL_SALU0, row);
  clocks = $urandom_range(12, 2);
  credit = 1'(rp_chance(50));
  rs_block_reset("during initialization", clocks, credit);
  rs_first_access();
endtask

// reset right after init_done
task automatic rs_reset_after_init();
  /*verilator no_inline_task*/
  int unsigned        clocks;
  bit                 credit;
  logic        [31:0] status;
  int unsigned        polls;
  int unsigned        k;
  int unsigned        row;
  polls = 0;
  do begin
    tb.u_drv.rd(rs_global_addr(REG_STATUS), status);
    polls++;
  end while (!status[STATUS_INIT_DONE_BIT] && polls < 20000);
  expect_that(status[STATUS_INIT_DONE_BIT], "STATUS.init_done never set");
  expect_that(!status[STATUS_IDLE_BIT], $sformatf(
              "STATUS %02h at init_done, initialization slots are still in the pipeline", status));
  k   = $urandom_range(NUM_STAGES - 1, 0);
  row = $urandom_range(COUNTER_ROWS - 1, 0);
  fork
    begin
      fork
        tb.u_drv.table_write(k, TBL_COUNTER, 16'(row), CTRL_DATA_BITS'(rp_counter_row()), 4);
      join_none
      repeat ($urandom_range(40, 0)) @(posedge tb.clk);
      @(posedge tb.clk);
      disable fork;
    end
  join
  rs_target(k, TBL_COUNTER, row);
  clocks = rp_chance(30) ? 0 : $urandom_range(12, 1);
  credit = 1'(rp_chance(50));
  rs_block_reset("right after init_done", clocks, credit);
  rs_first_access();
endtask

// features of the loaded program
function automatic void rs_program_features(string which);
  int unsigned exact = 0;
  int unsigned ternary = 0;
  int unsigned chained = 0;
  int unsigned gateways = 0;
  int unsigned salu              [NUM_SALU] = '{0, 0};
  int unsigned counters = 0;
  int unsigned meters = 0;
  int unsigned digest_fields = 0;
  bit          deps              [int];
  for (int k = 0; k < NUM_STAGES; k++) begin
    rp_stage_t c;
    bit counter_on = 1'b0;
    bit meter_on = 1'b0;
    c = rp_cfg[k][0];
    if (k > 0) deps[(rp_dep[k]==2'd3)?0 : int'(rp_dep[k])] = 1'b1;
    if (!c.enable) continue;
    if (c.kind == MATCH_EXACT || c.kind == MATCH_EXACT_TERNARY) exact++;
    if (c.kind == MATCH_TERNARY || c.kind == MATCH_EXACT_TERNARY) begin
      if (c.tern_len > TERN_HALF_BYTES) chained++;
      else ternary++;
    end
    if (c.gw.enable) gateways++;
    for (int a = 0; a < RP_ACTIONS; a++) begin
      action_map_t m;
      m = action_map_t'(c.amap[a]);
      if (m.salu0_en) salu[0]++;
      if (m.salu1_en) salu[1]++;
      counter_on |= m.counter;
      meter_on |= m.meter;
    end
    counters += counter_on;
    meters += meter_on;
  end
  for (int t = 0; t < DIGEST_TYPES; t++) begin
    for (int i = 0; i < DIGEST_FIELDS; i++) digest_fields += tb.u_sb.model.digest_field[t][i][31];
  end
  $display(
      "test: %s program: deep %0d, %0d exact, %0d ternary and %0d chained tables, %0d gateways, %0d dependency settings, SALU actions %0d and %0d, counters in %0d and meters in %0d stages, %0d digest fields",
      which, rp_deep, exact, ternary, chained, gateways, deps.size(), salu[0], salu[1], counters,
      meters, digest_fields);
  expect_that(
      exact > 0 && ternary > 0 && chained > 0 && gateways > 0 && deps.size() > 1 &&
                  salu[0] > 0 && salu[1] > 0 && counters > 2 && meters > 2 && digest_fields > 0,
      $sformatf("stimulus: the %s program leaves a feature off", which));
endfunction

// a new random program
task automatic rs_program(input bit deep);
  /*verilator no_inline_task*/
  longint start_cycle;
  tb.u_src.send_q.delete();
  rp_make_program();
  rp_deep = deep;
  start_cycle = tb.cycle;
  tb.u_drv.wait_idle();
  rp_load();
  $display("test: program of %0d header types loaded in %0d clocks, %0d entries not placed",
           rp_types, tb.cycle - start_cycle, rp_unplaced);
  rs_quiet = 1'b0;
endtask

task automatic test_reset_traffic();
  /*verilator no_inline_task*/
  int unsigned packets;
  int unsigned reads;
  longint      start_cycle;
  string       ops;
  longint      watchdog;
  packets = 600;
  void'($value$plusargs("rp_packets=%d", packets));
  rs_short_readback = $test$plusargs("short_readback");
  watchdog = 800000;
  void'($value$plusargs("max_cycles=%d", watchdog));
  tb.max_cycles = watchdog;
  start(256, 100, 16, 0, 100);
  rs_make_offsets();
  rp_now = {$urandom, 16'($urandom)};
  rp_cov.delete();
  foreach (rp_stage_runs[k]) rp_stage_runs[k] = 0;
  foreach (rp_vliw_ops[i]) rp_vliw_ops[i] = 0;
  rp_cov_pkts = tb.u_sb.pkts_in;
  rp_cov_on = 1'b1;
  rs_watch = 1'b1;

  // resets in mid-traffic, during and right after initialization
  rs_program(1'b1);
  rp_idle_settings(1'b1);
  rs_program_features("first");
  rs_traffic_reset($urandom_range(4000, 1000));
  rs_reset_during_init();
  rs_reset_after_init();
  rs_after_reset();

  // another program, checked in full
  rs_program(1'(rp_chance(50)));
  rp_idle_settings(1'b1);
  rs_program_features("last");
  start_cycle = tb.cycle;
  rp_traffic(packets);
  $display("test: traffic of the last program took %0d clocks", tb.cycle - start_cycle);
  tb.u_drv.set_ctrl(1'b0, rp_deep, 4'(rp_first));
  tb.u_drv.wait_cmd_idle();
  tb.u_drv.wait_idle();
  u_sprog.compare_arrays();
  expect_that(
      u_sprog.compare_rows == u_sprog.all_rows() && u_sprog.compare_bad == 0, $sformatf(
      "%0d of %0d stateful rows differ from the model", u_sprog.compare_bad, u_sprog.compare_rows));
  expect_that(u_sprog.compare_nonzero > 0, "no stateful row holds state");
  rp_sweep();
  start_cycle = tb.cycle;
  u_sprog.read_touched(reads, rs_short_readback ? 1 : 0);
  expect_that(reads > 0, "the model marks no row as touched");
  $display("test: touched rows read in %0d clocks", tb.cycle - start_cycle);
  check_counters();
  rp_cov_on = 1'b0;
  rs_watch  = 1'b0;

  // what the stimulus reached
  expect_that(tb.u_sb.resets == 1 + rs_resets, $sformatf(
              "%0d resets seen, %0d made", tb.u_sb.resets, 1 + rs_resets));
  expect_that(rs_reset_clocks > 0 && rs_quiet_clocks > 0, "output monitors never ran");
  expect_that(rs_noise_pulses > 0, "stimulus: no credit pulse during reset");
  expect_that(rs_in_flight >= 1, "stimulus: no control operation in flight at the reset");
  expect_that(rs_pkts_at_reset >= 2, $sformatf(
              "stimulus: %0d packets in flight at the reset in mid-traffic", rs_pkts_at_reset));
  foreach (RS_MUST_COVER[i])
    expect_that(rp_cov.exists(RS_MUST_COVER[i]), $sformatf(
                "no packet reached: %s", RS_MUST_COVER[i]));
  ops = "";
  foreach (rp_cov[what]) ops = {ops, $sformatf(" %s %0d,", what, rp_cov[what])};
  $display("test: stage results:%s", ops);
  ops = "";
  foreach (rp_ops[kind]) ops = {ops, $sformatf(" %s %0d,", kind, rp_ops[kind])};
  $display("test: control operations:%s", ops);
  $display(
      "test: reset_traffic summary: %0d resets, %0d reset clocks checked, %0d credit pulses in reset, o_irq high at %0d resets, %0d error pokes, %0d register and %0d table reads after reset, %0d notes",
      rs_resets, rs_reset_clocks, rs_noise_pulses, rs_irq_at_reset, rs_pokes, rs_reg_reads,
      rs_table_reads, rs_notes);
  finish(packets);
endtask
