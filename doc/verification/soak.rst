=====================================
Tombolo-TOE Soak and Busy Test Plan
=====================================

1 Soak
======

tcp_soak (``dv/tb/test_soak.cpp``) is a seeded random test of the whole
block over all 64 sessions. It runs in the ``TcpEnv`` of the TCP test plan,
so every order frame goes through the order-port model and every engine
frame through the TCP model and the invariant checkers. The seed sets every
choice below, and the initial state of every flop and RAM.

1.1 Setup
---------

The pause mode is 802.1Qbb on odd seeds and 802.3x on even seeds. DSCP
rewrite, the control urgency class and the eight urgency entries (PCP, DEI,
DSCP) are random, and the stale bound is 3,000 cycles. Every session gets
four random templates and is opened with random settings, listed below.

.. list-table::
   :header-rows: 1

   * - Setting
     - Values
   * - Template length
     - 128 bytes in 40% of templates, otherwise 1 to 128
   * - Checksum mode
     - In-time or compensation, equally likely (compensation from 4 bytes)
   * - Late fields
     - Up to eight, 1 to 8 bytes each, at random gaps, each enabled with
       probability 0.8; the compensation word at a random even offset after
       the last field
   * - Speculation
     - On in 80% of sessions
   * - Tagging
     - None, 802.1Q or 802.1ad, random VID and S-VID
   * - Engine options
     - Timestamps offered in half the sessions, window scale in 70%
   * - Peer
     - Random ISN, MSS 1,460 or 300 to 1,460, window scale 0 to 14 and
       timestamps offered at random, window 65,535 or 2,000 to 65,535,
       delayed ACK after 1 to 3 segments, resend after 15,000 to 30,000
       cycles
   * - ARP mode
     - MODE.ARP_EN set in 20% of sessions (``+arp=N`` for N%), at most 12,
       with a stale PEER_MAC written before the OPEN
   * - Next hop
     - Each peer its own next hop (SUBNET_MASK 0xFFFF0000), or in 30% of
       seeds every peer through the gateway (0xFFFFFF00). ARP_RETRY has an
       interval of 20 ticks and a count of 3, ARP_REFRESH is 300 to 1,500
       ticks and ARP_LIFETIME twice that

A good layout that the design refuses at publish is counted and replaced by
a new draw, because test_tx_template_layouts checks the publish rules.
Each open's port and ISN are compared with the LFSR model and the sample
cycle rule of interface section 10.2.4. In ARP mode the OPEN is taken to
reach the connection unit within the bounds of interface section 11.3.7,
after the answer or after the CMD write on a cache hit.

The peer side answers every ARP request of the block for a next hop in use
with that host's own MAC, 40 cycles after the request, through the lossy
link. The answers resolve the opens and later the refreshes.

1.2 Stimulus
------------

After the opens the test runs ``+cycles=N`` cycles (250,000 by default) of
random stimulus. The link switches and the stimulus rates change every
10,000 to 40,000 cycles. The stimulus is listed below.

.. list-table::
   :header-rows: 1

   * - Stimulus
     - Choices
   * - Orders
     - Random session, template and urgency class, up to eight plans open.
       Each enabled field is sent with probability 0.7, with the request, one
       to four cycles before its deadline, at its deadline or (4%) one to
       three cycles after it, sometimes twice. Decisions: commit before or
       at D, abort from S to S+22, abort in the TCP checksum beat (S+6),
       abort at D, commit then abort, silence, commit after D, change of
       template from S to S+12 (taken with a second admission at S and S+1,
       interface section 3.5), abort with the request, two commits.
       Sessions with speculation off commit 2 to 12 cycles after the request
   * - Link, each direction
     - Loss 0 to 8%, holding back 0 to 5% for 100 to 1,200 cycles,
       duplication 0 to 5%, flight delay 20 to 300 cycles
   * - Peer data
     - 1 to 3,000 random bytes to a random session
   * - Zero window
     - The peer shuts one session's window for 2,000 to 20,000 cycles and
       announces it again
   * - Pause frames
     - 802.1Qbb with a random class vector and quanta, or 802.3x, up to 600
       quanta, some with quanta 0, both kinds in either mode
   * - Raw frames, host to wire
     - 60 to 400 bytes, EtherType 0x88B5 or IPv4 UDP, random tag mode, VID
       and urgency class in tuser
   * - Raw frames, wire to host
     - 64 to 500 bytes with 0 to 2 VLAN tags, EtherType 0x88B5 or IPv4 UDP
       to the local address
   * - ARP and ICMP
     - ARP requests for the local address and ICMP echo requests of 0 to
       300 data bytes, each with 0 to 2 VLAN tags. A request from a host in
       ARP mode carries that host's MAC, so it confirms the cache entry
       without a change of MAC
   * - Templates
     - Now and then an idle template is retracted, a payload write to a
       valid template must return PSLVERR, a request to the retracted
       template must be refused TEMPLATE, and a new layout is published
   * - LFSR
     - Reads of LFSR_LO and LFSR_HI at random times

