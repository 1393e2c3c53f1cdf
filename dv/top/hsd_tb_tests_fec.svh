// ============================================================================
// hsd_tb_tests_fec.svh : lane FEC tests and counter prediction
// ============================================================================

localparam logic [15:0] FEC_REG_CTRL = 16'h0208;
localparam logic [15:0] FEC_REG_STATUS = 16'h020C;
localparam logic [15:0] FEC_REG_CORRECTED = 16'h0210;
localparam logic [15:0] FEC_REG_UNCORRECTABLE = 16'h0214;
localparam logic [15:0] FEC_REG_LANE0 = 16'h0218;
localparam logic [31:0] FEC_CTRL_RESET = 32'h0000_4000;
localparam logic [31:0] FEC_CTRL_REQUEST = 32'h0000_0001;

// A wire error shows in the counters after the wire delay at the largest
// skew, the deskew buffer, the decoder and the counter registers, all well
// inside this many cycles
localparam int FEC_SETTLE = 400;

localparam int FEC_NO_LANE = 31;
localparam int FEC_NONE = -2;
localparam int FEC_PARITY = -1;

// Gap between aimed errors, longer than a replay round trip
localparam int FEC_AIM_GAP = 1_500;

// Parity lane of direction A to B at full width with every lane good
localparam int FEC_MOVE_LANE = NUM_DATA_LANES;

typedef struct {
  bit ok;
  bit half;
  bit fec;
  int parity;
  int map[NUM_DATA_LANES];
} fec_map_t;

// FEC_CTRL.REQUEST of each die, as last written by the tests
bit fec_request_of[2];

// Counts seen in the counter checks, taken by the cover block
bit cov_fec_corrected;
bit cov_fec_uncorrectable;

// --------------------------------------------------------------------------
// Encoder examples
// --------------------------------------------------------------------------
// Rows of the example table in the Lane FEC chapter, section Code
function automatic void fec_check_examples();
  data_words_t        words;
  word_t              parity;
  logic        [15:0] checks [6];
  bit                 half   [6];
  checks = '{16'h0302, 16'h0020, 16'h7161, 16'hBFBF, 16'h9898, 16'hE9E8};
  half   = '{1'b0, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0};
  for (int row = 0; row < 6; row++) begin
    words = '0;
    for (int k = 0; k < 2 * NUM_DATA_LANES; k++) begin
      logic [7:0] symbol;
      case (row)
        0:       symbol = (k == 0) ? 8'h01 : 8'h00;
        1, 2:    symbol = 8'(k + 1);
        3, 4:    symbol = 8'hFF;
        default: symbol = (k == 2 * NUM_DATA_LANES - 1) ? 8'h01 : 8'h00;
      endcase
      // Codeword 0 only, codeword 1 stays zero and must give zero checks
      words[k/2][16*(k%2)+:8] = symbol;
    end
    parity = u_channel.fec_encode(words, half[row]);
    tb_check(
        {parity[23:16], parity[7:0]} == checks[row] && parity[31:24] == '0 && parity[15:8] == '0,
        $sformatf(
        "FEC example %0d: check bytes %02h, %02h, expected %02h, %02h",
        row,
        parity[7:0],
        parity[23:16],
        checks[row][7:0],
        checks[row][15:8]
        ));
  end

  // First row again in codeword 1
  words          = '0;
  words[0][8+:8] = 8'h01;
  parity         = u_channel.fec_encode(words, 1'b0);
  tb_check(parity == 32'h0300_0200, $sformatf(
           "FEC example in codeword 1: parity word %08h, expected 03000200", parity));
endfunction

function automatic bit fec_listed(input int lane, input int lanes[$]);
  foreach (lanes[i]) if (lanes[i] == lane) return 1'b1;
  return 1'b0;
endfunction

