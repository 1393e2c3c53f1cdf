.. ============================================================================
.. axi.rst : AXI subordinate, manager and packets
.. ============================================================================

AXI
===

The subordinate port takes requests from a local fabric master and forwards
them over the link, and the manager port issues the partner's requests to a
local fabric subordinate. Both ports use one slot stream on the link with its
own egress slot queue. Requests are credited: AW packets and W segments use
credit class 0 (AXI write) and AR packets use class 1 (AXI read). Responses
(B packets and R segments) travel uncredited, because the subordinate that
sent the request reserved room for the response before accepting it. Every
burst type, size and length up to 4 KB is forwarded with all of its address
channel fields unchanged.

Subordinate Port
----------------

The subordinate accepts up to 64 writes and 64 reads, and one more read held
in the AR input register. A write counts from its AW handshake to its B
handshake, and a read from the cycle in which it moves on from the AR input
register until its RLAST beat and the RLAST beats of all older reads have been
loaded into the R output register.
Reads therefore leave the count in acceptance order, and a completed read
still counts while an older read is outstanding. In the active state a
request is accepted only when the conditions below hold.

=========  ==================================================================
Channel    Ready in the active state when
=========  ==================================================================
AW         Fewer than 64 writes are outstanding, the AW staging queue (4
           entries) has room, no write failed by a link-down is still
           taking data, and every SLVERR response of the last link-down
           has been queued.
W          The AW of the burst has been accepted, and the W segment buffer
           (32 beats) has room.
AR         The AR input register is empty, or its request moves on in
           this cycle. A request moves on when fewer than 64 reads are
           outstanding, the AR staging queue (4 entries) has room, the
           read-data buffer has ARLEN+1 unreserved beats, and every read
           failed by a link-down has been answered.
=========  ==================================================================

The subordinate keeps its response counters per ID, so ``AXI_ID_W`` is
limited to 8 bits. The packet formats carry IDs of up to 16 bits.

The AR input register holds one accepted request until it moves on, so
ARREADY depends on internal state only. The request keeps the link state of
its handshake (forwarded, or answered with SLVERR), and a link-down turns a
held request into one answered with SLVERR. The read-data buffer holds 256
beats, so any legal burst fits, including 256 narrow beats. A read reserves
ARLEN+1 beats when it moves on, and a beat is released when it is loaded
into the R output register. WREADY stays low
for data that arrives before the AW of its burst. This is allowed by AXI4,
and the master must raise AWVALID without waiting for WREADY.

Write responses are delivered in the order in which they arrive from the
link, which keeps the order per ID. Read beats are delivered in the order in
which they arrive, so beats of different IDs can interleave, while the beats
of one ID come in request order and every burst ends with RLAST after exactly
ARLEN+1 beats. The B and R outputs are registers.

Manager Port
------------

The manager keeps three receive queues: AW (64 requests), AR (64 requests)
and W (128 beats). Each channel is issued in its own arrival order, so write
data that arrives before its AW, or a fabric that takes one write at a time
and waits for WVALID before AWREADY, never blocks another channel. The rules
below apply.

* An AW is loaded into the AW output register when the register is free or
  accepted, and when fewer than 16 bursts have had AWVALID asserted without
  their WLAST beat having been loaded into the W output queue (two beats, the
  head on the port), so up to 17 bursts can show AWVALID before their WLAST
  beat is presented.
* WVALID of a burst is first asserted one cycle after the AWVALID of that
  burst, at the earliest. It does not wait for AWREADY.
* WLAST is set on beat AWLEN+1 of the burst.
* BREADY is high while the B staging queue (4 entries) has room. R beats
  enter a one-beat input register, and RREADY is high while that register
  is empty or its beat moves on into the R segment buffer (32 beats). Both
  readies take the link state from a register, so they follow
  ``i_link_active`` one cycle late, and neither depends on an input in the
  same cycle.

AXI Packets
-----------

Every packet starts with a header slot. Bits 3:0 hold the packet type and bits
10:4 the number of data slots that follow the header. The packet types are
listed below.

=====  ======  ============  =================================================
Type   Name    Data slots    Use
=====  ======  ============  =================================================
0      NOP     0             Padding between packets, all bits zero
1      AW      0             Write request
2      AR      0             Read request
3      W       S + 4 x n     Write data segment of n beats with S strobe slots
4      B       0             Write response
5      R       4 x n         Read data segment of n beats
=====  ======  ============  =================================================

A receiver skips a header of any other type together with its data slots.
Every header bit not listed in the tables below is zero.

