// stages, their action and a select past the last container
localparam int unsigned WO_STAGES = 9;
localparam int unsigned WO_ACTION = 1;
localparam int unsigned WO_NO_CONT = 230;

// stage 7 follows stage 6 under none and stage 8 follows stage 7 under action
localparam bit [1:0] WO_DEPENDENCY[NUM_STAGES] = '{0, 0, 0, 0, 0, 0, 0, 2, 1, 0, 0, 0};
localparam int unsigned WO_LATENCY = 122;

typedef struct {
  bit          salu_en[NUM_SALU];
  cell_width_e width[NUM_SALU];
  salu_out_e   out_sel[NUM_SALU];
  int unsigned out_cont[NUM_SALU];
  bit          meter;
} wo_stage_t;

wo_stage_t   wo_cfg      [WO_STAGES];
int unsigned wo_res      [WO_STAGES];
longint      wo_met      [WO_STAGES];
longint      wo_both_out [WO_STAGES];
longint      wo_colors   [WO_STAGES][4];
longint      wo_seen_pkts;
bit          wo_watch = 1'b0;

// a SALU that adds P (SALU 0) or a constant (SALU 1) to a single cell and outputs the result
function automatic salu_instr_t wo_salu(int unsigned stage, int unsigned salu, cell_width_e width,
                                        salu_out_e out_sel, int unsigned out_cont);
  return u_sprog.salu_instr(
      u_sprog.salu_ctrl(
          width, 1'b0, SCMP_TRUE, 1'b0, 1'b0, SCMP_FALSE, 1'b0, 1'b0, SUPD_ADD, salu == 0, 4'hF,
          SUPD_KEEP, 1'b0, 4'h0, out_sel),
      32'h0001_0001 + 32'(stage << 8) + 32'(salu << 4), 32'h0, cw(2), out_cont);
endfunction

function automatic wo_stage_t wo_stage(bit salu0, int unsigned out0, bit salu1, int unsigned out1,
                                       bit meter);
  wo_stage_t c;
  c.salu_en  = '{salu0, salu1};
  c.width    = '{CELL_32, CELL_32};
  c.out_sel  = '{SOUT_NEW_LO, SOUT_NEW_LO};
  c.out_cont = '{out0, out1};
  c.meter    = meter;
  return c;
endfunction

