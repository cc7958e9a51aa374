module pzl_stage
  import pzl_pkg::*;
  import pzl_phv_pkg::*;
  import pzl_cfg_pkg::*;
  import pzl_stage_pkg::*;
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
  stage_cfg_t cfg_m0;
  stage_cfg_t cfg_m2;
  stage_cfg_t cfg_m4;
  stage_cfg_t cfg_m5;

  assign cfg_m0 = bank_cfg(active, cfg0, cfg1);
  assign cfg_m2 = bank_cfg(tag_r[POS_HASH].bank, cfg0, cfg1);
  assign cfg_m4 = bank_cfg(tag_r[POS_CMP].bank, cfg0, cfg1);
  assign cfg_m5 = bank_cfg(tag_r[POS_SEL].bank, cfg0, cfg1);

  // entry taps and control-slot decode
  pzl_stage_decode #(
      .STAGE_ID(STAGE_ID)
  ) u_decode (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_dep   (dep),
      .i_prev  (i_prev),
      .i_cfg   (cfg_m0),
      .i_active(active),
      .o_flip  (flip),
      .o_slot  (slot_m0),
      .o_tag   (tag_m0)
  );

  // keys, gateway, exact and ternary match, result select
  logic [       EXACT_RAM_W-1:0] way_rdata;
  logic [     EXACT_ENTRY_W-1:0] stash_rdata;
  logic [$bits(tern_pair_t)-1:0] tern_rdata;
  logic                          run_m5;
  logic [                   3:0] next_table_m5;
  logic                          gw_bit_a1;

  pzl_stage_match #(
      .STAGE_ID(STAGE_ID)
  ) u_match (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_dep         (dep),
      .i_entry_phv   (slot_m0.phv),
      .i_entry_cfg   (cfg_m0),
      .i_hash_tag    (tag_r[POS_HASH]),
      .i_hash_body   (body_r[POS_HASH]),
      .i_hash_cfg    (cfg_m2),
      .i_cmp_tag     (tag_r[POS_CMP]),
      .i_cmp_body    (body_r[POS_CMP]),
      .i_sel_kind    (kind_r[POS_SEL]),
      .i_sel_tag     (tag_r[POS_SEL]),
      .i_sel_next    (body_r[POS_SEL].next_table),
      .i_sel_cfg     (cfg_m5),
      .i_prev_next_d6(i_prev.next_d6),
      .i_prev_next_d8(i_prev.next_d8),
      .o_way_rdata   (way_rdata),
      .o_stash_rdata (stash_rdata),
      .o_tern_rdata  (tern_rdata),
      .o_result      (result_m5),
      .o_run         (run_m5),
      .o_next_table  (next_table_m5),
      .o_gw_bit      (gw_bit_a1)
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

  // next table and ternary read data at result select
  always_comb begin
    slot_m5 = slot_of(kind_r[POS_SEL], body_r[POS_SEL]);
    if (tag_r[POS_SEL].pkt) begin
      slot_m5.next_table = next_table_m5;
    end
    if (tag_r[POS_SEL].tern && tag_r[POS_SEL].read) begin
      slot_m5.phv.data[CTRL_DATA_BITS-1:0] = CTRL_DATA_BITS'(tern_rdata);
    end

    tag_m5     = tag_r[POS_SEL];
    tag_m5.run = run_m5;
  end

  // operands, action fetch and stateful requests
  logic        [         AD_W-1:0]                 ad_a1;
  vliw_slot_t  [     NUM_CONT-1:0]                 instr_a1;
  logic        [ VLIW_CHUNK_W-1:0]                 fetch_rdata;
  logic        [     NUM_SALU-1:0]                 salu_pkt;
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

  pzl_stage_action #(
      .STAGE_ID(STAGE_ID)
  ) u_action (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cmp_phv      (body_r[POS_CMP].phv),
      .i_cmp_cfg      (cfg_m4),
      .i_run          (run_m5),
      .i_result       (result_m5),
      .i_sel_tag      (tag_r[POS_SEL]),
      .i_sel_body     (body_r[POS_SEL]),
      .i_sel_cfg      (cfg_m5),
      .o_salu_pkt     (salu_pkt),
      .o_salu_instr   (salu_instr),
      .o_salu_operand (salu_operand),
      .o_salu_write   (salu_write),
      .o_salu_read    (salu_read),
      .o_salu_clear   (salu_clear),
      .o_salu_wdata   (salu_wdata),
      .o_counter_pkt  (counter_pkt),
      .o_counter_write(counter_write),
      .o_counter_wdata(counter_wdata),
      .o_meter_pkt    (meter_pkt),
      .o_meter_write  (meter_write),
      .o_meter_wdata  (meter_wdata),
      .o_pkt_bytes    (pkt_bytes),
      .o_meter_now    (meter_now),
      .o_pre_color    (pre_color),
      .o_ad           (ad_a1),
      .o_instr        (instr_a1),
      .o_fetch_rdata  (fetch_rdata)
  );

  // stateful units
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
    pred_a1[PRED_GATEWAY] = gw_bit_a1;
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && (dependency != $past(
      dependency
  )) |-> $past(
      stage_empty
  ))
  else $error("pzl_stage %0d: dependency changed with slots in the stage", STAGE_ID);

  // a stage that does not run changes no container and no state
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
`endif

endmodule
