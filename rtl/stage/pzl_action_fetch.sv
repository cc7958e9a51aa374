module pzl_action_fetch
  import pzl_phv_pkg::*;
  import pzl_cfg_pkg::*;
#(
    localparam int unsigned AD_ROW_W = $clog2(AD_ROWS),
    localparam int unsigned ACTION_W = $clog2(NUM_ACTIONS),
    localparam int unsigned CHUNK_W  = $clog2(VLIW_CHUNKS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // request clock, one before the ram access
    input logic                    i_fetch,
    input logic [    AD_ROW_W-1:0] i_ad_addr,
    input logic [    ACTION_W-1:0] i_action,
    input logic                    i_ad_ctrl,
    input logic                    i_instr_ctrl,
    input logic [    AD_ROW_W-1:0] i_ctrl_row,
    input logic [    ACTION_W-1:0] i_ctrl_action,
    input logic [     CHUNK_W-1:0] i_ctrl_chunk,
    input logic                    i_ctrl_write,
    input logic                    i_ctrl_clear,
    input logic [VLIW_CHUNK_W-1:0] i_ctrl_wdata,
    input logic                    i_init_ad,
    input logic                    i_init_instr,

    // read data clock
    output logic       [        AD_W-1:0] o_ad,
    output vliw_slot_t [    NUM_CONT-1:0] o_instr,
    output logic       [VLIW_CHUNK_W-1:0] o_ctrl_rdata
);

  logic            data_write;
  logic [AD_W-1:0] ad_wdata_r;

  // Each RAM has its own write-data register, loaded only for its own control write and zero
  // otherwise (init rows and deferred clears). The load conditions differ, so synthesis keeps
  // the copies apart and no bit drives the pins of more than one RAM.
  assign data_write = (i_ad_ctrl || i_instr_ctrl) && i_ctrl_write;

  always_ff @(posedge i_clk) begin
    ad_wdata_r <= (i_ad_ctrl && i_ctrl_write) ? i_ctrl_wdata[AD_W-1:0] : '0;
  end

  // action data
  logic                ad_read;
  logic                ad_write;
  logic                ad_drain;
  logic                ad_zero_r;
  logic                ad_zero_rr;
  logic [AD_ROW_W-1:0] ad_read_row;
  logic [AD_ROW_W-1:0] ad_drain_row;
  logic                ad_en_r;
  logic                ad_we_r;
  logic [AD_ROW_W-1:0] ad_addr_r;
  logic [    AD_W-1:0] ad_rdata;
  logic [    AD_W-1:0] ad_data;

  assign ad_read     = i_fetch || (i_ad_ctrl && !i_ctrl_write);
  assign ad_read_row = i_fetch ? i_ad_addr : i_ctrl_row;
  assign ad_write    = i_init_ad || (i_ad_ctrl && i_ctrl_write);

  pzl_clear_defer #(
      .ROW_W(AD_ROW_W)
  ) u_ad_clear (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_read     (ad_read),
      .i_read_row (ad_read_row),
      .i_clear    (i_ctrl_clear),
      .i_write    (ad_write),
      .i_write_row(i_ctrl_row),
      .i_hold     (data_write),
      .o_drain    (ad_drain),
      .o_drain_row(ad_drain_row),
      .o_zero     (ad_zero_r)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ad_en_r    <= 1'b0;
      ad_we_r    <= 1'b0;
      ad_zero_rr <= 1'b0;
    end else begin
      ad_en_r    <= ad_read || ad_write || ad_drain;
      ad_we_r    <= ad_write || ad_drain;
      ad_zero_rr <= ad_zero_r;
    end
  end

  always_ff @(posedge i_clk) begin
    ad_addr_r <= ad_write ? i_ctrl_row : (ad_drain ? ad_drain_row : ad_read_row);
  end

  pzl_ram_1rw #(
      .WIDTH(AD_W),
      .DEPTH(AD_ROWS)
  ) u_ad_ram (
      .i_clk  (i_clk),
      .i_en   (ad_en_r),
      .i_we   (ad_we_r),
      .i_addr (ad_addr_r),
      .i_wdata(ad_wdata_r),
      .o_rdata(ad_rdata)
  );

  assign ad_data = ad_zero_rr ? '0 : ad_rdata;
  assign o_ad    = ad_data;

  // instructions, one ram per chunk of slots
  logic [VLIW_CHUNKS-1:0]                   instr_read;
  logic [VLIW_CHUNKS-1:0]                   instr_write;
  logic [VLIW_CHUNKS-1:0]                   instr_drain;
  logic [VLIW_CHUNKS-1:0]                   instr_zero_r;
  logic [VLIW_CHUNKS-1:0]                   instr_zero_rr;
  logic [   ACTION_W-1:0]                   instr_read_row;
  logic [   ACTION_W-1:0]                   instr_write_row;
  logic [VLIW_CHUNKS-1:0][    ACTION_W-1:0] instr_drain_row;
  logic [VLIW_CHUNKS-1:0]                   instr_en_r;
  logic [VLIW_CHUNKS-1:0]                   instr_we_r;
  logic [VLIW_CHUNKS-1:0][    ACTION_W-1:0] instr_addr_r;
  logic [VLIW_CHUNKS-1:0][VLIW_CHUNK_W-1:0] instr_rdata;
  logic [VLIW_CHUNKS-1:0][VLIW_CHUNK_W-1:0] instr_data;
  logic [VLIW_CHUNKS-1:0][VLIW_CHUNK_W-1:0] instr_wdata_r;

  assign instr_read_row  = i_fetch ? i_action : i_ctrl_action;
  assign instr_write_row = i_init_instr ? i_ctrl_row[ACTION_W-1:0] : i_ctrl_action;

  for (genvar c = 0; c < VLIW_CHUNKS; c++) begin : g_chunk
    logic chunk_ctrl;

    assign chunk_ctrl     = i_instr_ctrl && (i_ctrl_chunk == c);
    assign instr_read[c]  = i_fetch || (chunk_ctrl && !i_ctrl_write);
    assign instr_write[c] = i_init_instr || (chunk_ctrl && i_ctrl_write);

    pzl_clear_defer #(
        .ROW_W(ACTION_W)
    ) u_clear (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_read     (instr_read[c]),
        .i_read_row (instr_read_row),
        .i_clear    (i_ctrl_clear),
        .i_write    (instr_write[c]),
        .i_write_row(instr_write_row),
        .i_hold     (data_write),
        .o_drain    (instr_drain[c]),
        .o_drain_row(instr_drain_row[c]),
        .o_zero     (instr_zero_r[c])
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        instr_en_r[c]    <= 1'b0;
        instr_we_r[c]    <= 1'b0;
        instr_zero_rr[c] <= 1'b0;
      end else begin
        instr_en_r[c]    <= instr_read[c] || instr_write[c] || instr_drain[c];
        instr_we_r[c]    <= instr_write[c] || instr_drain[c];
        instr_zero_rr[c] <= instr_zero_r[c];
      end
    end

    always_ff @(posedge i_clk) begin
      instr_addr_r[c]  <= instr_write[c] ? instr_write_row :
          (instr_drain[c] ? instr_drain_row[c] : instr_read_row);
      instr_wdata_r[c] <= (chunk_ctrl && i_ctrl_write) ? i_ctrl_wdata : '0;
    end

    pzl_ram_1rw #(
        .WIDTH(VLIW_CHUNK_W),
        .DEPTH(NUM_ACTIONS)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (instr_en_r[c]),
        .i_we   (instr_we_r[c]),
        .i_addr (instr_addr_r[c]),
        .i_wdata(instr_wdata_r[c]),
        .o_rdata(instr_rdata[c])
    );

    assign instr_data[c] = instr_zero_rr[c] ? '0 : instr_rdata[c];
  end

  assign o_instr = instr_data;

  // control read data
  logic [        1:0] ad_ctrl_r;
  logic [CHUNK_W-1:0] chunk_r;
  logic [CHUNK_W-1:0] chunk_rr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ad_ctrl_r <= '0;
      chunk_r   <= '0;
      chunk_rr  <= '0;
    end else begin
      ad_ctrl_r <= {ad_ctrl_r[0], i_ad_ctrl};
      chunk_r   <= i_ctrl_chunk;
      chunk_rr  <= chunk_r;
    end
  end

  always_comb begin
    o_ctrl_rdata = '0;
    if (ad_ctrl_r[1]) begin
      o_ctrl_rdata = VLIW_CHUNK_W'(ad_data);
    end else begin
      for (int c = 0; c < VLIW_CHUNKS; c++) begin
        if (chunk_rr == CHUNK_W'(c)) begin
          o_ctrl_rdata = instr_data[c];
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_ad_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fetch |-> !(ad_write || ad_drain))
  else $error("pzl_action_fetch: fetch and write share the action-data port");
  a_instr_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fetch |-> !(|(instr_write | instr_drain)))
  else $error("pzl_action_fetch: fetch and write share an instruction port");
  a_ctrl_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_ad_ctrl && i_instr_ctrl))
  else $error("pzl_action_fetch: two control accesses in one clock");
  a_ad_zero_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ad_we_r && !$past(
      i_ad_ctrl && i_ctrl_write
  ) |-> !(|ad_wdata_r))
  else $error("pzl_action_fetch: action-data row written with data outside a control write");
  a_instr_zero_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (instr_we_r != '0) && !$past(
      i_instr_ctrl && i_ctrl_write
  ) |-> !(|instr_wdata_r))
  else $error("pzl_action_fetch: instruction row written with data outside a control write");
  a_chunk_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_instr_ctrl |-> (32'(i_ctrl_chunk) < VLIW_CHUNKS))
  else $error("pzl_action_fetch: chunk %0d out of range", i_ctrl_chunk);
`endif

endmodule
