============================
tmb_tcp_rx Microarchitecture
============================

1 Design
========

tmb_tcp_rx owns the receive sequence space. A header stage judges every
descriptor from tmb_rx_parse against rcv_nxt and the advertised window,
updates rcv_nxt and the reorder slot table, and sends one segment event to
tmb_tcp_state. When a segment's bytes reach stored segments of its session,
its event goes to a drain sequencer, which removes the connected slots one at
a time and advances rcv_nxt while the header stage goes on with the next
descriptor. Removals that cannot start at once wait in a removal queue. A
later descriptor of a session whose removal is running or waiting is set
aside and taken again once the removal's event has left. The header stage
and the sequencer queue payload work for a separate mover, which copies bytes
from the ingress buffer to ``rxp`` or into the reorder buffer, drains stored
slots and frees ingress words in descriptor order. Host backpressure on
``rxp`` stalls only the mover. The rules seen at the ports are in the receive
path rules (section 4 and 5).

The dataflow is shown below.

::

   rxd --+--> header stage H1..H4 --> event register ---------------------+--> seg
         ^          |                       | hole fill                   |
         |          v                       v                             |
         +-- set-aside buffer (8)     removal queue (8) --> held event ---+
                                                                |
                                                         drain sequencer

   rx_ctl --> control register --> rcv_nxt, fin_rcvd (64 x flops) --> rxm_wr (2 lanes), rxm_rd
                                   slot table (8 x flops)

   H4, drain Step --> mover queue (40) --> mover --> rxp skid --> rxp
                                             |  ^
                              ing_rd / ing_free   reorder RAM 512 x 256

The sub-modules are listed below.

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - tmb_tcp_rx_hdr
     - Event issue, four-stage header pipeline, control register, slot
       table, event and held event registers, removal queue, write lane and
       command arbitration, statistics
   * - tmb_tcp_rx_aside
     - Set-aside buffer of eight descriptors, ready test against the bound
       sessions, pick of the oldest ready entry
   * - tmb_tcp_rx_decide
     - Decision of H3 for a descriptor
   * - tmb_tcp_rx_drain
     - Drain sequencer: compare, select and step for one session at a time
   * - tmb_tcp_rx_table
     - rcv_nxt and fin_rcvd table with two write lanes, two read ports
       addressed by registered session lines and the APB read port
   * - tmb_tcp_rx_mover
     - Command queue, ingress and reorder reads, byte packer, slot copies,
       ingress frees in ordinal order
   * - tmb_tcp_rx
     - Connection of the header stage and the mover

2 Header stage
==============

2.1 Events
----------

The header stage handles one descriptor at a time in four registered
stages. A descriptor takes six cycles from its acceptance to the next
acceptance when its segment event leaves at once, and also when its event
moves on to the held event register or the removal queue. A descriptor that
is set aside in H1 takes two cycles.

A descriptor is taken from ``rxd`` or from the set-aside buffer (a
re-issue), never from both in one cycle. ``rxd_ready`` is formed from flops
only. It is high when the run flop is set, no descriptor is in the stages,
the event register is empty, the set-aside buffer has a free entry and
either the registered ready flag of the buffer is low or the count of
section 2.3 is below 7. A descriptor is
therefore taken in the cycle after the previous segment event leaves or
moves on, never in the same cycle, which keeps ``rxd_valid`` and
``seg_ready`` away from the output. The run flop is reset low and set on the
first edge after reset, so no descriptor is taken in reset and ``rst_n``
drives only the asynchronous inputs of the flops.

A descriptor with payload that is taken from ``rxd`` gets the value of a
6-bit ordinal counter, which then counts up. The ordinal travels with the
descriptor through the stages and the set-aside buffer into its mover
command (section 3.1).

The stages are listed below.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - Issue
     - Take a descriptor from ``rxd`` or the set-aside buffer, register the
       decoded session lines of its session, and give a descriptor with
       payload from ``rxd`` its ordinal
   * - H1
     - rcv_nxt and fin_rcvd from read port 0, state from ``sess_state``,
       form the window, subtract seq - rcv_nxt. Compare the session with the
       bound sessions and the set-aside descriptors, and set the descriptor
       aside on a match (section 2.3)
   * - H2
     - Segment length, acceptability compares, front trim, new bytes, room
       to the right edge, distance of every slot start and end from rcv_nxt
   * - H3
     - Decision: accepted, ack_req, ACK flag, bytes to deliver or store,
       FIN, free slot, covered check, hole fill
   * - H4
     - Write rcv_nxt, fin_rcvd and the slot table, push the mover command,
       load the event register, pulse statistics

