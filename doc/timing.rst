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
     - Full-size synthesis of tmb_top, ``synth-unit`` for every unit (as
       many at once as ``JOBS``, one core each), then the top-level run of
       section 4, which runs even when a unit fails. The target fails if any
       unit or the top-level run fails
   * - ``make synth-unit UNIT=u``
     - Synthesis, floorplan, global placement and ``repair_design`` (flow
       step 3_4_place_resized) of one unit, then setup timing at the slow
       corner
   * - ``make pnr``
     - Stock flow to the final layout of every unit, smallest first, each at
       its layout size (below). The target fails if any unit fails
   * - ``make pnr UNIT=u``
     - The same for one unit
   * - ``make gate``
     - Synthesis of tmb_top at 8 sessions, one top-level test of the C++
       testbench on its netlist in Verilator, and the reset from X in Icarus

The design is far past the 40,000 cells that the requirements allow to be
laid out whole, so ``make pnr`` lays out each unit on its own. The four units
of fewer than 40,000 cells at full size (tmb_tag, tmb_tx_sched, tmb_mac and
tmb_timer) are laid out at 64 sessions. The other seven (tmb_ctl_proto,
tmb_rx_parse, tmb_tcp_rx, tmb_host, tmb_retx_buf, tmb_spec_tx and
tmb_tcp_state) are laid out at the reduced size of 8 sessions, in
``build/pnr_s8``. ``syn/Makefile`` lists the two groups.

The reduced size is built from the same configuration and constraint file.
``syn/config.mk`` adds ``-D TMB_SESSIONS=8`` to the flow's ``VERILOG_DEFINES``,
and the per-session tables, the CAM and the session bitmaps of the timer
wheel follow the define. A per-session table keeps the RAM macro of its
full-size depth (``FULL_DEPTH`` of ``tmb_ram_1r1w``), with its upper words
unused, so the reduced layouts carry the macros of the full design rather
than their tables in flops. A RAM of ``tmb_ram_sp`` whose depth follows the
define and whose reduced contents exceed the 4,096 bits the flow accepts in
flops takes one macro with its upper words unused. ``SESSIONS=8`` on the command line of ``make
synth``, ``make synth-unit`` or ``make pnr`` builds every unit at the reduced
size, in its own build folder (``build/syn_s8``, ``build/pnr_s8``).

Every target ends in a check script that reads the flow's reports. A missing
report, a missing section or a line it cannot parse fails the target. So does
negative slack, and in a layout an unrouted net, a router DRC or antenna
violation, or a slew, capacitance or fanout violation.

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
     - 30 ps
     - Fastest clock-to-output of the ASAP7 flops (32 ps, DFFHQNx1 at BC
       with the smallest slew and load of its table), after the clock
       arrives at the driving flop
   * - Output delay, minimum
     - -30 ps
     - Each output holds its value as long as the receiving unit assumes
   * - ``glb_cfg`` input delay, maximum
     - 512 ps
     - Driven straight from the configuration flops of tmb_host, so only
       clock-to-output and wiring (20% of the period) are spent outside
   * - ``glb_cfg`` output delay of tmb_host, maximum
     - 2048 ps
     - The matching 80% of the period, so the budget is checked at the driver
   * - ``ord_dec`` input delay, maximum
     - 512 ps
     - A decision reaches the XGMII TX register in the next beat. That path
       takes about 1,080 ps at the slow corner (tag compare and one-hot
       300 ps, top wiring 200 ps, AND-OR, /E/ select and enables of tmb_mac
       500 ps, setup and uncertainty 80 ps), more than the 1,024 ps that a
       60% input delay leaves, so the strategy logic drives the decision port
       from flops. tmb_spec_tx has 20% of the period for the tag compare to
       ``spec_abort`` and ``spec_commit``, whose output delay stays at 60%.
       The path is timed end to end by the ``make synth`` glue step
   * - ``rst_n``
     - False path
     - Asserted asynchronously. At the top it is released through the reset
       synchronizer, and in a unit it is that synchronizer's output. It
       carries the input delays of the data inputs, which have no effect

The port delays are given relative to the ideal clock edge, which is where
every flop is clocked until the clock tree is built. After clock tree
synthesis the flow propagates the clock, but OpenSTA still starts an input
path at the ideal edge plus the input delay, while the capturing flop is
clocked at the insertion delay of the tree. With the earlier minimum of 80 ps
a hold check at WC in tmb_tag compared an input arriving 80 ps after the edge
with a flop clocked at 125 ps, so nearly every input that enters a flop
needed hold buffers. A unit on the same tree launches at its own leaf, so
``syn/cts_repair.tcl`` measures the clock arrival at every flop of the unit
after the tree is built and sets both minimum delays again, relative to the
flop clock pin with the earliest arrival (``-reference_pin``), before the
hold repair. RAM macros are left out, because their clock-to-output is far
slower than a flop's and the tree clocks them ahead of the flops (by 35 ps
at BC in tmb_rx_parse at 8 sessions). OpenSTA then adds that pin's arrival at each corner (61.7 ps at BC
and 114.7 ps at WC in tmb_tag after clock tree synthesis). It keeps one
reference pin per port and clock, so the maximum delays are measured from
the same leaf. The budget of a path between units is then split as with the
ideal clock, because the driving and the receiving unit both count from a
leaf of the tree. Skew between the earliest leaf of a unit and a
neighbour's leaf is covered by the clock uncertainty. The delays are written
with the reference pin into the constraints of every later step.

