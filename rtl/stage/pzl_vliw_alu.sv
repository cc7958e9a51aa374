module pzl_vliw_alu
  import pzl_cfg_pkg::*;
  import pzl_stage_pkg::*;
#(
    parameter int unsigned WIDTH = 8
) (
    input  vliw_op_e                        i_op,
    // the slot itself takes the laid-over value
    /* verilator lint_off UNUSEDSIGNAL */
    input  vliw_group_t                     i_group,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [        WIDTH-1:0] i_a,
    input  logic        [        WIDTH-1:0] i_b,
    input  logic                            i_carry_in,
    input  logic        [$clog2(WIDTH)-1:0] i_rot,
    input  logic        [        WIDTH-1:0] i_own,
    input  logic        [        WIDTH-1:0] i_base,
    output logic        [        WIDTH-1:0] o_data
);

  localparam int unsigned SHIFT_W = $clog2(WIDTH);

  // shared adder; b arrives inverted for sub, min and max
  logic [WIDTH:0] sum;
  logic           carry;

  assign sum   = {1'b0, i_a} + {1'b0, i_b} + {{WIDTH{1'b0}}, i_carry_in};
  assign carry = sum[WIDTH];

  // shifts and rotate
  logic             shift_over;
  logic [WIDTH-1:0] shifted_left;
  logic [WIDTH-1:0] shifted_right;
  logic [WIDTH-1:0] rotated;
  logic [WIDTH-1:0] deposit;

  assign shift_over    = |i_b[WIDTH-1:SHIFT_W];
  assign shifted_left  = shift_over ? '0 : i_a << i_b[SHIFT_W-1:0];
  assign shifted_right = shift_over ? '0 : i_a >> i_b[SHIFT_W-1:0];
  assign rotated       = (i_a << i_rot) | ((i_a >> 1) >> ~i_rot);

  // the operand stage leaves the deposit mask in b
  assign deposit       = (rotated & i_b) | (i_own & ~i_b);

  // results that do not wait for the carry
  logic [WIDTH-1:0] other;

  always_comb begin
    other = '0;
    case (i_op)
      VOP_SET:     other = i_b;
      VOP_COPY:    other = i_a;
      VOP_AND:     other = i_a & i_b;
      VOP_OR:      other = i_a | i_b;
      VOP_XOR:     other = i_a ^ i_b;
      VOP_NOT:     other = ~i_a;
      VOP_SHL:     other = shifted_left;
      VOP_SHR:     other = shifted_right;
      VOP_DEPOSIT: other = deposit;
      default:     ;
    endcase
  end

  // The group selects are one-hot registers, so the sum and the carry pass a single and-or
  // level. Min and max pick a or the plain b by the carry of a - b.
  logic pick_a;
  logic pick_b;

  assign pick_a = (i_group.min & ~carry) | (i_group.max & carry);
  assign pick_b = (i_group.min & carry) | (i_group.max & ~carry);

  assign o_data = ({WIDTH{i_group.sum}} & sum[WIDTH-1:0]) |
      ({WIDTH{i_group.sadd}} & (sum[WIDTH-1:0] | {WIDTH{carry}})) |
      ({WIDTH{pick_a}} & i_a) | ({WIDTH{pick_b}} & ~i_b) |
      ({WIDTH{i_group.other}} & other) | ({WIDTH{i_group.base}} & i_base);

endmodule
