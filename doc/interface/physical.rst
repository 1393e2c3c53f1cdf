.. ============================================================================
.. physical.rst : PHY contract, eye training, alignment and lane map
.. ============================================================================

Physical Layer
==============

Each of the 18 physical lanes is received by two samplers with their own DLL
delay codes. The data sampler delivers the lane's bits and the monitor sampler
measures the eye while traffic runs. The receiver trains every lane in
parallel: it sweeps the data code against a PRBS pattern, centres the data
sampler in the eye, calibrates the monitor sampler on the same eye, and then
tracks drift. Word framing comes from a comma in a training block, and the
same block lets the receiver remove lane-to-lane skew. A lane map then places
the 16 logical lanes on the good physical lanes in each direction. The bonded
build applies each of these steps to the 36 lanes of two modules, as given in
`Bonded Link`_.

PHY Contract
------------

The PHY is outside the adapter and is modelled in the testbenches. Every
signal below exists once per physical lane and is synchronous to ``i_clk``.

==========================  ===  =====  ======================================
Signal                      Dir  Width  Meaning
==========================  ===  =====  ======================================
``o_phy_tx_word[p]``        out  32     Word to serialize, bit 0 first on the
                                        wire
``i_phy_rx_word[p]``        in   32     Data-sampler word, bit 0 received
                                        first
``i_phy_rx_valid[p]``       in   1      ``i_phy_rx_word[p]`` and
                                        ``i_phy_mon_word[p]`` are valid
``o_phy_data_code[p]``      out  7      DLL delay code of the data sampler
``o_phy_mon_code[p]``       out  7      DLL delay code of the monitor sampler
``i_phy_mon_word[p]``       in   32     Monitor-sampler word of the same cycle
                                        as ``i_phy_rx_word[p]``
``i_phy_clk_good[p]``       in   1      The lane's forwarded clock is present
``o_phy_tx_elec_idle[p]``   out  1      The lane driver is off
``o_phy_rx_low_power[p]``   out  1      Samplers and deserializer are off
``i_phy_rx_elec_idle[p]``   in   1      The lane is not driven
==========================  ===  =====  ======================================

The timing of the three power signals is given in `PHY Power Signals`_.

The PHY delivers one received word per cycle per lane, already in the adapter
clock. A new code takes effect within ``CODE_LATENCY`` = 4 cycles: the words
presented in the fourth cycle after a code output changes, and in every later
cycle, are sampled at the new code. Both code outputs are registered.

The DLL range is two UI with 64 codes per UI, so the eye repeats every 64
codes. A lane's eye has a centre *e* (0 to 63) and a width *w* in codes. A
sampler set to code *k* is inside a copy of the eye when
\|\ *k* − (*e* + 64\ *n*)\| ≤ *w*/2 − 1 for some integer *n*, and then samples
every bit correctly. Outside every copy its bits are errored. Codes one UI
apart sample neighbouring bits: a sampler in copy *n* + 1 delivers in word bit
*i* the bit that a sampler in copy *n* delivers in bit *i* + 1, so the word
framing moves one bit later on the wire. The monitor's delay line may be
offset from the data sampler's by up to 4 codes, so the monitor at code *k*
behaves like the data sampler at a code between *k* − 4 and *k* + 4.

Lane Patterns
-------------

Every lane has a 23-bit LFSR (x\ :sup:`23` + x\ :sup:`18` + 1) that advances
32 bits per cycle. The state holds the last 23 output bits with the newest in
bit 0. Each bit step outputs bit 22 XOR bit 17 and shifts it into bit 0, and
word bit 0 goes first. Lane *n* (the lane within its module in the bonded
build) is seeded with *n* × 2\ :sup:`18` + 0x2D4B1, and the first word of
lane 0 is 0x02F0A10D. The output obeys
*b*\ [*n*] = *b*\ [*n* − 18] ⊕ *b*\ [*n* − 23], which the receiver checks over
the last two received words without any word alignment.

A training block is 16 words, sent on every lane in the same cycle. Its words
are given below.

=======  =====================================================================
Word     Content
=======  =====================================================================
0        ``COMMA_WORD`` = 0xE19A_6762
1        Bits 31:13 ``TBLOCK_TAG`` = 0x6A5C3, bits 12:8 the physical lane
         number (within its module in the bonded build), bits 7:0 the block
         count, which increments by one per block and wraps at 256
2 to 15  PRBS words of the lane's LFSR
=======  =====================================================================

An exit block of low-power idle holds in bits 7:0 of word 1 the number of
blocks left before the marker instead (`Exit Blocks`_).

A marker is the word ``MARKER_WORD`` = 0xDB2A_5613, sent unscrambled on every
active lane in the same cycle.

Eye Training
------------

``hsd_dll_ctl`` trains all 18 lanes in parallel while the partner sends PRBS
on every lane. Its control ports are listed below.

=====================  =====  =====  =========================================
Port                   Dir    Width  Description
=====================  =====  =====  =========================================
``i_sweep_start``      in     1      Pulse: start a sweep, aborting any sweep,
                                     calibration or update in progress
``i_lane_enable``      in     18     Lanes to train, sampled at
                                     ``i_sweep_start``
``i_min_width``        in     7      Minimum data eye width in codes (register
                                     default 8)
``i_mismatch_limit``   in     4      Mismatched words a step or compare may
                                     have (``FEC_CTRL``, default 0)
``o_sweep_done``       out    1      Level: training finished and the final
                                     codes are in effect; cleared by
                                     ``i_sweep_start`` and by reset
``o_lane_pass``        out    18     Lane trained, valid while
                                     ``o_sweep_done`` is high
``o_eye_lo``           out    18x7   Low edge of each passing lane's data eye
``o_eye_hi``           out    18x7   High edge of each passing lane's data eye
``i_track_en``         in     1      Level: traffic is running, allow
                                     retrain requests, due flags and moves
``i_rx_good``          in     18     Lanes in use (the receive good set of
                                     Training Steps), taken one cycle late
                                     and held while ``i_track_en`` is high
