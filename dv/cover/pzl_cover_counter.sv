module pzl_cover_counter
  import pzl_cfg_pkg::*;
(
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_pkt,
    input logic [COUNTER_IDX_W-1:0] i_index,
    input logic                     i_ctrl_read,
    input logic                     i_ctrl_clear,
    input logic [COUNTER_IDX_W-1:0] i_ctrl_row
);

  c_counter_same_pair_d1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_pkt && $past(
      i_pkt
  ) && (i_index == $past(
      i_index
  )));

  c_counter_clear_after_update :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ctrl_read && i_ctrl_clear && $past(
      i_pkt
  ) && (i_ctrl_row == $past(
      i_index
  )));

endmodule
