module pzl_cover_select
  import pzl_cfg_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic                         i_look,
    input logic                         i_desc_valid,
    input logic        [SEL_SIZE_W-1:0] i_size,
    input logic                         i_hit,
    input sel_choice_e                  i_choice
);

  // the result of a lookup comes three clocks after its request
  c_select_primary :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_choice == SEL_PRIMARY);

  c_select_backup :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_choice == SEL_BACKUP);

  c_select_fallback :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_choice == SEL_FALLBACK);

  c_select_miss_valid_desc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (i_look && i_desc_valid) ##3 !i_hit);

  c_select_miss_invalid_desc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (i_look && !i_desc_valid) ##3 !i_hit);

  c_select_size_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_look && i_desc_valid && (i_size == '0));

  // a size field above 14 counts as 14
  c_select_size_14 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_look && i_desc_valid && (32'(i_size) >= SEL_SIZE_MAX));

endmodule
