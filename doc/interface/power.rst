.. ============================================================================
.. power.rst : low-power idle of each link direction
.. ============================================================================

Low-Power Idle
==============

Each direction of an active link can enter a low-power idle state on its own
and leave it again in about 100 cycles without training. The transmitter
decides: when it has had nothing to send for the entry time, it sends two
IDLE flits and turns its lane drivers off. The forwarded clock keeps running
and both DLL codes stay where they are, so bit framing and lane skew survive
the idle period. An exit restarts the data lanes with a few training blocks
that show the receiver where the next flit begins, and sequence numbers, acks
and credits simply continue. ``hsd_pm`` holds one state machine per
direction. It is enabled only in the active state, and leaving the active
state (retrain, link-down or reset) returns both machines to their active
state at once.

Idle is on after reset (``PM_CTRL.ENABLE``). A transmitter enters idle only
when its own enable is set, the partner advertised idle support in the last
parameter exchange and the receiver of the same die has framed the partner's
flits. Each side advertises its own enable, so clearing it on one die keeps
both directions out of idle.

PHY Power Signals
-----------------

The PHY interface has three signals per physical lane for idle. Their timing
is given below in cycles of ``i_clk``. Cycle counts start at the first edge at
which the new value is seen by the PHY.

===========================  ===  ==========================================
Port                         Dir  Behaviour
===========================  ===  ==========================================
``o_phy_tx_elec_idle[l]``    out  The lane driver is off while high. A word
                                  presented while it is high, or in the
                                  ``PHY_TX_WAKE`` = 8 cycles after it falls,
                                  is not carried. The forwarded clock is not
                                  affected.
``o_phy_rx_low_power[l]``    out  Both samplers and the deserializer are
                                  off while high, and ``i_phy_rx_valid[l]``
                                  is low. It stays low for ``PHY_RX_WAKE`` =
                                  16 cycles after the signal falls. The DLL
                                  codes are kept.
``i_phy_rx_elec_idle[l]``    in   The lane is not driven. It rises
                                  ``PHY_EI_DETECT`` = 8 cycles after the
                                  first undriven word reaches the receiver
                                  and falls 8 cycles after the first driven
                                  word does, in every power state.
===========================  ===  ==========================================

``i_phy_rx_valid[l]`` is low for every word that the lane did not carry from a
driven transmitter, so an idle lane never delivers a valid word. Eye drift
goes on while a lane is idle, and ``i_phy_clk_good`` stays high.

IDLE Flits
----------

An IDLE flit is a null flit with header bit 20 (``idle``) set. Its sequence
field names the sender's next data flit, and it carries the ack, NAK and SEL
bits and the credit field latched at the entry decision (see `Transmit State
Machine`_). A CRC-good flit with ``idle`` and ``is_data`` both set is a
protocol error and is dropped. In every other respect an IDLE flit is a null
flit, and its ack, NAK and credit field are used.

Exit Blocks
-----------

