// =============================================================================
// model_order.h : reference model of the order port
// =============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <optional>
#include <string>
#include <vector>

#include "packet.h"

namespace tmb_tb {

// =============================================================================
// Codes and configuration
// =============================================================================

enum AdmissionCode : uint8_t {
  ADM_ACCEPTED   = 0,
  ADM_NOT_EST    = 1,
  ADM_TEMPLATE   = 2,
  ADM_NO_CONTEXT = 3,
  ADM_WINDOW     = 4,
  ADM_RING       = 5,
  ADM_PAUSED     = 6,
  ADM_TAG_BUSY   = 7,
  ADM_CHANGE     = 8
};

enum EndCode : uint8_t {
  END_COMMITTED  = 0,
  END_ABORT      = 1,
  END_SILENT     = 2,
  END_LATE_FIELD = 3,
  END_TEMPLATE   = 4,
  END_STALE      = 5,
  END_WINDOW     = 6,
  END_CLOSED     = 7
};

enum DecisionOp : uint8_t { DEC_COMMIT = 0, DEC_ABORT = 1, DEC_CHANGE = 2 };

const char* admission_name(unsigned code);
const char* end_name(unsigned code);

constexpr int    TEMPLATE_BYTES  = 128;
constexpr int    TEMPLATE_FIELDS = 8;
constexpr int    CONTEXTS        = 4;
constexpr int    RING_BYTES      = 4096;
constexpr int    HEADER_BYTES    = 54;
constexpr int    HEADER_TS_BYTES = 66;

struct TemplateModel {
  bool                               valid = false;
  std::array<uint8_t, TEMPLATE_BYTES> payload{};
  int                                length = 0;
  bool                               compensation = false;
  int                                comp_offset = 0;
  uint8_t                            field_enable = 0;
  std::array<int, TEMPLATE_FIELDS>   field_offset{};
  std::array<int, TEMPLATE_FIELDS>   field_length{};
  int                                in_use = 0;

  uint16_t sum() const;         // one's-complement sum of LEN bytes
  bool     layout_good() const;  // publish rules
};

struct UrgencyModel {
  uint8_t pcp = 0;
  bool    dei = false;
  uint8_t dscp = 0;
};

struct GlobalModel {
  Mac                         local_mac{};
  uint32_t                    local_ip = 0;
  uint16_t                    rcv_window = 0xFFFF;
  bool                        dscp_enable = false;
  std::array<UrgencyModel, 8> urgency{};
};

// Urgency table in force from one cycle on
struct UrgencyConfig {
  uint64_t                    from_cycle = 0;
  std::array<UrgencyModel, 8> urgency{};
};

// Peer and tag fields of a session in force from one cycle on
struct SessionConfig {
  uint64_t from_cycle = 0;
  Mac      peer_mac{};
  uint32_t peer_ip = 0;
  uint16_t peer_port = 0;
  int      tag_mode = 0;
  uint16_t vid = 0;
  uint16_t svid = 0;
};

struct SessionModel {
  // Configuration
  Mac      peer_mac{};
  uint32_t peer_ip = 0;
  uint16_t peer_port = 0;
  int      tag_mode = 0;  // 0 none, 1 C-tag, 2 S-tag and C-tag
  uint16_t vid = 0;
  uint16_t svid = 0;
  bool     spec_enable = true;
  bool     ts_enable = false;

  // Connection, as seen on the wire
  bool     established = false;
  uint16_t local_port = 0;
  uint32_t next_seq = 0;      // sequence of the next committed order
  uint32_t snd_una = 0;       // highest ACK sent by the peer
  uint32_t rcv_nxt = 0;       // next peer byte
  uint32_t peer_window = 0;   // bytes, after scaling
  bool     ts_agreed = false;
  uint32_t ts_recent = 0;     // peer TSval last sent
  uint32_t cwnd = 4380;       // initial window assumed by the model

  std::array<TemplateModel, 4> templates{};

