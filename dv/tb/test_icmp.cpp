// =============================================================================
// test_icmp.cpp : ICMP echo requests with IP options
// =============================================================================

#include "tcp_env.h"

using tmb_tb::TbEnv;

namespace tmb_tcp_tb {

using tmb_tb::get16;
using tmb_tb::put16;
using tmb_tb::put32;

// =============================================================================
// Requests and expected replies
// =============================================================================

namespace {

constexpr uint64_t REQUESTER_MAC = 0x02CC00000001ull;
constexpr uint32_t REQUESTER_IP  = 0x0A000077u;  // 10.0.0.119
constexpr uint64_t REQUEST_GAP   = 320;           // cycles, keeps one reply held at most

enum class Fate { REPLY, DROPPED, RAW };

struct Echo {
  std::string           name;
  std::vector<uint16_t> tpid;
  std::vector<uint16_t> tci;
  Bytes                 options;  // multiple of 4, at most 40 bytes
  size_t                data         = 32;
  uint8_t               code         = 0;
  uint16_t              fragment     = 0x0000;
  bool                  bad_icmp_sum = false;
  bool                  bad_ip_sum   = false;
  uint8_t               pad_byte     = 0;
  Fate                  fate         = Fate::REPLY;
};

Bytes mac_array(uint64_t mac) {
  Bytes b(6);
  for (int i = 0; i < 6; i++) b[size_t(i)] = uint8_t(mac >> (40 - 8 * i));
  return b;
}

size_t ip_offset(const Bytes& frame) {
  size_t at = 12;
  while (get16(frame, at) == tmb_tb::TYPE_CTAG || get16(frame, at) == tmb_tb::TYPE_STAG) at += 4;
  return at + 2;
}

Bytes echo_request(const Echo& e, TbEnv& env) {
  Bytes frame = mac_array(LOCAL_MAC);
  Bytes src   = mac_array(REQUESTER_MAC);
  frame.insert(frame.end(), src.begin(), src.end());
  for (size_t i = 0; i < e.tpid.size(); i++) {
    frame.push_back(uint8_t(e.tpid[i] >> 8));
    frame.push_back(uint8_t(e.tpid[i]));
    frame.push_back(uint8_t(e.tci[i] >> 8));
    frame.push_back(uint8_t(e.tci[i]));
  }
  frame.push_back(0x08);
  frame.push_back(0x00);

  // IP header with options
  size_t ip     = frame.size();
  size_t header = 20 + e.options.size();
  size_t total  = header + 8 + e.data;
  frame.resize(ip + total, 0);
  frame[ip]     = uint8_t(0x40 | (header / 4));
  frame[ip + 1] = uint8_t(env.random(0, 255) & 0xFC);
  put16(frame, ip + 2, uint16_t(total));
  put16(frame, ip + 4, uint16_t(env.random(0, 0xFFFF)));
  put16(frame, ip + 6, e.fragment);
  frame[ip + 8] = uint8_t(env.random(2, 255));
  frame[ip + 9] = 1;
  put32(frame, ip + 12, REQUESTER_IP);
  put32(frame, ip + 16, LOCAL_IP);
  std::copy(e.options.begin(), e.options.end(), frame.begin() + long(ip + 20));
  put16(frame, ip + 10, tmb_tb::ip_header_checksum(&frame[ip], header));
  if (e.bad_ip_sum) frame[ip + 11] ^= 0x40;

  // Echo message
  size_t icmp   = ip + header;
  frame[icmp]     = 8;
  frame[icmp + 1] = e.code;
  put16(frame, icmp + 4, uint16_t(env.random(0, 0xFFFF)));
  put16(frame, icmp + 6, uint16_t(env.random(0, 0xFFFF)));
  for (size_t i = 0; i < e.data; i++) frame[icmp + 8 + i] = uint8_t(env.random(0, 255));
  put16(frame, icmp + 2, uint16_t(~tmb_tb::ones_fold(tmb_tb::ones_sum(&frame[icmp], 8 + e.data))));
  if (e.bad_icmp_sum) frame[icmp + 3] ^= 0x21;

  while (frame.size() < 60) frame.push_back(e.pad_byte);
  return frame;
}

uint16_t ones_add(uint16_t a, uint16_t b) {
  uint32_t sum = uint32_t(a) + b;
  return uint16_t((sum & 0xFFFF) + (sum >> 16));
}

// Interface section 11.4, with the type change applied to the checksum by
// RFC 1624 equation 3
Bytes echo_reply(const Bytes& request) {
  Bytes  reply = request;
  size_t ip    = ip_offset(request);
  size_t hl    = size_t(request[ip] & 15) * 4;
  for (int i = 0; i < 6; i++) {
    reply[size_t(i)]     = request[size_t(6 + i)];
    reply[size_t(6 + i)] = request[size_t(i)];
  }
  reply[ip + 8] = 64;
  for (int i = 0; i < 4; i++) {
    reply[ip + 12 + size_t(i)] = request[ip + 16 + size_t(i)];
    reply[ip + 16 + size_t(i)] = request[ip + 12 + size_t(i)];
  }
  for (size_t i = 20; i < hl; i++) reply[ip + i] = 0;
  put16(reply, ip + 10, 0);
  put16(reply, ip + 10, tmb_tb::ip_header_checksum(&reply[ip], hl));
  size_t   icmp = ip + hl;
  uint16_t old  = get16(request, icmp + 2);
  reply[icmp]   = 0;
  put16(reply, icmp + 2, uint16_t(~ones_add(ones_add(uint16_t(~old), uint16_t(~0x0800)), 0x0000)));
  return reply;
}

// One's-complement zero has two forms; either is the same checksum
bool same_reply(const Bytes& seen, const Bytes& want, std::string& where) {
  if (seen.size() != want.size()) {
    where = "length " + std::to_string(seen.size()) + ", expected " + std::to_string(want.size());
    return false;
  }
  size_t ip   = ip_offset(want);
  size_t icmp = ip + size_t(want[ip] & 15) * 4;
  for (size_t i = 0; i < want.size(); i++) {
    if (seen[i] == want[i]) continue;
    for (size_t field : {icmp + 2, ip + 10}) {
      if (i != field && i != field + 1) continue;
      uint16_t a = get16(seen, field);
      uint16_t b = get16(want, field);
      if ((a == 0 && b == 0xFFFF) || (a == 0xFFFF && b == 0)) goto next;
    }
    char text[64];
    std::snprintf(text, sizeof(text), "byte %zu is %02x, expected %02x", i, seen[i], want[i]);
    where = text;
    return false;
  next:;
  }
  return true;
}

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

