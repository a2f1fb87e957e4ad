=====================================
Tombolo-TOE Protocol Models
=====================================

1 Models
========

Two Murphi models check the ordering and replay rules of the transmit path
before and beside the RTL of tmb_spec_tx, tmb_tcp_state and tmb_retx_buf. The
message model (``model/tmb_commit.m``) follows commits, aborts, write-backs,
ACKs and retransmissions as messages, and a message that its receiver does not
expect is an error. The pipeline model (``model/tmb_pipeline.m``) moves every
register of admission, the order contexts, the commit channel, the TCB
read-modify-write pipeline, the mirrors and the retransmit pin one clock at a
time. Both check ownership of ring bytes, data, sequence order and deadlock at
the smallest sizes at which requests collide.

``make model`` runs ``scripts/run_models.sh``, which generates each verifier
with ``rumur --deadlock-detection stuck``, compiles it with
``gcc -O2 -mcx16`` and runs it with two threads. A run fails on an error, on a
result that cannot be parsed, or when it takes more than 300 s. Logs and a
summary are written to ``build/model`` or to the folder given as the first
argument. The script also checks copies of a model with some constants
changed, which it writes to the same folder.

Each model holds its design rules as boolean constants at the top of the file.
A constant that is true follows the design. Clearing it reproduces the
counterexample listed for it below, each of which was run once. With two
threads the verifier may report another trace of the same fault from one run
to the next.

2 Message Model
===============

2.1 Scope and sizes
-------------------

The model holds two sessions, two order contexts, sequence numbers modulo 8,
one sequence unit per order, a ring of two units and a peer window of two
units per session, and two orders per session. Orders are requested, started,
committed or aborted and resolved at the decision deadline. Committed frames
pass through a commit queue to tmb_tcp_state, whose write-back releases the
reservation. The host closes a session, and a FIN is sent. The link carries
one frame per session and may drop it. The peer acknowledges cumulatively, and
one retransmission at a time is requested, pinned by its first pass and sent
by its second pass.

The model leaves out frame timing, window changes, late fields, changes of
template, pause, speculation off, the stale bound, RTO backoff and the receive
path.

2.2 Properties
--------------

The checks are listed below.

.. list-table::
   :header-rows: 1

   * - Check
     - Kind
   * - Committed sequence contiguous at the write-back
     - Assertion
   * - No commit written back after the FIN
     - Assertion
   * - Commit queue never overflows, no write-back without a reservation
     - Assertion
   * - Both passes of a retransmission read the same bytes, and those bytes
       were committed at those sequence numbers
     - Assertion
   * - Every committed unit acknowledged or held in the ring
     - Invariant
   * - The next sequence number of tmb_spec_tx never behind snd_max
     - Invariant
   * - Bytes in flight within the window
     - Invariant
   * - No state without an enabled rule other than the quiescent end state
     - Deadlock (stuck)

2.3 Design rules and counterexamples
------------------------------------

The constants of the message model are listed below.

.. list-table::
   :header-rows: 1

   * - Constant
     - Rule when true
   * - CLIP_PIN
     - The pin's start is clipped to snd_una when the first pass starts
   * - FIN_WAITS
     - The FIN is sent only when no order of the session is on the wire or
       committed and not yet written back
   * - DEADLINE_ADVANCE
     - The next sequence number advances at the decision deadline of a
       committed frame, not at the commit

The model also showed that a queued context must not start once its session
is closing. The rule "frame start" is guarded on it (design review M-1).

The counterexamples are listed below with the rules fired after the start
state.

