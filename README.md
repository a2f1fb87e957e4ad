# Tombolo-TOE

Tombolo-TOE is a 64-session order-entry TCP offload engine with a 25GbE MAC,
written in SystemVerilog for the order port of a trading NIC. An order frame
starts on the wire as soon as the strategy names a session, a template and an
urgency class. Late fields are merged into the payload, lengths and checksums
are fixed as the frame leaves, and the frame is committed or aborted before
its FCS. A TCP stack runs underneath at line rate. The block is designed for
one 390.625 MHz clock with 64-bit data paths. Timing at that clock is not
yet met in every unit (`doc/known_issues.rst`).

## 1 Block diagram

```
 strategy: request / field / decision / status     raw host tx        APB
        |                                               |               |
   tmb_spec_tx --capture--> tmb_retx_buf            tmb_host FIFO   tmb_host
        | SPEC                   | RETX                 | HOST      registers,
        +-----------> tmb_tx_sched <----- CTRL, ARP     |           statistics
                           |   <------------------------+
                        tmb_tag --> tmb_mac TX --> XGMII TX
 XGMII RX --> tmb_mac RX --> tmb_rx_parse --+--> tmb_tcp_rx --> tmb_tcp_state <--> tmb_timer
                                            |         |
                                            |         +--> received payload stream
                                            +--> tmb_ctl_proto (ARP, ICMP echo)
                                            +--> tmb_host raw receive FIFO
```

## 2 Features

- Speculative transmit with request to /S/ in 4 cycles on an idle port, late
  fields one beat ahead of their bytes, in-time and compensation checksum
  modes per template, and abort to /E/ in the next beat. Silence before the
  FCS beat is taken as abort.
- Admission with reason codes, four order contexts started oldest eligible
  first, and a stale bound. A change of template is admitted
  again, and the request it meets is refused with CHANGE.
- 802.1Q and 802.1ad insertion per session or per host frame, PCP and DEI
  from an eight-entry urgency table, and DSCP rewrite with incremental IPv4
  checksum update.
- Strict-priority scheduler with token buckets, pause gating and
  cut-through.
- MAC with one-cycle 64-bit CRC-32, deficit idle count, and 802.3x and
  802.1Qbb pause in both directions.
- Receive parsing of up to two VLAN tags, IPv4 and TCP, a 64-entry 4-tuple
  CAM, an 8-slot shared reorder buffer whose removals run beside the
  segments of other sessions, and in-order payload delivery.
- TCP with active open (MSS, window scale, timestamps), both closes, RST,
  congestion control with fast retransmit and recovery, RTO with the lost
  flight resent in slow start, delayed and duplicate ACKs, persist probes,
  keepalive probes with a limit after which the session is reset, and
  TIME_WAIT. An RTO expiry and a segment of one session are taken in a
  stated order, and the cycles from a peer segment to its effects are
  specified.
- ISNs, ephemeral ports and timestamp offsets from a 64-bit LFSR with taps
  [64, 45, 31, 14].
- A 256 KiB retransmit buffer in eight banks with per-session rings.
- ARP replies and per-session next-hop resolution (16-entry cache keyed by
  VLAN and address), ICMP echo replies with IP options (a request that is
  not answered is counted), APB registers, 64-bit statistics counters and an
  interrupt.
- Per-session tables over 4,096 bits held in 1R1W register files, written
  with their reset records in the first 64 cycles after reset, during which
  the order request channel and APB wait.
- One define (`TMB_SESSIONS`, 64 by default) sets the session count, and a
  reduced build at 8 sessions is linted, elaborated and tested with the
  full-size one.

The limits of these features are listed in `doc/known_issues.rst`.

## 3 Build and test

The CI checks are run with the command below.

```
make lint test elab formal coverage mutants
```

They need Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, g++,
zlib and tshark. `make lint`, `make elab` and `make test` also check the
reduced build at 8 sessions (`dv/tests/reduced.list` and three unit
benches), and `SESSIONS=8` on `make synth`, `make synth-unit` or `make pnr`
runs the flow with every unit at that size. `make model` runs the Murphi models with rumur,
and `make perf` runs the full-length receive-rate measurement and the long
soak.
`make synth`, `make synth-unit UNIT=u`, `make pnr` (every unit),
`make pnr UNIT=u` and `make gate` run synthesis, unit timing, layout and
the gate-level test with the
OpenROAD flow named by `FLOW_HOME` (`doc/timing.rst`).

