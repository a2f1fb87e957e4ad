=========================
tmb_mac Microarchitecture
=========================

1 Design
========

tmb_mac joins the transmit path to the XGMII pins, receives frames from the
XGMII pins for tmb_rx_parse, times received pause requests and sends its own
XOFF and XON frames through the scheduler. What the unit puts on and accepts
from the wire is specified in the XGMII section of the interface
specification. The sub-modules are listed below.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - tmb_mac
     - Instances, statistics merge
   * - tmb_mac_tx
     - Preamble, lane-4 realignment, FCS, deficit idle count, ``start_ok``
       and ``decide``, abort and silence encoding, order frame outcomes
   * - tmb_mac_rx
     - Input registers, start detection, lane-4 realignment, checks, FCS
       removal, pause frame recognition
   * - tmb_mac_pause
     - Eight pause timers and ``pause_prio``
   * - tmb_mac_pause_src
     - Watermark hysteresis, refresh timer, XOFF and XON frame source
   * - tmb_crc32_step
     - CRC-32 over 0 to 8 bytes in one cycle from constant matrices, one
       tree per count, or with ``PRESHIFT`` one data tree on bytes moved by
       the caller and a state term per count

2 Transmit
==========

2.1 Pipeline
------------

tmb_mac_tx has one register stage, the XGMII output register. It holds the
frame lanes, the FCS lanes and an error flag. The pins carry the OR of the two
lane registers, or /E/ in every lane while the flag is set. Its timing
relative to the grant cycle S of tmb_tx_sched is shown below for a frame of L
bytes (after tagging) that starts in lane 0.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Input
     - Loaded into the output register
   * - S+1
     - ``tx_start`` (descriptor, ``wire_len``)
     - /S/ and preamble
   * - S+2+k
     - Beat k from tmb_tag
     - Beat k, FCS and /T/ on the last beat when they fit
   * - S+2+K
     - None
     - Remaining FCS bytes and /T/ (K = ceil(L/8))

For a lane-4 start the cycle S+1 loads /I/ in lanes 0 to 3 and /S/ 55 55 55
in lanes 4 to 7. Each later cycle loads the low half of the current beat
above the high half of the previous beat, held in a 32-bit carry register,
so every frame byte leaves four lanes later than in a lane-0 frame. The first
data cycle carries the last four preamble bytes in lanes 0 to 3.

2.2 FCS
-------

The CRC register is updated over the frame bytes of each output cycle, not of
each input beat, so it always covers exactly the bytes already on the wire.
The byte count of a cycle comes from a down-counter of remaining bytes loaded
with ``wire_len``, never from ``keep``. The transmit path moves the n bytes of
the cycle to the top of a 64-bit word behind 8 - n zero bytes, with one
AND-OR over the beat lanes and the carry bytes. Leading zero bytes leave a
zero register at zero, so tmb_crc32_step (with ``PRESHIFT`` set) takes the data term of
every count from the eight-byte table with one XOR tree, and the count selects
only among the eight state terms, which are formed from the CRC register
alone. The tables are computed at elaboration. The FCS is the complement of
the result. On the last data cycle the FCS bytes follow the last frame byte in
the same output word, and any FCS bytes that do not fit are held in a register
for the next cycle. The FCS lanes are loaded into a register of their own, so
the FCS passes only its four-way lane select.

Every select of the byte move and of the output word is registered. The lane
controls of a data cycle are decoded in the cycle before from the next values
of the byte counter and of the lane-4 and first-cycle flags, and are zero
outside data cycles, so the beat and the FCS meet only flops. The longest path
of the unit runs from ``tx_beat`` through the byte move, the data tree and the
FCS lane select into the FCS lane register.

2.3 Gap and start_ok
--------------------

