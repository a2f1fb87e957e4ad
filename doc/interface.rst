===================================
Tombolo-TOE Interface Specification
===================================

1 Design
========

Tombolo-TOE is a 64-session TCP offload engine for order entry with a 25GbE
MAC. It runs on one 390.625 MHz clock, and every data path moves 64 bits per
cycle. The strategy logic sends orders on four AXI4-Stream channels and
receives in-order TCP payload on a fifth. Raw Ethernet frames pass between the
host and the wire through two further streams, and software configures the
block and reads its counters over APB. The MAC connects to a 25GBASE-R PCS
over a 64-bit XGMII-style interface.

The block and its ports are shown below.

::

                      +-------------------------------------------------+
   ord_req  --------> |                                                 |
   ord_fld  --------> |  order contexts, templates,                     |
   ord_dec  --------> |  checksum merge, commit and abort               |
   ord_sts  <-------- |        |                                        |
                      |        v                                        |
   htx      --------> |  host FIFO --> scheduler --> tagger --> MAC TX  | --> xgmii_txd/txc
                      |                   ^                             |
                      |     retransmit buffer, TCP state, ARP, ICMP     |
                      |                   |                             |
   rxp      <-------- |  TCP receive <-- parser, CAM <----- MAC RX      | <-- xgmii_rxd/rxc
   hrx      <-------- |  host FIFO   <---'                              |
                      |                                                 |
   APB      <-------> |  registers, statistics, interrupt               | --> irq
                      +-------------------------------------------------+

An order frame starts as soon as its request is admitted, carries its late
fields and checksum as they arrive, and ends with a good FCS when the strategy
commits it or with an error code when it aborts. Committed bytes are kept in
the retransmit buffer until the peer acknowledges them. Received segments of
open sessions are checked, put in order and delivered as payload on rxp.
Other received frames go to the host on hrx, except ARP and ICMP echo for the
local address, which the block answers itself.

2 Ports
=======

2.1 Port list
-------------

Every port of the block is listed below. All ports are synchronous to clk
except rst_n.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Direction
     - Meaning
   * - clk
     - 1
     - in
     - 390.625 MHz clock
   * - rst_n
     - 1
     - in
     - Asynchronous reset, active low (section 8)
   * - xgmii_txd
     - 64
     - out
     - XGMII transmit data, lane i in bits 8*i+7:8*i, lane 0 first
   * - xgmii_txc
     - 8
     - out
     - XGMII transmit control, bit i for lane i
   * - xgmii_rxd
     - 64
     - in
     - XGMII receive data
   * - xgmii_rxc
     - 8
     - in
     - XGMII receive control
   * - ord_req_tvalid, ord_req_tready
     - 1, 1
     - in, out
     - Order request handshake (section 3)
   * - ord_req_tdata
     - 19
     - in
     - Order request, tmb_ord_req_t
   * - ord_fld_tvalid, ord_fld_tready
     - 1, 1
     - in, out
     - Late field handshake (section 3)
   * - ord_fld_tdata
     - 75
     - in
     - Late field, tmb_ord_fld_t
   * - ord_dec_tvalid, ord_dec_tready
     - 1, 1
     - in, out
     - Decision handshake (section 3)
   * - ord_dec_tdata
     - 12
     - in
     - Decision, tmb_ord_dec_t
   * - ord_sts_tvalid
     - 1
     - out
     - Order status valid, no ready
   * - ord_sts_tdata
     - 67
     - out
     - Order status, tmb_ord_sts_t
   * - rxp_tvalid, rxp_tready
     - 1, 1
     - out, in
     - Received payload handshake (section 4.1)
   * - rxp_tdata, rxp_tkeep, rxp_tlast
     - 64, 8, 1
     - out
     - Received payload beat
   * - rxp_tuser
     - 6
     - out
     - Session of the payload
   * - htx_tvalid, htx_tready
     - 1, 1
     - in, out
     - Raw host transmit handshake (section 4.2)
   * - htx_tdata, htx_tkeep, htx_tlast
     - 64, 8, 1
     - in
     - Raw host transmit beat
   * - htx_tuser
     - 29
     - in
     - Tagging and urgency of the frame, tmb_htx_user_t
   * - hrx_tvalid, hrx_tready
     - 1, 1
     - out, in
     - Raw host receive handshake (section 4.3)
   * - hrx_tdata, hrx_tkeep, hrx_tlast
     - 64, 8, 1
     - out
     - Raw host receive beat
   * - hrx_tuser
     - 3
     - out
     - Frame information, tmb_hrx_user_t
   * - psel, penable, pwrite
     - 1, 1, 1
     - in
     - APB3 control (section 6)
   * - paddr
     - 16
     - in
     - APB byte address
   * - pwdata, prdata
     - 32, 32
     - in, out
     - APB write and read data
   * - pready, pslverr
     - 1, 1
     - out
     - APB ready and error
   * - irq
     - 1
     - out
     - Interrupt, active high level (section 7)

On every stream, byte i of a beat is ``tdata[8*i+7:8*i]``, lane 0 is the
first byte on the wire, ``tkeep`` is contiguous from lane 0, and only the beat
with ``tlast`` may have ``tkeep`` other than all ones.

2.2 Sideband layouts
--------------------

The structs carried in ``tdata`` and ``tuser`` are packed from tmb_pkg. Their
fields are listed below, most significant first.

.. list-table::
   :header-rows: 1

   * - Struct
     - Bits
     - Field
   * - tmb_ord_req_t
     - 18:11, 10:5, 4:3, 2:0
     - tag, session, tpl, urgency
   * - tmb_ord_fld_t
     - 74:67, 66:64, 63:0
     - tag, index, value
   * - tmb_ord_dec_t
     - 11:4, 3:2, 1:0
     - tag, op (0 COMMIT, 1 ABORT, 2 CHANGE), tpl
   * - tmb_ord_sts_t
     - 66, 65:58, 57:54
     - adm_valid, adm_tag, adm_code
   * - tmb_ord_sts_t
     - 53, 52:45
     - start_valid, start_tag
   * - tmb_ord_sts_t
     - 44, 43:36, 35:32, 31:0
     - end_valid, end_tag, end_code, end_seq
   * - tmb_htx_user_t
     - 28:27, 26:15, 14:3, 2:0
     - tag_mode (0 none, 1 C-tag, 2 S-tag and C-tag), vid, svid, urgency
   * - tmb_hrx_user_t
     - 2, 1:0
     - fcs_ok, vlans

3 Order Channels
================

3.1 Channels
------------

The strategy logic drives three input channels and receives one status
channel. Each channel carries one packed struct from tmb_pkg in ``tdata``,
most significant field first.

.. list-table::
   :header-rows: 1

   * - Channel
     - Direction
     - tdata fields (MSB to LSB)
     - tready
   * - ord_req
     - in
     - tag[7:0], session[5:0], tpl[1:0], urgency[2:0]
     - high outside reset and the reset sweep (section 8)
   * - ord_fld
     - in
     - tag[7:0], index[2:0], value[63:0]
     - high from the second cycle after reset (section 8)
   * - ord_dec
     - in
     - tag[7:0], op[1:0], tpl[1:0]
     - high from the second cycle after reset (section 8)
   * - ord_sts
     - out
     - adm_valid, adm_tag[7:0], adm_code[3:0], start_valid, start_tag[7:0],
       end_valid, end_tag[7:0], end_code[3:0], end_seq[31:0]
     - none, the receiver must take every beat

The strategy chooses the order tag. A tag is live from the cycle of its
admission answer until the cycle of its end event. A field or decision names a
live tag, and one that names no live tag is ignored. The strategy must drive
``ord_dec_tvalid`` and ``ord_dec_tdata`` from flops, because a decision
reaches XGMII TX in the next beat (section 3.4), and the 40% of the period
left after strategy logic does not cover the tag compare, the wiring and the
MAC's lane select on that path. Byte i of a field value
is ``value[8*i+7:8*i]`` and replaces template payload byte ``offset + i``,
where the offset and length come from the template's field map. A field whose
index is not enabled in the field map is ignored. Enabled fields of a template
must not overlap, and publishing a template whose fields overlap fails.

3.2 Admission
-------------

A request transferred in cycle 0 is answered by ``adm_valid`` in cycle 2. It
is accepted when a context is free and every check below passes. Otherwise it
is refused with the first code in the table that applies, and no wire activity
follows. An order's context and tag are free for a request transferred in the
cycle of the order's end event or later, and so is its reservation when the
order ends without a commit. A request transferred before that cycle still
counts them. The checks of a request transferred in cycle 0 see the contexts
and tags live in cycle 1, so a request in the cycle after an accepted request
for the same tag is refused with TAG_BUSY.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Refused when
   * - 0
     - ACCEPTED
     - (accepted)
   * - 8
     - CHANGE
     - A change of template that waited enters the admission pipeline in
       the same cycle (section 3.5)
   * - 1
     - NOT_EST
     - The session is not ESTABLISHED
   * - 2
     - TEMPLATE
     - The template is not valid
   * - 7
     - TAG_BUSY
     - The tag is live
   * - 3
     - NO_CONTEXT
     - All four contexts are live, or the committed frames that wait for
       tmb_tcp_state leave no room for the new order's commit
   * - 4
     - WINDOW
     - The payload exceeds the session's window credit less the bytes
       reserved by its live contexts
   * - 5
     - RING
     - The payload exceeds the session's ring credit less the bytes reserved
       by its live contexts
   * - 6
     - PAUSED
     - The priority of the urgency class is paused by 802.3x or 802.1Qbb in
       cycle 0

The PAUSED check reads ``pause_prio`` of cycle 0, the cycle in which the
request is transferred, and the checks of a change of template read it in
the cycle in which the change enters the admission pipeline (section 3.5). A
pause that rises in cycle 1 does not refuse the request. The order is
admitted, and its offer is withdrawn until the pause ends (section 3.6).

3.3 Start and beat timing
-------------------------

Let S be the cycle in which the frame is granted by the scheduler. The status
channel presents ``start_valid`` with the tag in cycle S+1. On an idle port
with speculation on, S is cycle 2 for a request transferred in cycle 0, and
/S/ is on XGMII TX in cycle S+2.

The order frame is built untagged. Frame byte b, counted from the first byte
of the destination address, is in beat ``k = floor(b / 8)``, and beat k leaves
the frame builder in cycle S+k. A late field must be accepted no later than
cycle S+k-1, where k is the beat of the field's first byte.

The header layout is shown below. H is the header length, 54 bytes without
timestamps and 66 with them. Payload byte o of the template is frame byte
H+o. A frame shorter than 60 bytes is padded with zeros after the payload.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Value
   * - 0-5, 6-11, 12-13
     - Destination, source, EtherType
     - Peer MAC, local MAC, 0x0800
   * - 14-15
     - Version and IHL, TOS
     - 0x45, 0x00 (DSCP is written by the tagger)
   * - 16-17
     - IP total length
     - H - 14 + payload length
   * - 18-21
     - Identification, flags and fragment offset
     - 0x0000, 0x4000 (DF)
   * - 22-25
     - TTL, protocol, header checksum
     - 64, 6, computed
   * - 26-33
     - Source and destination address
     - Local IP, peer IP
   * - 34-37
     - Source and destination port
     - Session local port, peer port
   * - 38-45
     - Sequence and acknowledgment number
     - Bound in beat 4, rcv_nxt
   * - 46-47
     - Data offset and flags
     - 5 or 8 words, ACK and PSH
   * - 48-53
     - Window, checksum, urgent pointer
     - Scaled receive window, computed, 0
   * - 54-65
     - Options (timestamps only)
     - NOP, NOP, kind 8 length 10, TSval, TSecr

The header takes the values of the session in the cycle O in which the frame
is offered (section 6.5): the addresses and ports, the acknowledgment number
(rcv_nxt) and TSecr (ts_recent). TSval is ts_now of cycle O+1 plus the
session's ts_offset of cycle O. A frame that waits for its grant keeps these
values, and only the sequence number is bound later, in beat 4.

The deadlines that follow from this layout are listed below, as the last
cycle in which a transfer is still taken.

.. list-table::
   :header-rows: 1

   * - Event
     - Last accepted cycle
   * - Change of template, taken with a new admission
     - S+1 (section 3.5)
   * - Late field, both modes
     - S+k-1 for the beat k of its first byte
   * - Every late field in in-time mode
     - S+5 (the TCP checksum is in beat 6)
   * - Every late field in compensation mode
     - S+kc-1, where kc is the beat of the compensation field
   * - Commit or abort
     - D = S + 2 + floor(L / 8), where L is the length after tagging

L is at least 60 plus the tag. D is one cycle before the first FCS byte of a
frame whose /S/ is in lane 0. For a frame whose /S/ is in lane 4 the FCS can
come one cycle later, but the deadline is still D, and a decision after D is
ignored. For example an untagged frame of 54 + 128 = 182 bytes has
D = S + 24, and its first FCS byte is on XGMII TX in cycle S + 25 when /S/ is
in lane 0.

3.4 Outcomes
------------

A field accepted after its deadline and no later than D-1, a change of
template after S+1 or one that fails its second admission (section 3.5), an
abort, or no commit by D ends the frame. The XGMII beat after the abort is
accepted carries /E/, and the frame ends with the complement of its correct
FCS and /T/. Internal aborts (late field, change of template, silence) reach
XGMII within two cycles. A late field accepted in cycle t puts /E/ on XGMII TX
in cycle t+2. A field accepted in cycle D or later is ignored, because the
MAC samples the commit of a frame that starts in lane 0 in cycle D. When
the abort is accepted in cycle S or S+1, /S/ never reaches the wire and the
frame leaves no trace. The start is still reported in S+1. An order whose
frame has not been granted is ended
with no wire activity when it waits past the stale bound (STALE), when its
window no longer covers it (WINDOW), or when its session leaves ESTABLISHED
(CLOSED). Section 3.6 gives the cycles.

Every live tag ends with exactly one end event. The end codes are listed
below.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Meaning
   * - 0
     - COMMITTED
     - On the wire with a good FCS, sequence space consumed from end_seq
   * - 1
     - ABORT
     - Aborted by a decision
   * - 2
     - SILENT
     - No commit by the decision deadline
   * - 3
     - LATE_FIELD
     - A field arrived after its deadline
   * - 4
     - TEMPLATE
     - A change of template came after S+1 or failed its second admission,
       or a field came while the change waited (section 3.5)
   * - 5
     - STALE
     - Not granted within the stale bound (section 3.6)
   * - 6
     - WINDOW
     - Window lost before the grant (section 3.6)
   * - 7
     - CLOSED
     - Session left ESTABLISHED before the grant (section 3.6)

When requests meet on one context, the outcome is fixed as follows. An abort
always wins over a commit accepted earlier, up to the decision deadline. A
second commit and any decision after the end of the frame are ignored. A field
and an abort in one cycle for one tag abort the frame and the field is
ignored. A field that arrives twice before its deadline takes the later value.
An abort in the cycle of the checksum beat is an ordinary abort.

An aborted frame consumes no sequence space. The sequence number of a
session's next order advances only when a commit has been accepted and the
decision deadline of the frame has passed. Contexts of one session start in
request order, and across sessions the oldest eligible context starts first.

An order is eligible in cycle t when it has been admitted, is neither offered
nor ended, and no order of its session admitted before it waits, when a
change of template it received has passed its checks before cycle t, when,
with speculation off, its commit was accepted before cycle t, and when the
priority of its class is not paused in ``pause_prio`` of cycle t-1. In every
cycle t the start order names the oldest eligible order. When no order is
eligible, it names the order in cycle 1 of its admission (transferred in
t-1) if that order is accepted, has speculation on and has no waiting order
of its session ahead of it. The frame builder offers a frame in a cycle O in
which it is idle or sends the last beat of the frame ahead. It offers the
order that the start order names in both O-1 and O, or, when it names none in
O-1, the order in cycle 1 of its admission that it names in O. The frame is
not offered in O when a decision for that order is accepted in O, or when
section 3.6 makes it wait. On an idle port with no other waiting order, a
request transferred in cycle 0 is therefore offered in cycle 1 and granted in
cycle 2. An order admitted while a frame is on the wire is offered in the
cycle of that frame's last beat, so the frames leave with the inter-frame gap
of section 5.2.2 only.

3.5 Change of template
----------------------

A decision with op CHANGE names a new template of the order's session. Its
effect depends on the cycle t in which it is accepted, relative to the cycle
S+1 in which ``start_valid`` reports the order's frame.

.. list-table::
   :header-rows: 1

   * - Cycle of the change
     - Outcome
   * - No start reported yet, or t = S+1
     - Taken with a second admission
   * - t >= S+2
     - The frame is aborted (end code TEMPLATE), as for an abort decision

The IP total length is in bytes 16 and 17, which is beat 2 of the frame as
built by the unit. Tags are inserted after the unit, so this holds for
untagged, C-tagged and S-tagged frames alike, and beat 2 leaves the unit in
cycle S+2. A change taken in cycle S or S+1 withdraws the granted frame
before /S/ reaches XGMII, as an abort in those cycles does, and no trace of
it is left on the wire. The start of the withdrawn frame is still reported
in S+1. The order then waits again for its turn and is reported started a
second time, in the cycle after the grant of its new frame. A change taken
before the grant withdraws the offer, and nothing is reported.

A change accepted in cycle t enters the admission pipeline in cycle t when
no request is transferred in t and no earlier change waits. Otherwise it
waits and enters in cycle t+1, whatever else is transferred in t+1. A
request transferred in the cycle in which a waiting change enters is refused
with code CHANGE. The second admission therefore makes its checks in cycle
t+1 or t+2, and the order is not granted while its change waits. A second
change of the same order follows the same rule, and is checked after the
first. A waiting change whose order has ended by the cycle in which it would
enter (its first change failed its checks, or a field ended it) does not
enter, and a request transferred in that cycle is judged by the ordinary
checks. The second admission
makes the checks below on the new template, in this order, in the cycle
after the change enters the pipeline. The order's own reservation of the old
length is counted as free.

.. list-table::
   :header-rows: 1

   * - Order
     - Check
   * - 1
     - The session is ESTABLISHED
   * - 2
     - The new template is valid
   * - 3
     - The new payload length is within the window credit less the bytes
       reserved by the session's live contexts
   * - 4
     - The new payload length is within the ring credit less the same
       reservations
   * - 5
     - The priority of the order's urgency class is not paused

When every check passes, the order reserves the new length in place of the
old one, and its frame is built from the new template with the new
template's payload, field map, checksum mode, IP total length and checksums.
The decision deadline D is formed from the new length when the new frame is
granted. When a check fails, the order ends with end code TEMPLATE and no
wire activity, unless a condition of section 3.6 holds in the cycle of the
checks, in which case the order ends with that condition's code. A change
that meets an order already ended by such a condition (for example CLOSED in
the grant cycle S and the change in S+1) is ignored. A commit accepted before
the change stands for the new frame.

Fields follow the new template. Every field accepted for the order before
the cycle of the change is discarded, and a field in the cycle of the change
is ignored. From the cycle after the change enters the pipeline, fields are
checked against the new template's field map and deadlines, with S the grant
of the new frame. A field accepted for the order while its change waits
(cycle t+1 of a change that enters in t+1), whatever its index, is not
lost. It ends the order with end code TEMPLATE. When the change enters the
pipeline in its own cycle, no field can meet this case. The
end event of an order ended by its change has no fixed cycle, as for every
other end event without wire activity.

3.6 Withdrawal before the start
-------------------------------

An order whose frame has not been granted ends with no wire activity, and
with the end code below, when one of the conditions holds. The frame is
withdrawn from the scheduler when it had already been offered.

.. list-table::
   :header-rows: 1

   * - End code
     - Condition
   * - STALE
     - The STALE register N is not 0, and the frame is not granted by cycle
       N+1, where the request is transferred in cycle 0. The count is not
       restarted when a change of template withdraws the frame
   * - CLOSED
     - The session has left ESTABLISHED
   * - WINDOW
     - The session's window credit less the bytes reserved by its live
       contexts is negative in two consecutive cycles, while the frame is
       offered or in the cycle the order's turn comes and the cycle before.
       An order whose turn comes in a single negative cycle waits one cycle

The turn of an order is a cycle O in which the frame builder is free and the
start order of section 3.4 names the order in O.

An offered order whose frame's priority (the PCP it carries, section 6.5) is
paused in ``pause_prio`` of cycle t-1 is withdrawn in cycle t, when ``spec_abort`` names its context, and waits
again as in section 3.4. The scheduler reads the same pause for a grant in
cycle t (section 5.3.2), so it never grants an offer that is being withdrawn.
Nothing is reported for a withdrawn offer, and the STALE count goes on.

