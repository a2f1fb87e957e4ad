// =============================================================================
// main.cpp : tmb_host registers, APB, statistics and host FIFOs
// =============================================================================

#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Vtmb_host.h"
#include "tmb_regs.h"
#include "verilated.h"

// =============================================================================
// Session count of the build
// =============================================================================

// The reduced build defines TMB_BUILD_SESSIONS together with the TMB_SESSIONS
// define of the RTL. Without it the bench runs at the header's count.
#ifdef TMB_BUILD_SESSIONS
constexpr int kSessions = TMB_BUILD_SESSIONS;
#else
constexpr int kSessions = int(TMB_SESSIONS);
#endif

constexpr int width_of(int n) { return n <= 1 ? 0 : 1 + width_of((n + 1) / 2); }

constexpr int kSessionW = width_of(kSessions);
constexpr int kSessionMask = kSessions - 1;
constexpr int kLastSession = kSessions - 1;
constexpr bool kReduced = kSessions < int(TMB_SESSIONS);

// One table entry is written per cycle after reset
constexpr uint64_t kSweepCycles = uint64_t(kSessions);

static_assert((kSessions & kSessionMask) == 0 && kSessions >= 8 && kSessions <= int(TMB_SESSIONS),
              "session count must be a power of two from 8 to the header's count");

// Session a step uses in the full and in the reduced build
constexpr int pick(int full, int reduced) { return kReduced ? reduced : full; }

// =============================================================================
// Struct layouts of the ports, from the package declarations
// =============================================================================

namespace layout {

// tmb_htx_user_t: tag_mode[2], vid[12], svid[12], urgency[3]
constexpr int HTX_USER_URGENCY = 0;
constexpr int HTX_USER_SVID = 3;
constexpr int HTX_USER_VID = 15;
constexpr int HTX_USER_TAG_MODE = 27;

// tmb_txd_t: prio[10] (pcp[3], dei, dscp[6]), dscp_en, tag_mode[2], vid[12],
// svid[12], no_pause, spec, ctx[2], session[SESSION_W], len[11]
constexpr int TXD_LEN = 0;
constexpr int TXD_SESSION = 11;
constexpr int TXD_CTX = TXD_SESSION + kSessionW;
constexpr int TXD_SPEC = TXD_CTX + 2;
constexpr int TXD_NO_PAUSE = TXD_SPEC + 1;
constexpr int TXD_SVID = TXD_NO_PAUSE + 1;
constexpr int TXD_VID = TXD_SVID + 12;
constexpr int TXD_TAG_MODE = TXD_VID + 12;
constexpr int TXD_DSCP_EN = TXD_TAG_MODE + 2;
constexpr int TXD_PRIO = TXD_DSCP_EN + 1;

// tmb_txb_t: data[64], keep[8], first, last, spec, ctx[2], patch_en[4]
constexpr int TXB_PATCH_EN = 0;
constexpr int TXB_CTX = 4;
constexpr int TXB_SPEC = 6;
constexpr int TXB_LAST = 7;
constexpr int TXB_FIRST = 8;
constexpr int TXB_KEEP = 9;
constexpr int TXB_DATA = 17;

// tmb_rxb_t: data[64], keep[8], first, last, error
constexpr int RXB_ERROR = 0;
constexpr int RXB_LAST = 1;
constexpr int RXB_FIRST = 2;
constexpr int RXB_KEEP = 3;
constexpr int RXB_DATA = 11;

// tmb_tpl_req_t: write, space[2], session[SESSION_W], tpl[2], word[5],
// wdata[32]
constexpr int TPL_WDATA = 0;
constexpr int TPL_WORD = 32;
constexpr int TPL_TPL = 37;
constexpr int TPL_SESSION = 39;
constexpr int TPL_SPACE = TPL_SESSION + kSessionW;
constexpr int TPL_WRITE = TPL_SPACE + 2;
constexpr int TPL_SPACE_PAYLOAD = 0;
constexpr int TPL_SPACE_DESCRIPTOR = 1;

// tmb_sess_ev_t: session[SESSION_W], established, closed, reset_rcvd,
// timeout, keepalive
constexpr int EV_KEEPALIVE = 0;
constexpr int EV_TIMEOUT = 1;
constexpr int EV_RESET_RCVD = 2;
constexpr int EV_CLOSED = 3;
constexpr int EV_ESTABLISHED = 4;
constexpr int EV_SESSION = 5;

// tmb_mirror_t, 226 bits per session
constexpr int MIRROR_W = 226;
constexpr int M_TS_OFFSET = 0;
constexpr int M_TS_RECENT = 32;
constexpr int M_TS_OK = 64;
constexpr int M_PEER_MSS = 65;
constexpr int M_RING_CREDIT = 81;
constexpr int M_WIN_CREDIT = 94;
constexpr int M_SND_MAX = 126;
constexpr int M_SND_UNA = 158;
constexpr int M_LOCAL_PORT = 190;
constexpr int M_EPOCH = 206;
constexpr int M_STATE = 222;

// tmb_rx_mirror_t, 33 bits per session
constexpr int RXM_W = 33;
constexpr int RXM_FIN = 0;
constexpr int RXM_RCV_NXT = 1;

// tmb_sess_cfg_t, 128 bits per session; tmb_sess_cfg_wr_t adds
// session[SESSION_W] above it
constexpr int SCFG_W = 128;
constexpr int SCFG_WR_SESSION = 128;
constexpr int SC_URGENCY = 0;
constexpr int SC_WS_EN = 3;
constexpr int SC_TS_EN = 4;
constexpr int SC_SPEC_EN = 5;
constexpr int SC_SVID = 6;
constexpr int SC_VID = 18;
constexpr int SC_TAG_MODE = 30;
constexpr int SC_PEER_PORT = 32;
constexpr int SC_PEER_IP = 48;
constexpr int SC_PEER_MAC = 80;

// tmb_arp_lookup_t: session[SESSION_W], ip[32], tags[26]; tmb_arp_result_t:
// session[SESSION_W], result[2], entry[4]
constexpr int LOOKUP_SESSION = 58;
constexpr int LOOKUP_IP = 26;
constexpr int RESULT_SESSION = 6;

// tmb_glb_cfg_t in declaration order (most significant first)
struct Field {
  const char* name;
  int width;
};
const Field GLB_FIELDS[] = {
    {"local_mac", 48},    {"local_ip", 32},        {"port_base", 16},   {"pause_mode", 2},
    {"dscp_en", 1},       {"urgency", 80},         {"ctrl_urgency", 3}, {"retx_bucket", 48},
    {"ctrl_bucket", 48},  {"host_bucket", 48},     {"pause_quanta", 16}, {"xoff_mark", 13},
    {"xon_mark", 13},     {"mss", 16},             {"wscale", 4},       {"rcv_window", 16},
    {"tick_cycles", 16},  {"rto_init", 24},        {"rto_min", 24},     {"rto_max", 24},
    {"backoff_limit", 4}, {"delack_ticks", 24},    {"delack_segs", 4},  {"keepalive_ticks", 24},
    {"keepalive_probes", 4}, {"persist_ticks", 24}, {"time_wait_ticks", 24}, {"stale_cycles", 16},
    {"subnet_mask", 32},  {"gateway", 32},         {"arp_interval", 16}, {"arp_retries", 4},
    {"arp_lifetime", 24}, {"arp_refresh", 24}};

int glb_lsb(const std::string& name) {
  int total = 0;
  for (const auto& f : GLB_FIELDS) total += f.width;
  int msb_used = 0;
  for (const auto& f : GLB_FIELDS) {
    msb_used += f.width;
    if (name == f.name) return total - msb_used;
  }
  return -1;
}

}  // namespace layout

// =============================================================================
// Bit helpers
// =============================================================================

template <class W>
uint64_t wget(const W& w, int lsb, int width) {
  uint64_t v = 0;
  for (int i = 0; i < width; i++) {
    int b = lsb + i;
    if ((w[b / 32] >> (b % 32)) & 1u) v |= 1ull << i;
  }
  return v;
}

template <class W>
void wset(W& w, int lsb, int width, uint64_t v) {
  for (int i = 0; i < width; i++) {
    int b = lsb + i;
    uint32_t m = 1u << (b % 32);
    if (i < 64 && ((v >> i) & 1u))
      w[b / 32] |= m;
    else
      w[b / 32] &= ~m;
  }
}

static uint64_t qget(uint64_t v, int lsb, int width) {
  return (v >> lsb) & (width == 64 ? ~0ull : ((1ull << width) - 1));
}

static uint64_t qput(uint64_t v, int lsb, int width, uint64_t x) {
  uint64_t m = (width == 64 ? ~0ull : ((1ull << width) - 1)) << lsb;
  return (v & ~m) | ((x << lsb) & m);
}

// A port of up to 64 bits is a plain integer in the model and a wider one an
// array of words, so the session state vector is either, by build
template <class W>
void pset(W& w, int lsb, int width, uint64_t v) {
  if constexpr (std::is_integral_v<W>)
    w = W(qput(uint64_t(w), lsb, width, v));
  else
    wset(w, lsb, width, v);
}

// =============================================================================
// Testbench
// =============================================================================

struct Frame {
  std::vector<uint8_t> bytes;
  uint32_t user = 0;  // htx or hrx tuser
  bool error = false;
};

struct TplReq {
  bool write;
  int space;
  int session;
  int tpl;
  int word;
  uint32_t wdata;
};

class Tb {
 public:
  Vtmb_host* top;
  uint64_t cyc = 0;
  int errors = 0;
  int checks = 0;
  std::mt19937_64 rng{12345};

  // Host source (scheduler model)
  double host_ready_prob = 0.6;
  bool host_in_frame = false;
  bool host_offer_seen = false;
  Frame host_cur;
  uint64_t host_cur_desc = 0;

  // Urgency table and DSCP_EN as written, each entry packed as in tmb_urgency_t
  uint32_t urgency_entry[TMB_URGENCY_CLASSES] = {};
  bool dscp_en = (TMB_CTRL_RESET & TMB_CTRL_DSCP_EN_MASK) != 0;

  static uint32_t urgency_pack(uint32_t reg) {
    return ((reg & TMB_URGENCY_PCP_MASK) >> TMB_URGENCY_PCP_SHIFT) << 7 |
           ((reg & TMB_URGENCY_DEI_MASK) >> TMB_URGENCY_DEI_SHIFT) << 6 |
           ((reg & TMB_URGENCY_DSCP_MASK) >> TMB_URGENCY_DSCP_SHIFT);
  }
  int host_cur_beats = 0;
  std::deque<Frame> host_expect;
  int host_frames_ok = 0;
  std::array<int, 2> host_dscp_en_checks{};  // descriptors checked, by expected DSCP_EN
  uint64_t host_offer_cycle = 0;

  // htx driver
  std::deque<Frame> htx_queue;
  size_t htx_pos = 0;
  double htx_valid_prob = 0.8;
  bool htx_driving = false;
  bool htx_frame_done_pending = false;
  uint64_t htx_last_accept_cycle = 0;
  int htx_beats_accepted = 0;

  // raw rx driver and hrx sink
  std::deque<Frame> rx_queue;
  size_t rx_pos = 0;
  double rx_valid_prob = 0.9;
  double hrx_ready_prob = 0.8;
  Frame hrx_cur;
  std::deque<Frame> hrx_received;

  // Template responder
  bool tpl_pending = false;
  int tpl_countdown = 0;
  int tpl_delay = 3;
  TplReq tpl_last{};
  int tpl_requests = 0;
  uint32_t tpl_rdata = 0;
  bool tpl_error = false;

  // Command responder
  int cmd_delay = 0;
  int cmd_wait = 0;
  int cmd_count = 0;
  uint8_t cmd_last = 0;

  // Statistics pulses
  uint64_t stat_pulse_mask = 0;
  uint64_t stat_pulse_left = 0;
  int stat_out_tx_drop = 0;
  int stat_out_rx_drop = 0;
  int stat_out_other = 0;

  // Session events
  std::deque<uint32_t> ev_queue;

  // ARP resolver model: takes lookups when ready, answers each with the
  // result set by the test, and drives entry events and MACs
  bool arp_ready = true;
  int lookups = 0;
  uint64_t lookup_last = 0;
  uint32_t arp_result_next = 0;  // result and entry, bits 5:0 of tmb_arp_result_t
  std::deque<std::pair<uint64_t, uint32_t>> arp_results;  // cycle, result
  std::deque<uint32_t> arp_events;                        // kind and entry
  std::vector<std::pair<uint64_t, int>> scfg_log;          // cycle, session
  std::vector<std::pair<uint64_t, uint8_t>> cmd_log;       // cycle, command

  // Owners of the mirrored tables (tmb_tcp_state and tmb_tcp_rx) with their
  // registered read ports, and a copy of the session configuration kept from
  // the write-back as every consumer keeps it
  std::array<std::array<uint32_t, 8>, kSessions> mir_tab{};
  std::array<uint64_t, kSessions> rxm_tab{};
  std::array<std::array<uint32_t, 4>, kSessions> scfg_copy{};
  int scfg_writes = 0;

  // Actions run at the start of a given cycle
  std::deque<std::pair<uint64_t, std::function<void()>>> at_cycle;

  // Cycle count at the last release of reset; cycle 1 after reset runs with
  // cyc equal to it
  uint64_t release_cyc = 0;
  bool released = false;

  // LFSR drive
  uint64_t lfsr_value(uint64_t c) const { return 0x9E3779B97F4A7C15ull * (c + 1) ^ (c << 7); }

  explicit Tb(Vtmb_host* t) : top(t) {}

