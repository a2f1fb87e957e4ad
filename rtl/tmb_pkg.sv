// =============================================================================
// tmb_pkg.sv : configuration, codes and inter-unit structs
// =============================================================================

package tmb_pkg;

  // ===========================================================================
  // Configuration
  // ===========================================================================

  // The session count of a build. A reduced build (8 sessions) is made by
  // defining TMB_SESSIONS, and every session width and table follows it.
`ifndef TMB_SESSIONS
`define TMB_SESSIONS 64
`endif

  typedef struct packed {
    int unsigned sessions;
    int unsigned templates;
    int unsigned template_bytes;
    int unsigned fields;
    int unsigned contexts;
    int unsigned ring_bytes;
    int unsigned reorder_slots;
    int unsigned reorder_slot_bytes;
    int unsigned cam_entries;
    int unsigned ingress_bytes;
    int unsigned host_fifo_bytes;
    int unsigned icmp_bytes;
  } tmb_cfg_t;

  localparam tmb_cfg_t TMB_CFG = '{
      sessions: `TMB_SESSIONS,
      templates: 4,
      template_bytes: 128,
      fields: 8,
      contexts: 4,
      ring_bytes: 4096,
      reorder_slots: 8,
      reorder_slot_bytes: 2048,
      cam_entries: `TMB_SESSIONS,
      ingress_bytes: 8192,
      host_fifo_bytes: 4096,
      icmp_bytes: 2048
  };

  localparam int SESSIONS = TMB_CFG.sessions;
  // A per-session table takes the RAM macros of its depth at the full size
  // in every build, so a reduced build is laid out with the macros of the
  // full one rather than with its tables in flops
  localparam int FULL_SESSIONS = 64;
  localparam int SESSION_W = $clog2(SESSIONS);
  localparam int TPL_W = 2;
  localparam int FIELD_W = 3;
  localparam int CTX_W = 2;
  localparam int TAG_W = 8;
  localparam int URG_W = 3;
  localparam int SEQ_W = 32;
  localparam int RING_W = 13;  // 0 .. 4096 inclusive
  localparam int FLEN_W = 11;  // frame bytes, up to 1522 plus tags
  localparam int PLEN_W = 11;  // TCP payload bytes
  localparam int TICK_W = 24;  // timer deadlines in ticks

  localparam int CONTEXTS = 4;

  // ===========================================================================
  // Order port codes
  // ===========================================================================

  typedef enum logic [1:0] {
    DEC_COMMIT = 2'd0,
    DEC_ABORT  = 2'd1,
    DEC_CHANGE = 2'd2
  } tmb_dec_op_e;

  typedef enum logic [3:0] {
    ADM_ACCEPTED   = 4'd0,
    ADM_NOT_EST    = 4'd1,
    ADM_TEMPLATE   = 4'd2,
    ADM_NO_CONTEXT = 4'd3,
    ADM_WINDOW     = 4'd4,
    ADM_RING       = 4'd5,
    ADM_PAUSED     = 4'd6,
    ADM_TAG_BUSY   = 4'd7,
    ADM_CHANGE     = 4'd8
  } tmb_adm_code_e;

  typedef enum logic [3:0] {
    END_COMMITTED  = 4'd0,
    END_ABORT      = 4'd1,
    END_SILENT     = 4'd2,
    END_LATE_FIELD = 4'd3,
    END_TEMPLATE   = 4'd4,
    END_STALE      = 4'd5,
    END_WINDOW     = 4'd6,
    END_CLOSED     = 4'd7
  } tmb_end_code_e;

  // ===========================================================================
  // Order port payloads (tdata of the four strategy channels)
  // ===========================================================================

  typedef struct packed {
    logic [TAG_W-1:0]     tag;
    logic [SESSION_W-1:0] session;
    logic [TPL_W-1:0]     tpl;
    logic [URG_W-1:0]     urgency;
  } tmb_ord_req_t;

  // Field byte i is value[8*i +: 8] and goes to template offset + i.
  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic [FIELD_W-1:0] index;
    logic [63:0]        value;
  } tmb_ord_fld_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    tmb_dec_op_e      op;
    logic [TPL_W-1:0] tpl;
  } tmb_ord_dec_t;

  typedef struct packed {
    logic             adm_valid;
    logic [TAG_W-1:0] adm_tag;
    tmb_adm_code_e    adm_code;
    logic             start_valid;
    logic [TAG_W-1:0] start_tag;
    logic             end_valid;
    logic [TAG_W-1:0] end_tag;
    tmb_end_code_e    end_code;
    logic [SEQ_W-1:0] end_seq;
  } tmb_ord_sts_t;

  // ===========================================================================
  // Host stream side bands
  // ===========================================================================

  typedef enum logic [1:0] {
    TAG_NONE = 2'd0,
    TAG_CTAG = 2'd1,
    TAG_STAG = 2'd2
  } tmb_tag_mode_e;

  typedef struct packed {
    tmb_tag_mode_e tag_mode;
    logic [11:0] vid;
    logic [11:0] svid;
    logic [URG_W-1:0] urgency;
  } tmb_htx_user_t;

  typedef struct packed {
    logic       fcs_ok;
    logic [1:0] vlans;
  } tmb_hrx_user_t;

  // ===========================================================================
  // Register-held configuration
  // ===========================================================================

  typedef enum logic [1:0] {
    PAUSE_OFF = 2'd0,
    PAUSE_X   = 2'd1,
    PAUSE_PFC = 2'd2
  } tmb_pause_mode_e;

  typedef struct packed {
    logic [2:0] pcp;
    logic       dei;
    logic [5:0] dscp;
  } tmb_urgency_t;

  typedef struct packed {
    logic [31:0] rate;   // bytes per cycle, 16.16 fixed point
    logic [15:0] burst;  // bytes
  } tmb_bucket_t;

  typedef struct packed {
    logic [47:0]        local_mac;
    logic [31:0]        local_ip;
    logic [15:0]        port_base;
    tmb_pause_mode_e    pause_mode;
    logic               dscp_en;  // rewrite DSCP of IPv4 frames
    tmb_urgency_t [7:0] urgency;
    logic [URG_W-1:0]   ctrl_urgency;
    tmb_bucket_t        retx_bucket;
    tmb_bucket_t        ctrl_bucket;
    tmb_bucket_t        host_bucket;
    logic [15:0]        pause_quanta;
    logic [12:0]        xoff_mark;        // ingress bytes / 32
    logic [12:0]        xon_mark;
    logic [15:0]        mss;              // advertised to the peer
    logic [3:0]         wscale;           // advertised to the peer
    logic [15:0]        rcv_window;       // unscaled window field
    logic [15:0]        tick_cycles;      // timer tick length
    logic [TICK_W-1:0]  rto_init;
    logic [TICK_W-1:0]  rto_min;
    logic [TICK_W-1:0]  rto_max;
    logic [3:0]         backoff_limit;
    logic [TICK_W-1:0]  delack_ticks;
    logic [3:0]         delack_segs;
    logic [TICK_W-1:0]  keepalive_ticks;  // 0 disables keepalive
    logic [3:0]         keepalive_probes; // 0 probes without a limit
    logic [TICK_W-1:0]  persist_ticks;
    logic [TICK_W-1:0]  time_wait_ticks;
    logic [15:0]        stale_cycles;
    logic [31:0]        subnet_mask;
    logic [31:0]        gateway;
    logic [15:0]        arp_interval;     // ticks between ARP requests
    logic [3:0]         arp_retries;      // requests after the first
    logic [TICK_W-1:0]  arp_lifetime;
    logic [TICK_W-1:0]  arp_refresh;
  } tmb_glb_cfg_t;

  // Reset values of the global configuration registers. Units that keep a
  // local copy of glb_cfg reset it to the same record.
  function automatic tmb_glb_cfg_t glb_cfg_reset_value();
    tmb_glb_cfg_t cfg;
    cfg                 = '0;
    cfg.port_base       = 16'hC000;
    cfg.mss             = 16'd1460;
    cfg.wscale          = 4'd7;
    cfg.rcv_window      = 16'hFFFF;
    cfg.tick_cycles     = 16'd3906;           // 10 us
    cfg.rto_init        = TICK_W'(100000);    // 1 s
    cfg.rto_min         = TICK_W'(20000);     // 200 ms
    cfg.rto_max         = TICK_W'(6000000);   // 60 s
    cfg.backoff_limit   = 4'd8;
    cfg.delack_ticks    = TICK_W'(4000);      // 40 ms
    cfg.delack_segs     = 4'd2;
    cfg.keepalive_probes = 4'd9;
    cfg.persist_ticks   = TICK_W'(20000);     // 200 ms
    cfg.time_wait_ticks = TICK_W'(6000000);   // 60 s
    cfg.pause_quanta    = 16'hFFFF;
    cfg.xoff_mark       = 13'd160;
    cfg.xon_mark        = 13'd96;
    cfg.arp_interval    = 16'd100;            // 1 ms
    cfg.arp_retries     = 4'd3;
    cfg.arp_lifetime    = TICK_W'(6000000);   // 60 s
    cfg.arp_refresh     = TICK_W'(5000000);   // 50 s
    for (int c = 0; c < 8; c++) cfg.urgency[c].pcp = 3'(unsigned'(c));
    return cfg;
  endfunction

  localparam tmb_glb_cfg_t GLB_CFG_RESET = glb_cfg_reset_value();

  typedef struct packed {
    logic [47:0]      peer_mac;
    logic [31:0]      peer_ip;
    logic [15:0]      peer_port;
    tmb_tag_mode_e    tag_mode;
    logic [11:0]      vid;
    logic [11:0]      svid;
    logic             spec_en;
    logic             ts_en;
    logic             ws_en;
    logic [URG_W-1:0] urgency;    // class of engine control and retransmit frames
  } tmb_sess_cfg_t;

  // ===========================================================================
  // Connection state
  // ===========================================================================

  typedef enum logic [3:0] {
    TCP_CLOSED      = 4'd0,
    TCP_SYN_SENT    = 4'd1,
    TCP_ESTABLISHED = 4'd2,
    TCP_FIN_WAIT_1  = 4'd3,
    TCP_FIN_WAIT_2  = 4'd4,
    TCP_CLOSING     = 4'd5,
    TCP_TIME_WAIT   = 4'd6,
    TCP_CLOSE_WAIT  = 4'd7,
    TCP_LAST_ACK    = 4'd8
  } tmb_tcp_state_e;

  // Per-session flops written back by the TCB pipeline. Every unit that builds
  // or admits segments reads these.
  typedef struct packed {
    tmb_tcp_state_e    state;
    logic [15:0]       epoch;        // bumps on every open
    logic [15:0]       local_port;
    logic [SEQ_W-1:0]  snd_una;
    logic [SEQ_W-1:0]  snd_max;
    logic [31:0]       win_credit;   // min(peer window, cwnd) less flight, floor 0
    logic [RING_W-1:0] ring_credit;  // ring bytes free above snd_max, after pins
    logic [15:0]       peer_mss;
    logic              ts_ok;
    logic [31:0]       ts_recent;
    logic [31:0]       ts_offset;
  } tmb_mirror_t;

  // Receive sequence space held by tmb_tcp_rx.
  typedef struct packed {
    logic [SEQ_W-1:0] rcv_nxt;
    logic             fin_rcvd;
  } tmb_rx_mirror_t;

  // ===========================================================================
  // Per-session table write-backs
  // ===========================================================================

  // The owner of a per-session table sends every write on one of these in the
  // cycle its own entry takes the new value. A consumer keeps its own copy of
  // the fields it uses and loads it on the same edge, so the copy always
  // equals the owner's entry.
  typedef struct packed {
    logic [SESSION_W-1:0] session;
    tmb_sess_cfg_t        rec;
  } tmb_sess_cfg_wr_t;

  typedef struct packed {
    logic [SESSION_W-1:0] session;
    tmb_mirror_t          rec;
  } tmb_mirror_wr_t;

  typedef struct packed {
    logic [SESSION_W-1:0] session;
    tmb_rx_mirror_t       rec;
  } tmb_rx_mirror_wr_t;

  // tmb_tcp_rx writes rcv_nxt from its header stage and from control events
  // in the same cycle. Lane 1 is applied after lane 0.
  localparam int RXM_LANES = 2;

  localparam tmb_sess_cfg_t SESS_CFG_RESET = '{
      peer_mac: '0,
      peer_ip: '0,
      peer_port: '0,
      tag_mode: TAG_NONE,
      vid: '0,
      svid: '0,
      spec_en: 1'b1,
      ts_en: 1'b1,
      ws_en: 1'b1,
      urgency: '0
  };

  // ===========================================================================
  // Transmit stream between sources, scheduler, tagger and MAC
  // ===========================================================================

  typedef enum logic [2:0] {
    CLS_MACCTL = 3'd0,
    CLS_SPEC   = 3'd1,
    CLS_RETX   = 3'd2,
    CLS_CTRL   = 3'd3,
    CLS_HOST   = 3'd4
  } tmb_class_e;

  // Frame descriptor presented with beat 0. len counts bytes before tagging
  // and without FCS. prio holds the urgency table entry of the frame's
  // configuration cycle, which tags, DSCP and the pause gate all use, and
  // dscp_en the DSCP_EN bit of the same cycle.
  typedef struct packed {
    tmb_urgency_t         prio;
    logic                 dscp_en;
    tmb_tag_mode_e        tag_mode;
    logic [11:0]          vid;
    logic [11:0]          svid;
    logic                 no_pause;  // MAC control frames
    logic                 spec;
    logic [CTX_W-1:0]     ctx;
    logic [SESSION_W-1:0] session;
    logic [FLEN_W-1:0]    len;
  } tmb_txd_t;

  // One 8-byte beat. keep is contiguous from lane 0. patch_en flags the 16-bit
  // lanes of an order beat that tmb_tag replaces by the checksum patch of
  // tmb_spec_tx (spec_patch), which arrives registered with the beat.
  typedef struct packed {
    logic [63:0]      data;
    logic [7:0]       keep;
    logic             first;
    logic             last;
    logic             spec;
    logic [CTX_W-1:0] ctx;
    logic [3:0]       patch_en;
  } tmb_txb_t;

  // Checksum patch written into the flagged 16-bit lanes of a beat
  function automatic logic [63:0] beat_patch(input logic [63:0] data, input logic [3:0] patch_en,
                                             input logic [15:0] patch);
    beat_patch = data;
    for (int lane = 0; lane < 4; lane++) begin
      if (patch_en[lane]) beat_patch[16*lane+:16] = patch;
    end
  endfunction

  // Start notice from tmb_tx_sched to tmb_mac, one cycle after the grant.
  typedef struct packed {
    tmb_txd_t          desc;
    logic [FLEN_W-1:0] wire_len;  // after tagging, without FCS
  } tmb_tx_start_t;

  // Abort of order frames, one bit per context. Several contexts can be
  // aborted in one cycle.
  typedef struct packed {logic [CONTEXTS-1:0] select;} tmb_spec_abort_t;

  // Wire outcome of an order frame, from tmb_mac to tmb_spec_tx.
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic             committed;
    logic             silent;
  } tmb_spec_done_t;

  // ===========================================================================
  // Retransmit capture and retransmit requests
  // ===========================================================================

  // seq is the sequence number of lane 0 of the beat, keep marks payload lanes.
  typedef struct packed {
    logic [SESSION_W-1:0] session;
    logic [SEQ_W-1:0]     seq;
    logic [63:0]          data;
    logic [7:0]           keep;
    logic                 first;
    logic                 last;
    logic [CTX_W-1:0]     ctx;
  } tmb_cap_t;

  typedef struct packed {logic [CTX_W-1:0] ctx;} tmb_cap_done_t;

  typedef struct packed {
    logic [SESSION_W-1:0] session;
    logic [SEQ_W-1:0]     seq;
    logic [PLEN_W-1:0]    len;
  } tmb_retx_req_t;

  // Range held by the retransmit builder from its first pass to frame end.
  typedef struct packed {
    logic                 valid;
    logic [SESSION_W-1:0] session;
    logic [SEQ_W-1:0]     start;
  } tmb_retx_pin_t;

  // ===========================================================================
  // Order outcomes between tmb_spec_tx and tmb_tcp_state
  // ===========================================================================

  typedef struct packed {
    logic [SESSION_W-1:0] session;
    logic [15:0]          epoch;
    logic [SEQ_W-1:0]     seq;
    logic [PLEN_W-1:0]    len;
  } tmb_commit_t;

  typedef struct packed {
    logic [SESSION_W-1:0] session;
    logic [PLEN_W-1:0]    len;
  } tmb_commit_wb_t;

  // ===========================================================================
  // Receive path
  // ===========================================================================

  // Beat from tmb_mac to tmb_rx_parse. Preamble and FCS are stripped. error
  // is set on the last beat of a frame with a bad FCS, /E/, runt or oversize.
  typedef struct packed {
    logic [63:0] data;
    logic [7:0]  keep;
    logic        first;
    logic        last;
    logic        error;
  } tmb_rxb_t;

  // Plain 64-bit stream beat between units.
  typedef struct packed {
    logic [63:0] data;
    logic [7:0]  keep;
    logic        last;
  } tmb_axis_t;

  typedef struct packed {
    logic        mss_valid;
    logic [15:0] mss;
    logic        ws_valid;
    logic [3:0]  ws;
    logic        ts_valid;
    logic [31:0] tsval;
    logic [31:0] tsecr;
  } tmb_tcp_opts_t;

  localparam int TCP_FIN = 0;
  localparam int TCP_SYN = 1;
  localparam int TCP_RST = 2;
  localparam int TCP_PSH = 3;
  localparam int TCP_ACK = 4;
  localparam int TCP_URG = 5;

  localparam int INGRESS_ADDR_W = 13;  // byte address in the ingress buffer

  // Parsed segment from tmb_rx_parse to tmb_tcp_rx. payload_ptr is the byte
  // address of the first payload byte in the ingress buffer.
  typedef struct packed {
    logic [SESSION_W-1:0]      session;
    logic [SEQ_W-1:0]          seq;
    logic [SEQ_W-1:0]          ack;
    logic [7:0]                flags;
    logic [15:0]               window;
    tmb_tcp_opts_t             opts;
    logic [PLEN_W-1:0]         payload_len;
    logic [INGRESS_ADDR_W-1:0] payload_ptr;
  } tmb_rx_desc_t;

  typedef enum logic [1:0] {
    ACKREQ_NONE    = 2'd0,
    ACKREQ_DELAYED = 2'd1,
    ACKREQ_NOW     = 2'd2,
    ACKREQ_DUP     = 2'd3
  } tmb_ack_req_e;

  // Segment event from the header stage of tmb_tcp_rx to tmb_tcp_state.
  // accepted is clear for a segment that failed acceptability, whose ACK
  // field and flags must be ignored. fin_take is set when tmb_tcp_rx took
  // the segment's FIN in order.
  typedef struct packed {
    logic [SESSION_W-1:0] session;
    logic                 accepted;
    logic                 fin_take;
    logic [SEQ_W-1:0]     seq;
    logic [SEQ_W-1:0]     ack;
    logic [7:0]           flags;
    logic [15:0]          window;
    tmb_tcp_opts_t        opts;
    logic [PLEN_W-1:0]    payload_len;
    tmb_ack_req_e         ack_req;
  } tmb_seg_t;

  // Control-plane changes of receive state from tmb_tcp_state to tmb_tcp_rx.
  typedef enum logic [1:0] {
    RXCTL_OPEN  = 2'd0,  // rcv_nxt from the peer's SYN
    RXCTL_CLOSE = 2'd1
  } tmb_rx_ctl_op_e;

  typedef struct packed {
    logic [SESSION_W-1:0] session;
    tmb_rx_ctl_op_e       op;
    logic [SEQ_W-1:0]     rcv_nxt;
  } tmb_rx_ctl_t;

  // 4-tuple CAM entry write, indexed by session.
  typedef struct packed {
    logic [SESSION_W-1:0] session;
    logic                 valid;
    logic [31:0]          peer_ip;
    logic [15:0]          peer_port;
    logic [15:0]          local_port;
  } tmb_cam_wr_t;

  // ===========================================================================
  // Timers
  // ===========================================================================

  typedef enum logic [2:0] {
    TMR_RETX      = 3'd0,
    TMR_DELACK    = 3'd1,
    TMR_KEEPALIVE = 3'd2,
    TMR_PERSIST   = 3'd3,
    TMR_TIME_WAIT = 3'd4
  } tmb_timer_kind_e;

  localparam int TIMER_KINDS = 5;

  typedef struct packed {
    logic [SESSION_W-1:0] session;
    tmb_timer_kind_e      kind;
    logic                 arm;      // 0 cancels
    logic [TICK_W-1:0]    delay;    // ticks from now, at least 1
  } tmb_timer_cmd_t;

  typedef struct packed {
    logic [SESSION_W-1:0] session;
    tmb_timer_kind_e      kind;
  } tmb_timer_exp_t;

  // ===========================================================================
  // Host commands, TCB reads and template access
  // ===========================================================================

  typedef enum logic [1:0] {
    CMD_OPEN  = 2'd0,
    CMD_CLOSE = 2'd1,
    CMD_RESET = 2'd2
  } tmb_cmd_op_e;

  typedef struct packed {
    logic [SESSION_W-1:0] session;
    tmb_cmd_op_e          op;
  } tmb_cmd_t;

  // Session events raised to the interrupt logic.
  typedef struct packed {
    logic [SESSION_W-1:0] session;
    logic                 established;
    logic                 closed;
    logic                 reset_rcvd;
    logic                 timeout;
    logic                 keepalive;
  } tmb_sess_ev_t;

  typedef enum logic [1:0] {
    TPL_PAYLOAD    = 2'd0,
    TPL_DESCRIPTOR = 2'd1,
    TPL_CONTROL    = 2'd2
  } tmb_tpl_space_e;

  // word is a 32-bit word index inside the space of one template.
  typedef struct packed {
    logic                 write;
    tmb_tpl_space_e       space;
    logic [SESSION_W-1:0] session;
    logic [TPL_W-1:0]     tpl;
    logic [4:0]           word;
    logic [31:0]          wdata;
  } tmb_tpl_req_t;

  typedef struct packed {
    logic        error;
    logic [31:0] rdata;
  } tmb_tpl_rsp_t;

  // ===========================================================================
  // Statistics events, one pulse bit each
  // ===========================================================================

  typedef enum int unsigned {
    ST_TX_FRAMES       = 0,
    ST_TX_SPEC_FRAMES  = 1,
    ST_TX_ABORTED      = 2,
    ST_TX_PAUSE        = 3,
    ST_RX_FRAMES       = 4,
    ST_RX_FCS_ERR      = 5,
    ST_RX_ERR_CHAR     = 6,
    ST_RX_RUNT         = 7,
    ST_RX_OVERSIZE     = 8,
    ST_RX_PAUSE        = 9,
    ST_RX_IP_CSUM      = 10,
    ST_RX_TCP_CSUM     = 11,
    ST_RX_NOT_IPV4     = 12,
    ST_RX_INGRESS_DROP = 13,
    ST_RX_HOST_DROP    = 14,
    ST_RX_CTL_DROP     = 15,
    ST_RX_CAM_MISS     = 16,
    ST_RX_SEGMENTS     = 17,
    ST_RX_UNACCEPTABLE = 18,
    ST_RX_REORDER_DROP = 19,
    ST_RX_OUT_OF_ORDER = 20,
    ST_ORD_ACCEPTED    = 21,
    ST_ORD_REFUSED     = 22,
    ST_ORD_COMMITTED   = 23,
    ST_ORD_ABORTED     = 24,
    ST_RETX_FAST       = 25,
    ST_RETX_TIMEOUT    = 26,
    ST_RETX_FRAMES     = 27,
    ST_ACKS_SENT       = 28,
    ST_DUP_ACKS_SENT   = 29,
    ST_RST_RCVD        = 30,
    ST_RST_SENT        = 31,
    ST_HOST_TX_DROP    = 32,
    ST_ARP_REPLIES     = 33,
    ST_ICMP_REPLIES    = 34,
    ST_RX_PAYLOAD_DROP = 35,
    ST_ICMP_UNANSWERED = 36
  } tmb_stat_e;

  localparam int STAT_N = 37;

  typedef logic [STAT_N-1:0] tmb_stat_t;

  // ===========================================================================
  // Register map (byte addresses on APB)
  // ===========================================================================

  localparam int APB_ADDR_W = 16;

  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_CTRL = 16'h0004;
  localparam logic [15:0] REG_LOCAL_MAC_LO = 16'h0008;
  localparam logic [15:0] REG_LOCAL_MAC_HI = 16'h000C;
  localparam logic [15:0] REG_LOCAL_IP = 16'h0010;
  localparam logic [15:0] REG_PORT_BASE = 16'h0014;
  localparam logic [15:0] REG_MSS = 16'h0018;
  localparam logic [15:0] REG_RCV_WINDOW = 16'h001C;
  localparam logic [15:0] REG_TICK = 16'h0020;
  localparam logic [15:0] REG_RTO_INIT = 16'h0024;
  localparam logic [15:0] REG_RTO_MIN = 16'h0028;
  localparam logic [15:0] REG_RTO_MAX = 16'h002C;
  localparam logic [15:0] REG_DELACK = 16'h0030;
  localparam logic [15:0] REG_KEEPALIVE = 16'h0034;
  localparam logic [15:0] REG_PERSIST = 16'h0038;
  localparam logic [15:0] REG_TIME_WAIT = 16'h003C;
  localparam logic [15:0] REG_STALE = 16'h0040;
  localparam logic [15:0] REG_PAUSE = 16'h0044;
  localparam logic [15:0] REG_PAUSE_MARKS = 16'h0048;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h0050;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h0054;
  localparam logic [15:0] REG_SESS_EVENT = 16'h0058;
  localparam logic [15:0] REG_LFSR_LO       = 16'h00A0;
  localparam logic [15:0] REG_LFSR_HI       = 16'h00A4;
  localparam logic [15:0] REG_SUBNET_MASK = 16'h00B0;
  localparam logic [15:0] REG_GATEWAY = 16'h00B4;
  localparam logic [15:0] REG_ARP_RETRY = 16'h00B8;
  localparam logic [15:0] REG_ARP_LIFETIME = 16'h00BC;
  localparam logic [15:0] REG_ARP_REFRESH = 16'h00C0;
  localparam logic [15:0] REG_URGENCY = 16'h0060;  // 8 words
  localparam logic [15:0] REG_BUCKET = 16'h0080;  // 3 x (rate, burst)
  localparam logic [15:0] REG_STATS = 16'h0200;  // STAT_N x (lo, hi)
  localparam logic [15:0] REG_SESSION = 16'h1000;  // 64 x 64 bytes
  localparam logic [15:0] REG_TPL_DESC = 16'h4000;  // 256 x 64 bytes
  localparam logic [15:0] REG_TPL_DATA = 16'h8000;  // 256 x 128 bytes

  // Offsets inside one session block.
  localparam logic [5:0] SREG_PEER_MAC_LO = 6'h00;
  localparam logic [5:0] SREG_PEER_MAC_HI = 6'h04;
  localparam logic [5:0] SREG_PEER_IP = 6'h08;
  localparam logic [5:0] SREG_PORTS = 6'h0C;
  localparam logic [5:0] SREG_VLAN = 6'h10;
  localparam logic [5:0] SREG_MODE = 6'h14;
  localparam logic [5:0] SREG_CMD = 6'h18;
  localparam logic [5:0] SREG_STATE = 6'h1C;
  localparam logic [5:0] SREG_SND_UNA = 6'h20;
  localparam logic [5:0] SREG_SND_MAX = 6'h24;
  localparam logic [5:0] SREG_RCV_NXT = 6'h28;
  localparam logic [5:0] SREG_CREDIT = 6'h2C;

  // Offsets inside one template descriptor block.
  localparam logic [5:0] TREG_CTRL = 6'h00;
  localparam logic [5:0] TREG_LAYOUT = 6'h04;
  localparam logic [5:0] TREG_FIELD = 6'h08;  // 8 words
  localparam logic [5:0] TREG_SUM = 6'h28;
  localparam logic [5:0] TREG_IN_USE = 6'h2C;

  localparam logic [31:0] TMB_ID = 32'h544D_0100;

  // ===========================================================================
  // Frame constants
  // ===========================================================================

  localparam logic [15:0] ETH_IPV4 = 16'h0800;
  localparam logic [15:0] ETH_ARP = 16'h0806;
  localparam logic [15:0] ETH_CTAG = 16'h8100;
  localparam logic [15:0] ETH_STAG = 16'h88A8;
  localparam logic [15:0] ETH_MACCTL = 16'h8808;

  localparam int MAX_FRAME = 1518;  // untagged, with FCS
  localparam int MIN_FRAME = 64;

  // ===========================================================================
  // One's-complement arithmetic
  // ===========================================================================

  // End-around fold of a 16-bit sum with its carry
  function automatic logic [15:0] oc_wrap(input logic [16:0] sum);
    return sum[15:0] + {15'd0, sum[16]};
  endfunction

  function automatic logic [15:0] oc_add(input logic [15:0] a, input logic [15:0] b);
    return oc_wrap({1'b0, a} + {1'b0, b});
  endfunction

  // Sum of four big-endian words of a beat-ordered byte vector
  function automatic logic [15:0] oc_sum64(input logic [63:0] bytes);
    logic [15:0] w0;
    logic [15:0] w1;
    logic [15:0] w2;
    logic [15:0] w3;
    w0 = {bytes[7:0], bytes[15:8]};
    w1 = {bytes[23:16], bytes[31:24]};
    w2 = {bytes[39:32], bytes[47:40]};
    w3 = {bytes[55:48], bytes[63:56]};
    return oc_add(oc_add(w0, w1), oc_add(w2, w3));
  endfunction

  // Fold a wide sum of 16-bit words back to 16 bits
  function automatic logic [15:0] oc_fold(input logic [19:0] wide);
    logic [16:0] once;
    once = {1'b0, wide[15:0]} + {13'd0, wide[19:16]};
    return oc_wrap(once);
  endfunction

  // Carry-save step modulo 2^16 - 1, the carry out of bit 15 wraps to bit 0.
  // Returns {carry, sum}.
  function automatic logic [31:0] oc_csa(input logic [15:0] a, input logic [15:0] b,
                                         input logic [15:0] c);
    logic [15:0] sum;
    logic [15:0] carry;
    sum   = a ^ b ^ c;
    carry = (a & b) | (a & c) | (b & c);
    return {carry[14:0], carry[15], sum};
  endfunction

  // End-around-carry add with both carry-in sums formed at once
  function automatic logic [15:0] oc_eac(input logic [15:0] a, input logic [15:0] b);
    logic [16:0] plain;
    logic [15:0] plus_one;
    plain    = {1'b0, a} + {1'b0, b};
    plus_one = a + b + 16'd1;
    return plain[16] ? plus_one : plain[15:0];
  endfunction

  // One's-complement sums of 4 to 8 words. The result is 0 only when every
  // word is 0, as with a chain of oc_add.
  function automatic logic [15:0] oc_sum4(input logic [3:0][15:0] w);
    logic [31:0] l1;
    logic [31:0] l2;
    l1 = oc_csa(w[0], w[1], w[2]);
    l2 = oc_csa(l1[15:0], l1[31:16], w[3]);
    return oc_eac(l2[15:0], l2[31:16]);
  endfunction

  function automatic logic [15:0] oc_sum6(input logic [5:0][15:0] w);
    logic [31:0] a1;
    logic [31:0] b1;
    logic [31:0] l2;
    logic [31:0] l3;
    a1 = oc_csa(w[0], w[1], w[2]);
    b1 = oc_csa(w[3], w[4], w[5]);
    l2 = oc_csa(a1[15:0], a1[31:16], b1[15:0]);
    l3 = oc_csa(l2[15:0], l2[31:16], b1[31:16]);
    return oc_eac(l3[15:0], l3[31:16]);
  endfunction

  function automatic logic [15:0] oc_sum8(input logic [7:0][15:0] w);
    logic [31:0] a1;
    logic [31:0] b1;
    logic [31:0] a2;
    logic [31:0] b2;
    logic [31:0] l3;
    logic [31:0] l4;
    a1 = oc_csa(w[0], w[1], w[2]);
    b1 = oc_csa(w[3], w[4], w[5]);
    a2 = oc_csa(a1[15:0], a1[31:16], b1[15:0]);
    b2 = oc_csa(b1[31:16], w[6], w[7]);
    l3 = oc_csa(a2[15:0], a2[31:16], b2[15:0]);
    l4 = oc_csa(l3[15:0], l3[31:16], b2[31:16]);
    return oc_eac(l4[15:0], l4[31:16]);
  endfunction

  function automatic logic [15:0] swap16(input logic [15:0] a);
    return {a[7:0], a[15:8]};
  endfunction

  // ===========================================================================
  // ARP next-hop resolution between tmb_host and tmb_ctl_proto
  // ===========================================================================

  localparam int ARP_ENTRIES = 16;
  localparam int ARP_INDEX_W = 4;

  typedef logic [ARP_ENTRIES-1:0][47:0] tmb_arp_macs_t;
  typedef logic [ARP_ENTRIES-1:0] tmb_arp_mask_t;

  // VLAN tags of the requests of one entry
  typedef struct packed {
    tmb_tag_mode_e tag_mode;
    logic [11:0]   vid;
    logic [11:0]   svid;
  } tmb_arp_tags_t;

  // Next hop wanted by an OPEN
  typedef struct packed {
    logic [SESSION_W-1:0] session;
    logic [31:0]          ip;
    tmb_arp_tags_t        tags;
  } tmb_arp_lookup_t;

  // Request frame wanted by the cache
  typedef struct packed {
    logic [31:0]   ip;
    tmb_arp_tags_t tags;
  } tmb_arp_req_t;

  typedef enum logic [1:0] {
    ARP_HIT  = 2'd0,
    ARP_WAIT = 2'd1,
    ARP_FULL = 2'd2
  } tmb_arp_result_e;

  typedef struct packed {
    logic [SESSION_W-1:0]   session;
    tmb_arp_result_e        result;
    logic [ARP_INDEX_W-1:0] entry;
  } tmb_arp_result_t;

  // Change of one cache entry that the sessions using it must follow.
  typedef enum logic [1:0] {
    ARP_EV_RESOLVED = 2'd0,
    ARP_EV_CHANGED  = 2'd1,
    ARP_EV_FAILED   = 2'd2,
    ARP_EV_EXPIRED  = 2'd3
  } tmb_arp_event_e;

  typedef struct packed {
    tmb_arp_event_e         kind;
    logic [ARP_INDEX_W-1:0] entry;
  } tmb_arp_event_t;

endpackage
