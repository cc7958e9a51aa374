module pzl_salu_cell
  import pzl_cfg_pkg::*;
#(
    parameter int unsigned CELL_W = 64
) (
    input  logic        [CELL_W-1:0] i_cell,
    input  logic        [CELL_W-1:0] i_x,
    input  logic        [CELL_W-1:0] i_mask,
    input  cell_width_e              i_width,
    input  salu_upd_e                i_op,
    input  logic                     i_cond,
    output logic        [CELL_W-1:0] o_value
);

  // cell and operand are zero above the cell width, so the carry of a
  // narrow cell is the sum bit just above it and the borrow is the top bit
  logic [CELL_W:0] sum;
  logic [CELL_W:0] diff;
  logic [CELL_W-1:0] rdiff;
  logic carry;
  logic borrow;

  assign sum    = {1'b0, i_cell} + {1'b0, i_x};
  assign diff   = {1'b0, i_cell} - {1'b0, i_x};
  assign rdiff  = i_x - i_cell;
  assign borrow = diff[CELL_W];

  always_comb begin
    case (i_width)
      CELL_8:  carry = sum[8];
      CELL_16: carry = sum[16];
      CELL_32: carry = sum[32];
      default: carry = sum[CELL_W];
    endcase
  end

  // candidates in parallel, then the op and the condition select
  logic [CELL_W-1:0] result;

  always_comb begin
    case (i_op)
      SUPD_SET:  result = i_x;
      SUPD_ADD:  result = sum[CELL_W-1:0] & i_mask;
      SUPD_SUB:  result = diff[CELL_W-1:0] & i_mask;
      SUPD_SADD: result = carry ? i_mask : sum[CELL_W-1:0] & i_mask;
      SUPD_SSUB: result = borrow ? '0 : diff[CELL_W-1:0] & i_mask;
      SUPD_RSUB: result = rdiff & i_mask;
      default:   result = i_cell;
    endcase
  end

  assign o_value = i_cond ? result : i_cell;

endmodule
