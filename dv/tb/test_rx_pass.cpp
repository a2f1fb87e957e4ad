// =============================================================================
// test_rx_pass.cpp : descriptors that pass set-aside descriptors
// =============================================================================

#include <algorithm>
#include <functional>
#include <map>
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

constexpr int      PASS_GAP              = 5;    // lanes from /T/ to /S/
constexpr size_t   REORDER_SLOTS         = 8;
constexpr uint64_t FAST_RETRANSMIT_LIMIT = 32;   // cycles, requirements
constexpr uint64_t PEER_RESEND           = 4000000;

tmb_tb::RxOptions spaced(int gap) {
  tmb_tb::RxOptions options;
  options.min_gap = gap;
  options.deficit = false;
  return options;
}

// End of a watched frame on XGMII RX
struct FrameEnd {
  bool     seen = false;
  uint64_t F    = 0;
  int      d    = 0;
};

// Ends of the frames whose ids are watched, and a callback for each
class EndWatch {
 public:
  explicit EndWatch(TcpEnv& t) : t_(t) {
    chained_      = t.on_rx_frame;
    t.on_rx_frame = [this](const tmb_tb::RxSent& sent) {
      if (chained_) chained_(sent);
      auto found = ends.find(sent.id);
      if (found == ends.end()) return;
      found->second.seen = true;
      found->second.F    = sent.end_cycle;
      found->second.d    = rx_tail_cycles(sent.bytes.size(), sent.start_lane);
      if (on_end) on_end(sent.id, found->second);
    };
  }
  ~EndWatch() { t_.on_rx_frame = chained_; }

  std::map<uint64_t, FrameEnd>                   ends;
  std::function<void(uint64_t, const FrameEnd&)> on_end;

  uint64_t send(const Bytes& frame, const tmb_tb::RxOptions& options) {
    uint64_t id = t_.rx.send(frame, options);
    ends[id]    = FrameEnd();
    return id;
  }

 private:
  TcpEnv&                                     t_;
  std::function<void(const tmb_tb::RxSent&)> chained_;
};

}  // namespace

// =============================================================================
// Random bursts of fills, set-aside segments and passing segments
// =============================================================================

namespace {

constexpr int      POOL_SESSIONS  = 6;
constexpr int      ASIDE_MOST     = 4;    // segments behind fills in one burst
constexpr int      ORDER_LENGTH   = 64;

enum class PassKind { FILL, ASIDE_ACK, ASIDE_DATA, ACK, DUPLICATE_ACK, DATA };

const char* kind_name(PassKind kind) {
  switch (kind) {
    case PassKind::FILL: return "fill";
    case PassKind::ASIDE_ACK: return "pure ACK behind the fill";
    case PassKind::ASIDE_DATA: return "data behind the fill";
    case PassKind::ACK: return "pure ACK";
    case PassKind::DUPLICATE_ACK: return "duplicate ACK";
    case PassKind::DATA: return "data";
  }
  return "?";
}

struct PassItem {
  int      session = -1;
  PassKind kind    = PassKind::DATA;
  Bytes    frame;
};

// Order offered in the cycle after F + 150 + d of a session's last segment
// in the burst, the latest cycle of interface section 12.6 under any load
// for an offer with the final R
struct PassProbe {
  int      session = -1;
  uint64_t id      = 0;  // frame id of that segment
  bool     placed  = false;
  uint64_t planned = 0;
  size_t   record  = 0;
};

class PassBench {
 public:
  explicit PassBench(TbEnv& environment) : env(environment), t(environment), runs(start(t)), watch(t) {
    for (int s = 0; s < std::min(tmb_tb::kSessions, POOL_SESSIONS); s++) pool.push_back(s);
    timestamps = env.seed() % 2 == 1;
    for (int s : pool) {
      t.write_template(s, 0, order_template(ORDER_LENGTH, uint8_t(0x21 + 7 * s)));
      SessionSetup setup  = order_setup(env, s);
      setup.offer_ts      = timestamps;
      setup.peer.offer_ts = timestamps;
      setup.peer.rto      = PEER_RESEND;
      t.open(s, setup);
    }
    t.run_until_quiet(40000, "opens settled");
    t.hold_link = true;
    before      = t.stats();
    events_from = t.received.size();
    watch.on_end = [this](uint64_t id, const FrameEnd& end) { place(id, end); };
  }

