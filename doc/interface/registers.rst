.. ============================================================================
.. registers.rst : register map, access rules and remote window
.. ============================================================================

Registers
=========

The registers are reached through the APB4 port. Addresses are byte
addresses of 32-bit registers. The lower half of the address space
(``paddr[15]`` = 0) holds the local registers listed here, and the upper half
is a window onto the same registers of the partner die, reached through the
sideband. The C header ``sw/hsd_regs.h`` gives the same names and offsets to
software.

Access
------

The request is registered in its setup phase and decoded in the first
cycle of the access phase, and the register file executes it in the second.
The wait states of each kind of access are listed below. Partner requests
never add a wait state to a local access.

==================================  ===========  ============================
Access                              Wait states  ``o_apb_pready`` high in
==================================  ===========  ============================
Local register, or an error         2            Third cycle of the access
                                                 phase
Partner window, misaligned          2            Third cycle of the access
                                                 phase
Partner window                      3 + S        Cycle after the sideband
                                                 response
==================================  ===========  ============================

S is the number of cycles from the cycle in which the request is raised to
the sideband to the cycle in which its response arrives. Writes apply
``i_apb_pstrb`` per byte lane, and ``i_apb_pprot`` is ignored.

An access completes with ``o_apb_pslverr`` high in the cases below. Such a
write changes nothing and such a read returns zero.

* The address is not in the register map, including the gaps between
  registers.
* Address bits 1 to 0 are not zero.
* A write goes to a register that is not writable (access RO or RC).

Register Map
------------

The local registers are listed below. Access types are RW (read and write),
RO (read only), RC (read only, cleared by a read) and W1C (read, and write one
to clear). Reset values are given for the whole register.

=======  ===================  ======  ===========  ==========================
Offset   Name                 Access  Reset        Content
=======  ===================  ======  ===========  ==========================
0x0000   ID                   RO      0x48534432   Identification, "HSD2"
0x0004   VERSION              RO      0x00010003   Major version in bits
                                                   31:16, minor in 15:0
0x0008   CTRL                 RW      0x00000131   Training and replay control
0x000C   CRC_BURST            RW      0x00004004   Retrain trigger on CRC
                                                   errors
0x0010   TIMERS               RW      0x01000200   Replay and NAK timeouts
0x0014   SB_CFG               RW      0x00081000   Sideband timeout and
                                                   retries
0x0018   EYE_CFG              RW      0x00000008   Eye training
0x001C   WRR_WEIGHT           RW      0x00000111   Arbiter weights
0x0020   LINK_STATUS          RO      see fields   Link state and width
0x0024   IRQ_STATUS           W1C     0x00000000   Interrupt status
0x0028   IRQ_ENABLE           RW      0x00000000   Interrupt enable
0x0030   TX_MAP0 to TX_MAP3   RO      see fields   Transmit lane map, 4
                                                   lanes per register
0x0040   RX_MAP0 to RX_MAP3   RO      see fields   Receive lane map, 4
                                                   lanes per register
0x0060   CRED_AVAIL0 to       RO      see fields   Transmit credits available
         CRED_AVAIL6                               per class
0x0080   Counters (31)        RC      0x00000000   Event counters at 0x0080
                                                   to 0x00F8, see `Counters`_
0x0100   LANE_STATUS0 to      RO      see fields   Per-lane status, lane l at
         LANE_STATUS17                             0x0100 + 8 x l
0x0104   LANE_EYE0 to         RO      see fields   Per-lane eye, lane l at
         LANE_EYE17                                0x0104 + 8 x l
0x0190   LANE_MOVE0 to        RC      0x00000000   Eye-copy moves per lane,
         LANE_MOVE17                               lane l at 0x0190 + 4 x l,
                                                   see `Eye-Copy Moves`_
0x01E0   PM_CTRL              RW      0x00000051   Low-power idle enable,
                                                   exit length and exit
                                                   request
0x01E4   PM_ENTRY             RW      0x00000100   Idle entry time
0x01E8   PM_TIMERS            RW      0x06001800   Idle refresh and stay
                                                   times
