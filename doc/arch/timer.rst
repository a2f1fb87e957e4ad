===========================
tmb_timer Microarchitecture
===========================

1 Design
========

tmb_timer provides the tick count ``ts_now`` and one timer of each kind (RETX,
DELACK, KEEPALIVE, PERSIST, TIME_WAIT) per session. Each timer has an
absolute deadline and an armed bit. A 64-slot wheel of one tick per slot
finds the sessions to visit, and expiries are queued to tmb_tcp_state.

2 Tick base
===========

A tick lasts ``glb_cfg.tick_cycles`` cycles, and values below 128 are taken
as 128. With a constant length L, ``ts_now`` in cycle t is floor(t / L),
counted from the first cycle after reset. The tick length less one is copied
from ``glb_cfg`` into a flop every cycle, so a new length takes effect one
cycle after it reaches ``glb_cfg``. The copy resets to 127, which the divider
can't reach before the copy holds the configured length. ``ts_now`` is 32 bits. Deadlines
are held in 24 bits (TICK_W), so a delay must be between 1 and 2^23 - 1
ticks.

3 Commands
==========

``cmd_valid`` has no ready, and one command is taken in every cycle. A
command is registered first, together with ``ts_now`` of its cycle. In the
next cycle the deadline (that ``ts_now`` plus ``delay``) is added, and an arm
writes it into the deadline RAM of its
kind, sets its armed bit and sets the session's bit in the slot given by the
deadline's low six bits. A cancel clears only the armed bit, and the stale
slot bit is ignored when the hand reaches it. A new arm of an armed timer
replaces its deadline.

The deadline RAMs are five ``tmb_ram_1r1w`` instances of 64 x 64 bits, one
per kind, so an arm is a single write and the hand reads all kinds of one
session in one access. Armed bits and slot bitmaps are flops (64 x 64 bits).

4 Hand
======

When the tick count moves past the hand's tick and the hand has finished its
slot, the hand advances one tick, copies the slot's bitmap into a scan
register and clears the slot. An arm landing in that slot in the same cycle
is added to the copy. The hand then visits the sessions of the copy, lowest
first, one per cycle, in three steps:

1. The lowest set bit is chosen and the five deadline RAMs are read.
2. A kind is due when it is armed and its deadline is not after the hand's
   tick. A kind that is armed, not due and whose deadline falls in this slot
   (a deadline one or more turns ahead) sets the session's bit in the slot
   again.
3. Due kinds clear their armed bits and are queued as one entry (session and
   due kinds).

A command for the visited session while its visit is in steps 1 and 2
excludes that kind from the visit, because the command itself sets or clears
the timer. An arm that writes the row the hand reads in step 1 therefore
only keeps its own kind's RAM from reading, and the hand never waits for
commands. A visit starts only while the queue has room for every visit in
flight, so the hand waits when the queue is full. When the hand falls behind
the tick count it visits every slot in order, so no deadline is skipped.

5 Expiry queue
==============

The queue is a ``tmb_fifo`` of four entries. Each entry carries the hand's
tick with its session and due kinds. The head entry is presented on ``exp``
one kind at a time, lowest kind first, and is popped with its last kind.
``exp_valid`` and ``exp`` are held until ``exp_ready``.

An entry of the current tick is held until cycle ``HOLD`` (80) of the tick,
counted by the tick divider, and an entry of an earlier tick goes at once.
The hold makes the cycle of an expiry depend only on its tick and on the
expiries ahead of it, not on which other sessions share its wheel slot: a
full slot of 64 sessions is visited by cycle 64 + 3 of the tick, so every
entry that fits the queue is found before the hold ends. The order of an
expiry and a segment of one session in tmb_tcp_state can then be computed at
the ports. ``HOLD`` must be below the shortest tick (128 cycles), which an
elaboration check enforces. With ``exp_ready`` high an expiry is presented
from cycle 80 of its tick, and later only behind other expiries or when
more than four sessions are due in one tick.

6 Timing
========

The stages of a command and of a visit are listed below.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Command
     - Visit
   * - 0
     - ``cmd`` and ``ts_now`` registered
     - Lowest set bit of the scan copy, RAM read
   * - 1
     - Deadline added, RAM write, armed bit, slot bit
     - Due test (24-bit subtraction), re-set test
   * - 2
     - None
     - Armed bits cleared, queue push

The longest paths of the unit, from a Yosys and OpenSTA run of the unit alone
after ``repair_design`` without placement (ASAP7 slow corner, 2,560 ps clock,
50 ps uncertainty, 1,536 ps input and output delay on every port), are
listed below.

.. list-table::
   :header-rows: 1

   * - Path
     - Delay
   * - Scan copy through the 64-bit priority encoder to the deadline RAM
       address and read enable
     - 1,061 ps
   * - ``glb_cfg.tick_cycles`` to the tick length copy
     - 401 ps
   * - Queue pointer to ``exp``
     - 416 ps

7 Reset and assertions
======================

Reset clears the tick count, the armed bits, the wheel, the hand and the
queue. RAM contents are not cleared because a deadline is read only while its
armed bit is set. Assertions check the expiry handshake, the queue never
overflowing, a queue head always holding a due kind, the delay range of
every arm and the hand never running ahead of the tick count.

8 Verification
==============

The unit testbench (dv/unit/timer) checks every expiry against a deadline
model: never before its tick, within 80 cycles of it when ``exp_ready`` is
high, and exactly once. It covers arm, cancel and re-arm, deadlines of 64,
72, 130 and 200 ticks, arms of the visited session in every cycle of its
slot, all 320 timers due within two ticks under random ``exp_ready``, 3,000
random commands, the tick length floor, a reset in
mid-traffic and a command in the first cycle after reset.
