===============================
tmb_tcp_state Microarchitecture
===============================

1 Design
========

tmb_tcp_state keeps the transmission control block (TCB) of 64 sessions in
a 1R1W register file and updates it in a seven-stage read-modify-write
pipeline that takes one event per cycle. Values that other units read within
a fixed time are held in the mirror table and written in the same cycle as
the TCB. Every mirror write is also sent on ``mirror_wr``, so the copies that
other units keep change on the same edge. The unit keeps its own copies of
the session configuration and of the receive mirror, loaded from the write
broadcasts of tmb_host and tmb_tcp_rx. The connection rules are specified in
the TCP connection rules section of the interface specification, and this
document covers only how they are built.

The sub-modules are listed below.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - tmb_tcp_state
     - Global configuration register, session interlock, TCB RAM,
       write-back, statistics register
   * - tmb_tcp_issue
     - Command register, input skid buffers of segments, commits and
       expiries, event arbitration
   * - tmb_tcp_ring
     - Ring credit of stage E, pin and guarded-credit refresh requests,
       sessions with a retransmission in progress
   * - tmb_tcp_pkg
     - TCB row, event, stage A flag, congestion datapath, write-back action and
       control segment types, serial compares, carry-save sums, lowest set bit
   * - tmb_tcp_tables
     - Register-file copies of the mirror and session configuration, the
       flop tables of state, 4-tuple keys, option enables and receive
       mirror, and the host read port
   * - tmb_tcp_compare
     - Stage A compares of an event against its TCB row and mirror
   * - tmb_tcp_pipe
     - Stage B connection state machine, fast retransmit request, stages C to
       W
   * - tmb_tcp_cc
     - Congestion window, RTT estimator, RTO and window credit, four stages
   * - tmb_tcp_timer_arm
     - Timer command mux and the fixed-delay arm bitmaps
   * - tmb_tcp_retx_req
     - Retransmit request register, the pending-session path and its mirror
       copy, retransmit points and range ends of timeout recovery
   * - tmb_tcp_ctrl_tx
     - Per-session control segment requests, delayed ACK counting, session
       pick and field gather
   * - tmb_tcp_ctrl_build
     - Control frame header (placed by ``hdr_place`` of tmb_hdr_pkg, shared
       with tmb_retx_buf), options, checksums and beats
   * - tmb_tcp_open
     - Active open sequencer: port draw, 4-tuple compare, ISN and offset
   * - tmb_tcp_lfsr
     - 64-bit LFSR, 64-cycle sample gate, 4-microsecond counter

2 Session tables
================

2.1 Write broadcasts and copies
-------------------------------

Each per-session table has one owner, which sends every write as a valid,
a session and the whole new record in the cycle its own entry takes the
value. Every copy in the unit is loaded from that broadcast, so it equals the
owner's entry after every edge, including the reset value. The tables of the
unit are listed below.

.. list-table::
   :header-rows: 1

   * - Table
     - Owner
     - Broadcast
     - Reset value
     - Read by
   * - Session configuration
     - tmb_host
     - ``scfg_wr``
     - SESS_CFG_RESET
     - Issue stage (ts_en, ws_en), 4-tuple compare, CAM write, control
       builder
   * - Receive mirror
     - tmb_tcp_rx
     - ``rxm_wr`` (two lanes, lane 1 applied last)
     - 0
     - Stage A (rcv_nxt), control builder (rcv_nxt), duplicate-ACK reference
   * - Mirror
     - tmb_tcp_state
     - ``mirror_wr``
     - 0
     - Issue stage, open sequencer, retransmit requests, control builder,
       host read port, ``sess_state``

``mirror_wr`` is the write enable, session and data of the mirror
write-back, unregistered. Nothing else writes the mirror, so a copy fed from
``mirror_wr`` cannot differ from the mirror of the other units.

2.2 Register-file copies
------------------------

The mirror (226 bits a session, 14,464 bits in all) and the session
configuration (128 bits, 8,192 bits) are held in 1R1W register files
(tmb_sess_ram over fakeregfile_64x64). A register file has one read port, so
each reader that reads at its own session in a cycle has its own copy, and
every copy takes the same write stream. The copies are listed below.

