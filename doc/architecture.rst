=====================================
Tombolo-TOE Microarchitecture
=====================================

1 Design
========

Tombolo-TOE runs on one 390.625 MHz clock. Every data path is 64 bits wide and
moves one beat per cycle. The transmit path is cut-through from the order port
to XGMII, and a frame that has started is never stalled. The receive path
writes session payload into the ingress buffer as it arrives and releases a
frame to the TCP stack only after every check has passed.

The units and what each owns are listed below.

.. list-table::
   :header-rows: 1

   * - Unit
     - Owns
   * - tmb_host
     - APB register file, per-session and global configuration, statistics
       counters, interrupt, raw host transmit and receive FIFOs
   * - tmb_spec_tx
     - Order channels, template and descriptor RAMs, order contexts,
       admission, order frame builder, late-field merge, checksum patch,
       commit and abort sequencing, retransmit capture
   * - tmb_tx_sched
     - Class arbitration, token buckets, pause gating, checksum patch stage,
       start notice to the MAC
   * - tmb_tag
     - 802.1Q and 802.1ad insertion with the descriptor's urgency entry,
       DSCP rewrite with IPv4 header checksum update, 4-byte realignment
   * - tmb_mac
     - XGMII transmit and receive, CRC-32, deficit idle count, abort
       encoding, pause reception, pause timers and pause frame source
   * - tmb_rx_parse
     - Header parsing, checksum checks, 4-tuple CAM, ingress buffer,
       dispatch to the TCP stack, ARP/ICMP unit or host
   * - tmb_tcp_rx
     - Receive sequence space, acceptability, reorder buffer, payload
       delivery, ACK requests
   * - tmb_tcp_state
     - TCB, connection state machine, ACK processing, congestion control,
       RTO, LFSR and ISN, control segment builder with ACK coalescing
   * - tmb_timer
     - Time base, timestamp clock and timer wheel
   * - tmb_retx_buf
     - Retransmit banks, per-session rings, capture writes, retransmit frame
       builder, pins
   * - tmb_ctl_proto
     - ARP replies, ARP cache and requests for next-hop resolution, ICMP
       echo replies

2 Unit interfaces
=================

2.1 Conventions
---------------

Every channel between units carries a struct from tmb_pkg. A channel with a
ready signal transfers when valid and ready are both high. A channel without
ready transfers whenever valid is high, and its receiver must take it. A
per-session table that other units read is shared through its write-back
(section 2.6), never exported whole.

2.2 Transmit sources
--------------------

Six sources feed tmb_tx_sched: MAC control (tmb_mac), SPEC (tmb_spec_tx), RETX
(tmb_retx_buf), CTRL (tmb_tcp_state), ARP (tmb_ctl_proto) and HOST (tmb_host).
Each presents ``<src>_valid``, ``<src>_desc`` (tmb_txd_t) and ``<src>_beat``
(tmb_txb_t) and receives ``<src>_ready``.

1. A source offers a frame by raising valid with beat 0 (``first`` set) and
   the frame descriptor. It holds both stable until ready.
2. Once beat 0 has transferred, tmb_tx_sched holds ready high on every cycle
   until the beat with ``last`` has transferred, and the source presents the
   next beat on every one of those cycles. A source that cannot guarantee this
   must buffer the frame first.
3. ``desc.len`` is exact. The number of beats is ``ceil(len / 8)``.
4. Beats of an order frame carry ``spec`` and ``ctx``. When the direct abort
   path names the context of the frame that SPEC offers or streams,
   tmb_spec_tx drops valid from the next cycle, even without ready, and
   tmb_tx_sched ends the frame there.
5. ``patch_en`` and ``patch`` are applied by tmb_tx_sched before its output
   register. Only SPEC sets them. ``patch`` may be formed combinationally
   from tmb_spec_tx registers in the cycle the beat transfers, never from a
   port.

2.3 Scheduler, tagger and MAC
-----------------------------

tmb_tx_sched grants a frame in cycle S, which is the cycle in which beat 0
transfers from its source. It registers each beat, so beat k of the frame
leaves tmb_tx_sched in cycle S+1+k. In cycle S+1 it also presents
``tx_start`` to tmb_mac, with the descriptor and the frame length after
tagging. tmb_tag adds one register stage, so beat k reaches tmb_mac in cycle
S+2+k. tmb_mac loads /S/ and the preamble into its output register at the end
of cycle S+1, so /S/ is on XGMII TX in cycle S+2.

