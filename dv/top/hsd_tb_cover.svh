// ============================================================================
// hsd_tb_cover.svh : test plan cover points of the two-die testbench
// ============================================================================

// Included in tb_top. Every point is judged from the die ports, the channel
// model or the testbench models, never from signals inside the dies.

// ----------------------------------------------------------------------------
// Event numbers
// ----------------------------------------------------------------------------
localparam int CP_SEQ_WRAP_IN_REPLAY   = 0;
localparam int CP_NAK_DURING_REPLAY    = 1;
localparam int CP_LANE_REPAIR_NO_LOSS  = 2;
localparam int CP_COMMA_OFFSET_31      = 3;
localparam int CP_EYE_NEAR_CODE_0      = 4;
localparam int CP_EYE_NEAR_CODE_127    = 5;
localparam int CP_CORRUPT_CREDIT_FLIT  = 6;
localparam int CP_STATE_FIRST          = 7;   // nine training states
localparam int CP_RETRAIN_SOFTWARE     = 16;
localparam int CP_RETRAIN_PARTNER      = 17;
localparam int CP_RETRAIN_CRC_BURST    = 18;
localparam int CP_RETRAIN_LANE_LOSS    = 19;
localparam int CP_RETRAIN_DRIFT        = 20;
localparam int CP_MAP_FULL             = 21;
localparam int CP_MAP_ONE_REPAIRED     = 22;
localparam int CP_MAP_TWO_REPAIRED     = 23;
localparam int CP_MAP_LOWER_HALF       = 24;
localparam int CP_MAP_UPPER_HALF       = 25;
localparam int CP_AXI_FIRST            = 26;  // burst type x AxSIZE, 21 points
localparam int CP_AXI_INCR_4KB         = 47;
localparam int CP_MSG_BLOCKED_FIRST    = 48;  // four message classes
localparam int CP_STREAM_ABORT         = 52;
localparam int CP_SB_RETRY             = 53;
localparam int CP_SB_CACHE_RESPONSE    = 54;
localparam int CP_COUNT                = 55;

localparam int CP_BURST_WINDOW         = 64;
localparam int CP_BURST_COUNT          = 4;
localparam int CP_BLOCKED_CYCLES       = 1_000;
localparam int CP_SW_RETRAIN_CYCLES    = 2_000;
localparam int CP_SB_QUIET_CYCLES      = 32;

logic [CP_COUNT-1:0] cover_event;

// ----------------------------------------------------------------------------
// Cover properties, one per plan item
// ----------------------------------------------------------------------------
cp_seq_wrap_in_replay    : cover property (@(posedge clk) cover_event[CP_SEQ_WRAP_IN_REPLAY]);
cp_nak_during_replay     : cover property (@(posedge clk) cover_event[CP_NAK_DURING_REPLAY]);
cp_lane_repair_no_loss   : cover property (@(posedge clk) cover_event[CP_LANE_REPAIR_NO_LOSS]);
cp_comma_offset_31       : cover property (@(posedge clk) cover_event[CP_COMMA_OFFSET_31]);
cp_eye_near_code_0       : cover property (@(posedge clk) cover_event[CP_EYE_NEAR_CODE_0]);
cp_eye_near_code_127     : cover property (@(posedge clk) cover_event[CP_EYE_NEAR_CODE_127]);
cp_corrupt_credit_flit   : cover property (@(posedge clk) cover_event[CP_CORRUPT_CREDIT_FLIT]);

cp_state_reset           : cover property (@(posedge clk) cover_event[CP_STATE_FIRST+0]);
cp_state_sb_handshake    : cover property (@(posedge clk) cover_event[CP_STATE_FIRST+1]);
cp_state_clock_check     : cover property (@(posedge clk) cover_event[CP_STATE_FIRST+2]);
cp_state_dll_training    : cover property (@(posedge clk) cover_event[CP_STATE_FIRST+3]);
cp_state_alignment       : cover property (@(posedge clk) cover_event[CP_STATE_FIRST+4]);
cp_state_lane_repair     : cover property (@(posedge clk) cover_event[CP_STATE_FIRST+5]);
cp_state_param_exchange  : cover property (@(posedge clk) cover_event[CP_STATE_FIRST+6]);
cp_state_active          : cover property (@(posedge clk) cover_event[CP_STATE_FIRST+7]);
cp_state_retrain         : cover property (@(posedge clk) cover_event[CP_STATE_FIRST+8]);

