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
     - Synthesis of tmb_top at 8 sessions, one top-level test of the C++
       testbench on its netlist in Verilator, and the reset from X in Icarus

``SESSIONS=8`` on the command line of ``make synth``, ``make synth-unit`` or
``make pnr`` builds at the reduced size. ``syn/config.mk`` then adds
``-D TMB_SESSIONS=8`` to the flow's ``VERILOG_DEFINES``, so the run uses the
same configuration and constraint file as the full size, in its own build
folder (``build/syn_s8``, ``build/pnr_s8``). The per-session tables, the CAM
and the session bitmaps of the timer wheel follow the define. A RAM whose
depth follows it and whose reduced contents exceed the 4,096 bits the flow
accepts in flops takes one macro with its upper words unused
(``tmb_ram_sp``, ``tmb_ram_1r1w``).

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

The full-size netlist (over a million cells) does not fit in the memory of
the build machines for a simulation that runs a test, so the gate-level test
runs the netlist of the reduced build. ``make gate`` starts from an empty
``build/gate`` and runs three steps, and it fails when any of them cannot
run or does not pass.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Step
     - Run
   * - Synthesis
     - The synthesis step of ``make synth`` on tmb_top with ``SESSIONS=8``,
       to the Yosys netlist ``1_2_yosys.v``
   * - Top-level test
     - The C++ testbench of ``dv/tb``, unchanged, built in Verilator over
       the netlist, the ASAP7 RVT combinational cell models, the empty
       physical cells, the macro models under ``rtl/macros`` and
       ``dv/gate/tmb_gate_cells.v``, and run on the tests of
       ``dv/gate/tests.list``
   * - Reset from X
     - ``dv/gate/tmb_gate_tb.sv`` with the netlist and the ASAP7 RVT cell
       models, including the sequential ones, in Icarus

The PDK's sequential cells are built from UDP tables fed by the delayed
nets of their timing checks, which Verilator leaves undriven, so the
Verilator build uses ``dv/gate/tmb_gate_cells.v``, a two-state model of each
flop, latch and clock gate with the same ports and function. The testbench
reaches no signal inside tmb_top, so it runs on the netlist as on the RTL,
with flops and RAMs started from random values. The test is
``reduced_orders_retx`` (``doc/verification.rst`` section 4.1): orders that
are committed and acknowledged and a fast retransmission, with every check
of the testbench.

In Icarus every flop starts at X and ``rst_n`` is unknown until the first
clock edge. The bench checks that every ``tready``, ``tvalid``, ``pready``,
``pslverr``, ``irq``, the three valid bits of the order status and the
XGMII TX outputs are known and at their reset values in reset, stay known
for 64 cycles after the release, that ``ord_req_tready`` is high at the end
of them, and that an APB read of the ID register returns 0x544D0100.

7 Results
=========

Every figure below names the make target that measured it. A figure is of
the current RTL of its unit where the RTL column says so. Elsewhere the
column says that the unit was not measured on its current RTL and names the
earlier commit whose RTL gave the figures, which are kept for reference
only. Setup slack is the worst slack at the slow corner (WC), and path
classes are register to register (reg2reg), input to register (in2reg),
register to output (reg2out) and input to output (in2out).

7.1 Synthesis
-------------

The synthesis steps of ``make synth`` give the cell count and area of each
unit below. The cell count covers the unit's whole hierarchy in
``synth_stat.txt`` after the Yosys step, RAM macros included, and the area
includes the macros.

