// =============================================================================
// test_tcp_rto_sweep.cpp : RTO retransmission against a new order's capture
// =============================================================================

#include "tcp_env.h"

using tmb_tb::TbEnv;

namespace tmb_tcp_tb {

// =============================================================================
// Sweep of an order request over the RTO expiry
// =============================================================================

// Every round loses eight 128-byte orders of session 3 on the way to the
// peer, so its RTO fires and the retransmission reads 1,024 ring bytes, which
// cover every bank. A contending order, of session 3 in even rounds and of
// session 40 in odd rounds, is requested at an offset from the expected
// retransmission start. The offsets step over the expiry, so the contender's
// capture writes land before, inside and after the first pass of the
// retransmit reads.
//
// The first round has no contender and measures the cycles from the first
// lost request to the retransmission. Every later round requests its lost
// orders in the same phase of the timer tick, so the expiry falls the same
// number of cycles after them.

namespace {

constexpr int      LOSSY        = 3;
constexpr int      OTHER        = 40;
constexpr int      LOST_ORDERS  = 8;
constexpr int      ORDER_BYTES  = 128;
constexpr uint64_t ORDER_SPACING = 28;
constexpr int64_t  FIRST_OFFSET = -56;
constexpr int64_t  LAST_OFFSET  = 16;
constexpr int64_t  OFFSET_STEP  = 2;

struct Round {
  int64_t  offset     = 0;
  int      contender  = -1;
  uint64_t lost_first = 0;  // request cycle of the first lost order
  uint64_t retx_start = 0;  // /S/ of the retransmission
  uint64_t order_start = 0; // /S/ of the contender
  uint32_t retx_seq   = 0;
  uint32_t retx_bytes = 0;
};

}  // namespace

TB_TEST(tcp_rto_bank_sweep) {
  TcpEnv t(env);
  t.follow_timeouts = true;
  t.enable_orders();
  t.start();
  t.peer.immediate_acks = true;

  t.write_template(LOSSY, 0, order_template(ORDER_BYTES, 0x21));
  t.write_template(OTHER, 0, order_template(ORDER_BYTES, 0x93));
  t.open(LOSSY, order_setup(env, LOSSY));
  t.open(OTHER, order_setup(env, OTHER));

  // Loss of the session's data while armed
  bool dropping = false;
  t.to_peer.drop_if = [&](const Bytes& frame) {
    if (!dropping) return false;
    tmb_tb::ParsedSegment parsed = tmb_tb::parse_segment(frame);
    return parsed.ok && parsed.segment.dst_ip == peer_ip(LOSSY) &&
           parsed.segment.dst_port == peer_port(LOSSY);
  };

  uint8_t tag     = 1;
  auto    next_tag = [&]() {
    uint8_t value = tag;
    tag           = uint8_t(tag == 250 ? 1 : tag + 1);
    return value;
  };
  auto acknowledged = [&](int s) {
    const ModelSession& m = t.model.session(s);
    return m.snd_una == m.snd_max && t.peer.session(s).rcv_nxt == m.snd_max;
  };

  std::vector<Round> rounds;
  uint64_t           phase_base   = 0;
  uint64_t           expiry_delay = 0;
  int                count        = 1 + int((LAST_OFFSET - FIRST_OFFSET) / OFFSET_STEP) + 1;

  for (int r = 0; r < count; r++) {
    Round round;
    round.offset    = r == 0 ? 0 : FIRST_OFFSET + (r - 1) * OFFSET_STEP;
    round.contender = r == 0 ? -1 : (r % 2 ? LOSSY : OTHER);

    // Acknowledged order, for an RTT sample after the last round's backoff
    t.submit_order(next_tag(), LOSSY, 0);
    t.orders->drain(20000);
    env.wait_until([&]() { return acknowledged(LOSSY) && acknowledged(OTHER); }, 20000,
                   "round " + std::to_string(r) + " clean order acknowledged");
    env.step(200);

    // Lost orders in a fixed tick phase
    uint64_t first = env.cycle() + 40;
    if (r == 0) phase_base = first;
    first += (uint64_t(t.tick_cycles) - (first - phase_base) % uint64_t(t.tick_cycles)) % uint64_t(t.tick_cycles);
    round.lost_first = first;
    uint64_t retx_stat = t.stat(TMB_STAT_RETX_TIMEOUT);
    dropping           = true;
    for (int i = 0; i < LOST_ORDERS; i++) {
      tmb_tb::OrderPlan plan;
      plan.tag           = next_tag();
      plan.session       = LOSSY;
      plan.request_cycle = first + uint64_t(i) * ORDER_SPACING;
      plan.decisions.push_back({tmb_tb::DEC_COMMIT, 0, {tmb_tb::Anchor::DECISION_DEADLINE, 0}});
      t.orders->submit(plan);
    }
    t.orders->drain(20000);
    dropping      = false;
    uint32_t una  = t.model.session(LOSSY).snd_una;
    size_t   seen = t.segments.size();

    // Contender around the expected retransmission
    size_t contender = 0;
    if (r > 0) {
      uint64_t request = uint64_t(int64_t(first + expiry_delay) + round.offset);
      if (request <= env.cycle() + 2) env.fail("round " + std::to_string(r) + ": contender request in the past");
      tmb_tb::OrderPlan plan;
      plan.tag           = next_tag();
      plan.session       = round.contender;
      plan.request_cycle = request;
      plan.decisions.push_back({tmb_tb::DEC_COMMIT, 0, {tmb_tb::Anchor::DECISION_DEADLINE, 0}});
      contender = t.orders->submit(plan);
    }

    // Retransmission from snd_una
    uint64_t limit = 4 * uint64_t(t.rto_min_ticks) * uint64_t(t.tick_cycles) + 4000;
    env.wait_until([&]() {
      for (size_t i = seen; i < t.segments.size(); i++)
        if (t.segments[i].session == LOSSY && t.segments[i].segment.seq == una &&
            !t.segments[i].segment.payload.empty())
          return true;
      return false;
    }, limit, "round " + std::to_string(r) + " retransmission");
    for (size_t i = seen; i < t.segments.size(); i++)
      if (t.segments[i].session == LOSSY && t.segments[i].segment.seq == una &&
          !t.segments[i].segment.payload.empty()) {
        round.retx_start = t.segments[i].cycle;
        round.retx_seq   = una;
        round.retx_bytes = uint32_t(t.segments[i].segment.payload.size());
        break;
      }
    if (r == 0) expiry_delay = round.retx_start - first;

    t.orders->drain(20000);
    env.wait_until([&]() { return acknowledged(LOSSY) && acknowledged(OTHER); }, limit,
                   "round " + std::to_string(r) + " every committed byte acknowledged");
    if (r > 0) {
      const tmb_tb::OrderRecord& order = t.orders->record(contender);
      env.check(order.ended && order.end_code == tmb_tb::END_COMMITTED,
                "round " + std::to_string(r) + ": contending order did not commit");
      round.order_start = order.start;
    }
    env.check(t.stat(TMB_STAT_RETX_TIMEOUT) > retx_stat,
              "round " + std::to_string(r) + ": retransmission without a counted timeout");
    env.check(round.retx_bytes >= uint32_t(LOST_ORDERS * ORDER_BYTES),
              "round " + std::to_string(r) + ": retransmission of " + std::to_string(round.retx_bytes) +
                  " bytes, the lost range is " + std::to_string(LOST_ORDERS * ORDER_BYTES));
    rounds.push_back(round);
  }

  // Contender start against the retransmission start
  unsigned before = 0;
  unsigned after  = 0;
  for (const Round& round : rounds) {
    if (round.contender < 0) continue;
    int64_t ahead = int64_t(round.retx_start) - int64_t(round.order_start);
    if (ahead > 0) before++;
    else after++;
    if (env.has_plusarg("trace"))
      env.note("offset %lld session %d: order /S/ %lld cycles before the retransmission",
               (long long)round.offset, round.contender, (long long)ahead);
  }
  env.note("expiry %llu cycles after the first lost request; contenders started %u before and %u "
           "after the retransmission",
           (unsigned long long)expiry_delay, before, after);
  env.check(before > 0 && after > 0, "the sweep did not cross the retransmission start");

  t.run_until_quiet(200000, "sweep drained");
  t.pcap_tx.allow("tcp.analysis.out_of_order", unsigned(2 * count));
  t.final_checks(true);
  env.check(t.peer.session(LOSSY).mismatched_bytes == 0, "retransmitted bytes differ at the peer");
}

}  // namespace tmb_tcp_tb

