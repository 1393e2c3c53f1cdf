.. ============================================================================
.. bonding.rst : two PHY modules bonded into one link
.. ============================================================================

Bonded Link
===========

The bonded build joins two PHY modules into one link of 32 data lanes, which
carries 384 Gb/s of payload per direction. It is the same RTL built with
``NUM_MODULES`` = 2. A bonded instance drives 36 physical lanes (two modules
of 16 data lanes and 2 spares each) and keeps one clock, one reset, one
sideband, one training state machine, one set of protocol ports and one APB
port. Its link layer moves two beats, one flit half of 128 bytes, per cycle,
where the single-module build moves one. The flit format is unchanged.

Each module keeps its own lane map, spares and parity lane, and its lanes
are deskewed as in one module. A module delay line then aligns the two
modules with each other. The link runs at 32 lanes on both modules, or at 16
or 8 lanes on one of them when lanes have failed, and a retrain onto one
module loses nothing.

The single-module build (``NUM_MODULES`` = 1) behaves as the rest of this
specification describes. It differs from release 1.3 only in the rule by
which an idle transmitter leaves idle for its own HOLD (Low-Power Idle,
Moves in Idle), in the end of alignment and the choice of the deskewed
lanes (Alignment and Deskew), and in the register addresses of `Registers
of the Bonded Link`_, which it now decodes.

Build Parameter and Ports
-------------------------

``NUM_MODULES`` is a parameter of ``hsd_top`` with the values 1 (default)
and 2. No other value is allowed. Every unit that changes for bonding takes
the same parameter from the top.

Every per-lane PHY port of ``hsd_top`` has 18 x ``NUM_MODULES`` elements of
the same type as in one module, and physical lane 18\ *m* + *l* is lane *l*
of module *m*. The ports are listed below with their widths in both builds.

========================  =====  ===========  ===========  ===================
Port                      Dir    One module   Bonded       Element
========================  =====  ===========  ===========  ===================
``o_phy_tx_word``         out    18 x 32      36 x 32      Word of one lane
``i_phy_rx_word``         in     18 x 32      36 x 32      Word of one lane
``i_phy_mon_word``        in     18 x 32      36 x 32      Word of one lane
``o_phy_data_code``       out    18 x 7       36 x 7       DLL code
``o_phy_mon_code``        out    18 x 7       36 x 7       DLL code
``i_phy_rx_valid``        in     18           36           One bit per lane
``i_phy_clk_good``        in     18           36           One bit per lane
``o_phy_tx_elec_idle``    out    18           36           One bit per lane
``o_phy_rx_low_power``    out    18           36           One bit per lane
``i_phy_rx_elec_idle``    in     18           36           One bit per lane
Sideband ports            both   1 each       1 each       Module 0's wires
Protocol and APB ports    both   unchanged    unchanged
Global ports              both   1 each       1 each       ``i_clk``,
                                                           ``i_rst_n``,
                                                           ``i_test_mode``,
                                                           ``o_link_up``,
                                                           ``o_irq``
========================  =====  ===========  ===========  ===================

The sideband belongs to module 0. Module 1 has no sideband, and its lanes
are trained through module 0's sideband.

Inside the adapter the same scaling applies. A unit port of this
specification with one element per physical lane has 18 x ``NUM_MODULES``
elements, and one with one element per logical data lane has
16 x ``NUM_MODULES``. The move ports of ``hsd_dll_ctl`` and ``hsd_align``
exist once per module, and each names a lane within its module.

Lanes and Beats
---------------

Logical data lanes are numbered 0 to 31 at 32 lanes, and logical lane
16\ *m* + *i* is data lane *i* of module *m*. At 16 and 8 lanes the link uses
one module, whose logical lanes are numbered 0 to 15 or 0 to 7 as in one
module, and the other module carries no logical lane. The placement of the
beats of a flit on the lanes is given below for each width. Byte 4\ *i* of a
lane word is in word bits 7:0, as in one module.

