module pzl_cover_parser
  import pzl_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_done,
    input logic [7:0] i_err,
    input logic       i_reentry
);

  c_parser_short :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_done && (i_err == PERR_SHORT));

  c_parser_depth :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_done && (i_err == PERR_DEPTH));

  c_parser_tcam_miss :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_done && (i_err == PERR_TCAM_MISS));

  c_parser_second_pass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_reentry);

endmodule
