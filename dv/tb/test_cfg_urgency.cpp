// =============================================================================
// test_cfg_urgency.cpp : urgency table writes against a frame's build
// =============================================================================

#include <cstdio>
#include <string>

#include "echo_run.h"
#include "tcp_env.h"
#include "tmb_regs.h"
#include "tx_bench.h"

namespace tmb_tb {

namespace {

constexpr int ORDER_SESSION = 6;
constexpr int ORDER_LENGTH  = 40;

// Tag and DSCP values a frame shows on XGMII TX
struct TagValues {
  bool    tagged = false;
  uint8_t pcp = 0;
  bool    dei = false;
  uint8_t outer_pcp = 0;
  bool    outer_dei = false;
  uint8_t dscp = 0;
};

TagValues tag_values(const Bytes& bytes) {
  TagValues seen;
  size_t    at = 12;
  while (at + 4 <= bytes.size() && (get16(bytes, at) == TYPE_STAG || get16(bytes, at) == TYPE_CTAG)) {
    uint16_t tci = get16(bytes, at + 2);
    if (get16(bytes, at) == TYPE_STAG) {
      seen.outer_pcp = uint8_t(tci >> 13);
      seen.outer_dei = (tci >> 12 & 1) != 0;
    } else {
      seen.tagged = true;
      seen.pcp = uint8_t(tci >> 13);
      seen.dei = (tci >> 12 & 1) != 0;
    }
    at += 4;
  }
  if (at + 4 <= bytes.size() && get16(bytes, at) == TYPE_IPV4) seen.dscp = uint8_t(bytes[at + 3] >> 2);
  return seen;
}

bool shows(const TagValues& seen, const UrgencyModel& u) {
  return seen.tagged && seen.pcp == u.pcp && seen.dei == u.dei && seen.outer_pcp == u.pcp &&
         seen.outer_dei == u.dei && seen.dscp == u.dscp;
}

}  // namespace

// =============================================================================
// Urgency write around the offer cycle
// =============================================================================

// An order of urgency class c is requested in cycle R on an idle port, so it
// is offered in O = R + 1 and granted in S = R + 2 (interface sections 3.3
// and 6.5). A write of URGENCY[c] with new PCP, DEI and DSCP has its last
// access cycle A swept from R - 2 to R + 2. It takes effect at the edge that
// ends A (section 6.1), so the frame must carry the new values in both tags
// and the IP header when A <= R and the old ones when A >= R + 1. The
// session sends S-tag and C-tag with DSCP rewrite on, over several classes.
TB_TEST(cfg_urgency_edge) {
  TxBench bench(env);
  bench.start();
  bench.configure(true, 0);
  for (int c = 0; c < 8; c++)
    bench.set_urgency(c, uint8_t(c), false, uint8_t(8 * c + 1));
  bench.write_template(ORDER_SESSION, 0, TxBench::plain_template(ORDER_LENGTH, 0x2E));
  SessionSetup setup;
  setup.tag_mode = TMB_TAG_STAG;
  setup.vid = 0x123;
  setup.svid = 0x456;
  bench.open_session(ORDER_SESSION, setup);
  bench.model.urgency_written(env.cycle());
  env.step(200);

  // Cycles from posting a global write to its last access cycle
  ApbResult probe;
  bool      probe_done = false;
  uint64_t  posted = env.cycle();
  bench.apb.post(true, TMB_REG_URGENCY(0), 0x0100, [&](const ApbResult& r) {
    probe = r;
    probe_done = true;
  });
  env.wait_until([&] { return probe_done; }, 64, "probe URGENCY write");
  const uint64_t lead = probe.cycle - posted;
  if (probe.error || lead != 2)
    env.fail(text("probe URGENCY write failed or took %llu cycles, not 2", (unsigned long long)lead));
  env.step(8);

  const int classes[] = {5, 2, 7, 0};
  uint8_t   tag = 1;
  int       runs = 0;
  int       wrong = 0;
  int       old_expected = 0;
  for (int c : classes) {
    for (int delta = -2; delta <= 2; delta++) {
      uint64_t  request = env.cycle() + 16;
      OrderPlan plan = bench.order(tag, ORDER_SESSION, 0, c, DEC_COMMIT,
                                   {Anchor::DECISION_DEADLINE, -2});
      plan.request_cycle = request;
      size_t index = bench.port.submit(plan);

      // New values differ in every field
      UrgencyModel old_value = bench.model.global.urgency[size_t(c)];
      UrgencyModel new_value;
      new_value.pcp = uint8_t((old_value.pcp + 1 + env.random(0, 6)) & 7);
      new_value.dei = !old_value.dei;
      new_value.dscp = uint8_t((old_value.dscp + 1 + env.random(0, 62)) & 0x3F);
      uint32_t data = uint32_t(new_value.pcp) << TMB_URGENCY_PCP_SHIFT |
                      (new_value.dei ? TMB_URGENCY_DEI_MASK : 0) |
                      uint32_t(new_value.dscp) << TMB_URGENCY_DSCP_SHIFT;

      // Write with its last access cycle in R + delta
      uint64_t access = uint64_t(int64_t(request) + delta);
      if (env.cycle() + lead > access) env.fail("URGENCY write planned in the past");
      env.step(access - lead - env.cycle());
      if (!bench.apb.idle()) env.fail("APB busy before a timed URGENCY write");
      ApbResult result;
      bool      done = false;
      bench.apb.post(true, TMB_REG_URGENCY(c), data, [&](const ApbResult& r) {
        result = r;
        done = true;
      });
      env.step(lead);
      bench.model.global.urgency[size_t(c)] = new_value;
      bench.model.urgency_written(access);
      env.wait_until([&] { return done; }, 64, "timed URGENCY write");
      bench.drain();

      std::string name = text("class %d, URGENCY written in R%+d", c, delta);
      env.check(!result.error && result.cycle == access,
                name + text(": write refused or in cycle %llu, planned %llu",
                            (unsigned long long)result.cycle, (unsigned long long)access));
      const OrderRecord& record = bench.port.record(index);
      if (record.request_cycle != request) env.error(name + ": request not taken in its cycle");
      if (!record.started || record.start != request + 2)
        env.error(name + ": frame not granted two cycles after its request");
      if (!record.wire_seen || record.end_code != END_COMMITTED) {
        env.error(name + ": order not committed on the wire");
        tag++;
        continue;
      }
      runs++;
      bool         expect_new = access <= request;
      old_expected += !expect_new;
      TagValues    seen = tag_values(record.wire.payload_without_fcs());
      const char*  shown = shows(seen, new_value)   ? "new"
                           : shows(seen, old_value) ? "old"
                                                    : "neither";
      env.note("%s: %s values expected, %s seen (PCP %u DEI %d DSCP %u)", name.c_str(),
               expect_new ? "new" : "old", shown, seen.pcp, int(seen.dei), seen.dscp);
      if (!shows(seen, expect_new ? new_value : old_value) && wrong++ < 8)
        env.error(text("%s (A = %llu, O = %llu, S = %llu): frame carries the %s values, "
                       "expected the %s ones",
                       name.c_str(), (unsigned long long)access, (unsigned long long)(request + 1),
                       (unsigned long long)record.start, shown, expect_new ? "new" : "old"));
      tag++;
    }
  }
  env.note("%d orders, %d expected to carry the old values, %d wrong", runs, old_expected, wrong);
}

}  // namespace tmb_tb

