=====================================
Tombolo-TOE Timing and Layout
=====================================

1 Design
========

The block is built with the OpenROAD flow on ASAP7 from one configuration
(``syn/config.mk``) and one constraint file (``syn/constraint.sdc``). The make
variable ``UNIT`` names the module that is built, either ``tmb_top`` or one of
the eleven units. The full-size design is synthesized as one piece. Timing and
layout are run unit by unit, because the design is far past the size that
places and routes on the build machines, and the paths between units are
timed in a separate run of the top level.

The make targets are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Run
   * - ``make synth``
     - Full-size synthesis of tmb_top, ``synth-unit`` for every unit, then
       the top-level run of section 4
   * - ``make synth-unit UNIT=u``
     - Synthesis, floorplan, global placement and ``repair_design`` (flow
       step 3_4_place_resized) of one unit, then setup timing at the slow
       corner
   * - ``make pnr``, ``make pnr UNIT=u``
     - Stock flow to the final layout of one unit, or of tmb_tag,
       tmb_tx_sched, tmb_ctl_proto and tmb_mac
   * - ``make gate``
     - Gate-level test of the synthesized tmb_top netlist in Icarus

Every target ends in a check script that reads the flow's reports. A missing
report, a missing section or a line it cannot parse fails the target. So does
negative slack, an unrouted net or a router DRC violation.

2 Constraints
=============

The clock is 390.625 MHz on port ``clk`` with 50 ps of setup uncertainty and
20 ps of hold uncertainty, because after clock tree synthesis the skew is in
the propagated clock. Timing is
signed off at the slow corner (WC) for setup and at both corners (WC, BC) for
hold after routing.

A path between two units is given 40% of the period in the driving unit, 20%
in the wiring of the top and 40% in the receiving unit. Every data port
therefore sees 60% of the period spent outside the module. The same budget is
applied to the ports of tmb_top, whose neighbours are the strategy logic and
the PCS on the same die. A combinational path from an input straight to an
output has no budget left, so a feedthrough between units must be registered
on one side.

The port delays are listed below.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Constraint
     - Value
     - Reason
   * - Input delay, maximum
     - 1536 ps
     - 40% of the period in the driving unit and 20% in the wiring
   * - Output delay, maximum
     - 1536 ps
     - 20% in the wiring and 40% in the receiving unit
   * - Input delay, minimum
     - 80 ps
     - Clock-tree insertion of the driving unit, taken as comparable to the
       unit's own, plus the fastest clock-to-output
   * - Output delay, minimum
     - -80 ps
     - Each output holds its value as long as the receiving unit assumes
   * - ``glb_cfg`` input delay, maximum
     - 512 ps
     - Driven straight from the configuration flops of tmb_host, so only
       clock-to-output and wiring (20% of the period) are spent outside
   * - ``glb_cfg`` output delay of tmb_host, maximum
     - 2048 ps
     - The matching 80% of the period, so the budget is checked at the driver
   * - ``spec_patch`` output delay, maximum
     - 1024 ps
     - The checksum patch of an order beat, on its own port in the timing
       wrapper of the frame builder. tmb_tx_sched applies it with one lane
       mux before its output register, so 40% of the period covers the
       wiring and that mux, and the builder has 60%
   * - ``rst_n``
     - False path
     - Asserted asynchronously. At the top it is released through the reset
       synchronizer, and in a unit it is that synchronizer's output. It
       carries the input delays of the data inputs, which have no effect

The release of the synchronized reset into the flops of the units is a
recovery path through the reset tree of the whole design. It is not timed by
the unit runs.

3 Unit timing
=============

Each unit is taken through synthesis, floorplan, global placement and the
resizer's ``repair_design``, so that high-fanout nets are buffered before
slack is read. The run leaves out the setup repair of the floorplan stage and
uses placement that is neither timing- nor routability-driven, to save run
time. Slack is read with placement parasitics and an ideal clock, at the slow
corner, and split into four path classes by where the path starts and ends
(register or port). ``syn/unit_timing.tcl`` writes the summary and
``scripts/timing_report.py`` checks it. A submodule can be timed through a
wrapper in ``syn/wrap`` named as the unit (``UNIT=tmb_spec_build_wrap``),
which ``syn/config.mk`` adds to the source list only for that unit.

4 Paths between units
=====================

The unit runs also write a timing model of each unit
(``write_timing_model``). The top level is synthesized with every unit as a
black box, so its netlist holds only the reset synchronizer and the OR of the
statistics events, and OpenSTA then times it with the eleven models in place
of the units (``syn/glue_timing.tcl``). yosys-slang refuses to black-box a
module with type parameters, so the units are elaborated in full and emptied
afterwards (``syn/glue_blackbox.tcl``), and their instances are renamed to the
unit names before the netlist is timed. A path between two units is then
timed from the driving unit's clock through its output logic, the top and the
receiving unit's input logic. The wiring of the top is ideal in this run.

5 Layout
========

``make pnr`` runs the stock flow on one unit to the final layout and then
reads the routed database with ``syn/pnr_timing.tcl``. The layout passes only
if every signal net has wires, the detailed router reports no DRC violation
in ``5_route_drc.rpt``, and setup and hold slack are not negative at WC and
BC with the parasitics that OpenRCX extracted in the final step
(``scripts/pnr_report.py``). A run whose slack was read from global routing
estimates fails, as does a line of either report that the script cannot
parse.

Clock tree synthesis runs with the flow's arguments and without a
non-default rule on the clock root (``CTS_ARGS`` in ``syn/config.mk``). That
rule doubles the spacing of the net from the ``clk`` pin to the first clock
buffer, and the pins are placed one track apart to fit the wide ports on the
die edge, so the router cannot leave the pin without a spacing violation
against the neighbouring pins.

The same run checks the port delays on the routed database. Each input is
searched for a setup and a hold path starting at it, and each output for
paths ending at it. A port that has one but not the other lacks a minimum or
a maximum delay, and fails the layout. A port with neither drives or loads
no timed logic. Such ports are unused inputs, outputs tied to a constant,
and ``rst_n``, and their number is printed.

6 Gate-level test
=================

``make gate`` builds the synthesized tmb_top netlist, which is the top-level
netlist of section 4 with the synthesized netlist of every unit, with the
ASAP7 RVT cell models, their empty physical cells and the macro models under
``rtl/macros`` in Icarus, together with ``dv/gate/tmb_gate_tb.sv``. Every
flop starts at X and ``rst_n`` is unknown until the first clock edge. The
bench checks that every ``tready``, ``tvalid``, ``pready``, ``pslverr``,
``irq`` and XGMII TX output is known and at its reset value in reset, stays
known for 64 cycles after the release, and that an APB read of the ID
register returns 0x544D0100.

7 Results
=========

Each unit was taken to ``3_4_place_resized`` by ``make synth-unit UNIT=u``
on the RTL of the commit given in the table. A unit's cell count is the count
after ``repair_design``, and the class columns give the worst setup slack at
WC of paths from register to register, input to register, register to output
and input to output. The run time is the wall-clock time of the whole target
on a shared build machine. tmb_ctl_proto was measured after the echo reply
options were moved into the reply slots and the Record Route and Timestamp
updates were added. After synthesis its ARP cache takes 16,445 and the route
pipeline (tmb_icmp_route) 31,014 of its 69,775 cells, and the route pipeline
holds 1,817 flops, against about 3,800 when it carried copies of the option
bytes. Its worst path runs through the walk across the option chunks. The
first run of the slot edits (b92f0dc) failed by 66.1 ps from the view select
through the Timestamp's listed address to its insert decision, so 1c2e3e1
reads the option headers in a step of their own. The earlier runs of the
route pipeline with copied option bytes failed first by 29.9 ps at the latch
enable (630e754) and then met timing with 63,299 cells (4ea12ac).

