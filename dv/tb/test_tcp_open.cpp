// =============================================================================
// test_tcp_open.cpp : active open, options, ISN, ports and LFSR
// =============================================================================

#include <algorithm>
#include <cstdio>

#include "tcp_env.h"

using tmb_tb::TbEnv;

namespace tmb_tcp_tb {

// =============================================================================
// Handshake checks
// =============================================================================

struct OpenVariant {
  const char* name;
  bool        ws;
  bool        ts;
};

static void check_syn(TbEnv& env, TcpEnv& t, int s, const SessionSetup& setup,
                      const EngineSegment& syn) {
  const Segment& f     = syn.segment;
  std::string    where = "session " + std::to_string(s) + " SYN: ";
  env.check(f.flags == FLAG_SYN, where + "flags " + std::to_string(f.flags) + ", expected SYN only");
  env.check(f.payload.empty(), where + "carries payload");
  env.check(f.dst == mac_bytes(PEER_MAC) && f.src == mac_bytes(LOCAL_MAC), where + "MAC addresses");
  env.check(f.src_ip == LOCAL_IP && f.dst_ip == peer_ip(s), where + "IP addresses");
  env.check(f.dst_port == peer_port(s), where + "destination port");
  env.check(f.src_port >= PORT_BASE && f.src_port < PORT_BASE + (1u << IsnModel::PORT_BITS),
            where + "local port " + std::to_string(f.src_port) + " outside the ephemeral range");
  env.check(f.window == t.window_field, where + "window field " + std::to_string(f.window));
  env.check(f.options.mss_valid && f.options.mss == t.mss, where + "MSS option");
  env.check(f.options.ws_valid == setup.offer_ws, where + "window scale option presence");
  if (setup.offer_ws) env.check(f.options.ws == t.wscale, where + "window scale value");
  env.check(f.options.ts_valid == setup.offer_ts, where + "timestamp option presence");
  if (setup.offer_ts) env.check(f.options.tsecr == 0, where + "TSecr not zero");
}

// First segment after the SYN-ACK completes the handshake.
static void check_third_segment(TbEnv& env, TcpEnv& t, int s, const SessionSetup& setup,
                                const EngineSegment& syn) {
  std::string where = "session " + std::to_string(s) + " handshake ACK: ";
  for (const EngineSegment& seen : t.segments) {
    if (seen.session != s || seen.cycle <= syn.cycle || (seen.segment.flags & FLAG_SYN)) continue;
    const Segment&     f = seen.segment;
    const PeerSession& p = t.peer.session(s);
    env.check(f.flags & FLAG_ACK, where + "no ACK flag");
    env.check(f.seq == syn.segment.seq + 1, where + "seq " + std::to_string(f.seq));
    env.check(f.ack == setup.peer.iss + 1, where + "ack " + std::to_string(f.ack));
    bool ts = setup.offer_ts && setup.peer.offer_ts;
    env.check(f.options.ts_valid == ts, where + "timestamp option presence");
    if (ts) env.check(f.options.tsecr == p.syn_ack_tsval, where + "TSecr does not echo the SYN-ACK");
    if (ts) env.check(f.options.tsval - syn.segment.options.tsval < 0x10000000u, where + "TSval not monotonic");
    return;
  }
  env.error(where + "never sent");
}

static void check_mirrors(TbEnv& env, TcpEnv& t, int s, const EngineSegment& syn,
                          const SessionSetup& setup) {
  std::string where = "session " + std::to_string(s) + " registers: ";
  uint32_t    iss   = syn.segment.seq;
  env.check(t.session_register(s, TMB_SREG_SND_UNA) == iss + 1, where + "SND_UNA");
  env.check(t.session_register(s, TMB_SREG_SND_MAX) == iss + 1, where + "SND_MAX");
  env.check(t.session_register(s, TMB_SREG_RCV_NXT) == setup.peer.iss + 1, where + "RCV_NXT");
  uint32_t ports = t.session_register(s, TMB_SREG_PORTS);
  env.check((ports >> TMB_SESS_PORTS_LOCAL_PORT_SHIFT) == syn.segment.src_port,
            where + "PORTS.LOCAL_PORT differs from the SYN's source port");
  env.check((ports & TMB_SESS_PORTS_PEER_PORT_MASK) == peer_port(s), where + "PORTS.PEER_PORT");
}

// The port sample is taken in cycle g, one cycle after the OPEN reaches
// tmb_tcp_state or 64 cycles after the previous sample; the ISN and the
// timestamp offset come 64 and 128 cycles later. g is searched between the
// CMD write and the SYN and then checked against that rule.
static void check_isn(TbEnv& env, TcpEnv& t, int s, const EngineSegment& syn, uint64_t& previous,
                      LfsrModel& lfsr) {
  uint64_t zero  = t.reset_end();
  uint64_t first = t.command_setup - zero;
  uint64_t last  = syn.cycle - zero;
  std::string where = "session " + std::to_string(s) + ": ";
  for (uint64_t g = first; g <= last; g++) {
    OpenDraw draw = IsnModel::draw(lfsr, g, PORT_BASE);
    if (draw.port != syn.segment.src_port || draw.isn != syn.segment.seq) continue;
    uint64_t earliest = previous ? std::max(t.command_setup - zero + 2, previous + 64)
                                 : t.command_setup - zero + 2;
    uint64_t latest   = previous ? std::max(t.command_complete - zero + 1, previous + 64)
                                 : t.command_complete - zero + 1;
    env.check(g >= earliest && g <= latest,
              where + "port sample in cycle " + std::to_string(g) + ", expected " +
                  std::to_string(earliest) + " to " + std::to_string(latest));
    if (syn.segment.options.ts_valid) {
      uint32_t ts_now = syn.segment.options.tsval - draw.ts_offset;
      env.check(ts_now <= (syn.cycle - zero) / 128 + 1,
                where + "TSval is not the tick count plus the LFSR timestamp offset");
    }
    previous = g + 2 * IsnModel::SAMPLE_SPACING;
    return;
  }
  env.error(where + "ISN " + std::to_string(syn.segment.seq) + " and port " +
            std::to_string(syn.segment.src_port) +
            " match no LFSR draw between the OPEN command and the SYN");
}

static void open_test(TbEnv& env, const OpenVariant& variant) {
  TcpEnv t(env);
  t.start();
  LfsrModel lfsr;
  uint64_t  previous = 0;
  int       sessions = 4;

  for (int i = 0; i < sessions; i++) {
    int          s = i * 21;
    SessionSetup setup;
    setup.offer_ws      = variant.ws;
    setup.offer_ts      = variant.ts;
    setup.peer.offer_ws = true;
    setup.peer.ws       = uint8_t(env.random(0, 14));
    setup.peer.offer_ts = true;
    setup.peer.ts_start = uint32_t(env.random(1, 0xFFFFFFFFu));
    setup.peer.mss      = uint16_t(env.random(536, 1460));
    setup.peer.iss      = uint32_t(env.random(0, 0xFFFFFFFFu));
    setup.peer.ip       = peer_ip(s);
    setup.peer.port     = peer_port(s);

    EngineSegment syn = t.open(s, setup);
    check_syn(env, t, s, setup, syn);
    t.env.step(200);
    check_third_segment(env, t, s, setup, syn);
    check_mirrors(env, t, s, syn, setup);
    check_isn(env, t, s, syn, previous, lfsr);
    env.note("session %d open: isn %u port %u (%s)", s, syn.segment.seq, syn.segment.src_port,
             variant.name);
  }

  // Every open is a distinct 4-tuple
  for (int a = 0; a < sessions; a++)
    for (int b = a + 1; b < sessions; b++)
      env.check(t.syns.at(a * 21).segment.src_port != t.syns.at(b * 21).segment.src_port ||
                    peer_ip(a * 21) != peer_ip(b * 21),
                "two sessions share a 4-tuple");
  t.final_checks(true);
}

TB_TEST(tcp_open_mss) { open_test(env, {"MSS only", false, false}); }
TB_TEST(tcp_open_wscale) { open_test(env, {"MSS and window scale", true, false}); }
TB_TEST(tcp_open_timestamps) { open_test(env, {"MSS, window scale and timestamps", true, true}); }

// =============================================================================
// Peer without options
// =============================================================================

// The engine offers every option and the peer answers with none, so the
// engine must fall back to an unscaled window, no timestamps and MSS 536.
TB_TEST(tcp_open_peer_plain) {
  TcpEnv t(env);
  t.start();
  SessionSetup setup;
  setup.peer.offer_mss = false;
  setup.peer.offer_ws  = false;
  setup.peer.offer_ts  = false;
  setup.peer.iss       = 0x12345678;
  EngineSegment syn    = t.open(5, setup);
  env.step(300);
  for (const EngineSegment& seen : t.segments) {
    if (seen.session != 5 || (seen.segment.flags & FLAG_SYN)) continue;
    env.check(!seen.segment.options.ts_valid, "timestamps sent although the peer declined them");
    env.check(seen.segment.window == t.window_field,
              "window field must be the unscaled RCV_WINDOW without window scaling");
  }
  (void)syn;
  t.final_checks(true);
}

// =============================================================================
// LFSR stream
// =============================================================================

// LFSR_LO returns state bits 31:0 of its setup cycle and latches bits 63:32
// of the same cycle for LFSR_HI. Reads at random gaps, the first one in the
// first cycle after reset, are compared with the model bit for bit.
TB_TEST(tcp_lfsr_stream) {
  TcpEnv    t(env);
  LfsrModel lfsr;
  env.reset(8);
  env.step(t.reset_end() - env.cycle());
  uint64_t zero  = t.reset_end();
  int      reads = int(env.plusarg_int("reads", 200));
  int      wrong = 0;

  for (int i = 0; i < reads; i++) {
    uint64_t          setup = env.cycle();
    tmb_tb::ApbResult low   = t.apb.read(TMB_REG_LFSR_LO);
    tmb_tb::ApbResult upper = t.apb.read(TMB_REG_LFSR_HI);
    env.check(low.cycle == setup + 2,
              "LFSR_LO read " + std::to_string(i) + " did not take one wait state");
    uint64_t expected = lfsr.at(setup - zero);
    uint64_t seen     = (uint64_t(upper.data) << 32) | low.data;
    if ((low.error || upper.error || seen != expected) && wrong++ < 5) {
      char text[160];
      std::snprintf(text, sizeof text, "LFSR read %d in cycle %llu after reset: 0x%016llx, model 0x%016llx",
                    i, (unsigned long long)(setup - zero), (unsigned long long)seen,
                    (unsigned long long)expected);
      env.error(text);
    }
    env.step(env.random(0, 300));
  }
  env.note("LFSR: %d reads compared, %d mismatches", reads, wrong);

  // Latch is zero after reset
  env.reset(8);
  env.step(t.reset_end() - env.cycle());
  tmb_tb::ApbResult high = t.apb.read(TMB_REG_LFSR_HI);
  env.check(!high.error && high.data == 0, "LFSR_HI not zero before the first LFSR_LO read");
}

}  // namespace tmb_tcp_tb