// the programs of the stages; every VLIW value is an immediate that no stateful output takes
task automatic wo_program();
  /*verilator no_inline_task*/
  vliw_slot_t slots[WO_STAGES][NUM_CONT];
  foreach (slots[k, c]) slots[k][c] = '0;

  // all four writers on the color container
  wo_cfg[0] = wo_stage(1'b1, C_COLOR, 1'b1, C_COLOR, 1'b1);
  slots[0][C_COLOR] = vslot(VOP_SET, BSRC_IMM, 16'h0055);

  // the VLIW and both SALUs on one container
  wo_cfg[1] = wo_stage(1'b1, cw(16), 1'b1, cw(16), 1'b0);
  slots[1][cw(16)] = vslot(VOP_SET, BSRC_IMM, 16'h1234);
  slots[1][cb(40)] = vslot(VOP_COPY, BSRC_ZERO, 0, 7'(C_COLOR - B_BASE));

  // the VLIW and one SALU each, one of them over an invalidated container
  wo_cfg[2] = wo_stage(1'b1, cw(17), 1'b1, cw(18), 1'b0);
  slots[2][cw(17)] = vslot(VOP_SET, BSRC_IMM, 16'h2222);
  slots[2][cw(18)] = vslot(VOP_INVALID);
  slots[2][cw(20)] = vslot(VOP_SET, BSRC_IMM, 16'h5555);

  // a SALU with no output and a SALU aimed past the last container leave the VLIW result
  wo_cfg[3] = wo_stage(1'b1, cw(19), 1'b1, WO_NO_CONT, 1'b0);
  wo_cfg[3].out_sel[0] = SOUT_NONE;
  slots[3][cw(19)] = vslot(VOP_SET, BSRC_IMM, 16'h4444);
  slots[3][cw(20)] = vslot(VOP_INVALID);

  // outputs cut to an 8-bit container, a 16-bit cell in a 32-bit one, and SALU 1 under the meter
  wo_cfg[4] = wo_stage(1'b1, cb(30), 1'b1, C_COLOR, 1'b1);
  wo_cfg[4].width[0] = CELL_32;
  wo_cfg[4].width[1] = CELL_16;
  slots[4][cb(30)] = vslot(VOP_SET, BSRC_IMM, 16'h0077);
  wo_cfg[5] = wo_stage(1'b0, cw(21), 1'b1, cw(21), 1'b0);
  wo_cfg[5].width[1] = CELL_16;
  slots[5][cb(41)] = vslot(VOP_COPY, BSRC_ZERO, 0, 7'(C_COLOR - B_BASE));

  // stage 6 writes what stage 7 (none) writes again, and stage 7 what stage 8 (action) does
  wo_cfg[6] = wo_stage(1'b1, cw(23), 1'b1, cw(24), 1'b1);
  wo_cfg[7] = wo_stage(1'b0, cw(23), 1'b1, cw(24), 1'b0);
  slots[7][C_COLOR] = vslot(VOP_SET, BSRC_IMM, 16'h0066);
  slots[7][cw(23)] = vslot(VOP_SET, BSRC_IMM, 16'h7777);
  wo_cfg[8] = wo_stage(1'b1, cw(23), 1'b0, cw(24), 1'b0);
  slots[8][cw(24)] = vslot(VOP_SET, BSRC_IMM, 16'h8888);
  slots[8][cb(42)] = vslot(VOP_COPY, BSRC_ZERO, 0, 7'(C_COLOR - B_BASE));

  // registers
  for (int k = 0; k < NUM_STAGES; k++) begin
    int unsigned next;
    next = (k == WO_STAGES - 1) ? TABLE_END : k + 1;
    if (k < WO_STAGES) begin
      wo_res[k] = $urandom_range(RES_IDX_MAX, 0);
      u_sprog.stage_table(k, MATCH_KEYLESS, next, next, WO_ACTION, wo_res[k]);
      u_sprog.map_action(k, WO_ACTION, u_sprog.map_entry(
                         wo_cfg[k].salu_en[0], 0, wo_cfg[k].salu_en[1], 0, 1'b0, wo_cfg[k].meter));
      for (int s = 0; s < NUM_SALU; s++) begin
        u_sprog.salu_write(k, s, 0, wo_salu(k, s, wo_cfg[k].width[s], wo_cfg[k].out_sel[s],
                                            wo_cfg[k].out_cont[s]));
      end
    end else begin
      u_sprog.stage_table(k, MATCH_KEYLESS, TABLE_END, TABLE_END, WO_ACTION, 0, 1'b0);
    end
  end
  tb.u_drv.flip(12'hFFF);

  // instructions and the rows the packets update
  for (int k = 0; k < WO_STAGES; k++) begin
    vliw_slot_t stage_slots[NUM_CONT];
    foreach (stage_slots[c]) stage_slots[c] = slots[k][c];
    tb.u_drv.instr_write(k, WO_ACTION, stage_slots);
    for (int s = 0; s < NUM_SALU; s++) begin
      if (wo_cfg[k].salu_en[s]) begin
        u_sprog.row_write(k, s ? TBL_SALU1 : TBL_SALU0,
                          u_sprog.unit_row(wo_res[k], wo_cfg[k].width[s], 1'b0),
                          u_sprog.random_row());
      end
    end
    if (wo_cfg[k].meter) begin
      u_sprog.row_write(k, TBL_METER, wo_res[k] % METER_ROWS, u_sprog.meter_profile(
                        10, 2000, 11, 2000, 3000, 6000, 1'b0));
    end
  end
endtask

// what the model did with each packet in the stages of the test
always @(negedge tb.clk) begin
  if (wo_watch && tb.u_sb.pkts_in != wo_seen_pkts) begin
    wo_seen_pkts = tb.u_sb.pkts_in;
    for (int k = 0; k < WO_STAGES; k++) begin
      match_res_t r;
      r = tb.u_sb.model.last_match(k);
      if (!r.ran) continue;
      if (r.metered) begin
        wo_met[k]++;
        wo_colors[k][r.color]++;
      end
      if (r.salu_out == 2'b11) wo_both_out[k]++;
    end
  end
end

task automatic test_write_order();
  /*verilator no_inline_task*/
  int unsigned packets = length_arg("packets", 1500);
  stateful_start();
  tb.u_drv.wait_idle(20000);
  for (int k = 1; k < NUM_STAGES; k++) begin
    if (WO_DEPENDENCY[k] != 0)
      tb.u_drv.wr(tb.u_drv.stage_addr(k, SREG_DEPENDENCY), 32'(WO_DEPENDENCY[k]));
  end
  wo_program();
  tb.u_drv.wait_cmd_idle();
  tb.u_drv.wait_idle();
  tb.u_drv.set_ctrl(1'b1, 1'b0, 4'd0);
  expect_that(tb.u_sb.model.program_latency() == WO_LATENCY, $sformatf(
              "model latency %0d, %0d by the formula", tb.u_sb.model.program_latency(),
              WO_LATENCY));
  tb.u_sb.new_program(WO_LATENCY);

  wo_seen_pkts = tb.u_sb.pkts_in;
  wo_watch = 1'b1;
  for (int i = 0; i < packets; i++) send(u_sprog.udp(16'($urandom)));
  drain();
  wo_watch = 1'b0;

  // every packet met the collisions the stages are built for
  foreach (wo_cfg[k]) begin
    $display("test: stage %0d ran with both SALU outputs %0d, metered %0d (green %0d yellow %0d red %0d)",
             k, wo_both_out[k], wo_met[k], wo_colors[k][0], wo_colors[k][1], wo_colors[k][2]);
    if (wo_cfg[k].salu_en[0] && wo_cfg[k].salu_en[1] && wo_cfg[k].out_sel[0] != SOUT_NONE)
      expect_that(wo_both_out[k] == packets, $sformatf(
                  "stage %0d: both SALUs gave an output on %0d of %0d packets", k,
                  wo_both_out[k], packets));
    if (wo_cfg[k].meter)
      expect_that(wo_met[k] == packets, $sformatf(
                  "stage %0d: metered %0d of %0d packets", k, wo_met[k], packets));
  end
  expect_that(wo_colors[0][COLOR_GREEN] > 0 && wo_colors[0][COLOR_YELLOW] > 0,
              "stage 0 meter gave no green or no yellow color");
  stateful_finish(packets);
endtask

task automatic dispatch_write_order(input string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "write_order": test_write_order();
    default: found = 1'b0;
  endcase
endtask