.. list-table::
   :header-rows: 1

   * - Unit
     - RTL
     - Cells
     - WNS (ps)
     - TNS (ps)
     - reg2reg
     - in2reg
     - reg2out
     - in2out
     - Run time
   * - tmb_tag
     - 938581f
     - 2,105
     - +299.5
     - 0
     - +1,510.1
     - +299.5
     - +831.7
     - none
     - not recorded
   * - tmb_tx_sched
     - 034c6cc
     - 8,391
     - +448.0
     - 0
     - +1,389.2
     - +458.9
     - +448.0
     - none
     - 3 min 9 s
   * - tmb_mac
     - d84867b
     - 12,866
     - +19.7
     - 0
     - +934.2
     - +19.7
     - +268.0
     - none
     - 3 min 36 s
   * - tmb_ctl_proto
     - 1c2e3e1
     - 70,565
     - +369.7
     - 0
     - +369.7
     - +471.5
     - +490.0
     - none
     - 35 min
   * - tmb_timer
     - 0d15a2c
     - 32,721
     - +453.4
     - 0
     - +646.1
     - +609.2
     - +453.4
     - none
     - 39 min 3 s
   * - tmb_rx_parse
     - d84867b
     - 56,773
     - +332.3
     - 0
     - +891.2
     - +332.3
     - +704.6
     - none
     - 10 min 19 s
   * - tmb_tcp_rx
     - 0a43556
     - 59,796
     - +255.6
     - 0
     - +487.3
     - +349.2
     - +255.6
     - none
     - 16 min 7 s
   * - tmb_host
     - 0a87c92
     - 129,812
     - +38.7
     - 0
     - +170.2
     - +71.6
     - +38.7
     - none
     - 33 min 43 s

The RTL of tmb_tag has changed since 938581f only in its parameter lists
and casts, which synthesize to the same logic. tmb_timer was timed again
after the hand was allowed to read a row that an arm writes (its worst path
on 938581f, +239.0 ps, was register to register), and its worst path now
runs from the expiry queue's head to ``exp``. The paths that
failed on 938581f, and what was changed for each, are listed below. Note that
a path from an input straight to an output starts at -562 ps before any
logic, because the two port delays and the setup uncertainty add up to more
than the period.

.. list-table::
   :header-rows: 1
   :widths: 14 30 36 10 10

   * - Unit
     - Path on 938581f
     - Change
     - Before (ps)
     - After (ps)
   * - tmb_tx_sched
     - ``pause_prio``, a source's valid or descriptor and ``mac_start_ok``
       to the ready outputs
     - Readies driven from the registers ``serve_q`` and ``pick_q``, the
       source of an idle port picked one cycle ahead (section 7.1)
     - -1,182.4
     - no path
   * - tmb_tx_sched
     - ``pause_prio`` through the grant to the ``out_beat`` flops
     - The beat mux is selected by the registered readies
     - -18.5
     - +458.9
   * - tmb_mac
     - ``tx_beat`` through the CRC trees and the FCS lane mux to the XGMII
       TX data flops
     - One data tree behind a byte shift decoded from flops, complement
       formed on the state side, balanced AND-OR lane select (section 7.2)
     - -172.1
     - +19.7
   * - tmb_rx_parse
     - The read address flop of the descriptor FIFO through the entry mux
       to ``rxd``
     - A queue whose head and valid are flops, and a registered CAM write
       (section 7.3)
     - -90.5
     - +332.3
   * - tmb_tcp_rx
     - ``rx_ctl`` to lane 1 of ``rxm_wr``, and through the write bypass of
       the receive table to its read flops
     - ``rx_ctl`` registered in the unit and driven from the write-back
       stage of tmb_tcp_state, read ports of the receive table addressed by
       registered session lines, ``rxd_ready`` from flops (section 7.4)
     - -1,749.8, -661.1
     - +255.6

7.1 tmb_tx_sched
----------------

The readies were combinational from the offers, ``pause_prio`` and
``mac_start_ok``, because an order frame on an idle port must be taken in the
cycle it is offered to reach /S/ in 4 cycles. They are now the OR of two
one-hot registers. ``serve_q`` holds the source of the frame in progress, and
``pick_q`` the source that an idle port serves in the next cycle, picked from
the offers, the pause state, the buckets and ``mac_start_ok`` of the current
cycle. When no class waits, the order source is picked whenever no urgency
class is paused, so the order path keeps its cycle. Every other class, and an
order frame offered while some class is paused, waits one cycle on an idle
port. The fast retransmit, which is such a frame, took 32 cycles with this
change (``tcp_fast_retransmit`` and ``tcp_fast_retransmit_loaded``, ``make
test``), where it took 31. The earlier first pass of tmb_retx_buf
(``doc/arch/retx_buf.rst`` section 3.5) later brought it to 30 cycles, and
31 for a full-size segment (``tcp_fast_retransmit_full``).

tmb_mac raises ``start_ok`` one cycle before its gap counter allows a grant,
so back-to-back frames keep the gap of the deficit idle count rule. A start,
an abort or a silent end in that cycle reloads the counter. The scheduler
sees the first two at its own ports, and for the third tmb_mac sends
``decide``, the order context in its decision cycle, from flops, which the
scheduler matches against ``spec_commit``. Both signals run from flops to
the scheduler's pick register, so no path runs from an input to an output of
either unit.

The pick is safe because it reads only conditions that hold until the grant. A
source keeps its offer until it is taken, except an order frame after an
abort, and an order offer is not counted in a cycle with an abort. A bucket
that is charged in the pick cycle is not counted either, since its tokens show
the charge only in the next cycle. A pause that rises in the grant cycle does
not stop the picked frame, so a pause takes effect one cycle later than
before. The unit testbench predicts every pick with a reference arbiter one
cycle ahead, and the scheduler's proof (``formal/tmb_tx_sched``, both tasks of
4 and 192 beats run with sby) holds with the pick: frames never interleave, a
start follows the start allowance of the cycle before, and an order frame that
stays offered waits no longer than the frame in progress, or at most two
cycles after a frame that ended in its own grant cycle. The targets measured
after the change are listed below (``make test``, RTL d84867b).

.. list-table::
   :header-rows: 1

   * - Target
     - Limit
     - Measured
   * - Request to /S/ on an idle port (test_tx_latency)
     - at most 4 cycles
     - 4 cycles
   * - Abort to /E/ (test_tx_latency)
     - at most 1 beat
     - 1 beat
   * - Link busy with committed 128-byte orders (test_tx_saturation)
     - at least 98%
     - 100%, average gap 12 bytes
   * - Fast retransmit (tcp_fast_retransmit_full, tcp_fast_retransmit, tcp_fast_retransmit_loaded)
     - at most 32 cycles
     - 31 cycles full-size, 30 cycles for a 512-byte range
   * - Receive of 64-byte frames, 200,000 frames (``make perf``)
     - at least 37.2 Mpps, no drop
     - 37.20 Mpps, no drop

7.2 tmb_mac
-----------

The transmit path from ``tx_beat`` to the XGMII output register carried the
carry mux, eight CRC trees, one per byte count, the count mux, the FCS lane
mux and the abort mux. Each data bit fed about 128 XOR inputs, and the count
and lane selects were written as priority chains, which synthesis without ABC
keeps. The transmit instance of the CRC step now takes the cycle's bytes
already moved to the top of the word behind zero bytes. Leading zero bytes
leave a zero CRC register at zero, so one eight-byte tree serves every count,
and the count selects only among the state terms, which come from the CRC
register. The move is one AND-OR whose selects are decoded from flops
(``lane4_q``, ``first_q``, the remaining byte count and the carry register).
The FCS is formed with the complement on the state side, so no inverter
follows the data tree, and the lanes of the output word are an AND-OR of the
data, the FCS bytes and a base word decoded from flops. The function is
unchanged. The CRC tables are checked against the CRC-32 check value at
elaboration. The step module's proof (``formal/tmb_crc32_step``, both tasks
run with sby) covers the receive variant, which keeps one tree per count, and
the transmit variant is checked by the MAC testbench, which compares every FCS
with a bitwise CRC-32, and by the top-level tests, which check every FCS with
zlib.

7.3 tmb_rx_parse
----------------

The descriptor queue was a tmb_fifo, whose head register synthesis merges
into the storage array as the read register of a memory. The memory mapping
then places that register on the read address, so ``rxd`` was driven through
an 8:1 mux from an address flop with about 1,600 loads (-90.5 ps on 938581f,
-426.6 ps in a run with only ``rxd_valid`` moved to a flop of its own).
Commit 034c6cc replaced it by a vector that shifts on a pop, which moved the
failure to ``rxd_ready``, whose pop then reached every entry (-464.6 ps). The
queue is now tmb_rx_desc_queue, a head register and a ring of seven entries
written by decoded enables. ``rxd`` is the head register and ``rxd_valid`` a
flop of its own, and ``rxd_ready`` only selects between two words prepared
from flops for the head, so it reaches the head register and the pointers and
nothing of the ring. The order, the depth and the cycle of every descriptor
are unchanged, and assertions check the occupancy, overflow and a held head.

