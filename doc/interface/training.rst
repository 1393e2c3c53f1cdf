.. ============================================================================
.. training.rst : sideband and link training state machine
.. ============================================================================

Sideband Protocol
=================

Each direction of the sideband has one data wire and one forwarded clock wire
at 100 Mb/s, one bit per ``SB_BIT_CYCLES`` = 4 cycles of ``i_clk``. A frame
carries one 64-bit message protected by a CRC-32. Messages are requests and
responses of two kinds: training messages between the two training state
machines, and register messages between the two register files. Each kind has
at most one request outstanding in each direction. A request is resent on
timeout, and the responder keeps the last response of each kind so that a
resent request is never executed twice.

The signals named in this section are ports of the sideband unit (``hsd_sb``),
which connects to the training state machine and to the registers inside the
adapter.

Frame Format
------------

A frame has 96 bits, sent bit 0 first. The message fields are listed below.

=========  ==========  ========================================================
Bits       Field       Content
=========  ==========  ========================================================
3:0        opcode      1 training request, 2 training response, 3 register
                       request, 4 register response. Other values are dropped
                       on receipt.
7:4        tag         Request tag, copied into the response
63:8       payload     56 bits, defined per message kind
95:64      CRC         zlib's CRC-32 of message bytes 0 to 7 (byte *k* is
                       message bits 8\ *k* + 7 to 8\ *k*), byte 0 of the CRC
                       in bits 71:64
=========  ==========  ========================================================

The payload of training messages is given in `Training Messages`_, and that of
register messages with the remote register window in `Registers`_.

Wire Timing
-----------

The transmitter drives both wires from registers. Each bit takes four cycles,
with the clock low for the first two and high for the last two, and the data
changes together with the falling clock edge at the start of the bit. The
data therefore holds for two cycles before and two cycles after each rising
edge. Outside a frame the clock is low and the data is low. Between the end
of one frame and the start of the next there are at least ``SB_GAP_BITS`` = 8
idle bit times, so one frame occupies the wire for 416 cycles and the rising
edges of two frames are at least 36 cycles apart. The timing is summarized
below.

=======================================  =====================================
Quantity                                 Value
=======================================  =====================================
Bit time                                 4 cycles, clock low 2 then high 2
Data change                              With the falling clock edge
Frame                                    96 bits, 384 cycles
Idle time after a frame                  At least 32 cycles, clock and data
                                         low
Frame period at full load                416 cycles
=======================================  =====================================

The receiver passes both wires through ``hsd_sync`` and samples the data in the
cycle in which the synchronized clock rises. A frame ends when no rising edge
has been seen for 32 cycles after the last one. A frame that ends with
exactly 96 bits and a correct CRC is delivered. Any other frame is dropped
and ``o_evt_crc_err`` pulses once. A missing or extra clock pulse therefore
costs only the frame in which it falls.

Requests
--------

The upper unit of each kind offers a request with a valid and payload pair
(``i_treq_valid`` and ``i_treq_payload`` for training, ``i_rreq_valid`` and
``i_rreq_payload`` for registers). The request is taken in a cycle in which
both valid and ready (``o_treq_ready``, ``o_rreq_ready``) are high. Ready is
high only while no request of that kind is outstanding. The valid signal may
be withdrawn before it is taken.

Each new request gets the next 4-bit tag of its kind (1 after reset). Its
frame is sent when the transmitter is free and no message of higher priority
waits. A response of the same kind whose tag equals the outstanding tag ends
the request: its payload appears on ``o_trsp_payload`` or ``o_rrsp_payload``
with a one-cycle pulse on ``o_trsp_valid`` or ``o_rrsp_valid``, one cycle
after the frame is checked. Any other response is ignored.

``i_timeout`` cycles after the start of a request's frame without its
response, the identical frame (same tag and payload) is sent again and
``o_evt_retry`` pulses when it starts. After ``i_retry_limit`` resends the
request is given up: ``o_treq_fail`` or ``o_rreq_fail`` pulses and
``o_evt_give_up`` pulses once per request given up. The defaults, 4,096
cycles and 8 resends, come from the registers.

