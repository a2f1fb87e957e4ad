===============================
tmb_ctl_proto Microarchitecture
===============================

1 Design
========

tmb_ctl_proto answers ARP requests and ICMP echo requests for the local IPv4
address, and resolves the next hops of sessions in ARP mode. Each frame from
tmb_rx_parse is written into a 2 KiB echo buffer as it arrives. At a good
last beat the frame is classified, and the first 88 bytes of the reply are
built from the captured header into a reply slot. tmb_icmp_route then edits
the IP options, destination and checksums and the ICMP type and checksum of
an echo reply in place in that slot, in a fixed pipeline. Bytes from 88 on
are sent unchanged from the buffer. Every ARP request or reply that reaches
the unit also updates the ARP cache (tmb_arp_cache), which answers the
lookups of tmb_host, sends requests through tmb_arp_req_tx, and ages its
entries. Replies and requests share the unit's one transmit source.

The dataflow is shown below.

::

   ctl_rx --> input register --> echo buffer (write port)
                    |
                    +--> header capture (11 beats) --> classify --> header build
                                                  |     |               |
                                    learn (sender IP, MAC)         reply slots (2 x 88 bytes)
                                                  |                  |        ^
                                                  |           view (64 bytes) | edits
                                                  |                  v        |
                                                  |          tmb_icmp_route (11 steps)
                                                  |
   lookup, result, event <--> tmb_arp_cache <-----+     echo buffer (read port)
                                   |                    |
                              tmb_arp_req_tx      reply beat register
                                   |                    |
   arp_valid / arp_desc / arp_beat <-- frame mux (turns) +

2 Receive
=========

2.1 Storage
-----------

The echo buffer is a ring of 256 words of 8 bytes with a write pointer and a
commit pointer. Every beat of a frame is written at the write pointer. At a
good last beat the commit pointer moves past the frame. Otherwise the write
pointer returns to the commit pointer, so a bad frame leaves no trace. The
space in use runs from the start of the oldest stored frame to the write
pointer, and a beat that finds the ring full marks the frame as lost.

The buffer is a tmb_ram_1r1w of 64 x 256, which maps to two
fakeregfile_128x64. The receive stream has no ready and a reply must stream
one beat per cycle, so a frame can only be stored while another is sent if
the buffer has a read port and a write port. A single-port macro would
force every frame that arrives during a reply to be dropped.

2.2 Classification
------------------

The first eleven beats are also held in flops, which cover every IP option
byte and the ICMP checksum for any tag count. At the last beat the EtherType
at byte 12 is examined. A TPID of 0x8100 or 0x88A8 there, and again at byte
16, gives zero, one or two VLAN tags, and the L3 header starts at byte E =
14, 18 or 22. The checks made are listed below. A frame that passes none is
discarded without a count.

.. list-table::
   :header-rows: 1

   * - Kind
     - Accepted when
   * - ARP request
     - EtherType 0x0806, hardware type 1, protocol 0x0800, lengths 6 and 4,
       opcode 1, target protocol address equal to ``glb_cfg.local_ip``
   * - ICMP echo request
     - EtherType 0x0800, version 4 and IHL of 5 or more, not a fragment,
       protocol 1, destination equal to ``glb_cfg.local_ip``, ICMP type 8
       and code 0 taken from a beat before the last

The ICMP header starts at byte T = E + 4 x IHL, which lies between 34 and 82
and is 2 or 6 modulo 8. The tags and the IHL are all in beats 0 to 2, so T is
latched from the header flops while beat 3 arrives. The type, code and
checksum are then taken from the stream in the beats that carry them, which
keeps the variable offset out of the classification path. The checksum can
come in the last beat, and tmb_icmp_route reads it a cycle after the commit,
before any later frame can reach its own ICMP header. A type that
would only arrive in the last beat belongs to a cut ICMP header, and the
frame is not an echo request.