2.2 Drain sequencer and removal queue
-------------------------------------

When H3 finds that a stored slot of the session starts at or below the new
rcv_nxt (a hole fill), H4 writes the segment's own advance as usual and
loads the event register with the event marked for a drain, together with
the new rcv_nxt. A killed event is never marked, so it is presented from the
event register like any other. In the next cycle the marked event moves on.
When the held event register and the removal queue are empty, it moves to
the held event register and the sequencer starts on its session (the
hand-off). Otherwise it is written at the tail of the removal queue with its
rcv_nxt. The event register is empty in the following cycle in both cases,
and the next descriptor is taken then. Only a full removal queue keeps the
event in the event register, and the header stage then takes no descriptor
until the event has moved on.

The removal queue is a ring of eight entries with head and tail pointers.
In the cycle after the held event has been transferred on ``seg``, the held
event register is empty, the head entry moves into it and the sequencer
starts on its session with the entry's rcv_nxt. Removals therefore run one
at a time, in the order of their segments' H4 writes.

The sequencer (tmb_tcp_rx_drain) keeps the session and its own copy R of
rcv_nxt and runs one step per connected slot in three registered cycles,
with the logic depth of H2 to H4:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - Compare
     - Distances of every slot start and end from R (sixteen 32-bit
       subtracts), and the slots that are valid and the session's own
   * - Select
     - Lowest slot that starts at or below R, whether it reaches above R,
       and whether a further slot starts at or below the larger of R and
       its end
   * - Step
     - Drain: push the DRAIN command, clear the slot's valid bit and set its
       drain bit, write R = slot end on lane 0. A slot that lies wholly
       below R is released instead (valid bit cleared, nothing written).
       Then Compare again when a further slot connects, otherwise stop.
       A Step acts only on a slot that Select found

The Step cycle waits one cycle when it meets a descriptor in H4, because
both need lane 0 and the mover queue. H4 comes at most once in six cycles,
so a step takes three or four cycles. For a start in cycle h, from the event
register or from the queue, slot i of c has its write in cycle h + 3i at the
earliest and h + 4i at the latest, and the held event is presented from the
cycle after the last step. An assertion checks that no slot of the session
starts at or below R when the drain stops. Reset clears the sequencer state,
both event registers, the removal queue and the lock.

A segment that takes the FIN never starts a drain, because every stored byte
lies above the FIN. Its H4 write-back clears the valid bits of all the
session's slots (those that H2 found to be the session's own), in the cycle
of its lane 0 write. An assertion in tmb_tcp_rx_hdr checks that fin_rcvd
of the session stays clear while a drain runs.

2.3 Set-aside descriptors
-------------------------

A session is bound while its hole-fill event is in the held event register
or in the removal queue. A descriptor of a bound session must be judged
against the final rcv_nxt and the slots that are left, and its event must
follow the hole fill's event. In H1 its session is compared with the
sessions of the held event register and of the eight removal queue entries,
where they are valid, and with the sessions of the set-aside descriptors. On
a match the descriptor is written into the set-aside buffer
(tmb_tcp_rx_aside) with its ordinal instead of going on to H2, and the
stages are empty from the next cycle. A descriptor of a session that already
has a descriptor set aside is set aside too, also when its session is no
longer bound, so the descriptors of one session stay in order. A descriptor
of any other session passes H1 to H4 beside the drain, and its slot compares
involve only its own session's slots, which the sequencer does not touch.

The buffer holds eight descriptors packed from entry 0, oldest first. A
descriptor that is set aside is written into the first free entry, and a
re-issue closes its gap by moving the younger entries down by one. An entry
is ready when its session is not bound. The lowest ready entry is picked,
which is the oldest descriptor of its session and the oldest ready one in
the buffer. A second test leaves the held event's session out and finds the
entries that will be ready once the held event has left. The ready flag is
registered from the first test, and in a cycle in which the held event is
transferred from the second, so it is high from the cycle after the
transfer. The buffer also gives the highest ready entry of each test, which
is the number of entries older than it.