.. list-table::
   :header-rows: 1
   :widths: 18 12 12 8 50

   * - Unit
     - Cells
     - Area (um2)
     - Macros
     - RTL
   * - tmb_tag
     - 1,558
     - 207.0
     - 0
     - Current
   * - tmb_tx_sched
     - 6,300
     - 836.2
     - 0
     - Current
   * - tmb_mac
     - 11,167
     - 1,635.0
     - 0
     - Not measured on the current RTL (figures of 85236bc)
   * - tmb_ctl_proto
     - 31,671
     - 4,937.3
     - 2
     - Not measured on the current RTL (figures of 85236bc)
   * - tmb_timer
     - 26,529
     - 5,083.2
     - 5
     - Not measured on the current RTL (figures of 85236bc)
   * - tmb_rx_parse
     - 53,852
     - 11,016.7
     - 1
     - Not measured on the current RTL (figures of 85236bc)
   * - tmb_tcp_rx
     - 61,030
     - 13,252.7
     - 2
     - Not measured on the current RTL (figures of 85236bc)
   * - tmb_host
     - 123,070
     - 18,012.7
     - 8
     - Not measured on the current RTL (figures of 85236bc)
   * - tmb_retx_buf
     - 213,688
     - 114,591.1
     - 32
     - Not measured on the current RTL (figures of 85236bc)
   * - tmb_spec_tx
     - 174,647
     - 39,944.3
     - 10
     - 6187f79, from ``make synth-unit UNIT=tmb_spec_tx`` (168,595 cells
       and 39,333.3 um2 on fea18ee). Not measured on the current RTL
   * - tmb_tcp_state
     - 318,846
     - 42,702.7
     - 8
     - Not measured on the current RTL (figures of 85236bc)
   * - Top-level glue
     - 124
     - 11.4
     - 0
     - Current
   * - Sum of the units and the glue
     - 1,129,505
     - 263,302
     - 64
     - Not measured on the current RTL (figures of 85236bc)
   * - tmb_top in one run
     - 1,133,840
     - 263,495
     - 64
     - Not measured on the current RTL (figures of 85236bc)

The 64 RAM macros take 118,560 um2 of the area. The timing steps of
``make synth`` (the unit timing of every unit and the top-level run of
section 4) have not been run on the current RTL.

7.2 Unit timing
---------------

Each unit below was taken to ``3_4_place_resized`` by ``make synth-unit
UNIT=u``. The cell count is the count after ``repair_design``. tmb_retx_buf
and tmb_tcp_state have no whole-unit figure and are given by submodule in
section 7.3, where tmb_spec_tx is also given by submodule.

.. list-table::
   :header-rows: 1
   :widths: 14 9 9 6 9 9 9 7 28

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
     - 2,105
     - +299.5
     - 0
     - +1,510.1
     - +299.5
     - +831.7
     - none
     - 938581f, an earlier RTL of the unit (see below)
   * - tmb_tx_sched
     - 8,391
     - +448.0
     - 0
     - +1,389.2
     - +458.9
     - +448.0
     - none
     - Current
   * - tmb_mac
     - 12,866
     - +19.7
     - 0
     - +934.2
     - +19.7
     - +268.0
     - none
     - Current
   * - tmb_ctl_proto
     - 70,565
     - +369.7
     - 0
     - +369.7
     - +471.5
     - +490.0
     - none
     - Not measured on the current RTL (figures of 1c2e3e1)
   * - tmb_timer
     - 32,721
     - +453.4
     - 0
     - +646.1
     - +609.2
     - +453.4
     - none
     - Not measured on the current RTL (figures of 0d15a2c)
   * - tmb_rx_parse
     - 56,773
     - +332.3
     - 0
     - +891.2
     - +332.3
     - +704.6
     - none
     - Not measured on the current RTL (figures of d84867b)
   * - tmb_tcp_rx
     - 59,796
     - +255.6
     - 0
     - +487.3
     - +349.2
     - +255.6
     - none
     - Not measured on the current RTL (figures of 0a43556)
   * - tmb_host
     - 65,015
     - +176.8
     - 0
     - +703.4
     - +211.2
     - +176.8
     - none
     - a60c738, session configuration in register files, before the bypass register of ``tmb_sess_ram`` took every write
   * - tmb_spec_tx
     - 194,664
     - -1,576.0
     - -2,276,593.7
     - -746.4
     - -1,084.1
     - -1,292.9
     - -1,576.0
     - 6187f79. Not measured on the current RTL (see section 7.3)