.. list-table::
   :header-rows: 1
   :widths: 16 46 20 18

   * - Constant cleared
     - Rule sequence
     - Failed check
     - Covering test
   * - FIN_WAITS
     - order request, frame start, commit, decision deadline, host close,
       FIN sent, commit write-back
     - Commit after FIN
     - tcp_fin_after_order
   * - DEADLINE_ADVANCE
     - order request, commit, frame start, decision deadline, commit
       write-back
     - Spec next sequence never behind snd_max
     - test_tx_back_to_back with commits sent before the frame starts
   * - CLIP_PIN, with RING 1 and WINDOW 1
     - order request, frame start, commit, decision deadline, commit
       write-back, reservation released, retransmit request, peer receives,
       ACK received, order request, frame start, decision deadline,
       retransmit first pass, retransmit second pass
     - Retransmit carries bytes never committed
     - tcp_fast_retransmit_loaded
   * - CLIP_PIN, with ORDERS 3
     - order request x2, frame start, commit x2, decision deadline, frame
       start, decision deadline, commit write-back, reservation released,
       retransmit request, peer receives, ACK received, order request, frame
       start, decision deadline, retransmit first pass, retransmit second
       pass
     - Retransmit carries bytes never committed
     - tcp_fast_retransmit_loaded

In both CLIP_PIN traces the retransmission is requested at snd_una, an ACK
then frees the ring, and a new order is admitted and captured over the
requested range before the first pass pins it. The pin still starts below
snd_una, so the second pass sends the new bytes as the old ones. At the file's
sizes (RING 2, WINDOW 2, ORDERS 2) clearing CLIP_PIN finds nothing, because a
third order is needed to reach the requested slot again. With ORDERS 3 the
counterexample is found in 24 s (840,684 states), but the full check with
CLIP_PIN set did not end within 300 s. With RING 1 and WINDOW 1 the
counterexample is found in under 1 s and the full check ends in about 9 s.
``make model`` therefore also checks the message model at RING 1 and
WINDOW 1 (run commit_ring1).

3 Pipeline Model
================

3.1 Scope and sizes
-------------------

The model holds one session at the file's sizes, two order contexts,
sequence numbers modulo 8 starting at 6, one sequence unit per order, a ring
of two units, a peer window of two units, three orders and a commit channel
of four entries. A second run checks two sessions with two orders each. The
state held in each unit is listed below.

.. list-table::
   :header-rows: 1

   * - Unit
     - State
   * - tmb_spec_tx
     - Reservations, window and ring credit flops, next sequence number,
       admission of the previous cycle, two contexts with request order,
       phase, sequence number and decision, commit channel
   * - tmb_tcp_state
     - TCB snd_una and snd_max in a read-first RAM, the M and W registers of
       the pipeline, mirrors of snd_una, snd_max, window credit and ring
       credit, commit_wb, pending refreshes
   * - tmb_retx_buf
     - Ring contents (sequence number and whether the frame was committed),
       one request, the pin
   * - Inputs
     - Order request, commit and abort, ACK segment, retransmit timer expiry

Idle fields are undefined. The model leaves out the FIN and close handling
(checked by the message model), window changes, congestion control, late
fields, changes of template, pause, speculation off, the stale bound,
duplicate ACKs and the receive path. Frame timing is cut down as described
in section 3.2, and a commit or abort on the wire is offered only in the
deadline cycle, where its effect is the same as at any earlier cycle.

3.2 Timing
----------

Each cycle of the model is one clock of the design. An input set between two
clocks is taken in the next cycle. The timing of each step is listed below.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - Request + 1
     - Admission compares 1 (2 after an admission of the session in the
       previous cycle) with the credit flops. The reservation counts from the
       next cycle
   * - S
     - Grant of the oldest queued context, when the wire is free or in the
       last beat of the frame ahead
   * - S + 1
     - Sequence number bound from the next sequence number (beat 4)
   * - S + 2
     - Decision deadline and last beat. Capture writes the ring. A committed
       frame enters the commit channel and advances the next sequence
       number, an aborted one releases its reservation
   * - E
     - The TCB pipeline takes one event, ACK segment first, then commit,
       then timer expiry, then refresh, whose session is not in M or W, and
       reads the TCB
   * - E + 1, E + 2
     - M computes, W writes the TCB and the mirrors
   * - E + 3
     - Mirrors hold the result, commit_wb is high and the reservation is
       released at the end of the cycle
   * - Any
     - Credit flops load the mirrored credit less reservations, one cycle
       behind both. The retransmit builder takes its first or second pass
       when it is allowed to proceed

