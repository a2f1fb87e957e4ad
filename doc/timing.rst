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
whose RTL it was measured on, and it holds for that RTL only. The synthesis
and unit timing figures of every unit are of 8eb6863, the current RTL, from the
steps of ``make synth`` (section 7.2 says how they were run). The layout
column gives the commit of each unit's layout and its result.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Unit
     - Synthesis and unit timing
     - Layout
   * - tmb_tag
     - 8eb6863
     - 544fbba, passes
   * - tmb_tx_sched
     - 8eb6863
     - 544fbba, passes
   * - tmb_mac
     - 8eb6863
     - 28456f4, passes
   * - tmb_ctl_proto
     - 8eb6863
     - Stopped in global routing (8 sessions)
   * - tmb_timer
     - 8eb6863
     - f8ad188, passes
   * - tmb_rx_parse
     - 8eb6863
     - 544fbba (8 sessions), fails hold at BC by 0.2 ps
   * - tmb_tcp_rx
     - 8eb6863
     - 7218c03 (8 sessions), passes
   * - tmb_host
     - 8eb6863
     - Ended in detailed routing for lack of memory (8 sessions)
   * - tmb_retx_buf
     - 8eb6863
     - Ended in detailed routing for lack of memory (8 sessions)
   * - tmb_spec_tx
     - 8eb6863
     - Not laid out
   * - tmb_tcp_state
     - 8eb6863
     - Not laid out
   * - Top-level glue
     - 8eb6863
     - Not laid out

Setup slack is the worst slack at the slow corner (WC), and path classes are
register to register (reg2reg), input to register (in2reg), register to
output (reg2out) and input to output (in2out).

7.1 Synthesis
-------------

The cell count and area of each unit after the Yosys step of ``make synth``
at full size are listed below. The count covers the unit's whole hierarchy
in ``synth_stat.txt`` with its RAM macros, and the area includes the
macros.

.. list-table::
   :header-rows: 1
   :widths: 24 19 19 19

   * - Unit
     - Cells
     - Area (um2)
     - Macros
   * - tmb_tag
     - 1,502
     - 202.6
     - 0
   * - tmb_tx_sched
     - 5,279
     - 740.9
     - 0
   * - tmb_mac
     - 11,197
     - 1,686.8
     - 0
   * - tmb_ctl_proto
     - 71,490
     - 9,336.6
     - 2
   * - tmb_timer
     - 27,300
     - 5,194.7
     - 5
   * - tmb_rx_parse
     - 54,108
     - 11,076.8
     - 1
   * - tmb_tcp_rx
     - 90,721
     - 17,850.6
     - 2
   * - tmb_host
     - 55,740
     - 11,045.8
     - 12
   * - tmb_retx_buf
     - 108,689
     - 102,341.4
     - 38
   * - tmb_spec_tx
     - 196,317
     - 43,133.6
     - 10
   * - tmb_tcp_state
     - 161,609
     - 29,000.6
     - 24

The synthesis step of ``make synth`` on tmb_top as one design, on 8eb6863,
gave 779,480 cells and 231,021.4 um2 with 94 macros (41 fakeram7_256x256,
10 fakeregfile_128x64 and 43 fakeregfile_64x64), in 64 minutes with a peak
of 2.8 GB.

7.2 Unit timing
---------------

Each unit was taken whole to ``3_4_place_resized`` at full size by the
``timing`` step of ``make synth``, with timing-driven placement (section 3).
The cell count is the count after ``repair_design``. ``make synth`` was
started as one command on this RTL, but its side-by-side unit runs passed
the parallel job count to the flow's own makefile, and every unit stopped at
its first step. After that was fixed (f2be16c), the eleven units were run
with the fixed ``timing-u`` targets of ``syn/Makefile``, nine of them three
at a time and tmb_spec_tx and tmb_tcp_state two at a time beside them, and the top-level run of section 7.4 with the ``glue`` target,
into the same build folder. ``make synth`` was not run again as one command
after the fix.

