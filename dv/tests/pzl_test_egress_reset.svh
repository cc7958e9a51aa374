localparam logic [31:0] ER_EGRESS_ID = 32'h505A_4C02;
localparam logic [31:0] ER_IRQ_ENABLE = 32'(1) << ERR_BAD_HDR_BIT;

bit     er_watch = 1'b0;
bit     er_armed = 1'b0;
bit     er_release_seen = 1'b0;
longint er_reset_clocks = 0;
longint er_low_checks = 0;
longint er_faults = 0;
int     er_bad_sent = 0;

function automatic void er_fault(string msg);
  test_errors++;
  er_faults++;
  if (er_faults <= 20) $error("test: %s (cycle %0d)", msg, tb.cycle);
endfunction

function automatic void er_low(logic value, string name, string when);
  er_low_checks++;
  if (value !== 1'b0) er_fault($sformatf("%s is %b %s", name, value, when));
endfunction

function automatic void er_high(logic value, string name, string when);
  er_low_checks++;
  if (value !== 1'b1) er_fault($sformatf("%s is %b %s", name, value, when));
endfunction

// outputs in reset
always @(posedge tb.clk) begin
  if (er_watch && !tb.rst_n) begin
    er_reset_clocks++;
    er_armed = 1'b1;
    er_low(tb.hdr_ready, "o_hdr_ready", "in reset");
    er_low(tb.tm_valid, "o_tx_valid", "in reset");
    er_low(tb.axis_tvalid, "o_axis_tvalid", "in reset");
    er_low(tb.irq, "o_irq", "in reset");
    er_low(tb.axil_awready, "o_axil_awready", "in reset");
    er_low(tb.axil_wready, "o_axil_wready", "in reset");
    er_low(tb.axil_arready, "o_axil_arready", "in reset");
    er_low(tb.axil_bvalid, "o_axil_bvalid", "in reset");
    er_low(tb.axil_rvalid, "o_axil_rvalid", "in reset");
  end

  // clock R, with a header, a credit, a write and a read presented in it
  if (er_armed && tb.rst_n) begin
    er_armed = 1'b0;
    er_release_seen = 1'b1;
    er_low(tb.hdr_ready, "o_hdr_ready", "in the first clock after reset");
    er_low(tb.tm_valid, "o_tx_valid", "in the first clock after reset");
    er_low(tb.axis_tvalid, "o_axis_tvalid", "in the first clock after reset");
    er_low(tb.axil_bvalid, "o_axil_bvalid", "in the first clock after reset");
    er_low(tb.axil_rvalid, "o_axil_rvalid", "in the first clock after reset");
    er_low(tb.irq, "o_irq", "in the first clock after reset");
    er_high(tb.axil_awready, "o_axil_awready", "in the first clock after reset");
    er_high(tb.axil_wready, "o_axil_wready", "in the first clock after reset");
    er_high(tb.axil_arready, "o_axil_arready", "in the first clock after reset");
    er_high(tb.axil_awvalid && tb.axil_wvalid && tb.axil_arvalid, "write and read valid",
            "in the first clock after reset");
    er_high(tb.hdr_valid, "i_hdr_valid", "in the first clock after reset");
    er_high(tb.tm_credit, "i_tx_credit", "in the first clock after reset");
  end
end

// a queued copy with random TM fields, now and then with a byte count of zero
function automatic hdr_in_t er_header(bit bad_allowed);
  hdr_in_t h;
  h = random_tm_fields(u_prog.mixed_packet());
  if (bad_allowed && $urandom_range(99, 0) < 3) begin
    h.byte_count = 0;
    er_bad_sent++;
  end
  return h;
endfunction

task automatic test_egress_reset();
  /*verilator no_inline_task*/
  logic [31:0] data;
  logic [1:0] wresp;
  logic [1:0] rresp;
  int unsigned headers_before = length_arg("er_before", 1200);
  int unsigned headers_after = length_arg("er_after", 400);
  start(256, 80, 30, 0, 70);
  u_prog.load_l2l3(1'b0);
  tb.u_sb.new_program(LATENCY_SHALLOW);
  for (int unsigned i = 0; i < headers_before; i++) send(er_header(1'b0));
  wait (tb.u_src.accepted >= headers_before / 3);
  repeat ($urandom_range(30, 0)) @(posedge tb.clk);
  expect_that(tb.u_src.send_q.size() != 0, "no header waiting at the reset");
  expect_that(tb.u_sb.exp_q.size() != 0, "no packet in flight at the reset");
  $display("test: egress reset at clock %0d, %0d accepted, %0d out, %0d in flight", tb.cycle,
           tb.u_src.accepted, tb.u_tm.received_total, tb.u_sb.exp_q.size());

  // reset, then a credit, a header, a write and a read in the first clock after it
  tb.u_sink.ready_pct = 100;
  er_watch = 1'b1;
  tb.block_reset(5, 1'b1);
  sent_since_reset = 0;
  fork
    tb.u_axil.write(GLOBAL_BASE + 20'(REG_IRQ_EN), ER_IRQ_ENABLE, 4'hF, wresp);
    tb.u_axil.read(GLOBAL_BASE + 20'(REG_ID), data, rresp);
  join
  expect_that(er_release_seen, "first clock after reset not observed");
  expect_that(wresp == 2'b00, "write in the first clock after reset");
  expect_that(rresp == 2'b00 && data == ER_EGRESS_ID, $sformatf(
              "ID read in the first clock after reset: %08h resp %0d", data, rresp));
  tb.u_sb.model.reg_write(GLOBAL_BASE + 20'(REG_IRQ_EN), ER_IRQ_ENABLE);
  tb.u_drv.rd_expect(GLOBAL_BASE + 20'(REG_CMD_STATUS), 32'h0);
  tb.u_drv.wait_init();
  expect_that(tb.u_src.accepted_q.size() == 0, "header accepted headers_before enable");
  tb.u_drv.rd(GLOBAL_BASE + 20'(REG_CREDITS), data);
  expect_that(longint'(data) == tb.u_tm.granted, $sformatf(
              "CREDITS %0d after reset, %0d granted since", data, tb.u_tm.granted));
  tb.u_drv.rd_model(GLOBAL_BASE + 20'(REG_IRQ_EN));
  tb.u_drv.rd_expect(GLOBAL_BASE + 20'(REG_ID), ER_EGRESS_ID);
  tb.u_drv.wait_idle();
  tb.u_drv.rd_expect(GLOBAL_BASE + 20'(REG_STATUS), 32'h3);
  er_watch = 1'b0;

  // the program again, the headers left over and fresh ones with a few bad headers
  tb.u_sink.ready_pct = 70;
  u_prog.load_l2l3(1'b0);
  tb.u_sb.new_program(LATENCY_SHALLOW);
  for (int unsigned i = 0; i < headers_after; i++) send(er_header(1'b1));
  drain();
  check_counters();
  tb.u_drv.rd(GLOBAL_BASE + 20'(REG_ERR_STATUS), data);
  expect_that(data[ERR_BAD_HDR_BIT] == (er_bad_sent != 0), $sformatf(
              "ERR_STATUS %08h after %0d bad headers", data, er_bad_sent));
  expect_that(tb.irq === (data[ERR_BAD_HDR_BIT] == 1'b1), "o_irq does not follow bad_hdr");
  expect_that(tb.u_sb.resets == 2, "two resets seen");
  expect_that(er_reset_clocks >= 6 && er_low_checks > 0, $sformatf(
              "%0d reset clocks watched", er_reset_clocks));

  u_sprog.compare_arrays();
  expect_that(
      u_sprog.compare_rows == u_sprog.all_rows() && u_sprog.compare_bad == 0, $sformatf(
      "%0d of %0d stateful rows differ from the model", u_sprog.compare_bad, u_sprog.compare_rows));
  $display("test: %0d reset clocks, %0d output checks, %0d bad headers after reset",
           er_reset_clocks, er_low_checks, er_bad_sent);
  finish(headers_after);
endtask

task automatic dispatch_egress_reset(input string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "egress_reset": test_egress_reset();
    default: found = 1'b0;
  endcase
endtask