  TbEnv&                env;
  TcpEnv                t;
  RunEnds               runs;
  EndWatch              watch;
  std::vector<int>      pool;
  bool                  timestamps    = false;
  std::vector<uint64_t> before;
  size_t                events_from   = 0;
  unsigned              stored        = 0;
  unsigned              holes         = 0;
  unsigned              frames        = 0;
  unsigned              kinds[6]      = {0, 0, 0, 0, 0, 0};
  unsigned              probes        = 0;
  unsigned              probe_fails   = 0;
  int                   most_payloads = 0;
  unsigned              most_words    = 0;

  void round(int number);
  void finish();

 private:
  static TcpEnv& start(TcpEnv& t) {
    t.enable_orders();
    t.header_slack_cycles    = RX_LOAD_LAG_CYCLES;
    t.model.free_on_delivery = true;
    t.start();
    return t;
  }

  uint32_t book(int s, const Bytes& data) {
    PeerSession& p = t.peer.session(s);
    if (p.snd_nxt != p.snd_max) env.fail(text("session %d: peer resend in progress while booking", s));
    uint32_t seq = p.snd_max;
    t.peer.record_sent(s, data, env.cycle());
    return seq;
  }

  void place(uint64_t id, const FrameEnd& end);
  void judge_probes(const std::string& where);
  void acknowledge_orders(const std::string& where);
  void wait_delivered(const std::string& where);

