module pzl_tb_hdr_src
  import pzl_pkg::*;
  import pzl_model_pkg::*;
  import pzl_tb_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  longint                 i_cycle,
    output logic                   o_valid,
    input  logic                   i_ready,
    output logic   [ HDR_BITS-1:0] o_data,
    output logic   [HDR_LEN_W-1:0] o_byte_count,
    output logic   [   PORT_W-1:0] o_port,
    output logic   [PKT_LEN_W-1:0] o_pkt_len,
    output logic   [     TS_W-1:0] o_timestamp,
    output logic   [META_BITS-1:0] o_meta,
    output logic   [  QUEUE_W-1:0] o_queue,
    output logic   [          1:0] o_copy,
    output logic   [    RID_W-1:0] o_rid,
    output logic   [ QDEPTH_W-1:0] o_enq_depth,
    output logic   [ QDEPTH_W-1:0] o_deq_depth,
    output logic   [     TS_W-1:0] o_enq_timestamp
);

  hdr_in_t     send_q              [$];
  accepted_t   accepted_q          [$];

  // percentage of clocks with valid low while headers wait
  int unsigned gap_pct = 0;

  int unsigned accepted = 0;
  longint      first_accept = -1;
  longint      first_header = -1;
  longint      last_accept = -1;
  longint      stall_clocks = 0;
  longint      busy_clocks = 0;
  bit          count_stalls = 1'b0;

  initial begin
    o_valid         = 1'b0;
    o_data          = '0;
    o_byte_count    = '0;
    o_port          = '0;
    o_pkt_len       = '0;
    o_timestamp     = '0;
    o_meta          = '0;
    o_queue         = '0;
    o_copy          = '0;
    o_rid           = '0;
    o_enq_depth     = '0;
    o_deq_depth     = '0;
    o_enq_timestamp = '0;
  end

  function automatic void push(hdr_in_t h);
    send_q.push_back(h);
  endfunction

  function automatic void clear_stats();
    first_accept = -1;
    last_accept  = -1;
    stall_clocks = 0;
    busy_clocks  = 0;
  endfunction

  task automatic wait_empty();
    while (send_q.size() != 0) @(posedge i_clk);
  endtask

  always @(posedge i_clk) begin
    // accept at this edge
    if (o_valid && i_ready) begin
      if (!i_rst_n) begin
        if (tb.reset_checked())
          tb_error($sformatf("hdr_src: o_hdr_ready high while i_rst_n low (cycle %0d)", i_cycle));
      end else begin
        accepted_t a;
        a.hdr.data          = o_data;
        a.hdr.byte_count    = o_byte_count;
        a.hdr.port          = o_port;
        a.hdr.pkt_len       = o_pkt_len;
        a.hdr.timestamp     = o_timestamp;
        a.hdr.meta          = o_meta;
        a.hdr.queue         = o_queue;
        a.hdr.copy          = o_copy;
        a.hdr.rid           = o_rid;
        a.hdr.enq_depth     = o_enq_depth;
        a.hdr.deq_depth     = o_deq_depth;
        a.hdr.enq_timestamp = o_enq_timestamp;
        a.cycle             = i_cycle;
        a.seq               = accepted;
        accepted_q.push_back(a);
        accepted++;
        if (first_accept < 0) first_accept = i_cycle;
        if (first_header < 0) first_header = i_cycle;
        last_accept = i_cycle;
        if (send_q.size() != 0) void'(send_q.pop_front());
      end
    end
    if (count_stalls && o_valid && i_rst_n) begin
      busy_clocks++;
      if (!i_ready) stall_clocks++;
    end

    // next clock
    if (send_q.size() != 0 && ($urandom_range(99, 0) >= gap_pct)) begin
      o_valid         <= 1'b1;
      o_data          <= send_q[0].data;
      o_byte_count    <= send_q[0].byte_count;
      o_port          <= send_q[0].port;
      o_pkt_len       <= send_q[0].pkt_len;
      o_timestamp     <= send_q[0].timestamp;
      o_meta          <= send_q[0].meta;
      o_queue         <= send_q[0].queue;
      o_copy          <= send_q[0].copy;
      o_rid           <= send_q[0].rid;
      o_enq_depth     <= send_q[0].enq_depth;
      o_deq_depth     <= send_q[0].deq_depth;
      o_enq_timestamp <= send_q[0].enq_timestamp;
    end else begin
      o_valid <= 1'b0;
    end
  end

endmodule
