.. ============================================================================
.. flits.rst : flit layout, slot streams, transmit and receive rules
.. ============================================================================

Flits and Slot Streams
======================

Traffic crosses the link in flits of 256 bytes. A flit is four beats of 64
bytes, and each beat carries one chunk of four 16-byte slots, except the last,
whose fourth slot position holds the header, the credit field and two CRC-32
values. ``hsd_tx`` fills the chunks from the three egress slot queues, adds the
trailer, scrambles the beats and stripes them over the logical lanes.
``hsd_rx`` frames, descrambles and checks the flits, applies the receive
rules of the replay mode in effect and dispatches the chunks of accepted
flits to the protocol units.

Flit Layout
-----------

Byte *k* of a flit is bits 8\ *k* + 7 to 8\ *k*, and beat *b* holds bytes
64\ *b* to 64\ *b* + 63. The flit layout is given below.

=============  ===============================================================
Bytes          Content
=============  ===============================================================
0 to 63        Chunk 0, slots 0 to 3
64 to 127      Chunk 1, slots 4 to 7
128 to 191     Chunk 2, slots 8 to 11
192 to 239     Chunk 3, slots 12 to 14
240 to 243     Header
244 to 247     Credit field
248 to 251     CRC0 over bytes 0 to 127
252 to 255     CRC1 over bytes 128 to 247
=============  ===============================================================

Slot *s* of a chunk is bytes 16\ *s* to 16\ *s* + 15 of its beat. Both CRCs
are zlib's CRC-32 (reflected polynomial 0xEDB88320, initial value and final
XOR 0xFFFFFFFF) over their bytes in increasing order, stored least significant
byte first, so zlib's ``crc32`` over the same bytes returns the stored value.

Header
------

The header is the 32-bit word at bytes 240 to 243, least significant byte
first. Its fields are given below.

=======  ===========  ========================================================
Bits     Field        Meaning
=======  ===========  ========================================================
7:0      seq          Sequence number of a data flit. In a null flit the
                      number that the sender's next new data flit will take
15:8     ack          Last sequence number accepted by the sender's receiver,
                      0 when ack_valid is 0
16       ack_valid    ack is valid
17       nak          The sender's receiver requests a replay
18       is_data      Data flit (1) or null flit (0)
19       sel          With nak: the NAK is selective and asks for the one
                      flit after ack. Set without nak it is a protocol error
20       idle         IDLE flit: a null flit after which the sender's lanes
                      enter electrical idle
21       hold         The sender's receiver has an eye-copy move due or in
                      progress and asks the partner's transmitter to stay
                      out of idle
23:22    reserved     0
31:24    tags         Two bits per chunk, chunk *k* in bits 25 + 2\ *k* to
                      24 + 2\ *k*: 0 none, 1 AXI, 2 message, 3 stream
=======  ===========  ========================================================

A data flit has at least one tagged chunk, and a null flit has no tag. Every
flit carries the latest ack, the NAK request, the ``hold`` bit and a credit
field, whatever its type, except that both IDLE flits carry those of the
entry decision. A null flit that ends after the decision carries the latest
ack, so the IDLE flits can carry an older ack than the flit before them,
which the partner ignores (`Acks`_). The ``hold`` bit of an IDLE flit is
always 0, because a transmitter never decides to enter idle while its own
HOLD is set. The credit field is the 32-bit word from ``hsd_credit``, stored
like the header.

Slot Streams
------------

Each tagged chunk belongs to the stream of its tag. Within a stream, slots
follow each other as an unbroken sequence of packets across chunks and flits.
A chunk that is not full is padded with ``NOP_SLOT`` (all zeros) after its
last slot, and padding only appears between packets. Chunk 3 carries at most
three slots. An untagged chunk is all zeros.

Egress Slot Queue
-----------------

Every protocol stream has one ``hsd_slot_queue`` of ``DEPTH`` slots (default
32, a multiple of 4 from 16 to 32). The protocol unit writes whole packets
into it, possibly over several cycles, and ``hsd_tx`` takes chunks from it.
The ports are listed below.

