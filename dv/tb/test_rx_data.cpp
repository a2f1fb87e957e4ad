// =============================================================================
// test_rx_data.cpp : received payload, reordering and ACK rules
// =============================================================================

#include "rx_runs.h"

using tmb_tb::TbEnv;

namespace tmb_tcp_tb {

static SessionSetup random_setup(TbEnv& env, int s) {
  SessionSetup setup;
  setup.peer.ip       = peer_ip(s);
  setup.peer.port     = peer_port(s);
  setup.peer.iss      = uint32_t(env.random(0, 0xFFFFFFFFu));
  setup.peer.offer_ws = true;
  setup.peer.ws       = 7;
  setup.peer.offer_ts = env.chance(0.5);
  setup.offer_ts      = setup.peer.offer_ts;
  return setup;
}

// =============================================================================
// In order with host backpressure
// =============================================================================

TB_TEST(rx_inorder_backpressure) {
  TcpEnv t(env);
  t.start();
  int sessions = 4;
  for (int s = 0; s < sessions; s++) t.open(s, random_setup(env, s));
  t.rxp.set_stall_chance(0.3);

  size_t total = size_t(env.plusarg_int("bytes", 24000));
  for (int s = 0; s < sessions; s++) t.peer_send(s, random_bytes(env, total));
  t.peer.segment_size = 1000;
  t.run_until_quiet(400000, "peer data acknowledged");

  for (int s = 0; s < sessions; s++) {
    env.check(t.delivered(s).size() == total, "session " + std::to_string(s) + ": rxp carried " +
                                                  std::to_string(t.delivered(s).size()) + " of " +
                                                  std::to_string(total) + " bytes");
    env.check(t.peer.session(s).snd_una == t.peer.session(s).snd_max,
              "session " + std::to_string(s) + ": peer data not acknowledged");
  }
  t.check_ack_rules();
  t.final_checks(true);
}

// =============================================================================
// Out of order, duplicates and hole fill
// =============================================================================

// Segments A B C D of 300 bytes are sent as A C D C B A: C and D wait in the
// reorder buffer, the second C and the late A are duplicates, and B fills the
// hole, so the engine owes four duplicate ACKs of A's end and one immediate
// ACK of D's end.
TB_TEST(rx_out_of_order) {
  TcpEnv t(env);
  t.start();
  int s = 3;
  t.open(s, random_setup(env, s));
  uint64_t stored_before = t.stat(TMB_STAT_RX_OUT_OF_ORDER);

  uint32_t base = t.peer.session(s).snd_nxt;
  Bytes    data = random_bytes(env, 1200);
  auto     part = [&](int i) { return Bytes(data.begin() + 300 * i, data.begin() + 300 * (i + 1)); };
  int      order[] = {0, 2, 3, 2, 1, 0};
  t.peer.record_sent(s, data, env.cycle());
  for (int i : order) {
    t.inject(t.peer.frame(s, base + 300 * uint32_t(i), FLAG_ACK | FLAG_PSH, part(i)));
    env.step(600);
  }
  env.step(5000);
  t.pcap_rx.allow("tcp.analysis.out_of_order", 2);
  t.pcap_rx.allow("tcp.analysis.lost_segment", 2);

  t.run_until_quiet(100000, "reordered data acknowledged");

  env.check(t.delivered(s) == data, "rxp does not carry A B C D in order");
  std::vector<AckRule> rules;
  for (const RxEvent& event : t.received)
    if (event.session == s && event.length) rules.push_back(event.rule);
  env.check(rules.size() == 6 && rules[1] == AckRule::DUPLICATE && rules[4] == AckRule::NOW,
            "model rules differ from the stimulus plan");
  env.check(t.stat(TMB_STAT_RX_OUT_OF_ORDER) - stored_before == 2,
            "RX_OUT_OF_ORDER counted " +
                std::to_string(t.stat(TMB_STAT_RX_OUT_OF_ORDER) - stored_before) + ", expected 2");
  t.check_ack_rules();
  t.final_checks(true);
}

// Random loss and reordering on the peer's data, repaired by the peer.
TB_TEST(rx_reorder_random) {
  TcpEnv t(env);
  t.start();
  int sessions = 3;
  for (int s = 0; s < sessions; s++) t.open(s, random_setup(env, s));
  LinkSwitches lossy;
  lossy.loss    = 0.03;
  lossy.reorder = 0.15;
  t.to_engine.set(lossy);
  t.rxp.set_stall_chance(0.1);
  t.peer.segment_size = 700;

  size_t total = size_t(env.plusarg_int("bytes", 30000));
  for (int s = 0; s < sessions; s++) t.peer_send(s, random_bytes(env, total));
  t.run_until_quiet(2000000, "lossy peer data acknowledged");
  t.pcap_rx.allow("tcp.analysis.out_of_order", unsigned(t.to_engine.reordered() * 4 + 64));
  t.pcap_rx.allow("tcp.analysis.lost_segment", unsigned(t.to_engine.dropped() * 4 + 64));

  for (int s = 0; s < sessions; s++)
    env.check(t.delivered(s).size() == total,
              "session " + std::to_string(s) + ": rxp carried " +
                  std::to_string(t.delivered(s).size()) + " of " + std::to_string(total));
  env.note("link: %llu dropped, %llu reordered", (unsigned long long)t.to_engine.dropped(),
           (unsigned long long)t.to_engine.reordered());
  t.check_ack_rules(600);
  t.final_checks(true);
}

// =============================================================================
// Sequence wrap with window scale 14
// =============================================================================

// The peer's sequence space starts 2,000 bytes below 2^32 and both ends scale
// by 14, so rcv_nxt and every ACK field wrap inside the transfer.
TB_TEST(tcp_wrap_wscale14) {
  TcpEnv t(env);
  t.wscale = 14;
  t.start();
  int          s     = 9;
  SessionSetup setup = random_setup(env, s);
  setup.peer.iss     = 0xFFFFFFFFu - 2000;
  setup.peer.ws      = 14;
  setup.peer.window  = 4u << 14;
  EngineSegment syn  = t.open(s, setup);
  env.check(syn.segment.options.ws_valid && syn.segment.options.ws == 14, "SYN window scale is not 14");

  size_t total = 12000;
  t.peer_send(s, random_bytes(env, total));
  t.run_until_quiet(200000, "wrapped data acknowledged");
  env.check(t.delivered(s).size() == total, "rxp lost bytes across the wrap");
  uint32_t rcv_nxt = t.session_register(s, TMB_SREG_RCV_NXT);
  env.check(rcv_nxt == setup.peer.iss + 1 + uint32_t(total),
            "RCV_NXT " + std::to_string(rcv_nxt) + " after the wrap");

  // Window field scaled by 14 must still open at least one segment
  bool wrapped_ack = false;
  for (const EngineSegment& seen : t.of(s, FLAG_ACK, false)) {
    if (seen.segment.ack < 0x1000) wrapped_ack = true;
    if (!(seen.segment.flags & FLAG_SYN))
      env.check(seen.segment.window > 0, "zero window advertised across the wrap");
  }
  env.check(wrapped_ack, "no ACK field past the wrap");
  t.check_ack_rules();
  t.final_checks(true);
}

}  // namespace tmb_tcp_tb
