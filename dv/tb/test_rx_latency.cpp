// =============================================================================
// test_rx_latency.cpp : effects of a peer segment around its FCS
// =============================================================================

#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <set>
#include <vector>

#include "tcp_env.h"

using tmb_tb::TbEnv;
using tmb_tb::text;

namespace tmb_tcp_tb {

namespace {

constexpr int      SESSION        = 11;
constexpr uint32_t TSVAL_STEP     = 100000;
constexpr size_t   PAYLOAD_BYTES  = 1400;
constexpr uint64_t ORDER_SPACING  = 20;
constexpr uint64_t WATCH_AFTER    = 400;
// Beat of an untagged timestamped frame that carries the end of TSecr
// (bytes 62 to 65), after the ACK field in beat 5
constexpr uint64_t TSECR_BEAT     = 8;

struct RegisterRead {
  uint64_t first_access = 0;  // the state of this cycle is returned
  uint32_t value        = 0;
};

}  // namespace

// =============================================================================
// Segment whose FCS has not arrived
// =============================================================================

// Order A is committed and the peer holds its ACK (delayed ACK). The peer
// then sends a 1,400-byte segment that acknowledges A and carries a TSval
// far above ts_recent, so every effect of the segment can be told from the
// values before it. Orders are requested every 20 cycles and SND_UNA is read
// back to back from before the segment's /S/ to well after its last FCS
// byte. Until that byte has arrived the segment must move nothing: no engine
// frame whose ACK and TSecr beats have left by that cycle carries its TSval
// as TSecr or its end as ACK, and no SND_UNA read returns A's end.
TB_TEST(rx_fcs_pending_moves_nothing) {
  TcpEnv t(env);
  t.enable_orders();
  t.header_slack_cycles = RX_LOAD_LAG_CYCLES;
  t.start();
  const int s = SESSION;
  t.write_template(s, 0, order_template(64, 0x6E));
  SessionSetup setup  = order_setup(env, s);
  setup.offer_ts      = true;
  setup.peer.offer_ts = true;
  setup.peer.ack_every = 4;
  setup.peer.ack_delay = 20000;
  t.open(s, setup);
  t.run_until_quiet(20000, "open settled");
  PeerSession& peer = t.peer.session(s);

  // Order A, received by the peer and not yet acknowledged
  uint8_t  tag       = 1;
  uint32_t una_before = t.session_register(s, TMB_SREG_SND_UNA);
  t.submit_order(tag++, s, 0, env.cycle() + 1);
  env.wait_until([&] { return peer.rcv_nxt != una_before; }, 2000, "order A at the peer");
  uint32_t a_end = peer.rcv_nxt;
  env.step(20);
  env.check(t.session_register(s, TMB_SREG_SND_UNA) == una_before, "order A acknowledged before the segment");

  // The segment, with a TSval no earlier segment carried
  peer.config.ts_start += TSVAL_STEP;
  Bytes payload(PAYLOAD_BYTES, 0x3C);
  Bytes frame = t.peer.frame(s, peer.snd_nxt, FLAG_ACK | FLAG_PSH, payload);
  peer.config.ts_start -= TSVAL_STEP;
  tmb_tb::ParsedSegment parsed = tmb_tb::parse_segment(frame);
  if (!parsed.ok || !parsed.segment.options.ts_valid) env.fail("segment built without a timestamp");
  const uint32_t tsval   = parsed.segment.options.tsval;
  const uint32_t seg_end = parsed.segment.seq + uint32_t(PAYLOAD_BYTES);
  env.check(parsed.segment.ack == a_end, "segment does not acknowledge order A");

  tmb_tb::RxSent segment;
  bool           ended = false;
  auto           chained = t.on_rx_frame;
  t.on_rx_frame = [&](const tmb_tb::RxSent& sent) {
    if (chained) chained(sent);
    if (!ended && sent.bytes.size() >= PAYLOAD_BYTES) {
      segment = sent;
      ended = true;
    }
  };

  // SND_UNA read back to back; a session read has two wait states
  std::vector<RegisterRead> reads;
  bool                      reading = true;
  std::function<void()>     next_read = [&] {
    if (!reading) return;
    t.apb.post(false, TMB_SESS_BASE(s) + TMB_SREG_SND_UNA, 0, [&](const tmb_tb::ApbResult& r) {
      reads.push_back({r.cycle - 2, r.data});
      next_read();
    });
  };
  next_read();

  t.peer.record_sent(s, payload, env.cycle());
  t.inject(frame);
  uint64_t injected = env.cycle();
  while (!ended || env.cycle() < segment.end_cycle + WATCH_AFTER) {
    t.submit_order(tag++, s, 0, env.cycle() + 1);
    env.step(ORDER_SPACING);
    if (env.cycle() > injected + 5000) env.fail("segment never ended on XGMII RX");
  }
  reading = false;
  t.orders->drain(20000);

  // Nothing moved up to the last FCS byte
  const uint64_t fcs = segment.end_cycle;
  env.note("segment /S/ in %llu, last FCS byte in %llu, TSval %u", (unsigned long long)segment.start_cycle,
           (unsigned long long)fcs, tsval);
  unsigned early_frames = 0;
  unsigned watched      = 0;
  for (const EngineSegment& seen : t.segments) {
    if (seen.session != s || seen.cycle < segment.start_cycle || seen.cycle + TSECR_BEAT > fcs) continue;
    watched++;
    const Segment& f = seen.segment;
    bool ts_moved  = f.options.ts_valid && f.options.tsecr == tsval;
    bool ack_moved = (f.flags & FLAG_ACK) && seq_ge(f.ack, seg_end);
    if ((ts_moved || ack_moved) && early_frames++ < 4)
      env.error(text("frame with /S/ in %llu, %lld cycles before the segment's last FCS byte, carries its %s",
                     (unsigned long long)seen.cycle, (long long)(fcs - seen.cycle),
                     ts_moved ? "TSval as TSecr" : "end as ACK"));
  }
  unsigned early_reads = 0;
  unsigned read_count  = 0;
  for (const RegisterRead& read : reads) {
    if (read.first_access < segment.start_cycle || read.first_access > fcs) continue;
    read_count++;
    if (read.value != una_before && early_reads++ < 4)
      env.error(text("SND_UNA read 0x%08x in cycle %llu, before the segment's last FCS byte in %llu", read.value,
                     (unsigned long long)read.first_access, (unsigned long long)fcs));
  }
  env.check(watched >= 4, text("only %u engine frames started while the segment arrived", watched));
  env.check(read_count >= 8, text("only %u SND_UNA reads while the segment arrived", read_count));

  // And it has moved by the end
  bool acked = false;
  for (const RegisterRead& read : reads) acked = acked || (read.first_access > fcs && seq_ge(read.value, a_end));
  env.check(acked, "SND_UNA never showed the segment's acknowledgment");
  env.note("%u frames and %u SND_UNA reads while the segment arrived", watched, read_count);

  t.on_rx_frame = chained;
  t.run_until_quiet(100000, "orders acknowledged");
  t.final_checks(true);
}

// =============================================================================
// Effects of a segment on an idle receive path
// =============================================================================

namespace {

// Interface section 12.6, counted from F, the cycle of the last FCS byte
constexpr uint64_t ACK_NUMBER_OFFER = 16;  // first order offered with the new ACK
constexpr uint64_t TSECR_OFFER      = 24;  // first order offered with the new TSecr
constexpr uint64_t ACK_START        = 29;  // /S/ of the ACK requested at once
constexpr uint64_t ROUND_CYCLES     = 600;
constexpr size_t   SEGMENT_BYTES    = 100;

}  // namespace

// Every round sends one 100-byte peer segment of new data with a TSval above
// every earlier one, 600 cycles after the last round, and requests an order
// on the same idle session in cycle F + k, where F is the segment's last FCS
// byte and k runs from 6 to 30. The order is offered in F + k + 1, so its
// ACK field must be the segment's end exactly when k + 1 >= 16 + d, and its
// TSecr the segment's TSval exactly when k + 1 >= 24 + d (interface section
// 12.6). A round without an order sends a second segment 200 cycles after
// the first, so one of the two reaches DELACK.SEGS (2). The ACK it requests
// must start in F + 29 + d and carry its TSval as TSecr. Every
// frame has /S/ in lane 0, or in lane 4 with +start_lane=4. The frames are
// 170 bytes long (N mod 8 of 2), so d is 0 in lane 0 and 1 in lane 4.
TB_TEST(rx_effect_latency) {
  TcpEnv t(env);
  t.enable_orders();
  t.header_slack_cycles = 4096;
  t.start();
  const int s = 12;
  t.write_template(s, 0, order_template(64, 0x2B));
  SessionSetup setup   = order_setup(env, s);
  setup.offer_ts       = true;
  setup.peer.offer_ts  = true;
  setup.peer.ack_every = 1;
  t.open(s, setup);
  t.run_until_quiet(20000, "open settled");
  PeerSession& peer = t.peer.session(s);

  // Cycles from handing a frame of this size to the driver to its last FCS byte
  uint64_t ended = 0;
  int      ended_lane = 0;
  auto     chained = t.on_rx_frame;
  t.on_rx_frame = [&](const tmb_tb::RxSent& sent) {
    if (chained) chained(sent);
    ended      = sent.end_cycle;
    ended_lane = sent.start_lane;
  };

  tmb_tb::RxOptions lane;
  lane.start_lane = env.plusarg_int("start_lane", 0) == 4 ? 4 : 0;

  uint8_t  tag = 1;
  uint64_t inject_to_end = 0;
  unsigned wrong = 0;
  unsigned wrong_order = 0;
  unsigned segments = 0;
  unsigned ack_checks = 0;
  std::vector<int> ack_edge;
  std::vector<int> ts_edge;
  for (int k = 6; k <= 30; k++) {
    for (int with_order = 0; with_order < 2; with_order++) {
      env.step(ROUND_CYCLES);
      peer.config.ts_start += 1000;
      Bytes payload(SEGMENT_BYTES, uint8_t(0x50 + k));
      uint32_t old_end = peer.snd_nxt;
      uint32_t old_ts  = t.order_model->sessions[size_t(s)].ts_recent;
      Bytes    frame   = t.peer.frame(s, peer.snd_nxt, FLAG_ACK | FLAG_PSH, payload);
      tmb_tb::ParsedSegment parsed = tmb_tb::parse_segment(frame);
      uint32_t tsval = parsed.segment.options.tsval;
      // Without an order, two segments in a row, so one of them reaches
      // DELACK.SEGS
      uint64_t first_fcs   = 0;
      uint32_t first_tsval = 0;
      if (!with_order && inject_to_end != 0) {
        t.peer.record_sent(s, payload, env.cycle());
        first_fcs   = env.cycle() + inject_to_end;
        first_tsval = tsval;
        t.inject(frame, lane);
        segments++;
        env.step(200);
        peer.config.ts_start += 1000;
        old_end = peer.snd_nxt;
        frame   = t.peer.frame(s, peer.snd_nxt, FLAG_ACK | FLAG_PSH, payload);
        parsed  = tmb_tb::parse_segment(frame);
        tsval   = parsed.segment.options.tsval;
      }
      t.peer.record_sent(s, payload, env.cycle());
      uint64_t handed = env.cycle();
      ended = 0;
      t.inject(frame, lane);
      segments++;

      // Probe round: learn the driver's delay first
      if (inject_to_end == 0) {
        env.wait_until([&] { return ended != 0; }, 400, "segment on XGMII RX");
        inject_to_end = ended - handed;
        continue;
      }
      uint64_t fcs = handed + inject_to_end;
      size_t   index = 0;
      if (with_order) index = t.submit_order(tag++, s, 0, fcs + uint64_t(k));
      env.wait_until([&] { return ended != 0; }, 400, "segment on XGMII RX");
      if (ended != fcs) env.fail(text("segment ended in %llu, planned %llu", (unsigned long long)ended,
                                      (unsigned long long)fcs));
      if (ended_lane != lane.start_lane) env.fail(text("segment started in lane %d", ended_lane));
      uint64_t extra = uint64_t(rx_tail_cycles(frame.size() + 4, ended_lane));
      t.orders->drain(20000);
      env.step(100);

      if (with_order) {
        const tmb_tb::OrderRecord& record = t.orders->record(index);
        tmb_tb::ParsedSegment      seen   = tmb_tb::parse_segment(record.wire.payload_without_fcs());
        if (!record.wire_seen || !seen.ok || record.request_cycle != fcs + uint64_t(k)) {
          env.error(text("k %d: order requested in F%+lld, frame %s", k, (long long)(record.request_cycle - fcs),
                         record.wire_seen ? "not parsed" : "not seen"));
          continue;
        }
        const Segment& f        = seen.segment;
        uint64_t       offer    = record.request_cycle + 1 - fcs;
        bool           ack_new  = offer >= ACK_NUMBER_OFFER + extra;
        bool           ts_new   = offer >= TSECR_OFFER + extra;
        uint32_t       want_ack = ack_new ? old_end + uint32_t(SEGMENT_BYTES) : old_end;
        uint32_t       want_ts  = ts_new ? tsval : old_ts;
        if (f.ack == old_end + uint32_t(SEGMENT_BYTES)) ack_edge.push_back(k);
        if (f.options.tsecr == tsval) ts_edge.push_back(k);
        if ((f.ack != want_ack || f.options.tsecr != want_ts) && wrong_order++ < 8)
          env.error(text("order offered in F+%llu (d %llu): ACK %s, TSecr %s; expected ACK %s, TSecr %s",
                         (unsigned long long)offer, (unsigned long long)extra,
                         f.ack == want_ack ? "as expected" : "wrong", f.options.tsecr == want_ts ? "as expected" : "wrong",
                         ack_new ? "new" : "old", ts_new ? "new" : "old"));
      } else {
        // An ACK within 100 cycles of a segment was requested at once by it
        bool any = false;
        for (int which = 0; which < 2; which++) {
          uint64_t at = which == 0 ? first_fcs : fcs;
          // Picked after the segment's entry, with its TSval (interface
          // section 10.3.1)
          uint32_t ts = which == 0 ? first_tsval : tsval;
          const EngineSegment* ack = nullptr;
          for (const EngineSegment& e : t.segments)
            if (e.session == s && e.cycle > at && e.cycle <= at + 100 && e.segment.payload.empty() && !ack) ack = &e;
          if (!ack) continue;
          any = true;
          ack_checks++;
          if (ack->cycle != at + ACK_START + extra && wrong++ < 8)
            env.error(text("ACK requested at once by a segment started in F%+lld, expected F+%llu",
                           (long long)(ack->cycle - at), (unsigned long long)(ACK_START + extra)));
          if (ack->segment.options.tsecr != ts && wrong++ < 8)
            env.error(text("ACK in F%+lld carries TSecr %u, the TSval of the segment that requested it is %u",
                           (long long)(ack->cycle - at), ack->segment.options.tsecr, ts));
        }
        if (!any && wrong++ < 8) env.error(text("k %d: neither of two segments in a row got an ACK at once", k));
      }
    }
  }
  t.on_rx_frame = chained;
  env.check(ack_checks >= 8, text("only %u immediate ACKs timed", ack_checks));
  env.note("%u segments, new ACK number from k = %d, new TSecr from k = %d, %u immediate ACKs timed", segments,
           ack_edge.empty() ? -1 : ack_edge.front(), ts_edge.empty() ? -1 : ts_edge.front(), ack_checks);
  t.run_until_quiet(100000, "orders acknowledged");
  t.final_checks(true);
}

// =============================================================================
// Effects of segments queued behind stored segments
// =============================================================================

namespace {

constexpr int      LOAD_FILLER_BASE   = 20;
constexpr int      LOAD_STORED        = 8;  // every reorder slot
constexpr uint32_t LOAD_PIECE_BYTES   = 16;
constexpr int      LOAD_PROBES        = 8;
constexpr int      LOAD_PROBE_BASE    = 30;
constexpr int      LOAD_BURST_GAP     = 5;  // lanes from /T/ to /S/
constexpr int      LOAD_TEMPLATE      = 16;
constexpr size_t   LOAD_FOLLOW_BYTES  = 4;
constexpr uint64_t LOAD_QUIET_CYCLES  = 16;  // past E_j of a last set-aside segment

// Interface section 12.6: the first request that sees the credits on an
// idle path, and the latest cycles. An order requested in cycle q with no
// other order frame in the unit is offered in q + 1 (section 6.5).
constexpr uint64_t LOAD_CREDIT_FIRST  = 25;  // F + 25 + d
constexpr uint64_t LOAD_OWN_LATEST    = 1;   // E_j + 1
constexpr uint64_t LOAD_ACK_LATEST    = 1;   // D_j + 1
constexpr uint64_t LOAD_TSECR_LATEST  = 14;  // T_j + 14
constexpr uint64_t LOAD_CREDIT_LATEST = 15;  // T_j + 15

enum class LoadProbe { CREDIT, ACK, TSECR, OWN_ACK, KINDS };

// Stored segments before the burst, and what follows the fills
//   ONE_FILL      one session's fill, then the probe sessions
//   SAME_SESSION  as ONE_FILL with a segment of the fill's session at the
//                 final R right behind the fill
//   SECOND_FILL   two sessions' fills, 6 and 2 stored segments
//   LAST_ASIDE    as SAME_SESSION, with the probe sessions held back until
//                 the bound of the segment behind the fill is past
enum class LoadShape { ONE_FILL, SAME_SESSION, SECOND_FILL, LAST_ASIDE };

struct LoadFiller {
  int session;
  int stored;
};

// One session segment on XGMII RX, numbered j in the order of its F
struct LoadSegment {
  uint64_t    F           = 0;
  int         d           = 0;
  int         lane        = 0;
  size_t      bytes       = 0;
  int         session     = -1;
  size_t      held_before = 0;
  bool        has_ts      = false;
  uint32_t    tsval       = 0;
  uint32_t    own_rcv_nxt = 0;  // R after its own bytes
  uint32_t    rcv_nxt     = 0;  // final R after the segment
  size_t      index       = 0;  // j in the rule
  bool        final       = false;
  RxLoadBound bound;             // once final
  int         burst       = -1;  // index in the burst, -1 for other segments
};

struct LoadCheck {
  LoadProbe kind;
  int       burst;
  size_t    record;
  uint64_t  planned;
  bool      expect_new;
  uint32_t  value;  // R or TSval of the segment
};

class LoadBench {
 public:
  explicit LoadBench(TbEnv& environment) : env(environment), t(environment) {}
  ~LoadBench() {
    if (hook_) env.remove_hook(hook_);
  }