  std::vector<PassProbe> probes_;
  uint8_t                tag_ = 1;
};

void PassBench::place(uint64_t id, const FrameEnd& end) {
  for (PassProbe& probe : probes_) {
    if (probe.id != id || probe.placed) continue;
    while (t.orders->by_tag(tag_) != nullptr || tag_ == 0) tag_++;
    probe.placed  = true;
    probe.planned = end.F + RX_LOAD_FINAL_R + uint64_t(end.d);
    probe.record  = t.submit_order(tag_++, probe.session, 0, probe.planned);
  }
}

void PassBench::wait_delivered(const std::string& where) {
  env.wait_until(
      [&] {
        for (int s : pool)
          if (t.delivered(s).size() < t.model.session(s).delivered.size()) return false;
        return t.model.slots_in_use() == 0;
      },
      200000, where + ": delivered on rxp");
}

// Each probe order must be sent at its planned request cycle and carry the
// final R of its session's last segment, which is the session's R after
// the burst
void PassBench::judge_probes(const std::string& where) {
  t.orders->drain(20000);
  for (const PassProbe& probe : probes_) {
    int      s    = probe.session;
    uint32_t want = t.model.session(s).rcv_nxt;
    if (!probe.placed) {
      env.error(where + text(": session %d: last burst segment never ended on XGMII RX", s));
      probe_fails++;
      continue;
    }
    const tmb_tb::OrderRecord& record = t.orders->record(probe.record);
    std::string at = text("%s: session %d: order requested in %llu (last segment F + %llu + d)", where.c_str(), s,
                          (unsigned long long)probe.planned, (unsigned long long)RX_LOAD_FINAL_R);
    probes++;
    if (record.request_cycle != probe.planned) {
      env.error(at + text(", moved to %llu", (unsigned long long)record.request_cycle));
      probe_fails++;
      continue;
    }
    if (record.admission != tmb_tb::ADM_ACCEPTED || !record.wire_seen) {
      env.error(at + text(", not sent (admission %u)", record.admission));
      probe_fails++;
      continue;
    }
    Bytes                 body(record.wire.bytes.begin(), record.wire.bytes.end() - 4);
    tmb_tb::ParsedSegment parsed = tmb_tb::parse_segment(body);
    if (!parsed.ok) {
      env.error(at + ", order frame not parsed");
      probe_fails++;
      continue;
    }
    if (seq_lt(parsed.segment.ack, want)) {
      env.error(at + text(", offered with ACK 0x%08x, the final R is 0x%08x", parsed.segment.ack, want));
      probe_fails++;
    }
  }
}

// A pure ACK of the peer for every probe order, then the peer's own
// frames held in the link are dropped
void PassBench::acknowledge_orders(const std::string& where) {
  env.step(200);
  std::set<int> sessions;
  for (const PassProbe& probe : probes_) sessions.insert(probe.session);
  for (int s : sessions) t.inject(t.peer.frame(s, t.peer.session(s).snd_max, FLAG_ACK, {}), spaced(PASS_GAP));
  env.wait_until([&] { return t.rx.idle(); }, 4000, where + ": order ACKs on XGMII RX");
  uint64_t limit = uint64_t(t.delack_ticks) * t.tick_cycles + 4000;
  env.wait_until(
      [&] {
        for (int s : pool) {
          const PeerSession&  p = t.peer.session(s);
          const ModelSession& m = t.model.session(s);
          if (p.snd_una != p.snd_max || m.snd_una != m.snd_max) return false;
        }
        return true;
      },
      limit, where + ": peer data and orders acknowledged");
  t.to_engine.clear();
  probes_.clear();
}

// One round: stored segments above holes of two or three sessions, then a
// burst with their fills, segments of the filling sessions behind them and
// segments of the other sessions
void PassBench::round(int number) {
  std::string      where  = text("round %d", number);
  std::vector<int> order  = pool;
  std::shuffle(order.begin(), order.end(), env.rng());
  size_t           active = size_t(env.random(4, pool.size()));
  size_t           count  = size_t(env.random(2, 3));
  std::vector<int> fillers(order.begin(), order.begin() + long(count));
  std::vector<int> others(order.begin() + long(count), order.begin() + long(active));

  // Stored segments, eight at most in all
  std::vector<int> counts(count, 1);
  size_t           total = size_t(env.random(count, REORDER_SLOTS));
  for (size_t used = count; used < total; used++) counts[size_t(env.random(0, count - 1))]++;
  std::map<int, HoleLayout> layouts;
  for (size_t f = 0; f < count; f++) {
    layouts[fillers[f]] = store_pieces(t, fillers[f], size_t(env.random(1, 200)), counts[f], 1, 300);
    stored += unsigned(counts[f]);
    holes++;
  }
  env.wait_until([&] { return t.rx.idle(); }, 20000, where + ": stored segments on XGMII RX");
  env.step(300);
  for (size_t f = 0; f < count; f++)
    env.check(t.model.session(fillers[f]).held.size() == size_t(counts[f]),
              text("%s: session %d: the model holds %zu stored segments, %d sent", where.c_str(), fillers[f],
                   t.model.session(fillers[f]).held.size(), counts[f]));
  t.to_engine.clear();

  IngressRoom room;
  room.offset = timestamps ? 0 : 4;

  // Fills and the segments behind them, at the final R
  std::map<int, std::vector<PassItem>> behind;
  std::map<int, PassItem>              fills;
  int                                  aside = 0;
  for (int s : fillers) {
    HoleLayout& layout = layouts[s];
    room.take(layout.hole.size());
    book(s, layout.stream());
    fills[s] = {s, PassKind::FILL, t.peer.frame(s, layout.base, FLAG_ACK | FLAG_PSH, layout.hole)};
  }
  for (int s : fillers) {
    int wanted = int(env.random(0, 2));
    for (int k = 0; k < wanted && aside < ASIDE_MOST; k++, aside++) {
      size_t length = env.chance(0.5) ? size_t(env.random(1, 64)) : 0;
      if (!room.fits(length)) length = 0;
      room.take(length);
      if (length) {
        Bytes    data = random_bytes(env, length);
        uint32_t seq  = book(s, data);
        behind[s].push_back({s, PassKind::ASIDE_DATA, t.peer.frame(s, seq, FLAG_ACK | FLAG_PSH, data)});
      } else {
        behind[s].push_back({s, PassKind::ASIDE_ACK, t.peer.frame(s, t.peer.session(s).snd_max, FLAG_ACK, {})});
      }
    }
  }

  // Other sessions: pure ACKs, runs of duplicate ACKs and short data
  std::vector<std::vector<PassItem>> items;
  for (int s : others) {
    std::vector<PassItem> list;
    int                   wanted = int(env.random(2, 8));
    for (int k = 0; k < wanted; k++) {
      uint64_t pick = env.random(0, 99);
      if (pick < 45) {
        size_t length = size_t(env.random(1, 200));
        if (room.fits(length)) {
          room.take(length);
          Bytes    data = random_bytes(env, length);
          uint32_t seq  = book(s, data);
          list.push_back({s, PassKind::DATA, t.peer.frame(s, seq, FLAG_ACK | FLAG_PSH, data)});
          continue;
        }
      }
      Bytes ack = t.peer.frame(s, t.peer.session(s).snd_max, FLAG_ACK, {});
      if (pick < 75) {
        list.push_back({s, PassKind::ACK, ack});
      } else {
        int copies = int(env.random(2, 3));
        for (int n = 0; n < copies; n++) list.push_back({s, n ? PassKind::DUPLICATE_ACK : PassKind::ACK, ack});
      }
    }
    items.push_back(list);
  }

  // Other sessions merged, then each fill early in the burst with the
  // segments of its session close behind it
  std::vector<PassItem> burst;
  {
    std::vector<size_t> next(items.size(), 0);
    for (;;) {
      std::vector<size_t> open;
      for (size_t i = 0; i < items.size(); i++)
        if (next[i] < items[i].size()) open.push_back(i);
      if (open.empty()) break;
      size_t i = open[size_t(env.random(0, open.size() - 1))];
      burst.push_back(items[i][next[i]++]);
    }
  }
  for (int s : fillers) {
    size_t at = size_t(env.random(0, std::min<size_t>(burst.size(), 6)));
    burst.insert(burst.begin() + long(at), fills[s]);
    size_t between = 0;
    for (const PassItem& item : behind[s]) {
      at      = std::min(burst.size(), at + 1 + between);
      between = size_t(env.random(0, 1));
      burst.insert(burst.begin() + long(at), item);
    }
  }
  most_payloads = std::max(most_payloads, room.payloads);
  most_words    = std::max(most_words, room.words);

  // rxp stalled outright for a while, then at random
  static const double chances[] = {0.0, 0.3, 0.6, 0.9};
  uint64_t            outright  = env.random(0, 1500);
  double              later     = chances[env.random(0, 3)];
  t.rxp.set_stall_chance(1.0);
  std::map<int, uint64_t> last_id;
  for (const PassItem& item : burst) {
    last_id[item.session] = watch.send(item.frame, spaced(PASS_GAP));
    kinds[int(item.kind)]++;
  }
  for (const auto& entry : last_id) probes_.push_back({entry.first, entry.second});
  frames += unsigned(burst.size());
  env.step(outright);
  t.rxp.set_stall_chance(later);
  env.wait_until([&] { return t.rx.idle(); }, 200000, where + ": burst on XGMII RX");
  env.step(300);
  t.rxp.set_stall_chance(0.0);

  wait_delivered(where);
  judge_probes(where);
  acknowledge_orders(where);

  // Bytes and R of every session
  for (int s : pool) {
    const ModelSession& m   = t.model.session(s);
    const Bytes&        got = t.delivered(s);
    if (got != m.delivered) {
      size_t i = 0;
      while (i < got.size() && i < m.delivered.size() && got[i] == m.delivered[i]) i++;
      env.error(text("%s: session %d: rxp carried %zu bytes, the model %zu, first difference at byte %zu",
                     where.c_str(), s, got.size(), m.delivered.size(), i));
    }
    uint32_t r = t.session_register(s, TMB_SREG_RCV_NXT);
    env.check(r == m.rcv_nxt, text("%s: session %d: RCV_NXT 0x%08x, the model's 0x%08x", where.c_str(), s, r,
                                   m.rcv_nxt));
  }
  if (number == 0) {
    std::string list;
    for (const PassItem& item : burst) list += text("%s%d %s", list.empty() ? "" : ", ", item.session,
                                                    kind_name(item.kind));
    env.note("round 0: stall %llu cycles then %.1f, burst: %s", (unsigned long long)outright, later, list.c_str());
  }
}

void PassBench::finish() {
  // Statistics of interface sections 12.3.3 and 12.5.2
  std::vector<uint64_t> now    = t.stats();
  auto                  delta  = [&](unsigned index) { return now[index] - before[index]; };
  uint64_t              events = t.received.size() - events_from;
  env.check(delta(TMB_STAT_RX_SEGMENTS) == events,
            text("RX_SEGMENTS counted %llu, %llu session segments ended on XGMII RX",
                 (unsigned long long)delta(TMB_STAT_RX_SEGMENTS), (unsigned long long)events));
  env.check(delta(TMB_STAT_RX_OUT_OF_ORDER) == stored,
            text("RX_OUT_OF_ORDER counted %llu, %u segments stored",
                 (unsigned long long)delta(TMB_STAT_RX_OUT_OF_ORDER), stored));
  static const std::pair<unsigned, const char*> none[] = {
      {TMB_STAT_RX_INGRESS_DROP, "RX_INGRESS_DROP"}, {TMB_STAT_RX_REORDER_DROP, "RX_REORDER_DROP"},
      {TMB_STAT_RX_PAYLOAD_DROP, "RX_PAYLOAD_DROP"}, {TMB_STAT_RX_UNACCEPTABLE, "RX_UNACCEPTABLE"},
      {TMB_STAT_RX_CAM_MISS, "RX_CAM_MISS"}};
  for (const auto& stat : none)
    env.check(delta(stat.first) == 0,
              text("%s counted %llu, none expected", stat.second, (unsigned long long)delta(stat.first)));

  // Runs, ACK numbers and ACK rules
  for (int s : pool) {
    runs.check(s);
    judge_acks(t, s);
  }
  runs.check_beats();
  t.check_ack_rules();
  env.check(probe_fails == 0, text("%u of %u probe orders without the final R", probe_fails, probes));
  env.note("%u frames in bursts: %u fills, %u pure ACKs and %u data behind fills, %u pure ACKs, %u duplicate ACKs "
           "and %u data of other sessions; %u stored segments above %u holes; %u probe orders; up to %d payload "
           "descriptors and %u ingress words in one burst; largest ACK lag of an order frame %llu cycles",
           frames, kinds[int(PassKind::FILL)], kinds[int(PassKind::ASIDE_ACK)], kinds[int(PassKind::ASIDE_DATA)],
           kinds[int(PassKind::ACK)], kinds[int(PassKind::DUPLICATE_ACK)], kinds[int(PassKind::DATA)], stored, holes,
           probes, most_payloads, most_words, (unsigned long long)t.header_lag[0].cycles);
  t.pcap_rx.allow("tcp.analysis.lost_segment", 2 * (stored + holes) + 8);
  t.pcap_rx.allow("tcp.analysis.out_of_order", 2 * (stored + holes) + 8);
  t.to_engine.clear();
  t.hold_link = false;
  t.final_checks(true);
}

}  // namespace