The drain phase then clears the link, reopens every window, releases every
pause and every ``rxp`` stall, waits for every order to end and every host
frame to leave, and runs until every engine byte is acknowledged. The last
step fails when no session's SND_UNA moves for 6,000,000 cycles, because a
session whose RTO was backed off to RTO_MAX (20,000 ticks of 128 cycles)
stays silent for 2,560,000 cycles. A new ACK restarts the RTO with the
backed-off value. Before timeout recovery an expiry retransmitted one SMSS
from snd_una, so a session with several lost segments could take one RTO_MAX
for each of them, and seed 132 of the long soak then needed 7,993,062 cycles
of drain with the limit counted from the last new ACK.

The soak prints the cycles its drain took (``soak: drain cycles``), and
``scripts/run_soak.sh`` gives them for each seed and the longest over the
run. With timeout recovery (interface section 10.4.4) an expiry resends the
whole lost flight up to recover in slow start, so one RTO per lost segment
is no longer needed.

In the drain the peer paces its resends and holds them while more than 16
frames wait before XGMII RX. A resend then sends one segment, and two more
for each ACK that moves the peer's snd_una, until it reaches the peer's
snd_max. In the stimulus phase the peer resends its whole unacknowledged
stream after each silence of its resend time.

1.3 Checks
----------

The checks made during and after the run are listed below. The test stops
its stimulus at the first error and still drains and runs the final checks.

.. list-table::
   :header-rows: 1

   * - Check
     - Against
   * - Admission code, start, end code, end_seq, every committed frame byte
       for byte, bytes before /E/ of every aborted frame, the beat of /E/
     - Order-port model (interface sections 3 and 6)
   * - Committed sequence space contiguous per session
     - SequenceChecker
   * - Every committed byte acknowledged or held for retransmission, every
       retransmitted copy equal to the first, the peer's stream equal to the
       committed stream, SND_UNA = SND_MAX = committed end after the drain
     - ByteChecker and the session registers
   * - No frame with a good FCS over a bad IP or TCP checksum, no frame with
       a bad FCS or /E/ other than an aborted order
     - ChecksumChecker and zlib crc32 on every FCS
   * - rxp per session equal to the peer's stream
     - TCP model
   * - Host frames on the wire in order, tagged and rewritten
     - Tagger model of the order model
   * - Frames on hrx in the order they reach XGMII RX, with tuser.vlans
       and fcs_ok
     - Frames sent
   * - ARP and ICMP replies in arrival order, byte for byte
     - Interface sections 11.3 and 11.4
   * - ARP requests of the block: layout, tags of the session that took
       the entry, a target that is the next hop of a session in ARP mode.
       PEER_MAC after the resolution, and the destination MAC of every
       frame of a session in ARP mode
     - Interface section 11.3 and the ARP peer
   * - TSecr of every control segment with timestamps: exactly ts_recent
       after one prefix of the session's segments. The prefix reaches at
       least the previous control segment's, and every segment after whose
       latest entry (E_j + 8 + 5 c_j) four other control segments started
       before this one, because at most four can have been picked before
       that entry and not started (one being built, two held, one granted). It
       reaches at most the last segment with F <= S - 28 - d whose rcv_nxt
       the frame's ACK covers
     - Interface sections 10.3.1, 10.3.2 and 12.6
   * - Retransmissions in timeout recovery: pieces from the retransmit
       point up to the range the ACKs since the expiry asked for
     - TCP model (interface section 10.4.4)
   * - Port, ISN and LFSR reads bit for bit
     - LFSR model
   * - No engine segment beyond the peer's advertised window
     - Peer
   * - STALE only at the stale bound, WINDOW only when the window does not
       cover the order, no context started past the stale bound, a grant
       withdrawn with nothing on the wire only at the stale bound or with
       the window lost
     - Stale bound and the TCP model's credit
   * - tshark on both captures
     - Every committed frame decodes with good checksums. On XGMII RX the
       lost-segment and out-of-order flags are allowed once per segment the
       link lost, held back or doubled and per segment the peer sent again.
       On XGMII TX no lost-segment flag is allowed, and out-of-order flags
       only up to the number of engine retransmissions, because tshark calls
       a retransmission out of order when it comes within 3 ms of the newest
       data and ends below it
   * - Progress
     - Cycle watchdog (run length plus 30,000,000 cycles) and the drain
       limit above

