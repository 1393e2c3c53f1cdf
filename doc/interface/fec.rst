.. ============================================================================
.. fec.rst : lane forward error correction on a parity lane
.. ============================================================================

Lane FEC
========

Lane FEC corrects random bit errors on the lanes, as they occur on the long
traces of a standard package. It is a code of the lane layer: every cycle
that carries a flit beat is coded on its own, over the scrambled words as
they go on the wire, and one extra logical lane, the parity lane, carries its
check bytes. Flits, their CRCs, sequence numbers and replay are unchanged, so
FEC costs no slot bandwidth. A cycle at full width holds two codewords of a
Reed-Solomon code with two check symbols, each of which corrects one byte
error and never takes two byte errors for a clean codeword. The encoder sits in the lane stage of
``hsd_tx`` after the scramblers, and the decoder at the front of ``hsd_rx``
after the lane map and before the descramblers. The receiver of each
direction decides whether FEC is used in that direction.

The parity lane takes one of the two spare lanes, so with FEC a full-width
link repairs one failed lane instead of two. It is logical lane 16 at full
width and logical lane 8 at half width. In the bonded build each module of
the map has its own parity lane and codes its own lanes (`Bonded Widths and
Lane Repair`_).

Code
----

The symbols are bytes, taken as elements of GF(2\ :sup:`8`) with the
primitive polynomial *p*\ (*x*) = *x*\ :sup:`8` + *x*\ :sup:`4` +
*x*\ :sup:`3` + *x*\ :sup:`2` + 1. Bit *j* of a byte is the coefficient of
*x*\ :sup:`j`, and α = *x* (the byte 0x02). The generator polynomial is

   *g*\ (*x*) = (*x* + α\ :sup:`0`)(*x* + α\ :sup:`1`) = *x*\ :sup:`2` +
   α\ :sup:`25` *x* + α = *x*\ :sup:`2` + 0x03 *x* + 0x02.

A codeword of *n* symbols *c*\ :sub:`0` to *c*\ :sub:`n−1` stands for the
polynomial *c*\ (*x*) = Σ *c*\ :sub:`i` *x*\ :sup:`i`, and *c*\ (*x*) is a
multiple of *g*\ (*x*). Symbols *c*\ :sub:`0` and *c*\ :sub:`1` are the check
symbols, and data symbol *k* is *c*\ :sub:`k+2`. The check symbols are the
remainder of the data polynomial times *x*\ :sup:`2` divided by *g*\ (*x*),
or equivalently, with *A* = Σ *c*\ :sub:`k+2` and *B* = Σ *c*\ :sub:`k+2`
α\ :sup:`k+2` over the data symbols,

   *c*\ :sub:`1` = (*A* + *B*) (1 + α)\ :sup:`−1` = (*A* + *B*) · 0xF4,
   *c*\ :sub:`0` = *A* + *c*\ :sub:`1`.

A full-width codeword has 32 data symbols (*n* = 34). A half-width codeword
is shortened to 16 data symbols (*n* = 18), which is the same code with data
symbols 16 to 31 taken as zero. The check symbols of a few codewords are
listed below as examples.

=======================================  ==========  =============
Data symbols                             *n*         *c*\ :sub:`0`,
                                                     *c*\ :sub:`1`
=======================================  ==========  =============
Symbol 0 = 0x01, all others 0x00         34 or 18    0x02, 0x03
Symbol *k* = *k* + 1                     34          0x20, 0x00
Symbol *k* = *k* + 1                     18          0x61, 0x71
All 0xFF                                 34          0xBF, 0xBF
All 0xFF                                 18          0x98, 0x98
Last symbol 0x01, all others 0x00        34          0xE8, 0xE9
=======================================  ==========  =============

Codeword Map
------------

