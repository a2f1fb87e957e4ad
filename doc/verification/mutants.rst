=====================================
Tombolo-TOE Mutation Testing
=====================================

1 Method
========

Mutation testing measures whether the unit tests would find a bug in the RTL.
A mutant is a one-line fault in a copy of the repository. It is run against
the unit test of the unit that owns the line, and the test must fail. The
faults are deliberate test bugs. They are applied only to copies under the
build folder and never to the product, which has no switch that enables them.

The mutants are kept in ``dv/mutants/mutants.tsv``. The table is committed
before any run. A row leaves it only when its mutant does not build or its
line is gone, and a later draw only adds rows. The units that take part are
listed in ``dv/mutants/enabled_units.txt`` with their unit tests. A unit is
added there in the change in which its unit test first passes.

2 Drawing the lines
===================

``scripts/mutants_draw.py`` reads every ``.sv`` file in the folders of the
enabled units. A candidate line is a line of logic, one statement that ends
on the line, to which one operator of section 3 applies. Blank lines,
comments, declarations, port lists and port connections, loop headers, the
reset condition, lines inside ``ifndef SYNTHESIS`` (the assertions) and lines
holding a tab, a backslash or a comment are never candidates.

A candidate is a control line when it is an ``if`` or ``case`` condition or
an assignment to a signal whose name names a state, a handshake or an enable
(``state``, ``valid``, ``ready``, ``req``, ``ack``, ``grant``, ``abort``,
``commit``, ``en``, ``we``, ``busy``, ``full``, ``empty``, ``push``, ``pop``,
``done``, ``hit``, ``go``, ``start``, ``clear``, ``pend``). All other lines
are data lines.

The candidates of each class are listed as ``file:line`` in file order, lines
already in the table (by file and line, or by file and text) are left out,
and GNU ``shuf`` draws the rows of each class. Its random source is a fixed
byte stream, the SHA-256 digests of ``SEED:CLASS:0``, ``SEED:CLASS:1`` and so
on, so a draw with the same seed on the same RTL gives the same rows. The
rows are appended after the highest existing number, under a comment line
that records the seed. ``--list`` prints the candidates and their faults.
The command of the second draw was::

   scripts/mutants_draw.py --seed tombolo-mutants-2 -n 2 --control 1

3 Operators
===========

Each drawn line gets the first operator of the list below that changes it.
An operator changes only the expression part of a line: the condition of an
``if`` or ``case``, or the right-hand side of an assignment.

.. list-table::
   :header-rows: 1

   * - Operator
     - Fault
   * - eq_ne, ne_eq
     - ``==`` to ``!=`` and the reverse
   * - lt_le, le_lt, gt_ge, ge_gt
     - ``<`` to ``<=``, ``<=`` to ``<``, ``>`` to ``>=``, ``>=`` to ``>``
   * - land_lor, lor_land
     - ``&&`` to ``||`` and the reverse
   * - not_drop
     - ``!x`` to ``x``
   * - add_sub, sub_add
     - Binary ``+`` to ``-`` and the reverse
   * - inv_drop
     - ``~x`` to ``x``
   * - and_or, or_and
     - Binary ``&`` to ``|`` and the reverse
   * - const_step
     - ``1'b0`` and ``1'b1`` swap, as do ``'0`` and ``'1``
   * - cond_negate
     - ``if (c)`` to ``if (!(c))``
   * - stuck_zero
     - The assigned expression to ``type(target)'(0)``, unless it is zero
       already

Rows M001 to M030 were drawn with an earlier version of the script, whose
list also held ``else_if_drop``, ``shl_shr``, ``shr_shl``, ``ternary_swap``
and ``index_shift``, and are kept as drawn.

4 Table
=======

Every row of ``dv/mutants/mutants.tsv`` has the columns below. Lines
starting with ``#`` are comments.

.. list-table::
   :header-rows: 1

   * - Column
     - Content
   * - id
     - ``M`` and a three-digit number, never reused
   * - unit
     - RTL folder of the unit that owns the file
   * - file, line
     - Path from the repository root and line number
   * - class
     - ``control`` or ``data``
   * - operator
     - Operator name from section 3
   * - old, new
     - Line text before and after the fault, without indentation
   * - test
     - Unit test in ``dv/unit`` that must catch the fault

