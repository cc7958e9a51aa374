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
  localparam int unsigned POS_VLIW = 7;
  localparam int unsigned POS_LAST = STAGE_LAT;

  localparam int unsigned AD_ROW_W = $clog2(AD_ROWS);
  localparam int unsigned ACTION_W = $clog2(NUM_ACTIONS);
  localparam int unsigned CHUNK_W = $clog2(VLIW_CHUNKS);
  localparam int unsigned STASH_IDX_W = $clog2(STASH_ENTRIES) + 1;
  localparam int unsigned KEY_LEN_W = $clog2(EXACT_KEY_BYTES) + 1;

  // what a slot does in this stage, decoded on entry
  typedef struct packed {
    logic run;
    logic bank;
    logic lookup;
    logic way;
    logic stash;
    logic ad;
    logic instr;
    logic init_way;
    logic init_ad;
    logic init_instr;
    logic write;
    logic clear;
    logic read;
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
  stage_cfg_t       cfg0;
  stage_cfg_t       cfg1;
  logic             active;
  logic       [1:0] dependency;
  logic             flip;

  assign flip = (i_prev.out.kind == SLOT_FLIP) && i_prev.out.ctrl.flip_mask[STAGE_ID];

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

  // slot pipeline, the kind alone under reset
  slot_kind_e                       kind_r         [         1:POS_LAST];
  body_t                            body_r         [         1:POS_VLIW];
  head_t                            head_r         [POS_VLIW+1:POS_LAST];
  tag_t                             tag_r          [         1:POS_VLIW];
  slot_t                            slot_m0;
  tag_t                             tag_m0;
  slot_t                            slot_m4;
  slot_t                            slot_m5;
  result_t                          result_m5;
  // the resource index waits for the stateful units
  /* verilator lint_off UNUSEDSIGNAL */
  result_t                          result_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             hit_a1_r;

  // every clock reads only its own fields of the packet's bank
  /* verilator lint_off UNUSEDSIGNAL */
  stage_cfg_t                       cfg_m0;
  stage_cfg_t                       cfg_m2;
  stage_cfg_t                       cfg_m5;
  /* verilator lint_on UNUSEDSIGNAL */

  // entry decode
  slot_t                            in_slot;
  logic                             ctrl_here;
  logic                             ctrl_op_access;
  logic       [      KEY_LEN_W-1:0] key_len;
  logic       [EXACT_KEY_BYTES-1:0] byte_en;

  assign in_slot = i_prev.out;
  assign cfg_m0 = bank_cfg(active, cfg0, cfg1);
  assign ctrl_here = (in_slot.kind == SLOT_CTRL) && (in_slot.ctrl.stage == STAGE_IDX_W'(STAGE_ID));
  assign ctrl_op_access = (in_slot.ctrl.op == OP_WRITE) || (in_slot.ctrl.op == OP_READ) ||
      (in_slot.ctrl.op == OP_READ_CLEAR);

  always_comb begin
    logic init;
    init = (in_slot.kind == SLOT_CTRL) && (in_slot.ctrl.op == OP_INIT);

    tag_m0 = '0;
    tag_m0.run    = (in_slot.kind == SLOT_PKT) && cfg_m0.enable &&
        (in_slot.next_table == 4'(STAGE_ID));
    tag_m0.bank = active;
    tag_m0.lookup = tag_m0.run &&
        ((cfg_m0.kind == MATCH_EXACT) || (cfg_m0.kind == MATCH_EXACT_TERNARY));
    tag_m0.way    = ctrl_here && ctrl_op_access && (in_slot.ctrl.tbl == TBL_EXACT) &&
        (32'(in_slot.ctrl.addr) < (EXACT_WAYS * EXACT_ROWS));
    tag_m0.stash  = ctrl_here && ctrl_op_access && (in_slot.ctrl.tbl == TBL_STASH) &&
        (32'(in_slot.ctrl.addr) < (2 * STASH_ENTRIES));
    tag_m0.ad     = ctrl_here && ctrl_op_access && (in_slot.ctrl.tbl == TBL_ACTION_DATA) &&
        (32'(in_slot.ctrl.addr) < AD_ROWS);
    tag_m0.instr  = ctrl_here && ctrl_op_access && (in_slot.ctrl.tbl == TBL_INSTR) &&
        (32'(in_slot.ctrl.addr) < (NUM_ACTIONS * 16)) && (32'(in_slot.ctrl.addr[3:0]) < VLIW_CHUNKS);
    tag_m0.init_way = init && (32'(in_slot.ctrl.addr) < EXACT_ROWS);
    tag_m0.init_ad = init && (32'(in_slot.ctrl.addr) < AD_ROWS);
    tag_m0.init_instr = init && (32'(in_slot.ctrl.addr) < NUM_ACTIONS);
    tag_m0.write = (in_slot.ctrl.op == OP_WRITE);
    tag_m0.clear = (in_slot.ctrl.op == OP_READ_CLEAR);
    tag_m0.read = (in_slot.ctrl.op == OP_READ) || (in_slot.ctrl.op == OP_READ_CLEAR);

    slot_m0 = in_slot;
    if (in_slot.kind == SLOT_PKT) begin
      slot_m0.bank[STAGE_ID] = active;
    end
    if (tag_m0.way || tag_m0.stash || tag_m0.ad || tag_m0.instr || tag_m0.init_ad) begin
      slot_m0.ctrl.claimed = 1'b1;
    end
  end

  // key length above 16 counts as 16
  assign key_len = (cfg_m0.key_len > 5'(EXACT_KEY_BYTES)) ? KEY_LEN_W'(EXACT_KEY_BYTES) :
      KEY_LEN_W'(cfg_m0.key_len);

  always_comb begin
    for (int j = 0; j < EXACT_KEY_BYTES; j++) begin
      byte_en[j] = KEY_LEN_W'(j) < key_len;
    end
  end

  // key crossbar, match clocks 0 and 1
  logic [EXACT_KEY_W-1:0] key_m2;
  logic [EXACT_KEY_W-1:0] key_m3_r;
  logic [EXACT_KEY_W-1:0] key_m4_r;

  pzl_key_xbar #(
      .KEY_BYTES(EXACT_KEY_BYTES)
  ) u_exact_xbar (
      .i_clk     (i_clk),
      .i_phv_data(in_slot.phv.data),
      .i_sel     (cfg_m0.key_sel),
      .i_byte_en (byte_en),
      .o_key     (key_m2)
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

  // result select
  logic hit_m5;

  assign cfg_m5 = bank_cfg(tag_r[POS_SEL].bank, cfg0, cfg1);
  assign hit_m5 = tag_r[POS_SEL].lookup && exact_hit;

  always_comb begin
    result_m5.hit = hit_m5;
    if (hit_m5) begin
      result_m5.action  = exact_action;
      result_m5.ad_addr = exact_ad_addr;
      result_m5.res_idx = exact_res_idx;
    end else begin
      result_m5.action  = cfg_m5.miss_action;
      result_m5.ad_addr = cfg_m5.miss_ad_addr;
      result_m5.res_idx = cfg_m5.miss_res_idx;
    end
    slot_m5 = slot_of(kind_r[POS_SEL], body_r[POS_SEL]);
    if (tag_r[POS_SEL].run) begin
      slot_m5.next_table = hit_m5 ? cfg_m5.hit_next : cfg_m5.miss_next;
    end
  end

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
      .i_fetch      (tag_r[POS_SEL].run),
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

  // vliw, action clocks 1 and 2
  phv_t                phv_a1;
  phv_t                phv_out;
  logic [NUM_PRED-1:0] pred_a1;

  always_comb begin
    phv_a1 = body_r[POS_VLIW].phv;
    if ((tag_r[POS_VLIW].ad || tag_r[POS_VLIW].instr) && tag_r[POS_VLIW].read) begin
      phv_a1.data[CTRL_DATA_BITS-1:0] = CTRL_DATA_BITS'(fetch_rdata);
    end
    pred_a1           = '0;
    pred_a1[PRED_HIT] = hit_a1_r;
  end

  pzl_vliw u_vliw (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_run  (tag_r[POS_VLIW].run),
      .i_phv  (phv_a1),
      .i_instr(instr_a1),
      .i_ad   (ad_a1),
      .i_pred (pred_a1),
      .o_phv  (phv_out)
  );

  // pipeline registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 1; p <= POS_LAST; p++) begin
        kind_r[p] <= SLOT_IDLE;
      end
      for (int p = 1; p <= POS_VLIW; p++) begin
        tag_r[p] <= '0;
      end
    end else begin
      kind_r[1] <= slot_m0.kind;
      tag_r[1]  <= tag_m0;
      for (int p = 2; p <= POS_LAST; p++) begin
        kind_r[p] <= kind_r[p-1];
      end
      for (int p = 2; p <= POS_VLIW; p++) begin
        tag_r[p] <= tag_r[p-1];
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
    o_next.out.phv        = phv_out;
    o_next.match_d1       = slot_of(kind_r[1], body_r[1]);
    o_next.match_d3       = slot_of(kind_r[3], body_r[3]);
    o_next.act_d1         = slot_of(kind_r[POS_VLIW], body_r[POS_VLIW]);
  end

  // the inputs of the action and none dependencies wait for their alignment logic
  logic unused_taps;
  assign unused_taps = ^{i_prev.match_d1, i_prev.match_d3, i_prev.act_d1, dependency};

`ifndef SYNTHESIS
  logic [$clog2(POS_LAST+1)-1:0] history_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      history_r <= '0;
    end else if (32'(history_r) < POS_LAST) begin
      history_r <= history_r + 1'b1;
    end
  end

  a_latency_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (32'(history_r) == POS_LAST) |-> (o_next.out.kind == $past(
      i_prev.out.kind, POS_LAST
  )))
  else $error("pzl_stage %0d: slot kind not preserved at latency %0d", STAGE_ID, POS_LAST);
  a_ctrl_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((32'(history_r) == POS_LAST) && (o_next.out.kind != SLOT_IDLE)) |->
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
      ((32'(history_r) == POS_LAST) && (o_next.out.kind == SLOT_PKT) &&
       ($past(
      i_prev.out.next_table, POS_LAST
  ) != 4'(STAGE_ID))) |-> (o_next.out.next_table == $past(
      i_prev.out.next_table, POS_LAST
  )))
  else $error("pzl_stage %0d: skipped packet changed its next table", STAGE_ID);
  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {tag_m0.run, tag_m0.way, tag_m0.stash, tag_m0.ad, tag_m0.instr, tag_m0.init_ad}
  ))
  else $error("pzl_stage %0d: slot decoded to two accesses", STAGE_ID);
`endif

endmodule
