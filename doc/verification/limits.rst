=====================================
Tombolo-TOE Testbench Model Limits
=====================================

1 Soak model
============

The soak compares the engine with a transaction-level model over 64
sessions and an impaired link (``doc/verification/soak.rst``). Where the
specification gives no cycle for an effect at the ports, the model accepts
any outcome inside a window. The windows are listed below.

.. list-table::
   :header-rows: 1
   :widths: 45 15 40

   * - Check
     - Window
     - Reason
   * - Admission code, ACK and TSecr of an order frame against the model's
       credit and receive state
     - 135 cycles for the ACK, 142 for the TSecr and the credit
       (``RX_LOAD_ACK_LAG_CYCLES``, ``RX_LOAD_LAG_CYCLES``)
     - Interface section 12.6 gives the first cycle of each effect of a peer
       segment (F + 16 + d, F + 24 + d and F + 25 + d), and the model takes
       none earlier. Under load the section bounds the order frame with the
       final R as ACK by F + 151 + d, the frame with the new TSecr by
       F + 166 + d and the request that sees the new credits by F + 167 + d,
       and the windows are these lags (``RX_LOAD_FINAL_R`` and
       ``RX_LOAD_SEG``). The recursive bound
       E_j of the section, which is tighter when fewer segments are queued,
       is not modelled here. rx_effect_load checks each effect against it
       on a queued receive path. The same constants serve the soak,
       tcp_busy_orders_acks, tcp_ts_recent_bad_fcs and
       rx_fcs_pending_moves_nothing
   * - Admission RING, or a WINDOW answer not otherwise explained, after a
       retransmission of the session
     - 3,000 cycles
     - A timeout is seen only when its frame leaves
   * - Duplicate ACK counted after the clear of an expiry whose
       retransmission waited behind other frames
     - 128 cycles before the retransmission's /S/
     - Interface section 10.5.5 gives the cycle of an expiry and of its
       retransmission on an idle link only, so a retransmission off that
       grid is placed by this window (118 cycles seen). A timeout that
       followed frames sent back to back from the last grid cycle, which
       began after the grid cycle of the tick before, is placed on that
       grid cycle instead
   * - RX_INGRESS_DROP pulse after a segment
     - 64 cycles after its last FCS byte
     - No cycle from a segment's /T/ to its drop pulse is specified
   * - Admission NO_CONTEXT after a commit
     - 64 cycles
     - Committed frames wait for tmb_tcp_state

