// =============================================================================
// test_rx_latency.cpp : effects of a peer segment around its FCS
// =============================================================================

#include <algorithm>
#include <cstdio>
#include <functional>
#include <vector>

#include "tcp_env.h"

using tmb_tb::TbEnv;
using tmb_tb::text;

namespace tmb_tcp_tb {

namespace {

constexpr int      SESSION        = 11;
constexpr uint32_t TSVAL_STEP     = 100000;
constexpr size_t   PAYLOAD_BYTES  = 1400;
constexpr uint64_t ORDER_SPACING  = 20;
constexpr uint64_t WATCH_AFTER    = 400;
// Beat of an untagged timestamped frame that carries the end of TSecr
// (bytes 62 to 65), after the ACK field in beat 5
constexpr uint64_t TSECR_BEAT     = 8;

struct RegisterRead {
  uint64_t first_access = 0;  // the state of this cycle is returned
  uint32_t value        = 0;
};

}  // namespace

// =============================================================================
// Segment whose FCS has not arrived
// =============================================================================

// Order A is committed and the peer holds its ACK (delayed ACK). The peer
// then sends a 1,400-byte segment that acknowledges A and carries a TSval
// far above ts_recent, so every effect of the segment can be told from the
// values before it. Orders are requested every 20 cycles and SND_UNA is read
// back to back from before the segment's /S/ to well after its last FCS
// byte. Until that byte has arrived the segment must move nothing: no engine
// frame whose ACK and TSecr beats have left by that cycle carries its TSval
// as TSecr or its end as ACK, and no SND_UNA read returns A's end.
TB_TEST(rx_fcs_pending_moves_nothing) {
  TcpEnv t(env);
  t.enable_orders();
  t.header_slack_cycles = 256;
  t.start();
  const int s = SESSION;
  t.write_template(s, 0, order_template(64, 0x6E));
  SessionSetup setup  = order_setup(env, s);
  setup.offer_ts      = true;
  setup.peer.offer_ts = true;
  setup.peer.ack_every = 4;
  setup.peer.ack_delay = 20000;
  t.open(s, setup);
  t.run_until_quiet(20000, "open settled");
  PeerSession& peer = t.peer.session(s);

  // Order A, received by the peer and not yet acknowledged
  uint8_t  tag       = 1;
  uint32_t una_before = t.session_register(s, TMB_SREG_SND_UNA);
  t.submit_order(tag++, s, 0, env.cycle() + 1);
  env.wait_until([&] { return peer.rcv_nxt != una_before; }, 2000, "order A at the peer");
  uint32_t a_end = peer.rcv_nxt;
  env.step(20);
  env.check(t.session_register(s, TMB_SREG_SND_UNA) == una_before, "order A acknowledged before the segment");

  // The segment, with a TSval no earlier segment carried
  peer.config.ts_start += TSVAL_STEP;
  Bytes payload(PAYLOAD_BYTES, 0x3C);
  Bytes frame = t.peer.frame(s, peer.snd_nxt, FLAG_ACK | FLAG_PSH, payload);
  peer.config.ts_start -= TSVAL_STEP;
  tmb_tb::ParsedSegment parsed = tmb_tb::parse_segment(frame);
  if (!parsed.ok || !parsed.segment.options.ts_valid) env.fail("segment built without a timestamp");
  const uint32_t tsval   = parsed.segment.options.tsval;
  const uint32_t seg_end = parsed.segment.seq + uint32_t(PAYLOAD_BYTES);
  env.check(parsed.segment.ack == a_end, "segment does not acknowledge order A");

  tmb_tb::RxSent segment;
  bool           ended = false;
  auto           chained = t.on_rx_frame;
  t.on_rx_frame = [&](const tmb_tb::RxSent& sent) {
    if (chained) chained(sent);
    if (!ended && sent.bytes.size() >= PAYLOAD_BYTES) {
      segment = sent;
      ended = true;
    }
  };

  // SND_UNA read back to back; a session read has two wait states
  std::vector<RegisterRead> reads;
  bool                      reading = true;
  std::function<void()>     next_read = [&] {
    if (!reading) return;
    t.apb.post(false, TMB_SESS_BASE(s) + TMB_SREG_SND_UNA, 0, [&](const tmb_tb::ApbResult& r) {
      reads.push_back({r.cycle - 2, r.data});
      next_read();
    });
  };
  next_read();

  t.peer.record_sent(s, payload, env.cycle());
  t.inject(frame);
  uint64_t injected = env.cycle();
  while (!ended || env.cycle() < segment.end_cycle + WATCH_AFTER) {
    t.submit_order(tag++, s, 0, env.cycle() + 1);
    env.step(ORDER_SPACING);
    if (env.cycle() > injected + 5000) env.fail("segment never ended on XGMII RX");
  }
  reading = false;
  t.orders->drain(20000);

  // Nothing moved up to the last FCS byte
  const uint64_t fcs = segment.end_cycle;
  env.note("segment /S/ in %llu, last FCS byte in %llu, TSval %u", (unsigned long long)segment.start_cycle,
           (unsigned long long)fcs, tsval);
  unsigned early_frames = 0;
  unsigned watched      = 0;
  for (const EngineSegment& seen : t.segments) {
    if (seen.session != s || seen.cycle < segment.start_cycle || seen.cycle + TSECR_BEAT > fcs) continue;
    watched++;
    const Segment& f = seen.segment;
    bool ts_moved  = f.options.ts_valid && f.options.tsecr == tsval;
    bool ack_moved = (f.flags & FLAG_ACK) && seq_ge(f.ack, seg_end);
    if ((ts_moved || ack_moved) && early_frames++ < 4)
      env.error(text("frame with /S/ in %llu, %lld cycles before the segment's last FCS byte, carries its %s",
                     (unsigned long long)seen.cycle, (long long)(fcs - seen.cycle),
                     ts_moved ? "TSval as TSecr" : "end as ACK"));
  }
  unsigned early_reads = 0;
  unsigned read_count  = 0;
  for (const RegisterRead& read : reads) {
    if (read.first_access < segment.start_cycle || read.first_access > fcs) continue;
    read_count++;
    if (read.value != una_before && early_reads++ < 4)
      env.error(text("SND_UNA read 0x%08x in cycle %llu, before the segment's last FCS byte in %llu", read.value,
                     (unsigned long long)read.first_access, (unsigned long long)fcs));
  }
  env.check(watched >= 4, text("only %u engine frames started while the segment arrived", watched));
  env.check(read_count >= 8, text("only %u SND_UNA reads while the segment arrived", read_count));

  // And it has moved by the end
  bool acked = false;
  for (const RegisterRead& read : reads) acked = acked || (read.first_access > fcs && seq_ge(read.value, a_end));
  env.check(acked, "SND_UNA never showed the segment's acknowledgment");
  env.note("%u frames and %u SND_UNA reads while the segment arrived", watched, read_count);

  t.on_rx_frame = chained;
  t.run_until_quiet(100000, "orders acknowledged");
  t.final_checks(true);
}

}  // namespace tmb_tcp_tb
