module pzl_test_prog_stateful
  import pzl_pkg::*;
  import pzl_phv_pkg::*;
  import pzl_cfg_pkg::*;
  import pzl_model_pkg::*;
  import pzl_tb_pkg::*;
();

  // containers of the parse graph loaded by the common program
  localparam int unsigned TEST_C_TTL = B_BASE + 0;
  localparam int unsigned TEST_C_SRC_IP = W_BASE + 2;
  localparam int unsigned TEST_C_DST_IP = W_BASE + 3;
  localparam int unsigned TEST_C_SPORT = H_BASE + 8;
  localparam int unsigned TEST_C_DPORT = H_BASE + 9;
  localparam int unsigned TEST_C_UDP_LEN = H_BASE + 10;

  // containers written by the stateful programs, all emitted when valid
  localparam int unsigned OUT_FIRST = W_BASE + 16;
  localparam int unsigned FLAG_FIRST = B_BASE + 16;
  localparam int unsigned COPY_FIRST = B_BASE + 40;
  localparam int unsigned NUM_COPIES = 12;

  localparam int unsigned NUM_TABLES = 4;
  localparam table_e STATEFUL_TABLES[NUM_TABLES] = '{TBL_SALU0, TBL_SALU1, TBL_COUNTER, TBL_METER};
  localparam int unsigned ROWS_PER_STAGE = 2 * SALU_ROWS + COUNTER_ROWS + METER_ROWS;