The limits of the model that remain are listed below with their effect.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Limit
     - Effect
   * - Timeouts learned from the wire
     - A fast or partial-ACK retransmission whose frame is held for RTO_MIN
       or longer (for example behind a long pause of its priority) is taken
       as a timeout.
   * - Expiry next to a third duplicate ACK
     - The model follows one reading, ordering an expiry and an ACK of one
       session by their cycles of entry into the TCB pipeline (interface
       section 10.5.5). It places an expiry exactly only when its
       retransmission starts on the grid of cycle 100 of a tick, or when
       it is taken as a timeout behind frames sent back to back from that
       cycle. Behind frames, an expiry that entered after c(T) + 81, held in
       tmb_timer or behind another event of its session, is still placed in
       c(T) + 81. A retransmission of a request that lands on that grid by
       chance (one cycle in TICK.CYCLES) with its ACK entered less than 19
       cycles before it is taken as the expiry's.
   * - Ingress drops not placed
     - A drop among several segments that ended within the 64-cycle window
       is placed only when the drops equal the segments with payload.
       Otherwise it is counted in the summary, and the ACK and TSecr checks
       of those sessions take any value from the rcv_nxt and ts_recent before
       them up to the highest peer data and TSval on XGMII RX (13 of 326
       drops in a run of seed 201). Drops occur only with ``+rxp_stall=1``.
   * - ACK timing
     - The soak does not check when each owed ACK leaves, because pause
       frames hold ACKs for long times. The receive tests check it.
   * - TSecr of a control segment
     - The pick of a control segment is not seen at the ports, so the soak
       allows ts_recent after any prefix of the session's segments between
       the bounds listed in ``doc/verification/soak.rst``. A segment is
       known to be counted only once four control segments have started
       after its latest entry, so the ACK that a segment requests at once
       is tied to its TSval by rx_effect_latency and tcp_rx_latency only.
       The ACK cut is left out in a session whose reorder slots the model
       lost track of, and the check is skipped in a session with an ingress
       drop that was not placed. The log counts the frames for which more
       than one value was allowed.
   * - Expiry that leaves no frame
     - The model learns an RTO expiry only from its retransmission, or from
       a WINDOW answer within 3,000 cycles of one. An expiry whose request
       or frame is dropped (interface sections 10.4.4 and 11.1) leaves the
       model's cwnd too high, and a later WINDOW answer fails the soak. A
       failure of long soak seed 132 on an earlier merge was read so. That
       seed passes on 7ec5430 with the model of ``doc/verification/soak.rst``
       section 1.4, so the reading was not confirmed.
   * - Pieces of timeout recovery
     - The model takes the range that the ACKs since the expiry asked for
       from its own snd_una, cwnd and send window, and does not follow the
       mirror from which each piece is formed. A second expiry whose frame
       starts inside
       that range at the last piece's end is taken as a piece by tests
       without an RTO_MIN bound, which check RETX_TIMEOUT instead.
   * - Refusal when a pin moves
     - Interface section 10.4.2 states that a retransmit pin changes no
       admission answer by itself. Because RING is accepted for 3,000 cycles
       after a retransmission, the soak would not catch a design that
       refused the pinned session with RING when a pin is set or moved.
   * - Peer resends in the stimulus phase
     - The peer resends its whole unacknowledged stream after each silence
       of its resend time. With many sessions behind, these resends queue
       before XGMII RX for longer than that time and are queued again, which
       can run the drain out of cycles. Pacing them as in the drain moves
       every seed onto another path, on which seeds 104, 105, 109, 111, 125
       and 136 failed, so it is used in the drain only.
   * - ARP next hops never change
     - Up to 12 sessions open in ARP mode and every request is answered, but
       no host changes its MAC during a run, so the rewrite of PEER_MAC in
       bound sessions (interface section 11.3.5) is checked only by the ARP
       tests.

2 Top-level test models
=======================

The limits of the models of the directed top-level tests are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Limit
     - Effect
   * - Reorder model
     - Once all eight reorder slots are taken, the receive tests compare the
       payload stream with the peer's stream only and skip the ACK-timing
       rules, and say so in their logs.
   * - Offer cycle of the order model
     - The offer cycle of an order behind a frame does not cover a frame
       ahead that is withdrawn (STALE, CLOSED, WINDOW, or a change of
       template in its grant cycle or the next).

3 Unit benches and property checkers
====================================

The limits of the unit-level checkers are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Limit
     - Effect
   * - Window of the timer property checker
     - An expiry that can be either the late expiry of a replaced deadline
       or the expiry of the new one is counted as the late one, and the new
       deadline is then allowed once more within its bound, so the delivery
       and exactly-once checks are weaker in that window. Only the case of
       tb_timer catches the old hold of the timer hand.
   * - Reversed routes in the ctl_proto bench
     - The random option lists must reverse at least 15 routes per run. The
       default seed gives 30 and seed 11 gives 21.

4 Protocol models
=================

The limits of the Murphi models of ``make model`` are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Limit
     - Effect
   * - Size of the message model
     - ``model/tmb_commit.m`` with three orders per session does not finish
       in 300 s, so ``make model`` also checks a copy with a ring and window
       of one unit, the smallest size that shows the pin case.
   * - Pipeline model of tmb_tcp_state
     - ``model/tmb_pipeline.m`` models the ring credit of a write-back that
       meets a requested retransmission, but not the input registers of
       segments, commits and expiries or the registered ``spec_busy``. Its
       hazard rules are unchanged by them.
