==============================
tmb_retx_buf Microarchitecture
==============================

1 Design
========

tmb_retx_buf keeps every committed payload byte of every session until the
peer acknowledges it, and builds retransmitted frames from those bytes. The
store is eight banks of 1024 words of 32 bytes (256 KiB). Each session owns a
4 KiB ring addressed by sequence number modulo 4096. Ring word w of session s
is ``seq[11:5]``, it lies in bank ``seq[7:5]`` at bank address
``{s, seq[11:8]}``, so consecutive words fall in consecutive banks. A capture
stream or a retransmit stream at 8 bytes per cycle needs one access in a bank
every four cycles, and both proceed together.

The sub-modules and their connections are shown below.

::

   cap --> tmb_retx_capture --(word writes, merge reads, busy)--+
                    |                                           |
                    +--> cap_done                               v
                                                    8 x tmb_retx_bank
   req --> tmb_retx_builder --(range)--> tmb_retx_reader <-----+
             |        ^                    |  (first-pass sum,  |
             |        +--(sum, prefetch)---+   prefetch FIFO)   |
             +--> pin, retx_valid / retx_desc / retx_beat       |

The sub-modules are listed below.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - tmb_retx_buf
     - Instances, bank wiring, request hold during the reset sweep,
       statistics pulse
   * - tmb_retx_tables
     - Session table copies: four tmb_sess_ram register files and the
       rcv_nxt flops
   * - tmb_retx_pkg
     - Bank geometry, range struct, copy records, serial compare
   * - tmb_retx_bank
     - One tmb_ram_sp of 256 x 1024 (four fakeram7_256x256), capture port
       before read port
   * - tmb_retx_capture
     - Input register, word assembly, merge pipeline, cap_done
   * - tmb_retx_reader
     - First and second pass read scheduling, payload sum, prefetch FIFO
   * - tmb_retx_builder
     - Request, clip and pin, header fields and sums, beat builder

2 Capture
=========

2.1 Word assembly
-----------------

Each capture beat is registered at the input. Its 8 bytes are shifted to
their byte offset ``seq[4:0]`` in a two-word window, so the low part merges
into the open word and the high part opens the next word. A word is emitted
when a beat reaches its last byte, or at the last beat of the capture. A last
beat that spills into the next word emits that word in the following cycle.
Lanes outside ``keep`` are never merged, whatever they carry.

2.2 Writes
----------

An emitted word whose 32 bytes all belong to the capture is written in the
next cycle (C0). The macros have no write mask, so any other word is read in
C0, merged in C1 from the bank's read data and written in C2. Only the first
and last words of a capture are partial, and a byte outside the capture is
written back with the value just read from it. The merge of a last word ends
four cycles after its beat, so captures must be separated by at least three
idle cycles. Order frames give at least six (their header beats).

Capture accesses always take their bank. The bank busy flags that the reader
sees are registers loaded a cycle ahead from the C1 stage and from the words
about to enter C0, and equal the bank enables of C0 and C2 in every cycle, so
a retransmit read never meets a capture access in a bank and the reader's
schedule starts from flops.

``cap_done`` is registered one cycle after the write of the last word. The
bound from the last capture beat to ``cap_done`` is six cycles (last beat
spilling into a partial word). A capture that stops before its last beat,
because its frame was aborted, leaves its open word unwritten and has no
``cap_done``.

3 Retransmit
============

3.1 Session table copies
------------------------

The unit keeps its own copies of the per-session fields that it reads, in
tmb_retx_tables. They are loaded from the owners' write-backs on the owners'
edges. The configuration and connection records are held in register files
(tmb_sess_ram over fakeregfile_64x64), which are not reset. Each one writes
its reset record into every entry, one per cycle, in the first SESSIONS
cycles after reset, as every other session table of the block does, so each
copy equals its owner's table from the end of that sweep. The rcv_nxt copy is
held in flops and reset. The copies are listed below.

.. list-table::
   :header-rows: 1

   * - Copy
     - Write-back
     - Fields
     - Storage
     - Reset
   * - Configuration (64 x 125 bits)
     - ``scfg_wr`` from tmb_host
     - peer_mac, peer_ip, peer_port, tag_mode, vid, svid, urgency
     - tmb_sess_ram, two fakeregfile_64x64
     - The fields of SESS_CFG_RESET, by the sweep
   * - Clip (64 x 64 bits)
     - ``mirror_wr`` from tmb_tcp_state
     - snd_una, snd_max
     - tmb_sess_ram, one fakeregfile_64x64
     - 0, by the sweep
   * - Connection (64 x 81 bits)
     - ``mirror_wr`` from tmb_tcp_state
     - local_port, ts_ok, ts_recent, ts_offset
     - tmb_sess_ram, two fakeregfile_64x64
     - 0, by the sweep
   * - Pin snd_una (64 x 32 bits)
     - ``mirror_wr`` from tmb_tcp_state
     - snd_una
     - tmb_sess_ram, one fakeregfile_64x64
     - 0, by the sweep
   * - rcv_nxt (64 x 32 bits)
     - ``rxm_wr`` lanes 0 and 1 from tmb_tcp_rx, lane 1 applied last
     - rcv_nxt
     - Flops
     - 0