===================  =====  =====  ===========================================
Port                 Dir    Width  Description
===================  =====  =====  ===========================================
``i_clear``          in     1      Synchronous flush of the queue, including
                                   a write in the same cycle
``i_wr_valid``       in     1      Write of ``i_wr_count`` slots
``i_wr_count``       in     3      Slots written, 1 to 4, slot 0 first
``i_wr_slots``       in     512    Slots to write
``i_wr_end``         in     4      Bit *k* set: slot *k* ends a packet
``o_wr_ready``       out    1      Room for four slots. A write is taken when
                                   ``i_wr_valid`` and ``o_wr_ready`` are high
``o_chunk_valid``    out    1      ``o_chunk_count`` is not 0
``o_chunk_more``     out    1      A take in this cycle still leaves a chunk
                                   offered in the next cycle
``o_chunk_count``    out    3      Slots offered, 0 to 4
``o_chunk_slots``    out    512    Offered slots, ``NOP_SLOT`` in unused
                                   positions
``i_chunk_take``     in     1      Consume the offered slots
``i_chunk_short``    in     1      With ``i_chunk_take``: consume at most
                                   three slots (chunk 3 of a flit)
===================  =====  =====  ===========================================

With *n* slots present, the queue offers four slots when *n* is at least 4, and
otherwise the slots up to and including the last packet end among them. A take
consumes the offered slots, or only three of them when ``i_chunk_short`` is
high, in which case the fourth is offered first in the next cycle.
``o_chunk_more`` is high only with four slots offered, when at least four
further slots or a further packet end are present. Slots written in one cycle
can be offered in the next, every output comes from a register, and the queue
sustains a take of four slots in every cycle while four slots are written in
every cycle. ``o_wr_ready`` is low in the first cycle after a reset or a
clear.

Chunk Arbitration
-----------------

The arbiter grants each beat of a new flit to one protocol in weighted
round-robin order, with protocol order AXI, message, stream. The current
protocol keeps the turn for up to its weight in consecutive chunks (a weight
of 0 counts as 1) while it has a chunk offered. When its weight is used up or
it offers nothing, the turn passes to the next protocol in order that offers
a chunk, however few slots that chunk holds. A beat with no chunk offered
carries an untagged chunk. The arbiter decides in the cycle of ``o_beat_pre``
from the offers of that cycle. A port taken in that cycle counts as offering
only when its ``o_chunk_more`` is high.

Under saturation the chunk shares equal the weight ratios, and a protocol with
a single slot waits at most for the turns of the two others, which is 30 beats
with the largest weights. The bonded build grants two beats per cycle to two
different protocols by the rule of `Two-Beat Arbitration`_.

Transmit Sequence
-----------------

In flit mode the transmitter first sends one marker, then flits back to back
with a marker after every 256 flits, until it enters low-power idle
(`Transmitter in Low-Power Idle`_). At full width one beat is sent per cycle,
and at half width one beat every second cycle. The bonded build sends a beat
pair per cycle at 32 lanes (`Lanes and Beats`_). A flit once started is always
finished, so a change of pattern or a retrain takes effect at a flit boundary
for ``hsd_replay`` and the egress queues, although the lanes switch to the new
pattern at once. ``i_link_clear`` abandons the flit in progress and restarts
with a marker.

The source of each flit is chosen by ``hsd_replay``. The transmitter pulses
``o_beat_pre`` with ``o_beat_pre_idx`` in the cycle before each beat. In the
cycle of the pulse with index 0 it samples ``i_rp_mode`` and ``i_rp_seq`` for
the whole flit. Note that at full width this is the cycle in which beat 3 of
the previous flit is offered on ``o_new_flit_end``, so ``i_rp_seq`` must
already count that flit when it is a data flit. The flit sources are given
below.

