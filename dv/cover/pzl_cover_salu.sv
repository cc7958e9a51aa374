module pzl_cover_salu
  import pzl_cfg_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_pkt,
    input logic [RES_IDX_W-1:0] i_index,
    input logic                 i_ctrl_write,
    input logic                 i_ctrl_read,
    input logic                 i_ctrl_clear,
    input logic                 i_row_in_flight
);

  c_salu_same_index_d1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_pkt && $past(
      i_pkt
  ) && (i_index == $past(
      i_index
  )));

  c_salu_same_index_d2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_pkt && $past(
      i_pkt, 2
  ) && (i_index == $past(
      i_index, 2
  )) && !($past(
      i_pkt
  ) && (i_index == $past(
      i_index
  ))));

  c_salu_same_index_d3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_pkt && $past(
      i_pkt, 3
  ) && (i_index == $past(
      i_index, 3
  )) && !($past(
      i_pkt
  ) && (i_index == $past(
      i_index
  ))) && !($past(
      i_pkt, 2
  ) && (i_index == $past(
      i_index, 2
  ))));

  c_salu_alternating_pair :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_pkt && $past(
      i_pkt
  ) && $past(
      i_pkt, 2
  ) && $past(
      i_pkt, 3
  ) && (i_index == $past(
      i_index, 2
  )) && ($past(
      i_index
  ) == $past(
      i_index, 3
  )) && (i_index != $past(
      i_index
  )));

  c_salu_ctrl_write_in_flight :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ctrl_write && i_row_in_flight);

  c_salu_ctrl_clear_in_flight :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ctrl_read && i_ctrl_clear && i_row_in_flight);

endmodule
