.. ============================================================================
.. interface.rst : Hallstatt-D2D interface specification
.. ============================================================================

============================================
Hallstatt-D2D Die-to-Die Link Adapter
============================================

.. sectnum::
   :depth: 3

Design
======

Hallstatt-D2D connects the on-die fabric of a chiplet to one module of
clock-forwarded, source-synchronous lanes: 16 data lanes and 2 spare lanes at
12.8 GT/s. The PHY deserializes each lane 32:1 into the adapter clock of
400 MHz, so the raw bandwidth is 512 bits per cycle per direction. Two
identical instances, one on each die, form a link.

The adapter carries three protocols: AXI4 (one subordinate port and one
manager port, 512-bit data), a 64-byte message interface with four classes,
and a 512-bit AXI4-Stream channel. Traffic travels in 256-byte flits, each with
240 bytes of slot space and two CRC-32 fields, which gives 192 Gb/s of payload
per direction. A corrupted flit is resent alone (selective replay, the
default) or with every flit after it (go-back-N replay), as described in the
reliability chapter. A serial sideband per direction carries
training handshakes and remote register access. An APB4 port reaches the
registers of both dies.

The receiver trains each lane without clock and data recovery. It sweeps the
DLL code of the data sampler against a known pattern, centres it in the eye,
and tracks drift with a second, monitor sampler while traffic runs. When an eye
drifts to the end of the DLL range, the lane moves to the eye copy one UI away
while traffic runs. Word
framing comes from a training comma, and lane-to-lane skew of up to 8 words is
removed by per-lane elastic buffers. Up to two failed lanes are repaired by
remapping, and with more failures the link runs at half width.

A bonded build (parameter ``NUM_MODULES`` = 2) drives two such modules, 36
lanes in all, as one link of 32 data lanes with 384 Gb/s of payload per
direction. It keeps one sideband and one set of protocol and APB ports, and
its link layer moves one flit half per cycle. Its differences from one
module are given in the chapter `Bonded Link`_. Every figure of this
specification is that of the single-module build unless it names the bonded
build.

Clock and Reset
===============

Every port, the sideband logic and the PHY interface are synchronous to
``i_clk`` (400 MHz). The two sideband inputs from the partner die are the only
asynchronous inputs and pass through two-flop synchronizers.

``i_rst_n`` is a synchronous, active-low reset of the whole instance. It must
be held low for at least 16 cycles. It is registered once at the top level,
and each unit receives its own registered copy of that register. No output
port depends on ``i_rst_n`` through logic alone, and no output port depends
on any input port within the same cycle. Each unit with a port towards the
fabric or APB holds a port-enable register, which its reset clears, and which
qualifies every ready output, ``o_apb_pready`` and ``o_msg_tx_credit``. Every
valid output is a register that the reset clears.

Reset timing is counted in rising edges of ``i_clk``. Edge F is the first
edge at which ``i_rst_n`` is sampled low, and edge R the first edge at which it
is sampled high again. The events of a reset are listed below.

===========  ================================================================
Edge         Event
===========  ================================================================
F            ``i_rst_n`` is sampled low. The ports still work as before.
F+2          The units are in reset from this edge. After it every ready,
             valid and credit output and ``o_apb_pready`` is low.
R            ``i_rst_n`` is sampled high. The units stay in reset.
R+1          Last edge at which the units are in reset.
R+2          The units run and set their port enables. Credit pulses on
             ``i_msg_rx_credit`` are counted from this edge.
R+3          Earliest edge at which a transfer can complete on any port.
===========  ================================================================

A transfer that completes at edge F+2 or earlier is lost with the rest of the
state of the die, and so is everything in flight at a reset. The fabric is
reset by the same ``i_rst_n`` and need not keep the AXI, stream, message or
APB rules from edge F on, because whatever it presents at edges F and F+1 is
lost in the same way and is not flagged by the adapter. A transfer that
is presented in the cycles after edges R, R+1 and R+2 waits, with its VALID
held or, on APB, in its access phase. It completes at edge R+3 or later and
is then executed normally. The reset of one die while its partner runs is a
link-down event for the partner, handled as described in
`Port Behaviour by Link State`_.

The first edge at which each port can take a transfer after reset is listed
below, with what happens to a transfer that is presented earlier. The link
comes up only after training, so every port that needs the link waits for the
active state as well.

======================  ========================  ==========================
Port                    First transfer            Transfer presented earlier
======================  ========================  ==========================
AXI subordinate AW, W   R+3 (AWREADY, WREADY and  Waits with its VALID held.
and AR                  ARREADY high after R+2)   In the down state it is
                                                  then answered with SLVERR.
