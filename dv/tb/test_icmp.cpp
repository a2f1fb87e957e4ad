// =============================================================================
// test_icmp.cpp : ICMP echo requests with IP options
// =============================================================================

#include "echo_run.h"

using tmb_tb::TbEnv;
using tmb_tb::text;

namespace tmb_tcp_tb {

using namespace echo;

using tmb_tb::get16;
using tmb_tb::get32;
using tmb_tb::put16;
using tmb_tb::put32;

// =============================================================================
// Requests and expected replies
// =============================================================================

namespace {

// Options of a given kind, padded to a multiple of 4 with End of Option List
Bytes option(uint8_t kind, std::initializer_list<uint8_t> body) {
  Bytes b{kind, uint8_t(2 + body.size())};
  b.insert(b.end(), body.begin(), body.end());
  while (b.size() % 4) b.push_back(0);
  return b;
}

Bytes record_route(int slots) {
  Bytes b{7, uint8_t(3 + 4 * slots), 4};
  b.resize(size_t(3 + 4 * slots), 0);
  while (b.size() % 4) b.push_back(0);
  return b;
}

Bytes source_route(uint8_t kind, std::initializer_list<uint32_t> hops) {
  Bytes b{kind, uint8_t(3 + 4 * hops.size()), 4};
  for (uint32_t hop : hops)
    for (int i = 0; i < 4; i++) b.push_back(uint8_t(hop >> (24 - 8 * i)));
  while (b.size() % 4) b.push_back(1);
  return b;
}

}  // namespace

// =============================================================================
// Test
// =============================================================================

// Directed requests cover every option kind that RFC 1122 names for echo,
// the largest header, tags, a wrong ICMP checksum and returned padding. The
// requests that must not be answered are a bad IP header checksum, a
// fragment and a code other than 0. Random requests follow, with random
// option bytes, lengths and tags.
TB_TEST(icmp_echo_options) {
  TcpEnv t(env);
  t.start();
  EchoRun run(t);

  std::vector<Echo> echoes;
  auto add = [&](const std::string& name, Bytes options) {
    Echo e;
    e.name    = name;
    e.options = std::move(options);
    echoes.push_back(e);
    return &echoes.back();
  };
  add("no options", {});
  add("NOP and EOL", {1, 1, 1, 0});
  add("record route", record_route(2));
  add("timestamp", option(68, {5, 0, 0, 0, 0, 0, 0, 0, 0, 0}));
  add("loose source route", source_route(131, {0x0A000101, 0x0A000202}));
  add("strict source route", source_route(137, {0x0A000303}));
  add("40 option bytes", record_route(9));
  add("C-tag and options", record_route(4))->tpid = {tmb_tb::TYPE_CTAG};
  echoes.back().tci = {0x2064};
  add("S-tag, C-tag and options", source_route(131, {0x0A000404}))->tpid = {tmb_tb::TYPE_STAG,
                                                                             tmb_tb::TYPE_CTAG};
  echoes.back().tci = {0x0123, 0xA456};
  add("wrong ICMP checksum", record_route(1))->bad_icmp_sum = true;
  Echo* padded     = add("padding returned", {1, 1, 1, 1});
  padded->data     = 2;
  padded->pad_byte = 0xA5;
  Echo* ip_sum     = add("bad IP header checksum", record_route(2));
  ip_sum->bad_ip_sum = true;
  ip_sum->fate       = Fate::DROPPED;
  Echo* fragment     = add("fragment", source_route(137, {0x0A000505}));
  fragment->fragment = 0x2000;
  fragment->fate     = Fate::RAW;
  Echo* code         = add("code 1", record_route(1));
  code->code         = 1;
  code->fate         = Fate::DROPPED;

  // Random option bytes, lengths and tags
  for (int i = 0; i < 24; i++) {
    Echo e;
    e.name = "random " + std::to_string(i);
    size_t words = size_t(env.random(0, 10));
    for (size_t k = 0; k < 4 * words; k++) e.options.push_back(uint8_t(env.random(0, 255)));
    e.data         = size_t(env.random(0, 600));
    e.pad_byte     = uint8_t(env.random(0, 255));
    e.bad_icmp_sum = env.chance(0.2);
    int tags       = int(env.random(0, 2));
    if (tags == 2) {
      e.tpid = {tmb_tb::TYPE_STAG, tmb_tb::TYPE_CTAG};
      e.tci  = {uint16_t(env.random(0, 0xFFFF)), uint16_t(env.random(0, 0xFFFF))};
    } else if (tags == 1) {
      e.tpid = {tmb_tb::TYPE_CTAG};
      e.tci  = {uint16_t(env.random(0, 0xFFFF))};
    }
    echoes.push_back(e);
  }

  // Requests one at a time, replies in arrival order, byte for byte
  unsigned raw = 0;
  unsigned bad_ip = 0;
  for (const Echo& e : echoes) {
    Bytes             request = e.fate == Fate::REPLY ? run.expect(e, env) : echo_request(e, env);
    tmb_tb::RxOptions options;
    if (e.bad_ip_sum) {
      options.comment = "error bad IP header checksum";
      bad_ip++;
    }
    t.inject(request, options);
    if (e.fate == Fate::RAW) raw++;
    env.step(REQUEST_GAP + request.size() / 8);
  }
  run.check(env, "options");
  env.check(t.stat(TMB_STAT_RX_CTL_DROP) == 0, "RX_CTL_DROP counted with one request at a time");
  env.check(t.stat(TMB_STAT_RX_IP_CSUM) == bad_ip, "RX_IP_CSUM " + std::to_string(t.stat(TMB_STAT_RX_IP_CSUM)));
  env.check(t.raw_frames.size() == raw, std::to_string(t.raw_frames.size()) + " frames on hrx, expected " +
                                            std::to_string(raw) + " (the fragment)");
  t.final_checks(true);
}

// =============================================================================
// DSCP rewrite of replies
// =============================================================================

// With DSCP_EN set and CTRL_URGENCY 5, an untagged reply takes the DSCP of
// urgency class 5 with its ECN bits kept, and a tagged reply keeps the
// request's TOS and tags (interface section 11.5).
TB_TEST(icmp_echo_dscp) {
  TcpEnv t(env);
  t.start();
  unsigned urgency = 5;
  unsigned dscp    = 46;
  t.apb.write_ok(TMB_REG_CTRL, TMB_CTRL_DSCP_EN_MASK | urgency << TMB_CTRL_CTRL_URGENCY_SHIFT);
  t.apb.write_ok(TMB_REG_URGENCY(urgency), 6u | TMB_URGENCY_DEI_MASK | dscp << TMB_URGENCY_DSCP_SHIFT);

  EchoRun run(t);
  for (int i = 0; i < 16; i++) {
    Echo e;
    e.name = "echo " + std::to_string(i);
    for (int k = 0; k < 4 * (i % 4); k++) e.options.push_back(uint8_t(env.random(0, 255)));
    e.data = size_t(env.random(8, 200));
    if (i % 3 == 1) {
      e.tpid = {tmb_tb::TYPE_CTAG};
      e.tci  = {uint16_t(env.random(0, 0xFFFF))};
    } else if (i % 3 == 2) {
      e.tpid = {tmb_tb::TYPE_STAG, tmb_tb::TYPE_CTAG};
      e.tci  = {uint16_t(env.random(0, 0xFFFF)), uint16_t(env.random(0, 0xFFFF))};
    }
    // The reply of a request that carried the rewritten TOS
    Bytes request = echo_request(e, env);
    Bytes model   = request;
    if (e.tpid.empty()) {
      size_t ip = ip_offset(model);
      model[ip + 1] = uint8_t(dscp << 2 | (model[ip + 1] & 3));
    }
    run.expect_request(model, e.name, env);
    t.inject(request);
    env.step(REQUEST_GAP);
  }
  run.check(env, "DSCP");
  t.final_checks(true);
}

// =============================================================================
// Source routes
// =============================================================================

namespace {

// The example of interface section 11.4.3, checked on the reference itself
void check_reference_example(TbEnv& env) {
  Echo  e = routed_echo("example", joined({route_option(OPT_LSRR, {0x0A010101u, 0x0A020202u})}));
  Bytes request = echo_request(e, env);
  size_t ip = ip_offset(request);
  put32(request, ip + 12, 0x0A000009u);
  Bytes reply = echo::reply(request, LOCAL_IP, STAMP_HIGH);
  Bytes want{OPT_LSRR, 11, 4, 10, 1, 1, 1, 10, 0, 0, 9, OPT_NOP};
  bool  good = get32(reply, ip + 16) == 0x0A020202u && get32(reply, ip + 12) == LOCAL_IP &&
              std::equal(want.begin(), want.end(), reply.begin() + long(ip + 20));
  if (!good) env.fail("the reply reference does not give the example of interface section 11.4.3");
}

// Complete routes of one kind with 0, 1, 2 and 9 addresses, alone, after
// NOPs, and beside a Record Route or Timestamp option on either side,
// untagged, C-tagged and S-tagged, then random layouts
void run_routes(TbEnv& env, uint8_t kind) {
  TcpEnv t(env);
  t.start();
  check_reference_example(env);
  EchoRun run(t);

  run.send(routed_echo("1 address", joined({route_option(kind, hops_of(env, 1))})), env);
  run.send(routed_echo("2 addresses after NOPs",
                       joined({{OPT_NOP, OPT_NOP}, route_option(kind, hops_of(env, 2))})), env);
  run.send(routed_echo("9 addresses, C-tag", joined({route_option(kind, hops_of(env, 9))}), 1),
           env);
  run.send(routed_echo("9 addresses, S-tag and C-tag",
                       joined({route_option(kind, hops_of(env, 9))}), 2, 0),
           env);
  run.send(routed_echo("Record Route before 2 addresses, S-tag and C-tag",
                       joined({empty_record_route(2), route_option(kind, hops_of(env, 2))}), 2),
           env);
  run.send(routed_echo("1 address before a Timestamp, C-tag",
                       joined({route_option(kind, hops_of(env, 1)), empty_timestamp(2)}), 1),
           env);
  run.send(routed_echo("NOPs, 1 address, NOP, Record Route",
                       joined({{OPT_NOP}, route_option(kind, hops_of(env, 1)), {OPT_NOP},
                               empty_record_route(3)})),
           env);
  run.send(routed_echo("Timestamp before 2 addresses",
                       joined({empty_timestamp(3), route_option(kind, hops_of(env, 2))})),
           env);
  run.send(routed_echo("no address", joined({route_option(kind, {})})), env);
  run.send(routed_echo("no address after a Record Route, C-tag",
                       joined({empty_record_route(1), route_option(kind, {})}), 1),
           env);
  run.send(routed_echo("route ending at the last header byte",
                       joined({{OPT_NOP}, route_option(kind, hops_of(env, 2))})),
           env);
  run.send(routed_echo("local address in the route",
                       joined({route_option(kind, {0x0A000202u, LOCAL_IP, LAST_HOP_IP})})),
           env);
  run.send(routed_echo("route after an unknown option",
                       joined({{0x94, 4, 0, 0}, route_option(kind, hops_of(env, 2))})),
           env);
  run.send(routed_echo("route, End of Option List, bytes after it",
                       joined({route_option(kind, hops_of(env, 1)), {OPT_EOL, 0x44, 0x07, 0x83}})),
           env);
  run.send(routed_echo("Ethernet padding", joined({route_option(kind, hops_of(env, 1))}), 0, 0),
           env);

  // Random layouts with the route somewhere among NOPs and Record Route or
  // Timestamp options
  for (int i = 0; i < 24; i++) {
    int   hops = int(env.random(0, 9));
    Bytes route = route_option(kind, hops_of(env, hops));
    Bytes before;
    Bytes after;
    while (true) {
      size_t room = 40 - route.size() - before.size() - after.size();
      if (room < 1 || env.chance(0.3)) break;
      Bytes* side = env.chance(0.5) ? &before : &after;
      int    what = int(env.random(0, 2));
      Bytes  extra = what == 0 ? Bytes{OPT_NOP}
                     : what == 1 ? empty_record_route(int(env.random(1, 3)))
                                 : empty_timestamp(int(env.random(1, 3)));
      if (extra.size() > room) continue;
      side->insert(side->end(), extra.begin(), extra.end());
    }
    Echo e = routed_echo("random " + std::to_string(i), joined({before, route, after}),
                         int(env.random(0, 2)), size_t(env.random(0, 400)));
    e.pad_byte = uint8_t(env.random(0, 255));
    run.send(e, env);
  }
  run.check(env, kind == OPT_LSRR ? "loose source route" : "strict source route");
  env.check(run.routed == run.requests.size() && run.unanswered == 0,
            "a request meant to carry a complete route does not");
  t.final_checks(true);
}

}  // namespace

// Loose Source and Record Route (131) reversed into the reply
TB_TEST(icmp_echo_lsrr) { run_routes(env, OPT_LSRR); }

// Strict Source and Record Route (137) reversed into the reply
TB_TEST(icmp_echo_ssrr) { run_routes(env, OPT_SSRR); }

// =============================================================================
// Incomplete routes
// =============================================================================

// A single route with a pointer from 4 to M has not reached its final
// destination, and the request is dropped unanswered and counted in
// ICMP_UNANSWERED (interface section 11.4.6), which icmp_echo_unanswered_count
// reads. A route with another pointer that is not M + 1 is not
// usable, and its request is answered directly, with every option byte 0 and
// the request's source as destination (section 11.4.4). Each request waits
// for the one before it to be answered or released.
TB_TEST(icmp_echo_route_incomplete) {
  TcpEnv t(env);
  t.start();
  EchoRun run(t);
  for (uint8_t kind : {OPT_LSRR, OPT_SSRR}) {
    std::string name = kind == OPT_LSRR ? "LSRR " : "SSRR ";
    for (int hops : {1, 2, 9}) {
      int length = 3 + 4 * hops;
      for (int pointer : {4, 4 + 4 * (hops - 1), length, length + 2, length + 5, 0, 255}) {
        if (pointer == length + 1) continue;
        run.send(routed_echo(name + std::to_string(hops) + " addresses, pointer " +
                                 std::to_string(pointer),
                             joined({route_option(kind, hops_of(env, hops), pointer)}),
                             int(env.random(0, 2))),
                 env);
      }
    }
    run.send(routed_echo(name + "no address, pointer 3", joined({route_option(kind, {}, 3)})), env);
    run.send(routed_echo(name + "2 addresses, pointer 8, Record Route",
                         joined({empty_record_route(2), route_option(kind, hops_of(env, 2), 8)})),
             env);
  }
  run.check(env, "incomplete routes");
  env.check(run.routed == 0, "an incomplete route was taken as complete by the reference");
  env.check(run.unanswered == 20 && run.requests.size() == 26,
            text("the reference leaves %u requests unanswered and answers %zu, expected 20 and 26",
                 run.unanswered, run.requests.size()));
  env.check(t.stat(TMB_STAT_RX_CTL_DROP) == 0, "RX_CTL_DROP counted with one request at a time");
  t.final_checks(true);
}

// =============================================================================
// Malformed options
// =============================================================================

// Complete routes made unusable by the options around them: a length of 0
// or 1, an option past the header, a type in the last header byte, two
// routes, a route after End of Option List and a route length that is not
// 3 + 4n. Each is answered without a route. Boundary cases that stay usable
// are mixed in (a route ending at the last header byte, an unknown option
// stepped over, a malformed option after End of Option List).
TB_TEST(icmp_echo_route_malformed) {
  TcpEnv t(env);
  t.start();
  EchoRun run(t);
  unsigned usable = 0;
  auto add = [&](const std::string& name, Bytes options, bool route) {
    Echo e = routed_echo(name, std::move(options), int(env.random(0, 2)));
    run.send(e, env);
    usable += route;
  };
  for (uint8_t kind : {OPT_LSRR, OPT_SSRR}) {
    Bytes one = route_option(kind, hops_of(env, 1));
    Bytes two = route_option(kind, hops_of(env, 2));
    add("length 0 after the route", joined({two, {OPT_NOP, OPT_TS, 0, 0}}), false);
    add("length 1 before the route", joined({{OPT_RR, 1, 0, 0}, two}), false);
    add("length 0 of the route", joined({{kind, 0, 4, 1}}), false);
    add("length 1 of the route", joined({{kind, 1, 4, 1}}), false);
    add("Record Route past the header", joined({two, {OPT_NOP, OPT_RR, 39, 4}}), false);
    add("route past the header", joined({{OPT_NOP, OPT_NOP, OPT_NOP, kind, 11, 12, 10, 0}}), false);
    add("type in the last header byte", joined({one, {OPT_NOP, OPT_NOP, OPT_NOP, OPT_NOP, OPT_TS}}),
        false);
    add("two routes of one kind", joined({one, route_option(kind, hops_of(env, 1))}), false);
    add("LSRR and SSRR",
        joined({route_option(OPT_LSRR, hops_of(env, 1)), route_option(OPT_SSRR, hops_of(env, 1))}),
        false);
    add("complete route and an incomplete one",
        joined({two, route_option(kind == OPT_LSRR ? OPT_SSRR : OPT_LSRR, hops_of(env, 1), 4)}), false);
    add("route after End of Option List", joined({{OPT_NOP, OPT_EOL}, two}), false);
    add("route length 6", joined({{kind, 6, 7, 10, 0, 0}}), false);
    add("route length 2", joined({{OPT_NOP, kind, 2, OPT_NOP}}), false);
    add("route length 2 beside a complete one", joined({{kind, 2}, two}), false);
    add("malformed option after End of Option List", joined({two, {OPT_EOL, OPT_RR, 0, 9}}), true);
    add("unknown option before the route", joined({{0x88, 4, 0x12, 0x34}, two}), true);
    add("route ending at the last header byte",
        joined({{OPT_NOP}, route_option(kind, hops_of(env, 9))}), true);
    Bytes full = joined({{OPT_NOP}, route_option(kind, hops_of(env, 9))});
    full[1] = 40;  // one byte past H
    add("route one byte past the header", full, false);
  }
  run.check(env, "malformed options");
  env.check(run.routed == usable, "reference and the test disagree on the usable routes (" +
                                      std::to_string(run.routed) + " and " + std::to_string(usable) +
                                      ")");
  env.check(t.stat(TMB_STAT_RX_CTL_DROP) == 0, "RX_CTL_DROP counted with one request at a time");
  t.final_checks(true);
}

// =============================================================================
// Requests back to back
// =============================================================================

// Pairs of requests at the minimum inter-frame gap, with and without routes,
// must both be answered in order: one reply is sent while the other waits
// (interface section 11.6). Bursts of four follow, in which a request that
// finds two replies held is dropped and counted in RX_CTL_DROP. Every reply
// must match one request of its burst, in order.
TB_TEST(icmp_echo_back_to_back) {
  TcpEnv t(env);
  t.start();
  EchoRun run(t);
  auto random_echo = [&](int i) {
    Bytes options;
    int   layout = int(env.random(0, 3));
    if (layout == 1) options = joined({route_option(OPT_LSRR, hops_of(env, int(env.random(1, 9))))});
    if (layout == 2)
      options = joined({{OPT_NOP}, route_option(OPT_SSRR, hops_of(env, int(env.random(0, 4)))),
                        empty_record_route(1)});
    if (layout == 3) options = joined({empty_timestamp(int(env.random(1, 8)))});
    return routed_echo("echo " + std::to_string(i), options, int(env.random(0, 2)),
                       size_t(env.random(0, 300)));
  };

  // Pairs
  int index = 0;
  for (int pair = 0; pair < 12; pair++) {
    for (int k = 0; k < 2; k++) {
      Echo              e = random_echo(index++);
      Bytes             request = run.expect(e, env);
      tmb_tb::RxOptions options;
      options.min_gap = 12;
      t.inject(request, options);
    }
    env.step(REQUEST_GAP * 3);
  }
  run.check(env, "pairs");
  env.check(t.stat(TMB_STAT_RX_CTL_DROP) == 0, "RX_CTL_DROP counted for a pair of requests");

  // Bursts of four, each reply matched to the next unanswered request
  size_t   paired = run.replies.size();
  uint64_t drops_before = t.stat(TMB_STAT_RX_CTL_DROP);
  std::vector<std::vector<Bytes>> bursts;
  for (int burst = 0; burst < 8; burst++) {
    std::vector<Bytes> wanted;
    uint64_t           sent = env.cycle();
    for (int k = 0; k < 4; k++) {
      Echo              e = random_echo(index++);
      e.data = size_t(env.random(0, 64));
      Bytes             request = echo_request(e, env);
      wanted.push_back(request);
      tmb_tb::RxOptions options;
      options.min_gap = 12;
      t.inject(request, options);
    }
    bursts.push_back(wanted);
    size_t before = run.replies.size();
    env.step(REQUEST_GAP * 4);
    std::vector<Bytes> seen(run.replies.begin() + long(before), run.replies.end());
    size_t next = 0;
    for (size_t i = before; i < run.replies.size(); i++) {
      bool found = false;
      while (next < wanted.size() && !found) {
        std::string where;
        TickClock   trial = run.clock;
        found = check_reply(run.replies[i], wanted[next], LOCAL_IP, trial, sent, run.reply_cycles[i], where);
        if (found) run.clock = trial;
        next++;
      }
      if (!found) {
        env.error("burst " + std::to_string(burst) + ": a reply matches no later request of the burst");
        break;
      }
    }
    env.check(!seen.empty() && seen.size() >= 2, "burst " + std::to_string(burst) + ": " +
                                                     std::to_string(seen.size()) +
                                                     " replies, at least the first two expected");
  }
  uint64_t replies = run.replies.size() - paired;
  uint64_t drops = t.stat(TMB_STAT_RX_CTL_DROP) - drops_before;
  env.note("bursts: %llu replies and %llu drops for %zu requests", (unsigned long long)replies,
           (unsigned long long)drops, bursts.size() * 4);
  env.check(replies + drops == bursts.size() * 4,
            "bursts: " + std::to_string(replies) + " replies and " + std::to_string(drops) +
                " drops for " + std::to_string(bursts.size() * 4) + " requests");
  env.check(t.stat(TMB_STAT_ICMP_REPLIES) == run.replies.size(), "ICMP_REPLIES differs from the replies seen");
  t.final_checks(true);
}

// =============================================================================
// Echo traffic among orders
// =============================================================================

// Two sessions send orders continuously while echo requests, half of them
// with a complete route, arrive at random gaps. Every order is checked by
// the order model and every reply byte for byte.
TB_TEST(icmp_echo_with_orders) {
  TcpEnv t(env);
  t.enable_orders();
  t.start();
  const int sessions = 2;
  for (int s = 0; s < sessions; s++) {
    t.write_template(s, 0, order_template(128, uint8_t(0x70 + s)));
    t.write_template(s, 1, order_template(20, uint8_t(0x60 + s)));
    t.open(s, order_setup(env, s));
  }
  EchoRun run(t);
  auto previous = t.on_any_frame;
  uint64_t order_frames = 0;
  t.on_any_frame = [&](const tmb_tb::TxFrame& frame) {
    previous(frame);
    Bytes body = frame.payload_without_fcs();
    if (body.size() >= 34 && get16(body, ip_offset(body) - 2) == tmb_tb::TYPE_IPV4 &&
        body[ip_offset(body) + 9] == 6)
      order_frames++;
  };

  uint8_t  tag = 1;
  int      submitted = 0;
  uint64_t next_echo = env.cycle() + 50;
  int      echoes = 0;
  for (int group = 0; group < 30; group++) {
    for (int i = 0; i < 4; i++) {
      t.submit_order(tag++, i % sessions, int(env.random(0, 1)));
      submitted++;
    }
    uint64_t until = env.cycle() + 400;
    while (env.cycle() < until) {
      if (env.cycle() >= next_echo) {
        Bytes options;
        if (env.chance(0.5)) {
          options = joined({route_option(env.chance(0.5) ? OPT_LSRR : OPT_SSRR,
                                         hops_of(env, int(env.random(0, 9))))});
          if (options.size() <= 36 && env.chance(0.5)) options.insert(options.begin(), 4, OPT_NOP);
        } else if (env.chance(0.5)) {
          options = joined({empty_record_route(int(env.random(1, 9)))});
        }
        Echo  e = routed_echo("echo " + std::to_string(echoes++), options, int(env.random(0, 2)),
                              size_t(env.random(0, 200)));
        Bytes request = run.expect(e, env);
        t.inject(request);
        next_echo = env.cycle() + uint64_t(env.random(150, 500));
      }
      env.step(1);
    }
    t.orders->drain(20000);
    if (group % 3 == 2) t.run_until_quiet(100000, "orders acknowledged");
  }
  t.run_until_quiet(100000, "orders acknowledged");
  run.check(env, "echo among orders");
  env.check(t.orders->committed() == uint64_t(submitted),
            "committed " + std::to_string(t.orders->committed()) + " of " + std::to_string(submitted));
  env.check(t.stat(TMB_STAT_RX_CTL_DROP) == 0, "RX_CTL_DROP counted with requests spaced apart");
  env.note("%d orders, %d echo requests, %llu TCP frames", submitted, echoes,
           (unsigned long long)order_frames);
  t.final_checks(true);
}

}  // namespace tmb_tcp_tb
