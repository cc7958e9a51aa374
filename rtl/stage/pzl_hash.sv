module pzl_hash #(
    parameter logic [31:0] POLY = 32'h04C1_1DB7,
    parameter int unsigned IN_W = 128,
    parameter int unsigned OUT_W = 32
) (
    input  logic [ IN_W-1:0] i_data,
    output logic [OUT_W-1:0] o_crc
);

  localparam int unsigned CRC_W = 32;

  typedef logic [CRC_W-1:0][IN_W-1:0] matrix_t;

  // column i is the serial crc of input bit i alone, fed msb first
  function automatic matrix_t build_matrix();
    matrix_t matrix;
    logic [CRC_W-1:0] crc;
    logic feedback;
    matrix = '0;
    for (int i = 0; i < IN_W; i++) begin
      crc = '0;
      for (int k = IN_W - 1; k >= 0; k--) begin
        feedback = crc[CRC_W-1] ^ (k == i);
        crc = {crc[CRC_W-2:0], 1'b0} ^ (feedback ? POLY : '0);
      end
      for (int b = 0; b < CRC_W; b++) begin
        matrix[b][i] = crc[b];
      end
    end
    return matrix;
  endfunction

  // only the low OUT_W bits of the crc are kept
  localparam matrix_t MATRIX = build_matrix();

  always_comb begin
    for (int b = 0; b < OUT_W; b++) begin
      o_crc[b] = ^(i_data & MATRIX[b]);
    end
  end

endmodule
