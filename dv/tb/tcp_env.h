// =============================================================================
// tcp_env.h : engine, link and peer TCP wired for receive tests
// =============================================================================

#pragma once

#include <cstdint>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "apb.h"
#include "axis.h"
#include "checkers.h"
#include "model_lfsr.h"
#include "model_order.h"
#include "model_tcp.h"
#include "order_port.h"
#include "pcap.h"
#include "peer_tcp.h"
#include "tb_env.h"
#include "tmb_regs.h"
#include "xgmii.h"

namespace tmb_tcp_tb {

// =============================================================================
// Addresses
// =============================================================================

constexpr uint64_t LOCAL_MAC  = 0x020000000001ull;
constexpr uint32_t LOCAL_IP   = 0x0A000001;  // 10.0.0.1
constexpr uint64_t PEER_MAC   = 0x020000000002ull;
constexpr uint16_t PORT_BASE  = 0xC000;

inline Mac mac_bytes(uint64_t value) {
  Mac mac;
  for (int i = 0; i < 6; i++) mac[i] = uint8_t(value >> (40 - 8 * i));
  return mac;
}
inline uint32_t peer_ip(int session) { return 0x0A000100u + uint32_t(session) + 1; }
inline uint16_t peer_port(int session) { return uint16_t(5000 + session); }

// Per-session engine setting and the peer's side of the open.
struct SessionSetup {
  bool              spec     = true;
  bool              offer_ts = true;   // MODE.TS_EN
  bool              offer_ws = true;   // MODE.WS_EN
  unsigned          urgency  = 0;
  unsigned          tag_mode = TMB_TAG_NONE;
  unsigned          vid      = 0;
  unsigned          svid     = 0;
  PeerSessionConfig peer;
};

// Order template without late fields, and a session setup without options
tmb_tb::TemplateModel order_template(int length, uint8_t seed);
SessionSetup          order_setup(tmb_tb::TbEnv& env, int session);

// One engine TCP frame seen on XGMII TX with a good FCS.
struct EngineSegment {
  uint64_t cycle   = 0;  // cycle of /S/
  int      session = -1;
  Segment  segment;
};

// One peer segment that reached the engine intact, with the model's verdict.
struct RxEvent {
  uint64_t      cycle   = 0;  // cycle of the last FCS byte on XGMII RX
  int           session = -1;
  AckRule       rule    = AckRule::NONE;
  RetransmitDue due;
  uint32_t      seq     = 0;
  uint32_t      ack     = 0;
  uint32_t      length  = 0;
  uint32_t      rcv_nxt = 0;  // model's rcv_nxt after the segment
  bool          tx_busy = false;  // XGMII TX inside a frame at that cycle
};

// d of interface section 12.6 for a frame of `bytes` (destination address to
// last FCS byte) whose /S/ is in lane `start_lane` on XGMII RX
inline int rx_tail_cycles(size_t bytes, int start_lane) {
  return start_lane == 0 && bytes % 8 >= 1 && bytes % 8 <= 4 ? 0 : 1;
}

// Largest lag behind the idle-path cycles of interface section 12.6 that the
// models take for a peer segment's effects on a loaded receive path: the
// totals under any load, F + 150 + d for the rx_mirror write of the final R
// and F + 152 + d for the transfer on seg. An order frame with that R as ACK
// follows 1 cycle after the write, one with the new TSecr 14 cycles after the
// transfer and the first request that sees the new credits 15, so the lags
// behind F + 16 + d, F + 24 + d and F + 25 + d are 135, 142 and 142 cycles.
constexpr uint64_t RX_LOAD_FINAL_R        = 150;
constexpr uint64_t RX_LOAD_SEG            = 152;
constexpr uint64_t RX_LOAD_ACK_LAG_CYCLES = RX_LOAD_FINAL_R + 1 - 16;
constexpr uint64_t RX_LOAD_LAG_CYCLES     = RX_LOAD_SEG + 14 - 24;
static_assert(RX_LOAD_LAG_CYCLES == RX_LOAD_SEG + 15 - 25, "TSecr and credit lags differ");

// =============================================================================
// Receive load bound
// =============================================================================

// Bounds of interface section 12.6 for one session segment j
struct RxLoadBound {
  uint64_t F       = 0;
  int      d       = 0;
  int      session = -1;
  int      c       = 0;
  bool     aside   = false;  // q(j) exists, so j can be set aside
  size_t   q       = 0;      // q(j) when aside
  uint64_t L       = 0;      // L_j when aside
  unsigned ahead   = 0;      // segments k > j whose Z_jk + 8 counts in E_j
  uint64_t Z       = 0;      // largest of those Z_jk
  bool     lock    = false;  // P_j = P"_j + 1
  uint64_t P       = 0;
  uint64_t E       = 0;
  uint64_t W       = 0;
  uint64_t G       = 0;
  uint64_t D       = 0;
  uint64_t X       = 0;
  uint64_t T       = 0;