  TbEnv&                   env;
  TcpEnv                   t;
  RxLoadRule               rule;
  std::vector<LoadSegment> segments;
  std::vector<LoadCheck>   checks;
  uint8_t                  tag = 1;
  unsigned                 failed = 0;
  unsigned                 checked[int(LoadProbe::KINDS)] = {0, 0, 0, 0};
  uint64_t                 deepest = 0;  // largest E_j - (F_j + 15 + d_j)
  unsigned                 lane4_short = 0;
  unsigned                 from_queue = 0;  // bounds above F_j + 15 + d_j
  unsigned                 moved = 0;       // requests moved off a shared cycle
  unsigned                 stored_sent = 0;  // segments beyond a hole, for tshark
  unsigned                 holes_sent  = 0;

  void start(int fillers);
  void round(LoadShape shape, LoadProbe kind, int target);
  int  burst_size(LoadShape shape) const { return int(burst_for(shape).size()); }

 private:
  void    track(const tmb_tb::RxSent& sent);
  void    settle();
  void    finish(LoadSegment& segment);
  Bytes   burst_frame(int s, const Bytes& payload);
  void    place(const LoadSegment& segment, LoadProbe what, uint64_t cycle, bool expect_new, uint32_t value);
  void    plan_first(const LoadSegment& segment);
  void    plan(LoadSegment& segment);
  void    judge();
  std::vector<LoadFiller> fillers_for(LoadShape shape) const;
  std::vector<int>        burst_for(LoadShape shape) const;
  int     hook_    = 0;
  size_t  settled_ = 0;
  size_t  open_    = 0;  // first segment whose bound is not final
  int     rounds_  = 0;
  std::vector<int>    burst_;        // session of each burst segment
  int                 first_probe_ = 0;
  std::vector<size_t> burst_index_;  // segments of the burst in this round
  std::map<int, Bytes> filler_data_;
  LoadProbe kind_   = LoadProbe::ACK;
  int       target_ = 0;
  std::set<uint64_t> requests_;
};

std::vector<LoadFiller> LoadBench::fillers_for(LoadShape shape) const {
  if (shape == LoadShape::SECOND_FILL) return {{LOAD_FILLER_BASE, 6}, {LOAD_FILLER_BASE + 1, LOAD_STORED - 6}};
  return {{LOAD_FILLER_BASE, LOAD_STORED}};
}

std::vector<int> LoadBench::burst_for(LoadShape shape) const {
  std::vector<int> burst;
  for (const LoadFiller& filler : fillers_for(shape)) burst.push_back(filler.session);
  if (shape == LoadShape::SAME_SESSION || shape == LoadShape::LAST_ASIDE) burst.push_back(LOAD_FILLER_BASE);
  for (int p = 0; p < LOAD_PROBES; p++) burst.push_back(LOAD_PROBE_BASE + p);
  return burst;
}

void LoadBench::start(int fillers) {
  t.enable_orders();
  t.start();
  std::vector<int> sessions;
  for (int f = 0; f < fillers; f++) sessions.push_back(LOAD_FILLER_BASE + f);
  for (int p = 0; p < LOAD_PROBES; p++) sessions.push_back(LOAD_PROBE_BASE + p);
  for (size_t i = 0; i < sessions.size(); i++) {
    int s = sessions[i];
    t.write_template(s, 0, order_template(LOAD_TEMPLATE, uint8_t(0x40 + i)));
    SessionSetup setup  = order_setup(env, s);
    setup.offer_ts      = true;
    setup.peer.offer_ts = true;
    t.open(s, setup);
  }
  t.orders->header_slack    = [](int, uint64_t, uint32_t, uint32_t, bool) { return true; };
  t.orders->admission_slack = [](const tmb_tb::OrderRecord&, uint8_t) { return true; };
  t.check_acks              = false;
  t.run_until_quiet(20000, "opens settled");

  auto chained  = t.on_rx_frame;
  t.on_rx_frame = [this, chained](const tmb_tb::RxSent& sent) {
    if (chained) chained(sent);
    track(sent);
  };
  hook_ = env.on_sample([this] { settle(); });
}

// Every session segment that reaches XGMII RX intact is numbered, whether
// or not the test sent it (a segment dropped at ingress only raises later
// bounds)
void LoadBench::track(const tmb_tb::RxSent& sent) {
  tmb_tb::ParsedSegment parsed;
  int                   s = t.rx_session(sent, parsed);
  if (s < 0) return;
  const Segment& f = parsed.segment;
  LoadSegment segment;
  segment.F           = sent.end_cycle;
  segment.lane        = sent.start_lane;
  segment.bytes       = sent.bytes.size();
  segment.d           = rx_tail_cycles(sent.bytes.size(), sent.start_lane);
  segment.session     = s;
  segment.held_before = t.model.is_open(s) ? t.model.session(s).held.size() : 0;
  segment.has_ts      = f.options.ts_valid;
  segment.tsval       = f.options.tsval;
  // R after the segment's own bytes; the burst's windows are never reached
  uint32_t before     = t.model.is_open(s) ? t.model.session(s).rcv_nxt : 0;
  uint32_t end        = f.seq + uint32_t(f.payload.size());
  segment.own_rcv_nxt = seq_le(f.seq, before) && seq_gt(end, before) ? end : before;
  segments.push_back(segment);
}

// In the cycle of the last FCS byte, after the model took the segment. A
// bound can need segments that end later, so the requests of a segment are
// placed once its bound is final.
void LoadBench::settle() {
  for (size_t j = settled_; j < segments.size(); j++) {
    LoadSegment& segment = segments[j];
    settled_ = j + 1;
    int    s     = segment.session;
    size_t after = t.model.is_open(s) ? t.model.session(s).held.size() : 0;
    int    c     = segment.held_before > after ? int(segment.held_before - after) : 0;
    segment.rcv_nxt = t.model.is_open(s) ? t.model.session(s).rcv_nxt : 0;
    segment.index   = rule.add(segment.F, segment.d, s, c);
    for (size_t b = 0; b < burst_index_.size(); b++)
      if (burst_index_[b] == size_t(~0ull) && s == burst_[b]) {
        burst_index_[b] = j;
        segment.burst   = int(b);
        if (segment.lane == 4 && rx_tail_cycles(segment.bytes, 0) == 0) lane4_short++;
        plan_first(segment);
        break;
      }
  }
  rule.advance(env.cycle());
  for (size_t j = open_; j < segments.size(); j++)
    if (!segments[j].final && rule.final(segments[j].index)) finish(segments[j]);
  while (open_ < segments.size() && segments[open_].final) open_++;
}

void LoadBench::finish(LoadSegment& segment) {
  segment.final            = true;
  segment.bound            = rule.bound(segment.index);
  const RxLoadBound& bound = segment.bound;
  if (bound.E > bound.own()) from_queue++;
  deepest = std::max(deepest, bound.E - bound.own());
  if (segment.burst < 0) return;
  if (kind_ == LoadProbe::CREDIT && target_ == 0)
    env.note("burst segment %d: session %d, F %llu, /S/ lane %d, N %zu, d %d, c %d, Z %llu over %u, "
             "E %llu (F + 15 + d + %llu), G %llu, D %llu, X %llu, T %llu, final in %llu",
             segment.burst, segment.session, (unsigned long long)segment.F, segment.lane, segment.bytes, segment.d,
             bound.c, (unsigned long long)bound.Z, bound.ahead, (unsigned long long)bound.E,
             (unsigned long long)(bound.E - bound.own()),
             (unsigned long long)bound.G, (unsigned long long)bound.D, (unsigned long long)bound.X,
             (unsigned long long)bound.T, (unsigned long long)env.cycle());
  plan(segment);
}

Bytes LoadBench::burst_frame(int s, const Bytes& payload) {
  PeerSession& peer = t.peer.session(s);
  peer.config.ts_start += 1000;
  Bytes frame = t.peer.frame(s, peer.snd_nxt, FLAG_ACK | FLAG_PSH, payload);
  t.peer.record_sent(s, payload, env.cycle());
  return frame;
}

// One probe request. A request sampled in this cycle is driven from the
// next, and two requests can't share a cycle: one that must see the old
// value moves earlier and one that must see the new value later.
void LoadBench::place(const LoadSegment& segment, LoadProbe what, uint64_t cycle, bool expect_new, uint32_t value) {
  int b = segment.burst;
  int s = segment.session;
  if (cycle <= env.cycle()) {
    env.error(text("burst segment %d (session %d, F %llu): bound final in %llu, after its request cycle %llu", b, s,
                   (unsigned long long)segment.F, (unsigned long long)env.cycle(), (unsigned long long)cycle));
    failed++;
    return;
  }
  while (requests_.count(cycle)) {
    cycle = expect_new ? cycle + 1 : cycle - 1;
    moved++;
  }
  requests_.insert(cycle);
  LoadCheck check;
  check.kind       = what;
  check.burst      = b;
  check.planned    = cycle;
  check.expect_new = expect_new;
  check.value      = value;
  check.record     = t.submit_order(tag++, s, 0, cycle);
  checks.push_back(check);
}

// The credit request in F + 24 + d needs only F and d, so it is placed
// when the segment is numbered
void LoadBench::plan_first(const LoadSegment& segment) {
  int probe = segment.burst - first_probe_;
  if (kind_ == LoadProbe::CREDIT && probe >= 0 && probe % 2 == target_)
    place(segment, LoadProbe::CREDIT, segment.F + LOAD_CREDIT_FIRST + uint64_t(segment.d) - 1, false, 0);
}

// Requests placed on the latest cycles of interface section 12.6, from the
// segment's own bound
void LoadBench::plan(LoadSegment& segment) {
  int                b     = segment.burst;
  const RxLoadBound& bound = segment.bound;
  int                probe = b - first_probe_;
  if (kind_ == LoadProbe::CREDIT && probe >= 0 && probe % 2 == target_)
    place(segment, LoadProbe::CREDIT, bound.T + LOAD_CREDIT_LATEST - 1, true, 0);
  if (kind_ == LoadProbe::ACK && b == target_) {
    if (bound.c > 0) place(segment, LoadProbe::OWN_ACK, bound.E + LOAD_OWN_LATEST - 1, true, segment.own_rcv_nxt);
    place(segment, LoadProbe::ACK, bound.D + LOAD_ACK_LATEST - 1, true, segment.rcv_nxt);
  }
  if (kind_ == LoadProbe::TSECR && b == target_)
    place(segment, LoadProbe::TSECR, bound.T + LOAD_TSECR_LATEST - 1, true, segment.tsval);
}

// One burst: the fillers connect their stored segments, and the other
// segments queue behind them
void LoadBench::round(LoadShape shape, LoadProbe kind, int target) {
  kind_   = kind;
  target_ = target;
  requests_.clear();
  std::vector<LoadFiller> fillers = fillers_for(shape);
  burst_       = burst_for(shape);
  first_probe_ = int(burst_.size()) - LOAD_PROBES;

  // Zero windows, so that the burst's segments raise the credit
  if (kind == LoadProbe::CREDIT) {
    for (int p = 0; p < LOAD_PROBES; p++) t.peer.set_window(LOAD_PROBE_BASE + p, 0, true);
    t.run_until_quiet(20000, "zero windows taken");
    for (int p = 0; p < LOAD_PROBES; p++) t.peer.set_window(LOAD_PROBE_BASE + p, 65535, false);
  }

  // Stored segments beyond a hole of one piece. The data is not booked
  // with the peer yet, so their duplicate ACKs start no resend.
  for (const LoadFiller& filler : fillers) {
    int          s    = filler.session;
    PeerSession& peer = t.peer.session(s);
    Bytes        data(size_t(filler.stored + 1) * LOAD_PIECE_BYTES);
    for (size_t i = 0; i < data.size(); i++) data[i] = uint8_t(env.random(0, 255));
    filler_data_[s] = data;
    for (int piece = filler.stored; piece >= 1; piece--) {
      peer.config.ts_start += 1000;
      Bytes payload(data.begin() + piece * LOAD_PIECE_BYTES, data.begin() + (piece + 1) * LOAD_PIECE_BYTES);
      t.inject(t.peer.frame(s, peer.snd_nxt + uint32_t(piece) * LOAD_PIECE_BYTES, FLAG_ACK | FLAG_PSH, payload));
    }
  }
  env.step(600);
  for (const LoadFiller& filler : fillers)
    env.check(t.model.session(filler.session).held.size() == size_t(filler.stored),
              "stored segments of a filler session not held by the model");

  // The burst, packed with short gaps so that /S/ falls in both lanes
  tmb_tb::RxOptions packed;
  packed.min_gap = LOAD_BURST_GAP;
  packed.deficit = false;
  std::vector<Bytes> frames;
  for (const LoadFiller& filler : fillers) {
    int          s    = filler.session;
    PeerSession& peer = t.peer.session(s);
    const Bytes& data = filler_data_[s];
    peer.config.ts_start += 1000;
    frames.push_back(t.peer.frame(s, peer.snd_nxt, FLAG_ACK | FLAG_PSH,
                                  Bytes(data.begin(), data.begin() + LOAD_PIECE_BYTES)));
    t.peer.record_sent(s, data, env.cycle());
  }
  // New bytes at the final R, sent while the fill's removal runs
  if (shape == LoadShape::SAME_SESSION || shape == LoadShape::LAST_ASIDE)
    frames.push_back(burst_frame(LOAD_FILLER_BASE, Bytes(LOAD_FOLLOW_BYTES, uint8_t(0x88))));
  burst_index_.assign(burst_.size(), size_t(~0ull));
  for (const Bytes& frame : frames) t.inject(frame, packed);

  // With nothing behind it, the segment that follows the fill gets its
  // bound from X_q(j) + 4 alone
  if (shape == LoadShape::LAST_ASIDE) {
    size_t follow = fillers.size();
    env.wait_until([&] { return burst_index_[follow] != size_t(~0ull) && segments[burst_index_[follow]].final; },
                   4000, "bound of the segment behind the fill final");
    uint64_t quiet = segments[burst_index_[follow]].bound.E + LOAD_QUIET_CYCLES;
    if (env.cycle() < quiet) env.step(quiet - env.cycle());
  }

  // 71 to 78 bytes with FCS, so N mod 8 takes every value. Odd probes
  // start in lane 4, so that lengths with N mod 8 of 1 to 4 meet that lane.
  for (int p = 0; p < LOAD_PROBES; p++) {
    tmb_tb::RxOptions options = packed;
    if (p % 2 == 1) options.start_lane = 4;
    t.inject(burst_frame(LOAD_PROBE_BASE + p, Bytes(size_t(1 + p), uint8_t(0x90 + p))), options);
  }
  for (const LoadFiller& filler : fillers) stored_sent += unsigned(filler.stored);
  holes_sent += unsigned(fillers.size());
  env.wait_until([&] { return std::none_of(burst_index_.begin(), burst_index_.end(), [](size_t i) { return i == size_t(~0ull); }); },
                 4000, "burst on XGMII RX");
  env.wait_until([&] { return std::all_of(burst_index_.begin(), burst_index_.end(), [&](size_t i) { return segments[i].final; }); },
                 4000, "bounds of the burst final");
  t.orders->drain(20000);
  judge();
  t.run_until_quiet(100000, "burst acknowledged");
  checks.clear();
  rounds_++;
}

void LoadBench::judge() {
  static const char* const names[int(LoadProbe::KINDS)] = {"credit", "ACK", "TSecr", "own-bytes ACK"};
  unsigned failed_before = failed;
  for (const LoadCheck& check : checks) {
    const tmb_tb::OrderRecord& record  = t.orders->record(check.record);
    const LoadSegment&         segment = segments[burst_index_[size_t(check.burst)]];
    const RxLoadBound&         bound   = segment.bound;
    std::string where = text("burst segment %d (session %d, F %llu, d %d, c %d, E %llu, G %llu, D %llu, X %llu, "
                             "T %llu), %s request in %llu: ",
                             check.burst, segment.session, (unsigned long long)segment.F, segment.d, bound.c,
                             (unsigned long long)bound.E, (unsigned long long)bound.G, (unsigned long long)bound.D,
                             (unsigned long long)bound.X, (unsigned long long)bound.T, names[int(check.kind)],
                             (unsigned long long)check.planned);
    if (record.request_cycle != check.planned) {
      env.error(where + text("request moved to %llu", (unsigned long long)record.request_cycle));
      failed++;
      continue;
    }
    checked[int(check.kind)]++;
    if (check.kind == LoadProbe::CREDIT) {
      uint8_t want = check.expect_new ? tmb_tb::ADM_ACCEPTED : tmb_tb::ADM_WINDOW;
      if (record.admission != want && failed++ < 8)
        env.error(where + text("admission %u, expected %u", record.admission, want));
      continue;
    }
    if (record.admission != tmb_tb::ADM_ACCEPTED || !record.wire_seen) {
      env.error(where + text("order not sent (admission %u)", record.admission));
      failed++;
      continue;
    }
    Bytes                 body(record.wire.bytes.begin(), record.wire.bytes.end() - 4);
    tmb_tb::ParsedSegment parsed = tmb_tb::parse_segment(body);
    if (!parsed.ok || !parsed.segment.options.ts_valid) {
      env.error(where + "order frame not parsed");
      failed++;
      continue;
    }
    uint32_t seen = check.kind == LoadProbe::TSECR ? parsed.segment.options.tsecr : parsed.segment.ack;
    if (seq_lt(seen, check.value) && failed++ < 8)
      env.error(where + text("order offered in %llu carries %s %u, the segment's is %u",
                             (unsigned long long)(record.request_cycle + 1),
                             check.kind == LoadProbe::TSECR ? "TSecr" : "ACK", seen, check.value));
  }

  // The bounds of the whole burst, for the case
  if (failed == failed_before) return;
  for (size_t b = 0; b < burst_index_.size(); b++) {
    const LoadSegment& segment = segments[burst_index_[b]];
    const RxLoadBound& bound   = segment.bound;
    env.note("  burst segment %zu: session %d, F %llu, d %d, c %d, L %llu, P %llu%s, Z %llu over %u, E %llu, W %llu, "
             "G %llu, D %llu, X %llu, T %llu", b, segment.session, (unsigned long long)segment.F, segment.d, bound.c,
             (unsigned long long)bound.L, (unsigned long long)bound.P, bound.lock ? " (lock)" : "",
             (unsigned long long)bound.Z, bound.ahead, (unsigned long long)bound.E, (unsigned long long)bound.W,
             (unsigned long long)bound.G, (unsigned long long)bound.D, (unsigned long long)bound.X,
             (unsigned long long)bound.T);
  }
}

// Run of a load test: credit rounds for the even and then the odd probe
// sessions, so that accepted orders do not queue for contexts, then one ACK
// and one TSecr round for each burst segment
void run_load(LoadBench& bench, LoadShape shape) {
  bench.round(shape, LoadProbe::CREDIT, 0);
  bench.round(shape, LoadProbe::CREDIT, 1);
  for (int target = 0; target < bench.burst_size(shape); target++) {
    bench.round(shape, LoadProbe::ACK, target);
    bench.round(shape, LoadProbe::TSECR, target);
  }
}

void finish_load(TbEnv& env, LoadBench& bench, unsigned bursts, unsigned burst_segments, unsigned filled) {
  env.note("%zu session segments, %u bounds above F_j + 15 + d_j, largest E_j - (F_j + 15 + d_j) %llu cycles, "
           "%u burst segments in lane 4 with N mod 8 of 1 to 4",
           bench.segments.size(), bench.from_queue, (unsigned long long)bench.deepest, bench.lane4_short);
  env.note("terms of interface section 12.6: %s", bench.rule.report().c_str());
  env.note("checked: %u credit, %u ACK, %u own-bytes ACK and %u TSecr probes, %u moved off a shared cycle, %u failed",
           bench.checked[int(LoadProbe::CREDIT)], bench.checked[int(LoadProbe::ACK)],
           bench.checked[int(LoadProbe::OWN_ACK)], bench.checked[int(LoadProbe::TSECR)], bench.moved, bench.failed);
  env.check(bench.checked[int(LoadProbe::CREDIT)] == 2 * LOAD_PROBES * bursts &&
                bench.checked[int(LoadProbe::ACK)] == burst_segments &&
                bench.checked[int(LoadProbe::OWN_ACK)] == filled &&
                bench.checked[int(LoadProbe::TSECR)] == burst_segments,
            "not every probe was placed on its cycle");
  env.check(bench.lane4_short > 0, "no burst segment in lane 4 with N mod 8 of 1 to 4");
  env.check(bench.failed == 0, text("%u probes against the bounds of interface section 12.6", bench.failed));
  // Each segment beyond a hole is out of order, and each hole a lost segment
  bench.t.pcap_rx.allow("tcp.analysis.out_of_order", bench.stored_sent);
  bench.t.pcap_rx.allow("tcp.analysis.lost_segment", bench.holes_sent);
  bench.t.final_checks(true);
}

}  // namespace

// One session holds eight stored segments, so the eight reorder slots are
// full. A burst then sends, with gaps of 5 lanes, the segment that fills its
// hole and eight segments of eight further sessions, each with new data and
// a new TSval. The segments are numbered with every other session segment
// on XGMII RX, and the bounds of interface section 12.6 are computed from
// their F, d and the stored segments c that each removes (from the model).
// In the first two rounds the eight sessions have zero windows that their
// segments open: a request in F + 24 + d must be refused with WINDOW and one
// in T_j + 15 accepted, for half of the sessions in each round. In each
// further round one segment of the burst is probed by orders offered in
// D_j + 1, which must carry the final R as ACK, and for the fill in E_j + 1,
// which must carry R after its own bytes, or by one offered in T_j + 14,
// which must carry the segment's TSval as TSecr.
TB_TEST(rx_effect_load) {
  LoadBench bench(env);
  bench.start(1);
  run_load(bench, LoadShape::ONE_FILL);
  finish_load(env, bench, 1, unsigned(bench.burst_size(LoadShape::ONE_FILL)), 1);
}

// As rx_effect_load with three bursts of other shapes, so that the terms
// of the drain sequencer set the bounds. In the first, a segment with new
// bytes at the final R of the filled session follows its fill, so it is set
// aside while the eight stored segments are removed and taken again after
// the removal's event and after the probe descriptors that go ahead of it
// (Z_jk + 8), and the probe segments behind it that are taken later wait
// for it (E_i + 7 of P"_j). In the second, two sessions hold six and two
// stored segments and their fills follow each other, so the second removal
// waits for the first (M_j + 1 in G_j). The third is the first with the
// probe segments sent only once the bound of the segment behind the fill
// has passed, so that this bound is X_q(j) + 4. Segments behind a removal's
// transfer carry the lock term (M_j + 7). The log gives how often each term
// set a bound alone and by how much.
TB_TEST(rx_effect_load_drains) {
  LoadBench bench(env);
  bench.start(2);
  run_load(bench, LoadShape::SAME_SESSION);
  run_load(bench, LoadShape::SECOND_FILL);
  run_load(bench, LoadShape::LAST_ASIDE);
  const RxLoadRule::Lead* leads = bench.rule.leads;
  env.check(leads[RxLoadRule::SAME_SESSION].alone > 0, "no bound set by X_q(j) + 4");
  env.check(leads[RxLoadRule::READY_ASIDE].alone > 0, "no bound set by E_i + 7 of P\"_j");
  env.check(leads[RxLoadRule::RXD_AHEAD].alone > 0, "no bound set by Z_jk + 8 of E_j");
  env.check(leads[RxLoadRule::HAND_OFF].alone > 0, "no G_j set by M_j + 1");
  env.check(leads[RxLoadRule::PREVIOUS].alone > 0, "no bound set by P_(j-1) + 7");
  env.check(leads[RxLoadRule::LOCK].alone > 0, "no bound set by the lock term M_j + 7");
  finish_load(env, bench, 3,
              unsigned(bench.burst_size(LoadShape::SAME_SESSION) + bench.burst_size(LoadShape::SECOND_FILL) +
                       bench.burst_size(LoadShape::LAST_ASIDE)),
              4);
}

}  // namespace tmb_tcp_tb
