// ============================================================================
// hsd_pkg.sv : shared types, formats and step functions
// ============================================================================

package hsd_pkg;

  // --------------------------------------------------------------------------
  // Lanes and PHY
  // --------------------------------------------------------------------------
  localparam int unsigned NUM_PHY_LANES = 18;
  localparam int unsigned NUM_DATA_LANES = 16;
  localparam int unsigned NUM_HALF_LANES = 8;
  localparam int unsigned LANE_IDX_W = 5;
  localparam int unsigned WORD_W = 32;
  localparam int unsigned CODE_W = 7;
  localparam int unsigned NUM_CODES = 128;
  localparam int unsigned CODES_PER_UI = 64;
  localparam int unsigned CODE_LATENCY = 4;

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [CODE_W-1:0] code_t;
  typedef logic [NUM_PHY_LANES-1:0] phy_mask_t;
  typedef word_t [NUM_PHY_LANES-1:0] phy_words_t;
  typedef code_t [NUM_PHY_LANES-1:0] phy_codes_t;
  typedef word_t [NUM_DATA_LANES-1:0] data_words_t;
  typedef logic [LANE_IDX_W-1:0] lane_idx_t;
  typedef lane_idx_t [NUM_DATA_LANES-1:0] lane_map_t;

  // --------------------------------------------------------------------------
  // Lane patterns
  // --------------------------------------------------------------------------
  localparam word_t COMMA_WORD = 32'hE19A_6762;
  localparam word_t MARKER_WORD = 32'hDB2A_5613;

  // Training block word 1: {TBLOCK_TAG, lane, block count}
  localparam int unsigned TBLOCK_WORDS = 16;
  localparam int unsigned TBLOCK_COUNT_W = 8;

  // Module skew of the bonded build, in words, two's complement
  localparam int unsigned MODULE_SKEW_W = TBLOCK_COUNT_W + $clog2(TBLOCK_WORDS);

  typedef logic [MODULE_SKEW_W-1:0] module_skew_t;
  localparam logic [18:0] TBLOCK_TAG = 19'h6_A5C3;

  // Flits between markers
  localparam int unsigned MARKER_INTERVAL = 256;

  typedef enum logic [1:0] {
    PAT_OFF    = 2'd0,
    PAT_PRBS   = 2'd1,
    PAT_TBLOCK = 2'd2,
    PAT_FLIT   = 2'd3
  } tx_pattern_e;

  // --------------------------------------------------------------------------
  // LFSR x^23 + x^18 + 1
  // --------------------------------------------------------------------------
  // Each bit step outputs o = s[22] ^ s[17] and shifts it in at s[0], so the
  // output stream obeys o[n] = o[n-18] ^ o[n-23] and the state holds the last
  // 23 output bits, newest in bit 0. Word bit 0 is the first bit on the wire.
  localparam int unsigned LFSR_W = 23;

  typedef logic [LFSR_W-1:0] lfsr_t;

  function automatic lfsr_t lfsr_seed(input lane_idx_t lane);
    return {lane, 18'h2_D4B1};
  endfunction

  function automatic word_t lfsr_word(input lfsr_t state);
    lfsr_t s;
    word_t w;
    s = state;
    for (int i = 0; i < WORD_W; i++) begin
      w[i] = s[22] ^ s[17];
      s    = {s[21:0], w[i]};
    end
    return w;
  endfunction

  function automatic lfsr_t lfsr_next(input lfsr_t state);
    lfsr_t s;
    logic  o;
    s = state;
    for (int i = 0; i < WORD_W; i++) begin
      o = s[22] ^ s[17];
      s = {s[21:0], o};
    end
    return s;
  endfunction

  // Bits of a 64-bit window {current word, previous word} that break the
  // recurrence; only bits 23 to 63 can be checked.
  function automatic word_t prbs_errors(input word_t cur, input word_t prev);
    logic  [63:0] win;
    word_t        err;
    win = {cur, prev};
    for (int i = 0; i < WORD_W; i++) begin
      err[i] = win[32+i] ^ win[32+i-18] ^ win[32+i-23];
    end
    return err;
  endfunction

  // --------------------------------------------------------------------------
  // CRC-32 (zlib: reflected 0xEDB88320, init and final XOR all ones)
  // --------------------------------------------------------------------------
  localparam logic [31:0] CRC32_POLY_REFL = 32'hEDB8_8320;
  localparam logic [31:0] CRC32_INIT = 32'hFFFF_FFFF;

  typedef logic [31:0] crc_t;

  // Advances a raw (non-inverted) CRC register over NBYTES bytes of data,
  // byte 0 in bits 7:0, least significant bit first.
  function automatic crc_t crc32_bytes(input crc_t crc, input logic [511:0] data,
                                       input int unsigned nbytes);
    crc_t c;
    c = crc;
    for (int b = 0; b < 64; b++) begin
      if (b < nbytes) begin
        for (int i = 0; i < 8; i++) begin
          if (c[0] ^ data[8*b+i]) c = (c >> 1) ^ CRC32_POLY_REFL;
          else c = c >> 1;
        end
      end
    end
    return c;
  endfunction

  // --------------------------------------------------------------------------
  // Flit format
  // --------------------------------------------------------------------------
  localparam int unsigned BEAT_W = 512;
  localparam int unsigned BEAT_BYTES = 64;
  localparam int unsigned BEATS_PER_FLIT = 4;
  localparam int unsigned SLOT_W = 128;
  localparam int unsigned SLOTS_PER_CHUNK = 4;
  localparam int unsigned SEQ_W = 8;
  localparam int unsigned REPLAY_FLITS = 64;
  localparam int unsigned REORDER_FLITS = 32;
  localparam int unsigned UNACK_W = $clog2(REPLAY_FLITS + 1);

  // Beat 3 byte offsets
  localparam int unsigned HDR_BYTE = 48;
  localparam int unsigned CRED_BYTE = 52;
  localparam int unsigned CRC0_BYTE = 56;
  localparam int unsigned CRC1_BYTE = 60;

  typedef logic [BEAT_W-1:0] beat_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef slot_t [SLOTS_PER_CHUNK-1:0] chunk_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [1:0] beat_idx_t;

  typedef enum logic [1:0] {
    TAG_NONE   = 2'd0,
    TAG_AXI    = 2'd1,
    TAG_MSG    = 2'd2,
    TAG_STREAM = 2'd3
  } chunk_tag_e;

  localparam int unsigned NUM_PROTOCOLS = 3;
  localparam int unsigned PROTO_AXI = 0;
  localparam int unsigned PROTO_MSG = 1;
  localparam int unsigned PROTO_STREAM = 2;

  typedef chunk_tag_e [BEATS_PER_FLIT-1:0] flit_tags_t;

  // Source of the next flit, chosen by hsd_replay
  typedef enum logic [1:0] {
    RP_NULL   = 2'd0,
    RP_NEW    = 2'd1,
    RP_REPLAY = 2'd2
  } replay_mode_e;

  // Header, flit bytes 240 to 243
  typedef struct packed {
    flit_tags_t tags;
    logic [1:0] reserved;
    logic       hold;
    logic       idle;
    logic       sel;
    logic       is_data;
    logic       nak;
    logic       ack_valid;
    seq_t       ack;
    seq_t       seq;
  } flit_hdr_t;

  // Credit field, flit bytes 244 to 247
  localparam int unsigned CRED_CNT_W = 13;

  typedef struct packed {
    logic [2:0]            cls;
    logic [CRED_CNT_W-1:0] count;
  } cred_entry_t;

  typedef struct packed {
    cred_entry_t rotate;
    cred_entry_t pending;
  } cred_field_t;

  // --------------------------------------------------------------------------
  // Slot streams
  // --------------------------------------------------------------------------
  localparam int unsigned PKT_TYPE_W = 4;
  localparam int unsigned PKT_COUNT_W = 7;
  localparam slot_t NOP_SLOT = '0;

  // Common start of every header slot; protocol fields follow from bit 11
  typedef struct packed {
    logic [PKT_COUNT_W-1:0] data_slots;
    logic [PKT_TYPE_W-1:0]  pkt_type;
  } pkt_head_t;

  localparam int unsigned PKT_FIELDS_LSB = PKT_TYPE_W + PKT_COUNT_W;

  // --------------------------------------------------------------------------
  // Credit classes and default pools (slots)
  // --------------------------------------------------------------------------
  localparam int unsigned NUM_CLASSES = 7;
  localparam int unsigned CLS_AXI_WR = 0;
  localparam int unsigned CLS_AXI_RD = 1;
  localparam int unsigned CLS_MSG0 = 2;
  localparam int unsigned CLS_STREAM = 6;
  localparam logic [2:0] CLS_EMPTY = 3'd7;
  localparam int unsigned CRED_REQ_W = 8;
  localparam int unsigned CRED_RET_W = 4;
  localparam int unsigned POOL_UNIT = 16;
  localparam int unsigned POOL_CODE_W = 7;

  localparam int unsigned POOL_AXI_WR = 512;
  localparam int unsigned POOL_AXI_RD = 64;
  localparam int unsigned POOL_MSG = 128;
  localparam int unsigned POOL_STREAM = 512;

  typedef logic [CRED_CNT_W-1:0] cred_cnt_t;
  typedef cred_cnt_t [NUM_CLASSES-1:0] pool_vec_t;

  function automatic pool_vec_t default_pools();
    pool_vec_t p;
    p[CLS_AXI_WR] = CRED_CNT_W'(POOL_AXI_WR);
    p[CLS_AXI_RD] = CRED_CNT_W'(POOL_AXI_RD);
    for (int c = 0; c < 4; c++) p[CLS_MSG0+c] = CRED_CNT_W'(POOL_MSG);
    p[CLS_STREAM] = CRED_CNT_W'(POOL_STREAM);
    return p;
  endfunction

  // --------------------------------------------------------------------------
  // Sideband
  // --------------------------------------------------------------------------
  localparam int unsigned SB_MSG_W = 64;
  localparam int unsigned SB_FRAME_W = 96;
  localparam int unsigned SB_BIT_CYCLES = 4;
  localparam int unsigned SB_GAP_BITS = 8;
  localparam int unsigned SB_PAYLOAD_W = 56;
  localparam int unsigned SB_TAG_W = 4;

  typedef logic [SB_PAYLOAD_W-1:0] sb_payload_t;

  typedef enum logic [3:0] {
    SB_OP_NONE = 4'd0,
    SB_OP_TREQ = 4'd1,
    SB_OP_TRSP = 4'd2,
    SB_OP_RREQ = 4'd3,
    SB_OP_RRSP = 4'd4
  } sb_op_e;

  typedef struct packed {
    sb_payload_t         payload;
    logic [SB_TAG_W-1:0] tag;
    sb_op_e              opcode;
  } sb_msg_t;

  // Training payload: code in bits 3:0, the rest per code
  localparam logic [3:0] SB_TCODE_HELLO = 4'd0;

  // Register request and response payloads
  typedef struct packed {
    logic [3:0]  strb;
    logic [31:0] wdata;
    logic [15:0] addr;
    logic [2:0]  reserved;
    logic        write;
  } sb_rreq_t;

  typedef struct packed {
    logic [19:0] reserved;
    logic [31:0] rdata;
    logic [2:0]  reserved_lo;
    logic        error;
  } sb_rrsp_t;

  // --------------------------------------------------------------------------
  // Link training
  // --------------------------------------------------------------------------
  typedef enum logic [3:0] {
    LT_RESET     = 4'd0,
    LT_SB_HELLO  = 4'd1,
    LT_CLK_CHECK = 4'd2,
    LT_DLL_TRAIN = 4'd3,
    LT_ALIGN     = 4'd4,
    LT_REPAIR    = 4'd5,
    LT_PARAM     = 4'd6,
    LT_ACTIVE    = 4'd7,
    LT_RETRAIN   = 4'd8
  } ltsm_state_e;

  // Cause of the last retrain
  typedef enum logic [3:0] {
    RC_NONE           = 4'd0,
    RC_CRC_BURST      = 4'd1,
    RC_LOST_LOCK      = 4'd2,
    RC_EYE_EDGE       = 4'd3,
    RC_REPLAY_TIMEOUT = 4'd4,
    RC_NO_FRAMING     = 4'd5,
    RC_SOFTWARE       = 4'd6,
    RC_PARTNER        = 4'd7,
    RC_MOVE_FAIL      = 4'd8,
    RC_IDLE_EXIT      = 4'd9
  } retrain_cause_e;

  // --------------------------------------------------------------------------
  // Low-power idle
  // --------------------------------------------------------------------------
  localparam int unsigned PM_TIME_W = 16;
  localparam int unsigned PM_EXIT_W = 4;
  localparam int unsigned PM_ENTRY_DEFAULT = 256;
  localparam int unsigned PM_REFRESH_DEFAULT = 6144;
  localparam int unsigned PM_STAY_DEFAULT = 1536;
  localparam int unsigned PM_EXIT_DEFAULT = 5;
  localparam int unsigned PM_MIN_HOLD = 32;
  localparam int unsigned PM_MIN_QUIET = 16;
  localparam int unsigned PM_INVALID_ENTRY = 8;
  localparam int unsigned PM_FRAME_MARGIN = 64;
  localparam int unsigned PM_IDLE_FLITS = 2;
  // Budget count loaded at the first flit after an exit, less 16 per exit block
  localparam int unsigned PM_REFRESH_BUDGET = 7824;
  // Lowest refresh cap, which covers an entry at any age of the partner's eye edges
  localparam int unsigned PM_REFRESH_FLOOR = 3072;

  // PHY power timing, in cycles
  localparam int unsigned PHY_TX_WAKE = 8;
  localparam int unsigned PHY_RX_WAKE = 16;
  localparam int unsigned PHY_EI_DETECT = 8;

  // Exit blocks lost at the partner: the words sent before its samplers are
  // back, and then the comma of the next block, because the first aligned
  // word straddles an invalid one. The shortest exit keeps one whole block.
  localparam int unsigned PM_EXIT_LOST = (PHY_TX_WAKE + PHY_EI_DETECT + PHY_RX_WAKE + TBLOCK_WORDS) /
      TBLOCK_WORDS;
  localparam int unsigned PM_EXIT_MIN = PM_EXIT_LOST + 1;

  typedef logic [PM_TIME_W-1:0] pm_time_t;
  typedef logic [PM_EXIT_W-1:0] pm_exit_t;

  typedef enum logic [2:0] {
    PM_TX_ACTIVE = 3'd0,
    PM_TX_ENTRY  = 3'd1,
    PM_TX_IDLE   = 3'd2,
    PM_TX_EXIT   = 3'd3,
    PM_TX_STAY   = 3'd4
  } pm_tx_state_e;

  typedef enum logic [2:0] {
    PM_RX_ACTIVE = 3'd0,
    PM_RX_IDLE   = 3'd1,
    PM_RX_WAKE   = 3'd2,
    PM_RX_FRAME  = 3'd3
  } pm_rx_state_e;

  // Cause of the last transmit exit
  typedef enum logic [2:0] {
    PX_NONE     = 3'd0,
    PX_CHUNK    = 3'd1,
    PX_REPLAY   = 3'd2,
    PX_ACK_NAK  = 3'd3,
    PX_CREDIT   = 3'd4,
    PX_REFRESH  = 3'd5,
    PX_SOFTWARE = 3'd6,
    PX_HOLD     = 3'd7
  } pm_exit_cause_e;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;

  typedef struct packed {
    logic              pm_enable;
    pm_exit_t          pm_exit_blocks;
    pm_time_t          pm_entry_time;
    pm_time_t          pm_refresh;
    pm_time_t          pm_stay;
    logic              pm_sw_exit;
    logic              sel_enable;
    logic              train_enable;
    logic              sw_retrain;
    logic [3:0]        retrain_limit;
    logic [3:0]        crc_burst_count;
    logic [7:0]        crc_burst_window;
    logic [11:0]       replay_timeout;
    logic [9:0]        nak_timeout;
    logic [15:0]       sb_timeout;
    logic [3:0]        sb_retry_limit;
    logic [CODE_W-1:0] eye_min_width;
    logic [2:0][3:0]   wrr_weight;
    logic              fec_request;
    logic [3:0]        mismatch_limit;
  } csr_cfg_t;

  // Lane FEC counts of one receive cycle, each from 0 to 2
  typedef struct packed {
    logic [1:0]                    corrected;
    logic [1:0]                    uncorrectable;
    logic [NUM_PHY_LANES-1:0][1:0] lane;
  } fec_cnt_t;

  typedef struct packed {
    logic link_up;
    logic link_down;
    logic retrain;
    logic train_fail;
    logic crc_err;
    logic proto_err;
    logic marker_miss;
    logic nak_sent;
    logic nak_rcvd;
    logic replay;
    logic replay_timeout;
    logic sb_crc_err;
    logic sb_retry;
    logic sb_give_up;
    logic axi_discard;
    logic [3:0] msg_tx_discard;
    logic [3:0] msg_rx_discard;
    logic stream_tx_discard;
    logic stream_rx_discard;
    logic lane_fail;
    logic sel_nak_sent;
    logic sel_nak_rcvd;
    logic retransmit;
    logic fallback;
    logic pm_entry;
    logic pm_exit;
    logic pm_refresh;
    logic pm_false_wake;
    logic pm_exit_fail;
    logic pm_tx_idle;
  } csr_evt_t;

endpackage