After ``i_rst_n`` rises, both ready outputs stay low for 2,048 cycles. In that
time every response that the partner may still send to a request from before
the reset arrives and is ignored, because the restarted tags could match it.

Responses and the Response Cache
--------------------------------

A received request is presented once to the upper unit of its kind, with a
one-cycle pulse on ``o_tind_valid`` or ``o_rind_valid`` and the payload held
on ``o_tind_payload`` or ``o_rind_payload`` until the answer. ``o_tind_hello``
marks a training request whose code (payload bits 3:0) is ``SB_TCODE_HELLO``.
The upper unit must answer with a one-cycle pulse on ``i_tind_rsp_valid`` or
``i_rind_rsp_valid`` and the response payload, in the cycle of the indication
or within the next 31 cycles. An indication that is not answered in that time
is abandoned, and the requester's resend presents it again. An answer outside
that window is an error.

The response is sent with the request's tag. Each kind keeps one cached
request and its response. The cache rules are given below.

=======================================  =====================================
Received request                         Action
=======================================  =====================================
Equal in all 64 bits to the cached       Answered from the cache, not
request of its kind                      presented again
Training hello (code 0)                  Clears the caches of both kinds, is
                                         presented and answered, and is never
                                         cached
Any other request                        Presented, answered, and cached in
                                         place of the earlier request
Request of a kind whose previous         Dropped, the requester resends it.
request is still being answered or       A dropped hello still clears both
waiting to be sent                       caches.
=======================================  =====================================

Because the cache compares the whole message, a resent register read is
answered with the data of its first execution, and a clear-on-read register
is cleared once. A partner that was reset always starts with a hello, so a
restarted tag never meets a stale cache entry.

Transmit Priority
-----------------

When the transmitter is free it starts the first waiting frame in the order
below. A frame that has started is never interrupted.

1. Training response
2. Register response
3. Training request, first sending or resend
4. Register request, first sending or resend

Events
------

The sideband reports the one-cycle events below, which the registers count.

====================  ========================================================
Event                 Meaning
====================  ========================================================
``o_evt_crc_err``     A received frame was dropped for its CRC or its length
``o_evt_retry``       A request frame was sent again
``o_evt_give_up``     A request was given up after its resends. When both
                      kinds give up in one cycle, it pulses in two cycles.
====================  ========================================================

Training State Machine
======================

The training state machine brings the link from reset to the active state,
retrains it, and decides link-down events. Both dies run the same machine and
neither is a leader. Every step ends with an exchange over the sideband: when
its own work for the step is done, a side sends a training request carrying
the step's code and its report, and the partner's machine answers every
training request at once. A side leaves a step when its own report has been
answered and it has received the partner's report for the same step. Until
then it keeps sending the lane pattern of its state, so the partner never
loses the pattern it is training on.

The signals named in this section are ports of the training state machine
(``hsd_ltsm``). Its ``o_link_up`` (link state held) differs from the top-level
port of the same name, which follows ``o_link_active``.

States
------

The states, their lane patterns and the conditions to leave them are listed
below. The pattern is on ``o_tx_pattern`` and the state on ``o_state`` in the
same cycle.

==============  ============  =================================================
State           Pattern       Leaves when
==============  ============  =================================================
0 Reset         Off           ``i_train_enable`` has been high for 256 cycles
1 Sideband      Off           The hello handshake is complete
handshake
2 Clock check   Off           Lanes found stable for 256 cycles and the CLOCK
                              step is complete
3 DLL training  PRBS          The PRBS step, the sweep and the SWEEP step are
                              complete
4 Alignment     Training      Alignment is done and the ALIGN step is complete
                block
5 Lane repair   Training      The REPAIR step is complete and both maps are
                block         loaded
6 Parameter     Training      The PARAM step is complete and its checks pass
exchange        block
7 Active        Flit          A retrain trigger or a link-down event
8 Retrain       Flit (null    The RETRAIN step is complete, then clock check
                flits only)
==============  ============  =================================================

