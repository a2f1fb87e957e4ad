// =============================================================================
// test_tcp_busy.cpp : link busy with committed orders and coalesced ACKs
// =============================================================================

#include <algorithm>
#include <cstdio>

#include "tcp_env.h"

using tmb_tb::TbEnv;

namespace tmb_tcp_tb {

// Eight sessions receive a stream of short peer segments, so their ACKs
// compete with committed 128-byte orders offered a little below line rate.
// Busy lanes are the preamble, the frame and the 12-byte gap owed after each
// frame, counted from the first to the last order frame of the measured span.
TB_TEST(tcp_busy_orders_acks) {
  TcpEnv t(env);
  t.enable_orders();
  t.header_slack_cycles = RX_LOAD_LAG_CYCLES;
  t.follow_timeouts     = true;
  t.start();
  const int sessions = 8;
  for (int s = 0; s < sessions; s++) {
    t.write_template(s, 0, order_template(128, uint8_t(0x30 + s)));
    SessionSetup setup = order_setup(env, s);
    setup.peer.ack_every = 2;
    setup.peer.ack_delay = 400;
    t.open(s, setup);
  }
  env.step(200);

  // Peer data in short segments, fed a segment at a time so that each
  // carries the peer's latest ACK
  t.peer.segment_size = 64;
  const uint64_t data_spacing = uint64_t(env.plusarg_int("data_spacing", 20));
  int            data_turn    = 0;
  bool           feeding      = true;
  int            feed_hook    = env.on_drive([&]() {
    if (!feeding || env.cycle() % data_spacing != 0) return;
    Bytes data(64);
    for (size_t i = 0; i < data.size(); i++) data[i] = uint8_t(data_turn * 7 + i + env.cycle());
    t.peer_send(data_turn, data);
    data_turn = (data_turn + 1) % sessions;
  });
  // +burst=1 queues each session's data at once instead, so its segments
  // carry stale ACKs and the rings fill
  const bool burst = env.plusarg_int("burst", 0) != 0;
  if (burst) {
    feeding = false;
    for (int s = 0; s < sessions; s++) t.peer_send(s, Bytes(24000, uint8_t(s)));
  }
  env.step(3000);

  // Record every good frame from here on
  struct Seen {
    uint64_t start;
    uint64_t end;
    size_t   bytes;
    bool     order;
    bool     ack;
  };
  std::vector<Seen> frames;
  t.on_any_frame = [&](const tmb_tb::TxFrame& frame) {
    Bytes                 body   = frame.payload_without_fcs();
    tmb_tb::ParsedSegment parsed = tmb_tb::parse_segment(body);
    bool ack = parsed.ok && parsed.segment.payload.empty() && (parsed.segment.flags & FLAG_ACK);
    frames.push_back({frame.start_position, frame.end_position, frame.bytes.size(),
                      parsed.ok && parsed.segment.payload.size() == 128, ack});
  };

  // Orders at one per `spacing` cycles, in every context the port allows
  const unsigned total   = unsigned(env.plusarg_int("orders", 1500));
  const uint64_t spacing = uint64_t(env.plusarg_int("spacing", 28));
  uint8_t        tag     = 0;
  uint64_t       next    = env.cycle();
  for (unsigned n = 0; n < total; n++) {
    while (t.orders->by_tag(tag) != nullptr) tag++;
    t.submit_order(tag++, int(n % sessions), 0, next);
    next += spacing;
    env.step(next - env.cycle());
  }
  t.orders->drain(40000);
  t.on_any_frame = nullptr;
  feeding        = false;
  env.remove_hook(feed_hook);

  std::vector<size_t> orders;
  for (size_t i = 0; i < frames.size(); i++)
    if (frames[i].order) orders.push_back(i);

  // Full rings refuse most orders of the burst run, so it checks the
  // admission answers and does not measure the link
  if (burst) {
    unsigned codes[16] = {};
    for (size_t i = 0; i < t.orders->records(); i++) codes[t.orders->record(i).admission & 15]++;
    std::printf("admission ACCEPTED %u, WINDOW %u, RING %u, order frames %zu\n",
                codes[tmb_tb::ADM_ACCEPTED], codes[tmb_tb::ADM_WINDOW], codes[tmb_tb::ADM_RING],
                orders.size());
    env.check(codes[tmb_tb::ADM_RING] != 0, "the burst run saw no RING answer");
  } else {
    // Measured span: order frames after a warm-up of 50
    if (orders.size() < total / 2) env.fail("too few order frames on the wire");
    size_t   first = orders[50];
    size_t   last  = orders[orders.size() - 10];
    uint64_t busy  = 0;
    uint64_t acks  = 0;
    uint64_t count = 0;
    for (size_t i = first; i <= last; i++) {
      busy += 8 + frames[i].bytes + tmb_tb::NOMINAL_GAP;
      acks += frames[i].ack ? 1 : 0;
      count++;
    }
    uint64_t span    = frames[last].end + tmb_tb::NOMINAL_GAP - frames[first].start;
    double   percent = 100.0 * double(busy) / double(span);
    std::printf("busy span %llu lanes, %llu frames of which %llu ACKs, %llu orders committed\n",
                (unsigned long long)span, (unsigned long long)count, (unsigned long long)acks,
                (unsigned long long)t.orders->committed());
    env.target("tx_busy_orders_acks", percent, 98.0, "%", false, "test");
    env.check(acks * 20 >= count, "ACKs are fewer than one frame in 20, so the mix is not measured");
  }
  env.check(t.orders->committed() + t.orders->refused() == total, "orders neither committed nor refused");

  t.peer.segment_size = 1460;
  t.run_until_quiet(400000, "peer data and orders acknowledged");
  t.final_checks(true);
}

}  // namespace tmb_tcp_tb