namespace tmb_tcp_tb {

using tmb_tb::text;
using tmb_tb::UrgencyModel;

namespace {

// Frames that left with a good FCS, with their /S/ cycle
struct SentFrame {
  uint64_t start;
  Bytes    body;
};

void capture_sent_frames(TcpEnv& t, std::vector<SentFrame>& frames) {
  t.on_any_frame = [&frames](const tmb_tb::TxFrame& frame) {
    if (frame.fcs_ok && !frame.aborted) frames.push_back({frame.start_cycle, frame.payload_without_fcs()});
  };
}

// Session configuration that shapes a frame, in force from one cycle on
struct FrameConfig {
  uint64_t     from_cycle = 0;
  Mac          peer_mac{};
  unsigned     tag_mode = 0;
  uint16_t     vid = 0;
  uint16_t     svid = 0;
  UrgencyModel urgency;
};

const FrameConfig& config_at(const std::vector<FrameConfig>& log, uint64_t cycle) {
  for (size_t i = log.size(); i-- > 1;)
    if (log[i].from_cycle <= cycle) return log[i];
  return log.front();
}

uint32_t mac_low(const Mac& mac) {
  return uint32_t(mac[2]) << 24 | uint32_t(mac[3]) << 16 | uint32_t(mac[4]) << 8 | mac[5];
}

uint32_t urgency_word(const UrgencyModel& u) {
  return uint32_t(u.pcp) << TMB_URGENCY_PCP_SHIFT | (u.dei ? TMB_URGENCY_DEI_MASK : 0) |
         uint32_t(u.dscp) << TMB_URGENCY_DSCP_SHIFT;
}

UrgencyModel fresh_urgency(tmb_tb::TbEnv& env, const UrgencyModel& old_value) {
  UrgencyModel value;
  value.pcp  = uint8_t((old_value.pcp + 1 + env.random(0, 6)) & 7);
  value.dei  = !old_value.dei;
  value.dscp = uint8_t((old_value.dscp + 1 + env.random(0, 62)) & 0x3F);
  return value;
}

// Posts a global write whose last access cycle is `access`, two cycles after
// its setup (interface section 6.1), and returns the cycle it completed in
uint64_t timed_write(TcpEnv& t, uint32_t address, uint32_t data, uint64_t access) {
  if (t.env.cycle() + 2 > access) t.env.fail("timed write planned in the past");
  t.env.step(access - 2 - t.env.cycle());
  if (!t.apb.idle()) t.env.fail("APB busy before a timed write");
  tmb_tb::ApbResult result;
  bool              done = false;
  t.apb.post(true, address, data, [&](const tmb_tb::ApbResult& r) {
    result = r;
    done   = true;
  });
  t.env.wait_until([&] { return done; }, 64, "timed write");
  if (result.error) t.env.error("timed write refused");
  return result.cycle;
}

// Host frame driven on htx from a planned cycle, one beat per cycle
class HostSender {
 public:
  explicit HostSender(tmb_tb::TbEnv& env) : env_(env) {
    drive_ = env.on_drive([this]() { drive(); });
    sample_ = env.on_sample([this]() { sample(); });
  }
  ~HostSender() {
    env_.remove_hook(drive_);
    env_.remove_hook(sample_);
  }

