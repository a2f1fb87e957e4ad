// =============================================================================
// tmb_tcp_pipe.sv : TCB event pipeline and connection state machine
// =============================================================================

module tmb_tcp_pipe
  import tmb_pkg::*;
  import tmb_tcp_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    // verilator lint_off UNUSEDSIGNAL
    input  tmb_glb_cfg_t                  glb_cfg,
    // verilator lint_on UNUSEDSIGNAL
    // Stage A: event context and TCB read data
    input  logic                          a_valid,
    input  tmb_tcp_ctx_t                  a_ctx,
    input  tmb_tcb_t                      a_tcb,
    input  logic          [    SEQ_W-1:0] a_rcv_nxt,
    // Fast retransmit from stage A
    output logic                          fast_valid,
    output tmb_retx_req_t                 fast_req,
    // Write-back stage
    input  logic          [ SESSIONS-1:0] spec_busy,
    output tmb_mirror_t                   e_mir,
    output logic          [SESSION_W-1:0] e_session,
    output logic                          w_valid,
    output logic                          w_live,
    output tmb_tcp_ctx_t                  w_ctx,
    output tmb_cc_out_t                   w_cc
);

  localparam logic [31:0] PROBE_WINDOW = 32'd128;
  localparam logic [3:0] WSCALE_MAX = 4'd14;

  function automatic logic synced(tmb_tcp_state_e st);
    return st != TCP_CLOSED && st != TCP_SYN_SENT;
  endfunction

  // ===========================================================================
  // Stage A: compares against the TCB
  // ===========================================================================

  tmb_tcp_ctx_t   b_ctx_q;
  tmb_tcp_flags_t b_fl_q;
  logic           b_valid_q;
  tmb_tcp_flags_t fa;

  tmb_tcp_compare u_compare (
      .glb_cfg  (glb_cfg),
      .a_ctx    (a_ctx),
      .a_tcb    (a_tcb),
      .a_rcv_nxt(a_rcv_nxt),
      .flags    (fa)
  );


  // Fast retransmit leaves from stage A
  assign fast_valid = a_valid && (a_ctx.ev.kind == EV_SEG) && fa.fast;
  // The flight is compared with the peer MSS and with the frame limit side
  // by side, so the piece size is not formed ahead of the compare.
  always_comb begin
    logic [PLEN_W-1:0] piece;
    logic              short;
    piece = PLEN_W'(retx_piece(a_ctx.mir.peer_mss, a_ctx.mir.ts_ok));
    short = (fa.flight < 32'(a_ctx.mir.peer_mss)) &&
        (a_ctx.mir.ts_ok ? (fa.flight < 32'(RETX_PAYLOAD_MAX_TS)) :
                           (fa.flight < 32'(RETX_PAYLOAD_MAX)));
    fast_req.session = a_ctx.ev.session;
    fast_req.seq = a_ctx.mir.snd_una;
    fast_req.len = short ? PLEN_W'(fa.flight) : piece;
  end

  // The open of a closed session clears the congestion inputs. Its test is
  // also kept in a flop of its own, because the decode in the state machine
  // drives the whole TCB and would put its buffer tree on the datapath.
  function automatic logic opens_closed(tmb_tcp_ev_e kind, tmb_tcp_state_e state);
    return (kind == EV_OPEN) && (state == TCP_CLOSED);
  endfunction

  logic b_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_ctx_q   <= '0;
      b_fl_q    <= '0;
      b_open_q  <= opens_closed(tmb_tcp_ev_e'('0), TCP_CLOSED);
    end else begin
      b_valid_q   <= a_valid;
      b_ctx_q     <= a_ctx;
      b_ctx_q.tcb <= a_tcb;
      b_fl_q      <= fa;
      b_open_q    <= opens_closed(a_ctx.ev.kind, a_ctx.mir.state);
    end
  end

  // ===========================================================================
  // Stage B: state machine
  // ===========================================================================

  tmb_tcp_ctx_t c_d;
  tmb_cc_in_t   cc_in;

  // verilator lint_off UNUSEDSIGNAL
  always_comb begin
    tmb_tcp_ctx_t          x;
    tmb_tcp_flags_t        f;
    tmb_seg_t              seg;
    tmb_tcp_act_t          act;
    tmb_tcp_state_e        st;
    logic                  rtt_take;
    logic                  to_closed;
    logic                  fin_done;
    logic                  rto_want;
    logic                  rto_restart;
    logic           [31:0] flight_new;
    x               = b_ctx_q;
    f               = b_fl_q;
    seg             = x.ev.seg;
    st              = x.mir.state;
    act             = '0;
    rtt_take        = 1'b0;
    to_closed       = 1'b0;
    rto_restart     = 1'b0;
    fin_done        = 1'b0;
    rto_want        = 1'b0;
    flight_new      = f.flight;

    cc_in           = '0;
    cc_in.op        = CC_NONE;
    cc_in.rto_op    = RTO_KEEP;
    cc_in.flight    = f.flight;
    cc_in.acked     = f.acked;
    cc_in.cwnd      = x.tcb.cwnd;
    cc_in.ssthresh  = x.tcb.ssthresh;
    cc_in.ca_acked  = x.tcb.ca_acked;
    cc_in.srtt8     = x.tcb.srtt8;
    cc_in.rttvar4   = x.tcb.rttvar4;
    cc_in.rtt_valid = x.tcb.rtt_valid;
    cc_in.rto       = x.tcb.rto;
    cc_in.rto_init  = glb_cfg.rto_init;
    cc_in.rto_min   = glb_cfg.rto_min;
    cc_in.rto_max   = glb_cfg.rto_max;
    cc_in.rtt       = f.rtt_ts_ok ? f.rtt_ts : f.rtt_tm;

    // The open of a closed session starts the congestion state afresh. The
    // SMSS is the peer MSS that this event leaves in the mirror.
    if (b_open_q) begin
      cc_in.srtt8 = '0;
      cc_in.rttvar4 = '0;
      cc_in.cwnd = '0;
      cc_in.ssthresh = SSTHRESH_INIT;
      cc_in.ca_acked = '0;
      cc_in.rtt_valid = 1'b0;
      cc_in.smss      = (glb_cfg.mss < 16'(unsigned'(DEFAULT_MSS))) ? 32'(glb_cfg.mss) :
          32'(unsigned'(DEFAULT_MSS));
    end else if (x.ev.kind == EV_SEG && st == TCP_SYN_SENT && !f.rst_ok_syn_sent && f.synack) begin
      cc_in.smss = 32'(f.peer_mss);
    end else begin
      cc_in.smss = 32'(x.mir.peer_mss);
    end

    case (x.ev.kind)
      // -----------------------------------------------------------------------
      EV_OPEN: begin
        if (st == TCP_CLOSED) begin
          x.mir.state = TCP_SYN_SENT;
          x.mir.epoch = x.mir.epoch + 16'd1;
          x.mir.local_port = x.ev.open.local_port;
          x.mir.snd_una = x.ev.open.iss + 32'd1;
          x.mir.snd_max = x.ev.open.iss + 32'd1;
          x.mir.peer_mss        = (glb_cfg.mss < 16'(unsigned'(DEFAULT_MSS))) ? glb_cfg.mss :
                                  16'(unsigned'(DEFAULT_MSS));
          x.mir.ts_ok = 1'b0;
          x.mir.ts_recent = '0;
          x.mir.ts_offset = x.ev.open.ts_offset;
          flight_new = '0;
          x.tcb = '0;
          x.tcb.ssthresh = SSTHRESH_INIT;
          x.tcb.rto_armed = 1'b1;
          x.tcb.rto_deadline = x.ts + 32'(glb_cfg.rto_init);
          x.tcb.rto_timer = x.ts + 32'(glb_cfg.rto_init);
          x.tcb.rtt_active = 1'b1;
          x.tcb.rtt_start = x.ts;
          x.tcb.recover = x.ev.open.iss + 32'd1;
          x.tcb.last_rx = x.ts;
          cc_in.rto_op = RTO_INIT;
          act.cam_set = 1'b1;
          act.req_syn = 1'b1;
          act.retx_restart = 1'b1;
          act.tmr_valid = 1'b1;
          act.tmr_kind = TMR_RETX;
          act.tmr_delay = glb_cfg.rto_init;
          act.write_tcb = 1'b1;
          act.write_mirror = 1'b1;
          act.clr_close_pending = 1'b1;
        end
      end

      // -----------------------------------------------------------------------
      EV_SEG: begin
        if (st == TCP_SYN_SENT) begin
          if (f.rst_ok_syn_sent) begin
            to_closed         = 1'b1;
            act.ev_reset_rcvd = 1'b1;
            act.st_rst_rcvd   = 1'b1;
          end else if (f.synack) begin
            x.mir.state = TCP_ESTABLISHED;
            x.mir.peer_mss = f.peer_mss;
            x.mir.ts_ok = x.ts_en && seg.opts.ts_valid;
            x.mir.ts_recent = (x.ts_en && seg.opts.ts_valid) ? seg.opts.tsval : '0;
            x.tcb.snd_wscale = (x.ws_en && seg.opts.ws_valid) ?
                               ((seg.opts.ws > WSCALE_MAX) ? WSCALE_MAX : seg.opts.ws) : 4'd0;
            x.tcb.snd_wnd = {16'd0, seg.window};
            x.tcb.snd_wl1 = seg.seq;
            x.tcb.snd_wl2 = seg.ack;
            x.tcb.dupacks = '0;
            x.tcb.in_recovery = 1'b0;
            x.tcb.rtt_active = 1'b0;
            x.tcb.backoff = '0;
            x.tcb.last_rx = x.ts;
            x.tcb.ka_probes = '0;
            x.tcb.ka_en = (glb_cfg.keepalive_ticks != '0);
            x.tcb.recover = x.mir.snd_una;
            cc_in.op = CC_INIT;
            rtt_take = f.rtt_ts_ok || f.rtt_tm_ok;
            act.rxctl_open = 1'b1;
            act.rcv_nxt = seg.seq + 32'd1;
            act.req_ack = 1'b1;
            act.ev_established = 1'b1;
            act.arm_keepalive = (glb_cfg.keepalive_ticks != '0);
            act.write_tcb = 1'b1;
            act.write_mirror = 1'b1;
          end
        end else if (synced(st) && seg.accepted) begin
          act.write_tcb    = 1'b1;
          act.write_mirror = 1'b1;
          x.tcb.last_rx    = x.ts;
          x.tcb.ka_probes  = '0;
          if (x.mir.ts_ok && seg.opts.ts_valid && f.ts_newer) x.mir.ts_recent = seg.opts.tsval;

          if (seg.flags[TCP_RST]) begin
            to_closed         = 1'b1;
            act.ev_reset_rcvd = 1'b1;
            act.st_rst_rcvd   = 1'b1;
          end else begin
            // ACK field
            if (f.ack_ok) begin
              if (f.wl_upd) begin
                x.tcb.snd_wnd = f.win_scaled;
                x.tcb.snd_wl1 = seg.seq;
                x.tcb.snd_wl2 = seg.ack;
              end
              if (f.ack_new) begin
                x.mir.snd_una   = f.fin_ack ? x.mir.snd_max : seg.ack;
                flight_new      = f.fin_ack ? '0 : f.flight_acked;
                x.tcb.dupacks   = '0;
                x.tcb.backoff   = '0;
                x.tcb.fin_acked = x.tcb.fin_acked || f.fin_ack;
                rtt_take        = f.rtt_ts_ok || f.rtt_tm_ok;
                if (f.rtt_tm_ok) x.tcb.rtt_active = 1'b0;
                rto_restart = 1'b1;
                if (x.tcb.in_recovery) begin
                  if (f.recov_cover) begin
                    cc_in.op          = CC_EXIT;
                    x.tcb.in_recovery = 1'b0;
                  end else begin
                    cc_in.op = CC_PARTIAL;
                    act.retx = 1'b1;
                  end
                end else begin
                  cc_in.op = CC_NEW_ACK;
                  if (f.recov_cover) x.tcb.rto_recovery = 1'b0;
                  else act.retx_range = x.tcb.rto_recovery;
                end
              end else if (f.dup) begin
                x.tcb.dupacks = (x.tcb.dupacks == 2'd3) ? 2'd3 : x.tcb.dupacks + 2'd1;
                if (f.fast) begin
                  cc_in.op           = CC_FAST;
                  x.tcb.in_recovery  = 1'b1;
                  x.tcb.rto_recovery = 1'b0;
                  x.tcb.recover      = x.mir.snd_max;
                  x.tcb.rtt_active   = 1'b0;
                  act.retx_restart   = 1'b1;
                end else if (x.tcb.in_recovery) begin
                  cc_in.op = CC_DUP;
                end
              end
            end else if (f.ack_beyond) begin
              act.req_ack = 1'b1;
            end

            // FIN and close states. Only a FIN that tmb_tcp_rx took in
            // order counts, because one above a hole is not taken.
            fin_done = x.tcb.fin_acked;
            if (seg.fin_take) act.req_ack = 1'b1;
            case (st)
              TCP_ESTABLISHED: if (seg.fin_take) x.mir.state = TCP_CLOSE_WAIT;
              TCP_FIN_WAIT_1: begin
                if (seg.fin_take) x.mir.state = fin_done ? TCP_TIME_WAIT : TCP_CLOSING;
                else if (fin_done) x.mir.state = TCP_FIN_WAIT_2;
              end
              TCP_FIN_WAIT_2: if (seg.fin_take) x.mir.state = TCP_TIME_WAIT;
              TCP_CLOSING: if (fin_done) x.mir.state = TCP_TIME_WAIT;
              TCP_LAST_ACK: begin
                if (fin_done) to_closed = 1'b1;
              end
              default: ;
            endcase
            if (x.mir.state == TCP_TIME_WAIT && st != TCP_TIME_WAIT) act.arm_time_wait = 1'b1;
          end
        end

        // The peer's FIN sent again restarts TIME_WAIT. It lies below
        // rcv_nxt and so is never accepted.
        if (st == TCP_TIME_WAIT && f.fin_again) act.arm_time_wait = 1'b1;

        // The TIME_WAIT deadline is kept in rto_timer, which RETX no longer
        // needs once the FIN is acknowledged, so an expiry of an earlier arm
        // can be told apart.
        if (act.arm_time_wait) begin
          x.tcb.rto_timer = x.ts + 32'(glb_cfg.time_wait_ticks);
          act.write_tcb   = 1'b1;
        end
      end

      // -----------------------------------------------------------------------
      EV_COMMIT: begin
        act.commit_wb = 1'b1;
        if (f.commit_match) begin
          act.write_tcb    = 1'b1;
          act.write_mirror = 1'b1;
          x.mir.snd_max    = f.commit_max;
          flight_new       = f.flight_commit;
          if (f.flight == '0) rto_restart = 1'b1;
          if (!x.mir.ts_ok && !x.tcb.rtt_active) begin
            x.tcb.rtt_active = 1'b1;
            x.tcb.rtt_seq    = f.commit_max;
            x.tcb.rtt_start  = x.ts;
          end
        end
      end

      // -----------------------------------------------------------------------
      EV_TIMER: begin
        case (x.ev.tmr)
          TMR_RETX: begin
            rto_want = (st == TCP_SYN_SENT) ||
                (synced(st) && ((f.flight != '0) || (x.fin_sent && !x.tcb.fin_acked)));
            if (st != TCP_CLOSED && x.tcb.rto_armed) begin
              act.write_tcb = 1'b1;
              if (!rto_want) begin
                x.tcb.rto_armed = 1'b0;
              end else if (f.rto_pending) begin
                x.tcb.rto_timer = x.tcb.rto_deadline;
                act.tmr_valid   = 1'b1;
                act.tmr_kind    = TMR_RETX;
                act.tmr_delay   = TICK_W'(f.rto_left);
              end else if (x.tcb.backoff == glb_cfg.backoff_limit) begin
                to_closed      = 1'b1;
                act.ev_timeout = 1'b1;
                act.req_rst    = 1'b1;
              end else begin
                act.write_mirror    = 1'b1;
                act.st_retx_timeout = 1'b1;
                cc_in.op            = CC_RTO;
                cc_in.first_loss    = (x.tcb.backoff == '0);
                cc_in.rto_op        = RTO_BACKOFF;
                x.tcb.backoff       = x.tcb.backoff + 4'd1;
                x.tcb.in_recovery   = 1'b0;
                x.tcb.rto_recovery  = synced(st) && (f.flight != '0);
                x.tcb.dupacks       = '0;
                x.tcb.recover       = x.mir.snd_max;
                act.retx_restart    = 1'b1;
                x.tcb.rtt_active    = 1'b0;
                x.tcb.rto_deadline  = x.ts + 32'(f.rto_back);
                x.tcb.rto_timer     = x.ts + 32'(f.rto_back);
                act.tmr_valid       = 1'b1;
                act.tmr_kind        = TMR_RETX;
                act.tmr_delay       = f.rto_back;
                if (st == TCP_SYN_SENT) act.req_syn = 1'b1;
                else if (f.flight != '0) act.retx = 1'b1;
                else act.req_fin = 1'b1;
              end
            end
          end
          TMR_PERSIST: begin
            act.write_tcb = 1'b1;
            if (st == TCP_ESTABLISHED && f.flight == '0 && x.tcb.snd_wnd < PROBE_WINDOW) begin
              act.req_probe = 1'b1;
              act.tmr_valid = 1'b1;
              act.tmr_kind = TMR_PERSIST;
              act.tmr_delay = f.persist_delay;
              x.tcb.persist_armed = 1'b1;
              x.tcb.persist_backoff = (x.tcb.persist_backoff == 4'hF) ? 4'hF :
                                      x.tcb.persist_backoff + 4'd1;
            end else begin
              x.tcb.persist_armed   = 1'b0;
              x.tcb.persist_backoff = '0;
            end
          end
          TMR_KEEPALIVE: begin
            if (st == TCP_ESTABLISHED && x.tcb.ka_en && glb_cfg.keepalive_ticks != '0) begin
              if (f.ka_due && f.ka_limit) begin
                to_closed        = 1'b1;
                act.ev_keepalive = 1'b1;
                act.req_rst      = 1'b1;
              end else if (f.ka_due) begin
                act.write_tcb   = 1'b1;
                act.req_probe   = 1'b1;
                act.tmr_valid   = 1'b1;
                act.tmr_kind    = TMR_KEEPALIVE;
                act.tmr_delay   = glb_cfg.keepalive_ticks;
                x.tcb.ka_probes = (x.tcb.ka_probes == 4'hF) ? 4'hF : x.tcb.ka_probes + 4'd1;
              end else begin
                act.tmr_valid = 1'b1;
                act.tmr_kind  = TMR_KEEPALIVE;
                act.tmr_delay = f.ka_left;
              end
            end
          end
          TMR_TIME_WAIT: begin
            if (st == TCP_TIME_WAIT && f.tw_due) to_closed = 1'b1;
          end
          default: ;
        endcase
      end

      // -----------------------------------------------------------------------
      EV_CLOSE: begin
        if (st == TCP_ESTABLISHED || st == TCP_CLOSE_WAIT) begin
          x.mir.state           = (st == TCP_ESTABLISHED) ? TCP_FIN_WAIT_1 : TCP_LAST_ACK;
          act.write_mirror      = 1'b1;
          act.set_close_pending = 1'b1;
        end else if (st == TCP_SYN_SENT) begin
          to_closed = 1'b1;
        end
      end

      EV_RESET: begin
        if (st != TCP_CLOSED) begin
          to_closed   = 1'b1;
          act.req_rst = 1'b1;
        end
      end

      // -----------------------------------------------------------------------
      EV_FIN: begin
        if (x.close_pending && !x.fin_sent && synced(st)) begin
          act.write_tcb         = 1'b1;
          act.set_fin_sent      = 1'b1;
          act.clr_close_pending = 1'b1;
          act.req_fin           = 1'b1;
          if (f.flight == '0) rto_restart = 1'b1;
        end
      end

      EV_REFRESH: act.write_mirror = 1'b1;
      default: ;
    endcase

    // RTO restart on new data or a new FIN
    rto_want = (flight_new != '0) || (act.set_fin_sent) || (x.fin_sent && !x.tcb.fin_acked);
    if (rto_restart && rto_want && !to_closed) begin
      x.tcb.rto_deadline = f.deadline_new;
      if (!x.tcb.rto_armed || seq_lt(f.deadline_new, x.tcb.rto_timer)) begin
        x.tcb.rto_armed = 1'b1;
        x.tcb.rto_timer = f.deadline_new;
        act.tmr_valid   = 1'b1;
        act.tmr_kind    = TMR_RETX;
        act.tmr_delay   = x.tcb.rto;
      end
    end

    // Persist when nothing is in flight and the window is below a template
    if (!to_closed && x.mir.state == TCP_ESTABLISHED && flight_new == '0 &&
        x.tcb.snd_wnd < PROBE_WINDOW && !x.tcb.persist_armed &&
        (x.ev.kind == EV_SEG || x.ev.kind == EV_COMMIT)) begin
      x.tcb.persist_armed   = 1'b1;
      x.tcb.persist_backoff = '0;
      act.arm_persist       = 1'b1;
      act.write_tcb         = 1'b1;
    end

    // Close. An armed PERSIST is cancelled, so no expiry of it can reach
    // the session once it has been opened again.
    if (to_closed) begin
      act.cancel_persist    = x.tcb.persist_armed;
      x.mir.state           = TCP_CLOSED;
      x.tcb.rto_armed       = 1'b0;
      x.tcb.persist_armed   = 1'b0;
      act.ev_closed         = 1'b1;
      act.cam_clear         = 1'b1;
      act.clr_close_pending = 1'b1;
      act.write_tcb         = 1'b1;
      act.write_mirror      = 1'b1;
      act.tmr_valid         = 1'b0;
      act.arm_persist       = 1'b0;
      act.arm_keepalive     = 1'b0;
      act.arm_time_wait     = 1'b0;
      act.retx              = 1'b0;
      act.retx_range        = 1'b0;
      act.retx_restart      = 1'b1;
      x.tcb.rto_recovery    = 1'b0;
    end

    if (rtt_take) cc_in.rto_op = RTO_SAMPLE;
    cc_in.snd_wnd    = x.tcb.snd_wnd;
    cc_in.flight_new = flight_new;

    x.act = act;
    c_d   = x;
  end
  // verilator lint_on UNUSEDSIGNAL

  // ===========================================================================
  // Stages C to E: wait for the congestion datapath
  // ===========================================================================

  tmb_tcp_ctx_t c_q;
  tmb_tcp_ctx_t d_q;
  tmb_tcp_ctx_t e_q;
  tmb_tcp_ctx_t w_q;
  logic         c_valid_q;
  logic         d_valid_q;
  logic         e_valid_q;
  logic         w_valid_q;
  logic         w_live_q;
  logic         e_live;

  // A FIN waits while an order of its session is unresolved. The hold is
  // decided in stage E from spec_busy of that cycle, which is the copy
  // tmb_tcp_state registers for the write-back cycle, so the write-back
  // gates its actions with a flop.
  assign e_live = e_valid_q && !(e_q.ev.kind == EV_FIN && spec_busy[e_q.ev.session]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid_q <= 1'b0;
      d_valid_q <= 1'b0;
      e_valid_q <= 1'b0;
      w_valid_q <= 1'b0;
      w_live_q  <= 1'b0;
      c_q       <= '0;
      d_q       <= '0;
      e_q       <= '0;
      w_q       <= '0;
    end else begin
      c_valid_q <= b_valid_q;
      d_valid_q <= c_valid_q;
      e_valid_q <= d_valid_q;
      w_valid_q <= e_valid_q;
      w_live_q  <= e_live;
      c_q       <= c_d;
      d_q       <= c_q;
      e_q       <= d_q;
      w_q       <= e_q;
    end
  end

  tmb_tcp_cc u_cc (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (cc_in),
      .out  (w_cc)
  );

  assign e_mir     = e_q.mir;
  assign e_session = e_q.ev.session;
  assign w_valid   = w_valid_q;
  assign w_live    = w_live_q;
  assign w_ctx     = w_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_commit_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid_q && b_ctx_q.ev.kind == EV_COMMIT &&
      b_ctx_q.mir.state != TCP_CLOSED && b_ctx_q.ev.commit.epoch == b_ctx_q.mir.epoch |->
      b_ctx_q.ev.commit.seq == b_ctx_q.mir.snd_max)
  else $error("tmb_tcp_pipe: commit does not start at snd_max");

  a_una_not_beyond_max :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid_q |-> seq_le(
      c_d.mir.snd_una, c_d.mir.snd_max
  ))
  else $error("tmb_tcp_pipe: snd_una beyond snd_max");

  a_flight_new :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid_q |->
      cc_in.flight_new == c_d.mir.snd_max - c_d.mir.snd_una)
  else $error("tmb_tcp_pipe: flight after the event differs from the mirror");

  a_open_flop :
  assert property (@(posedge clk) disable iff (!rst_n) b_open_q == opens_closed(
      b_ctx_q.ev.kind, b_ctx_q.mir.state
  ))
  else $error("tmb_tcp_pipe: open flop differs from the stage B event");

  a_smss_of_mirror :
  assert property (@(posedge clk) disable iff (!rst_n) cc_in.smss == 32'(c_d.mir.peer_mss))
  else $error("tmb_tcp_pipe: SMSS differs from the peer MSS left in the mirror");

  a_live_valid :
  assert property (@(posedge clk) disable iff (!rst_n) w_live_q |-> w_valid_q)
  else $error("tmb_tcp_pipe: write-back live without an event");

  // The FIN is decided from spec_busy of stage E, so no order of its session
  // may become unresolved by the write-back either.
  a_fin_after_orders :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_live_q && w_q.ev.kind == EV_FIN && w_q.act.set_fin_sent |-> !spec_busy[w_q.ev.session])
  else $error("tmb_tcp_pipe: FIN written back while an order of its session is unresolved");

  a_keepalive_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_live_q && w_q.act.ev_keepalive |-> w_q.act.req_rst && w_q.act.ev_closed)
  else $error("tmb_tcp_pipe: keepalive reset without RST and close");

  // tmb_tcp_rx takes a FIN only in the in-order rows, which accept the segment
  a_fin_take_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_valid_q && b_ctx_q.ev.kind == EV_SEG && b_ctx_q.ev.seg.fin_take |->
      b_ctx_q.ev.seg.accepted && b_ctx_q.ev.seg.flags[TCP_FIN] && !b_ctx_q.ev.seg.flags[TCP_RST])
  else $error("tmb_tcp_pipe: FIN taken from a segment that is not accepted");

  a_fast_once :
  assert property (@(posedge clk) disable iff (!rst_n) fast_valid |-> !a_tcb.in_recovery)
  else $error("tmb_tcp_pipe: second fast retransmit in one recovery");
`endif

endmodule