=============  ==============================================================
``i_rp_mode``  Flit sent
=============  ==============================================================
RP_NEW         Chunks from the arbiter. Each beat goes to ``hsd_replay`` in
               its beat cycle on ``o_new_beat_valid``, ``o_new_beat_idx`` and
               ``o_new_beat`` (beat 3 holds chunk 3 in bytes 0 to 47 and zeros
               above). Beat 3 also raises ``o_new_flit_end`` with
               ``o_new_flit_data`` and ``o_new_flit_tags``. A flit with no
               tagged chunk is a null flit and uses no sequence number.
RP_REPLAY      Beats and tags from ``hsd_replay`` on ``i_rp_beat`` and
               ``i_rp_tags``, valid in the cycle after each ``o_beat_pre``.
               The flit keeps its sequence number ``i_rp_seq``.
RP_NULL        A null flit
=============  ==============================================================

In the beat cycle a granted chunk is taken with ``o_egr_take``, and
``o_egr_short`` is high when it is chunk 3. In the beat cycle of beat 3 the
header is formed from ``i_ack_valid``, ``i_ack_seq`` and ``i_nak_req``, the
credit field ``i_cred_field`` is sampled, and ``o_hdr_sent`` and
``o_cred_field_taken`` pulse. When ``i_nak_req`` is high, the flit carries the
NAK bit and ``o_nak_sent`` pulses in the same cycle. The sequence field is
``i_rp_seq`` as sampled at the start of the flit, for null flits as well. The
finisher then computes CRC0 and CRC1 in two registered stages.

Lanes and Scrambling
--------------------

At full width logical lane *l* carries bytes 4\ *l* to 4\ *l* + 3 of each beat.
At half width logical lanes 0 to 7 carry bytes 4\ *l* to 4\ *l* + 3 in the
first cycle of a beat and bytes 32 + 4\ *l* to 35 + 4\ *l* in the second, and
logical lanes 8 to 15 send zeros. Byte 4\ *l* is in word bits 7:0. The
placement of the bonded build is given in `Lanes and Beats`_.

Each logical lane has its own LFSR of the kind described in `Lane Patterns`_.
Every flit word on the lane is XORed with the LFSR word, and the state then
advances by one word. At every marker the state is reseeded with the logical
lane's seed, so the first flit word after a marker uses the seed's word.
Markers are not scrambled. Outside flit mode ``o_tx_logical`` is zero.

``o_tx_pattern_word`` carries the pattern of every physical lane. Its PRBS
generators start from their seeds at reset and advance one word per cycle,
whatever the pattern, except while the lane clock is stopped in idle. A
training block starts with word 0 and block count 0 in the first cycle of the
training-block pattern. The pattern words are listed below.

==============  =============================================================
``i_pattern``   ``o_tx_pattern_word``
==============  =============================================================
PAT_OFF         Zero
PAT_PRBS        PRBS of the physical lane
PAT_TBLOCK      Training blocks, words 2 to 15 being the PRBS word of the cycle
PAT_FLIT        PRBS of the physical lane, for lanes without a logical lane,
                and exit blocks during an exit from idle
==============  =============================================================

Lane FEC in the Transmitter
---------------------------

The encoder of the lane FEC (Lane FEC chapter) sits behind the scramblers in
the lane stage. While ``i_fec`` is high it codes every cycle in which the lane
stage sends a beat, both cycles of a beat at half width, and its register
delays ``o_tx_logical`` by one cycle, with the check bytes on ``o_tx_parity``
in the same cycle. ``o_tx_pattern_word``, ``o_phy_tx_elec_idle`` and
``o_tx_pattern`` are delayed with it, so that all lanes of a cycle still leave
together and the lane map switches between flit and pattern words in step
with the words. In a cycle that is not coded, ``o_tx_parity`` carries the
word that the section Coded Cycles of the Lane FEC chapter gives, and an exit
block there is that of physical lane ``i_parity_lane``. While ``i_fec`` is
low, the FEC stage is bypassed and its clock is stopped, and every output and
latency is as without the encoder. The FEC ports of ``hsd_tx`` are listed
below.

