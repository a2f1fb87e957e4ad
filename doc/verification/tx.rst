=====================================
Tombolo-TOE Transmit Test Plan
=====================================

1 Testbench
===========

The transmit tests run in the top-level C++ testbench described in
``dv/tb/README.rst``. Each test builds a ``TxBench``, which holds the APB
master, the XGMII transmit monitor and receive driver, the pcapng writers of
both directions, the order-port driver and the reference model of the order
port (``model_order``). The bench also acts as the peer of every session. It
answers the engine's SYN with a SYN-ACK, offers timestamps when the session
does, and acknowledges order data a fixed number of cycles after each frame.

The model is written from the interface specification, sections 3 and 6. It
predicts for every request the admission code, and for every admitted order
the frame bytes before and after tagging, the field and decision deadlines,
the end code, the sequence number and the XGMII beat that must carry /E/. It
takes from the wire only what the engine chooses by itself: the local port
and initial sequence number from the SYN, the lane of /S/, and the TSval of
timestamped frames. Decisions are judged against the decision deadline
D = S + 2 + floor(L/8), which does not depend on the lane of /S/. The lane
sets only the cycle F of the first FCS byte, F = S + 3 + floor((L + 4*lane4)/8),
and a frame without a commit by D carries /E/ in cycle F. Every committed
frame is compared byte for byte with the model and must carry a good FCS
(zlib crc32) with its first FCS byte in cycle F. Every aborted frame must carry /E/ in the beat the model names, a bad FCS
and /T/, and the bytes before /E/ must match the model. The peer checks that
committed sequence space is contiguous per session.

Every test writes ``pcap/TEST.SEED.tx.pcapng`` and ``pcap/TEST.SEED.rx.pcapng``
in the run folder and ends by running ``scripts/check_pcaps.sh`` on both. The
script removes frames marked as aborted or in error and fails on any bad FCS,
IP or TCP checksum, or lost-segment or out-of-order flag that the test did not
cause. The XGMII monitor checks every gap against G of the gap rule of
interface section 5.2.2, with its own deficit idle count kept from reset,
and records an error for a gap below G.

2 Tests
=======

