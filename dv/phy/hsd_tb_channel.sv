// ============================================================================
// hsd_tb_channel.sv : lane, eye and sideband channel between two dies
// ============================================================================

module hsd_tb_channel
  import hsd_pkg::*;
(
    input logic i_clk,

    // Die A
    input  phy_words_t i_a_tx_word,
    output phy_words_t o_a_rx_word,
    output phy_mask_t  o_a_rx_valid,
    input  phy_codes_t i_a_data_code,
    input  phy_codes_t i_a_mon_code,
    output phy_words_t o_a_mon_word,
    output phy_mask_t  o_a_clk_good,
    input  phy_mask_t  i_a_tx_elec_idle,
    input  phy_mask_t  i_a_rx_low_power,
    output phy_mask_t  o_a_rx_elec_idle,
    input  logic       i_a_sb_clk,
    input  logic       i_a_sb_data,
    output logic       o_a_sb_clk,
    output logic       o_a_sb_data,

    // Die B
    input  phy_words_t i_b_tx_word,
    output phy_words_t o_b_rx_word,
    output phy_mask_t  o_b_rx_valid,
    input  phy_codes_t i_b_data_code,
    input  phy_codes_t i_b_mon_code,
    output phy_words_t o_b_mon_word,
    output phy_mask_t  o_b_clk_good,
    input  phy_mask_t  i_b_tx_elec_idle,
    input  phy_mask_t  i_b_rx_low_power,
    output phy_mask_t  o_b_rx_elec_idle,
    input  logic       i_b_sb_clk,
    input  logic       i_b_sb_data,
    output logic       o_b_sb_clk,
    output logic       o_b_sb_data
);

  import "DPI-C" function int unsigned hsd_zlib_crc32(
    input bit [2047:0] data,
    input int          nbytes
  );

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam int DIR_AB = 0;
  localparam int DIR_BA = 1;
  localparam int NUM_DIRS = 2;
  localparam int LANES = NUM_PHY_LANES;

  // Wire history per lane, newest word in the top bits
  localparam int HIST_WORDS = 16;
  localparam int HIST_BITS = HIST_WORDS * WORD_W;
  localparam int HIST_TOP = HIST_BITS - WORD_W;

  // Fixed wire delay ahead of the lane skew, in UI
  localparam int BASE_UI = 32;
  localparam int MAX_SKEW_UI = 400;
  localparam int DEFAULT_SKEW_UI = 200;

  // Code pipeline: a code captured at an edge is used up to CODE_PIPE_MAX
  // edges later, so a new code shows in the word presented in the fourth cycle
  // after the code output changes, the latest that the PHY contract allows.
  localparam int CODE_PIPE_MAX = CODE_LATENCY - 1;

  localparam int SB_LINE_MAX = 16;
  localparam int SB_IDLE_CYCLES = SB_GAP_BITS * SB_BIT_CYCLES;

  localparam int FLIT_BYTES = 256;
  localparam int FLIT_BITS = FLIT_BYTES * 8;
  localparam int CRC0_BYTES = 128;
  localparam int CRC1_BYTES = 120;
  localparam int PAYLOAD_BYTES = 240;
  localparam int SEQ_MOD = 256;

  typedef enum int {
    LANE_OK     = 0,
    LANE_DEAD   = 1,
    LANE_STUCK0 = 2,
    LANE_STUCK1 = 3,
    LANE_NOISE  = 4
  } lane_mode_e;

  typedef enum int {
    MON_HUNT = 0,
    MON_FLIT = 1,
    MON_IDLE = 2,
    MON_EXIT = 3
  } mon_state_e;

  // An exit whose first comma is this many cycles late is taken as no exit
  localparam int EXIT_SEEK_CYCLES = PHY_TX_WAKE;
  localparam int EXIT_COUNT_LSB = 0;
  localparam int EXIT_LANE_LSB = 8;
  localparam int EXIT_TAG_LSB = 13;

  // A partner flit with hold that ended on the wire this close before an
  // IDLE flit may have reached the receiver after the entry decision
  localparam int HOLD_PIPE_CYCLES = 64;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  logic       [HIST_BITS-1:0] hist           [NUM_DIRS] [      LANES];
  code_t                      data_code_q    [NUM_DIRS] [      LANES] [CODE_PIPE_MAX+1];
  code_t                      mon_code_q     [NUM_DIRS] [      LANES] [CODE_PIPE_MAX+1];
  longint                     err_gap        [NUM_DIRS];
  phy_words_t                 rx_word_r      [NUM_DIRS];
  phy_words_t                 mon_word_r     [NUM_DIRS];
  phy_mask_t                  rx_valid_r     [NUM_DIRS];
  phy_mask_t                  clk_good_r     [NUM_DIRS];

  // Lane power: bits carried by a driven wire, the wake times of the driver
  // and the samplers, and electrical idle detection at the receiver
  logic       [HIST_BITS-1:0] hist_on        [NUM_DIRS] [      LANES];
  int                         tx_wake_left   [NUM_DIRS] [      LANES];
  int                         rx_wake_left   [NUM_DIRS] [      LANES];
  bit                         ei_arrival     [NUM_DIRS] [      LANES];
  int                         ei_left        [NUM_DIRS] [      LANES];
  bit                         ei_state       [NUM_DIRS] [      LANES];
  phy_mask_t                  rx_ei_r        [NUM_DIRS];
  word_t                      noise_state    [NUM_DIRS];

  logic       [          1:0] sb_line        [NUM_DIRS] [SB_LINE_MAX];
  logic                       sb_prev_clk    [NUM_DIRS];
  int                         sb_idle        [NUM_DIRS];
  int                         sb_rise_count  [NUM_DIRS];
  int                         sb_target_rise [NUM_DIRS];
  int                         sb_corrupt_left[NUM_DIRS];
  logic                       sb_flip_hold   [NUM_DIRS];
  logic                       sb_drop_hold   [NUM_DIRS];
  bit                         sb_frame_hit   [NUM_DIRS];
  logic       [          1:0] sb_out_r       [NUM_DIRS];

  typedef struct {
    bit                 enabled;
    mon_state_e         state;
    int                 width;
    int                 phys[NUM_DATA_LANES];
    bit                 fec;
    int                 parity;
    string              parity_msg;
    word_t              scram[NUM_DATA_LANES];
    int                 cycle_in_beat;
    int                 beat;
    int                 flits_since_marker;
    bit [FLIT_BITS-1:0] flit;
    bit                 flit_hit;
    bit                 flit_break;
    bit                 pending_bad;
    string              pending_msg;
    bit                 x_reported;
    int                 cycles_locked;
    int                 prbs_bad_lane;
    bit                 prbs_reported;

    // Sequence and ack state of this transmitter
    bit          seq_known;
    int          next_new;
    int          last_data;
    int          acked;
    int          rx_expected;
    bit          ack_known;
    int          last_ack;
    int          prior_ack;
    bit          cred_known[NUM_CLASSES];
    int          cred_count[NUM_CLASSES];
    int unsigned content[SEQ_MOD];
    bit          stored[SEQ_MOD];

    // Selective replay: flits named by a selective NAK, flits that reached
    // the receiver intact, and the last selective retransmission
    bit sel;
    bit sel_named[SEQ_MOD];
    bit intact[SEQ_MOD];
    bit retx_valid;
    int retx_seq;
    bit new_known;

    // Low-power idle: the run of IDLE flits, the header and credit field of
    // its first flit, and the position in the exit blocks
    int          idle_run;
    flit_hdr_t   idle_hdr;
    cred_field_t idle_cred;
    bit          idle_partial;
    bit          idle_pad;
    bit          exit_found;
    int          exit_seek;
    int          exit_cycle;
    int          exit_count;
    longint      flit_start;

    // Ack of this transmitter's flits before the flit under way started, and
    // the hold bit of the partner's clean flits: the last one that ended at
    // least HOLD_PIPE_CYCLES ago and the ones since
    int     start_acked;
    bit     hold_settled;
    longint hold_cycle[$];
    bit     hold_value[$];
  } mon_t;

  mon_t                            mon             [NUM_DIRS];
  int                              acked_before    [NUM_DIRS];
  phy_mask_t                       tx_on           [NUM_DIRS];
  word_t                           mon_prev_word   [NUM_DIRS] [LANES];
  bit              [FLIT_BITS-1:0] mon_last_flit   [NUM_DIRS];
  bit                              mon_last_hit    [NUM_DIRS];
  bit                              mon_fatal;
  int unsigned                     mon_error_count;
  lane_map_t                       forced_map      [NUM_DIRS];
  int                              forced_width    [NUM_DIRS];

  // Counters per direction
  longint unsigned                 mon_flits       [NUM_DIRS];
  longint unsigned                 mon_data_flits  [NUM_DIRS];
  longint unsigned                 mon_null_flits  [NUM_DIRS];
  longint unsigned                 mon_corrupted   [NUM_DIRS];
  longint unsigned                 mon_crc_errors  [NUM_DIRS];
  longint unsigned                 mon_markers     [NUM_DIRS];
  longint unsigned                 mon_streams     [NUM_DIRS];
  longint unsigned                 mon_stream_ends [NUM_DIRS];
  longint unsigned                 mon_replays     [NUM_DIRS];
  longint unsigned                 mon_naks        [NUM_DIRS];
  longint unsigned                 mon_sel_naks    [NUM_DIRS];
  longint unsigned                 mon_sel_clean   [NUM_DIRS];
  longint unsigned                 mon_retransmits [NUM_DIRS];
  longint unsigned                 mon_errors_dir  [NUM_DIRS];

  // Idle per direction, with the cycle of the last event of each kind
  longint unsigned                 mon_idle_flits  [NUM_DIRS];
  longint unsigned                 mon_entries     [NUM_DIRS];
  longint unsigned                 mon_idles       [NUM_DIRS];
  longint unsigned                 mon_idle_cycles [NUM_DIRS];
  longint unsigned                 mon_exits       [NUM_DIRS];
  longint unsigned                 mon_exits_done  [NUM_DIRS];
  longint unsigned                 mon_exit_breaks [NUM_DIRS];
  longint unsigned                 mon_idle_ends   [NUM_DIRS];
  longint unsigned                 mon_hold_flits  [NUM_DIRS];
  longint                          mon_entry_start [NUM_DIRS];
  flit_hdr_t                       mon_entry_hdr   [NUM_DIRS];
  longint                          mon_idle_start  [NUM_DIRS];
  longint                          mon_exit_start  [NUM_DIRS];
  longint                          mon_exit_marker [NUM_DIRS];
  int                              mon_exit_blocks [NUM_DIRS];
  longint                          mon_break_cycle [NUM_DIRS];
  string                           mon_break_msg   [NUM_DIRS];
  longint                          mon_flit_start  [NUM_DIRS];

  // --------------------------------------------------------------------------
  // Control
  // --------------------------------------------------------------------------
  // Directions: DIR_AB (0) is die A's transmitter to die B's receivers,
  // DIR_BA (1) the reverse. Configure after `configured` is set.
  //
  //   set_skew(dir, lane, ui)                 lane delay in UI, 0 to 400
  //   set_eye(dir, lane, centre, width)       eye centre 0..63, width in codes
  //   set_eye_fine(dir, lane, centre, width)  same with a fractional centre
  //   set_copy_width(dir, lane, code, width)  own width for the copy that
  //                                           code samples, width -1 to undo
  //   set_mon_offset(dir, lane, codes)        monitor sampler offset
  //   set_code_delay(dir, lane, edges)        code pipeline, 0 to 3 edges
  //   set_lane_mode(dir, lane, mode)          0 good, 1 dead, 2 stuck at 0,
  //                                           3 stuck at 1, 4 noise
  //   set_lane_dead(dir, lane)                clock good and valid low
  //   set_drift(dir, lane, period, step)      eye moves step codes per period,
  //                                           evenly in every cycle
  //   set_drift_all(dir, period)              random step of +1 or -1 per lane
  //   set_drift_turns(dir, lane, cycles)      drift reverses at each cycle of
  //                                           the list, at the same rate
  //   add_drift_turn(dir, lane, cycle)        one more such cycle
  //   set_ber(dir, rate)                      bit error rate on the wire
  //   set_flit_error_rate(dir, rate)          rate per 2,048-bit flit
  //   set_error_seed(dir, seed)               own random stream for the wire
  //                                           errors, apart from the thread's
  //   set_sb_delay(cycles)                    sideband wire delay, 3 to 15
  //   set_sb_error(dir, flip_rate, drop_rate) per clock pulse
  //   corrupt_sideband(dir, frames)           one bit flip in each next frame
  //   corrupt_markers(dir, count)             one bit flip in each next marker
  //   aim_flit(dir, kind, seq)                one bit flip in the header of the
  //                                           next flit of that kind, seq -1
  //                                           for any number (AIM_* below)
  //   aim_cancel(dir)                         drop the aims not yet hit
  //   corrupt_exit(dir, block, word)          one bit flip in that word of
  //                                           that block of the next exit,
  //                                           word -1 for its marker
  //
  //   inside_eye(dir, lane, code)             code samples the eye
  //   in_eye(dir, lane)                       data sampler inside the eye
  //   eye_residual(dir, lane)                 data code minus nearest centre,
  //                                           rounded to a whole code
  //   eye_centre(dir, lane)                   centre nearest the data code,
  //                                           rounded to a whole code
  //   centre_offset(dir, lane, code)          code minus the centre of the
  //                                           copy that it samples, in codes
  //   applied_code(dir, lane)                 data code in effect after
  //                                           CODE_LATENCY
  //   copy_width(dir, lane, code)             width of the copy at code
  //   mon_residual(dir, lane)                 same for the monitor sampler
  //   lane_delay_ui(dir, lane)                UI from transmitter to sampler
  //
  //   start_flit_monitor(dir) / stop_flit_monitor(dir)
  //   set_monitor_lane_map(dir, map, width)   lanes from the registers, or
  //                                           width 0 to match markers
  //   monitor_clear(dir)                      forget sequence, ack and credit
  //                                           state; call at the first
  //                                           link-up after a link-down
  //   set_monitor_fatal(on)                   monitor errors call $error
  //   set_monitor_sel(dir, on)                selective replay in effect (the
  //                                           default) or go-back-N
  //   monitor_errors()                        errors found by the monitor
  //   report()                                prints the counters
  //
  //   error_log_start(dir) / error_log_stop(dir)
  //                                           record the wire errors of dir
  //   error_log_clear(dir)                    forget the records of dir
  //   error_log(dir, cycles, lanes, bits)     records since the last clear
  //   fec_predict(dir, corrected, uncorrectable, lanes)
  //                                           FEC counters that the receiver
  //                                           of dir must show for them
  //   fec_encode(words, half)                 parity lane word of a cycle
  //   fec_aim(dir, lane_a, mask_a, lane_b, mask_b)
  //                                           flip these bits of one or two
  //                                           lane words (logical, -1 the
  //                                           parity lane, lane_b -2 for
  //                                           none) in beat 1 of the next
  //                                           coded flit; fec_aim_hits counts
  //
  // The error log holds one record per flipped bit on a lane that was
  // driven and in use by the channel: transmit cycle (the channel's cycle
  // count), physical lane and bit of the 32-bit word. The monitor keeps,
  // for every cycle with a record, whether that cycle was coded and the map
  // in effect. With FEC the monitor locks on 17 or 9 marker lanes, and it
  // checks every parity lane word against its own encoder: check bytes in
  // the coded cycles, the marker and the pad word elsewhere.
  // mon_parity_words counts the words checked.
  //
  // mon_last_flit[dir] holds the last CRC-good flit, descrambled, from the
  // cycle mon_flits[dir] counts it until the next one, and mon_last_hit[dir]
  // tells whether the wire flipped a bit of it.
  //
  // Counters per direction: mon_flits, mon_data_flits, mon_null_flits,
  // mon_corrupted (flits with a bit flipped on the wire), mon_crc_errors,
  // mon_markers, mon_streams, mon_stream_ends, mon_replays (replays and
  // selective retransmissions), mon_naks, mon_sel_naks (NAK and SEL),
  // mon_sel_clean (of these, not hit on the wire), mon_retransmits,
  // aim_hits, with the last hit in aim_hit_hdr and aim_hit_flit (mon_flits
  // before the hit flit),
  // bit_errors, markers_hit, drift_moves, drift_turns_done, sb_frames,
  // sb_flips, sb_drops and sb_corrupted (frames with at least one flip or
  // drop).
  //
  // Lane power follows the PHY contract. A lane carries no word while its
  // driver is off or waking, nor while it is dead, and the receiver then
  // sees noise with i_phy_rx_valid low. Idle counters per direction:
  // mon_idle_flits, mon_entries (runs of IDLE flits, first word in
  // mon_entry_start), mon_idles (electrical idle periods, from
  // mon_idle_start), mon_exits (exits whose first block was good, from
  // mon_exit_start), mon_exits_done (marker in mon_exit_marker after
  // mon_exit_blocks blocks), mon_exit_breaks (exits cut short) and
  // mon_idle_ends (idle periods that ended in no exit), with
  // mon_break_cycle and mon_break_msg for the last two, exit_hits, and
  // mon_flit_start, the first word of the last flit. mon_hold_flits counts
  // the flits with the hold bit.
  //
  // An IDLE flit must carry hold clear, must find every data flit of its
  // sender covered by an ack in a clean partner flit that ended before it
  // started, and must not follow a clean partner flit with hold, unless that
  // flit ended within HOLD_PIPE_CYCLES of the IDLE flit or a later clean
  // partner flit cleared the bit before that.
  bit                              configured;

  int                              skew_ui         [NUM_DIRS] [LANES];
  int                              eye_pos         [NUM_DIRS] [LANES];
  real                             eye_frac        [NUM_DIRS] [LANES];
  int                              eye_width       [NUM_DIRS] [LANES];
  int                              narrow_back     [NUM_DIRS] [LANES];
  int                              narrow_width    [NUM_DIRS] [LANES];
  int                              mon_offset      [NUM_DIRS] [LANES];
  int                              code_delay      [NUM_DIRS] [LANES];
  lane_mode_e                      lane_mode       [NUM_DIRS] [LANES];
  int                              drift_period    [NUM_DIRS] [LANES];
  int                              drift_step      [NUM_DIRS] [LANES];
  longint                          drift_turns     [NUM_DIRS] [LANES] [$];
  real                             ber             [NUM_DIRS];
  bit                              err_seeded      [NUM_DIRS];
  longint unsigned                 err_state       [NUM_DIRS];
  real                             sb_flip_rate    [NUM_DIRS];
  real                             sb_drop_rate    [NUM_DIRS];
  int                              sb_delay;

  // Counters
  longint unsigned                 cycle;
  longint unsigned                 bit_errors      [NUM_DIRS];
  longint unsigned                 drift_moves     [NUM_DIRS];
  longint unsigned                 drift_turns_done[NUM_DIRS];
  int unsigned                     sb_frames       [NUM_DIRS];
  int unsigned                     sb_flips        [NUM_DIRS];
  int unsigned                     sb_drops        [NUM_DIRS];
  int unsigned                     sb_corrupted    [NUM_DIRS];
  int                              marker_hits_left[NUM_DIRS];
  int unsigned                     markers_hit     [NUM_DIRS];

  function automatic void set_skew(int dir, int lane, int ui);
    int old_ui;
    if (ui < 0 || ui > MAX_SKEW_UI) $fatal(1, "channel: skew %0d UI out of range", ui);
    old_ui             = skew_ui[dir][lane];
    skew_ui[dir][lane] = ui;
    eye_pos[dir][lane] += (ui - old_ui) * CODES_PER_UI;
  endfunction

  // Eye centre is given modulo one UI; the skew stays as set.
  function automatic void set_eye(int dir, int lane, int centre, int width);
    eye_pos[dir][lane]   = (BASE_UI + skew_ui[dir][lane]) * CODES_PER_UI + (centre % CODES_PER_UI);
    eye_frac[dir][lane]  = 0.0;
    eye_width[dir][lane] = width;
  endfunction

  function automatic void set_eye_fine(int dir, int lane, real centre, int width);
    real whole;
    int  code;
    whole = $floor(centre);
    code  = int'(whole);
    while (code < 0) code += int'(CODES_PER_UI);
    set_eye(dir, lane, code, width);
    eye_frac[dir][lane] = centre - whole;
  endfunction

  // The copy is named by the wire bit that it samples, so it keeps its own
  // width while the eye drifts.
  function automatic void set_copy_width(int dir, int lane, int code, int width);
    narrow_back[dir][lane]  = (width < 0) ? -1 : bit_back(dir, lane, code);
    narrow_width[dir][lane] = width;
  endfunction

  function automatic void set_mon_offset(int dir, int lane, int codes);
    mon_offset[dir][lane] = codes;
  endfunction

  function automatic void set_code_delay(int dir, int lane, int edges);
    if (edges < 0 || edges > CODE_PIPE_MAX) $fatal(1, "channel: code delay %0d", edges);
    code_delay[dir][lane] = edges;
  endfunction

  function automatic void set_lane_mode(int dir, int lane, int mode);
    lane_mode[dir][lane] = lane_mode_e'(mode);
  endfunction

  function automatic void set_lane_dead(int dir, int lane);
    lane_mode[dir][lane] = LANE_DEAD;
  endfunction

  function automatic void set_drift(int dir, int lane, int period, int step);
    drift_period[dir][lane] = period;
    drift_step[dir][lane]   = step;
  endfunction

  function automatic void set_drift_all(int dir, int period);
    for (int l = 0; l < LANES; l++) begin
      set_drift(dir, l, period, ($urandom_range(1) != 0) ? 1 : -1);
    end
  endfunction

  // The eye moves in the new direction from the step of the turn's cycle on.
  // A cycle already past is taken in the next step.
  function automatic void set_drift_turns(int dir, int lane, longint cycles[$]);
    drift_turns[dir][lane] = cycles;
    drift_turns[dir][lane].sort();
  endfunction

  function automatic void add_drift_turn(int dir, int lane, longint turn_cycle);
    drift_turns[dir][lane].push_back(turn_cycle);
    drift_turns[dir][lane].sort();
  endfunction

  function automatic void set_ber(int dir, real rate);
    ber[dir]     = rate;
    err_gap[dir] = draw_gap(dir, rate);
  endfunction

  function automatic void set_flit_error_rate(int dir, real rate);
    set_ber(dir, 1.0 - $exp($ln(1.0 - rate) / real'(FLIT_BITS)));
  endfunction

  function automatic void set_error_seed(int dir, longint unsigned seed);
    err_seeded[dir] = 1'b1;
    err_state[dir]  = seed;
  endfunction

  function automatic void set_sb_delay(int cycles);
    if (cycles < 3 || cycles >= SB_LINE_MAX) $fatal(1, "channel: sideband delay %0d", cycles);
    sb_delay = cycles;
  endfunction

  function automatic void set_sb_error(int dir, real flip_rate, real drop_rate);
    sb_flip_rate[dir] = flip_rate;
    sb_drop_rate[dir] = drop_rate;
  endfunction

  function automatic void corrupt_sideband(int dir, int frames);
    sb_corrupt_left[dir] = frames;
  endfunction

  function automatic void corrupt_markers(int dir, int count);
    marker_hits_left[dir] = count;
  endfunction

  // One flipped bit on a random active lane of the marker due in this cycle
  function automatic phy_words_t marker_errors(int dir, phy_words_t tx);
    phy_words_t flips;
    int         lane;
    flips = '0;
    if (marker_hits_left[dir] == 0 || mon[dir].state != MON_FLIT || mon[dir].beat != 0 ||
        mon[dir].cycle_in_beat != 0 || mon[dir].flits_since_marker != MARKER_INTERVAL ||
        !is_marker_cycle(
            dir, tx
        )) begin
      return flips;
    end
    lane                                  = mon[dir].phys[$urandom_range(mon[dir].width-1)];
    flips[lane][$urandom_range(WORD_W-1)] = 1'b1;
    marker_hits_left[dir]--;
    markers_hit[dir]++;
    return flips;
  endfunction

  // --------------------------------------------------------------------------
  // Aimed flit errors
  // --------------------------------------------------------------------------
  // The header word is decoded from the lanes in the cycle that carries it
  // (beat 3, or its second cycle at half width), before the bit is flipped.
  typedef enum int {
    AIM_NEW     = 0,
    AIM_DATA    = 1,
    AIM_NULL    = 2,
    AIM_RETX    = 3,
    AIM_SEL_NAK = 4,
    AIM_IDLE    = 5
  } aim_kind_e;

  typedef struct {
    aim_kind_e kind;
    int        seq;
  } aim_t;

  localparam int HDR_LANE_FULL = (PAYLOAD_BYTES - (BEATS_PER_FLIT - 1) * BEAT_BYTES) / 4;
  localparam int HDR_LANE_HALF = HDR_LANE_FULL - NUM_HALF_LANES;

  aim_t            aim_q       [NUM_DIRS] [$];
  longint unsigned aim_hits    [NUM_DIRS];
  longint unsigned aim_hit_flit[NUM_DIRS];
  flit_hdr_t       aim_hit_hdr [NUM_DIRS];

  function automatic void aim_flit(int dir, int kind, int seq);
    aim_t aim;
    aim.kind = aim_kind_e'(kind);
    aim.seq  = seq;
    aim_q[dir].push_back(aim);
  endfunction

  function automatic void aim_cancel(int dir);
    aim_q[dir].delete();
  endfunction

  function automatic bit aim_matches(int dir, aim_t aim, flit_hdr_t hdr);
    int seq;
    seq = int'(hdr.seq);
    if (aim.seq >= 0 && (!hdr.is_data || seq != aim.seq)) return 1'b0;
    case (aim.kind)
      AIM_NEW:  return hdr.is_data && (!mon[dir].seq_known || seq == mon[dir].next_new);
      AIM_DATA: return hdr.is_data;
      AIM_NULL: return !hdr.is_data && !hdr.idle;
      AIM_IDLE: return hdr.idle;
      AIM_RETX: begin
        return hdr.is_data && mon[dir].sel && mon[dir].seq_known && seq != mon[dir].next_new &&
            mon[dir].sel_named[seq];
      end
      default:  return hdr.nak && hdr.sel;
    endcase
  endfunction

  function automatic phy_words_t aim_errors(int dir, phy_words_t tx);
    phy_words_t flips;
    flit_hdr_t  hdr;
    int         lane;
    bit         half;
    flips = '0;
    half  = (mon[dir].width == NUM_HALF_LANES);
    if (aim_q[dir].size() == 0 || !mon[dir].enabled || mon[dir].state != MON_FLIT ||
        mon[dir].beat != BEATS_PER_FLIT - 1 || mon[dir].cycle_in_beat != (half ? 1 : 0) ||
        mon[dir].flit_break || is_pattern_break(
            dir, tx
        )) begin
      return flips;
    end
    lane = half ? HDR_LANE_HALF : HDR_LANE_FULL;
    hdr  = flit_hdr_t'(tx[mon[dir].phys[lane]] ^ lfsr_step(mon[dir].scram[lane]));
    for (int i = 0; i < aim_q[dir].size(); i++) begin
      if (aim_matches(dir, aim_q[dir][i], hdr)) begin
        flips[mon[dir].phys[lane]][$urandom_range(WORD_W-1)] = 1'b1;
        aim_q[dir].delete(i);
        aim_hits[dir]++;
        aim_hit_flit[dir] = mon_flits[dir];
        aim_hit_hdr[dir]  = hdr;
        break;
      end
    end
    return flips;
  endfunction

  // --------------------------------------------------------------------------
  // Aimed exit errors
  // --------------------------------------------------------------------------
  // The block is counted from the first of the exit, and the bit is flipped
  // on one lane of the transmit map.
  bit              exit_aim_armed[NUM_DIRS];
  int              exit_aim_block[NUM_DIRS];
  int              exit_aim_word [NUM_DIRS];
  longint unsigned exit_hits     [NUM_DIRS];
  longint          exit_hit_cycle[NUM_DIRS];

  function automatic void corrupt_exit(int dir, int block, int word);
    exit_aim_armed[dir] = 1'b1;
    exit_aim_block[dir] = block;
    exit_aim_word[dir]  = word;
  endfunction

  // Cycle of the exit that the words of this cycle take, or -1
  function automatic int exit_position(int dir, phy_words_t tx, phy_mask_t idle_mask);
    if (!mon[dir].enabled || idle_mask != '0) return -1;
    if (mon[dir].state == MON_EXIT && mon[dir].exit_found) return mon[dir].exit_cycle;
    if ((mon[dir].state == MON_IDLE || mon[dir].state == MON_EXIT) && all_commas(tx)) return 0;
    return -1;
  endfunction

  function automatic phy_words_t exit_errors(int dir, phy_words_t tx, phy_mask_t idle_mask);
    phy_words_t flips;
    int         position;
    int         target;
    int         lane;
    flips    = '0;
    position = exit_position(dir, tx, idle_mask);
    if (!exit_aim_armed[dir] || position < 0 || mon[dir].width == 0) return flips;
    if (exit_aim_word[dir] < 0) begin
      if (!mon[dir].exit_found) return flips;
      target = int'(TBLOCK_WORDS) * mon[dir].exit_count;
    end else begin
      target = int'(TBLOCK_WORDS) * exit_aim_block[dir] + exit_aim_word[dir];
    end
    if (position != target) return flips;
    lane                                  = mon[dir].phys[$urandom_range(mon[dir].width-1)];
    flips[lane][$urandom_range(WORD_W-1)] = 1'b1;
    exit_aim_armed[dir]                   = 1'b0;
    exit_hits[dir]++;
    exit_hit_cycle[dir] = longint'(cycle);
    return flips;
  endfunction

  // --------------------------------------------------------------------------
  // Eye geometry
  // --------------------------------------------------------------------------
  // The eye centre lies eye_pos + eye_frac codes ahead of the lane's bit zero,
  // with eye_frac in [0, 1). A sampler at code k takes the bit
  // q = round((eye_pos - k) / 64) UI back in the wire history, and
  // r = k + 64 q - (eye_pos + eye_frac) is its offset from that bit's eye
  // centre. The fraction never changes q, because eye_pos - k is whole.
  function automatic int bit_back(int dir, int lane, int code);
    return (eye_pos[dir][lane] - code + CODES_PER_UI / 2) / CODES_PER_UI;
  endfunction

  function automatic real centre_offset(int dir, int lane, int code);
    int whole;
    whole = code + CODES_PER_UI * bit_back(dir, lane, code) - eye_pos[dir][lane];
    return real'(whole) - eye_frac[dir][lane];
  endfunction

  function automatic int residual_at(int dir, int lane, int code);
    return int'(centre_offset(dir, lane, code));
  endfunction

  function automatic int copy_width(int dir, int lane, int code);
    if (bit_back(dir, lane, code) == narrow_back[dir][lane]) return narrow_width[dir][lane];
    return eye_width[dir][lane];
  endfunction

  function automatic bit inside_eye(int dir, int lane, int code);
    real r;
    r = centre_offset(dir, lane, code);
    if (r < 0.0) r = -r;
    return (2.0 * r <= real'(copy_width(dir, lane, code) - 2));
  endfunction

  // Receiving die's data code for a direction
  function automatic int data_code_of(int dir, int lane);
    return (dir == DIR_AB) ? int'(i_b_data_code[lane]) : int'(i_a_data_code[lane]);
  endfunction

  function automatic int applied_code(int dir, int lane);
    return int'(data_code_q[dir][lane][CODE_PIPE_MAX]);
  endfunction

  function automatic int mon_code_of(int dir, int lane);
    return (dir == DIR_AB) ? int'(i_b_mon_code[lane]) : int'(i_a_mon_code[lane]);
  endfunction

  function automatic int eye_residual(int dir, int lane);
    return residual_at(dir, lane, data_code_of(dir, lane));
  endfunction

  function automatic int eye_centre(int dir, int lane);
    return data_code_of(dir, lane) - eye_residual(dir, lane);
  endfunction

  function automatic int mon_residual(int dir, int lane);
    return residual_at(dir, lane, mon_code_of(dir, lane) + mon_offset[dir][lane]);
  endfunction

  function automatic bit in_eye(int dir, int lane);
    return inside_eye(dir, lane, data_code_of(dir, lane));
  endfunction

  // UI from the transmitter to the data sampler at its current code
  function automatic int lane_delay_ui(int dir, int lane);
    return bit_back(dir, lane, data_code_of(dir, lane));
  endfunction

  // --------------------------------------------------------------------------
  // Default channel from the seed
  // --------------------------------------------------------------------------
  initial begin
    cycle    = 0;
    sb_delay = 4;
    for (int d = 0; d < NUM_DIRS; d++) begin
      ber[d]              = 0.0;
      err_gap[d]          = 0;
      err_seeded[d]       = 1'b0;
      err_state[d]        = 0;
      sb_flip_rate[d]     = 0.0;
      sb_drop_rate[d]     = 0.0;
      sb_corrupt_left[d]  = 0;
      bit_errors[d]       = 0;
      drift_moves[d]      = 0;
      drift_turns_done[d] = 0;
      sb_frames[d]        = 0;
      sb_flips[d]         = 0;
      sb_drops[d]         = 0;
      sb_corrupted[d]     = 0;
      marker_hits_left[d] = 0;
      markers_hit[d]      = 0;
      exit_aim_armed[d]   = 1'b0;
      exit_hits[d]        = 0;
      exit_hit_cycle[d]   = -1;
      noise_state[d]      = 32'h9E37_79B9 ^ 32'(d);
      rx_ei_r[d]          = '0;
      tx_on[d]            = '1;

      for (int l = 0; l < LANES; l++) begin
        skew_ui[d][l] = $urandom_range(DEFAULT_SKEW_UI);
        eye_pos[d][l] = (BASE_UI + skew_ui[d][l]) * CODES_PER_UI + $urandom_range(CODES_PER_UI - 1);
        eye_frac[d][l] = 0.0;
        eye_width[d][l] = $urandom_range(48, 24);
        narrow_back[d][l] = -1;
        narrow_width[d][l] = -1;
        mon_offset[d][l] = $urandom_range(8) - 4;
        code_delay[d][l] = $urandom_range(CODE_PIPE_MAX);
        lane_mode[d][l] = LANE_OK;
        drift_period[d][l] = 0;
        drift_step[d][l] = 0;
        drift_turns[d][l].delete();
        hist[d][l] = '0;
        hist_on[d][l] = '1;
        tx_wake_left[d][l] = 0;
        rx_wake_left[d][l] = 0;
        ei_arrival[d][l] = 1'b0;
        ei_left[d][l] = 0;
        ei_state[d][l] = 1'b0;
        for (int p = 0; p <= CODE_PIPE_MAX; p++) begin
          data_code_q[d][l][p] = '0;
          mon_code_q[d][l][p]  = '0;
        end
      end
      for (int p = 0; p < SB_LINE_MAX; p++) sb_line[d][p] = 2'b00;
      sb_prev_clk[d]    = 1'b0;
      sb_idle[d]        = SB_IDLE_CYCLES;
      sb_rise_count[d]  = 0;
      sb_target_rise[d] = -1;
      sb_flip_hold[d]   = 1'b0;
      sb_drop_hold[d]   = 1'b0;
      mon_init(d);
    end
    mon_fatal       = 1'b1;
    mon_error_count = 0;
    configured      = 1'b1;
  end

  // --------------------------------------------------------------------------
  // Lanes
  // --------------------------------------------------------------------------

  // 32 random bits for the wire errors of a direction (splitmix64 once seeded)
  function automatic int unsigned error_bits(int dir);
    longint unsigned z;
    if (!err_seeded[dir]) return $urandom;
    err_state[dir] += 64'h9E37_79B9_7F4A_7C15;
    z = err_state[dir];
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    z = z ^ (z >> 31);
    return z[63:32];
  endfunction

  // Bits to the next error, geometric with the given rate
  function automatic longint draw_gap(int dir, real rate);
    real u;
    if (rate <= 0.0) return 64'h7fff_ffff_ffff_ffff;
    u = (real'(error_bits(dir)) + 1.0) / 4294967297.0;
    return longint'($floor(-$ln(u) / rate));
  endfunction

  function automatic phy_words_t draw_errors(int dir);
    phy_words_t flips;
    flips = '0;
    if (ber[dir] <= 0.0) return flips;
    while (err_gap[dir] < LANES * WORD_W) begin
      flips[err_gap[dir]/WORD_W][err_gap[dir]%WORD_W] = 1'b1;
      bit_errors[dir]++;
      err_gap[dir] += 1 + draw_gap(dir, ber[dir]);
    end
    err_gap[dir] -= LANES * WORD_W;
    return flips;
  endfunction

  function automatic word_t sample_word(int dir, int lane, int code);
    int back;
    back = bit_back(dir, lane, code);
    if (back < 0 || back > HIST_TOP || !inside_eye(dir, lane, code)) return $urandom;
    return hist[dir][lane][HIST_TOP-back+:WORD_W];
  endfunction

  // Noise for words that no driver carried, drawn apart from $urandom
  function automatic word_t noise_word(int dir);
    word_t x;
    x = noise_state[dir];
    x = x ^ (x << 13);
    x = x ^ (x >> 17);
    x = x ^ (x << 5);
    noise_state[dir] = x;
    return x;
  endfunction

  // Every bit of the word that a sampler at code takes was driven
  function automatic bit window_driven(int dir, int lane, int code);
    int back;
    back = bit_back(dir, lane, code);
    if (back < 0 || back > HIST_TOP) return 1'b1;
    return &hist_on[dir][lane][HIST_TOP-back+:WORD_W];
  endfunction

  function automatic phy_mask_t high_bits(phy_mask_t mask);
    phy_mask_t high;
    for (int l = 0; l < LANES; l++) high[l] = (mask[l] === 1'b1);
    return high;
  endfunction

  task automatic step_lanes(int dir, phy_words_t tx, phy_words_t flips, phy_mask_t tx_idle,
                            phy_mask_t rx_sleep, phy_codes_t data_code, phy_codes_t mon_code);
    for (int l = 0; l < LANES; l++) begin
      word_t data_word;
      word_t mon_word;
      bit    driven;
      bit    arrived;
      bit    asleep;
      bit    valid;

      // Driver off while in electrical idle and for its wake time after it
      if (tx_idle[l]) begin
        driven               = 1'b0;
        tx_wake_left[dir][l] = PHY_TX_WAKE;
      end else if (tx_wake_left[dir][l] > 0) begin
        driven = 1'b0;
        tx_wake_left[dir][l]--;
      end else begin
        driven = 1'b1;
      end
      tx_on[dir][l] = driven;
      if (lane_mode[dir][l] == LANE_DEAD) driven = 1'b0;

      hist[dir][l] = {
        driven ? tx[l] ^ flips[l] : noise_word(dir), hist[dir][l][HIST_BITS-1:WORD_W]
      };
      hist_on[dir][l] = {{WORD_W{driven}}, hist_on[dir][l][HIST_BITS-1:WORD_W]};

      for (int p = CODE_PIPE_MAX; p > 0; p--) begin
        data_code_q[dir][l][p] = data_code_q[dir][l][p-1];
        mon_code_q[dir][l][p]  = mon_code_q[dir][l][p-1];
      end
      data_code_q[dir][l][0] = data_code[l];
      mon_code_q[dir][l][0]  = mon_code[l];

      // Drift turns due by this step
      while (drift_turns[dir][l].size() > 0 && drift_turns[dir][l][0] <= longint'(cycle)) begin
        void'(drift_turns[dir][l].pop_front());
        drift_step[dir][l] = -drift_step[dir][l];
        drift_turns_done[dir]++;
      end

      // Drift moves the eye by a fraction of a code in every cycle, and a
      // drift step is counted where the centre crosses a whole code
      if (drift_period[dir][l] > 0) begin
        eye_frac[dir][l] += real'(drift_step[dir][l]) / real'(drift_period[dir][l]);
        while (eye_frac[dir][l] >= 1.0) begin
          eye_frac[dir][l] -= 1.0;
          eye_pos[dir][l]++;
          drift_moves[dir]++;
        end
        while (eye_frac[dir][l] < 0.0) begin
          eye_frac[dir][l] += 1.0;
          eye_pos[dir][l]--;
          drift_moves[dir]++;
        end
      end

      data_word = sample_word(dir, l, int'(data_code_q[dir][l][code_delay[dir][l]]));
      mon_word =
          sample_word(dir, l, int'(mon_code_q[dir][l][code_delay[dir][l]]) + mon_offset[dir][l]);
      arrived = window_driven(dir, l, int'(data_code_q[dir][l][code_delay[dir][l]]));

      // Samplers off in low power and for their wake time after it
      if (rx_sleep[l]) begin
        asleep               = 1'b1;
        rx_wake_left[dir][l] = PHY_RX_WAKE;
      end else if (rx_wake_left[dir][l] > 0) begin
        asleep = 1'b1;
        rx_wake_left[dir][l]--;
      end else begin
        asleep = 1'b0;
      end
      valid = arrived && !asleep;

      clk_good_r[dir][l] <= 1'b1;
      case (lane_mode[dir][l])
        LANE_DEAD: begin
          data_word = $urandom;
          mon_word  = $urandom;
          valid     = 1'b0;
          arrived   = 1'b0;
          clk_good_r[dir][l] <= 1'b0;
        end
        LANE_STUCK0: begin
          data_word = '0;
          mon_word  = '0;
          valid     = !asleep;
          arrived   = 1'b1;
        end
        LANE_STUCK1: begin
          data_word = '1;
          mon_word  = '1;
          valid     = !asleep;
          arrived   = 1'b1;
        end
        LANE_NOISE: begin
          data_word = $urandom;
          mon_word  = $urandom;
          valid     = !asleep;
          arrived   = 1'b1;
        end
        default: ;
      endcase
      if (!valid && lane_mode[dir][l] != LANE_DEAD) begin
        data_word = noise_word(dir);
        mon_word  = noise_word(dir);
      end
      rx_valid_r[dir][l] <= valid;
      rx_word_r[dir][l]  <= data_word;
      mon_word_r[dir][l] <= mon_word;

      // Electrical idle shows the detection time after the first undriven
      // word arrives, and clears the same time after the first driven one
      if (!arrived != ei_arrival[dir][l]) begin
        ei_arrival[dir][l] = !arrived;
        ei_left[dir][l]    = PHY_EI_DETECT;
      end else if (ei_left[dir][l] > 0) begin
        ei_left[dir][l]--;
        if (ei_left[dir][l] == 0) ei_state[dir][l] = ei_arrival[dir][l];
      end
      rx_ei_r[dir][l] <= ei_state[dir][l];
    end
  endtask

  // --------------------------------------------------------------------------
  // Sideband
  // --------------------------------------------------------------------------
  // Each direction is a delay line of {clk, data}. A flip inverts one data
  // bit for its whole stable window around the rising edge, and a drop holds
  // the clock low for one pulse.

  function automatic bit chance(real rate);
    if (rate <= 0.0) return 1'b0;
    return (real'($urandom) / 4294967296.0) < rate;
  endfunction

  task automatic step_sideband(int dir, logic clk_in, logic data_in);
    logic clk_now;
    logic data_now;
    bit   rise;
    bit   flip;
    bit   drop;

    clk_now  = clk_in;
    data_now = data_in;
    rise     = clk_in && !sb_prev_clk[dir];

    // Frame start after an idle clock
    if (rise && sb_idle[dir] >= SB_IDLE_CYCLES) begin
      sb_frames[dir]++;
      sb_rise_count[dir]  = 0;
      sb_target_rise[dir] = -1;
      sb_frame_hit[dir]   = 1'b0;
      if (sb_corrupt_left[dir] > 0) begin
        sb_corrupt_left[dir]--;
        sb_target_rise[dir] = $urandom_range(SB_FRAME_W - 1);
      end
    end
    if (clk_in) sb_idle[dir] = 0;
    else if (sb_idle[dir] < SB_IDLE_CYCLES) sb_idle[dir]++;

    if (!clk_in) begin
      sb_flip_hold[dir] = 1'b0;
      sb_drop_hold[dir] = 1'b0;
    end

    if (rise) begin
      flip = chance(sb_flip_rate[dir]) || (sb_rise_count[dir] == sb_target_rise[dir]);
      drop = !flip && chance(sb_drop_rate[dir]);
      sb_rise_count[dir]++;
      if (flip) begin
        sb_flips[dir]++;
        sb_flip_hold[dir] = 1'b1;
        for (int p = 0; p < 2; p++) sb_line[dir][p][0] = !sb_line[dir][p][0];
      end
      if (drop) begin
        sb_drops[dir]++;
        sb_drop_hold[dir] = 1'b1;
      end
      if ((flip || drop) && !sb_frame_hit[dir]) begin
        sb_frame_hit[dir] = 1'b1;
        sb_corrupted[dir]++;
      end
    end
    if (sb_flip_hold[dir]) data_now = !data_now;
    if (sb_drop_hold[dir]) clk_now = 1'b0;
    sb_prev_clk[dir] = clk_in;

    for (int p = SB_LINE_MAX - 1; p > 0; p--) sb_line[dir][p] = sb_line[dir][p-1];
    sb_line[dir][0] = {clk_now, data_now};
    sb_out_r[dir] <= sb_line[dir][sb_delay-1];
  endtask

  // --------------------------------------------------------------------------
  // Lane FEC
  // --------------------------------------------------------------------------
  localparam int FEC_CHECKS = 2;
  localparam int FEC_FULL_SYMBOLS = 2 * NUM_DATA_LANES + FEC_CHECKS;
  localparam int FEC_HALF_SYMBOLS = 2 * NUM_HALF_LANES + FEC_CHECKS;
  localparam logic [7:0] FEC_POLY_LOW = 8'h1D;
  localparam logic [7:0] FEC_CHECK_SCALE = 8'hF4;

  localparam int FEC_CLEAN = 0;
  localparam int FEC_CORRECTED = 1;
  localparam int FEC_UNCORRECTABLE = 2;

  // Map of one logged cycle as the monitor saw it
  typedef struct packed {
    logic      coded;
    logic      half;
    lane_idx_t parity;
    lane_map_t phys;
  } fec_view_t;

  bit              fec_log_on      [NUM_DIRS];
  longint          fec_log_cycle   [NUM_DIRS] [$];
  int              fec_log_lane    [NUM_DIRS] [$];
  int              fec_log_bit     [NUM_DIRS] [$];
  fec_view_t       fec_view        [NUM_DIRS] [longint];
  bit              mon_coded       [NUM_DIRS];
  longint unsigned mon_parity_words[NUM_DIRS];

  function automatic logic [7:0] gf_mul(logic [7:0] a, logic [7:0] b);
    logic [7:0] product;
    product = '0;
    for (int i = 0; i < 8; i++) begin
      if (b[i]) product ^= a;
      a = {a[6:0], 1'b0} ^ (a[7] ? FEC_POLY_LOW : 8'h00);
    end
    return product;
  endfunction

  // Powers of alpha, filled at the first use so that time-zero checks can run
  logic [7:0] fec_alpha       [FEC_FULL_SYMBOLS];
  bit         fec_alpha_ready;

  function automatic logic [7:0] gf_alpha_pow(int power);
    if (!fec_alpha_ready) begin
      fec_alpha[0] = 8'h01;
      for (int i = 1; i < FEC_FULL_SYMBOLS; i++) fec_alpha[i] = gf_mul(fec_alpha[i-1], 8'h02);
      fec_alpha_ready = 1'b1;
    end
    return fec_alpha[power];
  endfunction

  // Data symbol k of codeword w is byte 2 (k mod 2) + w of logical lane k / 2
  function automatic word_t fec_encode(data_words_t words, bit half);
    logic [7:0] sum_a        [2];
    logic [7:0] sum_b        [2];
    logic [7:0] check0       [2];
    logic [7:0] check1       [2];
    logic [7:0] symbol;
    int         data_symbols;
    data_symbols = half ? 2 * NUM_HALF_LANES : 2 * NUM_DATA_LANES;
    for (int w = 0; w < 2; w++) begin
      sum_a[w] = '0;
      sum_b[w] = '0;
      for (int k = 0; k < data_symbols; k++) begin
        symbol = words[k/2][8*(2*(k%2)+w)+:8];
        sum_a[w] ^= symbol;
        sum_b[w] ^= gf_mul(symbol, gf_alpha_pow(k + FEC_CHECKS));
      end
      check1[w] = gf_mul(sum_a[w] ^ sum_b[w], FEC_CHECK_SCALE);
      check0[w] = sum_a[w] ^ check1[w];
    end
    return {check1[1], check1[0], check0[1], check0[0]};
  endfunction

  // Decoder outcome of one codeword from its error pattern alone
  function automatic int fec_outcome(logic [7:0] errors[FEC_FULL_SYMBOLS], int symbols,
                                     output int position);
    logic [7:0] s0;
    logic [7:0] s1;
    s0 = '0;
    s1 = '0;
    position = -1;
    for (int i = 0; i < symbols; i++) begin
      s0 ^= errors[i];
      s1 ^= gf_mul(errors[i], gf_alpha_pow(i));
    end
    if (s0 == '0 && s1 == '0) return FEC_CLEAN;
    if (s0 == '0) return FEC_UNCORRECTABLE;
    for (int j = 0; j < symbols; j++) begin
      if (gf_mul(s0, gf_alpha_pow(j)) == s1) begin
        position = j;
        return FEC_CORRECTED;
      end
    end
    return FEC_UNCORRECTABLE;
  endfunction

  function automatic void error_log_start(int dir);
    fec_log_on[dir] = 1'b1;
  endfunction

  function automatic void error_log_stop(int dir);
    fec_log_on[dir] = 1'b0;
  endfunction

  function automatic void error_log_clear(int dir);
    fec_log_cycle[dir].delete();
    fec_log_lane[dir].delete();
    fec_log_bit[dir].delete();
    fec_view[dir].delete();
  endfunction

  function automatic void error_log(int dir, output longint cycles[$], output int lanes[$],
                                    output int bits[$]);
    cycles = fec_log_cycle[dir];
    lanes  = fec_log_lane[dir];
    bits   = fec_log_bit[dir];
  endfunction

  // A cycle is decoded when the monitor framed it as flit data with FEC and
  // every lane of the map, the parity lane included, was driven and sound
  function automatic fec_view_t fec_view_now(int dir);
    fec_view_t view;
    view.half   = (mon[dir].width == NUM_HALF_LANES);
    view.parity = mon[dir].fec ? lane_idx_t'(mon[dir].parity) : '1;
    view.coded  = mon[dir].fec && mon_coded[dir];
    view.phys   = '1;
    for (int i = 0; i < mon[dir].width; i++) view.phys[i] = lane_idx_t'(mon[dir].phys[i]);
    if (view.coded) begin
      if (!tx_on[dir][mon[dir].parity] || lane_mode[dir][mon[dir].parity] != LANE_OK) begin
        view.coded = 1'b0;
      end
      for (int i = 0; i < mon[dir].width; i++) begin
        if (!tx_on[dir][mon[dir].phys[i]] || lane_mode[dir][mon[dir].phys[i]] != LANE_OK) begin
          view.coded = 1'b0;
        end
      end
    end
    return view;
  endfunction

  function automatic void error_log_step(int dir, phy_words_t flips);
    bit any;
    if (!fec_log_on[dir]) return;
    any = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      if (flips[l] == '0 || !tx_on[dir][l] || lane_mode[dir][l] != LANE_OK) continue;
      for (int b = 0; b < WORD_W; b++) begin
        if (!flips[l][b]) continue;
        fec_log_cycle[dir].push_back(longint'(cycle));
        fec_log_lane[dir].push_back(l);
        fec_log_bit[dir].push_back(b);
        any = 1'b1;
      end
    end
    if (any) fec_view[dir][longint'(cycle)] = fec_view_now(dir);
  endfunction

  // Lanes and bits of the records of cycle now that end before index last
  function automatic string fec_log_text(int dir, longint now, int last);
    string text;
    text = "";
    for (int i = last - 1; i >= 0 && fec_log_cycle[dir][i] == now; i--) begin
      if (text != "") text = {", ", text};
      text = $sformatf("lane %0d bit %0d%s", fec_log_lane[dir][i], fec_log_bit[dir][i], text);
    end
    return text;
  endfunction

  // Counters of the receiver of dir for the logged errors
  function automatic void fec_predict(int dir, output longint unsigned corrected,
                                      output longint unsigned uncorrectable,
                                      output longint unsigned lanes[NUM_PHY_LANES]);
    logic      [7:0] errors     [2][FEC_FULL_SYMBOLS];
    fec_view_t       view;
    longint          now;
    int              first;
    int              logical;
    int              byte_index;
    int              symbols;
    int              position;
    int              lane;
    string           text;
    corrected     = 0;
    uncorrectable = 0;
    foreach (lanes[p]) lanes[p] = 0;
    first = 0;
    while (first < fec_log_cycle[dir].size()) begin
      now = fec_log_cycle[dir][first];
      for (int w = 0; w < 2; w++) for (int i = 0; i < FEC_FULL_SYMBOLS; i++) errors[w][i] = '0;
      view    = fec_view[dir][now];
      symbols = view.half ? FEC_HALF_SYMBOLS : FEC_FULL_SYMBOLS;
      while (first < fec_log_cycle[dir].size() && fec_log_cycle[dir][first] == now) begin
        lane       = fec_log_lane[dir][first];
        byte_index = fec_log_bit[dir][first] / 8;
        logical    = -2;
        if (lane == int'(view.parity)) logical = -1;
        for (int i = 0; i < symbols / 2 - 1; i++) if (int'(view.phys[i]) == lane) logical = i;
        if (logical > -2) begin
          errors[byte_index%2][2*(logical+1)+byte_index/2] ^= 8'(1 << (fec_log_bit[dir][first] % 8));
        end
        first++;
      end
      if (!view.coded) begin
        text = fec_log_text(dir, now, first);
        $display("channel: dir %0d cycle %0d not decoded, %s", dir, now, text);
        continue;
      end
      for (int w = 0; w < 2; w++) begin
        case (fec_outcome(
            errors[w], symbols, position
        ))
          FEC_CORRECTED: begin
            corrected++;
            lane = (position < FEC_CHECKS) ? int'(view.parity) : int'(view.phys[position/2-1]);
            lanes[lane]++;
          end
          FEC_UNCORRECTABLE: begin
            uncorrectable++;
            text = fec_log_text(dir, now, first);
            $display("channel: dir %0d cycle %0d codeword %0d uncorrectable, %s", dir, now, w,
                     text);
          end
          default: ;
        endcase
      end
    end
  endfunction

  // Error pattern of a cycle on the data lanes and the parity lane
  function automatic void fec_errors_of(int dir, phy_words_t flips,
                                        output logic [7:0] errors[2][FEC_FULL_SYMBOLS]);
    word_t word;
    for (int w = 0; w < 2; w++) for (int i = 0; i < FEC_FULL_SYMBOLS; i++) errors[w][i] = '0;
    for (int logical = -1; logical < mon[dir].width; logical++) begin
      word = flips[(logical<0)?mon[dir].parity : mon[dir].phys[logical]];
      for (int b = 0; b < 4; b++) errors[b%2][2*(logical+1)+b/2] = word[8*b+:8];
    end
  endfunction

  // A coded cycle breaks its flit when a codeword is left wrong after decoding
  function automatic bit fec_cycle_hit(int dir, phy_words_t flips);
    logic [7:0] errors   [2][FEC_FULL_SYMBOLS];
    logic [7:0] syndrome;
    int         symbols;
    int         position;
    bit         hit;
    symbols = (mon[dir].width == NUM_HALF_LANES) ? FEC_HALF_SYMBOLS : FEC_FULL_SYMBOLS;
    hit     = 1'b0;
    fec_errors_of(dir, flips, errors);
    for (int w = 0; w < 2; w++) begin
      case (fec_outcome(
          errors[w], symbols, position
      ))
        FEC_CORRECTED: begin
          syndrome = '0;
          for (int i = 0; i < symbols; i++) syndrome ^= errors[w][i];
          errors[w][position] ^= syndrome;
          for (int i = 0; i < symbols; i++) if (errors[w][i] != '0) hit = 1'b1;
        end
        FEC_UNCORRECTABLE: hit = 1'b1;
        default: ;
      endcase
    end
    return hit;
  endfunction

  // Aimed errors: up to two lane words of one coded cycle, in beat 1 of the
  // next flit, lanes named by logical lane and -1 for the parity lane
  typedef struct {
    int    lane_a;
    word_t mask_a;
    int    lane_b;
    word_t mask_b;
  } fec_aim_t;

  fec_aim_t        fec_aim_q   [NUM_DIRS] [$];
  longint unsigned fec_aim_hits[NUM_DIRS];

  function automatic void fec_aim(int dir, int lane_a, word_t mask_a, int lane_b, word_t mask_b);
    fec_aim_t aim;
    aim.lane_a = lane_a;
    aim.mask_a = mask_a;
    aim.lane_b = lane_b;
    aim.mask_b = mask_b;
    fec_aim_q[dir].push_back(aim);
  endfunction

  function automatic int fec_phys_of(int dir, int logical);
    return (logical < 0) ? mon[dir].parity : mon[dir].phys[logical];
  endfunction

  function automatic phy_words_t fec_aim_errors(int dir, phy_words_t tx);
    phy_words_t flips;
    fec_aim_t   aim;
    flips = '0;
    if (fec_aim_q[dir].size() == 0 || !mon[dir].enabled || !mon[dir].fec ||
        mon[dir].state != MON_FLIT || mon[dir].beat != 1 || mon[dir].cycle_in_beat != 0 ||
        mon[dir].flit_break || mon[dir].idle_pad || is_pattern_break(
            dir, tx
        )) begin
      return flips;
    end
    aim = fec_aim_q[dir].pop_front();
    flips[fec_phys_of(dir, aim.lane_a)] = aim.mask_a;
    if (aim.lane_b >= -1) flips[fec_phys_of(dir, aim.lane_b)] ^= aim.mask_b;
    fec_aim_hits[dir]++;
    return flips;
  endfunction

  // Parity lane word against the own encoder, or against what the data lanes
  // carry in a cycle that is not coded
  function automatic void fec_check_parity(int dir, phy_words_t tx, bit coded, word_t expected);
    data_words_t words;
    if (!mon[dir].fec) return;
    if (coded) begin
      words = '0;
      for (int i = 0; i < mon[dir].width; i++) words[i] = tx[mon[dir].phys[i]];
      expected = fec_encode(words, mon[dir].width == NUM_HALF_LANES);
    end
    mon_parity_words[dir]++;
    if (tx[mon[dir].parity] !== expected && mon[dir].parity_msg == "") begin
      // A coded cycle is judged with its flit, because the cycles after the
      // transmitter leaves flit mode look like flit data until the CRC fails
      if (!coded) begin
        mon_fail(dir, $sformatf(
                 "parity lane %0d carries %08h in a marker or pad cycle, expected %08h",
                 mon[dir].parity,
                 tx[mon[dir].parity],
                 expected
                 ));
        return;
      end
      mon[dir].parity_msg = $sformatf(
          "parity lane %0d carries %08h in a coded cycle, expected %08h",
          mon[dir].parity,
          tx[mon[dir].parity],
          expected
      );
    end
  endfunction

  // --------------------------------------------------------------------------
  // Flit monitor
  // --------------------------------------------------------------------------
  // Decodes each transmitter's lanes before the wire: markers, descrambling,
  // unstriping and the CRCs. A flit that had a bit flipped on an active lane
  // of the wire is counted as corrupted, which the receiver must reject.

  function automatic void mon_fail(int dir, string msg);
    mon_error_count++;
    mon_errors_dir[dir]++;
    if (mon_fatal) $error("flit monitor %s cycle %0d: %s", dir_name(dir), cycle, msg);
    else $display("flit monitor %s cycle %0d: %s (expected)", dir_name(dir), cycle, msg);
  endfunction

  function automatic string dir_name(int dir);
    return (dir == DIR_AB) ? "A>B" : "B>A";
  endfunction

  function automatic void set_monitor_fatal(bit on);
    mon_fatal = on;
  endfunction

  function automatic void set_monitor_sel(int dir, bit on);
    mon[dir].sel = on;
  endfunction

  function automatic int unsigned monitor_errors();
    return mon_error_count;
  endfunction

  function automatic void start_flit_monitor(int dir);
    mon[dir].enabled = 1'b1;
    mon[dir].state   = MON_HUNT;
  endfunction

  function automatic void stop_flit_monitor(int dir);
    mon[dir].enabled = 1'b0;
  endfunction

  // Lane map read from the registers; width 0 goes back to matching markers
  function automatic void set_monitor_lane_map(int dir, lane_map_t map, int width);
    forced_map[dir]   = map;
    forced_width[dir] = width;
  endfunction

  // Forget sequence, ack and credit state, as at a link-down event
  function automatic void monitor_clear(int dir);
    mon[dir].seq_known   = 1'b0;
    mon[dir].ack_known   = 1'b0;
    mon[dir].pending_bad = 1'b0;
    mon[dir].retx_valid  = 1'b0;
    mon[dir].new_known   = 1'b0;
    mon[dir].idle_run    = 0;
    mon[dir].idle_pad    = 1'b0;
    hold_clear(dir);
    for (int c = 0; c < NUM_CLASSES; c++) mon[dir].cred_known[c] = 1'b0;
    for (int s = 0; s < SEQ_MOD; s++) begin
      mon[dir].stored[s]    = 1'b0;
      mon[dir].sel_named[s] = 1'b0;
      mon[dir].intact[s]    = 1'b0;
    end
  endfunction

  // A faulty lane breaks the flit at the receiver, whatever the monitor saw
  function automatic bit map_lanes_good(int dir);
    for (int i = 0; i < mon[dir].width; i++) begin
      if (lane_mode[dir][mon[dir].phys[i]] != LANE_OK) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Hold state of the partner of direction dir, as its receiver keeps it
  function automatic void hold_clear(int dir);
    mon[dir].hold_settled = 1'b0;
    mon[dir].hold_cycle.delete();
    mon[dir].hold_value.delete();
  endfunction

  function automatic void hold_note(int dir, bit hold);
    void'(hold_at(dir, longint'(cycle) - 2 * HOLD_PIPE_CYCLES));
    mon[dir].hold_cycle.push_back(longint'(cycle));
    mon[dir].hold_value.push_back(hold);
  endfunction

  // Hold bit of the last clean flit of direction dir that ended by cycle
  // limit, with the flits after it kept for later queries
  function automatic bit hold_at(int dir, longint limit);
    while (mon[dir].hold_cycle.size() > 0 && mon[dir].hold_cycle[0] <= limit) begin
      mon[dir].hold_settled = mon[dir].hold_value[0];
      void'(mon[dir].hold_cycle.pop_front());
      void'(mon[dir].hold_value.pop_front());
    end
    return mon[dir].hold_settled;
  endfunction

  function automatic void mon_init(int dir);
    mon[dir].enabled     = 1'b1;
    mon[dir].state       = MON_HUNT;
    forced_width[dir]    = 0;
    mon_flits[dir]       = 0;
    mon_data_flits[dir]  = 0;
    mon_null_flits[dir]  = 0;
    mon_corrupted[dir]   = 0;
    mon_crc_errors[dir]  = 0;
    mon_markers[dir]     = 0;
    mon_streams[dir]     = 0;
    mon_stream_ends[dir] = 0;
    mon_replays[dir]     = 0;
    mon_naks[dir]        = 0;
    mon_sel_naks[dir]    = 0;
    mon_sel_clean[dir]   = 0;
    mon_retransmits[dir] = 0;
    aim_hits[dir]        = 0;
    mon_errors_dir[dir]  = 0;
    mon_idle_flits[dir]  = 0;
    mon_entries[dir]     = 0;
    mon_idles[dir]       = 0;
    mon_idle_cycles[dir] = 0;
    mon_exits[dir]       = 0;
    mon_exits_done[dir]  = 0;
    mon_exit_breaks[dir] = 0;
    mon_idle_ends[dir]   = 0;
    mon_hold_flits[dir]  = 0;
    mon_entry_start[dir] = -1;
    mon_idle_start[dir]  = -1;
    mon_exit_start[dir]  = -1;
    mon_exit_marker[dir] = -1;
    mon_exit_blocks[dir] = 0;
    mon_break_cycle[dir] = -1;
    mon_flit_start[dir]  = -1;
    mon[dir].width       = 0;
    mon[dir].sel         = 1'b1;
    monitor_clear(dir);

    mon[dir].fec          = 1'b0;
    mon[dir].parity       = -1;
    mon_coded[dir]        = 1'b0;
    mon_parity_words[dir] = 0;
    fec_aim_hits[dir]     = 0;
    fec_log_on[dir]       = 1'b0;
  endfunction

  // Scrambler: output bit n is o[n-18] ^ o[n-23], 32 bits per word
  function automatic word_t lfsr_step(word_t prev);
    logic [17:0] low;
    logic [ 4:0] mid;
    logic [ 8:0] high;
    low  = 18'((prev >> 14) ^ (prev >> 9));
    mid  = low[4:0] ^ prev[31:27];
    high = low[13:5] ^ low[8:0];
    return {high, mid, low};
  endfunction

  // The seed is the state before the first word: its bit k is o[-1-k]
  function automatic word_t lfsr_seed_word(int lane);
    logic  [22:0] seed;
    word_t        prev;
    seed = {5'(lane), 18'h2_D4B1};
    prev = '0;
    for (int k = 0; k < 23; k++) prev[31-k] = seed[k];
    return prev;
  endfunction

  function automatic int seq_diff(int a, int b);
    int d;
    d = (a - b) & (SEQ_MOD - 1);
    return (d >= SEQ_MOD / 2) ? d - SEQ_MOD : d;
  endfunction

  function automatic bit mon_try_lock(int dir, phy_words_t tx);
    int count;
    int lanes [$];
    for (int l = 0; l < LANES; l++) begin
      if (tx[l] == MARKER_WORD) lanes.push_back(l);
    end
    count = lanes.size();
    if (forced_width[dir] != 0) begin
      if (count < forced_width[dir]) return 1'b0;
      mon[dir].width = forced_width[dir];
      for (int i = 0; i < forced_width[dir]; i++) begin
        mon[dir].phys[i] = int'(forced_map[dir][i]);
        if (tx[mon[dir].phys[i]] != MARKER_WORD) return 1'b0;
      end
      mon_find_parity(dir, tx);
    end else begin
      if (count != NUM_DATA_LANES && count != NUM_HALF_LANES && count != NUM_DATA_LANES + 1 &&
          count != NUM_HALF_LANES + 1) begin
        return 1'b0;
      end
      mon[dir].fec    = (count == NUM_DATA_LANES + 1 || count == NUM_HALF_LANES + 1);
      mon[dir].width  = mon[dir].fec ? count - 1 : count;
      mon[dir].parity = -1;

      // Lane 8 is the parity lane only when the data lanes lie in 9 to 17
      if (count == NUM_HALF_LANES + 1 && lanes[0] == 8 && lanes[1] > 8) begin
        mon[dir].parity = 8;
        void'(lanes.pop_front());
      end
      for (int i = 0; i < mon[dir].width; i++) mon[dir].phys[i] = lanes[i];
      if (mon[dir].fec && mon[dir].parity < 0) mon[dir].parity = lanes[mon[dir].width];
    end
    return 1'b1;
  endfunction

  // A lane outside a forced map that carries the marker is the parity lane
  function automatic void mon_find_parity(int dir, phy_words_t tx);
    bit used;
    mon[dir].fec    = 1'b0;
    mon[dir].parity = -1;
    for (int l = 0; l < LANES; l++) begin
      used = 1'b0;
      for (int i = 0; i < mon[dir].width; i++) if (mon[dir].phys[i] == l) used = 1'b1;
      if (!used && tx[l] == MARKER_WORD) begin
        mon[dir].fec    = 1'b1;
        mon[dir].parity = l;
      end
    end
  endfunction

  function automatic void mon_reseed(int dir);
    for (int i = 0; i < NUM_DATA_LANES; i++) mon[dir].scram[i] = lfsr_seed_word(i);
    mon[dir].cycle_in_beat      = 0;
    mon[dir].beat               = 0;
    mon[dir].flits_since_marker = 0;
    mon[dir].flit_hit           = 1'b0;
    mon[dir].flit_break         = 1'b0;
    mon[dir].parity_msg         = "";
  endfunction

  function automatic bit is_marker_cycle(int dir, phy_words_t tx);
    for (int i = 0; i < mon[dir].width; i++) begin
      if (tx[mon[dir].phys[i]] != MARKER_WORD) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Training blocks or an idle transmitter show that the stream has ended
  function automatic bit is_pattern_break(int dir, phy_words_t tx);
    int commas;
    int zeros;
    commas = 0;
    zeros  = 0;
    for (int i = 0; i < mon[dir].width; i++) begin
      if (tx[mon[dir].phys[i]] == COMMA_WORD) commas++;
      if (tx[mon[dir].phys[i]] == '0) zeros++;
    end
    return (2 * commas >= mon[dir].width) || (zeros == mon[dir].width);
  endfunction

  // Either die leaving the active state clears both receivers' hold
  function automatic void mon_end_stream(int dir);
    hold_clear(DIR_AB);
    hold_clear(DIR_BA);
    mon_stream_ends[dir]++;
    mon[dir].pending_bad = 1'b0;
    mon[dir].state       = MON_HUNT;
  endfunction

  // Unused lanes carry the free-running PRBS in the active state: every bit
  // of the window {current, previous} obeys o[n] = o[n-18] ^ o[n-23].
  function automatic void mon_check_unused(int dir, phy_words_t tx);
    logic  [2*WORD_W-1:0] window;
    word_t                errors;
    for (int l = 0; l < LANES; l++) begin
      bit active;
      active = 1'b0;
      for (int i = 0; i < mon[dir].width; i++) if (mon[dir].phys[i] == l) active = 1'b1;
      if (mon[dir].fec && mon[dir].parity == l) active = 1'b1;
      if (active || mon[dir].cycles_locked < 2) continue;
      window = {tx[l], mon_prev_word[dir][l]};
      errors = tx[l] ^ window[45:14] ^ window[40:9];
      if (errors != '0 && mon[dir].prbs_bad_lane < 0) mon[dir].prbs_bad_lane = l;
    end
  endfunction

  task automatic step_monitor(int dir, phy_words_t tx, phy_words_t flips, phy_mask_t idle_mask);
    mon_coded[dir] = 1'b0;
    if (!mon[dir].enabled) return;
    if (mon[dir].state == MON_FLIT && idle_mask == '0) begin
      mon[dir].cycles_locked++;
      mon_check_unused(dir, tx);
    end
    step_monitor_lanes(dir, tx, flips, idle_mask);
    for (int l = 0; l < LANES; l++) mon_prev_word[dir][l] = tx[l];
  endtask

  // --------------------------------------------------------------------------
  // Electrical idle and exit blocks
  // --------------------------------------------------------------------------
  function automatic bit all_commas(phy_words_t tx);
    for (int l = 0; l < LANES; l++) if (tx[l] != COMMA_WORD) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void mon_enter_idle(int dir, phy_mask_t idle_mask);
    if (idle_mask != '1) mon_fail(dir, $sformatf("electrical idle on lanes %b only", idle_mask));
    if (mon[dir].state == MON_FLIT) begin
      if (mon[dir].beat != 0 || mon[dir].cycle_in_beat != 0) begin
        mon_fail(dir, $sformatf("electrical idle in beat %0d of a flit", mon[dir].beat));
      end else if (mon[dir].idle_run != PM_IDLE_FLITS) begin
        mon_fail(dir, $sformatf("electrical idle after %0d IDLE flits", mon[dir].idle_run));
      end else if (!mon[dir].idle_pad) begin
        mon_fail(dir, "electrical idle with no pad word after the IDLE flits");
      end
      if (mon[dir].pending_bad) begin
        mon_crc_errors[dir]++;
        mon_fail(dir, {"transmitted flit with bad ", mon[dir].pending_msg});
      end
    end
    mon[dir].state        = MON_IDLE;
    mon[dir].pending_bad  = 1'b0;
    mon[dir].idle_run     = 0;
    mon[dir].idle_pad     = 1'b0;
    mon[dir].idle_partial = (idle_mask != '1);
    mon_idles[dir]++;
    mon_idle_start[dir] = longint'(cycle);
    mon_idle_cycles[dir]++;
  endfunction

  // The link left the active state, or the exit went wrong: the tests tell
  // which from the link state
  function automatic void mon_exit_break(int dir, string msg);
    mon_exit_breaks[dir]++;
    mon_break_cycle[dir] = longint'(cycle);
    mon_break_msg[dir]   = msg;
    mon_end_stream(dir);
  endfunction

  function automatic void mon_idle_end(int dir, string msg);
    mon_idle_ends[dir]++;
    mon_break_cycle[dir] = longint'(cycle);
    mon_break_msg[dir]   = msg;
    mon_end_stream(dir);
  endfunction

  // Error in one word of the exit blocks, or an empty string
  function automatic string exit_word_error(int dir, phy_words_t tx, int word, int block);
    logic  [2*WORD_W-1:0] window;
    word_t                errors;
    int                   count;
    count = int'(tx[0][EXIT_LANE_LSB-1:EXIT_COUNT_LSB]);
    for (int l = 0; l < LANES; l++) begin
      case (word)
        0: begin
          if (tx[l] != COMMA_WORD) begin
            return $sformatf("lane %0d: block %0d starts with %08h", l, block, tx[l]);
          end
        end
        1: begin
          if (tx[l][WORD_W-1:EXIT_TAG_LSB] != TBLOCK_TAG ||
              int'(tx[l][EXIT_TAG_LSB-1:EXIT_LANE_LSB]) != l) begin
            return $sformatf("lane %0d: block %0d word 1 is %08h", l, block, tx[l]);
          end
          if (int'(tx[l][EXIT_LANE_LSB-1:EXIT_COUNT_LSB]) != count) begin
            return $sformatf(
                "lanes 0 and %0d: block %0d counts %0d and %0d blocks left",
                l,
                block,
                count,
                tx[l][EXIT_LANE_LSB-1:EXIT_COUNT_LSB]
            );
          end
          if (block > 0 && count != mon[dir].exit_count - 1 - block) begin
            return $sformatf(
                "block %0d counts %0d blocks left, expected %0d",
                block,
                count,
                mon[dir].exit_count - 1 - block
            );
          end
        end
        // Word 2 follows word 1, so the recurrence holds from word 3 on
        2: ;
        default: begin
          window = {tx[l], mon_prev_word[dir][l]};
          errors = tx[l] ^ window[45:14] ^ window[40:9];
          if (errors != '0)
            return $sformatf("lane %0d: block %0d word %0d is not PRBS", l, block, word);
        end
      endcase
    end
    return "";
  endfunction

  task automatic mon_step_idle(int dir, phy_words_t tx, phy_mask_t idle_mask);
    if (idle_mask != '0) begin
      mon_idle_cycles[dir]++;
      if (idle_mask != '1 && !mon[dir].idle_partial) begin
        mon_fail(dir, $sformatf("electrical idle on lanes %b only", idle_mask));
        mon[dir].idle_partial = 1'b1;
      end
      return;
    end
    mon[dir].state      = MON_EXIT;
    mon[dir].exit_found = 1'b0;
    mon[dir].exit_seek  = 0;
    mon_exit_start[dir] = longint'(cycle);
    mon_step_exit(dir, tx, idle_mask);
  endtask

  task automatic mon_step_exit(int dir, phy_words_t tx, phy_mask_t idle_mask);
    int    word;
    int    block;
    string msg;

    if (idle_mask != '0) begin
      mon_exit_break(dir, "electrical idle again during an exit");
      mon_enter_idle(dir, idle_mask);
      return;
    end

    // First block, whose comma may follow the fall by up to the wake time
    if (!mon[dir].exit_found) begin
      if (!all_commas(tx)) begin
        mon[dir].exit_seek++;
        if (mon[dir].exit_seek > EXIT_SEEK_CYCLES) begin
          mon_idle_end(dir, "no exit block after electrical idle");
        end
        return;
      end
      mon[dir].exit_found = 1'b1;
      mon[dir].exit_cycle = 0;
      mon[dir].exit_count = 0;
    end
    word  = mon[dir].exit_cycle % TBLOCK_WORDS;
    block = mon[dir].exit_cycle / TBLOCK_WORDS;
    mon[dir].exit_cycle++;

    // Marker after the block that counts no blocks left
    if (mon[dir].exit_count > 0 && block == mon[dir].exit_count) begin
      if (!is_marker_cycle(dir, tx)) begin
        mon_exit_break(dir, "no marker after the exit blocks");
        return;
      end
      fec_check_parity(dir, tx, 1'b0, MARKER_WORD);
      mon_exits_done[dir]++;
      mon_exit_marker[dir] = longint'(cycle);
      mon_exit_blocks[dir] = mon[dir].exit_count;
      mon_markers[dir]++;
      mon_reseed(dir);
      mon[dir].state         = MON_FLIT;
      mon[dir].cycles_locked = 0;
      mon[dir].prbs_bad_lane = -1;
      mon[dir].idle_run      = 0;
      mon[dir].idle_pad      = 1'b0;
      return;
    end

    msg = exit_word_error(dir, tx, word, block);
    if (msg != "") begin
      mon_exit_break(dir, msg);
      return;
    end
    if (block == 0 && word == 1) begin
      // Training blocks count up from 0, so a first count of 0 is no exit
      if (tx[0][EXIT_LANE_LSB-1:EXIT_COUNT_LSB] == '0) begin
        mon_idle_end(dir, "training blocks after electrical idle");
        return;
      end
      mon[dir].exit_count = int'(tx[0][EXIT_LANE_LSB-1:EXIT_COUNT_LSB]) + 1;
      mon_exits[dir]++;
    end
  endtask

  // --------------------------------------------------------------------------
  // Flits
  // --------------------------------------------------------------------------
  task automatic step_monitor_lanes(int dir, phy_words_t tx, phy_words_t flips,
                                    phy_mask_t idle_mask);

    if (idle_mask != '0 && (mon[dir].state == MON_FLIT ||
                            (mon[dir].state == MON_HUNT && mon[dir].width > 0))) begin
      mon_enter_idle(dir, idle_mask);
      return;
    end
    if (mon[dir].state == MON_IDLE) begin
      mon_step_idle(dir, tx, idle_mask);
      return;
    end
    if (mon[dir].state == MON_EXIT) begin
      mon_step_exit(dir, tx, idle_mask);
      return;
    end

    if (mon[dir].state == MON_HUNT) begin
      if (mon_try_lock(dir, tx)) begin
        mon[dir].state         = MON_FLIT;
        mon[dir].x_reported    = 1'b0;
        mon[dir].cycles_locked = 0;
        mon[dir].prbs_bad_lane = -1;
        mon[dir].prbs_reported = 1'b0;
        mon_markers[dir]++;
        mon_streams[dir]++;
        mon_reseed(dir);
      end
      return;
    end

    // Pad word after the second IDLE flit, zero on every lane of the map,
    // which takes the place of a marker that falls due.
    // Lanes that go on without it or without electrical idle after it are
    // reported as a break, which the tests match against the link state.
    if (mon[dir].idle_pad) begin
      mon_exit_break(dir, "no electrical idle after the pad word");
      return;
    end
    if (mon[dir].idle_run == PM_IDLE_FLITS && mon[dir].beat == 0 && mon[dir].cycle_in_beat == 0) begin
      for (int i = 0; i < mon[dir].width; i++) begin
        if (tx[mon[dir].phys[i]] !== '0) begin
          mon_exit_break(
              dir, $sformatf(
              "lane %0d: pad word %08h after the IDLE flits", mon[dir].phys[i], tx[mon[dir].phys[i]]
              ));
          return;
        end
      end
      fec_check_parity(dir, tx, 1'b0, '0);
      mon[dir].idle_pad = 1'b1;
      return;
    end

    // Marker after every MARKER_INTERVAL flits
    if (mon[dir].beat == 0 && mon[dir].cycle_in_beat == 0 &&
        mon[dir].flits_since_marker == MARKER_INTERVAL) begin
      if (is_marker_cycle(dir, tx)) begin
        fec_check_parity(dir, tx, 1'b0, MARKER_WORD);
        mon_markers[dir]++;
        mon_reseed(dir);
      end else if (is_pattern_break(dir, tx)) begin
        mon_end_stream(dir);
      end else begin
        mon_fail(dir, "marker missing after 256 flits");
        mon_end_stream(dir);
      end
      return;
    end

    if (is_pattern_break(dir, tx)) mon[dir].flit_break = 1'b1;

    // Unknown bits on an active lane are a design fault, reported once a stream
    if (!mon[dir].x_reported) begin
      for (int i = 0; i < mon[dir].width; i++) begin
        if ($isunknown(tx[mon[dir].phys[i]])) begin
          mon_fail(
              dir, $sformatf(
              "unknown bits on lane %0d in a flit: %08h", mon[dir].phys[i], tx[mon[dir].phys[i]]));
          mon[dir].x_reported = 1'b1;
          break;
        end
      end
    end

    // Descramble and unstripe
    if (mon[dir].beat == 0 && mon[dir].cycle_in_beat == 0) begin
      mon[dir].flit_start  = longint'(cycle);
      mon[dir].start_acked = acked_before[dir];
    end
    if (!is_pattern_break(dir, tx)) begin
      mon_coded[dir] = 1'b1;
      fec_check_parity(dir, tx, 1'b1, '0);
    end
    for (int i = 0; i < mon[dir].width; i++) begin
      int    phys;
      int    byte_index;
      word_t data;
      phys = mon[dir].phys[i];
      mon[dir].scram[i] = lfsr_step(mon[dir].scram[i]);
      data = tx[phys] ^ mon[dir].scram[i];
      // At half width the second cycle carries bytes 32 to 63 of the beat
      byte_index = BEAT_BYTES * mon[dir].beat + 4 * i + 4 * NUM_HALF_LANES * mon[dir].cycle_in_beat;
      mon[dir].flit[8*byte_index+:WORD_W] = data;
      if (flips[phys] != '0 && !(mon[dir].fec && mon_coded[dir])) mon[dir].flit_hit = 1'b1;
    end
    if (mon[dir].fec && mon_coded[dir] && fec_cycle_hit(dir, flips)) mon[dir].flit_hit = 1'b1;

    if (mon[dir].width == NUM_HALF_LANES && mon[dir].cycle_in_beat == 0) begin
      mon[dir].cycle_in_beat = 1;
      return;
    end
    mon[dir].cycle_in_beat = 0;
    if (mon[dir].beat < BEATS_PER_FLIT - 1) begin
      mon[dir].beat++;
      return;
    end
    mon[dir].beat = 0;
    mon[dir].flits_since_marker++;
    mon_flit_done(dir);
    mon[dir].flit_hit   = 1'b0;
    mon[dir].flit_break = 1'b0;
    mon[dir].parity_msg = "";
  endtask

  function automatic void mon_flit_done(int dir);
    bit          [FLIT_BITS-1:0] flit;
    int unsigned                 crc0;
    int unsigned                 crc1;
    bit                          crc_ok;
    string                       msg;

    flit   = mon[dir].flit;
    crc0   = hsd_zlib_crc32(flit, CRC0_BYTES);
    crc1   = hsd_zlib_crc32(flit >> (8 * CRC0_BYTES), CRC1_BYTES);
    crc_ok = (crc0 == flit[8*248+:32]) && (crc1 == flit[8*252+:32]);

    if (!crc_ok) begin
      msg = $sformatf(
          "CRC mismatch: CRC0 %08h expected %08h, CRC1 %08h expected %08h",
          flit[8*248+:32],
          crc0,
          flit[8*252+:32],
          crc1
      );
      if (mon[dir].flit_break) begin
        mon_end_stream(dir);
      end else if (mon[dir].pending_bad) begin
        // Two bad flits in a row: the stream was lost, not one flit
        mon_end_stream(dir);
      end else begin
        mon[dir].pending_bad = 1'b1;
        mon[dir].pending_msg = msg;
      end
      return;
    end

    if (mon[dir].pending_bad) begin
      mon_crc_errors[dir]++;
      mon_fail(dir, {"transmitted flit with bad ", mon[dir].pending_msg});
      mon[dir].pending_bad = 1'b0;
    end
    if (mon[dir].parity_msg != "") mon_fail(dir, mon[dir].parity_msg);

    // Judged only on good flits, because lanes change pattern as a stream ends
    if (mon[dir].prbs_bad_lane >= 0 && !mon[dir].prbs_reported) begin
      mon_fail(dir, $sformatf("unused lane %0d does not carry PRBS", mon[dir].prbs_bad_lane));
      mon[dir].prbs_reported = 1'b1;
    end
    mon[dir].prbs_bad_lane = -1;

    mon_flits[dir]++;
    mon_flit_start[dir] = mon[dir].flit_start;
    mon_last_flit[dir]  = flit;
    mon_last_hit[dir]   = mon[dir].flit_hit;
    if (mon[dir].flit_hit) mon_corrupted[dir]++;
    mon_check_flit(dir, flit, mon[dir].flit_hit);
  endfunction

  function automatic void mon_check_flit(int dir, bit [FLIT_BITS-1:0] flit, bit hit);
    flit_hdr_t   hdr;
    cred_field_t cred;
    int          other;
    int          seq;
    bit          any_tag;

    other   = 1 - dir;
    hdr     = flit_hdr_t'(flit[8*240+:32]);
    cred    = cred_field_t'(flit[8*244+:32]);

    // Header fields
    any_tag = 1'b0;
    for (int c = 0; c < BEATS_PER_FLIT; c++) if (hdr.tags[c] != TAG_NONE) any_tag = 1'b1;
    if (hdr.reserved != '0) mon_fail(dir, $sformatf("reserved header bits %b", hdr.reserved));
    if (hdr.is_data && !any_tag) mon_fail(dir, "data flit without a tagged chunk");
    if (!hdr.is_data && any_tag) mon_fail(dir, "null flit with a tagged chunk");
    if (hdr.sel && !hdr.nak) mon_fail(dir, "SEL set without NAK");
    // Null flits name the next new flit in both replay modes. The first data
    // flits after a clear can be resent ones, so the first null flit after
    // it may move the next new number on without a check.
    if (!hdr.is_data && mon[dir].seq_known && !mon[dir].new_known) begin
      if (seq_diff(int'(hdr.seq), mon[dir].next_new) > 0) mon[dir].next_new = int'(hdr.seq);
      mon[dir].new_known = 1'b1;
    end else if (!hdr.is_data && mon[dir].seq_known && int'(hdr.seq) != mon[dir].next_new) begin
      mon_fail(dir, $sformatf(
               "null flit with sequence %0d, the next new flit is %0d", hdr.seq, mon[dir].next_new
               ));
    end
    if (hdr.nak && hdr.sel && !mon[dir].sel) mon_fail(dir, "selective NAK in go-back-N mode");
    if (hdr.nak && hdr.sel) mon_sel_naks[dir]++;
    if (hdr.nak && hdr.sel && !hit) mon_sel_clean[dir]++;
    if (hdr.nak && !hit) mon_note_nak(other, hdr);
    if (!hdr.ack_valid && hdr.ack != '0)
      mon_fail(dir, $sformatf("ack %0d without ack_valid", hdr.ack));
    if (hdr.nak) mon_naks[dir]++;
    if (hdr.hold) mon_hold_flits[dir]++;
    if (hdr.idle) mon_idle_flit(dir, hdr, cred);
    else mon[dir].idle_run = 0;
    if (!hit && map_lanes_good(dir)) hold_note(dir, hdr.hold);

    // Credit field: counts are cumulative and never go back
    mon_check_credit(dir, cred.pending, hit);
    mon_check_credit(dir, cred.rotate, hit);

    // Ack of the partner's flits
    if (hdr.ack_valid) mon_check_ack(other, int'(hdr.ack), hit, hdr.idle);

    if (!hdr.is_data) begin
      mon_null_flits[dir]++;
      return;
    end
    mon_data_flits[dir]++;
    seq = int'(hdr.seq);
    mon_check_seq(dir, seq, hsd_zlib_crc32(flit, PAYLOAD_BYTES) ^ {24'h0, hdr.tags}, hit);
  endfunction

  // Both flits of an entry carry the state latched at the entry decision,
  // in which no NAK is owed
  function automatic void mon_idle_flit(int dir, flit_hdr_t hdr, cred_field_t cred);
    mon_idle_flits[dir]++;
    if (hdr.is_data) mon_fail(dir, "IDLE flit marked as a data flit");
    if (hdr.nak || hdr.sel) mon_fail(dir, "IDLE flit with the NAK or SEL bit");
    if (hdr.hold) mon_fail(dir, "IDLE flit with the hold bit");
    if (mon[dir].idle_run == 0) begin
      if (mon[dir].seq_known && mon[dir].start_acked != ((mon[dir].next_new - 1) & (SEQ_MOD - 1)))
      begin
        mon_fail(dir, $sformatf(
                 "IDLE flit with data flits %0d to %0d not acknowledged on the wire",
                 (mon[dir].start_acked + 1) & (SEQ_MOD - 1),
                 (mon[dir].next_new - 1) & (SEQ_MOD - 1)
                 ));
      end
      if (hold_at(1 - dir, mon[dir].flit_start - HOLD_PIPE_CYCLES)) begin
        mon_fail(dir, $sformatf(
                 "IDLE flit after a clean partner flit with hold, %0d or more cycles before it",
                 HOLD_PIPE_CYCLES
                 ));
      end
      mon[dir].idle_hdr    = hdr;
      mon[dir].idle_cred   = cred;
      mon_entry_start[dir] = mon[dir].flit_start;
      mon_entry_hdr[dir]   = hdr;
      mon_entries[dir]++;
    end else if (hdr != mon[dir].idle_hdr || cred != mon[dir].idle_cred) begin
      mon_fail(dir, "the two IDLE flits of an entry differ");
    end
    mon[dir].idle_run++;
    if (mon[dir].idle_run > PM_IDLE_FLITS) begin
      mon_fail(dir, $sformatf("%0d IDLE flits in a row", mon[dir].idle_run));
    end
  endfunction

  function automatic void mon_check_credit(int dir, cred_entry_t entry, bit hit);
    int cls;
    int delta;
    cls = int'(entry.cls);
    if (cls == int'(CLS_EMPTY)) return;
    if (cls >= NUM_CLASSES) begin
      mon_fail(dir, $sformatf("credit class %0d", cls));
      return;
    end
    if (mon[dir].cred_known[cls]) begin
      delta = (int'(entry.count) - mon[dir].cred_count[cls]) & ((1 << CRED_CNT_W) - 1);
      if (delta >= (1 << (CRED_CNT_W - 1))) begin
        mon_fail(dir, $sformatf(
                 "credit count of class %0d went back from %0d to %0d",
                 cls,
                 mon[dir].cred_count[cls],
                 entry.count
                 ));
      end
    end
    mon[dir].cred_known[cls] = 1'b1;
    mon[dir].cred_count[cls] = int'(entry.count);
  endfunction

  // A NAK for the flits of direction dir that reached their transmitter. A
  // selective NAK names the flit after its ack, or the first flit after
  // link-up when the ack is not valid, and a go-back-N NAK cancels the rest.
  function automatic void mon_note_nak(int dir, flit_hdr_t hdr);
    if (!hdr.sel) begin
      for (int s = 0; s < SEQ_MOD; s++) mon[dir].sel_named[s] = 1'b0;
      return;
    end
    mon[dir].sel_named[hdr.ack_valid?(int'(hdr.ack)+1)&(SEQ_MOD-1) : 0] = 1'b1;
  endfunction

  // An ack for the flits of direction dir, seen in a flit going the other way
  //
  // The IDLE flits carry the ack latched at the entry decision. The flit under
  // way at the decision takes its ack later and can be ahead of them, so an
  // IDLE flit is held only to the ack of the flit before that one, and it
  // leaves the latest ack in place for the flits after the exit.
  function automatic void mon_check_ack(int dir, int ack, bit hit, bit idle);
    int floor;
    floor = idle ? mon[dir].prior_ack : mon[dir].last_ack;
    if (mon[dir].ack_known && seq_diff(ack, floor) < 0) begin
      mon_fail(dir, $sformatf("cumulative ack went back from %0d to %0d", floor, ack));
    end
    if (mon[dir].seq_known && seq_diff(ack, mon[dir].rx_expected - 1) > 0) begin
      mon_fail(dir, $sformatf(
               "ack %0d covers a flit never delivered intact (next expected %0d)",
               ack,
               mon[dir].rx_expected & (SEQ_MOD - 1)
               ));
    end
    if (!mon[dir].ack_known) begin
      mon[dir].last_ack  = ack;
      mon[dir].prior_ack = ack;
    end
    if (!idle || seq_diff(ack, mon[dir].last_ack) > 0) begin
      mon[dir].prior_ack = mon[dir].last_ack;
      mon[dir].last_ack  = ack;
    end
    mon[dir].ack_known = 1'b1;
    // Only an ack in a clean flit can reach the transmitter
    if (!hit && mon[dir].seq_known && seq_diff(ack, mon[dir].acked) > 0) mon[dir].acked = ack;
  endfunction

  function automatic void mon_check_seq(int dir, int seq, int unsigned content, bit hit);
    int outstanding;

    if (!mon[dir].seq_known) begin
      mon[dir].seq_known   = 1'b1;
      mon[dir].next_new    = (seq + 1) & (SEQ_MOD - 1);
      mon[dir].last_data   = seq;
      mon[dir].acked       = (seq - 1) & (SEQ_MOD - 1);
      mon[dir].rx_expected = seq;
      if (mon[dir].ack_known && seq_diff(mon[dir].last_ack, mon[dir].acked) > 0) begin
        mon[dir].acked = mon[dir].last_ack;
      end
      mon[dir].content[seq] = content;
      mon[dir].stored[seq]  = 1'b1;
    end else if (seq_diff(seq, mon[dir].next_new) > 0) begin
      mon_fail(dir, $sformatf(
               "flit %0d skips ahead of the next new sequence %0d", seq, mon[dir].next_new));
      mon[dir].next_new     = (seq + 1) & (SEQ_MOD - 1);
      mon[dir].content[seq] = content;
      mon[dir].stored[seq]  = 1'b1;
    end else if (seq == mon[dir].next_new) begin
      // New flit: the previous replay must have caught up first
      if (mon[dir].last_data != ((seq - 1) & (SEQ_MOD - 1)) && seq_diff(
              (seq - 1) & (SEQ_MOD - 1), mon[dir].acked
          ) > 0) begin
        mon_fail(dir, $sformatf(
                 "new flit %0d sent before the replay reached it (last %0d, acked %0d)",
                 seq,
                 mon[dir].last_data,
                 mon[dir].acked
                 ));
      end
      outstanding = (seq - mon[dir].acked) & (SEQ_MOD - 1);
      if (outstanding > REPLAY_FLITS) begin
        mon_fail(
            dir, $sformatf(
            "flit %0d leaves %0d flits outstanding (acked %0d)", seq, outstanding, mon[dir].acked));
      end
      mon[dir].next_new       = (seq + 1) & (SEQ_MOD - 1);
      mon[dir].content[seq]   = content;
      mon[dir].stored[seq]    = 1'b1;
      mon[dir].sel_named[seq] = 1'b0;
      mon[dir].intact[seq]    = 1'b0;
    end else if (mon[dir].sel && mon[dir].sel_named[seq]) begin
      // Selective retransmission: new flits may follow it at once, so the
      // replay position stays where it was
      mon_replays[dir]++;
      mon_retransmits[dir]++;
      mon[dir].sel_named[seq] = 1'b0;
      mon[dir].retx_valid     = 1'b1;
      mon[dir].retx_seq       = seq;
      if (mon[dir].stored[seq] && mon[dir].content[seq] != content) begin
        mon_fail(dir, $sformatf("resent flit %0d differs from its first transmission", seq));
      end
      mon_receive(dir, seq, hit);
      return;
    end else begin
      // Resent flit. A go-back-N replay that began with a flit also named by
      // a selective NAK goes on from that flit.
      if (seq != ((mon[dir].last_data + 1) & (SEQ_MOD - 1)) &&
          !(mon[dir].retx_valid && seq == ((mon[dir].retx_seq + 1) & (SEQ_MOD - 1)))) begin
        mon_replays[dir]++;
        if (seq_diff(seq, (mon[dir].acked + 1) & (SEQ_MOD - 1)) > 0) begin
          mon_fail(dir, $sformatf(
                   "replay starts at %0d but %0d is the oldest flit not acked",
                   seq,
                   (mon[dir].acked + 1) & (SEQ_MOD - 1)
                   ));
        end
      end
      if (mon[dir].stored[seq] && mon[dir].content[seq] != content) begin
        mon_fail(dir, $sformatf("resent flit %0d differs from its first transmission", seq));
      end
    end
    mon[dir].last_data  = seq;
    mon[dir].retx_valid = 1'b0;
    mon_receive(dir, seq, hit);
  endfunction

  // Receiver model: in go-back-N mode it accepts the expected flit when it
  // arrives intact, and in selective mode also the intact flits that follow.
  // It bounds the acks, so holding every intact flit is the safe side.
  function automatic void mon_receive(int dir, int seq, bit hit);
    if (hit) return;
    mon[dir].intact[seq] = 1'b1;
    if (seq == (mon[dir].rx_expected & (SEQ_MOD - 1))) begin
      mon[dir].rx_expected = (seq + 1) & (SEQ_MOD - 1);
      while (mon[dir].sel && mon[dir].intact[mon[dir].rx_expected] &&
             mon[dir].rx_expected != mon[dir].next_new) begin
        mon[dir].rx_expected = (mon[dir].rx_expected + 1) & (SEQ_MOD - 1);
      end
    end
  endfunction

  function automatic void report();
    for (int d = 0; d < NUM_DIRS; d++) begin
      $display(
          "channel %s: flits %0d (data %0d, null %0d), corrupted %0d, bad CRC %0d, markers %0d,",
          dir_name(d), mon_flits[d], mon_data_flits[d], mon_null_flits[d], mon_corrupted[d],
          mon_crc_errors[d], mon_markers[d]);
      $display("  streams %0d, stream ends %0d, replays %0d, NAKs %0d, monitor errors %0d,",
               mon_streams[d], mon_stream_ends[d], mon_replays[d], mon_naks[d], mon_errors_dir[d]);
      $display("  selective NAKs %0d (%0d clean), retransmissions %0d, aimed errors %0d,",
               mon_sel_naks[d], mon_sel_clean[d], mon_retransmits[d], aim_hits[d]);
      $display(
          "  bit errors %0d, markers hit %0d, drift steps %0d (turns %0d), sideband frames %0d, %s",
          bit_errors[d], markers_hit[d], drift_moves[d], drift_turns_done[d], sb_frames[d],
          $sformatf("flips %0d, drops %0d, corrupted frames %0d", sb_flips[d], sb_drops[d],
                    sb_corrupted[d]));
      $display(
          "  IDLE flits %0d, hold flits %0d, entries %0d, idle periods %0d (%0d cycles), exits %0d, %s",
          mon_idle_flits[d], mon_hold_flits[d], mon_entries[d], mon_idles[d], mon_idle_cycles[d],
          mon_exits[d], $sformatf("done %0d, broken %0d, without exit %0d, exit errors %0d",
                                  mon_exits_done[d], mon_exit_breaks[d], mon_idle_ends[d],
                                  exit_hits[d]));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Cycle step
  // --------------------------------------------------------------------------
  always @(posedge i_clk) begin
    phy_words_t flips;
    phy_mask_t  idle_ab;
    phy_mask_t  idle_ba;

    cycle++;
    for (int d = 0; d < NUM_DIRS; d++) acked_before[d] = mon[d].acked;
    idle_ab = high_bits(i_a_tx_elec_idle);
    idle_ba = high_bits(i_b_tx_elec_idle);

    flips = draw_errors(DIR_AB) | marker_errors(DIR_AB, i_a_tx_word) |
        aim_errors(DIR_AB, i_a_tx_word) | exit_errors(DIR_AB, i_a_tx_word, idle_ab) |
        fec_aim_errors(DIR_AB, i_a_tx_word);
    step_lanes(DIR_AB, i_a_tx_word, flips, idle_ab, high_bits(i_b_rx_low_power), i_b_data_code,
               i_b_mon_code);
    step_monitor(DIR_AB, i_a_tx_word, flips, idle_ab);
    error_log_step(DIR_AB, flips);

    flips = draw_errors(DIR_BA) | marker_errors(DIR_BA, i_b_tx_word) |
        aim_errors(DIR_BA, i_b_tx_word) | exit_errors(DIR_BA, i_b_tx_word, idle_ba) |
        fec_aim_errors(DIR_BA, i_b_tx_word);
    step_lanes(DIR_BA, i_b_tx_word, flips, idle_ba, high_bits(i_a_rx_low_power), i_a_data_code,
               i_a_mon_code);
    step_monitor(DIR_BA, i_b_tx_word, flips, idle_ba);
    error_log_step(DIR_BA, flips);

    step_sideband(DIR_AB, i_a_sb_clk, i_a_sb_data);
    step_sideband(DIR_BA, i_b_sb_clk, i_b_sb_data);
  end

  assign o_b_rx_word = rx_word_r[DIR_AB];
  assign o_b_mon_word = mon_word_r[DIR_AB];
  assign o_b_rx_valid = rx_valid_r[DIR_AB];
  assign o_b_clk_good = clk_good_r[DIR_AB];
  assign o_b_rx_elec_idle = rx_ei_r[DIR_AB];
  assign o_b_sb_clk = sb_out_r[DIR_AB][1];
  assign o_b_sb_data = sb_out_r[DIR_AB][0];

  assign o_a_rx_word = rx_word_r[DIR_BA];
  assign o_a_mon_word = mon_word_r[DIR_BA];
  assign o_a_rx_valid = rx_valid_r[DIR_BA];
  assign o_a_clk_good = clk_good_r[DIR_BA];
  assign o_a_rx_elec_idle = rx_ei_r[DIR_BA];
  assign o_a_sb_clk = sb_out_r[DIR_BA][1];
  assign o_a_sb_data = sb_out_r[DIR_BA][0];

endmodule
