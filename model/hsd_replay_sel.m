-- ============================================================================
-- hsd_replay_sel.m : selective replay over a lossy channel
-- ============================================================================

const
  SEQ_N : 6;   -- sequence number space
  WIN   : 3;   -- sender window
  RWIN  : 3;   -- receiver reorder window
  ID_N  : 12;  -- ghost flit identities, twice the sequence space
  CHAN  : 2;   -- flits in flight per direction

type
  id_t   : 0..ID_N-1;
  seq_t  : 0..SEQ_N-1;
  cnt_t  : 0..WIN;
  slot_t : 0..CHAN;
  rslot_t : 0..RWIN-1;

  -- A null flit carries the number of the next new flit, as a ghost identity
  fwd_flit_t : record
    good : boolean;
    data : boolean;
    id   : id_t;
  end;

  rev_flit_t : record
    good      : boolean;
    ack_valid : boolean;
    ack       : seq_t;
    nak       : boolean;
    sel       : boolean;
  end;

  rbuf_t : record
    full : boolean;
    id   : id_t;
  end;

var
  -- sender
  tx_base       : id_t;
  tx_count      : cnt_t;
  tx_rp         : id_t;
  tx_replay     : boolean;
  tx_replay_req : boolean;
  tx_acked_any  : boolean;
  tx_rq_valid   : boolean;
  tx_rq         : id_t;

  -- receiver: E is rx_expect, R is rx_release, T one past the highest
  -- number shown by a held flit or a null flit
  rx_expect    : id_t;
  rx_release   : id_t;
  rx_top       : id_t;
  rx_buf       : array [rslot_t] of rbuf_t;
  rx_ack_valid : boolean;
  rx_fallback  : boolean;
  rx_fb_target : id_t;
  rx_episode   : boolean;
  rx_nak_owed  : boolean;
  rx_nak_gbn   : boolean;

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

function id_add(x : id_t; n : id_t) : id_t;
begin
  return (x + n) % ID_N;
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

function rx_hole() : boolean;
begin
  return rx_top != rx_expect;
end;

procedure fwd_push(data : boolean; id : id_t);
begin
  fwd[fwd_n].good := true;
  fwd[fwd_n].data := data;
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

-- Owe a NAK of one kind; a go-back-N NAK replaces a selective one
procedure rx_owe(gbn : boolean);
begin
  if !rx_nak_owed | gbn then
    rx_nak_gbn := gbn;
  end;
  rx_nak_owed := true;
end;

-- Go-back-N episode, used only while falling back
procedure rx_gbn_error();
begin
  if !rx_episode then
    rx_episode := true;
    rx_owe(true);
  end;
end;

-- Raise T to one past the given flit
procedure rx_show(id : id_t);
begin
  if id_dist(rx_expect, id_inc(id)) > id_dist(rx_expect, rx_top) then
    rx_top := id_inc(id);
  end;
end;

function rx_any_held() : boolean;
begin
  for s : rslot_t do
    if rx_buf[s].full &
       id_dist(rx_release, rx_buf[s].id) >= id_dist(rx_release, rx_expect) then
      return true;
    end;
  end;
  return false;
end;

procedure rx_discard_held();
begin
  for s : rslot_t do
    if rx_buf[s].full &
       id_dist(rx_release, rx_buf[s].id) >= id_dist(rx_release, rx_expect) then
      undefine rx_buf[s];
      rx_buf[s].full := false;
    end;
  end;
end;

-- Shift every identity so that the sender base is 0. The protocol only uses
-- differences of sequence numbers, so this keeps the wrap and removes copies
-- of each state that differ only by an offset.
procedure normalize();
var
  k   : id_t;
  old : array [rslot_t] of rbuf_t;
begin
  k := tx_base;
  if k != 0 then
    tx_base := 0;
    if tx_replay then
      tx_rp := id_dist(k, tx_rp);
    end;
    if tx_rq_valid then
      tx_rq := id_dist(k, tx_rq);
    end;
    rx_expect := id_dist(k, rx_expect);
    rx_release := id_dist(k, rx_release);
    rx_top := id_dist(k, rx_top);
    if rx_fallback then
      rx_fb_target := id_dist(k, rx_fb_target);
    end;
    old := rx_buf;
    for s : rslot_t do
      rx_buf[(s + ID_N - k % RWIN) % RWIN] := old[s];
    end;
    for s : rslot_t do
      if rx_buf[s].full then
        rx_buf[s].id := id_dist(k, rx_buf[s].id);
      end;
    end;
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

-- Accept flit E, then advance E over the held flits that follow it
procedure rx_accept(id : id_t);
var
  go : boolean;
