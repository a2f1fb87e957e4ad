=====================================
Tombolo-TOE Code Coverage
=====================================

1 Method
========

Code coverage is measured with Verilator (``--coverage-line`` and
``--coverage-user``) over every unit testbench under ``dv/unit`` and every
top-level test in ``dv/tests/*.list``. ``scripts/run_coverage.sh`` builds each
unit testbench as the unit test run does. It builds the top-level testbench
once with coverage and with the cover modules of ``dv/coverage`` bound into
``tmb_top``, and runs every listed test and seed on that one build. The data
files are merged with ``verilator_coverage``, an annotated copy of every
source file is written to ``annotated/`` in the build folder, and
``scripts/coverage_report.py`` prints the figures.

A line point is a Verilator line-coverage block, a run of procedural
statements entered together. A branch point is one arm of an ``if``,
``else`` or ``case`` item. Continuous assignments carry no point of their
own. Only points in ``rtl/`` count toward the line and branch figures, and
the macro simulation models in ``rtl/macros`` are left out. A point reached
in any instance of a module, in any testbench, counts as covered. The figures
are given per RTL folder (a unit, or ``common``, ``mem`` and ``top``) and in
total.

The target is 90% of the line points and 90% of the branch points in every
unit and in total, and every cover point hit. The report exits non-zero when
a unit or the total is below 90%, a cover point has no hit and is not listed
as a known miss, a test fails, a data file is missing, or a line of a data
file or of the exclusion file cannot be parsed. A test named in
``dv/tests/known_failures.list`` may fail without failing the run.

Excluded points and known misses are listed in ``dv/coverage/exclusions.txt``,
one to a line with its reason. An excluded point is named by file and by the
function or task that holds it, and a known miss by ``cover`` and the cover
point name. The report finds the function or task in the file from its
header line to its end line on every run, so an exclusion follows its code
when lines move. The report fails on a line without a reason, on a name
found in its file other than exactly once, on an exclusion that removes no
point, and on an excluded point or a known miss that was hit. It prints the
line range and the number of points that each exclusion removed. The
exclusions in force are listed below.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Code
     - Reason
   * - ``rtl/mac/tmb_crc32_step.sv`` function ``crc_bits``
     - Called only by ``make_table``, so it runs only at elaboration
   * - ``rtl/mac/tmb_crc32_step.sv`` function ``make_table``
     - Builds the CRC tables of the ``TABLE`` parameter at elaboration, so
       simulation never enters it
   * - ``rtl/mac/tmb_crc32_step.sv`` function ``check_value``
     - Check value of the elaboration-time table check (``g_table_check``),
       never run in simulation

The top-level testbench owns its own simulation context and destroys it
before the program exits, so the cover module writes the data file from its
final block through ``dv/coverage/write_coverage.cpp``. The C++ testbench of
the host registers writes its data from an exit handler in the same file.

2 Cover points
==============

The cover points of the test plans are ``cover property`` statements in
``dv/coverage/tmb_cover_top.sv``, bound into ``tmb_top`` by
``dv/coverage/tmb_cover_bind.sv``. They read the top-level ports, the
channels between units and a few unit registers, and decode XGMII and
Ethernet headers on their own. Each bin is written out as its own cover
property, because Verilator counts the points of a generate loop together.
The cover points and the test plan items they measure are listed below.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Cover points
     - Condition
   * - ``c_term_<mode>_lane<n>`` (24)
     - /T/ in XGMII lane n of a frame whose EtherType on the wire shows tag
       mode none, C-tag or S-tag
   * - ``c_start_<mode>_lane0``, ``_lane4`` (6)
     - /S/ in lane 0 or 4 for each tag mode
   * - ``c_tag_end_lane7_ctag``, ``_stag``
     - A tagged frame whose last beat out of the tagger fills lane 7
   * - ``c_adm_<code>`` (8)
     - Every admission code on the status channel
   * - ``c_abort_s0`` to ``c_abort_s24``
     - An abort decision for an order frame accepted in cycle S+k, where S
       is the grant, k from 0 to 24 (the decision deadline of a 182-byte
       frame)
   * - ``c_abort_at_checksum_beat``
     - An abort accepted in the cycle in which beat 6, which holds the TCP
       checksum, leaves the frame builder
   * - ``c_abort_queued_before_grant``, ``_at_grant``, ``_after_grant``
     - An abort of an order queued behind a committed frame on the wire,
       ending it before its grant, in the grant cycle or after it
   * - ``c_change_idle_port``, ``c_change_queued``
     - A change of template with the wire idle, and for a queued order
       while another frame is on the wire
   * - ``c_syn_mss``, ``_mss_ws``, ``_mss_ws_ts``, ``_no_options``
     - The peer's SYN carries MSS, MSS and window scale, all three, or none
   * - ``c_port_clash_established``, ``_time_wait``
     - A drawn port matches the 4-tuple of an ESTABLISHED or a TIME_WAIT
       session and is drawn again
   * - ``c_lfsr_read_after_reset``
     - An APB read of LFSR_LO or LFSR_HI in the first cycle after the
       internal reset ends
   * - ``c_ack_delayed``, ``c_ack_now``, ``c_ack_dup``, ``c_hole_fill``
     - Each ACK request of an accepted segment, and a reorder slot drained
       after its hole is filled
   * - ``c_drop_<kind>`` (6)
     - Bad FCS, /E/, runt, oversize, bad IP and bad TCP checksum counted
   * - ``c_rx_one_vlan``, ``c_rx_two_vlans``, ``c_rx_ipv4_options``,
       ``c_rx_cam_miss``
     - Received frames with one and two VLAN tags, IPv4 with options, and a
       4-tuple CAM miss
   * - ``c_rcv_wrap_wscale14``
     - An accepted segment that spans 2^32 in receive sequence space, with
       window scale 14 configured
   * - ``c_snd_wrap_wscale14``
     - A peer ACK that advances snd_una across 2^32, with window scale 14
   * - ``c_ring_reused``
     - A commit that takes a session past 4,096 bytes since it was
       established
   * - ``c_fin_behind_order``
     - CLOSE taken while an order of the session is on the wire or
       unacknowledged
   * - ``c_fast_retx_backpressure``
     - Fast retransmit counted while received payload is held back by rxp
   * - ``c_rto_order_overlap``
     - After a retransmission timeout, the retransmit reader is active in a
       cycle in which an order frame is captured
   * - ``c_rto_bank_contention``
     - After a retransmission timeout, a capture write holds a bank that
       the retransmit reader still has to read
   * - ``c_zero_window_spec_pending``
     - A zero window arrives while an order of the session is in flight
   * - ``c_persist_backoff``, ``c_persist_expiry``,
       ``c_persist_small_window``
     - Persist re-armed with a longer delay, persist expiry, and persist
       armed with a window below one order and nothing in flight
   * - ``c_pin_ack_race``
     - The retransmit pin is taken in the cycle of an ACK write-back that
       moves snd_una of the same session
   * - ``c_pause_one_priority``
     - An engine ACK leaves while another priority is paused
   * - ``c_reset_rx_frame``
     - Reset asserted while a frame is on XGMII RX

The lost window update of the persist tests is made by the link model and is
not visible in the RTL. The cover points count the persist expiry that it
causes. The eight cover points of the formal property modules
(``dv/unit/formal_props``) are counted as well.

3 Results
=========

The figures below were measured by ``make coverage`` in ``.ci/run`` on the
RTL of 7ec5430, with eight jobs. Its tests took 622 seconds. Every unit
testbench and every top-level run of the lists in ``dv/tests`` passed,
except tcp_fast_retransmit_rx_load, a known failure whose data is merged
with the rest.

.. list-table::
   :header-rows: 1

   * - Unit
     - Line points
     - Lines
     - Branch points
     - Branches
   * - common
     - 26 of 26
     - 100.0%
     - 54 of 54
     - 100.0%
   * - ctl_proto
     - 145 of 145
     - 100.0%
     - 246 of 246
     - 100.0%
   * - host
     - 254 of 257
     - 98.8%
     - 236 of 240
     - 98.3%
   * - mac
     - 69 of 70
     - 98.6%
     - 150 of 150
     - 100.0%
   * - mem
     - 10 of 10
     - 100.0%
     - 8 of 8
     - 100.0%
   * - pkg
     - 11 of 12
     - 91.7%
     - 2 of 2
     - 100.0%
   * - retx_buf
     - 145 of 145
     - 100.0%
     - 185 of 186
     - 99.5%
   * - rx_parse
     - 99 of 99
     - 100.0%
     - 191 of 192
     - 99.5%
   * - spec_tx
     - 263 of 265
     - 99.2%
     - 368 of 370
     - 99.5%
   * - tag
     - 11 of 12
     - 91.7%
     - 34 of 34
     - 100.0%
   * - tcp_rx
     - 57 of 58
     - 98.3%
     - 135 of 136
     - 99.3%
   * - tcp_state
     - 223 of 229
     - 97.4%
     - 468 of 480
     - 97.5%
   * - timer
     - 26 of 26
     - 100.0%
     - 44 of 44
     - 100.0%
   * - tx_sched
     - 37 of 37
     - 100.0%
     - 32 of 32
     - 100.0%
   * - Total
     - 1,376 of 1,391
     - 98.9%
     - 2,153 of 2,174
     - 99.0%

Every unit and the total meet the target. The three exclusions removed 9
line points and 2 branch points of ``tmb_crc32_step``, none of which was hit
in either of its instances.

All 123 cover points were hit, and none is excluded. ``c_order_waits`` of
the scheduler props, an order that waits the longest time that
``a_order_grant`` allows, is hit once by tb_formal_props.

4 Running
=========

``make coverage`` runs ``scripts/run_coverage.sh`` with ``JOBS`` parallel
runs (``COVERAGE_JOBS``). The top-level build uses two compile jobs and runs
while the unit testbenches are built. The script prints the verdict of every
run, then the figures per unit, every cover point with its hit count, and
the verdict. The summary is also written to ``summary.txt`` in the build
folder.
