// =============================================================================
// tmb_tcp_state.sv : TCB pipeline, mirrors and connection control
// =============================================================================

module tmb_tcp_state
  import tmb_pkg::*;
  import tmb_tcp_pkg::*;
#(
    parameter tmb_cfg_t CFG         = TMB_CFG,
    parameter type      CMD_T       = tmb_cmd_t,
    parameter type      SEG_T       = tmb_seg_t,
    parameter type      COMMIT_T    = tmb_commit_t,
    parameter type      COMMIT_WB_T = tmb_commit_wb_t,
    parameter type      TIMER_CMD_T = tmb_timer_cmd_t,
    parameter type      TIMER_EXP_T = tmb_timer_exp_t,
    parameter type      RETX_REQ_T  = tmb_retx_req_t,
    parameter type      RETX_PIN_T  = tmb_retx_pin_t,
    parameter type      TXD_T       = tmb_txd_t,
    parameter type      TXB_T       = tmb_txb_t
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  tmb_glb_cfg_t                      glb_cfg,
    input  logic                              scfg_wr_valid,
    input  tmb_sess_cfg_wr_t                  scfg_wr,
    input  logic                              cmd_valid,
    output logic                              cmd_ready,
    input  CMD_T                              cmd,
    output logic                              sess_ev_valid,
    output tmb_sess_ev_t                      sess_ev,
    input  logic                              seg_valid,
    output logic                              seg_ready,
    input  SEG_T                              seg,
    input  logic              [RXM_LANES-1:0] rxm_wr_valid,
    input  tmb_rx_mirror_wr_t [RXM_LANES-1:0] rxm_wr,
    output logic                              rx_ctl_valid,
    output tmb_rx_ctl_t                       rx_ctl,
    output logic                              cam_wr_valid,
    output tmb_cam_wr_t                       cam_wr,
    input  logic                              commit_valid,
    output logic                              commit_ready,
    input  COMMIT_T                           commit,
    output logic                              commit_wb_valid,
    output COMMIT_WB_T                        commit_wb,
    input  logic              [ SESSIONS-1:0] spec_busy,
    output logic                              timer_cmd_valid,
    output TIMER_CMD_T                        timer_cmd,
    input  logic                              timer_exp_valid,
    output logic                              timer_exp_ready,
    input  TIMER_EXP_T                        timer_exp,
    input  logic              [         31:0] ts_now,
    output logic                              retx_req_valid,
    input  logic                              retx_req_ready,
    output RETX_REQ_T                         retx_req,
    input  RETX_PIN_T                         retx_pin,
    output logic                              ctrl_valid,
    input  logic                              ctrl_ready,
    output TXD_T                              ctrl_desc,
    output TXB_T                              ctrl_beat,
    output logic                              mirror_wr_valid,
    output tmb_mirror_wr_t                    mirror_wr,
    output tmb_tcp_state_e    [ SESSIONS-1:0] sess_state,
    input  logic              [SESSION_W-1:0] mir_rd_session,
    output tmb_mirror_t                       mir_rd,
    output logic              [         63:0] lfsr_state,
    output tmb_stat_t                         stat_out
);

  localparam int RING = CFG.ring_bytes;
  localparam int PIPE_SLOTS = 7;  // issue, A to E, write-back

  if (CFG.sessions != unsigned'(SESSIONS)) begin : g_cfg_check
    $error("tmb_tcp_state: CFG.sessions must equal SESSIONS");
  end

  // ===========================================================================
  // Per-session flops
  // ===========================================================================

  logic           [ SESSIONS-1:0][31:0] key_peer_ip;
  logic           [ SESSIONS-1:0][15:0] key_peer_port;
  logic           [ SESSIONS-1:0][15:0] key_local_port;
  tmb_rx_mirror_t [ SESSIONS-1:0]       rx_mirror;
  logic           [ SESSIONS-1:0]       busy_q;
  logic           [ SESSIONS-1:0]       fin_sent_q;
  logic           [ SESSIONS-1:0]       close_pending_q;
  logic           [ SESSIONS-1:0]       refresh;
  logic           [ SESSIONS-1:0]       ctrl_pending;
  logic           [ SESSIONS-1:0]       ctrl_held;
  logic           [ SESSIONS-1:0]       retx_busy;

  // ===========================================================================
  // Session tables
  // ===========================================================================

  logic                                 tables_ready;
  logic                                 issue;
  tmb_tcp_ev_t                          issue_ev;
  logic           [ SESSIONS-1:0]       issue_hot;
  logic                                 issue_ts_en;
  logic                                 issue_ws_en;
  tmb_mirror_t                          issue_mir;
  logic           [    SEQ_W-1:0]       issue_rcv_nxt;
  logic           [ SESSIONS-1:0]       a_hot_q;
  logic                                 ctrl_rd_valid;
  logic           [SESSION_W-1:0]       ctrl_rd_session;
  logic           [ SESSIONS-1:0]       ctrl_rd_hot;
  tmb_sess_cfg_t                        ctrl_cfg;
  tmb_mirror_t                          ctrl_mir;
  tmb_rx_mirror_t                       ctrl_rxm;

  tmb_tcp_tables u_tables (
      .clk            (clk),
      .rst_n          (rst_n),
      .ready          (tables_ready),
      .scfg_wr_valid  (scfg_wr_valid),
      .scfg_wr        (scfg_wr),
      .rxm_wr_valid   (rxm_wr_valid),
      .rxm_wr         (rxm_wr),
      .mirror_wr_valid(mirror_wr_valid),
      .mirror_wr      (mirror_wr),
      .sess_state     (sess_state),
      .key_peer_ip    (key_peer_ip),
      .key_peer_port  (key_peer_port),
      .key_local_port (key_local_port),
      .rx_mirror      (rx_mirror),
      .issue_valid    (issue),
      .issue_session  (issue_ev.session),
      .a_hot          (a_hot_q),
      .issue_ts_en    (issue_ts_en),
      .issue_ws_en    (issue_ws_en),
      .issue_mir      (issue_mir),
      .issue_rcv_nxt  (issue_rcv_nxt),
      .ctrl_valid     (ctrl_rd_valid),
      .ctrl_session   (ctrl_rd_session),
      .ctrl_hot       (ctrl_rd_hot),
      .ctrl_cfg       (ctrl_cfg),
      .ctrl_mir       (ctrl_mir),
      .ctrl_rxm       (ctrl_rxm),
      .mir_rd_session (mir_rd_session),
      .mir_rd         (mir_rd)
  );

  // ===========================================================================
  // Input registers
  // ===========================================================================

  // The global configuration resets to the value of the host's registers,
  // so it equals glb_cfg of the previous cycle from the first cycle on.
  tmb_glb_cfg_t glb_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) glb_q <= GLB_CFG_RESET;
    else glb_q <= glb_cfg;
  end

  // spec_busy is taken one cycle late. The FIN write-back comes at least seven
  // cycles after the CLOSE write-back that ends admission, and an order
  // admitted up to that edge has raised spec_busy by then.
  logic [SESSIONS-1:0] spec_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) spec_busy_q <= '0;
    else spec_busy_q <= spec_busy;
  end

  // ===========================================================================
  // LFSR and open sequencer
  // ===========================================================================

  logic                          sample_req;
  logic                          sample_grant;
  logic          [         31:0] sample;
  logic          [         31:0] usec4;
  logic                          open_start;
  logic          [SESSION_W-1:0] open_start_session;
  logic                          open_idle;
  logic                          open_valid;
  logic                          open_ready;
  logic          [SESSION_W-1:0] open_session;
  tmb_tcp_open_t                 open_data;

  tmb_tcp_lfsr u_lfsr (
      .clk         (clk),
      .rst_n       (rst_n),
      .sample_req  (sample_req),
      .sample_grant(sample_grant),
      .sample      (sample),
      .usec4       (usec4),
      .lfsr_state  (lfsr_state)
  );

  tmb_tcp_open u_open (
      .clk           (clk),
      .rst_n         (rst_n),
      .glb_cfg       (glb_q),
      .sess_state    (sess_state),
      .key_peer_ip   (key_peer_ip),
      .key_peer_port (key_peer_port),
      .key_local_port(key_local_port),
      .start         (open_start),
      .start_session (open_start_session),
      .idle          (open_idle),
      .sample_req    (sample_req),
      .sample_grant  (sample_grant),
      .sample        (sample),
      .usec4         (usec4),
      .ev_valid      (open_valid),
      .ev_ready      (open_ready),
      .ev_session    (open_session),
      .ev_open       (open_data)
  );

  // ===========================================================================
  // Event issue
  // ===========================================================================

  logic                         seg_fire;
  logic         [SESSION_W-1:0] seg_session;
  tmb_ack_req_e                 seg_ack_req;
  logic                         delack_fire;
  logic         [SESSION_W-1:0] delack_session;

  tmb_tcp_issue #(
      .CMD_T      (CMD_T),
      .SEG_T      (SEG_T),
      .COMMIT_T   (COMMIT_T),
      .TIMER_EXP_T(TIMER_EXP_T)
  ) u_issue (
      .clk               (clk),
      .rst_n             (rst_n),
      .cmd_valid         (cmd_valid),
      .cmd_ready         (cmd_ready),
      .cmd               (cmd),
      .seg_valid         (seg_valid),
      .seg_ready         (seg_ready),
      .seg               (seg),
      .commit_valid      (commit_valid),
      .commit_ready      (commit_ready),
      .commit            (commit),
      .timer_exp_valid   (timer_exp_valid),
      .timer_exp_ready   (timer_exp_ready),
      .timer_exp         (timer_exp),
      .tables_ready      (tables_ready),
      .sess_state        (sess_state),
      .busy              (busy_q),
      .fin_sent          (fin_sent_q),
      .close_pending     (close_pending_q),
      .spec_busy         (spec_busy_q),
      .refresh           (refresh),
      .ctrl_pending      (ctrl_pending),
      .ctrl_held         (ctrl_held),
      .retx_busy         (retx_busy),
      .open_idle         (open_idle),
      .open_start        (open_start),
      .open_start_session(open_start_session),
      .open_valid        (open_valid),
      .open_ready        (open_ready),
      .open_session      (open_session),
      .open_data         (open_data),
      .issue             (issue),
      .issue_ev          (issue_ev),
      .issue_hot         (issue_hot),
      .seg_fire          (seg_fire),
      .seg_session       (seg_session),
      .seg_ack_req       (seg_ack_req),
      .delack_fire       (delack_fire),
      .delack_session    (delack_session)
  );

  // ===========================================================================
  // Issue stage and TCB RAM
  // ===========================================================================

  logic                     a_valid_q;
  tmb_tcp_ev_t              a_ev_q;
  logic         [     31:0] a_ts_q;
  logic                     a_fin_sent_q;
  logic                     a_close_pending_q;
  tmb_tcp_ctx_t             a_ctx;
  logic         [TCB_W-1:0] tcb_rdata;
  logic                     w_valid;
  // Write-back reads only part of the carried context.
  // verilator lint_off UNUSEDSIGNAL
  tmb_tcp_ctx_t             w_ctx;
  // verilator lint_on UNUSEDSIGNAL
  tmb_cc_out_t              w_cc;
  logic                     w_live;
  logic                     w_write_tcb;
  tmb_tcb_t                 w_tcb;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid_q         <= 1'b0;
      a_ev_q            <= '0;
      a_hot_q           <= '0;
      a_ts_q            <= '0;
      a_fin_sent_q      <= 1'b0;
      a_close_pending_q <= 1'b0;
    end else begin
      a_valid_q <= issue;
      if (issue) begin
        a_ev_q            <= issue_ev;
        a_hot_q           <= issue_hot;
        a_ts_q            <= ts_now;
        a_fin_sent_q      <= fin_sent_q[issue_ev.session];
        a_close_pending_q <= close_pending_q[issue_ev.session];
      end
    end
  end

  // The mirror and configuration of the event come from the read ports. No
  // write-back of the session can meet its issue, because the session is busy
  // until the cycle after its write-back.

  always_comb begin
    a_ctx               = '0;
    a_ctx.ev            = a_ev_q;
    a_ctx.ts            = a_ts_q;
    a_ctx.fin_sent      = a_fin_sent_q;
    a_ctx.close_pending = a_close_pending_q;
    a_ctx.mir           = issue_mir;
    a_ctx.ts_en         = issue_ts_en;
    a_ctx.ws_en         = issue_ws_en;
  end

  tmb_ram_1r1w #(
      .WIDTH     (TCB_W),
      .DEPTH     (SESSIONS),
      .FULL_DEPTH(FULL_SESSIONS)
  ) u_tcb (
      .clk  (clk),
      .re   (issue),
      .raddr(issue_ev.session),
      .rdata(tcb_rdata),
      .we   (w_write_tcb),
      .waddr(w_ctx.ev.session),
      .wdata(w_tcb)
  );

  // ===========================================================================
  // Pipeline
  // ===========================================================================

  logic                          fast_valid;
  tmb_retx_req_t                 fast_req;
  // Stage E carries the final mirror, read only for the ring credit terms.
  // verilator lint_off UNUSEDSIGNAL
  tmb_mirror_t                   e_mir;
  // verilator lint_on UNUSEDSIGNAL
  logic          [SESSION_W-1:0] e_session;

  tmb_tcp_pipe u_pipe (
      .clk       (clk),
      .rst_n     (rst_n),
      .glb_cfg   (glb_q),
      .a_valid   (a_valid_q),
      .a_ctx     (a_ctx),
      .a_tcb     (tmb_tcb_t'(tcb_rdata)),
      .a_rcv_nxt (issue_rcv_nxt),
      .fast_valid(fast_valid),
      .fast_req  (fast_req),
      .spec_busy (spec_busy),
      .e_mir     (e_mir),
      .e_session (e_session),
      .w_valid   (w_valid),
      .w_live    (w_live),
      .w_ctx     (w_ctx),
      .w_cc      (w_cc)
  );

  // ===========================================================================
  // Write-back
  // ===========================================================================

  tmb_tcp_act_t                 w_act;
  logic         [SESSION_W-1:0] w_session;
  tmb_mirror_t                  w_mir;

  assign w_session = w_ctx.ev.session;

  // A FIN waits while an order of its session is unresolved. The pipeline
  // decides the hold in stage E and gives it as the flop w_live.
  assign w_act = w_live ? w_ctx.act : '0;
  assign w_write_tcb = w_act.write_tcb;

  always_comb begin
    w_tcb           = w_ctx.tcb;
    w_tcb.cwnd      = w_cc.cwnd;
    w_tcb.ssthresh  = w_cc.ssthresh;
    w_tcb.ca_acked  = w_cc.ca_acked;
    w_tcb.srtt8     = w_cc.srtt8;
    w_tcb.rttvar4   = w_cc.rttvar4;
    w_tcb.rtt_valid = w_cc.rtt_valid;
    w_tcb.rto       = w_cc.rto;
  end

  // Ring credit, formed in stage E from registers only
  logic [RING_W-1:0] w_room;

  tmb_tcp_ring #(
      .CFG       (CFG),
      .RETX_REQ_T(RETX_REQ_T),
      .RETX_PIN_T(RETX_PIN_T)
  ) u_ring (
      .clk            (clk),
      .rst_n          (rst_n),
      .retx_req_valid (retx_req_valid),
      .retx_req_ready (retx_req_ready),
      .retx_req       (retx_req),
      .retx_pin       (retx_pin),
      .e_mir          (e_mir),
      .e_session      (e_session),
      .w_valid        (w_valid),
      .w_session      (w_session),
      .w_write_mirror (w_act.write_mirror),
      .w_room         (w_room),
      .refresh_issue  (issue && issue_ev.kind == EV_REFRESH),
      .refresh_session(issue_ev.session),
      .refresh        (refresh),
      .retx_busy      (retx_busy),
      .w_mir          (w_ctx.mir),
      .mirror_wr_valid(mirror_wr_valid),
      .mirror_wr      (mirror_wr)
  );

  always_comb begin
    w_mir             = w_ctx.mir;
    w_mir.win_credit  = w_cc.win_credit;
    w_mir.ring_credit = w_room;
  end

  // Mirror write, broadcast to every copy on the edge that takes it
  assign mirror_wr_valid   = w_act.write_mirror;
  assign mirror_wr.session = w_session;
  assign mirror_wr.rec     = w_mir;

  // Session flops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q          <= '0;
      fin_sent_q      <= '0;
      close_pending_q <= '0;
    end else begin
      if (issue) busy_q[issue_ev.session] <= 1'b1;
      if (w_valid) busy_q[w_session] <= 1'b0;
      if (w_act.set_fin_sent) fin_sent_q[w_session] <= 1'b1;
      if (w_act.set_close_pending) close_pending_q[w_session] <= 1'b1;
      if (w_act.clr_close_pending) close_pending_q[w_session] <= 1'b0;
      if (w_act.write_mirror && (w_mir.state == TCP_CLOSED || w_mir.state == TCP_SYN_SENT)) begin
        fin_sent_q[w_session]      <= 1'b0;
        close_pending_q[w_session] <= 1'b0;
      end
    end
  end

  // rx_ctl leaves in the write-back cycle, as mirror_wr does, because
  // tmb_tcp_rx registers it. Its write-back lane then reaches every receive
  // table on the edge after this one, together with the registered outputs.
  assign rx_ctl_valid   = w_act.rxctl_open || w_act.cam_clear;
  assign rx_ctl.session = w_session;
  assign rx_ctl.op      = w_act.rxctl_open ? RXCTL_OPEN : RXCTL_CLOSE;
  assign rx_ctl.rcv_nxt = w_act.rcv_nxt;

  // Registered side outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_wb_valid <= 1'b0;
      commit_wb       <= '0;
      sess_ev_valid   <= 1'b0;
      sess_ev         <= '0;
      cam_wr_valid    <= 1'b0;
      cam_wr          <= '0;
    end else begin
      commit_wb_valid     <= w_act.commit_wb;
      commit_wb.session   <= w_session;
      commit_wb.len       <= w_ctx.ev.commit.len;

      sess_ev_valid       <= w_act.ev_established || w_act.ev_closed;
      sess_ev.session     <= w_session;
      sess_ev.established <= w_act.ev_established;
      sess_ev.closed      <= w_act.ev_closed;
      sess_ev.reset_rcvd  <= w_act.ev_reset_rcvd;
      sess_ev.timeout     <= w_act.ev_timeout;
      sess_ev.keepalive   <= w_act.ev_keepalive;

      cam_wr_valid        <= w_act.cam_set || w_act.cam_clear;
      cam_wr.session      <= w_session;
      cam_wr.valid        <= w_act.cam_set;
      cam_wr.peer_ip      <= key_peer_ip[w_session];
      cam_wr.peer_port    <= key_peer_port[w_session];
      cam_wr.local_port   <= w_mir.local_port;
    end
  end

  // ===========================================================================
  // Timer commands and retransmit requests
  // ===========================================================================

  logic                 delack_arm;
  logic [SESSION_W-1:0] delack_arm_session;

  tmb_tcp_timer_arm #(
      .CMD_T(TIMER_CMD_T)
  ) u_timer_arm (
      .clk               (clk),
      .rst_n             (rst_n),
      .glb_cfg           (glb_q),
      .wb_session        (w_session),
      .wb_tmr_valid      (w_act.tmr_valid),
      .wb_tmr_kind       (w_act.tmr_kind),
      .wb_tmr_delay      (w_act.tmr_delay),
      .wb_arm_time_wait  (w_act.arm_time_wait),
      .wb_arm_persist    (w_act.arm_persist),
      .wb_arm_keepalive  (w_act.arm_keepalive),
      .wb_cancel_persist (w_act.cancel_persist),
      .delack_arm        (delack_arm),
      .delack_arm_session(delack_arm_session),
      .timer_cmd_valid   (timer_cmd_valid),
      .timer_cmd         (timer_cmd)
  );

  tmb_tcp_retx_req #(
      .REQ_T(RETX_REQ_T)
  ) u_retx_req (
      .clk            (clk),
      .rst_n          (rst_n),
      .mirror_wr_valid(mirror_wr_valid),
      .mirror_wr      (mirror_wr),
      .fast_valid     (fast_valid),
      .fast_req       (fast_req),
      .wb_retx        (w_act.retx),
      .wb_range       (w_act.retx_range),
      .wb_restart     (w_act.retx_restart),
      .wb_session     (w_session),
      .wb_snd_una     (w_mir.snd_una),
      .wb_cwnd        (w_cc.cwnd),
      .wb_snd_wnd     (w_ctx.tcb.snd_wnd),
      .wb_recover     (w_ctx.tcb.recover),
      .retx_req_valid (retx_req_valid),
      .retx_req_ready (retx_req_ready),
      .retx_req       (retx_req)
  );

  // ===========================================================================
  // Control segments
  // ===========================================================================

  logic st_ack;
  logic st_dup;
  logic st_rst;

  tmb_tcp_ctrl_tx #(
      .TXD_T(TXD_T),
      .TXB_T(TXB_T)
  ) u_ctrl (
      .clk               (clk),
      .rst_n             (rst_n),
      .glb_cfg           (glb_q),
      .rx_mirror         (rx_mirror),
      .rd_valid          (ctrl_rd_valid),
      .rd_session        (ctrl_rd_session),
      .rd_hot            (ctrl_rd_hot),
      .sel_cfg           (ctrl_cfg),
      .sel_mir           (ctrl_mir),
      .sel_rxm           (ctrl_rxm),
      .ts_now            (ts_now),
      .a_valid           (a_valid_q),
      .a_ctx             (a_ctx),
      .mirror_wr_valid   (mirror_wr_valid),
      .mirror_wr         (mirror_wr),
      .seg_fire          (seg_fire),
      .seg_session       (seg_session),
      .seg_ack_req       (seg_ack_req),
      .delack_fire       (delack_fire),
      .delack_session    (delack_session),
      .delack_arm        (delack_arm),
      .delack_arm_session(delack_arm_session),
      .wb_valid          (w_live),
      .wb_session        (w_session),
      .wb_syn            (w_act.req_syn),
      .wb_fin            (w_act.req_fin),
      .wb_rst            (w_act.req_rst),
      .wb_ack            (w_act.req_ack),
      .wb_probe          (w_act.req_probe),
      .pending           (ctrl_pending),
      .held              (ctrl_held),
      .ctrl_valid        (ctrl_valid),
      .ctrl_ready        (ctrl_ready),
      .ctrl_desc         (ctrl_desc),
      .ctrl_beat         (ctrl_beat),
      .st_ack            (st_ack),
      .st_dup            (st_dup),
      .st_rst            (st_rst)
  );

  // ===========================================================================
  // Statistics
  // ===========================================================================

  // Pulses leave one cycle after their event from a register.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_out <= '0;
    end else begin
      stat_out                   <= '0;
      stat_out[ST_RETX_FAST]     <= fast_valid;
      stat_out[ST_RETX_TIMEOUT]  <= w_act.st_retx_timeout;
      stat_out[ST_ACKS_SENT]     <= st_ack;
      stat_out[ST_DUP_ACKS_SENT] <= st_dup;
      stat_out[ST_RST_RCVD]      <= w_act.st_rst_rcvd;
      stat_out[ST_RST_SENT]      <= st_rst;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid |-> busy_q[w_session])
  else $error("tmb_tcp_state: write-back for a session not marked busy");

  a_busy_bound :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(busy_q) <= PIPE_SLOTS)
  else $error("tmb_tcp_state: more sessions busy than pipeline stages");

  // Nothing reaches the tables while they sweep their reset values
  a_no_issue_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) !tables_ready |-> !issue)
  else $error("tmb_tcp_state: event issued during the table reset sweep");

  // Mirror entries change only by these writes, and the reset record meets
  // every check, so each record is checked as it is written.
  a_una_le_max :
  assert property (@(posedge clk) disable iff (!rst_n) mirror_wr_valid |-> seq_le(
      mirror_wr.rec.snd_una, mirror_wr.rec.snd_max
  ))
  else $error("tmb_tcp_state: snd_una beyond snd_max on session %0d", mirror_wr.session);

  a_ring_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   mirror_wr_valid |-> 32'(mirror_wr.rec.ring_credit) <= 32'(unsigned'(RING)))
  else $error("tmb_tcp_state: ring credit above the ring size on session %0d", mirror_wr.session);

  a_win_credit_sign :
  assert property (@(posedge clk) disable iff (!rst_n) mirror_wr_valid |-> !mirror_wr.rec.win_credit[31])
  else $error("tmb_tcp_state: window credit wrapped on session %0d", mirror_wr.session);

  a_flight_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
                   mirror_wr_valid && mirror_wr.rec.state != TCP_CLOSED |->
                   (mirror_wr.rec.snd_max - mirror_wr.rec.snd_una) <= 32'(unsigned'(RING)))
  else $error("tmb_tcp_state: bytes in flight exceed the ring on session %0d", mirror_wr.session);
`endif

endmodule