The tests and what each checks are listed below. Each runs with the seeds in
``dv/tests/tx.list``, except the tests whose names begin with ``cfg_``,
``spec_``, ``reset_`` or ``apb_``, which are listed in ``dv/tests/cfg.list``.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - test_tx_latency
     - Request to /S/ on an idle port (target request_to_start, at most 4
       cycles). Abort accepted mid-frame and at the decision deadline to /E/
       (target abort_to_error, at most 1 beat)
   * - test_tx_silent
     - No decision, and a commit one cycle after D, end SILENT with /E/ in
       cycle F and a bad FCS. The next committed
       order takes the sequence number they left
   * - test_tx_late_field
     - In-time and compensation templates with three fields at their last
       accepted cycle, fields before the start, a field sent twice, each
       field one cycle late (LATE_FIELD), and a field and an abort in one
       cycle
   * - test_tx_late_field_ts
     - The same deadlines shifted by the 12-byte timestamp option
   * - test_tx_change
     - On an idle port a change at S or S+1 withdraws the frame before /S/,
       the start is reported a second time and the order commits with the
       17-byte template, and a change at S+2 or S+3 ends it TEMPLATE with
       /E/. Behind a streaming frame of the same session the queued order
       takes a change to a shorter template and commits with the new
       length, a change to the compensation template discards the field
       sent before it and keeps the field sent two cycles after it, and a
       change to a retracted template ends the order TEMPLATE before its
       start
   * - test_tx_change_sweep
     - Untagged, 802.1Q and 802.1ad sessions. A 128-byte order changes to
       the in-time (96 bytes) or the compensation template (120 bytes) in
       one cycle from S to S+8 on an idle port, and from its request to
       about S+10 behind two 182-byte frames, with two fields of the new
       template at their deadlines. Up to S+1 the change must be taken (a
       second start when it came at S or later) and the frame must commit
       with the new template's bytes, lengths and checksums, later it ends
       TEMPLATE with /E/
   * - test_tx_change_refused
     - Changes that fail the second admission: to a 128-byte template
       against a 100-byte peer window and to a retracted template, from S
       to S+3 on an idle port and while queued, and while the order's
       priority is paused by 802.1Qbb. Each ends TEMPLATE, with nothing on
       the wire up to S+1
   * - test_tx_change_fields
     - A queued order changes template in cycle t while requests in t, t+1
       and t+2 hold the change out of the admission pipeline until t+1,
       where the request is refused CHANGE, with one field in a cycle from
       t-1 to t+5, for both checksum modes. Fields up to t are discarded, a
       field in t+1 ends the order TEMPLATE with nothing on the wire, and
       later fields are applied with a correct checksum. Without the
       requests, fields in t+1 and t+2 are applied. A field whose index no
       map enables ends the waiting order TEMPLATE, and a field with an
       abort in t+1 ends it ABORT
   * - test_tx_change_busy
     - A request in every cycle for 70 episodes of 128 cycles (8,960
       requests), most of them refused NOT_EST or TEMPLATE, from sessions
       that are not open and from the order's own session. In each episode
       order X (182 bytes) starts on the idle port. Order Y of the same
       session changes to a 96-byte template while queued behind X (before
       its grant or near its offer), or, requested alone on the idle port,
       in S, S+1 or S+2, with a valid request of the same session around
       the change. The request in the cycle after the change must be
       refused CHANGE, and no other. A change in a cycle without a request
       enters at once, and two changes in a row refuse the requests of the
       next two cycles. Y commits with the new template, or ends TEMPLATE
       with /E/ for a change in S+2, and Y on the idle port is granted two
       cycles after its request. Request to /S/ of X (target
       request_to_start_change_busy, at most 4 cycles)
   * - test_tx_offer_aborts
     - Order B waits behind a 182-byte frame. A PFC pause of its priority
       lasting 800 cycles against a stale bound of 200, a zero window from
       its peer, or a RESET of its session lands in one cycle around B's
       grant (pause from 14 cycles before to 1 after, the zero-window ACK
       from 60 before, RESET from 24 before). B either commits on the wire
       or ends STALE, WINDOW or CLOSED with nothing on the wire, is never
       granted while paused or past the stale bound, and a withdrawn grant
       is allowed only where interface section 3.6 puts it. Then the stale
       bound is set from four cycles below to exactly B's grant cycle: B
       commits, is withdrawn at its grant (start reported, nothing on the
       wire, STALE) or ends STALE before the grant. With bounds of 2 to 12
       cycles, an order on an idle port changes template in S, and its
       second grant is judged against the bound counted from its request
   * - test_tx_apb_every_cycle
     - A request in every cycle for 20,000 cycles over four sessions, while
       APB reads payload, SUM, IN_USE and CTRL words of the requested
       templates and rewrites, publishes and retracts a template no request
       names. Every template access must complete within 40 wait states
       (target template_access_wait_states) with the expected data and
       response, every request is answered in cycle 2, and no cycle of the
       run is without a request. NO_CONTEXT, WINDOW and RING answers that
       the model does not predict are taken from the design and counted
   * - test_tx_spec_off
     - With speculation off the frame starts at its commit, and an abort
       before the start leaves no trace
   * - test_tx_refusals
     - NOT_EST, TEMPLATE, TAG_BUSY, NO_CONTEXT, WINDOW (100-byte peer
       window), RING (32 unacknowledged 128-byte orders), PAUSED (802.1Qbb on
       one priority, another priority admitted, XON releases it)
   * - test_tx_template_busy
     - APB writes to a valid template and to a retracted template with a
       live order return PSLVERR, IN_USE counts the order, the latched order
       commits, a new request is refused TEMPLATE, and the template is
       written and published again once IN_USE reads 0
   * - test_tx_pause_head
     - A context paused by 802.1Qbb after admission does not hold back a
       later order of another session, and starts after XON
   * - test_tx_abort_every_beat
     - Abort in every cycle from S to the decision deadline, including the
       TCP checksum beat. Cycles S and S+1 leave no trace. An abort after a
       commit wins, an abort after the deadline and a second commit are
       ignored
   * - test_tx_abort_behind
     - Abort of a frame queued behind a committed frame of the same or
       another session, in every cycle from before its grant to beyond its
       /S/, with two lengths of the frame ahead. The frame ahead must be
       intact and the next order takes contiguous sequence space
   * - test_tx_back_to_back
     - 60 orders on one session, then 60 over four sessions, with decisions
       at the deadline, random aborts and silence, at most four contexts
       live. Sequence space contiguous, aborted frames consume none
   * - test_tx_start_behind
     - An order is requested while a frame is on XGMII TX: an order frame
       of another session (four payload lengths, untagged and 802.1ad,
       requested 1 or 3 cycles after it), an order frame aborted by a
       decision in S+3, S+6, S+10 or S+14, a retransmission after three
       duplicate ACKs (the same four lengths), an ACK (60 and 66 bytes) and
       an echo reply (72 to 79 bytes). The waiting order is offered back to
       back with the frame ahead, so its /S/ must be at T + G after the /T/
       of that frame (interface section 5.2.2), in lane 4 when T + G falls
       there. The test keeps its own deficit idle count from reset by the
       rule of that section, and checks that the frame just before the
       order is the frame ahead of the kind asked for
   * - test_tx_saturation
     - 400 committed 128-byte orders over four sessions. Transmit busy
       (target tx_busy, at least 98%) and the average gap (target
       average_gap, total within 3 bytes of 12 per gap)
   * - test_tx_tags
     - Untagged, 802.1Q and 802.1ad sessions with eight payload lengths that
       cover every length mod 8, a padded 3-byte payload, random urgency
       classes and DSCP rewrite. PCP, DEI, VID, DSCP and the IP header
       checksum are checked against the model. For each tag mode and length
       an order starts from an idle port (lane 0) with a second order right
       behind it, so every /T/ lane and both /S/ lanes are reached by
       construction on any seed. Random bursts follow
   * - test_tx_template_layouts
     - 300 random layouts, good and bad, published on one template, with
       random values in the words of disabled fields. PSLVERR must follow
       the layout rules of interface section 6.6 exactly, and SUM of every
       good layout must be the one's-complement sum of its payload.
       ``+max_fields=N`` limits the layouts to fields 0 to N-1 and
       ``+no_gaps=1`` enables every one of them
   * - test_tx_field_map
     - 40 random good layouts with up to eight fields. For every enabled
       field an order sends that field alone with the request and commits
       at D. The field must land at its own offset and the frame commit
   * - test_tx_late_field_with_commit
     - On an untagged and an 802.1ad session, in-time and compensation
       templates: field 0 one cycle late in the cycle of the commit, and
       each field one cycle late alone, after the other fields sent after
       S, and after the other fields sent with the request. Every order
       ends LATE_FIELD
   * - test_tx_reset
     - Reset eight beats into a frame: every tready, pready and output valid
       low and XGMII TX idle until the internal reset ends, with every input
       valid driven high meanwhile. A request offered from the release is
       taken in the first cycle after reset and refused NOT_EST, an APB read
       starting in that cycle returns ID, and the block opens a session and
       commits an order again
   * - test_tx_lane4_deadline
     - An order whose /S/ is in lane 4 behind a 68-byte frame, with every
       wire length mod 8, untagged and 802.1Q. A commit in D commits with
       its FCS in F, a commit in D+1 ends SILENT with /E/ in F, an abort in
       D puts /E/ in D+1, and an abort in D+1 after a commit is ignored
       (interface section 5.2.4, where F-1 is D+1 for L mod 8 of 4 or more)
   * - test_tx_field_edges
     - Fields whose first byte opens or closes a beat, fields across two
       beats and, in compensation mode, a field in the beat of the
       compensation field, each alone at its last accepted cycle (applied,
       checksums correct) and one cycle later (LATE_FIELD), then all at
       their deadlines, on untagged, 802.1ad and timestamp sessions. A late
       field in D-1 ends the frame and one in D or D+1 is ignored. A field
       whose index the map does not enable is ignored in S+5, S+8 and S+14
   * - test_tx_pause_request
     - A PFC pause of the order's priority rising from three cycles before
       its request to one after it, and ending from two cycles before to one
       after. The PAUSED answers must follow pause_prio of the request
       cycle, an admitted order is granted in R+2, or three cycles after the
       pause ends when it rose in R+1, and an order of an unpaused priority
       requested three cycles later is granted in its own R+2 unless the
       paused frame is on the wire (interface sections 3.2, 3.3 and 5.3.2)
   * - test_tx_pause_offer
     - Order A (class 0) on the wire, P (class 5) waiting behind it and Q
       (class 0, a third session) behind P. A PFC pause of priority 5 rises
       in a cycle from O-3 to O+4 around the cycle O in which A's last beat
       leaves the unit. P is never granted in a cycle after a paused cycle,
       and a paused P does not hold Q back until the pause ends
   * - test_tx_commit_change
     - A commit and a change of template (128 to 40 bytes) on one order:
       commit in S and change in S+1, change in S and commit in S+1 or S+4,
       and both while queued behind a frame in either order. The order
       commits the 40-byte frame with no further decision, after a second
       start on the idle port. A change in S+2 after a commit ends it
       TEMPLATE
   * - test_tx_burst
     - Four requests in four consecutive cycles on one session, on four
       sessions in both orders, and on a session whose window holds three
       orders. The first frame is granted in R+2, the others start in
       request order at exactly T + G after the frame before, a fifth
       request finds NO_CONTEXT and the fourth on the narrow window WINDOW
   * - test_tx_end_reuse
     - A request in every cycle while an order is live, reusing its tag,
       needing its context (four orders live) or needing its reservation (a
       window of two orders). The order ends committed, aborted in S+8 or in
       S, silent, with a late field or with a change of template in S+2. The
       first request admitted must be the one transferred in the cycle of
       the end event (interface section 3.2); for the reservation only the
       ends without a commit are used
   * - reset_sweep_first_access
     - An APB write of PEER_IP of the last session and an order request are
       held from the first cycle after reset (cycle 1), after a power-up
       reset and again after a reset released halfway through a sweep.
       ord_req_tready stays low in cycles 1 to N and pready up to N+2
       (N sessions, interface section 8). The request transfers in N+1 and
       is refused NOT_EST in N+3, the write completes in N+3, ord_fld,
       ord_dec and htx are ready in cycle 1, the written value reads back in
       the next access, and STATE, MODE, SND_MAX, CREDIT and PEER_IP read
       their reset values with two wait states
   * - cfg_write_meets_request
     - A write of PEER_MAC_LO, then of VLAN (tag mode and VID), with its
       last access cycle swept from two cycles before to two cycles after an
       order request of the session. The frame carries the new value whole
       when the request transfers in the last access cycle or later, else
       the old one
   * - cfg_write_mid_frame
     - Writes of PEER_MAC_LO and VLAN in every cycle from S to two cycles
       past the last beat of a 182-byte frame leave that frame with the old
       values whole, and the next order carries the new ones. Writes of
       PEER_IP and PORTS to the open session at the same cycles return
       PSLVERR and change nothing. tshark checks every frame
   * - test_tx_window_turn
     - A peer window of exactly orders A (17 bytes) and B (100 bytes) of one
       session, acknowledged only between rounds. A commits early, a 17-byte
       frame of another session follows it and B waits behind that frame,
       whose request is swept over 48 cycles so that B's turn crosses the
       write-back of A's outcome. B must never end WINDOW or be refused
       WINDOW, because the credit left for it is exactly 0
   * - cfg_write_queued_order
     - Order B waits behind a 182-byte frame. A write of VLAN (untagged,
       802.1Q and 802.1ad in turn), then of PEER_MAC_LO, has its access
       cycle swept from B's admission to one cycle after its grant. B must
       carry whole the values in force in the cycle it is offered: tags,
       destination, length, checksums, its FCS in cycle F and its decision
       deadline
   * - cfg_write_edge
     - A write of PEER_MAC_LO, then of VLAN, with its last access cycle A
       swept from O-3 to O+2 around the offer cycle O of an order, in five
       places: on an idle port (O = R+1), behind a 182-byte frame of another
       session (O = S'+22), behind a frame aborted by a decision in S'+6
       (O = S'+7), behind a frame ended by a late field in S'+6 (O = S'+8)
       and on a session with speculation off (O = C+2 for the commit C). The frame must carry the new value whole when A < O and
       the old one when A >= O. The cycles from posting a write to its
       pready are measured by a first write and used to place A
   * - cfg_write_spec_edge
     - A write of MODE that turns SPEC_EN off or on, with its last access
       cycle swept from R-3 to R+2 around the request R of an order that
       commits in R+6, in both directions. A write with A <= R decides the
       order and one with A > R does not (interface section 6.5): the frame
       is granted in R+2 with speculation on, and no earlier than R+8 with
       it off
   * - cfg_urgency_edge
     - A write of URGENCY[c] with new PCP, DEI and DSCP has its last access
       cycle swept from R-2 to R+2 around the request R of an order of class
       c on an idle port (O = R+1, S = R+2), for four classes, with S-tag,
       C-tag and DSCP rewrite. The frame must carry the new values in both
       tags and the IP header when A <= R and the old ones when A >= R+1. The
       model logs the urgency table and tags each order with the values of
       its offer cycle
   * - cfg_urgency_held_frames
     - An ACK and a timeout retransmission of a tagged session are built
       while the peer pauses its priority by 802.1Qbb. PEER_MAC_LO, VLAN and
       URGENCY[c] (DEI and DSCP) are written during the pause, which then
       ends. Both frames must carry the destination, tags, DSCP and IP
       header checksum of the configuration of their build, and an ACK
       requested after the writes the new configuration
   * - cfg_urgency_host_edge, cfg_urgency_echo_edge
     - A write of URGENCY[c] with its last access cycle A swept over every
       cycle around a host frame of class c (S-tag and C-tag) and around an
       echo reply of CTRL_URGENCY = c. The cycles of interface section 6.5
       do not show at the ports, so the tests check their bounds. A write
       in force by the last htx beat L, or by the request's last FCS byte E,
       must apply, and one with A >= X-3 (host) or A >= X-4 (echo) must not,
       where X is the cycle of /S/. The values must flip once over the sweep
       and each frame must carry one entry whole
   * - spec_window_release_edge
     - Peer window of 200 bytes. Order A (100 bytes) commits, and B (128
       bytes, then 101 bytes) is requested in every cycle from A's request to
       90 cycles later, across A's outcome write-back, with A's ACK 600
       cycles after its frame. Every B is refused WINDOW, B commits after the
       ACK, and no order frame reaches beyond the peer's advertised edge
   * - reset_cfg_copies
     - A session runs 802.1Q-tagged (VID 100) with speculation off, and the
       block is reset eight beats into its frame. Every session register
       reads its reset value after reset. With only the peer fields written
       before OPEN, every frame of the session is untagged and every order
       starts two cycles after its request
   * - apb_sess_read_timing
     - STATE, SND_UNA, SND_MAX, RCV_NXT, CREDIT and PORTS, each nonzero
       before a reset, are read with the setup in the first cycle after it
       and return 0 after two wait states. SND_MAX and CREDIT are read back
       to back across an order's commit, and SND_UNA and CREDIT across the
       peer's ACK of it, in two rounds one cycle apart. Every read takes two
       wait states and returns the model's old or new value, and one setup
       cycle separates old from new over both words and rounds

3 Measurements
==============

The targets are measured as follows and printed as
``target NAME: VALUE UNIT (limit LIMIT) [make test-top]``.

.. list-table::
   :header-rows: 1

   * - Target
     - Measurement
   * - request_to_start
     - Cycles from the request transfer to the XGMII beat that carries /S/,
       on an idle port
   * - request_to_start_change_busy
     - The same, for the first order of each episode of
       test_tx_change_busy, with a request in every cycle and a change of
       template in the episode before
   * - abort_to_error
     - Beats from the abort transfer to the first XGMII beat carrying /E/,
       the worst of the aborts in the test
   * - tx_busy
     - Byte lanes carrying preamble, frame bytes with FCS, or the 12-byte gap
       owed after a frame, divided by all lanes from the first measured /S/
       to 12 lanes after the last measured /T/. The first and last 20 order
       frames are left out
   * - average_gap
     - Mean of the gaps from /T/ to the next /S/ over the same frames, with
       the limit 12 + 3/n bytes for n gaps

4 Cover points
==============

The cover points below are checked by the tests, and a point not reached
fails its test.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Test
   * - Every admission code
     - test_tx_refusals
   * - /T/ in each of the eight lanes for each tag mode
     - test_tx_tags
   * - /S/ in lane 0 and in lane 4 for each tag mode
     - test_tx_tags
   * - Abort in every beat from S to D
     - test_tx_abort_every_beat
   * - Change of template on an idle port and on a queued context
     - test_tx_change
   * - Change of template in every cycle from S to S+8, both checksum
       modes, each tag mode
     - test_tx_change_sweep
   * - Field in every cycle from t-1 to t+5 of a change that waits
     - test_tx_change_fields
   * - Change of template before the grant, at the offer, in S, S+1 and
       S+2, and two changes in a row, with a request in every cycle
     - test_tx_change_busy
   * - Configuration write in each cycle from O-3 to O+2 of an offer, on an
       idle port, behind a frame, behind a frame aborted by a decision or
       by a late field, and with speculation off
     - cfg_write_edge
   * - STALE, WINDOW and CLOSED around the grant, and the stale bound at
       the grant cycle and at the second grant after a change
     - test_tx_offer_aborts
   * - Template access with a request in every cycle
     - test_tx_apb_every_cycle
   * - Configuration write in every cycle while an order waits
     - cfg_write_queued_order
   * - Abort of a queued frame before, at and after its grant, behind a
       committed frame
     - test_tx_abort_behind
   * - Start of a waiting order at T + G behind an order frame, an aborted
       order frame, a retransmission and a control frame, with every /T/
       residue modulo 4 and /S/ in lane 0 and in lane 4
     - test_tx_start_behind
   * - Configuration write in each cycle from R-2 to R+2 of a request
     - cfg_write_meets_request
   * - Configuration write in every beat of a frame, and a refused 4-tuple
       write
     - cfg_write_mid_frame
   * - Request in the cycle of an outcome write-back with the window short
     - spec_window_release_edge
   * - Lane-4 start with every L mod 8, with a commit in D and in D+1 and
       an abort in D and in D+1
     - test_tx_lane4_deadline

5 Assumptions of the model
==========================

The model assumes an initial congestion window of 4,380 bytes (RFC 5681 with
an SMSS of 1,460) and does not follow its growth, so tests keep the bytes in
flight below it except where a refusal is the point. It treats a peer ACK as
known to the engine from the cycle it is sent and a PFC pause as in force
from 300 cycles after its frame, and the tests leave that much margin. Tests
that depend on the engine's congestion control or retransmission belong to
the TCP test plan.

A change of template follows interface section 3.5. It is taken when it
arrives before the order's start is reported or in S+1, and its second
admission is judged with the credits and pauses the model holds when the
change enters the admission pipeline. That is its own cycle when no request
is transferred and no earlier change waits or enters in it, and otherwise
the next cycle, in which the model refuses a request CHANGE. A second change
of one order queues behind the first. A change in S or S+1 withdraws that
grant, and the model expects no /S/ for it and a second start. A field in
the cycle of the change is dropped, and a field in the cycle after it, while
it waits, ends the order TEMPLATE.

An order takes the session's peer MAC, peer IP, peer port, tag mode, VID and
S-VID in force in the cycle its frame is offered to the scheduler. That is
the cycle after the request, or the cycle in which the last beat of the
order frame ahead leaves the unit (the cycle after an abort decision or a
late field that ends the frame ahead before its last beat), or with
speculation off the second cycle after the commit, whichever is latest. A
restarted order is offered no sooner than three cycles after its change
entered the admission pipeline. A test that writes one of these registers
logs the write in the model with its last access cycle, and the value is in
force from the next cycle. An order offered before any logged write keeps the
values of its admission.

STALE, WINDOW and CLOSED ends are not predicted. A test that causes one
accepts it, and names the grant cycles at which a start may be reported
with nothing on the wire.

6 Status
========

The tests are built with ``make build/top/Vtmb_top`` and run by
``make test-top``. On the current design every run in ``dv/tests/tx.list``
passes. While the order model was being written, every tx
test of the first 20 runs also ran with seeds 2 to 8 and 12. The measured targets are listed
below, with the template access bound of interface section 6.6.

.. list-table::
   :header-rows: 1

   * - Target
     - Measured
     - Limit
   * - request_to_start
     - 4 cycles
     - at most 4 cycles
   * - abort_to_error
     - 1 beat
     - at most 1 beat
   * - tx_busy
     - 100 %
     - at least 98 %
   * - average_gap
     - 12.000 bytes over 360 gaps
     - 12 + 3/360 bytes
   * - template_access_wait_states
     - 33 cycles, worst of 2,416 to 2,464 accesses per run (seeds 1 to 3)
     - at most 40 cycles

Every run of ``dv/tests/cfg.list`` passes, the ARP and ICMP runs among
them (their results are in the TCP test plan). Each of the first eight cfg_,
spec_, reset_ and apb_ tests also passed with seeds 2 and 3 when it was
written. The 42 runs of the cfg list and the 36 of the tx list together took
about four minutes with two jobs on a shared machine, and all 78 passed on
the tree that holds the echo reply edits of tmb_ctl_proto. apb_sess_read_timing checks that every read of a session word agrees
with one setup cycle at which a write-back becomes visible, but not that
cycle itself, because no port shows when a commit or an ACK is written back
to the mirror. It prints the cycle it found (setup 39 cycles after the
request of a 182-byte order, 32 cycles after an ACK is handed to the XGMII
driver, on the RTL with the APB wait states of interface section 6.1, whose
reads see the mirrors of their first access cycle).

Of the runs added with the rules of interface sections 3.5, 3.6 and 6.6,
every run passes. In each 20,000-cycle run of
test_tx_apb_every_cycle, 19,992 requests came in 19,992 consecutive cycles,
each answered in cycle 2 as the model predicts, while 2,416 to 2,464
template accesses completed with at most 33 wait states. In test_tx_offer_aborts a
PFC pause stopped B's grant when its pause_prio rise, computed from interface
section 5.3.2, came up to one cycle after the grant B had without the pause.
The specification gives no cycle from pause_prio to the scheduler, so the
test only checks that B is not granted more than one cycle after the rise.

test_tx_change_busy passes with seeds 1 to 3. Each run sends 8,960
requests in as many consecutive cycles, and the design refused exactly the
60 requests that met an entering change with CHANGE (one in each of 40
single-change episodes and two in each of 10 episodes with two changes).
The first order of every episode had /S/ 4 cycles after its request, and a
change before the grant or in S or S+1 was followed by the order's new
grant within 22 to 25 cycles.

cfg_write_spec_edge passes with seeds 1 to 6. A write whose last access
cycle was R gave the order the new SPEC_EN in both directions (granted in
R+2 when turned on, R+8 when turned off), as section 6.5 states.

cfg_write_edge passes with seeds 1 and 2. All 48 orders of a run carried
the new value for A < O and the old one for A >= O, in each of the four
places, both with writes that complete in the cycle after their setup and
with the one wait state of interface section 6.1, where the write's pready
came two cycles after it was posted. Behind a frame the order was granted four cycles after its offer
cycle O. cfg_write_edge does not check that cycle, and test_tx_start_behind
checks it through the /S/ placement.

test_tx_start_behind passes with seeds 1 to 6. In each run all 50 waiting
orders (16 behind an order frame, 4 behind an aborted order frame, 8 behind
a retransmission, 6 behind an ACK and 16 behind an echo reply) had /S/
exactly at T + G, 26 of them in lane 4, with /T/ of the frame ahead in
every lane and the deficit idle count from 0 to 3. Behind a frame aborted by
a decision in cycle a the grant came in a + 2, the cycle after the offer
cycle of section 6.5. Behind an untagged order frame of length L' the grant came in
S' + ceil(L' / 8) + 2 or + 3, which is O + 3 when /S/ goes to lane 4 and
O + 4 when it goes to lane 0.

The cycle edges of the order port are checked as follows. An abort in the
grant cycle and in S+1 is sent by test_tx_abort_every_beat on an idle port
(where S is R+2, which test_tx_burst and test_tx_pause_request check) and by
test_tx_abort_behind on a queued frame, judged against the reported S. An
abort in the cycle before the FCS and a commit in the last cycle the MAC
samples it are test_tx_abort_every_beat and test_tx_silent for a lane-0
start and test_tx_lane4_deadline for a lane-4 start. Fields at the last cycle
of their beat and of the checksum beat are test_tx_late_field,
test_tx_late_field_ts and test_tx_field_edges, a change of template in S+1
and S+2 is test_tx_change, test_tx_change_sweep and test_tx_change_busy, a
pause around the request is test_tx_pause_request, back-to-back requests are
test_tx_burst and test_tx_back_to_back, and a request in the cycle an order
ends is test_tx_end_reuse.

test_tx_lane4_deadline, test_tx_field_edges, test_tx_burst, test_tx_end_reuse
and test_tx_commit_change pass with seed 1. In test_tx_end_reuse the first
request admitted was the one transferred in the cycle of the end event for
all six ends and each of the tag, context and reservation cases.
test_tx_pause_request failed on the design before the pause was registered:
the PAUSED answers agreed with admission reading pause_prio one cycle after
the request, and an order of an unpaused priority on an idle port was
granted in R+3 while another priority was paused.
test_tx_pause_offer failed on that design for a pause that rose one to three
cycles after the offer of the waiting order, which then held the next order
back for the whole pause. With the pause registered and a paused offer
withdrawn (interface section 3.6) it passes, and test_tx_pause_request then
fails only on the R+3 grant of the unpaused order. Every other run of
``dv/tests/tx.list`` passes on that design.

On the design with the registered order beat, the one-hot spec_abort and
the order source picked ahead whenever the scheduler offers no frame, 42 of
the 43 runs of ``dv/tests/tx.list`` pass, among them test_tx_field_edges
with a late field in D-1 (LATE_FIELD) and in D and D+1 (ignored), and
test_tx_pause_offer. test_tx_pause_request stops in cycle R+2 of the order
whose pause rises in R+1, where the assertion a_pause_no_grant of
tmb_spec_ctx reports the grant of an offer withdrawn for the pause
(``doc/known_issues.rst``). A probe run of the same test without that request
passed, so an order of an unpaused priority is granted in R+2 while another
priority is paused. All 51 runs of ``dv/tests/cfg.list`` pass on it,
cfg_write_edge behind a frame ended by a late field (O = S'+8) and the reset
tests with the order-channel readies low in the first cycle after reset
among them. test_tx_lane4_deadline, test_tx_field_edges, test_tx_burst,
test_tx_end_reuse, test_tx_pause_offer and test_tx_commit_change also pass
with seeds 2 and 3 on that design.

With the first offer cycle of a new order hidden when its pause rose in the
cycle before (architecture document of tmb_spec_tx, section 3), all 43 runs of
``dv/tests/tx.list`` pass, test_tx_pause_request among them.

The saturation mix of test_tx_saturation holds committed 128-byte orders and
the peer's ACKs, but no ACKs sent by the engine, because its peer sends no
data. tcp_busy_orders_acks measures the mix with the engine's ACKs.