The timeline of a frame is fixed when ``tx_start`` arrives, so the earliest
next grant is computed in that cycle. With o = 4 for a lane-4 start and G from
the deficit idle count rule, D = o + L + G + 8 is the distance in bytes from
lane 0 of the /S/ cycle to the next allowed /S/, less 20. A counter loaded
with ceil(D/8) - 2 runs down to zero, and a grant may come in a cycle in
which it is zero. ``start_ok`` is raised one cycle earlier, while the counter
is at most one, because tmb_tx_sched picks its next source a cycle ahead. A
start, an abort or a silent end in the cycle of ``start_ok`` reloads the
counter. The scheduler sees the start and the abort at its own ports, and
tmb_mac sends ``decide``, the one-hot context of the order frame in its
decision cycle, which the scheduler matches against ``spec_commit``.
``start_ok`` is a register, loaded with the test of the next count (at most
two before a cycle without start, or an abort or silent end), so it is low in
reset and in the first cycle after it. ``decide`` is a decode of flops.
Neither has a path from an input. The next frame starts in lane 4 when D is a multiple of 8 and the
grant comes in the first cycle the counter allows.
The registers involved are listed below.

.. list-table::
   :header-rows: 1

   * - Register
     - Width
     - Meaning
   * - gap_q
     - 9
     - Cycles until a grant is allowed
   * - lane4_ok_q
     - 1
     - The earliest start is in lane 4, valid until the counter has been
       zero for one cycle
   * - lane4_grant_q
     - 1
     - Lane of the frame whose ``tx_start`` arrives this cycle
   * - dic_q, dic_prev_q
     - 2, 2
     - Deficit idle count, and its value before the current frame's update

Frames offered back to back therefore leave with exactly the gap of the
rule.

2.4 Abort, silence and cancellation
-----------------------------------

``spec_abort`` holds one bit per context and is ANDed with a one-hot register
of the frame's context, loaded at the start and qualified by the data and FCS
states, so the port passes one AND-OR into the error flag of the output
register. An abort that names the current order frame in a data cycle, or in
the FCS cycle that holds all four FCS bytes, sets the flag, which puts /E/ in
every lane for one cycle. The CRC register is not updated in the cycle of the
abort, so the tail cycle that follows carries it (the complement of the FCS of
the bytes sent) and /T/ in lane 4. In the cycle that loads the first
FCS byte the MAC also tests ``spec_commit[ctx]``. A clear bit is handled as an
abort and reported as silent. For a lane-0 start that cycle is the decision
deadline D of the order port. For a lane-4 start it is D+1 when L mod 8 is 4
or more, and the bit then holds only commits that tmb_spec_tx accepted up to
D, so a commit in D+1 ends the frame as silent. Because the abort moves /T/ to lane 4, the gap counter is
reloaded for a gap of 12 and the deficit idle count returns to its value
before the frame.

A frame whose context is aborted in the cycle ``tx_start`` arrives, or in the
cycle before (held in a one-entry register), is cancelled. Nothing is loaded,
the gap state is unchanged and the beats of the frame have already been
squashed by tmb_tx_sched and tmb_tag.

Every order frame whose ``tx_start`` reaches the MAC produces exactly one
``spec_done``, registered one cycle after its outcome is fixed, as listed
below. This includes a frame cancelled before /S/, which is reported with
``committed`` and ``silent`` both clear.

.. list-table::
   :header-rows: 1

   * - Outcome
     - Cycle of spec_done
     - committed
     - silent
   * - Cancelled
     - S+2
     - 0
     - 0
   * - Aborted in cycle t
     - t+1
     - 0
     - 0
   * - No commit at F-1
     - F
     - 0
     - 1
   * - Commit at F-1
     - F
     - 1
     - 0

3 Receive
=========

3.1 Alignment
-------------

The XGMII inputs are registered. Two views of each cycle are formed: the
current word (lane-0 frames) and the low half of the current word above the
high half of the previous one (lane-4 frames). A start is recognised when a
view holds /S/ and the preamble with control flags 0x01. The frame then
follows the view it started in, and it ends at the first control lane of that
view. Because the preamble word of the next frame carries no data, the end of
one frame and the start of the next can be handled in the same cycle, each in
its own view. The aligned beat is registered with its byte count, end and
error flags.

3.2 Checks and delivery
-----------------------

The second stage updates the CRC and the byte count and holds the latest full
beat. A held beat is released when the next beat arrives, so the last four
bytes received can be removed as the FCS. When the end beat carries more than
four bytes, the held beat leaves at once and the remaining bytes leave in an
extra beat in the next cycle. That extra beat never meets a beat of the next
frame, because the next frame's first beat is held. Errors are known at the
end beat and set ``error`` on the last beat delivered. An oversize frame is
ended with ``error`` in the cycle it passes 1526 bytes, and the rest of it is
discarded.