cp_retrain_software      : cover property (@(posedge clk) cover_event[CP_RETRAIN_SOFTWARE]);
cp_retrain_partner       : cover property (@(posedge clk) cover_event[CP_RETRAIN_PARTNER]);
cp_retrain_crc_burst     : cover property (@(posedge clk) cover_event[CP_RETRAIN_CRC_BURST]);
cp_retrain_lane_loss     : cover property (@(posedge clk) cover_event[CP_RETRAIN_LANE_LOSS]);
cp_retrain_drift         : cover property (@(posedge clk) cover_event[CP_RETRAIN_DRIFT]);

cp_map_full              : cover property (@(posedge clk) cover_event[CP_MAP_FULL]);
cp_map_one_repaired      : cover property (@(posedge clk) cover_event[CP_MAP_ONE_REPAIRED]);
cp_map_two_repaired      : cover property (@(posedge clk) cover_event[CP_MAP_TWO_REPAIRED]);
cp_map_lower_half        : cover property (@(posedge clk) cover_event[CP_MAP_LOWER_HALF]);
cp_map_upper_half        : cover property (@(posedge clk) cover_event[CP_MAP_UPPER_HALF]);

cp_axi_fixed_size0       : cover property (@(posedge clk) cover_event[CP_AXI_FIRST+0]);
cp_axi_fixed_size1       : cover property (@(posedge clk) cover_event[CP_AXI_FIRST+1]);
cp_axi_fixed_size2       : cover property (@(posedge clk) cover_event[CP_AXI_FIRST+2]);
cp_axi_fixed_size3       : cover property (@(posedge clk) cover_event[CP_AXI_FIRST+3]);
cp_axi_fixed_size4       : cover property (@(posedge clk) cover_event[CP_AXI_FIRST+4]);
cp_axi_fixed_size5       : cover property (@(posedge clk) cover_event[CP_AXI_FIRST+5]);
cp_axi_fixed_size6       : cover property (@(posedge clk) cover_event[CP_AXI_FIRST+6]);
cp_axi_incr_size0        : cover property (@(posedge clk) cover_event[CP_AXI_FIRST+7]);
cp_axi_incr_size1        : cover property (@(posedge clk) cover_event[CP_AXI_FIRST+8]);
cp_axi_incr_size2        : cover property (@(posedge clk) cover_event[CP_AXI_FIRST+9]);
cp_axi_incr_size3        : cover property (@(posedge clk) cover_event[CP_AXI_FIRST+10]);
cp_axi_incr_size4        : cover property (@(posedge clk) cover_event[CP_AXI_FIRST+11]);
cp_axi_incr_size5        : cover property (@(posedge clk) cover_event[CP_AXI_FIRST+12]);
cp_axi_incr_size6        : cover property (@(posedge clk) cover_event[CP_AXI_FIRST+13]);
cp_axi_wrap_size0        : cover property (@(posedge clk) cover_event[CP_AXI_FIRST+14]);
cp_axi_wrap_size1        : cover property (@(posedge clk) cover_event[CP_AXI_FIRST+15]);
cp_axi_wrap_size2        : cover property (@(posedge clk) cover_event[CP_AXI_FIRST+16]);
cp_axi_wrap_size3        : cover property (@(posedge clk) cover_event[CP_AXI_FIRST+17]);
cp_axi_wrap_size4        : cover property (@(posedge clk) cover_event[CP_AXI_FIRST+18]);
cp_axi_wrap_size5        : cover property (@(posedge clk) cover_event[CP_AXI_FIRST+19]);
cp_axi_wrap_size6        : cover property (@(posedge clk) cover_event[CP_AXI_FIRST+20]);
cp_axi_incr_4kb          : cover property (@(posedge clk) cover_event[CP_AXI_INCR_4KB]);

cp_msg_blocked_class0    : cover property (@(posedge clk) cover_event[CP_MSG_BLOCKED_FIRST+0]);
cp_msg_blocked_class1    : cover property (@(posedge clk) cover_event[CP_MSG_BLOCKED_FIRST+1]);
cp_msg_blocked_class2    : cover property (@(posedge clk) cover_event[CP_MSG_BLOCKED_FIRST+2]);
cp_msg_blocked_class3    : cover property (@(posedge clk) cover_event[CP_MSG_BLOCKED_FIRST+3]);
cp_stream_abort_link_down: cover property (@(posedge clk) cover_event[CP_STREAM_ABORT]);
cp_sb_retry              : cover property (@(posedge clk) cover_event[CP_SB_RETRY]);
cp_sb_cache_response     : cover property (@(posedge clk) cover_event[CP_SB_CACHE_RESPONSE]);

