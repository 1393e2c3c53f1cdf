-- ============================================================================
-- hsd_replay_pipe.m : cycle model of the replay pipeline
-- ============================================================================

-- Scaled from the design: 4 sequence numbers for 256, a window of 2 for 64,
-- 2 buffer slots indexed by the low sequence bit for 64 by seq[5:0], and
-- 2 beats per flit for 4. In the bonded build a beat here is a beat pair,
-- one beat in each bank. BEAT_GAPS at 1 lets the transmitter pause between
-- the beats of a flit as well, as at half width and on a bonded link of 16
-- or 8 lanes.

const
  SEQ_N     : 4;
  WIN       : 2;
  SLOTS     : 2;
  BEATS     : 2;
  ID_N      : 8;
  BEAT_GAPS : 0;

type
  seq_t  : 0..SEQ_N-1;
  id_t   : 0..ID_N-1;
  slot_t : 0..SLOTS-1;
  beat_t : 0..BEATS-1;
  cnt_t  : 0..SEQ_N-1;
  mode_t : enum {RP_NULL, RP_NEW, RP_REPLAY, RP_RETX};

var
  -- ------------------------------------------------------------------------
  -- hsd_replay registers
  -- ------------------------------------------------------------------------
  base_r       : seq_t;
  next_r       : seq_t;
  rp_r         : seq_t;
  inflight_r   : boolean;
  wr_seq_r     : seq_t;
  cur_mode_r   : mode_t;
  cur_seq_r    : seq_t;
  replay_req_r : boolean;
  mode_r       : mode_t;
  seq_r        : seq_t;
  seq_alt_r    : seq_t;

  -- retransmission queue, one entry
  rq_valid_r   : boolean;
  rq_seq_r     : seq_t;

  -- ack pipeline: A holds the received header, C the checked result
  a_valid_r     : boolean;
  a_ack_valid_r : boolean;
  a_ack_r       : seq_t;
  a_nak_r       : boolean;
  a_sel_r       : boolean;
  c_free_r      : boolean;
  c_base_r      : seq_t;
  c_nak_r       : boolean;
  c_rq_r        : boolean;
  c_rq_seq_r    : seq_t;

  -- buffer RAM, one ghost identity per beat
  ram : array [slot_t] of array [beat_t] of id_t;

  -- ------------------------------------------------------------------------
  -- Transmitter around the unit
  -- ------------------------------------------------------------------------
  pre_idx     : beat_t;
  tx_rp_id    : id_t;
  nb_valid    : boolean;
  nb_idx      : beat_t;
  nb_seq      : seq_t;
  new_id      : id_t;

  -- ghost identity of the flit at base_r, and whether any entry was freed
  base_id     : id_t;
  freed_any   : boolean;

  -- one flit in flight to the receiver
  ch_valid    : boolean;
  ch_good     : boolean;
  ch_seq      : seq_t;
  ch_id       : id_t;

  -- ------------------------------------------------------------------------
  -- Receiver and the header on its way back
  -- ------------------------------------------------------------------------
  rx_expect    : id_t;
  rx_ack_valid : boolean;
  rx_episode   : boolean;
  rx_nak_owed  : boolean;
  hdr_full      : boolean;
  hdr_ack_valid : boolean;
  hdr_ack       : seq_t;
  hdr_nak       : boolean;
  hdr_sel       : boolean;


-- ----------------------------------------------------------------------------
-- Functions and procedures
-- ----------------------------------------------------------------------------

function sdist(from_seq : seq_t; to_seq : seq_t) : cnt_t;
begin
  return (to_seq + SEQ_N - from_seq) % SEQ_N;
end;

function sinc(x : seq_t) : seq_t;
begin
  return (x + 1) % SEQ_N;
end;

function idist(from_id : id_t; to_id : id_t) : id_t;
begin
  return (to_id + ID_N - from_id) % ID_N;
end;

-- Shift every number so that base_r and base_id are 0. The unit only uses
-- differences of sequence numbers, so this keeps the wrap and removes copies
-- of each state that differ only by an offset.
procedure shift_seq(var x : seq_t; k : seq_t);
begin
  if !isundefined(x) then
    x := sdist(k, x);
  end;
end;

procedure shift_id(var x : id_t; k : id_t);
begin
  if !isundefined(x) then
    x := idist(k, x);
  end;
end;