====================  ===  =====  ============================================
Port                  Dir  Width  Description
====================  ===  =====  ============================================
``i_fec``             in   1      FEC in effect in the transmit direction
                                  (``o_tx_fec`` of ``hsd_lane_map``)
``i_parity_lane``     in   5      Physical lane of the parity lane
                                  (``o_tx_parity_lane`` of ``hsd_lane_map``),
                                  which must be 8, 16 or 17 while FEC is in
                                  effect
``o_tx_parity``       out  32     Parity lane word, in step with
                                  ``o_tx_logical``, used only while ``i_fec``
                                  is high
``o_tx_pattern``      out  2      ``i_pattern``, delayed by one cycle while
                                  ``i_fec`` is high, for the transmit
                                  multiplexers of ``hsd_lane_map``
====================  ===  =====  ============================================

``i_fec`` is registered and takes effect in the next cycle. It must change
only outside flit mode, which holds because the lane map is loaded in lane
repair. The lane outputs of the first cycle with the new setting carry no
word that the partner needs. After a rise they show what the FEC stage held
when FEC was last in effect (zeros after reset), and after a fall one word of
the lane stage is never sent. Training blocks are on the lanes at that time,
and the partner, whose aligners are already locked, needs no word of that
cycle.

In low-power idle the FEC stage runs for one cycle after the lane clock
stops, so that the pad reaches its outputs, and then stops as well. The PRBS
generators do not advance in that cycle, so the words driven on each lane
still continue its sequence without a gap, and ``o_phy_tx_elec_idle`` and
``o_pm_idle_start`` follow the delayed words.

Transmitter in Low-Power Idle
-----------------------------

``hsd_pm`` decides when the transmit direction enters and leaves low-power
idle (`Low-Power Idle`_), and ``hsd_tx`` carries it out. On an entry request
it sends two IDLE flits, then turns the drivers of all physical lanes off
and stops the clock of its finisher and lane stage. On an exit request it
turns the drivers on, sends the exit blocks and a marker, and resumes flits.
The idle ports of ``hsd_tx`` are listed below.

========================  ===  =====  ========================================
Port                      Dir  Width  Description
========================  ===  =====  ========================================
``i_link_active``         in   1      Link in the active state
``i_tx_map``              in   80     Transmit lane map (``o_tx_map`` of
                                      ``hsd_lane_map``)
``i_pm_idle_req``         in   1      Entry decision (pulse)
``i_pm_exit_req``         in   1      Exit (pulse)
``i_pm_exit_blocks``      in   4      Exit blocks the partner asked for.
                                      Values below 4 are taken as 4.
``o_pm_idle_start``       out  1      First cycle of electrical idle (pulse)
``o_pm_exit_done``        out  1      First flit start after an exit (pulse)
``o_hdr_sent``            out  1      The ack and NAK request were sampled
                                      into a header (pulse)
``o_phy_tx_elec_idle``    out  18     Electrical idle of every physical lane
``i_hold``                in   1      Own HOLD (``o_move_hold`` of
                                      ``hsd_dll_ctl``), sent in the ``hold``
                                      bit of every flit but the IDLE flits
``o_pm_flit_busy``        out  1      Register: a new flit is in progress,
                                      from the cycle after its first take
                                      through its beat 3
``i_test_enable``         in   1      Scan test mode: the clock gates of
                                      the lane stage and the FEC stage pass
                                      the clock
========================  ===  =====  ========================================

