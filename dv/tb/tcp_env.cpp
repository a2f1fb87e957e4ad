// =============================================================================
// tcp_env.cpp : engine, link and peer TCP wired for receive tests
// =============================================================================

#include "tcp_env.h"

#include <sys/stat.h>

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <functional>

namespace tmb_tcp_tb {

using tmb_tb::AxisBeat;
using tmb_tb::AxisPins;

static AxisPins rxp_pins(Vtmb_top& d) {
  AxisPins pins;
  pins.valid = &d.rxp_tvalid;
  pins.ready = &d.rxp_tready;
  pins.get   = [&d]() {
    AxisBeat beat;
    beat.data = d.rxp_tdata;
    beat.keep = d.rxp_tkeep;
    beat.last = d.rxp_tlast;
    beat.user = d.rxp_tuser;
    return beat;
  };
  return pins;
}

static AxisPins hrx_pins(Vtmb_top& d) {
  AxisPins pins;
  pins.valid = &d.hrx_tvalid;
  pins.ready = &d.hrx_tready;
  pins.get   = [&d]() {
    AxisBeat beat;
    beat.data = d.hrx_tdata;
    beat.keep = d.hrx_tkeep;
    beat.last = d.hrx_tlast;
    beat.user = tmb_tb::get_bits(d.hrx_tuser);
    return beat;
  };
  return pins;
}

static LinkSwitches quiet_link() { return LinkSwitches(); }

// =============================================================================
// Receive load bound
// =============================================================================

const char* RxLoadRule::term_name(int term) {
  static const char* const names[TERMS] = {"F_j + 15 + d_j", "P_(j-1) + 7",     "E_i + 7 of P\"_j",
                                           "P_j: M_j + 7",   "X_q(j) + 4",      "E_h + 7 of E_j",
                                           "Z_jk + 8 of E_j", "G_j: M_j + 1",   "G_j: W_j"};
  return term >= 0 && term < TERMS ? names[term] : "?";
}

size_t RxLoadRule::add(uint64_t F, int d, int session, int removed) {
  RxLoadBound bound;
  bound.F       = F;
  bound.d       = d;
  bound.session = session;
  bound.c       = removed;
  segments_.push_back(bound);
  flags_.push_back(Flags());
  return segments_.size() - 1;
}

// A final segment that changes takes the final state back to it, and the
// next advance settles it and every later segment again
void RxLoadRule::revise(size_t j, int removed) {
  if (j >= segments_.size() || segments_[j].c == removed) return;
  segments_[j].c = removed;
  if (j >= first_open_) return;
  first_open_ = j;
  last_removal_.clear();
  removal_max_ = 0;
  aside_.clear();
  for (size_t k = 0; k < j; k++) {
    const RxLoadBound& bound = segments_[k];
    if (bound.aside && bound.E + 7 > segments_[j].F + 15) aside_.push_back(k);
    if (bound.c > 0) {
      last_removal_[bound.session] = k;
      removal_max_                 = std::max(removal_max_, bound.X);
    }
  }
}

void RxLoadRule::advance(uint64_t known) {
  if (!any_known_ || known > known_) known_ = known;
  any_known_  = true;
  size_t size = segments_.size();

  // Segments from the first open one, in the order of j
  if (first_open_ < size) {
    aside_.erase(std::lower_bound(aside_.begin(), aside_.end(), first_open_), aside_.end());
    std::map<int, size_t> last           = last_removal_;
    uint64_t              removal_max    = removal_max_;
    bool                  removals_final = true;
    bool                  prefix         = true;
    for (size_t j = first_open_; j < size; j++) {
      settle(j, last, removal_max, removals_final);
      const RxLoadBound& bound = segments_[j];
      bool               done  = flags_[j].x;
      if (bound.aside) aside_.push_back(j);
      if (bound.c > 0) {
        last[bound.session] = j;
        removal_max         = std::max(removal_max, bound.X);
        removals_final      = removals_final && done;
      }
      prefix = prefix && done;
      if (prefix) {
        first_open_ = j + 1;
        if (bound.c > 0) {
          last_removal_[bound.session] = j;
          removal_max_                 = removal_max;
        }
      }
    }
  }

  // E_i + 7 no longer matters once it is below F + 15 of every open and
  // later segment
  uint64_t floor = known_ + 16;
  if (first_open_ < size) floor = std::min(floor, segments_[first_open_].F + 15);
  aside_.erase(std::remove_if(aside_.begin(), aside_.end(),
                              [&](size_t i) { return i < first_open_ && segments_[i].E + 7 <= floor; }),
               aside_.end());
}

// One segment from the state of the segments before it. A bound is final
// when every value it reads is final and no later segment can change it:
// segments not yet added end after known_.
void RxLoadRule::settle(size_t j, const std::map<int, size_t>& last, uint64_t removal_max, bool removals_final) {
  RxLoadBound& bound           = segments_[j];
  Flags&       flags           = flags_[j];
  uint64_t     values[TERMS]   = {};
  bool         chain[2]        = {false, false};
  bool         fixed           = bound.F <= known_;

  // P'_j
  values[OWN] = bound.own();
  if (j > 0) {
    values[PREVIOUS] = segments_[j - 1].P + 7;
    fixed            = fixed && flags_[j - 1].p;
  }
  uint64_t first_taken = std::max(values[OWN], values[PREVIOUS]);

  // Smallest value that meets a line of the terms E_i + step: start from
  // the floor and count every term whose L_i lies below the value reached,
  // and the terms of `later` for that value, until none is added. A term
  // that is final and not above the floor can't move the value and is
  // passed over.
  auto fixed_point = [&](uint64_t floor, uint64_t step, const std::function<uint64_t(uint64_t)>& later,
                         uint64_t& term, bool& bridged) {
    uint64_t value = floor;
    for (;;) {
      uint64_t next = later ? std::max(floor, later(value)) : floor;
      for (size_t i : aside_) {
        if (i >= j) break;
        const RxLoadBound& earlier = segments_[i];
        if (flags_[i].e && earlier.E + step <= floor) continue;
        if (earlier.L < value) next = std::max(next, earlier.E + step);
      }
      if (next == value) break;
      value = next;
    }
    term = 0;
    for (size_t i : aside_) {
      if (i >= j) break;
      const RxLoadBound& earlier = segments_[i];
      if (flags_[i].e && earlier.E + step <= floor) continue;
      if (earlier.L >= value) continue;
      term  = std::max(term, earlier.E + step);
      fixed = fixed && flags_[i].e;
      if (earlier.L >= floor && earlier.E + step > floor) bridged = true;
    }
    return value;
  };

  // P"_j and P_j
  uint64_t judged_first = fixed_point(first_taken, 7, nullptr, values[READY_ASIDE], chain[0]);
  bound.lock            = removal_max + 7 > judged_first;
  fixed                 = fixed && removals_final;
  if (bound.lock) values[LOCK] = judged_first + 1;
  bound.P = judged_first + (bound.lock ? 1 : 0);
  flags.p = fixed;

  // E_j
  auto found  = last.find(bound.session);
  bound.aside = found != last.end();
  bound.E     = bound.P;
  bound.L     = 0;
  bound.ahead = 0;
  bound.Z     = 0;
  if (bound.aside) {
    bound.q                  = found->second;
    const RxLoadBound& owner = segments_[bound.q];
    fixed                    = fixed && flags_[bound.q].x;
    bound.L = std::max(owner.F + 17 + uint64_t(owner.d) + 3 * uint64_t(owner.c), bound.F + 13 + uint64_t(bound.d)) + 4;
    values[SAME_SESSION] = owner.X + 4;
    uint64_t judged      = std::max(bound.P, values[SAME_SESSION]);

    // Z_jk in the order of k, for the later segments with
    // F_k + 11 + d_k < E_j at the value reached. Each Z_jk reads
    // Z_j(k-1), so every one up to the last counted must be final.
    std::vector<uint64_t> ahead;
    bool                  unused    = false;
    auto                  rxd_ahead = [&](uint64_t value) {
      uint64_t term = 0;
      for (size_t k = j + 1; k < segments_.size() && segments_[k].F + 12 <= value; k++) {
        if (segments_[k].F + 12 + uint64_t(segments_[k].d) > value) continue;
        while (ahead.size() < k - j) {
          const RxLoadBound& later = segments_[j + 1 + ahead.size()];
          uint64_t           floor = std::max(later.F + 16 + uint64_t(later.d), owner.X + 12);
          if (!ahead.empty()) floor = std::max(floor, ahead.back() + 8);
          uint64_t from_aside = 0;
          ahead.push_back(fixed_point(floor, 8, nullptr, from_aside, unused));
        }
        term        = std::max(term, ahead[k - j - 1] + 8);
        bound.ahead = unsigned(k - j);
        bound.Z     = ahead[k - j - 1];
      }
      return term;
    };
    bound.E           = fixed_point(judged, 7, rxd_ahead, values[AHEAD_ASIDE], chain[1]);
    values[RXD_AHEAD] = rxd_ahead(bound.E);

    // A segment not yet added ends after known_, so it can't count once
    // E_j is at most known_ + 12
    fixed = fixed && known_ + 12 >= bound.E;
  }
  flags.e = fixed;

  // G_j, D_j, X_j and T_j
  bound.W = 0;
  if (bound.c > 0) {
    values[HAND_OFF] = removal_max + 1;
    fixed            = fixed && removals_final;
    if (bound.aside) {
      for (size_t r = j + 1; r < segments_.size() && segments_[r].F + 15 <= bound.E; r++)
        if (segments_[r].c > 0 && segments_[r].own() <= bound.E) bound.W += 4 * uint64_t(segments_[r].c) + 5;
      fixed = fixed && known_ + 15 >= bound.E;
    }
    values[LATER_REMOVALS] = bound.W;
    bound.G                = std::max(bound.E + 1, values[HAND_OFF]) + bound.W;
    bound.D                = bound.G + 4 * uint64_t(bound.c);
    bound.X                = bound.D + 4;
    bound.T                = bound.D + 2;
  } else {
    bound.G = 0;
    bound.D = bound.E;
    bound.X = 0;
    bound.T = bound.E + 1;
  }
  flags.x = fixed;
  if (fixed && !flags.noted) {
    flags.noted = true;
    note(bound, values, chain);
  }
}

// The lock adds one cycle to whichever term set P"_j, so the terms of
// P"_j are compared with those of E_j with that cycle added
void RxLoadRule::note(const RxLoadBound& bound, const uint64_t* values, const bool* chain) {
  uint64_t raised[TERMS] = {};
  for (int i = OWN; i <= RXD_AHEAD; i++) raised[i] = values[i];
  raised[LOCK] = 0;
  if (bound.lock)
    for (int i = OWN; i <= READY_ASIDE; i++)
      if (raised[i] > 0) raised[i]++;
  for (int i = OWN; i <= RXD_AHEAD; i++) {
    if (i == LOCK) continue;
    uint64_t others = 0;
    for (int k = OWN; k <= RXD_AHEAD; k++)
      if (k != i) others = std::max(others, raised[k]);
    Lead& lead = leads[i];
    if (raised[i] > others) {
      lead.alone++;
      lead.largest = std::max(lead.largest, raised[i] - others);
    }
    if (raised[i] > bound.own()) lead.excess = std::max(lead.excess, raised[i] - bound.own());
  }
  if (bound.lock) {
    locked++;
    if (bound.E == bound.P) {
      Lead& lead = leads[LOCK];
      lead.alone++;
      lead.largest = 1;
      lead.excess  = std::max(lead.excess, bound.E - bound.own());
    }
  }
  for (int k = 0; k < 2; k++)
    if (chain[k]) chained[k]++;
  if (bound.c > 0 && values[HAND_OFF] > bound.E + 1) {
    Lead& lead = leads[HAND_OFF];
    lead.alone++;
    lead.largest = std::max(lead.largest, values[HAND_OFF] - bound.E - 1);
    lead.excess  = lead.largest;
  }
  if (bound.c > 0 && bound.W > 0) {
    Lead& lead = leads[LATER_REMOVALS];
    lead.alone++;
    lead.largest = std::max(lead.largest, bound.W);
    lead.excess  = lead.largest;
  }
}

std::string RxLoadRule::report() const {
  std::string out;
  for (int term = PREVIOUS; term < TERMS; term++) {
    const Lead& lead = leads[term];
    const char* base = term == HAND_OFF ? "E_j + 1" : term == LATER_REMOVALS ? "max(E_j, M_j) + 1" : "F_j + 15 + d_j";
    if (term == LOCK) {
      out += tmb_tb::text("; %s applied %u times and set E_j %llu times (E_j above F_j + 15 + d_j by up to %llu)",
                          term_name(term), locked, (unsigned long long)lead.alone, (unsigned long long)lead.excess);
      continue;
    }
    out += tmb_tb::text("%s%s alone %llu times (lead up to %llu, above %s by up to %llu)", out.empty() ? "" : "; ",
                        term_name(term), (unsigned long long)lead.alone, (unsigned long long)lead.largest, base,
                        (unsigned long long)lead.excess);
  }
  out += tmb_tb::text("; E_i + 7 of P\"_j counted only through the fixed point in %u bounds, E_h + 7 of E_j in %u",
                      chained[0], chained[1]);
  return out;
}

// =============================================================================
// Construction
// =============================================================================

TcpEnv::TcpEnv(tmb_tb::TbEnv& environment)
    : env(environment),
      apb(environment),
      tx(environment),
      rx(environment),
      rxp(environment, "rxp", rxp_pins(environment.dut()), &environment.dut().rxp_tready),
      hrx(environment, "hrx", hrx_pins(environment.dut()), &environment.dut().hrx_tready),
      peer(mac_bytes(PEER_MAC), uint32_t(environment.seed())),
      to_peer(quiet_link(), uint32_t(environment.seed() * 3 + 1)),
      to_engine(quiet_link(), uint32_t(environment.seed() * 5 + 2)) {
  pcap_tx.open(env.run_file(".tx.pcapng"), "xgmii_tx", false);
  pcap_rx.open(env.run_file(".rx.pcapng"), "xgmii_rx", true);
  tx.set_pcap(&pcap_tx);
  rx.set_pcap(&pcap_rx);
  rxp.set_store(false);
  tx.set_store(false);

  tx.on_frame = [this](const tmb_tb::TxFrame& frame) { on_tx_frame(frame); };
  rxp.on_beat = [this](const AxisBeat& beat) { on_rxp_beat(beat); };
  hrx.on_frame = [this](const Bytes& frame, tmb_tb::u128 user) { on_hrx_frame(frame, user); };
  rx.on_sent = [this](const tmb_tb::RxSent& sent) { on_rx_sent(sent); };
  hook_  = env.on_drive([this]() { cycle_work(); });
  trace_ = env.has_plusarg("trace");
  rx_log_ = env.plusarg_int("rx_log", 0) != 0;
}

TcpEnv::~TcpEnv() { env.remove_hook(hook_); }

// =============================================================================
// Registers
// =============================================================================

void TcpEnv::start(unsigned reset_cycles) {
  env.reset(reset_cycles);
  configure_globals();
}

void TcpEnv::configure_globals() {
  apb.write_ok(TMB_REG_LOCAL_MAC_LO, uint32_t(LOCAL_MAC));
  apb.write_ok(TMB_REG_LOCAL_MAC_HI, uint32_t(LOCAL_MAC >> 32));
  apb.write_ok(TMB_REG_LOCAL_IP, LOCAL_IP);
  apb.write_ok(TMB_REG_PORT_BASE, PORT_BASE);
  apb.write_ok(TMB_REG_MSS, mss | (uint32_t(wscale) << TMB_MSS_WSCALE_SHIFT));
  apb.write_ok(TMB_REG_RCV_WINDOW, window_field);
  apb.write_ok(TMB_REG_TICK, tick_cycles);
  apb.write_ok(TMB_REG_RTO_INIT, rto_init_ticks);
  apb.write_ok(TMB_REG_RTO_MIN, rto_min_ticks);
  apb.write_ok(TMB_REG_RTO_MAX, 20000u | (8u << TMB_RTO_MAX_BACKOFF_LIMIT_SHIFT));
  apb.write_ok(TMB_REG_DELACK, delack_ticks | (delack_segs << TMB_DELACK_SEGS_SHIFT));
  apb.write_ok(TMB_REG_PERSIST, persist_ticks);
  apb.write_ok(TMB_REG_TIME_WAIT, time_wait_ticks);
}

void TcpEnv::configure_session(int s, const SessionSetup& setup) {
  uint32_t base = TMB_SESS_BASE(s);
  apb.write_ok(base + TMB_SREG_PEER_MAC_LO, uint32_t(PEER_MAC));
  apb.write_ok(base + TMB_SREG_PEER_MAC_HI, uint32_t(PEER_MAC >> 32));
  apb.write_ok(base + TMB_SREG_PEER_IP, setup.peer.ip);
  apb.write_ok(base + TMB_SREG_PORTS, setup.peer.port);
  apb.write_ok(base + TMB_SREG_VLAN, (setup.vid << TMB_SESS_VLAN_VID_SHIFT) |
                                         (setup.svid << TMB_SESS_VLAN_SVID_SHIFT) |
                                         (setup.tag_mode << TMB_SESS_VLAN_TAG_MODE_SHIFT));
  apb.write_ok(base + TMB_SREG_MODE, (setup.spec ? TMB_SESS_MODE_SPEC_EN_MASK : 0) |
                                         (setup.offer_ts ? TMB_SESS_MODE_TS_EN_MASK : 0) |
                                         (setup.offer_ws ? TMB_SESS_MODE_WS_EN_MASK : 0) |
                                         (setup.urgency << TMB_SESS_MODE_URGENCY_SHIFT));
}

void TcpEnv::command(int s, unsigned op) {
  command_setup            = env.cycle();
  tmb_tb::ApbResult result = apb.write(TMB_SESS_BASE(s) + TMB_SREG_CMD, op);
  command_complete         = result.cycle;
  if (result.error) env.error("CMD write to session " + std::to_string(s) + " refused");
}

uint32_t TcpEnv::session_register(int s, unsigned offset) {
  return apb.read_value(TMB_SESS_BASE(s) + offset);
}

unsigned TcpEnv::state(int s) {
  return session_register(s, TMB_SREG_STATE) & TMB_SESS_STATE_STATE_MASK;
}

uint64_t TcpEnv::stat(unsigned index) { return apb.read64(TMB_STAT_LO(index)); }

std::vector<uint64_t> TcpEnv::stats() {
  std::vector<uint64_t> values;
  for (unsigned i = 0; i < TMB_STAT_N; i++) values.push_back(stat(i));
  return values;
}

// =============================================================================
// Open
// =============================================================================

void TcpEnv::wait_state(int s, unsigned wanted, uint64_t limit) {
  uint64_t deadline = env.cycle() + limit;
  while (true) {
    unsigned now = state(s);
    if (now == wanted) return;
    if (env.cycle() >= deadline)
      env.fail("session " + std::to_string(s) + " in state " + std::to_string(now) +
               ", expected " + std::to_string(wanted));
    env.step(64);
  }
}

SessionSetup TcpEnv::begin_open(int s, const SessionSetup& setup) {
  SessionSetup with_peer = setup;
  if (with_peer.peer.ip == 0) with_peer.peer.ip = peer_ip(s);
  if (with_peer.peer.port == 0) with_peer.peer.port = peer_port(s);
  peer.add_session(s, with_peer.peer);
  syns.erase(s);
  model.close(s);
  configure_session(s, with_peer);
  return with_peer;
}

EngineSegment TcpEnv::open(int s, const SessionSetup& setup, uint64_t limit) {
  SessionSetup with_peer = begin_open(s, setup);
  command(s, TMB_CMD_OPEN);
  return finish_open(s, with_peer, limit);
}

EngineSegment TcpEnv::finish_open(int s, const SessionSetup& setup, uint64_t limit) {
  const PeerSessionConfig& config = setup.peer;
  env.wait_until([&]() { return peer.session(s).state == PeerState::ESTABLISHED; }, limit,
                 "session " + std::to_string(s) + " handshake");
  wait_state(s, TMB_TCP_ESTABLISHED, limit);
  if (!syns.count(s)) env.fail("session " + std::to_string(s) + " opened without a SYN seen");

  // Negotiated options
  const EngineSegment& syn = syns.at(s);
  const PeerSession&   p   = peer.session(s);
  OpenParameters       parameters;
  parameters.iss          = syn.segment.seq;
  parameters.irs          = config.iss;
  parameters.peer_mss     = config.offer_mss ? config.mss : 536;
  parameters.ws_agreed    = syn.segment.options.ws_valid && config.offer_ws;
  parameters.engine_ws    = syn.segment.options.ws;
  parameters.peer_ws      = config.ws;
  parameters.window_field = window_field;
  parameters.peer_window  = std::min<uint32_t>(p.window, 0xFFFF);
  parameters.timestamps   = syn.segment.options.ts_valid && config.offer_ts;
  parameters.engine_mss   = mss;
  model.open(s, parameters);
  tsecr_steps_[s].assign(1, {0, 0, p.syn_ack_tsval, parameters.irs + 1, SIZE_MAX});
  tsecr_floor_[s] = 0;

  if (order_model) {
    tmb_tb::SessionModel& o = order_model->sessions[size_t(s)];
    o.peer_mac    = mac_bytes(PEER_MAC);
    o.peer_ip     = config.ip;
    o.peer_port   = config.port;
    o.tag_mode    = int(setup.tag_mode);
    o.vid         = uint16_t(setup.vid);
    o.svid        = uint16_t(setup.svid);
    o.spec_enable = setup.spec;
    o.ts_enable   = setup.offer_ts;
    o.established = true;
    o.local_port  = syn.segment.src_port;
    o.next_seq    = syn.segment.seq + 1;
    o.ts_agreed   = parameters.timestamps;
    o.ts_recent   = p.syn_ack_tsval;
    sync_order_model(s);
  }
  return syn;
}

// =============================================================================
// Orders
// =============================================================================

void TcpEnv::enable_orders() {
  order_model                    = std::make_unique<tmb_tb::OrderReference>();
  order_model->global.local_mac  = mac_bytes(LOCAL_MAC);
  order_model->global.local_ip   = LOCAL_IP;
  order_model->global.rcv_window = window_field;
  orders = std::make_unique<tmb_tb::OrderPort>(env, *order_model, tx);
  orders->on_other_frame = [this](const tmb_tb::TxFrame& frame) { on_tx_frame(frame); };
  orders->on_committed   = [this](const tmb_tb::OrderRecord& record) { on_tx_frame(record.wire); };
  orders->header_slack   = [this](int s, uint64_t start, uint32_t ack, uint32_t tsecr, bool known) {
    return header_allowed(s, start, ack, tsecr, known);
  };
}

void TcpEnv::record_header_values() {
  if (!order_model || header_slack_cycles == 0) return;
  uint64_t now = env.cycle();
  for (int s = 0; s < 64; s++) {
    const tmb_tb::SessionModel& o = order_model->sessions[size_t(s)];
    if (!o.established) continue;
    std::deque<HeaderValue>& list = header_history_[s];
    if (!list.empty() && list.back().rcv_nxt == o.rcv_nxt && list.back().ts_recent == o.ts_recent)
      continue;
    list.push_back({now, o.rcv_nxt, o.ts_recent});
    // Kept long enough for an order that waits up to a stale bound between
    // its request and its grant
    while (list.size() > 2 && list[1].cycle + 4 * header_slack_cycles + 8192 < now) list.pop_front();
  }
}

// Interface section 12.6: an order offered in F + 16 + d or later carries
// the segment's acknowledgment number, and one offered in F + 24 + d or
// later its TSval
constexpr uint64_t ACK_NUMBER_LATENCY = 16;
constexpr uint64_t TSECR_LATENCY      = 24;
constexpr uint64_t CREDIT_LATENCY     = 25;
constexpr uint64_t SEGMENT_ENTRY      = 17;  // entry into the pipeline

void TcpEnv::note_header(int s, uint64_t end_cycle, int extra) {
  if (!order_model || header_slack_cycles == 0) return;
  const tmb_tb::SessionModel& o    = order_model->sessions[size_t(s)];
  std::deque<HeaderValue>&    list = header_history_[s];
  if (!list.empty() && list.back().rcv_nxt == o.rcv_nxt && list.back().ts_recent == o.ts_recent) return;
  list.push_back({end_cycle, o.rcv_nxt, o.ts_recent, extra});
}

// The header takes the session's values in the cycle O in which the frame
// is offered (interface section 6.5), which lies between the cycle after the
// request and the grant S. rcv_nxt and ts_recent only grow, and the engine
// can show a value between two of the model's, for example when a filled
// hole drains the reorder slots one after another. A segment's values can
// come later than section 12.6 gives when the receive path is busy, so the
// span reaches back header_slack_cycles before the request.
bool TcpEnv::header_allowed(int s, uint64_t start, uint32_t ack, uint32_t tsecr, bool tsecr_known) const {
  if (header_slack_cycles == 0) return false;
  auto found = header_history_.find(s);
  if (found == header_history_.end() || found->second.empty()) return false;
  uint64_t last = start - 1;
  uint64_t from = last;
  if (orders)
    for (size_t i = orders->records(); i-- > 0;) {
      const tmb_tb::OrderRecord& record = orders->record(i);
      if (record.plan.session != s || (record.start != start && record.first_start != start)) continue;
      from = std::min(from, record.request_cycle + 1);
      if (trace_) {
        std::string plan;
        for (const tmb_tb::FieldPlan& field : record.plan.fields)
          plan += tmb_tb::text(" field %d@%d%+lld", field.index, int(field.when.anchor), (long long)field.when.offset);
        for (const tmb_tb::DecisionPlan& decision : record.plan.decisions)
          plan += tmb_tb::text(" decision %d tpl %d@%d%+lld", int(decision.op), decision.tpl,
                               int(decision.when.anchor), (long long)decision.when.offset);
        env.note("  session %d order tag %u template %d: request %llu, first start %llu, start %llu, starts %d,%s",
                 s, record.plan.tag, record.plan.tpl, (unsigned long long)record.request_cycle,
                 (unsigned long long)record.first_start, (unsigned long long)record.start, record.starts,
                 plan.c_str());
      }
      break;
    }
  uint64_t ack_slack = header_ack_slack_cycles();
  uint64_t first_ack = from > ack_slack ? from - ack_slack : 0;
  uint64_t first     = from > header_slack_cycles ? from - header_slack_cycles : 0;
  const std::deque<HeaderValue>& list = found->second;

  auto visible = [&](const HeaderValue& v, uint64_t latency) {
    return v.extra < 0 ? v.cycle : v.cycle + latency + uint64_t(v.extra);
  };

  // Lowest and highest value of a field seen by an offer in [first, last]
  auto span = [&](uint64_t latency, bool of_ack, uint32_t& low, uint32_t& high) {
    bool     any      = false;
    uint64_t earliest = of_ack ? first_ack : first;
    for (size_t i = 0; i < list.size(); i++) {
      uint64_t until = i + 1 < list.size() ? visible(list[i + 1], latency) : ~uint64_t(0);
      if (visible(list[i], latency) > last || until <= earliest) continue;
      uint32_t value = of_ack ? list[i].rcv_nxt : list[i].ts_recent;
      if (!any || seq_lt(value, low)) low = value;
      if (!any || seq_gt(value, high)) high = value;
      any = true;
    }
    return any;
  };
  uint32_t ack_low = 0, ack_high = 0, ts_low = 0, ts_high = 0;
  if (!span(ACK_NUMBER_LATENCY, true, ack_low, ack_high) || !span(TSECR_LATENCY, false, ts_low, ts_high))
    return false;
  if (trace_)
    for (const HeaderValue& value : list)
      env.note("  session %d header history: cycle %llu (+%d) rcv_nxt %u ts_recent %u (offers %llu to %llu)", s,
               (unsigned long long)value.cycle, value.extra, value.rcv_nxt, value.ts_recent,
               (unsigned long long)first, (unsigned long long)last);
  bool ack_in = seq_ge(ack, ack_low) && seq_le(ack, ack_high);

  // Once the model has lost track of the shared reorder slots, the engine
  // can hold a segment that the model dropped, so any ACK up to the end of
  // the data that has reached XGMII RX is taken
  auto reached = rx_data_end_.find(s);
  if (!ack_in && model.is_open(s) && model.session(s).slots_exhausted && reached != rx_data_end_.end())
    ack_in = seq_ge(ack, ack_low) && seq_le(ack, reached->second);
  // After an ingress drop that was not placed, the engine may lack any of
  // the segments since the floor
  bool unplaced = model.is_open(s) && model.session(s).ingress_unplaced;
  if (!ack_in && unplaced && reached != rx_data_end_.end())
    ack_in = seq_ge(ack, model.session(s).ingress_floor) && seq_le(ack, reached->second);
  bool ts_in = !tsecr_known || (seq_ge(tsecr, ts_low) && seq_le(tsecr, ts_high));
  // After such a drop the engine can also take a resent segment that the
  // model judged a duplicate, so any TSval that reached XGMII RX is taken
  auto newest = rx_tsval_end_.find(s);
  uint32_t ts_reached = newest != rx_tsval_end_.end() && seq_gt(newest->second, ts_high) ? newest->second : ts_high;
  if (!ts_in && unplaced)
    ts_in = seq_ge(tsecr, model.session(s).ingress_ts_floor) && seq_le(tsecr, ts_reached);

  // Lag of a value taken by the span: cycles from the first cycle in which
  // an offer should have seen a newer value to the earliest offer of the order
  auto lag = [&](uint64_t latency, bool of_ack, uint32_t value) -> uint64_t {
    for (size_t i = 0; i < list.size(); i++) {
      if ((of_ack ? list[i].rcv_nxt : list[i].ts_recent) != value) continue;
      for (size_t j = i + 1; j < list.size(); j++) {
        if ((of_ack ? list[j].rcv_nxt : list[j].ts_recent) == value) continue;
        uint64_t shown = visible(list[j], latency);
        return shown < from ? from - shown : 0;
      }
      return 0;
    }
    return 0;
  };
  if (seq_ge(ack, ack_low) && seq_le(ack, ack_high)) note_lag(header_lag[0], lag(ACK_NUMBER_LATENCY, true, ack), s);
  if (tsecr_known && seq_ge(tsecr, ts_low) && seq_le(tsecr, ts_high))
    note_lag(header_lag[1], lag(TSECR_LATENCY, false, tsecr), s);

  if (!ack_in || !ts_in)
    env.note("session %d order frame of S %llu: ACK %u %s (span %u to %u), TSecr %u %s (span %u to %u), "
             "offers %llu to %llu",
             s, (unsigned long long)start, ack, ack_in ? "taken" : "outside", ack_low, ack_high, tsecr,
             ts_in ? "taken" : "outside", ts_low, ts_high, (unsigned long long)first, (unsigned long long)last);
  return ack_in && ts_in;
}

void TcpEnv::note_lag(HeaderLag& largest, uint64_t cycles, int s) const {
  if (cycles <= largest.cycles) return;
  largest.cycles  = cycles;
  largest.session = s;
  largest.at      = env.cycle();
}

void TcpEnv::write_template(int s, int tpl, const tmb_tb::TemplateModel& layout) {
  uint32_t data = TMB_TPL_DATA_BASE(s, tpl);
  uint32_t desc = TMB_TPL_DESC_BASE(s, tpl);
  for (int w = 0; w < int(TMB_TPL_DATA_WORDS); w++) {
    uint32_t word = 0;
    for (int i = 0; i < 4; i++) word |= uint32_t(layout.payload[size_t(4 * w + i)]) << (8 * i);
    apb.write_ok(data + 4u * uint32_t(w), word);
  }
  apb.write_ok(desc + TMB_TREG_LAYOUT,
               uint32_t(layout.length) << TMB_TPL_LAYOUT_LEN_SHIFT |
                   (layout.compensation ? TMB_TPL_LAYOUT_CSUM_MODE_MASK : 0) |
                   uint32_t(layout.comp_offset) << TMB_TPL_LAYOUT_COMP_OFFSET_SHIFT |
                   uint32_t(layout.field_enable) << TMB_TPL_LAYOUT_FIELD_EN_SHIFT);
  for (int i = 0; i < int(TMB_TEMPLATE_FIELDS); i++)
    apb.write_ok(desc + TMB_TREG_FIELD(i),
                 uint32_t(layout.field_offset[size_t(i)]) << TMB_TPL_FIELD_OFFSET_SHIFT |
                     uint32_t(std::max(layout.field_length[size_t(i)], 1) - 1)
                         << TMB_TPL_FIELD_LEN_M1_SHIFT);
  apb.write_ok(desc + TMB_TREG_CTRL, 1);
  tmb_tb::TemplateModel& held = order_model->sessions[size_t(s)].templates[size_t(tpl)];
  held                        = layout;
  held.valid                  = true;
}

size_t TcpEnv::submit_order(uint8_t tag, int s, int tpl, uint64_t request_cycle, int urgency) {
  tmb_tb::OrderPlan plan;
  plan.tag           = tag;
  plan.session       = s;
  plan.tpl           = tpl;
  plan.urgency       = urgency;
  plan.request_cycle = request_cycle;
  plan.decisions.push_back({tmb_tb::DEC_COMMIT, tpl, {tmb_tb::Anchor::DECISION_DEADLINE, 0}});
  return orders->submit(plan);
}

// The order model predicts admission and frame contents from the session
// state the engine has been told, so it follows every segment that reaches
// the engine.
void TcpEnv::sync_order_model(int s) {
  if (!order_model || !model.is_open(s) || hold_order_sync) return;
  tmb_tb::SessionModel& o = order_model->sessions[size_t(s)];
  const ModelSession&   m = model.session(s);
  o.rcv_nxt               = m.rcv_nxt;
  o.snd_una               = m.snd_una;
  o.peer_window           = m.peer_window;
  o.cwnd                  = m.cwnd;
  if (on_sync) on_sync(s);
}

void TcpEnv::commit_order_records() {
  if (!orders) return;
  std::vector<const tmb_tb::OrderRecord*> ended;
  for (size_t i = 0; i < orders->records(); i++) {
    const tmb_tb::OrderRecord& record = orders->record(i);
    if (record.ended && record.end_code == tmb_tb::END_COMMITTED) ended.push_back(&record);
  }
  std::sort(ended.begin(), ended.end(), [](const tmb_tb::OrderRecord* a, const tmb_tb::OrderRecord* b) {
    return a->end_cycle < b->end_cycle;
  });
  for (const tmb_tb::OrderRecord* record : ended)
    sequence.commit(record->end_cycle, record->plan.session, record->end_seq,
                    uint32_t(record->length));
}

// Template of `length` bytes with no late fields
tmb_tb::TemplateModel order_template(int length, uint8_t seed) {
  tmb_tb::TemplateModel layout;
  layout.length = length;
  for (int i = 0; i < tmb_tb::TEMPLATE_BYTES; i++) layout.payload[size_t(i)] = uint8_t(seed + 11 * i);
  return layout;
}

SessionSetup order_setup(tmb_tb::TbEnv& env, int s) {
  SessionSetup setup;
  setup.peer.ip       = peer_ip(s);
  setup.peer.port     = peer_port(s);
  setup.peer.iss      = uint32_t(env.random(0, 0xFFFFFFFFu));
  setup.peer.offer_ws = false;
  setup.peer.offer_ts = false;
  setup.offer_ts      = false;
  return setup;
}

// =============================================================================
// Per-cycle link and peer
// =============================================================================

void TcpEnv::cycle_work() {
  if (env.in_reset()) return;
  uint64_t cycle = env.cycle();
  record_header_values();

  while (to_peer.ready(cycle)) {
    tmb_tb::ParsedSegment parsed = tmb_tb::parse_segment(to_peer.pop());
    int                   to     = parsed.ok ? peer.receive(cycle, parsed.segment) : -1;
    if (trace_ && parsed.ok && !parsed.segment.payload.empty())
      env.note("to peer session %d seq %u len %zu ack %u, peer state %d rcv_nxt %u snd_una %u snd_max %u", to,
               parsed.segment.seq, parsed.segment.payload.size(), parsed.segment.ack,
               to < 0 ? -1 : int(peer.session(to).state), to < 0 ? 0 : peer.session(to).rcv_nxt,
               to < 0 ? 0 : peer.session(to).snd_una, to < 0 ? 0 : peer.session(to).snd_max);
  }
  peer.hold_resends = resend_backlog_frames != 0 && rx_queued_id_ > rx_done_id_ + resend_backlog_frames;
  peer.poll(cycle);
  while (peer.has_output()) {
    Bytes                 frame  = peer.pop_output();
    tmb_tb::ParsedSegment parsed = tmb_tb::parse_segment(frame);
    to_engine.push(cycle, frame, parsed.ok && !parsed.segment.payload.empty());
  }
  while (!hold_link && to_engine.ready(cycle)) rx_queued_id_ = rx.send(to_engine.pop());
  if (follow_timeouts && orders) follow_timeout_admission();
  if (track_ingress_drops) poll_ingress_drops();
}

// =============================================================================
// Retransmission timeouts
// =============================================================================

// The expiry changes the credit at once, but the retransmission can wait
// behind order frames, so an admission answer in between is checked here,
// ahead of the order port's own check in the sample phase.
void TcpEnv::follow_timeout_admission() {
  uint64_t now = env.cycle();
  for (auto it = timeout_taken_.begin(); it != timeout_taken_.end();) {
    int s = it->first;
    // A retransmit request is dropped once nothing is outstanding
    if (!model.is_open(s) || model.session(s).snd_una == model.session(s).snd_max) {
      it = timeout_taken_.erase(it);
    } else if (now > it->second + timeout_slack) {
      env.error("session " + std::to_string(s) + ": admission WINDOW in cycle " +
                std::to_string(it->second) + " taken as a timeout, but no retransmission followed within " +
                std::to_string(timeout_slack) + " cycles");
      it = timeout_taken_.erase(it);
    } else {
      ++it;
    }
  }

  Vtmb_top& d = env.dut();
  if (!d.ord_sts_tvalid) return;
  tmb_tb::BitUnpacker status(tmb_tb::get_bits(d.ord_sts_tdata), 67);
  bool    adm_valid = status.field(1);
  uint8_t tag       = uint8_t(status.field(8));
  uint8_t code      = uint8_t(status.field(4));
  if (!adm_valid || code != tmb_tb::ADM_WINDOW) return;

  for (size_t i = orders->records(); i-- > 0;) {
    tmb_tb::OrderRecord& record = orders->record(i);
    if (record.plan.tag != tag || record.admission != 0xff) continue;
    if (record.request_cycle + 2 != now) return;
    uint8_t expected = record.expected_admission;
    int     s        = record.plan.session;
    if (expected != tmb_tb::ADM_RING && expected != tmb_tb::ADM_ACCEPTED) return;
    if (!model.is_open(s) || timeout_taken_.count(s)) return;
    const ModelSession& m = model.session(s);
    if (m.snd_una == m.snd_max) return;

    // Credit with cwnd at one SMSS, as after an expiry
    const tmb_tb::SessionModel& o = order_model->sessions[size_t(s)];
    int64_t length   = o.templates[size_t(record.plan.tpl)].length;
    int64_t reserved = int64_t(order_model->reserved(s));
    if (const tmb_tb::OrderModel* self = order_model->live(tag)) reserved -= self->descriptor.length;
    int64_t flight = int64_t(uint32_t(o.next_seq - o.snd_una));
    int64_t window = std::max<int64_t>(int64_t(std::min(o.peer_window, m.mss)) - flight, 0) - reserved;
    if (length <= window) return;

    model.timeout(s);
    timeout_taken_[s] = record.request_cycle;
    sync_order_model(s);
    if (expected == tmb_tb::ADM_ACCEPTED) order_model->end(tag, tmb_tb::END_ABORT, now);
    record.expected_admission = code;
    if (trace_) env.note("session %d: admission WINDOW taken as a timeout", s);
    return;
  }
}

void TcpEnv::retransmission_seen(int s, uint32_t seq, uint32_t length, uint64_t start) {
  auto taken = timeout_taken_.find(s);
  if (taken != timeout_taken_.end()) {
    timeout_taken_.erase(taken);
    return;
  }
  if (!model.retransmission_is_timeout(s, seq, start, length)) return;
  model.timeout(s);
  sync_order_model(s);
}

void TcpEnv::inject(const Bytes& frame, const tmb_tb::RxOptions& options) { rx.send(frame, options); }

bool TcpEnv::quiet() const {
  if (to_peer.in_flight() || to_engine.in_flight() || peer.has_output() || !rx.idle() ||
      tx.in_frame())
    return false;
  for (int s = 0; s < 64; s++) {
    if (!peer.has_session(s)) continue;
    const PeerSession& p = peer.session(s);
    if (p.state == PeerState::CLOSED || p.state == PeerState::RESET || p.state == PeerState::LISTEN)
      continue;
    if (!p.to_send.empty() || p.snd_una != p.snd_max || p.ack_pending) return false;
  }

  // Engine data on the wire and not yet acknowledged waits for its
  // retransmission, which can be a full RTO away
  if (orders && !orders->quiet()) return false;
  for (int s = 0; s < 64; s++)
    if (model.is_open(s) && seq_lt(model.session(s).snd_una, model.session(s).snd_max)) return false;
  return true;
}

// What keeps the run from being quiet, for the log of a timeout
void TcpEnv::report_busy() {
  env.note("busy: link to peer %d, to engine %d, peer output %d, rx idle %d, tx in frame %d, orders quiet %d",
           to_peer.in_flight() ? 1 : 0, to_engine.in_flight() ? 1 : 0, peer.has_output() ? 1 : 0,
           rx.idle() ? 1 : 0, tx.in_frame() ? 1 : 0, !orders || orders->quiet() ? 1 : 0);
  for (int s = 0; s < 64; s++) {
    if (peer.has_session(s)) {
      const PeerSession& p = peer.session(s);
      if (!p.to_send.empty() || p.snd_una != p.snd_max || p.ack_pending)
        env.note("busy: peer session %d state %d to_send %zu snd_una %u snd_max %u ack_pending %d rcv_nxt %u",
                 s, int(p.state), p.to_send.size(), p.snd_una, p.snd_max, p.ack_pending ? 1 : 0, p.rcv_nxt);
    }
    if (model.is_open(s) && seq_lt(model.session(s).snd_una, model.session(s).snd_max))
      env.note("busy: model session %d snd_una %u snd_max %u, SND_UNA 0x%08x SND_MAX 0x%08x STATE %u", s,
               model.session(s).snd_una, model.session(s).snd_max, session_register(s, TMB_SREG_SND_UNA),
               session_register(s, TMB_SREG_SND_MAX), state(s));
  }
}

void TcpEnv::run_until_quiet(uint64_t limit, const std::string& what) {
  run_until_quiet(limit, what, nullptr);
}

void TcpEnv::run_until_quiet(uint64_t limit, const std::string& what, const std::function<bool()>& progress) {
  uint64_t deadline = env.cycle() + limit;
  uint64_t calm     = 0;
  while (calm < 2000) {
    if (progress && progress()) deadline = env.cycle() + limit;
    if (env.cycle() >= deadline) {
      report_busy();
      env.fail("timeout after " + std::to_string(limit) + " cycles: " + what);
    }
    env.step();
    calm = quiet() ? calm + 1 : 0;
  }
}

// =============================================================================
// Observation
// =============================================================================

void TcpEnv::on_tx_frame(const tmb_tb::TxFrame& frame) {
  if (on_any_frame) on_any_frame(frame);
  Bytes body = frame.payload_without_fcs();
  bool  good = frame.fcs_ok && !frame.aborted && frame.terminated;
  checksums.frame(frame.start_cycle, body, good);
  if (!good) return;
  if (body.size() >= 14 && tmb_tb::get16(body, 12) == tmb_tb::TYPE_MACCTL) {
    pause_frames_seen++;
    return;
  }
  tmb_tb::ParsedSegment parsed = tmb_tb::parse_segment(body);
  if (!parsed.ok) return;
  const Segment& f = parsed.segment;
  EngineSegment  seen;
  seen.cycle   = frame.start_cycle;
  seen.session = peer.find_session(f.dst_ip, f.dst_port);
  seen.segment = f;
  segments.push_back(seen);
  if (trace_) env.note("tx session %d %s", seen.session, describe(f).c_str());
  int s = seen.session;

  if ((f.flags & FLAG_SYN) && s >= 0) {
    if (!syns.count(s)) {
      syns[s] = seen;
      sequence.open(s, f.seq);
      bytes.open(s, f.seq);
    }
  }
  if (s >= 0 && !f.payload.empty()) {
    if (follow_timeouts && model.is_open(s) && seq_lt(f.seq, model.session(s).snd_max))
      retransmission_seen(s, f.seq, uint32_t(f.payload.size()), frame.start_cycle);
    bytes.segment(frame.start_cycle, s, f.seq, f.payload);
    model.sent(s, f.seq, uint32_t(f.payload.size()), frame.start_cycle);
  }

  if (check_control_tsecr && s >= 0 && f.payload.empty() && (f.flags & FLAG_ACK) &&
      !(f.flags & (FLAG_SYN | FLAG_RST)) && f.options.ts_valid)
    check_tsecr(s, f, frame.start_cycle);
  if (f.payload.empty()) control_starts_.push_back(frame.start_cycle);

  // ACK field never runs ahead of what reached the engine
  if (check_acks && s >= 0 && model.is_open(s) && (f.flags & FLAG_ACK)) {
    const ModelSession& m = model.session(s);
    if (seq_gt(f.ack, m.rcv_nxt) && !m.slots_exhausted)
      env.error("session " + std::to_string(s) + ": engine ACK " + std::to_string(f.ack) +
                " beyond the model's rcv_nxt " + std::to_string(m.rcv_nxt));
  }
  to_peer.push(frame.end_cycle, body, !f.payload.empty());
}

// One line per frame that ended on XGMII RX, for tracing the receive path
void TcpEnv::log_rx_frame(const tmb_tb::RxSent& sent) const {
  size_t length = sent.bytes.size();
  int    d      = rx_tail_cycles(length, sent.start_lane);
  Bytes  body(sent.bytes.begin(), sent.bytes.end() - std::min<size_t>(length, 4));
  tmb_tb::ParsedSegment parsed = tmb_tb::parse_segment(body);
  int s = parsed.ok ? peer.find_session(parsed.segment.src_ip, parsed.segment.src_port) : -1;
  if (!parsed.ok || s < 0) {
    env.note("rx frame F %llu S %llu N %zu d %d%s other", (unsigned long long)sent.end_cycle,
             (unsigned long long)sent.start_cycle, length, d, sent.bad ? " bad" : "");
    return;
  }
  const Segment& f = parsed.segment;
  uint32_t before = model.is_open(s) ? model.session(s).rcv_nxt : 0;
  env.note("rx frame F %llu S %llu N %zu d %d%s session %d seq %u len %zu flags 0x%02x ack %u, model rcv_nxt %u (%s)",
           (unsigned long long)sent.end_cycle, (unsigned long long)sent.start_cycle, length, d,
           sent.bad ? " bad" : "", s, f.seq, f.payload.size(), f.flags, f.ack, before,
           f.seq == before ? "in order" : seq_gt(f.seq, before) ? "above" : "below");
}

int TcpEnv::rx_session(const tmb_tb::RxSent& sent, tmb_tb::ParsedSegment& parsed) const {
  // The MAC cuts frames past 1,526 bytes and drops runts
  if (sent.bad || sent.bytes.size() < 64 || sent.bytes.size() > 1526) return -1;
  Bytes body(sent.bytes.begin(), sent.bytes.end() - 4);
  parsed = tmb_tb::parse_segment(body);
  if (!parsed.ok || !parsed.ip_checksum_ok || !parsed.tcp_checksum_ok) return -1;
  const Segment& f = parsed.segment;
  if (f.dst_ip != LOCAL_IP) return -1;
  int s = peer.find_session(f.src_ip, f.src_port);
  if (s < 0 || peer.session(s).engine_port != f.dst_port) return -1;
  return s;
}

void TcpEnv::on_rx_sent(const tmb_tb::RxSent& sent) {
  if (on_rx_frame) on_rx_frame(sent);
  rx_done_id_ = std::max(rx_done_id_, sent.id);
  if (rx_log_) log_rx_frame(sent);
  tmb_tb::ParsedSegment parsed;
  int                   s = rx_session(sent, parsed);
  if (s < 0) return;
  const Segment& f = parsed.segment;

  // Bound of interface section 12.6, counting every session segment
  rx_index_ = rx_rule_.size();
  int extra = rx_tail_cycles(sent.bytes.size(), sent.start_lane);

  // Verdict on the ingress room still open
  RxPending pending;
  if (track_ingress_drops) {
    pending.cycle   = sent.end_cycle;
    pending.session = s;
    pending.modeled = model.is_open(s);
    pending.segment = f;
    pending.event   = received.size();
    pending.extra   = extra;
    pending.rule_index = rx_index_;
    if (pending.modeled) {
      ModelSession& live    = model.session(s);
      Bytes         stream  = std::move(live.delivered);
      pending.before        = live;
      live.delivered        = std::move(stream);
      pending.delivered_size = live.delivered.size();
      pending.send_events   = live.send_events;
      if (order_model) pending.ts_recent = order_model->sessions[size_t(s)].ts_recent;
    }
    rx_pending_.push_back(std::move(pending));
  }
  if (!model.is_open(s)) {
    rx_rule_.add(sent.end_cycle, extra, s, 0);
    return;
  }

  uint32_t data_end = f.seq + uint32_t(f.payload.size());
  auto     reached  = rx_data_end_.find(s);
  if (reached == rx_data_end_.end() || seq_gt(data_end, reached->second)) rx_data_end_[s] = data_end;
  auto newest = rx_tsval_end_.find(s);
  if (f.options.ts_valid && (newest == rx_tsval_end_.end() || seq_gt(f.options.tsval, newest->second)))
    rx_tsval_end_[s] = f.options.tsval;
  if (sent.start_lane == 4 && rx_tail_cycles(sent.bytes.size(), 0) == 0) lane4_short_tails++;

  rx_extra_     = extra;
  RxEvent event = apply_segment(s, f, sent.end_cycle);
  rx_rule_.add(sent.end_cycle, extra, s, rx_removed_);
  received.push_back(event);
  sync_visible = sent.end_cycle + CREDIT_LATENCY + uint64_t(extra);
  sync_order_model(s);
  sync_visible = 0;
  note_header(s, sent.end_cycle, extra);
  if (trace_)
    env.note("rx session %d seq %u len %u ack %u: %s, rcv_nxt %u, cwnd %u ssthresh %u recovery %d", s, f.seq,
             event.length, f.ack, ack_rule_name(event.rule), event.rcv_nxt, model.session(s).cwnd,
             model.session(s).ssthresh, model.session(s).recovery ? 1 : 0);
}

// Receive and ACK processing of one segment that reached the engine
RxEvent TcpEnv::apply_segment(int s, const Segment& f, uint64_t end_cycle) {
  // Acceptability (interface section 12.5.1) before the segment moves rcv_nxt
  uint32_t window_bytes = uint32_t(window_field) << std::min<uint8_t>(wscale, 14);
  uint32_t before       = model.session(s).rcv_nxt;
  uint32_t length       = uint32_t(f.payload.size()) + ((f.flags & FLAG_FIN) ? 1 : 0);
  auto     inside       = [&](uint32_t seq) { return seq - before < window_bytes; };
  bool     acceptable   = window_bytes == 0 ? (length == 0 && f.seq == before)
                                            : (length == 0 ? inside(f.seq)
                                                           : inside(f.seq) || inside(f.seq + length - 1));
  // A segment without ACK or RST is not accepted (section 12.5.2)
  bool     accepted     = acceptable && (f.flags & (FLAG_ACK | FLAG_RST)) != 0;

  RxEvent event;
  size_t  held     = model.session(s).held.size();
  bool    fin_held = model.session(s).fin_rcvd;
  event.cycle   = end_cycle;
  event.session = s;
  event.rule    = model.receive(s, f);
  // Stored segments that a FIN discards are not removed by R (c = 0)
  bool fin_taken = !fin_held && model.session(s).fin_rcvd;
  rx_removed_    = held > model.session(s).held.size() && !fin_taken ? int(held - model.session(s).held.size()) : 0;
  model.now     = end_cycle;
  model.entry   = end_cycle + SEGMENT_ENTRY + uint64_t(rx_extra_);
  event.due     = acceptable ? model.acknowledged(s, f) : RetransmitDue();
  event.seq     = f.seq;
  event.ack     = f.ack;
  event.length  = uint32_t(f.payload.size());
  event.rcv_nxt = model.session(s).rcv_nxt;
  event.tx_busy = tx.in_frame();
  // ts_recent only moves forward (interface section 10.4.2)
  if (order_model && f.options.ts_valid && accepted) {
    uint32_t& recent = order_model->sessions[size_t(s)].ts_recent;
    if (seq_ge(f.options.tsval, recent)) recent = f.options.tsval;
  }
  std::vector<TsecrStep>& steps = tsecr_steps_[s];
  if (!steps.empty()) {
    uint32_t recent = steps.back().ts_recent;
    if (f.options.ts_valid && accepted && seq_ge(f.options.tsval, recent)) recent = f.options.tsval;
    steps.push_back({end_cycle, rx_extra_, recent, model.session(s).rcv_nxt, rx_index_});
  }
  return event;
}

// Interface sections 10.3.1 and 12.6
constexpr uint64_t TSECR_PICK_TO_START = 28;
// Control segments that can have been picked before a cycle and start after it
constexpr size_t   CONTROL_PICKED_AHEAD = 4;

uint64_t TcpEnv::rx_rule_known() const {
  uint64_t known = env.cycle() > 0 ? env.cycle() - 1 : 0;
  if (!rx_pending_.empty()) known = std::min(known, rx_pending_.front().cycle - 1);
  return known;
}

void TcpEnv::check_tsecr(int s, const Segment& f, uint64_t start) {
  auto found = tsecr_steps_.find(s);
  if (found == tsecr_steps_.end() || found->second.empty() || !model.is_open(s)) return;
  const ModelSession& m = model.session(s);
  if (m.ingress_unplaced) {
    control_tsecr_skipped++;
    return;
  }
  const std::vector<TsecrStep>& steps = found->second;
  size_t  floor   = tsecr_floor_[s];
  bool    ack_cut = !m.slots_exhausted;
  size_t  last    = floor;
  for (size_t i = floor + 1; i < steps.size(); i++) {
    if (steps[i].end_cycle + TSECR_PICK_TO_START + uint64_t(steps[i].extra) > start) break;
    if (ack_cut && seq_gt(steps[i].rcv_nxt, f.ack)) break;
    last = i;
  }
  // Segments that entered before the frame's pick. A segment whose bound
  // is not final yet is not required.
  rx_rule_.advance(rx_rule_known());
  size_t first = floor;
  for (size_t i = floor + 1; i < steps.size(); i++) {
    if (!rx_rule_.final(steps[i].segment)) break;
    uint64_t latest_entry = rx_rule_.bound(steps[i].segment).T + 7;
    auto   from  = std::upper_bound(control_starts_.begin(), control_starts_.end(), latest_entry);
    auto   until = std::lower_bound(control_starts_.begin(), control_starts_.end(), start);
    if (size_t(until - from) < CONTROL_PICKED_AHEAD) break;
    first = i;
  }
  control_tsecr_checked++;
  size_t match = steps.size();
  for (size_t i = first; i <= last && i < steps.size(); i++)
    if (steps[i].ts_recent == f.options.tsecr) {
      match = i;
      break;
    }
  if (last > first && steps[first].ts_recent != steps[last].ts_recent) control_tsecr_choices++;
  if (match == steps.size()) {
    std::string allowed;
    for (size_t i = first; i <= last && i < steps.size(); i++)
      allowed += " " + std::to_string(steps[i].ts_recent) + " (F " + std::to_string(steps[i].end_cycle) + ")";
    env.error("session " + std::to_string(s) + ": control segment with /S/ in cycle " + std::to_string(start) +
              ", ACK " + std::to_string(f.ack) + " carries TSecr " + std::to_string(f.options.tsecr) +
              ", allowed" + (allowed.empty() ? std::string(" none") : allowed));
    return;
  }
  tsecr_floor_[s] = match;
}

// =============================================================================
// Ingress drops
// =============================================================================

void TcpEnv::poll_ingress_drops() {
  uint64_t now = env.cycle();
  if (rx_pending_.empty() || ingress_read_busy_ || !apb.idle() || now < ingress_next_read_) return;
  ingress_read_busy_ = true;
  ingress_reads++;
  bool counter = ingress_poll_address == TMB_STAT_LO(TMB_STAT_RX_INGRESS_DROP);
  apb.post(false, ingress_poll_address, 0, [this, now, counter](const tmb_tb::ApbResult& result) {
    ingress_read_done(now, result.cycle, counter ? result.data : uint32_t(ingress_placed_));
  });
}

// A read that starts in cycle `start` counts every pulse up to start - 2
// and none after `end`. Pulses come in arrival order.
void TcpEnv::ingress_read_done(uint64_t start, uint64_t end, uint64_t value) {
  ingress_read_busy_ = false;
  ingress_next_read_ = env.cycle() + ingress_poll_cycles;
  uint64_t drops     = uint32_t(value - uint32_t(ingress_placed_));

  // Segments whose pulse, if any, is counted, and those that may be
  size_t counted = 0;
  while (counted < rx_pending_.size() && rx_pending_[counted].cycle + ingress_pulse_cycles + 2 <= start)
    counted++;
  size_t maybe = counted;
  while (maybe < rx_pending_.size() && rx_pending_[maybe].cycle <= end) maybe++;

  if (drops == 0) {
    rx_pending_.erase(rx_pending_.begin(), rx_pending_.begin() + long(counted));
    return;
  }

  // The new drops lie among the segments that ended by the end of this
  // read. A segment without payload needs no ingress space and is dropped
  // only behind a full descriptor queue, so the drops go to the segments
  // with payload when their number matches.
  std::vector<size_t> dropped;
  size_t              with_payload = 0;
  for (size_t i = 0; i < maybe; i++)
    if (!rx_pending_[i].segment.payload.empty()) with_payload++;
  if (drops > maybe) {
    env.error("RX_INGRESS_DROP counted " + std::to_string(drops) + " drops by cycle " + std::to_string(end) +
              " with " + std::to_string(maybe) + " session segments that could be dropped");
  }
  if (drops >= maybe) {
    for (size_t i = 0; i < maybe; i++) dropped.push_back(i);
  } else if (drops == with_payload) {
    for (size_t i = 0; i < maybe; i++)
      if (!rx_pending_[i].segment.payload.empty()) dropped.push_back(i);
    ingress_drops_by_payload++;
  } else {
    std::string sessions;
    for (size_t i = 0; i < maybe; i++) {
      const RxPending& entry = rx_pending_[i];
      sessions += " " + std::to_string(entry.session);
      if (!entry.modeled || !model.is_open(entry.session)) continue;
      ModelSession& m = model.session(entry.session);
      if (!m.ingress_unplaced || seq_lt(entry.before.rcv_nxt, m.ingress_floor)) m.ingress_floor = entry.before.rcv_nxt;
      if (!m.ingress_unplaced || seq_lt(entry.ts_recent, m.ingress_ts_floor)) m.ingress_ts_floor = entry.ts_recent;
      m.ingress_unplaced = true;
      m.slots_exhausted  = true;
    }
    ingress_drops_unplaced += drops;
    env.note("ingress: %llu drops among %zu session segments ending by cycle %llu, %zu with payload; not "
             "placed (sessions%s)",
             (unsigned long long)drops, maybe, (unsigned long long)end, with_payload, sessions.c_str());
  }

  // Latest first, so each rollback finds the later segments of its session.
  // A segment taken out must not be applied again by the rollback of an
  // earlier one, or its TSval and stored bytes come back.
  for (size_t i = dropped.size(); i-- > 0;) {
    take_out_segment(dropped[i]);
    rx_pending_[dropped[i]].modeled = false;
  }
  ingress_drops_placed += dropped.size();
  ingress_placed_ += drops;

  // Segments still in the band may yet show a drop of their own
  std::deque<RxPending> left;
  for (size_t i = counted; i < rx_pending_.size(); i++)
    if (std::find(dropped.begin(), dropped.end(), i) == dropped.end()) left.push_back(std::move(rx_pending_[i]));
  rx_pending_.swap(left);
}

// The segment at `index` never reached tmb_tcp_rx. Its session goes back to
// the state before it, and the later segments of the session are applied
// again. When the model took a frame of the session on XGMII TX meanwhile,
// only the receive side goes back.
void TcpEnv::take_out_segment(size_t index) {
  RxPending& dropped = rx_pending_[index];
  int        s       = dropped.session;
  // It stays numbered, removing nothing
  rx_rule_.revise(dropped.rule_index, 0);
  if (trace_)
    env.note("session %d: segment seq %u len %zu ending in cycle %llu dropped at ingress", s, dropped.segment.seq,
             dropped.segment.payload.size(), (unsigned long long)dropped.cycle);
  if (dropped.event < received.size()) received[dropped.event].rule = AckRule::NONE;
  if (!dropped.modeled || !model.is_open(s)) return;

  ModelSession& live      = model.session(s);
  bool          send_kept = live.send_events != dropped.send_events;
  Bytes         stream    = std::move(live.delivered);
  stream.resize(dropped.delivered_size);
  if (send_kept) {
    live.rcv_nxt    = dropped.before.rcv_nxt;
    live.fin_rcvd   = dropped.before.fin_rcvd;
    live.held       = dropped.before.held;
    live.draining   = dropped.before.draining;
    ingress_drops_send_kept++;
  } else {
    bool slots     = live.slots_exhausted;
    live           = dropped.before;
    live.slots_exhausted = live.slots_exhausted || slots;
  }
  live.delivered = std::move(stream);
  live.draining.erase(std::remove_if(live.draining.begin(), live.draining.end(),
                                     [&](size_t end) { return end > live.delivered.size(); }),
                      live.draining.end());
  if (order_model) order_model->sessions[size_t(s)].ts_recent = dropped.ts_recent;

  // Later segments of the session, with their header values rebuilt
  std::deque<HeaderValue>& history = header_history_[s];
  while (!history.empty() && history.back().cycle >= dropped.cycle) history.pop_back();
  std::vector<TsecrStep>& steps = tsecr_steps_[s];
  while (steps.size() > 1 && steps.back().end_cycle >= dropped.cycle) steps.pop_back();
  if (tsecr_floor_[s] >= steps.size()) tsecr_floor_[s] = steps.size() - 1;
  auto header_now = [&](uint64_t cycle, int extra) {
    uint32_t recent = order_model ? order_model->sessions[size_t(s)].ts_recent : 0;
    history.push_back({cycle, live.rcv_nxt, recent, extra});
  };
  header_now(dropped.cycle, dropped.extra);
  for (size_t i = index + 1; i < rx_pending_.size(); i++) {
    RxPending& later = rx_pending_[i];
    if (later.session != s || !later.modeled) continue;
    Bytes kept       = std::move(live.delivered);
    later.before     = live;
    live.delivered   = std::move(kept);
    later.delivered_size = live.delivered.size();
    later.send_events    = live.send_events;
    if (order_model) later.ts_recent = order_model->sessions[size_t(s)].ts_recent;
    rx_extra_     = later.extra;
    rx_index_     = later.rule_index;
    RxEvent again = apply_segment(s, later.segment, later.cycle);
    rx_rule_.revise(later.rule_index, rx_removed_);
    if (later.event < received.size()) received[later.event] = again;
    header_now(later.cycle, later.extra);
  }
  sync_order_model(s);
}

void TcpEnv::on_rxp_beat(const AxisBeat& beat) {
  int   s    = int(beat.user);
  Bytes& out = delivered_[s];
  if (beat.keep == 0 || (beat.keep & (beat.keep + 1)) != 0) rxp_protocol_errors++;
  if (rx_log_ && rxp_run_bytes_ == 0) rxp_run_start_ = env.cycle();
  for (int lane = 0; lane < 8; lane++)
    if (beat.keep & (1u << lane)) out.push_back(uint8_t(beat.data >> (8 * lane)));
  if (rx_log_) {
    rxp_run_bytes_ += size_t(__builtin_popcount(unsigned(beat.keep)));
    if (beat.last) {
      env.note("rxp run session %d from %llu, %zu bytes, delivered %zu", s,
               (unsigned long long)rxp_run_start_, rxp_run_bytes_, out.size());
      rxp_run_bytes_ = 0;
    }
  }
  model.delivered_up_to(s, out.size());
}

void TcpEnv::on_hrx_frame(const Bytes& frame, tmb_tb::u128 user) {
  raw_frames.push_back(frame);
  raw_users.push_back(user);
}

std::vector<EngineSegment> TcpEnv::of(int s, uint8_t flags_set, bool with_payload) const {
  std::vector<EngineSegment> out;
  for (const EngineSegment& seen : segments) {
    if (seen.session != s) continue;
    if ((seen.segment.flags & flags_set) != flags_set) continue;
    if (with_payload != !seen.segment.payload.empty()) continue;
    out.push_back(seen);
  }
  return out;
}

// =============================================================================
// ACK rules
// =============================================================================

void TcpEnv::check_ack_rules(uint64_t immediate_slack) {
  if (receive_drops()) {
    env.note("receive drops counted or reorder slots exhausted; ACK rules not checked");
    return;
  }
  uint64_t delayed_limit = uint64_t(delack_ticks) * tick_cycles + immediate_slack;
  std::map<int, std::map<uint32_t, uint64_t>> duplicates_due;
  int reported = 0;

  for (const RxEvent& event : received) {
    if (event.rule == AckRule::NONE) continue;
    uint64_t limit = event.rule == AckRule::DELAYED ? delayed_limit : immediate_slack;
    bool     found = false;
    for (const EngineSegment& seen : segments) {
      if (seen.session != event.session || seen.cycle <= event.cycle) continue;
      if (seen.cycle > event.cycle + limit) break;
      if (!(seen.segment.flags & FLAG_ACK)) continue;
      if (event.rule == AckRule::DUPLICATE ? seen.segment.ack == event.rcv_nxt
                                           : seq_ge(seen.segment.ack, event.rcv_nxt)) {
        found = true;
        break;
      }
    }
    if (event.rule == AckRule::DUPLICATE) duplicates_due[event.session][event.rcv_nxt]++;
    if (!found && reported++ < 5)
      env.error("session " + std::to_string(event.session) + ": segment seq " +
                std::to_string(event.seq) + " len " + std::to_string(event.length) + " at cycle " +
                std::to_string(event.cycle) + " got no " + ack_rule_name(event.rule) +
                " ACK of " + std::to_string(event.rcv_nxt) + " within " + std::to_string(limit) +
                " cycles");
  }

  // Every duplicate ACK is sent, none coalesced
  for (const auto& session : duplicates_due) {
    for (const auto& value : session.second) {
      uint64_t sent = 0;
      for (const EngineSegment& seen : segments)
        if (seen.session == session.first && (seen.segment.flags & FLAG_ACK) &&
            seen.segment.payload.empty() && !(seen.segment.flags & (FLAG_SYN | FLAG_FIN | FLAG_RST)) &&
            seen.segment.ack == value.first)
          sent++;
      if (sent < value.second)
        env.error("session " + std::to_string(session.first) + ": " + std::to_string(value.second) +
                  " duplicate ACKs of " + std::to_string(value.first) + " owed, " +
                  std::to_string(sent) + " sent");
    }
  }
}

// =============================================================================
// End of test
// =============================================================================

void TcpEnv::report_violations() {
  for (const Violation& v : sequence.violations)
    env.error("cycle " + std::to_string(v.cycle) + ": " + v.text);
  for (const Violation& v : bytes.violations)
    env.error("cycle " + std::to_string(v.cycle) + ": " + v.text);
  for (const Violation& v : checksums.violations)
    env.error("cycle " + std::to_string(v.cycle) + ": " + v.text);
  sequence.violations.clear();
  bytes.violations.clear();
  checksums.violations.clear();
}

bool TcpEnv::receive_drops() {
  uint64_t now = stat(TMB_STAT_RX_INGRESS_DROP) + stat(TMB_STAT_RX_REORDER_DROP) +
                 stat(TMB_STAT_RX_PAYLOAD_DROP);
  bool exhausted = false;
  for (int s = 0; s < 64; s++)
    if (model.is_open(s) && model.session(s).slots_exhausted) exhausted = true;
  return now != 0 || exhausted;
}

void TcpEnv::final_checks(bool drained) {
  bool dropped = receive_drops();
  if (dropped)
    env.note("receive drops counted or reorder slots exhausted; rxp checked against the peer "
             "stream only");

  // Received payload: in order, no gap, no repeat
  for (int s = 0; s < 64; s++) {
    if (!peer.has_session(s)) continue;
    const PeerSession& p      = peer.session(s);
    const Bytes&       seen   = delivered_[s];
    std::string        where  = "session " + std::to_string(s) + ": ";
    size_t             common = std::min(p.stream.size(), seen.size());
    if (!std::equal(seen.begin(), seen.begin() + long(common), p.stream.begin()) ||
        seen.size() > p.stream.size())
      env.error(where + "rxp is not a prefix of the peer's stream");
    if (drained && seen.size() != size_t(p.snd_una - (p.config.iss + 1)) && !p.fin_sent)
      env.error(where + "rxp carried " + std::to_string(seen.size()) + " bytes, the engine " +
                "acknowledged " + std::to_string(p.snd_una - (p.config.iss + 1)));
    if (!dropped && model.is_open(s)) {
      const Bytes& expected = model.session(s).delivered;
      if (seen.size() > expected.size() ||
          !std::equal(seen.begin(), seen.end(), expected.begin()))
        env.error(where + "rxp differs from the model's in-order bytes");
      else if (drained && seen.size() < expected.size())
        env.error(where + "rxp delivered " + std::to_string(seen.size()) + " of " +
                  std::to_string(expected.size()) + " in-order bytes");
    }
    bytes.final_check(env.cycle(), s, p.received, drained);
  }
  commit_order_records();
  if (rxp_protocol_errors)
    env.error("rxp: " + std::to_string(rxp_protocol_errors) + " beats with a non-contiguous tkeep");
  report_violations();
  check_captures();
}

void TcpEnv::check_captures() {
  pcap_tx.close();
  pcap_rx.close();
  std::string script = env.source_root() + "/scripts/check_pcaps.sh";
  struct stat info;
  if (::stat(script.c_str(), &info) != 0) {
    env.error("capture check cannot run: scripts/check_pcaps.sh missing");
    return;
  }
  std::string command = script + " " + pcap_tx.path() + " " + pcap_rx.path();
  std::fflush(stdout);
  int status = std::system(command.c_str());
  if (status != 0) env.error("tshark capture check failed");
}

}  // namespace tmb_tcp_tb
