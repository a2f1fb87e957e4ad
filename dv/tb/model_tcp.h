// =============================================================================
// model_tcp.h : transaction model of the engine's TCP behaviour
// =============================================================================

#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "peer_tcp.h"

namespace tmb_tcp_tb {

// ACK the engine owes for a received segment.
enum class AckRule { NONE, DELAYED, NOW, DUPLICATE };

const char* ack_rule_name(AckRule rule);

// Retransmission the engine owes.
struct RetransmitDue {
  bool     due    = false;
  uint32_t seq    = 0;
  uint32_t length = 0;
  bool     partial = false;  // partial ACK in recovery, not a third duplicate
};

struct ModelSession {
  bool     open        = false;
  bool     fin_rcvd    = false;
  uint32_t rcv_nxt     = 0;
  uint32_t rcv_window  = 0;  // bytes the engine accepts beyond rcv_nxt
  std::map<uint32_t, Bytes> held;  // reorder slots by sequence number
  std::vector<size_t> draining;    // stream ends of drained slots not yet on rxp
  Bytes    delivered;            // expected on rxp, in order
  std::vector<size_t> run_ends;  // stream ends of the delivered runs (tlast)

  uint32_t iss         = 0;
  uint32_t snd_una     = 0;
  uint32_t snd_max     = 0;
  uint32_t peer_window = 0;  // bytes, after scaling
  uint8_t  peer_ws     = 0;
  uint16_t smss        = 536;   // P, the payload limit of a retransmit request
  uint32_t mss         = 536;   // SMSS of congestion control, the peer_mss field
  uint32_t wl1         = 0;     // sequence and ACK of the last window update
  uint32_t wl2         = 0;
  int      duplicate_acks = 0;
  uint32_t cwnd        = 0;
  uint32_t ssthresh    = 0;
  bool     recovery    = false;
  uint32_t recover     = 0;
  uint32_t acked_bytes = 0;  // congestion avoidance byte count
  int      backoff     = 0;  // timeouts since the last new ACK
  // Timeout recovery (interface section 10.4.4): the retransmit point H,
  // and the pieces that the ACKs since the expiry asked for, from the
  // lowest start a further piece frame may have up to the end of the last
  // range
  bool     timeout_recovery = false;
  uint32_t retx_point       = 0;
  bool     pieces_live      = false;
  uint32_t piece_next       = 0;
  uint32_t pieces_end       = 0;
  uint64_t pieces_asked     = 0;
  uint64_t pieces_seen      = 0;
  // Fast and partial-ACK retransmit requests not yet seen: start, the
  // cycle in which the ACK that asked for it entered the pipeline, and the
  // cycle of that ACK's last FCS byte on XGMII RX
  struct Owed {
    uint32_t seq;
    uint64_t entry;
    uint64_t end;
  };
  std::deque<Owed> owed;
  // Last cycle from which the RTO ran anew: the end of a new ACK that left
  // data outstanding, or the /S/ of data sent with nothing outstanding
  uint64_t rto_start = 0;
  uint64_t owed_at   = 0;  // end cycle of the ACK of the newest owed request

  // Recent new ACKs, so that a timeout learned late can be put ahead of them
  struct NewAck {
    uint32_t from;     // snd_una before the ACK
    uint32_t ack;
    int      backoff;  // before the ACK
    uint64_t cycle;    // end of the ACK on XGMII RX
    uint64_t entry;    // its entry into the pipeline
  };
  std::deque<NewAck> new_acks;
  // End and entry cycles of the duplicate ACKs since the last new ACK
  std::deque<std::pair<uint64_t, uint64_t>> duplicate_cycles;

  uint64_t rule_count[4] = {0, 0, 0, 0};
  uint64_t send_events = 0;  // sent(), timeouts and retransmissions taken
  // Set when a segment found every reorder slot taken. The engine frees a
  // slot only once its bytes are delivered, so from then on the model can't
  // tell which segments the engine stored.
  bool     slots_exhausted = false;
  // Set when an ingress drop could not be placed among this session's
  // segments. From then on the engine's rcv_nxt can be as low as the floor.
  bool     ingress_unplaced = false;
  uint32_t ingress_floor    = 0;
  uint32_t ingress_ts_floor = 0;  // ts_recent of the order model at the floor
};

// Negotiated options of one open, from the engine's SYN and the SYN-ACK.
struct OpenParameters {
  uint32_t iss            = 0;
  uint32_t irs            = 0;
  uint16_t peer_mss       = 536;
  bool     ws_agreed      = false;
  uint8_t  engine_ws      = 0;  // shift the engine applies to its window field
  uint8_t  peer_ws        = 0;
  uint16_t window_field   = 0xFFFF;  // RCV_WINDOW
  uint32_t peer_window    = 65535;   // SYN-ACK window field
  bool     timestamps     = false;
  uint16_t engine_mss     = 1460;
};

class TcpModel {
 public:
  explicit TcpModel(int reorder_slots = 8, uint32_t slot_bytes = 2048)
      : reorder_slots_(reorder_slots), slot_bytes_(slot_bytes) {}