  uint64_t own() const { return F + 15 + uint64_t(d); }
};

// The recurrence of interface section 12.6 over the session segments in
// the order of their last FCS bytes, with the lead of each term. W_j and
// Z_jk look at later segments, so a bound is final only once every segment
// that can change it has ended on XGMII RX.
class RxLoadRule {
 public:
  enum Term {
    OWN,             // F_j + 15 + d_j
    PREVIOUS,        // P_(j-1) + 7
    READY_ASIDE,     // E_i + 7 of P"_j
    LOCK,            // P"_j + 1 when M_j + 7 > P"_j
    SAME_SESSION,    // X_q(j) + 4
    AHEAD_ASIDE,     // E_h + 7 of E_j
    RXD_AHEAD,       // Z_jk + 8 of E_j
    HAND_OFF,        // M_j + 1 of G_j
    LATER_REMOVALS,  // W_j
    TERMS
  };
  static const char* term_name(int term);

  // Segment j with its c_j, numbered from 0; F must not fall
  size_t add(uint64_t F, int d, int session, int removed);
  // New c_j after the model took an earlier segment out
  void   revise(size_t j, int removed);
  // Every segment with F up to `known` has been added with its final c
  void   advance(uint64_t known);

  size_t             size() const { return segments_.size(); }
  bool               final(size_t j) const { return j < flags_.size() && flags_[j].x; }
  const RxLoadBound& bound(size_t j) const { return segments_[j]; }

  // Final bounds that the term set alone, the largest lead over every other
  // term and the largest excess over the own term (F_j + 15 + d_j, or
  // E_j + 1 for the terms of G_j)
  struct Lead {
    uint64_t alone   = 0;
    uint64_t largest = 0;
    uint64_t excess  = 0;
  };
  Lead        leads[TERMS];
  // Final bounds in which a term E_i + 7 of P"_j (0) or E_h + 7 of E_j (1)
  // counts only because an earlier term of the fixed point raised the value
  // above L_i
  unsigned    chained[2] = {0, 0};
  unsigned    locked     = 0;  // final bounds with P_j = P"_j + 1
  std::string report() const;

 private:
  struct Flags {
    bool p     = false;  // P_j final
    bool e     = false;  // E_j final
    bool x     = false;  // every bound of j final
    bool noted = false;
  };
  std::vector<RxLoadBound> segments_;
  std::vector<Flags>       flags_;
  uint64_t                 known_      = 0;
  bool                     any_known_  = false;
  size_t                   first_open_ = 0;  // first segment whose bound is not final
  // State after the final segments below first_open_: the last removal of
  // each session, the largest X and the segments that can be set aside
  // whose E_i + 7 can still matter
  std::map<int, size_t> last_removal_;
  uint64_t              removal_max_ = 0;
  std::vector<size_t>   aside_;
  void settle(size_t j, const std::map<int, size_t>& last, uint64_t removal_max, bool removals_final);
  void note(const RxLoadBound& bound, const uint64_t* values, const bool* chain);
};

// =============================================================================
// Environment
// =============================================================================

class TcpEnv {
 public:
  explicit TcpEnv(tmb_tb::TbEnv& env);
  ~TcpEnv();

  tmb_tb::TbEnv&          env;
  tmb_tb::PcapWriter      pcap_tx;
  tmb_tb::PcapWriter      pcap_rx;
  tmb_tb::ApbMaster       apb;
  tmb_tb::XgmiiTxMonitor  tx;
  tmb_tb::XgmiiRxDriver   rx;
  tmb_tb::AxisSink        rxp;
  tmb_tb::AxisSink        hrx;
  PeerTcp                 peer;
  LinkDirection           to_peer;
  LinkDirection           to_engine;
  SequenceChecker         sequence;
  ByteChecker             bytes;
  ChecksumChecker         checksums;
  TcpModel                model;