The sequence number of the next frame is therefore bound one cycle after the
deadline of the frame ahead, which is the closest the design allows (the real
margin is larger, because of the FCS and the inter-frame gap). No bypass is
modelled in the TCB pipeline.

3.3 Properties
--------------

The checks are listed below. The truth for admission is computed from the
TCB, the ghost end of committed sequence space and every live context.

.. list-table::
   :header-rows: 1

   * - Check
     - Kind
   * - Admission never beyond the true window (committed and unacknowledged
       units plus live contexts)
     - Assertion
   * - Admission never beyond the true ring space, counted from the pin when
       it lies below snd_una
     - Assertion
   * - No reservation released below zero, and reservations equal the live
       contexts plus the commits not yet written back (never counted twice)
     - Assertion and invariant
   * - Committed sequence contiguous at the TCB, and flight within the window
     - Assertion
   * - No capture over an unacknowledged committed byte or a pinned byte
     - Assertion
   * - A retransmission's second pass reads only committed bytes at their
       sequence numbers
     - Assertion
   * - A sequence number is never bound while the frame ahead of its session
       is on the wire
     - Assertion
   * - Every committed unit acknowledged or held in the ring, and the TCB
       never ahead of committed space
     - Invariant
   * - Credits back to the full window and ring when everything is idle and
       acknowledged
     - Invariant
   * - No state without an enabled rule other than the quiescent end state
     - Deadlock (stuck)

3.4 Design rules and counterexamples
------------------------------------

The constants of the pipeline model are listed below.

.. list-table::
   :header-rows: 1

   * - Constant
     - Rule when true
   * - SPEC_NEXT_SEQ
     - The sequence number is bound from the next sequence number of
       tmb_spec_tx, not from the snd_max mirror (design review DR-1)
   * - RELEASE_AT_WB
     - A committed frame's reservation is released by commit_wb, in the
       cycle the mirror holds the commit, not at the outcome (DR-1)
   * - ADM_INFLIGHT
     - Admission adds the reservation made by the session in the previous
       cycle, which the credit flops do not yet hold (DR-13)
   * - WAIT_FOR_WB
     - An event does not read the TCB in the cycle in which its session is
       written back
   * - CLIP_PIN
     - The pin's start is clipped to the mirror snd_una of the cycle in which
       the first pass starts (R-3)
   * - REQ_CREDIT
     - The W stage counts ring space from the start of a requested
       retransmission of its session that is not yet pinned, and queues a
       refresh event when that lowers the credit
   * - PIN_REFRESH
     - Setting or clearing a pin queues a refresh event, which rewrites the
       session's mirror

The counterexamples are listed below with the rules fired after the start
state. A clock with the retransmit builder allowed to proceed is written
"clock go".

.. list-table::
   :header-rows: 1
   :widths: 14 44 20 22

   * - Constant cleared
     - Rule sequence
     - Failed check
     - Covering test
   * - SPEC_NEXT_SEQ
     - order request, clock x3, commit, clock, order request, clock x4
     - Capture over an unacknowledged byte
     - test_tx_back_to_back
   * - RELEASE_AT_WB
     - order request, clock, order request, clock x2, commit, clock x2,
       order request, commit, clock
     - Admitted beyond the window
     - test_tx_refusals with back-to-back orders at the window edge
   * - ADM_INFLIGHT
     - order request, clock x3, commit, clock, order request, clock, order
       request, clock
     - Admitted beyond the window
     - test_tx_refusals with requests of one session in consecutive cycles
   * - WAIT_FOR_WB
     - order request, clock x4, order request, clock, order request, clock
       x2, commit, clock x2, commit, clock x3
     - Committed sequence not contiguous
     - tmb_tcp_state unit test with two commits of one session in
       consecutive cycles
   * - CLIP_PIN
     - order request, clock x3, commit, clock x4, order request, retransmit
       timer expiry, clock, order request, ACK segment, clock x2, commit,
       clock x3, clock go, order request, clock
     - Admitted beyond the ring space
     - tcp_fast_retransmit_loaded
   * - REQ_CREDIT
     - order request, clock x3, commit, clock x4, retransmit timer expiry,
       clock, ACK segment, clock x4, order request, clock go, clock, order
       request, clock
     - Admitted beyond the ring space
     - tcp_retx_pin_ack_race, tmb_tcp_state unit test (ring credit of an ACK
       written back while a retransmit request waits)
   * - PIN_REFRESH
     - order request, clock, order request, clock x2, commit, clock x4,
       order request, retransmit timer expiry, clock, ACK segment, clock x3,
       clock go, clock, clock go
     - Credits back to the full window and ring when idle
     - tcp_fast_retransmit, then an order of the full ring size

