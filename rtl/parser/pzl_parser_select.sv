module pzl_parser_select #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned COUNT = 256
) (
    input  logic [COUNT-1:0]            i_onehot,
    input  logic [COUNT-1:0][WIDTH-1:0] i_rows,
    output logic [WIDTH-1:0]            o_row
);

  localparam int unsigned LEVELS = $clog2(COUNT);
  localparam int unsigned LEAVES = 1 << LEVELS;

  // masked rows, then a balanced OR tree
  logic [2*LEAVES-2:0][WIDTH-1:0] node;

  for (genvar i = 0; i < LEAVES; i++) begin : g_leaf
    if (i < COUNT) begin : g_row
      assign node[LEAVES-1+i] = {WIDTH{i_onehot[i]}} & i_rows[i];
    end else begin : g_pad
      assign node[LEAVES-1+i] = '0;
    end
  end

  for (genvar n = 0; n < LEAVES - 1; n++) begin : g_node
    assign node[n] = node[2*n+1] | node[2*n+2];
  end

  assign o_row = node[0];

endmodule