The connection table is read at two sessions in one cycle, the request's and
the pinned one, so it is held twice. The pin reader needs only snd_una, and
its copy holds only that field. The request's copy is split in two, because
snd_una and snd_max feed the clip compares in R1. Their register file has no
bypass of its own. tmb_retx_tables registers the record written in R0 and a
flag that the read met a write of its session, and the builder runs the clip
compares on the register file read and on that record alike, so the flag
only picks one set of results with an AND-OR. The flag is held inverted
(a miss flag, reset high), because synthesis otherwise merges it with the
bypass flop of the connection copy, which has the same inputs, and one flop
then drives the muxes of all 145 record bits ahead of the compares. The
rcv_nxt copy stays in flops because it is
2,048 bits and takes two write lanes in one cycle, which the one write port
of a register file can't. No flop table over 4,096 bits remains in the unit.

The read ports are listed below.

.. list-table::
   :header-rows: 1

   * - Read
     - Address
     - Read
     - Used in
   * - Configuration, clip and connection of the request
     - ``req.session`` in the request cycle (R0)
     - Registered, with the write of R0
     - R1: clip and header samples
   * - rcv_nxt of the request
     - Index registered from ``req.session`` in R0
     - Combinational in R1, from flops that hold the writes up to R0
     - R1: header sample
   * - snd_una of the pinned session
     - ``pin.session`` in every cycle with the pin set
     - Registered, with the write of the cycle
     - Drop before the offer

Every read returns in R1 the entry after the writes of R0, and a write in R1
is not seen, as with the flop copies before. The register file returns
undefined data when a read meets a write of its address, so tmb_sess_ram
suppresses that read and returns the written record from a register at its
output. The rcv_nxt select runs in R1 from a registered index, so
``req.session`` drives only the address pins of five macros, the three write
compares of tmb_sess_ram and three index registers, and no select line of a
table.

A write-back that lands in R1 is missed by the clip. An acknowledgment then
leaves bytes below snd_una at the head of the range, which are sent again,
and a range acknowledged in full is dropped before the offer through the pin
copy, which follows every write one cycle later. A snd_max that rises in R1,
for example from a new order's commit on the same session, can only leave the
range clipped to the older snd_max, which a request never exceeds.

No request is taken during the sweep. ``req_ready`` is held low until every
copy is ready (cycle SESSIONS + 1 after reset). The ready flag has a counter
of its own that leaves the sweep in the same cycle as the register files,
because their sweep flags drive every bit of their write muxes. The pin can't be set before
then either. The owners issue no write-back during the sweep, since their own
tables sweep in the same cycles, and tmb_sess_ram asserts that none arrives.
A reset in mid-sweep restarts every sweep at entry 0.

3.2 Request, clip and pin
-------------------------

``req_ready`` is the AND of two flops, the builder's ready flag and the
ready flag of the session copies (section 3.1). The builder's flag is reset
low and is loaded in every cycle with whether the builder will be idle in
the next one, so it is high exactly while the builder is idle, except in the
first cycle after reset. No reset reaches the port through logic. The
request cycle (R0) registers the session and the start, and addresses the
read ports. These registers and the early range (section 3.3) load from the
request port in every idle cycle and hold from the transfer, so
``req_valid`` enables none of them. The end ``seq + len`` is registered as
the sum of the low 12 bits and its carry, because the request port leaves
too little of the cycle for a 32-bit add. R1 increments the upper bits of the registered start while the
copies are read, and selects them with the carry. In R1 the connection copy of the
session comes from its read port register and the range is
clipped to ``[snd_una, snd_max)`` of that cycle. The four serial compares run
in parallel, and the range is kept only when every start precedes every end.
A kept range loads the pin at the end of R1, so the pin start is the snd_una
that admission last used without the pin. A range wholly below snd_una loads
no pin, and the builder returns to idle.

In R1 the builder also samples the values that go into the header: the
session configuration, ``local_port``, ``ts_ok``, ``ts_recent``,
``ts_offset``, the peer's rcv_nxt, ``ts_now`` and the global MAC, IP and
window. Every per-session value comes from the reads of section 3.1.

In R2 the clipped length is formed, limited to the maximum frame (1460 bytes
of payload, or 1448 with timestamps), together with the word count, the
first and last byte masks and the frame lengths. The limit and the plain
length are computed in parallel and selected, to keep the subtract and the
compare out of series. The word count and last byte mask of this range, of
the early range and of the trimmed range (section 3.3) are formed by one
function of the builder (``range_span``) from the byte offset in the first
word and the length.