.. list-table::
   :header-rows: 1

   * - Copy
     - Record
     - Macros
     - Read index
     - Writes
     - Data used in
   * - Mirror, issue
     - tmb_mirror_t
     - 4
     - ``issue_ev.session`` of the issue cycle
     - ``mirror_wr``
     - Stage A
   * - Mirror, control
     - tmb_mirror_t
     - 4
     - Registered pick of tmb_tcp_ctrl_tx
     - ``mirror_wr``
     - Frame kind decision and field gather
   * - Mirror, host
     - tmb_mirror_t
     - 4
     - ``mir_rd_session``, every cycle
     - ``mirror_wr`` one cycle late
     - ``mir_rd``
   * - Mirror, retransmit (tmb_tcp_retx_req)
     - state, snd_una, snd_max, piece size P
     - 2
     - Pick of the pending bitmaps
     - ``mirror_wr`` one cycle late
     - Request start, length and drop
   * - Configuration, control
     - tmb_sess_cfg_t
     - 2
     - Registered pick of tmb_tcp_ctrl_tx
     - ``scfg_wr``
     - Field gather

The read is registered, with data in the cycle after the index, as the flop
tables gave it. A read of a copy returns the entry after the writes of the
read cycle, and when the write of that cycle is to the read session the
written record comes from a bypass register, because the register file
returns undefined data for a read of the address it writes. The issue read
never needs the bypass, because a session is busy from its issue to its
write-back (section 3.3). The host and retransmit copies take each write one
cycle after ``mirror_wr``, so their read returns the entry as it stood in the
read cycle, without the write-back of that cycle. The host read port is
specified so (interface section 6.1), and the retransmit pick keeps the values
it had from the flop table. A write-back in the cycle before the read reaches
these copies in the read cycle and is returned by the bypass. ``mir_rd``
leaves on ports spread along the die edge, so the host copy keeps its bypass
select in four flops (``HIT_COPIES``), each selecting a quarter of the
record.

A register-file address is a handful of loads, so the late issue index drives
the copies directly. The receive mirror of the control builder is read
through a registered one-hot AND-OR port (tmb_tcp_table_read), selected by
the one-hot copy of the pick, and like the copies it returns the entry after
the writes of its read cycle. The 2-bit option table and the rcv_nxt field
of the receive mirror are read for stage A in stage A itself, by an AND-OR
of the flops selected by ``issue_hot`` registered at issue. The flops then
hold the writes of the issue cycle, so the read returns what a registered
read at issue would, and the late issue select reaches one register only.

2.3 Flop tables
---------------

The per-session bits that must be seen for every session at once stay in
flops. No flop table of the unit is over 4,096 bits. They are listed below.

.. list-table::
   :header-rows: 1

   * - Table
     - Bits
     - Reason
   * - State (from ``mirror_wr``)
     - 256
     - ``sess_state`` is read for every session by tmb_host, tmb_tcp_rx and
       the 4-tuple compare
   * - 4-tuple key: peer_ip, peer_port (``scfg_wr``), local_port
       (``mirror_wr``)
     - 4,096
     - Compared with a new tuple for every session in one cycle by
       tmb_tcp_open, and read at the write-back session for ``cam_wr``
   * - ts_en, ws_en
     - 128
     - Read by the issue stage, too narrow for a register file
   * - Receive mirror
     - 2,112
     - Two write lanes in one cycle
   * - Control requests, duplicate counts and references, delayed-ACK
       counts, held frames, FIN served (tmb_tcp_ctrl_tx)
     - 3,072
     - Set by segments and write-backs and cleared by the pick in one cycle
   * - Retransmit point and range end (tmb_tcp_retx_req)
     - 2,048 each
     - Written by the write-back and by the request load in one cycle, read
       at the pick
   * - Busy, FIN sent, close pending, refresh, retransmit and piece pending,
       arm bitmaps
     - 64 each
     - Searched by the issue arbitration and the pickers

2.4 Reset sweep
---------------

Register-file contents are not reset. From the first cycle after reset every
copy writes its reset record into entry 0, 1 and so on, one per cycle, so the
sweep fills the first ``SESSIONS`` cycles, and every copy of every unit is
ready in the same cycle. An asynchronous reset in mid-sweep starts the sweep
again at entry 0 and clears the delayed writes and every pipeline valid, so
no half-swept entry or write in flight survives. Nothing may read or write a
copy during the sweep, which tmb_sess_ram asserts.

