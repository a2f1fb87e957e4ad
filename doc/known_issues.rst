=====================================
Tombolo-TOE Known Issues
=====================================

1 Failing tests
===============

A test of ``make test`` that fails on the current design is named in
``dv/tests/known_failures.list``, alone or with its seed, so that ``make
test`` reports it without failing, and is listed here with its reason. The
soak seeds of ``make perf`` run outside ``make test`` and are listed here
only. No test fails at present. The long soak passes seeds 101 to 172 with
``+known_issues=1`` (``doc/verification/soak.rst`` section 1.5). Seeds 132
and 140 (an order answered WINDOW where the model answered ACCEPTED) and
142 and 145 (an order answered ACCEPTED where the model expected
NO_CONTEXT) failed on limits of the soak's model, which were fixed (section
4, expiry next to a third duplicate ACK, and ``doc/verification/soak.rst``
section 1.4).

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
     - Not met. Setup slack is read at WC after placement and
       ``repair_design`` (``make synth-unit``, ``doc/timing.rst`` section 7).
       tmb_tag, tmb_tx_sched, tmb_mac, tmb_rx_parse, tmb_host, tmb_timer
       (+453.4 ps, 0d15a2c), tmb_ctl_proto (+369.7 ps, 1c2e3e1) and
       tmb_tcp_rx (+255.6 ps, 0a43556) meet as whole units. The three
       largest units do not place within a session here (tmb_spec_tx
       stopped in the power grid step with PDN-0179 at 257,085 instances),
       so they were timed submodule by submodule through the wrappers of
       ``syn/wrap``, with the other submodules stood in by registers and
       the RAM macros outside. Paths that cross between two wrappers are
       timed only to those registers, and no whole-unit figure exists for
       these three units. The submodules that fail are listed below with
       their best figure.

       * tmb_spec_tx contexts (``UNIT=tmb_spec_ctx_wrap``): -1,520.4 ps on
         66893fb (-2,941.3 ps on 74eaef3), from ``pause_prio`` through the
         pick to the builder load, an in-to-out path of the wrapper with
         about 958 ps of logic. reg2reg -231.3 ps (the admission's session
         through the reservation adders), in2reg -803.3 ps, reg2out
         -499.9 ps, 134,991 cells (190,141 on 74eaef3). The register-file session
         copies removed the wide selects behind the request and decision
         ports. The cycle-1 credit and rcv_nxt selects and the one-hot
         reservation session came after that run and are not timed. The
         direct path from ``ord_fld`` to spec_abort was shortened (deadline
         bits formed from registers) and not measured alone.
       * tmb_spec_tx frame builder (``UNIT=tmb_spec_build_wrap``, 74eaef3):
         -813.6 ps, only on its two paths without a register (spec_abort to
         ``can_load`` and ``spec_ready`` to the grant). From 66893fb the
         builder exports registered state only and tmb_spec_ctx forms both
         signals, so these paths no longer pass through the builder. The
         builder has not been timed since. The template store meets
         (+128.1 ps, 94fb281).
       * tmb_retx_buf session table copies (``UNIT=tmb_retx_tables_wrap``,
         8296ab1): -1,347.5 ps, from ``req.session`` through a chain of 29
         buffers into the read registers of the request's records. The
         reader and builder together (+124.6 ps, 654ec68) and the capture
         (+551.2 ps) meet.
       * tmb_tcp_state issue stage (``UNIT=tmb_tcp_issue_wrap``, cb1a1f6):
         -172.6 ps, only on paths from the wrapper input ``mirror_wr``,
         which is a write-back flop of the pipeline in the unit (reasoned
         to leave about +689 ps there, not measured as one path). The
         pipeline (+172.4 ps, f63ae4a) and control-segment source
         (+79.3 ps, fecc5bc) meet.

       Paths between units were timed only on an earlier RTL, and only
       between the units that had a timing model.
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
     - Passed by tmb_mac on commit 0d15a2c (``make pnr UNIT=tmb_mac``:
       31,759 cells, 13,401 nets, every net routed, no DRC violation, setup
       +174.3 ps at WC and +616.7 ps at BC, hold +26.1 ps at WC and +11.9 ps
       at BC, every timed port with both delays, 42 minutes), by tmb_tag on
       the same commit (``make pnr UNIT=tmb_tag``: 4,898 cells, setup
       +416.6 ps and hold +3.9 ps at WC, hold +11.3 ps at BC, every timed
       port with both delays, 4 minutes) and by tmb_tx_sched on commit
       034c6cc (19,627 cells, setup +429.3 ps and hold +17.4 ps at WC, hold
       +10.7 ps at BC, 47 minutes), which was run before the port delay
       check was added. The layout of tmb_timer on 0d15a2c was stopped in
       the detailed router for lack of time, after global routing without
       overflow, so it has no result. tmb_ctl_proto (70,565 cells after ``repair_design``),
       whose run in an earlier session did not finish, and the six units
       past 40,000 cells after synthesis are not laid out, because units
       past about 60,000 cells do not place and route on the build machines
       and there is no reduced-size build (row above). Figures are in
       ``doc/timing.rst`` section 7.6.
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
   * - Destination Unreachable for an incomplete source route
     - An echo request whose single source route is incomplete is not
       answered (interface section 11.4.6). Requirements for Internet Hosts
       -- Communication Layers (RFC 1122) section 3.3.5 asks a host that does
       not forward it to send Destination Unreachable with code 5 (Source
       Route Failed). The block sends no ICMP error messages.