``o_retrain_req``      out    1      Pulse: an eye edge reached a range end,
                                     or an eye-copy move failed
``i_pm_idle``          in     1      Level: the receiver is in low-power
                                     idle, no update or move starts
``i_pm_catch_up``      in     1      Pulse: run the catch-up updates after
                                     an idle period
=====================  =====  =====  =========================================

Training runs in steps. In each step the codes are set in one cycle, the next
8 words are discarded, and then a fixed number of words is checked. Each
sampler of a lane counts its mismatched words in the step, and the sampler
fails the step when the count exceeds ``i_mismatch_limit``. A checked word
received with ``i_phy_rx_valid`` low, or whose check uses such a word, fails
the step whatever the limit. The limit is taken from ``i_mismatch_limit`` in
the cycle before the step's codes are set, so a change never affects a step in
progress. With the limit at 0 a step fails on any mismatch. The step lengths
are given below.

===================  ===============  =============  =================
Phase                Checked words    Step length    Codes per lane
===================  ===============  =============  =================
Sweep                128              137 cycles     128
Calibration          32               41 cycles      data eye + 16
Tracking update      16               25 cycles      14
===================  ===============  =============  =================

**Sweep.** Both samplers of every lane step together through codes 0 to 127.
A word passes when it obeys the PRBS recurrence over the last two words. A code
is open when either sampler passes it. Each run of open codes is a candidate,
recorded as the sweep runs, and the codes of the run where the data sampler
passes form its data eye. A candidate is dropped when its run contains code 0
or code 127, when it has no data eye, or when its data eye is narrower than
``i_min_width``. Candidates whose run starts above code 2 and ends below code
125 are preferred to those that do not. Among equals the data eye centred
nearest code 64 is chosen, and the lower one wins a tie. Because the range ends
are judged on the run of both samplers, the monitor also sees the whole of the
chosen eye. The sweep takes 128 steps, or 17,536 cycles.

The preference can pick the copy farther from code 64 when the monitor's
offset carries the nearer copy's run to code 2 or 125. That copy would request
a retrain at the first tracking update, and the retrain would pick it again,
so it is taken only when no copy is clear of the ends. The choice is made on
the eyes as swept. Drift between the sweep and calibration can therefore leave
a lane whose eye centre was within about two codes of code 32 or 96 in the
copy that is by then slightly farther from code 64.

**Calibration.** Each lane with a chosen candidate then walks both samplers
together, one code per step, from 8 codes below its data eye to 8 codes above
it, clipped to the code range. The data sampler and the monitor are checked
against the PRBS recurrence in the same step. In each sampler's results the
run centred nearest the swept data eye that touches neither end of the walk is
its eye. A walk is good when both eyes are found and the data eye is at least
``i_min_width`` codes wide. Measuring both edges again in the same pass keeps
drift during the sweep out of the trained centre.

The walk is made twice over the same codes. The sides of a walk agree when
the data low edge minus the monitor low edge equals the data high edge minus
the monitor high edge. An eye that drifts across a code boundary between the
data edge and the monitor edge of one side changes that side's difference by
one code, and at a drift of one code per 8,192 cycles this can happen in at
most one of the two walks. The lane keeps the second walk when it is good and
its sides agree, or when the first walk is not good with agreeing sides.
Otherwise it keeps the first walk if that is good. The lane passes when the
walk it keeps is good.

The results of calibration, from the kept walk, are given below.

=======================  ===================================================
Output                   Value for a passing lane
=======================  ===================================================
``o_phy_data_code``      ⌊(data low edge + data high edge + *u*) / 2⌋
``o_phy_mon_code``       ⌊(monitor low edge + monitor high edge) / 2⌋
``o_eye_lo``             Data low edge
``o_eye_hi``             Data high edge
=======================  ===================================================

Here *u* is 1 when data low edge + data high edge is above the sum of the
edges of the data eye chosen in the sweep, and 0 otherwise. It is the lean
that tracking starts from (below), so a half-way centre is rounded toward
the drift seen since the sweep. A lane that fails has both codes at 64 and
its eye outputs at zero.
``o_sweep_done`` rises 5 cycles after the final codes are set, when they are
in effect. With eyes up to 60 codes wide, training from
``i_sweep_start`` to ``o_sweep_done`` takes at most 24,000 cycles.

**Tracking.** Tracking updates run from the end of training. The first
update starts 512 cycles after ``o_sweep_done`` rises, so that the drift
since calibration is taken out before the link comes up, and the next every
4,096 cycles after the start of the last, whether or not ``i_track_en`` is
high. The receiver cannot measure while it is in low-power idle, so after
every idle period it runs a catch-up update at once and counts the period on
from that (Tracking around idle). In an update, the monitor of every passing lane walks 7 codes centred
on its last measured low edge, then 7 codes centred on its last measured high
edge. Each monitor word is compared with the data word of the same cycle, so
the traffic content does not matter. The new low edge is one above the last
failing code of the low walk, and the new high edge is one below the first
failing code of the high walk. A walk with no failing code gives its outer
end code (the lowest code of the low walk, the highest of the high walk).

Cycles of an update are counted from the first cycle in which
``o_phy_mon_code`` shows the code of the first walk step (cycle 0). Cycle 0
of the first update is cycle *D* + 513, where *D* is the first cycle with
``o_sweep_done`` high, and cycle 0 of each later one is 4,096 cycles after
that of the last update. The update starts in cycle −2, and the code of its
first walk step is set in cycle −1. Walk step
*s* (0 to 13) shows its code from cycle 25\ *s*, the monitor's park code
appears in cycle 351, and the data code's step and the lane's due flag (below)
take effect in cycle 352. An update takes 357 cycles, from cycle −2 to cycle
354, and no eye-copy move is active in any of them.

After the walks, the data target is the calibrated data centre moved by the
monitor's drift since calibration, in half codes:

   target = data low + data high + (monitor low − calibrated monitor low) +
   (monitor high − calibrated monitor high)