3.3 First pass
--------------

The first pass normally starts before the clip. When the request's length is
1 to 1460 bytes, R0 registers its word range (first word, word count, first
and last byte masks, odd start) and starts the reader in R1, so the reads
begin in R2. In R1 the clip decides whether that range is the one sent. When
the clip moves either end, the early pass is cleared in R2 and the range
formed in R2 from the pin starts the reader in R3, with reads from R4. A
request that keeps no range clears the early pass in R2 and loads no pin. A
request of 0 or more than 1460 bytes always takes the late start.

When the session uses timestamps and the request is 1449 to 1460 bytes long,
the early pass is trimmed instead. R1 loads the word count and last byte mask
of 1448 bytes from the same start, and in R2 the reader takes them and
recounts the words left in every bank and in the second pass. Such a range
has at least 46 words, so no read in R2 reaches a word beyond the trimmed
end.

Every bank walks its own words of the range, one read per cycle, with a
private row counter and count. A range of 1460 bytes has at most six words
in one bank, so the first pass issues in six cycles. A bank that is busy
with a capture access in a cycle simply issues later. The words are summed
in four register stages: read data, byte mask and four quarter sums per
bank, bank sums, and the accumulator, which adds the eight bank sums in one
stage. A range that starts on an odd sequence number pairs bytes the other
way round, which is the byte-swapped sum. The bytes of each pair are swapped
as the read data is registered, and the byte masks are held swapped from the
start, so the swap select stays out of the adders. The accumulator plus the header sum
is folded once more into a 17-bit value, from which the checksum is the
end-around add and the complement.

A clear or a start empties the sum pipeline, so reads of a cleared pass that
are still in flight never reach the next range's sum.

3.4 Second pass and prefetch
----------------------------

The second pass reads the range word by word, in order, into a 4-word
prefetch FIFO with two read ports (head and next). When the first pass reads
the words that the second pass wants next in a cycle, up to four consecutive
words, the FIFO takes them from those reads. On a start every bank reads its
first word, so the first four words of the range enter the FIFO from the
first cycle of the first pass. Otherwise the second pass reads its next word
itself and takes priority over the first pass in that bank. The FIFO holds
at most four words, counting the reads in flight.

3.5 Offer
---------

``retx_valid`` rises in the cycle after the last first-pass read, or later
when the header sums are not ready (they are from R6) or the FIFO holds
fewer than two words (or the whole range). From the last first-pass read the
sum settles in six cycles, and beat 6, which carries the TCP checksum, is
formed at the earliest five cycles after ``retx_valid`` rises, so the frame
may start before the sum is complete. Two words at the offer and
six header beats before the first payload beat cover the prefetch: a capture
takes a bank for at most two cycles out of four, so the second pass fetches
at least two words while the frame consumes one.

Before the offer the builder compares the pinned session's snd_una, from the
pin copy's read of the cycle, with the end of the range. A range that has been acknowledged in full
is dropped there, with no frame, and its pin is released.

Without capture traffic, the cycles from the request transfer to
``retx_valid`` are bounded as follows. Let W be the number of ring words that
the range sent touches and N = ceil(W / 8) the largest number of them in one
bank. Before the offer the second pass takes its words from first-pass reads,
so the first pass issues in N cycles.

.. list-table::
   :header-rows: 1

   * - Start of the first pass
     - Request to retx_valid
   * - Early (R2), range sent as requested
     - at most max(7, 2 + N) cycles
   * - Late (R4), range changed by the clip, or request over 1460 bytes
     - at most max(7, 4 + N) cycles

A range of 1460 bytes (1448 with timestamps) touches at most 47 words, so
N = 6 and a full-size retransmission is offered within 8 cycles. Each
capture access that delays a first-pass or second-pass read can add a cycle.

The unit testbench measured the figures below against this budget, over
every length from 1 to 1460 bytes at random ring positions for a session with
and one without timestamps, and over 100 ranges that the clip shortens.

.. list-table::
   :header-rows: 1

   * - Range
     - Request to retx_valid
   * - 1 to 8 bytes
     - 7 cycles
   * - Full size, 1453 to 1460 bytes without timestamps
     - at most 8 cycles
   * - Full size with timestamps, 1441 to 1460 bytes requested
     - at most 8 cycles
   * - Clipped
     - at most 10 cycles

With an idle scheduler, beat 0 transfers in the offer cycle and /S/ is on
XGMII TX two cycles later (doc/interface.rst section 3.3).

3.6 Frame stream
----------------