A descriptor on ``rxd`` goes ahead of the ready entries while a 4-bit count
(``ahead_q``) is below 7. The count is 0 while the ready flag is low. Each
cycle it is raised to at least the highest ready entry, and each take from
``rxd`` and each stop adds one, so no ready entry has more descriptors
taken ahead of it than the count. A re-issue takes place when the stages
and the event register are empty, an entry is ready and no descriptor is
taken from ``rxd``, either because ``rxd_valid`` is low or because the count
is 7. In the cycle of the transfer itself, when the registered ready flag is
low or the first test finds no entry, a re-issue of the lowest entry of the
second test takes place under the same conditions, because ``rxd_ready``
can't see the transfer. The re-issued descriptor then writes its own bytes
four cycles after the transfer. Otherwise the lowest entry of the first test
is re-issued in that cycle, which can be younger than entries of the
transferred session.

A re-issued descriptor is in flight in H1 to H3. It is stopped there when a
descriptor of another session is valid on ``rxd``, the count is below 6 and
the buffer is not full. The stages are then empty from the next cycle, in
which ``rxd_ready`` is high unless the count has reached 7, and the entry
keeps its place. The count reaches 7 there only when a transfer in the cycle
of the stop makes the youngest of seven entries ready. The stop reads
``rxd_valid`` and ``rxd.session`` into the stage flops and the buffer only,
so no input reaches an output. A re-issue that is not stopped is committed in
H3, and the buffer removes the entry in the next cycle. The take, which can
follow ``seg_ready``, reaches only the in-flight flops of the buffer. While
all eight entries are used, ``rxd_ready`` is low. The number of set-aside descriptors leaves on
``rxd_aside`` from a 4-bit counter, and tmb_rx_parse counts it against its
descriptor queue (tmb_rx_parse microarchitecture section 3.2). Reset clears
the buffer.

A re-issued descriptor carries a flag into H1 and goes on to H2 without the
test. Its session can't have become bound since the re-issue, because a
session becomes bound only through the event register, which stays empty
while the descriptor is in the stages, and a session in the removal queue
was bound already. The session state is sampled from ``sess_state`` in the
cycle of the take, from ``rxd`` and from the buffer alike, and H1 reads the
table in the cycle after it, so a re-issued descriptor sees the final
rcv_nxt.
The next set-aside descriptor of its session follows it, unless its event is
a hole fill, which binds the session again. No descriptor of a bound session
is ever in H2 to H4. Assertions check this in H2 and check that the session
of a re-issued descriptor is not bound in H1. The ingress words of a
set-aside descriptor stay in use until its mover command completes.

2.4 Segment events
------------------

``seg`` has two sources, the event register (loaded in H4) and the held
event register (loaded at the hand-off or from the removal queue, and
presented once its drain has stopped). The event register is chosen when it
holds an event that is not waiting to move on, so a segment of another
session is never delayed by a drain, except that a held event already
presented and stalled by ``seg_ready`` stays on the output until it is
taken. The select is formed from the lock flop and the event register's
valid flops, so ``seg`` and ``seg_valid`` are a 2:1 select after flops. The
event register holds an event for one cycle when it is taken at once, and
the next one comes at least six cycles later, so a held event waits at most
for one event ahead of it. Events of one session leave in descriptor order.
A held event can be passed by events of other sessions, and so can the event
of a descriptor set aside behind it. A held event leaves before any event of
its own session taken after it, because such a descriptor is set aside until
the held event has been transferred.

2.5 Slot table
--------------

Each slot holds valid, session, start and end sequence numbers and the byte
offset of its first byte in slot word 0. Two further bits mark a copy or a
drain still in the mover queue. A slot is allocated only when all three bits
are clear, so its RAM region is never written while it is still being read,
and every slot has its own fixed 2 KiB region in the reorder RAM. OPEN,
CLOSE and a FIN taken clear the valid bits of the session's slots at once.
A copy or drain already queued still runs and frees the slot when done.
The valid and drain bits are written by H4 (allocate, discard at a FIN) and
by the sequencer's Step (drain or release), never in one cycle. A Step
touches only a valid slot of its own session, which is never free, so the
free slots that H3 finds stay free for the allocation in H4.

2.6 Control changes
-------------------

``rx_ctl`` is registered on arrival and applied in the next cycle, the apply
cycle. tmb_tcp_state drives it from its write-back stage, so the apply cycle
is the cycle after that write-back, as for the registered outputs of
tmb_tcp_state. In the apply cycle the change leaves on lane 1 and clears the
valid bits of the session's slots. When its session is the one in H1 to H4,
the event is marked and its H4 writes are suppressed. Its segment event is
still sent, with ``fin_take`` clear, and its ingress words are still freed.
An event issued in the apply cycle reads the table in its H1, after the
change has been written, and an event whose H4 lies before the apply cycle
has already written its record, which a CLOSE keeps.

