module pzl_byte_merge #(
    parameter int unsigned IN_SEGS   = 2,
    parameter int unsigned IN_BYTES  = 4,
    parameter int unsigned IN_LEN_W  = 3,
    parameter int unsigned OUT_BYTES = 8,
    parameter int unsigned OUT_LEN_W = 4
) (
    input  logic                                  i_clk,
    input  logic [  IN_SEGS-1:0][ IN_BYTES*8-1:0] i_data,
    input  logic [  IN_SEGS-1:0][   IN_LEN_W-1:0] i_len,
    output logic [IN_SEGS/2-1:0][OUT_BYTES*8-1:0] o_data,
    output logic [IN_SEGS/2-1:0][  OUT_LEN_W-1:0] o_len
);

  localparam int unsigned OUT_SEGS = IN_SEGS / 2;
  localparam int unsigned SHIFT_W = IN_LEN_W + 3;

  logic [OUT_SEGS-1:0][OUT_BYTES*8-1:0] data_nxt;
  logic [OUT_SEGS-1:0][  OUT_LEN_W-1:0] len_nxt;

  // the second segment goes right after the first one's bytes
  for (genvar s = 0; s < OUT_SEGS; s++) begin : g_pair
    logic [OUT_BYTES*8-1:0] first;
    logic [OUT_BYTES*8-1:0] second;
    logic [    SHIFT_W-1:0] shift;

    assign first       = (OUT_BYTES * 8)'(i_data[2*s]);
    assign second      = (OUT_BYTES * 8)'(i_data[2*s+1]);
    assign shift       = {i_len[2*s], 3'b000};
    assign data_nxt[s] = first | (second << shift);
    assign len_nxt[s]  = OUT_LEN_W'(i_len[2*s]) + OUT_LEN_W'(i_len[2*s+1]);
  end

  always_ff @(posedge i_clk) begin
    o_data <= data_nxt;
    o_len  <= len_nxt;
  end

`ifndef SYNTHESIS
  initial begin
    assert (IN_SEGS % 2 == 0)
    else $error("pzl_byte_merge: odd segment count %0d", IN_SEGS);
    assert (OUT_BYTES >= IN_BYTES)
    else $error("pzl_byte_merge: output narrower than input");
  end
`endif

endmodule