  // Global setting written by start()
  uint16_t mss          = 1460;
  uint8_t  wscale       = 7;
  uint16_t window_field = 0xFFFF;
  uint32_t tick_cycles  = 128;
  uint32_t delack_ticks = 20;
  uint32_t delack_segs  = 2;
  uint32_t rto_init_ticks = 200;
  uint32_t rto_min_ticks  = 100;
  uint32_t persist_ticks  = 100;
  uint32_t time_wait_ticks = 100;

  // Reset, then global registers
  void     start(unsigned reset_cycles = 8);
  void     configure_globals();
  void     configure_session(int session, const SessionSetup& setup);
  void     command(int session, unsigned op);
  uint64_t command_setup    = 0;  // cycles of the last CMD write
  uint64_t command_complete = 0;

  // First cycle after the internal reset: rst_n passes a two-stage synchronizer
  uint64_t reset_end() const { return env.reset_release_cycle() + 2; }
  unsigned state(int session);
  uint32_t session_register(int session, unsigned offset);
  uint64_t stat(unsigned index);
  std::vector<uint64_t> stats();

  // Active open answered by the peer; returns the engine's SYN
  EngineSegment open(int session, const SessionSetup& setup, uint64_t limit = 20000);
  // The two halves of open() around the OPEN command
  SessionSetup  begin_open(int session, const SessionSetup& setup);
  EngineSegment finish_open(int session, const SessionSetup& setup, uint64_t limit = 20000);
  void          wait_state(int session, unsigned state, uint64_t limit);

  // Orders through the order port and its model; call before start()
  void   enable_orders();
  void   write_template(int session, int tpl, const tmb_tb::TemplateModel& layout);
  size_t submit_order(uint8_t tag, int session, int tpl, uint64_t request_cycle = 0, int urgency = 0);
  std::unique_ptr<tmb_tb::OrderReference> order_model;
  std::unique_ptr<tmb_tb::OrderPort>      orders;

  // Traffic
  void     peer_send(int session, const Bytes& data) { peer.send_data(session, data); }
  bool     quiet() const;
  void     run_until_quiet(uint64_t limit, const std::string& what);
  // As above, with the limit counted again from each cycle in which
  // `progress` returns true
  void     run_until_quiet(uint64_t limit, const std::string& what, const std::function<bool()>& progress);
  void     report_busy();
  const Bytes& delivered(int session) { return delivered_[session]; }

  // Engine frames
  std::vector<EngineSegment> segments;
  std::vector<RxEvent>       received;
  std::vector<EngineSegment> of(int session, uint8_t flags_set, bool with_payload) const;
  std::map<int, EngineSegment> syns;
  std::deque<Bytes>          raw_frames;
  std::vector<tmb_tb::u128>  raw_users;
  uint64_t                   pause_frames_seen = 0;
  uint64_t                   rxp_protocol_errors = 0;

  // Holds peer frames in the link instead of starting them on XGMII RX
  bool hold_link = false;

  // The peer holds its resends while more than this many frames wait
  // before XGMII RX (0: never)
  uint64_t resend_backlog_frames = 0;

  // Keeps the order model's view of the window while set, so an order can
  // be admitted against the state the engine had at its request
  bool hold_order_sync = false;
  void sync_order_model(int session);

  // Every frame handed to the TCP checks, before them, and every order
  // model sync
  std::function<void(const tmb_tb::TxFrame&)> on_any_frame;
  std::function<void(int)>                    on_sync;
  std::function<void(const tmb_tb::RxSent&)>  on_rx_frame;

  // Retransmission timeouts for the order model. A retransmission outside
  // recovery is taken as a timeout, and an admission WINDOW that only a
  // timeout explains is taken as one when its retransmission leaves within
  // timeout_slack cycles. Off by default, because the soak keeps its own.
  bool     follow_timeouts = false;
  uint64_t timeout_slack   = 3000;