  void send(const Bytes& frame, tmb_tb::u128 user, uint64_t first_cycle) {
    frame_ = frame;
    user_ = user;
    at_ = 0;
    from_ = first_cycle;
    last_cycle = 0;
    busy_ = true;
  }
  bool     idle() const { return !busy_; }
  uint64_t last_cycle = 0;  // transfer of the last beat

 private:
  void drive() {
    Vtmb_top& d = env_.dut();
    d.htx_tvalid = 0;
    if (!busy_ || env_.cycle() < from_) return;
    uint64_t data = 0;
    uint8_t  keep = 0;
    for (size_t i = 0; i < 8 && at_ + i < frame_.size(); i++) {
      data |= uint64_t(frame_[at_ + i]) << (8 * i);
      keep |= uint8_t(1u << i);
    }
    d.htx_tvalid = 1;
    d.htx_tdata = data;
    d.htx_tkeep = keep;
    d.htx_tlast = at_ + 8 >= frame_.size();
    tmb_tb::put_bits(d.htx_tuser, user_);
  }
  void sample() {
    Vtmb_top& d = env_.dut();
    if (!busy_ || !d.htx_tvalid || !d.htx_tready) return;
    if (at_ + 8 >= frame_.size()) {
      busy_ = false;
      last_cycle = env_.cycle();
    }
    at_ += 8;
  }

