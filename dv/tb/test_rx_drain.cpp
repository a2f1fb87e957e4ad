// =============================================================================
// test_rx_drain.cpp : drains of stored segments under receive load
// =============================================================================

#include <algorithm>
#include <functional>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "rx_runs.h"
#include "tcp_env.h"

using tmb_tb::TbEnv;
using tmb_tb::text;

namespace tmb_tcp_tb {

namespace {

constexpr int      PACKED_GAP            = 5;    // lanes from /T/ to /S/
constexpr uint64_t FAST_RETRANSMIT_LIMIT = 32;   // cycles, requirements
constexpr size_t   REORDER_SLOTS         = 8;
// A register read in cycle c shows the final R of a segment whose last FCS
// byte came in F <= c - 167: its transfer on seg by F + 152 + d (interface
// section 12.6) and the mirror_wr of the same event 13 cycles after it
constexpr uint64_t RCV_NXT_SEEN_AFTER    = RX_LOAD_SEG + 13 + 1 + 1;

tmb_tb::RxOptions packed(int gap = PACKED_GAP) {
  tmb_tb::RxOptions options;
  options.min_gap = gap;
  options.deficit = false;
  return options;
}

SessionSetup drain_setup(TbEnv& env, int s) {
  SessionSetup setup = order_setup(env, s);
  setup.peer.rto     = 400000;
  return setup;
}

// =============================================================================
// RCV_NXT and ACK numbers
// =============================================================================

// RCV_NXT of the watched sessions read back to back
class ReceivePoll {
 public:
  struct Read {
    uint64_t cycle;  // first access cycle
    int      session;
    uint32_t value;
  };

  ReceivePoll(TcpEnv& t, std::vector<int> sessions) : t_(t), sessions_(std::move(sessions)) {}

  void start() {
    if (running_) return;
    running_ = true;
    next();
  }

  void stop() {
    running_ = false;
    t_.env.wait_until([&] { return t_.apb.idle(); }, 200, "RCV_NXT reads ended");
  }

  std::vector<Read> reads;

 private:
  void next() {
    if (!running_) return;
    int s = sessions_[turn_++ % sessions_.size()];
    t_.apb.post(false, TMB_SESS_BASE(s) + TMB_SREG_RCV_NXT, 0, [this, s](const tmb_tb::ApbResult& r) {
      reads.push_back({r.cycle - 2, s, r.data});
      next();
    });
  }

