=====================================
Tombolo-TOE Formal Verification
=====================================

1 Method
========

The formal proofs cover the properties that random simulation finds least
reliably: ordering, exclusive ownership, nothing lost or duplicated, exact
release timing, progress within a bound and arithmetic equivalence. Each
proof runs SymbiYosys on a property module that instantiates one RTL unit, at
a reduced size where the unit has a size parameter. The property modules are
in ``formal/<name>/<name>_props.sv`` and the proof scripts beside them in
``formal/<name>/<name>.sby``. The RTL is read with ``SYNTHESIS`` defined, so
that its own concurrent assertions are left to simulation. Only
``tmb_timer`` carries parameters added for a proof (``SLOTS``, ``MIN_TICK``
and ``SESSION_COUNT``), and they default to the full size.

Each property is written twice in its property module. The proof form, under
``ifdef FORMAL``, uses immediate assertions and assumptions, which is the
form the Yosys front end accepts. The simulation form uses concurrent SVA with
``disable iff (!rst_n)`` and is run in Verilator by the unit testbench
``dv/unit/formal_props``, which drives every property module with random
stimulus that meets the assumptions and applies resets in mid-traffic. The
testbench fails unless every property module has seen enough activity (for
example 1,000 scheduler frames, 100 tracked timer expiries and 100 released
ingress words in 200,000 cycles).

The property modules of the reorder slots and of the order contexts are
checkers with ports. A proof top (``formal/<name>/<name>_top.sv``) connects
the checker to the unit with free inputs. In simulation the same checker is
bound into the unit by ``dv/bind`` and runs in the unit testbenches
``tb_tcp_rx`` and ``tb_spec_tx`` and in every top-level test. There the
assumptions of the proof become assertions on the neighbouring units, so
each rule the proof takes from a neighbour is checked against the real
neighbour in every run.

Every proof starts from reset in its first cycle and then lets reset toggle
freely, so each property also holds across a reset in mid-traffic. The
asynchronous resets are modelled as synchronous to the proof clock, so a
reset pulse shorter than one clock period is outside the proofs.

An unbounded proof uses either ``abc pdr`` or k-induction with ``smtbmc``.
A bounded proof (``bmc``) checks every trace from reset up to its stated
depth in cycles and says nothing beyond it. A result of UNKNOWN, ERROR or
TIMEOUT, or a missing result, fails the run.

2 Proofs
========

The following table lists every proof. Times were measured with
``make formal`` (``scripts/run_formal.sh``) running two proofs at a time,
and the whole run took 85 s on the
shared build machine. The time of ``tmb_tcp_rx_slots`` was measured with
the same script running that proof alone. The simulation form of each runs in
``make test-unit``.