procedure normalize();
var
  k   : seq_t;
  kid : id_t;
  old : array [slot_t] of array [beat_t] of id_t;
begin
  k := base_r;
  kid := base_id;
  if k != 0 | kid != 0 then
    shift_seq(base_r, k);
    shift_seq(next_r, k);
    shift_seq(rp_r, k);
    shift_seq(wr_seq_r, k);
    shift_seq(cur_seq_r, k);
    shift_seq(seq_r, k);
    shift_seq(seq_alt_r, k);
    shift_seq(rq_seq_r, k);
    shift_seq(a_ack_r, k);
    shift_seq(c_base_r, k);
    shift_seq(c_rq_seq_r, k);
    shift_seq(nb_seq, k);
    shift_seq(ch_seq, k);
    shift_seq(hdr_ack, k);
    shift_id(base_id, kid);
    shift_id(new_id, kid);
    shift_id(tx_rp_id, kid);
    shift_id(ch_id, kid);
    shift_id(rx_expect, kid);
    old := ram;
    for s : slot_t do
      ram[(s + SEQ_N - k % SLOTS) % SLOTS] := old[s];
    end;
    for s : slot_t do
      for b : beat_t do
        shift_id(ram[s][b], kid);
      end;
    end;
  end;
end;

function is_read(m : mode_t) : boolean;
begin
  return m = RP_REPLAY | m = RP_RETX;
end;

procedure rx_error();
begin
  if !rx_episode then
    rx_episode := true;
    rx_nak_owed := true;
  end;
end;

-- ----------------------------------------------------------------------------
-- Start state
-- ----------------------------------------------------------------------------

startstate "reset"
  base_r := 0;
  next_r := 0;
  rp_r := 0;
  inflight_r := false;
  undefine wr_seq_r;
  cur_mode_r := RP_NULL;
  undefine cur_seq_r;
  replay_req_r := false;
  mode_r := RP_NULL;
  seq_r := 0;
  seq_alt_r := 1;
  rq_valid_r := false;
  undefine rq_seq_r;
  a_valid_r := false;
  undefine a_ack_valid_r;
  undefine a_ack_r;
  undefine a_nak_r;
  undefine a_sel_r;
  c_free_r := false;
  undefine c_base_r;
  c_nak_r := false;
  c_rq_r := false;
  undefine c_rq_seq_r;
  undefine ram;
  pre_idx := 0;
  undefine tx_rp_id;
  nb_valid := false;
  undefine nb_idx;
  undefine nb_seq;
  new_id := 0;
  base_id := 0;
  freed_any := false;
  ch_valid := false;
  undefine ch_good;
  undefine ch_seq;
  undefine ch_id;
  rx_expect := 0;
  rx_ack_valid := false;
  rx_episode := false;
  rx_nak_owed := false;
  hdr_full := false;
  undefine hdr_ack_valid;
  undefine hdr_ack;
  undefine hdr_nak;
  undefine hdr_sel;
end;

-- ----------------------------------------------------------------------------
-- One clock cycle of hsd_replay and the transmitter
-- ----------------------------------------------------------------------------

