package pzl_phv_pkg;

  // container groups
  localparam int unsigned NUM_B = 64;
  localparam int unsigned NUM_H = 96;
  localparam int unsigned NUM_W = 64;
  localparam int unsigned NUM_CONT = NUM_B + NUM_H + NUM_W;
  localparam int unsigned CONT_IDX_W = 8;
  localparam int unsigned PHV_BITS = NUM_B * 8 + NUM_H * 16 + NUM_W * 32;
  localparam int unsigned PHV_BYTES = PHV_BITS / 8;
  localparam int unsigned PHV_BYTE_IDX_W = 9;

  // first flat index of each group
  localparam int unsigned B_BASE = 0;
  localparam int unsigned H_BASE = NUM_B;
  localparam int unsigned W_BASE = NUM_B + NUM_H;

  // first PHV byte of each group in the flat byte numbering
  localparam int unsigned B_BYTE_BASE = 0;
  localparam int unsigned H_BYTE_BASE = NUM_B;
  localparam int unsigned W_BYTE_BASE = NUM_B + 2 * NUM_H;

  typedef logic [CONT_IDX_W-1:0] cont_idx_t;

  // flat data is {w, h, b}: PHV byte n is data[8*n +: 8]
  typedef struct packed {
    logic [NUM_W-1:0][31:0] w;
    logic [NUM_H-1:0][15:0] h;
    logic [NUM_B-1:0][7:0]  b;
  } phv_data_t;

  typedef struct packed {
    logic [NUM_CONT-1:0] valid;
    phv_data_t           data;
  } phv_t;

  // intrinsic metadata, written before the parser
  localparam cont_idx_t C_TS_LO = cont_idx_t'(W_BASE + 63);
  localparam cont_idx_t C_TS_HI = cont_idx_t'(H_BASE + 95);
  localparam cont_idx_t C_MTIME_LO = cont_idx_t'(W_BASE + 62);
  localparam cont_idx_t C_MTIME_HI = cont_idx_t'(H_BASE + 94);
  localparam cont_idx_t C_IN_PORT = cont_idx_t'(H_BASE + 93);
  localparam cont_idx_t C_PKT_LEN = cont_idx_t'(H_BASE + 92);
  localparam cont_idx_t C_BYTE_COUNT = cont_idx_t'(H_BASE + 91);

  // written by the parser
  localparam cont_idx_t C_PARSE_ERR = cont_idx_t'(H_BASE + 90);
  localparam cont_idx_t C_PAYLOAD_OFF = cont_idx_t'(H_BASE + 89);

  // written by programs, read into the metadata word
  localparam cont_idx_t C_EGRESS_PORT = cont_idx_t'(H_BASE + 88);
  localparam cont_idx_t C_MIRROR = cont_idx_t'(H_BASE + 87);
  localparam cont_idx_t C_MCAST = cont_idx_t'(H_BASE + 86);
  localparam cont_idx_t C_QUEUE = cont_idx_t'(B_BASE + 63);
  localparam cont_idx_t C_FLAGS = cont_idx_t'(B_BASE + 62);
  localparam cont_idx_t C_COLOR = cont_idx_t'(B_BASE + 61);
  localparam cont_idx_t C_DIGEST_TYPE = cont_idx_t'(B_BASE + 60);
  localparam int unsigned FLAG_DROP_BIT = 0;

  // user metadata carried to the traffic manager
  localparam int unsigned USER_META_FIRST_W = 48;
  localparam int unsigned NUM_USER_META = 8;

  // written by the egress admission only, free on the ingress
  localparam cont_idx_t C_ARRIVAL_LO = cont_idx_t'(W_BASE + 61);
  localparam cont_idx_t C_ARRIVAL_HI = cont_idx_t'(H_BASE + 85);
  localparam cont_idx_t C_ENQ_TS_LO = cont_idx_t'(W_BASE + 60);
  localparam cont_idx_t C_ENQ_TS_HI = cont_idx_t'(H_BASE + 84);
  localparam cont_idx_t C_ENQ_DEPTH = cont_idx_t'(H_BASE + 83);
  localparam cont_idx_t C_DEQ_DEPTH = cont_idx_t'(H_BASE + 82);
  localparam cont_idx_t C_RID = cont_idx_t'(H_BASE + 81);
  localparam cont_idx_t C_COPY = cont_idx_t'(B_BASE + 59);
  localparam cont_idx_t C_IN_PARSE_ERR = cont_idx_t'(B_BASE + 58);

  // widths of the group that holds a container
  function automatic int unsigned cont_bytes(cont_idx_t idx);
    if (32'(idx) < H_BASE) return 1;
    else if (32'(idx) < W_BASE) return 2;
    else return 4;
  endfunction

  // first flat PHV byte of a container (its least significant byte)
  function automatic int unsigned cont_byte_base(cont_idx_t idx);
    if (32'(idx) < H_BASE) return B_BYTE_BASE + 32'(idx);
    else if (32'(idx) < W_BASE) return H_BYTE_BASE + 2 * (32'(idx) - H_BASE);
    else return W_BYTE_BASE + 4 * (32'(idx) - W_BASE);
  endfunction

endpackage
