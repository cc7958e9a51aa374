module pzl_fifo_formal #(
    parameter int unsigned WIDTH = 2,
    parameter int unsigned DEPTH = 4
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_push,
    input logic [WIDTH-1:0] i_data,
    input logic             i_pop
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic               o_full;
  logic               o_valid;
  logic [  WIDTH-1:0] o_data;
  logic [COUNT_W-1:0] o_count;

  pzl_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .*
  );

  // reset in the first clock
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_comb begin
    if (first_r) assume (!i_rst_n);
  end

  // the digest unit pushes only with room and pops only a valid head
  always_comb begin
    assume (!(i_push && o_full));
    assume (!(i_pop && !o_valid));
  end

endmodule