AXI manager B and R     R+3 (BREADY and RREADY    Waits with its VALID held.
                        high after R+2)
AXI subordinate B and   After the first response  Nothing is presented
R, manager AW, W and    or request, at R+3 or     before, because every
AR                      later                     VALID is low.
Message ingress         First credit pulse in     A message sampled before
                        the first active cycle,   its first credit is
                        at R+3 or later           dropped, and counted as
                                                  given in `Message
                                                  Ingress`_.
Message egress          After the first received  Nothing is delivered. A
                        message and fabric        credit pulse sampled
                        credit, at R+3 or later   before R+2 is lost.
Stream ingress          First active cycle, at    Waits with TVALID held.
                        R+3 or later
Stream egress           After the first received  Nothing is delivered.
                        beat, at R+3 or later
APB                     R+5 for a local access    Waits in its access phase
                        whose setup phase is      and is executed after the
                        sampled at R+2 or         reset.
                        earlier. One sampled at
                        edge k after R+2
                        completes at k+3.
======================  ========================  ==========================

Parameters
==========

The parameters of ``hsd_top`` are listed below. All other sizes are fixed.

===============  =======  ===================================================
Parameter        Default  Meaning
===============  =======  ===================================================
``AXI_ID_W``     8        AXI ID width of both AXI ports (1 to 8)
``AXI_ADDR_W``   64       AXI address width of both AXI ports (12 to 64)
``AXI_USER_W``   0        AW and AR user width (0 to 8); with 0 the user ports
                          are one bit wide, ignored on input and driven low
``NUM_MODULES``  1        PHY modules of the link: 1, or 2 for the bonded
                          build (`Bonded Link`_)
===============  =======  ===================================================

Ports
=====

Port names start with ``i_`` for inputs and ``o_`` for outputs. The PHY ports
are packed arrays with one element per physical lane, lane 0 in the least
significant position.

Clock, Reset and Status
-----------------------

The following table lists the global ports.

================  =====  ======  ============================================
Port              Dir    Width   Description
================  =====  ======  ============================================
``i_clk``         in     1       Adapter clock, 400 MHz
``i_rst_n``       in     1       Synchronous reset, active low
``o_link_up``     out    1       The link is in the active state and carries
                                 traffic
``o_irq``         out    1       Interrupt, level, high while any enabled
                                 interrupt status bit is set
``i_test_mode``   in     1       Scan test mode, static. While high every
                                 clock gate of the adapter passes the clock,
                                 so the gated registers shift with the scan
                                 chains. It must be low in functional
                                 operation.
================  =====  ======  ============================================

PHY Interface
-------------

The PHY interface has one set of signals per physical lane (18 lanes, or 36
in the bonded build as given in `Build Parameter and Ports`_). The exact
timing and sampling behaviour of the PHY is given in `PHY Contract`_.

===================  =====  ========  =======================================
Port                 Dir    Width     Description
===================  =====  ========  =======================================
``o_phy_tx_word``    out    18 x 32   Word to serialize, bit 0 first
``i_phy_rx_word``    in     18 x 32   Word of the data sampler
``i_phy_rx_valid``   in     18        Receive word valid
``o_phy_data_code``  out    18 x 7    DLL code of the data sampler
``o_phy_mon_code``   out    18 x 7    DLL code of the monitor sampler
``i_phy_mon_word``   in     18 x 32   Word of the monitor sampler, same cycle
                                      as the data word
``i_phy_clk_good``   in     18        Forwarded clock of the lane is present
``o_phy_tx_elec_``   out    18        Lane driver off (electrical idle)
``idle``
``o_phy_rx_low_``    out    18        Samplers and deserializer off
``power``
``i_phy_rx_elec_``   in     18        Lane not driven, as detected by the
``idle``                              receiver
===================  =====  ========  =======================================

Sideband
--------

The sideband has one data wire and one forwarded clock wire per direction.
The frame format and timing are given in `Sideband Protocol`_.

===============  =====  =====  ==============================================
Port             Dir    Width  Description
===============  =====  =====  ==============================================
``o_sb_clk``     out    1      Sideband clock to the partner, toggles only
                               during a frame
``o_sb_data``    out    1      Sideband data to the partner
``i_sb_clk``     in     1      Sideband clock from the partner, asynchronous
``i_sb_data``    in     1      Sideband data from the partner, asynchronous
===============  =====  =====  ==============================================

AXI4 Subordinate
----------------

The subordinate port takes requests from a local fabric master and forwards
them to the partner die. All signals follow the AXI4 protocol. Its behaviour is
given in `AXI`_.