The data code moves one code up when the target is at least twice the code
plus two, and one code down when it is at most twice the code minus two. A
target of twice the code plus one moves it up, and one of twice the code
minus one moves it down, only when the lane leans that way. Otherwise the
code stays, and it never moves by more than one code per update. The lean is
up after an update whose target is above the previous target of the lane,
down after one whose target is below it, and unchanged by an equal target.
Calibration sets it to *u*, and the previous target after an eye-copy move is
the moved calibration (data low + data high), so the jump does not change
it. The code thus goes to the whole code nearest the target and, when the
target is half-way between two codes, to the one on the side toward which
the target last moved. A steady drift is followed a step early in that way,
and a target that holds never makes the code alternate. The monitor then
parks at ⌊(new low edge + new high edge) / 2⌋. ``o_eye_lo`` and ``o_eye_hi``
follow the calibrated data edges moved by the drift of the matching monitor
edge.

A measured monitor edge or a tracked data edge at code 5 or below, or at code
122 or above, can make an eye-copy move of the lane due (below). A retrain is
requested only for a move that cannot be made, an edge at the range end
itself, or a lost eye, and only by an update whose results are taken while
``i_track_en`` is high. An update before link-up therefore moves the codes
and edges but requests no retrain and sets no due flag, and a lane that it
finds at a range end is retrained by the first update after link-up.

With the eye drifting up to one code per 8,192 cycles, in either direction
and with any change of direction, the applied data code stays within two
codes of the eye centre and inside the eye whenever the lanes carry flits,
from a link-up that follows the first update on and across idle periods,
with the idle registers within their limits (Low-Power Idle, Refresh
Interval, Idle Registers). The passing codes of an eye of even width place
its centre anywhere in an open interval of one code, so whichever way the
code leans it can be almost one code from the centre when an update decides
it. The error is therefore below one code plus the drift since the edges
that decided the code were measured for an even width, and half a code plus
that drift for an odd width. The bound thus needs those edges to be less
than 8,192 cycles old in every cycle that carries flits.

The code follows the centre of the two measured edges, and the low walk
measures its edge about 200 cycles before the high walk does, so that drift
counts from the middle of the two measurements, as early as about cycle 170
of the update that decided the code. In traffic the next update corrects the
code in its cycle 352, so the drift is at most about 4,280 cycles (0.53
codes). Every lane in use takes part in every update in traffic, because no
eye-copy move runs across the start of an update (Eye-copy move). Idle that
starts in cycle 348 of an update stops it, so the edges in effect at an idle
entry can be about 4,280 cycles old, and the step of the first catch-up
update reaches the PHY 358 cycles after ``i_pm_catch_up``. The partner's
transmitter bounds the idle period so that the sum stays below 8,192 cycles
(Low-Power Idle, Refresh Interval). An idle period whose entry may find
edges of any age up to that is given at most 3,072 cycles of the partner's
transmitter, for which the receiver is idle for 3,161 cycles at the default
exit. The drift is then at most about 7,800 cycles, an error below 1.96
codes for an even width, and about 7,960 cycles with the longest exit (1.98
codes). A longer idle period follows only an entry soon after the partner's
last exit, when the edges in effect are those of the catch-up update after
that exit, and its length is cut so that the drift is at most about 8,040
cycles at any exit length (1.99 codes). For an odd width every error is half
a code less. The figures are for the full link width; at half width the two
IDLE flits take 8 cycles more, which adds them to the drift.

**Tracking around idle.** While ``i_pm_idle`` is high no update and no
eye-copy move starts. An update that is still in its walks when ``i_pm_idle``
rises is stopped in that cycle. Its measurements are dropped, the data code
and the edges keep their values, and the monitor parks again at the centre of
its last measured edges. An update whose walks are done completes. The update
period runs on in idle and is counted from the start of the last update,
whether it completed or was stopped.

An ``i_pm_catch_up`` pulse starts the catch-up updates in the next cycle in
which ``i_pm_idle`` is low. ``hsd_pm`` gives the pulse in the first cycle of
every wake with ``i_pm_idle`` low, so no move starts between the wake and
the catch-up. They run back to back, each as a normal update
that moves the data code by at most one step. Their number depends on the
time since the last update that completed, counted in cycles from cycle −1
of that update to the cycle of the pulse, as given below. A pulse in cycle
8,191 of that update thus comes 8,192 cycles after it and starts two
catch-up updates.

==================================  ==================================
Cycles since the last update        Catch-up updates
==================================  ==================================
Below 8,192                         1
8,192 to 12,287                     2
12,288 to 16,383                    3
Each further 4,096                  One more, at most 31 in all
==================================  ==================================

An update stopped by idle does not count as completed. The next update starts
4,096 cycles after the start of the last catch-up update, and no eye-copy move
starts before the catch-up updates are done.

Eye-copy move
~~~~~~~~~~~~~

When an edge of a lane's eye comes within 2 codes of a range end, the monitor
can no longer see past it. A lane therefore falls due for a move when an edge
comes within 5 codes of a range end, which leaves margin for the drift while
other lanes move first, provided that the move gains room (below). The lane
then moves its data sampler to the copy of the eye 64 codes away while traffic
runs, instead of requesting a retrain. The aligner carries the lane's words on
the monitor sampler while the data code jumps (Aligner during an eye-copy
move), so no word is lost or changed. One lane moves at a time, and one lane
of each module in the bonded build. The move ports of ``hsd_dll_ctl`` are
listed below.

======================  =====  =====  ========================================
Port                    Dir    Width  Description
======================  =====  =====  ========================================
``o_move_active``       out    1      Level: a move is in progress on
                                      ``o_move_lane``
``o_move_lane``         out    5      Physical lane of the move
``o_move_down``         out    1      1: the copy 64 codes lower, 0: the copy
                                      64 codes higher
``o_move_to_mon``       out    1      Pulse: switch the lane to the monitor
                                      window
``o_move_to_data``      out    1      Pulse: return the lane to the data
                                      window
``o_move_commit``       out    1      With ``o_move_to_data``: 1 returns at the
                                      new offset, 0 at the old offset