An exit sends training blocks on every physical lane, then one marker word on
every lane of the transmit map, then flits. Exit blocks are training blocks
whose count field (word 1, bits 7:0) holds the number of blocks left before
the marker, so the last block carries 0 and the marker is the word that
follows it. The receiver sees electrical idle clear 16 cycles after the exit
starts (the transmitter's wake time and its own detection time), and its
samplers deliver valid words 16 cycles after it wakes, so the first two blocks
are lost. The comma of the third block is lost as well on every lane whose
word straddles two received words, because the first aligned word needs two
valid ones. The shortest exit of 4 blocks therefore leaves one block to frame
on, and the default of 5 leaves two, so that a bit error in one of them costs
nothing. The transmitter sends as many blocks as the partner asked for in
parameter exchange (4 to 15, default 5). Flit scramblers on both sides are
reseeded at the marker, and the next marker follows 256 flits later.

Transmit State Machine
----------------------

The transmit states are listed below, as shown in ``PM_STATUS.TX_STATE``.

=====  ==========  ===========================================================
Value  State       Lanes
=====  ==========  ===========================================================
0      ACTIVE      Flits
1      ENTRY       The two IDLE flits, then electrical idle from the next
                   flit boundary
2      IDLE        Electrical idle on every physical lane
3      EXIT        Exit blocks and the marker
4      STAY        Flits, no entry before the stay time has passed
=====  ==========  ===========================================================

The transmitter is quiet in a cycle in which every condition below holds:

* no chunk is ready in any egress queue,
* no replay or selective retransmission is requested or running,
* every data flit sent has been acknowledged, and no new flit is in progress
  (a new flit counts as unacknowledged for this rule from the cycle its first
  chunk is taken, although the replay window counts it only once its last
  beat is written),
* no ack is owed: the receiver has accepted no flit since the ack last sent,
  and has taken no CRC-good duplicate data flit since then,
* no NAK is owed,
* no credit return is waiting to be reported,
* no software exit request is pending,
* its own HOLD is clear and the partner's HOLD is clear (`Moves in Idle`_).

In ACTIVE and STAY the entry count increments in every quiet cycle and returns
to 0 in every other cycle. In ACTIVE the entry decision is made in the first
quiet cycle in which the count has reached ``PM_ENTRY.TIME`` and the receiver
of the same die has framed the partner's flits (``o_framed`` of ``hsd_rx``,
Flits and Slot Streams, Receive Framing). An entry time of 0 turns idle off,
and times of 1 to 15 are taken as 16. At the decision the ack, NAK and SEL
state and the credit field are latched, they count as sent, and the next two
flits to start are IDLE flits carrying them.
One pad word follows the second IDLE flit on every lane, so that the partner's
aligner receives its last word whole. From the next word on
``o_phy_tx_elec_idle`` is high on every physical lane and the state is IDLE. A
replay, retransmission or new flit that falls due during ENTRY waits, and no
chunk is taken from the cycle after the decision until the exit. No flit is in
progress at the decision, because the quiet cycles exclude it, so no data flit
is left unacknowledged by the entry. The lane
stage and the flit finisher run on a gated clock while the lanes are idle.

The framing is required because a partner still in parameter exchange keeps
tracking the lanes of this direction and cannot yet follow an idle period. In
parameter exchange the partner sends training blocks, which carry no marker,
so the receiver frames the partner's flits only once the partner has left
parameter exchange. The framing is cleared outside parameter exchange and the
active state, so the rule holds after a retrain as well. It does not restart
the entry count, and a count that has already reached the entry time gives
the decision in the first framed quiet cycle.

Anything that arises after the decision, such as a newer ack, a NAK, a freed
credit or a ready chunk, is owed and is an exit cause. The transmitter leaves
IDLE on the first of the causes below, but not before it has held electrical
idle for ``PM_MIN_HOLD`` = 32 cycles, so that the receiver always sees the
idle before the exit.

==========  ==================================================================
Cause       Condition
==========  ==================================================================
1 CHUNK     A chunk is ready in an egress queue
2 REPLAY    A replay or selective retransmission is requested
3 ACK_NAK   An ack or a NAK is owed
4 CREDIT    A credit return is waiting to be reported
5 REFRESH   The refresh interval of the idle period (`Refresh Interval`_,
            at most ``PM_TIMERS.REFRESH``, default 6,144) has passed since
            the state became IDLE