namespace tmb_tcp_tb {

// =============================================================================
// Local port collision
// =============================================================================

// Session B has the peer IP and port of session A, which is ESTABLISHED or,
// after an active close, in TIME_WAIT. B's OPEN is timed from the LFSR model
// so that the first port sample repeats A's port; the engine must take the
// next sample 64 cycles later and draw the ISN and the timestamp offset after
// that one.
static void port_collision(TbEnv& env, bool time_wait) {
  TcpEnv t(env);
  if (time_wait) t.time_wait_ticks = 8000;  // outlasts the search for a clash
  t.start();
  LfsrModel    lfsr;
  SessionSetup a;
  a.peer.ip   = peer_ip(40);
  a.peer.port = peer_port(40);
  a.peer.iss  = 0x01020304;
  EngineSegment syn_a = t.open(40, a);
  uint16_t      taken = uint16_t(syn_a.segment.src_port - PORT_BASE);

  // Active close of A into TIME_WAIT
  if (time_wait) {
    t.command(40, TMB_CMD_CLOSE);
    env.step(2000);
    t.peer.close(40);
    env.wait_until([&]() { return t.peer.session(40).state == PeerState::CLOSED; }, 20000,
                   "engine ACK of the peer's FIN");
    t.wait_state(40, TMB_TCP_TIME_WAIT, 4000);
  }

  // B shares A's peer address
  SessionSetup b = a;
  b.peer.iss     = 0x0A0B0C0D;
  t.peer.add_session(41, b.peer);
  SessionSetup b_setup = b;
  t.configure_session(41, b_setup);

  // Cycle whose sample repeats A's port, far enough ahead to reach
  uint64_t zero  = t.reset_end();
  uint64_t from  = env.cycle() - zero + 400;
  uint64_t clash = 0;
  for (uint64_t g = from; g < from + 400000; g++)
    if ((lfsr.at(g) & 0x3FFF) == taken) {
      clash = g;
      break;
    }
  if (!clash) env.fail("no LFSR sample repeats the port within 400,000 cycles");
  env.step(zero + clash - 3 - env.cycle());

  // The peer model keys sessions by address, so B's SYN is answered by
  // session 41 once A's entry is moved aside
  t.peer.session(40).config.port = 1;
  t.command(41, TMB_CMD_OPEN);
  EngineSegment syn_b = t.finish_open(41, b_setup);
  OpenDraw      draw  = IsnModel::draw(lfsr, clash + IsnModel::SAMPLE_SPACING, PORT_BASE);
  env.check(t.command_setup == zero + clash - 3, "CMD write did not start in the planned cycle");
  env.check(syn_b.segment.src_port != syn_a.segment.src_port, "second open reused the local port");
  env.check(syn_b.segment.src_port == draw.port && syn_b.segment.seq == draw.isn,
            "second open did not take the sample 64 cycles after the clash (port " +
                std::to_string(syn_b.segment.src_port) + ", model " + std::to_string(draw.port) +
                ")");
  if (time_wait) {
    unsigned state = t.state(40);
    env.check(state == TMB_TCP_TIME_WAIT,
              "session 40 left TIME_WAIT (state " + std::to_string(state) + ") before the check");
  }
  t.final_checks(false);
}

TB_TEST(tcp_open_port_collision) { port_collision(env, false); }
TB_TEST(tcp_open_port_collision_time_wait) { port_collision(env, true); }

}  // namespace tmb_tcp_tb
