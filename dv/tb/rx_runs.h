// =============================================================================
// rx_runs.h : rxp runs, stored segments and ACKs of receive tests
// =============================================================================

#pragma once

#include <algorithm>
#include <array>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "tcp_env.h"

namespace tmb_tcp_tb {

// =============================================================================
// Runs on rxp
// =============================================================================

// Stream offset of every tlast per session, and beats that break the run
// rules of interface section 12.5.4
class RunEnds {
 public:
  explicit RunEnds(TcpEnv& t) : t_(t) {
    auto chained  = t.rxp.on_beat;
    t.rxp.on_beat = [this, chained](const tmb_tb::AxisBeat& beat) {
      if (chained) chained(beat);
      seen(beat);
    };
  }

  std::map<int, std::vector<size_t>> ends;

  // tlast positions of session s against the model's runs
  void check(int s) { check(s, t_.model.session(s).run_ends); }

  void check(int s, const std::vector<size_t>& want) {
    const std::vector<size_t>& got = ends[s];
    if (got == want) return;
    size_t i = 0;
    while (i < got.size() && i < want.size() && got[i] == want[i]) i++;
    t_.env.error(tmb_tb::text("session %d: rxp run %zu ends at stream byte %s, expected %s (%zu runs seen, %zu "
                              "expected)",
                              s, i, i < got.size() ? std::to_string(got[i]).c_str() : "none",
                              i < want.size() ? std::to_string(want[i]).c_str() : "none", got.size(), want.size()));
  }

  // Session s closed during its stream: rxp carried a prefix of `stream`
  // that stops at one of the run ends `stream_ends`, with tlast at each of
  // them up to there. Returns the index of that run end, -1 for no byte and
  // -2 for a prefix that stops elsewhere.
  int check_prefix(int s, const Bytes& stream, const std::vector<size_t>& stream_ends, const std::string& where,
                   const char* name) {
    const Bytes& got    = t_.delivered(s);
    bool         prefix = got.size() <= stream.size() && std::equal(got.begin(), got.end(), stream.begin());
    int          slots  = got.empty() ? -1 : -2;
    for (size_t k = 0; k < stream_ends.size(); k++)
      if (got.size() == stream_ends[k]) slots = int(k);
    if (!prefix || slots == -2)
      t_.env.error(where + tmb_tb::text(": rxp carried %zu bytes of %s, not its stream up to a run end", got.size(),
                                        name));
    std::vector<size_t> want;
    for (size_t k = 0; k < stream_ends.size() && int(k) <= slots; k++) want.push_back(stream_ends[k]);
    check(s, want);
    return slots;
  }

  void check_beats() {
    t_.env.check(mixed_ == 0, tmb_tb::text("rxp: %u beats with a tuser other than their run's", mixed_));
    t_.env.check(short_ == 0, tmb_tb::text("rxp: %u beats without tlast and with tkeep not all ones", short_));
  }

 private:
  void seen(const tmb_tb::AxisBeat& beat) {
    int s = int(beat.user);
    if (run_ >= 0 && s != run_) mixed_++;
    if (beat.last) {
      ends[s].push_back(t_.delivered(s).size());
      run_ = -1;
      return;
    }
    if (beat.keep != 0xFF) short_++;
    if (run_ < 0) run_ = s;
  }

