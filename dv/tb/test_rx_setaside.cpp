// =============================================================================
// test_rx_setaside.cpp : descriptors that meet removals of stored segments
// =============================================================================

#include <algorithm>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "rx_runs.h"
#include "tcp_env.h"

using tmb_tb::TbEnv;
using tmb_tb::text;

namespace tmb_tcp_tb {

namespace {

constexpr int      LINE_GAP      = 12;  // lanes from /T/ to /S/
constexpr int      REORDER_SLOTS = 8;
constexpr uint64_t PEER_RESEND   = 4000000;

tmb_tb::RxOptions packed() {
  tmb_tb::RxOptions options;
  options.min_gap = LINE_GAP;
  options.deficit = false;
  return options;
}

SessionSetup quiet_setup(TbEnv& env, int s) {
  SessionSetup setup = order_setup(env, s);
  setup.peer.rto     = PEER_RESEND;
  return setup;
}

// Largest payload that still fits the burst's ingress room, 0 for none
size_t fit_length(const IngressRoom& budget, size_t wanted) {
  while (wanted > 0 && !budget.fits(wanted)) wanted = wanted > 32 ? wanted - 32 : wanted - 1;
  return wanted;
}

// =============================================================================
// Segments, stores and acceptability seen on XGMII RX
// =============================================================================

// Every session segment that ends on XGMII RX, with the model's verdict on
// acceptability (interface section 12.5.1) and whether the model stored it,
// and the capture flags that its order can raise
class RxTally {
 public:
  explicit RxTally(TcpEnv& t) : t_(t) {
    auto chained  = t.on_rx_frame;
    t.on_rx_frame = [this, chained](const tmb_tb::RxSent& sent) {
      if (chained) chained(sent);
      seen(sent);
    };
  }

  uint64_t segments     = 0;
  uint64_t stores       = 0;
  uint64_t unacceptable = 0;
  uint64_t payloads     = 0;
  unsigned gaps         = 0;  // data above the highest byte sent so far
  unsigned lower        = 0;  // data below it
  std::map<int, uint64_t> by_session;

  void settle() { finish(); }

  void allow_captures() {
    finish();
    t_.pcap_rx.allow("tcp.analysis.lost_segment", 2 * gaps + 8);
    t_.pcap_rx.allow("tcp.analysis.out_of_order", 2 * (gaps + lower) + 8);
  }

 private:
  void seen(const tmb_tb::RxSent& sent) {
    finish();
    tmb_tb::ParsedSegment parsed;
    int                   s = t_.rx_session(sent, parsed);
    if (s < 0) return;
    const Segment& f = parsed.segment;
    segments++;
    by_session[s]++;
    uint32_t length = uint32_t(f.payload.size());
    if (length) payloads++;

    // Capture order
    if (length) {
      auto     found = high_.find(s);
      uint32_t end   = f.seq + length;
      if (found == high_.end()) {
        high_[s] = end;
      } else {
        if (seq_gt(f.seq, found->second)) gaps++;
        if (seq_lt(f.seq, found->second)) lower++;
        if (seq_gt(end, found->second)) found->second = end;
      }
    }

    if (!t_.model.is_open(s)) return;
    const ModelSession& m      = t_.model.session(s);
    uint32_t            window = uint32_t(t_.window_field) << std::min<uint8_t>(t_.wscale, 14);
    uint32_t            sl     = length + ((f.flags & FLAG_FIN) ? 1 : 0);
    auto                inside = [&](uint32_t seq) { return seq - m.rcv_nxt < window; };
    bool acceptable = sl == 0 ? inside(f.seq) : inside(f.seq) || inside(f.seq + sl - 1);
    if (!acceptable && !(f.flags & FLAG_RST)) unacceptable++;
    pending_  = s;
    snapshot_ = m.held;
  }

  // The model has applied the segment by the next frame or the next call
  void finish() {
    if (pending_ < 0) return;
    if (t_.model.is_open(pending_))
      for (const auto& slot : t_.model.session(pending_).held) {
        auto before = snapshot_.find(slot.first);
        if (before == snapshot_.end() || before->second != slot.second) {
          stores++;
          break;
        }
      }
    pending_ = -1;
  }