==========  ===========  =====================================================
Width       Cycles per   Placement
            beat pair
==========  ===========  =====================================================
32 lanes    1            Beat 2\ *k* on logical lanes 0 to 15 and beat
                         2\ *k* + 1 on logical lanes 16 to 31, in the same
                         cycle. Lane 16\ *m* + *i* carries bytes 4\ *i* to
                         4\ *i* + 3 of beat 2\ *k* + *m*.
16 lanes    2            Beat 2\ *k* in the first cycle and beat 2\ *k* + 1
                         in the second, each as at full width in one module
8 lanes     4            Beat 2\ *k* in the first two cycles and beat
                         2\ *k* + 1 in the last two, each as at half width in
                         one module
==========  ===========  =====================================================

A flit therefore takes 2 cycles at 32 lanes, 4 at 16 lanes and 8 at 8
lanes. The link layer runs one beat pair per cycle at 32 lanes. At 16 and 8
lanes it starts a pair every second or fourth cycle, and the gearbox of the
lane stage, the one that serves half width in one module, spreads the pair
over the cycles.

Each logical lane's scrambler is seeded with its logical lane number, 0 to
31, by the seed function of Lane Patterns, whose 5-bit lane number holds
every logical lane. The PRBS of the lane patterns has one generator per
physical lane, seeded with the lane's number within its module (0 to 17),
so lane *l* of both modules sends the same PRBS. Training blocks and exit
blocks carry the lane's number within its module in bits 12:8 of word 1,
and the field keeps its width.

Markers, training blocks and exit blocks go out on all 36 lanes in the same
cycle, with the same block count on every lane. A marker follows every 256
flits, as in one module, so the data cycles per lane between two markers,
which the receiver counts for its framing, are those listed below. The
receiver frames on the first cycle in which at least half of the active
logical lanes flag a marker, which is 16 lanes at 32.

=========  ==============================  ==================================
Width      Data cycles between markers     Four missed markers (lost lock)
=========  ==============================  ==================================
32 lanes   512                             About 1,500 cycles
16 lanes   1,024                           About 3,000 cycles
8 lanes    2,048                           About 6,000 cycles
=========  ==============================  ==================================

The lanes of a module that carries no logical lane send the PRBS of their
physical lanes in flit mode, like every other lane without a logical lane,
and enter electrical idle with the others in low-power idle.

Two-Beat Arbitration
--------------------

The chunk arbiter grants the two beats of a pair to two different
protocols, so a protocol carries at most one chunk per cycle, which is the
rate of its fabric port. The egress slot queues and the protocol units'
parsers keep their one-chunk-per-cycle interfaces. The arbiter decides in
the cycle of ``o_beat_pre`` of the pair from the offers of that cycle, and a
port taken in that cycle counts as offering only when its ``o_chunk_more``
is high, as in one module.

Each protocol has an allowance of chunks, set to its weight at reset and at
``i_link_clear``. A weight of 0 counts as 1. Each pair is decided as
follows:

1. The two protocols that offer a chunk and have the largest allowances are
   granted. A tie goes to the protocol that comes first in the order AXI,
   message, stream.
2. Each granted protocol whose allowance is above 0 loses one chunk of it.
3. When fewer than two of the protocols that offer have an allowance above
   0 after the grant, every allowance is refilled to its weight plus what
   was left, limited to twice its weight. A pair in which fewer than two
   protocols offer, including a pair with no offer, therefore always
   refills.

Of the two grants, the protocol that comes first in the order takes beat
2\ *k*. When only one protocol offers a chunk it takes beat 2\ *k*, and beat
2\ *k* + 1 carries an untagged chunk. With no offer both chunks are
untagged. Only pairs decided from new chunks change the allowances, so
replayed and null flits leave them as they are. A weight written to
WRR_WEIGHT is used from the next refill.

