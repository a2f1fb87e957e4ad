=====================================
Tombolo-TOE Verification
=====================================

1 Approach
==========

The block is verified at two levels. The hardest units have their own
self-checking testbenches under ``dv/unit``, each with expected values from a
model or an independent implementation written in the testbench. The whole
block is verified by a C++ Verilator testbench under ``dv/tb``, which holds one
transaction-level reference model of the order port, a peer TCP model on the
XGMII side with a link that can lose, reorder and duplicate segments, close
its window and send PFC and 802.3x pause, and three invariant checkers. The reference model, the peer and the
tests were written from the interface specification and the top-level ports,
without reading the RTL. Where the model and the RTL disagreed, the
specification decided which was changed.

Every top-level test writes pcapng files of both directions. Every FCS is
checked with zlib's crc32, and ``scripts/check_pcaps.sh`` runs tshark over
every capture and fails unless every committed frame decodes with valid IP and
TCP checksums and no lost-segment or out-of-order flag appears that the test
did not cause. Aborted frames are recorded with an error flag and excluded by
that flag. Assertions are on in every run, and a cycle watchdog fails a test
that stops making progress.

2 Test plans
============

The test plans, with the cover points of each test, are kept per area in the
documents listed below.

.. list-table::
   :header-rows: 1

   * - Area
     - Document
   * - Order port, transmit path, targets of the transmit side
     - ``doc/verification/tx.rst``
   * - Connection, receive path, invariants, targets of the receive side
     - ``doc/verification/tcp.rst``
   * - Random soak over all sessions, transmit busy with orders and ACKs
     - ``doc/verification/soak.rst``
   * - Formal proofs
     - ``doc/verification/formal.rst``
   * - Line and branch coverage
     - ``doc/verification/coverage.rst``
   * - Mutants
     - ``doc/verification/mutants.rst``
   * - Protocol models
     - ``doc/models.rst``

The limits of the testbench's models are listed in ``doc/verification/limits.rst``.

3 Unit testbenches
==================

The unit testbenches are listed below. ``make test-unit`` builds and runs all
of them at 64 sessions. Each runs once with the default seed, and once more
for every seed listed in its ``seeds`` file (``+verilator+seed+N``), where it
has one. ``make test-unit-reduced`` builds and runs the benches of
``dv/unit/host_regs``, ``dv/unit/retx_buf`` and ``dv/unit/spec_tx`` again at
8 sessions.

.. list-table::
   :header-rows: 1

   * - Testbench
     - Unit
     - Reference
   * - ``dv/unit/spec_tx``
     - tmb_spec_tx
     - Behavioural scheduler, MAC, retransmit buffer and TCB stand-ins, and
       checksums computed from the frame bytes
   * - ``dv/unit/tx_sched``
     - tmb_tx_sched
     - Reference arbiter
   * - ``dv/unit/tag``
     - tmb_tag
     - IP checksum recomputed from scratch
   * - ``dv/unit/mac``
     - tmb_mac
     - Bitwise CRC-32, transmit looped into receive
   * - ``dv/unit/rx_parse``
     - tmb_rx_parse
     - Independent frame builder, checksums and dispatch model
   * - ``dv/unit/tcp_rx``
     - tmb_tcp_rx
     - Receive sequence model
   * - ``dv/unit/tcp_state``
     - tmb_tcp_state
     - Peer written in the testbench and an independent LFSR
   * - ``dv/unit/timer``
     - tmb_timer
     - Deadline model
   * - ``dv/unit/retx_buf``
     - tmb_retx_buf
     - Ring model read through the RAM models, checksums recomputed
   * - ``dv/unit/ctl_proto``
     - tmb_ctl_proto
     - Replies and ARP requests built independently in the testbench, cache
       outcomes from the rules of the specification
   * - ``dv/unit/host_regs``
     - tmb_host
     - Register table of ``sw/include/tmb_regs.h``, a resolver model for
       ARP-mode opens

4 Make targets
==============

The targets that run the checks are listed below. CI runs ``lint``, ``test``,
``elab``, ``formal``, ``coverage`` and ``mutants``.

.. list-table::
   :header-rows: 1

   * - Target
     - Runs
   * - ``make lint``
     - Verilator ``-Wall`` and slang ``-Wextra`` on the whole design at 64
       and at 8 sessions, with the waivers in ``rtl/lint``
   * - ``make test``
     - Every unit testbench, the testbenches of tmb_host's registers,
       tmb_retx_buf and tmb_spec_tx again at 8 sessions (``make
       test-unit-reduced``), every top-level test in ``dv/tests/*.list``
       except ``reduced.list``, then the reduced build and the tests of
       ``dv/tests/reduced.list`` on it
   * - ``make elab``
     - Yosys elaboration at 64 and at 8 sessions: no latch, combinational
       loop, undriven or multiply driven net
   * - ``make mutants``
     - The mutants of ``dv/mutants/mutants.tsv`` against their unit tests
   * - ``make formal``
     - The SymbiYosys proofs under ``formal``
   * - ``make coverage``
     - Line, branch and cover-point coverage of the unit and top-level
       tests
   * - ``make perf``
     - The receive-rate target over 200,000 frames, and the soak over more
       seeds and longer runs (``scripts/run_soak.sh``)
   * - ``make model``
     - The Murphi models

4.1 Reduced build
-----------------

The reduced build is the same RTL with ``TMB_SESSIONS`` set to 8, so every
session table, the CAM and the session bitmaps of the timer wheel hold 8
entries and the session fields are 3 bits wide. ``make test-reduced`` builds
it in ``build/top_s8`` and runs the tests of ``dv/tests/reduced.list``. The
Makefile passes the session count of each build to the harness as
``TMB_BUILD_SESSIONS``, from the same make variable as the RTL define, and the
harness sizes the session field of the order request and the sessions a
test may use (``tmb_tb::kSessions``) from it. A build that does not pass it
stops with a compile error.

``reduced_orders_retx`` opens session 0 and the highest session of the
build, commits three orders on each, which the peer acknowledges, then loses
three orders of the highest session on the way to the peer. Three duplicate
ACKs bring them back in one fast retransmission. The test runs with every
check of the harness (FCS, IP and TCP checksums through tshark, the order
and TCP models, and the invariant checkers), and uses no session above the
build's count, so it runs on both builds. It is also the test of the
gate-level run (``doc/timing.rst`` section 6). reset_sweep_first_access and
test_tx_reset also run on the reduced build. The testbench takes the length
of the reset sweep (one cycle a session) and the width of the request's
session field from the build's session count, not from the register header.

``make test-unit-reduced`` builds the testbenches of tmb_host's registers,
tmb_retx_buf and tmb_spec_tx with ``TMB_SESSIONS`` at 8 in ``build/unit_s8``
and runs them with the flags of the unit runs (``UNIT_SESSIONS`` of
``scripts/run_unit_tests.sh``). The tmb_retx_buf testbench takes its sessions from the build's
count (5, 2, 7 and 0 at 8 sessions, 5, 42, 63 and 0 at 64), starts the highest
session near the sequence wrap, and reads the ring through only the macro rows
that the build has (one per bank at 8 sessions, four at 64).