.. list-table::
   :header-rows: 1

   * - Proof
     - Property
     - Unit and size
     - Depth
     - Engine
     - Time
     - Result
     - Target
   * - tmb_fifo_depth3
     - Order, occupancy, flags
     - ``tmb_fifo``, 3 entries
     - unbounded
     - abc pdr
     - 2 s
     - PASS
     - ``make formal``
   * - tmb_fifo_depth4
     - Order, occupancy, flags
     - ``tmb_fifo``, 4 entries
     - unbounded
     - abc pdr
     - 4 s
     - PASS
     - ``make formal``
   * - tmb_skid
     - Order, occupancy, hold
     - ``tmb_skid``, 8-bit word
     - unbounded
     - abc pdr
     - 1 s
     - PASS
     - ``make formal``
   * - tmb_rst_sync_stages2
     - Release after exactly 2 edges
     - ``tmb_rst_sync``, 2 stages
     - unbounded
     - abc pdr
     - 1 s
     - PASS
     - ``make formal``
   * - tmb_rst_sync_stages3
     - Release after exactly 3 edges
     - ``tmb_rst_sync``, 3 stages
     - unbounded
     - abc pdr
     - 0 s
     - PASS
     - ``make formal``
   * - tmb_sess_table
     - Copy and registered read equal a reference entry
     - ``tmb_sess_table``, 4 entries, 2 lanes, 1 read port
     - unbounded
     - abc pdr
     - 1 s
     - PASS
     - ``make formal``
   * - tmb_tx_bucket
     - Token bounds
     - ``tmb_tx_bucket``, full size
     - unbounded (k = 4)
     - smtbmc bitwuzla
     - 1 s
     - PASS
     - ``make formal``
   * - tmb_tx_sched_beats4
     - Frame exclusion, start spacing, order grant bound
     - ``tmb_tx_sched``, frames of up to 4 beats
     - unbounded
     - abc pdr
     - 3 s
     - PASS
     - ``make formal``
   * - tmb_tx_sched_beats192
     - Frame exclusion, start spacing, order grant bound
     - ``tmb_tx_sched``, frames of up to 192 beats
     - unbounded
     - abc pdr
     - 36 s
     - PASS
     - ``make formal``
   * - tmb_timer_tick6
     - Expiry never early, never twice
     - ``tmb_timer``, 2 slots, tick 6, 2 sessions
     - 20
     - abc bmc3
     - 14 s
     - PASS
     - ``make formal``
   * - tmb_timer_tick2
     - Expiry never early, never twice
     - ``tmb_timer``, 2 slots, tick 2, 2 sessions
     - 17
     - abc bmc3
     - 22 s
     - PASS
     - ``make formal``
   * - tmb_timer_tick
     - Tick period
     - tick base of ``tmb_timer``, full size
     - unbounded (k = 4)
     - smtbmc yices
     - 1 s
     - PASS
     - ``make formal``
   * - tmb_crc32_step_basis
     - Equal to bit-serial CRC-32, 0 to 8 bytes, every input
     - ``tmb_crc32_step``, full size
     - combinational
     - smtbmc yices
     - 7 s
     - PASS
     - ``make formal``
   * - tmb_crc32_step_one_byte
     - Equal to bit-serial CRC-32, 1 byte, every input
     - ``tmb_crc32_step``, full size
     - combinational
     - smtbmc yices
     - 2 s
     - PASS
     - ``make formal``
   * - tmb_rx_ingress
     - No ingress word lost or handed out twice
     - ingress buffer of ``tmb_rx_parse``, full size
     - unbounded (k = 3)
     - smtbmc bitwuzla
     - 18 s
     - PASS
     - ``make formal``
   * - tmb_tcp_rx_slots
     - No reorder slot lost or handed out twice, record held while owned,
       removals kept apart from later descriptors, none lost
     - header stage of ``tmb_tcp_rx``, full size (8 slots, 64 sessions,
       8 queued removals, 8 set-aside descriptors)
     - unbounded (k = 8)
     - smtbmc bitwuzla
     - 32 s
     - PASS
     - ``make formal``
   * - tmb_spec_ctx
     - One owner per order context, contiguous committed sequence space
     - ``tmb_spec_ctx`` and ``tmb_spec_sess``, 4 contexts, 2 sessions
     - unbounded (k = 4)
     - smtbmc bitwuzla
     - 30 s
     - PASS
     - ``make formal``


3 Properties
============

3.1 tmb_fifo
------------

The FIFO is proved at depths 3 and 4, so that both the wrapping pointer and
the power-of-two pointer are covered. The data type is a packed struct passed
through the type parameter. A reference count follows every push and pop.
One entry, chosen by a free input, is tracked together with the number of
entries ahead of it. The assumptions are those of the FIFO's own assertions:
no push while full unless a pop is made in the same cycle, and no pop while
empty.

* ``count`` equals the reference count, and ``full`` and ``empty`` are
  asserted exactly when the count is at the depth or at zero.
* The tracked entry is always inside the FIFO, behind exactly the number of
  entries recorded for it.
* When nothing is ahead of the tracked entry, ``dout`` equals it.

