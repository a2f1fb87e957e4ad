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
       with go-back retransmission, closes either side, sends RST and PFC
       frames, and holds the engine's byte stream as received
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
drained as soon as they connect. Where the engine may drop a segment for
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
peer_mss field, while a retransmission is limited to that less 12 bytes with
timestamps. A retransmission seen outside recovery is taken as a timeout.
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
are described below. tcp_keepalive_probes, tcp_open_port_collision_syn_sent
and tcp_send_wrap_wscale14 are listed in ``dv/tests/cfg.list``.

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
     - Every 64-bit value bit for bit, no wait state, latch zero after reset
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
   * - tcp_fast_retransmit
     - Six orders lost on the link, three duplicate ACKs on an idle receive
       path
     - Retransmission from snd_una within min(SMSS, flight), latency target,
       RETX_FAST, recovery
   * - tcp_fast_retransmit_loaded
     - As above with rxp held low, two full-size segments already buffered
       and the third duplicate ACK right behind a full-size segment
     - As above
   * - tcp_rto_bank_contention
     - Orders of 32 bytes every 24 cycles around the expected RTO expiry,
       with a peer window of one SMSS so the timeout leaves the credit
       unchanged
     - RETX_TIMEOUT, order frames beside the retransmission, resent bytes,
       full recovery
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
   * - Ring reused beyond 4,096 bytes per session
     - tcp_orders_acked
   * - FIN behind an order in flight
     - tcp_fin_after_order
   * - Third duplicate ACK behind a full-size segment under backpressure
     - tcp_fast_retransmit_loaded
   * - Retransmission beside an order frame (``cover rto_order_overlap``)
     - tcp_rto_bank_contention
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
   * - Fast retransmit, third duplicate ACK's last byte to /S/
     - tcp_fast_retransmit (make test)
     - at most 32 cycles
     - 32 cycles
   * - Same behind a full-size segment and host backpressure
     - tcp_fast_retransmit_loaded (make test)
     - at most 32 cycles
     - 32 cycles

7 Runs
======

tcp_keepalive_probes, tcp_open_port_collision_syn_sent and
tcp_send_wrap_wscale14 (``dv/tests/cfg.list``) pass with seeds 1 to 3. The
interface specification sets no limit on unanswered keepalive probes, so
tcp_keepalive_probes checks that the session stays ESTABLISHED and sends no
RST while four probes go unanswered.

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
