module pzl_cont_read
  import pzl_phv_pkg::*;
(
    input  phv_t             i_phv,
    input  cont_idx_t        i_sel,
    output logic      [31:0] o_value,
    output logic             o_valid
);

  localparam int unsigned NUM_SEL = 1 << CONT_IDX_W;

  // valid bit as an indexed read, because the and-or form was built as a chain of 224 gates
  logic [NUM_SEL-1:0] valid_ext;

  assign valid_ext = NUM_SEL'(i_phv.valid);
  assign o_valid   = valid_ext[i_sel];

  // and-or select; selects past the last container read zero and not valid
  always_comb begin
    o_value = '0;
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
  end

endmodule