0x01EC   PM_STATUS            RO      see fields   Idle states, last exit
                                                   cause and partner
                                                   parameters
0x01F0   Idle counters (6)    RC      0x00000000   Idle event counters at
                                                   0x01F0 to 0x0204, see
                                                   `Counters`_
0x0208   FEC_CTRL             RW      0x00004000   FEC request and mismatch
                                                   limits
0x020C   FEC_STATUS           RO      see fields   FEC in effect and parity
                                                   lanes
0x0210   FEC counters (20)    RC      0x00000000   Lane FEC counters at
                                                   0x0210 to 0x025C, see
                                                   `Counters`_
0x0260   LINK_WIDTH           RO      see fields   Width and modules of each
                                                   direction
0x0264   MODULE_SKEW          RO      see fields   Measured module skew
0x0268   FEC_PARITY1          RO      see fields   Parity lanes of module 1
0x0270   TX_MAP4 to TX_MAP7   RO      see fields   Transmit lane map of
                                                   logical lanes 16 to 31
0x0280   RX_MAP4 to RX_MAP7   RO      see fields   Receive lane map of
                                                   logical lanes 16 to 31
0x0300   LANE_STATUS18 to     RO      see fields   Per-lane status, lane l at
         LANE_STATUS35                             0x0300 + 8 x (l - 18)
0x0304   LANE_EYE18 to        RO      see fields   Per-lane eye, lane l at
         LANE_EYE35                                0x0304 + 8 x (l - 18)
0x0390   LANE_MOVE18 to       RC      0x00000000   Eye-copy moves, lane l at
         LANE_MOVE35                               0x0390 + 4 x (l - 18)
0x0400   FEC counters (18)    RC      0x00000000   FEC_LANE18 to FEC_LANE35 at
                                                   0x0400 to 0x0444, see
                                                   `Counters`_
=======  ===================  ======  ===========  ==========================

Register arrays are placed at consecutive words: TX_MAPn at 0x0030 + 4 x n
for n up to 3 and at 0x0260 + 4 x n above, RX_MAPn at 0x0040 + 4 x n and
0x0270 + 4 x n, and CRED_AVAILn at 0x0060 + 4 x n. The addresses 0x00FC,
0x01D8, 0x01DC, 0x026C, 0x0290 to 0x02FC and 0x03D8 to 0x03FC, and every
address from 0x0448 up to 0x7FFC, are unmapped.

The registers from 0x0260 on are those of the bonded link (`Registers of the
Bonded Link`_) and are decoded in both builds. In the single-module build
they read as zero, except LINK_WIDTH, which shows the single module.

The C header gives these registers the names below. Its lane macros cover
lanes 0 to 35 and map registers 0 to 7 in both builds, and FEC_PARITY1 uses
the field macros of FEC_STATUS, whose fields it repeats for module 1.

===============================  ==============================================
Name                             Value
===============================  ==============================================
``HSD_LINK_WIDTH``               0x0260
``HSD_MODULE_SKEW``              0x0264
``HSD_FEC_PARITY1``              0x0268
``HSD_TX_MAP(n)``                0x0030 + 4 x n for n up to 3, else
                                 0x0260 + 4 x n
``HSD_RX_MAP(n)``                0x0040 + 4 x n for n up to 3, else
                                 0x0270 + 4 x n
``HSD_LANE_STATUS(lane)``        0x0100 + 8 x lane up to lane 17, else
                                 0x0270 + 8 x lane
``HSD_LANE_EYE(lane)``           0x0104 + 8 x lane up to lane 17, else
                                 0x0274 + 8 x lane
``HSD_LANE_MOVE(lane)``          0x0190 + 4 x lane up to lane 17, else
                                 0x0348 + 4 x lane
``HSD_CNT_FEC_LANE(lane)``       0x0218 + 4 x lane up to lane 17, else
                                 0x03B8 + 4 x lane