The run with the new queue moved the worst path to the CAM write port, from
``cam_wr`` through the session decode to the key flops of 64 entries spread
across the unit (-35.1 ps, 55,165 cells). tmb_rx_cam now registers the write
at the port and applies it one cycle later. tmb_tcp_state writes an entry
before it requests the SYN and clears it when the session closes, so the
cycle does not change which frames of a session are matched, except a frame
whose lookup falls in that one cycle.

7.4 tmb_tcp_rx
--------------

On 938581f a control change (``rx_ctl``) went through a 64:1 select of
rcv_nxt straight to lane 1 of ``rxm_wr`` and, through the write bypass, to
the read flops of the receive table. ``rxd_ready`` was formed from
``rxd_valid`` and ``seg_ready``, and every read port of the table was a 64:1
mux addressed from an input port. Three changes were made, and design review
entries TS-17, TS-19 and TS-20 list the cases they were checked against.

``rx_ctl`` is now driven by tmb_tcp_state from its write-back stage, in the
cycle of ``mirror_wr``, and registered by tmb_tcp_rx, which applies it in
the next cycle. Lane 1 thus starts from flops and reaches the receive
mirrors of tmb_spec_tx, tmb_tcp_state and tmb_retx_buf on the same edge as
before, so no mirror and no APB read sees a change. The rcv_nxt that a CLOSE
keeps comes from a read port of its own.

Each read port of the table decodes its address to one line per session,
through lines predecoded in pairs of bits, and forms each bit as an AND-OR
over the 64 entries. On 938581f the select nets of the 64:1 muxes were
buffered into chains of about 17 buffers (about 900 ps), which put the port
behind ``rxd.session`` at -523.0 ps and the APB port at -230.2 ps even
without the bypass. With the decode in the address cycle (79dc0d0), three
read flops still failed, two behind ``rxd.session`` (-22.3 and -14.4 ps) and
one behind ``rx_ctl.session`` (-7.3 ps). Each path spent about 500 ps in
buffers that repair_design placed on the address bit, the predecoded line
and the decoded line, ahead of the AND-OR tree.

The descriptor and control ports now register the decoded lines and read
the table in the following cycle. The lines of an event are loaded in the
issue cycle from ``rxd.session`` or from the session of the pending slot
check, and H1 reads the table through them, so one port serves both kinds of
event. The lines of a control change are loaded in its arrival cycle, and
the table is read in the apply cycle. An input address now drives only the
decode into 64 flops. A read in the following cycle returns the entry that
the registered read with its write bypass gave, so no port behaviour
changed, and no cycle was added to the descriptor interval or to the path
of a duplicate ACK. The AND-OR tree of the control port now lies between
flops and lane 1 of ``rxm_wr`` (reg2out), and that of the descriptor port
ahead of the 32-bit subtract of H1 (reg2reg).

``rxd_ready`` is formed from flops only. Its path from ``seg_ready`` was
-891.8 ps on 938581f. A descriptor now takes 6 cycles instead of 5.

The unit was run four times with ``make synth-unit UNIT=tmb_tcp_rx``. The
results are listed below.

.. list-table::
   :header-rows: 1

   * - RTL
     - Change
     - Cells
     - WNS (ps)
     - TNS (ps)
     - in2reg
     - in2out
     - Run time
   * - a0c7007
     - Registered ``rx_ctl``, decoded ports with a full decode per port,
       ``rxd_ready`` from flops
     - 59,193
     - -213.1
     - -3,640.0
     - -213.1
     - none
     - 20 min 0 s
   * - 79dc0d0
     - Predecoded ports, descriptor port addressed from ``rxd.session``
       alone
     - 61,312
     - -22.3
     - -44.0
     - -22.3
     - none
     - 27 min 32 s
   * - f1de704
     - Descriptor and control ports addressed by registered session lines
     - 59,415
     - +22.1
     - 0
     - +22.1
     - none
     - 40 min 43 s
   * - 0a43556
     - APB port tree ended in group registers, H1 registers loaded in every
       idle cycle
     - 59,796
     - +255.6
     - 0
     - +349.2
     - none
     - 16 min 7 s

On f1de704 the worst path ran from ``rxm_rd_session`` through the APB read
port to its read flops (+22.1 ps), with 190 ps of buffers on the decoded
line, and the next from ``rxd_valid`` to the enables of the H1 descriptor
register (+46.4 ps, 18 cells), whose fanout was about 220 flops. In
0a43556 the APB port registers one partial word per group of eight
sessions, and ``rxm_rd`` is the OR of the eight registers, of which only the
group of the address can be nonzero. The word is still the entry of the
address cycle. The H1 registers load in every cycle in which the stage is
idle, so ``rxd_valid`` now reaches only the stage and busy flops.

On 0a43556 the unit meets timing with +255.6 ps. The worst paths run from
the session lines of the control port through its AND-OR tree to lane 1 of
``rxm_wr`` (register to output, +255.6 ps). Register to register the worst
slack is +487.3 ps, and input to register +349.2 ps. No path runs from an
input to an output. The run on 0a43556 is kept as the unit's figure. Later
commits of the unit add only assertions, which synthesis does not read.

7.5 Units not timed
-------------------

tmb_spec_tx was timed once with narrow ports, on the RTL before its last two
changes (the decision port kept out of the offer pick, and the builder's load
sources chosen by the pick alone). Its worst setup slack at WC was
-4,673 ps, and -4,068 ps register to register, through the 64:1 select of the
session record in the frame builder, whose index has about 15,000 loads and
was buffered by repair_design into a chain of about 30 cells.
``make synth-unit UNIT=tmb_spec_tx`` was run again on the RTL of commit
c9fbc25. Synthesis gave 257,085 instances, the floorplan step took 15 minutes,
and the run stopped in the power grid step (``2_4_floorplan_pdn``) with
PDN-0179, because a channel between the RAM macros on M2 could not be
repaired, after 26 minutes 31 seconds in all. It gave no slack figure.

tmb_spec_tx is now timed submodule by submodule through three wrappers in
``syn/wrap``, each with ``make synth-unit UNIT=<wrapper>`` and one job on a
shared build machine. Each wrapper holds in flops the state that the
submodule reads from the registers of its neighbours, so that a port of the
wrapper is either a port of tmb_spec_tx or a boundary between submodules
with the budget of section 2 (the list of boundaries is in section 8 of the
tmb_spec_tx microarchitecture). ``tmb_spec_ctx_wrap`` holds the contexts with
tmb_spec_sess, tmb_spec_fld (its ports only) and tmb_spec_hdr, because the
contexts meet them through paths inside the unit. ``tmb_spec_tpl_wrap``
holds the template store with the context state in flops and the builder's
slot register. The frame builder is in section 7.10. The runs are listed
below.

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Commit
     - Cells
     - WNS (ps)
     - TNS (ps)
     - reg2reg
     - in2reg
     - reg2out
     - in2out
     - Run time
   * - tmb_spec_tpl_wrap
     - a6fa870
     - 28,845
     - -778.7
     - -102,724.6
     - -778.7
     - +174.7
     - -253.4
     - none
     - 34 min 33 s
   * - tmb_spec_tpl_wrap
     - 94fb281
     - 23,889
     - +128.1
     - 0
     - +521.5
     - +221.8
     - +128.1
     - none
     - 7 min 19 s
   * - tmb_spec_ctx_wrap
     - a6fa870
     - 100,911
     - -2,161.0
     - -807,851.2
     - -310.4
     - -1,429.8
     - -931.6
     - -2,161.0
     - 70 min 13 s
   * - tmb_spec_ctx_wrap
     - 74eaef3
     - 190,141
     - -2,941.3
     - -5,135,490.0
     - -466.0
     - -1,854.4
     - -1,569.3
     - -2,941.3
     - 35 min 48 s