The event ports take transfers from the second cycle after reset (section
3.1), but tmb_tcp_issue issues no event and passes no segment or delayed-ACK expiry
to the control builder until the copies are ready. A transfer taken during the
sweep waits in its input register, and the port backpressures when that
register is full. An OPEN starts its draw at once, because the 4-tuple compare
reads only flops, and its open event is issued no earlier than cycle 130. All
control, refresh and retransmit requests follow from events or pins, so none
is raised during the sweep. The host read port is addressed in every cycle, so
its read is enabled by the copy's ready. ``scfg_wr`` has no ready. A
configuration write during the sweep would be lost in the configuration copy
while the 4-tuple key flops took it, so tmb_host must hold APB until the sweep
has ended, and it does.

3 Event pipeline
================

3.1 Sources and arbitration
---------------------------

Segments, commits and timer expiries each pass a skid register before
arbitration, so the busy lookup starts from a register. A command waits in a
one-entry register. ``cmd_ready`` is high only while that register is empty
and no open is drawing samples, so an OPEN always starts in the cycle after
its transfer and its draw keeps the cycles of the specification.

Every port ready is a flop of its own, reset low and loaded in each cycle
with the value its condition will have in the next one: the skid entry free,
or the command register empty with the open sequencer idle. The flops are
set on the first edge after reset, so no port takes a transfer in reset or
in the first cycle after it, and the reset net reaches only reset pins. An
assertion checks each ready flop against its condition. The issue and the
open start are enabled by a flop set on the same edge.

Events are taken in this fixed priority: segments, commits, timer expiries,
CLOSE and RESET commands, open events, FIN sends and pin refreshes. A source
whose session is already in the pipeline is skipped, and the next source may
issue instead. DELACK expiries do not enter the pipeline, because they only
set a request flag in the control segment builder, so they leave the
expiry register in the cycle after their transfer.

3.2 Stages
----------

The pipeline stages are listed below. Cycle 0 is the transfer of a segment,
commit or expiry on its port.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - Work
   * - 1
     - I (issue)
     - Input register, arbitration, TCB read address, table read addresses,
       busy set
   * - 2
     - A
     - TCB read data and table reads. Serial compares of SEG.ACK against
       snd_una and snd_max, window scaling, wl1 and wl2 test, duplicate test,
       RTT samples, timer remainders, commit check, flight after the event,
       retransmitted FIN test. Fast retransmit request
   * - 3
     - B
     - State machine, new mirror and TCB fields, write-back actions, inputs
       of tmb_tcp_cc
   * - 4 to 6
     - C, D, E
     - tmb_tcp_cc: candidate windows and SRTT/RTTVAR (C), new cwnd and raw
       RTO (D), caps, clamps and min(snd_wnd, cwnd) (E). Ring credit from
       snd_una, the registered pin and the presented and accepted requests (E)
   * - 7
     - W (write-back)
     - Window credit, TCB and mirror write with ``mirror_wr``, outputs
       (commit_wb, sess_ev, cam_wr, rx_ctl, timer command, control requests,
       retransmit requests), busy clear

A sum of three or four operands is first reduced by full adders
(``sum_ab_less_c`` and ``sum_ab_less_cd``) and then takes one carry-propagate
add. This covers the timestamp RTT sample ts + ts_offset - TSecr, the
keepalive rest, the flight after a commit and the SRTT8 and RTTVAR4 updates.
Stage A also forms the flight after an ACK and after a commit, so stage B only
selects the flight of the event. The RTO chain folds the absolute value into
two parallel four-operand sums selected by the sign of the error, so SRTT8 and
RTTVAR4 are both formed in stage C.

The global configuration and ``spec_busy`` are registered on entry. The
configuration register resets to the reset value of the host's global
registers (``GLB_CFG_RESET`` in tmb_pkg, which the host's registers reset to
as well), so it holds that value in the first cycle after reset without
relying on the clock running during reset.

3.3 Session interlock
---------------------

A busy bit per session is set at issue and cleared at write-back. An event
for a busy session waits, so no bypass is needed and the RAM never reads the
row it writes in the same cycle. The next event of a session can issue in the
cycle after its write-back and reads the written row and the updated mirror.
The input registers sit ahead of the issue and do not change this rule.
Assertions check that no event issues for a busy session and that at most
seven sessions are busy.

3.4 TCB row
-----------

