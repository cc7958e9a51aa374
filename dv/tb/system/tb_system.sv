module tb;

  import pzl_pkg::*;
  import pzl_tb_pkg::*;

  localparam real CLOCK_PERIOD = 2.778;

  logic                     clk;
  logic                     rst_n;
  longint                   cycle;

  // header source to the ingress
  logic                     hdr_valid;
  logic                     hdr_ready;
  logic   [   HDR_BITS-1:0] hdr_data;
  logic   [  HDR_LEN_W-1:0] hdr_byte_count;
  logic   [     PORT_W-1:0] hdr_port;
  logic   [  PKT_LEN_W-1:0] hdr_pkt_len;
  logic   [       TS_W-1:0] hdr_timestamp;

  // ingress to the TM
  logic                     tm_valid;
  logic   [   HDR_BITS-1:0] tm_hdr;
  logic   [  HDR_LEN_W-1:0] tm_hdr_len;
  logic   [  META_BITS-1:0] tm_meta;
  logic                     tm_credit;

  // TM to the egress
  logic                     deq_valid;
  logic                     deq_ready;
  logic   [   HDR_BITS-1:0] deq_data;
  logic   [  HDR_LEN_W-1:0] deq_byte_count;
  logic   [     PORT_W-1:0] deq_port;
  logic   [  PKT_LEN_W-1:0] deq_pkt_len;
  logic   [       TS_W-1:0] deq_timestamp;
  logic   [  META_BITS-1:0] deq_meta;
  logic   [    QUEUE_W-1:0] deq_queue;
  logic   [            1:0] deq_copy;
  logic   [      RID_W-1:0] deq_rid;
  logic   [   QDEPTH_W-1:0] deq_enq_depth;
  logic   [   QDEPTH_W-1:0] deq_deq_depth;
  logic   [       TS_W-1:0] deq_enq_timestamp;

  // egress to the transmit side
  logic                     tx_valid;
  logic   [   HDR_BITS-1:0] tx_hdr;
  logic   [  HDR_LEN_W-1:0] tx_hdr_len;
  logic   [  META_BITS-1:0] tx_meta;
  logic                     tx_credit;

  // control ports, digest streams and interrupts, ingress [0] and egress [1]
  logic   [AXIL_ADDR_W-1:0] axil_awaddr       [2];
  logic                     axil_awvalid      [2];
  logic                     axil_awready      [2];
  logic   [AXIL_DATA_W-1:0] axil_wdata        [2];
  logic   [            3:0] axil_wstrb        [2];
  logic                     axil_wvalid       [2];
  logic                     axil_wready       [2];
  logic   [            1:0] axil_bresp        [2];
  logic                     axil_bvalid       [2];
  logic                     axil_bready       [2];
  logic   [AXIL_ADDR_W-1:0] axil_araddr       [2];
  logic                     axil_arvalid      [2];
  logic                     axil_arready      [2];
  logic   [AXIL_DATA_W-1:0] axil_rdata        [2];
  logic   [            1:0] axil_rresp        [2];
  logic                     axil_rvalid       [2];
  logic                     axil_rready       [2];
  logic                     axis_tvalid       [2];
  logic                     axis_tready       [2];
  logic   [AXIS_DATA_W-1:0] axis_tdata        [2];
  logic   [AXIS_KEEP_W-1:0] axis_tkeep        [2];
  logic                     axis_tlast        [2];
  logic                     irq               [2];

  // clock and cycle count
  initial clk = 1'b0;
  always #(CLOCK_PERIOD / 2.0) clk = ~clk;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  initial rst_n = 1'b0;

  pzl_top u_ingress_block (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_hdr_valid     (hdr_valid),
      .o_hdr_ready     (hdr_ready),
      .i_hdr_data      (hdr_data),
      .i_hdr_byte_count(hdr_byte_count),
      .i_hdr_port      (hdr_port),
      .i_hdr_pkt_len   (hdr_pkt_len),
      .i_hdr_timestamp (hdr_timestamp),
      .o_tm_valid      (tm_valid),
      .o_tm_hdr        (tm_hdr),
      .o_tm_hdr_len    (tm_hdr_len),
      .o_tm_meta       (tm_meta),
      .i_tm_credit     (tm_credit),
      .i_axil_awaddr   (axil_awaddr[0]),
      .i_axil_awvalid  (axil_awvalid[0]),
      .o_axil_awready  (axil_awready[0]),
      .i_axil_wdata    (axil_wdata[0]),
      .i_axil_wstrb    (axil_wstrb[0]),
      .i_axil_wvalid   (axil_wvalid[0]),
      .o_axil_wready   (axil_wready[0]),
      .o_axil_bresp    (axil_bresp[0]),
      .o_axil_bvalid   (axil_bvalid[0]),
      .i_axil_bready   (axil_bready[0]),
      .i_axil_araddr   (axil_araddr[0]),
      .i_axil_arvalid  (axil_arvalid[0]),
      .o_axil_arready  (axil_arready[0]),
      .o_axil_rdata    (axil_rdata[0]),
      .o_axil_rresp    (axil_rresp[0]),
      .o_axil_rvalid   (axil_rvalid[0]),
      .i_axil_rready   (axil_rready[0]),
      .o_axis_tvalid   (axis_tvalid[0]),
      .i_axis_tready   (axis_tready[0]),
      .o_axis_tdata    (axis_tdata[0]),
      .o_axis_tkeep    (axis_tkeep[0]),
      .o_axis_tlast    (axis_tlast[0]),
      .o_irq           (irq[0])
  );

  pzl_egress_top u_egress_block (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_hdr_valid        (deq_valid),
      .o_hdr_ready        (deq_ready),
      .i_hdr_data         (deq_data),
      .i_hdr_byte_count   (deq_byte_count),
      .i_hdr_port         (deq_port),
      .i_hdr_pkt_len      (deq_pkt_len),
      .i_hdr_timestamp    (deq_timestamp),
      .i_hdr_meta         (deq_meta),
      .i_hdr_queue        (deq_queue),
      .i_hdr_copy         (copy_kind_e'(deq_copy)),
      .i_hdr_rid          (deq_rid),
      .i_hdr_enq_depth    (deq_enq_depth),
      .i_hdr_deq_depth    (deq_deq_depth),
      .i_hdr_enq_timestamp(deq_enq_timestamp),
      .o_tx_valid         (tx_valid),
      .o_tx_hdr           (tx_hdr),
      .o_tx_hdr_len       (tx_hdr_len),
      .o_tx_meta          (tx_meta),
      .i_tx_credit        (tx_credit),
      .i_axil_awaddr      (axil_awaddr[1]),
      .i_axil_awvalid     (axil_awvalid[1]),
      .o_axil_awready     (axil_awready[1]),
      .i_axil_wdata       (axil_wdata[1]),
      .i_axil_wstrb       (axil_wstrb[1]),
      .i_axil_wvalid      (axil_wvalid[1]),
      .o_axil_wready      (axil_wready[1]),
      .o_axil_bresp       (axil_bresp[1]),
      .o_axil_bvalid      (axil_bvalid[1]),
      .i_axil_bready      (axil_bready[1]),
      .i_axil_araddr      (axil_araddr[1]),
      .i_axil_arvalid     (axil_arvalid[1]),
      .o_axil_arready     (axil_arready[1]),
      .o_axil_rdata       (axil_rdata[1]),
      .o_axil_rresp       (axil_rresp[1]),
      .o_axil_rvalid      (axil_rvalid[1]),
      .i_axil_rready      (axil_rready[1]),
      .o_axis_tvalid      (axis_tvalid[1]),
      .i_axis_tready      (axis_tready[1]),
      .o_axis_tdata       (axis_tdata[1]),
      .o_axis_tkeep       (axis_tkeep[1]),
      .o_axis_tlast       (axis_tlast[1]),
      .o_irq              (irq[1])
  );

  pzl_tb_hdr_src u_src (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cycle        (cycle),
      .o_valid        (hdr_valid),
      .i_ready        (hdr_ready),
      .o_data         (hdr_data),
      .o_byte_count   (hdr_byte_count),
      .o_port         (hdr_port),
      .o_pkt_len      (hdr_pkt_len),
      .o_timestamp    (hdr_timestamp),
      .o_meta         (),
      .o_queue        (),
      .o_copy         (),
      .o_rid          (),
      .o_enq_depth    (),
      .o_deq_depth    (),
      .o_enq_timestamp()
  );

  pzl_sys_tm u_tm (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_cycle            (cycle),
      .o_tm_credit        (tm_credit),
      .o_hdr_valid        (deq_valid),
      .i_hdr_ready        (deq_ready),
      .o_hdr_data         (deq_data),
      .o_hdr_byte_count   (deq_byte_count),
      .o_hdr_port         (deq_port),
      .o_hdr_pkt_len      (deq_pkt_len),
      .o_hdr_timestamp    (deq_timestamp),
      .o_hdr_meta         (deq_meta),
      .o_hdr_queue        (deq_queue),
      .o_hdr_copy         (deq_copy),
      .o_hdr_rid          (deq_rid),
      .o_hdr_enq_depth    (deq_enq_depth),
      .o_hdr_deq_depth    (deq_deq_depth),
      .o_hdr_enq_timestamp(deq_enq_timestamp),
      .o_tx_credit        (tx_credit)
  );

  pzl_sys_sb #(
      .DIRECTION(DIR_INGRESS),
      .NAME     ("ingress")
  ) u_sb_ingress (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_cycle            (cycle),
      .i_parser_in        (u_ingress_block.u_core.parser_in),
      .i_hdr_valid        (hdr_valid),
      .i_hdr_ready        (hdr_ready),
      .i_hdr_data         (hdr_data),
      .i_hdr_byte_count   (hdr_byte_count),
      .i_hdr_port         (hdr_port),
      .i_hdr_pkt_len      (hdr_pkt_len),
      .i_hdr_timestamp    (hdr_timestamp),
      .i_hdr_meta         ('0),
      .i_hdr_queue        ('0),
      .i_hdr_copy         ('0),
      .i_hdr_rid          ('0),
      .i_hdr_enq_depth    ('0),
      .i_hdr_deq_depth    ('0),
      .i_hdr_enq_timestamp('0),
      .i_out_valid        (tm_valid),
      .i_out_hdr          (tm_hdr),
      .i_out_hdr_len      (tm_hdr_len),
      .i_out_meta         (tm_meta)
  );

  pzl_sys_sb #(
      .DIRECTION(DIR_EGRESS),
      .NAME     ("egress")
  ) u_sb_egress (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_cycle            (cycle),
      .i_parser_in        (u_egress_block.u_core.parser_in),
      .i_hdr_valid        (deq_valid),
      .i_hdr_ready        (deq_ready),
      .i_hdr_data         (deq_data),
      .i_hdr_byte_count   (deq_byte_count),
      .i_hdr_port         (deq_port),
      .i_hdr_pkt_len      (deq_pkt_len),
      .i_hdr_timestamp    (deq_timestamp),
      .i_hdr_meta         (deq_meta),
      .i_hdr_queue        (deq_queue),
      .i_hdr_copy         (deq_copy),
      .i_hdr_rid          (deq_rid),
      .i_hdr_enq_depth    (deq_enq_depth),
      .i_hdr_deq_depth    (deq_deq_depth),
      .i_hdr_enq_timestamp(deq_enq_timestamp),
      .i_out_valid        (tx_valid),
      .i_out_hdr          (tx_hdr),
      .i_out_hdr_len      (tx_hdr_len),
      .i_out_meta         (tx_meta)
  );

  pzl_tb_axil u_axil_ingress (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_awaddr (axil_awaddr[0]),
      .o_awvalid(axil_awvalid[0]),
      .i_awready(axil_awready[0]),
      .o_wdata  (axil_wdata[0]),
      .o_wstrb  (axil_wstrb[0]),
      .o_wvalid (axil_wvalid[0]),
      .i_wready (axil_wready[0]),
      .i_bresp  (axil_bresp[0]),
      .i_bvalid (axil_bvalid[0]),
      .o_bready (axil_bready[0]),
      .o_araddr (axil_araddr[0]),
      .o_arvalid(axil_arvalid[0]),
      .i_arready(axil_arready[0]),
      .i_rdata  (axil_rdata[0]),
      .i_rresp  (axil_rresp[0]),
      .i_rvalid (axil_rvalid[0]),
      .o_rready (axil_rready[0])
  );

  pzl_tb_axil u_axil_egress (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_awaddr (axil_awaddr[1]),
      .o_awvalid(axil_awvalid[1]),
      .i_awready(axil_awready[1]),
      .o_wdata  (axil_wdata[1]),
      .o_wstrb  (axil_wstrb[1]),
      .o_wvalid (axil_wvalid[1]),
      .i_wready (axil_wready[1]),
      .i_bresp  (axil_bresp[1]),
      .i_bvalid (axil_bvalid[1]),
      .o_bready (axil_bready[1]),
      .o_araddr (axil_araddr[1]),
      .o_arvalid(axil_arvalid[1]),
      .i_arready(axil_arready[1]),
      .i_rdata  (axil_rdata[1]),
      .i_rresp  (axil_rresp[1]),
      .i_rvalid (axil_rvalid[1]),
      .o_rready (axil_rready[1])
  );

  pzl_tb_digest_sink u_sink_ingress (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_tvalid(axis_tvalid[0]),
      .o_tready(axis_tready[0]),
      .i_tdata (axis_tdata[0]),
      .i_tkeep (axis_tkeep[0]),
      .i_tlast (axis_tlast[0])
  );

  pzl_tb_digest_sink u_sink_egress (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_tvalid(axis_tvalid[1]),
      .o_tready(axis_tready[1]),
      .i_tdata (axis_tdata[1]),
      .i_tkeep (axis_tkeep[1]),
      .i_tlast (axis_tlast[1])
  );

  pzl_sys_test u_test ();

  // reset of both blocks, released before the next edge so that clock is the first after reset
  task automatic block_reset(input int unsigned clocks);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (clocks) @(negedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // the bus models check the blocks' outputs in every clock of a reset
  function automatic bit reset_checked();
    return 1'b1;
  endfunction

  // outputs of both blocks low in reset
  always @(posedge clk) begin
    if (!rst_n && (irq[0] === 1'b1 || irq[1] === 1'b1)) tb_error("tb: o_irq high in reset");
    if (!rst_n && (tm_valid === 1'b1 || tx_valid === 1'b1)) tb_error("tb: a packet out in reset");
    if (!rst_n && (hdr_ready === 1'b1 || deq_ready === 1'b1))
      tb_error("tb: o_hdr_ready high in reset");
  end

  final $display("tb: %0d clocks, first header at clock %0d", cycle, u_src.first_header);

  // run length guard
  longint max_cycles = 400000;
  initial begin
    void'($value$plusargs("max_cycles=%d", max_cycles));
    wait (cycle >= max_cycles);
    tb_error($sformatf("tb: watchdog at %0d clocks", cycle));
    $finish;
  end

endmodule