Because any entry can be the tracked one, every entry leaves in the order
it was pushed, exactly once, and none is lost.

3.2 tmb_skid
------------

The skid buffer is proved with the same tracked-entry method on its accepted
and delivered transfers.

* The occupancy never exceeds two. ``m_valid`` is high exactly when a word
  is held, and ``s_ready`` is high exactly when fewer than two are held.
* The tracked word is delivered in order, exactly once.
* A word offered with ``m_ready`` low stays valid and unchanged in the next
  cycle.
* ``s_ready`` is high again in the cycle after one with ``s_ready`` low and
  ``m_ready`` high.

3.3 tmb_rst_sync
----------------

The synchronizer is proved with 2 and 3 stages against a counter of rising
clock edges that sampled the reset input high.

* The output is low whenever the input is low.
* The output is high exactly when the input has been sampled high at
  ``STAGES`` clock edges since it was last low.

In simulation an asynchronous reset acts only on its edge, and a reset input
that is low from time 0 has none when its random initial value is 0. The
testbench therefore drives both of its reset inputs high at time 0 and low
before the first clock edge, so the synchronizer and the edge counter start
from reset.

3.4 tmb_tx_bucket
-----------------

The token bucket is proved at full size, since it has no size parameter. The
only assumption is the scheduler's rule that a frame is charged only in the
cycle after ``ok`` was high. The configuration is a free input that can change
in any cycle.

* Once the configuration has been stable for two cycles, the token count
  never exceeds the burst size.
* The token count never falls to two largest frames below zero, so the
  34-bit count never wraps.
* With a nonzero rate and a stable configuration, ``ok`` is low whenever the
  token count is zero or below.

3.5 tmb_tx_sched
----------------

The scheduler is proved at full size with all six sources. Descriptors, beats,
``pause_prio``, ``mac_start_ok``, ``mac_decide``,
``spec_commit`` and the abort port are free inputs. The ``ok`` outputs of the
three token buckets are cut and become free inputs, so the proof holds for
every bucket state. A frame is open from its first taken beat until its last
beat is taken, or until an abort names the context of an open order frame. The
source rules are the scheduler's own: the owner of an open frame keeps
``valid`` high, and every frame ends within ``FRAME_BEATS`` beats. The proof
is run with 4 and with 192 beats, the largest frame (1,522 bytes) being 191
beats.

* At most one source is taken per cycle.
* While a frame is open, only its owner is taken, so frames never
  interleave.
* A frame starts only when the cycle before allowed a start
  (``mac_start_ok`` high, no abort, and no context on ``mac_decide`` without
  its ``spec_commit``), and never in the cycle after another frame started.
* ``out_valid`` is high exactly in the cycle after a beat was taken and not
  dropped by an abort, and ``out_beat`` is that beat with its checksum
  patch applied. No other beat reaches the output.
* The scheduler picks the source of an idle port one cycle ahead. An order
  frame that was offered and not taken, not paused, with a start allowed and
  no MAC control frame offered in the cycle before, and that is still
  offered, waits at most ``FRAME_BEATS - 1`` cycles (191 cycles with
  192-beat frames), the rest of the frame in progress. With no frame in
  progress it waits only in the two cycles after a frame start.

tmb_mac loads its gap counter only when ``tx_start`` arrives, one cycle
after the grant, so its ``start_ok`` can still be high in that cycle. The
scheduler holds off a grant while its own ``tx_start_valid`` is high, and
the third property checks this, because ``mac_start_ok`` is a free input
here. The hold-off delays an order frame only when the previous frame ended
in its grant cycle. A frame of at least 60 bytes has 8 or more beats, so in
the block this happens only after an abort in the grant cycle, and the MAC
then cancels that frame without loading its gap counter. The wait is at
most two cycles, one for the start notice and one for the pick, which is
within the bound for any ``FRAME_BEATS`` of 3 or more.
Frames offered back to back are unaffected, so the bound is unchanged and
costs the link no cycle against its busy target.