// --------------------------------------------------------------------------
// Maps with FEC
// --------------------------------------------------------------------------
function automatic void fec_expected_map(input phy_mask_t good, input bit request,
                                         output fec_map_t expected);
  int first;
  int next;
  int data  [$];
  expected.ok     = 1'b1;
  expected.half   = 1'b0;
  expected.fec    = 1'b0;
  expected.parity = FEC_NO_LANE;
  foreach (expected.map[i]) expected.map[i] = FEC_NO_LANE;

  first = -1;
  if ($countones(good[8:0]) >= NUM_HALF_LANES) first = 0;
  else if ($countones(good[17:9]) >= NUM_HALF_LANES) first = 9;
  if (first >= 0) begin
    for (int p = first; p <= first + 8; p++)
    if (good[p] && data.size() < NUM_HALF_LANES) data.push_back(p);
  end

  // Full width with FEC
  if (request && $countones(good) > NUM_DATA_LANES) begin
    next = 0;
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      if (!good[p]) continue;
      if (next < NUM_DATA_LANES) expected.map[next] = p;
      else if (next == NUM_DATA_LANES) expected.parity = p;
      next++;
    end
    expected.fec = 1'b1;
    return;
  end

  // Half width with FEC
  if (request && first >= 0) begin
    foreach (data[i]) expected.map[i] = data[i];
    if (good[8] && !fec_listed(8, data)) expected.parity = 8;
    else if (good[17] && !fec_listed(17, data)) expected.parity = 17;
    if (expected.parity != FEC_NO_LANE) begin
      expected.half = 1'b1;
      expected.fec  = 1'b1;
      return;
    end
    foreach (expected.map[i]) expected.map[i] = FEC_NO_LANE;
  end

  if ($countones(good) >= NUM_DATA_LANES) begin
    next = 0;
    for (int p = 0; p < NUM_PHY_LANES; p++)
    if (good[p] && next < NUM_DATA_LANES) expected.map[next++] = p;
    return;
  end
  if (first >= 0) begin
    expected.half = 1'b1;
    foreach (data[i]) expected.map[i] = data[i];
    return;
  end
  expected.ok = 1'b0;
endfunction

function automatic string fec_map_name(input fec_map_t m);
  if (!m.ok) return "no map";
  if (m.fec) return $sformatf("%s width with FEC on %0d", m.half ? "half" : "full", m.parity);
  return m.half ? "half width" : "full width";
endfunction

// Maps, widths and FEC state of each direction from both of its ends and
// from the flit monitor. request[dir] is the request of the receiver of dir.
task automatic fec_check_maps(input phy_mask_t good[2], input bit request[2],
                              output fec_map_t expected[2]);
  logic [31:0] data;
  logic [15:0] base;
  int          field;
  int          mon_parity;
  for (int dir = 0; dir < 2; dir++) begin
    fec_expected_map(good[dir], request[dir], expected[dir]);
    tb_check(expected[dir].ok, $sformatf("dir %0d: good lanes %b give no map", dir, good[dir]));
    for (int side = 0; side < 2; side++) begin
      base = (side == 0) ? REG_TX_MAP0 : REG_RX_MAP0;
      for (int n = 0; n < 4; n++) begin
        read_reg(side == 0 ? dir : 1 - dir, base + 16'(4 * n), data);
        for (int k = 0; k < 4; k++) begin
          field = expected[dir].map[4*n+k];
          if (expected[dir].half && expected[dir].fec && 4 * n + k == NUM_HALF_LANES) begin
            field = expected[dir].parity;
          end
          tb_check(int'(data[8*k+:5]) == field, $sformatf(
                   "dir %0d: %s map of logical lane %0d is %0d, expected %0d (%s)",
                   dir,
                   side == 0 ? "transmit" : "receive",
                   4 * n + k,
                   data[8*k+:5],
                   field,
                   fec_map_name(
                       expected[dir]
                   )
                   ));
          tb_check(
              data[8*k+5] == 1'b0, $sformatf(
              "dir %0d: MODULE of logical lane %0d is 1 in the single-module build", dir, 4 * n + k
              ));
        end
      end
    end
    check_width_regs(dir, expected[dir].half, expected[dir].fec);
    read_reg(dir, REG_LINK_STATUS, data);
    tb_check(data[5] == expected[dir].half, $sformatf(
             "dir %0d: TX_HALF reads %0b, expected %0b", dir, data[5], expected[dir].half));
    read_reg(1 - dir, REG_LINK_STATUS, data);
    tb_check(data[6] == expected[dir].half, $sformatf(
             "dir %0d: RX_HALF reads %0b, expected %0b", dir, data[6], expected[dir].half));

    read_reg(dir, FEC_REG_STATUS, data);
    tb_check(
        data[0] == expected[dir].fec && int'(data[12:8]) == expected[dir].parity &&
                 data[2] == request[dir],
        $sformatf(
        "dir %0d: transmitter FEC_STATUS reads %08h, expected TX_ON %0b TX_PARITY %0d PARTNER_REQUEST %0b",
        dir,
        data,
        expected[dir].fec,
        expected[dir].parity,
        request[dir]
        ));
    read_reg(1 - dir, FEC_REG_STATUS, data);
    tb_check(data[1] == expected[dir].fec && int'(data[20:16]) == expected[dir].parity, $sformatf(
             "dir %0d: receiver FEC_STATUS reads %08h, expected RX_ON %0b RX_PARITY %0d",
             dir,
             data,
             expected[dir].fec,
             expected[dir].parity
             ));

    // The monitor locks on the lanes that carry the markers
    mon_parity = u_channel.mon[dir].fec ? u_channel.mon[dir].parity : FEC_NO_LANE;
    tb_check(
        u_channel.mon[dir].width == (expected[dir].half ? NUM_HALF_LANES : NUM_DATA_LANES) &&
                 u_channel.mon[dir].fec == expected[dir].fec && mon_parity == expected[dir].parity,
        $sformatf(
        "dir %0d: markers on %0d data lanes, FEC %0b, parity lane %0d; expected %s",
        dir,
        u_channel.mon[dir].width,
        u_channel.mon[dir].fec,
        mon_parity,
        fec_map_name(
            expected[dir]
        )
        ));
    for (int i = 0; i < u_channel.mon[dir].width; i++) begin
      tb_check(u_channel.mon[dir].phys[i] == expected[dir].map[i], $sformatf(
               "dir %0d: logical lane %0d has markers on lane %0d, expected %0d",
               dir,
               i,
               u_channel.mon[dir].phys[i],
               expected[dir].map[i]
               ));
    end
    $display("RESULT fec_map dir %0d: %s (good lanes %b, request %0b)", dir, fec_map_name(
             expected[dir]), good[dir], request[dir]);
  end
