package pzl_parser_pkg;

  import pzl_pkg::*;
  import pzl_phv_pkg::*;
  import pzl_cfg_pkg::*;

  localparam int unsigned NUM_ENGINES = 8;
  localparam int unsigned LA_BYTES = LOOKAHEAD_W / 8;

  // offsets reach the byte count, 256 at most
  localparam int unsigned OFFSET_W = HDR_LEN_W;

  // sums of an offset and an entry field, 256 + 255 + 4 at most
  localparam int unsigned POS_W = OFFSET_W + 1;

  // end of the furthest extraction of an entry, 255 + 4 at most
  localparam int unsigned EXTRACT_END_W = 9;

  // re-entry path, from the tail register to the engine 0 input
  localparam int unsigned REENTRY_REGS = 3;

  // extractions of a committed transition, applied one engine later
  typedef struct packed {
    logic                           commit;
    logic [OFFSET_W-1:0]            start;
    extract_t [PARSER_EXTRACTS-1:0] extract;
  } pending_t;

  // loop fields of an entry, read by the first-match select
  typedef struct packed {
    logic                      done;
    logic [7:0]                next_la_off;
    logic [7:0]                advance;
    logic [PARSER_STATE_W-1:0] next_state;
    logic [EXTRACT_END_W-1:0]  extract_end;
  } step_t;

  // a slot and its parse progress
  typedef struct packed {
    slot_t                     slot;
    logic [HDR_BITS-1:0]       slice;
    logic [HDR_LEN_W-1:0]      byte_count;
    logic                      active;
    logic                      second_pass;
    logic [PARSER_STATE_W-1:0] state;
    logic [OFFSET_W-1:0]       offset;
    logic [7:0]                la_off;
    logic [7:0]                err;
    logic [OFFSET_W-1:0]       payload_off;
    pending_t                  pending;
  } parse_ctx_t;

endpackage