The release of the synchronized reset into the flops of the units is a
recovery path through the reset tree of the whole design. It is not timed by
the unit runs.

3 Unit timing
=============

Each unit is taken through synthesis, floorplan, global placement and the
resizer's ``repair_design``, so that high-fanout nets are buffered before
slack is read. The run leaves out the setup repair of the floorplan stage and
routability-driven placement, to save run time. Global placement is
timing-driven, as in the layout. Placement that ignores timing spread the
high-fanout selects of tmb_tcp_rx over the die, so that repair_design put
chains of up to 20 buffers on them, and the worst slack of the unit moved
between -206.1 ps and -1,162.2 ps with small changes of its netlist. On the
RTL that read -1,162.2 ps, timing-driven placement gives +263.7 ps. Slack is read with placement parasitics and an ideal clock, at the slow
corner, and split into four path classes by where the path starts and ends
(register or port). ``syn/unit_timing.tcl`` writes the summary and
``scripts/timing_report.py`` checks it. The summary is written before the
unit's timing model, which is characterized one input port at a time and
takes several minutes on the units with tens of thousands of input bits.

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
reads the routed database with ``syn/pnr_timing.tcl``.
``scripts/pnr_report.py`` reads its summary and the flow's reports, and the
layout passes only if every check below passes. A missing report or section,
a line of a read section that the script cannot parse, or a count that
disagrees with its list fails the layout as well.

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - Check
     - Source
     - Pass
   * - Routing
     - Signal nets of ``6_final.odb`` (``pnr_timing.tcl``)
     - Every net with two pins or more has wires
   * - Router DRC
     - ``5_route_drc.rpt``
     - No violation listed
   * - Antenna
     - ``drt_antennas.log`` and the ANT-0001 and ANT-0002 counts of the
       last antenna check in ``5_2_route.log``
     - No net or pin violation, and no net listed
   * - Slew, capacitance, fanout
     - Sections of ``6_finish.rpt`` written by the final step
       (violation count, worst slack and limit of each, and the violator
       list of ``report_check_types``)
     - No violation counted or listed, and no negative slack
   * - Setup and hold
     - ``pnr_timing.tcl`` with the parasitics that OpenRCX extracted in the
       final step
     - No negative slack at WC or BC. Slack from global routing estimates
       fails
   * - Port delays
     - ``pnr_timing.tcl``
     - Every timed port has both a minimum and a maximum delay

The antenna check of the flow runs after detailed routing, and the final
step adds only fill cells. The ASAP7 libraries and the constraints set no
fanout limit, so the fanout check has no limit to compare against, and the
script prints ``none`` as its limit. For slew and capacitance it prints the
limit at the pin with the least margin.

Timing repair after clock tree synthesis runs from ``syn/cts_repair.tcl``.
It first sets the minimum port delays from the clock tree (section 2), then
runs the flow's repair with a buffer allowance of 50% of the unit's
instances instead of the resizer's 20%. Before the port delays were taken
from the tree, an input that enters a flop directly needed a chain of hold
buffers, and tmb_tcp_rx at 8 sessions needed 9,092 of them, more than the
default allowance (RSZ-0060). The script prints the reference pin and its
clock arrival in the log of step ``4_1_cts``. ``pnr_timing.tcl`` counts the
hold buffers of the final layout by the resizer's instance names
(``hold1``, ``hold2`` and so on).

Clock tree synthesis runs with the flow's arguments and without a
non-default rule on the clock root (``CTS_ARGS`` in ``syn/config.mk``). That
rule doubles the spacing of the net from the ``clk`` pin to the first clock
buffer, and the pins are placed one track apart to fit the wide ports on the
die edge, so the router cannot leave the pin without a spacing violation
against the neighbouring pins.

Hold is repaired to a margin of 20 ps (``HOLD_SLACK_MARGIN`` in
``syn/config.mk``), after the clock tree and again after global routing. The
repair works on estimated parasitics, and the parasitics that OpenRCX
extracts from the routed layout take a few ps of hold slack at BC from paths
that the estimate left just positive. Without the margin, tmb_timer,
tmb_rx_parse and tmb_tcp_rx failed hold at BC by 2.7, 2.5 and 5.9 ps. The
margin only makes the repair insert more hold buffers. The checks are not
changed and still pass at zero.

The same run checks the port delays on the routed database. Each input is
searched for a setup and a hold path starting at it, and each output for
paths ending at it. A port that has one but not the other lacks a minimum or
a maximum delay, and fails the layout. A port with neither drives or loads
no timed logic. Such ports are unused inputs, outputs tied to a constant,
and ``rst_n``, and their number is printed.

6 Gate-level test
=================