``HSD_MAP_MODULE(v, k)``         ((v) >> (8 x k + 5)) & 0x1
``HSD_WIDTH_TX_LANES(v)``        ``(v) & 0x3F``
``HSD_WIDTH_RX_LANES(v)``        ((v) >> 8) & 0x3F
``HSD_WIDTH_TX_MODULES(v)``      ((v) >> 16) & 0x3
``HSD_WIDTH_RX_MODULES(v)``      ((v) >> 20) & 0x3
``HSD_WIDTH_BUILD_MODULES(v)``   ((v) >> 24) & 0x3
``HSD_SKEW_WORDS(v)``            Bits 11:0 as a signed number of words
``HSD_SKEW_VALID``               0x00010000
``HSD_SKEW_APART``               0x00020000
``HSD_PM_HOLD_URGENT``           0x00400000
===============================  ==============================================

The fields of the four idle registers are given in the Low-Power Idle
chapter, section Idle Registers, and those of FEC_CTRL and FEC_STATUS in the
Lane FEC chapter, section FEC Registers. They follow the access rules of this chapter.

Control Fields
--------------

The fields of the writable control registers are listed below. Bits not
listed read as zero and ignore writes. A new value takes effect in the cycle
in which the write completes.

============  =======  ================  =======  ===========================
Register      Bits     Field             Reset    Description
============  =======  ================  =======  ===========================
CTRL          0        TRAIN_ENABLE      1        Training may start
CTRL          1        SW_RETRAIN        0        Writing 1 requests one
                                                  retrain. Reads as 0.
CTRL          7:4      RETRAIN_LIMIT     3        Failed retrains in a row
                                                  before a link-down
CTRL          8        SEL_ENABLE        1        This side offers selective
                                                  replay in parameter
                                                  exchange
CRC_BURST     3:0      COUNT             4        CRC errors that trigger a
                                                  retrain
CRC_BURST     15:8     WINDOW            64       Received flits in which
                                                  COUNT errors must fall
TIMERS        11:0     REPLAY_TIMEOUT    512      Cycles without ack
                                                  progress before a replay
TIMERS        25:16    NAK_TIMEOUT       256      Cycles before a NAK is
                                                  sent again
SB_CFG        15:0     TIMEOUT           4096     Cycles before a sideband
                                                  request is resent
SB_CFG        19:16    RETRY_LIMIT       8        Resends before the
                                                  sideband gives up
EYE_CFG       6:0      MIN_WIDTH         8        Narrowest eye in codes
                                                  that training accepts
WRR_WEIGHT    3:0      AXI               1        Arbiter weight of AXI in
                                                  chunks
WRR_WEIGHT    7:4      MSG               1        Arbiter weight of messages
WRR_WEIGHT    11:8     STREAM            1        Arbiter weight of the
                                                  stream
============  =======  ================  =======  ===========================

PM_CTRL.EXIT_BLOCKS reads back as written, and a value below 4 is used as 4.
A write of 1 to PM_CTRL.EXIT gives one request pulse, in the cycle in which
the write completes.

Status Fields
-------------

The read-only status registers show the live state of the other units. Their
fields are listed below, and bits not listed read as zero.

=============  =======  ==============  =======================================
Register       Bits     Field           Description
=============  =======  ==============  =======================================
LINK_STATUS    3:0      STATE           Training state (0 reset, 1 sideband
                                        handshake, 2 clock check, 3 DLL
                                        training, 4 alignment, 5 lane repair,
                                        6 parameter exchange, 7 active,
                                        8 retrain)
LINK_STATUS    4        LINK_UP         Link up (from the first active state
                                        to a link-down)
LINK_STATUS    5        TX_HALF         Transmit direction at half width (at
                                        8 lanes in the bonded build)
LINK_STATUS    6        RX_HALF         Receive direction at half width (at
                                        8 lanes in the bonded build)
LINK_STATUS    11:8     RETRAIN_CAUSE   Cause of the last entry to the retrain
                                        state, 0 until the first (see below)
LINK_STATUS    12       SEL_MODE        Selective replay in effect. Set at a
                                        parameter exchange in which both sides
                                        offer it, and 0 at reset and after a
                                        link-down.