The RTL of tmb_tag has changed since 938581f only in its type parameters
and in one one's-complement function taken from ``tmb_pkg``, which
synthesize to the same logic. Its routed layout (section 7.5) is of the
current RTL.

7.3 Submodule timing
--------------------

tmb_retx_buf and tmb_tcp_state have no whole-unit figure. With its flop
tables, tmb_spec_tx stopped in the power grid step with PDN-0179 at 257,085
instances. With its session copies in register files it passes that step
with the same config, and since the unit timing script writes its summary
ahead of the timing model, its whole-unit run finishes in about 80 minutes
on a loaded build machine (section 7.2). On fea18ee the run gave 188,910
cells after ``repair_design``, WNS -1,715.2 ps, TNS -3,222,850.0 ps,
reg2reg -975.0 ps, in2reg -1,384.4 ps, reg2out -1,487.5 ps and in2out
-1,715.2 ps. Its summary was written 3 minutes into the timing step and
the timing model (``timing.lib``) 6 minutes after that. Earlier runs of
tmb_spec_tx and tmb_retx_buf were stopped in the first timing update, whose time grows with
the square of the input port count (11,000 to 25,600 bits), and that of
tmb_tcp_state in macro placement. The three units are timed submodule by
submodule with ``make synth-unit UNIT=<wrapper>``, through the wrappers of
``syn/wrap``. A wrapper holds in
flops what its submodule reads from the registers of its neighbours, and
holds the register-file copies of the session tables that its submodule
reads with their macros, so a path that crosses from one wrapper into
another is timed only up to those flops. The wrappers are listed below.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Wrapper
     - Contents
   * - tmb_spec_tpl_wrap
     - Template store of tmb_spec_tx, with the context state and the
       builder's slot register in flops
   * - tmb_spec_build_wrap
     - Frame builder of tmb_spec_tx, with the late-field registers and the
       pending field in flops
   * - tmb_spec_ctx_wrap
     - Order contexts of tmb_spec_tx with tmb_spec_sess, tmb_spec_fld (its
       ports only) and tmb_spec_hdr
   * - tmb_retx_send_wrap
     - Reader and frame builder of tmb_retx_buf together, because
       ``offer_ok`` and ``pop`` run from one to the other and back in a
       cycle
   * - tmb_retx_capture_wrap
     - Capture of tmb_retx_buf
   * - tmb_retx_tables_wrap
     - Session table copies of tmb_retx_buf with their read ports
   * - tmb_tcp_pipe_wrap
     - Pipeline of tmb_tcp_state with the compare and congestion stages, the
       TCB RAM, the ring, the retransmit request, the timer arm and the
       write-back outputs
   * - tmb_tcp_ctrl_wrap
     - Control-segment source of tmb_tcp_state with its builder and the
       receive mirror
   * - tmb_tcp_issue_wrap
     - Issue stage of tmb_tcp_state with the configuration and mirror tables
       and their issue read ports, the TCB RAM, the ring and the busy, FIN
       and close flags

The results of the wrappers are listed below.