  TcpEnv&                   t_;
  int                       pending_ = -1;
  std::map<uint32_t, Bytes> snapshot_;
  std::map<int, uint32_t>   high_;
};

// =============================================================================
// Checks against the model
// =============================================================================

// rxp carries exactly the model's in-order bytes and RCV_NXT is the model's R
void check_receive(TcpEnv& t, const std::vector<int>& sessions, const std::string& where) {
  for (int s : sessions) {
    if (!t.model.is_open(s)) continue;
    const ModelSession& m = t.model.session(s);
    const Bytes&        got = t.delivered(s);
    if (got != m.delivered) {
      size_t i = 0;
      while (i < got.size() && i < m.delivered.size() && got[i] == m.delivered[i]) i++;
      t.env.error(text("%s: session %d: rxp carried %zu bytes, the model %zu, first difference at byte %zu",
                       where.c_str(), s, got.size(), m.delivered.size(), i));
    }
    uint32_t r = t.session_register(s, TMB_SREG_RCV_NXT);
    t.env.check(r == m.rcv_nxt, text("%s: session %d: RCV_NXT 0x%08x, the model's 0x%08x", where.c_str(), s, r,
                                     m.rcv_nxt));
  }
}

// Waits until the burst has left XGMII RX and rxp has carried every byte
// the model expects, then until every stored slot is delivered
void wait_delivered(TcpEnv& t, const std::string& what) {
  TbEnv& env = t.env;
  env.wait_until([&] { return t.rx.idle(); }, 200000, what + " on XGMII RX");
  env.wait_until(
      [&] {
        for (int s = 0; s < 64; s++)
          if (t.model.is_open(s) && t.delivered(s).size() < t.model.session(s).delivered.size()) return false;
        return t.model.slots_in_use() == 0;
      },
      200000, what + " delivered on rxp");
}

// Waits until the peer has every booked byte of the sessions acknowledged,
// then drops the peer's own frames that the link held meanwhile
void wait_acknowledged(TcpEnv& t, const std::vector<int>& sessions, const std::string& what) {
  uint64_t limit = uint64_t(t.delack_ticks) * t.tick_cycles + 4000;
  auto     done  = [&](int s) { return !t.model.is_open(s) || t.peer.session(s).snd_una == t.peer.session(s).snd_max; };
  uint64_t deadline = t.env.cycle() + limit;
  while (!std::all_of(sessions.begin(), sessions.end(), done)) {
    if (t.env.cycle() >= deadline) {
      for (int s : sessions)
        if (!done(s))
          t.env.note("session %d: peer snd_una 0x%08x snd_max 0x%08x, model R 0x%08x, RCV_NXT 0x%08x", s,
                     t.peer.session(s).snd_una, t.peer.session(s).snd_max, t.model.session(s).rcv_nxt,
                     t.session_register(s, TMB_SREG_RCV_NXT));
      t.env.fail(what + ": booked bytes not acknowledged within " + std::to_string(limit) + " cycles");
    }
    t.env.step();
  }
  t.to_engine.clear();
}

// Statistics of interface sections 12.3.3 and 12.5.2 over the test
void check_statistics(TcpEnv& t, const std::vector<uint64_t>& before, RxTally& tally, bool cam_misses) {
  tally.settle();
  std::vector<uint64_t> now   = t.stats();
  auto                  delta = [&](unsigned index) { return now[index] - before[index]; };
  uint64_t events = delta(TMB_STAT_RX_SEGMENTS) + (cam_misses ? delta(TMB_STAT_RX_CAM_MISS) : 0);
  t.env.check(events == tally.segments,
              text("RX_SEGMENTS%s counted %llu, %llu session segments ended on XGMII RX",
                   cam_misses ? " and RX_CAM_MISS" : "", (unsigned long long)events,
                   (unsigned long long)tally.segments));
  t.env.check(delta(TMB_STAT_RX_OUT_OF_ORDER) == tally.stores,
              text("RX_OUT_OF_ORDER counted %llu, the model stored %llu segments",
                   (unsigned long long)delta(TMB_STAT_RX_OUT_OF_ORDER), (unsigned long long)tally.stores));
  t.env.check(delta(TMB_STAT_RX_UNACCEPTABLE) == tally.unacceptable,
              text("RX_UNACCEPTABLE counted %llu, %llu segments not acceptable",
                   (unsigned long long)delta(TMB_STAT_RX_UNACCEPTABLE), (unsigned long long)tally.unacceptable));
  for (unsigned index : {TMB_STAT_RX_PAYLOAD_DROP, TMB_STAT_RX_REORDER_DROP, TMB_STAT_RX_INGRESS_DROP})
    t.env.check(delta(index) == 0, text("statistic %u counted %llu, none expected", index,
                                        (unsigned long long)delta(index)));
  if (!cam_misses)
    t.env.check(delta(TMB_STAT_RX_CAM_MISS) == 0,
                text("RX_CAM_MISS counted %llu", (unsigned long long)delta(TMB_STAT_RX_CAM_MISS)));
}

// =============================================================================
// Stored segments and their fills
// =============================================================================

// Books bytes with the peer at its snd_max and returns their first sequence
// number
uint32_t book(TcpEnv& t, int s, const Bytes& data) {
  PeerSession& p = t.peer.session(s);
  if (p.snd_nxt != p.snd_max) t.env.fail(text("session %d: peer resend in progress while booking", s));
  uint32_t seq = p.snd_max;
  t.peer.record_sent(s, data, t.env.cycle());
  return seq;
}

// rxp stalled outright from the start of a burst, then at random
struct StallPlan {
  uint64_t outright = 0;
  double   later    = 0.0;
};

StallPlan random_stall(TbEnv& env, uint64_t longest) {
  static const double chances[] = {0.0, 0.3, 0.6, 0.9};
  StallPlan           plan;
  plan.outright = env.random(0, longest);
  plan.later    = chances[env.random(0, 3)];
  return plan;
}

void send_burst(TcpEnv& t, const std::vector<Bytes>& burst, const StallPlan& stall) {
  t.rxp.set_stall_chance(1.0);
  for (const Bytes& frame : burst) t.inject(frame, packed());
  t.env.step(stall.outright);
  t.rxp.set_stall_chance(stall.later);
  t.env.wait_until([&] { return t.rx.idle(); }, 200000, "burst on XGMII RX");
  t.env.step(300);
  t.rxp.set_stall_chance(0.0);
}

// Stored counts of at least `least` per session, `total` in all
std::vector<int> spread(TbEnv& env, std::vector<int> counts, int total) {
  int used = 0;
  for (int count : counts) used += count;
  for (; used < total; used++) counts[size_t(env.random(0, counts.size() - 1))]++;
  return counts;
}

// =============================================================================
// Bench
// =============================================================================

// Sessions 0 to count - 1, fewer on a build with fewer sessions
std::vector<int> first_sessions(int count) {
  std::vector<int> list;
  for (int s = 0; s < std::min(tmb_tb::kSessions, count); s++) list.push_back(s);
  return list;
}

// Engine with the sessions of a test open and the link held, with the rxp
// runs, the segments on XGMII RX and the statistics at the start
struct Bench {
  Bench(TbEnv& env, const std::vector<int>& list)
      : t(env), runs(started(t)), sessions(open_held(t, list)), tally(t), before(t.stats()) {}

