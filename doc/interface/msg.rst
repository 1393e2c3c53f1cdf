.. ============================================================================
.. msg.rst : message interface and stream channel
.. ============================================================================

Messages and Stream
===================

The message interface and the stream channel each form their own slot stream
on the link, with its own egress slot queue and its own packets. Messages use
credit classes 2 to 5 (message classes 0 to 3) and the stream uses class 6.
The receiving die holds one queue per message class and one stream queue,
sized to the default pools, and returns link credits as content leaves them.

Message Ingress
---------------

The fabric sends a message by raising ``i_msg_tx_valid`` for one cycle with
its class and data, and it may do so only while it holds a credit of that
class. A credit can be used from the cycle of its pulse on. Each class has an
ingress queue of 8 messages. The fabric holds no credit after reset. While the
link is active, the adapter returns one credit per free ingress entry, as a
one-cycle pulse on ``o_msg_tx_credit[c]``, at most one per class per cycle.
All 8 credits of each class are therefore returned in the first 8 cycles of
the first active state. An entry is freed when its message is written into
the egress slot queue, and its credit pulse follows in the next cycle that the
link is active. Credits that the fabric holds stay valid in every link state,
and a message sent while the link is not active is queued.

A message sent without a credit of its class is a protocol error. The adapter
counts the credits that the fabric holds per class, drops such a message
without queueing it, and counts it in MSG_TX_DISCARDc of its class. The
queues and credits of the other messages are not disturbed. A message sampled while the
unit is in reset (edges F+2 to R+1 of `Clock and Reset`_) is ignored and not
counted.

Messages are packed per class into packets of 1 to 4 messages. A packet is
closed when 4 messages of its class are waiting, in a cycle in which
``i_msg_tx_valid`` is low, or when its oldest message has waited 15 cycles. It then requests 1 + 4 x n credits of its class
and enters the egress queue once they are granted. Each class has at most one
request outstanding, so a class that waits for credits never holds back
another class. Granted packets of different classes are written in
round-robin order, one header slot in one cycle and then one message per
cycle, so the message stream carries at most 4 messages in 5 cycles.

Message Packet
--------------

A message packet is one header slot followed by 4 data slots per message.
Slot k of a message holds message bits 128k+127 to 128k. The header fields
are listed below, and every bit not listed is zero.

=======  ============  =====================================================
Bits     Field         Value
=======  ============  =====================================================
3:0      TYPE          1
10:4     DATA_SLOTS    4 x n, for n messages (4 to 16)
12:11    CLASS         Message class of every message in the packet
=======  ============  =====================================================

Message Egress
--------------

The fabric gives the adapter egress credits by one-cycle pulses on
``i_msg_rx_credit[c]`` in every link state. Pulses are counted from edge R+2
of `Clock and Reset`_, and a pulse sampled earlier is lost. The
adapter counts up to 255 credits per class. It delivers a message by raising
``o_msg_rx_valid`` for one cycle with the class and data, only while it holds
a credit of that class, and the delivery uses that credit. At most one
message is delivered per cycle, in order within a class. Classes holding both
a message and a credit are served in round-robin order, so a class without
fabric credits never blocks another.

Each class has a receive queue of 32 messages. A packet header returns its
one link credit when it is parsed, and a delivered message returns its 4 link
credits in the cycle of its delivery.

Stream Ingress
--------------

``o_st_tx_tready`` is high only while the link is active and the 32-beat
ingress buffer has room. Beats are collected into segments of up to 16 beats.
A segment is closed by any of the following:

* its 16th beat;
* a beat with TLAST;
* a beat whose TKEEP is not all ones;
* a cycle in which TVALID is low.

Back-pressure alone does not close a segment. At most 8 closed segments wait
in the buffer. A closed segment requests 1 + 4 x B credits for its B beats,
one request at a time, and enters the egress queue once they are granted. It
is written as one header slot and then one beat per cycle, slot k of a beat
holding TDATA bits 128k+127 to 128k.

Stream Packet
-------------

A stream packet is one header slot followed by 4 data slots per beat. TKEEP
and TLAST apply only to the last beat of the segment, because a beat with
either closes its segment. The header fields are listed below, and every bit
not listed is zero.

=======  ============  =====================================================
Bits     Field         Value
=======  ============  =====================================================
3:0      TYPE          1
10:4     DATA_SLOTS    4 x B, for B beats (4 to 64)
11       LAST          The last beat carries TLAST
12       PARTIAL       The last beat carries the TKEEP below; otherwise its
                       TKEEP is all ones
