module pzl_tcam_bank
  import pzl_cfg_pkg::*;
#(
    parameter int unsigned ROWS  = TERN_PAIRS,
    parameter int unsigned PARTS = 4,
    parameter int unsigned ROW_W = $clog2(ROWS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // compare
    input  logic [TERN_W-1:0]            i_key,
    output logic [  ROWS-1:0][PARTS-1:0] o_match,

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

  localparam int unsigned PART_W = TERN_W / PARTS;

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
  //
  // Each row gives one match bit per part of the key, and the parts are
  // combined a clock later, because the full 160-bit reduction with the chained
  // key select ahead of it left no margin in the compare clock.
  always_comb begin
    for (int r = 0; r < ROWS; r++) begin
      logic [TERN_W-1:0] miss;
      miss = (i_key ^ value_r[r]) & mask_r[r];
      for (int p = 0; p < PARTS; p++) begin
        o_match[r][p] = (miss[p*PART_W+:PART_W] == '0);
      end
      o_match[r][0] = o_match[r][0] && valid_r[r];
    end
  end

  // read
  assign o_read_value = value_r[i_read_row];
  assign o_read_mask  = mask_r[i_read_row];
  assign o_read_valid = valid_r[i_read_row];

`ifndef SYNTHESIS
  a_parts_even :
  assert property (@(posedge i_clk) (PART_W * PARTS) == TERN_W)
  else $error("pzl_tcam_bank: %0d parts do not divide the key", PARTS);
  a_write_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write |-> (32'(i_write_row) < ROWS))
  else $error("pzl_tcam_bank: write row %0d out of range", i_write_row);
  a_write_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_write))
  else $error("pzl_tcam_bank: write enable unknown");
`endif

endmodule