The TCB row is 512 bits (eight 64x64 register-file macros) and holds snd_wnd,
snd_wl1, snd_wl2, cwnd, ssthresh, the byte counter, recover, the timed
segment, SRTT8, RTTVAR4, the wanted and armed RTO deadlines, the last receive
tick, RTO, the window scale, duplicate, backoff and unanswered keepalive
probe counts and the flags of recovery, timeout recovery, timing, persist
and keepalive. Rows are written whole on OPEN, so RAM contents need no
reset.

The keepalive probe count is cleared by the SYN-ACK and by every accepted
segment, together with the last receive tick. Stage A compares it with
``keepalive_probes`` (``ka_limit``), so a due KEEPALIVE expiry in stage B
either requests a probe and increments the count or, at the limit, takes
the same close path as a RETX backoff reset with its own event bit.

3.5 Received FIN
----------------

Stage B moves the close states on ``fin_take`` of the segment event and
never on the FIN flag, because tmb_tcp_rx takes a FIN only in order and
inside the window. A FIN above a hole takes effect only when the peer sends
it again after the hole is filled, because a stored segment keeps only its
bytes. A segment with ``fin_take`` requests an ACK.

In TIME_WAIT the peer's retransmitted FIN is not acceptable and arrives with
``accepted`` clear, so stage A recognises it from the segment alone: FIN and
ACK set, SYN and RST clear, and rcv_nxt - seq equal to payload_len + 1. The
two sides are formed by separate adders from registers and compared for
equality. rcv_nxt comes from the one-hot port of section 2.2, and it cannot
move in TIME_WAIT because the FIN has been received. Stage B then arms
TIME_WAIT again whatever ``accepted`` says. ``a_fin_take_accepted`` checks
that every segment with ``fin_take`` is accepted and carries FIN without
RST.

4 Write-back outputs
====================

4.1 Mirrors and credits
-----------------------

The mirror of the event's session is written in the write-back cycle and is
visible from the next cycle, together with ``commit_wb``, ``sess_ev`` and
``cam_wr``, which are registered at the same edge. ``rx_ctl`` leaves in the
write-back cycle itself, like ``mirror_wr``, because tmb_tcp_rx registers it.
Its lane of ``rxm_wr`` therefore comes from tmb_tcp_rx in the next cycle, and
the receive mirror here takes it on the edge after that. The window
credit comes from tmb_tcp_cc. The ring credit is formed in stage E and
registered, so ``mirror_wr`` is driven from flops and no path runs from an
input of the unit to an output.

The ring credit must never count space that a pin holds, neither the pin of
the write-back cycle nor one set before the session's next write-back,
because tmb_spec_tx admits from the mirrored credit alone (design review
P-1 and R-3). Stage E sees ``retx_pin`` through one register, which is the
pin of two cycles before the write-back. A later pin comes from a request
that is presented in stage E or was accepted one or two cycles before it.
tmb_retx_buf clips the pin start up to the snd_una of the cycle after the
acceptance, so the start is never below the request's seq. For a request
accepted in stage E that snd_una is older than the write-back, so an ACK
written back then can move snd_una past the pin start. Stage E therefore
uses the seq of the presented request and of the requests accepted in the
two cycles before as stand-in bases, from registers. It forms the credit
from five bases in parallel (snd_una, the registered pin and the three
requests), each a 32-bit subtraction and a range test, and takes the
smallest result in three levels of 13-bit compares. When a stand-in lowered
the credit, the write-back sets the refresh request of its session, so the
credit recovers when the request pins nothing or pins above its seq. A
change of ``retx_pin`` sets a refresh request for the old and new sessions,
and the refresh event rewrites the mirror.

Two ways of removing the feedthrough were weighed. tmb_retx_buf could export
the next pin from a register, but the clip needs the snd_una of R1, so the
pin itself would have to move one cycle later and leave one more cycle in
which admission sees the range unpinned. The stand-in keeps the pin timing,
adds no port, and costs about 80 flops and a refresh event only after a
request whose credit term was the smallest. It lowers the credit only for a
write-back within three cycles of a request, and only when the request then
pins above its seq or not at all. Assertions check that every new pin comes
from the request accepted two cycles before it and starts at or above its
seq, that a new pin never finds a mirror that counts its bytes as free, that
the credit written never exceeds the credit counted from the live pin, and
that it equals the snd_una credit when no pin or request names the session.

4.2 Timer commands
------------------

