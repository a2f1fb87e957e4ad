// =============================================================================
// tmb_tcp_pkg.sv : TCB, event and pipeline types
// =============================================================================

package tmb_tcp_pkg;
  import tmb_pkg::*;

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int TCB_W = 512;
  localparam int DEFAULT_MSS = 536;
  localparam logic [31:0] CWND_CAP = 32'h4000_0000;
  localparam logic [31:0] SSTHRESH_INIT = 32'hFFFF_FFFF;

  // ===========================================================================
  // Events
  // ===========================================================================

  typedef enum logic [2:0] {
    EV_SEG     = 3'd0,
    EV_COMMIT  = 3'd1,
    EV_TIMER   = 3'd2,
    EV_OPEN    = 3'd3,
    EV_CLOSE   = 3'd4,
    EV_RESET   = 3'd5,
    EV_FIN     = 3'd6,
    EV_REFRESH = 3'd7
  } tmb_tcp_ev_e;

  typedef struct packed {
    logic [15:0] local_port;
    logic [31:0] iss;
    logic [31:0] ts_offset;
  } tmb_tcp_open_t;

  typedef struct packed {
    tmb_tcp_ev_e          kind;
    logic [SESSION_W-1:0] session;
    tmb_seg_t             seg;
    tmb_commit_t          commit;
    tmb_timer_kind_e      tmr;
    tmb_tcp_open_t        open;
  } tmb_tcp_ev_t;

  // ===========================================================================
  // TCB row (fields not held in the mirror)
  // ===========================================================================

  typedef struct packed {
    logic [31:0]       snd_wnd;
    logic [31:0]       snd_wl1;
    logic [31:0]       snd_wl2;
    logic [31:0]       cwnd;
    logic [31:0]       ssthresh;
    logic [31:0]       ca_acked;
    logic [31:0]       recover;
    logic [31:0]       rtt_seq;
    logic [31:0]       rtt_start;
    logic [31:0]       srtt8;            // ticks, 3 fraction bits
    logic [31:0]       rttvar4;          // ticks, 2 fraction bits
    logic [31:0]       rto_deadline;     // wanted expiry tick
    logic [31:0]       rto_timer;        // expiry tick of the armed RETX or TIME_WAIT
    logic [31:0]       last_rx;
    logic [TICK_W-1:0] rto;
    logic [3:0]        snd_wscale;
    logic [1:0]        dupacks;
    logic [3:0]        backoff;
    logic [3:0]        persist_backoff;
    logic              in_recovery;
    logic              rto_recovery;     // timeout recovery, below recover
    logic              rtt_active;
    logic              rtt_valid;
    logic              rto_armed;
    logic              persist_armed;
    logic              fin_acked;
    logic              ka_en;
    logic [3:0]        ka_probes;        // unanswered keepalive probes
    logic [13:0]       spare;
  } tmb_tcb_t;

  // ===========================================================================
  // Congestion control operations
  // ===========================================================================

  typedef enum logic [2:0] {
    CC_NONE    = 3'd0,
    CC_INIT    = 3'd1,  // connection established
    CC_NEW_ACK = 3'd2,  // snd_una advanced outside recovery
    CC_DUP     = 3'd3,  // duplicate ACK below the threshold or in recovery
    CC_FAST    = 3'd4,  // third duplicate ACK
    CC_PARTIAL = 3'd5,  // snd_una advanced below the recovery point
    CC_EXIT    = 3'd6,  // recovery point covered
    CC_RTO     = 3'd7   // retransmit timeout
  } tmb_cc_op_e;

  typedef enum logic [1:0] {
    RTO_KEEP = 2'd0,
    RTO_SAMPLE = 2'd1,
    RTO_BACKOFF = 2'd2,
    RTO_INIT = 2'd3
  } tmb_rto_op_e;

  // Inputs of the congestion and RTO datapath, taken in stage B.
  typedef struct packed {
    tmb_cc_op_e        op;
    tmb_rto_op_e       rto_op;
    logic              first_loss;  // first timeout of a backoff series
    logic [31:0]       acked;
    logic [31:0]       flight;      // before the event
    logic [31:0]       flight_new;  // after the event
    logic [31:0]       smss;
    logic [31:0]       snd_wnd;     // after the event
    logic [31:0]       cwnd;
    logic [31:0]       ssthresh;
    logic [31:0]       ca_acked;
    logic [31:0]       rtt;         // sample in ticks
    logic [31:0]       srtt8;
    logic [31:0]       rttvar4;
    logic              rtt_valid;
    logic [TICK_W-1:0] rto;
    logic [TICK_W-1:0] rto_init;
    logic [TICK_W-1:0] rto_min;
    logic [TICK_W-1:0] rto_max;
  } tmb_cc_in_t;

  typedef struct packed {
    logic [31:0]       cwnd;
    logic [31:0]       ssthresh;
    logic [31:0]       ca_acked;
    logic [31:0]       srtt8;
    logic [31:0]       rttvar4;
    logic              rtt_valid;
    logic [TICK_W-1:0] rto;
    logic [31:0]       win_credit;
  } tmb_cc_out_t;

  // ===========================================================================
  // Write-back actions
  // ===========================================================================

  typedef struct packed {
    logic              ev_established;
    logic              ev_closed;
    logic              ev_reset_rcvd;
    logic              ev_timeout;
    logic              ev_keepalive;
    logic              cam_set;
    logic              cam_clear;
    logic              rxctl_open;
    logic [31:0]       rcv_nxt;
    logic              tmr_valid;
    tmb_timer_kind_e   tmr_kind;
    logic [TICK_W-1:0] tmr_delay;
    logic              arm_keepalive;
    logic              arm_time_wait;
    logic              arm_persist;
    logic              cancel_persist;
    logic              req_syn;
    logic              req_fin;
    logic              req_rst;
    logic              req_ack;
    logic              req_probe;
    logic              retx;
    logic              retx_range;       // new range end in timeout recovery
    logic              retx_restart;     // retransmit point back to snd_una
    logic              st_retx_timeout;
    logic              st_rst_rcvd;
    logic              commit_wb;
    logic              set_fin_sent;
    logic              set_close_pending;
    logic              clr_close_pending;
    logic              write_tcb;
    logic              write_mirror;
  } tmb_tcp_act_t;

  // Stage A results, registered into stage B.
  typedef struct packed {
    logic [31:0]       flight;
    logic              ack_ok;
    logic              ack_new;
    logic              ack_beyond;
    logic              fin_ack;
    logic [31:0]       acked;
    logic [31:0]       win_scaled;
    logic              wl_upd;
    logic              dup;
    logic              fast;
    logic              recov_cover;
    logic              synack;
    logic              rst_ok_syn_sent;
    logic              rtt_ts_ok;
    logic [31:0]       rtt_ts;
    logic              rtt_tm_ok;
    logic [31:0]       rtt_tm;
    logic              ts_newer;
    logic [31:0]       idle;
    logic              rto_pending;
    logic [31:0]       rto_left;
    logic [TICK_W-1:0] rto_back;
    logic [TICK_W-1:0] persist_delay;
    logic              ka_due;
    logic              ka_limit;
    logic [TICK_W-1:0] ka_left;
    logic              tw_due;
    logic              fin_again;        // the peer's FIN sent again
    logic              commit_match;
    logic [31:0]       commit_max;
    logic [31:0]       deadline_new;
    logic [15:0]       peer_mss;
    logic [31:0]       flight_acked;
    logic [31:0]       flight_commit;
  } tmb_tcp_flags_t;

  // Pipeline context carried from stage A to write-back.
  typedef struct packed {
    tmb_tcp_ev_t  ev;
    tmb_mirror_t  mir;
    tmb_tcb_t     tcb;
    logic [31:0]  ts;
    logic         fin_sent;
    logic         close_pending;
    logic         ts_en;
    logic         ws_en;
    tmb_tcp_act_t act;
  } tmb_tcp_ctx_t;

  // Retransmit request taken by the retransmit buffer
  typedef struct packed {
    logic                 valid;
    logic [SESSION_W-1:0] session;
    logic [31:0]          seq;
  } tmb_retx_acc_t;

  // ===========================================================================
  // Control segments
  // ===========================================================================

  typedef enum logic [2:0] {
    SEG_NONE  = 3'd0,
    SEG_SYN   = 3'd1,
    SEG_ACK   = 3'd2,
    SEG_DUP   = 3'd3,
    SEG_FIN   = 3'd4,
    SEG_RST   = 3'd5,
    SEG_PROBE = 3'd6
  } tmb_ctrl_seg_e;

  // Fields of one control segment, gathered from the tables of its session
  typedef struct packed {
    tmb_ctrl_seg_e        kind;
    logic [SESSION_W-1:0] session;
    logic [47:0]          dst_mac;
    logic [47:0]          src_mac;
    logic [31:0]          src_ip;
    logic [31:0]          dst_ip;
    logic [15:0]          src_port;
    logic [15:0]          dst_port;
    logic [31:0]          snd_una;
    logic [31:0]          snd_max;
    logic                 fin_sent;
    logic [31:0]          rcv_nxt;
    logic [31:0]          ts_now;
    logic [31:0]          ts_offset;
    logic [31:0]          ts_recent;
    logic                 ts_opt;
    logic                 ws_opt;
    logic [15:0]          mss;
    logic [3:0]           wscale;
    logic [15:0]          window;
    tmb_urgency_t         prio;
    logic                 dscp_en;
    tmb_sess_cfg_t        scfg;
  } tmb_ctrl_gather_t;

  // ===========================================================================
  // Retransmit piece
  // ===========================================================================

  localparam logic [15:0] RETX_PAYLOAD_MAX = 16'd1460;
  localparam logic [15:0] RETX_PAYLOAD_MAX_TS = 16'd1448;

  // SMSS cut to the payload of one retransmitted frame, so that a request is
  // never sent in part
  function automatic logic [15:0] retx_piece(logic [15:0] peer_mss, logic ts_ok);
    logic [15:0] cap;
    cap = ts_ok ? RETX_PAYLOAD_MAX_TS : RETX_PAYLOAD_MAX;
    return (peer_mss < cap) ? peer_mss : cap;
  endfunction

  // ===========================================================================
  // Serial arithmetic
  // ===========================================================================

  function automatic logic seq_lt(logic [31:0] a, logic [31:0] b);
    return (a - b) > 32'h7FFF_FFFF;
  endfunction

  function automatic logic seq_le(logic [31:0] a, logic [31:0] b);
    return (b - a) <= 32'h7FFF_FFFF;
  endfunction

  // ===========================================================================
  // Carry-save sums
  // ===========================================================================

  // Three- and four-operand sums are reduced to two vectors by full adders and
  // then take one carry-propagate add, because chained adds take about 1.1 ns
  // each at the slow corner. A subtracted operand is inverted, and its +1 goes
  // into the free low bit of the shifted carry vector.

  // a + b - c, modulo 2^32
  function automatic logic [31:0] sum_ab_less_c(logic [31:0] a, logic [31:0] b, logic [31:0] c);
    logic [31:0] nc;
    logic [31:0] sum;
    logic [31:0] carry;
    nc    = ~c;
    sum   = a ^ b ^ nc;
    carry = {((a & b) | (a & nc) | (b & nc)) << 1} | 32'd1;
    return sum + carry;
  endfunction

  // a + b - c - d, modulo 2^32
  function automatic logic [31:0] sum_ab_less_cd(logic [31:0] a, logic [31:0] b, logic [31:0] c,
                                                 logic [31:0] d);
    logic [31:0] nc;
    logic [31:0] nd;
    logic [31:0] sum1;
    logic [31:0] carry1;
    logic [31:0] sum2;
    logic [31:0] carry2;
    nc     = ~c;
    nd     = ~d;
    sum1   = a ^ b ^ nc;
    carry1 = {((a & b) | (a & nc) | (b & nc)) << 1} | 32'd1;
    sum2   = sum1 ^ carry1 ^ nd;
    carry2 = {((sum1 & carry1) | (sum1 & nd) | (carry1 & nd)) << 1} | 32'd1;
    return sum2 + carry2;
  endfunction

  // ===========================================================================
  // Lowest set bit of a session vector, with a found flag on top
  // ===========================================================================

  // Groups of eight at full size, two groups below 16 sessions
  localparam int PICK_GROUP = (SESSIONS >= 16) ? 8 : SESSIONS / 2;
  localparam int PICK_GROUPS = SESSIONS / PICK_GROUP;
  localparam int PICK_GROUP_W = $clog2(PICK_GROUP);
  localparam int PICK_SEL_W = (PICK_GROUPS > 1) ? $clog2(PICK_GROUPS) : 1;

  // Groups of eight are encoded in parallel and the lowest group with a set
  // bit selects its index, so the encoder is two short chains and a mux
  // rather than one chain over all sessions.
  function automatic logic [SESSION_W:0] first_set(logic [SESSIONS-1:0] vec);
    logic [           PICK_GROUPS-1:0]                   group_any;
    logic [           PICK_GROUPS-1:0][PICK_GROUP_W-1:0] group_index;
    logic [PICK_SEL_W-1:0]                               group;
    for (int g = 0; g < PICK_GROUPS; g++) begin
      group_any[g]   = |vec[g*PICK_GROUP+:PICK_GROUP];
      group_index[g] = '0;
      for (int i = PICK_GROUP - 1; i >= 0; i--) begin
        if (vec[g*PICK_GROUP+i]) group_index[g] = PICK_GROUP_W'(unsigned'(i));
      end
    end
    group = '0;
    for (int g = PICK_GROUPS - 1; g >= 0; g--) begin
      if (group_any[g]) group = PICK_SEL_W'(unsigned'(g));
    end
    return {|group_any, SESSION_W'({group, group_index[group]})};
  endfunction

endpackage
