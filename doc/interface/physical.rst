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
the 16 logical lanes on the good physical lanes in each direction.

PHY Contract
------------

The PHY is outside the adapter and is modelled in the testbenches. Every
signal below exists once per physical lane and is synchronous to ``i_clk``.

========================  =====  =====  ======================================
Signal                    Dir    Width  Meaning
========================  =====  =====  ======================================
``o_phy_tx_word[p]``      out    32     Word to serialize, bit 0 first on the
                                        wire
``i_phy_rx_word[p]``      in     32     Data-sampler word, bit 0 received
                                        first
``i_phy_rx_valid[p]``     in     1      ``i_phy_rx_word[p]`` and
                                        ``i_phy_mon_word[p]`` are valid
``o_phy_data_code[p]``    out    7      DLL delay code of the data sampler
``o_phy_mon_code[p]``     out    7      DLL delay code of the monitor sampler
``i_phy_mon_word[p]``     in     32     Monitor-sampler word of the same cycle
                                        as ``i_phy_rx_word[p]``
``i_phy_clk_good[p]``     in     1      The lane's forwarded clock is present
========================  =====  =====  ======================================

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
32 bits per cycle, seeded from the lane number. Its output obeys
*b*\ [*n*] = *b*\ [*n* − 18] ⊕ *b*\ [*n* − 23], which the receiver checks over
the last two received words without any word alignment.

A training block is 16 words, sent on every lane in the same cycle. Its words
are given below.

=======  =====================================================================
Word     Content
=======  =====================================================================
0        ``COMMA_WORD`` = 0xE19A_6762
1        Bits 31:13 ``TBLOCK_TAG`` = 0x6A5C3, bits 12:8 the physical lane
         number, bits 7:0 the block count, which increments by one per block
         and wraps at 256
2 to 15  PRBS words of the lane's LFSR
=======  =====================================================================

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
``o_sweep_done``       out    1      Level: training finished and the final
                                     codes are in effect; cleared by
                                     ``i_sweep_start`` and by reset
``o_lane_pass``        out    18     Lane trained, valid while
                                     ``o_sweep_done`` is high
``o_eye_lo``           out    18x7   Low edge of each passing lane's data eye
``o_eye_hi``           out    18x7   High edge of each passing lane's data eye
``i_track_en``         in     1      Level: traffic is running, track drift
``o_retrain_req``      out    1      Pulse: an eye edge is near a range end
=====================  =====  =====  =========================================

Training runs in steps. In each step the codes are set in one cycle, the next
8 words are discarded, and then a fixed number of words is checked. A step
fails when any checked word has an error or a cycle with ``i_phy_rx_valid``
low. The step lengths are given below.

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
its eye. The lane passes when both eyes are found and the data eye is at least
``i_min_width`` codes wide. Measuring both edges again in the same pass keeps
drift during the sweep out of the trained centre.

The results of calibration are given below.

=======================  ===================================================
Output                   Value for a passing lane
=======================  ===================================================
``o_phy_data_code``      ⌊(data low edge + data high edge) / 2⌋
``o_phy_mon_code``       ⌊(monitor low edge + monitor high edge) / 2⌋
``o_eye_lo``             Data low edge
``o_eye_hi``             Data high edge
=======================  ===================================================

A lane that fails has both codes at 64 and its eye outputs at zero.
``o_sweep_done`` rises 5 cycles after the final codes are set, when they are
in effect. With eyes up to 60 codes wide, training from
``i_sweep_start`` to ``o_sweep_done`` takes at most 21,000 cycles.

**Tracking.** While ``i_track_en`` is high, an update starts every 4,096
cycles. In an update, the monitor of every passing lane walks 7 codes centred
on its last measured low edge, then 7 codes centred on its last measured high
edge. Each monitor word is compared with the data word of the same cycle, so
the traffic content does not matter. The new low edge is one above the last
failing code of the low walk, and the new high edge is one below the first
failing code of the high walk. A walk with no failing code gives its end code.
An update takes 356 cycles, and one started completes even if ``i_track_en``
falls.

After the walks, the data target is the calibrated data centre moved by the
monitor's drift since calibration, in half codes:

   target = data low + data high + (monitor low − calibrated monitor low) +
   (monitor high − calibrated monitor high)

The data code moves one code up when the target is at least twice the code
plus two, one code down when it is at most twice the code minus two, and
otherwise stays. It never moves by more than one code per update. The monitor
then parks at its measured centre. ``o_eye_lo`` and ``o_eye_hi`` follow the
calibrated data edges moved by the drift of the matching monitor edge.