endtask

// --------------------------------------------------------------------------
// Requests and counters
// --------------------------------------------------------------------------
task automatic fec_request(input int d, input bit on);
  bit error;
  env.apb[d].write(FEC_REG_CTRL, FEC_CTRL_RESET | (on ? FEC_CTRL_REQUEST : 32'h0), error);
  tb_check(!error, $sformatf("die %0d: FEC_CTRL write ended in PSLVERR", d));
  fec_request_of[d] = on;
endtask

// Request of the receiver of each direction
function automatic void fec_requests(output bit request[2]);
  request[0] = fec_request_of[1];
  request[1] = fec_request_of[0];
endfunction

// The counters of direction dir are kept by its receiver, die 1 - dir, and
// cleared by these reads
task automatic fec_read_counters(input int dir, output longint unsigned corrected,
                                 output longint unsigned uncorrectable,
                                 output longint unsigned lanes[NUM_PHY_LANES]);
  logic [31:0] data;
  read_reg(1 - dir, FEC_REG_CORRECTED, data);
  corrected = data;
  read_reg(1 - dir, FEC_REG_UNCORRECTABLE, data);
  uncorrectable = data;
  for (int p = 0; p < NUM_PHY_LANES; p++) begin
    read_reg(1 - dir, FEC_REG_LANE0 + 16'(4 * p), data);
    lanes[p] = data;
  end
endtask

// Opens a window: counters cleared by a read and the error log started
// afresh. No error may be injected in the FEC_SETTLE cycles before.
task automatic fec_window_start(input int dir);
  longint unsigned corrected;
  longint unsigned uncorrectable;
  longint unsigned lanes         [NUM_PHY_LANES];
  fec_read_counters(dir, corrected, uncorrectable, lanes);
  u_channel.error_log_clear(dir);
  u_channel.error_log_start(dir);
endtask

// Closes a window: after FEC_SETTLE quiet cycles the counters read over APB
// must equal the prediction from the error log. A new window starts.
task automatic fec_check(input int dir, input string label, output longint unsigned corrected,
                         output longint unsigned uncorrectable);
  longint unsigned lanes       [NUM_PHY_LANES];
  longint unsigned want_corr;
  longint unsigned want_uncorr;
  longint unsigned want_lanes  [NUM_PHY_LANES];
  longint          cycles      [            $];
  int              error_lanes [            $];
  int              error_bits  [            $];
  wait_cycles(FEC_SETTLE);
  fec_read_counters(dir, corrected, uncorrectable, lanes);
  u_channel.fec_predict(dir, want_corr, want_uncorr, want_lanes);
  u_channel.error_log(dir, cycles, error_lanes, error_bits);
  u_channel.error_log_clear(dir);
  tb_check(corrected == want_corr && uncorrectable == want_uncorr, $sformatf(
           "%s dir %0d: FEC_CORRECTED %0d FEC_UNCORRECTABLE %0d, predicted %0d and %0d from %0d bit errors",
           label,
           dir,
           corrected,
           uncorrectable,
           want_corr,
           want_uncorr,
           cycles.size()
           ));
  for (int p = 0; p < NUM_PHY_LANES; p++) begin
    tb_check(
        lanes[p] == want_lanes[p], $sformatf(
        "%s dir %0d: FEC_LANE%0d reads %0d, predicted %0d", label, dir, p, lanes[p], want_lanes[p]
        ));
  end
  $display("RESULT fec_counters %s dir %0d: %0d bit errors, corrected %0d, uncorrectable %0d",
           label, dir, cycles.size(), corrected, uncorrectable);
  if (corrected > 0) cov_fec_corrected = 1'b1;
  if (uncorrectable > 0) cov_fec_uncorrectable = 1'b1;
endtask

// --------------------------------------------------------------------------
// Test steps
// --------------------------------------------------------------------------
// Requests written as soon as both dies leave reset, well before lane repair
task automatic fec_setup(input bit request_a, input bit request_b);
  while (!(env.st[0].rst_pre && env.st[1].rst_pre)) @(posedge clk);
  if (request_a) fec_request(0, 1'b1);
  if (request_b) fec_request(1, 1'b1);
endtask

task automatic fec_maps_now(input phy_mask_t good[2], output fec_map_t expected[2]);
  bit request[2];
  fec_requests(request);
  fec_check_maps(good, request, expected);
endtask

// Random bit errors on the wire of dir for a while, then the counters
task automatic fec_ber_window(input int dir, input real rate, input int cycles, input string label,
                              output longint unsigned corrected,
                              output longint unsigned uncorrectable);
  fec_window_start(dir);
  u_channel.set_ber(dir, rate);
  wait_cycles(cycles);
  u_channel.set_ber(dir, 0.0);
  fec_check(dir, label, corrected, uncorrectable);
endtask

task automatic fec_clear_link_counters();
  for (int d = 0; d < 2; d++) link_clear_counters(d);
endtask

task automatic fec_expect_no_retrain(input string when);
  logic [31:0] data;
  for (int d = 0; d < 2; d++) begin
    read_reg(d, REG_RETRAIN, data);
    tb_check(data == 0, $sformatf("die %0d: RETRAIN reads %0d %s", d, data, when));
    read_reg(d, REG_LINK_DOWN, data);
    tb_check(data == 0, $sformatf("die %0d: LINK_DOWN reads %0d %s", d, data, when));
  end
endtask

task automatic fec_expect_parity_checked(input fec_map_t expected[2]);
  for (int dir = 0; dir < 2; dir++) begin
    if (expected[dir].fec) begin
      tb_check(u_channel.mon_parity_words[dir] > 0, $sformatf(
               "dir %0d: no parity lane word was checked with FEC in effect", dir));
    end
    $display("RESULT fec_parity_words dir %0d: %0d checked", dir, u_channel.mon_parity_words[dir]);
  end
endtask

// --------------------------------------------------------------------------
// FEC in both directions, in one, and at half width
// --------------------------------------------------------------------------
// Random bit errors under traffic: every count read back equals the
// prediction, and the scoreboard sees everything delivered once
task automatic test_fec_ber(input bit request_a, input bit request_b, input bit half);
  int              dead          [2] [3];
  phy_mask_t       good          [2];
  fec_map_t        expected      [2];
  longint unsigned corrected;
  longint unsigned uncorrectable;
  good = '{default: '1};
  dead = '{'{2, 9, 15}, '{0, 3, 5}};
  wait_configured();
  if (half) begin
    for (int dir = 0; dir < 2; dir++) begin
      for (int i = 0; i < 3; i++) begin
        u_channel.set_lane_dead(dir, dead[dir][i]);
        good[dir][dead[dir][i]] = 1'b0;
      end
    end
  end
  fec_setup(request_a, request_b);
  wait_link_up();
  env.watch_stall = 1'b1;
  wait_cycles(500);
  fec_maps_now(good, expected);
  fec_clear_link_counters();
  fork
    traffic(1_000_000, 1_000_000, 1_000_000);
    begin
      wait_cycles(1_000);
      for (int dir = 0; dir < 2; dir++) begin
        // A direction without FEC gets only a few errors, each a CRC error
        fec_ber_window(dir, expected[dir].fec ? 2.0e-5 : 1.0e-6, 6_000, "ber", corrected,
                       uncorrectable);
        if (expected[dir].fec) begin
          tb_check(corrected > 0, $sformatf("dir %0d: no codeword corrected under errors", dir));
        end else begin
          tb_check(corrected == 0 && uncorrectable == 0, $sformatf(
                   "dir %0d: FEC counts %0d and %0d without FEC", dir, corrected, uncorrectable));
        end
      end
      wait_cycles(1_000);
      fec_expect_no_retrain("after random bit errors");
      fec_expect_parity_checked(expected);
      gen_stop = 1'b1;
    end
  join
endtask

// --------------------------------------------------------------------------
// Aimed errors
// --------------------------------------------------------------------------
// Single bits on the parity lane, then bursts of up to 9 adjacent bits on
// one data lane word, all corrected without a CRC error
task automatic test_fec_corrected();
  phy_mask_t              good          [2];
  fec_map_t               expected      [2];
  longint unsigned        corrected;
  longint unsigned        uncorrectable;
  logic            [31:0] data;
  int                     lane;
  int                     length;
  int                     first;
  good = '{default: '1};
  fec_setup(1'b1, 1'b1);
  wait_link_up();
  env.watch_stall = 1'b1;
  wait_cycles(500);
  fec_maps_now(good, expected);
  fec_clear_link_counters();
  fork
    traffic(1_000_000, 1_000_000, 1_000_000);
    begin
      wait_cycles(1_000);
      for (int dir = 0; dir < 2; dir++) begin
        fec_window_start(dir);
        for (int i = 0; i < 16; i++) begin
          u_channel.fec_aim(dir, FEC_PARITY, word_t'(1) << $urandom_range(WORD_W - 1), FEC_NONE,
                            '0);
          wait_cycles(200);
        end
        fec_check(dir, "parity_bits", corrected, uncorrectable);
        tb_check(corrected == 16 && uncorrectable == 0, $sformatf(
                 "dir %0d: %0d corrected and %0d uncorrectable for 16 parity lane bits",
                 dir,
                 corrected,
                 uncorrectable
                 ));

        for (int i = 0; i < 16; i++) begin
          lane   = $urandom_range(NUM_DATA_LANES - 1);
          length = $urandom_range(9, 2);
          first  = $urandom_range(WORD_W - length);
          u_channel.fec_aim(dir, lane, word_t'((64'(1) << length) - 1) << first, FEC_NONE, '0);
          wait_cycles(200);
        end
        fec_check(dir, "bursts", corrected, uncorrectable);
        tb_check(uncorrectable == 0 && corrected >= 16, $sformatf(
                 "dir %0d: %0d corrected and %0d uncorrectable for 16 bursts",
                 dir,
                 corrected,
                 uncorrectable
                 ));
      end
      for (int d = 0; d < 2; d++) begin
        tb_check(u_channel.fec_aim_hits[1-d] == 32, $sformatf(
                 "dir %0d: %0d of 32 aimed errors made", 1 - d, u_channel.fec_aim_hits[1-d]));
        read_reg(d, REG_CRC_ERR, data);
        tb_check(data == 0, $sformatf("die %0d: CRC_ERR reads %0d after corrected errors", d, data
                 ));
      end
      fec_expect_no_retrain("after corrected errors");
      fec_expect_parity_checked(expected);
      gen_stop = 1'b1;
    end
  join
endtask

// Two byte errors in one codeword: the flit is dropped as a CRC error and
// replayed, and the scoreboard finds nothing lost or duplicated
task automatic test_fec_double();
  phy_mask_t              good          [2];
  fec_map_t               expected      [2];
  longint unsigned        corrected;
  longint unsigned        uncorrectable;
  longint unsigned        replays       [2];
  logic            [31:0] data;
  int                     lane_a;
  int                     lane_b;
  int                     byte_a;
  good = '{default: '1};
  fec_setup(1'b1, 1'b1);
  wait_link_up();
  env.watch_stall = 1'b1;
  wait_cycles(500);
  fec_maps_now(good, expected);
  fec_clear_link_counters();
  fork
    traffic(1_000_000, 1_000_000, 1_000_000);
    begin
      wait_cycles(1_000);
      for (int dir = 0; dir < 2; dir++) begin
        replays[dir] = u_channel.mon_replays[dir];
        fec_window_start(dir);
        for (int i = 0; i < 6; i++) begin
          // Same codeword: bytes of equal parity, on two lanes or one
          lane_a = $urandom_range(NUM_DATA_LANES - 1);
          lane_b = (i % 3 == 0) ? FEC_PARITY : $urandom_range(NUM_DATA_LANES - 1);
          byte_a = $urandom_range(1);
          if (lane_b == lane_a) begin
            u_channel.fec_aim(
                dir, lane_a,
                word_t'(32'h0000_0001) << (8 * byte_a) | word_t'(32'h0001_0000) << (8 * byte_a),
                FEC_NONE, '0);
          end else begin
            u_channel.fec_aim(dir, lane_a, word_t'(32'h0000_0080) << (8 * byte_a), lane_b,
                              word_t'(32'h0000_0004) << (8 * byte_a));
          end
          wait_cycles(FEC_AIM_GAP);
        end
        fec_check(dir, "double", corrected, uncorrectable);
        tb_check(corrected + uncorrectable == 6, $sformatf(
                 "dir %0d: %0d corrected and %0d uncorrectable for 6 double errors",
                 dir,
                 corrected,
                 uncorrectable
                 ));
        read_reg(1 - dir, REG_CRC_ERR, data);
        tb_check(data == 6, $sformatf(
                 "dir %0d: CRC_ERR of the receiver reads %0d for 6 double errors", dir, data));
        tb_check(u_channel.mon_replays[dir] > replays[dir], $sformatf(
                 "dir %0d: no replay after the double errors", dir));
      end
      fec_expect_no_retrain("after double errors");
      gen_stop = 1'b1;
    end
  join