TX_MAPn        8k+4:8k  LANE            Physical lane of logical lane 4n+k,
                                        k = 0 to 3, or 31 when unmapped. In
                                        the bonded build the lane within its
                                        module.
TX_MAPn        8k+5     MODULE          Module of that lane, 0 in the
                                        single-module build
RX_MAPn        8k+5:8k  LANE, MODULE    As TX_MAPn for the receive direction
CRED_AVAILn    12:0     SLOTS           Transmit credits held for class n
                                        (0 AXI write, 1 AXI read, 2 to 5
                                        message classes 0 to 3, 6 stream)
LANE_STATUSl   0        CLK_GOOD        Forwarded clock present
LANE_STATUSl   1        EYE_PASS        Eye training passed
LANE_STATUSl   2        LOCKED          Word alignment locked
LANE_STATUSl   3        DESKEWED        Deskew done
LANE_STATUSl   14:8     DATA_CODE       DLL code of the data sampler
LANE_STATUSl   22:16    MON_CODE        DLL code of the monitor sampler
LANE_EYEl      6:0      EYE_LO          Low edge of the eye, in codes
LANE_EYEl      14:8     EYE_HI          High edge of the eye, in codes
LANE_EYEl      22:16    WIDTH           EYE_HI - EYE_LO + 1, or 0 when EYE_HI
                                        is below EYE_LO. A lane without a
                                        trained eye (after reset, or failed)
                                        reads EYE_LO = EYE_HI = 0 and WIDTH 1
LINK_WIDTH     5:0      TX_LANES        Data lanes of the transmit map: 32,
                                        16, 8, or 0 without a map
LINK_WIDTH     13:8     RX_LANES        Data lanes of the receive map
LINK_WIDTH     17:16    TX_MODULES      Modules of the transmit map, bit m
                                        for module m
LINK_WIDTH     21:20    RX_MODULES      Modules of the receive map
LINK_WIDTH     25:24    BUILD_MODULES   ``NUM_MODULES`` of the build, 1 or 2
MODULE_SKEW    11:0     SKEW            Module skew of the last alignment in
                                        words, two's complement, positive
                                        when module 1's latest lane is later
MODULE_SKEW    16       VALID           Both modules had a deskewed lane, so
                                        the skew was measured
MODULE_SKEW    17       APART           The skew was beyond 16 words, and
                                        the receive map uses one module
FEC_PARITY1    0        TX_ON           Module 1 carries a transmit parity
                                        lane
FEC_PARITY1    1        RX_ON           Module 1 carries a receive parity lane
FEC_PARITY1    12:8     TX_PARITY       Lane within module 1 of the transmit
                                        parity lane, 0 when TX_ON is 0
FEC_PARITY1    20:16    RX_PARITY       Lane within module 1 of the receive
                                        parity lane, 0 when RX_ON is 0
=============  =======  ==============  =======================================

TX_MAP4 to TX_MAP7 and RX_MAP4 to RX_MAP7 show 31 in every LANE field of the
bonded build when the direction does not run at 32 lanes. The width, module
and parity fields of LINK_WIDTH and FEC_PARITY1 are loaded and cleared with
the fields of FEC_STATUS (Lane FEC, FEC Registers), so LINK_WIDTH reads
0x01000000 in the single-module build and 0x02000000 in the bonded build
until the first lane repair. The fields of MODULE_SKEW are cleared when an
alignment starts and set when ``hsd_align`` is done, and they are 0 in the
single-module build.

RETRAIN_CAUSE holds the trigger of the last retrain, as listed below. When
several triggers meet in one cycle, the one listed first is recorded.
MOVE_FAIL takes the rank of EYE_EDGE. Both come from the retrain request of
the DLL control, and MOVE_FAIL is recorded when that request is raised
because an eye-copy move could not be made.

=====  ===================  ==================================================
Value  Name                 Trigger
=====  ===================  ==================================================
0      NONE                 No retrain since reset
1      CRC_BURST            CRC_BURST.COUNT errors within CRC_BURST.WINDOW
                            flits
