-- ============================================================================
-- hsd_replay_msg.m : go-back-N replay and low-power idle over a lossy channel
-- ============================================================================

-- Data flows from sender A to receiver B. B sends no data, so every flit from
-- B is a null flit that names A's expected number. Both transmitters may idle.

const
  SEQ_N : 4;   -- sequence number space
  WIN   : 2;   -- replay window
  ID_N  : 8;   -- ghost flit identities, twice the sequence space
  CHAN  : 2;   -- flits in flight per direction

type
  id_t   : 0..ID_N-1;
  seq_t  : 0..SEQ_N-1;
  cnt_t  : 0..WIN;
  slot_t : 0..CHAN;

  -- ACTIVE sends flits, IDLE_FIRST and IDLE_SECOND owe the two IDLE flits,
  -- IDLE sends nothing
  tx_state_t : enum {TX_ACTIVE, TX_IDLE_FIRST, TX_IDLE_SECOND, TX_IDLE};

  -- A null flit names the number of the sender's next new data flit
  fwd_flit_t : record
    good : boolean;
    data : boolean;
    idle : boolean;
    id   : id_t;
    nak  : boolean;
  end;

  rev_flit_t : record
    good      : boolean;
    ack_valid : boolean;
    ack       : seq_t;
    nak       : boolean;
  end;

var
  -- sender A
  tx_base       : id_t;
  tx_count      : cnt_t;
  tx_rp         : id_t;
  tx_replay     : boolean;
  tx_replay_req : boolean;
  tx_acked_any  : boolean;
  tx_state      : tx_state_t;

  -- receiver at A of B's null flits
  ra_episode    : boolean;
  ra_nak_owed   : boolean;

  -- receiver B
  rx_expect     : id_t;
  rx_ack_valid  : boolean;
  rx_episode    : boolean;
  rx_nak_owed   : boolean;
  rx_ack_owed   : boolean;
  rx_idle       : boolean;

  -- transmitter at B
  tb_state      : tx_state_t;
  tb_null_owed  : boolean;

  -- channels
  fwd   : array [0..CHAN-1] of fwd_flit_t;
  fwd_n : slot_t;
  rev   : array [0..CHAN-1] of rev_flit_t;
  rev_n : slot_t;

  -- No new data, no refresh and no channel errors from here on. Left only
  -- once both directions have settled in idle.
  quiet : boolean;

  -- progress marker for the liveness check
  delivered : boolean;

-- ----------------------------------------------------------------------------
-- Functions and procedures
-- ----------------------------------------------------------------------------

function id_inc(x : id_t) : id_t;
begin
  return (x + 1) % ID_N;
end;

function id_dist(from_id : id_t; to_id : id_t) : id_t;
begin
  return (to_id + ID_N - from_id) % ID_N;
end;

function seq_of(x : id_t) : seq_t;
begin
  return x % SEQ_N;
end;

function seq_dist(from_seq : seq_t; to_seq : seq_t) : seq_t;
begin
  return (to_seq + SEQ_N - from_seq) % SEQ_N;
end;

function tx_next() : id_t;
begin
  return (tx_base + tx_count) % ID_N;
end;

function fwd_last_plain_null() : boolean;
begin
  return fwd_n > 0 & fwd[fwd_n - 1].good & !fwd[fwd_n - 1].data &
         !fwd[fwd_n - 1].idle & !fwd[fwd_n - 1].nak &
         fwd[fwd_n - 1].id = tx_next();
end;

function rev_last_plain_ack() : boolean;
begin
  return rev_n > 0 & rev[rev_n - 1].good & !rev[rev_n - 1].nak &
         rev[rev_n - 1].ack_valid = rx_ack_valid &
         (rx_ack_valid -> rev[rev_n - 1].ack = (rx_expect + ID_N - 1) % SEQ_N);
end;

-- Every flit from A carries the NAK that A's receiver owes
procedure fwd_push(data : boolean; idle : boolean; id : id_t; nak : boolean);
begin
  fwd[fwd_n].good := true;
  fwd[fwd_n].data := data;
  if data then
    undefine fwd[fwd_n].idle;
  else
    fwd[fwd_n].idle := idle;
  end;
  fwd[fwd_n].id := id;
  fwd[fwd_n].nak := nak;
  fwd_n := fwd_n + 1;
end;

procedure fwd_remove(i : 0..CHAN-1);
begin
  for j : 0..CHAN-2 do
    if j >= i & j + 1 < fwd_n then
      fwd[j] := fwd[j + 1];
    end;
  end;
  fwd_n := fwd_n - 1;
  undefine fwd[fwd_n];
