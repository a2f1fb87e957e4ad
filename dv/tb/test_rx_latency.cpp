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
  t.header_slack_cycles = RX_LOAD_LAG_CYCLES;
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

// =============================================================================
// Effects of a segment on an idle receive path
// =============================================================================

namespace {

// Interface section 12.6, counted from F, the cycle of the last FCS byte
constexpr uint64_t ACK_NUMBER_OFFER = 16;  // first order offered with the new ACK
constexpr uint64_t TSECR_OFFER      = 24;  // first order offered with the new TSecr
constexpr uint64_t ACK_START        = 29;  // /S/ of the ACK requested at once
constexpr uint64_t ROUND_CYCLES     = 600;
constexpr size_t   SEGMENT_BYTES    = 100;

}  // namespace

// Every round sends one 100-byte peer segment of new data with a TSval above
// every earlier one, 600 cycles after the last round, and requests an order
// on the same idle session in cycle F + k, where F is the segment's last FCS
// byte and k runs from 6 to 30. The order is offered in F + k + 1, so its
// ACK field must be the segment's end exactly when k + 1 >= 16 + d, and its
// TSecr the segment's TSval exactly when k + 1 >= 24 + d (interface section
// 12.6). A round without an order sends a second segment 200 cycles after
// the first, so one of the two reaches DELACK.SEGS (2). The ACK it requests
// must start in F + 29 + d and carry ts_recent as it was before it.
TB_TEST(rx_effect_latency) {
  TcpEnv t(env);
  t.enable_orders();
  t.header_slack_cycles = 4096;
  t.start();
  const int s = 12;
  t.write_template(s, 0, order_template(64, 0x2B));
  SessionSetup setup   = order_setup(env, s);
  setup.offer_ts       = true;
  setup.peer.offer_ts  = true;
  setup.peer.ack_every = 1;
  t.open(s, setup);
  t.run_until_quiet(20000, "open settled");
  PeerSession& peer = t.peer.session(s);

  // Cycles from handing a frame of this size to the driver to its last FCS byte
  uint64_t ended = 0;
  int      ended_lane = 0;
  auto     chained = t.on_rx_frame;
  t.on_rx_frame = [&](const tmb_tb::RxSent& sent) {
    if (chained) chained(sent);
    ended      = sent.end_cycle;
    ended_lane = sent.start_lane;
  };

  uint8_t  tag = 1;
  uint64_t inject_to_end = 0;
  unsigned wrong = 0;
  unsigned wrong_order = 0;
  unsigned segments = 0;
  unsigned ack_checks = 0;
  std::vector<int> ack_edge;
  std::vector<int> ts_edge;
  for (int k = 6; k <= 30; k++) {
    for (int with_order = 0; with_order < 2; with_order++) {
      env.step(ROUND_CYCLES);
      peer.config.ts_start += 1000;
      Bytes payload(SEGMENT_BYTES, uint8_t(0x50 + k));
      uint32_t old_end = peer.snd_nxt;
      uint32_t old_ts  = t.order_model->sessions[size_t(s)].ts_recent;
      Bytes    frame   = t.peer.frame(s, peer.snd_nxt, FLAG_ACK | FLAG_PSH, payload);
      tmb_tb::ParsedSegment parsed = tmb_tb::parse_segment(frame);
      uint32_t tsval = parsed.segment.options.tsval;
      // Without an order, two segments in a row, so one of them reaches
      // DELACK.SEGS
      uint64_t first_fcs   = 0;
      uint32_t first_tsval = 0;
      if (!with_order && inject_to_end != 0) {
        t.peer.record_sent(s, payload, env.cycle());
        first_fcs   = env.cycle() + inject_to_end;
        first_tsval = tsval;
        t.inject(frame);
        segments++;
        env.step(200);
        peer.config.ts_start += 1000;
        old_end = peer.snd_nxt;
        frame   = t.peer.frame(s, peer.snd_nxt, FLAG_ACK | FLAG_PSH, payload);
        parsed  = tmb_tb::parse_segment(frame);
        tsval   = parsed.segment.options.tsval;
      }
      t.peer.record_sent(s, payload, env.cycle());
      uint64_t handed = env.cycle();
      ended = 0;
      t.inject(frame);
      segments++;

      // Probe round: learn the driver's delay first
      if (inject_to_end == 0) {
        env.wait_until([&] { return ended != 0; }, 400, "segment on XGMII RX");
        inject_to_end = ended - handed;
        continue;
      }
      uint64_t fcs = handed + inject_to_end;
      size_t   index = 0;
      if (with_order) index = t.submit_order(tag++, s, 0, fcs + uint64_t(k));
      env.wait_until([&] { return ended != 0; }, 400, "segment on XGMII RX");
      if (ended != fcs) env.fail(text("segment ended in %llu, planned %llu", (unsigned long long)ended,
                                      (unsigned long long)fcs));
      uint64_t extra = uint64_t(rx_tail_cycles(frame.size() + 4, ended_lane));
      t.orders->drain(20000);
      env.step(100);

      if (with_order) {
        const tmb_tb::OrderRecord& record = t.orders->record(index);
        tmb_tb::ParsedSegment      seen   = tmb_tb::parse_segment(record.wire.payload_without_fcs());
        if (!record.wire_seen || !seen.ok || record.request_cycle != fcs + uint64_t(k)) {
          env.error(text("k %d: order requested in F%+lld, frame %s", k, (long long)(record.request_cycle - fcs),
                         record.wire_seen ? "not parsed" : "not seen"));
          continue;
        }
        const Segment& f        = seen.segment;
        uint64_t       offer    = record.request_cycle + 1 - fcs;
        bool           ack_new  = offer >= ACK_NUMBER_OFFER + extra;
        bool           ts_new   = offer >= TSECR_OFFER + extra;
        uint32_t       want_ack = ack_new ? old_end + uint32_t(SEGMENT_BYTES) : old_end;
        uint32_t       want_ts  = ts_new ? tsval : old_ts;
        if (f.ack == old_end + uint32_t(SEGMENT_BYTES)) ack_edge.push_back(k);
        if (f.options.tsecr == tsval) ts_edge.push_back(k);
        if ((f.ack != want_ack || f.options.tsecr != want_ts) && wrong_order++ < 8)
          env.error(text("order offered in F+%llu (d %llu): ACK %s, TSecr %s; expected ACK %s, TSecr %s",
                         (unsigned long long)offer, (unsigned long long)extra,
                         f.ack == want_ack ? "as expected" : "wrong", f.options.tsecr == want_ts ? "as expected" : "wrong",
                         ack_new ? "new" : "old", ts_new ? "new" : "old"));
      } else {
        // An ACK within 100 cycles of a segment was requested at once by it
        bool any = false;
        for (int which = 0; which < 2; which++) {
          uint64_t at = which == 0 ? first_fcs : fcs;
          // Built before the segment's mirror write, with ts_recent from before it
          uint32_t ts = which == 0 ? old_ts : first_tsval;
          const EngineSegment* ack = nullptr;
          for (const EngineSegment& e : t.segments)
            if (e.session == s && e.cycle > at && e.cycle <= at + 100 && e.segment.payload.empty() && !ack) ack = &e;
          if (!ack) continue;
          any = true;
          ack_checks++;
          if (ack->cycle != at + ACK_START + extra && wrong++ < 8)
            env.error(text("ACK requested at once by a segment started in F%+lld, expected F+%llu",
                           (long long)(ack->cycle - at), (unsigned long long)(ACK_START + extra)));
          if (ack->segment.options.tsecr != ts && wrong++ < 8)
            env.error(text("ACK in F%+lld carries TSecr %u, ts_recent before the segment that requested it is %u",
                           (long long)(ack->cycle - at), ack->segment.options.tsecr, ts));
        }
        if (!any && wrong++ < 8) env.error(text("k %d: neither of two segments in a row got an ACK at once", k));
      }
    }
  }
  t.on_rx_frame = chained;
  env.check(ack_checks >= 8, text("only %u immediate ACKs timed", ack_checks));
  env.note("%u segments, new ACK number from k = %d, new TSecr from k = %d, %u immediate ACKs timed", segments,
           ack_edge.empty() ? -1 : ack_edge.front(), ts_edge.empty() ? -1 : ts_edge.front(), ack_checks);
  t.run_until_quiet(100000, "orders acknowledged");
  t.final_checks(true);
}

}  // namespace tmb_tcp_tb