**Entry.** In the cycle of ``i_pm_idle_req`` the transmitter latches the ack,
the NAK and SEL bits and the credit field as it would for beat 3, and
reports them sent in that cycle with ``o_hdr_sent``,
``o_cred_field_taken`` and, for a NAK, ``o_nak_sent``. The next two flits
that start after that cycle while ``i_link_active`` is high are IDLE flits.
Each is a null flit with the ``idle`` bit set, the sequence field
``i_rp_seq`` of its start and the latched fields, whatever ``i_rp_mode``
says, and no chunk is taken for it. Its beat 3 gives no pulse on
``o_hdr_sent``, ``o_cred_field_taken`` or ``o_nak_sent``, and the finisher
computes its CRCs as for any flit.

No chunk is taken from the cycle after ``i_pm_idle_req`` until the two IDLE
flits have started, so a new flit that started before them without a chunk
goes out as a null flit, and a chunk that becomes ready after the decision
stays in its egress queue, where it is an exit cause. ``o_pm_flit_busy`` rises
in the cycle after the first chunk of a new flit is taken and stays high up
to and including the beat cycle of its beat 3 (``o_new_flit_end``). It is
low from the next cycle, in which ``o_pm_unacked`` of ``hsd_replay`` counts
the flit, so the idle unit never sees a quiet cycle while a data flit is in
progress. A flit whose first chunk is chunk 3 does not raise it, because
``o_pm_unacked`` rises in the cycle after that take. ``i_link_clear`` clears
it with the flit. This holds for the entry rule only. The replay window still
counts a new flit once its last beat is written (Reliability, Transmit
Rules).

**Idle.** No flit starts after the second IDLE flit, and a marker that falls
due there is not sent. The lane stage runs for one more cycle without a beat,
so each logical lane carries the zero word, as in any cycle without a beat,
marker or block, and the PRBS lanes take their next word. This pad word is
driven, because the partner's aligner builds every word from two received
words and the last flit word would otherwise straddle an undriven one. The
lane clock then stops, so the lane outputs hold the pad, and every register of
the finisher and the lane stage keeps its value. ``o_phy_tx_elec_idle`` rises
on every physical lane in the cycle after the pad is on ``o_phy_tx_word``, and
``o_pm_idle_start`` pulses in the same cycle. Electrical idle is high in
exactly the cycles in which ``o_phy_tx_word`` repeats the pad, and the PRBS
generators hold for those words, so the words driven on each lane continue its
sequence without a gap.

**Exit.** ``i_pm_exit_req`` starts the lane clock, and *N* exit blocks follow
on every physical lane, *N* being ``i_pm_exit_blocks`` sampled with the
request. ``o_phy_tx_elec_idle`` falls in the cycle in which the first exit
word is on ``o_phy_tx_word``. Block *b* (0 to *N* − 1) is a training block of
the physical lane whose count field holds *N* − 1 − *b*. A mapped lane
carries it on its logical lane, with the physical lane number from
``i_tx_map``, and ``o_tx_pattern_word`` carries it on every lane. The word
after the last block is the marker on the logical lanes in use, while lanes
without a logical lane return to PRBS. The scramblers are reseeded there and
the next marker follows 256 flits later. Flits follow the marker directly,
and ``o_pm_exit_done`` pulses in the cycle of the first flit's
``o_beat_pre`` with index 0.

**Leaving the active state.** When ``i_link_active`` falls, no further IDLE
flit starts and a flit in progress finishes. If it falls before the last
cycle of the second IDLE flit's schedule (the cycle of its ``o_beat_pre``
with index 3, or the cycle after at half width), flits simply go on. If it
falls in that cycle or later, up to the marker of the exit, the lane clock
runs again, exit blocks stop, and flit mode restarts with a marker as at
link-up, without ``o_pm_exit_done``. The lane words follow the normal pattern
from the cycle after ``i_link_active`` falls.

Receive Framing
---------------