2      LOST_LOCK            Four missed markers in a row
3      EYE_EDGE             The drift tracking of a lane reached the end of
                            the DLL code range
4      REPLAY_TIMEOUT       A burst of replay timeouts
5      NO_FRAMING           No flit framed within the frame timeout of the
                            active state
6      SOFTWARE             A write of 1 to CTRL.SW_RETRAIN
7      PARTNER              The partner's retrain request
8      MOVE_FAIL            An eye-copy move of a lane could not be made
9      IDLE_EXIT            A receiver exit from low-power idle failed
=====  ===================  ==================================================

IDLE_EXIT ranks after NO_FRAMING and before SOFTWARE.

Counters
--------

Each counter is 32 bits wide, saturates at 0xFFFFFFFF and is cleared by a
read. It adds the number of its events in each cycle. This is one for most
counters, up to 8 for MSG_DISCARD, up to 2 for STREAM_DISCARD and each FEC
counter of one module, and up to 64 for UNACK_FLITS (128 in the bonded
build). The counters are listed below. The
discard counters count items (AXI transactions, messages and stream beats)
rather than link-down events.

=======  ==================  =================================================
Offset   Name                Counts
=======  ==================  =================================================
0x0080   CRC_ERR             Received flits with a CRC error
0x0084   PROTO_ERR           CRC-good flits with a reserved bit or invalid
                             tag, or in the bonded build with one tag on both
                             chunks of a pair
0x0088   MARKER_MISS         Expected markers that did not match
0x008C   NAK_SENT            Flits sent with the NAK bit, selective or not
0x0090   NAK_RCVD            NAKs received
0x0094   REPLAY              Replays started
0x0098   REPLAY_TIMEOUT      Replays started by the replay timer
0x009C   RETRAIN             Entries to the retrain state
0x00A0   TRAIN_FAIL          Training failures: a state timeout, a failed
                             lane map or parameter check, or a sideband
                             failure before the link is up
0x00A4   LINK_DOWN           Link-down events
0x00A8   SB_CRC_ERR          Sideband frames dropped for CRC or length
0x00AC   SB_RETRY            Sideband requests resent
0x00B0   SB_GIVE_UP          Sideband requests given up
0x00B4   AXI_DISCARD         AXI transactions discarded by a link-down
0x00B8   MSG_DISCARD         Every message counted by MSG_TX_DISCARD0 to 3
                             and MSG_RX_DISCARD0 to 3
0x00BC   STREAM_DISCARD      Every stream beat counted by STREAM_TX_DISCARD
                             and STREAM_RX_DISCARD
0x00C0   SEL_NAK_SENT        Flits sent with both the NAK and the SEL bit
0x00C4   SEL_NAK_RCVD        CRC-good flits received with both the NAK and
                             the SEL bit
0x00C8   RETRANSMIT          Selective retransmissions started
0x00CC   FALLBACK            Fallbacks to go-back-N because a received
                             flit did not fit the reorder window
0x00D0   UNACK_FLITS         Data flits sent and not acknowledged at a
                             link-down, added at each link-down
0x00D4   MSG_TX_DISCARD0     Messages of class 0 discarded by the sender
0x00D8   MSG_TX_DISCARD1     As MSG_TX_DISCARD0 for class 1
0x00DC   MSG_TX_DISCARD2     As MSG_TX_DISCARD0 for class 2
0x00E0   MSG_TX_DISCARD3     As MSG_TX_DISCARD0 for class 3
0x00E4   MSG_RX_DISCARD0     Messages of class 0 discarded by the receiver
0x00E8   MSG_RX_DISCARD1     As MSG_RX_DISCARD0 for class 1
0x00EC   MSG_RX_DISCARD2     As MSG_RX_DISCARD0 for class 2
0x00F0   MSG_RX_DISCARD3     As MSG_RX_DISCARD0 for class 3
0x00F4   STREAM_TX_DISCARD   Stream beats discarded by the sender
0x00F8   STREAM_RX_DISCARD   Stream beats discarded by the receiver
0x01F0   PM_ENTRIES          Entry decisions of the idle transmitter
0x01F4   PM_EXITS            Exits of the idle transmitter
0x01F8   PM_REFRESHES        Transmit exits for which the refresh timer was
                             the only cause in the exit cycle
