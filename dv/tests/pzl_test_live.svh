// LIVE writes under back-to-back traffic of one flow, to a selector in stage 0 and one in
// stage 11, every stage under match dependency in shallow mode

localparam int unsigned LV_PACKETS = 700;
localparam int unsigned LV_PARSER = 18;
localparam int unsigned LV_STAGE_CLOCKS = 9;
localparam logic [31:0] LV_DESC = 32'h0000_0105;
localparam logic [31:0] LV_KEY = 32'hC0A8_0001;
localparam int unsigned LV_ROW = 12'h020;
localparam int unsigned LV_SLOT = 5;
localparam int unsigned LV_PRIMARY_MEMBER = 37;
localparam int unsigned LV_BACKUP_MEMBER = 38;

// a bucket: valid, action, action-data address, liveness index
function automatic logic [39:0] lv_bucket(int unsigned action, int unsigned member);
  return {1'b1, 5'(action), 12'd0, 9'(member), 13'd0};
endfunction

// primary action 1, backup action 2 and miss action 3 write 1, 2 or 3 into a user word
task automatic lv_stage(input int unsigned k, input logic [3:0] next);
  /*verilator no_inline_task*/
  vliw_slot_t slots[NUM_CONT];
  logic [CTRL_DATA_BITS-1:0] row;
  tb.u_drv.stage_write(k, SREG_TABLE_CTRL, {28'd0, 3'(MATCH_SELECT), 1'b1});
  tb.u_drv.stage_write(k, SREG_EXACT_KEY, 32'd4);
  for (int j = 0; j < 4; j++)
    tb.u_drv.stage_write(k, SREG_EXACT_KEY_SEL + 12'(4 * j), 32'(phv_byte(cw(1), j)));
  tb.u_drv.stage_write(k, SREG_SELECT, 32'(cw(0)));
  tb.u_drv.stage_write(k, SREG_NEXT_TABLE, {24'd0, next, next});
  tb.u_drv.stage_write(k, SREG_MISS_ACTION, 32'd3);
  for (int a = 1; a <= 3; a++) begin
    foreach (slots[c]) slots[c] = '0;
    slots[cw(48+k%2)].op = VOP_SET;
    slots[cw(48+k%2)].b_src = BSRC_IMM;
    slots[cw(48+k%2)].imm = 16'(a);
    tb.u_drv.instr_write(k, a, slots);
  end
  row = '0;
  row[40*LV_SLOT+:40] = lv_bucket(1, LV_PRIMARY_MEMBER);
  tb.u_drv.table_write(k, TBL_EXACT, 16'(LV_ROW), row, 10);
  row = '0;
  row[40*LV_SLOT+:40] = lv_bucket(2, LV_BACKUP_MEMBER);
  tb.u_drv.table_write(k, TBL_EXACT, 16'((1 << EXACT_ROW_W) | LV_ROW), row, 10);
  tb.u_drv.wr(tb.u_drv.stage_addr(k, SREG_LIVE + 12'(4 * (LV_PRIMARY_MEMBER / 32))),
              (32'h1 << (LV_PRIMARY_MEMBER % 32)) | (32'h1 << (LV_BACKUP_MEMBER % 32)));
endtask

function automatic hdr_in_t lv_packet();
  hdr_in_t h;
  h = '{default: '0};
  for (int b = 0; b < 4; b++) begin
    h.data[8*b+:8] = LV_DESC[31-8*b-:8];
    h.data[32+8*b+:8] = LV_KEY[31-8*b-:8];
  end
  h.byte_count = 64;
  h.pkt_len = 64;
  return h;
endfunction

// The first header that reads the new word in stage k is accepted in clock
// r - 14 + k - (parser + 6 + 9k), for a write whose response is first valid in clock r.
task automatic lv_write(input int unsigned k, input logic [31:0] value, input sel_choice_e earlier,
                        input sel_choice_e later, ref longint boundary[$],
                        ref int unsigned stage[$], ref sel_choice_e old_choice[$],
                        ref sel_choice_e new_choice[$]);
  /*verilator no_inline_task*/
  tb.u_drv.live_write(k, LV_PRIMARY_MEMBER / 32, value);
  boundary.push_back(
      tb.u_sb.live_resp - 14 + longint'(k) - longint'(LV_PARSER + 6) - longint'(LV_STAGE_CLOCKS * k));
  stage.push_back(k);
  old_choice.push_back(earlier);
  new_choice.push_back(later);
endtask

task automatic test_live_timing();
  /*verilator no_inline_task*/
  parser_entry_t e;
  longint boundary[$];
  int unsigned stage[$];
  sel_choice_e old_choice[$];
  sel_choice_e new_choice[$];
  pkt_result_t results[$];
  logic [31:0] down;
  start(512, 100, 4, 0, 100);
  e = pzl_programs_pkg::parser_entry(8'h00, 0, 0, 8'h00, 8, 0, 1'b1);
  pzl_programs_pkg::add_extract(e, cw(0), 0);
  pzl_programs_pkg::add_extract(e, cw(1), 4);
  tb.u_drv.parser_write(0, e);
  lv_stage(0, 4'd11);
  lv_stage(11, 4'd15);
  tb.u_drv.flip(12'h801);
  tb.u_drv.wait_cmd_idle();
  tb.u_drv.wait_init();
  tb.u_drv.set_ctrl(1'b1, 1'b0, 4'd0);
  tb.u_sb.new_program(tb.u_sb.model.program_latency());
  tb.u_sb.keep_results = 1'b1;

  // primary down in stage 0 and in stage 11, then back up in stage 0
  for (int i = 0; i < LV_PACKETS; i++) send(lv_packet());
  wait (tb.u_src.accepted >= 50);
  down = 32'h1 << (LV_BACKUP_MEMBER % 32);
  lv_write(0, down, SEL_PRIMARY, SEL_BACKUP, boundary, stage, old_choice, new_choice);
  lv_write(11, down, SEL_PRIMARY, SEL_BACKUP, boundary, stage, old_choice, new_choice);
  lv_write(0, down | (32'h1 << (LV_PRIMARY_MEMBER % 32)), SEL_BACKUP, SEL_PRIMARY, boundary, stage,
           old_choice, new_choice);
  drain();

  // each boundary met by headers on both sides, with the model's choices on either side
  results = tb.u_sb.result_q;
  foreach (boundary[w]) begin
    int seen_old;
    int seen_new;
    seen_old = -1;
    seen_new = -1;
    foreach (results[i]) begin
      if (results[i].accept == boundary[w] - 1) seen_old = results[i].result[stage[w]].sel.choice;
      if (results[i].accept == boundary[w]) seen_new = results[i].result[stage[w]].sel.choice;
    end
    expect_that(seen_old == int'(old_choice[w]) && seen_new == int'(new_choice[w]), $sformatf(
                "LIVE write %0d to stage %0d: headers of clocks %0d and %0d took %0d and %0d, rule gives %0d and %0d",
                w,
                stage[w],
                boundary[w] - 1,
                boundary[w],
                seen_old,
                seen_new,
                old_choice[w],
                new_choice[w]
                ));
    $display(
        "test: LIVE write %0d to stage %0d, first header with the new word accepted in clock %0d",
        w, stage[w], boundary[w]);
  end
  tb.u_sb.keep_results = 1'b0;
  tb.u_sb.result_q.delete();
  check_counters();
  finish(LV_PACKETS);
endtask

task automatic dispatch_live(input string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "live_timing": test_live_timing();
    default: found = 1'b0;
  endcase
endtask