.. list-table::
   :header-rows: 1
   :widths: 16 10 10 10 10 10 10 10

   * - Unit
     - Cells
     - WNS (ps)
     - TNS (ps)
     - reg2reg
     - in2reg
     - reg2out
     - in2out
   * - tmb_tag
     - 2,021
     - +221.6
     - 0
     - +1,655.9
     - +221.6
     - +820.2
     - none
   * - tmb_tx_sched
     - 7,264
     - +396.0
     - 0
     - +1,385.2
     - +396.0
     - +658.9
     - none
   * - tmb_mac
     - 13,302
     - +139.7
     - 0
     - +1,062.9
     - +139.7
     - +349.4
     - none
   * - tmb_ctl_proto
     - 71,724
     - +337.9
     - 0
     - +631.2
     - +337.9
     - +374.8
     - none
   * - tmb_timer
     - 33,041
     - +186.3
     - 0
     - +987.1
     - +600.8
     - +186.3
     - none
   * - tmb_rx_parse
     - 55,859
     - +228.9
     - 0
     - +973.9
     - +228.9
     - +707.7
     - none
   * - tmb_tcp_rx
     - 94,663
     - +263.7
     - 0
     - +470.9
     - +334.2
     - +263.7
     - none
   * - tmb_host
     - 67,488
     - +173.6
     - 0
     - +766.4
     - +297.5
     - +173.6
     - none
   * - tmb_retx_buf
     - 159,798
     - +200.3
     - 0
     - +613.0
     - +200.3
     - +671.3
     - none
   * - tmb_spec_tx
     - 219,184
     - -124.2
     - -583.5
     - +289.6
     - +126.7
     - +182.0
     - -124.2
   * - tmb_tcp_state
     - 186,292
     - +147.8
     - 0
     - +444.0
     - +147.8
     - +335.8
     - none

Ten units pass. tmb_spec_tx fails by 124.2 ps on its only failing class,
the decision port ``ord_dec`` through the tag compare to ``spec_abort`` and
``spec_commit`` (depth 10 to 12), which section 2 gives 20% of the period
inside the unit. Its other classes pass. The unit timing of tmb_spec_tx and
tmb_tcp_state on earlier RTL of this work was read with placement that
ignored timing and is not comparable.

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

On f8ad188, with placement that ignored timing, six units failed their unit
timing: tmb_mac by 19.7 ps, tmb_rx_parse by 185.3 ps, tmb_tcp_rx by
206.1 ps, tmb_retx_buf by 319.9 ps, tmb_tcp_state by 364.7 ps and
tmb_spec_tx by 838.6 ps. The RTL changes listed above for those units, and
placement with timing (section 3), leave only the decision path of
tmb_spec_tx (section 7.2). The field port, the commit write-back, the
configuration and request paths and the descriptor path of tmb_spec_tx,
which failed by 153.6 to 838.6 ps on 7ec5430, now pass: the field port, the
commit write-back and the bind select are registered, and the session
selects, the copy select, the commit pop, the header copies' mirror writes
and the rcv_nxt writes are taken off long chains and wide enables
(``doc/arch/spec_tx.rst``).

7.4 Paths between units
-----------------------

The top level was timed with the timing model of every unit of section 7.2
(``glue`` step of ``make synth``, OpenSTA on the top-level netlist of
8eb6863, 127 cells). Every data path between units passes, the worst from
``ord_fld`` into tmb_spec_tx at +126.7 ps (in2reg) and the worst output at
+351.3 ps. The run fails on three paths, all from the reset synchronizer to
the ``rst_n`` input of a unit, listed below. The model of each of these
units gives the release of its reset a setup time at ``rst_n`` (3,876 ps in
tmb_tcp_state), because the model is written without the path cuts of the
unit run, and it times the reset to every flop of the unit through the
reset net of the placement stage.

.. list-table::
   :header-rows: 1
   :widths: 60 20

   * - Path
     - Slack (ps)
   * - Reset synchronizer to ``rst_n`` of tmb_tcp_state
     - -1,633.7
   * - Reset synchronizer to ``rst_n`` of tmb_spec_tx
     - -1,496.4
   * - Reset synchronizer to ``rst_n`` of tmb_host
     - -187.6

The release of the reset into the flops of a unit is a recovery path
through its reset tree (section 2), which neither the unit runs nor the
layouts time. It would need a reset tree built and timed across the units,
or a registered reset stage in front of each large unit. Neither was done,
so the glue step fails.

7.5 Layout
----------

