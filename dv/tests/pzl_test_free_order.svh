// registers written under traffic
typedef enum int {
  FO_PARSER_CFG,
  FO_FIRST_TABLE,
  FO_DIGEST_FIELD
} fo_reg_e;

typedef struct {
  tm_out_t     old_out;
  tm_out_t     new_out;
  digest_rec_t old_dig;
  digest_rec_t new_dig;
} fo_cand_t;

// clocks of hand-off before the write is issued and after its answer
localparam int unsigned FO_LEAD = 170;
localparam int unsigned FO_TRAIL = 20;

bit          fo_active = 1'b0;
fo_reg_e     fo_reg;
bit   [31:0] fo_old;
bit   [31:0] fo_new;
fo_cand_t    fo_cand_q       [$];
longint      fo_old_only     [3];
longint      fo_new_only     [3];
longint      fo_both         [3];
longint      fo_dig_differ   [3];
longint      fo_bad = 0;

function automatic bit [31:0] fo_model_value();
  case (fo_reg)
    FO_PARSER_CFG: return 32'(tb.u_sb.model.parser_cfg);
    FO_FIRST_TABLE: return 32'(tb.u_sb.model.ctrl_first_table);
    default: return tb.u_sb.model.digest_field[0][0];
  endcase
endfunction

function automatic void fo_model_set(bit [31:0] value);
  case (fo_reg)
    FO_PARSER_CFG: tb.u_sb.model.parser_cfg = value[15:0];
    FO_FIRST_TABLE: tb.u_sb.model.ctrl_first_table = value[3:0];
    default: tb.u_sb.model.digest_field[0][0] = value;
  endcase
endfunction

// The program keeps no state, so the model can run a packet under both values in turn.
function automatic void fo_eval(hdr_in_t h, output fo_cand_t c);
  bit [31:0] held;
  held = fo_model_value();
  fo_model_set(fo_old);
  tb.u_sb.model.packet(h, c.old_out, c.old_dig);
  fo_model_set(fo_new);
  tb.u_sb.model.packet(h, c.new_out, c.new_dig);
  fo_model_set(held);
endfunction

function automatic bit fo_same(tm_out_t e, tm_rx_t r);
  return e.hdr == r.hdr && e.hdr_len == r.hdr_len && e.meta == r.meta;
endfunction

// both outcomes of every handed packet, and its digest records among the expected ones;
// other tests hand packets to checkers of their own, so this one runs only in its test
always @(negedge tb.clk) begin
  while (fo_active && tb.u_sb.hand_in_q.size() != 0) begin
    accepted_t a;
    fo_cand_t  c;
    a = tb.u_sb.hand_in_q.pop_front();
    fo_eval(a.hdr, c);
    if (c.old_dig.valid) tb.u_sb.exp_dig_q.push_back(c.old_dig);
    if (c.new_dig.valid && !(c.old_dig.valid && c.new_dig.bytes == c.old_dig.bytes))
      tb.u_sb.exp_dig_q.push_back(c.new_dig);
    if (c.old_dig.valid != c.new_dig.valid || c.old_dig.bytes != c.new_dig.bytes)
      fo_dig_differ[fo_reg]++;
    fo_cand_q.push_back(c);
  end
  while (fo_active && tb.u_sb.hand_rx_q.size() != 0 && fo_cand_q.size() != 0) begin
    tm_rx_t   r;
    fo_cand_t c;
    bit       is_old;
    bit       is_new;
    r = tb.u_sb.hand_rx_q.pop_front();
    c = fo_cand_q.pop_front();
    is_old = fo_same(c.old_out, r);
    is_new = fo_same(c.new_out, r);
    if (is_old && is_new) fo_both[fo_reg]++;
    else if (is_old) fo_old_only[fo_reg]++;
    else if (is_new) fo_new_only[fo_reg]++;
    else begin
      fo_bad++;
      if (fo_bad <= 10)
        tb_error($sformatf("free order: packet at clock %0d matches neither value of register %0d:%s",
                           r.cycle, fo_reg, meta_diff(r.meta, c.new_out.meta)));
    end
    if (is_old ? c.old_dig.valid : c.new_dig.valid) tb.u_sb.dig_expected++;
  end