The full-size netlist (over a million cells) does not fit in the memory of
the build machines for a simulation that runs a test, so the gate-level test
runs the netlist of the reduced build. ``make gate`` starts from an empty
``build/gate`` and runs the steps below in order. It fails when a step cannot
run, when its output file is missing or when its check does not pass, and it
ends by printing the cell count, the test results and the run time of every
step (``build/gate/times.txt``).

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Step
     - Run
   * - Synthesis
     - The synthesis step of ``make synth`` on tmb_top with ``SESSIONS=8``,
       to the Yosys netlist ``1_2_yosys.v``
   * - Flatten
     - ``scripts/gate_flatten.tcl`` in Yosys maps every standard cell of the
       netlist to gates and flops by its function in the ASAP7 RVT Liberty
       files of the synthesis corner, flattens the hierarchy and writes plain
       Verilog. The macros stay instances
   * - Top-level test
     - The C++ testbench of ``dv/tb``, unchanged, built in Verilator over the
       flattened netlist and the macro models under ``rtl/macros``, and run
       on the tests of ``dv/gate/tests.list``
   * - Reset from X
     - ``dv/gate/tmb_gate_tb.sv`` with the netlist as synthesized and the
       ASAP7 RVT cell models, sequential ones included, in Icarus

Verilator is given gates rather than the PDK cell models for two reasons.
Hundreds of thousands of small cell instances keep Verilator in its own
inlining passes for longer than a session, and the PDK's sequential cells
are built from UDP tables fed by the delayed nets of their timing checks,
which Verilator leaves undriven. The Liberty function of a flop gives its
inverted output (``QN`` of DFFHQN) and its asynchronous clear and preset
(``SETN`` clears ``QN`` and ``RESETN`` presets it in DFFASRHQN). The flatten
step folds tie cells and the unused set or reset pins into constants and
merges identical gates. It never merges two flops, and it removes a flop only
when its output drives nothing once the hierarchy is flattened, so such a
flop cannot be seen at a port. It fails when a cell is left that is neither a
gate, a flop nor a macro, or when a net that is used has no driver.

The testbench reaches no signal inside tmb_top, so it runs on the netlist as
on the RTL, with flops and RAMs started from random values. Verilator is a
two-state simulator, so this run does not see X. The test is
``reduced_orders_retx`` (``doc/verification.rst`` section 4.1): orders that
are committed and acknowledged and a fast retransmission, with every check
of the testbench, for three seeds of the random initial state. No known
failure is accepted in this run.

In Icarus every flop starts at X and ``rst_n`` is unknown until the first
clock edge. The bench checks that every ``tready``, ``tvalid``, ``pready``,
``pslverr``, ``irq``, the three valid bits of the order status and the
XGMII TX outputs are known and at their reset values in reset, stay known
for 64 cycles after the release, that ``ord_req_tready`` is high at the end
of them, and that an APB read of the ID register returns 0x544D0100.

7 Results
=========

Every figure below names the make target that measured it and the commit
whose RTL it was measured on, and it holds for that RTL only. The commits of
each unit's figures are listed below. The synthesis and unit timing figures
of every unit but tmb_timer and tmb_spec_tx are of RTL that
changed after them, counting the unit's own files and the package types and common
modules that it uses. The last column says whether the unit has a layout
of its current RTL. A layout of RTL that changed after it is not counted as
a pass of ``make pnr`` on the current RTL.

.. list-table::
   :header-rows: 1
   :widths: 18 14 14 32 22

   * - Unit
     - Synthesis
     - Unit timing
     - Layout
     - Layout of the current RTL
   * - tmb_tag
     - f8d085d
     - f8d085d
     - 7ec5430
     - Yes
   * - tmb_tx_sched
     - f8d085d
     - f8d085d
     - 7ec5430
     - Yes
   * - tmb_mac
     - f8d085d
     - f8d085d
     - 7ec5430
     - Yes
   * - tmb_ctl_proto
     - f8d085d
     - f8d085d
     - Stopped in detailed routing twice, the second on 7ec5430
     - No
   * - tmb_timer
     - f8d085d
     - f8d085d
     - f8d085d
     - Yes
   * - tmb_rx_parse
     - f8d085d
     - f8d085d
     - 40da236 (8 sessions), fails hold at BC
     - No
   * - tmb_tcp_rx
     - f8d085d
     - f8d085d
     - 6a330cf (8 sessions), fails hold at BC
     - No
   * - tmb_host
     - f8d085d
     - f8d085d
     - 7ec5430 (8 sessions)
     - Yes
   * - tmb_retx_buf
     - 86c36aa
     - 86c36aa
     - Stopped in detailed routing on 7ec5430 (8 sessions)
     - No
   * - tmb_spec_tx
     - 7ec5430
     - 7ec5430
     - Not laid out, unit timing fails
     - No
   * - tmb_tcp_state
     - a30a5dc
     - a30a5dc
     - Ended twice in detailed routing for lack of memory, the second on
       7ec5430 (8 sessions)
     - No
   * - Top-level glue
     - f685416
     - f685416
     - Not laid out
     - No

Setup slack is the worst slack at the slow corner (WC), and path classes are
register to register (reg2reg), input to register (in2reg), register to
output (reg2out) and input to output (in2out).

