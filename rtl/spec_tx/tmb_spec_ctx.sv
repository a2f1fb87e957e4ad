// =============================================================================
// tmb_spec_ctx.sv : admission, order contexts, decisions and outcomes
// =============================================================================

module tmb_spec_ctx
  import tmb_pkg::*;
  import tmb_spec_pkg::*;
#(
    parameter tmb_cfg_t CFG = TMB_CFG,
    parameter type req_t = tmb_ord_req_t,
    parameter type dec_t = tmb_ord_dec_t,
    parameter type sts_t = tmb_ord_sts_t,
    localparam int TEMPLATES = 1 << TPL_ID_W
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    // Order channels
    input  logic                                           ord_req_tvalid,
    input  req_t                                           ord_req_tdata,
    input  logic                                           ord_dec_tvalid,
    input  logic                                           ord_dec_wire_valid,
    input  dec_t                                           ord_dec_tdata,
    output logic                                           ord_sts_tvalid,
    output sts_t                                           ord_sts_tdata,
    // Configuration and state, shared structs carry fields for other units
    // verilator lint_off UNUSEDSIGNAL
    input  tmb_glb_cfg_t                                   glb_cfg,
    input  tmb_glb_cfg_t                                   glb_now,
    // verilator lint_on UNUSEDSIGNAL
    input  tmb_spec_hdr_t                                  new_hdr,
    input  tmb_spec_hdr_t   [ CONTEXTS-1:0]                ctx_hdr,
    // Registered reads of the session named in cycle 0
    // verilator lint_off UNUSEDSIGNAL
    input  tmb_spec_scfg_t                                 adm_scfg,
    // verilator lint_on UNUSEDSIGNAL
    input  tmb_spec_mrec_t                                 adm_mir,
    input  logic            [          7:0]                pause_prio,
    // Template store
    output logic                                           adm_rd,
    output logic            [ TPL_ID_W-1:0]                adm_addr,
    input  tmb_spec_desc_t                                 adm_desc,
    input  tmb_spec_fsum_t                                 adm_fsum,
    input  logic            [TEMPLATES-1:0]                tpl_valid,
    output logic            [ CONTEXTS-1:0]                ctx_live,
    output logic            [ CONTEXTS-1:0][ TPL_ID_W-1:0] ctx_tpl,
    // Session tables
    output logic                                           q_valid,
    output logic            [SESSION_W-1:0]                q_session,
    output logic            [ SESSIONS-1:0]                q_sel,
    output logic            [ SESSIONS-1:0]                q_port_sel,
    output logic            [ SESSIONS-1:0]                q_chg_sel,
    output logic                                           q_is_chg,
    input  logic            [  AVAIL_W-1:0]                q_avail_win,
    input  logic            [  AVAIL_W-1:0]                q_avail_ring,
    output logic                                           res_add_valid,
    output logic            [SESSION_W-1:0]                res_add_session,
    output logic signed     [          9:0]                res_add_delta,
    output logic                                           res_rel_valid,
    output logic            [SESSION_W-1:0]                res_rel_session,
    output logic            [    PLD_W-1:0]                res_rel_len,
    output logic                                           out_valid,
    output logic            [SESSION_W-1:0]                out_session,
    output logic            [    SEQ_W-1:0]                out_next_seq,
    output logic                                           bind_live,
    input  logic            [ SESSIONS-1:0]                ocnt_nz,
    output logic            [ CONTEXTS-1:0][SESSION_W-1:0] ctx_session_next,
    output logic            [ CONTEXTS-1:0][ SESSIONS-1:0] ctx_sel_next,
    input  logic            [ CONTEXTS-1:0]                win_neg,
    // Field unit
    output logic            [ CONTEXTS-1:0]                ctx_open,
    output logic            [ CONTEXTS-1:0][    TAG_W-1:0] ctx_tag,
    output logic            [ CONTEXTS-1:0]                ctx_started,
    output logic            [ CONTEXTS-1:0][    POS_W-1:0] ctx_pos,
    output logic                                           fld_load_valid,
    output logic            [    CTX_W-1:0]                fld_load_ctx,
    output tmb_spec_desc_t                                 fld_load_desc,
    output tmb_spec_fsum_t                                 fld_load_fsum,
    output logic                                           fld_load_ts,
    input  logic            [ CONTEXTS-1:0]                late_hit,
    input  logic            [ CONTEXTS-1:0]                fld_hit,
    // Builder state, and the load and grant formed from it
    input  logic                                           bld_idle,
    input  logic                                           bld_last,
    input  logic                                           bld_offer,
    input  logic                                           bld_first,
    output logic                                           bld_hold,
    input  logic            [    CTX_W-1:0]                bld_ctx,
    input  logic            [ CONTEXTS-1:0]                bld_sel,
    input  logic            [          2:0]                bld_pcp,
    input  logic                                           spec_ready,
    output logic                                           load_valid,
    output logic                                           load_try,
    output tmb_spec_load_t                                 load,
    output logic                                           grant_valid,
    output logic            [    CTX_W-1:0]                grant_ctx,
    input  logic                                           bind_valid,
    input  logic            [    CTX_W-1:0]                bind_ctx,
    input  logic            [    SEQ_W-1:0]                bind_seq,
    input  logic                                           cap_end_valid,
    input  logic            [    CTX_W-1:0]                cap_end_ctx,
    // Wire control and outcomes
    output tmb_spec_abort_t                                spec_abort,
    output logic            [ CONTEXTS-1:0]                spec_commit,
    input  logic                                           spec_done_valid,
    // verilator lint_off UNUSEDSIGNAL
    input  tmb_spec_done_t                                 spec_done,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                           cap_done_valid,
    input  tmb_cap_done_t                                  cap_done,
    output logic                                           commit_valid,
    input  logic                                           commit_ready,
    output tmb_commit_t                                    commit,
    output logic            [ SESSIONS-1:0]                spec_busy,
    output tmb_stat_t                                      stat_out
);

  typedef enum logic [2:0] {
    CX_FREE,
    CX_QUEUED,
    CX_OFFERED,
    CX_STARTED,
    CX_DONE
  } ctx_state_e;

  // ===========================================================================
  // Context registers
  // ===========================================================================

  ctx_state_e     [CONTEXTS-1:0]                state_q;
  logic           [CONTEXTS-1:0][    TAG_W-1:0] tag_q;
  logic           [CONTEXTS-1:0][    TAG_W-1:0] tag_n_q;
  logic           [CONTEXTS-1:0][SESSION_W-1:0] session_q;
  logic           [CONTEXTS-1:0][    TPL_W-1:0] tpl_q;
  logic           [CONTEXTS-1:0][    URG_W-1:0] urg_q;
  logic           [CONTEXTS-1:0]                ts_q;
  logic           [CONTEXTS-1:0]                spec_en_q;
  logic           [CONTEXTS-1:0][         15:0] epoch_q;
  tmb_spec_desc_t [CONTEXTS-1:0]                desc_q;
  logic           [CONTEXTS-1:0][    PLD_W-1:0] plen_q;
  tmb_spec_desc_t [CONTEXTS-1:0]                desc_view;
  logic           [CONTEXTS-1:0]                commit_q;
  logic           [CONTEXTS-1:0]                aborted_q;
  tmb_end_code_e  [CONTEXTS-1:0]                code_q;
  logic           [CONTEXTS-1:0][    POS_W-1:0] pos_q;
  logic           [CONTEXTS-1:0][    POS_W-1:0] dec_pos_q;
  logic           [CONTEXTS-1:0][    SEQ_W-1:0] seq_q;
  logic           [CONTEXTS-1:0]                bound_q;
  logic           [CONTEXTS-1:0]                cap_end_q;
  logic           [CONTEXTS-1:0]                cap_done_q;
  logic           [CONTEXTS-1:0]                end_req_q;
  logic           [CONTEXTS-1:0]                end_sent_q;
  logic           [CONTEXTS-1:0]                end_done_q;
  logic           [CONTEXTS-1:0][    AGE_W-1:0] age_q;
  logic           [CONTEXTS-1:0]                chg_pend_q;
  logic           [CONTEXTS-1:0]                chg_busy_q;
  logic           [CONTEXTS-1:0][    TPL_W-1:0] chg_tpl_q;
  logic           [CONTEXTS-1:0][ CONTEXTS-1:0] older_q;
  logic           [CONTEXTS-1:0]                last_committed_q;

  logic           [CONTEXTS-1:0]                queued;
  logic           [CONTEXTS-1:0]                offered;
  logic           [CONTEXTS-1:0]                started;
  logic           [CONTEXTS-1:0]                on_wire;
  logic           [CONTEXTS-1:0]                open;

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      queued[c] = (state_q[c] == CX_QUEUED);
      offered[c] = (state_q[c] == CX_OFFERED);
      started[c] = (state_q[c] == CX_STARTED);
      on_wire[c] = offered[c] || started[c];
      open[c]        = !aborted_q[c] && (queued[c] || offered[c] ||
                                         (started[c] && (pos_q[c] <= dec_pos_q[c])));
      ctx_live[c] = (state_q[c] != CX_FREE);
      ctx_tpl[c] = {session_q[c], tpl_q[c]};
      // Fields are taken until D-1, so the abort of a late field reaches the
      // MAC before it samples the commit in D
      ctx_open[c] = open[c] && !(started[c] && (pos_q[c] == dec_pos_q[c]));
      ctx_tag[c] = tag_q[c];
      ctx_started[c] = started[c];
      ctx_pos[c] = pos_q[c];
      desc_view[c] = desc_q[c];
      desc_view[c].plen = plen_q[c];
    end
  end

  // ===========================================================================
  // Pause state
  // ===========================================================================

  // Admission and the start order read the pause one cycle late, so the port
  // ends in these flops. A pause is counted in quanta of 8 cycles.
  logic [7:0] pause_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pause_q <= '0;
    else pause_q <= pause_prio;
  end

  // ===========================================================================
  // Decision port
  // ===========================================================================

  logic [CONTEXTS-1:0] dec_hit;
  logic [CONTEXTS-1:0] late_wire;
  logic [CONTEXTS-1:0] offer_abort;
  logic [CONTEXTS-1:0] withdraw;
  logic [CONTEXTS-1:0] chg_here;
  logic [CONTEXTS-1:0] abort_sel;
  logic [CONTEXTS-1:0] bld_ctx_oh;
  logic                can_load;
  logic [CONTEXTS-1:0] ctx_est;
  logic [CONTEXTS-1:0] pause_wd;

  tmb_spec_dec #(
      .dec_t(dec_t)
  ) u_dec (
      .clk           (clk),
      .rst_n         (rst_n),
      .ord_dec_tvalid(ord_dec_tvalid),
      .wire_valid    (ord_dec_wire_valid),
      .ord_dec_tdata (ord_dec_tdata),
      .ctx_live      (ctx_live),
      .ctx_open      (open),
      .ctx_on_wire   (on_wire),
      .ctx_tag       (tag_q),
      .ctx_tag_n     (tag_n_q),
      .ctx_commit    (commit_q),
      .ctx_aborted   (aborted_q),
      .late_hit      (late_hit),
      .offer_abort   (offer_abort),
      .pause_wd      (pause_wd),
      .dec_hit       (dec_hit),
      .late_wire     (late_wire),
      .abort_sel     (abort_sel),
      .spec_abort    (spec_abort),
      .spec_commit   (spec_commit)
  );

  // A change of template is taken until the cycle after the grant. On an
  // offered or started context it withdraws the frame through the decision
  // abort, and the context waits in the queue for its second admission.
  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      withdraw[c] = dec_hit[c] && (ord_dec_tdata.op == DEC_CHANGE) &&
                    (offered[c] || (started[c] && (pos_q[c] == POS_W'(1'b1))));
      chg_here[c] = dec_hit[c] && (ord_dec_tdata.op == DEC_CHANGE) && (queued[c] || withdraw[c]);
    end
  end

  // ===========================================================================
  // Admission
  // ===========================================================================

  logic                                     chg_go;
  logic                                     chg_now_go;
  logic          [    CTX_W-1:0]            chg_ctx;
  logic                                     a1_req_q;
  req_t                                     a1_q;
  tmb_adm_code_e                            a1_code;
  logic                                     a1_accept;
  logic          [    CTX_W-1:0]            a1_alloc;
  logic                                     a1_fill;
  logic                                     a1_chg_q;
  logic          [    CTX_W-1:0]            a1_ctx_q;
  logic                                     a1_chg_ok;
  logic                                     a1_chg_fail;
  logic                                     cm_room;
  logic                                     chg_now;
  logic          [    CTX_W-1:0]            chg_now_ctx;
  logic          [SESSION_W-1:0]            chg_now_session;
  logic          [ CONTEXTS-1:0][PLD_W-1:0] ctx_plen;

  // Tags of open contexts are unique, so the tag match alone selects the
  // session of a change for the descriptor address
  always_comb begin
    chg_now_session = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (dec_hit[c]) chg_now_session |= session_q[c];
    end
  end

  always_comb begin
    chg_now     = 1'b0;
    chg_now_ctx = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      ctx_plen[c] = plen_q[c];
      if (chg_here[c]) begin
        chg_now     = 1'b1;
        chg_now_ctx = CTX_W'(unsigned'(c));
      end
    end
  end

  tmb_spec_adm #(
      .CFG  (CFG),
      .req_t(req_t)
  ) u_adm (
      .clk            (clk),
      .rst_n          (rst_n),
      .ord_req_tvalid (ord_req_tvalid),
      .ord_req_tdata  (ord_req_tdata),
      .glb_cfg        (glb_cfg),
      .adm_mir        (adm_mir),
      .pause_prio     (pause_q),
      .adm_rd         (adm_rd),
      .adm_addr       (adm_addr),
      .adm_desc       (adm_desc),
      .adm_fsum       (adm_fsum),
      .tpl_valid      (tpl_valid),
      .q_valid        (q_valid),
      .q_session      (q_session),
      .q_sel          (q_sel),
      .q_port_sel     (q_port_sel),
      .q_chg_sel      (q_chg_sel),
      .q_is_chg       (q_is_chg),
      .q_avail_win    (q_avail_win),
      .q_avail_ring   (q_avail_ring),
      .res_add_valid  (res_add_valid),
      .res_add_session(res_add_session),
      .res_add_delta  (res_add_delta),
      .ctx_live       (ctx_live),
      .ctx_queued     (queued),
      .ctx_aborted    (aborted_q),
      .ctx_tag        (tag_q),
      .ctx_session    (session_q),
      .ctx_urgency    (urg_q),
      .ctx_ts         (ts_q),
      .ctx_est        (ctx_est),
      .ctx_plen       (ctx_plen),
      .chg_pend       (chg_pend_q),
      .chg_busy       (chg_busy_q),
      .chg_tpl        (chg_tpl_q),
      .chg_now        (chg_now),
      .chg_now_ctx    (chg_now_ctx),
      .chg_now_tpl    (ord_dec_tdata.tpl),
      .chg_now_session(chg_now_session),
      .cm_room        (cm_room),
      .chg_go         (chg_go),
      .chg_now_go     (chg_now_go),
      .chg_ctx        (chg_ctx),
      .a1_req         (a1_req_q),
      .a1             (a1_q),
      .a1_code        (a1_code),
      .a1_accept      (a1_accept),
      .a1_alloc       (a1_alloc),
      .a1_fill        (a1_fill),
      .a1_chg         (a1_chg_q),
      .a1_ctx         (a1_ctx_q),
      .a1_chg_ok      (a1_chg_ok),
      .a1_chg_fail    (a1_chg_fail),
      .fld_load_valid (fld_load_valid),
      .fld_load_ctx   (fld_load_ctx),
      .fld_load_desc  (fld_load_desc),
      .fld_load_fsum  (fld_load_fsum),
      .fld_load_ts    (fld_load_ts)
  );

  // Session of each context after this cycle's allocation, binary and
  // one-hot, for the window sign of tmb_spec_sess. The one-hot copy is kept
  // per context and taken from the decode register of the request, so the
  // selects of the 64 window differences have a load of 14 per bit.
  logic [CONTEXTS-1:0][SESSIONS-1:0] sel_q;

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      if (a1_fill && (a1_alloc == CTX_W'(unsigned'(c)))) begin
        ctx_session_next[c] = a1_q.session;
        ctx_sel_next[c]     = q_port_sel;
      end else begin
        ctx_session_next[c] = session_q[c];
        ctx_sel_next[c]     = sel_q[c];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sel_q <= '0;
    else sel_q <= ctx_sel_next;
  end

  // ===========================================================================
  // Start order and internal aborts
  // ===========================================================================

  logic [CONTEXTS-1:0] stale_now;
  logic [CONTEXTS-1:0] closed_now;
  logic [CONTEXTS-1:0] window_now;
  logic [CONTEXTS-1:0] quiet_abort;
  logic [CONTEXTS-1:0] window_lost;
  logic [CONTEXTS-1:0] load_oh;
  logic [   POS_W-1:0] load_dec_pos;

  // The builder's end of frame is taken without spec_ready, because a
  // started frame is never stalled. The abort is compared one-hot against
  // the decoded context register, so spec_abort meets one AND-OR here.
  always_comb begin
    bld_ctx_oh = bld_sel;
    for (int c = 0; c < CONTEXTS; c++) ctx_est[c] = ctx_hdr[c].est;
  end

  assign can_load    = bld_idle || (bld_last && !(|(abort_sel & bld_ctx_oh)));
  // A new offer withdrawn for a pause in its first cycle is not shown to the
  // scheduler, so a ready raised by its early pick grants nothing
  assign bld_hold    = bld_first && |(pause_wd & bld_ctx_oh);
  assign grant_valid = bld_offer && spec_ready && !bld_hold;
  assign grant_ctx   = bld_ctx;

  tmb_spec_pick #(
      .req_t(req_t)
  ) u_pick (
      .clk         (clk),
      .rst_n       (rst_n),
      .glb_cfg     (glb_cfg),
      .glb_now     (glb_now),
      .adm_scfg    (adm_scfg),
      .adm_mir     (adm_mir),
      .new_hdr     (new_hdr),
      .ctx_hdr     (ctx_hdr),
      .pause_prio  (pause_q),
      .win_neg     (win_neg),
      .ctx_queued  (queued),
      .ctx_offered (offered),
      .ctx_aborted (aborted_q),
      .ctx_older   (older_q),
      .ctx_tag     (tag_q),
      .ctx_session (session_q),
      .ctx_tpl     (tpl_q),
      .ctx_urgency (urg_q),
      .ctx_ts      (ts_q),
      .ctx_spec_en (spec_en_q),
      .ctx_commit  (commit_q),
      .ctx_age     (age_q),
      .ctx_chg_wait(chg_pend_q | chg_busy_q),
      .ctx_desc    (desc_view),
      .dec_hit     (dec_hit),
      .a1_accept   (a1_accept),
      .a1_fill     (a1_fill),
      .a1_alloc    (a1_alloc),
      .a1          (a1_q),
      .adm_desc    (adm_desc),
      .stale_now   (stale_now),
      .closed_now  (closed_now),
      .window_now  (window_now),
      .can_load    (can_load),
      .window_lost (window_lost),
      .load_valid  (load_valid),
      .load_try    (load_try),
      .load        (load),
      .load_oh     (load_oh),
      .load_dec_pos(load_dec_pos)
  );

  // An offer whose priority is paused in pause_q is withdrawn and waits
  // again, because the scheduler reads the same pause for its grant and would
  // hold the builder until the pause ends. The priority is the PCP in the
  // builder's descriptor, the one the scheduler gates on, and not the class's
  // entry in the table as it stands now. A stale, closed or window abort of
  // the same cycle takes precedence.
  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      pause_wd[c] = offered[c] && !aborted_q[c] && !stale_now[c] && !closed_now[c] &&
                    !window_now[c] && pause_q[bld_pcp];
    end
  end

  // Stale, closed and window aborts, unless a decision abort or a late field
  // takes the context in this cycle. An offered context is also withdrawn
  // from the scheduler, one cycle later through the pending abort.
  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      quiet_abort[c] = (stale_now[c] || closed_now[c] || window_now[c]) && !aborted_q[c] &&
                       !(dec_hit[c] && (ord_dec_tdata.op != DEC_COMMIT)) && !late_wire[c];
      offer_abort[c] = quiet_abort[c] && offered[c];
    end
  end

  // ===========================================================================
  // Outcomes
  // ===========================================================================

  logic [CONTEXTS-1:0] resolve;

  always_comb begin
    out_valid    = 1'b0;
    out_session  = '0;
    out_next_seq = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      resolve[c] = started[c] && !aborted_q[c] && (pos_q[c] == dec_pos_q[c] + 1'b1);
      if (resolve[c] && commit_q[c]) begin
        out_valid    = 1'b1;
        out_session  = session_q[c];
        out_next_seq = seq_q[c] + SEQ_W'(plen_q[c]);
      end
    end
  end

  always_comb begin
    bind_live = 1'b0;
    for (int c = 0; c < CONTEXTS; c++) begin
      if ((CTX_W'(unsigned'(c)) != bind_ctx) && started[c] && bound_q[c] &&
          (session_q[c] == session_q[bind_ctx])) begin
        bind_live = 1'b1;
      end
    end
  end

  // ===========================================================================
  // End events and commits
  // ===========================================================================

  logic                      end_push;
  logic          [CTX_W-1:0] end_ctx;
  logic                      end_valid;
  tmb_spec_end_t             end_out;
  logic                      cm_push;
  logic          [CTX_W-1:0] cm_ctx;

  tmb_spec_end #(
      .CFG(CFG)
  ) u_end (
      .clk            (clk),
      .rst_n          (rst_n),
      .end_req        (end_req_q & ~end_sent_q),
      .ctx_tag        (tag_q),
      .ctx_code       (code_q),
      .ctx_seq        (seq_q),
      .ctx_bound      (bound_q),
      .ctx_session    (session_q),
      .ctx_plen       (ctx_plen),
      .ctx_live       (ctx_live),
      .end_push       (end_push),
      .end_ctx        (end_ctx),
      .end_valid      (end_valid),
      .end_out        (end_out),
      .res_rel_valid  (res_rel_valid),
      .res_rel_session(res_rel_session),
      .res_rel_len    (res_rel_len),
      .ctx_cm_due     (resolve & commit_q),
      .ctx_epoch      (epoch_q),
      .ctx_cap_done   (cap_done_q),
      .cm_push        (cm_push),
      .cm_ctx         (cm_ctx),
      .cm_room        (cm_room),
      .cap_done_valid (cap_done_valid),
      .cap_done       (cap_done),
      .commit_valid   (commit_valid),
      .commit_ready   (commit_ready),
      .commit         (commit)
  );

  // ===========================================================================
  // Context state
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q          <= '{default: CX_FREE};
      tag_q            <= '0;
      tag_n_q          <= '1;
      session_q        <= '0;
      tpl_q            <= '0;
      urg_q            <= '0;
      ts_q             <= '0;
      spec_en_q        <= '0;
      epoch_q          <= '0;
      desc_q           <= '0;
      plen_q           <= '0;
      commit_q         <= '0;
      aborted_q        <= '0;
      code_q           <= '{default: END_COMMITTED};
      pos_q            <= '0;
      dec_pos_q        <= '0;
      seq_q            <= '0;
      bound_q          <= '0;
      cap_end_q        <= '0;
      cap_done_q       <= '0;
      end_req_q        <= '0;
      end_sent_q       <= '0;
      end_done_q       <= '0;
      age_q            <= '0;
      chg_pend_q       <= '0;
      chg_busy_q       <= '0;
      chg_tpl_q        <= '0;
      older_q          <= '0;
      last_committed_q <= '0;
    end else begin
      // A change that enters the pipeline stops waiting. A second change of
      // the order in the same cycle sets the bit again below and waits.
      if (chg_go) chg_pend_q[chg_ctx] <= 1'b0;

      for (int c = 0; c < CONTEXTS; c++) begin
        // Age and position
        if ((queued[c] || offered[c]) && (age_q[c] != '1)) age_q[c] <= age_q[c] + 1'b1;
        if (started[c] && (pos_q[c] != '1)) pos_q[c] <= pos_q[c] + 1'b1;

        // Decisions, first commit and first abort count. A late field
        // beside a commit still aborts, so it is taken ahead of the commit.
        if (late_wire[c]) begin
          aborted_q[c] <= 1'b1;
          code_q[c]    <= END_LATE_FIELD;
        end else if (dec_hit[c]) begin
          case (ord_dec_tdata.op)
            DEC_COMMIT: commit_q[c] <= 1'b1;
            DEC_CHANGE: begin
              if (chg_here[c]) begin
                chg_pend_q[c] <= !chg_now_go;
                chg_tpl_q[c]  <= ord_dec_tdata.tpl;
                if (withdraw[c]) state_q[c] <= CX_QUEUED;
              end else begin
                aborted_q[c] <= 1'b1;
                code_q[c]    <= END_TEMPLATE;
              end
            end
            default: begin
              aborted_q[c] <= 1'b1;
              code_q[c]    <= END_ABORT;
            end
          endcase
        end

        // The field map of a waiting change is not known yet, so a field for
        // the order ends it rather than being dropped
        if (fld_hit[c] && chg_pend_q[c] && !aborted_q[c] &&
            !(dec_hit[c] && (ord_dec_tdata.op == DEC_ABORT))) begin
          aborted_q[c] <= 1'b1;
          code_q[c]    <= END_TEMPLATE;
        end

        if (quiet_abort[c]) begin
          aborted_q[c] <= 1'b1;
          if (stale_now[c]) code_q[c] <= END_STALE;
          else if (closed_now[c]) code_q[c] <= END_CLOSED;
          else code_q[c] <= END_WINDOW;
        end

        // Outcome: aborts end at once, others at the decision deadline
        if (aborted_q[c] && (queued[c] || on_wire[c])) begin
          state_q[c]    <= CX_DONE;
          end_req_q[c]  <= 1'b1;
          chg_pend_q[c] <= 1'b0;
        end
        if (resolve[c]) begin
          state_q[c]          <= CX_DONE;
          end_req_q[c]        <= 1'b1;
          code_q[c]           <= commit_q[c] ? END_COMMITTED : END_SILENT;
          last_committed_q[c] <= commit_q[c];
        end

        if (cap_done_valid && (cap_done.ctx == CTX_W'(unsigned'(c)))) cap_done_q[c] <= 1'b1;
        if (cap_end_valid && (cap_end_ctx == CTX_W'(unsigned'(c)))) cap_end_q[c] <= 1'b1;
        if (bind_valid && (bind_ctx == CTX_W'(unsigned'(c)))) begin
          seq_q[c]   <= bind_seq;
          bound_q[c] <= 1'b1;
        end
        if (end_push && (end_ctx == CTX_W'(unsigned'(c)))) end_sent_q[c] <= 1'b1;
        if (end_valid && (end_out.ctx == CTX_W'(unsigned'(c)))) end_done_q[c] <= 1'b1;

        // Release in the cycle after the end event is presented
        if ((state_q[c] == CX_DONE) && end_done_q[c]) begin
          state_q[c]    <= CX_FREE;
          end_req_q[c]  <= 1'b0;
          end_sent_q[c] <= 1'b0;
          end_done_q[c] <= 1'b0;
        end
      end

      // Offer withdrawn for a pause
      for (int c = 0; c < CONTEXTS; c++) begin
        if (pause_wd[c]) state_q[c] <= CX_QUEUED;
      end

      // Window lost at the head of the queue
      for (int c = 0; c < CONTEXTS; c++) begin
        if (can_load && window_lost[c] && !dec_hit[c]) begin
          aborted_q[c] <= 1'b1;
          code_q[c]    <= END_WINDOW;
        end
      end

      // Change of template in cycle 1
      if (a1_chg_q) chg_busy_q[a1_ctx_q] <= 1'b0;
      if (chg_go) chg_busy_q[chg_ctx] <= 1'b1;
      // The descriptor of a change is written whatever its checks give, as
      // its field map is, because a change that fails aborts its order in
      // this cycle and the order is never offered again. Only the template
      // and the payload length, which the in-use count and the release of
      // the reservation read, wait for the checks.
      if (a1_chg_q && queued[a1_ctx_q] && !aborted_q[a1_ctx_q]) desc_q[a1_ctx_q] <= adm_desc;
      if (a1_chg_ok) begin
        tpl_q[a1_ctx_q]  <= a1_q.tpl;
        plen_q[a1_ctx_q] <= adm_desc.plen;
      end

      // A stale, closed or window condition of the same cycle keeps its code
      if (a1_chg_fail && !quiet_abort[a1_ctx_q]) begin
        aborted_q[a1_ctx_q] <= 1'b1;
        code_q[a1_ctx_q]    <= END_TEMPLATE;
      end

      // Allocate. The data of the free context is written whatever the
      // checks give, and only the control state waits for the accept.
      if (a1_fill) begin
        tag_q[a1_alloc]     <= a1_q.tag;
        tag_n_q[a1_alloc]   <= ~a1_q.tag;
        session_q[a1_alloc] <= a1_q.session;
        tpl_q[a1_alloc]     <= a1_q.tpl;
        urg_q[a1_alloc]     <= a1_q.urgency;
        ts_q[a1_alloc]      <= adm_mir.ts_ok;
        spec_en_q[a1_alloc] <= adm_scfg.spec_en;
        epoch_q[a1_alloc]   <= adm_mir.epoch;
        desc_q[a1_alloc]    <= adm_desc;
        plen_q[a1_alloc]    <= adm_desc.plen;
      end
      // The flags of the free context are cleared at the fill as well, and
      // only its state waits for the accept, because nothing reads the flags
      // of a free context
      if (a1_accept) state_q[a1_alloc] <= CX_QUEUED;
      if (a1_fill) begin
        commit_q[a1_alloc]   <= 1'b0;
        aborted_q[a1_alloc]  <= 1'b0;
        bound_q[a1_alloc]    <= 1'b0;
        age_q[a1_alloc]      <= '0;
        chg_pend_q[a1_alloc] <= 1'b0;
        for (int d = 0; d < CONTEXTS; d++) begin
          older_q[d][a1_alloc] <= ctx_live[d];
          older_q[a1_alloc][d] <= 1'b0;
        end
      end

      // Offer and start. The deadline and the capture flags are written for
      // a load tried for the order in cycle 1 of its admission as well, into
      // a free context when the order is refused.
      for (int c = 0; c < CONTEXTS; c++) begin
        if (load_valid && load_oh[c]) state_q[c] <= CX_OFFERED;
        if (load_try && load_oh[c]) begin
          dec_pos_q[c]  <= load_dec_pos;
          cap_end_q[c]  <= 1'b0;
          cap_done_q[c] <= 1'b0;
        end
      end
      if (grant_valid && !aborted_q[grant_ctx] && !withdraw[grant_ctx] && !pause_wd[grant_ctx]) begin
        state_q[grant_ctx] <= CX_STARTED;
        pos_q[grant_ctx]   <= POS_W'(1'b1);
      end
    end
  end

  // ===========================================================================
  // Status channel, busy map and statistics
  // ===========================================================================

  logic [SESSIONS-1:0] busy_next;

  always_comb begin
    busy_next = ocnt_nz;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (on_wire[c]) busy_next[session_q[c]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ord_sts_tdata <= '0;
      spec_busy     <= '0;
      stat_out      <= '0;
    end else begin
      ord_sts_tdata.adm_valid    <= a1_req_q;
      ord_sts_tdata.adm_tag      <= a1_q.tag;
      ord_sts_tdata.adm_code     <= a1_code;
      ord_sts_tdata.start_valid  <= grant_valid;
      ord_sts_tdata.start_tag    <= tag_q[grant_ctx];
      ord_sts_tdata.end_valid    <= end_valid;
      ord_sts_tdata.end_tag      <= end_out.tag;
      ord_sts_tdata.end_code     <= end_out.code;
      ord_sts_tdata.end_seq      <= end_out.seq;
      spec_busy                  <= busy_next;

      stat_out                   <= '0;
      stat_out[ST_ORD_ACCEPTED]  <= a1_accept;
      stat_out[ST_ORD_REFUSED]   <= a1_req_q && !a1_accept;
      stat_out[ST_ORD_COMMITTED] <= end_push && (code_q[end_ctx] == END_COMMITTED);
      stat_out[ST_ORD_ABORTED]   <= end_push && (code_q[end_ctx] != END_COMMITTED);
    end
  end

  assign ord_sts_tvalid = ord_sts_tdata.adm_valid || ord_sts_tdata.start_valid ||
                          ord_sts_tdata.end_valid;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    if (CFG.contexts != unsigned'(CONTEXTS))
      $error("tmb_spec_ctx: context count differs from the package");
  end

  a_grant_offered :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> offered[grant_ctx] || aborted_q[grant_ctx])
  else $error("tmb_spec_ctx: grant of a context that was not offered");

  // The previous frame of the session must be resolved before this one binds
  a_bind_after_deadline :
  assert property (@(posedge clk) disable iff (!rst_n) bind_valid |-> !bind_live)
  else $error("tmb_spec_ctx: sequence bound before the previous frame's deadline");

  a_commit_captured :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cm_push |-> cap_end_q[cm_ctx] || (cap_end_valid && (cap_end_ctx == cm_ctx)))
  else $error("tmb_spec_ctx: commit of a frame whose capture did not finish");

  a_one_resolve :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(resolve))
  else $error("tmb_spec_ctx: two frames resolved in one cycle");

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_sel_check
    a_sel_copy :
    assert property (@(posedge clk) disable iff (!rst_n)
                     ctx_live[c] |-> sel_q[c] == SESSIONS'(1'b1) << session_q[c])
    else $error("tmb_spec_ctx: one-hot session of a context differs from its session");
  end

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_plen_check
    a_plen_copy :
    assert property (@(posedge clk) disable iff (!rst_n)
                     ctx_live[c] && !aborted_q[c] |-> plen_q[c] == desc_q[c].plen)
    else $error("tmb_spec_ctx: payload length differs from the descriptor of a live order");
  end

  a_done_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
                   spec_done_valid && spec_done.committed && (state_q[spec_done.ctx] == CX_DONE)
                   |-> last_committed_q[spec_done.ctx])
  else $error("tmb_spec_ctx: MAC committed a frame that was not committed here");

  a_withdraw_before_beat2 :
  assert property (@(posedge clk) disable iff (!rst_n) (withdraw & ~spec_abort.select) == '0)
  else $error("tmb_spec_ctx: change of template without its withdrawal");

  a_pause_no_grant :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> !pause_wd[grant_ctx])
  else $error("tmb_spec_ctx: grant of an offer withdrawn for a pause");

  a_quiet_not_started :
  assert property (@(posedge clk) disable iff (!rst_n) (quiet_abort & started) == '0)
  else $error("tmb_spec_ctx: stale, closed or window abort of a started frame");
`endif

endmodule
