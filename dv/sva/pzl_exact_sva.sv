module pzl_exact_sva
  import pzl_cfg_pkg::*;
#(
    parameter int unsigned ROWS = EXACT_ROWS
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
    input logic [EXACT_ENTRY_W-1:0] i_stash_wdata,
    input logic                     o_hit,
    input logic [  ACTION_ID_W-1:0] o_action,
    input logic [    AD_ADDR_W-1:0] o_ad_addr,
    input logic [    RES_IDX_W-1:0] o_res_idx
);

  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned STASH_IDX_W = $clog2(STASH_ENTRIES);
  localparam int unsigned FIELDS_W = RES_IDX_W + AD_ADDR_W + ACTION_ID_W;
  localparam int unsigned CANDIDATES = EXACT_WAYS * EXACT_ENTRIES_PER_ROW + STASH_ENTRIES;
  localparam int unsigned LAT = 2;

  typedef logic [FIELDS_W-1:0] fields_t;

  // Way writes enter the shadow two clocks late, at the compare clock of a
  // lookup issued with them, so that the lookup sees exactly the writes of
  // the slots ahead of it. Stash writes come in the compare clock already.
  logic [        LAT-1:0]                  store_r;
  logic [        LAT-1:0][ EXACT_WAYS-1:0] store_way_r;
  logic [        LAT-1:0][      ROW_W-1:0] store_row_r;
  logic [        LAT-1:0][EXACT_RAM_W-1:0] store_data_r;
  logic [        LAT-1:0]                  look_r;
  logic [        LAT-1:0][      ROW_W-1:0] row0_r;
  logic [        LAT-1:0][      ROW_W-1:0] row1_r;
  logic                                    way_store;
  logic [ EXACT_WAYS-1:0]                  way_hit;
  logic [EXACT_RAM_W-1:0]                  way_data;

  assign way_store = i_init || (i_way_ctrl && (i_way_write || i_way_clear));
  assign way_data  = (i_way_ctrl && i_way_write) ? i_way_wdata : '0;

  always_comb begin
    for (int w = 0; w < EXACT_WAYS; w++) begin
      way_hit[w] = i_init || (32'(i_way_sel) == w);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      store_r <= '0;
      look_r  <= '0;
    end else begin
      store_r <= {store_r[LAT-2:0], way_store};
      look_r  <= {look_r[LAT-2:0], i_look};
    end
    store_way_r  <= {store_way_r[LAT-2:0], way_hit};
    store_row_r  <= {store_row_r[LAT-2:0], ROW_W'(i_way_row)};
    store_data_r <= {store_data_r[LAT-2:0], way_data};
    row0_r       <= {row0_r[LAT-2:0], ROW_W'(i_row0)};
    row1_r       <= {row1_r[LAT-2:0], ROW_W'(i_row1)};
  end

  // shadow of the ways, a row known once written or cleared
  logic [EXACT_WAYS-1:0][ROWS-1:0][EXACT_RAM_W-1:0] way_r;
  logic [EXACT_WAYS-1:0][ROWS-1:0]                  known_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      known_r <= '0;
    end else begin
      for (int w = 0; w < EXACT_WAYS; w++) begin
        if (store_r[LAT-1] && store_way_r[LAT-1][w]) begin
          known_r[w][store_row_r[LAT-1]] <= 1'b1;
        end
      end
    end
    for (int w = 0; w < EXACT_WAYS; w++) begin
      if (store_r[LAT-1] && store_way_r[LAT-1][w]) begin
        way_r[w][store_row_r[LAT-1]] <= store_data_r[LAT-1];
      end
    end
  end

  // shadow of the stash
  exact_entry_t [1:0][STASH_ENTRIES-1:0] stash_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stash_r <= '0;
    end else if (i_stash_ctrl && (i_stash_write || i_stash_clear)) begin
      stash_r[i_stash_idx[STASH_IDX_W]][i_stash_idx[STASH_IDX_W-1:0]] <=
          i_stash_write ? i_stash_wdata : '0;
    end
  end

  // first valid entry holding the key, ways before stash
  exact_entry_t [CANDIDATES-1:0] cand;
  exact_entry_t                  entry;
  logic                          known;
  logic                          resident;
  fields_t                       fields;

  always_comb begin
    for (int e = 0; e < EXACT_ENTRIES_PER_ROW; e++) begin
      cand[e] = way_r[0][row0_r[LAT-1]][e*EXACT_ENTRY_W+:EXACT_ENTRY_W];
      cand[EXACT_ENTRIES_PER_ROW+e] = way_r[1][row1_r[LAT-1]][e*EXACT_ENTRY_W+:EXACT_ENTRY_W];
    end
    for (int s = 0; s < STASH_ENTRIES; s++) begin
      cand[EXACT_WAYS*EXACT_ENTRIES_PER_ROW+s] = stash_r[i_bank][s];
    end
    known    = known_r[0][row0_r[LAT-1]] && known_r[1][row1_r[LAT-1]];
    resident = 1'b0;
    fields   = '0;
    for (int c = 0; c < CANDIDATES; c++) begin
      entry = cand[c];
      if (!resident && entry.valid && entry.key == i_key) begin
        resident = 1'b1;
        fields   = {entry.res_idx, entry.ad_addr, entry.action};
      end
    end
  end

  logic    expect_r;
  fields_t fields_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_r <= 1'b0;
    end else begin
      expect_r <= look_r[LAT-1] && known && resident;
    end
    fields_r <= fields;
  end

  a_exact_resident_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !expect_r || (o_hit && {o_res_idx, o_ad_addr, o_action} == fields_r))
  else $error("pzl_exact_sva: resident key missed or returned other action fields");

endmodule

bind pzl_exact pzl_exact_sva #(.ROWS(ROWS)) u_sva (.*);
