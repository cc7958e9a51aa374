module pzl_ternary_formal
  import pzl_pkg::*;
  import pzl_phv_pkg::*;
  import pzl_cfg_pkg::*;
#(
    parameter int unsigned ENTRIES = 4
) (
    input logic                                  i_clk,
    input logic                                  i_rst_n,
    input logic                                  i_look,
    input logic                                  i_bank,
    input logic                                  i_chained,
    input logic         [        TERN_KEY_W-1:0] i_key,
    input logic                                  i_ctrl,
    input logic                                  i_ctrl_pair,
    input logic         [        TERN_IDX_W-1:0] i_ctrl_idx,
    input logic                                  i_ctrl_write,
    input logic                                  i_ctrl_read,
    input logic                                  i_ctrl_clear,
    input logic         [$bits(tern_pair_t)-1:0] i_ctrl_wdata,
    input logic                                  i_init,
    input logic         [        TERN_IDX_W-1:0] i_init_row,
    // the region of each bank, free but for the assumptions below
    input tern_region_t [                   1:0] i_region
);

  logic                                  o_hit;
  tern_action_t                          o_act;
  logic         [$bits(tern_pair_t)-1:0] o_ctrl_rdata;

  pzl_ternary #(.ENTRIES(ENTRIES)) u_dut (.*);

  // reset in the first clock
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  // one access per clock, one operation per control slot, indices in range
  always_comb begin
    if (first_r) assume (!i_rst_n);
    assume (32'(i_look) + 32'(i_ctrl) + 32'(i_init) <= 1);
    if (i_ctrl) assume ((i_ctrl_write != i_ctrl_read) && (!i_ctrl_clear || i_ctrl_read));
    if (i_ctrl) assume (32'(i_ctrl_idx) < (i_ctrl_pair ? ENTRIES / 2 : ENTRIES));
    if (i_init) assume (32'(i_init_row) < ENTRIES);
  end

  // What the stage guarantees of the regions: a lookup is chained as its bank's region is
  // (both come from TERN_KEY.len of that bank), and a bank's region changes only where no
  // lookup of that bank lies within 2 clocks of the change (ring writes reach the shadow
  // bank, and a flip needs far longer to reach the lookup). The proof assumes less: only
  // that a bank's region does not change in the clock after a lookup of that bank, which
  // is what the registered mask needs. A lookup is checked against the region of its own
  // clock.
  logic         [1:0] look_q1;
  tern_region_t [1:0] region_q1;

  always_ff @(posedge i_clk) begin
    look_q1   <= {i_look && i_bank, i_look && !i_bank};
    region_q1 <= i_region;
  end

  always_comb begin
    if (i_look) assume (i_chained == i_region[i_bank].chained);
    for (int b = 0; b < 2; b++) begin
      if (look_q1[b]) assume (i_region[b] == region_q1[b]);
    end
  end

endmodule