The first run of the template store failed between registers from the
publish scan's chunk index, whose 256 loads in the chunk select were
buffered into a chain of 18 cells, through three chained one's-complement
additions per field sum. In 611b75e the scan shifts the word by one chunk
per cycle and forms each sum in one carry-save tree, with the cycle count of
a publish unchanged. The same run failed from the row select register of
the payload RAM wrapper (tmb_ram_sp) to ``bld_data`` (-253.4 ps), whose
select drives 256 output bits through a chain of 18 buffers. The builder
takes ``bld_data`` into its slot register with no logic in front, so the
second run holds that register in the wrapper. The buffer chain in
tmb_ram_sp is unchanged. The worst path of the second run runs from the host
state register through the copy select to ``adm_fsum`` (+128.1 ps).

The first run of the contexts (a6fa870) had four failing classes, read from
its placed database with OpenSTA. From ``ord_dec`` through the tag compare,
the encoded context and the 4:1 select of its session to the descriptor RAM
address (-2,161.0 ps in2out, about 1,600 ps of logic) and to the registered
read of the mirror copy (-1,429.8 ps). From ``ord_fld`` through the late
check and the abort select to spec_abort (-1,717.9 ps in2out, about
1,160 ps of logic) and on through the builder's ``can_load`` and the pick to
``load_valid`` (-2,136.8 ps in2out). From the session registers of the
contexts through the pick to ``load_valid`` (-931.6 ps reg2out). Between
registers, from ``a1_ctx`` through the old length of a change, the
reservation delta and its 64 per-session adders to ``reserved_q``
(-310.4 ps). In 948bd33 the session of a change is an AND-OR over the open
contexts' tag compares, and the second run holds ``load_valid`` in a flop
that stands for the builder's state register.
The second run of the contexts (74eaef3) is worse in every class, and its
placed design is nearly twice as large (190,141 cells against 100,911). The
per-context session fields make every field of the registered reads of
sess_cfg, mirror and rcv_nxt live, because a new order takes its header
fields from them, so those reads now select about 270 bits from 64 entries
where they selected about 25. Their address, ``q_session``, comes from the
request port or, for a change of template, from the decision port and the
context state, and its buffer chain now sets every failing class: from
``ord_dec`` to ``adm_addr`` (-2,941.3 ps in2out) and to the registered read
of rcv_nxt (-1,854.4 ps in2reg), and from the context state to ``adm_addr``
(-1,569.3 ps reg2out) and to the same read (-466.0 ps reg2reg). The
remaining reg2out and in2out paths run through the pick to the load data,
from the session registers of the contexts (-1,339.5 ps) and from
``pause_prio`` (-2,459.8 ps), whose select fans out to the 235 bits of the
session fields. The per-context copies thus moved the 64:1 select of a new
order's header fields from the builder, where it followed the pick, to
admission cycle 0, where it follows the request port. They remove it for
every queued order.

The third run of the contexts (66893fb) holds the session copies in
register files (``tmb_sess_ram`` with four fakeregfile_64x64 macros inside
the wrapper), reads them for requests only, forms can_load and the grant from
the builder's registered state, selects the late-field deadline bits from
registers and picks by a one-hot vector. Its summary is listed below.

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Commit
     - Cells
     - WNS (ps)
     - TNS (ps)
     - reg2reg
     - in2reg
     - reg2out
     - in2out
     - Run time
   * - tmb_spec_ctx_wrap
     - 66893fb
     - 134,991
     - -1,520.4
     - -1,072,648.1
     - -231.3
     - -803.3
     - -499.9
     - -1,520.4
     - about 2 h 10 min on a machine with a load of about 20

The ten worst paths run from ``pause_prio`` through the pick to ``load``, an
in-to-out path with about 958 ps of logic, of which about 330 ps is the
buffer tree of the one-hot pick over the load select. The worst register
path, read from the resizer report of the run, runs from
``res_add_session`` through the session compares of the 64 reservation
adders to ``reserved_q``. The worst in2reg and reg2out paths were not read.
Two changes were made after this run and have not been timed: the request
session is registered decoded and the rcv_nxt and credit selects moved to
cycle 1, and the reservation adders take the one-hot session of the
admission instead of comparing ``res_add_session``.

tmb_retx_buf and tmb_tcp_state were not timed whole on the current RTL,
because their runs could not have finished in the time available.
tmb_tcp_state was timed by submodule instead, as described at the end of
this section. Their
synthesis cell counts below are from the RTL before the table write-back
change. At that time each had 11,000 to 25,600 input port bits of
per-session tables. OpenSTA makes one tag for every input delay and keeps
tags that differ only in their input delay in one hash bucket, so the first
arrival update grows with the square of the input count. tmb_spec_tx and
tmb_retx_buf spent 17 and 20 minutes in the first timing update of the
floorplan stage and were stopped there. tmb_tcp_state finished the floorplan
stage after about 25 minutes and was stopped in macro placement at
40 minutes, and tmb_host was stopped after synthesis. tmb_retx_buf has
since been timed by submodule (section 7.12).

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells after synthesis
     - Input port bits
   * - tmb_host
     - 113,007
     - 16,959
   * - tmb_retx_buf
     - 127,737
     - 25,580
   * - tmb_spec_tx
     - 167,704
     - 25,647
   * - tmb_tcp_state
     - 196,901
     - 11,336

tmb_tcp_state was timed in three wrappers in ``syn/wrap``, each taken
through ``make synth-unit UNIT=<wrapper>`` as a unit. Each holds in flops the
signals that come from flops of the other submodules, so a path that stays
inside the unit is timed from a register, and the unit's own ports keep
their budget. The wrappers are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Wrapper
     - Contents
   * - tmb_tcp_pipe_wrap
     - tmb_tcp_pipe with tmb_tcp_compare and tmb_tcp_cc, the TCB RAM,
       tmb_tcp_ring, tmb_tcp_retx_req, tmb_tcp_timer_arm and the write-back
       outputs. The stage A context and the TCB read address are registered,
       and the mirror table read by the retransmit request is a flop array
       written one entry per cycle.
   * - tmb_tcp_ctrl_wrap
     - tmb_tcp_ctrl_tx with tmb_tcp_ctrl_build and the receive mirror with
       its control read port. The configuration and mirror reads of the
       selected session, the segment and expiry requests and the write-back
       requests are registered from ports.
   * - tmb_tcp_issue_wrap
     - tmb_tcp_issue with the configuration and mirror tables and their
       issue read ports, the TCB RAM, tmb_tcp_ring and the busy, FIN and
       close flags. On 94d7094 the configuration table was left out to
       shorten the run, so each select line drove the 226 mirror bits and
       not 354.

Paths that leave a submodule combinationally and end in another were
listed from the RTL before the runs. Those that the wrappers time are the
following:

* the event issue (busy lookup, priority and session select) into the table
  read ports, the TCB read address, the busy flags and the stage A
  registers, and ``retx_busy`` of tmb_tcp_ring into the issue of an OPEN
* the control pick into the table read ports, and ``ctrl_ready`` through
  the stage enables of tmb_tcp_ctrl_build into the request flags of
  tmb_tcp_ctrl_tx
* the stage A compares into the fast retransmit request register of
  tmb_tcp_retx_req, and stage B into the first stage of tmb_tcp_cc
* the write-back actions into ``mirror_wr``, ``rx_ctl``, the control
  requests, the timer commands and the retransmit pending flags

The first runs, on 0d15a2c, failed in all three wrappers. The results of
every run at WC are listed below. Run time is the wall-clock time of the
whole target on a shared machine.