The header bytes 0 to 65 are placed by ``hdr_place_ts`` of tmb_hdr_pkg,
which places bytes 0 to 53 with ``hdr_place``, as for control frames, and
the timestamp option at bytes 54 to 65 with ``hdr_ts_opt``. The IP header
sum starts from ``IP_FIXED_SUM`` of the same package. Both are wiring and constants only, so
they add no logic to the header stages.

Beat 0 carries header bytes only. It is formed apart from the counters and
is loaded into the beat register in every cycle before the offer, and the
descriptor register likewise, so the offer decision, which comes late from
the reader, enables neither register. The beat register then holds beat 0
until ``retx_ready``. From then on the next beat is formed every cycle from
the header bytes of the sampled values and from the FIFO window, rotated by
a signed window pointer ``start[4:0] - (H mod 8)``. Three byte counters
(header left, payload left, frame left) give the header, payload and keep
lanes of each beat from beat 1 on. When the window pointer passes the end of
the head word, the head word is popped, which only a transfer can do. The
pin is released and ``ST_RETX_FRAMES`` pulses in the cycle after the last
beat transfers.

4 Assertions
============

The assertions of the unit are listed below.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Checks
   * - a_cap_contiguous
     - Consecutive capture beats of one capture carry the same session and
       context and sequence numbers 8 apart, and no first beat
   * - a_cap_keep_contiguous
     - ``keep`` is non-zero and contiguous
   * - a_cap_gap_after_last
     - Three idle cycles follow the last beat of a capture
   * - a_bytes_in_range
     - Every byte that a capture write takes from the capture lies in the
       capture's sequence range
   * - a_partial_merged
     - A partial word is never written without its merge read
   * - a_no_bank_conflict, a_capture_priority
     - One access per bank and cycle, capture before retransmit
   * - a_no_underrun_head, a_no_underrun_next
     - Every payload lane of a beat finds its word in the prefetch FIFO
   * - a_checksum_ready
     - Beat 6 is formed only after the payload sum has settled
   * - a_pin_held, a_pin_covers_frame
     - The pin is stable from R1 to the frame end and covers the frame
   * - a_hold_until_ready, a_ready_through_frame
     - Transmit source rules of doc/architecture.rst section 2.2
   * - a_range_not_below_una
     - The clipped range lies in ``[snd_una, snd_max)``
   * - a_early_range_kept
     - An early first pass that is not restarted reads exactly the range
       sent
   * - a_trim_active
     - A trim only shortens an active range beyond the words already taken
   * - a_no_request_in_sweep, a_no_read_before_ready
     - No request is taken and no copy is read before the sweep ends
   * - a_ready_together
     - The four register files and the ready flag leave their sweeps in the
       same cycle
   * - a_busy_is_enable
     - The registered busy flags equal the capture's bank enables
   * - a_rcv_nxt_read
     - The rcv_nxt select of R1 equals a registered read of R0 with a
       bypass of the writes of R0
   * - a_no_write_in_sweep, a_no_read_in_sweep, a_read_current
       (tmb_sess_ram)
     - No write or read during the sweep, and every read returns the entry
       of a flop model after the writes of its cycle

5 Verification
==============

The unit testbench (dv/unit/retx_buf) runs under Verilator with assertions on.
It stands for the owners of the session tables: whenever one of its tables
differs from what it last sent, it sends that session on the write-back (the
session of a waiting request first), and after a reset it sends every entry
again, from the first cycle after the owners' own sweep of SESSIONS cycles. In about one cycle in four a single rcv_nxt change goes out on both
lanes with a wrong record on lane 0, and lane 1 must win. It fills four
session rings with captures of random lengths and lane offsets, then sends 400
captures of random position, length (1 to 200 bytes) and lane offset with junk
in the lanes outside ``keep``, and compares every ring byte-for-byte through a
backdoor read of the macros. It checks 200 retransmits of random ranges (1 to
2047 bytes requested) across bank boundaries against frames built
independently in the testbench, with both checksums recomputed there. It
measures request to ``retx_valid`` for every length from 1 to 1460 bytes, with
and without timestamps, and for 100 clipped ranges, against the budget of
section 3.5. It covers clipping to snd_una and snd_max, the drop of a range
wholly below snd_una at the pin and after it, 150 retransmits while a capture
stream fills the same session's ring (about 800 cycles in which a read waited
behind a capture), and a reset in mid-traffic with a request held from the
first cycle after release. That request must be taken in the first cycle
after the sweep, in which the write-backs of its session arrive too, so its
frame is built from the bypass of every copy. One case drops a range in its first cycle and has the
next request taken in the cycle of the drop. The next range then starts while
the dropped range's first-pass reads are still in the sum pipeline, and its
checksum must not include them. The run ends with ``PASS``.

The whole unit is timed with ``make synth-unit UNIT=tmb_retx_buf``. Its
figures and the paths fixed on the way are given in ``doc/timing.rst``
sections 7.2 and 7.3.
