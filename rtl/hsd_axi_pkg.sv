// ============================================================================
// hsd_axi_pkg.sv : AXI packet formats and queue sizes
// ============================================================================

package hsd_axi_pkg;
  import hsd_pkg::*;

  // --------------------------------------------------------------------------
  // Field limits of the packet formats
  // --------------------------------------------------------------------------
  localparam int unsigned ID_MAX_W = 16;
  localparam int unsigned ADDR_MAX_W = 64;
  localparam int unsigned USER_MAX_W = 8;

  // Widest ID the subordinate tracks per ID
  localparam int unsigned TRACK_ID_MAX_W = 8;

  localparam int unsigned DATA_W = 512;
  localparam int unsigned STRB_W = 64;
  localparam int unsigned SLOTS_PER_BEAT = 4;
  localparam int unsigned SEG_BEATS = 16;
  localparam int unsigned STRB_PER_SLOT = 2;
  localparam int unsigned MAX_STRB_SLOTS = SEG_BEATS / STRB_PER_SLOT;

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int unsigned MAX_WRITES = 64;
  localparam int unsigned MAX_READS = 64;
  localparam int unsigned RDB_BEATS = 256;
  localparam int unsigned WDQ_BEATS = POOL_AXI_WR / SLOTS_PER_BEAT;
  localparam int unsigned AWQ_DEPTH = 64;
  localparam int unsigned ARQ_DEPTH = POOL_AXI_RD;
  localparam int unsigned SEG_BUF_BEATS = 2 * SEG_BEATS;

  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef logic [DATA_W-1:0] data_t;
  typedef logic [STRB_W-1:0] strb_t;
  typedef logic [ID_MAX_W-1:0] id_t;
  typedef logic [SEG_BEATS-1:0] beat_mask_t;
  typedef logic [3:0] seg_idx_t;

  // --------------------------------------------------------------------------
  // Packet types of the AXI stream
  // --------------------------------------------------------------------------
  typedef enum logic [PKT_TYPE_W-1:0] {
    AXI_PKT_NOP = 4'd0,
    AXI_PKT_AW  = 4'd1,
    AXI_PKT_AR  = 4'd2,
    AXI_PKT_W   = 4'd3,
    AXI_PKT_B   = 4'd4,
    AXI_PKT_R   = 4'd5
  } axi_pkt_e;

  // AW and AR request, also the entry of the manager request queues
  typedef struct packed {
    logic [USER_MAX_W-1:0] user;
    logic [3:0]            region;
    logic [3:0]            qos;
    logic [2:0]            prot;
    logic [3:0]            cache;
    logic                  lock;
    logic [1:0]            burst;
    logic [2:0]            size;
    logic [7:0]            len;
    logic [ADDR_MAX_W-1:0] addr;
    id_t                   id;
  } axi_req_t;

  typedef struct packed {
    axi_req_t  req;
    pkt_head_t head;
  } req_head_t;

  // Write response, also the entry of the subordinate B queue
  typedef struct packed {
    logic [1:0] resp;
    id_t        id;
  } axi_b_t;

  localparam int unsigned B_RSV_W = SLOT_W - PKT_FIELDS_LSB - $bits(axi_b_t);

  typedef struct packed {
    logic [B_RSV_W-1:0] reserved;
    axi_b_t             b;
    pkt_head_t          head;
  } b_head_t;

  // Write data segment: strobe slots of the partial beats, then the beats
  typedef struct packed {
    beat_mask_t partial;
    logic [3:0] strb_slots;
    logic       last;
    seg_idx_t   beats_m1;
  } w_seg_t;

  localparam int unsigned W_RSV_W = SLOT_W - PKT_FIELDS_LSB - $bits(w_seg_t);

  typedef struct packed {
    logic [W_RSV_W-1:0] reserved;
    w_seg_t             seg;
    pkt_head_t          head;
  } w_head_t;

  // Read data segment: beats of one ID
  typedef struct packed {
    logic [SEG_BEATS-1:0][1:0] resp;
    id_t                       id;
    logic                      last;
    seg_idx_t                  beats_m1;
  } r_seg_t;

  localparam int unsigned R_RSV_W = SLOT_W - PKT_FIELDS_LSB - $bits(r_seg_t);

  typedef struct packed {
    logic [R_RSV_W-1:0] reserved;
    r_seg_t             seg;
    pkt_head_t          head;
  } r_head_t;

  // Read-data buffer side fields
  typedef struct packed {
    logic       last;
    logic [1:0] resp;
    id_t        id;
  } r_side_t;

  // Manager write data queue side fields
  typedef struct packed {
    logic  last;
    strb_t strb;
  } w_side_t;

endpackage
