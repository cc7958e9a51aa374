module pzl_stage
  import pzl_pkg::*;
  import pzl_phv_pkg::*;
  import pzl_cfg_pkg::*;
#(
    parameter int unsigned STAGE_ID = 0
) (
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  stage_bus_t i_prev,
    output stage_bus_t o_next,
    input  ring_t      i_ring,
    output ring_t      o_ring
);

  // pipeline positions, in clocks after the slot enters
  localparam int unsigned POS_HASH = 2;
  localparam int unsigned POS_CMP = 4;
  localparam int unsigned POS_SEL = 5;
  localparam int unsigned POS_ACT = 6;
  localparam int unsigned POS_VLIW = 7;
  localparam int unsigned POS_OUT_DECODE = 8;
  localparam int unsigned POS_LAST = STAGE_LAT;

  localparam int unsigned AD_ROW_W = $clog2(AD_ROWS);
  localparam int unsigned ACTION_W = $clog2(NUM_ACTIONS);
  localparam int unsigned CHUNK_W = $clog2(VLIW_CHUNKS);
  localparam int unsigned STASH_IDX_W = $clog2(STASH_ENTRIES) + 1;
  localparam int unsigned KEY_LEN_W = $clog2(EXACT_KEY_BYTES) + 1;
  localparam int unsigned TERN_DATA_W = $bits(tern_pair_t);
  localparam int unsigned SALU_SEL_W = $clog2(SALU_INSTRS);
  localparam int unsigned COLOR_B = 32'(C_COLOR) - B_BASE;
  localparam int unsigned PKT_LEN_H = 32'(C_PKT_LEN) - H_BASE;
  localparam int unsigned MTIME_HI_H = 32'(C_MTIME_HI) - H_BASE;
  localparam int unsigned MTIME_LO_W = 32'(C_MTIME_LO) - W_BASE;

  // what a slot does in this stage, decoded on entry; run is decided at result select
  typedef struct packed {
    logic                pkt;
    logic                here;
    logic                may_run;
    logic                run;
    logic                bank;
    logic                lookup;
    logic                tern_look;
    logic                chained;
    logic                way;
    logic                stash;
    logic                ad;
    logic                instr;
    logic                tern;
    logic                tern_pair;
    logic [NUM_SALU-1:0] salu;
    logic                counter;
    logic                meter;
    logic                init_way;
    logic                init_ad;
    logic                init_instr;
    logic                init_tern;
    logic                init_salu;
    logic                init_counter;
    logic                init_meter;
    logic                write;
    logic                clear;
    logic                read;
  } tag_t;

  typedef struct packed {
    logic [3:0]            next_table;
    logic [NUM_STAGES-1:0] bank;
    ctrl_t                 ctrl;
    phv_t                  phv;
  } body_t;

  typedef struct packed {
    logic [3:0]            next_table;
    logic [NUM_STAGES-1:0] bank;
    ctrl_t                 ctrl;
  } head_t;

  typedef struct packed {
    logic                   hit;
    logic [ACTION_ID_W-1:0] action;
    logic [AD_ADDR_W-1:0]   ad_addr;
    logic [RES_IDX_W-1:0]   res_idx;
  } result_t;

  // configuration
  stage_cfg_t        cfg0;
  stage_cfg_t        cfg1;
  logic              active;
  logic        [1:0] dependency;
  dependency_e       dep;
  logic              flip;

  pzl_stage_cfg #(
      .STAGE_ID(STAGE_ID)
  ) u_cfg (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_ring      (i_ring),
      .o_ring      (o_ring),
      .i_flip      (flip),
      .o_cfg0      (cfg0),
      .o_cfg1      (cfg1),
      .o_active    (active),
      .o_dependency(dependency)
  );

  function automatic stage_cfg_t bank_cfg(input logic bank, input stage_cfg_t c0,
                                          input stage_cfg_t c1);
    return bank ? c1 : c0;
  endfunction

  // the kind travels in its own register
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic body_t body_of(input slot_t slot);
    return '{next_table: slot.next_table, bank: slot.bank, ctrl: slot.ctrl, phv: slot.phv};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic slot_t slot_of(input slot_kind_e kind, input body_t body);
    return
    '{kind: kind, next_table: body.next_table, bank: body.bank, ctrl: body.ctrl, phv: body.phv}
    ;
  endfunction

  // stage 0 always follows the parser; setting 3 counts as match
  always_comb begin
    dep = DEP_MATCH;
    if (STAGE_ID != 0) begin
      unique case (dependency)
        2'd1:    dep = DEP_ACTION;
        2'd2:    dep = DEP_NONE;
        default: dep = DEP_MATCH;
      endcase
    end
  end

  // slot pipeline, the kind and the tag alone under reset
  slot_kind_e kind_r    [         1:POS_LAST];
  body_t      body_r    [         1:POS_VLIW];
  head_t      head_r    [POS_VLIW+1:POS_LAST];
  tag_t       tag_r     [         1:POS_LAST];
  slot_t      slot_m0;
  tag_t       tag_m0;
  slot_t      slot_m4;
  slot_t      slot_m5;
  tag_t       tag_m5;
  slot_t      slot_m6;
  result_t    result_m5;
  // the testbench reads the registered result; the stateful units take it at result select
  /* verilator lint_off UNUSEDSIGNAL */
  result_t    result_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       hit_a1_r;

  // every clock reads only its own fields of the packet's bank
  /* verilator lint_off UNUSEDSIGNAL */
  stage_cfg_t cfg_m0;
  stage_cfg_t cfg_m2;
  stage_cfg_t cfg_m4;
  stage_cfg_t cfg_m5;
  /* verilator lint_on UNUSEDSIGNAL */

  // entry taps
  slot_t      in_slot;

  always_comb begin
    unique case (dep)
      DEP_ACTION: in_slot = i_prev.match_d3;
      DEP_NONE:   in_slot = i_prev.match_d1;
      default:    in_slot = i_prev.out;
    endcase
  end

  assign flip = (in_slot.kind == SLOT_FLIP) && in_slot.ctrl.flip_mask[STAGE_ID];

  // entry decode
  logic                       ctrl_here;
  logic                       ctrl_op_access;
  logic [      KEY_LEN_W-1:0] key_len;
  logic [EXACT_KEY_BYTES-1:0] byte_en;
  logic [ TERN_KEY_BYTES-1:0] tern_byte_en;

  assign cfg_m0 = bank_cfg(active, cfg0, cfg1);
  assign ctrl_here = (in_slot.kind == SLOT_CTRL) && (in_slot.ctrl.stage == STAGE_IDX_W'(STAGE_ID));
  assign ctrl_op_access = (in_slot.ctrl.op == OP_WRITE) || (in_slot.ctrl.op == OP_READ) ||
      (in_slot.ctrl.op == OP_READ_CLEAR);

  always_comb begin
    logic init;
    logic access;
    int unsigned addr;
    init = (in_slot.kind == SLOT_CTRL) && (in_slot.ctrl.op == OP_INIT);
    access = ctrl_here && ctrl_op_access;
    addr = 32'(in_slot.ctrl.addr);

    tag_m0 = '0;
    tag_m0.pkt = in_slot.kind == SLOT_PKT;
    tag_m0.here = ctrl_here;
    tag_m0.bank = active;
    // under match the next table is known on entry; otherwise every enabled packet looks up
    tag_m0.may_run   = tag_m0.pkt && cfg_m0.enable &&
        ((dep != DEP_MATCH) || (in_slot.next_table == 4'(STAGE_ID)));
    tag_m0.lookup    = tag_m0.may_run &&
        ((cfg_m0.kind == MATCH_EXACT) || (cfg_m0.kind == MATCH_EXACT_TERNARY));
    tag_m0.tern_look = tag_m0.may_run &&
        ((cfg_m0.kind == MATCH_TERNARY) || (cfg_m0.kind == MATCH_EXACT_TERNARY));
    tag_m0.chained = 32'(cfg_m0.tern_len) > TERN_HALF_BYTES;

    tag_m0.way = access && (in_slot.ctrl.tbl == TBL_EXACT) && (addr < (EXACT_WAYS * EXACT_ROWS));
    tag_m0.stash = access && (in_slot.ctrl.tbl == TBL_STASH) && (addr < (2 * STASH_ENTRIES));
    tag_m0.ad = access && (in_slot.ctrl.tbl == TBL_ACTION_DATA) && (addr < AD_ROWS);
    tag_m0.instr     = access && (in_slot.ctrl.tbl == TBL_INSTR) &&
        (addr < (NUM_ACTIONS * 16)) && (32'(in_slot.ctrl.addr[3:0]) < VLIW_CHUNKS);
    tag_m0.tern      = access &&
        (((in_slot.ctrl.tbl == TBL_TCAM) && (addr < TERN_ENTRIES)) ||
         ((in_slot.ctrl.tbl == TBL_TCAM_PAIR) && (addr < TERN_PAIRS)));
    tag_m0.tern_pair = in_slot.ctrl.tbl == TBL_TCAM_PAIR;
    tag_m0.salu[0] = access && (in_slot.ctrl.tbl == TBL_SALU0) && (addr < SALU_ROWS);
    tag_m0.salu[1] = access && (in_slot.ctrl.tbl == TBL_SALU1) && (addr < SALU_ROWS);
    tag_m0.counter = access && (in_slot.ctrl.tbl == TBL_COUNTER) && (addr < COUNTER_ROWS);
    tag_m0.meter = access && (in_slot.ctrl.tbl == TBL_METER) && (addr < METER_ROWS);

    tag_m0.init_way = init && (addr < EXACT_ROWS);
    tag_m0.init_ad = init && (addr < AD_ROWS);
    tag_m0.init_instr = init && (addr < NUM_ACTIONS);
    tag_m0.init_tern = init && (addr < TERN_ENTRIES);
    tag_m0.init_salu = init && (addr < SALU_ROWS);
    tag_m0.init_counter = init && (addr < COUNTER_ROWS);
    tag_m0.init_meter = init && (addr < METER_ROWS);
    tag_m0.write = (in_slot.ctrl.op == OP_WRITE);
    tag_m0.clear = (in_slot.ctrl.op == OP_READ_CLEAR);
    tag_m0.read = (in_slot.ctrl.op == OP_READ) || (in_slot.ctrl.op == OP_READ_CLEAR);

    slot_m0 = in_slot;
    if (in_slot.kind == SLOT_PKT) begin
      slot_m0.bank[STAGE_ID] = active;
    end
    if (tag_m0.way || tag_m0.stash || tag_m0.ad || tag_m0.instr || tag_m0.init_ad ||
        tag_m0.tern || (|tag_m0.salu) || tag_m0.counter || tag_m0.meter) begin
      slot_m0.ctrl.claimed = 1'b1;
    end
  end

  // key length above 16 counts as 16, and a ternary length above 40 as 40
  assign key_len = (cfg_m0.key_len > 5'(EXACT_KEY_BYTES)) ? KEY_LEN_W'(EXACT_KEY_BYTES) :
      KEY_LEN_W'(cfg_m0.key_len);

  always_comb begin
    for (int j = 0; j < EXACT_KEY_BYTES; j++) begin
      byte_en[j] = KEY_LEN_W'(j) < key_len;
    end
    for (int j = 0; j < TERN_KEY_BYTES; j++) begin
      tern_byte_en[j] = TERN_KEY_LEN_W'(j) < cfg_m0.tern_len;
    end
  end

  // key crossbars, match clocks 0 and 1
  logic [EXACT_KEY_W-1:0] key_m2;
  logic [EXACT_KEY_W-1:0] key_m3_r;
  logic [EXACT_KEY_W-1:0] key_m4_r;
  logic [ TERN_KEY_W-1:0] tern_key_m2;

  pzl_key_xbar #(
      .KEY_BYTES(EXACT_KEY_BYTES)
  ) u_exact_xbar (
      .i_clk     (i_clk),
      .i_phv_data(in_slot.phv.data),
      .i_sel     (cfg_m0.key_sel),
      .i_byte_en (byte_en),
      .o_key     (key_m2)
  );

  pzl_key_xbar #(
      .KEY_BYTES(TERN_KEY_BYTES)
  ) u_tern_xbar (
      .i_clk     (i_clk),
      .i_phv_data(in_slot.phv.data),
      .i_sel     (cfg_m0.tern_sel),
      .i_byte_en (tern_byte_en),
      .o_key     (tern_key_m2)
  );

  // gateway, container selects on entry and outcome at position 3
  logic gw_skip_m3;
  logic gw_bit_m3;

  pzl_gateway u_gateway (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_phv  (in_slot.phv),
      .i_cfg  (cfg_m0.gw),
      .o_skip (gw_skip_m3),
      .o_bit  (gw_bit_m3)
  );

  // hash, match clock 2
  logic [EXACT_ROW_W-1:0] crc0;
  logic [EXACT_ROW_W-1:0] crc1;
  logic [EXACT_ROW_W-1:0] row0_m2;
  logic [EXACT_ROW_W-1:0] row1_m2;

  assign cfg_m2 = bank_cfg(tag_r[POS_HASH].bank, cfg0, cfg1);

  pzl_hash #(
      .POLY (HASH_POLY0),
      .IN_W (EXACT_KEY_W),
      .OUT_W(EXACT_ROW_W)
  ) u_hash0 (
      .i_data(key_m2 ^ {(EXACT_KEY_W / 32) {cfg_m2.seed0}}),
      .o_crc (crc0)
  );

  pzl_hash #(
      .POLY (HASH_POLY1),
      .IN_W (EXACT_KEY_W),
      .OUT_W(EXACT_ROW_W)
  ) u_hash1 (
      .i_data(key_m2 ^ {(EXACT_KEY_W / 32) {cfg_m2.seed1}}),
      .o_crc (crc1)
  );

  assign row0_m2 = (crc0 & cfg_m2.row_mask0) | cfg_m2.row_base0;
  assign row1_m2 = (crc1 & cfg_m2.row_mask1) | cfg_m2.row_base1;

  always_ff @(posedge i_clk) begin
    key_m3_r <= key_m2;
    key_m4_r <= key_m3_r;
  end

  // exact match, ram request at match clock 2 and access at 3
  logic [  EXACT_RAM_W-1:0] way_rdata;
  logic [EXACT_ENTRY_W-1:0] stash_rdata;
  logic                     exact_hit;
  logic [  ACTION_ID_W-1:0] exact_action;
  logic [    AD_ADDR_W-1:0] exact_ad_addr;
  logic [    RES_IDX_W-1:0] exact_res_idx;
  logic [    EXACT_ROW_W:0] way_addr;
  logic [  EXACT_RAM_W-1:0] way_wdata;
  logic [  STASH_IDX_W-1:0] stash_idx;
  logic [EXACT_ENTRY_W-1:0] stash_wdata;

  assign way_addr    = body_r[POS_HASH].ctrl.addr[EXACT_ROW_W:0];
  assign way_wdata   = body_r[POS_HASH].phv.data[EXACT_RAM_W-1:0];
  assign stash_idx   = body_r[POS_CMP].ctrl.addr[STASH_IDX_W-1:0];
  assign stash_wdata = body_r[POS_CMP].phv.data[EXACT_ENTRY_W-1:0];

  pzl_exact u_exact (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_look       (tag_r[POS_HASH].lookup),
      .i_row0       (row0_m2),
      .i_row1       (row1_m2),
      .i_way_ctrl   (tag_r[POS_HASH].way),
      .i_way_sel    (way_addr[EXACT_ROW_W]),
      .i_way_row    (way_addr[EXACT_ROW_W-1:0]),
      .i_way_write  (tag_r[POS_HASH].write),
      .i_way_clear  (tag_r[POS_HASH].clear),
      .i_way_wdata  (way_wdata),
      .i_init       (tag_r[POS_HASH].init_way),
      .i_key        (key_m4_r),
      .i_bank       (tag_r[POS_CMP].bank),
      .i_stash_ctrl (tag_r[POS_CMP].stash),
      .i_stash_idx  (stash_idx),
      .i_stash_write(tag_r[POS_CMP].write),
      .i_stash_clear(tag_r[POS_CMP].clear),
      .i_stash_wdata(stash_wdata),
      .o_way_rdata  (way_rdata),
      .o_stash_rdata(stash_rdata),
      .o_hit        (exact_hit),
      .o_action     (exact_action),
      .o_ad_addr    (exact_ad_addr),
      .o_res_idx    (exact_res_idx)
  );

  // ternary match, compare at position 2 and result at 5
  logic                           tern_hit;
  tern_action_t                   tern_act;
  logic         [TERN_DATA_W-1:0] tern_rdata;

  pzl_ternary u_ternary (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_look      (tag_r[POS_HASH].tern_look),
      .i_chained   (tag_r[POS_HASH].chained),
      .i_key       (tern_key_m2),
      .i_ctrl      (tag_r[POS_HASH].tern),
      .i_ctrl_pair (tag_r[POS_HASH].tern_pair),
      .i_ctrl_idx  (body_r[POS_HASH].ctrl.addr[TERN_IDX_W-1:0]),
      .i_ctrl_write(tag_r[POS_HASH].write),
      .i_ctrl_read (tag_r[POS_HASH].read),
      .i_ctrl_clear(tag_r[POS_HASH].clear),
      .i_ctrl_wdata(body_r[POS_HASH].phv.data[TERN_DATA_W-1:0]),
      .i_init      (tag_r[POS_HASH].init_tern),
      .i_init_row  (body_r[POS_HASH].ctrl.addr[TERN_IDX_W-1:0]),
      .o_hit       (tern_hit),
      .o_act       (tern_act),
      .o_ctrl_rdata(tern_rdata)
  );

  // way and stash read data
  always_comb begin
    slot_m4 = slot_of(kind_r[POS_CMP], body_r[POS_CMP]);
    if (tag_r[POS_CMP].way && tag_r[POS_CMP].read) begin
      slot_m4.phv.data[CTRL_DATA_BITS-1:0] = CTRL_DATA_BITS'(way_rdata);
    end
    if (tag_r[POS_CMP].stash && tag_r[POS_CMP].read) begin
      slot_m4.phv.data[CTRL_DATA_BITS-1:0] = CTRL_DATA_BITS'(stash_rdata);
    end
  end

  // stateful operands of all four instructions, one clock ahead of the action map
  logic [NUM_SALU-1:0][SALU_INSTRS-1:0][31:0] operand_m4;
  logic [NUM_SALU-1:0][SALU_INSTRS-1:0][31:0] operand_r;

  assign cfg_m4 = bank_cfg(tag_r[POS_CMP].bank, cfg0, cfg1);

  for (genvar s = 0; s < NUM_SALU; s++) begin : g_operand
    for (genvar i = 0; i < SALU_INSTRS; i++) begin : g_instr
      logic operand_valid;

      pzl_cont_read u_read (
          .i_phv  (body_r[POS_CMP].phv),
          .i_sel  (cfg_m4.salu[s][i].operand),
          .o_value(operand_m4[s][i]),
          .o_valid(operand_valid)
      );

      // the operand's valid bit is not used
      logic unused_valid;
      assign unused_valid = operand_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    operand_r <= operand_m4;
  end

  // gateway outcome carried to result select and the predicates
  logic gw_skip_r[ POS_CMP:POS_SEL];
  logic gw_bit_r [POS_CMP:POS_VLIW];

  always_ff @(posedge i_clk) begin
    gw_skip_r[POS_CMP] <= gw_skip_m3;
    gw_bit_r[POS_CMP]  <= gw_bit_m3;
    for (int p = POS_CMP + 1; p <= POS_SEL; p++) begin
      gw_skip_r[p] <= gw_skip_r[p-1];
    end
    for (int p = POS_CMP + 1; p <= POS_VLIW; p++) begin
      gw_bit_r[p] <= gw_bit_r[p-1];
    end
  end

  // result select
  logic       exact_hit_m5;
  logic       tern_hit_m5;
  logic       hit_m5;
  logic [3:0] next_in;
  logic       named_m5;
  logic       skip_m5;
  logic       run_m5;
  logic [3:0] hit_next_m5;

  assign cfg_m5 = bank_cfg(tag_r[POS_SEL].bank, cfg0, cfg1);
  assign exact_hit_m5 = tag_r[POS_SEL].lookup && exact_hit;
  assign tern_hit_m5 = tag_r[POS_SEL].tern_look && tern_hit;
  assign hit_m5 = exact_hit_m5 || tern_hit_m5;

  // next table after stage k - 1, from the tap that lines up with this clock
  always_comb begin
    unique case (dep)
      DEP_ACTION: next_in = i_prev.next_d8;
      DEP_NONE:   next_in = i_prev.next_d6;
      default:    next_in = body_r[POS_SEL].next_table;
    endcase
  end

  assign named_m5 = tag_r[POS_SEL].pkt && cfg_m5.enable && (next_in == 4'(STAGE_ID));
  assign skip_m5  = named_m5 && gw_skip_r[POS_SEL];
  assign run_m5   = named_m5 && !gw_skip_r[POS_SEL];

  always_comb begin
    result_m5.hit = hit_m5;
    hit_next_m5   = cfg_m5.hit_next;
    if (exact_hit_m5) begin
      result_m5.action  = exact_action;
      result_m5.ad_addr = exact_ad_addr;
      result_m5.res_idx = exact_res_idx;
    end else if (tern_hit_m5) begin
      result_m5.action  = tern_act.action;
      result_m5.ad_addr = tern_act.ad_addr;
      result_m5.res_idx = tern_act.res_idx;
      if (tern_act.next_en) begin
        hit_next_m5 = tern_act.next_table;
      end
    end else begin
      result_m5.action  = cfg_m5.miss_action;
      result_m5.ad_addr = cfg_m5.miss_ad_addr;
      result_m5.res_idx = cfg_m5.miss_res_idx;
    end

    slot_m5 = slot_of(kind_r[POS_SEL], body_r[POS_SEL]);
    if (tag_r[POS_SEL].pkt) begin
      if (run_m5) begin
        slot_m5.next_table = hit_m5 ? hit_next_m5 : cfg_m5.miss_next;
      end else if (skip_m5) begin
        slot_m5.next_table = cfg_m5.gw.skip_next;
      end else begin
        slot_m5.next_table = next_in;
      end
    end
    if (tag_r[POS_SEL].tern && tag_r[POS_SEL].read) begin
      slot_m5.phv.data[CTRL_DATA_BITS-1:0] = CTRL_DATA_BITS'(tern_rdata);
    end

    tag_m5     = tag_r[POS_SEL];
    tag_m5.run = run_m5;
  end

  // the ternary entry's own valid bit is not used
  logic unused_tern_valid;
  assign unused_tern_valid = tern_act.valid;

  // action data and instructions, requested at result select, read at action clock 0
  logic       [        AD_W-1:0] ad_a1;
  vliw_slot_t [    NUM_CONT-1:0] instr_a1;
  logic       [VLIW_CHUNK_W-1:0] fetch_rdata;
  logic       [    AD_ROW_W-1:0] fetch_addr;
  logic       [VLIW_CHUNK_W-1:0] fetch_wdata;

  assign fetch_addr  = body_r[POS_SEL].ctrl.addr[AD_ROW_W-1:0];
  assign fetch_wdata = body_r[POS_SEL].phv.data[VLIW_CHUNK_W-1:0];

  pzl_action_fetch u_fetch (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_fetch      (run_m5),
      .i_ad_addr    (result_m5.ad_addr),
      .i_action     (result_m5.action),
      .i_ad_ctrl    (tag_r[POS_SEL].ad),
      .i_instr_ctrl (tag_r[POS_SEL].instr),
      .i_ctrl_row   (fetch_addr),
      .i_ctrl_action(fetch_addr[4+:ACTION_W]),
      .i_ctrl_chunk (fetch_addr[CHUNK_W-1:0]),
      .i_ctrl_write (tag_r[POS_SEL].write),
      .i_ctrl_clear (tag_r[POS_SEL].clear),
      .i_ctrl_wdata (fetch_wdata),
      .i_init_ad    (tag_r[POS_SEL].init_ad),
      .i_init_instr (tag_r[POS_SEL].init_instr),
      .o_ad         (ad_a1),
      .o_instr      (instr_a1),
      .o_ctrl_rdata (fetch_rdata)
  );

  // stateful requests at result select, chosen through the action map
  action_map_t                                     amap_m5;
  logic        [     NUM_SALU-1:0]                 salu_pkt;
  logic        [     NUM_SALU-1:0][SALU_SEL_W-1:0] salu_sel;
  salu_instr_t [     NUM_SALU-1:0]                 salu_instr;
  logic        [     NUM_SALU-1:0][          31:0] salu_operand;
  logic        [     NUM_SALU-1:0]                 salu_write;
  logic        [     NUM_SALU-1:0]                 salu_read;
  logic        [     NUM_SALU-1:0]                 salu_clear;
  logic        [   SALU_ROW_W-1:0]                 salu_wdata;
  logic        [     NUM_SALU-1:0]                 salu_pred;
  logic        [     NUM_SALU-1:0]                 salu_out_valid;
  cont_idx_t   [     NUM_SALU-1:0]                 salu_out_cont;
  logic        [     NUM_SALU-1:0][          31:0] salu_out_value;
  logic        [     NUM_SALU-1:0][SALU_ROW_W-1:0] salu_rdata;
  logic                                            counter_pkt;
  logic                                            counter_write;
  logic        [COUNTER_ROW_W-1:0]                 counter_wdata;
  logic        [COUNTER_ROW_W-1:0]                 counter_rdata;
  logic                                            meter_pkt;
  logic                                            meter_write;
  logic        [  METER_ROW_W-1:0]                 meter_wdata;
  logic                                            color_valid;
  logic        [              1:0]                 color;
  logic        [  METER_ROW_W-1:0]                 meter_rdata;
  logic        [    PKT_LEN_W-1:0]                 pkt_bytes;
  logic        [         TS_W-1:0]                 meter_now;
  logic        [              1:0]                 pre_color;

  assign amap_m5 = cfg_m5.action_map[result_m5.action];
  assign salu_pkt[0] = run_m5 && amap_m5.salu0_en;
  assign salu_pkt[1] = run_m5 && amap_m5.salu1_en;
  assign salu_sel[0] = amap_m5.salu0_instr;
  assign salu_sel[1] = amap_m5.salu1_instr;

  for (genvar s = 0; s < NUM_SALU; s++) begin : g_salu_req
    assign salu_instr[s] = cfg_m5.salu[s][salu_sel[s]];
    assign salu_operand[s] = operand_r[s][salu_sel[s]];
    assign salu_write[s]   = (tag_r[POS_SEL].salu[s] && tag_r[POS_SEL].write) ||
        tag_r[POS_SEL].init_salu;
    assign salu_read[s] = tag_r[POS_SEL].salu[s] && tag_r[POS_SEL].read;
    assign salu_clear[s] = tag_r[POS_SEL].salu[s] && tag_r[POS_SEL].clear;
  end

  // init rows are control writes of zero
  assign salu_wdata = tag_r[POS_SEL].init_salu ? '0 : body_r[POS_SEL].phv.data[SALU_ROW_W-1:0];
  assign counter_pkt = run_m5 && amap_m5.counter;
  assign counter_write = (tag_r[POS_SEL].counter && tag_r[POS_SEL].write) ||
      tag_r[POS_SEL].init_counter;
  assign counter_wdata = tag_r[POS_SEL].init_counter ? '0 :
      body_r[POS_SEL].phv.data[COUNTER_ROW_W-1:0];
  assign meter_pkt = run_m5 && amap_m5.meter;
  assign meter_write = (tag_r[POS_SEL].meter && tag_r[POS_SEL].write) || tag_r[POS_SEL].init_meter;
  assign meter_wdata = tag_r[POS_SEL].init_meter ? '0 : body_r[POS_SEL].phv.data[METER_ROW_W-1:0];

  // packet length, meter time and pre-color of the match phv
  assign pkt_bytes = body_r[POS_SEL].phv.data.h[PKT_LEN_H][PKT_LEN_W-1:0];
  assign meter_now = {
    body_r[POS_SEL].phv.data.h[MTIME_HI_H], body_r[POS_SEL].phv.data.w[MTIME_LO_W]
  };
  assign pre_color = body_r[POS_SEL].phv.data.b[COLOR_B][1:0];

  pzl_salu u_salu0 (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_pkt       (salu_pkt[0]),
      .i_instr     (salu_instr[0]),
      .i_operand   (salu_operand[0]),
      .i_index     (result_m5.res_idx),
      .i_ctrl_write(salu_write[0]),
      .i_ctrl_read (salu_read[0]),
      .i_ctrl_clear(salu_clear[0]),
      .i_ctrl_row  (body_r[POS_SEL].ctrl.addr[SALU_ROW_IDX_W-1:0]),
      .i_ctrl_wdata(salu_wdata),
      .o_pred      (salu_pred[0]),
      .o_out_valid (salu_out_valid[0]),
      .o_out_cont  (salu_out_cont[0]),
      .o_out_value (salu_out_value[0]),
      .o_ctrl_rdata(salu_rdata[0])
  );

  pzl_salu u_salu1 (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_pkt       (salu_pkt[1]),
      .i_instr     (salu_instr[1]),
      .i_operand   (salu_operand[1]),
      .i_index     (result_m5.res_idx),
      .i_ctrl_write(salu_write[1]),
      .i_ctrl_read (salu_read[1]),
      .i_ctrl_clear(salu_clear[1]),
      .i_ctrl_row  (body_r[POS_SEL].ctrl.addr[SALU_ROW_IDX_W-1:0]),
      .i_ctrl_wdata(salu_wdata),
      .o_pred      (salu_pred[1]),
      .o_out_valid (salu_out_valid[1]),
      .o_out_cont  (salu_out_cont[1]),
      .o_out_value (salu_out_value[1]),
      .o_ctrl_rdata(salu_rdata[1])
  );

  pzl_counter u_counter (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_pkt       (counter_pkt),
      .i_index     (result_m5.res_idx[COUNTER_IDX_W-1:0]),
      .i_bytes     (pkt_bytes),
      .i_ctrl_write(counter_write),
      .i_ctrl_read (tag_r[POS_SEL].counter && tag_r[POS_SEL].read),
      .i_ctrl_clear(tag_r[POS_SEL].counter && tag_r[POS_SEL].clear),
      .i_ctrl_row  (body_r[POS_SEL].ctrl.addr[COUNTER_IDX_W-1:0]),
      .i_ctrl_wdata(counter_wdata),
      .o_ctrl_rdata(counter_rdata)
  );

  pzl_meter u_meter (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_pkt        (meter_pkt),
      .i_index      (result_m5.res_idx[METER_IDX_W-1:0]),
      .i_now        (meter_now),
      .i_bytes      (pkt_bytes),
      .i_pre_color  (pre_color),
      .i_ctrl_write (meter_write),
      .i_ctrl_read  (tag_r[POS_SEL].meter && tag_r[POS_SEL].read),
      .i_ctrl_clear (tag_r[POS_SEL].meter && tag_r[POS_SEL].clear),
      .i_ctrl_row   (body_r[POS_SEL].ctrl.addr[METER_IDX_W-1:0]),
      .i_ctrl_wdata (meter_wdata),
      .o_color_valid(color_valid),
      .o_color      (color),
      .o_ctrl_rdata (meter_rdata)
  );

  // action phv: a packet, or a control slot on its way to a later stage, takes the tap;
  // every other slot keeps its own contents, read returns included
  logic take_tap_m6;

  assign take_tap_m6 = (kind_r[POS_ACT] == SLOT_PKT) ||
      ((kind_r[POS_ACT] == SLOT_CTRL) && !tag_r[POS_ACT].here);

  always_comb begin
    slot_m6 = slot_of(kind_r[POS_ACT], body_r[POS_ACT]);
    if (take_tap_m6) begin
      unique case (dep)
        DEP_ACTION: slot_m6.phv = i_prev.out.phv;
        DEP_NONE:   slot_m6.phv = i_prev.act_d1.phv;
        default:    ;
      endcase
    end
  end

  // vliw, action clocks 1 and 2
  phv_t                phv_a1;
  phv_t                vliw_phv;
  logic [NUM_CONT-1:0] vliw_write_data;
  logic [NUM_CONT-1:0] vliw_write_valid;
  logic [NUM_PRED-1:0] pred_a1;

  always_comb begin
    phv_a1 = body_r[POS_VLIW].phv;
    if ((tag_r[POS_VLIW].ad || tag_r[POS_VLIW].instr) && tag_r[POS_VLIW].read) begin
      phv_a1.data[CTRL_DATA_BITS-1:0] = CTRL_DATA_BITS'(fetch_rdata);
    end
    for (int s = 0; s < NUM_SALU; s++) begin
      if (tag_r[POS_VLIW].salu[s] && tag_r[POS_VLIW].read) begin
        phv_a1.data[CTRL_DATA_BITS-1:0] = CTRL_DATA_BITS'(salu_rdata[s]);
      end
    end
    if (tag_r[POS_VLIW].counter && tag_r[POS_VLIW].read) begin
      phv_a1.data[CTRL_DATA_BITS-1:0] = CTRL_DATA_BITS'(counter_rdata);
    end
    pred_a1               = '0;
    pred_a1[PRED_HIT]     = hit_a1_r;
    pred_a1[PRED_GATEWAY] = gw_bit_r[POS_VLIW];
    pred_a1[PRED_SALU0]   = salu_pred[0];
    pred_a1[PRED_SALU1]   = salu_pred[1];
  end

  pzl_vliw u_vliw (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_run        (tag_r[POS_VLIW].run),
      .i_phv        (phv_a1),
      .i_instr      (instr_a1),
      .i_ad         (ad_a1),
      .i_pred       (pred_a1),
      .o_phv        (vliw_phv),
      .o_write_data (vliw_write_data),
      .o_write_valid(vliw_write_valid)
  );

  // output phv, with the salu outputs and the meter color laid over the vliw result
  phv_t out_phv;
  logic use_prev;

  assign use_prev = (dep == DEP_NONE) && ((kind_r[POS_LAST] == SLOT_PKT) ||
      ((kind_r[POS_LAST] == SLOT_CTRL) && !tag_r[POS_LAST].here));

  pzl_stage_out u_out (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_salu_valid      (salu_out_valid),
      .i_salu_cont       (salu_out_cont),
      .i_salu_value      (salu_out_value),
      .i_prev_phv        (i_prev.out.phv),
      .i_run             (tag_r[POS_LAST].run),
      .i_use_prev        (use_prev),
      .i_vliw_phv        (vliw_phv),
      .i_vliw_write_data (vliw_write_data),
      .i_vliw_write_valid(vliw_write_valid),
      .i_color_valid     (color_valid),
      .i_color           (color),
      .i_meter_read      (tag_r[POS_LAST].meter && tag_r[POS_LAST].read),
      .i_meter_rdata     (meter_rdata),
      .o_phv             (out_phv)
  );

  // pipeline registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 1; p <= POS_LAST; p++) begin
        kind_r[p] <= SLOT_IDLE;
        tag_r[p]  <= '0;
      end
    end else begin
      kind_r[1] <= slot_m0.kind;
      tag_r[1]  <= tag_m0;
      for (int p = 2; p <= POS_LAST; p++) begin
        kind_r[p] <= kind_r[p-1];
        if (p == POS_SEL + 1) begin
          tag_r[p] <= tag_m5;
        end else begin
          tag_r[p] <= tag_r[p-1];
        end
      end
    end
  end

  // slot contents other than the kind carry no reset
  always_ff @(posedge i_clk) begin
    body_r[1] <= body_of(slot_m0);
    for (int p = 2; p <= POS_VLIW; p++) begin
      if (p == POS_CMP + 1) begin
        body_r[p] <= body_of(slot_m4);
      end else if (p == POS_SEL + 1) begin
        body_r[p] <= body_of(slot_m5);
      end else if (p == POS_ACT + 1) begin
        body_r[p] <= body_of(slot_m6);
      end else begin
        body_r[p] <= body_r[p-1];
      end
    end
    head_r[POS_VLIW+1] <= '{
        next_table: body_r[POS_VLIW].next_table,
        bank: body_r[POS_VLIW].bank,
        ctrl: body_r[POS_VLIW].ctrl
    };
    for (int p = POS_VLIW + 2; p <= POS_LAST; p++) begin
      head_r[p] <= head_r[p-1];
    end
    result_r <= result_m5;
    hit_a1_r <= result_r.hit;
  end

  // outputs and dependency taps
  always_comb begin
    o_next.out.kind       = kind_r[POS_LAST];
    o_next.out.next_table = head_r[POS_LAST].next_table;
    o_next.out.bank       = head_r[POS_LAST].bank;
    o_next.out.ctrl       = head_r[POS_LAST].ctrl;
    o_next.out.phv        = out_phv;
    o_next.match_d1       = slot_of(kind_r[1], body_r[1]);
    o_next.match_d3       = slot_of(kind_r[3], body_r[3]);
    o_next.act_d1         = slot_of(kind_r[POS_VLIW], body_r[POS_VLIW]);
    o_next.next_d6        = body_r[POS_ACT].next_table;
    o_next.next_d8        = head_r[POS_OUT_DECODE].next_table;
  end

`ifndef SYNTHESIS
  logic [$clog2(POS_LAST+1)-1:0] history_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      history_r <= '0;
    end else if (32'(history_r) < POS_LAST) begin
      history_r <= history_r + 1'b1;
    end
  end

  // slot header kept through the stage, at the distance of the setting
  a_latency_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((32'(history_r) == POS_LAST) && (dep == DEP_MATCH)) |-> (o_next.out.kind == $past(
      i_prev.out.kind, POS_LAST
  )))
  else $error("pzl_stage %0d: slot kind not preserved at latency %0d", STAGE_ID, POS_LAST);
  a_ctrl_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((32'(history_r) == POS_LAST) && (dep == DEP_MATCH) && (o_next.out.kind != SLOT_IDLE)) |->
      (o_next.out.ctrl.op == $past(
      i_prev.out.ctrl.op, POS_LAST
  ) && o_next.out.ctrl.addr == $past(
      i_prev.out.ctrl.addr, POS_LAST
  ) && o_next.out.ctrl.stage == $past(
      i_prev.out.ctrl.stage, POS_LAST
  )))
  else $error("pzl_stage %0d: control header changed", STAGE_ID);
  a_skip_keeps_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((32'(history_r) == POS_LAST) && (dep == DEP_MATCH) && (o_next.out.kind == SLOT_PKT) &&
       ($past(
      i_prev.out.next_table, POS_LAST
  ) != 4'(STAGE_ID))) |-> (o_next.out.next_table == $past(
      i_prev.out.next_table, POS_LAST
  )))
  else $error("pzl_stage %0d: skipped packet changed its next table", STAGE_ID);
  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {
        tag_m0.may_run,
        tag_m0.way,
        tag_m0.stash,
        tag_m0.ad,
        tag_m0.instr,
        tag_m0.init_ad,
        tag_m0.tern,
        tag_m0.salu,
        tag_m0.counter,
        tag_m0.meter
      }
  ))
  else $error("pzl_stage %0d: slot decoded to two accesses", STAGE_ID);

  // the action and none taps line up with this stage's own slots
  a_latency_action :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((32'(history_r) == POS_LAST) && (dep == DEP_ACTION)) |->
      (o_next.out.kind == $past(
      i_prev.out.kind, POS_LAST - POS_ACT
  )))
  else $error("pzl_stage %0d: slot kind not preserved under action", STAGE_ID);
  a_latency_none :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((32'(history_r) == POS_LAST) && (dep == DEP_NONE)) |->
      (o_next.out.kind == $past(
      i_prev.out.kind
  )))
  else $error("pzl_stage %0d: slot kind not preserved under none", STAGE_ID);
  a_action_tap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (dep == DEP_ACTION) |-> (kind_r[POS_ACT] == i_prev.out.kind) &&
      ((kind_r[POS_ACT] != SLOT_CTRL) || (body_r[POS_ACT].ctrl.addr == i_prev.out.ctrl.addr &&
      body_r[POS_ACT].ctrl.op == i_prev.out.ctrl.op)))
  else $error("pzl_stage %0d: action tap out of line", STAGE_ID);
  a_none_tap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (dep == DEP_NONE) |-> (kind_r[POS_ACT] == i_prev.act_d1.kind) &&
      (kind_r[POS_OUT_DECODE] == i_prev.out.kind) &&
      ((kind_r[POS_OUT_DECODE] != SLOT_CTRL) ||
       (head_r[POS_OUT_DECODE].ctrl.addr == i_prev.out.ctrl.addr &&
      head_r[POS_OUT_DECODE].ctrl.op == i_prev.out.ctrl.op)))
  else $error("pzl_stage %0d: none tap out of line", STAGE_ID);

  // the setting changes only while the stage holds no slot
  logic stage_empty;
  always_comb begin
    stage_empty = (i_prev.out.kind == SLOT_IDLE) && (i_prev.match_d1.kind == SLOT_IDLE) &&
        (i_prev.match_d3.kind == SLOT_IDLE) && (i_prev.act_d1.kind == SLOT_IDLE);
    for (int p = 1; p <= POS_LAST; p++) begin
      stage_empty &= (kind_r[p] == SLOT_IDLE);
    end
  end
  a_dependency_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (dependency != $past(
      dependency
  )) |-> $past(
      stage_empty
  ))
  else $error("pzl_stage %0d: dependency changed with slots in the stage", STAGE_ID);

  // a stage that does not run changes no container and no state
  a_run_named :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      run_m5 |-> (kind_r[POS_SEL] == SLOT_PKT) && named_m5 && !skip_m5)
  else $error("pzl_stage %0d: run without its next table", STAGE_ID);
  a_state_runs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (|salu_pkt || counter_pkt || meter_pkt) |-> run_m5)
  else $error("pzl_stage %0d: state request for a slot that does not run", STAGE_ID);
  a_state_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      run_m5 |-> !(|salu_write || |salu_read || counter_write || meter_write ||
      tag_r[POS_SEL].counter || tag_r[POS_SEL].meter))
  else $error("pzl_stage %0d: packet and control access to state in one clock", STAGE_ID);
  a_vliw_runs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tag_r[POS_VLIW].run |-> (kind_r[POS_VLIW] == SLOT_PKT))
  else $error("pzl_stage %0d: vliw runs for a slot that is not a packet", STAGE_ID);
  a_salu_out_runs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (|salu_out_valid) |-> tag_r[POS_VLIW].run)
  else $error("pzl_stage %0d: salu output for a slot that does not run", STAGE_ID);
  a_salu_pred_runs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|salu_pred) |-> tag_r[POS_VLIW].run)
  else $error("pzl_stage %0d: salu predicate for a slot that does not run", STAGE_ID);
  a_color_runs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) color_valid |-> tag_r[POS_LAST].run)
  else $error("pzl_stage %0d: meter color for a slot that does not run", STAGE_ID);
  a_not_run_keeps_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (tag_r[POS_SEL].pkt && !named_m5) |-> (slot_m5.next_table == next_in))
  else $error("pzl_stage %0d: packet that does not run changed its next table", STAGE_ID);
  a_lookup_started :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_m5 |-> tag_r[POS_SEL].may_run)
  else $error("pzl_stage %0d: packet runs without a lookup", STAGE_ID);
`endif

endmodule
