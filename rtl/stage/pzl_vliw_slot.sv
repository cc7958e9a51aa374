module pzl_vliw_slot
  import pzl_cfg_pkg::*;
  import pzl_stage_pkg::*;
#(
    parameter int unsigned WIDTH   = 8,
    parameter int unsigned NUM_SRC = 64
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_run,
    input  logic       [ NUM_SRC-1:0][WIDTH-1:0] i_src,
    input  logic       [   WIDTH-1:0]            i_own,
    input  logic                                 i_own_valid,
    input  vliw_slot_t                           i_instr,
    input  logic       [    AD_W-1:0]            i_ad,
    input  logic       [NUM_PRED-1:0]            i_pred,
    input  logic                                 i_take_prev,
    input  logic                                 i_over,
    input  logic                                 i_over_valid,
    input  logic       [   WIDTH-1:0]            i_prev,
    input  logic                                 i_prev_valid,
    input  logic       [   WIDTH-1:0]            i_over_data,
    output logic       [   WIDTH-1:0]            o_data,
    output logic                                 o_valid
);

  localparam int unsigned SHIFT_W = $clog2(WIDTH);
  localparam int unsigned NUM_FIELDS = AD_W / WIDTH;
  localparam int unsigned FIELD_IDX_W = $clog2(NUM_FIELDS);
  localparam int unsigned A_SEL_W = $bits(i_instr.a_sel);
  localparam int unsigned A_SPAN = 2 ** A_SEL_W;
  localparam int unsigned BIT_IDX_W = 5;

  // predicate
  logic     execute;
  vliw_op_e op_nxt;

  assign execute = i_run & (~i_instr.pred_en | (i_pred[i_instr.pred_idx] ^ i_instr.pred_inv));
  assign op_nxt  = execute ? i_instr.op : VOP_NOP;

  // a operand; selects past the group read the zero padding
  logic [A_SPAN-1:0][WIDTH-1:0] a_choices;
  logic [ WIDTH-1:0]            a_nxt;

  assign a_choices = {{(A_SPAN - NUM_SRC) * WIDTH{1'b0}}, i_src};
  assign a_nxt     = a_choices[i_instr.a_sel];

  // b operand
  logic [NUM_FIELDS-1:0][WIDTH-1:0] ad_fields;
  logic [     WIDTH-1:0]            b_source;

  assign ad_fields = i_ad;

  always_comb begin
    case (i_instr.b_src)
      BSRC_ACTION_DATA: b_source = ad_fields[i_instr.b_field[FIELD_IDX_W-1:0]];
      BSRC_IMM:         b_source = WIDTH'($signed(i_instr.imm));
      BSRC_OWN:         b_source = i_own;
      BSRC_ZERO:        b_source = '0;
    endcase
  end

  // reserved bits are ignored
  logic unused_reserved;

  assign unused_reserved = ^i_instr.reserved;

  // deposit mask, carried in place of b
  logic [BIT_IDX_W-1:0] deposit_low;
  logic [BIT_IDX_W-1:0] deposit_high;
  logic [    WIDTH-1:0] deposit_mask;
  logic [    WIDTH-1:0] b_nxt;

  assign deposit_low  = i_instr.imm[9:5];
  assign deposit_high = i_instr.imm[14:10];

  always_comb begin
    for (int unsigned bit_idx = 0; bit_idx < WIDTH; bit_idx++) begin
      deposit_mask[bit_idx] = (BIT_IDX_W'(bit_idx) >= deposit_low) &&
          (BIT_IDX_W'(bit_idx) <= deposit_high);
    end
  end

  // b is stored inverted for the ops that subtract, so the adder starts at the registers
  logic subtract_nxt;

  assign subtract_nxt = i_instr.op inside {VOP_SUB, VOP_MIN, VOP_MAX};

  always_comb begin
    if (i_instr.op == VOP_DEPOSIT) begin
      b_nxt = deposit_mask;
    end else if (subtract_nxt) begin
      b_nxt = ~b_source;
    end else begin
      b_nxt = b_source;
    end
  end

  // result group; a value laid over the container takes the place of every op
  vliw_group_t group_nxt;
  logic        writes_nxt;
  logic        valid_one_nxt;
  logic        valid_keep_nxt;

  assign writes_nxt = !(op_nxt inside {VOP_NOP, VOP_INVALID});

  always_comb begin
    group_nxt = '0;
    group_nxt.over = i_over;
    group_nxt.sum = !i_over && (op_nxt inside {VOP_ADD, VOP_SUB});
    group_nxt.sadd = !i_over && (op_nxt == VOP_SADD);
    group_nxt.min = !i_over && (op_nxt == VOP_MIN);
    group_nxt.max = !i_over && (op_nxt == VOP_MAX);
    group_nxt.other = !i_over && writes_nxt && !(op_nxt inside {VOP_ADD, VOP_SUB, VOP_SADD,
        VOP_MIN, VOP_MAX});
    group_nxt.base = !i_over && !writes_nxt;
  end

  assign valid_one_nxt  = i_over_valid || writes_nxt;
  assign valid_keep_nxt = !i_over_valid && (op_nxt == VOP_NOP);

  // operand and control registers
  vliw_op_e                  op_r;
  vliw_group_t               group_r;
  logic                      take_prev_r;
  logic                      valid_one_r;
  logic                      valid_keep_r;
  logic        [  WIDTH-1:0] a_r;
  logic        [  WIDTH-1:0] b_r;
  logic                      subtract_r;
  logic        [SHIFT_W-1:0] rot_r;
  logic        [  WIDTH-1:0] own_r;
  logic                      own_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_r         <= VOP_NOP;
      group_r      <= '{base: 1'b1, default: 1'b0};
      take_prev_r  <= 1'b0;
      valid_one_r  <= 1'b0;
      valid_keep_r <= 1'b1;
    end else begin
      op_r         <= op_nxt;
      group_r      <= group_nxt;
      take_prev_r  <= i_take_prev;
      valid_one_r  <= valid_one_nxt;
      valid_keep_r <= valid_keep_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    a_r         <= a_nxt;
    b_r         <= b_nxt;
    subtract_r  <= subtract_nxt;
    rot_r       <= i_instr.imm[SHIFT_W-1:0];
    own_r       <= i_own;
    own_valid_r <= i_own_valid;
  end

  // base: the container as it came, or the previous stage's output under none
  logic [WIDTH-1:0] base;
  logic             base_valid;

  assign base       = take_prev_r ? i_prev : own_r;
  assign base_valid = take_prev_r ? i_prev_valid : own_valid_r;

  // operation and result register, which is the stage's output container
  logic [WIDTH-1:0] alu_data;
  logic [WIDTH-1:0] data_nxt;
  logic             valid_nxt;
  logic [WIDTH-1:0] data_r;
  logic             valid_r;

  pzl_vliw_alu #(
      .WIDTH(WIDTH)
  ) u_alu (
      .i_op      (op_r),
      .i_group   (group_r),
      .i_a       (a_r),
      .i_b       (b_r),
      .i_carry_in(subtract_r),
      .i_rot     (rot_r),
      .i_own     (own_r),
      .i_base    (base),
      .o_data    (alu_data)
  );

  // the laid-over data is zero unless this container takes it
  assign data_nxt  = alu_data | i_over_data;
  assign valid_nxt = valid_one_r | (valid_keep_r & base_valid);

  always_ff @(posedge i_clk) begin
    data_r  <= data_nxt;
    valid_r <= valid_nxt;
  end

  assign o_data  = data_r;
  assign o_valid = valid_r;

`ifndef SYNTHESIS
  a_idle_no_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_run |=> op_r == VOP_NOP);

  a_group_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(group_r))
  else $error("pzl_vliw_slot: result group not one-hot");

  a_over_data_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !group_r.over |-> (i_over_data == '0))
  else $error("pzl_vliw_slot: laid-over data on a container that does not take it");

  // case equality, because the data registers are not reset and may hold x
  a_nop_keeps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (op_r == VOP_NOP) && !group_r.over |=> o_data === $past(
      base
  ) && o_valid === $past(
      base_valid
  ));

  a_invalid_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (op_r == VOP_INVALID) && !group_r.over |=> o_data === $past(
      base
  ) && !o_valid);

  a_write_sets_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(op_r inside {VOP_NOP, VOP_INVALID}) |=> o_valid);

  a_over_takes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) group_r.over |=> o_data === $past(
      i_over_data
  ))
  else $error("pzl_vliw_slot: laid-over value lost");
`endif

endmodule
