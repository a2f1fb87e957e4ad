// =============================================================================
// tmb_tcp_state.sv : TCB pipeline, mirrors and connection control
// =============================================================================

module tmb_tcp_state
  import tmb_pkg::*;
  import tmb_tcp_pkg::*;
#(
    parameter tmb_cfg_t CFG = TMB_CFG
) (
    input  logic                              clk,
    // rst_n also gates every ready, so no transfer is taken in reset.
    // verilator lint_off SYNCASYNCNET
    input  logic                              rst_n,
    // verilator lint_on SYNCASYNCNET
    input  tmb_glb_cfg_t                      glb_cfg,
    input  logic                              scfg_wr_valid,
    input  tmb_sess_cfg_wr_t                  scfg_wr,
    input  logic                              cmd_valid,
    output logic                              cmd_ready,
    input  tmb_cmd_t                          cmd,
    output logic                              sess_ev_valid,
    output tmb_sess_ev_t                      sess_ev,
    input  logic                              seg_valid,
    output logic                              seg_ready,
    input  tmb_seg_t                          seg,
    input  logic              [RXM_LANES-1:0] rxm_wr_valid,
    input  tmb_rx_mirror_wr_t [RXM_LANES-1:0] rxm_wr,
    output logic                              rx_ctl_valid,
    output tmb_rx_ctl_t                       rx_ctl,
    output logic                              cam_wr_valid,
    output tmb_cam_wr_t                       cam_wr,
    input  logic                              commit_valid,
    output logic                              commit_ready,
    input  tmb_commit_t                       commit,
    output logic                              commit_wb_valid,
    output tmb_commit_wb_t                    commit_wb,
    input  logic              [ SESSIONS-1:0] spec_busy,
    output logic                              timer_cmd_valid,
    output tmb_timer_cmd_t                    timer_cmd,
    input  logic                              timer_exp_valid,
    output logic                              timer_exp_ready,
    input  tmb_timer_exp_t                    timer_exp,
    input  logic              [         31:0] ts_now,
    output logic                              retx_req_valid,
    input  logic                              retx_req_ready,
    output tmb_retx_req_t                     retx_req,
    input  tmb_retx_pin_t                     retx_pin,
    output logic                              ctrl_valid,
    input  logic                              ctrl_ready,
    output tmb_txd_t                          ctrl_desc,
    output tmb_txb_t                          ctrl_beat,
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

  if (CFG.sessions != SESSIONS) begin : g_cfg_check
    $error("tmb_tcp_state: CFG.sessions must equal SESSIONS");
  end

  // Ports take no transfer while the synchronized reset is asserted.
  logic run;
  assign run = rst_n;

  // ===========================================================================
  // Per-session flops
  // ===========================================================================

  tmb_mirror_t    [ SESSIONS-1:0] mirror_q;
  tmb_sess_cfg_t  [ SESSIONS-1:0] sess_cfg;
  tmb_rx_mirror_t [ SESSIONS-1:0] rx_mirror;
  logic           [ SESSIONS-1:0] busy_q;
  logic           [ SESSIONS-1:0] fin_sent_q;
  logic           [ SESSIONS-1:0] close_pending_q;
  logic           [ SESSIONS-1:0] refresh_q;
  logic           [ SESSIONS-1:0] ctrl_pending;
  logic           [ SESSIONS-1:0] ctrl_held;
  tmb_retx_pin_t                  pin_q;


  // ===========================================================================
  // Session tables
  // ===========================================================================

  logic           [SESSION_W-1:0] issue_session;
  logic           [SESSION_W-1:0] ctrl_rd_session;
  // The issue stage reads ts_en and ws_en only.
  // verilator lint_off UNUSEDSIGNAL
  tmb_sess_cfg_t                  issue_cfg;
  // verilator lint_on UNUSEDSIGNAL
  tmb_mirror_t                    issue_mir;
  tmb_sess_cfg_t                  ctrl_cfg;
  tmb_mirror_t                    ctrl_mir;
  tmb_rx_mirror_t                 ctrl_rxm;

  tmb_tcp_tables u_tables (
      .clk            (clk),
      .rst_n          (rst_n),
      .scfg_wr_valid  (scfg_wr_valid),
      .scfg_wr        (scfg_wr),
      .rxm_wr_valid   (rxm_wr_valid),
      .rxm_wr         (rxm_wr),
      .mirror_wr_valid(mirror_wr_valid),
      .mirror_wr      (mirror_wr),
      .sess_cfg       (sess_cfg),
      .rx_mirror      (rx_mirror),
      .mirror         (mirror_q),
      .issue_session  (issue_session),
      .issue_cfg      (issue_cfg),
      .issue_mir      (issue_mir),
      .ctrl_session   (ctrl_rd_session),
      .ctrl_cfg       (ctrl_cfg),
      .ctrl_mir       (ctrl_mir),
      .ctrl_rxm       (ctrl_rxm),
      .sess_state     (sess_state),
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

  // A command waits in its register for the event pipeline or the open
  // sequencer. The port takes one only while the register is empty and no
  // open is drawing, so an OPEN starts in the cycle after its transfer.
  logic     cmd_in_valid_q;
  tmb_cmd_t cmd_in_q;
  logic     cmd_in_closed_q;
  logic     cmd_in_take;
  logic     open_idle;

  assign cmd_ready = run && !cmd_in_valid_q && open_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_in_valid_q  <= 1'b0;
      cmd_in_q        <= '0;
      cmd_in_closed_q <= 1'b0;
    end else if (cmd_valid && cmd_ready) begin
      cmd_in_valid_q  <= 1'b1;
      cmd_in_q        <= cmd;
      cmd_in_closed_q <= (mirror_q[cmd.session].state == TCP_CLOSED);
    end else if (cmd_in_take) begin
      cmd_in_valid_q <= 1'b0;
    end
  end

  // Segments, commits and expiries are registered before arbitration, so no
  // ready depends on a port's payload and the busy lookup starts from a flop.
  logic           seg_in_valid;
  logic           seg_in_ready;
  logic           seg_skid_ready;
  tmb_seg_t       seg_in;
  logic           commit_in_valid;
  logic           commit_in_ready;
  logic           commit_skid_ready;
  tmb_commit_t    commit_in;
  logic           exp_in_valid;
  logic           exp_in_ready;
  logic           exp_skid_ready;
  tmb_timer_exp_t exp_in;

  assign seg_ready       = run && seg_skid_ready;
  assign commit_ready    = run && commit_skid_ready;
  assign timer_exp_ready = run && exp_skid_ready;

  tmb_skid #(
      .T(tmb_seg_t)
  ) u_seg_in (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(seg_valid && run),
      .s_ready(seg_skid_ready),
      .s_data (seg),
      .m_valid(seg_in_valid),
      .m_ready(seg_in_ready),
      .m_data (seg_in)
  );

  tmb_skid #(
      .T(tmb_commit_t)
  ) u_commit_in (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(commit_valid && run),
      .s_ready(commit_skid_ready),
      .s_data (commit),
      .m_valid(commit_in_valid),
      .m_ready(commit_in_ready),
      .m_data (commit_in)
  );

  tmb_skid #(
      .T(tmb_timer_exp_t)
  ) u_exp_in (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(timer_exp_valid && run),
      .s_ready(exp_skid_ready),
      .s_data (timer_exp),
      .m_valid(exp_in_valid),
      .m_ready(exp_in_ready),
      .m_data (exp_in)
  );

  // ===========================================================================
  // LFSR and open sequencer
  // ===========================================================================

  logic                          sample_req;
  logic                          sample_grant;
  logic          [         31:0] sample;
  logic          [         31:0] usec4;
  logic                          open_start;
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
      .clk          (clk),
      .rst_n        (rst_n),
      .glb_cfg      (glb_q),
      .sess_cfg     (sess_cfg),
      .mirror       (mirror_q),
      .start        (open_start),
      .start_session(cmd_in_q.session),
      .idle         (open_idle),
      .sample_req   (sample_req),
      .sample_grant (sample_grant),
      .sample       (sample),
      .usec4        (usec4),
      .ev_valid     (open_valid),
      .ev_ready     (open_ready),
      .ev_session   (open_session),
      .ev_open      (open_data)
  );

  // ===========================================================================
  // Event arbitration
  // ===========================================================================

  logic                      tmr_delack;
  logic                      cand_seg;
  logic                      cand_commit;
  logic                      cand_timer;
  logic                      cand_cmd;
  logic                      cand_open;
  logic                      cand_fin;
  logic                      cand_refresh;
  logic        [SESSION_W:0] fin_pick;
  logic        [SESSION_W:0] refresh_pick;
  logic                      issue;
  tmb_tcp_ev_t               issue_ev;

  assign tmr_delack = (exp_in.kind == TMR_DELACK);
  assign fin_pick = first_set(close_pending_q & ~fin_sent_q & ~spec_busy_q & ~busy_q);
  assign refresh_pick = first_set(refresh_q & ~busy_q);

  assign cand_seg = seg_in_valid && !busy_q[seg_in.session];
  assign cand_commit = commit_in_valid && !busy_q[commit_in.session];
  assign cand_timer = exp_in_valid && !tmr_delack && !busy_q[exp_in.session];
  assign cand_cmd = cmd_in_valid_q && (cmd_in_q.op != CMD_OPEN) && !busy_q[cmd_in_q.session];
  assign cand_open = open_valid && !busy_q[open_session] && !ctrl_pending[open_session] &&
                     !ctrl_held[open_session];
  assign cand_fin = fin_pick[SESSION_W];
  assign cand_refresh = refresh_pick[SESSION_W];

  always_comb begin
    issue_ev        = '0;
    issue_ev.seg    = seg_in;
    issue_ev.commit = commit_in;
    issue_ev.tmr    = exp_in.kind;
    issue_ev.open   = open_data;
    issue           = run;
    seg_in_ready    = 1'b0;
    commit_in_ready = 1'b0;
    exp_in_ready    = run && exp_in_valid && tmr_delack;
    cmd_in_take     = run && cmd_in_valid_q && (cmd_in_q.op == CMD_OPEN);
    open_ready      = 1'b0;
    if (cand_seg) begin
      issue_ev.kind    = EV_SEG;
      issue_ev.session = seg_in.session;
      seg_in_ready     = run;
    end else if (cand_commit) begin
      issue_ev.kind    = EV_COMMIT;
      issue_ev.session = commit_in.session;
      commit_in_ready  = run;
    end else if (cand_timer) begin
      issue_ev.kind    = EV_TIMER;
      issue_ev.session = exp_in.session;
      exp_in_ready     = run;
    end else if (cand_cmd) begin
      issue_ev.kind    = (cmd_in_q.op == CMD_CLOSE) ? EV_CLOSE : EV_RESET;
      issue_ev.session = cmd_in_q.session;
      cmd_in_take      = run;
    end else if (cand_open) begin
      issue_ev.kind    = EV_OPEN;
      issue_ev.session = open_session;
      open_ready       = run;
    end else if (cand_fin) begin
      issue_ev.kind    = EV_FIN;
      issue_ev.session = fin_pick[SESSION_W-1:0];
    end else if (cand_refresh) begin
      issue_ev.kind    = EV_REFRESH;
      issue_ev.session = refresh_pick[SESSION_W-1:0];
    end else begin
      issue = 1'b0;
    end
  end

  assign open_start = run && cmd_in_valid_q && (cmd_in_q.op == CMD_OPEN) && cmd_in_closed_q;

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
      a_ts_q            <= '0;
      a_fin_sent_q      <= 1'b0;
      a_close_pending_q <= 1'b0;
    end else begin
      a_valid_q <= issue;
      if (issue) begin
        a_ev_q            <= issue_ev;
        a_ts_q            <= ts_now;
        a_fin_sent_q      <= fin_sent_q[issue_ev.session];
        a_close_pending_q <= close_pending_q[issue_ev.session];
      end
    end
  end

  // The mirror and configuration of the event come from the read ports. No
  // write-back of the session can meet its issue, because the session is busy
  // until the cycle after its write-back.
  assign issue_session = issue_ev.session;

  always_comb begin
    a_ctx               = '0;
    a_ctx.ev            = a_ev_q;
    a_ctx.ts            = a_ts_q;
    a_ctx.fin_sent      = a_fin_sent_q;
    a_ctx.close_pending = a_close_pending_q;
    a_ctx.mir           = issue_mir;
    a_ctx.ts_en         = issue_cfg.ts_en;
    a_ctx.ws_en         = issue_cfg.ws_en;
  end

  tmb_ram_1r1w #(
      .WIDTH(TCB_W),
      .DEPTH(SESSIONS)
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

  logic                           fast_valid;
  tmb_retx_req_t                  fast_req;
  // Stage E carries the final mirror, read only for the ring credit terms.
  // verilator lint_off UNUSEDSIGNAL
  tmb_mirror_t                    e_mir;
  // verilator lint_on UNUSEDSIGNAL
  logic           [SESSION_W-1:0] e_session;

  tmb_tcp_pipe u_pipe (
      .clk       (clk),
      .rst_n     (rst_n),
      .glb_cfg   (glb_q),
      .a_valid   (a_valid_q),
      .a_ctx     (a_ctx),
      .a_tcb     (tmb_tcb_t'(tcb_rdata)),
      .fast_valid(fast_valid),
      .fast_req  (fast_req),
      .e_mir     (e_mir),
      .e_session (e_session),
      .w_valid   (w_valid),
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

  // A FIN waits while an order of its session is unresolved.
  assign w_live = w_valid && !(w_ctx.ev.kind == EV_FIN && spec_busy_q[w_session]);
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
  //
  // The pin is taken from pin_q, so in stage E it is the pin of two cycles
  // before the write-back. A later pin comes from a request presented in
  // stage E or accepted one or two cycles before it, and starts at or above
  // that request's seq, so the seq stands in for it. The builder clips the
  // pin to the snd_una of the cycle after the acceptance, which is older
  // than this write-back when the request is accepted in stage E, so that
  // request must count too. A credit lowered by a request asks for a
  // refresh, because the request may never pin.
  tmb_retx_acc_t     acc_q;
  tmb_retx_acc_t     acc_d_q;
  logic [RING_W-1:0] e_room_una;
  logic [RING_W-1:0] e_room_pin;
  logic [RING_W-1:0] e_room_req;
  logic [RING_W-1:0] e_room_acc;
  logic [RING_W-1:0] e_room_acc_d;
  logic [RING_W-1:0] e_room_low;
  logic [RING_W-1:0] e_room_live;
  logic [RING_W-1:0] e_room;
  logic [RING_W-1:0] w_room_q;
  logic              w_guarded_q;

  function automatic logic [RING_W-1:0] ring_room(logic [31:0] snd_max, logic [31:0] base);
    logic [31:0] span;
    span = snd_max - base;
    return (span >= 32'(RING)) ? '0 : RING_W'(32'(RING) - span);
  endfunction

  function automatic logic [RING_W-1:0] room_min(logic [RING_W-1:0] a, logic [RING_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  always_comb begin
    e_room_una   = ring_room(e_mir.snd_max, e_mir.snd_una);
    e_room_pin   = RING_W'(RING);
    e_room_req   = RING_W'(RING);
    e_room_acc   = RING_W'(RING);
    e_room_acc_d = RING_W'(RING);
    if (pin_q.valid && pin_q.session == e_session) begin
      e_room_pin = ring_room(e_mir.snd_max, pin_q.start);
    end
    if (retx_req_valid && retx_req.session == e_session) begin
      e_room_req = ring_room(e_mir.snd_max, retx_req.seq);
    end
    if (acc_q.valid && acc_q.session == e_session) begin
      e_room_acc = ring_room(e_mir.snd_max, acc_q.seq);
    end
    if (acc_d_q.valid && acc_d_q.session == e_session) begin
      e_room_acc_d = ring_room(e_mir.snd_max, acc_d_q.seq);
    end
    e_room_low  = room_min(e_room_req, room_min(e_room_acc, e_room_acc_d));
    e_room_live = room_min(e_room_una, e_room_pin);
    e_room      = room_min(e_room_live, e_room_low);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q       <= '0;
      acc_d_q     <= '0;
      w_room_q    <= '0;
      w_guarded_q <= 1'b0;
    end else begin
      acc_q.valid   <= retx_req_valid && retx_req_ready;
      acc_q.session <= retx_req.session;
      acc_q.seq     <= retx_req.seq;
      acc_d_q       <= acc_q;
      w_room_q      <= e_room;
      w_guarded_q   <= e_room_low < e_room_live;
    end
  end

  always_comb begin
    w_mir             = w_ctx.mir;
    w_mir.win_credit  = w_cc.win_credit;
    w_mir.ring_credit = w_room_q;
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

  // Registered side outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_wb_valid <= 1'b0;
      commit_wb       <= '0;
      sess_ev_valid   <= 1'b0;
      sess_ev         <= '0;
      cam_wr_valid    <= 1'b0;
      cam_wr          <= '0;
      rx_ctl_valid    <= 1'b0;
      rx_ctl          <= '0;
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

      cam_wr_valid        <= w_act.cam_set || w_act.cam_clear;
      cam_wr.session      <= w_session;
      cam_wr.valid        <= w_act.cam_set;
      cam_wr.peer_ip      <= sess_cfg[w_session].peer_ip;
      cam_wr.peer_port    <= sess_cfg[w_session].peer_port;
      cam_wr.local_port   <= w_mir.local_port;

      rx_ctl_valid        <= w_act.rxctl_open || w_act.cam_clear;
      rx_ctl.session      <= w_session;
      rx_ctl.op           <= w_act.rxctl_open ? RXCTL_OPEN : RXCTL_CLOSE;
      rx_ctl.rcv_nxt      <= w_act.rcv_nxt;
    end
  end

  // ===========================================================================
  // Timer commands and retransmit requests
  // ===========================================================================

  logic                 delack_arm;
  logic [SESSION_W-1:0] delack_arm_session;

  tmb_tcp_timer_arm u_timer_arm (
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
      .delack_arm        (delack_arm),
      .delack_arm_session(delack_arm_session),
      .timer_cmd_valid   (timer_cmd_valid),
      .timer_cmd         (timer_cmd)
  );

  tmb_tcp_retx_req u_retx_req (
      .clk           (clk),
      .rst_n         (rst_n),
      .mirror        (mirror_q),
      .fast_valid    (fast_valid),
      .fast_req      (fast_req),
      .wb_retx       (w_act.retx),
      .wb_session    (w_session),
      .retx_req_valid(retx_req_valid),
      .retx_req_ready(retx_req_ready),
      .retx_req      (retx_req)
  );

  // ===========================================================================
  // Pin changes and guarded credits refresh the ring credit
  // ===========================================================================

  logic pin_changed;

  assign pin_changed = (pin_q != retx_pin);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pin_q     <= '0;
      refresh_q <= '0;
    end else begin
      pin_q <= retx_pin;
      if (issue && issue_ev.kind == EV_REFRESH) refresh_q[issue_ev.session] <= 1'b0;
      if (pin_changed && pin_q.valid) refresh_q[pin_q.session] <= 1'b1;
      if (pin_changed && retx_pin.valid) refresh_q[retx_pin.session] <= 1'b1;
      if (w_act.write_mirror && w_guarded_q) refresh_q[w_session] <= 1'b1;
    end
  end

  // ===========================================================================
  // Control segments
  // ===========================================================================

  logic st_ack;
  logic st_dup;
  logic st_rst;

  tmb_tcp_ctrl_tx u_ctrl (
      .clk               (clk),
      .rst_n             (rst_n),
      .glb_cfg           (glb_q),
      .rx_mirror         (rx_mirror),
      .rd_session        (ctrl_rd_session),
      .sel_cfg           (ctrl_cfg),
      .sel_mir           (ctrl_mir),
      .sel_rxm           (ctrl_rxm),
      .fin_sent          (fin_sent_q),
      .ts_now            (ts_now),
      .seg_fire          (seg_in_valid && seg_in_ready),
      .seg_session       (seg_in.session),
      .seg_ack_req       (seg_in.ack_req),
      .delack_fire       (exp_in_valid && exp_in_ready && tmr_delack),
      .delack_session    (exp_in.session),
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
  a_issue_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> !busy_q[issue_ev.session])
  else $error("tmb_tcp_state: event issued for a session in the pipeline");

  a_one_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid |-> busy_q[w_session])
  else $error("tmb_tcp_state: write-back for a session not marked busy");

  a_busy_bound :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(busy_q) <= PIPE_SLOTS)
  else $error("tmb_tcp_state: more sessions busy than pipeline stages");

  a_seg_hold :
  assert property (@(posedge clk) disable iff (!rst_n) seg_valid && !seg_ready |=> seg_valid)
  else $error("tmb_tcp_state: segment withdrawn");

  a_commit_hold :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid && !commit_ready |=> commit_valid)
  else $error("tmb_tcp_state: commit withdrawn");

  // The credit written never counts ring space that the live pin holds
  logic [RING_W-1:0] live_room;

  always_comb begin
    live_room = ring_room(w_ctx.mir.snd_max, w_ctx.mir.snd_una);
    if (retx_pin.valid && retx_pin.session == w_session) begin
      live_room = room_min(live_room, ring_room(w_ctx.mir.snd_max, retx_pin.start));
    end
  end

  a_ring_credit_pin :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid |-> w_room_q <= live_room)
  else $error("tmb_tcp_state: ring credit counts space that the live pin holds");

  // A new pin never finds a mirror that counts its bytes as free
  a_pin_after_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   retx_pin.valid && retx_pin != pin_q |->
                   mirror_q[retx_pin.session].ring_credit <=
                   ring_room(mirror_q[retx_pin.session].snd_max, retx_pin.start))
  else $error("tmb_tcp_state: mirrored ring credit counts the bytes of a new pin");

  // The stand-in above holds only if a new pin comes from the request
  // accepted two cycles before it and starts at or above its seq.
  a_pin_from_request :
  assert property (@(posedge clk) disable iff (!rst_n)
                   retx_pin.valid && retx_pin != pin_q |->
                   acc_d_q.valid && retx_pin.session == acc_d_q.session &&
                   !seq_lt(retx_pin.start, acc_d_q.seq))
  else $error("tmb_tcp_state: pin without a request accepted two cycles before");

  a_ring_credit_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
                   w_valid && !($past(pin_q.valid) && $past(pin_q.session) == w_session) &&
                   !($past(retx_req_valid) && $past(retx_req.session) == w_session) &&
                   !($past(acc_q.valid) && $past(acc_q.session) == w_session) &&
                   !($past(acc_d_q.valid) && $past(acc_d_q.session) == w_session) |->
                   w_room_q == ring_room(w_ctx.mir.snd_max, w_ctx.mir.snd_una))
  else $error("tmb_tcp_state: ring credit differs from its definition");

  for (genvar s = 0; s < SESSIONS; s++) begin : g_session_asserts
    a_una_le_max :
    assert property (@(posedge clk) disable iff (!rst_n) seq_le(
        mirror_q[s].snd_una, mirror_q[s].snd_max
    ))
    else $error("tmb_tcp_state: snd_una beyond snd_max on session %0d", s);

    a_ring_credit_range :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(mirror_q[s].ring_credit) <= 32'(RING))
    else $error("tmb_tcp_state: ring credit above the ring size on session %0d", s);

    a_win_credit_sign :
    assert property (@(posedge clk) disable iff (!rst_n) !mirror_q[s].win_credit[31])
    else $error("tmb_tcp_state: window credit wrapped on session %0d", s);

    a_flight_in_ring :
    assert property (@(posedge clk) disable iff (!rst_n) mirror_q[s].state != TCP_CLOSED |->
        (mirror_q[s].snd_max - mirror_q[s].snd_una) <= 32'(RING))
    else $error("tmb_tcp_state: bytes in flight exceed the ring on session %0d", s);
  end
`endif

endmodule