A change for the session of the drain sequencer stops it in the apply
cycle. A Step in that cycle is suppressed, so the drain ends after the slot
whose step came before, whose DRAIN is queued and completes, and R in the
table is the end of that slot, which a CLOSE keeps on lane 1. The held event
is then presented. A change for the session of a removal queue entry sets
the entry's stop bit in the apply cycle, and a head entry that moves to the
held event register in the apply cycle of a change for its session is
treated alike. Such an entry starts no drain, and its event is presented
from the held event register in the cycle after the move. A change for the
session of an event that waits in the event register to move on cancels the
move, and the event is presented from the event register.

A descriptor that is set aside in the apply cycle is not marked killed. A
set-aside descriptor reads the table again when it is re-issued, after the
change, so it is judged against the new state. It counts as taken in the
cycle of its re-issue, and the kill rule above applies from there.

2.7 Sequence space write-back and read ports
--------------------------------------------

The rcv_nxt and fin_rcvd table (tmb_tcp_rx_table) is written only through the
two write-back lanes, and the lanes leave on ``rxm_wr_valid`` and ``rxm_wr``
in the cycle the table takes them. Each lane carries the session's whole new
record. The lanes are listed below.

.. list-table::
   :header-rows: 1

   * - Lane
     - Source
     - Valid
     - Record
   * - 0
     - H4 write-back, or else the sequencer's Step
     - H4: an event that is not killed advances rcv_nxt or takes a FIN.
       Step: a drain that is not stopped in that cycle
     - H4: rcv_nxt of the decision (the value read in H1 when it does not
       advance) and fin_rcvd read in H1, set by a FIN taken. Step: the
       slot end and fin_rcvd 0
   * - 1
     - Control register
     - Every control change, in its apply cycle
     - rcv_nxt of an OPEN, otherwise the entry from read port 1, and
       fin_rcvd 0

Lane 0 is a 2:1 select by the H4 stage flop, and the Step waits when H4 is
active. Lane 1 is applied after lane 0, which is the priority the control
change has in the unit. The two never name one session in a cycle, because
a control change kills the write-back of H4 and the Step of its session.
The H1 values carried to H4 can't be stale, since only one descriptor is in
the pipeline, the sequencer writes only a bound session, whose descriptors
are set aside in H1 while it is bound, and a control change for its session
kills it. Assertions check these.

The table (tmb_tcp_rx_table) has three read ports, listed below.

.. list-table::
   :header-rows: 1

   * - Port
     - Address
     - Read
     - Use
   * - 0
     - Session lines of the descriptor, registered in the issue cycle from
       the session of ``rxd`` or of the set-aside entry taken
     - In H1, combinational
     - rcv_nxt and fin_rcvd in H1
   * - 1
     - Session lines registered in the arrival cycle from
       ``rx_ctl.session``
     - In the apply cycle, combinational
     - rcv_nxt kept by a CLOSE on lane 1
   * - APB
     - ``rxm_rd_session``
     - Registered, without the write of the address cycle
     - ``rxm_rd``, the entry of the setup cycle, as from the connection
       mirror

Each session line is formed from the address predecoded in pairs of bits
(with the top bit alone when SESSION_W is odd, as in the reduced build), and
each bit of a port is an AND-OR of the entries with the lines. Ports
0 and 1 take their lines from flops, so the addresses that arrive on input
ports late in the cycle (``rxd.session``, ``rx_ctl.session``) only drive the
decode into those flops, and the AND-OR trees lie in the following cycle. A
port read in a cycle sees every write up to the cycle before, the same entry
that a registered read with a bypass of the address cycle's writes gives. Lane
0 can't write the session of port 1 in the apply cycle, since the change
kills it. The APB address still reaches a tree in its own cycle. That tree
ends in one register per group of eight sessions (the last group may be
shorter), and ``rxm_rd`` is the OR of the group registers, because only the
group of the address can hold a nonzero word. The APB port has no bypass.

3 Payload mover
===============

3.1 Commands
------------

The mover executes commands in queue order, one at a time. The commands are
listed below.

