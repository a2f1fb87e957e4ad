// =============================================================================
// test_cfg_sharing.cpp : configuration writes, window release, session reads
// =============================================================================

#include <algorithm>
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "tmb_regs.h"
#include "tx_bench.h"

namespace tmb_tb {

namespace {

uint32_t mac_low_word(const Mac& mac) {
  return uint32_t(mac[2]) << 24 | uint32_t(mac[3]) << 16 | uint32_t(mac[4]) << 8 | mac[5];
}

Mac with_low_word(Mac mac, uint32_t word) {
  mac[2] = uint8_t(word >> 24);
  mac[3] = uint8_t(word >> 16);
  mac[4] = uint8_t(word >> 8);
  mac[5] = uint8_t(word);
  return mac;
}

uint32_t vlan_word(int tag_mode, uint16_t vid, uint16_t svid) {
  return uint32_t(vid) << TMB_SESS_VLAN_VID_SHIFT | uint32_t(svid) << TMB_SESS_VLAN_SVID_SHIFT |
         uint32_t(tag_mode) << TMB_SESS_VLAN_TAG_MODE_SHIFT;
}

// One configuration write whose last access cycle is `access`, after one
// wait state. The model takes the new value at the start of that cycle, so a
// request transferred in that cycle or later is admitted against it.
struct TimedWrite {
  uint32_t              address = 0;
  uint32_t              data = 0;
  std::function<void()> apply;
  int                   session = -1;  // logs the model's session configuration
  ApbResult             result;
  bool                  done = false;
};

void write_in_cycle(TxBench& bench, TimedWrite& write, uint64_t access) {
  TbEnv& env = bench.env;
  if (env.cycle() + 2 > access) env.fail("configuration write planned in the past");
  env.step(access - 2 - env.cycle());
  if (!bench.apb.idle()) env.fail("APB busy before a timed configuration write");
  bench.apb.post(true, write.address, write.data, [&write](const ApbResult& r) {
    write.result = r;
    write.done = true;
  });
  env.step(2);
  if (write.apply) write.apply();
  if (write.session >= 0) bench.model.config_written(write.session, access);
  env.wait_until([&write] { return write.done; }, 64, "timed configuration write");
  env.check(write.result.cycle == access,
            text("write to 0x%04x completed in cycle %llu, planned last access cycle %llu",
                   write.address, (unsigned long long)write.result.cycle,
                   (unsigned long long)access));
}

// Ethernet fields of a committed order frame
struct WireHeader {
  Mac      destination{};
  bool     tagged = false;
  uint16_t tci = 0;
  uint32_t destination_ip = 0;
};

WireHeader wire_header(const OrderRecord& record) {
  WireHeader header;
  Bytes      bytes = record.wire.payload_without_fcs();
  if (bytes.size() < 60) return header;
  for (int i = 0; i < 6; i++) header.destination[size_t(i)] = bytes[size_t(i)];
  header.tagged = get16(bytes, 12) == 0x8100 || get16(bytes, 12) == 0x88A8;
  size_t l3 = 14;
  if (header.tagged) {
    header.tci = get16(bytes, 14);
    l3 = get16(bytes, 12) == 0x88A8 ? 22 : 18;
  }
  header.destination_ip = get32(bytes, l3 + 16);
  return header;
}

}  // namespace

// =============================================================================
// Configuration write meeting an order request
// =============================================================================

// A write of PEER_MAC_LO, and in a second pass of VLAN, has its access cycle
// swept from two cycles before to two cycles after an order request of the
// session. An order whose request transfers in the access cycle or later
// carries the new value, an earlier one the old, each throughout the frame.
TB_TEST(cfg_write_meets_request) {
  TxBench bench(env);
  bench.start();
  const int s = 3;
  bench.write_template(s, 0, TxBench::plain_template(40, 0x31));
  bench.open_session(s);
  env.step(200);

  SessionModel& model = bench.model.sessions[size_t(s)];
  uint8_t       tag = 1;
  int           wrong = 0;
  for (int pass = 0; pass < 2; pass++) {
    for (int delta = -2; delta <= 2; delta++) {
      uint64_t request = env.cycle() + 12;
      uint64_t access = uint64_t(int64_t(request) + delta);
      OrderPlan plan = bench.order(tag, s, 0);
      plan.request_cycle = request;
      size_t index = bench.port.submit(plan);

      // New value of this step
      Mac      old_mac = model.peer_mac;
      int      old_mode = model.tag_mode;
      uint16_t old_vid = model.vid;
      Mac      new_mac = with_low_word(old_mac, 0x0A000000u + uint32_t(tag));
      int      new_mode = old_mode == 0 ? 1 : 0;
      uint16_t new_vid = uint16_t(0x100 + tag);
      TimedWrite write;
      write.address = TMB_SESS_BASE(s) + (pass == 0 ? TMB_SREG_PEER_MAC_LO : TMB_SREG_VLAN);
      write.data = pass == 0 ? mac_low_word(new_mac) : vlan_word(new_mode, new_vid, 0);
      write.session = s;
      write.apply = [&] {
        if (pass == 0) {
          model.peer_mac = new_mac;
        } else {
          model.tag_mode = new_mode;
          model.vid = new_vid;
        }
      };
      write_in_cycle(bench, write, access);
      bench.drain();

      // Expected from the rule of the access cycle
      const OrderRecord& record = bench.port.record(index);
      bool new_values = access <= record.request_cycle;
      env.check(record.request_cycle == request, "order request not taken in its planned cycle");
      env.check(!write.result.error, "configuration write refused");
      if (!record.wire_seen || record.end_code != END_COMMITTED) {
        env.error(text("pass %d delta %d: order not committed on the wire", pass, delta));
        continue;
      }
      WireHeader seen = wire_header(record);
      bool       good = true;
      if (pass == 0) {
        good = seen.destination == (new_values ? new_mac : old_mac);
      } else {
        int      mode = new_values ? new_mode : old_mode;
        uint16_t vid = new_values ? new_vid : old_vid;
        good = seen.tagged == (mode == 1) && (!seen.tagged || (seen.tci & 0xFFF) == vid);
      }
      if (!good && wrong++ < 5) {
        env.error(text("%s write with access cycle R%+d: frame carries the %s value",
                         pass == 0 ? "PEER_MAC_LO" : "VLAN", delta,
                         new_values ? "old" : "new"));
      }
      env.note("%s access R%+d: %s values expected", pass == 0 ? "PEER_MAC_LO" : "VLAN", delta,
               new_values ? "new" : "old");
      tag++;
    }
  }
  env.check(bench.port.committed() == 10, "not every order committed");
}

// =============================================================================
// Configuration write over every beat of a frame
// =============================================================================

// Writes of PEER_MAC_LO and VLAN land in every cycle from S to two cycles
// past the last beat of a 182-byte order frame. The frame was admitted before
// the write, so it carries the old values whole, and the next frame the new
// ones. A write of PEER_IP or PORTS to the open session returns PSLVERR at
// every beat and changes nothing.
TB_TEST(cfg_write_mid_frame) {
  TxBench bench(env);
  bench.start();
  const int s = 9;
  bench.write_template(s, 0, TxBench::plain_template(128, 0x52));
  bench.open_session(s);
  env.step(200);

  SessionModel& model = bench.model.sessions[size_t(s)];
  const int     beats = (HEADER_BYTES + 128 + 7) / 8;
  uint8_t       tag = 1;
  int           wrong = 0;
  for (int pass = 0; pass < 4; pass++) {
    for (int beat = 0; beat <= beats + 1; beat++) {
      uint64_t request = env.cycle() + 12;
      OrderPlan plan = bench.order(tag, s, 0);
      plan.request_cycle = request;
      size_t index = bench.port.submit(plan);

      Mac      old_mac = model.peer_mac;
      int      old_mode = model.tag_mode;
      uint16_t old_vid = model.vid;
      Mac      new_mac = with_low_word(old_mac, 0x0B000000u + uint32_t(tag));
      int      new_mode = old_mode == 0 ? 1 : 0;
      uint16_t new_vid = uint16_t(0x200 + tag);
      TimedWrite write;
      write.session = s;
      switch (pass) {
        case 0:
          write.address = TMB_SESS_BASE(s) + TMB_SREG_PEER_MAC_LO;
          write.data = mac_low_word(new_mac);
          write.apply = [&] { model.peer_mac = new_mac; };
          break;
        case 1:
          write.address = TMB_SESS_BASE(s) + TMB_SREG_VLAN;
          write.data = vlan_word(new_mode, new_vid, 0);
          write.apply = [&] {
            model.tag_mode = new_mode;
            model.vid = new_vid;
          };
          break;
        case 2:
          write.address = TMB_SESS_BASE(s) + TMB_SREG_PEER_IP;
          write.data = model.peer_ip ^ 0x00FF0000u;
          break;
        default:
          write.address = TMB_SESS_BASE(s) + TMB_SREG_PORTS;
          write.data = uint32_t(model.peer_port ^ 0x0F00u);
          break;
      }

      // S is two cycles after the request on an idle port
      write_in_cycle(bench, write, request + 2 + uint64_t(beat));
      bench.drain();
      const OrderRecord& record = bench.port.record(index);
      std::string where = text("pass %d, write at S+%d: ", pass, beat);
      env.check(pass < 2 ? !write.result.error : write.result.error,
                where + (pass < 2 ? "write refused" : "write to an open session's 4-tuple taken"));
      if (!record.started || record.start != request + 2)
        env.error(where + "order did not start two cycles after its request");
      if (!record.wire_seen || record.end_code != END_COMMITTED) {
        env.error(where + "order not committed on the wire");
        continue;
      }
      WireHeader seen = wire_header(record);
      bool good = seen.destination == old_mac && seen.tagged == (old_mode == 1) &&
                  (!seen.tagged || (seen.tci & 0xFFF) == old_vid) &&
                  seen.destination_ip == model.peer_ip;
      if (!good && wrong++ < 5) env.error(where + "frame does not carry the old values whole");
      tag++;
    }
  }

  // The 4-tuple registers kept their values
  uint32_t ip = bench.apb.read_value(TMB_SESS_BASE(s) + TMB_SREG_PEER_IP);
  uint32_t ports = bench.apb.read_value(TMB_SESS_BASE(s) + TMB_SREG_PORTS);
  env.check(ip == model.peer_ip, "PEER_IP changed by a refused write");
  env.check((ports & TMB_SESS_PORTS_PEER_PORT_MASK) == model.peer_port,
            "PORTS.PEER_PORT changed by a refused write");

  // One more order carries the last written values
  size_t last = bench.port.submit(bench.order(tag, s, 0));
  bench.drain();
  const OrderRecord& record = bench.port.record(last);
  WireHeader seen = wire_header(record);
  env.check(record.wire_seen && seen.destination == model.peer_mac &&
                seen.tagged == (model.tag_mode == 1),
            "order after the writes does not carry the new values");
  env.note("%d orders with a configuration write over their frame", int(tag));
}

// =============================================================================
// Window release at the outcome write-back
// =============================================================================

// The peer offers a window of 200 bytes. Order A takes 100 bytes and
// commits, and B (101 or 128 bytes) is requested in every cycle from A's
// request to 90 cycles later, across A's outcome write-back. The ACK of A
// comes 600 cycles after its frame, so B must be refused WINDOW throughout,
// and taken once the ACK has reached the engine.
TB_TEST(spec_window_release_edge) {
  TxBench bench(env);
  bench.start();
  const int s = 6;
  bench.ack_delay = 600;
  TemplateModel a = TxBench::plain_template(100, 0x11);
  bench.write_template(s, 0, a);
  bench.write_template(s, 1, TxBench::plain_template(128, 0x22));
  bench.write_template(s, 2, TxBench::plain_template(101, 0x33));
  SessionSetup setup;
  setup.peer_window = 200;
  bench.open_session(s, setup);
  env.step(200);

  // No byte beyond the edge the peer advertised
  uint64_t beyond = 0;
  auto     committed = bench.port.on_committed;
  bench.port.on_committed = [&](const OrderRecord& record) {
    const PeerSide& peer = bench.peers[size_t(s)];
    uint32_t        edge = peer.acked + peer.window;
    if (int32_t(record.seq + uint32_t(record.length) - edge) > 0) beyond++;
    if (committed) committed(record);
  };

  uint8_t tag = 1;
  for (int round = 0; round < 2; round++) {
    int      tpl_b = round == 0 ? 1 : 2;
    uint64_t request = env.cycle() + 8;
    OrderPlan plan_a = bench.order(tag++, s, 0);
    plan_a.request_cycle = request;
    size_t first = bench.port.submit(plan_a);
    std::vector<size_t> sweep;
    for (uint64_t c = request + 1; c <= request + 90; c++) {
      OrderPlan plan_b = bench.order(tag++, s, tpl_b);
      plan_b.request_cycle = c;
      sweep.push_back(bench.port.submit(plan_b));
    }
    env.step(request + 100 - env.cycle());

    int accepted = 0;
    for (size_t index : sweep) {
      const OrderRecord& record = bench.port.record(index);
      if (record.admission != ADM_WINDOW && accepted++ < 3)
        env.error(text("round %d: B requested at A+%llu answered %s, expected WINDOW", round,
                         (unsigned long long)(record.request_cycle - request),
                         admission_name(record.admission)));
    }
    env.check(bench.port.record(first).admission == ADM_ACCEPTED, "order A refused");

    // ACK of A, then B fits
    bench.drain(5000);
    env.wait_until([&] { return bench.peers[size_t(s)].ack_due == 0; }, 2000, "ACK of A");
    env.step(400);
    size_t after = bench.port.submit(bench.order(tag++, s, tpl_b));
    bench.drain(5000);
    env.check(bench.port.record(after).admission == ADM_ACCEPTED &&
                  bench.port.record(after).end_code == END_COMMITTED,
              text("round %d: B not committed after the ACK of A", round));
    env.wait_until([&] { return bench.peers[size_t(s)].ack_due == 0; }, 2000, "ACK of B");
    env.step(400);
  }
  env.check(beyond == 0, text("%llu order frames beyond the peer's window",
                                (unsigned long long)beyond));
  bench.port.on_committed = committed;
}

// =============================================================================
// Reset values of the configuration copies
// =============================================================================

// Session 5 runs tagged (VID 100) with speculation off, and the block is
// reset eight beats into one of its frames. Software then writes only the
// peer fields and opens the session again. The session registers read their
// reset values, and every frame of the session is untagged and speculative.
TB_TEST(reset_cfg_copies) {
  TxBench bench(env);
  bench.start();
  const int s = 5;
  TemplateModel layout = TxBench::plain_template(64, 0x44);
  bench.write_template(s, 0, layout);
  SessionSetup tagged;
  tagged.tag_mode = 1;
  tagged.vid = 100;
  tagged.spec_enable = false;
  bench.open_session(s, tagged);
  env.step(200);
  // Speculation off: the frame starts at its commit
  const When commit_early{Anchor::REQUEST, 4};
  for (uint8_t tag = 1; tag <= 2; tag++)
    bench.port.submit(bench.order(tag, s, 0, 0, DEC_COMMIT, commit_early));
  bench.drain();
  env.check(bench.port.committed() == 2, "tagged orders before the reset did not commit");

  // Reset eight beats into a frame
  size_t cut = bench.port.submit(bench.order(3, s, 0, 0, DEC_COMMIT, commit_early));
  env.wait_until([&] { return bench.port.record(cut).started; }, 400, "order start before reset");
  env.step(8);
  env.set_reset(true);
  bench.tx.abandon();
  bench.port.reset();
  bench.model.reset();
  env.step(16);
  env.set_reset(false);
  env.step(env.first_cycle_after_reset() - env.cycle());

  // Reset values
  struct Expected {
    uint32_t    offset;
    uint32_t    value;
    const char* name;
  };
  const Expected words[] = {{TMB_SREG_PEER_MAC_LO, 0, "PEER_MAC_LO"},
                            {TMB_SREG_PEER_MAC_HI, 0, "PEER_MAC_HI"},
                            {TMB_SREG_PEER_IP, 0, "PEER_IP"},
                            {TMB_SREG_PORTS, 0, "PORTS"},
                            {TMB_SREG_VLAN, 0, "VLAN"},
                            {TMB_SREG_MODE, 0x7, "MODE"},
                            {TMB_SREG_STATE, 0, "STATE"},
                            {TMB_SREG_SND_UNA, 0, "SND_UNA"},
                            {TMB_SREG_SND_MAX, 0, "SND_MAX"},
                            {TMB_SREG_RCV_NXT, 0, "RCV_NXT"},
                            {TMB_SREG_CREDIT, 0, "CREDIT"}};
  for (const Expected& word : words) {
    ApbResult r = bench.apb.read(TMB_SESS_BASE(s) + word.offset);
    env.check(!r.error && r.data == word.value,
              text("%s after reset reads 0x%08x, reset value 0x%08x", word.name, r.data,
                     word.value));
  }

  // Only the peer fields are written before the open
  bench.configure();
  bench.write_template(s, 0, layout);
  SessionModel& model = bench.model.sessions[size_t(s)];
  model.peer_mac = bench.peer_mac(s);
  model.peer_ip = 0x0A000100u + uint32_t(s);
  model.peer_port = uint16_t(5000 + s);
  model.tag_mode = 0;
  model.vid = 0;
  model.svid = 0;
  model.spec_enable = true;
  model.ts_enable = true;
  bench.peers[size_t(s)] = PeerSide{};
  bench.peers[size_t(s)].iss = 0x00abcdefu;
  uint32_t base = TMB_SESS_BASE(s);
  bench.apb.write_ok(base + TMB_SREG_PEER_MAC_LO, mac_low_word(model.peer_mac));
  bench.apb.write_ok(base + TMB_SREG_PEER_MAC_HI,
                     uint32_t(model.peer_mac[0]) << 8 | model.peer_mac[1]);
  bench.apb.write_ok(base + TMB_SREG_PEER_IP, model.peer_ip);
  bench.apb.write_ok(base + TMB_SREG_PORTS, model.peer_port);

  // Every frame of the session from here on is untagged
  uint64_t tagged_frames = 0;
  auto     other = bench.port.on_other_frame;
  auto     check_untagged = [&](const TxFrame& frame) {
    Bytes bytes = frame.payload_without_fcs();
    if (bytes.size() >= 14 && get16(bytes, 12) != TYPE_IPV4 && get16(bytes, 12) != 0x0806 &&
        get16(bytes, 12) != TYPE_MACCTL)
      tagged_frames++;
  };
  bench.port.on_other_frame = [&](const TxFrame& frame) {
    check_untagged(frame);
    if (other) other(frame);
  };
  bench.apb.write_ok(base + TMB_SREG_CMD, TMB_CMD_OPEN);
  env.wait_until(
      [&] {
        return bench.peers[size_t(s)].answered &&
               (bench.apb.read_value(base + TMB_SREG_STATE) & TMB_SESS_STATE_STATE_MASK) ==
                   TMB_TCP_ESTABLISHED;
      },
      40000, "session open after reset");
  model.established = true;
  env.step(200);

  // Speculative orders: S two cycles after the request on an idle port
  std::vector<size_t> after;
  for (uint8_t tag = 10; tag < 13; tag++) {
    after.push_back(bench.port.submit(bench.order(tag, s, 0)));
    bench.drain();
  }
  for (size_t index : after) {
    const OrderRecord& record = bench.port.record(index);
    env.check(record.end_code == END_COMMITTED && record.wire_seen, "order after reset not committed");
    env.check(record.started && record.start == record.request_cycle + 2,
              text("order after reset started %lld cycles after its request, speculation "
                     "gives 2",
                     (long long)(record.start - record.request_cycle)));
    check_untagged(record.wire);
  }
  env.check(tagged_frames == 0,
            text("%llu frames of the session tagged after reset",
                   (unsigned long long)tagged_frames));
  bench.port.on_other_frame = other;
}

// =============================================================================
// Session word reads after reset and at a write-back
// =============================================================================

// Each session word is read with its setup in the first cycle after the reset
// sweep of a reset that cut an open session with data sent, and returns its
// reset value after two wait states. Then SND_MAX and CREDIT are read back to
// back across an order's commit, and SND_UNA and CREDIT across the peer's ACK
// of it, in two rounds one cycle apart. Every read completes after two wait
// states and returns the model's old or new value, and all reads of both
// words and both rounds agree on one setup cycle from which the new values
// are seen.
TB_TEST(apb_sess_read_timing) {
  TxBench bench(env);
  bench.start();
  const int s = 2;
  TemplateModel layout = TxBench::plain_template(128, 0x66);
  const uint32_t words[] = {TMB_SREG_STATE, TMB_SREG_SND_UNA, TMB_SREG_SND_MAX,
                            TMB_SREG_RCV_NXT, TMB_SREG_CREDIT, TMB_SREG_PORTS};
  const char* names[] = {"STATE", "SND_UNA", "SND_MAX", "RCV_NXT", "CREDIT", "PORTS"};
  uint8_t tag = 1;
  for (int w = 0; w < 6; w++) {
    bench.configure();
    bench.write_template(s, 0, layout);
    bench.open_session(s);
    bench.port.submit(bench.order(tag++, s, 0));
    bench.drain();
    env.step(100);
    uint32_t before = bench.apb.read_value(TMB_SESS_BASE(s) + words[w]);
    env.set_reset(true);
    bench.tx.abandon();
    bench.port.reset();
    bench.model.reset();
    env.step(16);
    env.set_reset(false);
    uint64_t first = env.first_access_cycle();
    env.step(first - env.cycle());
    ApbResult result;
    bool      done = false;
    bench.apb.post(false, TMB_SESS_BASE(s) + words[w], 0, [&](const ApbResult& r) {
      result = r;
      done = true;
    });
    env.wait_until([&] { return done; }, 64, "session read after reset");
    uint32_t expected = 0;
    env.check(result.cycle == first + 3,
              text("%s read in the first cycle after the reset sweep took %llu wait states",
                     names[w], (unsigned long long)(result.cycle - first - 1)));
    env.check(!result.error && result.data == expected,
              text("%s read in the first cycle after the reset sweep returned 0x%08x (0x%08x "
                     "before the reset)",
                     names[w], result.data, before));
  }

  // Reads across a commit and across the ACK of it
  bench.configure();
  bench.write_template(s, 0, layout);
  bench.open_session(s);
  bench.auto_ack = false;
  env.step(200);
  SessionModel& model = bench.model.sessions[size_t(s)];

  // One back-to-back sweep of two words from cycle `begin`, alternating
  // first and second. Returns per read its setup relative to `anchor` and
  // whether it saw the new value.
  struct Word {
    uint32_t    offset;
    const char* name;
    uint32_t    old_value;
    uint32_t    new_value;
  };
  struct Read {
    int64_t setup;
    bool    is_new;
  };
  auto sweep = [&](const Word (&pair)[2], uint64_t begin, uint64_t anchor,
                   std::vector<Read>& reads) {
    env.step(begin - env.cycle());
    bool seen_new[2] = {false, false};
    for (int k = 0; k < 40; k++) {
      const Word& word = pair[k % 2];
      uint64_t    setup = env.cycle();
      int64_t     at = int64_t(setup) - int64_t(anchor);
      ApbResult   r = bench.apb.read(TMB_SESS_BASE(s) + word.offset);
      env.check(r.cycle == setup + 3,
                text("%s read with setup at %+lld did not take two wait states", word.name,
                       (long long)at));
      if (r.error || (r.data != word.old_value && r.data != word.new_value))
        env.error(text("%s read at %+lld returned 0x%08x, old 0x%08x, new 0x%08x", word.name,
                         (long long)at, r.data, word.old_value, word.new_value));
      bool is_new = r.data == word.new_value;
      if (!is_new && seen_new[k % 2])
        env.error(text("%s read at %+lld returned the old value after the new one", word.name,
                         (long long)at));
      seen_new[k % 2] = seen_new[k % 2] || is_new;
      reads.push_back({at, is_new});
    }
  };

  // One setup cycle separates old from new over every read of both rounds
  auto split = [&](const std::vector<Read>& reads, const char* what) {
    int64_t last_old = -1000;
    int64_t first_new = 1000;
    for (const Read& read : reads) {
      if (read.is_new) first_new = std::min(first_new, read.setup);
      else last_old = std::max(last_old, read.setup);
    }
    env.check(first_new < 1000, text("%s: no read saw the write-back", what));
    env.check(last_old < first_new,
              text("%s: reads disagree on the write-back, old value read at %+lld, new at %+lld",
                     what, (long long)last_old, (long long)first_new));
    env.note("%s: write-back first seen by a read with setup at %+lld (last old at %+lld)", what,
             (long long)first_new, (long long)last_old);
  };

  std::vector<Read> commit_reads;
  std::vector<Read> ack_reads;
  for (int round = 0; round < 2; round++) {
    uint32_t window = std::min(model.peer_window, model.cwnd);
    uint32_t una = model.snd_una;
    uint32_t max = model.next_seq;
    uint32_t credit = window - (max - una);
    uint64_t request = env.cycle() + 8;
    OrderPlan plan = bench.order(tag++, s, 0);
    plan.request_cycle = request;
    bench.port.submit(plan);
    const Word commit_words[2] = {{TMB_SREG_SND_MAX, "SND_MAX", max, max + 128},
                                  {TMB_SREG_CREDIT, "CREDIT", credit, credit - 128}};
    sweep(commit_words, request - 1 + uint64_t(round), request, commit_reads);
    bench.drain();
    env.step(100);

    // Slow start: the ACK of 128 bytes opens cwnd by 128
    uint32_t grown = std::min(model.peer_window, model.cwnd + 128);
    const Word ack_words[2] = {{TMB_SREG_SND_UNA, "SND_UNA", una, max + 128},
                               {TMB_SREG_CREDIT, "CREDIT", credit - 128, grown}};
    uint64_t sent = env.cycle() + 4;
    env.step(sent - env.cycle());
    bench.send_peer_ack(s);
    sweep(ack_words, sent + uint64_t(round), sent, ack_reads);
    model.cwnd += 128;
    env.step(200);
  }
  split(commit_reads, "commit, setup relative to the request");
  split(ack_reads, "ACK, setup relative to the cycle the ACK is handed to the XGMII driver");
}

}  // namespace tmb_tb

