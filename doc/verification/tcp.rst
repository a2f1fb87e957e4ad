=====================================
Tombolo-TOE Receive and TCP Test Plan
=====================================

1 Testbench
===========

The receive and TCP tests run in the top-level C++ testbench of
``dv/tb/README.rst``. Each test builds a ``TcpEnv`` (``dv/tb/tcp_env.h``),
which connects the engine's XGMII side to a peer TCP through a link model and
checks every frame the engine sends against the models and invariant checkers
below. Orders, where a test needs them, go through the order-port driver and
its model, so every order frame is also checked byte for byte.

The parts of the environment are listed below.

.. list-table::
   :header-rows: 1

   * - Part
     - File
     - Role
   * - Peer TCP
     - ``peer_tcp.h``
     - Answers the engine's SYN with a SYN-ACK carrying MSS, window scale and
       timestamp options as configured per session, acknowledges data with
       delayed or immediate ACKs, answers window probes, sends its own data
       and FIN with go-back retransmission, closes either side, sends RST and
       PFC frames, takes an RST only inside its receive window, and holds the
       engine's byte stream as received
   * - Link
     - ``peer_tcp.h``
     - One direction each way with a flight delay, random loss, reordering
       and duplication of data segments, forced drops of the next frames,
       and a hold that keeps frames off XGMII RX
   * - TCP model
     - ``model_tcp.h``
     - Receive sequence space, reorder slots and the in-order bytes owed on
       rxp, the ACK each received segment asks for, and the send side with
       RFC 5681 congestion control and the retransmission owed at the third
       duplicate ACK or a timeout
   * - LFSR and ISN model
     - ``model_lfsr.h``
     - The LFSR stream L(t), the 4-microsecond counter C(t) and the port,
       ISN and timestamp offset drawn by an active open
   * - ARP peer
     - ``peer_arp.h``
     - Answers the engine's ARP requests for the hosts it is given (peers
       and the gateway) with a chosen MAC, ignores a request or loses an
       answer on command, changes a host's MAC mid-run or announces it by a
       request of its own, checks every ARP request and reply the engine
       sends, and checks the destination MAC of every engine TCP frame of a
       session
   * - Invariant checkers
     - ``checkers.h``
     - Section 3

Frames from the peer reach the engine through the XGMII receive driver, and
the model takes each one in the cycle its last FCS byte is on XGMII RX. A
frame that the MAC drops (bad FCS, /E/, runt, longer than 1,526 bytes) or
whose IP or TCP checksum is wrong never reaches the model. Both directions
are written to pcapng files and checked by ``scripts/check_pcaps.sh`` at the
end of every test that calls the final checks. Loss and reordering caused by
the link are declared to the script as allowed analysis flags.

A test that waits for the link to fall quiet waits until no frame is in
flight or being sent, the peer has nothing to send or acknowledge, every order
has ended and the model has seen every engine byte on the wire acknowledged.
The last rule keeps a test running through a retransmission timeout, so a
lost segment is always recovered before the final checks.

The link can also hold back every data frame of chosen sessions instead of
losing it at random. The held frames are delivered to the peer later, which
is how a test recovers a full ring without waiting for a chain of timeouts.

2 Models
========

2.1 LFSR, ISN and ports
-----------------------

The model follows the connection rules of the TCP specification, section 2.
Cycle 0 is the first cycle after the internal reset, two cycles after
``rst_n`` rises. L(0) is 0x5DEECE66D1CE4E5B and every cycle shifts the
register left by one with bit 0 taking bits 63, 44, 30 and 13 combined by
exclusive or. For an active open whose port sample is taken in cycle g, the
port is PORT_BASE plus L(g)[13:0], the ISN is L(g+64)[31:0] + C(g+64) and the
timestamp offset is L(g+128)[31:0].

2.2 Receive side
----------------

The model applies the acceptability test and the segment-event table of the
receive rules. It predicts one of four answers per segment: none, a delayed
ACK, an immediate ACK (a stored segment now connects, or a FIN is taken) and
a duplicate ACK (not acceptable, or beyond a hole). Stored segments are
drained as soon as they connect, and keep their bytes but never a FIN. A FIN
is taken only in order and when the bytes before it end inside the window,
and stored bytes above a taken FIN are never owed on rxp. An acceptable
segment without the ACK flag changes nothing, updates no ts_recent and asks
for no ACK. Where the engine may drop a segment for
lack of space (ingress buffer, reorder slots), the model cannot follow it.
A test that sees RX_INGRESS_DROP, RX_REORDER_DROP or RX_PAYLOAD_DROP move
therefore checks rxp only against the peer's own stream and skips the ACK
rules, and says so in its log.

2.3 Send side
-------------

The send side tracks snd_una and snd_max from the wire and counts duplicate
ACKs with the definition of the TCP rules, section 4.2. At the third one it
owes one retransmission from snd_una of at most min(SMSS, flight) bytes.
Only an acceptable segment (receive rules, section 12.5.1 of the interface
specification) moves the send side. The window is taken under the snd_wl1
and snd_wl2 rule, and cwnd follows the congestion control table with byte
counting, partial ACKs in recovery and the initial window, all from the
peer_mss field, while a retransmit request is limited to P, that field within
1,460 bytes (1,448 with timestamps). An expiry starts timeout recovery, and
each new ACK below recover in it asks for the range from the retransmit
point H to min(snd_una + min(cwnd, snd_wnd), recover) in pieces of P
(interface section 10.4.4). A retransmission that starts at or above the last piece seen and
below the end of that range is taken as a piece. Any other retransmission
seen outside recovery is taken as a timeout.
ts_recent moves only forward, and only on an acceptable segment.
Its cwnd, window and snd_una are copied into the order model after every
segment that reaches the engine, so that admission is predicted from the
state the engine holds.

The order model counts ring space from snd_una and does not model the
retransmit pin. Inside each race window of tcp_retx_pin_ack_race a RING
refusal of an order that the model admits is therefore taken as the engine's
answer, and the pin rules are checked on the admitted orders and on the
retransmitted bytes instead. Every such refusal is counted in the log.

3 Invariant checkers
====================

The checkers run on every frame the engine sends with a good FCS. Their
rules are listed below.

.. list-table::
   :header-rows: 1

   * - Checker
     - Rule
     - Failing case reported
   * - Sequence space
     - The COMMITTED end events of a session, taken in end order, start at
       ISN + 1 and each starts where the previous one ended
     - A gap or overlap, with its size
   * - Committed bytes
     - The first copy of every sequence range defines its bytes. Every later
       copy repeats them, no data starts beyond the committed end, and at the
       end of a test the peer's received stream equals the committed stream
       (after draining, in full)
     - A resent byte that differs, a hole, a lost or duplicated byte
   * - Checksums
     - No frame with a good FCS carries a wrong IPv4 header or TCP checksum
     - The frame, decoded

The checkers are independent of tshark, which checks the same captures once
more at the end.

4 Tests
=======

