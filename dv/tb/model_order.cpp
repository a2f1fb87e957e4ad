// =============================================================================
// model_order.cpp : reference model of the order port
// =============================================================================

#include "model_order.h"

#include <algorithm>

namespace tmb_tb {

const char* admission_name(unsigned code) {
  static const char* names[] = {"ACCEPTED", "NOT_EST", "TEMPLATE", "NO_CONTEXT", "WINDOW",
                                "RING",     "PAUSED",  "TAG_BUSY", "CHANGE"};
  return code < 9 ? names[code] : "?";
}

const char* end_name(unsigned code) {
  static const char* names[] = {"COMMITTED", "ABORT", "SILENT", "LATE_FIELD",
                                "TEMPLATE",  "STALE", "WINDOW", "CLOSED"};
  return code < 8 ? names[code] : "?";
}

// =============================================================================
// Templates
// =============================================================================

uint16_t TemplateModel::sum() const {
  return ones_fold(ones_sum(payload.data(), size_t(std::clamp(length, 0, TEMPLATE_BYTES))));
}

bool TemplateModel::layout_good() const {
  if (length < 1 || length > TEMPLATE_BYTES) return false;
  std::array<bool, TEMPLATE_BYTES> used{};
  int                              fields_end = 0;
  for (int i = 0; i < TEMPLATE_FIELDS; i++) {
    if (!(field_enable >> i & 1)) continue;
    int end = field_offset[i] + field_length[i];
    if (end > length) return false;
    for (int b = field_offset[i]; b < end; b++) {
      if (used[size_t(b)]) return false;
      used[size_t(b)] = true;
    }
    fields_end = std::max(fields_end, end);
  }
  if (compensation) {
    if (comp_offset % 2 != 0 || comp_offset + 2 > length || comp_offset < fields_end) return false;
  }
  return true;
}

// =============================================================================
// Admission
// =============================================================================

OrderModel* OrderReference::live(uint8_t tag) {
  auto found = live_.find(tag);
  return found == live_.end() ? nullptr : &found->second;
}

int OrderReference::live_in_session(int session) const {
  int count = 0;
  for (const auto& entry : live_) count += entry.second.session == session;
  return count;
}

uint32_t OrderReference::reserved(int session) const {
  uint32_t bytes = 0;
  for (const auto& entry : live_) {
    if (entry.second.session == session) bytes += uint32_t(entry.second.descriptor.length);
  }
  return bytes;
}

uint8_t OrderReference::admit(uint8_t tag, int session, int tpl, int urgency, uint64_t cycle,
                              const std::array<bool, 8>& paused_priorities) {
  SessionModel&        s = sessions[size_t(session)];
  const TemplateModel& t = s.templates[size_t(tpl)];
  uint8_t              code = ADM_ACCEPTED;
  last_request_ = cycle;

  uint32_t flight = s.next_seq - s.snd_una;
  uint32_t window = std::min(s.peer_window, s.cwnd);
  int64_t  window_credit = int64_t(window) - int64_t(flight) - int64_t(reserved(session));
  int64_t  ring_credit = int64_t(RING_BYTES) - int64_t(flight) - int64_t(reserved(session));
  uint8_t  priority = global.urgency[size_t(urgency & 7)].pcp;

  // A change that waited enters the pipeline in this cycle
  bool change_enters = false;
  for (const auto& waiting : waiting_changes_) change_enters |= waiting.second < cycle;

  if (change_enters) {
    code = ADM_CHANGE;
  } else if (!s.established) {
    code = ADM_NOT_EST;
  } else if (!t.valid) {
    code = ADM_TEMPLATE;
  } else if (live_.count(tag)) {
    code = ADM_TAG_BUSY;
  } else if (int(live_.size()) >= CONTEXTS) {
    code = ADM_NO_CONTEXT;
  } else if (int64_t(t.length) > window_credit) {
    code = ADM_WINDOW;
  } else if (int64_t(t.length) > ring_credit) {
    code = ADM_RING;
  } else if (paused_priorities[priority & 7]) {
    code = ADM_PAUSED;
  }

  OrderModel order;
  order.tag = tag;
  order.session = session;
  order.tpl = tpl;
  order.urgency = urgency;
  order.request_cycle = cycle;
  order.admission = code;
  if (code != ADM_ACCEPTED) {
    history_.push_back(order);
    return code;
  }
  order.spec = s.spec_enable;
  order.peer_mac = s.peer_mac;
  order.peer_ip = s.peer_ip;
  order.peer_port = s.peer_port;
  order.tag_mode = s.tag_mode;
  order.vid = s.vid;
  order.svid = s.svid;
  order.descriptor = t;
  order.header = s.ts_agreed ? HEADER_TS_BYTES : HEADER_BYTES;
  s.templates[size_t(tpl)].in_use++;
  live_[tag] = order;
  return code;
}

void OrderReference::accept(uint8_t tag, int session, int tpl, int urgency, uint64_t cycle) {
  SessionModel& s = sessions[size_t(session)];
  OrderModel    order;
  order.tag = tag;
  order.session = session;
  order.tpl = tpl;
  order.urgency = urgency;
  order.request_cycle = cycle;
  order.admission = ADM_ACCEPTED;
  order.spec = s.spec_enable;
  order.peer_mac = s.peer_mac;
  order.peer_ip = s.peer_ip;
  order.peer_port = s.peer_port;
  order.tag_mode = s.tag_mode;
  order.vid = s.vid;
  order.svid = s.svid;
  order.descriptor = s.templates[size_t(tpl)];
  order.header = s.ts_agreed ? HEADER_TS_BYTES : HEADER_BYTES;
  s.templates[size_t(tpl)].in_use++;
  live_[tag] = order;
}

// =============================================================================
// Stimulus and starts
// =============================================================================

void OrderReference::field(uint8_t tag, int index, uint64_t value, uint64_t cycle) {
  OrderModel* order = live(tag);
  if (!order || cycle < order->request_cycle + 2) return;
  for (const DecisionEvent& d : order->decisions) {
    if (d.op == DEC_CHANGE && d.waiting) {
      DecisionEvent stop{};
      stop.op = DEC_CHANGE;
      stop.tpl = d.tpl;
      stop.cycle = cycle;
      stop.field_wait = true;
      order->decisions.push_back(stop);
      return;
    }
  }
  order->fields.push_back({index, value, cycle});

  // A late field reaches the scheduler in the next cycle, and the next
  // order is offered in the cycle after that. A field from D on is ignored.
  const TemplateModel& t = order->descriptor;
  if (order->started && (t.field_enable >> index & 1) && cycle > field_deadline(*order, index) &&
      cycle < decision_deadline(*order)) {
    for (auto& frame : built_)
      if (frame.first == order->start && cycle + 2 < frame.second) frame.second = cycle + 2;
  }
}

void OrderReference::decision(uint8_t tag, DecisionOp op, int tpl, uint64_t cycle,
                              const std::array<bool, 8>& paused_priorities) {
  OrderModel* order = live(tag);
  if (!order || cycle < order->request_cycle + 2) return;
  DecisionEvent event{};
  event.op = op;
  event.tpl = tpl;
  event.cycle = cycle;
  if (op != DEC_CHANGE) {
    order->decisions.push_back(event);

    // An abort inside the frame offers the next order in the cycle after it
    if (op == DEC_ABORT && order->started) {
      for (auto& frame : built_)
        if (frame.first == order->start && cycle + 1 < frame.second) frame.second = cycle + 1;
    }
    return;
  }

  // Past S+1 the change aborts the frame
  if (order->started && cycle > order->start + uint64_t(change_last_offset)) {
    order->decisions.push_back(event);
    return;
  }

  // In S+1 the granted frame is withdrawn; in S it was withdrawn when the
  // start was reported
  if (order->started) {
    order->withdrawn_starts.push_back(order->start);
    order->started = false;
    for (size_t i = 0; i < built_.size(); i++)
      if (built_[i].first == order->start) built_.erase(built_.begin() + long(i));
  }

  // Fields up to this cycle are discarded. A second change of the order
  // queues behind the first.
  order->fields.clear();
  event.waiting = true;
  order->decisions.push_back(event);
  waiting_changes_.push_back({tag, cycle});
  tick(cycle, paused_priorities);
}

void OrderReference::tick(uint64_t cycle, const std::array<bool, 8>& paused_priorities) {
  if (waiting_changes_.empty()) return;
  uint8_t  tag = waiting_changes_.front().first;
  uint64_t accepted = waiting_changes_.front().second;
  bool     waited = accepted < cycle;
  if (!waited && (cycle == last_request_ || cycle == last_entry_)) return;
  waiting_changes_.erase(waiting_changes_.begin());
  last_entry_ = cycle;
  OrderModel* order = live(tag);
  if (!order) return;
  for (DecisionEvent& d : order->decisions) {
    if (d.op == DEC_CHANGE && d.waiting) {
      enter_change(*order, d, cycle, paused_priorities);
      break;
    }
  }
}

// Second admission, with the order's own reservation counted as free
void OrderReference::enter_change(OrderModel& order, DecisionEvent& event, uint64_t cycle,
                                  const std::array<bool, 8>& paused_priorities) {
  SessionModel&        s = sessions[size_t(order.session)];
  const TemplateModel& t = s.templates[size_t(event.tpl)];
  uint32_t flight = s.next_seq - s.snd_una;
  int64_t  others = int64_t(reserved(order.session)) - order.descriptor.length;
  int64_t  window = int64_t(std::min(s.peer_window, s.cwnd)) - flight - others;
  int64_t  ring = int64_t(RING_BYTES) - flight - others;
  uint8_t  priority = global.urgency[size_t(order.urgency & 7)].pcp;
  event.waiting = false;
  event.entry = cycle;
  event.admitted = s.established && t.valid && t.length <= window && t.length <= ring &&
                   !paused_priorities[priority & 7];
  event.taken = event.admitted;
  if (!event.taken) return;
  TemplateModel& old = s.templates[size_t(order.tpl)];
  if (old.in_use > 0) old.in_use--;
  s.templates[size_t(event.tpl)].in_use++;
  order.descriptor = t;
  order.tpl = event.tpl;
  order.fields.clear();
}

int OrderReference::source_beats(const OrderModel& order) {
  return (std::max(order.header + order.descriptor.length, 60) + 7) / 8;
}

void OrderReference::started(uint8_t tag, uint64_t start_cycle) {
  OrderModel* order = live(tag);
  if (!order) return;
  order->started = true;
  order->start = start_cycle;
  order->seq = sessions[size_t(order->session)].next_seq;
  for (const DecisionEvent& d : order->decisions) {
    if (d.op == DEC_CHANGE && !d.field_wait && d.cycle >= start_cycle) {
      order->withdrawn_starts.push_back(start_cycle);
      order->started = false;
    }
  }

  // Frames built by the unit, for the offer cycle of later orders
  if (order->started) {
    int length = std::max(order->header + order->descriptor.length, 60);
    built_.push_back({start_cycle, start_cycle + uint64_t((length + 7) / 8) - 1});
    if (built_.size() > 16) built_.erase(built_.begin());
  }

  // The frame takes the configuration of the cycle it is offered
  SessionConfig config;
  if (config_at(order->session, offer_cycle(*order), config)) {
    order->peer_mac = config.peer_mac;
    order->peer_ip = config.peer_ip;
    order->peer_port = config.peer_port;
    order->tag_mode = config.tag_mode;
    order->vid = config.vid;
    order->svid = config.svid;
  }
  if (!urgency_log.empty()) {
    order->urgency_taken = true;
    order->urgency_values = urgency_at(order->urgency, offer_cycle(*order));
  }
}

// The offer comes the cycle after the request, or when the last beat of the
// frame ahead leaves the unit (the cycle after its abort decision or late
// field when one came inside the frame), or with speculation off two cycles
// after the commit, whichever is latest. An order that becomes eligible in
// cycle t is named by the start order from t and offered from t+1, so a
// restarted order, whose change passes its checks in the cycle after it
// entered the admission pipeline, is offered again no sooner than three
// cycles after that entry.
uint64_t OrderReference::offer_cycle(const OrderModel& order) const {
  uint64_t offer = order.request_cycle + 1;
  for (const DecisionEvent& d : order.decisions)
    if (d.op == DEC_CHANGE && d.taken) offer = std::max(offer, d.entry + 3);
  for (const auto& frame : built_) {
    if (frame.first >= order.start) continue;
    if (frame.second > offer && frame.second < order.start) offer = frame.second;
  }
  if (!order.spec) {
    for (const DecisionEvent& d : order.decisions)
      if (d.op == DEC_COMMIT) {
        offer = std::max(offer, d.cycle + 2);
        break;
      }
  }
  return offer;
}

void OrderReference::config_written(int session, uint64_t access) {
  SessionModel& s = sessions[size_t(session)];
  SessionConfig config;
  config.from_cycle = access + 1;
  config.peer_mac = s.peer_mac;
  config.peer_ip = s.peer_ip;
  config.peer_port = s.peer_port;
  config.tag_mode = s.tag_mode;
  config.vid = s.vid;
  config.svid = s.svid;
  s.config_log.push_back(config);
}

bool OrderReference::config_at(int session, uint64_t cycle, SessionConfig& config) const {
  const std::vector<SessionConfig>& log = sessions[size_t(session)].config_log;
  for (auto it = log.rbegin(); it != log.rend(); ++it) {
    if (it->from_cycle <= cycle) {
      config = *it;
      return true;
    }
  }
  return false;
}

void OrderReference::urgency_written(uint64_t access) {
  urgency_log.push_back({access + 1, global.urgency});
}

UrgencyModel OrderReference::urgency_at(int urgency, uint64_t cycle) const {
  for (auto it = urgency_log.rbegin(); it != urgency_log.rend(); ++it)
    if (it->from_cycle <= cycle) return it->urgency[size_t(urgency & 7)];
  return global.urgency[size_t(urgency & 7)];
}

void OrderReference::lane_seen(uint8_t tag, int lane) {
  OrderModel* order = live(tag);
  if (order) order->start_lane = lane;
}

// =============================================================================
// Deadlines
// =============================================================================

int OrderReference::tag_bytes(int session) const {
  int mode = sessions[size_t(session)].tag_mode;
  return mode == 1 ? 4 : mode == 2 ? 8 : 0;
}

int OrderReference::tag_bytes(const OrderModel& order) {
  return order.tag_mode == 1 ? 4 : order.tag_mode == 2 ? 8 : 0;
}

int OrderReference::wire_length(const OrderModel& order) const {
  int untagged = std::max(order.header + order.descriptor.length, 60);
  return untagged + tag_bytes(order);
}

uint64_t OrderReference::field_deadline(const OrderModel& order, int index) const {
  const TemplateModel& t = order.descriptor;
  uint64_t own = order.start + uint64_t(beat_of(order.header + t.field_offset[size_t(index)])) - 1;
  if (!t.compensation) return std::min(own, order.start + 5);
  uint64_t comp = order.start + uint64_t(beat_of(order.header + t.comp_offset)) - 1;
  return std::min(own, comp);
}

uint64_t OrderReference::decision_deadline(const OrderModel& order) const {
  return order.start + 2 + uint64_t(wire_length(order) / 8);
}

// A lane-4 start moves the FCS one cycle later when L mod 8 >= 4, while the
// decision deadline stays at D.
uint64_t OrderReference::fcs_cycle(const OrderModel& order) const {
  int lane4 = order.start_lane == 4 ? 1 : 0;
  return order.start + 3 + uint64_t((wire_length(order) + 4 * lane4) / 8);
}

uint32_t OrderReference::bound_seq(const OrderModel& order) const {
  uint32_t seq = sessions[size_t(order.session)].next_seq;
  for (const auto& entry : live_) {
    const OrderModel& other = entry.second;
    if (other.session != order.session || !other.started || other.start >= order.start) continue;
    if (outcome(other).code == END_COMMITTED) seq += uint32_t(other.descriptor.length);
  }
  return seq;
}

// =============================================================================
// Outcome
// =============================================================================

Outcome OrderReference::outcome(const OrderModel& order) const {
  Outcome result;
  struct Event {
    uint64_t cycle;
    int      kind;  // 0 abort, 1 change, 2 commit, 3 field
    size_t   index;
  };
  std::vector<Event> events;
  for (size_t i = 0; i < order.decisions.size(); i++) {
    const DecisionEvent& d = order.decisions[i];
    events.push_back({d.cycle, d.op == DEC_ABORT ? 0 : d.op == DEC_CHANGE ? 1 : 2, i});
  }
  for (size_t i = 0; i < order.fields.size(); i++) events.push_back({order.fields[i].cycle, 3, i});
  std::stable_sort(events.begin(), events.end(), [](const Event& a, const Event& b) {
    return a.cycle != b.cycle ? a.cycle < b.cycle : a.kind < b.kind;
  });

  if (order.forced_end != 0xff && (!order.started || order.grant_withdrawn)) {
    result.code = order.forced_end;
    result.on_wire = false;
    return result;
  }

  const OrderModel& working = order;
  bool              committed = false;
  bool       aborted = false;
  for (const Event& e : events) {
    if (!order.started) {
      if (e.kind == 1 && (order.decisions[e.index].replaced || order.decisions[e.index].waiting))
        continue;
      if (e.kind == 0 || (e.kind == 1 && !order.decisions[e.index].taken)) {
        result.code = e.kind == 0 ? END_ABORT : END_TEMPLATE;
        result.cause_cycle = e.cycle;
        result.on_wire = false;
        return result;
      }
      if (e.kind == 2) committed = true;
      continue;
    }
    uint64_t deadline = decision_deadline(working);
    if (e.kind == 0 && e.cycle <= deadline) {
      result.code = END_ABORT;
      result.cause_cycle = e.cycle;
      result.error_by = e.cycle + 1;
      result.error_exact = true;
      aborted = true;
    } else if (e.kind == 1 && e.cycle <= deadline && !order.decisions[e.index].taken &&
               !order.decisions[e.index].replaced && !order.decisions[e.index].waiting) {
      result.code = END_TEMPLATE;
      result.cause_cycle = e.cycle;
      result.error_by = e.cycle + 2;
      aborted = true;
    } else if (e.kind == 2 && e.cycle <= deadline) {
      committed = true;
    } else if (e.kind == 3) {
      const FieldEvent& f = order.fields[e.index];
      if (!(working.descriptor.field_enable >> f.index & 1)) continue;
      bool with_commit = false;
      for (const DecisionEvent& d : order.decisions)
        if (d.op == DEC_COMMIT && d.cycle == e.cycle) with_commit = true;
      if (late_field_meets_commit_ignored && with_commit) continue;
      if (e.cycle >= deadline) continue;
      if (e.cycle > field_deadline(working, f.index)) {
        result.code = END_LATE_FIELD;
        result.cause_cycle = e.cycle;
        result.error_by = e.cycle + 2;
        result.error_exact = true;
        aborted = true;
      }
    }
    if (aborted) break;
  }

  if (!order.started) {
    result.code = committed ? END_COMMITTED : END_SILENT;
    result.on_wire = false;
    return result;
  }
  if (aborted) {
    result.on_wire = result.cause_cycle > order.start + 1;
    return result;
  }
  if (committed) {
    result.code = END_COMMITTED;
    return result;
  }
  result.code = END_SILENT;
  result.cause_cycle = fcs_cycle(order) - 1;
  result.error_by = fcs_cycle(order);
  result.error_exact = true;
  return result;
}

// =============================================================================
// Frames
// =============================================================================

Bytes OrderReference::untagged_frame(const OrderModel& order) const {
  const SessionModel&  s = sessions[size_t(order.session)];
  const TemplateModel& t = order.descriptor;

  // Late fields taken before their deadline, the later value winning
  std::array<uint8_t, TEMPLATE_BYTES> payload = t.payload;
  std::vector<FieldEvent> fields = order.fields;
  std::stable_sort(fields.begin(), fields.end(),
                   [](const FieldEvent& a, const FieldEvent& b) { return a.cycle < b.cycle; });
  for (const FieldEvent& f : fields) {
    if (!(t.field_enable >> f.index & 1)) continue;
    if (order.started && f.cycle > field_deadline(order, f.index)) continue;
    for (int i = 0; i < t.field_length[size_t(f.index)]; i++) {
      payload[size_t(t.field_offset[size_t(f.index)] + i)] = uint8_t(f.value >> (8 * i));
    }
  }

  Segment seg;
  seg.dst = order.peer_mac;
  seg.src = global.local_mac;
  seg.src_ip = global.local_ip;
  seg.dst_ip = order.peer_ip;
  seg.src_port = s.local_port;
  seg.dst_port = order.peer_port;
  seg.seq = order.ended ? order.seq : bound_seq(order);
  seg.ack = s.rcv_nxt;
  seg.flags = TCP_FLAG_ACK | TCP_FLAG_PSH;
  seg.window = global.rcv_window;
  if (order.header == HEADER_TS_BYTES) {
    seg.options.ts_valid = true;
    seg.options.tsval = order.tsval;
    seg.options.tsecr = s.ts_recent;
  }

  // Checksum from predicted values, then the compensation field absorbs
  // the difference
  seg.payload.assign(t.payload.begin(), t.payload.begin() + t.length);
  if (t.compensation && comp_zero_prediction) {
    seg.payload[size_t(t.comp_offset)] = 0;
    seg.payload[size_t(t.comp_offset) + 1] = 0;
  }
  Bytes predicted = build_segment(seg);
  seg.payload.assign(payload.begin(), payload.begin() + t.length);
  Bytes frame = build_segment(seg);
  if (t.compensation) {
    size_t l4 = 34;
    size_t checksum_at = l4 + 16;
    size_t comp_at = size_t(order.header + t.comp_offset);
    frame[checksum_at] = predicted[checksum_at];
    frame[checksum_at + 1] = predicted[checksum_at + 1];
    frame[comp_at] = 0;
    frame[comp_at + 1] = 0;
    size_t   tcp_length = size_t(order.header - 34 + t.length);
    uint32_t sum = (order.peer_ip >> 16) + (order.peer_ip & 0xffff) + (global.local_ip >> 16) +
                   (global.local_ip & 0xffff) + 6 + uint32_t(tcp_length);
    uint16_t rest = ones_fold(ones_sum(&frame[l4], tcp_length, sum));
    uint16_t value = uint16_t(~rest);
    frame[comp_at] = uint8_t(value >> 8);
    frame[comp_at + 1] = uint8_t(value);
  }
  return frame;
}

Bytes OrderReference::tag_frame(const Bytes& untagged, int session, int urgency) const {
  const SessionModel& s = sessions[size_t(session)];
  return tag_frame(untagged, s.tag_mode, s.vid, s.svid, urgency);
}

Bytes OrderReference::tag_frame(const Bytes& untagged, int tag_mode, uint16_t vid, uint16_t svid,
                                int urgency) const {
  return tag_frame(untagged, tag_mode, vid, svid, global.urgency[size_t(urgency & 7)]);
}

Bytes OrderReference::tag_frame(const Bytes& untagged, int tag_mode, uint16_t vid, uint16_t svid,
                                const UrgencyModel& u) const {
  Bytes frame = untagged;

  // DSCP rewrite with a fresh IP header checksum
  if (global.dscp_enable && frame.size() >= 34 && get16(frame, 12) == TYPE_IPV4) {
    frame[15] = uint8_t(u.dscp << 2 | (frame[15] & 3));
    frame[24] = 0;
    frame[25] = 0;
    put16(frame, 24, ip_header_checksum(&frame[14], 20));
  }

  auto tci = [&](uint16_t vid) { return uint16_t(u.pcp << 13 | (u.dei ? 1 : 0) << 12 | vid); };
  Bytes tags;
  if (tag_mode == 1) {
    tags = {0x81, 0x00, uint8_t(tci(vid) >> 8), uint8_t(tci(vid))};
  } else if (tag_mode == 2) {
    tags = {0x88, 0xA8, uint8_t(tci(svid) >> 8), uint8_t(tci(svid)),
            0x81, 0x00, uint8_t(tci(vid) >> 8),  uint8_t(tci(vid))};
  }
  frame.insert(frame.begin() + 12, tags.begin(), tags.end());
  return frame;
}

Bytes OrderReference::wire_frame(const OrderModel& order) const {
  if (order.urgency_taken)
    return tag_frame(untagged_frame(order), order.tag_mode, order.vid, order.svid,
                     order.urgency_values);
  return tag_frame(untagged_frame(order), order.tag_mode, order.vid, order.svid, order.urgency);
}

// =============================================================================
// End
// =============================================================================

void OrderReference::end(uint8_t tag, uint8_t code, uint64_t cycle) {
  OrderModel* order = live(tag);
  if (!order) return;
  order->seq = bound_seq(*order);
  order->ended = true;
  order->end_code = code;
  order->end_cycle = cycle;
  SessionModel& s = sessions[size_t(order->session)];
  if (code == END_COMMITTED) s.next_seq += uint32_t(order->descriptor.length);
  TemplateModel& t = s.templates[size_t(order->tpl)];
  if (t.in_use > 0) t.in_use--;
  history_.push_back(*order);
  live_.erase(tag);
}

void OrderReference::reset() {
  live_.clear();
  built_.clear();
  waiting_changes_.clear();
  for (SessionModel& s : sessions) {
    s.established = false;
    for (TemplateModel& t : s.templates) {
      t.valid = false;
      t.in_use = 0;
    }
  }
}

}  // namespace tmb_tb