// ----------------------------------------------------------------------------
// Observer state
// ----------------------------------------------------------------------------
// Flits per direction, as decoded by the channel's flit monitor
longint unsigned cov_flits        [2];
longint unsigned cov_streams      [2];
bit              cov_prev_resend  [2];
int              cov_prev_seq     [2];
bit              cov_hit_ring     [2][CP_BURST_WINDOW];
int              cov_hit_index    [2];

// Lane loss and repair per direction
bit              cov_death_seen   [2];
int unsigned     cov_death_loss   [2];
int unsigned     cov_death_resets [2];
longint unsigned cov_drift_at_up  [2];

// Training, retrain and sideband per die
bit              cov_link_prev    [2];
bit              cov_rst_prev     [2];
bit              cov_retraining   [2];
int              cov_cause        [2];
longint          cov_sw_retrain_at[2];
int unsigned     cov_aborts       [2];
int unsigned     cov_blocked_run  [2][4];

logic            cov_sb_clk_prev  [2];
logic [95:0]     cov_sb_frame     [2];
int              cov_sb_bits      [2];
int              cov_sb_quiet     [2];
logic [63:0]     cov_sb_last_req  [2][2];
bit              cov_sb_req_valid [2][2];
bit              cov_sb_answered  [2][2];
bit              cov_sb_cache_wait[2][2];

initial begin
  cover_event = '0;
  for (int d = 0; d < 2; d++) begin
    cov_flits[d]         = 0;
    cov_streams[d]       = 0;
    cov_prev_resend[d]   = 1'b0;
    cov_prev_seq[d]      = 0;
    cov_hit_index[d]     = 0;
    cov_death_seen[d]    = 1'b0;
    cov_death_loss[d]    = 0;
    cov_death_resets[d]  = 0;
    cov_drift_at_up[d]   = 0;
    cov_link_prev[d]     = 1'b0;
    cov_rst_prev[d]      = 1'b0;
    cov_retraining[d]    = 1'b0;
    cov_cause[d]         = -1;
    cov_sw_retrain_at[d] = -1_000_000;
    cov_aborts[d]        = 0;
    cov_sb_clk_prev[d]   = 1'b0;
    cov_sb_frame[d]      = '0;
    cov_sb_bits[d]       = 0;
    cov_sb_quiet[d]      = 0;
    for (int i = 0; i < CP_BURST_WINDOW; i++) cov_hit_ring[d][i] = 1'b0;
    for (int c = 0; c < 4; c++) cov_blocked_run[d][c] = 0;
    for (int k = 0; k < 2; k++) begin
      cov_sb_last_req[d][k]   = '0;
      cov_sb_req_valid[d][k]  = 1'b0;
      cov_sb_answered[d][k]   = 1'b0;
      cov_sb_cache_wait[d][k] = 1'b0;
    end
  end
end

// ----------------------------------------------------------------------------
// Helpers
// ----------------------------------------------------------------------------
// Direction whose receiver is die d
function automatic int cov_rx_dir(input int d);
  return (d == 0) ? 1 : 0;
endfunction

function automatic bit cov_scoreboard_on();
  return env != null && env.watch_stall;
endfunction

function automatic int unsigned cov_loss_total();
  int unsigned total = 0;
  for (int d = 0; d < 2; d++) total += env.axi_model[d].lost + env.msg_model[d].lost +
                                       env.st_model[d].lost;
  return total;
endfunction

// A lane the monitor last found in use is now faulty on the wire
function automatic bit cov_lane_lost(input int dir);
  for (int i = 0; i < u_channel.mon[dir].width; i++) begin
    if (u_channel.lane_mode[dir][u_channel.mon[dir].phys[i]] != 0) return 1'b1;
  end
  return 1'b0;
endfunction

function automatic int cov_recent_hits(input int dir);
  int count = 0;
  for (int i = 0; i < CP_BURST_WINDOW; i++) count += cov_hit_ring[dir][i];
  return count;
endfunction

