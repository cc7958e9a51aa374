module pzl_csr_regs
  import pzl_pkg::*;
  import pzl_cfg_pkg::*;
#(
    parameter logic [31:0] ID = ID_VALUE
) (
    input logic i_clk,
    input logic i_rst_n,

    // requests from the AXI4-Lite front end
    input  logic                   i_wr_valid,
    input  logic [AXIL_ADDR_W-1:0] i_wr_addr,
    input  logic [AXIL_DATA_W-1:0] i_wr_data,
    input  logic [            3:0] i_wr_strb,
    output logic                   o_wr_done,
    output logic [            1:0] o_wr_resp,
    input  logic                   i_rd_valid,
    input  logic [AXIL_ADDR_W-1:0] i_rd_addr,
    output logic                   o_rd_done,
    output logic [AXIL_DATA_W-1:0] o_rd_data,
    output logic [            1:0] o_rd_resp,

    // config ring master
    output logic        o_ring_rd_req,
    input  logic        i_ring_rd_grant,
    input  logic        i_ring_rd_done,
    output logic        o_ring_wr_req,
    input  logic        i_ring_wr_grant,
    input  logic        i_ring_wr_done,
    input  logic        i_ring_ack,
    input  logic [31:0] i_ring_data,

    // command block
    output logic                             o_cmd_we,
    output logic                             o_cmd_addr_we,
    output logic                             o_staging_we,
    output logic [$clog2(STAGING_WORDS)-1:0] o_staging_idx,
    output logic [$clog2(STAGING_WORDS)-1:0] o_staging_rd_idx,
    input  logic [                     31:0] i_staging_rdata,
    input  logic [                     31:0] i_cmd,
    input  logic [          CTRL_ADDR_W-1:0] i_cmd_addr,
    input  logic                             i_cmd_busy,
    input  logic                             i_cmd_unclaimed,
    input  logic                             i_err_unclaimed,
    input  logic                             i_flip_pending,
    input  logic [           NUM_STAGES-1:0] i_flip_mask,
    input  logic                             i_init_done,
    input  logic                             i_ctrl_req_valid,

    // pipeline status
    input logic                i_slot_admit,
    input logic                i_hdr_ready,
    input logic                i_slot_retired,
    input logic [CREDIT_W-1:0] i_credits,
    input logic                i_credit_overflow,
    input logic                i_bad_hdr,
    input logic                i_digest_drop,
    input logic                i_pkt_in,
    input logic                i_pkt_out,

    // settings
    output logic       o_enable,
    output logic       o_deep,
    output logic [3:0] o_first_table,
    output logic       o_setting_hold,
    output logic       o_irq
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int unsigned UNIT_W = 8;
  localparam int unsigned OFFSET_W = 12;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned STAGING_IDX_W = $clog2(STAGING_WORDS);
  localparam logic [UNIT_W-1:0] GLOBAL_UNIT = GLOBAL_BASE[19:12];
  localparam logic [UNIT_W-1:0] PARSER_UNIT = PARSER_BASE[19:12];
  localparam logic [UNIT_W-1:0] DEPARSER_UNIT = DEPARSER_BASE[19:12];
  localparam logic [UNIT_W-1:0] DIGEST_UNIT = DIGEST_BASE[19:12];
  localparam logic [3:0] STAGE_REGION = STAGE_BASE[19:16];
  localparam logic [OFFSET_W-1:0] STAGING_END = REG_STAGING + OFFSET_W'(STAGING_WORDS * 4);
  localparam int unsigned COUNTERS = 6;
  localparam int unsigned INCR_W = 2;

  // error counters, one per ERR_STATUS bit but the digest drop
  typedef enum logic [2:0] {
    CNT_REFUSED,
    CNT_UNCLAIMED,
    CNT_CREDIT_OVF,
    CNT_BAD_HDR,
    CNT_BAD_CMD,
    CNT_BAD_ACCESS
  } counter_e;

  // address decode
  typedef struct packed {
    logic                     global_reg;
    logic [OFFSET_W-1:0]      offset;
    logic                     staging;
    logic [STAGING_IDX_W-1:0] staging_idx;
    logic                     ring;
    logic                     stage;
    logic [STAGE_IDX_W-1:0]   stage_idx;
  } decode_t;

  function automatic decode_t decode(logic [AXIL_ADDR_W-1:0] addr);
    decode_t d;
    logic [UNIT_W-1:0] unit;
    unit = addr[19:12];
    d.offset = addr[OFFSET_W-1:0];
    d.global_reg = (unit == GLOBAL_UNIT) && (addr[1:0] == 2'b00);
    d.staging = d.global_reg && (d.offset >= REG_STAGING) && (d.offset < STAGING_END);
    d.staging_idx = d.offset[2+:STAGING_IDX_W];
    d.stage_idx = addr[15:12];
    d.stage = (addr[19:16] == STAGE_REGION) && (32'(addr[15:12]) < NUM_STAGES);
    d.ring = (unit == PARSER_UNIT) || (unit == DEPARSER_UNIT) || (unit == DIGEST_UNIT) || d.stage;
    return d;
  endfunction

  // global registers
  logic                                   enable_r;
  logic                                   deep_r;
  logic    [            3:0]              first_table_r;
  logic    [   ERR_BITS-1:0]              err_r;
  logic    [   ERR_BITS-1:0]              err_set;
  logic    [   ERR_BITS-1:0]              err_clear;
  logic    [   ERR_BITS-1:0]              irq_en_r;
  logic    [   COUNTERS-1:0][COUNT_W-1:0] count_r;
  logic    [   COUNTERS-1:0][  COUNT_W:0] count_sum;
  logic    [   COUNTERS-1:0][COUNT_W-1:0] count_nxt;
  logic    [   COUNTERS-1:0][ INCR_W-1:0] count_incr;
  logic    [   COUNTERS-1:0]              count_clear;
  logic    [    COUNT_W-1:0]              in_flight_r;
  logic    [           31:0]              pkt_in_r;
  logic    [           31:0]              pkt_out_r;
  logic                                   idle;

  // write path
  decode_t                                wr_dec;
  logic                                   wr_ring_started_r;
  logic                                   ctrl_we;
  logic                                   irq_en_we;
  logic                                   refused;
  logic                                   bad_cmd;
  logic                                   wr_bad_access;
  logic                                   cmd_hold;
  logic                                   flip_hold;
  logic                                   cmd_ok;
  logic    [            2:0]              cmd_op;
  logic    [            3:0]              cmd_table;
  logic    [            3:0]              cmd_stage;

  // setting changes and guarded indices
  logic    [STAGE_IDX_W-1:0]              flip_stage;
  logic                                   depth_change;
  logic                                   dependency_write;
  logic                                   setting_hold;

  // read path
  // the stage fields of the read decode are unused, because reads are never held
  /* verilator lint_off UNUSEDSIGNAL */
  decode_t                                rd_dec;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                   rd_ring_started_r;
  logic    [           31:0]              global_rdata;
  logic                                   global_rd_ok;
  logic                                   rd_bad_access;

  assign idle = (in_flight_r == '0) && !i_hdr_ready && !i_ctrl_req_valid;

  // command checks
  assign cmd_op = i_wr_data[CMD_OP_LSB+:3];
  assign cmd_table = i_wr_data[CMD_TABLE_LSB+:4];
  assign cmd_stage = i_wr_data[CMD_STAGE_LSB+:4];
  assign cmd_ok = (cmd_op == OP_FLIP) || ((cmd_op >= OP_WRITE) && (cmd_op <= OP_READ_CLEAR) &&
      (cmd_table <= TBL_METER) && (32'(cmd_stage) < NUM_STAGES));

  // writes are held while a command is busy and until init is done
  assign cmd_hold = i_cmd_busy || !i_init_done;

  assign wr_dec = decode(i_wr_addr);

  // the mask has a bit per stage only, so a stage number past the last one reads bit 0
  assign flip_stage = wr_dec.stage ? wr_dec.stage_idx : '0;
  assign flip_hold = wr_dec.stage && (wr_dec.offset < SREG_BANKED_END) && i_flip_pending &&
      i_flip_mask[flip_stage];

  // A checked change of parse depth or dependency keeps headers out until the
  // write has reached every stage. The ring write is checked again in every
  // clock that it waits for the ring, and the hold keeps it idle meanwhile.
  assign depth_change = wr_dec.global_reg && (wr_dec.offset == REG_CTRL) &&
      (i_wr_data[CTRL_DEEP_BIT] != deep_r);
  assign dependency_write = wr_dec.stage && (wr_dec.offset == SREG_DEPENDENCY);
  assign setting_hold = i_wr_valid && (depth_change || dependency_write) &&
      (wr_ring_started_r || ((i_wr_strb == 4'hF) && idle));

  // write decisions
  always_comb begin
    o_wr_done = 1'b0;
    o_wr_resp = RESP_OKAY;
    o_ring_wr_req = 1'b0;
    o_cmd_we = 1'b0;
    o_cmd_addr_we = 1'b0;
    o_staging_we = 1'b0;
    o_staging_idx = wr_dec.staging_idx;
    ctrl_we = 1'b0;
    irq_en_we = 1'b0;
    err_clear = '0;
    count_clear = '0;
    refused = 1'b0;
    bad_cmd = 1'b0;
    wr_bad_access = 1'b0;
    if (i_wr_valid) begin
      if (wr_ring_started_r) begin
        o_wr_done = i_ring_wr_done;
        o_wr_resp = i_ring_ack ? RESP_OKAY : RESP_SLVERR;
        wr_bad_access = i_ring_wr_done && !i_ring_ack;
      end else if (i_wr_strb != 4'hF) begin
        o_wr_done = 1'b1;
        o_wr_resp = RESP_SLVERR;
        wr_bad_access = 1'b1;
      end else if (wr_dec.global_reg) begin
        o_wr_done = 1'b1;
        unique case (wr_dec.offset)
          REG_CTRL: begin
            if ((i_wr_data[CTRL_DEEP_BIT] != deep_r) && !idle) begin
              refused   = 1'b1;
              o_wr_resp = RESP_SLVERR;
            end else begin
              ctrl_we = 1'b1;
            end
          end
          REG_ERR_STATUS: err_clear = i_wr_data[ERR_BITS-1:0];
          REG_IRQ_EN: irq_en_we = 1'b1;
          REG_ERR_CLEAR: begin
            count_clear[CNT_REFUSED] = i_wr_data[ERR_REFUSED_BIT];
            count_clear[CNT_UNCLAIMED] = i_wr_data[ERR_UNCLAIMED_BIT];
            count_clear[CNT_CREDIT_OVF] = i_wr_data[ERR_CREDIT_OVF_BIT];
            count_clear[CNT_BAD_HDR] = i_wr_data[ERR_BAD_HDR_BIT];
            count_clear[CNT_BAD_CMD] = i_wr_data[ERR_BAD_CMD_BIT];
            count_clear[CNT_BAD_ACCESS] = i_wr_data[ERR_BAD_ACCESS_BIT];
          end
          REG_CMD: begin
            if (cmd_hold) begin
              o_wr_done = 1'b0;
            end else if (cmd_ok) begin
              o_cmd_we = 1'b1;
            end else begin
              bad_cmd   = 1'b1;
              o_wr_resp = RESP_SLVERR;
            end
          end
          REG_CMD_ADDR: begin
            o_wr_done = !cmd_hold;
            o_cmd_addr_we = !cmd_hold;
          end
          default: begin
            if (wr_dec.staging) begin
              o_wr_done = !cmd_hold;
              o_staging_we = !cmd_hold;
            end else begin
              o_wr_resp = RESP_SLVERR;
              wr_bad_access = 1'b1;
            end
          end
        endcase
      end else if (wr_dec.ring) begin
        if (wr_dec.stage && (wr_dec.offset == SREG_DEPENDENCY) && !idle) begin
          o_wr_done = 1'b1;
          o_wr_resp = RESP_SLVERR;
          refused   = 1'b1;
        end else if (!flip_hold) begin
          o_ring_wr_req = 1'b1;
        end
      end else begin
        o_wr_done = 1'b1;
        o_wr_resp = RESP_SLVERR;
        wr_bad_access = 1'b1;
      end
    end
  end

  // read decisions
  assign rd_dec = decode(i_rd_addr);
  assign o_staging_rd_idx = rd_dec.staging ? rd_dec.staging_idx : '0;

  always_comb begin
    global_rdata = '0;
    global_rd_ok = 1'b1;
    unique case (rd_dec.offset)
      REG_ID: global_rdata = ID;
      REG_CTRL: begin
        global_rdata[CTRL_ENABLE_BIT] = enable_r;
        global_rdata[CTRL_DEEP_BIT] = deep_r;
        global_rdata[CTRL_FIRST_TABLE_LSB+:4] = first_table_r;
      end
      REG_STATUS: begin
        global_rdata[STATUS_INIT_DONE_BIT] = i_init_done;
        global_rdata[STATUS_IDLE_BIT] = idle;
        global_rdata[STATUS_CMD_BUSY_BIT] = i_cmd_busy;
        global_rdata[STATUS_FLIP_PENDING_BIT] = i_flip_pending;
      end
      REG_ERR_STATUS: global_rdata[ERR_BITS-1:0] = err_r;
      REG_IRQ_EN: global_rdata[ERR_BITS-1:0] = irq_en_r;
      REG_REFUSED: global_rdata[COUNT_W-1:0] = count_r[CNT_REFUSED];
      REG_CREDITS: global_rdata[CREDIT_W-1:0] = i_credits;
      REG_IN_FLIGHT: global_rdata[COUNT_W-1:0] = in_flight_r;
      REG_PKT_IN: global_rdata = pkt_in_r;
      REG_PKT_OUT: global_rdata = pkt_out_r;
      REG_UNCLAIMED: global_rdata[COUNT_W-1:0] = count_r[CNT_UNCLAIMED];
      REG_CREDIT_OVF: global_rdata[COUNT_W-1:0] = count_r[CNT_CREDIT_OVF];
      REG_BAD_HDR: global_rdata[COUNT_W-1:0] = count_r[CNT_BAD_HDR];
      REG_BAD_CMD: global_rdata[COUNT_W-1:0] = count_r[CNT_BAD_CMD];
      REG_BAD_ACCESS: global_rdata[COUNT_W-1:0] = count_r[CNT_BAD_ACCESS];
      REG_ERR_CLEAR: global_rdata = '0;
      REG_CMD: global_rdata = i_cmd;
      REG_CMD_ADDR: global_rdata[CTRL_ADDR_W-1:0] = i_cmd_addr;
      REG_CMD_STATUS: global_rdata[1:0] = {i_cmd_unclaimed, i_cmd_busy};
      default: begin
        if (rd_dec.staging) begin
          global_rdata = i_staging_rdata;
        end else begin
          global_rd_ok = 1'b0;
        end
      end
    endcase
  end

  always_comb begin
    o_rd_done = 1'b0;
    o_rd_data = '0;
    o_rd_resp = RESP_OKAY;
    o_ring_rd_req = 1'b0;
    rd_bad_access = 1'b0;
    if (i_rd_valid) begin
      if (rd_ring_started_r) begin
        o_rd_done = i_ring_rd_done;
        o_rd_data = i_ring_ack ? i_ring_data : '0;
        o_rd_resp = i_ring_ack ? RESP_OKAY : RESP_SLVERR;
        rd_bad_access = i_ring_rd_done && !i_ring_ack;
      end else if (rd_dec.global_reg) begin
        o_rd_done = 1'b1;
        o_rd_data = global_rd_ok ? global_rdata : '0;
        o_rd_resp = global_rd_ok ? RESP_OKAY : RESP_SLVERR;
        rd_bad_access = !global_rd_ok;
      end else if (rd_dec.ring) begin
        o_ring_rd_req = 1'b1;
      end else begin
        o_rd_done = 1'b1;
        o_rd_resp = RESP_SLVERR;
        rd_bad_access = 1'b1;
      end
    end
  end

  // ring progress per side
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ring_started_r <= 1'b0;
      rd_ring_started_r <= 1'b0;
    end else begin
      if (i_ring_wr_grant) begin
        wr_ring_started_r <= 1'b1;
      end else if (i_ring_wr_done) begin
        wr_ring_started_r <= 1'b0;
      end
      if (i_ring_rd_grant) begin
        rd_ring_started_r <= 1'b1;
      end else if (i_ring_rd_done) begin
        rd_ring_started_r <= 1'b0;
      end
    end
  end

  // error status, a set in the clock of a clear wins
  always_comb begin
    err_set = '0;
    err_set[ERR_REFUSED_BIT] = refused;
    err_set[ERR_UNCLAIMED_BIT] = i_err_unclaimed;
    err_set[ERR_CREDIT_OVF_BIT] = i_credit_overflow;
    err_set[ERR_BAD_HDR_BIT] = i_bad_hdr;
    err_set[ERR_DIGEST_DROP_BIT] = i_digest_drop;
    err_set[ERR_BAD_CMD_BIT] = bad_cmd;
    err_set[ERR_BAD_ACCESS_BIT] = wr_bad_access || rd_bad_access;
  end

  // a read and a write answered together count two
  always_comb begin
    count_incr = '0;
    count_incr[CNT_REFUSED] = INCR_W'(refused);
    count_incr[CNT_UNCLAIMED] = INCR_W'(i_err_unclaimed);
    count_incr[CNT_CREDIT_OVF] = INCR_W'(i_credit_overflow);
    count_incr[CNT_BAD_HDR] = INCR_W'(i_bad_hdr);
    count_incr[CNT_BAD_CMD] = INCR_W'(bad_cmd);
    count_incr[CNT_BAD_ACCESS] = INCR_W'(wr_bad_access) + INCR_W'(rd_bad_access);
  end

  // saturating counts, a clear keeps the errors of its own clock
  always_comb begin
    for (int c = 0; c < COUNTERS; c++) begin
      count_sum[c] = (count_clear[c] ? '0 : {1'b0, count_r[c]}) + (COUNT_W + 1)'(count_incr[c]);
      count_nxt[c] = count_sum[c][COUNT_W] ? '1 : count_sum[c][COUNT_W-1:0];
    end
  end

  // settings and counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r      <= 1'b0;
      deep_r        <= 1'b0;
      first_table_r <= '0;
      irq_en_r      <= '0;
      err_r         <= '0;
      count_r       <= '0;
      in_flight_r   <= '0;
      pkt_in_r      <= '0;
      pkt_out_r     <= '0;
    end else begin
      if (ctrl_we) begin
        enable_r      <= i_wr_data[CTRL_ENABLE_BIT];
        deep_r        <= i_wr_data[CTRL_DEEP_BIT];
        first_table_r <= i_wr_data[CTRL_FIRST_TABLE_LSB+:4];
      end
      if (irq_en_we) begin
        irq_en_r <= i_wr_data[ERR_BITS-1:0];
      end
      err_r       <= (err_r & ~err_clear) | err_set;
      count_r     <= count_nxt;
      in_flight_r <= in_flight_r + COUNT_W'(i_slot_admit) - COUNT_W'(i_slot_retired);
      pkt_in_r    <= pkt_in_r + 32'(i_pkt_in);
      pkt_out_r   <= pkt_out_r + 32'(i_pkt_out);
    end
  end

  assign o_enable       = enable_r;
  assign o_deep         = deep_r;
  assign o_first_table  = first_table_r;
  assign o_setting_hold = setting_hold;
  assign o_irq          = i_rst_n & (|(err_r & irq_en_r));

`ifndef SYNTHESIS
  a_retire_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_slot_retired && !i_slot_admit |-> (in_flight_r != '0))
  else $error("pzl_csr_regs: slot retired with none in flight");

  a_ring_sides_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(wr_ring_started_r && rd_ring_started_r))
  else $error("pzl_csr_regs: read and write on the ring together");

  a_no_write_while_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_cmd_we || o_cmd_addr_we || o_staging_we) |-> !cmd_hold)
  else $error("pzl_csr_regs: command register written while held");

  a_flip_stage_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(flip_stage) < NUM_STAGES)
  else $error("pzl_csr_regs: flip mask read past the last stage");

  a_staging_read_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(o_staging_rd_idx) < STAGING_WORDS)
  else $error("pzl_csr_regs: staging read index past the last word");

  // header hold of a parse depth or dependency change
  a_setting_hold_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      setting_hold |-> (in_flight_r == '0) && !i_ctrl_req_valid && !i_slot_admit)
  else $error("pzl_csr_regs: slot in the pipeline while a setting change is held");

  a_setting_hold_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      setting_hold |-> !refused && !(o_wr_done && (o_wr_resp != RESP_OKAY)))
  else $error("pzl_csr_regs: setting change held and refused together");

  a_setting_hold_to_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      setting_hold && !o_wr_done |=> setting_hold)
  else $error("pzl_csr_regs: setting hold released before the write was answered");

  a_dependency_write_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ring_wr_req && dependency_write |-> setting_hold)
  else $error("pzl_csr_regs: dependency write sent to the ring without the header hold");

  a_deep_change_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctrl_we && depth_change |-> setting_hold)
  else $error("pzl_csr_regs: parse depth changed without the header hold");

  a_deep_stable_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (in_flight_r != '0) |=> $stable(deep_r))
  else $error("pzl_csr_regs: parse depth changed with slots in flight");

  // error answers and their counts
  a_write_error_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid && o_wr_done && (o_wr_resp == RESP_SLVERR) |->
      $onehot(
      {refused, bad_cmd, wr_bad_access}
  ))
  else $error("pzl_csr_regs: write error answered without exactly one cause");

  a_write_error_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      refused || bad_cmd || wr_bad_access |->
      i_wr_valid && o_wr_done && (o_wr_resp == RESP_SLVERR))
  else $error("pzl_csr_regs: write error counted without an SLVERR answer");

  a_read_error_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid && o_rd_done && (o_rd_resp == RESP_SLVERR) |-> rd_bad_access)
  else $error("pzl_csr_regs: read error answered without bad_access");

  a_read_error_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_bad_access |-> i_rd_valid && o_rd_done && (o_rd_resp == RESP_SLVERR))
  else $error("pzl_csr_regs: read error counted without an SLVERR answer");

  for (genvar b = 0; b < ERR_BITS; b++) begin : g_err_checks
    a_error_sets_status :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) err_set[b] |=> err_r[b])
    else $error("pzl_csr_regs: error %0d raised without its status bit", b);
  end

  for (genvar c = 0; c < COUNTERS; c++) begin : g_count_checks
    a_count_saturates :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (count_r[c] == '1) && !count_clear[c] |=> (count_r[c] == '1))
    else $error("pzl_csr_regs: counter %0d left saturation", c);

    a_count_no_wrap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !count_clear[c] |=> (count_r[c] >= $past(
        count_r[c]
    )))
    else $error("pzl_csr_regs: counter %0d wrapped", c);

    a_count_needs_error :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (count_incr[c] == '0) && !count_clear[c] |=> $stable(
        count_r[c]
    ))
    else $error("pzl_csr_regs: counter %0d moved without an error", c);

    a_clear_keeps_errors :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        count_clear[c] |=> (count_r[c] == COUNT_W'($past(
        count_incr[c]
    ))))
    else $error("pzl_csr_regs: counter %0d lost an error of its clear clock", c);
  end
`endif

endmodule