The expected reply of an ARP or echo request is queued when the request
ends on XGMII RX, as are the raw frames for the host, because a change of
link delay can put two requests on the wire in the other order.

1.4 Slack in the model
----------------------

Interface section 12.6 gives the first cycle in which a peer segment is
seen, counted from F, the cycle of its last FCS byte on XGMII RX: an order
offered in F + 16 + d carries its acknowledgment number, one offered in
F + 24 + d its TSval as TSecr, and a request in F + 25 + d sees its credit.
No effect comes earlier, and the model places every segment's values from
those cycles. With frames queued ahead in the receive path the effects come
later, up to the bounds that section 12.6 states under load, which the soak
does not compute per segment. An acknowledgment number seen by an offer up
to 135 cycles earlier, and a TSecr or credit seen up to 142 cycles earlier,
is also taken. These windows are the section's totals (the ACK by
F + 151 + d, the TSecr by F + 166 + d and the credit by F + 167 + d) less the
idle-path cycles (``RX_LOAD_ACK_LAG_CYCLES`` and ``RX_LOAD_LAG_CYCLES`` in
``dv/tb/tcp_env.h``, and ``doc/verification/limits.rst``). The summary
prints the largest lag behind those cycles that the ACK and the TSecr of an
order frame showed within that span. The soak takes the following, and
every use is counted in the test's summary.

.. list-table::
   :header-rows: 1

   * - Case
     - Taken
   * - Admission WINDOW, RING or ACCEPTED
     - Any code that a credit seen by a request in the 125 cycles up to the
       request gives, a segment's credit being seen from F + 25 + d
   * - Admission RING with a retransmission of the session in the last
       3,000 cycles
     - The retransmit pin
   * - Admission PAUSED or ACCEPTED
     - The pause state of the request cycle or the next. Interface section
       5.3.2 fixes when ``pause_prio`` rises, not the cycle admission samples
   * - Admission NO_CONTEXT within 64 cycles of a commit
     - Committed frames waiting for tmb_tcp_state
   * - A WINDOW answer, a WINDOW end of an offered order, or a grant
       withdrawn with nothing on the wire, not explained so
     - Taken when a retransmission of the session is seen within 3,000
       cycles, because a timeout is seen only when its frame leaves
   * - A grant withdrawn at the stale bound
     - A grant from cycle N+2 to N+16 of a request in cycle 0 (interface
       section 3.6)
   * - ACK and TSecr of an order frame
     - Any value that an offer from 135 (ACK) or 142 (TSecr) cycles before
       the cycle after the request up to the cycle before the grant S sees,
       a segment's acknowledgment number being seen from F + 16 + d and its
       TSval from F + 24 + d. The header takes the session's values in the offer cycle
       (interface section 6.5), which lies in that span, and an order can
       wait there up to the stale bound. A TSecr is judged only when the
       header has timestamps and its four bytes are on the wire before the
       /E/ of an aborted frame
   * - ACK of an order frame once a segment found every reorder slot of
       the model taken
     - Any value from the model's value 135 cycles before the ACK beat up
       to the end of the highest peer data that has reached XGMII RX,
       because the engine frees a slot only when its bytes are delivered
   * - Compensation mode checksum word
     - The prediction with the template's bytes at the compensation offset,
       or with zero there. The specification does not say which

The model follows the design after a code it takes, so one answer does not
shift the credit of every later request. A request transferred in the cycle
after another one is judged before that one's answer is seen, so when the
model follows an answer against its own (a context it gave that the design
refused, or the reverse), the context count of the next request is one off.
That request may then take NO_CONTEXT, or the code its credit gives, in
place of the model's answer.

