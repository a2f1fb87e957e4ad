// =============================================================================
// tmb_top.sv : Tombolo-TOE order-entry TCP offload engine
// =============================================================================

module tmb_top
  import tmb_pkg::*;
#(
    parameter tmb_cfg_t CFG = TMB_CFG
) (
    input logic clk,
    input logic rst_n,

    // XGMII
    output logic [63:0] xgmii_txd,
    output logic [ 7:0] xgmii_txc,
    input  logic [63:0] xgmii_rxd,
    input  logic [ 7:0] xgmii_rxc,

    // Order request
    input  logic         ord_req_tvalid,
    output logic         ord_req_tready,
    input  tmb_ord_req_t ord_req_tdata,

    // Late field
    input  logic         ord_fld_tvalid,
    output logic         ord_fld_tready,
    input  tmb_ord_fld_t ord_fld_tdata,

    // Decision
    input  logic         ord_dec_tvalid,
    output logic         ord_dec_tready,
    input  tmb_ord_dec_t ord_dec_tdata,

    // Order status
    output logic         ord_sts_tvalid,
    output tmb_ord_sts_t ord_sts_tdata,

    // Received payload
    output logic                 rxp_tvalid,
    input  logic                 rxp_tready,
    output logic [         63:0] rxp_tdata,
    output logic [          7:0] rxp_tkeep,
    output logic                 rxp_tlast,
    output logic [SESSION_W-1:0] rxp_tuser,

    // Raw host transmit
    input  logic                 htx_tvalid,
    output logic                 htx_tready,
    input  logic          [63:0] htx_tdata,
    input  logic          [ 7:0] htx_tkeep,
    input  logic                 htx_tlast,
    input  tmb_htx_user_t        htx_tuser,

    // Raw host receive
    output logic                 hrx_tvalid,
    input  logic                 hrx_tready,
    output logic          [63:0] hrx_tdata,
    output logic          [ 7:0] hrx_tkeep,
    output logic                 hrx_tlast,
    output tmb_hrx_user_t        hrx_tuser,

    // APB
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [          31:0] pwdata,
    output logic [          31:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    output logic irq
);

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic rst_sync_n;

  tmb_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_sync_n)
  );

  // ===========================================================================
  // Shared state
  // ===========================================================================

  tmb_glb_cfg_t                glb_cfg;
  logic         [SESSIONS-1:0] spec_busy;
  logic         [         7:0] pause_prio;
  logic         [        31:0] ts_now;
  logic         [        63:0] lfsr_state;

  tmb_stat_t                   stat_host;
  tmb_stat_t                   stat_spec;
  tmb_stat_t                   stat_sched;
  tmb_stat_t                   stat_mac;
  tmb_stat_t                   stat_parse;
  tmb_stat_t                   stat_tcp_rx;
  tmb_stat_t                   stat_tcp_state;
  tmb_stat_t                   stat_retx;
  tmb_stat_t                   stat_ctl;
  tmb_stat_t                   stat_ev;

  assign stat_ev = stat_host | stat_spec | stat_sched | stat_mac | stat_parse |
                   stat_tcp_rx | stat_tcp_state | stat_retx | stat_ctl;

  // ===========================================================================
  // Per-session table write-backs and read ports
  // ===========================================================================

  logic                              scfg_wr_valid;
  tmb_sess_cfg_wr_t                  scfg_wr;
  logic                              mirror_wr_valid;
  tmb_mirror_wr_t                    mirror_wr;
  logic              [RXM_LANES-1:0] rxm_wr_valid;
  tmb_rx_mirror_wr_t [RXM_LANES-1:0] rxm_wr;
  tmb_tcp_state_e    [ SESSIONS-1:0] sess_state;
  logic              [SESSION_W-1:0] mir_rd_session;
  tmb_mirror_t                       mir_rd;
  logic              [SESSION_W-1:0] rxm_rd_session;
  tmb_rx_mirror_t                    rxm_rd;

  // ===========================================================================
  // Inter-unit channels
  // ===========================================================================

  // Template access
  logic                              tpl_req_valid;
  tmb_tpl_req_t                      tpl_req;
  logic                              tpl_rsp_valid;
  tmb_tpl_rsp_t                      tpl_rsp;

  // Host commands and session events
  logic                              cmd_valid;
  logic                              cmd_ready;
  tmb_cmd_t                          cmd;
  logic                              sess_ev_valid;
  tmb_sess_ev_t                      sess_ev;

  // Transmit sources
  logic macctl_valid, spec_valid, retx_valid, ctrl_valid, arp_valid, host_valid;
  logic macctl_ready, spec_ready, retx_ready, ctrl_ready, arp_ready, host_ready;
  tmb_txd_t macctl_desc, spec_desc, retx_desc, ctrl_desc, arp_desc, host_desc;
  tmb_txb_t macctl_beat, spec_beat, retx_beat, ctrl_beat, arp_beat, host_beat;

  // Scheduler to tagger to MAC
  logic                           sched_valid;
  tmb_txb_t                       sched_beat;
  tmb_txd_t                       sched_desc;
  logic                           tag_valid;
  tmb_txb_t                       tag_beat;
  logic                           tx_start_valid;
  tmb_tx_start_t                  tx_start;
  logic                           mac_start_ok;
  logic            [CONTEXTS-1:0] mac_decide;

  // Order frame control
  tmb_spec_abort_t                spec_abort;
  logic            [CONTEXTS-1:0] spec_commit;
  logic            [        15:0] spec_patch;
  logic                           spec_done_valid;
  tmb_spec_done_t                 spec_done;

  // Retransmit capture, requests and pins
  logic                           cap_valid;
  tmb_cap_t                       cap;
  logic                           cap_done_valid;
  tmb_cap_done_t                  cap_done;
  logic                           retx_req_valid;
  logic                           retx_req_ready;
  tmb_retx_req_t                  retx_req;
  tmb_retx_pin_t                  retx_pin;

  // Order outcomes
  logic                           commit_valid;
  logic                           commit_ready;
  tmb_commit_t                    commit;
  logic                           commit_wb_valid;
  tmb_commit_wb_t                 commit_wb;

  // Receive path
  logic                           mac_rx_valid;
  tmb_rxb_t                       mac_rx_beat;
  logic            [         8:0] ingress_used;
  logic                           raw_rx_valid;
  tmb_rxb_t                       raw_rx_beat;
  tmb_hrx_user_t                  raw_rx_user;
  logic                           ctl_rx_valid;
  tmb_rxb_t                       ctl_rx_beat;
  logic                           rxd_valid;
  logic                           rxd_ready;
  logic            [         3:0] rxd_aside;
  tmb_rx_desc_t                   rxd;
  logic                           ing_rd_en;
  logic            [         7:0] ing_rd_addr;
  logic            [       255:0] ing_rd_data;
  logic                           ing_free_valid;
  logic            [         8:0] ing_free_words;
  logic                           cam_wr_valid;
  tmb_cam_wr_t                    cam_wr;
  logic                           seg_valid;
  logic                           seg_ready;
  tmb_seg_t                       seg;
  logic                           rx_ctl_valid;
  tmb_rx_ctl_t                    rx_ctl;

  // ARP next-hop resolution
  logic                           arp_lookup_valid;
  logic                           arp_lookup_ready;
  tmb_arp_lookup_t                arp_lookup;
  logic                           arp_result_valid;
  tmb_arp_result_t                arp_result;
  logic                           arp_event_valid;
  tmb_arp_event_t                 arp_event;
  tmb_arp_macs_t                  arp_entry_mac;
  tmb_arp_mask_t                  arp_entry_in_use;

  // Timers
  logic                           timer_cmd_valid;
  tmb_timer_cmd_t                 timer_cmd;
  logic                           timer_exp_valid;
  logic                           timer_exp_ready;
  tmb_timer_exp_t                 timer_exp;

  // ===========================================================================
  // Host interface and registers
  // ===========================================================================

  // Read by the assertions only
  logic                           host_tables_ready;

  tmb_host #(
      .CFG(CFG)
  ) u_host (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .tables_ready    (host_tables_ready),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .irq             (irq),
      .htx_tvalid      (htx_tvalid),
      .htx_tready      (htx_tready),
      .htx_tdata       (htx_tdata),
      .htx_tkeep       (htx_tkeep),
      .htx_tlast       (htx_tlast),
      .htx_tuser       (htx_tuser),
      .hrx_tvalid      (hrx_tvalid),
      .hrx_tready      (hrx_tready),
      .hrx_tdata       (hrx_tdata),
      .hrx_tkeep       (hrx_tkeep),
      .hrx_tlast       (hrx_tlast),
      .hrx_tuser       (hrx_tuser),
      .host_valid      (host_valid),
      .host_ready      (host_ready),
      .host_desc       (host_desc),
      .host_beat       (host_beat),
      .raw_rx_valid    (raw_rx_valid),
      .raw_rx_beat     (raw_rx_beat),
      .raw_rx_user     (raw_rx_user),
      .glb_cfg         (glb_cfg),
      .scfg_wr_valid   (scfg_wr_valid),
      .scfg_wr         (scfg_wr),
      .sess_state      (sess_state),
      .mir_rd_session  (mir_rd_session),
      .mir_rd          (mir_rd),
      .rxm_rd_session  (rxm_rd_session),
      .rxm_rd          (rxm_rd),
      .lfsr_state      (lfsr_state),
      .tpl_req_valid   (tpl_req_valid),
      .tpl_req         (tpl_req),
      .tpl_rsp_valid   (tpl_rsp_valid),
      .tpl_rsp         (tpl_rsp),
      .cmd_valid       (cmd_valid),
      .cmd_ready       (cmd_ready),
      .cmd             (cmd),
      .sess_ev_valid   (sess_ev_valid),
      .sess_ev         (sess_ev),
      .arp_lookup_valid(arp_lookup_valid),
      .arp_lookup_ready(arp_lookup_ready),
      .arp_lookup      (arp_lookup),
      .arp_result_valid(arp_result_valid),
      .arp_result      (arp_result),
      .arp_event_valid (arp_event_valid),
      .arp_event       (arp_event),
      .arp_entry_mac   (arp_entry_mac),
      .arp_entry_in_use(arp_entry_in_use),
      .stat_ev         (stat_ev),
      .stat_out        (stat_host)
  );

  // ===========================================================================
  // Transmit path
  // ===========================================================================

  tmb_spec_tx #(
      .CFG(CFG)
  ) u_spec_tx (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .ord_req_tvalid  (ord_req_tvalid),
      .ord_req_tready  (ord_req_tready),
      .ord_req_tdata   (ord_req_tdata),
      .ord_fld_tvalid  (ord_fld_tvalid),
      .ord_fld_tready  (ord_fld_tready),
      .ord_fld_tdata   (ord_fld_tdata),
      .ord_dec_tvalid  (ord_dec_tvalid),
      .ord_dec_tready  (ord_dec_tready),
      .ord_dec_tdata   (ord_dec_tdata),
      .ord_sts_tvalid  (ord_sts_tvalid),
      .ord_sts_tdata   (ord_sts_tdata),
      .glb_cfg         (glb_cfg),
      .scfg_wr_valid   (scfg_wr_valid),
      .scfg_wr         (scfg_wr),
      .mirror_wr_valid (mirror_wr_valid),
      .mirror_wr       (mirror_wr),
      .rxm_wr_valid    (rxm_wr_valid),
      .rxm_wr          (rxm_wr),
      .pause_prio      (pause_prio),
      .ts_now          (ts_now),
      .tpl_req_valid   (tpl_req_valid),
      .tpl_req         (tpl_req),
      .tpl_rsp_valid   (tpl_rsp_valid),
      .tpl_rsp         (tpl_rsp),
      .spec_valid      (spec_valid),
      .spec_ready      (spec_ready),
      .spec_desc       (spec_desc),
      .spec_beat       (spec_beat),
      .spec_patch      (spec_patch),
      .spec_abort      (spec_abort),
      .spec_commit     (spec_commit),
      .spec_done_valid (spec_done_valid),
      .spec_done       (spec_done),
      .cap_valid       (cap_valid),
      .cap             (cap),
      .cap_done_valid  (cap_done_valid),
      .cap_done        (cap_done),
      .retx_pin        (retx_pin),
      .commit_valid    (commit_valid),
      .commit_ready    (commit_ready),
      .commit          (commit),
      .commit_wb_valid (commit_wb_valid),
      .commit_wb       (commit_wb),
      .spec_busy       (spec_busy),
      .stat_out        (stat_spec)
  );

  tmb_tx_sched #(
      .CFG(CFG)
  ) u_tx_sched (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .glb_cfg         (glb_cfg),
      .pause_prio      (pause_prio),
      .macctl_valid    (macctl_valid),
      .macctl_ready    (macctl_ready),
      .macctl_desc     (macctl_desc),
      .macctl_beat     (macctl_beat),
      .spec_valid      (spec_valid),
      .spec_ready      (spec_ready),
      .spec_desc       (spec_desc),
      .spec_beat       (spec_beat),
      .retx_valid      (retx_valid),
      .retx_ready      (retx_ready),
      .retx_desc       (retx_desc),
      .retx_beat       (retx_beat),
      .ctrl_valid      (ctrl_valid),
      .ctrl_ready      (ctrl_ready),
      .ctrl_desc       (ctrl_desc),
      .ctrl_beat       (ctrl_beat),
      .arp_valid       (arp_valid),
      .arp_ready       (arp_ready),
      .arp_desc        (arp_desc),
      .arp_beat        (arp_beat),
      .host_valid      (host_valid),
      .host_ready      (host_ready),
      .host_desc       (host_desc),
      .host_beat       (host_beat),
      .spec_abort      (spec_abort),
      .mac_start_ok    (mac_start_ok),
      .mac_decide      (mac_decide),
      .spec_commit     (spec_commit),
      .tx_start_valid  (tx_start_valid),
      .tx_start        (tx_start),
      .out_valid       (sched_valid),
      .out_beat        (sched_beat),
      .out_desc        (sched_desc),
      .stat_out        (stat_sched)
  );

  tmb_tag #(
      .CFG(CFG)
  ) u_tag (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .glb_cfg         (glb_cfg),
      .in_valid        (sched_valid),
      .in_beat         (sched_beat),
      .in_desc         (sched_desc),
      .spec_abort      (spec_abort),
      .spec_patch      (spec_patch),
      .out_valid       (tag_valid),
      .out_beat        (tag_beat)
  );

  // ===========================================================================
  // MAC
  // ===========================================================================

  tmb_mac #(
      .CFG(CFG)
  ) u_mac (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .glb_cfg         (glb_cfg),
      .xgmii_txd       (xgmii_txd),
      .xgmii_txc       (xgmii_txc),
      .xgmii_rxd       (xgmii_rxd),
      .xgmii_rxc       (xgmii_rxc),
      .tx_valid        (tag_valid),
      .tx_beat         (tag_beat),
      .tx_start_valid  (tx_start_valid),
      .tx_start        (tx_start),
      .start_ok        (mac_start_ok),
      .decide          (mac_decide),
      .spec_abort      (spec_abort),
      .spec_commit     (spec_commit),
      .spec_done_valid (spec_done_valid),
      .spec_done       (spec_done),
      .macctl_valid    (macctl_valid),
      .macctl_ready    (macctl_ready),
      .macctl_desc     (macctl_desc),
      .macctl_beat     (macctl_beat),
      .ingress_used    (ingress_used),
      .rx_valid        (mac_rx_valid),
      .rx_beat         (mac_rx_beat),
      .pause_prio      (pause_prio),
      .stat_out        (stat_mac)
  );

  // ===========================================================================
  // Receive path
  // ===========================================================================

  tmb_rx_parse #(
      .CFG(CFG)
  ) u_rx_parse (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .glb_cfg       (glb_cfg),
      .rx_valid      (mac_rx_valid),
      .rx_beat       (mac_rx_beat),
      .cam_wr_valid  (cam_wr_valid),
      .cam_wr        (cam_wr),
      .rxd_valid     (rxd_valid),
      .rxd_ready     (rxd_ready),
      .rxd_aside     (rxd_aside),
      .rxd           (rxd),
      .ing_rd_en     (ing_rd_en),
      .ing_rd_addr   (ing_rd_addr),
      .ing_rd_data   (ing_rd_data),
      .ing_free_valid(ing_free_valid),
      .ing_free_words(ing_free_words),
      .ingress_used  (ingress_used),
      .raw_rx_valid  (raw_rx_valid),
      .raw_rx_beat   (raw_rx_beat),
      .raw_rx_user   (raw_rx_user),
      .ctl_rx_valid  (ctl_rx_valid),
      .ctl_rx_beat   (ctl_rx_beat),
      .stat_out      (stat_parse)
  );

  tmb_tcp_rx #(
      .CFG(CFG)
  ) u_tcp_rx (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .glb_cfg       (glb_cfg),
      .sess_state    (sess_state),
      .rxd_valid     (rxd_valid),
      .rxd_ready     (rxd_ready),
      .rxd_aside     (rxd_aside),
      .rxd           (rxd),
      .ing_rd_en     (ing_rd_en),
      .ing_rd_addr   (ing_rd_addr),
      .ing_rd_data   (ing_rd_data),
      .ing_free_valid(ing_free_valid),
      .ing_free_words(ing_free_words),
      .rx_ctl_valid  (rx_ctl_valid),
      .rx_ctl        (rx_ctl),
      .seg_valid     (seg_valid),
      .seg_ready     (seg_ready),
      .seg           (seg),
      .rxm_wr_valid  (rxm_wr_valid),
      .rxm_wr        (rxm_wr),
      .rxm_rd_session(rxm_rd_session),
      .rxm_rd        (rxm_rd),
      .rxp_tvalid    (rxp_tvalid),
      .rxp_tready    (rxp_tready),
      .rxp_tdata     (rxp_tdata),
      .rxp_tkeep     (rxp_tkeep),
      .rxp_tlast     (rxp_tlast),
      .rxp_tuser     (rxp_tuser),
      .stat_out      (stat_tcp_rx)
  );

  // ===========================================================================
  // Connection state and timers
  // ===========================================================================

  tmb_tcp_state #(
      .CFG(CFG)
  ) u_tcp_state (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .glb_cfg        (glb_cfg),
      .scfg_wr_valid  (scfg_wr_valid),
      .scfg_wr        (scfg_wr),
      .cmd_valid      (cmd_valid),
      .cmd_ready      (cmd_ready),
      .cmd            (cmd),
      .sess_ev_valid  (sess_ev_valid),
      .sess_ev        (sess_ev),
      .seg_valid      (seg_valid),
      .seg_ready      (seg_ready),
      .seg            (seg),
      .rxm_wr_valid   (rxm_wr_valid),
      .rxm_wr         (rxm_wr),
      .rx_ctl_valid   (rx_ctl_valid),
      .rx_ctl         (rx_ctl),
      .cam_wr_valid   (cam_wr_valid),
      .cam_wr         (cam_wr),
      .commit_valid   (commit_valid),
      .commit_ready   (commit_ready),
      .commit         (commit),
      .commit_wb_valid(commit_wb_valid),
      .commit_wb      (commit_wb),
      .spec_busy      (spec_busy),
      .timer_cmd_valid(timer_cmd_valid),
      .timer_cmd      (timer_cmd),
      .timer_exp_valid(timer_exp_valid),
      .timer_exp_ready(timer_exp_ready),
      .timer_exp      (timer_exp),
      .ts_now         (ts_now),
      .retx_req_valid (retx_req_valid),
      .retx_req_ready (retx_req_ready),
      .retx_req       (retx_req),
      .retx_pin       (retx_pin),
      .ctrl_valid     (ctrl_valid),
      .ctrl_ready     (ctrl_ready),
      .ctrl_desc      (ctrl_desc),
      .ctrl_beat      (ctrl_beat),
      .mirror_wr_valid(mirror_wr_valid),
      .mirror_wr      (mirror_wr),
      .sess_state     (sess_state),
      .mir_rd_session (mir_rd_session),
      .mir_rd         (mir_rd),
      .lfsr_state     (lfsr_state),
      .stat_out       (stat_tcp_state)
  );

  tmb_timer #(
      .CFG(CFG)
  ) u_timer (
      .clk      (clk),
      .rst_n    (rst_sync_n),
      .glb_cfg  (glb_cfg),
      .cmd_valid(timer_cmd_valid),
      .cmd      (timer_cmd),
      .exp_valid(timer_exp_valid),
      .exp_ready(timer_exp_ready),
      .exp      (timer_exp),
      .ts_now   (ts_now)
  );

  // ===========================================================================
  // Retransmit buffer
  // ===========================================================================

  tmb_retx_buf #(
      .CFG(CFG)
  ) u_retx_buf (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .glb_cfg        (glb_cfg),
      .scfg_wr_valid  (scfg_wr_valid),
      .scfg_wr        (scfg_wr),
      .mirror_wr_valid(mirror_wr_valid),
      .mirror_wr      (mirror_wr),
      .rxm_wr_valid   (rxm_wr_valid),
      .rxm_wr         (rxm_wr),
      .ts_now         (ts_now),
      .cap_valid      (cap_valid),
      .cap            (cap),
      .cap_done_valid (cap_done_valid),
      .cap_done       (cap_done),
      .req_valid      (retx_req_valid),
      .req_ready      (retx_req_ready),
      .req            (retx_req),
      .pin            (retx_pin),
      .retx_valid     (retx_valid),
      .retx_ready     (retx_ready),
      .retx_desc      (retx_desc),
      .retx_beat      (retx_beat),
      .stat_out       (stat_retx)
  );

  // ===========================================================================
  // ARP and ICMP
  // ===========================================================================

  tmb_ctl_proto #(
      .CFG(CFG)
  ) u_ctl_proto (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .glb_cfg     (glb_cfg),
      .ts_now      (ts_now),
      .ctl_rx_valid(ctl_rx_valid),
      .ctl_rx_beat (ctl_rx_beat),
      .arp_valid   (arp_valid),
      .arp_ready   (arp_ready),
      .arp_desc    (arp_desc),
      .arp_beat    (arp_beat),
      .lookup_valid(arp_lookup_valid),
      .lookup_ready(arp_lookup_ready),
      .lookup      (arp_lookup),
      .result_valid(arp_result_valid),
      .result      (arp_result),
      .event_valid (arp_event_valid),
      .entry_event (arp_event),
      .entry_mac   (arp_entry_mac),
      .entry_in_use(arp_entry_in_use),
      .stat_out    (stat_ctl)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The order request waits in tmb_spec_tx for its own tables, whose sweep
  // ends in the same cycle as that of the host table
  a_order_after_host_sweep :
  assert property (@(posedge clk) disable iff (!rst_sync_n) !host_tables_ready |-> !ord_req_tready)
  else $error("tmb_top: order request ready during the host table sweep");
`endif

endmodule