3.3 Pause frames
----------------

The destination of beat 0 is compared and registered. At beat 1 the EtherType
and opcode are compared, and a match suppresses delivery of beat 0 and of
every later beat. Bytes 16 to 33 are captured from beats 2 to 4. At the end of
a frame that passes every check, the opcode, class enable vector and quanta
go to tmb_mac_pause, which loads each selected 19-bit timer with the quanta
shifted left by three. ``pause_prio[p]`` is a register that is high while
timer p is not zero.

3.4 Pause generation
--------------------

tmb_mac_pause_src keeps a flag that is set when ``ingress_used`` reaches
``xoff_mark`` and cleared when it falls to ``xon_mark``. A frame is needed
when the flag differs from the state last sent, or when the flag is set and
the refresh counter (loaded with ``pause_quanta`` * 4 when an XOFF is granted)
has reached zero. The source then raises ``macctl_valid`` with beat 0. Beat 0
does not depend on the kind of frame, so the kind, mode and quanta follow the
flag until beat 0 transfers and are frozen for the rest of the frame. The
pause mode, the quanta and the local address are copied from ``glb_cfg`` into
flops every cycle (reset to pause off and zero), so a change reaches the
source one cycle later and no path runs from the configuration to
``macctl_beat``. The descriptor has
``no_pause`` set and tag mode none.

4 Statistics
============

Each statistic is a registered pulse of one cycle. The pulses are listed
below.

.. list-table::
   :header-rows: 1

   * - Statistic
     - Pulse
   * - ST_TX_FRAMES
     - A frame's FCS is loaded without an abort
   * - ST_TX_SPEC_FRAMES
     - An order frame loads /S/
   * - ST_TX_ABORTED
     - An order frame loads /E/
   * - ST_TX_PAUSE
     - A frame with ``no_pause`` loads /S/
   * - ST_RX_FRAMES
     - A received frame passes every check, pause frames included
   * - ST_RX_FCS_ERR, ST_RX_ERR_CHAR, ST_RX_RUNT, ST_RX_OVERSIZE
     - A received frame fails, one statistic per frame
   * - ST_RX_PAUSE
     - A pause frame passes every check

5 Timing
========

The transmit and receive paths each hold one register stage per step listed
in sections 2 and 3. The longest paths of the unit, from the unit timing of
``make synth-unit UNIT=tmb_mac`` (global placement and ``repair_design``,
placement parasitics, ASAP7 slow corner, 2,560 ps clock, 50 ps uncertainty,
1,536 ps input and output delay on every port), are listed below.

.. list-table::
   :header-rows: 1

   * - Path
     - Logic
     - Delay
   * - ``tx_beat`` to the FCS lane register
     - Byte move, CRC data tree and state term (seven levels), FCS lane
       select
     - 805 ps after the input delay
   * - ``tx_beat`` to the CRC register
     - Byte move, CRC data tree and state term, load enable
     - 718 ps after the input delay
   * - ``tx_start`` to the byte counter
     - Cancellation, length select, load enable
     - 589 ps after the input delay
   * - ``tx_start`` to the frame lane register
     - Cancellation, preamble select
     - 467 ps after the input delay
   * - ``spec_abort`` to the byte counter
     - Context AND-OR, load enable
     - 570 ps after the input delay
   * - ``spec_abort`` to the error flag
     - Context AND-OR
     - 280 ps after the input delay
   * - Error flag to ``xgmii_txd``
     - Buffer tree of the flag, /E/ override
     - 638 ps
   * - Receive CRC register to the delivered beat
     - CRC XOR trees, residue compare, checks
     - 1,199 ps
   * - ``gap_q`` to ``start_ok``
     - Compare with two, start and abort terms, into the register
     - 233 ps

No path runs from an input to an output. ``tx_beat`` comes straight from the
tmb_tag output register, so in the top level its own delay before the MAC is
a clock-to-output and a wire.

6 Reset
=======

Every control register is reset by ``rst_n``. During reset the TX output is
idle, ``start_ok`` is low, ``macctl_valid`` and ``rx_valid`` are low, every
pause timer is zero and the deficit idle count is 0. ``start_ok`` rises in
the second cycle after reset. A frame granted in the first cycle after reset
starts normally. A frame cut by reset leaves the wire
without /T/. A received frame in progress is dropped without a last beat.

