module pzl_stage_out
  import pzl_pkg::*;
  import pzl_phv_pkg::*;
  import pzl_cfg_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    // position 7
    input  logic      [   NUM_SALU-1:0]       i_salu_valid,
    input  cont_idx_t [   NUM_SALU-1:0]       i_salu_cont,
    input  logic      [   NUM_SALU-1:0][31:0] i_salu_value,
    // position 8
    input  phv_t                              i_prev_phv,
    // position 9
    input  logic                              i_run,
    input  logic                              i_use_prev,
    input  phv_t                              i_vliw_phv,
    input  logic      [   NUM_CONT-1:0]       i_vliw_write_data,
    input  logic      [   NUM_CONT-1:0]       i_vliw_write_valid,
    input  logic                              i_color_valid,
    input  logic      [            1:0]       i_color,
    input  logic                              i_meter_read,
    input  logic      [METER_ROW_W-1:0]       i_meter_rdata,
    output phv_t                              o_phv
);

  localparam int unsigned B_W = 8;
  localparam int unsigned H_W = 16;
  localparam int unsigned W_W = 32;
  localparam int unsigned COLOR_B = 32'(C_COLOR) - B_BASE;

  // salu outputs, decoded to containers a clock before the output
  logic      [NUM_SALU-1:0]               valid_r;
  cont_idx_t [NUM_SALU-1:0]               cont_r;
  logic      [NUM_SALU-1:0][        31:0] value_r;
  logic      [NUM_SALU-1:0][NUM_CONT-1:0] mask;
  logic      [NUM_SALU-1:0][NUM_CONT-1:0] mask_r;
  logic      [NUM_SALU-1:0][        31:0] value_rr;

  always_comb begin
    for (int s = 0; s < NUM_SALU; s++) begin
      for (int c = 0; c < NUM_CONT; c++) begin
        mask[s][c] = valid_r[s] && (cont_r[s] == cont_idx_t'(c));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      mask_r  <= '0;
    end else begin
      valid_r <= i_salu_valid;
      mask_r  <= mask;
    end
  end

  always_ff @(posedge i_clk) begin
    cont_r   <= i_salu_cont;
    value_r  <= i_salu_value;
    value_rr <= value_r;
  end

  // output of the previous stage one clock late, the base under none
  phv_t prev_phv_r;

  always_ff @(posedge i_clk) begin
    prev_phv_r <= i_prev_phv;
  end

  // vliw, salu 0, salu 1, meter color, each replacing the one before
  always_comb begin
    o_phv = i_vliw_phv;
    if (i_use_prev) begin
      for (int c = 0; c < NUM_CONT; c++) begin
        if (!i_vliw_write_valid[c]) begin
          o_phv.valid[c] = prev_phv_r.valid[c];
        end
      end
      for (int i = 0; i < NUM_B; i++) begin
        if (!i_vliw_write_data[B_BASE+i]) begin
          o_phv.data.b[i] = prev_phv_r.data.b[i];
        end
      end
      for (int i = 0; i < NUM_H; i++) begin
        if (!i_vliw_write_data[H_BASE+i]) begin
          o_phv.data.h[i] = prev_phv_r.data.h[i];
        end
      end
      for (int i = 0; i < NUM_W; i++) begin
        if (!i_vliw_write_data[W_BASE+i]) begin
          o_phv.data.w[i] = prev_phv_r.data.w[i];
        end
      end
    end

    for (int s = 0; s < NUM_SALU; s++) begin
      for (int c = 0; c < NUM_CONT; c++) begin
        if (mask_r[s][c]) begin
          o_phv.valid[c] = 1'b1;
        end
      end
      for (int i = 0; i < NUM_B; i++) begin
        if (mask_r[s][B_BASE+i]) begin
          o_phv.data.b[i] = value_rr[s][B_W-1:0];
        end
      end
      for (int i = 0; i < NUM_H; i++) begin
        if (mask_r[s][H_BASE+i]) begin
          o_phv.data.h[i] = value_rr[s][H_W-1:0];
        end
      end
      for (int i = 0; i < NUM_W; i++) begin
        if (mask_r[s][W_BASE+i]) begin
          o_phv.data.w[i] = value_rr[s][W_W-1:0];
        end
      end
    end

    if (i_color_valid) begin
      o_phv.data.b[COLOR_B] = B_W'(i_color);
      o_phv.valid[C_COLOR]  = 1'b1;
    end

    if (i_meter_read) begin
      o_phv.data[CTRL_DATA_BITS-1:0] = CTRL_DATA_BITS'(i_meter_rdata);
    end
  end

`ifndef SYNTHESIS
  a_quiet_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_run |-> (mask_r == '0) && (i_vliw_write_valid == '0) && !i_color_valid)
  else $error("pzl_stage_out: container written by a slot that does not run");
  a_one_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      mask_r[0]
  ) && $onehot0(
      mask_r[1]
  ))
  else $error("pzl_stage_out: salu output decoded to two containers");
`endif

endmodule