A frame is stored only when its last beat has no error, it has at least 8
beats (60 bytes), it was never short of buffer space, and one of the two
reply slots is free. A frame of a valid kind that fails on space or slots is
dropped and counted in ``ST_RX_CTL_DROP``. Errored frames are not counted
again here.

3 Reply
=======

3.1 Header build
----------------

The reply header is formed in the cycle after the last beat, from the
captured header, and written into the reply slot, which holds the first 88
bytes of the reply. The next frame can overwrite the captured header at the
end of that cycle at the earliest, so no copy of it is kept. The VLAN tags
and every byte not listed below are kept. The rewritten fields of each reply
are listed below, with offsets counted from E.

.. list-table::
   :header-rows: 1

   * - Reply
     - Rewritten fields
   * - Both
     - Destination MAC = source MAC of the request, source MAC =
       ``glb_cfg.local_mac``
   * - ARP
     - Opcode 2 (E+6), sender = local MAC and IP (E+8), target = the
       request's sender MAC and IP (E+18)
   * - ICMP
     - TTL 64 (E+8), source IP = the request's destination (E+12),
       destination IP = the request's source (E+16)

The IHL and total length are kept. The options, the IP destination of a
reversed route, the IP header checksum, the ICMP type and the ICMP checksum of
an echo reply are then edited in the slot by tmb_icmp_route (section 3.2). A
slot is offered, or released without a frame when the request is not
answered, once tmb_icmp_route has written its checksum, 11 cycles after the
commit. ARP frames pass through the same pipeline with nothing written, so
replies leave in arrival order.

3.2 Echo reply options
----------------------

tmb_icmp_route applies the rules of interface section 11.4. It holds no copy
of the option bytes. It reads the slot of the latest request through a view
of 64 bytes that starts at the IP header (a mux by slot and tag count), and
writes the slot through a byte mask on the same 64 bytes. The steps after the
commit are listed below.

.. list-table::
   :header-rows: 1

   * - Step
     - Work
   * - 0
     - Header build writes the slot, the ICMP checksum and ``ts_now`` are
       latched
   * - 1
     - Every option byte is decoded in parallel as if an option started
       there: stop (End of Option List, outside the options, malformed),
       source route, Record Route, Timestamp, and the offset of the next
       option
   * - 2
     - Each 8-byte chunk is walked from each of its 8 entry bytes in
       parallel, which gives 40 results (exit offset, stop, malformed, source
       routes met and where, first Record Route, first Timestamp)
   * - 3
     - The walk crosses the 5 chunks, each picking the result for the entry
       byte left by the one before
   * - 4
     - Length, pointer and flags of the three options read by index
   * - 5
     - The action on each option decided (reverse, insert, count an
       overflow, keep, not answered), the address listed at a Timestamp's
       pointer compared with LOCAL_IP, and the route moved to byte 0 and read
       backwards as Rn, R(n-1) to R1, S
   * - 6
     - Changed option bytes formed and written: the return route shifted
       back to its offset, inserted addresses and timestamps, pointers and
       overflow count, and No Operation or 0 outside the returned options.
       The destination, ICMP type and ICMP checksum (RFC 1624 eqn. 3) are
       written in the same cycle
   * - 7
     - The 29 words of the edited IP header other than its checksum added
       in groups of three, read through the view
   * - 8
     - The 10 group sums added into 4
   * - 9
     - The 4 sums added
   * - 10
     - The sum folded and its complement written as the IP header checksum,
       and the slot marked ready, or to be released when the request is not
       answered

The latest request is latched at its commit and read through step 7. The
next request commits 8 cycles later at the earliest, so the view never
moves while a request still reads it, and the steps after step 7 carry their
own slot and tag count. Steps 1 to 5 are recomputed in every cycle from the
view, which holds still from step 1 to step 6, so their flops need no enable.
Only the two writes and the result are gated by the step flags. The header
reads of step 4 have a step of their own because the first synthesis run,
with them in step 5, missed timing by 66.1 ps from the view select through
the Timestamp's listed address to its insert decision.

