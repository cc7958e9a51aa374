module pzl_tb_drv
  import pzl_pkg::*;
  import pzl_phv_pkg::*;
  import pzl_cfg_pkg::*;
  import pzl_tb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  longint              errors = 0;
  longint              checks = 0;

  // software copies of what the block holds
  bit           [31:0] staging_shadow    [     STAGING_WORDS];
  bit                  staging_known     [     STAGING_WORDS];
  bit           [31:0] pstaging_shadow   [PARSER_ENTRY_WORDS];
  bit                  pstaging_known    [PARSER_ENTRY_WORDS];
  bit                  active_bank       [        NUM_STAGES];
  bit           [31:0] stage_reg_shadow  [        NUM_STAGES] [2][int];
  exact_entry_t        exact_shadow      [int];
  exact_entry_t        stash_shadow      [        NUM_STAGES] [2][STASH_ENTRIES];
  longint              moves = 0;
  longint              stash_inserts = 0;

  function automatic void fail(string msg);
    errors++;
    $error("drv: %s", msg);
  endfunction

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) fail(msg);
  endfunction

  function automatic longint check_count();
    return checks;
  endfunction

  function automatic longint error_count();
    return errors;
  endfunction

  // shadow tables, read and forgotten by tests
  function automatic bit bank_active(int unsigned stage);
    return active_bank[stage];
  endfunction

  function automatic exact_entry_t stash_get(int unsigned stage, int unsigned bank,
                                             int unsigned index);
    return stash_shadow[stage][bank][index];
  endfunction

  // after a read-and-clear the block holds zero there, so software forgets the keys
  function automatic void stash_forget(int unsigned stage, int unsigned bank, int unsigned index);
    stash_shadow[stage][bank][index] = '0;
  endfunction

  function automatic void exact_row_forget(int unsigned stage, int unsigned way, int unsigned row);
    for (int e = 0; e < EXACT_ENTRIES_PER_ROW; e++) begin
      exact_shadow[exact_index(stage, way, row, e)] = '0;
    end
  endfunction

  // state after a reset of the block
  function automatic void forget();
    for (int i = 0; i < STAGING_WORDS; i++) begin
      staging_shadow[i] = '0;
      staging_known[i]  = 1'b1;
    end
    for (int i = 0; i < PARSER_ENTRY_WORDS; i++) begin
      pstaging_shadow[i] = '0;
      pstaging_known[i]  = 1'b1;
    end
    for (int s = 0; s < NUM_STAGES; s++) begin
      active_bank[s] = 1'b0;
      stage_reg_shadow[s][0].delete();
      stage_reg_shadow[s][1].delete();
      for (int b = 0; b < 2; b++)
      for (int i = 0; i < STASH_ENTRIES; i++) stash_shadow[s][b][i] = '0;
    end
    exact_shadow.delete();
  endfunction

  initial forget();

  // plain register access
  task automatic write_resp(input logic [19:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [1:0] resp);
    tb.u_axil.write(addr, data, strb, resp);
    // The scoreboard gives LIVE to the model at the clock of its response, which can be the
    // edge that ends this write, so the write returns once that edge is through.
    if (tb.u_sb.is_live(addr)) @(negedge i_clk);
    else if (resp == RESP_OKAY && strb == 4'hF) tb.u_sb.model.reg_write(addr, data);
  endtask

  task automatic wr(input logic [19:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    write_resp(addr, data, 4'hF, resp);
    check(resp == RESP_OKAY, $sformatf("write %05h answered %0d", addr, resp));
  endtask

  // A LIVE write under traffic. The scoreboard holds the packets back from the model for a
  // latency and more before the write, because a packet reads LIVE of a late stage up to a
  // latency before the response.
  task automatic live_write(input int unsigned stage, input int unsigned word,
                            input logic [31:0] data);
    tb.u_sb.hold_model(1'b1);
    repeat (tb.u_sb.model.program_latency() + 8) @(posedge i_clk);
    wr(stage_addr(stage, SREG_LIVE + 12'(4 * word)), data);
    @(posedge i_clk);
    tb.u_sb.hold_model(1'b0);
  endtask

  task automatic wr_expect(input logic [19:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           input logic [1:0] expected);
    logic [1:0] resp;
    write_resp(addr, data, strb, resp);
    check(resp == expected, $sformatf(
          "write %05h strb %h answered %0d, expected %0d", addr, strb, resp, expected));
  endtask

  task automatic rd(input logic [19:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    tb.u_axil.read(addr, data, resp);
    check(resp == RESP_OKAY, $sformatf("read %05h answered %0d", addr, resp));
  endtask

  task automatic rd_expect(input logic [19:0] addr, input logic [31:0] expected,
                           input logic [1:0] expected_resp = RESP_OKAY);
    logic [31:0] data;
    logic [ 1:0] resp;
    tb.u_axil.read(addr, data, resp);
    check(resp == expected_resp, $sformatf(
          "read %05h answered %0d, expected %0d", addr, resp, expected_resp));
    check(data == expected, $sformatf("read %05h gave %08h, expected %08h", addr, data, expected));
  endtask

  // a configuration register against the model
  task automatic rd_model(input logic [19:0] addr);
    rd_expect(addr, tb.u_sb.model.reg_read(addr));
  endtask

  function automatic logic [19:0] stage_addr(int unsigned stage, logic [11:0] offset);
    return STAGE_BASE + STAGE_STRIDE * 20'(stage) + 20'(offset);
  endfunction

  // global control
  task automatic wait_init(int unsigned limit = 20000, int unsigned gap = 0);
    logic [31:0] status;
    int unsigned polls = 0;
    do begin
      if (polls != 0) repeat (gap) @(posedge i_clk);
      rd(GLOBAL_BASE + 20'(REG_STATUS), status);
      polls++;
    end while (!status[STATUS_INIT_DONE_BIT] && polls < limit);
    check(status[STATUS_INIT_DONE_BIT], "STATUS.init_done never set");
    $display("drv: initialization done at clock %0d, %0d polls", tb.cycle, polls);
  endtask

  task automatic wait_idle(int unsigned limit = 5000);
    logic [31:0] status;
    int unsigned polls = 0;
    do begin
      rd(GLOBAL_BASE + 20'(REG_STATUS), status);
      polls++;
    end while (!status[STATUS_IDLE_BIT] && polls < limit);
    check(status[STATUS_IDLE_BIT], "STATUS.idle never set");
  endtask

  task automatic set_ctrl(input bit enable, input bit deep, input logic [3:0] first_table);
    wr(GLOBAL_BASE + 20'(REG_CTRL),
       (32'(first_table) << CTRL_FIRST_TABLE_LSB) |
                                        (32'(deep) << CTRL_DEEP_BIT) |
                                        (32'(enable) << CTRL_ENABLE_BIT));
  endtask

  task automatic wait_cmd_idle(int unsigned limit = 5000);
    logic [31:0] status;
    int unsigned polls = 0;
    do begin
      rd(GLOBAL_BASE + 20'(REG_CMD_STATUS), status);
      polls++;
    end while (status[0] && polls < limit);
    check(!status[0], "CMD_STATUS.busy never cleared");
  endtask

  // staging, written only where software does not know the value already
  task automatic staging_write(int unsigned word, logic [31:0] data);
    if (staging_known[word] && staging_shadow[word] == data) return;
    wr(GLOBAL_BASE + 20'(REG_STAGING) + 20'(4 * word), data);
    staging_shadow[word] = data;
    staging_known[word]  = 1'b1;
  endtask

  task automatic command(input ctrl_op_e op, input int unsigned stage, input table_e tbl,
                         input logic [15:0] addr);
    wr(GLOBAL_BASE + 20'(REG_CMD_ADDR), 32'(addr));
    wr(GLOBAL_BASE + 20'(REG_CMD),
       (32'(stage) << CMD_STAGE_LSB) | (32'(tbl) << CMD_TABLE_LSB) | (32'(op) << CMD_OP_LSB));
  endtask

  task automatic table_write(input int unsigned stage, input table_e tbl, input logic [15:0] addr,
                             input logic [CTRL_DATA_BITS-1:0] data, input int unsigned words);
    for (int unsigned i = 0; i < words; i++) staging_write(i, data[32*i+:32]);
    command(OP_WRITE, stage, tbl, addr);
  endtask

  // a read, checked against the model at its place in the stream
  task automatic table_read(input int unsigned stage, input table_e tbl, input logic [15:0] addr,
                            input int unsigned words, input bit clear,
                            output logic [CTRL_DATA_BITS-1:0] data);
    read_ret_t expected;
    logic [31:0] status;
    data = '0;
    command(clear ? OP_READ_CLEAR : OP_READ, stage, tbl, addr);
    wait_cmd_idle();
    for (int unsigned i = 0; i < STAGING_WORDS; i++) staging_known[i] = 1'b0;
    for (int unsigned i = 0; i < words; i++) begin
      logic [31:0] word;
      rd(GLOBAL_BASE + 20'(REG_STAGING) + 20'(4 * i), word);
      data[32*i+:32] = word;
    end
    rd(GLOBAL_BASE + 20'(REG_CMD_STATUS), status);
    // a scoreboard that defers the model reaches the read slot shortly before it returns
    for (int i = 0; i < 200 && tb.u_sb.read_q.size() == 0; i++) @(posedge i_clk);
    if (tb.u_sb.read_q.size() == 0) begin
      fail($sformatf(
           "read of stage %0d table %0d addr %0h returned with no read slot seen", stage, tbl, addr
           ));
    end else begin
      expected = tb.u_sb.read_q.pop_front();
      for (int unsigned i = 0; i < words; i++) begin
        check(data[32*i+:32] == expected.data[32*i+:32], $sformatf(
              "read stage %0d table %0d addr %0h word %0d: %08h, expected %08h",
              stage,
              tbl,
              addr,
              i,
              data[32*i+:32],
              expected.data[32*i+:32]
              ));
      end
      check(status[1] == !expected.claimed, $sformatf(
            "read stage %0d table %0d addr %0h: CMD_STATUS.unclaimed %0d, claimed expected %0d",
            stage,
            tbl,
            addr,
            status[1],
            expected.claimed
            ));
    end
  endtask

  task automatic flip(input logic [NUM_STAGES-1:0] mask, input bit wait_done = 1'b1);
    command(OP_FLIP, 0, TBL_EXACT, 16'(mask));
    for (int s = 0; s < NUM_STAGES; s++) begin
      if (mask[s]) active_bank[s] = !active_bank[s];
    end
    if (wait_done) wait_cmd_idle();
  endtask

  // parser entries through the parser staging
  task automatic parser_write(input int unsigned index, input parser_entry_t e);
    logic [31:0] words[PARSER_ENTRY_WORDS];
    words[0] = e.la_value;
    words[1] = e.la_mask;
    words[2] = {e.valid, 15'd0, e.state_mask, e.state_value};
    words[3] = {7'd0, e.done, e.next_la_off, e.advance, e.next_state};
    for (int i = 0; i < PARSER_EXTRACTS; i++) begin
      words[4+i] = {e.extract[i].enable, 15'd0, e.extract[i].cont, e.extract[i].offset};
    end
    for (int i = 0; i < PARSER_ENTRY_WORDS; i++) begin
      if (!(pstaging_known[i] && pstaging_shadow[i] == words[i])) begin
        wr(PARSER_BASE + 20'(PREG_STAGING) + 20'(4 * i), words[i]);
        pstaging_shadow[i] = words[i];
        pstaging_known[i]  = 1'b1;
      end
    end
    wr(PARSER_BASE + 20'(PREG_COMMIT), 32'(index));
  endtask

  task automatic parser_load(input int unsigned index);
    wr(PARSER_BASE + 20'(PREG_LOAD), 32'(index));
    for (int i = 0; i < PARSER_ENTRY_WORDS; i++) pstaging_known[i] = 1'b0;
  endtask

  // banked stage registers reach the shadow bank
  task automatic stage_write(input int unsigned stage, input logic [11:0] offset,
                             input logic [31:0] data);
    wr(stage_addr(stage, offset), data);
    if (offset < SREG_BANKED_END) stage_reg_shadow[stage][!active_bank[stage]][int'(offset)] = data;
  endtask

  function automatic logic [31:0] stage_active(int unsigned stage, logic [11:0] offset);
    if (stage_reg_shadow[stage][active_bank[stage]].exists(int'(offset)))
      return stage_reg_shadow[stage][active_bank[stage]][int'(offset)];
    return '0;
  endfunction

  // action data, instructions
  task automatic ad_write(input int unsigned stage, input int unsigned row,
                          input logic [AD_W-1:0] data);
    table_write(stage, TBL_ACTION_DATA, 16'(row), CTRL_DATA_BITS'(data), AD_W / 32);
  endtask

  task automatic instr_write(input int unsigned stage, input int unsigned action,
                             input vliw_slot_t slots[NUM_CONT], input bit all_chunks = 1'b0);
    for (int c = 0; c < VLIW_CHUNKS; c++) begin
      logic [CTRL_DATA_BITS-1:0] data;
      bit                        used;
      data = '0;
      used = all_chunks;
      for (int i = 0; i < VLIW_CHUNK_SLOTS; i++) begin
        data[VLIW_SLOT_W*i+:VLIW_SLOT_W] = slots[VLIW_CHUNK_SLOTS*c+i];
        if (slots[VLIW_CHUNK_SLOTS*c+i] != '0) used = 1'b1;
      end
      if (used) table_write(stage, TBL_INSTR, 16'(action * 16 + c), data, VLIW_CHUNK_W / 32);
    end
  endtask

  // a storage register that the model says already holds the value
  function automatic bit holds(logic [19:0] addr, logic [31:0] data);
    logic [11:0] offset;
    bit storage;
    offset = addr[11:0];
    if (addr[19:12] == GLOBAL_BASE[19:12])
      storage = offset >= REG_STAGING && offset < REG_STAGING + 4 * STAGING_WORDS;
    else if (addr[19:12] == PARSER_BASE[19:12])
      storage = offset >= PREG_STAGING && offset < PREG_STAGING + 4 * PARSER_ENTRY_WORDS;
    else if (addr[19:12] == DEPARSER_BASE[19:12]) storage = 1'b1;
    else if (addr[19:12] == DIGEST_BASE[19:12]) storage = offset < GREG_RATE;
    else storage = offset < SREG_BANKED_END;
    return storage && tb.u_sb.model.reg_predictable(addr) && tb.u_sb.model.reg_read(addr) == data;
  endfunction

  // A program from the program library, item by item through the control port. A register
  // that already holds its value is not written again, as a driver keeping a shadow would
  // do, because each write of the configuration ring takes 10 to 18 clocks.
  task automatic run_program(input pzl_programs_pkg::prog_t prog);
    foreach (prog[n]) begin
      if (prog[n].kind == pzl_programs_pkg::ITEM_REG) begin
        if (prog[n].addr >= STAGE_BASE && prog[n].addr < STAGE_BASE + STAGE_STRIDE * NUM_STAGES) begin
          int unsigned stage;
          stage = (prog[n].addr - STAGE_BASE) / STAGE_STRIDE;
          if (!holds(prog[n].addr, prog[n].data))
            stage_write(stage, prog[n].addr[11:0], prog[n].data);
          else if (prog[n].addr[11:0] < SREG_BANKED_END)
            stage_reg_shadow[stage][!active_bank[stage]][int'(prog[n].addr[11:0])] = prog[n].data;
        end else if (!holds(prog[n].addr, prog[n].data)) begin
          wr(prog[n].addr, prog[n].data);
        end
        if (prog[n].addr[19:12] == PARSER_BASE[19:12] && prog[n].addr[11:0] >= PREG_STAGING &&
            prog[n].addr[11:0] < PREG_STAGING + 4 * PARSER_ENTRY_WORDS) begin
          pstaging_shadow[(prog[n].addr[11:0]-PREG_STAGING)/4] = prog[n].data;
          pstaging_known[(prog[n].addr[11:0]-PREG_STAGING)/4]  = 1'b1;
        end
      end else if (prog[n].op == OP_FLIP) begin
        flip(prog[n].cmd_addr[NUM_STAGES-1:0]);
      end else begin
        table_write(prog[n].stage, prog[n].tbl, prog[n].cmd_addr, prog[n].cmd_data, prog[n].words);
      end
    end
  endtask

  // exact entries
  function automatic int exact_index(int unsigned stage, int unsigned way, int unsigned row,
                                     int unsigned entry);
    return (stage << 14) | (way << 13) | (row << 1) | entry;
  endfunction

  function automatic exact_entry_t exact_get(int unsigned stage, int unsigned way, int unsigned row,
                                             int unsigned entry);
    int index = exact_index(stage, way, row, entry);
    if (exact_shadow.exists(index)) return exact_shadow[index];
    return '0;
  endfunction

  task automatic exact_row_write(input int unsigned stage, input int unsigned way,
                                 input int unsigned row, input exact_entry_t entry0,
                                 input exact_entry_t entry1);
    logic [CTRL_DATA_BITS-1:0] data;
    data = '0;
    data[EXACT_ENTRY_W-1:0] = entry0;
    data[2*EXACT_ENTRY_W-1:EXACT_ENTRY_W] = entry1;
    table_write(stage, TBL_EXACT, 16'((way << EXACT_ROW_W) | row), data, 10);
    exact_shadow[exact_index(stage, way, row, 0)] = entry0;
    exact_shadow[exact_index(stage, way, row, 1)] = entry1;
  endtask

  task automatic exact_place(input int unsigned stage, input int unsigned way,
                             input int unsigned row, input int unsigned entry,
                             input exact_entry_t value);
    exact_entry_t e0;
    exact_entry_t e1;
    e0 = (entry == 0) ? value : exact_get(stage, way, row, 0);
    e1 = (entry == 1) ? value : exact_get(stage, way, row, 1);
    exact_row_write(stage, way, row, e0, e1);
  endtask

  task automatic stash_write(input int unsigned stage, input int unsigned bank,
                             input int unsigned entry, input exact_entry_t value);
    table_write(stage, TBL_STASH, 16'(bank * STASH_ENTRIES + entry), CTRL_DATA_BITS'(value),
                EXACT_ENTRY_W / 32);
    stash_shadow[stage][bank][entry] = value;
  endtask

  function automatic int unsigned candidate_row(int unsigned stage, logic [EXACT_KEY_W-1:0] key,
                                                int unsigned way);
    logic [31:0] seed;
    logic [31:0] rows;
    seed = stage_active(stage, (way == 0) ? SREG_HASH_SEED0 : SREG_HASH_SEED1);
    rows = stage_active(stage, (way == 0) ? SREG_WAY0_ROWS : SREG_WAY1_ROWS);
    return exact_row(key, way, seed, rows[EXACT_ROW_W-1:0], rows[16+:EXACT_ROW_W]);
  endfunction

  // insert a key: a free place, else a cuckoo move of one resident key, else the stash
  task automatic exact_insert(input int unsigned stage, input exact_entry_t value,
                              output bit placed);
    int unsigned rows[2];
    exact_entry_t victim;
    placed = 1'b0;
    value.valid = 1'b1;
    rows[0] = candidate_row(stage, value.key, 0);
    rows[1] = candidate_row(stage, value.key, 1);
    for (int w = 0; w < EXACT_WAYS && !placed; w++) begin
      for (int e = 0; e < EXACT_ENTRIES_PER_ROW && !placed; e++) begin
        if (!exact_get(stage, w, rows[w], e).valid) begin
          exact_place(stage, w, rows[w], e, value);
          placed = 1'b1;
        end
      end
    end
    for (int w = 0; w < EXACT_WAYS && !placed; w++) begin
      for (int e = 0; e < EXACT_ENTRIES_PER_ROW && !placed; e++) begin
        int unsigned other;
        int unsigned alt_row;
        victim  = exact_get(stage, w, rows[w], e);
        other   = 1 - w;
        alt_row = candidate_row(stage, victim.key, other);
        for (int f = 0; f < EXACT_ENTRIES_PER_ROW && !placed; f++) begin
          if (!exact_get(stage, other, alt_row, f).valid) begin
            // copy first, so that the victim is found in one place or the other throughout
            exact_place(stage, other, alt_row, f, victim);
            exact_place(stage, w, rows[w], e, value);
            moves++;
            placed = 1'b1;
          end
        end
      end
    end
    for (int i = 0; i < STASH_ENTRIES && !placed; i++) begin
      if (!stash_shadow[stage][active_bank[stage]][i].valid) begin
        stash_write(stage, active_bank[stage], i, value);
        stash_inserts++;
        placed = 1'b1;
      end
    end
  endtask

  // move a resident key to a free place in its other way, copying before clearing
  task automatic exact_move(input int unsigned stage, input logic [EXACT_KEY_W-1:0] key,
                            output bit moved);
    int way;
    int row;
    int entry;
    int unsigned other;
    int unsigned alt_row;
    exact_entry_t value;
    moved = 1'b0;
    exact_find(stage, key, way, row, entry);
    if (way < 0 || way > 1) return;
    value   = exact_get(stage, way, row, entry);
    other   = 1 - way;
    alt_row = candidate_row(stage, key, other);
    for (int f = 0; f < EXACT_ENTRIES_PER_ROW && !moved; f++) begin
      if (!exact_get(stage, other, alt_row, f).valid) begin
        exact_place(stage, other, alt_row, f, value);
        exact_place(stage, way, row, entry, '0);
        moves++;
        moved = 1'b1;
      end
    end
  endtask

  task automatic exact_remove(input int unsigned stage, input logic [EXACT_KEY_W-1:0] key,
                              output bit removed);
    int unsigned row;
    removed = 1'b0;
    for (int w = 0; w < EXACT_WAYS && !removed; w++) begin
      row = candidate_row(stage, key, w);
      for (int e = 0; e < EXACT_ENTRIES_PER_ROW && !removed; e++) begin
        exact_entry_t cur;
        cur = exact_get(stage, w, row, e);
        if (cur.valid && cur.key == key) begin
          exact_place(stage, w, row, e, '0);
          removed = 1'b1;
        end
      end
    end
  endtask

  // the place software put a key, way 2 for the stash
  function automatic void exact_find(int unsigned stage, logic [EXACT_KEY_W-1:0] key,
                                     output int way, output int row, output int entry);
    way   = -1;
    row   = -1;
    entry = -1;
    for (int w = 0; w < EXACT_WAYS; w++) begin
      int unsigned r = candidate_row(stage, key, w);
      for (int e = 0; e < EXACT_ENTRIES_PER_ROW; e++) begin
        exact_entry_t cur = exact_get(stage, w, r, e);
        if (cur.valid && cur.key == key && way < 0) begin
          way   = w;
          row   = r;
          entry = e;
        end
      end
    end
    for (int i = 0; i < STASH_ENTRIES; i++) begin
      if (way < 0 && stash_shadow[stage][active_bank[stage]][i].valid &&
          stash_shadow[stage][active_bank[stage]][i].key == key) begin
        way   = 2;
        row   = active_bank[stage] * STASH_ENTRIES + i;
        entry = 0;
      end
    end
  endfunction

endmodule
