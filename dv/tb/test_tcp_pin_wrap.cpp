// =============================================================================
// test_tcp_pin_wrap.cpp : ring room above a held pin across 2^32
// =============================================================================

#include <algorithm>
#include <array>

#include "tcp_env.h"

using tmb_tb::TbEnv;
using tmb_tb::text;

namespace tmb_tcp_tb {

namespace {

constexpr int      ORDER_LENGTH    = 128;
constexpr unsigned SESSION_CLASS   = 3;  // control and retransmitted frames, PCP 3
constexpr int      ORDER_CLASS     = 5;  // orders, PCP 5
constexpr int      ORDERS_AFTER    = 18;  // behind the lost one

size_t submit(TcpEnv& t, uint8_t tag, int s) {
  tmb_tb::OrderPlan plan;
  plan.tag     = tag;
  plan.session = s;
  plan.tpl     = 0;
  plan.urgency = ORDER_CLASS;
  plan.decisions.push_back({tmb_tb::DEC_COMMIT, 0, {tmb_tb::Anchor::DECISION_DEADLINE, 0}});
  return t.orders->submit(plan);
}

}  // namespace

// =============================================================================
// Pin held across the wrap
// =============================================================================

// The session sends its control and retransmitted frames in urgency class 3
// and its orders in class 5. Its send sequence is first brought by
// acknowledged orders to U = 2^32 - T (T from 640 to 1,427). The order
// frame at U is lost, and the three orders behind it draw three duplicate
// ACKs while the peer pauses priority 3 by 802.1Qbb, so the fast
// retransmission from U waits and its pin holds U (interface section 11.1).
// Orders of class 5 are still admitted (section 3.2) and carry snd_max past
// 2^32 to about 2,400 bytes above U. Every admission, frame and byte is
// checked against the models. The pause then ends and the session recovers.
TB_TEST(tcp_pin_wrap_pause) {
  TcpEnv t(env);
  t.wscale = 14;
  t.enable_orders();
  t.start();
  for (int c = 0; c < 8; c++) t.order_model->global.urgency[size_t(c)].pcp = uint8_t(c);
  t.apb.write_ok(TMB_REG_CTRL, TMB_PAUSE_PFC << TMB_CTRL_PAUSE_MODE_SHIFT);
  const int s = 12;
  t.write_template(s, 0, order_template(ORDER_LENGTH, 0x3C));

  SessionSetup setup    = order_setup(env, s);
  setup.urgency         = SESSION_CLASS;
  setup.peer.offer_ws   = true;
  setup.peer.ws         = 14;
  setup.peer.window     = 1u << 20;
  setup.peer.ack_delay  = 200;
  SessionSetup prepared = t.begin_open(s, setup);

  // Cycle whose draw puts ISN + 1 between 2,048 and span bytes below 2^32.
  // The ISN sample alone is searched, on a model that only steps forward.
  LfsrModel isn_lfsr;
  uint64_t  zero = t.reset_end();
  uint64_t  from = env.cycle() - zero + 400 + env.random(0, 20000);
  uint64_t  span = uint64_t(env.plusarg_int("span", 24576));
  uint64_t  g    = 0;
  for (uint64_t c = from; c < from + 4000000; c++) {
    uint64_t sample = c + IsnModel::SAMPLE_SPACING;
    uint32_t isn    = uint32_t(isn_lfsr.at(sample)) + IsnModel::clock(sample);
    uint64_t left   = (1ull << 32) - (uint64_t(isn) + 1);
    if (left >= 2048 && left <= span) {
      g = c;
      break;
    }
  }
  if (!g) env.fail("no draw puts the ISN near 2^32 within 4,000,000 cycles");
  LfsrModel lfsr;
  OpenDraw  draw = IsnModel::draw(lfsr, g, PORT_BASE);
  env.step(zero + g - 3 - env.cycle());
  t.command(s, TMB_CMD_OPEN);
  EngineSegment syn = t.finish_open(s, prepared);
  if (syn.segment.seq != draw.isn) env.fail("ISN differs from the model's draw");

  // Acknowledged orders up to U
  uint32_t isn1  = draw.isn + 1;
  uint32_t left  = uint32_t(0u - isn1);
  uint32_t base  = uint32_t(env.random(640, 1300));
  uint32_t below = base + (left - base) % ORDER_LENGTH;
  int      lead  = int((left - below) / ORDER_LENGTH);
  uint8_t  tag   = 1;
  for (int done = 0; done < lead;) {
    for (int i = 0; i < 4 && done < lead; i++, done++) submit(t, tag++, s);
    t.orders->drain(20000);
  }
  t.run_until_quiet(100000, "orders below U acknowledged");
  const uint32_t pin = uint32_t(0u - below);
  uint32_t       max = t.session_register(s, TMB_SREG_SND_MAX);
  if (max != pin) env.fail(text("SND_MAX 0x%08x before the loss, expected U = 0x%08x", max, pin));
  env.note("ISN 0x%08x, %d orders to U = 0x%08x", draw.isn, lead, pin);

  // Priority 3 paused for the rest of the run
  std::array<uint16_t, 8> quanta{};
  quanta[SESSION_CLASS] = 0xFFFF;
  t.inject(tmb_tb::pfc_frame(mac_bytes(PEER_MAC), 1u << SESSION_CLASS, quanta));
  env.wait_until([&]() { return t.rx.idle(); }, 1000, "PFC frame sent");
  env.step(16);
  t.orders->paused[SESSION_CLASS] = true;

  // The frame at U is lost once; three more draw the duplicate ACKs
  bool lost = false;
  t.to_peer.drop_if = [&](const Bytes& frame) {
    tmb_tb::ParsedSegment parsed = tmb_tb::parse_segment(frame);
    if (lost || !parsed.ok || parsed.segment.seq != pin || parsed.segment.payload.empty()) return false;
    lost = true;
    return true;
  };
  uint64_t mark = env.cycle();
  for (int i = 0; i < 4; i++) submit(t, tag++, s);
  t.orders->drain(20000);
  // Copied, because t.received can reallocate while the test runs
  RxEvent third;
  bool    found = false;
  env.wait_until([&]() {
    for (const RxEvent& event : t.received)
      if (event.session == s && event.cycle >= mark && event.due.due) {
        third = event;
        found = true;
      }
    return found;
  }, 4000, "third duplicate ACK");
  env.check(lost, "the order frame at U was not lost");
  env.check(third.due.seq == pin, text("fast retransmission due from 0x%08x, U = 0x%08x",
                                       third.due.seq, pin));
  env.step(200);

  // Orders of class 5 past 2^32 while the retransmission waits
  uint64_t held_from = env.cycle();
  size_t   first     = t.orders->records();
  for (int done = 4; done < ORDERS_AFTER;) {
    for (int i = 0; i < 4 && done < ORDERS_AFTER; i++, done++) submit(t, tag++, s);
    t.orders->drain(20000);
  }
  env.step(200);
  uint64_t released = env.cycle();
  uint32_t top      = t.session_register(s, TMB_SREG_SND_MAX);
  unsigned admitted = 0;
  unsigned crossed  = 0;
  for (size_t i = first; i < t.orders->records(); i++) {
    const tmb_tb::OrderRecord& record = t.orders->record(i);
    if (record.admission != tmb_tb::ADM_ACCEPTED) continue;
    admitted++;
    if (record.end_seq < pin) crossed++;
  }
  env.check(seq_gt(top, 0) && top < 0x10000u, text("SND_MAX 0x%08x did not pass 2^32", top));
  env.check(crossed > 0, "no order admitted above 2^32 while the pin held U");
  for (const EngineSegment& seen : t.segments)
    if (seen.session == s && seen.cycle > third.cycle && !seen.segment.payload.empty() &&
        seen.segment.seq == pin)
      env.error(text("retransmission from U left in cycle %llu, during the pause",
                     (unsigned long long)seen.cycle));
  env.note("%u orders admitted in %llu cycles behind the held retransmission, %u above 2^32; "
           "SND_MAX 0x%08x, %u bytes above U",
           admitted, (unsigned long long)(released - held_from), crossed, top, top - pin);

  // Pause ends, the retransmission fills the hole
  quanta[SESSION_CLASS] = 0;
  t.inject(tmb_tb::pfc_frame(mac_bytes(PEER_MAC), 1u << SESSION_CLASS, quanta));
  t.orders->paused[SESSION_CLASS] = false;
  t.run_until_quiet(200000, "orders acknowledged after the pause");
  uint32_t una = t.session_register(s, TMB_SREG_SND_UNA);
  env.check(una == top, text("SND_UNA 0x%08x after recovery, SND_MAX 0x%08x", una, top));
  env.check(t.stat(TMB_STAT_RETX_FAST) >= 1, "RETX_FAST not counted");
  t.pcap_tx.allow("tcp.analysis.out_of_order", 4);
  t.pcap_tx.allow("tcp.analysis.lost_segment", 4);
  t.final_checks(true);
}

}  // namespace tmb_tcp_tb
