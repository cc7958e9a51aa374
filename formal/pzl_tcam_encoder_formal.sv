module pzl_tcam_encoder_formal (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic [255:0] i_match
);

  logic       o_hit;
  logic [7:0] o_index;

  pzl_tcam_encoder #(
      .ENTRIES(256),
      .GROUP  (16)
  ) u_dut (
      .*
  );

  // reset in the first clock
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_comb begin
    if (first_r) assume (!i_rst_n);
  end

endmodule