The routed results of ``make pnr UNIT=u`` are listed below, each at the
size that ``make pnr`` uses for the unit (section 1) and with the hold
margin of section 5. Cells count every leaf instance of the final layout,
tap, fill and hold buffer cells included, and nets count the signal nets
with at least two pins. Slack is read with the parasitics that OpenRCX
extracted. Every layout of the table routed every net with no DRC, antenna,
slew, capacitance or fanout violation, as ``scripts/pnr_report.py`` read
them. The RTL column gives the commit each layout was made on. The RTL of
each unit has not changed since, except that ``tmb_sess_ram`` gained a
parameter whose default gives the same logic.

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
     - 4,798
     - 2,185
     - 0
     - 0
     - +228.9 / +632.7
     - +31.1 / +16.9
     - 544fbba
   * - tmb_tx_sched
     - 64
     - 17,321
     - 8,401
     - 0
     - 0
     - +434.8 / +732.8
     - +48.3 / +14.1
     - 544fbba
   * - tmb_mac
     - 64
     - 32,716
     - 13,640
     - 0
     - 0
     - +130.0 / +582.9
     - +46.1 / +12.3
     - 28456f4
   * - tmb_timer
     - 64
     - 83,526
     - 31,148
     - 0
     - 0
     - +127.8 / +578.5
     - +57.0 / +17.9
     - f8ad188
   * - tmb_rx_parse
     - 8
     - 108,649
     - 37,384
     - 0
     - 0
     - +350.0 / +675.1
     - +33.8 / -0.2
     - 544fbba
   * - tmb_tcp_rx
     - 8
     - 208,115
     - 70,369
     - 0
     - 0
     - +284.7 / +616.7
     - +40.4 / +2.6
     - 7218c03

tmb_tag, tmb_tx_sched, tmb_mac, tmb_timer and tmb_tcp_rx pass. tmb_rx_parse fails hold
at BC by 0.2 ps (TNS -0.2 ps) at one endpoint, the address pin of its
ingress RAM macro, driven from the input ``ing_rd_addr`` through two gates.
After global routing the repair had left every hold path at 20.0 ps or
more, so the extracted parasitics of the routed layout, mostly on the
clock path of the macro, took 20 ps from that path.
tmb_timer was laid out on the RTL of f8ad188, and its full-size RTL has not
changed since. Each run shared the build machine with up to five other
flow runs and test builds. The hold buffers that remain in the final
layout, counted by ``syn/pnr_timing.tcl``, the step time and peak memory of
each run, and the port bits that have no timed path are listed below.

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
     - 177
     - 31 min
     - 1.0 GB
     - 774 of 991
   * - tmb_tx_sched
     - 64
     - 313
     - 70 min
     - 1.5 GB
     - 642 of 1,863
   * - tmb_mac
     - 64
     - 394
     - 67 min
     - 2.3 GB
     - 825 of 1,334
   * - tmb_timer
     - 64
     - 332
     - 3 h 48 min
     - 5.2 GB
     - 733 of 827
   * - tmb_rx_parse
     - 8
     - 329
     - 3 h 10 min
     - 6.5 GB
     - 701 of 1,578
   * - tmb_tcp_rx
     - 8
     - 577
     - 4 h 3 min
     - 11.5 GB
     - 762 of 1,722

The other units have no layout of their current RTL. The layouts of
tmb_host (46,333 cells after synthesis, 6 macros) and tmb_retx_buf (80,739
cells, 14 macros) at 8 sessions reached global routing with estimated
slack of +97.1 ps and +170.6 ps for setup at WC and +20.1 ps and +20.1 ps
for hold, and were ended by the kernel for lack of memory in the first
iteration of detailed routing, at 7.0 GB and 10.0 GB, while two other
detailed routings and the full-size synthesis ran beside them. The layout
of tmb_ctl_proto at 8 sessions (71,111 cells after synthesis) was stopped
in global routing to free memory for them. tmb_host passed ``make pnr`` at
8 sessions on 7ec5430, before the reduced build kept the macros of the
full-size tables (57,725 cells after synthesis then). tmb_spec_tx and
tmb_tcp_state were not laid out, because their unit timing was being
changed through the run, and the top-level glue was not laid out.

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