tmb_mac raises ``start_ok`` in cycle t when a frame granted in cycle t+1
would keep the inter-frame gap with deficit idle count, unless cycle t starts
a frame or ends the order frame on the wire. tmb_tx_sched picks the next
source in cycle t from it, grants in t+1, and never grants while a frame is
still streaming from a source. Beat 0 of a new frame transfers no earlier than the cycle after the
last beat of the current frame.

2.4 Order frames and the abort path
-----------------------------------

``spec_abort_valid`` and ``spec_abort`` are combinational from the decision
port (a tag compare against the live contexts) or from a registered internal
abort. tmb_tx_sched and tmb_tag drop every registered beat whose ``ctx``
matches. tmb_mac replaces its next output beat by /E/ when it is sending that
context, then ends the frame with the complement of the correct FCS and /T/.
When the context's /S/ is not yet on the wire, tmb_mac cancels the start and
the frame leaves no trace. No other frame is touched.

``spec_commit[ctx]`` is set by tmb_spec_tx when a commit has been accepted for
the frame of that context. tmb_mac samples it one cycle before it emits the
first FCS byte. A frame without a commit at that cycle is ended as an abort
and reported silent. tmb_mac reports on ``spec_done`` every order frame whose
``tx_start`` it received, including frames cancelled before /S/ (committed and
silent both clear).

2.5 Retransmit capture
----------------------

tmb_spec_tx copies every beat of an order frame that carries payload to
``cap`` one cycle after the beat leaves, with the checksum patch applied and
``keep`` restricted to payload lanes. ``cap.seq`` is the sequence number of
lane 0. tmb_retx_buf accepts one capture beat on every cycle and answers
``cap_done`` once the last word of the frame is in the RAM. tmb_spec_tx passes
a commit to tmb_tcp_state only after ``cap_done``. Captures are separated by at
least three cycles without ``cap_valid``. A capture cut short by an abort gets
no ``cap_done`` and changes no byte outside its range.

2.6 Connection state and per-session tables
-------------------------------------------

Three per-session tables are read outside their owners. The owner sends every
write as a valid bit, the session and the session's whole new record, in the
cycle its own entry takes the value. Each consumer keeps a copy of just the
fields it uses, loaded on the same edge and holding the owner's reset value
after reset, so the copy equals the owner's table in every cycle and every
select is local. A copy is held in flops of the consumer or in register
files behind tmb_sess_ram (below), and each unit document lists which. The
tables are listed below.

.. list-table::
   :header-rows: 1

   * - Table
     - Owner
     - Write-back
     - Copies in
     - Reset
   * - Session configuration (tmb_sess_cfg_t)
     - tmb_host
     - ``scfg_wr_valid``, ``scfg_wr``
     - tmb_spec_tx, tmb_tcp_state, tmb_retx_buf
     - SESS_CFG_RESET
   * - Connection mirror (tmb_mirror_t)
     - tmb_tcp_state
     - ``mirror_wr_valid``, ``mirror_wr``
     - tmb_spec_tx, tmb_retx_buf
     - 0
   * - Receive sequence space (tmb_rx_mirror_t)
     - tmb_tcp_rx
     - ``rxm_wr_valid``, ``rxm_wr``, two lanes
     - tmb_spec_tx, tmb_tcp_state, tmb_retx_buf
     - 0

tmb_tcp_rx writes its table from its header stage (lane 0) and from control
changes (lane 1) in one cycle. Lane 1 is applied after lane 0. tmb_tcp_state
drives ``rx_ctl`` from its write-back stage, and tmb_tcp_rx registers it and
sends lane 1 in the next cycle, so no path runs from ``rx_ctl`` to
``rxm_wr``. The connection
state alone is needed by every session at once, so tmb_tcp_state exports it
as the vector ``sess_state``, which tmb_tcp_rx and tmb_host read. tmb_host
reads the other fields it shows over APB through read ports: it drives
``mir_rd_session`` and ``rxm_rd_session`` in the APB setup cycle, and
tmb_tcp_state and tmb_tcp_rx return ``mir_rd`` and ``rxm_rd`` from a flop
loaded on the next edge with the entry of that cycle, in time for the access
cycle.

