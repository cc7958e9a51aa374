package pzl_stage_pkg;

  import pzl_pkg::*;
  import pzl_phv_pkg::*;
  import pzl_cfg_pkg::*;

  // pipeline positions, in clocks after the slot enters
  localparam int unsigned POS_HASH = 2;
  localparam int unsigned POS_CMP = 4;
  localparam int unsigned POS_SEL = 5;
  localparam int unsigned POS_ACT = 6;
  localparam int unsigned POS_VLIW = 7;
  localparam int unsigned POS_OUT_DECODE = 8;
  localparam int unsigned POS_LAST = STAGE_LAT;

  // what a slot does in this stage, decoded on entry; run is decided at result select
  typedef struct packed {
    logic                pkt;
    logic                here;
    logic                may_run;
    logic                run;
    logic                bank;
    logic                lookup;
    logic                tern_look;
    logic                select;
    logic                chained;
    logic                way;
    logic                stash;
    logic                ad;
    logic                instr;
    logic                tern;
    logic                tern_pair;
    logic [NUM_SALU-1:0] salu;
    logic                counter;
    logic                meter;
    logic                init_way;
    logic                init_ad;
    logic                init_instr;
    logic                init_tern;
    logic                init_salu;
    logic                init_counter;
    logic                init_meter;
    logic                write;
    logic                clear;
    logic                read;
  } tag_t;

  typedef struct packed {
    logic [3:0]            next_table;
    logic [NUM_STAGES-1:0] bank;
    ctrl_t                 ctrl;
    phv_t                  phv;
  } body_t;

  typedef struct packed {
    logic [3:0]            next_table;
    logic [NUM_STAGES-1:0] bank;
    ctrl_t                 ctrl;
  } head_t;

  typedef struct packed {
    logic                   hit;
    logic [ACTION_ID_W-1:0] action;
    logic [AD_ADDR_W-1:0]   ad_addr;
    logic [RES_IDX_W-1:0]   res_idx;
  } result_t;

  // result group of a vliw slot, one-hot, decoded a clock ahead of the result
  typedef struct packed {
    logic sum;
    logic sadd;
    logic min;
    logic max;
    logic other;
    logic base;
    logic over;
  } vliw_group_t;

  function automatic stage_cfg_t bank_cfg(input logic bank, input stage_cfg_t c0,
                                          input stage_cfg_t c1);
    return bank ? c1 : c0;
  endfunction

  // the kind travels in its own register
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic body_t body_of(input slot_t slot);
    return '{next_table: slot.next_table, bank: slot.bank, ctrl: slot.ctrl, phv: slot.phv};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic slot_t slot_of(input slot_kind_e kind, input body_t body);
    return
    '{kind: kind, next_table: body.next_table, bank: body.bank, ctrl: body.ctrl, phv: body.phv}
    ;
  endfunction

endpackage
