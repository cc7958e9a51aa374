package pzl_sys_pkg;

  import pzl_pkg::*;
  import pzl_model_pkg::*;

  // one packet leaving a block, with what the block's model expected of it
  typedef struct {
    tm_out_t     seen;
    tm_out_t     expected;
    hdr_in_t     hdr;
    int unsigned seq;
    longint      cycle;
  } block_out_t;

  // one copy in a queue of the TM
  typedef struct {
    int unsigned       packet;
    bit [PORT_W-1:0]   port;
    bit [QUEUE_W-1:0]  queue;
    bit [1:0]          copy;
    bit [RID_W-1:0]    rid;
    bit [QDEPTH_W-1:0] enq_depth;
    bit [TS_W-1:0]     enq_timestamp;
    bit [QDEPTH_W-1:0] deq_depth;
    bit [TS_W-1:0]     deq_timestamp;
    int unsigned       cells;
  } tm_copy_t;

  // a packet held by the TM until its last copy is sent or dropped
  typedef struct {
    byte unsigned       bytes[$];
    bit [META_BITS-1:0] meta;
    int unsigned        seq;
    int unsigned        copies_left;
  } tm_packet_t;

  // a multicast group member or a mirror session
  typedef struct {
    bit [PORT_W-1:0]  port;
    bit [QUEUE_W-1:0] queue;
    bit [RID_W-1:0]   rid;
  } tm_target_t;

  // a table write as software issued it
  typedef struct {
    ctrl_t                   ctrl;
    bit [CTRL_DATA_BITS-1:0] data;
  } issued_write_t;

  localparam int unsigned TM_PORTS = 8;
  localparam int unsigned TM_QUEUES = 4;
  localparam int unsigned TM_CELL_BYTES = 64;
  localparam int unsigned MAX_QUEUED_LEN = 16383;

endpackage
