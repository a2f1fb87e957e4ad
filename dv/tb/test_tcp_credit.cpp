// =============================================================================
// test_tcp_credit.cpp : admission credits and ts_recent at the top level
// =============================================================================

#include "tcp_env.h"

using tmb_tb::TbEnv;

namespace tmb_tcp_tb {

// A data segment with a new TSval and a bad FCS must not move ts_recent, so
// orders built while it arrives and after it carry the old TSecr. Orders
// are requested every 40 cycles from the start of the bad frame to well
// after its end; the model compares every frame exactly.
TB_TEST(tcp_ts_recent_bad_fcs) {
  TcpEnv t(env);
  t.enable_orders();
  t.header_slack_cycles = RX_LOAD_LAG_CYCLES;
  t.start();
  const int s = 9;
  t.write_template(s, 0, order_template(64, 0x5A));
  SessionSetup setup   = order_setup(env, s);
  setup.offer_ts       = true;
  setup.peer.offer_ts  = true;
  t.open(s, setup);
  env.step(500);

  PeerSession& peer = t.peer.session(s);
  peer.config.ts_start += 100000;
  Bytes payload(1400, 0x33);
  Bytes frame = t.peer.frame(s, peer.snd_nxt, FLAG_ACK | FLAG_PSH, payload);
  peer.config.ts_start -= 100000;
  tmb_tb::RxOptions bad;
  bad.bad_fcs = true;
  bad.comment = "error: bad FCS";
  t.inject(frame, bad);

  uint8_t tag = 1;
  for (int i = 0; i < 12; i++) {
    t.submit_order(tag++, s, 0, env.cycle() + 1);
    env.step(40);
  }
  t.orders->drain(20000);
  env.check(t.orders->committed() == 12, "not every order committed");
  env.check(t.stat(TMB_STAT_RX_FCS_ERR) == 1, "RX_FCS_ERR did not count the bad frame");
  t.run_until_quiet(100000, "orders acknowledged");
  t.final_checks(true);
}

// With the ring full of unacknowledged orders the window credit still
// covers one more order (cwnd 4,380 bytes, 4,096 in flight), so every
// request must be refused RING, which the table of interface section 3.2
// lists after WINDOW. Requests come every 27 cycles, as in a saturating
// order stream, while peer data segments arrive that acknowledge nothing.
// +sessions=N spreads the same over N sessions, round robin.
TB_TEST(tcp_ring_before_window) {
  TcpEnv t(env);
  t.enable_orders();
  t.start();
  const int sessions = int(env.plusarg_int("sessions", 1));
  for (int s = 0; s < sessions; s++) {
    t.write_template(s, 0, order_template(128, uint8_t(0x17 + s)));
    t.open(s, order_setup(env, s));
  }
  LinkSwitches lossy;
  lossy.loss = 1.0;
  t.to_peer.set(lossy);

  uint8_t tag = 1;
  for (int s = 0; s < sessions; s++) {
    for (int i = 0; i < 32; i++) {
      t.submit_order(tag++, s, 0, env.cycle() + 1);
      t.orders->drain(5000);
    }
  }
  uint64_t next = env.cycle() + 10;
  std::vector<size_t> probes;
  t.peer.segment_size = 64;
  for (int i = 0; i < 40; i++) {
    // Peer data keeps the TCB busy with segments that acknowledge nothing
    if (i % 2 == 0) t.peer_send(i % sessions, Bytes(64, uint8_t(i)));
    probes.push_back(t.submit_order(tag++, i % sessions, 0, next));
    next += 27;
    env.step(next - env.cycle());
  }
  t.orders->drain(5000);
  int ring = 0;
  for (size_t index : probes) ring += t.orders->record(index).admission == tmb_tb::ADM_RING ? 1 : 0;
  env.note("%d of %zu requests refused RING, CREDIT %u", ring, probes.size(),
           t.session_register(0, TMB_SREG_CREDIT));
  env.check(ring == int(probes.size()), "requests with the ring full not refused RING");
  t.to_peer.set(LinkSwitches());
  t.run_until_quiet(400000, "orders acknowledged after the loss ends");
  t.final_checks(true);
}

}  // namespace tmb_tcp_tb