-- The transmitter pauses between flits, and with BEAT_GAPS between beats.
-- The replay timer and the replay after a retrain have the same effect, so
-- one input stands for both and may fire whenever flits are outstanding.
ruleset do_pre : boolean; do_hdr : boolean; is_data : boolean;
        do_timeout : boolean do
  rule "cycle"
    (!do_pre -> (pre_idx = 0 | BEAT_GAPS = 1)) &
    (do_hdr -> hdr_full) &
    (is_data -> (nb_valid & nb_idx = BEATS - 1)) &
    (do_timeout -> sdist(base_r, next_r) > 0)
  ==>
  var
    flit_start   : boolean;
    new_end      : boolean;
    bump         : boolean;
    seq_now      : seq_t;
    b_free       : boolean;
    b_base       : seq_t;
    b_nak        : boolean;
    b_named      : seq_t;
    b_rq         : boolean;
    rq_valid_nxt : boolean;
    rq_seq_nxt   : seq_t;
    cur_mode_nxt : mode_t;
    base_nxt     : seq_t;
    skip         : boolean;
    trigger      : boolean;
    replay_start : boolean;
    replay_req_nxt : boolean;
    next_nxt     : seq_t;
    rp_nxt       : seq_t;
    inflight_nxt : boolean;
    rd_mode      : mode_t;
    rd_seq       : seq_t;
    ram_read     : boolean;
    cnt_nxt      : cnt_t;
    mode_nxt     : mode_t;
  begin
    flit_start := do_pre & pre_idx = 0;
    new_end := nb_valid & nb_idx = BEATS - 1;
    assert new_end -> inflight_r "new flit ends with none in flight";
    assert flit_start -> (!inflight_r | new_end)
      "new flit still open at the next flit start";
    bump := new_end & is_data;

    -- o_seq: a new flit that ends in the flit start cycle moves the number on.
    -- A null flit names the next new flit, so it takes the same bypass, or it
    -- would name the flit that has just ended.
    if bump & (mode_r = RP_NEW | mode_r = RP_NULL) then
      seq_now := seq_alt_r;
    else
      seq_now := seq_r;
    end;

    -- stage B reads the window pointers
    b_free := a_valid_r & a_ack_valid_r &
              sdist(base_r, a_ack_r) < sdist(base_r, next_r);
    if b_free then
      b_base := sinc(a_ack_r);
    else
      b_base := 0;
    end;
    b_nak := a_valid_r & a_nak_r & !a_sel_r;

    -- a selective NAK names the flit after its ack, or flit 0 before any ack
    if a_valid_r & a_nak_r & a_sel_r then
      if a_ack_valid_r then
        b_named := sinc(a_ack_r);
      else
        assert !freed_any "selective NAK without ack after a free";
        b_named := 0;
      end;
      b_rq := sdist(base_r, b_named) < sdist(base_r, next_r);
    else
      b_named := 0;
      b_rq := false;
    end;

    -- stage C writes them
    if c_free_r then
      freed_any := true;
      base_nxt := c_base_r;
      skip := sdist(base_r, c_base_r) > sdist(base_r, rp_r);
    else
      base_nxt := base_r;
      skip := false;
    end;

    trigger := c_nak_r | do_timeout;
    replay_start := flit_start & mode_r = RP_NULL & replay_req_r;
    replay_req_nxt := (replay_req_r & !replay_start) | trigger;

    -- retransmission queue: freed entries leave, a started one leaves, a
    -- go-back-N replay covers it
    rq_valid_nxt := rq_valid_r;
    if rq_valid_r then
      rq_seq_nxt := rq_seq_r;
    else
      rq_seq_nxt := 0;
    end;
    if rq_valid_r & c_free_r then
      if sdist(base_r, c_base_r) > sdist(base_r, rq_seq_r) then
        rq_valid_nxt := false;
      end;
    end;
    if flit_start & mode_r = RP_RETX then
      assert rq_valid_r & rq_seq_r = seq_now "retransmission not from the queue";
      rq_valid_nxt := false;
    end;
    if c_rq_r then
      assert sdist(base_nxt, c_rq_seq_r) < sdist(base_nxt, next_r)
        "retransmission queued for a flit not outstanding";
      if rq_valid_nxt then
        assert rq_seq_nxt = c_rq_seq_r "retransmission queue overflow";
      end;
      rq_valid_nxt := true;
      rq_seq_nxt := c_rq_seq_r;
    end;
    if replay_start then
      rq_valid_nxt := false;
    end;
    if !rq_valid_nxt then
      rq_seq_nxt := 0;
    end;

    if bump then
      next_nxt := sinc(next_r);
    else
      next_nxt := next_r;
    end;

    if replay_start then
      rp_nxt := base_nxt;
    elsif skip then
      rp_nxt := c_base_r;
    elsif flit_start & mode_r = RP_REPLAY then
      rp_nxt := sinc(rp_r);
    elsif bump & rp_r = next_r then
      rp_nxt := sinc(rp_r);
    else
      rp_nxt := rp_r;
    end;
    assert !(flit_start & is_read(mode_r) & bump)
      "replay flit starts while a new flit ends";

    inflight_nxt := (flit_start & mode_r = RP_NEW) | (inflight_r & !new_end);

    -- single-port buffer
    if pre_idx = 0 then
      rd_mode := mode_r;
      rd_seq := seq_now;
    elsif cur_mode_r = RP_NULL then
      rd_mode := RP_NULL;
      rd_seq := 0;
    else
      rd_mode := cur_mode_r;
      rd_seq := cur_seq_r;
    end;
    ram_read := do_pre & is_read(rd_mode);
    assert !(ram_read & nb_valid) "buffer read and written in one cycle";

    -- transmitter side of a replay beat
    if ram_read then
      if pre_idx = 0 then
        -- a replay flit starts only on an entry still in the window
        assert sdist(base_r, rd_seq) < sdist(base_r, next_r)
          "replay of an entry outside the window";
        tx_rp_id := (base_id + sdist(base_r, rd_seq)) % ID_N;
      end;
      -- An ack can free the flit while its later beats are read. The model
      -- drops freed data, the RAM keeps it, and nothing writes it meanwhile.
      if sdist(base_r, rd_seq) < sdist(base_r, next_r) then
        assert ram[rd_seq % SLOTS][pre_idx] = tx_rp_id "replayed beat corrupted";
      end;
    end;

    -- new beat written
    if nb_valid then
      ram[wr_seq_r % SLOTS][nb_idx] := new_id;
    end;

    -- new flit finished
    if bump then
      assert wr_seq_r = next_r "new flit stored under the wrong number";
      assert nb_seq = next_r "new flit sent under the wrong number";
      assert idist(base_id, new_id) = sdist(base_r, next_r)
        "new flit identity out of step";
      if !ch_valid then
        ch_valid := true;
        ch_good := true;
        ch_seq := nb_seq;
        ch_id := new_id;
      end;
      new_id := (new_id + 1) % ID_N;
    end;

    -- replay or retransmitted flit finished
    if do_pre & pre_idx = BEATS - 1 & is_read(cur_mode_r) then
      if !ch_valid then
        ch_valid := true;
        ch_good := true;
        ch_seq := cur_seq_r;
        ch_id := tx_rp_id;
      end;
    end;

    -- Every flit below the number a null flit names has started, and none
    -- from it on. Null flits are not sent to the receiver, which keeps the
    -- model small, so this stands for the receiver's check.
    if flit_start & mode_r = RP_NULL then
      assert seq_now = next_nxt "null flit does not name the next new flit";
    end;

    -- transmitter beat pipeline
    if do_pre & ((pre_idx = 0 & mode_r = RP_NEW) |
                 (pre_idx != 0 & cur_mode_r = RP_NEW)) then
      nb_valid := true;
      nb_idx := pre_idx;
      if pre_idx = 0 then
        nb_seq := seq_now;
      end;
    else
      nb_valid := false;
      undefine nb_idx;
    end;
    if do_pre then
      pre_idx := (pre_idx + 1) % BEATS;
    end;

    -- ghost identity follows the window base, freed data is dropped
    base_id := (base_id + sdist(base_r, base_nxt)) % ID_N;
    for s : seq_t do
      if sdist(base_r, s) < sdist(base_r, base_nxt) then
        undefine ram[s % SLOTS];
      end;
    end;

    -- header input register (stage A)
    if do_hdr then
      a_valid_r := true;
      a_ack_valid_r := hdr_ack_valid;
      if hdr_ack_valid then
        a_ack_r := hdr_ack;
      else
        undefine a_ack_r;
      end;
      a_nak_r := hdr_nak;
      a_sel_r := hdr_nak & hdr_sel;
      hdr_full := false;
      undefine hdr_ack_valid;
      undefine hdr_ack;
      undefine hdr_nak;
      undefine hdr_sel;
    else
      a_valid_r := false;
      undefine a_ack_valid_r;
      undefine a_ack_r;
      undefine a_nak_r;
      undefine a_sel_r;
    end;

    -- stage C register
    c_free_r := b_free;
    if b_free then
      c_base_r := b_base;
    else
      undefine c_base_r;
    end;
    c_nak_r := b_nak;
    c_rq_r := b_rq;
    if b_rq then
      c_rq_seq_r := b_named;
    else
      undefine c_rq_seq_r;
    end;
    rq_valid_r := rq_valid_nxt;
    if rq_valid_nxt then
      rq_seq_r := rq_seq_nxt;
    else
      undefine rq_seq_r;
    end;

    -- window pointers
    base_r := base_nxt;
    next_r := next_nxt;
    rp_r := rp_nxt;
    inflight_r := inflight_nxt;
    if flit_start & mode_r = RP_NEW then
      wr_seq_r := seq_now;
    elsif !inflight_nxt then
      undefine wr_seq_r;
    end;
    cur_mode_nxt := cur_mode_r;
    if flit_start then
      cur_mode_nxt := mode_r;
    end;
    if flit_start then
      cur_mode_r := mode_r;
      if mode_r = RP_NULL then
        undefine cur_seq_r;
      else
        cur_seq_r := seq_now;
      end;
    end;
    replay_req_r := replay_req_nxt;

    -- next flit decision, registered. A retransmission never directly
    -- follows a new flit, whose last beat is still being written.
    cnt_nxt := sdist(base_nxt, next_nxt);
    if replay_req_nxt then
      mode_nxt := RP_NULL;
    elsif rq_valid_nxt & cur_mode_nxt != RP_NEW then
      mode_nxt := RP_RETX;
    elsif rq_valid_nxt then
      mode_nxt := RP_NULL;
    elsif rp_nxt != next_nxt then
      mode_nxt := RP_REPLAY;
    elsif inflight_nxt & cnt_nxt + 1 < WIN then
      mode_nxt := RP_NEW;
    elsif !inflight_nxt & cnt_nxt < WIN then
      mode_nxt := RP_NEW;
    else
      mode_nxt := RP_NULL;
    end;
    mode_r := mode_nxt;
    if mode_nxt = RP_RETX then
      seq_r := rq_seq_nxt;
      undefine seq_alt_r;
    elsif mode_nxt = RP_REPLAY then
      seq_r := rp_nxt;
      undefine seq_alt_r;
    elsif mode_nxt = RP_NEW then
      seq_r := next_nxt;
      seq_alt_r := sinc(next_nxt);
    else
      seq_r := next_nxt;
      seq_alt_r := sinc(next_nxt);
    end;

    normalize();
  end;
