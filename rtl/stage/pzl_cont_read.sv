module pzl_cont_read
  import pzl_phv_pkg::*;
(
    input  phv_t             i_phv,
    input  cont_idx_t        i_sel,
    output logic      [31:0] o_value,
    output logic             o_valid
);

  // and-or select; selects past the last container read zero and not valid
  always_comb begin
    o_value = '0;
    o_valid = 1'b0;
    for (int i = 0; i < NUM_B; i++) begin
      if (i_sel == cont_idx_t'(B_BASE + i)) begin
        o_value |= 32'(i_phv.data.b[i]);
      end
    end
    for (int i = 0; i < NUM_H; i++) begin
      if (i_sel == cont_idx_t'(H_BASE + i)) begin
        o_value |= 32'(i_phv.data.h[i]);
      end
    end
    for (int i = 0; i < NUM_W; i++) begin
      if (i_sel == cont_idx_t'(W_BASE + i)) begin
        o_value |= i_phv.data.w[i];
      end
    end
    for (int c = 0; c < NUM_CONT; c++) begin
      if (i_sel == cont_idx_t'(c)) begin
        o_valid |= i_phv.valid[c];
      end
    end
  end

endmodule
