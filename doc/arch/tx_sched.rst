==============================
tmb_tx_sched Microarchitecture
==============================

1 Design
========

tmb_tx_sched chooses the next frame among six sources, moves its beats into
one output register, and tells the MAC that the frame starts. It is a single stage. Every ready output is driven from
flops. The source served next on an idle port is picked one cycle ahead into
a register, and the order source is picked when nothing else waits, so an
order frame offered on an idle port is taken in the cycle it appears. The
sub-modules are listed below.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - tmb_tx_sched
     - Eligibility, arbitration, beat mux, output and start registers,
       abort squash
   * - tmb_tx_bucket
     - One token bucket (three instances: RETX, CTRL, HOST)

2 Arbitration
=============

2.1 Classes
-----------

The classes are served in strict priority. The sources and their classes are
listed below, highest first.

.. list-table::
   :header-rows: 1

   * - Source
     - Class
     - Pause gating
     - Bucket
   * - macctl (tmb_mac)
     - MAC control
     - Never paused
     - None
   * - spec (tmb_spec_tx)
     - SPEC
     - Yes
     - None
   * - retx (tmb_retx_buf)
     - RETX
     - Yes
     - ``retx_bucket``
   * - ctrl (tmb_tcp_state), arp (tmb_ctl_proto)
     - CTRL
     - Yes
     - ``ctrl_bucket``, shared
   * - host (tmb_host)
     - HOST
     - Yes
     - ``host_bucket``

A source requests when its valid is high, its head frame is not paused and
its bucket allows a start. A head frame is paused when ``desc.no_pause`` is
clear and ``pause_prio[desc.prio.pcp]`` is set. ``desc.prio`` is the urgency
table entry that the source took for the frame (interface section 6.5), so
the gate is an 8:1 select of ``pause_prio`` by a descriptor field, and a
later write of the urgency table moves no frame to another priority. A change
of ``pause_prio`` reaches the pick in the same cycle, so the grant that
follows the pick sees the pause state of the cycle before. Inside
the CTRL class, ctrl and arp take turns when both request. A turn flag is set
by a ctrl grant and cleared by an arp grant, and the flagged source wins a tie.
A paused or empty class never blocks a lower one.

2.2 Grant timing
----------------

The pick for cycle S is made in S-1 and held in ``pick_q``, whose bit is the
ready of that source in S. A grant happens in S when the picked source is
valid. A pick is made in S-1 when no frame is streaming after S-1, no grant
and no ``tx_start`` happen in S-1, ``mac_start_ok`` is high, no abort arrives
and no order frame on the wire ends silently in S-1. The last condition is
read from ``mac_decide``, the context in its decision cycle, and
``spec_commit``. The picked source is the highest class that offered an
eligible frame in S-1 and was not being served, with the arp and ctrl turn
applied. An order offer counts only without an abort in S-1, because the
source may withdraw it. With no such offer the order source is picked when
it offers no frame, so a new order frame still starts in the cycle it is
offered. tmb_spec_tx offers a frame only when its priority was not paused in
the cycle before the grant, and withdraws one whose priority was (interface
section 3.6), so this pick needs no pause test and a pause of another
priority does not delay an order. The rules that follow from the one-cycle pick are listed below.

.. list-table::
   :header-rows: 1

   * - Case
     - Effect
   * - Lower class offered on an idle port
     - Granted one cycle after the offer
   * - Order frame offered while another urgency class is paused
     - Granted in the cycle it is offered on an idle port
   * - Pause that rises in S
     - The frame picked in S-1 is still granted in S
   * - Order frame offered in S while a lower class was picked from S-1
     - The lower class is granted, the order frame waits for its end
   * - First cycle after reset
     - No pick is held, so the first grant comes in the second cycle

Beat 0 transfers in S, the winner's ready stays high until its beat with
``last`` has transferred, and beat k is in the output register in cycle
S+1+k. Beat 0 of a new frame transfers no earlier than the cycle after the
last beat of the current frame, or the cycle after an abort ends it.
``tx_start`` (descriptor and ``wire_len``) and ``out_desc`` are registered in
S, so they are valid from S+1. ``wire_len`` is ``desc.len`` plus 4 for tag
mode CTAG or 8 for STAG. tmb_mac raises ``start_ok`` one cycle before the
gap allows a grant, so a class that waits at that moment leaves with the
minimum gap.

3 Beat path
===========