The property tests the pause of the order frame against the PCP in its
descriptor (``desc.prio.pcp``), the priority the scheduler gates on, so the
urgency table is not an input of the proof.

Further assertions tie the open frame to ``busy_q``, ``current_q`` and
``current_ctx_q`` and keep its beat count below ``FRAME_BEATS``. They also
bound a wait by the beats already taken of the open frame, or, with no frame
open, allow it only as the first cycle after a frame start. They make the
property inductive.

3.6 tmb_timer
-------------

The timer is checked at a reduced size: 2 wheel slots, 2 sessions, deadlines
of 1 to 4 ticks and commands of two kinds (RETX and DELACK), with all five
deadline RAMs and the four-entry expiry queue. One timer, chosen by a free
input, is followed by a reference. Its last arm is outstanding until its
expiry is delivered or the timer is commanded again. Once its deadline is
reached, a cancel or re-arm can meet an expiry that has already left the
hand, so each such command allows one late expiry of the replaced deadline
for a limited time. An expiry that arrives while such a late expiry is
allowed and the new deadline is also reached can be either one, so it is
counted as the late expiry and the new deadline may still be delivered once
within its bound. ``exp_ready`` is free. Commands carry a delay of at least
1 tick and a valid kind, as the interface requires, and may come in every
cycle for any session.

* An expiry of the followed timer is delivered only when ``ts_now`` has
  reached its deadline, or as the one late expiry of a replaced deadline.
* The delivery clears the reference, so no timer expires twice for one arm.

Two proofs are run. With a 6-cycle tick, which is longer than the visit
pipeline, an expiry one tick early is visible at the port. With a 2-cycle
tick the hand falls behind the tick count and wraps the wheel within the
depth. Both are bounded, at 20 and 17 cycles, because the SAT effort
doubles with every further cycle (the 6-cycle tick takes over 2 minutes at
24 cycles, the 2-cycle tick over 7 minutes at 20).

The bound on delivery is not proved. An expiry must be delivered within
``BOUND`` cycles, counted while ``exp_ready`` is high, of the cycle its
deadline is reached. ``BOUND`` allows two slots of visits at two cycles
each, plus a full expiry queue: 2 x (2 x S + 3) + 4 x 5 cycles for S
sessions, or 282 cycles at full size. A proof needs a depth of more than the
bound plus the first deadline, which is out of reach, so the bound is
checked only by the Verilator run at full size (64 slots, 128-cycle tick, 64
sessions, commands mostly to four sessions, with bursts of 20 to 300 cycles
that carry a command to one session in every cycle). The testbench runs with
its default seed and with seeds 5 and 7 (``dv/unit/formal_props/seeds``).

The tick base is proved at full size by a separate proof. The rest of the
timer is outside the cone of those properties.

* ``ts_now`` only ever advances by exactly one.
* While the tick length is unchanged, each advance comes exactly ``tick_len``
  cycles after the previous one or after reset, never sooner and never
  later. ``tick_len`` is the configured ``tick_cycles``, or 128 when that is
  smaller.

Two further assertions state that the interval counter equals the timer's
tick divider between advances. They make the property inductive at depth 4.

3.7 tmb_crc32_step
------------------

The CRC step is compared by a miter with a bit-serial CRC-32 written in the
property module (reflected polynomial ``EDB88320``, byte lane 0 first, least
significant bit first, one register shift per bit). A full miter over all 96
input bits for two or more bytes does not finish within 10 minutes with any
engine tried (yices, bitwuzla, z3, abc pdr and ``&cec``), because the solvers
handle wide exclusive-OR equivalence poorly. The proof is therefore split in
three parts, which together cover every input for every count from 0 to 8.

* Linearity. On a gate-level copy of the miter, every cell between
  ``crc_in`` or ``data`` and either output is an XOR, XNOR, inverter or a
  multiplexer whose select does not depend on ``crc_in`` or ``data``. Yosys
  checks this with ``select -assert-none`` in the proof script, and the run
  fails otherwise. Both sides are therefore affine over GF(2) in the
  concatenated input for each count.
