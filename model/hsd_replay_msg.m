-- ============================================================================
-- hsd_replay_msg.m : go-back-N replay over a lossy channel
-- ============================================================================

const
  SEQ_N : 8;   -- sequence number space
  WIN   : 3;   -- replay window
  ID_N  : 16;  -- ghost flit identities, twice the sequence space
  CHAN  : 2;   -- flits in flight per direction

type
  id_t   : 0..ID_N-1;
  seq_t  : 0..SEQ_N-1;
  cnt_t  : 0..WIN;
  slot_t : 0..CHAN;

  fwd_flit_t : record
    good : boolean;
    id   : id_t;
  end;

  rev_flit_t : record
    good      : boolean;
    ack_valid : boolean;
    ack       : seq_t;
    nak       : boolean;
  end;

var
  -- sender
  tx_base      : id_t;
  tx_count     : cnt_t;
  tx_rp        : id_t;
  tx_replay    : boolean;
  tx_replay_req : boolean;
  tx_acked_any : boolean;

  -- receiver
  rx_expect    : id_t;
  rx_ack_valid : boolean;
  rx_episode   : boolean;
  rx_nak_owed  : boolean;

  -- channels
  fwd   : array [0..CHAN-1] of fwd_flit_t;
  fwd_n : slot_t;
  rev   : array [0..CHAN-1] of rev_flit_t;
  rev_n : slot_t;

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

function tx_next() : id_t;
begin
  return (tx_base + tx_count) % ID_N;
end;

procedure fwd_push(id : id_t);
begin
  fwd[fwd_n].good := true;
  fwd[fwd_n].id := id;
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

-- Receiver starts or continues a NAK episode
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

startstate "link_clear"
  tx_base := 0;
  tx_count := 0;
  undefine tx_rp;
  tx_replay := false;
  tx_replay_req := false;
  tx_acked_any := false;
  rx_expect := 0;
  rx_ack_valid := false;
  rx_episode := false;
  rx_nak_owed := false;
  undefine fwd;
  fwd_n := 0;
  undefine rev;
  rev_n := 0;
  delivered := false;
end;

-- ----------------------------------------------------------------------------
-- Sender
-- ----------------------------------------------------------------------------

rule "tx_new"
  !tx_replay & !tx_replay_req & tx_count < WIN & fwd_n < CHAN
==>
begin
  fwd_push(tx_next());
  tx_count := tx_count + 1;
  delivered := false;
end;

-- The replay restarts from the oldest outstanding flit.
rule "tx_replay_start"
  tx_replay_req
==>
begin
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
  fwd_push(tx_rp);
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
  if f.good then
    if f.ack_valid then
      -- Acks outside [base - 1, next - 1] cannot occur on an in-order link.
      freed := (f.ack + 1 + SEQ_N - seq_of(tx_base)) % SEQ_N;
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
    if f.nak then
      tx_replay_req := true;
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Receiver
-- ----------------------------------------------------------------------------

rule "rx_receive"
  fwd_n > 0
==>
var
  f : fwd_flit_t;
begin
  f := fwd[0];
  fwd_remove(0);
  delivered := false;
  if !f.good then
    rx_error();
  elsif seq_of(f.id) = seq_of(rx_expect) then
    assert f.id = rx_expect "flit delivered out of order or twice";
    rx_expect := id_inc(rx_expect);
    rx_ack_valid := true;
    rx_episode := false;
    delivered := true;
  elsif (f.id + ID_N - rx_expect) % SEQ_N < SEQ_N / 2 then
    -- a gap; a flit behind the expected one is a duplicate and dropped
    rx_error();
  end;
end;

-- A corrupted null flit, which carries no sequence number, still starts a
-- NAK episode. Null flits that arrive intact change nothing, so they are not
-- modelled in the channel.
rule "rx_noise"
  !rx_episode
==>
begin
  rx_error();
  delivered := false;
end;

rule "rx_nak_timer"
  rx_episode & !rx_nak_owed
==>
begin
  rx_nak_owed := true;
  delivered := false;
end;

rule "rx_send"
  rev_n < CHAN
==>
begin
  rev[rev_n].good := true;
  rev[rev_n].ack_valid := rx_ack_valid;
  if rx_ack_valid then
    rev[rev_n].ack := (rx_expect + ID_N - 1) % SEQ_N;
  else
    undefine rev[rev_n].ack;
  end;
  rev[rev_n].nak := rx_nak_owed;
  rx_nak_owed := false;
  rev_n := rev_n + 1;
  delivered := false;
end;

-- ----------------------------------------------------------------------------
-- Channels
-- ----------------------------------------------------------------------------

ruleset i : 0..CHAN-1 do
  rule "fwd_corrupt"
    i < fwd_n & fwd[i].good
  ==>
  begin
    fwd[i].good := false;
    undefine fwd[i].id;
    delivered := false;
  end;

  rule "fwd_drop"
    i < fwd_n
  ==>
  begin
    fwd_remove(i);
    delivered := false;
  end;

  rule "rev_corrupt"
    i < rev_n & rev[i].good
  ==>
  begin
    rev[i].good := false;
    undefine rev[i].ack_valid;
    undefine rev[i].ack;
    undefine rev[i].nak;
    delivered := false;
  end;

  rule "rev_drop"
    i < rev_n
  ==>
  begin
    rev_remove(i);
    delivered := false;
  end;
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

liveness "delivery stays possible"
  delivered;