7.1 Synthesis
-------------

The cell count and area of each unit after the Yosys step of ``make
synth-unit UNIT=u`` are listed below, which is the synthesis that ``make
synth`` runs for each unit. The count covers the unit's whole hierarchy in
``synth_stat.txt`` with its RAM macros, and the area includes the macros.
The figures before are of 85236bc, when the per-session tables were held in
flops. tmb_ctl_proto grew after 85236bc with the IP options of its echo
replies, which is not related to the tables.

.. list-table::
   :header-rows: 1
   :widths: 16 11 11 11 11 8 32

   * - Unit
     - Cells before
     - Area before (um2)
     - Cells
     - Area (um2)
     - Macros
     - RTL
   * - tmb_tag
     - 1,558
     - 207.0
     - 1,558
     - 207.0
     - 0
     - f8d085d
   * - tmb_tx_sched
     - 6,300
     - 836.2
     - 6,301
     - 836.3
     - 0
     - f8d085d
   * - tmb_mac
     - 11,167
     - 1,635.0
     - 10,876
     - 1,609.8
     - 0
     - f8d085d
   * - tmb_ctl_proto
     - 31,671
     - 4,937.3
     - 69,444
     - 9,123.4
     - 2
     - f8d085d
   * - tmb_timer
     - 26,529
     - 5,083.2
     - 27,300
     - 5,194.7
     - 5
     - f8d085d
   * - tmb_rx_parse
     - 53,852
     - 11,016.7
     - 53,660
     - 11,017.1
     - 1
     - f8d085d
   * - tmb_tcp_rx
     - 61,030
     - 13,252.7
     - 54,548
     - 12,971.0
     - 2
     - f8d085d
   * - tmb_host
     - 123,070
     - 18,012.7
     - 55,559
     - 11,015.8
     - 12
     - f8d085d
   * - tmb_retx_buf
     - 213,688
     - 114,591.1
     - 108,689
     - 102,341.4
     - 38
     - 86c36aa
   * - tmb_spec_tx
     - 281,670
     - 51,016.3
     - 182,477
     - 40,975.5
     - 10
     - 7ec5430
   * - tmb_tcp_state
     - 318,846
     - 42,702.7
     - 134,908
     - 24,933.1
     - 24
     - a30a5dc
   * - Top-level glue
     - 124
     - 11.4
     - 127
     - 11.7
     - 0
     - f685416 (``make synth`` glue step)
   * - Sum
     - 1,129,505
     - 263,302
     - 705,447
     - 220,236.8
     - 94
     -

tmb_top was not synthesized in one run on the register-file RTL. Its last
run, on 85236bc, gave 1,133,840 cells and 263,495 um2.

7.2 Unit timing
---------------

Each unit was taken whole to ``3_4_place_resized`` by ``make synth-unit
UNIT=u`` at full size. The cell count is the count after ``repair_design``.

.. list-table::
   :header-rows: 1
   :widths: 14 9 9 11 8 8 8 8 25

   * - Unit
     - Cells
     - WNS (ps)
     - TNS (ps)
     - reg2reg
     - in2reg
     - reg2out
     - in2out
     - RTL
   * - tmb_tag
     - 2,104
     - +295.1
     - 0
     - +1,509.9
     - +295.1
     - +822.1
     - none
     - f8d085d
   * - tmb_tx_sched
     - 8,397
     - +205.4
     - 0
     - +1,396.9
     - +205.4
     - +446.1
     - none
     - f8d085d, with the checksum patch budget of that RTL (spec_beat bits 15:0 split 60/20/20)
   * - tmb_mac
     - 12,857
     - +33.2
     - 0
     - +937.7
     - +33.2
     - +270.7
     - none
     - f8d085d
   * - tmb_ctl_proto
     - 70,468
     - +157.0
     - 0
     - +158.5
     - +157.0
     - +220.5
     - none
     - f8d085d
   * - tmb_timer
     - 33,296
     - +98.8
     - 0
     - +98.8
     - +627.1
     - +121.0
     - none
     - f8d085d
   * - tmb_rx_parse
     - 56,802
     - +320.0
     - 0
     - +702.0
     - +320.0
     - +708.4
     - none
     - f8d085d
   * - tmb_tcp_rx
     - 59,828
     - +249.6
     - 0
     - +349.5
     - +339.2
     - +249.6
     - none
     - f8d085d
   * - tmb_host
     - 64,890
     - +150.5
     - 0
     - +455.5
     - +179.2
     - +150.5
     - none
     - f8d085d
   * - tmb_tcp_state
     - 155,525
     - +93.2
     - 0
     - +124.2
     - +93.2
     - +152.4
     - none
     - a30a5dc
   * - tmb_retx_buf
     - 160,801
     - +225.2
     - 0
     - +229.2
     - +225.2
     - +510.5
     - none
     - 86c36aa
   * - tmb_spec_tx
     - 206,529
     - -838.6
     - -810,393.7
     - -153.6
     - -838.6
     - -443.1
     - -213.9
     - 7ec5430