``hsd_rx`` frames on the first cycle in which at least half of the active
logical lanes (16, or 8 at half width) flag a marker on ``i_marker``, while
``i_state`` is LT_PARAM or LT_ACTIVE. From then on it counts: 1,024 data
cycles per lane between markers at full width and 2,048 at half width (the
bonded counts are in `Lanes and Beats`_). The word at every expected marker
position is dropped and the descramblers are reseeded whether or not it
matched. In LT_ACTIVE an active lane without a marker there counts as a missed
marker (``o_evt_marker_miss`` pulses once per position), and a lane that
misses four expected markers in a row raises ``o_lost_lock``. Framing, the
miss counts and ``o_lost_lock`` are cleared in any other state and by
``i_link_clear``, and ``o_framed`` shows the framing. Low-power idle stops the
flit count and frames again at the marker after the exit blocks (`Receiver in
Low-Power Idle`_), and ``o_framed`` stays high meanwhile.

With ``i_fec`` high the lane FEC decoder is placed between the framing and
the descramblers. The framing works on the words as they arrive on
``i_word``, and its controls (flit data, marker position, beat index) are
delayed through the decoder together with the words. The cycles decoded are
therefore exactly the cycles framed as flit data, the first after a marker
included, while ``i_state`` is LT_PARAM or LT_ACTIVE and ``i_link_clear`` is
low. Markers, exit blocks and the words before framing are passed on
undecoded. The framing, the marker checks, ``o_framed`` and ``o_lost_lock``
keep their timing, and everything after the descramblers is two cycles
later. ``i_link_clear`` and leaving LT_PARAM or LT_ACTIVE empty the delay as
they clear the framing. With ``i_fec`` low the decoder is bypassed.
``i_fec`` may change only while the framing is cleared, which holds because
the receive map changes only in lane repair.

The FEC ports of ``hsd_rx`` are listed below.

=====================  ===  =======  ==========================================
Port                   Dir  Width    Description
=====================  ===  =======  ==========================================
``i_fec``              in   1        FEC in effect in the receive direction
``i_parity``           in   32       Word of the receive parity lane, aligned
                                     with ``i_word``
``i_parity_valid``     in   1        RX valid of the parity lane
``i_map``              in   16 x 5   Receive map, the physical lane of each
                                     logical lane
``i_parity_lane``      in   5        Physical lane of the receive parity lane
``o_fec_cnt``          out  40       Counts of one decoded cycle
                                     (``fec_cnt_t``), zero in every other
                                     cycle
=====================  ===  =======  ==========================================

``o_fec_cnt`` is a register. It holds the codewords corrected and
uncorrectable in the cycle and the bytes corrected on each physical lane.
A byte of logical lane *l* counts on lane ``i_map[l]`` and a check byte on
``i_parity_lane``.

Receive Rules
-------------

The rules below are those of go-back-N mode (``i_sel_mode`` low), and the
Reliability chapter gives the selective rules. A flit is processed only when
``i_state`` is LT_ACTIVE. During LT_RETRAIN the expected sequence number and
the ack are kept. A flit whose CRCs both match is CRC-good. A CRC-good flit
is a protocol error (``o_evt_proto_err``) and is otherwise ignored when it
has a nonzero reserved bit (bits 23:22) or SEL set with NAK clear, when it is a null flit
with a tag or with a number that is not 0 to 64 above the expected one, or
when it is a data flit with no tag or with the ``idle`` bit set. The bonded
build adds the rule of `Two-Beat Receive Rules`_, and its null flit ranges
are those of `Bonded Replay and Reorder Buffers`_. The outcomes for the other
flits are given below.

==============================  ==============================================
Flit                            Outcome
==============================  ==============================================
CRC error                       Dropped, ``o_evt_crc_err`` pulses
CRC-good null flit, seq equal   Header and credit field used, error episode
to the expected one             closed
CRC-good null flit, seq 1 to    Sequence gap: header and credit field used
64 ahead of the expected one
CRC-good data flit, seq equal   Accepted: header and credit field used,
to the expected one             tagged chunks dispatched, expected sequence
                                number and ack advanced, ack owed
CRC-good data flit, seq 1 to    Sequence gap: header and credit field used,
127 ahead of the expected one   payload dropped
Other CRC-good data flit        Duplicate: header and credit field used,
                                payload dropped, ack owed