  void check(bool ok, const std::string& what) {
    checks++;
    if (!ok) {
      errors++;
      if (errors < 40) std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cyc, what.c_str());
    }
  }

  // -------------------------------------------------------------------------
  // One clock cycle: drive agents, settle, sample, rising edge
  // -------------------------------------------------------------------------
  void cycle() {
    std::uniform_real_distribution<double> u(0.0, 1.0);

    while (!at_cycle.empty() && at_cycle.front().first <= cyc) {
      at_cycle.front().second();
      at_cycle.pop_front();
    }

    // Host source ready: random until beat 0 transfers, then held high
    top->host_ready = host_in_frame ? 1 : (u(rng) < host_ready_prob);

    // hrx sink
    top->hrx_tready = u(rng) < hrx_ready_prob;

    // Template response
    top->tpl_rsp_valid = 0;
    top->tpl_rsp = 0;
    if (tpl_pending) {
      if (tpl_countdown == 0) {
        top->tpl_rsp_valid = 1;
        top->tpl_rsp = (uint64_t(tpl_error) << 32) | tpl_rdata;
      } else {
        tpl_countdown--;
      }
    }

    // Command ready
    top->cmd_ready = 0;
    if (top->cmd_valid) top->cmd_ready = (cmd_wait >= cmd_delay);

    // LFSR
    top->lfsr_state = lfsr_value(cyc);

    // Statistics pulses
    top->stat_ev = 0;
    if (stat_pulse_left > 0) {
      top->stat_ev = stat_pulse_mask;
      stat_pulse_left--;
    }

    // Session events
    top->sess_ev_valid = 0;
    top->sess_ev = 0;
    if (!ev_queue.empty()) {
      top->sess_ev_valid = 1;
      top->sess_ev = ev_queue.front();
      ev_queue.pop_front();
    }

    drive_htx(u(rng) < htx_valid_prob);
    drive_raw_rx(u(rng) < rx_valid_prob);

    // ARP resolver model
    top->arp_lookup_ready = arp_ready;
    top->arp_result_valid = 0;
    if (!arp_results.empty() && arp_results.front().first <= cyc) {
      top->arp_result_valid = 1;
      top->arp_result = arp_results.front().second;
      arp_results.pop_front();
    }
    top->arp_event_valid = 0;
    if (!arp_events.empty()) {
      top->arp_event_valid = 1;
      top->arp_event = arp_events.front();
      arp_events.pop_front();
    }

    top->clk = 0;
    top->eval();

    // Reset sweep: no APB completion, write-back or command until the table
    // is ready, which is exactly cycle kSweepCycles + 1
    if (released && cyc - release_cyc <= kSweepCycles) {
      uint64_t after = cyc - release_cyc + 1;
      bool want = after > kSweepCycles;
      check(bool(top->tables_ready) == want,
            "tables_ready " + std::to_string(int(top->tables_ready)) + " in cycle " + std::to_string(after) +
                " after reset");
      if (!top->tables_ready) {
        check(!top->pready && !top->scfg_wr_valid && !top->cmd_valid && !top->tpl_req_valid &&
                  !top->arp_lookup_valid,
              "register access during the reset sweep, cycle " + std::to_string(after));
      }
    }

    if (top->arp_lookup_valid && top->arp_lookup_ready) {
      lookups++;
      lookup_last = top->arp_lookup;
      uint32_t session = uint32_t(qget(lookup_last, layout::LOOKUP_SESSION, kSessionW));
      arp_results.push_back({cyc + 2, (session << layout::RESULT_SESSION) | arp_result_next});
    }
    if (top->scfg_wr_valid)
      scfg_log.push_back({cyc, int(wget(top->scfg_wr, layout::SCFG_WR_SESSION, kSessionW))});
    if (top->cmd_valid && top->cmd_ready) cmd_log.push_back({cyc, uint8_t(top->cmd)});

    sample();

    // Read ports and the configuration copy load on the edge
    std::array<uint32_t, 8> mir_next = mir_tab[top->mir_rd_session & kSessionMask];
    uint64_t rxm_next = rxm_tab[top->rxm_rd_session & kSessionMask];
    bool scfg_load = top->scfg_wr_valid;
    int scfg_session = int(wget(top->scfg_wr, layout::SCFG_WR_SESSION, kSessionW));
    std::array<uint32_t, 4> scfg_rec{};
    for (int w = 0; w < 4; w++) scfg_rec[w] = top->scfg_wr[w];

    top->clk = 1;
    top->eval();
    cyc++;

    for (int w = 0; w < 8; w++) top->mir_rd[w] = mir_next[w];
    top->rxm_rd = rxm_next;
    if (scfg_load) {
      scfg_copy[scfg_session] = scfg_rec;
      scfg_writes++;
    }
  }

  void cycles(int n) {
    for (int i = 0; i < n; i++) cycle();
  }

  // -------------------------------------------------------------------------
  // Input drivers
  // -------------------------------------------------------------------------
  void drive_htx(bool want) {
    // Hold the beat while it waits for tready
    if (htx_driving) return;
    top->htx_tvalid = 0;
    if (htx_queue.empty() || !want) return;
    const Frame& f = htx_queue.front();
    size_t n = f.bytes.size();
    uint64_t data = 0;
    uint8_t keep = 0;
    for (int i = 0; i < 8; i++) {
      size_t b = htx_pos + i;
      if (b < n) {
        data |= uint64_t(f.bytes[b]) << (8 * i);
        keep |= uint8_t(1u << i);
      } else {
        // Lanes outside tkeep carry junk that must not reach the wire
        data |= uint64_t(0xA5) << (8 * i);
      }
    }
    top->htx_tvalid = 1;
    top->htx_tdata = data;
    top->htx_tkeep = keep;
    top->htx_tlast = (htx_pos + 8 >= n);
    top->htx_tuser = f.user;
    htx_driving = true;
  }

  void drive_raw_rx(bool want) {
    top->raw_rx_valid = 0;
    if (rx_queue.empty() || !want) return;
    const Frame& f = rx_queue.front();
    size_t n = f.bytes.size();
    uint64_t data = 0;
    uint8_t keep = 0;
    for (int i = 0; i < 8; i++) {
      size_t b = rx_pos + i;
      if (b < n) {
        data |= uint64_t(f.bytes[b]) << (8 * i);
        keep |= uint8_t(1u << i);
      }
    }
    bool last = rx_pos + 8 >= n;
    wset(top->raw_rx_beat, layout::RXB_DATA, 64, data);
    wset(top->raw_rx_beat, layout::RXB_KEEP, 8, keep);
    wset(top->raw_rx_beat, layout::RXB_FIRST, 1, rx_pos == 0);
    wset(top->raw_rx_beat, layout::RXB_LAST, 1, last);
    wset(top->raw_rx_beat, layout::RXB_ERROR, 1, last && f.error);
    top->raw_rx_user = last ? f.user : 0x7;
    top->raw_rx_valid = 1;
    rx_pos += 8;
    if (last) {
      rx_queue.pop_front();
      rx_pos = 0;
    }
  }

  // -------------------------------------------------------------------------
  // Monitors
  // -------------------------------------------------------------------------
  void sample() {
    // APB slave rules
    if (top->pready) check(top->psel && top->penable, "pready outside an access phase");
    if (top->pslverr) check(top->pready, "pslverr without pready");

    // htx handshake
    if (top->htx_tvalid && top->htx_tready) {
      htx_beats_accepted++;
      htx_last_accept_cycle = cyc;
      htx_pos += 8;
      if (top->htx_tlast) {
        htx_queue.pop_front();
        htx_pos = 0;
      }
      htx_driving = false;
    }

    // Host source
    if (host_in_frame) check(top->host_valid, "host source gap inside a frame");
    if (top->host_valid && top->host_ready) {
      uint64_t b0 = wget(top->host_beat, layout::TXB_DATA, 64);
      int keep = int(wget(top->host_beat, layout::TXB_KEEP, 8));
      bool first = wget(top->host_beat, layout::TXB_FIRST, 1);
      bool last = wget(top->host_beat, layout::TXB_LAST, 1);
      check(wget(top->host_beat, layout::TXB_SPEC, 1) == 0, "host beat marked spec");
      check(wget(top->host_beat, layout::TXB_PATCH_EN, 4) == 0, "host beat with patch");
      if (first) {
        check(!host_in_frame, "first beat inside a frame");
        host_in_frame = true;
        host_cur = Frame();
        host_cur_desc = top->host_desc;
        host_cur_beats = 0;
      } else {
        check(host_in_frame, "beat outside a frame");
      }
      for (int i = 0; i < 8; i++) {
        if ((keep >> i) & 1) host_cur.bytes.push_back(uint8_t(b0 >> (8 * i)));
      }
      if (!last) check(keep == 0xFF, "partial keep before last");
      host_cur_beats++;
      if (last) {
        host_in_frame = false;
        finish_host_frame();
      }
    }

    // hrx sink
    if (top->hrx_tvalid && top->hrx_tready) {
      uint64_t d = top->hrx_tdata;
      int keep = top->hrx_tkeep;
      if (hrx_cur.bytes.empty()) hrx_cur.user = top->hrx_tuser;
      check(hrx_cur.user == top->hrx_tuser, "hrx_tuser changed inside a frame");
      for (int i = 0; i < 8; i++)
        if ((keep >> i) & 1) hrx_cur.bytes.push_back(uint8_t(d >> (8 * i)));
      if (!top->hrx_tlast) check(keep == 0xFF, "hrx partial keep before last");
      if (top->hrx_tlast) {
        hrx_received.push_back(hrx_cur);
        hrx_cur = Frame();
      }
    }

    // Template requests
    if (top->tpl_req_valid) {
      check(!tpl_pending, "template request while one is outstanding");
      uint64_t r = top->tpl_req;
      tpl_last.write = qget(r, layout::TPL_WRITE, 1);
      tpl_last.space = int(qget(r, layout::TPL_SPACE, 2));
      tpl_last.session = int(qget(r, layout::TPL_SESSION, kSessionW));
      tpl_last.tpl = int(qget(r, layout::TPL_TPL, 2));
      tpl_last.word = int(qget(r, layout::TPL_WORD, 5));
      tpl_last.wdata = uint32_t(qget(r, layout::TPL_WDATA, 32));
      tpl_pending = true;
      tpl_countdown = tpl_delay;
      tpl_requests++;
    } else if (top->tpl_rsp_valid) {
      tpl_pending = false;
    }

    // Commands
    if (top->cmd_valid) {
      if (top->cmd_ready) {
        cmd_count++;
        cmd_last = top->cmd;
        cmd_wait = 0;
      } else {
        cmd_wait++;
      }
    }

    // Own statistics pulses
    uint64_t so = top->stat_out;
    if ((so >> TMB_STAT_HOST_TX_DROP) & 1) stat_out_tx_drop++;
    if ((so >> TMB_STAT_RX_HOST_DROP) & 1) stat_out_rx_drop++;
    if (so & ~((1ull << TMB_STAT_HOST_TX_DROP) | (1ull << TMB_STAT_RX_HOST_DROP))) stat_out_other++;
  }

  void finish_host_frame() {
    if (host_expect.empty()) {
      check(false, "host frame with none expected");
      return;
    }
    Frame exp = host_expect.front();
    host_expect.pop_front();
    size_t len = exp.bytes.size() < 60 ? 60 : exp.bytes.size();
    std::vector<uint8_t> want = exp.bytes;
    want.resize(len, 0);
    uint64_t d = host_cur_desc;
    check(qget(d, layout::TXD_LEN, 11) == len, "host desc.len " + std::to_string(qget(d, 0, 11)) +
                                                    " want " + std::to_string(len));
    check(qget(d, layout::TXD_PRIO, 10) ==
              urgency_entry[qget(exp.user, layout::HTX_USER_URGENCY, 3)],
          "host desc.prio");
    check(qget(d, layout::TXD_DSCP_EN, 1) == uint64_t(dscp_en), "host desc.dscp_en");
    host_dscp_en_checks[dscp_en]++;
    check(qget(d, layout::TXD_VID, 12) == qget(exp.user, layout::HTX_USER_VID, 12), "host desc.vid");
    check(qget(d, layout::TXD_SVID, 12) == qget(exp.user, layout::HTX_USER_SVID, 12), "host desc.svid");
    uint64_t tm = qget(exp.user, layout::HTX_USER_TAG_MODE, 2);
    check(qget(d, layout::TXD_TAG_MODE, 2) == (tm == 3 ? 0 : tm), "host desc.tag_mode");
    check(qget(d, layout::TXD_SPEC, 1) == 0 && qget(d, layout::TXD_NO_PAUSE, 1) == 0,
          "host desc spec or no_pause");
    check(host_cur.bytes == want, "host frame bytes differ (len " + std::to_string(len) + ")");
    check(host_cur_beats == int((len + 7) / 8), "host frame beat count");
    host_frames_ok++;
  }

  // -------------------------------------------------------------------------
  // APB master
  // -------------------------------------------------------------------------
  struct ApbResult {
    uint32_t rdata;
    bool error;
    int waits;
    uint64_t setup;  // cycle of the setup phase
    uint64_t done;   // cycle with pready high
  };

  ApbResult apb(bool write, uint32_t addr, uint32_t wdata = 0) {
    ApbResult r{0, false, 0, cyc, 0};
    top->psel = 1;
    top->penable = 0;
    top->pwrite = write;
    top->paddr = addr;
    top->pwdata = write ? wdata : 0xDEADBEEF;
    top->clk = 0;
    top->eval();
    check(!top->pready, "pready in the setup cycle");
    cycle();
    top->penable = 1;
    for (int guard = 0; guard < 2000; guard++) {
      top->clk = 0;
      top->eval();
      if (top->pready) {
        r.rdata = top->prdata;
        r.error = top->pslverr;
        r.done = cyc;
        if (write && !r.error && addr >= TMB_REG_URGENCY(0) &&
            addr < TMB_REG_URGENCY(TMB_URGENCY_CLASSES) && (addr & 3u) == 0) {
          urgency_entry[(addr - TMB_REG_URGENCY(0)) / 4u] = urgency_pack(wdata);
        }
        if (write && !r.error && addr == TMB_REG_CTRL) dscp_en = (wdata & TMB_CTRL_DSCP_EN_MASK) != 0;
        cycle();
        top->psel = 0;
        top->penable = 0;
        return r;
      }
      r.waits++;
      cycle();
    }
    check(false, "APB transfer never completed");
    top->psel = 0;
    top->penable = 0;
    return r;
  }

  uint32_t rd(uint32_t addr, bool expect_error = false) {
    ApbResult r = apb(false, addr);
    char buf[96];
    std::snprintf(buf, sizeof buf, "read 0x%04x pslverr %d", addr, r.error);
    check(r.error == expect_error, buf);
    return r.rdata;
  }

  void wr(uint32_t addr, uint32_t data, bool expect_error = false) {
    ApbResult r = apb(true, addr, data);
    char buf[96];
    std::snprintf(buf, sizeof buf, "write 0x%04x pslverr %d", addr, r.error);
    check(r.error == expect_error, buf);
  }

  void expect_rd(uint32_t addr, uint32_t want, const char* what) {
    uint32_t got = rd(addr);
    char buf[160];
    std::snprintf(buf, sizeof buf, "%s at 0x%04x: read 0x%08x want 0x%08x", what, addr, got, want);
    check(got == want, buf);
  }

  // -------------------------------------------------------------------------
  // Reset
  // -------------------------------------------------------------------------
  // Reset for n cycles. With sweep set, the cycles of the reset sweep run
  // idle as well, so the next access has its setup cycle in the first cycle
  // the tables are ready.
  void reset(int n, bool sweep = true) {
    // Asynchronous assertion between edges, from a high level so that the
    // model sees the falling edge also at power-up
    top->rst_n = 1;
    top->clk = 0;
    top->eval();
    top->rst_n = 0;
    top->clk = 0;
    top->eval();
    for (unsigned c = 0; c < TMB_URGENCY_CLASSES; c++) {
      urgency_entry[c] = urgency_pack(TMB_URGENCY_RESET(c));
    }
    dscp_en = (TMB_CTRL_RESET & TMB_CTRL_DSCP_EN_MASK) != 0;
    for (int i = 0; i < n; i++) {
      top->psel = (i & 1);
      top->penable = (i & 1);
      top->clk = 0;
      top->eval();
      check(!top->pready, "pready in reset");
      check(!top->htx_tready, "htx_tready in reset");
      check(!top->hrx_tvalid, "hrx_tvalid in reset");
      check(!top->host_valid, "host_valid in reset");
      check(!top->tpl_req_valid, "tpl_req_valid in reset");
      check(!top->cmd_valid, "cmd_valid in reset");
      top->clk = 1;
      top->eval();
      cyc++;
    }
    top->psel = 0;
    top->penable = 0;
    top->htx_tvalid = 0;
    top->raw_rx_valid = 0;
    // Agents restart with the block
    host_in_frame = false;
    host_expect.clear();
    htx_queue.clear();
    htx_pos = 0;
    htx_driving = false;
    rx_queue.clear();
    rx_pos = 0;
    hrx_cur = Frame();
    hrx_received.clear();
    tpl_pending = false;
    ev_queue.clear();
    stat_pulse_left = 0;
    for (auto& c : scfg_copy) {
      c = {};
      wset(c, layout::SC_SPEC_EN, 1, 1);
      wset(c, layout::SC_TS_EN, 1, 1);
      wset(c, layout::SC_WS_EN, 1, 1);
    }
    // Release on the clock edge, as the reset synchronizer does
    top->clk = 0;
    top->eval();
    top->rst_n = 1;
    top->clk = 0;
    top->eval();
    release_cyc = cyc;
    released = true;
    if (sweep) cycles(int(kSweepCycles));
  }

  void set_mirror(int s, int lsb, int width, uint64_t v) {
    wset(mir_tab[s], lsb, width, v);
    pset(top->sess_state, s * 4, 4, wget(mir_tab[s], layout::M_STATE, 4));
  }
  void set_rx_mirror(int s, int lsb, int width, uint64_t v) { rxm_tab[s] = qput(rxm_tab[s], lsb, width, v); }
  uint64_t sess_cfg(int s, int lsb, int width) { return wget(scfg_copy[s], lsb, width); }
  uint64_t glb(const char* name, int off, int width) {
    return wget(top->glb_cfg, layout::glb_lsb(name) + off, width);
  }
};