Each coded cycle holds two codewords, codeword 0 in the even bytes of every
lane word and codeword 1 in the odd bytes. Byte *b* of a lane word is bits
8\ *b* + 7 to 8\ *b*, and the words are those of the logical lanes as they
are sent, after scrambling. Position *i* of codeword *w* is byte
2 (*i* mod 2) + *w* of the word of logical lane ⌊\ *i*/2⌋ − 1, where lane −1
stands for the parity lane. The positions of one lane are listed below.

===============================  =============  =============
Lane word byte                   Codeword       Position
===============================  =============  =============
Data lane *l*, byte 0            0              2\ *l* + 2
Data lane *l*, byte 1            1              2\ *l* + 2
Data lane *l*, byte 2            0              2\ *l* + 3
Data lane *l*, byte 3            1              2\ *l* + 3
Parity lane, byte 0              0              0 (*c*\ :sub:`0`)
Parity lane, byte 1              1              0 (*c*\ :sub:`0`)
Parity lane, byte 2              0              1 (*c*\ :sub:`1`)
Parity lane, byte 3              1              1 (*c*\ :sub:`1`)
===============================  =============  =============

At full width data lanes 0 to 15 fill positions 2 to 33. At half width data
lanes 0 to 7 fill positions 2 to 17, and the words of logical lanes 8 to 15
are not part of any codeword. Because neighbouring bytes of a lane word
belong to different codewords, an error of up to 9 adjacent bits on one lane
touches each codeword at most once and is corrected.

Coded Cycles
------------

The cycles of flit mode in which the lane stage sends flit data on the data
lanes are coded, at half width both cycles of a beat. In every other cycle
the parity lane carries what a data lane carries in that cycle: the marker,
an exit block of its own physical lane, or the zero word. Markers, exit
blocks and the lane patterns of the training states are therefore not coded.
The receiver decodes the cycles that it frames as flit data, and passes
every other cycle on unchanged.

Decoding
--------

For each codeword of a decoded cycle the receiver forms the syndromes
*S*\ :sub:`0` = *r*\ (1) and *S*\ :sub:`1` = *r*\ (α) of the received
symbols *r*\ :sub:`i`, *i* < *n*. A single error of value *e* at position
*j* gives *S*\ :sub:`0` = *e* and *S*\ :sub:`1` = *e* α\ :sup:`j`. The
outcome of a codeword is decided as listed below.

====================================================  =================  ==================================
Syndromes                                             Outcome            Action
====================================================  =================  ==================================
*S*\ :sub:`0` = *S*\ :sub:`1` = 0                     No error           Passed on unchanged
*S*\ :sub:`0` ≠ 0 and *S*\ :sub:`1` =                 Corrected          *S*\ :sub:`0` is added to symbol
*S*\ :sub:`0` α\ :sup:`j` for a position *j* < *n*                       *j*, and the corrected byte is
                                                                         counted on its lane
Any other                                             Uncorrectable      Passed on unchanged
====================================================  =================  ==================================

At most one position can satisfy the rule, because α\ :sup:`j` differs for
every *j* below 255. A ratio that points past the shortened codeword at half
width, or beyond position 33 at full width, leaves the codeword
uncorrectable. Two byte errors in one codeword never give zero syndromes, so
they are either found uncorrectable or miscorrected. A miscorrected codeword
changes one further byte, and the flit CRC then fails. A corrected check
byte changes no data and counts on the parity lane.

A cycle in which RX valid is low on any lane of the receive map, the parity
lane included, is passed on uncorrected and counts nothing. RX valid of
logical lanes 8 to 15 at half width does not matter.

A flit in which any codeword of any of its cycles was uncorrectable counts as
a CRC error, whatever its CRCs say. It is dropped, counted in ``CRC_ERR``,
counted by the CRC burst detector and recovered by replay like any corrupted
flit.

Lane Map with FEC
-----------------

A receiver requests FEC with ``FEC_CTRL.REQUEST``. The value is sampled when
the REPAIR report is built and sent in bit 22 of that report, and the
receiver uses the same sampled value for its own receive map. Both sides
therefore compute the transmit and receive maps from the two good sets and
the two requests, and agree on them. The mode changes only in lane repair,
and because flits are unchanged it may change at any retrain with flits
outstanding.