  // Order frames may carry any ts_recent that an order offered up to this
  // many cycles before its request could see (0: exact), and any rcv_nxt
  // within RX_LOAD_LAG_CYCLES - RX_LOAD_ACK_LAG_CYCLES cycles less. A
  // segment's values are seen from the cycles of interface section 12.6.
  uint64_t header_slack_cycles = 0;
  uint64_t header_ack_slack_cycles() const {
    uint64_t tighter = RX_LOAD_LAG_CYCLES - RX_LOAD_ACK_LAG_CYCLES;
    return header_slack_cycles > tighter ? header_slack_cycles - tighter : 0;
  }

  // Largest lag of an ACK number [0] and a TSecr [1] taken on an order
  // frame, behind the cycles of interface section 12.6
  struct HeaderLag {
    uint64_t cycles  = 0;
    int      session = -1;
    uint64_t at      = 0;
  };
  mutable HeaderLag header_lag[2];

  // Cycle from which admission sees the credit of the model update in
  // progress: the last FCS byte of a segment plus 25 + d (interface section
  // 12.6), or 0 for an update that is seen at once
  uint64_t sync_visible = 0;

  // Receive-side model check of every engine ACK
  bool check_acks = true;

  // TSecr of every control segment with timestamps against interface
  // section 10.3.1: ts_recent after the session's segments that entered the
  // TCB pipeline by the frame's pick. A segment with F > S - 28 - d is never
  // among them (section 12.6), nor one whose rcv_nxt lies above the frame's
  // ACK, because its rx_mirror write comes before its entry. A segment
  // always is when the frame is at least the fifth control segment to start
  // after the segment's latest entry, T_j + 7 of section 12.6,
  // because at most one frame being built, two held (section 10.3.2) and one
  // granted can have been picked before the entry and not started. Frames of
  // one connection never go back, so the TSecr must equal ts_recent after
  // one prefix of the segments between those bounds.
  bool     check_control_tsecr = false;
  uint64_t control_tsecr_checked = 0;
  uint64_t control_tsecr_skipped = 0;  // sessions whose segments the model lost track of
  uint64_t control_tsecr_choices = 0;  // frames with more than one allowed value
  // Each received segment got the ACK its rule asks for, in time
  void check_ack_rules(uint64_t immediate_slack = 400);
  // Final checks: rxp equals the model, peer stream equals committed bytes
  void final_checks(bool drained);
  void report_violations();
  bool receive_drops();

  // Model update for a frame that ended on XGMII RX
  void on_rx_sent(const tmb_tb::RxSent& sent);
  // Session of an intact frame on XGMII RX from a peer connection, with
  // good checksums, and its segment in `parsed`; -1 for any other frame
  int  rx_session(const tmb_tb::RxSent& sent, tmb_tb::ParsedSegment& parsed) const;

  // Ingress drops (interface section 12.3.3). RX_INGRESS_DROP is read
  // while session segments wait for their verdict, and a drop placed on
  // one segment takes that segment out of the model again. The
  // specification gives no cycle count from the end of a segment on XGMII
  // RX to its drop pulse, so a pulse is taken up to ingress_pulse_cycles
  // after it. A drop among several segments that ended close together is
  // placed on the segments with payload when their number matches, and is
  // otherwise left unplaced, with each session of the group marked as when
  // every reorder slot is taken.
  bool     track_ingress_drops  = false;
  uint64_t ingress_pulse_cycles = 64;
  uint64_t ingress_poll_cycles  = 4;
  // Register the polls read. Any other than the RX_INGRESS_DROP low word
  // keeps the bus timing of the polls and takes no drop, for comparison
  uint32_t ingress_poll_address = TMB_STAT_LO(TMB_STAT_RX_INGRESS_DROP);
  uint64_t ingress_drops_placed   = 0;
  uint64_t ingress_drops_unplaced = 0;
  uint64_t ingress_drops_by_payload = 0;  // placed on the segments with payload
  uint64_t ingress_drops_send_kept = 0;  // send side not rolled back
  uint64_t ingress_reads          = 0;
  // Modelled session segments with /S/ in lane 4 and N mod 8 of 1 to 4,
  // the frames whose d of interface section 12.6 depends on the lane
  uint64_t lane4_short_tails      = 0;

  // Sends a frame from the peer side now, bypassing the link
  void inject(const Bytes& frame, const tmb_tb::RxOptions& options = {});

