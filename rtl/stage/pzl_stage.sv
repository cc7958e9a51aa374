module pzl_stage
  import pzl_pkg::*;
  import pzl_phv_pkg::*;
  import pzl_cfg_pkg::*;
  import pzl_stage_pkg::*;
#(
    // stage 0 follows the parser directly and has no dependency select
    parameter bit FIRST_STAGE = 1'b0
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic       [STAGE_IDX_W-1:0] i_stage_id,
    input  stage_bus_t                   i_prev,
    output stage_bus_t                   o_next,
    input  ring_t                        i_ring,
    output ring_t                        o_ring
);

  // configuration
  stage_cfg_t                  cfg0;
  stage_cfg_t                  cfg1;
  logic                        active;
  logic        [          1:0] dependency;
  dependency_e                 dep;
  logic                        flip;
  logic        [LIVE_BITS-1:0] live;

  pzl_stage_cfg u_cfg (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_stage_id  (i_stage_id),
      .i_ring      (i_ring),
      .o_ring      (o_ring),
      .i_flip      (flip),
      .o_cfg0      (cfg0),
      .o_cfg1      (cfg1),
      .o_active    (active),
      .o_dependency(dependency),
      .o_live      (live)
  );

  // stage 0 always follows the parser; setting 3 counts as match
  always_comb begin
    dep = DEP_MATCH;
    if (!FIRST_STAGE) begin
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

  // ternary regions of both banks
  tern_region_t [1:0] tern_region;

  assign tern_region[0] = tern_region_of(cfg0.tern_len, cfg0.tern_first, cfg0.tern_count);
  assign tern_region[1] = tern_region_of(cfg1.tern_len, cfg1.tern_first, cfg1.tern_count);

  // entry taps and control-slot decode
  pzl_stage_decode u_decode (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_stage_id(i_stage_id),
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

  pzl_stage_match u_match (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_stage_id    (i_stage_id),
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
      .i_tern_region (tern_region),
      .i_prev_next_d6(i_prev.next_d6),
      .i_prev_next_d8(i_prev.next_d8),
      .i_live        (live),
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

  pzl_stage_action u_action (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_stage_id     (i_stage_id),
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

  // stateful units and their laid-over values
  logic      [NUM_CONT-1:0] over_a1;
  logic      [NUM_CONT-1:0] over_valid_a1;
  phv_data_t                over_data;

  pzl_stage_state u_state (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_salu_pkt      (salu_pkt),
      .i_salu_instr    (salu_instr),
      .i_salu_operand  (salu_operand),
      .i_counter_pkt   (counter_pkt),
      .i_meter_pkt     (meter_pkt),
      .i_index         (result_m5.res_idx),
      .i_bytes         (pkt_bytes),
      .i_now           (meter_now),
      .i_pre_color     (pre_color),
      .i_ctrl_addr     (body_r[POS_SEL].ctrl.addr),
      .i_salu_write    (salu_write),
      .i_salu_read     (salu_read),
      .i_salu_clear    (salu_clear),
      .i_salu_wdata    (salu_wdata),
      .i_counter_write (counter_write),
      .i_counter_read  (tag_r[POS_SEL].counter && tag_r[POS_SEL].read),
      .i_counter_clear (tag_r[POS_SEL].counter && tag_r[POS_SEL].clear),
      .i_counter_wdata (counter_wdata),
      .i_meter_write   (meter_write),
      .i_meter_read    (tag_r[POS_SEL].meter && tag_r[POS_SEL].read),
      .i_meter_clear   (tag_r[POS_SEL].meter && tag_r[POS_SEL].clear),
      .i_meter_wdata   (meter_wdata),
      .i_meter_read_a1 (tag_r[POS_VLIW].meter && tag_r[POS_VLIW].read),
      .o_salu_pred     (salu_pred),
      .o_salu_rdata    (salu_rdata),
      .o_counter_rdata (counter_rdata),
      .o_over          (over_a1),
      .o_over_valid    (over_valid_a1),
      .o_over_data     (over_data),
      .o_salu_out_valid(salu_out_valid),
      .o_salu_out_cont (salu_out_cont),
      .o_salu_out_value(salu_out_value),
      .o_color_valid   (color_valid),
      .o_color         (color),
      .o_meter_rdata   (meter_rdata)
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

  // vliw, action clocks 1 and 2; its result register is the stage's output phv
  localparam int unsigned COLOR_B = 32'(C_COLOR) - B_BASE;

  phv_t                phv_a1;
  phv_t                vliw_phv;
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

  // Under none a packet, or a control slot for a later stage, keeps the previous stage's
  // output wherever this stage writes nothing. That output comes straight from the previous
  // stage's result register one clock after this slot's operands.
  logic take_prev_a1;

  assign take_prev_a1 = (dep == DEP_NONE) && ((kind_r[POS_VLIW] == SLOT_PKT) ||
      ((kind_r[POS_VLIW] == SLOT_CTRL) && !tag_r[POS_VLIW].here));

  pzl_vliw u_vliw (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_run       (tag_r[POS_VLIW].run),
      .i_phv       (phv_a1),
      .i_instr     (instr_a1),
      .i_ad        (ad_a1),
      .i_pred      (pred_a1),
      .i_take_prev (take_prev_a1),
      .i_over      (over_a1),
      .i_over_valid(over_valid_a1),
      .i_prev_phv  (i_prev.out.phv),
      .i_over_data (over_data),
      .o_phv       (vliw_phv)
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

  // Dependency taps, each a copy of its pipeline register that drives only the stage bus.
  // They carry keep because synthesis would otherwise join each copy with its equal pipeline
  // register, and the output would again carry that register's loads (body_r[7] feeds every
  // vliw operand select).
  localparam int unsigned TAP_MATCH_D1 = 0;
  localparam int unsigned TAP_MATCH_D3 = 1;
  localparam int unsigned TAP_ACT_D1 = 2;
  localparam int unsigned NUM_TAPS = 3;

  (* keep *)
  slot_kind_e tap_kind_r[NUM_TAPS];
  (* keep *)
  body_t tap_body_r[NUM_TAPS];
  (* keep *)
  logic [3:0] tap_next_d6_r;
  (* keep *)
  logic [3:0] tap_next_d8_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int t = 0; t < NUM_TAPS; t++) begin
        tap_kind_r[t] <= SLOT_IDLE;
      end
    end else begin
      tap_kind_r[TAP_MATCH_D1] <= slot_m0.kind;
      tap_kind_r[TAP_MATCH_D3] <= kind_r[2];
      tap_kind_r[TAP_ACT_D1]   <= kind_r[POS_ACT];
    end
  end

  always_ff @(posedge i_clk) begin
    tap_body_r[TAP_MATCH_D1] <= body_of(slot_m0);
    tap_body_r[TAP_MATCH_D3] <= body_r[2];
    tap_body_r[TAP_ACT_D1]   <= body_of(slot_m6);
    tap_next_d6_r            <= slot_m5.next_table;
    tap_next_d8_r            <= body_r[POS_VLIW].next_table;
  end

  // outputs
  always_comb begin
    o_next.out.kind       = kind_r[POS_LAST];
    o_next.out.next_table = head_r[POS_LAST].next_table;
    o_next.out.bank       = head_r[POS_LAST].bank;
    o_next.out.ctrl       = head_r[POS_LAST].ctrl;
    o_next.out.phv        = vliw_phv;
    o_next.match_d1       = slot_of(tap_kind_r[TAP_MATCH_D1], tap_body_r[TAP_MATCH_D1]);
    o_next.match_d3       = slot_of(tap_kind_r[TAP_MATCH_D3], tap_body_r[TAP_MATCH_D3]);
    o_next.act_d1         = slot_of(tap_kind_r[TAP_ACT_D1], tap_body_r[TAP_ACT_D1]);
    o_next.next_d6        = tap_next_d6_r;
    o_next.next_d8        = tap_next_d8_r;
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
  else $error("pzl_stage %0d: slot kind not preserved at latency %0d", i_stage_id, POS_LAST);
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
  else $error("pzl_stage %0d: control header changed", i_stage_id);
  a_skip_keeps_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((32'(history_r) == POS_LAST) && (dep == DEP_MATCH) && (o_next.out.kind == SLOT_PKT) &&
       ($past(
      i_prev.out.next_table, POS_LAST
  ) != 4'(i_stage_id))) |-> (o_next.out.next_table == $past(
      i_prev.out.next_table, POS_LAST
  )))
  else $error("pzl_stage %0d: skipped packet changed its next table", i_stage_id);

  // the action and none taps line up with this stage's own slots
  a_latency_action :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((32'(history_r) == POS_LAST) && (dep == DEP_ACTION)) |->
      (o_next.out.kind == $past(
      i_prev.out.kind, POS_LAST - POS_ACT
  )))
  else $error("pzl_stage %0d: slot kind not preserved under action", i_stage_id);
  a_latency_none :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((32'(history_r) == POS_LAST) && (dep == DEP_NONE)) |->
      (o_next.out.kind == $past(
      i_prev.out.kind
  )))
  else $error("pzl_stage %0d: slot kind not preserved under none", i_stage_id);
  a_action_tap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (dep == DEP_ACTION) |-> (kind_r[POS_ACT] == i_prev.out.kind) &&
      ((kind_r[POS_ACT] != SLOT_CTRL) || (body_r[POS_ACT].ctrl.addr == i_prev.out.ctrl.addr &&
      body_r[POS_ACT].ctrl.op == i_prev.out.ctrl.op)))
  else $error("pzl_stage %0d: action tap out of line", i_stage_id);
  a_none_tap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (dep == DEP_NONE) |-> (kind_r[POS_ACT] == i_prev.act_d1.kind) &&
      (kind_r[POS_OUT_DECODE] == i_prev.out.kind) &&
      ((kind_r[POS_OUT_DECODE] != SLOT_CTRL) ||
       (head_r[POS_OUT_DECODE].ctrl.addr == i_prev.out.ctrl.addr &&
      head_r[POS_OUT_DECODE].ctrl.op == i_prev.out.ctrl.op)))
  else $error("pzl_stage %0d: none tap out of line", i_stage_id);

  a_first_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) FIRST_STAGE == (i_stage_id == '0))
  else $error("pzl_stage %0d: first-stage build tied to another index", i_stage_id);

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
  else $error("pzl_stage %0d: dependency changed with slots in the stage", i_stage_id);

  // a stage that does not run changes no container and no state
  a_vliw_runs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tag_r[POS_VLIW].run |-> (kind_r[POS_VLIW] == SLOT_PKT))
  else $error("pzl_stage %0d: vliw runs for a slot that is not a packet", i_stage_id);
  a_salu_out_runs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (|salu_out_valid) |-> tag_r[POS_VLIW].run)
  else $error("pzl_stage %0d: salu output for a slot that does not run", i_stage_id);
  a_salu_pred_runs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|salu_pred) |-> tag_r[POS_VLIW].run)
  else $error("pzl_stage %0d: salu predicate for a slot that does not run", i_stage_id);
  // the output register holds what the laid-over values give; checked from the third clock
  // after reset, because the select registers reset while data registers keep loading
  function automatic logic [31:0] cont_value(phv_data_t data, cont_idx_t cont);
    if (32'(cont) < H_BASE) return 32'(data.b[32'(cont)-B_BASE]);
    if (32'(cont) < W_BASE) return 32'(data.h[32'(cont)-H_BASE]);
    return data.w[32'(cont)-W_BASE];
  endfunction

  function automatic logic [31:0] cont_width_mask(cont_idx_t cont);
    if (32'(cont) < H_BASE) return 32'hff;
    if (32'(cont) < W_BASE) return 32'hffff;
    return '1;
  endfunction

  logic settled;

  assign settled = 32'(history_r) >= 3;

  // case equality, because slot contents carry no reset
  a_taps_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) settled |->
      (tap_kind_r[TAP_MATCH_D1] == kind_r[1]) && (tap_body_r[TAP_MATCH_D1] === body_r[1]) &&
      (tap_kind_r[TAP_MATCH_D3] == kind_r[3]) && (tap_body_r[TAP_MATCH_D3] === body_r[3]) &&
      (tap_kind_r[TAP_ACT_D1] == kind_r[POS_VLIW]) &&
      (tap_body_r[TAP_ACT_D1] === body_r[POS_VLIW]) &&
      (tap_next_d6_r === body_r[POS_ACT].next_table) &&
      (tap_next_d8_r === head_r[POS_OUT_DECODE].next_table))
  else $error("pzl_stage %0d: dependency tap differs from its pipeline register", i_stage_id);

  a_color_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      settled && color_valid |-> (o_next.out.phv.data.b[COLOR_B] == 8'(color)) &&
      o_next.out.phv.valid[C_COLOR])
  else $error("pzl_stage %0d: meter color missing from the output", i_stage_id);
  a_meter_read_here :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tag_r[POS_VLIW].meter |-> tag_r[POS_VLIW].here)
  else $error("pzl_stage %0d: meter access decoded for another stage", i_stage_id);
  a_meter_read_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      settled && tag_r[POS_LAST].meter && tag_r[POS_LAST].read |->
      (o_next.out.phv.data[CTRL_DATA_BITS-1:0] == CTRL_DATA_BITS'(meter_rdata)))
  else $error("pzl_stage %0d: meter read data missing from the output", i_stage_id);
  for (genvar s = 0; s < NUM_SALU; s++) begin : g_salu_out
    a_salu_out :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) settled && $past(
        salu_out_valid[s], 2
    ) && !(s == 0 && $past(
        salu_out_valid[1] && (salu_out_cont[1] == salu_out_cont[0]), 2
    )) && !(color_valid && $past(
        salu_out_cont[s], 2
    ) == C_COLOR) |-> o_next.out.phv.valid[$past(
        salu_out_cont[s], 2
    )] && (cont_value(
        o_next.out.phv.data, $past(salu_out_cont[s], 2)
    ) == ($past(
        salu_out_value[s], 2
    ) & cont_width_mask(
        $past(salu_out_cont[s], 2)
    ))))
    else $error("pzl_stage %0d: salu %0d output missing from the output", i_stage_id, s);
  end
  a_color_runs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) color_valid |-> tag_r[POS_LAST].run)
  else $error("pzl_stage %0d: meter color for a slot that does not run", i_stage_id);
`endif

endmodule
