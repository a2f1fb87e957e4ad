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
   * - ``rst_n``
     - False path
     - Asserted asynchronously. At the top it is released through the reset
       synchronizer, and in a unit it is that synchronizer's output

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
``scripts/timing_report.py`` checks it.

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
BC with the extracted parasitics (``scripts/pnr_report.py``).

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

7.1 Synthesis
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
so the timing figures of sections 7.2 and 7.3 are from earlier RTL. The glue step failed on this RTL as first written, because of the
black-box restriction described in section 4, and was run after the change
described there.

7.2 Unit timing
---------------

The unit figures below were measured on the RTL of commit 938581f, in which
the per-session tables reach the units through narrow write-back ports and
the FIFO wrapper sends its output from a head register. Each unit was taken to
``3_4_place_resized`` by ``make synth-unit UNIT=u``. A unit's cell count is
the count after ``repair_design``, and the class columns give the worst setup
slack at WC of paths from register to register, input to register, register
to output and input to output.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - WNS (ps)
     - TNS (ps)
     - reg2reg
     - in2reg
     - reg2out
     - in2out
   * - tmb_tag
     - 2,105
     - +299.5
     - 0
     - +1,510.1
     - +299.5
     - +831.7
     - none
   * - tmb_tx_sched
     - 8,342
     - -1,182.4
     - -6,574.9
     - +1,377.8
     - -18.5
     - +294.7
     - -1,182.4
   * - tmb_mac
     - 12,876
     - -172.1
     - -4,737.5
     - +1,000.9
     - -172.1
     - +257.8
     - none
   * - tmb_ctl_proto
     - 14,508
     - +540.9
     - 0
     - +727.6
     - +540.9
     - +760.9
     - none
   * - tmb_timer
     - 32,841
     - +239.0
     - 0
     - +239.0
     - +613.2
     - +480.4
     - none
   * - tmb_rx_parse
     - 54,696
     - -90.5
     - -826.7
     - +861.7
     - +80.7
     - -90.5
     - none
   * - tmb_tcp_rx
     - 64,691
     - -1,749.8
     - -1,267,837.3
     - +218.3
     - -661.1
     - +241.7
     - -1,749.8

The worst paths of the failing units are listed below. Note that a path from
an input straight to an output starts at -562 ps before any logic, because
the two port delays and the setup uncertainty add up to more than the period.

.. list-table::
   :header-rows: 1
   :widths: 20 50 15 15

   * - Unit
     - Path
     - Cells
     - Slack (ps)
   * - tmb_tx_sched
     - ``pause_prio`` to ``ctrl_ready``, ``host_ready``, ``arp_ready``,
       ``retx_ready``
     - 11
     - -1,182.4
   * - tmb_tx_sched
     - ``pause_prio`` to ``spec_ready``
     - 7
     - -967.9
   * - tmb_tx_sched
     - ``pause_prio`` to the ``out_beat`` flops, 11 of the cells being
       buffers
     - 23
     - -18.5
   * - tmb_mac
     - ``tx_beat`` to the XGMII TX data flops
     - 19
     - -172.1
   * - tmb_rx_parse
     - A flop of the descriptor FIFO to ``rxd``, ten of the cells being
       buffers
     - 15
     - -90.5
   * - tmb_tcp_rx
     - ``rx_ctl`` to ``rxm_wr``, 11 of the cells being buffers
     - 19
     - -1,749.8
   * - tmb_tcp_rx
     - ``rx_ctl`` through the write-bypass compare of the receive table to
       the table's read data flops
     - 20
     - -661.1

``pause_prio`` is driven from flops in tmb_mac, as ``glb_cfg`` is from
tmb_host, but it is constrained with the ordinary 60% input delay.

tmb_spec_tx was timed once with narrow ports, on the RTL before its last two
changes (the decision port kept out of the offer pick, and the builder's load
sources chosen by the pick alone). Its worst setup slack at WC was
-4,673 ps, and -4,068 ps register to register, through the 64:1 select of the
session record in the frame builder, whose index has about 15,000 loads and
was buffered by repair_design into a chain of about 30 cells.

tmb_host, tmb_retx_buf, tmb_spec_tx and tmb_tcp_state were not timed on the
current RTL, because their runs could not have finished in the time
available. The
cell counts and input port bits below are from their synthesis on the RTL
before the table write-back change (the current counts are in section 7.1).
At that time each had 11,000 to 25,600 input port bits of
per-session tables. OpenSTA makes one tag for every input delay and keeps
tags that differ only in their input delay in one hash bucket, so the first
arrival update grows with the square of the input count. tmb_spec_tx and
tmb_retx_buf spent 17 and 20 minutes in the first timing update of the
floorplan stage and were stopped there. tmb_tcp_state finished the floorplan
stage after about 25 minutes and was stopped in macro placement at
40 minutes, and tmb_host was stopped after synthesis.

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

7.3 Paths between units
-----------------------

The top-level run of section 4 was made on the RTL before the table
write-back change and has not been repeated on the current RTL. It used the
models of tmb_tag, tmb_tx_sched, tmb_mac, tmb_ctl_proto, tmb_timer and
tmb_rx_parse, with the other five units as black boxes. Its worst setup slack
at WC was +839.6 ps (XGMII TX outputs of tmb_mac), and the worst path between
two units had +1,159.4 ps (``arp_desc`` of tmb_ctl_proto through the
scheduler's ``arp_ready`` and back). Paths through the black boxes were not
timed.

7.4 Gate-level test
-------------------

``make gate`` was run on the netlists of section 7.1 (commit 85236bc), with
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