.. list-table::
   :header-rows: 1
   :widths: 18 9 9 10 8 8 8 8 22

   * - Wrapper
     - Cells
     - WNS (ps)
     - TNS (ps)
     - reg2reg
     - in2reg
     - reg2out
     - in2out
     - RTL
   * - tmb_spec_tpl_wrap
     - 23,889
     - +128.1
     - 0
     - +521.5
     - +221.8
     - +128.1
     - none
     - Not measured on the current RTL (figures of 94fb281)
   * - tmb_spec_build_wrap
     - 38,371
     - -813.6
     - -1,590.1
     - +475.9
     - +109.9
     - +60.6
     - -813.6
     - 74eaef3. Its two failing paths were removed since, and it was not run again
   * - tmb_spec_ctx_wrap
     - 128,804
     - -1,432.2
     - -650,863.6
     - -390.7
     - -895.6
     - -152.7
     - -1,432.2
     - d3ef4fe, with the load taken into registers. On 6187f79, before the
       reservation change: 127,431 cells, WNS -1,444.7, TNS -512,320.8,
       reg2reg -455.2, in2reg -857.7, reg2out -147.6
   * - tmb_retx_send_wrap
     - 88,773
     - +140.0
     - 0
     - +424.3
     - not recorded
     - +462.5
     - none
     - Register-file copies inside the wrapper, before the bypass register of ``tmb_sess_ram`` took every write
   * - tmb_retx_capture_wrap
     - 23,848
     - +551.2
     - 0
     - +1,240.9
     - +551.2
     - +820.4
     - none
     - Not measured on the current RTL (figures of 1f79c45)
   * - tmb_retx_tables_wrap
     - 20,590
     - +131.1
     - 0
     - not recorded
     - not recorded
     - not recorded
     - none
     - Register-file copies, before the bypass register of ``tmb_sess_ram`` took every write
   * - tmb_tcp_pipe_wrap
     - 45,033
     - +183.5
     - 0
     - not recorded
     - not recorded
     - not recorded
     - none
     - c8d1811, with the issue copy in register files
   * - tmb_tcp_ctrl_wrap
     - 60,774
     - +16.4
     - 0
     - +513.6
     - +16.4
     - not recorded
     - none
     - Control copies in register files
   * - tmb_tcp_issue_wrap
     - 23,966
     - +5.3
     - 0
     - not recorded
     - not recorded
     - +5.3
     - none
     - a3b985c, before the hold through the reset sweep and the bypass change

The worst paths of the failing runs are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Wrapper
     - Worst path
   * - tmb_spec_ctx_wrap
     - ``ord_dec_tdata`` to ``adm_rd`` (-1,444.7 ps), the change of template
       into the descriptor RAM address, an input-to-output path by design
       (``doc/arch/spec_tx.rst`` section 8). The worst input-to-register
       path runs from ``commit_wb`` into ``reserved_q`` (-857.7 ps), the
       worst register path from the one-hot query session through the
       admission checks into ``reserved_q`` (-455.2 ps), and ``pause_prio``
       reaches ``reserved_q`` with -741.1 ps and the load registers with
       -419.8 ps, where ``repair_design`` drives the one-hot pick through a
       chain of about 20 buffers. Up to 66893fb the wrapper brought the
       load out on a port, and the path from ``pause_prio`` through the pick
       to that port failed by -1,520.4 ps. These paths are of 6187f79. On
       d3ef4fe, with the reservation sums formed ahead of the enables, the
       register paths improve to -390.7 ps, but the input-to-register paths
       reach -895.6 ps and TNS grows. That path runs from ``pause_prio``
       through the admission enable into a ripple carry chain of
       ``reserved_q``, so synthesis has shared the four sums back into one
       adder behind the select
   * - tmb_spec_tx (whole unit, 6187f79)
     - ``ord_fld_tdata`` through the late-field compare to ``spec_abort``
       (-1,576.0 ps), an input-to-output path by design. The decision port
       reaches ``spec_commit`` with -1,372.8 ps, and the field merge of the
       builder reaches ``spec_beat`` from the pending field register with
       -1,292.9 ps. The worst input-to-register and register paths run
       from ``pause_prio`` and the template store state through the
       admission checks into the reservation adders of ``reserved_q``
       (-1,084.1 ps and -746.4 ps), and the next group through the
       field-map select of tmb_spec_fld into ``fld_value`` (-889.7 ps). On
       fea18ee the ``fld_value`` group was the worst (-1,384.4 ps and
       -975.0 ps). The reservation update (d3ef4fe) and the field-map
       select (f657302) were taken off the admission checks after this run
       and have not been timed whole

7.4 Paths between units
-----------------------