The map of each direction is the first of four that the good set allows:
full width with FEC, half width with FEC, full width and half width, the two
with FEC only while that direction's request is set. The Lane Map section of
the Physical Layer chapter gives the conditions of each and the position of
the parity lane, which is physical lane 16 or 17 at full width and 8 or 17 at
half width. FEC is in effect in a direction when its map is one of the two
with FEC. With lanes 3 and 12 failed, for example, sixteen lanes are good,
too few for full width with FEC, and half width with FEC keeps it in effect.

Eye Training with FEC
---------------------

Random bit errors also occur inside the eye during training, where a step
that passes only without any mismatch splits the window. Every step of the
sweep, calibration and tracking walks, and every compare of an eye-copy move,
therefore passes with up to a set number of mismatched words
(``i_mismatch_limit`` of ``hsd_dll_ctl``, whose rule the Eye Training section
of the Physical Layer chapter gives). The number is ``FEC_CTRL.FEC_LIMIT``
(default 4) while ``FEC_CTRL.REQUEST`` is set, and ``FEC_CTRL.LIMIT`` (default
0) otherwise. One bit error causes up to two mismatched words in the PRBS
check, so the default passes a step with two bit errors, while a step at an
eye edge fails on dozens of words.

Latency
-------

The latency that FEC adds in each direction is listed below. All lanes of a
cycle still leave and arrive together.

==============================  ================  ================
Path                            FEC in effect     FEC not in effect
==============================  ================  ================
Transmit lane words             1 cycle           0
Receive lane words              2 cycles          0
==============================  ================  ================

On the transmit side every latency of the Flits and Slot Streams chapter that
starts at an input of ``hsd_tx`` and ends on the lane outputs or on
``o_phy_tx_elec_idle`` grows by one cycle, as that chapter lists, for
markers, exit blocks and PRBS lanes as well as flit data. On the receive side
every latency that starts at ``i_word`` of ``hsd_rx`` grows by two cycles,
except those of the framing and the marker checks, which work on the words
before the decoder.
Without FEC the encoder and the decoder are bypassed and the latencies are
as given there.

Encoder
-------

``hsd_fec_enc`` codes one cycle and registers all lanes once. Its ports are
listed below.

==============  ===  =======  ================================================
Port            Dir  Width    Description
==============  ===  =======  ================================================
``i_half``      in   1        Half width: codewords of 16 data symbols, and
                              lanes 8 to 15 are ignored
``i_code``      in   1        The cycle carries flit data and is coded
``i_word``      in   16 x 32  Scrambled words of logical lanes 0 to 15
``i_pass``      in   32       Parity lane word of a cycle that is not coded
``o_word``      out  16 x 32  ``i_word`` one cycle later
``o_parity``    out  32       Check bytes of a coded cycle, else ``i_pass``,
                              one cycle later
==============  ===  =======  ================================================

Every output is a register, cleared by reset.

Decoder
-------

``hsd_fec_dec`` decodes one cycle in two pipeline stages: syndromes in the
first, the error position and the correction in the second. Its ports are
listed below.

======================  ===  =======  ==========================================
Port                    Dir  Width    Description
======================  ===  =======  ==========================================
``i_half``              in   1        Half width
``i_code``              in   1        The cycle carries flit data
``i_word``              in   16 x 32  Words of logical lanes 0 to 15
``i_valid``             in   16       RX valid of each logical lane
``i_marker``            in   16       Marker flag of each logical lane
``i_parity``            in   32       Word of the parity lane
``i_parity_valid``      in   1        RX valid of the parity lane
``o_word``              out  16 x 32  Corrected words
``o_valid``             out  16       ``i_valid`` delayed
``o_marker``            out  16       ``i_marker`` delayed
``o_parity``            out  32       Corrected parity word
``o_coded``             out  1        The cycle was decoded: ``i_code`` high
                                      and every lane of the map valid