An event produces at most one computed timer command (RETX, persist re-arm,
keepalive re-arm), taken in its write-back cycle. Arms with a fixed delay
(DELACK, TIME_WAIT, the first PERSIST and KEEPALIVE) set a per-session bit
and are sent in cycles without a computed command, lowest session first. A
close with PERSIST armed sets a cancel bit of the same kind, sent after every
arm, and a later first PERSIST arm of the session clears it. The
RETX timer is lazy: the TCB keeps the wanted deadline and the armed deadline,
and a restart to a later deadline leaves the armed timer running. Its expiry
then re-arms it for the remaining ticks. The fixed-delay TIME_WAIT arm is sent some
cycles after its write-back, so its deadline is recorded in the write-back
as the event's tick plus time_wait_ticks, in the armed-deadline field of
RETX, which is free once the FIN is acknowledged. A restart by the peer's
retransmitted FIN writes the field again. A TIME_WAIT expiry closes
the session only when its tick has reached that deadline, and stage A forms
the compare. The timer's own deadline is never earlier, because it counts
from the tick of the arm command.

4.3 Retransmit requests
-----------------------

``retx_req`` is driven from a register. The fast retransmit is formed in
stage A from the mirror (seq = snd_una, len = min(P, flight), with P the
SMSS cut to the payload of one retransmitted frame) and loaded directly when
the register is free, so it is valid in the third cycle after the segment's
transfer. Otherwise, and for partial ACKs and timeouts, a per-session
pending bit is set. A two-stage path picks the lowest pending session, reads
its mirror copy and forms the request in the next cycle, loading the
register when the fast path does not need it. A picked request that finds
the register still busy sets its pending bit again and is picked anew, so no
request leaves with a mirror older than two cycles and a held request whose
flight has become 0 is dropped. An assertion checks that no request has
length 0.

Timeout recovery adds a second pending bit per session, for pieces, and two
flop tables, the retransmit point H and the range end E. The expiry's
write-back sets H to snd_una and clears the piece bit, and every load of a
held request moves H to the end of that request. A write-back of a new ACK
below ``recover`` in timeout recovery sends snd_una, cwnd, snd_wnd and
``recover`` to tmb_tcp_retx_req. In the write-back cycle snd_una + cwnd,
snd_una + snd_wnd and the compare of cwnd with snd_wnd are formed side by
side, and the selected sum is registered. In the next cycle the smaller of
that sum and ``recover`` is written to E and the piece bit is set. The pick
has two levels, a lowest-set-bit encoder on each bitmap and a select, so any
whole-flight request is picked before any piece. The pick reads H and E of the picked session into registers,
together with the copy read. The new H of a load is written to the table
one edge after the load, from a register, because the load is decided late
by the fast path and ``retx_req_ready``. A pick in the cycle after the load
finds the table not yet written, so it sets a flag, and the piece stage takes
H from that register instead. A restart on the edge of the load cancels the
write. The piece stage works out both candidate starts
in parallel (H and snd_una of the copy), with the room left to E and the next
point of each, and selects one by the serial compare of H with snd_una, so a
single 32-bit subtraction and a compare lie between the copy and the request
register. A loaded piece with room left after it sets the piece bit again,
and the next pick reads the point that the load wrote. A piece picked before
a restart of its session reached the table is dropped, and a restart on the
edge of a load overrides the point that the load writes. A fast retransmit
clears the piece bit of its session in stage A and drops a piece of its
session in the piece stage in that cycle and the next, because the restart
of its own write-back comes too late to stop a piece loaded behind a direct
fast retransmit.

The pieces of one session therefore leave at most one every two cycles, and
tmb_retx_buf takes one request per frame, so the channel and not the piece
path limits recovery. Pieces are served lowest session first, so a session
with a long range delays the pieces of higher sessions by at most one frame
for each of its pieces. A held whole-flight request waits behind at most one
piece, and the fast path is never delayed.

4.4 FIN and spec_busy
---------------------

CLOSE sets a close-pending bit. The FIN event issues only for a session with
close pending, no FIN sent and the registered ``spec_busy`` low, and the
write-back discards the event when the registered ``spec_busy`` has risen
since. The hold is decided in stage E from ``spec_busy`` of that cycle, which
is the registered copy of the write-back cycle, so the pipeline clears the
actions of a held FIN before its write-back register and the write-back
outputs leave from flops. The FIN write-back comes at least seven cycles
after the CLOSE write-back that ends admission for the session, and an order
admitted up to that edge has raised ``spec_busy`` by then. A FIN event therefore never takes
a sequence number below a committed order.