Bytes that keep their request value are not written, and an inserted field
takes byte o mod 4 of its value rotated by the field's offset, so no byte
needs an index of its own. The three returned options never overlap, so each
option byte is formed by at most one option's terms.

The walk is split this way because an option list can hold 40 options of one
byte each. A serial walk would chain 40 decodes and adds in one cycle, while
here step 2 chains at most 8 single-gate steps on precomputed matches and
step 3 chains 5 table selects. No step adds more than three operands. The
route moves are byte shifters of six levels over 40 bytes, and the reversal
is a word mux of ten inputs. The timestamp is ``ts_now`` with bit 31 set,
taken in step 0.

3.3 Transmit
------------

A reply is offered when its slot is ready. The descriptor carries the frame
length of the request, ``prio = glb_cfg.urgency[glb_cfg.ctrl_urgency]`` of the
offer cycle and ``tag_mode = TAG_NONE``, because any tags are already in the
frame. Beats 0
to 10 come from the slot. Beat k from 11 on is read from the buffer one cycle
before it is loaded, which is safe because ready stays high once beat 0 has
transferred. The slot and its buffer space are released, and
``ST_ARP_REPLIES`` or ``ST_ICMP_REPLIES`` pulses, in the cycle after the last
beat transfers. A slot marked to be released is dropped when it reaches the
head of the queue, in the cycle it would have been offered. The route
pipeline marks it in its last step, and ``ST_ICMP_UNANSWERED`` pulses in the
next cycle, the 13th after the request's last beat on ``ctl_rx``.

The reply is offered 15 cycles after the request's last beat on ``ctl_rx``
when nothing is ahead of it: one cycle in the input register, the eleven
steps, the offer, and the choice of the output owner (section 4.3).

4 ARP resolution
================

4.1 Cache
---------

tmb_arp_cache holds 16 entries in flops, each with a state (free, pending,
resolved), the VLAN, the next-hop IP, the MAC, the tick of its last
confirmation, the tick of its last request and a request count. The VLAN and
the IP form the key, and entries never hold one key twice, which an assertion
checks. Ages are
taken from the low 24 bits of ``ts_now``, the tick count of tmb_timer, so the
cache and the connection timers share one tick.

The VLAN is kept in key form, as a tag mode, a VID and an S-VID with the IDs
that the mode does not use set to zero. The reserved mode 3 and a lone C-tag
with VID 0 (a priority tag) are turned into untagged. A lookup is put in key form as it enters the cache. tmb_ctl_proto
gives a learned frame's VLAN in the same form from its tag stack, and passes
to learning only the frames whose stack is none, one C-tag, or an S-tag
followed by a C-tag (interface section 11.3.3). The same key is sent with
every request of the entry as the tags that tmb_tag inserts.

Three agents change the table. Learning and lookups compare a key (58 bits)
with all 16 entries in parallel in one stage and act in the next, so no
stage holds both the compare and the write decode. They share one set of
comparators, and a lookup waits in its first stage while a learned frame
uses it. Learning has priority: while a frame is in its two stages, lookups
and the scan wait, so neither acts on an entry changed under it. The tick
count from ``ts_now`` is registered at the input, so the age subtract of the
scan starts from a flop. The agents are listed below.

.. list-table::
   :header-rows: 1

   * - Agent
     - Stage 1
     - Stage 2
   * - Learning
     - VLAN and sender IP compared with every pending or resolved entry
     - The matching entry becomes resolved with the sender MAC, confirmed
       now. Event RESOLVED (was pending) or CHANGED (new MAC)
   * - Lookup
     - VLAN and next hop compared, and the victim chosen (lowest free, else
       lowest resolved not in use)
     - HIT, WAIT or FULL. A miss takes the victim as pending. A match freed
       by the scan since stage 1 is taken again for the same key
   * - Aging scan
     - One entry per cycle is read, with its age and time since its last
       request
     - Request due, failure or expiry decided, and acted on a cycle later