Every run wrote its timing model after the summary, 30 seconds to 6
minutes later in the three largest units. The whole runs of tmb_spec_tx took
77 to 92 minutes on earlier RTL and 40 minutes on one core on 7ec5430, with a
peak of 1.8 GB, and those of tmb_tcp_state and tmb_retx_buf 35 to 88
minutes on a shared build machine. The run of tmb_retx_buf on 86c36aa took
61 minutes there, with a peak of 1.2 GB in the resizer
step. Its worst path runs from ``rxm_wr`` into the rcv_nxt flops
(+225.2 ps). Its worst register path runs from the read pointer of the
prefetch FIFO through the window rotation into the beat register
(+229.2 ps), the worst path from the reader's second-pass word register
into the builder ends at ``retx_valid`` (+998.4 ps), and its worst output
is ``retx_valid`` (+510.5 ps).

Macros are placed with a halo of 5 um each (``MACRO_PLACE_HALO``), so two
neighbours are about 10 um apart (9.96 um at the least in tmb_retx_buf). The
power grid cuts its M5 straps and the standard cell rows 2 um from a macro,
so the rows of a channel between two macros are about 6 um wide, and a strap
pair at the grid's pitch of 5.4 um always crosses them. tmb_retx_buf passed
macro placement and the power grid step with this halo. The other units of
the table were run with a halo of 2 um, and none of them stopped in either
step. With that halo the run of tmb_retx_buf on bd61385 stopped in the power
grid step with PDN-0179, which the grid reports when the rows of a channel
between macros have no M5 strap above them and no repair strap fits in the
channel.

7.3 Failing paths
-----------------

The first whole-unit runs of the three largest units, on fea18ee, failed
with -1,715.2 ps (tmb_spec_tx), -495.0 ps (tmb_tcp_state) and -367.7 ps
(tmb_retx_buf). The paths fixed since are listed below. None of the fixes
adds a cycle to a figure of the README.

.. list-table::
   :header-rows: 1
   :widths: 16 44 10 30

   * - Unit
     - Path
     - Slack (ps)
     - Change
   * - tmb_tcp_state
     - ``cmd.session`` through the 64:1 mux of the session states into the
       closed flag of the command register
     - -495.0
     - The closed test of every session is registered, and the command
       register selects one in the cycle after the transfer
   * - tmb_tcp_state
     - Bypass select of the issue copy of the mirror, with 226 loads,
       through the fast-retransmit compare into ``retx_req``
     - -198.2
     - The issue port has no bypass, because no write-back meets the issue
       of its own session (``BYPASS`` of ``tmb_sess_ram``)
   * - tmb_tcp_state
     - Event kind of stage B through the open decode into the first
       congestion stage
     - -25.7
     - The open of a closed session has a flop of its own for the
       congestion inputs
   * - tmb_tcp_state
     - Duplicate test of stage A (SEG.ACK - snd_una and the flight tested
       for zero) through ``fast_valid`` into the piece drop, the request
       register and the enables of the retransmit point table (2,048 flops).
       The same enables are reached from ``retx_req_ready`` (-90.3 ps)
     - -364.7
     - The duplicate test compares the operands for equality, the fast
       request stays out of the piece drop, and the point of a load is
       written one edge later from a register
   * - tmb_tcp_state
     - Issue select through the one-hot rcv_nxt and option reads of stage A
     - -268.1
     - Both tables are read in stage A at the one-hot session registered
       at issue
   * - tmb_tcp_state
     - Bypass select of the host copy of the mirror to ``mir_rd``, buffered
       in a chain of 29 cells along the die edge on 5111df2 (+8.1 ps on
       f8ad188, with another placement)
     - -181.2
     - Four select flops, each for a quarter of the record (``HIT_COPIES``)
   * - tmb_tcp_state
     - Pick of the pending bitmaps through the point bypass compare into
       the point register of the piece stage, on 5111df2
     - -57.5
     - The compare sets a flag, and the piece stage selects the point
   * - tmb_retx_buf
     - Bypass select of the connection copy over its 145-bit record into
       the clip compares and the range register
     - -367.7
     - snd_una and snd_max moved into a register file of their own
   * - tmb_retx_buf
     - Request port through a 20-bit increment of the upper request end
     - -157.1
     - The increment runs from its register
   * - tmb_retx_buf
     - Odd-start byte swap ahead of the payload adders
     - -62.3
     - The bytes are swapped as the read data is registered
   * - tmb_retx_buf
     - Write valid of the session copies into the bypass enables of every
       record bit
     - -59.8
     - The bypass register of ``tmb_sess_ram`` loads in every cycle
   * - tmb_retx_buf
     - ``retx_ready`` through the beat-load buffer tree into the reader's
       FIFO count, and the sweep flag into ``req_ready``
     - -30.4
     - The FIFO count is selected by a pop formed from its own terms
       (66fe3be), and ``req_ready`` is the AND of two flops (5dd79ae). Both
       classes pass on 5dd79ae (in2reg +58.2 ps, reg2out +545.6 ps)
   * - tmb_retx_buf
     - Bypass hit of the request's connection copy through 17 buffers,
       the clip compares and the range enables into ``range``.
       Synthesis merged the hit flops of the clip and connection copies,
       which have the same inputs, so one flop drove 145 record bits
     - -60.8
     - The compares run on the read and on the bypass record alike, and an
       inverted hit flag picks their results (1962a2e)
   * - tmb_retx_buf
     - A word register of the reader's second pass (104 loads) through the
       reader's checks into the offer of the builder, the load enables of
       the beat register and the pop, and back into the reader's FIFO count
       and read pointer in the same cycle (run on f8ad188)
     - -319.9
     - The beat register and the descriptor load beat 0 and its fields in
       every cycle before the offer, the counters start at beat 1, and the
       pop is formed from the transfer alone, so the offer reaches only the
       state and ``retx_valid`` (86c36aa)
   * - tmb_retx_buf
     - ``req_valid`` through the accept of the builder into the load
       select of ``range``
     - -36.3
     - The request registers and the early range load in every idle cycle
       (86c36aa). The unit passes on 86c36aa (section 7.2)
   * - tmb_spec_tx
     - Frame lengths and beat positions formed after the start-order pick
     - -1,715.2 (unit)
     - Formed for every load source ahead of the pick, which is one flat
       AND-OR (6187f79)