A per-session table over 4,096 bits is held in register files behind
tmb_sess_ram, whose contents are not reset. After every reset each such
table writes its reset record into its entries in the first SESSIONS
cycles, and all of them finish in the same cycle. tmb_host takes no APB
transfer until its own tables are ready, and tmb_spec_tx takes no order
request until its own are, so no write-back, command or order reaches a table
during the sweep. The other ports take transfers from the first cycle after
reset (interface section 8).

tmb_spec_tx sends each committed frame on ``commit`` and receives
``commit_wb`` in the cycle the mirror reflects it. ``spec_busy[s]``
is high from the cycle a frame of session s is granted until its outcome is
written back. tmb_tcp_state sends a FIN only when ``spec_busy[s]`` is
low.

2.7 Receive path
----------------

tmb_mac delivers received frames on ``rx_beat`` without preamble and FCS, with
``error`` on the last beat of a frame that must be dropped. tmb_rx_parse sends
frames that do not belong to a session to tmb_host (``raw_rx``) and ARP and
ICMP echo for the local address to tmb_ctl_proto (``ctl_rx``). Both are
streams without ready. The receiver stores each frame and discards it when the
last beat has ``error`` set or when the frame does not fit. Session segments
go to tmb_tcp_rx as ``rxd`` descriptors after every check has passed, with any
payload in the ingress buffer.

3 Unit documents
================

Each unit's pipeline, state, tables and assertions are described in its own
document under ``doc/arch``, listed below.

.. list-table::
   :header-rows: 1

   * - Unit
     - Document
   * - tmb_host
     - ``doc/arch/host.rst``
   * - tmb_spec_tx
     - ``doc/arch/spec_tx.rst``
   * - tmb_tx_sched
     - ``doc/arch/tx_sched.rst``
   * - tmb_tag
     - ``doc/arch/tag.rst``
   * - tmb_mac
     - ``doc/arch/mac.rst``
   * - tmb_rx_parse
     - ``doc/arch/rx_parse.rst``
   * - tmb_tcp_rx
     - ``doc/arch/tcp_rx.rst``
   * - tmb_tcp_state
     - ``doc/arch/tcp_state.rst``
   * - tmb_timer
     - ``doc/arch/timer.rst``
   * - tmb_retx_buf
     - ``doc/arch/retx_buf.rst``
   * - tmb_ctl_proto
     - ``doc/arch/ctl_proto.rst``

4 Memories
==========

Every RAM sits behind ``tmb_ram_sp`` (single port) or ``tmb_ram_1r1w`` (one
read and one write port), which map it onto ASAP7 macros. Each macro has its
own simulation model in ``rtl/macros``. The memories are listed below.

.. list-table::
   :header-rows: 1

   * - Memory
     - Unit
     - Words x bits
     - Macros
   * - Retransmit banks (8)
     - tmb_retx_buf
     - 1024 x 256 each
     - 4 x fakeram7_256x256 each
   * - Template payloads
     - tmb_spec_tx
     - 1024 x 256
     - 4 x fakeram7_256x256
   * - Template descriptors and field sums (two copies)
     - tmb_spec_tx
     - 256 x 256 each
     - fakeram7_256x256 each
   * - Reorder buffer
     - tmb_tcp_rx
     - 512 x 256
     - 2 x fakeram7_256x256
   * - Ingress buffer
     - tmb_rx_parse
     - 256 x 256
     - fakeram7_256x256
   * - Raw host transmit and receive FIFOs
     - tmb_host
     - 512 x 64 each
     - 4 x fakeregfile_128x64 each
   * - ICMP echo buffer
     - tmb_ctl_proto
     - 256 x 64
     - 2 x fakeregfile_128x64
   * - TCB
     - tmb_tcp_state
     - 64 x 512
     - 8 x fakeregfile_64x64
   * - Timer deadlines
     - tmb_timer
     - 64 x 64
     - fakeregfile_64x64

The ICMP echo buffer has a read and a write port because a reply streams out
on every cycle while the next request may arrive, and the receive stream
cannot be held.

The per-session tables and copies of section 2.6 are not in the table above.
They are held in register files behind tmb_sess_ram or in flops of their
unit, as section 2.6 and the unit documents give. tmb_sess_table, a flop
table loaded from a write-back, is used only by the unit testbenches of
tmb_tcp_rx and tmb_tcp_state, which keep their own copies of the broadcasts
in it.