// =============================================================================
// Global register table, from the register header
// =============================================================================

enum Access { RW, RO, RC, W1C };

struct GlbReg {
  const char* name;
  uint32_t addr;
  uint32_t reset;
  uint32_t wmask;
  Access access;
};

static std::vector<GlbReg> global_registers() {
  std::vector<GlbReg> v = {
      {"ID", TMB_REG_ID, TMB_ID_RESET, TMB_ID_WMASK, RO},
      {"CTRL", TMB_REG_CTRL, TMB_CTRL_RESET, TMB_CTRL_WMASK, RW},
      {"LOCAL_MAC_LO", TMB_REG_LOCAL_MAC_LO, TMB_LOCAL_MAC_LO_RESET, TMB_LOCAL_MAC_LO_WMASK, RW},
      {"LOCAL_MAC_HI", TMB_REG_LOCAL_MAC_HI, TMB_LOCAL_MAC_HI_RESET, TMB_LOCAL_MAC_HI_WMASK, RW},
      {"LOCAL_IP", TMB_REG_LOCAL_IP, TMB_LOCAL_IP_RESET, TMB_LOCAL_IP_WMASK, RW},
      {"PORT_BASE", TMB_REG_PORT_BASE, TMB_PORT_BASE_RESET, TMB_PORT_BASE_WMASK, RW},
      {"MSS", TMB_REG_MSS, TMB_MSS_RESET, TMB_MSS_WMASK, RW},
      {"RCV_WINDOW", TMB_REG_RCV_WINDOW, TMB_RCV_WINDOW_RESET, TMB_RCV_WINDOW_WMASK, RW},
      {"TICK", TMB_REG_TICK, TMB_TICK_RESET, TMB_TICK_WMASK, RW},
      {"RTO_INIT", TMB_REG_RTO_INIT, TMB_RTO_INIT_RESET, TMB_RTO_INIT_WMASK, RW},
      {"RTO_MIN", TMB_REG_RTO_MIN, TMB_RTO_MIN_RESET, TMB_RTO_MIN_WMASK, RW},
      {"RTO_MAX", TMB_REG_RTO_MAX, TMB_RTO_MAX_RESET, TMB_RTO_MAX_WMASK, RW},
      {"DELACK", TMB_REG_DELACK, TMB_DELACK_RESET, TMB_DELACK_WMASK, RW},
      {"KEEPALIVE", TMB_REG_KEEPALIVE, TMB_KEEPALIVE_RESET, TMB_KEEPALIVE_WMASK, RW},
      {"PERSIST", TMB_REG_PERSIST, TMB_PERSIST_RESET, TMB_PERSIST_WMASK, RW},
      {"TIME_WAIT", TMB_REG_TIME_WAIT, TMB_TIME_WAIT_RESET, TMB_TIME_WAIT_WMASK, RW},
      {"STALE", TMB_REG_STALE, TMB_STALE_RESET, TMB_STALE_WMASK, RW},
      {"PAUSE", TMB_REG_PAUSE, TMB_PAUSE_RESET, TMB_PAUSE_WMASK, RW},
      {"PAUSE_MARKS", TMB_REG_PAUSE_MARKS, TMB_PAUSE_MARKS_RESET, TMB_PAUSE_MARKS_WMASK, RW},
      {"IRQ_STATUS", TMB_REG_IRQ_STATUS, TMB_IRQ_STATUS_RESET, TMB_IRQ_STATUS_WMASK, W1C},
      {"IRQ_ENABLE", TMB_REG_IRQ_ENABLE, TMB_IRQ_ENABLE_RESET, TMB_IRQ_ENABLE_WMASK, RW},
      {"SESS_EVENT", TMB_REG_SESS_EVENT, TMB_SESS_EVENT_RESET, TMB_SESS_EVENT_WMASK, RC},
      {"LFSR_HI", TMB_REG_LFSR_HI, TMB_LFSR_HI_RESET, TMB_LFSR_HI_WMASK, RO},
      {"SUBNET_MASK", TMB_REG_SUBNET_MASK, TMB_SUBNET_MASK_RESET, TMB_SUBNET_MASK_WMASK, RW},
      {"GATEWAY", TMB_REG_GATEWAY, TMB_GATEWAY_RESET, TMB_GATEWAY_WMASK, RW},
      {"ARP_RETRY", TMB_REG_ARP_RETRY, TMB_ARP_RETRY_RESET, TMB_ARP_RETRY_WMASK, RW},
      {"ARP_LIFETIME", TMB_REG_ARP_LIFETIME, TMB_ARP_LIFETIME_RESET, TMB_ARP_LIFETIME_WMASK, RW},
      {"ARP_REFRESH", TMB_REG_ARP_REFRESH, TMB_ARP_REFRESH_RESET, TMB_ARP_REFRESH_WMASK, RW},
  };
  for (unsigned c = 0; c < TMB_URGENCY_CLASSES; c++)
    v.push_back({"URGENCY", TMB_REG_URGENCY(c), TMB_URGENCY_RESET(c), TMB_URGENCY_WMASK, RW});
  for (unsigned b = 0; b < TMB_BUCKETS; b++) {
    v.push_back({"BUCKET_RATE", TMB_REG_BUCKET_RATE(b), TMB_BUCKET_RATE_RESET, TMB_BUCKET_RATE_WMASK, RW});
    v.push_back(
        {"BUCKET_BURST", TMB_REG_BUCKET_BURST(b), TMB_BUCKET_BURST_RESET, TMB_BUCKET_BURST_WMASK, RW});
  }
  return v;
}

// Mapping of register fields to tmb_glb_cfg_t fields
struct GlbMap {
  uint32_t addr;
  int reg_lsb;
  int width;
  const char* field;
  int field_off;
};

static std::vector<GlbMap> global_mapping() {
  std::vector<GlbMap> v = {
      {TMB_REG_CTRL, TMB_CTRL_DSCP_EN_SHIFT, 1, "dscp_en", 0},
      {TMB_REG_CTRL, TMB_CTRL_CTRL_URGENCY_SHIFT, 3, "ctrl_urgency", 0},
      {TMB_REG_LOCAL_MAC_LO, 0, 32, "local_mac", 0},
      {TMB_REG_LOCAL_MAC_HI, 0, 16, "local_mac", 32},
      {TMB_REG_LOCAL_IP, 0, 32, "local_ip", 0},
      {TMB_REG_PORT_BASE, 0, 16, "port_base", 0},
      {TMB_REG_MSS, TMB_MSS_MSS_SHIFT, 16, "mss", 0},
      {TMB_REG_MSS, TMB_MSS_WSCALE_SHIFT, 4, "wscale", 0},
      {TMB_REG_RCV_WINDOW, 0, 16, "rcv_window", 0},
      {TMB_REG_TICK, 0, 16, "tick_cycles", 0},
      {TMB_REG_RTO_INIT, 0, 24, "rto_init", 0},
      {TMB_REG_RTO_MIN, 0, 24, "rto_min", 0},
      {TMB_REG_RTO_MAX, 0, 24, "rto_max", 0},
      {TMB_REG_RTO_MAX, TMB_RTO_MAX_BACKOFF_LIMIT_SHIFT, 4, "backoff_limit", 0},
      {TMB_REG_DELACK, 0, 24, "delack_ticks", 0},
      {TMB_REG_DELACK, TMB_DELACK_SEGS_SHIFT, 4, "delack_segs", 0},
      {TMB_REG_KEEPALIVE, 0, 24, "keepalive_ticks", 0},
      {TMB_REG_KEEPALIVE, TMB_KEEPALIVE_PROBES_SHIFT, 4, "keepalive_probes", 0},
      {TMB_REG_PERSIST, 0, 24, "persist_ticks", 0},
      {TMB_REG_TIME_WAIT, 0, 24, "time_wait_ticks", 0},
      {TMB_REG_STALE, 0, 16, "stale_cycles", 0},
      {TMB_REG_PAUSE, 0, 16, "pause_quanta", 0},
      {TMB_REG_PAUSE_MARKS, TMB_PAUSE_MARKS_XOFF_SHIFT, 13, "xoff_mark", 0},
      {TMB_REG_PAUSE_MARKS, TMB_PAUSE_MARKS_XON_SHIFT, 13, "xon_mark", 0},
      {TMB_REG_SUBNET_MASK, 0, 32, "subnet_mask", 0},
      {TMB_REG_GATEWAY, 0, 32, "gateway", 0},
      {TMB_REG_ARP_RETRY, TMB_ARP_RETRY_INTERVAL_SHIFT, 16, "arp_interval", 0},
      {TMB_REG_ARP_RETRY, TMB_ARP_RETRY_COUNT_SHIFT, 4, "arp_retries", 0},
      {TMB_REG_ARP_LIFETIME, 0, 24, "arp_lifetime", 0},
      {TMB_REG_ARP_REFRESH, 0, 24, "arp_refresh", 0},
  };
  // urgency[c] element: pcp[9:7], dei[6], dscp[5:0]
  for (unsigned c = 0; c < TMB_URGENCY_CLASSES; c++) {
    v.push_back({TMB_REG_URGENCY(c), TMB_URGENCY_PCP_SHIFT, 3, "urgency", int(10 * c + 7)});
    v.push_back({TMB_REG_URGENCY(c), TMB_URGENCY_DEI_SHIFT, 1, "urgency", int(10 * c + 6)});
    v.push_back({TMB_REG_URGENCY(c), TMB_URGENCY_DSCP_SHIFT, 6, "urgency", int(10 * c)});
  }
  const char* buckets[3] = {"retx_bucket", "ctrl_bucket", "host_bucket"};
  for (unsigned b = 0; b < TMB_BUCKETS; b++) {
    v.push_back({TMB_REG_BUCKET_RATE(b), 0, 32, buckets[b], 16});
    v.push_back({TMB_REG_BUCKET_BURST(b), 0, 16, buckets[b], 0});
  }
  return v;
}

// =============================================================================
// Tests
// =============================================================================

static void test_first_access_after_sweep(Tb& tb) {
  // An access whose setup cycle is the first cycle after the reset sweep
  Tb::ApbResult r = tb.apb(false, TMB_REG_ID);
  tb.check(r.setup == tb.release_cyc + kSweepCycles, "ID read not set up in the first cycle after the sweep");
  tb.check(!r.error && r.rdata == TMB_ID_VALUE, "ID read in the first cycle after the sweep");
  tb.check(r.waits == 1, "global register read without exactly one wait state");
}

static void test_global_registers(Tb& tb) {
  auto regs = global_registers();
  for (const auto& g : regs) tb.expect_rd(g.addr, g.reset, g.name);

  for (const auto& g : regs) {
    switch (g.access) {
      case RW: {
        tb.wr(g.addr, 0xFFFFFFFFu);
        tb.expect_rd(g.addr, g.wmask, "writable mask");
        tb.wr(g.addr, 0);
        tb.expect_rd(g.addr, 0, "write zero");
        uint32_t pat = 0x5A3C96E1u & g.wmask;
        tb.wr(g.addr, pat);
        tb.expect_rd(g.addr, pat, "pattern");
        tb.wr(g.addr, g.reset);
        tb.expect_rd(g.addr, g.reset, "restore");
        break;
      }
      case RO:
      case RC:
        tb.wr(g.addr, 0xFFFFFFFFu, true);
        tb.expect_rd(g.addr, g.reset, "read-only after write");
        break;
      case W1C:
        tb.wr(g.addr, 0xFFFFFFFFu);
        tb.expect_rd(g.addr, g.reset, "W1C with nothing set");
        break;
    }
  }

  // LFSR_LO is RC too
  tb.wr(TMB_REG_LFSR_LO, 1, true);

  // Reset values reach the configuration outputs
  tb.check(tb.glb("tick_cycles", 0, 16) == 3906, "glb_cfg.tick_cycles reset");
  tb.check(tb.glb("mss", 0, 16) == 1460, "glb_cfg.mss reset");
  tb.check(tb.glb("wscale", 0, 4) == 7, "glb_cfg.wscale reset");
  tb.check(tb.glb("rcv_window", 0, 16) == 0xFFFF, "glb_cfg.rcv_window reset");
  tb.check(tb.glb("delack_segs", 0, 4) == 2, "glb_cfg.delack_segs reset");
  tb.check(tb.glb("stale_cycles", 0, 16) == 0, "glb_cfg.stale_cycles reset");
  tb.check(tb.glb("pause_mode", 0, 2) == TMB_PAUSE_OFF, "glb_cfg.pause_mode reset");
  for (unsigned c = 0; c < 8; c++) {
    tb.check(tb.glb("urgency", 10 * c + 7, 3) == c, "glb_cfg.urgency pcp reset");
    tb.check(tb.glb("urgency", 10 * c, 6) == 0, "glb_cfg.urgency dscp reset");
  }

  // Every register field lands in its configuration field
  std::uniform_int_distribution<uint32_t> u32;
  for (const auto& m : global_mapping()) {
    uint32_t mask = (m.width == 32) ? 0xFFFFFFFFu : ((1u << m.width) - 1);
    uint32_t val = (u32(tb.rng) & mask) | 1u;
    uint32_t old = tb.rd(m.addr);
    uint32_t nw = (old & ~(mask << m.reg_lsb)) | (val << m.reg_lsb);
    tb.wr(m.addr, nw);
    tb.cycle();
    char buf[128];
    std::snprintf(buf, sizeof buf, "glb_cfg.%s[%d +: %d] from 0x%04x", m.field, m.field_off, m.width,
                  m.addr);
    tb.check(tb.glb(m.field, m.field_off, m.width) == val, buf);
    tb.wr(m.addr, old);
  }

  // Pause mode values, 3 acts as off
  const uint32_t modes[4] = {TMB_PAUSE_X, TMB_PAUSE_PFC, 3, TMB_PAUSE_OFF};
  const uint32_t effect[4] = {TMB_PAUSE_X, TMB_PAUSE_PFC, TMB_PAUSE_OFF, TMB_PAUSE_OFF};
  for (int i = 0; i < 4; i++) {
    tb.wr(TMB_REG_CTRL, modes[i] << TMB_CTRL_PAUSE_MODE_SHIFT);
    tb.cycle();
    tb.check(tb.glb("pause_mode", 0, 2) == effect[i], "glb_cfg.pause_mode value");
    tb.expect_rd(TMB_REG_CTRL, modes[i], "CTRL pause mode read back");
  }
  tb.wr(TMB_REG_CTRL, TMB_CTRL_RESET);
}