The rule holds at every width of the bonded build, because a flit sent at 16
lanes may be replayed at 32 after a retrain. A protocol's share is therefore
at most half of the link, and weights that ask for more give the excess to
the other protocols. With all three protocols saturated and *W* the sum of
the three weights, the long-run chunk shares are:

* When no weight exceeds *W*/2, protocol *p* carries *w*\ :sub:`p`/*W* of
  the chunks.
* When *w*\ :sub:`p` > *W*/2, protocol *p* carries one half, and each other
  protocol *q* carries *w*\ :sub:`q`/(2(*W* − *w*\ :sub:`p`)).

The shares of a few weight settings are listed below, in the order AXI,
message, stream.

==========  ==============================  ===================================
Weights     Shares                          Rule
==========  ==============================  ===================================
1:1:1       33.3%, 33.3%, 33.3%             In proportion
2:1:1       50%, 25%, 25%                   In proportion
3:2:2       42.9%, 28.6%, 28.6%             In proportion
4:1:1       50%, 25%, 25%                   AXI capped at one half
4:2:1       50%, 33.3%, 16.7%               AXI capped, excess 2:1
1:6:2       16.7%, 50%, 33.3%               Messages capped, excess 1:2
15:1:1      50%, 25%, 25%                   AXI capped at one half
==========  ==============================  ===================================

With two protocols saturated and the third idle, each carries one half of
the link whatever the weights. A protocol that offers a chunk while both
others are saturated is granted within 45 pairs, a wait that is reached when
both others have weight 15 and it has weight 1.

AXI write data and read data of one direction share AXI's one chunk per
cycle, so AXI traffic alone fills half of a bonded link (192 Gb/s), and so
does each other protocol alone.

``hsd_credit`` is the same in both builds and takes no ``NUM_MODULES``. At
32 lanes a credit field is taken every second cycle and at most one is
received every second cycle. ``o_tx_field`` shows the effect of a take in
cycle *t* from cycle *t* + 2, so every field taken at that rate advances the
rotation, and every class is refreshed within seven flits (14 cycles at 32
lanes).

Two-Beat Receive Rules
----------------------

The receiver dispatches the two chunks of a pair in the same cycle, each to
a different protocol unit, and the chunk bus is never back-pressured. The
receive rules of the Flits and Slot Streams chapter and of selective replay
apply with the bonded sizes of `Bonded Replay and Reorder Buffers`_, and add
one rule. A CRC-good flit whose chunks 2\ *k* and 2\ *k* + 1 carry the same
tag other than 0 (chunks 0 and 1, or chunks 2 and 3) is a protocol error in
the bonded build, at every width. It pulses ``o_evt_proto_err``, is counted
in PROTO_ERR and is dropped like a flit with an invalid tag. The
single-module build accepts such a flit.

The finisher computes one flit half's CRC per cycle, CRC0 over the pair of
beats 0 and 1 and CRC1 over the pair of beats 2 and 3, and the receiver
checks one half per cycle. Each computation covers 1,024 bits and has its
own register stage.

Bonded Replay and Reorder Buffers
---------------------------------

The replay buffer holds 128 flits (32 KB) and the reorder buffer 64 flits
(16 KB). Each buffer has two banks, one for the even and one for the odd
beats, and each bank has the ports of the single-module buffer. The layout is
given below.

==============  ===========================================================
Buffer          Layout
==============  ===========================================================
Replay          Two single-port RAMs of 256 words of 512 bits. Beat
                2\ *j* + *b* of the flit with number *s* is held in bank *b*
                at address {*s*\ [6:0], *j*}. The chunk tags of the 128
                flits are held in flops.
Reorder         Two 1R1W RAMs of 128 words of 512 bits. Beat 2\ *j* + *b* of
                the flit with number *s* is held in bank *b* at address
                {*s*\ [5:0], *j*}. The chunk tags of the 64 entries are held
                in flops.
==============  ===========================================================