A beat leaves as it was taken. The checksum patch lanes of an order beat
(``patch_en``) pass to tmb_tag, which writes the patch of tmb_spec_tx into
them one cycle later. The tagged length (``wire_len``) is formed for all six
sources in parallel, ahead of the grant.
The one-hot ready vector then selects the beat, descriptor and length of the
streaming source, or of the winner in a grant cycle, in an AND-OR mux. The
abort match and the last flag are also formed per source and selected by
ready, so the grant reaches ``busy`` and ``out_valid`` through one AND-OR.

``spec_abort`` holds one bit per context. A beat is not registered when the
bit of its context is set in the cycle it transfers. The streamed order frame
is matched against a one-hot register of its context loaded at the grant. When the named context is the SPEC frame being streamed, the frame
ends in that cycle, ready drops and the next grant may follow in the next
cycle. ``tx_start`` is still presented for a frame aborted in its grant cycle,
so tmb_mac sees every granted order frame and reports its outcome. tmb_tag and
tmb_mac drop the beats that are already registered.

4 Token buckets
===============

Each bucket holds signed tokens in bytes with 16 fraction bits, 34 bits in
all. Every cycle the bucket adds ``rate`` and saturates at ``burst``. One
cycle after a grant of its class it subtracts the frame's ``wire_len``. A
class may start a frame while its tokens are above zero, so a frame can take
the tokens below zero and the class waits until they recover. A rate of zero
disables the bucket and holds the tokens at ``burst``. The saturation test
compares the tokens with ``burst - rate``, registered from the
configuration, in parallel with the three-input adder, so one adder sits on
the critical path. ``rate``, ``burst`` and the rate-zero flag pass through
two flop copies, loaded every cycle, and ``burst - rate`` is formed between
them, so no adder follows the configuration input. Reset loads the copies
with the reset configuration (rate 0, burst 0). The test for tokens
above zero is registered from the adder output, so ``ok`` is an OR of two
flops. A configuration change takes effect two cycles after it reaches
``glb_cfg``. The tokens are 0 after reset.
MAC control and SPEC have no bucket.

5 Timing
========

The unit has one register stage. Every output is driven from flops, and the
readies are the OR of two one-hot registers (``serve_q`` for the source
streaming its frame, ``pick_q`` for an idle port). The
pause lookup, the priority and the start conditions end in ``pick_q``, and
the beat mux is selected by the readies, so each input path is an input to
register path. The unit figures are in the timing document.

6 Reset
=======

``busy``, the turn flag, the pick and serve registers, the output and start
registers and the buckets are reset. No ready is raised while reset is
asserted or in the first cycle after it, because the pick and serve registers
are reset to 0. The first pick is made in the first cycle after reset, so an
order frame offered then is granted in the second cycle.

7 Assertions
============

Concurrent assertions check for every source that valid, the descriptor and
the beat are held until ready (an order frame may withdraw after an abort of
its context), that a streaming source never leaves a gap, that beat 0 carries
``first`` and no later beat does, that at most one source sees ready, that the
number of beats matches ``desc.len``, that frames are at least 60 bytes, that
every ready comes from ``serve_q`` or ``pick_q``, and that a pick is made only
for an idle port. Each bucket checks that tokens never exceed ``burst`` and
that a frame is charged only after its class was eligible.

8 Verification
==============

The unit testbench (dv/unit/tx_sched) drives six source models and a MAC
model that raises ``start_ok`` in the last cycle of the gap of each frame,
together with random decision cycles on ``mac_decide`` against a random
``spec_commit``. A reference arbiter in the testbench predicts the pick of
every cycle one cycle ahead, and the ready vector of an idle port must equal
it. Every output beat is compared with the source beat, one cycle later. The runs are listed below.
They were run with ``scripts/run_unit_tests.sh build/unit tx_sched`` and all
pass.

.. list-table::
   :header-rows: 1

   * - Test
     - Content
   * - Priority
     - 40 frames on each source with random idle times, winner checked on
       every grant, ARP alternation
   * - Back to back
     - 200 order frames of 182 bytes and 100 ACK-sized frames with the MAC
       gap model, no bubble
   * - Pause
     - Two paused priorities per round over eight rounds, paused heads
       skipped
   * - Buckets
     - Saturated RETX, CTRL and HOST at 1.25, 0.25 and 0.5 bytes per cycle,
       measured 1.2493, 0.2492 and 0.4950 over 20,000 cycles, then rate 0
   * - Patch lanes and abort
     - 200 order frames with random patch lanes passed on, half aborted at a
       random beat including the grant cycle
   * - Reset
     - Reset in mid-frame, no ready in reset or in the first cycle after,
       grant in the second cycle after