4.5 Statistics
--------------

The statistics pulses leave from a register, one cycle after their event.

5 Control segment builder
=========================

Request flags, duplicate counts with their rcv_nxt reference and delayed-ACK
counts are flops per session in tmb_tcp_ctrl_tx. A round-robin pick over the
sessions with requests starts a frame only when no other frame is being
built. The picked session is registered, together with a one-hot copy, and
addresses the control copies and the receive mirror port (section 2.2) from
that register. Its entries arrive in the next cycle, and the session is served
in the cycle after the pick register was loaded. The kind decision and the
field gather read the registered data, and the per-session flags and counts
of the served session are read
through AND-OR trees of the one-hot copy, so no select net reaches every
entry. tmb_tcp_ctrl_build takes the gathered fields of one frame at once, so
a configuration write never gives a frame half old and half new fields. The
frame passes five stages: field register, header fields and options,
one's-complement partial sums, the first fold, then the folded IP and TCP
checksums. Because no frame is started while another is in these stages, the
first four stages advance in every cycle. The last stage loads whenever the
stage before it holds a frame and keeps the frame until the output register
takes it. The output register reloads only when its last beat is
transferred, so every beat waits for ``ctrl_ready``, as on every other
channel of the block. The port's ready reaches the enables of the output
register, the beat counter and the beat data register and the valid flop of
the last stage, and no request flop. ``a_ready_held`` checks that the
scheduler holds ready from the first beat to the last, which the builder
does not rely on. The finished frame is streamed from the output register,
and the data of the next beat is selected from its fields one cycle ahead
into the beat data register, so ``ctrl_beat`` leaves from flops. A frame of
60 to 74 bytes takes 8 to 10 beats. The next frame is
picked in the cycle after the previous one left the last stage and reaches
that stage 7 cycles later, so it is ready when an 8-beat frame ends. The
frame length is 54 bytes plus the options, raised to 60 when the
options are shorter than 8 bytes (no options, or MSS alone on a SYN). The
option bytes past the option length are zero, so the pad is zero. An
assertion checks that every offered frame is 60 to 80 bytes long.

The sequence number of an ACK or RST adds the FIN of the connection. It
comes from a flag per session in tmb_tcp_ctrl_tx, set when the session is
served with a FIN and cleared by the ``mirror_wr`` of the open (state
SYN_SENT), and not from the FIN-sent bit of the pipeline. That bit is cleared
by the write-back that closes the session, which is the write-back that
requests the RST of a RESET or of a backoff or keepalive limit, and the RST is
built later. The flag keeps the FIN of the closed connection for that RST.
An ACK is never served while a FIN request of its session is pending, so for
ACKs the flag equals the FIN-sent bit. A RESET before the FIN was served gives
an RST at snd_max, which matches what the peer has received. The other
fields of a frame come from the mirror and receive mirror of the read cycle,
and the close leaves snd_max and the local port there.

The TSecr of a frame counts every segment of the session that entered the
pipeline no later than the pick (interface section 10.3.1). A segment writes
ts_recent in its write-back, three cycles after the gather of the ACK it
requests, so tmb_tcp_ctrl_tx repeats the stage A test of the ts_recent update
(an accepted segment in a synchronized state, ``ts_ok``, the option present
and TSval at or above ts_recent) and carries the TSval of a segment that
passes it, with its session, in a five-stage shift register beside stages B
to W. The gather compares the five sessions with the pick and takes the
matching TSval in place of the ts_recent of the control copy. The copy holds
every write-back up to the cycle before the gather, and a session has at
most one event in the pipeline, so at most one stage matches
(``a_echo_one``), and a segment that has left the last stage is in the copy.
A segment issued in the pick cycle reaches the first stage in the gather
cycle. ``a_echo_written`` checks that every carried TSval is the ts_recent
that its write-back writes. The register holds 195 flops, where a table of
the TSval per session would hold 2,112.

6 Open sequencer and LFSR
=========================

