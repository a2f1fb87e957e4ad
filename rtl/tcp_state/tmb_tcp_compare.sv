// =============================================================================
// tmb_tcp_compare.sv : stage A compares of an event against its TCB
// =============================================================================

module tmb_tcp_compare
  import tmb_pkg::*;
  import tmb_tcp_pkg::*;
(
    // Stage A reads only some fields of its inputs.
    // verilator lint_off UNUSEDSIGNAL
    input  tmb_glb_cfg_t               glb_cfg,
    input  tmb_tcp_ctx_t               a_ctx,
    input  tmb_tcb_t                   a_tcb,
    // verilator lint_on UNUSEDSIGNAL
    input  logic           [SEQ_W-1:0] a_rcv_nxt,
    output tmb_tcp_flags_t             flags
);

  localparam logic [15:0] MSS_FLOOR = 16'd64;

  function automatic logic carries_data(tmb_tcp_state_e st);
    return st == TCP_ESTABLISHED || st == TCP_CLOSE_WAIT || st == TCP_FIN_WAIT_1 ||
        st == TCP_CLOSING || st == TCP_LAST_ACK;
  endfunction

  // ===========================================================================
  // Compares
  // ===========================================================================

  // Flags of one event
  // verilator lint_off UNUSEDSIGNAL
  always_comb begin
    tmb_seg_t           seg;
    tmb_mirror_t        mir;
    tmb_tcb_t           tcb;
    logic        [31:0] d_una;
    logic        [31:0] d_max;
    logic               ack_flag;
    logic        [39:0] persist_wide;
    logic        [ 4:0] persist_shift;
    logic        [31:0] ka_ticks;
    logic        [15:0] mss_opt;
    seg = a_ctx.ev.seg;
    mir = a_ctx.mir;
    tcb = a_tcb;
    flags = '0;
    ack_flag = seg.flags[TCP_ACK];

    flags.flight = mir.snd_max - mir.snd_una;
    d_una = seg.ack - mir.snd_una;
    d_max = seg.ack - mir.snd_max;
    flags.fin_ack = a_ctx.fin_sent && !tcb.fin_acked && (d_max == 32'd1);
    flags.ack_ok = ack_flag && !d_una[31] && (d_max[31] || d_max == '0 || flags.fin_ack);
    flags.ack_new = flags.ack_ok && (d_una != '0);
    flags.ack_beyond = ack_flag && !d_una[31] && !flags.ack_ok;
    flags.acked = flags.fin_ack ? flags.flight : d_una;
    flags.win_scaled = {16'd0, seg.window} << tcb.snd_wscale;
    flags.wl_upd = seq_lt(tcb.snd_wl1, seg.seq) ||
        ((tcb.snd_wl1 == seg.seq) && seq_le(tcb.snd_wl2, seg.ack));
    // The duplicate test feeds the fast retransmit, so it compares the
    // operands for equality rather than waiting for the differences.
    flags.dup = seg.accepted && ack_flag && !seg.flags[TCP_SYN] && !seg.flags[TCP_FIN] &&
             !seg.flags[TCP_RST] && (seg.payload_len == '0) && (seg.ack == mir.snd_una) &&
             (flags.win_scaled == tcb.snd_wnd) && (mir.snd_max != mir.snd_una) &&
             carries_data(mir.state);
    flags.fast = flags.dup && (tcb.dupacks == 2'd2) && !tcb.in_recovery;
    flags.recov_cover = seq_le(tcb.recover, seg.ack);

    // SYN_SENT
    flags.synack = seg.flags[TCP_SYN] && ack_flag && (d_una == '0) && !seg.flags[TCP_RST];
    flags.rst_ok_syn_sent = seg.flags[TCP_RST] && ack_flag && (d_una == '0);
    mss_opt = seg.opts.mss_valid ? seg.opts.mss : 16'(DEFAULT_MSS);
    if (mss_opt > glb_cfg.mss) mss_opt = glb_cfg.mss;
    if (mss_opt < MSS_FLOOR) mss_opt = MSS_FLOOR;
    flags.peer_mss = mss_opt;

    // RTT samples
    flags.rtt_ts   = sum_ab_less_c(a_ctx.ts, mir.ts_offset, seg.opts.tsecr);
    flags.rtt_tm   = a_ctx.ts - tcb.rtt_start;
    if (mir.state == TCP_SYN_SENT) begin
      flags.rtt_ts_ok = a_ctx.ts_en && seg.opts.ts_valid && !flags.rtt_ts[31];
      flags.rtt_tm_ok = !flags.rtt_ts_ok && tcb.rtt_active && (tcb.backoff == '0);
    end else begin
      flags.rtt_ts_ok = mir.ts_ok && seg.opts.ts_valid && flags.ack_new && !flags.rtt_ts[31];
      flags.rtt_tm_ok = !mir.ts_ok && tcb.rtt_active && flags.ack_new &&
          seq_le(tcb.rtt_seq, seg.ack);
    end
    flags.ts_newer = seq_le(mir.ts_recent, seg.opts.tsval);

    // Timers
    flags.idle = a_ctx.ts - tcb.last_rx;
    flags.rto_left = tcb.rto_deadline - a_ctx.ts;
    flags.rto_pending = !flags.rto_left[31] && (flags.rto_left != '0);
    flags.rto_back    = ({1'b0, tcb.rto, 1'b0} > {2'b0, glb_cfg.rto_max}) ? glb_cfg.rto_max :
                     TICK_W'({tcb.rto, 1'b0});
    persist_shift = (tcb.persist_backoff == 4'hF) ? 5'd15 : 5'(tcb.persist_backoff) + 5'd1;
    persist_wide = 40'(glb_cfg.persist_ticks) << persist_shift;
    flags.persist_delay = (persist_wide > 40'(glb_cfg.rto_max)) ? glb_cfg.rto_max :
                       TICK_W'(persist_wide);
    ka_ticks = 32'(glb_cfg.keepalive_ticks);
    flags.ka_due = flags.idle >= ka_ticks;
    flags.ka_limit = (glb_cfg.keepalive_probes != '0) && (tcb.ka_probes == glb_cfg.keepalive_probes);
    // ka_ticks - idle, formed as one three-operand sum
    flags.ka_left = TICK_W'(sum_ab_less_c(ka_ticks, tcb.last_rx, a_ctx.ts));
    flags.tw_due = !seq_lt(a_ctx.ts, tcb.rto_timer);

    // A segment whose FIN is the one just below rcv_nxt
    flags.fin_again = seg.flags[TCP_FIN] && seg.flags[TCP_ACK] && !seg.flags[TCP_SYN] &&
        !seg.flags[TCP_RST] && ((a_rcv_nxt - seg.seq) == 32'(seg.payload_len) + 32'd1);

    // Commits
    flags.commit_match = (a_ctx.ev.commit.epoch == mir.epoch) &&
                      (a_ctx.ev.commit.seq == mir.snd_max) && (mir.state != TCP_CLOSED);
    flags.commit_max = mir.snd_max + 32'(a_ctx.ev.commit.len);
    flags.deadline_new = a_ctx.ts + 32'(tcb.rto);

    // Flight after the event, so stage B only selects it
    flags.flight_acked = mir.snd_max - seg.ack;
    flags.flight_commit = sum_ab_less_c(mir.snd_max, 32'(a_ctx.ev.commit.len), mir.snd_una);
  end
  // verilator lint_on UNUSEDSIGNAL

endmodule
