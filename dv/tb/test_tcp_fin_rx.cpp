// =============================================================================
// test_tcp_fin_rx.cpp : received FIN, RST after FIN, segments without ACK
// =============================================================================

#include <algorithm>
#include <string>
#include <vector>

#include "tcp_env.h"

using tmb_tb::TbEnv;
using tmb_tb::text;

namespace tmb_tcp_tb {

namespace {

Bytes random_bytes(TbEnv& env, size_t length) {
  Bytes data(length);
  for (uint8_t& byte : data) byte = uint8_t(env.random(0, 255));
  return data;
}

SessionSetup plain_setup(TbEnv& env, int s, uint64_t peer_rto) {
  SessionSetup setup;
  setup.peer.ip   = peer_ip(s);
  setup.peer.port = peer_port(s);
  setup.peer.iss  = uint32_t(env.random(0, 0xFFFFFFFFu));
  setup.peer.rto  = peer_rto;
  setup.offer_ts  = false;
  return setup;
}

const EngineSegment* first_with(const TcpEnv& t, int s, uint8_t flag, uint64_t after) {
  for (const EngineSegment& seen : t.segments)
    if (seen.session == s && seen.cycle > after && (seen.segment.flags & flag)) return &seen;
  return nullptr;
}

// Engine ACK of session s with acknowledgment `ack` after cycle `after`
bool acked_with(const TcpEnv& t, int s, uint32_t ack, uint64_t after) {
  for (const EngineSegment& seen : t.segments)
    if (seen.session == s && seen.cycle > after && (seen.segment.flags & FLAG_ACK) && seen.segment.ack == ack)
      return true;
  return false;
}

const char* state_name(unsigned state) {
  static const char* const names[] = {"CLOSED",    "SYN_SENT",  "ESTABLISHED", "FIN_WAIT_1", "FIN_WAIT_2",
                                      "CLOSING",   "TIME_WAIT", "CLOSE_WAIT",  "LAST_ACK"};
  return state < 9 ? names[state] : "?";
}

// STATE and RCV_NXT against the expected values; rcv_nxt is given as an
// offset from the receive point `base`
bool expect_receive(TcpEnv& t, int s, unsigned state, bool fin_rcvd, uint32_t base, uint32_t offset,
                    const std::string& when) {
  uint32_t word     = t.session_register(s, TMB_SREG_STATE);
  uint32_t next     = t.session_register(s, TMB_SREG_RCV_NXT);
  unsigned seen     = word & TMB_SESS_STATE_STATE_MASK;
  bool     seen_fin = (word & TMB_SESS_STATE_FIN_RCVD_MASK) != 0;
  bool     state_ok = seen == state && seen_fin == fin_rcvd;
  bool     rcv_ok   = next == base + offset;
  t.env.note("session %d %s: STATE 0x%08x (%s, FIN_RCVD %d), RCV_NXT R + %d", s, when.c_str(), word,
             state_name(seen), seen_fin ? 1 : 0, int32_t(next - base));
  t.env.check(state_ok, text("session %d %s: STATE 0x%08x (%s, FIN_RCVD %d), expected %s with FIN_RCVD %d", s,
                             when.c_str(), word, state_name(seen), seen_fin ? 1 : 0, state_name(state),
                             fin_rcvd ? 1 : 0));
  t.env.check(rcv_ok, text("session %d %s: RCV_NXT R + %d, expected R + %u", s, when.c_str(), int32_t(next - base),
                           offset));
  return state_ok && rcv_ok;
}

// Waits until the engine has acknowledged the peer's FIN, which the peer
// sends again after its resend time until it is taken
void wait_fin_acked(TcpEnv& t, int s, uint64_t limit) {
  const PeerSession& p = t.peer.session(s);
  t.env.wait_until([&]() { return p.snd_una == p.fin_seq + 1; }, limit,
                   "session " + std::to_string(s) + ": acknowledgment of the peer's FIN");
  t.env.step(300);
}

// Cycles for a segment to take effect, and the peer's resend time
constexpr uint64_t SETTLE      = 800;
constexpr uint64_t PEER_RESEND = 6000;

}  // namespace

// =============================================================================
// FIN taken only in order
// =============================================================================

// RCV_WINDOW is W with WSCALE 0. Each draw runs three cases, each on a
// session of its own, and the peer sends the FIN again until the engine takes
// it: W + k bytes in order with FIN (k = 0 in the first draw), a FIN alone at
// R + h with the h bytes below it sent later, and the last n bytes with FIN at
// R + h above a hole that is filled later. The session stays ESTABLISHED with
// FIN_RCVD 0 until the FIN is taken in order (interface section 12.5.2), and
// moves to CLOSE_WAIT with FIN_RCVD 1 on the FIN sent again.
TB_TEST(tcp_fin_rx_in_order_only) {
  TcpEnv t(env);
  uint32_t window = uint32_t(env.random(720, 1400));
  t.wscale        = 0;
  t.window_field  = uint16_t(window);
  t.start();
  int draws = int(env.plusarg_int("draws", 2));
  env.note("RCV_WINDOW %u, WSCALE 0", window);
  uint64_t limit = 12 * PEER_RESEND;

  for (int draw = 0; draw < draws; draw++) {
    // W + k bytes with FIN in order
    {
      int s = 1 + 3 * draw;
      t.open(s, plain_setup(env, s, PEER_RESEND));
      uint32_t r     = t.peer.session(s).snd_nxt;
      uint32_t extra = draw == 0 ? 0 : uint32_t(env.random(1, 1460 - window));
      Bytes    data  = random_bytes(env, window + extra);
      env.note("session %d: %u bytes with FIN at R, W + %u", s, window + extra, extra);
      t.peer.record_sent(s, data, env.cycle());
      t.peer.record_fin(s, env.cycle());
      t.inject(t.peer.frame(s, r, FLAG_ACK | FLAG_PSH | FLAG_FIN, data));
      env.step(SETTLE);
      expect_receive(t, s, TMB_TCP_ESTABLISHED, false, r, window, "after W + k bytes with FIN");
      wait_fin_acked(t, s, limit);
      expect_receive(t, s, TMB_TCP_CLOSE_WAIT, true, r, window + extra + 1, "after the FIN sent again");
      env.check(t.delivered(s) == data, text("session %d: rxp carried %zu bytes, expected the %zu sent", s,
                                             t.delivered(s).size(), data.size()));
    }

    // FIN alone above R, then the bytes below it
    {
      int s = 2 + 3 * draw;
      t.open(s, plain_setup(env, s, PEER_RESEND));
      uint32_t r    = t.peer.session(s).snd_nxt;
      uint32_t h    = uint32_t(env.random(1, 300));
      Bytes    data = random_bytes(env, h);
      env.note("session %d: FIN alone at R + %u", s, h);
      t.peer.record_sent(s, data, env.cycle());
      t.peer.record_fin(s, env.cycle());
      uint64_t mark = env.cycle();
      t.inject(t.peer.frame(s, r + h, FLAG_ACK | FLAG_FIN, {}));
      env.step(SETTLE);
      expect_receive(t, s, TMB_TCP_ESTABLISHED, false, r, 0, "after a FIN alone at R + h");
      env.check(acked_with(t, s, r, mark), text("session %d: no duplicate ACK of R for the FIN above R", s));
      t.inject(t.peer.frame(s, r, FLAG_ACK | FLAG_PSH, data));
      env.step(SETTLE);
      expect_receive(t, s, TMB_TCP_ESTABLISHED, false, r, h, "after the bytes below the FIN");
      wait_fin_acked(t, s, limit);
      expect_receive(t, s, TMB_TCP_CLOSE_WAIT, true, r, h + 1, "after the FIN sent again");
      env.check(t.delivered(s) == data, text("session %d: rxp carried %zu bytes, expected %u", s,
                                             t.delivered(s).size(), h));
    }

    // Last bytes with FIN above a hole, then the hole
    {
      int s = 3 + 3 * draw;
      t.open(s, plain_setup(env, s, PEER_RESEND));
      uint32_t r      = t.peer.session(s).snd_nxt;
      uint32_t h      = uint32_t(env.random(1, 300));
      uint32_t n      = uint32_t(env.random(1, 400));
      Bytes    data   = random_bytes(env, h + n);
      Bytes    head(data.begin(), data.begin() + h);
      Bytes    tail(data.begin() + h, data.end());
      uint64_t stored = t.stat(TMB_STAT_RX_OUT_OF_ORDER);
      env.note("session %d: %u bytes with FIN at R + %u", s, n, h);
      t.peer.record_sent(s, data, env.cycle());
      t.peer.record_fin(s, env.cycle());
      uint64_t mark   = env.cycle();
      t.inject(t.peer.frame(s, r + h, FLAG_ACK | FLAG_PSH | FLAG_FIN, tail));
      env.step(SETTLE);
      env.check(acked_with(t, s, r, mark), text("session %d: no duplicate ACK of R for the bytes above the hole", s));
      env.check(t.stat(TMB_STAT_RX_OUT_OF_ORDER) == stored + 1,
                text("session %d: the bytes with FIN above the hole were not stored", s));
      expect_receive(t, s, TMB_TCP_ESTABLISHED, false, r, 0, "after bytes with FIN above a hole");
      t.inject(t.peer.frame(s, r, FLAG_ACK | FLAG_PSH, head));
      env.step(SETTLE);
      expect_receive(t, s, TMB_TCP_ESTABLISHED, false, r, h + n, "after the hole was filled");
      wait_fin_acked(t, s, limit);
      expect_receive(t, s, TMB_TCP_CLOSE_WAIT, true, r, h + n + 1, "after the FIN sent again");
      env.check(t.delivered(s) == data, text("session %d: rxp carried %zu bytes, expected %u", s,
                                             t.delivered(s).size(), h + n));
    }
  }

  t.run_until_quiet(100000, "sessions quiet");
  t.pcap_rx.allow("tcp.analysis.lost_segment", unsigned(8 * draws));
  t.pcap_rx.allow("tcp.analysis.out_of_order", unsigned(8 * draws));
  t.final_checks(true);
}

// =============================================================================
// Stored bytes above a taken FIN
// =============================================================================

// M bytes arrive out of order from R + L + 1, or from R + L (the FIN's own
// number), and are stored; then L bytes with FIN arrive at R. The FIN is
// taken, exactly L bytes reach rxp and RCV_NXT is R + L + 1 (interface
// section 12.5.2: bytes above a received FIN are never delivered).
TB_TEST(tcp_fin_rx_stored_above) {
  TcpEnv t(env);
  t.start();
  int draws = int(env.plusarg_int("draws", 4));

  for (int draw = 0; draw < draws; draw++) {
    int s = 20 + draw;
    t.open(s, plain_setup(env, s, 20000));
    uint32_t r        = t.peer.session(s).snd_nxt;
    uint32_t length   = uint32_t(env.random(1, 300));
    uint32_t above    = uint32_t(env.random(1, 300));
    bool     at_fin   = draw % 2 == 1;
    uint32_t from     = r + length + (at_fin ? 0 : 1);
    uint64_t stored   = t.stat(TMB_STAT_RX_OUT_OF_ORDER);
    env.note("session %d: %u bytes stored from R + %u, then %u bytes with FIN at R", s, above, from - r, length);

    t.inject(t.peer.frame(s, from, FLAG_ACK | FLAG_PSH, random_bytes(env, above)));
    env.step(SETTLE);
    env.check(t.stat(TMB_STAT_RX_OUT_OF_ORDER) == stored + 1,
              text("session %d: the segment above R was not stored", s));

    Bytes data = random_bytes(env, length);
    t.peer.record_sent(s, data, env.cycle());
    t.peer.record_fin(s, env.cycle());
    t.inject(t.peer.frame(s, r, FLAG_ACK | FLAG_PSH | FLAG_FIN, data));
    env.step(3 * SETTLE);
    env.check(t.delivered(s) == data, text("session %d: rxp carried %zu bytes, expected the %u below the FIN", s,
                                           t.delivered(s).size(), length));
    expect_receive(t, s, TMB_TCP_CLOSE_WAIT, true, r, length + 1, "after the FIN below stored bytes");
  }

  t.run_until_quiet(100000, "sessions quiet");
  t.pcap_rx.allow("tcp.analysis.lost_segment", unsigned(2 * draws));
  t.pcap_rx.allow("tcp.analysis.out_of_order", unsigned(2 * draws));
  t.final_checks(true);
}

// =============================================================================
// RST after our FIN
// =============================================================================

namespace {

// Brings session s from ESTABLISHED to `state` with its FIN sent; returns
// false when the state is not reached
bool close_to(TcpEnv& t, int s, unsigned state) {
  TbEnv&             env  = t.env;
  const PeerSession& p    = t.peer.session(s);
  uint64_t           mark = env.cycle();
  switch (state) {
    case TMB_TCP_FIN_WAIT_1:
      // The peer takes the FIN and its ACK is lost
      t.to_engine.drop_next_any(1);
      t.command(s, TMB_CMD_CLOSE);
      env.wait_until([&]() { return p.fin_rcvd; }, 20000, "peer takes the FIN");
      env.step(300);
      break;
    case TMB_TCP_FIN_WAIT_2:
      t.command(s, TMB_CMD_CLOSE);
      t.wait_state(s, TMB_TCP_FIN_WAIT_2, 20000);
      break;
    case TMB_TCP_CLOSING:
      // Our FIN is lost, and the peer's FIN does not acknowledge it
      t.to_peer.drop_next_any(1);
      t.command(s, TMB_CMD_CLOSE);
      env.wait_until([&]() { return first_with(t, s, FLAG_FIN, mark) != nullptr; }, 20000, "FIN");
      env.step(200);
      t.peer.close(s);
      t.wait_state(s, TMB_TCP_CLOSING, 20000);
      break;
    case TMB_TCP_TIME_WAIT:
      t.command(s, TMB_CMD_CLOSE);
      t.wait_state(s, TMB_TCP_FIN_WAIT_2, 20000);
      t.peer.close(s);
      t.wait_state(s, TMB_TCP_TIME_WAIT, 20000);
      break;
    case TMB_TCP_LAST_ACK:
      // The peer closes first; its ACK of our FIN is lost
      t.peer.close(s);
      t.wait_state(s, TMB_TCP_CLOSE_WAIT, 20000);
      env.step(500);
      t.to_engine.drop_next_any(1);
      t.command(s, TMB_CMD_CLOSE);
      env.wait_until([&]() { return p.fin_rcvd; }, 20000, "peer takes the FIN");
      env.step(300);
      break;
  }
  return t.state(s) == state;
}

}  // namespace

// In each state in which our FIN has been sent (FIN_WAIT_1 after the peer
// took the FIN, FIN_WAIT_2, CLOSING, TIME_WAIT and LAST_ACK) CMD RESET sends
// an RST with sequence number snd_max + 1 (interface section 10.3.1). The
// peer takes an RST only inside its receive window, so where it took our FIN
// it must take this one.
TB_TEST(tcp_rst_after_fin) {
  TcpEnv t(env);
  t.start();
  std::vector<unsigned> states = {TMB_TCP_FIN_WAIT_1, TMB_TCP_FIN_WAIT_2, TMB_TCP_CLOSING, TMB_TCP_TIME_WAIT,
                                  TMB_TCP_LAST_ACK};
  std::shuffle(states.begin(), states.end(), env.rng());
  int passed = 0;

  for (size_t i = 0; i < states.size(); i++) {
    unsigned state = states[i];
    int      s     = 40 + int(i);
    t.open(s, plain_setup(env, s, 20000));
    size_t bytes = size_t(env.random(0, 3000));
    if (bytes) t.peer_send(s, random_bytes(env, bytes));
    t.run_until_quiet(100000, "data before the close");
    uint32_t snd_max = t.session_register(s, TMB_SREG_SND_MAX);

    uint64_t mark = env.cycle();
    if (!close_to(t, s, state)) {
      env.error(text("session %d: state %s not reached, %s instead", s, state_name(state), state_name(t.state(s))));
      continue;
    }
    const EngineSegment* fin = first_with(t, s, FLAG_FIN, mark);
    env.check(fin && fin->segment.seq == snd_max, text("session %d: FIN not at snd_max", s));
    env.check(t.session_register(s, TMB_SREG_SND_MAX) == snd_max, text("session %d: SND_MAX moved", s));

    // ACKs after our FIN carry snd_max + 1
    for (const EngineSegment& seen : t.segments)
      if (fin && seen.session == s && seen.cycle > fin->cycle && seen.segment.flags == FLAG_ACK)
        env.check(seen.segment.seq == snd_max + 1,
                  text("session %d: ACK in %s at snd_max + %d", s, state_name(state), int32_t(seen.segment.seq - snd_max)));

    uint64_t ignored_before = t.peer.session(s).rsts_ignored;
    uint64_t reset_mark     = env.cycle();
    t.command(s, TMB_CMD_RESET);
    env.wait_until([&]() { return first_with(t, s, FLAG_RST, reset_mark) != nullptr; }, 20000, "RST");
    const EngineSegment* rst = first_with(t, s, FLAG_RST, reset_mark);
    env.step(500);
    int32_t offset = int32_t(rst->segment.seq - snd_max);
    env.note("session %d: RST in %s at snd_max + %d, peer %s", s, state_name(state), offset,
             t.peer.session(s).rsts_ignored > ignored_before ? "ignored it" : "took it or was closed");
    bool ok = offset == 1;
    env.check(ok, text("session %d: RST in %s at snd_max + %d, expected snd_max + 1", s, state_name(state), offset));
    env.check(t.state(s) == TMB_TCP_CLOSED, text("session %d: not CLOSED after RESET in %s", s, state_name(state)));
    if (state == TMB_TCP_FIN_WAIT_1 || state == TMB_TCP_FIN_WAIT_2) {
      bool taken = t.peer.session(s).state == PeerState::RESET;
      env.check(taken, text("session %d: the peer in CLOSE_WAIT did not take the RST sent in %s", s, state_name(state)));
      ok = ok && taken;
    }
    passed += ok ? 1 : 0;
  }
  env.note("RST after FIN: %d of %zu states right", passed, states.size());
  t.final_checks(false);
}

// =============================================================================
// Segment without ACK
// =============================================================================

// An acceptable segment at R with PSH and no ACK changes nothing, delivers
// nothing, requests no ACK and counts RX_PAYLOAD_DROP (interface section
// 12.5.2, RFC 9293 section 3.10.7.4); the same bytes with ACK are then
// delivered once.
TB_TEST(tcp_rx_without_ack) {
  TcpEnv t(env);
  t.start();
  int s = 12;
  t.open(s, plain_setup(env, s, 20000));
  int      draws   = int(env.plusarg_int("draws", 3));
  uint64_t delayed = uint64_t(t.delack_ticks) * t.tick_cycles;
  Bytes    stream;

  for (int draw = 0; draw < draws; draw++) {
    t.run_until_quiet(100000, "session quiet");
    env.step(delayed + 500);
    uint32_t r      = t.peer.session(s).snd_nxt;
    uint32_t length = uint32_t(env.random(1, 300));
    Bytes    data   = random_bytes(env, length);
    size_t   before = t.delivered(s).size();
    uint64_t mark   = env.cycle();
    uint64_t events = t.stat(TMB_STAT_RX_SEGMENTS);
    uint64_t drops  = t.stat(TMB_STAT_RX_PAYLOAD_DROP);
    env.check(t.session_register(s, TMB_SREG_RCV_NXT) == r, "RCV_NXT differs from the peer's snd_nxt");

    t.inject(t.peer.frame(s, r, FLAG_PSH, data));
    env.step(delayed + 1500);
    env.check(t.stat(TMB_STAT_RX_SEGMENTS) == events + 1,
              text("draw %d: RX_SEGMENTS did not count the segment without ACK once", draw));
    env.check(t.stat(TMB_STAT_RX_PAYLOAD_DROP) == drops + 1,
              text("draw %d: RX_PAYLOAD_DROP did not count the segment without ACK once", draw));
    size_t frames = 0;
    for (const EngineSegment& seen : t.segments)
      if (seen.session == s && seen.cycle > mark) frames++;
    env.check(t.delivered(s).size() == before,
              text("draw %d: %zu of %u bytes without ACK delivered", draw, t.delivered(s).size() - before, length));
    env.check(frames == 0, text("draw %d: %zu engine frames after a segment without ACK", draw, frames));
    expect_receive(t, s, TMB_TCP_ESTABLISHED, false, r, 0, "after a segment without ACK");

    t.peer.record_sent(s, data, env.cycle());
    t.inject(t.peer.frame(s, r, FLAG_ACK | FLAG_PSH, data));
    env.step(delayed + 1500);
    stream.insert(stream.end(), data.begin(), data.end());
    env.check(t.delivered(s) == stream,
              text("draw %d: rxp carried %zu bytes, expected %zu", draw, t.delivered(s).size(), stream.size()));
    expect_receive(t, s, TMB_TCP_ESTABLISHED, false, r, length, "after the same bytes with ACK");
  }
  t.run_until_quiet(100000, "session quiet");
  t.final_checks(true);
}

// =============================================================================
// Fast retransmit under receive load
// =============================================================================

// Session A loses one order frame and the peer receives three later ones;
// session B holds seven segments above a hole. The peer of A sends two
// duplicate ACKs, then B's segment of 1 to 100 bytes fills its hole, and A's
// third duplicate ACK follows it with a 12-byte gap. The requirements allow
// 32 cycles from the end of the third duplicate ACK to /S/ of the fast
// retransmission, with no condition on the receive path.
TB_TEST(tcp_fast_retransmit_rx_load) {
  TcpEnv t(env);
  t.enable_orders();
  t.start();
  int      draws = int(env.plusarg_int("draws", 2));
  bool     load  = env.plusarg_int("fill", 1) != 0;
  uint64_t worst = 0;

  for (int draw = 0; draw < draws; draw++) {
    int a = 5 + draw, b = 21 + draw;
    t.write_template(a, 0, order_template(128, uint8_t(0x61 + draw)));
    t.open(a, order_setup(env, a));
    SessionSetup setup_b = order_setup(env, b);
    setup_b.peer.rto     = 400000;
    t.open(b, setup_b);

    // One order frame of A lost, three received; the peer's own duplicate
    // ACKs are held and then discarded, and sent below at chosen times
    int data_frames = 0;
    t.to_peer.drop_if = [&](const Bytes&) { return data_frames++ == 0; };
    t.hold_link       = true;
    for (int i = 0; i < 4; i++) t.submit_order(uint8_t(1 + 10 * draw + i), a, 0);
    t.orders->drain(20000);
    env.step(500);
    PeerSession& pa = t.peer.session(a);
    env.check(pa.out_of_order.size() == 3, text("peer of A holds %zu segments above the loss, expected 3",
                                                pa.out_of_order.size()));

    // Seven segments of B above a hole
    PeerSession&       pb   = t.peer.session(b);
    uint32_t           rb   = pb.snd_nxt;
    uint32_t           hole = uint32_t(env.random(1, 100));
    std::vector<Bytes> pieces;
    Bytes              stream_b = random_bytes(env, hole);
    for (int i = 0; i < 7; i++) {
      pieces.push_back(random_bytes(env, size_t(env.random(16, 256))));
      stream_b.insert(stream_b.end(), pieces.back().begin(), pieces.back().end());
    }
    t.peer.record_sent(b, stream_b, env.cycle());
    uint64_t stored = t.stat(TMB_STAT_RX_OUT_OF_ORDER);
    uint32_t at     = rb + hole;
    for (const Bytes& piece : pieces) {
      t.inject(t.peer.frame(b, at, FLAG_ACK | FLAG_PSH, piece));
      at += uint32_t(piece.size());
      env.step(150);
    }
    env.step(1000);
    env.check(t.stat(TMB_STAT_RX_OUT_OF_ORDER) == stored + 7, "session B: seven segments not stored");
    t.to_engine.clear();

    // Two duplicate ACKs of A, then B's fill and A's third with a 12-byte gap
    Bytes dup = t.peer.frame(a, pa.snd_nxt, FLAG_ACK, {});
    t.inject(dup);
    env.step(120);
    t.inject(dup);
    env.step(120);
    Bytes fill(stream_b.begin(), stream_b.begin() + hole);
    tmb_tb::RxOptions tight;
    tight.min_gap = 12;
    if (load) t.inject(t.peer.frame(b, rb, FLAG_ACK | FLAG_PSH, fill));
    t.inject(dup, tight);
    env.step(400);
    if (!load) t.inject(t.peer.frame(b, rb, FLAG_ACK | FLAG_PSH, fill));

    const RxEvent* third  = nullptr;
    const RxEvent* filler = nullptr;
    for (const RxEvent& event : t.received) {
      if (event.session == a && event.due.due) third = &event;
      if (event.session == b && event.seq == rb && event.length == hole) filler = &event;
    }
    if (!third) env.fail("the model saw no third duplicate ACK");
    if (load) env.check(filler && filler->cycle < third->cycle, "B's fill did not end before A's third duplicate ACK");
    env.check(!third->tx_busy, "transmit link busy when the third duplicate ACK ended");
    const EngineSegment* retx = nullptr;
    for (const EngineSegment& seen : t.segments)
      if (seen.session == a && seen.cycle >= third->cycle && !seen.segment.payload.empty() &&
          seen.segment.seq == third->due.seq) {
        retx = &seen;
        break;
      }
    uint64_t latency = retx ? retx->cycle - third->cycle : 9999;
    worst            = std::max(worst, latency);
    env.note("draw %d: hole of %u bytes, fill ends %lld cycles before F = %llu, /S/ of the fast retransmission "
             "in F + %llu",
             draw, hole, (long long)(filler ? int64_t(third->cycle) - int64_t(filler->cycle) : 0),
             (unsigned long long)third->cycle, (unsigned long long)latency);
    if (retx) {
      uint32_t length = uint32_t(retx->segment.payload.size());
      env.check(length > 0 && length <= third->due.length,
                text("retransmission of %u bytes, at most %u allowed", length, third->due.length));
    }

    // Recovery
    t.to_peer.drop_if = nullptr;
    t.hold_link       = false;
    t.run_until_quiet(600000, "lost order and B's data recovered");
    env.check(t.delivered(b) == stream_b, text("session B: rxp carried %zu bytes, expected %zu",
                                               t.delivered(b).size(), stream_b.size()));
  }

  env.target("fast_retransmit_rx_load", double(worst), 32, "cycles", true, "test");
  t.pcap_tx.allow("tcp.analysis.out_of_order", unsigned(16 * draws));
  t.pcap_rx.allow("tcp.analysis.lost_segment", unsigned(8 * draws));
  t.pcap_rx.allow("tcp.analysis.out_of_order", unsigned(8 * draws));
  t.final_checks(true);
}

}  // namespace tmb_tcp_tb