The run of tmb_tcp_state on f8ad188 failed by 364.7 ps (188,661 cells). After the fixes above (bcacb14) it fails by 68.1 ps
(189,210 cells, TNS -1,215.7 ps), with reg2reg at +65.7 ps and reg2out at
+173.4 ps. The failing paths run from ``ctrl_ready`` through the reload
enable of the control builder's output register (``out_load``), which is
buffered in a chain of 15 cells to the frame fields behind ``ctrl_desc``.
The same paths passed by 92.2 ps on f8ad188, with another placement.

The whole-unit run of tmb_spec_tx on cd2430f failed by 1,297.6 ps, worst
on the bind of the next sequence number into the registered output beat.
The run on 7ec5430 was read by endpoint group with OpenSTA on its placed
database. It has 4,101 failing endpoints, 4,086 of them reached from input
ports, and the bind path is no longer among them. The groups that fail are
listed below, each with its worst slack and logic depth.

.. list-table::
   :header-rows: 1
   :widths: 16 54 12 18

   * - Unit
     - Path
     - Slack (ps)
     - Depth
   * - tmb_spec_tx
     - ``ord_fld`` through the tag compare into the pending field registers
       (``pend_value_q``, ``pend_bytes_q``, ``pend_swap_q``), the arrival
       flags and the field registers ``fld_value``
     - -838.6 to -412.8
     - 30 to 22
   * - tmb_spec_tx
     - ``commit_wb`` into the window and reservation sums of every session
       (``avail_win_q``, ``win_neg``, ``reserved_q``, ``avail_ring_q``)
     - -520.6 to -256.7
     - 27 to 23
   * - tmb_spec_tx
     - The registered configuration ``glb_q`` to ``spec_valid`` and
       ``spec_abort``, and the context template register to ``spec_abort``
     - -443.1 to -236.3
     - 20 to 15
   * - tmb_spec_tx
     - ``ord_fld_tvalid`` into the output beat, ``ord_req_tvalid`` into the
       admission select and the template RAM enables, and ``spec_ready``
       into the builder's stage register
     - -293.0 to -24.6
     - 20 to 15
   * - tmb_spec_tx
     - ``ord_dec`` through the tag compare to ``spec_commit``
     - -213.9
     - 9
   * - tmb_spec_tx
     - Descriptor register ``spec_desc`` through the builder into the output
       beat ``spec_beat``
     - -153.6
     - 50

7.4 Paths between units
-----------------------

The top level was timed with the timing model of every unit (``make synth``
glue step, OpenSTA on the top-level netlist of f685416 with the eleven
models of section 7.2). The worst slack is -999.8 ps and the total negative
slack -20,603.6 ps. Every failing path starts, ends or passes in tmb_spec_tx, whose
own paths fail, or runs through a ready formed from the reset. The paths
that cross units are listed below.

.. list-table::
   :header-rows: 1
   :widths: 50 15 35

   * - Path
     - Slack (ps)
     - Cause
   * - Reset synchronizer through the ``rst_n`` inputs of tmb_spec_tx and
       tmb_tcp_state to ``ord_req_tready`` and ``commit_ready``
     - -999.8, -688.6
     - Both readies are formed with ``rst_n``, which reaches them through
       the reset tree of the unit. A ready taken from a flop of its own,
       reset low, would take the reset tree off these paths
   * - Order field port through tmb_spec_tx to ``spec_abort`` of tmb_mac
     - -623.1
     - The direct abort path of section 7.3
   * - ``spec_beat`` of tmb_spec_tx into tmb_tx_sched
     - -14.9
     - Field merge of tmb_spec_tx (section 7.3)