namespace tmb_tb {

// =============================================================================
// Configuration write while an order waits
// =============================================================================

// Order B of session 4 waits behind a 182-byte frame of session 3. A write
// of VLAN (tag mode cycling through untagged, 802.1Q and 802.1ad), and in a
// second pass of PEER_MAC_LO, has its access cycle swept from B's admission
// to one cycle after B's grant. B must carry the values in force in the
// cycle it is offered, which is the cycle the last beat of the frame ahead
// leaves the unit, and carry them whole: tags, destination, length,
// checksums, FCS in cycle F and the decision deadline of its own length.
TB_TEST(cfg_write_queued_order) {
  TxBench bench(env);
  bench.start();
  const int s = 4;
  bench.write_template(3, 0, TxBench::plain_template(128, 0x13));
  bench.write_template(s, 0, TxBench::plain_template(40, 0x24));
  bench.open_session(3);
  bench.open_session(s);
  env.step(200);
  SessionModel& model = bench.model.sessions[size_t(s)];
  uint8_t       tag = 1;

  // Grant of B relative to its request
  auto pair = [&](uint64_t request) {
    OrderPlan a = bench.order(tag++, 3, 0);
    a.request_cycle = request;
    OrderPlan b = bench.order(tag++, s, 0);
    b.request_cycle = request + 1;
    bench.port.submit(a);
    return bench.port.submit(b);
  };
  size_t probe = pair(env.cycle() + 8);
  bench.drain();
  if (!bench.port.record(probe).started) env.fail("calibration order never started");
  uint64_t wait = bench.port.record(probe).start - bench.port.record(probe).request_cycle;
  env.note("B granted %llu cycles after its request", (unsigned long long)wait);

  int wrong = 0;
  int old_seen = 0;
  int new_seen = 0;
  for (int pass = 0; pass < 2; pass++) {
    for (uint64_t offset = 2; offset <= wait + 1; offset++) {
      uint64_t request = env.cycle() + 12;
      size_t   index = pair(request);
      uint64_t access = request + 1 + offset;

      Mac      old_mac = model.peer_mac;
      int      old_mode = model.tag_mode;
      uint16_t old_vid = model.vid;
      uint16_t old_svid = model.svid;
      Mac      new_mac = with_low_word(old_mac, 0x0C000000u + uint32_t(tag));
      int      new_mode = (old_mode + 1) % 3;
      uint16_t new_vid = uint16_t(0x300 + tag);
      uint16_t new_svid = uint16_t(0x500 + tag);
      TimedWrite write;
      write.session = s;
      if (pass == 0) {
        write.address = TMB_SESS_BASE(s) + TMB_SREG_VLAN;
        write.data = vlan_word(new_mode, new_vid, new_svid);
        write.apply = [&] {
          model.tag_mode = new_mode;
          model.vid = new_vid;
          model.svid = new_svid;
        };
      } else {
        write.address = TMB_SESS_BASE(s) + TMB_SREG_PEER_MAC_LO;
        write.data = mac_low_word(new_mac);
        write.apply = [&] { model.peer_mac = new_mac; };
      }
      write_in_cycle(bench, write, access);
      bench.drain();

      // The port compares the frame with the model, which takes the
      // values in force in the offer cycle; the test checks the edge too
      const OrderRecord& record = bench.port.record(index);
      if (!record.wire_seen || record.end_code != END_COMMITTED) {
        if (wrong++ < 5)
          env.error(text("pass %d write at B's request%+lld: order not committed on the wire", pass,
                           (long long)(access - record.request_cycle)));
        continue;
      }
      WireHeader seen = wire_header(record);
      auto tags_match = [&](int mode, uint16_t vid, uint16_t svid) {
        if (!seen.tagged) return mode == 0;
        return mode != 0 && (seen.tci & 0xFFF) == (mode == 2 ? svid : vid);
      };
      bool is_new = pass == 0 ? tags_match(new_mode, new_vid, new_svid) : seen.destination == new_mac;
      bool is_old = pass == 0 ? tags_match(old_mode, old_vid, old_svid) : seen.destination == old_mac;
      uint64_t offer = record.start - 1;
      for (const OrderModel& order : bench.model.history())
        if (order.tag == record.plan.tag && order.request_cycle == record.request_cycle)
          offer = bench.model.offer_cycle(order);
      bool expect_new = access + 1 <= offer;
      if (is_new) new_seen++;
      if (is_old) old_seen++;
      if ((expect_new ? !is_new : !is_old) && wrong++ < 5)
        env.error(text("%s access S%+lld, offer S%+lld: frame carries %s values, expected the %s ones",
                       pass == 0 ? "VLAN" : "PEER_MAC_LO", (long long)access - (long long)record.start,
                       (long long)offer - (long long)record.start, is_new ? "the new" : is_old ? "the old" : "mixed",
                       expect_new ? "new" : "old"));
      env.note("%s access S%+lld, offer S%+lld: %s values expected, %s seen",
               pass == 0 ? "VLAN" : "PEER_MAC_LO", (long long)access - (long long)record.start,
               (long long)offer - (long long)record.start, expect_new ? "new" : "old",
               is_new ? "new" : is_old ? "old" : "mixed");
    }
  }
  env.check(old_seen > 0 && new_seen > 0, "sweep did not see both the old and the new values");
}

}  // namespace tmb_tb
