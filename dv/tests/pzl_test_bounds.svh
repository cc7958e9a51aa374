// sizes and staging words of the tables, by table id
function automatic int unsigned bd_table_size(int unsigned id);
  case (id)
    TBL_EXACT: return EXACT_WAYS * EXACT_ROWS;
    TBL_STASH: return 2 * STASH_ENTRIES;
    TBL_ACTION_DATA: return AD_ROWS;
    TBL_INSTR: return NUM_ACTIONS * 16;
    TBL_TCAM: return TERN_ENTRIES;
    TBL_TCAM_PAIR: return TERN_PAIRS;
    TBL_SALU0, TBL_SALU1: return SALU_ROWS;
    TBL_COUNTER: return COUNTER_ROWS;
    default: return METER_ROWS;
  endcase
endfunction

function automatic int unsigned bd_table_words(int unsigned id);
  case (id)
    TBL_EXACT: return 10;
    TBL_STASH: return 5;
    TBL_ACTION_DATA: return 8;
    TBL_INSTR: return 20;
    TBL_TCAM: return 12;
    TBL_TCAM_PAIR: return 22;
    TBL_SALU0, TBL_SALU1, TBL_COUNTER: return 4;
    default: return 8;
  endcase
endfunction

// the last row of a table; for instructions the last chunk of the last action
function automatic int unsigned bd_last_row(int unsigned id);
  if (id == TBL_INSTR) return (NUM_ACTIONS - 1) * 16 + VLIW_CHUNKS - 1;
  return bd_table_size(id) - 1;
endfunction

// valid bits clear, so that no lookup could hit the entry
function automatic logic [CTRL_DATA_BITS-1:0] bd_entry(int unsigned id);
  logic [CTRL_DATA_BITS-1:0] data;
  data = '0;
  for (int i = 0; i < bd_table_words(id); i++) data[32*i+:32] = $urandom;
  case (id)
    TBL_EXACT: begin
      data[32*4+31] = 1'b0;
      data[32*9+31] = 1'b0;
    end
    TBL_STASH: data[32*4+31] = 1'b0;
    TBL_TCAM: data[32*10+31] = 1'b0;
    TBL_TCAM_PAIR: data[32*20+31] = 1'b0;
    default: ;
  endcase
  return data;
endfunction

