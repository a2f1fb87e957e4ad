// =============================================================================
// test_tcp_keepalive.cpp : keepalive probe limit and first idle period
// =============================================================================

#include <algorithm>
#include <cstdio>

#include "tcp_env.h"

using tmb_tb::TbEnv;

namespace tmb_tcp_tb {

namespace {

bool keepalive_probe(const EngineSegment& seen, uint32_t snd_una) {
  const Segment& f = seen.segment;
  return f.flags == FLAG_ACK && f.payload.empty() && f.seq == snd_una - 1;
}

std::vector<uint64_t> probe_cycles(const TcpEnv& t, int s, uint32_t snd_una, uint64_t after) {
  std::vector<uint64_t> out;
  for (const EngineSegment& seen : t.segments)
    if (seen.session == s && seen.cycle > after && keepalive_probe(seen, snd_una))
      out.push_back(seen.cycle);
  return out;
}

std::vector<uint64_t> rst_cycles(const TcpEnv& t, int s) {
  std::vector<uint64_t> out;
  for (const EngineSegment& seen : t.of(s, FLAG_RST, false)) out.push_back(seen.cycle);
  return out;
}

// Opens session s with its SYN-ACK held on the link for `delay` cycles, and
// returns the cycle of the SYN-ACK's last FCS byte on XGMII RX.
uint64_t open_late_synack(TcpEnv& t, int s, const SessionSetup& setup, uint64_t delay) {
  TbEnv&   env        = t.env;
  uint64_t synack_end = 0;
  auto     previous   = t.on_rx_frame;
  t.on_rx_frame       = [&](const tmb_tb::RxSent& sent) {
    if (previous) previous(sent);
    if (sent.bad || sent.bytes.size() < 64) return;
    Bytes                 body(sent.bytes.begin(), sent.bytes.end() - 4);
    tmb_tb::ParsedSegment parsed = tmb_tb::parse_segment(body);
    if (parsed.ok && (parsed.segment.flags & FLAG_SYN) && (parsed.segment.flags & FLAG_ACK))
      synack_end = sent.end_cycle;
  };
  SessionSetup with_peer = t.begin_open(s, setup);
  t.command(s, TMB_CMD_OPEN);
  env.wait_until([&] { return t.syns.count(s) != 0; }, 4000, "SYN");
  t.hold_link = true;
  env.step(delay);
  t.hold_link = false;
  t.finish_open(s, with_peer);
  t.on_rx_frame = previous;
  env.check(synack_end != 0, "SYN-ACK not seen on XGMII RX");
  return synack_end;
}

void check_gap(TbEnv& env, uint64_t from, uint64_t to, uint64_t expected, const std::string& what) {
  uint64_t gap = to - from;
  // /S/ can move by one cycle with the lane and idle count of the frame ahead
  env.check(gap + 1 >= expected && gap <= expected + 1,
            what + " " + std::to_string(gap) + " cycles, expected " + std::to_string(expected));
}

}  // namespace

// =============================================================================
// Probe limit
// =============================================================================

// KEEPALIVE is 16 ticks of 128 cycles with a limit of 3 probes. The SYN-ACK
// is held on the link for six ticks, so an idle time counted from the SYN
// would end six ticks early. With the peer's frames held, the session sends
// probes at A + K, A + 2K and A + 3K and an RST at A + 4K, where A is the
// tick of the keepalive arm after the SYN-ACK. Then the link is opened for
// a second connection: two probes go unanswered, the held answers are
// delivered and clear the count, and three more probes follow the last
// answer before the RST. SESS_EVENT and IRQ_STATUS report the reset.
TB_TEST(tcp_keepalive_limit) {
  TcpEnv t(env);
  t.start();
  const uint32_t idle_ticks = 16;
  const uint32_t limit      = 3;
  t.apb.write_ok(TMB_REG_KEEPALIVE, idle_ticks | (limit << TMB_KEEPALIVE_PROBES_SHIFT));
  env.check(t.apb.read_value(TMB_REG_KEEPALIVE) == (idle_ticks | (limit << TMB_KEEPALIVE_PROBES_SHIFT)),
            "KEEPALIVE does not read back");
  const int      s      = 12;
  const uint64_t tick   = t.tick_cycles;
  const uint64_t period = uint64_t(idle_ticks) * tick;

  // First connection: SYN-ACK late, peer silent
  SessionSetup setup      = order_setup(env, s);
  uint64_t     synack_end = open_late_synack(t, s, setup, 6 * tick);
  uint32_t     snd_una    = t.syns.at(s).segment.seq + 1;
  uint64_t     syn_cycle  = t.syns.at(s).cycle;
  t.hold_link             = true;
  env.wait_until([&] { return !rst_cycles(t, s).empty(); }, (limit + 3) * period, "keepalive RST");
  std::vector<uint64_t> probes = probe_cycles(t, s, snd_una, synack_end);
  uint64_t              rst    = rst_cycles(t, s).front();
  env.check(probes.size() == limit, std::to_string(probes.size()) + " probes before the RST, expected " +
                                        std::to_string(limit));
  if (probes.size() == limit) {
    // The first idle time counts from the SYN-ACK, not from the SYN
    uint64_t first = probes[0] - synack_end;
    env.check(first > period - tick && first <= period + tick + 200,
              "first probe " + std::to_string(first) + " cycles after the SYN-ACK, expected " +
                  std::to_string(period - tick) + " to " + std::to_string(period + tick + 200));
    env.check(probes[0] - syn_cycle > period + 5 * tick, "first probe timed from the SYN");
    for (size_t i = 1; i < probes.size(); i++)
      check_gap(env, probes[i - 1], probes[i], period, "probe interval");
    check_gap(env, probes.back(), rst, period, "last probe to RST");
  }
  t.wait_state(s, TMB_TCP_CLOSED, 2000);
  uint32_t irq = t.apb.read_value(TMB_REG_IRQ_STATUS);
  env.check(irq == (TMB_IRQ_ESTABLISHED_MASK | TMB_IRQ_CLOSED_MASK | TMB_IRQ_KEEPALIVE_MASK),
            "IRQ_STATUS " + std::to_string(irq) + " after the keepalive reset");
  uint32_t first_event = t.apb.read_value(TMB_REG_SESS_EVENT);
  env.check(first_event == (uint32_t(s) | TMB_SESS_EVENT_ESTABLISHED_MASK),
            "first SESS_EVENT " + std::to_string(first_event));
  uint32_t close_event = t.apb.read_value(TMB_REG_SESS_EVENT);
  env.check(close_event == (uint32_t(s) | TMB_SESS_EVENT_CLOSED_MASK | TMB_SESS_EVENT_KEEPALIVE_MASK),
            "closing SESS_EVENT " + std::to_string(close_event));
  env.check(t.apb.read_value(TMB_REG_SESS_EVENT) == TMB_SESS_EVENT_RESET, "a third session event");
  env.check(t.stat(TMB_STAT_RST_SENT) == 1, "RST_SENT after the keepalive reset");
  t.apb.write_ok(TMB_REG_IRQ_STATUS, 0x7F);
  t.hold_link = false;
  env.step(2000);

  // Second connection: answers held for two probes, then delivered
  const int s2 = 13;
  t.open(s2, order_setup(env, s2));
  uint32_t una2 = t.syns.at(s2).segment.seq + 1;
  uint64_t from = env.cycle();
  t.hold_link   = true;
  env.wait_until([&] { return probe_cycles(t, s2, una2, from).size() >= 2; }, 4 * period,
                 "two unanswered probes");
  env.step(400);
  uint64_t answered_from = env.cycle();
  t.hold_link            = false;
  env.wait_until(
      [&] {
        for (const RxEvent& event : t.received)
          if (event.session == s2 && event.cycle >= answered_from) return true;
        return false;
      },
      2000, "held answers delivered");
  env.step(400);
  uint64_t last_answer = 0;
  for (const RxEvent& event : t.received)
    if (event.session == s2) last_answer = std::max(last_answer, event.cycle);
  t.hold_link = true;
  env.wait_until([&] { return !rst_cycles(t, s2).empty(); }, (limit + 3) * period, "second keepalive RST");
  std::vector<uint64_t> later = probe_cycles(t, s2, una2, last_answer);
  uint64_t              rst2  = rst_cycles(t, s2).front();
  env.check(later.size() == limit, std::to_string(later.size()) + " probes after the answers, expected " +
                                       std::to_string(limit));
  if (later.size() == limit) {
    uint64_t first = later[0] - last_answer;
    env.check(first > period - tick && first <= period + tick + 200,
              "probe " + std::to_string(first) + " cycles after the last answer");
    check_gap(env, later.back(), rst2, period, "last probe to RST after answers");
  }
  env.note("probes %zu then %zu, SYN-ACK %llu cycles after the SYN", probes.size(), later.size(),
           (unsigned long long)(synack_end - syn_cycle));
  t.hold_link = false;
  t.wait_state(s2, TMB_TCP_CLOSED, 2000);
  t.run_until_quiet(20000, "link drained");
  t.final_checks(true);
}

// With PROBES 0 the session is probed every K ticks without a limit, past the
// count's saturation at 15.
TB_TEST(tcp_keepalive_no_limit) {
  TcpEnv t(env);
  t.start();
  const uint32_t idle_ticks = 4;
  t.apb.write_ok(TMB_REG_KEEPALIVE, idle_ticks);
  const int s = 3;
  t.open(s, order_setup(env, s));
  uint32_t snd_una = t.syns.at(s).segment.seq + 1;
  uint64_t period  = uint64_t(idle_ticks) * t.tick_cycles;
  uint64_t from    = env.cycle();
  t.hold_link      = true;
  env.wait_until([&] { return probe_cycles(t, s, snd_una, from).size() >= 20; }, 24 * period,
                 "twenty unanswered probes");
  std::vector<uint64_t> probes = probe_cycles(t, s, snd_una, from);
  for (size_t i = 1; i < probes.size(); i++) check_gap(env, probes[i - 1], probes[i], period, "probe interval");
  env.check(rst_cycles(t, s).empty(), "RST with no probe limit");
  env.check(t.state(s) == TMB_TCP_ESTABLISHED, "session left ESTABLISHED");
  // Keepalive off, so the link can fall quiet once the answers are in
  t.apb.write_ok(TMB_REG_KEEPALIVE, 0);
  t.hold_link = false;
  t.run_until_quiet(20000, "held answers delivered");
  t.final_checks(true);
}

}  // namespace tmb_tcp_tb