.. list-table::
   :header-rows: 1

   * - Command
     - Source
     - Destination
     - Completion
   * - DELIVER
     - Ingress from payload_ptr + trim
     - ``rxp``
     - Frees the descriptor's ingress words
   * - COPY
     - Ingress words of the descriptor
     - Reorder slot, words copied whole
     - Frees the ingress words, clears the slot's copy bit
   * - FREE
     - None
     - None
     - Frees the ingress words
   * - DRAIN
     - Reorder slot from its offset + trim
     - ``rxp``
     - Clears the slot's drain bit

Commands are pushed by H4 and by the sequencer's Step, which never push in
one cycle. Every descriptor with payload produces exactly one DELIVER, COPY
or FREE in H4, and the command carries the descriptor's ordinal. A set-aside
descriptor pushes its command after those of descriptors taken after it, so
completions can come out of descriptor order. The mover frees ingress words
in ordinal order, which is descriptor order. A completion whose ordinal is
the next to be freed loads ``ing_free_valid`` and ``ing_free_words`` in its
completion cycle. Any other completion parks its word count in a 64-entry
table indexed by its ordinal, and a parked count leaves once its ordinal is
the next, one per cycle. At most 34 descriptors with payload wait to be
freed (interface section 12.3.3), so a 6-bit ordinal never meets an older
one of the same value.

A session's bytes reach ``rxp`` in sequence order because the DELIVER of a
hole fill is pushed in its H4, before its drain starts, the DRAINs of its
slots follow in the order of the steps, and a later descriptor of the
session is set aside until the held event has been transferred, which is
after the last Step. Commands of other sessions can lie between them, and
each run ends with its own ``tlast``. tmb_rx_parse lets at most 32
descriptors with payload wait, and each slot has at most one drain queued,
so the 40-entry queue never fills and neither the header stage nor the
sequencer waits for the mover. An assertion checks this.

3.2 Reads and packing
---------------------

Reads are issued no more than every second cycle, from the ingress RAM or
the reorder RAM (tmb_ram_sp, 512 x 256), while the two-entry word buffer and
the read in flight have room. The packer holds the current word and the head
of the word buffer as a 64-byte window and takes eight bytes at any byte
offset with a 32:1 byte mux per lane. A run ends with ``tlast`` and a
contiguous ``tkeep``. The output passes through a tmb_skid, whose registered
ready gates the packer. One word per four cycles feeds eight bytes per
cycle, so reads at half rate keep ``rxp`` busy on every cycle of a long run.
A command costs about three cycles of start-up.

4 Timing
========

No path runs from an input port to an output port. Every output of the
header stage (``rxd_ready``, ``rxd_aside``, ``seg``, ``rxm_wr``, ``rxm_rd``)
is driven from flops, through at most a 6-bit compare for the kill of lane
0, a 2:1 select of lane 0 between H4 and the Step, the AND-OR of read port 1
and a 2:1 select for the rcv_nxt of lane 1, a 2:1 select of ``seg`` by two
flops, and an OR of the eight group registers for ``rxm_rd``. ``rxd_ready``
is a gate of five flops and ``rxd_aside`` is a counter flop. The input paths
end in the session line flops, the group registers of the APB read port, the
control register and the H1 registers. The H1 registers and session lines
load in every idle cycle through a 2:1 select between ``rxd`` and the picked
set-aside entry, selected by the take from ``rxd``, and the session state
through a 64:1 select by the session so chosen. ``rxd_valid`` therefore
drives that select and the stage flops, and ``seg_ready`` reaches the stage
flops and the two removal flops of the set-aside buffer through a take in
the cycle of a held event's transfer. Both come from flops in the
neighbouring units.

The ready test of the set-aside buffer compares the sessions of its eight
entries with those of the held event register and the eight removal queue
entries (72 6-bit compares), picks the lowest ready entry and selects it
with an 8:1 mux ahead of that 2:1 select, all from flops. The H2 registers
load when H1 does not set its descriptor aside, which is an OR of seventeen
6-bit compares of the H1 session (held event, queue entries and set-aside
entries) gated by two flops. The head of the
removal queue reaches the start of the sequencer through an 8:1 select of
its session and rcv_nxt. H1 holds the AND-OR of read port 0 and a 32-bit
subtract. H2 holds sixteen parallel 32-bit subtracts of the slot bounds and
the window compares. H3 holds 12-bit compares and an 8-way priority select.
The sequencer repeats the same split: sixteen subtracts in Compare, the sign
tests, the 8-way select and the 32-bit compares of the further slot in
Select, and only registered values in Step. The packer is a 32:1 byte mux
after registered offsets. The ingress frees take a 6-bit compare of the
completing ordinal with the next one and a 64:1 select of the parked word
counts into the ``ing_free`` flops.