4 Weaknesses
============

Weaknesses found by a test, a model, a review or by reasoning are listed
below with their effect.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Weakness
     - Effect
   * - Fast retransmit near the limit
     - The 32 cycles of the requirement are met with one cycle to spare for
       a full-size segment (``tcp_fast_retransmit_full``, 31 cycles) and two
       for a 512-byte range (``tcp_fast_retransmit`` and
       ``tcp_fast_retransmit_loaded``, 30 cycles). The scheduler picks the
       source of an idle port one cycle ahead, so a retransmission on an idle
       port starts one cycle after its offer, and a capture collision in the
       retransmit buffer adds a cycle. The loaded case is measured with a
       512-byte range only, and a third duplicate ACK queued behind a backlog
       of descriptors in tmb_tcp_rx arrives later (descriptor interval of
       tmb_tcp_rx).
   * - Head register of tmb_fifo in synthesis
     - Yosys merges the head register of tmb_fifo into the storage array as
       the read register of a memory and maps it onto the read address, so
       the output of every tmb_fifo leaves an entry mux behind an address
       flop in the netlist, not a flop (found in the placed run of
       tmb_rx_parse, whose descriptor queue now has its own head flop).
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
     - Admission refused the pinned session with RING for two cycles each
       time a retransmit pin was set or moved. Interface section 10.4.2 now
       states that a pin changes no admission answer by itself, and
       tcp_soak 3 passes. The soak still takes a RING answer within 3,000
       cycles of a retransmission of the session, so it would not catch the
       refusal coming back.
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
       request of its own. A gratuitous ARP (target IP equal to the sender
       IP) goes to the host by the dispatch rule of interface section
       12.3.2, so a next hop that announces a new MAC that way is learned
       only at the next refresh (ARP_REFRESH).
   * - ARP cache keyed by address
     - The cache is keyed by next-hop address alone. Its requests carry the
       tags of the session that took the entry, and two sessions that reach
       one overlapping address over different VLANs share one entry, so one
       of them is sent the MAC learned on the other VLAN (review finding
       TS-14).
   * - ARP refresh by broadcast
     - A refresh is a broadcast request like the first one, where
       Requirements for Internet Hosts -- Communication Layers (RFC 1122)
       section 2.3.2.1 suggests a unicast poll of the cached address.
   * - Expired ARP entry in use
     - When every refresh of an entry in use goes unanswered, the entry
       expires and its sessions keep their last MAC. A later change of that
       next hop's MAC reaches them only after they are opened again.
   * - ARP resolution at the top level
     - The soak opens up to 12 sessions in ARP mode and answers every
       request, but no host changes its MAC during a run, so the rewrite of
       PEER_MAC in bound sessions (interface section 11.3.5) is checked only
       by the ARP tests.
   * - Timeouts in the soak's model
     - The model learns a retransmission timeout only when its frame
       leaves. The interface specification bounds neither the cycles from
       an expiry to its retransmission on XGMII TX nor the order in which an
       expiry and a duplicate ACK that ends on XGMII RX shortly before it
       are taken. In the long runs the engine treated a duplicate ACK that
       ended 104 to 118 cycles before a timeout retransmission, on an idle
       link, as if it came after the expiry's clear of the duplicate-ACK
       count, and the soak counts such duplicate ACKs within 128 cycles. A
       fast or partial-ACK retransmission whose frame is held for RTO_MIN
       or longer, for example behind a long pause of its priority, is taken
       as a timeout.
   * - Expiry next to a third duplicate ACK
     - When an RTO expiry and a third duplicate ACK of one session meet
       within a few hundred cycles, or the fast retransmission waits on the
       link until the expiry, one retransmission leaves, and the wire does
       not tell which of the two asked for it (in an earlier run of
       tcp_soak 103 a trace inside tmb_tcp_state showed the expiry 17 cycles
       ahead of the duplicate ACK). The same holds for an expiry
       whose request waits for the channel until a new ACK has moved
       snd_una, so that its frame starts at the new snd_una sooner than
       RTO_MIN after that ACK (interface section 10.4.4). The soak's model
       takes the request and keeps the expiry as a second reading, which it
       takes when a later admission answer or WINDOW end shows it
       (``doc/verification/soak.rst`` section 1.4). tcp_soak 140 (third
       duplicate ACK 93 cycles before the retransmission) and 132 (frame
       213 cycles after a new ACK) of the long soak needed it. A case that
       no later answer shows can still leave the model with the wrong
       congestion state until both readings agree again.
   * - Ingress drops in the soak's model
     - The specification gives no cycle from a segment on XGMII RX to its
       RX_INGRESS_DROP pulse, so the soak takes a pulse up to 64 cycles
       after the segment and places a drop by the counter read over APB
       (``doc/verification/soak.rst`` section 1.4). A drop among several
       segments that ended within that time is placed on the segments with
       payload when their number matches, and is otherwise left unplaced and
       counted in the summary, and the ACK check of its sessions then takes
       any value from the rcv_nxt before those segments. Ingress drops occur
       only with ``+rxp_stall=1``, which no seed of ``make test`` or
       ``make perf`` uses.
   * - Peer resend in the stimulus phase
     - In the stimulus phase the peer model resends its whole
       unacknowledged stream after each silence of its resend time. With
       many sessions behind, these resends queue before XGMII RX for longer
       than that time and are queued again before the first copies have
       left, and the drain that follows ran out of cycles with seeds 110,
       135, 137 and 146 on an earlier build (they pass on the current
       design, whose timing takes them onto other paths). In
       the drain the peer paces its resends (one segment, then two per ACK)
       and holds them while more than 16 frames wait. The same pacing in the
       stimulus phase let tcp_soak 110, 135, 137 and 146 pass, but it moves
       every seed onto another path, on which seeds 104, 105, 109, 111, 125
       and 136 failed (order-frame ACKs below the model's after reorder
       drops, and admission PAUSED where NO_CONTEXT was expected), so it was
       not kept.
   * - Opens in ARP mode
     - One lookup runs at a time, so a burst of ARP-mode opens is taken at
       one per eight cycles or so.
   * - Descriptor queue under a stalled TCB
     - When tmb_tcp_state holds ``seg_ready`` low for long, tmb_rx_parse
       drops session frames once its 8-entry descriptor queue is full. This
       is intended and not tested.
   * - Reorder model in the top-level tests
     - Once all eight reorder slots are taken, the receive tests compare the
       payload stream with the peer's stream only and skip the ACK-timing
       rules, and say so in their logs.
   * - Timer expiries due at once
     - The delivery queue of tmb_timer gives one expiry a cycle, so 320
       timers due at once take at least 320 cycles.
   * - Pipeline model of tmb_tcp_state
     - ``model/tmb_pipeline.m`` models the ring credit of a write-back that
       meets a requested retransmission, but not the input registers of
       segments, commits and expiries or the registered ``spec_busy`` added
       for timing. Its hazard rules are unchanged by them.
   * - FIN after the last order
     - ``spec_busy`` is registered in tmb_tcp_state before the FIN pick. The
       FIN is safe because its write-back comes at least 7 cycles after the
       CLOSE write-back that ends admission. No assertion checks this.
   * - Paths between units
     - Some paths run combinationally from one unit's input to its output
       and fail the unit port budget by construction: the read ports between
       tmb_host and the two mirror owners, the direct abort path and the
       checksum patch sum from tmb_spec_tx into the scheduler. Lane 1 of the
       receive-mirror write-back left this list when tmb_tcp_rx began to
       register ``rx_ctl``. They are timed only in the top-level
       run with the units' timing models, on an earlier RTL, which lacks the
       five large units. The checksum patch of an order beat is budgeted
       60% of the period in tmb_spec_tx (its wrapper port ``spec_patch``
       carries a 40% output delay in ``syn/constraint.sdc``), while
       tmb_tx_sched is timed with the usual 60% input delay on its beat
       port, so the wiring between the two is covered only if the
       scheduler's lane mux takes less than its 40% share.
   * - Recovery after a timeout
     - An RTO expiry retransmits one SMSS from ``snd_una``, a new ACK
       outside fast recovery asks for no further retransmission, and the
       backed-off RTO stays until the next RTT sample (interface sections
       10.4.3, 10.4.4 and 10.5.3). A session that lost several segments
       therefore recovers one SMSS per backed-off RTO, up to RTO_MAX
       (2,560,000 cycles) each, where stacks following Computing TCP's
       Retransmission Timer (RFC 6298) and TCP Congestion Control
       (RFC 5681) slow-start through the rest of the flight. Seen in the
       drains of the long soak (seeds 132 and 149 needed 7,993,062 and
       7,734,269 drain cycles).
   * - Control beats and the scheduler's ready
     - The output register of the control-segment source of tmb_tcp_state
       reloads on the last beat of a frame without looking at
       ``ctrl_ready``, so it relies on tmb_tx_sched never dropping ready
       inside a granted frame. The assertion ``a_ready_held`` checks that
       rule in every simulation. A scheduler that broke it would lose
       control beats without an error.
   * - Steps of the echo route
     - The steps of tmb_icmp_route have no load enables. Their results are
       right because two replies are committed at least 8 cycles apart and
       the slot view holds still from the first step to the last. The
       spacing is asserted (``a_start_spacing``, ``a_writes_apart``), the
       stability of the view is not.
   * - Tick count of echo timestamps
     - Interface section 11.4.5 places the timer tick count ``ts_now`` in
       an echo reply's Timestamp but does not say where the count starts or
       how it lines up with the tick, so the top-level tests take their
       reference from the TSval of a SYN and accept either of two
       consecutive counts.
   * - Reversed routes in the ctl_proto unit bench
     - The random option lists of tb_ctl_proto must reverse at least 15
       routes per run, where 30 were asked before the generator changed
       (seed 11 now gives 21). The default seed gives 30.
   * - Checks of a routed unit
     - ``scripts/pnr_report.py`` does not read the antenna report or the
       slew and capacitance checks of the final step. The antenna logs of
       tmb_mac and tmb_tag are empty and the final report of tmb_mac shows
       no slew or capacitance violation. tmb_tag was not checked for the
       latter. Its hold slack at WC is +3.9 ps. ``PNR_UNITS`` in
       ``syn/Makefile`` still names tmb_ctl_proto, whose layout does not
       finish here, and leaves out tmb_timer.
   * - Untimed ports of tmb_mac
     - In the routed tmb_mac, ``tx_valid`` is read only by assertions, 79
       bits of ``tx_beat`` and ``tx_start`` are not read, and 103 output
       bits of ``macctl_beat``, ``macctl_desc`` and ``stat_out`` have no
       timed path, so they are constants or unused after synthesis. They
       were not examined.
   * - Mutants
     - Two survivors (M010, M011) are waived as equivalent by argument. eqy
       was tried and is not a usable check for them, because its register
       matching ignores reset values. A SymbiYosys miter of M011 passed BMC to
       depth 12 and was undecided by PDR after 20 minutes.
   * - Message model size
     - ``model/tmb_commit.m`` with three orders per session does not finish
       in 300 s, so ``make model`` also checks a copy with a ring and window
       of one unit, which is the smallest size that shows the pin case.
   * - Pick of an order offer one cycle ahead
     - The scheduler picks the source of an idle port one cycle ahead and
       takes an order offer as fixed unless an abort arrives. tmb_spec_tx
       withdraws an offered order on STALE, CLOSED, WINDOW or a change of
       template. tmb_spec_tx raises the abort a cycle before it withdraws
       the offer, and the scheduler's assertion a_hold_valid, which allows a
       withdrawal only after an abort, held in every unit and top-level test
       (test_tx_offer_aborts and test_tx_change_sweep among them). No proof
       covers a withdrawal that meets the pick.
   * - Request beside a waiting change of template
     - A request transferred in the cycle in which a waiting change of
       template enters admission is refused with CHANGE (interface sections
       3.2 and 3.5), so a strategy that streams requests loses one request
       for each change that met a request. The flood case of tb_spec_tx and
       test_tx_change_busy send untagged frames only.
   * - Grant behind a frame
     - The specification gives the grant of an order that waits behind a
       frame only through the /S/ placement of sections 5.2.1 and 5.2.2.
       test_tx_start_behind checks that placement behind an order frame, an
       order frame aborted by a decision, a retransmission, an ACK and an
       echo reply. The order model's offer
       cycle does not cover a frame ahead that is withdrawn (STALE, CLOSED,
       WINDOW, or a change of template in its grant cycle or the next).
   * - Echo reply latency at the ports
     - Interface section 11.6 bounds the offer of a reply at 16 cycles after
       the request's last beat on ``ctl_rx``, and its /S/ on XGMII TX at 48
       cycles after the request's /T/ on XGMII RX. The unit testbench checks
       the first bound (15 cycles at most over 208 replies). The top-level
       tests check the second on an idle port only (ctl_reply_latency and
       the Record Route and Timestamp tests, 39 cycles at most), not behind
       another frame.
   * - Second Record Route or Timestamp
     - Only the first Record Route and the first Timestamp option of an echo
       request are updated and returned. A second one of either type becomes
       No Operation in the reply (interface section 11.4.2), although
       Requirements for Internet Hosts -- Communication Layers (RFC 1122)
       section 3.2.2.6 asks for the options without truncation.
   * - Size of the echo route logic
     - tmb_ctl_proto has 70,565 cells after ``repair_design`` (``make
       synth-unit UNIT=tmb_ctl_proto`` on 1c2e3e1, +369.7 ps), against
       63,299 before the option bytes were edited in the reply slots. The
       route pipeline holds no copy of the option bytes, and its flops fell
       from about 3,800 to 1,817, but its cells rose from 25,957 to 31,014
       because the Record Route and Timestamp updates were added in the same
       change. In a generic Yosys synthesis of tmb_icmp_route alone those
       updates take about 11,300 of its 30,100 gates, and the parallel walk
       of each option chunk from all eight entry bytes about 4,800.
   * - Local address in a source route
     - An address of a reversed route equal to LOCAL_IP is copied as
       received and not removed. Interface section 11.4 states it. Whether
       Requirements for Internet Hosts -- Communication Layers (RFC 1122)
       section 3.2.1.8 asks for its removal was not checked.
   * - Timer checker window
     - The timer property checker counts an expiry that can be either the
       late expiry of a replaced deadline or the expiry of the new one as
       the late one, and then allows the new deadline once more within its
       bound. In that window its delivery and exactly-once checks are weaker.
       The bursts of the property bench did not catch the old hold of the
       timer hand, which only tb_timer's case catches.
   * - Margins of tmb_host
     - tmb_host meets timing at WC with +38.7 ps (``glb_cfg`` to its output
       ports) and +71.6 ps (``sess_ev`` into the event queue), after
       placement and ``repair_design`` only, not routed.
   * - Descriptor interval of tmb_tcp_rx
     - A descriptor takes 6 cycles where it took 5 (review entry TS-19), so
       a third duplicate ACK queued behind a backlog of descriptors reaches
       tmb_tcp_state a cycle later for each descriptor ahead of it. The fast
       retransmit tests measure an idle receive path.
   * - Held retransmissions in the soak
     - The soak takes a fast or partial-ACK retransmission that was held for
       RTO_MIN or longer (for example behind a long pause) as a timeout.
       With ``+rxp_stall=1`` some ingress drops cannot be placed on one
       segment (6 of 152 in a run of seed 201), and seed 202 failed on the
       TSecr of order tag 5 (742 on the wire, 755 in the model), not
       analysed.
