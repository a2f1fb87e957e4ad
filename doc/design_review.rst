=============================
Tombolo-TOE Design Review
=============================

1 Method
========

The plan was reviewed before design work by reviewers who had no part in it
and who read only the requirements and the plan. Each reviewer worked
concrete cases through the plan step by step (operations that meet on the
same state, full queues, errors and resets in mid-operation) and recomputed
its budgets, and only faults shown by a failing case were recorded. Later
changes to the architecture were reviewed in the same way (sections 3 to 6).

Every finding is given as its failing case, its severity, the fix or the
reason for none, and the test or run that covers it. Names without a prefix
are top-level tests in ``dv/tests/*.list``, names starting with ``tb_`` are
unit testbenches under ``dv/unit``, and model runs are those of ``make
model``.

2 Review of the plan
====================

The findings of the first review (DR), of a second review of the plan (R),
of the message model (M) and of the pipeline model (P) are listed below.
Both models are described in ``doc/models.rst``.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - DR-1
     - Orders A and B on one session back to back. B took its sequence number
       from the snd_max mirror before A's commit reached it, so B reused A's
       sequence numbers and overwrote A's ring bytes.
     - High
     - tmb_spec_tx keeps a per-session next sequence number, advanced at the
       outcome and bound when beat 4 leaves. Reservations are released at the
       write-back, in the same credit table update that takes the mirror's
       new snd_max.
     - test_tx_back_to_back, test_tx_window_turn, tb_spec_tx (commit credit),
       pipeline model (SPEC_NEXT_SEQ, RELEASE_AT_WB)
   * - DR-2
     - With B waiting for A's outcome, B's /S/ slipped by 2 to 6 cycles and
       the link was busy 80 to 97.5% of cycles.
     - High
     - B may start before A resolves, because B's beat 4 always leaves after
       A's decision deadline. An assertion in tmb_spec_tx checks this.
     - test_tx_saturation (busy measured), test_tx_back_to_back, assertion in tmb_spec_tx
   * - DR-3
     - Abort of B while committed frame A was still ending put /E/ into A.
     - High
     - The direct abort path acts only on the aborted frame's own beats. A
       frame whose /S/ is not yet on the wire is squashed whole.
     - test_tx_abort_behind, tb_mac
   * - DR-4
     - A capture into a ring word shared with unacknowledged bytes wrote the
       whole word, and a later retransmit sent corrupted bytes under a valid
       checksum.
     - High
     - The first and last words of every capture are read and merged.
     - tb_retx_buf (captures beside pre-filled bytes)
   * - DR-5
     - A change of template before the IP length beat was taken without a new
       admission and wrote past the reservation and the peer's window.
     - High
     - A change of template passes admission again or aborts (TEMPLATE).
     - test_tx_change, tb_spec_tx
   * - DR-6
     - A paused head context, or one waiting for a commit with speculation
       off, blocked every later context.
     - High
     - Oldest eligible context first, request order within a session, the
       speculation mode latched at admission, and a stale bound.
     - test_tx_pause_head, test_tx_spec_off, tb_spec_tx (STALE, WINDOW, CLOSED)
   * - DR-7
     - Software rewrote a template while an order using it was past its
       checksum beat.
     - High
     - Per-template in-use count from admission to outcome. A write to a
       valid or in-use template returns PSLVERR.
     - test_tx_template_busy, tb_spec_tx
   * - DR-8
     - A fast retransmit summed its range and then waited. An ACK freed the
       ring, a new order was captured over the range, and the second pass
       sent new bytes under the old checksum.
     - High
     - A pending retransmit pins its range from its first pass to its frame's
       end, and the ring credit counts space only from the pin.
     - tcp_fast_retransmit_loaded, tcp_rto_bank_contention, tb_retx_buf, message model (CLIP_PIN)
   * - DR-9
     - Four duplicate ACKs queued, then rcv_nxt advanced, and four ACKs of the
       new rcv_nxt went out, three of them duplicates.
     - Medium
     - The duplicate count is cleared when rcv_nxt advances. A segment that
       fills a hole requests an immediate ACK.
     - tb_tcp_state (duplicates after rcv_nxt advances), rx_out_of_order
   * - DR-10
     - At 98% load the MAC had no gap in which to insert XOFF.
     - Medium
     - Pause frames are a scheduler class above SPEC, granted at the next
       frame boundary.
     - tb_mac (XOFF, refresh and XON)
   * - DR-11
     - A late field in the TCP checksum beat left no time for the port to
       checksum path in one cycle.
     - High
     - Fields are registered at the port. The checksum patch is a 16-bit
       sideband applied in the scheduler stage.
     - test_tx_late_field, test_tx_late_field_ts, tb_spec_tx
   * - DR-12
     - The third duplicate ACK behind a full-size segment reached the TCB
       about 170 cycles late, or never with the ingress buffer full.
     - High
     - Descriptors carry the parsed header. tmb_tcp_rx has a header stage at
       one descriptor per 8 cycles and a separate payload mover.
     - tcp_fast_retransmit_loaded (cycles measured), tb_tcp_rx (header rate)
   * - DR-13
     - Admission as a mux, a subtraction and a minimum took about 3.3 ns.
     - High
     - Credits less reservations are held in flops updated off the request
       path, so admission is a mux and a compare.
     - test_tx_latency, tb_spec_tx, pipeline model (ADM_INFLIGHT)
   * - R-1
     - An order committed early and aborted by a late field left a sequence
       gap, and its bytes were later retransmitted as valid data.
     - High
     - The next sequence number advances only when the decision deadline has
       passed with a commit.
     - test_tx_back_to_back, tb_spec_tx, message model (DEADLINE_ADVANCE)
   * - R-2
     - Two sessions to one gateway drew the same ephemeral port.
     - High
     - The candidate 4-tuple is compared with every session that is not
       CLOSED, and a match draws another sample.
     - tcp_open_port_collision, tcp_open_port_collision_time_wait, tb_tcp_state
   * - R-3
     - An order admitted before a retransmit's pin took effect overwrote the
       range between the two passes.
     - High
     - The pin clips its start to the snd_una used for admission.
     - tb_retx_buf (clipping), tcp_retx_pin_ack_race, message model (CLIP_PIN)
   * - R-4
     - A FIN built while an order was on the wire took the order's sequence
       number.
     - High
     - On close, unstarted contexts are aborted (CLOSED) and the FIN waits
       until no order of the session is open.
     - tcp_fin_after_order, message model (FIN_WAITS)
   * - R-5
     - A lost window update left a session refusing orders, with nothing to
       arm the persist timer.
     - Medium
     - Persist is armed whenever nothing is in flight and the peer window is
       below the largest template payload.
     - tcp_persist_small_window, tcp_zero_window_persist
   * - M-1
     - A queued context started after its session had been closed, so a
       commit reached the TCB after the FIN.
     - High
     - A context never starts once its session has left ESTABLISHED.
     - tb_spec_tx (CLOSED), message model
   * - P-1
     - A retransmit's first pass clipped its pin to the mirror snd_una in the
       cycle an ACK of its session was written back. The mirror counted ring
       space from the new snd_una until a refresh passed the pipeline, and an
       order was admitted over the pinned range.
     - High
     - The write-back also counts ring space from the seq of a retransmit
       request presented in its stage E, so the mirrored credit never counts
       bytes that a pin holds or is about to hold. Admission uses that credit
       as it is, and no pin change refuses an order.
     - tcp_retx_pin_ack_race, tcp_soak 12, tb_tcp_state (held request over
       an ACK write-back), tb_spec_tx (test_pin_credit), pipeline model
       (REQ_CREDIT)

3 Review of the per-session table sharing
=========================================

The session configuration, the TCB mirror and the receive mirror once left
their owners as whole 64-entry arrays, about 26,000 wires into five units.
For timing closure, each owner now sends every write as one record with its
session index, and each consumer keeps its own copy of the fields it uses.
The changed plan was reviewed by a reviewer who read only the requirements
and the plans. The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - TS-1
     - A consumer that registers its selected record one cycle early loses a
       write of the same session in that cycle. An RST write-back meeting an
       order request admitted the order of a closed session.
     - High
     - The table copy has registered read ports that take a write of the
       same cycle, highest lane first. Every early select uses them.
     - formal proof of tmb_sess_table, assertion a_read_current, cfg_write_meets_request
   * - TS-2
     - A broadcast sent from a flop one cycle after the owner's edge let
       spec_tx release a reservation before its copied credit fell, and an
       order beyond the peer's window was admitted.
     - Medium
     - The broadcast is the owner's own write, unregistered. An owner that
       delays it delays its own entry by the same cycle.
     - spec_window_release_edge
   * - TS-3
     - A register-file copy keeps old values across a reset, so a session
       reopened with only its peer fields written kept its old tag and
       speculation mode.
     - Medium
     - Configuration copies are flops reset to the owner's reset value.
     - reset_cfg_copies
   * - TS-4
     - Two receive-mirror writers naming one session in one cycle leave the
       copies with a record the owner does not hold.
     - Medium
     - The two lanes never name one session in a cycle, and tmb_tcp_rx
       asserts that each lane's record is the owner's next entry.
     - tb_tcp_rx (lane clashes), assertions a_lanes_disjoint and a_lane1_is_next_entry
   * - TS-5
     - A configuration write landing between the beats of one frame gave it
       half the old and half the new destination address under one
       checksum.
     - Medium
     - Each frame builder latches the session fields once per frame. The
       interface specification states which orders a write applies to.
     - cfg_write_mid_frame
   * - TS-6
     - An early register of a select whose index comes from an arbitration
       in the same cycle adds a cycle to that path.
     - Low
     - Each unit document lists its registered selects and the source of
       each index. The fast retransmit takes 32 cycles, one of them spent
       by the scheduler's pick of an idle port one cycle ahead.
     - tcp_fast_retransmit, tcp_fast_retransmit_loaded
   * - TS-7
     - The read-port plan added an APB wait state that the APB setup phase
       makes unnecessary, and stated two different cycles for the value read.
     - Low
     - The read ports are addressed from PADDR in the setup phase. A read
       returns the table as of its setup cycle, with no added wait state.
     - tb host_regs, apb_sess_read_timing

4 Review of the order path, ARP, ring credit and scheduler changes
==================================================================

Four changes to the plan were reviewed together by a reviewer who read only
the requirements, the plans and the changed sections of the specification.
They are listed below.

* A change of template taken up to S+1 with a second admission, and the
  withdrawal of offered frames (STALE, CLOSED, WINDOW)
* ARP next-hop resolution with a cache in tmb_ctl_proto and the open held
  in tmb_host
* The ring credit counted from a retransmit request in the cycle before its
  pin
* A scheduler whose ready outputs come from registers

The ring credit change met every case worked against it, DR-8 included.
The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - TS-8
     - A lookup that matches a pending entry in the cycle the aging scan
       reads it gets its answer after the scan has freed the entry for a
       failed resolution. The session misses ARP_FAILED, waits on a free
       entry for ever, and is later bound to the MAC of another next hop
       that reuses the entry.
     - High
     - A lookup reads its entry again in the cycle it acts, and the aging
       scan drops its decision on an entry that a lookup or a learned frame
       acted on meanwhile. Interface section 9 states the order.
     - tb_ctl_proto sweeps of lookups around a failure and an expiry
   * - TS-9
     - The same window with a hit that meets an expiry binds a session to a
       freed entry, so a later next hop's MAC change rewrites that session's
       PEER_MAC.
     - Medium
     - As TS-8.
     - tb_ctl_proto expiry sweep, arp_refresh_unanswered
   * - TS-10
     - The offer cycle at which an order takes the session configuration was
       stated only for a frame ahead that runs to its last beat. Behind a
       frame withdrawn in S or S+1 the order is offered about 20 cycles
       earlier, so a tag-mode write in between gave it the old mode where
       the specification gave the new one.
     - Medium
     - Interface section 6.5 gives the offer cycle for every way the frame
       ahead ends, and the tag mode is taken once, at the offer, for both
       the frame length and the deadlines.
     - tb_spec_tx (offer after an aborted frame, tag write while waiting), cfg_write_queued_order
   * - TS-11
     - CLOSED or WINDOW met in the grant cycle and a change of template in
       S+1 whose second admission fails gave two different end codes for
       one order.
     - Low
     - The condition's code wins over TEMPLATE, stated in sections 3.5, 3.6
       and 9.
     - tb_spec_tx (condition meeting a change)
   * - TS-12
     - The scheduler and MAC changes left the unit documents describing a
       combinational grant, a same-cycle pause and a start_ok that no longer
       exist, and the fast retransmit figure at 31 cycles.
     - Medium
     - The unit documents, interface sections 5.2.5 and 5.3.2 and the
       figures were rewritten for the registered pick. The fast retransmit
       is now 32 cycles, within its limit of 32.
     - formal tmb_tx_sched proofs, test_tx_latency, tcp_fast_retransmit
   * - TS-13
     - On an idle port, an XOFF offered in the cycle an order frame is
       offered follows that order frame, where the old grant sent it first.
     - Low
     - Not changed in the design, because a combinational override would
       bring back an input-to-output path. Interface section 5.2.5 states
       it, and the high mark already allows one maximum frame ahead of the
       pause frame.
     - tb_tx_sched, tcp_pfc_pause_acks
   * - TS-14
     - The ARP cache is keyed by the IPv4 address alone, so two sessions on
       different VLANs that open to one overlapping address share an entry
       and one of them is sent the other VLAN's MAC.
     - Low
     - Fixed later. The cache is keyed by the VLAN and the address, and a
       learned frame fills only the entry of its own VLAN (interface section
       11.3.3).
     - tb_ctl_proto

5 Review of the bounded template change, the register interface and the receive timing
=======================================================================================

Three further changes to the plan were made for a hang found by a test and
for timing. A change of template waits at most one cycle and takes the
admission cycle from a request, which is refused with CHANGE. tmb_host
registers its APB transfer in the setup cycle and answers with wait states.
``rx_ctl`` leaves the write-back stage of tmb_tcp_state and is registered in
tmb_tcp_rx, whose descriptor ready comes from flops. The control-segment
source of tmb_tcp_state registers its pick, and its open interlock counts
the retransmit pin from a register.

5.1 Designers' findings
-----------------------

The faults that the designers found in their own changes are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - TS-15
     - A change of template for a queued order arrives with a request, and
       the strategy sends a request in every later cycle. The change waited
       for a cycle without a request, so the order was never granted and
       held its context and reservation until STALE, or for ever with STALE
       at 0.
     - High
     - A change that waited enters admission in the next cycle and takes
       that cycle from the request, which is refused with the new code
       CHANGE. A change accepted in cycle t is checked in t+1 or t+2
       (interface sections 3.2 and 3.5). At most one change can wait,
       because one arrives per cycle and a waiting one always enters, so no
       arbitration among changes is needed. Accepted requests keep their
       4 cycles to /S/.
     - tb_spec_tx (change under a request in every cycle, change offsets
       against requests and template accesses, change bound monitor),
       a_change_waits_once, test_tx_change_fields
   * - TS-16
     - tmb_host missed timing at WC by 1,686 ps, because the read select ran
       from ``paddr`` to the response flops in the setup cycle and the
       session configuration left on ``scfg_wr`` through a 64:1 select.
       Registering the transfer first adds wait states and moves every
       write and read by one cycle, which breaks five stated rules: a
       resolver MAC write meeting an APB write of the same session could
       merge a stale record, a clearing write of IRQ_STATUS applied two
       cycles after its setup would clear events that software never saw,
       a SESS_EVENT read would return an event of its own setup cycle, a
       counter event would become visible one cycle earlier, and an
       ARP-mode OPEN could form its next hop from another session's record.
     - High
     - The transfer is registered in its setup cycle, reads take one wait
       state (two for session registers) and writes take effect at the
       edge that ends the last access cycle (interface sections 6.1 and
       6.5). Every configuration write reads its record through a
       registered read port with a write bypass. IRQ_STATUS keeps the
       events of every cycle of the write, SESS_EVENT takes the queue of
       its setup cycle, counter pulses pass a second flop stage, and the
       open's record comes from the read port of the command's session.
     - host_regs (write_edge, interrupts, sessions, arp), cfg.list, tcp.list
   * - TS-17
     - ``rx_ctl`` registered inside tmb_tcp_rx alone. The write-back of a
       SYN-ACK requests an ACK and sends OPEN. The control-segment builder of
       tmb_tcp_state picks the session in the next cycle and loads its
       receive mirror on the edge after, which then lacks the OPEN, so the
       ACK carries the rcv_nxt of the previous connection (0 after reset).
       The order frames of tmb_spec_tx, retransmitted frames and an APB read
       of RCV_NXT see the same one-cycle lag.
     - High
     - tmb_tcp_state drives ``rx_ctl`` from its write-back stage, from
       flops, and tmb_tcp_rx registers it and applies it in the next cycle.
       Lane 1 of ``rxm_wr`` then reaches every receive table on the same edge
       as before, and the record of a CLOSE comes from a second read port
       whose decoded address is registered in the arrival cycle. Interface
       section 12.5.5 states the apply cycle.
     - tb_tcp_state (lane 1 one cycle after ``rx_ctl``), a_ctl_read,
       a_lane1_is_next_entry, tcp_open_mss, tcp_orders_acked, tcp_soak
   * - TS-18
     - A second change of template accepted in the cycle in which the
       order's first change entered admission set the waiting bit that the
       entry cleared at the same edge. The second change was lost, and the
       order was sent on the first change's template.
     - Medium
     - The entry clears the waiting bit ahead of the decision port, so the
       second change waits and is checked in the cycle after the first
       (interface section 3.5).
     - tb_spec_tx (change under a request in every cycle, which sends second
       changes to orders whose change waits or is being checked)
   * - TS-19
     - ``rxd_ready`` combinational from ``rxd_valid`` and ``seg_ready``
       fails the port budget by construction (-891.8 ps on 938581f). Taken
       from flops alone, a descriptor can no longer be taken in the cycle
       its predecessor's segment event leaves.
     - Low
     - Accepted. A descriptor now takes 6 cycles where it took 5, and 5
       more for each stored segment it connects (interface section 12.5.4).
       The 64-byte receive target needs one per 10.5 cycles.
     - tb_tcp_rx header rate (6 cycles), rx_rate_64b
   * - TS-20
     - A descriptor of a session is in the header stage when a registered
       OPEN or CLOSE of the session is applied. Killing by the arrival cycle
       would let an event whose H4 falls in the apply cycle write lane 0
       beside lane 1, and an event issued in the apply cycle would read the
       entry without the change.
     - Medium
     - Every kill, slot clear and check clear uses the registered change, so
       the rules are those of the apply cycle. An event issued then reads
       the table after the change, in its H1. Interface section
       12.5.5 states the outcome for each cycle of acceptance.
     - tb_tcp_rx control race (CLOSE, OPEN and CLOSE with a stored segment at
       every offset from -2 to 6 cycles), a_lanes_disjoint, formal
       tmb_tcp_rx_slots
   * - TS-21
     - The control-segment source of tmb_tcp_state failed timing by
       1,522.6 ps (``make synth-unit UNIT=tmb_tcp_ctrl_wrap`` on 0d15a2c).
       The table read ports were addressed by the round-robin pick through
       two priority encoders, the served session's flags, counts and
       duplicate reference were read through 64:1 selects whose select nets
       were buffered into chains of about 35 cells, and ``ctrl_ready``
       rippled through the enables of all six builder stages into the
       request flops. Registering the pick delays every control frame by
       one cycle, which must not break the SYN-ACK case of TS-17 or the
       back-to-back offer of control frames.
     - Medium
     - The pick is registered with a one-hot copy, and the table reads are
       addressed from that register. The session is served two cycles after
       its pick (interface section 10.3.2), so the ACK of a SYN-ACK reads
       the receive mirror one cycle later than before and still finds the
       OPEN lane. Only the last builder stage holds its frame, because no
       frame starts while another is in the stages, and the output register
       reloads on the last beat, which the scheduler always accepts. The next frame reaches
       the last stage 7 cycles after its pick, in the cycle in which an
       8-beat frame ends, so control frames still leave back to back.
     - tb_tcp_state, a_one_frame, a_sel_hot, a_pick_idle, tcp.list,
       soak.list, ``make synth-unit UNIT=tmb_tcp_state``
   * - TS-22
     - ``retx_pin`` reached the open event's issue combinationally through
       ``retx_busy``, and from there the session-table read ports and the
       TCB read address (-901.0 ps from the port to ``retx_busy`` alone in
       ``make synth-unit UNIT=tmb_tcp_pipe_wrap`` on 0d15a2c).
     - Low
     - ``retx_busy`` counts the pin from its registered copy. A new pin
       always comes from the request accepted two cycles before it, which
       ``retx_busy`` still counts in the cycle the pin appears, so no cycle
       of a retransmission goes uncounted. An OPEN waits one cycle longer
       after the pin's release (interface section 10.3.2).
     - tb_tcp_state (reopen after the pin release, 8 cycles in the run),
       a_pin_from_request, tcp_retx_pin_ack_race

The cases below were worked through for the bounded change of template
while it was designed. None showed a fault beyond TS-18.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Result
   * - A template access meeting the change
     - The change reads the descriptor exactly as a request does, from copy
       A, or from copy B in the cycle in which the host writes copy A. A host
       read of copy B and a publish of another template in any cycle around
       the change leave its descriptor and its cycle unchanged.
   * - A change in S or S+1
     - The frame is withdrawn in the cycle of the change through the
       decision abort, whatever the request channel does. Only the entry
       into admission waits, so /S/ still never reaches the wire.
   * - A field for an order whose change waits
     - Only cycle t+1 is left for it. The field still ends the order with
       TEMPLATE, because the new field map is not known before the checks.
   * - The second admission
     - It reads the credit table as a request does, with the order's old
       length returned and the two admissions before it taken off, so a
       change right behind a request, and a request right behind a change,
       count each other's bytes on one session.
   * - Two changes in consecutive cycles
     - Changes of different orders enter one per cycle, and a change of the
       order whose change is in its checks reads the length those checks
       write at the same edge.

5.2 Independent review
----------------------

The three changes were then read by a reviewer who had no part in them,
from the requirements, the plan, the changed sections of the specification
and the RTL differences. Unit benches and the cfg, tcp and tx lists were run
on a copy of the integration, and two findings were reproduced or measured
in simulation. The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - IR-1
     - The merge of the frame builder change dropped the end of a task in
       the spec_tx unit bench, which then did not build, so none of its
       cases ran on the integration.
     - High
     - The two lines were restored, and every merge runs the unit benches
       before it lands.
     - make test (tb_spec_tx)
   * - IR-2
     - A second change waits behind a request while the order's first
       change fails its checks (or a field ends the order). The waiting
       change does not enter in the next cycle and the request of that
       cycle is admitted, where section 3.5 said it was refused with CHANGE.
     - Medium
     - The design is kept, because admitting the request is the better
       outcome. Section 3.5 and the table of section 9 now state it.
     - tb_spec_tx (waiting change of an ended order: a first change that
       fails its checks, and a field beside the entering change)
   * - IR-3
     - A descriptor whose segment connects stored segments takes 5 cycles
       more for each of them (6, 11, 16 and 21 cycles measured for 0 to 3),
       while section 12.5.4 gave at most 8 cycles without exception.
     - Low
     - Section 12.5.4 and the unit document give 6 cycles plus 5 for each
       connected segment.
     - tb_tcp_rx connect rate (0 to 3 connected segments)
   * - IR-4
     - The wait-state table of section 6.1 gave at least one wait state for
       a CMD write, where the design and section 6.5 give two.
     - Low
     - The table says at least 2.
     - host_regs (CMD write wait states)
   * - IR-5
     - Three review rows stood outside their table and did not render.
     - Low
     - The rows of this section are in one table.
     - none
   * - IR-6
     - a_change_wait_bound held by construction, and a_change_waits_once
       looked only at queued contexts, so a pending change bit left set on
       an offered or started context was not checked.
     - Low
     - a_change_wait_bound is removed, and a_change_waits_once is written
       on the pending bits of every live context.
     - tb_spec_tx, the tx list and make formal pass with it

The reviewer found no fault in the other cases worked, which are listed
below.

* Changes and requests in every cycle, a second change in the entry cycle
  of the first, and an abort, STALE or WINDOW withdrawal at the entry
* A grant or offer in the cycle of a change
* APB transfers back to back, every PSLVERR case and a CMD write waiting
  for ``cmd_ready``
* A resolver MAC write against an APB write of the same session, and the
  IRQ_STATUS, SESS_EVENT and counter rules
* Descriptors of a session before, in and after the apply cycle of a
  registered OPEN or CLOSE

Timing of the new paths, the ARP bounds of section 11.3 after the
resolver's inputs gained a register, and the input registers of the host
FIFOs were not reviewed.

5.3 Review of the timing and echo option changes
------------------------------------------------

A later set of changes, made for timing and for the echo options, was read
in the same way by a reviewer who had no part in it. The changes read are
listed below.

* The registered control-segment pick and the open interlock of
  tmb_tcp_state (TS-21, TS-22)
* The per-context session fields, frame register loads and patch trees of
  tmb_spec_tx, with the SPEC_EN admission edge of interface section 6.5
* The Record Route and Timestamp updates, unanswered requests and reply
  latency bound of tmb_ctl_proto (interface sections 11.4 and 11.6)
* The split request end of tmb_retx_buf
* The one-hot read ports of tmb_tcp_rx

The unit benches of tcp_state, spec_tx, ctl_proto and retx_buf were run on
copies of the changed units and passed, the spec_tx and ctl_proto benches
with added cases. The finding is listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - IR-7
     - Section 11.6 bounds the reply's /S/ at 48 cycles after the request's
       /T/ on an idle transmit port with no other frame waiting or being
       sent, and section 11.4.5 relies on that bound for the timestamp
       count. With BUCKET_RATE[1] set to 0x100 and BUCKET_BURST[1] to 64, a
       66-byte ACK leaves the CTRL bucket 2 bytes below zero. An echo
       request that arrives as the ACK ends then has its reply held by
       tmb_tx_sched for about 512 cycles while the port is idle. A pause of
       the priority of CTRL_URGENCY (802.3x, or 802.1Qbb on its PCP) holds
       the reply in the same way.
     - Low
     - Section 11.6 now gives the bound only while the CTRL bucket allows a
       start and neither an 802.3x pause nor a PFC pause holds the priority
       of CTRL_URGENCY, and says that an empty bucket or a pause holds the
       reply as long as any CTRL frame. No RTL change was needed.
     - Read from tmb_tx_sched, whose ARP source requests only while its
       priority is not paused and the CTRL bucket allows a start, and from
       its unit document (section 4). Not simulated. ctl_reply_latency runs
       with the buckets disabled and no pause.

The reviewer found no fault in the other cases worked, which are listed
below by unit.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - Cases worked
   * - tmb_tcp_state
     - A control-segment request meeting a RESET written back in the pick,
       read or serve cycle of its session. An OPEN held across the hand-over
       from the request flags to the frame count, which happens at one edge.
       Back-to-back control frames (the next frame reaches the last stage in
       the cycle in which an 8-beat frame ends). The ACK of a SYN-ACK, which
       reads the receive mirror two cycles after the OPEN lane is written.
       The FIN hold decided in stage E. An open event ready in every cycle
       from the last cycle of a pin to two cycles after it, with a new pin
       that always follows the request accepted two cycles before.
   * - tmb_spec_tx
     - A MODE write of SPEC_EN whose last access cycle is R - 1, R or R + 1
       against requests of one session in R and R + 1 (simulated, the order
       of R takes the new value for R - 1 and R only, and the order of
       R + 1 always). The per-context copies against writes in the
       allocation cycle and a context released and allocated again. A field
       two, one and zero cycles before the beat that carries it. Patch lanes
       decoded one beat ahead, and TSval and the header sum one phase later,
       which are read in S + 4 or later.
   * - tmb_ctl_proto
     - Record Route, Timestamp and a complete or incomplete source route in
       one request. Record Route and Timestamp full, with partial room and
       with overflow counts 14 and 15. A listed Timestamp address. Partial
       room before a malformed option. Unanswered requests back to back with
       an ARP request and ahead of a routed echo (simulated, with the
       expected replies of the bench's serial walk, whose outcomes were
       checked against section 11.4 by hand). Two requests committed 8
       cycles apart against the view.
   * - tmb_retx_buf
     - The range end across the 2^32 wrap, where the carry of the 12-bit low
       sum selects the incremented upper bits and a length below 2,048 bytes
       never carries twice. The unit bench's session near the wrap passes.
   * - tmb_tcp_rx
     - A read port addressed by registered lines returns the entry that a
       registered read with a bypass of the address cycle would give, in the
       apply cycle of a control change too.

The fast retransmit, the request to /S/ and the reply bound of
tmb_ctl_proto were recomputed. None of the changes adds a cycle on the
first two paths, and the unit offer of an echo reply was measured at 15 of
its 16 cycles.

The five changes were then run together, on the integration at e4880f4
with tmb_tcp_state of cb1a1f6, and lint, elab and the tx, tcp, cfg and soak
lists (122 runs) passed. The runs measured 4 cycles from request to /S/, an
abort in 1 beat, fast retransmits in 30, 30 and 31 cycles, a busy link of
100%, and echo and ARP replies at most 39 cycles after the request's /T/.
The formal proofs and the timing runs were not rerun, and the timing
figures and wrappers, the constraint change, the mutant table and the known
issues edits of these changes were not reviewed.

6 Review of the per-session tables in register files
====================================================

Every per-session table over 4,096 bits that is read by a session index was
moved onto 1R1W register files (``tmb_sess_ram`` over fakeregfile_64x64),
one copy per read port, with the read registered as before and a write that
meets a read of its session returned from a register at the output. The
register files are not reset, so every table writes its reset record into
each entry in the first SESSIONS cycles after reset, and the order request
channel and APB are held until then. The moved tables are the session
configuration and admission mirror copies of tmb_spec_tx, the configuration,
connection and snd_una copies of tmb_retx_buf, the mirror and configuration
copies of tmb_tcp_state, and the session configuration of tmb_host. One
reviewer with no part in the plan read the requirements, the common plan and
the plan of each unit, and worked the cases below through them.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - RF-1
     - An order request arrives late in its cycle. Its session still
       selected rcv_nxt and the two credits from 64 flop entries in cycle 0,
       a registered select of about 50 bits behind the port, which is the
       shape that failed by 523 ps in tmb_tcp_rx and by 1,854 ps in the
       contexts of tmb_spec_tx.
     - High
     - The request port drives only a decode register. rcv_nxt and the
       credits are selected in cycle 1 by the registered one-hot session,
       the credits from a one-cycle-old copy, so every admission answer is
       the one the cycle-0 select gave. No port cycle moves.
     - tb_spec_tx, test_tx_latency (4 cycles), the tx and tcp lists
   * - RF-2
     - A CLOSE or RESET command, or an order request, is taken in the first
       cycle after reset, inside the sweep. The unit reads a register file
       whose output still holds a record from before the reset, so a RESET
       can send an RST for a session that was never opened.
     - Medium
     - tmb_spec_tx takes a request only when its tables are ready.
       tmb_tcp_state takes transfers from cycle 2 (interface section
       10.7), but no event issues and no segment or expiry leaves its input
       register until its tables are ready.
     - tb_spec_tx (request held from cycle 1), tb_tcp_state (commands held
       from cycle 1, reset in mid-sweep), reset_sweep_first_access
   * - RF-3
     - An APB configuration write in the first cycles after reset reaches
       ``scfg_wr``, which has no ready, while the other units sweep, and is
       lost in their copies while tmb_host keeps it.
     - Medium
     - tmb_host holds APB until its tables are ready, and every table
       starts its sweep on the same cycle. The unit benches write their
       tables only after the sweep. The hold landed together with the first
       swept table.
     - reset_sweep_first_access, the cfg list (reset_cfg_copies,
       apb_sess_read_timing), tb_host_regs
   * - RF-4
     - At 8 sessions a retransmit bank and the template payload RAM are 128
       rows of 256 bits and a descriptor copy 32 rows, which no macro
       matches, so they fell back to flop arrays the flow refuses.
     - Medium
     - These RAMs keep at least 256 rows, and a shallower RAM over 4,096
       bits takes one macro with its upper words unused.
     - ``make lint``, ``make elab`` and reduced_orders_retx at 8 sessions,
       and the tmb_retx_buf testbench at 8 sessions
       (``make test-unit-reduced``)
   * - RF-5
     - The builder, send and pipeline wrappers fed the table reads from
       stand-in flops, about 170 ps earlier than a macro output behind the
       bypass mux, so their slack read too good.
     - Low
     - The send, pipeline, issue, control and context wrappers held the
       register-file copies with their macros. The wrappers were removed
       once the units were timed whole, with the macros in place.
     - ``make synth-unit UNIT=tmb_retx_buf`` and ``make synth-unit
       UNIT=tmb_tcp_state`` (``doc/timing.rst`` section 7.2)
   * - RF-6
     - An order request or APB access in the first cycle after reset was to
       be taken by the architecture and interface section 8, and is now held
       for SESSIONS cycles.
     - Low
     - The change is stated in the architecture document section 2.6 and
       interface sections 6.1 and 8, with the first cycle of each port.
     - reset_sweep_first_access, test_tx_reset, tcp_reset_mid_traffic
   * - RF-7
     - The bench of ``tmb_sess_ram`` counted a write of the neighbouring
       session as a read that follows a write of its own session.
     - Low
     - The bench counts a read whose session was written in the cycle
       before, and requires one.
     - tb_sess_ram

The cases that found no fault were a write meeting a read of its session in
the same and the next cycle (write-backs, mirror, APB and resolved-MAC
writes), two read ports of one table at one session or at two, a reset in
mid-sweep, traffic at the ports during the sweep (XGMII RX frames, field and
decision transfers, raw host frames), an order request and an APB access in
the first cycle after the sweep, back-to-back orders of one session, and an
RTO with a new order of one session. The request to /S/ of 4 cycles, the
abort within 1 beat, the fast retransmit within 32 cycles and the receive
rate of 37.2 Mpps were recomputed and keep their cycles, because no table
read or write moves cycle.

7 Review of the order-path pipeline
===================================

The pipeline of tmb_spec_tx was planned again to meet the clock: admission,
pause and start order (architecture document sections 2 and 3), the field
merge into a registered output beat, the checksum patch applied by tmb_tag
one stage after its beat, decisions and the direct abort and commit path
(sections 4 and 5), and the paths into tmb_tx_sched, tmb_tag and tmb_mac with
their share of the period (section 6). The plan moves three cycles that the
interface specification states: the readies of the order channels are low in
the first cycle after reset, a field is taken until D-1, and internal aborts
reach spec_abort one cycle after their cause. The strategy drives ord_dec
from flops.

In admission and the start order, pause_prio is registered at the unit's
input, the reservation of an admission is applied from a register stage one
cycle after the checks, the field map and the data of the allocated context
are loaded whatever the checks give, and the start order is registered and
replicated per quarter of the load bundle. The request to /S/ of 4 cycles,
the answer in cycle 2 and the grant in S = 2 on an idle port are kept. The
pause reaches admission and the start order one cycle later, and an order
that becomes eligible by another event than its admission is offered one
cycle later (interface sections 3.2 and 3.4).

The plan was reviewed against the following cases, worked cycle by cycle: a
pause that starts in the request's cycle, back-to-back requests of one
session and of four sessions, a request in the cycle an order ends, a change
of template in S+1 and in S+2, an abort in the grant cycle, in S+1 and in the
cycle before the FCS, a commit in the last cycle the MAC samples it, and a
field in its last cycle for beat k and for the checksum beat.

The findings of the review are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SR-1
     - On an idle port the pause of an order's class rises in cycle 1 of its
       request. The order is admitted and offered in cycle 1, and the
       scheduler does not grant it, because it reads the pause of the cycle
       before its grant. The builder holds the offer until the pause ends,
       so an order of an unpaused class requested in cycle 3 starts about
       8q cycles later. The same holds for an order picked in the cycle in
       which its pause rises behind a frame.
     - Major
     - An offered context whose class is paused in pause_q is withdrawn
       through spec_abort in that cycle and returns to queued (architecture
       section 3.2, interface section 3.6). The withdrawal is formed from
       registers, and the scheduler never grants in its cycle.
     - tb_spec_tx test_pause_offer (the unpaused order starts in its cycle
       2) and test_pause_pick (pause rising one cycle before the pick, in
       it, and three and four cycles after it), test_tx_pause_head
   * - SR-2
     - A field whose index the field map does not enable, sent to a started
       frame after the checksum beat, was late by the plan's definition and
       would end a frame that must commit (interface section 3.1).
     - Minor
     - A field is late only when its index is enabled in the field map, a
       register of the context, as before the change.
     - tb_spec_tx (late-field case, index 6 in S+5, S+8 and S+12 in both
       modes), test_tx_field_edges
   * - SR-3
     - The plans disagreed on the cycle of a withdrawal behind a late field,
       and interface section 6.5 still gave the offer behind a late field in
       the cycle after the field and a late field behind a decision abort
       one cycle later.
     - Minor
     - One text for spec_abort (one bit per context, several in one cycle).
       Interface section 6.5 gives the offer behind a late field two cycles
       after the field. The pause rows of the timing and limitations sections
       leave with the registered pause.
     - tb_spec_tx (offer after abort, wire abort sources), cfg_write_edge,
       test_tx_start_behind
   * - SC-1
     - An order requested on an idle port while a priority of another class
       was paused was granted in R+3, so /S/ came 5 cycles after the request
       (top-level test of a PFC pause beside an order). The scheduler made
       its early pick of the order source only while no class was paused.
     - Major
     - The early pick of the order source needs only that the source offers
       no frame, because tmb_spec_tx offers a frame only when its class was
       not paused in the cycle before the grant.
     - test_tx_pause_request, tb_tx_sched
   * - SC-2
     - After the fix of SC-1, an order whose priority's pause rose in cycle 1
       of its request was offered in cycle 1 and granted in cycle 2 by the
       early pick, while tmb_spec_tx withdrew the same offer for the pause
       (assertion a_pause_no_grant, top-level test of a pause around the
       request).
     - Major
     - A new order offer is hidden from the scheduler in its first cycle when
       its class was paused in the cycle before, and tmb_spec_ctx takes no
       grant in that cycle.
     - test_tx_pause_request, test_tx_pause_offer

8 Review of the timeout recovery, timestamp echo and ARP key changes
====================================================================

Three behaviours of the TCP stack were changed: after a retransmission
timeout the lost flight is requested again in pieces from a retransmit point
(interface sections 10.4.3 and 10.4.4), the ACK that a segment requests
echoes that segment's TSval (sections 10.3.1 and 12.6), and the ARP cache is
keyed by the VLAN and the next-hop address (section 11.3.3). A reviewer who
had no part in them read the specification and microarchitecture text of the
three changes and worked cases through them: operations on one session in one
cycle, held requests behind a busy channel, a second expiry, a close or reset
in mid-recovery, the wrap at 2^32 with window scale 14, coalesced and
duplicate ACKs, a VLAN write between an OPEN and the reply, a shared next hop
and a full cache. The RTL was not read. The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - TR-1
     - Held requests were picked lowest session first, with a whole-flight
       request ahead of a piece only within its session. A held fast
       retransmit of session 40 could wait behind every piece of sessions 0
       to 39.
     - Medium
     - Held requests are picked in two levels: every held whole-flight
       request (fast retransmit, partial ACK, expiry) of any session, lowest
       first, before any piece (interface section 10.4.4).
     - tb_tcp_state (pieces of a low session pending behind a busy channel,
       then a fast retransmit of a high session)
   * - TR-2
     - A piece already presented on the request channel when a second expiry
       writes back, with ready held low by a long pause. The piece is either
       withdrawn, which the channel forbids, or sent before the expiry's own
       request for the same bytes, so two segments leave with cwnd at one
       SMSS.
     - Medium
     - None yet. Listed in the known issues.
     - Not tested
   * - TR-3
     - A third duplicate ACK during timeout recovery left the pending pieces
       set, so pieces followed the fast retransmit, two requests for one
       entry into recovery, and on the direct path the next piece repeated
       the fast retransmit's bytes.
     - Medium
     - The third duplicate ACK that enters recovery drops the pending pieces,
       as an expiry does (interface section 10.4.4).
     - tb_tcp_state (three duplicate ACKs with two pieces pending, direct and
       held paths)
   * - TR-4
     - With timestamps, congestion control counts in SMSS (1,460) while
       pieces are 1,448 bytes, so every slow-start ACK of a full segment
       leaves a 12-byte piece and cwnd grows faster than TCP Congestion
       Control (RFC 5681) allows.
     - Low
     - None yet. Listed in the known issues.
     - Not tested
   * - TR-5
     - A delayed ACK that covers two segments echoes the second segment's
       TSval, where TCP Extensions for High Performance (RFC 7323) section
       4.3 echoes the first. ts_recent is updated by any accepted newer
       TSval, without the condition SEG.SEQ <= Last.ACK.sent.
     - Medium
     - None yet. The condition needs the acknowledgment number of the last
       ACK sent per session. Listed in the known issues.
     - Not tested (tb_tcp_state test_tsecr_echo checks the rule as
       specified)
   * - TR-6
     - The duplicate ACK of an accepted out-of-order segment echoes that
       segment's TSval, where RFC 7323 section 4.3 echoes the last segment
       that advanced the left edge.
     - Medium
     - None yet, same cause as TR-5. Listed in the known issues.
     - Not tested
   * - TR-7
     - A segment that waits behind an earlier event of its session has its
       ACK flag set at its transfer, so the ACK can be picked before the
       segment enters the pipeline and echo the older value, against the
       sentence of interface section 10.3.1 that the requesting segment is
       always counted.
     - Low
     - None yet. Listed in the known issues.
     - Not tested
   * - TR-8
     - A session with a C-tag of VID 0 (priority tagging) keyed its entry
       apart from an untagged reply, so nothing was learned and the open
       failed with ARP_FAILED, and the reverse failed too.
     - Medium
     - A lone C-tag with VID 0 is taken as untagged in the key of lookups
       and of learned frames (interface section 11.3.3). An S-tag with a
       C-tag of VID 0 stays a VLAN of its own, listed in the known issues.
     - tb_ctl_proto (priority-tagged lookup with an untagged answer, the
       reverse, and an S-tag with a C-tag of VID 0)
   * - TR-9
     - A VLAN write between an OPEN and the ARP reply binds the session to
       the old VLAN's MAC while its frames carry the new VLAN.
     - Low
     - None yet. Listed in the known issues.
     - Not tested

9 Review of the drain sequencer of tmb_tcp_rx
=============================================

The removal of connected reorder slots was moved out of the header stage of
tmb_tcp_rx into a drain sequencer of its own (tmb_tcp_rx microarchitecture
section 2, interface sections 12.5.3 to 12.6). A reviewer who had not seen
the RTL read the plan, the requirements and interface sections 10.3 to 10.4
and 12.3 to 12.7, and worked cases through it with the plan's stage timing.
Nothing was simulated in the review. The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - RD-1
     - Session A has seven stored segments and its hole fill ends at F. A
       64-byte segment of A ends at F + 10 and the third duplicate ACK of
       session B at F + 21. A's second descriptor waits in H1 for A's drain
       event and holds every descriptor behind it, so B's event leaves at
       about F + 50 and its fast retransmission starts about 42 cycles after
       the duplicate ACK, against 32.
     - High
     - None in this change. Removing every connected slot in a fixed time
       would need an 8 x 8 reach matrix and a multi-slot drain command.
       The wait was mended later by the set-aside buffer, with ingress frees
       kept in descriptor order by ordinals (section 10).
     - tcp_fast_retransmit_behind_drain_ack
   * - RD-2
     - Session A has one stored segment and its hole fill ends at F. The
       third duplicate ACK of B ends at F + 10. A's immediate ACK is offered
       at about F + 33 and takes the idle transmit port, so B's fast
       retransmission starts at about F_B + 35. The same collision exists
       without the drain sequencer.
     - High
     - None in tmb_tcp_rx. The control frame is picked by the transmit
       scheduler, which must be planned apart. Listed in the known issues.
     - tcp_fast_retransmit_drain (34 and 37 cycles behind fills of one and
       two stored segments, a known failure)
   * - RD-3
     - R = 1000 with [1100, 1150) and [1160, 1300) stored, then [1000,
       1200) arrives. The plan compared a further slot with the end of a
       released slot, which would stop with [1160, 1300) still stored.
     - Medium
     - The RTL compares a further slot with the larger of R and the slot
       end. The plan text was corrected, and tmb_tcp_rx_drain asserts that
       no slot of the session starts at or below R when a drain stops.
     - tb_tcp_rx drain release (both slot orders), assertion a_none_left
   * - RD-4
     - A CLOSE of A applies while A's hole fill is in H2 to H4. The plan did
       not say that the killed event is never handed off, so a drain could
       start from an R that was never written.
     - Medium
     - The mark for a drain is cleared with the kill, and a Step acts only
       on a slot that Select found. Stated in the plan.
     - tb_tcp_rx drain control (CLOSE and OPEN 1 to 23 cycles after the
       fill), tmb_tcp_rx_slots
   * - RD-5
     - A2 of A waits in H1 for A's drain event and leaves H1 in the cycle
       after its transfer, and a CLOSE of A applies one cycle later. A2 is
       killed, while interface section 12.5.5 counted it as taken long
       before and complete.
     - Medium
     - Interface sections 12.5.3 and 12.5.5 count such a descriptor as taken
       in the cycle of the transfer, so the kill rule and the state sample
       apply from there.
     - Not tested
   * - RD-6
     - Hole fills of A (c = 2) and C (c = 1) back to back. If the event
       register were chosen while C's event waits for its hand-off, A's held
       event would never leave and ``seg`` would hang.
     - Medium
     - The event register is chosen only when its event is not waiting for
       a hand-off, as the RTL does. The plan text was corrected.
     - tb_tcp_rx drain back to back
   * - RD-7
     - A held event is presented and held one cycle by tmb_tcp_state while
       the event of B (H4 in the same cycle) waits, and B's event is held
       one cycle too. The next descriptor has its H4 one cycle after the
       bound E_B + 7.
     - Low
     - Interface section 12.6 bounds it, now with the term M_j + 7.
     - Not tested
   * - RD-8
     - The rate rule of interface section 12.5.4 named only a second hole
       fill as holding later descriptors, and said that an OPEN leaves R at
       the end of the last slot drained.
     - Low
     - Section 12.5.3 now describes the removal queue and the set-aside
       descriptors that replaced both holds, and section 12.5.5 gives the
       end of the last slot drained for a CLOSE only.
     - None needed
   * - RD-9
     - The plan did not say that reset clears the held event register, the
       lock and the sequencer state, and no test reset the unit during a
       drain.
     - Low
     - All three are reset in the RTL, which the plan now states.
     - tb_tcp_rx reset drain (reset 4, 8 and 12 cycles into a drain)

10 Review of the set-aside buffer and removal queue of tmb_tcp_rx
=================================================================

The header stage of tmb_tcp_rx was changed so that a descriptor of a
session whose removal runs or waits is set aside and descriptors of other
sessions pass it, and so that a second hole fill's removal waits in a queue
instead of the event register (tmb_tcp_rx microarchitecture sections 2.2
and 2.3, interface sections 12.5.3 to 12.6). A reviewer who had not seen
the RTL read the plan, the requirements and interface sections 10.4.2,
10.4.4 and 12.3 to 12.7, and worked cases through it with the stage timing
of the specification. Nothing was simulated in the review.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - RS-1
     - Session A has two descriptors set aside. The first is taken again,
       finds the second in the buffer and is set aside behind it, and the
       two swap for ever with ``rxd_ready`` low.
     - High
     - A descriptor taken from the buffer carries a flag into H1 and goes on
       to H2 without the test. Assertion a_reissue_free checks that its
       session is not bound.
     - tb_tcp_rx aside pass and aside payload, the tcp_rx slot proof
   * - RS-2
     - A fill of A connects three stored segments, a descriptor of A is set
       aside, and a descriptor of B is taken in the cycle of A's event
       transfer. The set-aside descriptor writes 6 or 7 cycles after the
       bound X_q(j) + 4 of interface section 12.6.
     - Medium
     - A set-aside descriptor is taken in the cycle of its session's event
       transfer when no descriptor is taken from ``rxd`` then, and writes
       4 cycles later as before. The rule of section 12.6 was restated with
       the term X_q(j) + 11 for a descriptor still in the header stage and
       terms for set-aside descriptors taken ahead of others, and
       tmb_rx_parse counts set-aside descriptors against its queue of eight.
     - rx_effect_load, rx_effect_load_drains
   * - RS-3
     - Sections 12.5.2 to 12.5.5 still said that only a removal's event is
       passed and that a descriptor of the draining session waits in H1, and
       the cycle in which a set-aside descriptor is taken again was not
       given in terms of the ports, so a CLOSE near it had no defined
       outcome.
     - Medium
     - The sections were rewritten, and section 12.5.3 gives the cycle from
       the event transfer and the take from ``rxd``.
     - tb_tcp_rx aside control (CLOSE and OPEN around the take)
   * - RS-4
     - A fill of A connects seven stored segments and three descriptors of A
       are set aside. The third duplicate ACK of B arrives as A's event
       leaves, and waits for the three, which are taken first because they
       are older (about 45 cycles to B's fast retransmission).
     - Medium
     - Mended by the take order of section 11: a descriptor on ``rxd`` goes
       ahead of ready set-aside descriptors up to a count of seven and stops
       one taken again in its first three cycles.
     - tcp_fast_retransmit_behind_aside_acks and its three variants,
       tcp_fast_retransmit_among_aside
   * - RS-5
     - A set-aside descriptor with payload is discarded after a CLOSE. If its
       ordinal never completed, no later free would leave.
     - High
     - Every descriptor with payload pushes exactly one DELIVER, COPY or
       FREE with its ordinal, discards included, and the mover frees in
       ordinal order (assertions a_free_next, a_free_once).
     - tb_tcp_rx aside payload and aside control, rx_setaside_payload,
       rx_setaside_close
   * - RS-6
     - The plan did not say what reset does to the set-aside buffer, the
       removal queue, the ordinals and the table of parked frees.
     - Low
     - Reset clears all of them, and interface section 12.7 lists the
       set-aside descriptors and waiting removals.
     - tb_tcp_rx reset aside
   * - RS-7
     - A ninth descriptor taken while the eighth is being set aside would
       have nowhere to go.
     - Low
     - ``rxd_ready`` is low while a descriptor is in the header stage, so the
       count of the buffer includes the entry being written when the next
       descriptor can be taken. Assertion a_put_room.
     - tb_tcp_rx aside full
   * - RS-8
     - The plan gave 34 payload descriptors waiting to be freed as the limit
       of interface section 12.3.3, which gives 32 at the check.
     - Low
     - Corrected in the plan. Both are below the 64 ordinals.
     - None needed

11 Review of the take order of the tmb_tcp_rx header stage
==========================================================

The header stage of tmb_tcp_rx now takes a descriptor on ``rxd`` ahead of
the ready set-aside descriptors until one of them would have more than seven
descriptors ahead of it, and a set-aside descriptor taken again is stopped in
its first three cycles by a descriptor of another session (interface sections
12.5.3 and 12.6). A reviewer who had not seen the RTL read interface sections
12.3.3 and 12.4 to 12.7 and section 10 of this review, and worked cases
through them with the stage timing of the specification (take in T, H1 to H4
in T + 1 to T + 4, event register in T + 5, next take in T + 6, 2 cycles for
a descriptor set aside and at most 4 for a stop). The cases were also run in
a cycle model of the header stage written from sections 12.5.3 and 12.6
alone, not from the RTL, with the shortest delays that the text allows and
frames at least 9 cycles apart, and random loads of that model were searched
for the latest segment and compared with the rule of section 12.6. Nothing
was simulated against the RTL. Cycles in the table count from the F of the
segment named, with d = 1.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - RT-1
     - Segment A1 of session A connects seven stored segments, A2 (F - 9)
       connects one more and A3 (F) is a pure ACK, and frames of other
       sessions S1 to S10 follow from F + 11, 9 or 10 cycles apart. A2 and
       A3 are set aside behind A1's removal, whose event leaves in F + 21.
       A2 is taken again in F + 21, F + 30 and F + 40 and stopped each time,
       and goes on in F + 50 when A3's count reaches 7. A3 then waits for
       A2's removal (event in F + 59), is passed by S4 and S5, is stopped three
       times and writes its own bytes in F + 101 + d, against F + 36 + d
       before this change. The argument of section 12.6 takes as worst case
       a removal started by the first descriptor after C and does not count
       the descriptors that pass q(j) when q(j) is itself set aside, nor its
       removal as a second run. Counted with that section's costs (the first
       removal transferred by C + 47, six descriptors of 8 cycles and a stop
       ahead of q(j), a removal of 9 cycles, then the C + 111 path of j) the
       write comes at about F + 186 + d, not F + 121 + d, and the other three
       totals move by the same amount. The searched loads reached F + 103 + d
       for the write and for the final R, so no load was found that breaks a
       total, but the totals are no longer derived.
     - Medium
     - Open. Neither change was made. Section 12.6 keeps the totals as the
       bound that the design must keep and states that their count does not
       cover this case. Listed in the known issues.
     - Not tested (the totals are not measured)
   * - RT-2
     - Segment A0 of session A connects eight stored segments (F_A), and A1
       to A3 (F_A + 9, 18 and 27) are set aside during its removal, which
       ends in F_A + 42. Frames S1 to S3 of other sessions (F_A + 36, 45 and
       54) pass A2 and stop it twice, so A3's count reaches 7 when S3 is
       taken in F_A + 67. The third duplicate ACK of session B (F_A + 63)
       reaches ``rxd`` in F_A + 75, while A2, taken again in F_A + 73, is in
       H2 and cannot be stopped, and A3 is then taken at the count of 7. The
       ACK is taken in F_A + 85 and writes in F_B + 25 + d, 10 cycles late,
       so its fast retransmission takes about 40 cycles instead of the 30 or
       31 measured without load. At a count of 6 or 7 a descriptor on
       ``rxd`` waits for the set-aside descriptor in flight, and at 7 for
       every ready one up to the descriptor that reached it. The searched
       loads gave at most 10 cycles, and 11 with one-cycle holds of
       tmb_tcp_state.
     - Medium
     - None, because the limit of seven is what bounds the set-aside
       descriptors. RS-4 is mended for its own case. The known-issues entry
       states what a duplicate ACK can still wait for.
     - Not tested
   * - RT-3
     - Section 12.5.3 keeps the largest count over the ready descriptors but
       does not say whether a descriptor in H1 to H3 after a take again is
       among them. If it is left out, A1, set aside behind a removal that
       ends in F + 21 with frames of other sessions every 9 cycles, is taken
       at a count of 7 in F + 55 and stopped in F + 57, because the other
       ready descriptors count 0. It is then taken and stopped in every gap
       and is not written while the load lasts, and its session's later
       segments wait with it. With the descriptor in flight counted, A1
       writes in F + 58 + d.
     - Medium
     - Section 12.5.3 now keeps one count that a take again does not lower,
       and a descriptor taken again stays among the set-aside descriptors
       until its removal, so it counts while in H1 to H3, and each stop adds
       one. The RTL keeps the entry in the buffer while it is in flight and
       stops only below a count of 6 (assertion a_ahead_limit bounds the
       count).
     - Not tested
   * - RT-4
     - Seven descriptors are set aside (D1, whose removal has ended, and A1
       to A6, whose removal runs), A7 is in H1, and E1 of session E, checked
       while seven were set aside and the queue was empty, waits on ``rxd``.
       Then eight are set aside and ``rxd_ready`` is low. If "``rxd`` gives
       no descriptor" means that ``rxd_valid`` is low, D1 is not taken again
       and nothing is taken until A's removal ends. If it means no transfer,
       D1 is taken again and stopped by E1, which cannot be taken, six times
       before it goes on, where section 12.6 counts one stop. Where the stop
       takes E1 anyway as stated ("taken in the next cycle"), an E1 of
       session A would be a ninth set-aside descriptor.
     - Medium
     - Section 12.5.3 now says that no stop is made while eight are set
       aside. The RTL holds ``rxd_ready`` low then and takes a ready
       descriptor again, and tb_tcp_rx checks that case (behind full
       first).
     - Not tested (tb_tcp_rx can drive this case at ``rxd``)
   * - RT-5
     - The term Z_jk + 8 of E_j counts every later segment checked before
       E_j - 4, including segments of j's own session set aside behind it
       and segments taken before j was ready, each at least 8 cycles after
       X_q(j) + 12. In the load of RT-1 the rule gives A3 F + 231 + d
       (design F + 101 + d), and through the terms E_i + 7 and P_(j-1) + 7 it
       gives S1 F + 227 + d and S10 still F + 202 + d, although they pass A3
       and write in F + 15 + d to F + 19 + d. Each bound is above the totals,
       so rx_effect_load cannot tell the new take order from the old one or
       see the passes that mend RS-4. No load was found in which the rule is
       below the design.
     - Medium
     - Open. Listed in the known issues with the looseness of the rule.
       rx_effect_load_drains gained a burst in which a set-aside segment is
       last, so that X_q(j) + 4 still sets bounds.
     - Not tested
   * - RT-6
     - A segment k counts in E_j only when F_k + 11 + d_k < E_j - 4, but a
       descriptor that reaches ``rxd`` in the three cycles after j's take
       stops it. With j taken again in t = E_j - 4 and k on ``rxd`` in t + 2
       at a count below 6, k is taken in t + 3 and writes in t + 7, and j is
       taken again in t + 9 at the earliest and writes in E_j + 9. The rule
       stays above the design only because of the overcount of RT-5.
     - Low
     - Section 12.6 now has F_k + 11 + d_k < E_j, and the test model
       follows it.
     - rx_effect_load, rx_effect_load_drains
   * - RT-7
     - The stop and the count depend on the cycle a descriptor is on ``rxd``
       and on the descriptors taken from it, which a top-level verifier
       cannot see. Sections 12.4.1 and 12.6 give the check in C = F + 10 + d
       but say only through the first table of 12.6 that a descriptor is on
       ``rxd`` from C + 1 when the queue is empty. It is also not stated that
       the count starts afresh when a descriptor's session is bound again by
       an older descriptor of its session, on which RT-1 depends.
     - Low
     - Section 12.6 now states that a descriptor is on ``rxd`` from C + 1
       when the queue is empty. The count is stated as one value that falls
       to 0 only when no set-aside descriptor is ready.
     - None needed
   * - RT-8
     - The tmb_tcp_rx microarchitecture section 2.3 still says that
       ``rxd_ready`` is low while the ready flag is high, that a re-issue
       goes ahead of ``rxd`` and that a taken entry leaves the buffer in the
       next cycle. It does not describe the count or the stop.
     - Low
     - That section was rewritten.
     - None needed

The following were checked and found to hold. The events of one session stay
in descriptor order and ingress frees stay in ordinal order with passes and
stops, because a stopped descriptor keeps its place and its ordinal, a
descriptor of its session taken from ``rxd`` is set aside behind it, and a
descriptor of the same session never stops it. Every set-aside descriptor is
taken within a bounded time when RT-3 is read as above, since each ready
period has at most seven descriptors or stops ahead of it and a descriptor
has at most eight ready periods, one more for each older descriptor of its
session that connects stored segments. A descriptor waiting on ``rxd`` meets
at most one stop, apart from RT-4, and every set-aside descriptor taken ahead
of it was among those counted at its check. The lines of section 12.6 define
nothing in terms of itself except least fixed points, which are finite
because frames are at least 9 cycles apart while each term adds at most 8.