static void test_unmapped(Tb& tb) {
  const uint32_t addrs[] = {0x004C, 0x005C, 0x0098, 0x009C, 0x00A8, 0x00FC, 0x01FC,
                            TMB_STAT_LO(TMB_STAT_N), TMB_STAT_HI(TMB_STAT_N), 0x03FC, 0x0400,
                            0x0FFC, 0x2000, 0x3FFC, TMB_SESS_BASE(0) + 0x30,
                            TMB_SESS_BASE(kLastSession) + 0x3C, 0x0001, 0x0006, 0x1003, 0x0202};
  for (uint32_t a : addrs) {
    uint32_t got = tb.rd(a, true);
    tb.check(got == 0, "unmapped read returns 0");
    tb.wr(a, 0xFFFFFFFFu, true);
  }

  // A build with fewer sessions than the address map has no blocks for the
  // session numbers above its count
  if (kReduced) {
    for (int s : {kSessions, kSessions + 1, int(TMB_SESSIONS) - 1}) {
      for (uint32_t a : {TMB_SESS_BASE(s) + TMB_SREG_PEER_IP, TMB_SESS_BASE(s) + TMB_SREG_STATE,
                         TMB_SESS_BASE(s) + TMB_SREG_CMD, TMB_TPL_DESC_BASE(s, 0), TMB_TPL_DESC_BASE(s, 3) + 4,
                         TMB_TPL_DATA_BASE(s, 0), TMB_TPL_DATA_BASE(s, 2) + 124}) {
        uint32_t got = tb.rd(a, true);
        tb.check(got == 0, "read of a session block the build does not have returns 0");
        tb.wr(a, 0xFFFFFFFFu, true);
      }
    }
    tb.check(tb.scfg_writes == 0 && tb.cmd_count == 0, "write to a session the build does not have");
  }
  tb.check(tb.tpl_requests == 0, "unmapped access forwarded as a template access");
  // Misaligned template addresses are refused without forwarding
  tb.rd(TMB_TPL_DESC_BASE(0, 0) + 2, true);
  tb.wr(TMB_TPL_DATA_BASE(1, 1) + 1, 0, true);
  tb.check(tb.tpl_requests == 0, "misaligned template access forwarded");
}

static void test_lfsr(Tb& tb) {
  // The test drives lfsr_state from the cycle count, so the setup cycle of
  // the read is known.
  for (int k = 0; k < 4; k++) {
    tb.cycles(k);
    uint64_t setup_cycle = tb.cyc;
    uint64_t want = tb.lfsr_value(setup_cycle);
    uint32_t lo = tb.rd(TMB_REG_LFSR_LO);
    tb.check(lo == uint32_t(want), "LFSR_LO is the state of the setup cycle");
    tb.cycles(5);
    uint32_t hi = tb.rd(TMB_REG_LFSR_HI);
    tb.check(hi == uint32_t(want >> 32), "LFSR_HI is latched by the LFSR_LO read");
    uint32_t hi2 = tb.rd(TMB_REG_LFSR_HI);
    tb.check(hi2 == hi, "LFSR_HI stable until the next LFSR_LO read");
  }
}

static void test_statistics(Tb& tb) {
  for (unsigned i = 0; i < TMB_STAT_N; i++) {
    tb.expect_rd(TMB_STAT_LO(i), TMB_STAT_RESET, "counter reset");
    tb.expect_rd(TMB_STAT_HI(i), TMB_STAT_RESET, "counter high reset");
    tb.wr(TMB_STAT_LO(i), 1, true);
    tb.wr(TMB_STAT_HI(i), 1, true);
  }

  // Counter i counts i + 3 pulses, every counter at once
  std::vector<uint64_t> want(TMB_STAT_N, 0);
  for (unsigned n = 1; n <= TMB_STAT_N + 2; n++) {
    uint64_t mask = 0;
    for (unsigned i = 0; i < TMB_STAT_N; i++)
      if (n <= i + 3) {
        mask |= 1ull << i;
        want[i]++;
      }
    tb.stat_pulse_mask = mask;
    tb.stat_pulse_left = 1;
    tb.cycle();
  }
  tb.check(tb.stat_out_tx_drop == 0 && tb.stat_out_rx_drop == 0 && tb.stat_out_other == 0,
           "stat_ev reached stat_out");
  tb.cycles(2);
  for (unsigned i = 0; i < TMB_STAT_N; i++) {
    tb.expect_rd(TMB_STAT_LO(i), uint32_t(want[i]), "counter low word");
    tb.expect_rd(TMB_STAT_HI(i), uint32_t(want[i] >> 32), "counter high word");
  }

  // Two-cycle visibility: a pulse in cycle t shows in a read starting t+2
  tb.stat_pulse_mask = 1ull << TMB_STAT_TX_FRAMES;
  tb.stat_pulse_left = 1;
  tb.cycle();
  tb.cycle();
  want[TMB_STAT_TX_FRAMES]++;
  tb.expect_rd(TMB_STAT_LO(TMB_STAT_TX_FRAMES), uint32_t(want[TMB_STAT_TX_FRAMES]),
               "counter two cycles after the pulse");

  // Continuous pulses while reading, 64-bit value in steps
  tb.stat_pulse_mask = 1ull << TMB_STAT_RX_FRAMES;
  tb.stat_pulse_left = 100;
  uint32_t lo = tb.rd(TMB_STAT_LO(TMB_STAT_RX_FRAMES));
  // The read starts in the cycle of the first pulse, so none is visible yet
  tb.check(lo == uint32_t(want[TMB_STAT_RX_FRAMES]), "counter read at the first pulse");
  tb.cycles(110);
  want[TMB_STAT_RX_FRAMES] += 100;
  tb.expect_rd(TMB_STAT_LO(TMB_STAT_RX_FRAMES), uint32_t(want[TMB_STAT_RX_FRAMES]),
               "counter after a burst");
}

static void test_sessions(Tb& tb) {
  struct SReg {
    const char* name;
    uint32_t off;
    uint32_t reset;
    uint32_t wmask;
    bool ro;
  };
  const SReg sregs[] = {
      {"PEER_MAC_LO", TMB_SREG_PEER_MAC_LO, TMB_SESS_PEER_MAC_LO_RESET, TMB_SESS_PEER_MAC_LO_WMASK, false},
      {"PEER_MAC_HI", TMB_SREG_PEER_MAC_HI, TMB_SESS_PEER_MAC_HI_RESET, TMB_SESS_PEER_MAC_HI_WMASK, false},
      {"PEER_IP", TMB_SREG_PEER_IP, TMB_SESS_PEER_IP_RESET, TMB_SESS_PEER_IP_WMASK, false},
      {"PORTS", TMB_SREG_PORTS, TMB_SESS_PORTS_RESET, TMB_SESS_PORTS_WMASK, false},
      {"VLAN", TMB_SREG_VLAN, TMB_SESS_VLAN_RESET, TMB_SESS_VLAN_WMASK, false},
      {"MODE", TMB_SREG_MODE, TMB_SESS_MODE_RESET, TMB_SESS_MODE_WMASK, false},
      {"STATE", TMB_SREG_STATE, TMB_SESS_STATE_RESET, TMB_SESS_STATE_WMASK, true},
      {"SND_UNA", TMB_SREG_SND_UNA, TMB_SESS_SND_UNA_RESET, TMB_SESS_SND_UNA_WMASK, true},
      {"SND_MAX", TMB_SREG_SND_MAX, TMB_SESS_SND_MAX_RESET, TMB_SESS_SND_MAX_WMASK, true},
      {"RCV_NXT", TMB_SREG_RCV_NXT, TMB_SESS_RCV_NXT_RESET, TMB_SESS_RCV_NXT_WMASK, true},
      {"CREDIT", TMB_SREG_CREDIT, TMB_SESS_CREDIT_RESET, TMB_SESS_CREDIT_WMASK, true},
  };
  const int sessions[] = {0, 1, pick(21, 3), pick(42, 6), kLastSession};

  for (int s : sessions) {
    for (const auto& r : sregs) tb.expect_rd(TMB_SESS_BASE(s) + r.off, r.reset, r.name);
    tb.expect_rd(TMB_SESS_BASE(s) + TMB_SREG_CMD, 0, "CMD reads 0");
    for (const auto& r : sregs) {
      uint32_t a = TMB_SESS_BASE(s) + r.off;
      if (r.ro) {
        tb.wr(a, 0xFFFFFFFFu, true);
        tb.expect_rd(a, r.reset, "session read-only after write");
      } else {
        tb.wr(a, 0xFFFFFFFFu);
        tb.expect_rd(a, r.wmask, "session writable mask");
        tb.wr(a, r.reset);
      }
    }
  }

  // Reset values on sess_cfg
  for (int s : sessions) {
    tb.check(tb.sess_cfg(s, layout::SC_SPEC_EN, 1) == 1, "sess_cfg.spec_en reset");
    tb.check(tb.sess_cfg(s, layout::SC_TS_EN, 1) == 1, "sess_cfg.ts_en reset");
    tb.check(tb.sess_cfg(s, layout::SC_WS_EN, 1) == 1, "sess_cfg.ws_en reset");
    tb.check(tb.sess_cfg(s, layout::SC_PEER_IP, 32) == 0, "sess_cfg.peer_ip reset");
  }

  // Field mapping onto sess_cfg, and no leak into other sessions
  for (int s : sessions) {
    uint32_t b = TMB_SESS_BASE(s);
    uint32_t mac_lo = 0x10203040u + s, mac_hi = 0xA0B0u + s, ip = 0xC0A80000u + s, port = 1000 + s;
    tb.wr(b + TMB_SREG_PEER_MAC_LO, mac_lo);
    tb.wr(b + TMB_SREG_PEER_MAC_HI, mac_hi);
    tb.wr(b + TMB_SREG_PEER_IP, ip);
    tb.wr(b + TMB_SREG_PORTS, 0xFFFF0000u | port);
    uint32_t vid = 0x123 + s, svid = 0x456 + s, tm = TMB_TAG_STAG;
    tb.wr(b + TMB_SREG_VLAN, (vid << TMB_SESS_VLAN_VID_SHIFT) | (svid << TMB_SESS_VLAN_SVID_SHIFT) |
                                 (tm << TMB_SESS_VLAN_TAG_MODE_SHIFT));
    uint32_t urg = (s % 7) + 1;
    tb.wr(b + TMB_SREG_MODE, TMB_SESS_MODE_TS_EN_MASK | (urg << TMB_SESS_MODE_URGENCY_SHIFT));
    tb.cycle();
    uint64_t mac = (uint64_t(mac_hi) << 32) | mac_lo;
    tb.check(tb.sess_cfg(s, layout::SC_PEER_MAC, 48) == mac, "sess_cfg.peer_mac");
    tb.check(tb.sess_cfg(s, layout::SC_PEER_IP, 32) == ip, "sess_cfg.peer_ip");
    tb.check(tb.sess_cfg(s, layout::SC_PEER_PORT, 16) == port, "sess_cfg.peer_port");
    tb.check(tb.sess_cfg(s, layout::SC_VID, 12) == vid, "sess_cfg.vid");
    tb.check(tb.sess_cfg(s, layout::SC_SVID, 12) == svid, "sess_cfg.svid");
    tb.check(tb.sess_cfg(s, layout::SC_TAG_MODE, 2) == tm, "sess_cfg.tag_mode");
    tb.check(tb.sess_cfg(s, layout::SC_SPEC_EN, 1) == 0, "sess_cfg.spec_en");
    tb.check(tb.sess_cfg(s, layout::SC_TS_EN, 1) == 1, "sess_cfg.ts_en");
    tb.check(tb.sess_cfg(s, layout::SC_WS_EN, 1) == 0, "sess_cfg.ws_en");
    tb.check(tb.sess_cfg(s, layout::SC_URGENCY, 3) == urg, "sess_cfg.urgency");
  }
  tb.check(tb.sess_cfg(2, layout::SC_PEER_IP, 32) == 0, "write leaked into another session");

  // Reserved tag mode acts as untagged
  const int reserved = 5;
  tb.wr(TMB_SESS_BASE(reserved) + TMB_SREG_VLAN, 3u << TMB_SESS_VLAN_TAG_MODE_SHIFT);
  tb.cycle();
  tb.check(tb.sess_cfg(reserved, layout::SC_TAG_MODE, 2) == TMB_TAG_NONE, "tag mode 3 acts as untagged");
  tb.expect_rd(TMB_SESS_BASE(reserved) + TMB_SREG_VLAN, 3u << TMB_SESS_VLAN_TAG_MODE_SHIFT, "VLAN read back");
  tb.wr(TMB_SESS_BASE(reserved) + TMB_SREG_VLAN, 0);

  // Mirrors on the read-only registers
  for (int s : sessions) {
    tb.set_mirror(s, layout::M_STATE, 4, TMB_TCP_CLOSE_WAIT);
    tb.set_mirror(s, layout::M_EPOCH, 16, 0x8000 + s);
    tb.set_mirror(s, layout::M_LOCAL_PORT, 16, 0xC000 + s);
    tb.set_mirror(s, layout::M_SND_UNA, 32, 0xF0000000u + s);
    tb.set_mirror(s, layout::M_SND_MAX, 32, 0xF1000000u + s);
    tb.set_mirror(s, layout::M_WIN_CREDIT, 32, 0x00012345u + s);
    tb.set_mirror(s, layout::M_RING_CREDIT, 13, 0x1FFF);
    tb.set_mirror(s, layout::M_TS_RECENT, 32, 0xFFFFFFFFu);
    tb.set_rx_mirror(s, layout::RXM_RCV_NXT, 32, 0xE0000000u + s);
    tb.set_rx_mirror(s, layout::RXM_FIN, 1, 1);
  }
  for (int s : sessions) {
    uint32_t b = TMB_SESS_BASE(s);
    tb.expect_rd(b + TMB_SREG_STATE,
                 (TMB_TCP_CLOSE_WAIT << TMB_SESS_STATE_STATE_SHIFT) | TMB_SESS_STATE_FIN_RCVD_MASK |
                     (uint32_t(0x8000 + s) << TMB_SESS_STATE_EPOCH_SHIFT),
                 "STATE");
    tb.expect_rd(b + TMB_SREG_PORTS, (uint32_t(0xC000 + s) << 16) | uint32_t(1000 + s), "PORTS");
    tb.expect_rd(b + TMB_SREG_SND_UNA, 0xF0000000u + s, "SND_UNA");
    tb.expect_rd(b + TMB_SREG_SND_MAX, 0xF1000000u + s, "SND_MAX");
    tb.expect_rd(b + TMB_SREG_RCV_NXT, 0xE0000000u + s, "RCV_NXT");
    tb.expect_rd(b + TMB_SREG_CREDIT, 0x00012345u + s, "CREDIT");

    // Every session word, mirrored or not, reads with two wait states
    for (uint32_t off : {TMB_SREG_PEER_MAC_LO, TMB_SREG_PEER_MAC_HI, TMB_SREG_PEER_IP, TMB_SREG_PORTS,
                         TMB_SREG_VLAN, TMB_SREG_MODE, TMB_SREG_STATE, TMB_SREG_SND_UNA,
                         TMB_SREG_SND_MAX, TMB_SREG_RCV_NXT, TMB_SREG_CREDIT}) {
      Tb::ApbResult r = tb.apb(false, b + off);
      tb.check(r.waits == 2 && !r.error, "session word read without exactly two wait states");
    }

    // A read returns the mirrors of its first access cycle: a change in the
    // second access cycle is not seen, a change in the first is
    tb.at_cycle.push_back({tb.cyc + 2, [&tb, s] {
                             tb.set_mirror(s, layout::M_SND_MAX, 32, 0x0BADF00Du);
                             tb.set_rx_mirror(s, layout::RXM_RCV_NXT, 32, 0x0BADF00Du);
                           }});
    tb.expect_rd(b + TMB_SREG_SND_MAX, 0xF1000000u + s, "SND_MAX changed in the second access cycle");
    tb.expect_rd(b + TMB_SREG_SND_MAX, 0x0BADF00Du, "SND_MAX after the change");
    tb.set_mirror(s, layout::M_SND_MAX, 32, 0xF1000000u + s);
    tb.at_cycle.push_back({tb.cyc + 1, [&tb, s] {
                             tb.set_rx_mirror(s, layout::RXM_RCV_NXT, 32, 0xE0000000u + s);
                           }});
    tb.expect_rd(b + TMB_SREG_RCV_NXT, 0xE0000000u + s, "RCV_NXT changed in the first access cycle");
    tb.expect_rd(b + TMB_SREG_RCV_NXT, 0xE0000000u + s, "RCV_NXT after the change");

    // Open session: the 4-tuple is locked, the rest is not. A refused write
    // sends no configuration write-back, a taken one sends exactly one.
    int writes_before = tb.scfg_writes;
    tb.wr(b + TMB_SREG_PEER_IP, 0x01020304u, true);
    tb.wr(b + TMB_SREG_PORTS, 0x1234u, true);
    tb.wr(b + TMB_SREG_STATE, 0x1234u, true);
    tb.check(tb.scfg_writes == writes_before, "configuration write-back for a refused write");
    tb.expect_rd(b + TMB_SREG_PEER_IP, 0xC0A80000u + s, "PEER_IP unchanged while open");
    tb.wr(b + TMB_SREG_PEER_MAC_LO, 0x55667788u);
    tb.check(tb.scfg_writes == writes_before + 1, "one configuration write-back per write");
    tb.check(tb.sess_cfg(s, layout::SC_PEER_MAC, 32) == 0x55667788u, "sess_cfg.peer_mac while open");
    tb.expect_rd(b + TMB_SREG_PEER_MAC_LO, 0x55667788u, "PEER_MAC_LO while open");
    tb.wr(b + TMB_SREG_MODE, TMB_SESS_MODE_RESET);
    tb.expect_rd(b + TMB_SREG_MODE, TMB_SESS_MODE_RESET, "MODE while open");
  }
  for (int s : sessions) {
    tb.set_mirror(s, 0, layout::MIRROR_W, 0);
    tb.set_mirror(s, 64, layout::MIRROR_W - 64, 0);
    tb.set_mirror(s, 128, layout::MIRROR_W - 128, 0);
    tb.set_mirror(s, 192, layout::MIRROR_W - 192, 0);
    tb.set_rx_mirror(s, 0, layout::RXM_W, 0);
  }
}

