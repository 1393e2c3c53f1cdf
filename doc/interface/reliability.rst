.. ============================================================================
.. reliability.rst : sequence numbers, acks, replay and credits
.. ============================================================================

Reliability
===========

Every data flit gets an 8-bit sequence number and a place in the replay buffer
of ``hsd_replay`` until an ack covers it. Acks are cumulative and ride in the
header of every flit. A receiver that sees a CRC error or a sequence gap sends
a NAK, and the transmitter then replays every unacknowledged flit, oldest
first (go-back-N). In selective mode the transmitter resends only the flit
that a selective NAK names, and the receiver holds the flits that follow it.
A replay timer covers lost NAKs and lost acks. Credits
(``hsd_credit``) keep the partner's receive queues from overflowing, so the
receiver never back-pressures the link.

The bonded build doubles the replay window and the reorder buffer. The
figures of this chapter that differ in that build are listed in `Bonded
Replay and Reorder Buffers`_, and every other rule holds as written.

Sequence Numbers and Replay Buffer
----------------------------------

The first data flit after reset or ``i_link_clear`` has sequence number 0, and
each further data flit takes the next number modulo 256. Null flits take no
number and are not stored. The window holds at most 64 flits, a quarter of the
number space, so a number in flight is never ambiguous.

The window is described by three numbers. The base is the oldest
unacknowledged flit, the next number goes to the next data flit, and the
replay pointer names the next flit to replay. The replay pointer equals the
next number when no replay runs. The buffer is one single-port RAM of
256 words of 512 bits, and beat *b* of the flit with number *s* is held at
address {*s*\ [5:0], *b*}. The four chunk tags of each flit are held in a flop
array. A first transmission writes the buffer, and a replay only reads it.

The ports of ``hsd_replay`` are listed below.

======================  =====  =====  ==========================================
Port                    Dir    Width  Meaning
======================  =====  =====  ==========================================
``i_link_clear``        in     1      Empties the window and restarts numbering
``i_link_active``       in     1      Link in the active state
``i_replay_all``        in     1      Replay everything outstanding (pulse)
``i_timeout``           in     12     Replay timeout in cycles, 0 turns it off
``o_mode``              out    2      Source of the next flit (register)
``o_seq``               out    8      Sequence number of the next flit
``o_beat``              out    512    Replayed beat, one cycle after its read
``o_tags``              out    8      Chunk tags of the replayed flit
``i_beat_pre``          in     1      Beat request from the transmitter
``i_beat_pre_idx``      in     2      Beat index of the request
``i_new_beat_valid``    in     1      Beat of a first transmission
``i_new_beat_idx``      in     2      Its beat index
``i_new_beat``          in     512    Its data
``i_new_flit_end``      in     1      Last beat of a first transmission
``i_new_flit_data``     in     1      The flit carried data (else null)
``i_new_flit_tags``     in     8      Its chunk tags
``i_hdr_valid``         in     1      Header of a CRC-good flit received
``i_hdr_ack_valid``     in     1      Its ack field is valid
``i_hdr_ack``           in     8      Its cumulative ack
``i_hdr_nak``           in     1      Its NAK bit
``o_timeout_burst``     out    1      Repeated timeouts, retrain requested
``o_evt_nak_rcvd``      out    1      A NAK was received
``o_evt_replay``        out    1      A replay started
``o_evt_timeout``       out    1      The replay timer expired
``i_sel_mode``          in     1      Selective replay in effect
``i_hdr_sel``           in     1      SEL bit of the header
``o_unacked_valid``     out    1      ``o_unacked_count`` is valid (pulse)
``o_unacked_count``     out    7      Data flits outstanding at the last
                                      ``i_link_clear``
``o_evt_sel_nak_rcvd``  out    1      A selective NAK was received
``o_evt_retransmit``    out    1      A selective retransmission started
``i_pm_hold``           in     1      Low-power idle allows only null flits
``o_pm_busy``           out    1      A replay or retransmission is requested,
                                      queued or running
======================  =====  =====  ==========================================

Flit Source
-----------