  TcpEnv&  t_;
  int      run_   = -1;
  unsigned mixed_ = 0;  // tuser differs from the run's first beat
  unsigned short_ = 0;  // tkeep not all ones without tlast
};

// =============================================================================
// Stored segments
// =============================================================================

// Stored segments above a hole: the bytes of the hole and of each piece
struct HoleLayout {
  uint32_t           base = 0;  // R before the hole
  Bytes              hole;
  std::vector<Bytes> pieces;
  Bytes stream() const {
    Bytes all = hole;
    for (const Bytes& piece : pieces) all.insert(all.end(), piece.begin(), piece.end());
    return all;
  }
  uint32_t end() const { return base + uint32_t(stream().size()); }
  // Sequence number of piece i
  uint32_t at(size_t i) const {
    uint32_t seq = base + uint32_t(hole.size());
    for (size_t j = 0; j < i; j++) seq += uint32_t(pieces[j].size());
    return seq;
  }
};

inline Bytes random_bytes(tmb_tb::TbEnv& env, size_t length) {
  Bytes data(length);
  for (uint8_t& byte : data) byte = uint8_t(env.random(0, 255));
  return data;
}

// Frames of a list merged in a random order that keeps each list's order
inline std::vector<Bytes> merge(tmb_tb::TbEnv& env, std::vector<std::vector<Bytes>> lists) {
  std::vector<Bytes>  out;
  std::vector<size_t> next(lists.size(), 0);
  for (;;) {
    std::vector<size_t> open;
    for (size_t i = 0; i < lists.size(); i++)
      if (next[i] < lists[i].size()) open.push_back(i);
    if (open.empty()) break;
    size_t i = open[size_t(env.random(0, open.size() - 1))];
    out.push_back(lists[i][next[i]++]);
  }
  return out;
}

// Pieces above the hole sent in a random order, not yet booked with the
// peer, so that their duplicate ACKs start no resend
inline HoleLayout store_pieces(TcpEnv& t, int s, size_t hole, int count, size_t low, size_t high) {
  tmb_tb::TbEnv& env = t.env;
  HoleLayout     layout;
  layout.base = t.peer.session(s).snd_max;
  layout.hole = random_bytes(env, hole);
  for (int i = 0; i < count; i++) layout.pieces.push_back(random_bytes(env, size_t(env.random(low, high))));
  std::vector<size_t> order;
  for (size_t i = 0; i < size_t(count); i++) order.push_back(i);
  std::shuffle(order.begin(), order.end(), env.rng());
  for (size_t i : order) t.inject(t.peer.frame(s, layout.at(i), FLAG_ACK | FLAG_PSH, layout.pieces[i]));
  return layout;
}

// Records in `end` the last FCS byte of `frame` on XGMII RX; returns the
// callback to put back
inline std::function<void(const tmb_tb::RxSent&)> watch_frame_end(TcpEnv& t, const Bytes& frame, uint64_t& end) {
  auto chained  = t.on_rx_frame;
  t.on_rx_frame = [chained, frame, &end](const tmb_tb::RxSent& sent) {
    if (chained) chained(sent);
    if (!end && sent.bytes.size() == frame.size() + 4 && std::equal(frame.begin(), frame.end(), sent.bytes.begin()))
      end = sent.end_cycle;
  };
  return chained;
}

// =============================================================================
// Ingress room
// =============================================================================

// Ingress room of interface section 12.3.3 for a burst with rxp stalled
// throughout, kept below both drop limits so that every payload descriptor
// may still wait at its end
constexpr int      INGRESS_PAYLOADS_MOST = 30;   // of the 32 payload descriptors
constexpr unsigned INGRESS_WORDS_MOST    = 224;  // of the 256 ingress words

struct IngressRoom {
  unsigned offset   = 4;  // payload offset less 2, mod 8
  int      payloads = 0;
  unsigned words    = 0;
  unsigned need(size_t length) const { return unsigned((offset + length + 31) / 32); }
  bool     fits(size_t length) const {
    return length == 0 || (payloads < INGRESS_PAYLOADS_MOST && words + need(length) <= INGRESS_WORDS_MOST);
  }
  void take(size_t length) {
    if (length == 0) return;
    payloads++;
    words += need(length);
  }
};

// =============================================================================
// Fast retransmit
// =============================================================================

constexpr int LOST_ORDER_FRAMES = 4;

// Sends a PFC frame that sets the quanta of one priority and waits until it
// has left XGMII RX
inline void pause_priority(TcpEnv& t, int priority, uint16_t quanta) {
  std::array<uint16_t, 8> times{};
  times[size_t(priority)] = quanta;
  t.inject(tmb_tb::pfc_frame(mac_bytes(PEER_MAC), uint8_t(1u << priority), times));
  t.env.wait_until([&] { return t.rx.idle(); }, 1000, "PFC frame on XGMII RX");
}

// Committed order frames of session a, of which the peer loses the first
// and receives the rest. Each takes the next free tag from `tag` on. The
// peer's own duplicate ACKs stay held in the link for the test to discard.
inline PeerSession& lose_first_order(TcpEnv& t, int a, uint8_t& tag, int urgency, const std::string& where) {
  t.to_peer.drop_if = [frames = 0](const Bytes&) mutable { return frames++ == 0; };
  t.hold_link       = true;
  for (int i = 0; i < LOST_ORDER_FRAMES; i++) {
    while (t.orders->by_tag(tag) != nullptr || tag == 0) tag++;
    t.submit_order(tag++, a, 0, 0, urgency);
  }
  t.orders->drain(20000);
  t.env.step(500);
  PeerSession& pa = t.peer.session(a);
  t.env.check(pa.out_of_order.size() == LOST_ORDER_FRAMES - 1,
              tmb_tb::text("%s: peer of A holds %zu segments above the loss, expected %d", where.c_str(),
                           pa.out_of_order.size(), LOST_ORDER_FRAMES - 1));
  return pa;
}

// Third duplicate ACK of session a and the frame that resends its sequence
// number, copied so that they outlive later traffic
struct FastRetransmit {
  RxEvent       third;
  bool          sent = false;
  EngineSegment frame;
  uint64_t      latency = 9999;  // /S/ of the frame after F of the third
};

// Latest third duplicate ACK of session a among the model events from index
// `from` on, and its resend
inline FastRetransmit fast_retransmit(TcpEnv& t, int a, const std::string& where, size_t from = 0) {
  FastRetransmit result;
  bool           found = false;
  for (size_t i = from; i < t.received.size(); i++)
    if (t.received[i].session == a && t.received[i].due.due) {
      result.third = t.received[i];
      found        = true;
    }
  if (!found) t.env.fail(where + ": the model saw no third duplicate ACK");
  for (const EngineSegment& seen : t.segments)
    if (seen.session == a && seen.cycle >= result.third.cycle && !seen.segment.payload.empty() &&
        seen.segment.seq == result.third.due.seq) {
      result.sent    = true;
      result.frame   = seen;
      result.latency = seen.cycle - result.third.cycle;
      break;
    }
  if (result.sent) {
    uint32_t length = uint32_t(result.frame.segment.payload.size());
    t.env.check(length > 0 && length <= result.third.due.length,
                tmb_tb::text("%s: retransmission of %u bytes, at most %u allowed", where.c_str(), length,
                             result.third.due.length));
  }
  return result;
}

// =============================================================================
// Closed sessions
// =============================================================================

// An engine RST of session s after cycle `mark`, and no frame of s after it
inline void check_rst_last(TcpEnv& t, int s, uint64_t mark, const std::string& where) {
  const EngineSegment* rst = nullptr;
  for (const EngineSegment& frame : t.segments)
    if (frame.session == s && frame.cycle > mark && (frame.segment.flags & FLAG_RST)) {
      rst = &frame;
      break;
    }
  if (!rst) {
    t.env.error(where + ": no RST");
    return;
  }
  for (const EngineSegment& frame : t.segments)
    if (frame.session == s && frame.cycle > rst->cycle)
      t.env.error(where + tmb_tb::text(": frame with flags 0x%02x after the RST", frame.segment.flags));
}

// =============================================================================
// ACK numbers
// =============================================================================

// R of session s set by its open
inline uint32_t receive_start(TcpEnv& t, int s) {
  const ModelSession& m = t.model.session(s);
  return m.rcv_nxt - uint32_t(m.delivered.size()) - (m.fin_rcvd ? 1 : 0);
}

// Values R of session s may take: R at the open and the end of every run the
// model delivered, which covers the rx_mirror writes between the slots of a
// drain, and R after a FIN
inline std::set<uint32_t> receive_points(TcpEnv& t, int s) {
  const ModelSession& m     = t.model.session(s);
  uint32_t            start = receive_start(t, s);
  std::set<uint32_t>  points{start};
  for (size_t end : m.run_ends) points.insert(start + uint32_t(end));
  if (m.fin_rcvd) points.insert(m.rcv_nxt);
  return points;
}

// ACK number of every engine frame of session s is a value R takes, and
// never goes back
inline void judge_acks(TcpEnv& t, int s) {
  std::set<uint32_t> points = receive_points(t, s);
  bool               any    = false;
  uint32_t           last   = 0;
  unsigned           wrong  = 0;
  for (const EngineSegment& seen : t.segments) {
    if (seen.session != s || !(seen.segment.flags & FLAG_ACK) || (seen.segment.flags & FLAG_SYN)) continue;
    uint32_t    ack = seen.segment.ack;
    std::string fault;
    if (!points.count(ack)) fault = "a value R never takes";
    else if (any && seq_lt(ack, last)) fault = tmb_tb::text("behind the earlier 0x%08x", last);
    if (!fault.empty() && wrong++ < 4)
      t.env.error(tmb_tb::text("session %d: frame with /S/ in %llu carries ACK 0x%08x, %s", s,
                               (unsigned long long)seen.cycle, ack, fault.c_str()));
    any  = true;
    last = ack;
  }
}

}  // namespace tmb_tcp_tb