``i_move_room_down``    in     18     The aligner has room for a move down
``i_move_room_up``      in     18     The aligner has room for a move up
``o_move_done``         out    18     Pulse per lane: a move completed
``o_move_fail``         out    18     Pulse per lane: a move ended without
                                      changing copy
``o_retrain_move``      out    1      With ``o_retrain_req``: the request is
                                      for a move that could not be made
``o_move_hold``         out    1      Level, registered: a lane is due or a
                                      move is in progress (own HOLD)
``o_move_urgent``       out    1      Level, registered: the own HOLD is
                                      urgent (Low-Power Idle, Moves in Idle)
======================  =====  =====  ========================================

``o_move_lane`` and ``o_move_down`` are stable while ``o_move_active`` is high.

**When a move is due.** At the end of every tracking update, each lane that
took part in it compares its measured monitor edges and its tracked data edges
(``o_eye_lo``, ``o_eye_hi``) with the range. On each side the edge nearer the
range end of the two is taken, which gives the near low edge *L* and the near
high edge *H*. A move gains room when the copy's near edge after the move
(*L* − 64 from code 0 for a move down, *H* + 64 from code 127 for a move up)
is farther from that end than the near edge is from its own end now, and
inside the copy check's limits of codes 3 and 124. A move is due only when it
gains room, because a copy no farther from its end than the eye is now would
itself fall due for the move back. The outcomes are given below, in order of
precedence.

==========================================  ==================================
Edges after the update                      Outcome
==========================================  ==================================
A measured low edge above the high edge,    Retrain request, cause EYE_EDGE
or any edge at code 0 or 127
*L* ≤ 5 and *H* ≥ 122                       Retrain request, cause EYE_EDGE
*H* ≥ 122, *L* + *H* ≥ 192 and *L* ≥ 67     Move down due
*L* ≤ 5, *L* + *H* ≤ 62 and *H* ≤ 60        Move up due
Otherwise                                   Not due
==========================================  ==================================

The due flag is decided again at the end of every update in which the lane
takes part, in cycle 352 of the update. It is cleared when the lane's move
starts, and it is 0 in every cycle after one in which ``i_sweep_start`` is
high or ``i_track_en`` is low, so no update can set it then. A due lane that
waits behind other moves keeps tracking, so an edge that reaches code 0 or 127
before its move starts ends in a retrain with cause EYE_EDGE. A queue of all
18 lanes takes about 10,600 cycles, and at a drift of one code per 8,192 cycles
an edge needs more than 40,000 cycles to go from code 122 to code 127 (or from
5 to 0), so this happens only when drift is far faster than the limit.

Only the lanes of ``i_rx_good`` carry flits, and only they can fall due or
request a retrain. A lane that passed training but is left out of the good
set, for example because alignment could not deskew it, is tracked like any
passing lane, but it sets no due flag and requests no retrain whatever its
edges, so it never moves and never raises ``o_move_hold`` or
``o_move_urgent``. The aligner gives such a lane no room, so a move of it
would fail. The due flag of a lane is 0 from the second cycle after one in
which the lane is outside ``i_rx_good``.

A lane with an edge within 5 codes of a range end whose move gains no room is
not due. It keeps tracking without raising ``o_move_hold``, and either drift
later makes its move gain room or its edge reaches the range end and a retrain
with cause EYE_EDGE follows. An eye whose near edges span 61 codes or more
(*H* − *L* ≥ 60) never gains room from a move and always ends in that retrain.
A move to a copy 64 codes away changes *L* + *H* by 128, so the lane is not due
again in the other direction.

**Order.** A move can start when ``i_track_en`` is high, no tracking update
occupies the cycle, the longest move would end before the next update
occupies a cycle, no other move of its module is in progress and at least
one lane is due. Once these have held for three cycles in a row,
``o_move_active`` rises in the next cycle. It rises only in cycles 358 to
3,575 of an update period, counted as the cycles of the last update, so
that even a move that fails after the jump (last active cycle 518) ends by
cycle 4,093, before cycle −2 of the next update. The first move after an
update that finds a lane due therefore starts in cycle 358 of that update,
and a queue of completed moves starts one every 510 cycles, with
``o_move_active`` low for three cycles between them: seven moves in cycles
358, 868, 1,378, 1,888, 2,398, 2,908 and 3,418 of an update period, and the
next in cycle 358 of the next update. The lane taken is the due lane whose
near edge is closest to its range end, as recorded at the end of its last
update. For a move up that distance is the near low edge, and for a move
down it is 127 minus the near high edge. Of lanes at the same distance the
lowest-numbered is taken. No lane is moving when an update starts, so every
lane in use takes part in every update. The moving lane's data code changes
only by the jump and its return.

A retrain request bars every move start from the cycle in which
``o_retrain_req`` is high until a cycle in which ``i_track_en`` is low or
``i_sweep_start`` is high, because the retrain trains every lane again. The
due lanes keep their flags and ``o_move_hold`` while they wait. A move whose
``o_move_active`` rose before the request runs on until it ends or is cut
short (below). The bar also follows the request of a failed move, so the
lanes queued behind it wait for the retrain, and an update that requests a
retrain starts no move in cycle 358.

``o_move_hold`` is high in every cycle after one in which a lane is due or
``o_move_active`` is high, and low in every other cycle. It rises in cycle 353
of an update that finds a lane due and stays high through the queue of moves
and through an idle period, in which the due flags are kept. It falls in the
cycle after the first cycle with ``o_move_active`` low when no lane is due,
and two cycles after a cycle in which ``i_track_en`` is low or
``i_sweep_start`` is high. A move cut by idle leaves its lane not due until
the first catch-up update decides the flag again, so ``o_move_hold`` falls in
idle when no other lane is due.

``o_move_urgent`` is high in every cycle after one in which the due lanes
meet the urgency rule of Moves in Idle, and low in every other cycle. It is
decided on the due flags and the near edges of the same cycle, so it rises
with ``o_move_hold`` when an update makes two lanes due at once, and it
falls when a move starts and leaves fewer than two lanes of its module due
with none within 3 codes of its range end.

**Sequence.** Cycles below are counted from the first cycle with
``o_move_active`` high (cycle 0). The steps of a completed move are given
below.

