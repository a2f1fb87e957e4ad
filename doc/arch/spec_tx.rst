=============================
tmb_spec_tx Microarchitecture
=============================

1 Design
========

tmb_spec_tx admits speculative orders, builds their frames one beat per cycle,
merges late fields, forms the TCP checksum or compensation patch, and
sequences commit, abort, capture and the per-session sequence number. The
sub-modules and their connections are shown below.

::

   ord_req --> tmb_spec_adm (admission, change of template)
                    |
   ord_dec --> tmb_spec_ctx (4 contexts, tmb_spec_dec, tmb_spec_pick) --> ord_sts
                    |    ^           |              |
                    |    |           +--> tmb_spec_end (end events, commit queue) --> commit
                    v    |           +--> spec_abort, spec_commit
   tpl_req --> tmb_spec_tpl (template RAM, descriptor copies, publish)
                    |
   ord_fld --> tmb_spec_fld (field registers, checksum deltas)
                    |
                    v
              tmb_spec_build (header, merge, patch) --> spec_valid / spec_desc / spec_beat
                    |                               --> cap
              tmb_spec_sess (credits, reservations, next sequence, busy)

The sub-modules are listed below.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - tmb_spec_pkg
     - Descriptor and load types (the one's-complement functions are in tmb_pkg)
   * - tmb_spec_tpl
     - Template RAM (tmb_ram_sp 1024 x 256), two copies of the descriptor
       and field-sum RAM (tmb_ram_sp 256 x 256 each), valid bits, host
       access and publish
   * - tmb_spec_sess
     - Per-session reservations, credit table, outstanding commits, next
       sequence number
   * - tmb_spec_hdr
     - Session copies (two tmb_sess_ram register files, rcv_nxt and the
       credit fields in flops) and the copy of the session fields of each
       context (header, tag mode, ESTABLISHED)
   * - tmb_spec_adm
     - Admission pipeline, refusal checks, entry of a change of template
   * - tmb_spec_ctx
     - Order contexts, change of template, decision deadline, outcomes,
       status and statistics
   * - tmb_spec_dec
     - Decision port tag match, direct abort path and spec_commit
   * - tmb_spec_pick
     - Start order, offer to the builder, decision deadline of the offer,
       stale, closed and window conditions
   * - tmb_spec_end
     - End event queue, reservation release, commit queue entry and the
       queue waiting for cap_done
   * - tmb_spec_fld
     - Late-field registers per context, deadlines, checksum deltas
   * - tmb_spec_build
     - Frame registers, header and payload beats, field merge, checksum and
       compensation patch, template reads, retransmit capture

The unit keeps its own copies of the per-session fields it reads, loaded
from the write-back broadcasts of tmb_host (scfg_wr), tmb_tcp_state
(mirror_wr) and tmb_tcp_rx (rxm_wr, two lanes, lane 1 applied last). Each copy
takes a write on the edge at which the owner's own entry changes, so it
equals the owner's entry in every cycle after the reset sweep. The copies are
held in tmb_spec_hdr and listed below.

.. list-table::
   :header-rows: 1

   * - Copy
     - Fields
     - Bits per session
     - Storage
     - Reset value
   * - sess_cfg
     - peer_mac, peer_ip, peer_port, tag_mode, vid, svid, spec_en
     - 123
     - tmb_sess_ram, one read port (2 x fakeregfile_64x64)
     - SESS_CFG_RESET (spec_en set)
   * - mirror record
     - state == ESTABLISHED, epoch, local_port, ts_ok, ts_recent, ts_offset
     - 98
     - tmb_sess_ram, one read port (2 x fakeregfile_64x64)
     - 0
   * - mirror credit
     - snd_max, win_credit saturated to 12 bits, ring_credit
     - 57
     - flops (3,648 bits), write registered
     - 0
   * - rx_mirror
     - rcv_nxt
     - 32
     - flops (2,048 bits), writes registered
     - 0

The ESTABLISHED compare and the window saturation are formed from the
broadcast record before the copy, which keeps them off the admission and
credit paths. The mirror is split by its readers. The credit table of
tmb_spec_sess reads win_clip and ring_credit of every session in every cycle,
and the sequence bind reads snd_max of the builder's session in every cycle,
so those fields stay in flops. A write to them is registered at the port
(session, one-hot select and record) and enters its entry on the next edge.
Every reader sees the entry with the registered write laid over it, which is
the entry after the write, so the copy takes the write on the same edge as
before and no enable or data bit of the 64 entries is driven from the port.
rcv_nxt has two write lanes, which a
register file with one write port cannot take in one cycle, and stays in
flops, whose writes are registered in the same way, one select per lane.
No per-session flop table of the unit is larger than 4,096 bits. The
template RAM and the two descriptor copies, indexed by session and template,
were macros already.

The register files are read only for a request, in admission cycle 0, at the
session on ord_req. The read is registered, so the data in cycle 1 equals the
entry after the writes of cycle 0, a write of cycle 0 to the same session
being returned from the bypass register of tmb_sess_ram. rcv_nxt is selected
in cycle 1 by a registered one-hot copy of the session, and the registered
writes of cycle 0 are laid over the flops, which hold every earlier write, so
the select gives the value a registered read would give. The request port therefore drives the two register file
addresses and a 6-to-64 decode, and no select of a table. The reads are
listed below.

.. list-table::
   :header-rows: 1

   * - Copy
     - Read address
     - Used in cycle 1 for
   * - sess_cfg
     - Session of the request
     - spec_en, and the header fields of the new context and of an order
       loaded at admission
   * - mirror record
     - Session of the request
     - ESTABLISHED check, ts_ok, epoch, header fields
   * - rx_mirror
     - Session of the request
     - rcv_nxt of the new context

A change of template reads no copy. Its ESTABLISHED check takes the flag from
the header copy of its context, which equals the entry in every cycle in
which the context is live. The decision port therefore never reaches a read
address. The global configuration is
registered once at the unit's input, one cycle behind tmb_host.

Register file contents are not reset. After reset each tmb_sess_ram writes its
reset record into every entry, one per cycle, and is ready from cycle
SESSIONS + 1 (65 at full size). ord_req_tready is low until then, so a
request held from the first cycle after reset is taken in cycle SESSIONS + 1,
and no owner broadcasts a write-back before then. Nothing is read or written
during the sweep, which the assertions of tmb_sess_ram check. The field and
decision channels meet no session table and take transfers from the first
cycle after reset.

tmb_spec_hdr keeps, for each context, the session fields that the frame
header, the CLOSED check and the decision deadline read (235 bits: peer_mac,
peer_ip, peer_port, tag_mode, vid, svid, the ESTABLISHED flag, local_port,
ts_recent, ts_offset and rcv_nxt). In the cycle after a read, a free context
takes the record read and the session it was read for, so the context that
cycle 1 allocates holds its session's record from the next cycle on. Every
copy then takes each write-back to its session on the edge at which the
session copy takes it, lane 1 of rxm_wr last. A write of mirror_wr is
registered with a hit flag per context and laid over the copy until it is
written into it one cycle later, so the port meets only the session compares
and every reader sees the write from the same edge. A fill takes no overlay,
because the registered read already holds the write of its cycle. A copy
therefore equals the
entry of its session in every cycle in which the context is live, and the
pick and the builder read a 4:1 select by the picked context instead of a
64:1 select by its session. An order loaded in its own cycle 1 takes the
record of the registered reads directly. a_hdr_copy in tmb_spec_tx checks
every live copy field by field against a flop model of the broadcasts that
exists in simulation only.

2 Admission
===========

2.1 Pipeline
------------

The request channel has no register in front of the unit. Admission takes
two cycles to its answer and a third for the reservation, and each cycle ends
in registers of its own. The pipeline of one request transferred in cycle 0
is listed below.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Cycle
     - Action
   * - 0
     - Descriptor and field-sum read, register file reads of the session's
       sess_cfg and mirror record (with the write of this cycle), session
       decode into the query register, request into the a1 register, all
       addressed from the port. pause_prio is taken into pause_q
   * - 1
     - Credit entry and rcv_nxt selected by the registered decode, limits
       formed from registers, descriptor length compared against them,
       refusal code, allocation, answer and reservation registered, and on
       an idle port the load of the builder
   * - 2
     - adm_valid on ord_sts, beat 0 and spec_desc offered (S = 2). The
       reservation enters reserved_q
   * - 3
     - reserved_q holds the order's bytes. The credit table shows them from
       cycle 4 and its delayed copy from cycle 5
   * - 4
     - /S/ on XGMII TX (scheduler in cycle 2, tagger in cycle 3)

pause_q is a plain register of pause_prio at the unit's input, loaded in every
cycle and reset to zero. Every reader of the pause inside the unit reads
pause_q, so the port ends in eight flops. The PAUSED check of cycle 1 selects
the bit of the class's PCP from pause_q by the registered urgency table, and
therefore refuses a request when its priority is paused in the cycle in which
the request is transferred. A PFC or 802.3x pause is counted in quanta of 8
cycles, so the lag of one cycle is below the resolution of any pause.

The registered reads give in cycle 1 exactly the entry that a select of the
copy would give in cycle 1, because the read takes a write of cycle 0. They
carry the ESTABLISHED flag, ts_ok, epoch, spec_en and the header fields of the
request's session, so no 64:1 select of a copy stands in front of the checks.
The register file output arrives 218 ps after the clock, and so does the
output of the descriptor RAM.

2.2 Checks
----------

The checks of cycle 1 compare values that are complete at the start of the
cycle, except the descriptor length and valid bit of the template, which come
from the descriptor RAM, and the ESTABLISHED flag, which comes from the
register file. The window and ring limits are formed from registers in
parallel with the RAM read: the delayed credit entry selected by the
registered one-hot session, plus the old length for a change of template,
less the admissions of the session that the table does not show yet. The RAM
output then meets a 13-bit compare, the priority of the refusal codes and the
accept.

The checks and their order are listed below. The first check that fails
gives the code.

.. list-table::
   :header-rows: 1

   * - Order
     - Code
     - Source in cycle 1
   * - 0
     - CHANGE
     - a change of template took cycle 0 from the request
   * - 1
     - NOT_EST
     - mirror state of the session
   * - 2
     - TEMPLATE
     - template valid bit
   * - 3
     - TAG_BUSY
     - tag compare against every context that is not free
   * - 4
     - NO_CONTEXT
     - no free context, or no room in the commit queue
   * - 5
     - WINDOW
     - payload above the window limit
   * - 6
     - RING
     - payload above the ring limit
   * - 7
     - PAUSED
     - pause_q bit of the class's PCP (pause_prio of cycle 0)

The accept drives only the state of the allocated context and of the
builder, the answer
register of ord_sts, the valid bit of the reservation stage, the start-order
register (section 3.2), the offer of an idle port and the statistics. What
else the new order needs is written whatever the outcome, from registers and
RAM outputs:

* The data registers of the free context that cycle 1 allocates (tag,
  session, template, urgency, ts, spec_en, epoch, descriptor) take the
  request in every cycle 1 that holds a request and finds a context free. A
  refused request leaves the context free, and nothing reads the data of a
  free context.
* tmb_spec_fld loads the field map of that context under the same condition,
  and the field map of a change of template whenever its context is queued
  and not aborted, whatever the checks give. A change that fails aborts its
  order in the same cycle, so the new map is never used. The load enable of
  the field registers is therefore formed from registers only, and the
  checks no longer reach ``fld_value``.
* The descriptor register of a change of template is written under the
  same condition. The template and the payload length of the context wait
  for the checks, because the in-use count of the templates and the release
  of the reservation read them after a change that fails.

A context and its tag are live until the cycle in which the end event is on
ord_sts. The context is free in the next cycle, so a request transferred in
the cycle of the end event already finds it free and may reuse the tag. A
request transferred one cycle earlier is refused.

The commit queue has eight entries (twice the number of contexts). A request
is also refused with NO_CONTEXT when the live contexts and the queued commits
together would leave no entry for the new order. This happens only when
tmb_tcp_state holds commit_ready low for more than four commits in a row.

2.3 Reservations and the credit table
-------------------------------------

An admission (or a change of template that passes its checks) is registered
in cycle 1 into the reservation stage: valid, the signed change in length,
the session and a copy of the one-hot query register. In cycle 2 the stage
updates reserved_q. reserved_q of each session takes the release, the stage
and the registered write-back of its session, all from registers.

The credit table holds, per session, the mirrored window and ring credit less
reserved_q, saturated to 1,023. It is recomputed from registered values in
every cycle, and the admission query reads a copy of it one cycle old (1,280
flops), selected by the registered one-hot session of a1, so the answer is
the entry of cycle 0. The table itself keeps partial entries (12 bits, signed,
clamped to -2,048 and 1,023) that leave out the write-back of the cycle in
which they are formed, and the copy adds that write-back from its register
before it saturates. An admission decided in cycle t is in the reservation
stage in t+1, in reserved_q from t+2, in the table from t+3 and in its copy
from t+4. A query in cycle 1 therefore takes off the admissions of its
session decided in cycles 0, -1 and -2, which the reservation stage and two
registers behind it hold with their session and length. Back-to-back requests of one
session never over-admit, and every query counts every earlier admission
exactly once. The saturation is 1,023 rather than 511, because three recent
admissions of 128 bytes and the new one need 512 bytes of headroom.

A frame that ends without a commit releases its bytes into reserved_q in the
cycle e in which its end event is queued, without a stage, and the event
reaches ord_sts in e+2 at the earliest. The table copy has the bytes back in
e+3, which is cycle 1 of a request transferred in e+2. A request transferred
in the cycle of the end event therefore counts them as free, and a request
transferred one cycle earlier does not.

A commit leaves the reservations and enters the mirrored credits in the same
table update. The copy of the mirror shows the new snd_max, with the commit's
bytes in flight, in the cycle c in which commit_wb is presented. commit_wb is
registered at the port (valid, one-hot session and length), and reserved_q
drops at the end of c+1 from that register. The committed bytes are therefore
counted twice in c and c+1, and added back in both: the copy of the entry
formed in c adds the registered write-back in c+1, and the entry formed in
c+1 adds it itself. Every answer counts the committed bytes exactly once, as
when reserved_q dropped at the end of c, and no sum of the table meets the
port.

The ring entry is the mirrored ring credit less the same reservations.
tmb_tcp_state forms that credit from the retransmit pin and from every
retransmit request that can still set a pin before the session's next
write-back (interface section 10.4.2). A mirror entry therefore never counts
bytes that a pin holds or is about to hold, and the table has no pin term of
its own. A pin that is set or moved changes no entry. CFG.ring_bytes must be
2^(RING_W-1) bytes, which an elaboration check enforces.

win_neg is kept per context, for the session that the context holds in the
next cycle (the allocated session of a1 for the context that cycle 1 fills).
It is set when that session's window credit less reserved_q is negative, one
cycle after the values it is formed from, so it counts the bytes of an order
from cycle 4 of its request. The difference of the session is selected from
the 64 differences by a one-hot copy of the context's session, which the
context takes from the decode register of the request, and only then meets
the length of commit_wb on the port, in one adder per context. An admission never reserves beyond the credit, so
its own bytes never set win_neg, and a write-back that lowers the window is
seen in win_neg one cycle after the table copy of the mirror takes it.

2.4 Path budgets
----------------

The paths of admission and their share of the 2,560 ps period are listed
below. Port paths have the 40% of the receiving unit (1,024 ps) unless a
figure of their own is given. Register-to-register paths have the period
less 50 ps of setup uncertainty.

.. list-table::
   :header-rows: 1
   :widths: 44 16 40

   * - Path
     - Budget
     - Logic
   * - ord_req to the RAM and register file addresses, the a1 register and
       the decode registers of the query
     - 40%, 1,024 ps
     - 2:1 address mux (select from registers and tvalid), a1 select with
       tvalid last, 6-to-64 decode into flops that load in every cycle
   * - pause_prio to pause_q
     - 40%, 1,024 ps
     - none
   * - ord_dec to the descriptor RAM address (change in its own cycle)
     - 40%, 1,024 ps
     - tag compare against four contexts, AND-OR of their sessions, address
       mux
   * - commit_wb to its register, the outstanding counts and the window
       sign of the contexts
     - 40%, 1,024 ps
     - session decode for the counts, session compare and one 15-bit adder
       per context after the select of its difference
   * - mirror_wr to the registered write of the credit entries
     - 40%, 1,024 ps
     - 6-to-64 decode
   * - glb_cfg to its register
     - 80%, 2,048 ps
     - none
   * - glb_cfg to the builder's frame registers
     - 80%, 2,048 ps
     - 8:1 select of the urgency table, load enable
   * - RAM and register file outputs through the checks into the context
       state, answer, reservation stage and start-order registers
     - 2,510 ps
     - 218 ps output, 13-bit compare, code priority, accept and its fanout
       of about 40 flops
   * - Query registers through the credit select and the limit adder
     - 2,510 ps
     - 64:1 AND-OR of 10 bits by each decode and a 2:1 select of the
       results, five-term adder, in parallel with the RAM
   * - Reservation stage, release and registered write-back into reserved_q
     - 2,510 ps
     - three terms per session
   * - Credit entries, reserved_q and the registered write-back into the
       partial entries, the copy and the window sign
     - 2,510 ps
     - overlay of the registered write, 14-bit difference, write-back add,
       clamp or saturation, 64:1 select for the window sign
   * - RAM and register file outputs into the field map and the data
       registers of the allocated context
     - 2,510 ps
     - enables from registers only

3 Contexts and start order
==========================

3.1 Contexts
------------

Each of the four contexts is free, queued, offered, started or done. A queued
context is ready when it is the oldest queued context of its session, its
change of template is not pending, it is not aborted or about to be, and, for
a session with speculation off (latched at admission), its commit has
arrived. A ready context is eligible when its class is not paused in pause_q.
An age matrix orders the contexts.

A queued or offered context is aborted without wire activity in the
following cases: its age reaches glb_cfg.stale_cycles (STALE, 0 disables),
its session leaves ESTABLISHED (CLOSED), or its session's window credit less
reservations (win_neg) is negative at its turn and in the cycle before, or in
two consecutive cycles while it is offered (WINDOW). A queued context whose
turn comes in a single negative cycle is not offered in that cycle. Its turn
is a cycle in which the builder can load and the pick of that cycle names it.
The age counts from the allocation while the context is queued or offered,
and a change of template does not clear it. The stale compare is registered
one cycle ahead, from the age the context holds in the next cycle and the
glb_cfg port, which the local copy shows in the next cycle. Each condition is
then a flop of its own (the stale compare, the ESTABLISHED flag of the header
copy, win_neg and its filter) and sets the abort flag at the next edge, so
the pause withdrawal that these conditions take precedence over reaches
spec_abort and spec_valid from flops in a few gates. For an offered context
the same edge sets its bit in the internal abort register of tmb_spec_dec, so
spec_abort names the context one cycle after the condition. A grant in the
cycle of the condition or later therefore meets spec_abort in S or S+1, and
the MAC cancels it before /S/. The filter on win_neg forms the two negative
cycles that interface section 3.6 asks for.

3.2 Start order and load
------------------------

The pick of cycle t (pick_now) is the oldest eligible context. It is formed
from registers only: the context states and flags, the age matrix, the
ESTABLISHED flag of the header copies, win_neg and pause_q, which holds
pause_prio of cycle t-1. The pick is registered into sel_q in every cycle.
When no context is picked and a request is accepted in cycle t, sel_q takes
the allocated context instead, so an order that is admitted behind a frame is
selected in its first queued cycle. An empty sel_q selects the order in
admission cycle 1.

In cycle t+1 the load bundle is one flat AND-OR of its five sources (four
contexts and the order in admission cycle 1) by sel_q, and the builder takes
it into its frame registers in every cycle in which it is free. The offer
(load_valid) is made when the builder can load and one of the following
holds:

* pick_now names the context that sel_q names, no decision for that context
  is on the decision port in this cycle, and its window is not negative.
* sel_q and pick_now are both empty, and the order in admission cycle 1 is
  accepted, has speculation on and has no queued context of its session
  ahead of it.

The same offer without the accept of the order in admission cycle 1
(load_try) loads the registers that nothing reads while the builder is idle
or the context is free: the builder's context, tag, beat count and phase
registers, and the deadline and capture flags of the context. Only the state
of the builder and of the context wait for the accept, so the checks of
cycle 1 reach a few flops. For the same reason the flags of the context that
cycle 1 fills (commit, abort, bound, age, pending change, age order) are
cleared at the fill, and only its state waits for the accept.

sel_q is held in four copies, one for each quarter of the load bundle (about
115 bits), so no copy drives more than about 30 loads per source. Synthesis
merges flops that share their input, so two of the copies hold the inverted
pick and their AND-OR takes the complement. The offer enable compares
pick_now with one copy and reaches only the state, beat count, phase and
context registers of the builder and the state of the contexts.

The builder takes LOCAL_MAC, LOCAL_IP, RCV_WINDOW, DSCP_EN and the urgency
table entry of the load's class in the load cycle O, into the frame
registers, beat 0 and ``spec_desc.prio`` and ``spec_desc.dscp_en``. It reads
them from the unit's ``glb_cfg`` port (``glb_now`` of tmb_spec_build) and not
from the local copy, which shows a write one cycle late, so a write whose
last access cycle is O-1 is taken and one in O is not (interface section
6.5). The builder reads no other global field. The table select is the
load's class after the load AND-OR and meets only the 8:1 select of the
table into ten flops.

An offered context whose priority (``spec_desc.prio.pcp`` of the builder) is
paused in pause_q is withdrawn (pause_wd): tmb_spec_dec names it on
spec_abort in that cycle, the builder drops the offer, and the context
returns to queued.
The scheduler reads pause_prio of the cycle before its grant, which is
pause_q of the grant cycle, so it never picks an offer that is being
withdrawn. On an idle port it picks the order source ahead when no frame is
offered, without the class of the frame that is offered next. An offer
withdrawn in its first cycle is therefore not shown: the builder holds
spec_valid low in that cycle (offer_hold), and a ready raised by the early
pick grants nothing (a_pause_no_grant). Without the withdrawal an order admitted in the
cycle after its pause rose, or picked in the cycle in which its pause rose,
would hold the builder until the pause ended, and every later order of an
unpaused class with it. pause_wd is formed from registers only. The queued
orders are picked by the PCP of their class in the table as it stands, and
only the offer is tested against the PCP it carries, which is the one the
scheduler gates on.

The order of starts is that of an unregistered pick, but a pick that changes
from cycle t to t+1 holds the offer in t+1. The cycles that move against the
unregistered pick are listed below. No other cycle of an order moves.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Event
     - Offer before
     - Offer now
   * - A queued context becomes eligible in cycle t (commit with
       speculation off, change of template checked, the older context of
       its session gone, its class released in pause_prio of t-1)
     - from t
     - from t+1
   * - pause_prio of the picked context's class rises in cycle t
     - held in t
     - held in t+1, an offer of t withdrawn in t+1
   * - Request accepted in cycle t (its cycle 1), no context picked in t,
       builder free in t+1
     - t+1
     - t+1
   * - Request accepted in cycle t, builder free in t
     - t
     - t

The offer after a frame is made in the cycle of the frame's last beat, as
before, because the pick of the queued order is settled while the frame
streams, so back-to-back frames keep the mandatory gap only. A decision on
the decision port for the picked context holds the offer for that cycle, and
the port meets one AND-OR against a sel_q copy. The builder's end of frame is
taken from its own beat count without spec_ready, because a started frame is
never stalled.

Every source carries its frame lengths, beat positions and decision deadline
formed ahead of the select from its own registers. The source of the order
in admission cycle 1 is formed from the RAM and register file outputs through
``spec_geom`` and the deadline function, which is a register-to-register
path of its own.

3.3 Change of template
----------------------

A change of template for a queued context is taken. For an offered context,
and for a started context in the cycle after its grant (pos_q of 1, cycle
S+1), the change also withdraws the frame. The decision port's abort
candidate names the context on spec_abort in the same cycle, the builder
drops the offer or frame, the MAC cancels the grant, and the context returns
to queued. A change for a started context with pos_q of 2 or more aborts it
(TEMPLATE).

A change from the decision port enters the admission pipeline in its own
cycle (chg_now_go) when no request is on the port and no change waits.
Otherwise it sets the context's pending change (chg_pend_q) and enters in the
next cycle, whatever the request port carries. The request of that cycle
still answers in cycle 2, with CHANGE, and reserves nothing. One change
arrives per cycle and a waiting change always enters, so at most one change
waits (a_change_one_waits) and none waits two cycles (a_change_waits_once,
also proved in formal/tmb_spec_ctx). The entry clears chg_pend_q before the
decision port can set it again, so a second change of the order in the entry
cycle waits one cycle behind the first. chg_busy_q marks cycle 1 of a change.
It keeps the context out of the pick until the new descriptor is in place,
and is cleared before it is set, because two changes can be in cycles 0 and 1
at once. A pending change of a context that has been aborted never enters.

Cycle 1 makes the checks of the second admission (ESTABLISHED, template
valid, window and ring for the new length with the old length returned,
class not paused in pause_q, which is pause_prio of the entry cycle). A pass
replaces the context's template and descriptor and registers the difference
in length into the reservation stage. tmb_spec_fld loads the new field map,
which clears the stored fields and the delta accumulator, whatever the checks
give. A failure aborts the context (TEMPLATE). A field in cycle 1 of a change
is checked against the new map and takes its byte enables and word order from
it. A field that names a context whose change is still pending cannot be
mapped, so it aborts the context (TEMPLATE) whatever its index, through the
tag match fld_hit of tmb_spec_fld. Only a decision abort in the same cycle
takes precedence. The pending change is cleared whenever the context leaves
the queue for any reason.

The builder reloads every frame register from the context at the next
offer, so the IP total length, the IP and TCP checksums, the field selects,
the decision deadline and spec_desc.len all follow the new descriptor.
Nothing of the withdrawn frame was bound or captured, because the sequence
number is bound in S+3 and the first payload beat leaves in S+6 or later.

3.4 Path budgets
----------------

The paths of the start order and their share of the period are listed below.

.. list-table::
   :header-rows: 1
   :widths: 44 16 40

   * - Path
     - Budget
     - Logic
   * - Context registers and pause_q through pick_now into sel_q
     - 2,510 ps
     - four-context pick, 2:1 with the allocated context
   * - sel_q copies through the load AND-OR into the builder's frame
       registers
     - 2,510 ps
     - five-source AND-OR, each copy driving a quarter of the bundle
   * - Context registers through spec_geom and the deadline function into
       the builder's frame registers
     - 2,510 ps
     - adders ahead of the AND-OR
   * - RAM and register file outputs through spec_geom into the builder's
       frame registers (order in admission cycle 1)
     - 2,510 ps
     - 218 ps output, adders, AND-OR
   * - pick_now, sel_q and the accept into load_valid
     - 2,510 ps
     - four-bit compare, OR with the new-order term, into the builder state
   * - ord_dec to load_valid
     - 40%, 1,024 ps
     - tag compare, AND-OR against a sel_q copy, into the builder state
       (the can_load term from spec_abort is given in section 8)

4 Frame builder
===============

4.1 Beats
---------

The builder loads the frame registers (header fields from the context's
session fields and the glb_cfg port, and the descriptor) in every cycle in which it is
free, and only the state, beat count, header sum phase and context registers
take load_valid. Beat 0 is written into a beat 0 register in the load cycle
O, and the frame is offered from O+1. Beat k transfers in cycle S+k.

spec_beat carries the beat 0 register while the frame is offered and the beat
register once it has started, a 2:1 select by the state register. The beat
register is written in every cycle. While the frame is offered it takes beat
1, which has no field lanes and does not change, and once the frame has
started it takes beat k+1 in the cycle in which beat k transfers, because a
started frame is never stalled. spec_ready therefore reaches only the state
and the beat count. The field selects of the merge and of the patch read a
copy of the context register, and spec_beat.ctx comes from the descriptor
register, so the outputs do not wait for the buffer tree of those selects. Each lane of beat k+1 comes from one of four sources:

1. the field on ord_fld in this cycle, when its tag equals the frame's tag
   register and its index equals the lane's registered field select,
2. the field taken in the previous cycle, from the stage register of
   tmb_spec_fld, when it is for the frame's context and its index equals
   the lane's field select,
3. the field register of the frame's context, when the lane's field has
   arrived,
4. the header byte or template byte of the lane.

The lane selects of beat k+1 (field present, field index, byte of the field)
are registered in the cycle in which beat k-1 transfers, from the beat count
plus two, H and the field map of the frame. They are cleared at the load,
because beats 0 and 1 carry no payload. A field taken in S+k-1 for beat k is
therefore merged from the port, its bytes in beat k+1 from the stage and
those in later beats from its register. The port is compared with the tag
register of the frame and not with the context state, so a field is merged
into a frame whose context is no longer open. Such a frame is aborted or past
its last beat, because the context closes to fields at D and the last beat is
built by D-3. No output of the unit is driven by an adder or by a select of
the field registers.

The per-frame pipeline is listed below, relative to the load cycle O and the
grant cycle S.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Cycle
     - Action
   * - O
     - Frame registers from the load bundle, beat 0 into its register, lane
       selects cleared
   * - O+1
     - IP header checksum (six terms), TCP sums of the addresses, ports and
       ACK (eight terms) and of the length, flags, window and TSecr (eight
       terms), ts_now registered
   * - O+2
     - TSval (ts_now of O+1 plus ts_offset)
   * - O+3
     - Both TCP sums, template sum and TSval added (six terms)
   * - S+k, k >= 0
     - Beat k on spec_beat. Beat k+1 merged into the beat register, lane
       selects of beat k+2 registered
   * - S+2
     - Next sequence number, outstanding count and snd_max of the frame's
       session selected and registered
   * - S+3
     - Sequence number bound and written into beat 4
   * - S+4
     - Sequence number added to the TCP sum (four terms)
   * - S+5
     - Base register loaded for the checksum beat. Last field counted in
       the in-time checksum
   * - S + ((H + 32w) >> 3) - 4
     - Template word w read into slot w mod 2
   * - S+6
     - Beat 6 on spec_beat with its patch lanes flagged. In-time patch
       formed from the base register and the pending field, registered
   * - S+7
     - tmb_tag writes the registered patch into lanes 2 and 3 of beat 6
   * - S+kc, S+kc+1
     - The same for the compensation patch and its beat kc

Every sum of the table is a carry-save tree modulo 2^16 - 1 followed by one
end-around-carry adder, formed from registers only. The tree gives 0 only
when every term is 0, as the chained additions it replaces. The sequence
number reaches beat 4 through a 2:1 select of registers and the header mux
only, and its sum waits one cycle in seq_q. The TCP sum is complete in S+5, when the
base register for the in-time patch is loaded.

The sequence number is the session's next sequence number, or mirror snd_max
when the session has no bound frame without an outcome and no commit waiting
for write-back. The builder's session register holds from the load to the end
of the frame, so the next sequence number, the outstanding count and snd_max
of that session are selected in every cycle and registered with the updates
of the cycle (an outcome, a write-back and a mirror write of the session),
which gives in S+3 the values of S+3. The selects take a one-hot copy of the
session register, loaded with it. snd_max is registered from the credit
entries with the registered mirror write of the cycle, and the registered
write of the next cycle is laid over it, so the mirror port reaches none of
the bind. An assertion checks these registers
against the tables in every cycle, and another that no other frame of the
session is still before its outcome when a frame binds.

4.2 Header bytes
----------------

The header of an order frame is placed by the functions of ``tmb_hdr_pkg``,
which also place the headers of retransmitted segments (tmb_retx_buf) and of
control frames (tmb_tcp_state). The builder fills one ``tmb_hdr_t`` record
from the frame registers in every cycle and takes the header bytes of beat
k+1 from it. The sequence number comes from the bind select, and the TCP
checksum field holds the inverse of the TCP sum in compensation mode and 0
in in-time mode, where the patch replaces it. Each lane then compares its
frame byte with H and takes the header lane or the template byte. The order
frame is built untagged, so the package places no tag, and tmb_tag inserts
the tags of every engine frame downstream. The package items used by the
builder are listed below.

.. list-table::
   :header-rows: 1

   * - Item
     - Use in the builder
   * - ``hdr_place_ts``
     - Bytes 0 to 65 from the record, TSval and TSecr (``hdr_place`` for
       bytes 0 to 53 and ``hdr_ts_opt`` for the option)
   * - ``hdr_beat``
     - The 8 header bytes of one beat, by the beat index
   * - ``hdr_bytes``
     - H for the timestamp setting, taken by ``spec_geom`` of tmb_spec_pkg,
       which forms the frame length and beat positions of every load source
       ahead of the start-order select
   * - ``hdr_doff``, ``TCP_PSH_ACK``
     - Data offset and flags, also a term of the TCP sum
   * - ``IP_FIXED_SUM``, ``hdr_ip_bytes``
     - Constant term of the IP header checksum
   * - ``hdr_tcp_bytes``, ``TS_OPT_FIXED_SUM``
     - Constant terms of the TCP sum
   * - ``TCP_CSUM_BYTE``
     - Word lane of the in-time patch in beat ``CSUM_BEAT``

The functions are byte placement and constants only. Beat 0 is loaded in the
load cycle itself, so it is taken from a second record that holds only the
two addresses from the session copy and the glb_cfg port.

4.3 Late fields and checksum
----------------------------

A context takes fields from its admission until D-1, where D is its decision
deadline (section 5). The port ends in a stage register. It takes the value
and the index in every cycle, and per context the tag match and the late
flag, so the port meets only the tag compare and the late select by the
index. In the next cycle the byte enables, word order and enable bit of the
field come from the map register of its context by the staged index. A map
loaded in the cycle of the field belongs to a change in its cycle 1, so that
register holds the map the field met. A field whose tag matched and
which was not late is written from the stage into the context's field
register for its index, and its arrived bit is set. The field map decides
later, in the lane selects and in the pending field, whether the index is
used, so no admission result reaches an enable. A map loaded in the cycle of
the write belongs to a change that entered in the cycle of the field, and
the load clears the field.

The stage is the pending field. In the cycle after the field is taken, its
four words, masked and swapped, and the inverse of the field's previous sum
(the template's field sum at first) are added to the context's delta
accumulator in one six-term tree, and the field's new sum replaces the
previous one, when the enable bit is set.

The builder keeps a base register loaded every cycle for the next cycle. In
in-time mode it holds the TCP sum plus the accumulator and the pending field
of this cycle. In compensation mode it holds the compensation field's
template value less the same deltas, every delta term inverted. The template
value is taken from the slot that holds the field's word, which is loaded at
least two cycles before the compensation beat. In the cycle in which the
patch beat transfers, the patch is a six-term tree over the base register,
the pending field's four words and its previous sum, so a field taken in the
last cycle before the patch beat is counted. The result is registered and
held until the next patch beat. The in-time patch is the inverse of the
sum. A compensation value that sums to 0xFFFF is sent as 0x0000, which is
the form a checksum formed from scratch takes. Both patches are sent in lane
order, the first byte of the field in bits 7:0.

The patch lanes of the beat travel in spec_beat.patch_en through the
scheduler's output register, and the registered patch leaves the unit on
spec_patch. In the next cycle the patch beat is at the input of tmb_tag,
which writes spec_patch into the flagged lanes ahead of its own register
(section 6). The scheduler therefore passes an order beat unchanged, and
neither spec_beat nor spec_patch is driven by logic.

A field is late when its context has started, its index is enabled in the
field map, and the cycles since the grant reach 6 (in-time mode) or the beat
of the field's first byte (compensation mode). A field whose index is not
enabled is never late and is ignored. Whether each field of each context would be late is formed from
registers in every cycle, so the port meets only the tag compare and a
select by the field index. A late field sets the context's abort flag with
code LATE_FIELD at the next edge, and the registered late flag names the
context on spec_abort in the cycle after the field. Because a field of D-1 is
the last one taken, its abort is on spec_abort in D, when the MAC samples the
commit of a frame that starts in lane 0, and spec_commit is already low.

4.4 Capture
-----------

Every beat with payload lanes is copied to cap two cycles after it transfers.
The beat register is copied into a capture stage in the cycle after the
transfer, the registered patch is written into its flagged lanes there, and
cap takes the result, so the capture holds the bytes that tmb_tag sends. keep
is set on payload lanes and seq is the sequence number of lane 0. A beat that
transfers in or after the cycle in which spec_abort names the frame is not
captured.

5 Decisions and outcomes
========================

The decision deadline D of a frame is computed at the offer as
S + 2 + floor(L / 8), where L is the length after tagging. This is F-1 for a
frame that starts in lane 0. Decisions are accepted until D. At D+1 a
committed frame is resolved, its session's next sequence number advances by
its payload length, and its commit (session, epoch, sequence number and
length) is appended to the commit queue. A frame without a commit is resolved
as SILENT. An aborted frame is resolved at once and consumes no sequence
space.

spec_abort holds one bit per context. The bits are formed as listed below,
and any number of them may be set in one cycle, so an abort never waits for
another.

.. list-table::
   :header-rows: 1
   :widths: 30 18 52

   * - Source
     - Cycle on spec_abort
     - Condition
   * - ABORT or CHANGE on ord_dec
     - Cycle of the decision
     - Tag equal to the context's tag, and the context armed: offered, or
       started and not past D, and not aborted
   * - Late field
     - Next cycle
     - Registered late flag of the context (section 4.3)
   * - STALE, CLOSED or WINDOW of an offered context
     - Next cycle
     - Registered withdrawal of the offer (section 3)

The armed bits are decoded from the context registers, so the decision port
meets the eight-bit tag compare, the operation decode and one AND per
context. The port is compared with an inverted copy of each context's tag,
written with the tag, whose XOR with the port is the equal bit, so each tag
bit of the port has one load per context. The wire outputs take their own
valid and operation terms, so the AND that drives spec_abort and spec_commit
is not the one that fans out into the context state, the start order and the
admission. They take ord_dec_tvalid without the ready, which is low only in
reset and in the first cycle after it, when every context is free. A CHANGE
takes the same path as an ABORT because every change of an armed context
leaves the wire: up to S+1 it withdraws the frame, later it ends it with
TEMPLATE. What the change does to the context is decided from the same
compare inside the unit, and an assertion checks that both give the same
abort.

spec_commit[c] is set while the context's commit flag is set and its abort
flag is clear, or in the cycle of a COMMIT on ord_dec whose tag equals the
context's tag while the context is armed. A commit in cycle D therefore
reaches the MAC in the cycle in which it samples the bit.

Every outcome pushes one end event into a four-entry queue, one per cycle, and
the queue drives ord_sts one event per cycle. An aborted frame releases its
reservation when its event is queued. A committed frame keeps its
reservation until commit_wb (section 2). spec_busy[s] is the OR of offered and started
contexts of session s and of commits of s not yet written back.

The commit queue is kept in deadline order. An entry is marked captured by a
cap_done that names its context, or at entry when the cap_done came before
the deadline. The head is presented on ``commit`` once it is captured, so
tmb_tcp_state receives commits in sequence order and only for frames whose
bytes are in the retransmit buffer. The queue is a shift register because a
cap_done can mark any entry. The queue after a pop and the queue without one
are both formed from registers, with the append at their own tails, and
commit_ready selects between them last. An assertion checks that no context
has two entries waiting for a capture.

A decision or field that names a tag in the cycle of its end event finds the
context resolved and is ignored, so the end event stands. A field in cycle D
or later finds the context closed to fields and is ignored.

The cases below are worked through the pipeline for a frame of context c
granted in S, with L = 182 untagged (D = S + 24) and /S/ in lane 0.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Cycles
   * - ABORT in S
     - spec_abort[c] in S. The builder drops the frame, tmb_tx_sched drops
       beat 0 and stays idle, tx_start is sent in S+1 and tmb_mac cancels it
       from its registered copy of spec_abort. Start and end ABORT are
       reported, nothing reaches XGMII
   * - ABORT in S+1
     - spec_abort[c] in S+1. tmb_tx_sched ends the stream and drops beat 1,
       tmb_tag drops beat 0, tmb_mac cancels tx_start of S+1. Nothing
       reaches XGMII
   * - ABORT in D
     - spec_abort[c] in D, tmb_mac is in its decision cycle and sends /E/ in
       D+1 = F in place of the first FCS byte
   * - COMMIT in D
     - spec_commit[c] in D from the port, sampled by tmb_mac in D. commit_q
       holds it from D+1, when a frame that starts in lane 4 is sampled
   * - Field for beat k in S+k-1
     - Merged from the port into beat k in S+k-1, its later bytes from the
       field register
   * - In-time field in S+5
     - Stored in S+5, pending in S+6, patch registered at the end of S+6,
       written into beat 6 by tmb_tag in S+7
   * - Late field in t <= D-1
     - Abort flag and LATE_FIELD at the end of t, spec_commit low and
       spec_abort[c] from t+1, /E/ on XGMII in t+2
   * - CHANGE in S+1
     - Armed, so spec_abort[c] in S+1 as for an ABORT, and the order is
       queued again (section 3.5)
   * - CHANGE in S+2
     - spec_abort[c] in S+2, /E/ in S+3 in place of the first frame bytes,
       end TEMPLATE
   * - Late field of c and ABORT of the next context c' in one cycle
     - spec_abort[c] and spec_abort[c'] in the same cycle

6 Wire paths
============

spec_abort, spec_commit and spec_patch leave tmb_spec_tx towards tmb_tx_sched,
tmb_tag and tmb_mac. Only the decision port's tag compare lies between a port
and spec_abort or spec_commit. Every other source is a register, and every
receiver compares the one-hot vector with a one-hot register of its own
context, so the vector meets an AND-OR in front of the receiver's registers.
The uses are listed below.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Unit
     - Use in the cycle of the abort
     - Registered
   * - tmb_mac
     - /E/ in place of the next beat of the frame on the wire, its state,
       FCS and gap registers, and the cancel of tx_start that names the
       context in the cycle that would load /S/
     - Copy of spec_abort for the cancel of tx_start in the cycle after the
       grant. The one-hot of the frame's context, loaded at the start and
       qualified by the data and FCS states. start_ok
   * - tmb_tx_sched
     - Drop of the order beat granted or streamed in the cycle, end of the
       stream, no pick of a new frame in the cycle (the MAC ends the frame
       and reloads its gap)
     - One-hot of the streamed order context, loaded at the grant. src_ready
   * - tmb_tag
     - Drop of the order beat taken in the cycle and of its tail beat
     - One-hot of the context of the tail beat
   * - tmb_tx_sched (spec_commit)
     - The silent end that tmb_mac makes in its decision cycle holds the
       pick, from mac_decide and spec_commit
     - mac_decide is decoded from registers of tmb_mac
   * - tmb_tag (spec_patch)
     - Written into the flagged lanes of the order beat at its input
     - spec_patch is a register of tmb_spec_tx

The share of the 2,560 ps period that each path between flops and ports
takes is listed below. The strategy drives ord_dec from flops, so its input
delay is 20% of the period, as for glb_cfg. Every other port keeps the
budget of 40% in the driving unit, 20% for the top wiring and 40% in the
receiving unit.

.. list-table::
   :header-rows: 1
   :widths: 40 12 12 12 24

   * - Path
     - Outside before
     - Unit
     - Outside after
     - Logic in the unit
   * - ord_dec to spec_abort and spec_commit
     - 20%
     - 20%
     - 60%
     - Tag compare, operation decode, AND with the armed bits
   * - spec_abort and spec_commit to the registers of tmb_mac
     - 60%
     - 40%
     - Register
     - AND-OR with the frame's one-hot, 2:1 select of /E/ into the XGMII
       register, state, FCS and gap enables
   * - spec_abort and spec_commit to the registers of tmb_tx_sched
     - 60%
     - 40%
     - Register
     - AND-OR with the streamed and offered context, out_valid, busy and
       pick
   * - spec_abort to the registers of tmb_tag
     - 60%
     - 40%
     - Register
     - AND-OR with the beat's context, out_valid and frame state
   * - ord_dec to the context and builder registers
     - 20%
     - 80%
     - Register
     - Tag compare, commit and abort flags, end code, builder state
   * - ord_fld to the field stage and the late flag
     - 60%
     - 40%
     - Register
     - Tag compare, late select by the index
   * - ord_fld to spec_beat (port merge)
     - 60%
     - 40%
     - Register
     - Tag compare with the frame's tag register, index compare with the
       lane select, byte select by the registered byte index
   * - Field stage to the field registers and the pending field sums
     - Register
     - 100%
     - Register
     - Write enables, map select by the staged index, six-term tree and one
       adder
   * - Field registers, field stage, lane selects and template to the beat
       register
     - Register
     - 100%
     - Register
     - Stored-field select, header and template bytes, merge
   * - Base register and pending field to the patch register
     - Register
     - 100%
     - Register
     - Six-term tree and one adder
   * - spec_beat, spec_valid, spec_desc to tmb_tx_sched
     - Register
     - 40%
     - 60%
     - 2:1 select of the beat registers by the state (spec_beat), none for
       the others
   * - spec_patch to the output register of tmb_tag
     - Register
     - 40% in tmb_tag
     - Register
     - Lane mux ahead of the tag insertion
   * - ord_req_tready, ord_fld_tready, ord_dec_tready
     - Register
     - 40%
     - 60%
     - None, each is a register of its own
   * - src_ready of tmb_tx_sched, start_ok of tmb_mac
     - Register
     - 40%
     - 60%
     - None, each is a register of its own

The readies of the order channels are registers that are reset low and set at
the first edge after reset ends, so each channel takes its first transfer in
the second cycle after reset (ord_req waits for the reset sweep as well).
start_ok is the registered form of the gap count test, and src_ready of
tmb_tx_sched is the OR of its serve and pick registers, both reset to 0. No
rst_n reaches combinational logic in these units.

7 Template access
=================

tmb_spec_tpl serves one tpl_req at a time and answers with one tpl_rsp pulse.
The payload RAM has no write mask, so a payload write reads the 32-byte word
and writes it back merged. The builder has first call on the payload RAM. It
never reads in two consecutive cycles (a_read_no_collision), so a host read or
write of the payload RAM waits at most one cycle.

The descriptor and the eight field sums of a template share one 256-bit entry,
which is held in two copies. The host reads copy B, and writes copy A and then
copy B in the next cycle. Admission reads copy A in every cycle, or copy B in
the cycle in which the host writes copy A, and a registered select picks the
copy at the output. The select has two flops of its own, each for half of
the entry, which reset to different values so that synthesis keeps them
apart. Neither side therefore waits for the other, and a request in every
cycle cannot hold off the host. The select adds one 2:1 mux between the RAM
output and the checks of admission cycle 1. The copies differ for one cycle only, in the
entry of a template that is neither valid nor in use, or in a republish that
writes the values already held.

Publishing reads the descriptor, checks the layout, scans the payload eight
bytes per cycle for the template sum and the eight field sums, and writes both
copies. A publish also fails when two enabled fields overlap. The in-use count
is the number of contexts that name the template and are not free.

The host cycles of each access, counted from the cycle of tpl_req to the
cycle of tpl_rsp, are listed below with the APB wait states they give through
tmb_host (one more). The interface bound is 40 wait states, and a_host_bound
checks the host side of it on every access.

.. list-table::
   :header-rows: 1

   * - Access
     - Host cycles
     - APB wait states
   * - CTRL or IN_USE read, retract, write to SUM or IN_USE, unmapped word
     - 3
     - 4
   * - LAYOUT, FIELD or SUM read
     - 4
     - 5
   * - LAYOUT or FIELD write
     - 6
     - 7
   * - Payload read
     - 4 to 5
     - 5 to 6
   * - Payload write
     - 5 to 7
     - 6 to 8
   * - Publish of LEN bytes, W = ceil(LEN / 32) words
     - 6 + 6 W to 6 + 7 W
     - 7 + 6 W to 7 + 7 W (at most 35)

A refused write or a layout that fails its check ends the access earlier.

8 Verification
==============

The unit testbench is dv/unit/spec_tx/tb_spec_tx.sv, run by
``scripts/run_unit_tests.sh build/unit spec_tx``. It has behavioural
stand-ins for the scheduler (grant when offered, optional delay, and the
checksum patch written into its lanes from spec_patch one cycle after the
beat, as tmb_tag does), the MAC
(commit sampled at F-1 for lane 0, aborts honoured until then), the
retransmit buffer and tmb_tcp_state. The testbench holds the owners' session
tables and sends every change as a write-back, one session per lane and cycle.
A commit's snd_max write-back is presented one cycle before its commit_wb, as
tmb_tcp_state does. Every expected value is computed in the
testbench from the frame bytes and its own template model. The directed cases
are the template checks, request-to-beat-0 latency, in-time and compensation
fields at their deadlines on sessions with and without timestamps, a field one
cycle late in both modes, every refusal code, an abort in every cycle of a
182-byte frame, silence and a commit at and after the deadline, back-to-back
orders on one session with decisions at the deadline and aborts between them,
STALE, CLOSED and WINDOW, speculation off, a change of template, template
writes while in use, 60 random orders, context release, the field map and
layout cases below, and a reset in mid-frame followed by a request in the
first cycle after reset.

The field map case publishes four templates on one session with fields at
indexes 4 to 7 (LEN 51 in time with field 4 at 26+5, LEN 128 in compensation
mode with fields 4 and 5 at 33+7 and 51+2, and two layouts with all eight
fields), reads every FIELD word back after the publish, and commits orders
that carry only the high fields, six of eight in time and all eight in
compensation mode. The layout case publishes 122 layouts with five to eight
enabled fields, half of them placed in order with small gaps, and expects
PSLVERR exactly when the rules of interface section 6.6 fail by the
testbench's own check. A good layout must also read back its SUM and fields.
The late-field case sends field 0 one cycle after its deadline in the cycle of
the commit, in time and in compensation mode, on sessions with and without
timestamps, untagged and with 802.1ad tags, and once with the commit a cycle
ahead of the field. Every one must end LATE_FIELD with the wire abort in the
cycle after the field. On the 94-byte frame (D = S + 13) a field in D-1 must
end LATE_FIELD with its wire abort in D, and a field in D must be ignored and
the order committed.

The access bound case sends a request in every cycle for 12,000 cycles,
which keeps all four contexts busy and the builder reading the payload RAM,
and meanwhile runs template accesses of every kind back to back: payload
reads and writes, FIELD reads and writes, a refused write, a publish of a
128-byte template, SUM and IN_USE reads and a retract. Every access must end
within 40 wait states, and every request must still be answered in cycle 2.
The run measured at most 33 wait states over 156 rounds of accesses.

The change case sends a change in every cycle from the request (c0) to
c0+7 on an idle port, where S is c0+2, for three template pairs: the padded
one-byte template to the compensation template, the compensation template to
the in-time template on the session with timestamps, and the in-time template
to the 128-byte one. It runs untagged and with a C-tag. A change in c0 or c0+1
names no live tag and is ignored. A change in S or S+1 must leave the first
frame with its abort in S or S+1, restart the order, and commit it at the
deadline of the new frame (S' + 2 + floor(L / 8) with the new L), with a
field of the new template sent after the change merged and a field sent for
the old template before it discarded. A change in S+2 or later must end
TEMPLATE with its abort in the cycle of the change. The refused-change case
fails the second admission on an invalid template, on the window, on the ring
and on a paused class, and each order must end TEMPLATE with nothing on the
wire.

The offered-abort case holds the scheduler stand-in while an order is offered.
With STALE set to N = 30 and the request in c0, a grant in c0+N+1 must start
the frame and a grant in c0+N+2 or c0+N+3 must end STALE with the abort in S or
S+1. A held order must end STALE, WINDOW and CLOSED with no start. For a
window set to 0 by a write-back in cycle x, a grant up to x+2 must commit and a
grant in x+3 or x+4 must end WINDOW with nothing on the wire. For a session
leaving ESTABLISHED in x, a grant in x must commit and a grant in x+1 or x+2
must end CLOSED with nothing on the wire. The waiting-change case sends a
change in the cycle of a request, so it waits one cycle, and a field for the
order in that cycle must end it TEMPLATE. A field one cycle later, and a field
in the cycle after a change that was not delayed, must be merged under the
new field map, and a field in the cycle of the change must be ignored. A
field whose index no map enables, and a field with a commit in the same
cycle, must also end a waiting change's order TEMPLATE.
A tag mode written while an order waits behind a held frame must give the
tagged length in spec_desc and a deadline that takes a commit at
S + 2 + floor(L / 8) with the C-tag counted. For an order queued behind a
frame that leaves before its last beat (abort decision in S'+1 and S'+5, late
field in S'+6, change of template in S'+1), the order must be offered in the
cycle after the abort reaches spec_abort (one cycle after the late field)
and granted one cycle later, with the tag mode written
in the cycle before the offer and without the one written in the offer cycle.
CLOSED met in the grant cycle followed by a change in S+1, and a session that
closes while a change withdrawn in S+1 is checked, must both end CLOSED with
nothing on the wire.

The change bound monitor runs under every case. A change taken in cycle t
must reach its checks in t+1, or in t+2 when a request was transferred in t
or another change waited, and a request must be answered CHANGE exactly when
a waiting change entered in its cycle. The change flood case sends a request
in every cycle for 4,000 cycles on session 3 and changes of template to
queued orders at random, second changes of a waiting order included. Every
change must wait one cycle and be checked in t+2, the next start of a
changed order must carry the new template's length, and every reservation
returns to zero. The run sent 1,076 changes. Run against the unit as it was
before the bound, the same case sent 1,258 changes and none of them was
checked within two cycles. The change offset case sends a
change in cycle t to an order that is offered and held, granted in t, or
granted in t-1, against each of the 16 patterns of requests in t-1 to t+2.
Only a request in t+1 behind a request in t is refused (CHANGE), and every
order commits at its deadline with the frame of its template. It then sends
a change with requests in t and t+1 while a layout read of the new template,
a layout write of a template that is not published, or a publish and
retract of another template starts 0 to 8 cycles before t.

The ended-change case sends a second change of an order behind a request
while the order ends, first because its first change names a template that
the session does not have, then because a field meets the first change as it
enters. The waiting second change must not enter, and the request of the
cycle in which it would have entered must be accepted, while the request of
the cycle in which the first change enters is refused with CHANGE. The order
ends TEMPLATE, and the accepted requests commit.

The abort release case sets the window credit, then the ring credit, of
session 0 to 167 bytes and aborts a 40-byte order while it is queued or on
the wire. A 128-byte request for the session transferred 2 or 1 cycles
before the aborted order's end event must be refused (WINDOW or RING), and
one transferred in the cycle of the end event or 1 or 2 cycles after it must
be accepted.

The release case holds four live orders with cap_done twelve cycles after the
last capture beat. A request one cycle before an end event is refused with
NO_CONTEXT, a request in the cycle of the end event that reuses the ended tag
is accepted, and a request in the cycle after the next end event is
accepted. An abort and a field for the ended tag in its end cycle are ignored.
The commit of the ended order arrives after its context is reused, and every
reservation and outstanding count returns to zero.

The wire abort case sends a decision abort alone, a late field alone, and a
decision abort for an order that is offered but not granted in the cycle in
which a late field hits the frame on the wire. The late field must reach
spec_abort one cycle later, before the decision deadline, and the decision
abort in its own cycle.

The pin case sets a pin 1,000 bytes below snd_una together with a mirror
whose snd_una has moved up and whose ring credit is the 96 bytes left above
the pin, as tmb_tcp_state writes it. Requests for 128 bytes in that cycle and
the five cycles after it are refused with RING. Two 40-byte orders under the
pin are accepted and a third is refused. Once the pin drops and the credit is
written again, the 128-byte order is accepted. Pins are then set or moved at
snd_una with the credit unchanged, and a 128-byte request 0 to 5 cycles after
each one is accepted. The assertion a_pin_room in tmb_spec_sess checks every
admission of a session with a live pin: the pinned span plus the session's
reservations and the new order stay within RING. The span is the serial
difference snd_max - start at SEQ_W bits. A further case pins 512 bytes below
snd_max with the pin start below 2^32 and snd_max above it, and a 128-byte
order must be accepted without the assertion firing. With the span taken at
SEQ_W + 2 bits it read about 3 x 2^32 and the assertion stopped the run.

The commit credit case runs after the reset case, with templates of 17 and
100 bytes on one session. Order A (17 bytes) commits at its deadline, and the testbench takes
A's bytes off the window and ring credits in the mirror write that advances
snd_max, as tmb_tcp_state does. Order B (100 bytes) is requested in each
cycle from one cycle before A's commit_wb to three cycles after it. With a
window or ring credit of 117 bytes the credit less reservations is 100 in
every one of those cycles, so B must be accepted. With 116 bytes B must be
refused with WINDOW or RING, which fails when A's bytes are counted nowhere
for a cycle. Before the table took commit_wb.len back in the write-back
cycle, B was refused in the cycle after commit_wb.

The header case runs last. It commits orders of 1, 40 and 128 bytes, the
40-byte one in compensation mode with one field, on a session with
timestamps and one without. Beyond the bytes that every committed frame is
checked for, it compares the version, TOS, identification, flags, TTL,
protocol, addresses, data offset, TCP flags, urgent pointer and the kind and
length of the timestamp option with the layout of interface section 3.3, and
expects TSval less the session's ts_offset between ts_now of the request
and ts_now at the end event.

The tagged deadline case sets tag_mode to C-tag and then to S-tag and C-tag on
one session. The MAC stand-in adds 4 or 8 bytes to the descriptor length when
it computes F. For the 182-byte frame D moves from S + 24 to S + 25, and for
the padded 60-byte frame from S + 9 to S + 10. A commit at D must commit and a
commit at D + 1 must end SILENT in both modes. The case fails when the C-tag
bytes are subtracted instead of added.

The commit queue case holds commit_ready low while six orders on two sessions,
with 128-byte and 40-byte payloads, commit at their deadlines, so every commit
waits in the queue at once. Each order must be admitted, and no commit may pass
while ready is low. Once ready is raised, every commit must arrive in
admission order with the session, epoch, sequence number and length of the
testbench's own sequence model, and every reservation and outstanding count
returns to zero. A second run with seven orders releases the queue with ready
asserted on 40 % of the cycles. The case fails when the shift of the queue
drops the valid bit of the second entry.

The scheduler stand-in does not grant an offer whose priority (the PCP in
spec_desc) was paused in the cycle before, as interface section 5.3.2 states
for the scheduler. The pause
admission case holds the pause of one class for one cycle, one cycle before,
in and one cycle after the request's cycle 0, and only the pause in cycle 0
must refuse the request (PAUSED). The paused-offer case raises a pause of 40
cycles in cycle 1 of an order's request, so the order is admitted, offered
and withdrawn. An order of an unpaused class on another session, requested
three cycles later, must be granted in its own cycle 2, and the paused order
must start after the pause and commit. The pause-at-pick case queues an older
order of a paused class and a younger one behind a 182-byte frame, with the
pause rising one cycle before the pick (the cycle of the frame's last beat),
in it, three cycles after it (the cycle before the grant that the inter-frame
gap allows) and four cycles after it. The younger order must start first in
the first three runs and the older one in the last. All cases pass.

The urgency-cycle case requests an order of class 3 on an idle port, so its
load cycle O is the cycle after the request, and inverts the table entry of
class 3 on ``glb_cfg`` from cycle O in one run and from O+1 in the other. The
descriptor granted in O+1 must carry the new entry in the first run and the
old one in the second. The local-value case does the same with LOCAL_MAC,
LOCAL_IP, RCV_WINDOW and DSCP_EN together, commits the order, and checks the
descriptor's ``dscp_en`` and the frame's source address, source IP, window
and both checksums against the new values in the first run and the old ones
in the second.

9 Timing
========

The unit is timed whole with ``make synth-unit UNIT=tmb_spec_tx``
(``doc/timing.rst`` section 7.2). A path between two
submodules is given the budget of a path between two units (40% of the
period on each side) unless it is registered on one side or listed with a
budget of its own. The paths that cross submodule boundaries are listed
below.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Boundary
     - Signals
     - Registered side or budget
   * - tmb_spec_pick to tmb_spec_build
     - load (context, session, template, urgency, timestamp flag,
       descriptor, frame lengths and beat positions, session fields)
     - Every source, with its frame lengths, beat positions and decision
       deadline, is formed from registers and the cycle-1 reads, and the
       registered select (one copy per quarter of the bundle) chooses among
       them with one flat AND-OR. The builder takes the load straight into
       its frame registers
   * - tmb_spec_pick to tmb_spec_build
     - load_valid
     - Within the unit's input budget from ord_dec and spec_ready to the
       builder's state registers (listed below)
   * - tmb_spec_build to tmb_spec_ctx
     - state_idle, state_last, state_offer, frame_ctx, frame_sel
     - Builder registers. tmb_spec_ctx forms can_load and the grant from
       them with spec_abort and spec_ready. frame_sel is a one-hot copy of
       the frame's context that serves only can_load and the offer hold, so
       spec_valid does not wait for the buffer tree of the context
       register
   * - tmb_spec_dec to tmb_spec_build
     - spec_abort
     - Decision tag compare (20% after ord_dec, section 6) or register, into
       the builder's state register
   * - tmb_spec_fld to tmb_spec_dec
     - late_hit
     - From ord_fld through the tag compare and the select of the
       precomputed deadline bits by field index, into the registered late
       flag and the context's abort flag
   * - tmb_spec_fld to tmb_spec_build
     - fld_arrived, fld_value, delta_acc, field stage (byp_store, byp_index,
       byp_value), pending field
     - Registered in tmb_spec_fld. The pending field is the field stage
       under its registered byte enables, and its previous sum is a 32:1
       select of registers
   * - ord_fld to tmb_spec_build
     - Port field merged into the beat register
     - Tag compare against the frame's tag register, index compare against
       the registered lane select, byte select by the registered byte index
   * - tmb_spec_build to tmb_tx_sched and tmb_tag
     - spec_valid, spec_desc, spec_beat, spec_patch
     - Registered in the builder
   * - tmb_spec_build to tmb_spec_ctx
     - bind, end of capture
     - Builder registers
   * - tmb_spec_build to tmb_spec_sess and tmb_spec_hdr and back
     - bind_session, bind_snd_max, bind_seq
     - From the builder's session register through the 64:1 selects of the
       next sequence number, the outstanding count and snd_max into
       registers in every cycle. bind_seq is a 2:1 select of those
       registers into the header of beat 4 and seq_q
   * - tmb_spec_ctx to tmb_spec_sess and back
     - ctx_session_next, win_neg
     - One-hot session registers through the 64:1 select of the window
       difference and the write-back adder into the window sign flops
   * - tmb_spec_adm to tmb_spec_tpl and back
     - adm_addr, adm_desc, adm_fsum
     - The address comes from the request port, or for a change of template
       from the decision port. The RAM output passes a registered 2:1 copy
       select into the checks of cycle 1
   * - tmb_spec_adm to tmb_spec_hdr and back
     - q_valid, q_session, adm_scfg, adm_mir, new_hdr
     - From the request port to the register file addresses and the decode
       register of the rcv_nxt select. The register file output (218 ps
       after the clock) and the rcv_nxt select enter the checks and the load
       of cycle 1
   * - tmb_spec_adm to tmb_spec_sess and back
     - q_port_sel, q_chg_sel, q_is_chg, q_sel, q_avail_win, q_avail_ring
     - Each registered decode through its AND-OR of the delayed credit copy,
       a 2:1 select of the results, into the limits and compares of cycle 1.
       q_sel, the selected decode, goes into the reservation stage
   * - tmb_spec_adm to tmb_spec_sess
     - res_add_valid, res_add_session, res_add_delta
     - Into the reservation stage register, which updates reserved_q in the
       next cycle
   * - tmb_spec_ctx to tmb_spec_dec
     - pause_wd
     - From registers (offered state, pause_q, the builder's PCP) into
       spec_abort

The paths that cross the budget by design are listed below.

.. list-table::
   :header-rows: 1

   * - Path
     - Reason
   * - ord_dec to spec_abort and spec_commit
     - The abort and a commit at the deadline reach the MAC without a stage.
       The strategy drives ord_dec from flops (input delay 20%), which
       leaves 20% of the period in the unit for the tag compare (section 6)
   * - ord_dec and spec_ready to the builder's state registers and the
       context state
     - A decision or abort for the selected context holds the offer in the
       same cycle, and an abort of the frame on its last beat holds the next
       offer
   * - ord_dec to the descriptor RAM address
     - A change of template enters the admission pipeline in its own cycle,
       so the fields that follow it meet the new field map. The decision
       port drives the data of the address mux, and its select comes from
       registers and the request port only. The session in that data is an
       AND-OR of the open contexts' sessions by their tag compare

10 Known limitations
====================

The decision deadline ignores the lane of /S/. For a frame that starts in
lane 4 and whose length modulo 8 is 4 or more, the MAC's deadline is one cycle
later, and a decision in that cycle is ignored here, so the frame ends
SILENT on both sides.

The registered reads of admission cycle 0 carry every session field that
the header of a new order needs, because a new order on an idle port is
loaded in cycle 1 from them. Since the copies moved into register files, the
request port drives their two address ports and a 6-to-64 decode register,
instead of about 270 bits of 64:1 selects, and the decision port drives none
of them. The 64:1 selects of rcv_nxt and of the credit table moved to
admission cycle 1, behind the registered decode.

The start order reads the pause one cycle late and is registered, so an
order that becomes eligible by a commit, a change of template, a released
pause or the departure of the order ahead of it in its session is offered one
cycle later than a pick of its own cycle would offer it (section 3.2). A
pause that rises between an offer and its grant costs a withdrawal and a new
offer of the order when the pause ends.
