module pzl_vliw_alu
  import pzl_cfg_pkg::*;
#(
    parameter int unsigned WIDTH = 8
) (
    input  vliw_op_e                     i_op,
    input  logic     [        WIDTH-1:0] i_a,
    input  logic     [        WIDTH-1:0] i_b,
    input  logic                         i_carry_in,
    input  logic     [$clog2(WIDTH)-1:0] i_rot,
    input  logic     [        WIDTH-1:0] i_own,
    input  logic                         i_own_valid,
    output logic     [        WIDTH-1:0] o_data,
    output logic                         o_valid
);

  localparam int unsigned SHIFT_W = $clog2(WIDTH);

  // shared adder; b arrives inverted for sub, min and max
  logic [WIDTH-1:0] b_plain;
  logic [  WIDTH:0] sum;
  logic             carry;
  logic             a_below_b;

  assign b_plain   = i_carry_in ? ~i_b : i_b;
  assign sum       = {1'b0, i_a} + {1'b0, i_b} + {{WIDTH{1'b0}}, i_carry_in};
  assign carry     = sum[WIDTH];
  assign a_below_b = ~carry;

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

  // result select
  always_comb begin
    o_data  = i_own;
    o_valid = 1'b1;
    case (i_op)
      VOP_NOP:     o_valid = i_own_valid;
      VOP_SET:     o_data = i_b;
      VOP_COPY:    o_data = i_a;
      VOP_ADD:     o_data = sum[WIDTH-1:0];
      VOP_SUB:     o_data = sum[WIDTH-1:0];
      VOP_SADD:    o_data = carry ? '1 : sum[WIDTH-1:0];
      VOP_MIN:     o_data = a_below_b ? i_a : b_plain;
      VOP_MAX:     o_data = a_below_b ? b_plain : i_a;
      VOP_AND:     o_data = i_a & i_b;
      VOP_OR:      o_data = i_a | i_b;
      VOP_XOR:     o_data = i_a ^ i_b;
      VOP_NOT:     o_data = ~i_a;
      VOP_SHL:     o_data = shifted_left;
      VOP_SHR:     o_data = shifted_right;
      VOP_DEPOSIT: o_data = deposit;
      VOP_INVALID: o_valid = 1'b0;
    endcase
  end

endmodule