The AW and AR headers carry the request fields as follows. An ID narrower
than 16 bits or an address narrower than 64 bits is zero-extended, and USER
is zero when ``AXI_USER_W`` is 0.

=========  ==========  ========================================================
Bits       Field       Value
=========  ==========  ========================================================
26:11      ID          AWID or ARID
90:27      ADDR        AWADDR or ARADDR
98:91      LEN         AWLEN or ARLEN
101:99     SIZE        AWSIZE or ARSIZE
103:102    BURST       AWBURST or ARBURST
104        LOCK        AWLOCK or ARLOCK
108:105    CACHE       AWCACHE or ARCACHE
111:109    PROT        AWPROT or ARPROT
115:112    QOS         AWQOS or ARQOS
119:116    REGION      AWREGION or ARREGION
127:120    USER        AWUSER or ARUSER
=========  ==========  ========================================================

The W segment header describes n beats of one burst.

=========  ==========  ========================================================
Bits       Field       Value
=========  ==========  ========================================================
14:11      BEATS       n - 1
15         LAST        1 when the last beat carries WLAST
19:16      STRB_SLOTS  S, the number of strobe slots (0 to 8)
35:20      PARTIAL     Bit i is 1 when WSTRB of beat i is not all ones
=========  ==========  ========================================================

The strobe slots follow the header and hold the WSTRB values of the partial
beats in beat order, two per slot: the first in bits 63:0 and the second in
bits 127:64. S is the number of partial beats divided by two and rounded up,
and the unused half of the last strobe slot is zero. A beat whose PARTIAL bit
is 0 has WSTRB all ones and costs no strobe slot. The beats follow the strobe
slots. Slot k of a beat (k = 0 to 3) holds data bits 128k+127 to 128k.

The B header carries one write response.

=========  ==========  ========================================================
Bits       Field       Value
=========  ==========  ========================================================
26:11      ID          BID, zero-extended
28:27      RESP        BRESP
=========  ==========  ========================================================

The R segment header describes n beats of one ID, and its beats follow in the
same slot order as W beats.

=========  ==========  ========================================================
Bits       Field       Value
=========  ==========  ========================================================
14:11      BEATS       n - 1
15         LAST        1 when the last beat carries RLAST
31:16      ID          RID, zero-extended
63:32      RESP        Bits 2i+1 to 2i hold RRESP of beat i
=========  ==========  ========================================================

AXI Segments
------------

Write data travels in W segments of 1 to 16 beats. A segment is closed when
it holds 16 beats, when it takes the beat with WLAST, or in the cycle after a
cycle in which no beat was taken while the segment was open. It then
requests its credits and enters the egress queue once they are granted. A W
segment is never sent ahead of the AW packet of its burst.

Read data returns in R segments built the same way from the beats of the R
input register, with one more rule: a segment holds beats of one ID only. A
beat with another RID waits one cycle in the input register while the open
segment is closed.

Credits
-------

A packet needs credits of its class for all of its slots, and it leaves its
staging queue when its credits are requested. Each class has one request
outstanding at a time, held until ``i_cred_gnt`` pulses, and the next request
of the class may be raised in the cycle after the grant. Up to 4 granted
packets per class wait for the packet writer. The receiving die returns the
credits as listed below through ``o_cred_ret``, two cycles after the event.

=====  ===============  ===================  ==================================
Class  Packet           Credits              Returned when
=====  ===============  ===================  ==================================
0      AW               1                    The AW leaves the manager AW queue
0      W segment        1 + S + 4 x n        Header and strobe slots when
                                             parsed, 4 per beat when the beat
                                             leaves the manager W queue
1      AR               1                    The AR leaves the manager AR queue
=====  ===============  ===================  ==================================

A W segment needs up to 73 credits, so the class 0 pool of the partner must
be at least 73 slots. The receive queues hold the default pools. The AW queue
and the W queue together take the 512 slots of class 0, because a partner
never has more than 64 writes outstanding, and the AR queue takes the 64
slots of class 1.

Egress Order
------------

The packet writer takes AW and W packets in grant order, AR packets in grant
order, R segments in the order they were closed and B packets in the order
the fabric gave them. The single-slot packets that are ready (one B, one AR
and one AW) are written together in one cycle, and turns then alternate
between them and a segment, and between W and R segments. A segment header is
written with its first strobe slot, or with its first beat when it has no
strobe slots, and one beat per cycle follows. Slots are passed to the egress
queue four at a time whenever four are at hand, and a shorter group is passed
only in a cycle in which no slot was generated.

AXI Reset
---------

