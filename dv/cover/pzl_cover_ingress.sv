module pzl_cover_ingress
  import pzl_pkg::*;
(
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                i_hdr_valid,
    input logic                i_hdr_ready,
    input logic [CREDIT_W-1:0] i_credits,
    input logic                i_ctrl_req_valid
);

  c_ingress_back_to_back_64 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (i_hdr_valid && i_hdr_ready) [* 64]);

  c_ingress_no_credit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hdr_valid && !i_hdr_ready && (i_credits == '0));

  c_ingress_header_and_command :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_hdr_valid && i_ctrl_req_valid);

endmodule
