// =============================================================================
// test_icmp_stamp.cpp : Record Route, Timestamp and reply latency
// =============================================================================

#include "echo_run.h"
#include "model_lfsr.h"
#include "peer_arp.h"

using tmb_tb::TbEnv;
using tmb_tb::text;

namespace tmb_tcp_tb {

using namespace echo;

namespace {

constexpr uint64_t REPLY_LATENCY = 48;  // cycles from request /T/ to reply /S/

uint32_t random_address(TbEnv& env) { return 0x0A000000u | uint32_t(env.random(0x100, 0xFFFFFF)); }

void put_address(Bytes& b, size_t at, uint32_t address) {
  for (int i = 0; i < 4; i++) b[at + size_t(i)] = uint8_t(address >> (24 - 8 * i));
}

// Record Route of length M = 3 + 4 * slots + extra with `filled` addresses
// recorded and the pointer after them
Bytes record_route(TbEnv& env, int slots, int filled, int extra = 0) {
  Bytes b{OPT_RR, uint8_t(3 + 4 * slots + extra), uint8_t(4 + 4 * filled)};
  b.resize(size_t(3 + 4 * slots + extra), 0);
  for (int k = 0; k < filled; k++) put_address(b, size_t(3 + 4 * k), random_address(env));
  return b;
}

// Timestamp of `entries` entries of 4 (flag 0) or 8 bytes, `filled` of
// them taken, plus `extra` bytes. Flag 3 entries carry `addresses` in order.
Bytes timestamp(TbEnv& env, int flag, int entries, int filled, int extra = 0, int overflow = 0,
                const std::vector<uint32_t>& addresses = {}) {
  size_t entry = flag == 0 ? 4 : 8;
  size_t length = 4 + entry * size_t(entries) + size_t(extra);
  Bytes  b{OPT_TS, uint8_t(length), uint8_t(5 + entry * size_t(filled)),
          uint8_t(overflow << 4 | flag)};
  b.resize(length, 0);
  for (int k = 0; k < entries; k++) {
    size_t at = 4 + entry * size_t(k);
    if (flag != 0 && k < int(addresses.size())) put_address(b, at, addresses[size_t(k)]);
    if (flag != 0 && k >= int(addresses.size()) && k < filled) put_address(b, at, random_address(env));
    if (k < filled) put_address(b, at + entry - 4, 0x80000000u | uint32_t(env.random(0, 0x7FFFFFFF)));
  }
  return b;
}

// Requests sent one at a time, each with the fate the test plans for it,
// which must agree with the reference
struct PlannedRun {
  TcpEnv&            t;
  EchoRun            run;
  unsigned           planned_unanswered = 0;
  unsigned           mismatches = 0;

  bool               alternate_lanes = false;

  explicit PlannedRun(TcpEnv& env_in) : t(env_in), run(env_in) { run.latency_limit = REPLY_LATENCY; }

  void add(const std::string& name, const Bytes& options, bool answered, int tags = -1, size_t data = 0) {
    TbEnv& env = t.env;
    if (options.size() > 40 || options.size() % 4) env.fail(name + ": option bytes do not fit IHL");
    Echo e = routed_echo(name, options, tags < 0 ? int(env.random(0, 2)) : tags,
                         data ? data : size_t(env.random(0, 200)));
    bool reference = true;
    Bytes request = run.expect(e, env, &reference);
    if (reference != answered && mismatches++ < 8)
      env.error(name + ": the reference and the test plan disagree on whether it is answered");
    planned_unanswered += !answered;
    tmb_tb::RxOptions lane;
    if (alternate_lanes) lane.start_lane = int(run.requests.size() % 2) * 4;
    t.inject(request, lane);
    env.step(REQUEST_GAP + request.size() / 8);
  }