// a register access answered as the model decodes it
task automatic bd_access(input logic [19:0] addr);
  logic [31:0] data;
  logic [ 1:0] resp;
  bit          read_okay;
  bit          write_okay;
  read_okay  = tb.u_sb.model.reg_okay(addr, 1'b0);
  write_okay = tb.u_sb.model.reg_okay(addr, 1'b1);
  tb.u_axil.read(addr, data, resp);
  expect_that(resp == (read_okay ? 2'b00 : RESP_SLVERR), $sformatf(
              "read %05h answered %0d", addr, resp));
  if (!read_okay) tb.u_sb.model.raise_error(ESRC_BAD_ACCESS);
  tb.u_drv.wr_expect(addr, $urandom, 4'hF, write_okay ? 2'b00 : RESP_SLVERR);
  if (!write_okay) tb.u_sb.model.raise_error(ESRC_BAD_ACCESS);
  if (read_okay && tb.u_sb.model.reg_predictable(addr)) tb.u_drv.rd_model(addr);
endtask

task automatic bd_check_errors();
  logic [31:0] value;
  tb.u_drv.wait_cmd_idle();
  repeat (200) @(posedge tb.clk);
  tb.u_drv.rd(GLOBAL_BASE + 20'(REG_ERR_STATUS), value);
  expect_that(value == 32'(tb.u_sb.model.err_status), $sformatf(
              "ERR_STATUS %02h, expected %02h", value, tb.u_sb.model.err_status));
  for (int i = 0; i < ERR_SOURCES; i++) begin
    err_source_e source;
    source = err_source_e'(i);
    if (source == ESRC_DIGEST_DROP) continue;
    tb.u_drv.rd(GLOBAL_BASE + 20'(err_counter_offset(source)), value);
    expect_that(value == tb.u_sb.model.err_count[i], $sformatf(
                "counter of %s %0d, expected %0d", source.name(), value, tb.u_sb.model.err_count[i]
                ));
  end
endtask

// the last row and the first address past the end of every table of one stage,
// and the words on either side of the ends of the banked register ranges
task automatic test_table_bounds();
  /*verilator no_inline_task*/
  int unsigned stage;
  logic [CTRL_DATA_BITS-1:0] data;
  logic [31:0] status;
  logic [11:0] edges[$];
  start();
  stage = $urandom_range(NUM_STAGES - 1, 0);
  $display("test: stage %0d", stage);

  for (int id = 0; id <= TBL_METER; id++) begin
    int unsigned last;
    int unsigned past [$];
    last = bd_last_row(id);
    past = '{bd_table_size(id)};
    if (id == TBL_INSTR) past.push_back(last + 1);

    // first and last rows hold known data, read back through every decode
    tb.u_drv.table_write(stage, table_e'(id), 16'(last), bd_entry(id), bd_table_words(id));
    tb.u_drv.table_write(stage, table_e'(id), 16'(0), bd_entry(id), bd_table_words(id));
    tb.u_drv.table_read(stage, table_e'(id), 16'(last), bd_table_words(id), 1'b0, data);

    // past the end: unclaimed, zero data, and no row written
    foreach (past[i]) begin
      tb.u_drv.table_write(stage, table_e'(id), 16'(past[i]), bd_entry(id), bd_table_words(id));
      // a posted write is unclaimed only when its slot has passed the last stage
      tb.u_drv.wait_cmd_idle();
      repeat (200) @(posedge tb.clk);
      tb.u_drv.rd(GLOBAL_BASE + 20'(REG_CMD_STATUS), status);
      expect_that(status == 32'h2, $sformatf(
                  "table %0d write to %0h: CMD_STATUS %0h, expected 2", id, past[i], status));
      for (int w = 0; w < bd_table_words(id); w++) tb.u_drv.staging_write(w, $urandom | 32'h1);
      tb.u_drv.table_read(stage, table_e'(id), 16'(past[i]), bd_table_words(id), 1'b0, data);
    end
    tb.u_drv.table_read(stage, table_e'(id), 16'(0), bd_table_words(id), 1'b0, data);
    tb.u_drv.table_read(stage, table_e'(id), 16'(last), bd_table_words(id), 1'b0, data);
  end
  bd_check_errors();

  // banked ranges: first and last word, the word past the end, and the constant
  // and unused fourth word of each gateway compare
  edges = '{
      SREG_TERN_RANGE,
      SREG_TERN_RANGE + 12'h004,
      SREG_EXACT_KEY_SEL,
      SREG_EXACT_KEY_SEL + 12'(4 * EXACT_KEY_BYTES - 4),
      SREG_EXACT_KEY_SEL + 12'(4 * EXACT_KEY_BYTES),
      SREG_TERN_KEY_SEL,
      SREG_TERN_KEY_SEL + 12'(4 * TERN_KEY_BYTES - 4),
      SREG_TERN_KEY_SEL + 12'(4 * TERN_KEY_BYTES),
      SREG_GW_CMP + 12'(GW_CMP_SPAN * GW_CMPS - 8),
      SREG_GW_CMP + 12'(GW_CMP_SPAN * GW_CMPS),
      SREG_ACTION_MAP,
      SREG_ACTION_MAP + 12'(NUM_ACTIONS - 4),
      SREG_ACTION_MAP + 12'(NUM_ACTIONS),
      SREG_SALU,
      SREG_SALU + 12'(SALU_SPAN * NUM_SALU - 4),
      SREG_SALU + 12'(SALU_SPAN * NUM_SALU)
  };
  for (int c = 0; c < GW_CMPS; c++) begin
    edges.push_back(SREG_GW_CMP + 12'(GW_CMP_SPAN * c + 8));
    edges.push_back(SREG_GW_CMP + 12'(GW_CMP_SPAN * c + 12));
  end
  foreach (edges[i]) bd_access(tb.u_drv.stage_addr(stage, edges[i]));

  // the selector register and the unbanked LIVE words, with the words on either side
  edges = '{
      SREG_SELECT,
      SREG_SELECT + 12'h004,
      SREG_LIVE - 12'h004,
      SREG_LIVE,
      SREG_LIVE + 12'(4 * LIVE_WORDS - 4),
      SREG_LIVE + 12'(4 * LIVE_WORDS)
  };
  foreach (edges[i]) bd_access(tb.u_drv.stage_addr(stage, edges[i]));

  // last staging word and the word past it
  bd_access(GLOBAL_BASE + 20'(REG_STAGING) + 20'(4 * STAGING_WORDS - 4));
  bd_access(GLOBAL_BASE + 20'(REG_STAGING) + 20'(4 * STAGING_WORDS));

  // clipped of a read follows the key length of the shadow bank, not of the active one
  tb.u_drv.stage_write(stage, SREG_TERN_KEY, 32'd24);
  tb.u_drv.stage_write(stage, SREG_TERN_RANGE, 32'h0000_1478);
  tb.u_drv.rd_expect(tb.u_drv.stage_addr(stage, SREG_TERN_RANGE), 32'h0001_1478);
  tb.u_drv.flip(NUM_STAGES'(1) << stage);
  tb.u_drv.stage_write(stage, SREG_TERN_KEY, 32'd4);
  tb.u_drv.stage_write(stage, SREG_TERN_RANGE, 32'h0000_1478);
  tb.u_drv.rd_expect(tb.u_drv.stage_addr(stage, SREG_TERN_RANGE), 32'h0000_1478);
  tb.u_drv.stage_write(stage, SREG_TERN_KEY, 32'd21);
  tb.u_drv.rd_expect(tb.u_drv.stage_addr(stage, SREG_TERN_RANGE), 32'h0001_1478);
  tb.u_drv.stage_write(stage, SREG_TERN_KEY, 32'd4);
  tb.u_drv.flip(NUM_STAGES'(1) << stage);
  tb.u_drv.rd_expect(tb.u_drv.stage_addr(stage, SREG_TERN_RANGE), 32'h0001_1478);
  tb.u_drv.rd_model(tb.u_drv.stage_addr(stage, SREG_TERN_RANGE));
  bd_check_errors();
  finish(0);
endtask

task automatic dispatch_bounds(input string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "table_bounds": test_table_bounds();
    default: found = 1'b0;
  endcase
endtask