=======================  =========  ==========================================
Step                     Cycles     Action
=======================  =========  ==========================================
Room                     −1         ``i_move_room_down`` or
                                    ``i_move_room_up`` of the lane, for the
                                    direction of the move, is sampled
Copy walk                2 to 351   14 steps of 25 cycles on the monitor, as
                                    in a tracking update, around the copy's
                                    expected edges
Copy check               352, 353   Copy edges and new data edges judged
Park compare             353 to     Monitor set to the copy's centre in cycle
                         425        353, then monitor words of cycles 359 to
                                    422 compared with the data words moved by
                                    one bit
Switch                   426        ``o_move_to_mon`` high, and the data code
                                    set to the copy (output changes in 427)
Compare after the jump   427 to     Data words of cycles 439 to 502 compared
                         505        with the monitor words of the same cycles
Return                   506        ``o_move_to_data`` and ``o_move_commit``
                                    high
Calibration moved        507        ``o_move_active`` low, ``o_move_done``
                                    pulse, new calibration in effect
=======================  =========  ==========================================

The expected copy edges are the monitor's last measured edges moved by 64
codes in the direction of the move. In walk step *s* (0 to 13), which starts
in cycle 2 + 25\ *s*, the monitor code is set to the expected low edge plus
*s* − 3 for *s* up to 6, and to the expected high edge plus *s* − 10 after
that, clipped to the code range (output changes in 3 + 25\ *s*). The words
of the next 5 cycles are discarded and the 16 after them are compared. The
copy's low edge is one above the last failing code of the low walk, and its
high edge is one below the first failing code of the high walk.

At the copy the monitor samples the neighbouring bit (PHY Contract). In the
walk and the park compare, a monitor word of a move down is compared with
bits 30 to 0 of the data word of the same cycle in bits 31 to 1 and bit 31 of
the data word before it in bit 0. For a move up it is compared with bits 31 to
1 of the data word of the same cycle in bits 30 to 0 and bit 0 of the next
data word in bit 31. In every compare of the move, a word is mismatched when
any bit differs. A walk step, the park compare and the compare after the jump
each fail when more words are mismatched than ``i_mismatch_limit`` allows, or
when ``i_phy_rx_valid`` was low for any word used, as in a training step.
Walk step *s* takes the limit from ``i_mismatch_limit`` in cycle 2 + 25\ *s*,
the park compare in cycle 353 and the compare after the jump in cycle 426.

The copy check computes the new calibrated data edges as the calibrated data
edge plus the copy's edge minus the calibrated monitor edge, for each side.
The copy is usable when all of the following hold:

- the low walk has a failing code and passes at its last code, and the high
  walk has a failing code and passes at its first code;
- the copy's low edge is not above its high edge, and its width (high − low
  + 1) is at least ``i_min_width``;
- both copy edges and both new data edges are between codes 3 and 124;
- the data code is 64 or above for a move down, or below 64 for a move up.

In the last active cycle of a completed move, the monitor calibration and the
measured monitor edges become the copy's edges, and the calibrated data edges
become the new data edges. This gives every later target the value it would
have if both calibrations had moved by 64 codes. ``o_eye_lo`` and
``o_eye_hi`` show the new data edges, the monitor stays at the copy's centre,
and tracking goes on at the next update. A completed move keeps
``o_move_active`` high for 507 cycles. The one-step rule of tracking holds
while the data sampler's words are used, and between ``o_move_to_mon`` and
``o_move_to_data`` they are not, so the jump and its return do not break it.

**Failures.** A move that fails ends with the lane's data code, monitor
calibration and data edges unchanged, and its monitor back at the centre of
its last measured edges. The failures are given below.

=========================  ============  =====================================
Failure                    Last active   Actions
                           cycle
=========================  ============  =====================================
No room in the aligner     1             None
Copy not usable            354           None
Park compare fails         426           None
Compare after the jump     518           Data code back to the old code in
fails                                    cycle 506 (output changes in 507),
                                         then ``o_move_to_data`` with
                                         ``o_move_commit`` low in cycle 518
=========================  ============  =====================================

After a failure ``o_move_fail`` pulses for the lane in the first cycle with
``o_move_active`` low, and ``o_retrain_req`` pulses with ``o_retrain_move`` in
the cycle after. A completed move pulses ``o_move_done`` in the same cycle
instead, and requests nothing. Each pulse counts once in the lane's MOVES or
MOVE_FAIL field of LANE_MOVE0 to LANE_MOVE17 (Registers). The LTSM records a retrain requested with
``o_retrain_move`` as MOVE_FAIL, and the training that follows picks a copy as
usual. When a failed move and an eye edge request a retrain in the same
cycle, ``o_retrain_move`` is high. A request in the cycle right after another
one is not made, because the first one already starts the retrain.

**Moves cut short.** When ``i_track_en`` is low or ``i_sweep_start`` is high
in a cycle of a move, ``o_move_active`` is low from the next cycle, no pulse is
given and no retrain is requested. A data code at the copy returns to the old
code in that next cycle, and the aligner abandons the move (Aligner during an
eye-copy move). A reset ends a move in the same way, with every register at
its reset value. Either way the next sweep sets every code and calibration of
the lane afresh.

``i_pm_idle`` cuts a move in the same way, except in the cycle of a committed
return (``o_move_to_data`` with ``o_move_commit``), in which the move completes
because the aligner takes the return in that cycle. No sweep follows a cut by
idle, so the lane keeps its calibration, and the move falls due again at the
end of the first catch-up update if the lane's edges still call for it.

Alignment and Deskew
--------------------

``hsd_align`` frames every enabled lane on the comma and delays the lanes
that it keeps to match the latest of them. Its ports are listed below.

=====================  =====  =====  =========================================
Port                   Dir    Width  Description
=====================  =====  =====  =========================================
``i_search``           in     1      Pulse: drop every lock and deskew and
                                     search again
``i_lane_enable``      in     18     Lanes to align; a disabled lane is held
                                     unlocked
