module pzl_tcam_encoder #(
    parameter int unsigned ENTRIES = 256,
    parameter int unsigned GROUP   = 16,
    parameter int unsigned IDX_W   = $clog2(ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // first clock, match vector
    input logic [ENTRIES-1:0] i_match,

    // second clock, lowest matching index
    output logic             o_hit,
    output logic [IDX_W-1:0] o_index
);

  localparam int unsigned GROUPS = ENTRIES / GROUP;
  localparam int unsigned LOC_W = $clog2(GROUP);
  localparam int unsigned GROUP_W = $clog2(GROUPS);

  // lowest match in each group, as a tree of two-way picks
  logic [GROUPS-1:0]            any;
  logic [GROUPS-1:0][LOC_W-1:0] loc;
  logic [GROUPS-1:0]            any_r;
  logic [GROUPS-1:0][LOC_W-1:0] loc_r;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      logic [GROUP-1:0]            node_any;
      logic [GROUP-1:0][LOC_W-1:0] node_idx;
      node_any = i_match[g*GROUP+:GROUP];
      node_idx = '0;
      for (int l = 0; l < LOC_W; l++) begin
        for (int n = 0; n < (GROUP >> (l + 1)); n++) begin
          node_idx[n] = node_any[2*n] ? node_idx[2*n] : (node_idx[2*n+1] | LOC_W'(1 << l));
          node_any[n] = node_any[2*n] || node_any[2*n+1];
        end
      end
      any[g] = node_any[0];
      loc[g] = node_idx[0];
    end
  end

  always_ff @(posedge i_clk) begin
    any_r <= any;
    loc_r <= loc;
  end

  // lowest group, carrying the index up the tree
  always_comb begin
    logic [GROUPS-1:0]            node_any;
    logic [GROUPS-1:0][IDX_W-1:0] node_idx;
    node_any = any_r;
    for (int g = 0; g < GROUPS; g++) begin
      node_idx[g] = IDX_W'(loc_r[g]);
    end
    for (int l = 0; l < GROUP_W; l++) begin
      for (int n = 0; n < (GROUPS >> (l + 1)); n++) begin
        node_idx[n] = node_any[2*n] ? node_idx[2*n] : (node_idx[2*n+1] | IDX_W'(1 << (LOC_W + l)));
        node_any[n] = node_any[2*n] || node_any[2*n+1];
      end
    end
    o_hit   = node_any[0];
    o_index = node_idx[0];
  end

`ifndef SYNTHESIS
  logic [ENTRIES-1:0] match_r;

  always_ff @(posedge i_clk) begin
    match_r <= i_match;
  end

  // slots that look nothing up may carry an unknown key
  logic known;
  assign known = !$isunknown(match_r);

  a_winner_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) known && o_hit |-> match_r[o_index])
  else $error("pzl_tcam_encoder: index %0d does not match", o_index);
  a_winner_lowest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      known && o_hit |-> ((match_r & ((ENTRIES'(1) << o_index) - 1'b1)) == '0))
  else $error("pzl_tcam_encoder: a lower index than %0d matches", o_index);
  a_hit_any :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) known |-> (o_hit == (|match_r)))
  else $error("pzl_tcam_encoder: hit differs from the match vector");
`endif

endmodule
