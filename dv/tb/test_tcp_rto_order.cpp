// =============================================================================
// test_tcp_rto_order.cpp : RTO expiry against a third duplicate ACK
// =============================================================================

#include <algorithm>
#include <cstdio>
#include <vector>

#include "tcp_env.h"

using tmb_tb::TbEnv;
using tmb_tb::text;

namespace tmb_tcp_tb {

namespace {

// =============================================================================
// Timing of interface sections 10.5.5 and 12.6
// =============================================================================

constexpr uint64_t EXPIRY_ENTRY    = 81;  // expiry of tick T enters in c(T) + 81
constexpr uint64_t EXPIRY_TO_START = 19;  // its retransmission's /S/, idle port
constexpr uint64_t SEGMENT_ENTRY   = 17;  // segment enters in F + 17 + d
constexpr uint64_t EVENT_CYCLES    = 7;   // an event is in progress e to e + 6
constexpr uint64_t FAST_LIMIT      = 32;  // fast retransmit after the third ACK
constexpr uint32_t RTO_MIN_TICKS   = 8;
constexpr uint64_t ORDER_PHASE     = 20;  // request cycle within its tick
constexpr uint64_t EARLY_ACKS      = 160; // the first two ACKs end this far ahead

struct Round {
  int64_t  offset = 0;  // entry of the third ACK less the expiry's entry
  int      session = 0;
  uint64_t tick = 0;          // tick T of the expiry
  uint64_t third_end = 0;     // F of the third duplicate ACK
  uint64_t third_entry = 0;   // F + 17 + d
  std::vector<uint64_t> retransmissions;
  uint64_t fast = 0;
  uint64_t timeout = 0;
};

}  // namespace

// =============================================================================
// Expiry and third duplicate ACK
// =============================================================================

// Every round opens a new session (RTO is RTO_MIN, 8 ticks, after the
// SYN-ACK's sample), requests a 64-byte order in cycle 20 of a tick and
// loses it on the link. Round 0 sends no third duplicate ACK and measures
// the expiry's tick T from the retransmission, which must start in
// c(T) + 100 exactly (interface section 10.5.5). Every later round places
// the third duplicate ACK so that it enters the pipeline (F + 17 + d) a
// given number of cycles from the expiry's entry in c(T) + 81; the first two
// come 160 cycles earlier. A duplicate ACK that enters in or before the
// expiry's cycle is taken first: RETX_FAST and RETX_TIMEOUT count one each,
// the fast retransmission starts within 32 cycles of F, and the timeout's
// retransmission 19 cycles after the expiry enters, which waits for the
// ACK's event to be written back. A later one follows the expiry, which
// clears the count: RETX_TIMEOUT counts one, RETX_FAST none, and the only
// retransmission starts in c(T) + 100.
TB_TEST(tcp_rto_dupack_order) {
  TcpEnv t(env);
  t.enable_orders();
  t.rto_min_ticks = RTO_MIN_TICKS;
  t.start();
  const uint64_t zero = t.reset_end();
  const uint64_t tick = t.tick_cycles;
  auto           tick_start = [&](uint64_t ticks) { return zero + ticks * tick; };

  const std::vector<int64_t> offsets{-40, -3, -2, -1, 0, 1, 2, 3, 40};
  std::vector<Round>         rounds(offsets.size() + 1);
  rounds[0].offset = 0;
  for (size_t i = 0; i < offsets.size(); i++) rounds[i + 1].offset = offsets[i];
  uint64_t ticks_to_expiry = 0;
  uint64_t inject_to_end   = 0;
  uint8_t  tag             = 1;

  for (size_t r = 0; r < rounds.size(); r++) {
    Round& round  = rounds[r];
    round.session = int(r) + 1;
    const int s   = round.session;
    t.write_template(s, 0, order_template(64, uint8_t(0x40 + r)));
    t.open(s, order_setup(env, s));
    t.run_until_quiet(20000, "open settled");
    PeerSession& peer = t.peer.session(s);

    // Cycles from handing a 64-byte frame to the driver to its last FCS byte
    if (r == 0) {
      uint64_t handed = env.cycle();
      uint64_t ended  = 0;
      auto     chained = t.on_rx_frame;
      t.on_rx_frame   = [&](const tmb_tb::RxSent& sent) {
        if (chained) chained(sent);
        if (ended == 0) ended = sent.end_cycle;
      };
      t.inject(t.peer.frame(s, peer.snd_nxt, FLAG_ACK, {}));
      env.wait_until([&] { return ended != 0; }, 200, "probe ACK on XGMII RX");
      t.on_rx_frame = chained;
      inject_to_end = ended - handed;
      t.run_until_quiet(20000, "probe ACK settled");
    }

    // Order in cycle ORDER_PHASE of a tick, lost on the link
    uint64_t request_tick = (env.cycle() - zero) / tick + 2;
    LinkSwitches lossy;
    lossy.loss = 1.0;
    t.to_peer.set(lossy);
    t.submit_order(tag++, s, 0, tick_start(request_tick) + ORDER_PHASE);
    t.orders->drain(20000);
    std::vector<uint64_t> counters_before{t.stat(TMB_STAT_RETX_FAST), t.stat(TMB_STAT_RETX_TIMEOUT)};
    uint32_t              una = t.session_register(s, TMB_SREG_SND_UNA);

    // Duplicate ACKs, the third one timed from the expiry's entry
    Bytes    dup   = t.peer.frame(s, peer.snd_nxt, FLAG_ACK, {});
    // Sent on an idle link, so /S/ is in lane 0
    uint64_t extra = uint64_t(rx_tail_cycles(dup.size() + 4, 0));
    if (r > 0) {
      round.tick        = request_tick + ticks_to_expiry;
      uint64_t entry    = uint64_t(int64_t(tick_start(round.tick) + EXPIRY_ENTRY) + round.offset);
      round.third_end   = entry - SEGMENT_ENTRY - extra;
      round.third_entry = entry;
      uint64_t first    = round.third_end - EARLY_ACKS - inject_to_end;
      if (env.cycle() + 2 > first) env.fail(text("round %zu planned in the past", r));
      env.step(first - env.cycle());
      t.inject(dup);
      env.step(40);
      t.inject(dup);
      env.step(round.third_end - inject_to_end - env.cycle());
      t.inject(dup);
    } else {
      env.step(tick_start(request_tick + 4) - env.cycle());
      t.inject(dup);
      env.step(40);
      t.inject(dup);
    }

    // Retransmissions until the peer has the order again
    uint64_t from = env.cycle();
    env.wait_until(
        [&] {
          for (const EngineSegment& seen : t.segments)
            if (seen.session == s && seen.cycle >= from && seen.segment.seq == una && !seen.segment.payload.empty())
              return true;
          return false;
        },
        uint64_t(RTO_MIN_TICKS + 4) * tick, "the retransmission of the lost order");
    env.step(400);
    for (const EngineSegment& seen : t.segments)
      if (seen.session == s && seen.segment.seq == una && !seen.segment.payload.empty())
        round.retransmissions.push_back(seen.cycle);
    round.retransmissions.erase(round.retransmissions.begin());  // the lost frame
    round.fast    = t.stat(TMB_STAT_RETX_FAST) - counters_before[0];
    round.timeout = t.stat(TMB_STAT_RETX_TIMEOUT) - counters_before[1];

    std::string name = r == 0 ? std::string("round 0") : text("third ACK entering at expiry%+lld", (long long)round.offset);
    if (r == 0) {
      // Expiry tick from the retransmission: /S/ in c(T) + 100
      uint64_t start = round.retransmissions.empty() ? 0 : round.retransmissions.front();
      uint64_t lead  = EXPIRY_ENTRY + EXPIRY_TO_START;
      if (start < zero + lead || (start - zero - lead) % tick != 0)
        env.fail(text("round 0: retransmission /S/ %llu cycles into its tick, expected %llu",
                      (unsigned long long)((start - zero) % tick), (unsigned long long)lead));
      round.tick      = (start - zero - lead) / tick;
      ticks_to_expiry = round.tick - request_tick;
      env.check(round.retransmissions.size() == 1 && round.fast == 0 && round.timeout == 1,
                text("round 0: %zu retransmissions, RETX_FAST %llu, RETX_TIMEOUT %llu, expected 1, 0, 1",
                     round.retransmissions.size(), (unsigned long long)round.fast,
                     (unsigned long long)round.timeout));
      env.note("expiry %llu ticks after the order's tick, retransmission in c(T) + %llu",
               (unsigned long long)ticks_to_expiry, (unsigned long long)lead);
    } else {
      uint64_t expiry_entry = tick_start(round.tick) + EXPIRY_ENTRY;
      bool     ack_first    = round.third_entry <= expiry_entry;
      std::vector<uint64_t> expected;
      if (ack_first) {
        uint64_t waits = std::max(expiry_entry, round.third_entry + EVENT_CYCLES);
        env.check(round.fast == 1 && round.timeout == 1,
                  text("%s: RETX_FAST %llu and RETX_TIMEOUT %llu, expected 1 and 1", name.c_str(),
                       (unsigned long long)round.fast, (unsigned long long)round.timeout));
        env.check(round.retransmissions.size() == 2,
                  text("%s: %zu retransmissions, expected the fast one and the timeout's", name.c_str(),
                       round.retransmissions.size()));
        if (!round.retransmissions.empty())
          env.check(round.retransmissions[0] <= round.third_end + FAST_LIMIT,
                    text("%s: fast retransmission %lld cycles after the third ACK's last FCS byte", name.c_str(),
                         (long long)(round.retransmissions[0] - round.third_end)));
        // Exact only when the fast retransmission has left the port by then
        bool idle = round.retransmissions.size() >= 2 && round.retransmissions[0] + 24 < waits + EXPIRY_TO_START;
        if (round.retransmissions.size() >= 2 && !idle)
          env.check(round.retransmissions[1] >= waits + EXPIRY_TO_START,
                    text("%s: timeout retransmission %lld cycles after the expiry could enter, at least %llu",
                         name.c_str(), (long long)(round.retransmissions[1] - waits),
                         (unsigned long long)EXPIRY_TO_START));
        if (idle)
          env.check(round.retransmissions[1] == waits + EXPIRY_TO_START,
                    text("%s: timeout retransmission %lld cycles after the expiry could enter, expected %llu",
                         name.c_str(), (long long)(round.retransmissions[1] - waits),
                         (unsigned long long)EXPIRY_TO_START));
      } else {
        env.check(round.fast == 0 && round.timeout == 1,
                  text("%s: RETX_FAST %llu and RETX_TIMEOUT %llu, expected 0 and 1", name.c_str(),
                       (unsigned long long)round.fast, (unsigned long long)round.timeout));
        env.check(round.retransmissions.size() == 1,
                  text("%s: %zu retransmissions, expected the timeout's alone", name.c_str(),
                       round.retransmissions.size()));
        if (!round.retransmissions.empty())
          env.check(round.retransmissions[0] == expiry_entry + EXPIRY_TO_START,
                    text("%s: timeout retransmission %lld cycles after c(T), expected %llu", name.c_str(),
                         (long long)(round.retransmissions[0] - tick_start(round.tick)),
                         (unsigned long long)(EXPIRY_ENTRY + EXPIRY_TO_START)));
      }
      env.note("%s: %zu retransmissions at %s, RETX_FAST %llu, RETX_TIMEOUT %llu", name.c_str(),
               round.retransmissions.size(),
               round.retransmissions.empty()
                   ? "-"
                   : text("c(T)%+lld", (long long)(round.retransmissions.front() - tick_start(round.tick))).c_str(),
               (unsigned long long)round.fast, (unsigned long long)round.timeout);
    }

    // Peer has the order again
    t.to_peer.set(LinkSwitches());
    t.run_until_quiet(200000, "order acknowledged after the round");
  }
  t.final_checks(true);
}

}  // namespace tmb_tcp_tb