In the SPEC_NEXT_SEQ trace the second order binds the snd_max mirror two
cycles after the first order's deadline, before the first commit is written
back, so it takes the first order's sequence number and its capture lands on
the first order's unacknowledged byte. In the RELEASE_AT_WB trace the first
order's reservation is dropped at its deadline while its commit is still in
the channel, so neither the mirror nor the reservations count it. In the
ADM_INFLIGHT trace two requests of one session are admitted in consecutive
cycles, and the second compares with a credit flop that does not yet hold the
first. In the WAIT_FOR_WB trace the second commit reads snd_max in the cycle
in which the first commit writes it, and the read-first RAM returns the old
value.

The CLIP_PIN trace takes its pin at the requested start, one unit below the
mirror snd_una, in the cycle after an ACK was written back. The credit flop
loaded in that cycle does not yet see the pin, so the next request is admitted
into the pinned range. Clipping to the mirror snd_una keeps every pin above
the snd_una from which any live credit was computed. With REQ_CREDIT set, clearing
CLIP_PIN finds no error at one session of three orders or at two sessions of
two orders (2,628,787 states), because the W stage then counts from the
requested start, which is the unclipped pin start. The trace above was found
before REQ_CREDIT was added, and the design clips all the same.

The REQ_CREDIT trace shows a case that the design documents did not cover.
The first pass clips to the mirror snd_una in the same cycle in which the W
stage writes an ACK for that session. The write computes the ring credit
without the pin, which only becomes valid at the end of that cycle, so the
mirror counts ring space from the new snd_una while the pin starts at the old
one. Until the refresh event has passed the pipeline, admission counts space
that the pin holds, and an order is admitted over the range between the two
passes. The W stage must therefore count from a retransmission that is
requested and not yet pinned. An earlier version of the model and of the
design did this instead in the credit flop of tmb_spec_tx, from the live pin.
That needs the pin two cycles before it takes effect in the flop, so the
design refused the pinned session for two cycles at every pin change.

The PIN_REFRESH trace ends with the session idle and acknowledged but its
ring credit one unit short. The ACK was written back while the pin was set,
and nothing rewrote the mirror when the pin was cleared, so the credit would
stay short until the next event of the session.

4 Results
=========

The runs of ``make model`` are listed below. They were measured on a shared
8-core machine under load from other builds, so the times are above those of
an idle machine. The whole target took about 5 minutes.

.. list-table::
   :header-rows: 1

   * - Run
     - Model and sizes
     - States
     - Rules fired
     - Time (s)
     - Result
   * - commit
     - tmb_commit.m as written
     - 2,842,343
     - 21,776,049
     - 163
     - No error
   * - commit_ring1
     - tmb_commit.m with RING 1 and WINDOW 1
     - 251,586
     - 1,557,087
     - 10
     - No error
   * - pipeline
     - tmb_pipeline.m as written (one session, three orders)
     - 19,397
     - 47,984
     - under 1
     - No error
   * - pipeline_two
     - tmb_pipeline.m with two sessions of two orders each
     - 2,627,735
     - 7,474,076
     - 107
     - No error

The message model with three orders per session did not end within 300 s
(more than 5 million states). Neither did a version of the pipeline model
that offered decisions in every cycle of a frame, with two sessions of three
orders each (more than 6 million states). Both were cut down to the runs
above, and the two-session pipeline run with three orders was not repeated.
