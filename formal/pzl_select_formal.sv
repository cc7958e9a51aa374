module pzl_select_formal
  import pzl_cfg_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_look,
    input logic [            31:0] i_crc0,
    input logic [            31:0] i_crc1,
    input logic                    i_crc_sel,
    input logic [SEL_WINDOW_W-1:0] i_window,
    input logic [            31:0] i_desc,
    input logic                    i_desc_valid,
    input logic [ EXACT_RAM_W-1:0] i_row0,
    input logic [ EXACT_RAM_W-1:0] i_row1,
    input logic [   LIVE_BITS-1:0] i_live
);

  logic        [EXACT_ROW_W-1:0] o_row;
  logic                          o_hit;
  sel_choice_e                   o_choice;
  logic        [ACTION_ID_W-1:0] o_action;
  logic        [  AD_ADDR_W-1:0] o_ad_addr;
  logic        [  RES_IDX_W-1:0] o_res_idx;

  pzl_select u_dut (.*);

  // reset in the first clock; every other input is free in every clock
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_comb begin
    if (first_r) assume (!i_rst_n);
  end

endmodule
