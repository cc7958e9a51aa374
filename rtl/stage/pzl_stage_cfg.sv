module pzl_stage_cfg
  import pzl_pkg::*;
  import pzl_phv_pkg::*;
  import pzl_cfg_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic       [STAGE_IDX_W-1:0] i_stage_id,
    input  ring_t                        i_ring,
    output ring_t                        o_ring,
    input  logic                         i_flip,
    output stage_cfg_t                   o_cfg0,
    output stage_cfg_t                   o_cfg1,
    output logic                         o_active,
    output logic       [            1:0] o_dependency,
    output logic       [  LIVE_BITS-1:0] o_live
);

  localparam int unsigned OFFSET_W = 12;
  localparam logic [OFFSET_W-1:0] KEY_SEL_END = SREG_EXACT_KEY_SEL + OFFSET_W'(4 * EXACT_KEY_BYTES);
  localparam logic [OFFSET_W-1:0] TERN_SEL_END = SREG_TERN_KEY_SEL + OFFSET_W'(4 * TERN_KEY_BYTES);
  localparam logic [OFFSET_W-1:0] GW_CMP_END = SREG_GW_CMP + OFFSET_W'(16 * GW_CMPS);
  localparam int unsigned MAP_PER_WORD = 4;
  localparam logic [OFFSET_W-1:0] ACTION_MAP_END = SREG_ACTION_MAP +
      OFFSET_W'(4 * NUM_ACTIONS / MAP_PER_WORD);
  localparam logic [OFFSET_W-1:0] SALU_END = SREG_SALU + OFFSET_W'(64 * NUM_SALU);
  localparam logic [OFFSET_W-1:0] LIVE_END = SREG_LIVE + OFFSET_W'(4 * LIVE_WORDS);
  localparam int unsigned LIVE_WORD_W = $clog2(LIVE_WORDS);

  // a packed pair, so that synthesis keeps both banks as registers rather than a memory
  stage_cfg_t [         1:0] bank_r;
  logic                      active_r;
  logic       [         1:0] dependency_r;
  ring_t                     ring_r;

  logic                      in_unit;
  logic       [OFFSET_W-1:0] offset;
  logic                      banked;
  logic                      banked_known;
  logic       [        31:0] banked_rdata;
  stage_cfg_t                shadow;
  stage_cfg_t                shadow_nxt;
  ring_t                     ring_nxt;

  // this stage's 4 KB unit of the ring address map
  localparam int unsigned UNIT_W = RING_ADDR_W - OFFSET_W;

  logic [UNIT_W-1:0] unit_index;

  assign unit_index = UNIT_W'(STAGE_BASE >> OFFSET_W) + UNIT_W'(i_stage_id) * UNIT_W'(STAGE_STRIDE >> OFFSET_W);
  assign in_unit = i_ring.valid && (i_ring.addr[RING_ADDR_W-1:OFFSET_W] == unit_index);
  // byte lanes are ignored, as on the control port
  assign offset = {i_ring.addr[OFFSET_W-1:2], 2'b00};
  assign banked = offset < SREG_BANKED_END;
  assign shadow = bank_r[!active_r];

  // liveness words, not banked
  logic [ LIVE_WORDS-1:0][31:0] live_r;
  logic                         live_hit;
  logic [LIVE_WORD_W-1:0]       live_word;

  assign live_hit  = (offset >= SREG_LIVE) && (offset < LIVE_END);
  assign live_word = offset[2+:LIVE_WORD_W];

  // banked register decode
  always_comb begin
    int unsigned sel_idx;
    int unsigned tern_idx;
    int unsigned cmp_idx;
    int unsigned map_idx;
    int unsigned salu_idx;
    int unsigned instr_idx;
    logic [6:2] salu_offset;
    banked_known = 1'b1;
    banked_rdata = '0;
    shadow_nxt   = shadow;
    sel_idx      = 32'(offset[5:2]);
    tern_idx     = (32'(offset) - 32'(SREG_TERN_KEY_SEL)) >> 2;
    cmp_idx      = 32'(offset[5:4]);
    map_idx      = 32'(offset[4:2]);
    salu_offset  = offset[6:2] - SREG_SALU[6:2];
    salu_idx     = 32'(salu_offset[6]);
    instr_idx    = 32'(salu_offset[5:4]);
    unique case (offset)
      SREG_TABLE_CTRL: begin
        banked_rdata[0] = shadow.enable;
        banked_rdata[MATCH_KIND_W:1] = shadow.kind;
        shadow_nxt.enable = i_ring.data[0];
        shadow_nxt.kind = match_kind_e'(i_ring.data[MATCH_KIND_W:1]);
      end
      SREG_EXACT_KEY: begin
        banked_rdata[4:0]  = shadow.key_len;
        shadow_nxt.key_len = i_ring.data[4:0];
      end
      SREG_NEXT_TABLE: begin
        banked_rdata[3:0]    = shadow.hit_next;
        banked_rdata[7:4]    = shadow.miss_next;
        shadow_nxt.hit_next  = i_ring.data[3:0];
        shadow_nxt.miss_next = i_ring.data[7:4];
      end
      SREG_MISS_ACTION: begin
        banked_rdata[ACTION_ID_W-1:0] = shadow.miss_action;
        banked_rdata[8+:AD_ADDR_W]    = shadow.miss_ad_addr;
        shadow_nxt.miss_action        = i_ring.data[ACTION_ID_W-1:0];
        shadow_nxt.miss_ad_addr       = i_ring.data[8+:AD_ADDR_W];
      end
      SREG_MISS_RESOURCE: begin
        banked_rdata[RES_IDX_W-1:0] = shadow.miss_res_idx;
        shadow_nxt.miss_res_idx     = i_ring.data[RES_IDX_W-1:0];
      end
      SREG_HASH_SEED0: begin
        banked_rdata     = shadow.seed0;
        shadow_nxt.seed0 = i_ring.data;
      end
      SREG_HASH_SEED1: begin
        banked_rdata     = shadow.seed1;
        shadow_nxt.seed1 = i_ring.data;
      end
      SREG_WAY0_ROWS: begin
        banked_rdata[EXACT_ROW_W-1:0] = shadow.row_mask0;
        banked_rdata[16+:EXACT_ROW_W] = shadow.row_base0;
        shadow_nxt.row_mask0          = i_ring.data[EXACT_ROW_W-1:0];
        shadow_nxt.row_base0          = i_ring.data[16+:EXACT_ROW_W];
      end
      SREG_WAY1_ROWS: begin
        banked_rdata[EXACT_ROW_W-1:0] = shadow.row_mask1;
        banked_rdata[16+:EXACT_ROW_W] = shadow.row_base1;
        shadow_nxt.row_mask1          = i_ring.data[EXACT_ROW_W-1:0];
        shadow_nxt.row_base1          = i_ring.data[16+:EXACT_ROW_W];
      end
      SREG_TERN_KEY: begin
        banked_rdata[TERN_KEY_LEN_W-1:0] = shadow.tern_len;
        shadow_nxt.tern_len              = i_ring.data[TERN_KEY_LEN_W-1:0];
      end
      SREG_TERN_RANGE: begin
        banked_rdata[TERN_RANGE_FIRST_LSB+:TERN_RANGE_W] = shadow.tern_first;
        banked_rdata[TERN_RANGE_COUNT_LSB+:TERN_RANGE_W] = shadow.tern_count;
        banked_rdata[TERN_RANGE_CLIPPED_BIT] =
            tern_clipped(tern_region_of(shadow.tern_len, shadow.tern_first, shadow.tern_count));
        shadow_nxt.tern_first = i_ring.data[TERN_RANGE_FIRST_LSB+:TERN_RANGE_W];
        shadow_nxt.tern_count = i_ring.data[TERN_RANGE_COUNT_LSB+:TERN_RANGE_W];
      end
      SREG_SELECT: begin
        banked_rdata[CONT_IDX_W-1:0]   = shadow.sel_desc;
        banked_rdata[8]                = shadow.sel_crc;
        banked_rdata[16+:SEL_WINDOW_W] = shadow.sel_window;
        shadow_nxt.sel_desc            = i_ring.data[CONT_IDX_W-1:0];
        shadow_nxt.sel_crc             = i_ring.data[8];
        shadow_nxt.sel_window          = i_ring.data[16+:SEL_WINDOW_W];
      end
      SREG_GW_CTRL: begin
        banked_rdata[0]         = shadow.gw.enable;
        banked_rdata[7:4]       = shadow.gw.skip_next;
        shadow_nxt.gw.enable    = i_ring.data[0];
        shadow_nxt.gw.skip_next = i_ring.data[7:4];
      end
      SREG_GW_TABLE: begin
        banked_rdata             = shadow.gw.table_bits;
        shadow_nxt.gw.table_bits = i_ring.data;
      end
      default: begin
        if (offset >= SREG_EXACT_KEY_SEL && offset < KEY_SEL_END) begin
          banked_rdata[PHV_BYTE_IDX_W-1:0] = shadow.key_sel[sel_idx];
          shadow_nxt.key_sel[sel_idx]      = i_ring.data[PHV_BYTE_IDX_W-1:0];
        end else if (offset >= SREG_TERN_KEY_SEL && offset < TERN_SEL_END) begin
          for (int j = 0; j < TERN_KEY_BYTES; j++) begin
            if (tern_idx == j) begin
              banked_rdata[PHV_BYTE_IDX_W-1:0] = shadow.tern_sel[j];
              shadow_nxt.tern_sel[j]           = i_ring.data[PHV_BYTE_IDX_W-1:0];
            end
          end
        end else if (offset >= SREG_GW_CMP && offset < GW_CMP_END) begin
          unique case (offset[3:2])
            2'd0: begin
              banked_rdata[7:0]                 = shadow.gw.cmp[cmp_idx].a_sel;
              banked_rdata[15:8]                = shadow.gw.cmp[cmp_idx].b_sel;
              banked_rdata[18:16]               = shadow.gw.cmp[cmp_idx].op;
              banked_rdata[19]                  = shadow.gw.cmp[cmp_idx].b_cont;
              shadow_nxt.gw.cmp[cmp_idx].a_sel  = i_ring.data[7:0];
              shadow_nxt.gw.cmp[cmp_idx].b_sel  = i_ring.data[15:8];
              shadow_nxt.gw.cmp[cmp_idx].op     = gw_op_e'(i_ring.data[18:16]);
              shadow_nxt.gw.cmp[cmp_idx].b_cont = i_ring.data[19];
            end
            2'd1: begin
              banked_rdata                    = shadow.gw.cmp[cmp_idx].mask;
              shadow_nxt.gw.cmp[cmp_idx].mask = i_ring.data;
            end
            2'd2: begin
              banked_rdata                        = shadow.gw.cmp[cmp_idx].constant;
              shadow_nxt.gw.cmp[cmp_idx].constant = i_ring.data;
            end
            default: banked_known = 1'b0;
          endcase
        end else if (offset >= SREG_ACTION_MAP && offset < ACTION_MAP_END) begin
          for (int i = 0; i < MAP_PER_WORD; i++) begin
            banked_rdata[8*i+:8] = shadow.action_map[MAP_PER_WORD*map_idx+i];
            shadow_nxt.action_map[MAP_PER_WORD*map_idx+i] = i_ring.data[8*i+:8];
          end
        end else if (offset >= SREG_SALU && offset < SALU_END) begin
          unique case (salu_offset[3:2])
            2'd0: begin
              banked_rdata = shadow.salu[salu_idx][instr_idx].ctrl;
              shadow_nxt.salu[salu_idx][instr_idx].ctrl = i_ring.data;
            end
            2'd1: begin
              banked_rdata = shadow.salu[salu_idx][instr_idx].const0;
              shadow_nxt.salu[salu_idx][instr_idx].const0 = i_ring.data;
            end
            2'd2: begin
              banked_rdata = shadow.salu[salu_idx][instr_idx].const1;
              shadow_nxt.salu[salu_idx][instr_idx].const1 = i_ring.data;
            end
            default: begin
              banked_rdata[7:0] = shadow.salu[salu_idx][instr_idx].operand;
              banked_rdata[15:8] = shadow.salu[salu_idx][instr_idx].out_cont;
              shadow_nxt.salu[salu_idx][instr_idx].operand = i_ring.data[7:0];
              shadow_nxt.salu[salu_idx][instr_idx].out_cont = i_ring.data[15:8];
            end
          endcase
        end else begin
          banked_known = 1'b0;
        end
      end
    endcase
  end

  // ring answer
  always_comb begin
    ring_nxt = i_ring;
    if (in_unit) begin
      if (banked) begin
        if (banked_known) begin
          ring_nxt.ack = 1'b1;
          if (!i_ring.write) begin
            ring_nxt.data = banked_rdata;
          end
        end
      end else if (offset == SREG_DEPENDENCY) begin
        ring_nxt.ack = 1'b1;
        if (!i_ring.write) begin
          ring_nxt.data = {30'd0, dependency_r};
        end
      end else if (offset == SREG_STATUS && !i_ring.write) begin
        ring_nxt.ack  = 1'b1;
        ring_nxt.data = {31'd0, active_r};
      end else if (live_hit) begin
        ring_nxt.ack = 1'b1;
        if (!i_ring.write) begin
          ring_nxt.data = live_r[live_word];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_r[0]    <= '0;
      bank_r[1]    <= '0;
      active_r     <= 1'b0;
      dependency_r <= 2'd0;
      live_r       <= '0;
      ring_r       <= '0;
    end else begin
      ring_r <= ring_nxt;
      if (in_unit && i_ring.write && banked && banked_known) begin
        bank_r[!active_r] <= shadow_nxt;
      end
      if (in_unit && i_ring.write && offset == SREG_DEPENDENCY) begin
        dependency_r <= i_ring.data[1:0];
      end
      if (in_unit && i_ring.write && live_hit) begin
        live_r[live_word] <= i_ring.data;
      end
      if (i_flip) begin
        active_r <= !active_r;
      end
    end
  end

  assign o_ring       = ring_r;
  assign o_cfg0       = bank_r[0];
  assign o_cfg1       = bank_r[1];
  assign o_active     = active_r;
  assign o_dependency = dependency_r;
  assign o_live       = live_r;

`ifndef SYNTHESIS
  if ((STAGE_BASE[OFFSET_W-1:0] != '0) || (STAGE_STRIDE[OFFSET_W-1:0] != '0)) begin : g_unit_check
    $error("pzl_stage_cfg: stage registers must start on a 4 KB unit");
  end
  if (SREG_LIVE[LIVE_WORD_W+1:0] != '0) begin : g_live_check
    $error("pzl_stage_cfg: the liveness words must start on a boundary of their block");
  end

  a_ring_passes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ##1 o_ring.valid == $past(i_ring.valid))
  else $error("pzl_stage_cfg: ring transaction lost or invented");
  a_ack_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ring.valid && i_ring.ack |=> o_ring.ack)
  else $error("pzl_stage_cfg: ring ack dropped");
`endif

endmodule
