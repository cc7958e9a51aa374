module pzl_cover_exact #(
    parameter int unsigned CANDIDATES = 8
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_look,
    input logic                  i_way_write,
    input logic                  i_way_clear,
    input logic [CANDIDATES-1:0] i_matches,
    input logic                  i_stash_hit
);

  c_exact_lookup_beside_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_look && (i_way_write || i_way_clear));

  c_exact_key_in_two_places :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !$onehot0(i_matches));

  c_exact_stash_hit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_stash_hit);

endmodule