static void test_commands(Tb& tb) {
  const int s = pick(9, 4);
  uint32_t cmd_addr = TMB_SESS_BASE(s) + TMB_SREG_CMD;

  // OPEN on an idle session waits for cmd_ready
  tb.cmd_delay = 7;
  int before = tb.cmd_count;
  Tb::ApbResult r = tb.apb(true, cmd_addr, TMB_CMD_OPEN);
  tb.check(!r.error, "OPEN refused on an idle session");
  tb.check(tb.cmd_count == before + 1, "OPEN not forwarded");
  tb.check(tb.cmd_last == ((s << 2) | TMB_CMD_OPEN), "cmd payload for OPEN");
  tb.check(r.waits >= 7, "pready did not wait for cmd_ready");

  // Pending open: session not idle although the mirror still shows CLOSED
  tb.cmd_delay = 0;
  tb.wr(cmd_addr, TMB_CMD_OPEN, true);
  tb.wr(TMB_SESS_BASE(s) + TMB_SREG_PEER_IP, 1, true);
  tb.check(tb.cmd_count == before + 1, "refused command forwarded");

  // Mirror leaves CLOSED, then returns to CLOSED: idle again
  tb.set_mirror(s, layout::M_STATE, 4, TMB_TCP_SYN_SENT);
  tb.cycles(2);
  tb.wr(cmd_addr, TMB_CMD_OPEN, true);
  tb.wr(cmd_addr, TMB_CMD_CLOSE);
  tb.check(tb.cmd_last == ((s << 2) | TMB_CMD_CLOSE), "cmd payload for CLOSE");
  tb.wr(cmd_addr, TMB_CMD_RESET);
  tb.check(tb.cmd_last == ((s << 2) | TMB_CMD_RESET), "cmd payload for RESET");
  tb.set_mirror(s, layout::M_STATE, 4, TMB_TCP_CLOSED);
  tb.cycles(2);
  tb.wr(cmd_addr, TMB_CMD_CLOSE, true);
  tb.wr(cmd_addr, TMB_CMD_RESET, true);
  tb.wr(cmd_addr, 3, true);
  tb.wr(TMB_SESS_BASE(s) + TMB_SREG_PEER_IP, 0x0A000001u);
  tb.check(tb.cmd_count == before + 3, "command count");

  // RESET releases a pending open
  tb.wr(cmd_addr, TMB_CMD_OPEN);
  tb.wr(cmd_addr, TMB_CMD_RESET);
  tb.wr(TMB_SESS_BASE(s) + TMB_SREG_PEER_IP, 0x0A000002u);
  tb.check(tb.cmd_count == before + 5, "command count after RESET");
  tb.expect_rd(cmd_addr, 0, "CMD reads 0");
}


// =============================================================================
// Wait states and the edge at which a write takes effect
// =============================================================================

// One transfer driven by hand. Per cycle from the setup cycle on, records
// pready and, before the closing edge, scfg_wr_valid with its session and
// the glb_cfg field given.
struct EdgeTrace {
  std::vector<bool> ready;
  std::vector<int> scfg_session;  // -1 without a write-back
  std::vector<uint64_t> field;    // glb_cfg field before the closing edge
  uint64_t field_after = 0;       // after the last closing edge
};

static EdgeTrace traced_transfer(Tb& tb, bool write, uint32_t addr, uint32_t data, const char* field,
                                 int width) {
  EdgeTrace t;
  tb.top->psel = 1;
  tb.top->penable = 0;
  tb.top->pwrite = write;
  tb.top->paddr = addr;
  tb.top->pwdata = write ? data : 0;
  for (int k = 0; k < 20; k++) {
    tb.top->clk = 0;
    tb.top->eval();
    bool ready = tb.top->pready;
    t.ready.push_back(ready);
    t.scfg_session.push_back(tb.top->scfg_wr_valid ? int(wget(tb.top->scfg_wr, layout::SCFG_WR_SESSION, kSessionW))
                                                   : -1);
    t.field.push_back(tb.glb(field, 0, width));
    tb.cycle();
    tb.top->penable = 1;
    if (ready) break;
  }
  tb.top->psel = 0;
  tb.top->penable = 0;
  tb.top->clk = 0;
  tb.top->eval();
  t.field_after = tb.glb(field, 0, width);
  return t;
}

static void test_write_edge(Tb& tb) {
  tb.cmd_delay = 0;

  // Six consecutive sessions from base
  const int base = pick(30, 1);

  // Wait states of each kind of access
  struct Kind {
    const char* name;
    bool write;
    uint32_t addr;
    uint32_t data;
    int waits;
    bool error;
  };
  const Kind kinds[] = {
      {"global read", false, TMB_REG_MSS, 0, 1, false},
      {"global write", true, TMB_REG_RCV_WINDOW, 0xFFFF, 1, false},
      {"counter read", false, TMB_STAT_LO(3), 0, 1, false},
      {"counter high read", false, TMB_STAT_HI(3), 0, 1, false},
      {"session configuration read", false, TMB_SESS_BASE(base) + TMB_SREG_VLAN, 0, 2, false},
      {"session mirror read", false, TMB_SESS_BASE(base) + TMB_SREG_SND_UNA, 0, 2, false},
      {"session configuration write", true, TMB_SESS_BASE(base) + TMB_SREG_MODE, TMB_SESS_MODE_RESET, 1, false},
      {"refused session write", true, TMB_SESS_BASE(base) + TMB_SREG_STATE, 0, 1, true},
      {"CMD read", false, TMB_SESS_BASE(base) + TMB_SREG_CMD, 0, 2, false},
      {"unmapped read", false, 0x0400, 0, 1, true},
      {"unmapped session read", false, TMB_SESS_BASE(base) + 0x30, 0, 1, true},
      {"misaligned write", true, TMB_REG_MSS + 2, 0, 1, true},
  };
  for (const Kind& k : kinds) {
    Tb::ApbResult r = tb.apb(k.write, k.addr, k.data);
    char buf[128];
    std::snprintf(buf, sizeof buf, "%s: %d wait states (pslverr %d), want %d", k.name, r.waits, r.error,
                  k.waits);
    tb.check(r.waits == k.waits && r.error == k.error, buf);
  }

  // A legal CMD write with tmb_tcp_state ready at once
  tb.set_mirror(base, layout::M_STATE, 4, TMB_TCP_ESTABLISHED);
  tb.cycles(2);
  Tb::ApbResult r = tb.apb(true, TMB_SESS_BASE(base) + TMB_SREG_CMD, TMB_CMD_CLOSE);
  tb.check(!r.error && r.waits == 2, "CMD write with cmd_ready at once not done after two wait states");
  tb.set_mirror(base, layout::M_STATE, 4, TMB_TCP_CLOSED);
  tb.cycles(2);

  // A session configuration write leaves on scfg_wr in its last access
  // cycle only, so every copy loads at the edge that ends the transfer
  const uint32_t cfg_words[] = {TMB_SREG_PEER_MAC_LO, TMB_SREG_PEER_MAC_HI, TMB_SREG_PEER_IP,
                                TMB_SREG_PORTS, TMB_SREG_VLAN, TMB_SREG_MODE};
  for (int i = 0; i < 6; i++) {
    int s = base + i;
    uint32_t data = (cfg_words[i] == TMB_SREG_MODE) ? TMB_SESS_MODE_TS_EN_MASK : 0x00010203u * uint32_t(i + 1);
    EdgeTrace t = traced_transfer(tb, true, TMB_SESS_BASE(s) + cfg_words[i], data, "mss", 16);
    size_t n = t.ready.size();
    tb.check(n == 3 && t.ready[n - 1] && !t.ready[0] && !t.ready[1], "configuration write not done in its third cycle");
    for (size_t c = 0; c < n; c++) {
      bool last = (c + 1 == n);
      tb.check(last ? t.scfg_session[c] == s : t.scfg_session[c] < 0,
               "scfg_wr outside the last access cycle of the write, cycle " + std::to_string(c));
    }
    tb.expect_rd(TMB_SESS_BASE(s) + cfg_words[i], data & ((cfg_words[i] == TMB_SREG_PEER_MAC_HI) ? 0xFFFFu
                                                         : (cfg_words[i] == TMB_SREG_PORTS) ? 0xFFFFu : ~0u),
                 "configuration word read right after its write");
  }
  tb.check(tb.sess_cfg(base + 1, layout::SC_PEER_MAC + 32, 16) == 0x0406u, "copy of PEER_MAC_HI");
  tb.check(tb.sess_cfg(base + 5, layout::SC_SPEC_EN, 1) == 0 && tb.sess_cfg(base + 5, layout::SC_TS_EN, 1) == 1,
           "copy of MODE");

  // A global write changes glb_cfg at the edge that ends the transfer
  for (uint32_t v : {1400u, 1460u}) {
    EdgeTrace t = traced_transfer(tb, true, TMB_REG_MSS, (7u << TMB_MSS_WSCALE_SHIFT) | v, "mss", 16);
    size_t n = t.ready.size();
    tb.check(n == 3 && t.ready[n - 1], "global write not done in its third cycle");
    bool held = true;
    for (size_t c = 0; c < n; c++) held = held && (t.field[c] != v);
    tb.check(held, "glb_cfg.mss changed before the edge that ends the write");
    tb.check(t.field_after == v, "glb_cfg.mss not changed at the edge that ends the write");
  }
  tb.expect_rd(TMB_REG_MSS, TMB_MSS_RESET, "MSS restored");
  for (int i = 0; i < 6; i++) tb.wr(TMB_SESS_BASE(base + i) + cfg_words[i], 0);
  tb.wr(TMB_SESS_BASE(base + 5) + TMB_SREG_MODE, TMB_SESS_MODE_RESET);
  tb.wr(TMB_SESS_BASE(base) + TMB_SREG_MODE, TMB_SESS_MODE_RESET);
}

// =============================================================================
// ARP mode: lookups, MAC write before OPEN, failure event, cancel, changes
// =============================================================================

static constexpr uint32_t ARP_RES_HIT = 0, ARP_RES_WAIT = 1, ARP_RES_FULL = 2;
static constexpr uint32_t ARP_EV_RESOLVED = 0, ARP_EV_CHANGED = 1, ARP_EV_FAILED = 2, ARP_EV_EXPIRED = 3;

static void set_entry_mac(Tb& tb, int e, uint64_t mac) { wset(tb.top->arp_entry_mac, 48 * e, 48, mac); }

// Index of the first configuration write of session s at or after cycle c
static int64_t first_scfg(Tb& tb, int s, uint64_t c) {
  for (auto& w : tb.scfg_log)
    if (w.first >= c && w.second == s) return int64_t(w.first);
  return -1;
}

static int64_t first_cmd(Tb& tb, uint8_t cmd, uint64_t c) {
  for (auto& w : tb.cmd_log)
    if (w.first >= c && w.second == cmd) return int64_t(w.first);
  return -1;
}