The model keeps a drained reorder slot taken until ``rxp`` has delivered its
bytes (interface section 12.5.3).

A segment that the engine drops for want of ingress room (interface section
12.3.3) must not move the model's rcv_nxt. Which segments the rule drops
depends on when tmb_tcp_rx frees ingress words, which is not seen at the
ports, so the soak reads RX_INGRESS_DROP (interface section 6.4) over APB
after the opens, one read at a time whenever the bus is idle and a session
segment waits for its verdict. A read that starts in cycle r counts every
drop pulse up to r - 2 and none after the read completes. The specification
gives no cycle from the /T/ of a segment on XGMII RX to its drop pulse, and
the pulse can be held behind the parser's verdict queue, so the model takes
a pulse up to 64 cycles after the segment's last FCS byte. Segments are
decided in arrival order, as follows.

* A read that shows no new drop keeps every segment that ended at least 66
  cycles before the read started. Later segments wait for the next read.
* A read that shows new drops places them among the waiting segments that
  ended by the end of that read. When the drops equal those segments, or
  equal those of them with payload, each dropped segment is taken out of the
  model again, because a segment without payload needs no ingress space and
  is dropped only behind a full descriptor queue. The session goes back to
  its state before the segment and its later segments are applied again,
  except those taken out by the same read, with the header values of order
  frames rebuilt from them. When a frame of
  that session was taken on XGMII TX in between, only the receive side goes
  back. A segment without payload dropped behind a full descriptor queue in
  such a group would be placed wrongly and show as a later mismatch.
* Otherwise the drops are not placed. The model keeps the segments, logs
  the case with its sessions, and from then on takes any ACK and TSecr of
  those sessions from the values before the segments up to the highest peer
  data and the highest TSval that reached XGMII RX. The engine can then
  also take a resent segment that the model judges a duplicate. The numbers of drops placed and not placed are
  printed at the end of the run.
* More drops than waiting segments fail the run, because only a segment
  with a session hit counts RX_INGRESS_DROP.

The LFSR reads of the stimulus wait for an idle bus, because their value is
that of the setup cycle.

The model learns a retransmission timeout from its frame. It keeps the start
of every retransmission that a third duplicate ACK or a partial ACK asks for
(interface section 10.4.3), any number of them in one recovery, and clears
them when flight becomes 0 or a timeout is taken. A request held while the
channel is busy is formed again from the mirror (interface section 10.4.4),
so its frame can start above the ACK that asked for it. A retransmission is
classified by the rules below, in order.

.. list-table::
   :header-rows: 1

   * - Retransmission
     - Taken as
   * - Starts at or above SND_UNA, at least 59 ticks (RTO_MIN less one tick,
       because ticks are counted whole) after the last RTO restart, with no
       kept request, with the ACK of the newest one at least as far back, or
       with the ACK of the oldest one ended less than 9 cycles before its /S/
     - A timeout. The kept requests are dropped
   * - Starts at or above the oldest kept request, whose ACK ended at least
       9 cycles before its /S/
     - That request
   * - Starts at or above SND_UNA, sooner than 59 ticks after the last RTO
       restart
     - A request, because every RTO is at least RTO_MIN. Counted in the
       summary
   * - Any other
     - A timeout

Interface section 11.1 starts the build of a retransmission no earlier
than the last FCS byte of the segment that raises it, and at least 9 cycles
before its /S/, so a frame that starts sooner after an ACK was not asked
for by that ACK. The ACK entered the pipeline after the expiry whose frame
it is, so a third duplicate ACK counted as the first of a new series
(interface section 10.5.5).

The last RTO restart is the end on XGMII RX of a new ACK that leaves data
outstanding, or the /S/ of data sent with nothing outstanding (interface
section 10.5.3). A timeout clears the duplicate-ACK count, also in
recovery. A timeout retransmission that starts below the model's SND_UNA
expired before the ACKs that moved SND_UNA past its start, so the model
applies the expiry first and those ACKs after it. Interface section 10.5.5
puts the retransmission's /S/ 19 cycles after the expiry enters the
pipeline on an idle port, and later when it waits behind other frames, which
the soak does not count. The engine was seen to count a duplicate ACK that
ended up to 118 cycles before the retransmission's /S/ after the clear, so
the model counts every duplicate ACK that ended within 128 cycles before
that /S/ after the clear.

