module pzl_parser
  import pzl_pkg::*;
  import pzl_phv_pkg::*;
  import pzl_cfg_pkg::*;
  import pzl_parser_pkg::*;
#(
    parameter int unsigned ENTRIES = PARSER_ENTRIES,
    parameter int unsigned ENGINES = NUM_ENGINES
) (
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  parser_in_t i_in,
    input  logic       i_deep,
    output logic       o_claim,
    output slot_t      o_slot,
    input  ring_t      i_ring,
    output ring_t      o_ring
);

  // re-entry loop and latencies for the engine count
  localparam int unsigned HOLD_DEPTH = 2 * ENGINES + 1 + REENTRY_REGS;
  localparam int unsigned LAT_SHALLOW = 2 * ENGINES + 2;
  localparam int unsigned LAT_DEEP = LAT_SHALLOW + HOLD_DEPTH;

  // entry store and registers
  logic          [PARSER_STATE_W-1:0] start_state;
  logic          [               7:0] start_la_off;
  parser_entry_t [       ENTRIES-1:0] entries;
  step_t         [       ENTRIES-1:0] steps;

  pzl_parser_config #(
      .ENTRIES(ENTRIES)
  ) u_config (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ring        (i_ring),
      .o_ring        (o_ring),
      .o_start_state (start_state),
      .o_start_la_off(start_la_off),
      .o_entries     (entries),
      .o_steps       (steps)
  );

  // new slot from the ingress
  parse_ctx_t fresh;
  logic       fresh_pkt;

  assign fresh_pkt = (i_in.slot.kind == SLOT_PKT);

  always_comb begin
    fresh             = '0;
    fresh.slot        = i_in.slot;
    fresh.slice       = i_in.slice;
    fresh.byte_count  = i_in.byte_count;
    fresh.active      = fresh_pkt && !i_in.bad_hdr;
    fresh.second_pass = 1'b0;
    fresh.state       = start_state;
    fresh.offset      = '0;
    fresh.la_off      = start_la_off;
    fresh.err         = (fresh_pkt && i_in.bad_hdr) ? PERR_BAD_HDR : PERR_NONE;
    fresh.payload_off = '0;
  end

  // re-entry path
  parse_ctx_t                    reentry_r       [REENTRY_REGS];
  logic       [REENTRY_REGS-1:0] reentry_valid_r;
  logic                          reentry_take;

  assign reentry_take = reentry_valid_r[REENTRY_REGS-1];

  // engine chain
  parse_ctx_t chain[ENGINES+1];

  always_comb begin
    chain[0] = reentry_take ? reentry_r[REENTRY_REGS-1] : fresh;
  end

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    pzl_parser_engine #(
        .APPLY_EXTRACT(e != 0),
        .ENTRIES      (ENTRIES)
    ) u_engine (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_entries(entries),
        .i_steps  (steps),
        .i_ctx    (chain[e]),
        .o_ctx    (chain[e+1])
    );
  end

  // tail: last extractions, then the parse result
  localparam int unsigned ERR_H = int'(C_PARSE_ERR) - H_BASE;
  localparam int unsigned PAYLOAD_OFF_H = int'(C_PAYLOAD_OFF) - H_BASE;

  parse_ctx_t                last;
  phv_t                      last_phv;
  logic                      last_pkt;
  logic                      reenter;
  parse_ctx_t                tail_ctx;
  logic       [         7:0] final_err;
  logic       [OFFSET_W-1:0] final_payload_off;

  assign last     = chain[ENGINES];
  assign last_pkt = (last.slot.kind == SLOT_PKT);
  assign reenter  = i_deep && last_pkt && last.active && !last.second_pass;

  pzl_parser_extract u_tail_extract (
      .i_phv    (last.slot.phv),
      .i_slice  (last.slice),
      .i_pending(last.pending),
      .o_phv    (last_phv)
  );

  assign final_err         = last.active ? PERR_DEPTH : last.err;
  assign final_payload_off = last.active ? last.offset : last.payload_off;

  always_comb begin
    tail_ctx          = last;
    tail_ctx.slot.phv = last_phv;
    tail_ctx.pending  = '0;
    if (reenter) begin
      tail_ctx.second_pass = 1'b1;
    end else if (last_pkt) begin
      tail_ctx.slot.phv.data.h[ERR_H]         = 16'(final_err);
      tail_ctx.slot.phv.data.h[PAYLOAD_OFF_H] = 16'(final_payload_off);
      tail_ctx.slot.phv.valid[C_PARSE_ERR]    = 1'b1;
      tail_ctx.slot.phv.valid[C_PAYLOAD_OFF]  = 1'b1;
    end
  end

  // claim the input slot four clocks ahead of the re-entry
  assign o_claim = reenter;

  parse_ctx_t tail_r;
  slot_kind_e tail_kind_r;
  logic       tail_reenter_r;
  logic       tail_second_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_kind_r    <= SLOT_IDLE;
      tail_reenter_r <= 1'b0;
      tail_second_r  <= 1'b0;
    end else begin
      tail_kind_r    <= last.slot.kind;
      tail_reenter_r <= reenter;
      tail_second_r  <= last_pkt && last.second_pass;
    end
  end

  always_ff @(posedge i_clk) begin
    tail_r <= tail_ctx;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reentry_valid_r <= '0;
    end else begin
      reentry_valid_r <= {reentry_valid_r[REENTRY_REGS-2:0], tail_reenter_r};
    end
  end

  always_ff @(posedge i_clk) begin
    reentry_r[0]        <= tail_r;
    reentry_r[0].active <= 1'b1;
    for (int r = 1; r < REENTRY_REGS; r++) begin
      reentry_r[r] <= reentry_r[r-1];
    end
  end

  // one-pass slots wait here in deep mode
  slot_t      hold_r       [HOLD_DEPTH];
  slot_kind_e hold_kind_r  [HOLD_DEPTH];
  slot_kind_e hold_in_kind;

  assign hold_in_kind = (!i_deep || tail_reenter_r || tail_second_r) ? SLOT_IDLE : tail_kind_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int r = 0; r < HOLD_DEPTH; r++) begin
        hold_kind_r[r] <= SLOT_IDLE;
      end
    end else begin
      hold_kind_r[0] <= hold_in_kind;
      for (int r = 1; r < HOLD_DEPTH; r++) begin
        hold_kind_r[r] <= hold_kind_r[r-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    hold_r[0] <= tail_r.slot;
    for (int r = 1; r < HOLD_DEPTH; r++) begin
      hold_r[r] <= hold_r[r-1];
    end
  end

  // output register
  slot_t      out_nxt;
  slot_kind_e out_kind_nxt;
  slot_t      out_r;
  slot_kind_e out_kind_r;

  always_comb begin
    if (!i_deep || tail_second_r) begin
      out_nxt      = tail_r.slot;
      out_kind_nxt = tail_kind_r;
    end else begin
      out_nxt      = hold_r[HOLD_DEPTH-1];
      out_kind_nxt = hold_kind_r[HOLD_DEPTH-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_kind_r <= SLOT_IDLE;
    end else begin
      out_kind_r <= out_kind_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    out_r <= out_nxt;
  end

  always_comb begin
    o_slot      = out_r;
    o_slot.kind = out_kind_r;
  end

`ifndef SYNTHESIS
  // a context still being parsed carries no error code
  for (genvar e = 0; e <= ENGINES; e++) begin : g_active_check
    a_active_no_error :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        chain[e].slot.kind == SLOT_PKT && chain[e].active |-> chain[e].err == PERR_NONE)
    else $error("pzl_parser: engine %0d input is active with an error code", e);
  end

  // slots in flight, for the ordering checks
  int unsigned in_flight;
  int unsigned settled;
  logic        deep_q;
  slot_kind_e  kind_hist [LAT_DEEP];

  always_ff @(posedge i_clk) begin
    kind_hist[0] <= i_in.slot.kind;
    for (int r = 1; r < LAT_DEEP; r++) begin
      kind_hist[r] <= kind_hist[r-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight <= 0;
      settled   <= 0;
      deep_q    <= i_deep;
    end else begin
      in_flight <= in_flight + 32'(i_in.slot.kind != SLOT_IDLE) - 32'(o_slot.kind != SLOT_IDLE);
      deep_q    <= i_deep;
      if (deep_q != i_deep) begin
        settled <= 0;
      end else if (settled < LAT_DEEP + 1) begin
        settled <= settled + 1;
      end
    end
  end

  a_reentry_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reentry_take |-> (i_in.slot.kind == SLOT_IDLE))
  else $error("pzl_parser: input slot busy when a re-entry takes it");

  a_claim_lead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_claim |-> ##CLAIM_LEAD reentry_take)
  else $error("pzl_parser: claimed slot not used by a re-entry");

  a_claim_before_reentry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reentry_take |-> $past(
      o_claim, CLAIM_LEAD
  ))
  else $error("pzl_parser: re-entry without a claim");

  a_output_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_deep && tail_second_r && (tail_kind_r != SLOT_IDLE)
      |-> (hold_kind_r[HOLD_DEPTH-1] == SLOT_IDLE))
  else $error("pzl_parser: second-pass slot meets a held slot at the output");

  a_second_pass_is_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tail_second_r && (tail_kind_r != SLOT_IDLE) |-> (tail_kind_r == SLOT_PKT) && i_deep)
  else $error("pzl_parser: second pass outside deep mode or on a non-packet");

  a_depth_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (deep_q != i_deep) |-> (in_flight == 0))
  else $error("pzl_parser: parse depth changed with slots in flight");

  a_no_extra_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_slot.kind != SLOT_IDLE) |-> (in_flight > 0))
  else $error("pzl_parser: slot left that never entered");

  a_shallow_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_deep && (deep_q == i_deep) && (settled > LAT_DEEP)
      |-> (o_slot.kind == kind_hist[LAT_SHALLOW-1]))
  else $error("pzl_parser: shallow slot kind out of order or latency");

  a_deep_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_deep && (deep_q == i_deep) && (settled > LAT_DEEP)
      |-> (o_slot.kind == kind_hist[LAT_DEEP-1]))
  else $error("pzl_parser: deep slot kind out of order or latency");
`endif

endmodule