  // Configuration writes logged by the tests, oldest first
  std::vector<SessionConfig> config_log;
};

// =============================================================================
// Orders
// =============================================================================

struct FieldEvent {
  int      index = 0;
  uint64_t value = 0;
  uint64_t cycle = 0;
};

struct DecisionEvent {
  DecisionOp op = DEC_COMMIT;
  int        tpl = 0;
  uint64_t   cycle = 0;
  bool       waiting = false;     // change not yet in the admission pipeline
  bool       replaced = false;    // not used: a second change is checked after the first
  bool       admitted = false;    // change passed its second admission
  bool       taken = false;       // change in time and admitted, the order uses it
  bool       field_wait = false;  // a field came while a change waited (TEMPLATE)
  uint64_t   entry = 0;           // cycle the change entered the pipeline
};

// One admitted order as the model sees it.
struct OrderModel {
  uint8_t  tag = 0;
  int      session = 0;
  int      tpl = 0;
  int      urgency = 0;
  uint64_t request_cycle = 0;
  uint8_t  admission = ADM_ACCEPTED;
  bool     spec = true;
  TemplateModel descriptor;   // latched at admission
  int      header = HEADER_BYTES;

  // Session configuration, latched at admission and taken again at the start
  Mac      peer_mac{};
  uint32_t peer_ip = 0;
  uint16_t peer_port = 0;
  int      tag_mode = 0;
  uint16_t vid = 0;
  uint16_t svid = 0;

  // Urgency values of the offer cycle, taken at the start when the test
  // logs urgency writes; otherwise the table as it stands is used
  bool         urgency_taken = false;
  UrgencyModel urgency_values;

  std::vector<FieldEvent>    fields;
  std::vector<DecisionEvent> decisions;

  // Filled from the observed start. A change of template in S or S+1
  // withdraws the granted frame, and the order is granted again.
  bool     started = false;
  uint64_t start = 0;          // cycle S
  std::vector<uint64_t> withdrawn_starts;
  bool     grant_withdrawn = false;  // STALE, WINDOW or CLOSED met the grant
  int      start_lane = -1;    // lane of /S/
  uint32_t seq = 0;
  uint32_t tsval = 0;          // TSval seen on the wire, not modelled

  // End without wire activity reported by the design and accepted by the
  // test (STALE, WINDOW, CLOSED); 0xff when none
  uint8_t  forced_end = 0xff;

  // Outcome
  bool     ended = false;
  uint8_t  end_code = END_COMMITTED;
  uint64_t end_cycle = 0;
};

// Expected outcome of a started order.
struct Outcome {
  uint8_t  code = END_COMMITTED;
  uint64_t cause_cycle = 0;    // cycle of the accepted abort, late field or change
  bool     on_wire = true;     // /S/ reaches the wire
  uint64_t error_by = 0;       // /E/ must be on the wire by this cycle
  bool     error_exact = false; // error_by is the exact cycle (decision abort)
};

class OrderReference {
 public:
  GlobalModel                  global;
  std::array<SessionModel, 64> sessions{};

  // Admission of a request transferred in cycle `cycle`, against the live
  // contexts the model holds. Returns the code and, when accepted, latches
  // the order.
  uint8_t admit(uint8_t tag, int session, int tpl, int urgency, uint64_t cycle,
                const std::array<bool, 8>& paused_priorities);
  OrderModel*       live(uint8_t tag);
  // Latches a request the design accepted although the model's credits
  // refused it, for tests that allow the credits some slack
  void              accept(uint8_t tag, int session, int tpl, int urgency, uint64_t cycle);
  const std::vector<OrderModel>& history() const { return history_; }
  int               live_count() const { return int(live_.size()); }
  std::vector<const OrderModel*> live_orders() const {
    std::vector<const OrderModel*> out;
    for (const auto& entry : live_) out.push_back(&entry.second);
    return out;
  }
  int               live_in_session(int session) const;
  uint32_t          reserved(int session) const;