``o_lane_locked``      out    18     Lane locked on the comma
``o_lane_deskewed``    out    18     Lane locked and deskewed
``o_done``             out    1      Alignment has ended (**End of
                                     alignment** below), held until
                                     ``i_search``
``o_word``             out    18x32  Aligned and deskewed word of each lane
``o_marker``           out    18     ``o_word`` of a locked lane equals
                                     ``MARKER_WORD``
``o_valid``            out    18     ``o_word`` of a locked lane was received
                                     valid
``i_test_enable``      in     1      Level: every clock gate of the unit
                                     passes the clock (scan test)
=====================  =====  =====  =========================================

**Lock.** Each lane keeps its last two received words as a 64-bit window, the
previous word first on the wire. The word at bit offset *k* (0 to 31) is bits
*k* to 31 of the previous word followed by bits 0 to *k* − 1 of the current
word. All 32 offsets are compared with ``COMMA_WORD`` in every cycle. After a
comma at offset *k*, the lane expects the next comma at the same offset
exactly 16 words later, and it locks at the fourth comma in a row. A comma
missing from its expected place restarts the count. Words from a cycle with
``i_phy_rx_valid`` low never match. A lock holds until ``i_search``, reset or
the lane's enable falling; lost lock in the active state is detected from
missing markers by the receiver.

**Deskew.** In the bonded build the deskew below runs within each module,
and a module delay line then aligns the two modules (`Cross-Module Deskew`_).
After lock, every training block word 1 seen on a lane (the word
after a comma, with ``TBLOCK_TAG`` in bits 31:13) gives the lane's arrival
time minus 16 times its block count, modulo 4,096. That value is the same for
lanes with the same skew, whatever block they saw, so a skew of exactly 8
words is never taken for minus 8. A lane takes the value once two blocks in a
row agree on it, so a bit error in one block count cannot set a wrong delay,
and the lane is then measured.

The deskew keeps the largest set of measured lanes that arrive within 8
words of each other. Each measured lane is tried in turn as the latest lane,
from lane 0 up, and the try counts the measured lanes that arrive 0 to 8
words before it. The first try with the largest count gives the kept lanes.
The tried lane gets no delay, and every other kept lane is delayed by its
distance from it. Every other enabled lane is left out of the deskew, whether
it arrived too early or too late, never locked or was never measured. It
stays not deskewed until the next search and can still show its lock.

**End of alignment.** Alignment ends when every enabled lane is measured, or
256 cycles after the first cycle in which a lane is measured, whichever comes
first. A lane measured after that takes no part. The kept lanes show
``o_lane_deskewed`` 25 cycles after the end, and ``o_done`` rises one cycle
later. The window is counted from the first measured lane and not from
``i_search``, because the partner can start its training blocks long after
the search. Without a measured lane, or with no lane enabled, alignment does
not end and the state timeout of training applies. A kept lane whose enable
falls after the end is deskewed again, at the same delay, once it is measured
again, and ``o_done`` stays high meanwhile.

**Timing.** A word whose first bit arrives in received word *n* appears on
``o_word`` in cycle *n* + 5 + *d*, where *d* is the lane's delay, and
``o_marker`` and ``o_valid`` have the same timing. ``o_valid`` is high when
``i_rx_valid`` was high for received word *n* and, unless the lane's bit
offset is 0, for word *n* + 1, which holds the rest of the word. Deskewed
lanes therefore present words sent in the same cycle together. With
error-free training blocks on the lanes from ``i_search`` or reset on, and
skew up to 8 words, ``o_done`` rises within 200 cycles when every enabled
lane is measured and within 400 cycles when an enabled lane is never
measured. ``o_word`` keeps its framing and delays in every
later state until the next search, except where an eye-copy move changes
them without changing the word stream (below).

Aligner during an eye-copy move
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

During an eye-copy move the aligner of the moving lane takes its words from
the monitor sampler while the data sampler jumps to the copy of the eye 64
codes away. One lane moves at a time, or one of each module in the bonded
build, whose aligner has these ports once per module. The move ports are
listed below.

=====================  =====  =====  =========================================
Port                   Dir    Width  Description
=====================  =====  =====  =========================================
``i_mon_word``         in     18x32  Monitor word of every lane
                                     (``i_phy_mon_word``)
``i_move_active``      in     1      Level: a move is in progress on
                                     ``i_move_lane``
``i_move_lane``        in     5      Physical lane of the move
``i_move_down``        in     1      1: the copy 64 codes lower, 0: the copy
                                     64 codes higher
``i_move_to_mon``      in     1      Pulse: switch the lane to the monitor
                                     window
``i_move_to_data``     in     1      Pulse: return the lane to the data
                                     window
``i_move_commit``      in     1      With ``i_move_to_data``: 1 returns at
                                     the new offset, 0 at the old offset
``o_move_room_down``   out    18     A move to the lower copy is possible
``o_move_room_up``     out    18     A move to the higher copy is possible
=====================  =====  =====  =========================================

``i_move_lane`` and ``i_move_down`` must be stable while ``i_move_active`` is
high. In every cycle with ``i_move_active`` high the aligner registers the
monitor word of ``i_move_lane``, and it keeps the last two monitor words and
bit 31 of the word before them. This monitor window is kept in step with the
lane's data window, so words received in the same cycle sit side by side.

A sampler at the copy 64 codes lower delivers each bit one place later in the
word than the data sampler (PHY Contract), so the word at data offset *k* is
found in the monitor window at offset *k* + 1. At the copy 64 codes higher it
is found at offset *k* − 1. Offset 32 is the whole later monitor word, and
offset −1 is bit 31 of the oldest word followed by bits 0 to 30 of the next.
The aligned word is therefore the same wire word in both windows, with the
same latency.

**Switch timing.** A pulse is sampled on the rising edge that ends the cycle
in which it is high, called cycle *c* below. The aligner switches after a
fixed number of cycles and never waits for a handshake. The received words
that form the aligned words around each pulse are given below, by the cycle
in which they were presented on ``i_mon_word`` or ``i_rx_word``.

==================  =========================  ==============================
Pulse in cycle *c*  Last aligned word of the   First aligned word of the new
                    old window                 window
