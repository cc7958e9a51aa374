module pzl_csr_reset_tb;

  import pzl_pkg::*;
  import pzl_phv_pkg::*;
  import pzl_cfg_pkg::*;

  localparam int unsigned RESET_CLOCKS = 4;
  localparam int unsigned CHECK_CLOCKS = 200;

  logic                        clk;
  logic                        rst_n;
  logic                        awready;
  logic                        wready;
  logic      [            1:0] bresp;
  logic                        bvalid;
  logic                        arready;
  logic      [AXIL_DATA_W-1:0] rdata;
  logic      [            1:0] rresp;
  logic                        rvalid;
  logic                        irq;
  ring_t                       ring_out;
  logic                        enable;
  logic                        deep;
  logic      [            3:0] first_table;
  logic                        init_done;
  logic                        req_valid;
  ctrl_req_t                   req;

  // every input idle and known, the ready inputs asserted
  pzl_csr dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_axil_awaddr    ('0),
      .i_axil_awvalid   (1'b0),
      .o_axil_awready   (awready),
      .i_axil_wdata     ('0),
      .i_axil_wstrb     ('0),
      .i_axil_wvalid    (1'b0),
      .o_axil_wready    (wready),
      .o_axil_bresp     (bresp),
      .o_axil_bvalid    (bvalid),
      .i_axil_bready    (1'b1),
      .i_axil_araddr    ('0),
      .i_axil_arvalid   (1'b0),
      .o_axil_arready   (arready),
      .o_axil_rdata     (rdata),
      .o_axil_rresp     (rresp),
      .o_axil_rvalid    (rvalid),
      .i_axil_rready    (1'b1),
      .o_irq            (irq),
      .o_ring           (ring_out),
      .i_ring           (ring_out),
      .o_enable         (enable),
      .o_deep           (deep),
      .o_first_table    (first_table),
      .o_init_done      (init_done),
      .o_ctrl_req_valid (req_valid),
      .o_ctrl_req       (req),
      .i_ctrl_req_ready (1'b1),
      .i_ctrl_ret_valid (1'b0),
      .i_ctrl_ret       ('0),
      .i_slot_admit     (1'b0),
      .i_hdr_ready      (1'b1),
      .i_slot_retired   (1'b0),
      .i_credits        ('0),
      .i_credit_overflow(1'b0),
      .i_bad_hdr        (1'b0),
      .i_digest_drop    (1'b0),
      .i_pkt_in         (1'b0),
      .i_pkt_out        (1'b0)
  );

  initial clk = 1'b0;
  always #1.389 clk = ~clk;

  // control outputs, data fields are only meaningful under their valid
  logic [10:0] control;
  assign control = {
    awready,
    wready,
    bvalid,
    arready,
    rvalid,
    irq,
    ring_out.valid,
    enable,
    init_done,
    req_valid,
    deep
  };

  int unsigned unknown_clocks;

  initial begin
    unknown_clocks = 0;
    rst_n = 1'b0;
    repeat (RESET_CLOCKS) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CHECK_CLOCKS) begin
      @(posedge clk);
      #0.1;
      if ($isunknown(control)) begin
        unknown_clocks++;
        if (unknown_clocks <= 5) begin
          $error("control outputs unknown after reset: %b", control);
        end
      end
    end
    if (unknown_clocks == 0) begin
      $display("PASS every control output known for %0d clocks after reset", CHECK_CLOCKS);
    end
    $finish;
  end

endmodule
