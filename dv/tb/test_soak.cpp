// =============================================================================
// test_soak.cpp : seeded random soak over every session
// =============================================================================

#include <algorithm>
#include <array>
#include <cstdio>
#include <deque>
#include <map>
#include <set>

#include "peer_arp.h"
#include "tcp_env.h"

using tmb_tb::TbEnv;
using tmb_tb::When;

namespace tmb_tcp_tb {

using tmb_tb::text;

namespace {

// =============================================================================
// Settings
// =============================================================================

constexpr int      SESSIONS       = 64;
constexpr uint32_t STALE_CYCLES   = 3000;
constexpr unsigned STATUS_BITS    = 67;
constexpr uint16_t RAW_TYPE       = 0x88B5;
constexpr uint16_t TYPE_ARP       = 0x0806;

// ARP mode
constexpr int      ARP_SESSIONS_MAX = 12;  // below the 16 cache entries
constexpr uint32_t SUBNET_16        = 0xFFFF0000u;  // every peer_ip() on the subnet
constexpr uint32_t SUBNET_24        = 0xFFFFFF00u;  // every peer_ip() off the subnet
constexpr uint32_t GATEWAY_IP       = 0x0A0000FEu;
constexpr uint64_t GATEWAY_MAC      = 0x02AA000000FEull;
constexpr uint64_t STALE_MAC        = 0x02DEAD0000EEull;
constexpr uint32_t RETRY_INTERVAL   = 20;  // ticks
constexpr uint32_t RETRY_COUNT      = 3;
// Interface section 11.3.7
constexpr uint64_t OPEN_ON_HIT      = 16;
constexpr uint64_t OPEN_RESOLVED    = 64;

// Interface section 12.6 gives the first request that sees a segment's
// credit, F + 25 + d, and the first order offered with its ACK number and
// TSecr, on an idle receive path. Under load the effects come later, up to
// the section's bounds, so a credit or header value seen from up to this
// many cycles before the request is taken.
constexpr uint64_t SETTLE_CYCLES  = RX_LOAD_LAG_CYCLES;
// A retransmission timeout is seen only when its frame leaves, so a WINDOW
// answer that the model explains by a retransmission this close is taken.
constexpr uint64_t RTO_SLACK      = 3000;
// Duplicate ACKs that ended this close before a timeout retransmission's /S/
// were seen counted after the expiry (up to 118 cycles on an idle link)
constexpr uint64_t EXPIRY_WINDOW  = 128;
constexpr uint32_t RTO_MIN_TICKS  = 60;
// Cycles after the stimulus before the test fails as hung. The drain's own
// limit restarts at each new ACK, so this only bounds the whole drain.
constexpr uint64_t DRAIN_WATCHDOG = 30000000;

// =============================================================================
// Frame helpers
// =============================================================================

struct TagSet {
  int      mode = 0;  // 0 none, 1 C-tag, 2 S-tag and C-tag
  uint16_t vid  = 0;
  uint16_t svid = 0;
};

// Offset of the EtherType after any VLAN tags, and the number of tags
size_t ether_type_at(const Bytes& frame, int* tags = nullptr) {
  size_t at    = 12;
  int    count = 0;
  while (frame.size() >= at + 2 && (tmb_tb::get16(frame, at) == 0x8100 || tmb_tb::get16(frame, at) == 0x88A8) &&
         count < 2) {
    at += 4;
    count++;
  }
  if (tags) *tags = count;
  return at;
}

Bytes vlan_bytes(int count, uint16_t seed) {
  Bytes out;
  if (count == 2) out.insert(out.end(), {0x88, 0xA8, uint8_t(0x10 | (seed >> 8 & 0xF)), uint8_t(seed)});
  if (count >= 1) out.insert(out.end(), {0x81, 0x00, uint8_t(0x20 | (seed >> 4 & 0xF)), uint8_t(seed >> 3)});
  return out;
}

Bytes ipv4_header(uint32_t source, uint32_t destination, uint8_t protocol, size_t payload,
                  uint8_t ttl, uint16_t id) {
  Bytes ip(20, 0);
  ip[0] = 0x45;
  tmb_tb::put16(ip, 2, uint16_t(20 + payload));
  tmb_tb::put16(ip, 4, id);
  ip[6] = 0x40;
  ip[8] = ttl;
  ip[9] = protocol;
  tmb_tb::put32(ip, 12, source);
  tmb_tb::put32(ip, 16, destination);
  tmb_tb::put16(ip, 10, tmb_tb::ip_header_checksum(ip.data(), 20));
  return ip;
}

void put_mac(Bytes& frame, size_t at, const Mac& mac) {
  for (int i = 0; i < 6; i++) frame[at + size_t(i)] = mac[size_t(i)];
}

}  // namespace

// =============================================================================
// Soak
// =============================================================================

class Soak {
 public:
  explicit Soak(TbEnv& environment);
  ~Soak();
  void run();

 private:
  struct Snapshot {
    uint64_t cycle;
    uint32_t snd_una;
    uint32_t window;  // min(peer window, cwnd)
  };
  struct PauseInterval {
    uint64_t from;
    uint64_t to;
  };
  struct Deferred {
    int         session;
    uint64_t    cycle;
    std::string what;
  };
  struct CtlRequest {
    Bytes    request;        // as sent, without FCS
    Bytes    reply;          // expected reply
    size_t   compare = 0;    // bytes compared exactly
    bool     icmp    = false;
    uint64_t cycle   = 0;    // last FCS byte on XGMII RX
  };

  // Setup
  void configure();
  void write_templates();
  void publish(int s, int tpl);
  void open_sessions();
  tmb_tb::TemplateModel random_template(int s, int tpl);
  void check_isn(int s, const EngineSegment& syn, uint64_t passed_by);
  EngineSegment open_arp(int s, const SessionSetup& setup, uint64_t* passed_by);
  uint64_t host_mac(uint32_t ip) const;

  // Stimulus
  void step_stimulus();
  void submit_random_order();
  void random_fields(tmb_tb::OrderPlan& plan, const tmb_tb::TemplateModel& layout, bool spec);
  void change_link();
  void send_pause();
  void send_host_frame();
  void send_raw_to_host();
  void send_arp();
  void send_icmp();
  void republish_template();
  void read_lfsr();
  uint8_t free_tag();

  // Checks
  void status_hook();
  void pause_hook();
  void admission(uint8_t tag, uint8_t code);
  void ended(uint8_t tag, uint8_t code);
  bool paused_at(int priority, uint64_t cycle) const;
  std::set<uint8_t> credit_codes(const tmb_tb::OrderRecord& record, uint64_t now);
  void on_frame(const tmb_tb::TxFrame& frame);
  void on_rx(const tmb_tb::RxSent& sent);
  void on_host_rx(const Bytes& frame, tmb_tb::u128 user);
  void snapshot(int s);
  void describe_session(int s, uint64_t around);
  void compare_credits();
  void resolve_deferred(bool final);
  void drain();
  void final_checks();

  TbEnv&             env_;
  TcpEnv             t_;
  tmb_tb::AxisSource htx_;
  LfsrModel          lfsr_;
  std::unique_ptr<ArpPeer> arp_;

  uint64_t run_cycles_  = 0;
  bool     keep_going_  = false;
  // Steps around known failures, of which none needs it at present
  bool     known_issues_ = false;
  bool     rxp_stall_    = false;
  uint64_t rxp_stall_until_ = 0;
  unsigned pause_mode_  = TMB_PAUSE_PFC;
  bool     dscp_enable_ = false;
  unsigned ctrl_urgency_ = 0;
  uint64_t lfsr_previous_ = 0;

  // Stimulus rates, changed with the link
  double order_rate_ = 0.03;
  double data_rate_  = 0.002;
  double pause_rate_ = 0.0002;
  double zero_rate_  = 0.0001;
  bool   stimulus_   = true;

  std::array<SessionSetup, SESSIONS> setup_{};
  std::array<bool, SESSIONS>         arp_mode_{};
  bool                               via_gateway_ = false;
  int                                arp_percent_ = 20;
  std::array<uint64_t, SESSIONS>     zero_until_{};
  std::array<uint64_t, SESSIONS>     zero_seen_{};
  std::map<int, std::deque<Snapshot>> snapshots_;
  std::map<int, std::vector<uint64_t>> retransmissions_;
  std::array<std::vector<PauseInterval>, 8> pause_{};
  std::set<std::pair<int, int>>      republishing_;
  std::map<uint8_t, uint64_t>        tag_free_at_;
  std::set<size_t>                   busy_records_;
  uint64_t                           last_commit_end_ = 0;
  // Request cycles of the last answers the model followed against its own
  uint64_t                           followed_refusal_    = ~0ull - 1;
  uint64_t                           followed_acceptance_ = ~0ull - 1;
  uint64_t                           next_link_change_ = 0;

  std::vector<Deferred> deferred_;
  uint64_t tolerated_ = 0;
  uint64_t forced_ends_ = 0;
  uint64_t rto_seen_ = 0;
  std::map<std::string, uint64_t> counts_;

