module pzl_egress_top_gate_check
  import pzl_tb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_hdr_ready,
    input logic i_tx_valid,
    input logic i_axil_awready,
    input logic i_axil_wready,
    input logic i_axil_bvalid,
    input logic i_axil_arready,
    input logic i_axil_rvalid,
    input logic i_axis_tvalid,
    input logic i_irq
);

  localparam int unsigned REPORT_LIMIT = 10;

  // data outputs count only under their valid, so they are left out
  logic [8:0] control;
  assign control = {
    i_hdr_ready,
    i_tx_valid,
    i_axil_awready,
    i_axil_wready,
    i_axil_bvalid,
    i_axil_arready,
    i_axil_rvalid,
    i_axis_tvalid,
    i_irq
  };

  bit     reset_seen = 1'b0;
  bit     armed = 1'b0;
  longint checked = 0;
  longint unknown = 0;

  always @(posedge i_clk) begin
    if (i_rst_n === 1'b0) reset_seen <= 1'b1;
  end

  // sampled mid-clock, from the first clock after the first reset to the end of the test
  always @(negedge i_clk) begin
    if (reset_seen && i_rst_n === 1'b1) armed = 1'b1;
    if (armed) begin
      checked++;
      if ($isunknown(control)) begin
        unknown++;
        if (unknown <= REPORT_LIMIT) begin
          tb_error($sformatf(
                   "gate: control output unknown at %0t: hdr_ready %b tx_valid %b awready %b wready %b bvalid %b arready %b rvalid %b tvalid %b irq %b",
                   $time,
                   i_hdr_ready,
                   i_tx_valid,
                   i_axil_awready,
                   i_axil_wready,
                   i_axil_bvalid,
                   i_axil_arready,
                   i_axil_rvalid,
                   i_axis_tvalid,
                   i_irq
                   ));
        end
      end
    end
  end

  final begin
    $display("gate: control outputs checked in %0d clocks after reset, unknown in %0d", checked,
             unknown);
    if (checked == 0) $error("gate: no clock after reset was checked");
  end

endmodule

// bound to the block's ports, whatever the bench calls its signals
bind pzl_egress_top pzl_egress_top_gate_check u_gate_check (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_hdr_ready   (o_hdr_ready),
    .i_tx_valid    (o_tx_valid),
    .i_axil_awready(o_axil_awready),
    .i_axil_wready (o_axil_wready),
    .i_axil_bvalid (o_axil_bvalid),
    .i_axil_arready(o_axil_arready),
    .i_axil_rvalid (o_axil_rvalid),
    .i_axis_tvalid (o_axis_tvalid),
    .i_irq         (o_irq)
);
