module pzl_ternary
  import pzl_pkg::*;
  import pzl_phv_pkg::*;
  import pzl_cfg_pkg::*;
#(
    parameter int unsigned ENTRIES = TERN_ENTRIES
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_look,
    input  logic                                  i_bank,
    input  logic                                  i_chained,
    input  logic         [        TERN_KEY_W-1:0] i_key,
    input  logic                                  i_ctrl,
    input  logic                                  i_ctrl_pair,
    input  logic         [        TERN_IDX_W-1:0] i_ctrl_idx,
    input  logic                                  i_ctrl_write,
    input  logic                                  i_ctrl_read,
    input  logic                                  i_ctrl_clear,
    input  logic         [$bits(tern_pair_t)-1:0] i_ctrl_wdata,
    input  logic                                  i_init,
    input  logic         [        TERN_IDX_W-1:0] i_init_row,
    input  tern_region_t [                   1:0] i_region,
    output logic                                  o_hit,
    output tern_action_t                          o_act,
    output logic         [$bits(tern_pair_t)-1:0] o_ctrl_rdata
);

  localparam int unsigned PAIRS = ENTRIES / 2;
  localparam int unsigned IDX_W = $clog2(ENTRIES);
  localparam int unsigned ROW_W = $clog2(PAIRS);

  // groups of 16 in the encoder, halves in a block cut down for layout
  localparam int unsigned ENC_GROUP = (ENTRIES >= 32) ? 16 : ENTRIES / 2;
  localparam int unsigned PAIR_W = $bits(tern_pair_t);
  localparam int unsigned ENTRY_W = $bits(tern_entry_t);
  localparam int unsigned HALF_W = 2 * TERN_W;
  localparam int unsigned TERN_PARTS = 4;

  // positions after the compare clock
  localparam int unsigned POS_ENC = 3;
  localparam int unsigned POS_RAM = 4;
  localparam int unsigned POS_OUT = 5;

  typedef logic [TERN_ACT_W-1:0] fields_t;

  // what a slot does after the compare clock
  typedef struct packed {
    logic             look;
    logic             read;
    logic             write;
    logic             pair;
    logic [IDX_W-1:0] row;
    fields_t          fields;
  } step_t;

  // value and mask of one or two entries as read, with the entry valid bit
  typedef struct packed {
    logic              pair;
    logic              valid;
    logic [HALF_W-1:0] high;
    logic [HALF_W-1:0] low;
  } read_t;

  // both entries of the row read, before the entry or pair is picked
  typedef struct packed {
    logic              pair;
    logic              odd;
    logic              even_valid;
    logic              odd_valid;
    logic [HALF_W-1:0] odd_half;
    logic [HALF_W-1:0] even_half;
  } raw_t;

  // the valid bit lives beside value and mask, not in the ram
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic fields_t fields_of(input tern_action_t act);
    return {act.next_en, act.next_table, act.res_idx, act.ad_addr, act.action};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic tern_action_t action_of(input fields_t fields, input logic valid);
    tern_action_t act;
    {act.next_en, act.next_table, act.res_idx, act.ad_addr, act.action} = fields;
    act.valid = valid;
    return act;
  endfunction

  // access decode, compare clock
  tern_entry_t              wentry;
  tern_pair_t               wpair;
  logic                     pair;
  logic                     store;
  logic                     load;
  logic        [ IDX_W-1:0] index;
  logic        [ ROW_W-1:0] row;
  logic                     odd;
  logic        [ ROW_W-1:0] read_row;
  logic                     even_write;
  logic                     odd_write;
  logic        [TERN_W-1:0] even_value;
  logic        [TERN_W-1:0] even_mask;
  logic                     even_valid;
  logic        [TERN_W-1:0] odd_value;
  logic        [TERN_W-1:0] odd_mask;
  logic                     odd_valid;
  logic                     wvalid;

  assign wentry = tern_entry_t'(i_ctrl_wdata[ENTRY_W-1:0]);
  assign wpair = tern_pair_t'(i_ctrl_wdata);
  assign pair = i_ctrl && i_ctrl_pair;
  assign store = (i_ctrl && (i_ctrl_write || i_ctrl_clear)) || i_init;
  assign load = i_ctrl && i_ctrl_write;
  assign index = i_init ? i_init_row[IDX_W-1:0] : i_ctrl_idx[IDX_W-1:0];
  assign row = pair ? index[ROW_W-1:0] : index[IDX_W-1:1];
  assign odd = index[0];
  assign read_row = i_ctrl_pair ? i_ctrl_idx[ROW_W-1:0] : i_ctrl_idx[IDX_W-1:1];
  assign even_write = store && (pair || !odd);
  assign odd_write = store && (pair || odd);
  assign wvalid = pair ? wpair.act.valid : wentry.act.valid;

  // a pair and an entry share the low half of the staging layout, and clear and init write zero
  always_comb begin
    even_value = '0;
    even_mask  = '0;
    even_valid = 1'b0;
    odd_value  = '0;
    odd_mask   = '0;
    odd_valid  = 1'b0;
    if (load) begin
      even_value = wpair.lo_value;
      even_mask  = wpair.lo_mask;
      even_valid = wvalid;
      odd_value  = pair ? wpair.hi_value : wentry.value;
      odd_mask   = pair ? wpair.hi_mask : wentry.mask;
      odd_valid  = wvalid;
    end
  end

  // compare against the low half, odd entries against the high half when chained
  logic [TERN_W-1:0]                 key_low;
  logic [TERN_W-1:0]                 key_odd;
  logic [ PAIRS-1:0][TERN_PARTS-1:0] even_match;
  logic [ PAIRS-1:0][TERN_PARTS-1:0] odd_match;
  logic [TERN_W-1:0]                 even_read_value;
  logic [TERN_W-1:0]                 even_read_mask;
  logic                              even_read_valid;
  logic [TERN_W-1:0]                 odd_read_value;
  logic [TERN_W-1:0]                 odd_read_mask;
  logic                              odd_read_valid;

  assign key_low = i_key[TERN_W-1:0];
  assign key_odd = i_chained ? i_key[TERN_KEY_W-1:TERN_W] : key_low;

  pzl_tcam_bank #(
      .ROWS (PAIRS),
      .PARTS(TERN_PARTS)
  ) u_even (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_key        (key_low),
      .o_match      (even_match),
      .i_write      (even_write),
      .i_write_row  (row),
      .i_write_value(even_value),
      .i_write_mask (even_mask),
      .i_write_valid(even_valid),
      .i_read_row   (read_row),
      .o_read_value (even_read_value),
      .o_read_mask  (even_read_mask),
      .o_read_valid (even_read_valid)
  );

  pzl_tcam_bank #(
      .ROWS (PAIRS),
      .PARTS(TERN_PARTS)
  ) u_odd (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_key        (key_odd),
      .o_match      (odd_match),
      .i_write      (odd_write),
      .i_write_row  (row),
      .i_write_value(odd_value),
      .i_write_mask (odd_mask),
      .i_write_valid(odd_valid),
      .i_read_row   (read_row),
      .o_read_value (odd_read_value),
      .o_read_mask  (odd_read_mask),
      .o_read_valid (odd_read_valid)
  );

  // entries inside each bank's region, registered so that the compare clock only gates
  //
  // The mask trails a write of its bank's range or key length by one clock. Ring writes
  // reach the shadow bank only, and a flip marker needs far longer than that to reach the
  // compare clock, so a lookup always sees the mask of its bank's current settings.
  function automatic logic [ENTRIES-1:0] region_mask(input tern_region_t region);
    logic [ENTRIES-1:0]    mask;
    logic [TERN_RANGE_W:0] first;
    logic [TERN_RANGE_W:0] last;
    first = {1'b0, region.first};
    last  = first + {1'b0, region.count};
    for (int i = 0; i < ENTRIES; i++) begin
      logic [TERN_RANGE_W:0] unit;
      unit    = region.chained ? (TERN_RANGE_W + 1)'(i / 2) : (TERN_RANGE_W + 1)'(i);
      mask[i] = (region.count == '0) || ((unit >= first) && (unit < last));
    end
    return mask;
  endfunction

  logic [1:0][ENTRIES-1:0] region_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      region_r <= '1;
    end else begin
      region_r[0] <= region_mask(i_region[0]);
      region_r[1] <= region_mask(i_region[1]);
    end
  end

  // part matches registered, then the match vector, a chained pair at its even index
  logic [  PAIRS-1:0][TERN_PARTS-1:0] even_match_r;
  logic [  PAIRS-1:0][TERN_PARTS-1:0] odd_match_r;
  logic                               chained_r;
  logic                               bank_r;
  logic [ENTRIES-1:0]                 region_m3;
  logic [ENTRIES-1:0]                 match_m3;

  always_ff @(posedge i_clk) begin
    even_match_r <= even_match;
    odd_match_r  <= odd_match;
    chained_r    <= i_chained;
    bank_r       <= i_bank;
  end

  assign region_m3 = bank_r ? region_r[1] : region_r[0];

  always_comb begin
    for (int p = 0; p < PAIRS; p++) begin
      logic even_all;
      logic odd_all;
      even_all        = &even_match_r[p];
      odd_all         = &odd_match_r[p];
      match_m3[2*p]   = region_m3[2*p] && (chained_r ? (even_all && odd_all) : even_all);
      match_m3[2*p+1] = region_m3[2*p+1] && !chained_r && odd_all;
    end
  end

  // priority encoder, positions 3 and 4
  logic             enc_hit;
  logic [IDX_W-1:0] enc_index;

  pzl_tcam_encoder #(
      .ENTRIES(ENTRIES),
      .GROUP  (ENC_GROUP)
  ) u_encoder (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_match(match_m3),
      .o_hit  (enc_hit),
      .o_index(enc_index)
  );

  // control read, value and mask taken in the compare clock and arranged a clock later
  raw_t  raw_m2;
  raw_t  raw_r;
  read_t read_m3;

  assign raw_m2 = '{
          pair: i_ctrl_pair,
          odd: i_ctrl_idx[0],
          even_valid: even_read_valid,
          odd_valid: odd_read_valid,
          odd_half: {odd_read_mask, odd_read_value},
          even_half: {even_read_mask, even_read_value}
      };

  always_comb begin
    read_m3.pair = raw_r.pair;
    if (raw_r.pair) begin
      read_m3.valid = raw_r.even_valid && raw_r.odd_valid;
      read_m3.high  = raw_r.odd_half;
      read_m3.low   = raw_r.even_half;
    end else begin
      read_m3.valid = raw_r.odd ? raw_r.odd_valid : raw_r.even_valid;
      read_m3.high  = '0;
      read_m3.low   = raw_r.odd ? raw_r.odd_half : raw_r.even_half;
    end
  end

  // slot pipeline
  step_t step_m2;
  step_t step_r  [POS_ENC:POS_RAM];
  read_t read_r  [POS_RAM:POS_OUT];

  always_comb begin
    step_m2.look   = i_look;
    step_m2.read   = i_ctrl && i_ctrl_read;
    step_m2.write  = store;
    step_m2.pair   = pair;
    step_m2.row    = pair ? {index[ROW_W-1:0], 1'b0} : index;
    step_m2.fields = '0;
    if (load) begin
      step_m2.fields = pair ? fields_of(wpair.act) : fields_of(wentry.act);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r[POS_ENC].look  <= 1'b0;
      step_r[POS_ENC].read  <= 1'b0;
      step_r[POS_ENC].write <= 1'b0;
      step_r[POS_RAM].look  <= 1'b0;
      step_r[POS_RAM].read  <= 1'b0;
      step_r[POS_RAM].write <= 1'b0;
    end else begin
      step_r[POS_ENC].look  <= step_m2.look;
      step_r[POS_ENC].read  <= step_m2.read;
      step_r[POS_ENC].write <= step_m2.write;
      step_r[POS_RAM].look  <= step_r[POS_ENC].look;
      step_r[POS_RAM].read  <= step_r[POS_ENC].read;
      step_r[POS_RAM].write <= step_r[POS_ENC].write;
    end
  end

  always_ff @(posedge i_clk) begin
    step_r[POS_ENC].pair   <= step_m2.pair;
    step_r[POS_ENC].row    <= step_m2.row;
    step_r[POS_ENC].fields <= step_m2.fields;
    step_r[POS_RAM].pair   <= step_r[POS_ENC].pair;
    step_r[POS_RAM].row    <= step_r[POS_ENC].row;
    step_r[POS_RAM].fields <= step_r[POS_ENC].fields;
    raw_r                  <= raw_m2;
    read_r[POS_RAM]        <= read_m3;
    read_r[POS_OUT]        <= read_r[POS_RAM];
  end

  // action fields, read and written at position 4
  //
  // Every slot writes at most one row, so a chained write stores its fields in
  // one row of the pair and points both entries at it. map_r[p] holds the row
  // bit of entry 2p (bit 0) and of entry 2p + 1 (bit 1); a write to one entry of
  // a shared row moves that entry to the other row.
  localparam logic [1:0] MAP_APART = 2'b10;

  step_t                    step_m4;
  logic    [IDX_W-1:0]      entry;
  logic    [ROW_W-1:0]      entry_pair;
  logic    [      1:0]      map;
  logic                     read_en;
  logic    [IDX_W-1:0]      read_addr;
  logic    [ROW_W-1:0]      write_pair;
  logic                     write_odd;
  logic    [      1:0]      write_map;
  logic    [IDX_W-1:0]      write_addr;
  logic    [      1:0]      map_nxt;
  logic    [PAIRS-1:0][1:0] map_r;
  fields_t                  ram_rdata;
  logic                     hit_r;

  assign step_m4    = step_r[POS_RAM];
  assign entry      = step_m4.look ? enc_index : step_m4.row;
  assign entry_pair = entry[IDX_W-1:1];
  assign map        = map_r[entry_pair];
  assign read_en    = step_m4.look || step_m4.read;
  assign read_addr  = {entry_pair, map[entry[0]]};

  // writes come from control slots only, so they skip the encoder
  assign write_pair = step_m4.row[IDX_W-1:1];
  assign write_odd  = step_m4.row[0];
  assign write_map  = map_r[write_pair];

  always_comb begin
    map_nxt    = write_map;
    write_addr = {write_pair, write_map[write_odd]};
    if (step_m4.pair) begin
      map_nxt    = '0;
      write_addr = {write_pair, 1'b0};
    end else if (write_map[0] == write_map[1]) begin
      map_nxt[write_odd] = !write_map[write_odd];
      write_addr         = {write_pair, !write_map[write_odd]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      map_r <= {PAIRS{MAP_APART}};
      hit_r <= 1'b0;
    end else begin
      if (step_m4.write) begin
        map_r[write_pair] <= map_nxt;
      end
      hit_r <= step_m4.look && enc_hit;
    end
  end

  pzl_ram_1r1w #(
      .WIDTH(TERN_ACT_W),
      .DEPTH(ENTRIES)
  ) u_ram (
      .i_clk  (i_clk),
      .i_re   (read_en),
      .i_raddr(read_addr),
      .o_rdata(ram_rdata),
      .i_we   (step_m4.write),
      .i_waddr(write_addr),
      .i_wdata(step_m4.fields)
  );

  // result and control read data, position 5
  read_t       read_m5;
  tern_entry_t rentry;
  tern_pair_t  rpair;

  assign read_m5 = read_r[POS_OUT];
  assign o_hit   = hit_r;
  assign o_act   = action_of(ram_rdata, hit_r);

  always_comb begin
    rentry       = tern_entry_t'(read_m5.low);
    rentry.act   = action_of(ram_rdata, read_m5.valid);
    rpair        = tern_pair_t'({read_m5.high, read_m5.low});
    rpair.act    = action_of(ram_rdata, read_m5.valid);
    o_ctrl_rdata = read_m5.pair ? PAIR_W'(rpair) : PAIR_W'(rentry);
  end

`ifndef SYNTHESIS
  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({i_look, i_ctrl, i_init}))
  else $error("pzl_ternary: two accesses in one clock");
  a_ctrl_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ctrl |-> ($onehot(
      {i_ctrl_write, i_ctrl_read}
  ) && (!i_ctrl_clear || i_ctrl_read)))
  else $error("pzl_ternary: control slot with no single operation");
  a_pair_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pair |-> (32'(i_ctrl_idx) < PAIRS))
  else $error("pzl_ternary: pair %0d out of range", i_ctrl_idx);
  a_key_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_look |-> !$isunknown(
      {i_chained, i_key}
  ))
  else $error("pzl_ternary: lookup with an unknown key");
  a_region_chained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_look |-> (i_chained == i_region[i_bank].chained))
  else $error("pzl_ternary: lookup chained unlike its bank's region");
  a_region_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_look |=> (region_m3 == region_mask(
      i_region[bank_r]
  )))
  else $error("pzl_ternary: lookup gated by a stale region mask");
  a_one_ram_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(step_m4.look && step_m4.write))
  else $error("pzl_ternary: lookup and action write from one slot");

  // the row read holds the fields last written to the entry
  fields_t               shadow_r    [ENTRIES];
  logic    [ENTRIES-1:0] written_r;
  logic                  expect_en_r;
  fields_t               expect_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r   <= '0;
      expect_en_r <= 1'b0;
    end else begin
      expect_en_r <= read_en && written_r[entry];
      if (step_m4.write) begin
        written_r[entry] <= 1'b1;
        if (step_m4.pair) begin
          written_r[entry|1] <= 1'b1;
        end
      end
    end
    expect_r <= shadow_r[entry];
    if (step_m4.write) begin
      shadow_r[entry] <= step_m4.fields;
      if (step_m4.pair) begin
        shadow_r[entry|1] <= step_m4.fields;
      end
    end
  end

  a_row_map :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) expect_en_r |-> (ram_rdata == expect_r))
  else $error("pzl_ternary: action fields read from the wrong row");
`endif

endmodule