  std::deque<std::pair<Bytes, Bytes>> host_expected_;  // untagged-padded and tagged-unpadded forms
  std::deque<std::pair<Bytes, unsigned>> raw_on_link_;   // sent, not yet on XGMII RX
  std::deque<std::pair<Bytes, unsigned>> raw_expected_;  // in XGMII RX order
  std::deque<CtlRequest> ctl_on_link_;   // sent, not yet on XGMII RX
  std::deque<CtlRequest> ctl_expected_;  // in XGMII RX order
  uint64_t ctl_skipped_ = 0;
  uint64_t host_frames_seen_ = 0;
  uint64_t raw_frames_seen_ = 0;
  uint64_t ctl_replies_seen_ = 0;
  int      hook_ = 0;
};

static tmb_tb::AxisPins htx_pins(Vtmb_top& d) {
  tmb_tb::AxisPins pins;
  pins.valid = &d.htx_tvalid;
  pins.ready = &d.htx_tready;
  pins.put   = [&d](const tmb_tb::AxisBeat& beat) {
    d.htx_tdata = uint64_t(beat.data);
    d.htx_tkeep = beat.keep;
    d.htx_tlast = beat.last;
    tmb_tb::put_bits(d.htx_tuser, beat.user);
  };
  return pins;
}

Soak::Soak(TbEnv& environment)
    : env_(environment), t_(environment), htx_(environment, "htx", htx_pins(environment.dut())) {
  run_cycles_ = uint64_t(env_.plusarg_int("cycles", 250000));
  keep_going_ = env_.plusarg_int("keep_going", 0) != 0;

  env_.set_watchdog(uint64_t(env_.plusarg_int("watchdog", int64_t(run_cycles_ + DRAIN_WATCHDOG))));
  t_.enable_orders();
  // Every frame on XGMII TX, aborted orders too, so that a timeout off the
  // expiry grid can be placed behind the frames it waited for
  std::function<void(const tmb_tb::TxFrame&)> wire = t_.tx.on_frame;
  t_.tx.on_frame = [this, wire](const tmb_tb::TxFrame& frame) {
    t_.model.note_tx_frame(frame.start_cycle, frame.end_cycle);
    if (wire) wire(frame);
  };
  known_issues_ = env_.plusarg_int("known_issues", 0) != 0;
  rxp_stall_    = env_.plusarg_int("rxp_stall", 0) != 0;
  t_.orders->slip = true;
  t_.orders->compensation_variants = true;
  t_.header_slack_cycles = SETTLE_CYCLES;
  t_.check_control_tsecr = true;
  t_.model.free_on_delivery = true;
  t_.model.expiry_window    = EXPIRY_WINDOW;
  // Ticks are counted whole, so an expiry can come one tick short of RTO_MIN
  t_.model.min_timeout_cycles = uint64_t(RTO_MIN_TICKS - 1) * t_.tick_cycles;
  t_.model.tick_cycles        = t_.tick_cycles;
  t_.rto_init_ticks = 100;
  t_.rto_min_ticks  = RTO_MIN_TICKS;
  t_.persist_ticks  = 40;
  hook_ = env_.on_drive([this]() {
    pause_hook();
    status_hook();
  });
  t_.on_any_frame = [this](const tmb_tb::TxFrame& frame) { on_frame(frame); };
  t_.on_rx_frame  = [this](const tmb_tb::RxSent& sent) { on_rx(sent); };
  t_.on_sync      = [this](int s) { snapshot(s); };

  // A grant met by the stale bound or a lost window is withdrawn with its
  // start reported (interface section 3.6)
  t_.orders->may_withdraw = [this](const tmb_tb::OrderModel& order) {
    // A grant in cycle N+2 or later of a request in cycle 0 is withdrawn
    if (order.start >= order.request_cycle + STALE_CYCLES + 2 &&
        order.start <= order.request_cycle + STALE_CYCLES + 16)
      return true;
    size_t s = size_t(order.session);
    if (zero_until_[s] != 0 || zero_seen_[s] + SETTLE_CYCLES >= env_.cycle()) return true;

    // A window lost to a timeout is seen only when its retransmission
    // leaves, so the withdrawal waits for one as a WINDOW end does
    deferred_.push_back({order.session, env_.cycle(),
                         text("order tag %u session %d: grant withdrawn at S=%llu, %llu cycles after the request, "
                              "while the model's window covers it",
                              order.tag, order.session, (unsigned long long)order.start,
                              (unsigned long long)(order.start - order.request_cycle))});
    counts_["grant withdrawals deferred"]++;
    return true;
  };
  t_.hrx.on_frame = [this](const Bytes& frame, tmb_tb::u128 user) { on_host_rx(frame, user); };

  // Chained after the soak's own frame hooks
  arp_percent_ = int(env_.plusarg_int("arp", 20));
  arp_         = std::make_unique<ArpPeer>(t_);
}

Soak::~Soak() { env_.remove_hook(hook_); }

// =============================================================================
// Setup
// =============================================================================

void Soak::configure() {
  pause_mode_   = env_.seed() % 2 ? TMB_PAUSE_PFC : TMB_PAUSE_X;
  dscp_enable_  = env_.chance(0.5);
  ctrl_urgency_ = unsigned(env_.random(0, 7));
  t_.apb.write_ok(TMB_REG_CTRL, (pause_mode_ << TMB_CTRL_PAUSE_MODE_SHIFT) |
                                    (dscp_enable_ ? TMB_CTRL_DSCP_EN_MASK : 0) |
                                    (ctrl_urgency_ << TMB_CTRL_CTRL_URGENCY_SHIFT));
  t_.apb.write_ok(TMB_REG_STALE, STALE_CYCLES);
  tmb_tb::GlobalModel& global = t_.order_model->global;
  global.dscp_enable          = dscp_enable_;
  for (int c = 0; c < 8; c++) {
    tmb_tb::UrgencyModel& u = global.urgency[size_t(c)];
    u.pcp                   = uint8_t(env_.random(0, 7));
    u.dei                   = env_.chance(0.3);
    u.dscp                  = uint8_t(env_.random(0, 63));
    t_.apb.write_ok(TMB_REG_URGENCY(c), uint32_t(u.pcp) << TMB_URGENCY_PCP_SHIFT |
                                            (u.dei ? TMB_URGENCY_DEI_MASK : 0) |
                                            uint32_t(u.dscp) << TMB_URGENCY_DSCP_SHIFT);
  }

  // ARP next hops, each peer its own or every peer through the gateway.
  // With +arp=0 nothing is drawn or written, so a seed runs as before ARP
  // mode was added.
  if (arp_percent_ == 0) {
    env_.note("soak: pause mode %u, DSCP rewrite %d, control urgency %u, %llu cycles, no ARP mode",
              pause_mode_, dscp_enable_ ? 1 : 0, ctrl_urgency_, (unsigned long long)run_cycles_);
    return;
  }
  via_gateway_     = env_.chance(0.3);
  uint32_t refresh = uint32_t(env_.random(300, 1500));
  t_.apb.write_ok(TMB_REG_SUBNET_MASK, via_gateway_ ? SUBNET_24 : SUBNET_16);
  t_.apb.write_ok(TMB_REG_GATEWAY, GATEWAY_IP);
  t_.apb.write_ok(TMB_REG_ARP_RETRY, RETRY_INTERVAL | RETRY_COUNT << TMB_ARP_RETRY_COUNT_SHIFT);
  t_.apb.write_ok(TMB_REG_ARP_REFRESH, refresh);
  t_.apb.write_ok(TMB_REG_ARP_LIFETIME, 2 * refresh);
  env_.note("soak: pause mode %u, DSCP rewrite %d, control urgency %u, %llu cycles, ARP %s, refresh %u ticks",
            pause_mode_, dscp_enable_ ? 1 : 0, ctrl_urgency_, (unsigned long long)run_cycles_,
            via_gateway_ ? "through the gateway" : "on the subnet", refresh);
}

tmb_tb::TemplateModel Soak::random_template(int s, int tpl) {
  tmb_tb::TemplateModel layout;
  layout.length = int(env_.chance(0.4) ? 128 : env_.random(1, 128));
  for (int i = 0; i < tmb_tb::TEMPLATE_BYTES; i++)
    layout.payload[size_t(i)] = uint8_t(env_.random(0, 255));
  layout.compensation = layout.length >= 4 && env_.chance(0.5);

  // Fields laid out in order, leaving room for the compensation word
  int room = layout.compensation ? layout.length - 3 : layout.length;
  int at   = int(env_.random(0, 6));
  int fields = int(env_.plusarg_int("fields", tmb_tb::TEMPLATE_FIELDS));
  for (int i = 0; i < fields && at < room; i++) {
    int length = int(std::min<uint64_t>(env_.random(1, 8), uint64_t(room - at)));
    if (env_.chance(0.8)) {
      layout.field_enable |= uint8_t(1u << i);
      layout.field_offset[size_t(i)] = at;
      layout.field_length[size_t(i)] = length;
    }
    at += length + int(env_.random(0, 10));
  }
  if (layout.compensation) {
    int end = 0;
    for (int i = 0; i < tmb_tb::TEMPLATE_FIELDS; i++)
      if (layout.field_enable >> i & 1)
        end = std::max(end, layout.field_offset[size_t(i)] + layout.field_length[size_t(i)]);
    int offset = (end + 1) & ~1;
    offset += 2 * int(env_.random(0, uint64_t(std::max(0, (layout.length - 2 - offset) / 2))));
    layout.comp_offset = offset;
  }
  if (env_.plusarg_int("debug", 0)) {
    std::string fields;
    for (int i = 0; i < tmb_tb::TEMPLATE_FIELDS; i++)
      if (layout.field_enable >> i & 1)
        fields += text(" %d:%d+%d", i, layout.field_offset[size_t(i)], layout.field_length[size_t(i)]);
    env_.note("template %d.%d len %d comp %d at %d fields%s", s, tpl, layout.length,
              layout.compensation ? 1 : 0, layout.comp_offset, fields.c_str());
  }
  if (!layout.layout_good()) env_.fail(text("soak: session %d template %d layout is not publishable", s, tpl));
  return layout;
}

// test_tx_template_layouts checks the publish rules. A good layout that
// the design refuses is counted here and replaced by another draw, so the
// soak goes on with templates both sides hold valid.
void Soak::publish(int s, int tpl) {
  uint32_t data = TMB_TPL_DATA_BASE(s, tpl);
  uint32_t desc = TMB_TPL_DESC_BASE(s, tpl);
  for (int attempt = 0; attempt < 20; attempt++) {
    tmb_tb::TemplateModel layout = random_template(s, tpl);
    for (int w = 0; w < int(TMB_TPL_DATA_WORDS); w++) {
      uint32_t word = 0;
      for (int i = 0; i < 4; i++) word |= uint32_t(layout.payload[size_t(4 * w + i)]) << (8 * i);
      t_.apb.write_ok(data + 4u * uint32_t(w), word);
    }
    t_.apb.write_ok(desc + TMB_TREG_LAYOUT,
                    uint32_t(layout.length) << TMB_TPL_LAYOUT_LEN_SHIFT |
                        (layout.compensation ? TMB_TPL_LAYOUT_CSUM_MODE_MASK : 0) |
                        uint32_t(layout.comp_offset) << TMB_TPL_LAYOUT_COMP_OFFSET_SHIFT |
                        uint32_t(layout.field_enable) << TMB_TPL_LAYOUT_FIELD_EN_SHIFT);
    for (int i = 0; i < int(TMB_TEMPLATE_FIELDS); i++)
      t_.apb.write_ok(desc + TMB_TREG_FIELD(i),
                      uint32_t(layout.field_offset[size_t(i)]) << TMB_TPL_FIELD_OFFSET_SHIFT |
                          uint32_t(std::max(layout.field_length[size_t(i)], 1) - 1)
                              << TMB_TPL_FIELD_LEN_M1_SHIFT);
    tmb_tb::ApbResult result = t_.apb.write(desc + TMB_TREG_CTRL, 1);
    if (result.error) {
      counts_["good layouts refused at publish"]++;
      continue;
    }
    env_.step(1);
    tmb_tb::TemplateModel& held = t_.order_model->sessions[size_t(s)].templates[size_t(tpl)];
    held       = layout;
    held.valid = true;
    return;
  }
  env_.fail(text("session %d template %d: 20 good layouts refused at publish", s, tpl));
}

void Soak::write_templates() {
  for (int s = 0; s < SESSIONS; s++)
    for (int tpl = 0; tpl < 4; tpl++) publish(s, tpl);
}

// The port sample is taken in cycle g, one cycle after the OPEN reaches the
// connection unit or 64 cycles after the previous sample (interface section
// 10.2.4). g is searched between the CMD write and the SYN. The OPEN is
// passed by cycle passed_by, which in ARP mode follows the resolution.
void Soak::check_isn(int s, const EngineSegment& syn, uint64_t passed_by) {
  uint64_t zero  = t_.reset_end();
  uint64_t first = t_.command_setup - zero;
  uint64_t last  = syn.cycle - zero;
  for (uint64_t g = first; g <= last; g++) {
    OpenDraw draw = IsnModel::draw(lfsr_, g, PORT_BASE);
    if (draw.port != syn.segment.src_port || draw.isn != syn.segment.seq) continue;
    uint64_t earliest = lfsr_previous_ ? std::max(first + 2, lfsr_previous_ + 64) : first + 2;
    uint64_t latest   = lfsr_previous_ ? std::max(passed_by - zero + 1, lfsr_previous_ + 64)
                                       : passed_by - zero + 1;
    env_.check(g >= earliest && g <= latest,
               text("session %d: port sample in cycle %llu, expected %llu to %llu", s,
                    (unsigned long long)g, (unsigned long long)earliest, (unsigned long long)latest));
    lfsr_previous_ = g + 2 * IsnModel::SAMPLE_SPACING;
    return;
  }
  env_.error(text("session %d: ISN %u and port %u match no LFSR draw between OPEN and SYN", s,
                  syn.segment.seq, syn.segment.src_port));
}

void Soak::open_sessions() {
  int arp_sessions = 0;
  for (int s = 0; s < SESSIONS; s++) {
    SessionSetup& setup   = setup_[size_t(s)];
    setup.spec            = env_.chance(0.8);
    setup.offer_ts        = env_.chance(0.5);
    setup.offer_ws        = env_.chance(0.7);
    setup.urgency         = unsigned(env_.random(0, 7));
    setup.tag_mode        = unsigned(env_.random(0, 2));
    setup.vid             = unsigned(env_.random(1, 4094));
    setup.svid            = unsigned(env_.random(1, 4094));
    setup.peer.ip         = peer_ip(s);
    setup.peer.port       = peer_port(s);
    setup.peer.iss        = uint32_t(env_.random(0, 0xFFFFFFFFu));
    setup.peer.offer_ws   = env_.chance(0.6);
    setup.peer.ws         = uint8_t(env_.random(0, 14));
    setup.peer.offer_ts   = env_.chance(0.7);
    setup.peer.mss        = uint16_t(env_.chance(0.7) ? 1460 : env_.random(300, 1460));
    setup.peer.window     = env_.chance(0.8) ? 65535 : uint32_t(env_.random(2000, 65535));
    setup.peer.ack_every  = int(env_.random(1, 3));
    setup.peer.ack_delay  = env_.random(200, 3000);
    setup.peer.rto        = env_.random(15000, 30000);
    uint64_t passed_by    = 0;
    EngineSegment syn;
    if (arp_percent_ > 0 && arp_sessions < ARP_SESSIONS_MAX && int(env_.random(0, 99)) < arp_percent_) {
      arp_sessions++;
      arp_mode_[size_t(s)] = true;
      syn = open_arp(s, setup, &passed_by);
    } else {
      syn       = t_.open(s, setup);
      passed_by = t_.command_complete;
    }
    check_isn(s, syn, passed_by);
    snapshot(s);
  }
  counts_["sessions in ARP mode"] = uint64_t(arp_sessions);
}

uint64_t Soak::host_mac(uint32_t ip) const {
  return ip == GATEWAY_IP ? GATEWAY_MAC : 0x02AA00000100ull + (ip & 0xFF);
}

// Session in ARP mode with a stale PEER_MAC. The peer answers for its next
// hop, and every frame of the session must carry the answered MAC.
EngineSegment Soak::open_arp(int s, const SessionSetup& setup, uint64_t* passed_by) {
  uint32_t hop = via_gateway_ ? GATEWAY_IP : setup.peer.ip;
  uint64_t mac = host_mac(hop);
  SessionSetup with_mac = setup;
  with_mac.peer.mac     = mac_bytes(mac);
  arp_->host(hop, mac);
  arp_->expect(s, mac);

  // Requests carry the tags of the VLAN of the entry, one entry for each
  // VLAN that reaches the next hop
  {
    const tmb_tb::UrgencyModel& u = t_.order_model->global.urgency[ctrl_urgency_];
    uint16_t priority = uint16_t(u.pcp << 13 | (u.dei ? 1 << 12 : 0));
    std::vector<uint16_t> tpid, tci;
    if (setup.tag_mode == 2) {
      tpid.push_back(tmb_tb::TYPE_STAG);
      tci.push_back(uint16_t(priority | setup.svid));
    }
    if (setup.tag_mode != 0) {
      tpid.push_back(tmb_tb::TYPE_CTAG);
      tci.push_back(uint16_t(priority | setup.vid));
    }
    arp_->expect_tags(hop, tpid, tci);
  }

  SessionSetup with_peer = t_.begin_open(s, with_mac);
  uint32_t     base      = TMB_SESS_BASE(s);
  t_.apb.write_ok(base + TMB_SREG_PEER_MAC_LO, uint32_t(STALE_MAC));
  t_.apb.write_ok(base + TMB_SREG_PEER_MAC_HI, uint32_t(STALE_MAC >> 32));
  t_.apb.write_ok(base + TMB_SREG_MODE, (setup.spec ? TMB_SESS_MODE_SPEC_EN_MASK : 0) |
                                            (setup.offer_ts ? TMB_SESS_MODE_TS_EN_MASK : 0) |
                                            (setup.offer_ws ? TMB_SESS_MODE_WS_EN_MASK : 0) |
                                            TMB_SESS_MODE_ARP_EN_MASK |
                                            (setup.urgency << TMB_SESS_MODE_URGENCY_SHIFT));
  uint64_t from = env_.cycle();
  t_.command(s, TMB_CMD_OPEN);
  EngineSegment syn = t_.finish_open(s, with_peer, 60000);
  t_.order_model->sessions[size_t(s)].peer_mac = mac_bytes(mac);

  // The OPEN is passed within the bounds of interface section 11.3.7
  if (arp_->requests_for(hop, from).empty()) {
    *passed_by = t_.command_complete + OPEN_ON_HIT;
    counts_["ARP opens on a hit"]++;
  } else {
    const ArpAnswer* answer = arp_->last_answer(hop);
    if (!answer || !answer->end) env_.fail(text("session %d: ARP answer not seen on XGMII RX", s));
    *passed_by = answer->end + OPEN_RESOLVED;
    counts_["ARP opens resolved"]++;
  }
  uint64_t held = uint64_t(t_.session_register(s, TMB_SREG_PEER_MAC_HI) & 0xFFFF) << 32 |
                  t_.session_register(s, TMB_SREG_PEER_MAC_LO);
  env_.check(held == mac, text("session %d: PEER_MAC 0x%012llx after the resolution, expected 0x%012llx", s,
                               (unsigned long long)held, (unsigned long long)mac));
  return syn;
}

// =============================================================================
// Stimulus
// =============================================================================

uint8_t Soak::free_tag() {
  for (int tries = 0; tries < 512; tries++) {
    uint8_t tag   = uint8_t(env_.random(0, 255));
    auto    found = tag_free_at_.find(tag);
    if (found == tag_free_at_.end() || found->second <= env_.cycle()) return tag;
  }
  return 0;
}

void Soak::random_fields(tmb_tb::OrderPlan& plan, const tmb_tb::TemplateModel& layout, bool spec) {
  using tmb_tb::Anchor;
  for (int i = 0; i < tmb_tb::TEMPLATE_FIELDS; i++) {
    if (!(layout.field_enable >> i & 1) || !env_.chance(0.7)) continue;
    tmb_tb::FieldPlan field;
    field.index = i;
    field.value = env_.rng()();
    unsigned pick = unsigned(env_.random(0, 99));
    if (pick < 25) {
      field.when = {Anchor::REQUEST, int64_t(env_.random(2, 4))};
    } else if (pick < 60) {
      field.when = {Anchor::FIELD_DEADLINE, -int64_t(env_.random(1, 4))};
    } else if (pick < 96) {
      field.when = {Anchor::FIELD_DEADLINE, 0};
    } else {
      field.when = {Anchor::FIELD_DEADLINE, int64_t(env_.random(1, 3))};
    }
    if (!spec && pick < 25) field.when.offset = int64_t(env_.random(2, 3));
    plan.fields.push_back(field);
    // A second value for the same field
    if (env_.chance(0.05)) {
      tmb_tb::FieldPlan again = field;
      again.value             = env_.rng()();
      again.when              = {Anchor::FIELD_DEADLINE, 0};
      plan.fields.push_back(again);
    }
  }
}

void Soak::submit_random_order() {
  using tmb_tb::Anchor;
  int s   = int(env_.random(0, SESSIONS - 1));
  int tpl = int(env_.random(0, 3));
  if (republishing_.count({s, tpl})) return;
  const tmb_tb::SessionModel&  session = t_.order_model->sessions[size_t(s)];
  const tmb_tb::TemplateModel& layout  = session.templates[size_t(tpl)];
  bool spec = session.spec_enable;

  tmb_tb::OrderPlan plan;
  plan.tag     = free_tag();
  plan.session = s;
  plan.tpl     = tpl;
  plan.urgency = int(env_.random(0, 7));
  random_fields(plan, layout, spec);

  // Decisions. With speculation off the frame waits for its commit, so
  // commits are timed from the request.
  unsigned pick = unsigned(env_.random(0, 99));
  auto commit_at = [&](When when) { plan.decisions.push_back({tmb_tb::DEC_COMMIT, tpl, when}); };
  auto abort_at  = [&](When when) { plan.decisions.push_back({tmb_tb::DEC_ABORT, tpl, when}); };
  When early_commit{Anchor::REQUEST, int64_t(env_.random(2, 12))};
  if (pick < 50) {
    commit_at(spec ? When{Anchor::DECISION_DEADLINE, -int64_t(env_.random(0, 12))} : early_commit);
    counts_["plan commit"]++;
  } else if (pick < 58) {
    commit_at(spec ? When{Anchor::DECISION_DEADLINE, 0} : early_commit);
    counts_["plan commit at D"]++;
  } else if (pick < 64) {
    if (!spec) commit_at(early_commit);
    abort_at({Anchor::START, int64_t(env_.random(0, 22))});
    counts_["plan abort"]++;
  } else if (pick < 68) {
    if (!spec) commit_at(early_commit);
    abort_at({Anchor::START, 6});
    counts_["plan abort at checksum beat"]++;
  } else if (pick < 71) {
    if (!spec) commit_at(early_commit);
    abort_at({Anchor::DECISION_DEADLINE, 0});
    counts_["plan abort at D"]++;
  } else if (pick < 76) {
    commit_at(spec ? When{Anchor::START, int64_t(env_.random(0, 6))} : early_commit);
    abort_at({Anchor::DECISION_DEADLINE, -int64_t(env_.random(0, 4))});
    counts_["plan commit then abort"]++;
  } else if (pick < 82) {
    if (spec) counts_["plan silent"]++;
    else counts_["plan silent, stale"]++;
  } else if (pick < 85) {
    if (spec) commit_at({Anchor::DECISION_DEADLINE, int64_t(env_.random(1, 3))});
    counts_["plan commit after D"]++;
  } else if (pick < 90) {
    if (!spec) commit_at(early_commit);
    int     to    = int(env_.random(0, 3));
    int64_t after = int64_t(env_.random(0, 12));
    plan.decisions.push_back({tmb_tb::DEC_CHANGE, to, {Anchor::START, after}});
    counts_[after <= 1 ? "plan change of template at S or S+1" : "plan change of template after S+1"]++;
  } else if (pick < 94) {
    abort_at({Anchor::REQUEST, 2});
    counts_["plan abort at admission"]++;
  } else {
    commit_at(spec ? When{Anchor::START, int64_t(env_.random(0, 3))} : early_commit);
    commit_at({Anchor::DECISION_DEADLINE, -1});
    counts_["plan two commits"]++;
  }
  tag_free_at_[plan.tag] = ~uint64_t(0);
  busy_records_.insert(t_.orders->submit(plan));
  counts_["orders"]++;
}

void Soak::change_link() {
  LinkSwitches link;
  static const double losses[]  = {0.0, 0.0, 0.01, 0.03, 0.08};
  static const double reorders[] = {0.0, 0.02, 0.05};
  for (int direction = 0; direction < 2; direction++) {
    link.loss         = losses[env_.random(0, 4)];
    link.reorder      = reorders[env_.random(0, 2)];
    link.duplicate    = reorders[env_.random(0, 2)];
    link.reorder_hold = env_.random(100, 1200);
    link.delay        = env_.random(20, 300);
    (direction ? t_.to_engine : t_.to_peer).set(link);
  }
  order_rate_ = 0.005 * double(env_.random(1, 10));
  data_rate_  = 0.0005 * double(env_.random(0, 8));
  pause_rate_ = 0.0001 * double(env_.random(0, 4));
  zero_rate_  = 0.00005 * double(env_.random(0, 4));
  next_link_change_ = env_.cycle() + env_.random(10000, 40000);
  counts_["link changes"]++;
}

void Soak::send_pause() {
  uint16_t quanta = uint16_t(env_.chance(0.1) ? 0 : env_.random(1, env_.chance(0.2) ? 600 : 150));
  Bytes    frame;
  if (env_.chance(0.6)) {
    uint8_t                 enable = uint8_t(env_.random(1, 255));
    std::array<uint16_t, 8> times{};
    for (int p = 0; p < 8; p++) times[size_t(p)] = uint16_t(env_.random(0, quanta));
    frame = tmb_tb::pfc_frame(mac_bytes(PEER_MAC), enable, times);
    counts_["PFC frames"]++;
  } else {
    frame = tmb_tb::pause_frame(mac_bytes(PEER_MAC), quanta);
    counts_["802.3x frames"]++;
  }
  t_.to_engine.push(env_.cycle(), frame, false);
}

// Host frames: an experimental EtherType or IPv4 UDP, with tags chosen by tuser
void Soak::send_host_frame() {
  size_t length = env_.random(60, 400);
  Bytes  frame(12, 0);
  for (int i = 0; i < 6; i++) frame[size_t(i)] = mac_bytes(PEER_MAC)[size_t(i)];
  put_mac(frame, 6, mac_bytes(LOCAL_MAC));
  bool ip = env_.chance(0.5);
  if (ip) {
    frame.insert(frame.end(), {0x08, 0x00});
    Bytes header = ipv4_header(LOCAL_IP, peer_ip(int(env_.random(0, 63))), 17, length - 34,
                               64, uint16_t(env_.random(0, 0xFFFF)));
    frame.insert(frame.end(), header.begin(), header.end());
  } else {
    frame.insert(frame.end(), {uint8_t(RAW_TYPE >> 8), uint8_t(RAW_TYPE)});
  }
  while (frame.size() < length) frame.push_back(uint8_t(env_.random(0, 255)));

  TagSet tags;
  tags.mode = int(env_.random(0, 2));
  tags.vid  = uint16_t(env_.random(1, 4094));
  tags.svid = uint16_t(env_.random(1, 4094));
  unsigned urgency = unsigned(env_.random(0, 7));
  tmb_tb::u128 user = tmb_tb::BitPacker()
                          .field(uint64_t(tags.mode), 2)
                          .field(tags.vid, 12)
                          .field(tags.svid, 12)
                          .field(urgency, 3)
                          .value();
  htx_.push_frame(frame, user);

  // Expected on the wire, with the tagger's DSCP rewrite
  tmb_tb::SessionModel saved = t_.order_model->sessions[0];
  tmb_tb::SessionModel& shim = t_.order_model->sessions[0];
  shim.tag_mode = tags.mode;
  shim.vid      = tags.vid;
  shim.svid     = tags.svid;
  Bytes wire    = t_.order_model->tag_frame(frame, 0, int(urgency));
  t_.order_model->sessions[0] = saved;
  host_expected_.push_back({wire, wire});
  counts_["host frames sent"]++;
}

// Frames for the host: an experimental EtherType or IPv4 UDP, with 0 to 2 tags
void Soak::send_raw_to_host() {
  int   tags = int(env_.random(0, 2));
  Bytes frame(12, 0);
  put_mac(frame, 0, mac_bytes(LOCAL_MAC));
  put_mac(frame, 6, mac_bytes(PEER_MAC));
  Bytes vlan = vlan_bytes(tags, uint16_t(env_.random(0, 0xFFF)));
  frame.insert(frame.end(), vlan.begin(), vlan.end());
  size_t length = env_.random(64, 500);
  if (env_.chance(0.5)) {
    frame.insert(frame.end(), {0x08, 0x00});
    Bytes header = ipv4_header(peer_ip(3), LOCAL_IP, 17, length - frame.size() - 20, 64,
                               uint16_t(env_.random(0, 0xFFFF)));
    frame.insert(frame.end(), header.begin(), header.end());
  } else {
    frame.insert(frame.end(), {uint8_t(RAW_TYPE >> 8), uint8_t(RAW_TYPE)});
  }
  while (frame.size() < length) frame.push_back(uint8_t(env_.random(0, 255)));
  raw_on_link_.push_back({frame, unsigned(tags)});
  t_.to_engine.push(env_.cycle(), frame, false);
  counts_["raw frames to host"]++;
}

void Soak::send_arp() {
  int   tags = int(env_.random(0, 2));
  Bytes frame(12, 0xFF);
  put_mac(frame, 6, mac_bytes(PEER_MAC));
  Bytes vlan = vlan_bytes(tags, uint16_t(env_.random(0, 0xFFF)));
  frame.insert(frame.end(), vlan.begin(), vlan.end());
  frame.insert(frame.end(), {0x08, 0x06, 0x00, 0x01, 0x08, 0x00, 0x06, 0x04, 0x00, 0x01});
  size_t sender = frame.size();
  int      from  = int(env_.random(0, 63));
  uint32_t asker = peer_ip(from);
  // A host resolved in ARP mode asks with its own MAC, so the cache keeps it
  uint64_t asker_mac = arp_mode_[size_t(from)] && !via_gateway_ ? host_mac(asker) : PEER_MAC;
  put_mac(frame, 6, mac_bytes(asker_mac));
  frame.resize(sender + 20, 0);
  put_mac(frame, sender, mac_bytes(asker_mac));
  tmb_tb::put32(frame, sender + 6, asker);
  tmb_tb::put32(frame, sender + 16, LOCAL_IP);
  while (frame.size() < 60 + 4 * size_t(tags)) frame.push_back(uint8_t(env_.random(0, 255)));

  CtlRequest request;
  request.reply = frame;
  put_mac(request.reply, 0, mac_bytes(asker_mac));
  put_mac(request.reply, 6, mac_bytes(LOCAL_MAC));
  tmb_tb::put16(request.reply, sender - 2, 2);
  put_mac(request.reply, sender, mac_bytes(LOCAL_MAC));
  tmb_tb::put32(request.reply, sender + 6, LOCAL_IP);
  put_mac(request.reply, sender + 10, mac_bytes(asker_mac));
  tmb_tb::put32(request.reply, sender + 16, asker);
  request.request = frame;
  request.compare = sender + 20;
  ctl_on_link_.push_back(request);

  // The ARP peer checks the reply as one to a request of the peer side
  ArpMessage  message;
  std::string problem;
  parse_arp(frame, message, problem);
  ArpAnswer asked;
  asked.sent = env_.cycle();
  asked.ip   = asker;
  asked.mac  = asker_mac;
  asked.tpid = message.vlan_tpid;
  asked.tci  = message.vlan_tci;
  arp_->announcements.push_back(asked);

  t_.to_engine.push(env_.cycle(), frame, false);
  counts_["ARP requests"]++;
}

void Soak::send_icmp() {
  int   tags = int(env_.random(0, 2));
  Bytes frame(12, 0);
  put_mac(frame, 0, mac_bytes(LOCAL_MAC));
  put_mac(frame, 6, mac_bytes(PEER_MAC));
  Bytes vlan = vlan_bytes(tags, uint16_t(env_.random(0, 0xFFF)));
  frame.insert(frame.end(), vlan.begin(), vlan.end());
  frame.insert(frame.end(), {0x08, 0x00});
  size_t   data   = env_.random(0, 300);
  uint32_t asker  = peer_ip(int(env_.random(0, 63)));
  size_t   ip_at  = frame.size();
  Bytes    header = ipv4_header(asker, LOCAL_IP, 1, 8 + data, uint8_t(env_.random(1, 255)),
                                uint16_t(env_.random(0, 0xFFFF)));
  frame.insert(frame.end(), header.begin(), header.end());
  size_t icmp_at = frame.size();
  Bytes  icmp(8 + data, 0);
  icmp[0] = 8;
  tmb_tb::put16(icmp, 4, uint16_t(env_.random(0, 0xFFFF)));
  tmb_tb::put16(icmp, 6, uint16_t(env_.random(0, 0xFFFF)));
  for (size_t i = 8; i < icmp.size(); i++) icmp[i] = uint8_t(env_.random(0, 255));
  tmb_tb::put16(icmp, 2, uint16_t(~tmb_tb::ones_fold(tmb_tb::ones_sum(icmp.data(), icmp.size()))));
  frame.insert(frame.end(), icmp.begin(), icmp.end());
  while (frame.size() < 60) frame.push_back(uint8_t(env_.random(0, 255)));

  CtlRequest request;
  request.icmp  = true;
  request.reply = frame;
  Bytes& reply  = request.reply;
  put_mac(reply, 0, mac_bytes(PEER_MAC));
  put_mac(reply, 6, mac_bytes(LOCAL_MAC));
  reply[ip_at + 8] = 64;
  tmb_tb::put32(reply, ip_at + 12, LOCAL_IP);
  tmb_tb::put32(reply, ip_at + 16, asker);
  tmb_tb::put16(reply, ip_at + 10, 0);
  tmb_tb::put16(reply, ip_at + 10, tmb_tb::ip_header_checksum(&reply[ip_at], 20));
  reply[icmp_at] = 0;
  tmb_tb::put16(reply, icmp_at + 2, 0);
  tmb_tb::put16(reply, icmp_at + 2,
                uint16_t(~tmb_tb::ones_fold(tmb_tb::ones_sum(&reply[icmp_at], icmp.size()))));
  request.request = frame;
  request.compare = reply.size();
  ctl_on_link_.push_back(request);
  t_.to_engine.push(env_.cycle(), frame, false);
  counts_["ICMP echo requests"]++;
}

// Clears valid on an idle template, checks a request refused and a write to
// a valid template refused, then writes a new layout and publishes it.
void Soak::republish_template() {
  int s   = int(env_.random(0, SESSIONS - 1));
  int tpl = int(env_.random(0, 3));
  tmb_tb::TemplateModel& held = t_.order_model->sessions[size_t(s)].templates[size_t(tpl)];
  if (held.in_use != 0) return;
  republishing_.insert({s, tpl});
  uint32_t desc = TMB_TPL_DESC_BASE(s, tpl);

  tmb_tb::ApbResult busy = t_.apb.write(TMB_TPL_DATA_BASE(s, tpl), 0x12345678);
  env_.check(busy.error, text("session %d template %d: payload write to a valid template not refused", s, tpl));
  tmb_tb::ApbResult cleared = t_.apb.write(desc + TMB_TREG_CTRL, 0);
  env_.check(!cleared.error, text("session %d template %d: clearing valid refused", s, tpl));
  env_.step(2);
  held.valid = false;
  republishing_.erase({s, tpl});

  // A request to the invalid template is refused
  tmb_tb::OrderPlan plan;
  plan.tag     = free_tag();
  plan.session = s;
  plan.tpl     = tpl;
  plan.decisions.push_back({tmb_tb::DEC_COMMIT, tpl, {tmb_tb::Anchor::DECISION_DEADLINE, 0}});
  tag_free_at_[plan.tag] = ~uint64_t(0);
  size_t index = t_.orders->submit(plan);
  env_.wait_until([&]() { return t_.orders->record(index).admission != 0xff; }, 200, "admission");
  env_.check(t_.orders->record(index).admission == tmb_tb::ADM_TEMPLATE,
             text("session %d template %d: request to an invalid template answered %s", s, tpl,
                  tmb_tb::admission_name(t_.orders->record(index).admission)));
  tag_free_at_[plan.tag] = env_.cycle() + 100;

  // New layout; requests stay off the template until it is published
  republishing_.insert({s, tpl});
  publish(s, tpl);
  env_.step(2);
  republishing_.erase({s, tpl});
  counts_["templates republished"]++;
}

void Soak::read_lfsr() {
  // A counter read of the ingress check may hold the bus, and the value is
  // that of the setup cycle, so the read waits for an idle bus
  env_.wait_until([&]() { return t_.apb.idle(); }, 1000, "APB idle before an LFSR read");
  uint64_t          setup = env_.cycle();
  tmb_tb::ApbResult low   = t_.apb.read(TMB_REG_LFSR_LO);
  tmb_tb::ApbResult high  = t_.apb.read(TMB_REG_LFSR_HI);
  uint64_t          want  = lfsr_.at(setup - t_.reset_end());
  uint64_t          seen  = uint64_t(high.data) << 32 | low.data;
  env_.check(!low.error && !high.error && seen == want,
             text("LFSR read in cycle %llu: 0x%016llx, model 0x%016llx",
                  (unsigned long long)(setup - t_.reset_end()), (unsigned long long)seen,
                  (unsigned long long)want));
  counts_["LFSR reads"]++;
}

void Soak::step_stimulus() {
  uint64_t now = env_.cycle();
  if (now >= next_link_change_) change_link();

  // Orders, with room left for the plans already queued
  if (busy_records_.size() < 8 && env_.chance(order_rate_)) submit_random_order();

  if (env_.chance(data_rate_)) {
    int   s = int(env_.random(0, SESSIONS - 1));
    Bytes data(env_.random(1, 3000));
    for (uint8_t& b : data) b = uint8_t(env_.random(0, 255));
    t_.peer_send(s, data);
    counts_["peer data sends"]++;
  }
  if (env_.chance(pause_rate_)) send_pause();
  if (env_.chance(zero_rate_)) {
    int s = int(env_.random(0, SESSIONS - 1));
    if (zero_until_[size_t(s)] == 0) {
      t_.peer.set_window(s, 0, true);
      zero_until_[size_t(s)] = now + env_.random(2000, 20000);
      zero_seen_[size_t(s)]  = now;
      counts_["zero windows"]++;
    }
  }
  for (int s = 0; s < SESSIONS; s++) {
    if (zero_until_[size_t(s)] && now >= zero_until_[size_t(s)]) {
      t_.peer.set_window(s, setup_[size_t(s)].peer.window, true);
      zero_until_[size_t(s)] = 0;
      zero_seen_[size_t(s)]  = now;
    }
  }
  // Host backpressure on rxp, which fills the ingress buffer
  if (rxp_stall_ && rxp_stall_until_ == 0 && env_.chance(0.00005)) {
    rxp_stall_until_ = now + env_.random(500, 8000);
    t_.rxp.set_stall_chance(1.0);
    counts_["rxp stalls"]++;
  } else if (rxp_stall_until_ && now >= rxp_stall_until_) {
    rxp_stall_until_ = 0;
    t_.rxp.set_stall_chance(0.0);
  }
  if (env_.chance(0.0005) && htx_.queued() < 64) send_host_frame();
  if (env_.chance(0.0004)) send_raw_to_host();
  if (env_.chance(0.0002)) send_arp();
  if (env_.chance(0.0002)) send_icmp();
  if (env_.chance(0.00003)) republish_template();
  if (env_.chance(0.00005)) read_lfsr();

  // Tags of ended orders come free once their actions are gone
  for (auto it = busy_records_.begin(); it != busy_records_.end();) {
    const tmb_tb::OrderRecord& record = t_.orders->record(*it);
    bool refused = record.admission != 0xff && record.admission != tmb_tb::ADM_ACCEPTED;
    if (record.ended || refused) {
      tag_free_at_[record.plan.tag] = now + 200;
      it = busy_records_.erase(it);
    } else {
      ++it;
    }
  }
}

// =============================================================================
// Status and pause checks
// =============================================================================

bool Soak::paused_at(int priority, uint64_t cycle) const {
  for (const PauseInterval& interval : pause_[size_t(priority)])
    if (cycle >= interval.from && cycle < interval.to) return true;
  return false;
}

// Pause timers from received pause frames (interface section 5.3.2)
void Soak::on_rx(const tmb_tb::RxSent& sent) {
  if (sent.bad || sent.bytes.size() < 64) return;
  const Bytes& f = sent.bytes;

  // A change of link delay can reorder frames, so hrx order and reply
  // order are wire order
  for (auto it = raw_on_link_.begin(); it != raw_on_link_.end(); ++it) {
    const Bytes& raw = it->first;
    if (f.size() == raw.size() + 4 && std::equal(raw.begin(), raw.end(), f.begin())) {
      raw_expected_.push_back(*it);
      raw_on_link_.erase(it);
      break;
    }
  }
  for (auto it = ctl_on_link_.begin(); it != ctl_on_link_.end(); ++it) {
    const Bytes& asked = it->request;
    if (f.size() == asked.size() + 4 && std::equal(asked.begin(), asked.end(), f.begin())) {
      it->cycle = sent.end_cycle;
      ctl_expected_.push_back(*it);
      ctl_on_link_.erase(it);
      break;
    }
  }

  if (tmb_tb::get16(f, 12) != 0x8808) return;
  uint16_t opcode = tmb_tb::get16(f, 14);
  bool     x      = opcode == 0x0001 && pause_mode_ == TMB_PAUSE_X;
  bool     pfc    = opcode == 0x0101 && pause_mode_ == TMB_PAUSE_PFC;
  if (!x && !pfc) return;

  uint64_t end_position = sent.start_cycle * 8 + uint64_t(sent.start_lane) + 8 + f.size();
  uint64_t end_cycle    = end_position / 8;
  uint64_t rise = end_cycle + 4 + ((sent.start_lane == 4 && end_position % 8 >= 4) ? 1 : 0);
  for (int p = 0; p < 8; p++) {
    uint16_t quanta;
    if (x) {
      quanta = tmb_tb::get16(f, 16);
    } else {
      if (!(f[17] >> p & 1)) continue;
      quanta = tmb_tb::get16(f, 18 + 2 * size_t(p));
    }
    std::vector<PauseInterval>& list = pause_[size_t(p)];
    if (!list.empty() && list.back().to > rise) list.back().to = rise;
    list.push_back({rise, rise + 8 * uint64_t(quanta)});
    if (env_.plusarg_int("debug", 0))
      env_.note("pause priority %d from %llu to %llu (frame /S/ %llu lane %d, %zu bytes)", p,
                (unsigned long long)rise, (unsigned long long)(rise + 8 * uint64_t(quanta)),
                (unsigned long long)sent.start_cycle, sent.start_lane, f.size());
    if (list.size() > 16) list.erase(list.begin());
  }
}

void Soak::pause_hook() {
  if (!t_.orders) return;
  uint64_t now = env_.cycle();
  for (int p = 0; p < 8; p++) t_.orders->paused[size_t(p)] = paused_at(p, now);
}

// Kept in the order admission sees them: a segment's credit from its last
// FCS byte plus 25 + d, any other update at once
void Soak::snapshot(int s) {
  const tmb_tb::SessionModel& o = t_.order_model->sessions[size_t(s)];
  std::deque<Snapshot>&        list = snapshots_[s];
  uint64_t                     at = t_.sync_visible ? t_.sync_visible : env_.cycle();
  Snapshot                     snap{at, o.snd_una, std::min(o.peer_window, o.cwnd)};
  auto                         place = list.end();
  while (place != list.begin() && std::prev(place)->cycle > at) --place;
  list.insert(place, snap);
  while (list.size() > 2 && list[1].cycle + 4 * SETTLE_CYCLES < env_.cycle()) list.pop_front();
}

// Credit history and recent orders of a session, for triage of an answer
// the model does not explain
void Soak::describe_session(int s, uint64_t around) {
  const tmb_tb::SessionModel& o = t_.order_model->sessions[size_t(s)];
  env_.note("session %d at cycle %llu: next_seq %u snd_una %u peer_window %u cwnd %u reserved %u", s,
            (unsigned long long)around, o.next_seq, o.snd_una, o.peer_window, o.cwnd,
            t_.order_model->reserved(s));
  for (const Snapshot& snap : snapshots_[s])
    env_.note("  snapshot %llu: snd_una %u window %u", (unsigned long long)snap.cycle, snap.snd_una,
              snap.window);
  for (uint64_t at : retransmissions_[s]) env_.note("  retransmission %llu", (unsigned long long)at);
  for (size_t i = 0; i < t_.orders->records(); i++) {
    const tmb_tb::OrderRecord& r = t_.orders->record(i);
    if (r.plan.session != s || r.request_cycle + 4000 < around || r.request_cycle > around + 100) continue;
    env_.note("  tag %u request %llu tpl %d length %d admission %s (model %s) start %llu end %s at %llu "
              "seq %u",
              r.plan.tag, (unsigned long long)r.request_cycle, r.plan.tpl,
              o.templates[size_t(r.plan.tpl)].length,
              r.admission == 0xff ? "-" : tmb_tb::admission_name(r.admission),
              r.expected_admission == 0xff ? "-" : tmb_tb::admission_name(r.expected_admission),
              (unsigned long long)r.start, r.ended ? tmb_tb::end_name(r.end_code) : "-",
              (unsigned long long)r.end_cycle, r.end_seq);
  }
}

// CREDIT of every session against the model's window less flight, logged
// after the first error so that the reads change no stimulus
void Soak::compare_credits() {
  for (int s = 0; s < SESSIONS; s++) {
    if (!t_.model.is_open(s)) continue;
    const tmb_tb::SessionModel& o = t_.order_model->sessions[size_t(s)];
    uint32_t credit = t_.session_register(s, TMB_SREG_CREDIT);
    uint32_t una    = t_.session_register(s, TMB_SREG_SND_UNA);
    uint32_t max    = t_.session_register(s, TMB_SREG_SND_MAX);
    int64_t  window = int64_t(std::min(o.peer_window, o.cwnd)) - int64_t(uint32_t(o.next_seq - o.snd_una));
    if (int64_t(credit) != std::max<int64_t>(window, 0))
      env_.note("session %d: CREDIT %u SND_UNA %u SND_MAX %u, model window %u cwnd %u snd_una %u next_seq %u", s,
                credit, una, max, o.peer_window, o.cwnd, o.snd_una, o.next_seq);
  }
}

// Codes that a credit within SETTLE_CYCLES before the request, or the
// pause state of the request cycle, gives
std::set<uint8_t> Soak::credit_codes(const tmb_tb::OrderRecord& record, uint64_t now) {
  std::set<uint8_t> codes;
  int               s = record.plan.session;
  const tmb_tb::SessionModel& o = t_.order_model->sessions[size_t(s)];
  int64_t length   = o.templates[size_t(record.plan.tpl)].length;
  int64_t reserved = int64_t(t_.order_model->reserved(s));
  if (const tmb_tb::OrderModel* self = t_.order_model->live(record.plan.tag))
    reserved -= self->descriptor.length;
  uint8_t priority = t_.order_model->global.urgency[size_t(record.plan.urgency & 7)].pcp;
  // The specification does not say in which cycle admission samples the
  // pause state, so the request cycle and the next are both taken
  bool    paused_now  = paused_at(priority, record.request_cycle);
  bool    paused_next = paused_at(priority, record.request_cycle + 1);
  uint64_t from    = record.request_cycle > SETTLE_CYCLES ? record.request_cycle - SETTLE_CYCLES : 0;
  uint64_t until   = std::min(record.request_cycle, now);

  const std::deque<Snapshot>& list = snapshots_[s];
  for (size_t i = 0; i < list.size(); i++) {
    const Snapshot& snap = list[i];
    bool last_before = snap.cycle < from && (i + 1 == list.size() || list[i + 1].cycle >= from);
    if (!(last_before || (snap.cycle >= from && snap.cycle <= until))) continue;
    int64_t flight = int64_t(uint32_t(o.next_seq - snap.snd_una));
    int64_t window = std::max<int64_t>(int64_t(snap.window) - flight, 0) - reserved;
    int64_t ring   = std::max<int64_t>(tmb_tb::RING_BYTES - flight, 0) - reserved;
    if (length > window) {
      codes.insert(tmb_tb::ADM_WINDOW);
    } else if (length > ring) {
      codes.insert(tmb_tb::ADM_RING);
    } else {
      codes.insert(paused_now ? tmb_tb::ADM_PAUSED : tmb_tb::ADM_ACCEPTED);
      codes.insert(paused_next ? tmb_tb::ADM_PAUSED : tmb_tb::ADM_ACCEPTED);
    }
  }
  return codes;
}

void Soak::status_hook() {
  Vtmb_top& d = env_.dut();
  if (env_.in_reset() || !d.ord_sts_tvalid || !t_.orders) return;
  tmb_tb::BitUnpacker status(tmb_tb::get_bits(d.ord_sts_tdata), STATUS_BITS);
  bool    adm_valid = status.field(1);
  uint8_t adm_tag   = uint8_t(status.field(8));
  uint8_t adm_code  = uint8_t(status.field(4));
  status.field(1);
  status.field(8);
  bool    end_valid = status.field(1);
  uint8_t end_tag   = uint8_t(status.field(8));
  uint8_t end_code  = uint8_t(status.field(4));
  if (adm_valid) admission(adm_tag, adm_code);
  if (end_valid) ended(end_tag, end_code);
}

void Soak::admission(uint8_t tag, uint8_t code) {
  uint64_t now = env_.cycle();
  for (size_t i = t_.orders->records(); i-- > 0;) {
    tmb_tb::OrderRecord& record = t_.orders->record(i);
    if (record.plan.tag != tag || record.admission != 0xff) continue;
    if (record.request_cycle + 2 != now) return;
    counts_[std::string("admission ") + tmb_tb::admission_name(code)]++;
    uint8_t expected = record.expected_admission;
    if (code == expected) return;

    // Only the credit and pause checks and the commit room have slack
    bool credit = expected == tmb_tb::ADM_ACCEPTED || expected == tmb_tb::ADM_WINDOW ||
                  expected == tmb_tb::ADM_RING || expected == tmb_tb::ADM_PAUSED;

    // The model judged a request in the cycle after another one before it
    // saw that one's answer, so a context the model gave or refused there
    // on its own credit reading is counted wrongly once
    bool one_less = record.request_cycle == followed_refusal_ + 1 && record.live_at_request == tmb_tb::CONTEXTS;
    bool one_more = record.request_cycle == followed_acceptance_ + 1 &&
                    record.live_at_request + 1 >= tmb_tb::CONTEXTS;
    bool taken = false;
    std::string reason;
    if (expected == tmb_tb::ADM_NO_CONTEXT && one_less) {
      if (!credit_codes(record, now).count(code)) return;
      taken  = true;
      reason = "context of the request before";
    } else if (code == tmb_tb::ADM_NO_CONTEXT && credit && one_more) {
      taken  = true;
      reason = "context of the request before";
    } else if (!credit) {
      return;
    } else if (code == tmb_tb::ADM_NO_CONTEXT && last_commit_end_ + 64 >= record.request_cycle) {
      taken  = true;
      reason = "commit room";
    } else if (code != tmb_tb::ADM_NO_CONTEXT) {
      std::set<uint8_t> codes = credit_codes(record, now);
      if (codes.count(code)) {
        taken  = true;
        reason = "credit settling";
      } else if (code == tmb_tb::ADM_RING && !retransmissions_[record.plan.session].empty() &&
                 retransmissions_[record.plan.session].back() + RTO_SLACK >= record.request_cycle) {
        taken  = true;
        reason = "retransmit pin";
      } else if (code == tmb_tb::ADM_WINDOW || expected == tmb_tb::ADM_WINDOW) {
        describe_session(record.plan.session, record.request_cycle);
        deferred_.push_back({record.plan.session, record.request_cycle,
                             text("order tag %u session %d: admission %s, model %s", tag,
                                  record.plan.session, tmb_tb::admission_name(code),
                                  tmb_tb::admission_name(expected))});
        taken  = true;
        reason = "deferred";
      }
    }
    if (!taken) return;

    // The model follows the design's answer
    tolerated_++;
    counts_["admission slack: " + reason]++;
    if (expected == tmb_tb::ADM_ACCEPTED) {
      t_.order_model->end(tag, tmb_tb::END_ABORT, now);
      followed_refusal_ = record.request_cycle;
    } else if (code == tmb_tb::ADM_ACCEPTED) {
      t_.order_model->accept(tag, record.plan.session, record.plan.tpl, record.plan.urgency,
                             record.request_cycle);
      followed_acceptance_ = record.request_cycle;
    }
    record.expected_admission = code;
    return;
  }
}

// Ends without wire activity that the model does not predict
void Soak::ended(uint8_t tag, uint8_t code) {
  uint64_t            now   = env_.cycle();
  tmb_tb::OrderModel* order = t_.order_model->live(tag);
  counts_[std::string("end ") + tmb_tb::end_name(code)]++;
  if (code == tmb_tb::END_COMMITTED) last_commit_end_ = now;
  if (!order || (order->started && !order->grant_withdrawn)) return;
  int s = order->session;
  if (code == tmb_tb::END_STALE) {
    uint64_t due = order->request_cycle + 2 + STALE_CYCLES;
    if (now + 4 >= due && now <= due + 16) {
      order->forced_end = code;
      forced_ends_++;
    } else {
      env_.error(text("order tag %u: STALE in cycle %llu, %llu cycles after its request", tag,
                      (unsigned long long)now, (unsigned long long)(now - order->request_cycle)));
    }
  } else if (code == tmb_tb::END_WINDOW) {
    tmb_tb::OrderRecord* record = t_.orders->by_tag(tag);
    bool zero = zero_until_[size_t(s)] != 0 || zero_seen_[size_t(s)] + SETTLE_CYCLES >= now;
    bool short_credit = false;
    if (record) {
      tmb_tb::OrderRecord probe = *record;
      probe.request_cycle       = now;
      short_credit              = credit_codes(probe, now).count(tmb_tb::ADM_WINDOW) != 0;
    }
    bool retransmitted = !retransmissions_[s].empty() && retransmissions_[s].back() + RTO_SLACK >= now;
    if (zero || short_credit || retransmitted) {
      order->forced_end = code;
      forced_ends_++;
    } else {
      // A timeout is seen only when its frame leaves, so the end waits for
      // a retransmission of the session as a WINDOW answer does
      if (env_.has_plusarg("trace")) describe_session(s, order->request_cycle);
      deferred_.push_back({s, now, text("order tag %u session %d: WINDOW end while the model's window covers it",
                                        tag, s)});
      counts_["WINDOW ends deferred"]++;
      order->forced_end = code;
      forced_ends_++;
    }
  }
}

// Every retransmission of order bytes; one outside recovery is taken as a
// retransmission timeout, which the model learns only here
void Soak::on_frame(const tmb_tb::TxFrame& frame) {
  Bytes body = frame.payload_without_fcs();
  if (!frame.fcs_ok || frame.aborted || !frame.terminated) {
    env_.error(text("frame at cycle %llu with a bad FCS or /E/ that is no aborted order",
                    (unsigned long long)frame.start_cycle));
    return;
  }
  int    tags = 0;
  size_t type_at = ether_type_at(body, &tags);
  if (body.size() < type_at + 2) return;
  uint16_t type = tmb_tb::get16(body, type_at);

  // Host frames and control replies
  if (type == RAW_TYPE || (type == tmb_tb::TYPE_IPV4 && body[type_at + 11] == 17)) {
    host_frames_seen_++;
    if (host_expected_.empty()) {
      env_.error(text("host frame at cycle %llu with none sent", (unsigned long long)frame.start_cycle));
      return;
    }
    Bytes want = host_expected_.front().second;
    host_expected_.pop_front();
    Bytes padded = want;
    while (padded.size() < 60) padded.push_back(0);
    if (body != want && body != padded)
      env_.error(text("host frame at cycle %llu differs from the frame sent\n  seen   %s\n  expect %s",
                      (unsigned long long)frame.start_cycle, tmb_tb::hex(body, 80).c_str(),
                      tmb_tb::hex(want, 80).c_str()));
    return;
  }
  // Requests of the block, which the ARP peer checks and answers
  if (type == TYPE_ARP && body.size() >= type_at + 32 && tmb_tb::get16(body, type_at + 8) == 1) {
    uint32_t target = tmb_tb::get32(body, type_at + 26);
    bool     known  = false;
    for (int s = 0; s < SESSIONS; s++)
      if (arp_mode_[size_t(s)] && target == (via_gateway_ ? GATEWAY_IP : peer_ip(s))) known = true;
    if (!known)
      env_.error(text("ARP request at cycle %llu for 0x%08x, the next hop of no session in ARP mode",
                      (unsigned long long)frame.start_cycle, target));
    counts_["ARP requests of the block"]++;
    return;
  }
  if (type == TYPE_ARP || (type == tmb_tb::TYPE_IPV4 && body[type_at + 11] == 1)) {
    ctl_replies_seen_++;
    bool matched = false;
    while (!ctl_expected_.empty() && !matched) {
      const CtlRequest& want = ctl_expected_.front();
      bool same = body.size() == want.reply.size();
      for (size_t i = 0; same && i < want.compare; i++) {
        if (body[i] == want.reply[i]) continue;
        // DSCP and the header checksum may carry the control class rewrite
        size_t ip_at = type_at + 2;
        if (want.icmp && (i == ip_at + 1 || i == ip_at + 10 || i == ip_at + 11)) continue;
        same = false;
      }
      if (want.icmp && same)
        same = tmb_tb::ip_header_checksum(&body[type_at + 2], 20) == 0 ||
               tmb_tb::ones_fold(tmb_tb::ones_sum(&body[type_at + 2], 20)) == 0xFFFF;
      if (same) {
        matched = true;
      } else {
        ctl_skipped_++;
      }
      ctl_expected_.pop_front();
    }
    if (!matched)
      env_.error(text("control reply at cycle %llu matches no request\n  seen %s",
                      (unsigned long long)frame.start_cycle, tmb_tb::hex(body, 80).c_str()));
    return;
  }

  // Retransmissions of order bytes
  tmb_tb::ParsedSegment parsed = tmb_tb::parse_segment(body);
  if (!parsed.ok || parsed.segment.payload.empty()) return;
  int s = t_.peer.find_session(parsed.segment.dst_ip, parsed.segment.dst_port);
  if (s < 0 || !t_.model.is_open(s)) return;
  if (!seq_lt(parsed.segment.seq, t_.bytes.committed_end(s))) return;
  retransmissions_[s].push_back(env_.cycle());
  if (retransmissions_[s].size() > 8) retransmissions_[s].erase(retransmissions_[s].begin());
  counts_["retransmissions"]++;
  if (t_.model.retransmission_is_timeout(s, parsed.segment.seq, frame.start_cycle,
                                         uint32_t(parsed.segment.payload.size()))) {
    rto_seen_++;
    if (env_.has_plusarg("trace"))
      env_.note("session %d: retransmission seq %u taken as a timeout", s, parsed.segment.seq);
    t_.model.timeout(s, parsed.segment.seq, frame.start_cycle);
    t_.sync_order_model(s);
  }
}

void Soak::on_host_rx(const Bytes& frame, tmb_tb::u128 user) {
  raw_frames_seen_++;
  t_.raw_frames.push_back(frame);
  if (raw_expected_.empty()) {
    env_.error("frame on hrx with none sent: " + tmb_tb::hex(frame, 64));
    return;
  }
  std::pair<Bytes, unsigned> want = raw_expected_.front();
  raw_expected_.pop_front();
  unsigned vlans  = unsigned(user & 3);
  bool     fcs_ok = (user >> 2 & 1) != 0;
  if (frame != want.first || vlans != want.second || !fcs_ok)
    env_.error(text("hrx frame differs from the frame sent (vlans %u, expected %u, fcs_ok %d)\n  seen   %s\n  expect %s",
                    vlans, want.second, fcs_ok ? 1 : 0, tmb_tb::hex(frame, 64).c_str(),
                    tmb_tb::hex(want.first, 64).c_str()));
}

void Soak::resolve_deferred(bool final) {
  uint64_t now = env_.cycle();
  std::vector<Deferred> left;
  for (const Deferred& entry : deferred_) {
    bool explained = false;
    for (uint64_t at : retransmissions_[entry.session])
      if (at + RTO_SLACK >= entry.cycle && at <= entry.cycle + RTO_SLACK) explained = true;
    if (explained) continue;
    if (final || now > entry.cycle + RTO_SLACK) {
      env_.error(entry.what + ", explained by no credit change or retransmission");
      continue;
    }
    left.push_back(entry);
  }
  deferred_.swap(left);
}

// =============================================================================
// Run
// =============================================================================

void Soak::drain() {
  uint64_t began = env_.cycle();
  stimulus_ = false;
  LinkSwitches clean;
  t_.to_peer.set(clean);
  t_.to_engine.set(clean);
  rxp_stall_until_ = 0;
  t_.rxp.set_stall_chance(0.0);
  // Resends of many sessions at once can queue before XGMII RX for longer
  // than the peer's resend time, so the peer paces them and holds them while
  // that queue is long
  t_.resend_backlog_frames = 16;
  t_.peer.paced_resends    = true;
  for (int s = 0; s < SESSIONS; s++) {
    if (zero_until_[size_t(s)]) {
      t_.peer.set_window(s, setup_[size_t(s)].peer.window, true);
      zero_until_[size_t(s)] = 0;
    }
  }
  // Pause released by a zero-quanta frame of both kinds
  std::array<uint16_t, 8> none{};
  t_.to_engine.push(env_.cycle(), tmb_tb::pfc_frame(mac_bytes(PEER_MAC), 0xFF, none), false);
  t_.to_engine.push(env_.cycle(), tmb_tb::pause_frame(mac_bytes(PEER_MAC), 0), false);

  t_.orders->drain(200000);
  env_.wait_until([&]() { return htx_.idle() && host_expected_.empty(); }, 200000, "host frames sent");
  // An RTO backed off to RTO_MAX (20,000 ticks of 128 cycles) during the
  // stimulus can keep a session silent for 2,560,000 cycles, and a new ACK
  // restarts it with the backed-off value, so the drain leaves room for two
  // of them after each new ACK of any session.
  uint64_t acked = 0;
  t_.run_until_quiet(6000000, "every committed byte acknowledged", [&]() {
    uint64_t sum = 0;
    for (int s = 0; s < SESSIONS; s++)
      if (t_.model.is_open(s)) sum += t_.model.session(s).snd_una;
    bool moved = sum != acked;
    acked      = sum;
    return moved;
  });
  env_.step(3000);
  std::printf("soak: drain cycles %llu\n", (unsigned long long)(env_.cycle() - began));
}

void Soak::final_checks() {
  resolve_deferred(true);

  // Every committed byte acknowledged, snd_max at the committed end
  for (int s = 0; s < SESSIONS; s++) {
    uint32_t una = t_.session_register(s, TMB_SREG_SND_UNA);
    uint32_t max = t_.session_register(s, TMB_SREG_SND_MAX);
    env_.check(una == max, text("session %d: SND_UNA 0x%08x behind SND_MAX 0x%08x after the drain", s, una, max));
    env_.check(max == t_.bytes.committed_end(s),
               text("session %d: SND_MAX 0x%08x, committed end 0x%08x", s, max, t_.bytes.committed_end(s)));
    env_.check(t_.peer.session(s).window_violations == 0,
               text("session %d: %llu engine segments beyond the peer's window", s,
                    (unsigned long long)t_.peer.session(s).window_violations));
  }

  // Raw frames and control replies
  uint64_t host_drop = t_.stat(TMB_STAT_RX_HOST_DROP);
  uint64_t ctl_drop  = t_.stat(TMB_STAT_RX_CTL_DROP);
  size_t raw_missing = raw_expected_.size() + raw_on_link_.size();
  env_.check(raw_missing <= host_drop,
             text("%zu raw frames never reached hrx, RX_HOST_DROP %llu", raw_missing,
                  (unsigned long long)host_drop));
  env_.check(ctl_on_link_.empty(), text("%zu control requests never reached XGMII RX", ctl_on_link_.size()));
  env_.check(ctl_expected_.size() + ctl_skipped_ <= ctl_drop,
             text("%zu control requests unanswered, RX_CTL_DROP %llu", ctl_expected_.size() + ctl_skipped_,
                  (unsigned long long)ctl_drop));
  env_.check(host_expected_.empty(), text("%zu host frames never left", host_expected_.size()));
  env_.check(t_.stat(TMB_STAT_HOST_TX_DROP) == 0, "HOST_TX_DROP counted a frame of legal length");

  // Contexts never outlive the stale bound
  for (size_t i = 0; i < t_.orders->records(); i++) {
    const tmb_tb::OrderRecord& record = t_.orders->record(i);
    if (record.started && record.start > record.request_cycle + 2 + STALE_CYCLES + 16)
      env_.error(text("order tag %u started %llu cycles after its request, past the stale bound",
                      record.plan.tag, (unsigned long long)(record.start - record.request_cycle)));
  }

  // Peer data on XGMII RX is ordered by the link and the peer alone: each
  // loss, held or doubled segment and each segment the peer sends again can
  // raise one flag. The engine's own frames on XGMII TX are allowed none.
  uint64_t resent = 0;
  for (int s = 0; s < SESSIONS; s++) resent += t_.peer.session(s).resent_segments;
  unsigned caused = unsigned(t_.to_engine.dropped() + t_.to_engine.reordered() +
                             t_.to_engine.duplicated() + resent);
  unsigned lost = caused;
  unsigned ooo  = caused;
  t_.pcap_rx.allow("tcp.analysis.lost_segment", lost);
  t_.pcap_rx.allow("tcp.analysis.out_of_order", ooo);
  // tshark calls a retransmission out of order when it comes within 3 ms of
  // the newest data and ends below it, which every retransmission here does
  t_.pcap_tx.allow("tcp.analysis.out_of_order", unsigned(counts_["retransmissions"]));
  t_.final_checks(true);

  for (const auto& entry : counts_)
    std::printf("soak: %-34s %llu\n", entry.first.c_str(), (unsigned long long)entry.second);
  std::printf("soak: committed %llu, aborted %llu, refused %llu, admission slack %llu, forced ends %llu, "
              "timeouts seen %llu\n",
              (unsigned long long)t_.orders->committed(), (unsigned long long)t_.orders->aborted(),
              (unsigned long long)t_.orders->refused(), (unsigned long long)tolerated_,
              (unsigned long long)forced_ends_, (unsigned long long)rto_seen_);
  std::printf("soak: RX_INGRESS_DROP %llu, RX_REORDER_DROP %llu, RX_PAYLOAD_DROP %llu, RETX_FAST %llu, "
              "RETX_TIMEOUT %llu, RETX_FRAMES %llu\n",
              (unsigned long long)t_.stat(TMB_STAT_RX_INGRESS_DROP),
              (unsigned long long)t_.stat(TMB_STAT_RX_REORDER_DROP),
              (unsigned long long)t_.stat(TMB_STAT_RX_PAYLOAD_DROP), (unsigned long long)t_.stat(TMB_STAT_RETX_FAST),
              (unsigned long long)t_.stat(TMB_STAT_RETX_TIMEOUT), (unsigned long long)t_.stat(TMB_STAT_RETX_FRAMES));
  std::printf("soak: retransmissions taken as requests by the RTO_MIN bound alone %llu\n",
              (unsigned long long)t_.model.retransmissions_by_rto_bound);
  std::printf("soak: timeouts placed ahead of an ACK, on the expiry grid or behind frames, %llu\n",
              (unsigned long long)t_.model.expiries_placed);
  uint64_t pieces_asked = 0, pieces_seen = 0;
  for (int s = 0; s < SESSIONS; s++)
    if (t_.model.is_open(s)) {
      pieces_asked += t_.model.session(s).pieces_asked;
      pieces_seen += t_.model.session(s).pieces_seen;
    }
  std::printf("soak: timeout recovery pieces asked for by the model %llu, retransmissions taken as pieces %llu\n",
              (unsigned long long)pieces_asked, (unsigned long long)pieces_seen);
  std::printf("soak: control segment TSecr checked %llu (more than one value allowed %llu), skipped %llu\n",
              (unsigned long long)t_.control_tsecr_checked, (unsigned long long)t_.control_tsecr_choices,
              (unsigned long long)t_.control_tsecr_skipped);
  std::printf("soak: session segments with /S/ in lane 4 and N mod 8 of 1 to 4 %llu\n",
              (unsigned long long)t_.lane4_short_tails);
  std::printf("soak: ingress drops placed %llu (by the payload rule %llu, send side kept %llu), NOT PLACED %llu, "
              "RX_INGRESS_DROP reads %llu\n",
              (unsigned long long)t_.ingress_drops_placed, (unsigned long long)t_.ingress_drops_by_payload,
              (unsigned long long)t_.ingress_drops_send_kept, (unsigned long long)t_.ingress_drops_unplaced,
              (unsigned long long)t_.ingress_reads);
  for (int field = 0; field < 2; field++)
    std::printf("soak: largest %s lag of an order frame %llu cycles (session %d, cycle %llu), bound %llu\n",
                field ? "TSecr" : "ACK", (unsigned long long)t_.header_lag[field].cycles,
                t_.header_lag[field].session, (unsigned long long)t_.header_lag[field].at,
                (unsigned long long)(field ? t_.header_slack_cycles : t_.header_ack_slack_cycles()));
  std::printf("soak: compensation frames matching the zero reading only %llu\n",
              (unsigned long long)t_.orders->comp_zero_frames);
  std::printf("soak: link to peer lost %llu held %llu doubled %llu, to engine lost %llu held %llu "
              "doubled %llu\n",
              (unsigned long long)t_.to_peer.dropped(), (unsigned long long)t_.to_peer.reordered(),
              (unsigned long long)t_.to_peer.duplicated(), (unsigned long long)t_.to_engine.dropped(),
              (unsigned long long)t_.to_engine.reordered(), (unsigned long long)t_.to_engine.duplicated());
  std::printf("soak: host frames %llu, hrx frames %llu, control replies %llu, checksums checked %llu\n",
              (unsigned long long)host_frames_seen_, (unsigned long long)raw_frames_seen_,
              (unsigned long long)ctl_replies_seen_, (unsigned long long)t_.checksums.checked());
}

void Soak::run() {
  t_.start();
  t_.model.tick_zero = t_.reset_end();
  configure();
  write_templates();
  open_sessions();
  env_.note("soak: %d sessions open", SESSIONS);
  // Counter reads start after the opens, so that the CMD writes keep the
  // cycles the open bounds are measured from
  t_.track_ingress_drops = env_.plusarg_int("ingress_reads", 1) != 0;
  t_.ingress_poll_address =
      uint32_t(env_.plusarg_int("poll_register", int64_t(TMB_STAT_LO(TMB_STAT_RX_INGRESS_DROP))));
  change_link();

  uint64_t end = env_.cycle() + run_cycles_;
  while (env_.cycle() < end) {
    if (stimulus_) step_stimulus();
    env_.step();
    if ((env_.cycle() & 255) == 0) {
      resolve_deferred(false);
      t_.report_violations();
      if (env_.errors() && !keep_going_) break;
    }
  }
  if (env_.errors()) compare_credits();
  env_.note("soak: stimulus ends, draining");
  drain();
  final_checks();
}

TB_TEST(tcp_soak) {
  Soak soak(env);
  soak.run();
}

}  // namespace tmb_tcp_tb
