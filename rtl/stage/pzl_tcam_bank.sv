module pzl_tcam_bank
  import pzl_cfg_pkg::*;
#(
    parameter int unsigned ROWS  = TERN_PAIRS,
    parameter int unsigned ROW_W = $clog2(ROWS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // compare
    input  logic [TERN_W-1:0] i_key,
    output logic [  ROWS-1:0] o_match,

    // write
    input logic              i_write,
    input logic [ ROW_W-1:0] i_write_row,
    input logic [TERN_W-1:0] i_write_value,
    input logic [TERN_W-1:0] i_write_mask,
    input logic              i_write_valid,

    // read
    input  logic [ ROW_W-1:0] i_read_row,
    output logic [TERN_W-1:0] o_read_value,
    output logic [TERN_W-1:0] o_read_mask,
    output logic              o_read_valid
);

  logic [TERN_W-1:0] value_r [ROWS];
  logic [TERN_W-1:0] mask_r  [ROWS];
  logic [  ROWS-1:0] valid_r;

  // entries
  always_ff @(posedge i_clk) begin
    for (int r = 0; r < ROWS; r++) begin
      if (i_write && (32'(i_write_row) == r)) begin
        value_r[r] <= i_write_value;
        mask_r[r]  <= i_write_mask;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (i_write) begin
      valid_r[i_write_row] <= i_write_valid;
    end
  end

  // compare, a mask bit of 0 is a don't-care
  always_comb begin
    for (int r = 0; r < ROWS; r++) begin
      o_match[r] = valid_r[r] && (((i_key ^ value_r[r]) & mask_r[r]) == '0);
    end
  end

  // read
  assign o_read_value = value_r[i_read_row];
  assign o_read_mask  = mask_r[i_read_row];
  assign o_read_valid = valid_r[i_read_row];

`ifndef SYNTHESIS
  a_write_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write |-> (32'(i_write_row) < ROWS))
  else $error("pzl_tcam_bank: write row %0d out of range", i_write_row);
  a_write_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_write))
  else $error("pzl_tcam_bank: write enable unknown");
`endif

endmodule