The 8-bit sequence numbers cover both buffers with no slack. At most 128
data flits are unacknowledged, so every data flit that reaches the receiver
lies within 128 below or 127 above the expected number E, and the receiver
classifies a number as behind E or ahead of it by that split, which is the
split of the single-module rules. The replay unit takes an ack, a NAK or a
new flit every second cycle at 32 lanes. The numbers of the replay rules
that depend on the build are listed below. Every other rule of the
Reliability chapter holds unchanged.

=================================================  =============  =============
Quantity                                           One module     Bonded
=================================================  =============  =============
Data flits unacknowledged, at most (window)        64             128
``o_unacked_count`` at a link clear                0 to 64        0 to 128
Null flit well formed, number above E              0 to 64        0 to 128
Null flit that shows a gap, number above E         1 to 64        1 to 128
Null flit that raises T, *n* − E                   1 to 64        1 to 128
Null flit that is a protocol error, *n* − E        65 to 255      129 to 255
Data flit that shows a gap, *s* − E                1 to 127       1 to 127
Duplicate data flit, *s* − E                       128 to 255     128 to 255
Reorder buffer, flits held and accepted            32             64
Flits that can be held                             E + 1 to       E + 1 to
                                                   R + 31         R + 63
Flit that does not fit, *s* − R                    32 or more     64 or more
Chunks released per cycle                          1              2
R advances at the end of every                     4th release    2nd release
                                                   cycle          cycle
``o_release_busy`` low after leaving LT_ACTIVE     130 cycles     130 cycles
=================================================  =============  =============

The release of 64 flits at two chunks per cycle takes as long as that of 32
flits at one chunk per cycle, so the wait of a link-down clear for the
accepted flits keeps its bound of 130 cycles. E advances over held flits at
one flit per cycle, which still keeps up with the release of two cycles per
flit.

``hsd_replay`` takes ``NUM_MODULES``, and the ports that scale with it are
listed below. Both banks take the same enable and address in every cycle.
Every other port of the replay unit keeps its width and timing, and
``i_timeout`` still counts cycles, so at 32 lanes a given value covers twice
as many flits as in one module.

======================  =====  ==========  ==========  ==================================  ==========================
Port                    Dir    One module  Bonded      Meaning                             Timing
======================  =====  ==========  ==========  ==================================  ==========================
``o_beat``              out    1 x 512     2 x 512     Replayed beats of one request.      One cycle after the read,
                                                       Element *b* is beat                 held until the next read
                                                       2\ *j* + *b* (bank *b*)
``i_beat_pre_idx``      in     2           1           Beat (pair) index *j* of the        With ``i_beat_pre``. Index
                                                       request                             0 starts the flit
``i_new_beat_idx``      in     2           1           Beat (pair) index of a first        With ``i_new_beat_valid``
                                                       transmission
``i_new_beat``          in     1 x 512     2 x 512     Its data. Element *b* is written    With ``i_new_beat_valid``
                                                       to bank *b*
``o_unacked_count``     out    7           8           Data flits outstanding at the       One cycle after
                                                       last ``i_link_clear``, 0 to 64      ``i_link_clear``, with
                                                       (one module) or 0 to 128 (bonded)   ``o_unacked_valid``
======================  =====  ==========  ==========  ==================================  ==========================

Model Results
~~~~~~~~~~~~~

The replay models were run at the bonded ratios before the bonded replay
logic is written (Replay Models, section on the bonded build). The go-back-N
message model already has a window of half the number space. The selective
message model was run at 8 numbers with a sender window of 4 and a reorder
window of 2, the smallest size at which a held flit above a hole, a fallback
and both ends of the number split meet. The pipeline model already takes a
flit every second cycle, one model beat being a beat pair, and a second run
lets the transmitter pause between the pairs of a flit as at 16 and 8 lanes.
The runs and their results are given below.

=====================  ========================  ===========  ========
Run                    Sizes                     States       Result
=====================  ========================  ===========  ========
Go-back-N messages     4 numbers, window 2       5,086,368    No error
Selective, bonded      8 numbers, windows 4, 2   13,672,719   No error
Pipeline               4 numbers, window 2       1,788,096    No error
Pipeline, beat gaps    4 numbers, window 2       2,010,294    No error
=====================  ========================  ===========  ========

