module pzl_csr_tb #(
    // a netlist has no counter register to start near its largest value
    parameter bit COUNTER_PRESET = 1'b1
);

  import pzl_pkg::*;
  import pzl_phv_pkg::*;
  import pzl_cfg_pkg::*;

  localparam int unsigned PLANNED_CHECKS = 2100;
  localparam int unsigned WATCHDOG_CYCLES = 600000;
  localparam int unsigned RING_DELAY = 16;
  localparam int unsigned RET_DELAY = 30;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [3:0] STRB_ALL = 4'hF;
  localparam logic [19:0] REG_RO_LIST[13] = '{
      20'(REG_ID),
      20'(REG_STATUS),
      20'(REG_REFUSED),
      20'(REG_CREDITS),
      20'(REG_IN_FLIGHT),
      20'(REG_PKT_IN),
      20'(REG_PKT_OUT),
      20'(REG_UNCLAIMED),
      20'(REG_CREDIT_OVF),
      20'(REG_BAD_HDR),
      20'(REG_BAD_CMD),
      20'(REG_BAD_ACCESS),
      20'(REG_CMD_STATUS)
  };
  localparam int unsigned COUNT_MAX = 65535;
  localparam logic [19:0] UNMAPPED_LIST[9] = '{
      20'h00040,
      20'h000FC,
      20'h00300,
      20'h00043,
      20'h00FFC,
      20'h11000,
      20'h2C000,
      20'h30000,
      20'hFFFFC
  };

  logic                        clk;
  logic                        rst_n;
  logic      [AXIL_ADDR_W-1:0] awaddr;
  logic                        awvalid;
  logic                        awready;
  logic      [AXIL_DATA_W-1:0] wdata;
  logic      [            3:0] wstrb;
  logic                        wvalid;
  logic                        wready;
  logic      [            1:0] bresp;
  logic                        bvalid;
  logic                        bready;
  logic      [AXIL_ADDR_W-1:0] araddr;
  logic                        arvalid;
  logic                        arready;
  logic      [AXIL_DATA_W-1:0] rdata;
  logic      [            1:0] rresp;
  logic                        rvalid;
  logic                        rready;
  logic                        irq;
  ring_t                       ring_out;
  ring_t                       ring_in;
  logic                        enable;
  logic                        deep;
  logic      [            3:0] first_table;
  logic                        init_done;
  logic                        setting_hold;
  logic                        ctrl_req_valid;
  ctrl_req_t                   ctrl_req;
  logic                        ctrl_req_ready;
  logic                        ctrl_ret_valid;
  ctrl_req_t                   ctrl_ret;
  logic                        slot_admit;
  logic                        hdr_ready;
  logic                        slot_retired;
  logic      [   CREDIT_W-1:0] credits;
  logic                        credit_overflow;
  logic                        bad_hdr;
  logic                        digest_drop;
  logic                        pkt_in;
  logic                        pkt_out;

  pzl_csr dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_axil_awaddr    (awaddr),
      .i_axil_awvalid   (awvalid),
      .o_axil_awready   (awready),
      .i_axil_wdata     (wdata),
      .i_axil_wstrb     (wstrb),
      .i_axil_wvalid    (wvalid),
      .o_axil_wready    (wready),
      .o_axil_bresp     (bresp),
      .o_axil_bvalid    (bvalid),
      .i_axil_bready    (bready),
      .i_axil_araddr    (araddr),
      .i_axil_arvalid   (arvalid),
      .o_axil_arready   (arready),
      .o_axil_rdata     (rdata),
      .o_axil_rresp     (rresp),
      .o_axil_rvalid    (rvalid),
      .i_axil_rready    (rready),
      .o_irq            (irq),
      .o_ring           (ring_out),
      .i_ring           (ring_in),
      .o_enable         (enable),
      .o_deep           (deep),
      .o_first_table    (first_table),
      .o_init_done      (init_done),
      .o_setting_hold   (setting_hold),
      .o_ctrl_req_valid (ctrl_req_valid),
      .o_ctrl_req       (ctrl_req),
      .i_ctrl_req_ready (ctrl_req_ready),
      .i_ctrl_ret_valid (ctrl_ret_valid),
      .i_ctrl_ret       (ctrl_ret),
      .i_slot_admit     (slot_admit),
      .i_hdr_ready      (hdr_ready),
      .i_slot_retired   (slot_retired),
      .i_credits        (credits),
      .i_credit_overflow(credit_overflow),
      .i_bad_hdr        (bad_hdr),
      .i_digest_drop    (digest_drop),
      .i_pkt_in         (pkt_in),
      .i_pkt_out        (pkt_out)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned cycle;
  always @(posedge clk) cycle++;

  // bookkeeping
  int unsigned checks;
  string       section;
  int unsigned errors;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  initial begin
    #(10 * WATCHDOG_CYCLES);
    $error("watchdog: bench did not finish, in %s", section);
    $fatal(1, "FAIL");
  end

  // ring responder: a loop of RING_DELAY registers with a register file
  logic        [31:0] ring_regs [bit          [19:0]];
  ring_t              ring_line [RING_DELAY];
  int unsigned        ring_sent;

  function automatic bit ring_mapped(logic [19:0] addr);
    logic [ 7:0] unit;
    logic [11:0] offset;
    unit   = addr[19:12];
    offset = addr[11:0];
    if (!((unit == 8'h10) || (unit == 8'hE0) || (unit == 8'hF0) ||
          (unit >= 8'h20 && unit < 8'h2C))) begin
      return 1'b0;
    end
    return (offset < 12'h900) && (offset[1:0] == 2'b00);
  endfunction

  function automatic ring_t ring_answer(ring_t t);
    ring_t r;
    r = t;
    if (!t.valid || !ring_mapped(t.addr)) begin
      return r;
    end
    if (t.addr[19:16] == 4'h2 && t.addr[11:0] == SREG_STATUS) begin
      // read-only: reads answer, writes pass unacknowledged
      if (!t.write) begin
        r.data = 32'h1;
        r.ack  = 1'b1;
      end
      return r;
    end
    if (t.write) begin
      ring_regs[t.addr] = t.data;
    end else begin
      r.data = ring_regs.exists(t.addr) ? ring_regs[t.addr] : 32'h0;
    end
    r.ack = 1'b1;
    return r;
  endfunction

  // error status and counters expected from the register map
  logic        [31:0] err_model;
  int unsigned        count_model      [ERR_BITS];
  logic        [31:0] irq_en_model;
  int unsigned        unclaimed_inject;

  function automatic bit has_counter(int unsigned b);
    return b != ERR_DIGEST_DROP_BIT;
  endfunction

  function automatic logic [19:0] counter_addr(int unsigned b);
    unique case (b)
      ERR_REFUSED_BIT: return 20'(REG_REFUSED);
      ERR_UNCLAIMED_BIT: return 20'(REG_UNCLAIMED);
      ERR_CREDIT_OVF_BIT: return 20'(REG_CREDIT_OVF);
      ERR_BAD_HDR_BIT: return 20'(REG_BAD_HDR);
      ERR_BAD_CMD_BIT: return 20'(REG_BAD_CMD);
      default: return 20'(REG_BAD_ACCESS);
    endcase
  endfunction

  function automatic void count_error(int unsigned b, int unsigned n);
    err_model[b] = 1'b1;
    if (has_counter(b)) begin
      count_model[b] = (count_model[b] + n > COUNT_MAX) ? COUNT_MAX : count_model[b] + n;
    end
  endfunction

  function automatic bit staging_offset(logic [11:0] offset);
    return (offset >= REG_STAGING) && (offset < REG_STAGING + 12'(4 * STAGING_WORDS));
  endfunction

  function automatic bit ring_acks(logic [19:0] addr, bit write);
    return ring_mapped(addr) && !(write && addr[19:16] == 4'h2 && addr[11:0] == SREG_STATUS);
  endfunction

  // accesses answered SLVERR for their address or strobes
  function automatic bit bad_write(logic [19:0] byte_addr, logic [3:0] strb);
    logic [19:0] addr;
    logic [11:0] offset;
    addr   = {byte_addr[19:2], 2'b00};
    offset = addr[11:0];
    if (strb != STRB_ALL) return 1'b1;
    if (addr[19:12] != 8'h00) return !ring_acks(addr, 1'b1);
    if (staging_offset(offset)) return 1'b0;
    if (offset inside {REG_CTRL, REG_ERR_STATUS, REG_IRQ_EN, REG_ERR_CLEAR}) return 1'b0;
    return !(offset inside {REG_CMD, REG_CMD_ADDR});
  endfunction

  function automatic bit bad_read(logic [19:0] byte_addr);
    logic [19:0] addr;
    logic [11:0] offset;
    addr   = {byte_addr[19:2], 2'b00};
    offset = addr[11:0];
    if (addr[19:12] != 8'h00) return !ring_acks(addr, 1'b0);
    if (staging_offset(offset)) return 1'b0;
    return !((offset <= REG_ERR_CLEAR) || (offset inside {REG_CMD, REG_CMD_ADDR, REG_CMD_STATUS}));
  endfunction

  function automatic bit cmd_listed(logic [31:0] data);
    logic [2:0] op;
    op = data[CMD_OP_LSB+:3];
    if (op == 3'(OP_FLIP)) return 1'b1;
    return (op inside {3'(OP_WRITE), 3'(OP_READ), 3'(OP_READ_CLEAR)}) &&
        (data[CMD_TABLE_LSB+:4] <= 4'(TBL_METER)) && (32'(data[CMD_STAGE_LSB+:4]) < NUM_STAGES);
  endfunction

  // errors of a completed write or read, refused writes aside
  function automatic void write_answered(logic [19:0] addr, logic [31:0] data, logic [3:0] strb);
    if (bad_write(addr, strb)) begin
      count_error(ERR_BAD_ACCESS_BIT, 1);
    end else if ({addr[19:2], 2'b00} == 20'(REG_CMD) && !cmd_listed(data)) begin
      count_error(ERR_BAD_CMD_BIT, 1);
    end
  endfunction

  function automatic void read_answered(logic [19:0] addr);
    if (bad_read(addr)) count_error(ERR_BAD_ACCESS_BIT, 1);
  endfunction

  // errors raised on the status inputs and by slots that no unit claimed
  always @(posedge clk) begin
    if (!rst_n) begin
      err_model = '0;
      foreach (count_model[b]) count_model[b] = 0;
    end else begin
      if (credit_overflow) count_error(ERR_CREDIT_OVF_BIT, 1);
      if (bad_hdr) count_error(ERR_BAD_HDR_BIT, 1);
      if (digest_drop) count_error(ERR_DIGEST_DROP_BIT, 1);
      if (ctrl_ret_valid && !ctrl_ret.ctrl.claimed &&
          (ctrl_ret.ctrl.op inside {OP_WRITE, OP_READ, OP_READ_CLEAR})) begin
        count_error(ERR_UNCLAIMED_BIT, 1);
      end
    end
  end

  // ingress and deparser side
  typedef struct {
    slot_kind_e kind;
    ctrl_req_t  req;
  } flight_t;

  logic        [CTRL_DATA_BITS-1:0] table_mem            [bit         [23:0]];
  flight_t                          flight_line          [RET_DELAY];
  ctrl_req_t                        taken_cmds           [        $];
  int unsigned                      init_taken;
  int unsigned                      init_order_bad;
  int unsigned                      init_done_cycle;
  int unsigned                      last_init_take_cycle;
  int unsigned                      take_pct;
  int unsigned                      pkt_admit_left;
  bit                               hold_returns;
  int unsigned                      ret_cycle            [        $];
  int unsigned                      ring_send_cycle      [        $];

  function automatic bit [23:0] table_key(ctrl_t c);
    return {c.stage, c.tbl, c.addr};
  endfunction

  function automatic ctrl_req_t execute(ctrl_req_t req);
    ctrl_req_t r;
    r = req;
    r.ctrl.claimed = (req.ctrl.op == OP_INIT) || (req.ctrl.op == OP_FLIP) || (req.ctrl.tbl <= TBL_INSTR);
    if (req.ctrl.op == OP_INIT || req.ctrl.op == OP_FLIP || !r.ctrl.claimed) begin
      return r;
    end
    unique case (req.ctrl.op)
      OP_WRITE: table_mem[table_key(req.ctrl)] = req.data;
      OP_READ, OP_READ_CLEAR: begin
        r.data = table_mem.exists(table_key(req.ctrl)) ? table_mem[table_key(req.ctrl)] : '0;
        if (req.ctrl.op == OP_READ_CLEAR) table_mem[table_key(req.ctrl)] = '0;
      end
      default: begin
      end
    endcase
    return r;
  endfunction

  task automatic env_reset();
    for (int i = 0; i < RING_DELAY; i++) ring_line[i] = '0;
    for (int i = 0; i < RET_DELAY; i++) flight_line[i] = '{kind: SLOT_IDLE, req: '0};
    ring_in = '0;
    ctrl_req_ready = 1'b0;
    ctrl_ret_valid = 1'b0;
    ctrl_ret = '0;
    slot_admit = 1'b0;
    slot_retired = 1'b0;
    init_taken = 0;
    unclaimed_inject = 0;
  endtask

  always @(negedge clk) begin
    bit take;
    flight_t enter;
    #1;
    if (!rst_n) begin
      check(!awready && !wready && !arready && !bvalid && !rvalid && !irq,
            "AXI4-Lite channel active in reset");
      check(!ctrl_req_valid && !ring_out.valid, "request during reset");
      env_reset();
    end else begin
      // ring loop
      if (ring_out.valid) begin
        ring_sent++;
        ring_send_cycle.push_back(cycle);
      end
      ring_in = ring_line[RING_DELAY-1];
      for (int i = RING_DELAY - 1; i > 0; i--) ring_line[i] = ring_line[i-1];
      ring_line[0] = ring_answer(ring_out);

      // slot taker with control priority over bench packets
      ctrl_req_ready = ($urandom_range(0, 99) < take_pct);
      take = ctrl_req_valid && ctrl_req_ready;
      enter = '{kind: SLOT_IDLE, req: '0};
      if (take) begin
        enter.kind = (ctrl_req.ctrl.op == OP_FLIP) ? SLOT_FLIP : SLOT_CTRL;
        enter.req  = execute(ctrl_req);
        if (ctrl_req.ctrl.op == OP_INIT) begin
          if (ctrl_req.ctrl.addr != 16'(init_taken) || ctrl_req.data != '0) init_order_bad++;
          init_taken++;
          last_init_take_cycle = cycle;
        end else begin
          taken_cmds.push_back(ctrl_req);
        end
      end else if (pkt_admit_left > 0) begin
        enter.kind = SLOT_PKT;
        pkt_admit_left--;
      end
      slot_admit = (enter.kind != SLOT_IDLE);

      // deparser end of the line
      if (hold_returns) begin
        slot_retired   = 1'b0;
        ctrl_ret_valid = 1'b0;
        check(enter.kind == SLOT_IDLE, "bench: slot admitted while returns are held");
      end else begin
        slot_retired = (flight_line[RET_DELAY-1].kind != SLOT_IDLE);
        ctrl_ret_valid = (flight_line[RET_DELAY-1].kind == SLOT_CTRL) ||
            (flight_line[RET_DELAY-1].kind == SLOT_FLIP);
        ctrl_ret = flight_line[RET_DELAY-1].req;
        if (ctrl_ret_valid && ctrl_ret.ctrl.op != OP_INIT) ret_cycle.push_back(cycle);
        // returns of posted writes that no unit claimed, in free return clocks
        if (!ctrl_ret_valid && unclaimed_inject > 0) begin
          ctrl_ret_valid = 1'b1;
          ctrl_ret = '0;
          ctrl_ret.ctrl.op = OP_WRITE;
          unclaimed_inject--;
        end
        for (int i = RET_DELAY - 1; i > 0; i--) flight_line[i] = flight_line[i-1];
        flight_line[0] = enter;
      end
      if (init_done && init_done_cycle == 0) init_done_cycle = cycle;
    end
  end

  // AXI4-Lite master
  int unsigned aw_cycles[$];

  always @(negedge clk) begin
    #1;
    if (rst_n && awvalid && awready) aw_cycles.push_back(cycle);
  end

  task automatic axi_write(input logic [19:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           output logic [1:0] resp);
    bit aw_done;
    bit w_done;
    @(negedge clk);
    awaddr  = addr;
    awvalid = 1'b1;
    wdata   = data;
    wstrb   = strb;
    wvalid  = 1'b1;
    aw_done = 1'b0;
    w_done  = 1'b0;
    #1;
    while (!(aw_done && w_done)) begin
      if (awvalid && awready) aw_done = 1'b1;
      if (wvalid && wready) w_done = 1'b1;
      @(negedge clk);
      if (aw_done) awvalid = 1'b0;
      if (w_done) wvalid = 1'b0;
      #1;
      if (!rst_n) begin
        awvalid = 1'b0;
        wvalid = 1'b0;
        resp = 2'b11;
        return;
      end
    end
    while (!(bvalid && bready)) begin
      @(negedge clk);
      #1;
      if (!rst_n) begin
        resp = 2'b11;
        return;
      end
    end
    resp = bresp;
    write_answered(addr, data, strb);
    @(posedge clk);
  endtask

  task automatic axi_read(input logic [19:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    @(negedge clk);
    araddr  = addr;
    arvalid = 1'b1;
    #1;
    while (!arready) begin
      @(negedge clk);
      #1;
      if (!rst_n) begin
        arvalid = 1'b0;
        resp = 2'b11;
        return;
      end
    end
    @(negedge clk);
    arvalid = 1'b0;
    araddr  = 20'($urandom());
    #1;
    while (!(rvalid && rready)) begin
      @(negedge clk);
      #1;
      if (!rst_n) begin
        resp = 2'b11;
        return;
      end
    end
    data = rdata;
    resp = rresp;
    read_answered(addr);
    @(posedge clk);
  endtask

  // Header hold of parse depth and dependency changes. A write's check clock
  // is the clock of its later handshake. An accepted change must hold from
  // there through the clock before its response, and nothing else may hold.
  bit                 mon_aw;
  bit                 mon_w;
  bit                 mon_open;
  logic        [19:0] mon_addr;
  logic        [31:0] mon_data;
  logic        [ 3:0] mon_strb;
  bit                 hold_trace        [$];
  bit                 deep_model;
  int unsigned        hold_windows;
  int unsigned        hold_long_windows;
  int unsigned        hold_longest;

  function automatic bit dependency_addr(logic [19:0] byte_addr);
    return (byte_addr[19:16] == 4'h2) && (32'(byte_addr[15:12]) < NUM_STAGES) &&
        ({byte_addr[11:2], 2'b00} == SREG_DEPENDENCY);
  endfunction

  task automatic judge_hold_window();
    bit setting;
    bit expect_hold;
    bit same;
    setting = (mon_strb == STRB_ALL) &&
        (dependency_addr(mon_addr) ||
         (({mon_addr[19:2], 2'b00} == 20'(REG_CTRL)) && (mon_data[CTRL_DEEP_BIT] != deep_model)));
    expect_hold = setting && (bresp == OKAY);
    same = 1'b1;
    foreach (hold_trace[i]) same &= (hold_trace[i] == expect_hold);
    check(same, $sformatf(
          "header hold of the write of 0x%05h over its %0d clocks, expected %0b throughout",
          mon_addr,
          hold_trace.size(),
          expect_hold
          ));
    check(!setting_hold, "header hold in the first clock of the write response");
    if (expect_hold) begin
      hold_windows++;
      if (hold_trace.size() > hold_longest) hold_longest = hold_trace.size();
      if (dependency_addr(mon_addr)) begin
        check(hold_trace.size() > RING_DELAY, $sformatf(
              "dependency write held headers for %0d clocks only", hold_trace.size()));
        if (hold_trace.size() > 2 * RING_DELAY) hold_long_windows++;
      end else begin
        check(hold_trace.size() == 1, $sformatf(
              "parse depth change held headers for %0d clocks", hold_trace.size()));
      end
    end
    if ((mon_strb == STRB_ALL) && ({mon_addr[19:2], 2'b00} == 20'(REG_CTRL)) && (bresp == OKAY)) begin
      deep_model = mon_data[CTRL_DEEP_BIT];
    end
  endtask

  always @(negedge clk) begin
    #3;
    if (!rst_n) begin
      mon_aw = 1'b0;
      mon_w = 1'b0;
      mon_open = 1'b0;
      deep_model = 1'b0;
      hold_trace.delete();
      check(!setting_hold, "header hold during reset");
    end else begin
      if (awvalid && awready) begin
        mon_aw   = 1'b1;
        mon_addr = awaddr;
      end
      if (wvalid && wready) begin
        mon_w    = 1'b1;
        mon_data = wdata;
        mon_strb = wstrb;
      end
      if (mon_aw && mon_w && !mon_open) begin
        mon_open = 1'b1;
        hold_trace.delete();
      end
      if (mon_open && bvalid) begin
        judge_hold_window();
        mon_open = 1'b0;
        mon_aw   = 1'b0;
        mon_w    = 1'b0;
      end else if (mon_open) begin
        hold_trace.push_back(setting_hold);
      end else begin
        check(!setting_hold, "header hold outside a write");
      end
    end
  end

  // response backpressure
  int unsigned stall_pct;

  always @(negedge clk) begin
    bready = ($urandom_range(0, 99) >= stall_pct);
    rready = ($urandom_range(0, 99) >= stall_pct);
  end

  // write with its address and data started apart
  task automatic axi_write_timed(input logic [19:0] addr, input logic [31:0] data,
                                 input int unsigned aw_delay, input int unsigned w_delay,
                                 output logic [1:0] resp);
    bit aw_done;
    bit w_done;
    int unsigned t;
    aw_done = 1'b0;
    w_done = 1'b0;
    t = 0;
    @(negedge clk);
    while (!(aw_done && w_done)) begin
      // the channel payload is scrambled whenever its valid is low
      awvalid = !aw_done && (t >= aw_delay);
      awaddr  = awvalid ? addr : 20'($urandom());
      wvalid  = !w_done && (t >= w_delay);
      wdata   = wvalid ? data : $urandom();
      wstrb   = wvalid ? STRB_ALL : 4'($urandom());
      #1;
      if (awvalid && awready) aw_done = 1'b1;
      if (wvalid && wready) w_done = 1'b1;
      @(negedge clk);
      t++;
    end
    awvalid = 1'b0;
    wvalid  = 1'b0;
    awaddr  = 20'($urandom());
    wdata   = $urandom();
    #1;
    while (!(bvalid && bready)) begin
      @(negedge clk);
      #1;
    end
    resp = bresp;
    write_answered(addr, data, STRB_ALL);
    @(posedge clk);
  endtask

  task automatic wr(input logic [19:0] addr, input logic [31:0] data, input logic [1:0] exp_resp,
                    input string what);
    logic [1:0] resp;
    axi_write(addr, data, STRB_ALL, resp);
    check(resp == exp_resp, $sformatf(
          "%s: write of 0x%05h answered %0d, expected %0d", what, addr, resp, exp_resp));
  endtask

  task automatic rd(input logic [19:0] addr, input logic [31:0] exp_data,
                    input logic [1:0] exp_resp, input string what);
    logic [31:0] data;
    logic [ 1:0] resp;
    axi_read(addr, data, resp);
    check(resp == exp_resp, $sformatf(
          "%s: read of 0x%05h answered %0d, expected %0d", what, addr, resp, exp_resp));
    check(data == exp_data, $sformatf(
          "%s: read of 0x%05h gave 0x%08h, expected 0x%08h", what, addr, data, exp_data));
  endtask

  task automatic rd_get(input logic [19:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    axi_read(addr, data, resp);
    check(resp == OKAY, $sformatf("read of 0x%05h answered %0d", addr, resp));
  endtask

  task automatic clocks(int unsigned n);
    repeat (n) @(negedge clk);
  endtask

  // error status, every counter and the interrupt against the model
  task automatic check_errors(input string what);
    rd(REG_ERR_STATUS, err_model, OKAY, {what, ", ERR_STATUS"});
    for (int b = 0; b < ERR_BITS; b++) begin
      if (has_counter(b)) begin
        rd(counter_addr(b), 32'(count_model[b]), OKAY, $sformatf("%s, counter of bit %0d", what, b
           ));
      end
    end
    @(negedge clk);
    check(irq == (|(err_model & irq_en_model)), $sformatf(
          "%s: irq %0b with ERR_STATUS 0x%02h and IRQ_EN 0x%02h", what, irq, err_model, irq_en_model
          ));
  endtask

  task automatic set_irq_en(input logic [31:0] value);
    wr(REG_IRQ_EN, value, OKAY, "IRQ_EN");
    irq_en_model = value & 32'h7F;
  endtask

  // status inputs held high for n clocks
  task automatic pulse_inputs(input logic [ERR_BITS-1:0] mask, input int unsigned n);
    @(negedge clk);
    credit_overflow = mask[ERR_CREDIT_OVF_BIT];
    bad_hdr = mask[ERR_BAD_HDR_BIT];
    digest_drop = mask[ERR_DIGEST_DROP_BIT];
    repeat (n) @(negedge clk);
    credit_overflow = 1'b0;
    bad_hdr = 1'b0;
    digest_drop = 1'b0;
  endtask

  task automatic inject_unclaimed(input int unsigned n);
    @(negedge clk);
    unclaimed_inject = n;
    while (unclaimed_inject > 0) @(negedge clk);
  endtask

  // n errors of one kind through the register port or the status inputs
  task automatic raise_error(input int unsigned b, input int unsigned n);
    logic [1:0] wresp;
    if (b == ERR_CREDIT_OVF_BIT || b == ERR_BAD_HDR_BIT || b == ERR_DIGEST_DROP_BIT) begin
      pulse_inputs(ERR_BITS'(1) << b, n);
      return;
    end
    for (int i = 0; i < n; i++) begin
      unique case (b)
        ERR_REFUSED_BIT: begin
          hdr_ready = 1'b1;
          wr(REG_CTRL, 32'(1) << CTRL_DEEP_BIT, SLVERR, "deep change while headers can enter");
          hdr_ready = 1'b0;
          count_error(ERR_REFUSED_BIT, 1);
        end
        ERR_UNCLAIMED_BIT: wr(REG_CMD, cmd_word(OP_WRITE, TBL_COUNTER, 7), OKAY, "unclaimed write");
        ERR_BAD_CMD_BIT: wr(REG_CMD, cmd_word(OP_READ, 12, 0), SLVERR, "command table 12");
        default: begin
          unique case (i % 6)
            0: rd(20'h00040, 32'h0, SLVERR, "read of an unmapped address");
            1: wr(REG_BAD_ACCESS, 32'hFFFF_FFFF, SLVERR, "write to a read-only counter");
            2: begin
              axi_write(REG_CTRL, 32'h0000_00F3, 4'hE, wresp);
              check(wresp == SLVERR, "partial wstrb answered OKAY");
            end
            3: wr(stage_addr(7, 12'hF00), 32'h1, SLVERR, "ring write nobody answers");
            4: rd(stage_addr(7, 12'hF00), 32'h0, SLVERR, "ring read nobody answers");
            default: wr(20'h50000, 32'h1, SLVERR, "write to a unit that does not exist");
          endcase
        end
      endcase
    end
    if (b == ERR_UNCLAIMED_BIT) clocks(RET_DELAY + 5);
  endtask

  // a write and a read taken in one clock, with status pulses and an unclaimed return in that clock
  task automatic together(input logic [19:0] waddr, input logic [31:0] wvalue,
                          input logic [3:0] strb, input logic [19:0] raddr,
                          input logic [ERR_BITS-1:0] events, output logic [1:0] wresp,
                          output logic [1:0] rresp_seen);
    bit wdone;
    bit rdone;
    @(negedge clk);
    awaddr = waddr;
    wdata = wvalue;
    wstrb = strb;
    awvalid = 1'b1;
    wvalid = 1'b1;
    araddr = raddr;
    arvalid = 1'b1;
    credit_overflow = events[ERR_CREDIT_OVF_BIT];
    bad_hdr = events[ERR_BAD_HDR_BIT];
    digest_drop = events[ERR_DIGEST_DROP_BIT];
    if (events[ERR_UNCLAIMED_BIT]) unclaimed_inject = 1;
    #1;
    check(awready && wready && arready, "write and read not taken in one clock");
    @(negedge clk);
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    credit_overflow = 1'b0;
    bad_hdr = 1'b0;
    digest_drop = 1'b0;
    #1;
    check(unclaimed_inject == 0, "unclaimed return not in the clock of the write");
    wdone = 1'b0;
    rdone = 1'b0;
    while (!(wdone && rdone)) begin
      if (bvalid && bready && !wdone) begin
        wresp = bresp;
        wdone = 1'b1;
      end
      if (rvalid && rready && !rdone) begin
        rresp_seen = rresp;
        rdone = 1'b1;
      end
      if (!(wdone && rdone)) begin
        @(negedge clk);
        #1;
      end
    end
    @(posedge clk);
  endtask

  // back-to-back writes of one address, each expected to answer SLVERR
  task automatic stream_writes(input logic [19:0] addr, input logic [31:0] data,
                               input logic [3:0] strb, input int unsigned n, input bit refused);
    int unsigned aw_sent;
    int unsigned w_sent;
    int unsigned answered;
    int unsigned wrong;
    aw_sent  = 0;
    w_sent   = 0;
    answered = 0;
    wrong    = 0;
    @(negedge clk);
    awaddr  = addr;
    wdata   = data;
    wstrb   = strb;
    awvalid = 1'b1;
    wvalid  = 1'b1;
    while (answered < n) begin
      #1;
      if (awvalid && awready) aw_sent++;
      if (wvalid && wready) w_sent++;
      if (bvalid && bready) begin
        answered++;
        if (bresp != SLVERR) wrong++;
        if (refused) begin
          count_error(ERR_REFUSED_BIT, 1);
        end else begin
          write_answered(addr, data, strb);
        end
      end
      @(negedge clk);
      if (aw_sent == n) awvalid = 1'b0;
      if (w_sent == n) wvalid = 1'b0;
    end
    check(aw_sent == n && w_sent == n && wrong == 0, $sformatf(
          "%0d writes of 0x%05h: %0d addresses, %0d data, %0d answered OKAY",
          n,
          addr,
          aw_sent,
          w_sent,
          wrong
          ));
    aw_cycles.delete();
    @(posedge clk);
  endtask

  // back-to-back reads of one address, each expected to answer SLVERR with zero data
  task automatic stream_reads(input logic [19:0] addr, input int unsigned n);
    int unsigned sent;
    int unsigned answered;
    int unsigned wrong;
    sent = 0;
    answered = 0;
    wrong = 0;
    check(bad_read(addr), "bench: streamed read of a mapped address");
    @(negedge clk);
    araddr  = addr;
    arvalid = 1'b1;
    while (answered < n) begin
      #1;
      if (arvalid && arready) sent++;
      if (rvalid && rready) begin
        answered++;
        if (rresp != SLVERR || rdata != '0) wrong++;
        read_answered(addr);
      end
      @(negedge clk);
      if (sent == n) arvalid = 1'b0;
    end
    check(sent == n && wrong == 0, $sformatf(
          "%0d reads of 0x%05h: %0d sent, %0d answered OKAY or with data", n, addr, sent, wrong));
    @(posedge clk);
  endtask

  // flat register value expected from the bench's own bookkeeping

  function automatic logic [31:0] status_value(bit init, bit idle, bit busy, bit flip);
    return {28'h0, flip, busy, idle, init};
  endfunction

  function automatic logic [31:0] cmd_word(ctrl_op_e op, int tbl, int stage);
    return 32'(op) | (32'(tbl) << CMD_TABLE_LSB) | (32'(stage) << CMD_STAGE_LSB);
  endfunction

  function automatic logic [19:0] stage_addr(int stage, logic [11:0] offset);
    return STAGE_BASE + 20'(stage) * STAGE_STRIDE + 20'(offset);
  endfunction

  // held write of a command register, with checks while it waits
  logic        [1:0] held_resp;
  bit                held_done;
  int unsigned       held_done_cycle;

  task automatic start_held_write(input logic [19:0] addr, input logic [31:0] data);
    held_done = 1'b0;
    fork
      begin
        axi_write(addr, data, STRB_ALL, held_resp);
        held_done = 1'b1;
        held_done_cycle = cycle;
      end
    join_none
  endtask

  task automatic wait_held();
    int unsigned guard;
    guard = 0;
    while (!held_done && guard < 20000) begin
      @(negedge clk);
      guard++;
    end
    check(held_done, "held write never answered");
  endtask

  // Packet counters started a few counts short of their largest value, because
  // 2^32 packets cannot be simulated. The force holds over one clock edge.
  bit          preset_request;
  logic [31:0] preset_in;
  logic [31:0] preset_out;

  if (COUNTER_PRESET) begin : g_preset
    always @(negedge clk) begin
      if (preset_request) begin
        force dut.u_regs.pkt_in_r = preset_in;
        force dut.u_regs.pkt_out_r = preset_out;
        @(negedge clk);
        release dut.u_regs.pkt_in_r;
        release dut.u_regs.pkt_out_r;
        preset_request = 1'b0;
      end
    end
  end

  logic [31:0] pkt_in_model;
  logic [31:0] pkt_out_model;

  task automatic count_packets(input int unsigned n_in, input int unsigned n_out);
    for (int i = 0; i < n_in || i < n_out; i++) begin
      @(negedge clk);
      pkt_in  = (i < n_in);
      pkt_out = (i < n_out);
    end
    @(negedge clk);
    pkt_in  = 1'b0;
    pkt_out = 1'b0;
    pkt_in_model += n_in;
    pkt_out_model += n_out;
  endtask

  task automatic check_packet_counts(input string what);
    rd(REG_PKT_IN, pkt_in_model, OKAY, {what, ", PKT_IN"});
    rd(REG_PKT_OUT, pkt_out_model, OKAY, {what, ", PKT_OUT"});
  endtask

  task automatic wait_idle_cmd();
    logic [31:0] v;
    int unsigned guard;
    guard = 0;
    do begin
      rd_get(REG_CMD_STATUS, v);
      guard++;
    end while (v[0] && guard < 200);
    check(!v[0], "command stayed busy");
  endtask

  logic [CTRL_DATA_BITS-1:0] entry;
  logic [31:0] irq_model;
  logic [31:0] cmd_addr_model;
  logic [31:0] staging_model[STAGING_WORDS];
  logic [31:0] value;
  logic [1:0] resp;
  int unsigned mark;
  int unsigned ret_mark;
  int unsigned ring_mark;
  int unsigned flip_ret_cycle;

  initial begin
    rst_n = 1'b0;
    awaddr = '0;
    awvalid = 1'b0;
    wdata = '0;
    wstrb = '0;
    wvalid = 1'b0;
    stall_pct = 0;
    araddr = '0;
    arvalid = 1'b0;
    hdr_ready = 1'b0;
    credits = '0;
    credit_overflow = 1'b0;
    bad_hdr = 1'b0;
    digest_drop = 1'b0;
    pkt_in = 1'b0;
    pkt_out = 1'b0;
    take_pct = 100;
    pkt_admit_left = 0;
    hold_returns = 1'b0;
    preset_request = 1'b0;
    init_done_cycle = 0;
    irq_en_model = 32'h0;
    env_reset();
    clocks(5);

    // read in the first clock after reset
    section = "read in the first clock after reset";
    @(negedge clk);
    rst_n   = 1'b1;
    araddr  = 20'(REG_ID);
    arvalid = 1'b1;
    #1;
    check(arready, "arready low in the first clock after reset");
    @(negedge clk);
    arvalid = 1'b0;
    #1;
    while (!rvalid) begin
      @(negedge clk);
      #1;
    end
    check(rdata == ID_VALUE && rresp == OKAY, "ID read in the first clock after reset");
    @(posedge clk);

    // register access during init
    section = "register access during init";
    rd(REG_ID, ID_VALUE, OKAY, "ID");
    rd(REG_STATUS, status_value(0, 0, 0, 0), OKAY, "STATUS during init");
    rd(REG_IRQ_EN, 32'h0, OKAY, "IRQ_EN reset value");
    check_errors("reset values");
    rd(REG_ERR_CLEAR, 32'h0, OKAY, "ERR_CLEAR reads zero");
    wr(REG_IRQ_EN, 32'h3F, OKAY, "IRQ_EN");
    rd(REG_IRQ_EN, 32'h3F, OKAY, "IRQ_EN");

    // a command before init is held until init is done
    section = "a command before init is held until init is done";
    start_held_write(REG_CMD_ADDR, 32'h0000_0123);
    clocks(100);
    check(!held_done, "CMD_ADDR write answered during init");
    wait_held();
    check(held_resp == OKAY, "held CMD_ADDR write");
    check(init_done_cycle != 0 && held_done_cycle > init_done_cycle,
          "held write answered before init done");
    check(init_taken == INIT_ROWS, $sformatf("%0d init slots, expected %0d", init_taken, INIT_ROWS
          ));
    check(init_order_bad == 0, "init slots out of order or with data");
    check(init_done_cycle == last_init_take_cycle + 1,
          "init done not right after the last init slot");
    rd(REG_CMD_ADDR, 32'h0000_0123, OKAY, "CMD_ADDR after init");
    clocks(RET_DELAY + 5);
    rd(REG_STATUS, status_value(1, 1, 0, 0), OKAY, "STATUS after init");
    rd(REG_IN_FLIGHT, 32'h0, OKAY, "IN_FLIGHT after init");

    // responses of the global block
    section = "responses of the global block";
    rd(REG_CTRL, 32'h0, OKAY, "CTRL reset value");
    rd(REG_ERR_STATUS, 32'h0, OKAY, "ERR_STATUS reset value");
    rd(REG_REFUSED, 32'h0, OKAY, "REFUSED reset value");
    wr(REG_CTRL, 32'h0000_00F1, OKAY, "CTRL");
    check(enable && !deep && first_table == 4'hF, "CTRL outputs");
    rd(REG_CTRL, 32'h0000_00F1, OKAY, "CTRL read back");
    wr(REG_CTRL, 32'hFFFF_FFF2, OKAY, "CTRL other bits");
    rd(REG_CTRL, 32'h0000_00F2, OKAY, "CTRL fields only");
    wr(REG_CTRL, 32'h0, OKAY, "CTRL clear");
    foreach (REG_RO_LIST[i]) begin
      wr(REG_RO_LIST[i], 32'hFFFF_FFFF, SLVERR, "write to read-only register");
    end
    rd(REG_ID, ID_VALUE, OKAY, "ID after write");
    rd(REG_PKT_IN, 32'h0, OKAY, "PKT_IN unchanged by write");
    foreach (UNMAPPED_LIST[i]) begin
      wr(UNMAPPED_LIST[i], 32'h1234_5678, SLVERR, "write to unmapped address");
      rd(UNMAPPED_LIST[i], 32'h0, SLVERR, "read of unmapped address");
    end
    // address bits 1:0 are ignored
    wr(20'(REG_CTRL) + 20'd2, 32'h0000_0050, OKAY, "unaligned write of CTRL");
    rd(20'(REG_CTRL), 32'h0000_0050, OKAY, "CTRL after an unaligned write");
    rd(20'(REG_CTRL) + 20'd3, 32'h0000_0050, OKAY, "unaligned read of CTRL");
    wr(REG_CTRL, 32'h0, OKAY, "CTRL clear");
    axi_write(REG_IRQ_EN, 32'h0, 4'h7, resp);
    check(resp == SLVERR, "partial wstrb answered OKAY");
    axi_write(REG_IRQ_EN, 32'h0, 4'h0, resp);
    check(resp == SLVERR, "empty wstrb answered OKAY");
    rd(REG_IRQ_EN, 32'h3F, OKAY, "IRQ_EN after partial writes");
    axi_write(stage_addr(2, SREG_HASH_SEED0), 32'h5555, 4'h3, resp);
    check(resp == SLVERR, "partial ring write answered OKAY");
    check(!ring_regs.exists(stage_addr(2, SREG_HASH_SEED0)), "partial ring write reached the ring");
    wr(REG_IRQ_EN, 32'h0, OKAY, "IRQ_EN clear");

    // staging and command registers
    section = "staging and command registers";
    for (int i = 0; i < STAGING_WORDS; i++) begin
      wr(REG_STAGING + 12'(4 * i), 32'hA500_0000 + 32'(i), OKAY, "STAGING");
    end
    for (int i = 0; i < STAGING_WORDS; i++) begin
      rd(REG_STAGING + 12'(4 * i), 32'hA500_0000 + 32'(i), OKAY, "STAGING read back");
    end
    wr(REG_STAGING + 12'(4 * STAGING_WORDS), 32'h1, SLVERR, "word past the staging");

    // one write every two clocks
    section = "one write every two clocks";
    aw_cycles.delete();
    for (int i = 0; i < 16; i++) begin
      axi_write(REG_STAGING + 12'(4 * (i % STAGING_WORDS)), 32'(i), STRB_ALL, resp);
    end
    check(aw_cycles.size() == 16, "write address handshakes counted");
    for (int i = 1; i < aw_cycles.size(); i++) begin
      check(aw_cycles[i] - aw_cycles[i-1] == 2, $sformatf(
            "writes %0d clocks apart", aw_cycles[i] - aw_cycles[i-1]));
    end

    // ring accesses
    section   = "ring accesses";
    ring_mark = ring_sent;
    wr(PARSER_BASE + 20'(PREG_CFG), 32'h0000_0A05, OKAY, "parser ring write");
    rd(PARSER_BASE + 20'(PREG_CFG), 32'h0000_0A05, OKAY, "parser ring read");
    wr(stage_addr(11, SREG_NEXT_TABLE), 32'h0000_00F3, OKAY, "stage 11 ring write");
    rd(stage_addr(11, SREG_NEXT_TABLE), 32'h0000_00F3, OKAY, "stage 11 ring read");
    wr(DEPARSER_BASE + 20'h004, 32'h8000_1234, OKAY, "deparser ring write");
    wr(DIGEST_BASE + 20'(GREG_RATE), 32'h0001_0000, OKAY, "digest ring write");
    rd(DIGEST_BASE + 20'(GREG_RATE), 32'h0001_0000, OKAY, "digest ring read");
    wr(stage_addr(0, SREG_STATUS), 32'h1, SLVERR, "write to read-only ring register");
    rd(stage_addr(0, SREG_STATUS), 32'h1, OKAY, "read of read-only ring register");
    wr(stage_addr(0, 12'hF00), 32'h1, SLVERR, "ring write nobody answers");
    rd(stage_addr(0, 12'hF00), 32'h0, SLVERR, "ring read nobody answers");
    check(ring_sent == ring_mark + 11, $sformatf("%0d ring transactions", ring_sent - ring_mark));

    // reads answered while a ring write is on the ring, one ring transaction at a time
    section = "reads answered while a ring write is on the ring, one ring transaction at a time";
    start_held_write(stage_addr(1, SREG_HASH_SEED1), 32'hCAFE_0001);
    clocks(2);
    rd(REG_ID, ID_VALUE, OKAY, "ID during a ring write");
    rd(stage_addr(11, SREG_NEXT_TABLE), 32'h0000_00F3, OKAY, "ring read behind a ring write");
    wait_held();
    check(held_resp == OKAY, "ring write behind reads");
    rd(stage_addr(1, SREG_HASH_SEED1), 32'hCAFE_0001, OKAY, "ring write landed");

    // every SLVERR above was a bad access
    section = "every SLVERR above was a bad access";
    check(count_model[ERR_BAD_ACCESS_BIT] == 2 * $size(UNMAPPED_LIST) + $size(REG_RO_LIST) + 7,
          $sformatf("bench counted %0d bad accesses", count_model[ERR_BAD_ACCESS_BIT]));
    irq_en_model = 32'h0;
    check_errors("bad accesses of the register map");
    wr(REG_ERR_STATUS, 32'(1) << ERR_BAD_ACCESS_BIT, OKAY, "clear bad_access");
    err_model = 0;
    check_errors("bad_access cleared, counter kept");

    // bad commands
    section   = "bad commands";
    err_model = 0;
    wr(REG_CMD, cmd_word(OP_NOP, 0, 0), SLVERR, "command op 0");
    wr(REG_CMD, cmd_word(OP_INIT, 0, 0), SLVERR, "command op 5");
    wr(REG_CMD, 32'h0000_0007, SLVERR, "command op 7");
    wr(REG_CMD, cmd_word(OP_WRITE, 10, 0), SLVERR, "command table 10");
    wr(REG_CMD, cmd_word(OP_READ, 15, 0), SLVERR, "command table 15");
    wr(REG_CMD, cmd_word(OP_WRITE, 0, 12), SLVERR, "command stage 12");
    check(taken_cmds.size() == 0, "bad command issued a slot");
    err_model[ERR_BAD_CMD_BIT] = 1'b1;
    rd(REG_ERR_STATUS, err_model, OKAY, "bad command error bit");
    wr(REG_ERR_STATUS, 32'hFFFF_FFFF, OKAY, "ERR_STATUS clear");
    err_model = 0;
    rd(REG_ERR_STATUS, 32'h0, OKAY, "ERR_STATUS cleared");

    // a table write, then a read of the same entry
    section = "a table write, then a read of the same entry";
    for (int i = 0; i < STAGING_WORDS; i++) begin
      entry[32*i+:32] = $urandom();
      wr(REG_STAGING + 12'(4 * i), entry[32*i+:32], OKAY, "STAGING");
    end
    wr(REG_CMD_ADDR, 32'h0000_0456, OKAY, "CMD_ADDR");
    wr(REG_CMD, cmd_word(OP_WRITE, TBL_ACTION_DATA, 4), OKAY, "write command");
    wait_idle_cmd();
    check(taken_cmds.size() == 1, "write command slot");
    if (taken_cmds.size() > 0) begin
      check(
          taken_cmds[0].ctrl.op == OP_WRITE && taken_cmds[0].ctrl.tbl == TBL_ACTION_DATA &&
            taken_cmds[0].ctrl.stage == 4'd4 && taken_cmds[0].ctrl.addr == 16'h0456 &&
            taken_cmds[0].ctrl.flip_mask == '0 && taken_cmds[0].data == entry,
          "write command slot contents");
    end
    for (int i = 0; i < STAGING_WORDS; i++) begin
      wr(REG_STAGING + 12'(4 * i), 32'h0, OKAY, "STAGING clear");
    end

    // read outstanding: staging writes and the next command are held, reads are not
    section = "read outstanding: staging writes and the next command are held, reads are not";
    wr(REG_CMD, cmd_word(OP_READ, TBL_ACTION_DATA, 4), OKAY, "read command");
    ret_mark = ret_cycle.size();
    rd(REG_CMD_STATUS, 32'h1, OKAY, "busy while a read is outstanding");
    start_held_write(REG_STAGING + 12'h004, 32'hBEEF_0001);
    clocks(3);
    rd(REG_STAGING + 12'h004, 32'h0, OKAY, "staging read while a write is held");
    rd(REG_STATUS, status_value(1, 0, 1, 0), OKAY, "STATUS while a read is outstanding");
    check(!held_done, "staging write answered while busy");
    wait_held();
    check(held_resp == OKAY, "held staging write");
    check(ret_cycle.size() == ret_mark + 1 && held_done_cycle > ret_cycle[ret_mark],
          "staging write answered before the read returned");
    for (int i = 0; i < STAGING_WORDS; i++) begin
      rd(REG_STAGING + 12'(4 * i), (i == 1) ? 32'hBEEF_0001 : entry[32*i+:32], OKAY,
         "staging after read and held write");
    end

    // back-to-back commands, none lost
    section = "back-to-back commands, none lost";
    mark = taken_cmds.size();
    wr(REG_CMD_ADDR, 32'h0000_0456, OKAY, "CMD_ADDR");
    wr(REG_CMD, cmd_word(OP_READ_CLEAR, TBL_ACTION_DATA, 4), OKAY, "read-and-clear command");
    ret_mark = ret_cycle.size();
    start_held_write(REG_CMD, cmd_word(OP_READ, TBL_ACTION_DATA, 4));
    wait_held();
    check(held_resp == OKAY, "second command");
    check(ret_cycle.size() >= ret_mark + 1 && held_done_cycle > ret_cycle[ret_mark],
          "second command answered before the first returned");
    start_held_write(REG_CMD_ADDR, 32'h0000_0457);
    wait_held();
    wr(REG_CMD, cmd_word(OP_WRITE, TBL_EXACT, 0), OKAY, "third command");
    wait_idle_cmd();
    clocks(RET_DELAY + 5);
    check(taken_cmds.size() == mark + 3, $sformatf(
          "%0d of 3 commands issued", taken_cmds.size() - mark));
    if (taken_cmds.size() == mark + 3) begin
      check(
          taken_cmds[mark].ctrl.op == OP_READ_CLEAR && taken_cmds[mark+1].ctrl.op == OP_READ &&
            taken_cmds[mark+2].ctrl.op == OP_WRITE && taken_cmds[mark+2].ctrl.addr == 16'h0457,
          "commands out of order");
    end
    // the read after the read-and-clear sees zero
    section = "the read after the read-and-clear sees zero";
    for (int i = 0; i < STAGING_WORDS; i++) begin
      rd(REG_STAGING + 12'(4 * i), 32'h0, OKAY, "staging after a read of a cleared entry");
    end

    // unclaimed command
    section = "unclaimed command";
    wr(REG_STAGING, 32'h1111_1111, OKAY, "STAGING");
    wr(REG_CMD, cmd_word(OP_READ, TBL_METER, 2), OKAY, "read of a table not built");
    wait_idle_cmd();
    rd(REG_CMD_STATUS, 32'h2, OKAY, "CMD_STATUS unclaimed");
    err_model[ERR_UNCLAIMED_BIT] = 1'b1;
    rd(REG_ERR_STATUS, err_model, OKAY, "unclaimed error bit");
    rd(REG_STAGING, 32'h0, OKAY, "unclaimed read returns zero");
    wr(REG_CMD, cmd_word(OP_WRITE, TBL_STASH, 2), OKAY, "claimed write");
    wait_idle_cmd();
    clocks(RET_DELAY + 5);
    rd(REG_CMD_STATUS, 32'h0, OKAY, "CMD_STATUS after a claimed command");
    wr(REG_ERR_STATUS, 32'h0000_0002, OKAY, "clear unclaimed");
    err_model = 0;

    // flip: banked ring writes of stages in the mask are held
    section   = "flip: banked ring writes of stages in the mask are held";
    ring_regs.delete(stage_addr(3, SREG_TABLE_CTRL));
    wr(REG_CMD_ADDR, 32'h0000_0008, OKAY, "flip mask");
    ret_mark = ret_cycle.size();
    wr(REG_CMD, cmd_word(OP_FLIP, 0, 0), OKAY, "flip command");
    hold_returns = 1'b1;
    rd(REG_STATUS, status_value(1, 0, 1, 1), OKAY, "STATUS during a flip");
    ring_mark = ring_sent;
    wr(stage_addr(4, SREG_EXACT_KEY), 32'h0000_0010, OKAY, "stage outside the mask during a flip");
    wr(stage_addr(3, SREG_DEPENDENCY), 32'h0, SLVERR, "dependency write during a flip");
    count_error(ERR_REFUSED_BIT, 1);
    start_held_write(stage_addr(3, SREG_TABLE_CTRL), 32'h0000_0003);
    clocks(2);
    rd(stage_addr(4, SREG_TABLE_CTRL), 32'h0, OKAY, "ring read during a held ring write");
    rd(REG_STATUS, status_value(1, 0, 1, 1), OKAY, "STATUS with a held ring write");
    check(!held_done, "banked write of a flipping stage answered");
    check(ring_sent == ring_mark + 2, "held ring write reached the ring");
    clocks(20);
    check(!held_done, "banked write of a flipping stage answered");
    hold_returns = 1'b0;
    wait_held();
    check(held_resp == OKAY, "held ring write");
    check(ret_cycle.size() == ret_mark + 1, "flip returned");
    if (ret_cycle.size() == ret_mark + 1) begin
      flip_ret_cycle = ret_cycle[ret_mark];
      check(held_done_cycle > flip_ret_cycle + RING_DELAY,
            "held ring write answered before the flip returned");
      check(ring_send_cycle[ring_send_cycle.size()-1] > flip_ret_cycle,
            "held ring write sent before the flip returned");
    end
    check(
        taken_cmds[taken_cmds.size()-1].ctrl.op == OP_FLIP &&
          taken_cmds[taken_cmds.size()-1].ctrl.flip_mask == 12'h008,
        "flip slot mask");
    rd(stage_addr(3, SREG_TABLE_CTRL), 32'h3, OKAY, "held ring write landed");
    rd(REG_STATUS, status_value(1, 1, 0, 0), OKAY, "STATUS after the flip");
    err_model[ERR_REFUSED_BIT] = 1'b1;
    rd(REG_ERR_STATUS, err_model, OKAY, "refused bit");
    rd(REG_REFUSED, 32'(count_model[ERR_REFUSED_BIT]), OKAY, "REFUSED count");

    // refused changes of parse depth and dependency while not idle
    section = "refused changes of parse depth and dependency while not idle";
    pkt_admit_left = 1;
    clocks(1);
    wr(REG_CTRL, 32'h0000_0003, SLVERR, "deep change with a slot in flight");
    count_error(ERR_REFUSED_BIT, 1);
    rd(REG_CTRL, 32'h0, OKAY, "CTRL unchanged by a refused write");
    wr(stage_addr(6, SREG_DEPENDENCY), 32'h2, SLVERR, "dependency with a slot in flight");
    count_error(ERR_REFUSED_BIT, 1);
    wr(REG_CTRL, 32'h0000_0031, OKAY, "enable change with a slot in flight");
    check(!deep, "deep changed while refused");
    clocks(RET_DELAY + 5);
    hdr_ready = 1'b1;
    wr(REG_CTRL, 32'h0000_0033, SLVERR, "deep change while headers can enter");
    count_error(ERR_REFUSED_BIT, 1);
    hdr_ready = 1'b0;
    clocks(1);
    wr(REG_CTRL, 32'h0000_0032, OKAY, "deep change while idle");
    check(deep && !enable, "deep set while idle");
    wr(stage_addr(6, SREG_DEPENDENCY), 32'h2, OKAY, "dependency while idle");
    rd(stage_addr(6, SREG_DEPENDENCY), 32'h2, OKAY, "dependency landed");
    rd(REG_REFUSED, 32'(count_model[ERR_REFUSED_BIT]), OKAY, "REFUSED count");
    wr(REG_CTRL, 32'h0, OKAY, "CTRL clear");

    // header hold of accepted changes, a dependency write also behind a ring read
    section = "header hold of accepted changes of parse depth and dependency";
    mark = hold_windows;
    wr(REG_CTRL, 32'h0000_0002, OKAY, "deep set while idle");
    wr(REG_CTRL, 32'h0000_0072, OKAY, "first table change, deep kept");
    wr(stage_addr(11, SREG_DEPENDENCY), 32'h1, OKAY, "dependency of stage 11 while idle");
    together(stage_addr(2, SREG_DEPENDENCY), 32'h2, STRB_ALL, stage_addr(4, SREG_TABLE_CTRL), '0,
             resp, value[1:0]);
    check(resp == OKAY && value[1:0] == OKAY, "dependency write behind a ring read");
    axi_write(stage_addr(9, SREG_DEPENDENCY), 32'h2, 4'h3, resp);
    check(resp == SLVERR, "dependency write with partial strobes");
    wr(REG_ERR_STATUS, 32'(1) << ERR_BAD_ACCESS_BIT, OKAY, "bad access status clear");
    err_model[ERR_BAD_ACCESS_BIT] = 1'b0;
    wr(REG_CTRL, 32'h0, OKAY, "deep clear while idle");
    rd(stage_addr(2, SREG_DEPENDENCY), 32'h2, OKAY, "dependency of stage 2 landed");
    rd(stage_addr(11, SREG_DEPENDENCY), 32'h1, OKAY, "dependency of stage 11 landed");
    check(hold_windows == mark + 4, $sformatf(
          "%0d accepted changes held headers, expected 4", hold_windows - mark));

    // error status: write one to clear, a new error in the same clock stays
    section = "error status: write one to clear, a new error in the same clock stays";
    wr(REG_ERR_STATUS, 32'h3F, OKAY, "ERR_STATUS clear");
    wr(REG_IRQ_EN, 32'h0000_0008, OKAY, "IRQ_EN bad header");
    @(negedge clk);
    credit_overflow = 1'b1;
    bad_hdr = 1'b1;
    digest_drop = 1'b1;
    @(negedge clk);
    credit_overflow = 1'b0;
    bad_hdr = 1'b0;
    digest_drop = 1'b0;
    #2;
    check(irq, "irq with an enabled error");
    rd(REG_ERR_STATUS, 32'h1C, OKAY, "three pulsed errors");
    // the clear write is applied at the edge where the address is taken
    section = "the clear write is applied at the edge where the address is taken";
    @(negedge clk);
    awaddr  = REG_ERR_STATUS;
    wdata   = 32'h0000_001C;
    wstrb   = STRB_ALL;
    awvalid = 1'b1;
    wvalid  = 1'b1;
    bad_hdr = 1'b1;
    #1;
    check(awready && wready, "write channels ready");
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    bad_hdr = 1'b0;
    #1;
    check(bvalid && bresp == OKAY, "clear answered next clock");
    @(posedge clk);
    rd(REG_ERR_STATUS, 32'h08, OKAY, "error raised during its clear stays");
    check(irq, "irq kept by the new error");
    wr(REG_ERR_STATUS, 32'h08, OKAY, "clear bad header");
    #2;
    check(!irq, "irq after clear");

    // counters and pass-through status
    section = "counters and pass-through status";
    @(negedge clk);
    credits = 12'd1234;
    repeat (7) begin
      @(negedge clk);
      pkt_in  = 1'b1;
      pkt_out = 1'b1;
    end
    @(negedge clk);
    pkt_in  = 1'b0;
    pkt_out = 1'b0;
    rd(REG_CREDITS, 32'd1234, OKAY, "CREDITS");
    rd(REG_PKT_IN, 32'd7, OKAY, "PKT_IN");
    rd(REG_PKT_OUT, 32'd7, OKAY, "PKT_OUT");
    pkt_admit_left = 5;
    clocks(8);
    rd(REG_IN_FLIGHT, 32'd5, OKAY, "IN_FLIGHT");
    clocks(RET_DELAY + 5);
    rd(REG_IN_FLIGHT, 32'd0, OKAY, "IN_FLIGHT drained");

    // packet counters across their wrap
    section = "packet counters across their wrap";
    if (COUNTER_PRESET) begin
      pkt_in_model  = 32'hFFFF_FFF9;
      pkt_out_model = 32'hFFFF_FFFC;
      @(negedge clk);
      preset_in      = pkt_in_model;
      preset_out     = pkt_out_model;
      preset_request = 1'b1;
      while (preset_request) @(negedge clk);
      check_packet_counts("counters preset");
      check_packet_counts("counters read again");
      wr(REG_PKT_IN, 32'h0, SLVERR, "write to PKT_IN");
      wr(REG_PKT_OUT, 32'h0, SLVERR, "write to PKT_OUT");
      check_packet_counts("counters after writes");
      count_packets(6, 3);
      check(pkt_in_model == 32'hFFFF_FFFF && pkt_out_model == 32'hFFFF_FFFF,
            "bench: counters not at their largest value");
      check_packet_counts("counters at their largest value");
      count_packets(1, 1);
      check(pkt_in_model == 32'h0 && pkt_out_model == 32'h0, "bench: counters did not wrap");
      check_packet_counts("counters wrapped to zero");
      count_packets(9, 4);
      check_packet_counts("counters after the wrap");
    end else begin
      $display("packet counter wrap not checked: the netlist has no counter register to preset");
    end

    // slow slot taker with commands back to back
    section = "slow slot taker with commands back to back";
    take_pct = 20;
    mark = taken_cmds.size();
    for (int i = 0; i < 6; i++) begin
      wr(REG_CMD_ADDR, 32'(i), OKAY, "CMD_ADDR");
      wr(REG_CMD, cmd_word((i % 2) ? OP_READ : OP_WRITE, TBL_EXACT, 1), OKAY, "command");
    end
    wait_idle_cmd();
    check(taken_cmds.size() == mark + 6, "commands lost behind a slow slot taker");
    for (int i = 0; i < 6 && mark + i < taken_cmds.size(); i++) begin
      check(taken_cmds[mark+i].ctrl.addr == 16'(i), "command address order");
    end
    take_pct = 100;

    // random register traffic with split channels and response backpressure
    section = "random register traffic";
    stall_pct = 40;
    irq_model = 32'h0;
    cmd_addr_model = 32'h0;
    wr(REG_IRQ_EN, 32'h0, OKAY, "IRQ_EN");
    wr(REG_CMD_ADDR, 32'h0, OKAY, "CMD_ADDR");
    for (int i = 0; i < STAGING_WORDS; i++) begin
      rd_get(REG_STAGING + 12'(4 * i), staging_model[i]);
    end
    for (int n = 0; n < 400; n++) begin
      int unsigned pick;
      logic [19:0] addr;
      logic [31:0] data;
      pick = $urandom_range(0, 5);
      data = $urandom();
      unique case (pick)
        0: begin
          axi_write_timed(REG_IRQ_EN, data, $urandom_range(0, 3), $urandom_range(0, 3), resp);
          check(resp == OKAY, "random IRQ_EN write");
          irq_model = data & 32'h7F;
        end
        1: begin
          axi_write_timed(REG_CMD_ADDR, data, $urandom_range(0, 3), $urandom_range(0, 3), resp);
          check(resp == OKAY, "random CMD_ADDR write");
          cmd_addr_model = data & 32'hFFFF;
        end
        2: begin
          pick = $urandom_range(0, STAGING_WORDS - 1);
          addr = REG_STAGING + 20'(4 * pick);
          axi_write_timed(addr, data, $urandom_range(0, 3), $urandom_range(0, 3), resp);
          check(resp == OKAY, "random STAGING write");
          staging_model[pick] = data;
        end
        3: rd(REG_IRQ_EN, irq_model, OKAY, "random IRQ_EN read");
        4: rd(REG_CMD_ADDR, cmd_addr_model, OKAY, "random CMD_ADDR read");
        default: begin
          pick = $urandom_range(0, STAGING_WORDS - 1);
          rd(REG_STAGING + 12'(4 * pick), staging_model[pick], OKAY, "random STAGING read");
        end
      endcase
    end
    stall_pct = 0;
    wr(REG_IRQ_EN, 32'h0, OKAY, "IRQ_EN clear");

    // each error alone: its bit, its counter and the interrupt with and without its enable
    section = "each error alone";
    wr(REG_ERR_STATUS, 32'h7F, OKAY, "ERR_STATUS clear");
    err_model = 0;
    irq_en_model = 0;
    check_errors("before the errors one at a time");
    for (int b = 0; b < ERR_BITS; b++) begin
      set_irq_en(32'h7F & ~(32'(1) << b));
      raise_error(b, b + 2);
      check_errors($sformatf("error %0d raised, its interrupt disabled", b));
      set_irq_en(32'(1) << b);
      check_errors($sformatf("error %0d raised, its interrupt enabled", b));
      wr(REG_ERR_STATUS, 32'h7F & ~(32'(1) << b), OKAY, "clear of the other bits");
      check_errors($sformatf("error %0d kept by a clear of the other bits", b));
      wr(REG_ERR_STATUS, 32'(1) << b, OKAY, "clear of the bit");
      err_model[b] = 1'b0;
      check_errors($sformatf("error %0d cleared, its counter kept", b));
    end

    // ERR_CLEAR one bit at a time, leaving the status and the other counters
    section = "ERR_CLEAR one bit at a time";
    set_irq_en(32'h7F);
    for (int b = 0; b < ERR_BITS; b++) raise_error(b, 1);
    check_errors("every error raised again");
    for (int b = 0; b < ERR_BITS; b++) begin
      wr(REG_ERR_CLEAR, 32'(1) << b, OKAY, "ERR_CLEAR");
      if (has_counter(b)) count_model[b] = 0;
      check_errors($sformatf("ERR_CLEAR bit %0d", b));
    end
    for (int b = 0; b < ERR_BITS; b++) raise_error(b, 1);
    wr(REG_ERR_CLEAR, 32'hFFFF_FF80, OKAY, "ERR_CLEAR of bits not listed");
    check_errors("ERR_CLEAR of bits not listed");
    rd(REG_ERR_CLEAR, 32'h0, OKAY, "ERR_CLEAR reads zero");
    wr(REG_ERR_CLEAR, 32'h7F, OKAY, "ERR_CLEAR of every counter");
    foreach (count_model[b]) count_model[b] = 0;
    check_errors("ERR_CLEAR of every counter");

    // errors in the clock of their clear, and two answers in one clock
    section = "errors in the clock of their clear";
    set_irq_en(32'h0);
    for (int b = 0; b < ERR_BITS; b++) raise_error(b, 3);
    check_errors("counters before clears in the clock of their errors");
    together(
        REG_ERR_CLEAR, 32'h4E, STRB_ALL, 20'h00040,
        ERR_BITS'((1 << ERR_UNCLAIMED_BIT) | (1 << ERR_CREDIT_OVF_BIT) | (1 << ERR_BAD_HDR_BIT)),
        resp, value[1:0]);
    check(resp == OKAY && value[1:0] == SLVERR, "ERR_CLEAR and a bad read in one clock");
    count_model[ERR_UNCLAIMED_BIT] = 1;
    count_model[ERR_CREDIT_OVF_BIT] = 1;
    count_model[ERR_BAD_HDR_BIT] = 1;
    count_model[ERR_BAD_ACCESS_BIT] = 1;
    check_errors("counters cleared in the clock of their errors");
    together(REG_ERR_CLEAR, 32'(1) << ERR_BAD_HDR_BIT, STRB_ALL, 20'(REG_ID),
             ERR_BITS'(1 << ERR_CREDIT_OVF_BIT), resp, value[1:0]);
    check(resp == OKAY && value[1:0] == OKAY, "ERR_CLEAR and a read in one clock");
    count_model[ERR_BAD_HDR_BIT] = 0;
    check_errors("ERR_CLEAR of one counter while another counts");
    together(
        REG_ERR_STATUS, 32'h6E, STRB_ALL, 20'h00044,
        ERR_BITS'((1 << ERR_UNCLAIMED_BIT) | (1 << ERR_CREDIT_OVF_BIT) | (1 << ERR_BAD_HDR_BIT)),
        resp, value[1:0]);
    check(resp == OKAY && value[1:0] == SLVERR, "W1C and a bad read in one clock");
    read_answered(20'h00044);
    err_model[ERR_BAD_CMD_BIT] = 1'b0;
    check_errors("status bits raised in the clock of their clear stay");

    // a read and a write answered SLVERR in one clock
    section = "a read and a write answered SLVERR in one clock";
    together(REG_BAD_ACCESS, 32'h0, STRB_ALL, 20'h00040, '0, resp, value[1:0]);
    check(resp == SLVERR && value[1:0] == SLVERR, "two bad accesses in one clock");
    write_answered(REG_BAD_ACCESS, 32'h0, STRB_ALL);
    read_answered(20'h00040);
    check_errors("two bad accesses in one clock count two");
    together(REG_CTRL, 32'h0000_0001, 4'h3, 20'h50000, '0, resp, value[1:0]);
    check(resp == SLVERR && value[1:0] == SLVERR, "partial strobes and a missing unit");
    write_answered(REG_CTRL, 32'h0000_0001, 4'h3);
    read_answered(20'h50000);
    check_errors("partial strobes and a missing unit in one clock");
    together(REG_CMD, cmd_word(OP_WRITE, 11, 0), STRB_ALL, 20'h00300, '0, resp, value[1:0]);
    check(resp == SLVERR && value[1:0] == SLVERR, "bad command and bad read");
    write_answered(REG_CMD, cmd_word(OP_WRITE, 11, 0), STRB_ALL);
    read_answered(20'h00300);
    check_errors("a bad command and a bad read in one clock");
    hdr_ready = 1'b1;
    together(REG_CTRL, 32'(1) << CTRL_DEEP_BIT, STRB_ALL, 20'h00040, '0, resp, value[1:0]);
    hdr_ready = 1'b0;
    check(resp == SLVERR && value[1:0] == SLVERR, "refused write and bad read");
    count_error(ERR_REFUSED_BIT, 1);
    read_answered(20'h00040);
    check_errors("a refused write and a bad read in one clock");
    rd(REG_CTRL, 32'h0, OKAY, "CTRL unchanged");

    // every counter driven to 65,535 and held there
    section = "every counter driven to 65,535";
    wr(REG_ERR_CLEAR, 32'h7F, OKAY, "ERR_CLEAR of every counter");
    foreach (count_model[b]) count_model[b] = 0;
    fork
      stream_writes(REG_CMD, cmd_word(OP_NOP, 0, 0), STRB_ALL, COUNT_MAX, 1'b0);
      stream_reads(20'h00040, COUNT_MAX);
      pulse_inputs(ERR_BITS'((1 << ERR_CREDIT_OVF_BIT) | (1 << ERR_BAD_HDR_BIT)), COUNT_MAX);
      inject_unclaimed(COUNT_MAX);
    join
    check(count_model[ERR_BAD_CMD_BIT] == COUNT_MAX && count_model[ERR_BAD_ACCESS_BIT] == COUNT_MAX,
          "bench: counters not at 65,535");
    check_errors("counters at 65,535");
    fork
      stream_writes(REG_CMD, cmd_word(OP_NOP, 0, 0), STRB_ALL, 3, 1'b0);
      stream_reads(20'h00040, 3);
      pulse_inputs(ERR_BITS'((1 << ERR_CREDIT_OVF_BIT) | (1 << ERR_BAD_HDR_BIT)), 3);
      inject_unclaimed(3);
    join
    check_errors("counters held at 65,535");
    wr(REG_ERR_CLEAR, 32'(1) << ERR_BAD_ACCESS_BIT, OKAY, "ERR_CLEAR of BAD_ACCESS");
    count_model[ERR_BAD_ACCESS_BIT] = 0;
    hdr_ready = 1'b1;
    fork
      stream_writes(REG_CTRL, 32'(1) << CTRL_DEEP_BIT, STRB_ALL, COUNT_MAX + 2, 1'b1);
      stream_reads(20'h00040, 30000);
    join
    hdr_ready = 1'b0;
    check_errors("REFUSED at 65,535");

    // BAD_ACCESS from 65,534 by two in one clock
    section = "BAD_ACCESS from 65,534 by two in one clock";
    wr(REG_ERR_CLEAR, 32'(1) << ERR_BAD_ACCESS_BIT, OKAY, "ERR_CLEAR of BAD_ACCESS");
    count_model[ERR_BAD_ACCESS_BIT] = 0;
    fork
      stream_writes(20'h00040, 32'h0, STRB_ALL, COUNT_MAX / 2, 1'b0);
      stream_reads(20'h00040, COUNT_MAX / 2);
    join
    check_errors("BAD_ACCESS at 65,534");
    together(REG_BAD_ACCESS, 32'h0, STRB_ALL, 20'h00040, '0, resp, value[1:0]);
    write_answered(REG_BAD_ACCESS, 32'h0, STRB_ALL);
    read_answered(20'h00040);
    check(count_model[ERR_BAD_ACCESS_BIT] == COUNT_MAX, "bench: BAD_ACCESS not saturated");
    check_errors("BAD_ACCESS saturated by two in one clock");
    together(REG_BAD_ACCESS, 32'h0, STRB_ALL, 20'h00040, '0, resp, value[1:0]);
    write_answered(REG_BAD_ACCESS, 32'h0, STRB_ALL);
    read_answered(20'h00040);
    check_errors("BAD_ACCESS held by two in one clock");
    together(REG_ERR_CLEAR, 32'h7F, STRB_ALL, 20'h00040, ERR_BITS'(1 << ERR_BAD_HDR_BIT), resp,
             value[1:0]);
    check(resp == OKAY && value[1:0] == SLVERR, "ERR_CLEAR of saturated counters");
    foreach (count_model[b]) count_model[b] = 0;
    count_model[ERR_BAD_ACCESS_BIT] = 1;
    count_model[ERR_BAD_HDR_BIT] = 1;
    check_errors("saturated counters cleared in the clock of an error");
    for (int b = 0; b < ERR_BITS; b++) raise_error(b, 1);
    check_errors("counters before reset");

    // reset in the middle of a ring read and a held write
    section = "reset in the middle of a ring read and a held write";
    wr(REG_CMD, cmd_word(OP_READ, TBL_EXACT, 1), OKAY, "read before reset");
    start_held_write(REG_STAGING, 32'h7777_7777);
    fork
      axi_read(stage_addr(5, SREG_HASH_SEED0), value, resp);
    join_none
    clocks(8);
    @(negedge clk);
    rst_n = 1'b0;
    clocks(3);
    check(held_resp == 2'b11, "held write survived reset");
    // write in the first clock after reset
    section = "write in the first clock after reset";
    @(negedge clk);
    rst_n   = 1'b1;
    awaddr  = REG_IRQ_EN;
    wdata   = 32'h15;
    wstrb   = STRB_ALL;
    awvalid = 1'b1;
    wvalid  = 1'b1;
    #1;
    check(awready && wready, "write channels ready in the first clock after reset");
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    #1;
    check(bvalid && bresp == OKAY, "write in the first clock after reset answered");
    @(posedge clk);
    rd(REG_IRQ_EN, 32'h15, OKAY, "IRQ_EN written in the first clock after reset");
    rd(REG_CMD_STATUS, 32'h0, OKAY, "busy cleared by reset");
    rd(REG_STAGING, 32'h0, OKAY, "staging cleared by reset");
    rd(REG_ERR_STATUS, 32'h0, OKAY, "ERR_STATUS cleared by reset");
    irq_en_model = 32'h15;
    check_errors("reset clears the error counters");
    rd(REG_STATUS, status_value(0, 0, 0, 0), OKAY, "STATUS restarts init");
    ring_mark = ring_sent;
    rd(stage_addr(5, SREG_HASH_SEED0), 32'h0, OKAY, "ring read after reset");
    check(ring_sent == ring_mark + 1, "ring transaction after reset");
    mark = init_taken;
    clocks(INIT_ROWS + 20 + RET_DELAY);
    check(init_taken == INIT_ROWS, $sformatf("%0d init slots after reset", init_taken));
    rd(REG_STATUS, status_value(1, 0, 0, 0) | 32'h2, OKAY, "STATUS after second init");

    clocks(10);
    $display("checks %0d errors %0d commands %0d ring %0d", checks, errors, taken_cmds.size(),
             ring_sent);
    $display("header holds %0d, longest %0d clocks, %0d behind a ring read", hold_windows,
             hold_longest, hold_long_windows);
    if (errors == 0 && checks >= PLANNED_CHECKS && hold_long_windows > 0) begin
      $display("PASS");
      $finish;
    end else begin
      $error("FAIL: %0d errors, %0d of %0d planned checks", errors, checks, PLANNED_CHECKS);
      $fatal(1, "FAIL");
    end
  end

endmodule