tmb_tcp_open accepts one OPEN at a time. It requests the first port sample in
its start cycle, compares the candidate 4-tuple with all 64 sessions in one
registered stage, repeats the draw on a match, then takes the ISN and offset
samples and offers an open event to the pipeline. The compare reads the state
and 4-tuple key flops (section 2.3), with no select, so a configuration write
on the same edge gives the same result as in the owner.
The open event waits while the session still has control segment requests
or frames in the control builder. tmb_tcp_ctrl_tx counts the frames of each
session from their gather to their last beat (two bits a session, at most
two frames), so the RST and any held frame of the previous connection have
left before the new local port is written. It also waits while the session
has a retransmission in progress: a request presented on ``retx_req`` or
transferred in the last two cycles, or a valid ``retx_pin`` of the session.
tmb_tcp_ring decodes the four sessions into a bitmap. The pin is released
when the frame's last beat leaves tmb_retx_buf or the frame is dropped, so a
retransmitted frame built for the closed connection has left before the new
local port is written too. tmb_tcp_lfsr holds the LFSR, a 7-bit counter that enforces the
64-cycle sample spacing, and the 1,562/1,563-cycle divider of the
4-microsecond counter.

7 Verification
==============

The unit testbench (dv/unit/tcp_state) drives the segment, commit, command
and timer ports with a small peer and a timer model written in the
testbench, and decodes every control frame with independently computed IP and
TCP checksums. It owns the session configuration and receive tables the way
tmb_host and tmb_tcp_rx do and sends their writes on ``scfg_wr`` and
``rxm_wr``, the rx_ctl OPEN on lane 1. Its mirror checks read a copy loaded
from ``mirror_wr``. In every cycle it compares ``sess_state`` with that copy
and, from the end of the reset sweep, ``mir_rd`` with the copy's entry of
the previous cycle, and ``mir_rd_session`` sweeps all sessions every 64
cycles. Like tmb_host, it sends its first configuration writes after the
sweep. It is run with

   scripts/run_unit_tests.sh build/unit tcp_state

Every decoded frame is checked to be at least 60 bytes long, with a zero pad
and an IP total length that excludes the pad. The testbench fails when it has
not seen a SYN for each of the four option sets (MSS alone, with window scale,
with timestamps, and with both). It covers the handshake with every option
combination, ISN, port and offset draws against an independent LFSR, a forced
port collision and its retry, commits and ACKs against a sender model, fast
retransmit (exactly one request on the third duplicate, at most three cycles
after the ACK's transfer, partial ACK, recovery exit), delayed, immediate and
duplicate ACKs with a hole fill while the scheduler is stalled, RTO backoff to
RST with each timeout request 10 cycles after its expiry's transfer, a timeout
whose held request finds flight 0 and is dropped with cwnd left at one SMSS,
recovery after a timeout (the pieces of three ACKs in slow start with their
sequence numbers, lengths and cycles, an ACK that finds the whole flight
requested, an ACK that passes the retransmit point, a second expiry that drops
a piece not yet formed while the channel is held, a send window that cuts the
range, a partial ACK of a later fast recovery that raises one request, a held
fast retransmit served ahead of the pieces of a lower session, and a third
duplicate ACK that drops the pending pieces with a held and with a direct
fast retransmit),
the active close waiting for ``spec_busy``, the passive close, RST received,
RESET, a sequence wrap at 2^32 with window scale 14, a persist probe and the
PERSIST cancel of its close, and a reset with a command held from the first
cycle after it and taken in the second. The LFSR output is compared bit for
bit in every cycle. Keepalive is not covered by this testbench. The ring
credit assertions of section 4.1 check the pin terms wherever a top-level test
sets a pin.

Two cases drive ``retx_req_ready`` and ``retx_pin``. In the first, a fast
retransmit request is held on the channel while an ACK of 1,000 bytes is
written back, and the mirrored ring credit must still count from the
request's seq (1,096 bytes with 3,000 in flight rather than 2,096). After the
channel frees, the fast and the partial-ACK requests leave and the credit
returns to the snd_una value. The check fails when stage E ignores the
presented request. In the second, a session with a fast retransmit request
held on the channel is reset and reopened. The mirror must stay CLOSED for
300 cycles while the request is presented and for 300 more while the testbench
pins its range two cycles after the transfer, and must show SYN_SENT within
400 cycles of the pin's release (8 cycles in the run). The checks fail when
the open event does not wait for the retransmission. A last case brings a
session to TIME_WAIT and has the testbench's timer model deliver a TIME_WAIT
expiry at once, standing for one left from an earlier arm. The session must
stay in TIME_WAIT, and close only when the armed expiry is delivered at its
deadline.

Two cases cover received FINs. The testbench sets ``fin_take`` where
tmb_tcp_rx would take the FIN (interface section 12.5.2) and writes R and
``fin_rcvd`` before the event, as tmb_tcp_rx does. In the first, a FIN alone
at R + 1 and at R + 300, a FIN after W and after W + 7 bytes in order (with W
set to 200 bytes), and the last 400 bytes with a FIN above a hole, followed by
the segment that fills the hole, must each leave the session ESTABLISHED. The
FIN sent again in order must then move it to CLOSE_WAIT, with ACKs of R + 1
only. In the second, a session in TIME_WAIT receives five segments that are
not the peer's FIN sent again (a FIN at R, a FIN five below R, 100 bytes
ending below R without FIN, FIN with RST, and FIN without ACK), none of which
may arm TIME_WAIT. The FIN alone and the last 100 bytes with the FIN, each
sent again, must then arm TIME_WAIT with a later deadline and be answered by
an ACK of R. An expiry at the earlier deadline is ignored and the session
closes at the restarted one. Against the RTL that acted on the FIN flag, the
first case failed 6 checks and the second 5.