The design's file list is `rtl/tmb.f`, with the macro simulation models in
`rtl/macros/macros.f`. The register header is `sw/include/tmb_regs.h`, and
the ports and registers are specified in `doc/interface.rst`.

## 4 Results

The results below were measured on the current RTL by the make target named
in the last column.

| Measurement | Requirement | Measured | Make target |
|---|---|---|---|
| Request to /S/ on an idle port | at most 4 cycles | 4 cycles | `make test` (test_tx_latency) |
| Abort to /E/ | at most 1 beat | 1 beat | `make test` (test_tx_latency) |
| Transmit link busy, committed 128-byte orders | at least 98% | 100%, average gap 12.000 bytes | `make test` (test_tx_saturation) |
| Transmit link busy, committed 128-byte orders and coalesced ACKs | at least 98% | 100% over 1,750 frames, 309 of them ACKs | `make test` (tcp_busy_orders_acks) |
| Fast retransmit after the third duplicate ACK, receive path without stored segments | at most 32 cycles | 31 cycles for a full-size segment, 30 for a 512-byte range, also behind a full-size segment with `rxp` stalled | `make test` (tcp_fast_retransmit_full, tcp_fast_retransmit, tcp_fast_retransmit_loaded) |
| Fast retransmit behind a segment that fills another session's hole of seven stored segments | at most 32 cycles | 30 cycles on seeds 1 to 3 (the cases that miss are in `doc/known_issues.rst`) | `make test` (tcp_fast_retransmit_rx_load) |
| Fast retransmit behind another session's fill of seven stored segments and a later segment of that session, or a second session's fill, with their class paused | at most 32 cycles | 30 cycles on seeds 1 to 3 in both cases, also at 8 sessions in the first | `make test` (tcp_fast_retransmit_behind_drain_ack, tcp_fast_retransmit_behind_two_drains) |
| Fast retransmit behind another session's fill of seven stored segments and two or three of its pure ACKs set aside behind it, gaps of 12 or 5 lanes, with its class paused | at most 32 cycles | 30 to 32 cycles on seeds 1 to 3 of each of the four cases, also at 8 sessions with two ACKs and 12-lane gaps | `make test` (tcp_fast_retransmit_behind_aside_acks, tcp_fast_retransmit_behind_aside_acks_packed, tcp_fast_retransmit_behind_three_aside_acks, tcp_fast_retransmit_behind_three_aside_acks_packed) |
| Fast retransmit with the third duplicate ACK swept over 34 offsets around the transfer of such a removal | at most 32 cycles | 30 to 32 cycles on seeds 1 to 3 (32 where the ACK meets the set-aside pure ACKs being taken again) | `make test` (tcp_fast_retransmit_among_aside) |
| Fast retransmit behind fills of other sessions that connect 1, 2, 4 or 8 stored segments | at most 32 cycles | 34, 37, 30 and 30 cycles, missed behind the immediate ACK of a fill with one or two stored segments (`doc/known_issues.rst`) | `make test` (tcp_fast_retransmit_drain, a known failure) |
| Receive of 64-byte segments over 64 sessions | 37.2 Mpps, 200,000 frames, no drop | 37.20 Mpps, no drop, over 200,000 frames (and over the 20,000 frames of `make test`) | `make perf`, `make test` (rx_rate_64b) |
| Random soak over 64 sessions and an impaired link | | seeds 1, 2, 3, 11, 12 and 13 pass, and seed 202 with stalls of the receive parser | `make test` (tcp_soak) |
| Long soak, 24 seeds of 1,000,000 cycles | | 24 of 24 pass, longest drain 566,184 cycles | `make perf` |
| Order request and APB access after reset | | first taken in cycle 65, after the reset sweep of the session tables | `make test` (reset_sweep_first_access) |
| Timeout retransmission on an idle link | | /S/ in cycle 100 of the expiry's tick | `make test` (tcp_rto_latency, tcp_rto_dupack_order) |
| Recovery of a whole lost window of 8 segments after one expiry | | resent in 4 rounds (1, 2, 4 and 1 segments with an ACK per segment), no second expiry, no byte sent twice | `make test` (tcp_rto_window_loss) |
| Reduced build at 8 sessions | | orders, an ACK exchange, a fast retransmission, the first access after the reset sweep and a transmit reset pass, and the host register, tmb_retx_buf and tmb_spec_tx benches pass | `make test` (dv/tests/reduced.list, test-unit-reduced) |
| APB template access under a request in every cycle | at most 40 wait states | 33 wait states | `make test` (tb_spec_tx, test_tx_apb_every_cycle) |
| Line and branch coverage, unit and top-level tests merged | 90% per unit | 98.9% of lines, 98.9% of branches, every unit at least 91.7% (tcp_rx 98.2% and 99.6%), 125 of 125 cover points, three constant functions of tmb_crc32_step excluded with their reasons | `make coverage` |
| Formal proofs | | 17 of 17 (15 unbounded, 2 bounded at 20 and 17 cycles) | `make formal` |
| Mutants | 30, at most 2 waived | 30 of 31 rows killed and 1 waived (M011) | `make mutants` |
| Protocol models | | 4 runs, no error | `make model` |

