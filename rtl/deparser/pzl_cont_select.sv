module pzl_cont_select
  import pzl_phv_pkg::*;
#(
    parameter int unsigned LEAF_BYTES = 4,
    parameter int unsigned WIDTH_W    = 3
) (
    input  phv_data_t                       i_data,
    input  cont_idx_t                       i_cont,
    output logic      [LEAF_BYTES-1:0][7:0] o_bytes,
    output logic      [   WIDTH_W-1:0]      o_width
);

  logic [ 7:0] b_value;
  logic [15:0] h_value;
  logic [31:0] w_value;

  // one group mux each
  always_comb begin
    b_value = '0;
    h_value = '0;
    w_value = '0;
    for (int i = 0; i < NUM_B; i++) begin
      if (i_cont == cont_idx_t'(B_BASE + i)) begin
        b_value |= i_data.b[i];
      end
    end
    for (int i = 0; i < NUM_H; i++) begin
      if (i_cont == cont_idx_t'(H_BASE + i)) begin
        h_value |= i_data.h[i];
      end
    end
    for (int i = 0; i < NUM_W; i++) begin
      if (i_cont == cont_idx_t'(W_BASE + i)) begin
        w_value |= i_data.w[i];
      end
    end
  end

  // most significant byte first
  always_comb begin
    o_bytes = '0;
    o_width = '0;
    if (i_cont < cont_idx_t'(H_BASE)) begin
      o_width    = WIDTH_W'(1);
      o_bytes[0] = b_value;
    end else if (i_cont < cont_idx_t'(W_BASE)) begin
      o_width    = WIDTH_W'(2);
      o_bytes[0] = h_value[15:8];
      o_bytes[1] = h_value[7:0];
    end else if (32'(i_cont) < NUM_CONT) begin
      o_width    = WIDTH_W'(4);
      o_bytes[0] = w_value[31:24];
      o_bytes[1] = w_value[23:16];
      o_bytes[2] = w_value[15:8];
      o_bytes[3] = w_value[7:0];
    end
  end

endmodule