endtask

// --------------------------------------------------------------------------
// Lane repair with FEC
// --------------------------------------------------------------------------
// A lane of direction A to B dies under traffic, and the retrain keeps FEC
// at full width on the 17 good lanes
task automatic test_fec_lane_death();
  phy_mask_t              good    [2];
  fec_map_t               expected[2];
  logic            [31:0] data;
  longint unsigned        bytes   [2];
  good = '{default: '1};
  saturate();
  cfg.max_len = 63;
  fec_setup(1'b1, 1'b1);
  wait_link_up();
  env.watch_stall = 1'b1;
  wait_cycles(500);
  fec_maps_now(good, expected);
  fec_clear_link_counters();
  fork
    saturate_traffic();
    begin
      wait_cycles(3_000);
      kill_lane(cfg.dead_lane, good);
      fec_maps_now(good, expected);
      tb_check(expected[0].fec && !expected[0].half, "17 good lanes do not give FEC at full width");
      for (int d = 0; d < 2; d++) begin
        read_reg(d, REG_RETRAIN, data);
        tb_check(data >= 1, $sformatf("die %0d: RETRAIN reads %0d after a lane died", d, data));
        read_reg(d, REG_LINK_DOWN, data);
        tb_check(data == 0, $sformatf("die %0d: LINK_DOWN reads %0d after the repair", d, data));
        bytes[d] = user_bytes(d);
      end
      wait_cycles(4_000);
      for (int d = 0; d < 2; d++) begin
        tb_check(user_bytes(d) > bytes[d], $sformatf(
                 "dir %0d: nothing delivered in 4,000 cycles after the repair", d));
      end
      fec_expect_parity_checked(expected);
      gen_stop = 1'b1;
    end
  join
