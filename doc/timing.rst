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
     - 108,091
     - 102,286.5
     - 38
     - 023aa79, by ``make synth-unit UNIT=tmb_retx_buf`` (section 7.2)
   * - tmb_spec_tx
     - 174,647
     - 39,944.3
     - 10
     - 6187f79, from ``make synth-unit UNIT=tmb_spec_tx`` (168,595 cells
       and 39,333.3 um2 on fea18ee). Not measured on the current RTL
   * - tmb_tcp_state
     - 134,908
     - 24,933.1
     - 24
     - a30a5dc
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
UNIT=u``. The cell count is the count after ``repair_design``. tmb_spec_tx
and tmb_retx_buf have no whole-unit figure and are given by submodule in
and tmb_tcp_state have no whole-unit figure and are given by submodule in
section 7.3.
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
     - 138,080
     - -30.4
     - -33.0
     - +90.8
     - -30.4
     - -2.6
     - none
     - 023aa79. The two failing paths were changed in 66fe3be, which was not timed as a whole unit (see below)

The first whole-unit run of tmb_retx_buf, on the RTL before 023aa79, reached
141,477 cells after ``repair_design`` and failed with -367.7 ps (TNS
-25,083.1 ps, in2reg -157.1 ps, reg2out +202.9 ps). Its failing paths fell in
five groups, each changed in 023aa79 without adding a cycle:

* The bypass select of the connection copy fanned out over the 145-bit
  record through about 1 ns of buffers ahead of the clip compares and the
  range register (-367.7 ps). snd_una and snd_max moved into a register file
  of their own.
* The request port ran through a 20-bit increment of the upper request end
  (-157.1 ps). The increment now runs from its register in R1.
* The odd-start byte swap sat ahead of the payload adders, on a select that
  reached every byte of every bank (-62.3 ps). The bytes are now swapped as
  the read data is registered.
* The write valids of the session copies drove the bypass enables of every
  record bit ahead of the register-file read enables (-59.8 ps). The bypass
  register of ``tmb_sess_ram`` now loads in every cycle.
* The capture bank enables were decoded in the cycle the reader used them,
  through to the FIFO count (-6.7 ps). The capture now hands the reader
  registered busy flags.

On 023aa79 two paths still fail. ``retx_ready`` reaches the FIFO count
through the buffer tree of the builder's beat load (-30.4 ps), and the sweep
flag of the configuration copy, which drives every bit of its write mux,
reaches ``req_ready`` (-2.6 ps). 66fe3be forms ``pop`` from its own terms,
selects the FIFO count with it last, and takes ``req_ready`` from a counter
and flag of its own. The whole unit was not run on 66fe3be for lack of time.
``make synth-unit UNIT=tmb_retx_send_wrap`` on 66fe3be, which holds both
paths with the reader, the builder and the session copies, meets with
+226.7 ps (section 7.3), with ``retx_ready`` to the FIFO count no longer
among the ten worst paths and +549.2 ps into the outputs. Both runs wrote
the timing model. In the run on 023aa79 the summary was written about 40 seconds
after the placed design, and ``timing.lib`` about 30 seconds after the
summary, and the whole run took 66 minutes on a loaded
machine.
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

The first whole-unit run of tmb_tcp_state, on fea18ee with its mirror and
configuration copies in 24 fakeregfile_64x64 macros, passed macro placement
and reached 156,917 cells after ``repair_design``. It missed setup by
495.0 ps (TNS -5,910.6 ps, reg2reg -198.2 ps, in2reg -495.0 ps, reg2out
+259.2 ps, no in2out path). Its failing paths are listed below with the
change that removed each of them.

.. list-table::
   :header-rows: 1
   :widths: 45 12 43

   * - Path
     - Slack (ps)
     - Change
   * - ``cmd.session`` through the 64:1 mux of the session states into the
       closed flag of the command register
     - -495.0
     - The closed test of every session is registered, and the command
       register selects one in the cycle after the transfer
   * - Bypass select of the issue copy of the mirror, with its 226 loads,
       through the fast-retransmit compare into ``retx_req``
     - -198.2
     - The issue port has no bypass, because no write-back meets the issue
       of its own session
   * - Event kind of stage B through the open decode, which also clears
       the TCB, into the first congestion stage
     - -25.7
     - The open of a closed session has a flop of its own for the
       congestion inputs

The RTL of a30a5dc meets setup with +93.2 ps in the row above. Its worst
path runs from the input ``scfg_wr_valid`` into the enables of the 4-tuple
flops of tmb_tcp_tables (in2reg). The run took 46 minutes from synthesis to
the summary on a shared build machine, of which macro placement took 29
seconds, and the timing model ``timing.lib`` was written 41 seconds after
the summary.

7.3 Submodule timing
--------------------

tmb_spec_tx and tmb_retx_buf have no whole-unit figure. With its flop
tables, tmb_spec_tx stopped in the power grid step with PDN-0179 at
tmb_spec_tx and tmb_tcp_state have no whole-unit figure, and tmb_retx_buf
has one only since 023aa79 (section 7.2). With
its flop tables, tmb_spec_tx stopped in the power grid step with PDN-0179 at
257,085 instances. With its session copies in register files (3094d1a) it
passed the power grid step with the same config and reached 188,867
instances after ``repair_design`` (10 macros, 41,711 um2), and the run was
stopped in its timing update for lack of time. Earlier runs of tmb_spec_tx and
tmb_retx_buf were stopped in the first timing update, whose time grows with
the square of the input port count (11,000 to 25,600 bits). The two units
are timed submodule by submodule with ``make synth-unit UNIT=<wrapper>``,
through the wrappers of ``syn/wrap``. The wrappers of tmb_tcp_state are
kept for shorter runs, and its whole-unit figure is given in section 7.2.
A wrapper holds in flops what its submodule reads from the registers of its
neighbours, and holds the register-file copies of the session tables that
its submodule reads with their macros, so a path that crosses from one
wrapper into another is timed only up to those flops. The wrappers are
listed below.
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
     - 85,118
     - +226.7
     - 0
     - +646.6
     - +226.7
     - +549.2
     - none
     - 66fe3be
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
commit fea18ee, with the commands of the target and ``JOBS=2`` on a machine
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