The subordinate write channels, the subordinate read channels and the
manager each hold a port-enable register. The unit reset clears it, and it
is set at the first edge at which the unit runs. AWREADY, WREADY and ARREADY
of the subordinate and BREADY and RREADY of the manager are qualified by it,
so no AXI output is a function of ``i_rst_n``. BVALID and RVALID of the
subordinate and AWVALID, WVALID and ARVALID of the manager are registers
cleared by the unit reset.

The edges below are rising edges of ``i_clk``. Edge F is the first at which
``i_rst_n`` is sampled low and edge R the first at which it is sampled high
again. The unit is in reset at edges F+2 to R+1 and runs from edge R+2.

* Every AXI ready and valid output is low after edge F+2 and stays low until
  edge R+2.
* A transfer that completes at edge F+2 or earlier is lost, as is every
  transaction in flight at the reset.
* A request presented after edge R, R+1 or R+2 waits with its VALID held and
  completes at edge R+3 or later. It is then handled as in any other cycle
  with the link down, so it is answered with SLVERR.

AXI Link States
---------------

While ``i_link_up`` is low (reset released, before the first active state,
and after a link-down), the subordinate accepts every new request at once and
answers it with SLVERR. A write takes all its beats, which are dropped, and
gets BRESP SLVERR after WLAST. A read gets ARLEN+1 beats with RRESP SLVERR,
RDATA zero and RLAST on the last. Up to 64 writes and 64 reads can be
outstanding in this state as well. Nothing is sent on the link.

During retrain (``i_link_up`` high, ``i_link_active`` low) AWREADY, WREADY and
ARREADY are low, and BREADY and RREADY of the manager are low from the cycle
after ``i_link_active`` falls. Responses already buffered are still
delivered on the subordinate port. The manager loads no new AW or AR, and it
completes W bursts whose AWVALID was already asserted with data already
received.

In the cycle in which ``i_link_clear`` is high every ready output of the
subordinate is low. BREADY and RREADY of the manager can be high in that
cycle, and a response taken then is discarded and counted as in the drain
below. A link-down then takes the following steps.

* Every egress packet, queued request, buffered W beat and buffered R beat is
  dropped, and the manager receive queues are emptied. Credit requests and
  pending credit returns are dropped.
* Every subordinate write that has taken all its data and has no response yet
  gets BRESP SLVERR, one per two cycles. A write still taking data gets
  SLVERR after WLAST, and its remaining beats are taken and dropped. A
  response that had already arrived from the link is delivered as it was
  received. No new AW is accepted until every one of these SLVERRs has been
  queued.
* The R output register keeps its beat. Every subordinate read that has not
  had its RLAST delivered then gets its remaining beats with RRESP SLVERR,
  RDATA zero and RLAST on the last, oldest read first. Beats of one read are
  never interleaved with beats of another in this phase.
* The manager keeps its AW and AR output registers and the W beat on the
  port, and a beat queued behind it is sent with WSTRB and WDATA zero. Every
  burst whose AWVALID was asserted is finished with beats of WSTRB and WDATA
  zero up to WLAST, and every issued read is drained with RREADY high. All
  these responses are discarded. No new request is issued until every write
  and read issued before the link-down has completed.

Responses of one ID carry only the ID and the response code, so the order of
the SLVERR responses among themselves is not visible. A write or read that
was executed by the partner before the link-down can still get SLVERR, so
SLVERR after a link-down means that the outcome is unknown. No request
answered with SLVERR is executed after the link-down.

``o_evt_discard`` pulses once per transaction cut by a link-down: each
subordinate write that was forwarded and had no response, each subordinate
read that was forwarded and is finished with SLVERR beats, and each
manager response (B, or R burst at RLAST) that is discarded. Requests answered
with SLVERR while the link was down are not counted. The pulses are spread
out one per cycle.

AXI Ordering
------------

The cases in which requests meet on one resource are listed below.

=====================================  ======================================
Case                                   Outcome
=====================================  ======================================
AW and its W data on the link          The AW packet is always sent first.
Two requests of one ID, one channel    Executed and answered in request
                                       order.
Requests of different IDs              Issued in request order on each
                                       manager channel, answered in the order
                                       that the partner's fabric answers.
A read and a write                     No order between them, as in AXI4.
W data ahead of its AW at the          Held off by WREADY until the AW is
subordinate                            accepted.
W data ahead of its AW at the          Kept in the W queue. WVALID waits for
manager                                the AWVALID of its burst.
Failed and new reads of one ID after   Every failed read is answered before
the link returns                       a new read is forwarded.
=====================================  ======================================