endtask

// Lanes 3 and 12 dead in both directions from the start: half width with
// FEC on lanes 0 to 2 and 4 to 8, parity lane 17
task automatic test_fec_two_dead();
  phy_mask_t       good          [2];
  fec_map_t        expected      [2];
  longint unsigned corrected;
  longint unsigned uncorrectable;
  good = '{default: '1};
  wait_configured();
  for (int dir = 0; dir < 2; dir++) begin
    u_channel.set_lane_dead(dir, 3);
    u_channel.set_lane_dead(dir, 12);
    good[dir][3]  = 1'b0;
    good[dir][12] = 1'b0;
  end
  fec_setup(1'b1, 1'b1);
  wait_link_up();
  env.watch_stall = 1'b1;
  wait_cycles(500);
  fec_maps_now(good, expected);
  for (int dir = 0; dir < 2; dir++) begin
    tb_check(expected[dir].half && expected[dir].fec && expected[dir].parity == 17, $sformatf(
             "dir %0d: lanes 3 and 12 dead give %s", dir, fec_map_name(expected[dir])));
  end
  fec_clear_link_counters();
  fork
    traffic(1_000_000, 1_000_000, 1_000_000);
    begin
      wait_cycles(1_000);
      for (int dir = 0; dir < 2; dir++) begin
        fec_window_start(dir);
        for (int i = 0; i < 8; i++) begin
          u_channel.fec_aim(dir, (i == 0) ? FEC_PARITY : $urandom_range(NUM_HALF_LANES - 1),
                            word_t'(1) << $urandom_range(WORD_W - 1), FEC_NONE, '0);
          wait_cycles(200);
        end
        fec_check(dir, "two_dead", corrected, uncorrectable);
        tb_check(corrected == 8 && uncorrectable == 0, $sformatf(
                 "dir %0d: %0d corrected and %0d uncorrectable for 8 single bits at half width",
                 dir,
                 corrected,
                 uncorrectable
                 ));
      end
      fec_expect_parity_checked(expected);
      gen_stop = 1'b1;
    end
  join
