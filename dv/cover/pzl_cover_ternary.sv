module pzl_cover_ternary (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_look,
    input logic i_chained,
    input logic i_half_match,
    input logic i_multi_match,
    input logic i_ctrl_write
);

  c_ternary_chained_half_match :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_look && i_chained && i_half_match);

  c_ternary_several_matches :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_look && i_multi_match);

  c_ternary_write_beside_lookup :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_look && i_ctrl_write);

endmodule
