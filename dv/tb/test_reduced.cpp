// =============================================================================
// test_reduced.cpp : orders, ACKs and a retransmission at any size
// =============================================================================

#include "tcp_env.h"

using tmb_tb::TbEnv;

namespace tmb_tcp_tb {

// =============================================================================
// Orders, acknowledgement and fast retransmit
// =============================================================================

// Sessions 0 and the highest session of the build each commit orders that
// the peer acknowledges. Then three orders of the highest session are lost
// on the way to the peer, and three duplicate ACKs bring them back in one
// retransmission. The test uses no session above the build's count, so it
// runs on the reduced and the full-size model alike.
TB_TEST(reduced_orders_retx) {
  TcpEnv t(env);
  t.enable_orders();
  t.start();
  const int first = 0;
  const int last  = tmb_tb::kSessions - 1;
  env.note("model of %d sessions", tmb_tb::kSessions);
  for (int s : {first, last}) {
    t.write_template(s, 0, order_template(128, uint8_t(0x20 + s)));
    t.write_template(s, 1, order_template(45, uint8_t(0x60 + s)));
    t.open(s, order_setup(env, s));
  }

  // Committed and acknowledged
  uint8_t tag       = 1;
  int     submitted = 0;
  for (int round = 0; round < 3; round++) {
    for (int s : {first, last}) {
      t.submit_order(tag++, s, round % 2);
      submitted++;
    }
    t.orders->drain(20000);
  }
  t.run_until_quiet(100000, "orders acknowledged");
  for (int s : {first, last}) {
    uint32_t una = t.session_register(s, TMB_SREG_SND_UNA);
    env.check(una == t.bytes.committed_end(s),
              "session " + std::to_string(s) + ": SND_UNA short of the committed end");
  }

  // Lost on the way to the peer
  LinkSwitches lossy;
  lossy.loss = 1.0;
  t.to_peer.set(lossy);
  for (int i = 0; i < 3; i++) {
    t.submit_order(tag++, last, 0);
    submitted++;
  }
  t.orders->drain(20000);
  env.step(500);

  // Three duplicate ACKs, then the retransmission
  PeerSession& p   = t.peer.session(last);
  Bytes        dup = t.peer.frame(last, p.snd_nxt, FLAG_ACK, {});
  uint32_t     lost = p.rcv_nxt;
  t.to_peer.set(LinkSwitches());
  for (int i = 0; i < 3; i++) {
    t.inject(dup);
    env.step(120);
  }
  env.step(400);

  bool resent = false;
  for (const EngineSegment& seen : t.segments)
    if (seen.session == last && !seen.segment.payload.empty() && seen.segment.seq == lost)
      resent = true;
  env.check(resent, "no retransmission from the lost sequence number");

  t.run_until_quiet(200000, "lost orders recovered");
  t.pcap_tx.allow("tcp.analysis.out_of_order", 4);
  env.check(t.orders->committed() == uint64_t(submitted),
            "committed " + std::to_string(t.orders->committed()) + " of " + std::to_string(submitted));
  env.check(t.stat(TMB_STAT_RETX_FAST) >= 1, "RETX_FAST not counted");
  t.final_checks(true);
}

}  // namespace tmb_tcp_tb