end;

-- ----------------------------------------------------------------------------
-- Channel and receiver
-- ----------------------------------------------------------------------------

rule "ch_corrupt"
  ch_valid & ch_good
==>
begin
  ch_good := false;
  undefine ch_seq;
  undefine ch_id;
end;

-- The receiver accepts in order only. Held flits make its ack jump, which a
-- lost header does as well, so the acks and NAKs seen by the unit are those
-- of the selective receiver. Either kind of NAK may be sent in any episode.
rule "rx_receive"
  ch_valid
==>
var
  ahead : cnt_t;
begin
  if !ch_good then
    rx_error();
  else
    ahead := sdist(rx_expect % SEQ_N, ch_seq);
    if ahead = 0 then
      assert ch_id = rx_expect "flit delivered out of order or twice";
      rx_expect := (rx_expect + 1) % ID_N;
      rx_ack_valid := true;
      rx_episode := false;
    elsif ahead < SEQ_N / 2 then
      assert ch_id = (rx_expect + ahead) % ID_N "flit number aliased";
      rx_error();
    else
      assert idist(ch_id, rx_expect) <= SEQ_N / 2 "duplicate number aliased";
    end;
  end;
  ch_valid := false;
  undefine ch_good;
  undefine ch_seq;
  undefine ch_id;