The tests are listed in ``dv/tests/tcp.list`` as name, seed and plusargs, and
are described below. tcp_keepalive_probes, tcp_keepalive_probe_limit,
tcp_open_port_collision_syn_sent, tcp_send_wrap_wscale14 and the ARP and
ICMP tests are listed in ``dv/tests/cfg.list``.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - tcp_open_mss, tcp_open_wscale, tcp_open_timestamps
     - Four opens with the options offered by the engine (MSS only, with
       window scale, with timestamps) and a peer that offers all three
     - SYN flags, addresses, options and window; the third segment's seq, ack
       and TSecr; SND_UNA, SND_MAX, RCV_NXT and LOCAL_PORT; port, ISN and
       TSval against the LFSR model with the sample cycle rule
   * - tcp_open_peer_plain
     - The engine offers every option, the peer none
     - No timestamps, unscaled window
   * - tcp_open_port_collision, tcp_open_port_collision_time_wait
     - A second session with the same peer address is opened in the cycle
       whose port sample repeats the first session's port, with the first
       session ESTABLISHED or, after an active close, in TIME_WAIT
     - The engine takes the sample 64 cycles later, port and ISN from it,
       and the first session is still in TIME_WAIT
   * - tcp_lfsr_stream
     - 200 reads of LFSR_LO and LFSR_HI at random gaps, the first in the first
       cycle after reset, then a read of LFSR_HI after a second reset
     - Every 64-bit value bit for bit, one wait state, latch zero after reset
   * - rx_inorder_backpressure
     - Four sessions receive 24,000 bytes each with rxp stalled 30% of cycles
     - rxp per session, all data acknowledged, ACK rules
   * - rx_out_of_order
     - Segments A C D C B A of 300 bytes
     - rxp is A B C D, four duplicate ACKs, one immediate ACK after B,
       RX_OUT_OF_ORDER counts 2
   * - rx_reorder_random
     - Three sessions with 3% loss and 15% reordering from the peer
     - Complete rxp streams, ACK rules where no drop was counted
   * - rx_bad_frames
     - Three rounds of a bad FCS, /E/, bad IP checksum, bad TCP checksum,
       runt and oversize copy, each followed by the good copy
     - Each counter moves by exactly 3, only good bytes reach rxp, nothing
       reaches hrx
   * - rx_vlan_tags
     - Peer frames with one C-tag, with an S-tag and a C-tag, and with three
       words of IPv4 options
     - Payload delivered for each
   * - rx_cam_miss_raw
     - A segment on an unknown 4-tuple, an untagged and a double-tagged frame
       of another EtherType, hrx stalled 20%
     - Frames on hrx unchanged, tuser.vlans, RX_CAM_MISS
   * - rx_rate_64b
     - Frames of 64 bytes (20-byte TCP header, 6 payload bytes) back to back
       at line rate with deficit idle count to random sessions of 64, host
       always ready; ``+frames=N`` sets the count (200,000 by default)
     - Every byte on rxp in order, no drop counter moves, rate printed
   * - tcp_ts_recent_bad_fcs
     - A timestamped session receives a 1,400-byte segment with a new TSval
       and a bad FCS while orders are requested every 40 cycles
     - Every order frame's TSecr is a value the model held, never the bad
       segment's TSval, RX_FCS_ERR counts 1
   * - rx_fcs_pending_moves_nothing
     - Order A is committed and its ACK held by the peer. A 1,400-byte
       segment that acknowledges A and carries a TSval far above ts_recent
       arrives while orders are requested every 20 cycles and SND_UNA is read
       back to back
     - No engine frame whose TSecr beat (S+8) is at or before the segment's
       last FCS byte carries its TSval as TSecr or its end as ACK, no SND_UNA read whose
       first access cycle is at or before that byte returns A's end, and a
       later read does
   * - rx_effect_latency
     - A timestamped idle session receives 100-byte segments 600 cycles
       apart, each with a TSval above every earlier one. An order is
       requested in F + k for k from 6 to 30 (F the last FCS byte), and in
       the other rounds a second segment follows the first by 200 cycles
     - The order frame carries the segment's end as ACK exactly when it is
       offered in F + 16 + d or later, and its TSval as TSecr exactly when
       offered in F + 24 + d or later. An ACK requested at once starts in
       F + 29 + d and carries the TSval of the segment that requested it
       as TSecr (interface sections 10.3.1 and 12.6). The list runs it with /S/ in
       lane 0 and, as seed 4, in lane 4 (``+start_lane=4``), where the
       170-byte frames (N mod 8 of 2) have d = 1
   * - tcp_rx_latency
     - A timestamped idle session receives a 64- or 67-byte segment per
       round with a TSval of its own, and one order is requested in F + k
       for k from 6 to 40. Each k meets one step d, and
       ``+length_parity=1`` (seed 2 in the list) swaps the lengths, so the
       two runs cover every k with both steps. ``+tag_mode=N`` tags the
       session, and ``+start_lane=4`` (seeds 4 and 5 in the list) puts every
       /S/ in lane 4, where both lengths (N mod 8 of 6 and 1) have d = 1.
       Pairs of segments and a window update follow
     - ACK and TSecr of each order frame against F + 16 + d and F + 24 + d,
       the /S/ of a requested ACK in F + 29 + d with the segment's own
       TSval as TSecr, and the first request accepted after the window
       update in F + 25 + d (interface section 12.6)
   * - tcp_rx_latency_change
     - As tcp_rx_latency with a 128-byte template, each k with both steps
       d, and a change of template in S + 12 (``+change_at=N``) that ends
       every order frame with /E/. The list runs it on a session with a
       C-tag (``+tag_mode=1``)
     - ACK and TSecr before the /E/ against F + 16 + d and F + 24 + d
   * - rx_effect_load
     - One session holds eight stored segments, so the eight reorder slots
       are full. A burst with gaps of 5 lanes (so /S/ falls in both lanes)
       then sends the segment that fills its hole (c = 8) and one segment
       with new data and a new TSval to each of eight more sessions. Every
       session segment on XGMII RX is numbered, and L_j, P_j, E_j, W_j,
       G_j, D_j, X_j and T_j of interface section 12.6 are computed from its
       F, d and the stored segments c that the model removes (``RxLoadRule``
       in ``tcp_env.h``), P"_j and E_j by raising each value from P'_j and
       E'_j until no further term E_i + 7 counts. A bound is final, and its
       probes are placed, once
       every later segment that W_j or the X_q(j) + 11 term can count has
       ended. 20 bursts: two for the credits, in which the eight sessions
       start with zero windows that their segments open, and one for each
       segment and each of the ACK and TSecr effects
     - A request in F + 24 + d refused with WINDOW and one in T_j + 15
       accepted; an order offered in D_j + 1 carries the final R as ACK, for
       the fill one offered in E_j + 1 carries R after its own bytes, and
       one offered in T_j + 14 carries the segment's TSval as TSecr. The log
       gives the largest E_j - (F_j + 15 + d_j), how often each term of the
       recurrence set a bound alone and by how much, and the lane-4
       segments with N mod 8 of 1 to 4
   * - rx_effect_load_drains
     - As rx_effect_load with two kinds of burst, 22 rounds each. In the
       first, a segment with 4 new bytes at the final R of the filled
       session follows its fill, so its descriptor is set aside while the
       eight stored segments are removed. In the second, two sessions hold
       six and two stored segments and their fills follow each other, so the
       second removal starts only after the first removal's event
     - As rx_effect_load, for every segment of both bursts. The run fails
       unless P_(j-1) + 7, E_i + 7 of P"_j, the lock term (M_j + 7) and
       X_q(j) + 4 or X_q(j) + 11 each set some E_j alone and M_j + 1 some
       G_j. Neither burst makes E_h + 7 of E_j or W_j set a bound
   * - rx_drain_interleave
     - Four sessions for eight rounds. In each round three or four of them
       hold 1 to 8 stored segments in all above holes of 2 to 300 bytes. A
       burst with gaps of 5 lanes then interleaves at random the one to
       three pieces that fill each hole, up to two in-order segments of
       each such session after its stored segments, two to five in-order
       segments of a session without a hole and up to two pure ACKs of each
       session. rxp is held low for 0 to 400 cycles from the burst's start
       and then stalled in 0 to 90% of cycles. RCV_NXT of the four sessions
       is read back to back throughout
     - Each session's bytes on rxp once and in order against the model and
       the peer, tlast at the end of every run of interface section 12.5.4
       (the model's run ends), tuser constant within a run, tkeep all ones
       without tlast; the ACK rules of section 12.5.2, every ACK number a
       value R takes and never lower than the one before; every RCV_NXT
       read a value R takes, in order, no higher than the model's R at the
       read and no lower than its R of 167 cycles before (the transfer on
       ``seg`` of section 12.6 by F + 152 + d and the mirror write 13
       cycles after it); RCV_NXT after each round equal to the model's;
       RX_SEGMENTS, RX_OUT_OF_ORDER and no drop counted
   * - rx_drain_same_session
     - Session B holds eight stored segments of 16 to 200 bytes, so the
       reorder slots are full. Its fill is followed with gaps of 5 lanes,
       behind none to two in-order segments of session D, by a segment of B
       at the final R, an exact copy of one drained slot, or the last bytes
       of the last slot with new bytes after them, rxp held low. Nine cases,
       each probe ending within F + 15 + 5 c of the fill
     - New bytes of the first and third kind on rxp as one run after the
       drained slots; the copy delivers nothing, counts RX_UNACCEPTABLE
       and is answered by an ACK of the final R (section 12.5.2); an ACK of
       at least the final R within 400 cycles of the fill, RCV_NXT equal to
       the model's, runs, ACK numbers and counts as in rx_drain_interleave
   * - rx_drain_reset
     - Session B holds six stored segments and session C two. B's fill, C's
       fill and an in-order segment of session D follow each other with
       gaps of 5 lanes, rxp held low. A RESET of B is written 0 to 64 cycles
       after the last FCS byte of B's fill in steps of 4 (a drain takes 5
       cycles per slot), and a CLOSE at 0, 16 and 32 cycles, on a new B each
       time
     - After a RESET, B's bytes on rxp are its stream up to a run end with
       tlast at each run end (section 12.5.5), B sends nothing after its
       RST and is CLOSED, a later RESET never drains fewer slots, and at
       least one RESET stops a drain between its first and last slot. After
       a CLOSE, which sends no ``rx_ctl`` (section 10.4.6), all of B's bytes.
       C and D delivered in full, with runs, ACK numbers and ACK rules
   * - rx_setaside_payload
     - Session B holds two to six stored segments above a hole, for eight
       rounds. Its fill is followed with gaps of 12 lanes by one to four
       segments of B at the final R (the first may repeat the end of the
       last stored segment), sometimes an exact copy of a stored segment,
       and in a random interleaving two to twelve segments of each of C and
       D and runs of identical pure ACKs of E. Up to 30 payload descriptors
       and 224 ingress words per burst, rxp held low for 0 to 1,500 cycles
       and then stalled in 0 to 90% of cycles
     - Every session's bytes on rxp once and in order against the model,
       runs, tuser and tkeep as in rx_drain_interleave, RCV_NXT after each
       round, the ACK rules of interface section 12.5.2 and ACK numbers;
       the copy judged against the final R; RX_SEGMENTS, RX_OUT_OF_ORDER
       and RX_UNACCEPTABLE equal to the model's counts, and no
       RX_PAYLOAD_DROP, RX_REORDER_DROP or RX_INGRESS_DROP
   * - rx_setaside_many_fills
     - Eight rounds over sessions 0 to 9 (0 to 7 in the reduced build).
       Four to eight sessions hold one or more stored segments, eight at
       most in all. Their fills follow, each with a further segment of its
       session at the final R and up to four data segments or pure ACKs of
       other sessions, or all fills back to back and the rest after them.
       rxp held low for 0 to 600 cycles, then stalled at random
     - As rx_setaside_payload
   * - rx_setaside_close
     - As rx_setaside_many_fills over sessions 20 to 27 plus a new session
       V in each of 12 rounds, which holds at least two stored segments. In
       alternate rounds the peer's RST of V is placed anywhere after V's
       fill, or CMD RESET of V is written 0 to 4 c + 60 cycles after the
       last FCS byte of V's fill
     - The other sessions as in rx_setaside_many_fills. V's bytes on rxp
       are its stream up to a run end, all of its fill and drained slots
       before a peer RST and all its bytes when the RST follows its further
       segment; V is CLOSED with RCV_NXT at the end of its delivered bytes
       and sends nothing after the engine's RST; RST_RCVD and RST_SENT count
       each close; RX_SEGMENTS and RX_CAM_MISS together count every segment
   * - rx_setaside_random
     - Sixteen sessions, batches of 30 to 70 frames with gaps of 12 lanes up
       to 3,000 frames: data of 1 to 1,400 bytes, half of it up to 64,
       runs of one to three identical pure ACKs, exact copies of earlier
       segments and data held back by one to four segments of its session.
       Each batch stores at most eight segments and keeps to the ingress
       room above, and rxp is held low or stalled at random in each
     - As rx_setaside_payload
   * - tcp_ring_before_window
     - The link loses every engine data segment while 32 orders of 128
       bytes fill the ring (cwnd 4,380), then 40 requests come every 27
       cycles
     - Every request refused RING, which interface section 3.2 lists after
       WINDOW while the window credit still covers the order.
       ``+sessions=N`` spreads the same over N sessions
   * - tcp_busy_orders_acks
     - The busy target with orders and the engine's ACKs
     - See ``doc/verification/soak.rst``
   * - tcp_soak
     - Random soak over all 64 sessions
     - See ``doc/verification/soak.rst``
   * - tcp_wrap_wscale14
     - Peer ISN 2,000 bytes below 2^32, window scale 14 both ways
     - rxp and RCV_NXT across the wrap, ACK fields past the wrap
   * - tcp_orders_acked
     - Two sessions send groups of four orders of 37 or 128 bytes, with the
       peer acknowledging every third group, until each has committed one and
       a half rings (6,144 bytes)
     - All committed, more than 4,096 bytes per session, SND_UNA = SND_MAX =
       committed end, CREDIT back to its idle value, sequence contiguity, peer
       stream equals committed bytes
   * - tcp_fin_after_order
     - CLOSE in the cycle an order starts, then a new order
     - Order commits, FIN seq is the order's end, later order NOT_EST
   * - tcp_close_active, tcp_close_passive
     - Both close orders, with data before them
     - FIN seq, ACK of the peer's FIN, FIN_RCVD, state after each step,
       CLOSED after TIME_WAIT or LAST_ACK
   * - tcp_rst_from_peer, tcp_rst_from_engine
     - RST outside and inside the window; RESET command and a new open
     - State, RST_RCVD and RST_SENT, event queue and irq, RST at snd_max
   * - tcp_rst_after_fin
     - One session each, in random order, brought to FIN_WAIT_1 (the peer
       took our FIN, its ACK is lost), FIN_WAIT_2, CLOSING (our FIN lost,
       the peer's FIN acknowledges nothing), TIME_WAIT and LAST_ACK (the
       peer's ACK of our FIN lost), after 0 to 3,000 bytes from the peer,
       then CMD RESET
     - FIN at snd_max, every ACK after it at snd_max + 1, the RST at
       snd_max + 1 (interface section 10.3.1), CLOSED, and the RST taken by
       a peer in CLOSE_WAIT
   * - tcp_fin_rx_in_order_only
     - RCV_WINDOW W of 720 to 1,400 bytes with WSCALE 0. Per draw, three
       sessions: W + k bytes in order with FIN (k = 0 in the first draw);
       a FIN alone at R + h (h of 1 to 300), then the h bytes; the last 1
       to 400 bytes with FIN at R + h above a hole, then the hole. The peer
       sends its FIN again after its resend time
     - STATE ESTABLISHED with FIN_RCVD 0 and RCV_NXT after each step until
       the FIN is taken in order, then CLOSE_WAIT with FIN_RCVD 1 and
       RCV_NXT one past the FIN, every byte on rxp once, and a duplicate
       ACK of R for the FIN alone and for the bytes above the hole
   * - tcp_fin_rx_stored_above
     - Four sessions. M bytes (1 to 300) stored from R + L + 1, or from
       R + L in every second draw, then L bytes (1 to 300) with FIN at R
     - RX_OUT_OF_ORDER for the stored segment, exactly the L bytes on rxp,
       RCV_NXT R + L + 1, CLOSE_WAIT with FIN_RCVD 1
   * - tcp_rx_without_ack
     - Three draws of 1 to 300 bytes at R with PSH and no ACK, then the same
       bytes with ACK
     - Without ACK nothing on rxp, RCV_NXT unchanged, RX_SEGMENTS and
       RX_PAYLOAD_DROP one more each, and no engine frame within the
       delayed-ACK time and 1,500 cycles;
       with ACK the bytes on rxp once and RCV_NXT advanced
   * - tcp_fast_retransmit
     - Six orders lost on the link (four are sent, because the others meet
       four live contexts), three duplicate ACKs on an idle receive path
     - Retransmission from snd_una within min(SMSS, flight), latency target,
       RETX_FAST, recovery
   * - tcp_rto_dupack_order
     - Ten rounds, each on a new session (RTO 8 ticks) with a 64-byte order
       requested in cycle 20 of a tick and lost. Round 0 sends two duplicate
       ACKs and finds the expiry's tick T from the retransmission. The other
       rounds place the third duplicate ACK so that it enters the pipeline
       (F + 17 + d) 40, 3, 2, 1 and 0 cycles before the expiry (c(T) + 81)
       and 1, 2, 3 and 40 cycles after it, the first two 160 cycles earlier
     - Round 0: one retransmission in c(T) + 100, RETX_TIMEOUT 1. ACK first:
       RETX_FAST 1 and RETX_TIMEOUT 1, the fast retransmission within 32
       cycles of F and the timeout's 19 cycles after the expiry enters (later when the fast one is still on the port), no
       earlier than the cycle after the ACK's write-back. Expiry first:
       RETX_FAST 0, RETX_TIMEOUT 1, one retransmission in c(T) + 100
       (interface section 10.5.5)
   * - tcp_fast_retransmit_loaded
     - As above with rxp held low, two full-size segments already buffered
       and the third duplicate ACK right behind a full-size segment
     - As above
   * - tcp_fast_retransmit_rx_load
     - Two draws, each on two new sessions. Session A loses the first of
       four orders and the peer receives the other three; session B holds
       seven segments of 16 to 256 bytes above a hole of 1 to 100 bytes.
       Two duplicate ACKs of A, then B's segment that fills the hole, then
       A's third duplicate ACK with a 12-byte gap. ``+fill=0`` leaves out
       the fill, for comparison
     - The worst cycles from the third duplicate ACK's last FCS byte to /S/
       of the fast retransmission (target ``fast_retransmit_rx_load``, at
       most 32), the retransmission within min(SMSS, flight), B's bytes on
       rxp, recovery
   * - tcp_fast_retransmit_drain
     - Six cases, each on new sessions. Session A loses the first of four
       orders and the peer receives the other three. One session holds
       c = 1, 2, 4 or 8 stored segments above a hole, or two sessions hold
       4 + 4 or 1 + 7. Two duplicate ACKs of A, then the fills and A's third
       duplicate ACK with gaps of 5 lanes, rxp held low
     - Cycles from the third duplicate ACK's last FCS byte to /S/ of the
       fast retransmission in every case, the worst against 32 (target
       ``fast_retransmit_drain``), the retransmission within min(SMSS,
       flight), the fillers' bytes on rxp, recovery
   * - tcp_fast_retransmit_behind_drain_ack
     - Pause mode PFC with URGENCY[k] PCP k, window scale 7, timestamps on
       for odd seeds. Session A (class a) loses the first of four orders.
       Session B (class b, b not a) holds seven segments of 1 to 60 bytes
       above a hole of 1 to 100 bytes, and the peer pauses priority b for
       0xFFFF quanta. Two duplicate ACKs of A 40 cycles apart, then with
       12-byte gaps B's fill, a pure ACK of B at its final R and A's third
       duplicate ACK. Also in the 8-session build
     - Cycles from the third duplicate ACK's last FCS byte to /S/ of the
       fast retransmission against 32 (target of the test's name), no other
       frame on XGMII TX from the pause to that /S/, no frame of B while
       paused, the model's rules for the fill and the pure ACK, B's bytes
       and runs on rxp, B's ACK within 400 cycles of the release, the ACK
       rules, recovery
   * - tcp_fast_retransmit_behind_two_drains
     - As above, with session C (class b) holding one segment above a hole
       of 1 to 20 bytes, and C's fill in place of the pure ACK
     - As above, for B and C
   * - tcp_fast_retransmit_full
     - Twelve orders sent one after the other and lost, so the retransmission
       is a full-size segment of 1,460 bytes
     - As above, and a retransmission of at least 1,448 bytes
   * - tcp_rto_bank_contention
     - Orders of 32 bytes every 24 cycles around the expected RTO expiry,
       with a peer window of one SMSS so the timeout leaves the credit
       unchanged
     - RETX_TIMEOUT, order frames beside the retransmission, resent bytes,
       full recovery
   * - tcp_rto_window_loss
     - The peer offers an MSS of 128, so P is 128 and each 128-byte order
       is one full segment. Twelve acknowledged orders raise cwnd past 8
       segments, then a window of 8 orders is lost whole. The peer
       acknowledges every second segment, or every one with
       ``+ack_every=1`` (seed 2 in the list)
     - One RTO expiry (RETX_TIMEOUT), every lost byte sent again exactly
       once in pieces of at most P, within 4 rounds, each sent on the ACKs
       of the round before (interface section 10.4.4)
   * - tcp_rto_first_last_lost
     - As above with a flight of 4 orders of which the first and the last
       are lost, so two duplicate ACKs start no fast retransmit
     - One expiry, the first segment and then, on its ACK, the last one
       sent again, and the two between them not
   * - tcp_rto_meets_order
     - As tcp_rto_window_loss with a peer window of the 8 lost segments, and
       an order requested every 97 cycles from the loss until 5,000 cycles
       after the repair
     - Every admission answer against the model's credit through the
       expiry and the timeout recovery, the orders admitted during the
       recovery, and every committed byte acknowledged
   * - tcp_rto_bank_sweep
     - 37 rounds, each losing eight 128-byte orders of one session so that
       its RTO retransmits 1,024 bytes over every bank. A contending order,
       of the same session or of another one, is requested at an offset
       from -56 to +16 cycles of the retransmission start measured in the
       first round, in steps of 2
     - RETX_TIMEOUT in every round, a retransmission from snd_una of the
       whole lost range, the contending frame against the order model, the
       resent bytes against the first copy and at the peer, every committed
       byte acknowledged, contenders on both sides of the retransmission
       start
   * - tcp_zero_window_persist
     - A zero window reaches the engine while an order is in flight; later a
       window update is lost
     - The order commits, the next order is refused WINDOW, probes at
       snd_una - 1 spaced p, 2p and 4p, credit back through a probe's answer
   * - tcp_persist_small_window
     - The peer offers 64 bytes with nothing in flight and no order waiting,
       then its window update is lost
     - CREDIT is 64, a probe at snd_una - 1 follows, CREDIT reaches 128
       through its answer and an order then commits
   * - tcp_retx_pin_ack_race
     - Rounds on fresh session pairs. A helper session's full-size fast
       retransmission holds the retransmit channel while the other session,
       its ring full with 32 orders of 128 bytes held back by the link, takes
       its third duplicate ACK and then an ACK of its first order a chosen
       number of cycles later. Orders of a second template are requested
       every third cycle for 700 cycles. A search finds the delay at which
       the retransmission starts at the old snd_una instead of the new one,
       and ten rounds run one cycle apart from just below it
     - Order on a full ring refused RING. No order admitted while a
       retransmission from the old snd_una holds its pin (request at least
       32 cycles before the frame ends), at most one (128 bytes) otherwise.
       Retransmitted bytes equal the committed ones under a valid checksum.
       Order accepted after recovery
   * - tcp_pfc_pause_acks
     - The peer pauses priority 3 with 802.1Qbb for 1,500 quanta
     - ACKs of priority 5 leave during the pause, those of priority 3 only
       after it, RX_PAUSE
   * - tcp_pin_wrap_pause
     - Window scale 14, send sequence brought to U, 640 to 1,427 bytes below
       2^32. The order frame at U is lost and three duplicate ACKs arrive
       while the peer pauses the session's priority (class 3), so the fast
       retransmission from U waits. Orders of class 5 are admitted until
       SND_MAX is about 2,300 bytes above U, past 2^32, then the pause ends
     - No RTL assertion, admissions and frames as the models give, no
       retransmission during the pause, SND_UNA = SND_MAX after recovery,
       RETX_FAST, peer stream equals committed bytes
   * - tcp_reset_mid_traffic
     - Reset while four sessions receive and a full-size frame is on XGMII RX
     - Readies low in reset, an ID read and a raw frame in the first cycle
       after reset, sessions CLOSED, mirrors cleared, a new open carries data
   * - tcp_keepalive_probes
     - KEEPALIVE of 16 ticks on an idle session. The peer answers three
       probes, then the link holds its frames for four more
     - Probes at snd_una - 1 with rcv_nxt, each one idle time (one tick
       either way) after the last segment received or the previous
       unanswered probe, session still ESTABLISHED and no RST
   * - tcp_keepalive_probe_limit
     - KEEPALIVE of 8 ticks with PROBES at its reset value 9 (seed 1), 3
       with two probes answered first (seed 2) and 1 (seed 3). The link
       holds the peer's frames from the SYN-ACK or from the last answer on
     - KEEPALIVE reads 0x09000000 after reset. Exactly PROBES probes, the
       first one idle time after the end of the SYN-ACK or of the last
       accepted segment and each later one, and the RST, one idle time after
       the one before (one tick either way). Session CLOSED, SESS_EVENT
       CLOSED and KEEPALIVE after ESTABLISHED and nothing more, IRQ_STATUS
       CLOSED and KEEPALIVE without TIMEOUT, RST_SENT 1
   * - tcp_open_port_collision_syn_sent
     - As tcp_open_port_collision, with the first session in SYN_SENT
       toward a peer that never answers
     - The engine takes the sample 64 cycles later, port and ISN from it,
       and the first session is still in SYN_SENT
   * - tcp_send_wrap_wscale14
     - The OPEN is timed from the LFSR model so that the ISN lies below
       2^32 by less than 2^17 bytes, window scale 14 both ways, then 128-byte
       orders carry the send sequence across the wrap
     - ISN equal to the model's draw, every order committed, sequence space
       contiguous, SND_UNA = SND_MAX = committed end past the wrap, peer
       stream equal to the committed bytes, tshark clean
   * - arp_open_subnet
     - Session 2 in ARP mode with a stale PEER_MAC and its peer on the
       subnet, then session 6 to the same peer IP on another port, then
       orders and peer data on both
     - One request, with the layout of interface section 11.3.6, within 48
       cycles of the CMD access (plus 4 to the wire); the SYN after the
       answer; PEER_MAC holds the answered MAC; the second open sends no
       request; every engine frame of both sessions carries the answered MAC
   * - arp_open_gateway
     - SUBNET_MASK of 24 bits, CTRL_URGENCY 3 with DEI set, session 4 to a
       peer off the subnet on C-tag VID 100, session 9 to a peer on the
       subnet with S-tag VID 200 and C-tag VID 300, then traffic until both
       entries are refreshed
     - The requests of session 4 target GATEWAY and carry its C-tag, those
       of session 9 carry both tags, all with PCP 3 and DEI 1, refreshes
       included. No request names the far peer, and both sessions' frames
       carry the MAC of their next hop
   * - arp_lost_request, arp_lost_reply
     - The first request is ignored by the peer side, or answered and the
       answer lost
     - Two requests, the second RETRY_INTERVAL ticks after the first
       (between INTERVAL - 1 ticks less 4 cycles and INTERVAL ticks plus 36
       cycles), the open completes after the second answer, frames carry
       the answered MAC
   * - arp_request_resolves
     - The first request is ignored and the peer side sends its own request
       for the local IP 300 cycles later
     - The peer's request resolves the pending entry: the SYN follows it
       within the bound of an answer, no retry is sent, the request is
       answered, and frames carry the MAC it gave
   * - arp_all_lost
     - Every request ignored, then a second open with answers
     - Exactly 1 + COUNT requests with the retry spacing, the ARP_FAILED
       interrupt one interval after the last (plus 48 cycles), IRQ_STATUS
       and SESS_EVENT showing ARP_FAILED for the session, STATE CLOSED, no
       SYN or other frame of the session and no further request; the next
       OPEN is accepted and succeeds
   * - arp_vlan_entries
     - Three sessions reach one peer IP over a C-tag with VID 101, a C-tag
       with VID 202 and no tag, opened one after the other, and the host
       answers on each VLAN with its own MAC. Then a new MAC is announced on
       VID 202, and another on an S-tag and C-tag of no session
     - One request for each VLAN with that VLAN's tags, even when the
       address is resolved on another, PEER_MAC and every TCP frame of each
       session with the MAC of its own VLAN, the announcement on VID 202
       changing session 41 alone and the other changing nothing (interface
       section 11.3.3)
   * - arp_shared_entry
     - Three sessions to one peer IP open while the first request is lost,
       and the third is closed before the retry is answered
     - One series of two requests, both waiting sessions open after the
       answer, the closed session sends nothing, stays CLOSED and raises no
       ARP_FAILED, and its next open finds the entry resolved
   * - arp_refresh_traffic
     - Orders and peer data for about 40,000 cycles with ARP_REFRESH of 120
       ticks. The first refresh is answered with the same MAC, the second
       with a new MAC, and then the peer side announces a third MAC by a
       request to the local IP. Orders pause while each change is answered
     - Each refresh request between REFRESH - 1 ticks and REFRESH ticks plus
       100 cycles after the confirming answer, no other request, the reply
       to the announcement, PEER_MAC after each change, frames to the old
       MAC only up to 600 cycles after the change and to the new one after,
       every order against the model, every byte delivered and acknowledged
   * - arp_cache_full
     - Sessions 0 to 15 take the 16 entries with next hops that never
       answer, then session 16 opens, then again after the failures
     - Session 16 fails at once (ARP_FAILED within 50 cycles of the CMD
       access) with no request, each of the sixteen sends 1 + COUNT requests
       and gets exactly one ARP_FAILED event, no frame to any of them, every
       session CLOSED, and the freed cache serves the second open of session
       16
   * - arp_refresh_unanswered
     - The next hop stops answering after the open while orders and peer
       data run past the expiry (ARP_LIFETIME of 400 ticks), then announces
       another MAC
     - 1 + COUNT refresh requests with the refresh and retry timing, the
       session ESTABLISHED with its MAC through the expiry, the announcement
       answered but PEER_MAC and the frames unchanged, no request after the
       expiry, every byte acknowledged
   * - arp_unlearned_answers
     - An unsolicited reply from an unknown host, then, while session 5
       waits, replies that break one rule each (hardware type, protocol
       type, address length, opcode, bad FCS, another target IP, another
       sender IP), then the retry's answer. Session 7 is reset while it
       waits
     - No broken reply resolves the entry or writes PEER_MAC, the reply to
       another target IP reaches hrx, the retry's answer opens the session,
       the open toward the unknown host sends a request, and the reset
       session sends nothing, raises no ARP_FAILED and is idle
   * - arp_reset_pending
     - Reset asserted while a resolved session receives data and another
       session waits on an entry that never answers, then an open of a new
       session to the first one's next hop
     - A read of ARP_RETRY in the first cycle after reset with its reset
       value, the reset values of the other ARP registers, IRQ_STATUS,
       SESS_EVENT, MODE and PEER_MAC, no ARP frame and no ARP_FAILED after
       the reset, both sessions CLOSED, and a new request for the known next
       hop. This test does not run the final checks, because the peer's
       stream of the reset session is cut
   * - arp_static_mac
     - Session 10 with ARP_EN at 0 and session 12 (untagged) in ARP mode to
       the same peer IP, then an announcement of a new MAC for that IP in a
       request with an S-tag and a C-tag, then one of another MAC untagged
     - No request for the static session, its frames and PEER_MAC keep the
       written MAC, the tagged announcement changes no MAC, session 12 takes
       the MAC of the untagged one, each reply has its request's length and
       tags
   * - icmp_echo_options
     - 14 directed echo requests (no options, NOP and EOL, Record Route,
       Timestamp, Loose and Strict Source Route, 40 option bytes, C-tag,
       S-tag and C-tag, a wrong ICMP checksum, returned padding, a bad IP
       header checksum, a fragment, code 1) and 24 random ones with random
       option bytes, lengths and tags, one every 320 cycles or more
     - Every reply byte for byte against the reply built by the test from
       interface section 11.4 (IHL and length kept, a usable source route
       reversed, the first Record Route and Timestamp updated, other option
       bytes No Operation, or all 0 when nothing is returned, header
       checksum recomputed, ICMP checksum changed for the type only), in
       arrival order, no reply to the last three or to a request that
       section 11.4.6 leaves unanswered (the two source routes with pointer
       4 among them), the fragment on hrx, ICMP_REPLIES, RX_IP_CSUM and no
       RX_CTL_DROP. The IP header and ICMP checksums of every reply are
       summed again by the test
   * - icmp_echo_dscp
     - DSCP_EN set, CTRL_URGENCY 5 with DSCP 46, then 16 echo requests with
       random options, untagged, C-tagged and S- and C-tagged in turn
     - Untagged replies carry DSCP 46 with the request's ECN bits and a
       recomputed header checksum, tagged replies keep the request's TOS
       and tags, every other byte as in icmp_echo_options
   * - icmp_echo_lsrr, icmp_echo_ssrr
     - Complete Loose (131) or Strict (137) Source Routes with 0, 1, 2 and
       9 addresses, alone, after NOPs, beside a Record Route or Timestamp
       option on either side, after an unknown option, before an End of
       Option List with bytes after it, ending at the last header byte and
       holding the local address, untagged, C-tagged and S- and C-tagged,
       then 24 random layouts
     - Every reply byte for byte against the test's reply builder, which
       walks the options as interface section 11.4.2 states, reverses the
       route as section 11.4.3 states (checked first on that section's
       example) and updates a Record Route or Timestamp beside it as
       section 11.4.5 states, and ICMP_REPLIES
   * - icmp_echo_route_incomplete
     - Both route types with 1, 2 and 9 addresses and pointers 4, the last
       address, M, M + 2, M + 5, 0 and 255, an empty route with pointer 3,
       and an incomplete route after a Record Route
     - No reply for a pointer from 4 to M (20 requests) and ICMP_UNANSWERED
       20, every other request answered with all option bytes 0 and the
       request's source as destination, no RX_CTL_DROP
   * - icmp_echo_route_malformed
     - For both route types, a complete route made unusable by an option
       length of 0 or 1, an option or route past the header, a type in the
       last header byte, two routes, a route after End of Option List, a
       route length of 2 or 6, and a route one byte past the header. Usable
       boundary cases are mixed in: a malformed option after End of Option
       List, an unknown option before the route and a route ending at the
       last header byte
     - Every reply byte for byte, with the route reversed in the three
       usable cases and all option bytes 0 in the others, no RX_CTL_DROP
   * - icmp_echo_back_to_back
     - 12 pairs of requests at a 12-byte gap, with and without routes and
       tags, then 8 bursts of four
     - Both requests of every pair answered in order, byte for byte, with
       no RX_CTL_DROP. In each burst the first two are answered, every
       reply matches a later request of the burst in order, and replies
       plus RX_CTL_DROP equal the requests sent
   * - icmp_echo_with_orders
     - Two sessions send 120 orders in groups of four, acknowledged by the
       peer model, while echo requests, half of them with a complete
       route, arrive every 150 to 500 cycles
     - Every order checked by the order model and committed, every reply
       byte for byte, no RX_CTL_DROP, and the final TCP checks
   * - icmp_echo_record_route
     - Record Route options of 1 to 9 slots with the pointer at the first,
       a middle and the last slot and full, pointers 0, 3 and 255, length
       2, a second Record Route, one after End of Option List, one beside a
       malformed option, tags, 10 with room for part of an address, and 24
       random layouts
     - LOCAL_IP at the pointer and the pointer increased by 4 where there
       is room, the option unchanged otherwise, only the first one
       returned, no reply and no count for partial room, every reply byte
       for byte with both checksums summed again, and /S/ at most 48 cycles
       after the request's /T/
   * - icmp_echo_timestamp
     - A session opened with timestamps, then Timestamp options with flag
       0 (1 to 9 entries), flag 1 and flag 3 (1 to 4 entries, LOCAL_IP at
       the pointer or another address there), full with every overflow
       count from 0 to 15, room for part of an entry, flags 2, 4 and 15,
       length 3, pointers 1, 4 and 200, a second Timestamp, tags, and 24
       random layouts
     - The entry of section 11.4.5, the overflow count increased when
       full, no reply at overflow 15 or with partial room, the option
       unchanged for other flags, and every timestamp with its high-order
       bit set and a tick count of a cycle between the request's /T/ and
       the reply's /S/. The count is placed from the SYN's TSval less the
       LFSR timestamp offset of its draw, then against every earlier reply,
       with TICK at 128 cycles. Bytes, checksums and latency as above
   * - icmp_echo_options_route
     - A complete source route of each type with a Record Route and a
       Timestamp in every order, with an empty route, a full Record Route
       and a full Timestamp, then an incomplete route, partial room in the
       Record Route or a Timestamp full at overflow 15 beside the others,
       two routes, a route with pointer 255, and 32 random mixes
     - The route reversed and the other two updated at their own offsets,
       no reply when any of the three asks for none, the Record Route and
       Timestamp returned beside an unusable route. Bytes, checksums and
       latency as above
   * - icmp_echo_unanswered_slot
     - 12 rounds of three requests at a 12-byte gap: a 1,300-byte request A,
       a request U with an incomplete route and a short request B, in the
       orders A, U, B and U, A, B, and A, U with B sent after A's reply
     - B dropped and counted in RX_CTL_DROP in the first order only,
       because U holds the second reply slot while A's reply is sent
       (interface section 11.6), every other reply byte for byte
   * - icmp_echo_option_mix
     - 160 requests, each with 4 to 40 option bytes filled from random
       NOP, End of Option List, Record Route, Timestamp, source route and
       unknown options of random length, pointer, flag and overflow count
     - Whether each request is answered, and every reply byte for byte
       with both checksums summed again, against the reference, and the
       48-cycle latency bound
   * - ctl_reply_latency
     - 24 echo requests of 28 to 1,468 bytes of IP datagram, with no
       option, a complete route, a Record Route or a Timestamp, and 16 ARP
       requests, untagged, C-tagged and S- and C-tagged, starting in lane 0
       and lane 4 in turn, one at a time on an idle port
     - The /S/ of every reply at most 48 cycles after the XGMII RX cycle
       that carries its request's /T/ (interface section 11.6), and the
       echo replies byte for byte

5 Cover points
==============

The cover points and the test that reaches each are listed below. A test
prints ``cover NAME`` lines where the point is counted rather than forced.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Test
   * - Each option set in the SYN (MSS, +WS, +TS) and a peer declining all
     - tcp_open_*
   * - Port sample repeated by the port of an ESTABLISHED, TIME_WAIT or
       SYN_SENT session
     - tcp_open_port_collision, tcp_open_port_collision_time_wait,
       tcp_open_port_collision_syn_sent
   * - LFSR read in the first cycle after reset
     - tcp_lfsr_stream
   * - Delayed, immediate and duplicate ACK answers, hole fill
     - rx_out_of_order, rx_reorder_random
   * - Each receive drop kind counted once per frame
     - rx_bad_frames
   * - One and two VLAN tags, IPv4 options, CAM miss to hrx
     - rx_vlan_tags, rx_cam_miss_raw
   * - rcv_nxt and ACK field wrapping at 2^32 with window scale 14
     - tcp_wrap_wscale14
   * - snd_una, snd_max and order sequence numbers wrapping at 2^32 with
       window scale 14
     - tcp_send_wrap_wscale14
   * - Keepalive probe answered and unanswered
     - tcp_keepalive_probes
   * - Keepalive probe limit reached, from the SYN-ACK and from an answer
     - tcp_keepalive_probe_limit
   * - Ring reused beyond 4,096 bytes per session
     - tcp_orders_acked
   * - FIN behind an order in flight
     - tcp_fin_after_order
   * - Third duplicate ACK behind a full-size segment under backpressure
     - tcp_fast_retransmit_loaded
   * - Retransmission after an RTO beside an order capture, and a capture
       write on a bank still to be read (``cover rto_order_overlap``,
       ``cover rto_bank_contention``)
     - tcp_rto_bank_sweep
   * - Zero window during a pending order, persist backoff, lost update
     - tcp_zero_window_persist
   * - Window below one order with nothing waiting, lost update
     - tcp_persist_small_window
   * - Pin taken in the cycle of the ACK write-back (``cover pin_ack_race``)
     - tcp_retx_pin_ack_race
   * - Priority paused while another flows
     - tcp_pfc_pause_acks
   * - Reset with a frame on XGMII RX
     - tcp_reset_mid_traffic
   * - Record Route with room, full and with room for part of an address
     - icmp_echo_record_route
   * - Timestamp flags 0, 1 and 3 with room, full below and at overflow
       15, partial room, flag 3 with and without LOCAL_IP at the pointer
     - icmp_echo_timestamp
   * - Complete and incomplete source route beside Record Route and
       Timestamp
     - icmp_echo_options_route

6 Targets
=========

The targets measured here are listed below with the make target that runs
them. The rate target counts frames from the first to the last /S/ of the
test frames on XGMII RX and passes only when every payload byte reached rxp
and no drop counter moved. The test prints ``target rx_rate_64b`` with
``make test`` for the list's count and with ``make perf`` for the full count.

.. list-table::
   :header-rows: 1

   * - Target
     - Test
     - Limit
     - Measured
   * - Receive rate of 64-byte frames, no drop
     - rx_rate_64b (make test, 20,000 frames; make perf, 200,000 frames)
     - at least 37.2 Mpps
     - 37.20 Mpps over 20,000 frames and over 200,000 frames
   * - Fast retransmit, third duplicate ACK's last byte to /S/, 512-byte range
     - tcp_fast_retransmit (make test)
     - at most 32 cycles
     - 30 cycles
   * - Same behind a full-size segment and host backpressure
     - tcp_fast_retransmit_loaded (make test)
     - at most 32 cycles
     - 30 cycles
   * - Same for a full-size retransmission (twelve lost orders)
     - tcp_fast_retransmit_full (make test)
     - at most 32 cycles
     - 31 cycles
   * - Same behind fills that drain 1, 2, 4, 8, 4 + 4 and 1 + 7 stored
       segments
     - tcp_fast_retransmit_drain (make test)
     - at most 32 cycles
     - 34, 37, 30, 30, 30 or 34, and 30 cycles (missed for 1 and 2)
   * - Same behind a fill of B with priority b paused, then a pure ACK of B
     - tcp_fast_retransmit_behind_drain_ack (make test, make test-reduced)
     - at most 32 cycles
     - 30 cycles with seeds 1 to 3 in both builds
   * - Same behind fills of B and C with priority b paused
     - tcp_fast_retransmit_behind_two_drains (make test)
     - at most 32 cycles
     - 30 cycles with seeds 1 to 3

7 Runs
======

tcp_keepalive_probes, tcp_open_port_collision_syn_sent and
tcp_send_wrap_wscale14 (``dv/tests/cfg.list``) pass with seeds 1 to 3. The
test writes KEEPALIVE with PROBES 0, which sets no limit, so
tcp_keepalive_probes checks that the session stays ESTABLISHED and sends no
RST while four probes go unanswered.

tcp_rto_bank_sweep passes with seeds 1 to 3 and runs 515,000 cycles. With
TICK at 128 cycles the retransmission starts 12,829 cycles after the first
lost request, the contender starts before the retransmission in 27 rounds
and after it in 10, and on the coverage build seed 1 hits
``c_rto_order_overlap`` 200 times and ``c_rto_bank_contention`` 17 times.
icmp_echo_options (seeds 1 and 2) and icmp_echo_dscp (seed 1) pass.

icmp_echo_lsrr, icmp_echo_ssrr, icmp_echo_route_incomplete,
icmp_echo_route_malformed, icmp_echo_back_to_back and icmp_echo_with_orders
pass with seed 1 against the route reversal of tmb_ctl_proto, and were also
run once with seed 2 or 3 and passed. Seed 1 answered 39 reversed routes of
each type, 46 incomplete routes without a route, and 36 malformed or
boundary layouts, 6 of them with a reversed route. The bursts of four of
icmp_echo_back_to_back gave 29 replies and 3 drops for 32 requests (31 and
1 with seed 2). On the design before the reversal was built, the five tests
with a usable route failed at their first routed reply and
icmp_echo_route_incomplete passed.

The Record Route, Timestamp and unanswered-request tests were written
from interface sections 11.4 and 11.6 and run against the echo reply edits
of tmb_ctl_proto in this tree. icmp_echo_record_route, icmp_echo_timestamp,
icmp_echo_options_route, icmp_echo_unanswered_slot, ctl_reply_latency and
icmp_echo_option_mix pass with seeds 1 to 6 (icmp_echo_option_mix answered
98, 117 and 110 of 160 requests with seeds 1 to 3). With seed 1 the Timestamp test
checked 70 timestamps, the last one a tick count of 317 at cycle 40,586,
which agrees with the SYN's count taken from the LFSR model. A copy of the
test whose clock expected one tick more failed at the first timestamp. The
worst reply latency on an idle port was 38 cycles for echo and ARP replies
alike, against the bound of 48. The earlier ICMP tests pass on the same
tree with the new reference, with 3 requests of icmp_echo_options and 20 of
icmp_echo_route_incomplete left unanswered.

The 13 ARP tests pass with seeds 1 to 4 against the ARP resolution of
tmb_ctl_proto and tmb_host in this tree, and passed against each earlier
version of it that they were run on. With TICK at 128 cycles and ARP_RETRY
of 20 ticks, the first request left 17 to 21 cycles after the CMD access,
retries 2,448 to 2,560 cycles apart, ARP_FAILED rose 2,559 cycles after the
last request, and an open without a free entry failed 6 cycles after its CMD
access. The first refresh at 120 ticks left 15,342 to 15,358 cycles after
the confirming answer. The SYN followed the answer by 176 cycles and a CMD
on a resolved entry by 154 cycles.

The tests of recovery after a timeout, arp_vlan_entries, rx_effect_load and
the lane-4 runs were written from interface sections 10.4.4, 11.3.3 and
12.6, and were run on this tree before and after the RTL of timeout
recovery, of the TSecr of control segments and of the VLAN-keyed ARP cache
was merged. With that RTL, tcp_rto_window_loss repairs the lost window after
one expiry in 4 rounds, which carry 1, 2, 3 and 2 segments when the peer
acknowledges every second segment (1,867 cycles from the first
retransmission to the repair) and 1, 2, 4 and 1 segments with
``+ack_every=1`` (571 cycles). tcp_rto_first_last_lost sends the first and
the last segment again after one expiry and no other, and
tcp_rto_meets_order admits 15 orders and refuses 139 with WINDOW before the
repair. Before that RTL the window took 4 expiries in 250,000 cycles and was
not repaired, the last of the first-and-last case waited for a second
expiry, and in arp_vlan_entries the session on VID 202 sent no request and
was given the MAC of VID 101. rx_effect_latency and tcp_rx_latency with ``+start_lane=4`` found
the new ACK number from F + 17 and the new TSecr from F + 25 (d = 1) on
both RTLs.

The drain tests (tcp_fast_retransmit_drain, rx_drain_interleave,
rx_drain_same_session and rx_drain_reset) were written from interface
sections 12.5 and 12.6 and first run on the RTL of 7ec5430, where
tcp_fast_retransmit_drain measured 35, 40, 50, 70, 63 and 65 cycles. The
figures below are of that RTL, and all four tests were run again with the
drain sequencer of tmb_tcp_rx, where rx_drain_interleave,
rx_drain_same_session and rx_drain_reset pass with the same seeds, and
rx_drain_reset drains every slot from 28 cycles after the fill. rx_drain_interleave
passes with seeds 1 to 3, checking 150 runs and over 2,000 RCV_NXT reads
with each of seeds 2 and 3. rx_drain_same_session passes with seeds 1 and
2, its probes ending 12 to 50 cycles after the fill. rx_drain_reset passes
with seeds 1 and 2. A RESET written 0 or 4 cycles after the fill's last FCS
byte left nothing of the fill on rxp, one at 8 cycles the fill alone, and
the slots drained then rose by one for about every 5 cycles of delay, to
all six from 40 cycles. tcp_fast_retransmit_drain fails (section 6).
A copy of rx_drain_interleave that moved some seen tlast positions by one byte
and a 20-cycle RCV_NXT bound failed on both checks.

The set-aside tests (rx_setaside_payload, rx_setaside_many_fills,
rx_setaside_close and rx_setaside_random) were written from interface
sections 12.3.3 and 12.5 for descriptors that meet a queued or running
removal, and pass on the RTL of this tree with seeds 1 to 3, and 1 to 4 for
rx_setaside_random, and rx_setaside_many_fills also with seeds 1 to 3 in
the reduced build. Their bursts reach 24 payload descriptors and 224 ingress
words. In rx_setaside_close a RESET written 0 or 2 cycles after V's fill
left nothing of V on rxp, and RESETs up to 91 cycles after it stopped V's
removal when other removals were ahead of it. Their pure ACKs find no engine
data outstanding, so they start no fast retransmission.

rx_effect_load and rx_effect_load_drains check the recurrence of interface
section 12.6, with L_i and the fixed points of P"_j and E_j, and pass with
seeds 1 to 3 on the RTL of this tree. The three seeds give the same bounds,
because the seed changes the bytes of the bursts and not their timing.
rx_effect_load places 16 credit, 9 ACK, 1 own-bytes ACK and 9 TSecr probes
on their latest cycles. 60 of its 382 bounds lie 1 cycle above F_j + 15 +
d_j, each set by the lock term (M_j + 7) of a segment that follows the
fill's removal, and no other term sets a bound. rx_effect_load_drains
places 32, 20, 3 and 20 probes. In its run P_(j-1) + 7 set E_j alone 110
times by up to 18 cycles, E_i + 7 of P"_j 22 times by up to 22 cycles and
X_q(j) + 11 22 times by up to 7 cycles over every other term (37 above F_j
+ 15 + d_j). The lock term raised 132 bounds and set E_j in 110 of them,
and M_j + 1 set G_j 22 times by up to 15 cycles over E_j + 1. The term E_i
+ 7 of the set-aside segment counts for the probe segment two places behind
it in every burst of the first kind, where L_i is below P'_j and X_q(i) + 4
is not, and an order offered in E_j + 1 of that segment carries its R. No
term of either fixed point counted only through an earlier one, so the
iteration past its first value is not exercised. X_q(j) + 4 never set E_j
alone, because a probe descriptor had always been taken by then, and E_h +
7 of E_j and W_j never counted.

The list runs in ``make test`` with 20,000 frames in rx_rate_64b. The
200,000-frame run is ``make perf`` (``+frames=200000``), which took about
eight minutes including the capture check. The figures above come from runs
with assertions on.

The list was run against the RTL of the working tree, which includes the
admission fix for a pin taken in the cycle of an ACK write-back. Its 31
lines at that time passed, and tcp_open_port_collision_time_wait, added
after the run, passed when run alone. The list was also run against the RTL
before that fix. There tcp_retx_pin_ack_race 1 fails and the other lines
pass. The case is listed below.

.. list-table::
   :header-rows: 1

   * - Stimulus
     - Expected
     - Seen
     - Unit
   * - Round with the partial ACK 188 cycles behind the third duplicate ACK
       (delta 190), the session's ring full, orders of a second template
       requested every third cycle
     - The retransmission from the old snd_una holds its pin, so every order
       is refused RING until it ends
     - An order is admitted 30 cycles before the retransmission's /S/ and
       takes sequence number old snd_una + 4,096. Its capture overwrites the
       pinned bytes, and the retransmitted frame carries the order's bytes
       with a good FCS and a wrong TCP checksum (in two rounds of the sweep)
     - tmb_spec_tx and tmb_tcp_state (ring credit counted from the new
       snd_una while the pin holds the old one)
