==============================
tmb_rx_parse Microarchitecture
==============================

1 Design
========

tmb_rx_parse takes one beat per cycle from the MAC with no backpressure. It
parses each frame as it streams past, writes any TCP payload into the ingress
buffer, looks the 4-tuple up in the CAM, and decides the frame's destination
before the frame leaves a 16-cycle delay line. Raw and control frames are
sent from the end of the delay line. Session segments are sent as
descriptors once the frame's last checks are done, and a segment that fails
is rolled back out of the ingress buffer. The rules seen at the ports are in
the receive path rules (section 3 and 4).

The dataflow is shown below.

::

   rx_beat --> raw register --> shifted beat (S1) --+--> field capture --> lookup trigger --> CAM (2 stages) --> decision
                 |                                  +--> checksum lanes (S2 sums)                                 |
                 |                                  +--> payload beats --> ingress writer --> RAM 256 x 256       |
                 |                                  +--> end record --> option walker (5 stages) --> verdict <----+
                 |                                                                                    |
                 +--> delay line (16) ----------------------------------------> raw_rx / ctl_rx    rxd queue (8)

The sub-modules are listed below.

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - tmb_rx_hdr
     - Shifted beat, Ethernet, IPv4, TCP and ARP field capture, checksum
       sums, lookup trigger, end record, payload beats
   * - tmb_rx_cam
     - 64 entries in flops, write register, key register, compare stage,
       encode stage
   * - tmb_rx_tcp_opts
     - Option walker, four stages of ten positions
   * - tmb_rx_ingress
     - Word assembly, write queue, pointers, descriptor count, ingress RAM
   * - tmb_rx_dispatch
     - Delay line, route and late-drop queues, raw and control streams
   * - tmb_rx_desc_queue
     - Eight-entry descriptor queue with flop outputs and a fill count
   * - tmb_rx_parse
     - Decision, TCP checksum fold, verdict, statistics

2 Header parsing
================

2.1 Shifted beat
----------------

The raw beat is registered, and the next cycle forms a shifted beat holding
frame bytes 8n+2 to 8n+9 from the registered beat and two lanes of the
following one. After the 14-byte Ethernet header and any 4-byte tags, every
IPv4 and TCP header word then sits whole in one half of a shifted beat, so
field capture is a compare of a 9-bit word index and a 2:1 half select. The
word index of the IPv4 header is 3, 4 or 5 for zero, one or two tags. The
TCP header starts at word 3 + tags + IHL, which is also where the lookup is
triggered. Ethernet fields (destination address and the three EtherType
positions) are taken from the raw beats one cycle earlier, so they are ready
when the first IPv4 word is captured.

Every captured field has a next-value form used in the same cycle, so the
lookup trigger and the end record see a field that arrives in the trigger or
last beat.

2.2 Checksums
-------------

Each shifted beat is masked per byte lane for the IPv4 header (words from the
IP start to the IP start plus IHL) and for the TCP sum (the source and
destination addresses, then every byte from the TCP start up to the IPv4
total length). The masked beats are registered, and the next stage adds four
16-bit words into a 32-bit accumulator per sum. The IP sum is folded two
cycles after the trigger. The TCP sum has the protocol and TCP length added
and is folded in two further stages at the frame end. Bytes past the IP total
length (Ethernet padding) are excluded, and an odd last byte is the high byte
of its word.

2.3 Lookup trigger and decision
-------------------------------

The trigger fires once per frame, at the shifted beat that holds the TCP or
ICMP first word (IPv4), the ARP target address (ARP) or the first word after
the tags (other types), or at the last beat if that comes first. Triggers are
therefore in frame order and at most one per cycle. The CAM registers the
key, compares all 64 entries in the next cycle and encodes the match in the
cycle after, so the decision is formed three cycles after the trigger
together with the folded IP checksum. The decision is pushed into the route
queue of the dispatcher and the verdict queue. A write on ``cam_wr`` is
registered at the port and changes its entry one cycle after it arrives, so
a lookup compares against it from the second cycle after the write.

The pipeline for the worst-case header (two tags and IHL 15) is shown below,
counted from the cycle f of the first raw beat.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - f+10
     - Raw beat 10 holds the TCP ports
   * - f+12
     - Shifted beat 10 in S1, trigger, CAM key loaded
   * - f+13
     - CAM compare, IP sum complete
   * - f+14
     - CAM encode, IP checksum folded
   * - f+15
     - Decision pushed
   * - f+16
     - Beat 0 at the end of the delay line takes the decision
   * - f+17
     - First beat on ``raw_rx`` or ``ctl_rx``

2.4 Option walker
-----------------

Option words are captured into a 40-byte register. At the frame end the
bytes are walked by four registered stages of ten positions each. Each stage
carries a vector of reached option starts. A reached NOP marks the next
position, and a reached option with a valid length marks the position after
it and records MSS, window scale or timestamps. A run of NOPs is an AND-OR
chain of depth ten inside one stage. The rest of the end record travels with
the walker as a type-parameterized side band.

3 Ingress buffer and verdict
============================

3.1 Writes and rollback
-----------------------

The payload of every TCP candidate is written from the shifted beat that
holds its first byte, four beats to a 32-byte word, so payload_ptr mod 32 is
0 or 4. A word goes to a two-entry write queue when it is full or holds the
last payload byte. The single-port RAM (tmb_ram_sp, 256 x 256) gives reads
from tmb_tcp_rx priority. Because reads never come in consecutive cycles,
the queue drains within two cycles and never holds more than two words.