Timing and layout are run unit by unit from one configuration and
constraint file (`syn/config.mk`, `syn/constraint.sdc`), because the design
(779,480 cells after synthesis at full size) is far past the 40,000 cells
that place and route whole. `make synth` synthesizes tmb_top, times every
unit at full size after timing-driven placement and `repair_design`, and
times the paths between units with the units' timing models. `make pnr` lays
out every unit, the four of fewer than 40,000 cells at full size and the
other seven at 8 sessions, where the per-session tables keep the RAM macros
of the full size. A layout passes only with every net routed, no router DRC
or antenna violation, no slew, capacitance or fanout violation, and no
negative setup or hold slack at WC and BC. Hold is repaired to a margin of
20 ps.

Each unit is listed below with its cells after synthesis and its setup
slack after placement, from the steps of `make synth` at full size on
8eb6863, and its routed layout from `make pnr UNIT=u` at the size given, on
the commit in the last column (`doc/timing.rst` section 7). Ten of eleven
units meet timing after placement, and five units pass their layout. The
misses are listed in `doc/known_issues.rst`.

| Unit | Cells after synthesis | Setup WNS after placement | Layout size | Routed setup WNS WC / BC | Routed hold WNS WC / BC | Layout RTL |
|---|---|---|---|---|---|---|
| tmb_tag | 1,502 | +221.6 ps | 64 sessions | +228.9 / +632.7 ps | +31.1 / +16.9 ps | 544fbba |
| tmb_tx_sched | 5,279 | +396.0 ps | 64 sessions | +434.8 / +732.8 ps | +48.3 / +14.1 ps | 544fbba |
| tmb_mac | 11,197 | +139.7 ps | 64 sessions | +130.0 / +582.9 ps | +46.1 / +12.3 ps | 28456f4 |
| tmb_timer | 27,300 | +186.3 ps | 64 sessions | +127.8 / +578.5 ps | +57.0 / +17.9 ps | f8ad188 |
| tmb_ctl_proto | 71,490 | +337.9 ps | 8 sessions, stopped in global routing | | | |
| tmb_rx_parse | 54,108 | +228.9 ps | 8 sessions, fails hold at BC | +350.0 / +675.1 ps | +33.8 / -0.2 ps | 544fbba |
| tmb_tcp_rx | 90,721 | +263.7 ps | 8 sessions | +284.7 / +616.7 ps | +40.4 / +2.6 ps | 7218c03 |
| tmb_host | 55,740 | +173.6 ps | 8 sessions, ended in detailed routing for lack of memory | | | |
| tmb_retx_buf | 108,689 | +200.3 ps | 8 sessions, ended in detailed routing for lack of memory | | | |
| tmb_spec_tx | 196,317 | -124.2 ps | not laid out | | | |
| tmb_tcp_state | 161,609 | +147.8 ps | not laid out | | | |
| Paths between units | 127 | +126.7 ps on data paths, -1,633.7 ps on the reset release | | | | |

The gate-level test passed its steps one by one on the 8-session netlist
of an earlier commit (`make gate`, `doc/timing.rst` section 7.6).
