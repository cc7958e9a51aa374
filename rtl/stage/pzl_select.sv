module pzl_select
  import pzl_cfg_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // hash clock
    input  logic                    i_look,
    input  logic [            31:0] i_crc0,
    input  logic [            31:0] i_crc1,
    input  logic                    i_crc_sel,
    input  logic [SEL_WINDOW_W-1:0] i_window,
    input  logic [            31:0] i_desc,
    input  logic                    i_desc_valid,
    output logic [ EXACT_ROW_W-1:0] o_row,

    // compare clock
    input logic [EXACT_RAM_W-1:0] i_row0,
    input logic [EXACT_RAM_W-1:0] i_row1,
    input logic [  LIVE_BITS-1:0] i_live,

    // result select clock
    output logic                          o_hit,
    output sel_choice_e                   o_choice,
    output logic        [ACTION_ID_W-1:0] o_action,
    output logic        [  AD_ADDR_W-1:0] o_ad_addr,
    output logic        [  RES_IDX_W-1:0] o_res_idx
);

  localparam int unsigned SLOTS = SEL_BUCKETS_PER_ROW;
  localparam int unsigned FIELDS_W = ACTION_ID_W + AD_ADDR_W;

  typedef struct packed {
    logic [ACTION_ID_W-1:0] action;
    logic [AD_ADDR_W-1:0]   ad_addr;
  } fields_t;

  // bucket index from masks, hash clock
  logic [  SEL_SIZE_W-1:0] size;
  logic [   SEL_IDX_W-1:0] base;
  logic [   SEL_IDX_W-1:0] mask;
  logic [SEL_WINDOW_W-1:0] window;
  logic [            31:0] crc;
  logic [   SEL_IDX_W-1:0] hash;
  logic [   SEL_IDX_W-1:0] index;

  assign size = i_desc[SEL_DESC_SIZE_LSB+:SEL_SIZE_W];
  assign base = i_desc[SEL_IDX_W-1:0];

  // a size above 14 sets every mask bit, as 14 does
  always_comb begin
    for (int b = 0; b < SEL_IDX_W; b++) begin
      mask[b] = SEL_SIZE_W'(b) < size;
    end
  end

  assign window = (i_window > SEL_WINDOW_W'(SEL_WINDOW_MAX)) ? SEL_WINDOW_W'(SEL_WINDOW_MAX) :
      i_window;
  assign crc = i_crc_sel ? i_crc1 : i_crc0;
  assign hash = SEL_IDX_W'(crc >> window);
  assign index = (base & ~mask) | (hash & mask);
  assign o_row = index[SEL_IDX_W-1:SEL_SLOT_W];

  // descriptor bits outside size and base
  logic unused_desc;
  assign unused_desc = ^{i_desc[31:SEL_DESC_SIZE_LSB+SEL_SIZE_W],
                         i_desc[SEL_DESC_SIZE_LSB-1:SEL_IDX_W]};

  // carried to the compare clock while the way rows are read
  logic [1:0]                 look_r;
  logic [2:0][ SEL_IDX_W-1:0] index_r;
  logic [1:0][SEL_SLOT_W-1:0] slot_mask_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      look_r <= '0;
    end else begin
      look_r <= {look_r[0], i_look && i_desc_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    index_r     <= {index_r[1:0], index};
    slot_mask_r <= {slot_mask_r[0], mask[SEL_SLOT_W-1:0]};
  end

  // candidates, compare clock
  sel_bucket_t [     SLOTS-1:0] primaries;
  sel_bucket_t [     SLOTS-1:0] backups;
  logic                         primary_valid;
  logic        [LIVE_IDX_W-1:0] primary_live_idx;
  sel_bucket_t                  backup;
  logic        [SEL_SLOT_W-1:0] slot;
  logic        [     SLOTS-1:0] group;

  assign primaries        = i_row0;
  assign backups          = i_row1;
  assign slot             = index_r[1][SEL_SLOT_W-1:0];
  assign primary_valid    = primaries[slot].valid;
  assign primary_live_idx = primaries[slot].live_idx;
  assign backup           = backups[slot];

  // a group under eight buckets counts only its own slots of the row
  always_comb begin
    for (int t = 0; t < SLOTS; t++) begin
      group[t] = ((SEL_SLOT_W'(t) ^ slot) & ~slot_mask_r[1]) == '0;
    end
  end

  // liveness of both candidates and of every primary of the row, ten selects of the vector
  logic             primary_usable;
  logic             backup_usable;
  logic [SLOTS-1:0] fallback;

  assign primary_usable = look_r[1] && primary_valid && i_live[primary_live_idx];
  assign backup_usable  = look_r[1] && backup.valid && i_live[backup.live_idx];

  always_comb begin
    for (int t = 0; t < SLOTS; t++) begin
      fallback[t] = look_r[1] && group[t] && primaries[t].valid && i_live[primaries[t].live_idx];
    end
  end

  logic                primary_usable_r;
  logic                backup_usable_r;
  logic    [SLOTS-1:0] fallback_r;
  fields_t [SLOTS-1:0] slot_fields_r;
  fields_t             backup_fields_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      primary_usable_r <= 1'b0;
      backup_usable_r  <= 1'b0;
      fallback_r       <= '0;
    end else begin
      primary_usable_r <= primary_usable;
      backup_usable_r  <= backup_usable;
      fallback_r       <= fallback;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < SLOTS; t++) begin
      slot_fields_r[t] <= {primaries[t].action, primaries[t].ad_addr};
    end
    backup_fields_r <= {backup.action, backup.ad_addr};
  end

  // the reserved field is stored and read back by software only
  logic unused_reserved;
  always_comb begin
    unused_reserved = ^backup.reserved;
    for (int t = 0; t < SLOTS; t++) begin
      unused_reserved ^= ^primaries[t].reserved;
    end
  end

  // choice, result select clock
  logic                take_primary;
  logic                take_backup;
  logic                take_fallback;
  logic    [SLOTS-1:0] pick;
  fields_t             chosen;

  assign take_primary  = primary_usable_r;
  assign take_backup   = !primary_usable_r && backup_usable_r;
  assign take_fallback = !primary_usable_r && !backup_usable_r && (|fallback_r);

  // one-hot over the eight primaries and the backup
  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int t = 0; t < SLOTS; t++) begin
      pick[t] = (take_primary && (index_r[2][SEL_SLOT_W-1:0] == SEL_SLOT_W'(t))) ||
          (take_fallback && fallback_r[t] && !seen);
      seen = seen || fallback_r[t];
    end
    chosen = {FIELDS_W{take_backup}} & backup_fields_r;
    for (int t = 0; t < SLOTS; t++) begin
      chosen = chosen | ({FIELDS_W{pick[t]}} & slot_fields_r[t]);
    end
  end

  assign o_hit     = take_primary || take_backup || take_fallback;
  assign o_choice  = sel_choice_e'({take_backup || take_fallback, take_primary || take_fallback});
  assign o_action  = chosen.action;
  assign o_ad_addr = chosen.ad_addr;
  assign o_res_idx = {RES_IDX_W{o_hit}} & RES_IDX_W'(index_r[2]);

`ifndef SYNTHESIS
  if (SLOTS * SEL_BUCKET_W != EXACT_RAM_W) begin : g_row_check
    $error("pzl_select: a way row must hold exactly the eight buckets");
  end

  // checker copies of what the lookup read, and of its request
  sel_bucket_t [    SLOTS-1:0] primaries_q;
  sel_bucket_t [    SLOTS-1:0] backups_q;
  logic        [LIVE_BITS-1:0] live_q;
  logic        [          2:0] request_q;
  logic        [          2:0] desc_valid_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_q <= '0;
    end else begin
      request_q <= {request_q[1:0], i_look};
    end
    primaries_q  <= primaries;
    backups_q    <= backups;
    live_q       <= i_live;
    desc_valid_q <= {desc_valid_q[1:0], i_desc_valid};
  end

  logic [SEL_SLOT_W-1:0] slot_mask_q;

  always_ff @(posedge i_clk) begin
    slot_mask_q <= slot_mask_r[1];
  end

  logic        [SEL_SLOT_W-1:0] slot_q;
  logic        [     SLOTS-1:0] primary_live_q;
  logic        [     SLOTS-1:0] backup_live_q;
  logic                         primary_ok;
  logic                         backup_ok;
  logic                         fallback_ok;
  logic        [SEL_SLOT_W-1:0] lowest_q;
  sel_bucket_t                  chosen_q;

  always_comb begin
    slot_q = index_r[2][SEL_SLOT_W-1:0];
    for (int t = 0; t < SLOTS; t++) begin
      primary_live_q[t] = primaries_q[t].valid && live_q[primaries_q[t].live_idx];
      backup_live_q[t]  = backups_q[t].valid && live_q[backups_q[t].live_idx];
    end
    primary_ok  = primary_live_q[slot_q];
    backup_ok   = backup_live_q[slot_q];
    fallback_ok = 1'b0;
    lowest_q    = '0;
    for (int t = SLOTS - 1; t >= 0; t--) begin
      if (((SEL_SLOT_W'(t) & ~slot_mask_q) == (slot_q & ~slot_mask_q)) && primary_live_q[t]) begin
        fallback_ok = 1'b1;
        lowest_q    = SEL_SLOT_W'(t);
      end
    end
    unique case (o_choice)
      SEL_PRIMARY:  chosen_q = primaries_q[slot_q];
      SEL_BACKUP:   chosen_q = backups_q[slot_q];
      SEL_FALLBACK: chosen_q = primaries_q[lowest_q];
      default:      chosen_q = '0;
    endcase
  end

  logic unused_chosen;
  assign unused_chosen = ^chosen_q.reserved;

  logic lookup_q;
  assign lookup_q = request_q[2] && desc_valid_q[2];

  a_choice_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      o_choice
  ) && ((o_choice == SEL_MISS) == !o_hit))
  else $error("pzl_select: choice %0d with hit %0b", o_choice, o_hit);

  a_chosen_usable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hit |-> chosen_q.valid && live_q[chosen_q.live_idx] && (o_action == chosen_q.action) &&
      (o_ad_addr == chosen_q.ad_addr) && (o_res_idx == RES_IDX_W'(index_r[2])))
  else $error("pzl_select: chosen bucket not valid and live, or its fields differ");

  a_miss_none_usable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (lookup_q && !o_hit) |-> !primary_ok && !backup_ok && !fallback_ok)
  else $error("pzl_select: miss with a usable candidate");

  a_hit_needs_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hit |-> lookup_q)
  else $error("pzl_select: hit without a lookup and a valid descriptor");

  a_priority :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lookup_q |-> (primary_ok ? (o_choice == SEL_PRIMARY) :
                    backup_ok ? (o_choice == SEL_BACKUP) :
                    fallback_ok ? (o_choice == SEL_FALLBACK) : (o_choice == SEL_MISS)))
  else $error("pzl_select: choice %0d breaks the priority", o_choice);

  a_pick_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {pick, take_backup}
  ) && ((|{pick, take_backup}) == o_hit))
  else $error("pzl_select: bucket select not one-hot");
`endif

endmodule