6 SOFTWARE  ``PM_CTRL.EXIT`` was written with 1
7 HOLD      Its own HOLD is urgent, or the partner's HOLD is set (`Moves
            in Idle`_)
==========  ==================================================================

Where several causes hold in the exit cycle, the lowest number is recorded
in ``PM_STATUS.EXIT_CAUSE``. A refresh is counted in ``PM_REFRESHES`` only when
no other cause holds in the exit cycle. A cause that first holds in a later
cycle changes neither the recorded cause nor the count, even if it arises
before ``o_phy_tx_elec_idle`` falls. At the exit ``o_phy_tx_elec_idle`` falls
on every lane, the exit blocks and the marker follow, and the state is EXIT
until the first flit starts. The state is then STAY for ``PM_TIMERS.STAY``
cycles (default 1,536), in which the entry count runs, and then ACTIVE. A NAK
that finds nothing outstanding starts no replay, but it costs one null flit as
described in the reliability chapter, so it is an exit cause (REPLAY). That
null flit names the next number and closes the partner's NAK episode, which is
how a receiver that lost both IDLE flits in go-back-N mode stops its NAKs.

Refresh Interval
----------------

The refresh interval of an idle period is bounded at its entry decision. The
transmitter keeps a budget count *B*. *B* is 7,824 − 16 × *E* in the cycle
after the one in which the first flit after an exit starts
(``i_tx_exit_done`` high), where *E* is the number of exit blocks that the
partner asked for, taken as 4 when it is lower, as the exit does. *B* falls
by one in each later cycle down to 0, and it is 0 after reset and from the
cycle after one in which the link is not active. At the
entry decision the transmitter latches the cap of the idle period: *B* when
*B* is at least 3,072, and 3,072 otherwise. The refresh interval is the
smaller of ``PM_TIMERS.REFRESH``, read as the timer runs, and that cap.

At the default timers and exit length an entry decision in the first cycle of
ACTIVE after the stay finds *B* = 6,208 and gets the whole 6,144 cycles. With
the longest exit of 15 blocks it finds 6,048 and gets that. The first idle
period after the link becomes active gets 3,072 cycles, and so does one
entered more than 4,752 − 16 × *E* cycles after the first flit of the last
exit. The reason is given in `Drift Tracking Around Idle`_.

Receive State Machine
---------------------

The receive states are listed below, as shown in ``PM_STATUS.RX_STATE``.

=====  ==========  ===========================================================
Value  State       Receiver
=====  ==========  ===========================================================
0      ACTIVE      Receives flits
1      IDLE        ``o_phy_rx_low_power`` high on every physical lane
2      WAKE        Waits for the first good exit block
3      FRAME       Waits for the marker position given by that block
=====  ==========  ===========================================================

In ACTIVE the receiver enters IDLE on the first CRC-good IDLE flit, or when
``i_phy_rx_valid`` has been low on every lane of its map for
``PM_INVALID_ENTRY`` = 8 cycles in a row (both IDLE flits lost). The second
way is taken only while ``PM_CTRL.ENABLE`` is set, so a die with idle turned
off reports dead lanes by lost lock and missed markers as before. The invalid
cycles are counted on the lane words after deskew, so every flit that arrived
ahead of them is judged, and counted as a CRC error where it is broken, before
the receiver enters IDLE. In IDLE and WAKE the receiver drops every flit,
counts no CRC error, missed marker or lost lock, and stops drift tracking. Its
lane stages run on a gated clock in IDLE.

The receiver wakes when, after every lane of its map has shown
``i_phy_rx_elec_idle`` since the entry, any of them shows it low. It then
clears ``o_phy_rx_low_power`` and is in WAKE. Once ``i_phy_rx_valid`` has
returned, a block is good when every lane of the map shows the comma at its
locked offset in the same cycle after deskew and the same blocks-left count
in word 1. On the first good block the state is FRAME. The marker position
follows from the count, and at that position the receiver drops the word and
reseeds its descramblers whether or not the marker matched, as for every
marker. The state is then ACTIVE and the next flit follows the normal receive
rules. A block with a bit error is not good and costs nothing, because the
next block is taken.

The exit fails, and the receiver requests a retrain with cause 9 (IDLE_EXIT),
in either case below. The retrain then resumes traffic through replay.

* A lane of the map shows the comma at another offset than its locked one in
  two blocks in a row.
* No good block has been seen ``16 x PM_CTRL.EXIT_BLOCKS + 64`` cycles after
  the wake.

A receiver in WAKE that sees ``i_phy_rx_elec_idle`` high on every lane of its
map again before any lane has shown a comma goes back to IDLE and counts a
false wake.

While FEC is in effect in the receive direction, the lanes of the map
include the parity lane ``i_rx_parity_lane``, so it is woken, shown on
``o_rx_lanes`` and checked for electrical idle, RX valid, commas and the
marker like every data lane.

A receiver that takes a CRC-good data flit below E (a duplicate) owes an ack,
so a replay that reaches a partner about to enter idle always draws a fresh
ack. A flit whose last beat had ``i_phy_rx_valid`` low on every lane of the
map is dropped without counting a CRC error or an error toward the burst,
because the partner's lanes went idle in it. Any other flit with an invalid
word counts as a CRC error.

Drift Tracking Around Idle
--------------------------

Tracking stops while the receiver is in IDLE, WAKE or FRAME. After every wake, once
the receiver is in ACTIVE, it runs the catch-up updates of every lane back to
back: one when fewer than 8,192 cycles have passed since the start of its
last completed update, and one more for each further 4,096 cycles (Physical
Layer, Eye Training). Each update moves the data code by at most one step. A
lane whose eye-copy move is cut by an entry to idle returns to its old copy,
data code and aligner window, and the move falls due again after the exit.

The replay timer keeps running while the partner is idle, because a lost ack
of an idle receiver is recovered only by a replay. With idle enabled,
``TIMERS.REPLAY_TIMEOUT`` must not be 0.

The stay time keeps the link out of idle for 1,536 cycles after every exit,
which covers the catch-up updates and one eye-copy move. A refresh keeps the
receiver idle (``i_pm_idle`` of ``hsd_dll_ctl`` high) for the partner's
refresh interval plus 89 cycles at the default exit length of 5 blocks, and
16 cycles more for each further block that the receiver asks for.

The drift bound of Physical Layer, Eye Training needs the eye edges in effect
to be less than 8,192 cycles of drift old whenever flits flow, and the
partner's transmitter keeps them so by the refresh interval of each idle
period (`Refresh Interval`_). At an entry the receiver's edges come either
from the catch-up update that followed the partner's last exit, or from a
tracking update at most one update period and a walk before the entry
(about 4,280 cycles, when the entry stops the next update). The partner's
transmitter cannot see which, but it knows when its last exit was. The
drift from the catch-up update to the step of the first catch-up update
after the next idle period is about the cycles from the first flit after the
exit to the entry decision, plus the refresh interval, plus 209 cycles and
16 for each exit block: the receiver's idle period exceeds the interval by
the exit, and the catch-up's step comes 358 cycles after its wake. The cap
loaded into *B* keeps that sum at most about 8,040 cycles at any exit
length. The floor of 3,072 cycles covers an entry at any age of the edges up
to 4,280 cycles: about 7,800 cycles at the default exit and 7,960 with the
longest. Both hold for every value of ``PM_TIMERS.REFRESH``, and for writes
to it in an idle period. They need the receiver's catch-up update to end
before the partner's next entry, which ``PM_TIMERS.STAY`` of at least 1,024
cycles ensures (`Idle Registers`_).

Moves in Idle
-------------

A receiver measures its eye edges only while the partner's transmitter is
awake, and drift from temperature moves every lane the same way, so many lanes
can fall due for an eye-copy move together. A receiver with a move due or in
progress therefore keeps the partner awake with HOLD. ``hsd_dll_ctl`` raises
``o_move_hold`` while any lane is due or a move runs (Physical Layer, Eye-copy
move), and the transmitter of the same die sets the ``hold`` bit in every flit
it sends. A transmitter in ACTIVE or STAY does not enter idle while its own
HOLD is set.

A transmitter in IDLE leaves it for its own HOLD (exit cause HOLD) only when
the HOLD is urgent, because each such exit costs its direction an exit and a
stay. The HOLD is urgent while two or more lanes of one module are due, or
while a due lane's near edge is within 3 codes of its range end (*L* ≤ 3 for
a move up, *H* ≥ 124 for a move down, with *L* and *H* as recorded at the
end of the lane's last update). ``hsd_dll_ctl`` shows it on
``o_move_urgent``. Otherwise the transmitter stays in IDLE, and the move
waits for the partner's next exit or refresh, which wakes this receiver. The
``hold`` bit then goes out in the flits that the own transmitter next sends.
The rule is the same in both builds.

The receiver of the partner keeps the ``hold`` bit of the last CRC-good flit
(``o_partner_hold`` of ``hsd_rx``). While it is set, that die's transmitter
does not enter idle, and one in IDLE leaves it (exit cause HOLD). A flit with
the bit clear ends the hold, and the entry count then starts again from 0.
Leaving the active state clears both holds. A corrupted flit changes nothing,
because the bit is taken only from CRC-good flits, and every flit repeats it.

With every lane of a direction due, the partner stays awake for a queue of
18 moves of some 500 cycles each, seven to an update period, about 10,250
cycles from the update that makes them due, in the bonded build as well, where the two modules move at
once. A lane falls due when an edge comes within 5 codes of
a range end and the move gains room, and the lane nearest its range end moves
first (Physical Layer,
Eye-copy move), so every move of such a batch starts at least about 2.5 codes
from the end at the drift limit of one code per 8,192 cycles.

Order of Events
---------------

The table below gives the outcome where events meet.

========================================  ====================================
Events                                    Outcome
========================================  ====================================
An exit cause in the cycle of the entry   The entry goes ahead. The cause is
decision or later                         owed, and the exit follows the
                                          minimum hold.
An exit cause in a cycle before the       The entry count returns to 0 and no
decision                                  entry is made.
A chunk taken in the cycle before the     Not quiet in that cycle, and the
decision or earlier                       flit stays in progress until the
                                          replay unit counts it, so no entry
                                          is made before its ack.
A chunk ready in the cycle of the         No chunk is taken. The chunk is an
decision or later                         exit cause after the minimum hold.
Own HOLD rises in the cycle of the        The entry goes ahead and both IDLE
decision or later                         flits carry ``hold`` clear. HOLD is
                                          an exit cause after the minimum
                                          hold once it is urgent.
A flit with ``hold`` set arrives while    The transmitter leaves IDLE after
this transmitter is in ENTRY or IDLE      the minimum hold, exit cause HOLD.
An IDLE flit and a CRC error in one       Each flit is processed in order. The
receive sequence                          IDLE flit enters idle if it is
                                          CRC-good, and the error is counted.
Both IDLE flits lost                      The receiver enters idle after
                                          8 invalid cycles on every lane.
The link leaves the active state in any   Both machines return to ACTIVE,
idle state                                ``o_phy_tx_elec_idle`` and
                                          ``o_phy_rx_low_power`` fall, and
                                          the training patterns follow.
Both directions idle and waking at once   Each direction exits on its own.
The partner leaves the active state       The receiver wakes when the
while this receiver is in IDLE            partner's lanes are driven again,
                                          sees null flits and no good exit
                                          block, and fails its exit. The
                                          retrain is recorded with cause 9
                                          (IDLE_EXIT) and counted in
                                          PM_EXIT_FAILS, because the
                                          partner's RETRAIN report takes
                                          longer over the sideband.
========================================  ====================================

Ports of hsd_pm
---------------

The ports of ``hsd_pm`` are listed below. Every output is a register.

===========================  ===  =====  =====================================
Port                         Dir  Width  Meaning
===========================  ===  =====  =====================================
``i_active``                 in   1      Link in the active state
``i_enable``                 in   1      ``PM_CTRL.ENABLE``
``i_partner_support``        in   1      Partner advertised idle support
``i_rx_framed``              in   1      The receiver has framed the
                                         partner's flits (``o_framed`` of
                                         ``hsd_rx``)
``i_partner_exit_blocks``    in   4      Exit length the partner asked for
``i_own_exit_blocks``        in   4      ``PM_CTRL.EXIT_BLOCKS``, at least 4
``i_entry_time``             in   16     ``PM_ENTRY.TIME``
``i_refresh``                in   16     ``PM_TIMERS.REFRESH``
``i_stay``                   in   16     ``PM_TIMERS.STAY``
``i_sw_exit``                in   1      Software exit request (pulse)
``i_egr_valid``              in   3      A chunk is ready in the egress
                                         queue of each protocol
``i_replay_busy``            in   1      A replay or retransmission is
                                         requested or running
``i_unacked``                in   1      A data flit is not acknowledged
``i_flit_busy``              in   1      A new flit is in progress
                                         (``o_pm_flit_busy`` of ``hsd_tx``)
``i_own_hold``               in   1      Own HOLD (``o_move_hold`` of
                                         ``hsd_dll_ctl``)
``i_own_urgent``             in   1      Own HOLD is urgent
                                         (``o_move_urgent`` of
                                         ``hsd_dll_ctl``)
``i_partner_hold``           in   1      Partner's HOLD (``o_partner_hold``
                                         of ``hsd_rx``)
``i_ack_owed``               in   1      An ack is owed
``i_nak_owed``               in   1      A NAK is owed
``i_cred_owed``              in   1      A credit return is not reported
``o_tx_idle_req``            out  1      Entry decision (pulse)
``i_tx_idle_start``          in   1      First cycle of electrical idle
``o_tx_exit_req``            out  1      Exit (pulse)
``i_tx_exit_done``           in   1      First flit after the exit started
``o_tx_hold``                out  1      Only null flits may start
``i_rx_idle_flit``           in   1      CRC-good IDLE flit received
``i_rx_map``                 in   80     Receive lane map
``i_rx_half``                in   1      Receive half width
``i_rx_fec``                 in   1      FEC in effect in the receive
                                         direction
``i_rx_parity_lane``         in   5      Physical lane of the receive
                                         parity lane
``i_rx_valid``               in   18     Valid of each physical lane after
                                         deskew
``i_phy_rx_elec_idle``       in   18     From the PHY
``o_phy_rx_low_power``       out  18     To the PHY
``o_rx_lanes``               out  18     Physical lanes of the receive map
``o_rx_idle``                out  1      Receiver in IDLE, WAKE or FRAME
``o_rx_gate``                out  1      Receive lane stages may stop
``o_rx_wake``                out  1      Wake (pulse)
``i_exit_comma``             in   1      A comma was seen on a map lane
``i_exit_framed``            in   1      First good exit block (pulse)
``i_exit_marker``            in   1      Marker position reached (pulse)
``i_exit_offset_err``        in   1      Comma at a wrong offset twice
``o_dll_catch_up``           out  1      Run the catch-up updates (pulse)
``o_retrain_req``            out  1      Exit failed, retrain (pulse)
``o_tx_state``               out  3      Transmit state
``o_rx_state``               out  3      Receive state
``o_exit_cause``             out  3      Cause of the last exit
``o_evt_entry``              out  1      Entry decision (pulse)
``o_evt_exit``               out  1      Exit (pulse)
``o_evt_refresh``            out  1      Exit by refresh alone (pulse)
``o_evt_false_wake``         out  1      False wake (pulse)
``o_evt_exit_fail``          out  1      Failed exit (pulse)
===========================  ===  =====  =====================================

Idle Registers
--------------

The idle registers follow the eye-copy move registers. They are listed below,
and the register map gives their access rules.

=======  ==================  ======  ===========  ============================
Offset   Name                Access  Reset        Content
=======  ==================  ======  ===========  ============================
0x01E0   PM_CTRL             RW      0x00000051   Enable, exit length, exit
                                                  request
0x01E4   PM_ENTRY            RW      0x00000100   Entry time
0x01E8   PM_TIMERS           RW      0x06001800   Refresh interval and stay
                                                  time
0x01EC   PM_STATUS           RO      see fields   Idle states, last exit
                                                  cause, partner parameters
0x01F0   PM_ENTRIES          RC      0x00000000   Entry decisions
0x01F4   PM_EXITS            RC      0x00000000   Transmit exits
0x01F8   PM_REFRESHES        RC      0x00000000   Exits by the refresh timer
                                                  alone
0x01FC   PM_FALSE_WAKES      RC      0x00000000   False wakes of the receiver
0x0200   PM_EXIT_FAILS       RC      0x00000000   Failed exits of the receiver
0x0204   PM_TX_IDLE_CYCLES   RC      0x00000000   Cycles with the transmit
                                                  lanes idle, saturating
=======  ==================  ======  ===========  ============================

The fields are listed below. Bits not listed read as zero and ignore writes.

============  =======  ================  =======  ============================
Register      Bits     Field             Reset    Description
============  =======  ================  =======  ============================
PM_CTRL       0        ENABLE            1        Idle allowed, and advertised
                                                  in parameter exchange
PM_CTRL       7:4      EXIT_BLOCKS       5        Exit blocks this receiver
                                                  asks for. Values below 4
                                                  are taken as 4.
PM_CTRL       8        EXIT              0        Writing 1 requests one
                                                  transmit exit. Reads as 0.
PM_ENTRY      15:0     TIME              256      Quiet cycles before entry,
                                                  0 turns idle off, 1 to 15
                                                  are taken as 16
PM_TIMERS     15:0     REFRESH           6144     Most cycles in IDLE before
                                                  a refresh exit. An idle
                                                  period may be cut shorter
                                                  (`Refresh Interval`_).
PM_TIMERS     31:16    STAY              1536     Cycles after an exit before
                                                  the next entry. At least
                                                  1,024, or the drift bound
                                                  can fail.
PM_STATUS     2:0      TX_STATE          0        Transmit state
PM_STATUS     6:4      RX_STATE          0        Receive state
PM_STATUS     10:8     EXIT_CAUSE        0        Cause of the last transmit
                                                  exit, 0 before the first
PM_STATUS     12       PARTNER_SUPPORT   0        The partner advertised idle
                                                  support
PM_STATUS     19:16    PARTNER_BLOCKS    0        Exit blocks the partner
                                                  asked for
PM_STATUS     20       HOLD              0        Own HOLD: a move of this
                                                  receiver is due or running
PM_STATUS     21       PARTNER_HOLD      0        The last CRC-good flit from
                                                  the partner had ``hold`` set
PM_STATUS     22       HOLD_URGENT       0        Own HOLD is urgent and
                                                  takes an idle transmitter
                                                  out of idle
============  =======  ================  =======  ============================

PM_STATUS.PARTNER_SUPPORT and PARTNER_BLOCKS are set at every parameter
exchange and cleared at a link-down. The counters count as the other event
counters do, and PM_TX_IDLE_CYCLES counts every cycle in which
``o_phy_tx_elec_idle`` is high. LINK_STATUS.RETRAIN_CAUSE takes the value 9
(IDLE_EXIT) for a retrain requested by a failed exit. Every fabric port
behaves in idle as in the active state, and ``o_link_up`` stays high. A
request to an idle direction is an exit cause and waits for the exit.

Parameter Exchange
------------------

A training response to a PARAM request carries the responder's
``PM_CTRL.ENABLE`` in bit 8 and its ``PM_CTRL.EXIT_BLOCKS`` (at least 4) in
bits 12:9, as sampled when the response is built. Each side thus learns from
the response to its own PARAM request whether the partner's receiver supports
idle and how many exit blocks it needs.