// Four to six of six sessions take part in each round. Two or three of them
// hold stored segments above a hole, eight at most in all. A burst with
// gaps of 5 lanes then carries the segments that fill the holes, each early
// in the burst and followed closely by up to two pure ACKs or short data
// segments of its session at the final R (four at most per burst), placed
// to be set aside while the removal runs, and in a random interleaving pure
// ACKs, runs of duplicate ACKs and short data of the other sessions, whose
// descriptors can go ahead of ready set-aside descriptors (interface
// section 12.5.3). rxp is stalled outright for a random time from the start
// of the burst and at random after it. No drop is allowed: the burst keeps
// the ingress room of section 12.3.3 with rxp stalled throughout, and its
// frames arrive about 10 cycles apart while a descriptor costs the header
// stage at most 8. For the last segment of each session in the burst an
// order is requested in F + 150 + d, so that it is offered in the cycle
// after the latest final R write under any load (section 12.6), and it must
// carry the session's final R as ACK. The order model checks every order
// frame against the same totals. Each session must get every byte once and
// in order with a run end after each run, ACK numbers that R takes, the
// ACKs of section 12.5.2, RCV_NXT equal to the model's R after each round,
// and RX_OUT_OF_ORDER for each stored segment.
TB_TEST(rx_pass_random) {
  PassBench bench(env);
  int       rounds = int(env.plusarg_int("rounds", 12));
  for (int round = 0; round < rounds; round++) bench.round(round);
  env.note("%d rounds, timestamps %s", rounds, bench.timestamps ? "on" : "off");
  bench.finish();
}

