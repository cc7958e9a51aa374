module pzl_cover_ternary
  import pzl_cfg_pkg::*;
#(
    parameter int unsigned PAIRS = TERN_ENTRIES / 2,
    parameter int unsigned PARTS = 4
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic                          i_look,
    input logic                          i_chained,
    input logic [  PAIRS-1:0][PARTS-1:0] i_even_match,
    input logic [  PAIRS-1:0][PARTS-1:0] i_odd_match,
    input logic                          i_ctrl_write,
    // the clock after the lookup: part matches registered, and the region's entry mask
    input logic                          i_look_m3,
    input logic                          i_chained_m3,
    input logic [  PAIRS-1:0][PARTS-1:0] i_even_match_m3,
    input logic [  PAIRS-1:0][PARTS-1:0] i_odd_match_m3,
    input logic [2*PAIRS-1:0]            i_region_m3
);

  // whole-entry matches of the lookup clock
  logic [PAIRS-1:0] even_all;
  logic [PAIRS-1:0] odd_all;
  logic             half_match;
  logic             multi_match;

  always_comb begin
    int unsigned hits;
    hits = 0;
    for (int p = 0; p < PAIRS; p++) begin
      even_all[p] = &i_even_match[p];
      odd_all[p]  = &i_odd_match[p];
      if (i_chained) begin
        hits += 32'(even_all[p] && odd_all[p]);
      end else begin
        hits += 32'(even_all[p]) + 32'(odd_all[p]);
      end
    end
    half_match  = |(even_all ^ odd_all);
    multi_match = hits > 1;
  end

  c_ternary_chained_half_match :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_look && i_chained && half_match);

  c_ternary_several_matches :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_look && multi_match);

  // One slot enters per clock, so the write that packets meet sits between two lookups.
  c_ternary_write_beside_lookup :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_look ##1 i_ctrl_write ##1 i_look);

  // Matches before the region gate, a chained pair at its even index, and the lowest of
  // them: a lookup whose lowest match lies outside the region of its bank.
  logic [2*PAIRS-1:0] raw_m3;
  logic [2*PAIRS-1:0] lowest_m3;

  always_comb begin
    for (int p = 0; p < PAIRS; p++) begin
      logic even_all_m3;
      logic odd_all_m3;
      even_all_m3   = &i_even_match_m3[p];
      odd_all_m3    = &i_odd_match_m3[p];
      raw_m3[2*p]   = i_chained_m3 ? (even_all_m3 && odd_all_m3) : even_all_m3;
      raw_m3[2*p+1] = !i_chained_m3 && odd_all_m3;
    end
  end

  assign lowest_m3 = raw_m3 & (~raw_m3 + 1'b1);

  c_ternary_lowest_match_outside_region :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_look_m3 && |(lowest_m3 & ~i_region_m3));

endmodule
