localparam logic [1:0] EH_RESP_OKAY = 2'b00;
localparam int unsigned EH_TABLES = 10;
localparam int unsigned EH_SETTLE = 200;
localparam int unsigned EH_WORDS_ALL = STAGING_WORDS;
localparam int unsigned EH_BAD_CMD_STAGE = 3;
localparam int unsigned EH_BAD_CMD_ROW = 5;
localparam int unsigned EH_BAD_CMD_AD_ROW = 3000;

bit          eh_watch = 1'b0;
bit          eh_short = 1'b0;
bit          eh_traffic = 1'b0;
longint      eh_unclaimed_sent = 0;
longint      eh_bad_hdr_sent = 0;
int unsigned eh_refusals = 0;

// port events, by the edge that samples them
longint      eh_edge_aw = -1;
longint      eh_edge_w = -1;
longint      eh_edge_credit = -1;
longint      eh_edge_irq_rise = -1;
longint      eh_edge_irq_fall = -1;
longint      eh_edge_b = -1;
longint      eh_edge_r = -1;
logic        eh_irq_prev = 1'b0;

always @(posedge tb.clk) begin
  if (eh_watch && tb.rst_n === 1'b1) begin
    tb.u_sb.model.credit_edge(tb.hdr_valid === 1'b1 && tb.hdr_ready === 1'b1,
                              tb.tm_credit === 1'b1);
    if (tb.axil_awvalid === 1'b1 && tb.axil_awready === 1'b1) eh_edge_aw = tb.cycle;
    if (tb.axil_wvalid === 1'b1 && tb.axil_wready === 1'b1) eh_edge_w = tb.cycle;
    if (tb.tm_credit === 1'b1) eh_edge_credit = tb.cycle;
    if (tb.axil_bvalid === 1'b1 && tb.axil_bready === 1'b1) eh_edge_b = tb.cycle;
    if (tb.axil_rvalid === 1'b1 && tb.axil_rready === 1'b1) eh_edge_r = tb.cycle;
    if (tb.irq === 1'b1 && eh_irq_prev !== 1'b1) eh_edge_irq_rise = tb.cycle;
    if (tb.irq === 1'b0 && eh_irq_prev === 1'b1) eh_edge_irq_fall = tb.cycle;
    eh_irq_prev = tb.irq;
  end
end

// background traffic of the loaded program
task automatic eh_traffic_start();
  /*verilator no_inline_task*/
  eh_traffic = 1'b1;
  fork
    while (eh_traffic) begin
      if (tb.u_src.send_q.size() < 8) send_n(8);
      @(posedge tb.clk);
    end
  join_none
endtask

task automatic eh_traffic_stop();
  /*verilator no_inline_task*/
  eh_traffic = 1'b0;
  drain();
endtask

// table sizes and staging words, from the table of tables
function automatic int unsigned eh_table_size(int unsigned id);
  case (id)
    0: return 4096;
    1: return 8;
    2: return 4096;
    3: return 512;
    4: return 256;
    5: return 128;
    6, 7: return 4096;
    8: return 8192;
    default: return 1024;
  endcase
endfunction

function automatic int unsigned eh_table_words(int unsigned id);
  case (id)
    0: return 10;
    1: return 5;
    2: return 8;
    3: return 20;
    4: return 12;
    5: return 22;
    6, 7, 8: return 4;
    default: return 8;
  endcase
endfunction

// random entry data with every valid bit clear, so that no lookup can hit it
function automatic logic [CTRL_DATA_BITS-1:0] eh_entry_data(int unsigned id);
  logic [CTRL_DATA_BITS-1:0] data;
  data = '0;
  for (int i = 0; i < eh_table_words(id); i++) data[32*i+:32] = $urandom;
  case (id)
    0: begin
      data[32*4+31] = 1'b0;
      data[32*9+31] = 1'b0;
    end
    1: data[32*4+31] = 1'b0;
    4: data[32*10+31] = 1'b0;
    5: data[32*20+31] = 1'b0;
    default: ;
  endcase
  return data;
endfunction

function automatic logic [31:0] eh_cmd(int unsigned op, int unsigned stage, int unsigned tbl);
  return (32'(stage) << CMD_STAGE_LSB) | (32'(tbl) << CMD_TABLE_LSB) | (32'(op) << CMD_OP_LSB);
endfunction

task automatic eh_settle();
  /*verilator no_inline_task*/
  tb.u_drv.wait_cmd_idle();
  repeat (EH_SETTLE) @(posedge tb.clk);
endtask

// status, every counter and o_irq against the model
task automatic eh_check(input string where);
  /*verilator no_inline_task*/
  logic [31:0] value;
  err_source_e source;
  tb.u_drv.rd(GLOBAL_BASE + 20'(REG_ERR_STATUS), value);
  expect_that(value == 32'(tb.u_sb.model.err_status), $sformatf(
              "%s: ERR_STATUS %02h, expected %02h", where, value, tb.u_sb.model.err_status));
  for (int i = 0; i < ERR_SOURCES; i++) begin
    source = err_source_e'(i);
    if (source == ESRC_DIGEST_DROP) continue;
    tb.u_drv.rd(GLOBAL_BASE + 20'(err_counter_offset(source)), value);
    expect_that(value == tb.u_sb.model.err_count[i], $sformatf(
                "%s: counter of %s %0d, expected %0d",
                where,
                source.name(),
                value,
                tb.u_sb.model.err_count[i]
                ));
  end
  repeat (2) @(posedge tb.clk);
  expect_that(tb.irq === tb.u_sb.model.irq(), $sformatf(
              "%s: o_irq %b, ERR_STATUS %02h IRQ_EN %02h",
              where,
              tb.irq,
              tb.u_sb.model.err_status,
              tb.u_sb.model.irq_en
              ));
endtask

task automatic eh_clear_all();
  /*verilator no_inline_task*/
  tb.u_drv.wr(GLOBAL_BASE + 20'(REG_ERR_STATUS), 32'h7F);
  tb.u_drv.wr(GLOBAL_BASE + 20'(EREG_CLEAR), 32'h7F);
endtask

// an access answered as the model decodes it, SLVERR counted as a bad access
task automatic eh_write(input logic [19:0] addr, input logic [31:0] data,
                        input logic [3:0] strb = 4'hF);
  /*verilator no_inline_task*/
  bit okay;
  okay = tb.u_sb.model.reg_okay(addr, 1'b1, strb);
  tb.u_drv.wr_expect(addr, data, strb, okay ? EH_RESP_OKAY : RESP_SLVERR);
  if (!okay) tb.u_sb.model.raise_error(ESRC_BAD_ACCESS);
endtask

task automatic eh_read(input logic [19:0] addr);
  /*verilator no_inline_task*/
  logic [31:0] data;
  logic [ 1:0] resp;
  logic [31:0] mask;
  bit          okay;
  okay = tb.u_sb.model.reg_okay(addr, 1'b0);
  tb.u_axil.read(addr, data, resp);
  expect_that(resp == (okay ? EH_RESP_OKAY : RESP_SLVERR), $sformatf(
              "read %05h answered %0d, expected %0d", addr, resp,
              okay ? EH_RESP_OKAY : RESP_SLVERR));
  if (!okay) tb.u_sb.model.raise_error(ESRC_BAD_ACCESS);
  else if (tb.u_sb.model.reg_predictable(addr))
    expect_that(data == tb.u_sb.model.reg_read(addr), $sformatf(
                "read %05h gave %08h, expected %08h", addr, data, tb.u_sb.model.reg_read(addr)));
  else if (tb.u_sb.model.reg_access(addr, mask) == REG_WO)
    expect_that(data == 32'h0, $sformatf("write-only %05h read as %08h", addr, data));
endtask

// in-range rows of one table: a few with fresh data, then read back against the model
task automatic eh_rows_fill(input int unsigned stage, input int unsigned id,
                            input int unsigned rows[$]);
  /*verilator no_inline_task*/
  foreach (rows[i]) begin
    tb.u_drv.table_write(stage, table_e'(id), 16'(rows[i]), eh_entry_data(id), eh_table_words(id));
  end
endtask

task automatic eh_rows_check(input int unsigned stage, input int unsigned id,
                             input int unsigned rows[$]);
  /*verilator no_inline_task*/
  logic [CTRL_DATA_BITS-1:0] data;
  foreach (rows[i])
    tb.u_drv.table_read(stage, table_e'(id), 16'(rows[i]), eh_table_words(id), 1'b0, data);
endtask

// free exact rows and stash entries, as the driver placed the program's keys
function automatic bit eh_exact_free(int unsigned stage, int unsigned addr);
  int unsigned  way;
  int unsigned  row;
  exact_entry_t entry0;
  exact_entry_t entry1;
  way = addr / EXACT_ROWS;
  row = addr % EXACT_ROWS;
  entry0 = tb.u_drv.exact_get(stage, way, row, 0);
  entry1 = tb.u_drv.exact_get(stage, way, row, 1);
  return !entry0.valid && !entry1.valid;
endfunction

function automatic bit eh_stash_free(int unsigned stage, int unsigned addr);
  exact_entry_t entry;
  entry = tb.u_drv.stash_get(stage, addr / STASH_ENTRIES, addr % STASH_ENTRIES);
  return !entry.valid;
endfunction

// rows that a command past the end could reach if its address were cut, and the commands
function automatic void eh_plan(input int unsigned stage, input int unsigned id,
                                input int unsigned pass, output int unsigned rows[$],
                                output int unsigned past[$]);
  int unsigned size;
  int unsigned alias_row;
  size = eh_table_size(id);
  rows.delete();
  past.delete();
  if (id == 3) begin
    // actions 30 and 31 are used by no entry
    for (int action = 30; action < 32; action++) begin
      if (eh_short && action != 30 + pass) continue;
      rows.push_back(action * 16 + 0);
      rows.push_back(action * 16 + 1);
      rows.push_back(action * 16 + 13);
      past.push_back(action * 16 + 14);
      past.push_back(action * 16 + 15);
    end
    past.push_back(size);
    past.push_back(size + 31 * 16);
    past.push_back(16'hFFFF);
    return;
  end
  do begin
    alias_row = $urandom_range(size - 2, size / 2);
  end while ((id == 0 && !eh_exact_free(
      stage, alias_row
  )) || (id == 1 && !eh_stash_free(
      stage, alias_row
  )));
  rows.push_back(alias_row);
  if ((id != 0 || eh_exact_free(stage, size - 1)) && (id != 1 || eh_stash_free(stage, size - 1)))
    rows.push_back(size - 1);
  // the first address past the end, which a cut address turns into row 0
  if ((id != 0 || eh_exact_free(stage, 0)) && (id != 1 || eh_stash_free(stage, 0)))
    rows.push_back(0);
  past.push_back(size);
  past.push_back(size + alias_row);
  past.push_back(16'hFFFF);
endfunction

// write, read and read-and-clear past the end of each table of one stage. A short run gives
// the even tables to its first stage and the odd ones to its second.
task automatic eh_unclaimed_stage(input int unsigned stage, input int unsigned pass);
  /*verilator no_inline_task*/
  int unsigned rows[$];
  int unsigned past[$];
  logic [CTRL_DATA_BITS-1:0] data;
  logic [31:0] status;
  int unsigned words;
  int unsigned clears;
  clears = eh_short ? 1 : 2;
  for (int id = 0; id < EH_TABLES; id++) begin
    if (eh_short && id % 2 != pass) continue;
    eh_plan(stage, id, pass, rows, past);
    eh_rows_fill(stage, id, rows);
    foreach (past[i]) begin
      tb.u_drv.table_write(stage, table_e'(id), 16'(past[i]), eh_entry_data(id), eh_table_words(id
                           ));
      eh_unclaimed_sent++;
      if (i == 0) begin
        eh_settle();
        tb.u_drv.rd(GLOBAL_BASE + 20'(REG_CMD_STATUS), status);
        expect_that(status == 32'h2, $sformatf(
                    "stage %0d table %0d write to %0h past the end: CMD_STATUS %0h, expected 2",
                    stage,
                    id,
                    past[i],
                    status
                    ));
      end

      // staging full of data, so that the zeros of the answer are seen
      words = (i == 0) ? EH_WORDS_ALL : eh_table_words(id);
      for (int w = 0; w < words; w++) tb.u_drv.staging_write(w, $urandom | 32'h1);
      tb.u_drv.table_read(stage, table_e'(id), 16'(past[i]), words, 1'b0, data);
      eh_unclaimed_sent++;
      if (i < clears) begin
        for (int w = 0; w < words; w++) tb.u_drv.staging_write(w, $urandom | 32'h1);
        tb.u_drv.table_read(stage, table_e'(id), 16'(past[i]), words, 1'b1, data);
        eh_unclaimed_sent++;
      end
    end
    eh_rows_check(stage, id, rows);
  end
  eh_settle();
  tb.u_drv.rd_expect(GLOBAL_BASE + 20'(REG_CMD_STATUS), 32'h0);
  expect_that(tb.u_sb.model.err_count[ESRC_UNCLAIMED] == eh_unclaimed_sent, $sformatf(
              "model counted %0d unclaimed slots, %0d commands sent past the end",
              tb.u_sb.model.err_count[ESRC_UNCLAIMED],
              eh_unclaimed_sent
              ));
  eh_check($sformatf("unclaimed commands of stage %0d", stage));
  $display("test: unclaimed commands of stage %0d done at clock %0d", stage, tb.cycle);
endtask

// commands whose op, table or stage is not listed
task automatic eh_bad_command(input int unsigned op, input int unsigned stage,
                              input int unsigned tbl, input logic [15:0] addr);
  /*verilator no_inline_task*/
  logic [31:0] status;
  tb.u_drv.wr(GLOBAL_BASE + 20'(REG_CMD_ADDR), 32'(addr));
  tb.u_drv.wr_expect(GLOBAL_BASE + 20'(REG_CMD), eh_cmd(op, stage, tbl), 4'hF, RESP_SLVERR);
  tb.u_sb.model.raise_error(ESRC_BAD_CMD);
  tb.u_drv.rd(GLOBAL_BASE + 20'(REG_CMD_STATUS), status);
  expect_that(
      status == 32'h0, $sformatf(
      "CMD_STATUS %0h after a bad command op %0d stage %0d table %0d", status, op, stage, tbl));
endtask

task automatic eh_bad_commands();
  /*verilator no_inline_task*/
  longint slots_before;
  longint flips_before;
  int unsigned rows[$];
  rows = '{EH_BAD_CMD_ROW};

  // rows a mis-decoded command could reach
  for (int id = 0; id < EH_TABLES; id++) eh_rows_fill(EH_BAD_CMD_STAGE, id, rows);
  for (int s = 0; s < NUM_STAGES; s++) tb.u_drv.ad_write(s, EH_BAD_CMD_AD_ROW, eh_entry_data(2));
  for (int w = 0; w < EH_WORDS_ALL; w++) tb.u_drv.staging_write(w, $urandom | 32'h1);
  eh_settle();
  slots_before = tb.u_sb.ctrl_slots;
  flips_before = tb.u_sb.flips;

  for (int id = 0; id < EH_TABLES; id++) begin
    eh_bad_command(0, EH_BAD_CMD_STAGE, id, 16'(EH_BAD_CMD_ROW));
    eh_bad_command(5, EH_BAD_CMD_STAGE, id, 16'(EH_BAD_CMD_ROW));
    eh_bad_command(6, EH_BAD_CMD_STAGE, id, 16'(EH_BAD_CMD_ROW));
    eh_bad_command(7, EH_BAD_CMD_STAGE, id, 16'(EH_BAD_CMD_ROW));
  end
  for (int id = EH_TABLES; id < 16; id++) begin
    eh_bad_command(OP_WRITE, EH_BAD_CMD_STAGE, id, 16'(EH_BAD_CMD_ROW));
    eh_bad_command(OP_READ, EH_BAD_CMD_STAGE, id, 16'(EH_BAD_CMD_ROW));
    eh_bad_command(OP_READ_CLEAR, EH_BAD_CMD_STAGE, id, 16'(EH_BAD_CMD_ROW));
  end
  for (int s = NUM_STAGES; s < 16; s++) begin
    eh_bad_command(OP_WRITE, s, TBL_ACTION_DATA, 16'(EH_BAD_CMD_AD_ROW));
    eh_bad_command(OP_READ_CLEAR, s, TBL_ACTION_DATA, 16'(EH_BAD_CMD_AD_ROW));
    eh_bad_command(OP_READ, s, TBL_COUNTER, 16'(EH_BAD_CMD_ROW));
  end

  eh_settle();
  expect_that(tb.u_sb.ctrl_slots == slots_before && tb.u_sb.flips == flips_before, $sformatf(
              "%0d control slots and %0d flips entered the pipeline on bad commands",
              tb.u_sb.ctrl_slots - slots_before,
              tb.u_sb.flips - flips_before
              ));
  for (int id = 0; id < EH_TABLES; id++) eh_rows_check(EH_BAD_CMD_STAGE, id, rows);
  rows = '{EH_BAD_CMD_AD_ROW};
  for (int s = 0; s < NUM_STAGES; s++) eh_rows_check(s, TBL_ACTION_DATA, rows);
  eh_check("bad commands");
endtask

// RW registers at the places a hole could alias to, against the model
task automatic eh_alias_check(input logic [19:0] base, input logic [11:0] hole);
  /*verilator no_inline_task*/
  logic [11:0] masks[$];
  masks = '{12'h7FF, 12'h3FF, 12'h1FF, 12'h0FF, 12'h07F, 12'h03F, 12'h01F};
  foreach (masks[i]) begin
    logic [19:0] addr;
    addr = base + 20'(hole & masks[i]);
    if (tb.u_sb.model.reg_predictable(addr) && tb.u_sb.model.reg_okay(addr, 1'b1))
      tb.u_drv.rd_model(addr);
  end
endtask

task automatic eh_hole(input logic [19:0] base, input logic [11:0] offset);
  /*verilator no_inline_task*/
  eh_read(base + 20'(offset));
  eh_write(base + 20'(offset), $urandom);
  eh_read(base + 20'(offset) + 20'h1);
endtask

// holes of every block, and addresses outside every unit
task automatic eh_holes();
  /*verilator no_inline_task*/
  logic [11:0] global_holes[$];
  logic [11:0] stage_holes[$];
  logic [11:0] parser_holes[$];
  logic [11:0] deparser_holes[$];
  logic [11:0] digest_holes[$];
  logic [19:0] outside[$];
  longint slots_before;
  global_holes = '{
      12'h040,
      12'h0FC,
      12'h10C,
      12'h1FC,
      12'h260,
      12'hFFC,
      12'(32'h040 + 4 * $urandom_range(47, 1)),
      12'(32'h260 + 4 * $urandom_range(800, 1))
  };
  stage_holes = '{
      12'h030,
      12'h03C,
      12'h120,
      12'h13C,
      12'h148,
      12'h17C,
      12'h18C,
      12'h19C,
      12'h1AC,
      12'h1BC,
      12'h1C0,
      12'h1FC,
      12'h220,
      12'h23C,
      12'h2C0,
      12'h7FC,
      12'h808,
      12'h83C,
      12'h880,
      12'hFFC
  };
  parser_holes = '{12'h004, 12'h0FC, 12'h150, 12'h17C, 12'h188, 12'hFFC};
  deparser_holes = '{12'h200, 12'h204, 12'hFFC};
  digest_holes = '{12'h214, 12'h7FC, 12'hFFC};
  outside = '{
      20'h01000,
      20'h0F000,
      20'h11000,
      20'h1FFFC,
      20'h2C000,
      20'h2C00C,
      20'h2F004,
      20'h30000,
      20'h80000,
      20'hDF000,
      20'hE1000,
      20'hEFFFC,
      20'hF1000,
      20'hF1200,
      20'hFFFFC
  };
  slots_before = tb.u_sb.ctrl_slots;

  foreach (global_holes[i]) eh_hole(GLOBAL_BASE, global_holes[i]);
  foreach (global_holes[i]) eh_alias_check(GLOBAL_BASE, global_holes[i]);

  // the edges of every hole in stage 7, one place in each hole in every stage
  foreach (stage_holes[i]) eh_hole(tb.u_drv.stage_addr(7, 12'h000), stage_holes[i]);
  foreach (stage_holes[i]) eh_alias_check(tb.u_drv.stage_addr(7, 12'h000), stage_holes[i]);
  for (int s = 0; s < NUM_STAGES; s++) begin
    logic [11:0] picks[$];
    picks = '{
        12'(32'h030 + 4 * $urandom_range(3, 0)),
        12'(32'h120 + 4 * $urandom_range(7, 0)),
        12'(32'h148 + 4 * $urandom_range(13, 0)),
        12'(32'h18C + 16 * $urandom_range(3, 0)),
        12'(32'h1C0 + 4 * $urandom_range(15, 0)),
        12'(32'h220 + 4 * $urandom_range(7, 0)),
        12'(32'h2C0 + 4 * $urandom_range(335, 0)),
        12'(32'h808 + 4 * $urandom_range(13, 0)),
        12'(32'h880 + 4 * $urandom_range(479, 0))
    };
    foreach (picks[i]) begin
      eh_read(tb.u_drv.stage_addr(s, picks[i]));
      eh_write(tb.u_drv.stage_addr(s, picks[i]), $urandom);
    end
    if (s == 0 || s == NUM_STAGES - 1) begin
      foreach (picks[i]) eh_alias_check(tb.u_drv.stage_addr(s, 12'h000), picks[i]);
    end
  end
  foreach (parser_holes[i]) eh_hole(PARSER_BASE, parser_holes[i]);
  foreach (parser_holes[i]) eh_alias_check(PARSER_BASE, parser_holes[i]);
  foreach (deparser_holes[i]) eh_hole(DEPARSER_BASE, deparser_holes[i]);
  foreach (deparser_holes[i]) eh_alias_check(DEPARSER_BASE, deparser_holes[i]);
  foreach (digest_holes[i]) eh_hole(DIGEST_BASE, digest_holes[i]);
  foreach (digest_holes[i]) eh_alias_check(DIGEST_BASE, digest_holes[i]);
  foreach (outside[i]) begin
    eh_read(outside[i]);
    eh_write(outside[i], $urandom);
  end

  // where the units outside the map would alias
  for (int s = 0; s < NUM_STAGES; s++) begin
    tb.u_drv.rd_model(tb.u_drv.stage_addr(s, SREG_TABLE_CTRL));
    tb.u_drv.rd_model(tb.u_drv.stage_addr(s, SREG_EXACT_KEY));
    tb.u_drv.rd_model(tb.u_drv.stage_addr(s, SREG_MISS_ACTION));
  end
  tb.u_drv.rd_model(PARSER_BASE + 20'(PREG_CFG));
  tb.u_drv.rd_model(DEPARSER_BASE + 20'(DREG_EMIT));
  tb.u_drv.rd_model(DIGEST_BASE + 20'(GREG_FIELD));
  tb.u_drv.rd_model(DIGEST_BASE + 20'(GREG_RATE));
  tb.u_drv.rd_model(GLOBAL_BASE + 20'(REG_CTRL));
  tb.u_drv.rd_model(GLOBAL_BASE + 20'(REG_IRQ_EN));

  // address bits 1:0 are ignored
  tb.u_drv.rd_expect(GLOBAL_BASE + 20'(REG_ID) + 20'h3, ID_VALUE);
  tb.u_drv.wr(GLOBAL_BASE + 20'(REG_CMD_ADDR) + 20'h2, 32'h0000_1234);
  tb.u_drv.rd_model(GLOBAL_BASE + 20'(REG_CMD_ADDR) + 20'h1);

  // write-only registers read as zero
  eh_read(GLOBAL_BASE + 20'(EREG_CLEAR));
  eh_read(PARSER_BASE + 20'(PREG_COMMIT));
  eh_read(PARSER_BASE + 20'(PREG_LOAD));

  eh_settle();
  expect_that(tb.u_sb.ctrl_slots == slots_before, $sformatf(
              "%0d control slots entered the pipeline on accesses to holes",
              tb.u_sb.ctrl_slots - slots_before
              ));
  eh_check("holes");
endtask

// CMD with partial strobes is answered while a read is outstanding, not held
task automatic eh_strobe_while_busy();
  /*verilator no_inline_task*/
  logic [31:0] status;
  logic [31:0] word;
  read_ret_t expected;
  tb.u_drv.command(OP_READ, 2, TBL_ACTION_DATA, 16'd105);
  eh_write(GLOBAL_BASE + 20'(REG_CMD), eh_cmd(OP_WRITE, 2, TBL_ACTION_DATA), 4'h3);
  tb.u_drv.rd(GLOBAL_BASE + 20'(REG_CMD_STATUS), status);
  expect_that(status[0], "a write of CMD with partial strobes was held until the read returned");

  // the read's own answer
  tb.u_drv.wait_cmd_idle();
  for (int i = 0; i < STAGING_WORDS; i++) tb.u_drv.staging_known[i] = 1'b0;
  expect_that(tb.u_sb.read_q.size() == 1, $sformatf(
              "%0d read slots seen for one read", tb.u_sb.read_q.size()));
  if (tb.u_sb.read_q.size() != 0) begin
    expected = tb.u_sb.read_q.pop_front();
    for (int i = 0; i < AD_W / 32; i++) begin
      tb.u_drv.rd(GLOBAL_BASE + 20'(REG_STAGING) + 20'(4 * i), word);
      expect_that(word == expected.data[32*i+:32], $sformatf(
                  "action data read word %0d: %08h, expected %08h", i, word, expected.data[32*i+:32]
                  ));
    end
  end
endtask

// wstrb other than 4'hF on registers of every kind
task automatic eh_strobes();
  /*verilator no_inline_task*/
  logic [19:0] targets[$];
  logic [3:0] strobes[$];
  longint slots_before;
  targets = '{
      GLOBAL_BASE + 20'(REG_CTRL),
      GLOBAL_BASE + 20'(REG_IRQ_EN),
      GLOBAL_BASE + 20'(REG_CMD_ADDR),
      GLOBAL_BASE + 20'(REG_STAGING) + 20'h00C,
      tb.u_drv.stage_addr(5, SREG_MISS_ACTION),
      tb.u_drv.stage_addr(5, SREG_TERN_RANGE),
      tb.u_drv.stage_addr(5, SREG_SALU + 12'h004),
      tb.u_drv.stage_addr(5, SREG_DEPENDENCY),
      PARSER_BASE + 20'(PREG_CFG),
      PARSER_BASE + 20'(PREG_STAGING) + 20'h008,
      DEPARSER_BASE + 20'(DREG_EMIT) + 20'h1FC,
      DIGEST_BASE + 20'(GREG_RATE),
      DIGEST_BASE + 20'(GREG_FIELD) + 20'h044
  };
  strobes = '{4'h0, 4'h1, 4'h3, 4'h7, 4'h8, 4'hE};
  slots_before = tb.u_sb.ctrl_slots;

  // under traffic, so that CTRL.deep and DEPENDENCY would be refused with all strobes
  foreach (targets[i]) begin
    foreach (strobes[k]) eh_write(targets[i], ~tb.u_sb.model.reg_read(targets[i]), strobes[k]);
    tb.u_drv.rd_model(targets[i]);
  end

  // registers with a side effect: a command, a W1C, a counter clear, a parser commit
  eh_write(GLOBAL_BASE + 20'(REG_CMD), eh_cmd(OP_READ, 2, TBL_ACTION_DATA), 4'h7);
  eh_write(GLOBAL_BASE + 20'(REG_CMD), eh_cmd(OP_WRITE, 2, TBL_ACTION_DATA), 4'h1);
  eh_write(GLOBAL_BASE + 20'(REG_CMD), eh_cmd(6, 14, 11), 4'h7);
  eh_write(GLOBAL_BASE + 20'(REG_ERR_STATUS), 32'h7F, 4'h1);
  eh_write(GLOBAL_BASE + 20'(EREG_CLEAR), 32'h7F, 4'hE);
  eh_write(GLOBAL_BASE + 20'(EREG_CLEAR), 32'h7F, 4'h1);
  tb.u_drv.wr(PARSER_BASE + 20'(PREG_STAGING), 32'h0000_1234);
  eh_write(PARSER_BASE + 20'(PREG_COMMIT), 32'h0000_00F7, 4'h1);
  tb.u_drv.parser_load(8'hF7);
  tb.u_drv.rd_model(PARSER_BASE + 20'(PREG_STAGING));

  // strobes on a read-only register and on a hole count once each
  eh_write(GLOBAL_BASE + 20'(REG_PKT_IN), 32'h0, 4'h3);
  eh_write(GLOBAL_BASE + 20'h0C0, 32'h0, 4'h3);

  eh_settle();
  expect_that(tb.u_sb.ctrl_slots == slots_before, $sformatf(
              "%0d control slots entered the pipeline on writes with partial strobes",
              tb.u_sb.ctrl_slots - slots_before
              ));
  eh_strobe_while_busy();
  eh_check("partial strobes");
endtask

// writes to every read-only register, with no traffic, so that their values hold still
task automatic eh_read_only();
  /*verilator no_inline_task*/
  logic [19:0] regs[$];
  logic [31:0] snapshot[$];
  logic [31:0] value;
  regs = '{
      GLOBAL_BASE + 20'(REG_ID),
      GLOBAL_BASE + 20'(REG_STATUS),
      GLOBAL_BASE + 20'(REG_REFUSED),
      GLOBAL_BASE + 20'(REG_CREDITS),
      GLOBAL_BASE + 20'(REG_IN_FLIGHT),
      GLOBAL_BASE + 20'(REG_PKT_IN),
      GLOBAL_BASE + 20'(REG_PKT_OUT),
      GLOBAL_BASE + 20'(EREG_UNCLAIMED),
      GLOBAL_BASE + 20'(EREG_CREDIT_OVF),
      GLOBAL_BASE + 20'(EREG_BAD_HDR),
      GLOBAL_BASE + 20'(EREG_BAD_CMD),
      GLOBAL_BASE + 20'(REG_CMD_STATUS),
      DIGEST_BASE + 20'(GREG_SENT),
      DIGEST_BASE + 20'(GREG_DROP_TOKEN),
      DIGEST_BASE + 20'(GREG_DROP_FULL)
  };
  for (int s = 0; s < NUM_STAGES; s++) regs.push_back(tb.u_drv.stage_addr(s, SREG_STATUS));

  // the values software expects, then every write refused
  tb.u_drv.rd(GLOBAL_BASE + 20'(REG_PKT_IN), value);
  expect_that(value == 32'(tb.u_sb.pkts_in), $sformatf(
              "PKT_IN %0d, expected %0d", value, tb.u_sb.pkts_in));
  tb.u_drv.rd(GLOBAL_BASE + 20'(REG_CREDITS), value);
  expect_that(value == 32'(tb.u_sb.model.credits), $sformatf(
              "CREDITS %0d, expected %0d", value, tb.u_sb.model.credits));
  tb.u_drv.rd_expect(GLOBAL_BASE + 20'(REG_IN_FLIGHT), 32'h0);
  repeat (50) @(posedge tb.clk);
  foreach (regs[i]) begin
    tb.u_drv.rd(regs[i], value);
    snapshot.push_back(value);
  end
  foreach (regs[i]) begin
    eh_write(regs[i], ~snapshot[i]);
    eh_write(regs[i], 32'h0);
  end
  eh_write(GLOBAL_BASE + 20'(EREG_BAD_ACCESS), 32'h0);
  eh_write(GLOBAL_BASE + 20'(EREG_BAD_ACCESS), 32'hFFFF);
  foreach (regs[i]) begin
    tb.u_drv.rd(regs[i], value);
    expect_that(value == snapshot[i], $sformatf(
                "read-only %05h changed from %08h to %08h by writes", regs[i], snapshot[i], value));
  end

  // clipped takes no write, and follows the first and count written beside it
  begin
    logic [19:0] addr;
    logic [31:0] saved;
    addr = tb.u_drv.stage_addr(4, SREG_TERN_RANGE);
    tb.u_drv.rd(addr, saved);
    eh_write(addr, 32'h0001_0000);
    tb.u_drv.rd_model(addr);
    eh_write(addr, 32'h0001_FFFF);
    tb.u_drv.rd_model(addr);
    eh_write(addr, saved & 32'h0000_FFFF);
    tb.u_drv.rd_model(addr);
  end
  eh_check("writes to read-only registers");
endtask

// errors in the same edge: a header and a credit, and credits past the maximum
task automatic eh_credit_overflow(input int unsigned extra);
  /*verilator no_inline_task*/
  int unsigned grant;
  grant = CREDITS_MAX - tb.u_sb.model.credits + extra;
  @(negedge tb.clk);
  tb.u_tm.free_places += grant;
  repeat (grant + 20) @(posedge tb.clk);
endtask

task automatic eh_credits_and_headers();
  /*verilator no_inline_task*/
  logic [31:0] value;
  int unsigned overflows;
  overflows = tb.u_sb.model.err_count[ESRC_CREDIT_OVF];
  eh_credit_overflow(9);
  tb.u_drv.rd_expect(GLOBAL_BASE + 20'(REG_CREDITS), 32'(CREDITS_MAX));
  expect_that(tb.u_sb.model.err_count[ESRC_CREDIT_OVF] == overflows + 9, $sformatf(
              "model counted %0d credit overflows, 9 driven",
              tb.u_sb.model.err_count[ESRC_CREDIT_OVF] - overflows
              ));
  eh_check("credit overflow");

  // full credits under traffic, the TM returning one for each packet, and bad headers
  for (int i = 0; i < 400; i++) begin
    hdr_in_t h;
    h = u_prog.mixed_packet();
    case (i % 7)
      0: h.byte_count = 9'd0;
      1: h.byte_count = 9'($urandom_range(511, 257));
      2: begin
        h.pkt_len = 14'($urandom_range(60, 1));
        h.byte_count = 9'(h.pkt_len + 1 + $urandom_range(100, 0));
      end
      default: ;
    endcase
    if (tb.u_sb.model.bad_header(h)) eh_bad_hdr_sent++;
    send(h);
  end
  drain();
  repeat (EH_SETTLE) @(posedge tb.clk);
  expect_that(tb.u_sb.model.err_count[ESRC_BAD_HDR] == eh_bad_hdr_sent, $sformatf(
              "model counted %0d bad headers, %0d sent",
              tb.u_sb.model.err_count[ESRC_BAD_HDR],
              eh_bad_hdr_sent
              ));
  tb.u_drv.rd(GLOBAL_BASE + 20'(REG_CREDITS), value);
  expect_that(value == 32'(tb.u_sb.model.credits), $sformatf(
              "CREDITS %0d, expected %0d", value, tb.u_sb.model.credits));
  eh_check("bad headers");
endtask

// one error of a source
task automatic eh_raise(input err_source_e source);
  /*verilator no_inline_task*/
  case (source)
    ESRC_REFUSED: begin
      logic [19:0] addr;
      addr = (eh_refusals % 2 == 0) ? GLOBAL_BASE + 20'(REG_CTRL) :
          tb.u_drv.stage_addr(6, SREG_DEPENDENCY);
      tb.u_drv.wr_expect(addr, ~tb.u_sb.model.reg_read(addr), 4'hF, RESP_SLVERR);
      tb.u_drv.rd_model(addr);
      tb.u_sb.model.raise_error(ESRC_REFUSED);
      eh_refusals++;
    end
    ESRC_UNCLAIMED: begin
      tb.u_drv.table_write(4, TBL_METER, 16'd1024, eh_entry_data(9), 8);
      eh_unclaimed_sent++;
    end
    ESRC_CREDIT_OVF: eh_credit_overflow(1);
    ESRC_BAD_HDR: begin
      hdr_in_t h;
      h = u_prog.mixed_packet();
      h.byte_count = 9'd0;
      eh_bad_hdr_sent++;
      send(h);
      drain();
    end
    ESRC_DIGEST_DROP: begin
      logic [31:0] drops_before;
      logic [31:0] drops_after;
      tb.u_drv.rd(DIGEST_BASE + 20'(GREG_DROP_TOKEN), drops_before);
      tb.u_drv.wr(DIGEST_BASE + 20'(GREG_BURST), 32'h0);
      for (int i = 0; i < 40; i++) begin
        pkt_desc_t d;
        d = u_prog.base_desc();
        d.proto = 8'd17;
        d.dst_ip = u_prog.ips[3*$urandom_range(14, 0)+1+i%2];
        send(u_prog.packet(d));
      end
      drain();
      tb.u_drv.rd(DIGEST_BASE + 20'(GREG_DROP_TOKEN), drops_after);
      expect_that(
          drops_after - drops_before >= 24, $sformatf(
          "%0d of 40 digest records dropped with a bucket cap of zero", drops_after - drops_before
          ));
      tb.u_drv.wr(DIGEST_BASE + 20'(GREG_BURST), 32'd16);
      tb.u_sb.model.raise_error(ESRC_DIGEST_DROP);
    end
    ESRC_BAD_CMD: begin
      tb.u_drv.wr_expect(GLOBAL_BASE + 20'(REG_CMD), eh_cmd(6, 1, 2), 4'hF, RESP_SLVERR);
      tb.u_sb.model.raise_error(ESRC_BAD_CMD);
    end
    default: eh_read(GLOBAL_BASE + 20'h044);
  endcase
  eh_settle();
endtask

// ERR_CLEAR bit 4 has no counter in the global block and leaves the digest unit's alone
task automatic eh_digest_clear();
  /*verilator no_inline_task*/
  logic [31:0] drops[2];
  tb.u_drv.rd(DIGEST_BASE + 20'(GREG_DROP_TOKEN), drops[0]);
  tb.u_drv.rd(DIGEST_BASE + 20'(GREG_DROP_FULL), drops[1]);
  tb.u_drv.wr(GLOBAL_BASE + 20'(EREG_CLEAR), 32'(1 << ESRC_DIGEST_DROP));
  tb.u_drv.rd_expect(DIGEST_BASE + 20'(GREG_DROP_TOKEN), drops[0]);
  tb.u_drv.rd_expect(DIGEST_BASE + 20'(GREG_DROP_FULL), drops[1]);
endtask

// o_irq for each source with its enable off and on, W1C and the counter clear
task automatic eh_irq_sources();
  /*verilator no_inline_task*/
  for (int i = 0; i < ERR_SOURCES; i++) begin
    err_source_e source;
    logic [6:0] bit_mask;
    source   = err_source_e'(i);
    bit_mask = 7'(1 << i);
    eh_clear_all();
    eh_check($sformatf("%s, cleared", source.name()));

    tb.u_drv.wr(GLOBAL_BASE + 20'(REG_IRQ_EN), 32'(~bit_mask));
    eh_raise(source);
    expect_that(tb.u_sb.model.err_status == bit_mask, $sformatf(
                "model status %02h after one %s", tb.u_sb.model.err_status, source.name()));
    eh_check($sformatf("%s, enable off", source.name()));
    tb.u_drv.wr(GLOBAL_BASE + 20'(REG_IRQ_EN), 32'(bit_mask));
    tb.u_drv.rd_model(GLOBAL_BASE + 20'(REG_IRQ_EN));
    eh_check($sformatf("%s, enable on", source.name()));

    // W1C of the others, then of the bit itself, leaving the counter
    tb.u_drv.wr(GLOBAL_BASE + 20'(REG_ERR_STATUS), 32'(~bit_mask));
    eh_check($sformatf("%s, other bits cleared", source.name()));
    tb.u_drv.wr(GLOBAL_BASE + 20'(REG_ERR_STATUS), 32'(bit_mask));
    eh_check($sformatf("%s, cleared by W1C", source.name()));
    eh_raise(source);
    eh_raise(source);
    eh_check($sformatf("%s, raised twice", source.name()));

    // counter clears of the others, then of its own, leaving the bit
    tb.u_drv.wr(GLOBAL_BASE + 20'(EREG_CLEAR), 32'(~bit_mask));
    eh_check($sformatf("%s, other counters cleared", source.name()));
    if (source == ESRC_DIGEST_DROP) eh_digest_clear();
    else tb.u_drv.wr(GLOBAL_BASE + 20'(EREG_CLEAR), 32'(bit_mask));
    eh_check($sformatf("%s, counter cleared", source.name()));
    tb.u_drv.wr(GLOBAL_BASE + 20'(REG_IRQ_EN), 32'h0);
    eh_check($sformatf("%s, all enables off", source.name()));
  end
  eh_clear_all();
  tb.u_drv.wr(GLOBAL_BASE + 20'(REG_IRQ_EN), 32'h7F);
  eh_check("every source cleared");
endtask

// a bad read and a bad write of holes, each started its lag in clocks after one falling edge,
// and the edges of their answers from that edge; a negative lag leaves the access out
task automatic eh_bad_pair(input int read_lag, input int write_lag, output longint read_edge,
                           output longint write_edge);
  /*verilator no_inline_task*/
  longint base;
  logic [31:0] data;
  logic [1:0] rresp;
  logic [1:0] wresp;
  rresp = RESP_SLVERR;
  wresp = RESP_SLVERR;
  read_edge = -1;
  write_edge = -1;
  @(negedge tb.clk);
  base = tb.cycle;
  fork
    begin
      if (read_lag >= 0) begin
        repeat (read_lag) @(negedge tb.clk);
        tb.u_axil.read(GLOBAL_BASE + 20'h060, data, rresp);
        tb.u_sb.model.raise_error(ESRC_BAD_ACCESS);
      end
    end
    begin
      if (write_lag >= 0) begin
        repeat (write_lag) @(negedge tb.clk);
        tb.u_axil.write(GLOBAL_BASE + 20'h064, 32'h1, 4'hF, wresp);
        tb.u_sb.model.raise_error(ESRC_BAD_ACCESS);
      end
    end
  join

  // The edges are read half a clock after the last handshake, because the master's task can
  // return in that edge before the monitor has recorded it.
  @(negedge tb.clk);
  if (read_lag >= 0) read_edge = eh_edge_r - base;
  if (write_lag >= 0) write_edge = eh_edge_b - base;
  expect_that(rresp == RESP_SLVERR && wresp == RESP_SLVERR, $sformatf(
              "read and write of holes answered %0d and %0d", rresp, wresp));
endtask

// a bad read and a bad write brought to one answer clock, first by starting the slower one
// earlier by the difference of their answer times alone, then by holding both ready signals
// low until both answers wait
task automatic eh_answers_met(output int unsigned met);
  /*verilator no_inline_task*/
  longint read_alone;
  longint write_alone;
  longint read_edge;
  longint write_edge;
  longint unused;
  longint lead;
  int unsigned waited;
  met = 0;
  tb.u_axil.max_delay = 0;
  tb.u_axil.ready_pct = 100;

  // answer edges of each alone
  eh_bad_pair(0, -1, read_alone, unused);
  eh_bad_pair(-1, 0, unused, write_alone);
  lead = write_alone - read_alone;
  eh_bad_pair(lead > 0 ? int'(lead) : 0, lead < 0 ? int'(-lead) : 0, read_edge, write_edge);
  $display("test: bad read alone answered at edge %0d, write at %0d, started %0d apart: %0d, %0d",
           read_alone, write_alone, lead, read_edge, write_edge);
  if (read_edge == write_edge) met++;

  // both answers held, then taken in one clock
  tb.u_axil.ready_pct = 0;
  waited = 0;
  fork
    eh_bad_pair(0, 0, read_edge, write_edge);
    begin
      while (!(tb.axil_rvalid === 1'b1 && tb.axil_bvalid === 1'b1) && waited < EH_SETTLE) begin
        @(posedge tb.clk);
        waited++;
      end
      @(negedge tb.clk);
      tb.u_axil.ready_pct = 100;
    end
  join
  expect_that(waited < EH_SETTLE, $sformatf(
              "a held bad read and bad write were not both answered within %0d clocks", EH_SETTLE));
  expect_that(
      read_edge == write_edge, $sformatf(
      "held bad read and write taken at edges %0d and %0d, not in one clock", read_edge, write_edge
      ));
  if (read_edge == write_edge) met++;
endtask

// a bad read and a bad write at once count two, answered in one clock or not
task automatic eh_two_at_once();
  /*verilator no_inline_task*/
  logic [31:0] data;
  logic [1:0] rresp;
  logic [1:0] wresp;
  int unsigned same_edge = 0;
  int unsigned met;
  tb.u_axil.max_delay = 0;
  tb.u_axil.ready_pct = 100;
  for (int i = 0; i < 8; i++) begin
    @(negedge tb.clk);
    fork
      begin
        repeat (i % 4) @(negedge tb.clk);
        tb.u_axil.read(GLOBAL_BASE + 20'h048, data, rresp);
      end
      tb.u_axil.write(GLOBAL_BASE + 20'h04C, 32'h1, 4'hF, wresp);
    join
    expect_that(rresp == RESP_SLVERR && wresp == RESP_SLVERR, $sformatf(
                "read and write of holes answered %0d and %0d", rresp, wresp));
    tb.u_sb.model.raise_error(ESRC_BAD_ACCESS);
    tb.u_sb.model.raise_error(ESRC_BAD_ACCESS);
    @(negedge tb.clk);
    if (eh_edge_b == eh_edge_r) same_edge++;
  end
  $display("test: %0d of 8 pairs of bad accesses answered in the same clock", same_edge);
  eh_answers_met(met);
  same_edge += met;
  expect_that(same_edge > 0, "no bad read and bad write answered in the same clock");
  eh_check("bad read and write at once");
endtask

// one W1C of credit_overflow with one overflow at a chosen edge from the write's handshake
task automatic eh_clear_race(input int offset, input int handshake_lag,
                             input logic [11:0] reg_offset, output bit lined_up,
                             output logic [31:0] status, output logic [31:0] count);
  /*verilator no_inline_task*/
  longint base;
  longint write_call;
  longint credit_set;
  logic [1:0] resp;
  @(negedge tb.clk);
  base = tb.cycle;

  // the TM drives a credit after edge E - 1, so that edge E samples it
  write_call = base + 8;
  credit_set = write_call + handshake_lag + offset - 1;
  tb.u_tm.extra_credit_at = credit_set;
  while (tb.cycle < write_call) @(negedge tb.clk);
  tb.u_axil.write(GLOBAL_BASE + 20'(reg_offset), 32'(1 << ESRC_CREDIT_OVF), 4'hF, resp);
  repeat (20) @(posedge tb.clk);
  lined_up = resp == EH_RESP_OKAY && (eh_edge_aw > eh_edge_w ? eh_edge_aw : eh_edge_w) ==
      write_call + handshake_lag && eh_edge_credit == write_call + handshake_lag + offset;
  if (!lined_up)
    $display(
        "test: write at edge %0d, handshakes at %0d and %0d, credit at %0d, planned %0d",
        write_call,
        eh_edge_aw,
        eh_edge_w,
        eh_edge_credit,
        write_call + handshake_lag + offset
    );
  tb.u_drv.rd(GLOBAL_BASE + 20'(REG_ERR_STATUS), status);
  tb.u_drv.rd(GLOBAL_BASE + 20'(EREG_CREDIT_OVF), count);
endtask

// an error raised in the clock of its W1C stays set; the clear clock is found from o_irq
task automatic eh_same_clock();
  /*verilator no_inline_task*/
  longint call;
  int handshake_lag;
  int raise_lag;
  int clear_lag;
  int step;
  logic [1:0] resp;
  logic [31:0] status;
  logic [31:0] count;
  bit lined_up;
  int counter_step;

  tb.u_drv.rd_expect(GLOBAL_BASE + 20'(REG_CREDITS), 32'(CREDITS_MAX));
  tb.u_axil.max_delay = 0;
  tb.u_axil.ready_pct = 100;
  tb.u_drv.wr(GLOBAL_BASE + 20'(REG_IRQ_EN), 32'(1 << ESRC_CREDIT_OVF));
  eh_clear_all();
  repeat (10) @(posedge tb.clk);

  // edges from a credit to o_irq rising
  @(negedge tb.clk);
  tb.u_tm.free_places += 1;
  repeat (20) @(posedge tb.clk);
  raise_lag = int'(eh_edge_irq_rise - eh_edge_credit);
  expect_that(tb.irq === 1'b1 && raise_lag > 0 && raise_lag < 10, $sformatf(
              "o_irq after one overflow: %b, %0d edges", tb.irq, raise_lag));

  // edges from a W1C handshake to o_irq falling
  @(negedge tb.clk);
  call = tb.cycle;
  tb.u_axil.write(GLOBAL_BASE + 20'(REG_ERR_STATUS), 32'(1 << ESRC_CREDIT_OVF), 4'hF, resp);
  repeat (20) @(posedge tb.clk);
  handshake_lag = int'((eh_edge_aw > eh_edge_w ? eh_edge_aw : eh_edge_w) - call);
  clear_lag = int'(eh_edge_irq_fall - (call + handshake_lag));
  expect_that(tb.irq === 1'b0 && clear_lag >= 0 && clear_lag < 10, $sformatf(
              "o_irq after W1C: %b, %0d edges", tb.irq, clear_lag));
  step = clear_lag - raise_lag;
  $display("test: credit to o_irq %0d edges, W1C handshake to o_irq %0d, handshake %0d", raise_lag,
           clear_lag, handshake_lag);

  // overflows from two edges before the clear's edge to two after it
  for (int offset = step - 2; offset <= step + 2; offset++) begin
    eh_clear_all();
    tb.u_sb.model.err_status[ESRC_CREDIT_OVF] = 1'b0;
    repeat (10) @(posedge tb.clk);
    eh_clear_race(offset, handshake_lag, REG_ERR_STATUS, lined_up, status, count);
    expect_that(lined_up, $sformatf("overflow %0d edges from the W1C could not be lined up", offset
                ));
    expect_that(status[ESRC_CREDIT_OVF] == (offset >= step), $sformatf(
                "overflow %0d edges from the W1C edge: credit_overflow %0d, expected %0d",
                offset - step,
                status[ESRC_CREDIT_OVF],
                offset >= step
                ));
    expect_that(count == 32'(tb.u_sb.model.err_count[ESRC_CREDIT_OVF]), $sformatf(
                "CREDIT_OVF %0d, expected %0d", count, tb.u_sb.model.err_count[ESRC_CREDIT_OVF]));
    tb.u_sb.model.err_status[ESRC_CREDIT_OVF] = offset >= step;
  end

  // the same around ERR_CLEAR: the counter ends 0 or 1, and 1 from some edge on
  counter_step = 1000;
  for (int offset = step - 3; offset <= step + 3; offset++) begin
    eh_clear_all();
    repeat (10) @(posedge tb.clk);
    eh_clear_race(offset, handshake_lag, EREG_CLEAR, lined_up, status, count);
    expect_that(lined_up, $sformatf(
                "overflow %0d edges from ERR_CLEAR could not be lined up", offset));
    expect_that(count <= 1 && (count == 1 || counter_step == 1000), $sformatf(
                "overflow %0d edges from ERR_CLEAR: CREDIT_OVF %0d", offset - step, count));
    if (count == 1 && counter_step == 1000) counter_step = offset;
    tb.u_sb.model.err_count[ESRC_CREDIT_OVF] = count;
  end
  $display("test: ERR_CLEAR keeps an overflow from %0d edges after the W1C's edge on",
           counter_step - step);
  expect_that(counter_step == step, $sformatf(
              "overflow in the edge of ERR_CLEAR (as lined up for W1C) lost: kept from %0d edges on",
              counter_step - step
              ));
  tb.u_drv.wr(GLOBAL_BASE + 20'(REG_IRQ_EN), 32'h0);
  eh_check("same-clock clears");
endtask

// BAD_ACCESS up to and past 65,535, reads and writes in parallel
task automatic eh_saturation();
  /*verilator no_inline_task*/
  int unsigned target;
  int unsigned reads;
  int unsigned writes;
  tb.u_axil.max_delay = 0;
  tb.u_axil.ready_pct = 100;
  target = ERR_COUNT_MAX - 5 - tb.u_sb.model.err_count[ESRC_BAD_ACCESS];
  reads = target / 2;
  writes = target - reads;
  fork
    for (int i = 0; i < reads; i++) begin
      logic [31:0] data;
      logic [ 1:0] resp;
      tb.u_axil.read(GLOBAL_BASE + 20'h050, data, resp);
      if (resp != RESP_SLVERR) expect_that(1'b0, $sformatf("hole read %0d answered %0d", i, resp));
      tb.u_sb.model.raise_error(ESRC_BAD_ACCESS);
    end
    for (int i = 0; i < writes; i++) begin
      logic [1:0] resp;
      tb.u_axil.write(GLOBAL_BASE + 20'h054, 32'(i), 4'hF, resp);
      if (resp != RESP_SLVERR) expect_that(1'b0, $sformatf("hole write %0d answered %0d", i, resp));
      tb.u_sb.model.raise_error(ESRC_BAD_ACCESS);
    end
  join
  tb.u_drv.rd_expect(GLOBAL_BASE + 20'(EREG_BAD_ACCESS), 32'(ERR_COUNT_MAX - 5));
  for (int i = 0; i < 12; i++) eh_read(GLOBAL_BASE + 20'h058);
  tb.u_drv.rd_expect(GLOBAL_BASE + 20'(EREG_BAD_ACCESS), 32'(ERR_COUNT_MAX));
  eh_check("BAD_ACCESS saturated");
  tb.u_drv.wr(GLOBAL_BASE + 20'(EREG_CLEAR), 32'(1 << ESRC_BAD_ACCESS));
  eh_write(GLOBAL_BASE + 20'h05C, 32'h0);
  tb.u_drv.rd_expect(GLOBAL_BASE + 20'(EREG_BAD_ACCESS), 32'h1);
  eh_check("BAD_ACCESS after its clear");
endtask

task automatic test_error_handling();
  /*verilator no_inline_task*/
  int unsigned stages[$];
  eh_short = $test$plusargs("short_unclaimed");
  stages   = '{0, 5, 11};
  if (eh_short) stages = '{0, 11};
  eh_watch = 1'b1;
  start(256, 100, 8, 40, 100);
  $display("test: initialized at clock %0d", tb.cycle);
  eh_check("after reset");
  eh_read(GLOBAL_BASE + 20'(EREG_CLEAR));
  u_prog.load_l2l3(1'b0);
  tb.u_sb.new_program(LATENCY_SHALLOW);
  eh_check("program loaded");

  // under traffic
  eh_traffic_start();
  foreach (stages[i]) eh_unclaimed_stage(stages[i], i);
  $display("test: unclaimed commands done at clock %0d", tb.cycle);
  eh_bad_commands();
  $display("test: bad commands done at clock %0d", tb.cycle);
  eh_holes();
  eh_strobes();
  eh_two_at_once();
  $display("test: bad accesses done at clock %0d", tb.cycle);
  eh_traffic_stop();

  // quiet
  eh_read_only();
  eh_credits_and_headers();
  $display("test: credits and headers done at clock %0d", tb.cycle);
  eh_irq_sources();
  $display("test: interrupt sources done at clock %0d", tb.cycle);
  repeat (50) @(posedge tb.clk);
  eh_same_clock();
  $display("test: same-clock clears done at clock %0d", tb.cycle);

  // A short run skips the BAD_ACCESS saturation, which takes about 65,000 clocks. The
  // control unit's bench and top_sat_ports saturate the counter.
  if (!$test$plusargs("no_saturation")) begin
    eh_saturation();
    $display("test: saturation done at clock %0d", tb.cycle);
  end

  drain();
  check_counters();
  $display("test: %0d checks of the test, %0d of the driver", test_checks, tb.u_drv.checks);
  finish(1000);
endtask