The transmitter samples ``o_mode`` and ``o_seq`` in the cycle of
``i_beat_pre`` with index 0, which is the start of the flit. ``o_mode`` is
a register. ``o_seq`` is a register, except that it shows the following
number in a flit start cycle in which a data flit ends on
``i_new_flit_end``. At full width the last beat of a new flit is written in
the start cycle of the next flit, and its number must not be given twice.
The source of each flit is decided in the cycle before its start, from the
state that the pointers will have after that cycle, in the order below.

=====  ============================================  ===========  ==============
Order  Condition                                     ``o_mode``   ``o_seq``
=====  ============================================  ===========  ==============
1      ``i_link_active`` low, ``i_pm_hold`` high,    RP_NULL      Next number
       or a replay requested
2      Queued flit outstanding, and the last flit    RP_REPLAY    Queued flit
       started is not a new flit
3      Queued flit outstanding                       RP_NULL      Next number
4      Replay pointer differs from the next number   RP_REPLAY    Replay pointer
5      Window not full                               RP_NEW       Next number
6      Otherwise                                     RP_NULL      Next number
=====  ============================================  ===========  ==============

Rows 2 and 3 apply only in selective mode (`Selective Retransmission`_). The
next number that ``o_seq`` shows with a null flit is the number that the next
new data flit will take, which the transmitter puts into every null flit.

A new flit is offered only while the window would still hold at most 64
flits with it, counting a new flit that is still in flight as a data flit.
A replay flit reads the RAM on each ``i_beat_pre`` of the flit,
and ``o_beat`` and ``o_tags`` are valid in the next cycle. A new flit's beats
are written when ``i_new_beat_valid`` is high. ``i_new_flit_end`` of a new
flit must arrive no later than the start of the next flit, and the
transmitter stops only at a flit boundary.

Acks
----

Every CRC-good flit's header is used. An ack *a* covers every number up to
*a*, and it frees the flits from the base to *a* when *a* lies in the window
(base to next number minus 1). Any other ack is ignored, and so is an ack with
``i_hdr_ack_valid`` low. A header in cycle *t* is registered in cycle *t* + 1,
checked against the window in that cycle and applied in cycle *t* + 2, so the
first flit start that sees its effect is in cycle *t* + 3. Apart from the
IDLE flits, acks of one receiver never go backwards, so a header checked
against a base that the previous header is about to advance is still
correct. The IDLE flits carry the ack of the entry decision, which can be
older than the ack of the flit before them. That ack lies outside the window
and is ignored.

An ack that frees flits beyond the replay pointer moves the pointer to the new
base in the same cycle, so a replay never sends a freed flit and ends when it
reaches the next number.

NAKs and Replay
---------------

A NAK frees the flits up to its ack as above and then requests a replay. A
timer expiry and ``i_replay_all`` request one in the same way. Every flit
that starts after the request is a null flit until the replay has started.
The replay starts at the first such null flit, taking the base as its first
flit, and its flits follow from the next flit start. This gap of one null flit
is needed because the last beat of a new flit is written in the cycle in which
the first replay beat would be read. A request in cycle *t* (cycle *t* + 2 for
a NAK received in cycle *t*) therefore gives a null flit at the first flit
start from cycle *t* + 1 and the oldest outstanding flit at the next one.

A NAK that arrives during a replay restarts it from the oldest outstanding
flit, behind one null flit. New flits wait until the replay pointer reaches
the next number. A request with nothing outstanding, such as a go-back-N NAK
whose own ack frees every flit, costs one null flit and starts no replay, and
``o_evt_replay`` does not pulse. Such a NAK still makes ``o_pm_busy`` high
until its null flit starts, so it wakes an idle transmitter, and the null flit
names the next number, which closes the partner's NAK episode. Replayed flits
keep their number, chunks and tags, and get a fresh header, credit field and
CRCs from the transmitter.

A go-back-N NAK, the timer and ``i_replay_all`` act in this way in both
replay modes. In go-back-N mode (``i_sel_mode`` low) ``i_hdr_sel`` is ignored
and every NAK is a go-back-N NAK.

Selective Retransmission
------------------------

In selective mode (``i_sel_mode`` high) a header with NAK and SEL set is a
selective NAK. It names one flit, the one after its ack, or flit 0 when
``i_hdr_ack_valid`` is low, because the receiver then has accepted nothing
since the link clear. The NAK frees the flits up to its ack like any ack and
queues a retransmission of the named flit. A selective NAK never starts a
go-back-N replay.