The write pointer of a frame is saved at its first word. The verdict, five
cycles after the end record, either commits the words or moves the write
pointer back. The next frame cannot write before it, because its payload
starts at least six beats after its first beat. An assertion checks this, and
another checks that the write queue is empty when a descriptor is released.
Words are freed by ``ing_free`` in descriptor order.

3.2 Verdict
-----------

The verdict runs once per frame, seven cycles after the last raw beat, with
the frame's decision, the end record, the options and the TCP checksum. It
pushes the descriptor, commits or rolls back the ingress words, pushes the
late-drop flag that sets ``error`` on the last beat of a raw or control frame,
and pulses at most one statistic. The descriptor queue holds eight
descriptors in tmb_rx_desc_queue, a head register and a ring of seven
entries. ``rxd`` is the head register and ``rxd_valid`` a flop of its own, so
both ports leave flops. A FIFO whose head is read from the array would be
synthesized as a memory whose read register sits on the address, with the
entry mux between that flop and the port. At most 32 payload descriptors may
wait for their words to be freed, which bounds the mover queue in
tmb_tcp_rx.

A session segment is pushed only when the descriptors in the queue and those
that tmb_tcp_rx has set aside number fewer than eight together. The queue
gives its fill count (the ring count plus the head valid flop), and
``rxd_aside`` gives the count of set-aside descriptors from a flop in
tmb_tcp_rx. The verdict adds the two and compares the sum with 8, and a
segment that finds no room is dropped with RX_INGRESS_DROP. A descriptor
that tmb_tcp_rx holds in its header stage is in neither count.
An assertion checks that the queue is never full when the sum leaves room.

4 Timing
========

Every stage holds at most one 32-bit add or compare after a small mux. The
longest path of each stage, from a Yosys and OpenSTA run of the unit alone
after ``repair_design`` without placement (ASAP7 slow corner, 2,560 ps clock,
50 ps uncertainty, 1,536 ps input and output delay on every port), is listed
below. Wires are not yet counted in these figures.

.. list-table::
   :header-rows: 1

   * - Stage
     - Logic
     - Delay
   * - S2 accumulate
     - 4-input 16-bit carry-save tree and 32-bit add into ``tcp_sum``
       and ``ip_sum``
     - 1,294 ps
   * - Option walker stage
     - Ten chained AND-OR levels and a ten-way value mux
     - 1,273 ps
   * - CAM encode
     - 64-bit lowest-match encoder
     - 893 ps
   * - Field capture to the CAM key
     - Tag count, word compare, half select
     - 917 ps
   * - CAM compare
     - 64 parallel 64-bit equality trees
     - 586 ps
   * - ``ing_free_words`` to the free pointer
     - Input to a 9-bit add
     - 457 ps after the input delay

``rxd_aside`` leaves a flop in tmb_tcp_rx and meets the queue's fill count
in a 5-bit add and compare ahead of the push and the drop statistic. The
figures above do not include this path. The unit has no path from an input
to an output. The placed figures are in the timing document.
The option walker stages are one packed register array, so synthesis keeps
them as flops and infers no memory. As an unpacked array they were inferred
as a 5,096-bit memory, which the flow refuses above 4,096 bits. The largest
inferred memory is now the CAM key array of 4,096 bits.

5 Memories and storage
======================

The storage is listed below.

.. list-table::
   :header-rows: 1

   * - Storage
     - Size
     - Implementation
   * - Ingress buffer
     - 256 x 256 bits
     - tmb_ram_sp, one fakeram7_256x256
   * - CAM
     - 64 x 65 bits
     - Flops
   * - Delay line
     - 16 x 76 bits
     - Flops
   * - Descriptor queue
     - 8 x 205 bits
     - Flops (tmb_rx_desc_queue)
   * - Option walker and end pipeline
     - 5 x about 480 bits
     - Flops

6 Verification
==============

The unit testbench (dv/unit/rx_parse) builds frames with an independent
builder and checksum, predicts every destination, descriptor, payload byte
and statistic with its own model, and acts as tmb_tcp_rx on the ingress
ports. It holds ``rxd_aside`` at 0, so the drop for set-aside descriptors is
not exercised there. It was run with
``scripts/run_unit_tests.sh build/unit rx_parse`` and passes. It covers the
cases listed below.

.. list-table::
   :header-rows: 1

   * - Test
     - Content
   * - directed
     - 0, 1 and 2 tags, IHL 5 to 15, MSS, window scale, timestamps, NOP,
       EOL, unknown and bad-length options, bad IP and TCP checksums,
       malformed IPv4 and TCP headers, MAC errors and runts, CAM miss, ARP
       for the local and another address, ICMP echo and other ICMP,
       fragments, UDP, IPv6, foreign and multicast addresses, a datagram cut
       short without an error
   * - full rate
     - 3,000 back-to-back 60-byte segments (64-byte frames) at 10 and 11
       cycles, random sessions, no drop
   * - random
     - 1,500 mixed frames with random tags, IHL, options and errors, gaps
       from 0 to 4 cycles
   * - ingress full
     - Payload left unread, predicted drops, header-only segments still
       passing, buffer emptied afterwards
   * - reset
     - Reset in the middle of a frame, CAM write and frame in the first
       cycles after release
   * - first cycle
     - Reset in the middle of a frame, then a frame whose first beat is in
       the first cycle after release, once each for a session segment (its
       CAM entry written in the same cycle), a raw frame and an ARP request.
       With the configuration at its reset values, a unicast frame is
       dropped and broadcast raw and ARP frames are delivered

Five single-line faults were injected by hand (checksum compare, protocol
compare, NOP handling, hole-fill ACK and a packer boundary) and each made the
unit tests fail. The 200,000-frame target over 64 sessions and pause
generation are left to the top-level tests.
