module pzl_tcam_encoder_sva #(
    parameter int unsigned ENTRIES = 256,
    parameter int unsigned IDX_W   = $clog2(ENTRIES)
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic [ENTRIES-1:0] i_match,
    input logic               o_hit,
    input logic [  IDX_W-1:0] o_index
);

  // The match vector of the clock before, which the result belongs to. The
  // checks start in the second clock after reset, because the vector of the
  // first clock can still come from match registers loaded in the reset clock.
  logic [ENTRIES-1:0] match_r;
  logic [        1:0] primed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      primed_r <= '0;
    end else begin
      primed_r <= {primed_r[0], 1'b1};
    end
    match_r <= i_match;
  end

  a_enc_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !primed_r[1] || o_hit == (|match_r))
  else $error("pzl_tcam_encoder_sva: hit differs from the match vector");

  a_enc_lowest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !primed_r[1] || !o_hit || (match_r[o_index] &&
      ((match_r & ((ENTRIES'(1) << o_index) - 1'b1)) == '0)))
  else $error("pzl_tcam_encoder_sva: index %0d is not the lowest match", o_index);

endmodule

bind pzl_tcam_encoder pzl_tcam_encoder_sva #(.ENTRIES(ENTRIES)) u_sva (.*);