  void open(int session, const OpenParameters& parameters);
  void close(int session) { sessions_[session].open = false; }
  bool is_open(int session) const;
  ModelSession&       session(int s) { return sessions_.at(s); }
  const ModelSession& session(int s) const { return sessions_.at(s); }

  // Receive side: a segment from the peer that reached the engine intact.
  AckRule receive(int session, const Segment& segment);
  int     slots_in_use() const;
  // A drained slot stays taken until rxp has delivered its bytes
  // (interface section 12.5.3) when this is set, and is freed at once
  // otherwise
  bool free_on_delivery = false;
  void delivered_up_to(int session, size_t bytes);

  // Send side: committed data seen on the wire, and the peer's ACKs.
  void          sent(int session, uint32_t seq, uint32_t length, uint64_t start = 0);
  RetransmitDue acknowledged(int session, const Segment& segment);
  // Retransmission at a timeout: from snd_una, at most one SMSS. Only the
  // first timeout of a series takes ssthresh from the flight. A timeout
  // whose retransmission starts at `seq` below snd_una expired before the
  // ACKs that moved snd_una past seq, and those ACKs are applied after it.
  RetransmitDue timeout(int session);
  RetransmitDue timeout(int session, uint32_t seq);
  // As above for a timeout whose retransmission has its /S/ in cycle
  // `start`. On an idle port that /S/ is in c(T) + 100 for the expiry of
  // tick T, which entered the pipeline in c(T) + 81 (interface section
  // 10.5.5). A frame on that grid places the expiry there: duplicate ACKs
  // that entered after it count after its clear of the duplicate-ACK count,
  // and new ACKs that entered after it are applied after it. A frame off
  // the grid waited behind other frames. It is placed by timeout_entry()
  // when it can be, and otherwise the duplicate ACKs that ended within
  // expiry_window cycles before it count after the clear.
  RetransmitDue timeout(int session, uint32_t seq, uint64_t start);
  uint64_t expiry_window = 0;
  // Tick grid: cycle 0 and TICK.CYCLES (interface section 10.1)
  uint64_t tick_zero   = 0;
  uint64_t tick_cycles = 0;
  // Entry of the expiry whose retransmission starts in `start` on an idle
  // port, or 0 when `start` is off the grid
  uint64_t expiry_entry(uint64_t start) const;
  // As above, and for a timeout off the grid the last grid cycle before it
  // when frames on XGMII TX ran back to back from that cycle up to its /S/
  // and began after the grid cycle before, so that it waited behind them
  // alone. Only a frame already taken as a timeout is placed so.
  uint64_t timeout_entry(uint64_t start) const;
  // Every frame on XGMII TX, /S/ and last cycle, for the placement above
  void note_tx_frame(uint64_t start, uint64_t end);
  // End cycle of the segment passed to acknowledged(), and its entry into
  // the pipeline (F + 17 + d of interface section 12.6)
  uint64_t now   = 0;
  uint64_t entry = 0;
  // A retransmission with its /S/ in cycle `start`, seen on the wire, is a
  // timeout's unless an owed request of a third duplicate ACK or partial
  // ACK explains it. An owed request whose ACK ended less than 9 cycles
  // before `start` does not (interface section 11.1). A request held while
  // the channel is busy is formed again from the mirror (interface section
  // 10.4.4), so the oldest owed request that starts at or below the frame
  // is taken. With
  // min_timeout_cycles set, a frame at snd_una that starts sooner than that
  // after rto_start can't be a timeout, because every RTO is at least
  // RTO_MIN, and owed requests are dropped once both the RTO start and the
  // newest of them are that far behind. A frame on the expiry grid is the
  // expiry's where the order of interface section 10.5.5 makes it so: an
  // owed request whose ACK entered after the expiry was never made, and a
  // frame at snd_una with new ACKs entered after the expiry is the
  // expiry's request formed again from the mirror. A frame of `length`
  // bytes that starts at or above the end of the last piece seen and below
  // the end of the pieces asked for in timeout recovery is a piece.
  bool     retransmission_is_timeout(int session, uint32_t seq, uint64_t start, uint32_t length = 0);
  uint64_t min_timeout_cycles = 0;
  uint64_t retransmissions_by_rto_bound = 0;  // explained by no owed request
  uint64_t expiries_placed = 0;               // timeouts placed ahead of an ACK by the order rule

 private:
  RetransmitDue acknowledge(ModelSession& session, const Segment& segment);
  void          start_timeout_recovery(ModelSession& session, uint32_t seq, uint32_t length);
  void          timeout_recovery_ack(ModelSession& session, uint32_t ack, uint32_t window);
  RetransmitDue expire_before(ModelSession& session, uint32_t seq, const std::vector<ModelSession::NewAck>& after);
  bool          classify(int session, uint32_t seq, uint64_t start, uint32_t length);

  int                          reorder_slots_;
  uint32_t                     slot_bytes_;
  std::deque<std::pair<uint64_t, uint64_t>> tx_frames_;
  bool grid_lateness(uint64_t start, uint64_t& late) const;
  std::map<int, ModelSession>  sessions_;
};

}  // namespace tmb_tcp_tb