The queue holds one flit. A selective NAK frees every flit before the one it
names, so an earlier queued flit is no longer outstanding when a later one is
queued, and the later one takes its place. A NAK for the flit already queued
changes nothing. The queued flit is checked against the window in the cycle
in which the NAK is applied (cycle *t* + 2 for a header in cycle *t*) and in
every later cycle. Once its distance from the base is no longer below the
window count, it is dropped unsent. This covers a NAK for a flit that is not
outstanding, whether freed already or not yet sent, and a flit that an ack
frees while it waits.

The queued flit goes out at the next flit start, ahead of replayed and new
flits. A go-back-N replay that is running resumes after it. When the last
flit started is a new flit, a null flit goes first, because the last beat of
a new flit is written in the start cycle of the next flit. A selective NAK in
cycle *t* therefore gives the retransmission at the first flit start from
cycle *t* + 3, or at the next one if the flit before that start is new.
New flits follow the retransmission. The flit leaves the queue in its flit
start cycle, and a selective NAK for it that is applied in that cycle or
later queues it again.

A go-back-N replay that starts empties the queue, including a flit queued in
the same cycle, because the replay resends every outstanding flit.
``i_link_clear`` empties the queue. A retransmitted flit keeps its number,
chunks and tags like a replayed one.

Idle Hold
---------

``hsd_pm`` raises ``i_pm_hold`` from the entry decision of low-power idle to
the first flit after the exit. While it is high the decision gives RP_NULL,
so only null flits start, the IDLE flits among them. A requested replay
still starts at such a null flit, but its flits, like a queued
retransmission, wait until the hold ends. The timers run as usual. A flit
start in the first cycle of the hold uses the decision of the cycle before,
and ``hsd_pm`` raises the hold together with the entry request, one cycle or
more before the first IDLE flit starts.

``o_pm_busy`` is high while a replay is requested, a retransmission is
queued, or the replay pointer differs from the next number. It is formed
from registers, and it is one of the conditions that keep the transmitter
out of idle and wake it.

Replay Timer
------------

The timer counts the cycles in which the link is active, flits are
outstanding and no ack frees a flit. It restarts when an ack frees a flit,
when nothing is outstanding, when the link is not active and when it expires.
It expires when it has counted ``i_timeout`` cycles (register default 512),
requests a replay of everything outstanding and pulses ``o_evt_timeout`` in
the next cycle. A timeout of 0 turns the timer off.

Four expiries in a row without an ack freeing a flit pulse
``o_timeout_burst`` together with the fourth ``o_evt_timeout``. The count then
starts again, and an ack that frees a flit clears it. The link training state
machine answers the burst with a retrain.

Retrain and Link Clear
----------------------

While ``i_link_active`` is low only null flits are offered and the timer is
held at zero. A retrain keeps the window and the buffer, and on the return to
the active state ``i_replay_all`` replays every flit still outstanding.
``i_link_clear`` empties the window, drops any replay request and restarts
numbering at 0.

One cycle after every ``i_link_clear`` pulse, ``o_unacked_valid`` pulses
with ``o_unacked_count`` set to the window count (next number minus base) of
the cycle of the pulse, plus one when a new flit has started and its
``i_new_flit_end`` has not yet been registered, from 0 to 64. It counts the
data flits that were sent and not acknowledged, whose delivery to the partner
is unknown, and a new flit cut by the clear, whose chunks have left the egress
queues. Reset gives no pulse.

The events of ``hsd_replay`` are given below. Each is a one-cycle pulse.

========================  =====================================================
Event                     Pulses
========================  =====================================================
``o_evt_nak_rcvd``        Two cycles after a header with the NAK bit, of
                          either kind
``o_evt_sel_nak_rcvd``    Two cycles after a header with NAK and SEL, in
                          either mode
``o_evt_replay``          One cycle after a replay starts with flits
                          outstanding
``o_evt_retransmit``      One cycle after the flit start of each
                          retransmission
``o_evt_timeout``         One cycle after the timer expires
``o_timeout_burst``       With the fourth ``o_evt_timeout`` in a row
========================  =====================================================

Selective Receive Rules
-----------------------