When the condition is first met in the cycle of the grant, the abort wins.
The start is reported in S+1, nothing reaches XGMII, and the order ends with
the condition's code. A frame granted before that cycle goes on and is ended
only by the rules of section 3.4. For STALE this means that a grant in cycle
N+1 or earlier starts the frame, and a grant in cycle N+2 or later is
withdrawn.

4 Host Streams
==============

4.1 Received payload
--------------------

The rxp stream carries the in-order TCP payload of every session. Each packet
(up to the beat with ``rxp_tlast``) holds the payload of one segment, or of
one stretch drained from the reorder buffer, and ``rxp_tuser`` holds its
session, constant over the packet. Packets of one session follow sequence
order with no gap and no repeat. Packets of different sessions interleave only
at packet boundaries. The host may hold ``rxp_tready`` low for any time.
Received payload then waits in the ingress buffer, which sends pause frames
when pause is enabled and drops new segments, counted, when it is full. A
dropped segment is retransmitted by the peer, so the payload stream stays
complete.

4.2 Raw host transmit
---------------------

The htx stream carries Ethernet frames from the host to the wire. A frame runs
from the destination address to the end of the payload, untagged and without
FCS. ``htx_tuser`` must be constant over the frame and is taken with its last
beat. Its tag_mode, vid and svid select the tags that tmb_tag inserts, and its
urgency selects the PCP, DEI and DSCP from the urgency table (section 6.3) of
the cycle given in section 6.5.

Frames are kept in a FIFO of 4,096 bytes and 32 frames. Once the FIFO has
started to read the frame at its head, that frame is no longer counted among
the 32, and up to four of its beats wait at the output outside the 4,096
bytes. ``htx_tready`` is low from the cycle after a beat is taken that fills
either count. With the output stalled, the last beat taken is therefore the
last beat of the 33rd frame of 64 bytes, or the 516th beat of 1,512-byte
frames. A frame is offered to the scheduler only once its
last beat is in the FIFO, in the HOST class below every other class, and then
leaves at one beat per cycle. Frames leave in the order they arrived. A frame
shorter than 60 bytes is sent padded with zero bytes to 60 bytes. Bytes in
lanes outside ``tkeep`` are never sent.

A frame longer than 1,514 bytes is taken whole from the stream and dropped,
and so is a frame with no byte. Each such frame increments HOST_TX_DROP. The
FIFO is never blocked by a dropped frame.

4.3 Raw host receive
--------------------

The hrx stream carries every received frame that belongs to no session and is
not ARP or ICMP echo for the local address. A frame runs from the destination
address to the end of the payload, with its VLAN tags as received and without
preamble and FCS. ``hrx_tuser`` is constant over the frame. Its vlans field
holds the number of VLAN tags (0 to 2). Its fcs_ok field is set, because a
frame with a bad FCS is never delivered.

Frames are stored whole before they are delivered. The FIFO holds 4,096 bytes
and 64 frames, and up to four further beats wait at the output. A frame that
does not fit in the free space when its beats arrive is dropped whole and
counted in RX_HOST_DROP, and a frame that ends with an error from the parser
is dropped without a count. The host may hold ``hrx_tready`` low for any time
without stalling the receive path.

5 XGMII
=======

5.1 Wire format
---------------

The MAC connects to the PCS through a 64-bit XGMII-style interface clocked at
390.625 MHz. Each cycle carries eight byte lanes. Lane i is in bits 8*i+7:8*i
of ``xgmii_txd`` or ``xgmii_rxd`` and its control flag is bit i of
``xgmii_txc`` or ``xgmii_rxc``. Lane 0 is first on the wire. A lane with its
control flag set carries one of the control codes listed below.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Use
   * - 0x07
     - Idle (/I/)
     - Between frames
   * - 0xFB
     - Start (/S/)
     - First byte of a frame, in lane 0 or lane 4 only
   * - 0xFD
     - Terminate (/T/)
     - First byte after the FCS
   * - 0xFE
     - Error (/E/)
     - Abort of an order frame, in all eight lanes of one cycle

A frame on the wire is /S/, six bytes of 0x55, the SFD 0xD5, the frame bytes,
the four FCS bytes and /T/. The frame bytes start with the destination
address. The FCS is the Ethernet CRC-32 (reflected polynomial 0xEDB88320,
initial value 0xFFFFFFFF, final complement) over the frame bytes, sent least
significant byte first. Every lane after /T/ up to the next /S/ carries /I/.
During reset, and in every cycle without a frame, ``xgmii_txd`` is
0x0707070707070707 and ``xgmii_txc`` is 0xFF.

5.2 Transmit
------------

5.2.1 Frames sent
~~~~~~~~~~~~~~~~~

The MAC sends the frame bytes exactly as the scheduler and tagger present them
and appends the FCS. It does not pad. Every frame it sends is at least 60
bytes long before the FCS. A frame that ends normally has a correct FCS.

A frame is started one cycle after ``tx_start`` reaches the MAC, so /S/ is on
the wire two cycles after the grant. On an idle port /S/ is in lane 0. After a
frame, /S/ is placed in lane 4 when that is the earliest position the gap rule
below allows and the next frame was granted in the earliest cycle; otherwise
it is placed in lane 0.

5.2.2 Inter-frame gap
~~~~~~~~~~~~~~~~~~~~~

The gap of a frame is the number of byte positions from its /T/, inclusive, to
the next /S/, exclusive. The MAC keeps a deficit idle count (DIC) between 0 and
3, which is 0 after reset. When a frame's /T/ is placed at absolute byte
position T (8 times the cycle number plus the lane), the earliest next /S/ is
at T + G, where G follows from r = T mod 4 as shown below.

.. list-table::
   :header-rows: 1

   * - Condition
     - G
     - DIC afterwards
   * - r = 0
     - 12
     - unchanged
   * - r > 0 and DIC + r <= 3
     - 12 - r
     - DIC + r
   * - r > 0 and DIC + r > 3
     - 16 - r
     - DIC + r - 4

The DIC is updated once per frame end by this rule, whether or not the next
frame is sent at the earliest position. The gap is therefore never below 9
bytes. When frames are offered back to back, every gap equals G, and the sum
of the gaps over n frames differs from 12n by at most 3 bytes. A frame ended by
an abort has /T/ in lane 4, so its G is 12 and the DIC is unchanged.

5.2.3 Abort
~~~~~~~~~~~

``spec_abort`` holds one bit per order context, and any number of bits can be
set in one cycle. An order frame is aborted when the bit of its context is
set in a cycle between the cycle that loads /S/ (the cycle after the grant)
and the cycle before its first FCS byte is on the wire. The frame is ended as
follows.

1. The next cycle on the wire carries /E/ in all eight lanes, in place of the
   frame bytes, preamble bytes or FCS bytes it would have carried.
2. The cycle after that carries, in lanes 0 to 3, the complement of the FCS of
   the frame bytes sent before the /E/ cycle (least significant byte in lane
   0), /T/ in lane 4 and /I/ in lanes 5 to 7.
3. Idles follow.

If the bit is set in the grant cycle or in the cycle that would load /S/, the
frame is cancelled. Nothing of it appears on the wire and the frame before it
is unchanged. The bits of other contexts have no effect on the frame.

5.2.4 Missing commit
~~~~~~~~~~~~~~~~~~~~

For an order frame the MAC samples ``spec_commit`` of its context in the
cycle before the first FCS byte is on the wire. That cycle is F-1, where
F = S + 3 + floor((L + 4*lane4) / 8), S is the grant cycle, L the frame length
after tagging and lane4 is 1 for a lane-4 start. If the bit is clear, the
frame ends exactly as an abort in cycle F-1, with /E/ in cycle F. The bit is
set only by a commit accepted up to the decision deadline D = S + 2 +
floor(L / 8) of the order port. For a lane-4 start with L mod 8 of 4 or more,
F-1 is D+1, and a commit in that cycle is too late.

5.2.5 Pause frames sent
~~~~~~~~~~~~~~~~~~~~~~~

The MAC sends XOFF and XON frames when the ingress buffer fill
(``ingress_used``, in 32-byte words) crosses the marks in the global
configuration and the pause mode is 802.3x or PFC. The rules are listed
below.

.. list-table::
   :header-rows: 1

   * - Event
     - Frame
   * - Fill rises to ``xoff_mark`` or above
     - XOFF with ``pause_quanta``
   * - Fill stays above ``xon_mark``, ``pause_quanta`` * 4 cycles after the
       last XOFF was granted
     - XOFF with ``pause_quanta`` (refresh)
   * - Fill falls to ``xon_mark`` or below after an XOFF
     - XON (quanta 0)

A frame is offered once and is sent at the next frame boundary ahead of every
other class. The scheduler picks the frame of an idle port one cycle ahead and
picks the order class when nothing waits, so a pause frame offered on an idle
port in the cycle an order frame is offered follows that order frame, as it
would follow a frame in progress. Its layout is given below (60 bytes, then
the FCS).

.. list-table::
   :header-rows: 1

   * - Bytes
     - 802.3x
     - PFC
   * - 0-5
     - 01-80-C2-00-00-01
     - 01-80-C2-00-00-01
   * - 6-11
     - ``local_mac``, bits 47:40 first
     - ``local_mac``, bits 47:40 first
   * - 12-13
     - 0x8808
     - 0x8808
   * - 14-15
     - 0x0001
     - 0x0101
   * - 16-17
     - Quanta
     - Class enable vector 0x00FF
   * - 18-33
     - 0
     - Quanta for priorities 0 to 7, two bytes each
   * - 34-59
     - 0
     - 0

Multi-byte fields are big-endian.

5.3 Receive
-----------

5.3.1 Frames accepted
~~~~~~~~~~~~~~~~~~~~~

The receiver looks for /S/ in lane 0 or lane 4 followed by the preamble and
SFD exactly as sent (six 0x55 then 0xD5, no control flags). A start with any
other preamble is ignored. A frame ends at the first control lane after its
SFD. When that lane is /T/ the frame ends normally. A new /S/ may follow in
the same cycle, after a gap of any length, including the cycle in which the
previous frame ends.

The frame bytes without preamble and FCS are delivered on ``rx_beat``, eight
per cycle from lane 0, with ``first`` on the first beat and ``last`` on the
last. ``keep`` is contiguous from lane 0 and is 0xFF on every beat but the
last. There is no ready. A frame that fails a check is delivered with
``error`` set on its last beat, or not at all when it ends within its first
eight bytes. The checks are listed below in the order used to choose the
statistic, which counts once per frame.

.. list-table::
   :header-rows: 1

   * - Check
     - Failing case
     - Statistic
   * - Control character
     - A control lane other than /T/ ends the frame (/E/, /I/, /S/)
     - RX_ERR_CHAR
   * - Oversize
     - More than 1526 bytes including the FCS. Delivery stops at the limit.
       A frame that passes the limit and ends with a control lane other than
       /T/ counts RX_ERR_CHAR when that lane directly follows its 1527th
       byte, and RX_OVERSIZE when the frame has more bytes
     - RX_OVERSIZE
   * - Runt
     - Fewer than 64 bytes including the FCS
     - RX_RUNT
   * - FCS
     - CRC-32 residue is not 0xDEBB20E3
     - RX_FCS_ERR

Every frame that passes counts RX_FRAMES.

5.3.2 Pause frames received
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A frame with destination 01-80-C2-00-00-01, EtherType 0x8808 and opcode
0x0001 or 0x0101 is a pause frame. It is never delivered on ``rx_beat``. When
it passes every check it counts RX_PAUSE and acts according to the pause mode
as listed below.

.. list-table::
   :header-rows: 1

   * - Pause mode
     - Opcode 0x0001 (802.3x)
     - Opcode 0x0101 (PFC)
   * - Off
     - Ignored
     - Ignored
   * - 802.3x
     - Every priority paused for the quanta in bytes 16-17
     - Ignored
   * - PFC
     - Ignored
     - Priority p paused for the quanta in bytes 18+2p and 19+2p when bit p
       of the class enable vector (byte 17) is set, other priorities
       unchanged

One quantum is 512 bit times, 8 cycles. A pause of q quanta sets
``pause_prio[p]`` for exactly 8q cycles. It rises four cycles after the
``xgmii_rxd`` cycle that carries the frame's /T/, or five cycles after it when
the frame started in lane 4 and /T/ is in lanes 4 to 7. A new pause frame
replaces the remaining time. The scheduler reads ``pause_prio`` in the cycle
before a grant, so a frame of a paused priority can still be granted in the
cycle in which ``pause_prio`` rises, and a frame of a released priority is
granted from the cycle after ``pause_prio`` falls. The priority of a frame is
the PCP it carries (section 6.5), also for an untagged frame.
A quanta of 0 releases the priority at once. Setting the pause mode to off
releases every priority.

6 Registers
===========

6.1 Access
----------

The register file is an APB3 slave with 32-bit data and a 16-bit byte
address. Every register is one 32-bit word at a word-aligned address. The
transfer is registered in its setup cycle, and the wait states of each kind
of access are listed below. A cycle of the access phase with ``pready`` low
is a wait state, and the cycle with ``pready`` high is the last access cycle.

.. list-table::
   :header-rows: 1

   * - Access
     - Wait states
   * - Read of a global register or a counter word
     - 1
   * - Read of a session register (section 6.5)
     - 2
   * - Write of a global or session register other than CMD
     - 1
   * - Write of CMD
     - At least 2, until tmb_tcp_state has taken the command (section 6.5)
   * - Template access (sections 6.6 and 6.7)
     - At least 1, until tmb_spec_tx answers, and at most the bound of
       section 6.6
   * - Access that ends with PSLVERR, other than a template access
     - 1

A read of a global register returns its value in the first access cycle. A
read of a session word that shows connection state (PORTS.LOCAL_PORT, STATE,
SND_UNA, SND_MAX, RCV_NXT, CREDIT) returns that state as it stood in the
first access cycle, and a read of a configuration word returns the value in
force in the second. A write takes effect at the clock edge that ends its
last access cycle, so a read whose setup cycle follows that cycle returns the
new value. The exceptions (LFSR_LO, the counters and IRQ_STATUS) are given
with their registers.

After reset the slave takes no transfer until the reset sweep of section 8
has ended. The first setup cycle it takes is the 65th cycle after reset (the
9th with 8 sessions). A transfer started earlier is held with ``pready`` low
and completes as a transfer with its setup cycle in that cycle would, with
the same wait states and data.

The access types used in the tables are listed below.

.. list-table::
   :header-rows: 1

   * - Type
     - Read
     - Write
   * - RW
     - Returns the stored value
     - Stores the written bits of the register's fields
   * - RO
     - Returns the current value
     - PSLVERR, no effect
   * - RC
     - Returns the current value and has the side effect given in the
       register's description
     - PSLVERR, no effect
   * - W1C
     - Returns the stored value
     - Each bit written as 1 is cleared
   * - WO
     - Returns 0
     - Performs the action given in the register's description

Bits outside every field read as 0 and ignore writes. An access ends with
PSLVERR, and a write then changes nothing, in the following cases: the
address is not word aligned, the address is in no register, the write goes to
an RO or RC register, a write is refused by a rule of section 6.5 or 6.6, or
tmb_spec_tx answers a template access with an error. A read that ends with
PSLVERR returns 0.

6.2 Address map
---------------

The address space is divided into the regions below. Every address outside
the listed registers of a region is unmapped. In a build with fewer than 64
sessions, the session, template descriptor and template payload blocks of
every session number at or above the session count are unmapped too.

.. list-table::
   :header-rows: 1

   * - Region
     - Addresses
     - Contents
   * - Global
     - 0x0000-0x01FF
     - Identification, configuration, interrupt and LFSR (section 6.3)
   * - Statistics
     - 0x0200-0x0327
     - 37 counters of 64 bits, low word then high word (section 6.4)
   * - Session
     - 0x1000-0x1FFF
     - 64 blocks of 64 bytes at 0x1000 + 64*s (section 6.5)
   * - Template descriptor
     - 0x4000-0x7FFF
     - 256 blocks of 64 bytes at 0x4000 + 64*(4*s + t) (section 6.6)
   * - Template payload
     - 0x8000-0xFFFF
     - 256 blocks of 128 bytes at 0x8000 + 128*(4*s + t) (section 6.7)

6.3 Global registers
--------------------

The global registers are listed below. Reset values are for the whole
register. Times in ticks count periods of TICK.CYCLES clock cycles, which is
10 microseconds (3,906 cycles) after reset. A TICK.CYCLES value below 128 is
taken as 128, so a tick is never shorter than 128 cycles.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Type
     - Reset
     - Contents
   * - 0x0000
     - ID
     - RO
     - 0x544D0100
     - Block identification
   * - 0x0004
     - CTRL
     - RW
     - 0x00000000
     - Pause mode, DSCP rewrite, urgency class of control frames
   * - 0x0008
     - LOCAL_MAC_LO
     - RW
     - 0x00000000
     - Local MAC address bits 31:0
   * - 0x000C
     - LOCAL_MAC_HI
     - RW
     - 0x00000000
     - Local MAC address bits 47:32
   * - 0x0010
     - LOCAL_IP
     - RW
     - 0x00000000
     - Local IPv4 address
   * - 0x0014
     - PORT_BASE
     - RW
     - 0x0000C000
     - Base of the ephemeral local ports
   * - 0x0018
     - MSS
     - RW
     - 0x000705B4
     - Advertised MSS and window scale
   * - 0x001C
     - RCV_WINDOW
     - RW
     - 0x0000FFFF
     - Advertised window field
   * - 0x0020
     - TICK
     - RW
     - 0x00000F42
     - Timer tick length
   * - 0x0024
     - RTO_INIT
     - RW
     - 0x000186A0
     - Initial retransmission timeout
   * - 0x0028
     - RTO_MIN
     - RW
     - 0x00004E20
     - Lower bound of the retransmission timeout
   * - 0x002C
     - RTO_MAX
     - RW
     - 0x085B8D80
     - Upper bound of the retransmission timeout, backoff limit
   * - 0x0030
     - DELACK
     - RW
     - 0x02000FA0
     - Delayed ACK time and segment count
   * - 0x0034
     - KEEPALIVE
     - RW
     - 0x09000000
     - Keepalive idle time and probe limit
   * - 0x0038
     - PERSIST
     - RW
     - 0x00004E20
     - Persist timer interval
   * - 0x003C
     - TIME_WAIT
     - RW
     - 0x005B8D80
     - TIME_WAIT duration
   * - 0x0040
     - STALE
     - RW
     - 0x00000000
     - Bound on the wait of a queued order context
   * - 0x0044
     - PAUSE
     - RW
     - 0x0000FFFF
     - Quanta sent in XOFF frames
   * - 0x0048
     - PAUSE_MARKS
     - RW
     - 0x006000A0
     - Ingress buffer marks for XOFF and XON
   * - 0x0050
     - IRQ_STATUS
     - W1C
     - 0x00000000
     - Interrupt causes (section 7)
   * - 0x0054
     - IRQ_ENABLE
     - RW
     - 0x00000000
     - Interrupt enables (section 7)
   * - 0x0058
     - SESS_EVENT
     - RC
     - 0x80000000
     - Oldest session event, removed by the read (section 7)
   * - 0x0060 + 4*c
     - URGENCY[c]
     - RW
     - c
     - Tag and DSCP values of urgency class c, for c = 0 to 7
   * - 0x0080 + 8*b
     - BUCKET_RATE[b]
     - RW
     - 0x00000000
     - Token rate of bucket b (0 RETX, 1 CTRL, 2 HOST)
   * - 0x0084 + 8*b
     - BUCKET_BURST[b]
     - RW
     - 0x00000000
     - Token depth of bucket b
   * - 0x00A0
     - LFSR_LO
     - RC
     - 0x00000000
     - LFSR state bits 31:0, latches bits 63:32
   * - 0x00A4
     - LFSR_HI
     - RO
     - 0x00000000
     - LFSR state bits 63:32 latched by the last LFSR_LO read
   * - 0x00B0
     - SUBNET_MASK
     - RW
     - 0x00000000
     - Mask of the local subnet (section 11.3.2)
   * - 0x00B4
     - GATEWAY
     - RW
     - 0x00000000
     - IPv4 address of the gateway (section 11.3.2)
   * - 0x00B8
     - ARP_RETRY
     - RW
     - 0x00030064
     - Interval and count of ARP request retries
   * - 0x00BC
     - ARP_LIFETIME
     - RW
     - 0x005B8D80
     - Lifetime of an ARP cache entry
   * - 0x00C0
     - ARP_REFRESH
     - RW
     - 0x004C4B40
     - Age at which an ARP cache entry in use is refreshed

