// ============================================================================
// hsd_msg_pkg.sv : message and stream packet formats
// ============================================================================

package hsd_msg_pkg;
  import hsd_pkg::*;

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int unsigned NUM_MSG_CLASSES = 4;
  localparam int unsigned MSG_CLS_W = 2;
  localparam int unsigned MSG_W = 512;
  localparam int unsigned KEEP_W = 64;
  localparam int unsigned MSGS_PER_PKT = 4;
  localparam int unsigned BEATS_PER_SEG = 16;
  localparam int unsigned SLOTS_PER_BEAT = 4;

  // Receive queues hold the default pools
  localparam int unsigned MSG_RXQ_DEPTH = POOL_MSG / SLOTS_PER_BEAT;
  localparam int unsigned ST_RXQ_DEPTH = POOL_STREAM / SLOTS_PER_BEAT;

  typedef logic [MSG_W-1:0] msg_t;
  typedef logic [KEEP_W-1:0] keep_t;
  typedef logic [MSG_CLS_W-1:0] msg_cls_t;

  // --------------------------------------------------------------------------
  // Packet types, one space per protocol stream
  // --------------------------------------------------------------------------
  localparam logic [PKT_TYPE_W-1:0] PKT_MSG = 4'd1;
  localparam logic [PKT_TYPE_W-1:0] PKT_STREAM = 4'd1;

  // Message packet header: 1 to 4 messages of one class
  localparam int unsigned MSG_HEAD_RSV_W = SLOT_W - PKT_FIELDS_LSB - MSG_CLS_W;

  typedef struct packed {
    logic [MSG_HEAD_RSV_W-1:0] reserved;
    msg_cls_t                  cls;
    pkt_head_t                 head;
  } msg_head_t;

  // Stream segment header: keep and last apply to the final beat only
  localparam int unsigned ST_HEAD_RSV_W = SLOT_W - PKT_FIELDS_LSB - 2 - KEEP_W;

  typedef struct packed {
    logic [ST_HEAD_RSV_W-1:0] reserved;
    keep_t                    keep;
    logic                     partial;
    logic                     last;
    pkt_head_t                head;
  } st_head_t;

  // Stream receive queue entry
  typedef struct packed {
    logic  last;
    keep_t keep;
    msg_t  data;
  } st_beat_t;

endpackage