  tmb_tb::TbEnv&       env_;
  Bytes        frame_;
  tmb_tb::u128 user_ = 0;
  size_t       at_ = 0;
  uint64_t     from_ = 0;
  bool         busy_ = false;
  int          drive_ = 0;
  int          sample_ = 0;
};

}  // namespace

// =============================================================================
// Held control and retransmitted frames
// =============================================================================

// The session sends in urgency class 6 with S-tag and C-tag, and DSCP
// rewrite is on. Its one order frame is lost. The peer then pauses priority
// 6 by 802.1Qbb and sends data, so an ACK is built and held (interface
// section 10.3.2), and the RTO expires about 5,000 cycles after the commit,
// so the retransmission is built and held too (sections 10.5.3 and 11.1).
// Both builds lie thousands of cycles before VLAN (VID and S-VID),
// PEER_MAC_LO and URGENCY[6] (DEI and DSCP) are written. The pause then
// ends. Each frame must carry the configuration of its build throughout
// (section 6.5): its destination, both tags, the DSCP and the IP header
// checksum are compared with a frame rebuilt from the wire's TCP fields and
// the model's configuration of the build cycle. An ACK requested after the
// writes carries the new configuration.
TB_TEST(cfg_urgency_held_frames) {
  TcpEnv t(env);
  t.delack_segs    = 1;
  t.rto_init_ticks = 40;
  t.rto_min_ticks  = 40;
  t.enable_orders();
  t.start();
  const unsigned urgency_class = 6;
  t.order_model->global.dscp_enable = true;
  for (int c = 0; c < 8; c++) t.order_model->global.urgency[size_t(c)].pcp = uint8_t(c);
  t.apb.write_ok(TMB_REG_CTRL, TMB_PAUSE_PFC << TMB_CTRL_PAUSE_MODE_SHIFT | TMB_CTRL_DSCP_EN_MASK);

  std::vector<FrameConfig> log(1);
  FrameConfig& first = log.front();
  first.peer_mac     = mac_bytes(PEER_MAC);
  first.tag_mode     = TMB_TAG_STAG;
  first.vid          = 0x2A5;
  first.svid         = 0x5C3;
  first.urgency      = {uint8_t(urgency_class), false, 0x0B};
  auto urgency_word  = [](const UrgencyModel& u) {
    return uint32_t(u.pcp) << TMB_URGENCY_PCP_SHIFT | (u.dei ? TMB_URGENCY_DEI_MASK : 0) |
           uint32_t(u.dscp) << TMB_URGENCY_DSCP_SHIFT;
  };
  t.apb.write_ok(TMB_REG_URGENCY(urgency_class), urgency_word(first.urgency));
  t.order_model->global.urgency[urgency_class] = first.urgency;

  const int s = 21;
  t.write_template(s, 0, order_template(64, 0x45));
  SessionSetup setup = order_setup(env, s);
  setup.urgency      = urgency_class;
  setup.tag_mode     = first.tag_mode;
  setup.vid          = first.vid;
  setup.svid         = first.svid;
  t.open(s, setup);
  env.step(200);

  // Every frame of the session, as it left
  std::vector<SentFrame> frames;
  capture_sent_frames(t, frames);

  // The order frame is lost
  bool lost = false;
  t.to_peer.drop_if = [&](const Bytes&) {
    if (lost) return false;
    lost = true;
    return true;
  };
  t.submit_order(1, s, 0);
  t.orders->drain(20000);
  uint64_t commit = env.cycle();
  uint32_t lost_seq = t.peer.session(s).rcv_nxt;
  env.check(lost, "the order frame was not lost");

  // Pause, then data whose ACK is built and held
  std::array<uint16_t, 8> quanta{};
  quanta[urgency_class] = 0xFFFF;
  t.inject(tmb_tb::pfc_frame(mac_bytes(PEER_MAC), uint8_t(1u << urgency_class), quanta));
  env.wait_until([&]() { return t.rx.idle(); }, 1000, "PFC frame sent");
  env.step(100);
  uint64_t paused_at = env.cycle();
  Bytes    payload(300, 0x6B);
  t.inject(t.peer.frame(s, t.peer.session(s).snd_nxt, FLAG_ACK | FLAG_PSH, payload));
  t.peer.record_sent(s, payload, env.cycle());

  // Writes well after the RTO expiry of 40 ticks of 128 cycles
  env.step(commit + 8000 - env.cycle());
  uint64_t writes_from = env.cycle();
  FrameConfig next = log.back();
  next.peer_mac[5] ^= 0x5A;
  next.vid          = 0x3B1;
  next.svid         = 0x1D4;
  next.urgency.dei  = true;
  next.urgency.dscp = 0x2E;
  uint32_t base     = TMB_SESS_BASE(s);
  tmb_tb::ApbResult mac_write  = t.apb.write(base + TMB_SREG_PEER_MAC_LO, mac_low(next.peer_mac));
  tmb_tb::ApbResult vlan_write = t.apb.write(base + TMB_SREG_VLAN,
                                             uint32_t(next.vid) << TMB_SESS_VLAN_VID_SHIFT |
                                                 uint32_t(next.svid) << TMB_SESS_VLAN_SVID_SHIFT |
                                                 next.tag_mode << TMB_SESS_VLAN_TAG_MODE_SHIFT);
  tmb_tb::ApbResult urgency_write = t.apb.write(TMB_REG_URGENCY(urgency_class), urgency_word(next.urgency));
  env.check(!mac_write.error && !vlan_write.error && !urgency_write.error, "configuration write refused");
  next.from_cycle = urgency_write.cycle + 1;
  log.push_back(next);
  uint64_t writes_to = urgency_write.cycle;
  t.order_model->global.urgency[urgency_class] = next.urgency;
  tmb_tb::SessionModel& order_session = t.order_model->sessions[size_t(s)];
  order_session.peer_mac = next.peer_mac;
  order_session.vid      = next.vid;
  order_session.svid     = next.svid;
  env.step(500);

  // Nothing of the session left during the pause
  for (const SentFrame& seen : frames)
    if (seen.start > paused_at + 64)
      env.error(text("a frame of the paused priority left in cycle %llu, during the pause",
                     (unsigned long long)seen.start));

  // Pause ends
  quanta[urgency_class] = 0;
  t.inject(tmb_tb::pfc_frame(mac_bytes(PEER_MAC), uint8_t(1u << urgency_class), quanta));
  env.wait_until([&]() { return t.rx.idle(); }, 1000, "PFC release sent");
  uint64_t released = env.cycle();
  env.step(1000);

  // Data after the writes, so its ACK is built with the new configuration
  uint64_t late_request = env.cycle();
  Bytes    more(200, 0x7C);
  t.inject(t.peer.frame(s, t.peer.session(s).snd_nxt, FLAG_ACK | FLAG_PSH, more));
  t.peer.record_sent(s, more, env.cycle());
  t.run_until_quiet(100000, "session quiet after the pause");

  // Each frame against the configuration of its build: the held ones
  // before the writes, the later ACK after them
  const FrameConfig& old_config = config_at(log, writes_from - 1);
  const FrameConfig& new_config = config_at(log, late_request);
  const PeerSession& peer = t.peer.session(s);
  int  held_ack = 0, held_retx = 0, late_ack = 0, wrong = 0;
  for (const SentFrame& seen : frames) {
    if (seen.start <= paused_at + 64) continue;
    tmb_tb::ParsedSegment parsed = tmb_tb::parse_segment(seen.body);
    if (!parsed.ok) continue;
    Segment    segment = parsed.segment;
    bool       retx    = !segment.payload.empty() && segment.seq == lost_seq;
    bool       held    = seen.start < released + 200;
    const char* kind   = retx ? "retransmission" : segment.payload.empty() ? "ACK" : "data frame";
    if (!held && seen.start < late_request) continue;
    const FrameConfig& config = held ? old_config : new_config;
    if (held && retx) held_retx++;
    if (held && !retx && segment.payload.empty()) held_ack++;
    if (!held && segment.payload.empty()) late_ack++;

    segment.vlan_tpid.clear();
    segment.vlan_tci.clear();
    segment.dst      = config.peer_mac;
    segment.src      = mac_bytes(LOCAL_MAC);
    segment.tos      = 0;
    segment.ip_id    = 0;
    segment.fragment = 0x4000;
    segment.ttl      = 64;
    segment.src_ip   = LOCAL_IP;
    segment.dst_ip   = peer.config.ip;
    segment.src_port = peer.engine_port;
    segment.dst_port = peer.config.port;
    segment.window   = t.window_field;
    Bytes expect = t.order_model->tag_frame(tmb_tb::build_segment(segment), int(config.tag_mode),
                                            config.vid, config.svid, config.urgency);
    if (expect == seen.body) continue;
    size_t at = 0;
    while (at < expect.size() && at < seen.body.size() && expect[at] == seen.body[at]) at++;
    if (wrong++ < 6)
      env.error(text("%s %s (/S/ %llu): differs from the configuration of its build at byte %zu\n"
                     "  seen   %s\n  expect %s",
                     held ? "held" : "later", kind, (unsigned long long)seen.start, at,
                     tmb_tb::hex(seen.body, 40).c_str(), tmb_tb::hex(expect, 40).c_str()));
  }
  env.note("pause from %llu, writes %llu to %llu, release %llu: %d held ACK, %d held retransmission, "
           "%d later ACK, %d wrong",
           (unsigned long long)paused_at, (unsigned long long)writes_from,
           (unsigned long long)writes_to, (unsigned long long)released, held_ack, held_retx, late_ack,
           wrong);
  env.check(held_ack == 1, text("%d ACKs left right after the pause, 1 expected", held_ack));
  env.check(held_retx == 1, text("%d retransmissions left right after the pause, 1 expected", held_retx));
  env.check(late_ack >= 1, "no ACK of the data sent after the writes");
  env.check(t.stat(TMB_STAT_RETX_TIMEOUT) >= 1, "no retransmission timeout counted");
  t.pcap_tx.allow("tcp.analysis.out_of_order", 2);
  t.pcap_tx.allow("tcp.analysis.lost_segment", 2);
  t.final_checks(true);
}

// =============================================================================
// Host frames and echo replies around their urgency cycle
// =============================================================================

// Interface section 6.5 gives a host frame the URGENCY entry of the cycle in
// which its first beat enters the output buffer of the host FIFO, and an
// echo reply that of the cycle in which it leaves the head of the reply
// queue. Neither cycle shows at the ports. A host frame takes its class with
// its last beat L on htx (section 4.2), so its cycle is L or later, and it
// is at least one cycle before the offer, which is no later than the grant,
// two cycles before /S/ in cycle X (section 5.2.1). A write whose last
// access cycle A is L - 1 or earlier must therefore apply, and one with
// A >= X - 3 must not. A reply can leave the queue only after the request's
// last FCS byte E on XGMII RX and at least two cycles before its offer, so
// A <= E - 1 must apply and A >= X - 4 must not. Between the bounds either
// value is allowed, but the values must flip once over a sweep of A and a
// frame must carry one entry whole.
struct EdgeRun {
  int64_t     delta = 0;     // A relative to L or E
  int64_t     to_start = 0;  // A relative to X
  bool        must_new = false;
  bool        must_old = false;
  const char* seen = "neither";
};

static void check_edge_runs(tmb_tb::TbEnv& env, const char* what, const std::vector<EdgeRun>& runs) {
  int  flips = 0;
  bool last_new = true;
  int64_t flip_at = 0, flip_to_start = 0;
  for (const EdgeRun& run : runs) {
    bool is_new = std::string(run.seen) == "new";
    bool is_old = std::string(run.seen) == "old";
    if (!is_new && !is_old)
      env.error(text("%s, A at %+lld: the frame carries neither entry whole", what, (long long)run.delta));
    if (run.must_new && !is_new)
      env.error(text("%s, A at %+lld (X%+lld): %s values, the new ones must apply", what,
                     (long long)run.delta, (long long)run.to_start, run.seen));
    if (run.must_old && !is_old)
      env.error(text("%s, A at %+lld (X%+lld): %s values, the old ones must stay", what,
                     (long long)run.delta, (long long)run.to_start, run.seen));
    if (is_old && last_new) {
      flips++;
      flip_at = run.delta;
      flip_to_start = run.to_start;
    }
    if (is_new && !last_new) flips++;
    last_new = is_new;
  }
  env.check(flips == 1, text("%s: the values flip %d times over the sweep", what, flips));
  env.note("%s: the old values stay from A at %+lld (X%+lld) on", what, (long long)flip_at,
           (long long)flip_to_start);
}

TB_TEST(cfg_urgency_host_edge) {
  TcpEnv t(env);
  t.start();
  t.apb.write_ok(TMB_REG_CTRL, TMB_CTRL_DSCP_EN_MASK);
  tmb_tb::OrderReference tagger;
  tagger.global.dscp_enable = true;
  HostSender host(env);
  std::vector<SentFrame> frames;
  capture_sent_frames(t, frames);

  // UDP frame of 120 bytes, 15 beats
  Bytes frame(120, 0);
  Mac   peer = mac_bytes(PEER_MAC), local = mac_bytes(LOCAL_MAC);
  for (int i = 0; i < 6; i++) {
    frame[size_t(i)]     = peer[size_t(i)];
    frame[size_t(6 + i)] = local[size_t(i)];
  }
  tmb_tb::put16(frame, 12, tmb_tb::TYPE_IPV4);
  frame[14] = 0x45;
  tmb_tb::put16(frame, 16, 106);
  tmb_tb::put16(frame, 20, 0x4000);
  frame[22] = 64;
  frame[23] = 17;
  tmb_tb::put32(frame, 26, LOCAL_IP);
  tmb_tb::put32(frame, 30, peer_ip(3));
  tmb_tb::put16(frame, 24, tmb_tb::ip_header_checksum(&frame[14], 20));
  for (size_t i = 34; i < frame.size(); i++) frame[i] = uint8_t(i * 7);
  const uint16_t vid = 0x1A2, svid = 0x3B4;

  for (unsigned c : {2u, 7u}) {
    std::vector<EdgeRun> runs;
    UrgencyModel value{uint8_t(c), false, uint8_t(c + 20)};
    t.apb.write_ok(TMB_REG_URGENCY(c), urgency_word(value));
    tmb_tb::u128 user = tmb_tb::BitPacker().field(2, 2).field(vid, 12).field(svid, 12).field(c, 3).value();
    for (int64_t delta = -3; delta <= 12; delta++) {
      UrgencyModel old_value = value;
      UrgencyModel new_value = fresh_urgency(env, old_value);
      uint64_t     first     = env.cycle() + 20;
      uint64_t     planned   = first + 14;  // last beat when htx_tready stays high
      size_t       seen_from = frames.size();
      host.send(frame, user, first);
      uint64_t access = timed_write(t, TMB_REG_URGENCY(c), urgency_word(new_value),
                                    uint64_t(int64_t(planned) + delta));
      value = new_value;
      env.wait_until([&] { return host.idle() && frames.size() > seen_from; }, 2000, "host frame sent");
      env.step(100);
      if (frames.size() != seen_from + 1) env.fail("one host frame expected on XGMII TX");
      const SentFrame& out = frames.back();
      EdgeRun run;
      run.delta    = int64_t(access) - int64_t(host.last_cycle);
      run.to_start = int64_t(access) - int64_t(out.start);
      run.must_new = access + 1 <= host.last_cycle;
      run.must_old = access + 3 >= out.start;
      Bytes with_new = tagger.tag_frame(frame, 2, vid, svid, new_value);
      Bytes with_old = tagger.tag_frame(frame, 2, vid, svid, old_value);
      run.seen = out.body == with_new ? "new" : out.body == with_old ? "old" : "neither";
      runs.push_back(run);
    }
    check_edge_runs(env, text("host frame, class %u", c).c_str(), runs);
  }
}

TB_TEST(cfg_urgency_echo_edge) {
  TcpEnv t(env);
  t.start();
  const unsigned c = 4;
  t.apb.write_ok(TMB_REG_CTRL, TMB_CTRL_DSCP_EN_MASK | c << TMB_CTRL_CTRL_URGENCY_SHIFT);
  std::vector<SentFrame> frames;
  capture_sent_frames(t, frames);
  uint64_t request_end = 0;
  t.on_rx_frame = [&](const tmb_tb::RxSent& sent) { request_end = sent.end_cycle; };

  echo::Echo e;
  e.data = 40;
  Bytes request = echo::echo_request(e, env);

  // Probe: cycles from the injection to the request's last FCS byte
  uint64_t injected = env.cycle();
  t.inject(request);
  env.wait_until([&] { return request_end != 0 && !frames.empty(); }, 2000, "probe echo reply");
  uint64_t lead = request_end - injected;
  env.note("request ends %llu cycles after injection, reply /S/ %llu cycles after its end",
           (unsigned long long)lead, (unsigned long long)(frames.back().start - request_end));
  env.step(200);

  UrgencyModel         value{uint8_t(c), false, 9};
  t.apb.write_ok(TMB_REG_URGENCY(c), urgency_word(value));
  std::vector<EdgeRun> runs;
  for (int64_t delta = -3; delta <= 48; delta++) {
    UrgencyModel old_value = value;
    UrgencyModel new_value = fresh_urgency(env, old_value);
    size_t       seen_from = frames.size();
    uint64_t     inject_at = env.cycle() + 10;
    env.step(inject_at - env.cycle());
    request_end = 0;
    t.inject(request);
    uint64_t planned = inject_at + lead;
    uint64_t access  = 0;
    if (int64_t(planned) + delta < int64_t(env.cycle()) + 2) {
      env.fail("echo write planned in the past");
    }
    access = timed_write(t, TMB_REG_URGENCY(c), urgency_word(new_value), uint64_t(int64_t(planned) + delta));
    value = new_value;
    env.wait_until([&] { return request_end != 0 && frames.size() > seen_from; }, 2000, "echo reply");
    env.step(100);
    if (frames.size() != seen_from + 1) env.fail("one echo reply expected on XGMII TX");
    const SentFrame& out = frames.back();
    EdgeRun run;
    run.delta    = int64_t(access) - int64_t(request_end);
    run.to_start = int64_t(access) - int64_t(out.start);
    run.must_new = access + 1 <= request_end;
    run.must_old = access + 4 >= out.start;
    size_t  ip   = 14;
    uint8_t dscp = uint8_t(out.body[ip + 1] >> 2);
    bool    sum  = tmb_tb::ip_header_checksum(&out.body[ip], 20) == 0;
    if (!sum) env.error(text("echo reply with A at %+lld: bad IP header checksum", (long long)run.delta));
    run.seen = dscp == new_value.dscp ? "new" : dscp == old_value.dscp ? "old" : "neither";
    runs.push_back(run);
  }
  check_edge_runs(env, "echo reply", runs);
  t.final_checks(true);
}

}  // namespace tmb_tcp_tb
