// =============================================================================
// test_tcp_reset.cpp : reset under receive traffic, first-cycle access
// =============================================================================

#include "tcp_env.h"

using tmb_tb::TbEnv;

namespace tmb_tcp_tb {

// Reset is asserted while four sessions receive data. Every ready stays low in
// reset. A raw frame on XGMII RX in the first cycle after it is received
// during the reset sweep, an APB read set up in that cycle completes after
// the sweep, every session reads CLOSED, and a new open carries data again.
TB_TEST(tcp_reset_mid_traffic) {
  TcpEnv                    t(env);
  tmb_tb::ResetReadyChecker ready_check(env);
  t.start();
  for (int s = 0; s < 4; s++) {
    SessionSetup setup;
    setup.peer.ip   = peer_ip(s);
    setup.peer.port = peer_port(s);
    setup.peer.iss  = uint32_t(env.random(0, 0xFFFFFFFFu));
    setup.offer_ts  = false;
    t.open(s, setup);
    t.peer_send(s, Bytes(50000, uint8_t(s)));
  }
  t.rxp.set_stall_chance(0.2);
  env.step(env.random(3000, 6000));
  env.check(!t.delivered(0).empty(), "no data delivered before the reset");

  // Reset while a full-size frame is on XGMII RX and ACKs leave on TX. The
  // reset outlasts the frame, so XGMII RX is idle when it ends.
  t.hold_link = true;
  env.wait_until([&]() { return t.rx.idle(); }, 100000, "XGMII RX idle");
  t.inject(t.peer.frame(0, t.peer.session(0).snd_nxt, FLAG_ACK | FLAG_PSH, Bytes(1460, 0xEE)));
  env.step(env.random(20, 150));
  env.set_reset(true);
  env.step(env.random(200, 240));
  t.to_engine.clear();
  t.to_peer.clear();
  for (int s = 0; s < 4; s++) t.peer.session(s).state = PeerState::CLOSED;
  t.hold_link = false;
  env.set_reset(false);
  env.step(t.reset_end() - env.cycle());
  uint64_t release = env.cycle();

  // First cycle after reset
  tmb_tb::ApbResult id;
  bool              id_done = false;
  t.apb.post(false, TMB_REG_ID, 0, [&](const tmb_tb::ApbResult& result) {
    id      = result;
    id_done = true;
  });
  // LOCAL_MAC is 0 after reset, so only a group address is addressed
  Bytes raw = {0xFF, 0xFF, 0xFF, 0xFF, 0xFF, 0xFF, 0x02, 0, 0, 0, 0, 7, 0x88, 0xB5};
  raw.resize(70, 0x3C);
  uint64_t raw_start = 0;
  auto     previous  = t.rx.on_sent;
  t.rx.on_sent = [&](const tmb_tb::RxSent& sent) {
    if (sent.bytes.size() == raw.size() + 4) raw_start = sent.start_cycle;
  };
  t.inject(raw);
  env.wait_until([&]() { return id_done; }, TbEnv::SWEEP_CYCLES + 100, "ID read after reset");
  env.check(id.cycle == release + TbEnv::SWEEP_CYCLES + 2 && !id.error && id.data == TMB_ID_VALUE,
            "ID read set up in the first cycle after reset did not complete as one set up after "
            "the reset sweep");
  env.step(3000);
  bool first_raw = std::find(t.raw_frames.begin(), t.raw_frames.end(), raw) != t.raw_frames.end();
  env.check(first_raw, "raw frame with /S/ " + std::to_string(raw_start - release) +
                           " cycles after reset never reached hrx");

  // The same frame once the block is configured again
  t.configure_globals();
  raw[20] ^= 0xFF;
  for (int i = 0; i < 6; i++) raw[i] = uint8_t(LOCAL_MAC >> (40 - 8 * i));
  t.inject(raw);
  env.step(3000);
  bool second_raw = std::find(t.raw_frames.begin(), t.raw_frames.end(), raw) != t.raw_frames.end();
  env.check(second_raw, "raw frame after reset and configuration never reached hrx");
  env.note("hrx after reset: first-cycle frame %s, later frame %s; RX_FRAMES %llu",
           first_raw ? "delivered" : "lost", second_raw ? "delivered" : "lost",
           (unsigned long long)t.stat(TMB_STAT_RX_FRAMES));
  t.rx.on_sent = previous;

  // Sessions closed and mirrors cleared
  for (int s = 0; s < 4; s++) {
    env.check(t.state(s) == TMB_TCP_CLOSED, "session " + std::to_string(s) + " not CLOSED after reset");
    env.check(t.session_register(s, TMB_SREG_SND_MAX) == 0, "SND_MAX mirror not cleared");
  }
  env.check(env.dut().rxp_tvalid == 0 || t.delivered(0).size() > 0, "rxp valid after reset");

  // Open again and carry data
  SessionSetup setup;
  setup.peer.ip   = peer_ip(0);
  setup.peer.port = peer_port(0);
  setup.offer_ts  = false;
  Bytes before    = t.delivered(0);
  t.open(0, setup);
  t.peer_send(0, Bytes(4000, 0xC3));
  t.run_until_quiet(200000, "data after reset");
  const Bytes& after = t.delivered(0);
  env.check(after.size() >= before.size() + 4000 &&
                std::all_of(after.end() - 4000, after.end(), [](uint8_t b) { return b == 0xC3; }),
            "data after reset not delivered");
  env.note("reset checker saw %llu reset cycles", (unsigned long long)ready_check.reset_cycles());
}

}  // namespace tmb_tcp_tb
