module pzl_cover_digest (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_drop,
    input logic i_tvalid,
    input logic i_tready
);

  c_digest_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_drop);

  c_digest_stream_stall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_tvalid && !i_tready);

endmodule