end

// one write, with every packet that could meet it handed to the checker above
task automatic fo_change(input fo_reg_e which, input logic [19:0] addr, input bit [31:0] reg_value,
                         input bit [31:0] model_value);
  /*verilator no_inline_task*/
  longint issued;
  @(negedge tb.clk);
  fo_reg = which;
  fo_old = fo_model_value();
  fo_new = model_value;
  tb.u_sb.hand_off = 1'b1;
  repeat (FO_LEAD) @(posedge tb.clk);
  issued = tb.cycle;
  tb.u_drv.wr(addr, reg_value);
  expect_that(fo_model_value() == fo_new, $sformatf("model holds %08h after the write of %08h",
              fo_model_value(), fo_new));
  $display("test: register %0d from %08h to %08h, written from clock %0d to %0d", which, fo_old,
           fo_new, issued, tb.cycle);
  repeat (FO_TRAIL) @(posedge tb.clk);
  @(negedge tb.clk);
  tb.u_sb.hand_off = 1'b0;
  repeat (300) @(posedge tb.clk);
endtask

task automatic test_ring_free_order();
  /*verilator no_inline_task*/
  logic [31:0] parser_cfg;
  logic [31:0] field;
  fo_active = 1'b1;
  start(512, 100, 4, 0, 100);
  u_prog.load_l2l3(1'b0);
  tb.u_sb.new_program(LATENCY_SHALLOW);
  parser_cfg = 32'(tb.u_sb.model.parser_cfg);
  field = tb.u_sb.model.digest_field[0][0];
  send_n(4000);
  wait (tb.u_src.accepted >= 200);

  // the start lookahead four bytes later, so most packets miss the first parse entry
  fo_change(FO_PARSER_CFG, PARSER_BASE + 20'(PREG_CFG), parser_cfg + 32'h0400,
            parser_cfg + 32'h0400);
  fo_change(FO_PARSER_CFG, PARSER_BASE + 20'(PREG_CFG), parser_cfg, parser_cfg);

  // stage 0 left out, and back, with the ingress kept on in shallow mode
  fo_change(FO_FIRST_TABLE, GLOBAL_BASE + 20'(REG_CTRL), 32'h0000_0011, 32'd1);
  fo_change(FO_FIRST_TABLE, GLOBAL_BASE + 20'(REG_CTRL), 32'h0000_0001, 32'd0);

  // the first field of digest type 1 from the source address (W2), and back
  fo_change(FO_DIGEST_FIELD, DIGEST_BASE + 20'(GREG_FIELD), {1'b1, 23'd0, 8'(cw(2))},
            {1'b1, 23'd0, 8'(cw(2))});
  fo_change(FO_DIGEST_FIELD, DIGEST_BASE + 20'(GREG_FIELD), field, field);

  // the limiter rate, which changes only the counts of the records
  tb.u_drv.wr(DIGEST_BASE + 20'(GREG_RATE), 32'd20000);
  repeat (400) @(posedge tb.clk);
  tb.u_drv.wr(DIGEST_BASE + 20'(GREG_RATE), 32'd65536);
  drain();

  for (int k = 0; k < 3; k++) begin
    $display(
        "test: register %0d: %0d packets as old only, %0d as new only, %0d either, %0d with other digest records",
        k, fo_old_only[k], fo_new_only[k], fo_both[k], fo_dig_differ[k]);
  end
  expect_that(fo_bad == 0, $sformatf("%0d packets matched neither value", fo_bad));
  expect_that(fo_cand_q.size() == 0, $sformatf("%0d handed packets never left", fo_cand_q.size()));
  for (int k = 0; k < 2; k++) begin
    expect_that(fo_old_only[k] > 0 && fo_new_only[k] > 0, $sformatf(
                "register %0d: no packet told the old and the new value apart on both sides", k));
  end
  expect_that(fo_dig_differ[FO_DIGEST_FIELD] > 0, "the digest field change altered no record");
  check_counters();
  finish(4000);
endtask

task automatic dispatch_free_order(input string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "ring_free_order": test_ring_free_order();
    default: found = 1'b0;
  endcase
endtask
