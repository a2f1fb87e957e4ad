// =============================================================================
// echo_run.h : echo requests and reply checks for the ICMP tests
// =============================================================================

#pragma once

#include <algorithm>
#include <string>
#include <vector>

#include "echo_model.h"
#include "tcp_env.h"

namespace tmb_tcp_tb {
namespace echo {

using tmb_tb::TbEnv;

constexpr uint64_t REQUESTER_MAC = 0x02CC00000001ull;
constexpr uint32_t REQUESTER_IP  = 0x0A000077u;  // 10.0.0.119
constexpr uint32_t LAST_HOP_IP   = 0x0A0000FEu;  // 10.0.0.254
constexpr uint64_t REQUEST_GAP   = 320;          // cycles, keeps one reply held at most

// =============================================================================
// Requests
// =============================================================================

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

inline Bytes mac_array(uint64_t mac) {
  Bytes b(6);
  for (int i = 0; i < 6; i++) b[size_t(i)] = uint8_t(mac >> (40 - 8 * i));
  return b;
}

inline Bytes echo_request(const Echo& e, TbEnv& env) {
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

// =============================================================================
// Options
// =============================================================================

// Source route without padding, complete unless a pointer is given
inline Bytes route_option(uint8_t kind, const std::vector<uint32_t>& hops, int pointer = -1) {
  size_t length = 3 + 4 * hops.size();
  Bytes  b{kind, uint8_t(length), uint8_t(pointer < 0 ? length + 1 : size_t(pointer))};
  for (uint32_t hop : hops)
    for (int i = 0; i < 4; i++) b.push_back(uint8_t(hop >> (24 - 8 * i)));
  return b;
}

inline Bytes empty_record_route(int slots) {
  Bytes b{OPT_RR, uint8_t(3 + 4 * slots), 4};
  b.resize(size_t(3 + 4 * slots), 0);
  return b;
}

// Timestamp option with flag 0 and no entry filled
inline Bytes empty_timestamp(int slots) {
  Bytes b{OPT_TS, uint8_t(4 + 4 * slots), 5, 0};
  b.resize(size_t(4 + 4 * slots), 0);
  return b;
}

inline Bytes joined(std::initializer_list<Bytes> parts, uint8_t pad = OPT_EOL) {
  Bytes b;
  for (const Bytes& part : parts) b.insert(b.end(), part.begin(), part.end());
  while (b.size() % 4) b.push_back(pad);
  return b;
}

inline std::vector<uint32_t> hops_of(TbEnv& env, int count) {
  std::vector<uint32_t> hops;
  for (int i = 0; i < count; i++)
    hops.push_back(i + 1 == count ? LAST_HOP_IP : 0x0A000000u | uint32_t(env.random(0x100, 0xFFFFFF)));
  return hops;
}

inline Echo routed_echo(const std::string& name, Bytes options, int tags = 0, size_t data = 32) {
  Echo e;
  e.name = name;
  e.options = std::move(options);
  e.data = data;
  if (tags == 1) {
    e.tpid = {tmb_tb::TYPE_CTAG};
    e.tci = {0x6123};
  } else if (tags == 2) {
    e.tpid = {tmb_tb::TYPE_STAG, tmb_tb::TYPE_CTAG};
    e.tci = {0x0321, 0xA045};
  }
  return e;
}

// Counter of the requests that section 11.4.6 drops unanswered (interface
// section 6.4)
constexpr unsigned STAT_ICMP_UNANSWERED = 36;

// =============================================================================
// Requests and replies of a run
// =============================================================================

// Requests sent one after another, replies compared in arrival order. A
// request that interface section 11.4.6 does not answer expects no reply.
// The timestamp window of a reply runs from the cycle its request was
// handed to the driver to the cycle of the reply's /S/.
struct EchoRun {
  TcpEnv&                  t;
  std::vector<Bytes>       replies;
  std::vector<uint64_t>    reply_cycles;
  std::vector<Bytes>       requests;  // answered ones
  std::vector<uint64_t>    request_cycles;
  std::vector<std::string> names;
  unsigned                 routed = 0;
  unsigned                 unanswered = 0;
  unsigned                 stamped = 0;
  TickClock                clock;
  // Checks ICMP_UNANSWERED against the requests not answered
  bool                     count_unanswered = false;

  // Cycle of each request's /T/ on XGMII RX, 0 until it is seen, and the
  // reply latency bound checked on an idle port (0: not checked)
  std::vector<uint64_t>    request_ends;
  size_t                   next_end = 0;
  uint64_t                 latency_limit = 0;
  uint64_t                 worst_latency = 0;

  explicit EchoRun(TcpEnv& env_in) : t(env_in) {
    clock.tick = t.tick_cycles;
    auto previous = t.on_rx_frame;
    t.on_rx_frame = [this, previous](const tmb_tb::RxSent& sent) {
      if (previous) previous(sent);
      if (sent.bytes.size() < 4) return;
      Bytes    body(sent.bytes.begin(), sent.bytes.end() - 4);
      uint64_t end = (sent.start_cycle * 8 + uint64_t(sent.start_lane) + 8 + sent.bytes.size()) / 8;
      for (size_t j = next_end; j < requests.size(); j++) {
        if (requests[j] != body) continue;
        request_ends[j] = end;
        request_cycles[j] = end;
        next_end = j + 1;
        break;
      }
    };
    t.on_any_frame = [this](const tmb_tb::TxFrame& frame) {
      Bytes body = frame.payload_without_fcs();
      if (!frame.fcs_ok || frame.aborted || body.size() < 34) return;
      size_t ip = ip_offset(body);
      if (get16(body, ip - 2) == tmb_tb::TYPE_IPV4 && body[ip + 9] == 1) {
        replies.push_back(body);
        reply_cycles.push_back(frame.start_cycle);
      }
    };
  }

  // Books the request and returns it; true in `answered` when it expects a reply
  Bytes expect(const Echo& e, TbEnv& env, bool* answered = nullptr) {
    return expect_request(echo_request(e, env), e.name, env, answered);
  }

  // The same for a request built by the test. Its reply is expected as the
  // reply of `request`.
  Bytes expect_request(const Bytes& request, const std::string& name, TbEnv& env,
                       bool* answered = nullptr) {
    Analysis a = analyse(request, LOCAL_IP);
    if (a.usable) routed++;
    if (answered) *answered = a.answered;
    if (!a.answered) {
      unanswered++;
      return request;
    }
    if (!stamp_offsets(request, a, LOCAL_IP).empty()) stamped++;
    requests.push_back(request);
    request_cycles.push_back(env.cycle());
    request_ends.push_back(0);
    names.push_back(name);
    return request;
  }

  void send(const Echo& e, TbEnv& env, uint64_t gap = REQUEST_GAP) {
    Bytes request = expect(e, env);
    t.inject(request);
    env.step(gap + request.size() / 8);
  }

  // Reply i against request j, keeping the clock only on a match
  bool matches(size_t i, size_t j, std::string& where) {
    TickClock trial = clock;
    if (!check_reply(replies[i], requests[j], LOCAL_IP, trial, request_cycles[j], reply_cycles[i], where))
      return false;
    clock = trial;
    return true;
  }

  void check(TbEnv& env, const std::string& what) {
    env.step(2000);
    env.check(replies.size() == requests.size(), what + ": " + std::to_string(replies.size()) +
                                                     " echo replies, expected " +
                                                     std::to_string(requests.size()));
    int shown = 0;
    for (size_t i = 0; i < std::min(replies.size(), requests.size()); i++) {
      std::string where;
      if (!matches(i, i, where) && shown++ < 8)
        env.error(what + ": reply " + std::to_string(i) + " (" + names[i] + "): " + where);
      if (!latency_limit) continue;
      if (!request_ends[i]) {
        env.error(what + ": request " + std::to_string(i) + " (" + names[i] + ") not seen on XGMII RX");
        continue;
      }
      if (reply_cycles[i] < request_ends[i]) continue;
      uint64_t latency = reply_cycles[i] - request_ends[i];
      worst_latency = std::max(worst_latency, latency);
      if (latency > latency_limit && shown++ < 8)
        env.error(what + ": reply " + std::to_string(i) + " (" + names[i] + ") /S/ " +
                  std::to_string(latency) + " cycles after the request's /T/, at most " +
                  std::to_string(latency_limit) + " allowed");
    }
    env.check(t.stat(TMB_STAT_ICMP_REPLIES) == replies.size(),
              what + ": ICMP_REPLIES " + std::to_string(t.stat(TMB_STAT_ICMP_REPLIES)));
    if (count_unanswered) {
      uint64_t dropped = t.stat(STAT_ICMP_UNANSWERED);
      env.check(dropped == unanswered, what + ": ICMP_UNANSWERED " + std::to_string(dropped) + ", expected " +
                                           std::to_string(unanswered));
    }
    env.note("%s: %zu replies, %u with a reversed route, %u with a timestamp, %u requests not answered",
             what.c_str(), replies.size(), routed, stamped, unanswered);
  }
};

}  // namespace echo
}  // namespace tmb_tcp_tb