Every use of a reset in rtl/ at 7629255 was found with ``grep -rnwE
'rst_n|rst_sync_n|rst_n_in|rst_n_out' rtl``. The hits in the sensitivity
lists and reset branches of ``always_ff`` blocks with an asynchronous reset,
in port declarations, in plain reset connections and in assertions were set
aside, and every other hit was read. None is left. Every ready that must be
low in reset, and every valid a unit takes at its ports, is a flop that is
reset low and set in the cycle after reset ends, so the reset tree of each
unit ends at flop reset pins and no path between units starts at the reset
synchronizer. The lint waiver of tmb_top, whose reason was a reset that also
fed logic, was removed. The table above is of f685416 and was not run again.

7.5 Layout
----------

The routed results of ``make pnr`` are listed below. Cells count every leaf
instance of the final layout, tap, fill and hold buffer cells included, and
nets count the signal nets with at least two pins. Slack is read with the
parasitics that OpenRCX extracted. Every layout of the table routed every
net with no DRC violation, and every one but that of tmb_timer was checked
by ``scripts/pnr_report.py`` and has no antenna, slew or capacitance
violation. The RTL column gives the commit each layout was made on. Every
layout but that of tmb_rx_parse, which fails hold at BC by 2.5 ps, meets
setup and hold at both corners.

.. list-table::
   :header-rows: 1
   :widths: 14 8 9 8 8 6 15 15 17

   * - Unit
     - Size
     - Cells
     - Nets
     - Unrouted
     - DRC
     - Setup WNS WC / BC (ps)
     - Hold WNS WC / BC (ps)
     - RTL
   * - tmb_tag
     - 64
     - 4,681
     - 2,008
     - 0
     - 0
     - +232.0 / +634.2
     - +26.5 / +4.2
     - 7ec5430
   * - tmb_tx_sched
     - 64
     - 17,011
     - 8,045
     - 0
     - 0
     - +433.9 / +733.0
     - +2.4 / +2.7
     - 7ec5430
   * - tmb_mac
     - 64
     - 31,746
     - 12,839
     - 0
     - 0
     - +15.5 / +533.1
     - +13.3 / +5.5
     - 7ec5430
   * - tmb_timer
     - 64
     - 81,791
     - 31,473
     - 0
     - 0
     - +78.0 / +520.4
     - +82.7 / +1.2
     - f8d085d
   * - tmb_rx_parse
     - 8
     - 104,999
     - 35,431
     - 0
     - 0
     - +474.6 / +712.4
     - +10.3 / -2.5
     - 40da236
   * - tmb_tcp_rx
     - 8
     - 203,634
     - 67,927
     - 0
     - 0
     - +195.5 / +579.3
     - +32.9 / -5.9
     - 6a330cf
   * - tmb_host
     - 8
     - 176,946
     - 65,922
     - 0
     - 0
     - +102.6 / +296.8
     - +17.1 / +1.5
     - 7ec5430

The layouts of the current RTL were run on the constraints of section 2
and the macro halo of section 7.2, each with two or three cores on a build
machine shared with other runs. Their hold buffers, counted in the final
layout by ``syn/pnr_timing.tcl``, their run times and peak memory, and the
port bits that have no timed path are listed below.

.. list-table::
   :header-rows: 1
   :widths: 18 8 14 14 14 32

   * - Unit
     - Size
     - Hold buffers
     - Run time
     - Peak memory
     - Port bits without a timed path
   * - tmb_tag
     - 64
     - 0
     - 5 min
     - 1.2 GB
     - 774 of 991
   * - tmb_tx_sched
     - 64
     - 127
     - 13 min
     - 1.7 GB
     - 642 of 1,863
   * - tmb_mac
     - 64
     - 140
     - 22 min
     - 2.4 GB
     - 825 of 1,334
   * - tmb_tcp_rx
     - 8
     - 36
     - 2 h 20 min
     - 12.2 GB
     - 762 of 1,722
   * - tmb_host
     - 8
     - 412
     - 1 h 51 min
     - 10.3 GB
     - 146 of 2,762

On 5adce71, before its current layout, tmb_tag was laid out twice with the
same placement to count the hold buffers that the minimum port delays cost:
117 with 80 ps and -80 ps from the ideal clock edge, and none with the
delays of section 2, taken from the earliest flop leaf of the unit's clock
tree.

tmb_timer was laid out at f8d085d, with the minimum port delays of 80 ps
from the ideal edge and the configuration before ``syn/cts_repair.tcl``,
in 2 hours 36 minutes. Its repair after the clock tree inserted 728 hold
buffers. Of its 827 port bits, 733 have no timed path. Its antenna, slew,
capacitance and fanout reports were not read.

tmb_rx_parse at 8 sessions (35,448 cells after synthesis) was laid out on
the constraints of section 2 at 40da236, with a macro halo of 2 um. Its
repair inserted 354 hold buffers after the clock tree and 11 after global
routing (RSZ-0032), every one of them in a chain that starts at an input
port, and 180 remain in the final layout. The worst endpoints of the repair
were the write registers of the session CAM and the line register of the
dispatch stage. Detailed routing left 9,618 violations after its first
iteration and 1,311 after its second, and ended with none. The layout fails
``make pnr`` by 2.5 ps of hold at BC (TNS -5.2 ps). Of its 1,574 port bits,
701 have no timed path.

