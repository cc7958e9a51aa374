package pzl_pkg;

  import pzl_phv_pkg::*;

  // pipeline shape
  localparam int unsigned NUM_STAGES = 12;
  localparam int unsigned STAGE_IDX_W = 4;
  localparam int unsigned TABLE_END = 15;

  // header slice and traffic manager port
  localparam int unsigned HDR_BYTES = 256;
  localparam int unsigned HDR_BITS = HDR_BYTES * 8;
  localparam int unsigned HDR_LEN_W = 9;
  localparam int unsigned PORT_W = 9;
  localparam int unsigned PKT_LEN_W = 14;
  localparam int unsigned TS_W = 48;
  localparam int unsigned META_BITS = 512;
  localparam int unsigned CREDIT_W = 12;

  // egress header fields from the traffic manager
  localparam int unsigned QUEUE_W = 8;
  localparam int unsigned RID_W = 16;
  localparam int unsigned QDEPTH_W = 16;

  // control port
  localparam int unsigned AXIL_ADDR_W = 20;
  localparam int unsigned AXIL_DATA_W = 32;
  localparam int unsigned AXIS_DATA_W = 128;
  localparam int unsigned AXIS_KEEP_W = AXIS_DATA_W / 8;

  // fixed latencies, in clocks from a slot entering a unit to leaving it
  localparam int unsigned INGRESS_LAT = 2;
  localparam int unsigned PARSER_LAT_SHALLOW = 18;
  localparam int unsigned PARSER_LAT_DEEP = 38;
  localparam int unsigned STAGE_MATCH_LAT = 6;
  localparam int unsigned STAGE_ACTION_LAT = 3;
  localparam int unsigned STAGE_LAT = STAGE_MATCH_LAT + STAGE_ACTION_LAT;
  localparam int unsigned DEPARSER_LAT = 8;

  // a re-entry claimed in clock c takes the parser input slot of clock c + CLAIM_LEAD
  localparam int unsigned CLAIM_LEAD = 4;

  // initialization walks every RAM row once
  localparam int unsigned INIT_ROWS = 8192;

  // slot kinds
  typedef enum logic [1:0] {
    SLOT_IDLE = 2'd0,
    SLOT_PKT  = 2'd1,
    SLOT_CTRL = 2'd2,
    SLOT_FLIP = 2'd3
  } slot_kind_e;

  // control slot operations
  typedef enum logic [2:0] {
    OP_NOP        = 3'd0,
    OP_WRITE      = 3'd1,
    OP_READ       = 3'd2,
    OP_READ_CLEAR = 3'd3,
    OP_FLIP       = 3'd4,
    OP_INIT       = 3'd5
  } ctrl_op_e;

  // tables reached by control slots
  typedef enum logic [3:0] {
    TBL_EXACT       = 4'd0,
    TBL_STASH       = 4'd1,
    TBL_ACTION_DATA = 4'd2,
    TBL_INSTR       = 4'd3,
    TBL_TCAM        = 4'd4,
    TBL_TCAM_PAIR   = 4'd5,
    TBL_SALU0       = 4'd6,
    TBL_SALU1       = 4'd7,
    TBL_COUNTER     = 4'd8,
    TBL_METER       = 4'd9
  } table_e;

  localparam int unsigned CTRL_ADDR_W = 16;
  localparam int unsigned STAGING_WORDS = 24;
  localparam int unsigned CTRL_DATA_BITS = STAGING_WORDS * 32;

  typedef struct packed {
    ctrl_op_e               op;
    logic [STAGE_IDX_W-1:0] stage;
    table_e                 tbl;
    logic [CTRL_ADDR_W-1:0] addr;
    logic [NUM_STAGES-1:0]  flip_mask;
    logic                   claimed;
  } ctrl_t;

  // parser error codes, in the parser error container
  typedef enum logic [7:0] {
    PERR_NONE      = 8'd0,
    PERR_TCAM_MISS = 8'd1,
    PERR_SHORT     = 8'd2,
    PERR_DEPTH     = 8'd3,
    PERR_BAD_HDR   = 8'd4
  } parse_err_e;

  // one pipeline slot; a control slot carries its data in phv.data[CTRL_DATA_BITS-1:0]
  typedef struct packed {
    slot_kind_e            kind;
    logic [3:0]            next_table;
    logic [NUM_STAGES-1:0] bank;
    ctrl_t                 ctrl;
    phv_t                  phv;
  } slot_t;

  // buses handed from a stage to its successor for the three dependency settings;
  // the next-table taps are the values after this stage's result select
  typedef struct packed {
    slot_t      out;
    slot_t      match_d1;
    slot_t      match_d3;
    slot_t      act_d1;
    logic [3:0] next_d6;
    logic [3:0] next_d8;
  } stage_bus_t;

  // ingress to parser
  typedef struct packed {
    slot_t                slot;
    logic [HDR_BITS-1:0]  slice;
    logic [HDR_LEN_W-1:0] byte_count;
    logic                 bad_hdr;
  } parser_in_t;

  // slot request from the control plane to the ingress
  typedef struct packed {
    ctrl_t                     ctrl;
    logic [CTRL_DATA_BITS-1:0] data;
  } ctrl_req_t;

  // config ring, one transaction per clock
  localparam int unsigned RING_ADDR_W = AXIL_ADDR_W;

  typedef struct packed {
    logic                   valid;
    logic                   write;
    logic [RING_ADDR_W-1:0] addr;
    logic [31:0]            data;
    logic                   ack;
  } ring_t;

  // metadata word to the traffic manager, most significant field first
  typedef struct packed {
    logic [NUM_USER_META-1:0][31:0] user;
    logic [70:0]                    reserved;
    logic [NUM_STAGES-1:0]          bank;
    logic [7:0]                     parse_err;
    logic                           truncated;
    logic [HDR_LEN_W-1:0]           emitted_len;
    logic [HDR_LEN_W-1:0]           payload_off;
    logic [HDR_LEN_W-1:0]           byte_count;
    logic [PKT_LEN_W-1:0]           pkt_len;
    logic [PORT_W-1:0]              in_port;
    logic [TS_W-1:0]                timestamp;
    logic [7:0]                     digest_type;
    logic [7:0]                     color;
    logic [15:0]                    mcast;
    logic [15:0]                    mirror;
    logic                           drop;
    logic [7:0]                     egress_queue;
    logic [PORT_W-1:0]              egress_port;
  } tm_meta_t;

  // which pipeline an admission unit serves
  typedef enum logic {
    DIR_INGRESS = 1'b0,
    DIR_EGRESS  = 1'b1
  } direction_e;

  // kind of copy that the traffic manager dequeues
  typedef enum logic [1:0] {
    COPY_ORIGINAL = 2'd0,
    COPY_MCAST    = 2'd1,
    COPY_MIRROR   = 2'd2
  } copy_kind_e;

  // what the traffic manager hands the egress with a header
  typedef struct packed {
    tm_meta_t            meta;
    logic [QUEUE_W-1:0]  queue_id;
    copy_kind_e          copy;
    logic [RID_W-1:0]    rid;
    logic [QDEPTH_W-1:0] enq_depth;
    logic [QDEPTH_W-1:0] deq_depth;
    logic [TS_W-1:0]     enq_timestamp;
  } tm_deq_t;

endpackage