==============================  ==============================================

A null flit names the sender's next new data flit, so one that names the
expected number shows that the receiver lacks nothing, and one that names a
higher number shows a lost data flit even when no data flit follows. An IDLE
flit is a null flit in all of these rules.

The expected sequence number is 0 after reset and after ``i_link_clear``.
``o_ack_seq`` is the last accepted sequence number, with ``o_ack_valid`` high
once a flit has been accepted. The header of every used flit appears on
``o_hdr_valid``, ``o_hdr_ack_valid``, ``o_hdr_ack`` and ``o_hdr_nak``, and its
credit field on ``o_cred_valid`` and ``o_cred_field``, for one cycle.

The chunks of an accepted flit leave on ``o_chunk_valid``, ``o_chunk_tag`` and
``o_chunk`` in four consecutive cycles, one per chunk position, with
``o_chunk_valid`` low for untagged chunks. The bonded build delivers a pair of
chunks per cycle. Chunk 3 has ``o_chunk_short`` high and slot 3 zero. The
chunk bus is never back-pressured.

A CRC error or a sequence gap starts an error episode when none is open. The
receiver then raises ``o_nak_req`` until ``i_nak_sent`` and starts the NAK
timer of ``i_nak_timeout`` cycles (register default 256) when the NAK is sent.
If the expected flit has not arrived when the timer expires, ``o_nak_req`` is
raised again, in the cycle ``i_nak_timeout`` + 2 after the cycle of
``i_nak_sent``. Acceptance of the expected flit closes the episode and drops any
pending request, and so does a CRC-good null flit that names the expected
number. A corrupted null flit therefore costs one NAK, not one every timeout.
The timer runs only in LT_ACTIVE, and a timeout of 0 resends the NAK in every
flit.

``o_ack_owed`` rises in the cycle after a flit is accepted, after E advances
over a held flit in selective mode, or after a CRC-good duplicate data flit
(below E) is taken, in either mode. It falls after a cycle of ``i_hdr_sent``
in which none of these happens. A header built in the cycle of an acceptance
still carries the old ack, so the acceptance wins.

``o_crc_burst`` is raised when a CRC error makes ``i_burst_count`` errors
within the last ``i_burst_window`` processed flits, counting the error itself
(register defaults 4 and 64). A count of 1 raises it on any CRC error, and a
count of 0 turns the detector off. It stays high until ``i_state`` leaves
LT_ACTIVE. The burst history is kept through a retrain, so one more CRC error
soon after a CRC-burst retrain can start the next.

``i_valid`` carries RX valid of each logical lane with its word. A flit whose
last beat was invalid on every lane of the map is dropped without a CRC error
and is not a processed flit for the burst window, because the partner's lanes
went idle in it. Any other flit with an invalid word counts as a CRC error
whatever its CRCs, so a lane that dies under traffic still trips the burst
detector. With FEC, a flit with an uncorrectable codeword counts as a CRC
error in the same way. ``i_parity_valid`` only decides whether a cycle is
decoded, and an invalid parity word alone does not make a flit a CRC error.

Receiver in Low-Power Idle
--------------------------

``hsd_pm`` raises ``i_pm_idle`` while the receive direction is in IDLE, WAKE
or FRAME (`Low-Power Idle`_). A CRC-good IDLE flit gives one pulse on
``o_idle_flit`` together with its header on ``o_hdr_valid``, which is how the
power unit learns of the entry. While ``i_pm_idle`` is high the receiver
drops every flit and counts no CRC error, missed marker or lost lock. From the
cycle after ``i_pm_idle`` rises it stops the flit count and waits for a
marker flag from at least half of the active lanes, as when it first frames.
The aligner raises that flag on every lane of the map at the marker that ends
the exit blocks, whether or not the word matched. The receiver drops the
word, reseeds its descramblers, and the next flit follows the normal receive
rules. A flit judged before that flag is dropped, and a flag while
``i_pm_idle`` is still high frames as well. The sequence state, the ack, the
NAK state and the burst history are kept through the idle period.