The scan acts two cycles after it reads an entry. It drops its decision when
learning or a lookup wrote the table in any of those cycles, and the entry
is visited again 16 cycles later. A due request also waits while the request
slot is full. Every action therefore falls within 32 cycles of the tick in
which it is due when the table is quiet. After each lookup the cache takes
no other lookup for four cycles, which is the time tmb_host needs to show
the new session in its in-use vector, so a resolved entry that a session has
just been bound to is never taken as a victim.

4.2 Requests
------------

The request slot holds the address and tags of one request. tmb_arp_req_tx
takes it, latches the local MAC and IP, and streams the 60-byte frame of
interface section 11.3.6 as eight beats with descriptor length 60, the
urgency table entry of CTRL_URGENCY (taken with the local MAC and IP) and the
entry's tags for tmb_tag to insert.

4.3 Output
----------

Replies and requests take turns by frame. The owner of the output is chosen
in the cycle before its first beat is shown and held until its last beat
transfers, so the output mux selects from a flop and a shown beat never
changes before it is taken. Each frame gives up that one cycle. When both
wait, the one that did not send last goes first.

5 Capacity
==========

Two reply slots are kept, one being sent and one waiting. A frame is stored
while a reply is sent whenever the two fit in 256 words together, which holds
for any reply of up to 1 KiB and, for example, a full-size echo of 191 beats
with any frame of up to 65 beats. A request that is not answered holds its
slot and its buffer space until it reaches the head of the queue, as
interface section 11.6 states.

6 Assertions
============

The assertions check the transmit source rules (a_hold_until_ready,
a_ready_through_frame, a_out_hold_until_ready, a_owner_shown), the buffer
bound (a_ring_bound), the slot count (a_slot_bound, a_pop_sent), that the
header build is free when a frame is committed (a_build_free) and that no
reply is shorter than 60 bytes (a_reply_min_length). tmb_icmp_route checks
that a request is latched only when the previous one is no longer read
(a_start_spacing), that its two slot writes never meet (a_writes_apart),
that a reversed route lies inside the options and holds at most 9 addresses
(a_route_inside), that an inserted address or timestamp lies inside the
options (a_insert_inside), that Record Route and Timestamp are found at
different offsets (a_options_apart), and that a route option is found inside
the options (a_walk_ends). tmb_arp_cache checks
that no two entries hold one key, that a learned VLAN and address match at
most one entry, that a lookup's VLAN is in key form, that learning, lookups and the scan never write in one
cycle, that a request is held until it is taken, and that a victim is free
or resolved and unused. tmb_arp_req_tx checks its own offer rules.

7 Verification
==============

The unit testbench (dv/unit/ctl_proto) runs under Verilator with assertions
on. It builds ARP and ICMP echo requests with zero, one and two tags and echo
data of 0 to 1472 bytes, and compares every reply byte-for-byte with a reply
built in the testbench, where both IP and ICMP checksums are computed from
scratch. Echo requests carry IP options (Record Route, Timestamp or Loose
Source Route with NOP and End of Option List padding) at random IHL, and
every IHL from 5 to 15 is sent with every tag count, with the expected
reply's header and ICMP checksums also checked to sum to 0xFFFF. Echo
requests whose ICMP header is cut by the end of the frame get no reply.