tmb_tcp_rx at 8 sessions was laid out on 6a330cf, whose header stage lets
descriptors on ``rxd`` pass ready set-aside descriptors and stops a
set-aside descriptor taken again (interface section 12.5.3), with seven
cores and no other run beside it. It has 203,634 cells and 67,927 nets,
every net routed, no DRC, antenna, slew, capacitance or fanout violation,
setup slack of +195.5 ps at WC and +579.3 ps at BC and hold slack of
+32.9 ps at WC, but -5.9 ps at BC (TNS -108.0 ps), with 96 hold buffers, so
it fails ``make pnr``. The run took 46 min of step time, and its peak of
12.6 GB was in detailed routing. An earlier run on 8060c58 was stopped in
detailed routing when the stop rule changed, and no hold ECO or second run
was made. On b3a47ea, before the take order changed, with 71,496 cells
after synthesis, the layout met setup by +269.1 / +648.2 ps and hold by
+3.0 / +3.1 ps with 36 hold buffers. On c1daf97, before the set-aside
buffer, it met setup by +318.4 ps and hold by +6.0 ps with 161 hold
buffers.

tmb_host at 8 sessions (57,725 cells after synthesis) was laid out on
7ec5430 with two cores beside three other layouts, and its run was held for
about one minute in detailed routing to free memory. Detailed routing left
14,403 violations after its first iteration and none at its end, and its
peak of 10.3 GB was in detailed routing.

tmb_tcp_state at 8 sessions (137,372 cells after synthesis) was laid out
twice and ended both times in the first iteration of detailed routing,
when the kernel stopped the router for lack of memory. The first run, on
7ec5430 beside the CI run, ended at 10.2 GB. The second, on the same RTL
with three cores beside two other layouts, reached global routing in 1 hour
7 minutes, where the estimate gave a setup slack of +194.4 ps at WC with no
setup or hold violation, and ended at 15.4 GB. Its detailed routing needs
more memory than the build machine has free beside other runs.

tmb_ctl_proto at full size (69,444 cells after synthesis) was stopped twice
in detailed routing to free the build machine. The second run, on 7ec5430,
reached global routing with an estimated setup slack of +328.3 ps at WC and
no hold violation, and was stopped at 80% of the first iteration of
detailed routing with 15,822 violations and 9.8 GB in use.

tmb_retx_buf at 8 sessions (96,300 cells and nine RAM macros after
synthesis) was laid out on 7ec5430 with two cores. Macro placement and the
power grid passed with the halo of section 7.2, with no PDN-0179 and the
218 PDN-0110 warnings of its unit timing run, and global routing estimated a
setup slack of +157.6 ps at WC with no setup or hold violation, 1 hour 7
minutes into the run. Its detailed routing grew to 15.9 GB and was stopped
at 70% of the first iteration with 16,885 violations, so that the layout of
tmb_tcp_rx beside it could finish.

tmb_spec_tx fails its unit timing (section 7.3) and was not laid out. The
top-level glue was not laid out.

7.6 Gate-level test
-------------------

The steps of ``make gate`` were run one by one at 8 sessions on the RTL of
commit fea18ee, before the timing changes of tmb_spec_tx, tmb_tcp_state,
tmb_retx_buf and ``tmb_sess_ram`` and the removal of the order request gate
of tmb_top, with the commands of the target and ``JOBS=2`` on a machine
shared with other flow runs. ``make gate`` itself has not been run from an
empty folder as one command. In that run Verilator generated the C++ and
compiled it with ``-O1`` in one call (``--build``). The target now compiles
in a separate step and without optimization, and that compile was run on the
same C++ with ``-O1`` taken out of its compiler flags, as Verilator writes
them for the target. The results are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Step
     - Result
     - Run time, peak memory
   * - Synthesis of tmb_top at 8 sessions
     - 564,136 cells, 14 fakeram7_256x256, 10 fakeregfile_128x64,
       about 119,000 um2 of cell area
     - 27 min
   * - Flatten
     - 1,057,473 gates and flops and 24 macros, no cell left unmapped, no
       used net without a driver. Of the 87,328 flops of the netlist, 8,048
       drive nothing after flattening and are removed, and 79,280 are kept
     - 7 min, 12.4 GB
   * - Verilator
     - 227 MB of C++ in two groups
     - 9 min, 13.9 GB
   * - C++ compile
     - ``Vtmb_top`` without optimization (``-O0``), as in the target
     - 6 min
   * - C++ compile
     - ``Vtmb_top`` with ``-O1``
     - 37 min
   * - Top-level test
     - ``reduced_orders_retx`` seeds 1, 2 and 3 pass on both builds,
       11,499 cycles each, as in the RTL build at 8 sessions. Seed 1 checks
       14 committed frames sent and 10 received in the pcap files
     - 36 s per seed (``-O0``), 17 s per seed (``-O1``)
   * - Reset from X in Icarus
     - 143 of 143 checks pass
     - 2 min, 6.5 GB

The Verilator process was killed by the kernel for lack of memory after it
had written the C++ and started the compile. The compile went on and was
not affected, but a run of ``make gate`` needs about 14 GB free when
Verilator runs, and 12 GB when the flatten step runs.