static void test_arp(Tb& tb) {
  const uint32_t local_ip = 0x0A000001u, mask = 0xFFFFFF00u, gateway = 0x0A0000FEu;
  tb.wr(TMB_REG_LOCAL_IP, local_ip);
  tb.wr(TMB_REG_SUBNET_MASK, mask);
  tb.wr(TMB_REG_GATEWAY, gateway);
  tb.wr(TMB_REG_IRQ_STATUS, 0x3F);
  while (tb.rd(TMB_REG_SESS_EVENT) != TMB_SESS_EVENT_EMPTY_MASK) {
  }
  tb.cmd_delay = 0;

  // Session 10 on the local subnet, C-tag VID 7
  const int s10 = pick(10, 1);
  uint32_t b = TMB_SESS_BASE(s10);
  tb.wr(b + TMB_SREG_PEER_IP, 0x0A000009u);
  tb.wr(b + TMB_SREG_VLAN, (1u << TMB_SESS_VLAN_TAG_MODE_SHIFT) | 7u);
  tb.wr(b + TMB_SREG_MODE, TMB_SESS_MODE_RESET | TMB_SESS_MODE_ARP_EN_MASK);
  tb.expect_rd(b + TMB_SREG_MODE, TMB_SESS_MODE_RESET | TMB_SESS_MODE_ARP_EN_MASK, "MODE with ARP_EN");
  int cmds = tb.cmd_count, looks = tb.lookups;
  tb.arp_result_next = (ARP_RES_WAIT << 4) | 3;
  Tb::ApbResult r = tb.apb(true, b + TMB_SREG_CMD, TMB_CMD_OPEN);
  tb.check(!r.error && r.waits <= 3, "ARP-mode OPEN completes on the lookup");
  tb.cycles(6);
  tb.check(tb.lookups == looks + 1, "one lookup per ARP-mode OPEN");
  tb.check(qget(tb.lookup_last, layout::LOOKUP_SESSION, kSessionW) == uint64_t(s10), "lookup.session");
  tb.check(qget(tb.lookup_last, layout::LOOKUP_IP, 32) == 0x0A000009ull, "lookup.ip is the peer");
  tb.check(((tb.lookup_last >> 24) & 3) == 1 && ((tb.lookup_last >> 12) & 0xFFF) == 7,
           "lookup.tags");
  tb.check(tb.cmd_count == cmds, "OPEN passed before the resolution");
  tb.wr(b + TMB_SREG_CMD, TMB_CMD_OPEN, true);
  tb.wr(b + TMB_SREG_PEER_IP, 1, true);
  tb.check(wget(&tb.top->arp_entry_in_use, 3, 1) == 1, "entry in use while waited on");

  // Resolution: MAC written before the OPEN
  set_entry_mac(tb, 3, 0x0A0C0000A1A1ull);
  uint64_t c0 = tb.cyc;
  tb.arp_events.push_back((ARP_EV_RESOLVED << 4) | 3);
  tb.cycles(12);
  int64_t w = first_scfg(tb, s10, c0), o = first_cmd(tb, uint8_t((s10 << 2) | TMB_CMD_OPEN), c0);
  tb.check(w >= 0 && o >= 0 && w < o, "MAC write before the OPEN");
  tb.check(o >= 0 && o - int64_t(c0) <= 16, "OPEN within 16 cycles of the resolution");
  tb.check(tb.sess_cfg(s10, layout::SC_PEER_MAC, 48) == 0x0A0C0000A1A1ull, "resolved MAC in sess_cfg");
  tb.expect_rd(b + TMB_SREG_PEER_MAC_LO, 0x0000A1A1u, "PEER_MAC_LO resolved");
  tb.set_mirror(s10, layout::M_STATE, 4, TMB_TCP_ESTABLISHED);
  tb.cycles(2);

  // Session 11 off the subnet goes to the gateway, a hit opens at once
  const int s11 = pick(11, 2);
  b = TMB_SESS_BASE(s11);
  tb.wr(b + TMB_SREG_PEER_IP, 0xC0A80105u);
  tb.wr(b + TMB_SREG_MODE, TMB_SESS_MODE_RESET | TMB_SESS_MODE_ARP_EN_MASK);
  set_entry_mac(tb, 4, 0x0A0C0000B2B2ull);
  tb.arp_result_next = (ARP_RES_HIT << 4) | 4;
  c0 = tb.cyc;
  tb.wr(b + TMB_SREG_CMD, TMB_CMD_OPEN);
  tb.cycles(16);
  tb.check(qget(tb.lookup_last, layout::LOOKUP_IP, 32) == gateway, "lookup.ip is the gateway");
  w = first_scfg(tb, s11, c0);
  o = first_cmd(tb, uint8_t((s11 << 2) | TMB_CMD_OPEN), c0);
  tb.check(w >= 0 && o >= 0 && w < o, "MAC write before the OPEN on a hit");
  tb.check(tb.sess_cfg(s11, layout::SC_PEER_MAC, 48) == 0x0A0C0000B2B2ull, "hit MAC in sess_cfg");
  tb.set_mirror(s11, layout::M_STATE, 4, TMB_TCP_ESTABLISHED);
  tb.cycles(2);

  // Session 12: no entry free, the open fails with ARP_FAILED
  const int s12 = pick(12, 3);
  b = TMB_SESS_BASE(s12);
  tb.wr(b + TMB_SREG_MODE, TMB_SESS_MODE_RESET | TMB_SESS_MODE_ARP_EN_MASK);
  tb.arp_result_next = (ARP_RES_FULL << 4);
  cmds = tb.cmd_count;
  tb.wr(b + TMB_SREG_CMD, TMB_CMD_OPEN);
  tb.cycles(10);
  tb.check(tb.cmd_count == cmds, "failed open passed to tmb_tcp_state");
  tb.expect_rd(TMB_REG_IRQ_STATUS, TMB_IRQ_ARP_FAILED_MASK, "IRQ_STATUS.ARP_FAILED");
  tb.expect_rd(TMB_REG_SESS_EVENT, uint32_t(s12) | TMB_SESS_EVENT_ARP_FAILED_MASK, "ARP_FAILED event");
  tb.expect_rd(TMB_REG_SESS_EVENT, TMB_SESS_EVENT_EMPTY_MASK, "one event per failed open");
  tb.wr(b + TMB_SREG_PEER_IP, 0x0A000042u);  // idle again
  tb.wr(TMB_REG_IRQ_STATUS, 0x3F);

  // Session 13: CLOSE while waiting cancels the open
  const int s13 = pick(13, 4);
  b = TMB_SESS_BASE(s13);
  tb.wr(b + TMB_SREG_PEER_IP, 0x0A000010u);
  tb.wr(b + TMB_SREG_MODE, TMB_SESS_MODE_RESET | TMB_SESS_MODE_ARP_EN_MASK);
  tb.arp_result_next = (ARP_RES_WAIT << 4) | 6;
  tb.wr(b + TMB_SREG_CMD, TMB_CMD_OPEN);
  tb.cycles(6);
  cmds = tb.cmd_count;
  tb.wr(b + TMB_SREG_CMD, TMB_CMD_CLOSE);
  tb.check(tb.cmd_count == cmds + 1 && tb.cmd_last == ((s13 << 2) | TMB_CMD_CLOSE), "CLOSE passed");
  tb.wr(b + TMB_SREG_PEER_IP, 0x0A000011u);  // idle after the CLOSE
  set_entry_mac(tb, 6, 0x0A0C0000C3C3ull);
  c0 = tb.cyc;
  tb.arp_events.push_back((ARP_EV_RESOLVED << 4) | 6);
  tb.cycles(12);
  tb.check(first_cmd(tb, uint8_t((s13 << 2) | TMB_CMD_OPEN), c0) < 0, "OPEN after a cancel");
  tb.check(first_scfg(tb, s13, c0) < 0, "MAC written after a cancel");

  // Session 10 follows a changed MAC; after expiry it no longer does
  set_entry_mac(tb, 3, 0x0A0C0000A2A2ull);
  c0 = tb.cyc;
  tb.arp_events.push_back((ARP_EV_CHANGED << 4) | 3);
  tb.cycles(8);
  tb.check(first_scfg(tb, s10, c0) >= 0, "changed MAC not written");
  tb.check(tb.sess_cfg(s10, layout::SC_PEER_MAC, 48) == 0x0A0C0000A2A2ull, "changed MAC in sess_cfg");
  tb.check(first_scfg(tb, s11, c0) < 0, "changed MAC written to a session on another entry");
  tb.arp_events.push_back((ARP_EV_EXPIRED << 4) | 3);
  tb.cycles(4);
  tb.check(wget(&tb.top->arp_entry_in_use, 3, 1) == 0, "expired entry still in use");
  set_entry_mac(tb, 3, 0x0A0C0000A3A3ull);
  c0 = tb.cyc;
  tb.arp_events.push_back((ARP_EV_CHANGED << 4) | 3);
  tb.cycles(8);
  tb.check(first_scfg(tb, s10, c0) < 0, "released session follows its old entry");
  tb.check(tb.sess_cfg(s10, layout::SC_PEER_MAC, 48) == 0x0A0C0000A2A2ull, "released session kept its MAC");

  // Pending entry fails: waiting session gets ARP_FAILED
  const int s14 = pick(14, 5);
  b = TMB_SESS_BASE(s14);
  tb.wr(b + TMB_SREG_MODE, TMB_SESS_MODE_RESET | TMB_SESS_MODE_ARP_EN_MASK);
  tb.arp_result_next = (ARP_RES_WAIT << 4) | 9;
  tb.wr(b + TMB_SREG_CMD, TMB_CMD_OPEN);
  tb.cycles(4);
  tb.arp_events.push_back((ARP_EV_FAILED << 4) | 9);
  tb.cycles(8);
  tb.expect_rd(TMB_REG_SESS_EVENT, uint32_t(s14) | TMB_SESS_EVENT_ARP_FAILED_MASK, "failed entry event");

  // Static sessions keep today's path
  const int s15 = pick(15, 6);
  b = TMB_SESS_BASE(s15);
  looks = tb.lookups;
  tb.wr(b + TMB_SREG_CMD, TMB_CMD_OPEN);
  tb.check(tb.cmd_last == ((s15 << 2) | TMB_CMD_OPEN) && tb.lookups == looks, "static OPEN path");

  // Several sessions on one entry: writes, OPENs and failures lowest first.
  // The reduced build has two sessions left for the failures, because six
  // are open or opening by then.
  const std::vector<int> group = kReduced ? std::vector<int>{4, 0, 3} : std::vector<int>{22, 20, 21};
  const std::vector<int> group_sorted = kReduced ? std::vector<int>{0, 3, 4} : std::vector<int>{20, 21, 22};
  const std::vector<int> failing = kReduced ? std::vector<int>{7, 5} : std::vector<int>{57, 33, 40};
  const std::vector<int> failing_sorted = kReduced ? std::vector<int>{5, 7} : std::vector<int>{33, 40, 57};
  tb.cmd_delay = 0;
  for (int s : group) {
    tb.wr(TMB_SESS_BASE(s) + TMB_SREG_MODE, TMB_SESS_MODE_RESET | TMB_SESS_MODE_ARP_EN_MASK);
    tb.arp_result_next = (ARP_RES_WAIT << 4) | 7;
    tb.wr(TMB_SESS_BASE(s) + TMB_SREG_CMD, TMB_CMD_OPEN);
    tb.cycles(8);
  }
  set_entry_mac(tb, 7, 0x0A0C0000E7E7ull);
  c0 = tb.cyc;
  size_t log_from = tb.cmd_log.size();
  tb.arp_events.push_back((ARP_EV_RESOLVED << 4) | 7);
  tb.cycles(20);
  std::vector<int> opened;
  for (size_t i = log_from; i < tb.cmd_log.size(); i++)
    if ((tb.cmd_log[i].second & 3) == TMB_CMD_OPEN) opened.push_back(tb.cmd_log[i].second >> 2);
  tb.check(opened == group_sorted, "OPENs of one entry not lowest first");
  tb.check(first_scfg(tb, group_sorted[1], c0) == first_scfg(tb, group_sorted[0], c0) + 1 &&
               first_scfg(tb, group_sorted[2], c0) == first_scfg(tb, group_sorted[1], c0) + 1,
           "MAC writes of one entry not one per cycle");
  for (int s : group_sorted) {
    int64_t ws = first_scfg(tb, s, c0), os = first_cmd(tb, uint8_t((s << 2) | TMB_CMD_OPEN), c0);
    tb.check(ws >= 0 && os > ws, "MAC write before each OPEN");
    tb.check(tb.sess_cfg(s, layout::SC_PEER_MAC, 48) == 0x0A0C0000E7E7ull, "MAC of each session");
  }
  for (int s : failing) {
    tb.wr(TMB_SESS_BASE(s) + TMB_SREG_MODE, TMB_SESS_MODE_RESET | TMB_SESS_MODE_ARP_EN_MASK);
    tb.arp_result_next = (ARP_RES_WAIT << 4) | 8;
    tb.wr(TMB_SESS_BASE(s) + TMB_SREG_CMD, TMB_CMD_OPEN);
    tb.cycles(8);
  }
  tb.arp_events.push_back((ARP_EV_FAILED << 4) | 8);
  tb.cycles(12);
  for (int s : failing_sorted)
    tb.expect_rd(TMB_REG_SESS_EVENT, uint32_t(s) | TMB_SESS_EVENT_ARP_FAILED_MASK, "failures lowest first");
  tb.expect_rd(TMB_REG_SESS_EVENT, TMB_SESS_EVENT_EMPTY_MASK, "one event per failed session");
  for (int s : failing_sorted) tb.wr(TMB_SESS_BASE(s) + TMB_SREG_MODE, TMB_SESS_MODE_RESET);

  // A changed MAC meeting an APB write of PEER_MAC: both writes are applied,
  // one per cycle, and the register reads the last one
  for (int off = 0; off < 8; off++) {
    uint64_t mac = 0x0A0C0000D000ull + uint64_t(off);
    set_entry_mac(tb, 4, mac);
    c0 = tb.cyc;
    tb.at_cycle.push_back({tb.cyc + uint64_t(off), [&tb] { tb.arp_events.push_back((ARP_EV_CHANGED << 4) | 4); }});
    tb.wr(TMB_SESS_BASE(s11) + TMB_SREG_PEER_MAC_LO, 0x11110000u + uint32_t(off));
    tb.cycles(10);
    int writes = 0;
    int64_t last = -1;
    for (auto& wr : tb.scfg_log)
      if (wr.first >= c0 && wr.second == s11) {
        writes++;
        last = int64_t(wr.first);
      }
    tb.check(writes == 2, "APB and resolver writes of one session, one lost");
    tb.check(last >= 0, "no write of the session");
    uint32_t lo = tb.rd(TMB_SESS_BASE(s11) + TMB_SREG_PEER_MAC_LO);
    tb.check(lo == uint32_t(tb.sess_cfg(s11, layout::SC_PEER_MAC, 32)), "PEER_MAC_LO differs from the copies");
    tb.check(lo == uint32_t(mac) || lo == 0x11110000u + uint32_t(off), "PEER_MAC_LO neither write");
  }

  std::vector<int> opened_sessions = {s10, s11, s13, s14, s15};
  opened_sessions.insert(opened_sessions.end(), group_sorted.begin(), group_sorted.end());
  for (int s : opened_sessions) {
    tb.set_mirror(s, layout::M_STATE, 4, TMB_TCP_CLOSED);
    tb.wr(TMB_SESS_BASE(s) + TMB_SREG_MODE, TMB_SESS_MODE_RESET);
  }
  tb.cycles(2);
  tb.wr(TMB_SESS_BASE(s15) + TMB_SREG_CMD, TMB_CMD_RESET);
  tb.wr(TMB_REG_IRQ_STATUS, 0x3F);
}

static void test_templates(Tb& tb) {
  std::uniform_int_distribution<uint32_t> u32;
  std::uniform_int_distribution<int> ud(1, 9);
  for (int k = 0; k < 200; k++) {
    bool payload = k & 1;
    int s = int(u32(tb.rng) % uint32_t(kSessions)), t = u32(tb.rng) % 4;
    int words = payload ? 32 : 16;
    int w = u32(tb.rng) % words;
    bool write = (k >> 1) & 1;
    uint32_t addr = payload ? TMB_TPL_DATA_BASE(s, t) + 4 * w : TMB_TPL_DESC_BASE(s, t) + 4 * w;
    uint32_t wdata = u32(tb.rng);
    tb.tpl_delay = ud(tb.rng);
    tb.tpl_rdata = u32(tb.rng);
    tb.tpl_error = (k % 5) == 3;
    int before = tb.tpl_requests;
    Tb::ApbResult r = tb.apb(write, addr, wdata);
    tb.check(tb.tpl_requests == before + 1, "template access not forwarded once");
    tb.check(tb.tpl_last.space == (payload ? layout::TPL_SPACE_PAYLOAD : layout::TPL_SPACE_DESCRIPTOR),
             "tpl_req.space");
    tb.check(tb.tpl_last.session == s && tb.tpl_last.tpl == t, "tpl_req session and template");
    tb.check(tb.tpl_last.word == w, "tpl_req.word");
    tb.check(tb.tpl_last.write == write, "tpl_req.write");
    if (write) tb.check(tb.tpl_last.wdata == wdata, "tpl_req.wdata");
    tb.check(r.error == tb.tpl_error, "pslverr follows tpl_rsp.error");
    if (!write && !tb.tpl_error) tb.check(r.rdata == tb.tpl_rdata, "prdata follows tpl_rsp.rdata");
    if (tb.tpl_error) tb.check(r.rdata == 0, "prdata 0 on a template error");
    tb.check(r.waits >= tb.tpl_delay + 2, "pready before the template response");
  }
  tb.tpl_error = false;
  tb.tpl_delay = 3;
  // Header macros for the descriptor words
  tb.apb(false, TMB_TPL_DESC_BASE(kLastSession, 3) + TMB_TREG_IN_USE);
  tb.check(tb.tpl_last.session == kLastSession && tb.tpl_last.tpl == 3 && tb.tpl_last.word == 11,
           "IN_USE word index");
  tb.apb(false, TMB_TPL_DESC_BASE(7, 2) + TMB_TREG_FIELD(7));
  tb.check(tb.tpl_last.word == 9, "FIELD(7) word index");
  tb.apb(false, TMB_TPL_DATA_BASE(kLastSession, 3) + 124);
  tb.check(tb.tpl_last.space == layout::TPL_SPACE_PAYLOAD && tb.tpl_last.word == 31,
           "last payload word index");
}

