// =============================================================================
// tmb_tcp_issue_wrap.sv : event issue and issue-stage reads for unit timing
// =============================================================================

// The issue stage with the issue copy of the mirror, the option flops and
// their read ports and the TCB RAM, as tmb_tcp_state and tmb_tcp_tables
// connect them. Signals that come from flops of other submodules (open
// sequencer, control builder, stage E, the write-back and the retransmit
// request) are registered here from ports.
module tmb_tcp_issue_wrap
  import tmb_pkg::*;
  import tmb_tcp_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // Event ports
    input  logic                           cmd_valid,
    output logic                           cmd_ready,
    input  tmb_cmd_t                       cmd,
    input  logic                           seg_valid,
    output logic                           seg_ready,
    input  tmb_seg_t                       seg,
    input  logic                           commit_valid,
    output logic                           commit_ready,
    input  tmb_commit_t                    commit,
    input  logic                           timer_exp_valid,
    output logic                           timer_exp_ready,
    input  tmb_timer_exp_t                 timer_exp,
    input  logic           [ SESSIONS-1:0] spec_busy,
    input  logic           [         31:0] ts_now,
    // Table writes
    input  logic                           scfg_wr_valid,
    input  tmb_sess_cfg_wr_t               scfg_wr,
    input  logic                           mirror_wr_valid,
    input  tmb_mirror_wr_t                 mirror_wr,
    // Sources in other submodules
    input  logic                           open_idle,
    output logic                           open_start,
    output logic           [SESSION_W-1:0] open_start_session,
    input  logic                           open_valid,
    output logic                           open_ready,
    input  logic           [SESSION_W-1:0] open_session,
    input  tmb_tcp_open_t                  open_data,
    input  logic           [ SESSIONS-1:0] ctrl_pending,
    input  logic           [ SESSIONS-1:0] ctrl_held,
    input  logic                           retx_req_valid,
    input  logic                           retx_req_ready,
    input  tmb_retx_req_t                  retx_req,
    input  tmb_retx_pin_t                  retx_pin,
    input  tmb_mirror_t                    e_mir,
    input  logic           [SESSION_W-1:0] e_session,
    // Write-back
    input  logic                           w_valid,
    input  logic           [SESSION_W-1:0] w_session,
    input  logic                           w_write_tcb,
    input  logic           [    TCB_W-1:0] w_tcb,
    input  logic                           w_set_fin_sent,
    input  logic                           w_set_close_pending,
    output logic                           w_room_valid,
    output logic           [   RING_W-1:0] w_room,
    // Stage A
    output logic                           a_valid,
    output tmb_tcp_ctx_t                   a_ctx,
    output logic           [    TCB_W-1:0] a_tcb,
    output logic                           seg_fire,
    output logic           [SESSION_W-1:0] seg_session,
    output tmb_ack_req_e                   seg_ack_req,
    output logic                           delack_fire,
    output logic           [SESSION_W-1:0] delack_session
);

  // ===========================================================================
  // Registered inputs
  // ===========================================================================

  logic                            open_idle_q;
  logic                            open_valid_q;
  logic          [SESSION_W-1:0]   open_session_q;
  tmb_tcp_open_t                   open_data_q;
  logic          [ SESSIONS-1:0]   ctrl_pending_q;
  logic          [ SESSIONS-1:0]   ctrl_held_q;
  logic                            retx_req_valid_q;
  logic                            retx_req_ready_q;
  tmb_retx_req_t                   retx_req_q;
  tmb_mirror_t                     e_mir_q;
  logic          [SESSION_W-1:0]   e_session_q;
  logic                            w_valid_q;
  logic          [SESSION_W-1:0]   w_session_q;
  logic                            w_write_tcb_q;
  logic          [    TCB_W-1:0]   w_tcb_q;
  logic                            w_set_fin_sent_q;
  logic                            w_set_close_pending_q;
  logic          [ SESSIONS-1:0]   spec_busy_q;
  logic                            scfg_wr_valid_q;
  tmb_sess_cfg_wr_t                scfg_wr_q;
  logic                            mirror_wr_valid_q;
  tmb_mirror_wr_t                  mirror_wr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_idle_q           <= 1'b1;
      open_valid_q          <= 1'b0;
      open_session_q        <= '0;
      open_data_q           <= '0;
      ctrl_pending_q        <= '0;
      ctrl_held_q           <= '0;
      retx_req_valid_q      <= 1'b0;
      retx_req_ready_q      <= 1'b0;
      retx_req_q            <= '0;
      e_mir_q               <= '0;
      e_session_q           <= '0;
      w_valid_q             <= 1'b0;
      w_session_q           <= '0;
      w_write_tcb_q         <= 1'b0;
      w_tcb_q               <= '0;
      w_set_fin_sent_q      <= 1'b0;
      w_set_close_pending_q <= 1'b0;
      spec_busy_q           <= '0;
      scfg_wr_valid_q       <= 1'b0;
      scfg_wr_q             <= '0;
      mirror_wr_valid_q     <= 1'b0;
      mirror_wr_q           <= '0;
    end else begin
      open_idle_q           <= open_idle;
      open_valid_q          <= open_valid;
      open_session_q        <= open_session;
      open_data_q           <= open_data;
      ctrl_pending_q        <= ctrl_pending;
      ctrl_held_q           <= ctrl_held;
      retx_req_valid_q      <= retx_req_valid;
      retx_req_ready_q      <= retx_req_ready;
      retx_req_q            <= retx_req;
      e_mir_q               <= e_mir;
      e_session_q           <= e_session;
      w_valid_q             <= w_valid;
      w_session_q           <= w_session;
      w_write_tcb_q         <= w_write_tcb;
      w_tcb_q               <= w_tcb;
      w_set_fin_sent_q      <= w_set_fin_sent;
      w_set_close_pending_q <= w_set_close_pending;
      spec_busy_q           <= spec_busy;
      scfg_wr_valid_q       <= scfg_wr_valid;
      scfg_wr_q             <= scfg_wr;
      mirror_wr_valid_q     <= mirror_wr_valid;
      mirror_wr_q           <= mirror_wr;
    end
  end

  // ===========================================================================
  // Tables
  // ===========================================================================

  logic        issue;
  tmb_tcp_ev_t issue_ev;

  logic           [ SESSIONS-1:0][1:0] opt_q;
  logic           [           1:0]      issue_opt;
  tmb_tcp_state_e [ SESSIONS-1:0]       sess_state;
  logic           [ SESSIONS-1:0]       issue_hot;
  tmb_mirror_t                          issue_mir;
  logic                                 mirror_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sess_state <= '{default: TCP_CLOSED};
      opt_q      <= '1;
    end else begin
      if (scfg_wr_valid_q) opt_q[scfg_wr_q.session] <= {scfg_wr_q.rec.ts_en, scfg_wr_q.rec.ws_en};
      if (mirror_wr_valid_q) sess_state[mirror_wr_q.session] <= mirror_wr_q.rec.state;
    end
  end

  tmb_tcp_table_read #(
      .T    (logic [1:0]),
      .RESET(2'b11)
  ) u_issue_opt (
      .clk       (clk),
      .rst_n     (rst_n),
      .entries   (opt_q),
      .wr_valid  (scfg_wr_valid_q),
      .wr_session(scfg_wr_q.session),
      .wr_data   ({scfg_wr_q.rec.ts_en, scfg_wr_q.rec.ws_en}),
      .rd_hot    (issue_hot),
      .rd_data   (issue_opt)
  );

  tmb_sess_ram #(
      .T     (tmb_mirror_t),
      .BYPASS(1'b0)
  ) u_issue_mir (
      .clk       (clk),
      .rst_n     (rst_n),
      .ready     (mirror_ready),
      .wr_valid  (mirror_wr_valid_q),
      .wr_session(mirror_wr_q.session),
      .wr_data   (mirror_wr_q.rec),
      .rd_valid  (issue),
      .rd_session(issue_ev.session),
      .rd_data   (issue_mir)
  );

  // ===========================================================================
  // Ring flags
  // ===========================================================================

  logic [SESSIONS-1:0] refresh;
  logic [SESSIONS-1:0] retx_busy;

  tmb_tcp_ring u_ring (
      .clk            (clk),
      .rst_n          (rst_n),
      .retx_req_valid (retx_req_valid_q),
      .retx_req_ready (retx_req_ready_q),
      .retx_req       (retx_req_q),
      .retx_pin       (retx_pin),
      .e_mir          (e_mir_q),
      .e_session      (e_session_q),
      .w_valid        (w_valid_q),
      .w_session      (w_session_q),
      .w_write_mirror (mirror_wr_valid_q),
      .w_room         (w_room),
      .refresh_issue  (issue && issue_ev.kind == EV_REFRESH),
      .refresh_session(issue_ev.session),
      .refresh        (refresh),
      .retx_busy      (retx_busy),
      .w_mir          (e_mir_q),
      .mirror_wr_valid(mirror_wr_valid_q),
      .mirror_wr      (mirror_wr_q)
  );

  assign w_room_valid = w_valid_q;

  // ===========================================================================
  // Issue
  // ===========================================================================

  logic [SESSIONS-1:0] busy_q;
  logic [SESSIONS-1:0] fin_sent_q;
  logic [SESSIONS-1:0] close_pending_q;

  tmb_tcp_issue u_issue (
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
      .tables_ready      (mirror_ready),
      .sess_state        (sess_state),
      .busy              (busy_q),
      .fin_sent          (fin_sent_q),
      .close_pending     (close_pending_q),
      .spec_busy         (spec_busy_q),
      .refresh           (refresh),
      .ctrl_pending      (ctrl_pending_q),
      .ctrl_held         (ctrl_held_q),
      .retx_busy         (retx_busy),
      .open_idle         (open_idle_q),
      .open_start        (open_start),
      .open_start_session(open_start_session),
      .open_valid        (open_valid_q),
      .open_ready        (open_ready),
      .open_session      (open_session_q),
      .open_data         (open_data_q),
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

  logic        a_valid_q;
  tmb_tcp_ev_t a_ev_q;
  logic [31:0] a_ts_q;
  logic        a_fin_sent_q;
  logic        a_close_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid_q         <= 1'b0;
      a_ev_q            <= '0;
      a_ts_q            <= '0;
      a_fin_sent_q      <= 1'b0;
      a_close_pending_q <= 1'b0;
      busy_q            <= '0;
      fin_sent_q        <= '0;
      close_pending_q   <= '0;
    end else begin
      a_valid_q <= issue;
      if (issue) begin
        a_ev_q            <= issue_ev;
        a_ts_q            <= ts_now;
        a_fin_sent_q      <= fin_sent_q[issue_ev.session];
        a_close_pending_q <= close_pending_q[issue_ev.session];
      end
      if (issue) busy_q[issue_ev.session] <= 1'b1;
      if (w_valid_q) busy_q[w_session_q] <= 1'b0;
      if (w_set_fin_sent_q) fin_sent_q[w_session_q] <= 1'b1;
      if (w_set_close_pending_q) close_pending_q[w_session_q] <= 1'b1;
    end
  end

  always_comb begin
    a_ctx               = '0;
    a_ctx.ev            = a_ev_q;
    a_ctx.ts            = a_ts_q;
    a_ctx.fin_sent      = a_fin_sent_q;
    a_ctx.close_pending = a_close_pending_q;
    a_ctx.mir           = issue_mir;
    a_ctx.ts_en         = issue_opt[1];
    a_ctx.ws_en         = issue_opt[0];
  end

  assign a_valid = a_valid_q;

  tmb_ram_1r1w #(
      .WIDTH(TCB_W),
      .DEPTH(SESSIONS)
  ) u_tcb (
      .clk  (clk),
      .re   (issue),
      .raddr(issue_ev.session),
      .rdata(a_tcb),
      .we   (w_write_tcb_q),
      .waddr(w_session_q),
      .wdata(w_tcb_q)
  );

endmodule