5 Running the mutants
=====================

``make mutants`` runs ``scripts/run_mutants.sh``, ``JOBS`` copies at a time
(``MUTANT_JOBS``), each Verilator build with one compile job. Unit or test
names given as arguments select their rows. The script takes one snapshot of
``rtl``, ``dv/unit``, ``scripts`` and ``sw/include`` in the build folder. It
first runs each unit test that has rows on an unchanged copy, because a kill
means nothing when the test fails without a fault. For each row it then makes
a fresh copy, checks that the old text is still at the recorded line,
replaces that line, and runs ``scripts/run_unit_tests.sh`` in the copy for
the row's test, under a wall-clock limit of three times the unchanged run
plus 300 s. A row is judged as follows.

.. list-table::
   :header-rows: 1

   * - Result
     - Condition
     - Counted as
   * - killed
     - The test builds and fails at run time, by an assertion, a compare
       mismatch, its cycle watchdog or a simulator error
     - pass
   * - survived
     - The test passes
     - fail
   * - waived
     - The test passes and the row is in ``dv/mutants/waived.tsv``
     - neither
   * - no-build
     - The copy does not build. This is not a kill, and the row is removed
     - fail
   * - line gone
     - The old text is not at the recorded line. The detail names the lines
       where the text now is, if any
     - fail
   * - timeout
     - The run passes its wall-clock limit. This is not a kill
     - fail
   * - baseline
     - The unchanged copy fails its test
     - fail

The script writes ``summary.tsv`` (id, unit, test, result, detail) in the
build folder, prints ``mutants: N passed, N failed (N waived, N not run)``
and exits non-zero on any failure. A missing table, unit list or waiver
file, a missing tool, a malformed row, more than two waivers or a waiver
without a reason also fails the run.

6 Survivors
===========

A surviving mutant is handled in one of three ways. A test is added or
extended until it kills the mutant. Otherwise the mutant is shown to be
equivalent to the original design with eqy or mcy, and the proof is kept in
``dv/mutants`` under the row's id. At most two survivors may be waived in
``dv/mutants/waived.tsv``, each with its reason on its line. A waiver whose
mutant is later killed is removed.

7 Status
========

The table was drawn once with the seed ``tombolo-mutants-1`` (M001 to M030,
15 control and 15 data) and committed before any run. The first runs left
ten survivors. Six (M001, M007, M009, M018, M023, M029) were killed by new
unit-test cases, two (M014, M026) sat on redundant lines that were removed,
so those rows left the table, and M010 and M011 are waived.

The merge of the per-session table copies and the split of tmb_tcp_state
moved the lines of 16 rows, which were followed to their new places, two of
them into new files (M010 into ``tmb_tcp_retx_req.sv``, M020 into
``tmb_tcp_ctrl_build.sv``). No row left the table. The header placement
shared by tmb_retx_builder and tmb_tcp_ctrl_build later moved M022 into
``tmb_hdr_pkg.sv``, where retx_buf still catches it. A second draw with the
seed ``tombolo-mutants-2`` then added M031 (tx_sched, control) and M032
(spec_tx, data), so the table holds 30 rows, every unit enabled. The split
of tmb_spec_ctx then moved M018 into ``tmb_spec_pick.sv``, and the six
spec_tx rows were followed to their new lines. When tmb_tcp_state began to
drive ``rx_ctl`` from its write-back stage, the lines of M013 and M030 moved
down by six and were followed. The early first pass of tmb_retx_builder
added a term to the line of M004, whose old and new text now carry it. A
third draw with the seed ``tombolo-mutants-3``, taken from the lines of
``tmb_icmp_route.sv`` alone with the draw script's ``--under`` option, added
M033 (ctl_proto, control) and M034 (ctl_proto, data), so the table holds 32
rows. The timing changes of tmb_tcp_state moved the lines of M009, M013,
M016, M020 and M030, which were followed, and took the statement of M002
into the one-hot consume loop of tmb_tcp_ctrl_tx, whose old and new text now
index the loop's session. ``scripts/run_mutants.sh`` on the tcp_state and
timer rows of that RTL (commit 23a34c2) killed the nine tcp_state rows and
left M010 waived. The frame builder and context changes of tmb_spec_tx moved
M005, M018, M028 and M032, the reworked range spans of tmb_retx_builder
moved M004 again, and the reply-slot edits of the echo route moved M034 and
removed the statement of M033, which was followed to the statement that now
forms the same destination (``back_dst <= usable ? list[count] : source;``).
Each was followed to its line, and the runs of the three units on their
branches killed every one of these rows.