.. list-table::
   :header-rows: 1

   * - Wrapper
     - RTL
     - Cells
     - WNS (ps)
     - TNS (ps)
     - reg2reg
     - in2reg
     - reg2out
     - in2out
     - Run time
   * - tmb_tcp_pipe_wrap
     - 0d15a2c
     - 67,902
     - -901.0
     - -76,861.9
     - +181.4
     - -3.3
     - -793.9
     - -901.0
     - 53 min 50 s
   * - tmb_tcp_ctrl_wrap
     - 0d15a2c
     - 62,112
     - -1,769.2
     - -2,318,411.8
     - -948.0
     - -1,522.6
     - -768.4
     - -1,769.2
     - 54 min 7 s
   * - tmb_tcp_issue_wrap
     - 0d15a2c
     - 110,901
     - -2,148.3
     - -490,639.7
     - -660.8
     - -2,148.3
     - +114.9
     - -1,369.7
     - 74 min 28 s
   * - tmb_tcp_pipe_wrap
     - 1206687
     - 67,532
     - -53.1
     - -510.4
     - +283.7
     - -53.1
     - +463.9
     - none
     - 14 min 43 s
   * - tmb_tcp_ctrl_wrap
     - 1206687
     - 56,933
     - -274.4
     - -28,826.3
     - +442.4
     - -274.4
     - +16.9
     - none
     - 13 min 44 s
   * - tmb_tcp_pipe_wrap
     - f63ae4a
     - 67,739
     - +172.4
     - 0
     - +440.9
     - +172.4
     - +299.5
     - none
     - 12 min 42 s
   * - tmb_tcp_ctrl_wrap
     - f63ae4a
     - 56,957
     - -59.3
     - -568.4
     - +426.0
     - +44.7
     - -59.3
     - none
     - 12 min 8 s
   * - tmb_tcp_issue_wrap
     - 94d7094
     - 107,511
     - -562.0
     - -15,477.0
     - +230.0
     - -186.7
     - +68.3
     - -562.0
     - 18 min 40 s
   * - tmb_tcp_issue_wrap
     - cb1a1f6
     - 108,566
     - -172.6
     - -13,075.7
     - +103.1
     - -172.6
     - +99.2
     - none
     - 10 min 54 s
   * - tmb_tcp_ctrl_wrap
     - fecc5bc
     - 57,335
     - +79.3
     - 0
     - +442.8
     - +79.3
     - +423.2
     - none
     - 8 min 12 s

The failing paths of the first runs, and what was changed for each, are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Path on 0d15a2c
     - Change
   * - Every read port of the session tables was a 64:1 select addressed by
       a binary session. repair_design buffered each address bit into a
       chain of about 45 cells (1.9 ns) ahead of the select, behind the
       issue arbitration (-660.8 ps register to register) and behind the
       control pick.
     - The ports are tmb_tcp_table_read, an AND-OR select over the 64
       entries under a one-hot session with a balanced OR tree. The issue
       stage decodes each source's session from its register and selects the
       one-hot vector with the grant, and the control pick is registered with
       a one-hot copy (design review TS-21).
   * - ``retx_pin`` through ``retx_busy`` into the issue of an OPEN and on to
       the table read ports (-2,148.3 ps)
     - ``retx_busy`` counts the pin from its registered copy (TS-22)
   * - ``ctrl_ready`` through the advance chain of the six builder stages to
       their enables and on to the request flags (-1,522.6 ps), and the
       served session's flags, counts and reference read through 64:1
       selects of ``sel_session_q`` (-948.0 ps)
     - Stages 2 to 5 of the builder advance in every cycle, because a frame
       starts only while the stages are empty, and the output register
       reloads on the last beat, which ``ctrl_ready`` always accepts. The
       served session's values are read through the one-hot copy.
   * - ``spec_busy_q`` of the write-back session through the FIN hold into
       every write-back action and the outputs ``rx_ctl`` and ``mirror_wr``
       (-308.7 ps)
     - The hold is decided in stage E from ``spec_busy`` and held in a flop.
       ``spec_busy`` of stage E is the registered copy of the write-back
       cycle, so the decision is unchanged.

Two failures of the first runs belong to the wrappers and not to the unit.
``fast_valid`` (-793.9 ps) and the DELACK arm (-1,769.2 ps) left the first
wrappers as outputs, but they end in registers of tmb_tcp_state, and
``seg_session`` and the write-back requests are flops in the unit. The
later wrappers end and start them in registers as the unit does.

On f63ae4a the pipeline wrapper meets, with +440.9 ps register to register
and +299.5 ps on ``mirror_wr`` and ``rx_ctl``. The control wrapper failed
only on ``ctrl_beat`` (-59.3 ps), whose data went through the 10:1 beat
select from ``beat_q``. Commit fecc5bc selects the next beat one cycle ahead
into a register, so the data leaves from flops and every beat leaves in the
same cycle as before. The control wrapper then meets in every class. Its
worst path runs from the receive mirror write ``rxm_wr``, a port of the
unit, through the read bypass (+79.3 ps).

The issue wrapper on 94d7094 met register to register (+230.0 ps), which
covers the arbitration into the one-hot read port, and passed ``a_ts_en``
and ``a_ws_en`` straight from its inputs to ``a_ctx`` (-562.0 ps, the fixed
cost of a path from an input to an output). With the configuration port in
place (cb1a1f6, the RTL of fecc5bc) it meets register to register
(+103.1 ps) and to its outputs (+99.2 ps). Its only failing paths start at
``mirror_wr`` with the port delay of 1,536 ps and end in the read bypass
(-172.6 ps). In the unit ``mirror_wr`` leaves the write-back flops and
arrives by 674.5 ps, the arrival that gives the pipeline wrapper its
+299.5 ps against the same output budget, which leaves about +689 ps on
these paths. The unit as a whole was not timed, so a path that crosses from one wrapper
into another is timed only up to and from the registers that stand in for
the other side. These are the segment fire of the issue stage into the
control requests, and ``pending`` and ``held`` of the control source, an OR
of flops in the unit, into the issue of an OPEN.

7.6 Layout
----------

The routed results of ``make pnr UNIT=u`` are listed below. Cells count
every leaf instance of the final layout, so tap, fill and hold buffer cells
are included, and nets count the signal nets with at least two pins. The
slack is read with the parasitics that OpenRCX extracted. The run time is
the wall-clock time of the whole target with ``JOBS=2`` on the shared build
machine. tmb_tx_sched was laid out with the constraint and check scripts of
its commit, which did not yet check the port delays.

.. list-table::
   :header-rows: 1

   * - Unit
     - RTL
     - Cells
     - Nets
     - Unrouted
     - DRC
     - Setup WC / BC (ps)
     - Hold WC / BC (ps)
     - Run time
   * - tmb_tag
     - 0d15a2c
     - 4,898
     - 2,267
     - 0
     - 0
     - +416.6 / +722.4
     - +3.9 / +11.3
     - 3 min 49 s
   * - tmb_tx_sched
     - 034c6cc
     - 19,627
     - 9,741
     - 0
     - 0
     - +429.3 / +724.1
     - +17.4 / +10.7
     - 47 min
   * - tmb_mac
     - 0d15a2c
     - 31,759
     - 13,401
     - 0
     - 0
     - +174.3 / +616.7
     - +26.1 / +11.9
     - 42 min

tmb_tag and tmb_mac were run with the flow files of commit 71b7498. Of the
994 port bits of tmb_tag, 269 are timed for both setup and hold and none for
only one of them. The 725 without a timed path are ``rst_n``, 663 bits of
``glb_cfg``, 41 bits of ``in_beat`` and ``in_desc`` and 20 bits of
``out_beat``. An earlier layout of tmb_tag, on the RTL before the table
write-back change, gave 4,909 cells, setup +391.4 ps and hold +5.3 ps at
WC. The first run of that time stopped in clock tree synthesis at the
resizer's buffer limit while fixing hold at the inputs, after which the
minimum port delays and the hold uncertainty were revised to the values of
section 2.

Of the 1,344 port bits of tmb_mac, 508 are timed for both setup and hold and
none for only one of them. The 836 without a timed path are ``rst_n``, 652
bits of ``glb_cfg``, 79 bits of ``tx_beat`` and ``tx_start`` that the unit
does not read, ``tx_valid``, which the unit reads only in its assertions,
and 103 output bits of ``macctl_beat``, ``macctl_desc`` and ``stat_out``.
Hold repair after clock tree synthesis inserted 953 buffers.

The first run of tmb_mac, on the same RTL, did not finish. The detailed
router left two metal spacing violations on M5 at the die edge, between the
``clk`` pin and the pins ``glb_cfg[173]`` and ``glb_cfg[175]`` one track on
either side, and kept them from its 6th to its 19th iteration, after which
the run was stopped at 79 minutes. Clock tree synthesis had given the net
from the ``clk`` pin a non-default rule of double spacing, which the pin
placement does not leave room for. The rule is now turned off (section 5),
and the second run routed without a violation.

tmb_timer (26,529 cells after synthesis, 5 RAM macros) was started with
``make pnr UNIT=tmb_timer`` on commit 0d15a2c and stopped 30 minutes after its start, in
the detailed router, because it could not have finished in the time that
remained. It had passed floorplan, power grid, placement and clock tree
synthesis (804 hold buffers), and global routing ended with no overflow on
31,098 cells. The router's first pass left 11,424 violations, against 2,869
in tmb_mac, and its later iterations were not reached. The other units are
past 40,000 cells after synthesis or after ``repair_design`` and were not
laid out (``doc/known_issues.rst``).

