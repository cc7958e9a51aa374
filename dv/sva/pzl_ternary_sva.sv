module pzl_ternary_sva
  import pzl_pkg::*;
  import pzl_phv_pkg::*;
  import pzl_cfg_pkg::*;
#(
    parameter int unsigned ENTRIES = TERN_ENTRIES,
    parameter int unsigned IDX_W   = $clog2(ENTRIES)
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
    input logic                                  i_ctrl_clear,
    input logic         [$bits(tern_pair_t)-1:0] i_ctrl_wdata,
    input logic                                  i_init,
    input logic         [        TERN_IDX_W-1:0] i_init_row,
    input tern_region_t [                   1:0] i_region,
    input logic                                  o_hit,
    input tern_action_t                          o_act,
    input logic         [             IDX_W-1:0] enc_index,

    // banks, action rows and the slots ahead of the action write
    input logic [ ENTRIES/2-1:0]      even_valid,
    input logic [    TERN_W-1:0]      even_value[ENTRIES/2],
    input logic [    TERN_W-1:0]      even_mask [ENTRIES/2],
    input logic [ ENTRIES/2-1:0]      odd_valid,
    input logic [    TERN_W-1:0]      odd_value [ENTRIES/2],
    input logic [    TERN_W-1:0]      odd_mask  [ENTRIES/2],
    input logic [ ENTRIES/2-1:0][1:0] map_r,
    input logic [TERN_ACT_W-1:0]      rows      [  ENTRIES],
    input logic                       enc_write,
    input logic                       enc_pair,
    input logic [     IDX_W-1:0]      enc_row,
    input logic [TERN_ACT_W-1:0]      enc_fields,
    input logic                       ram_write,
    input logic                       ram_pair,
    input logic [     IDX_W-1:0]      ram_row,
    input logic [TERN_ACT_W-1:0]      ram_fields
);

  localparam int unsigned ENTRY_W = $bits(tern_entry_t);
  localparam int unsigned LOOK_LAT = 3;

  typedef logic [TERN_ACT_W-1:0] fields_t;

  typedef struct packed {
    logic              valid;
    logic [TERN_W-1:0] mask;
    logic [TERN_W-1:0] value;
    fields_t           fields;
  } shadow_t;

  function automatic fields_t fields_of(input tern_action_t act);
    return {act.next_en, act.next_table, act.res_idx, act.ad_addr, act.action};
  endfunction

  function automatic logic hits(input shadow_t entry, input logic [TERN_W-1:0] key);
    return entry.valid && (((key ^ entry.value) & entry.mask) == '0);
  endfunction

  // The entry followed is taken in reset and held. The proof leaves the
  // choice free, so it holds for every entry. The formal tool does not take
  // the anyconst attribute here, so the choice is latched instead. In
  // simulation a new entry is drawn at every reset, at the reset edge itself,
  // because a draw registered a clock earlier is still unknown when the first
  // reset lasts one clock.
  logic [IDX_W-1:0] followed;
`ifdef FORMAL
  (* anyseq *) logic [IDX_W-1:0] choice;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      followed <= choice;
    end
  end
`else
  always_ff @(posedge i_clk) begin
    logic [IDX_W-1:0] choice;
    choice = IDX_W'($urandom);
    if (!i_rst_n) begin
      followed <= choice;
    end
  end
`endif

  // both entries of the followed pair, written in slot order
  tern_entry_t                  wentry;
  tern_pair_t                   wpair;
  logic                         store;
  logic                         load;
  logic        [TERN_IDX_W-1:0] index;
  logic                         pair_slot;
  shadow_t                      even_r;
  shadow_t                      odd_r;
  shadow_t                      even_new;
  shadow_t                      odd_new;
  logic                         even_store;
  logic                         odd_store;

  assign wentry    = tern_entry_t'(i_ctrl_wdata[ENTRY_W-1:0]);
  assign wpair     = tern_pair_t'(i_ctrl_wdata);
  assign store     = (i_ctrl && (i_ctrl_write || i_ctrl_clear)) || i_init;
  assign load      = i_ctrl && i_ctrl_write;
  assign index     = i_init ? i_init_row : i_ctrl_idx;
  assign pair_slot = i_ctrl && i_ctrl_pair;

  always_comb begin
    even_new = '0;
    odd_new  = '0;
    if (load && pair_slot) begin
      even_new = '{wpair.act.valid, wpair.lo_mask, wpair.lo_value, fields_of(wpair.act)};
      odd_new  = '{wpair.act.valid, wpair.hi_mask, wpair.hi_value, fields_of(wpair.act)};
    end else if (load) begin
      even_new = '{wentry.act.valid, wentry.mask, wentry.value, fields_of(wentry.act)};
      odd_new  = even_new;
    end
    if (pair_slot) begin
      even_store = store && (index == TERN_IDX_W'(followed[IDX_W-1:1]));
      odd_store  = even_store;
    end else begin
      even_store = store && (index == TERN_IDX_W'({followed[IDX_W-1:1], 1'b0}));
      odd_store  = store && (index == TERN_IDX_W'({followed[IDX_W-1:1], 1'b1}));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      even_r.valid <= 1'b0;
      odd_r.valid  <= 1'b0;
    end else begin
      if (even_store) begin
        even_r <= even_new;
      end
      if (odd_store) begin
        odd_r <= odd_new;
      end
    end
  end

  // Is the followed entry inside the region of the lookup's bank? From the rules of the
  // interface: a count of 0 is the whole table, first ignored; otherwise units first to
  // first + count - 1, a unit being an entry, or a pair (both its entries) when the
  // bank's table is chained. Units past the end of the table do not exist, so a region
  // running past the end is cut there and never wraps.
  function automatic logic in_region(input logic [IDX_W-1:0] idx, input tern_region_t region);
    int unsigned unit;
    unit = region.chained ? 32'(idx) / 2 : 32'(idx);
    return (region.count == '0) ||
        ((unit >= 32'(region.first)) && (unit < 32'(region.first) + 32'(region.count)));
  endfunction

  logic in_reg;

  assign in_reg = in_region(followed, i_region[i_bank]);

  // does the followed entry match this lookup
  logic    match;
  fields_t fields;

  always_comb begin
    if (!followed[0]) begin
      match = hits(even_r, i_key[TERN_W-1:0]) &&
          (!i_chained || hits(odd_r, i_key[TERN_KEY_W-1:TERN_W]));
      fields = even_r.fields;
    end else begin
      match  = !i_chained && hits(odd_r, i_key[TERN_W-1:0]);
      fields = odd_r.fields;
    end
  end

  logic    [LOOK_LAT-1:0] look_r;
  logic    [LOOK_LAT-1:0] match_r;
  logic    [LOOK_LAT-1:0] inside_r;
  fields_t [LOOK_LAT-1:0] fields_r;
  logic    [   IDX_W-1:0] winner_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      look_r <= '0;
    end else begin
      look_r <= {look_r[LOOK_LAT-2:0], i_look};
    end
    match_r  <= {match_r[LOOK_LAT-2:0], match};
    inside_r <= {inside_r[LOOK_LAT-2:0], in_reg};
    fields_r <= {fields_r[LOOK_LAT-2:0], fields};
    winner_r <= enc_index;
  end

  a_tern_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) look_r[LOOK_LAT-1] || !o_hit)
  else $error("pzl_ternary_sva: hit without a lookup");

  // a valid matching entry inside the region: a hit at it or at a lower index
  a_tern_lowest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(look_r[LOOK_LAT-1] && match_r[LOOK_LAT-1] && inside_r[LOOK_LAT-1]) ||
      (o_hit && winner_r <= followed))
  else
    $error(
        "pzl_ternary_sva: entry %0d matches inside the region, result %0d hit %0d",
        followed,
        winner_r,
        o_hit
    );

  // a miss: no valid entry inside the region matches
  a_tern_region_miss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(look_r[LOOK_LAT-1] && !o_hit) || !(match_r[LOOK_LAT-1] && inside_r[LOOK_LAT-1]))
  else $error("pzl_ternary_sva: a miss while entry %0d matches inside the region", followed);

  // no hit outside the region of the lookup's bank
  a_tern_region_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(look_r[LOOK_LAT-1] && o_hit && winner_r == followed) || inside_r[LOOK_LAT-1])
  else $error("pzl_ternary_sva: entry %0d hit outside the region of the lookup's bank", followed);

  // the winner's action is that of the entry the lookup compared against
  a_tern_winner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(look_r[LOOK_LAT-1] && o_hit && winner_r == followed) ||
      (match_r[LOOK_LAT-1] && o_act.valid && fields_of(
      o_act
  ) == fields_r[LOOK_LAT-1]))
  else
    $error("pzl_ternary_sva: entry %0d won without matching or with other action fields", followed);

  // The block agrees with the shadow of the followed pair. These two hold in
  // every reachable state and make the proof inductive.
  logic    [IDX_W-2:0] pair_idx;
  logic                even_agrees;
  logic                odd_agrees;
  logic                enc_hits;
  logic                ram_hits;
  fields_t             stored;
  fields_t             pending;
  logic                followed_valid;

  function automatic logic agrees(input shadow_t entry, input logic valid,
                                  input logic [TERN_W-1:0] value, input logic [TERN_W-1:0] mask);
    return (valid == entry.valid) && (!entry.valid || ((value == entry.value) && (mask == entry.mask)));
  endfunction

  assign pair_idx = followed[IDX_W-1:1];
  assign even_agrees = agrees(
      even_r, even_valid[pair_idx], even_value[pair_idx], even_mask[pair_idx]
  );
  assign odd_agrees = agrees(odd_r, odd_valid[pair_idx], odd_value[pair_idx], odd_mask[pair_idx]);

  // action fields of the followed entry once the writes in flight have landed
  assign enc_hits = enc_write && (enc_pair ? (enc_row[IDX_W-1:1] == pair_idx) : (enc_row == followed));
  assign ram_hits = ram_write && (ram_pair ? (ram_row[IDX_W-1:1] == pair_idx) : (ram_row == followed));
  assign stored = rows[{pair_idx, map_r[pair_idx][followed[0]]}];
  assign pending = enc_hits ? enc_fields : (ram_hits ? ram_fields : stored);
  assign followed_valid = followed[0] ? odd_r.valid : even_r.valid;

  a_tern_bank_shadow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) even_agrees && odd_agrees)
  else $error("pzl_ternary_sva: pair of entry %0d differs from its shadow", followed);

  a_tern_fields_shadow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !followed_valid || (pending == fields))
  else $error("pzl_ternary_sva: action fields of entry %0d differ from its shadow", followed);

endmodule

bind pzl_ternary pzl_ternary_sva #(
    .ENTRIES(ENTRIES)
) u_sva (
    .*,
    .even_valid(u_even.valid_r),
    .even_value(u_even.value_r),
    .even_mask (u_even.mask_r),
    .odd_valid (u_odd.valid_r),
    .odd_value (u_odd.value_r),
    .odd_mask  (u_odd.mask_r),
    .map_r     (map_r),
    .rows      (u_ram.g_flop.mem_r),
    .enc_write (step_r[POS_ENC].write),
    .enc_pair  (step_r[POS_ENC].pair),
    .enc_row   (step_r[POS_ENC].row),
    .enc_fields(step_r[POS_ENC].fields),
    .ram_write (step_r[POS_RAM].write),
    .ram_pair  (step_r[POS_RAM].pair),
    .ram_row   (step_r[POS_RAM].row),
    .ram_fields(step_r[POS_RAM].fields)
);