0x01FC   PM_FALSE_WAKES      False wakes of the idle receiver
0x0200   PM_EXIT_FAILS       Failed exits of the idle receiver
0x0204   PM_TX_IDLE_CYCLES   Cycles with the transmit lanes in electrical
                             idle
0x0210   FEC_CORRECTED       Corrected codewords (``i_fec_cnt.corrected``)
0x0214   FEC_UNCORRECTABLE   Uncorrectable codewords
                             (``i_fec_cnt.uncorrectable``)
0x0218   FEC_LANE0 to        Bytes corrected on physical lane p, at
         FEC_LANE17          0x0218 + 4 x p (``i_fec_cnt.lane[p]``)
0x0400   FEC_LANE18 to       Bytes corrected on physical lane p of the bonded
         FEC_LANE35          build, at 0x0400 + 4 x (p - 18)
=======  ==================  =================================================

At 400 MHz PM_TX_IDLE_CYCLES saturates after about 10.7 s of continuous
idle.

The items that the per-class discard counters and UNACK_FLITS count at a
link-down, and the bound that relates them to the items lost, are given in
`Loss Accounting`_.

MSG_DISCARD and STREAM_DISCARD are read and cleared apart from their parts.
Between reads, and below saturation, each advances by the sum of the advances
of its parts.

The inputs of ``hsd_csr`` that carry events, replay status, idle status and
lane FEC status are listed below. Every event input is a pulse per event and
may be high in consecutive cycles.

==========================  =====  ============================================
Port                        Width  Meaning
==========================  =====  ============================================
``i_evt``                   36     One bit per counted event and interrupt
                                   source. The message discard fields have one
                                   bit per class and direction, and every
                                   discard bit pulses once per item. The
                                   transmit idle bit is high in every cycle of
                                   electrical idle.
``i_unacked_valid``         1      A link clear happened, ``i_unacked_count``
                                   is valid
``i_unacked_count``         7      Data flits sent and not acknowledged at the
                                   link clear, 0 to 64 (8 bits wide in the
                                   bonded build)
``i_move_done``             18     An eye-copy move of the lane completed
``i_move_fail``             18     An eye-copy move of the lane ended without
                                   changing copy
``i_sel_mode``              1      Selective replay in effect, shown in
                                   LINK_STATUS.SEL_MODE
``i_pm_tx_state``           3      Transmit idle state, PM_STATUS.TX_STATE
``i_pm_rx_state``           3      Receive idle state, PM_STATUS.RX_STATE
``i_pm_exit_cause``         3      Cause of the last transmit exit,
                                   PM_STATUS.EXIT_CAUSE
``i_pm_partner_support``    1      PM_STATUS.PARTNER_SUPPORT
``i_pm_partner_blocks``     4      PM_STATUS.PARTNER_BLOCKS
``i_pm_hold``               1      PM_STATUS.HOLD
``i_pm_partner_hold``       1      PM_STATUS.PARTNER_HOLD
``i_pm_hold_urgent``        1      PM_STATUS.HOLD_URGENT
``i_fec_cnt``               40     Lane FEC counts of one receive cycle, each
                                   field 0 to 2 (``fec_cnt_t``)
``i_tx_fec``                1      FEC_STATUS.TX_ON
``i_rx_fec``                1      FEC_STATUS.RX_ON
``i_partner_fec_request``   1      FEC_STATUS.PARTNER_REQUEST
``i_tx_parity_lane``        5      FEC_STATUS.TX_PARITY
``i_rx_parity_lane``        5      FEC_STATUS.RX_PARITY
==========================  =====  ============================================

In the bonded build the status inputs also carry the widths and modules of
LINK_WIDTH, the measurement of MODULE_SKEW and the parity lanes of module 1.

