// =============================================================================
// tmb_tcp_pipe_wrap.sv : TCB pipeline and write-back for unit timing
// =============================================================================

// The stage A context and the TCB read address are registered here, as the
// issue stage of tmb_tcp_state registers them. The issue copy of the mirror
// is read with the TCB and written by the write-back, as in tmb_tcp_tables.
module tmb_tcp_pipe_wrap
  import tmb_pkg::*;
  import tmb_tcp_pkg::*;
(
    input  logic                           clk,
    // The sweep assertions of the mirror copy count as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input  logic                           rst_n,
    // verilator lint_on SYNCASYNCNET
    input  tmb_glb_cfg_t                   glb_cfg,
    // Stage A inputs
    input  logic                           a_valid,
    input  tmb_tcp_ev_t                    a_ev,
    input  logic            [        31:0] a_ts,
    input  logic                           a_fin_sent,
    input  logic                           a_close_pending,
    input  logic                           a_ts_en,
    input  logic                           a_ws_en,
    input  logic            [SESSIONS-1:0] spec_busy,
    // Retransmit channel
    output logic                           retx_req_valid,
    input  logic                           retx_req_ready,
    output tmb_retx_req_t                  retx_req,
    input  tmb_retx_pin_t                  retx_pin,
    output logic            [SESSIONS-1:0] refresh,
    output logic            [SESSIONS-1:0] retx_busy,
    input  logic                           refresh_issue,
    input  logic           [SESSION_W-1:0] refresh_session,
    // Write-back
    output logic                           w_valid,
    output logic           [SESSION_W-1:0] w_session,
    output logic                           w_live,
    output tmb_tcp_act_t                   w_act,
    output logic                           mirror_wr_valid,
    output tmb_mirror_wr_t                 mirror_wr,
    output logic                           rx_ctl_valid,
    output tmb_rx_ctl_t                    rx_ctl,
    output logic                           fast_stat,
    // Timer commands
    input  logic                           delack_arm,
    input  logic           [SESSION_W-1:0] delack_arm_session,
    output logic                           timer_cmd_valid,
    output tmb_timer_cmd_t                 timer_cmd
);

  // ===========================================================================
  // Input registers
  // ===========================================================================

  tmb_glb_cfg_t                        glb_q;
  logic                                a_valid_q;
  tmb_tcp_ctx_t                        a_ctx_q;
  logic                                issue_q;
  logic         [SESSION_W-1:0]        issue_session_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      glb_q           <= GLB_CFG_RESET;
      a_valid_q       <= 1'b0;
      a_ctx_q         <= '0;
      issue_q         <= 1'b0;
      issue_session_q <= '0;
    end else begin
      glb_q                 <= glb_cfg;
      a_valid_q             <= a_valid;
      a_ctx_q               <= '0;
      a_ctx_q.ev            <= a_ev;
      a_ctx_q.ts            <= a_ts;
      a_ctx_q.fin_sent      <= a_fin_sent;
      a_ctx_q.close_pending <= a_close_pending;
      a_ctx_q.ts_en         <= a_ts_en;
      a_ctx_q.ws_en         <= a_ws_en;
      issue_q               <= a_valid;
      issue_session_q       <= a_ev.session;
    end
  end

  // ===========================================================================
  // TCB RAM and pipeline
  // ===========================================================================

  logic          [TCB_W-1:0] tcb_rdata;
  logic                      tcb_we;
  tmb_tcb_t                  w_tcb;
  // verilator lint_off UNUSEDSIGNAL
  tmb_tcp_ctx_t              w_ctx;
  tmb_mirror_t               e_mir;
  // verilator lint_on UNUSEDSIGNAL
  logic        [SESSION_W-1:0] e_session;
  tmb_cc_out_t               w_cc;
  logic                      fast_valid;
  tmb_retx_req_t             fast_req;

  // Statistics pulse register, as in tmb_tcp_state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fast_stat <= 1'b0;
    else fast_stat <= fast_valid;
  end

  tmb_ram_1r1w #(
      .WIDTH(TCB_W),
      .DEPTH(SESSIONS)
  ) u_tcb (
      .clk  (clk),
      .re   (issue_q),
      .raddr(issue_session_q),
      .rdata(tcb_rdata),
      .we   (tcb_we),
      .waddr(w_session),
      .wdata(w_tcb)
  );

  tmb_mirror_t a_mir;
  // verilator lint_off UNUSEDSIGNAL
  logic        mirror_ready;
  // verilator lint_on UNUSEDSIGNAL

  tmb_sess_ram #(
      .T     (tmb_mirror_t),
      .BYPASS(1'b0)
  ) u_issue_mir (
      .clk       (clk),
      .rst_n     (rst_n),
      .ready     (mirror_ready),
      .wr_valid  (mirror_wr_valid),
      .wr_session(mirror_wr.session),
      .wr_data   (mirror_wr.rec),
      .rd_valid  (issue_q),
      .rd_session(issue_session_q),
      .rd_data   (a_mir)
  );

  tmb_tcp_ctx_t a_ctx;

  always_comb begin
    a_ctx     = a_ctx_q;
    a_ctx.mir = a_mir;
  end

  tmb_tcp_pipe u_pipe (
      .clk       (clk),
      .rst_n     (rst_n),
      .glb_cfg   (glb_q),
      .a_valid   (a_valid_q),
      .a_ctx     (a_ctx),
      .a_tcb     (tmb_tcb_t'(tcb_rdata)),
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

  logic [RING_W-1:0] w_room;
  tmb_mirror_t       w_mir;

  assign w_session = w_ctx.ev.session;
  assign w_act     = w_live ? w_ctx.act : '0;
  assign tcb_we    = w_act.write_tcb;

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

  tmb_tcp_ring u_ring (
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
      .refresh_issue  (refresh_issue),
      .refresh_session(refresh_session),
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

  assign mirror_wr_valid   = w_act.write_mirror;
  assign mirror_wr.session = w_session;
  assign mirror_wr.rec     = w_mir;

  assign rx_ctl_valid   = w_act.rxctl_open || w_act.cam_clear;
  assign rx_ctl.session = w_session;
  assign rx_ctl.op      = w_act.rxctl_open ? RXCTL_OPEN : RXCTL_CLOSE;
  assign rx_ctl.rcv_nxt = w_act.rcv_nxt;

  // ===========================================================================
  // Timer commands and retransmit requests
  // ===========================================================================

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
      .wb_cancel_persist (w_act.cancel_persist),
      .delack_arm        (delack_arm),
      .delack_arm_session(delack_arm_session),
      .timer_cmd_valid   (timer_cmd_valid),
      .timer_cmd         (timer_cmd)
  );

  tmb_tcp_retx_req u_retx_req (
      .clk           (clk),
      .rst_n         (rst_n),
      .mirror_wr_valid(mirror_wr_valid),
      .mirror_wr     (mirror_wr),
      .fast_valid    (fast_valid),
      .fast_req      (fast_req),
      .wb_retx       (w_act.retx),
      .wb_session    (w_session),
      .retx_req_valid(retx_req_valid),
      .retx_req_ready(retx_req_ready),
      .retx_req      (retx_req)
  );

endmodule