begin
  assert id = rx_expect "flit accepted out of order or twice";
  rx_buf[id % RWIN].full := true;
  rx_buf[id % RWIN].id := id;
  rx_expect := id_inc(rx_expect);
  rx_ack_valid := true;
  go := true;
  while go do
    go := false;
    if id_dist(rx_release, rx_expect) < RWIN then
      if rx_buf[rx_expect % RWIN].full then
        assert rx_buf[rx_expect % RWIN].id = rx_expect "held flit out of order";
        rx_expect := id_inc(rx_expect);
        go := true;
      end;
    end;
  end;
  if id_dist(rx_expect, rx_top) >= ID_N / 2 then
    rx_top := rx_expect;
  end;
end;

-- ----------------------------------------------------------------------------
-- Start state
-- ----------------------------------------------------------------------------

startstate "link_up"
  tx_base := 0;
  tx_count := 0;
  undefine tx_rp;
  tx_replay := false;
  tx_replay_req := false;
  tx_acked_any := false;
  tx_rq_valid := false;
  undefine tx_rq;
  rx_expect := 0;
  rx_release := 0;
  rx_top := 0;
  for s : rslot_t do
    undefine rx_buf[s];
    rx_buf[s].full := false;
  end;
  rx_ack_valid := false;
  rx_fallback := false;
  undefine rx_fb_target;
  rx_episode := false;
  rx_nak_owed := false;
  undefine rx_nak_gbn;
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
  !tx_replay & !tx_replay_req & !tx_rq_valid & tx_count < WIN & fwd_n < CHAN
==>
begin
  fwd_push(true, tx_next());
  tx_count := tx_count + 1;
  delivered := false;
end;

-- A null flit right behind an identical one is left out, since a second
-- copy changes nothing at the receiver.
rule "tx_null"
  fwd_n < CHAN &
  !(fwd_n > 0 & fwd[fwd_n - 1].good & !fwd[fwd_n - 1].data & fwd[fwd_n - 1].id = tx_next())
==>
begin
  fwd_push(false, tx_next());
  delivered := false;
end;

-- A retransmission goes ahead of replay and new flits
rule "tx_retransmit"
  tx_rq_valid & !tx_replay_req & fwd_n < CHAN
==>
begin
  assert id_dist(tx_base, tx_rq) < tx_count "retransmission not outstanding";
  fwd_push(true, tx_rq);
  tx_rq_valid := false;
  undefine tx_rq;
  delivered := false;
end;

-- A go-back-N replay covers the queued retransmission, so it is dropped
rule "tx_replay_start"
  tx_replay_req
==>
begin
  tx_replay_req := false;
  tx_rq_valid := false;
  undefine tx_rq;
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
  tx_replay & !tx_replay_req & !tx_rq_valid & fwd_n < CHAN
==>
begin
  fwd_push(true, tx_rp);
  tx_rp := id_inc(tx_rp);
  if tx_rp = tx_next() then
    tx_replay := false;
    undefine tx_rp;
  end;
  delivered := false;
end;

-- The timer may fire whenever flits are outstanding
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
  named : id_t;
begin
  f := rev[0];
  rev_remove(0);
  delivered := false;
  if f.good then
    if f.ack_valid then
      freed := seq_dist(seq_of(tx_base), (f.ack + 1) % SEQ_N);
      assert freed <= tx_count "ack outside the window";
      tx_base := id_add(tx_base, freed);
      tx_count := tx_count - freed;
      if freed > 0 then
        tx_acked_any := true;
      end;
      if tx_replay then
        if id_dist(tx_base, tx_rp) > tx_count then
          tx_rp := tx_base;
        end;
        if tx_rp = tx_next() then
          tx_replay := false;
          undefine tx_rp;
        end;
      end;
      if tx_rq_valid then
        if id_dist(tx_base, tx_rq) >= tx_count then
          tx_rq_valid := false;
          undefine tx_rq;
        end;
      end;
    else
      assert !tx_acked_any "ack-valid cleared after an ack";
    end;
    if f.nak & f.sel then
      -- the flit after the ack, or the first flit after link-up
      if f.ack_valid then
        named := tx_base;
      else
        assert !tx_acked_any "selective NAK without ack after the first free";
        named := tx_base;
      end;
      if id_dist(tx_base, named) < tx_count then
        if tx_rq_valid then
          assert tx_rq = named "retransmission queue overflow";
        end;
        tx_rq_valid := true;
        tx_rq := named;
      end;
    elsif f.nak then
      tx_replay_req := true;
    end;
  end;
  normalize();
end;

-- ----------------------------------------------------------------------------
-- Receiver
-- ----------------------------------------------------------------------------

rule "rx_receive"
  fwd_n > 0
==>
var
  f     : fwd_flit_t;
  ahead : seq_t;
  room  : seq_t;
  open  : boolean;
  moved : boolean;
