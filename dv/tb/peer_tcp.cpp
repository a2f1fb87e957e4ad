// =============================================================================
// peer_tcp.cpp : peer TCP, frame helpers and link
// =============================================================================

#include "peer_tcp.h"

#include <algorithm>
#include <cstdio>
#include <sstream>

namespace tmb_tcp_tb {

// =============================================================================
// Frame helpers
// =============================================================================

void corrupt_ip_checksum(Bytes& frame) {
  tmb_tb::ParsedSegment parsed = tmb_tb::parse_segment(frame);
  frame[parsed.l3_offset + 10] ^= 0x01;
}

void corrupt_tcp_checksum(Bytes& frame) {
  tmb_tb::ParsedSegment parsed = tmb_tb::parse_segment(frame);
  frame[parsed.l4_offset + 17] ^= 0x10;
}

Bytes with_ip_options(const Bytes& frame, unsigned words) {
  tmb_tb::ParsedSegment parsed = tmb_tb::parse_segment(frame);
  size_t ip_at  = parsed.l3_offset;
  size_t tcp_at = parsed.l4_offset;
  size_t end    = ip_at + parsed.ip_total_length;
  Bytes  out(frame.begin(), frame.begin() + long(tcp_at));
  out.insert(out.end(), 4 * words, 0x01);
  out.insert(out.end(), frame.begin() + long(tcp_at), frame.begin() + long(end));

  // Header length, total length and header checksum
  out[ip_at] = uint8_t(0x40 | (5 + words));
  tmb_tb::put16(out, ip_at + 2, uint16_t(parsed.ip_total_length + 4 * words));
  tmb_tb::put16(out, ip_at + 10, 0);
  tmb_tb::put16(out, ip_at + 10, tmb_tb::ip_header_checksum(&out[ip_at], 20 + 4 * words));
  while (out.size() < 60) out.push_back(0);
  return out;
}

std::string describe(const Segment& f) {
  std::ostringstream text;
  std::string        flags;
  if (f.flags & FLAG_SYN) flags += "S";
  if (f.flags & FLAG_FIN) flags += "F";
  if (f.flags & FLAG_RST) flags += "R";
  if (f.flags & FLAG_PSH) flags += "P";
  if (f.flags & FLAG_ACK) flags += ".";
  text << f.src_port << ">" << f.dst_port << " [" << flags << "] seq " << f.seq << " ack " << f.ack
       << " win " << f.window << " len " << f.payload.size();
  return text.str();
}

// =============================================================================
// Link
// =============================================================================

void LinkDirection::push(uint64_t cycle, const Bytes& frame, bool may_damage) {
  if (forced_any_ > 0) {
    forced_any_--;
    dropped_++;
    return;
  }
  if (may_damage && forced_drops_ > 0) {
    forced_drops_--;
    dropped_++;
    return;
  }
  if (may_damage && drop_if && drop_if(frame)) {
    dropped_++;
    return;
  }
  std::uniform_real_distribution<double> chance(0.0, 1.0);
  if (may_damage && switches_.loss > 0 && chance(random_) < switches_.loss) {
    dropped_++;
    return;
  }
  uint64_t due = cycle + switches_.delay;
  if (may_damage && switches_.reorder > 0 && chance(random_) < switches_.reorder) {
    due += switches_.reorder_hold;
    reordered_++;
  }
  flight_.push_back({due, order_++, frame});

  // Second copy, later than the first
  if (may_damage && switches_.duplicate > 0 && chance(random_) < switches_.duplicate) {
    uint64_t later = due + 1 + random_() % (switches_.reorder_hold + 1);
    flight_.push_back({later, order_++, frame});
    duplicated_++;
  }
}

bool LinkDirection::ready(uint64_t cycle) const {
  for (const Flight& f : flight_)
    if (f.due <= cycle) return true;
  return false;
}

Bytes LinkDirection::pop() {
  auto best = flight_.begin();
  for (auto it = flight_.begin(); it != flight_.end(); ++it)
    if (it->due < best->due || (it->due == best->due && it->order < best->order)) best = it;
  Bytes frame = best->frame;
  flight_.erase(best);
  return frame;
}

// =============================================================================
// Peer TCP
// =============================================================================

PeerTcp::PeerTcp(const Mac& mac, uint32_t seed) : mac_(mac), random_(seed) {}

void PeerTcp::add_session(int s, const PeerSessionConfig& config) {
  PeerSession session;
  session.config  = config;
  session.window  = config.window;
  session.snd_una = config.iss;
  session.snd_nxt = config.iss;
  session.snd_max = config.iss;
  sessions_[s]    = session;
}

int PeerTcp::find_session(uint32_t ip, uint16_t port) const {
  for (const auto& entry : sessions_)
    if (entry.second.config.ip == ip && entry.second.config.port == port) return entry.first;
  return -1;
}

uint32_t PeerTcp::now_ts(const PeerSession& session) const {
  return session.config.ts_start + uint32_t(cycle_ / 256);
}

uint16_t PeerTcp::window_field(const PeerSession& session) const {
  uint32_t window = session.window;
  if (session.ws_agreed) window >>= session.config.ws;
  return uint16_t(std::min<uint32_t>(window, 0xFFFF));
}

Segment PeerTcp::make(int s, uint32_t seq, uint8_t flags, const Bytes& payload, bool syn_options) {
  PeerSession& session = sessions_.at(s);
  Segment      f;
  f.dst       = session.engine_mac;
  f.src       = session.config.mac == Mac{} ? mac_ : session.config.mac;
  f.vlan_tpid = session.config.vlan_tpid;
  f.vlan_tci  = session.config.vlan_tci;
  f.src_ip    = session.config.ip;
  f.dst_ip    = session.engine_ip;
  f.src_port  = session.config.port;
  f.dst_port  = session.engine_port;
  f.seq       = seq;
  f.flags     = flags;
  f.ack       = (flags & FLAG_ACK) ? session.rcv_nxt : 0;
  f.payload   = payload;
  if (syn_options) {
    f.window            = uint16_t(std::min<uint32_t>(session.window, 0xFFFF));
    f.options.mss_valid = session.config.offer_mss;
    f.options.mss       = session.config.mss;
    f.options.ws_valid  = session.config.offer_ws && session.syn_options.ws_valid;
    f.options.ws        = session.config.ws;
    if (session.config.offer_ts && session.syn_options.ts_valid) {
      f.options.ts_valid = true;
      f.options.tsval    = now_ts(session);
      f.options.tsecr    = session.ts_recent;
    }
  } else {
    f.window = window_field(session);
    if (session.ts_agreed) {
      f.options.ts_valid = true;
      f.options.tsval    = now_ts(session);
      f.options.tsecr    = session.ts_recent;
    }
  }
  return f;
}

Bytes PeerTcp::frame(int s, uint32_t seq, uint8_t flags, const Bytes& payload) {
  return tmb_tb::build_segment(make(s, seq, flags, payload, false));
}

void PeerTcp::emit(int s, uint32_t seq, uint8_t flags, const Bytes& payload, bool syn_options) {
  PeerSession& session = sessions_.at(s);
  Segment      f       = make(s, seq, flags, payload, syn_options);
  if (flags & FLAG_ACK) {
    uint32_t shift = session.ws_agreed && !syn_options ? session.config.ws : 0;
    uint32_t edge  = session.rcv_nxt + (uint32_t(f.window) << shift);
    if (seq_gt(edge, session.advertised_edge) || session.advertised_edge == 0)
      session.advertised_edge = edge;
    session.ack_pending      = false;
    session.unacked_segments = 0;
  }
  output_.push_back(tmb_tb::build_segment(f));
}

Bytes PeerTcp::pop_output() {
  Bytes frame = output_.front();
  output_.pop_front();
  return frame;
}

void PeerTcp::deliver(PeerSession& session, uint32_t seq, const Bytes& payload) {
  uint32_t end = seq + uint32_t(payload.size());

  // Bytes already received must match what was received before
  if (seq_lt(seq, session.rcv_nxt)) {
    session.duplicate_segments++;
    uint32_t overlap = seq_lt(end, session.rcv_nxt) ? end - seq : session.rcv_nxt - seq;
    size_t   base    = session.received.size() - size_t(session.rcv_nxt - seq);
    if (session.rcv_nxt - seq <= session.received.size()) {
      for (uint32_t i = 0; i < overlap; i++)
        if (session.received[base + i] != payload[i]) session.mismatched_bytes++;
    }
    if (seq_le(end, session.rcv_nxt)) return;
    Bytes tail(payload.begin() + overlap, payload.end());
    deliver(session, session.rcv_nxt, tail);
    return;
  }

  if (seq != session.rcv_nxt) {
    session.out_of_order[seq] = payload;
    return;
  }
  session.received.insert(session.received.end(), payload.begin(), payload.end());
  session.rcv_nxt = end;

  // Drain held segments that now connect
  bool progress = true;
  while (progress) {
    progress = false;
    for (auto it = session.out_of_order.begin(); it != session.out_of_order.end(); ++it) {
      uint32_t held_end = it->first + uint32_t(it->second.size());
      if (seq_le(it->first, session.rcv_nxt) && seq_gt(held_end, session.rcv_nxt)) {
        size_t skip = session.rcv_nxt - it->first;
        session.received.insert(session.received.end(), it->second.begin() + skip,
                                it->second.end());
        session.rcv_nxt = held_end;
        session.out_of_order.erase(it);
        progress = true;
        break;
      }
      if (seq_le(held_end, session.rcv_nxt)) {
        session.out_of_order.erase(it);
        progress = true;
        break;
      }
    }
  }
}

int PeerTcp::receive(uint64_t cycle, const Segment& f) {
  cycle_ = cycle;
  int             s = find_session(f.dst_ip, f.dst_port);
  if (s < 0) return -1;
  PeerSession& session = sessions_.at(s);

  // Reset, taken only inside the receive window (RFC 9293 section 3.10.7.4)
  if (f.flags & FLAG_RST) {
    bool synchronized = session.state != PeerState::LISTEN && session.state != PeerState::CLOSED &&
                        session.state != PeerState::RESET;
    bool inside = f.seq == session.rcv_nxt ||
                  (session.window != 0 && seq_ge(f.seq, session.rcv_nxt) &&
                   seq_lt(f.seq, session.rcv_nxt + session.window));
    if (synchronized && !inside) {
      session.rsts_ignored++;
      return s;
    }
    session.state = PeerState::RESET;
    return s;
  }

  // Active open from the engine
  if (f.flags & FLAG_SYN) {
    session.syn_count++;
    if (session.state != PeerState::LISTEN && session.state != PeerState::SYN_RCVD &&
        session.state != PeerState::CLOSED && session.state != PeerState::RESET)
      return s;
    if (session.state != PeerState::SYN_RCVD || f.seq != session.irs) {
      PeerSessionConfig config = session.config;
      uint64_t          syns   = session.syn_count;
      add_session(s, config);
      sessions_.at(s).syn_count = syns;
    }
    PeerSession& fresh = sessions_.at(s);
    fresh.engine_port  = f.src_port;
    fresh.engine_mac   = f.src;
    fresh.engine_ip    = f.src_ip;
    fresh.irs          = f.seq;
    fresh.rcv_nxt      = f.seq + 1;
    fresh.syn_options  = f.options;
    fresh.engine_mss   = f.options.mss_valid ? f.options.mss : 536;
    fresh.ws_agreed    = f.options.ws_valid && fresh.config.offer_ws;
    fresh.engine_ws    = fresh.ws_agreed ? std::min<uint8_t>(f.options.ws, 14) : 0;
    fresh.ts_agreed    = f.options.ts_valid && fresh.config.offer_ts;
    if (f.options.ts_valid) fresh.ts_recent = f.options.tsval;
    fresh.engine_window = f.window;
    fresh.state         = PeerState::SYN_RCVD;
    fresh.snd_nxt       = fresh.config.iss + 1;
    fresh.snd_max       = fresh.snd_nxt;
    fresh.last_progress = cycle;
    fresh.syn_ack_tsval = now_ts(fresh);
    emit(s, fresh.config.iss, FLAG_SYN | FLAG_ACK, {}, true);
    return s;
  }
  if (session.state == PeerState::LISTEN || session.state == PeerState::CLOSED) return s;

  // Timestamps
  if (session.ts_agreed && f.options.ts_valid && seq_le(f.seq, session.rcv_nxt))
    session.ts_recent = f.options.tsval;

  // ACK field
  if (f.flags & FLAG_ACK) {
    session.acks_received++;
    if (session.state == PeerState::SYN_RCVD && f.ack == session.config.iss + 1)
      session.state = PeerState::ESTABLISHED;
    session.engine_window = uint32_t(f.window) << session.engine_ws;
    if (seq_gt(f.ack, session.snd_una) && seq_le(f.ack, session.snd_max)) {
      uint32_t acked = f.ack - session.snd_una;
      uint32_t data  = std::min<uint32_t>(acked, uint32_t(session.sent.size()));
      session.sent.erase(session.sent.begin(), session.sent.begin() + data);
      session.snd_una        = f.ack;
      session.duplicate_acks = 0;
      session.last_progress  = cycle;
      if (seq_lt(session.snd_nxt, session.snd_una)) session.snd_nxt = session.snd_una;
      uint32_t step = 2 * std::min<uint32_t>(segment_size, session.engine_mss);
      if (session.resend_paced && seq_lt(session.resend_end, session.snd_una + step))
        session.resend_end = session.snd_una + step;
    } else if (f.ack == session.snd_una && f.payload.empty() && session.snd_una != session.snd_max &&
               !(f.flags & FLAG_FIN)) {
      session.duplicate_acks++;
      if (session.duplicate_acks == 3) {
        session.snd_nxt = session.snd_una;
        if (paced_resends) {
          session.resend_paced = true;
          session.resend_end   = session.snd_una + 1;
        }
      }
    }
    if (session.fin_sent && f.ack == session.fin_seq + 1) {
      if (session.state == PeerState::LAST_ACK) session.state = PeerState::CLOSED;
    }
  }

  // Payload
  uint32_t end = f.seq + uint32_t(f.payload.size());
  if (!f.payload.empty()) {
    session.data_segments++;
    if (seq_gt(end, session.advertised_edge)) session.window_violations++;
    bool in_order = f.seq == session.rcv_nxt;
    deliver(session, f.seq, f.payload);
    if (!in_order || !session.out_of_order.empty()) {
      send_ack(s);
    } else {
      session.unacked_segments++;
      if (immediate_acks || session.unacked_segments >= session.config.ack_every) {
        send_ack(s);
      } else if (!session.ack_pending) {
        session.ack_pending = true;
        session.ack_due     = cycle + session.config.ack_delay;
      }
    }
  } else if (f.seq == session.rcv_nxt - 1 && !(f.flags & FLAG_FIN)) {
    // Window probe with an old sequence number
    session.probes++;
    send_ack(s);
  }

  // FIN
  if ((f.flags & FLAG_FIN) && end == session.rcv_nxt && !session.fin_rcvd) {
    session.fin_rcvd = true;
    session.rcv_nxt++;
    if (session.state == PeerState::ESTABLISHED) session.state = PeerState::CLOSE_WAIT;
    if (session.state == PeerState::FIN_WAIT) session.state = PeerState::CLOSED;
    send_ack(s);
  } else if ((f.flags & FLAG_FIN) && session.fin_rcvd) {
    send_ack(s);
  }
  return s;
}

void PeerTcp::poll(uint64_t cycle) {
  cycle_ = cycle;
  for (auto& entry : sessions_) {
    int          s       = entry.first;
    PeerSession& session = entry.second;
    bool         open    = session.state == PeerState::ESTABLISHED ||
                    session.state == PeerState::CLOSE_WAIT || session.state == PeerState::FIN_WAIT ||
                    session.state == PeerState::LAST_ACK;
    if (!open) continue;

    // Delayed ACK
    if (session.ack_pending && cycle >= session.ack_due) send_ack(s);

    // Resend after silence
    if (session.snd_una != session.snd_max && !hold_resends &&
        cycle > session.last_progress + session.config.rto) {
      session.snd_nxt       = session.snd_una;
      session.last_progress = cycle;
      if (paced_resends) {
        session.resend_paced = true;
        session.resend_end   = session.snd_una + 1;
      }
    }

    // Data within the engine's window
    uint32_t mss = std::min<uint32_t>(segment_size, session.engine_mss - (session.ts_agreed ? 12 : 0));
    while (true) {
      if (session.resend_paced && !seq_lt(session.snd_nxt, session.snd_max)) session.resend_paced = false;
      if (session.resend_paced && !seq_lt(session.snd_nxt, session.resend_end)) break;
      uint32_t offset    = session.snd_nxt - session.snd_una;
      uint32_t available = uint32_t(session.sent.size() + session.to_send.size());
      if (offset >= available) break;
      uint32_t flight = session.snd_nxt - session.snd_una;
      if (flight >= session.engine_window) break;
      uint32_t length = std::min({mss, available - offset, session.engine_window - flight});
      while (session.sent.size() < offset + length) {
        session.sent.push_back(session.to_send.front());
        session.to_send.erase(session.to_send.begin());
      }
      Bytes payload(session.sent.begin() + offset, session.sent.begin() + offset + length);
      if (seq_lt(session.snd_nxt, session.snd_max)) session.resent_segments++;
      emit(s, session.snd_nxt, FLAG_ACK | FLAG_PSH, payload, false);
      session.snd_nxt += length;
      if (seq_gt(session.snd_nxt, session.snd_max)) session.snd_max = session.snd_nxt;
    }

    // FIN once the stream is out, and again after a resend reached it
    if (session.fin_sent && session.to_send.empty() && session.snd_nxt == session.fin_seq &&
        seq_le(session.snd_max, session.fin_seq + 1)) {
      emit(s, session.fin_seq, FLAG_FIN | FLAG_ACK, {}, false);
      session.snd_nxt = session.fin_seq + 1;
      session.snd_max = session.snd_nxt;
    }
  }
}

void PeerTcp::send_data(int s, const Bytes& data) {
  PeerSession& session = sessions_.at(s);
  session.to_send.insert(session.to_send.end(), data.begin(), data.end());
  session.stream.insert(session.stream.end(), data.begin(), data.end());
}

void PeerTcp::send_segment(int s, uint32_t seq, const Bytes& data, uint8_t flags) {
  emit(s, seq, flags, data, false);
}

void PeerTcp::record_sent(int s, const Bytes& data, uint64_t cycle) {
  PeerSession& session = sessions_.at(s);
  session.sent.insert(session.sent.end(), data.begin(), data.end());
  session.stream.insert(session.stream.end(), data.begin(), data.end());
  session.snd_nxt += uint32_t(data.size());
  if (seq_gt(session.snd_nxt, session.snd_max)) session.snd_max = session.snd_nxt;
  session.last_progress = cycle;
}

void PeerTcp::record_fin(int s, uint64_t cycle) {
  PeerSession& session = sessions_.at(s);
  session.fin_sent     = true;
  session.fin_seq      = session.snd_una + uint32_t(session.sent.size() + session.to_send.size());
  session.snd_nxt      = session.fin_seq + 1;
  if (seq_gt(session.snd_nxt, session.snd_max)) session.snd_max = session.snd_nxt;
  session.last_progress = cycle;
  if (session.state == PeerState::ESTABLISHED) session.state = PeerState::FIN_WAIT;
  if (session.state == PeerState::CLOSE_WAIT) session.state = PeerState::LAST_ACK;
}

void PeerTcp::send_ack(int s) {
  PeerSession& session = sessions_.at(s);
  emit(s, session.snd_nxt, FLAG_ACK, {}, false);
}

void PeerTcp::send_duplicate_acks(int s, int count) {
  for (int i = 0; i < count; i++) send_ack(s);
}

void PeerTcp::close(int s) {
  PeerSession& session = sessions_.at(s);
  session.fin_sent     = true;
  session.fin_seq      = session.snd_una + uint32_t(session.sent.size() + session.to_send.size());
  if (session.state == PeerState::ESTABLISHED) session.state = PeerState::FIN_WAIT;
  if (session.state == PeerState::CLOSE_WAIT) session.state = PeerState::LAST_ACK;
}

void PeerTcp::reset(int s) {
  PeerSession& session = sessions_.at(s);
  emit(s, session.snd_nxt, FLAG_RST | FLAG_ACK, {}, false);
  session.state = PeerState::RESET;
}

void PeerTcp::set_window(int s, uint32_t bytes, bool announce) {
  PeerSession& session = sessions_.at(s);
  session.window       = bytes;
  if (announce) send_ack(s);
}

void PeerTcp::send_pfc(uint8_t class_enable, uint16_t quanta) {
  std::array<uint16_t, 8> times{};
  for (int i = 0; i < 8; i++)
    if (class_enable & (1 << i)) times[i] = quanta;
  output_.push_back(tmb_tb::pfc_frame(mac_, class_enable, times));
}

}  // namespace tmb_tcp_tb