function automatic void cov_state(input int state);
  if (state >= 0 && state <= 8) cover_event[CP_STATE_FIRST+state] = 1'b1;
endfunction

// ----------------------------------------------------------------------------
// Flits on the wire
// ----------------------------------------------------------------------------
function automatic void cov_flit(input int dir);
  flit_hdr_t   hdr;
  cred_field_t cred;
  bit          hit;
  bit          resend;
  int          seq;
  hdr  = flit_hdr_t'(u_channel.mon_last_flit[dir][8*240+:32]);
  cred = cred_field_t'(u_channel.mon_last_flit[dir][8*244+:32]);
  hit  = u_channel.mon_last_hit[dir];
  seq  = int'(hdr.seq);

  cov_hit_ring[dir][cov_hit_index[dir]] = hit;
  cov_hit_index[dir] = (cov_hit_index[dir] + 1) % CP_BURST_WINDOW;

  if (!cov_scoreboard_on()) begin
    cov_prev_resend[dir] = 1'b0;
    return;
  end

  // A resent flit leaves the monitor's next new number where it was
  resend = hdr.is_data && u_channel.mon[dir].next_new != ((seq + 1) & 255);
  if (resend && cov_prev_resend[dir] && cov_prev_seq[dir] == 255 && seq == 0) begin
    cover_event[CP_SEQ_WRAP_IN_REPLAY] = 1'b1;
  end
  cov_prev_resend[dir] = resend;
  cov_prev_seq[dir]    = seq;

  // A NAK for the other direction's flits, delivered while that direction replays
  if (hdr.nak && !hit && cov_prev_resend[1-dir]) cover_event[CP_NAK_DURING_REPLAY] = 1'b1;

  if (hit && (cred.pending.cls != CLS_EMPTY || cred.rotate.cls != CLS_EMPTY)) begin
    cover_event[CP_CORRUPT_CREDIT_FLIT] = 1'b1;
  end
endfunction

// ----------------------------------------------------------------------------
// Lane map, comma offset and eye position at each new flit stream
// ----------------------------------------------------------------------------
function automatic void cov_stream(input int dir);
  int width;
  int spares;
  int low;
  int high;
  width  = u_channel.mon[dir].width;
  spares = 0;
  low    = 0;
  high   = 0;
  for (int i = 0; i < width; i++) begin
    int lane;
    int centre;
    lane   = u_channel.mon[dir].phys[i];
    centre = u_channel.eye_centre(dir, lane) % CODES_PER_UI;
    if (centre < 0) centre += CODES_PER_UI;
    if (lane >= NUM_DATA_LANES) spares++;
    if (lane <= 8) low++;
    else high++;
    if (u_channel.lane_delay_ui(dir, lane) % WORD_W == WORD_W - 1) begin
      cover_event[CP_COMMA_OFFSET_31] = 1'b1;
    end
    if (centre <= 4) cover_event[CP_EYE_NEAR_CODE_0] = 1'b1;
    if (centre >= CODES_PER_UI - 5) cover_event[CP_EYE_NEAR_CODE_127] = 1'b1;
  end

  if (width == NUM_DATA_LANES) begin
    case (spares)
      0:       cover_event[CP_MAP_FULL] = 1'b1;
      1:       cover_event[CP_MAP_ONE_REPAIRED] = 1'b1;
      default: cover_event[CP_MAP_TWO_REPAIRED] = 1'b1;
    endcase
  end else if (width == NUM_HALF_LANES) begin
    if (high == 0) cover_event[CP_MAP_LOWER_HALF] = 1'b1;
    if (low == 0) cover_event[CP_MAP_UPPER_HALF] = 1'b1;
  end

  // Repaired at full width after a lane died under traffic, with nothing lost
  if (cov_death_seen[dir] && width == NUM_DATA_LANES && spares > 0 && !cov_lane_lost(dir)) begin
    if (cov_loss_total() == cov_death_loss[dir] &&
        env.st[0].resets + env.st[1].resets == cov_death_resets[dir]) begin
      cover_event[CP_LANE_REPAIR_NO_LOSS] = 1'b1;
    end
    cov_death_seen[dir] = 1'b0;
  end
endfunction