end;

-- a corrupted flit that never reached the channel
rule "rx_noise"
  !rx_episode
==>
begin
  rx_error();
end;

rule "rx_nak_timer"
  rx_episode & !rx_nak_owed
==>
begin
  rx_nak_owed := true;
end;

ruleset sel : boolean do
  rule "rx_send"
    !hdr_full & (sel -> rx_nak_owed)
  ==>
  begin
    hdr_full := true;
    hdr_ack_valid := rx_ack_valid;
    if rx_ack_valid then
      hdr_ack := (rx_expect + ID_N - 1) % SEQ_N;
    else
      undefine hdr_ack;
    end;
    hdr_nak := rx_nak_owed;
    if rx_nak_owed then
      hdr_sel := sel;
    else
      undefine hdr_sel;
    end;
    rx_nak_owed := false;
  end;
end;

-- a header lost in a corrupted flit
rule "hdr_lost"
  hdr_full
==>
begin
  hdr_full := false;
  undefine hdr_ack_valid;
  undefine hdr_ack;
  undefine hdr_nak;
  undefine hdr_sel;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

invariant "no entry freed before its ack"
  idist(base_id, rx_expect) <= sdist(base_r, next_r);

invariant "window within limit"
  sdist(base_r, next_r) <= WIN;

-- Together these say that flits keep being sent and acknowledged.
liveness "window can drain"
  base_r = next_r & !inflight_r;

liveness "window can fill"
  sdist(base_r, next_r) = WIN;