 private:
  void on_tx_frame(const tmb_tb::TxFrame& frame);
  void on_rxp_beat(const tmb_tb::AxisBeat& beat);
  void on_hrx_frame(const Bytes& frame, tmb_tb::u128 user);
  void log_rx_frame(const tmb_tb::RxSent& sent) const;
  void check_captures();
  void commit_order_records();
  void cycle_work();
  void follow_timeout_admission();
  void retransmission_seen(int session, uint32_t seq, uint32_t length, uint64_t start);

  // A value taken from a segment (extra >= 0) is seen by an order offered
  // from its last FCS byte plus the latency of interface section 12.6 plus
  // extra (d); any other from its cycle
  struct HeaderValue {
    uint64_t cycle;
    uint32_t rcv_nxt;
    uint32_t ts_recent;
    int      extra = -1;
  };
  std::map<int, std::deque<HeaderValue>> header_history_;
  void note_header(int session, uint64_t end_cycle, int extra);
  // End of the highest peer data on XGMII RX, for each session
  std::map<int, uint32_t> rx_data_end_;
  // Highest TSval on XGMII RX, for each session
  std::map<int, uint32_t> rx_tsval_end_;
  void record_header_values();

  // Session segments waiting for the drop verdict, in arrival order
  struct RxPending {
    uint64_t     cycle    = 0;  // last FCS byte on XGMII RX
    int          session  = -1;
    bool         modeled  = false;
    Segment      segment;
    ModelSession before;  // without the delivered bytes
    size_t       delivered_size = 0;
    uint32_t     ts_recent      = 0;
    uint64_t     send_events    = 0;
    size_t       event          = 0;
    int          extra          = 0;  // d of interface section 12.6
    size_t       rule_index     = 0;  // j in rx_rule_
  };
  std::deque<RxPending> rx_pending_;
  int                   rx_extra_ = 0;  // d of the segment being applied
  uint64_t ingress_placed_    = 0;  // counter value accounted for
  bool     ingress_read_busy_ = false;
  uint64_t ingress_next_read_ = 0;
  RxEvent  apply_segment(int session, const Segment& segment, uint64_t end_cycle);
  void     poll_ingress_drops();
  void     ingress_read_done(uint64_t start, uint64_t end, uint64_t value);
  void     take_out_segment(size_t index);
  bool header_allowed(int session, uint64_t start, uint32_t ack, uint32_t tsecr, bool tsecr_known) const;
  void note_lag(HeaderLag& largest, uint64_t cycles, int session) const;

  // Sessions whose timeout was taken from an admission answer, by request cycle
  std::map<int, uint64_t>    timeout_taken_;
  std::map<int, Bytes>       delivered_;

  // ts_recent after each segment of a connection, in arrival order
  struct TsecrStep {
    uint64_t end_cycle;
    int      extra;
    uint32_t ts_recent;
    uint32_t rcv_nxt;
    size_t   segment;  // j in rx_rule_, whose T_j + 7 is the latest entry
  };
  // Recurrence of interface section 12.6 over every session segment, j of
  // the segment being applied and its c_j
  RxLoadRule rx_rule_;
  size_t     rx_index_   = 0;
  int        rx_removed_ = 0;
  // Cycle up to which every session segment has its final c_j: a segment
  // still waiting for its ingress verdict can be taken out again
  uint64_t   rx_rule_known() const;
  std::vector<uint64_t> control_starts_;  // /S/ of every engine control segment
  std::map<int, std::vector<TsecrStep>> tsecr_steps_;
  std::map<int, size_t>                 tsecr_floor_;  // step of the previous control segment
  void check_tsecr(int session, const Segment& segment, uint64_t start);
  uint64_t                   rx_queued_id_ = 0;  // last frame handed to XGMII RX
  uint64_t                   rx_done_id_   = 0;  // last frame ended on XGMII RX
  int                        hook_ = 0;
  bool                       trace_ = false;
  bool                       rx_log_ = false;
  uint64_t                   rxp_run_start_ = 0;
  size_t                     rxp_run_bytes_ = 0;
  bool                       rxp_in_frame_ = false;
  unsigned                   rxp_session_ = 0;
};

}  // namespace tmb_tcp_tb
