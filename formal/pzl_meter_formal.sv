module pzl_meter_formal
  import pzl_pkg::*;
  import pzl_phv_pkg::*;
  import pzl_cfg_pkg::*;
#(
    parameter int unsigned ROWS  = 2,
    parameter int unsigned IDX_W = $clog2(ROWS)
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_pkt,
    input logic [      IDX_W-1:0] i_index,
    input logic [       TS_W-1:0] i_now,
    input logic [  PKT_LEN_W-1:0] i_bytes,
    input logic [            1:0] i_pre_color,
    input logic                   i_ctrl_write,
    input logic                   i_ctrl_read,
    input logic                   i_ctrl_clear,
    input logic [      IDX_W-1:0] i_ctrl_row,
    input logic [METER_ROW_W-1:0] i_ctrl_wdata
);

  logic                   o_color_valid;
  logic [            1:0] o_color;
  logic [METER_ROW_W-1:0] o_ctrl_rdata;
  logic [            1:0] o_color_p8;
  logic [METER_ROW_W-1:0] o_ctrl_rdata_p8;

  pzl_meter #(.ROWS(ROWS)) u_dut (.*);

  // reset in the first clock
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  // one request per clock, a clear only with a read
  always_comb begin
    if (first_r) assume (!i_rst_n);
    assume (32'(i_pkt) + 32'(i_ctrl_write) + 32'(i_ctrl_read) <= 1);
    if (i_ctrl_clear) assume (i_ctrl_read);
  end

endmodule
