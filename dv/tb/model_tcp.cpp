// =============================================================================
// model_tcp.cpp : transaction model of the engine's TCP behaviour
// =============================================================================

#include "model_tcp.h"

#include <algorithm>

namespace tmb_tcp_tb {

const char* ack_rule_name(AckRule rule) {
  switch (rule) {
    case AckRule::NONE: return "none";
    case AckRule::DELAYED: return "delayed";
    case AckRule::NOW: return "immediate";
    case AckRule::DUPLICATE: return "duplicate";
  }
  return "?";
}

// =============================================================================
// Open
// =============================================================================

void TcpModel::open(int s, const OpenParameters& p) {
  ModelSession session;
  session.open        = true;
  session.rcv_nxt     = p.irs + 1;
  session.rcv_window  = uint32_t(p.window_field) << (p.ws_agreed ? p.engine_ws : 0);
  session.iss         = p.iss;
  session.snd_una     = p.iss + 1;
  session.snd_max     = p.iss + 1;
  session.peer_ws     = p.ws_agreed ? p.peer_ws : 0;
  session.peer_window = p.peer_window;
  session.mss         = std::max<uint32_t>(std::min<uint16_t>(p.peer_mss, p.engine_mss), 64);
  session.wl1         = p.irs;
  session.wl2         = p.iss + 1;
  // P of interface section 10.4.4: SMSS within the payload of one
  // retransmitted frame
  session.smss = uint16_t(std::min<uint32_t>(session.mss, p.timestamps ? 1448 : 1460));

  // Initial window, RFC 5681 section 3.1, from the peer_mss field
  uint32_t smss    = session.mss;
  session.cwnd     = smss > 2190 ? 2 * smss : smss > 1095 ? 3 * smss : 4 * smss;
  session.ssthresh = 0xFFFFFFFF;
  sessions_[s]     = session;
}

bool TcpModel::is_open(int s) const {
  auto found = sessions_.find(s);
  return found != sessions_.end() && found->second.open;
}

int TcpModel::slots_in_use() const {
  int used = 0;
  for (const auto& entry : sessions_) used += int(entry.second.held.size() + entry.second.draining.size());
  return used;
}

// =============================================================================
// Receive side
// =============================================================================

AckRule TcpModel::receive(int s, const Segment& f) {
  auto found = sessions_.find(s);
  if (found == sessions_.end() || !found->second.open) return AckRule::NONE;
  ModelSession& session = found->second;
  AckRule       rule    = AckRule::NONE;
  uint32_t      length  = uint32_t(f.payload.size());
  uint32_t      end     = f.seq + length;
  uint32_t      edge    = session.rcv_nxt + session.rcv_window;
  bool          fin     = (f.flags & FLAG_FIN) != 0;

  if (f.flags & (FLAG_RST | FLAG_SYN)) return AckRule::NONE;

  // Without the ACK flag an acceptable segment changes nothing
  if (!(f.flags & FLAG_ACK)) {
    bool inside = seq_lt(f.seq, edge) && seq_gt(end, session.rcv_nxt);
    rule        = length > 0 && !inside ? AckRule::DUPLICATE : AckRule::NONE;
    session.rule_count[int(rule)]++;
    return rule;
  }

  if (length > 0) {
    // Acceptability against rcv_nxt and the advertised window
    bool inside = seq_lt(f.seq, edge) && seq_gt(end, session.rcv_nxt);
    if (!inside || session.fin_rcvd) {
      // Bytes above a received FIN are never delivered
      rule = AckRule::DUPLICATE;
    } else if (seq_le(f.seq, session.rcv_nxt)) {
      // In order, trimmed at both ends
      uint32_t skip = session.rcv_nxt - f.seq;
      uint32_t limit = seq_lt(end, edge) ? end : edge;
      uint32_t take  = limit - session.rcv_nxt;
      session.delivered.insert(session.delivered.end(), f.payload.begin() + skip,
                               f.payload.begin() + skip + take);
      if (take) session.run_ends.push_back(session.delivered.size());
      session.rcv_nxt += take;
      bool filled = false;
      for (const auto& held : session.held)
        if (seq_le(held.first, session.rcv_nxt)) filled = true;

      if (fin && seq_lt(end, edge)) {
        // FIN taken: stored bytes above it are never delivered
        session.fin_rcvd = true;
        session.rcv_nxt++;
        session.held.clear();
        filled = true;
      }

      // Drain held slots that now connect
      bool progress = !session.fin_rcvd;
      while (progress) {
        progress = false;
        for (auto it = session.held.begin(); it != session.held.end(); ++it) {
          uint32_t held_end = it->first + uint32_t(it->second.size());
          if (seq_le(held_end, session.rcv_nxt)) {
            session.held.erase(it);
            if (free_on_delivery) session.draining.push_back(session.delivered.size());
            progress = true;
            break;
          }
          if (seq_le(it->first, session.rcv_nxt)) {
            uint32_t from = session.rcv_nxt - it->first;
            session.delivered.insert(session.delivered.end(), it->second.begin() + from,
                                     it->second.end());
            session.run_ends.push_back(session.delivered.size());
            session.rcv_nxt = held_end;
            session.held.erase(it);
            if (free_on_delivery) session.draining.push_back(session.delivered.size());
            progress = true;
            break;
          }
        }
      }
      rule = filled ? AckRule::NOW : AckRule::DELAYED;
    } else {
      // Beyond a hole: held when a slot is free, answered with a duplicate
      // ACK. A stored segment keeps its bytes only, never its FIN.
      uint32_t limit          = seq_lt(end, edge) ? end : edge;
      bool     duplicate_hold = false;
      for (const auto& held : session.held)
        if (seq_le(held.first, f.seq) &&
            seq_ge(held.first + uint32_t(held.second.size()), limit))
          duplicate_hold = true;
      if (!duplicate_hold && slots_in_use() < reorder_slots_ && length <= slot_bytes_) {
        uint32_t take = limit - f.seq;
        session.held[f.seq] = Bytes(f.payload.begin(), f.payload.begin() + take);
      } else if (!duplicate_hold) {
        for (auto& entry : sessions_) entry.second.slots_exhausted = true;
      }
      rule = AckRule::DUPLICATE;
    }
  } else if (fin) {
    // FIN alone: taken in sequence, otherwise answered with a duplicate ACK
    if (!session.fin_rcvd && f.seq == session.rcv_nxt && session.rcv_window != 0) {
      session.fin_rcvd = true;
      session.rcv_nxt++;
      rule = AckRule::NOW;
    } else {
      rule = AckRule::DUPLICATE;
    }
  }
  session.rule_count[int(rule)]++;
  return rule;
}

// =============================================================================
// Send side
// =============================================================================

void TcpModel::sent(int s, uint32_t seq, uint32_t length, uint64_t start) {
  auto found = sessions_.find(s);
  if (found == sessions_.end()) return;
  uint32_t end = seq + length;
  found->second.send_events++;
  if (found->second.snd_una == found->second.snd_max && length) found->second.rto_start = start;
  if (seq_gt(end, found->second.snd_max)) found->second.snd_max = end;
}

RetransmitDue TcpModel::acknowledged(int s, const Segment& f) {
  auto found = sessions_.find(s);
  if (found == sessions_.end() || !(f.flags & FLAG_ACK)) return RetransmitDue();
  return acknowledge(found->second, f);
}

RetransmitDue TcpModel::acknowledge(ModelSession& session, const Segment& f) {
  RetransmitDue due;
  uint32_t      window  = uint32_t(f.window) << session.peer_ws;

  // Window update rule of interface section 10.4.2
  bool take_window = seq_lt(session.wl1, f.seq) || (session.wl1 == f.seq && seq_le(session.wl2, f.ack));
  if (take_window) {
    session.wl1 = f.seq;
    session.wl2 = f.ack;
  }
  uint32_t send_window = take_window ? window : session.peer_window;

  if (seq_gt(f.ack, session.snd_una) && seq_le(f.ack, session.snd_max)) {
    uint32_t acked = f.ack - session.snd_una;
    session.new_acks.push_back({session.snd_una, f.ack, session.backoff, now, entry});
    while (session.new_acks.size() > 16) session.new_acks.pop_front();
    session.snd_una = f.ack;
    if (session.recovery) {
      session.acked_bytes = 0;
      if (seq_ge(f.ack, session.recover)) {
        session.recovery = false;
        session.cwnd     = session.ssthresh;
      } else {
        uint32_t flight = session.snd_max - session.snd_una;
        session.cwnd    = (session.cwnd > acked ? session.cwnd - acked : 0) + session.mss;
        due.partial     = flight != 0;
        if (due.partial) {
          session.owed.push_back({session.snd_una, entry, now});
          session.owed_at = now;
        }
        due.seq         = session.snd_una;
        due.length      = std::min<uint32_t>(session.smss, flight);
      }
    } else if (session.cwnd < session.ssthresh) {
      session.cwnd += std::min<uint32_t>(acked, session.mss);
    } else {
      session.acked_bytes += acked;
      if (session.acked_bytes >= session.cwnd) {
        session.acked_bytes -= session.cwnd;
        session.cwnd += session.mss;
      }
    }
    session.cwnd = std::min<uint32_t>(session.cwnd, 1u << 30);
    if (session.timeout_recovery) timeout_recovery_ack(session, f.ack, send_window);
    if (session.snd_una == session.snd_max) session.owed.clear();
    else session.rto_start = now;
    session.duplicate_acks = 0;
    session.duplicate_cycles.clear();
    session.backoff        = 0;
    session.peer_window    = send_window;
    return due;
  }

  // Duplicate ACK, RFC 5681 section 2
  bool duplicate = f.ack == session.snd_una && f.payload.empty() &&
                   !(f.flags & (FLAG_SYN | FLAG_FIN)) && session.snd_una != session.snd_max &&
                   window == session.peer_window;
  session.peer_window = send_window;
  if (!duplicate) return due;
  session.duplicate_acks++;
  session.duplicate_cycles.push_back({now, entry});
  while (session.duplicate_cycles.size() > 16) session.duplicate_cycles.pop_front();
  if (session.duplicate_acks == 3 && !session.recovery) {
    uint32_t flight  = session.snd_max - session.snd_una;
    session.timeout_recovery = false;
    session.ssthresh = std::max<uint32_t>(flight / 2, 2u * session.mss);
    session.cwnd     = session.ssthresh + 3u * session.mss;
    session.acked_bytes = 0;
    session.recovery = true;
    session.recover  = session.snd_max;
    session.owed.assign(1, {session.snd_una, entry, now});
    session.owed_at = now;
    due.due          = true;
    due.seq          = session.snd_una;
    due.length       = std::min<uint32_t>(session.smss, flight);
  } else if (session.recovery) {
    session.cwnd += session.mss;
  }
  return due;
}

// =============================================================================
// Timeout recovery
// =============================================================================

// Interface section 10.4.4: the expiry's request from `seq` moves H to its
// end, and the pieces of earlier recoveries are no longer owed
void TcpModel::start_timeout_recovery(ModelSession& session, uint32_t seq, uint32_t length) {
  session.timeout_recovery = true;
  session.retx_point       = seq + length;
  session.pieces_live      = true;
  session.piece_next       = seq + length;
  session.pieces_end       = seq + length;
}

// A new ACK below recover asks for [max(H, snd_una), min(snd_una +
// min(cwnd, snd_wnd), recover)) in pieces of P, and one at or above recover
// ends the recovery. snd_una, cwnd and the send window are those after the
// ACK.
void TcpModel::timeout_recovery_ack(ModelSession& session, uint32_t ack, uint32_t window) {
  if (!seq_lt(ack, session.recover)) {
    session.timeout_recovery = false;
    return;
  }
  uint32_t reach     = std::min(session.cwnd, window);
  uint32_t range_end = seq_lt(ack + reach, session.recover) ? ack + reach : session.recover;
  uint32_t from      = seq_gt(session.retx_point, ack) ? session.retx_point : ack;
  if (!seq_lt(from, range_end)) return;
  session.pieces_asked += (range_end - from + session.smss - 1) / session.smss;
  session.retx_point = range_end;
  session.pieces_end = range_end;
}

// =============================================================================
// Retransmission timeouts
// =============================================================================

// Interface section 10.5.5: the expiry of tick T enters in c(T) + 81 and its
// retransmission starts 19 cycles later on an idle port
constexpr uint64_t EXPIRY_ENTRY    = 81;
constexpr uint64_t EXPIRY_TO_START = 19;
constexpr uint64_t EXPIRY_LEAD     = EXPIRY_ENTRY + EXPIRY_TO_START;
// Largest idle span between two frames sent back to back: the 12-byte gap
// and the alignment of /S/ to lane 0 or 4
constexpr uint64_t BACK_TO_BACK    = 3;
// Interface section 11.1: a retransmission's build starts no earlier than
// the last FCS byte of the segment that raised it, and at least this many
// cycles before its /S/
constexpr uint64_t BUILD_TO_START  = 9;

void TcpModel::note_tx_frame(uint64_t start, uint64_t end) {
  tx_frames_.push_back({start, end});
  while (tx_frames_.size() > 32) tx_frames_.pop_front();
}

// Cycles by which `start` lies after the /S/ of the latest expiry grid
// cycle, or false when it lies before the first one
bool TcpModel::grid_lateness(uint64_t start, uint64_t& late) const {
  if (tick_cycles == 0 || start < tick_zero + EXPIRY_LEAD) return false;
  late = (start - tick_zero - EXPIRY_LEAD) % tick_cycles;
  return true;
}

uint64_t TcpModel::expiry_entry(uint64_t start) const {
  uint64_t late = 0;
  if (!grid_lateness(start, late) || late != 0) return 0;
  return start - EXPIRY_TO_START;
}

uint64_t TcpModel::timeout_entry(uint64_t start) const {
  uint64_t late = 0;
  if (!grid_lateness(start, late)) return 0;
  if (late == 0) return start - EXPIRY_TO_START;

  // Walk back over the frames ahead while they ran back to back
  uint64_t grid  = start - late;
  uint64_t since = start;
  for (auto it = tx_frames_.rbegin(); it != tx_frames_.rend(); ++it) {
    if (it->first >= start) continue;
    if (it->second + BACK_TO_BACK < since) break;
    since = it->first;
    if (since + tick_cycles <= grid) break;
  }
  if (since > grid || grid < tick_zero + EXPIRY_LEAD + tick_cycles || since <= grid - tick_cycles) return 0;
  return grid - EXPIRY_TO_START;
}

RetransmitDue TcpModel::timeout(int s, uint32_t seq, uint64_t start) {
  ModelSession& session = sessions_.at(s);
  bool          replay  = seq_lt(seq, session.snd_una);
  uint64_t      placed  = timeout_entry(start);
  RetransmitDue due;

  // New ACKs that entered after an expiry placed on the grid follow it
  std::vector<ModelSession::NewAck> after;
  if (placed && !replay)
    for (const ModelSession::NewAck& a : session.new_acks)
      if (a.entry > placed) after.push_back(a);
  if (!after.empty()) {
    session.send_events++;
    due = expire_before(session, after.front().from, after);
    expiries_placed++;
  } else {
    due = timeout(s, seq);
  }

  // Duplicate ACKs after the expiry's clear of the count
  while (!replay && !session.duplicate_cycles.empty()) {
    const std::pair<uint64_t, uint64_t>& first = session.duplicate_cycles.front();
    bool before = placed ? first.second <= placed
                         : first.first < (start > expiry_window ? start - expiry_window : 0);
    if (!before) break;
    session.duplicate_cycles.pop_front();
  }
  session.duplicate_acks = int(session.duplicate_cycles.size());
  return due;
}

RetransmitDue TcpModel::timeout(int s, uint32_t seq) {
  ModelSession& session = sessions_.at(s);
  session.send_events++;
  if (!seq_lt(seq, session.snd_una)) return timeout(s);

  // The ACKs after the expiry, in order
  std::vector<ModelSession::NewAck> after;
  for (const ModelSession::NewAck& a : session.new_acks)
    if (seq_gt(a.ack, seq)) after.push_back(a);
  if (after.empty() || seq_lt(seq, after.front().from)) return timeout(s);
  return expire_before(session, seq, after);
}

// Expiry with the send state from before the ACKs in `after`, which are
// then applied again
RetransmitDue TcpModel::expire_before(ModelSession& session, uint32_t seq,
                                      const std::vector<ModelSession::NewAck>& after) {
  uint32_t flight = session.snd_max - seq;
  if (after.front().backoff == 0) session.ssthresh = std::max<uint32_t>(flight / 2, 2u * session.mss);
  session.cwnd             = session.mss;
  session.acked_bytes      = 0;
  session.duplicate_acks   = 0;
  session.owed.clear();
  session.recovery         = false;
  session.recover          = session.snd_max;
  session.backoff          = 0;
  RetransmitDue due;
  due.due    = true;
  due.seq    = seq;
  due.length = std::min<uint32_t>(session.smss, flight);
  start_timeout_recovery(session, seq, due.length);
  for (const ModelSession::NewAck& a : after) {
    uint32_t acked = a.ack - (seq_gt(a.from, seq) ? a.from : seq);
    if (session.cwnd < session.ssthresh) {
      session.cwnd += std::min<uint32_t>(acked, session.mss);
    } else {
      session.acked_bytes += acked;
      if (session.acked_bytes >= session.cwnd) {
        session.acked_bytes -= session.cwnd;
        session.cwnd += session.mss;
      }
    }
    if (session.timeout_recovery) timeout_recovery_ack(session, a.ack, session.peer_window);
  }
  return due;
}

RetransmitDue TcpModel::timeout(int s) {
  RetransmitDue due;
  ModelSession& session = sessions_.at(s);
  session.send_events++;
  if (session.snd_una == session.snd_max) return due;
  uint32_t flight  = session.snd_max - session.snd_una;
  if (session.backoff == 0) session.ssthresh = std::max<uint32_t>(flight / 2, 2u * session.mss);
  session.backoff++;
  session.cwnd     = session.mss;
  session.acked_bytes = 0;
  session.duplicate_acks = 0;
  session.owed.clear();
  session.recovery = false;
  session.recover  = session.snd_max;
  due.due          = true;
  due.seq          = session.snd_una;
  due.length       = std::min<uint32_t>(session.smss, flight);
  start_timeout_recovery(session, due.seq, due.length);
  return due;
}

bool TcpModel::retransmission_is_timeout(int s, uint32_t seq, uint64_t start, uint32_t length) {
  return classify(s, seq, start, length);
}

bool TcpModel::classify(int s, uint32_t seq, uint64_t start, uint32_t length) {
  ModelSession&                     session = sessions_.at(s);
  std::deque<ModelSession::Owed>&   owed    = session.owed;
  session.send_events++;
  bool     at_una = !seq_lt(seq, session.snd_una);
  bool     bound  = min_timeout_cycles != 0 && at_una;
  bool     late   = bound && start >= session.rto_start + min_timeout_cycles;
  uint64_t placed = expiry_entry(start);
  // A request whose ACK ended too late for this frame's build did not make
  // it, and that ACK entered after the expiry that did
  bool     unmade = !owed.empty() && owed.front().end + BUILD_TO_START > start;
  if (late && (owed.empty() || unmade || start >= session.owed_at + min_timeout_cycles)) {
    owed.clear();
    return true;
  }
  // Pieces start at H, which only moves forward, and end by the last range
  if (session.pieces_live && seq_ge(seq, session.piece_next) && seq_lt(seq, session.pieces_end)) {
    session.piece_next = seq + length;
    session.pieces_seen++;
    return false;
  }
  if (!owed.empty() && !unmade && seq_le(owed.front().seq, seq)) {
    // The expiry entered before the ACK that would have asked for it, which
    // then counted after the expiry's clear and asked for nothing
    if (late && placed && owed.back().entry > placed) {
      expiries_placed++;
      return true;
    }
    owed.pop_front();
    return false;
  }
  if (bound && !late) {
    // An expiry ahead of the last new ACKs, its request formed again from
    // the mirror after them
    if (placed)
      for (const ModelSession::NewAck& a : session.new_acks)
        if (a.entry > placed) return true;
    retransmissions_by_rto_bound++;
    return false;
  }
  return true;
}

void TcpModel::delivered_up_to(int s, size_t bytes) {
  auto found = sessions_.find(s);
  if (found == sessions_.end()) return;
  std::vector<size_t>& draining = found->second.draining;
  draining.erase(std::remove_if(draining.begin(), draining.end(), [&](size_t end) { return end <= bytes; }),
                 draining.end());
}

}  // namespace tmb_tcp_tb
