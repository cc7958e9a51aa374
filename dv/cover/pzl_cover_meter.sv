module pzl_cover_meter
  import pzl_cfg_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_pkt,
    input logic [METER_IDX_W-1:0] i_index,
    input logic                   i_color_valid,
    input logic [            1:0] i_color
);

  c_meter_same_index_d1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_pkt && $past(
      i_pkt
  ) && (i_index == $past(
      i_index
  )));

  c_meter_green :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_color_valid && (i_color == COLOR_GREEN));

  c_meter_yellow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_color_valid && (i_color == COLOR_YELLOW));

  c_meter_red :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_color_valid && (i_color == COLOR_RED));

endmodule
