module tb;

  import pzl_pkg::*;
  import pzl_phv_pkg::*;
  import pzl_cfg_pkg::*;

  localparam int unsigned STAGE_ID = 3;
  localparam int unsigned LAT = 9;
  localparam int unsigned RESULT_POS = 6;
  localparam int unsigned FETCH_POS = 7;
  localparam int unsigned EXP_DEPTH = 32;
  localparam int unsigned TABLE_ENTRIES = EXACT_WAYS * EXACT_ROWS * EXACT_ENTRIES_PER_ROW;
  localparam int unsigned FILL_TARGET = (TABLE_ENTRIES * 89) / 100;
  localparam int unsigned FILL_MIN = (TABLE_ENTRIES * 88) / 100;
  localparam int unsigned BFS_LIMIT = 6000;
  localparam int unsigned WATCHDOG = 2_000_000;
  localparam logic [19:0] BASE = 20'(STAGE_BASE + STAGE_ID * STAGE_STRIDE);
  localparam int unsigned INSTR_W = NUM_CONT * VLIW_SLOT_W;

  typedef logic [EXACT_KEY_W-1:0] key_t;

  typedef struct packed {
    logic [RES_IDX_W-1:0]   res_idx;
    logic [AD_ADDR_W-1:0]   ad_addr;
    logic [ACTION_ID_W-1:0] action;
  } fields_t;

  // bench copy of the banked registers, kept from what was written
  typedef struct {
    logic        enable;
    logic [2:0]  kind;
    logic [4:0]  key_len;
    logic [3:0]  hit_next;
    logic [3:0]  miss_next;
    fields_t     miss;
    logic [31:0] seed[2];
    logic [10:0] mask[2];
    logic [10:0] base[2];
    logic [8:0]  sel[16];
    logic [7:0]  action_map[NUM_ACTIONS];
    cont_idx_t   salu_cont[NUM_SALU];
    logic [31:0] salu_value[NUM_SALU];
  } mcfg_t;

  typedef struct {
    logic    valid;
    slot_t   slot;
    logic    check_phv;
    logic    run;
    logic    hit;
    fields_t fields;
    logic [AD_W-1:0] ad;
    logic [INSTR_W-1:0] instr;
    logic [NUM_SALU-1:0] salu_due;
    cont_idx_t salu_cont[NUM_SALU];
    logic [31:0] salu_value[NUM_SALU];
    logic color_due;
    logic [7:0] color;
  } exp_t;

  // a slot waiting to be issued, with what the software side knows about it
  typedef struct {
    slot_t   slot;
    logic    must_hit;
    logic    must_miss;
    fields_t must;
    logic    moving;
  } item_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  stage_bus_t prev_bus;
  stage_bus_t next_bus;
  ring_t ring_in;
  ring_t ring_out;
  slot_t in_slot;

  always #1 clk = ~clk;

  assign prev_bus.out      = in_slot;
  assign prev_bus.match_d1 = in_slot;
  assign prev_bus.match_d3 = in_slot;
  assign prev_bus.act_d1   = in_slot;

  pzl_stage u_dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_stage_id(STAGE_IDX_W'(STAGE_ID)),
      .i_prev    (prev_bus),
      .o_next    (next_bus),
      .i_ring    (ring_in),
      .o_ring    (ring_out)
  );

  // reference state
  logic [EXACT_RAM_W-1:0] way_img[EXACT_WAYS][EXACT_ROWS];
  exact_entry_t stash_img[2][STASH_ENTRIES];
  logic [AD_W-1:0] ad_img[AD_ROWS];
  logic [VLIW_CHUNK_W-1:0] instr_img[NUM_ACTIONS][VLIW_CHUNKS];
  mcfg_t cfg_img[2];
  logic active_img;
  logic sw_active;
  logic table_live;
  logic live_any;
  key_t last_key;

  // software view of the cuckoo table
  exact_entry_t sw_row[EXACT_WAYS][EXACT_ROWS][EXACT_ENTRIES_PER_ROW];
  exact_entry_t sw_stash[2][STASH_ENTRIES];
  int resident[key_t];

  // scoreboard
  item_t slot_q[$];
  exp_t exp_buf[EXP_DEPTH];
  int unsigned cyc = 0;
  logic running = 1'b0;
  int errors = 0;
  int checks = 0;
  int n_lookup = 0;
  int n_hit = 0;
  int n_moving = 0;
  int n_dup = 0;
  int n_stash_hit[2] = '{0, 0};
  int n_reads = 0;
  int n_read_clear = 0;
  int n_init_check = 0;
  int n_unclaimed = 0;
  int n_flip = 0;
  int n_ring = 0;
  int n_fetch = 0;
  int n_skip = 0;
  int n_salu_out = 0;
  int n_color = 0;
  int n_green = 0;
  int n_moves = 0;
  int n_stash_insert = 0;
  int n_fail_insert = 0;
  int planned_done = 0;

  // spec crc, bit serial
  function automatic logic [31:0] spec_crc(input key_t din, input logic [31:0] poly);
    logic [31:0] crc;
    logic fb;
    crc = '0;
    for (int i = EXACT_KEY_W - 1; i >= 0; i--) begin
      fb  = crc[31] ^ din[i];
      crc = {crc[30:0], 1'b0} ^ (fb ? poly : 32'd0);
    end
    return crc;
  endfunction

  function automatic logic [10:0] spec_row(input key_t key, input int way, input mcfg_t c);
    logic [31:0] crc;
    crc = spec_crc(key ^ {4{c.seed[way]}}, way == 0 ? HASH_POLY0 : HASH_POLY1);
    return (crc[10:0] & c.mask[way]) | c.base[way];
  endfunction

  function automatic int key_len_of(input mcfg_t c);
    return (c.key_len > 16) ? 16 : int'(c.key_len);
  endfunction

  function automatic key_t key_of(input phv_t phv, input mcfg_t c);
    key_t key;
    logic [PHV_BITS-1:0] data;
    data = phv.data;
    key  = '0;
    for (int j = 0; j < key_len_of(c); j++) begin
      key[8*j+:8] = data[8*c.sel[j]+:8];
    end
    return key;
  endfunction

  function automatic fields_t fields_of(input exact_entry_t e);
    fields_t f;
    f.res_idx = e.res_idx;
    f.ad_addr = e.ad_addr;
    f.action  = e.action;
    return f;
  endfunction

  // model lookup in the stated order
  function automatic void model_lookup(input key_t key, input logic bank, output logic hit,
                                       output fields_t f, output int match_count);
    exact_entry_t cand[8];
    logic [10:0] r[2];
    r[0] = spec_row(key, 0, cfg_img[bank]);
    r[1] = spec_row(key, 1, cfg_img[bank]);
    for (int w = 0; w < 2; w++) begin
      for (int e = 0; e < 2; e++) begin
        cand[2*w+e] = way_img[w][r[w]][EXACT_ENTRY_W*e+:EXACT_ENTRY_W];
      end
    end
    for (int s = 0; s < 4; s++) cand[4+s] = stash_img[bank][s];
    hit = 1'b0;
    f = '0;
    match_count = 0;
    for (int c = 0; c < 8; c++) begin
      if (cand[c].valid && cand[c].key == key) begin
        if (!hit) begin
          f = fields_of(cand[c]);
          if (c >= 4) n_stash_hit[bank]++;
        end else if (f != fields_of(cand[c])) begin
          $error("model: duplicate key with different fields");
          errors++;
        end
        hit = 1'b1;
        match_count++;
      end
    end
  endfunction

  function automatic logic [INSTR_W-1:0] instr_row(input int action);
    logic [INSTR_W-1:0] row;
    for (int c = 0; c < VLIW_CHUNKS; c++) row[VLIW_CHUNK_W*c+:VLIW_CHUNK_W] = instr_img[action][c];
    return row;
  endfunction

  // only salu instruction 0 is programmed, which sets lo to C0 and outputs the new lo
  // meter rows keep the zeros of init and their buckets stay empty, so a packet is red unless
  // its length is 0
  function automatic void model_stateful(input mcfg_t mc, input phv_t phv, inout exp_t e);
    logic [7:0] entry;
    entry = mc.action_map[e.fields.action];
    for (int u = 0; u < NUM_SALU; u++) begin
      e.salu_due[u] = entry[3*u+2];
      if (e.salu_due[u] && entry[3*u+:2] != 2'd0) begin
        $error("bench: salu instruction other than 0 not modelled");
        errors++;
      end
    end
    e.salu_cont  = mc.salu_cont;
    e.salu_value = mc.salu_value;
    e.color_due  = entry[7];
    e.color      = (phv.data.h[C_PKT_LEN-H_BASE][13:0] == '0) ? 8'(COLOR_GREEN) : 8'(COLOR_RED);
  endfunction

  function automatic logic [31:0] cont_value(input phv_t phv, input int unsigned index);
    if (index < H_BASE) return 32'(phv.data.b[index-B_BASE]);
    if (index < W_BASE) return 32'(phv.data.h[index-H_BASE]);
    return phv.data.w[index-W_BASE];
  endfunction

  function automatic logic [31:0] cut_to(input int unsigned index, input logic [31:0] value);
    if (index < H_BASE) return 32'(value[7:0]);
    if (index < W_BASE) return 32'(value[15:0]);
    return value;
  endfunction

  // apply one slot to the reference state and build what must come out
  function automatic exp_t model_step(input item_t it);
    exp_t e;
    slot_t s;
    ctrl_t c;
    logic [CTRL_DATA_BITS-1:0] data;
    logic claimed;
    logic is_read;
    logic is_clear;
    int addr;
    s = it.slot;
    c = s.ctrl;
    e = '{
        valid: 1'b1,
        slot: s,
        check_phv: 1'b1,
        run: 1'b0,
        hit: 1'b0,
        fields: '0,
        ad: '0,
        instr: '0,
        salu_due: '0,
        salu_cont: '{default: '0},
        salu_value: '{default: '0},
        color_due: 1'b0,
        color: '0
    };
    data = s.phv.data[CTRL_DATA_BITS-1:0];
    addr = int'(c.addr);
    unique case (s.kind)
      SLOT_PKT: begin
        mcfg_t mc;
        e.slot.bank[STAGE_ID] = active_img;
        mc = cfg_img[active_img];
        if (mc.enable && s.next_table == 4'(STAGE_ID)) begin
          logic hit;
          fields_t f;
          int match_count;
          e.run = 1'b1;
          e.check_phv = 1'b0;
          hit = 1'b0;
          f = '0;
          match_count = 0;
          if (mc.kind == MATCH_EXACT || mc.kind == MATCH_EXACT_TERNARY) begin
            model_lookup(key_of(s.phv, mc), active_img, hit, f, match_count);
          end
          // with every liveness bit 0 no bucket is usable, and a selector lookup misses
          if (mc.kind == MATCH_SELECT && live_any) begin
            $error("bench: selector lookup modelled with a liveness bit set");
            errors++;
          end
          n_lookup++;
          if (hit) n_hit++;
          if (match_count > 1) n_dup++;
          if (it.moving) n_moving++;
          if (it.must_hit && (!hit || f != it.must)) begin
            $error("cuckoo: resident key not found by the reference lookup");
            errors++;
          end
          if (it.must_miss && hit) begin
            $error("cuckoo: removed key still found by the reference lookup");
            errors++;
          end
          e.hit = hit;
          e.fields = hit ? f : mc.miss;
          e.slot.next_table = hit ? mc.hit_next : mc.miss_next;
          e.ad = ad_img[e.fields.ad_addr];
          e.instr = instr_row(int'(e.fields.action));
          model_stateful(mc, s.phv, e);
        end else begin
          n_skip++;
        end
      end
      SLOT_FLIP: begin
        if (c.flip_mask[STAGE_ID]) begin
          active_img = !active_img;
          n_flip++;
        end
      end
      SLOT_CTRL: begin
        claimed  = 1'b0;
        is_read  = (c.op == OP_READ) || (c.op == OP_READ_CLEAR);
        is_clear = (c.op == OP_READ_CLEAR);
        if (c.op == OP_INIT) begin
          if (addr < EXACT_ROWS) begin
            way_img[0][addr] = '0;
            way_img[1][addr] = '0;
          end
          if (addr < AD_ROWS) begin
            ad_img[addr] = '0;
            claimed = 1'b1;
          end
          if (addr < NUM_ACTIONS) begin
            for (int k = 0; k < VLIW_CHUNKS; k++) instr_img[addr][k] = '0;
          end
        end else if (c.stage == 4'(STAGE_ID) && (c.op == OP_WRITE || is_read)) begin
          unique case (c.tbl)
            TBL_EXACT:
            if (addr < 2 * EXACT_ROWS) begin
              claimed = 1'b1;
              if (is_read)
                e.slot.phv.data[CTRL_DATA_BITS-1:0] =
                  CTRL_DATA_BITS'(way_img[addr/EXACT_ROWS][addr%EXACT_ROWS]);
              if (c.op == OP_WRITE)
                way_img[addr/EXACT_ROWS][addr%EXACT_ROWS] = data[EXACT_RAM_W-1:0];
              if (is_clear) way_img[addr/EXACT_ROWS][addr%EXACT_ROWS] = '0;
            end
            TBL_STASH:
            if (addr < 2 * STASH_ENTRIES) begin
              claimed = 1'b1;
              if (is_read)
                e.slot.phv.data[CTRL_DATA_BITS-1:0] = CTRL_DATA_BITS'(stash_img[addr/4][addr%4]);
              if (c.op == OP_WRITE) stash_img[addr/4][addr%4] = data[EXACT_ENTRY_W-1:0];
              if (is_clear) stash_img[addr/4][addr%4] = '0;
            end
            TBL_ACTION_DATA:
            if (addr < AD_ROWS) begin
              claimed = 1'b1;
              if (is_read) e.slot.phv.data[CTRL_DATA_BITS-1:0] = CTRL_DATA_BITS'(ad_img[addr]);
              if (c.op == OP_WRITE) ad_img[addr] = data[AD_W-1:0];
              if (is_clear) ad_img[addr] = '0;
            end
            TBL_INSTR:
            if (addr < 16 * NUM_ACTIONS && addr % 16 < VLIW_CHUNKS) begin
              claimed = 1'b1;
              if (is_read)
                e.slot.phv.data[CTRL_DATA_BITS-1:0] = CTRL_DATA_BITS'(instr_img[addr/16][addr%16]);
              if (c.op == OP_WRITE) instr_img[addr/16][addr%16] = data[VLIW_CHUNK_W-1:0];
              if (is_clear) instr_img[addr/16][addr%16] = '0;
            end
            // zero rows only, so that the buckets stay empty
            TBL_METER:
            if (addr < METER_ROWS && c.op == OP_WRITE) begin
              claimed = 1'b1;
              if (data != '0) begin
                $error("bench: meter row written with other than zero");
                errors++;
              end
            end else if (addr < METER_ROWS) begin
              $error("bench: meter read not modelled");
              errors++;
            end
            default: ;
          endcase
        end
        if (is_read && claimed) n_reads++;
        if (is_clear && claimed) n_read_clear++;
        if (!claimed) n_unclaimed++;
        e.slot.ctrl.claimed = s.ctrl.claimed | claimed;
      end
      default: ;
    endcase
    return e;
  endfunction

  // issue one slot per clock and keep its expectation
  always @(negedge clk) begin
    if (running) begin
      item_t it;
      if (slot_q.size() != 0) begin
        it = slot_q.pop_front();
      end else begin
        it = '{slot: '0, must_hit: 1'b0, must_miss: 1'b0, must: '0, moving: 1'b0};
      end
      in_slot = it.slot;
      exp_buf[cyc%EXP_DEPTH] = model_step(it);
    end else begin
      in_slot = '0;
    end
  end

  always @(posedge clk) cyc <= cyc + 1;

  // compare what leaves with the reference
  task automatic check(input logic ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cyc, what);
    end
  endtask

  always @(negedge clk) begin
    if (running && cyc >= LAT) begin
      exp_t e;
      cont_idx_t cont;
      logic [31:0] seen;
      e = exp_buf[(cyc-LAT)%EXP_DEPTH];
      if (e.valid) begin
        check(next_bus.out.kind == e.slot.kind, "kind");
        if (e.slot.kind != SLOT_IDLE) begin
          check(next_bus.out.next_table == e.slot.next_table, "next table");
          check(next_bus.out.bank == e.slot.bank, "bank");
          check(next_bus.out.ctrl == e.slot.ctrl, "control header or claimed");
          for (int u = 0; u < NUM_SALU; u++) begin
            if (e.salu_due[u]) begin
              cont = e.salu_cont[u];
              seen = cont_value(next_bus.out.phv, cont);
              check(next_bus.out.phv.valid[cont] && seen == cut_to(cont, e.salu_value[u]),
                    $sformatf("salu %0d output in container %0d", u, cont));
              n_salu_out++;
            end
          end
          if (e.color_due) begin
            seen = 32'(next_bus.out.phv.data.b[C_COLOR-B_BASE]);
            check(next_bus.out.phv.valid[C_COLOR] && seen == 32'(e.color), "meter color");
            n_color++;
            if (e.color == 8'(COLOR_GREEN)) n_green++;
          end
          if (e.check_phv) begin
            check(next_bus.out.phv == e.slot.phv, $sformatf(
                  "phv or read data (op %0d table %0d addr %0d, low word %08x want %08x)",
                  e.slot.ctrl.op,
                  e.slot.ctrl.tbl,
                  e.slot.ctrl.addr,
                  next_bus.out.phv.data[31:0],
                  e.slot.phv.data[31:0]
                  ));
          end
        end
      end
      exp_buf[(cyc-LAT)%EXP_DEPTH].valid = 1'b0;
    end
    if (running && cyc >= RESULT_POS) begin
      exp_t e;
      e = exp_buf[(cyc-RESULT_POS)%EXP_DEPTH];
      if (e.valid && e.run) begin
        check(u_dut.result_r.hit == e.hit, "hit");
        check(u_dut.result_r.action == e.fields.action, "action id");
        check(u_dut.result_r.ad_addr == e.fields.ad_addr, "action-data address");
        check(u_dut.result_r.res_idx == e.fields.res_idx, "resource index");
      end
    end
    if (running && cyc >= FETCH_POS) begin
      exp_t e;
      e = exp_buf[(cyc-FETCH_POS)%EXP_DEPTH];
      if (e.valid && e.run) begin
        check(u_dut.ad_a1 == e.ad, "fetched action data");
        check(u_dut.instr_a1 == e.instr, "fetched instruction");
        n_fetch++;
      end
    end
  end

  // watchdog
  always @(posedge clk) begin
    if (cyc > WATCHDOG) begin
      $error("watchdog: %0d cycles", cyc);
      $finish;
    end
  end

  // slot builders
  function automatic phv_t random_phv();
    phv_t p;
    logic [PHV_BITS+NUM_CONT-1:0] bits;
    for (int i = 0; i < (PHV_BITS + NUM_CONT) / 32; i++) bits[32*i+:32] = $urandom();
    p = bits;
    return p;
  endfunction

  function automatic key_t random_key();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  function automatic slot_t packet_for(input key_t key, input mcfg_t c, input logic [3:0] next);
    slot_t s;
    logic [PHV_BITS-1:0] data;
    s = '0;
    s.kind = SLOT_PKT;
    s.next_table = next;
    s.bank = 12'($urandom());
    s.phv = random_phv();
    data = s.phv.data;
    for (int j = 0; j < key_len_of(c); j++) data[8*c.sel[j]+:8] = key[8*j+:8];
    s.phv.data = data;
    return s;
  endfunction

  function automatic slot_t ctrl_slot(input ctrl_op_e op, input table_e tbl, input int addr,
                                      input logic [CTRL_DATA_BITS-1:0] data, input int stage);
    slot_t s;
    s = '0;
    s.kind = SLOT_CTRL;
    s.ctrl.op = op;
    s.ctrl.stage = 4'(stage);
    s.ctrl.tbl = tbl;
    s.ctrl.addr = 16'(addr);
    s.phv.data[CTRL_DATA_BITS-1:0] = data;
    return s;
  endfunction

  task automatic push(input slot_t s, input logic must_hit = 1'b0, input fields_t must = '0,
                      input logic moving = 1'b0, input logic must_miss = 1'b0);
    slot_q.push_back('{slot: s, must_hit: must_hit, must_miss: must_miss, must: must,
                     moving: moving});
    while (slot_q.size() > 64) @(negedge clk);
  endtask

  task automatic drain(input int extra = LAT + 2);
    while (slot_q.size() != 0) @(negedge clk);
    repeat (extra) @(negedge clk);
  endtask

  task automatic push_ctrl(input ctrl_op_e op, input table_e tbl, input int addr,
                           input logic [CTRL_DATA_BITS-1:0] data = '0);
    push(ctrl_slot(op, tbl, addr, data, STAGE_ID));
  endtask

  task automatic push_flip(input logic [NUM_STAGES-1:0] mask);
    slot_t s;
    if (mask[STAGE_ID]) sw_active = !sw_active;
    s = '0;
    s.kind = SLOT_FLIP;
    s.ctrl.op = OP_FLIP;
    s.ctrl.flip_mask = mask;
    push(s);
  endtask


  task automatic lookup(input key_t key, input logic moving = 1'b0);
    if (!table_live) begin
      push(packet_for(key, cfg_img[sw_active], 4'(STAGE_ID)));
    end else if (resident.exists(key)) begin
      exact_entry_t e;
      int loc;
      loc = resident[key];
      if (loc >= 0) e = sw_row[loc/8192][(loc/2)%EXACT_ROWS][loc%2];
      else e = sw_stash[0][-loc-1];
      push(packet_for(key, cfg_img[sw_active], 4'(STAGE_ID)), 1'b1, fields_of(e), moving);
    end else begin
      push(packet_for(key, cfg_img[sw_active], 4'(STAGE_ID)), 1'b0, '0, moving, 1'b1);
    end
  endtask

  task automatic lookup_random_resident();
    for (int t = 0; t < 32; t++) begin
      int w;
      int r;
      int e;
      w = $urandom_range(1);
      r = $urandom_range(EXACT_ROWS - 1);
      e = $urandom_range(1);
      if (sw_row[w][r][e].valid) begin
        lookup(sw_row[w][r][e].key);
        return;
      end
    end
    lookup(last_key);
  endtask

  // ring access
  task automatic ring_access(input logic write, input logic [19:0] addr, input logic [31:0] data,
                             output logic ack, output logic [31:0] rdata);
    ring_in = '{valid: 1'b1, write: write, addr: addr, data: data, ack: 1'b0};
    @(negedge clk);
    ring_in = '0;
    check(ring_out.valid && ring_out.addr == addr && ring_out.write == write, $sformatf(
          "ring passes on: %0b %05x %0b want %05x",
          ring_out.valid,
          ring_out.addr,
          ring_out.write,
          addr
          ));
    ack   = ring_out.ack;
    rdata = ring_out.data;
    n_ring++;
  endtask

  task automatic reg_write(input logic [11:0] offset, input logic [31:0] data);
    logic ack;
    logic [31:0] rdata;
    logic bank;
    bank = !active_img;
    ring_access(1'b1, BASE | 20'(offset), data, ack, rdata);
    check(ack, $sformatf("write ack at 0x%03x", offset));
    unique case (offset)
      SREG_TABLE_CTRL: begin
        cfg_img[bank].enable = data[0];
        cfg_img[bank].kind   = data[3:1];
      end
      SREG_EXACT_KEY: cfg_img[bank].key_len = data[4:0];
      SREG_NEXT_TABLE: begin
        cfg_img[bank].hit_next  = data[3:0];
        cfg_img[bank].miss_next = data[7:4];
      end
      SREG_MISS_ACTION: begin
        cfg_img[bank].miss.action  = data[4:0];
        cfg_img[bank].miss.ad_addr = data[19:8];
      end
      SREG_MISS_RESOURCE: cfg_img[bank].miss.res_idx = data[13:0];
      SREG_HASH_SEED0: cfg_img[bank].seed[0] = data;
      SREG_HASH_SEED1: cfg_img[bank].seed[1] = data;
      SREG_WAY0_ROWS: begin
        cfg_img[bank].mask[0] = data[10:0];
        cfg_img[bank].base[0] = data[26:16];
      end
      SREG_WAY1_ROWS: begin
        cfg_img[bank].mask[1] = data[10:0];
        cfg_img[bank].base[1] = data[26:16];
      end
      default: cfg_img[bank].sel[(offset-SREG_EXACT_KEY_SEL)/4] = data[8:0];
    endcase
  endtask

  task automatic reg_read_check(input logic [11:0] offset, input logic [31:0] want);
    logic ack;
    logic [31:0] rdata;
    ring_access(1'b0, BASE | 20'(offset), 32'hDEAD_BEEF, ack, rdata);
    check(ack && rdata == want, $sformatf(
          "read 0x%03x: ack %0b, %08x, want %08x", offset, ack, rdata, want));
  endtask

  // a register outside the bench's copy of the banks
  task automatic reg_write_plain(input logic [11:0] offset, input logic [31:0] data);
    logic ack;
    logic [31:0] rdata;
    ring_access(1'b1, BASE | 20'(offset), data, ack, rdata);
    check(ack, $sformatf("write ack at 0x%03x", offset));
  endtask

  task automatic no_register(input logic [11:0] offset);
    logic ack;
    logic [31:0] rdata;
    logic [31:0] data;
    data = $urandom();
    ring_access(1'b1, BASE | 20'(offset), data, ack, rdata);
    check(!ack, $sformatf("write to free offset 0x%03x is not acknowledged", offset));
    data = $urandom();
    ring_access(1'b0, BASE | 20'(offset), data, ack, rdata);
    check(!ack && rdata == data, $sformatf("read of free offset 0x%03x passes unchanged", offset));
  endtask

  // clipped is computed from first, count and the chaining of the same shadow bank
  task automatic tern_range_check(input int len, input int first, input int count);
    int   limit;
    logic clipped;
    limit   = (len > TERN_HALF_BYTES) ? TERN_PAIRS : TERN_ENTRIES;
    clipped = (count != 0) && (first + count > limit);
    reg_write_plain(SREG_TERN_KEY, 32'(len));
    reg_write_plain(SREG_TERN_RANGE, {15'd0, 1'b1, 8'(count), 8'(first)});
    reg_read_check(SREG_TERN_RANGE, {15'd0, clipped, 8'(count), 8'(first)});
  endtask

  // program the shadow bank and read it back
  task automatic program_shadow(
      input logic [2:0] kind, input logic enable, input int len, input logic [3:0] hit_next,
      input logic [3:0] miss_next, input fields_t miss, input logic [31:0] seed0,
      input logic [31:0] seed1, input logic [10:0] mask0, input logic [10:0] base0,
      input logic [10:0] mask1, input logic [10:0] base1, input int sel_first, input int sel_step);
    reg_write(SREG_TABLE_CTRL, {28'd0, kind, enable});
    reg_write(SREG_EXACT_KEY, 32'(len));
    reg_write(SREG_NEXT_TABLE, {24'd0, miss_next, hit_next});
    reg_write(SREG_MISS_ACTION, {12'd0, miss.ad_addr, 3'd0, miss.action});
    reg_write(SREG_MISS_RESOURCE, {18'd0, miss.res_idx});
    reg_write(SREG_HASH_SEED0, seed0);
    reg_write(SREG_HASH_SEED1, seed1);
    reg_write(SREG_WAY0_ROWS, {5'd0, base0, 5'd0, mask0});
    reg_write(SREG_WAY1_ROWS, {5'd0, base1, 5'd0, mask1});
    for (int j = 0; j < 16; j++)
      reg_write(SREG_EXACT_KEY_SEL + 12'(4 * j), 32'(sel_first + sel_step * j));
    reg_read_check(SREG_TABLE_CTRL, {28'd0, kind, enable});
    reg_read_check(SREG_EXACT_KEY, 32'(len));
    reg_read_check(SREG_NEXT_TABLE, {24'd0, miss_next, hit_next});
    reg_read_check(SREG_MISS_ACTION, {12'd0, miss.ad_addr, 3'd0, miss.action});
    reg_read_check(SREG_MISS_RESOURCE, {18'd0, miss.res_idx});
    reg_read_check(SREG_HASH_SEED0, seed0);
    reg_read_check(SREG_HASH_SEED1, seed1);
    reg_read_check(SREG_WAY0_ROWS, {5'd0, base0, 5'd0, mask0});
    reg_read_check(SREG_WAY1_ROWS, {5'd0, base1, 5'd0, mask1});
    for (int j = 0; j < 16; j++)
      reg_read_check(SREG_EXACT_KEY_SEL + 12'(4 * j), 32'(sel_first + sel_step * j));
  endtask

  // flip and wait until the marker has left the stage
  task automatic flip_and_settle();
    push_flip(NUM_STAGES'(1) << STAGE_ID);
    drain();
    reg_read_check(SREG_STATUS, {31'd0, active_img});
  endtask

  // software table writes
  function automatic logic [EXACT_RAM_W-1:0] sw_row_data(input int way, input int row);
    return {sw_row[way][row][1], sw_row[way][row][0]};
  endfunction

  task automatic write_row(input int way, input int row);
    push_ctrl(OP_WRITE, TBL_EXACT, way * EXACT_ROWS + row, CTRL_DATA_BITS'(sw_row_data(way, row)));
  endtask

  task automatic write_stash(input int bank, input int entry);
    push_ctrl(OP_WRITE, TBL_STASH, bank * 4 + entry, CTRL_DATA_BITS'(sw_stash[bank][entry]));
  endtask

  function automatic int loc_of(input int way, input int row, input int entry);
    return way * 8192 + row * 2 + entry;
  endfunction

  // cuckoo insert: breadth-first search for a free entry, then move from the far end,
  // each move a copy to the new place followed by the overwrite of the old place
  int bfs_way[BFS_LIMIT];
  int bfs_row[BFS_LIMIT];
  int bfs_parent[BFS_LIMIT];
  int bfs_entry[BFS_LIMIT];
  bit visited[EXACT_WAYS][EXACT_ROWS];

  function automatic int free_entry(input int way, input int row);
    for (int e = 0; e < 2; e++) if (!sw_row[way][row][e].valid) return e;
    return -1;
  endfunction

  task automatic insert(input exact_entry_t ent, output logic ok);
    int head;
    int tail;
    int found;
    int slot;
    int cur;
    mcfg_t c;
    c = cfg_img[sw_active];
    ok = 1'b0;
    tail = 0;
    for (int w = 0; w < 2; w++) begin
      bfs_way[tail] = w;
      bfs_row[tail] = int'(spec_row(ent.key, w, c));
      bfs_parent[tail] = -1;
      bfs_entry[tail] = -1;
      visited[w][bfs_row[tail]] = 1'b1;
      tail++;
    end
    head  = 0;
    found = -1;
    while (head < tail && found < 0) begin
      if (free_entry(bfs_way[head], bfs_row[head]) >= 0) begin
        found = head;
      end else begin
        for (int e = 0; e < 2 && tail < BFS_LIMIT; e++) begin
          int ow;
          int orow;
          ow   = 1 - bfs_way[head];
          orow = int'(spec_row(sw_row[bfs_way[head]][bfs_row[head]][e].key, ow, c));
          if (!visited[ow][orow]) begin
            visited[ow][orow] = 1'b1;
            bfs_way[tail] = ow;
            bfs_row[tail] = orow;
            bfs_parent[tail] = head;
            bfs_entry[tail] = e;
            tail++;
          end
        end
      end
      head++;
    end
    for (int n = 0; n < tail; n++) visited[bfs_way[n]][bfs_row[n]] = 1'b0;
    if (found < 0) return;
    cur  = found;
    slot = free_entry(bfs_way[cur], bfs_row[cur]);
    while (bfs_parent[cur] >= 0) begin
      int p;
      exact_entry_t v;
      p = bfs_parent[cur];
      v = sw_row[bfs_way[p]][bfs_row[p]][bfs_entry[cur]];
      sw_row[bfs_way[cur]][bfs_row[cur]][slot] = v;
      write_row(bfs_way[cur], bfs_row[cur]);
      resident[v.key] = loc_of(bfs_way[cur], bfs_row[cur], slot);
      n_moves++;
      // the moving key sits in both places now
      lookup(v.key, 1'b1);
      lookup_random_resident();
      lookup(v.key, 1'b1);
      slot = bfs_entry[cur];
      cur  = p;
    end
    sw_row[bfs_way[cur]][bfs_row[cur]][slot] = ent;
    write_row(bfs_way[cur], bfs_row[cur]);
    resident[ent.key] = loc_of(bfs_way[cur], bfs_row[cur], slot);
    last_key = ent.key;
    ok = 1'b1;
  endtask

  function automatic exact_entry_t random_entry();
    exact_entry_t e;
    e.valid   = 1'b1;
    e.key     = random_key();
    e.action  = 5'($urandom());
    e.ad_addr = 12'($urandom_range(63));
    e.res_idx = 14'($urandom());
    return e;
  endfunction

  function automatic logic [CTRL_DATA_BITS-1:0] random_data();
    logic [CTRL_DATA_BITS-1:0] d;
    for (int i = 0; i < CTRL_DATA_BITS / 32; i++) d[32*i+:32] = $urandom();
    return d;
  endfunction

  // remove keys of a row from the software view
  task automatic forget_row(input int way, input int row);
    for (int e = 0; e < 2; e++) begin
      if (sw_row[way][row][e].valid) resident.delete(sw_row[way][row][e].key);
      sw_row[way][row][e] = '0;
    end
  endtask

  // phases
  task automatic phase_init();
    for (int a = 0; a < INIT_ROWS; a++) begin
      push(ctrl_slot(OP_INIT, TBL_EXACT, a, '0, a % NUM_STAGES));
    end
    drain();
    // a few rows read back as zero
    for (int i = 0; i < 8; i++) begin
      int r;
      r = $urandom_range(EXACT_ROWS - 1);
      push_ctrl(OP_READ, TBL_EXACT, r, random_data());
      push_ctrl(OP_READ, TBL_EXACT, EXACT_ROWS + r, random_data());
      push_ctrl(OP_READ, TBL_ACTION_DATA, $urandom_range(AD_ROWS - 1), random_data());
      push_ctrl(OP_READ, TBL_INSTR, $urandom_range(NUM_ACTIONS - 1) * 16 + $urandom_range(13),
                random_data());
      n_init_check++;
    end
    drain();
    planned_done++;
  endtask

  task automatic phase_ring();
    logic ack;
    logic [31:0] rdata;
    // unknown offsets, read-only status, the dependency register, another stage
    ring_access(1'b1, BASE | 20'h030, 32'h1, ack, rdata);
    check(!ack, "write to an unknown offset is not acknowledged");
    ring_access(1'b0, BASE | 20'h120, 32'h5A, ack, rdata);
    check(!ack && rdata == 32'h5A, "read of an unknown offset passes unchanged");
    ring_access(1'b1, BASE | 20'(SREG_STATUS), 32'h1, ack, rdata);
    check(!ack, "write to STAGE_STATUS is not acknowledged");
    reg_read_check(SREG_STATUS, 32'd0);
    ring_access(1'b1, BASE | 20'(SREG_DEPENDENCY), 32'h2, ack, rdata);
    check(ack, "DEPENDENCY write");
    reg_read_check(SREG_DEPENDENCY, 32'h2);
    ring_access(1'b1, BASE | 20'(SREG_DEPENDENCY), 32'h0, ack, rdata);
    reg_read_check(SREG_DEPENDENCY, 32'h0);
    ring_access(1'b1, 20'(STAGE_BASE + (STAGE_ID + 1) * STAGE_STRIDE), 32'h7, ack, rdata);
    check(!ack && rdata == 32'h7, "another stage's write passes unchanged");

    // gaps in the gateway and salu blocks, and the first offsets past them
    for (int c = 0; c < GW_CMPS; c++) no_register(SREG_GW_CMP + 12'(16 * c + 12));
    no_register(SREG_GW_CMP + 12'h040);
    no_register(SREG_SALU + 12'h080);
    no_register(SREG_LIVE + 12'h040);

    // liveness words: zero after reset, written and read back, then cleared
    begin
      logic [31:0] word[LIVE_WORDS];
      for (int n = 0; n < LIVE_WORDS; n++) reg_read_check(SREG_LIVE + 12'(4 * n), 32'd0);
      for (int n = 0; n < LIVE_WORDS; n++) begin
        word[n] = $urandom();
        reg_write_plain(SREG_LIVE + 12'(4 * n), word[n]);
      end
      live_any = 1'b1;
      reg_read_check(SREG_DEPENDENCY, 32'h0);
      for (int n = LIVE_WORDS - 1; n >= 0; n--) reg_read_check(SREG_LIVE + 12'(4 * n), word[n]);
      for (int n = 0; n < LIVE_WORDS; n++) reg_write_plain(SREG_LIVE + 12'(4 * n), 32'd0);
      live_any = 1'b0;
      for (int n = 0; n < LIVE_WORDS; n++) reg_read_check(SREG_LIVE + 12'(4 * n), 32'd0);
    end

    // ternary region ends, unchained and chained, then back to the reset values
    tern_range_check(20, 250, 6);
    tern_range_check(20, 251, 6);
    tern_range_check(20, 2, 255);
    tern_range_check(20, 255, 0);
    tern_range_check(21, 100, 28);
    tern_range_check(21, 100, 29);
    tern_range_check(40, 200, 0);
    tern_range_check(40, 0, 255);
    repeat (16) tern_range_check($urandom_range(40), $urandom_range(255), $urandom_range(255));
    tern_range_check(0, 255, 255);
    reg_write_plain(SREG_TERN_RANGE, 32'd0);
    planned_done++;
  endtask

  task automatic phase_fill();
    int target;
    fields_t none;
    none   = '0;
    target = FILL_TARGET;
    while (resident.num() < target) begin
      exact_entry_t ent;
      logic ok;
      ent = random_entry();
      insert(ent, ok);
      if (!ok) begin
        int s;
        s = -1;
        for (int k = 0; k < 3 && s < 0; k++) if (!sw_stash[0][k].valid) s = k;
        if (s < 0) begin
          n_fail_insert++;
          if (n_fail_insert > 64) break;
        end else begin
          // overflow keys go to the stash of both banks so that flips keep them
          sw_stash[0][s] = ent;
          sw_stash[1][s] = ent;
          write_stash(0, s);
          write_stash(1, s);
          resident[ent.key] = -s - 1;
          n_stash_insert++;
        end
      end
      lookup(ent.key);
      lookup_random_resident();
      if ($urandom_range(7) == 0) lookup(random_key());
      if ($urandom_range(15) == 0) push(packet_for(ent.key, cfg_img[sw_active], 4'(STAGE_ID + 1)));
    end
    drain();
    check(resident.num() >= FILL_MIN, $sformatf("fill %0d of %0d", resident.num(), TABLE_ENTRIES));
    planned_done++;
  endtask

  // a key placed in both ways at once, then one copy removed
  task automatic phase_duplicate();
    exact_entry_t ent;
    int r0;
    int r1;
    int e0;
    int e1;
    int tries;
    tries = 0;
    do begin
      ent = random_entry();
      r0  = int'(spec_row(ent.key, 0, cfg_img[sw_active]));
      r1  = int'(spec_row(ent.key, 1, cfg_img[sw_active]));
      e0  = free_entry(0, r0);
      e1  = free_entry(1, r1);
      tries++;
    end while ((e0 < 0 || e1 < 0) && tries < 100000);
    check(e0 >= 0 && e1 >= 0, "room for a duplicate");
    if (e0 < 0 || e1 < 0) return;
    sw_row[1][r1][e1] = ent;
    write_row(1, r1);
    resident[ent.key] = loc_of(1, r1, e1);
    lookup(ent.key, 1'b1);
    sw_row[0][r0][e0] = ent;
    write_row(0, r0);
    lookup(ent.key, 1'b1);
    lookup(ent.key, 1'b1);
    sw_row[1][r1][e1] = '0;
    write_row(1, r1);
    resident[ent.key] = loc_of(0, r0, e0);
    lookup(ent.key, 1'b1);
    drain();
    planned_done++;
  endtask

  task automatic stash_pair(input exact_entry_t s0, input exact_entry_t s1);
    push(packet_for(s0.key, cfg_img[sw_active], 4'(STAGE_ID)), sw_active == 0, fields_of(s0), 1'b0,
         sw_active != 0);
    push(packet_for(s1.key, cfg_img[sw_active], 4'(STAGE_ID)), sw_active == 1, fields_of(s1), 1'b0,
         sw_active != 1);
  endtask

  // stash entry 3 of each bank holds a key of its own; flips choose which one hits
  task automatic phase_stash_flip();
    exact_entry_t s0;
    exact_entry_t s1;
    fields_t none;
    none = '0;
    s0 = random_entry();
    s1 = random_entry();
    sw_stash[0][3] = s0;
    sw_stash[1][3] = s1;
    write_stash(0, 3);
    write_stash(1, 3);
    for (int round = 0; round < 4; round++) begin
      repeat (4) begin
        stash_pair(s0, s1);
        lookup_random_resident();
      end
      // packets on both sides of the marker
      push_flip(NUM_STAGES'(1) << STAGE_ID);
      repeat (4) stash_pair(s0, s1);
      drain();
      reg_read_check(SREG_STATUS, {31'd0, active_img});
      check(active_img == sw_active, "bank after flip");
    end
    // a flip for other stages leaves this one alone
    push_flip(~(NUM_STAGES'(1) << STAGE_ID));
    drain();
    reg_read_check(SREG_STATUS, {31'd0, active_img});
    // reads of both stash sets
    for (int a = 0; a < 8; a++) push_ctrl(OP_READ, TBL_STASH, a, random_data());
    drain();
    check(n_stash_hit[0] > 0 && n_stash_hit[1] > 0, "stash hits in both banks");
    planned_done++;
  endtask

  // table, action-data and instruction accesses among back-to-back packets
  task automatic phase_traffic_access();
    for (int i = 0; i < 600; i++) begin
      int pick;
      pick = $urandom_range(9);
      unique case (pick)
        0: push_ctrl(OP_READ, TBL_EXACT, $urandom_range(2 * EXACT_ROWS - 1), random_data());
        1: push_ctrl(OP_READ, TBL_STASH, $urandom_range(7), random_data());
        2: push_ctrl(OP_WRITE, TBL_ACTION_DATA, $urandom_range(63), random_data());
        3: push_ctrl(OP_READ, TBL_ACTION_DATA, $urandom_range(63), random_data());
        4:
        push_ctrl(OP_WRITE, TBL_INSTR, $urandom_range(NUM_ACTIONS - 1) * 16 + $urandom_range(13),
                  random_data());
        5:
        push_ctrl(OP_READ, TBL_INSTR, $urandom_range(NUM_ACTIONS - 1) * 16 + $urandom_range(13),
                  random_data());
        6: begin
          // rewrite a resident row with the same contents
          int w;
          int r;
          w = $urandom_range(1);
          r = $urandom_range(EXACT_ROWS - 1);
          write_row(w, r);
        end
        default: ;
      endcase
      repeat ($urandom_range(3)) lookup_random_resident();
      if ($urandom_range(3) == 0) lookup(random_key());
    end
    drain();
    planned_done++;
  endtask

  // slots that no table of this stage takes
  task automatic phase_unclaimed();
    push(ctrl_slot(OP_WRITE, TBL_EXACT, 5, random_data(), STAGE_ID + 1));
    push(ctrl_slot(OP_READ, TBL_EXACT, 5, random_data(), STAGE_ID + 1));
    push_ctrl(OP_WRITE, TBL_EXACT, 2 * EXACT_ROWS, random_data());
    push_ctrl(OP_READ, TBL_EXACT, 2 * EXACT_ROWS + 7, random_data());
    push_ctrl(OP_WRITE, TBL_STASH, 8, random_data());
    push_ctrl(OP_READ, TBL_ACTION_DATA, AD_ROWS, random_data());
    push_ctrl(OP_WRITE, TBL_INSTR, 14, random_data());
    push_ctrl(OP_READ, TBL_INSTR, 15, random_data());
    push_ctrl(OP_WRITE, TBL_INSTR, 16 * NUM_ACTIONS, random_data());
    push_ctrl(OP_WRITE, TBL_TCAM, TERN_ENTRIES, random_data());
    push_ctrl(OP_READ, TBL_COUNTER, COUNTER_ROWS, random_data());
    push_ctrl(OP_READ, TBL_TCAM_PAIR, TERN_PAIRS, random_data());
    push_ctrl(OP_READ, TBL_SALU0, SALU_ROWS, random_data());
    push_ctrl(OP_READ, TBL_SALU1, SALU_ROWS, random_data());
    push_ctrl(OP_READ, TBL_METER, METER_ROWS, random_data());
    push_ctrl(OP_NOP, TBL_EXACT, 0, random_data());
    push(ctrl_slot(OP_INIT, TBL_EXACT, COUNTER_ROWS + 3, '0, 0));
    repeat (8) lookup_random_resident();
    drain();
    planned_done++;
  endtask

  // read-and-clear under back-to-back traffic
  task automatic phase_read_clear();
    int w;
    int r;
    key_t gone[$];
    exact_entry_t victim;
    key_t vkey;
    int ad_row;
    int act;
    // a full way row
    do begin
      w = $urandom_range(1);
      r = $urandom_range(EXACT_ROWS - 1);
    end while (!(sw_row[w][r][0].valid && sw_row[w][r][1].valid));
    gone.push_back(sw_row[w][r][0].key);
    gone.push_back(sw_row[w][r][1].key);
    forget_row(w, r);
    push_ctrl(OP_READ_CLEAR, TBL_EXACT, w * EXACT_ROWS + r, random_data());
    foreach (gone[i]) lookup(gone[i]);
    foreach (gone[i]) lookup(gone[i]);
    repeat (4) lookup_random_resident();
    push_ctrl(OP_READ, TBL_EXACT, w * EXACT_ROWS + r, random_data());
    lookup(gone[0]);
    drain();

    // a deferred clear must not take the clock of a write to the other way
    do begin
      w = $urandom_range(1);
      r = $urandom_range(EXACT_ROWS - 1);
    end while (!(sw_row[w][r][0].valid && sw_row[w][r][1].valid));
    gone.delete();
    gone.push_back(sw_row[w][r][0].key);
    gone.push_back(sw_row[w][r][1].key);
    forget_row(w, r);
    push_ctrl(OP_READ_CLEAR, TBL_EXACT, w * EXACT_ROWS + r, random_data());
    lookup(gone[0]);
    write_row(1 - w, r);
    lookup(gone[1]);
    push_ctrl(OP_WRITE, TBL_ACTION_DATA, 40, random_data());
    push_ctrl(OP_READ_CLEAR, TBL_ACTION_DATA, 40, random_data());
    lookup_random_resident();
    push_ctrl(OP_WRITE, TBL_INSTR, 3 * 16 + 7, random_data());
    lookup_random_resident();
    push_ctrl(OP_READ, TBL_EXACT, w * EXACT_ROWS + r, random_data());
    push_ctrl(OP_READ, TBL_ACTION_DATA, 40, random_data());
    drain();
    push_ctrl(OP_READ, TBL_EXACT, w * EXACT_ROWS + r, random_data());
    push_ctrl(OP_READ, TBL_ACTION_DATA, 40, random_data());
    drain();

    // a deferred clear drains in the clock of a write to another table, before the next clear
    push_ctrl(OP_WRITE, TBL_ACTION_DATA, 41, random_data());
    push_ctrl(OP_WRITE, TBL_ACTION_DATA, 42, random_data());
    drain();
    push_ctrl(OP_READ_CLEAR, TBL_ACTION_DATA, 41, random_data());
    write_row(w, r);
    push_ctrl(OP_READ_CLEAR, TBL_ACTION_DATA, 42, random_data());
    drain();
    push_ctrl(OP_READ, TBL_ACTION_DATA, 41, random_data());
    push_ctrl(OP_READ, TBL_ACTION_DATA, 42, random_data());
    drain();

    // the drain clock's write to another table carries nonzero data, which the row must not take
    push_ctrl(OP_WRITE, TBL_ACTION_DATA, 43, random_data());
    push_ctrl(OP_WRITE, TBL_ACTION_DATA, 44, random_data());
    drain();
    do begin
      w = $urandom_range(1);
      r = $urandom_range(EXACT_ROWS - 1);
    end while (!sw_row[w][r][0].valid);
    push_ctrl(OP_READ_CLEAR, TBL_ACTION_DATA, 43, random_data());
    write_row(w, r);
    push_ctrl(OP_READ_CLEAR, TBL_ACTION_DATA, 44, random_data());
    push(ctrl_slot(OP_WRITE, TBL_EXACT, 5, random_data(), STAGE_ID + 1));
    drain();
    push_ctrl(OP_READ, TBL_ACTION_DATA, 43, random_data());
    push_ctrl(OP_READ, TBL_ACTION_DATA, 44, random_data());
    drain();

    // an action-data row and an instruction chunk that a resident key uses
    void'(resident.first(vkey));
    while (resident[vkey] < 0) void'(resident.next(vkey));
    victim = sw_row[resident[vkey]/8192][(resident[vkey]/2)%EXACT_ROWS][resident[vkey]%2];
    ad_row = int'(victim.ad_addr);
    act = int'(victim.action);
    push_ctrl(OP_WRITE, TBL_ACTION_DATA, ad_row, random_data());
    push_ctrl(OP_WRITE, TBL_INSTR, act * 16 + 5, random_data());
    lookup(vkey);
    push_ctrl(OP_READ_CLEAR, TBL_ACTION_DATA, ad_row, random_data());
    lookup(vkey);
    lookup(vkey);
    push_ctrl(OP_READ_CLEAR, TBL_INSTR, act * 16 + 5, random_data());
    lookup(vkey);
    lookup(vkey);
    push_ctrl(OP_READ, TBL_ACTION_DATA, ad_row, random_data());
    push_ctrl(OP_READ, TBL_INSTR, act * 16 + 5, random_data());
    lookup(vkey);

    // a stash entry
    if (sw_stash[sw_active][3].valid) begin
      vkey = sw_stash[sw_active][3].key;
      push(packet_for(vkey, cfg_img[sw_active], 4'(STAGE_ID)), 1'b1, fields_of(
           sw_stash[sw_active][3]));
      sw_stash[sw_active][3] = '0;
      push_ctrl(OP_READ_CLEAR, TBL_STASH, int'(sw_active) * 4 + 3, random_data());
      push(packet_for(vkey, cfg_img[sw_active], 4'(STAGE_ID)), 1'b0, '0, 1'b0, 1'b1);
      push_ctrl(OP_READ, TBL_STASH, int'(sw_active) * 4 + 3, random_data());
    end else begin
      check(1'b0, "stash entry for read-and-clear");
    end
    drain();
    planned_done++;
  endtask

  // one init slot in the middle of traffic
  task automatic phase_init_row();
    int   r;
    key_t gone[$];
    r = 17;
    for (int w = 0; w < 2; w++) begin
      for (int e = 0; e < 2; e++) if (sw_row[w][r][e].valid) gone.push_back(sw_row[w][r][e].key);
      forget_row(w, r);
    end
    push_ctrl(OP_WRITE, TBL_ACTION_DATA, r, random_data());
    push_ctrl(OP_WRITE, TBL_INSTR, r * 16 + 2, random_data());
    lookup_random_resident();
    push(ctrl_slot(OP_INIT, TBL_EXACT, r, '0, 0));
    foreach (gone[i]) lookup(gone[i]);
    push_ctrl(OP_READ, TBL_EXACT, r, random_data());
    push_ctrl(OP_READ, TBL_EXACT, EXACT_ROWS + r, random_data());
    push_ctrl(OP_READ, TBL_ACTION_DATA, r, random_data());
    push_ctrl(OP_READ, TBL_INSTR, r * 16 + 2, random_data());
    drain();
    n_init_check++;
    planned_done++;
  endtask

  // keyless, ternary and disabled tables, and a shorter key, through flips
  task automatic phase_kinds();
    fields_t miss;
    exact_entry_t ent;
    int r0;
    int e0;
    miss = '{res_idx: 14'h1ABC, ad_addr: 12'h021, action: 5'd9};
    table_live = 1'b0;
    // keyless
    program_shadow(MATCH_KEYLESS, 1'b1, 16, 4'd7, 4'd8, miss, 32'h1111_2222, 32'h3333_4444, 11'h7FF,
                   11'h000, 11'h7FF, 11'h000, 256, 7);
    flip_and_settle();
    repeat (8) lookup_random_resident();
    drain();
    // ternary misses until the ternary block exists
    program_shadow(MATCH_TERNARY, 1'b1, 16, 4'd7, 4'd9, miss, 32'h1111_2222, 32'h3333_4444, 11'h7FF,
                   11'h000, 11'h7FF, 11'h000, 256, 7);
    flip_and_settle();
    repeat (8) lookup_random_resident();
    drain();
    // a selector table with every liveness bit 0
    program_shadow(MATCH_SELECT, 1'b1, 16, 4'd7, 4'd10, miss, 32'h1111_2222, 32'h3333_4444, 11'h7FF,
                   11'h000, 11'h7FF, 11'h000, 256, 7);
    flip_and_settle();
    repeat (8) lookup_random_resident();
    drain();
    // disabled
    program_shadow(MATCH_EXACT, 1'b0, 16, 4'd7, 4'd9, miss, 32'h1111_2222, 32'h3333_4444, 11'h7FF,
                   11'h000, 11'h7FF, 11'h000, 256, 7);
    flip_and_settle();
    repeat (8) lookup_random_resident();
    drain();
    // a 13-byte key in a quarter of way 0 and way 1, other seeds
    program_shadow(MATCH_EXACT_TERNARY, 1'b1, 13, 4'd2, 4'd4, miss, 32'hA5A5_0F0F, 32'h0102_0304,
                   11'h1FF, 11'h400, 11'h1FF, 11'h200, 64, 3);
    flip_and_settle();
    ent = random_entry();
    ent.key[127:104] = '0;
    r0 = int'(spec_row(ent.key, 0, cfg_img[sw_active]));
    e0 = free_entry(0, r0);
    if (e0 < 0) begin
      e0 = 0;
      if (sw_row[0][r0][0].valid) resident.delete(sw_row[0][r0][0].key);
    end
    sw_row[0][r0][e0] = ent;
    write_row(0, r0);
    repeat (6) push(packet_for(ent.key, cfg_img[sw_active], 4'(STAGE_ID)), 1'b1, fields_of(ent));
    repeat (6) lookup_random_resident();
    drain();
    planned_done++;
  endtask

  // salu instruction 0 of the shadow bank
  task automatic salu_program(input int unit, input cont_idx_t cont, input logic [31:0] value);
    logic [31:0] ctrl;
    logic [11:0] base;
    logic bank;
    bank = !active_img;
    base = SREG_SALU + 12'(64 * unit);
    // one 32-bit cell, lo set to C0 under every condition, new lo out
    ctrl = '0;
    ctrl[1:0] = 2'd2;
    ctrl[15:13] = 3'd1;
    ctrl[23:21] = 3'd3;
    ctrl[27:24] = 4'hF;
    reg_write_plain(base, ctrl);
    reg_write_plain(base + 12'h004, value);
    reg_write_plain(base + 12'h008, 32'd0);
    reg_write_plain(base + 12'h00C, {16'd0, 8'(cont), 8'd0});
    reg_read_check(base, ctrl);
    reg_read_check(base + 12'h004, value);
    reg_read_check(base + 12'h00C, {16'd0, 8'(cont), 8'd0});
    cfg_img[bank].salu_cont[unit]  = cont;
    cfg_img[bank].salu_value[unit] = value;
  endtask

  task automatic action_map_write(input int action, input logic [7:0] entry);
    logic bank;
    logic [31:0] word;
    logic [11:0] offset;
    bank = !active_img;
    cfg_img[bank].action_map[action] = entry;
    for (int i = 0; i < 4; i++) word[8*i+:8] = cfg_img[bank].action_map[4*(action/4)+i];
    offset = SREG_ACTION_MAP + 12'(4 * (action / 4));
    reg_write_plain(offset, word);
    reg_read_check(offset, word);
  endtask

  // both salus and the meter on a keyless table, among control slots of this stage and the next
  task automatic phase_stateful();
    fields_t miss;
    miss = '{res_idx: 14'h0155, ad_addr: 12'h012, action: 5'd22};
    program_shadow(MATCH_KEYLESS, 1'b1, 16, 4'd7, 4'd8, miss, 32'h1111_2222, 32'h3333_4444, 11'h7FF,
                   11'h000, 11'h7FF, 11'h000, 256, 7);
    salu_program(0, cont_idx_t'(W_BASE + 17), $urandom());
    salu_program(1, cont_idx_t'(H_BASE + 40), $urandom());
    // salu 0 and salu 1 on instruction 0, and the meter
    action_map_write(int'(miss.action), 8'b1010_0100);
    flip_and_settle();
    for (int i = 0; i < 400; i++) begin
      slot_t s;
      logic [3:0] next;
      int pick;
      next = ($urandom_range(7) == 0) ? 4'(STAGE_ID + 1) : 4'(STAGE_ID);
      s = packet_for(random_key(), cfg_img[sw_active], next);
      if ($urandom_range(3) == 0) s.phv.data.h[C_PKT_LEN-H_BASE][13:0] = '0;
      push(s);
      pick = $urandom_range(7);
      unique case (pick)
        0: push_ctrl(OP_READ, TBL_ACTION_DATA, $urandom_range(63), random_data());
        1: push_ctrl(OP_READ, TBL_EXACT, $urandom_range(2 * EXACT_ROWS - 1), random_data());
        2: push(ctrl_slot(OP_READ, TBL_METER, $urandom_range(METER_ROWS - 1), '0, STAGE_ID + 1));
        3: push_ctrl(OP_WRITE, TBL_METER, $urandom_range(METER_ROWS - 1), '0);
        default: ;
      endcase
    end
    drain();
    planned_done++;
  endtask

  // end of test, every ram row against the reference through the ram models
  event ram_check;
  int   n_ram_rows = 0;

  for (genvar c = 0; c < VLIW_CHUNKS; c++) begin : g_chunk_check
    always @(ram_check) begin
      for (int a = 0; a < NUM_ACTIONS; a++) begin
        check(u_dut.u_action.u_fetch.g_chunk[c].u_ram.g_flop.mem_r[a] == instr_img[a][c], $sformatf(
              "instruction ram chunk %0d row %0d", c, a));
        n_ram_rows++;
      end
    end
  end

  task automatic check_rams();
    for (int r = 0; r < EXACT_ROWS; r++) begin
      check(u_dut.u_match.u_exact.g_way[0].u_ram.g_flop.mem_r[r] == way_img[0][r], $sformatf(
            "way 0 ram row %0d", r));
      check(u_dut.u_match.u_exact.g_way[1].u_ram.g_flop.mem_r[r] == way_img[1][r], $sformatf(
            "way 1 ram row %0d", r));
      n_ram_rows += 2;
    end
    for (int r = 0; r < AD_ROWS; r++) begin
      check(u_dut.u_action.u_fetch.u_ad_ram.g_flop.mem_r[r] == ad_img[r], $sformatf(
            "action-data ram row %0d", r));
      n_ram_rows++;
    end
    ->ram_check;
    @(negedge clk);
  endtask

  initial begin
    ring_in = '0;
    in_slot = '0;
    active_img = 1'b0;
    sw_active = 1'b0;
    table_live = 1'b1;
    live_any = 1'b0;
    last_key = '0;
    for (int b = 0; b < 2; b++) begin
      cfg_img[b] = '{
          enable: 1'b0,
          kind: 3'd0,
          key_len: 5'd0,
          hit_next: 4'd0,
          miss_next: 4'd0,
          miss: '0,
          seed: '{0, 0},
          mask: '{0, 0},
          base: '{0, 0},
          sel: '{default: 0},
          action_map: '{default: 0},
          salu_cont: '{default: 0},
          salu_value: '{default: 0}
      };
      for (int s = 0; s < STASH_ENTRIES; s++) begin
        stash_img[b][s] = '0;
        sw_stash[b][s]  = '0;
      end
    end
    for (int w = 0; w < 2; w++)
    for (int r = 0; r < EXACT_ROWS; r++) begin
      way_img[w][r]   = 'x;
      sw_row[w][r][0] = '0;
      sw_row[w][r][1] = '0;
    end
    for (int i = 0; i < EXP_DEPTH; i++) exp_buf[i].valid = 1'b0;
    // idle slots during reset flush the unreset datapath registers
    repeat (LAT + 3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    running = 1'b1;

    phase_init();
    phase_ring();
    program_shadow(MATCH_EXACT, 1'b1, 16, 4'd5, 4'd6,
                   '{res_idx: 14'h0123, ad_addr: 12'h045, action: 5'd3}, 32'hC0FF_EE01,
                   32'h5EED_0002, 11'h7FF, 11'h000, 11'h7FF, 11'h000, 256, 7);
    flip_and_settle();
    program_shadow(MATCH_EXACT, 1'b1, 16, 4'd10, 4'd11,
                   '{res_idx: 14'h2222, ad_addr: 12'h033, action: 5'd30}, 32'hC0FF_EE01,
                   32'h5EED_0002, 11'h7FF, 11'h000, 11'h7FF, 11'h000, 256, 7);
    for (int a = 0; a < 64; a++) push_ctrl(OP_WRITE, TBL_ACTION_DATA, a, random_data());
    for (int a = 0; a < NUM_ACTIONS; a++)
    push_ctrl(OP_WRITE, TBL_INSTR, a * 16 + (a % 14), random_data());
    drain();
    phase_fill();
    $display("fill: %0d of %0d entries (%0d %%), %0d moves, %0d stash, %0d failed", resident.num(),
             TABLE_ENTRIES, (100 * resident.num()) / TABLE_ENTRIES, n_moves, n_stash_insert,
             n_fail_insert);
    phase_duplicate();
    phase_stash_flip();
    phase_traffic_access();
    phase_unclaimed();
    phase_read_clear();
    phase_init_row();
    phase_kinds();
    phase_stateful();
    drain();
    check_rams();
    running = 1'b0;

    $display(
        "checks %0d, lookups %0d (hits %0d, during moves %0d, duplicates %0d), stash hits %0d/%0d",
        checks, n_lookup, n_hit, n_moving, n_dup, n_stash_hit[0], n_stash_hit[1]);
    $display(
        "reads %0d, read-and-clear %0d, unclaimed %0d, flips %0d, ring %0d, fetches %0d, skipped %0d",
        n_reads, n_read_clear, n_unclaimed, n_flip, n_ring, n_fetch, n_skip);
    $display("ram rows compared %0d, salu outputs %0d, colors %0d (green %0d)", n_ram_rows,
             n_salu_out, n_color, n_green);
    if (n_moving == 0 || n_dup == 0 || n_read_clear < 6 || n_unclaimed < 10 || n_flip < 8 ||
        n_skip == 0 || n_fetch == 0 || n_init_check < 2 || n_salu_out == 0 || n_green == 0 ||
        n_green == n_color ||
        n_ram_rows != 2 * EXACT_ROWS + AD_ROWS + NUM_ACTIONS * VLIW_CHUNKS) begin
      $error("coverage of the plan incomplete");
      errors++;
    end
    if (errors == 0 && planned_done == 11) begin
      $display("PASS");
    end else begin
      $error("FAIL: %0d errors, %0d of 11 phases", errors, planned_done);
    end
    $finish;
  end

endmodule