``o_corrected``         out  2        Codeword *w* was corrected
``o_uncorrectable``     out  2        Codeword *w* was uncorrectable
``o_fix_lanes``         out  2 x 17   Codeword *w* corrected a byte of logical
                                      lane *l* (bit 16 the parity lane)
======================  ===  =======  ==========================================

Every output is a register, cleared by reset, and appears two cycles after
its inputs. ``o_corrected`` and ``o_uncorrectable`` are never high together
for one codeword, and ``o_fix_lanes`` has one bit set exactly when the
codeword was corrected. ``o_fix_lanes`` names logical lanes, and the receive
map gives the physical lane that is counted.

Connections
-----------

The encoder, the decoder and the mismatch limit add the unit ports listed
below. The chapters of the units list them with the rest of their ports.

=================  =========================  ===  ===========  ===================================
Unit               Port                       Dir  Width        Description
=================  =========================  ===  ===========  ===================================
``hsd_tx``         ``i_fec``                  in   1            FEC in effect in the transmit
                                                                direction (from the lane map)
``hsd_tx``         ``i_parity_lane``          in   5            Physical lane of the transmit
                                                                parity lane
``hsd_tx``         ``o_tx_parity``            out  32           Parity lane word, in step with
                                                                ``o_tx_logical``
``hsd_tx``         ``o_tx_pattern``           out  2            ``i_pattern`` delayed to match the
                                                                lane words, to the lane map
``hsd_rx``         ``i_fec``                  in   1            FEC in effect in the receive
                                                                direction (from the lane map)
``hsd_rx``         ``i_parity``               in   32           Word of the receive parity lane
``hsd_rx``         ``i_parity_valid``         in   1            RX valid of the parity lane
``hsd_rx``         ``i_map``                  in   16 x 5       Receive map, to name the physical
                                                                lane of a corrected byte
``hsd_rx``         ``i_parity_lane``          in   5            Physical lane of the receive
                                                                parity lane
``hsd_rx``         ``o_fec_cnt``              out  40           Register: codewords corrected and
                                                                uncorrectable and bytes corrected
                                                                per physical lane in a decoded
                                                                cycle (``fec_cnt_t``)
``hsd_pm``         ``i_rx_fec``               in   1            FEC in effect in the receive
                                                                direction
``hsd_pm``         ``i_rx_parity_lane``       in   5            Physical lane of the receive
                                                                parity lane, one of the lanes of
                                                                ``o_rx_lanes`` while FEC is in
                                                                effect
``hsd_dll_ctl``    ``i_mismatch_limit``       in   4            Mismatched words a step or compare
                                                                may have (``FEC_CTRL``)
``hsd_csr``        ``i_fec_cnt``              in   40           Counts of ``hsd_rx``
``hsd_csr``        ``i_tx_fec``,              in   1 each       FEC in effect per direction
                   ``i_rx_fec``
``hsd_csr``        ``i_partner_fec_request``  in   1            The request of the partner's last
                                                                REPAIR report
``hsd_csr``        ``i_tx_parity_lane``,      in   5 each       Physical parity lane per direction
                   ``i_rx_parity_lane``
=================  =========================  ===  ===========  ===================================

The configuration of ``hsd_csr`` carries ``fec_request`` (``FEC_CTRL.REQUEST``,
to the training controller) and ``mismatch_limit`` (``FEC_CTRL.FEC_LIMIT``
while the request is set, else ``FEC_CTRL.LIMIT``, to ``hsd_dll_ctl``).

FEC Registers
-------------

The FEC registers follow the idle counters. They are listed below, and the
register map gives their access rules.

=======  ======================  ======  ===========  ========================
Offset   Name                    Access  Reset        Content
=======  ======================  ======  ===========  ========================
0x0208   FEC_CTRL                RW      0x00004000   Request and mismatch
                                                      limits
0x020C   FEC_STATUS              RO      see fields   FEC in effect and parity
                                                      lanes
