module pzl_csr_cmd
  import pzl_pkg::*;
  import pzl_cfg_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // register writes, already decoded and never while busy
    input logic                             i_cmd_we,
    input logic                             i_cmd_addr_we,
    input logic                             i_staging_we,
    input logic [$clog2(STAGING_WORDS)-1:0] i_staging_idx,
    input logic [                     31:0] i_wdata,

    // register reads
    input  logic [$clog2(STAGING_WORDS)-1:0] i_staging_rd_idx,
    output logic [                     31:0] o_staging_rdata,
    output logic [                     31:0] o_cmd,
    output logic [          CTRL_ADDR_W-1:0] o_cmd_addr,

    // status
    output logic                  o_busy,
    output logic                  o_unclaimed,
    output logic                  o_err_unclaimed,
    output logic                  o_flip_pending,
    output logic [NUM_STAGES-1:0] o_flip_mask,

    // initialization slots
    input  logic                   i_init_valid,
    input  logic [CTRL_ADDR_W-1:0] i_init_row,
    output logic                   o_init_take,

    // slot request and returns
    output logic      o_ctrl_req_valid,
    output ctrl_req_t o_ctrl_req,
    input  logic      i_ctrl_req_ready,
    input  logic      i_ctrl_ret_valid,
    input  ctrl_req_t i_ctrl_ret
);

  localparam int unsigned STAGING_IDX_W = $clog2(STAGING_WORDS);

  // command registers
  logic     [STAGING_WORDS-1:0][31:0] staging_r;
  ctrl_op_e                           op_r;
  table_e                             tbl_r;
  logic     [  STAGE_IDX_W-1:0]       stage_r;
  logic     [  CTRL_ADDR_W-1:0]       cmd_addr_r;
  logic     [              2:0]       new_op;

  // command progress
  logic                               pending_r;
  logic                               busy_r;
  logic                               wait_ret_r;
  logic                               unclaimed_r;
  logic                               flip_pending_r;
  logic     [   NUM_STAGES-1:0]       flip_mask_r;
  logic                               take;
  logic                               cmd_take;
  logic                               ret_op_access;
  logic                               ret_op_read;
  logic                               ret_done;
  logic                               ret_unclaimed;
  logic     [STAGING_IDX_W-1:0]       staging_rd_idx;

  assign new_op = i_wdata[CMD_OP_LSB+:3];

  // slot request
  assign o_ctrl_req_valid = i_rst_n & (i_init_valid | pending_r);
  assign take = o_ctrl_req_valid & i_ctrl_req_ready;
  assign o_init_take = take & i_init_valid;
  assign cmd_take = take & !i_init_valid;

  // init slots carry zero data
  always_comb begin
    o_ctrl_req = '0;
    if (i_init_valid) begin
      o_ctrl_req.ctrl.op   = OP_INIT;
      o_ctrl_req.ctrl.addr = i_init_row;
    end else begin
      o_ctrl_req.ctrl.op    = op_r;
      o_ctrl_req.ctrl.stage = stage_r;
      o_ctrl_req.ctrl.tbl   = tbl_r;
      o_ctrl_req.ctrl.addr  = cmd_addr_r;
      if (op_r == OP_FLIP) begin
        o_ctrl_req.ctrl.flip_mask = cmd_addr_r[NUM_STAGES-1:0];
      end
      o_ctrl_req.data = staging_r;
    end
  end

  // returns
  assign ret_op_access = (i_ctrl_ret.ctrl.op == OP_WRITE) || (i_ctrl_ret.ctrl.op == OP_READ) ||
      (i_ctrl_ret.ctrl.op == OP_READ_CLEAR);
  assign ret_op_read = (i_ctrl_ret.ctrl.op == OP_READ) || (i_ctrl_ret.ctrl.op == OP_READ_CLEAR);
  assign ret_unclaimed = i_ctrl_ret_valid & ret_op_access & !i_ctrl_ret.ctrl.claimed;
  assign ret_done = i_ctrl_ret_valid & wait_ret_r &
      (ret_op_read || (i_ctrl_ret.ctrl.op == OP_FLIP));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_r           <= OP_NOP;
      tbl_r          <= TBL_EXACT;
      stage_r        <= '0;
      cmd_addr_r     <= '0;
      pending_r      <= 1'b0;
      busy_r         <= 1'b0;
      wait_ret_r     <= 1'b0;
      unclaimed_r    <= 1'b0;
      flip_pending_r <= 1'b0;
      flip_mask_r    <= '0;
    end else begin
      if (i_cmd_addr_we) begin
        cmd_addr_r <= i_wdata[CTRL_ADDR_W-1:0];
      end

      // issue
      if (i_cmd_we) begin
        op_r      <= ctrl_op_e'(new_op);
        tbl_r     <= table_e'(i_wdata[CMD_TABLE_LSB+:4]);
        stage_r   <= i_wdata[CMD_STAGE_LSB+:STAGE_IDX_W];
        pending_r <= 1'b1;
        busy_r    <= 1'b1;
        if (new_op == OP_FLIP) begin
          flip_pending_r <= 1'b1;
          flip_mask_r    <= cmd_addr_r[NUM_STAGES-1:0];
        end
      end

      // slot taken
      if (cmd_take) begin
        pending_r <= 1'b0;
        if (op_r == OP_WRITE) begin
          busy_r <= 1'b0;
        end else begin
          wait_ret_r <= 1'b1;
        end
      end

      // read or flip back from the deparser
      if (ret_done) begin
        busy_r         <= 1'b0;
        wait_ret_r     <= 1'b0;
        flip_pending_r <= 1'b0;
      end

      // a late write return may mark the next command, so the set wins
      if (ret_unclaimed) begin
        unclaimed_r <= 1'b1;
      end else if (i_cmd_we) begin
        unclaimed_r <= 1'b0;
      end
    end
  end

  // staging
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      staging_r <= '0;
    end else if (ret_done && ret_op_read) begin
      staging_r <= i_ctrl_ret.ctrl.claimed ? i_ctrl_ret.data : '0;
    end else if (i_staging_we) begin
      staging_r[i_staging_idx] <= i_wdata;
    end
  end

  // register views
  assign staging_rd_idx  = (32'(i_staging_rd_idx) < STAGING_WORDS) ? i_staging_rd_idx : '0;
  assign o_staging_rdata = staging_r[staging_rd_idx];
  always_comb begin
    o_cmd = '0;
    o_cmd[CMD_OP_LSB+:3] = op_r;
    o_cmd[CMD_TABLE_LSB+:4] = tbl_r;
    o_cmd[CMD_STAGE_LSB+:STAGE_IDX_W] = stage_r;
  end
  assign o_cmd_addr      = cmd_addr_r;
  assign o_busy          = busy_r;
  assign o_unclaimed     = unclaimed_r;
  assign o_err_unclaimed = ret_unclaimed;
  assign o_flip_pending  = flip_pending_r;
  assign o_flip_mask     = flip_mask_r;

`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ctrl_req_valid && !i_ctrl_req_ready |=> o_ctrl_req_valid && $stable(
      o_ctrl_req
  ))
  else $error("pzl_csr_cmd: slot request changed before it was taken");

  a_no_write_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_cmd_we || i_cmd_addr_we || i_staging_we) |-> !busy_r && !i_init_valid)
  else $error("pzl_csr_cmd: command register written while busy");

  a_staging_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_staging_we |-> (32'(i_staging_idx) < STAGING_WORDS))
  else $error("pzl_csr_cmd: staging index out of range");

  a_staging_read_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(staging_rd_idx) < STAGING_WORDS)
  else $error("pzl_csr_cmd: staging read index out of range");

  a_pending_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r |-> busy_r)
  else $error("pzl_csr_cmd: request pending without busy");
`endif

endmodule