  TcpEnv                t;
  RunEnds               runs;
  std::vector<int>      sessions;
  RxTally               tally;
  std::vector<uint64_t> before;

  // Runs, ACK numbers and ACK rules of the sessions
  void check_sessions() {
    for (int s : sessions) {
      runs.check(s);
      judge_acks(t, s);
    }
    runs.check_beats();
    t.check_ack_rules();
  }

  void finish(bool drained) {
    tally.allow_captures();
    t.to_engine.clear();
    t.hold_link = false;
    t.final_checks(drained);
  }

 private:
  static TcpEnv& started(TcpEnv& t) {
    t.model.free_on_delivery = true;
    t.start();
    return t;
  }

  static std::vector<int> open_held(TcpEnv& t, const std::vector<int>& list) {
    for (int s : list) t.open(s, quiet_setup(t.env, s));
    t.run_until_quiet(40000, "opens settled");
    t.hold_link = true;
    return list;
  }
};

}  // namespace

// =============================================================================
// Hole fill followed by data of its own and other sessions
// =============================================================================

// Session B holds two to six stored segments above a hole. Its fill is
// followed, with gaps of 12 lanes, by B's own data at the final R (the first
// piece may repeat the end of the last stored segment), sometimes by an
// exact copy of a stored segment, and in a random interleaving by data of
// sessions C and D and runs of identical pure ACKs of E. rxp is stalled
// outright from the start of the burst and at random later, so the
// ingress buffer holds many payload descriptors while B's segments wait.
// By interface section 12.5.2 the copy is judged against the final R, so it
// is not acceptable, and B's data is delivered after its drained slots.
TB_TEST(rx_setaside_payload) {
  const int              b    = 10;
  const std::vector<int> data = {11, 12};
  const int              acks = 13;
  Bench                  bench(env, {b, 11, 12, 13});
  TcpEnv&                t      = bench.t;
  int                    rounds = int(env.plusarg_int("rounds", 8));
  unsigned              copies = 0;
  unsigned              stored = 0;
  unsigned              frames = 0;
  int                   most_payloads = 0;
  unsigned              most_words    = 0;

  for (int round = 0; round < rounds; round++) {
    std::string where = text("round %d", round);
    int         count = int(env.random(2, 6));
    HoleLayout  layout = store_pieces(t, b, size_t(env.random(1, 200)), count, 16, 400);
    stored += unsigned(count);
    env.wait_until([&] { return t.rx.idle(); }, 20000, "stored segments on XGMII RX");
    env.step(300);
    env.check(t.model.session(b).held.size() == size_t(count),
              text("%s: the model holds %zu stored segments of B, %d sent", where.c_str(),
                   t.model.session(b).held.size(), count));

    // B's fill and its own data after the final R
    IngressRoom budget;
    budget.take(layout.hole.size());
    uint32_t           base = book(t, b, layout.stream());
    std::vector<Bytes> own;
    int                after = int(env.random(1, 4));
    Bytes              fresh;
    for (int k = 0; k < after; k++) {
      size_t length = fit_length(budget, size_t(env.random(1, 600)));
      if (!length) break;
      Bytes piece = random_bytes(env, length);
      uint32_t seq = base + uint32_t(layout.stream().size() + fresh.size());
      Bytes    sent = piece;
      if (k == 0 && env.chance(0.5)) {
        const Bytes& last = layout.pieces.back();
        size_t       keep = size_t(env.random(1, last.size()));
        if (budget.fits(keep + piece.size())) {
          sent.assign(last.end() - long(keep), last.end());
          sent.insert(sent.end(), piece.begin(), piece.end());
          seq -= uint32_t(keep);
        }
      }
      budget.take(sent.size());
      own.push_back(t.peer.frame(b, seq, FLAG_ACK | FLAG_PSH, sent));
      fresh.insert(fresh.end(), piece.begin(), piece.end());
    }
    if (!fresh.empty()) book(t, b, fresh);
    if (env.chance(0.6)) {
      size_t slot = size_t(env.random(0, layout.pieces.size() - 1));
      if (budget.fits(layout.pieces[slot].size())) {
        budget.take(layout.pieces[slot].size());
        own.insert(own.begin() + long(env.random(0, own.size())),
                   t.peer.frame(b, layout.at(slot), FLAG_ACK | FLAG_PSH, layout.pieces[slot]));
        copies++;
      }
    }

    // Data of C and D, pure ACKs of E
    std::vector<std::vector<Bytes>> lists{own};
    for (int s : data) {
      std::vector<Bytes> list;
      int                pieces = int(env.random(2, 12));
      for (int k = 0; k < pieces; k++) {
        size_t length = fit_length(budget, size_t(env.random(1, 600)));
        if (!length) break;
        Bytes    piece = random_bytes(env, length);
        uint32_t seq   = book(t, s, piece);
        budget.take(length);
        list.push_back(t.peer.frame(s, seq, FLAG_ACK | FLAG_PSH, piece));
      }
      lists.push_back(list);
    }
    std::vector<Bytes> pure;
    int                runs_of_acks = int(env.random(1, 3));
    for (int k = 0; k < runs_of_acks; k++) {
      Bytes ack = t.peer.frame(acks, t.peer.session(acks).snd_max, FLAG_ACK, {});
      for (int n = int(env.random(1, 3)); n > 0; n--) pure.push_back(ack);
    }
    lists.push_back(pure);
    std::vector<Bytes> burst{t.peer.frame(b, base, FLAG_ACK | FLAG_PSH, layout.hole)};
    for (const Bytes& frame : merge(env, lists)) burst.push_back(frame);
    frames += unsigned(burst.size());
    most_payloads = std::max(most_payloads, budget.payloads);
    most_words    = std::max(most_words, budget.words);

    send_burst(t, burst, random_stall(env, 1500));
    wait_delivered(t, where);
    wait_acknowledged(t, bench.sessions, where);
    check_receive(t, bench.sessions, where);
  }

  check_statistics(t, bench.before, bench.tally, false);
  env.check(bench.tally.unacceptable >= copies,
            text("%llu segments not acceptable for %u copies of stored segments",
                 (unsigned long long)bench.tally.unacceptable, copies));
  bench.check_sessions();
  env.note("%d rounds, %u frames in bursts, %u stored segments of B, %u copies; up to %d payload descriptors and "
           "%u ingress words in one burst",
           rounds, frames, stored, copies, most_payloads, most_words);
  bench.finish(true);
}

// =============================================================================
// Many hole fills back to back
// =============================================================================

namespace {

struct FillRound {
  std::vector<int>      fillers;   // in the order of their fills
  std::map<int, HoleLayout> layouts;
  std::map<int, Bytes>  further;   // data after the final R
  std::map<int, uint32_t> further_seq;
  std::vector<Bytes>    burst;
  std::map<int, size_t> fill_at;   // burst index of each fill
  std::map<int, size_t> further_at;
  int                   stored  = 0;
  bool                  packed_fills = false;
};

// Stores pieces above a hole for each filler, `total` in all (at most the
// eight reorder slots), then plans a burst: each fill followed by a further
// segment of its session and by segments of other sessions, or every fill
// back to back and then the rest
FillRound plan_fills(TcpEnv& t, std::vector<int> fillers, const std::vector<int>& plain, int total,
                     const std::map<int, int>& least) {
  TbEnv&    env = t.env;
  FillRound round;
  std::shuffle(fillers.begin(), fillers.end(), env.rng());
  std::vector<int> counts(fillers.size(), 1);
  for (size_t i = 0; i < fillers.size(); i++) {
    auto wanted = least.find(fillers[i]);
    if (wanted != least.end()) counts[i] = wanted->second;
  }
  counts = spread(env, counts, total);
  std::vector<size_t> store_order;
  for (size_t i = 0; i < fillers.size(); i++) store_order.push_back(i);
  std::shuffle(store_order.begin(), store_order.end(), env.rng());
  for (size_t i : store_order) {
    int s             = fillers[i];
    round.layouts[s]  = store_pieces(t, s, size_t(env.random(1, 200)), counts[i], 1, 300);
    round.stored     += counts[i];
  }
  env.wait_until([&] { return t.rx.idle(); }, 20000, "stored segments on XGMII RX");
  env.step(300);
  for (size_t i = 0; i < fillers.size(); i++)
    env.check(t.model.session(fillers[i]).held.size() == size_t(counts[i]),
              text("session %d: the model holds %zu stored segments, %d sent", fillers[i],
                   t.model.session(fillers[i]).held.size(), counts[i]));

  // Fills and further segments, booked with the peer
  std::shuffle(fillers.begin(), fillers.end(), env.rng());
  round.fillers = fillers;
  IngressRoom          budget;
  std::map<int, Bytes> fill_frame, further_frame;
  for (int s : fillers) {
    HoleLayout& layout = round.layouts[s];
    budget.take(layout.hole.size());
    book(t, s, layout.stream());
  }
  for (int s : fillers) {
    size_t length = fit_length(budget, size_t(env.random(1, 400)));
    Bytes    piece = length ? random_bytes(env, length) : Bytes();
    budget.take(length);
    round.further[s]     = piece;
    round.further_seq[s] = round.layouts[s].end();
    fill_frame[s]        = t.peer.frame(s, round.layouts[s].base, FLAG_ACK | FLAG_PSH, round.layouts[s].hole);
    if (length) {
      book(t, s, piece);
      further_frame[s] = t.peer.frame(s, round.layouts[s].end(), FLAG_ACK | FLAG_PSH, piece);
    }
  }

  // Segments of other sessions: data of the plain sessions while the
  // ingress room lasts, else pure ACKs of any session
  std::vector<int> any = fillers;
  any.insert(any.end(), plain.begin(), plain.end());
  auto other = [&]() {
    if (!plain.empty() && env.chance(0.6)) {
      int    s      = plain[size_t(env.random(0, plain.size() - 1))];
      size_t length = fit_length(budget, size_t(env.random(1, 500)));
      if (length) {
        Bytes    piece = random_bytes(env, length);
        uint32_t seq   = book(t, s, piece);
        budget.take(length);
        return t.peer.frame(s, seq, FLAG_ACK | FLAG_PSH, piece);
      }
    }
    int s = any[size_t(env.random(0, any.size() - 1))];
    return t.peer.frame(s, t.peer.session(s).snd_max, FLAG_ACK, {});
  };

  round.packed_fills = env.chance(0.5);
  if (round.packed_fills) {
    // Other segments are built in burst order, so that the data of one
    // session stays in sequence order
    std::vector<std::vector<Bytes>> lists;
    const Bytes                     placeholder;
    for (int s : fillers) {
      round.fill_at[s] = round.burst.size();
      round.burst.push_back(fill_frame[s]);
      std::vector<Bytes> list;
      if (further_frame.count(s)) list.push_back(further_frame[s]);
      for (int n = int(env.random(0, 2)); n > 0; n--) list.push_back(placeholder);
      lists.push_back(list);
    }
    for (const Bytes& frame : merge(env, lists)) round.burst.push_back(frame.empty() ? other() : frame);
  } else {
    for (int s : fillers) {
      round.fill_at[s] = round.burst.size();
      round.burst.push_back(fill_frame[s]);
      int before = int(env.random(0, 2));
      int after  = int(env.random(0, 2));
      for (int n = 0; n < before; n++) round.burst.push_back(other());
      if (further_frame.count(s)) round.burst.push_back(further_frame[s]);
      for (int n = 0; n < after; n++) round.burst.push_back(other());
    }
  }
  for (int s : fillers)
    if (further_frame.count(s))
      for (size_t i = 0; i < round.burst.size(); i++)
        if (round.burst[i] == further_frame[s]) round.further_at[s] = i;
  return round;
}

}  // namespace

// Four to eight sessions each hold one or more stored segments above a
// hole, eight at most in all. Their fills then follow each other, each
// followed by a further segment of its session at the final R and by data
// or pure ACKs of other sessions, or every fill back to back and the rest
// after them. Order, sizes and rxp stalls are random by seed. Every session
// must get its bytes exactly once and in order, with a run end after each
// drained slot, the ACKs of interface section 12.5.2 and the statistics of
// sections 12.3.3 and 12.5.2. The test uses sessions below 10, and below
// the build's count, so it runs on the reduced build too.
TB_TEST(rx_setaside_many_fills) {
  Bench                   bench(env, first_sessions(10));
  TcpEnv&                 t      = bench.t;
  const std::vector<int>& all    = bench.sessions;
  int                     pool   = int(all.size());
  int                     rounds = int(env.plusarg_int("rounds", 8));
  unsigned              fills  = 0;
  unsigned              frames = 0;
  unsigned              packed_rounds = 0;

  for (int round = 0; round < rounds; round++) {
    std::string      where = text("round %d", round);
    std::vector<int> order = all;
    std::shuffle(order.begin(), order.end(), env.rng());
    size_t           count = size_t(env.random(4, std::min(pool, REORDER_SLOTS)));
    std::vector<int> fillers(order.begin(), order.begin() + long(count));
    std::vector<int> plain(order.begin() + long(count), order.end());
    int              total = int(env.random(count, REORDER_SLOTS));
    FillRound        plan  = plan_fills(t, fillers, plain, total, {});
    fills += unsigned(count);
    frames += unsigned(plan.burst.size());
    if (plan.packed_fills) packed_rounds++;

    send_burst(t, plan.burst, random_stall(env, 600));
    wait_delivered(t, where);
    wait_acknowledged(t, all, where);
    check_receive(t, all, where);
  }

  check_statistics(t, bench.before, bench.tally, false);
  bench.check_sessions();
  env.note("%d rounds (%u with the fills back to back), %u fills, %llu stored segments, %u frames in bursts", rounds,
           packed_rounds, fills, (unsigned long long)bench.tally.stores, frames);
  bench.finish(true);
}

// =============================================================================
// Peer RST or RESET of a filling session
// =============================================================================

// As rx_setaside_many_fills, with one filling session V (a fresh session
// each round, holding at least two stored segments) closed while its
// removal waits or runs. In alternate rounds the peer sends an RST of V at
// the end of V's data, placed anywhere in the burst after V's fill, or the
// host writes CMD RESET of V at a random offset of 0 to 4 c + 60 cycles
// after the last FCS byte of V's fill, c being the stored segments of the
// round. The other sessions must be served in full as in
// rx_setaside_many_fills. For V, interface section 12.5.5 and section 10.4.6
// give: rxp carries a prefix of V's stream that ends at a run end, every
// byte of it once; a peer RST is judged after V's fill and drained slots,
// so all of them are delivered, and everything when the RST follows V's
// further segment; V reads CLOSED with RCV_NXT at the end of its delivered
// bytes; RST_RCVD counts each peer RST and RST_SENT each RESET; no frame of
// V follows the engine's RST. A segment of V after its close can meet the
// CAM write, so it counts RX_SEGMENTS or RX_CAM_MISS.
TB_TEST(rx_setaside_close) {
  std::vector<int> all;
  for (int s = 20; s < 28; s++) all.push_back(s);
  Bench                    bench(env, all);
  TcpEnv&                  t      = bench.t;
  int                      rounds = int(env.plusarg_int("rounds", 12));
  int                   peer_rsts = 0, resets = 0;
  std::vector<std::string> figures;

  for (int round = 0; round < rounds; round++) {
    int  v         = 40 + round;
    bool peer_side = (round + int(env.seed())) % 2 == 0;
    std::string where = text("round %d, %s of V = %d", round, peer_side ? "peer RST" : "RESET", v);
    t.hold_link = false;
    t.open(v, quiet_setup(env, v));
    t.run_until_quiet(40000, "open of V settled");
    t.hold_link = true;

    std::vector<int> order = all;
    std::shuffle(order.begin(), order.end(), env.rng());
    size_t           count = size_t(env.random(3, REORDER_SLOTS - 2));
    std::vector<int> fillers(order.begin(), order.begin() + long(count));
    std::vector<int> plain(order.begin() + long(count), order.end());
    fillers.push_back(v);
    int       total = int(env.random(count + 2, REORDER_SLOTS));
    FillRound plan  = plan_fills(t, fillers, plain, total, {{v, 2}});
    const HoleLayout& layout  = plan.layouts[v];
    const Bytes&      further = plan.further[v];
    Bytes             stream  = layout.stream();
    stream.insert(stream.end(), further.begin(), further.end());
    std::vector<size_t> ends{layout.hole.size()};
    for (const Bytes& piece : layout.pieces) ends.push_back(ends.back() + piece.size());
    if (!further.empty()) ends.push_back(ends.back() + further.size());

    // The RST of the peer after V's fill
    bool   rst_after_further = false;
    size_t rst_at            = 0;
    if (peer_side) {
      size_t fill = plan.fill_at[v];
      rst_at      = size_t(env.random(fill + 1, plan.burst.size()));
      rst_after_further = further.empty() || (plan.further_at.count(v) && plan.further_at[v] < rst_at);
      Bytes rst = t.peer.frame(v, t.peer.session(v).snd_max, FLAG_RST | FLAG_ACK, {});
      plan.burst.insert(plan.burst.begin() + long(rst_at), rst);
      t.peer.session(v).state = PeerState::RESET;
    }

    // Last FCS byte of V's fill
    Bytes    fill_frame = plan.burst[plan.fill_at[v]];
    uint64_t fill_end   = 0;
    auto     chained    = watch_frame_end(t, fill_frame, fill_end);
    size_t   seen_at = t.received.size();
    StallPlan stall  = random_stall(env, 600);
    t.rxp.set_stall_chance(1.0);
    for (const Bytes& frame : plan.burst) t.inject(frame, packed());
    uint64_t burst_start = env.cycle();
    int      offset      = -1;
    uint64_t rst_mark    = 0;
    if (!peer_side) {
      offset = int(env.random(0, uint64_t(4 * plan.stored + 60)));
      env.wait_until([&] { return fill_end != 0; }, 20000, "fill of V on XGMII RX");
      while (env.cycle() < fill_end + uint64_t(offset)) env.step();
      rst_mark = env.cycle();
      t.command(v, TMB_CMD_RESET);
      resets++;
    } else {
      peer_rsts++;
    }
    if (env.cycle() < burst_start + stall.outright) env.step(burst_start + stall.outright - env.cycle());
    t.rxp.set_stall_chance(stall.later);
    env.wait_until([&] { return t.rx.idle(); }, 200000, "burst on XGMII RX");
    env.step(300);
    t.rxp.set_stall_chance(0.0);
    t.on_rx_frame = chained;

    // V's events from its fill on are no longer the model's, and the close
    // discards its stored segments
    t.model.close(v);
    t.model.session(v).held.clear();
    t.model.session(v).draining.clear();
    for (size_t i = seen_at; i < t.received.size();) {
      if (t.received[i].session == v) t.received.erase(t.received.begin() + long(i));
      else i++;
    }
    wait_delivered(t, where);
    wait_acknowledged(t, all, where);
    env.step(1000);
    check_receive(t, all, where);

    // V
    const Bytes& got = t.delivered(v);
    bench.runs.check_prefix(v, stream, ends, where, "V");
    if (peer_side) {
      size_t least = rst_after_further ? stream.size() : layout.stream().size();
      env.check(got.size() >= least,
                where + text(": rxp carried %zu bytes of V, the RST follows %zu", got.size(), least));
      figures.push_back(text("RST at %zu/%zu: %zu of %zu", rst_at, plan.burst.size(), got.size(), stream.size()));
    } else {
      check_rst_last(t, v, rst_mark, where);
      figures.push_back(text("RESET %+d: %zu of %zu", offset, got.size(), stream.size()));
    }
    env.check(t.state(v) == TMB_TCP_CLOSED, where + ": V not CLOSED");
    uint32_t r = t.session_register(v, TMB_SREG_RCV_NXT);
    env.check(r == layout.base + uint32_t(got.size()),
              where + text(": RCV_NXT of V 0x%08x, the end of its delivered bytes 0x%08x", r,
                           layout.base + uint32_t(got.size())));
  }

  const std::vector<uint64_t>& before = bench.before;
  std::vector<uint64_t>        now    = t.stats();
  env.check(now[TMB_STAT_RST_RCVD] - before[TMB_STAT_RST_RCVD] == uint64_t(peer_rsts),
            text("RST_RCVD counted %llu for %d RSTs of the peer",
                 (unsigned long long)(now[TMB_STAT_RST_RCVD] - before[TMB_STAT_RST_RCVD]), peer_rsts));
  env.check(now[TMB_STAT_RST_SENT] - before[TMB_STAT_RST_SENT] == uint64_t(resets),
            text("RST_SENT counted %llu for %d RESET commands",
                 (unsigned long long)(now[TMB_STAT_RST_SENT] - before[TMB_STAT_RST_SENT]), resets));
  check_statistics(t, before, bench.tally, true);
  bench.check_sessions();
  std::string list;
  for (const std::string& item : figures) list += (list.empty() ? "" : ", ") + item;
  env.note("bytes of V delivered: %s", list.c_str());
  bench.finish(false);
  for (int s : all)
    env.check(t.delivered(s).size() == size_t(t.peer.session(s).snd_una - (t.peer.session(s).config.iss + 1)),
              text("session %d: rxp carried %zu bytes, the engine acknowledged %u", s, t.delivered(s).size(),
                   t.peer.session(s).snd_una - (t.peer.session(s).config.iss + 1)));
}

// =============================================================================
// Random mix over 16 sessions
// =============================================================================

namespace {

struct MixItem {
  int      session = 0;
  uint32_t seq     = 0;
  Bytes    payload;  // empty for a pure ACK
};

// Segments that the model stores when a session's items arrive in `items`
// order from R = base, counting every arrival above R that no stored
// segment covers (interface section 12.5.2)
int stores_of(const std::vector<MixItem>& items, uint32_t base) {
  uint32_t                     r = base;
  std::map<uint32_t, uint32_t> held;  // start, end
  int                          stores = 0;
  for (const MixItem& item : items) {
    if (item.payload.empty()) continue;
    uint32_t end = item.seq + uint32_t(item.payload.size());
    if (seq_le(item.seq, r)) {
      if (seq_gt(end, r)) r = end;
      bool progress = true;
      while (progress) {
        progress = false;
        for (auto it = held.begin(); it != held.end(); ++it)
          if (seq_le(it->first, r)) {
            if (seq_gt(it->second, r)) r = it->second;
            held.erase(it);
            progress = true;
            break;
          }
      }
      continue;
    }
    bool covered = false;
    for (const auto& slot : held)
      if (seq_le(slot.first, item.seq) && seq_ge(slot.second, end)) covered = true;
    if (covered) continue;
    stores++;
    held[item.seq] = std::max(held[item.seq], end);
  }
  return stores;
}

}  // namespace

// Sixteen sessions receive batches of 30 to 70 frames with gaps of 12
// lanes: data of 1 to 1,400 bytes, mostly short, runs of identical pure
// ACKs, exact copies of earlier segments and data held back by one to four
// of its session's segments, which leaves a hole that later segments are
// stored above and that its arrival fills. Each batch keeps to eight stored
// segments and to the ingress room of interface section 12.3.3, so nothing
// may be dropped, and the next starts once rxp has carried it. rxp is
// stalled outright or at random in each batch. Every session must get
// exactly the model's bytes with a run end after each run, the ACKs of
// section 12.5.2, RCV_NXT equal to the model's R, and the statistics of
// sections 12.3.3 and 12.5.2.
TB_TEST(rx_setaside_random) {
  Bench                   bench(env, first_sessions(16));
  TcpEnv&                 t      = bench.t;
  const std::vector<int>& all    = bench.sessions;
  uint64_t                target = uint64_t(env.plusarg_int("frames", 3000));
  uint64_t              frames   = 0;
  unsigned              batches  = 0;
  unsigned              held_back = 0;
  unsigned              copies   = 0;

  while (frames < target) {
    std::string                      where = text("batch %u", batches);
    size_t                           size  = size_t(env.random(30, 70));
    IngressRoom                      budget;
    std::map<int, std::vector<MixItem>> lists;
    std::map<int, uint32_t>          base, next;
    for (int s : all) base[s] = next[s] = t.peer.session(s).snd_max;

    // Items of each session in sequence order
    for (size_t n = 0; n < size; n++) {
      int      s    = all[size_t(env.random(0, all.size() - 1))];
      uint64_t kind = env.random(0, 99);
      std::vector<MixItem>& list = lists[s];
      if (kind < 70) {
        uint64_t band   = env.random(0, 99);
        size_t   wanted = band < 50 ? size_t(env.random(1, 64)) : band < 85 ? size_t(env.random(65, 400))
                                                                              : size_t(env.random(401, 1400));
        size_t   length = fit_length(budget, wanted);
        if (length) {
          MixItem item{s, next[s], random_bytes(env, length)};
          next[s] += uint32_t(length);
          budget.take(length);
          list.push_back(item);
          continue;
        }
      }
      if (kind < 80) {
        std::vector<size_t> earlier;
        for (size_t i = 0; i < list.size(); i++)
          if (!list[i].payload.empty()) earlier.push_back(i);
        if (!earlier.empty()) {
          MixItem copy = list[earlier[size_t(env.random(0, earlier.size() - 1))]];
          if (budget.fits(copy.payload.size())) {
            budget.take(copy.payload.size());
            list.push_back(copy);
            copies++;
            continue;
          }
        }
      }
      for (int k = int(env.random(1, 3)); k > 0; k--) list.push_back({s, next[s], {}});
    }

    // Data held back, within eight stored segments for the whole batch
    int stores = 0;
    for (auto& entry : lists) {
      std::vector<MixItem>& list = entry.second;
      for (size_t i = 0; i + 1 < list.size(); i++) {
        if (list[i].payload.empty() || !env.chance(0.15)) continue;
        size_t               by    = std::min(size_t(env.random(1, 4)), list.size() - 1 - i);
        std::vector<MixItem> moved = list;
        MixItem              item  = moved[i];
        moved.erase(moved.begin() + long(i));
        moved.insert(moved.begin() + long(i + by), item);
        int others = 0;
        for (auto& other : lists)
          if (other.first != entry.first) others += stores_of(other.second, base[other.first]);
        if (others + stores_of(moved, base[entry.first]) > REORDER_SLOTS) continue;
        list = moved;
        held_back++;
      }
    }
    for (auto& entry : lists) stores += stores_of(entry.second, base[entry.first]);
    if (stores > REORDER_SLOTS) env.fail(where + ": the plan stores more segments than there are slots");

    // Booked in sequence order, sent interleaved
    std::vector<std::vector<Bytes>> frames_of;
    for (auto& entry : lists) {
      int   s = entry.first;
      Bytes ordered(next[s] - base[s]);
      for (const MixItem& item : entry.second)
        std::copy(item.payload.begin(), item.payload.end(), ordered.begin() + long(item.seq - base[s]));
      if (!ordered.empty()) book(t, s, ordered);
      std::vector<Bytes> list;
      for (const MixItem& item : entry.second)
        list.push_back(t.peer.frame(s, item.seq, item.payload.empty() ? FLAG_ACK : FLAG_ACK | FLAG_PSH,
                                    item.payload));
      frames_of.push_back(list);
    }
    std::vector<Bytes> burst = merge(env, frames_of);
    frames += burst.size();

    // rxp stalled outright for a while, or at random throughout
    StallPlan stall;
    if (env.chance(0.5)) {
      stall = random_stall(env, 1500);
    } else {
      static const double chances[] = {0.1, 0.3, 0.5, 0.8};
      stall.later = chances[env.random(0, 3)];
    }
    if (stall.outright == 0) {
      t.rxp.set_stall_chance(stall.later);
      for (const Bytes& frame : burst) t.inject(frame, packed());
      env.wait_until([&] { return t.rx.idle(); }, 200000, "batch on XGMII RX");
      env.step(300);
      t.rxp.set_stall_chance(0.0);
    } else {
      send_burst(t, burst, stall);
    }
    wait_delivered(t, where);
    t.to_engine.clear();
    batches++;
  }

  wait_acknowledged(t, all, "last batch");
  check_receive(t, all, "end");
  check_statistics(t, bench.before, bench.tally, false);
  bench.check_sessions();
  env.note("%u batches, %llu frames (%llu with payload), %u segments held back, %llu stored, %u copies, %llu not "
           "acceptable",
           batches, (unsigned long long)frames, (unsigned long long)bench.tally.payloads, held_back,
           (unsigned long long)bench.tally.stores, copies, (unsigned long long)bench.tally.unacceptable);
  bench.finish(true);
}

}  // namespace tmb_tcp_tb
