// Persist-ordering controller shared widths and types

package cpt_persist_pkg;

  // AXI write links, upstream and downstream alike
  localparam int unsigned PAXI_ID_W = 4;
  localparam int unsigned PAXI_ADDR_W = 56;
  localparam int unsigned PAXI_DATA_W = 128;
  localparam int unsigned PAXI_STRB_W = PAXI_DATA_W / 8;
  localparam int unsigned PAXI_LEN_W = 8;
  localparam int unsigned NUM_PAXI_IDS = 1 << PAXI_ID_W;

  // Lines and beats
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_OFFSET_W = 6;
  localparam int unsigned BEATS_PER_LINE = LINE_BYTES / PAXI_STRB_W;
  localparam int unsigned BEAT_W = 2;
  localparam int unsigned PAGE_OFFSET_W = 12;
  localparam int unsigned PAGE_NUM_W = PAXI_ADDR_W - PAGE_OFFSET_W;

  // Slots, data buffer and trackers
  localparam int unsigned NUM_PSLOTS = 16;
  localparam int unsigned PSLOT_W = 4;
  localparam int unsigned BUFFER_DEPTH = NUM_PSLOTS * BEATS_PER_LINE;
  localparam int unsigned BUFFER_ADDR_W = PSLOT_W + BEAT_W;
  localparam int unsigned BEAT_STORE_W = PAXI_DATA_W + PAXI_STRB_W;
  localparam int unsigned REGFILE_WIDTH = 64;
  localparam int unsigned REGFILE_COUNT = (BEAT_STORE_W + REGFILE_WIDTH - 1) / REGFILE_WIDTH;
  localparam int unsigned NUM_TRACKERS = 32;
  localparam int unsigned TRACKER_W = 5;

  // Epochs and barriers
  localparam int unsigned PEPOCH_W = 4;
  localparam int unsigned NUM_PEPOCHS = 1 << PEPOCH_W;
  localparam int unsigned PORT_BARRIERS = 8;
  localparam int unsigned QUEUE_ENTRIES = PORT_BARRIERS + 1;  // the drain's own entry last
  localparam int unsigned QUEUE_W = 4;
  localparam int unsigned EPOCH_COUNT_W = 6;  // up to 16 slots plus 32 trackers owed
  localparam int unsigned BARRIER_TAG_W = 4;

  // Registers
  localparam int unsigned PAPB_ADDR_W = 12;
  localparam int unsigned PAPB_DATA_W = 32;
  localparam int unsigned NUM_WINDOWS = 4;
  localparam int unsigned TIMEOUT_W = 24;
  localparam int unsigned COUNTER_W = 32;

  // AXI encodings
  typedef enum logic [1:0] {
    BURST_FIXED = 2'b00,
    BURST_INCR  = 2'b01,
    BURST_WRAP  = 2'b10,
    BURST_RSVD  = 2'b11
  } burst_e;

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_EXOKAY = 2'b01,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } resp_e;

  typedef enum logic {
    BARRIER_ORDER   = 1'b0,
    BARRIER_DURABLE = 1'b1
  } barrier_kind_e;

  // AW channel payload, carried unchanged from upstream to downstream
  typedef struct packed {
    logic [PAXI_ID_W-1:0]   id;
    logic [PAXI_ADDR_W-1:0] addr;
    logic [PAXI_LEN_W-1:0]  len;
    logic [2:0]             size;
    burst_e                 burst;
    logic                   lock;
    logic [3:0]             cache;
    logic [2:0]             prot;
    logic [3:0]             qos;
  } paxi_aw_t;

  // W channel payload
  typedef struct packed {
    logic [PAXI_DATA_W-1:0] data;
    logic [PAXI_STRB_W-1:0] strb;
    logic                   last;
  } paxi_w_t;

  // B channel payload
  typedef struct packed {
    logic [PAXI_ID_W-1:0] id;
    resp_e                resp;
  } paxi_b_t;

  // Barrier port
  typedef struct packed {
    barrier_kind_e            kind;
    logic [BARRIER_TAG_W-1:0] tag;
  } barrier_req_t;

  typedef struct packed {
    logic [BARRIER_TAG_W-1:0] tag;
    logic                     error;
  } barrier_resp_t;

  // One write as the slot table holds it. Writes that are malformed or
  // discarded in hold are answered locally and never leave downstream.
  typedef struct packed {
    paxi_aw_t            aw;
    logic [PEPOCH_W-1:0] epoch;
    logic                persistent;
    logic                malformed;
  } pslot_write_t;

  // One write tracker
  typedef struct packed {
    logic [PAXI_ID_W-1:0] id;
    logic                 persistent;
    logic                 expired;
    resp_e                resp;
  } tracker_t;

  // One window as the register block drives it, inclusive page bounds
  typedef struct packed {
    logic                  enable;
    logic [PAGE_NUM_W-1:0] base;
    logic [PAGE_NUM_W-1:0] limit;
  } window_t;

  // Error log contents
  typedef enum logic [2:0] {
    CAUSE_TIMEOUT      = 3'd1,
    CAUSE_SLVERR       = 3'd2,
    CAUSE_DECERR       = 3'd3,
    CAUSE_UNEXPECTED_B = 3'd4
  } error_cause_e;

  typedef struct packed {
    logic [PAXI_ID_W-1:0] id;
    logic [PEPOCH_W-1:0]  epoch;
    error_cause_e         cause;
  } error_log_t;

endpackage
