// =============================================================================
// test_tcp_more.cpp : keepalive, port clash in SYN_SENT, send wrap
// =============================================================================

#include <algorithm>
#include <cstdio>
#include <map>

#include "tcp_env.h"

using tmb_tb::TbEnv;
using tmb_tb::text;

namespace tmb_tcp_tb {

namespace {

bool is_probe(const EngineSegment& seen, uint32_t snd_una) {
  const Segment& f = seen.segment;
  return f.flags == FLAG_ACK && f.payload.empty() && f.seq == snd_una - 1;
}

std::vector<EngineSegment> probes(const TcpEnv& t, int s, uint32_t snd_una, uint64_t after) {
  std::vector<EngineSegment> out;
  for (const EngineSegment& seen : t.segments)
    if (seen.session == s && seen.cycle > after && is_probe(seen, snd_una)) out.push_back(seen);
  return out;
}

// Last segment of session s that reached the engine before `cycle`
uint64_t last_received(const TcpEnv& t, int s, uint64_t cycle) {
  uint64_t last = 0;
  for (const RxEvent& event : t.received)
    if (event.session == s && event.cycle < cycle) last = std::max(last, event.cycle);
  return last;
}

}  // namespace

// =============================================================================
// Keepalive
// =============================================================================

// KEEPALIVE is 16 ticks of 128 cycles. An idle ESTABLISHED session sends a
// probe at snd_una - 1 with rcv_nxt once it has received nothing for the
// idle time. The peer first answers three probes, and each answer restarts
// the idle time. Then the link holds the peer's frames for three more probes,
// which follow one idle time apart, and the session stays ESTABLISHED with no
// RST. The probe timing allows one tick either way for the tick phase.
TB_TEST(tcp_keepalive_probes) {
  TcpEnv t(env);
  t.start();
  const uint32_t idle_ticks = 16;
  t.apb.write_ok(TMB_REG_KEEPALIVE, idle_ticks);
  const int    s     = 9;
  SessionSetup setup = order_setup(env, s);
  t.open(s, setup);
  uint32_t snd_una = t.syns.at(s).segment.seq + 1;
  uint64_t period  = uint64_t(idle_ticks) * t.tick_cycles;
  uint64_t low     = period - t.tick_cycles;
  uint64_t high    = period + t.tick_cycles + 300;

  // Answered probes
  uint64_t from = t.syns.at(s).cycle;
  env.wait_until([&] { return probes(t, s, snd_una, from).size() >= 3; }, 6 * period,
                 "three answered keepalive probes");
  std::vector<EngineSegment> answered = probes(t, s, snd_una, from);
  for (size_t i = 0; i < 3; i++) {
    // The SYN-ACK, which starts the first idle time, is not in the receive
    // log, so the first probe is timed from the SYN with room for its answer
    const EngineSegment& probe = answered[i];
    uint64_t idle_from = i == 0 ? t.syns.at(s).cycle : last_received(t, s, probe.cycle);
    uint64_t idle      = probe.cycle - idle_from;
    uint64_t limit     = i == 0 ? high + 400 : high;
    env.check(idle >= low && idle <= limit,
              "answered probe " + std::to_string(i) + " after " + std::to_string(idle) +
                  " idle cycles, expected " + std::to_string(low) + " to " + std::to_string(limit));
    env.check(probe.segment.ack == setup.peer.iss + 1, "probe ACK field is not rcv_nxt");
  }
  env.step(200);
  env.check(t.peer.session(s).probes >= 3, "the peer saw no keepalive probe");

  // Unanswered probes
  uint64_t held_from = env.cycle();
  t.hold_link        = true;
  env.wait_until([&] { return probes(t, s, snd_una, held_from).size() >= 4; }, 6 * period,
                 "four unanswered keepalive probes");
  std::vector<EngineSegment> silent = probes(t, s, snd_una, held_from);
  for (size_t i = 1; i < 4; i++) {
    uint64_t gap = silent[i].cycle - silent[i - 1].cycle;
    env.check(gap >= low && gap <= high,
              "unanswered probes " + std::to_string(gap) + " cycles apart, expected " +
                  std::to_string(low) + " to " + std::to_string(high));
  }
  env.check(t.state(s) == TMB_TCP_ESTABLISHED, "session left ESTABLISHED without answers");
  env.check(t.of(s, FLAG_RST, false).empty(), "RST sent while probes were unanswered");
  env.note("%zu answered and %zu unanswered probes, period %llu cycles", answered.size(),
           silent.size(), (unsigned long long)period);

  t.hold_link = false;
  t.run_until_quiet(20000, "held answers delivered");
  t.final_checks(true);
}

// =============================================================================
// Keepalive probe limit
// =============================================================================

namespace {

// KEEPALIVE.PROBES, SESS_EVENT.KEEPALIVE and IRQ_STATUS.KEEPALIVE of
// interface sections 6.3 and 7
constexpr uint32_t KEEPALIVE_PROBES_SHIFT = 24;
constexpr uint32_t KEEPALIVE_PROBES_MASK  = 0x0F000000u;
constexpr uint32_t KEEPALIVE_RESET        = 0x09000000u;
constexpr uint32_t EVENT_KEEPALIVE_MASK   = 0x00002000u;
constexpr uint32_t IRQ_KEEPALIVE_MASK     = 0x00000040u;

}  // namespace

// KEEPALIVE has its reset value (PROBES 9) or, with +probes=N, PROBES N,
// and TICKS is 8. The peer either stays silent after the SYN-ACK, or with
// +answered=M answers M probes and then stays silent. From the SYN-ACK, or
// from the last segment the engine accepted, the expiries of the next N idle
// periods send one probe each, and the expiry after them sends an RST that
// closes the session, reported by SESS_EVENT with CLOSED and KEEPALIVE and
// by IRQ_STATUS (interface section 10.5.4). The first period after the
// SYN-ACK is timed from the end of the SYN-ACK on XGMII RX, and every later
// one from the probe or RST before it, with one tick either way for the
// tick phase.
TB_TEST(tcp_keepalive_probe_limit) {
  TcpEnv t(env);
  t.start();
  const uint32_t idle_ticks = 8;
  const int      answered   = int(env.plusarg_int("answered", 0));
  uint32_t       reset_value = t.apb.read_value(TMB_REG_KEEPALIVE);
  env.check(reset_value == KEEPALIVE_RESET, text("KEEPALIVE reads 0x%08x after reset, expected 0x%08x",
                                                 reset_value, KEEPALIVE_RESET));
  uint32_t probes_field = (reset_value & KEEPALIVE_PROBES_MASK) >> KEEPALIVE_PROBES_SHIFT;
  if (env.has_plusarg("probes")) probes_field = uint32_t(env.plusarg_int("probes", 9)) & 0xF;
  const int limit = int(probes_field);
  if (limit == 0) env.fail("+probes=0 sets no limit, which this test does not cover");
  t.apb.write_ok(TMB_REG_KEEPALIVE, (probes_field << KEEPALIVE_PROBES_SHIFT) | idle_ticks);
  t.apb.write_ok(TMB_REG_IRQ_STATUS, 0xFFFFFFFFu);

  const int s = 13;
  uint64_t  syn_ack_end = 0;
  std::map<uint64_t, int> rx_tails;
  t.on_rx_frame = [&](const tmb_tb::RxSent& sent) {
    tmb_tb::ParsedSegment parsed = tmb_tb::parse_segment(Bytes(sent.bytes.begin(), sent.bytes.end() - 4));
    if (parsed.ok && (parsed.segment.flags & FLAG_SYN) && syn_ack_end == 0) syn_ack_end = sent.end_cycle;
    rx_tails[sent.end_cycle] = rx_tail_cycles(sent.bytes.size(), sent.start_lane);
  };
  SessionSetup setup = order_setup(env, s);
  t.open(s, setup);
  uint32_t snd_una = t.syns.at(s).segment.seq + 1;
  if (syn_ack_end == 0) env.fail("SYN-ACK not seen on XGMII RX");
  const uint64_t period = uint64_t(idle_ticks) * t.tick_cycles;
  const uint64_t low    = period - t.tick_cycles;
  const uint64_t high   = period + t.tick_cycles + 300;

  // Answered probes, then silence
  uint64_t quiet_from = syn_ack_end;
  if (answered == 0) t.hold_link = true;
  if (answered > 0) {
    env.wait_until([&] { return int(probes(t, s, snd_una, syn_ack_end).size()) >= answered; },
                   uint64_t(answered + 2) * period, "answered keepalive probes");
    env.wait_until([&] { return last_received(t, s, env.cycle() + 1) > probes(t, s, snd_una, syn_ack_end).back().cycle; },
                   2000, "the answer to the last answered probe");
    t.hold_link = true;
    quiet_from = last_received(t, s, env.cycle() + 1);
  }

  // Probes and the RST after the silence began
  auto rst_seen = [&] {
    for (const EngineSegment& seen : t.segments)
      if (seen.session == s && (seen.segment.flags & FLAG_RST) && seen.cycle > quiet_from) return true;
    return false;
  };
  env.wait_until(rst_seen, uint64_t(limit + 3) * period, "RST after unanswered keepalive probes");
  std::vector<uint64_t> marks{quiet_from};
  for (const EngineSegment& seen : probes(t, s, snd_una, quiet_from)) marks.push_back(seen.cycle);
  uint64_t rst_cycle = 0;
  for (const EngineSegment& seen : t.segments)
    if (seen.session == s && (seen.segment.flags & FLAG_RST) && seen.cycle > quiet_from && rst_cycle == 0)
      rst_cycle = seen.cycle;
  int silent = int(marks.size()) - 1;
  env.check(silent == limit, text("%d unanswered probes before the RST, expected %d", silent, limit));
  marks.push_back(rst_cycle);
  for (size_t i = 1; i < marks.size(); i++) {
    uint64_t gap  = marks[i] - marks[i - 1];
    uint64_t to  = i == 1 ? high + 100 : high;
    env.check(gap >= low && gap <= to,
              text("%s %zu came %llu cycles after the %s, expected %llu to %llu",
                   i + 1 == marks.size() ? "RST" : "probe", i, (unsigned long long)gap,
                   i == 1 ? (answered ? "last accepted segment" : "SYN-ACK") : "probe before",
                   (unsigned long long)low, (unsigned long long)to));
  }

  // Expiry ticks: the idle period starts in the tick of the eighth cycle
  // after the SYN-ACK enters the pipeline, or in the tick in which the last
  // accepted segment enters (F + 17 + d, interface section 12.6), and the
  // j-th expiry after it is due K j ticks later. Every probe follows the
  // start of its expiry's tick by the same count, at least 81 cycles.
  bool     known = rx_tails.count(quiet_from) != 0;
  uint64_t extra = known ? uint64_t(rx_tails[quiet_from]) : 1;
  uint64_t entry = quiet_from + 17 + extra + (answered ? 0 : 8);
  uint64_t zero  = t.reset_end();
  uint64_t base  = (entry - zero) / t.tick_cycles;
  int64_t  lag   = -1;
  for (size_t j = 1; j < marks.size(); j++) {
    uint64_t due  = zero + (base + j * idle_ticks) * t.tick_cycles;
    int64_t  this_lag = int64_t(marks[j]) - int64_t(due);
    bool     rst = j + 1 == marks.size();
    if (j == 1) lag = this_lag;
    if ((this_lag < 81 || this_lag > 81 + 200 || (!rst && this_lag != lag)) && j < 12)
      env.error(text("%s %zu starts %lld cycles after the start of tick %llu, its expiry's, where the first "
                     "probe starts %lld cycles after its tick",
                     rst ? "RST" : "probe", j, (long long)this_lag, (unsigned long long)(base + j * idle_ticks),
                     (long long)lag));
  }
  if (!known) env.error("the segment that began the silence was not seen on XGMII RX");

  // Closed, reported once with KEEPALIVE
  env.step(200);
  env.check(t.state(s) == TMB_TCP_CLOSED, "session not CLOSED after the keepalive RST");
  uint32_t first = t.apb.read_value(TMB_REG_SESS_EVENT);
  env.check(first == (uint32_t(s) | TMB_SESS_EVENT_ESTABLISHED_MASK),
            text("first SESS_EVENT 0x%08x, expected ESTABLISHED of session %d", first, s));
  uint32_t event = t.apb.read_value(TMB_REG_SESS_EVENT);
  env.check(event == (uint32_t(s) | TMB_SESS_EVENT_CLOSED_MASK | EVENT_KEEPALIVE_MASK),
            text("SESS_EVENT 0x%08x after the keepalive RST, expected CLOSED and KEEPALIVE of session %d", event, s));
  env.check(t.apb.read_value(TMB_REG_SESS_EVENT) == TMB_SESS_EVENT_RESET, "a further session event");
  uint32_t irq = t.apb.read_value(TMB_REG_IRQ_STATUS);
  env.check((irq & (IRQ_KEEPALIVE_MASK | TMB_IRQ_CLOSED_MASK)) == (IRQ_KEEPALIVE_MASK | TMB_IRQ_CLOSED_MASK) &&
                (irq & TMB_IRQ_TIMEOUT_MASK) == 0,
            text("IRQ_STATUS 0x%08x after the keepalive RST, expected CLOSED and KEEPALIVE without TIMEOUT", irq));
  env.check(t.stat(TMB_STAT_RST_SENT) == 1, "RST_SENT did not count the keepalive RST");
  env.note("%d answered and %d unanswered probes, RST %llu cycles after the silence began", answered, silent,
           (unsigned long long)(rst_cycle - quiet_from));

  t.to_engine.clear();
  t.hold_link = false;
  t.model.close(s);
  t.run_until_quiet(20000, "RST at the peer");
  t.final_checks(false);
}

// =============================================================================
// Port clash with a session in SYN_SENT
// =============================================================================

// Session A (40) opens toward a peer that never answers, so it stays in
// SYN_SENT (RTO_INIT outlasts the test). Session B (41) has the same peer IP
// and port, and its OPEN is timed from the LFSR model so that its first port
// sample repeats A's port. The engine must take the next sample 64 cycles
// later, with the ISN and timestamp offset after it.
TB_TEST(tcp_open_port_collision_syn_sent) {
  TcpEnv t(env);
  t.rto_init_ticks = 20000;
  t.start();
  LfsrModel    lfsr;
  SessionSetup a;
  a.peer.ip   = peer_ip(40);
  a.peer.port = peer_port(40);
  a.peer.iss  = 0x01020304;
  t.configure_session(40, a);
  t.command(40, TMB_CMD_OPEN);
  const EngineSegment* syn_a = nullptr;
  env.wait_until(
      [&] {
        for (const EngineSegment& seen : t.segments)
          if ((seen.segment.flags & FLAG_SYN) && seen.segment.dst_port == a.peer.port) {
            syn_a = &seen;
            return true;
          }
        return false;
      },
      4000, "SYN of session A");
  uint16_t a_port = syn_a->segment.src_port;
  uint16_t taken  = uint16_t(a_port - PORT_BASE);

  // A's SYN must have left the link before the peer learns B's address
  env.step(400);
  env.check(t.to_peer.in_flight() == 0, "SYN of session A still in the link");
  env.check(t.state(40) == TMB_TCP_SYN_SENT, "session A not in SYN_SENT");

  // B shares A's peer address; only B is known to the peer
  SessionSetup b = a;
  b.peer.iss     = 0x0A0B0C0D;
  t.peer.add_session(41, b.peer);
  t.configure_session(41, b);

  uint64_t zero  = t.reset_end();
  uint64_t from  = env.cycle() - zero + 400;
  uint64_t clash = 0;
  for (uint64_t g = from; g < from + 400000; g++)
    if ((lfsr.at(g) & 0x3FFF) == taken) {
      clash = g;
      break;
    }
  if (!clash) env.fail("no LFSR sample repeats the port within 400,000 cycles");
  env.step(zero + clash - 3 - env.cycle());
  t.command(41, TMB_CMD_OPEN);
  EngineSegment syn_b = t.finish_open(41, b);
  OpenDraw      draw  = IsnModel::draw(lfsr, clash + IsnModel::SAMPLE_SPACING, PORT_BASE);
  env.check(t.command_setup == zero + clash - 3, "CMD write did not start in the planned cycle");
  env.check(syn_b.segment.src_port != a_port, "second open reused the port of a SYN_SENT session");
  env.check(syn_b.segment.src_port == draw.port && syn_b.segment.seq == draw.isn,
            "second open did not take the sample 64 cycles after the clash (port " +
                std::to_string(syn_b.segment.src_port) + ", model " + std::to_string(draw.port) +
                ")");
  unsigned state = t.state(40);
  env.check(state == TMB_TCP_SYN_SENT,
            "session A left SYN_SENT (state " + std::to_string(state) + ") before the check");
  env.note("clash at cycle %llu, B took port %u", (unsigned long long)clash, syn_b.segment.src_port);
  t.final_checks(false);
}

// =============================================================================
// Send sequence wrap
// =============================================================================

// The OPEN is timed from the LFSR model so that the ISN lies a few thousand
// bytes below 2^32. Both sides offer window scale 14. Orders of 128 bytes
// then carry the send sequence across the wrap, with the peer acknowledging
// every second segment. Sequence space stays contiguous, every ACK across
// the wrap is taken, SND_UNA reaches SND_MAX, and the captures pass tshark.
TB_TEST(tcp_send_wrap_wscale14) {
  TcpEnv t(env);
  t.wscale = 14;
  t.enable_orders();
  t.start();
  const int s = 7;
  t.write_template(s, 0, order_template(128, 0x5A));

  SessionSetup setup    = order_setup(env, s);
  setup.peer.offer_ws   = true;
  setup.peer.ws         = 14;
  setup.peer.window     = 1u << 20;
  setup.peer.ack_delay  = 200;
  SessionSetup prepared = t.begin_open(s, setup);

  // Cycle whose draw puts ISN + 1 between span and 256 bytes below 2^32
  LfsrModel lfsr;
  uint64_t  zero  = t.reset_end();
  uint64_t  from  = env.cycle() - zero + 400;
  uint64_t  span  = uint64_t(env.plusarg_int("span", 131072));
  uint64_t  g     = 0;
  OpenDraw  draw;
  for (uint64_t c = from; c < from + 4000000; c++) {
    OpenDraw candidate = IsnModel::draw(lfsr, c, PORT_BASE);
    uint64_t left      = (1ull << 32) - (uint64_t(candidate.isn) + 1);
    if (left >= 256 && left <= span) {
      g    = c;
      draw = candidate;
      break;
    }
  }
  if (!g) env.fail("no draw puts the ISN near 2^32 within 4,000,000 cycles");
  env.note("open timed for cycle %llu, ISN 0x%08x", (unsigned long long)g, draw.isn);
  env.step(zero + g - 3 - env.cycle());
  t.command(s, TMB_CMD_OPEN);
  EngineSegment syn = t.finish_open(s, prepared);
  if (syn.segment.seq != draw.isn)
    env.fail("ISN 0x" + std::to_string(syn.segment.seq) + " differs from the model's draw");

  // Orders past the wrap
  uint32_t isn1    = draw.isn + 1;
  uint32_t left    = uint32_t(0u - isn1);
  int      orders  = int(left / 128) + 12;
  int      done    = 0;
  uint8_t  tag     = 1;
  while (done < orders) {
    for (int i = 0; i < 4 && done < orders; i++, done++) t.submit_order(tag++, s, 0);
    t.orders->drain(20000);
  }
  t.run_until_quiet(100000, "orders acknowledged");

  env.check(t.orders->committed() == uint64_t(orders),
            "committed " + std::to_string(t.orders->committed()) + " of " + std::to_string(orders));
  uint32_t end = isn1 + uint32_t(orders) * 128;
  env.check(end < 0x10000u, "orders did not cross the wrap");
  uint32_t una = t.session_register(s, TMB_SREG_SND_UNA);
  uint32_t max = t.session_register(s, TMB_SREG_SND_MAX);
  env.check(una == end && max == end, "SND_UNA " + std::to_string(una) + ", SND_MAX " +
                                          std::to_string(max) + ", expected " +
                                          std::to_string(end));
  bool crossed = false;
  for (size_t i = 0; i < t.orders->records(); i++) {
    const tmb_tb::OrderRecord& record = t.orders->record(i);
    if (record.end_seq >= 0xFFFFFF80u) crossed = true;
  }
  env.check(crossed, "no order frame straddles or reaches the last bytes below 2^32");
  env.note("%d orders from ISN 0x%08x to 0x%08x", orders, draw.isn, end);
  t.final_checks(true);
}

}  // namespace tmb_tcp_tb
