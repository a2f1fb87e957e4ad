// =============================================================================
// peer_tcp.h : peer TCP, frame helpers and link
// =============================================================================

#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "packet.h"

namespace tmb_tcp_tb {

// =============================================================================
// Frame helpers
// =============================================================================

using tmb_tb::Bytes;
using tmb_tb::Mac;
using tmb_tb::Segment;
using tmb_tb::TcpOptionSet;

enum TcpFlag : uint8_t {
  FLAG_FIN = tmb_tb::TCP_FLAG_FIN,
  FLAG_SYN = tmb_tb::TCP_FLAG_SYN,
  FLAG_RST = tmb_tb::TCP_FLAG_RST,
  FLAG_PSH = tmb_tb::TCP_FLAG_PSH,
  FLAG_ACK = tmb_tb::TCP_FLAG_ACK
};

// Damage applied to a built frame (no FCS) before it goes on the wire.
void corrupt_ip_checksum(Bytes& frame);
void corrupt_tcp_checksum(Bytes& frame);
// Inserts IPv4 options (NOP words) and fixes lengths and checksums.
Bytes with_ip_options(const Bytes& frame, unsigned words);
std::string describe(const Segment& segment);

// Serial sequence-number compare, RFC 1982 style.
inline bool seq_lt(uint32_t a, uint32_t b) { return int32_t(a - b) < 0; }
inline bool seq_le(uint32_t a, uint32_t b) { return int32_t(a - b) <= 0; }
inline bool seq_gt(uint32_t a, uint32_t b) { return int32_t(a - b) > 0; }
inline bool seq_ge(uint32_t a, uint32_t b) { return int32_t(a - b) >= 0; }

// =============================================================================
// Link between engine and peer
// =============================================================================

struct LinkSwitches {
  double   loss        = 0.0;  // probability per data segment
  double   reorder     = 0.0;  // probability a segment is held back
  uint64_t reorder_hold = 400;  // cycles a held segment waits
  uint64_t delay       = 40;   // cycles of flight each way
  double   duplicate   = 0.0;  // probability a data segment arrives twice
};

// One direction of the link. Only frames with TCP payload are lost or
// reordered, so the handshake and closes stay deterministic.
class LinkDirection {
 public:
  LinkDirection(const LinkSwitches& switches, uint32_t seed) : switches_(switches), random_(seed) {}
  void  set(const LinkSwitches& switches) { switches_ = switches; }
  void  push(uint64_t cycle, const Bytes& frame, bool may_damage);
  bool  ready(uint64_t cycle) const;
  Bytes pop();
  void  drop_next(int count) { forced_drops_ += count; }
  void  drop_next_any(int count) { forced_any_ += count; }
  // Data frames for which the filter returns true are lost
  std::function<bool(const Bytes&)> drop_if;
  size_t in_flight() const { return flight_.size(); }
  void  clear() { flight_.clear(); }
  uint64_t dropped() const { return dropped_; }
  uint64_t reordered() const { return reordered_; }
  uint64_t duplicated() const { return duplicated_; }

