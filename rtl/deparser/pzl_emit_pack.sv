module pzl_emit_pack
  import pzl_pkg::*;
  import pzl_cfg_pkg::*;
#(
    parameter int unsigned LEAF_BYTES = 4,
    parameter int unsigned LEAF_LEN_W = 3
) (
    input  logic                                      i_clk,
    input  logic [EMIT_ENTRIES-1:0][LEAF_BYTES*8-1:0] i_leaf_data,
    input  logic [EMIT_ENTRIES-1:0][  LEAF_LEN_W-1:0] i_leaf_len,
    output logic [    HDR_BITS-1:0]                   o_hdr,
    output logic [   HDR_LEN_W-1:0]                   o_len,
    output logic                                      o_truncated
);

  // segment sizes per merge level, the last one cut to the header size
  localparam int unsigned L0_SEGS = EMIT_ENTRIES / 2;
  localparam int unsigned L1_SEGS = EMIT_ENTRIES / 4;
  localparam int unsigned L2_SEGS = EMIT_ENTRIES / 8;
  localparam int unsigned L3_SEGS = EMIT_ENTRIES / 16;
  localparam int unsigned L4_SEGS = EMIT_ENTRIES / 32;
  localparam int unsigned L5_SEGS = EMIT_ENTRIES / 64;
  localparam int unsigned L0_BYTES = LEAF_BYTES * 2;
  localparam int unsigned L1_BYTES = LEAF_BYTES * 4;
  localparam int unsigned L2_BYTES = LEAF_BYTES * 8;
  localparam int unsigned L3_BYTES = LEAF_BYTES * 16;
  localparam int unsigned L4_BYTES = LEAF_BYTES * 32;
  localparam int unsigned L5_BYTES = LEAF_BYTES * 64;
  localparam int unsigned L0_LEN_W = LEAF_LEN_W + 1;
  localparam int unsigned L1_LEN_W = LEAF_LEN_W + 2;
  localparam int unsigned L2_LEN_W = LEAF_LEN_W + 3;
  localparam int unsigned L3_LEN_W = LEAF_LEN_W + 4;
  localparam int unsigned L4_LEN_W = LEAF_LEN_W + 5;
  localparam int unsigned L5_LEN_W = LEAF_LEN_W + 6;
  localparam int unsigned TOTAL_LEN_W = LEAF_LEN_W + 7;

  logic [L0_SEGS-1:0][L0_BYTES*8-1:0] level0_data;
  logic [L0_SEGS-1:0][  L0_LEN_W-1:0] level0_len;
  logic [L1_SEGS-1:0][L1_BYTES*8-1:0] level1_data;
  logic [L1_SEGS-1:0][  L1_LEN_W-1:0] level1_len;
  logic [L2_SEGS-1:0][L2_BYTES*8-1:0] level2_data;
  logic [L2_SEGS-1:0][  L2_LEN_W-1:0] level2_len;
  logic [L3_SEGS-1:0][L3_BYTES*8-1:0] level3_data;
  logic [L3_SEGS-1:0][  L3_LEN_W-1:0] level3_len;
  logic [L4_SEGS-1:0][L4_BYTES*8-1:0] level4_data;
  logic [L4_SEGS-1:0][  L4_LEN_W-1:0] level4_len;
  logic [L5_SEGS-1:0][L5_BYTES*8-1:0] level5_data;
  logic [L5_SEGS-1:0][  L5_LEN_W-1:0] level5_len;

  pzl_byte_merge #(
      .IN_SEGS  (EMIT_ENTRIES),
      .IN_BYTES (LEAF_BYTES),
      .IN_LEN_W (LEAF_LEN_W),
      .OUT_BYTES(L0_BYTES),
      .OUT_LEN_W(L0_LEN_W)
  ) u_level0 (
      .i_clk (i_clk),
      .i_data(i_leaf_data),
      .i_len (i_leaf_len),
      .o_data(level0_data),
      .o_len (level0_len)
  );

  pzl_byte_merge #(
      .IN_SEGS  (L0_SEGS),
      .IN_BYTES (L0_BYTES),
      .IN_LEN_W (L0_LEN_W),
      .OUT_BYTES(L1_BYTES),
      .OUT_LEN_W(L1_LEN_W)
  ) u_level1 (
      .i_clk (i_clk),
      .i_data(level0_data),
      .i_len (level0_len),
      .o_data(level1_data),
      .o_len (level1_len)
  );

  pzl_byte_merge #(
      .IN_SEGS  (L1_SEGS),
      .IN_BYTES (L1_BYTES),
      .IN_LEN_W (L1_LEN_W),
      .OUT_BYTES(L2_BYTES),
      .OUT_LEN_W(L2_LEN_W)
  ) u_level2 (
      .i_clk (i_clk),
      .i_data(level1_data),
      .i_len (level1_len),
      .o_data(level2_data),
      .o_len (level2_len)
  );

  pzl_byte_merge #(
      .IN_SEGS  (L2_SEGS),
      .IN_BYTES (L2_BYTES),
      .IN_LEN_W (L2_LEN_W),
      .OUT_BYTES(L3_BYTES),
      .OUT_LEN_W(L3_LEN_W)
  ) u_level3 (
      .i_clk (i_clk),
      .i_data(level2_data),
      .i_len (level2_len),
      .o_data(level3_data),
      .o_len (level3_len)
  );

  pzl_byte_merge #(
      .IN_SEGS  (L3_SEGS),
      .IN_BYTES (L3_BYTES),
      .IN_LEN_W (L3_LEN_W),
      .OUT_BYTES(L4_BYTES),
      .OUT_LEN_W(L4_LEN_W)
  ) u_level4 (
      .i_clk (i_clk),
      .i_data(level3_data),
      .i_len (level3_len),
      .o_data(level4_data),
      .o_len (level4_len)
  );

  pzl_byte_merge #(
      .IN_SEGS  (L4_SEGS),
      .IN_BYTES (L4_BYTES),
      .IN_LEN_W (L4_LEN_W),
      .OUT_BYTES(L5_BYTES),
      .OUT_LEN_W(L5_LEN_W)
  ) u_level5 (
      .i_clk (i_clk),
      .i_data(level4_data),
      .i_len (level4_len),
      .o_data(level5_data),
      .o_len (level5_len)
  );

  // last level, cut at the header size
  logic [TOTAL_LEN_W-1:0] total_len;
  logic [   HDR_BITS-1:0] hdr_nxt;
  logic                   truncated_nxt;
  logic [  HDR_LEN_W-1:0] len_nxt;

  assign total_len = TOTAL_LEN_W'(level5_len[0]) + TOTAL_LEN_W'(level5_len[1]);
  assign hdr_nxt       = HDR_BITS'(level5_data[0]) | (HDR_BITS'(level5_data[1]) << {level5_len[0], 3'b000});
  assign truncated_nxt = total_len > TOTAL_LEN_W'(HDR_BYTES);
  assign len_nxt = truncated_nxt ? HDR_LEN_W'(HDR_BYTES) : HDR_LEN_W'(total_len);

  always_ff @(posedge i_clk) begin
    o_hdr       <= hdr_nxt;
    o_len       <= len_nxt;
    o_truncated <= truncated_nxt;
  end

`ifndef SYNTHESIS
  initial begin
    assert (EMIT_ENTRIES == 128 && L5_BYTES == HDR_BYTES)
    else $error("pzl_emit_pack: level count built for 128 entries of 4 bytes");
  end
`endif

endmodule