begin
  f := fwd[0];
  fwd_remove(0);
  delivered := false;
  open := rx_episode & !rx_fallback;
  moved := false;
  if !f.good then
    -- a CRC error alone shows no hole in selective mode
    if rx_fallback then
      rx_gbn_error();
    end;
  else
    ahead := seq_dist(seq_of(rx_expect), seq_of(f.id));
    room := seq_dist(seq_of(rx_release), seq_of(f.id));
    if !f.data then
      assert ahead <= WIN "null flit names a flit below E";
      assert f.id = id_add(rx_expect, ahead) "null flit number aliased";
      if ahead > 0 then
        rx_show(id_add(f.id, ID_N - 1));
        if rx_fallback then
          rx_gbn_error();
        end;
      end;
    elsif ahead >= SEQ_N / 2 then
      -- below E, a duplicate
      assert id_dist(f.id, rx_expect) <= SEQ_N / 2 "duplicate number aliased";
    elsif room >= RWIN then
      -- does not fit: discard held flits, fall back to go-back-N
      assert f.id = id_add(rx_expect, ahead) "flit number aliased";
      rx_show(f.id);
      rx_discard_held();
      if rx_fallback then
        rx_gbn_error();
      else
        rx_episode := true;
        rx_owe(true);
        if ahead > 0 then
          rx_fallback := true;
          rx_fb_target := f.id;
        end;
      end;
    elsif ahead = 0 then
      rx_accept(f.id);
      moved := true;
      delivered := true;
      if rx_fallback then
        rx_episode := false;
        if rx_expect = rx_fb_target then
          rx_fallback := false;
          undefine rx_fb_target;
        end;
      end;
    elsif rx_fallback then
      rx_show(f.id);
      rx_gbn_error();
    elsif rx_buf[f.id % RWIN].full then
      assert rx_buf[f.id % RWIN].id = f.id "duplicate of a held flit differs";
    else
      assert f.id = id_add(rx_expect, ahead) "flit number aliased";
      rx_buf[f.id % RWIN].full := true;
      rx_buf[f.id % RWIN].id := f.id;
      rx_show(f.id);
    end;
  end;

  -- selective NAK episode
  if !rx_fallback then
    if open & moved then
      -- An owed selective NAK names the old E, so it is dropped when E moves.
      -- An owed go-back-N NAK is kept.
      if rx_nak_owed & !rx_nak_gbn then
        rx_nak_owed := false;
        undefine rx_nak_gbn;
      end;
      if rx_hole() & rx_any_held() then
        rx_owe(false);
      end;
    elsif rx_hole() & !rx_episode then
      rx_episode := true;
      rx_owe(false);
    end;
    if !rx_hole() then
      rx_episode := false;
    end;
  end;
end;

rule "rx_release"
  rx_release != rx_expect
==>
begin
  assert rx_buf[rx_release % RWIN].full "accepted flit missing";
  assert rx_buf[rx_release % RWIN].id = rx_release "flit released out of order";
  undefine rx_buf[rx_release % RWIN];
  rx_buf[rx_release % RWIN].full := false;
  rx_release := id_inc(rx_release);
  delivered := true;
end;

-- E advances over held flits within one rule, so flit E is never held when
-- the timer expires and every expiry raises the NAK.
rule "rx_nak_timer"
  rx_episode & !rx_nak_owed
==>
begin
  rx_owe(rx_fallback);
  delivered := false;
end;

-- A plain ack equal to the one just queued is left out for the same reason
rule "rx_send"
  rev_n < CHAN &
  !(rev_n > 0 & !rx_nak_owed & !rev[rev_n - 1].nak &
    rev[rev_n - 1].ack_valid = rx_ack_valid &
    (rx_ack_valid -> rev[rev_n - 1].ack = (rx_expect + ID_N - 1) % SEQ_N))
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
  if rx_nak_owed then
    rev[rev_n].sel := !rx_nak_gbn;
  else
    undefine rev[rev_n].sel;
  end;
  rx_nak_owed := false;
  undefine rx_nak_gbn;
  rev_n := rev_n + 1;
  delivered := false;
end;

-- Retrain: flits in flight are lost, held flits are discarded, accepted ones
-- keep draining, and the sender replays go-back-N.
rule "retrain"
  true
==>
begin
  undefine fwd;
  fwd_n := 0;
  undefine rev;
  rev_n := 0;
  rx_discard_held();
  rx_top := rx_expect;
  rx_fallback := false;
  undefine rx_fb_target;
  rx_episode := false;
  rx_nak_owed := false;
  undefine rx_nak_gbn;
  tx_rq_valid := false;
  undefine tx_rq;
  tx_replay_req := tx_count > 0;
  tx_replay := false;
  undefine tx_rp;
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
    undefine fwd[i].data;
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

invariant "no entry freed before its ack"
  id_dist(tx_base, rx_expect) <= tx_count;

invariant "window within limit"
  tx_count <= WIN;

invariant "reorder window within limit"
  id_dist(rx_release, rx_expect) <= RWIN;

invariant "every selective hole has a NAK episode"
  !rx_fallback & rx_hole() -> rx_episode;

invariant "hole mark within the window"
  id_dist(rx_expect, rx_top) <= id_dist(rx_expect, tx_next());

liveness "delivery stays possible"
  delivered;