The figures of ``make synth-unit UNIT=tmb_tcp_rx`` and of its layout in
``doc/timing.rst`` sections 7.2 and 7.5 do not include the set-aside buffer,
the removal queue and the ordered ingress frees.

5 Memories and storage
======================

The storage is listed below.

.. list-table::
   :header-rows: 1

   * - Storage
     - Size
     - Implementation
   * - Reorder buffer
     - 512 x 256 bits (8 slots of 2 KiB)
     - tmb_ram_sp, two fakeram7_256x256
   * - rcv_nxt and fin_rcvd
     - 64 x 33 bits
     - Flops (tmb_tcp_rx_table)
   * - Session lines of read ports 0 and 1
     - 2 x 64 bits
     - Flops
   * - Group registers of the APB read port
     - 8 x 33 bits
     - Flops (tmb_tcp_rx_table)
   * - Slot table
     - 8 x 78 bits
     - Flops
   * - Event and held event registers
     - 2 x 196 bits, and 32 bits of rcv_nxt for the hand-off
     - Flops
   * - Removal queue
     - 8 x 228 bits (event and rcv_nxt), 8 valid and 8 stop bits, two
       3-bit pointers
     - Flops
   * - Set-aside buffer
     - 8 x 211 bits (descriptor and ordinal), 8 valid bits, 4-bit count
     - Flops (tmb_tcp_rx_aside)
   * - Ordinals
     - 6-bit counter, and 4 x 6 bits in H1 to H4
     - Flops
   * - Drain sequencer
     - 16 x 32 bits of distances, session, R and one decided step
     - Flops (tmb_tcp_rx_drain)
   * - Mover queue
     - 40 x 51 bits
     - tmb_fifo
   * - Parked ingress frees
     - 64 x 9 bits of word counts, 64 parked bits, 6-bit next ordinal
     - Flops (tmb_tcp_rx_mover)
   * - Word buffer and packer
     - 3 x 256 bits
     - Flops

The rcv_nxt and fin_rcvd table is the one per-session table of the unit. It
stays in flops because it holds 2,112 bits, under the 4,096 bits above which
a session table is placed in register files. A register file would not
serve it well either. The table takes two write lanes in one cycle, and it
has three read ports at three sessions (H1, the control change and APB), so
it would need a merge of the lanes and three copies for 2,112 bits of data.
The ports that ``rxd.session`` and ``rx_ctl.session`` address already take
their session lines from flops, which is the registered read index that a
register file would need. No flop table over 4,096 bits is held in the unit,
and no table of the unit has a reset sweep.

6 Verification
==============

The unit testbench (dv/unit/tcp_rx) models the ingress buffer and a receiver
that follows the receive path rules, checks every segment event and
rcv_nxt, checks every payload byte on ``rxp`` against a per-session sequence
pattern, checks the order and size of every ingress free, and compares the
statistics. It keeps its own copy of rcv_nxt and fin_rcvd from the
write-back lanes, as a consumer does, and checks every segment event against
that copy. On every cycle it reads a random session through the read port and
compares the result with the copy of the cycle before. Segment events are
expected per session, and an event may pass only events whose segment
removes stored segments and events of descriptors that were set aside
behind them. The bench works out from its ports when a set-aside
descriptor is taken again and judges a CLOSE or OPEN near that cycle by
interface section 12.5.5. It was run with ``scripts/run_unit_tests.sh
build/unit tcp_rx``, which also runs the seeds listed in
``dv/unit/tcp_rx/seeds`` (2 and 3), and passes on all three. The cases are
listed below.

