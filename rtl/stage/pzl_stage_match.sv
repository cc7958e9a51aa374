module pzl_stage_match
  import pzl_pkg::*;
  import pzl_phv_pkg::*;
  import pzl_cfg_pkg::*;
  import pzl_stage_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic         [       STAGE_IDX_W-1:0] i_stage_id,
    input  dependency_e                           i_dep,
    input  phv_t                                  i_entry_phv,
    input  slot_kind_e                            i_sel_kind,
    input  logic         [                   3:0] i_sel_next,
    // every position reads only its own fields of the tag, the slot and the bank
    /* verilator lint_off UNUSEDSIGNAL */
    input  stage_cfg_t                            i_entry_cfg,
    input  tag_t                                  i_hash_tag,
    input  body_t                                 i_hash_body,
    input  stage_cfg_t                            i_hash_cfg,
    input  tag_t                                  i_cmp_tag,
    input  body_t                                 i_cmp_body,
    input  tag_t                                  i_sel_tag,
    input  stage_cfg_t                            i_sel_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  tern_region_t [                   1:0] i_tern_region,
    input  logic         [                   3:0] i_prev_next_d6,
    input  logic         [                   3:0] i_prev_next_d8,
    input  logic         [         LIVE_BITS-1:0] i_live,
    output logic         [       EXACT_RAM_W-1:0] o_way_rdata,
    output logic         [     EXACT_ENTRY_W-1:0] o_stash_rdata,
    output logic         [$bits(tern_pair_t)-1:0] o_tern_rdata,
    output result_t                               o_result,
    output logic                                  o_run,
    output logic         [                   3:0] o_next_table,
    output logic                                  o_gw_bit
);

  localparam int unsigned STASH_IDX_W = $clog2(STASH_ENTRIES) + 1;
  localparam int unsigned KEY_LEN_W = $clog2(EXACT_KEY_BYTES) + 1;
  localparam int unsigned TERN_DATA_W = $bits(tern_pair_t);

  // key length above 16 counts as 16, and a ternary length above 40 as 40
  logic [      KEY_LEN_W-1:0] key_len;
  logic [EXACT_KEY_BYTES-1:0] byte_en;
  logic [ TERN_KEY_BYTES-1:0] tern_byte_en;

  assign key_len = (i_entry_cfg.key_len > 5'(EXACT_KEY_BYTES)) ? KEY_LEN_W'(EXACT_KEY_BYTES) :
      KEY_LEN_W'(i_entry_cfg.key_len);

  always_comb begin
    for (int j = 0; j < EXACT_KEY_BYTES; j++) begin
      byte_en[j] = KEY_LEN_W'(j) < key_len;
    end
    for (int j = 0; j < TERN_KEY_BYTES; j++) begin
      tern_byte_en[j] = TERN_KEY_LEN_W'(j) < i_entry_cfg.tern_len;
    end
  end

  // key crossbars, match clocks 0 and 1
  logic [EXACT_KEY_W-1:0] key_m2;
  logic [EXACT_KEY_W-1:0] key_m3_r;
  logic [EXACT_KEY_W-1:0] key_m4_r;
  logic [ TERN_KEY_W-1:0] tern_key_m2;

  pzl_key_xbar #(
      .KEY_BYTES(EXACT_KEY_BYTES)
  ) u_exact_xbar (
      .i_clk     (i_clk),
      .i_phv_data(i_entry_phv.data),
      .i_sel     (i_entry_cfg.key_sel),
      .i_byte_en (byte_en),
      .o_key     (key_m2)
  );

  pzl_key_xbar #(
      .KEY_BYTES(TERN_KEY_BYTES)
  ) u_tern_xbar (
      .i_clk     (i_clk),
      .i_phv_data(i_entry_phv.data),
      .i_sel     (i_entry_cfg.tern_sel),
      .i_byte_en (tern_byte_en),
      .o_key     (tern_key_m2)
  );

  // gateway, container selects on entry and outcome at position 3
  logic gw_skip_m3;
  logic gw_bit_m3;

  pzl_gateway u_gateway (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_phv  (i_entry_phv),
      .i_cfg  (i_entry_cfg.gw),
      .o_skip (gw_skip_m3),
      .o_bit  (gw_bit_m3)
  );

  // selector descriptor, read on entry as the gateway reads its containers
  logic [31:0] desc_m0;
  logic        desc_valid_m0;
  logic [31:0] desc_m1_r;
  logic [31:0] desc_m2_r;
  logic        desc_valid_m1_r;
  logic        desc_valid_m2_r;

  pzl_cont_read u_desc_read (
      .i_phv  (i_entry_phv),
      .i_sel  (i_entry_cfg.sel_desc),
      .o_value(desc_m0),
      .o_valid(desc_valid_m0)
  );

  always_ff @(posedge i_clk) begin
    desc_m1_r       <= desc_m0;
    desc_m2_r       <= desc_m1_r;
    desc_valid_m1_r <= desc_valid_m0;
    desc_valid_m2_r <= desc_valid_m1_r;
  end

  // hash, match clock 2; the row takes the low bits, the selector a window of all 32
  localparam int unsigned CRC_W = 32;

  logic [      CRC_W-1:0] crc0;
  logic [      CRC_W-1:0] crc1;
  logic [EXACT_ROW_W-1:0] row0_m2;
  logic [EXACT_ROW_W-1:0] row1_m2;

  pzl_hash #(
      .POLY (HASH_POLY0),
      .IN_W (EXACT_KEY_W),
      .OUT_W(CRC_W)
  ) u_hash0 (
      .i_data(key_m2 ^ {(EXACT_KEY_W / 32) {i_hash_cfg.seed0}}),
      .o_crc (crc0)
  );

  pzl_hash #(
      .POLY (HASH_POLY1),
      .IN_W (EXACT_KEY_W),
      .OUT_W(CRC_W)
  ) u_hash1 (
      .i_data(key_m2 ^ {(EXACT_KEY_W / 32) {i_hash_cfg.seed1}}),
      .o_crc (crc1)
  );

  assign row0_m2 = (crc0[EXACT_ROW_W-1:0] & i_hash_cfg.row_mask0) | i_hash_cfg.row_base0;
  assign row1_m2 = (crc1[EXACT_ROW_W-1:0] & i_hash_cfg.row_mask1) | i_hash_cfg.row_base1;

  always_ff @(posedge i_clk) begin
    key_m3_r <= key_m2;
    key_m4_r <= key_m3_r;
  end

  // A selector lookup reads both ways at its bucket row through the exact lookup's request
  // register, so it meets no other access of the ways.
  logic                   select_m2;
  logic [EXACT_ROW_W-1:0] select_row_m2;
  logic [EXACT_ROW_W-1:0] way_row0_m2;
  logic [EXACT_ROW_W-1:0] way_row1_m2;
  logic [EXACT_RAM_W-1:0] way_row0_m4;
  logic [EXACT_RAM_W-1:0] way_row1_m4;

  assign select_m2   = i_hash_tag.select;
  assign way_row0_m2 = select_m2 ? select_row_m2 : row0_m2;
  assign way_row1_m2 = select_m2 ? select_row_m2 : row1_m2;

  // exact match, ram request at match clock 2 and access at 3
  logic                     exact_hit;
  logic [  ACTION_ID_W-1:0] exact_action;
  logic [    AD_ADDR_W-1:0] exact_ad_addr;
  logic [    RES_IDX_W-1:0] exact_res_idx;
  logic [    EXACT_ROW_W:0] way_addr;
  logic [  EXACT_RAM_W-1:0] way_wdata;
  logic [  STASH_IDX_W-1:0] stash_idx;
  logic [EXACT_ENTRY_W-1:0] stash_wdata;

  assign way_addr    = i_hash_body.ctrl.addr[EXACT_ROW_W:0];
  assign way_wdata   = i_hash_body.phv.data[EXACT_RAM_W-1:0];
  assign stash_idx   = i_cmp_body.ctrl.addr[STASH_IDX_W-1:0];
  assign stash_wdata = i_cmp_body.phv.data[EXACT_ENTRY_W-1:0];

  pzl_exact u_exact (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_look       (i_hash_tag.lookup || select_m2),
      .i_row0       (way_row0_m2),
      .i_row1       (way_row1_m2),
      .i_way_ctrl   (i_hash_tag.way),
      .i_way_sel    (way_addr[EXACT_ROW_W]),
      .i_way_row    (way_addr[EXACT_ROW_W-1:0]),
      .i_way_write  (i_hash_tag.write),
      .i_way_clear  (i_hash_tag.clear),
      .i_way_wdata  (way_wdata),
      .i_init       (i_hash_tag.init_way),
      .i_key        (key_m4_r),
      .i_bank       (i_cmp_tag.bank),
      .i_stash_ctrl (i_cmp_tag.stash),
      .i_stash_idx  (stash_idx),
      .i_stash_write(i_cmp_tag.write),
      .i_stash_clear(i_cmp_tag.clear),
      .i_stash_wdata(stash_wdata),
      .o_way_rdata  (o_way_rdata),
      .o_stash_rdata(o_stash_rdata),
      .o_row0       (way_row0_m4),
      .o_row1       (way_row1_m4),
      .o_hit        (exact_hit),
      .o_action     (exact_action),
      .o_ad_addr    (exact_ad_addr),
      .o_res_idx    (exact_res_idx)
  );

  // selector, index at position 2, liveness at 4 and choice at 5
  logic                          select_hit;
  sel_choice_e                   select_choice;
  logic        [ACTION_ID_W-1:0] select_action;
  logic        [  AD_ADDR_W-1:0] select_ad_addr;
  logic        [  RES_IDX_W-1:0] select_res_idx;

  pzl_select u_select (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_look      (select_m2),
      .i_crc0      (crc0),
      .i_crc1      (crc1),
      .i_crc_sel   (i_hash_cfg.sel_crc),
      .i_window    (i_hash_cfg.sel_window),
      .i_desc      (desc_m2_r),
      .i_desc_valid(desc_valid_m2_r),
      .o_row       (select_row_m2),
      .i_row0      (way_row0_m4),
      .i_row1      (way_row1_m4),
      .i_live      (i_live),
      .o_hit       (select_hit),
      .o_choice    (select_choice),
      .o_action    (select_action),
      .o_ad_addr   (select_ad_addr),
      .o_res_idx   (select_res_idx)
  );

  // the choice is seen by the checkers and cover points only
  logic unused_select_choice;
  assign unused_select_choice = ^select_choice;

  // ternary match, compare at position 2 and result at 5
  logic         tern_hit;
  tern_action_t tern_act;

  pzl_ternary u_ternary (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_look      (i_hash_tag.tern_look),
      .i_bank      (i_hash_tag.bank),
      .i_chained   (i_hash_tag.chained),
      .i_key       (tern_key_m2),
      .i_ctrl      (i_hash_tag.tern),
      .i_ctrl_pair (i_hash_tag.tern_pair),
      .i_ctrl_idx  (i_hash_body.ctrl.addr[TERN_IDX_W-1:0]),
      .i_ctrl_write(i_hash_tag.write),
      .i_ctrl_read (i_hash_tag.read),
      .i_ctrl_clear(i_hash_tag.clear),
      .i_ctrl_wdata(i_hash_body.phv.data[TERN_DATA_W-1:0]),
      .i_init      (i_hash_tag.init_tern),
      .i_init_row  (i_hash_body.ctrl.addr[TERN_IDX_W-1:0]),
      .i_region    (i_tern_region),
      .o_hit       (tern_hit),
      .o_act       (tern_act),
      .o_ctrl_rdata(o_tern_rdata)
  );

  // gateway outcome carried to result select and the predicates
  logic gw_skip_r[ POS_CMP:POS_SEL];
  logic gw_bit_r [POS_CMP:POS_VLIW];

  always_ff @(posedge i_clk) begin
    gw_skip_r[POS_CMP] <= gw_skip_m3;
    gw_bit_r[POS_CMP]  <= gw_bit_m3;
    for (int p = POS_CMP + 1; p <= POS_SEL; p++) begin
      gw_skip_r[p] <= gw_skip_r[p-1];
    end
    for (int p = POS_CMP + 1; p <= POS_VLIW; p++) begin
      gw_bit_r[p] <= gw_bit_r[p-1];
    end
  end

  assign o_gw_bit = gw_bit_r[POS_VLIW];

  // result select
  logic          exact_hit_m5;
  logic          tern_hit_m5;
  logic          select_hit_m5;
  logic          hit_m5;
  logic    [3:0] next_in;
  logic          named_m5;
  logic          skip_m5;
  logic          run_m5;
  logic    [3:0] hit_next_m5;
  result_t       result_m5;
  logic    [3:0] next_table_m5;

  assign exact_hit_m5 = i_sel_tag.lookup && exact_hit;
  assign tern_hit_m5 = i_sel_tag.tern_look && tern_hit;
  assign select_hit_m5 = i_sel_tag.select && select_hit;
  assign hit_m5 = exact_hit_m5 || tern_hit_m5 || select_hit_m5;

  // next table after stage k - 1, from the tap that lines up with this clock
  always_comb begin
    unique case (i_dep)
      DEP_ACTION: next_in = i_prev_next_d8;
      DEP_NONE:   next_in = i_prev_next_d6;
      default:    next_in = i_sel_next;
    endcase
  end

  assign named_m5 = i_sel_tag.pkt && i_sel_cfg.enable && (next_in == 4'(i_stage_id));
  assign skip_m5  = named_m5 && gw_skip_r[POS_SEL];
  assign run_m5   = named_m5 && !gw_skip_r[POS_SEL];

  always_comb begin
    result_m5.hit = hit_m5;
    hit_next_m5   = i_sel_cfg.hit_next;
    if (exact_hit_m5) begin
      result_m5.action  = exact_action;
      result_m5.ad_addr = exact_ad_addr;
      result_m5.res_idx = exact_res_idx;
    end else if (tern_hit_m5) begin
      result_m5.action  = tern_act.action;
      result_m5.ad_addr = tern_act.ad_addr;
      result_m5.res_idx = tern_act.res_idx;
      if (tern_act.next_en) begin
        hit_next_m5 = tern_act.next_table;
      end
    end else if (select_hit_m5) begin
      result_m5.action  = select_action;
      result_m5.ad_addr = select_ad_addr;
      result_m5.res_idx = select_res_idx;
    end else begin
      result_m5.action  = i_sel_cfg.miss_action;
      result_m5.ad_addr = i_sel_cfg.miss_ad_addr;
      result_m5.res_idx = i_sel_cfg.miss_res_idx;
    end

    // taken by packets only
    if (run_m5) begin
      next_table_m5 = hit_m5 ? hit_next_m5 : i_sel_cfg.miss_next;
    end else if (skip_m5) begin
      next_table_m5 = i_sel_cfg.gw.skip_next;
    end else begin
      next_table_m5 = next_in;
    end
  end

  assign o_result     = result_m5;
  assign o_run        = run_m5;
  assign o_next_table = next_table_m5;

  // the ternary entry's own valid bit is not used
  logic unused_tern_valid;
  assign unused_tern_valid = tern_act.valid;

`ifndef SYNTHESIS
  // a stage that does not run changes no container and no state
  a_run_named :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      run_m5 |-> (i_sel_kind == SLOT_PKT) && named_m5 && !skip_m5)
  else $error("pzl_stage %0d: run without its next table", i_stage_id);
  a_not_run_keeps_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_sel_tag.pkt && !named_m5) |-> (next_table_m5 == next_in))
  else $error("pzl_stage %0d: packet that does not run changed its next table", i_stage_id);
  a_one_lookup_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hash_tag.select |-> !i_hash_tag.lookup && !i_hash_tag.tern_look)
  else $error("pzl_stage %0d: selector lookup decoded with another kind", i_stage_id);
  a_lookup_started :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_m5 |-> i_sel_tag.may_run)
  else $error("pzl_stage %0d: packet runs without a lookup", i_stage_id);
`endif

endmodule