With ``i_sel_mode`` high the receiver keeps the flits that follow a lost
flit in a reorder buffer, so that the sender retransmits only the lost one.
The buffer holds 32 flits. Beat *b* of the flit with number *s* is held at
address {*s*\ [4:0], *b*} of a 1R1W RAM of 128 words of 512 bits, and the
chunk tags of each entry are held in flops. Two numbers describe the buffer.
E is the next number to accept, and R is the oldest accepted flit whose
chunks have not all been released. Flits R to E - 1 are accepted, and flits
E + 1 to R + 31 can be held. Both numbers are 0 after reset and after
``i_link_clear``. ``o_ack_seq`` is E - 1, and ``o_ack_valid`` is high once a
flit has been accepted since then.

The outcomes for a CRC-good, well-formed data flit with number *s* are given
below, highest precedence first. Differences are taken modulo 256.

==============================  ==============================================
Condition                       Outcome
==============================  ==============================================
*s* - E from 128 to 255         Duplicate, dropped, ack owed
*s* - R of 32 or more           The flit does not fit, and the receiver falls
                                back to go-back-N
*s* already held                Duplicate, dropped
*s* equal to E                  Accepted, E advances by one
Otherwise                       Held
==============================  ==============================================

E advances over held flits at one flit per cycle. In every cycle in
LT_ACTIVE in which flit E is held, that flit is accepted and E advances by
one. This keeps up with the release, which takes four cycles per flit. The
header and credit field of every CRC-good flit are used on arrival, whatever
its outcome. A flit with a CRC error is dropped and counted, and in selective
mode it raises no NAK, because the gap shows at the next CRC-good flit.

Accepted flits are released in sequence order, one chunk position per cycle
and four per flit, with ``o_chunk_valid`` low for untagged positions, so
the chunk bus keeps the meaning it has in go-back-N mode. Release runs in
every link state. A release cycle is a cycle that starts with R different
from E, and R advances at the end of every fourth release cycle. A flit is
judged against R and E as they are at the start of its verdict cycle, and
the chunks are read from the buffer, so chunk 0 of a flit that is accepted
in cycle *t* leaves at the earliest in cycle *t* + 3. ``o_release_busy`` is
high while flits R to E - 1 remain or a read chunk has not yet left.

Selective NAK
~~~~~~~~~~~~~

The receiver keeps a third number T, one past the highest number shown by a
CRC-good data flit above E, or named by a CRC-good null flit. In selective
mode the sender's null flits carry the number that its next new data flit
will take, which is at most 64 above E. A null flit that names *n* with
*n* - E from 1 to 64 raises T to *n*, so a lost last flit is found by the
null flit behind it, and one with *n* - E from 65 to 255 is a protocol
error. T follows E when E reaches it, and it is set to E while ``i_state``
is not LT_ACTIVE. A hole is open when E is below T and flit E is not held.
Only the lowest hole, which is always E, is NAKed.

A hole opens when E is below T, flit E is not held and no selective NAK is
open. ``o_nak_req`` then rises with ``o_nak_sel`` high, and the NAK stays
open until E reaches T. The flit that takes it carries NAK, SEL and the ack
E - 1. Before the first acceptance since reset or ``i_link_clear`` the ack
is not valid, and such a NAK names flit 0, the first flit sent after
link-up.

Each time E advances while a NAK is open, a pending request is dropped at
the end of the cycle of the advance, so a NAK always names the E for which
it was raised. The new E is then judged as given below.

==========================================  ==================================
Condition at the new E                      Outcome
==========================================  ==================================
Flit E not held, and a flit above it held   NAK raised at once
E equal to T                                NAK closed and timer stopped
Otherwise                                   Timer restarted, no NAK
==========================================  ==================================

The NAK timer is loaded with ``i_nak_timeout`` at ``i_nak_sent`` and at
every advance of E while the NAK is open. When it expires with flit E not
held, the NAK is raised again, in cycle ``i_nak_timeout`` + 2 after the
later of the cycle of ``i_nak_sent`` and the first cycle in which
``o_ack_seq`` shows the current E. A hole that only null flits show, with
no flit held above E, is therefore NAKed when it opens and again only at
expiry. Before every go-back-N replay, which follows a fallback, a replay
timeout or a retrain, the sender sends a null flit that names its next new
number. With no flit held, the replay then fills the hole that this flit
opens in order and costs at most one selective NAK. A further held flit
while the NAK is open sends nothing.
``o_evt_sel_nak_sent`` pulses in the cycle after an ``i_nak_sent`` that
carried SEL.