static void test_interrupts(Tb& tb) {
  auto ev = [](int s, bool est, bool cl, bool rst, bool to) {
    return (uint32_t(s) << layout::EV_SESSION) | (uint32_t(est) << layout::EV_ESTABLISHED) |
           (uint32_t(cl) << layout::EV_CLOSED) | (uint32_t(rst) << layout::EV_RESET_RCVD) |
           (uint32_t(to) << layout::EV_TIMEOUT);
  };
  auto field = [](bool est, bool cl, bool rst, bool to) {
    return (est ? TMB_SESS_EVENT_ESTABLISHED_MASK : 0) | (cl ? TMB_SESS_EVENT_CLOSED_MASK : 0) |
           (rst ? TMB_SESS_EVENT_RESET_RCVD_MASK : 0) | (to ? TMB_SESS_EVENT_TIMEOUT_MASK : 0);
  };

  tb.expect_rd(TMB_REG_SESS_EVENT, TMB_SESS_EVENT_EMPTY_MASK, "empty event queue");
  tb.check(!tb.top->irq, "irq after reset");

  const int second = pick(60, 6), third = pick(17, 7);
  tb.ev_queue.push_back(ev(3, true, false, false, false));
  tb.ev_queue.push_back(ev(second, false, true, true, false));
  tb.ev_queue.push_back(ev(third, false, true, false, true));
  tb.cycles(4);
  tb.check(!tb.top->irq, "irq with nothing enabled");
  tb.expect_rd(TMB_REG_IRQ_STATUS,
               TMB_IRQ_ESTABLISHED_MASK | TMB_IRQ_CLOSED_MASK | TMB_IRQ_RESET_RCVD_MASK | TMB_IRQ_TIMEOUT_MASK,
               "IRQ_STATUS after events");
  tb.wr(TMB_REG_IRQ_ENABLE, TMB_IRQ_TIMEOUT_MASK);
  tb.cycle();
  tb.check(tb.top->irq, "irq with TIMEOUT enabled");
  tb.wr(TMB_REG_IRQ_STATUS, TMB_IRQ_TIMEOUT_MASK);
  tb.cycle();
  tb.check(!tb.top->irq, "irq after clearing TIMEOUT");
  tb.expect_rd(TMB_REG_IRQ_STATUS, TMB_IRQ_ESTABLISHED_MASK | TMB_IRQ_CLOSED_MASK | TMB_IRQ_RESET_RCVD_MASK,
               "W1C cleared one bit");

  tb.expect_rd(TMB_REG_SESS_EVENT, 3u | field(true, false, false, false), "event 1");
  tb.expect_rd(TMB_REG_SESS_EVENT, uint32_t(second) | field(false, true, true, false), "event 2");
  tb.expect_rd(TMB_REG_SESS_EVENT, uint32_t(third) | field(false, true, false, true), "event 3");
  tb.expect_rd(TMB_REG_SESS_EVENT, TMB_SESS_EVENT_EMPTY_MASK, "queue empty again");

  // An event in any cycle of a clearing write keeps its bit, and an event
  // in the cycle before its setup cycle is cleared by it
  tb.wr(TMB_REG_IRQ_STATUS, 0x1F);
  tb.wr(TMB_REG_IRQ_ENABLE, TMB_IRQ_ESTABLISHED_MASK);
  for (int at = -1; at <= 2; at++) {
    if (at == -1) {
      tb.ev_queue.push_back(ev(1, true, false, false, false));
      tb.cycle();
    }
    tb.top->psel = 1;
    tb.top->penable = 0;
    tb.top->pwrite = 1;
    tb.top->paddr = TMB_REG_IRQ_STATUS;
    tb.top->pwdata = TMB_IRQ_ESTABLISHED_MASK;
    if (at == 0) tb.ev_queue.push_back(ev(1, true, false, false, false));
    tb.cycle();
    tb.top->penable = 1;
    if (at == 1) tb.ev_queue.push_back(ev(1, true, false, false, false));
    tb.top->clk = 0;
    tb.top->eval();
    tb.check(!tb.top->pready, "clearing write without its wait state");
    tb.cycle();
    if (at == 2) tb.ev_queue.push_back(ev(1, true, false, false, false));
    tb.top->clk = 0;
    tb.top->eval();
    tb.check(tb.top->pready, "clearing write not done after one wait state");
    tb.cycle();
    tb.top->psel = 0;
    tb.top->penable = 0;
    tb.cycle();
    tb.check(bool(tb.top->irq) == (at >= 0),
             "event " + std::to_string(at) + " cycles after the setup of a clearing write");
    tb.wr(TMB_REG_IRQ_STATUS, 0x1F);
    tb.expect_rd(TMB_REG_SESS_EVENT, 1u | field(true, false, false, false), "event around a clearing write");
  }

  // A SESS_EVENT read takes the queue of its setup cycle: an event in the
  // setup cycle of a read from an empty queue stays queued
  tb.expect_rd(TMB_REG_SESS_EVENT, TMB_SESS_EVENT_EMPTY_MASK, "queue empty before the setup case");
  tb.top->psel = 1;
  tb.top->penable = 0;
  tb.top->pwrite = 0;
  tb.top->paddr = TMB_REG_SESS_EVENT;
  const int kept = pick(44, 4), before_setup = pick(45, 5);
  tb.ev_queue.push_back(ev(kept, false, true, false, false));
  tb.cycle();
  tb.top->penable = 1;
  for (int k = 0; k < 4; k++) {
    tb.top->clk = 0;
    tb.top->eval();
    if (tb.top->pready) {
      tb.check(tb.top->prdata == TMB_SESS_EVENT_EMPTY_MASK, "event of the setup cycle returned by the read");
      break;
    }
    tb.cycle();
  }
  tb.cycle();
  tb.top->psel = 0;
  tb.top->penable = 0;
  tb.expect_rd(TMB_REG_SESS_EVENT, uint32_t(kept) | field(false, true, false, false), "event of the setup cycle kept");
  tb.ev_queue.push_back(ev(before_setup, false, true, false, false));
  tb.cycle();
  tb.expect_rd(TMB_REG_SESS_EVENT, uint32_t(before_setup) | field(false, true, false, false),
               "event before the setup cycle");
  tb.expect_rd(TMB_REG_SESS_EVENT, TMB_SESS_EVENT_EMPTY_MASK, "queue empty after the setup case");
  tb.wr(TMB_REG_IRQ_STATUS, 0x1F);

  // Overflow after the queue depth
  for (unsigned i = 0; i < TMB_SESS_EVENT_DEPTH + 3; i++)
    tb.ev_queue.push_back(ev(int(i % unsigned(kSessions)), false, false, false, true));
  tb.cycles(TMB_SESS_EVENT_DEPTH + 8);
  tb.expect_rd(TMB_REG_IRQ_STATUS, TMB_IRQ_TIMEOUT_MASK | TMB_IRQ_EVENT_OVERFLOW_MASK, "overflow flagged");
  for (unsigned i = 0; i < TMB_SESS_EVENT_DEPTH; i++)
    tb.expect_rd(TMB_REG_SESS_EVENT, (i % unsigned(kSessions)) | field(false, false, false, true),
                 "queued event order");
  tb.expect_rd(TMB_REG_SESS_EVENT, TMB_SESS_EVENT_EMPTY_MASK, "events beyond the depth are lost");
  tb.wr(TMB_REG_IRQ_STATUS, 0x1F);
  tb.wr(TMB_REG_IRQ_ENABLE, 0);
  tb.expect_rd(TMB_REG_IRQ_STATUS, 0, "status cleared");
}

static Frame random_frame(Tb& tb, int len) {
  Frame f;
  std::uniform_int_distribution<int> b(0, 255);
  f.bytes.resize(len);
  for (auto& x : f.bytes) x = uint8_t(b(tb.rng));
  return f;
}

static uint32_t random_htx_user(Tb& tb) {
  std::uniform_int_distribution<uint32_t> u32;
  uint32_t v = u32(tb.rng);
  return v & ((1u << 29) - 1);
}

static void wait_idle(Tb& tb, int limit) {
  // Frames pass through the FIFOs a few cycles after their last beat, so
  // idle must hold for a while.
  int quiet = 0;
  for (int i = 0; i < limit; i++) {
    bool idle = tb.htx_queue.empty() && tb.rx_queue.empty() && !tb.host_in_frame &&
                !tb.top->host_valid && !tb.top->hrx_tvalid && tb.hrx_cur.bytes.empty();
    quiet = idle ? quiet + 1 : 0;
    if (quiet >= 16) return;
    tb.cycle();
  }
  tb.check(false, "traffic did not drain");
}

static void test_host_tx(Tb& tb) {
  std::uniform_int_distribution<int> len_any(1, 1600);
  int drops = 0;
  int start_drop = tb.stat_out_tx_drop;
  int start_ok = tb.host_frames_ok;
  std::vector<int> lengths = {1, 7, 8, 9, 59, 60, 61, 64, 1513, 1514, 1515, 1522, 2000, 4, 128};
  for (int i = 0; i < 200; i++) lengths.push_back(len_any(tb.rng));
  int expected_ok = 0;
  for (int len : lengths) {
    Frame f = random_frame(tb, len);
    f.user = random_htx_user(tb);
    tb.htx_queue.push_back(f);
    if (len > 1514) {
      drops++;
    } else {
      tb.host_expect.push_back(f);
      expected_ok++;
    }
  }
  wait_idle(tb, 200000);
  tb.cycles(4);
  tb.check(tb.host_frames_ok - start_ok == expected_ok, "host frames delivered");
  tb.check(tb.host_expect.empty(), "host frames missing");
  tb.check(tb.stat_out_tx_drop - start_drop == drops, "ST_HOST_TX_DROP pulses");

  // A frame is offered only once it is wholly in the FIFO
  tb.htx_valid_prob = 0.1;
  tb.host_ready_prob = 1.0;
  for (int k = 0; k < 10; k++) {
    Frame f = random_frame(tb, 200 + 37 * k);
    f.user = random_htx_user(tb);
    tb.htx_queue.push_back(f);
    tb.host_expect.push_back(f);
    bool offered_early = false;
    while (!tb.htx_queue.empty()) {
      tb.top->clk = 0;
      tb.top->eval();
      if (tb.top->host_valid) offered_early = true;
      tb.cycle();
    }
    tb.check(!offered_early, "host frame offered before its last beat was in the FIFO");
    wait_idle(tb, 10000);
  }
  tb.htx_valid_prob = 0.8;
  tb.host_ready_prob = 0.6;

  // Full FIFO: with the scheduler stalled, at most 4096 bytes plus the
  // prefetched beats are taken
  tb.host_ready_prob = 0.0;
  int beats0 = tb.htx_beats_accepted;
  for (int k = 0; k < 8; k++) {
    Frame f = random_frame(tb, 1024);
    f.user = random_htx_user(tb);
    tb.htx_queue.push_back(f);
    tb.host_expect.push_back(f);
  }
  tb.htx_valid_prob = 1.0;
  tb.cycles(1500);
  int taken = tb.htx_beats_accepted - beats0;
  tb.check(taken >= 512 && taken <= 512 + 4, "host FIFO capacity " + std::to_string(taken) + " beats");
  tb.top->clk = 0;
  tb.top->eval();
  tb.check(!tb.top->htx_tready, "htx_tready high with a full FIFO");
  tb.host_ready_prob = 0.6;
  tb.htx_valid_prob = 0.8;
  wait_idle(tb, 50000);
  tb.check(tb.host_expect.empty(), "frames lost after a full FIFO");

  // Many short frames
  for (int k = 0; k < 100; k++) {
    Frame f = random_frame(tb, 1 + k % 70);
    f.user = random_htx_user(tb);
    tb.htx_queue.push_back(f);
    tb.host_expect.push_back(f);
  }
  wait_idle(tb, 50000);
  tb.check(tb.host_expect.empty(), "short frames lost");
}

static void test_host_dscp_en(Tb& tb) {
  // Urgency entries that differ from their reset values in every field
  for (unsigned c = 0; c < TMB_URGENCY_CLASSES; c++) {
    uint32_t pcp = 7 - c, dei = c & 1, dscp = 46 - 5 * c;
    tb.wr(TMB_REG_URGENCY(c), pcp << TMB_URGENCY_PCP_SHIFT | dei << TMB_URGENCY_DEI_SHIFT |
                                  dscp << TMB_URGENCY_DSCP_SHIFT);
  }

  // Host frames of every class with DSCP_EN set, then cleared
  const int frames = 3 * int(TMB_URGENCY_CLASSES);
  for (uint32_t enable : {1u, 0u}) {
    uint32_t ctrl = enable ? TMB_CTRL_DSCP_EN_MASK : TMB_CTRL_RESET;
    tb.wr(TMB_REG_CTRL, ctrl);
    tb.expect_rd(TMB_REG_CTRL, ctrl, "CTRL.DSCP_EN read back");
    int checked = tb.host_dscp_en_checks[enable];
    for (int k = 0; k < frames; k++) {
      Frame f = random_frame(tb, 1 + 61 * k);
      uint64_t urgency = uint64_t(k) % TMB_URGENCY_CLASSES;
      f.user = uint32_t(qput(random_htx_user(tb), layout::HTX_USER_URGENCY, 3, urgency));
      tb.htx_queue.push_back(f);
      tb.host_expect.push_back(f);
    }
    wait_idle(tb, 50000);
    tb.check(tb.host_expect.empty(), "host frames missing with DSCP_EN " + std::to_string(enable));
    tb.check(tb.host_dscp_en_checks[enable] - checked == frames,
             "host descriptors checked with DSCP_EN " + std::to_string(enable));
  }

  for (unsigned c = 0; c < TMB_URGENCY_CLASSES; c++) tb.wr(TMB_REG_URGENCY(c), TMB_URGENCY_RESET(c));
}

// Both values of DSCP_EN must have reached a checked host descriptor
static void test_host_dscp_en_seen(Tb& tb) {
  for (int value = 0; value < 2; value++) {
    tb.check(tb.host_dscp_en_checks[value] > 0,
             "no host descriptor checked with DSCP_EN " + std::to_string(value));
  }
}