* Basis. For every count from 0 to 8, the outputs are equal for the zero
  input and for every input with exactly one bit set in ``crc_in`` and
  ``data``. Two affine functions that agree on zero and on every unit
  vector are equal.
* One byte. For one byte, the outputs are equal for every input, without
  the linearity argument.

The simulation form compares the two for random full-width inputs in every
cycle of the Verilator run.

3.8 Ingress buffer of tmb_rx_parse
----------------------------------

The ingress writer ``tmb_rx_ingress`` is checked at full size (256 words).
The RAM read data is cut, since word contents are outside the property. Words
from the free pointer up to the commit pointer belong to the consumer. One
word address, chosen by a free input, is followed through the write queue
into the RAM. The assumptions are the rules of the parser and of
``tmb_tcp_rx``: a payload runs from ``pl_first`` to ``pl_last``, the next
payload starts at least 7 cycles after it and after its verdict, a keep
verdict comes only once the write queue is empty, reads are never in
consecutive cycles and only of committed words, frees release committed
words only, and descriptors stay within their limit.

* A committed word is never written again before it is freed.
* A word leaves the committed region only through a free.
* No write reaches the RAM without a queued write of that address, and every
  queued write reaches the RAM within 4 cycles.
* The committed region never exceeds the written region, which never exceeds
  256 words.

Further assertions make the property inductive: every word in the write
queue lies outside the committed region, the queue pointers agree with its
fill count, the queue holds two words only in the cycle after a read that
followed a payload's last beat, the start of the frame being written lies
between the commit and write pointers, and the pending count equals the
queued writes of the tracked address. With them, k-induction closes at
k = 3. ``abc pdr`` and ``smtbmc yices`` did not finish within 10 minutes on
the same properties.

3.9 tmb_sess_table
------------------

The table copy is checked with four 4-bit entries, two write lanes and one
registered read port. One entry, chosen by the solver at the start and held,
is followed by a reference register that applies lane 0 and then lane 1. The
entry always equals the reference, and a read of that entry returns, in the
next cycle, the value the reference holds then, so a write in the cycle of
the read is never lost. A copy of the module whose read port lacks the write
bypass fails the proof.

3.10 Reorder slots of tmb_tcp_rx
--------------------------------

The header stage ``tmb_tcp_rx_hdr`` is proved at full size, 8 slots and 64
sessions, with its H3 decision (``tmb_tcp_rx_decide``), the drain
sequencer (``tmb_tcp_rx_drain``) and the set-aside buffer
(``tmb_tcp_rx_aside``). The removal queue and the set-aside buffer are kept
whole at their depth of 8 entries, so nothing is cut there. Descriptors, session
states, the window, control changes and ``seg_ready`` are free inputs. A
control change acts on the slots one cycle after it arrives, so the
reference below follows the control register rather than the input. The H1
read of the receive sequence table is cut, so every event sees a free
``rcv_nxt`` and the properties hold for any sequence numbers. The payload mover is replaced by its completions,
which are free under one rule: a copy or drain completion names a slot for
which such a command was pushed and has not yet completed.

A reference in ``tmb_tcp_rx_slots_props`` keeps three owners per slot, each
set and cleared by the events below.

.. list-table::
   :header-rows: 1

   * - Owner
     - Taken by
     - Given up by
   * - Session
     - ``MV_COPY`` command
     - ``MV_DRAIN`` command or release by a step of the drain sequencer,
       discard by the event that takes the session's FIN, or a control
       change of the slot's own session
   * - Mover copy
     - ``MV_COPY`` command
     - ``copy_done_valid``
   * - Mover drain
     - ``MV_DRAIN`` command
     - ``drain_done_valid``

The record of the slot (session, ``seq``, ``seq_end``, offset) is taken at the
copy command. The properties are listed below.