end;

procedure rev_push(ack_valid : boolean; ack : seq_t; nak : boolean);
begin
  rev[rev_n].good := true;
  rev[rev_n].ack_valid := ack_valid;
  if ack_valid then
    rev[rev_n].ack := ack;
  else
    undefine rev[rev_n].ack;
  end;
  rev[rev_n].nak := nak;
  rev_n := rev_n + 1;
end;

procedure rev_remove(i : 0..CHAN-1);
begin
  for j : 0..CHAN-2 do
    if j >= i & j + 1 < rev_n then
      rev[j] := rev[j + 1];
    end;
  end;
  rev_n := rev_n - 1;
  undefine rev[rev_n];
end;

-- NAK episodes at B and at A
procedure rx_error();
begin
  if !rx_episode then
    rx_episode := true;
    rx_nak_owed := true;
  end;
end;

procedure ra_error();
begin
  if !ra_episode then
    ra_episode := true;
    ra_nak_owed := true;
  end;
end;

-- An exit cause ends the idle at once. An IDLE flit that has already been
-- decided goes out first in the design, which is the same as sending it just
-- before the cause arose, so the latched state is always the current one here.
procedure tx_wake();
begin
  if tx_replay_req | ra_nak_owed then
    tx_state := TX_ACTIVE;
  end;
end;

procedure tb_wake();
begin
  if rx_ack_owed | rx_nak_owed | tb_null_owed then
    tb_state := TX_ACTIVE;
  end;
end;

-- Shift every identity so that the sender base is 0. The protocol only uses
-- differences of sequence numbers, so this keeps the wrap and removes copies
-- of each state that differ only by an offset.
procedure normalize();
var
  k : id_t;
begin
  k := tx_base;
  if k != 0 then
    tx_base := 0;
    if tx_replay then
      tx_rp := id_dist(k, tx_rp);
    end;
    rx_expect := id_dist(k, rx_expect);
    for i : 0..CHAN-1 do
      if i < fwd_n then
        if fwd[i].good then
          fwd[i].id := id_dist(k, fwd[i].id);
        end;
      end;
      if i < rev_n then
        if rev[i].good then
          if rev[i].ack_valid then
            rev[i].ack := seq_dist(seq_of(k), rev[i].ack);
          end;
        end;
      end;
    end;
  end;
end;

function settled() : boolean;
begin
  return tx_state = TX_IDLE & tb_state = TX_IDLE & fwd_n = 0 & rev_n = 0 &
         !tx_replay_req & !ra_episode & !ra_nak_owed &
         !rx_episode & !rx_nak_owed & !rx_ack_owed & !tb_null_owed;
end;

-- ----------------------------------------------------------------------------
-- Start state
-- ----------------------------------------------------------------------------

startstate "link_clear"
  tx_base := 0;
  tx_count := 0;
  undefine tx_rp;
  tx_replay := false;
  tx_replay_req := false;
  tx_acked_any := false;
  tx_state := TX_ACTIVE;
  ra_episode := false;
  ra_nak_owed := false;
  rx_expect := 0;
  rx_ack_valid := false;
  rx_episode := false;
  rx_nak_owed := false;
  rx_ack_owed := false;
  rx_idle := false;
  tb_state := TX_ACTIVE;
  tb_null_owed := false;
  undefine fwd;
  fwd_n := 0;
  undefine rev;
  rev_n := 0;
  quiet := false;
  delivered := false;
end;

-- ----------------------------------------------------------------------------
-- Sender A
-- ----------------------------------------------------------------------------

-- A chunk ready ends the idle and goes out at once
rule "tx_new"
  !quiet & !tx_replay & !tx_replay_req & tx_count < WIN & fwd_n < CHAN
==>
begin
  tx_state := TX_ACTIVE;
  fwd_push(true, false, tx_next(), ra_nak_owed);
  ra_nak_owed := false;
  tx_count := tx_count + 1;
  delivered := false;
end;

-- A null flit right behind an identical one is left out, since a second
-- copy changes nothing at the receiver.
rule "tx_null"
  tx_state = TX_ACTIVE & !tx_replay & !tx_replay_req & fwd_n < CHAN &
  !(fwd_last_plain_null() & !ra_nak_owed)
==>
begin
  fwd_push(false, false, tx_next(), ra_nak_owed);
  ra_nak_owed := false;
  delivered := false;
end;