static void test_host_rx(Tb& tb) {
  std::uniform_int_distribution<int> len_any(60, 1518);
  std::uniform_int_distribution<int> user(0, 7);
  std::deque<Frame> expect;
  int start_drop = tb.stat_out_rx_drop;
  tb.rx_valid_prob = 0.5;
  tb.hrx_ready_prob = 0.8;
  for (int i = 0; i < 300; i++) {
    Frame f = random_frame(tb, i < 20 ? 60 + i : len_any(tb.rng));
    f.user = user(tb.rng);
    f.error = (i % 11) == 5;
    tb.rx_queue.push_back(f);
    if (!f.error) expect.push_back(f);
  }
  wait_idle(tb, 400000);
  tb.check(tb.hrx_received.size() == expect.size(),
           "hrx frame count " + std::to_string(tb.hrx_received.size()) + " want " + std::to_string(expect.size()));
  for (size_t i = 0; i < expect.size() && i < tb.hrx_received.size(); i++) {
    tb.check(tb.hrx_received[i].bytes == expect[i].bytes, "hrx frame bytes " + std::to_string(i));
    tb.check(tb.hrx_received[i].user == expect[i].user, "hrx_tuser " + std::to_string(i));
  }
  tb.check(tb.stat_out_rx_drop == start_drop, "drop without a full FIFO");
  tb.hrx_received.clear();

  // Overflow: with hrx stalled, 64 frames of 8 beats fill the 512-word buffer
  // (four beats of the first frame wait at the output), later frames are
  // dropped and counted.
  tb.hrx_ready_prob = 0.0;
  tb.rx_valid_prob = 1.0;
  expect.clear();
  for (int i = 0; i < 70; i++) {
    Frame f = random_frame(tb, 64);
    f.user = user(tb.rng);
    tb.rx_queue.push_back(f);
    if (i < 64) expect.push_back(f);
  }
  tb.cycles(70 * 8 + 20);
  tb.check(tb.stat_out_rx_drop - start_drop == 6,
           "ST_RX_HOST_DROP pulses " + std::to_string(tb.stat_out_rx_drop - start_drop));
  // Room again: a frame after the drops is stored
  tb.hrx_ready_prob = 0.8;
  tb.cycles(200);
  Frame late = random_frame(tb, 100);
  tb.rx_queue.push_back(late);
  expect.push_back(late);
  wait_idle(tb, 100000);
  tb.check(tb.hrx_received.size() == expect.size(), "frames after overflow");
  for (size_t i = 0; i < expect.size() && i < tb.hrx_received.size(); i++)
    tb.check(tb.hrx_received[i].bytes == expect[i].bytes, "frame after overflow " + std::to_string(i));
  tb.hrx_received.clear();

  // Two largest frames fit, the third is dropped
  tb.hrx_ready_prob = 0.0;
  start_drop = tb.stat_out_rx_drop;
  expect.clear();
  for (int i = 0; i < 3; i++) {
    Frame f = random_frame(tb, 1518);
    tb.rx_queue.push_back(f);
    if (i < 2) expect.push_back(f);
  }
  tb.cycles(3 * 190 + 20);
  tb.check(tb.stat_out_rx_drop - start_drop == 1, "third large frame dropped");
  tb.hrx_ready_prob = 0.8;
  wait_idle(tb, 10000);
  tb.check(tb.hrx_received.size() == 2, "two large frames delivered");
  for (size_t i = 0; i < 2 && i < tb.hrx_received.size(); i++)
    tb.check(tb.hrx_received[i].bytes == expect[i].bytes, "large frame " + std::to_string(i));
  tb.hrx_received.clear();
  tb.rx_valid_prob = 0.9;
}

static void test_reset_mid_traffic(Tb& tb) {
  // Configuration, traffic and a template access in flight
  tb.wr(TMB_REG_MSS, 0x00031000u);
  // The ARP step leaves session 4 with a pending open in the reduced build
  const int s = pick(4, 5);
  tb.wr(TMB_SESS_BASE(s) + TMB_SREG_PEER_IP, 0x0B0B0B0Bu);
  tb.ev_queue.push_back((uint32_t(s) << layout::EV_SESSION) | (1u << layout::EV_ESTABLISHED));
  for (int k = 0; k < 10; k++) {
    Frame f = random_frame(tb, 300);
    f.user = random_htx_user(tb);
    tb.htx_queue.push_back(f);
    tb.host_expect.push_back(f);
    tb.rx_queue.push_back(random_frame(tb, 300));
  }
  tb.cycles(150);
  tb.top->psel = 1;
  tb.top->penable = 0;
  tb.top->pwrite = 0;
  tb.top->paddr = TMB_TPL_DESC_BASE(1, 1);
  tb.tpl_delay = 50;
  tb.cycle();
  tb.top->penable = 1;
  tb.cycles(3);

  tb.reset(5, false);
  int tpl_after_reset = tb.tpl_requests;

  // First cycle after reset: an htx beat is offered and taken in the second
  // cycle, a raw_rx first beat is taken, and an APB setup waits out the
  // reset sweep
  Frame f = random_frame(tb, 70);
  f.user = random_htx_user(tb);
  tb.htx_queue.push_back(f);
  tb.host_expect.push_back(f);
  tb.htx_valid_prob = 1.0;
  Frame raw = random_frame(tb, 90);
  raw.user = 2;
  tb.rx_queue.push_back(raw);
  tb.rx_valid_prob = 1.0;
  tb.hrx_ready_prob = 1.0;
  int beats0 = tb.htx_beats_accepted;
  tb.at_cycle.push_back({tb.release_cyc + 1, [&tb, beats0] {
                           tb.check(tb.htx_beats_accepted == beats0,
                                    "htx beat taken in the first cycle after reset");
                           tb.check(tb.rx_pos == 8, "raw_rx first beat not driven in the first cycle after reset");
                         }});
  tb.at_cycle.push_back({tb.release_cyc + 2, [&tb, beats0] {
                           tb.check(tb.htx_beats_accepted == beats0 + 1,
                                    "htx beat not taken in the second cycle after reset");
                         }});
  Tb::ApbResult held = tb.apb(false, TMB_REG_MSS);
  tb.check(held.setup == tb.release_cyc, "APB setup not in the first cycle after reset");
  tb.check(held.done == tb.release_cyc + kSweepCycles + 2,
           "APB read set up in the first cycle after reset not done in cycle " +
               std::to_string(kSweepCycles + 3) + " after reset");
  tb.check(!held.error && held.rdata == TMB_MSS_RESET, "APB read set up in the first cycle after reset");
  tb.htx_valid_prob = 0.8;
  tb.rx_valid_prob = 0.9;
  tb.hrx_ready_prob = 0.8;
  tb.tpl_delay = 3;

  tb.expect_rd(TMB_SESS_BASE(s) + TMB_SREG_PEER_IP, 0, "session register after reset");
  tb.expect_rd(TMB_REG_IRQ_STATUS, 0, "IRQ_STATUS after reset");
  tb.expect_rd(TMB_REG_SESS_EVENT, TMB_SESS_EVENT_EMPTY_MASK, "event queue after reset");
  for (unsigned i = 0; i < TMB_STAT_N; i += 7) tb.expect_rd(TMB_STAT_LO(i), 0, "counter after reset");
  wait_idle(tb, 10000);
  tb.cycles(20);
  tb.check(tb.host_expect.empty(), "frame after reset not delivered");
  tb.check(tb.hrx_received.size() == 1 && tb.hrx_received.front().bytes == raw.bytes &&
               tb.hrx_received.front().user == raw.user,
           "receive frame starting in the first cycle after reset not delivered alone");
  tb.hrx_received.clear();
  tb.check(tb.tpl_requests == tpl_after_reset, "template request issued again after reset");
}

static void test_session_read_after_reset(Tb& tb) {
  // A session configuration written before a reset, then reads of session
  // words whose setup cycle is the first cycle after the reset sweep. The
  // owners' tables are at their reset value of 0.
  tb.wr(TMB_SESS_BASE(7) + TMB_SREG_VLAN, (1u << TMB_SESS_VLAN_TAG_MODE_SHIFT) | 100u);
  tb.wr(TMB_SESS_BASE(7) + TMB_SREG_MODE, 0);
  tb.reset(3);
  Tb::ApbResult r = tb.apb(false, TMB_SESS_BASE(7) + TMB_SREG_SND_MAX);
  tb.check(!r.error && r.rdata == 0 && r.waits == 2, "SND_MAX read in the first cycle after the sweep");
  tb.expect_rd(TMB_SESS_BASE(7) + TMB_SREG_VLAN, TMB_SESS_VLAN_RESET, "VLAN after reset");
  tb.expect_rd(TMB_SESS_BASE(7) + TMB_SREG_MODE, TMB_SESS_MODE_RESET, "MODE after reset");
  tb.check(tb.sess_cfg(7, layout::SC_TAG_MODE, 2) == 0 && tb.sess_cfg(7, layout::SC_SPEC_EN, 1) == 1,
           "configuration copy after reset");
}

// =============================================================================
// Reset sweep of the session table
// =============================================================================

static uint32_t sweep_ip(int s) { return 0x0A000000u + 0x10101u * uint32_t(s + 1); }

static uint32_t sweep_vlan(int s) {
  return (2u << TMB_SESS_VLAN_TAG_MODE_SHIFT) | (uint32_t(s + 1) << TMB_SESS_VLAN_SVID_SHIFT) |
         uint32_t(0x100 + s);
}

// Every session block read back at its reset values
static void expect_session_reset(Tb& tb, const char* when) {
  for (int s = 0; s < kSessions; s++) {
    std::string what = std::string(when) + ", session " + std::to_string(s);
    tb.expect_rd(TMB_SESS_BASE(s) + TMB_SREG_PEER_IP, 0, (what + " PEER_IP").c_str());
    tb.expect_rd(TMB_SESS_BASE(s) + TMB_SREG_VLAN, TMB_SESS_VLAN_RESET, (what + " VLAN").c_str());
    tb.expect_rd(TMB_SESS_BASE(s) + TMB_SREG_MODE, TMB_SESS_MODE_RESET, (what + " MODE").c_str());
  }
}

static void test_reset_sweep(Tb& tb) {
  tb.cmd_delay = 0;

  // Every session written away from its reset values
  for (int s = 0; s < kSessions; s++) {
    tb.wr(TMB_SESS_BASE(s) + TMB_SREG_PEER_IP, sweep_ip(s));
    tb.wr(TMB_SESS_BASE(s) + TMB_SREG_VLAN, sweep_vlan(s));
    tb.wr(TMB_SESS_BASE(s) + TMB_SREG_MODE, TMB_SESS_MODE_ARP_EN_MASK | TMB_SESS_MODE_TS_EN_MASK);
  }
  tb.expect_rd(TMB_SESS_BASE(kLastSession) + TMB_SREG_VLAN, sweep_vlan(kLastSession), "VLAN before the reset");

  // Reset again in the middle of the sweep. The sweep starts over, so the
  // tables stay not ready for a whole sweep after the second release.
  tb.reset(3, false);
  tb.cycles(int(kSweepCycles / 2));
  tb.reset(2, false);

  // A session write set up in the first cycle after reset is held, then
  // completes as a write set up in the first cycle after the sweep, with
  // scfg_wr in its last access cycle only
  const int held_session = pick(9, 5);
  std::vector<std::pair<uint64_t, int>> scfg_before = tb.scfg_log;
  Tb::ApbResult held = tb.apb(true, TMB_SESS_BASE(held_session) + TMB_SREG_PEER_MAC_LO, 0x0A0B0C0Du);
  tb.check(held.setup == tb.release_cyc, "held write not set up in the first cycle after reset");
  tb.check(!held.error && held.done == tb.release_cyc + kSweepCycles + 2,
           "write set up in the first cycle after reset done in cycle " +
               std::to_string(held.done - tb.release_cyc + 1) + " after reset");
  size_t fresh = tb.scfg_log.size() - scfg_before.size();
  tb.check(fresh == 1 && tb.scfg_log.back().first == held.done && tb.scfg_log.back().second == held_session,
           "held write not sent on scfg_wr in its last access cycle");
  tb.check(tb.sess_cfg(held_session, layout::SC_PEER_MAC, 32) == 0x0A0B0C0Du &&
               tb.sess_cfg(held_session, layout::SC_PEER_IP, 32) == 0,
           "held write merged with a record other than the reset record");
  tb.expect_rd(TMB_SESS_BASE(held_session) + TMB_SREG_PEER_MAC_LO, 0x0A0B0C0Du, "PEER_MAC_LO after the held write");
  tb.wr(TMB_SESS_BASE(held_session) + TMB_SREG_PEER_MAC_LO, 0);
  expect_session_reset(tb, "after a reset in mid-sweep");

  // A write set up in the first cycle after the sweep
  tb.reset(3);
  Tb::ApbResult w = tb.apb(true, TMB_SESS_BASE(kLastSession) + TMB_SREG_VLAN, sweep_vlan(kLastSession));
  tb.check(w.setup == tb.release_cyc + kSweepCycles && !w.error && w.waits == 1,
           "session write in the first cycle after the sweep");
  tb.check(!tb.scfg_log.empty() && tb.scfg_log.back().first == w.done && tb.scfg_log.back().second == kLastSession,
           "write in the first cycle after the sweep not on scfg_wr in its last access cycle");
  tb.expect_rd(TMB_SESS_BASE(kLastSession) + TMB_SREG_VLAN, sweep_vlan(kLastSession), "VLAN after the first write");
  tb.wr(TMB_SESS_BASE(kLastSession) + TMB_SREG_VLAN, TMB_SESS_VLAN_RESET);

  // A read set up in the first cycle after the sweep returns the reset
  // record, not the value written before the reset
  tb.wr(TMB_SESS_BASE(kLastSession - 1) + TMB_SREG_PEER_IP, sweep_ip(kLastSession - 1));
  tb.reset(3);
  Tb::ApbResult r = tb.apb(false, TMB_SESS_BASE(kLastSession - 1) + TMB_SREG_PEER_IP);
  tb.check(r.setup == tb.release_cyc + kSweepCycles && !r.error && r.waits == 2 && r.rdata == 0,
           "session read in the first cycle after the sweep");
}

// =============================================================================
// Main
// =============================================================================

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Vtmb_host* top = new Vtmb_host;
  Tb tb(top);

  top->clk = 0;
  top->psel = 0;
  top->penable = 0;
  top->pwrite = 0;
  top->paddr = 0;
  top->pwdata = 0;
  top->htx_tvalid = 0;
  top->raw_rx_valid = 0;
  top->host_ready = 0;
  top->hrx_tready = 0;
  top->tpl_rsp_valid = 0;
  top->cmd_ready = 0;
  top->sess_ev_valid = 0;
  top->stat_ev = 0;
  for (int s = 0; s < kSessions; s++) {
    tb.set_mirror(s, 0, 64, 0);
    tb.set_mirror(s, 64, 64, 0);
    tb.set_mirror(s, 128, 64, 0);
    tb.set_mirror(s, 192, layout::MIRROR_W - 192, 0);
    tb.set_rx_mirror(s, 0, layout::RXM_W, 0);
  }

  tb.reset(4);

  struct Step {
    const char* name;
    void (*fn)(Tb&);
  };
  const Step steps[] = {
      {"first_access_after_sweep", test_first_access_after_sweep},
      {"global_registers", test_global_registers},
      {"unmapped", test_unmapped},
      {"lfsr", test_lfsr},
      {"statistics", test_statistics},
      {"sessions", test_sessions},
      {"commands", test_commands},
      {"write_edge", test_write_edge},
      {"templates", test_templates},
      {"interrupts", test_interrupts},
      {"arp", test_arp},
      {"host_tx", test_host_tx},
      {"host_dscp_en", test_host_dscp_en},
      {"host_rx", test_host_rx},
      {"reset_mid_traffic", test_reset_mid_traffic},
      {"session_read_after_reset", test_session_read_after_reset},
      {"reset_sweep", test_reset_sweep},
      {"host_dscp_en_seen", test_host_dscp_en_seen},
  };
  int failed_steps = 0;
  for (const auto& st : steps) {
    int e0 = tb.errors;
    st.fn(tb);
    bool ok = tb.errors == e0;
    if (!ok) failed_steps++;
    std::printf("%s %s (%d errors)\n", ok ? "ok  " : "FAIL", st.name, tb.errors - e0);
  }
  top->final();
  delete top;

  if (tb.errors == 0) {
    std::printf("PASS host_regs: %d sessions, %zu steps, %d checks, %llu cycles, "
                "host descriptors with DSCP_EN 0 and 1: %d and %d\n",
                kSessions, sizeof(steps) / sizeof(steps[0]), tb.checks, (unsigned long long)tb.cyc,
                tb.host_dscp_en_checks[0], tb.host_dscp_en_checks[1]);
    return 0;
  }
  std::printf("FAILED host_regs: %d of %zu steps, %d errors in %d checks\n", failed_steps,
              sizeof(steps) / sizeof(steps[0]), tb.errors, tb.checks);
  return 1;
}