The fields of the global registers are listed below. Every field not named
RO is RW.

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Reset
     - Meaning
   * - CTRL
     - 1:0
     - PAUSE_MODE
     - 0
     - 0 pause off, 1 802.3x, 2 802.1Qbb. Value 3 is reserved and acts as 0
   * - CTRL
     - 4
     - DSCP_EN
     - 0
     - 1 rewrites the DSCP of transmitted IPv4 frames from the urgency
       table. Each frame takes the bit with its URGENCY entry (section 6.5).
       A frame is IPv4 when the EtherType after the tags that tmb_tag
       inserts (bytes 12 and 13 of the frame as built) is 0x0800, whatever
       follows
   * - CTRL
     - 10:8
     - CTRL_URGENCY
     - 0
     - Urgency class of ARP and ICMP frames
   * - LOCAL_MAC_LO, LOCAL_MAC_HI
     - 31:0, 15:0
     - MAC
     - 0
     - Local MAC address. Bits 47:40 are the first octet on the wire
   * - LOCAL_IP
     - 31:0
     - IP
     - 0
     - Local IPv4 address. Bits 31:24 are the first octet on the wire
   * - PORT_BASE
     - 15:0
     - BASE
     - 0xC000
     - An ephemeral local port is BASE plus 14 LFSR sample bits
   * - MSS
     - 15:0
     - MSS
     - 1460
     - MSS option value sent in a SYN
   * - MSS
     - 19:16
     - WSCALE
     - 7
     - Window scale option value sent in a SYN (0 to 14)
   * - RCV_WINDOW
     - 15:0
     - WINDOW
     - 0xFFFF
     - Window field of every transmitted segment
   * - TICK
     - 15:0
     - CYCLES
     - 3906
     - Clock cycles per timer tick, at least 128
   * - RTO_INIT
     - 23:0
     - TICKS
     - 100000
     - RTO before the first RTT sample (1 s)
   * - RTO_MIN
     - 23:0
     - TICKS
     - 20000
     - Smallest RTO (200 ms)
   * - RTO_MAX
     - 23:0
     - TICKS
     - 6000000
     - Largest RTO, also after backoff (60 s)
   * - RTO_MAX
     - 27:24
     - BACKOFF_LIMIT
     - 8
     - Consecutive expiries after which the session is reset
   * - DELACK
     - 23:0
     - TICKS
     - 4000
     - Longest delay of a delayed ACK (40 ms)
   * - DELACK
     - 27:24
     - SEGS
     - 2
     - In-order segments after which a delayed ACK is sent at once
   * - KEEPALIVE
     - 23:0
     - TICKS
     - 0
     - Idle time before a keepalive probe, and interval of the probes.
       0 disables keepalive
   * - KEEPALIVE
     - 27:24
     - PROBES
     - 9
     - Unanswered probes after which the session is reset (section
       10.5.4). 0 sets no limit
   * - PERSIST
     - 23:0
     - TICKS
     - 20000
     - Interval of zero-window probes (200 ms)
   * - TIME_WAIT
     - 23:0
     - TICKS
     - 6000000
     - Duration of TIME_WAIT (60 s)
   * - STALE
     - 15:0
     - CYCLES
     - 0
     - Cycles after admission at which an order context that has not
       started is aborted (STALE). 0 disables the bound
   * - PAUSE
     - 15:0
     - QUANTA
     - 0xFFFF
     - Pause quanta of XOFF frames. XON frames carry 0
   * - PAUSE_MARKS
     - 12:0
     - XOFF
     - 160
     - Ingress buffer use, in units of 32 bytes, at or above which XOFF is
       sent
   * - PAUSE_MARKS
     - 28:16
     - XON
     - 96
     - Ingress buffer use, in units of 32 bytes, at or below which XON is
       sent
   * - URGENCY[c]
     - 2:0
     - PCP
     - c
     - PCP of the frames of class c, in their tags and as the priority whose
       pause holds them (section 6.5)
   * - URGENCY[c]
     - 3
     - DEI
     - 0
     - DEI of tags inserted for class c
   * - URGENCY[c]
     - 13:8
     - DSCP
     - 0
     - DSCP written into IPv4 frames of class c when DSCP_EN is 1
   * - BUCKET_RATE[b]
     - 31:0
     - RATE
     - 0
     - Bytes per cycle in 16.16 fixed point. 0 disables the bucket
       (no limit)
   * - BUCKET_BURST[b]
     - 15:0
     - BYTES
     - 0
     - Largest token count in bytes
   * - LFSR_LO
     - 31:0
     - STATE (RO)
     - 0
     - LFSR state bits 31:0
   * - LFSR_HI
     - 31:0
     - STATE (RO)
     - 0
     - Latched LFSR state bits 63:32
   * - SESS_EVENT
     - 5:0
     - SESSION (RO)
     - 0
     - Session of the event
   * - SESS_EVENT
     - 8, 9, 10, 11, 12, 13
     - ESTABLISHED, CLOSED, RESET_RCVD, TIMEOUT, ARP_FAILED, KEEPALIVE (RO)
     - 0
     - Kind of the event, one bit each, as the IRQ_STATUS bits of section 7
   * - SESS_EVENT
     - 31
     - EMPTY (RO)
     - 1
     - The queue was empty and the other bits are 0
   * - SUBNET_MASK
     - 31:0
     - MASK
     - 0
     - Bits set here must match between LOCAL_IP and PEER_IP for a peer to
       be its own next hop
   * - GATEWAY
     - 31:0
     - IP
     - 0
     - Next hop of every peer off the local subnet
   * - ARP_RETRY
     - 15:0
     - INTERVAL
     - 100
     - Ticks between requests for one entry, and from the last request to
       the failure (1 ms). 0 acts as 1
   * - ARP_RETRY
     - 19:16
     - COUNT
     - 3
     - Requests sent after the first before a resolution fails or a refresh
       gives up
   * - ARP_LIFETIME
     - 23:0
     - TICKS
     - 6000000
     - Ticks from its last confirmation after which a resolved entry
       expires (60 s)
   * - ARP_REFRESH
     - 23:0
     - TICKS
     - 5000000
     - Ticks from its last confirmation after which a resolved entry in use
       starts a refresh (50 s)

A read of LFSR_LO returns bits 31:0 of the LFSR state as it is in the first
cycle of the transfer, which is the setup cycle (``psel`` high, ``penable``
low). Bits 63:32 of the same cycle's state are latched and returned by every
later read of LFSR_HI, until the next read of LFSR_LO. The latch is 0 after
reset.

A class whose bucket has a RATE other than 0 starts a frame while the bucket
holds more than 0 tokens. One cycle after the grant the bucket is charged the
frame's length after tagging, without FCS, which can take the count below 0.
The count gains RATE every cycle and saturates at BURST. The tokens are 0
after reset, so with BURST 0 and a non-zero RATE the class never starts.

6.4 Statistics counters
-----------------------

Each counter is 64 bits wide, starts at 0 after reset and counts by one for
every event pulse of its unit. Counters never wrap in practice and can't be
written. Counter i has its low word at 0x0200 + 8*i and its high word at
0x0204 + 8*i. A read of a low word returns bits 31:0 of the counter and, in
the same cycle, copies bits 63:32 into a holding register shared by all
counters. A read of any high word returns the holding register, so software
reads the low word and then the high word of the same counter, with no other
low-word read in between. An event is visible in a counter read that starts
two cycles after the event's pulse or later. The holding register is 0 after
reset. Both words are RC, so a write returns PSLVERR.

The counters are listed below.

.. list-table::
   :header-rows: 1

   * - Index
     - Name
     - Counts
   * - 0
     - TX_FRAMES
     - Frames sent on XGMII TX with a good FCS
   * - 1
     - TX_SPEC_FRAMES
     - Order frames started on XGMII TX
   * - 2
     - TX_ABORTED
     - Order frames ended on XGMII TX with /E/ and a bad FCS
   * - 3
     - TX_PAUSE
     - Pause frames sent
   * - 4
     - RX_FRAMES
     - Frames received with a good FCS
   * - 5
     - RX_FCS_ERR
     - Received frames dropped for a bad FCS
   * - 6
     - RX_ERR_CHAR
     - Received frames dropped for /E/ or an error character
   * - 7
     - RX_RUNT
     - Received frames shorter than 64 bytes
   * - 8
     - RX_OVERSIZE
     - Received frames longer than the largest frame
   * - 9
     - RX_PAUSE
     - Pause frames received
   * - 10
     - RX_IP_CSUM
     - Received frames dropped for a bad IPv4 header checksum
   * - 11
     - RX_TCP_CSUM
     - Received segments dropped for a bad TCP checksum
   * - 12
     - RX_NOT_IPV4
     - Received IPv4 frames dropped for a malformed or truncated IPv4 or TCP
       header
   * - 13
     - RX_INGRESS_DROP
     - Received frames dropped because the ingress buffer was full
   * - 14
     - RX_HOST_DROP
     - Raw frames dropped because the host receive FIFO was full
   * - 15
     - RX_CTL_DROP
     - ARP and ICMP frames dropped because tmb_ctl_proto was busy
   * - 16
     - RX_CAM_MISS
     - TCP segments for the local address that match no session
   * - 17
     - RX_SEGMENTS
     - Segments passed to tmb_tcp_rx
   * - 18
     - RX_UNACCEPTABLE
     - Segments that failed the acceptability test
   * - 19
     - RX_REORDER_DROP
     - Out-of-order segments dropped because the reorder buffer was full
   * - 20
     - RX_OUT_OF_ORDER
     - Out-of-order segments stored in the reorder buffer
   * - 21
     - ORD_ACCEPTED
     - Order requests accepted
   * - 22
     - ORD_REFUSED
     - Order requests refused
   * - 23
     - ORD_COMMITTED
     - Orders ended with code COMMITTED
   * - 24
     - ORD_ABORTED
     - Orders ended with any other code
   * - 25
     - RETX_FAST
     - Fast retransmits
   * - 26
     - RETX_TIMEOUT
     - Retransmission timer expiries
   * - 27
     - RETX_FRAMES
     - Retransmitted frames sent
   * - 28
     - ACKS_SENT
     - Pure ACKs sent
   * - 29
     - DUP_ACKS_SENT
     - Duplicate ACKs sent
   * - 30
     - RST_RCVD
     - Accepted RST segments
   * - 31
     - RST_SENT
     - RST segments sent
   * - 32
     - HOST_TX_DROP
     - Raw host frames dropped for their length (section 4.2)
   * - 33
     - ARP_REPLIES
     - ARP replies sent
   * - 34
     - ICMP_REPLIES
     - ICMP echo replies sent
   * - 35
     - RX_PAYLOAD_DROP
     - Received segments whose payload was discarded by tmb_tcp_rx
   * - 36
     - ICMP_UNANSWERED
     - Echo requests dropped unanswered for an incomplete source route or
       an option in error (section 11.4.6)

6.5 Session registers
---------------------

Session s has a block of registers at 0x1000 + 64*s. Offsets 0x30 to 0x3C of
each block are unmapped. A session is idle when its mirrored state is CLOSED
and no OPEN command for it is waiting to reach the mirror, which includes an
OPEN that waits for its next hop (section 11.3.4). The registers are
listed below with their offsets inside the block.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Reset
     - Contents
   * - 0x00
     - PEER_MAC_LO
     - RW
     - 0x00000000
     - Next-hop MAC address bits 31:0
   * - 0x04
     - PEER_MAC_HI
     - RW
     - 0x00000000
     - Next-hop MAC address bits 47:32
   * - 0x08
     - PEER_IP
     - RW when idle
     - 0x00000000
     - Peer IPv4 address, bits 31:24 first on the wire
   * - 0x0C
     - PORTS
     - RW when idle
     - 0x00000000
     - Peer port and local port
   * - 0x10
     - VLAN
     - RW
     - 0x00000000
     - Tag mode, VID and S-VID of the session's frames
   * - 0x14
     - MODE
     - RW
     - 0x00000007
     - Speculation, options, ARP mode and urgency class
   * - 0x18
     - CMD
     - WO
     - 0x00000000
     - Connection command
   * - 0x1C
     - STATE
     - RO
     - 0x00000000
     - Connection state and epoch
   * - 0x20
     - SND_UNA
     - RO
     - 0x00000000
     - Oldest unacknowledged sequence number
   * - 0x24
     - SND_MAX
     - RO
     - 0x00000000
     - Highest sequence number sent plus one
   * - 0x28
     - RCV_NXT
     - RO
     - 0x00000000
     - Next expected receive sequence number
   * - 0x2C
     - CREDIT
     - RO
     - 0x00000000
     - Window credit for admission

The reset values of STATE, SND_UNA, SND_MAX, RCV_NXT, CREDIT and
PORTS.LOCAL_PORT are those of the mirrors, which reset to 0. The fields are
listed below.

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Type
     - Reset
     - Meaning
   * - PEER_MAC_LO, PEER_MAC_HI
     - 31:0, 15:0
     - MAC
     - RW
     - 0
     - Destination MAC of the session's frames. Written by the block when
       the session is in ARP mode (section 11.3.4)
   * - PEER_IP
     - 31:0
     - IP
     - RW
     - 0
     - Peer IPv4 address
   * - PORTS
     - 15:0
     - PEER_PORT
     - RW
     - 0
     - Peer TCP port
   * - PORTS
     - 31:16
     - LOCAL_PORT
     - RO
     - 0
     - Local TCP port chosen at the last open
   * - VLAN
     - 11:0
     - VID
     - RW
     - 0
     - VID of the C-tag
   * - VLAN
     - 27:16
     - SVID
     - RW
     - 0
     - VID of the S-tag
   * - VLAN
     - 29:28
     - TAG_MODE
     - RW
     - 0
     - 0 untagged, 1 802.1Q C-tag, 2 802.1ad S-tag and C-tag. 3 is reserved
       and acts as 0
   * - MODE
     - 0
     - SPEC_EN
     - RW
     - 1
     - 1 starts an order frame at admission, 0 starts it at its commit
   * - MODE
     - 1
     - TS_EN
     - RW
     - 1
     - Offer the timestamp option in the SYN
   * - MODE
     - 2
     - WS_EN
     - RW
     - 1
     - Offer the window scale option in the SYN
   * - MODE
     - 4
     - ARP_EN
     - RW
     - 0
     - 0 uses PEER_MAC as written, 1 resolves the next hop by ARP at each
       open (section 11.3)
   * - MODE
     - 10:8
     - URGENCY
     - RW
     - 0
     - Urgency class of the session's control and retransmitted frames
   * - CMD
     - 1:0
     - OP
     - WO
     - 0
     - 0 OPEN, 1 CLOSE, 2 RESET
   * - STATE
     - 3:0
     - STATE
     - RO
     - 0
     - 0 CLOSED, 1 SYN_SENT, 2 ESTABLISHED, 3 FIN_WAIT_1, 4 FIN_WAIT_2,
       5 CLOSING, 6 TIME_WAIT, 7 CLOSE_WAIT, 8 LAST_ACK
   * - STATE
     - 8
     - FIN_RCVD
     - RO
     - 0
     - The peer's FIN has been received
   * - STATE
     - 31:16
     - EPOCH
     - RO
     - 0
     - Count of opens of the session
   * - SND_UNA, SND_MAX, RCV_NXT
     - 31:0
     - SEQ
     - RO
     - 0
     - Sequence numbers from the mirrors
   * - CREDIT
     - 31:0
     - BYTES
     - RO
     - 0
     - Smaller of the peer window and cwnd, less the bytes in flight

A write to PEER_IP or PORTS of a session that is not idle returns PSLVERR,
because the 4-tuple of an open session must not change. PEER_MAC, VLAN and
MODE can be written at any time. A configuration write takes effect at the
clock edge that ends its last access cycle (section 6.1), which is two cycles
after its setup cycle. tmb_host sends the session's new configuration to
every unit in that cycle and in no other. An order frame uses the values in
force in the cycle O in which its frame is offered to the scheduler, and
keeps them whole for its tags, header, length, checksums and decision
deadline D. Its LOCAL_MAC, LOCAL_IP and RCV_WINDOW are also those of cycle
O. On an idle port O is the cycle after the request, so an order
whose request transfers in the last access cycle of the write or later uses
the new values, and an earlier order the old ones. An order that waits behind another order frame
is offered in the cycle in which the last beat of that frame leaves the unit
(cycle S' + ceil(L' / 8) - 1, where S' is the grant and L' the length before
tagging of the frame ahead, at least 60), or in the first later cycle in which
the start order names it in that cycle and the cycle before (section 3.4). When the frame ahead leaves
the unit before its last beat, O is the cycle after the one in which its
abort reaches the scheduler: the cycle of an abort decision or of a change of
template in S' or S'+1, and the cycle after a late field or after a STALE,
CLOSED or WINDOW condition is met (section 3.6). Aborts of several orders in
one cycle all reach the scheduler in that cycle. An order with speculation off
is offered at the earliest two cycles after its commit. Between O and the
grant the frame can wait for a frame of another class or for a pause, and
writes in that time do not reach it. An order whose frame was withdrawn by a
change of template uses the values in force when its new frame is offered.
A retransmitted or control frame uses the values of the cycle in which
its build starts, which section 11.1 bounds by cycles at the ports. Every
frame carries one configuration throughout. SPEC_EN is
taken by an order at its admission, as it stands after the clock edge that
ends the cycle R of the order's request transfer. A write of MODE whose last
access cycle is R or earlier therefore decides the order, and a write whose
last access cycle is R+1 or later does not. A change of template keeps the
setting taken at admission. TS_EN and WS_EN are used when the SYN is built, so
a change applies at the next open.

The PCP, DEI and DSCP of a frame are the URGENCY entry (section 6.3) of the
frame's class as it stands in one cycle, which depends on the source as
listed below. MODE.URGENCY and CTRL_URGENCY are read in the same cycle, and
DSCP_EN is taken in the same cycle as the URGENCY entry. The frame keeps
these values to the wire, so a later write of URGENCY or CTRL changes neither
its tags, its DSCP, whether its DSCP is rewritten nor the priority whose pause
holds it.

.. list-table::
   :header-rows: 1

   * - Source
     - Class
     - URGENCY entry of the cycle
   * - Order frame
     - urgency of the request
     - O, the cycle in which the frame is offered. A write of URGENCY whose
       last access cycle is O-1 applies to the frame, and one whose last
       access cycle is O does not
   * - Retransmitted frame (section 11.1)
     - MODE.URGENCY
     - The cycle after the request is accepted, in which the range is
       clipped and the addresses are taken
   * - Control segment (section 10.3)
     - MODE.URGENCY
     - The cycle in which its build starts, in which its sequence numbers
       and addresses are also taken
   * - ARP request (section 11.3.6)
     - CTRL_URGENCY
     - The cycle in which its build starts, when LOCAL_MAC and LOCAL_IP are
       also taken, at least three cycles before it is offered to the
       scheduler
   * - ARP or ICMP echo reply (section 11.5)
     - CTRL_URGENCY
     - The cycle in which it leaves the head of the reply queue to be sent, at
       least two cycles before it is offered to the scheduler
   * - Host frame (section 4.2)
     - urgency of ``htx_tuser``
     - The cycle in which its first beat enters the four-beat output buffer
       of the host FIFO, at least one cycle before it is offered to the
       scheduler

A write to CMD sends its command to tmb_tcp_state and completes when the
command has been taken. The command is offered from the second access cycle
on, and the write completes in the cycle after the one in which
tmb_tcp_state takes it. An OPEN to a session with MODE.ARP_EN set is the
exception. It completes when the next-hop lookup has been taken, and the
command reaches tmb_tcp_state after the resolution (section 11.3.4). The write returns PSLVERR, and no command is sent,
when OP is 3, when OP is OPEN and the session is not idle, or when OP is
CLOSE or RESET and the session is idle. OPEN starts an active open to the
configured peer, CLOSE starts an orderly close after every committed order,
and RESET sends a RST and closes the session at once. A RESET that is taken
also ends the wait of an earlier OPEN, so a session can't stay locked.

6.6 Template descriptors
------------------------

Template t (0 to 3) of session s has a descriptor block at
0x4000 + 64*(4*s + t). Its words are held by tmb_spec_tx, and every access to
the block is passed to it. The words are listed below.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Reset
     - Contents
   * - 0x00
     - CTRL
     - RW
     - 0x00000000
     - Bit 0 VALID. Writing 1 publishes the template, writing 0 retracts it
   * - 0x04
     - LAYOUT
     - RW
     - Not reset
     - Payload length, checksum mode, compensation offset, field enables
   * - 0x08 + 4*i
     - FIELD[i]
     - RW
     - Not reset
     - Late field i, for i = 0 to 7
   * - 0x28
     - SUM
     - RO
     - Not reset
     - Bits 15:0 hold the one's-complement sum of the payload
   * - 0x2C
     - IN_USE
     - RO
     - 0x00000000
     - Bits 2:0 count the live orders admitted with this template
   * - 0x30-0x3C
     - (none)
     - Unmapped
     -
     -