-- The replay starts at a null flit that names the next new number, and
-- restarts from the oldest outstanding flit.
rule "tx_replay_start"
  tx_state = TX_ACTIVE & tx_replay_req & fwd_n < CHAN
==>
begin
  fwd_push(false, false, tx_next(), ra_nak_owed);
  ra_nak_owed := false;
  tx_replay_req := false;
  if tx_count > 0 then
    tx_replay := true;
    tx_rp := tx_base;
  else
    tx_replay := false;
    undefine tx_rp;
  end;
  delivered := false;
end;

rule "tx_replay_flit"
  tx_replay & !tx_replay_req & fwd_n < CHAN
==>
begin
  fwd_push(true, false, tx_rp, ra_nak_owed);
  ra_nak_owed := false;
  tx_rp := id_inc(tx_rp);
  if tx_rp = tx_next() then
    tx_replay := false;
    undefine tx_rp;
  end;
  delivered := false;
end;

-- The timer is not modelled in time, so a timeout may fire whenever flits
-- are outstanding. Early timeouts must be harmless.
rule "tx_timeout"
  tx_count > 0 & !tx_replay_req
==>
begin
  tx_replay_req := true;
  delivered := false;
end;

-- idle entry
rule "tx_idle_entry"
  tx_state = TX_ACTIVE & tx_count = 0 & !tx_replay & !tx_replay_req &
  !ra_nak_owed
==>
begin
  tx_state := TX_IDLE_FIRST;
  delivered := false;
end;

-- The IDLE flits carry the state latched at the entry decision, which owed
-- no NAK, so their NAK bit is clear.
rule "tx_idle_flit"
  (tx_state = TX_IDLE_FIRST | tx_state = TX_IDLE_SECOND) & fwd_n < CHAN
==>
begin
  fwd_push(false, true, tx_next(), false);
  if tx_state = TX_IDLE_FIRST then
    tx_state := TX_IDLE_SECOND;
  else
    tx_state := TX_IDLE;
  end;
  delivered := false;
end;

rule "tx_refresh"
  !quiet & tx_state = TX_IDLE
==>
begin
  tx_state := TX_ACTIVE;
  delivered := false;
end;

-- B's flits all name A's expected number. A's receiver counts every CRC
-- error, also after an IDLE flit, which keeps the IDLE bit out of the state.
rule "tx_receive"
  rev_n > 0
==>
var
  f     : rev_flit_t;
  freed : 0..SEQ_N;
begin
  f := rev[0];
  rev_remove(0);
  delivered := false;
  if !f.good then
    ra_error();
  else
    ra_episode := false;
    ra_nak_owed := false;
    if f.ack_valid then
      -- Acks outside [base - 1, next - 1] cannot occur on an in-order link.
      freed := seq_dist(seq_of(tx_base), (f.ack + 1) % SEQ_N);
      assert freed <= tx_count "ack outside the window";
      tx_base := (tx_base + freed) % ID_N;
      tx_count := tx_count - freed;
      if freed > 0 then
        tx_acked_any := true;
      end;
      -- A replay that runs past the freed flits resends them and ends at the
      -- same place, so it is left alone.
      if tx_replay & tx_count = 0 & tx_rp = tx_next() then
        tx_replay := false;
        undefine tx_rp;
      end;
    else
      assert !tx_acked_any "ack-valid cleared after an ack";
    end;
    -- A NAK with nothing outstanding replays nothing, but it still costs a
    -- null flit and so ends the idle.
    if f.nak then
      tx_replay_req := true;
    end;
  end;
  tx_wake();
  normalize();
end;

rule "tx_nak_timer"
  ra_episode & !ra_nak_owed
==>
begin
  ra_nak_owed := true;
  tx_wake();
  delivered := false;
end;

-- ----------------------------------------------------------------------------
-- Receiver B
-- ----------------------------------------------------------------------------

rule "rx_receive"
  fwd_n > 0
==>
var
  f     : fwd_flit_t;
  ahead : seq_t;