7.7 Synthesis
-------------

The synthesis figures below were measured with the synthesis step of
``make synth`` on the RTL of commit 85236bc. Each unit was taken through the
flow call of its unit run as far as the Yosys netlist (``1_2_yosys.v``), with
the settings of ``syn/config.mk``, three units at a time on a shared 8-core
machine. The cell count is the number of leaf cells
in the unit's whole hierarchy in ``synth_stat.txt``, RAM macros included, and
the area includes the macros. Run time is the wall-clock time of the Yosys
synthesis step, which depends on the load of the machine, so its CPU time is
also given. The elaboration step before it took under 15 seconds per unit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Macros
     - Macro area (um2)
     - Run time (min:s)
     - CPU time (s)
     - Peak memory (MB)
   * - tmb_tag
     - 1,558
     - 207.0
     - 0
     - 0.0
     - 0:07
     - 4
     - 161
   * - tmb_tx_sched
     - 6,300
     - 836.2
     - 0
     - 0.0
     - 0:16
     - 13
     - 173
   * - tmb_mac
     - 11,167
     - 1,635.0
     - 0
     - 0.0
     - 0:44
     - 33
     - 192
   * - tmb_ctl_proto
     - 31,671
     - 4,937.3
     - 2
     - 550.4
     - 1:02
     - 55
     - 204
   * - tmb_timer
     - 26,529
     - 5,083.2
     - 5
     - 1,146.6
     - 1:53
     - 79
     - 273
   * - tmb_rx_parse
     - 53,852
     - 11,016.7
     - 1
     - 2,751.9
     - 3:08
     - 125
     - 474
   * - tmb_tcp_rx
     - 61,030
     - 13,252.7
     - 2
     - 5,503.8
     - 2:54
     - 84
     - 258
   * - tmb_host
     - 123,070
     - 18,012.7
     - 8
     - 2,201.5
     - 5:20
     - 196
     - 429
   * - tmb_retx_buf
     - 213,688
     - 114,591.1
     - 32
     - 88,060.3
     - 9:48
     - 233
     - 534
   * - tmb_spec_tx
     - 281,670
     - 51,016.3
     - 6
     - 16,511.3
     - 16:41
     - 477
     - 756
   * - tmb_tcp_state
     - 318,846
     - 42,702.7
     - 8
     - 1,834.6
     - 17:17
     - 486
     - 789

The top-level glue (the reset synchronizer and the OR of the statistics
events) has 124 cells and 11.4 um2. The eleven units and the glue add up to
1,129,505 cells and 263,302 um2, of which 118,560 um2 is the area of the 64
RAM macros. On the RTL before the table write-back change the same sum was
769,694 cells and 213,001 um2.

The full-size synthesis of tmb_top in one run (``synth-top``) gave 1,133,840
cells and 263,495 um2, the 64 macros included, which is within 0.1% of the
sum above. It took 32:21 (1,946 s of CPU time) with a peak of 2.7 GB. A first
run had been stopped after 9 minutes to free memory for the gate-level test,
and the figures are from the second run. The unit timing runs and the
top-level timing of section 4 were not started on this RTL, for lack of time,
so the timing figures of sections 7.1 to 7.6 are from the commits named there. The glue step failed on this RTL as first written, because of the
black-box restriction described in section 4, and was run after the change
described there.

7.8 Gate-level test
-------------------

``make gate`` was run on the netlists of section 7.7 (commit 85236bc), with
the glue netlist from the glue step as changed in section 4. It passed all
140 checks. Every control output and the XGMII TX outputs were known and at
their reset values in reset and stayed known for the 64 cycles after the
release, and the ID register read as 0x544D0100. The run and its resources
are listed below.

.. list-table::
   :header-rows: 1

   * - Step
     - Run time (min:s)
     - Peak memory (GB)
   * - Icarus compile of 1,129,505 cells
     - 2:48
     - 14.2
   * - Simulation (192 ns)
     - 2:20
     - 5.3
   * - ``make gate`` in all
     - 5:08
     - 14.2

7.9 Paths between units
-----------------------