Fallback
~~~~~~~~

A flit above E that does not fit ends selective recovery. In the cycle of
its verdict every held flit is discarded, E does not advance, and
``o_evt_fallback`` pulses in the next cycle. The receiver raises a NAK with
``o_nak_sel`` low, which makes the sender replay every unacknowledged flit,
and applies the go-back-N receive rules of the Flits and Slot Streams
chapter until E reaches the flit that did not fit. In this state it holds no
flit, and a CRC error, a data flit above E or a null flit that names a
number above E starts a go-back-N episode. When E reaches that flit the
selective rules resume, and a hole that is then open is NAKed at once.
Accepted flits are never discarded.

A flit numbered E that does not fit, because flits R to E - 1 fill the
buffer, is dropped and raises a go-back-N NAK without this state. The
release cannot be stalled, so this only guards the buffer. A go-back-N NAK
that is owed is never turned into a selective one, and it is kept until it
is sent.

Retrain, Link Down and Mode
~~~~~~~~~~~~~~~~~~~~~~~~~~~

While ``i_state`` is not LT_ACTIVE every held flit is discarded, any
pending NAK is dropped, the timer is stopped and a fallback ends. The
accepted flits keep draining. After a retrain the sender replays go-back-N
from its oldest unacknowledged flit, which is E or earlier.

``i_link_clear`` empties the buffer at once, including accepted flits. The
link training state machine therefore holds a link-down clear back until
``o_release_busy`` is low, which is at most 130 cycles after ``i_state``
leaves LT_ACTIVE.

``i_sel_mode`` changes only in training, and never in LT_ACTIVE or in the
first cycle after it, so that no flit is held when it changes. In go-back-N
mode no flit is held, and an accepted flit is dispatched directly as given
in the Flits and Slot Streams chapter. After a change of mode a flit
numbered E that arrives while ``o_release_busy`` is high counts as a
sequence gap, so that the two dispatch paths never meet. In either mode a
null flit that names a number 0 to 64 above E is well formed, and a header
with SEL set and NAK clear is a protocol error.

The selective message model of `Model Checking`_ covers these rules. It
showed that the fit check must come before acceptance and that a retrain
must keep the accepted flits, and the number T, the range of a null flit's
number and the end of a fallback given above were fixed while it was
written. The model follows the NAK rules above, including the owed
selective NAK that is dropped when E moves and the NAK left to the timer
when nothing is held above E.

The selective ports of ``hsd_rx`` are listed below.

========================  =====  =====  =======================================
Port                      Dir    Width  Meaning
========================  =====  =====  =======================================
``i_sel_mode``            in     1      Selective replay in effect
``o_nak_sel``             out    1      With ``o_nak_req``: the NAK is
                                        selective
``o_hdr_sel``             out    1      SEL bit of the header on
                                        ``o_hdr_valid``
``o_release_busy``        out    1      Accepted flits remain to be released
``o_evt_sel_nak_sent``    out    1      A selective NAK was sent (pulse)
``o_evt_fallback``        out    1      A flit did not fit (pulse)
========================  =====  =====  =======================================

Credits
-------

Credits count slots of the partner's receive queues. A packet of H header and
D data slots needs H + D credits of its class, granted at once before it
enters its egress queue. The seven classes and their default pools are listed
below.

=====  ================  ==============================  ============
Class  Name              Receiver queue                  Default pool
=====  ================  ==============================  ============
0      ``CLS_AXI_WR``    Manager AW and write data       512 slots
1      ``CLS_AXI_RD``    Manager AR                      64 slots
2-5    ``CLS_MSG0``-3    Message class 0 to 3            128 slots
6      ``CLS_STREAM``    Stream                          512 slots
=====  ================  ==============================  ============

Each class has an available count, zero after reset and ``i_link_clear``.
``i_pool_load`` loads the partner's pools from ``i_partner_pool``, and the
change of each pool reaches its available count three cycles after the pulse,
so a load after a retrain keeps the credits in use. A requester holds ``i_req_valid`` with the
packet's slot count on ``i_req_slots`` until ``o_gnt`` is high. ``o_gnt`` is
high in the same cycle exactly when the available count is at least the slot
count, and the slots are deducted at the end of that cycle. Grants are decided
on the registered count, so credits arriving in a cycle can be granted from
the next one. ``o_avail`` shows the available counts.

