module pzl_stage_decode
  import pzl_pkg::*;
  import pzl_cfg_pkg::*;
  import pzl_stage_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic        [STAGE_IDX_W-1:0] i_stage_id,
    input  dependency_e                   i_dep,
    // only the entry taps and the entry fields of the bank are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  stage_bus_t                    i_prev,
    input  stage_cfg_t                    i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          i_active,
    output logic                          o_flip,
    output slot_t                         o_slot,
    output tag_t                          o_tag
);

  // entry taps
  slot_t in_slot;
  slot_t slot_m0;
  tag_t  tag_m0;

  always_comb begin
    unique case (i_dep)
      DEP_ACTION: in_slot = i_prev.match_d3;
      DEP_NONE:   in_slot = i_prev.match_d1;
      default:    in_slot = i_prev.out;
    endcase
  end

  // this stage's bit of the flip mask and of the bank vector
  logic [NUM_STAGES-1:0] stage_bit;

  assign stage_bit = NUM_STAGES'(1) << i_stage_id;
  assign o_flip = (in_slot.kind == SLOT_FLIP) && |(in_slot.ctrl.flip_mask & stage_bit);

  // entry decode
  logic ctrl_here;
  logic ctrl_op_access;

  assign ctrl_here = (in_slot.kind == SLOT_CTRL) && (in_slot.ctrl.stage == i_stage_id);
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
    tag_m0.bank = i_active;
    // under match the next table is known on entry; otherwise every enabled packet looks up
    tag_m0.may_run   = tag_m0.pkt && i_cfg.enable &&
        ((i_dep != DEP_MATCH) || (in_slot.next_table == 4'(i_stage_id)));
    tag_m0.lookup    = tag_m0.may_run &&
        ((i_cfg.kind == MATCH_EXACT) || (i_cfg.kind == MATCH_EXACT_TERNARY));
    tag_m0.tern_look = tag_m0.may_run &&
        ((i_cfg.kind == MATCH_TERNARY) || (i_cfg.kind == MATCH_EXACT_TERNARY));
    // kinds 5 to 7 start no lookup and take the miss result, as a keyless table
    tag_m0.select = tag_m0.may_run && (i_cfg.kind == MATCH_SELECT);
    tag_m0.chained = 32'(i_cfg.tern_len) > TERN_HALF_BYTES;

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
      slot_m0.bank = (in_slot.bank & ~stage_bit) | ({NUM_STAGES{i_active}} & stage_bit);
    end
    if (tag_m0.way || tag_m0.stash || tag_m0.ad || tag_m0.instr || tag_m0.init_ad ||
        tag_m0.tern || (|tag_m0.salu) || tag_m0.counter || tag_m0.meter) begin
      slot_m0.ctrl.claimed = 1'b1;
    end
  end

  assign o_slot = slot_m0;
  assign o_tag  = tag_m0;

`ifndef SYNTHESIS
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
  else $error("pzl_stage %0d: slot decoded to two accesses", i_stage_id);

  a_stage_id_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(i_stage_id) < NUM_STAGES)
  else $error("pzl_stage %0d: stage index past the last stage", i_stage_id);
  a_stage_id_static :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $stable(i_stage_id))
  else $error("pzl_stage %0d: stage index changed out of reset", i_stage_id);
`endif

endmodule