The top-level run of section 4 was made on the RTL before the table
write-back change and has not been repeated on the current RTL. It used the
models of tmb_tag, tmb_tx_sched, tmb_mac, tmb_ctl_proto, tmb_timer and
tmb_rx_parse, with the other five units as black boxes. Its worst setup slack
at WC was +839.6 ps (XGMII TX outputs of tmb_mac), and the worst path between
two units had +1,159.4 ps (``arp_desc`` of tmb_ctl_proto through the
scheduler's ``arp_ready`` and back). Paths through the black boxes were not
timed.

7.10 Frame builder of tmb_spec_tx
---------------------------------

tmb_spec_build was timed inside ``syn/wrap/tmb_spec_build_wrap.sv`` with
``make synth-unit UNIT=tmb_spec_build_wrap``. Up to dc282a5 the wrapper held
the session copies (sess_cfg, mirror, rcv_nxt) and the late-field registers
(fld_arrived, fld_value, delta_acc) in flops written one entry per cycle, as
tmb_spec_tx holds them, and took every other port of the builder to its own
ports. From 74f1b22 on the builder reads no session copy, and the wrapper
holds the late-field registers and the pending field in flops, as
tmb_spec_fld holds them. The bare builder has about 22,000 input bits. Its run
(``make synth-unit UNIT=tmb_spec_build`` on commit 5eed3cf) synthesized to
59,794 cells and was stopped after 20 minutes in the first timing update of
the floorplan step, for the reason given in section 7.5.

The builder was timed on the RTL before and after its header beats were
moved onto the functions of ``tmb_hdr_pkg``. The results at WC are listed
below. The builder column is the cell count of the builder alone after
synthesis, and the wrapper's tables take a further 74,460 cells.

.. list-table::
   :header-rows: 1

   * - RTL
     - Builder cells
     - Cells
     - WNS (ps)
     - TNS (ps)
     - reg2reg
     - in2reg
     - reg2out
     - in2out
   * - 5eed3cf (header in the builder)
     - 59,772
     - 117,588
     - -1,935.8
     - -381,377.9
     - +569.9
     - -1,514.3
     - -711.0
     - -1,935.8
   * - dc282a5 (header on tmb_hdr_pkg)
     - 59,653
     - 117,514
     - -1,906.4
     - -291,029.2
     - +608.0
     - -1,566.5
     - -875.4
     - -1,906.4
   * - dc282a5 with a registered next-beat index
     - 59,573
     - 117,372
     - -1,933.1
     - -405,040.2
     - +588.5
     - -1,405.9
     - -906.5
     - -1,933.1

The worst path of each class was read from the two placed databases with
OpenSTA and is listed below. The last row is the worst path from a register
into the next-beat register (``pre_q``), which holds the header select.

.. list-table::
   :header-rows: 1
   :widths: 12 52 18 18

   * - Class
     - Path
     - 5eed3cf (ps)
     - dc282a5 (ps)
   * - in2out
     - ``pend_ctx`` through the context compare and the patch tree to
       ``spec_beat.patch``
     - -1,935.8
     - -1,906.4
   * - in2reg
     - ``load.session`` through the 64:1 select of the session copy to
       ``peer_mac_q`` and beat 0 in ``pre_q``
     - -1,514.3
     - -1,566.5
   * - reg2out
     - ``desc_q.comp_mode`` (5eed3cf) or ``ctx_q`` (dc282a5) through the
       patch tree to ``spec_beat.patch``
     - -711.0
     - -875.4
   * - reg2reg
     - Into ``base_q`` (5eed3cf) or the ``cap`` data (dc282a5)
     - +569.9
     - +608.0
   * - reg2reg into ``pre_q``
     - ``cnt_q`` through the beat index, the header select and the lane
       select
     - +1,199.5
     - +990.9

The failing classes run through two port paths that the header change does
not alter. The patch path crosses the unit budget by design (section 8 of
the tmb_spec_tx microarchitecture). The load select starts at
``load.session``, which tmb_spec_pick selects from the context registers by
the pick. This run charges that port 1,536 ps instead, and the path from the
pick is timed only in a run of the whole of tmb_spec_tx. Their slack moved with the buffer chains that
``repair_design`` placed on the fanout of ``load.session`` (28 buffers in
the dc282a5 run) and of ``ctx_q`` (12 buffers). The header select lost
208.6 ps, most of it in a chain of 13 buffers on ``cnt_q[0]``, which now
drives the beat index of ``hdr_beat`` over all 64 lanes, and it keeps
+990.9 ps.

A second arrangement kept the index of the next beat in its own register,
loaded with 1 and advanced with ``cnt_q``, so that the beat index of the
header select needs no incrementer and ``cnt_q`` loses those loads. It gave
+1,126.1 ps into ``pre_q`` but a WNS 26.7 ps worse, on the patch path, whose
logic it does not change. The in2out patch path has the same logic in all
three runs and read -1,906.4 to -1,935.8 ps, so differences of that size
between these runs come from placement and buffering rather than from the
logic of the path. The committed builder
is the dc282a5 arrangement, which has the best WNS of the three.

The paths of dc282a5 that leave the builder for another submodule, or enter
it from one, were then followed through the RTL of tmb_spec_tx. A path from
an input straight to an output starts at -562 ps here, so the in2out path
had about 1,344 ps of logic: the compare of ``pend_ctx`` with ``ctx_q``, the
gating of the 80 pending terms, the inversion of compensation mode, the
six-term tree, the end-around-carry adder, the 0xFFFF test, the byte swap
and the lane select. In tmb_spec_tx it starts at the pending register of
tmb_spec_fld. The in2reg path had about 2,540 ps after the port, most of it
in the buffer chains of the 64:1 selects by ``load.session``, which in
tmb_spec_tx follows the pick of tmb_spec_pick. The reg2out path from
``ctx_q`` (about 1,850 ps) was the same patch tree behind the 12-buffer
chain of ``ctx_q``, whose loads are the 32:1 select of the field registers.

The changes made, in order, are listed below. None of them moves a cycle at
a port of tmb_spec_tx.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - RTL
     - Change
   * - c9f60b3
     - Session fields per context (tmb_spec_hdr), so the builder takes its
       header fields from the load and selects nothing by session. Frame
       registers loaded whenever the builder is free, so load_valid reaches
       only the state registers. One patch tree per checksum mode, selected
       after the trees. The wrapper holds the pending field in flops, as
       tmb_spec_fld does, and brings the patch out on ``spec_patch``
       (section 2)
   * - 1b88f08
     - Field bytes of the next beat selected from the field registers when
       the beat is built, and replaced at the output by the pending field
   * - 94fb281
     - ts_now registered in O+1 and the timestamp offset added in O+2
   * - 74eaef3
     - Patch lanes of the next beat decoded when it is built

Each run below is ``make synth-unit UNIT=tmb_spec_build_wrap`` with one job
on a shared build machine, on the commit given, whose builder RTL is the
one named in the table above. The builder column is the cell count of the
builder alone after synthesis.

.. list-table::
   :header-rows: 1

   * - Commit
     - Builder RTL
     - Builder cells
     - Cells
     - WNS (ps)
     - TNS (ps)
     - reg2reg
     - in2reg
     - reg2out
     - in2out
     - Run time
   * - 74f1b22
     - c9f60b3
     - 26,835
     - 35,324
     - -1,014.5
     - -61,468.2
     - +113.2
     - -175.8
     - -1,014.5
     - -779.5
     - 18 min 52 s
   * - 94fb281
     - 94fb281
     - 29,062
     - 38,014
     - -863.7
     - -1,860.8
     - +216.8
     - +72.7
     - -164.4
     - -863.7
     - 6 min 58 s
   * - 74eaef3
     - 74eaef3
     - 29,404
     - 38,371
     - -813.6
     - -1,590.1
     - +475.9
     - +109.9
     - +60.6
     - -813.6
     - 7 min 11 s

A run on 1b88f08 was stopped by mistake during placement and gave no
figure. The worst paths of the 74f1b22 run were read from its placed
database with OpenSTA. The reg2out path ran from ``ctx_q`` through the
32:1 select of the field registers to ``spec_beat.data`` (-1,014.5 ps), the
in2reg path from ``ts_now`` through the 32-bit timestamp adder (-175.8 ps),
and the in2out paths from ``abort_ctx`` to ``can_load`` (-779.5 ps) and from
``spec_ready`` to ``grant_valid`` (-701.0 ps).
On 94fb281 the checksum patch met its budget with +247.1 ps (from the
pending words to ``spec_patch``), the load data entered the frame registers
with +451.7 ps and ``bind_seq`` the header register with +611.2 ps, and the
worst register-to-output path ran from ``cnt_q`` to the patch lanes
(-164.4 ps), which 74eaef3 decodes a beat ahead.

On 74eaef3 every class of the builder meets except in2out, whose two paths
pass through the builder without a register: ``abort_ctx`` to ``can_load``
(-813.6 ps) and ``spec_ready`` to ``grant_valid`` (-776.5 ps), about 250 ps
of logic each. In tmb_spec_tx they continue into tmb_spec_pick and the
context registers, and the context wrapper times them whole, with
``can_load`` and the grant formed from flops as the builder forms them. The
worst in2reg path (+109.9 ps) runs from the wrapper's own write port of the
field registers, and the worst reg2out path from ``cnt_q`` to ``bld_addr``
(+60.6 ps) enters the template RAM, whose address has +221.8 ps in the
template store's run.

7.11 tmb_host
-------------

tmb_host was timed after ARP resolution was added (commit 80fe3bc), at
137,631 cells and a worst setup slack of -1,686.2 ps at WC (TNS
-2,364,182.6 ps). Its worst paths ran from ``paddr`` through the register
read select to the response flops (-1,686.2 ps), from the session
configuration table through its 64:1 select to ``scfg_wr`` (-1,388.0 ps,
register to output), and through the same select into the table's
registered read port (-147.1 ps). The APB transfer is now registered in its
setup cycle and every select starts from flops, which adds the wait states
of interface section 6.1. Each configuration write reads its record through
a registered read port and merges a field mask in the last access cycle, and
tmb_host_arp takes the record of an open from the table's APB read port
instead of its own 64:1 select.

The unit was run twice with ``make synth-unit UNIT=tmb_host`` and two jobs on
a shared build machine. The first run, on commit 11d295c with only the APB
and write-back change, left paths from ``htx_tkeep`` through the byte count
and length check to the push of the frame info FIFO (-626.4 ps) and from the
session bits of the registered request, whose fanout tree feeds the table
selects, to ``mir_rd_session`` (-396.3 ps). A report of every failing
endpoint of the same placement, run with OpenSTA outside the make target,
also showed ``raw_rx`` to the receive info FIFO (-179.5 ps), the 2:1 select
of the merged record to ``scfg_wr`` (-169.6 ps), ``sess_state`` through the
idle select to the APB state (-11.2 ps) and the ARP results to the
per-session link state (-27.5 ps). The second run, on commit 0a87c92, has registered
inputs on both host FIFOs, registered ARP results and events and CLOSED
states, the mask merge through one write read port and own flops for the
mirror read sessions, and meets timing. The two runs are listed below.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells after synthesis
     - Cells
     - WNS (ps)
     - TNS (ps)
     - reg2reg
     - in2reg
     - reg2out
     - Run time
   * - 11d295c
     - 113,385
     - 121,870
     - -626.4
     - -1,114,395.0
     - +57.4
     - -626.4
     - -396.3
     - 50 min 4 s
   * - 0a87c92
     - 115,301
     - 129,812
     - +38.7
     - 0
     - +170.2
     - +71.6
     - +38.7
     - 33 min 43 s

On 0a87c92 the worst paths run from the ``glb_cfg`` flops to their output
ports (+38.7 ps, 2,048 ps output delay), from ``sess_ev`` into the session
event queue (+71.6 ps) and between registers (+170.2 ps). No path runs from
an input to an output.

7.12 tmb_retx_buf
-----------------

tmb_retx_buf (213,688 cells after synthesis on 85236bc, with 32 RAM macros)
was timed by submodule, through wrappers in ``syn/wrap`` and ``make
synth-unit UNIT=<wrapper>``. The RAM macros stay outside every wrapper. Their
read data enters through flops, and the bank enables, addresses and write
data end in flops. The session table reads and the capture busy flags, which
come from flops in the unit, come from flops in the wrappers too.

The paths between the submodules were read from the RTL and are listed
below.

.. list-table::
   :header-rows: 1
   :widths: 18 18 34 30

   * - From
     - To
     - Signals
     - Start in the driver
   * - tmb_retx_builder
     - tmb_retx_reader
     - ``range_start``, ``range``, ``range_clear``, ``range_trim``,
       ``hdr_sum``
     - Flops
   * - tmb_retx_builder
     - tmb_retx_reader
     - ``pop``
     - ``retx_ready``, ``offer_ok``, the compare of the pinned snd_una and
       the beat counters
   * - tmb_retx_reader
     - tmb_retx_builder
     - ``offer_ok``
     - Capture busy flags, pass counters and FIFO fill
   * - tmb_retx_reader
     - tmb_retx_builder
     - ``head_word``, ``next_word``
     - 4:1 select of the prefetch FIFO by ``rd_ptr``
   * - tmb_retx_reader
     - tmb_retx_builder
     - ``sum_fold``, ``sum_settled``, ``fifo_count``
     - Flops
   * - tmb_retx_reader
     - Banks
     - ``rd_en``, ``rd_addr``
     - Pass counters and capture busy flags, then the port select of
       tmb_retx_bank and the row enable of tmb_ram_sp
   * - tmb_retx_capture
     - Banks, tmb_retx_reader
     - ``bank_en`` (the reader's ``cap_busy``), ``bank_we``,
       ``bank_addr``, ``bank_wdata``
     - Decode of the C0 and C2 stage flops
   * - Banks
     - tmb_retx_reader, tmb_retx_capture
     - ``bank_rdata``
     - Macro output (218 ps after the clock at WC), then the row select of
       tmb_ram_sp
   * - Session table copies
     - tmb_retx_builder
     - ``req_cfg``, ``req_mir``, ``req_rcv_nxt``, ``pin_mir``
     - Registered read ports
   * - Unit port, tmb_retx_builder
     - Session table copies
     - ``req.session``, ``pin.session``
     - Request register of tmb_tcp_state, pin flop

``offer_ok`` and ``pop`` run from the reader to the builder and back in one
cycle, so the two submodules are timed together in ``tmb_retx_send_wrap``.
The wrappers of each alone (``tmb_retx_builder_wrap``,
``tmb_retx_reader_wrap``) were run first. They charge the paths between the
two the port budget of section 2 on both sides, which the path from
``offer_ok`` to ``pop`` cannot meet as an input-to-output path.

The runs are listed below. The RTL of the retransmit buffer was that of
0d15a2c in the first two rows.

.. list-table::
   :header-rows: 1

   * - Wrapper
     - RTL
     - Cells after synthesis
     - Cells
     - WNS (ps)
     - TNS (ps)
     - reg2reg
     - in2reg
     - reg2out
     - in2out
     - Run time
   * - tmb_retx_builder_wrap
     - d9e3315
     - 11,461
     - 12,805
     - -1,189.7
     - -1,369.8
     - +1,067.4
     - -79.8
     - -354.1
     - -1,189.7
     - 7 min 37 s
   * - tmb_retx_builder_wrap
     - 654ec68
     - 11,511
     - 12,852
     - -1,098.4
     - -1,098.4
     - +1,116.2
     - +283.0
     - -193.1
     - -1,098.4
     - 7 min 28 s
   * - tmb_retx_reader_wrap
     - d9e3315
     - 55,694
     - 58,781
     - -350.2
     - -17,565.8
     - +186.9
     - +676.6
     - -350.2
     - none
     - 25 min 20 s
   * - tmb_retx_send_wrap
     - d24bccc
     - 67,623
     - 70,352
     - +8.9
     - 0
     - +370.3
     - +8.9
     - +549.1
     - none
     - 34 min 7 s
   * - tmb_retx_send_wrap
     - 654ec68
     - 67,210
     - 70,018
     - +124.6
     - 0
     - +479.1
     - +124.6
     - +629.8
     - none
     - 37 min 50 s
   * - tmb_retx_capture_wrap
     - 1f79c45
     - 19,642
     - 23,848
     - +551.2
     - 0
     - +1,240.9
     - +551.2
     - +820.4
     - none
     - 12 min 48 s
   * - tmb_retx_tables_wrap
     - 8296ab1
     - 132,428
     - 143,715
     - -1,347.5
     - -197,657.0
     - +616.6
     - -1,347.5
     - +658.2
     - none
     - 57 min 29 s

The wrappers of the reader and the builder alone failed only on the paths
between the two and on the request port. In ``tmb_retx_builder_wrap``,
``offer_ok`` to ``pop`` (-1,189.7 ps, input to output) and the compare of
the pinned snd_una with the range end through the offer to ``pop``
(-354.1 ps, register to output) run into the reader's FIFO pointers in the
unit. The second run of this wrapper, on 654ec68, fails on the same two
paths only. In ``tmb_retx_reader_wrap``, ``rd_ptr`` through the 4:1 select of the
prefetch FIFO to ``head_word`` and ``next_word`` failed by 350.2 ps, of
which about 1,050 ps was a chain of 30 buffers that ``repair_design``
placed on ``rd_ptr[0]``, and the offer path reached ``offer_ok`` at
1,143.5 ps (-169.5 ps against the port budget). In ``tmb_retx_send_wrap``
on 654ec68 these paths end in flops. The worst paths into the FIFO pointers
and fill (+479.1 ps, from the second pass word through the offer and
``pop``) and into the beat register (+508.7 ps, from ``retx_ready``) meet.

The one failing path inside a submodule ran from the request port through
the 32-bit add of the range end ``seq + len`` into ``rq_end`` (-79.8 ps).
In d24bccc the add was split at the ring size into a 13-bit add and a carry
select of the incremented upper bits (+8.9 ps). In 654ec68 the low sum, its
carry and the incremented upper bits are registered, and the select is made
in R1, where the paths from the end register keep +1,024.1 ps. The worst
path then runs from ``req_valid`` into the range register of the early
first pass (+124.6 ps). Neither step changes a cycle. The one-stage sum of
the eight bank sums keeps +986.2 ps and the folded payload sum +1,190.5 ps.

The builder of each of these commits, and of the clean-ups of the same
series (one function for the word count and last byte mask of a range, the
header and timestamp option placed by ``hdr_place_ts``, and the header
lengths, flags and option sum taken from ``tmb_hdr_pkg`` in ba74639), was
proved equivalent to the builder of 0d15a2c with Yosys (``equiv_make``,
``equiv_simple -seq 3`` and ``equiv_induct -seq 3``, all 1,640 equivalence
cells proven). A copy with one header byte changed was reported unproven by
the same script.

The wrappers leave the RAM macros, the port select of tmb_retx_bank and
the row logic of tmb_ram_sp out of the bank paths, and the margins below
were read from the runs rather than timed. In the send run on 654ec68 the
read addresses reach their flops at 1,063 ps (+1,420.0 ps), before the port
select, the row enable and the macro's setup time of 50 ps. Read data leaves
its flops 114 ps after the clock, where the macro output follows the clock
by 218 ps and the row select of tmb_ram_sp comes after it, and its worst
path keeps +2,053.4 ps. In the capture run the write data reach their flops
with +1,754.6 ps and the read data of the merge keep +2,119.7 ps.

The session table copies do not meet timing. Their read ports for the
request are addressed from ``req.session`` in the request cycle, and
``repair_design`` buffered ``req_session[0]``, which selects among 64
records of 302 bits, into a chain of 29 buffers of about 2,000 ps, ahead of
about 270 ps of select logic (-1,347.5 ps into the configuration read
register). The port of the pinned session, addressed from a flop, meets
(+616.6 ps). The request is driven from the request register of
tmb_tcp_state, so a budget like that of ``glb_cfg`` would give the path
1,024 ps more, which still leaves about -320 ps. Reading the records a cycle
later would delay the clip, the header sums and so the offer of a short
range by one cycle, and with it the fast retransmit (30 cycles for a
512-byte range, ``tcp_fast_retransmit``), so it was not done. Only the
clip needs its fields (snd_una, snd_max and ts_ok, 65 bits) in the cycle
after the request. The other 237 bits could be selected in that cycle by
the registered session, without the write bypass, so that they still hold
the values of that cycle and every frame stays the same. That would leave
about a fifth of the loads on ``req.session``. It was neither made nor
timed. The table run was made once.