The idle ports of ``hsd_rx`` are listed below.

========================  ===  =====  ========================================
Port                      Dir  Width  Description
========================  ===  =====  ========================================
``i_valid``               in   16     RX valid of each logical lane, aligned
                                      with ``i_word``
``i_pm_idle``             in   1      Receiver in IDLE, WAKE or FRAME
                                      (``o_rx_idle`` of ``hsd_pm``)
``o_idle_flit``           out  1      CRC-good IDLE flit (pulse)
``o_ack_owed``            out  1      A flit was accepted or a duplicate
                                      taken since the last header
``i_hdr_sent``            in   1      The ack was sampled into a header
                                      (``o_hdr_sent`` of ``hsd_tx``)
``o_partner_hold``        out  1      The partner's HOLD, from the ``hold``
                                      bit of the last CRC-good flit
========================  ===  =====  ========================================

``o_partner_hold`` is a register. It takes the ``hold`` bit of every CRC-good
flit of either type (IDLE flits and flits that are otherwise dropped
included, but not a flit that is a protocol error) in the cycle after its
header is judged, keeps it while no CRC-good flit arrives, and is cleared
while ``i_state`` is not LT_ACTIVE and by ``i_link_clear``.

Simultaneous Events
-------------------

The outcomes of events that meet in one cycle are given below.

=======================================  =====================================
Events in one cycle                      Outcome
=======================================  =====================================
Slot queue write and take                Both take effect. The take consumes
                                         the offered slots and the write is
                                         placed behind all slots present.
Slot queue clear with a write or take    The clear wins and the queue is
                                         empty in the next cycle.
``i_link_clear`` during a flit           The flit is abandoned and the next
                                         flit mode starts with a marker.
``i_nak_sent`` and acceptance of the     The episode closes and no NAK is
expected flit                            raised again.
``i_nak_sent`` and expiry of the timer   Cannot meet, because the timer runs
                                         only after the NAK has been sent.
``i_hdr_sent`` and an acceptance or a    The ack stays owed.
duplicate
=======================================  =====================================

Latency
-------

The fixed latencies are given below, counted from the cycle of the event,
without and with FEC in effect in the direction concerned.

===============================================  ==================  ==================
Event                                            Cycles              Cycles with FEC
===============================================  ==================  ==================
``i_pattern`` to ``o_tx_pattern_word``           1                   2
``i_pattern`` to ``o_tx_pattern``                0                   1
First PAT_FLIT cycle to the marker on            5                   6
``o_tx_logical``
``o_beat_pre`` to its beat cycle (take, new      1                   1
beat, ``i_rp_beat``)
Beat cycle to the beat's words on                3 (second half at   4 (second half at
``o_tx_logical``, and to their check bytes on    half width: 4)      half width: 5)
``o_tx_parity`` with FEC
Last word of a flit on ``i_word`` to its         4                   6
header, ack, NAK request and chunk 0
Word of a decoded cycle on ``i_word`` to its     None                3
counts on ``o_fec_cnt``
Last word of the second IDLE flit on             3                   3
``o_tx_logical`` to ``o_phy_tx_elec_idle`` high
``i_pm_exit_req`` to the first exit word on      5                   6
``o_tx_logical`` and ``o_tx_pattern_word``
``i_pm_exit_req`` to ``o_phy_tx_elec_idle`` low  6                   7
``i_link_active`` low to ``o_phy_tx_elec_idle``  2 (at most)         3 (at most)
low
===============================================  ==================  ==================

A chunk offered in the cycle of ``o_beat_pre`` is on the lanes four cycles
later (five with FEC). The latency of the bonded build is given in `Bonded
Latency`_. An ack that ``hsd_rx`` updates reaches the lanes of the next
beat 3, at most 4 cycles later at full width, plus 3 cycles (4 with FEC).