 private:
  struct Flight {
    uint64_t due;
    uint64_t order;
    Bytes    frame;
  };
  LinkSwitches       switches_;
  std::mt19937_64    random_;
  std::deque<Flight> flight_;
  uint64_t           order_        = 0;
  int                forced_drops_ = 0;
  int                forced_any_   = 0;
  uint64_t           dropped_      = 0;
  uint64_t           reordered_    = 0;
  uint64_t           duplicated_   = 0;
};

// =============================================================================
// Peer TCP
// =============================================================================

enum class PeerState { LISTEN, SYN_RCVD, ESTABLISHED, FIN_WAIT, CLOSE_WAIT, LAST_ACK, CLOSED, RESET };

struct PeerSessionConfig {
  Mac mac{};
  uint32_t   ip           = 0;
  uint16_t   port         = 0;
  bool       offer_mss    = true;
  uint16_t   mss          = 1460;
  bool       offer_ws     = false;
  uint8_t    ws           = 0;
  bool       offer_ts     = false;
  uint32_t   iss          = 0;
  uint32_t   ts_start     = 0;
  uint32_t   window       = 65535;  // unscaled bytes offered to the engine
  int        ack_every    = 2;      // delayed ACK after this many segments
  uint64_t   ack_delay    = 2000;   // cycles before a delayed ACK goes out
  uint64_t   rto          = 20000;  // cycles before the peer resends
  std::vector<uint16_t> vlan_tpid;  // outer first
  std::vector<uint16_t> vlan_tci;
};

struct PeerSession {
  PeerSessionConfig config;
  PeerState         state = PeerState::LISTEN;
  uint16_t          engine_port = 0;
  Mac        engine_mac{};
  uint32_t          engine_ip   = 0;
  uint32_t          irs         = 0;  // engine ISN
  uint32_t          rcv_nxt     = 0;  // next engine byte expected
  uint32_t          snd_una     = 0;
  uint32_t          snd_nxt     = 0;
  uint32_t          snd_max     = 0;
  uint32_t          engine_window = 0;  // bytes, after scaling
  uint8_t           engine_ws   = 0;
  bool              ws_agreed   = false;
  bool              ts_agreed   = false;
  uint16_t          engine_mss  = 536;
  uint32_t          ts_recent   = 0;
  uint32_t          window      = 65535;  // bytes offered now
  bool              fin_rcvd    = false;
  bool              fin_sent    = false;
  uint32_t          fin_seq     = 0;
  int               unacked_segments = 0;
  uint64_t          ack_due     = 0;
  bool              ack_pending = false;
  bool              mute_window_update = false;
  Bytes             received;                // engine stream in order
  std::map<uint32_t, Bytes> out_of_order;   // by sequence number
  Bytes             to_send;                 // peer stream not yet sent
  Bytes             sent;                    // peer stream from snd_una
  Bytes             stream;                  // every byte the peer has put in its stream
  uint64_t          duplicate_segments = 0;
  uint64_t          data_segments      = 0;
  uint64_t          resent_segments    = 0;  // data sent again below snd_max
  uint64_t          probes             = 0;
  uint64_t          acks_received      = 0;
  uint64_t          window_violations  = 0;
  uint64_t          mismatched_bytes   = 0;
  uint32_t          advertised_edge    = 0;  // highest rcv_nxt + window sent
  uint64_t          last_progress      = 0;
  uint64_t          syn_count          = 0;
  uint64_t          rsts_ignored       = 0;  // RSTs outside the receive window
  TcpOptionSet      syn_options;
  uint32_t          syn_ack_tsval      = 0;
  uint32_t          last_ack_received  = 0;
  int               duplicate_acks     = 0;
  bool              resend_paced       = false;  // resending below snd_max, paced
  uint32_t          resend_end         = 0;
};

class PeerTcp {
 public:
  PeerTcp(const Mac& mac, uint32_t seed);

  // Session with engine index s, reached at the engine's peer address.
  void add_session(int session, const PeerSessionConfig& config);
  PeerSession&       session(int s) { return sessions_.at(s); }
  const PeerSession& session(int s) const { return sessions_.at(s); }
  bool               has_session(int s) const { return sessions_.count(s) != 0; }
  int                find_session(uint32_t ip, uint16_t port) const;

  // Frame from the engine, decoded; returns the session or -1.
  int  receive(uint64_t cycle, const Segment& segment);
  // Frames the peer sends now.
  void poll(uint64_t cycle);
  bool has_output() const { return !output_.empty(); }
  Bytes pop_output();

  // Frame of session s without sending it (no FCS)
  Bytes frame(int s, uint32_t seq, uint8_t flags, const Bytes& payload);

  // Actions
  void send_data(int s, const Bytes& data);
  void send_segment(int s, uint32_t seq, const Bytes& data, uint8_t flags);
  // Books data the test sent itself at snd_nxt with frame()
  void record_sent(int s, const Bytes& data, uint64_t cycle);
  // Books a FIN the test sent itself at snd_nxt with frame(), after every
  // byte of the stream; the FIN is resent like data until acknowledged
  void record_fin(int s, uint64_t cycle);
  void send_ack(int s);
  void send_duplicate_acks(int s, int count);
  void close(int s);
  void reset(int s);
  void set_window(int s, uint32_t bytes, bool announce);
  void send_pfc(uint8_t class_enable, uint16_t quanta);

  // Options
  bool immediate_acks = false;
  // Set while frames wait before XGMII RX, so that a resend timer counts
  // from the time its frames could leave rather than from their queuing
  bool hold_resends = false;
  // A resend sends one segment and then two more for each ACK that moves
  // snd_una, instead of the whole unacknowledged stream at once
  bool paced_resends = false;
  uint32_t segment_size = 1460;

 private:
  Segment make(int s, uint32_t seq, uint8_t flags, const Bytes& payload, bool syn_options);
  void    emit(int s, uint32_t seq, uint8_t flags, const Bytes& payload, bool syn_options);
  void deliver(PeerSession& session, uint32_t seq, const Bytes& payload);
  uint16_t window_field(const PeerSession& session) const;
  uint32_t now_ts(const PeerSession& session) const;

  Mac              mac_;
  std::mt19937_64         random_;
  std::map<int, PeerSession> sessions_;
  std::deque<Bytes>       output_;
  uint64_t                cycle_ = 0;
};

}  // namespace tmb_tcp_tb