  // Stimulus transfers. A change is admitted against the priorities paused
  // in its cycle.
  void field(uint8_t tag, int index, uint64_t value, uint64_t cycle);
  void decision(uint8_t tag, DecisionOp op, int tpl, uint64_t cycle,
                const std::array<bool, 8>& paused_priorities = {});

  // Last cycle, counted from S, in which a change of template is taken
  // (one cycle before the beat of IP total length leaves)
  int change_last_offset = 1;

  // End of every cycle's transfers: a change enters the admission pipeline
  // in its own cycle when no request is transferred and no earlier change
  // waits, and otherwise in the next cycle
  void tick(uint64_t cycle, const std::array<bool, 8>& paused_priorities = {});

  // Logs the session's configuration as written by an APB access in cycle
  // `access`, in force from the next cycle
  void config_written(int session, uint64_t access);
  // Configuration in force in cycle `cycle`
  bool config_at(int session, uint64_t cycle, SessionConfig& config) const;
  // Logs the urgency table as written by an APB access in cycle `access`,
  // in force from the next cycle, and the table in force in a cycle
  void         urgency_written(uint64_t access);
  UrgencyModel urgency_at(int urgency, uint64_t cycle) const;
  std::vector<UrgencyConfig> urgency_log;
  // Cycle in which a started order's frame was offered to the scheduler
  uint64_t offer_cycle(const OrderModel& order) const;

  // Observed start: binds the sequence number of the order.
  void started(uint8_t tag, uint64_t start_cycle);
  void lane_seen(uint8_t tag, int lane);

  // Beat deadlines for an order with a known start
  static int beat_of(int frame_byte) { return frame_byte / 8; }
  uint64_t   field_deadline(const OrderModel& order, int index) const;
  uint64_t   decision_deadline(const OrderModel& order) const;  // D, any lane
  uint64_t   fcs_cycle(const OrderModel& order) const;          // F, by /S/ lane
  int        wire_length(const OrderModel& order) const;        // L, after tagging
  int        tag_bytes(int session) const;
  static int tag_bytes(const OrderModel& order);

  static int source_beats(const OrderModel& order);

  // Sequence number bound at beat 4: the session's next sequence plus every
  // earlier started order of the session that the model commits.
  uint32_t bound_seq(const OrderModel& order) const;

  // Expected outcome from the events so far.
  Outcome outcome(const OrderModel& order) const;

  // Frame bytes without FCS: untagged as built, then as on the wire.
  Bytes untagged_frame(const OrderModel& order) const;
  // The interface specification does not say whether the predicted checksum
  // of compensation mode counts the template's bytes at the compensation
  // offset or zero there. Set, the model takes zero.
  bool  comp_zero_prediction = false;
  // Known failure: the design ignores a late field that meets a commit in
  // one cycle. Set by runs that step around it, so that they keep checking
  // everything else.
  bool  late_field_meets_commit_ignored = false;
  Bytes wire_frame(const OrderModel& order) const;
  Bytes tag_frame(const Bytes& untagged, int session, int urgency) const;
  Bytes tag_frame(const Bytes& untagged, int tag_mode, uint16_t vid, uint16_t svid,
                  int urgency) const;
  Bytes tag_frame(const Bytes& untagged, int tag_mode, uint16_t vid, uint16_t svid,
                  const UrgencyModel& values) const;

  // Ends an order; committed orders advance the session sequence.
  void end(uint8_t tag, uint8_t code, uint64_t cycle);

  // Reset closes every session, retracts every template and drops orders.
  void reset();

 private:
  void enter_change(OrderModel& order, DecisionEvent& event, uint64_t cycle,
                    const std::array<bool, 8>& paused_priorities);

  std::map<uint8_t, OrderModel> live_;
  std::vector<OrderModel>       history_;
  std::vector<std::pair<uint8_t, uint64_t>> waiting_changes_;  // tag and cycle, oldest first
  std::vector<std::pair<uint64_t, uint64_t>> built_;  // start and offer of the next frame
  uint64_t                      last_request_ = ~0ull;
  uint64_t                      last_entry_ = ~0ull;
};

}  // namespace tmb_tb