endtask

// --------------------------------------------------------------------------
// Mode changes at a retrain
// --------------------------------------------------------------------------
// Requests set under saturated traffic and a software retrain turns FEC
// on with flits outstanding, and clearing them and a second retrain turns
// it off again, with no link-down and nothing lost
// Data flits of dir sent and not yet acknowledged on the wire
function automatic int fec_outstanding(input int dir);
  if (!u_channel.mon[dir].seq_known) return 0;
  return (u_channel.mon[dir].next_new - 1 - u_channel.mon[dir].acked) & 255;
endfunction

task automatic fec_retrain(input int d, input string what);
  int unsigned falls;
  bit          error;
  int          outstanding[2];
  falls = env.st[d].link_falls;
  env.apb[d].write(REG_CTRL, sel_ctrl(d) | CTRL_SW_RETRAIN, error);
  tb_check(!error, "CTRL write refused");
  while (env.st[d].link_falls == falls && g_cycle < cfg.max_cycles) @(posedge clk);
  for (int dir = 0; dir < 2; dir++) outstanding[dir] = fec_outstanding(dir);
  tb_check(outstanding[0] + outstanding[1] > 0, $sformatf(
           "no flit outstanding at the retrain that turns FEC %s", what));
  $display("RESULT fec_mode_change: FEC %s with %0d and %0d flits outstanding", what,
           outstanding[0], outstanding[1]);
  wait_link_up();
  wait_cycles(500);