Four further cases target paths that the cases above leave unchecked. Two
opens are timed so that the ISN sample falls in the cycle where the 4 us
counter steps (2t + 1 equal to 0 and to 1 modulo 3125, counted from reset), so
the counter phase is checked exactly. An ACK beyond ``snd_max`` must be answered
with one ACK of ``snd_max`` and leave the mirror unchanged. A session that is
closed by RESET while its FIN and an RST are still queued behind a stalled
control path is reopened, and no FIN may follow the new handshake. In a
fourth, a session is reset while two ACKs are held by a stalled scheduler and
a third is requested, and is reopened. The mirror must stay CLOSED until the
scheduler is released, the two ACKs and the RST must carry the old local port,
the old rcv_nxt and the old snd_max and leave before the mirror shows
SYN_SENT, and the SYN must carry the new port.

Seven cases send RESET after a commit of 100 bytes and its ACK, in
FIN_WAIT_1 after the FIN left, FIN_WAIT_2, CLOSING, TIME_WAIT and LAST_ACK,
in FIN_WAIT_1 with the FIN queued behind a held control path, and in
ESTABLISHED. The RST must carry snd_max + 1 in the first five, snd_max in the
last two, and the old local port, and no FIN may leave after the RESET. A
further case lets the RETX backoff run out after a FIN that the peer never
acknowledges. Three FINs must be sent again and the RST must carry
snd_max + 1. Against the RTL that read the FIN-sent bit, the five RSTs after
a FIN and the backoff RST carried snd_max.

Two cases check the control source on a timestamped session. In the first
(``test_tsecr_echo``), the ACK that a segment requests must carry the
segment's TSval as TSecr, for a segment alone and for two segments of the
session back to back. With the scheduler stalled, an ACK offered, one
complete in the builder and a third request must carry their own TSvals,
except the third, which is built after a later segment that requests nothing
and must carry that segment's TSval. A segment with an older TSval, one that
is not accepted and one without the option must leave TSecr unchanged, the
duplicate ACK of an accepted segment above rcv_nxt must carry its TSval, and
TSvals must be compared in serial order across 2^32. In the second
(``test_ctrl_ready_drop``), ``ctrl_ready`` is dropped for three cycles on the
third and the last beat of seven frames, four sent alone and three queued
behind a stalled scheduler, so that a complete frame waits in the builder
while the last beat before it is held. Every frame must arrive whole with
its own acknowledgment number and TSecr, and the testbench checks in every
cycle that a beat held without ready stays on the port unchanged. Because
``a_ready_held`` checks the scheduler, the testbench turns the assertions off
in the cycles in which it holds ready low, and the simulator turns them all
off, whatever the scope given. Both cases were run against copies of the
RTL with the earlier behaviour. With the gather taking ts_recent from the
control copy alone, 11 TSecr checks of the first case and 6 of the second
failed. With the output register reloading on the last beat without
``ctrl_ready``, the second case stopped on ``a_hold`` at the first dropped
last beat.

The retransmit pending bitmap must reset to zero, because a set bit would be
picked during the reset sweep and read the retransmit copy, which tmb_sess_ram
reports. The reset value of the FIN request flag cannot be observed at the ports of
the unit. The flag is set only by write-backs of synchronized states, and the
open event of a session is held while that session has any queued control
request, so the flag is always clear while the session is in SYN_SENT and the
clear in that state has no effect.