Interface section 10.5.5 fixes the order of an expiry and an ACK of one
session: the one that enters the pipeline first is taken first, the segment
on a tie. A segment enters in F + 17 + d (section 12.6), and the expiry of
tick T in c(T) + 81, where c(T) is the first cycle of the tick counted from
the first cycle after reset. Its retransmission starts in c(T) + 100 on an
idle port. The model keeps the entry cycle of every ACK, and a
retransmission whose /S/ lies on that grid places its expiry 19 cycles
before it. The model follows one reading, by the rules below, and
tcp_rto_dupack_order checks the order and the bound on an idle port.

.. list-table::
   :header-rows: 1

   * - Retransmission on the expiry grid
     - Taken as
   * - Explained by a kept request, at least 59 ticks after the last RTO
       restart, with the newest kept request's ACK entered after the
       placed expiry
     - The expiry's. The ACK counted after its clear of the duplicate-ACK
       count and asked for nothing, so the kept requests are dropped
   * - At or above SND_UNA, sooner than 59 ticks after the last RTO restart,
       with new ACKs entered after the placed expiry
     - The expiry's, its request formed again from the mirror after those
       ACKs (interface section 10.4.4). The expiry takes the send state from
       before them and they are applied after it
   * - Any timeout
     - Duplicate ACKs that entered after the placed expiry count after its
       clear

A retransmission off the grid waited behind other frames and is taken by
the first table. When that table takes it as a timeout, and the frames on
XGMII TX ran back to back (at most 3 idle cycles between them) from the last
grid cycle c(T) + 100 before its /S/ up to that /S/, and began after
c(T) - 28 (the grid cycle of the tick before), it waited for those frames
alone. Its expiry is then placed in c(T) + 81, and the ACKs are ordered
against it as in the table above. A fast retransmit can wait behind frames
as well, so this placement never turns a kept request into a timeout. For
any other timeout off the grid, the duplicate ACKs that ended within 128
cycles before its /S/ count after the clear (the engine was seen to count
one that ended 118 cycles before). The number of timeouts placed ahead of
an ACK is printed at the end of the run.

The model still can't follow a request whose frame is held for 59 ticks or
more, for example behind a long pause of its priority, which is taken as a
timeout, nor, off the grid and not behind frames, an expiry next to a third
duplicate ACK. A retransmission of a request that lands on the grid by
chance (one cycle in TICK.CYCLES) and whose ACK entered less than 19 cycles
before it is taken as the expiry's.

1.5 Runs
--------

The plusargs of the soak are listed below.