  void check(const std::string& what) {
    TbEnv& env = t.env;
    run.check(env, what);
    env.check(run.unanswered == planned_unanswered,
              text("%s: %u requests not answered by the reference, %u planned", what.c_str(),
                   run.unanswered, planned_unanswered));
    env.check(t.stat(TMB_STAT_RX_CTL_DROP) == 0, what + ": RX_CTL_DROP counted with one request at a time");
    env.note("%s: worst reply latency %llu cycles", what.c_str(), (unsigned long long)run.worst_latency);
  }
};

// Tick count of the SYN of a timestamped session, from its TSval less the
// LFSR timestamp offset of its port sample (interface section 10.2.4)
bool anchor_clock(TcpEnv& t, const EngineSegment& syn, TickClock& clock) {
  LfsrModel lfsr;
  uint64_t  zero = t.reset_end();
  for (uint64_t g = t.command_setup - zero; g <= syn.cycle - zero; g++) {
    OpenDraw draw = IsnModel::draw(lfsr, g, PORT_BASE);
    if (draw.port != syn.segment.src_port || draw.isn != syn.segment.seq) continue;
    uint32_t count = syn.segment.options.tsval - draw.ts_offset;
    clock.anchors.push_back({t.command_setup, syn.cycle, count});
    return true;
  }
  return false;
}

}  // namespace

// =============================================================================
// Record Route
// =============================================================================

// The first Record Route of a request is returned with LOCAL_IP at its
// pointer when it has room, and unchanged when it is full or has no pointer
// (interface section 11.4.5). One with room for part of an address is not
// answered (section 11.4.6). Every other option byte of a reply that returns
// an option is No Operation.
TB_TEST(icmp_echo_record_route) {
  TcpEnv t(env);
  t.start();
  PlannedRun run(t);

  // Room at the first, a middle and the last slot, and full
  for (int slots = 1; slots <= 9; slots++) {
    for (int filled : {0, slots / 2, slots - 1, slots}) {
      run.add(text("%d slots, %d filled", slots, filled), joined({record_route(env, slots, filled)}),
              true);
    }
  }

  // Pointer, length and position cases
  Bytes beyond = record_route(env, 2, 2);
  beyond[2] = 255;
  run.add("pointer 255", joined({beyond}), true);
  run.add("length 2", joined({{OPT_RR, 2}}), true);
  Bytes low = record_route(env, 1, 0);
  low[2] = 3;
  run.add("pointer 3", joined({low}), true);
  low[2] = 0;
  run.add("pointer 0", joined({low}), true);
  run.add("after three NOPs", joined({{OPT_NOP, OPT_NOP, OPT_NOP}, record_route(env, 3, 1)}), true);
  run.add("one slot and 2 bytes more, room", joined({record_route(env, 1, 0, 2)}), true);
  run.add("second Record Route not returned",
          joined({record_route(env, 2, 0), record_route(env, 2, 1)}), true);
  run.add("full one first, second not returned",
          joined({record_route(env, 1, 1), record_route(env, 3, 0)}), true);
  run.add("after End of Option List", joined({{OPT_EOL}, record_route(env, 2, 0)}), true);
  run.add("malformed option after it", joined({record_route(env, 2, 0), {OPT_TS, 1}}), true);
  run.add("unknown option before it", joined({{0x94, 4, 1, 2}, record_route(env, 2, 0)}), true);
  run.add("C-tag", joined({record_route(env, 4, 2)}), true, 1);
  run.add("S-tag and C-tag", joined({record_route(env, 4, 3)}), true, 2);

  // Room for part of an address
  for (int extra : {1, 2, 3}) {
    for (int slots : {0, 1, 4}) {
      run.add(text("%d slots and %d bytes, pointer at the bytes", slots, extra),
              joined({record_route(env, slots, slots, extra)}), false);
    }
  }
  run.add("partial room behind a full one",
          joined({record_route(env, 1, 1, 1), record_route(env, 2, 0)}), false);

  // Random layouts
  for (int i = 0; i < 24; i++) {
    int   slots = int(env.random(1, 8));
    int   filled = int(env.random(0, slots));
    Bytes before(size_t(env.random(0, 36 - 3 - 4 * slots)), OPT_NOP);
    run.add(text("random %d: %d slots, %d filled, %zu NOPs before", i, slots, filled, before.size()),
            joined({before, record_route(env, slots, filled)}), true);
  }
  run.check("Record Route");
  t.final_checks(true);
}

// =============================================================================
// Timestamp
// =============================================================================

// The first Timestamp of a request is returned with the local entry for
// flags 0, 1 and 3, or with its overflow count increased when it is full
// (interface section 11.4.5). A Timestamp with room for part of an entry, or
// full with an overflow count of 15, is not answered (section 11.4.6). The
// timestamp must have its high-order bit set and the tick count of a cycle
// between the request's /T/ and the reply's /S/, which the test knows from
// the TSval of a timestamped SYN and the LFSR offset of its draw.
TB_TEST(icmp_echo_timestamp) {
  TcpEnv t(env);
  t.start();
  SessionSetup setup = order_setup(env, 9);
  setup.offer_ts = true;
  setup.peer.offer_ts = true;
  EngineSegment syn = t.open(9, setup);
  t.run_until_quiet(20000, "open");
  PlannedRun run(t);
  if (!syn.segment.options.ts_valid || !anchor_clock(t, syn, run.run.clock))
    env.fail("no tick count known from the SYN");
  env.note("SYN tick count %u", run.run.clock.anchors[0].count);

  // Flag 0
  for (int entries = 1; entries <= 9; entries++) {
    for (int filled : {0, entries / 2, entries - 1}) {
      run.add(text("flag 0, %d entries, %d filled", entries, filled),
              joined({timestamp(env, 0, entries, filled)}), true);
    }
  }

  // Flag 1
  for (int entries = 1; entries <= 4; entries++) {
    for (int filled : {0, entries - 1}) {
      run.add(text("flag 1, %d entries, %d filled", entries, filled),
              joined({timestamp(env, 1, entries, filled)}), true);
    }
  }

  // Flag 3, the local address at the pointer or not
  for (int entries = 1; entries <= 4; entries++) {
    for (int filled : {0, entries - 1}) {
      std::vector<uint32_t> addresses;
      for (int k = 0; k < entries; k++) addresses.push_back(random_address(env));
      addresses[size_t(filled)] = LOCAL_IP;
      run.add(text("flag 3, %d entries, local address at entry %d", entries, filled),
              joined({timestamp(env, 3, entries, filled, 0, 0, addresses)}), true);
      addresses[size_t(filled)] = random_address(env);
      if (filled + 1 < entries) addresses[size_t(filled + 1)] = LOCAL_IP;
      run.add(text("flag 3, %d entries, other address at entry %d", entries, filled),
              joined({timestamp(env, 3, entries, filled, 0, 0, addresses)}), true);
    }
  }

  // Full, with every overflow count below 15, then at 15
  for (int overflow = 0; overflow < 15; overflow++) {
    int flag = overflow % 3 == 0 ? 0 : overflow % 3 == 1 ? 1 : 3;
    int entries = flag == 0 ? 3 : 2;
    run.add(text("flag %d full, overflow %d", flag, overflow),
            joined({timestamp(env, flag, entries, entries, 0, overflow, {LOCAL_IP, LOCAL_IP})}), true);
  }
  for (int flag : {0, 1, 3}) {
    run.add(text("flag %d full, overflow 15", flag),
            joined({timestamp(env, flag, 2, 2, 0, 15, {LOCAL_IP, LOCAL_IP})}), false);
  }
  Bytes beyond = timestamp(env, 0, 2, 2);
  beyond[2] = 200;
  run.add("flag 0, pointer 200", joined({beyond}), true);

  // Room for part of an entry
  for (int extra : {1, 2, 3}) run.add(text("flag 0, %d bytes left", extra),
                                      joined({timestamp(env, 0, 2, 2, extra)}), false);
  for (int extra : {1, 4, 7}) {
    run.add(text("flag 1, %d bytes left", extra), joined({timestamp(env, 1, 1, 1, extra)}), false);
    run.add(text("flag 3, %d bytes left", extra),
            joined({timestamp(env, 3, 1, 1, extra, 0, {random_address(env)})}), false);
  }

  // Returned unchanged
  for (int flag : {2, 4, 15}) {
    run.add(text("flag %d", flag), joined({timestamp(env, flag, 2, 0)}), true);
  }
  run.add("length 3", joined({{OPT_TS, 3, 5, OPT_NOP}}), true);
  Bytes low = timestamp(env, 0, 2, 0);
  low[2] = 4;
  run.add("pointer 4", joined({low}), true);
  low[2] = 1;
  run.add("pointer 1", joined({low}), true);

  // Second Timestamp, positions and tags
  run.add("second Timestamp not returned", joined({timestamp(env, 0, 2, 0), timestamp(env, 0, 2, 0)}),
          true);
  run.add("after NOPs, C-tag", joined({{OPT_NOP, OPT_NOP}, timestamp(env, 1, 2, 1)}), true, 1);
  run.add("S-tag and C-tag", joined({timestamp(env, 0, 5, 2)}), true, 2);
  run.add("after End of Option List", joined({{OPT_EOL, OPT_NOP}, timestamp(env, 0, 2, 0)}), true);

  // Random layouts
  for (int i = 0; i < 24; i++) {
    int   flag = int(env.random(0, 2));
    flag = flag == 2 ? 3 : flag;
    int   entries = flag == 0 ? int(env.random(1, 8)) : int(env.random(1, 4));
    int   filled = int(env.random(0, entries - 1));
    std::vector<uint32_t> addresses(size_t(entries), LOCAL_IP);
    Bytes option = timestamp(env, flag, entries, filled, 0, 0, addresses);
    Bytes before(size_t(env.random(0, 36 - int(option.size()))), OPT_NOP);
    run.add(text("random %d: flag %d, %d entries, %d filled", i, flag, entries, filled),
            joined({before, option}), true);
  }
  run.check("Timestamp");
  const TickClock::Anchor& last = run.run.clock.anchors.back();
  env.note("last timestamp: tick count %u in cycles %llu to %llu", last.count,
           (unsigned long long)last.low, (unsigned long long)last.high);
  env.check(run.run.stamped >= 40, text("only %u replies carry a timestamp", run.run.stamped));
  t.final_checks(true);
}

// =============================================================================
// Options together
// =============================================================================

// Record Route, Timestamp and a source route in one request, in every
// order. A complete route is reversed and the other two are updated, each at
// its own offset. An incomplete route, a Record Route with room for part of
// an address or a Timestamp full at overflow 15 leaves the request
// unanswered whatever the other options are. Two source routes are not
// usable, and the Record Route and Timestamp are still returned.
TB_TEST(icmp_echo_options_route) {
  TcpEnv t(env);
  t.start();
  PlannedRun run(t);

  for (uint8_t kind : {OPT_LSRR, OPT_SSRR}) {
    std::string name = kind == OPT_LSRR ? "LSRR" : "SSRR";
    Bytes       route = route_option(kind, hops_of(env, 2));
    Bytes       rr = record_route(env, 2, 1);
    Bytes       ts = timestamp(env, 1, 1, 0);
    run.add(name + ", Record Route, Timestamp", joined({route, rr, ts}), true);
    run.add("Timestamp, " + name + ", Record Route", joined({ts, route, rr}), true);
    run.add("Record Route, Timestamp, " + name, joined({rr, ts, route}), true);
    run.add(name + " with no address, full Record Route, flag 0 Timestamp",
            joined({route_option(kind, {}), record_route(env, 2, 2), timestamp(env, 0, 3, 1)}), true);
    run.add(name + ", full Timestamp at overflow 9", joined({route, timestamp(env, 0, 2, 2, 0, 9)}), true);
    run.add(name + " with 4 addresses, flag 3 Timestamp",
            joined({route_option(kind, hops_of(env, 4)), timestamp(env, 3, 1, 0, 0, 0, {LOCAL_IP})}), true);

    // Not answered
    run.add("incomplete " + name + ", Record Route",
            joined({route_option(kind, hops_of(env, 2), 8), record_route(env, 2, 0)}), false);
    run.add("Timestamp, incomplete " + name,
            joined({timestamp(env, 0, 2, 0), route_option(kind, hops_of(env, 3), 4)}), false);
    run.add(name + ", Record Route with 2 bytes left",
            joined({route, record_route(env, 1, 1, 2)}), false);
    run.add(name + ", Timestamp full at overflow 15",
            joined({route, timestamp(env, 0, 2, 2, 0, 15)}), false);

    // Unusable routes with the other two returned
    run.add("two " + name + ", Record Route, Timestamp",
            joined({route_option(kind, hops_of(env, 1)), route_option(kind, hops_of(env, 1)),
                    record_route(env, 1, 0), timestamp(env, 0, 1, 0)}),
            true);
    run.add(name + " pointer 255, Record Route",
            joined({route_option(kind, hops_of(env, 2), 255), record_route(env, 2, 0)}), true);
  }

  // Random mixes, fate taken from the reference and counted
  unsigned random_unanswered = 0;
  for (int i = 0; i < 32; i++) {
    std::vector<Bytes> parts;
    int route_fate = int(env.random(0, 3));
    if (route_fate == 1) parts.push_back(route_option(OPT_LSRR, hops_of(env, int(env.random(0, 3)))));
    if (route_fate == 2) parts.push_back(route_option(OPT_SSRR, hops_of(env, 2), 4 + 4 * int(env.random(0, 1))));
    int rr_fate = int(env.random(0, 2));
    if (rr_fate == 1) parts.push_back(record_route(env, 2, int(env.random(0, 2))));
    if (rr_fate == 2) parts.push_back(record_route(env, 1, 1, int(env.random(1, 3))));
    int   ts_fate = int(env.random(0, 3));
    Bytes ts;
    if (ts_fate == 1) ts = timestamp(env, 0, 2, int(env.random(0, 2)), 0, int(env.random(0, 15)));
    if (ts_fate == 2) ts = timestamp(env, 1, 1, int(env.random(0, 1)), 0, int(env.random(13, 15)));
    if (ts_fate == 3) ts = timestamp(env, 3, 1, 0, 0, 0, {env.chance(0.5) ? LOCAL_IP : random_address(env)});
    if (!ts.empty()) parts.push_back(ts);
    for (size_t k = parts.size(); k > 1; k--)
      std::swap(parts[k - 1], parts[size_t(env.random(0, int64_t(k - 1)))]);
    Bytes options;
    for (const Bytes& part : parts) options.insert(options.end(), part.begin(), part.end());
    while (options.size() % 4) options.push_back(OPT_NOP);
    bool full_at_limit = !ts.empty() && ts[2] > ts[1] && (ts[3] >> 4) == 15;
    bool answered = route_fate != 2 && rr_fate != 2 && !full_at_limit;
    random_unanswered += !answered;
    run.add(text("random %d", i), options, answered);
  }
  run.check("options together");
  env.note("%u random mixes not answered", random_unanswered);
  t.final_checks(true);
}

// =============================================================================
// Reply latency
// =============================================================================

// On an idle port the /S/ of an echo or ARP reply is on XGMII TX at most 48
// cycles after the cycle that carries its request's /T/ on XGMII RX
// (interface section 11.6). Requests of many lengths, with and without tags
// and options, start in lane 0 and lane 4, one at a time.
TB_TEST(ctl_reply_latency) {
  TcpEnv  t(env);
  ArpPeer arp(t);
  t.start();
  PlannedRun run(t);
  run.alternate_lanes = true;

  // Echo requests
  for (int i = 0; i < 24; i++) {
    Bytes options;
    int   layout = i % 4;
    if (layout == 1) options = joined({route_option(OPT_LSRR, hops_of(env, int(env.random(0, 9))))});
    if (layout == 2) options = joined({record_route(env, int(env.random(1, 9)), 0)});
    if (layout == 3) options = joined({timestamp(env, 0, int(env.random(1, 9)), 0)});
    run.add(text("echo %d", i), options, true, int(env.random(0, 2)), size_t(env.random(0, 1400)));
  }
  run.check("echo latency");

  // ARP requests, each reply matched by its target address
  uint64_t worst = 0;
  int      seen = 0;
  uint64_t request_end = 0;
  uint64_t requester = 0;
  bool     waiting = false;
  auto     previous_rx = t.on_rx_frame;
  t.on_rx_frame = [&](const tmb_tb::RxSent& sent) {
    if (previous_rx) previous_rx(sent);
    request_end = (sent.start_cycle * 8 + uint64_t(sent.start_lane) + 8 + sent.bytes.size()) / 8;
  };
  auto previous_tx = t.on_any_frame;
  t.on_any_frame = [&](const tmb_tb::TxFrame& frame) {
    if (previous_tx) previous_tx(frame);
    ArpMessage  message;
    std::string problem;
    if (!frame.fcs_ok || !parse_arp(frame.payload_without_fcs(), message, problem)) return;
    if (message.opcode != ARP_REPLY || message.target_mac != requester || !waiting) return;
    waiting = false;
    seen++;
    uint64_t latency = frame.start_cycle - request_end;
    worst = std::max(worst, latency);
    if (latency > REPLY_LATENCY)
      env.error(text("ARP reply /S/ %llu cycles after the request's /T/", (unsigned long long)latency));
  };
  for (int i = 0; i < 16; i++) {
    ArpMessage m;
    requester = 0x02EE00000000ull | uint64_t(i);
    m.dst = BROADCAST;
    m.src = requester;
    if (i % 3 == 1) {
      m.vlan_tpid = {tmb_tb::TYPE_CTAG};
      m.vlan_tci = {uint16_t(env.random(0, 0xFFFF))};
    } else if (i % 3 == 2) {
      m.vlan_tpid = {tmb_tb::TYPE_STAG, tmb_tb::TYPE_CTAG};
      m.vlan_tci = {uint16_t(env.random(0, 0xFFFF)), uint16_t(env.random(0, 0xFFFF))};
    }
    m.opcode = ARP_REQUEST;
    m.sender_mac = requester;
    m.sender_ip = 0x0A000200u + uint32_t(i);
    m.target_ip = LOCAL_IP;
    waiting = true;
    tmb_tb::RxOptions lane;
    lane.start_lane = (i % 2) * 4;
    t.inject(arp_frame(m), lane);
    env.wait_until([&] { return !waiting; }, 2000, text("ARP reply %d", i));
    env.step(env.random(100, 200));
  }
  env.check(seen == 16, text("%d ARP replies seen, 16 expected", seen));
  env.note("ARP: worst reply latency %llu cycles, bound %llu", (unsigned long long)worst,
           (unsigned long long)REPLY_LATENCY);
  t.final_checks(true);
}


// =============================================================================
// Slot of an unanswered request
// =============================================================================

// A request that is not answered holds a reply slot until every reply ahead
// of it has been sent (interface section 11.6). Three requests at the
// minimum gap: a long answered request A, an unanswered request U with an
// incomplete route and a short request B. A and U hold both slots while A's
// reply is sent, so B is dropped and counted in RX_CTL_DROP. With U first
// it is released at once, and A and B are both answered. With B sent after
// A's reply has left, B is answered.
TB_TEST(icmp_echo_unanswered_slot) {
  TcpEnv t(env);
  t.start();
  EchoRun run(t);
  tmb_tb::RxOptions tight;
  tight.min_gap = 12;

  auto long_echo = [&](int i) { return routed_echo(text("A %d", i), {}, 0, 1300); };
  auto unanswered = [&](int i) {
    return routed_echo(text("U %d", i), joined({route_option(OPT_LSRR, hops_of(env, 2), 4)}), 0, 16);
  };
  auto short_echo = [&](int i) {
    return routed_echo(text("B %d", i), joined({record_route(env, 1, 0)}), int(env.random(0, 2)), 16);
  };

  uint64_t planned_drops = 0;
  for (int i = 0; i < 12; i++) {
    int      order = i % 3;
    uint64_t drops_before = t.stat(TMB_STAT_RX_CTL_DROP);
    if (order == 0) {
      t.inject(run.expect(long_echo(i), env), tight);
      t.inject(run.expect(unanswered(i), env), tight);
      t.inject(echo_request(short_echo(i), env), tight);
      planned_drops++;
    } else if (order == 1) {
      t.inject(run.expect(unanswered(i), env), tight);
      t.inject(run.expect(long_echo(i), env), tight);
      t.inject(run.expect(short_echo(i), env), tight);
    } else {
      size_t replies = run.replies.size();
      t.inject(run.expect(long_echo(i), env), tight);
      t.inject(run.expect(unanswered(i), env), tight);
      env.wait_until([&] { return run.replies.size() > replies; }, 2000, "reply to A");
      t.inject(run.expect(short_echo(i), env), tight);
    }
    env.step(REQUEST_GAP * 3);
    uint64_t drops = t.stat(TMB_STAT_RX_CTL_DROP) - drops_before;
    env.check(drops == (order == 0 ? 1u : 0u),
              text("round %d (%s): %llu drops counted", i,
                   order == 0 ? "A, U, B" : order == 1 ? "U, A, B" : "A, U, B after A's reply",
                   (unsigned long long)drops));
  }
  run.check(env, "unanswered slot");
  env.check(t.stat(TMB_STAT_RX_CTL_DROP) == planned_drops,
            text("RX_CTL_DROP %llu, %llu planned", (unsigned long long)t.stat(TMB_STAT_RX_CTL_DROP),
                 (unsigned long long)planned_drops));
  t.final_checks(true);
}


// =============================================================================
// Random option lists
// =============================================================================

namespace {

// One option of a random kind with a random length, pointer and flag byte,
// at most `room` bytes long, or nothing when it does not fit
Bytes random_option(TbEnv& env, size_t room) {
  int pick = int(env.random(0, 9));
  if (pick == 0) return {OPT_NOP};
  if (pick == 1) return {OPT_EOL};
  if (room < 2) return {OPT_NOP};
  uint8_t kind = pick <= 3 ? OPT_RR : pick <= 6 ? OPT_TS : pick == 7 ? OPT_LSRR : pick == 8 ? OPT_SSRR : 0x44;
  size_t  length = size_t(env.random(2, int64_t(std::min<size_t>(room, 40))));
  if (env.chance(0.6)) {
    // A layout of whole slots, with or without a few bytes more
    size_t slot = kind == OPT_TS ? 4 : 4;
    size_t head = kind == OPT_TS ? 4 : 3;
    if (room < head) return {OPT_NOP};
    size_t slots = size_t(env.random(0, int64_t((room - head) / slot)));
    length = head + slot * slots;
    if (env.chance(0.2) && length + 3 <= room) length += size_t(env.random(1, 3));
  }
  Bytes b(length, 0);
  b[0] = kind;
  b[1] = uint8_t(length);
  for (size_t i = 2; i < length; i++) b[i] = uint8_t(env.random(0, 255));
  if (length >= 3) {
    // Pointer near the useful range most of the time
    int pointer = env.chance(0.85) ? int(env.random(kind == OPT_TS ? 5 : 4, int64_t(length) + 2))
                                   : int(env.random(0, 255));
    if (kind == OPT_TS && env.chance(0.7)) pointer = 5 + 4 * int(env.random(0, int64_t(length) / 4));
    if (kind != OPT_TS && env.chance(0.7)) pointer = 4 + 4 * int(env.random(0, int64_t(length) / 4));
    b[2] = uint8_t(pointer);
  }
  if (kind == OPT_TS && length >= 4) {
    int flag = env.chance(0.8) ? int(env.random(0, 2)) : int(env.random(0, 15));
    flag = flag == 2 && env.chance(0.8) ? 3 : flag;
    int overflow = env.chance(0.3) ? 15 : int(env.random(0, 15));
    b[3] = uint8_t(overflow << 4 | flag);
    for (size_t at = 4; at + 4 <= length; at += 8)
      if (env.chance(0.5)) put_address(b, at, LOCAL_IP);
  }
  return b;
}

}  // namespace

// =============================================================================
// Count of unanswered requests
// =============================================================================

// Requests of every kind that interface section 11.4.6 drops (an incomplete
// LSRR and SSRR, a Record Route with room for part of an address, a
// Timestamp with room for part of an entry and one full at overflow 15) are
// sent one at a time between answered ones with complete or no routes, then
// 60 random option lists. ICMP_UNANSWERED is read after every request and
// must have counted exactly the requests the reference leaves unanswered by
// then, and ICMP_REPLIES the replies.
TB_TEST(icmp_echo_unanswered_count) {
  TcpEnv t(env);
  t.start();
  PlannedRun run(t);
  run.run.count_unanswered = true;
  unsigned wrong = 0;
  auto     counted = [&](const std::string& name) {
    env.step(100);
    uint64_t dropped = t.stat(STAT_ICMP_UNANSWERED);
    if (dropped != run.run.unanswered && wrong++ < 6)
      env.error(text("after %s: ICMP_UNANSWERED %llu, expected %u", name.c_str(), (unsigned long long)dropped,
                     run.run.unanswered));
  };

  std::vector<uint32_t> two{random_address(env), random_address(env)};
  for (uint8_t kind : {OPT_LSRR, OPT_SSRR}) {
    std::string name = kind == OPT_LSRR ? "LSRR" : "SSRR";
    run.add(name + " incomplete, pointer 4", joined({route_option(kind, two, 4)}), false);
    counted(name + " incomplete, pointer 4");
    run.add(name + " complete", joined({route_option(kind, two, 12)}), true);
    counted(name + " complete");
    run.add(name + " incomplete, pointer M", joined({route_option(kind, two, 11)}), false);
    counted(name + " incomplete, pointer M");
  }
  run.add("Record Route with room for part of an address", joined({record_route(env, 1, 1, 2)}), false);
  counted("partial Record Route");
  run.add("no options", {}, true);
  counted("no options");
  run.add("Timestamp with room for part of an entry", joined({timestamp(env, 1, 1, 1, 4)}), false);
  counted("partial Timestamp");
  run.add("Timestamp full at overflow 15", joined({timestamp(env, 0, 3, 3, 0, 15)}), false);
  counted("full Timestamp at overflow 15");
  run.add("Timestamp full at overflow 14", joined({timestamp(env, 0, 3, 3, 0, 14)}), true);
  counted("full Timestamp at overflow 14");

  for (int i = 0; i < 60; i++) {
    size_t words = size_t(env.random(1, 10));
    Bytes  options;
    while (options.size() < 4 * words) {
      Bytes option = random_option(env, 4 * words - options.size());
      options.insert(options.end(), option.begin(), option.end());
    }
    std::string name = text("mix %d", i);
    Echo        e = routed_echo(name, options, int(env.random(0, 2)), size_t(env.random(0, 300)));
    Bytes       request = run.run.expect(e, env);
    t.inject(request);
    env.step(REQUEST_GAP + request.size() / 8);
    counted(name);
  }
  run.planned_unanswered = run.run.unanswered;  // the mix is planned by the reference alone
  run.check("unanswered count");
  t.final_checks(true);
}

// Random lists of NOP, End of Option List, Record Route, Timestamp, source
// routes and an unknown type, with random lengths, pointers, flags and
// overflow counts, filling up to 40 option bytes. The reference built from
// interface section 11.4 decides for each request whether it is answered
// and what the reply carries, and every reply is compared byte for byte.
TB_TEST(icmp_echo_option_mix) {
  TcpEnv t(env);
  t.start();
  PlannedRun run(t);
  unsigned answered = 0;
  for (int i = 0; i < 160; i++) {
    size_t words = size_t(env.random(1, 10));
    Bytes  options;
    while (options.size() < 4 * words) {
      Bytes option = random_option(env, 4 * words - options.size());
      options.insert(options.end(), option.begin(), option.end());
    }
    Echo     e = routed_echo(text("mix %d", i), options, int(env.random(0, 2)), size_t(env.random(0, 300)));
    bool     reply = true;
    Bytes    request = run.run.expect(e, env, &reply);
    answered += reply;
    t.inject(request);
    env.step(REQUEST_GAP + request.size() / 8);
  }
  run.run.check(env, "option mix");
  env.check(t.stat(TMB_STAT_RX_CTL_DROP) == 0, "RX_CTL_DROP counted with one request at a time");
  env.note("option mix: %u of 160 requests answered, worst reply latency %llu cycles", answered,
           (unsigned long long)run.run.worst_latency);
  t.final_checks(true);
}

}  // namespace tmb_tcp_tb