7 Assertions
============

Concurrent assertions check that ``tx_start`` arrives only while the
transmitter is idle and for frames of at least 60 bytes, that every order
frame's ``tx_start`` is answered by exactly one ``spec_done`` before the next
order frame starts, that tmb_tag delivers
exactly the beats the byte counter expects with matching ``first``, ``last``,
``keep``, ``spec`` and ``ctx``, that the registered lane controls equal
their decode from the frame registers, that no unapplied patch reaches the
MAC, that two outcomes never meet in one cycle, that received starts are seen in only
one alignment, that the extra receive beat never collides, that ``keep`` is
contiguous, that the pause source holds valid and beat 0 until ready and that
802.3x pauses every priority together. The CRC tables are checked at
elaboration against the CRC-32 check value 0xCBF43926.

8 Verification
==============

The unit testbench (dv/unit/mac) loops XGMII TX into RX and models the
scheduler, which grants in the cycle after ``start_ok`` unless a start, an
abort or a silent end came in the ``start_ok`` cycle. It checks every
FCS against a bitwise CRC-32 written in the testbench, the deficit idle count
rule on every gap (each start must be at exactly the earliest position in the
back-to-back run), and every received frame against the frame sent. The runs
are listed below. They were run with ``scripts/run_unit_tests.sh build/unit
mac`` and all pass.

.. list-table::
   :header-rows: 1

   * - Test
     - Content
   * - Back to back
     - 440 frames of random length, average gap 11.9955 bytes over 440 gaps
       (sum 5278), minimum 9, 211 lane-4 starts
   * - Latency
     - /S/ two cycles after the grant, checked on every frame
   * - Abort at every cycle
     - Abort in each cycle from S to S+20 of a 100-byte order frame behind
       lead frames of 60 to 63 bytes (both start lanes), including
       cancellation in S and S+1
   * - Commit deadline
     - Commit exactly at F-1 (committed) and at F (silent) for lengths 60 to
       75 and both lanes, and no commit at all
   * - Order frames back to back
     - 32 order frames of 182, 164, 168 and 60 bytes at the gap of the rule,
       each committed at D = S + 2 + floor(L / 8), 20 of them in lane 4, all
       committed with the FCS in cycle F
   * - Cancel behind a frame
     - An order frame aborted in S or S+1 while the previous frame ends
   * - Random orders
     - 300 frames mixing plain frames, aborts and commits at random cycles
   * - Receive random
     - 300 injected frames with gaps of 1 to 14 bytes and random start lanes
   * - Receive errors
     - FCS error, /E/, runt, tiny runt, oversize, 4000-byte jabber, largest
       legal frame
   * - Pause reception
     - 802.3x and PFC timers to the exact cycle, mode mismatch, XON, pause off
   * - Pause generation
     - XOFF at the high mark, refresh interval, XON at the low mark, frame
       contents in both modes, looped back into the pause timers
   * - Pause quanta frozen
     - ``pause_quanta`` changed in the cycle after beat 0 of an XOFF frame
       transfers, in both modes. That frame carries the old quanta, the
       refresh comes old quanta * 4 cycles later with the new quanta, then XON
   * - Reset
     - Reset in mid-frame, idle output during reset, grant in the first cycle
       after

Six one-line faults were applied by hand to check that the testbenches can
fail (DIC insertion, abort FCS, IPv4 checksum update, ARP alternation, pause
quantum, oversize cut), and each was caught. A seventh fault, which drops
the report of a cancelled frame, is caught by the ``spec_done`` assertion.

A fault that resets the receive aligned-beat valid flag to 1 cannot be seen
at the ports. The false beat in the first cycle after reset carries no data
and no end, leaves only the hold flag, beat index and CRC register changed,
and the first beat of the next frame (which always has the start flag)
overwrites all three without reading them.

The transmit tests of dv/tests/tx.list were run on the top-level harness.
Every committed order frame that starts in lane 4 with L mod 8 of 4 or more
fails there, because the harness commits in F-1 = D+1, after the decision
deadline. With the harness deadline set to D, every run of the list passes
except test_tx_change and coverage points of some test_tx_tags seeds.