The paths between units have not been timed on the current RTL. The last
top-level run of section 4 was made on an RTL before the per-session tables
were shared by write-back, with timing models of tmb_tag, tmb_tx_sched,
tmb_mac, tmb_ctl_proto, tmb_timer and tmb_rx_parse and the other five units
as black boxes. Its figures are listed below.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Path
     - Setup WNS (ps)
     - RTL
   * - Worst path of tmb_top (XGMII TX outputs of tmb_mac)
     - +839.6
     - Not measured on the current RTL (before the table write-back change)
   * - Worst path between two units (``arp_desc`` of tmb_ctl_proto through
       ``arp_ready`` of tmb_tx_sched and back)
     - +1,159.4
     - Not measured on the current RTL (before the table write-back change)

The wiring of the top was ideal. Paths through the five black boxes were
not timed, so the top-level step of ``make synth`` fails until every unit
has a timing model.

7.5 Layout
----------

The routed results of ``make pnr UNIT=u`` are listed below. Cells count
every leaf instance of the final layout, tap, fill and hold buffer cells
included, and nets count the signal nets with at least two pins. Slack is
read with the parasitics that OpenRCX extracted.

.. list-table::
   :header-rows: 1
   :widths: 14 8 8 9 6 16 16 23

   * - Unit
     - Cells
     - Nets
     - Unrouted
     - DRC
     - Setup WNS WC / BC (ps)
     - Hold WNS WC / BC (ps)
     - RTL
   * - tmb_tag
     - 4,898
     - 2,267
     - 0
     - 0
     - +416.6 / +722.4
     - +3.9 / +11.3
     - Current
   * - tmb_tx_sched
     - 19,627
     - 9,741
     - 0
     - 0
     - +429.3 / +724.1
     - +17.4 / +10.7
     - Current
   * - tmb_mac
     - 31,759
     - 13,401
     - 0
     - 0
     - +174.3 / +616.7
     - +26.1 / +11.9
     - Current
   * - tmb_timer
     - 80,647
     - 31,037
     - 0
     - 0
     - +220.3 / +601.6
     - +65.0 / +18.3
     - 0c7f40d, before the hold point of its expiries
   * - tmb_ctl_proto
     -
     -
     -
     -
     -
     -
     - Not measured on the current RTL

tmb_tx_sched was laid out with the check script of commit 034c6cc, which
did not yet check the port delays. In tmb_tag and tmb_mac every timed port
has both a minimum and a maximum delay. Of the 994 port bits of tmb_tag, 269
are timed and 725 have no timed path (``rst_n``, 663 bits of ``glb_cfg``,
41 bits of ``in_beat`` and ``in_desc`` and 20 bits of ``out_beat``). Of the
1,344 port bits of tmb_mac, 508 are timed and 836 have no timed path
(``rst_n``, 652 bits of ``glb_cfg``, 79 bits of ``tx_beat`` and
``tx_start``, ``tx_valid`` and 103 output bits of ``macctl_beat``,
``macctl_desc`` and ``stat_out``).

The layout of tmb_timer took 3 hours 50 minutes on the shared build
machine. Of its 823 port bits, 94 are timed with both delays and 729 have
no timed path. Its RTL has since gained the hold point of interface section
10.5.5, and it was not laid out again. The last layout of tmb_ctl_proto did
not finish, and the six other units are past 40,000 cells and are not laid
out at full size.

7.6 Gate-level test
-------------------

The steps of ``make gate`` were run one by one at 8 sessions on the RTL of
the reduced build before the per-session tables moved into register files,
so none of the results below is of the current RTL. They are listed below.

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - Step
     - Result
     - Run time
   * - Synthesis of tmb_top at 8 sessions
     - 529,344 cells, 14 fakeram7_256x256, 10 fakeregfile_128x64,
       113,001 um2 of cell area
     - 70 min, 1.9 GB
   * - Reset from X in Icarus
     - 143 of 143 checks pass
     - 14 min, 6.4 GB
   * - Top-level test of the C++ testbench on the netlist in Verilator
     - Not run. The Verilator build was stopped after 45 minutes, still in
       its own passes
     - 

The earlier full-size netlists of ``make synth`` (1,129,505 cells) passed
the reset checks of that bench, which then had 140 checks, in 5 minutes
with a peak of 14.2 GB.