==================  =========================  ==============================
``i_move_to_mon``   Data words of *c* − 2 and  Monitor words of *c* − 1 and
                    *c* − 1                    *c*, and bit 31 of *c* − 2
                                               when moving up
``i_move_to_data``  Monitor words of *c* − 2   Data words of *c* − 1 and *c*
                    and *c* − 1, and bit 31
                    of *c* − 3 when moving up
==================  =========================  ==============================

The move controller must therefore meet these rules:

- ``i_move_active`` is high in cycles *c* − 2 and *c* − 1 before the
  ``i_move_to_mon`` pulse, and stays high up to the ``i_move_to_data`` pulse.
- The monitor samples the copy in every cycle from *c* − 2 of the
  ``i_move_to_mon`` pulse up to and including the cycle of the
  ``i_move_to_data`` pulse.
- Data words from cycle *c* of the ``i_move_to_mon`` pulse onwards are not
  used until the return.
- Data words from cycle *c* − 1 of the ``i_move_to_data`` pulse onwards come
  from the new copy on a commit, or from the old copy on an abort.
- Two committed returns of one module are at least 12 cycles apart, even on
  different lanes.

Because both windows give the same words, ``o_word`` carries the lane's word
stream before, during and after the move with no gap, repeat or bit shift, at
the latency given under **Timing** above. ``o_marker`` follows the aligned
words, so markers and the receiver's lost-lock detection are unaffected.

**Commit.** With ``i_move_commit`` high the lane returns at offset *k* + 1
after a move down, or *k* − 1 after a move up, modulo 32. Where the offset
wraps, the data window frames each wire word one cycle later or earlier than
before, so in the cycle of the wrap the data window repeats the last word or
skips one. The deskew buffer makes up the difference as the words leave it,
and its delay changes by one word. The two wraps are handled as follows.

=============  ===========  ===========  ======================================
Move           Offset       Delay        Deskew buffer
=============  ===========  ===========  ======================================
Down, *k* 31   31 to 0      *d* − 1      Drops the repeated word
Up, *k* 0      0 to 31      *d* + 1      Inserts the skipped word, which the
                                         monitor window gives in cycle *c* + 1
=============  ===========  ===========  ======================================

The delay *d* is the lane's deskew delay plus the changes made by earlier
wraps, and a search sets it back to the deskew delay. The up wrap is the
reason the monitor must still sample the copy in the cycle of the
``i_move_to_data`` pulse.

**Room.** ``o_move_room_down[p]`` is high when lane *p* is locked and
deskewed, is not in a move, and either its offset is below 31 or its delay is
at least 1. ``o_move_room_up[p]`` is high under the same conditions with an
offset above 0 or a delay below 8. Both are registered. For the moving lane
they are low from cycle *c* + 2 of the ``i_move_to_mon`` pulse up to cycle
*c* + 11 of the return, by which time a wrap has left the deskew buffer, and
from cycle *c* + 12 they reflect the new offset and delay.

**Abort.** With ``i_move_commit`` low the lane returns at its old offset and
keeps its delay. A move is abandoned in the same way, in that cycle, when
``i_move_active`` is low while the lane uses the monitor window and no
``i_move_to_data`` pulse is present. The aligner cannot tell which copy the
data sampler is on, so when a move is cut after the data code jumped, the
lane's words are wrong until the data words come from the old copy again.
``i_search`` drops the lock and ends the move. An ``i_move_to_mon`` pulse for
a lane that is not locked, or that already uses the monitor window, is
ignored, and so is an ``i_move_to_data`` pulse for a lane on its data window.

Aligner in low-power idle
~~~~~~~~~~~~~~~~~~~~~~~~~

The forwarded clock keeps running in idle, so every lane keeps its lock, bit
offset and delay, and an exit only has to show where the next flit begins.
The idle ports of ``hsd_align`` are driven by the power unit and are listed
below.

=======================  =====  =====  =======================================
Port                     Dir    Width  Description
=======================  =====  =====  =======================================
``i_pm_idle``            in     1      Level: the receiver is in idle, waking
                                       or framing
``i_pm_gate``            in     1      Level: stop the clock of the lane
                                       stages
``i_pm_wake``            in     1      Pulse: start the exit check
``i_pm_lanes``           in     18     Physical lanes of the receive map
``o_exit_comma``         out    1      A map lane shows a comma at any offset
``o_exit_framed``        out    1      Pulse: first good exit block
``o_exit_marker``        out    1      Pulse: the marker position is on
                                       ``o_word``
``o_exit_offset_err``    out    1      Pulse: a map lane shows the comma at
                                       another offset in two blocks in a row
=======================  =====  =====  =======================================

``i_pm_gate`` must be high only while ``i_pm_idle`` is high, and low in the
cycle of ``i_pm_wake``. The lanes of ``i_pm_lanes`` must be deskewed, and
they must not change while ``i_pm_idle`` is high.

**Lane clock.** While ``i_pm_gate`` is high the lane stages run on a gated
clock (the clock-gate wrapper) and keep every register, including the words
in the pipeline and in the deskew buffer, which come out once the clock
returns. A word presented in a cycle with ``i_pm_gate`` high is not taken, so
the gate must be used only while the PHY delivers no valid word. The lane
outputs repeat their last value meanwhile, and ``o_valid`` and ``o_marker``
are low in every cycle that follows a cycle with ``i_pm_gate`` high. With
``i_test_enable`` high the gate passes the clock whatever ``i_pm_gate`` is, so
the lane stages take a word in every cycle, while ``o_valid`` and ``o_marker``
still follow ``i_pm_gate`` as above.

**Markers.** In every cycle that follows a cycle with ``i_pm_idle`` high,
``o_marker`` shows no marker word, only the marker position of an exit. The
mask is registered, so that no input reaches an output through logic alone. A
marker word can therefore show in the cycle in which ``i_pm_idle`` rises, and
none shows in the cycle in which it falls (after an exit, the cycle after the
exit marker). On an entry by an IDLE flit, ``i_pm_idle`` rises 6 cycles after
the last word of that flit is on ``o_word``, which is later than any marker
that the transmitter sends next to the IDLE flits. The aligner counts no
missed marker or lost lock at any time, because the receiver does.