=========================  =====  ==============  ===========================
Port                       Dir    Width           Channel
=========================  =====  ==============  ===========================
``i_s_axi_aw*``            in     see AXI4        AW: id, addr, len, size,
                                                  burst, lock, cache, prot,
                                                  qos, region, user, valid
``o_s_axi_awready``        out    1               AW
``i_s_axi_w*``             in     512, 64, 1, 1   W: data, strb, last, valid
``o_s_axi_wready``         out    1               W
``o_s_axi_b*``             out    ID, 2, 1        B: id, resp, valid
``i_s_axi_bready``         in     1               B
``i_s_axi_ar*``            in     see AXI4        AR: as AW
``o_s_axi_arready``        out    1               AR
``o_s_axi_r*``             out    ID, 512, 2, 1,  R: id, data, resp, last,
                                  1               valid
``i_s_axi_rready``         in     1               R
=========================  =====  ==============  ===========================

AXI4 Manager
------------

The manager port issues the partner's requests to a local fabric subordinate.
Its ports mirror the subordinate port with ``o_m_axi_`` for the AW, W and AR
channels and the B and R ready signals, and ``i_m_axi_`` for the B and R
channels and the AW, W and AR ready signals.

Message Interface
-----------------

The message interface carries 512-bit messages in four classes in each
direction. Both directions are credited per class. Its behaviour is given in
`Messages and Stream`_.

=====================  =====  =====  ========================================
Port                   Dir    Width  Description
=====================  =====  =====  ========================================
``i_msg_tx_valid``     in     1      A message is sent to the adapter; needs
                                     one credit of its class
``i_msg_tx_class``     in     2      Class of the message
``i_msg_tx_data``      in     512    Message
``o_msg_tx_credit``    out    4      One pulse returns one ingress credit of
                                     the class of that bit
``o_msg_rx_valid``     out    1      A message is delivered to the fabric
``o_msg_rx_class``     out    2      Class of the message
``o_msg_rx_data``      out    512    Message
``i_msg_rx_credit``    in     4      One pulse returns one egress credit of
                                     the class of that bit
=====================  =====  =====  ========================================

AXI4-Stream
-----------

The stream channel is a 512-bit AXI4-Stream in each direction with TKEEP and
TLAST.

=====================  =====  =====  ========================================
Port                   Dir    Width  Description
=====================  =====  =====  ========================================
``i_st_tx_tvalid``     in     1      Transmit beat valid
``o_st_tx_tready``     out    1      Transmit beat accepted
``i_st_tx_tdata``      in     512    Transmit data
``i_st_tx_tkeep``      in     64     Transmit byte enables
``i_st_tx_tlast``      in     1      Last beat of a frame
``o_st_rx_tvalid``     out    1      Receive beat valid
``i_st_rx_tready``     in     1      Receive beat accepted
``o_st_rx_tdata``      out    512    Receive data
``o_st_rx_tkeep``      out    64     Receive byte enables
``o_st_rx_tlast``      out    1      Last beat of a frame
=====================  =====  =====  ========================================

APB4
----

The APB4 port reaches the local registers in the lower half of its address
space and the partner's registers in the upper half. The register map is given
in `Registers`_.

=====================  =====  =====  ========================================
Port                   Dir    Width  Description
=====================  =====  =====  ========================================
``i_apb_psel``         in     1      Select
``i_apb_penable``      in     1      Enable
``i_apb_pwrite``       in     1      Write
``i_apb_paddr``        in     16     Byte address, 32-bit aligned
``i_apb_pwdata``       in     32     Write data
``i_apb_pstrb``        in     4      Write strobes
``i_apb_pprot``        in     3      Protection, ignored
``o_apb_prdata``       out    32     Read data
``o_apb_pready``       out    1      Ready
``o_apb_pslverr``      out    1      Error
=====================  =====  =====  ========================================

Port Behaviour by Link State
============================

The link layer state of a die is one of the following. The link training
state machine (`Training State Machine`_) drives the transitions.

=============  ==============================================================
State          Definition
=============  ==============================================================
Reset          From edge F+2 to edge R+1 of `Clock and Reset`_.
Down           From the end of reset until the first entry to the active
               training state, and from a link-down event until the next
               entry to the active state.
Active         The training state machine is in the active state
               (``o_link_up`` high).
Retrain        The link was active and is training again with its link layer
               state kept.
=============  ==============================================================

The behaviour of every port in each state is given below.