  TcpEnv&          t_;
  std::vector<int> sessions_;
  size_t           turn_    = 0;
  bool             running_ = false;
};

// Model R of session s after every segment with its last FCS byte up to
// `cycle`
uint32_t model_r_at(const TcpEnv& t, int s, uint64_t cycle, uint32_t start) {
  uint32_t r = start;
  for (const RxEvent& event : t.received)
    if (event.session == s && event.cycle <= cycle) r = event.rcv_nxt;
  return r;
}

// Every RCV_NXT read of session s is a value R takes, never behind an earlier
// read, never ahead of the model and never behind a segment that ended
// RCV_NXT_SEEN_AFTER cycles before it
unsigned judge_reads(TcpEnv& t, const ReceivePoll& poll, int s) {
  std::set<uint32_t> points = receive_points(t, s);
  uint32_t           start  = receive_start(t, s);
  uint32_t           last   = start;
  unsigned wrong   = 0;
  unsigned checked = 0;
  for (const ReceivePoll::Read& read : poll.reads) {
    if (read.session != s) continue;
    checked++;
    uint32_t high = model_r_at(t, s, read.cycle, start);
    uint32_t low  = read.cycle > RCV_NXT_SEEN_AFTER ? model_r_at(t, s, read.cycle - RCV_NXT_SEEN_AFTER, start)
                                                    : start;
    std::string fault;
    if (!points.count(read.value)) fault = "a value R never takes";
    else if (seq_lt(read.value, last)) fault = text("behind the earlier read 0x%08x", last);
    else if (seq_gt(read.value, high)) fault = text("ahead of the model's 0x%08x", high);
    else if (seq_lt(read.value, low)) fault = text("behind 0x%08x, final more than %llu cycles before", low,
                                                   (unsigned long long)RCV_NXT_SEEN_AFTER);
    if (!fault.empty() && wrong++ < 4)
      t.env.error(text("session %d: RCV_NXT read 0x%08x in cycle %llu is %s", s, read.value,
                       (unsigned long long)read.cycle, fault.c_str()));
    last = read.value;
  }
  return checked;
}

// Waits until rxp has carried every in-order byte of the model
void wait_delivered(TcpEnv& t, const std::vector<int>& sessions, const std::string& what) {
  t.env.wait_until(
      [&] {
        for (int s : sessions)
          if (t.model.is_open(s) && t.delivered(s).size() < t.model.session(s).delivered.size()) return false;
        return true;
      },
      20000, what);
}

}  // namespace

// =============================================================================
// Fast retransmit behind drains
// =============================================================================

namespace {

// Latest model event of a segment of session s at seq with `length` bytes
const RxEvent* rx_event(const TcpEnv& t, int s, uint32_t seq, size_t length) {
  const RxEvent* found = nullptr;
  for (const RxEvent& event : t.received)
    if (event.session == s && event.seq == seq && event.length == uint32_t(length)) found = &event;
  return found;
}

}  // namespace

// Session A loses one order frame and the peer receives three later ones.
// One or two other sessions hold c stored segments above a hole. After two
// duplicate ACKs of A, the segments that fill those holes and A's third
// duplicate ACK follow each other with gaps of 5 lanes while rxp is stalled.
// The requirements allow 32 cycles from the last FCS byte of the third
// duplicate ACK to /S/ of the fast retransmission, whatever the receive path
// holds. Cases: c = 1, 2, 4 and 8 in one session, and 4 + 4 and 1 + 7 in two.
TB_TEST(tcp_fast_retransmit_drain) {
  TcpEnv t(env);
  t.enable_orders();
  t.start();
  const std::vector<std::vector<int>> cases = {{1}, {2}, {4}, {8}, {4, 4}, {1, 7}};
  uint64_t                 worst = 0;
  std::vector<std::string> figures;
  unsigned                 stored_sent = 0;
  unsigned                 holes_sent  = 0;

  for (size_t n = 0; n < cases.size(); n++) {
    const std::vector<int>& counts = cases[n];
    int                     a      = 5 + int(n);
    std::string             where  = text("case %zu", n);
    std::vector<int>        fillers;
    for (size_t f = 0; f < counts.size(); f++) fillers.push_back(21 + int(n) + 8 * int(f));
    t.write_template(a, 0, order_template(128, uint8_t(0x61 + n)));
    t.open(a, order_setup(env, a));
    for (int b : fillers) t.open(b, drain_setup(env, b));
    uint8_t      tag = uint8_t(1 + 10 * n);
    PeerSession& pa  = lose_first_order(t, a, tag, 0, where);

    // Stored segments of the filler sessions
    std::vector<HoleLayout> layouts;
    for (size_t f = 0; f < fillers.size(); f++) {
      layouts.push_back(store_pieces(t, fillers[f], size_t(env.random(1, 100)), counts[f], 16, 256));
      stored_sent += unsigned(counts[f]);
      holes_sent++;
    }
    env.step(1500);
    for (size_t f = 0; f < fillers.size(); f++)
      env.check(t.model.session(fillers[f]).held.size() == size_t(counts[f]),
                text("case %zu: session %d holds %zu stored segments in the model, %d sent", n, fillers[f],
                     t.model.session(fillers[f]).held.size(), counts[f]));
    t.to_engine.clear();

    // Two duplicate ACKs of A, then the fills and the third, packed, with
    // rxp stalled
    Bytes dup = t.peer.frame(a, pa.snd_nxt, FLAG_ACK, {});
    t.inject(dup);
    env.step(120);
    t.inject(dup);
    env.step(120);
    t.rxp.set_stall_chance(1.0);
    for (size_t f = 0; f < fillers.size(); f++) {
      t.peer.record_sent(fillers[f], layouts[f].stream(), env.cycle());
      t.inject(t.peer.frame(fillers[f], layouts[f].base, FLAG_ACK | FLAG_PSH, layouts[f].hole), packed());
    }
    t.inject(dup, packed());
    env.step(400);

    FastRetransmit retx = fast_retransmit(t, a, where);
    std::string    ahead;
    for (size_t f = 0; f < fillers.size(); f++) {
      const RxEvent* fill = rx_event(t, fillers[f], layouts[f].base, layouts[f].hole.size());
      if (!fill || fill->cycle >= retx.third.cycle) {
        env.error(text("case %zu: the fill of session %d did not end before the third duplicate ACK", n, fillers[f]));
        continue;
      }
      ahead += text("%s%d stored, fill F - %llu", ahead.empty() ? "" : "; ", counts[f],
                    (unsigned long long)(retx.third.cycle - fill->cycle));
    }
    worst = std::max(worst, retx.latency);
    std::string label;
    for (size_t f = 0; f < counts.size(); f++) label += text("%s%d", f ? "+" : "", counts[f]);
    figures.push_back(text("c=%s: %llu", label.c_str(), (unsigned long long)retx.latency));
    env.note("case %zu (c = %s): %s; third duplicate ACK ends in F = %llu with the transmit link %s, /S/ of the "
             "fast retransmission in F + %llu",
             n, label.c_str(), ahead.c_str(), (unsigned long long)retx.third.cycle,
             retx.third.tx_busy ? "busy" : "idle", (unsigned long long)retx.latency);

    // Recovery with rxp running again
    t.rxp.set_stall_chance(0.0);
    t.to_peer.drop_if = nullptr;
    t.hold_link       = false;
    t.run_until_quiet(600000, "lost order and the filler data recovered");
    for (size_t f = 0; f < fillers.size(); f++)
      env.check(t.delivered(fillers[f]) == layouts[f].stream(),
                text("case %zu: session %d: rxp carried %zu bytes, expected %zu", n, fillers[f],
                     t.delivered(fillers[f]).size(), layouts[f].stream().size()));
  }

  std::string all;
  for (const std::string& figure : figures) all += (all.empty() ? "" : ", ") + figure;
  env.note("fast retransmission /S/ after the third duplicate ACK, in cycles: %s", all.c_str());
  if (worst > FAST_RETRANSMIT_LIMIT)
    env.error(text("fast retransmit behind drains in %s cycles, limit %llu", all.c_str(),
                   (unsigned long long)FAST_RETRANSMIT_LIMIT));
  env.target("fast_retransmit_drain", double(worst), double(FAST_RETRANSMIT_LIMIT), "cycles", true, "test");
  t.pcap_tx.allow("tcp.analysis.out_of_order", unsigned(16 * cases.size()));
  t.pcap_rx.allow("tcp.analysis.lost_segment", stored_sent + holes_sent);
  t.pcap_rx.allow("tcp.analysis.out_of_order", stored_sent + holes_sent);
  t.final_checks(true);
}

// =============================================================================
// Fast retransmit behind drains with the other class paused
// =============================================================================

namespace {

constexpr int      BEHIND_STORED   = 7;
constexpr int      BEHIND_A        = 1;
constexpr int      BEHIND_B        = 2;
constexpr int      BEHIND_C        = 3;
constexpr uint16_t PAUSE_LONGEST   = 0xFFFF;  // quanta
constexpr uint64_t ACK_AFTER_PAUSE = 400;     // cycles from the release
constexpr int      C_HOLE_LONGEST  = 20;      // bytes

enum class BehindFill { PURE_ACK, SECOND_DRAIN };

// First engine frame of session s from cycle `from` on whose ACK reaches ack
const EngineSegment* ack_after(const TcpEnv& t, int s, uint64_t from, uint32_t ack) {
  for (const EngineSegment& seen : t.segments)
    if (seen.session == s && seen.cycle >= from && (seen.segment.flags & FLAG_ACK) && seq_ge(seen.segment.ack, ack))
      return &seen;
  return nullptr;
}

// Session A (urgency class a) loses the first of four order frames. Session
// B (class b) holds seven stored segments above a hole, and in the second
// case session C (class b) one. The peer pauses priority b, which is PCP b
// of URGENCY[b], so no frame of B or C can take the transmit port and
// XGMII TX stays empty until A's fast retransmission. Two duplicate ACKs of
// A 40 cycles apart are followed, with gaps of `gap` lanes, by B's fill,
// which connects the stored segments, then `pure_acks` pure ACKs of B at its
// final R or C's fill, then A's third duplicate ACK.
void fast_retransmit_behind(TbEnv& env, BehindFill second, const std::string& name, int pure_acks = 1,
                            int gap = tmb_tb::NOMINAL_GAP) {
  std::vector<std::pair<uint64_t, uint64_t>> tx_frames;  // /S/ and end of every frame on XGMII TX
  TcpEnv t(env);
  t.wscale = 7;
  t.enable_orders();
  t.start();
  RunEnds runs(t);
  auto     chained = t.on_any_frame;
  t.on_any_frame   = [&tx_frames, chained](const tmb_tb::TxFrame& frame) {
    if (chained) chained(frame);
    tx_frames.push_back({frame.start_cycle, frame.end_cycle});
  };

  const bool two_drains = second == BehindFill::SECOND_DRAIN;
  const int  a = BEHIND_A, b = BEHIND_B, c = BEHIND_C;
  int        class_a = int(env.random(0, TMB_URGENCY_CLASSES - 1));
  int        class_b = int(env.random(0, TMB_URGENCY_CLASSES - 2));
  if (class_b >= class_a) class_b++;
  bool timestamps = env.seed() % 2 == 1;

  // PFC, URGENCY[k] with PCP k
  t.apb.write_ok(TMB_REG_CTRL, TMB_PAUSE_PFC << TMB_CTRL_PAUSE_MODE_SHIFT);
  for (unsigned k = 0; k < TMB_URGENCY_CLASSES; k++) t.apb.write_ok(TMB_REG_URGENCY(k), k << TMB_URGENCY_PCP_SHIFT);
  auto setup = [&](SessionSetup base, int urgency) {
    base.urgency       = unsigned(urgency);
    base.offer_ts      = timestamps;
    base.peer.offer_ts = timestamps;
    base.peer.offer_ws = true;
    base.peer.ws       = 7;
    // A multiple of 128 bytes, so that the unscaled window of the SYN-ACK
    // equals every later scaled one and the first ACK of A counts as a
    // duplicate, not as a window update
    base.peer.window = 0xFFFFu & ~((1u << 7) - 1);
    return base;
  };
  t.write_template(a, 0, order_template(128, 0x61));
  t.open(a, setup(order_setup(env, a), class_a));
  t.open(b, setup(drain_setup(env, b), class_b));
  if (two_drains) t.open(c, setup(drain_setup(env, c), class_b));
  t.run_until_quiet(20000, "opens settled");
  uint64_t     pauses_before = t.stat(TMB_STAT_RX_PAUSE);
  uint8_t      tag           = 1;
  PeerSession& pa            = lose_first_order(t, a, tag, class_a, name);

  // Stored segments of B and C, hole sizes drawn or fixed by +b_hole and
  // +c_hole. C's hole is kept short, because a longer fill of C lets more of
  // B's drain pass before the third duplicate ACK of A ends.
  size_t     hole_b = size_t(env.plusarg_int("b_hole", int64_t(env.random(1, 100))));
  HoleLayout lb     = store_pieces(t, b, hole_b, BEHIND_STORED, 1, 60);
  HoleLayout lc;
  if (two_drains) {
    size_t hole_c = size_t(env.plusarg_int("c_hole", int64_t(env.random(1, C_HOLE_LONGEST))));
    lc            = store_pieces(t, c, hole_c, 1, 1, 60);
  }
  env.step(1500);
  env.check(t.model.session(b).held.size() == size_t(BEHIND_STORED),
            text("session B holds %zu stored segments in the model, %d sent", t.model.session(b).held.size(),
                 BEHIND_STORED));
  if (two_drains)
    env.check(t.model.session(c).held.size() == 1,
              text("session C holds %zu stored segments in the model, 1 sent", t.model.session(c).held.size()));
  t.to_engine.clear();

  // Priority b paused for the rest of the measurement
  pause_priority(t, class_b, PAUSE_LONGEST);
  env.step(16);
  uint64_t quiet_from = env.cycle();

  // Two duplicate ACKs of A, then the fills and the third with 12-lane gaps
  Bytes dup = t.peer.frame(a, pa.snd_nxt, FLAG_ACK, {});
  t.inject(dup);
  env.step(40);
  t.inject(dup);
  env.step(40);
  tmb_tb::RxOptions spaced = packed(gap);
  t.peer.record_sent(b, lb.stream(), env.cycle());
  if (two_drains) t.peer.record_sent(c, lc.stream(), env.cycle());
  t.inject(t.peer.frame(b, lb.base, FLAG_ACK | FLAG_PSH, lb.hole), spaced);
  if (two_drains) t.inject(t.peer.frame(c, lc.base, FLAG_ACK | FLAG_PSH, lc.hole), spaced);
  else
    for (int k = 0; k < pure_acks; k++) t.inject(t.peer.frame(b, lb.end(), FLAG_ACK, {}), spaced);
  t.inject(dup, spaced);
  env.wait_until([&] { return t.rx.idle(); }, 1000, "burst on XGMII RX");
  env.step(400);

  // The burst as the model took it
  FastRetransmit retx   = fast_retransmit(t, a, name);
  uint64_t       F      = retx.third.cycle;
  const RxEvent* fill_b = rx_event(t, b, lb.base, lb.hole.size());
  const RxEvent* middle = two_drains ? rx_event(t, c, lc.base, lc.hole.size()) : rx_event(t, b, lb.end(), 0);
  if (!fill_b || !middle) env.fail(name + ": a segment of the burst is missing from the model");
  env.check(fill_b->rule == AckRule::NOW && fill_b->rcv_nxt == lb.end(),
            text("B's fill: model rule %s and R 0x%08x, expected NOW and 0x%08x", ack_rule_name(fill_b->rule),
                 fill_b->rcv_nxt, lb.end()));
  if (two_drains)
    env.check(middle->rule == AckRule::NOW && middle->rcv_nxt == lc.end(),
              text("C's fill: model rule %s and R 0x%08x, expected NOW and 0x%08x", ack_rule_name(middle->rule),
                   middle->rcv_nxt, lc.end()));
  else
    env.check(middle->rule == AckRule::NONE && middle->rcv_nxt == lb.end(),
              text("B's pure ACK: model rule %s and R 0x%08x, expected NONE and 0x%08x",
                   ack_rule_name(middle->rule), middle->rcv_nxt, lb.end()));
  env.check(fill_b->cycle < middle->cycle && middle->cycle < F, "burst not in the order sent on XGMII RX");
  uint64_t fill_end   = fill_b->cycle;
  uint64_t middle_end = middle->cycle;

  // XGMII TX carries nothing but the fast retransmission
  uint64_t until = retx.sent ? retx.frame.cycle : F + FAST_RETRANSMIT_LIMIT;
  env.check(!retx.third.tx_busy, "XGMII TX inside a frame at the third duplicate ACK");
  for (const auto& frame : tx_frames)
    if (frame.second >= quiet_from && frame.first < until)
      env.error(text("frame on XGMII TX from /S/ %llu to %llu, inside the measurement from %llu",
                     (unsigned long long)frame.first, (unsigned long long)frame.second,
                     (unsigned long long)quiet_from));

  std::string label = two_drains ? "C's fill" : pure_acks == 1 ? "B's pure ACK" : "B's first pure ACK";
  std::string sizes = text("B's hole %zu bytes below %d stored", lb.hole.size(), BEHIND_STORED);
  if (two_drains) sizes += text(", C's hole %zu bytes below 1", lc.hole.size());
  else sizes += text(", %d pure ACK%s of B, gaps of %d lanes", pure_acks, pure_acks == 1 ? "" : "s", gap);
  env.note("%s: classes a = %d, b = %d, timestamps %s, %s; B's fill ends in F - %llu, %s in F - %llu, the third "
           "duplicate ACK of A in F = %llu; /S/ of the fast retransmission in F + %llu",
           name.c_str(), class_a, class_b, timestamps ? "on" : "off", sizes.c_str(),
           (unsigned long long)(F - fill_end), label.c_str(), (unsigned long long)(F - middle_end),
           (unsigned long long)F, (unsigned long long)retx.latency);
  if (retx.latency > FAST_RETRANSMIT_LIMIT)
    env.error(text("fast retransmission /S/ in F + %llu behind B's drain and %s, limit %llu",
                   (unsigned long long)retx.latency, label.c_str(), (unsigned long long)FAST_RETRANSMIT_LIMIT));
  env.target(name, double(retx.latency), double(FAST_RETRANSMIT_LIMIT), "cycles", true,
             tmb_tb::kSessions == TMB_SESSIONS ? "test" : "test-reduced");

  // Release, then the ACKs of the fills and the recovery of A
  pause_priority(t, class_b, 0);
  uint64_t release = env.cycle();
  for (const EngineSegment& seen : t.segments)
    if ((seen.session == b || (two_drains && seen.session == c)) && seen.cycle >= quiet_from && seen.cycle < release)
      env.error(text("session %d sent a frame in cycle %llu while its priority was paused", seen.session,
                     (unsigned long long)seen.cycle));
  t.to_peer.drop_if = nullptr;
  t.hold_link       = false;
  t.run_until_quiet(600000, "lost order and the data of B and C recovered");

  env.check(t.delivered(b) == lb.stream(),
            text("session B: rxp carried %zu bytes, expected %zu in order", t.delivered(b).size(), lb.stream().size()));
  if (two_drains)
    env.check(t.delivered(c) == lc.stream(), text("session C: rxp carried %zu bytes, expected %zu in order",
                                                  t.delivered(c).size(), lc.stream().size()));
  std::vector<std::pair<int, uint32_t>> fills = {{b, lb.end()}};
  if (two_drains) fills.push_back({c, lc.end()});
  for (const auto& fill : fills) {
    const EngineSegment* ack = ack_after(t, fill.first, release, fill.second);
    if (!ack || ack->cycle > release + ACK_AFTER_PAUSE)
      env.error(text("session %d: no ACK of 0x%08x within %llu cycles of the release", fill.first, fill.second,
                     (unsigned long long)ACK_AFTER_PAUSE));
  }
  env.check(t.stat(TMB_STAT_RX_PAUSE) - pauses_before == 2, "RX_PAUSE did not count both PFC frames");
  runs.check(b);
  if (two_drains) runs.check(c);
  runs.check_beats();
  judge_acks(t, b);
  if (two_drains) judge_acks(t, c);

  // The pause holds the immediate ACKs of the fills, so their slack runs
  // from the release
  t.check_ack_rules(std::max<uint64_t>(ACK_AFTER_PAUSE, release + ACK_AFTER_PAUSE - fill_end));
  unsigned stored = unsigned(BEHIND_STORED + (two_drains ? 1 : 0));
  unsigned holes  = two_drains ? 2 : 1;
  t.pcap_tx.allow("tcp.analysis.out_of_order", 16);
  t.pcap_rx.allow("tcp.analysis.lost_segment", stored + holes);
  t.pcap_rx.allow("tcp.analysis.out_of_order", stored + holes);
  t.final_checks(true);
}

}  // namespace

// Pure ACK of B between its fill and A's third duplicate ACK
TB_TEST(tcp_fast_retransmit_behind_drain_ack) {
  fast_retransmit_behind(env, BehindFill::PURE_ACK, "tcp_fast_retransmit_behind_drain_ack");
}

// Fill of C between B's fill and A's third duplicate ACK
TB_TEST(tcp_fast_retransmit_behind_two_drains) {
  fast_retransmit_behind(env, BehindFill::SECOND_DRAIN, "tcp_fast_retransmit_behind_two_drains");
}

// Two or three pure ACKs of B between its fill and A's third duplicate ACK,
// all set aside while B's removal runs, with gaps of 12 or of 5 lanes
TB_TEST(tcp_fast_retransmit_behind_aside_acks) {
  fast_retransmit_behind(env, BehindFill::PURE_ACK, "tcp_fast_retransmit_behind_aside_acks", 2);
}

TB_TEST(tcp_fast_retransmit_behind_aside_acks_packed) {
  fast_retransmit_behind(env, BehindFill::PURE_ACK, "tcp_fast_retransmit_behind_aside_acks_packed", 2, PACKED_GAP);
}

TB_TEST(tcp_fast_retransmit_behind_three_aside_acks) {
  fast_retransmit_behind(env, BehindFill::PURE_ACK, "tcp_fast_retransmit_behind_three_aside_acks", 3);
}

TB_TEST(tcp_fast_retransmit_behind_three_aside_acks_packed) {
  fast_retransmit_behind(env, BehindFill::PURE_ACK, "tcp_fast_retransmit_behind_three_aside_acks_packed", 3,
                         PACKED_GAP);
}

// =============================================================================
// Drains among other sessions' segments
// =============================================================================

namespace {

constexpr int INTERLEAVE_SESSIONS = 4;
constexpr int INTERLEAVE_BASE     = 24;

struct SessionRound {
  int                s      = 0;
  bool               holes  = false;
  HoleLayout         layout;       // hole split into fill pieces below
  std::vector<Bytes> fill;         // pieces of the hole, in order
  std::vector<Bytes> after;        // in-order data after the stored pieces
  int                pure_acks = 0;
};

}  // namespace

// Four sessions; in each round three or four of them hold stored segments
// above a hole, up to eight in all. A burst with gaps of 5 lanes then
// carries, in a random interleaving, the pieces that fill each hole (the
// last one connects the stored segments), further in-order data of those
// sessions, in-order data of a session without a hole and pure ACKs. rxp is
// stalled outright for a random time from the start of the burst and at
// random after that. RCV_NXT of the four sessions is read back to back
// throughout. Each session must get every byte exactly once and in order,
// tlast at the end of every run of interface section 12.5.4 and its own
// tuser, the ACKs of section 12.5.2, ACK numbers and RCV_NXT values that R
// takes, in order, and RX_OUT_OF_ORDER for every stored segment.
TB_TEST(rx_drain_interleave) {
  TcpEnv t(env);
  t.start();
  RunEnds         runs(t);
  std::vector<int> sessions;
  for (int i = 0; i < INTERLEAVE_SESSIONS; i++) sessions.push_back(INTERLEAVE_BASE + i);
  for (int s : sessions) t.open(s, drain_setup(env, s));
  t.run_until_quiet(20000, "opens settled");

  ReceivePoll poll(t, sessions);
  int         rounds       = int(env.plusarg_int("rounds", 8));
  unsigned    stored_sent  = 0;
  unsigned    holes_sent   = 0;
  unsigned    fills_sent   = 0;
  unsigned    frames_sent  = 0;
  uint64_t    longest_stall = 0;
  uint64_t    out_of_order  = t.stat(TMB_STAT_RX_OUT_OF_ORDER);
  uint64_t    events_before = t.stat(TMB_STAT_RX_SEGMENTS);
  size_t      received_before = t.received.size();

  for (int round = 0; round < rounds; round++) {
    // Roles and stored counts
    std::vector<SessionRound> plan(sessions.size());
    std::vector<size_t>       order(sessions.size());
    for (size_t i = 0; i < sessions.size(); i++) order[i] = i;
    std::shuffle(order.begin(), order.end(), env.rng());
    size_t with_holes = size_t(env.random(3, 4));
    size_t stored     = size_t(env.random(with_holes, REORDER_SLOTS));
    std::vector<int> counts(with_holes, 1);
    for (size_t extra = with_holes; extra < stored; extra++) counts[size_t(env.random(0, with_holes - 1))]++;
    for (size_t i = 0; i < sessions.size(); i++) {
      SessionRound& r = plan[order[i]];
      r.s             = sessions[order[i]];
      r.holes         = i < with_holes;
      r.pure_acks     = int(env.random(0, 2));
      if (r.holes) {
        r.layout = store_pieces(t, r.s, size_t(env.random(2, 300)), counts[i], 1, 300);
        // The hole in one to three pieces
        size_t parts = std::min<size_t>(r.layout.hole.size(), size_t(env.random(1, 3)));
        size_t from  = 0;
        for (size_t p = 0; p < parts; p++) {
          size_t left = r.layout.hole.size() - from;
          size_t take = p + 1 == parts ? left : size_t(env.random(1, left - (parts - p - 1)));
          r.fill.push_back(Bytes(r.layout.hole.begin() + long(from), r.layout.hole.begin() + long(from + take)));
          from += take;
        }
        int later = int(env.random(0, 2));
        for (int k = 0; k < later; k++) r.after.push_back(random_bytes(env, size_t(env.random(1, 300))));
        stored_sent += unsigned(counts[i]);
        holes_sent++;
      } else {
        r.layout.base = t.peer.session(r.s).snd_nxt;
        int pieces    = int(env.random(2, 5));
        for (int p = 0; p < pieces; p++) r.after.push_back(random_bytes(env, size_t(env.random(1, 600))));
      }
    }
    env.step(1500);
    for (const SessionRound& r : plan)
      if (r.holes)
        env.check(t.model.session(r.s).held.size() == r.layout.pieces.size(),
                  text("round %d: session %d holds %zu stored segments in the model, %zu sent", round, r.s,
                       t.model.session(r.s).held.size(), r.layout.pieces.size()));

    // Frames of each session in sequence order, booked with the peer
    std::vector<std::vector<Bytes>> lists(plan.size());
    for (size_t i = 0; i < plan.size(); i++) {
      SessionRound& r   = plan[i];
      Bytes         all = r.layout.stream();
      uint32_t      at  = r.layout.base;
      for (const Bytes& piece : r.fill) {
        lists[i].push_back(t.peer.frame(r.s, at, FLAG_ACK | FLAG_PSH, piece));
        at += uint32_t(piece.size());
        fills_sent++;
      }
      for (const Bytes& piece : r.layout.pieces) at += uint32_t(piece.size());
      for (const Bytes& piece : r.after) {
        lists[i].push_back(t.peer.frame(r.s, at, FLAG_ACK | FLAG_PSH, piece));
        at += uint32_t(piece.size());
        all.insert(all.end(), piece.begin(), piece.end());
      }
      t.peer.record_sent(r.s, all, env.cycle());
      for (int k = 0; k < r.pure_acks; k++) {
        size_t where = size_t(env.random(0, lists[i].size()));
        lists[i].insert(lists[i].begin() + long(where), t.peer.frame(r.s, at, FLAG_ACK, {}));
      }
    }
    std::vector<Bytes> burst = merge(env, lists);

    // The burst with rxp stalled outright, then at random
    uint64_t stall      = env.random(0, 400);
    double   chances[]  = {0.0, 0.25, 0.5, 0.75, 0.9};
    double   later      = chances[env.random(0, 4)];
    longest_stall       = std::max(longest_stall, stall);
    poll.start();
    t.rxp.set_stall_chance(1.0);
    for (const Bytes& frame : burst) t.inject(frame, packed());
    frames_sent += unsigned(burst.size());
    env.step(stall);
    t.rxp.set_stall_chance(later);
    env.wait_until([&] { return t.rx.idle(); }, 20000, "burst on XGMII RX");
    env.step(600);
    t.rxp.set_stall_chance(0.0);
    wait_delivered(t, sessions, "round delivered on rxp");
    poll.stop();
    t.run_until_quiet(100000, "round acknowledged");
    for (int s : sessions) {
      uint32_t r = t.session_register(s, TMB_SREG_RCV_NXT);
      env.check(r == t.model.session(s).rcv_nxt,
                text("round %d: session %d RCV_NXT 0x%08x after the round, the model's 0x%08x", round, s, r,
                     t.model.session(s).rcv_nxt));
    }
    if (round == 0)
      env.note("round 0: %zu frames, %zu stored segments in %zu sessions, rxp stalled %llu cycles then %.2f",
               burst.size(), stored, with_holes, (unsigned long long)stall, later);
  }

  // Counts
  env.check(!t.receive_drops(), "receive drops counted; the stimulus must stay inside the limits of section 12.3.3");
  uint64_t events = t.received.size() - received_before;
  env.check(t.stat(TMB_STAT_RX_SEGMENTS) - events_before == events,
            text("RX_SEGMENTS counted %llu, %llu session segments reached the engine",
                 (unsigned long long)(t.stat(TMB_STAT_RX_SEGMENTS) - events_before), (unsigned long long)events));
  env.check(t.stat(TMB_STAT_RX_OUT_OF_ORDER) - out_of_order == stored_sent,
            text("RX_OUT_OF_ORDER counted %llu, %u segments stored",
                 (unsigned long long)(t.stat(TMB_STAT_RX_OUT_OF_ORDER) - out_of_order), stored_sent));

  // Runs, ACKs and RCV_NXT
  unsigned reads = 0;
  size_t   run_count = 0;
  for (int s : sessions) {
    runs.check(s);
    run_count += t.model.session(s).run_ends.size();
    judge_acks(t, s);
    reads += judge_reads(t, poll, s);
  }
  runs.check_beats();
  t.check_ack_rules();
  env.note("%d rounds, %u frames in bursts, %u stored segments above %u holes filled by %u pieces, longest full "
           "stall %llu cycles, %zu runs and %u RCV_NXT reads checked",
           rounds, frames_sent, stored_sent, holes_sent, fills_sent, (unsigned long long)longest_stall, run_count,
           reads);
  t.pcap_rx.allow("tcp.analysis.lost_segment", stored_sent + holes_sent);
  t.pcap_rx.allow("tcp.analysis.out_of_order", stored_sent + fills_sent);
  t.final_checks(true);
}

// =============================================================================
// Segment of the draining session during its drain
// =============================================================================

namespace {

enum class DrainProbe { AT_FINAL_R, DUPLICATE, ACROSS_FINAL_R };

const char* probe_name(DrainProbe kind) {
  return kind == DrainProbe::AT_FINAL_R ? "at the final R"
         : kind == DrainProbe::DUPLICATE ? "duplicate of a drained slot"
                                         : "across the final R";
}

}  // namespace

// Session B holds eight stored segments above a hole, so the drain takes the
// whole reorder buffer. The segment that fills the hole is followed, with
// gaps of 5 lanes and none to two in-order segments of session D between
// them, by a probe segment of B: new bytes at the final R, an exact copy of
// one drained slot, or the last bytes of the last slot and new bytes after
// them. rxp is stalled while it arrives. By interface section 12.5.2 the
// first and third are delivered (DELAYED ACK) as one run after the drained
// slots, and the copy is not acceptable: it delivers nothing, counts
// RX_UNACCEPTABLE and asks for a duplicate ACK of the final R.
TB_TEST(rx_drain_same_session) {
  TcpEnv t(env);
  t.start();
  RunEnds  runs(t);
  const int b = 33, d = 34;
  t.open(b, drain_setup(env, b));
  t.open(d, drain_setup(env, d));
  t.run_until_quiet(20000, "opens settled");
  uint64_t unacceptable = t.stat(TMB_STAT_RX_UNACCEPTABLE);
  uint64_t out_of_order = t.stat(TMB_STAT_RX_OUT_OF_ORDER);
  uint64_t events_before = t.stat(TMB_STAT_RX_SEGMENTS);
  size_t   received_before = t.received.size();
  unsigned duplicates    = 0;
  unsigned cases         = 0;
  unsigned stored_sent   = 0;
  unsigned out_of_range  = 0;
  std::vector<std::string> timing;

  for (DrainProbe kind : {DrainProbe::AT_FINAL_R, DrainProbe::DUPLICATE, DrainProbe::ACROSS_FINAL_R}) {
    for (int between = 0; between <= 2; between++) {
      t.run_until_quiet(100000, "quiet before the case");
      env.step(uint64_t(t.delack_ticks) * t.tick_cycles + 500);
      HoleLayout layout = store_pieces(t, b, size_t(env.random(1, 100)), int(REORDER_SLOTS), 16, 200);
      stored_sent += unsigned(REORDER_SLOTS);
      env.step(1500);
      env.check(t.model.session(b).held.size() == REORDER_SLOTS, "session B: eight stored segments not held");

      uint32_t final_r = layout.end();
      Bytes    fresh   = random_bytes(env, size_t(env.random(1, 200)));
      Bytes    probe;
      uint32_t probe_seq = final_r;
      if (kind == DrainProbe::AT_FINAL_R) {
        probe = fresh;
      } else if (kind == DrainProbe::DUPLICATE) {
        size_t slot = size_t(env.random(0, REORDER_SLOTS - 1));
        probe       = layout.pieces[slot];
        probe_seq   = layout.at(slot);
      } else {
        const Bytes& last = layout.pieces.back();
        size_t       keep = size_t(env.random(1, last.size()));
        probe.assign(last.end() - long(keep), last.end());
        probe.insert(probe.end(), fresh.begin(), fresh.end());
        probe_seq = final_r - uint32_t(keep);
      }

      Bytes booked = layout.stream();
      if (kind != DrainProbe::DUPLICATE) booked.insert(booked.end(), fresh.begin(), fresh.end());
      t.peer.record_sent(b, booked, env.cycle());
      t.rxp.set_stall_chance(1.0);
      t.inject(t.peer.frame(b, layout.base, FLAG_ACK | FLAG_PSH, layout.hole), packed());
      for (int k = 0; k < between; k++) {
        Bytes data = random_bytes(env, size_t(env.random(1, 40)));
        t.peer.record_sent(d, data, env.cycle());
        PeerSession& pd = t.peer.session(d);
        t.inject(t.peer.frame(d, pd.snd_nxt - uint32_t(data.size()), FLAG_ACK | FLAG_PSH, data), packed());
      }
      t.inject(t.peer.frame(b, probe_seq, FLAG_ACK | FLAG_PSH, probe), packed());
      env.wait_until([&] { return t.rx.idle(); }, 4000, "case on XGMII RX");
      env.step(300);
      t.rxp.set_stall_chance(0.0);

      // The probe must end while the drain may still run: before the
      // latest final R write of the fill, E + 5 c of interface section 12.6
      const RxEvent* fill = nullptr;
      const RxEvent* seen = nullptr;
      for (size_t i = received_before; i < t.received.size(); i++) {
        const RxEvent& event = t.received[i];
        if (event.session == b && event.seq == layout.base && event.length == layout.hole.size()) fill = &event;
        if (event.session == b && event.seq == probe_seq && event.length == probe.size()) seen = &event;
      }
      if (!fill || !seen) env.fail("fill or probe segment not seen on XGMII RX");
      uint64_t after = seen->cycle - fill->cycle;
      if (after > 15 + 5 * REORDER_SLOTS) out_of_range++;
      timing.push_back(text("%s/%d: F + %llu", kind == DrainProbe::AT_FINAL_R ? "at" :
                            kind == DrainProbe::DUPLICATE ? "dup" : "across", between, (unsigned long long)after));
      if (kind == DrainProbe::DUPLICATE) {
        duplicates++;
        env.check(seen->rule == AckRule::DUPLICATE && seen->rcv_nxt == final_r,
                  "the model did not take the copy as a duplicate at the final R");
      }

      // The fill asks for an ACK at once, and a copy for a duplicate ACK of
      // the final R, which the fill's may be merged into (interface section
      // 10.3.2)
      wait_delivered(t, {b, d}, "case delivered on rxp");
      t.run_until_quiet(100000, "case acknowledged");
      bool acked = false;
      for (const EngineSegment& frame : t.segments)
        if (frame.session == b && frame.cycle > fill->cycle && frame.cycle <= fill->cycle + 400 &&
            frame.segment.payload.empty() &&
            (kind == DrainProbe::DUPLICATE ? frame.segment.ack == final_r : seq_ge(frame.segment.ack, final_r)))
          acked = true;
      if (!acked)
        env.error(text("%s, %d segments between: no ACK of the final R within 400 cycles of the fill",
                       probe_name(kind), between));
      uint32_t r = t.session_register(b, TMB_SREG_RCV_NXT);
      env.check(r == t.model.session(b).rcv_nxt,
                text("%s, %d segments between: RCV_NXT 0x%08x, the model's 0x%08x", probe_name(kind), between, r,
                     t.model.session(b).rcv_nxt));
      cases++;
    }
  }

  env.check(out_of_range == 0, text("%u probes ended after E + 5 c of their fill", out_of_range));
  env.check(!t.receive_drops(), "receive drops counted");
  env.check(t.stat(TMB_STAT_RX_UNACCEPTABLE) - unacceptable == duplicates,
            text("RX_UNACCEPTABLE counted %llu for %u copies of drained slots",
                 (unsigned long long)(t.stat(TMB_STAT_RX_UNACCEPTABLE) - unacceptable), duplicates));
  env.check(t.stat(TMB_STAT_RX_OUT_OF_ORDER) - out_of_order == stored_sent,
            text("RX_OUT_OF_ORDER counted %llu, %u segments stored",
                 (unsigned long long)(t.stat(TMB_STAT_RX_OUT_OF_ORDER) - out_of_order), stored_sent));
  uint64_t events = t.received.size() - received_before;
  env.check(t.stat(TMB_STAT_RX_SEGMENTS) - events_before == events,
            text("RX_SEGMENTS counted %llu, %llu session segments reached the engine",
                 (unsigned long long)(t.stat(TMB_STAT_RX_SEGMENTS) - events_before), (unsigned long long)events));
  runs.check(b);
  runs.check(d);
  runs.check_beats();
  judge_acks(t, b);
  judge_acks(t, d);
  t.check_ack_rules();
  std::string all;
  for (const std::string& item : timing) all += (all.empty() ? "" : ", ") + item;
  env.note("%u cases, %zu runs of B checked, probe end after the fill's end: %s", cases,
           t.model.session(b).run_ends.size(), all.c_str());
  t.pcap_rx.allow("tcp.analysis.lost_segment", stored_sent + cases);
  t.pcap_rx.allow("tcp.analysis.out_of_order", stored_sent + 2 * cases);
  t.final_checks(true);
}

// =============================================================================
// CLOSE and RESET during a drain
// =============================================================================

namespace {

constexpr int RESET_FIRST    = 40;
constexpr int RESET_STORED   = 6;
constexpr int OTHER_STORED   = 2;

}  // namespace

// Session B holds six stored segments above a hole and session C two. The
// fill of B, the fill of C and an in-order segment of session D follow each
// other with gaps of 5 lanes, rxp stalled. A RESET of B is written at
// offsets of 0 to 64 cycles after the last FCS byte of B's fill, a fresh B
// each time, in steps of 4, below the 5 cycles a drain takes for each slot
// (section 12.5.4). A RESET closes the session, so rx_ctl CLOSE
// reaches the receive path (interface section 10.4.6) and a drain still
// running stops after the slot in progress (section 12.5.5). rxp must then
// carry for B a prefix of its stream that ends at a run end, with tlast at
// each run end; no frame of B but the RST may follow; and C and D must be
// delivered in full with their ACKs. The offsets must put at least one stop
// inside the drain, and a later RESET never drains fewer slots. A CLOSE
// command moves B to FIN_WAIT_1 without rx_ctl, so at three offsets the drain
// must complete and every byte of B arrive.
TB_TEST(rx_drain_reset) {
  TcpEnv t(env);
  t.start();
  RunEnds  runs(t);
  const int c = 20, d = 21;
  t.open(c, drain_setup(env, c));
  t.open(d, drain_setup(env, d));
  std::vector<int>  offsets;
  for (int offset = 0; offset <= 64; offset += 4) offsets.push_back(offset);
  std::vector<int>  closes = {0, 16, 32};
  std::vector<std::string> figures;
  int      inside      = 0;
  int      last_slots  = -1;  // most slots drained so far, -1 for nothing of the fill
  int      last_offset = 0;
  unsigned holes_sent  = 0;
  unsigned stored_sent = 0;

  for (size_t n = 0; n < offsets.size() + closes.size(); n++) {
    bool     reset  = n < offsets.size();
    int      offset = reset ? offsets[n] : closes[n - offsets.size()];
    int      b      = RESET_FIRST + int(n);
    t.open(b, drain_setup(env, b));
    t.run_until_quiet(100000, "quiet before the case");
    env.step(uint64_t(t.delack_ticks) * t.tick_cycles + 500);

    HoleLayout lb = store_pieces(t, b, size_t(env.random(1, 100)), RESET_STORED, 16, 200);
    HoleLayout lc = store_pieces(t, c, size_t(env.random(1, 100)), OTHER_STORED, 16, 200);
    holes_sent += 2;
    stored_sent += RESET_STORED + OTHER_STORED;
    env.step(1500);
    env.check(t.model.session(b).held.size() == size_t(RESET_STORED) &&
                  t.model.session(c).held.size() == size_t(OTHER_STORED),
              "stored segments of B and C not held by the model");

    // Run ends of B's stream: its fill, then each slot
    std::vector<size_t> ends{lb.hole.size()};
    for (const Bytes& piece : lb.pieces) ends.push_back(ends.back() + piece.size());

    Bytes data = random_bytes(env, size_t(env.random(1, 100)));
    t.peer.record_sent(b, lb.stream(), env.cycle());
    t.peer.record_sent(c, lc.stream(), env.cycle());
    t.peer.record_sent(d, data, env.cycle());
    PeerSession& pd = t.peer.session(d);
    Bytes    fill     = t.peer.frame(b, lb.base, FLAG_ACK | FLAG_PSH, lb.hole);
    uint64_t fill_end = 0;
    auto     chained  = watch_frame_end(t, fill, fill_end);
    size_t   seen_at  = t.received.size();
    t.rxp.set_stall_chance(1.0);
    t.inject(fill, packed());
    t.inject(t.peer.frame(c, lc.base, FLAG_ACK | FLAG_PSH, lc.hole), packed());
    t.inject(t.peer.frame(d, pd.snd_nxt - uint32_t(data.size()), FLAG_ACK | FLAG_PSH, data), packed());

    // The command's setup cycle at the fill's last FCS byte plus the offset
    env.wait_until([&] { return fill_end != 0; }, 400, "fill on XGMII RX");
    while (env.cycle() < fill_end + uint64_t(offset)) env.step();
    uint64_t rst_mark = env.cycle();
    t.command(b, reset ? TMB_CMD_RESET : TMB_CMD_CLOSE);
    t.on_rx_frame = chained;
    env.step(600);
    t.rxp.set_stall_chance(0.0);
    wait_delivered(t, {c, d}, "C and D delivered on rxp");
    env.step(2000);

    std::string where = text("%s %+d cycles from the fill's last FCS byte (B = %d)", reset ? "RESET" : "CLOSE",
                             offset, b);
    int slots = runs.check_prefix(b, lb.stream(), ends, where, "B");  // -1: nothing of the fill

    if (reset) {
      check_rst_last(t, b, rst_mark, where);
      env.check(t.state(b) == TMB_TCP_CLOSED, where + ": B not CLOSED");
      if (slots > 0 && slots < RESET_STORED) inside++;
      if (slots >= -1 && slots < last_slots)
        env.error(where + text(": %d slots drained, %d with the RESET at %+d", slots, last_slots, last_offset));
      if (slots >= -1) {
        last_slots  = slots;
        last_offset = offset;
      }
      figures.push_back(text("%+d: %d", offset, slots));
      // B's events from the fill on are no longer the model's
      for (size_t i = seen_at; i < t.received.size();) {
        if (t.received[i].session == b) t.received.erase(t.received.begin() + long(i));
        else i++;
      }
      t.model.close(b);
    } else {
      env.check(slots == RESET_STORED, where + text(": the drain stopped after %d of %d slots", slots, RESET_STORED));
      figures.push_back(text("CLOSE %+d: %d", offset, slots));
    }
    t.run_until_quiet(100000, "case settled");
    env.check(t.delivered(c) == t.model.session(c).delivered && t.delivered(d) == t.model.session(d).delivered,
              where + ": C or D not delivered in full");
  }

  env.check(inside > 0, "no RESET stopped a drain between its first and last slot");
  env.check(!t.receive_drops(), "receive drops counted");
  runs.check(c);
  runs.check(d);
  runs.check_beats();
  judge_acks(t, c);
  judge_acks(t, d);
  t.check_ack_rules();
  std::string all;
  for (const std::string& item : figures) all += (all.empty() ? "" : ", ") + item;
  env.note("slots of B drained by command offset (-1: nothing of the fill): %s", all.c_str());
  t.pcap_rx.allow("tcp.analysis.lost_segment", stored_sent + holes_sent);
  t.pcap_rx.allow("tcp.analysis.out_of_order", stored_sent + holes_sent);
  t.final_checks(false);
}

}  // namespace tmb_tcp_tb