* A copy command names a slot with no owner.
* A drain command and a release name slots owned by the session of the
  drain sequencer, and a discard names slots owned by the session of the
  event.
* The valid, copy and drain bits of every slot equal the three reference
  owners in every cycle. A slot is therefore free exactly when it has no
  owner, and none is lost or handed out twice.
* While a slot has an owner, its record equals the one taken at its copy
  command.

A session is bound while its hole-fill event is in the held register or in
the removal queue. The same module checks the removals.

* No descriptor of a bound session is in H2, H3 or H4, and a descriptor
  re-issued from the set-aside buffer is of a session that is not bound in
  H1. A queued removal's session therefore has no descriptor in H2 to H4.
* A hole-fill event waiting in the event register names no bound session,
  and the held event and the queued removals name distinct sessions.
* A reference count of hole-fill events, raised when one moves to the held
  register or the removal queue and lowered when the held event is sent,
  equals the number of held and queued events, so no removal is lost or
  duplicated.
* A drain starts only while the drain sequencer is idle.
* A push into the removal queue names a free entry, and a pop a valid one,
  so the queue never overflows.

Further assertions in the proof top keep one event in the pipeline, carry
its session through the stages, tie the decision fields of the write-back
stage to the command it pushes, and require the slot named by the
write-back to be free for an allocation and owned by the event's session for
a discard. For the drain sequencer they require a held event of the
sequencer's session, the slots that Compare found to stay valid and the
session's own, and a step's command to name its selected slot and session.
The valid entries of the removal queue must run from its head to its tail.
The proof is a k-induction at k = 8.

Progress is outside the proof. A slot owned by its session is given up only
by a drain, a release, a discard or a control change, and the first two wait
for the peer to fill the hole below it. The mover's completions are taken as given.
In simulation the completion rule is asserted against the real mover.
The order of one session's events through the set-aside buffer and the wait
of a set-aside descriptor are not proved.

3.11 Order contexts of tmb_spec_tx
----------------------------------

``tmb_spec_ctx`` (with ``tmb_spec_adm``, ``tmb_spec_dec``, ``tmb_spec_pick``
and ``tmb_spec_end``) and the session tables ``tmb_spec_sess`` are proved
together with all 4 contexts and orders on 2 sessions. Requests, decisions,
late-field aborts and hits, the configuration, the mirrors, the descriptor
reads, the builder's grant, bind and capture signals, the MAC outcomes, the
capture completions, ``commit_ready`` and the commit write-backs are free
inputs. The credit tables are cut, because they decide only which orders are
admitted. Every session keeps epoch 0, so the proof covers one connection per
session.

The proof takes the rules below from the neighbouring units. Each is an
assertion of the checker in simulation.

.. list-table::
   :header-rows: 1

   * - Rule
     - Unit
   * - A grant names an offered or aborted context, and no other started frame
       that is not aborted is before its decision deadline
     - ``tmb_spec_build``
   * - Every started frame that is not aborted binds its sequence number 3
       cycles after its grant, on its own session, and no frame binds at any
       other time
     - ``tmb_spec_build``
   * - A commit write-back follows a commit taken, and at most 4 commits of a
       session are held before their write-back
     - ``tmb_tcp_state``
   * - While no commit of a session is held, ``snd_max`` of the mirror at a
       binding equals the end of the session's last commit
     - ``tmb_tcp_state``

The properties are listed below.

* Every context is in exactly one owner state (free, queued, offered,
  started, done) and moves only along the edges free to queued, free to
  offered (allocated and offered in one cycle), queued to offered, offered to
  started, offered to queued and started to queued one cycle after the grant
  (a change of template withdraws the frame), queued, offered or started to
  done, and done to free after its end event has been presented.
* An allocation names a free context, and an end event names a done context
  whose event has not been presented yet.
* A frame binds only when no other frame of its session is started and
  bound, which the design asserts as ``a_bind_after_deadline``. Here it
  follows from the grant rule.
