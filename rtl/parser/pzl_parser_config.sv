module pzl_parser_config
  import pzl_pkg::*;
  import pzl_phv_pkg::*;
  import pzl_cfg_pkg::*;
  import pzl_parser_pkg::*;
#(
    parameter int unsigned ENTRIES = PARSER_ENTRIES
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  ring_t                              i_ring,
    output ring_t                              o_ring,
    output logic          [PARSER_STATE_W-1:0] o_start_state,
    output logic          [               7:0] o_start_la_off,
    output parser_entry_t [       ENTRIES-1:0] o_entries,
    output step_t         [       ENTRIES-1:0] o_steps
);

  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned WORD_IDX_W = $clog2(PARSER_ENTRY_WORDS);
  localparam int unsigned EXTRACT_IDX_W = $clog2(PARSER_EXTRACTS);

  // register decode
  logic                  unit_hit;
  logic [          11:0] reg_offset;
  logic                  cfg_hit;
  logic                  staging_hit;
  logic                  commit_hit;
  logic                  load_hit;
  logic [WORD_IDX_W-1:0] word_idx;
  logic [   ENTRY_W-1:0] entry_idx;

  assign unit_hit    = i_ring.valid && (i_ring.addr[RING_ADDR_W-1:12] == PARSER_BASE[RING_ADDR_W-1:12]);
  assign reg_offset = i_ring.addr[11:0];
  assign cfg_hit = unit_hit && (reg_offset == PREG_CFG);
  assign staging_hit = unit_hit && (reg_offset >= PREG_STAGING)
      && (reg_offset < PREG_STAGING + 12'(4 * PARSER_ENTRY_WORDS)) && (reg_offset[1:0] == 2'd0);
  assign commit_hit = unit_hit && (reg_offset == PREG_COMMIT);
  assign load_hit = unit_hit && (reg_offset == PREG_LOAD);
  assign word_idx = WORD_IDX_W'((reg_offset - PREG_STAGING) >> 2);
  assign entry_idx = i_ring.data[ENTRY_W-1:0];

  // staged entry
  parser_entry_t staging_r;
  parser_entry_t staging_nxt;
  logic [31:0] staging_word;

  function automatic logic [31:0] entry_word(parser_entry_t entry, logic [WORD_IDX_W-1:0] idx);
    logic [31:0] word;
    word = '0;
    case (idx)
      0: word = entry.la_value;
      1: word = entry.la_mask;
      2: begin
        word[31]   = entry.valid;
        word[15:8] = entry.state_mask;
        word[7:0]  = entry.state_value;
      end
      3: begin
        word[24]    = entry.done;
        word[23:16] = entry.next_la_off;
        word[15:8]  = entry.advance;
        word[7:0]   = entry.next_state;
      end
      default: begin
        word[31]   = entry.extract[EXTRACT_IDX_W'(idx-4)].enable;
        word[15:8] = entry.extract[EXTRACT_IDX_W'(idx-4)].cont;
        word[7:0]  = entry.extract[EXTRACT_IDX_W'(idx-4)].offset;
      end
    endcase
    return word;
  endfunction

  assign staging_word = entry_word(staging_r, word_idx);

  // entry store
  logic          [      ENTRIES-1:0]                    entry_valid_r;
  logic          [      ENTRIES-1:0]                    entry_written_r;
  // packed, because every entry is read in every clock and the store is flops
  parser_entry_t [      ENTRIES-1:0]                    entry_data_r;
  logic          [      ENTRIES-1:0][EXTRACT_END_W-1:0] extract_end_r;
  parser_entry_t                                        loaded;
  logic          [EXTRACT_END_W-1:0]                    staging_end;

  // a commit writes the match fields first and the action fields one clock later, because an
  // engine compares in one clock and selects the action row in the next; every transition then
  // sees one whole entry
  logic                                                 act_pending_r;
  logic          [      ENTRY_W-1:0]                    act_idx_r;
  parser_entry_t                                        act_entry_r;
  logic          [EXTRACT_END_W-1:0]                    act_end_r;

  // an entry never committed since reset loads as zero
  always_comb begin
    loaded = entry_written_r[entry_idx] ? entry_data_r[entry_idx] : '0;
    if (act_pending_r && (act_idx_r == entry_idx)) begin
      loaded = act_entry_r;
    end
    loaded.valid = entry_valid_r[entry_idx];
  end

  // furthest byte the staged extractions reach
  always_comb begin
    staging_end = '0;
    for (int j = 0; j < PARSER_EXTRACTS; j++) begin
      logic [EXTRACT_END_W-1:0] reach;
      reach = EXTRACT_END_W'(staging_r.extract[j].offset) +
          EXTRACT_END_W'(cont_bytes(staging_r.extract[j].cont));
      if (staging_r.extract[j].enable && (32'(staging_r.extract[j].cont) < NUM_CONT) &&
          (reach > staging_end)) begin
        staging_end = reach;
      end
    end
  end

  always_comb begin
    staging_nxt = staging_r;
    if (staging_hit && i_ring.write) begin
      case (word_idx)
        0: staging_nxt.la_value = i_ring.data;
        1: staging_nxt.la_mask = i_ring.data;
        2: begin
          staging_nxt.valid       = i_ring.data[31];
          staging_nxt.state_mask  = i_ring.data[15:8];
          staging_nxt.state_value = i_ring.data[7:0];
        end
        3: begin
          staging_nxt.done        = i_ring.data[24];
          staging_nxt.next_la_off = i_ring.data[23:16];
          staging_nxt.advance     = i_ring.data[15:8];
          staging_nxt.next_state  = i_ring.data[7:0];
        end
        default: begin
          staging_nxt.extract[EXTRACT_IDX_W'(word_idx-4)].enable = i_ring.data[31];
          staging_nxt.extract[EXTRACT_IDX_W'(word_idx-4)].cont   = i_ring.data[15:8];
          staging_nxt.extract[EXTRACT_IDX_W'(word_idx-4)].offset = i_ring.data[7:0];
        end
      endcase
    end else if (load_hit && i_ring.write) begin
      staging_nxt = loaded;
    end
  end

  // start state and lookahead offset
  logic [15:0] cfg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r           <= '0;
      staging_r       <= '0;
      entry_valid_r   <= '0;
      entry_written_r <= '0;
      act_pending_r   <= 1'b0;
    end else begin
      act_pending_r <= commit_hit && i_ring.write;
      staging_r <= staging_nxt;
      if (cfg_hit && i_ring.write) begin
        cfg_r <= i_ring.data[15:0];
      end
      if (commit_hit && i_ring.write) begin
        entry_valid_r[entry_idx]   <= staging_r.valid;
        entry_written_r[entry_idx] <= 1'b1;
      end
    end
  end

  // entry fields sit behind the valid bits and need no reset
  always_ff @(posedge i_clk) begin
    if (commit_hit && i_ring.write) begin
      entry_data_r[entry_idx].valid       <= staging_r.valid;
      entry_data_r[entry_idx].state_value <= staging_r.state_value;
      entry_data_r[entry_idx].state_mask  <= staging_r.state_mask;
      entry_data_r[entry_idx].la_value    <= staging_r.la_value;
      entry_data_r[entry_idx].la_mask     <= staging_r.la_mask;
      act_idx_r                           <= entry_idx;
      act_entry_r                         <= staging_r;
      act_end_r                           <= staging_end;
    end
    if (act_pending_r) begin
      entry_data_r[act_idx_r].next_state  <= act_entry_r.next_state;
      entry_data_r[act_idx_r].advance     <= act_entry_r.advance;
      entry_data_r[act_idx_r].next_la_off <= act_entry_r.next_la_off;
      entry_data_r[act_idx_r].done        <= act_entry_r.done;
      entry_data_r[act_idx_r].extract     <= act_entry_r.extract;
      extract_end_r[act_idx_r]            <= act_end_r;
    end
  end

  // ring register
  ring_t ring_nxt;

  always_comb begin
    ring_nxt = i_ring;
    if (cfg_hit) begin
      ring_nxt.ack = 1'b1;
      if (!i_ring.write) begin
        ring_nxt.data = {16'd0, cfg_r};
      end
    end else if (staging_hit) begin
      ring_nxt.ack = 1'b1;
      if (!i_ring.write) begin
        ring_nxt.data = staging_word;
      end
    end else if (commit_hit || load_hit) begin
      ring_nxt.ack = 1'b1;
      if (!i_ring.write) begin
        ring_nxt.data = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ring <= '0;
    end else begin
      o_ring <= ring_nxt;
    end
  end

  // entry outputs
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      o_entries[i]           = entry_data_r[i];
      o_entries[i].valid     = entry_valid_r[i];
      o_steps[i].done        = entry_data_r[i].done;
      o_steps[i].next_la_off = entry_data_r[i].next_la_off;
      o_steps[i].advance     = entry_data_r[i].advance;
      o_steps[i].next_state  = entry_data_r[i].next_state;
      o_steps[i].extract_end = extract_end_r[i];
    end
  end

  assign o_start_state  = cfg_r[7:0];
  assign o_start_la_off = cfg_r[15:8];

`ifndef SYNTHESIS
  a_one_register :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {cfg_hit, staging_hit, commit_hit, load_hit}
  ))
  else $error("pzl_parser_config: register decode overlaps");

  a_commit_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      act_pending_r |-> !(commit_hit && i_ring.write))
  else $error("pzl_parser_config: commits one clock apart");

  a_ring_ack_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ring.valid && i_ring.ack |=> o_ring.ack)
  else $error("pzl_parser_config: ring ack lost");
`endif

endmodule