The runs fix the following for the bonded RTL. A data flit is a duplicate
when *s* - E is 128 to 255. A null flit is a gap when *n* - E is 1 to 128,
and 129 to 255 is a protocol error. The null flit bound is the replay window
of 128 and not the top bit of the difference, because a null flit names
E + 128 when a full window has been lost, so the 8-bit numbers have no spare
value. Every beat pair reads or writes both banks in one cycle at the same
address and is written in the cycle after its request. The gap null flit
before a replay and the null flit between a new flit and a retransmission
therefore stay, at two cycles each at 32 lanes, and the decision register and
the ack stages keep their timing in cycles. The NAK raised on an advance of E
is not reached at the bonded ratio and is checked at the single-module ratio
only.

Cross-Module Deskew
-------------------

``hsd_align`` frames and deskews the lanes of each module as in one module,
with a delay of up to 8 words per lane against the module's latest lane.
Behind each module's lane buffers a module delay line then delays every lane
of the module whose latest lane is earlier, by up to 16 words (512 UI), so
that both modules present words sent in the same cycle together. Any lane
skew of up to 8 words within each module, combined with a module offset of
up to 8 words (the same delay added to every lane of one module), is
therefore covered.

The module skew is measured from the block counts of the same training
blocks as the lane skew. Each deskewed lane has the value of its arrival
time minus 16 times its block count, modulo 4,096 words, that the lane
deskew already uses. The module skew *G* is the value of module 1's latest
lane minus that of module 0's latest lane, taken between −2,048 and 2,047
words, and it is positive when module 1 arrives later. Because the values of
two lanes differ by 16 words when their blocks differ by one, a gap of 16
words is never taken for one of 0. The outcomes are given below.

=====================  =====================================================
Module skew *G*        Outcome
=====================  =====================================================
−16 to 16 words        Module 0 is delayed by *G* words when *G* is
                       positive, module 1 by −\ *G* words when it is
                       negative. Both modules can be used together.
Beyond 16 words        The modules are apart. Lane repair uses one module
                       only, the one that the width rule would pick
                       (`Bonded Widths and Lane Repair`_), and no module
                       delay is applied.
Not measured           One module has no kept lane, because none of its
                       lanes is enabled or none was measured. The other
                       module is used alone and no module delay is
                       applied.
=====================  =====================================================

A gap of exactly 16 words is covered. Alignment ends in each module by the
rule of Alignment and Deskew, with one collection window for the link that
opens when the first lane of either module is measured. The module skew is
then taken from the kept lanes, and ``o_done`` of ``hsd_align`` rises once
the module delay is set, 27 cycles after the end in the module that ends
last. With error-free training blocks from ``i_search`` on, ``o_done`` rises
within 216 cycles of ``i_search`` when every enabled lane is measured and
within 400 cycles when an enabled lane is never measured. The lanes of a module that is apart stay
locked and deskewed within their module and are shown so in LANE_STATUS. The
measured skew and the apart flag are shown in MODULE_SKEW.

The outputs of ``hsd_align`` that carry the measurement are listed below.
Each is a register, cleared by ``i_search`` and set on the edge at which
``o_done`` rises, and each is 0 in the single-module build.

==========================  ===  =====  ==========================================
Port                        Dir  Width  Description
==========================  ===  =====  ==========================================
``o_module_skew``           out  12     Module skew *G* in words, two's complement
``o_module_skew_valid``     out  1      *G* was measured
``o_modules_apart``         out  1      *G* is beyond 16 words either way
``o_modules_in_range``      out  1      *G* was measured and is within 16 words
                                        either way (``i_rx_modules_in_range`` of
                                        ``hsd_lane_map`` and ``hsd_ltsm``)
==========================  ===  =====  ==========================================

