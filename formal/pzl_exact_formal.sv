module pzl_exact_formal
  import pzl_cfg_pkg::*;
#(
    parameter int unsigned ROWS = 2
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_look,
    input logic [  EXACT_ROW_W-1:0] i_row0,
    input logic [  EXACT_ROW_W-1:0] i_row1,
    input logic                     i_way_ctrl,
    input logic                     i_way_sel,
    input logic [  EXACT_ROW_W-1:0] i_way_row,
    input logic                     i_way_write,
    input logic                     i_way_clear,
    input logic [  EXACT_RAM_W-1:0] i_way_wdata,
    input logic                     i_init,
    input logic [  EXACT_KEY_W-1:0] i_key,
    input logic                     i_bank,
    input logic                     i_stash_ctrl,
    input logic [              2:0] i_stash_idx,
    input logic                     i_stash_write,
    input logic                     i_stash_clear,
    input logic [EXACT_ENTRY_W-1:0] i_stash_wdata
);

  logic [  EXACT_RAM_W-1:0] o_way_rdata;
  logic [EXACT_ENTRY_W-1:0] o_stash_rdata;
  logic [  EXACT_RAM_W-1:0] o_row0;
  logic [  EXACT_RAM_W-1:0] o_row1;
  logic                     o_hit;
  logic [  ACTION_ID_W-1:0] o_action;
  logic [    AD_ADDR_W-1:0] o_ad_addr;
  logic [    RES_IDX_W-1:0] o_res_idx;

  pzl_exact #(.ROWS(ROWS)) u_dut (.*);

  // reset in the first clock
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  // slots of the clock before and the compare clock of a lookup
  logic       clear_r = 1'b0;
  logic [1:0] look_r = '0;

  always_ff @(posedge i_clk) begin
    clear_r <= i_way_ctrl && !i_way_write && i_way_clear;
    look_r  <= {look_r[0], i_look};
  end

  // One slot per clock, rows in range, a clear only with a way read and an
  // idle clock behind it. A stash command is given in the compare clock of its
  // slot, which is never that of a lookup.
  always_comb begin
    if (first_r) assume (!i_rst_n);
    assume (32'(i_look) + 32'(i_way_ctrl) + 32'(i_init) <= 1);
    assume (32'(i_row0) < ROWS && 32'(i_row1) < ROWS && 32'(i_way_row) < ROWS);
    if (i_way_clear) assume (i_way_ctrl && !i_way_write);
    if (clear_r) assume (!i_look && !i_way_ctrl && !i_init);
    if (look_r[1]) assume (!i_stash_ctrl);
  end

  // Keys are drawn from four values, which still lets every candidate of a
  // lookup hold the key. With free 128-bit keys the last clock alone takes
  // minutes.
  exact_entry_t stash_entry;
  exact_entry_t way_entry0;
  exact_entry_t way_entry1;

  assign stash_entry = i_stash_wdata;
  assign way_entry0  = i_way_wdata[EXACT_ENTRY_W-1:0];
  assign way_entry1  = i_way_wdata[2*EXACT_ENTRY_W-1:EXACT_ENTRY_W];

  always_comb begin
    assume (i_key < 4);
    assume (stash_entry.key < 4);
    assume (way_entry0.key < 4);
    assume (way_entry1.key < 4);
  end

endmodule