The fields of LAYOUT and FIELD[i] are listed below. Offsets count bytes from
the first payload byte of the template.

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Meaning
   * - LAYOUT
     - 7:0
     - LEN
     - Payload length in bytes, 1 to 128
   * - LAYOUT
     - 8
     - CSUM_MODE
     - 0 in-time, 1 compensation
   * - LAYOUT
     - 22:16
     - COMP_OFFSET
     - Offset of the 16-bit compensation field (compensation mode only)
   * - LAYOUT
     - 31:24
     - FIELD_EN
     - Bit i enables late field i
   * - FIELD[i]
     - 6:0
     - OFFSET
     - Offset of the field's first byte
   * - FIELD[i]
     - 10:8
     - LEN_M1
     - Field length in bytes, less one (1 to 8 bytes)

Publishing (writing 1 to VALID) makes tmb_spec_tx check the layout and
compute SUM over LEN payload bytes, taken as 16-bit big-endian words with a
final odd byte padded with zero. The write completes when both are done. The
layout is good when every rule below holds. Otherwise the write returns
PSLVERR and VALID stays 0.

* LEN is 1 to 128.
* Every enabled field ends within the payload (OFFSET + LEN_M1 + 1 is at most
  LEN).
* No two enabled fields share a byte.
* In compensation mode, COMP_OFFSET is even, COMP_OFFSET + 2 is at most LEN,
  and COMP_OFFSET is at or after the end of every enabled field.

A write to LAYOUT, FIELD[i] or the template's payload returns PSLVERR while
VALID is 1 or IN_USE is not 0. Software therefore retracts the template,
waits for IN_USE to read 0, writes, and publishes again. A retract is taken
at any time. Orders already admitted keep the descriptor latched at their
admission, and later requests for the template are refused (TEMPLATE).
Writing 1 to VALID of a valid template checks and sums again and leaves it
valid. Writes to SUM and IN_USE return PSLVERR. VALID resets to 0 and IN_USE
to 0. The other words and the payload keep their contents through reset.
After power-up every bit of them, reserved bits included, is undefined until
it is written (SUM until the template is published).

Every template access, to a descriptor word or a payload word and publishing
included, completes with at most 40 wait states. ``pready`` is therefore high
no later than 40 cycles after the first cycle of the access phase. The bound
holds whatever the traffic on the order channels, a request in every cycle
included, and order requests keep their timing of section 3.2 while the
access runs.

6.7 Template payloads
---------------------

Template t of session s has 128 payload bytes at 0x8000 + 128*(4*s + t), as
32 words. Payload byte 4*w + i is bits 8*i+7:8*i of word w, which is the byte
order of a late field's value and of the 64-bit data path (lane 0 first on the
wire). Every access is passed to tmb_spec_tx. A payload word can be read at
any time. A write follows the rule of section 6.6.

7 Interrupt
===========

``irq`` is high in every cycle in which a bit is set in both IRQ_STATUS and
IRQ_ENABLE. tmb_tcp_state reports connection events for a session, the ARP
resolver reports failed opens, and each event sets the matching status bits
one cycle after it arrives. An ARP_FAILED event and a connection event of one
cycle are both queued, the connection event first. The status
bits are listed below.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - 0
     - ESTABLISHED
     - A session reached ESTABLISHED
   * - 1
     - CLOSED
     - A session returned to CLOSED
   * - 2
     - RESET_RCVD
     - A session was closed by a RST from the peer
   * - 3
     - TIMEOUT
     - A session was reset after the retransmission backoff limit
   * - 4
     - EVENT_OVERFLOW
     - An event arrived while the event queue was full
   * - 5
     - ARP_FAILED
     - The open of a session failed because its next hop was not resolved
       (section 11.3.4)
   * - 6
     - KEEPALIVE
     - A session was reset after unanswered keepalive probes (section
       10.5.4)

Every event is also written to a queue of 64 entries, read through
SESS_EVENT. A read returns the oldest event and removes it. When the queue is
empty, the read returns 0x80000000 and removes nothing. An event that finds
the queue full is lost from the queue and sets EVENT_OVERFLOW, but still sets
its status bits. Software normally clears the status bits it has seen, then
reads SESS_EVENT until it returns the empty value.

8 Reset
=======

rst_n is asserted asynchronously and released inside the block through a
two-stage synchronizer. The internal reset ends at the second rising edge of
clk after rst_n rises, and the cycle after that edge is the first cycle after
reset. In this section the first cycle after reset is called cycle 1.

While the internal reset is asserted, every ``tready`` output, ``pready``,
``ord_sts_tvalid``, ``rxp_tvalid``, ``hrx_tvalid`` and ``irq`` are low, and
XGMII TX carries idle characters. A frame that was on XGMII TX is cut and
never ends with /T/, so the link partner discards it. An APB transfer in
progress is abandoned with no response, and the master must start it again.

Reset returns every register of section 6 to its reset value, every session
to CLOSED, every counter to 0 and every order context to free, and empties
every FIFO and queue. Frames in the host FIFOs, order frames in flight and
unacknowledged bytes in the retransmit buffer are lost. No status event is
sent for an order that was live. The template and payload RAMs keep their
contents, but every template is invalid until it is published again. The LFSR
restarts from its reset value.

The per-session tables are register files, whose contents are not reset.
After every reset each table writes its reset value into its entries, one
entry per cycle, in cycles 1 to N, where N is the number of sessions (64, or
8 in a build with 8 sessions). This is the reset sweep. During the sweep
``ord_req_tready`` and ``pready`` stay low. Every other port, the output
streams rxp and hrx included, behaves as after the sweep. The first cycle in
which each input port takes a transfer is listed below.

.. list-table::
   :header-rows: 1

   * - Port
     - First cycle of a transfer
   * - ord_req (``ord_req_tready``)
     - N + 1 (cycle 65, or 9 with 8 sessions)
   * - APB (``pready``)
     - Setup cycle N + 1, so ``pready`` is high no earlier than cycle N + 3
   * - ord_fld, ord_dec, htx
     - 2
   * - XGMII RX
     - 1

An APB transfer whose setup cycle falls in the sweep is held with ``pready``
low. It completes as a transfer with the same address whose setup cycle is
cycle N + 1 would, with the wait states of section 6.1 counted from that
cycle, so a write of a session register has ``pready`` high in cycle N + 3
and a read of a session register in cycle N + 4. The bound of section 6.6
holds for a template access counted from cycle N + 2 in the same way. A
request held on ord_req during the sweep transfers in cycle N + 1 and is
answered as any request in that cycle (no session is ESTABLISHED, so it is
refused NOT_EST).

A frame on XGMII RX during the sweep is received and handled as usual. No
session can be open in the sweep, because no CMD write can reach the block,
so the frame matches no session and goes wherever section 12.3.2 sends a frame
of no session (hrx, or tmb_ctl_proto for ARP and ICMP echo).

9 Concurrency
=============

Where two requests meet on one address or resource, the outcome is given
below. Where a case is not listed, the requests touch different state and
their order is free.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Two decisions for one order tag
     - As in section 3.4. An abort wins over an earlier commit up to the
       decision deadline, and a second commit is ignored
   * - A late field and an abort for one tag in one cycle
     - The frame is aborted and the field is ignored (section 3.4)
   * - An abort in the cycle of the TCP checksum beat
     - An ordinary abort (section 3.4)
   * - A change of template and a request in one cycle
     - The request is admitted first and the change enters in the next
       cycle (section 3.5)
   * - A waiting change of template and a request in one cycle
     - The change enters and the request is refused with code CHANGE
       (section 3.5)
   * - A request in the cycle in which a waiting change would enter, when
       the order has ended meanwhile
     - The change does not enter and the request takes the ordinary checks
       (section 3.5)
   * - A change of template in the cycle of the grant or the next one
     - The frame is withdrawn before /S/ and built again from the new
       template (section 3.5)
   * - A late field and a change of template in one cycle for one tag
     - The change is taken and the field is ignored (section 3.5)
   * - A late field while a change of template waits
     - The order ends with end code TEMPLATE (section 3.5)
   * - STALE, CLOSED or WINDOW in the cycle of the grant
     - The abort wins and nothing reaches XGMII (section 3.6)
   * - STALE, CLOSED or WINDOW and a change of template for one order
     - The order ends with the condition's code, not TEMPLATE (section 3.5)
   * - An APB write to a template that is valid or in use
     - PSLVERR and no change (section 6.6). A request admitted in the same
       cycle uses the template as it was
   * - An APB template access and order requests, up to one in every cycle
     - Both proceed. Each request is answered in cycle 2 (section 3.2), and
       the access completes within the bound of section 6.6
   * - A retransmit read and a capture write on one retransmit bank in one
       cycle
     - The capture write is performed and the read waits for a later
       cycle. The retransmit frame is not stalled on the wire
   * - Two events for one TCB entry
     - The later event waits until the earlier one has been written back,
       so each sees the other's result. Segments are taken before order
       outcomes, timer expiries, host commands and ARP results, so a commit
       waits for the segments that reach tmb_tcp_state before it enters,
       within the bound of section 10.4.5
   * - An APB write to the configuration of an open session
     - PSLVERR for PEER_IP and PORTS, applied for every other register
       (section 6.5)
   * - A host command to a session in the wrong state
     - PSLVERR and no command when the session's idle state does not fit
       the command (section 6.5). A command that passes this check but
       meets a TCB state in which it has no meaning, such as CLOSE after the
       session's FIN, is ignored
   * - A session event in a cycle of a write to IRQ_STATUS
     - The event's bits stay set
   * - A session event in a cycle of a SESS_EVENT read
     - The read returns the oldest event queued before its setup cycle, or
       the empty value, and the new event stays queued
   * - A statistics event in the first cycle of a counter read
     - The read returns the count without that event. An event is visible
       to reads that start two or more cycles after it
   * - A raw received frame that meets a full host receive FIFO
     - The whole frame is dropped and counted, and no later frame is
       affected
   * - An OPEN in ARP mode and an answer for its next hop
     - Learning, lookups and the aging of the ARP cache change it one at a
       time. A lookup after the answer is learned finds the entry resolved,
       and an earlier lookup leaves the session waiting on the entry, which
       the answer then resolves. The OPEN reaches tmb_tcp_state exactly
       once either way (section 11.3.4)
   * - Two OPENs in ARP mode with one next hop and one VLAN
     - The first lookup takes the entry and the second waits on it. One
       series of requests is sent, and both opens proceed or both fail
       when it ends. Sessions on different VLANs take separate entries and
       send separate requests (section 11.3.3)
   * - A PEER_MAC write by APB and a write of a resolved or changed MAC
       for one session
     - Both are configuration writes, applied one per cycle in the order
       taken, and the later one stands. An APB write is taken in its first
       access cycle and applied in its last. The resolver's write is not
       taken in the first access cycle of an APB write to a session
       register, so a resolver write pending in that cycle is applied in the
       cycle after the APB write
   * - A MAC change or refresh while frames of a bound session are in flight
     - The rules of section 6.5 for configuration writes apply. No frame is
       cut or changed after it was loaded
   * - An OPEN in ARP mode and the failure or expiry of the entry of its
       next hop
     - A lookup made before the entry is freed leaves the session waiting
       on the entry or bound to it, and the failure or expiry then reaches
       the session with the others. A lookup made after finds no entry and
       takes one as a new pending entry for the same address, with a new
       series of requests. No session is left waiting on, or bound to, a
       freed entry
   * - An answer for a pending entry in the cycle in which the entry fails
     - The answer is learned first. The entry is resolved and no open
       fails. An answer learned after the failure finds no entry and
       changes nothing
   * - A CLOSE or RESET and the ARP_FAILED event of one session
     - An event already due is still queued. The session is idle after
       either

10 Connection Rules
===================

10.1 Scope
----------

This section specifies the connection behaviour of tmb_tcp_state as seen at
its ports and on the wire. It is written so that a reference model can
predict every control segment, mirror value, timer command and event from the
inputs alone. Sequence numbers are compared with 32-bit serial arithmetic
throughout (a < b when the 32-bit difference a - b has its top bit set).

In the rules below, a cycle is counted from the first cycle after the
synchronized reset is released, which is cycle 0. A transfer "in cycle c"
means valid and ready are both high in cycle c. SMSS is the session's
``peer_mss`` mirror field. flight is ``snd_max - snd_una`` of the mirror.

The tick count ``ts_now`` starts at 0 in cycle 0 and increments at the end
of every tick of TICK.CYCLES cycles. When TICK.CYCLES holds L from cycle 126
on (written within the first 126 cycles after reset, or never written), the
count in cycle t is floor(t / L), and tick T starts in cycle c(T) = L x T.

10.2 Random numbers
-------------------

10.2.1 LFSR
~~~~~~~~~~~

The LFSR is a 64-bit Fibonacci register with the tap sequence
[64, 45, 31, 14]. Let L(t) be its value in cycle t, which is the value of the
``lfsr_state`` port. Then L(0) = 0x5DEE_CE66_D1CE_4E5B, and in every cycle

   L(t+1) = {L(t)[62:0], L(t)[63] ^ L(t)[44] ^ L(t)[30] ^ L(t)[13]}

The register shifts in every cycle, also while no sample is taken, and
returns to its reset value on every reset.

10.2.2 Samples
~~~~~~~~~~~~~~

A sample is the low 32 bits L(t)[31:0] in the cycle t in which it is taken.
Two samples are at least 64 cycles apart. The first sample after reset may be
taken in any cycle. A sample request that comes sooner than 64 cycles after
the previous sample waits until exactly 64 cycles after it.

10.2.3 4-microsecond counter
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The counter C(t) advances on alternate periods of 1,562 and 1,563 cycles,
starting with the short one, so two ticks take exactly 3,125 cycles (8 us at
390.625 MHz). Its value in cycle t is

   C(t) = floor((2t + 1) / 3125) mod 2^32

10.2.4 Active open draw
~~~~~~~~~~~~~~~~~~~~~~~

An OPEN command transferred in cycle c for a CLOSED session takes its samples
as follows.

1. The port sample is taken in cycle g = max(c + 1, p + 64), where p is the
   cycle of the previous sample. The candidate local port is
   ``glb_cfg.port_base + L(g)[13:0]`` (16-bit sum).
2. The candidate is compared with every session that is not CLOSED (SYN_SENT
   and TIME_WAIT included) whose ``sess_cfg`` peer IP and peer port equal
   those of the opening session. On a match the next port sample is taken in
   cycle g + 64 and the compare is repeated, with g now that cycle.
3. The ISN is L(g+64)[31:0] + C(g+64), taken 64 cycles after the last port
   sample.
4. The timestamp offset is L(g+128)[31:0].

Only one open is in progress at a time. A transferred command waits in a
command register, and ``cmd_ready`` is low for every command while that
register holds one. An OPEN leaves the register in the cycle after its
transfer, and a CLOSE or RESET when it enters the event pipeline, which waits
while an earlier event of its session is in progress. ``cmd_ready`` is also
low for every command while an open is in progress, from the cycle after the
OPEN's transfer until the sixth cycle before the mirror first shows the
session in SYN_SENT. An OPEN for a session that is not CLOSED is transferred
and ignored.

10.3 Control segments
---------------------

10.3.1 Frame format
~~~~~~~~~~~~~~~~~~~

Every control segment uses the order-frame header layout of the interface
specification (section 3.3) with the values below. The frame is untagged,
IPv4 identification is 0 with DF set, TTL is 64, TOS is 0, and a frame
shorter than 60 bytes is padded with zeros after the TCP header. The IP total
length counts the IP and TCP headers only, never the pad. The IP header checksum and the TCP checksum
are complete when the frame is offered. ``ctrl_desc`` carries the session's
``urgency``, ``tag_mode``, ``vid`` and ``svid`` from ``sess_cfg``, and
``len`` is the padded frame length. TSval is ``ts_now + ts_offset`` at the
time the frame is built. The window field is always ``glb_cfg.rcv_window``.

The segment kinds are listed in the following table. fin is 1 once the
session has been served with a FIN of the connection (section 10.3.2), and it
keeps that value after the session closes until the next OPEN. An ACK or
duplicate ACK is never served while a FIN request of its session is pending,
so for these fin is 1 from the write-back that requests the FIN.

.. list-table::
   :header-rows: 1

   * - Kind
     - Flags
     - Sequence
     - Acknowledgment
     - Options
   * - SYN
     - SYN
     - ISN
     - 0
     - MSS (glb_cfg.mss); NOP, WS (glb_cfg.wscale) when sess_cfg.ws_en;
       NOP, NOP, TS (TSval, 0) when sess_cfg.ts_en
   * - ACK and duplicate ACK
     - ACK
     - snd_max + fin
     - rcv_nxt
     - NOP, NOP, TS (TSval, ts_recent) when ts_ok
   * - FIN
     - FIN, ACK
     - snd_max
     - rcv_nxt
     - as ACK
   * - Window probe and keepalive
     - ACK
     - snd_una - 1
     - rcv_nxt
     - as ACK
   * - RST
     - RST
     - snd_max + fin
     - 0
     - none

The frame lengths are 60 bytes without options, 66 with timestamps, and 60,
62, 70 or 74 for a SYN.

A frame carries the mirror fields and the ``rx_mirror`` rcv_nxt of its
session as they stand after every ``mirror_wr`` and ``rxm_wr`` write
presented no later than the cycle after the session's pick (section 10.3.2),
and the fin left by every FIN served before it. TSecr follows the rule
below. The write-back that closes a session leaves snd_max and the local port
in the mirror, so an RST requested by that write-back (RESET, the backoff
limit of section 10.5.3 or the keepalive limit of section 10.5.4) carries the
local port and snd_max + fin of the connection it resets, although it is
built after the mirror shows CLOSED. A RESET in FIN_WAIT_1 before its FIN
has been served sends the RST with snd_max, and the FIN is dropped.

TSecr is ts_recent as it stands after every segment of the session that
entered the TCB pipeline no later than the cycle in which the session was
picked (section 10.3.2), whether or not the ``mirror_wr`` of that segment has
come. A segment that updates ts_recent (section 10.4.2) therefore gives its
TSval to the ACK it requests, and to every frame of the session picked from
the cycle of its entry on. A segment that does not update ts_recent (its
TSval is older than ts_recent, it is not accepted, or the session has no
timestamps) leaves TSecr as it was before the segment. Because the pick
comes at the earliest in the cycle after a request is set, the segment that
requests a frame is always among those counted. The segments of a session
enter the pipeline one at a time in their order on ``seg``, and ts_recent
moves only forward within a connection, so the TSecr of the control segments
of one connection does not decrease from one frame to the next.

10.3.2 Requests and coalescing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each session holds request flags for SYN, FIN, RST, ACK and probe, a
duplicate-ACK count (saturating at 15) and a delayed-ACK count. A flag set
while one is pending is merged with it. Sessions with requests are served
round robin. When a session is served, one segment is sent, chosen in this
order: RST, SYN, FIN, duplicate ACK, ACK, probe. A session is picked only
while no other frame is being built, at the earliest in the cycle after its
request flag or count was set, and it is served two cycles after its pick. A served FIN, duplicate ACK,
ACK or probe clears the ACK flag and the delayed-ACK count. A served
duplicate ACK decrements the count, so every requested duplicate ACK is sent
while fewer than 15 are pending. A duplicate request that finds the count at
15 is dropped, and the count stays at 15. A request is pending until its
frame starts to be built, and while the scheduler holds the control frames
two frames (one offered, one complete) are taken out of the counts. No count
width would make the drop impossible: CTRL frames can wait without limit
behind SPEC frames and a pause, and even on an idle link a 66-byte duplicate
ACK takes 11 cycles of the wire while segments can arrive one per 8 cycles.
The peer needs three duplicates to start its fast retransmit.

The duplicate count is cleared when the session is served and rcv_nxt
differs from its value when the first duplicate of the count was requested.
No new frame is started while another is being built, so at most two frames
(one offered, one complete) carry receive state older than the present.

In CLOSED only RST is sent, and in SYN_SENT only SYN and RST. Other requests
of such a session are dropped.