Markers, exit blocks and lost lock are seen after both deskew stages. Every
rule of Alignment and Deskew, Aligner in low-power idle, Receive Framing and
Receiver in Low-Power Idle therefore applies to the 36 lanes of the bonded
link as to the lanes of one module, except that ``o_word``, ``o_marker`` and
``o_valid`` come 1 + *D* cycles later than the Timing rule gives, with *D*
the delay of the module in words.

Bonded Widths and Lane Repair
-----------------------------

Each module is judged on its own good set by the single-module rule of Lane
Map. A module is full when it could run at full width and half when it
could run at half width, each with or without FEC. The bonded map of a
direction is the first row of the table below that the two good sets allow.
The FEC rows are tried only when the direction's FEC request is set, and
rows 1 and 4 only when the modules are not apart.

=====  ===========================  =========================================
Order  Map                          Condition
=====  ===========================  =========================================
1      32 lanes with FEC            Both modules full with FEC
2      16 lanes with FEC            A module full with FEC
3      8 lanes with FEC             A module half with FEC
4      32 lanes                     Both modules full
5      16 lanes                     A module full
6      8 lanes                      A module half
7      No map                       Otherwise, and the training fails
=====  ===========================  =========================================

Module 0 is used when either module would serve a row of one module. A
module of the map uses its own single-module map at that width, with its
own spares, so logical lane *i* of module *m* sits on physical lane
18\ *m* + *p*, where *p* is the lane that the single-module map of module
*m* gives. FEC is in effect on every module of the map or on none. At 32
lanes with FEC each module codes its own lanes with its own parity lane,
as in one module.

Without a FEC request, two failed lanes in each module keep 32 lanes, three
failed lanes in one module give 16 lanes on the other, and three in each give
8 lanes on module 0. With module 0 half, module 1 full and the modules apart,
the map is 16 lanes on module 1.

The REPAIR report carries the 36-lane good set and the apart flag, and both
sides compute both maps from the two good sets, the two requests and the two
apart flags, as in one module. The map of a direction uses the apart flag of
that direction's receiver.

``hsd_lane_map`` takes ``NUM_MODULES`` and keeps every port of Lane Map,
with the widths scaled as listed below. Its map outputs stay registered on
the ``i_load`` edge, and its datapath keeps the latency of one cycle in each
direction. The lanes of a link on one module are always presented in slot 0
of the logical ports, whichever module carries them, so ``hsd_tx`` and
``hsd_rx`` need only the width.

==========================  ===  ============  ===============================================
Port                        Dir  Bonded width  Description
==========================  ===  ============  ===============================================
``i_tx_modules_in_range``   in   1             The partner's receiver found the modules within
                                               the cross-module deskew range (REPAIR bit 41
                                               clear), taken on ``i_load``. Not read in the
                                               single-module build.
``i_rx_modules_in_range``   in   1             The own receiver found the modules within the
                                               range (from ``hsd_align``), taken on
                                               ``i_load``. Not read in the single-module build.
``i_tx_good``,              in   36            Good lanes, bit 18\ *m* + *l* for lane *l* of
``i_rx_good``                                  module *m*
``o_tx_map``, ``o_rx_map``  out  32 x 5        Entry 16\ *m* + *i* is the lane (0 to 17) of
                                               module *m* that carries its data lane *i*, or
                                               31. A module is in use when its entry
                                               16\ *m* is mapped. The link runs at 32 lanes
                                               when both are in use, else at 8 with
                                               ``o_*_half`` and at 16 without it.
``o_tx_parity_lane``,       out  2 x 5         Parity lane (8, 16 or 17) of each module, or 31
``o_rx_parity_lane``                           without FEC or when the module is not in use
``i_tx_logical``,           in,  32 x 32       Logical lane 16\ *s* + *i* of slot *s*. At 32
``o_rx_logical``            out                lanes slot *s* is module *s*, and at 16 and 8
                                               lanes slot 0 is the module in use.