* Every commit handed to ``tmb_tcp_state`` starts where the previous commit of
  its session ended (its ``seq`` equals the previous ``seq`` plus ``len``),
  so a frame aborted between two commits consumes no sequence space. The
  first commit of a session after reset starts the check.
* A change of template waits for admission at most one cycle. A waiting
  change enters in the cycle in which it waits, and an order waits in two
  cycles in a row only when a second change for it came in the first of
  them. In simulation ``a_change_waits_once`` of ``tmb_spec_adm`` asserts the
  same on the pending bits of every live context.

Further assertions in the proof top make the properties inductive: the end
event queue holds at most one event, for the context sent last, the commit
queue is a prefix with room for every context that can still commit, the
commits of a session in the queue are contiguous and end at the session's
next sequence number, its outstanding count equals queued plus held
commits, a started and bound frame carries the session's next sequence
number, two started frames overlap only in the cycle after the second
grant, when the first is at its outcome, the tags of contexts that are not
free differ, a waiting change of template belongs to a queued context, and
at most one change waits. With them, k-induction closes at k = 4.

4 Checks of the proofs
======================

Every proof was checked for vacuity by running it against a faulty copy of
its unit in the build folder, and every such run failed. The faults were a
wrong count decrement in ``tmb_fifo``, a skid register bypassed in
``tmb_skid``, a shortened chain in ``tmb_rst_sync`` (3 stages), a headroom
without the rate in ``tmb_tx_bucket``, one flipped output bit at count 7 in
``tmb_crc32_step``, a divider step of two in the timer tick base, a grant
that ignores ``busy_q``, an abort matched against the beat instead of the
open frame, an order source that yields to a host frame, a grant without
the hold-off on ``tx_start_valid`` and a pause test through the current
urgency table instead of the descriptor's PCP in ``tmb_tx_sched``, an expiry one tick early in ``tmb_timer`` (caught by the
6-cycle tick proof only), and an AND in place of one XOR tree of
``tmb_crc32_step`` at count 3 (caught by the linearity check). For the
ingress buffer, a room check that admits a 257th word and a commit one word
past the write pointer both ended UNKNOWN (induction fails, no trace within
the base depth of 3), which fails the run but gives no counterexample,
because both faults need more words than the base depth can write. The Verilator
run of the simulation form failed on the ``tmb_skid`` and timer tick base
faults.

For the reorder slots, the header stage as first written failed with a trace
of 7 cycles: a control change for one session cleared the valid bit of a
slot that was being allocated to another session in the same cycle, because
the slot's stale record named the first session. The design now clears only
valid slots. A slot allocation that ignores a pending drain ended UNKNOWN.
Six faulty copies of the removals ended UNKNOWN: a descriptor of a bound
session not set aside, a set-aside descriptor re-issued while its session is
bound, a push into a full removal queue, a queue head taken while the held
register is full, a hand-off past a waiting queue and a queue head that
leaves without filling the held register. A bounded run of 26 cycles on the
first failed at step 16. A queue head stopped by a control
change that starts a drain all the same is not caught, because the change
has already discarded the session's slots and the session, still bound, can
store no new ones.
For the order contexts, three faulty copies ended UNKNOWN: the next sequence
number not advanced by a committed outcome, a context released before its
end event, and a binding that takes ``snd_max`` while commits of the session
wait for write-back. A bounded run of 22 cycles on the first of them failed
with a trace of 15 cycles, in which the session's next sequence number no
longer matched the end of its last queued commit.

5 Running
=========

``make formal`` runs ``scripts/run_formal.sh``, which runs every ``.sby``
file under ``formal/`` and each of its tasks into the build folder, prints one
line per proof with its mode, depth, engine, time and result, and ends with
the counts passed and failed. ``FORMAL_JOBS`` proofs run at once (2 by
default). The simulation form runs with the unit tests
(``dv/unit/formal_props``).