A control frame belongs to the connection it was built for. When a session
closes, its requests are dropped when it is served, except an RST, which is
built from the closed connection (its local port, and snd_max + fin as the
sequence number). Frames built before the close are sent unchanged. An OPEN
of the session takes effect only after every request of the session has
been served, the last beat of every frame built for it has been
transferred, and no retransmission of the session is in progress. A
retransmission is in progress while its request is presented on
``retx_req`` or was transferred in the last two cycles, while ``retx_pin``
is valid for the session, and in the cycle after ``retx_pin`` was last valid
for it. The samples of the OPEN are drawn as
in section 10.2.4 but the mirror shows SYN_SENT only after that. No frame with the local port or sequence
numbers of a closed connection leaves after the session shows SYN_SENT, and
the SYN is the first frame of the new connection. This holds for
retransmitted frames too, because tmb_retx_buf releases the pin only after a
frame's last beat (section 11.1), and a request taken after the reopen finds
no bytes in flight and produces no frame.

10.3.3 ACK requests of segments
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ``ack_req`` field of every transferred segment is acted on at once,
whatever the segment's other contents:

* ACKREQ_NOW sets the ACK flag.
* ACKREQ_DUP increments the duplicate count.
* ACKREQ_DELAYED increments the delayed-ACK count. When the count reaches
  ``glb_cfg.delack_segs`` the ACK flag is set. Otherwise, when the count was
  0, the DELACK timer is armed with ``glb_cfg.delack_ticks``.
* DELACK expiry sets the ACK flag when the delayed-ACK count is not 0.

10.4 Connection state machine
-----------------------------

10.4.1 Open
~~~~~~~~~~~

OPEN (section 10.2.4) moves the session to SYN_SENT and increments ``epoch``.
The mirror then holds ``snd_una = snd_max = ISN + 1``, the new local port and
the timestamp offset, ``peer_mss = min(536, glb_cfg.mss)``, and
``win_credit = 0``. The CAM entry (valid, peer IP and port from
``sess_cfg``, local port) is written on ``cam_wr`` before the SYN is
requested. RETX is armed with ``glb_cfg.rto_init``.

A segment with SYN and ACK whose acknowledgment equals ISN + 1 moves the
session to ESTABLISHED. The ``accepted`` field is not used in SYN_SENT. On
this segment:

* ``peer_mss`` becomes the MSS option (536 when absent), limited to
  ``glb_cfg.mss`` and raised to 64 when smaller.
* The send window scale is min(option, 14) when ``ws_en`` is set and the
  option is present, and 0 otherwise. The SYN-ACK's own window is not
  scaled.
* ``ts_ok`` is set when ``ts_en`` is set and the option is present, and
  ``ts_recent`` takes its TSval.
* cwnd is the RFC 5681 initial window (2 SMSS above 2,190 bytes, 3 SMSS
  above 1,095, else 4 SMSS), ssthresh is 0xFFFF_FFFF.
* ``rx_ctl`` OPEN is sent with rcv_nxt = SEG.SEQ + 1, an ACK is requested
  and ``sess_ev`` reports established.
* An RTT sample is taken (section 10.5.2).

In SYN_SENT an RST with ACK whose acknowledgment equals ISN + 1 closes the
session with reset_rcvd. Other segments are ignored.

10.4.2 ACK processing
~~~~~~~~~~~~~~~~~~~~~

In every state after SYN_SENT, a segment with ``accepted`` clear is ignored
apart from its ACK request and the restart of TIME_WAIT by the peer's
retransmitted FIN (section 10.4.6). An accepted segment refreshes the keepalive idle
time and, when ``ts_ok`` and TSval >= ts_recent, updates ts_recent. The ACK
field is then handled as follows.

* An acknowledgment in [snd_una, snd_max], or snd_max + 1 when a FIN has been
  sent and not yet acknowledged, is acceptable. One above that requests an
  ACK and is otherwise ignored. One below snd_una is ignored.
* The window is taken (shifted by the scale, so up to 2^30 bytes) when
  snd_wl1 < SEG.SEQ, or snd_wl1 = SEG.SEQ and snd_wl2 <= SEG.ACK.
* An acknowledgment above snd_una advances snd_una (to snd_max for the FIN's
  acknowledgment), clears the duplicate count and the backoff count, takes an
  RTT sample where one is due and restarts the RTO (section 10.5.3).
* A duplicate ACK is an accepted segment with ACK, without SYN, FIN or RST
  and without payload, whose acknowledgment equals snd_una and whose scaled
  window equals the current send window, while flight is not 0.

win_credit is min(snd_wnd, cwnd) - flight with a floor of 0. Both credits
are written together with the other mirror fields. For a mirror write
presented on ``mirror_wr`` in cycle t, ring_credit is the smallest value of
4096 - (snd_max - b), with a floor of 0 and the difference taken modulo
2^32, over the bases b below.

* snd_una.
* The start of ``retx_pin`` in cycle t - 2, when that pin is valid for the
  session.
* The seq of a ``retx_req`` of the session presented in cycle t - 1, or
  transferred in cycle t - 3 or t - 2.

The pin of a request transferred in cycle t - 3 to t - 1 appears on
``retx_pin`` two cycles later, in cycle t - 1 to t + 1, and starts at or above
the request's seq. The mirror written in cycle t therefore never counts space
held by a pin, neither in cycle t nor later. When the seq of such a request
lowers the credit, the session's mirror is written again, so the credit does
not stay low when the request pins nothing or pins above its seq. A pin that
changes also makes the mirror of its old and new sessions be written again.

Admission (section 3.2) uses ring_credit as mirrored, so a pin that is set,
moved or released changes no admission answer by itself.

10.4.3 Congestion control
~~~~~~~~~~~~~~~~~~~~~~~~~

Congestion control follows RFC 5681 with byte counting. acked is the number
of data bytes newly acknowledged.

.. list-table::
   :header-rows: 1

   * - Case
     - cwnd, ssthresh and other effects
   * - New ACK, cwnd < ssthresh
     - cwnd += min(acked, SMSS)
   * - New ACK, cwnd >= ssthresh
     - bytes += acked. When bytes >= cwnd: bytes -= cwnd, cwnd += SMSS
   * - Third duplicate ACK outside recovery
     - ssthresh = max(flight / 2, 2 SMSS), cwnd = ssthresh + 3 SMSS,
       recover = snd_max, enter recovery, one retransmit request
   * - Further duplicate ACK in recovery
     - cwnd += SMSS
   * - New ACK in recovery, ack >= recover
     - cwnd = ssthresh, leave recovery
   * - New ACK in recovery, ack < recover
     - cwnd = max(cwnd - acked, 0) + SMSS, one retransmit request from the
       new snd_una
   * - RTO expiry with retransmission
     - on the first expiry of a series ssthresh = max(flight / 2, 2 SMSS),
       then cwnd = SMSS, leave recovery, recover = snd_max, duplicate-ACK
       count cleared, enter timeout recovery
   * - New ACK in timeout recovery, ack < recover
     - cwnd as for a new ACK outside recovery (first two rows), then
       retransmit requests for the range of section 10.4.4
   * - New ACK in timeout recovery, ack >= recover
     - cwnd as for a new ACK outside recovery, leave timeout recovery

cwnd is limited to 2^30. bytes is cleared whenever cwnd is set other than by
congestion avoidance. Timeout recovery is also left when the third duplicate
ACK enters recovery and when the session closes, and a further expiry starts
it again.

10.4.4 Retransmit requests
~~~~~~~~~~~~~~~~~~~~~~~~~~

A request carries the session, a sequence number seq and a length len of 1 to
P bytes, where P is SMSS limited to the largest payload of a retransmitted
frame (1,460 bytes, or 1,448 when ``ts_ok`` is set, section 11.1), so every
request is sent whole in one frame. The events that raise requests are
listed below. flight is snd_max - snd_una.

.. list-table::
   :header-rows: 1

   * - Event
     - Requests
     - seq and len
   * - Third duplicate ACK outside recovery (fast retransmit)
     - 1
     - snd_una, min(P, flight)
   * - New ACK in recovery, ack < recover (partial ACK)
     - 1
     - snd_una, min(P, flight)
   * - RTO expiry with data outstanding
     - 1
     - snd_una, min(P, flight)
   * - New ACK in timeout recovery, ack < recover
     - 0 or more
     - Pieces of the range [B, E), described below

Exactly one request is sent per entry into recovery.

Timeout recovery resends the whole flight up to ``recover`` in slow start, as
TCP Congestion Control (RFC 5681) section 3.1 and Computing TCP's
Retransmission Timer (RFC 6298) section 5 describe. Each session holds a
retransmit point H, the end (seq + len) of the last held request formed after
its latest RTO expiry. The expiry sets H to snd_una, and its own request then
moves H to snd_una + len. A new ACK below recover in timeout recovery sets the
range end E = min(snd_una + min(cwnd, snd_wnd), recover), with snd_una, cwnd
and the send window after the ACK, and the range [B, E) with B = max(H,
snd_una) is requested in pieces of P bytes from B, the last piece shorter.
Each piece is formed from the mirror of the second cycle before the cycle in
which it is presented, with B taken from that mirror's snd_una, and each piece
moves H to its end. No piece is formed once B reaches E. An ACK therefore
raises at most ceil((E - B) / P) requests. In slow start an ACK of one full
SMSS raises two when P equals SMSS, because it moves both snd_una and cwnd by
SMSS. A later ACK replaces E, and the pieces already requested stay.

The fast retransmit request is presented on ``retx_req`` in the third cycle
after the third duplicate ACK's transfer on ``seg``, when the segment enters
the event pipeline in the cycle after its transfer and the channel is free. A
segment enters the pipeline later while an earlier event of its session is in
progress or an earlier segment waits, and the request is then presented in the
second cycle after its entry. Every other request, and a fast retransmit that
finds the channel busy, is held per session and formed from the mirror of the
second cycle before the cycle in which it is presented. The request of a
partial ACK or of an RTO expiry is presented in the ninth cycle after its
event enters the pipeline when the channel is free and no other request is
held. An expiry enters in the cycle after its transfer on ``timer_exp`` when
its session has no event in progress and no segment or commit waits, and its
request then follows that transfer by 10 cycles. The first piece of an ACK in
timeout recovery is presented in the tenth cycle after the ACK enters, and
each further piece in the first or second cycle after the transfer of the
piece before, under the same condition.

The fast retransmit takes the channel ahead of every held request. Held
requests are picked in two levels. A held request of the first three rows of
the table, lowest session first, is served before any piece, and pieces are
served lowest session first after them. A held request of the first three
rows therefore waits for the request already presented, for at most one piece
already picked, and for the held requests of the first three rows of lower
sessions, and for no other piece. When the channel is not
free, a held request waits and is formed again from the mirror when the
channel frees. A request of the first three rows is dropped when its mirror
shows flight 0 or a session in CLOSED or SYN_SENT, and a piece is dropped when
its mirror shows CLOSED or SYN_SENT. A close, an open or an RTO expiry that
retransmits drops every piece of its session that would be presented in the
seventh cycle after that event enters the pipeline or later. A third
duplicate ACK that enters recovery drops every piece of its session that
would be presented in the second cycle after it enters the pipeline or later,
whether its fast retransmit is loaded directly or held, so the fast
retransmit is the only request of that entry into recovery. A dropped request
changes nothing else. The congestion response, backoff and RTO of its event
stay as written back (sections 10.4.3 and 10.5.3), and ST_RETX_TIMEOUT has
counted an expiry.

The ring credit rule of section 10.4.2 holds for every request whatever its
event, because it counts each request presented or transferred on the
channel, and a held request starts at or above the snd_una of the mirror it
is formed from.

Events of one session take effect in the order in which they enter the
pipeline, so an RTO expiry clears the duplicate-ACK count for every segment
that enters after it. The expiry enters before its request is presented and
so before its frame starts on XGMII TX.

A flight of at most 8 segments of up to P bytes each that is lost whole is
sent again within 4 rounds after the first expiry of a series, each round sent
on the ACKs of the round before. With 8 full segments and a peer that
acknowledges every segment, the rounds carry 1, 2, 4 and 1 segments. The ACK
that covers ``recover`` therefore arrives within 4 round trips of the expiry's
retransmission, a round trip running from a request to the ACK of its segment
and including any ACK delay of the peer. This holds when the peer acknowledges
every segment or every second segment, when the send window stays at least as
large as the flight, and when no further expiry occurs. Every one of these
ACKs restarts the RTO (section 10.5.3), so no further expiry occurs while each
round trip is shorter than the RTO.

10.4.5 Commits
~~~~~~~~~~~~~~

A commit whose epoch equals the mirror epoch and whose seq equals snd_max
advances snd_max by len. ``commit_wb`` (session, len) is presented in the
first cycle in which the mirror shows the new snd_max, and for a commit whose
epoch does not match it is presented with the mirror unchanged. When flight
was 0 the RTO is restarted. Without timestamps, a commit starts RTT timing of
its last byte when no segment is being timed.

Commits enter the TCB pipeline in the order of their decision deadlines. At
most ten committed frames wait for tmb_tcp_state at a time, eight in
tmb_spec_tx and two at the ``commit`` port. A commit is ready to enter no
later than D + 8, where D is the decision deadline of its frame (section
3.3). A ready commit enters in the first cycle in which no segment enters,
no event of its session is in the pipeline and no earlier commit waits,
because segments are taken first (section 9). It therefore enters no later
than

.. code-block:: text

   D + 8 + h + 7 (a + m) + b

where the following are counted from cycle D + 8 until its entry:

* a, the segments that enter and belong to its session or to the session of
  an earlier commit that still waits.
* b, the other segments that enter.
* m, the earlier commits that enter. The commit after one of them can find
  its session held by that commit or by an event of lower priority that
  entered while it waited, so each costs up to 7 cycles.
* h, at most 6, the cycles in which an event that entered before D + 8 still
  holds the session of the commit or of an earlier commit that waits.

With a, b, m and h all 0 the commit enters no later than D + 8. This figure
is not checked by a test of ``make test``.

The wait is bounded under any load that section 12.6 allows. The last FCS
bytes of two session segments are at least 9 cycles apart on XGMII RX,
because each segment is at least 64 bytes long and follows an 8-byte preamble
and the /T/ of the frame before (section 5.3.1). A segment enters the
pipeline no earlier than F + 17 + d and no later than F + 159 + d, 7 cycles
after its latest transfer on ``seg`` (section 12.6). Every segment counted
in a or b therefore has its F between D - 152 and t - 18, where t is the
cycle of the commit's entry, and m is at most 9. The largest t that meets
these limits is D + 847, and D + 560 when no earlier commit waits in cycle
D + 8. These bounds are counted from the costs above and the totals of
section 12.6, and are not measured.

Until the commit enters, an acknowledgment of its bytes is above snd_max. A
segment of its session that enters the pipeline before the commit and
acknowledges those bytes therefore requests an ACK and is otherwise ignored
(section 10.4.2), and the bytes are not counted in flight for the
duplicate-ACK test.

10.4.6 Close
~~~~~~~~~~~~

CLOSE in ESTABLISHED moves the session to FIN_WAIT_1, and in CLOSE_WAIT to
LAST_ACK, at once. The FIN is requested only when ``spec_busy[s]`` is low, so
it takes the sequence number after every committed order. CLOSE in SYN_SENT
closes the session without a segment. RESET in any state other than CLOSED
sends an RST and closes the session.

The close transitions are listed below. "FIN acked" means an acceptable
acknowledgment of snd_max + 1 after the FIN was sent. "FIN taken" means an
accepted segment event with ``fin_take`` set, which tmb_tcp_rx sets only when
it takes the segment's FIN in order (section 12.5.2). A FIN that is not taken,
whether above a hole, beyond the window or already received, acts only through
the ``ack_req`` of its row in section 12.5.2, apart from the restart of
TIME_WAIT below.

.. list-table::
   :header-rows: 1

   * - State
     - Event
     - Next state
   * - ESTABLISHED
     - FIN taken
     - CLOSE_WAIT (ACK requested)
   * - FIN_WAIT_1
     - FIN acked
     - FIN_WAIT_2
   * - FIN_WAIT_1
     - FIN taken, FIN acked
     - TIME_WAIT
   * - FIN_WAIT_1
     - FIN taken
     - CLOSING
   * - FIN_WAIT_2
     - FIN taken
     - TIME_WAIT
   * - CLOSING
     - FIN acked
     - TIME_WAIT
   * - LAST_ACK
     - FIN acked
     - CLOSED
   * - TIME_WAIT
     - Peer's FIN retransmitted
     - TIME_WAIT (restarted)
   * - TIME_WAIT
     - TIME_WAIT expiry
     - CLOSED
   * - Any synchronized state
     - RST with ``accepted`` set
     - CLOSED with reset_rcvd

Every FIN taken requests an ACK. Entering TIME_WAIT arms TIME_WAIT with
``glb_cfg.time_wait_ticks``, and the peer's retransmitted FIN arms it again
from the tick of its event. In TIME_WAIT the peer's FIN has been taken, so R
(``rx_mirror[s].rcv_nxt``) is one above the FIN's sequence number. A segment
in TIME_WAIT is the peer's retransmitted FIN when it has FIN and ACK set, SYN
and RST clear, and seq + payload_len + 1 = R (32-bit sum), whatever its
``accepted``. Such a segment ends below R and is not acceptable (section
12.5.1), so its event carries ``accepted`` clear and ACKREQ_DUP, and its ACK
comes from that request (section 10.3.3). Every transition to CLOSED writes the CAM entry invalid, sends ``rx_ctl`` CLOSE and raises
``sess_ev`` with closed set, together with reset_rcvd, timeout or keepalive
where that was the cause. Session events never need a ready.

10.5 Timers
-----------

10.5.1 Commands
~~~~~~~~~~~~~~~

Timer commands carry a delay in ticks of ``ts_now``. A delay of 0 is sent as
1. Each kind and what it sends on expiry are listed below.

.. list-table::
   :header-rows: 1

   * - Kind
     - Armed
     - On expiry
   * - RETX
     - OPEN (rto_init), commit or FIN with nothing outstanding, restart to an
       earlier deadline, re-arm
     - Section 10.5.3
   * - DELACK
     - First delayed ACK request (delack_ticks)
     - ACK when delayed requests are pending
   * - PERSIST
     - ESTABLISHED, flight 0 and send window below 128 bytes after a segment
       or commit (persist_ticks)
     - Window probe while the condition holds, re-armed with
       min(persist_ticks x 2^k, rto_max) after the k-th probe; otherwise
       stops
   * - KEEPALIVE
     - Established with keepalive_ticks not 0 (keepalive_ticks)
     - Section 10.5.4
   * - TIME_WAIT
     - Entering TIME_WAIT, FIN received in TIME_WAIT (time_wait_ticks)
     - CLOSED when ts_now has reached the deadline of the last arm

tmb_tcp_state cancels a timer only when a session with PERSIST armed closes,
and then cancels PERSIST. An expiry can still reach it after its timer has
been armed again, for example a TIME_WAIT expiry queued in
tmb_timer when a FIN restarts TIME_WAIT. Every expiry is checked against the
session's present state and deadlines, so an expiry that no longer matches
an armed timer has the effect listed below and no other.

.. list-table::
   :header-rows: 1

   * - Kind
     - Effect of an expiry that no longer matches an armed timer
   * - RETX
     - None when RETX is not armed. Before the deadline, RETX is armed again
       with the remaining ticks (section 10.5.3)
   * - DELACK
     - ACK when delayed requests are pending, as for any DELACK expiry
   * - PERSIST
     - As for any PERSIST expiry. Within one connection PERSIST is armed
       again only after its own expiry, so no earlier expiry can follow it.
       An expiry already queued in tmb_timer when the close cancels PERSIST
       reaches the session while it is CLOSED and has no effect
   * - KEEPALIVE
     - As for any KEEPALIVE expiry (section 10.5.4)
   * - TIME_WAIT
     - None when ts_now is before the deadline of the last arm, which is the
       tick of the event that armed it plus time_wait_ticks

10.5.2 RTT and RTO
~~~~~~~~~~~~~~~~~~

SRTT and RTTVAR are held in ticks as SRTT8 = 8 SRTT and RTTVAR4 = 4 RTTVAR.
With R the sample in ticks, saturated at 2^24 - 1, the first sample sets
SRTT8 = 8R and RTTVAR4 = 2R. Each later sample computes, with the old SRTT8,

   RTTVAR4 = RTTVAR4 - floor(RTTVAR4 / 4) + abs(R - floor(SRTT8 / 8))

   SRTT8 = SRTT8 - floor(SRTT8 / 8) + R

   RTO = floor(SRTT8 / 8) + max(1, RTTVAR4), clamped to [rto_min, rto_max]