// ----------------------------------------------------------------------------
// Retrain causes
// ----------------------------------------------------------------------------
// Judged when o_link_up falls, from what the channel and the APB port saw
// before it, and counted once the die's RETRAIN report shows that the fall
// was a retrain and not a link-down.
function automatic int cov_retrain_cause(input int d);
  int rx;
  rx = cov_rx_dir(d);
  if (cov_retraining[1-d]) return CP_RETRAIN_PARTNER;
  if (g_cycle - cov_sw_retrain_at[d] < CP_SW_RETRAIN_CYCLES) return CP_RETRAIN_SOFTWARE;
  if (cov_lane_lost(rx)) return CP_RETRAIN_LANE_LOSS;
  if (cov_recent_hits(rx) >= CP_BURST_COUNT) return CP_RETRAIN_CRC_BURST;
  if (u_channel.drift_moves[rx] != cov_drift_at_up[rx]) return CP_RETRAIN_DRIFT;
  return -1;
endfunction

function automatic void cov_retrain_report(input int d);
  if (cov_cause[d] >= 0) cover_event[cov_cause[d]] = 1'b1;
  cov_cause[d]      = -1;
  cov_retraining[d] = 1'b1;
endfunction

// ----------------------------------------------------------------------------
// Sideband frames at the die outputs
// ----------------------------------------------------------------------------
// Training request codes and the state each is sent from
function automatic int cov_code_state(input int code);
  case (code)
    0:       return 1;
    1:       return 2;
    2, 3:    return 3;
    4:       return 4;
    5:       return 5;
    6:       return 6;
    7:       return 8;
    default: return -1;
  endcase
endfunction