endtask

task automatic test_fec_mode_change();
  phy_mask_t        good    [2];
  fec_map_t         expected[2];
  logic      [31:0] data;
  good = '{default: '1};
  saturate();
  cfg.max_len = 63;
  wait_link_up();
  env.watch_stall = 1'b1;
  wait_cycles(500);
  fec_maps_now(good, expected);
  fec_clear_link_counters();
  fork
    saturate_traffic();
    begin
      wait_cycles(3_000);
      fec_request(0, 1'b1);
      fec_request(1, 1'b1);
      fec_retrain(0, "on");
      fec_maps_now(good, expected);
      for (int dir = 0; dir < 2; dir++) begin
        tb_check(expected[dir].fec, $sformatf("dir %0d: FEC not expected after the retrain", dir));
      end
      wait_cycles(3_000);

      fec_request(0, 1'b0);
      fec_request(1, 1'b0);
      fec_retrain(1, "off");
      fec_maps_now(good, expected);
      for (int d = 0; d < 2; d++) begin
        read_reg(d, REG_RETRAIN, data);
        tb_check(data >= 1, $sformatf("die %0d: RETRAIN reads %0d after two retrains", d, data));
        read_reg(d, REG_LINK_DOWN, data);
        tb_check(data == 0, $sformatf("die %0d: LINK_DOWN reads %0d after the retrains", d, data));
      end
      wait_cycles(3_000);
      gen_stop = 1'b1;
    end
  join
endtask

// --------------------------------------------------------------------------
// Idle, eye-copy move and reset with FEC
// --------------------------------------------------------------------------
task automatic test_fec_idle();
  phy_mask_t good    [2];
  fec_map_t  expected[2];
  bit        reached;
  good = '{default: '1};
  fec_setup(1'b1, 1'b1);
  for (int round = 0; round < 4; round++) begin
    if (round == 0) begin
      wait_link_up();
      wait_cycles(500);
      fec_maps_now(good, expected);
    end
    env.watch_stall = 1'b1;
    idle_wait_both(IDLE_ENTRY_LIMIT, reached);
    tb_check(reached, $sformatf("round %0d: both directions not idle with FEC", round));
    for (int d = 0; d < 2; d++) idle_push_one(d, (round % 2 == 0) ? 0 : 3);
    for (int d = 0; d < 2; d++) idle_wait_tx(d, 1'b0, 0, IDLE_EXIT_BOUND, reached);
    idle_drain();
    for (int d = 0; d < 2; d++) idle_check_cause(d, PX_CHUNK, "after a request woke both dies");
  end
  for (int dir = 0; dir < 2; dir++) begin
    tb_check(u_channel.mon_exits_done[dir] >= 4, $sformatf(
             "dir %0d: %0d exits completed with FEC", dir, u_channel.mon_exits_done[dir]));
  end
  fec_maps_now(good, expected);
  fec_expect_no_retrain("after idle with FEC");
  fec_expect_parity_checked(expected);
  for (int d = 0; d < 2; d++) idle_read_counters(d);
endtask

// The parity lane of direction A to B (lane 16) drifts toward the end of
// the code range and moves to the eye copy 64 codes lower, as in the drift
// retrain test, with FEC in effect and no retrain
task automatic test_fec_move();
  phy_mask_t        good    [            2];
  fec_map_t         expected[            2];
  logic      [31:0] data;
  longint           start;
  int               moves   [NUM_PHY_LANES];
  int               fails   [NUM_PHY_LANES];
  good = '{default: '1};
  wait_configured();
  u_channel.set_eye(0, FEC_MOVE_LANE, 30, 40);
  fec_setup(1'b1, 1'b1);
  wait_link_up();
  env.watch_stall = 1'b1;
  wait_cycles(500);
  fec_maps_now(good, expected);
  tb_check(expected[0].parity == FEC_MOVE_LANE,
           "the parity lane of direction A to B is not lane 16");
  for (int d = 0; d < 2; d++) begin
    link_clear_counters(d);
    move_read(d, moves, fails);
  end
  move_clear();
  move_watch = 1'b1;
  fork
    traffic(1_000_000, 1_000_000, 1_000_000);
    begin
      wait_cycles(2_000);
      u_channel.set_drift(0, FEC_MOVE_LANE, 2_048, 1);
      start = g_cycle;
      while (move_down[0][FEC_MOVE_LANE] == 0 && env.st[1].link_up && g_cycle - start < 80_000) begin
        @(posedge clk);
      end
      u_channel.set_drift(0, FEC_MOVE_LANE, 0, 0);
      tb_check(move_down[0][FEC_MOVE_LANE] == 1,
               "the parity lane did not move with its eye drifting");
      $display("RESULT fec_move: lane %0d moved %0d cycles after the drift started", FEC_MOVE_LANE,
               g_cycle - start);
      wait_cycles(4_000);
      move_watch = 1'b0;
      move_read(1, moves, fails);
      tb_check(moves[FEC_MOVE_LANE] == 1 && fails[FEC_MOVE_LANE] == 0, $sformatf(
               "die 1 lane %0d: LANE_MOVE reads %0d moves and %0d failed",
               FEC_MOVE_LANE,
               moves[FEC_MOVE_LANE],
               fails[FEC_MOVE_LANE]
               ));
      fec_expect_no_retrain("after the move");
      for (int d = 0; d < 2; d++) begin
        read_reg(d, REG_CRC_ERR, data);
        tb_check(data == 0, $sformatf("die %0d: CRC_ERR reads %0d after the move", d, data));
      end
      fec_maps_now(good, expected);
      fec_expect_parity_checked(expected);
      gen_stop = 1'b1;
    end
  join
endtask

// Reset of one die in mid-traffic with FEC on. The FEC_CTRL write that
// sets the request again is the access in the first cycle after reset.
task automatic test_fec_reset(input int die);
  int                  partner;
  phy_mask_t           good    [2];
  fec_map_t            expected[2];
  logic         [31:0] data;
  hsd_tb_apb_op        op;
  partner = 1 - die;
  good    = '{default: '1};
  fec_setup(1'b1, 1'b1);
  wait_link_up();
  env.watch_stall = 1'b1;
  wait_cycles(500);
  fec_maps_now(good, expected);
  loss_start();
  fork
    traffic(1_000_000, 1_000_000, 1_000_000);
    begin
      wait_cycles(3_000);
      env.start_reset(die, 32);
      while (env.st[die].rst_pre) @(posedge clk);
      op = new(1'b1, FEC_REG_CTRL, FEC_CTRL_RESET | FEC_CTRL_REQUEST);
      env.apb[die].first_ops.push_back(op);
      op = new(1'b0, FEC_REG_CTRL, FEC_CTRL_RESET | FEC_CTRL_REQUEST);
      env.apb[die].first_ops.push_back(op);
      env.apb[die].first_armed = 1'b1;
      while (!env.st[die].rst_pre) @(posedge clk);
      wait_cycles(8);
      tb_check(env.apb[die].first_done, "no APB access in the first cycle after reset");
      wait_link_up();
      wait_cycles(500);
      read_reg(partner, REG_LINK_DOWN, data);
      tb_check(data >= 1, $sformatf(
               "die %0d: LINK_DOWN reads %0d after the partner's reset", partner, data));
      fec_maps_now(good, expected);
      for (int dir = 0; dir < 2; dir++) begin
        tb_check(expected[dir].fec, $sformatf("dir %0d: FEC not in effect after the reset", dir));
      end
      wait_cycles(4_000);
      gen_stop = 1'b1;
    end
  join
endtask

task automatic fec_dispatch(input string name, output bit known);
  known = 1'b1;
  case (name)
    "fec_both":        test_fec_ber(1'b1, 1'b1, 1'b0);
    "fec_one_way":     test_fec_ber(1'b0, 1'b1, 1'b0);
    "fec_half":        test_fec_ber(1'b1, 1'b1, 1'b1);
    "fec_corrected":   test_fec_corrected();
    "fec_double":      test_fec_double();
    "fec_lane_death":  test_fec_lane_death();
    "fec_two_dead":    test_fec_two_dead();
    "fec_mode_change": test_fec_mode_change();
    "fec_move":        test_fec_move();
    "fec_reset_a":     test_fec_reset(0);
    "fec_reset_b":     test_fec_reset(1);
    "fec_idle": begin
      idle_init();
      hold_init();
      idle_watch = 1'b1;
      fork
        idle_observer();
      join_none
      test_fec_idle();
    end
    default:           known = 1'b0;
  endcase
endtask