An event pulse, like the ``i_unacked_valid`` pulse that carries the count of
UNACK_FLITS or the counts of ``i_fec_cnt``, is registered on entry, so it
reaches its counter and its interrupt status bit at the end of the cycle
after the pulse. A read clears its counter at the end of the second cycle of
its access phase. Events that reach the counter in that same cycle are not
lost, and the counter holds their number afterwards.

Eye-Copy Moves
--------------

LANE_MOVEl counts the eye-copy moves of physical lane l in the two fields
listed below. Each field saturates at 0xFFFF on its own.

=======  ===========  =======  ==============================================
Bits     Field        Reset    Counts
=======  ===========  =======  ==============================================
15:0     MOVES        0        Moves that completed, with the data sampler
                               on the other eye copy (``i_move_done``)
31:16    MOVE_FAIL    0        Moves that ended without changing copy
                               (``i_move_fail``)
=======  ===========  =======  ==============================================

A read returns both fields and clears both, with the timing of the
counters. A pulse of ``i_move_done`` or ``i_move_fail`` reaches its field at
the end of the cycle after the pulse, and a pulse that reaches a field in
the cycle of the clearing read leaves that field at 1. The fields of
different lanes, and the two fields of one lane, count independently.

Interrupts
----------

IRQ_STATUS records the events below, and ``o_irq`` is high while any bit is
set in both IRQ_STATUS and IRQ_ENABLE. ``o_irq`` follows a change of either
register one cycle later. Writing 1 to a status bit clears it, at the end of
the second cycle of the write's access phase. When an event and the clear of
its bit take effect in the same cycle, the bit stays set. An event pulse in
the first cycle of the access phase of the clearing write is such a case.

=====  ==============  ======================================================
Bit    Name            Set by
=====  ==============  ======================================================
0      LINK_UP         The link came up
1      LINK_DOWN       A link-down event
2      RETRAIN         Entry to the retrain state
3      TRAIN_FAIL      A training failure, as counted by TRAIN_FAIL
4      CRC_ERR         A received flit with a CRC error
5      SB_GIVE_UP      A sideband request given up after its retries
6      REPLAY          A replay start, as counted by REPLAY
7      LANE_FAIL       A lane map load that leaves out one or more of the
                       physical lanes (18, or 36 in the bonded build) of
                       either direction, so that a repair or a narrower
                       width is in effect or a spare is lost
=====  ==============  ======================================================

Remote Window
-------------

An access with ``paddr[15]`` = 1 is sent to the partner as a register request
over the sideband. The request carries ``paddr[14:0]`` as the partner's local
address, the write flag, and for a write the data and strobes. It is raised
at the end of the second cycle of the access phase, and ``o_apb_pready``
stays low until the response has arrived. The access then completes with the partner's
read data, and with ``o_apb_pslverr`` when the partner refused the request or
the sideband gave up after its retries. A request that the sideband does not
take within SB_CFG.TIMEOUT cycles, for example before the sideband handshake,
is withdrawn and the access completes with ``o_apb_pslverr``. A misaligned
address in the window completes with ``o_apb_pslverr`` without a request. One remote access is in
progress at a time, because APB has one access in progress.

The partner's requests are executed on the local register file with the same
rules as local accesses, and their side effects (clear on read, write one to
clear) are the same. A partner request whose address has bit 15 set is
refused, so requests are never forwarded further. The response leaves two
cycles after the request, or three when a local access arrives in the same
cycle.

Access Ordering
---------------

Local accesses and partner requests share the register file and are executed
one per cycle in the order in which they arrive. A local access arrives in
the first cycle of its access phase and a partner request in the cycle of its
request pulse. When
both arrive in the same cycle, the local access is executed first and the
partner request in the next cycle, so a partner read in that cycle sees the
local write. A local access that waits for a partner response does not hold
the register file, and partner requests are served meanwhile.

Reset
-----

A reset returns every register to its reset value and clears the counters and
interrupt status. It abandons a remote access in progress, together with the
sideband's request. ``o_apb_pready`` is low from edge F+2 to edge R+2 of
`Clock and Reset`_. A local access that the master holds through the reset
is executed after it and completes at edge R+5.