Before the first sample RTO is ``rto_init``. With ``ts_ok`` every ACK that
advances snd_una and carries a timestamp gives R = ts_now + ts_offset - TSecr,
ignored when negative. Without it one segment is timed at a time, and the ACK
covering its last byte gives R = ts_now - start. Karn's rule applies: every
retransmission stops the timing. The SYN-ACK gives a sample from its TSecr,
or without timestamps, when the SYN was not retransmitted, from ts_now of the
cycle in which the OPEN enters the TCB pipeline, six cycles before the
``mirror_wr`` that first shows SYN_SENT.

10.5.3 Retransmission timeout
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The RTO deadline is restarted to ts_now + RTO (the RTO before this segment's
sample) when new data is acknowledged and data or a FIN is still outstanding,
and when a commit or a FIN finds nothing outstanding. The timer is re-armed
only when that deadline is earlier than the armed one. When RETX expires:

* With nothing outstanding, the timer stops.
* Before the deadline, RETX is re-armed with the remaining ticks.
* Otherwise, when the backoff count equals ``glb_cfg.backoff_limit``, an RST
  is sent, the session closes and ``sess_ev`` reports timeout.
* Otherwise the backoff count increments, RTO = min(2 RTO, rto_max), RETX is
  re-armed with it, congestion control takes the timeout (section 10.4.3), and
  the SYN (SYN_SENT), a retransmit request from snd_una (data outstanding,
  which also starts timeout recovery, section 10.4.4) or the FIN is sent
  again.

An acknowledgment of new data clears the backoff count. The backed-off RTO
stays until the next sample.

10.5.4 Keepalive
~~~~~~~~~~~~~~~~

Let K be ``glb_cfg.keepalive_ticks`` (KEEPALIVE.TICKS) and N
``glb_cfg.keepalive_probes`` (KEEPALIVE.PROBES). Each session holds the
tick of its last receive and a count of unanswered probes. The SYN-ACK that
moves the session to ESTABLISHED sets the tick of the last receive to
``ts_now`` of the cycle in which it enters the TCB pipeline and clears the
count, so entering ESTABLISHED starts the first idle period. Every later
segment with ``accepted`` set does the same (section 10.4.2), whatever its
contents. A segment with ``accepted`` clear changes neither. KEEPALIVE is
armed with K when the session enters ESTABLISHED and K is not 0.

A KEEPALIVE expiry is handled as follows, with idle = ``ts_now`` less the
tick of the last receive, taken in the cycle in which the expiry enters the
TCB pipeline:

* In a state other than ESTABLISHED, or with K equal to 0, nothing is done
  and keepalive stops for the connection.
* When idle is below K, KEEPALIVE is re-armed with K - idle.
* Otherwise, when N is not 0 and the count equals N, an RST is sent, the
  session closes and ``sess_ev`` reports closed with keepalive set
  (IRQ_STATUS bits CLOSED and KEEPALIVE).
* Otherwise a keepalive probe (section 10.3.1) is requested, the count
  increments (saturating at 15) and KEEPALIVE is re-armed with K.

A probe is therefore unanswered when no segment is accepted from the peer
between the expiry that requested it and the next KEEPALIVE expiry. The
first arm reaches tmb_timer in the second cycle after the SYN-ACK's
write-back and a re-arm in the first, and a deadline counts from ``ts_now``
of that cycle. The first KEEPALIVE deadline is therefore A + K, where A is
``ts_now`` of the eighth cycle after the SYN-ACK enters the TCB pipeline,
and a re-arm counts from the tick of its expiry (section 10.5.5).
When the peer stays silent after the SYN-ACK, probes are requested by the
expiries of ticks A + K, A + 2K, ..., A + NK, and the expiry of tick
A + (N + 1)K resets the session. When the last accepted segment entered in
tick L after that, the expiries of ticks L + K, L + 2K, ..., L + NK request
probes and the expiry of tick L + (N + 1)K resets the session. With N equal
to 0 the session is probed every K ticks for as long as it stays
ESTABLISHED. A new value of K or N applies from the next KEEPALIVE expiry of
each session.

10.5.5 Expiry timing and order
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An expiry whose deadline is tick T is due in tick T. tmb_timer never
presents it on ``timer_exp`` before cycle c(T) + 80, and the expiries due in
one tick are presented in order of session and, within a session, of kind
(RETX, DELACK, KEEPALIVE, PERSIST, TIME_WAIT), one per transfer. When no
expiry of an earlier tick is still queued, at most four sessions have an
expiry due in tick T and ``timer_exp_ready`` is high, the first expiry due
in tick T is presented in cycle c(T) + 80 and each further one in the cycle
after the transfer of the one before. Otherwise an expiry is presented once
the expiries ahead of it have been transferred and the wheel has reached it,
within 64 + 5 cycles of the tick when ``timer_exp_ready`` stays high.

An expiry transferred in cycle x enters the TCB pipeline in cycle x + 1 when
its session has no event in progress and no segment or commit of a session
without an event in progress waits. An event that enters in cycle e is in
progress in cycles e to e + 6, and its write-back (``mirror_wr``) is in cycle
e + 6. A DELACK expiry never enters the pipeline and acts on the control
segment flags (section 10.3.3). Events of one session take effect in the
order in which they enter, and a segment and an expiry that could enter in
the same cycle are taken segment first. A segment enters in the cycle given
by section 12.6.

For an RTO expiry of tick T and a duplicate ACK of the same session whose
last FCS byte is on XGMII RX in cycle F, with no other event of the session
in progress and nothing else waiting, the duplicate ACK enters in cycle
F + 17 + d (section 12.6) and the expiry in cycle c(T) + 81. The duplicate
ACK is therefore taken first when F + 17 + d <= c(T) + 81, and the expiry
first otherwise. A third duplicate ACK taken first starts fast recovery and
its retransmission, and the expiry then takes the timeout as in section
10.5.3, so both retransmissions are sent. An expiry taken first clears the
duplicate-ACK count, so the duplicate ACK counts as the first of a new
series.

The retransmission of an RTO expiry that enters in cycle e starts with /S/
on XGMII TX in cycle e + 19 when the transmit port is idle (no frame being
sent or waiting, no pause of the session's priority, and the RETX token
bucket allowing a start) and no capture meets its first read in
tmb_retx_buf. On an idle link the expiry of tick T thus puts /S/ of its
retransmission on XGMII TX in cycle c(T) + 100. ``tcp_rto_latency``
measures this bound and ``tcp_rto_dup_order`` the order at its edge (``make
test``).

10.6 Statistics
---------------

The unit pulses the statistics below, one cycle per event. Every pulse leaves
from a register in the cycle after its event, as listed in the table.

.. list-table::
   :header-rows: 1

   * - Counter
     - Event
     - Pulse
   * - ST_RETX_FAST
     - Third duplicate ACK entering recovery
     - Cycle in which the fast retransmit request is presented when the
       channel is free (section 10.4.4)
   * - ST_RETX_TIMEOUT
     - RTO expiry that retransmits
     - First cycle in which the mirror shows the expiry's result
   * - ST_ACKS_SENT
     - ACK, window probe or keepalive offered
     - Cycle after the frame's first beat is transferred
   * - ST_DUP_ACKS_SENT
     - Duplicate ACK offered
     - Cycle after the frame's first beat is transferred
   * - ST_RST_RCVD
     - Session closed by a received RST
     - Cycle in which ``sess_ev`` reports the close
   * - ST_RST_SENT
     - RST offered
     - Cycle after the frame's first beat is transferred

10.7 Reset
----------

Reset closes every session, clears every request, count, pending timer
command and mirror, and returns the LFSR and the 4-microsecond counter to
their reset values. ``seg_ready``, ``commit_ready``, ``cmd_ready`` and
``timer_exp_ready`` leave flops that reset low, so they are low while reset
is asserted and in the first cycle after reset. The second cycle after reset
takes transfers.

11 Engine Frames
================

11.1 Retransmitted frames
-------------------------

A retransmission sends the committed bytes of one range of a session again,
in one frame. tmb_tcp_state requests the range (session, sequence number S,
length L). The range sent is the request clipped to ``[snd_una, snd_max)`` of
the session, taken in the cycle after the request is accepted, and then cut
to the largest payload that fits a 1514-byte frame (1460 bytes, or 1448 with
timestamps). Let U be the start and P the length of the range sent.

The frame has the layout of an order frame (section 3.3) with the values
listed below. H is 54 bytes, or 66 when the session negotiated timestamps.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Value
   * - 0-13
     - Destination, source, EtherType
     - Session peer MAC, local MAC, 0x0800
   * - 14-25
     - IP header
     - 0x45, 0x00, H - 14 + P, 0x0000, 0x4000, TTL 64, protocol 6, header
       checksum
   * - 26-33
     - Source and destination address
     - Local IP, session peer IP
   * - 34-37
     - Ports
     - Session local port, session peer port
   * - 38-41
     - Sequence number
     - U
   * - 42-45
     - Acknowledgment number
     - rcv_nxt of the session
   * - 46-47
     - Data offset and flags
     - 5 or 8 words, ACK and PSH
   * - 48-53
     - Window, checksum, urgent pointer
     - Global receive window field (RCV_WINDOW), TCP checksum, 0
   * - 54-65
     - Options (timestamps only)
     - NOP, NOP, kind 8 length 10, TSval = ts_now + ts_offset of the
       session, TSecr = ts_recent of the session
   * - H to H+P-1
     - Payload
     - Ring bytes of sequence numbers U to U+P-1, as captured

rcv_nxt, the window, the timestamps and the addresses are the values in the
cycle after the request is accepted, in which the build of the frame starts.
The build of a control frame starts two cycles after its session is picked
(section 10.3.2). Either build starts no earlier than the cycle of the
segment's last FCS byte on XGMII RX, the expiry or the CMD write that raises
the request, and at least 9 cycles before the frame's /S/ on XGMII TX. On an
idle port a control frame starts exactly 9 cycles after its build starts. The
frame length is H + P, padded with zero bytes to 60. Both checksums are
correct. The frame is tagged like the session's order frames, with the tag
mode and VLAN IDs of its build and the URGENCY entry of the session's class
given in section 6.5.

A request whose range lies wholly below snd_una, or is empty after clipping,
produces no frame. A range that snd_una, as it stands in the cycle before the
frame is offered, has passed in full is also dropped. On an idle port a
retransmission is offered three cycles before its /S/. A frame that
has been offered is always sent. Bytes above snd_max are never sent.

From the cycle after the request is accepted until the cycle after the
frame's last beat leaves tmb_retx_buf, the range from U is pinned. The
session's ring credit counts free space only from U, so no order is captured
over the bytes still to be sent.

``ST_RETX_FRAMES`` counts every retransmitted frame that was sent.

11.2 Retransmit buffer accesses that meet
-----------------------------------------