**Exit check.** The check starts in the cycle after an ``i_pm_wake`` pulse and
ends when ``i_pm_idle`` falls. A block is good when every lane of
``i_pm_lanes`` shows ``COMMA_WORD`` on ``o_word`` with ``o_valid`` high in one
cycle, and in the next cycle valid words whose count fields (bits 7:0) are all
equal. ``o_exit_framed`` pulses in the cycle after word 1 of the first good
block is on ``o_word``, and later blocks are not checked. The marker position
is 16 (count + 1) cycles after word 0 of that block, the word after the block
with count 0. In the cycle in which it is on ``o_word``, ``o_marker`` is high
on every map lane whether or not the word matched, and ``o_exit_marker``
pulses. A block with a bit error in its comma or its count is not good, and
the next block is taken.

**Commas.** A lane shows a comma as for lock, at any of the 32 offsets of the
window of its last two words, both valid. ``o_exit_comma`` is high while
``i_pm_idle`` is high, 4 cycles after a received word in which a comma begins
on a map lane. From the wake up to the marker position, a map lane that shows
the comma at another offset than its locked one exactly 16 cycles after it
last did pulses ``o_exit_offset_err`` with the same latency. A single such
block gives no pulse. The lane keeps its lock and offset either way, and the
power unit requests the retrain.

Lane Map
--------

``hsd_lane_map`` computes one map per direction on ``i_load``, from
``i_tx_good`` and ``i_tx_fec_request`` for the transmitter and from
``i_rx_good`` and ``i_rx_fec_request`` for the receiver. The FEC request of a
direction is the one that its receiver reported (`Training Steps`_), so both
sides compute the same two maps. A map changes only on ``i_load``.

Half width uses a group of physical lanes: lanes 0 to 8 when at least 8 of
them are good, or else lanes 9 to 17 when at least 8 of those are good.
Logical lanes 0 to 7 take the first eight good lanes of the group in order.
The map is the first row of the table below that the good set allows. The
two FEC rows are tried only when the request of the direction is set.

=====  =======================  =================================  ===========================
Order  Map                      Condition                          Parity lane
=====  =======================  =================================  ===========================
1      Full width with FEC      17 or more good lanes              17th good lane (16 or 17)
2      Half width with FEC      A group exists, and lane 8 or 17   Lane 8 when it qualifies,
                                is good and not among the eight    else lane 17
                                data lanes of the group
3      Full width               16 or more good lanes              None
4      Half width               A group exists                     None
5      No map                   Otherwise, ``o_*_ok`` low          None
=====  =======================  =================================  ===========================

At full width logical lane *i* sits on the *i*-th good physical lane, with or
without FEC. The parity lane is logical lane 16 at full width and logical
lane 8 at half width, and it is carried on its own ports below. Half width
with FEC has the same data lanes as half width without it. One failed lane in
each half (lanes 3 and 12, for example) therefore gives half width with FEC
on lanes 0 to 2 and 4 to 8, with the parity lane on lane 17. With lane 17 and
one of lanes 0 to 8 failed, no placement with FEC exists and the map is full
width without FEC.

Logical lane *i* therefore sits on physical lane *i*, *i* + 1, *i* + 2,
9 + *i* or 10 + *i*, and the parity lane on lane 8, 16 or 17. ``o_tx_map`` and
``o_rx_map`` give the physical lane of every logical data lane, and 31 for a
logical lane that is not mapped. The ports of the parity lane and the FEC
state are listed below.

========================  ===  =====  ==========================================
Port                      Dir  Width  Description
========================  ===  =====  ==========================================
``i_tx_fec_request``      in   1      FEC requested for the transmit direction
                                      (the partner's request), taken on
                                      ``i_load``
``i_rx_fec_request``      in   1      FEC requested for the receive direction
                                      (the own request), taken on ``i_load``
``o_tx_fec``              out  1      FEC in effect in the transmit direction
``o_rx_fec``              out  1      FEC in effect in the receive direction
``o_tx_parity_lane``      out  5      Physical lane of the transmit parity lane,
                                      31 without FEC
``o_rx_parity_lane``      out  5      Physical lane of the receive parity lane,
                                      31 without FEC
``i_tx_parity``           in   32     Parity word to transmit
``o_rx_parity``           out  32     Received parity word
``o_rx_parity_valid``     out  1      Valid flag of the parity lane
========================  ===  =====  ==========================================

The datapath timing is given below.

==================  ==========  ===================================================
Path                Latency     Function
==================  ==========  ===================================================
Map outputs         1 cycle     ``o_*_ok``, ``o_*_half``, ``o_*_fec``, ``o_*_map``
                                and ``o_*_parity_lane`` are registered on the
                                ``i_load`` edge
Transmit            1 cycle     Physical lane *p* carries ``i_tx_logical[l]`` when
                                ``i_tx_pattern`` is ``PAT_FLIT`` and logical lane
                                *l* is mapped to it, ``i_tx_parity`` when
                                ``i_tx_pattern`` is ``PAT_FLIT`` and *p* is the
                                parity lane, else ``i_tx_pattern_word[p]``
Receive             1 cycle     ``o_rx_logical[i]``, ``o_rx_marker[i]`` and
                                ``o_rx_valid[i]`` are ``i_rx_word``,
                                ``i_rx_marker`` and ``i_rx_valid`` of the
                                physical lane of logical lane *i*, or zero if
                                unmapped
Receive parity      1 cycle     ``o_rx_parity`` and ``o_rx_parity_valid``
                                are those of the parity lane, or zero
                                without FEC
==================  ==========  ===================================================

After reset both maps are empty, ``o_*_ok``, ``o_*_half`` and ``o_*_fec`` are
low, every physical lane carries its pattern word and every logical receive
lane and the receive parity lane read zero.

In the bonded build each module has a map of this kind, and the rule of
`Bonded Widths and Lane Repair`_ chooses the width and the modules of each
direction.