.. list-table::
   :header-rows: 1

   * - Test
     - Content
   * - in order
     - 400 segments of 0 to 1,460 bytes over four sessions, random ``rxp``
       and ``seg`` backpressure
   * - out of order
     - Shuffled segments with repeats, straddling and stale retransmissions
       and pure ACKs ahead of rcv_nxt, starting just below 2^32
   * - reorder full
     - Nine holes on one session (the ninth is dropped with a duplicate ACK
       request), then every hole filled and the slots drained in turn
   * - window edge
     - Right-edge trim, last byte inside and first byte outside, zero window,
       window scale 14
   * - wrap
     - A stored segment and a hole fill across 2^32, FIN, data after FIN and a
       retransmitted FIN
   * - FIN take
     - A FIN on W and W + 5 in-order bytes (not taken), then taken alone, a
       retransmission with data ending at R, a FIN alone 1, 77 and 300 above
       R, and a FIN on a segment stored 1, 150 and 300 above a hole, which is
       filled. ``fin_take`` is checked on every event
   * - FIN above stored
     - A segment stored 1 above the FIN or from the FIN's own number, and
       one overlapping the in-order bytes, then the in-order bytes with FIN.
       Only the in-order bytes are delivered and rcv_nxt ends one above the
       FIN. Eight segments of another session are then stored, which needs
       the slots freed by the FIN
   * - no ACK
     - Segments without ACK of 1 and 300 bytes in order, ahead, with FIN and
       outside the window, in ESTABLISHED and CLOSE_WAIT, then the same bytes
       with ACK, delivered once
   * - control
     - SYN_SENT, OPEN, RST inside and outside the window, CLOSE with a stored
       slot, reopen
   * - control race
     - CLOSE, OPEN, CLOSE of a session with a stored segment, and CLOSE
       against an in-order segment with FIN, each arriving from 2 cycles
       before to 6 cycles after the acceptance of a descriptor of the
       session. The event (with ``fin_take``), rcv_nxt with the event,
       rcv_nxt and fin_rcvd after it, the delivered bytes and
       RX_OUT_OF_ORDER are checked against the rule of section 2.6 for each
       offset
   * - header rate
     - ``rxp`` held low while 32 payload and 32 header-only descriptors pass,
       worst interval 6 cycles
   * - connect rate
     - A hole filled ahead of 0 to 7 stored segments, sent highest first,
       with one more stored segment beyond a gap, so that 7 fill all eight
       slots. The next descriptor, of another session, must be taken within
       6 cycles (interface section 12.5.4), and was taken after 6 cycles in
       every case
   * - drain beside
     - A hole fill removing 7, 5, 3 and 1 stored segments, followed at once
       by descriptors of three other sessions with and without payload and
       by one of its own session, with ``rxp`` stalled in alternate rounds.
       The descriptors up to the one of its own session must be taken 6
       cycles apart
   * - drain back to back
     - Hole fills of two sessions one after the other (4 and 3, then 3 and
       4 stored segments), then descriptors of a third session and of both,
       with ``rxp`` stalled until all are taken
   * - drain control
     - CLOSE or OPEN of a session 1 to 23 cycles (odd) after the acceptance
       of its hole fill, which removes four stored segments. rcv_nxt must
       stop at the end of a whole slot, of the fill's own bytes or before
       the fill, the bytes on ``rxp`` must end there, and the fill's event
       must see that value (or the OPEN value)
   * - reset
     - Reset with payload in flight, OPEN in the first cycle after release
   * - first cycle
     - Reset with payload in flight, then a descriptor with payload offered
       in the first cycle after release. ``rxd_ready`` must be low in reset
       and in that cycle, and the descriptor must be taken in the second
       cycle and delivered from the reset value of rcv_nxt
   * - aside pass
     - A hole fill removing seven stored segments, a descriptor of its
       session and six of other sessions. The other sessions' events must
       pass the fill's event at the 6-cycle rate, and the set-aside
       descriptor must be taken again as section 12.5.3 gives
   * - remove queue
     - Two, three, five and eight hole fills of different sessions back to
       back, then a third session. Each removal's final R is written after
       the previous fill's event leaves, and each event sees its final R
   * - aside payload
     - Set-aside payload descriptors mixed with payload descriptors of other
       sessions. Ingress frees in descriptor order with distinct word counts,
       ``rxp`` bytes in sequence order per session
   * - aside control
     - CLOSE and OPEN against a queued removal, a running removal with one
       queued, a descriptor in H1, one in the buffer, and from one cycle
       before to seven cycles after the take again, also with the
       descriptor taken from ``rxd`` in the cycle before the transfer
   * - aside full
     - ``seg`` stalled with eight fills (seven queued) and eight set-aside
       descriptors. ``rxd_ready`` low with the buffer full, order and
       progress after the release
   * - reset aside
     - Reset with a running removal, a queued one, set-aside payload and a
       parked free, then OPEN and a descriptor in the first cycle after