``i_tx_parity``,            in,  2 x 32        Parity word of each slot
``o_rx_parity``             out
``o_rx_marker``,            out  32 each       Marker and valid flag of each logical lane
``o_rx_valid``
``o_rx_parity_valid``       out  1             RX valid of the parity lane of every module in
                                               use
==========================  ===  ============  ===============================================

The ok, half and FEC outputs keep one bit each in both builds. At 8 lanes
entries 16\ *m* + 8 to 16\ *m* + 15 are 31.

``hsd_pm`` takes ``NUM_MODULES``, and its receive masks cover all 36 lanes.
``i_rx_map`` and ``i_rx_parity_lane`` take the lane map's outputs of both
modules (``i_rx_parity_lane`` has one element per module, which names a
lane within its module), and ``i_rx_valid``, ``i_phy_rx_elec_idle``,
``o_phy_rx_low_power`` and ``o_rx_lanes`` have one bit per physical lane. In
receive IDLE ``o_phy_rx_low_power`` is high on all 36 lanes, those of a
module that carries no logical lane included.

Bonded Sideband Reports
-----------------------

The training reports of the bonded build carry the fields below in addition
to those of Training Messages, in which bits 21:4 of CLOCK, SWEEP and REPAIR
hold lanes 0 to 17. The single-module build sends every added bit as 0, so
its reports are unchanged.

========  ==========  ========================================================
Report    Bits        Bonded field
========  ==========  ========================================================
CLOCK     40:23       Lanes 18 to 35 found
SWEEP     40:23       Lanes 18 to 35 that passed
REPAIR    40:23       Receive good set of lanes 18 to 35
REPAIR    41          Apart: the receiver found the modules more than 16
                      words apart
PARAM     53, 54      Transmit and receive half width, set at 8 lanes
PARAM     31, 38      Transmit modules: 0 module 0, 1 module 1, 2 both
                      (bit 31 is the low bit)
PARAM     45, 52      Receive modules, coded as the transmit modules (bit 45
                      is the low bit)
========  ==========  ========================================================

The PARAM report has no bit left over, so the bonded build sends its modules
in bit 6 of the pool codes of classes 3 to 6. The pools of the design are
at most 512 slots (code 32), so that bit is 0 in every pool code of both
builds. The bonded build reads a pool from the lower six bits of its code.
The PARAM step passes when the partner's transmit width and modules equal
this side's receive width and modules and the reverse, and a modules code of
3 fails it. In the bonded build the pool check of a retrain compares the
lower six bits of each code. REPAIR bit 41 is the apart flag at the end of
alignment. ``hsd_top`` gives ``hsd_ltsm`` the modules in use of each map (a
module is in use when entry 16\ *m* of its map is not 31), and ``hsd_ltsm``
gives the lane map the partner's apart flag, inverted, as
``i_tx_modules_in_range``.

Eye Training and Moves
----------------------

``hsd_dll_ctl`` trains all 36 lanes in parallel with the same sweep, so
training takes as long as in one module. Each module has its own move
controller, so one lane of each module can move at a time and two moves can
run at once in the link. Every rule of Eye-copy move and of Aligner during an
eye-copy move applies within each module, including the order of the due
lanes, the 12 cycles between two committed returns and the time of a queue
of all 18 lanes. A batch of moves under HOLD therefore takes as long as in
one module. ``o_move_hold`` is high while a lane of either module is due or
moving, and ``o_move_urgent`` while the urgency rule holds in either module.
Committed returns of the two modules can fall in the same cycle.

A retrain request of either module bars the move starts of both modules
until ``i_track_en`` is low or ``i_sweep_start`` is high, because the retrain
trains all 36 lanes. A move that started before the request runs on.
``o_retrain_req`` is one pulse for the link, and ``o_retrain_move`` is high
with it when a move of either module failed. The move ports of
``hsd_dll_ctl`` (``o_move_active``, ``o_move_lane``, ``o_move_down``,
``o_move_to_mon``, ``o_move_to_data`` and ``o_move_commit``) have one element
per module, and ``o_move_lane`` of module *m* names a lane within it, so the
link lane is 18\ *m* + ``o_move_lane[m]``.