76:13    KEEP          TKEEP of the last beat when PARTIAL is set, else zero
=======  ============  =====================================================

Stream Egress
-------------

The stream receive queue holds 128 beats. Beats are delivered in order with
TDATA, TKEEP and TLAST exactly as sent, and every beat not marked PARTIAL
carries TKEEP all ones. A beat stays on the port, unchanged, until TREADY
takes it. A header returns its one link credit when it is parsed, and a beat
returns its 4 link credits in the first cycle that it is on the port.

A frame that was cut by a link-down and partly delivered is ended with an
abort beat: TVALID, TLAST high, TKEEP and TDATA all zero. A source must not
send a TLAST beat with TKEEP all zero, because the consumer would read it as
an abort.

Link States
-----------

The ports behave as given in `Port Behaviour by Link State`_. In short,
credits are returned and TREADY is high only in the active state, while
delivery to the fabric goes on in every state except reset.

The cycle in which ``i_link_clear`` is high removes the link state of both
protocols, as listed below.

* Both egress slot queues are emptied.
* Message packets that were granted credits, and have not been written
  completely into the egress queue, are discarded. Their ingress entries are
  freed, and the credits go back to the fabric after the next link-up.
  Messages not yet in a granted packet stay queued, and an outstanding credit
  request stays raised.
* Stream segments that were granted credits are discarded. When a frame had
  a segment granted but not its TLAST segment, the rest of that frame is
  dropped up to and including its TLAST, also beats that arrive after the
  next link-up. The credit request of such a frame's next segment is
  withdrawn. Other segments stay queued.
* The receive queues are emptied. A stream beat already on the port stays
  there until taken. If the frame on the port is open after it, an abort beat
  follows.

Loss Accounting
---------------

Every message and stream beat that is removed at a link clear is counted
once, either by the sending die or by the receiving die. A message or beat
is an item here, and its first slot is its data slot 0. The counters are
listed below, each per message class c and once for the stream.

==================  ==========================================================
Counter             Items counted
==================  ==========================================================
MSG_TX_DISCARDc     Messages of class c removed by the sender, and messages
                    of class c dropped for want of a credit
STREAM_TX_DISCARD   Stream beats removed by the sender, and beats dropped
                    from a frame cut by a clear
MSG_RX_DISCARDc     Messages of class c removed by the receiver
STREAM_RX_DISCARD   Stream beats removed by the receiver
==================  ==========================================================

The sender counts every item that it accepted from its fabric and removes at
the clear, that is, every item of a granted packet or segment whose first
slot the transmitter had not taken before the clear cycle. This covers items
not yet written into the egress slot queue and items waiting in it. A take
in the clear cycle itself does not make an item taken, because the
transmitter drops the flit that it is building with the same clear. An item
of which a slot was taken earlier is not counted by the sender. Items not
yet in a granted packet or segment stay queued and are not counted.

The receiver counts every item whose first slot reached the unit in a chunk
up to and including the clear cycle, and that had not been read from its
receive queue before the clear cycle. This covers items in the receive
queues, complete items on their way into them, and items of a partly
received packet of which some slots arrived. The stream beat that is on the
port at the clear is not counted, because it is delivered later. A message
read from its queue in the cycle before the clear is delivered in the clear
cycle and is not counted.

Each counter receives one event pulse per item and at most one pulse per
cycle. The pulses of a clear begin within two cycles of it and then follow
in every cycle until all its items are counted. Beats dropped after the next
link-up from a cut frame are counted as they are dropped.

An item lost on the link is counted by neither die. Its first slot was taken
by the sender and never reached the receiver, so it travelled in a data flit
that was sent and not acknowledged, which UNACK_FLITS of the sending die
counts. One data flit holds 15 slots, so at most 5 items have a slot in it.
For the traffic from die A to die B, the messages of class c that A accepted
from its fabric and B never delivered therefore obey this bound::

  lost = MSG_TX_DISCARDc(A) + MSG_RX_DISCARDc(B) + x
  0 <= x <= 5 * UNACK_FLITS(A)

The same bound holds for stream beats with STREAM_TX_DISCARD and
STREAM_RX_DISCARD.

MSG_DISCARD and STREAM_DISCARD hold the totals of their transmit and receive
parts on each die. The bound applies to link-downs in which neither die is
reset. A reset loses the items, the pending pulses and the counters of the
die that is reset, and its partner counts what it removes under the rules
above.
