=====================================
Tombolo-TOE Known Issues
=====================================

1 Failing tests
===============

The tests below fail on the current design. Each is named in
``dv/tests/known_failures.list``, alone or with its seed, so that
``make test`` reports it without failing.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - test_tx_window_turn 1
     - With a peer window that exactly covers order A and order B of one
       session, B ends WINDOW with nothing on the wire when the frame ahead
       of it is requested 16 or 17 cycles after A, so that B's turn meets
       the write-back of A's outcome. A request of B in one cycle near that
       write-back is refused WINDOW. Interface sections 3.2 and 3.6 give
       WINDOW only when the credit less reservations is negative, and here
       it is exactly 0. This is the one-cycle double count listed under
       weaknesses as the window check of a queued order at its turn.
   * - tcp_soak 3
     - Session 59 is refused RING for a request in cycle 184,350, 27 cycles
       before its timeout retransmission of 121 bytes leaves, where the
       order model expects ACCEPTED. This is the refusal at a pin move
       listed under weaknesses.

2 Missed or unmeasured targets
==============================

Each target of the requirements that is not met, or that was not measured,
is listed below with its best figure.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Best figure and reason
   * - Timing at 390.625 MHz on ASAP7
     - Not met. Setup slack at WC after placement and ``repair_design``
       (``make synth-unit``, RTL with the narrow table write-back ports) is
       negative in tmb_tcp_rx (-1,749.8 ps), tmb_tx_sched (-1,182.4 ps),
       tmb_mac (-172.1 ps) and tmb_rx_parse (-90.5 ps). The worst paths of
       tmb_tcp_rx and tmb_tx_sched run combinationally from an input to an
       output (``rx_ctl`` to ``rxm_wr``, ``pause_prio`` to the scheduler's
       ready outputs), which the port budget does not allow. Input-to-register
       paths fail by up to 661 ps in tmb_tcp_rx (``rx_ctl`` through the write
       bypass of the receive table), 172 ps in tmb_mac and 19 ps in
       tmb_tx_sched, and a flop of the descriptor FIFO of tmb_rx_parse
       reaches ``rxd`` 91 ps late. tmb_spec_tx was timed once with narrow
       ports, on an intermediate RTL before its last load-path change, at
       -4,673 ps (-4,068 ps register to register): its session index drives
       the 64:1 select of the session record in the frame builder with about
       15,000 loads, buffered as a chain of about 30 cells. tmb_retx_buf,
       tmb_tcp_state and tmb_host were not timed on this RTL, because a
       placement of 120,000 to 320,000 cells does not finish within a
       session here. On the RTL before the
       write-back change they had 11,000 to 25,600 input port bits of
       per-session tables and their runs were stopped in the floorplan stage
       or after synthesis. Paths between units were timed only on that
       earlier RTL, and only between the units that had a timing model.
       Figures are in ``doc/timing.rst``.
   * - Timing steps of ``make synth`` on the current RTL
     - Not run. On commit 85236bc the synthesis steps of ``make synth``
       finished (1,133,840 cells in one run of tmb_top, and 1,129,505 cells
       as the sum of the units and the glue), but the unit timing runs and
       the top-level timing were not started, for lack of time.
   * - Reduced-size layout
     - ``SESSIONS`` is a package constant (64), so no unit has a
       reduced-size parameter, and units past about 60,000 cells cannot be
       laid out on the build machines at full size.
   * - ``make pnr`` (routed layout, both corners)
     - Passed by tmb_tag only, on the RTL before the table write-back change
       (``make pnr UNIT=tmb_tag``: every net routed, no DRC violation, setup
       +391.4 ps and hold +5.3 ps at WC). The first
       run stopped in clock tree synthesis at the resizer's buffer limit
       while fixing hold at the inputs, after which the minimum port delays
       and the hold uncertainty were revised. The runs of tmb_ctl_proto and
       tmb_mac had not finished when these documents were written, and
       tmb_tx_sched, whose setup slack is negative before layout, was not
       started. Units past about 60,000 cells are not laid out.
   * - Gate-level test of the synthesized netlist from X in Icarus
     - Passed on the netlists of commit 85236bc (``make gate``, 140
       checks). The Icarus compile of the 1,129,505 cells needs 14.2 GB.
   * - Progress of the reorder slots
     - ``make formal`` proves that no reorder slot of tmb_tcp_rx is lost or
       handed out twice, but not that an owned slot is drained within a
       bound. That depends on the peer filling the hole and on the mover's
       completions, and is checked only in simulation.
   * - Scope of the order context proof
     - The proof of tmb_spec_tx covers orders on 2 sessions with one
       connection each (no change of epoch). It takes four rules of
       tmb_spec_build and tmb_tcp_state as given (grant spacing, the bind 3
       cycles after the grant, at most 4 commits of a session held before
       write-back, and ``snd_max`` at a binding). These are asserted in every
       simulation but not proved.
   * - Formal proof of the timer
     - That an expiry is never early and never comes twice for one arm is
       proved bounded (20 cycles at a tick of 6, 17 cycles at a tick of 2).
       That a reached deadline is delivered within a bound is checked only
       in simulation (282 cycles at full size), because the proof depth
       needed doubles the solver time with each cycle. An unbounded proof
       by k-induction needs invariants that place each armed deadline in the
       wheel, the scan copy, the visit pipeline or the expiry queue, and
       these are not written.