With 36 lanes at the drift limit a move falls due about every 15,000 cycles,
twice as often as in one module, and the rule by which an idle transmitter
leaves idle for its own HOLD counts the due lanes of each module (Low-Power
Idle, Moves in Idle).

Registers of the Bonded Link
----------------------------

The register map has room for 36 lanes in both builds. Every address and
field of the single-module build stays where it is. Lanes 18 to 35 of every
per-lane register, logical lanes 16 to 31 of the map registers, and the
registers LINK_WIDTH, MODULE_SKEW and FEC_PARITY1 are placed from 0x0260 on,
as listed in the Registers chapter with their C header names. LINK_WIDTH
shows the width and modules of each direction and MODULE_SKEW the measured
module skew, in both builds.

In release 1.3 the addresses from 0x0260 on completed with
``o_apb_pslverr``. They are now decoded in both builds, so that software and
the C header serve both.

Bonded Latency
--------------

The latency of each direction of the bonded build is given below at 32
lanes, counted in cycles as in the Latency section of the Flits and Slot
Streams chapter. The transmit figure runs from the cycle of ``o_beat_pre`` in
which a chunk is offered to its words on ``o_phy_tx_word``. The receive
figure runs from the cycle in which the last word of a flit is on
``i_phy_rx_word`` of a lane to the flit's header, ack, NAK request and chunks
0 and 1 at the receiver, with *d* the lane's deskew delay and *D* the delay
of its module (0 to 16).

=============================  ===================  ==========================
Part                           Transmit (cycles)    Receive (cycles)
=============================  ===================  ==========================
Arbiter grant to pair cycle    1
Finisher and lane stage        3
Lane map                       1                    1
Aligner                                             5 + *d*
Module delay line                                   1 + *D*
Framing, CRC check, verdict                         4
Total without FEC              5                    11 + *d* + *D*
Total with FEC                 6                    13 + *d* + *D*
One module, for comparison     5 (6 with FEC)       10 + *d* (12 + *d* with
                                                    FEC)
=============================  ===================  ==========================

The module delay line adds one register stage, which the single-module build
does not have. At 16 lanes the words of beat 2\ *k* + 1 follow those of beat
2\ *k* one cycle later, and at 8 lanes the four cycles of a pair follow each
other, as at half width in one module. An ack that ``hsd_rx`` updates
reaches the lanes of the next beat 3 at most 2 cycles later at 32 lanes, 4
at 16 and 8 at 8 lanes, plus 3 cycles (4 with FEC). The round trip from a
data flit to its ack is about 50 cycles at 32 lanes, which is about 25
flits.

Reset, Retrain and Module Loss
------------------------------

Reset, the training steps, retrain and link-down work as in one module, with
the 36 lanes of the bonded build in every lane set. The outcomes of a failure
of one module are given below.

========================================  ====================================
Failure under traffic                     Outcome
========================================  ====================================
A module's data lanes or clock lost       The flits on the lost lanes fail
                                          their CRC, or the lost lanes miss
                                          their markers, so the CRC burst
                                          detector or lost lock starts a
                                          retrain. Clock check leaves the
                                          lost lanes out, the link returns at
                                          16 lanes (or 8) on the other module,
                                          and the replay after the retrain
                                          sends every flit outstanding, so
                                          nothing is lost.
Sideband of module 0 lost                 The sideband gives up after its
                                          retries and the link goes down as
                                          in one module. The losses are
                                          counted in UNACK_FLITS and the
                                          discard counters.
Module 0 lost whole, sideband included    As the loss of the sideband
========================================  ====================================

The sideband is not moved to module 1, because every training step needs
it. Bonding therefore protects the link against the loss of a module's data
lanes or forwarded clock, and not against the loss of its sideband.