0x0210   FEC_CORRECTED           RC      0x00000000   Corrected codewords
0x0214   FEC_UNCORRECTABLE       RC      0x00000000   Uncorrectable codewords
0x0218   FEC_LANE0 to            RC      0x00000000   Corrected bytes per
         FEC_LANE17                                   physical lane, lane *p*
                                                      at 0x0218 + 4 x *p*
=======  ======================  ======  ===========  ========================

The registers from 0x0260 on are listed in the Registers chapter. The fields
are listed below. Bits not listed read as zero and ignore writes.

============  =======  ================  =======  ============================
Register      Bits     Field             Reset    Description
============  =======  ================  =======  ============================
FEC_CTRL      0        REQUEST           0        This receiver requests FEC,
                                                  sampled into the REPAIR
                                                  report
FEC_CTRL      11:8     LIMIT             0        Mismatched words a training
                                                  step may have without a
                                                  request
FEC_CTRL      15:12    FEC_LIMIT         4        Mismatched words a training
                                                  step may have with a
                                                  request
FEC_STATUS    0        TX_ON             0        FEC in effect in the
                                                  transmit direction
FEC_STATUS    1        RX_ON             0        FEC in effect in the
                                                  receive direction
FEC_STATUS    2        PARTNER_REQUEST   0        The partner's last REPAIR
                                                  report requested FEC
FEC_STATUS    12:8     TX_PARITY         31       Physical lane of the
                                                  transmit parity lane, 31
                                                  without FEC
FEC_STATUS    20:16    RX_PARITY         31       Physical lane of the
                                                  receive parity lane, 31
                                                  without FEC
============  =======  ================  =======  ============================

The status fields are loaded with the maps in lane repair and return to their
reset values at a link-down. ``hsd_csr`` shows them from the cycle after the
training state passes from lane repair to parameter exchange, and reads the
reset values after reset and from the cycle of a link-down event until then.
After a link-down, a lane repair that fails leaves the reset values in place.
In the bonded build TX_PARITY and RX_PARITY give the parity lanes of module 0
as lanes of that module, and FEC_PARITY1 gives those of module 1 (Registers).
At half width with FEC, logical lane 8 is the parity lane, so TX_MAP2 and
RX_MAP2 show it in their lowest field as well.

The three kinds of counter are 32 bits wide, saturate at 0xFFFFFFFF, are
cleared by a read and follow the timing of the other counters, given in the
register map, section Counters. They count only decoded cycles in the receive
direction. FEC_CORRECTED and FEC_UNCORRECTABLE add up to two codewords per
cycle (four at 32 lanes in the bonded build), and FEC_LANE\ *p* adds the bytes
corrected on physical lane *p* in the cycle, also up to two. Miscorrected
codewords count as corrected. The counters are the per-lane error rate from
which software chooses the mode.

The C header gives software the names below.

==============================  ==============================================
Name                            Value
==============================  ==============================================
``HSD_FEC_CTRL``                0x0208
``HSD_FEC_STATUS``              0x020C
``HSD_CNT_FEC_CORRECTED``       0x0210
``HSD_CNT_FEC_UNCORRECTABLE``   0x0214
``HSD_CNT_FEC_LANE(lane)``      0x0218 + 4 x lane
``HSD_FEC_CTRL_REQUEST``        0x00000001
``HSD_FEC_CTRL_LIMIT_SH``,      8, 0x00000F00
``HSD_FEC_CTRL_LIMIT_MSK``
``HSD_FEC_CTRL_FEC_LIMIT_SH``,  12, 0x0000F000
``HSD_FEC_CTRL_FEC_LIMIT_MSK``
``HSD_FEC_TX_ON``               0x00000001
``HSD_FEC_RX_ON``               0x00000002
``HSD_FEC_PARTNER_REQUEST``     0x00000004
``HSD_FEC_TX_PARITY(v)``        ((v) >> 8) & 0x1F
``HSD_FEC_RX_PARITY(v)``        ((v) >> 16) & 0x1F
==============================  ==============================================