3 Features not built
====================

The parts of the requirements and plan that are not built are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State

4 Weaknesses
============

Weaknesses found by a test, a model, a review or by reasoning are listed
below with their effect.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Weakness
     - Effect
   * - Change of template that meets a request
     - A change that arrives with a request in the same cycle waits for the
       next cycle without a request, so a request on every cycle holds it
       without bound. A field for the order while it waits ends the order
       (TEMPLATE), as interface section 3.5 states.
   * - Window check of a queued order at its turn
     - A commit's snd_max write-back reaches the unit one cycle before its
       commit_wb, so a session's window credit less reservations can read
       negative for one cycle. A queued order of that session whose turn
       comes in that cycle ends WINDOW although its window covers it.
       Offered orders need two negative cycles and are not affected. A
       request of the session in that cycle is refused WINDOW the same way.
       test_tx_window_turn shows both (section 1).
   * - Slack of the soak's model
     - The specification gives no cycle count from a peer segment on XGMII
       RX to the admission credit or to the ACK and TSecr of an order
       frame, so the soak accepts any value the model held within 256
       cycles (``doc/verification/soak.rst``). An order frame was seen
       carrying the TSval of a segment whose FCS had not yet arrived, with
       the ACK from before that segment. A bad-FCS segment did not move
       TSecr (tcp_ts_recent_bad_fcs).
   * - ACK rules in the soak
     - The soak does not check the timing of each ACK the engine owes,
       because pause frames hold ACKs for long times. The receive tests
       check it.
   * - Refusal when a pin moves
     - Admission refuses the pinned session with RING for two cycles each
       time a retransmit pin is set or moved, and tmb_tcp_state counts ring
       space conservatively for two cycles after it accepts a retransmit
       request. This refuses early and never over-admits, and it fails
       tcp_soak 3 (section 1).
   * - Duplicate-ACK count
     - The pending duplicate-ACK count of a session saturates at 15, so a
       16th queued duplicate ACK is not sent. The interface specification
       states the drop and tb_tcp_state tests it. The peer's fast recovery
       then inflates its window by fewer segments than it has sent.
   * - Keepalive probes
     - The interface specification sets no limit on unanswered keepalive
       probes, and the engine probes an idle peer for ever without a reset.
       It does not say either whether the SYN-ACK starts the first idle
       period (tcp_keepalive_probes times it from the SYN).
   * - Control frames queued across a reset of the session
     - After a RESET command while control frames are held by the scheduler,
       the held ACKs and the RST leave with the old local port and sequence
       numbers, as the interface specification states, and the reopen waits
       until they have left. A scheduler that holds CTRL for long (a pause of
       its priority) therefore delays the reopen and, because one open runs
       at a time, every later command. A retransmission of the session
       holds the reopen the same way until its frame has left tmb_retx_buf.
   * - Retransmit length
     - A retransmission carries at most 1460 bytes (1448 with timestamps).
   * - Priority of ARP and ICMP replies
     - A reply keeps the VLAN tags of its request, PCP and DEI included, and
       is sent with no tag added, so the urgency table does not set the
       priority of a tagged reply and the DSCP of a tagged ICMP reply is not
       rewritten.
   * - ARP cache fill
     - Only the answer to a request of the block, or a frame from a next hop
       already in the cache, fills an entry. A request from an unknown host
       adds nothing, so a peer that asks first still costs the block one
       request of its own.
   * - ARP requests on one VLAN
     - The cache is keyed by next-hop address alone. Its requests carry the
       tags of the session that took the entry, so two sessions that reach
       one next hop over different VLANs share the first one's VLAN.
   * - ARP refresh by broadcast
     - A refresh is a broadcast request like the first one, where
       Requirements for Internet Hosts -- Communication Layers (RFC 1122)
       section 2.3.2.1 suggests a unicast poll of the cached address.
   * - Expired ARP entry in use
     - When every refresh of an entry in use goes unanswered, the entry
       expires and its sessions keep their last MAC. A later change of that
       next hop's MAC reaches them only after they are opened again.
   * - ARP resolution at the top level
     - ARP resolution is checked by the unit benches of tmb_ctl_proto and
       tmb_host. The top-level lists hold no ARP-mode test yet, so the
       coverage figures of those two units do not include it.
   * - Opens in ARP mode
     - One lookup runs at a time, so a burst of ARP-mode opens is taken at
       one per eight cycles or so.
   * - Source route in an echo request
     - An echo request with a Loose or Strict Source Route option is answered
       without the reversed route that Requirements for Internet Hosts --
       Communication Layers (RFC 1122) section 3.2.2.6 requires,
       because the reply carries no IP options. Record Route and Timestamp
       are not updated either.
   * - Descriptor queue under a stalled TCB
     - When tmb_tcp_state holds ``seg_ready`` low for long, tmb_rx_parse
       drops session frames once its 8-entry descriptor queue is full. This
       is intended and not tested.
   * - Reorder model in the top-level tests
     - Once all eight reorder slots are taken, the receive tests compare the
       payload stream with the peer's stream only and skip the ACK-timing
       rules, and say so in their logs.
   * - File length
     - tmb_tcp_state.sv and tmb_spec_ctx.sv hold about 650 and 630
       non-blank lines before their assertions, ports included, a little
       past the split limit of about 600 lines of logic.
   * - Timer hand held by arms
     - An arm of the session the hand is about to read holds the hand for
       one cycle, so arms of that session on every cycle would stop the
       wheel. Found by reading the RTL, not by a test. The delivery queue
       gives one expiry a cycle, so 320 timers due at once take at least
       320 cycles.
   * - Pipeline model of tmb_tcp_state
     - ``model/tmb_pipeline.m`` does not include the input registers of
       segments, commits and expiries or the registered ``spec_busy`` added
       for timing. Its hazard rules are unchanged, but the model was not run
       again on them.
   * - FIN after the last order
     - ``spec_busy`` is registered in tmb_tcp_state before the FIN pick. The
       FIN is safe because its write-back comes at least 7 cycles after the
       CLOSE write-back that ends admission. No assertion checks this.
   * - Paths between units
     - Some paths run combinationally from one unit's input to its output
       and fail the unit port budget by construction: the ready outputs of
       tmb_tx_sched, the read ports between tmb_host and the two mirror
       owners, lane 1 of the receive-mirror write-back, the direct abort path
       and the checksum patch sum from tmb_spec_tx into the scheduler. They
       are timed only in the top-level run with the units' timing models,
       which lacks the five large units.
   * - Three header builders
     - tmb_spec_tx, tmb_retx_buf and tmb_tcp_state each form the Ethernet,
       IPv4 and TCP header of their frames and its checksums in their own
       code. A shared header package would remove the repetition.
   * - Mutants
     - Two survivors (M010, M011) are waived as equivalent by argument. eqy
       was tried and is not a usable check for them, because its register
       matching ignores reset values. A SymbiYosys miter of M011 passed BMC to
       depth 12 and was undecided by PDR after 20 minutes.
   * - slang warnings
     - ``make lint`` runs slang with ``-Wextra``. Its stricter sign-compare
       and sign-conversion warnings are not addressed.
   * - Message model size
     - ``model/tmb_commit.m`` with three orders per session does not finish
       in 300 s, so ``make model`` also checks a copy with a ring and window
       of one unit, which is the smallest size that shows the pin case.