begin
  f := fwd[0];
  fwd_remove(0);
  delivered := false;
  if !f.good then
    -- The lanes of an idle receiver carry no flits, so errors are not counted.
    if !rx_idle then
      rx_error();
    end;
  else
    if f.nak then
      tb_null_owed := true;
    end;
    ahead := seq_dist(seq_of(rx_expect), seq_of(f.id));
    if f.data then
      rx_idle := false;
      if ahead = 0 then
        assert f.id = rx_expect "flit delivered out of order or twice";
        rx_expect := id_inc(rx_expect);
        rx_ack_valid := true;
        rx_ack_owed := true;
        rx_episode := false;
        rx_nak_owed := false;
        delivered := true;
      elsif ahead < SEQ_N / 2 then
        assert f.id = (rx_expect + ahead) % ID_N "flit number aliased";
        rx_error();
      else
        -- a duplicate owes a fresh ack
        assert id_dist(f.id, rx_expect) <= SEQ_N / 2 "duplicate number aliased";
        rx_ack_owed := true;
      end;
    else
      rx_idle := f.idle;
      assert ahead <= WIN "null flit names a number below E";
      assert f.id = (rx_expect + ahead) % ID_N "null flit number aliased";
      assert f.idle -> ahead = 0 "IDLE flit names a number other than E";
      if ahead = 0 then
        rx_episode := false;
        rx_nak_owed := false;
      else
        rx_error();
      end;
    end;
  end;
  tb_wake();
end;

rule "rx_nak_timer"
  rx_episode & !rx_nak_owed
==>
begin
  rx_nak_owed := true;
  tb_wake();
  delivered := false;
end;

-- ----------------------------------------------------------------------------
-- Transmitter B
-- ----------------------------------------------------------------------------

-- A plain ack equal to the one just queued is left out for the same reason
rule "rx_send"
  tb_state = TX_ACTIVE & rev_n < CHAN & !(rev_last_plain_ack() & !rx_nak_owed)
==>
begin
  rev_push(rx_ack_valid, (rx_expect + ID_N - 1) % SEQ_N, rx_nak_owed);
  rx_nak_owed := false;
  rx_ack_owed := false;
  tb_null_owed := false;
  delivered := false;
end;

rule "rx_idle_entry"
  tb_state = TX_ACTIVE & !rx_ack_owed & !rx_nak_owed & !tb_null_owed
==>
begin
  tb_state := TX_IDLE_FIRST;
  delivered := false;
end;

rule "rx_idle_flit"
  (tb_state = TX_IDLE_FIRST | tb_state = TX_IDLE_SECOND) & rev_n < CHAN
==>
begin
  rev_push(rx_ack_valid, (rx_expect + ID_N - 1) % SEQ_N, false);
  if tb_state = TX_IDLE_FIRST then
    tb_state := TX_IDLE_SECOND;
  else
    tb_state := TX_IDLE;
  end;
  delivered := false;
end;

rule "rx_refresh"
  !quiet & tb_state = TX_IDLE
==>
begin
  tb_state := TX_ACTIVE;
  delivered := false;
end;

-- ----------------------------------------------------------------------------
-- Channels
-- ----------------------------------------------------------------------------

ruleset i : 0..CHAN-1 do
  rule "fwd_corrupt"
    !quiet & i < fwd_n & fwd[i].good
  ==>
  begin
    fwd[i].good := false;
    undefine fwd[i].data;
    undefine fwd[i].idle;
    undefine fwd[i].id;
    undefine fwd[i].nak;
    delivered := false;
  end;

  rule "fwd_drop"
    !quiet & i < fwd_n
  ==>
  begin
    fwd_remove(i);
    delivered := false;
  end;

  rule "rev_corrupt"
    !quiet & i < rev_n & rev[i].good
  ==>
  begin
    rev[i].good := false;
    undefine rev[i].ack_valid;
    undefine rev[i].ack;
    undefine rev[i].nak;
    delivered := false;
  end;

  rule "rev_drop"
    !quiet & i < rev_n
  ==>
  begin
    rev_remove(i);
    delivered := false;
  end;
end;

-- ----------------------------------------------------------------------------
-- No new data offered
-- ----------------------------------------------------------------------------

rule "quiet_start"
  !quiet
==>
begin
  quiet := true;
  delivered := false;
end;

rule "quiet_end"
  quiet & settled()
==>
begin
  quiet := false;
  delivered := false;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

-- Every freed flit has been delivered, and the receiver is never ahead of
-- what was sent.
invariant "no entry freed before its ack"
  id_dist(tx_base, rx_expect) <= tx_count;

invariant "window within limit"
  tx_count <= WIN;

invariant "idle only with nothing outstanding"
  tx_state != TX_ACTIVE -> tx_count = 0 & !tx_replay;

liveness "delivery stays possible"
  delivered;

-- With no new data, no refresh and no further errors, the replay and NAK
-- timers alone must bring both directions to a lasting idle.
liveness "both directions can settle in idle"
  !quiet | settled();