``o_retrain_req`` pulses for one cycle at the end of an update when, on any
passing lane, a measured monitor edge or a tracked data edge is at code 2 or
below or at code 125 or above, or the measured low edge is above the high
edge. The monitor can no longer see past such an edge, and a new sweep will
choose the copy of the eye 64 codes away.

With the eye drifting by up to one code per 8,192 cycles, the applied data code
stays within two codes of the eye centre and inside the eye.

Alignment and Deskew
--------------------

``hsd_align`` frames every enabled lane on the comma and delays the lanes to
match the latest one. Its ports are listed below.

=====================  =====  =====  =========================================
Port                   Dir    Width  Description
=====================  =====  =====  =========================================
``i_search``           in     1      Pulse: drop every lock and deskew and
                                     search again
``i_lane_enable``      in     18     Lanes to align; a disabled lane is held
                                     unlocked
``o_lane_locked``      out    18     Lane locked on the comma
``o_lane_deskewed``    out    18     Lane locked and deskewed
``o_done``             out    1      At least one lane is enabled and every
                                     enabled lane is deskewed
``o_word``             out    18x32  Aligned and deskewed word of each lane
``o_marker``           out    18     ``o_word`` of a locked lane equals
                                     ``MARKER_WORD``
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

**Deskew.** After lock, every training block word 1 seen on a lane (the word
after a comma, with ``TBLOCK_TAG`` in bits 31:13) gives the lane's arrival
time minus 16 times its block count, modulo 4,096. That value is the same for
lanes with the same skew, whatever block they saw, so a skew of exactly 8
words is never taken for minus 8. A lane takes the value once two blocks in a
row agree on it, so a bit error in one block count cannot set a wrong delay. The first lane to report sets a
reference. Each lane's skew is its arrival against the reference, and lanes
more than 8 words from the reference are left out. The latest lane gets no
delay, and every other lane is delayed by its distance from the latest, up to
8 words. A lane that would need more stays not deskewed.

**Timing.** A word whose first bit arrives in received word *n* appears on
``o_word`` in cycle *n* + 5 + *d*, where *d* is the lane's delay, and
``o_marker`` has the same timing. Deskewed lanes therefore present words sent
in the same cycle together. With training blocks on all enabled lanes and
skew up to 8 words, every enabled lane is deskewed within 200 cycles of
``i_search`` or of reset. ``o_word`` keeps its framing and delays in every
later state until the next search.

Lane Map
--------

``hsd_lane_map`` computes one map per direction on ``i_load``, from
``i_tx_good`` for the transmitter and ``i_rx_good`` for the receiver. A map
changes only on ``i_load``. The rules are given below.

===========================  ===================================================
Good lanes                   Map
===========================  ===================================================
16 or more                   Full width: logical lane *i* on the *i*-th good
                             physical lane
Fewer than 16, and at least  Half width: logical lanes 0 to 7 on the good lanes
8 of lanes 0 to 8 good       among physical lanes 0 to 8, in order
Otherwise, at least 8 of     Half width: logical lanes 0 to 7 on the good lanes
lanes 9 to 17 good           among physical lanes 9 to 17, in order
Otherwise                    No map: ``o_*_ok`` low
===========================  ===================================================

Logical lane *i* therefore sits on physical lane *i*, *i* + 1, *i* + 2,
9 + *i* or 10 + *i*. ``o_tx_map`` and ``o_rx_map`` give the physical lane of
every logical lane, and 31 for a logical lane that is not mapped.

The datapath timing is given below.

==================  ==========  ===================================================
Path                Latency     Function
==================  ==========  ===================================================
Map outputs         1 cycle     Registered on the ``i_load`` edge
Transmit            1 cycle     Physical lane *p* carries
                                ``i_tx_logical[l]`` when ``i_tx_pattern`` is
                                ``PAT_FLIT`` and logical lane *l* is mapped to it,
                                else ``i_tx_pattern_word[p]``
Receive             1 cycle     ``o_rx_logical[i]`` and ``o_rx_marker[i]`` are
                                ``i_rx_word`` and ``i_rx_marker`` of the physical
                                lane of logical lane *i*, or zero if unmapped
==================  ==========  ===================================================

After reset both maps are empty, ``o_*_ok`` and ``o_*_half`` are low, every
physical lane carries its pattern word and every logical receive lane reads
zero.
