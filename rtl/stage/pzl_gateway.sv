module pzl_gateway
  import pzl_pkg::*;
  import pzl_phv_pkg::*;
  import pzl_cfg_pkg::*;
(
    input  logic    i_clk,
    input  logic    i_rst_n,
    input  phv_t    i_phv,
    input  gw_cfg_t i_cfg,
    output logic    o_skip,
    output logic    o_bit
);

  // operand select and mask
  logic   [GW_CMPS-1:0][31:0] a_value;
  logic   [GW_CMPS-1:0]       a_valid;
  logic   [GW_CMPS-1:0][31:0] b_value;
  logic   [GW_CMPS-1:0][31:0] a_masked_r;
  logic   [GW_CMPS-1:0][31:0] b_masked_r;
  logic   [GW_CMPS-1:0]       a_valid_r;
  gw_op_e [GW_CMPS-1:0]       op_r;

  for (genvar c = 0; c < GW_CMPS; c++) begin : g_cmp
    logic [31:0] b_cont_value;
    logic        b_cont_valid;

    pzl_cont_read u_a (
        .i_phv  (i_phv),
        .i_sel  (i_cfg.cmp[c].a_sel),
        .o_value(a_value[c]),
        .o_valid(a_valid[c])
    );

    pzl_cont_read u_b (
        .i_phv  (i_phv),
        .i_sel  (i_cfg.cmp[c].b_sel),
        .o_value(b_cont_value),
        .o_valid(b_cont_valid)
    );

    // only the valid bit of a is compared
    logic unused_b_valid;
    assign unused_b_valid = b_cont_valid;

    assign b_value[c] = i_cfg.cmp[c].b_cont ? b_cont_value : i_cfg.cmp[c].constant;

    always_ff @(posedge i_clk) begin
      a_masked_r[c] <= a_value[c] & i_cfg.cmp[c].mask;
      b_masked_r[c] <= b_value[c] & i_cfg.cmp[c].mask;
      a_valid_r[c]  <= a_valid[c];
      op_r[c]       <= i_cfg.cmp[c].op;
    end
  end

  // compare
  logic [GW_CMPS-1:0]      result;
  logic [GW_CMPS-1:0]      result_r;
  logic [GW_ROWS-1:0][1:0] table_r;
  logic [GW_ROWS-1:0][1:0] table_rr;
  logic                    enable_r;
  logic                    enable_rr;

  always_comb begin
    for (int c = 0; c < GW_CMPS; c++) begin
      unique case (op_r[c])
        GW_EQ:    result[c] = a_masked_r[c] == b_masked_r[c];
        GW_NE:    result[c] = a_masked_r[c] != b_masked_r[c];
        GW_LT:    result[c] = a_masked_r[c] < b_masked_r[c];
        GW_GT:    result[c] = a_masked_r[c] > b_masked_r[c];
        GW_VALID: result[c] = a_valid_r[c];
        GW_TRUE:  result[c] = 1'b1;
        default:  result[c] = 1'b0;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    result_r  <= result;
    table_r   <= i_cfg.table_bits;
    table_rr  <= table_r;
    enable_r  <= i_cfg.enable;
    enable_rr <= enable_r;
  end

  // truth table
  gw_outcome_e outcome;
  logic        skip_r;
  logic        bit_r;

  assign outcome = gw_outcome_e'(table_rr[result_r]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skip_r <= 1'b0;
      bit_r  <= 1'b0;
    end else begin
      skip_r <= enable_rr && (outcome inside {GW_SKIP, GW_SKIP2});
      bit_r  <= enable_rr && (outcome == GW_RUN_1);
    end
  end

  assign o_skip = skip_r;
  assign o_bit  = bit_r;

  // the next table of a skip is taken by the stage
  logic unused_cfg;
  assign unused_cfg = ^i_cfg.skip_next;

`ifndef SYNTHESIS
  // clocks since reset, for the outcome check
  logic [1:0] history_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      history_r <= '0;
    end else if (history_r != 2'd3) begin
      history_r <= history_r + 2'd1;
    end
  end

  // The outcome is checked from the third clock after reset. In the two before, the
  // enable, table and compare registers still carry settings of the reset clock or earlier,
  // which are unknown after a power-up reset of one clock.
  a_skip_or_bit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (history_r == 2'd3) |-> !(o_skip && o_bit))
  else $error("pzl_gateway: skip and predicate bit both set");
  a_disabled_runs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !enable_rr |=> !o_skip && !o_bit)
  else $error("pzl_gateway: disabled gateway changed the outcome");
`endif

endmodule
