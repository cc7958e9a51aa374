module pzl_exact
  import pzl_cfg_pkg::*;
#(
    parameter int unsigned ROWS = EXACT_ROWS
) (
    input logic i_clk,
    input logic i_rst_n,

    // request clock, one before the ram access
    input logic                   i_look,
    input logic [EXACT_ROW_W-1:0] i_row0,
    input logic [EXACT_ROW_W-1:0] i_row1,
    input logic                   i_way_ctrl,
    input logic                   i_way_sel,
    input logic [EXACT_ROW_W-1:0] i_way_row,
    input logic                   i_way_write,
    input logic                   i_way_clear,
    input logic [EXACT_RAM_W-1:0] i_way_wdata,
    input logic                   i_init,

    // compare clock
    input  logic [  EXACT_KEY_W-1:0] i_key,
    input  logic                     i_bank,
    input  logic                     i_stash_ctrl,
    input  logic [              2:0] i_stash_idx,
    input  logic                     i_stash_write,
    input  logic                     i_stash_clear,
    input  logic [EXACT_ENTRY_W-1:0] i_stash_wdata,
    output logic [  EXACT_RAM_W-1:0] o_way_rdata,
    output logic [EXACT_ENTRY_W-1:0] o_stash_rdata,
    output logic [  EXACT_RAM_W-1:0] o_row0,
    output logic [  EXACT_RAM_W-1:0] o_row1,

    // result select clock
    output logic                   o_hit,
    output logic [ACTION_ID_W-1:0] o_action,
    output logic [  AD_ADDR_W-1:0] o_ad_addr,
    output logic [  RES_IDX_W-1:0] o_res_idx
);

  localparam int unsigned WAY_ENTRIES = EXACT_WAYS * EXACT_ENTRIES_PER_ROW;
  localparam int unsigned CANDIDATES = WAY_ENTRIES + STASH_ENTRIES;
  localparam int unsigned FIELDS_W = RES_IDX_W + AD_ADDR_W + ACTION_ID_W;
  localparam int unsigned STASH_IDX_W = $clog2(STASH_ENTRIES);

  typedef struct packed {
    logic [RES_IDX_W-1:0]   res_idx;
    logic [AD_ADDR_W-1:0]   ad_addr;
    logic [ACTION_ID_W-1:0] action;
  } fields_t;

  // ways, driven from request registers so that the macro pins see flops
  logic [ EXACT_WAYS-1:0]                  read;
  logic [ EXACT_WAYS-1:0]                  write;
  logic [ EXACT_WAYS-1:0]                  drain;
  logic [ EXACT_WAYS-1:0]                  zero_r;
  logic [ EXACT_WAYS-1:0]                  zero_rr;
  logic [ EXACT_WAYS-1:0][EXACT_ROW_W-1:0] read_row;
  logic [ EXACT_WAYS-1:0][EXACT_ROW_W-1:0] drain_row;
  logic [ EXACT_WAYS-1:0]                  en_r;
  logic [ EXACT_WAYS-1:0]                  we_r;
  logic [ EXACT_WAYS-1:0][EXACT_ROW_W-1:0] addr_r;
  logic [EXACT_RAM_W-1:0]                  wdata_r;
  logic [ EXACT_WAYS-1:0][EXACT_RAM_W-1:0] ram_rdata;
  logic [ EXACT_WAYS-1:0][EXACT_RAM_W-1:0] row_data;
  logic [            1:0]                  look_r;
  logic [            1:0]                  way_sel_r;

  for (genvar w = 0; w < EXACT_WAYS; w++) begin : g_way
    assign read[w] = i_look || (i_way_ctrl && !i_way_write && i_way_sel == w);
    assign read_row[w] = i_look ? (w == 0 ? i_row0 : i_row1) : i_way_row;
    assign write[w] = i_init || (i_way_ctrl && i_way_write && i_way_sel == w);

    pzl_clear_defer #(
        .ROW_W(EXACT_ROW_W)
    ) u_clear (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_read     (read[w]),
        .i_read_row (read_row[w]),
        .i_clear    (i_way_clear),
        .i_write    (write[w]),
        .i_write_row(i_way_row),
        .i_hold     (i_way_ctrl && i_way_write),
        .o_drain    (drain[w]),
        .o_drain_row(drain_row[w]),
        .o_zero     (zero_r[w])
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        en_r[w]    <= 1'b0;
        we_r[w]    <= 1'b0;
        zero_rr[w] <= 1'b0;
      end else begin
        en_r[w]    <= read[w] || write[w] || drain[w];
        we_r[w]    <= write[w] || drain[w];
        zero_rr[w] <= zero_r[w];
      end
    end

    always_ff @(posedge i_clk) begin
      addr_r[w] <= write[w] ? i_way_row : (drain[w] ? drain_row[w] : read_row[w]);
    end

    pzl_ram_1rw #(
        .WIDTH(EXACT_RAM_W),
        .DEPTH(ROWS)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (en_r[w]),
        .i_we   (we_r[w]),
        .i_addr (addr_r[w]),
        .i_wdata(wdata_r),
        .o_rdata(ram_rdata[w])
    );

    assign row_data[w] = zero_rr[w] ? '0 : ram_rdata[w];
  end

  // one way at most takes control data, and drains and init write zero
  always_ff @(posedge i_clk) begin
    wdata_r <= (i_way_ctrl && i_way_write) ? i_way_wdata : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      look_r    <= '0;
      way_sel_r <= '0;
    end else begin
      look_r    <= {look_r[0], i_look};
      way_sel_r <= {way_sel_r[0], i_way_sel};
    end
  end

  assign o_way_rdata = row_data[way_sel_r[1]];

  // both rows as the lookup compares them, for a selector lookup
  assign o_row0 = row_data[0];
  assign o_row1 = row_data[1];

  // stash, one set per bank
  exact_entry_t [            1:0][STASH_ENTRIES-1:0] stash_r;
  logic                                              stash_bank;
  logic         [STASH_IDX_W-1:0]                    stash_entry;

  assign stash_bank    = i_stash_idx[STASH_IDX_W];
  assign stash_entry   = i_stash_idx[STASH_IDX_W-1:0];
  assign o_stash_rdata = stash_r[stash_bank][stash_entry];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stash_r <= '0;
    end else if (i_stash_ctrl && (i_stash_write || i_stash_clear)) begin
      stash_r[stash_bank][stash_entry] <= i_stash_write ? i_stash_wdata : '0;
    end
  end

  // compare
  exact_entry_t [CANDIDATES-1:0] cand;
  logic         [CANDIDATES-1:0] match;
  logic         [CANDIDATES-1:0] match_r;
  fields_t      [CANDIDATES-1:0] fields_r;

  always_comb begin
    for (int w = 0; w < EXACT_WAYS; w++) begin
      for (int e = 0; e < EXACT_ENTRIES_PER_ROW; e++) begin
        cand[w*EXACT_ENTRIES_PER_ROW+e] = row_data[w][e*EXACT_ENTRY_W+:EXACT_ENTRY_W];
      end
    end
    for (int s = 0; s < STASH_ENTRIES; s++) begin
      cand[WAY_ENTRIES+s] = stash_r[i_bank][s];
    end
    for (int c = 0; c < CANDIDATES; c++) begin
      match[c] = look_r[1] && cand[c].valid && (cand[c].key == i_key);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      match_r <= '0;
    end else begin
      match_r <= match;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CANDIDATES; c++) begin
      fields_r[c] <= {cand[c].res_idx, cand[c].ad_addr, cand[c].action};
    end
  end

  // first hit, as a one-hot and-or select
  logic    [CANDIDATES-1:0] first;
  fields_t                  chosen;

  always_comb begin
    logic seen;
    seen   = 1'b0;
    chosen = '0;
    for (int c = 0; c < CANDIDATES; c++) begin
      first[c] = match_r[c] && !seen;
      seen     = seen || match_r[c];
      chosen   = chosen | ({FIELDS_W{first[c]}} & fields_r[c]);
    end
  end

  assign o_hit     = |match_r;
  assign o_action  = chosen.action;
  assign o_ad_addr = chosen.ad_addr;
  assign o_res_idx = chosen.res_idx;

`ifndef SYNTHESIS
  a_first_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(first) && ((|first) == o_hit))
  else $error("pzl_exact: hit select not one-hot");
  a_way_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_look |-> !(i_way_ctrl || i_init))
  else $error("pzl_exact: lookup and control access share the way port");
  a_stash_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) look_r[1] |-> !i_stash_ctrl)
  else $error("pzl_exact: lookup and stash access in one clock");
  for (genvar w = 0; w < EXACT_WAYS; w++) begin : g_assert_way
    a_port_single :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {read[w], write[w], drain[w]}
    ))
    else $error("pzl_exact: way %0d port used twice", w);
  end
`endif

endmodule