Credit Returns
--------------

On the receive side ``i_ret`` gives the slots freed in each class in each
cycle. The unit keeps a 13-bit count of freed slots per class since link-up,
wrapping at 8192. The credit field of each flit carries two entries of a class
number (7 means empty) and the class's count. The pending entry names the next
class, in rotation after the last one it named, whose count has changed since
it was last sent, leaving out the class of the rotate entry. The rotate entry
names classes 0 to 6 in turn, whatever their state, so every class is
refreshed within seven flits even after its last report was lost.

``o_tx_field`` is a register, and its counts include ``i_ret`` up to two
cycles earlier.
``i_tx_field_taken`` marks it as sent, which advances the rotation and records
the counts of both entries as reported. A field taken in two consecutive
cycles is sent twice. The rotation then passes over the next class, which is
refreshed within 14 flits in that round.

``o_owed`` is high while the count of some class differs from the count last
recorded as reported for it. It rises in the cycle after a freed slot is
counted. After ``i_tx_field_taken`` in cycle *t* it stays high only for
classes that the field did not carry and for slots freed in cycles *t* - 1
and later, which the field does not include. It is formed from registers.

For every received field (``i_rx_field_valid``) each non-empty entry adds the
difference between its count and the last count seen for its class, modulo
8192, to the available count. If both entries name one class, the pending
entry is ignored, because both come from one snapshot. A field received in
cycle *t* can be granted from cycle *t* + 4. A lost field costs only delay,
because the next count for the class covers it. A retrain keeps every count,
and ``i_link_clear`` zeroes them on both sides together.

The ports of ``hsd_credit`` are listed below.

=======================  =====  ==========  ===================================
Port                     Dir    Width       Meaning
=======================  =====  ==========  ===================================
``i_link_clear``         in     1           Zeroes every count
``i_pool_load``          in     1           Load ``i_partner_pool`` (pulse)
``i_partner_pool``       in     7 x 13      Partner's pool per class
``i_req_valid``          in     7           Credit request per class
``i_req_slots``          in     7 x 8       Slots requested
``o_gnt``                out    7           Request granted this cycle
``i_ret``                in     7 x 4       Slots freed this cycle
``o_tx_field``           out    32          Credit field for the next flit
``i_tx_field_taken``     in     1           ``o_tx_field`` was sent
``i_rx_field_valid``     in     1           Credit field of a CRC-good flit
``i_rx_field``           in     32          Its content
``o_avail``              out    7 x 13      Available credits per class
``o_owed``               out    1           A credit return is not yet reported
=======================  =====  ==========  ===================================

Model Checking
--------------

The replay protocol was checked in Murphi before the logic was written, in two
models kept with the design. Both check that every flit is delivered exactly
once and in order, that no flit is freed before the receiver has it, that the
window never overflows, and that delivery stays possible from every reachable
state. The models are listed below. The runs at the rate and window sizes of
the bonded build are given with that build (`Model Results`_).

===============  ========================================  ====================
Model            Contents                                  Size and states
===============  ========================================  ====================
Messages         Sender and receiver with replay, NAK and  4 numbers, window 2,
                 refresh timers and low-power idle of      2 flits per channel,
                 both transmitters, one channel each way   about 5.1 million
                 that drops or corrupts any flit, ack,
                 NAK and IDLE flit
Pipeline         ``hsd_replay`` cycle by cycle: decision   4 numbers, window 2,
                 register, ``o_seq`` path, ack stages,     2 beats per flit,
                 gap flit, RAM port, beat pipeline of the  about 2.2 million
                 transmitter, a lossy receiver
===============  ========================================  ====================

Both models pass. Variants of the pipeline model, each with one rule of this
section removed, failed as follows, and each failure is repeated by a
testbench case.

==========================================  ===================================
Rule removed                                Failure
==========================================  ===================================
Gap null flit before a replay               RAM read and written in one cycle
                                            when a trigger precedes the start
                                            of the flit after a new flit
``o_seq`` following a data flit that ends   The next new flit reuses its
in the start cycle                          number
Decision from the next-state pointers       At half width a new flit ending
                                            in the cycle before a flit start
                                            is not counted, and its number is
                                            given again