`ifdef VERILATOR
  // copies of the stateful RAMs, kept by pzl_test_peek in each unit
  localparam int unsigned COPY_W = 256;

  import "DPI-C" function int pzl_peek_units(input int stage);
  import "DPI-C" function int pzl_peek_row(
    input  int              stage,
    input  int              unit,
    input  int              row,
    output bit [COPY_W-1:0] value
  );
`endif

  bit          [            7:0] amap                     [NUM_STAGES] [NUM_ACTIONS];
  int unsigned                   miss_res                 [NUM_STAGES];
  bit          [           47:0] now = 48'h0000_2000_0000;

  // rows the test wrote, by stage and table
  bit          [METER_ROW_W-1:0] written                  [NUM_STAGES] [  NUM_TABLES] [int];
  bit                            idle_stage               [NUM_STAGES];

  // results of the last array comparison
  event                          compare_start;
  int unsigned                   compare_done;
  longint                        compare_rows;
  longint                        compare_bad;
  longint                        compare_nonzero;
  longint                        idle_rows;
  longint                        active_changed;
  longint                        idle_bad;

  // colors the model gives each meter stage
  bit                            color_watch = 1'b0;
  bit                            meter_stage              [NUM_STAGES];
  int unsigned                   colors                   [NUM_STAGES] [          4];
  int unsigned                   recolored                [NUM_STAGES];
  longint                        color_pkts;

  // header port measurement
  bit                            measure = 1'b0;
  longint                        measure_target;
  longint                        measure_accepts;
  longint                        measure_first;
  longint                        measure_last;
  longint                        measure_stalls;
  longint                        measure_bubbles;

  function automatic int unsigned salu_out(int unsigned stage, int unsigned salu);
    return OUT_FIRST + 2 * stage + salu;
  endfunction

  function automatic int unsigned flag_cont(int unsigned stage, int unsigned salu);
    return FLAG_FIRST + 2 * stage + salu;
  endfunction

  function automatic int unsigned copy_cont(int unsigned index);
    return COPY_FIRST + index;
  endfunction

  function automatic int unsigned table_index(table_e tbl);
    foreach (STATEFUL_TABLES[t]) begin
      if (STATEFUL_TABLES[t] == tbl) return t;
    end
    return 0;
  endfunction

  function automatic int unsigned table_words(table_e tbl);
    return (tbl == TBL_METER) ? METER_ROW_W / 32 : SALU_ROW_W / 32;
  endfunction

  // cell geometry
  function automatic int unsigned unit_bits(cell_width_e width, bit paired);
    return (8 << width) * (paired ? 2 : 1);
  endfunction

  function automatic int unsigned unit_row(int unsigned index, cell_width_e width, bit paired);
    return ((index * unit_bits(width, paired)) / SALU_ROW_W) % SALU_ROWS;
  endfunction

  // headers: IPv4 and UDP with the given source port
  function automatic hdr_in_t udp(bit [15:0] sport, int unsigned len = 0, int unsigned step = 0);
    pkt_desc_t d;
    d.dst_mac    = {16'h0200, 32'($urandom)};
    d.src_mac    = {16'h0600, 32'($urandom)};
    d.vlans      = 0;
    d.ethertype  = 16'h0800;
    d.ip_version = 4'd4;
    d.ttl        = 8'($urandom_range(255, 1));
    d.proto      = 8'd17;
    d.src_ip     = $urandom;
    d.dst_ip     = $urandom;
    d.sport      = sport;
    d.dport      = 16'($urandom);
    d.pkt_len    = (len == 0) ? $urandom_range(1518, 64) : len;
    now += 48'((step == 0) ? $urandom_range(40, 1) : step);
    return build_packet(d, now, 9'($urandom_range(63, 0)));
  endfunction

  // deparser: the parsed headers, then every stateful output, flag and copy
  task automatic load_deparser();
    /*verilator no_inline_task*/
    int unsigned conts[$];
    conts = '{
        H_BASE + 0,
        H_BASE + 1,
        H_BASE + 2,
        H_BASE + 3,
        H_BASE + 4,
        H_BASE + 5,
        H_BASE + 6,
        W_BASE + 0,
        W_BASE + 1,
        TEST_C_TTL,
        B_BASE + 1,
        H_BASE + 7,
        TEST_C_SRC_IP,
        TEST_C_DST_IP,
        TEST_C_SPORT,
        TEST_C_DPORT,
        TEST_C_UDP_LEN,
        H_BASE + 11
    };
    for (int i = 0; i < 2 * NUM_STAGES; i++) conts.push_back(OUT_FIRST + i);
    for (int i = 0; i < 2 * NUM_STAGES; i++) conts.push_back(FLAG_FIRST + i);
    for (int i = 0; i < NUM_COPIES; i++) conts.push_back(COPY_FIRST + i);
    foreach (conts[i]) begin
      tb.u_drv.wr(DEPARSER_BASE + 20'(DREG_EMIT) + 20'(4 * i), {
                  1'b1, 15'd0, 8'(conts[i]), 8'(conts[i])});
    end
  endtask

  // stage registers, all written to the shadow bank
  task automatic stage_table(input int unsigned stage, input match_kind_e kind,
                             input int unsigned hit_next, input int unsigned miss_next,
                             input int unsigned miss_action, input int unsigned miss_index,
                             input bit enable = 1'b1);
    /*verilator no_inline_task*/
    tb.u_drv.stage_write(stage, SREG_TABLE_CTRL, {29'd0, kind, enable});
    tb.u_drv.stage_write(stage, SREG_NEXT_TABLE, {24'd0, 4'(miss_next), 4'(hit_next)});
    tb.u_drv.stage_write(stage, SREG_MISS_ACTION, {27'd0, 5'(miss_action)});
    tb.u_drv.stage_write(stage, SREG_MISS_RESOURCE, 32'(miss_index));
    miss_res[stage] = miss_index;
  endtask

  function automatic int unsigned stage_res(int unsigned stage);
    return miss_res[stage];
  endfunction

  // exact key of two bytes, the UDP source port
  task automatic sport_key(input int unsigned stage);
    /*verilator no_inline_task*/
    tb.u_drv.stage_write(stage, SREG_EXACT_KEY, 32'd2);
    tb.u_drv.stage_write(stage, SREG_EXACT_KEY_SEL, 32'(phv_byte(TEST_C_SPORT, 0)));
    tb.u_drv.stage_write(stage, SREG_EXACT_KEY_SEL + 12'h4, 32'(phv_byte(TEST_C_SPORT, 1)));
    tb.u_drv.stage_write(stage, SREG_HASH_SEED0, $urandom);
    tb.u_drv.stage_write(stage, SREG_HASH_SEED1, $urandom);
    tb.u_drv.stage_write(stage, SREG_WAY0_ROWS, 32'h0000_07FF);
    tb.u_drv.stage_write(stage, SREG_WAY1_ROWS, 32'h0000_07FF);
  endtask

  // a key entry, placed after the flip that makes the table active
  task automatic sport_entry(input int unsigned stage, input bit [15:0] sport,
                             input int unsigned action, input int unsigned res_idx);
    /*verilator no_inline_task*/
    exact_entry_t e;
    bit           placed;
    e         = '0;
    e.key     = EXACT_KEY_W'(sport);
    e.action  = ACTION_ID_W'(action);
    e.res_idx = RES_IDX_W'(res_idx);
    tb.u_drv.exact_insert(stage, e, placed);
    tb.u_drv.check(placed, $sformatf("stage %0d key %04h not placed", stage, sport));
  endtask

  task automatic map_action(input int unsigned stage, input int unsigned action,
                            input action_map_t entry);
    /*verilator no_inline_task*/
    int unsigned first;
    amap[stage][action] = entry;
    first = action & ~3;
    tb.u_drv.stage_write(
        stage, SREG_ACTION_MAP + 12'(first), {
        amap[stage][first+3], amap[stage][first+2], amap[stage][first+1], amap[stage][first]});
  endtask

  function automatic action_map_t map_entry(bit salu0, int unsigned instr0, bit salu1,
                                            int unsigned instr1, bit counter = 1'b0,
                                            bit meter = 1'b0);
    action_map_t m;
    m             = '0;
    m.salu0_en    = salu0;
    m.salu0_instr = 2'(instr0);
    m.salu1_en    = salu1;
    m.salu1_instr = 2'(instr1);
    m.counter     = counter;
    m.meter       = meter;
    return m;
  endfunction

  task automatic salu_write(input int unsigned stage, input int unsigned salu,
                            input int unsigned instr, input salu_instr_t s);
    /*verilator no_inline_task*/
    logic [11:0] base;
    base = SREG_SALU + 12'(64 * salu + 16 * instr);
    tb.u_drv.stage_write(stage, base, s.ctrl);
    tb.u_drv.stage_write(stage, base + 12'h4, s.const0);
    tb.u_drv.stage_write(stage, base + 12'h8, s.const1);
    tb.u_drv.stage_write(stage, base + 12'hC, {16'd0, s.out_cont, s.operand});
    $display("test: stage %0d SALU %0d instruction %0d ctrl %08h const %08h %08h oper %04h", stage,
             salu, instr, s.ctrl, s.const0, s.const1, {s.out_cont, s.operand});
  endtask

  function automatic salu_ctrl_t salu_ctrl(
      cell_width_e width, bit paired, salu_cmp_e cmp0, bit cmp0_hi, bit cmp0_phv, salu_cmp_e cmp1,
      bit cmp1_hi, bit cmp1_phv, salu_upd_e lo_op, bit lo_phv, bit [3:0] lo_cond, salu_upd_e hi_op,
      bit hi_phv, bit [3:0] hi_cond, salu_out_e out_sel);
    salu_ctrl_t c;
    c.width    = width;
    c.paired   = paired;
    c.cmp0_op  = cmp0;
    c.cmp0_hi  = cmp0_hi;
    c.cmp0_phv = cmp0_phv;
    c.cmp1_op  = cmp1;
    c.cmp1_hi  = cmp1_hi;
    c.cmp1_phv = cmp1_phv;
    c.lo_op    = lo_op;
    c.lo_phv   = lo_phv;
    c.lo_cond  = lo_cond;
    c.hi_op    = hi_op;
    c.hi_phv   = hi_phv;
    c.hi_cond  = hi_cond;
    c.out_sel  = out_sel;
    return c;
  endfunction

  function automatic salu_instr_t salu_instr(salu_ctrl_t ctrl, bit [31:0] const0, bit [31:0] const1,
                                             int unsigned operand, int unsigned out_cont);
    salu_instr_t s;
    s.ctrl     = ctrl;
    s.const0   = const0;
    s.const1   = const1;
    s.operand  = cont_idx_t'(operand);
    s.out_cont = cont_idx_t'(out_cont);
    return s;
  endfunction

  // eight instructions that add and compare, one per cell shape
  function automatic salu_instr_t add_compare(int unsigned shape, int unsigned operand,
                                              int unsigned out_cont);
    case (shape % 8)
      0:
      return salu_instr(
          salu_ctrl(
              CELL_8,
              1'b0,
              SCMP_LT,
              1'b0,
              1'b1,
              SCMP_EQ,
              1'b0,
              1'b0,
              SUPD_ADD,
              1'b1,
              4'b1010,
              SUPD_KEEP,
              1'b0,
              4'b0000,
              SOUT_NEW_LO
          ),
          32'h0,
          32'h10,
          operand,
          out_cont
      );
      1:
      return salu_instr(
          salu_ctrl(
              CELL_16,
              1'b1,
              SCMP_GE,
              1'b0,
              1'b0,
              SCMP_LT,
              1'b1,
              1'b1,
              SUPD_ADD,
              1'b1,
              4'b1111,
              SUPD_ADD,
              1'b0,
              4'b0110,
              SOUT_OLD_HI
          ),
          32'h8000,
          32'h0101,
          operand,
          out_cont
      );
      2:
      return salu_instr(
          salu_ctrl(
              CELL_32,
              1'b0,
              SCMP_LT,
              1'b0,
              1'b1,
              SCMP_TRUE,
              1'b0,
              1'b0,
              SUPD_ADD,
              1'b1,
              4'b1000,
              SUPD_KEEP,
              1'b0,
              4'b0000,
              SOUT_CMP0
          ),
          32'h0,
          32'h0,
          operand,
          out_cont
      );
      3:
      return salu_instr(
          salu_ctrl(
              CELL_64,
              1'b1,
              SCMP_GT,
              1'b0,
              1'b1,
              SCMP_LE,
              1'b1,
              1'b0,
              SUPD_RSUB,
              1'b1,
              4'b1111,
              SUPD_ADD,
              1'b0,
              4'b1100,
              SOUT_NEW_HI
          ),
          32'h0,
          32'h0000_4000,
          operand,
          out_cont
      );
      4:
      return salu_instr(
          salu_ctrl(
              CELL_8,
              1'b1,
              SCMP_GE,
              1'b0,
              1'b1,
              SCMP_FALSE,
              1'b0,
              1'b0,
              SUPD_ADD,
              1'b1,
              4'b1111,
              SUPD_SUB,
              1'b0,
              4'b1010,
              SOUT_CMP0
          ),
          32'h0,
          32'h3,
          operand,
          out_cont
      );
      5:
      return salu_instr(
          salu_ctrl(
              CELL_16,
              1'b0,
              SCMP_NE,
              1'b0,
              1'b0,
              SCMP_LT,
              1'b0,
              1'b1,
              SUPD_SUB,
              1'b1,
              4'b1110,
              SUPD_KEEP,
              1'b0,
              4'b0000,
              SOUT_OLD_LO
          ),
          32'h0,
          32'h0,
          operand,
          out_cont
      );
      6:
      return salu_instr(
          salu_ctrl(
              CELL_32,
              1'b1,
              SCMP_EQ,
              1'b1,
              1'b1,
              SCMP_GE,
              1'b0,
              1'b0,
              SUPD_ADD,
              1'b1,
              4'b1111,
              SUPD_SET,
              1'b1,
              4'b1101,
              SOUT_NEW_LO
          ),
          32'h0,
          32'h8000_0000,
          operand,
          out_cont
      );
      default:
      return salu_instr(
          salu_ctrl(
              CELL_64,
              1'b0,
              SCMP_LT,
              1'b0,
              1'b0,
              SCMP_GT,
              1'b0,
              1'b1,
              SUPD_SADD,
              1'b1,
              4'b1011,
              SUPD_KEEP,
              1'b0,
              4'b0000,
              SOUT_NEW_LO
          ),
          32'hFFFF_FFFF,
          32'h0,
          operand,
          out_cont
      );
    endcase
  endfunction

  // a random instruction of one cell shape, mostly with updates that read the old cell
  function automatic salu_instr_t random_salu(cell_width_e width, bit paired,
                                              int unsigned out_cont);
    salu_upd_e ops[8] = '{
        SUPD_ADD,
        SUPD_ADD,
        SUPD_SUB,
        SUPD_SADD,
        SUPD_SSUB,
        SUPD_RSUB,
        SUPD_SET,
        SUPD_ADD
    };
    int unsigned operands[7] = '{
        TEST_C_TTL,
        TEST_C_DPORT,
        TEST_C_SRC_IP,
        TEST_C_DST_IP,
        C_PKT_LEN,
        C_TS_LO,
        TEST_C_UDP_LEN
    };
    bit [31:0] consts[4];
    salu_ctrl_t c;
    consts     = '{$urandom, 32'($urandom_range(300, 0)), 32'hFFFF_FFFF, 32'h8000_0000};
    c          = '0;
    c.width    = width;
    c.paired   = paired;
    c.cmp0_op  = salu_cmp_e'($urandom_range(7, 2));
    c.cmp0_hi  = paired && $urandom_range(1, 0);
    c.cmp0_phv = 1'($urandom_range(1, 0));
    c.cmp1_op  = salu_cmp_e'($urandom_range(7, 0));
    c.cmp1_hi  = paired && $urandom_range(1, 0);
    c.cmp1_phv = 1'($urandom_range(1, 0));
    c.lo_op    = ops[$urandom_range(7, 0)];
    c.lo_phv   = $urandom_range(99, 0) < 70;
    c.lo_cond  = 4'($urandom_range(15, 1));
    c.hi_op    = ops[$urandom_range(7, 0)];
    c.hi_phv   = $urandom_range(99, 0) < 50;
    c.hi_cond  = 4'($urandom_range(15, 1));
    c.out_sel  = salu_out_e'($urandom_range(7, 1));
    return salu_instr(
        c,
        consts[$urandom_range(
            3, 0
        )],
        consts[$urandom_range(
            3, 0
        )],
        operands[$urandom_range(
            6, 0
        )],
        out_cont
    );
  endfunction

  function automatic meter_row_t meter_profile(bit [3:0] cir_exp, bit [11:0] cir_mant,
                                               bit [3:0] pir_exp, bit [11:0] pir_mant,
                                               bit [23:0] cbs, bit [23:0] pbs, bit aware);
    meter_row_t m;
    m.reserved = {15'($urandom), $urandom};
    m.aware    = aware;
    m.pbs      = pbs;
    m.cbs      = cbs;
    m.pir      = {pir_exp, pir_mant};
    m.cir      = {cir_exp, cir_mant};
    m.last     = now;
    m.tp       = 40'(pbs) << METER_TOKEN_FRAC;
    m.tc       = 40'(cbs) << METER_TOKEN_FRAC;
    return m;
  endfunction

  // flags set by the VLIW from the SALU predicates of the same stage
  task automatic flag_action(input int unsigned stage, input int unsigned action);
    /*verilator no_inline_task*/
    vliw_slot_t slots[NUM_CONT];
    foreach (slots[i]) slots[i] = '0;
    slots[flag_cont(stage, 0)] =
        vslot(VOP_SET, BSRC_IMM, 16'(stage + 1), 0, 0, 1'b1, 2'(PRED_SALU0), 1'b0);
    slots[flag_cont(stage, 1)] =
        vslot(VOP_SET, BSRC_IMM, 16'(stage + 8'h41), 0, 0, 1'b1, 2'(PRED_SALU1), 1'b1);
    tb.u_drv.instr_write(stage, action, slots);
  endtask

  // register, counter and meter rows through the control port
  task automatic row_write(input int unsigned stage, input table_e tbl, input int unsigned row,
                           input logic [METER_ROW_W-1:0] data);
    /*verilator no_inline_task*/
    tb.u_drv.table_write(stage, tbl, 16'(row), CTRL_DATA_BITS'(data), table_words(tbl));
    written[stage][table_index(tbl)][row] = data;
  endtask

  function automatic bit [SALU_ROW_W-1:0] random_row();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  // every row of every stateful array against the model, and stages that never run against
  // what the test wrote into them
  function automatic void compare_row(int unsigned stage, int unsigned t, int unsigned row,
                                      logic [METER_ROW_W-1:0] seen, bit [METER_ROW_W-1:0] expected);
    compare_rows++;
    if (expected != '0) compare_nonzero++;
    if (seen !== expected) begin
      compare_bad++;
      if (compare_bad <= 20) begin
        tb_error($sformatf(
                 "stateful: stage %0d table %0d row %0d holds %0h, model %0h",
                 stage,
                 STATEFUL_TABLES[t],
                 row,
                 seen,
                 expected
                 ));
      end
    end
    if (!idle_stage[stage] && written[stage][t].exists(row) && seen !== written[stage][t][row])
      active_changed++;
    if (idle_stage[stage]) begin
      bit [METER_ROW_W-1:0] kept;
      kept = written[stage][t].exists(row) ? written[stage][t][row] : '0;
      idle_rows++;
      if (seen !== kept) begin
        idle_bad++;
        if (idle_bad <= 20) begin
          tb_error($sformatf(
                   "stateful: idle stage %0d table %0d row %0d holds %0h, written %0h",
                   stage,
                   STATEFUL_TABLES[t],
                   row,
                   seen,
                   kept
                   ));
        end
      end
    end
  endfunction

`ifdef PZL_GATE_STAGE
  localparam int NETLIST_STAGE = `PZL_GATE_STAGE;
`else
  localparam int NETLIST_STAGE = -1;
`endif

`ifdef VERILATOR
  // a row of one stateful unit as its copy holds it
  function automatic logic [METER_ROW_W-1:0] copied_row(int unsigned stage, int unsigned t,
                                                        int unsigned row);
    bit [COPY_W-1:0] value;
    if (pzl_peek_row(stage, t, row, value) == 0) begin
      tb_error($sformatf(
               "stateful: stage %0d table %0d row %0d has no copy", stage, STATEFUL_TABLES[t],
               row));
      return 'x;
    end
    return METER_ROW_W'(value);
  endfunction

  function automatic void compare_copies();
    for (int k = 0; k < NUM_STAGES; k++) begin
      int copies;
      copies = pzl_peek_units(k);
      if (copies != NUM_TABLES) begin
        tb_error($sformatf(
                 "stateful: stage %0d has copies of %0d units, %0d expected", k, copies, NUM_TABLES
                 ));
      end
      for (int r = 0; r < SALU_ROWS; r++) begin
        compare_row(k, 0, r, copied_row(k, 0, r), METER_ROW_W'(tb.u_sb.model.salu_row(k, 0, r)));
        compare_row(k, 1, r, copied_row(k, 1, r), METER_ROW_W'(tb.u_sb.model.salu_row(k, 1, r)));
      end
      for (int r = 0; r < COUNTER_ROWS; r++)
      compare_row(k, 2, r, copied_row(k, 2, r), METER_ROW_W'(tb.u_sb.model.counter_row(k, r)));
      for (int r = 0; r < METER_ROWS; r++)
      compare_row(k, 3, r, copied_row(k, 3, r), METER_ROW_W'(tb.u_sb.model.meter_row(k, r)));
    end
  endfunction
`else
  for (genvar k = 0; k < NUM_STAGES; k++) begin : g_arrays
    if (k == NETLIST_STAGE) begin : g_netlist
      // the rows of a stage in netlist form have no names to read
      always @(compare_start) begin
        tb_error($sformatf("stateful: stage %0d is a netlist, its rows are not compared", k));
        compare_done++;
      end
    end else begin : g_rtl
      always @(compare_start) begin
        for (int r = 0; r < SALU_ROWS; r++) begin
          compare_row(k, 0, r,
                      METER_ROW_W'(tb.dut.u_core.g_stage[k].u_stage.u_state.u_salu0.u_ram.g_flop.mem_r[r]),
                      METER_ROW_W'(tb.u_sb.model.salu_row(k, 0, r)));
          compare_row(k, 1, r,
                      METER_ROW_W'(tb.dut.u_core.g_stage[k].u_stage.u_state.u_salu1.u_ram.g_flop.mem_r[r]),
                      METER_ROW_W'(tb.u_sb.model.salu_row(k, 1, r)));
        end
        for (int r = 0; r < COUNTER_ROWS; r++) begin
          compare_row(
              k, 2, r,
              METER_ROW_W'(tb.dut.u_core.g_stage[k].u_stage.u_state.u_counter.u_ram.g_flop.mem_r[r]),
              METER_ROW_W'(tb.u_sb.model.counter_row(k, r)));
        end
        for (int r = 0; r < METER_ROWS; r++) begin
          compare_row(k, 3, r,
                      METER_ROW_W'(tb.dut.u_core.g_stage[k].u_stage.u_state.u_meter.u_ram.g_flop.mem_r[r]),
                      METER_ROW_W'(tb.u_sb.model.meter_row(k, r)));
        end
        compare_done++;
      end
    end
  end
`endif

  function automatic longint all_rows();
    return NUM_STAGES * ROWS_PER_STAGE;
  endfunction

  task automatic compare_arrays();
    /*verilator no_inline_task*/
    compare_rows    = 0;
    compare_bad     = 0;
    compare_nonzero = 0;
    idle_rows       = 0;
    idle_bad        = 0;
    active_changed  = 0;
`ifdef VERILATOR
    // a copy trails the write of its row by one clock
    repeat (2) @(posedge tb.clk);
    compare_copies();
`else
    compare_done = 0;
    ->compare_start;
    wait (compare_done == NUM_STAGES);
`endif
    $display(
        "test: %0d stateful rows compared, %0d hold state, %0d differ, %0d written rows changed by packets; %0d rows of idle stages, %0d changed",
        compare_rows, compare_nonzero, compare_bad, active_changed, idle_rows, idle_bad);
  endtask

  // the rows the model saw updated, read through the control port and checked by the driver;
  // a nonzero limit reads that many of them per stage and table, drawn at random
  task automatic read_touched(output int unsigned reads, input int unsigned limit = 0);
    /*verilator no_inline_task*/
    logic        [CTRL_DATA_BITS-1:0] data;
    int unsigned                      rows [$];
    reads = 0;
    for (int k = 0; k < NUM_STAGES; k++) begin
      foreach (STATEFUL_TABLES[t]) begin
        rows.delete();
        tb.u_sb.model.touched_rows(k, STATEFUL_TABLES[t], rows);
        if (limit != 0) while (rows.size() > limit) rows.delete($urandom_range(rows.size() - 1, 0));
        foreach (rows[i]) begin
          tb.u_drv.table_read(k, STATEFUL_TABLES[t], 16'(rows[i]),
                              table_words(STATEFUL_TABLES[t]), 1'b0, data);
          reads++;
        end
      end
    end
    $display("test: %0d touched rows read through the control port", reads);
  endtask

  // accepts, stalls and empty clocks on the header port from the first accept on
  function automatic void measure_begin(longint target);
    measure_target  = target;
    measure_accepts = 0;
    measure_first   = -1;
    measure_last    = -1;
    measure_stalls  = 0;
    measure_bubbles = 0;
    measure         = 1'b1;
  endfunction

  always @(posedge tb.clk) begin
    if (measure && tb.rst_n && measure_accepts < measure_target) begin
      if (tb.hdr_valid && tb.hdr_ready) begin
        if (measure_first < 0) measure_first = tb.cycle;
        measure_last = tb.cycle;
        measure_accepts++;
      end else if (measure_first >= 0) begin
        measure_bubbles++;
        if (tb.hdr_valid) measure_stalls++;
      end
    end
  end

  function automatic void color_begin();
    color_pkts  = tb.u_sb.pkts_in;
    color_watch = 1'b1;
  endfunction

  // one packet enters per clock at most, so the model's last packet is the newest one
  always @(negedge tb.clk) begin
    if (color_watch && tb.u_sb.pkts_in != color_pkts) begin
      color_pkts = tb.u_sb.pkts_in;
      for (int k = 0; k < NUM_STAGES; k++) begin
        bit [1:0] color;
        color = 2'(cont_get(tb.u_sb.model.last_out_phv(k), C_COLOR));
        if (meter_stage[k]) begin
          colors[k][color]++;
          if (k > 0 && color != 2'(cont_get(tb.u_sb.model.last_out_phv(k - 1), C_COLOR)))
            recolored[k]++;
        end
      end
    end
  end

endmodule