The expected option bytes and destination come from a serial walk of the
options written in the testbench from interface section 11.4. Loose and
strict source routes of 0, 1, 2, 8 and 9 addresses are sent alone, after
NOPs, after a Record Route, before a Timestamp, between both, and before an
End of Option List that hides a second route, with End of Option List or NOP
padding. Each goes with zero, one and two tags, and every reply must carry
the reversed route. Incomplete routes (pointer 4, 8, 11 and 36), bad
pointers (0, 5, 13), a route of length 2 and 5, a second option of length 0
or 1 or running past the header, a type byte in the last option byte, two
routes, a route after End of Option List and a route running past the header
must all be answered without a route, except the incomplete routes and the
pointer of 5, which are not answered. Record Route and Timestamp options are sent alone, together with
routes, twice, after End of Option List and behind a malformed option: room
for one address, full, pointer below 4, room for part of an address, length 2
and misaligned pointers, and Timestamps of flags 0, 1, 2 and 3 with room,
full at overflow counts 0, 14 and 15, room for part of an entry, a listed
address equal to LOCAL_IP or not, pointer 4 and length 3, each with every tag
count. The expected timestamp is ``ts_now`` with bit 31 set, with the tick
count held while replies are checked exactly. A second run with a running
tick count across bit 31 accepts any count from the request to the reply's
first beat. The offer of every reply with nothing ahead of it is checked to
come at most 16 cycles after the request's last beat (interface section
11.6), over the 200 single requests and the running timestamps.
300 random option lists (half of them
holding one route that fits, 30 of them reversed in the current run, with Record
Route and Timestamp options of random flags, pointers and counts) and 60
back-to-back pairs of short frames with and without routes, mixed with ARP
requests, follow. Routed echoes are then followed at once by 1 to 9 one-beat
frames that end while the route is formed.

It also checks that errored and foreign frames get no reply, that a third
frame is dropped while two slots are held, that a second full-size echo is
dropped for lack of buffer space, that a frame is stored while a reply
streams, the statistics counts, and a reset in mid-traffic followed by a
request right after release.

The ARP part drives lookups and the in-use vector as tmb_host would and
compares every request byte-for-byte with the frame of interface section
11.3.6, with its descriptor (length, urgency table entry, tags). It checks a miss with
one tagged request within 56 cycles, the answer's RESOLVED event and MAC, a
hit, two lookups of one address sharing an entry and its one request, three
lost requests 20 to 78 cycles apart followed by FAILED and no further
request, a lost reply answered on the retry, the refresh of two entries in
use no earlier than the refresh age, a changed MAC (CHANGED), a request from
a cached next hop that is both answered and learned, expiry of an unused
entry without a request, unanswered refresh retries followed by expiry,
and after a reset the allocation of the lowest free entry, FULL with every
entry pending or in use, and the reuse of a resolved entry once it leaves
use.

After a further reset, one next hop is looked up on four VLANs (untagged,
C-tag VID 10, C-tag VID 11, and S-VID 300 with VID 10), which must take four
entries and send one request with each VLAN's tags. Answers with a single
S-tag, with two C-tags, with a C-tag before an S-tag, with another VID and
with another S-VID must change nothing. The four answers, sent in another
order than the lookups with random PCP and DEI, must each resolve only the
entry of their VLAN, and each VLAN must then hit its own entry and MAC.
Lookups with unused IDs set, and in the reserved tag mode 3, must hit the
entry of the VLAN they stand for, and a new MAC on one VLAN must change that
entry alone. A lookup with a C-tag of VID 0 must send an untagged request and
be resolved by an untagged answer, and an untagged lookup must be resolved by
an answer with a C-tag of VID 0 and random PCP. A lookup with an S-tag and a
C-tag of VID 0 must ignore an untagged answer and an answer with the S-tag
alone, and be resolved by one with both tags. A sweep of 16 offsets starts a lookup at every cycle around the learn
of the answer to its pending entry, and checks that each gives either a hit
after the entry was resolved or a wait ended by exactly one RESOLVED event
(the run reaches both). A second sweep starts a lookup at every cycle
across the failure of its pending entry, and across the expiry of its
resolved entry, and checks that every WAIT is ended by a later event of its
entry and that no HIT names an entry that had already expired (the run sees
ten lookups within four cycles of the scan freeing the entry). The run ends
with ``PASS``.