  std::vector<Bytes> replies;
  t.on_any_frame = [&](const tmb_tb::TxFrame& frame) {
    Bytes body = frame.payload_without_fcs();
    if (!frame.fcs_ok || frame.aborted || body.size() < 34) return;
    size_t ip = ip_offset(body);
    if (get16(body, ip - 2) == tmb_tb::TYPE_IPV4 && body[ip + 9] == 1) replies.push_back(body);
  };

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

  // Requests one at a time
  std::vector<Bytes> expected;
  std::vector<std::string> expected_names;
  unsigned raw = 0;
  unsigned bad_ip = 0;
  for (const Echo& e : echoes) {
    Bytes             request = echo_request(e, env);
    tmb_tb::RxOptions options;
    if (e.bad_ip_sum) {
      options.comment = "error bad IP header checksum";
      bad_ip++;
    }
    t.inject(request, options);
    if (e.fate == Fate::REPLY) {
      expected.push_back(echo_reply(request));
      expected_names.push_back(e.name);
    }
    if (e.fate == Fate::RAW) raw++;
    env.step(REQUEST_GAP + request.size() / 8);
  }
  env.step(2000);

  // Replies in arrival order, byte for byte
  env.check(replies.size() == expected.size(),
            std::to_string(replies.size()) + " echo replies, expected " + std::to_string(expected.size()));
  for (size_t i = 0; i < std::min(replies.size(), expected.size()); i++) {
    std::string where;
    if (!same_reply(replies[i], expected[i], where))
      env.error("reply " + std::to_string(i) + " (" + expected_names[i] + "): " + where);
  }
  env.check(t.stat(TMB_STAT_ICMP_REPLIES) == expected.size(), "ICMP_REPLIES " +
                                                                  std::to_string(t.stat(TMB_STAT_ICMP_REPLIES)));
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

  std::vector<Bytes> replies;
  t.on_any_frame = [&](const tmb_tb::TxFrame& frame) {
    Bytes body = frame.payload_without_fcs();
    if (!frame.fcs_ok || frame.aborted || body.size() < 34) return;
    size_t ip = ip_offset(body);
    if (get16(body, ip - 2) == tmb_tb::TYPE_IPV4 && body[ip + 9] == 1) replies.push_back(body);
  };

  std::vector<Bytes> expected;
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
    Bytes request = echo_request(e, env);
    Bytes reply   = echo_reply(request);
    if (e.tpid.empty()) {
      size_t ip   = ip_offset(reply);
      size_t hl   = size_t(reply[ip] & 15) * 4;
      reply[ip + 1] = uint8_t(dscp << 2 | (reply[ip + 1] & 3));
      put16(reply, ip + 10, 0);
      put16(reply, ip + 10, tmb_tb::ip_header_checksum(&reply[ip], hl));
    }
    expected.push_back(reply);
    t.inject(request);
    env.step(REQUEST_GAP);
  }
  env.step(2000);

  env.check(replies.size() == expected.size(),
            std::to_string(replies.size()) + " echo replies, expected " + std::to_string(expected.size()));
  for (size_t i = 0; i < std::min(replies.size(), expected.size()); i++) {
    std::string where;
    if (!same_reply(replies[i], expected[i], where)) env.error("reply " + std::to_string(i) + ": " + where);
  }
  t.final_checks(true);
}

}  // namespace tmb_tcp_tb