A capture write (or the read of a capture's first or last word for its merge)
and a retransmit read that need one bank in one cycle are resolved as
follows. The capture access is performed in that cycle and the retransmit
read waits for a later cycle in which the bank is free. No capture ever waits
and no capture byte is lost. A retransmitted frame is offered only when its
payload can no longer run short, so the wait never stalls a frame on the
wire. A capture never changes a ring byte outside its own sequence range.

11.3 ARP
--------

11.3.1 Replies
~~~~~~~~~~~~~~

An ARP request for the local IPv4 address is answered with an ARP reply of
the same length and the same VLAN tags. The destination MAC is the source
MAC of the request, the source MAC is the local MAC, the opcode is 2, the
sender addresses are the local MAC and IP, and the target addresses are the
request's sender addresses.

11.3.2 Next hop of a session
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each session takes its destination MAC in one of two ways, chosen by
MODE.ARP_EN (section 6.5). With ARP_EN at 0, the reset value, the session
uses PEER_MAC as software wrote it, and the block sends no ARP frame for it.
With ARP_EN at 1, the block resolves the session's next hop when the session
is opened and writes the result into PEER_MAC. ARP_EN is read when the OPEN
command is taken, so a change applies at the next open.

The next hop is PEER_IP when ``(PEER_IP xor LOCAL_IP) and SUBNET_MASK`` is
0, and GATEWAY otherwise. SUBNET_MASK resets to 0, which puts every peer on
the local subnet. The registers in force in the cycle after the OPEN is
taken are used.

11.3.3 ARP cache
~~~~~~~~~~~~~~~~

The block keeps an ARP cache of 16 entries, each holding a VLAN, a next-hop
IPv4 address, a MAC address and one of three states: free, pending (a
resolution is in progress) and resolved. The VLAN and the address together
are the key of the entry, and no two entries that are not free hold the same
key. Reset frees every entry. Times are counted in the ticks of the
connection timers (section 6.3), and each entry records the tick in which it
was last confirmed and the tick of its last request. An entry is in use while
a session waits on it or is bound to it (section 11.3.4).

A VLAN is one of three kinds: untagged, a C-tag with a VID, or an S-tag and a
C-tag with an S-VID and a VID. Two VLANs are equal when they are of the same
kind and their VIDs, and for the S-tag kind also their S-VIDs, are equal. PCP
and DEI are never part of a VLAN. The VLAN of a session is given by the
TAG_MODE, VID and SVID fields of its VLAN register (section 6.5) as they
were when its OPEN was taken, as listed below.

.. list-table::
   :header-rows: 1

   * - TAG_MODE
     - VLAN of the session
   * - 0 or 3
     - Untagged. VID and SVID are ignored
   * - 1, VID 0
     - Untagged. SVID is ignored
   * - 1, VID 1 to 4095
     - C-tag with VID. SVID is ignored
   * - 2
     - S-tag and C-tag with S-VID SVID and VID VID

A single C-tag with VID 0 is a priority tag as defined in IEEE 802.1Q
(Bridges and Bridged Networks), section 9.6, and carries no VLAN. A session
with TAG_MODE 1 and VID 0 is therefore keyed as untagged, and the requests of
its entry are sent untagged. An S-tag followed by a C-tag with VID 0 is not
changed: it is its own VLAN, found only by a session with TAG_MODE 2, the
same S-VID and VID 0, and learned only from a frame that carries both tags.

The VLAN of a received ARP frame is given by its tags (section 12.3.1),
which are the tags that tmb_tag inserts for the session of that VLAN. The
VID of a tag is the low 12 bits of its tag control information.

.. list-table::
   :header-rows: 1

   * - Tags of the frame
     - VLAN of the frame
   * - None
     - Untagged
   * - One tag with TPID 0x8100 and VID 0
     - Untagged
   * - One tag with TPID 0x8100 and another VID
     - C-tag with the tag's VID
   * - Two tags, TPID 0x88A8 then TPID 0x8100
     - S-tag and C-tag with the first tag's VID as S-VID and the second
       tag's VID as VID
   * - Any other (one tag with TPID 0x88A8, or two tags in another TPID
       order)
     - None. The frame is learned by no entry

An ARP frame that reaches tmb_ctl_proto (section 12.3.2) is learned when it
has no error, is at least 60 bytes long, has hardware type 1, protocol type
0x0800, address lengths 6 and 4, and opcode 1 (request) or 2 (reply). When
its VLAN and its sender IP equal the key of a pending or resolved entry, that
entry takes the sender MAC, becomes resolved, is confirmed in the current
tick and ends any refresh in progress. An entry of another VLAN with the
same address is not changed. A frame whose VLAN and sender IP match no entry
changes nothing in the cache, so no entry is created by a frame the block
did not ask for. A request is still answered as in section 11.3.1, and a
reply is never answered.

A lookup is made with the VLAN of the session and its next hop, and finds
the entry with that key. Sessions that reach one address over different
VLANs therefore use separate entries, and each is given the MAC answered on
its own VLAN. A lookup that misses the cache takes the lowest free entry, or
when there is none, the lowest resolved entry that is not in use. The entry
takes the lookup's key and becomes pending with its first request due at
once. When every entry is pending or in use, the lookup fails at once and no
request is sent.

11.3.4 Open of a session in ARP mode
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An OPEN to a session with ARP_EN at 1 passes the checks of section 6.5 as
any OPEN does, and the session is no longer idle from then on. The command
is not passed to tmb_tcp_state at once. The session's VLAN and next hop are
looked up in the cache instead, and the APB write completes when the lookup has been taken,
without waiting for the resolution. The outcome depends on the entry found.

.. list-table::
   :header-rows: 1

   * - Entry of the session's VLAN and next hop
     - Outcome
   * - Resolved
     - The session is bound to the entry. PEER_MAC is written with the
       entry's MAC, and then the OPEN is passed to tmb_tcp_state
   * - Pending
     - The session waits on the entry
   * - None, an entry is taken
     - The entry becomes pending, its first request is sent, and the
       session waits on it
   * - None, no entry can be taken
     - The open fails at once

When a pending entry is resolved, every session waiting on it is bound to
it, has PEER_MAC written and has its OPEN passed to tmb_tcp_state, one
session per cycle from the lowest number. A session's PEER_MAC is always
written in an earlier cycle than its OPEN is passed, so the SYN carries the
resolved MAC.

A pending entry sends a request when it is taken, and again each time
ARP_RETRY.INTERVAL ticks have passed since its last request without an
answer, until 1 + ARP_RETRY.COUNT requests have been sent. When INTERVAL
ticks have passed after the last request without an answer, the entry is
freed and the open of every session waiting on it fails, and their events
are queued one per cycle from the lowest session number. A failed open
passes nothing to tmb_tcp_state, and the session stays CLOSED. The session
gets an ARP_FAILED event (section 7) and is idle from the cycle after the
event is queued.

A CLOSE or RESET taken while a session waits on an entry, or before its OPEN
has been passed to tmb_tcp_state, ends the wait. No OPEN is passed, no
ARP_FAILED event is raised, and the session is idle by the time the
command's APB write completes. The command itself is passed to tmb_tcp_state, which
ignores it in CLOSED. The entry keeps resolving for any other session.

A session stays bound to its entry until it becomes idle again, whatever
MODE.ARP_EN does meanwhile.

11.3.5 Refresh, change and expiry
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A resolved entry that is in use starts a refresh when ARP_REFRESH ticks
have passed since it was confirmed. It sends a request then, and again every
ARP_RETRY.INTERVAL ticks without an answer, up to 1 + ARP_RETRY.COUNT
requests. The entry stays resolved and usable during the refresh, and an
answer confirms it. A resolved entry that is not in use is not refreshed.

When a learned frame gives a resolved entry a MAC other than the one it
holds, PEER_MAC is written with the new MAC in every session bound to the
entry, one session per cycle from the lowest number. Frames of those
sessions follow the rules of section 6.5 for configuration writes, so a
frame already loaded keeps the old MAC and every later frame carries the new
one. A learned frame with an unchanged MAC writes no register.

A resolved entry expires when ARP_LIFETIME ticks have passed since it was
confirmed, and becomes free. The sessions bound to it are released. They
keep their PEER_MAC and carry on, but later answers for that next hop no
longer reach them. ARP_REFRESH must be less than ARP_LIFETIME for a refresh
to happen before the expiry.

Changing LOCAL_IP, SUBNET_MASK, GATEWAY or any ARP register does not flush
the cache or touch an open session. LOCAL_MAC and LOCAL_IP are read when
each request frame is built.

11.3.6 Request frames
~~~~~~~~~~~~~~~~~~~~~

A request is a 60-byte frame whose bytes are listed below. It is sent with
the urgency class CTRL_URGENCY. It carries the tags of the entry's VLAN
(none, a C-tag, or an S-tag followed by a C-tag, as tmb_tag inserts them for
a session of that VLAN), with PCP and DEI from the urgency table entry of
CTRL_URGENCY of the cycle given in section 6.5. Every request of the entry,
refreshes included, carries these tags.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Value
   * - 0-5
     - Destination MAC
     - FF:FF:FF:FF:FF:FF
   * - 6-11
     - Source MAC
     - Local MAC
   * - 12-13
     - EtherType
     - 0x0806
   * - 14-21
     - Hardware type, protocol type, lengths, opcode
     - 0x0001, 0x0800, 6, 4, 0x0001
   * - 22-27
     - Sender MAC
     - Local MAC
   * - 28-31
     - Sender IP
     - Local IP
   * - 32-37
     - Target MAC
     - 0
   * - 38-41
     - Target IP
     - Next-hop address of the entry
   * - 42-59
     - Padding
     - 0

Requests and replies leave tmb_ctl_proto one frame at a time and take turns
when both wait. A request due while another request is still waiting to
leave is sent after it, and its tick is the tick in which it was queued.

11.3.7 Timing
~~~~~~~~~~~~~

A tick count of N means that the action falls between N - 1 and N ticks of
cycles after its reference, because ticks are counted whole. An action that
falls due is taken within 32 cycles, and a request then leaves tmb_ctl_proto
as soon as no reply is being sent. The bounds a verifier can rely on are
listed below.

.. list-table::
   :header-rows: 1

   * - Action
     - Bound
   * - First request of a new entry
     - Offered to the scheduler within 48 cycles of the CMD write's last
       access cycle, or of the end of a reply then being sent
   * - OPEN presented on a hit
     - Presented to tmb_tcp_state within 16 cycles of the CMD write's last
       access cycle
   * - OPEN presented after a resolution
     - Within 64 cycles of the answer's last beat on XGMII RX, plus one
       cycle per session resolved before it
   * - Failed open
     - ARP_FAILED is queued within 48 cycles of the tick in which the entry
       fails, plus one cycle per session failed before it

A presented OPEN is taken when tmb_tcp_state takes commands, so while an
open is in progress (section 10.2.4) the next one waits for it.
ARP_RETRY.INTERVAL of 0 acts as 1.

11.4 ICMP echo
--------------

11.4.1 Replies
~~~~~~~~~~~~~~

An ICMP echo request (type 8, code 0, IHL 5 to 15, not fragmented) to the
local IPv4 address is answered with an echo reply of the same length, the
same VLAN tags and the same echo data, unless section 11.4.6 says it is not
answered. The MAC addresses are swapped, the IP source is the local address,
the TTL is 64, the type is 0, and the ICMP checksum is updated for the type
change only, so a request with a wrong ICMP checksum gets a reply with a
wrong one. Any Ethernet padding of the request is sent back as padding.

The reply keeps the IHL and the total length of the request, so the ICMP
message stays at the same offset. The option bytes of the reply (IP header
bytes 20 to H - 1, where H = 4 x IHL) carry the returned options at the
offsets they had in the request. The returned options are the source route
when it is reversed (section 11.4.3), and the first Record Route and the
first Timestamp option that the walk meets (section 11.4.5). The IP header
checksum is computed again over the whole reply header, H bytes. The IP
destination of the reply and its option bytes are listed below.

.. list-table::
   :header-rows: 1

   * - Request
     - IP destination of the reply
     - Option bytes of the reply
   * - No options (IHL 5)
     - IP source of the request
     - None, the header is 20 bytes
   * - A malformed option (section 11.4.2)
     - IP source of the request
     - Every byte 0, which is an End of Option List followed by zero padding
   * - Well-formed options, none of them returned
     - IP source of the request
     - Every byte 0
   * - Well-formed options, one or more returned
     - Last address of the recorded route when the route is reversed
       (section 11.4.3), otherwise the IP source of the request
     - The returned options, updated, at their offsets. Every other byte is
       1 (No Operation)

Echo requests with options reach tmb_ctl_proto, because the dispatch rule of
section 12.3.2 sets no limit on IHL (the ICMP type is the first byte after
the options). A request with a bad IP header checksum is dropped there.

11.4.2 Option walk
~~~~~~~~~~~~~~~~~~

The options of a request are walked from IP header byte 20. At a byte b
below H the walk proceeds as follows.

.. list-table::
   :header-rows: 1

   * - Byte b
     - Action
   * - 0 (End of Option List)
     - The walk ends. Bytes from b + 1 on are not examined.
   * - 1 (No Operation)
     - The walk goes on at b + 1.
   * - Any other value
     - An option of length M = byte b + 1. It is malformed when b + 1 is not
       below H, M is less than 2, or b + M exceeds H. Otherwise the walk goes
       on at b + M.

The walk also ends when it reaches H. A malformed option ends the walk, and
no option of the request is returned or acted on. The types 131 (Loose
Source and Record Route) and 137 (Strict Source and Record Route) are the
source route options, 7 is Record Route and 68 is Timestamp. Every other
type is stepped over and not returned, and so is a second Record Route or a
second Timestamp. Options after an End of Option List are not examined.

11.4.3 Reversed source route
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The route is reversed when the walk ends without a malformed option, it has
met exactly one source route option, and that option, at bytes b to b + M -
1 with pointer P (byte b + 2), satisfies all of the following:

* M is at least 3 and M - 3 is a multiple of 4, so the option holds
  n = (M - 3) / 4 addresses (0 to 9).
* P = M + 1, so the route is complete and the request has reached its final
  destination.

Let S be the IP source of the request and R1 to Rn the addresses of the
option in the order received (R1 at bytes b + 3 to b + 6). The return route
is Rn, ..., R1, S, as Requirements for Internet Hosts -- Communication Layers
(RFC 1122), sections 3.2.1.8 and 3.2.2.6, asks. Its first address is the IP
destination of the reply, and the others form the option. The reply bytes
are listed below. The addresses are copied as received, and an address equal
to LOCAL_IP is not removed.

.. list-table::
   :header-rows: 1

   * - IP header bytes of the reply
     - Value
   * - 16-19 (destination)
     - Rn, or S when n is 0
   * - b
     - Type of the request's option (131 or 137)
   * - b + 1
     - M
   * - b + 2
     - 4
   * - b + 3 + 4 x (k - 1) to b + 6 + 4 x (k - 1), for k = 1 to n - 1
     - R(n - k)
   * - b + 3 + 4 x (n - 1) to b + 6 + 4 x (n - 1), when n is at least 1
     - S

The reply still leaves with the request's source MAC as its destination
MAC, which is the last hop of the route.

For example, a request from S = 10.0.0.9 to the local address 10.0.0.1 that
arrives with IHL 8 and the option bytes 131, 11, 12, 10.1.1.1, 10.2.2.2, 0 is
answered to 10.2.2.2 with the option bytes 131, 11, 4, 10.1.1.1, 10.0.0.9, 1.

11.4.4 Requests without a usable source route
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A request with options is answered without a route, to the destination S,
in each of the cases below. Its option bytes follow section 11.4.1, so they
are all 0 unless a Record Route or Timestamp option is returned.

* The walk meets no source route option.
* The walk meets a malformed option, before or after a source route.
* The walk meets two or more source route options. Internet Protocol
  (RFC 791) allows one per datagram, so no single return route can be
  chosen.
* The single source route has M less than 3, so it holds no pointer.
* Its pointer P is less than 4, or greater than M + 1.
* Its pointer P is M + 1, and M - 3 is not a multiple of 4.
* The source route lies after an End of Option List, where the walk does
  not reach it.

A single source route with P from 4 to M is incomplete, and the request is
not answered (section 11.4.6).

11.4.5 Record Route and Timestamp
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The first Record Route and the first Timestamp option that the walk meets
are updated to include the local host and are returned in the reply without
truncation, as Requirements for Internet Hosts -- Communication Layers (RFC
1122) section 3.2.2.6 recommends. Each is updated once, whether or not the
request also carries a source route, and the updates of the three options
are independent of each other because the options never overlap. The formats
are those of Internet Protocol (RFC 791), section 3.1. Byte numbers below are
IP header bytes, with the option at bytes b to b + M - 1 and its pointer P at
byte b + 2.

The Record Route option is handled as listed below.

.. list-table::
   :header-rows: 1

   * - Condition
     - Reply
   * - M less than 3, or P less than 4
     - Returned unchanged
   * - P + 3 at most M (room for an address)
     - LOCAL_IP in bytes b + P - 1 to b + P + 2, and P increased by 4
   * - P greater than M (full)
     - Returned unchanged
   * - P at most M and P + 3 greater than M
     - The request is not answered (section 11.4.6)

The Timestamp option carries the overflow count O in the high four bits of
byte b + 3 and the flag F in its low four bits. An entry is 4 bytes (a
timestamp) for F = 0, and 8 bytes (an address and a timestamp) for F = 1 and
F = 3. The option is handled as listed below, from the first row that
applies.

.. list-table::
   :header-rows: 1

   * - Condition
     - Reply
   * - M less than 4, P less than 5, or F not 0, 1 or 3
     - Returned unchanged
   * - P greater than M (full), O less than 15
     - O increased by 1, every other byte unchanged
   * - P greater than M (full), O equal to 15
     - The request is not answered (section 11.4.6)
   * - P + 3 greater than M for F = 0, or P + 7 greater than M for F = 1
       or 3 (room for part of an entry only)
     - The request is not answered (section 11.4.6)
   * - F = 0
     - T in bytes b + P - 1 to b + P + 2, and P increased by 4
   * - F = 1
     - LOCAL_IP in bytes b + P - 1 to b + P + 2, T in bytes b + P + 3 to
       b + P + 6, and P increased by 8
   * - F = 3, bytes b + P - 1 to b + P + 2 equal to LOCAL_IP
     - T in bytes b + P + 3 to b + P + 6, and P increased by 8
   * - F = 3, another address at P
     - Returned unchanged

The block keeps no time of day, so the timestamp T is not in milliseconds
since midnight UT and has its high-order bit set, as RFC 791 asks for such a
time. T is 2^31 plus the tick count ``ts_now`` modulo 2^31. The tick is
TICK.CYCLES clock cycles (section 6.3), 10 microseconds after reset. The
count is the one of a cycle between the request's /T/ on XGMII RX and the
reply's /S/ on XGMII TX, so with the bound of section 11.6 a verifier
accepts either of two consecutive counts. Multi-byte fields are in network
byte order.

11.4.6 Requests that are not answered
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A request whose walk ends without a malformed option is not answered in each
of the cases below. It is dropped and counted in ``ST_ICMP_UNANSWERED``.

* Exactly one source route was met and its pointer P is between 4 and M.
  The route is incomplete, so the request has not reached its final
  destination, and the block does not forward source-routed datagrams.
* The first Record Route has room for part of an address only. RFC 791
  calls such a datagram in error and discards it.
* The first Timestamp has room for part of an entry only, or it is full
  with an overflow count of 15. RFC 791 calls such a datagram in error and
  discards it, so the count never wraps to 0.

The block sends echo replies only and no ICMP error message, so no
Destination Unreachable (code 5, Source Route Failed) is sent for an
incomplete source route. The decision is made after the request has taken a
reply slot, so it holds its slot and its buffer space until it reaches the
head of the reply queue, as if it were answered (section 11.6). The count is
pulsed in the 13th cycle after the request's last beat reaches
tmb_ctl_proto on ``ctl_rx``, before the request leaves its slot.

11.5 Tags and urgency
---------------------

A reply leaves on the VLAN of its request, because the request's tags,
including their PCP and DEI, are copied into the reply unchanged. The reply
takes the URGENCY entry of CTRL_URGENCY of the cycle given in section 6.5,
and no tag is inserted, so the entry's PCP and DEI are not applied to the
tags. The entry's PCP is the priority whose pause holds the reply. With
DSCP_EN set, tmb_tag rewrites the DSCP of an untagged ICMP reply with the
entry's DSCP and updates its IP header checksum. The DSCP of a tagged ICMP
reply is the request's.

11.6 Capacity, drops and latency
--------------------------------

Requests are stored in a 2 KiB buffer as they arrive. Two replies are held,
one being sent and one waiting, and a request can be stored while a reply is
sent when both fit in 2 KiB. A request that arrives with two replies held,
or that does not fit the free space, is dropped and counted in
``ST_RX_CTL_DROP``. A request that section 11.4.6 does not answer is held
like a reply until every reply ahead of it has been sent, and is then
released without a frame. Frames with an error, frames shorter than 60
bytes, echo requests whose ICMP type and code do not both lie before the
last 8-byte beat of the frame, and frames that are neither of the two
requests above are discarded without a count. Replies are sent in arrival
order. ``ST_ARP_REPLIES`` and ``ST_ICMP_REPLIES`` count the replies sent.

A reply is offered to the scheduler (``arp_valid`` of tmb_ctl_proto) at most
16 cycles after the later of two cycles: the one in which the request's last
beat reaches tmb_ctl_proto on ``ctl_rx``, and the one in which the last beat
of the frame of tmb_ctl_proto ahead of it (a reply or an ARP request) is
taken. At the ports, on an idle transmit port with no other frame waiting or
being sent, with the CTRL token bucket (bucket 1) allowing a start and with
no 802.3x pause and no PFC pause of the priority of CTRL_URGENCY, the reply's /S/ is on
XGMII TX at most 48 cycles after the XGMII RX cycle that carries the
request's /T/. An empty CTRL bucket or a pause holds the reply for as long as
it holds any CTRL frame.

12 Receive Rules
================

12.1 Scope
----------

This section specifies what tmb_rx_parse and tmb_tcp_rx do with every
received frame, as seen at their ports. A reference model can predict from it
which frames appear on ``raw_rx`` and ``ctl_rx``, which segments reach
tmb_tcp_state, which payload bytes appear on ``rxp``, and which statistics
are counted. Sequence numbers are compared with 32-bit serial arithmetic
(a < b when the 32-bit difference a - b has its top bit set), which covers
the wrap at 2^32 for every window up to 2^30 bytes (window scale 14).

12.2 Input from the MAC
-----------------------

tmb_mac delivers each frame on ``rx_valid`` and ``rx_beat`` without preamble
and FCS. Byte 0 of the frame (the first byte of the destination address) is
in lane 0 of the beat with ``first`` set. Every beat of a frame is valid in
consecutive cycles, ``keep`` is all ones except on the beat with ``last``,
where it is contiguous from lane 0. ``error`` may be set only on the last
beat. A new frame may start in the cycle after the last beat of the previous
one. Assertions in tmb_rx_parse check these rules.

12.3 Classification
-------------------

12.3.1 Terms
~~~~~~~~~~~~

The terms used in the rules are defined below.

.. list-table::
   :header-rows: 1

   * - Term
     - Definition
   * - Addressed
     - The destination address equals ``glb_cfg.local_mac`` or has the group
       bit set (broadcast or multicast)
   * - Tags
     - Zero, one or two VLAN tags, each with TPID 0x8100 or 0x88A8, in any
       order. A third tag is not parsed, so the frame is of an other type
   * - EtherType
     - The two bytes after the tags
   * - Malformed IPv4
     - EtherType 0x0800 with version not 4, IHL below 5, total length below
       4 x IHL, or a frame that ends before the end of the IP header
   * - Truncated
     - An IPv4 frame shorter than the tag and Ethernet headers plus the IP
       total length. Bytes after the total length are padding and ignored
   * - Local
     - Destination IP equal to ``glb_cfg.local_ip``, MF clear and fragment
       offset zero
   * - TCP candidate
     - IPv4 that is not malformed, has a good header checksum, is local and
       has protocol 6
   * - Malformed TCP
     - Data offset below 5 or 4 x data offset above the TCP length (total
       length less 4 x IHL), or a frame that ends before the first TCP word
   * - Session hit
     - The CAM holds a valid entry whose peer IP equals the source IP, peer
       port the source port and local port the destination port. The index of
       the entry is the session

``glb_cfg.local_mac``, ``glb_cfg.local_ip`` and the CAM are read once per
frame, in a cycle between the arrival of the frame's headers and its last FCS
byte. A frame that meets a change of one of them in that span may be judged
by the old or the new value.

12.3.2 Destination of a frame
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A frame whose last beat has ``error`` set is never delivered and counts
nothing here, whatever its contents. Every other frame is handled by the
first row below that applies. "Dropped" means that the frame does not appear
on ``raw_rx`` or ``ctl_rx``, or that it appears with ``error`` set on its
last beat. A receiver of those streams discards such a frame, so a verifier
must accept either form.

.. list-table::
   :header-rows: 1

   * - Case
     - Destination
     - Statistic
   * - Not addressed
     - Dropped
     - None
   * - EtherType 0x0806 and the ARP target IP (ARP bytes 24-27) is local IP
     - ``ctl_rx``
     - None
   * - Other EtherType 0x0806
     - ``raw_rx``
     - None
   * - Malformed IPv4
     - Dropped
     - RX_NOT_IPV4
   * - IPv4 with a bad header checksum
     - Dropped
     - RX_IP_CSUM
   * - Truncated IPv4
     - Dropped
     - RX_NOT_IPV4
   * - TCP candidate with malformed TCP
     - Dropped
     - RX_NOT_IPV4
   * - TCP candidate with a bad TCP checksum (pseudo-header included)
     - Dropped
     - RX_TCP_CSUM
   * - TCP candidate without a session hit
     - ``raw_rx``
     - RX_CAM_MISS
   * - TCP candidate with a session hit
     - ``rxd`` descriptor (section 12.4), or dropped when there is no room
     - RX_INGRESS_DROP when dropped
   * - Local ICMP (protocol 1) with type 8
     - ``ctl_rx``
     - None
   * - Any other IPv4, including fragments and other destinations
     - ``raw_rx``
     - None
   * - Any other EtherType
     - ``raw_rx``
     - None

Every frame counts at most one statistic in this table. Frames on ``raw_rx``
and ``ctl_rx`` are the received bytes unchanged, in arrival order, with
``first``, ``last`` and ``keep`` as received. ``raw_rx_user.fcs_ok`` is 1 and
``raw_rx_user.vlans`` is the number of parsed tags. Both streams have no
ready. The first beat of a frame leaves 17 cycles after it arrived.

12.3.3 Room for a session segment
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A segment with a session hit is dropped and counts RX_INGRESS_DROP when any
of the following holds when its last beat has been checked: the descriptor
queue to tmb_tcp_rx and the descriptors that tmb_tcp_rx has set aside
(section 12.5.3) hold 8 together, or the segment has payload and
either the ingress buffer cannot hold its words or 32 descriptors with
payload are waiting to be freed. A descriptor waits until the payload mover
has taken the last of its bytes, which can be before they leave on ``rxp``,
because up to two beats wait at the output. With ``rxp`` stalled, 32 to 34
segments with payload are therefore taken before the first is dropped for
this limit, 34 when each of the first two delivers at most 8 bytes. A segment
without payload needs no ingress space. A segment that occupies the ingress
buffer uses ceil((p mod 8 + L) / 32) words of 32 bytes, where p is the frame
offset of its first payload byte less 2 and L is the payload length.

``ingress_used`` is the larger of the words in use (including a frame being
written) and eight times the payload descriptors waiting to be freed, so the
MAC's pause marks act on both limits.

12.4 Session descriptors
------------------------

12.4.1 Descriptor fields
~~~~~~~~~~~~~~~~~~~~~~~~

Each accepted segment is sent on ``rxd`` (valid and ready), in arrival order,
with the fields below.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - session
     - CAM index of the hit
   * - seq, ack, flags, window
     - TCP header fields, flags being the byte after the data offset
   * - opts
     - MSS (kind 2, length 4), window scale (kind 3, length 3, values above
       14 read as 14) and timestamps (kind 8, length 10). The walk steps over
       NOP (1) and options of any other kind with a length of at least 2. It
       stops at EOL (0), at a length below 2 and at an option that runs past
       the header. When a kind appears twice the later one is reported
   * - payload_len
     - TCP length less 4 x data offset
   * - payload_ptr
     - Ingress byte address of the first payload byte. It is valid only when
       payload_len is not zero, and then payload_ptr mod 32 is 0 or 4

12.4.2 Ingress buffer access
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The payload of a descriptor occupies the words from payload_ptr / 32 onward,
wrapping at word 256, and every word is in the RAM when the descriptor is
valid. ``ing_rd_en`` with ``ing_rd_addr`` reads one word, returned on
``ing_rd_data`` in the next cycle, where byte i of a word is bits 8i+7:8i.
Reads must not be issued in two consecutive cycles. For each descriptor with
payload, in descriptor order, tmb_tcp_rx pulses ``ing_free_valid`` once with
``ing_free_words`` equal to ceil((payload_ptr mod 32 + payload_len) / 32).
Descriptors without payload are not freed.

12.5 Segment processing
-----------------------

12.5.1 Window and acceptability
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

W is ``glb_cfg.rcv_window`` shifted left by ``glb_cfg.wscale`` (at most 14).
For session s, R is ``rx_mirror[s].rcv_nxt``. The segment length is
SL = payload_len + FIN. A segment is acceptable when:

* SL = 0 and W = 0: seq = R
* SL = 0 and W > 0: R <= seq < R + W
* SL > 0 and W = 0: never
* SL > 0 and W > 0: R <= seq < R + W, or R <= seq + SL - 1 < R + W

12.5.2 Segment events
~~~~~~~~~~~~~~~~~~~~~

Every descriptor produces exactly one ``seg`` event. The events of one
session leave in descriptor order. An event whose segment removes stored
segments (section 12.5.3), and the event of a descriptor set aside behind
it, can be passed by events of other sessions, and no other event is
passed. The event carries the descriptor's fields with ``accepted``, ``fin_take``
and ``ack_req`` chosen by the first row below that applies, where state is
``mirror[s].state`` when the descriptor is taken.

.. list-table::
   :header-rows: 1

   * - Case
     - accepted
     - ack_req
     - Effect and statistic
   * - State SYN_SENT
     - 1 when SYN or RST is set
     - NONE
     - Payload discarded, RX_PAYLOAD_DROP when accepted with payload
   * - State CLOSED
     - 0
     - NONE
     - Payload discarded
   * - RST set
     - 1 when acceptable
     - NONE
     - Payload discarded
   * - Not acceptable
     - 0
     - DUP
     - RX_UNACCEPTABLE
   * - ACK not set
     - 0
     - NONE
     - Payload discarded, RX_PAYLOAD_DROP when payload_len > 0
   * - seq > R, SL = 0
     - 1
     - NONE
     - None
   * - seq > R, payload_len = 0 (FIN only)
     - 1
     - DUP
     - The FIN is not taken
   * - seq > R, FIN already received
     - 1
     - DUP
     - RX_PAYLOAD_DROP
   * - seq > R, covered by a stored segment of the session
     - 1
     - DUP
     - None
   * - seq > R, a reorder slot is free
     - 1
     - DUP
     - Stored (section 12.5.3), RX_OUT_OF_ORDER
   * - seq > R, no reorder slot free
     - 1
     - DUP
     - RX_REORDER_DROP
   * - seq <= R, FIN already received
     - 1
     - DUP when new bytes or FIN, else NONE
     - RX_PAYLOAD_DROP when new bytes
   * - seq <= R, nothing new (SL - (R - seq) = 0)
     - 1
     - NONE
     - None
   * - seq <= R, new bytes, a stored segment now connects or FIN taken
     - 1
     - NOW
     - Delivered
   * - seq <= R, new bytes
     - 1
     - DELAYED
     - Delivered

RX_SEGMENTS counts every event. In the in-order rows, the new bytes
A = payload_len - (R - seq) are delivered up to the right window edge, which
is min(A, W) bytes, and the rest counts RX_PAYLOAD_DROP. FIN is taken when
A < W, and it advances R by one more and sets ``fin_rcvd``. "Covered" means
that a stored segment of the session starts at or before seq and ends at or
after the end of the part that would be stored. Bytes above a FIN that has
been received are never delivered.

``fin_take`` is 1 exactly when the event takes its FIN in an in-order row.
It is 0 in every other row, so a FIN beyond the window, a FIN above R and a
FIN on a stored segment are not taken, and it is 0 in an event whose
changes a control change overrides (section 12.5.5). A segment without ACK
changes no state, and its event has ``accepted`` and ``fin_take`` clear.

A retransmission of a FIN that has been taken ends exactly at R. Its FIN
flag is set and seq + SL = R while ``fin_rcvd`` is set, so it falls in the
row "Not acceptable". tmb_tcp_state tells it apart by that test on the
event's seq, payload_len and FIN flag and on ``rx_mirror[s]`` as seen with
the event. It is the received FIN that restarts TIME_WAIT.

12.5.3 Reordering
~~~~~~~~~~~~~~~~~

A stored segment keeps its bytes from seq up to the smallest of seq +
payload_len, R + W and the end of its 2 KiB slot (2048 - payload_ptr mod 32
bytes). The eight slots are shared by all sessions. After R advances, every
stored segment of the session with start <= R is removed, and R becomes the
largest end among them when that is above R. This repeats until no stored
segment starts at or below R. The ``seg`` event of the segment that caused
the advance is presented only after R has its final value, so
``rx_mirror[s].rcv_nxt`` seen with an event already includes every connected
slot. R is written to ``rx_mirror`` once for the segment's own bytes and
once more for each stored segment that extends it. A slot becomes free
again once its bytes have been delivered, which can be later than the
event when ``rxp`` is stalled.

The removals run one at a time, in the order of the segments' own
``rx_mirror`` writes, and the others wait in a queue. A removal starts in
the cycle after its segment's own write when none is running or waiting,
and otherwise in the cycle after the event of the removal before it has
been transferred. Descriptors of other sessions are taken meanwhile as if
no removal were in progress.

A descriptor of the session that is taken after such a segment and before
its event has been transferred is set aside, and so is a descriptor of a
session that already has a descriptor set aside. It leaves the header
stage in the cycle after it was taken, and the next descriptor can be taken
in the cycle after that. A set-aside descriptor is ready once its
session's event has been transferred, and ready descriptors are taken
again oldest first, except in the cycle of a transfer (below). A descriptor
on ``rxd`` is taken ahead of them, so a segment of one session does not
wait for the set-aside descriptors of another, as long as no ready
descriptor gets more than seven descriptors
ahead of it. For this the header stage keeps one count, which is 0 while
no set-aside descriptor is ready. When a descriptor becomes ready, the count
is raised to at least the number of set-aside descriptors older than it,
and each descriptor taken from ``rxd`` and each stop described below adds
one. Taking a descriptor again does not lower it, so no ready descriptor
has more descriptors ahead of it than the count. While the count is 7, and
in every cycle in which ``rxd`` gives no descriptor, a ready descriptor is
taken instead. The
first can be taken in the cycle of its session's transfer when the header
stage holds no descriptor, no event waits to leave it, no descriptor is
taken from ``rxd`` and no descriptor of another session is ready in that
cycle. When one is, the oldest ready descriptor of another session is taken
instead under the same conditions, ahead of older descriptors of the
transferred session.

A descriptor taken again is stopped when, in one of the three cycles after
it was taken, a descriptor of another session is on ``rxd``, the count is
below 6 and fewer than eight descriptors are set aside. The stopped descriptor leaves the header stage without effect
in that cycle and keeps its place among the set-aside descriptors, and the
descriptor on ``rxd`` is taken in the next cycle unless the count is then 7.
It is 7 after a stop only when seven descriptors are set aside and the
youngest becomes ready with a transfer in the cycle of the stop. A
descriptor taken again is judged against the final R and counts as taken
in the cycle of the take that is not stopped (sections 12.5.2 and 12.5.5).
At most eight descriptors
are set aside, and while eight are, ``rxd_ready`` is low. A descriptor
taken again is counted among them up to the fourth cycle after the take
that is not stopped. The
ingress words of a set-aside descriptor stay in use, and descriptors are
still freed in descriptor order (section 12.4.2).

Once the FIN is taken, no stored segment connects. The event that takes the
FIN discards every stored segment of the session in the cycle of its
``rx_mirror`` write, and R ends one above the FIN. A discarded slot is free
again from the next cycle, or from the cycle after its copy from the ingress
buffer is done when that copy is still queued.

12.5.4 Received payload stream
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``rxp`` is an AXI4-Stream with valid and ready. For each session the
bytes appear exactly once and in sequence order, from the R set by OPEN to
the final R (less one when FIN was taken). ``tdata`` lane 0 holds the lowest
sequence number of the beat, ``tkeep`` is contiguous from lane 0 and all ones
except on a beat with ``tlast``, ``tlast`` ends each delivered run (one
segment's new bytes or one drained slot), and ``tuser`` is the session.
Stalling ``rxp`` stalls only the payload mover. Segment events continue at
one descriptor per 6 cycles (measured by tb_tcp_rx, ``make test``), also
when a descriptor's segment connects stored segments, while the mover holds
up to 32 payload descriptors and 8 drains. The stored segments are removed
beside the descriptors of other sessions, one in every 3 or 4 cycles
(section 12.5.3).

12.5.5 Control changes
~~~~~~~~~~~~~~~~~~~~~~

``rx_ctl`` has no ready and is taken in any cycle. It is applied in the cycle
after it arrives, the apply cycle, and its write of ``rx_mirror`` is seen from
the cycle after that. OPEN sets R of the session to ``rx_ctl.rcv_nxt``, clears
``fin_rcvd`` and discards the session's stored segments. CLOSE clears
``fin_rcvd`` and discards the stored segments, and R keeps its value in the
apply cycle. A drain of stored segments still running in the apply cycle of
a CLOSE or OPEN stops after the slot in progress, and its event is then
sent. After a CLOSE, R is the end of the last slot drained. A removal of the
session that has not started by the apply cycle does not run, and its event
carries R as after the segment's own bytes. It is sent when it reaches the
head of the removal queue, or at once when it was still in the event
register in the apply cycle. A descriptor of the same
session taken in the apply cycle is judged against the new state, and so is
one that is set aside in the apply cycle (section 12.5.3). One taken in the
four cycles before the apply cycle
still produces its event, but changes no state, counts no RX_OUT_OF_ORDER,
counts RX_PAYLOAD_DROP only where its row in section 12.5.2, judged against
the state before the change, counts it, and its payload is discarded. One taken earlier is complete
and its changes stand until the change overwrites them.

tmb_tcp_state drives ``rx_ctl`` in the cycle of the write-back that causes
it (section 10), together with ``mirror_wr``. The apply cycle is therefore
the cycle in which ``sess_ev`` and ``cam_wr`` of that write-back are valid.

12.6 Latency
------------

A received frame changes no state before its last FCS byte has been checked.
No descriptor, segment event, mirror, ACK request, ARP entry or echo reply
depends on a frame whose last FCS byte has not arrived on XGMII RX, and a
frame with a bad FCS changes nothing except RX_FCS_ERR. The payload bytes of
a session segment are written to the ingress buffer as they arrive, and the
space of a frame that fails is reused.

Let F be the cycle that carries the last FCS byte of a session segment on
XGMII RX and N its length in bytes from the first byte of the destination
address to the last FCS byte. d is 0 when the frame's /S/ is in lane 0 and
N mod 8 is 1 to 4, and 1 otherwise. Every frame whose /S/ is in lane 4 has
d = 1, because the receiver sees such a frame through a view delayed by four
lanes. The segment's effects follow F by the cycle counts listed below
when the receive path holds no earlier frame (the previous frame's last FCS
byte came at least 8 cycles earlier and the descriptor queue is empty), the
segment connects no stored segment, and in tmb_tcp_state its session has
no event in progress and no other segment waits. An order frame is offered
in the cycle after its request on an idle port (section 6.5).

.. list-table::
   :header-rows: 1

   * - Effect
     - Cycle
   * - ``rx_mirror`` write of rcv_nxt and ``fin_rcvd``
     - F + 15 + d
   * - Transfer on ``seg``
     - F + 16 + d
   * - Entry into the TCB pipeline
     - F + 17 + d
   * - ``mirror_wr`` of snd_una, the window, both credits and ts_recent
     - F + 23 + d
   * - First order frame offered with the new acknowledgment number
     - F + 16 + d
   * - First order frame offered with the new TSecr
     - F + 24 + d
   * - First order request that sees the new credits
     - F + 25 + d
   * - /S/ of the ACK the segment requests at once (ACKREQ_NOW, or the
       ACKREQ_DELAYED that reaches DELACK.SEGS), on an idle transmit port
     - F + 29 + d

A request or frame before the cycle listed sees the session as it was
before the segment. The TSecr of a control segment follows the entry into
the TCB pipeline instead of ``mirror_wr`` (section 10.3.1). The ACK that the
segment requests at once is picked in F + 18 + d and carries the segment's
TSval as TSecr when the segment updates ts_recent, and ts_recent as it was
before the segment otherwise. Under any load a segment enters the pipeline
no earlier than F + 17 + d, and a control segment is offered no earlier than
8 cycles after its pick and starts no earlier than 3 cycles after its offer.
A segment with F > S - 28 - d is therefore never counted in the TSecr of a
control segment whose /S/ is in cycle S. The figures are measured by
``tcp_rx_latency`` (``make test``). The value d = 1 for a lane-4 frame with
N mod 8 of 1 to 4 is not checked by a test of ``make test``.

Outside these conditions the effects come later, and the rule below bounds
them under any load. The session segments that are given a descriptor
(section 12.3.3) are numbered j = 1, 2, ... in the order of their last FCS
bytes. F_j and d_j are F and d of segment j, and c_j is the number of stored
segments that segment j removes when R advances (section 12.5.3). For a
segment with c_j > 0, G_j is the cycle in which its removal starts, D_j the
cycle of its last ``rx_mirror`` write and X_j the latest cycle of its
transfer on ``seg``. q(j) is the last segment before j of the same session
with c > 0, and segment j can be set aside when q(j) exists (section
12.5.3). M_j is the largest X_r over the segments r < j with c_r > 0, and
X and M are 0 where there is none. W_j is the sum of 4 c_r + 5 over the
segments r > j with c_r > 0 and F_r + 15 + d_r <= E_j. P_j bounds the write
of a segment's own bytes when it is judged as first taken, and E_j bounds
it in every case. The lines below define them in the order of j.

.. code-block:: text

   P_1  = F_1 + 15 + d_1
   P'_j = max(F_j + 15 + d_j, P_(j-1) + 7)
   L_i  = max(F_q(i) + 17 + d_q(i) + 3 c_q(i), F_i + 13 + d_i) + 4
   P"_j = max(P'_j, E_i + 7 for every i < j that can be set aside
                    and has L_i < P"_j)
   P_j  = P"_j + 1 when M_j + 7 > P"_j, else P"_j
   E_j  = P_j                                      when j can't be set aside
   E'_j = max(P_j, X_q(j) + 4)
   Z_jk = max(F_k + 16 + d_k, X_q(j) + 12, Z_j(k-1) + 8 when k - 1 > j,
              E_h + 8 for every h < j that can be set aside
                    and has L_h < Z_jk)             for k > j when j can be set aside
   E_j  = max(E'_j, E_h + 7 for every h < j that can be set aside
                    and has L_h < E_j,
              Z_jk + 8 for every k > j with
                    F_k + 11 + d_k < E_j)           when j can be set aside
   G_j  = max(E_j + 1, M_j + 1)                    when c_j > 0, j can't be set aside
   G_j  = max(E_j + 1, M_j + 1) + W_j              when c_j > 0, j can be set aside
   D_j  = G_j + 4 c_j,  X_j = D_j + 4              when c_j > 0
   D_j  = E_j                                      when c_j = 0

Each descriptor ahead of a segment costs at most 7 cycles. Six of them are
the header stage of tmb_tcp_rx, and the seventh covers a ``seg`` transfer
that tmb_tcp_state holds while an event of the same session is in its
pipeline. A descriptor that is set aside costs 2 of them. A segment that
removes stored segments leaves the header stage in its sixth cycle, as any
other, and its removal starts after the removals whose segments were
written before it. Each stored segment costs the removal 3 cycles, and 4
when its write meets the write of a later descriptor. The transfer of the
removal's event waits for at most one event of another session and one
cycle that tmb_tcp_state holds it. A set-aside descriptor is taken in the
cycle of that transfer and writes its own bytes 4 cycles later, unless
older set-aside descriptors are taken first (E_h + 7) or later segments go
ahead of it (Z_jk + 8). Z_jk bounds the write of a later segment k that is
still in the header stage at the transfer, is taken again in the cycle of
the transfer or is taken from ``rxd`` ahead of j, counting 8 cycles for each
descriptor before it and one cycle for a stop. The rule counts every later
segment that reaches ``rxd`` before j is written, because one that reaches
it in the three cycles after a take of j stops that take, and also every
one taken before the transfer. A
descriptor is on ``rxd`` from C + 1 when the queue is empty. A set-aside descriptor that is taken
again before a descriptor reaches ``rxd`` holds the header stage until it
is stopped or done (the terms E_i + 7 of P"_j). L_i is the earliest write
of a set-aside descriptor's own bytes, and P"_j, Z_jk and E_j are the
smallest values that meet their lines.
A held event that was offered and stalled goes ahead of the event register
once, which adds one cycle behind a removal's transfer (M_j + 7). A set-aside segment that removes stored segments
can find removals of later segments ahead of it (W_j). The rule holds
while fewer than eight removals wait, which is always so unless a CLOSE or
OPEN has stopped a waiting removal and its slots have been used again.
A verifier that cannot tell whether a segment was
dropped at ingress may number it too, because an extra segment only raises
the bounds that follow. The effects of segment j come no later than the
cycles listed below, where T_j is E_j + 1 when c_j = 0 and D_j + 2 when
c_j > 0.

.. list-table::
   :header-rows: 1

   * - Effect
     - Latest cycle
   * - ``rx_mirror`` write of rcv_nxt and ``fin_rcvd`` for its own bytes
     - E_j
   * - ``rx_mirror`` write of the final R, after the stored segments that
       it removes
     - D_j
   * - Transfer on ``seg``, when tmb_tcp_state takes every event at once
     - T_j
   * - First order frame offered with the final R as acknowledgment number
     - D_j + 1
   * - Entry into the TCB pipeline
     - T_j + 7
   * - ``mirror_wr`` of snd_una, the window, both credits and ts_recent
     - T_j + 13
   * - First order frame offered with the new TSecr
     - T_j + 14
   * - First order request that sees the new credits
     - T_j + 15

A segment that is given a descriptor is checked against the queue in cycle
C = F + 10 + d. It then finds at most seven descriptors in the queue and set
aside together and one in the header stage of tmb_tcp_rx, and until it is
first taken only these are taken before it, each at most once more after
being set aside. Once it is set aside and ready, at most seven descriptors
are taken before it, counting older set-aside descriptors, descriptors
from ``rxd``, stops and a younger descriptor taken in the cycle of its
session's transfer together (section 12.5.3). A descriptor costs the
header stage 2 cycles when it is set aside and at most 8 when it goes on
(6, one cycle that tmb_tcp_state holds its transfer and one cycle of a held
event that goes ahead of it, which needs a removal of another session). A
stop costs at most 4 cycles. A set-aside descriptor is taken again only in
a cycle in which ``rxd`` gives none or the count of section 12.5.3 is 7,
and a stop needs a count below 6, so at most one take again is stopped
between C and the first take of a segment's descriptor. The removals that wait at any time end within 37 cycles,
counted as 4 c + 5 for each, because a run of removals starts from at most
eight stored segments and each further removal or stored segment needs a
descriptor of at least 6 cycles. Under any load the effects must come no
later than the cycles listed below.

.. list-table::
   :header-rows: 1

   * - Effect
     - Latest cycle under any load
   * - ``rx_mirror`` write of rcv_nxt and ``fin_rcvd`` for its own bytes
     - F + 121 + d
   * - ``rx_mirror`` write of the final R
     - F + 150 + d
   * - Transfer on ``seg``, when tmb_tcp_state takes every event at once
     - F + 152 + d
   * - Entry into the TCB pipeline
     - F + 159 + d

The count takes as the worst case for all four a segment that is set aside
behind a removal of its session which the first descriptor after C starts.
That removal is transferred by C + 47 after 37 cycles of removals, the
segment is taken
again behind up to seven descriptors, of which only those that meet
another session's removal cost 8 cycles, and it writes its own bytes by
C + 111. Its final R then follows after its own removal and the
removals ahead of it, at most 29 cycles later, because the segments that it
connects must have been stored by the set-aside descriptors ahead of it or
have shortened the removal it waited for. The transfer follows 2 cycles
later and the entry into the TCB pipeline 7 cycles after that. The count
assumes that fewer than eight removals wait, as the rule does.

The rule and the totals are counted from the costs of the design given
above, and the totals are the bound that the design must keep under any
load. The count of the totals does not cover a segment whose q(j) is itself
set aside, because the descriptors that pass q(j) and the removal of q(j)
then come ahead of the segment as well. ``make test``
measures the figures of the first table (tcp_rx_latency), checks the order
frames offered in E_j + 1, D_j + 1 and T_j + 14 and the request in T_j + 15
against the rule (rx_effect_load, rx_effect_load_drains), and measures the
fast retransmission behind segments that remove stored segments of other
sessions (tcp_fast_retransmit_rx_load, tcp_fast_retransmit_drain,
tcp_fast_retransmit_behind_drain_ack, tcp_fast_retransmit_behind_two_drains,
tcp_fast_retransmit_behind_aside_acks and its three variants).
The totals under any load are not measured.

12.7 Reset
----------

While ``rst_n`` is low no descriptor is taken (``rxd_ready`` is low),
``raw_rx_valid``, ``ctl_rx_valid``, ``rxp_tvalid`` and ``seg_valid`` are low,
and every statistic pulse is low. Reset clears the CAM valid bits, the
ingress pointers and descriptor count, every R and ``fin_rcvd``, the reorder
slots, the set-aside descriptors, the waiting removals and the mover queue. A frame in progress when reset is asserted is
lost. The first cycle after release accepts a CAM write, an ``rx_ctl`` change
and a frame start. ``rxd_ready`` rises in the second cycle after release,
because it is formed from a flop that reset holds low. No descriptor can be
waiting then, since the first frame after release takes longer than that to
reach a descriptor.

Because ``glb_cfg.local_mac`` and ``glb_cfg.local_ip`` reset to 0, a frame
received before LOCAL_MAC is written is addressed only when its destination
has the group bit set. A unicast frame is then dropped as not addressed
(section 12.3.2), even though tmb_mac counts it in RX_FRAMES.