function automatic void cov_sb_message(input int d, input logic [63:0] msg);
  int   kind;
  int   opcode;
  bit   request;
  int   other;
  other  = 1 - d;
  opcode = int'(msg[3:0]);
  if (opcode < 1 || opcode > 4) return;
  kind    = (opcode <= 2) ? 0 : 1;
  request = (opcode == 1 || opcode == 3);

  if (request) begin
    if (cov_sb_req_valid[d][kind] && cov_sb_last_req[d][kind] == msg) begin
      cover_event[CP_SB_RETRY] = 1'b1;
      // A second answer to a request already answered comes from the cache,
      // except for the hello, which is never cached
      if (cov_sb_answered[d][kind] && !(kind == 0 && msg[11:8] == SB_TCODE_HELLO)) begin
        cov_sb_cache_wait[d][kind] = 1'b1;
      end
    end else begin
      cov_sb_last_req[d][kind]   = msg;
      cov_sb_req_valid[d][kind]  = 1'b1;
      cov_sb_answered[d][kind]   = 1'b0;
      cov_sb_cache_wait[d][kind] = 1'b0;
      if (kind == 0 && msg[11:8] == 4'd7) cov_retrain_report(d);
    end
    if (kind == 0) cov_state(cov_code_state(int'(msg[11:8])));
  end else begin
    if (kind == 0) cov_state(int'(msg[15:12]));
    if (cov_sb_req_valid[other][kind] && msg[7:4] == cov_sb_last_req[other][kind][7:4]) begin
      if (cov_sb_cache_wait[other][kind]) cover_event[CP_SB_CACHE_RESPONSE] = 1'b1;
      cov_sb_answered[other][kind]   = 1'b1;
      cov_sb_cache_wait[other][kind] = 1'b0;
    end
  end
endfunction

function automatic void cov_sideband(input int d, input logic sb_clk, input logic sb_data);
  if (sb_clk === 1'b1 && cov_sb_clk_prev[d] !== 1'b1) begin
    if (cov_sb_bits[d] < SB_FRAME_W) cov_sb_frame[d][cov_sb_bits[d]] = sb_data;
    cov_sb_bits[d]++;
    cov_sb_quiet[d] = 0;
  end else if (cov_sb_bits[d] > 0) begin
    cov_sb_quiet[d]++;
    if (cov_sb_quiet[d] >= CP_SB_QUIET_CYCLES) begin
      if (cov_sb_bits[d] == SB_FRAME_W) cov_sb_message(d, cov_sb_frame[d][63:0]);
      cov_sb_bits[d] = 0;
    end
  end
  cov_sb_clk_prev[d] = sb_clk;
endfunction

// ----------------------------------------------------------------------------
// Ports of one die: reset, link, APB, AXI, messages and stream
// ----------------------------------------------------------------------------
function automatic void cov_axi(input logic [1:0] burst, input logic [2:0] size,
                                input logic [7:0] len);
  if (burst <= AXI_WRAP) cover_event[CP_AXI_FIRST+7*int'(burst)+int'(size)] = 1'b1;
  if (burst == AXI_INCR && (int'(len) + 1) << size == 4096) cover_event[CP_AXI_INCR_4KB] = 1'b1;
endfunction

function automatic void cov_apb(input int d, input logic psel, input logic penable,
                                input logic pwrite, input logic [15:0] paddr,
                                input logic [31:0] pwdata, input logic [31:0] prdata,
                                input logic pready);
  if (!(psel && penable && pready)) return;
  if (pwrite && paddr == REG_CTRL && (pwdata & CTRL_SW_RETRAIN) != 0) cov_sw_retrain_at[d] = g_cycle;
  if (!pwrite && paddr == REG_LINK_STATUS) cov_state(int'(prdata[3:0]));
endfunction

function automatic void cov_die(input int d);
  bit rst;
  bit link;
  int rx;
  rx   = cov_rx_dir(d);
  rst  = env.st[d].rst_pre;
  link = env.st[d].link_up;

  // Reset release enters the reset state, and o_link_up marks the active state
  if (rst && !cov_rst_prev[d]) begin
    cov_state(0);
    cov_retraining[d] = 1'b0;
  end
  if (!link && cov_link_prev[d]) cov_cause[d] = cov_retrain_cause(d);
  if (link && !cov_link_prev[d]) begin
    cov_state(7);
    cov_retraining[d]   = 1'b0;
    cov_drift_at_up[rx] = u_channel.drift_moves[rx];
  end
  cov_rst_prev[d]  = rst;
  cov_link_prev[d] = link;

  // A lane of the receive direction dies under traffic
  if (!cov_death_seen[rx] && cov_scoreboard_on() && link && cov_lane_lost(rx)) begin
    cov_death_seen[rx]   = 1'b1;
    cov_death_loss[rx]   = cov_loss_total();
    cov_death_resets[rx] = env.st[0].resets + env.st[1].resets;
  end

  if (env.st_model[rx].aborts != cov_aborts[d]) begin
    cov_aborts[d] = env.st_model[rx].aborts;
    cover_event[CP_STREAM_ABORT] = 1'b1;
  end

  // A class held at zero ingress credits with messages waiting
  for (int c = 0; c < 4; c++) begin
    if (link && env.msg[d].tx_q[c].size() > 0 && env.msg[d].tx_credits[c] == 0) begin
      cov_blocked_run[d][c]++;
      if (cov_blocked_run[d][c] == CP_BLOCKED_CYCLES) cover_event[CP_MSG_BLOCKED_FIRST+c] = 1'b1;
    end else begin
      cov_blocked_run[d][c] = 0;
    end
  end
endfunction

always @(negedge clk) begin
  cover_event = '0;
  if (env != null) begin
    cov_die(0);
    cov_die(1);
    cov_sideband(0, a_out_sb_clk, a_out_sb_data);
    cov_sideband(1, b_out_sb_clk, b_out_sb_data);
    cov_apb(0, apb_a.psel, apb_a.penable, apb_a.pwrite, apb_a.paddr, apb_a.pwdata, apb_a.prdata,
            apb_a.pready);
    cov_apb(1, apb_b.psel, apb_b.penable, apb_b.pwrite, apb_b.paddr, apb_b.pwdata, apb_b.prdata,
            apb_b.pready);
    if (sub_a.awvalid && sub_a.awready) cov_axi(sub_a.awburst, sub_a.awsize, sub_a.awlen);
    if (sub_a.arvalid && sub_a.arready) cov_axi(sub_a.arburst, sub_a.arsize, sub_a.arlen);
    if (sub_b.awvalid && sub_b.awready) cov_axi(sub_b.awburst, sub_b.awsize, sub_b.awlen);
    if (sub_b.arvalid && sub_b.arready) cov_axi(sub_b.arburst, sub_b.arsize, sub_b.arlen);

    for (int dir = 0; dir < 2; dir++) begin
      if (u_channel.mon_flits[dir] != cov_flits[dir]) begin
        cov_flits[dir] = u_channel.mon_flits[dir];
        cov_flit(dir);
      end
      if (u_channel.mon_streams[dir] != cov_streams[dir] && u_channel.mon[dir].state == 1) begin
        cov_streams[dir] = u_channel.mon_streams[dir];
        cov_stream(dir);
      end
    end
  end
end