Replay pointer moved by an overtaking ack   The replay restarts on a freed
                                            flit
==========================================  ===================================

The message model showed that a window as large as the number space delivers
a flit twice, and that acks outside the window never arrive on an in-order
link, so ignoring them loses nothing. It treats timers as able to expire at
any time, so an early expiry must be harmless, and it is. Choices made while
writing the models were these: a NAK with nothing outstanding still costs one
null flit, the replay pointer follows overtaking acks rather than resending
freed flits, and the decision uses next-state values although the replay
request alone would also be safe from the registered value.

The message model was extended by low-power idle before the idle logic was
written. Null flits there name the next number, and besides delivery it
checks that both directions can settle in idle once no new data is offered
and the channels lose nothing more, with no NAK episode, owed NAK, owed ack
or replay request left and without help from the refresh timer. It was
reduced from 8 numbers and a window of 3 to the sizes above, because it did
not finish within five minutes at the old size. Variants with one rule
removed failed as follows, and each failure is repeated by testbench cases.

==========================================  ===================================  ==========================
Rule removed                                Failure                              Cases
==========================================  ===================================  ==========================
Null flits name the next number, and a      A corrupted null flit before an      link_null_crc_closed,
CRC-good null flit that names E closes      idle period keeps a NAK episode      link_null_crc_defaults,
the NAK episode                             open, and the receiver NAKs at       link_idle_null_crc,
                                            every NAK timeout                    link_idle_null_crc_half
A NAK with nothing outstanding costs one    Both IDLE flits are corrupted, and   replay_nak_idle,
null flit and wakes the transmitter         the idle sender never answers the    replay_nak_idle_half,
                                            NAKs                                 replay_sel_nak_idle,
                                                                                 replay_nak_empty
A CRC-good duplicate makes an ack owed      A replay that reaches an idle        link_dup_owed,
                                            receiver draws no ack, and the       link_sel_dup_owed
                                            replay timer expires until a
                                            retrain
The replay timer runs while the partner     A lost ack of an idle receiver is    replay_hold_timeout,
is idle                                     not recovered before a refresh       replay_hold_timeout_half,
                                                                                 replay_sel_hold_timeout
==========================================  ===================================  ==========================

A null flit that names a number above E is a gap, which recovers a lost last
data flit one NAK round trip after the null flit. The model passes without
this rule, because the replay timer recovers the flit later, and
link_null_gap checks the rule on its own.

The models leave out the timer values, ``o_timeout_burst``, link clear and the
inactive link, and the pipeline model lets the transmitter pause only between
flits. With 8 numbers the pipeline model has about 7 million states and runs
for longer than the five minutes allowed for a model run, so it is kept at 4
numbers, the smallest space in which numbers wrap during a replay of a window
of 2.

Selective replay was checked in the same way before its logic was written. A
third model extends the message model by the reorder window, both kinds of
NAK, null flits that carry the next number, the fallback, the retransmission
queue and retrains in any state, at 6 numbers, a sender window of 3, a
reorder window of 3 and 2 flits per channel (about 3.8 million states). A
reorder window of 2 never holds a flit above E just after E advances, so it
cannot reach the rule that NAKs such a hole at once. The
pipeline model gained the retransmission queue and runs in selective mode
(about 1.8 million states). Both pass, and both assert that the queue never
needs a second entry. The transmit rules of `Selective Retransmission`_ are
those that the models use. The sender cases found by the models are listed
below with the testbench cases that repeat them.

===========================  =========================  ======================
Rule removed, or case        Failure or outcome         Cases
===========================  =========================  ======================
Null flit numbered after     The gap null flit in       replay_sel_phases,
the ``o_seq`` bypass         front of a replay names    replay_sel_phases_half
                             the new flit that ends in
                             its start cycle, a number
                             below E at the receiver
Null flit between a new      RAM read and written in    replay_sel_first,
flit and a retransmission    one cycle                  replay_sel_first_half
Selective NAK whose ack is   Frees up to its ack and    replay_sel_stale
the last flit sent           queues nothing. The
                             receiver's rules no
                             longer send it
===========================  =========================  ======================

The selective models leave out the timer values and the link-down clear with
its wait for the accepted flits to drain.
