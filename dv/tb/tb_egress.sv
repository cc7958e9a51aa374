module tb;

  import pzl_pkg::*;
  import pzl_tb_pkg::*;

  localparam real CLOCK_PERIOD = 2.778;
  localparam direction_e DIRECTION = DIR_EGRESS;

  logic                     clk;
  logic                     rst_n;
  longint                   cycle;

  logic                     hdr_valid;
  logic                     hdr_ready;
  logic   [   HDR_BITS-1:0] hdr_data;
  logic   [  HDR_LEN_W-1:0] hdr_byte_count;
  logic   [     PORT_W-1:0] hdr_port;
  logic   [  PKT_LEN_W-1:0] hdr_pkt_len;
  logic   [       TS_W-1:0] hdr_timestamp;
  logic   [  META_BITS-1:0] hdr_meta;
  logic   [    QUEUE_W-1:0] hdr_queue;
  logic   [            1:0] hdr_copy;
  logic   [      RID_W-1:0] hdr_rid;
  logic   [   QDEPTH_W-1:0] hdr_enq_depth;
  logic   [   QDEPTH_W-1:0] hdr_deq_depth;
  logic   [       TS_W-1:0] hdr_enq_timestamp;

  // the transmit side keeps the names of the ingress bench's TM port, so the tests reach it
  // through the same paths
  logic                     tm_valid;
  logic   [   HDR_BITS-1:0] tm_hdr;
  logic   [  HDR_LEN_W-1:0] tm_hdr_len;
  logic   [  META_BITS-1:0] tm_meta;
  logic                     tm_credit;

  logic   [AXIL_ADDR_W-1:0] axil_awaddr;
  logic                     axil_awvalid;
  logic                     axil_awready;
  logic   [AXIL_DATA_W-1:0] axil_wdata;
  logic   [            3:0] axil_wstrb;
  logic                     axil_wvalid;
  logic                     axil_wready;
  logic   [            1:0] axil_bresp;
  logic                     axil_bvalid;
  logic                     axil_bready;
  logic   [AXIL_ADDR_W-1:0] axil_araddr;
  logic                     axil_arvalid;
  logic                     axil_arready;
  logic   [AXIL_DATA_W-1:0] axil_rdata;
  logic   [            1:0] axil_rresp;
  logic                     axil_rvalid;
  logic                     axil_rready;

  logic                     axis_tvalid;
  logic                     axis_tready;
  logic   [AXIS_DATA_W-1:0] axis_tdata;
  logic   [AXIS_KEEP_W-1:0] axis_tkeep;
  logic                     axis_tlast;
  logic                     irq;

  // clock and cycle count
  initial clk = 1'b0;
  always #(CLOCK_PERIOD / 2.0) clk = ~clk;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  initial rst_n = 1'b0;

  pzl_egress_top dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_hdr_valid        (hdr_valid),
      .o_hdr_ready        (hdr_ready),
      .i_hdr_data         (hdr_data),
      .i_hdr_byte_count   (hdr_byte_count),
      .i_hdr_port         (hdr_port),
      .i_hdr_pkt_len      (hdr_pkt_len),
      .i_hdr_timestamp    (hdr_timestamp),
      .i_hdr_meta         (hdr_meta),
      .i_hdr_queue        (hdr_queue),
      .i_hdr_copy         (copy_kind_e'(hdr_copy)),
      .i_hdr_rid          (hdr_rid),
      .i_hdr_enq_depth    (hdr_enq_depth),
      .i_hdr_deq_depth    (hdr_deq_depth),
      .i_hdr_enq_timestamp(hdr_enq_timestamp),
      .o_tx_valid         (tm_valid),
      .o_tx_hdr           (tm_hdr),
      .o_tx_hdr_len       (tm_hdr_len),
      .o_tx_meta          (tm_meta),
      .i_tx_credit        (tm_credit),
      .i_axil_awaddr      (axil_awaddr),
      .i_axil_awvalid     (axil_awvalid),
      .o_axil_awready     (axil_awready),
      .i_axil_wdata       (axil_wdata),
      .i_axil_wstrb       (axil_wstrb),
      .i_axil_wvalid      (axil_wvalid),
      .o_axil_wready      (axil_wready),
      .o_axil_bresp       (axil_bresp),
      .o_axil_bvalid      (axil_bvalid),
      .i_axil_bready      (axil_bready),
      .i_axil_araddr      (axil_araddr),
      .i_axil_arvalid     (axil_arvalid),
      .o_axil_arready     (axil_arready),
      .o_axil_rdata       (axil_rdata),
      .o_axil_rresp       (axil_rresp),
      .o_axil_rvalid      (axil_rvalid),
      .i_axil_rready      (axil_rready),
      .o_axis_tvalid      (axis_tvalid),
      .i_axis_tready      (axis_tready),
      .o_axis_tdata       (axis_tdata),
      .o_axis_tkeep       (axis_tkeep),
      .o_axis_tlast       (axis_tlast),
      .o_irq              (irq)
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
      .o_meta         (hdr_meta),
      .o_queue        (hdr_queue),
      .o_copy         (hdr_copy),
      .o_rid          (hdr_rid),
      .o_enq_depth    (hdr_enq_depth),
      .o_deq_depth    (hdr_deq_depth),
      .o_enq_timestamp(hdr_enq_timestamp)
  );

  pzl_tb_tm u_tm (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_cycle     (cycle),
      .i_tm_valid  (tm_valid),
      .i_tm_hdr    (tm_hdr),
      .i_tm_hdr_len(tm_hdr_len),
      .i_tm_meta   (tm_meta),
      .o_tm_credit (tm_credit)
  );

  pzl_tb_axil u_axil (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_awaddr (axil_awaddr),
      .o_awvalid(axil_awvalid),
      .i_awready(axil_awready),
      .o_wdata  (axil_wdata),
      .o_wstrb  (axil_wstrb),
      .o_wvalid (axil_wvalid),
      .i_wready (axil_wready),
      .i_bresp  (axil_bresp),
      .i_bvalid (axil_bvalid),
      .o_bready (axil_bready),
      .o_araddr (axil_araddr),
      .o_arvalid(axil_arvalid),
      .i_arready(axil_arready),
      .i_rdata  (axil_rdata),
      .i_rresp  (axil_rresp),
      .i_rvalid (axil_rvalid),
      .o_rready (axil_rready)
  );

  pzl_tb_digest_sink u_sink (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_tvalid(axis_tvalid),
      .o_tready(axis_tready),
      .i_tdata (axis_tdata),
      .i_tkeep (axis_tkeep),
      .i_tlast (axis_tlast)
  );

  pzl_tb_sb #(
      .DIRECTION(DIRECTION)
  ) u_sb (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_cycle    (cycle),
      .i_parser_in(dut.u_core.parser_in),
      .i_awaddr   (axil_awaddr),
      .i_awvalid  (axil_awvalid),
      .i_awready  (axil_awready),
      .i_wdata    (axil_wdata),
      .i_wvalid   (axil_wvalid),
      .i_wready   (axil_wready),
      .i_bresp    (axil_bresp),
      .i_bvalid   (axil_bvalid),
      .i_bready   (axil_bready)
  );

  pzl_tb_drv u_drv (
      .i_clk  (clk),
      .i_rst_n(rst_n)
  );

  pzl_egress_test u_test ();

  // reset of the block, released before the next edge so that clock is the first after reset
  task automatic block_reset(input int unsigned clocks, input bit first_clock_credit = 1'b0);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (clocks) @(negedge clk);
    u_tm.release_credit = first_clock_credit;
    @(negedge clk);
    rst_n = 1'b1;
    u_drv.forget();
  endtask

  // outputs are checked low from clock rst_out_lag of a reset on, 0 meaning every clock of it
  int unsigned rst_out_lag = 0;
  int unsigned reset_edges = 0;

  initial void'($value$plusargs("rst_out_lag=%d", rst_out_lag));

  always @(posedge clk) reset_edges <= rst_n ? 0 : reset_edges + 1;

  function automatic bit reset_checked();
    return reset_edges >= rst_out_lag;
  endfunction

  // irq low in reset
  always @(posedge clk) begin
    if (!rst_n && irq === 1'b1 && reset_checked()) tb_error("tb: o_irq high while i_rst_n low");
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