Training Messages
-----------------

Every training request has its code in payload bits 3:0 and its report above
it. The codes and report layouts are listed below. Payload bits not listed are
zero.

=====  ========  =============================================================
Code   Step      Report
=====  ========  =============================================================
0      HELLO     Bit 4 fresh, bits 12:5 session, bit 13 echo valid,
                 bits 21:14 echo (the partner's session last heard)
1      CLOCK     Bits 21:4 lanes found (clock good and receive valid)
2      PRBS      None. PRBS is running on every lane.
3      SWEEP     Bits 21:4 lanes that passed the eye sweep
4      ALIGN     None. Alignment and deskew are done.
5      REPAIR    Bits 21:4 receive good set: lanes found, passed and
                 deskewed. Bit 22 FEC request of the receiver
                 (``i_fec_request``).
6      PARAM     Bits 52:4 credit pool of class *c* in bits 4 + 7\ *c* + 6 to
                 4 + 7\ *c*, in units of ``POOL_UNIT`` = 16 slots; bit 53
                 transmit half width; bit 54 receive half width; bit 55
                 selective replay enabled (``i_sel_enable``)
7      RETRAIN   None. The sender is retraining.
=====  ========  =============================================================

The bonded build adds the lanes of its second module to the CLOCK, SWEEP and
REPAIR reports and its modules in use to the PARAM report, as given in
`Bonded Sideband Reports`_.

A training response has the request's code in bits 3:0 and the responder's
state in bits 7:4. A response to a PARAM request also carries the
responder's ``i_pm_enable`` in bit 8 and its ``i_pm_exit_blocks`` in bits
12:9, with a value below 4 sent as 4, both as sampled when the response is
built. The other response bits are zero. The responder answers one cycle
after the indication. A response whose code differs from the outstanding
request's code does not complete the step.

A report that arrives before its step is kept and used when the step starts,
because the partner can be one step ahead. Reports heard before a new hello
from the partner are discarded.

Hello Handshake
---------------

Each entry to the sideband handshake state starts a new session: the 8-bit
session number is incremented. The hello carries the session, the fresh flag
(set while this side holds no link state) and an echo of the last partner
session heard. The handshake is complete when this side's hello with an echo
of the partner's current session has been answered and the partner's last
hello echoes this side's current session. A hello answered with an outdated
echo is sent again with the new one. Each side thus sends one or two hellos.

A hello from the partner is handled as follows in any state.

========================================  ===================================
Hello received                            Action
========================================  ===================================
Fresh, and this side holds link state     Link-down event
Equal to the last hello heard, in a       Answered, otherwise ignored: it is
state after the handshake                 a resend of a hello already heard
New, in a state after the handshake       Training restarts at the sideband
                                          handshake with a new session,
                                          keeping link state
In reset or the handshake state           Recorded for the handshake
========================================  ===================================

Training Steps
--------------

In clock check the set of lanes with ``i_phy_clk_good`` and ``i_phy_rx_valid``
both high must not change for 256 cycles and must not be empty. That set is
the CLOCK report and becomes ``o_dll_lane_enable``.

DLL training starts by sending PRBS on every lane and the PRBS report. The
sweep starts with a one-cycle pulse on ``o_dll_sweep_start`` only when the PRBS
step is complete, so the partner is known to send PRBS before any code is
tested. The sweep ends when ``i_dll_sweep_done`` is high after having been low
since the start. Then ``i_dll_lane_pass`` (limited to the clock set) is the
SWEEP report.

Alignment starts with a one-cycle pulse on ``o_align_search``, with
``o_align_lane_enable`` set to the lanes found and passed. It ends when
``i_align_done`` is high after having been low since the start. The receive
good set is the lanes found, passed and reported in ``i_align_lane_ok``. The
aligner ends alignment when every enabled lane has measured its arrival, or
256 cycles after the first lane did, and reports only the lanes that it
deskews (Alignment and Deskew). A lane that arrives more than 8 words from
the largest group of lanes, never locks or never measures its arrival is
therefore left out of the good set and is repaired by the lane map like a
dead lane. With error-free training blocks from the search on, alignment
ends within 400 cycles of ``o_align_search``.

Lane repair sends the receive good set and ``i_fec_request`` (the FEC request
of the own receiver, from ``FEC_CTRL.REQUEST``) as the REPAIR report. The
request is sampled when the report is built, on entry to lane repair, and a
later change takes effect at the next retrain or link-up. The partner's
receive good set and request are this side's transmit good set and request.
When the step is complete, ``o_map_load`` pulses for one cycle with
``o_map_rx_good`` and ``o_map_rx_fec_request`` (own set and request, as
reported) and with ``o_map_tx_good`` and ``o_map_tx_fec_request`` (the
partner's). The lane map must drive ``i_map_tx_ok``, ``i_map_rx_ok``,
``i_map_tx_half`` and ``i_map_rx_half`` from the cycle after the pulse until
the next pulse. They are sampled in the second cycle after the pulse. Without
a map in either direction the training fails. Flits are the same with and
without FEC, so a retrain may change the FEC mode of either direction with
flits outstanding, and it keeps the link state as any retrain does.

Parameter exchange sends this side's pool sizes, both widths and
``i_sel_enable`` as sampled when the report is built. The step passes when the
partner's transmit width equals this side's receive width and the reverse,
where the width of the bonded build includes its modules in use. On a retrain
the partner's pools must also equal the pools loaded at the first link-up. A
failed check fails the training.

``o_sel_mode`` is set on each entry to the active state from parameter
exchange, to the AND of the two enable bits of that exchange. A mismatch
therefore gives go-back-N on both sides and is not a failure. The mode holds
until the next entry to the active state, so the parameter confirmation of
every retrain sets it again from both sides' current enables, and a change of
``CTRL.SEL_ENABLE`` takes effect at the next retrain or link-up.
``o_sel_mode`` is 0 after reset and from the cycle in which ``o_link_up``
falls at a link-down.

``o_pm_partner_support`` and ``o_pm_partner_blocks`` hold bits 8 and 12:9 of
the partner's response to this side's PARAM request. They are loaded in the
cycle after that response arrives, at every parameter exchange and whether
or not its checks pass. A late answer to the request of an exchange that
the machine has already left is ignored. Like ``o_sel_mode``, they are 0 after reset and from the cycle in which
``o_link_up`` falls at a link-down.

On each entry to the active state ``o_evt_link_up`` pulses. On the first
entry after reset or a link-down, ``o_pool_load`` pulses with
``o_partner_pool`` holding the partner's pools in slots, and ``o_link_up``
rises. On an entry after a retrain ``o_rp_replay_all`` pulses instead. The
outputs in each state are listed below.

===================  ==========  ============  ============  =================
Output               Active      Retrain and   Reset and     After a link-down
                                 training      handshake
                                 with link
                                 state
===================  ==========  ============  ============  =================
``o_link_active``    1           0             0             0
``o_link_up``        1           1             held          0
``o_dll_track_en``   1           0             0             0
===================  ==========  ============  ============  =================

Low-power idle is allowed only while ``o_link_active`` is high, so a retrain,
a link-down or a reset returns both idle state machines to their active
state.

Retrain
-------

In the active state any of the following starts a retrain: ``i_rx_crc_burst``,
``i_rx_lost_lock``, ``i_dll_retrain_req``, ``i_rp_timeout_burst``,
``i_sw_retrain``, ``i_pm_retrain`` (a failed exit from low-power idle), the
partner's RETRAIN report, or ``i_rx_framed`` still low 65,536 cycles after
the entry to the active state. A pulse of ``i_pm_retrain`` outside the
active state is ignored. The machine then enters the retrain state with
``o_link_active`` low and ``o_link_up`` high, pulses ``o_evt_retrain``, and
sends a RETRAIN report. Its lanes keep carrying flits, all of them null
flits, until the RETRAIN step is complete, because the
partner checks every flit until it has heard the report. When the RETRAIN step is
complete it runs clock check, DLL training, alignment, lane repair and a
parameter confirmation, and returns to the active state.

A lane that slips by a bit or a word in the active state corrupts every flit
that it carries from then on, so the CRC burst detector starts the retrain
within a few flits. Lost lock needs four missed markers in a row, about 3,000
cycles at full width (`Lanes and Beats`_ gives the bonded figures), and is the
backstop for a slip that the CRC burst detector does not see (for example with
``CRC_BURST.COUNT`` set to zero). The trigger of the last retrain is shown in
``LINK_STATUS.RETRAIN_CAUSE``, in the order of precedence of the Registers
chapter. A ``i_dll_retrain_req`` with ``i_dll_retrain_move`` high is an
eye-copy move that could not be made, and is recorded as MOVE_FAIL in place of
EYE_EDGE.

Timeouts and Link-Down
----------------------

Every training state has a timeout, counted from the entry to the state. The
timeouts are listed below. They exceed the time that the sideband needs to
give up on one request with the default settings (about 37,000 cycles), so a
slow sideband is reported by the sideband first.

================================  ========
State                             Cycles
================================  ========
Sideband handshake                65,536
DLL training                      98,304
Every other training state        65,536
================================  ========

A training failure is a timeout, a failed map or parameter check, or
``i_treq_fail`` outside the reset state. It pulses ``o_evt_train_fail`` and
returns to the reset state. While this side holds link state, a failure also
counts toward ``i_retrain_limit``, and the count returns to zero on each entry
to the active state.

The link-down events are listed below. Each drops ``o_link_up``, pulses
``o_evt_link_down`` in the same cycle and returns to the reset state, from
which training restarts with a fresh hello that in turn takes the link down
on the partner. ``o_link_clear`` pulses for one cycle in the same cycle as
well, unless ``i_rx_release_busy`` is high. The receive side then still
holds accepted flits, and the pulse is held back until they have drained.
Counting from the cycle before ``o_link_up`` falls, the pulse comes in the
cycle after the first cycle in which ``i_rx_release_busy`` is low. The
receive side must bring it low within 130 cycles (the release of 32 flits at
one chunk per cycle and its two stages), so the pulse comes at most 130
cycles after ``o_link_up`` falls, and an assertion checks this bound.
The machine goes on meanwhile, and the hold-off of the reset state outlasts
the wait.

==================================================  ==========================
Event                                               Condition
==================================================  ==========================
Fresh hello from the partner                        This side holds link state
``i_treq_fail`` or ``i_rreq_fail``                  This side holds link state
``i_retrain_limit`` failures in a row               This side holds link state
==================================================  ==========================

Training Time
-------------

From the end of reset the handshake, the clock check and each step cost about
one sideband exchange of 900 cycles. The DLL step takes the sweep of 17,536
cycles and two calibration walks of 41 cycles per code over the widest data
eye and 8 codes on each side, about 22,800 cycles with eyes up to 48 codes
wide. With the 2,048-cycle sideband start delay and the 256-cycle hold-off,
training reaches the active state in about 32,000 cycles, within the limit of
60,000.
Every lost sideband frame adds up to one sideband timeout (4,096 cycles).

Structure
---------

``hsd_ltsm`` contains three modules, which share the training codes and
report layouts of ``hsd_ltsm_pkg``. Their functions are listed below.

=====================  =======================================================
Module                 Function
=====================  =======================================================
``hsd_ltsm_ctrl``      States, phases and timers, link state, retrain and
                       link-down decisions, and the one-cycle outputs
``hsd_ltsm_report``    Own report of the current step and its exchange over
                       the sideband, partner reports, the hello handshake and
                       the answers to the partner's requests
``hsd_ltsm_lanes``     Clock check, the clock, pass and receive good sets, the
                       FEC request of the REPAIR report and the widths loaded
                       from the lane map
=====================  =======================================================

The state machine decides every transition and tells the report module when
to send its report, start the next step or restart with a hello, and tells
the lane set module when to load each set. Every output of ``hsd_ltsm`` is
formed from registers alone, with no path from an input.