With the per-session tables of tmb_tcp_state in register files,
``scripts/run_mutants.sh`` on the tcp_state rows (commit fea18ee) killed
M010. With ``retx_pend_q`` reset to all ones, the retransmit stage reads its
copy of the mirror during the reset sweep, and the assertion
``a_no_read_in_sweep`` of ``tmb_sess_ram`` stops the run. Its waiver was
removed, so M011 is the only row waived. The timing changes of tmb_spec_tx,
tmb_retx_buf and tmb_tcp_state then moved the lines of M001, M005, M009,
M015, M018, M028 and M032, which were followed, and the byte swap of the
reader's read register took the statement of M021 into
``swap_mask(range.first_mask, range.odd)``, whose old text now carries it.

When ``rxd_ready`` of tmb_tcp_rx came to be formed from a run flop instead
of ``rst_n``, the line of M006 was removed, so that row left the table, which
now holds 31 rows. The timestamp echo and the ready of the control source of
tmb_tcp_state moved M002 and M020, which were followed. The timing changes
of tmb_tcp_state on 1a9f607 moved M009, M010, M013, M016 and M030, which were
followed, and ``scripts/run_mutants.sh`` on its tcp_state rows killed all ten.

``make mutants`` on the merged design printed
``mutants: 31 passed, 0 failed (1 waived, 0 not run)``. Every unchanged copy
passed its test first. The results per row are listed below.

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - Rows
     - Result
     - Caught by
   * - M001, M004, M015, M021, M022
     - killed
     - retx_buf: frame byte compare and the reader's start assertion
   * - M002, M008, M009, M012, M013, M016, M020, M023, M030
     - killed
     - tcp_state: peer checks, control frame compare, ISN model and the
       opener's handshake assertion
   * - M003
     - killed
     - rx_parse: dispatch decision assertion
   * - M005, M007, M018, M025, M028, M032
     - killed
     - spec_tx: end events, queued commits, deadline and admission compare
   * - M006
     - killed
     - tcp_rx: segment event compare (the handshake assertion that caught
       it before was removed when ``rxd_ready`` stopped depending on
       ``rxd_valid``). The row left the table after this run
   * - M017, M024, M027, M029
     - killed
     - mac: FCS verdict, pause frame bytes, received bytes, and the
       testbench cycle watchdog (M024)
   * - M019
     - killed
     - host_regs: register compare
   * - M031
     - killed
     - tx_sched: grant assertion
   * - M033, M034
     - killed
     - ctl_proto: echo reply byte compare (reply destination and route
       bytes)
   * - M010
     - killed
     - tcp_state: reset sweep assertion of ``tmb_sess_ram`` (since the
       tables moved into register files)
   * - M011
     - waived
     - Survives. Equivalent by argument, see below

In the continuous-integration run of a clean clone it took about five
minutes of wall time with eight jobs, after the coverage run. The waiver and its reason are in
``dv/mutants/waived.tsv``. The equivalence is not proved.

eqy was tried on both. For M011 it reported ``tmb_mac_rx`` and its mutant
equivalent, but it also reported equivalence for a mutant that sets the
reset value of ``out_valid_q`` to 1, which drives ``rx_valid`` high in the
first cycle after reset. Its partitions assume that registers matched by
name hold equal values, so a change of a reset value is outside what it
checks, and its result is not taken as a proof. For M010 the partitioning
of ``tmb_tcp_state`` had not finished after 15 minutes and was stopped. A
SymbiYosys miter of ``tmb_mac_rx`` and the M011 mutant, started from reset
with every output compared, found no difference by BMC to depth 12 (the
same miter finds the ``out_valid_q`` mutant at step 1), and PDR was stopped
undecided after 20 minutes. For M011 a side-by-side simulation of 15,591
random frames with 391 resets also showed no differing output cycle.