================  ===========  ========================  ====================
Port              Reset        Down                      Retrain
================  ===========  ========================  ====================
AXI subordinate   No ready,    Every new request is      AWREADY, WREADY and
                  no valid     accepted and answered     ARREADY low.
                               with SLVERR. A read gets  Responses already
                               ARLEN+1 beats with        buffered are still
                               SLVERR and RLAST on the   delivered.
                               last.
AXI manager       No valid,    Issues nothing new.       Issues nothing new
                  no ready     Completes what it had     from the link, but
                               issued (see below).       completes bursts
                                                         already started.
Message ingress   No credit    No credit is returned.    No credit is
                  returned,                              returned.
                  messages
                  ignored.
Message egress    No valid     A message already on the  Delivers messages
                               port stays until taken.   already received.
                               The receive queues are
                               empty.
Stream ingress    TREADY low   TREADY low.               TREADY low.
Stream egress     TVALID low   A beat already on the     Delivers beats
                               port stays until taken,   already received.
                               followed by the abort
                               beat below if its frame
                               was open.
APB               PREADY low   Local registers work.     Local registers
                               Remote accesses work      work. Remote
                               once the sideband         accesses work.
                               handshake is done.
================  ===========  ========================  ====================

In the active state every port works as described in its own section.

Link-Down
---------

A link-down event happens when the partner's hello says it is starting fresh
while this side holds link state, when the sideband exhausts its retries, or
when retrain fails a programmable number of times in a row (register
``CTRL.RETRAIN_LIMIT``, default 3). Then the link layer is cleared on this die
and, through the fresh hello that follows, on the partner. The following
happens on the die that sees the event.

* The replay buffer, sequence numbers, credit counters, receive queues and
  every egress slot queue are cleared, and what was discarded is counted per
  message class and for the stream, beside the data flits that were sent and
  not acknowledged (message chapter, Loss Accounting). The reorder buffer is
  cleared once its accepted flits have been delivered.
  Data that had not yet become a credited packet survives and is sent after
  the next link-up.
* Every outstanding transaction of the AXI subordinate is completed with
  SLVERR, in order per ID and with ARLEN+1 read beats. No trace of it
  remains, so a failed request is never executed later and no late response
  is delivered.
* The AXI manager completes what it has issued. A write whose data was cut
  off is finished with beats whose WSTRB is zero up to WLAST. An AW whose
  AWVALID was asserted stays asserted until it is accepted, because the
  manager asserts WVALID for a burst only after its AWVALID, and write data
  left in the fabric without its address would be joined to a later write.
  Issued reads are drained. All these responses are discarded.
* A stream frame that was partly delivered to the receiving fabric is ended
  with one abort beat: TLAST high and TKEEP all zero. The rest of a frame
  whose start was sent before the event is discarded by the sender up to its
  TLAST. A consumer must treat a frame ending in an abort beat as incomplete.
* Messages not yet delivered are discarded and counted. Ingress credits that
  the fabric holds stay valid.

Ordering
========

Where two requests can meet on one resource, the outcome is given below.

=====================================  ======================================
Case                                   Outcome
=====================================  ======================================
Local APB access and a remote          Serialized at the register file in
register request from the partner      the order in which they arrive. A
                                       local and a remote request in the same
                                       cycle are served local first.
Ack, NAK and new data in one flit      The flit carries the latest ack and
                                       the NAK bit together. The ack is
                                       applied before the NAK.
Credit grant and credit return in one  Both take effect in that cycle. A
cycle for one class                    grant is decided on the count before
                                       the return.
NAK during a replay                    The replay restarts from the NAK's
                                       point.
Selective NAK during a replay          The named flit is retransmitted
                                       ahead of the next replay flit.
Two packets ending and starting in     Allowed. Packets of one protocol
one chunk                              stream follow each other slot by slot
                                       with no padding between them.
Traffic of different protocols         Independent. The arbiter interleaves
                                       chunks in weighted round-robin order
                                       and no protocol waits behind
                                       another's packet. Ordering holds only
                                       within an AXI ID, a message class and
                                       the stream.
AXI reads and writes                   No ordering between reads and writes,
                                       or between different IDs, as in AXI4.
=====================================  ======================================

Because an arbiter turn is never skipped for a partly filled chunk, a
single-beat AXI request completes within 2,000 cycles while the message and
stream channels are saturated, provided that the partner's fabric answers it
within 100 cycles.

.. include:: interface/physical.rst

.. include:: interface/training.rst

.. include:: interface/flits.rst

.. include:: interface/fec.rst

.. include:: interface/reliability.rst

.. include:: interface/power.rst

.. include:: interface/bonding.rst

.. include:: interface/axi.rst

.. include:: interface/msg.rst

.. include:: interface/registers.rst
