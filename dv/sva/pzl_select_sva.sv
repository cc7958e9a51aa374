module pzl_select_sva
  import pzl_cfg_pkg::*;
(
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic                           i_look,
    input logic        [            31:0] i_crc0,
    input logic        [            31:0] i_crc1,
    input logic                           i_crc_sel,
    input logic        [SEL_WINDOW_W-1:0] i_window,
    input logic        [            31:0] i_desc,
    input logic                           i_desc_valid,
    input logic        [ EXACT_ROW_W-1:0] o_row,
    input logic        [ EXACT_RAM_W-1:0] i_row0,
    input logic        [ EXACT_RAM_W-1:0] i_row1,
    input logic        [   LIVE_BITS-1:0] i_live,
    input logic                           o_hit,
    input sel_choice_e                    o_choice,
    input logic        [ ACTION_ID_W-1:0] o_action,
    input logic        [   AD_ADDR_W-1:0] o_ad_addr,
    input logic        [   RES_IDX_W-1:0] o_res_idx
);

  localparam int unsigned SLOTS = SEL_BUCKETS_PER_ROW;
  localparam int unsigned LAT = 2;

  // bucket index as the specification writes it, with a shift and a subtract
  int unsigned                 size;
  int unsigned                 window;
  logic        [         31:0] crc;
  logic        [SEL_IDX_W-1:0] mask;
  logic        [SEL_IDX_W-1:0] hash;
  logic        [SEL_IDX_W-1:0] index;

  always_comb begin
    size = 32'(i_desc[SEL_DESC_SIZE_LSB+:SEL_SIZE_W]);
    if (size > SEL_SIZE_MAX) size = SEL_SIZE_MAX;
    window = 32'(i_window);
    if (window > SEL_WINDOW_MAX) window = SEL_WINDOW_MAX;
    crc  = i_crc_sel ? i_crc1 : i_crc0;
    mask = SEL_IDX_W'((32'd1 << size) - 1);
    for (int b = 0; b < SEL_IDX_W; b++) begin
      hash[b] = crc[window+b];
    end
    index = (i_desc[SEL_IDX_W-1:0] & ~mask) | (hash & mask);
  end

  // the request, carried to the compare clock
  logic [LAT-1:0]                 look_r;
  logic [LAT-1:0][ SEL_IDX_W-1:0] index_r;
  logic [LAT-1:0][SEL_SIZE_W-1:0] size_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      look_r <= '0;
    end else begin
      look_r <= {look_r[LAT-2:0], i_look && i_desc_valid};
    end
    index_r <= {index_r[LAT-2:0], index};
    size_r  <= {size_r[LAT-2:0], SEL_SIZE_W'(size)};
  end

  // choice rule at the compare clock, candidates taken in the order the specification gives
  sel_bucket_t [SLOTS-1:0] primaries;
  sel_bucket_t [SLOTS-1:0] backups;
  logic                    expect_hit;
  sel_choice_e             expect_choice;
  sel_bucket_t             expect_bucket;

  function automatic logic usable(sel_bucket_t bucket, logic [LIVE_BITS-1:0] live);
    return bucket.valid && live[bucket.live_idx];
  endfunction

  always_comb begin
    int unsigned slot;
    int unsigned group_mask;
    primaries     = i_row0;
    backups       = i_row1;
    slot          = 32'(index_r[LAT-1]) % SLOTS;
    group_mask    = (32'(size_r[LAT-1]) >= 3) ? 0 : ~((32'd1 << size_r[LAT-1]) - 1) & (SLOTS - 1);
    expect_hit    = 1'b0;
    expect_choice = SEL_MISS;
    expect_bucket = '0;
    if (look_r[LAT-1]) begin
      if (usable(primaries[slot], i_live)) begin
        expect_hit    = 1'b1;
        expect_choice = SEL_PRIMARY;
        expect_bucket = primaries[slot];
      end else if (usable(backups[slot], i_live)) begin
        expect_hit    = 1'b1;
        expect_choice = SEL_BACKUP;
        expect_bucket = backups[slot];
      end else begin
        for (int t = 0; t < SLOTS; t++) begin
          if (!expect_hit && ((t & group_mask) == (slot & group_mask)) && usable(
                  primaries[t], i_live
              )) begin
            expect_hit    = 1'b1;
            expect_choice = SEL_FALLBACK;
            expect_bucket = primaries[t];
          end
        end
      end
    end
  end

  logic                          expect_hit_r;
  sel_choice_e                   expect_choice_r;
  logic        [ACTION_ID_W-1:0] expect_action_r;
  logic        [  AD_ADDR_W-1:0] expect_ad_addr_r;
  logic        [  RES_IDX_W-1:0] expect_res_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_hit_r     <= 1'b0;
      expect_choice_r  <= SEL_MISS;
      expect_action_r  <= '0;
      expect_ad_addr_r <= '0;
      expect_res_idx_r <= '0;
    end else begin
      expect_hit_r     <= expect_hit;
      expect_choice_r  <= expect_choice;
      expect_action_r  <= expect_hit ? expect_bucket.action : '0;
      expect_ad_addr_r <= expect_hit ? expect_bucket.ad_addr : '0;
      expect_res_idx_r <= expect_hit ? RES_IDX_W'(index_r[LAT-1]) : '0;
    end
  end

  a_sel_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_look || (o_row == index[SEL_IDX_W-1:SEL_SLOT_W]))
  else $error("pzl_select_sva: row %0d, bucket index %0d", o_row, index);

  a_sel_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hit == expect_hit_r)
  else $error("pzl_select_sva: hit %0b, expected %0b", o_hit, expect_hit_r);

  a_sel_choice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_choice == expect_choice_r)
  else $error("pzl_select_sva: choice %0d, expected %0d", o_choice, expect_choice_r);

  a_sel_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_action == expect_action_r) && (o_ad_addr == expect_ad_addr_r))
  else
    $error(
        "pzl_select_sva: action %0d at %0d, expected %0d at %0d",
        o_action,
        o_ad_addr,
        expect_action_r,
        expect_ad_addr_r
    );

  a_sel_res_idx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_res_idx == expect_res_idx_r)
  else $error("pzl_select_sva: resource index %0d, expected %0d", o_res_idx, expect_res_idx_r);

endmodule

bind pzl_select pzl_select_sva u_sva (.*);