// =============================================================================
// Fast retransmit among set-aside pure ACKs
// =============================================================================

namespace {

constexpr int      AMONG_A          = 1;
constexpr int      AMONG_B          = 2;
constexpr int      AMONG_STORED     = 7;
constexpr uint16_t PAUSE_QUANTA     = 0xFFFF;
constexpr uint64_t ACK_AFTER_RELEASE = 400;
constexpr int      SWEEP_RUN        = 16;  // consecutive offsets required

// Placement of A's third duplicate ACK among B's pure ACKs: after `ahead`
// of the `acks` pure ACKs, with `extra` idle cycles before it
struct Placement {
  int acks  = 2;
  int ahead = 2;
  int extra = 0;
};

struct AmongResult {
  Placement place;
  uint64_t  offset  = 0;  // F of the third duplicate ACK less F of B's fill
  int       d_fill  = 0;
  int       d_third = 0;
  uint64_t  latency = 0;
  bool      sent    = false;
  int       before  = 0;  // B's pure ACKs that ended before the third
};

}  // namespace

// Session A (urgency class a) loses the first of four order frames, so the
// peer's ACKs of the other three are duplicates. Session B (class b) holds
// seven stored segments above a hole, and the peer pauses priority b by PFC
// (URGENCY[k] with PCP k), so no frame of B can take the transmit port and
// XGMII TX carries nothing until A's fast retransmission. Two duplicate
// ACKs of A 40 cycles apart are followed, with gaps of 5 lanes, by B's
// fill, which connects the stored segments, and by two pure ACKs of B at
// its final R (three on even seeds), placed to be set aside while the
// removal runs. A's third duplicate ACK goes after all of them, or after
// all but one, with 0 to 23 (0 to 9) idle cycles more before it, a round
// for each. F - F_B, from the last FCS byte of B's fill to that of the
// third, must so sweep at least 16 consecutive cycles across the transfer
// of B's removal event, which interface section 12.6 puts between
// F_B + 18 + d + 3c and F_B + 18 + d + 4c (c = 7) on an idle receive path,
// and across the takes again of B's pure ACKs that follow it (section
// 12.5.3). The requirements
// allow 32 cycles from F to /S/ of the fast retransmission in every round.
TB_TEST(tcp_fast_retransmit_among_aside) {
  std::vector<std::pair<uint64_t, uint64_t>> tx_frames;
  TcpEnv t(env);
  t.wscale = 7;
  t.enable_orders();
  t.start();
  RunEnds runs(t);
  auto    chained = t.on_any_frame;
  t.on_any_frame  = [&tx_frames, chained](const tmb_tb::TxFrame& frame) {
    if (chained) chained(frame);
    tx_frames.push_back({frame.start_cycle, frame.end_cycle});
  };

  const int a = AMONG_A, b = AMONG_B;
  int       class_a = int(env.random(0, TMB_URGENCY_CLASSES - 1));
  int       class_b = int(env.random(0, TMB_URGENCY_CLASSES - 2));
  if (class_b >= class_a) class_b++;
  bool timestamps = env.seed() % 2 == 1;
  int  acks       = env.seed() % 2 == 0 ? 3 : 2;

  t.apb.write_ok(TMB_REG_CTRL, TMB_PAUSE_PFC << TMB_CTRL_PAUSE_MODE_SHIFT);
  for (unsigned k = 0; k < TMB_URGENCY_CLASSES; k++) t.apb.write_ok(TMB_REG_URGENCY(k), k << TMB_URGENCY_PCP_SHIFT);
  auto setup = [&](int s, int urgency) {
    SessionSetup base  = order_setup(env, s);
    base.urgency       = unsigned(urgency);
    base.offer_ts      = timestamps;
    base.peer.offer_ts = timestamps;
    base.peer.offer_ws = true;
    base.peer.ws       = 7;
    base.peer.rto      = 400000;
    // A multiple of 128 bytes, so that the window of the SYN-ACK equals
    // every later scaled one and A's first ACK counts as a duplicate
    base.peer.window = 0xFFFFu & ~((1u << 7) - 1);
    return base;
  };
  t.write_template(a, 0, order_template(128, 0x5A));
  t.open(a, setup(a, class_a));
  t.open(b, setup(b, class_b));
  t.run_until_quiet(20000, "opens settled");
  uint64_t pauses_before = t.stat(TMB_STAT_RX_PAUSE);

  // One hole length for the run, so that F - F_B moves by exactly one cycle
  // for each idle cycle added before the third duplicate ACK
  size_t                 hole = size_t(env.random(1, 100));
  std::vector<Placement> plan;
  int                    longest = int(env.plusarg_int("sweep", 24));
  for (int extra = 0; extra < 10; extra++) plan.push_back({acks, acks - 1, extra});
  for (int extra = 0; extra < longest; extra++) plan.push_back({acks, acks, extra});

  std::vector<AmongResult> results;
  uint64_t                 ack_slack = ACK_AFTER_RELEASE;
  unsigned                 stored    = 0;
  uint8_t                  tag       = 1;
  Bytes                    b_stream;

  for (size_t n = 0; n < plan.size(); n++) {
    const Placement& place = plan[n];
    std::string      where = text("round %zu (%d pure ACKs of B, third after %d, %d cycles more)", n, place.acks,
                                  place.ahead, place.extra);
    size_t           received_from = t.received.size();

    // A loses its first order frame
    PeerSession& pa = lose_first_order(t, a, tag, class_a, where);

    // B's stored segments, then priority b paused
    HoleLayout layout = store_pieces(t, b, hole, AMONG_STORED, 1, 60);
    stored += AMONG_STORED;
    env.step(1500);
    env.check(t.model.session(b).held.size() == size_t(AMONG_STORED),
              text("%s: the model holds %zu stored segments of B, %d sent", where.c_str(),
                   t.model.session(b).held.size(), AMONG_STORED));
    t.to_engine.clear();
    pause_priority(t, class_b, PAUSE_QUANTA);
    env.step(16);
    uint64_t quiet_from = env.cycle();

    // Burst
    EndWatch watch(t);
    Bytes    dup = t.peer.frame(a, pa.snd_nxt, FLAG_ACK, {});
    t.inject(dup);
    env.step(40);
    t.inject(dup);
    env.step(40);
    Bytes data = layout.stream();
    t.peer.record_sent(b, data, env.cycle());
    b_stream.insert(b_stream.end(), data.begin(), data.end());
    Bytes    b_ack = t.peer.frame(b, layout.end(), FLAG_ACK, {});
    uint64_t fill  = watch.send(t.peer.frame(b, layout.base, FLAG_ACK | FLAG_PSH, layout.hole), spaced(PASS_GAP));
    std::vector<uint64_t> b_acks;
    uint64_t              third = 0;
    for (int k = 0; k <= place.acks; k++) {
      if (k == place.ahead) third = watch.send(dup, spaced(PASS_GAP + 8 * place.extra));
      if (k < place.acks) b_acks.push_back(watch.send(b_ack, spaced(PASS_GAP)));
    }
    env.wait_until([&] { return t.rx.idle(); }, 2000, where + ": burst on XGMII RX");
    env.step(400);

    // The burst as the model took it
    AmongResult result;
    result.place = place;
    const FrameEnd& fill_end  = watch.ends[fill];
    const FrameEnd& third_end = watch.ends[third];
    if (!fill_end.seen || !third_end.seen) env.fail(where + ": a frame of the burst did not end on XGMII RX");
    result.offset  = third_end.F - fill_end.F;
    result.d_fill  = fill_end.d;
    result.d_third = third_end.d;
    for (uint64_t id : b_acks)
      if (watch.ends[id].seen && watch.ends[id].F < third_end.F) result.before++;
    FastRetransmit retx       = fast_retransmit(t, a, where, received_from);
    const RxEvent* fill_event = nullptr;
    for (size_t i = received_from; i < t.received.size(); i++)
      if (t.received[i].session == b && t.received[i].cycle == fill_end.F) fill_event = &t.received[i];
    if (retx.third.cycle != third_end.F) env.fail(where + ": the model did not take the third as a third duplicate ACK");
    if (!fill_event || fill_event->rule != AckRule::NOW || fill_event->rcv_nxt != layout.end())
      env.error(where + ": the model did not take B's fill as connecting its stored segments");
    env.check(!retx.third.tx_busy, where + ": XGMII TX inside a frame at the third duplicate ACK");
    result.sent = retx.sent;
    if (retx.sent) result.latency = retx.latency;
    else env.error(where + text(": no fast retransmission of 0x%08x within 400 cycles", retx.third.due.seq));

    // XGMII TX carries nothing else in the measurement
    uint64_t until = retx.sent ? retx.frame.cycle : third_end.F + FAST_RETRANSMIT_LIMIT;
    for (const auto& frame : tx_frames)
      if (frame.second >= quiet_from && frame.first < until)
        env.error(where + text(": frame on XGMII TX from /S/ %llu to %llu, inside the measurement from %llu",
                               (unsigned long long)frame.first, (unsigned long long)frame.second,
                               (unsigned long long)quiet_from));
    if (result.sent && result.latency > FAST_RETRANSMIT_LIMIT)
      env.error(where + text(": third duplicate ACK in F = F_B + %llu (d %d, B's fill d %d, %d of B's pure ACKs "
                             "before it), /S/ of the fast retransmission in F + %llu, limit %llu",
                             (unsigned long long)result.offset, result.d_third, result.d_fill, result.before,
                             (unsigned long long)result.latency, (unsigned long long)FAST_RETRANSMIT_LIMIT));
    results.push_back(result);

    // Release, then A's recovery and B's ACK
    pause_priority(t, class_b, 0);
    uint64_t release = env.cycle();
    for (const EngineSegment& seen : t.segments)
      if (seen.session == b && seen.cycle >= quiet_from && seen.cycle < release)
        env.error(where + text(": B sent a frame in cycle %llu while its priority was paused",
                               (unsigned long long)seen.cycle));
    ack_slack       = std::max(ack_slack, release + ACK_AFTER_RELEASE - fill_end.F);
    t.to_peer.drop_if = nullptr;
    t.hold_link       = false;
    t.run_until_quiet(600000, where + ": lost order and B's data recovered");
    bool acked = false;
    for (const EngineSegment& seen : t.segments)
      if (seen.session == b && seen.cycle >= release && seen.cycle <= release + ACK_AFTER_RELEASE &&
          (seen.segment.flags & FLAG_ACK) && seq_ge(seen.segment.ack, layout.end()))
        acked = true;
    env.check(acked, where + text(": no ACK of B's final R within %llu cycles of the release",
                                  (unsigned long long)ACK_AFTER_RELEASE));
    env.check(t.delivered(b) == b_stream, where + text(": rxp carried %zu bytes of B, expected %zu in order",
                                                       t.delivered(b).size(), b_stream.size()));
  }

  // Distribution
  std::map<uint64_t, std::vector<uint64_t>> by_offset;
  std::map<uint64_t, unsigned>              histogram;
  uint64_t                                  worst = 0;
  for (const AmongResult& result : results) {
    if (!result.sent) continue;
    by_offset[result.offset].push_back(result.latency);
    histogram[result.latency]++;
    worst = std::max(worst, result.latency);
  }
  std::string list;
  for (const auto& entry : by_offset) {
    std::string values;
    for (uint64_t latency : entry.second) values += text("%s%llu", values.empty() ? "" : "/", (unsigned long long)latency);
    list += text("%s%llu:%s", list.empty() ? "" : " ", (unsigned long long)entry.first, values.c_str());
  }
  std::string counts;
  for (const auto& entry : histogram)
    counts += text("%s%llu x%u", counts.empty() ? "" : ", ", (unsigned long long)entry.first, entry.second);
  env.note("classes a = %d, b = %d, timestamps %s, %d pure ACKs of B; F - F_B:latency %s", class_a, class_b,
           timestamps ? "on" : "off", acks, list.c_str());
  env.note("latency from F to /S/ of the fast retransmission, cycles x rounds: %s", counts.c_str());

  // The offsets must hold a run of consecutive values
  int    run = 0, best = 0;
  uint64_t previous = 0;
  for (const auto& entry : by_offset) {
    run      = run > 0 && entry.first == previous + 1 ? run + 1 : 1;
    previous = entry.first;
    best     = std::max(best, run);
  }
  env.check(best >= SWEEP_RUN, text("F - F_B swept over %d consecutive cycles, %d required", best, SWEEP_RUN));
  env.target("tcp_fast_retransmit_among_aside", double(worst), double(FAST_RETRANSMIT_LIMIT), "cycles", true,
             tmb_tb::kSessions == TMB_SESSIONS ? "test" : "test-reduced");

  env.check(t.stat(TMB_STAT_RX_PAUSE) - pauses_before == 2 * plan.size(), "RX_PAUSE did not count every PFC frame");
  env.check(!t.receive_drops(), "receive drops counted");
  runs.check(b);
  runs.check_beats();
  judge_acks(t, b);
  // The pause holds the immediate ACKs of B's fills, so their slack runs
  // from the release
  t.check_ack_rules(ack_slack);
  t.pcap_tx.allow("tcp.analysis.out_of_order", unsigned(16 * plan.size()));
  t.pcap_rx.allow("tcp.analysis.lost_segment", stored + unsigned(plan.size()));
  t.pcap_rx.allow("tcp.analysis.out_of_order", stored + unsigned(plan.size()));
  t.final_checks(true);
}

}  // namespace tmb_tcp_tb