.. list-table::
   :header-rows: 1

   * - Plusarg
     - Meaning
   * - ``+cycles=N``
     - Cycles of random stimulus after the opens (250,000)
   * - ``+known_issues=1``
     - Step around known failures. None needs a step-around at present, so
       the setting changes nothing
   * - ``+fields=N``
     - Templates use fields 0 to N-1 only
   * - ``+keep_going=1``
     - Keep the stimulus running after the first error (up to 50 errors)
   * - ``+arp=N``
     - Percentage of sessions opened in ARP mode (20). With 0 nothing is
       drawn for ARP mode, so a seed runs its stimulus as before ARP mode
       was added to the soak
   * - ``+rxp_stall=1``
     - Hold ``rxp`` ready low for 500 to 8,000 cycles at random times, so
       that the ingress buffer fills and drops segments. Off by default, so
       seeds run as before
   * - ``+ingress_reads=0``
     - No RX_INGRESS_DROP reads, so the model takes no ingress drop
       (section 1.4). For comparison runs only
   * - ``+poll_register=A``
     - The polls of section 1.4 read the register at address A (decimal)
       instead, with the same bus timing, and take no drop. For comparison
       runs only
   * - ``+trace=1``
     - Log every peer segment with the model's congestion state, the
       frames that reach the peer, the timeouts taken and the header
       history of order frames, with each order's request, start, fields
       and decisions
   * - ``+rx_log=1``
     - Log every frame that ends on XGMII RX (F, /S/, length, d, and for a
       session segment its sequence against the model's rcv_nxt) and every
       run delivered on ``rxp``
   * - ``+debug=1``
     - Log the pause intervals, the template layouts and the fields and
       decisions of an order frame that differs from the model

The seeds in ``dv/tests/soak.list`` run in ``make test``. Seeds 1 to 3 use
every setting above. Seeds 11 to 13 run with ``+known_issues=1``, which steps
around known failures, of which none needs it at present, so that the rest
of the block stays under the soak while one is open. Seed 202 runs with
``+rxp_stall=1``, so that the ingress-drop rules of section 1.4 run in
``make test`` (147 drops, 5 of them not placed). ``make perf`` runs
``scripts/run_soak.sh`` over more seeds and longer runs.

After the first error the soak reads CREDIT of every session and logs each
one that differs from the model's window less flight, so the design's
congestion window can be read from the log without disturbing the stimulus.

The results of the last runs are listed below. Wall times are from a
machine shared with other jobs, with three soak runs at a time and the rest
of the top-level list not run with them.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
     - Cycles
     - Wall time
   * - tcp_soak 1, 2, 3 with ``+cycles=600000``, before ARP mode and the
       model changes below
     - Pass
     - 724,112 to 741,611
     - 32 to 34 s each
   * - ``make perf`` soak (``scripts/run_soak.sh``, seeds 101 to 124 with
       ``+known_issues=1``, 1,000,000 cycles), before ARP mode and the model
       changes below
     - 17 of 24 pass. Seeds 115, 118 and 124 failed on the model and pass
       after its fixes (section 1.4). Seeds 105, 109, 113 and 122 are listed
       in the known issues
     - 1,122,668 to 1,243,218 for the passes
     - 480 s for the 24 seeds, three at a time
   * - ``make perf`` soak, with ARP mode, before the last two model
       changes of section 1.4 (reorder slot freed on delivery, grant
       withdrawn from N+2 on)
     - 21 of 24 pass. Seed 104 failed on the model and passes after those
       changes. Seeds 105 and 108 fail as below
     - 1,126,437 to 1,219,288 for the passes
     - 370 s for the 24 seeds, three at a time
   * - tcp_soak 1, 2, 3 (``make test``), with ARP mode
     - Pass
     - 375,363 to 434,476
     - 15 to 16 s each
   * - tcp_soak 11, 12, 13 with ``+known_issues=1`` (``make test``), with ARP
       mode
     - Pass
     - 375,854 to 460,310
     - 10 to 11 s each
   * - ``make perf`` soak, with ARP mode, before the 128-cycle expiry
       window of section 1.4
     - 22 of 24 pass. Seeds 105 and 108 fail
     - 1,126,437 to 1,219,288 for the passes
     - 247 s for the 24 seeds, three at a time
   * - ``make perf`` soak, with ARP mode and every model change above
     - 22 of 24 pass, the make test seeds above unchanged. Seed 108 gets
       past its earlier failure and fails later on another session. Seeds
       105 and 108 fail on limits of the model and are listed in the known
       issues
     - 1,126,437 to 1,219,288 for the passes
     - 223 s for the 24 seeds, three at a time
   * - tcp_soak 1, 2, 3, 11, 12, 13 (``make test``), with the counter
       reads, the retransmission rules and the header span of section 1.4
     - Pass
     - 374,213 to 406,788
     - Not recorded
   * - ``make perf`` soak, seeds 101 to 124, with every change above
     - 22 of 24 pass. Seeds 102 and 110 fail
     - 1,124,020 to 1,273,964 for the passes
     - 566 s for the 24 seeds, three at a time
   * - Seeds 125 to 148 (``SOAK_FIRST=125``), as above
     - 20 of 24 pass. Seeds 135, 137, 138 and 146 fail
     - 1,123,845 to 1,243,507 for the passes
     - 393 s for the 24 seeds, three at a time
   * - ``+rxp_stall=1``, seeds 201 and 202, 600,000 cycles
     - Seed 201 passes with 152 ingress drops, 146 of them placed (45 by
       the payload rule) and 6 not placed. Seed 202 (149 drops, 145 placed,
       4 not placed) fails on the TSecr of order tag 5 of session 13 (742 on
       the wire, 755 in the model), not analysed. Seed 203, run before the
       header span of section 1.4, ran out of drain cycles
     - 600,000 each
     - Not recorded
   * - tcp_soak 1, 2, 3, 11, 12, 13 (``make test``), with the control
       replies queued on XGMII RX, the second reading of retransmissions,
       the context count after a followed answer and the drain limit of
       sections 1.2 to 1.4
     - Pass
     - 377,116 to 395,734
     - 26 to 39 s each
   * - Seeds 101 to 148 (``SOAK_FIRST=101``, 48 seeds), as above
     - 48 of 48 pass. Seeds 132 and 140 (admission WINDOW where the model
       answered ACCEPTED) and 142 and 145 (ACCEPTED where the model expected
       NO_CONTEXT) failed before these changes. The second reading was taken
       once each in seeds 108, 132 and 140, and the context rule once in
       seed 142 and twice in seed 145. Seeds 106 and 132 take 3,484,092
       and 7,993,062 cycles of drain
     - 1,125,590 to 9,111,611
     - 2,324 s for the 48 seeds, two at a time
   * - Seeds 149 to 172 (``SOAK_FIRST=149``), as above
     - 24 of 24 pass. The second reading was taken once (seed 162).
       Seed 149 takes 7,734,269 cycles of drain, more than the fixed limit
       of 6,000,000 cycles that the drain had before
     - 1,125,105 to 8,852,730
     - 884 s for the 24 seeds, two at a time

   * - tcp_soak 1, 2, 3, 11, 12, 13 (``make test``), with one reading of
       each retransmission and the segment latencies of section 1.4, on the
       RTL before the keepalive, echo count and expiry timing changes
     - Pass. No timeout lies on the expiry grid, because that RTL starts an
       expiry's retransmission off it, so none is placed by the order rule
     - 376,146 and 393,629 for seeds 1 and 2
     - 165 s each for seeds 1 and 2, two at a time
   * - Seeds 101 and 102 (``scripts/run_soak.sh build/top 2 1000000``), as
       above
     - 2 of 2 pass, with 211 and 286 timeouts, none placed on the grid
     - 1,157,020 and 1,155,919
     - About 18 minutes, two at a time on a loaded machine
   * - tcp_soak 1, 2, 3, 11, 12, 13 (``make test``), with a TSecr judged
       only where it is on the wire (section 1.4)
     - Pass. Seed 13 failed before on order tag 153 of session 6, requested
       in cycle 234,387 and aborted by a change of template in S + 9, which
       put /E/ at byte 56 of the tagged frame, before TSecr. The model had
       judged its own newest ts_recent as the TSecr, which the order's
       offers could not see, and reported the ACK as the first byte that
       differed. The ACK on the wire was the one from before the segment
       whose last FCS byte came in cycle 234,373 (d = 0), as interface
       section 12.6 requires for an offer in F + 15. No order frame of the
       six seeds lagged the cycles of section 12.6, with the lag limit at
       256 cycles and again at 191
     - 376,005 to 391,592
     - Not recorded, two at a time with the tests of the TCP test plan
   * - ``+rxp_stall=1``, seeds 201, 202 and 203, 600,000 cycles, with the
       rollback and TSecr rules of section 1.4 for ingress drops
     - 3 of 3 pass. Seed 202 failed on the design and model of its first run
       (3e0005a): three segments of session 13 taken out by one read were
       applied again by each other's rollback, so the model kept the TSval
       755 of a segment that the engine had dropped, while the engine
       showed 742. With the rollback fix that run gets past the TSecr and
       stops on the drain limit of that model. Seed 203 failed on the
       current design with the rollback fix alone (TSecr 1,871 of order tag
       0 of session 49 above the model's 1,861), because after an unplaced
       drop the engine took the TSval of a resent segment that the model
       judged a duplicate. The largest lag seen was 97 cycles for an ACK
       and 89 for a TSecr (seed 203, session 49, next to an unplaced drop)
     - 734,952, 745,577 and 1,181,059
     - About 3 to 5 minutes each, two at a time on a loaded machine
   * - tcp_soak 202 with ``+rxp_stall=1`` and the stimulus of ``make test``
       (250,000 cycles)
     - Pass, with 142 ingress drops placed and 5 not placed
     - 392,168
     - Under 4 minutes on a loaded machine
   * - tcp_soak 1, 2, 3, 11, 12, 13 and 202 with ``+rxp_stall=1`` (``make
       test``), with d taken from the lane of /S/ and the windows of section
       1.4 at 172 and 178 cycles
     - 7 of 7 pass. Each seed has 112 to 210 session segments with /S/ in
       lane 4 and N mod 8 of 1 to 4, for which d = 1. No order frame lagged
       the cycles of section 12.6
     - 376,005 to 392,168
     - Under 2 minutes for the seven seeds, two at a time
   * - tcp_soak 1, 2, 3, 11, 12, 13 and 202 with ``+rxp_stall=1`` (``make
       test``), with the TSecr of every control segment checked (section
       1.3), before and after the RTL of the TSecr change and of timeout
       recovery was merged
     - 7 of 7 pass on both. After the merge the seeds check 229 to 399
       control segments each, and 105 to 192 of them allow more than one
       value. Seed 3 takes three retransmissions as pieces of timeout
       recovery. The drains take 7,932 to 44,652 cycles
     - 376,809 to 413,974
     - About 12 minutes for the seven seeds, two at a time
   * - Long soak seeds 132, 133 and 149 (``scripts/run_soak.sh``, 1,000,000
       cycles, ``+known_issues=1``) after the merge
     - 133 and 149 pass. Seed 132 fails on an admission WINDOW of session
       57 that the model takes for no expiry (it passes on 7ec5430, below)
     - Drains of 7,724 (133), 5,320,157 (149, 7,734,269 before timeout
       recovery) and 38,121 (132, after its stimulus stopped)
     - About 10 minutes for 132 and 133 together, 20 minutes for 149
   * - Long soak seed 107 (1,000,000 cycles, ``+known_issues=1``) with the
       9-cycle rule of section 1.4 and the placement behind frames, on
       7ec5430
     - Pass. Before, the model took the expiry's retransmission of session 4
       that started in cycle 607,987 as the fast retransmit of the third
       duplicate ACK that ended in that cycle, and failed on a WINDOW answer
       (``doc/known_issues.rst``)
     - 1,145,193, drain 26,044
     - 59 s
   * - Seeds 101 to 124 (``scripts/run_soak.sh``, ``SOAK_JOBS=2``), as above
     - 24 of 24 pass, longest drain 566,184 cycles (seed 124). Seed 132
       also passes, with a drain of 25,131 cycles
     - 1,126,000 to 1,685,404
     - 12 minutes for the 24 seeds, two at a time
   * - tcp_soak 1, 2, 3, 11, 12, 13 and 202 with ``+rxp_stall=1`` (``make
       test``), as above
     - 7 of 7 pass, with drains of 7,825 to 29,841 cycles
     - 376,702 to 399,209
     - 4.4 minutes with the TCP test plan's list, two at a time

2 Busy target
=============

tcp_busy_orders_acks (``dv/tb/test_tcp_busy.cpp``) measures the transmit
busy target with committed 128-byte orders and coalesced ACKs. Eight
sessions each receive a 64-byte peer segment every 160 cycles (one segment
every 20 cycles in all), so the engine owes an ACK for every second segment
of each session. 1,500 orders are requested, one every 28 cycles, round
robin over the sessions, and commit at their deadline. Orders alone fill
about 92% of the link, and the engine's ACKs fill the rest.

The measured span runs from the /S/ of the 51st order frame to 12 lanes after
the /T/ of the tenth order frame from the end. Busy lanes are the preamble,
the frame bytes with FCS, and the 12-byte gap owed after each frame, over
every frame that starts in the span. The test fails below 98%, and also when
ACKs are fewer than one frame in 20 of the span, because then the mix is not
measured. Every order and ACK is checked by the order model and the TCP
model as in the soak.

With ``+burst=1`` each peer queues its data at once instead, so its
segments carry no new ACK and the rings fill. That run (seed 2 in the list)
checks the admission answers and does not measure the link. With a full ring
the window credit still covers an order, so RING is due, until the
retransmission timeout sets cwnd to one SMSS and WINDOW is due (interface
section 10.4.3). The retransmission waits for the link, so the TCP model
takes a WINDOW answer that only a timeout explains as the expiry, and the
test fails when no retransmission of the session follows within 3,000
cycles. Seed 2 takes eight such timeouts, one per session.

The result of the last run is listed below.

.. list-table::
   :header-rows: 1

   * - Target
     - Test
     - Limit
     - Measured
   * - Transmit busy, committed 128-byte orders and coalesced ACKs
     - tcp_busy_orders_acks (make test)
     - at least 98%
     - 100% over 1,750 frames, of which 309 engine ACKs
