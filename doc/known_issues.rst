=====================================
Tombolo-TOE Known Issues
=====================================

1 Status
========

One test of ``make test`` is known to fail on the current design,
tcp_fast_retransmit_drain (listed below).
A test that fails is named in ``dv/tests/known_failures.list``, alone or
with its seed, and is listed below with its reason. The long soak of ``make
perf`` (24 seeds from 101, 1,000,000 cycles each) passes 24 of 24 seeds on
the current RTL, with a longest drain of 566,184 cycles, as it did on
c1daf97 and 7ec5430. Seed 132 passes on 7ec5430 (drain 25,131 cycles), and seed 149
passed with a drain of 2,329,157 cycles at 4866b10 and was not run again. The 200,000-frame receive run of ``make perf`` was
also run on the current RTL (37.20 Mpps, no drop).
The soak failures listed before (tcp_soak seed 13, soak seed 202 with
``+rxp_stall=1`` and long soak seed 107) were faults of the soak's model and
are fixed (``doc/verification/soak.rst``, section 1.5). The limits of
the testbench's models are listed in ``doc/verification/limits.rst``.

2 Issues
========

Every failing run, missed or unmeasured target, feature not built and known
weakness of the design is listed below, with its reason or effect.

.. list-table::
   :header-rows: 1
   :widths: 12 28 60

   * - Kind
     - Issue
     - Reason or effect
   * - Weakness of the tests
     - The receive load bound is checked only where the ports show it
     - rx_effect_load and rx_effect_load_drains compute E_j, G_j, D_j, X_j
       and T_j of interface section 12.6 and check the order frames offered
       in E_j + 1 (a fill's own bytes), D_j + 1 and T_j + 14 and the request
       in T_j + 15. The transfer on ``seg`` (T_j) is inside the engine and not
       checked, the entry into the TCB pipeline (T_j + 7) serves only as a
       bound of the soak's TSecr check of control segments, and no test
       reads SND_UNA against the ``mirror_wr`` bound (T_j + 13). The lag
       windows of the other receive tests come from the totals of section 12.6
       under any load (the final R by F + 150 + d and the transfer on
       ``seg`` by F + 152 + d), not from the recurrence. The fixed points of P"_j and E_j never rise past their first
       value in the runs of rx_effect_load and rx_effect_load_drains, and no
       run makes E_h + 7 of E_j or W_j count
   * - Missed target
     - tmb_spec_tx misses setup by 124.2 ps
     - Unit timing of ``make synth`` on 8eb6863 (``doc/timing.rst`` section
       7.2, TNS -583.5 ps). Only the decision path fails: ``ord_dec`` through
       the tag compare to ``spec_abort`` and ``spec_commit``, which has 20%
       of the period inside the unit. Every other class passes. The unit was
       not laid out.
   * - Missed target
     - Reset release into three units fails the top-level run
     - The ``glue`` step of ``make synth`` on 8eb6863 passes every data
       path between units (worst +126.7 ps) and fails on the paths from the
       reset synchronizer to ``rst_n`` of tmb_tcp_state (-1,633.7 ps),
       tmb_spec_tx (-1,496.4 ps) and tmb_host (-187.6 ps), which the unit
       models time to every flop of the unit (``doc/timing.rst`` section
       7.4). The reset release is a recovery path that neither the unit runs
       nor the layouts time, and no reset tree across the units was built.
   * - Not measured
     - ``make synth`` not run as one command after its last fix
     - Its steps were run on 8eb6863 with the make targets of
       ``syn/Makefile`` (synthesis of tmb_top, the eleven ``timing-u``
       targets and ``glue``), after the side-by-side unit runs were fixed
       (``doc/timing.rst`` section 7.2). The whole target fails on tmb_spec_tx
       and on the reset paths of the glue step.
   * - Missed target
     - ``make pnr`` not passed by six units
     - ``make pnr`` lays out every unit (``doc/timing.rst`` sections 1 and
       7.5). tmb_tag, tmb_tx_sched, tmb_mac and tmb_timer at full size and
       tmb_tcp_rx at 8 sessions pass on their current RTL, each laid out
       alone with ``make pnr UNIT=u``. tmb_rx_parse at 8 sessions fails hold
       at BC by 0.2 ps at the address pin of its ingress RAM macro, after
       the repair had left 20 ps on estimated parasitics. This is its second
       layout, and the first, on 40da236, failed by 2.5 ps. The detailed
       routing of tmb_host and tmb_retx_buf at 8 sessions was ended by the
       kernel for lack of memory beside two other layouts and the full-size
       synthesis, after global routing estimated setup slack of +97.1 ps
       and +170.6 ps and hold slack of +20.1 ps, and tmb_ctl_proto was
       stopped in global routing to free memory. tmb_spec_tx, which fails
       its unit timing, and tmb_tcp_state were not laid out, nor was the
       top-level glue. The whole target was not run as one command.
   * - Missed target
     - ``make gate`` not run as one command, and its netlist is of fea18ee
     - The steps of ``make gate`` passed one by one on the 8-session netlist
       of fea18ee (``doc/timing.rst`` section 7.6): reduced_orders_retx
       seeds 1 to 3 on the flattened netlist in Verilator, and 143 of 143
       reset checks from X in Icarus. The target was not run from an empty
       folder, and the netlist is of the RTL before the timing changes of
       tmb_spec_tx, tmb_tcp_state, tmb_retx_buf and ``tmb_sess_ram``. Its
       flatten and Verilator steps need about 12 GB and 14 GB of free
       memory.
   * - Not proved
     - Progress of the reorder slots of tmb_tcp_rx
     - ``make formal`` proves that no slot is lost or handed out twice, but
       not that an owned slot drains within a bound, which depends on the
       peer filling the hole. It is checked only in simulation.
   * - Not proved
     - Order context proof limited to 2 sessions of one connection each
     - The proof of tmb_spec_tx takes four rules of tmb_spec_build and
       tmb_tcp_state as given (grant spacing, the bind 3 cycles after the
       grant, at most 4 commits of a session held before write-back, and
       ``snd_max`` at a binding). They are asserted in every simulation.
   * - Not proved
     - Timer delivery within a bound
     - Early and double expiries are proved bounded (20 cycles at a tick of
       6, 17 at a tick of 2). Delivery within 282 cycles is checked only in
       simulation, because k-induction needs invariants that place every
       armed deadline, and these are not written.
   * - Not proved
     - Mutant M011 waived as equivalent by argument
     - eqy cannot check it because its register matching ignores reset
       values. A SymbiYosys miter passed BMC to depth 12 and was undecided
       by PDR after 20 minutes.
   * - Weakness
     - Second Record Route or Timestamp option not returned
     - Only the first option of each type is updated and returned, and a
       second becomes No Operation (interface section 11.4.2). RFC 1122
       section 3.2.2.6 asks for the options without truncation.
   * - Weakness
     - Local address left in a reversed source route
     - An address equal to ``LOCAL_IP`` is copied as received (interface
       section 11.4). Whether RFC 1122 section 3.2.1.8 asks for its removal
       was not checked.
   * - Weakness
     - Fast retransmit one or two cycles inside its 32-cycle limit
     - It takes 31 cycles for a full-size segment and 30 for a 512-byte
       range, because the scheduler starts a frame on an idle port one cycle
       after its offer and a capture collision in tmb_retx_buf adds a cycle.
       tcp_fast_retransmit_loaded puts a full-size segment and a stalled
       ``rxp`` ahead of the third duplicate ACK and measures a 512-byte range
       only. Behind a hole fill of another session the figure is missed
       (listed below).
   * - Missed target
     - Fast retransmit behind a hole fill of another session
     - tmb_tcp_rx removes stored segments in a drain sequencer beside its
       header stage, sets a later descriptor of the removing session aside
       and queues a second removal, so a duplicate ACK of another session
       no longer waits for a removal. tcp_fast_retransmit_rx_load,
       tcp_fast_retransmit_behind_drain_ack and
       tcp_fast_retransmit_behind_two_drains (``make test``) measure 30
       cycles from the third duplicate ACK to the /S/ of its fast
       retransmission on seeds 1 to 3. tcp_fast_retransmit_drain (``make
       test``, listed as a known failure) puts fills of other sessions 9 to
       26 cycles ahead of the third duplicate ACK, with gaps of 5 lanes and
       ``rxp`` held low, and measures 34, 37, 30 and 30 cycles when the fill
       connects 1, 2, 4 and 8 stored segments, and 30 or 34 and 30 cycles
       behind two fills that connect 4 + 4 and 1 + 7 (seeds 1 and 2),
       against 32. The misses come from the immediate ACK that a fill with
       one or two stored segments requests: it is offered before the
       retransmission and takes the idle transmit port first, and the
       scheduler does not preempt a started frame. This is the second
       attempt. The first, before the sequencer, measured 64 cycles.
   * - Weakness
     - A duplicate ACK can still wait for another session's set-aside
       descriptor
     - A descriptor on ``rxd`` goes ahead of ready set-aside descriptors and
       stops one that is taken again in its first three cycles (interface
       section 12.5.3). It still waits up to 2 cycles when it reaches
       ``rxd`` while a descriptor taken again is in H4 or its event waits,
       up to 5 cycles behind a descriptor taken again while the count is 6
       or eight descriptors are set aside, and for every ready set-aside
       descriptor while the count is 7. The count is 7 when seven
       descriptors (older set-aside descriptors, descriptors taken from
       ``rxd`` and stops) are ahead of a ready one, as after a stop in the
       cycle of a transfer that makes the youngest of seven set-aside
       descriptors ready. tcp_fast_retransmit_among_aside (``make test``)
       sweeps the third duplicate ACK over 34 offsets around the
       transfer of another session's removal behind two or three of its
       set-aside pure ACKs and measures 30 to 32 cycles over seeds 1 to 10,
       32 where the ACK meets the pure ACKs being taken again. The
       count and the stop are checked cycle by cycle only in the unit
       testbench (tb_tcp_rx), and no top-level test measures a duplicate
       ACK that waits at a count of 6 or 7.
   * - Weakness of the tests
     - Take order of tmb_tcp_rx in the cycle of a transfer not tested
     - Two cases of interface section 12.5.3 were read from the RTL of the
       header stage and are not checked by a test: a stop in the cycle of a
       transfer that raises the count to 7, so that the descriptor on
       ``rxd`` waits for the ready descriptors, and a ready descriptor of
       another session taken in the cycle of a transfer ahead of older
       descriptors of the transferred session. The cycle model of tb_tcp_rx
       takes the oldest ready descriptor in that cycle, counting those of
       the transferred session, so it does not follow the second case. The
       order of one session's descriptors is kept in both cases.
   * - Weakness
     - An acknowledgment that arrives before its commit enters is ignored
     - Interface section 10.4.5 lets a commit wait for the segments of its
       session and earlier commits, up to D + 847 under the load rule of
       section 12.6. Until it enters, an acknowledgment of its bytes is
       above snd_max and only requests an ACK, so a peer whose last ACK of
       those bytes meets the wait leaves them to the retransmission timer.
       The bound rests on the totals of section 12.6 and is not measured,
       and no test puts segments of the commit's own session or earlier
       commits ahead of a waiting commit (its terms a and m).
   * - Not proved
     - Receive totals under any load for a segment set aside behind a
       set-aside descriptor's removal
     - Interface section 12.6 gives F + 121 + d for the write of a segment's
       own bytes, F + 150 + d for its final R, F + 152 + d for its transfer
       on ``seg`` and F + 159 + d for its entry into the TCB pipeline,
       counted from the costs of the design for a segment set aside behind
       its session's removal and then behind up to seven descriptors (older
       set-aside descriptors, descriptors from ``rxd`` and stops), whose own
       removal waits for removals of later segments. The count does not
       cover a segment set aside behind a removal started by an older
       set-aside descriptor of its session, which also waits for the
       descriptors that pass that one (review RT-1). Counted with the
       section's costs, that chain reaches about F + 186 + d for the own
       write, and the other three totals move by the same amount. Random
       searches of a cycle model of the header stage written from the
       interface (not of the RTL) reached F + 103 + d, inside every total.
       The design before set-aside descriptors had F + 130, 133, 135
       and 142, and two attempts at a joint count of slots, locks and
       arrival spacing did not bring the last three under those figures.
       Searches of a cycle model of the header stage before descriptors on
       ``rxd`` passed set-aside ones (not of the RTL) reached F + 45 to
       F + 54 + d. No test measures the totals.
   * - Weakness
     - The receive load rule is looser than the design
     - The per-segment rule of interface section 12.6 charges 7 cycles for a
       descriptor that was set aside in 2, 8 cycles (Z_jk + 8) for every
       later segment that reaches ``rxd`` before a set-aside segment is
       taken, also one taken before the transfer, and every later removal
       that could be ahead of a set-aside segment's removal (W_j). A
       set-aside descriptor and a later segment on ``rxd`` are counted both
       ways (Z_jk + 8 of E_j and E_i + 7 of P"_k). Its bounds therefore grow
       with the history of the load and can pass the totals, which come from
       the queue limit instead. In rx_effect_load_drains a bound of a
       segment's own write lies up to 102 cycles after F_j + 15 + d_j (37
       with the rule before Z_jk), and no run makes E_h + 7 of E_j or W_j
       count.
   * - Weakness of the tests
     - The soak does not compare its timeout count with RETX_TIMEOUT
     - The soak's model places every retransmission either as a fast,
       partial-ACK or timeout frame, but its count of timeouts is not
       compared with the RETX_TIMEOUT counter (184 against 179 over long
       soak seed 107), so an expiry that leaves no frame, or a frame taken
       for the wrong cause, is not caught by the count.
   * - Weakness
     - SYN in a synchronized state is dropped without a challenge ACK
     - A SYN without ACK in a synchronized state meets the row "ACK not set"
       of interface section 12.5.2 and changes nothing. TCP (RFC 9293
       section 3.10.7.4) asks for a challenge ACK.
   * - Weakness
     - A FIN taken in order can be acknowledged twice
     - tmb_tcp_rx requests an ACK at once for the FIN and the write-back of
       the close requests another, so the peer can see one duplicate ACK
       (interface sections 10.4.6 and 12.5.2).
   * - Weakness of the tests
     - Urgency cycle of host frames and echo replies checked by port bounds
     - Interface section 6.5 gives the cycle by an internal event (the first
       beat entering the host FIFO's output buffer, the reply leaving the
       head of its queue). cfg_urgency_host_edge and cfg_urgency_echo_edge
       check only the bounds that follow at the ports: a write in force by
       the last ``htx`` beat or the request's last FCS byte applies, one
       whose last access cycle is 3 (host) or 4 (echo) cycles before /S/ or
       later does not, and each frame carries one entry whole.
   * - Weakness
     - Missing M4 to M5 vias along one macro edge of tmb_retx_buf
     - The power grid step reported 218 PDN-0110 warnings ("No via inserted
       between M4 and M5"), all on VDD along the pin edge of one macro
       (``make synth-unit UNIT=tmb_retx_buf`` on 39738c6 and 86c36aa). The
       flow goes on, and the effect on the supply of the cells there was not
       analysed.
   * - Weakness
     - Keepalive probe count saturates at 15
     - The count of unanswered probes is 4 bits, which is also the largest
       KEEPALIVE.PROBES, so the limit is at most 15 probes. PROBES 0 probes
       for ever (interface section 10.5.4).
   * - Weakness
     - TSecr of a delayed or duplicate ACK is the newest TSval (review TR-5
       and TR-6)
     - ts_recent takes the TSval of every accepted segment that is not older
       (interface section 10.4.2), and a control segment echoes it from the
       segment's entry into the pipeline (section 10.3.1). TCP Extensions for
       High Performance (RFC 7323) section 4.3 takes TS.Recent only from a
       segment that covers Last.ACK.sent, so an ACK of two delayed segments
       echoes the earlier one and a duplicate ACK of a hole echoes the last
       segment in sequence. Here both echo the newest, so the peer's RTT
       samples from such ACKs leave out the delayed-ACK time.
   * - Weakness of the tests
     - Every assertion off while tb_tcp_state drops ``ctrl_ready`` in a frame
     - ``a_ready_held`` checks that the scheduler holds ready inside a frame,
       and the simulator's ``$assertoff`` ignores its scope, so all
       assertions are off in the cycles of the drop (42 cycles of the run).
       The testbench checks there that every held beat stays on the port
       and that every frame arrives whole.
   * - Weakness
     - Timer actions wait until cycle 80 of their tick
     - Every expiry is held until cycle 80 of its tick so that its cycle
       follows from the tick alone (interface section 10.5.5), which delays
       each timer action by up to 80 cycles against a timer that fires as the
       wheel finds it. A timeout retransmission starts in cycle 100 of its
       tick on an idle link.
   * - Weakness
     - Held retransmit pieces are served lowest session first
     - A session whose timeout recovery has a long range sends all its
       pieces before the pieces of higher sessions (interface section
       10.4.4). With a 4 KiB ring and an SMSS of at least 64 bytes this is at
       most 64 frames. Held fast retransmit, partial ACK and RTO requests go
       ahead of every piece, but among themselves they are also served
       lowest session first, so a held request of a high session waits as
       long as lower sessions keep raising such requests. A held RTO request of a higher session
       that waits until an ACK leaves flight 0 is dropped without a frame,
       while its expiry has already set cwnd to one SMSS (seen in the long
       soak at seed 132 on the merged design).
   * - Weakness
     - A presented retransmit piece meets a second expiry (review TR-2)
     - A piece already presented on the request channel when a second RTO
       expiry writes back stays there, because a presented request is never
       withdrawn, so after a long pause of the retransmit priority the same
       bytes can leave twice, once as the piece and once as the expiry's own
       request, with cwnd at one SMSS.
   * - Weakness
     - Pieces of 12 bytes with timestamps (review TR-4)
     - Congestion control counts in SMSS (1,460 bytes for a peer MSS of
       1,460) while a piece carries at most 1,448 bytes when timestamps are
       on, so a slow-start ACK of a full segment leaves a 12-byte piece, and
       cwnd grows by 12 bytes more per ACK than TCP Congestion Control
       (RFC 5681) allows.
   * - Weakness
     - ACK of a segment that waited behind its session's event (review TR-7)
     - A segment that requests an ACK at once sets its session's flag at its
       transfer on ``seg``. When it waits behind an earlier event of its
       session, the ACK can be picked before the segment enters the pipeline
       and echo the TSecr from before it, which the sentence of interface
       section 10.3.1 that the requesting segment is always counted does not
       allow for.
   * - Weakness
     - VLAN written between an OPEN and its ARP reply (review TR-9)
     - VLAN can be written at any time (interface section 6.5). A write
       between an OPEN in ARP mode and the reply leaves the session bound to
       the entry of the VLAN it was opened with, while its frames carry the
       new VLAN. Software must open the session again after such a write.
   * - Weakness
     - Duplicate-ACK count saturates at 15
     - A 16th queued duplicate ACK is not sent (stated in the interface
       specification and tested by tb_tcp_state), so the peer's fast
       recovery inflates its window by fewer segments than it has sent.
   * - Weakness
     - Reopen after RESET waits for held control frames
     - Held ACKs and the RST leave with the old port and sequence numbers,
       and the reopen waits until they, and any retransmission of the
       session, have left. A long pause of the CTRL priority therefore delays
       the reopen and, because one open runs at a time, every later command.
   * - Weakness
     - Retransmission at most 1460 bytes
     - A range is cut to the payload of one 1514-byte frame (1460 bytes,
       1448 with timestamps, interface section 11.1), so a longer range
       takes one retransmission per frame.
   * - Weakness
     - FIN after the last order relies on spacing
     - ``spec_busy`` is registered before the FIN pick, which is safe because
       the FIN's write-back comes at least 7 cycles after the CLOSE write-back
       that ends admission. ``a_fin_after_orders`` checks it in every
       simulation, and no proof covers it.
   * - Weakness
     - Withdrawal of an order offer meeting the pick is not proved
     - The scheduler takes an order offer as fixed unless an abort arrives,
       and tmb_spec_tx raises the abort a cycle before it withdraws an offer.
       ``a_hold_valid`` held in every unit and top-level test, but no proof
       covers the case.
   * - Weakness
     - Request beside a waiting change of template is refused
     - A request transferred in the cycle in which a waiting change enters
       admission is refused with CHANGE (interface sections 3.2 and 3.5), so
       a strategy that streams requests loses one per such change. The
       flood cases of tb_spec_tx and test_tx_change_busy send untagged frames
       only.
   * - Weakness
     - Grant of an order behind a frame given only through /S/
     - The specification gives it only through the /S/ placement of
       sections 5.2.1 and 5.2.2, which test_tx_start_behind checks behind an
       order frame, an aborted order frame, a retransmission, an ACK and an
       echo reply.
   * - Weakness
     - Paths that cross a unit combinationally
     - The read ports between tmb_host and the two mirror owners fail the
       unit port budget by construction and were timed only in a top-level
       run of an earlier RTL. The direct abort and commit path from
       ``ord_dec`` through tmb_spec_tx has a split of its own (input delay
       20%, ``doc/timing.rst`` section 2) and has not been timed since.
   * - Weakness
     - A field in the decision cycle D is ignored
     - A field is taken until D-1, so that the abort of a late field, which
       leaves from a register one cycle after the field, reaches the MAC
       before it samples the commit in D. A field sent in D after a commit
       leaves the frame committed with the bytes sent before (interface
       section 3.4). tb_spec_tx checks a field in D-1 and in D on one frame
       length.
   * - Weakness
     - Head register of tmb_fifo lost in synthesis
     - Yosys merges it into the storage array as the read register of a
       memory and maps it onto the read address, so every tmb_fifo output is
       an entry mux behind an address flop in the netlist. The descriptor
       queue of tmb_rx_parse has its own head flop for this reason.
   * - Weakness
     - Descriptor queue of tmb_rx_parse drops under a stalled TCB
     - When tmb_tcp_state holds ``seg_ready`` low for long, session frames
       are dropped once the 8-entry queue is full. This is intended and not
       tested.
   * - Weakness
     - Timer expiries due at once are delivered one per cycle
     - 320 timers due in one tick take at least 320 cycles after the hold
       point of their tick to deliver.
   * - Weakness
     - Priority of ARP and ICMP replies not set by the urgency table
     - A reply keeps the VLAN tags of its request, PCP and DEI included, and
       gets no tag added, so the DSCP of a tagged ICMP reply is not rewritten
       either.
   * - Weakness
     - ARP cache filled only by the block's own requests
     - A request from an unknown host adds nothing, so a peer that asks
       first still costs a request. A gratuitous ARP goes to the host
       (interface section 12.3.2), so a new MAC announced that way is
       learned only at the next refresh.
   * - Weakness
     - One next hop takes an ARP entry per VLAN
     - A gateway used by sessions on several VLANs holds one of the 16
       entries, and sends its own requests and refreshes, on each VLAN.
   * - Weakness
     - S-tagged ARP answer without a C-tag is not learned
     - A session with TAG_MODE 2 and VID 0 is resolved only by an answer
       that carries the S-tag and a C-tag with VID 0. A gateway that answers
       with the S-tag alone leaves the open to fail with ARP_FAILED.
   * - Weakness
     - ARP refresh is a broadcast
     - RFC 1122 section 2.3.2.1 suggests a unicast poll of the cached
       address.
   * - Weakness
     - Expired ARP entry leaves its sessions on the last MAC
     - When every refresh of an entry in use goes unanswered, the entry
       expires, and a later change of that next hop's MAC reaches its
       sessions only after they are opened again.
   * - Weakness
     - ARP-mode opens are taken one at a time
     - One lookup runs at a time, so a burst of ARP-mode opens is taken at
       about one per eight cycles.
   * - Weakness
     - Echo route steps have no load enables
     - Their results rely on replies committed at least 8 cycles apart and a
       slot view that holds still from the first step to the last. The
       spacing is asserted (``a_start_spacing``, ``a_writes_apart``), but the
       stability of the view is not.
   * - Weakness
     - Start of the echo timestamp tick count is not specified
     - Interface section 11.4.5 does not say where ``ts_now`` starts or how
       it lines up with the tick, so the top-level tests take their
       reference from the TSval of a SYN and accept either of two
       consecutive counts.
   * - Weakness
     - Echo route logic is large
     - tmb_ctl_proto has 70,468 cells after ``repair_design`` on f8d085d
       (70,565 on 1c2e3e1),
       against 63,299 before the options were edited in the reply slots,
       because the Record Route and Timestamp updates (about 11,300 of the
       30,100 gates of tmb_icmp_route in a generic synthesis) and the
       parallel walk of each option chunk (about 4,800) were added.
   * - Not tested
     - Echo reply latency behind another frame
     - The top-level tests check the 48-cycle bound from /T/ to /S/ of
       interface section 11.6 on an idle port only (39 cycles at most). The
       unit bench checks the 16-cycle offer bound (15 cycles at most over
       208 replies).
   * - Not measured
     - Antenna, slew, capacitance and fanout of the layout of tmb_timer
     - ``scripts/pnr_report.py`` reads these checks since the layout of
       tmb_timer was made, and they were not read for it. Every other layout
       of ``doc/timing.rst`` section 7.5 passes them.
   * - Weakness
     - No fanout limit
     - The ASAP7 libraries and ``syn/constraint.sdc`` set no maximum
       fanout, so the fanout check of the final step has no limit to
       compare against and passes on every layout.
   * - Weakness
     - Untimed ports of the routed tmb_mac
     - ``tx_valid`` is read only by assertions, 79 bits of ``tx_beat`` and
       ``tx_start`` are not read, and 103 output bits of ``macctl_beat``,
       ``macctl_desc`` and ``stat_out`` have no timed path. They were not
       examined.
   * - Weakness
     - Reset sweep of the session tables
     - The per-session register files are written with their reset records in
       the first SESSIONS cycles after reset (64), so the order request
       channel and APB accept from cycle 65 (interface section 8), where the
       earlier design accepted in the first cycle.
   * - Not tested
     - Unit bench of tmb_spec_tx at 8 sessions drives sessions 0 to 3 only
     - ``make test-unit-reduced`` runs the benches of tmb_host's registers,
       tmb_retx_buf and tmb_spec_tx at 8 sessions, besides their runs at 64
       sessions. At both sizes tb_spec_tx drives sessions 0 to 3 only.
   * - Weakness
     - Register-file reads hold only for one cycle
     - A read of ``tmb_sess_ram`` is defined in the cycle after its read
       enable. Its bypass register loads in every cycle, so the data of an older
       read can change. Every reader takes the data in that cycle, which the
       assertion of each table checks for the cycle itself, but no assertion
       checks that a reader does not use it later.
