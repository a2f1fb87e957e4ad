// =============================================================================
// tmb_spec_ctx_top.sv : order contexts and session tables with free inputs
// =============================================================================

module tmb_spec_ctx_top
  import tmb_pkg::*;
  import tmb_spec_pkg::*;
#(
    parameter int SESSION_COUNT = 2,
    localparam int TEMPLATES = 1 << TPL_ID_W
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               ord_req_tvalid,
    input tmb_ord_req_t                       ord_req_tdata,
    input logic                               ord_dec_tvalid,
    input tmb_ord_dec_t                       ord_dec_tdata,
    input tmb_glb_cfg_t                       glb_cfg,
    input tmb_spec_mir_t  [SESSION_COUNT-1:0] mirror_used,
    input tmb_spec_hdr_t                      new_hdr,
    input tmb_spec_hdr_t  [     CONTEXTS-1:0] ctx_hdr,
    input tmb_spec_scfg_t                     adm_scfg,
    input tmb_spec_mrec_t                     adm_mir,
    input logic           [              7:0] pause_prio,
    input tmb_spec_desc_t                     adm_desc,
    input tmb_spec_fsum_t                     adm_fsum,
    input logic           [    TEMPLATES-1:0] tpl_valid,
    input tmb_retx_pin_t                      retx_pin,
    input logic           [     CONTEXTS-1:0] late_hit,
    input logic           [     CONTEXTS-1:0] fld_hit,
    input logic                               bld_idle,
    input logic                               bld_last,
    input logic                               bld_offer,
    input logic                               bld_first,
    input logic           [        CTX_W-1:0] bld_ctx,
    input logic           [              2:0] bld_pcp,
    input logic                               spec_ready,
    input logic                               bind_valid,
    input logic           [        CTX_W-1:0] bind_ctx,
    input logic           [    SESSION_W-1:0] bind_session,
    input logic                               cap_end_valid,
    input logic           [        CTX_W-1:0] cap_end_ctx,
    input logic                               spec_done_valid,
    input tmb_spec_done_t                     spec_done,
    input logic                               cap_done_valid,
    input tmb_cap_done_t                      cap_done,
    input logic                               commit_ready,
    input logic                               commit_wb_valid,
    input tmb_commit_wb_t                     commit_wb
);

  // Outputs outside the properties
  logic                                           ord_sts_tvalid;
  tmb_ord_sts_t                                   ord_sts_tdata;
  logic                                           adm_rd;
  logic            [ TPL_ID_W-1:0]                adm_addr;
  logic            [ CONTEXTS-1:0]                ctx_live;
  logic            [ CONTEXTS-1:0][ TPL_ID_W-1:0] ctx_tpl;
  logic            [SESSION_W-1:0]                q_session;
  logic            [  AVAIL_W-1:0]                q_avail_win;
  logic            [  AVAIL_W-1:0]                q_avail_ring;
  logic                                           q_valid;
  logic            [ SESSIONS-1:0]                q_sel;
  logic            [ SESSIONS-1:0]                q_port_sel;
  logic            [ SESSIONS-1:0]                q_chg_sel;
  logic                                           q_is_chg;
  logic                                           grant_valid;
  logic            [    CTX_W-1:0]                grant_ctx;
  logic                                           res_add_valid;
  logic            [SESSION_W-1:0]                res_add_session;
  logic signed     [          9:0]                res_add_delta;
  logic                                           res_rel_valid;
  logic            [SESSION_W-1:0]                res_rel_session;
  logic            [    PLD_W-1:0]                res_rel_len;
  logic                                           out_valid;
  logic            [SESSION_W-1:0]                out_session;
  logic            [    SEQ_W-1:0]                out_next_seq;
  logic                                           bind_live;
  logic            [    SEQ_W-1:0]                bind_seq;
  logic            [ SESSIONS-1:0]                ocnt_nz;
  logic            [ CONTEXTS-1:0]                win_neg;
  logic            [ CONTEXTS-1:0][SESSION_W-1:0] ctx_session_next;
  logic            [ CONTEXTS-1:0][ SESSIONS-1:0] ctx_sel_next;
  logic            [ CONTEXTS-1:0]                ctx_open;
  logic            [ CONTEXTS-1:0][    TAG_W-1:0] ctx_tag;
  logic            [ CONTEXTS-1:0]                ctx_started;
  logic            [ CONTEXTS-1:0][    POS_W-1:0] ctx_pos;
  logic                                           fld_load_valid;
  logic            [    CTX_W-1:0]                fld_load_ctx;
  tmb_spec_desc_t                                 fld_load_desc;
  tmb_spec_fsum_t                                 fld_load_fsum;
  logic                                           fld_load_ts;
  logic                                           load_valid;
  logic                                           load_try;
  tmb_spec_load_t                                 load;
  logic                                           bld_hold;
  tmb_spec_abort_t                                spec_abort;
  logic            [ CONTEXTS-1:0]                spec_commit;
  logic                                           commit_valid;
  tmb_commit_t                                    commit;
  logic            [ SESSIONS-1:0]                spec_busy;
  tmb_stat_t                                      stat_out;

  // Sessions beyond SESSION_COUNT hold their reset values. The session
  // fields of each context are free, as the copies they follow are.
  tmb_spec_mir_t   [ SESSIONS-1:0]                mirror;
  tmb_spec_cred_t  [ SESSIONS-1:0]                credit;

  always_comb begin
    mirror = '0;
    for (int s = 0; s < SESSION_COUNT; s++) mirror[s] = mirror_used[s];
    for (int s = 0; s < SESSIONS; s++) credit[s] = spec_cred(mirror[s]);
  end

  // The unit keeps a copy of the configuration one cycle behind the port
  tmb_glb_cfg_t glb_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) glb_q <= GLB_CFG_RESET;
    else glb_q <= glb_cfg;
  end

  tmb_spec_sess u_sess (
      .clk             (clk),
      .rst_n           (rst_n),
      .credit          (credit),
      .retx_pin        (retx_pin),
      .q_sel           (q_sel),
      .q_port_sel      (q_port_sel),
      .q_chg_sel       (q_chg_sel),
      .q_is_chg        (q_is_chg),
      .q_avail_win     (q_avail_win),
      .q_avail_ring    (q_avail_ring),
      .res_add_valid   (res_add_valid),
      .res_add_session (res_add_session),
      .res_add_delta   (res_add_delta),
      .res_rel_valid   (res_rel_valid),
      .res_rel_session (res_rel_session),
      .res_rel_len     (res_rel_len),
      .commit_wb_valid (commit_wb_valid),
      .commit_wb       (commit_wb),
      .out_valid       (out_valid),
      .out_session     (out_session),
      .out_next_seq    (out_next_seq),
      .bind_session    (bind_session),
      .bind_sel        (SESSIONS'(1'b1) << bind_session),
      .bind_live       (bind_live),
      .bind_snd_max    (credit[bind_session].snd_max),
      .bind_seq        (bind_seq),
      .ocnt_nz         (ocnt_nz),
      .ctx_session_next(ctx_session_next),
      .ctx_sel_next    (ctx_sel_next),
      .ctx_win_neg     (win_neg)
  );

  tmb_spec_ctx u_ctx (
      .clk               (clk),
      .rst_n             (rst_n),
      .ord_req_tvalid    (ord_req_tvalid),
      .ord_req_tdata     (ord_req_tdata),
      .ord_dec_tvalid    (ord_dec_tvalid),
      .ord_dec_wire_valid(ord_dec_tvalid),
      .ord_dec_tdata     (ord_dec_tdata),
      .ord_sts_tvalid    (ord_sts_tvalid),
      .ord_sts_tdata     (ord_sts_tdata),
      .glb_cfg           (glb_q),
      .glb_now           (glb_cfg),
      .new_hdr           (new_hdr),
      .ctx_hdr           (ctx_hdr),
      .adm_scfg          (adm_scfg),
      .adm_mir           (adm_mir),
      .pause_prio        (pause_prio),
      .adm_rd            (adm_rd),
      .adm_addr          (adm_addr),
      .adm_desc          (adm_desc),
      .adm_fsum          (adm_fsum),
      .tpl_valid         (tpl_valid),
      .ctx_live          (ctx_live),
      .ctx_tpl           (ctx_tpl),
      .q_valid           (q_valid),
      .q_session         (q_session),
      .q_sel             (q_sel),
      .q_port_sel        (q_port_sel),
      .q_chg_sel         (q_chg_sel),
      .q_is_chg          (q_is_chg),
      .q_avail_win       (q_avail_win),
      .q_avail_ring      (q_avail_ring),
      .res_add_valid     (res_add_valid),
      .res_add_session   (res_add_session),
      .res_add_delta     (res_add_delta),
      .res_rel_valid     (res_rel_valid),
      .res_rel_session   (res_rel_session),
      .res_rel_len       (res_rel_len),
      .out_valid         (out_valid),
      .out_session       (out_session),
      .out_next_seq      (out_next_seq),
      .bind_live         (bind_live),
      .ocnt_nz           (ocnt_nz),
      .ctx_session_next  (ctx_session_next),
      .ctx_sel_next      (ctx_sel_next),
      .win_neg           (win_neg),
      .ctx_open          (ctx_open),
      .ctx_tag           (ctx_tag),
      .ctx_started       (ctx_started),
      .ctx_pos           (ctx_pos),
      .fld_load_valid    (fld_load_valid),
      .fld_load_ctx      (fld_load_ctx),
      .fld_load_desc     (fld_load_desc),
      .fld_load_fsum     (fld_load_fsum),
      .fld_load_ts       (fld_load_ts),
      .late_hit          (late_hit),
      .fld_hit           (fld_hit),
      .bld_idle          (bld_idle),
      .bld_last          (bld_last),
      .bld_offer         (bld_offer),
      .bld_first         (bld_first),
      .bld_hold          (bld_hold),
      .bld_ctx           (bld_ctx),
      .bld_sel           (CONTEXTS'(1'b1) << bld_ctx),
      .bld_pcp           (bld_pcp),
      .spec_ready        (spec_ready),
      .load_valid        (load_valid),
      .load_try          (load_try),
      .load              (load),
      .grant_valid       (grant_valid),
      .grant_ctx         (grant_ctx),
      .bind_valid        (bind_valid),
      .bind_ctx          (bind_ctx),
      .bind_seq          (bind_seq),
      .cap_end_valid     (cap_end_valid),
      .cap_end_ctx       (cap_end_ctx),
      .spec_abort        (spec_abort),
      .spec_commit       (spec_commit),
      .spec_done_valid   (spec_done_valid),
      .spec_done         (spec_done),
      .cap_done_valid    (cap_done_valid),
      .cap_done          (cap_done),
      .commit_valid      (commit_valid),
      .commit_ready      (commit_ready),
      .commit            (commit),
      .spec_busy         (spec_busy),
      .stat_out          (stat_out)
  );

  tmb_spec_ctx_props #(
      .SESSION_COUNT(SESSION_COUNT)
  ) u_props (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctx_state      (u_ctx.state_q),
      .ctx_aborted    (u_ctx.aborted_q),
      .ctx_session    (u_ctx.session_q),
      .ctx_pos        (u_ctx.pos_q),
      .ctx_dec_pos    (u_ctx.dec_pos_q),
      .alloc_valid    (u_ctx.a1_accept),
      .alloc_ctx      (u_ctx.a1_alloc),
      .grant_valid    (grant_valid),
      .grant_ctx      (grant_ctx),
      .end_valid      (u_ctx.end_valid),
      .end_ctx        (u_ctx.end_out.ctx),
      .bind_valid     (bind_valid),
      .bind_ctx       (bind_ctx),
      .bind_session   (bind_session),
      .bind_live      (bind_live),
      .mirror         (mirror),
      .commit_valid   (commit_valid),
      .commit_ready   (commit_ready),
      .commit         (commit),
      .commit_wb_valid(commit_wb_valid),
      .commit_wb      (commit_wb)
  );

  // ===========================================================================
  // Reduced size
  // ===========================================================================

  // Orders name the first SESSION_COUNT sessions only, and every session
  // keeps one epoch, so the proof covers one connection per session.
`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      assume (int'(ord_req_tdata.session) < SESSION_COUNT);
      assume (int'(commit_wb.session) < SESSION_COUNT);
      assume (adm_mir.epoch == '0);
      assume ((late_hit & (late_hit - 1'b1)) == '0);
      for (int s = 0; s < SESSION_COUNT; s++) assume (mirror_used[s].epoch == '0);
    end
  end
`endif

  // ===========================================================================
  // Invariants
  // ===========================================================================

  // These lines tie the contexts, the end event queue, the commit queue and
  // the session tables to the reference, which makes the properties
  // inductive. They are proved along with them.
`ifdef FORMAL
  localparam logic [2:0] FREE = 3'd0;
  localparam logic [2:0] QUEUED = 3'd1;
  localparam logic [2:0] OFFERED = 3'd2;
  localparam logic [2:0] STARTED = 3'd3;
  localparam logic [2:0] DONE = 3'd4;
  localparam int BIND_POS = 3;
  // Deadline of the longest frame: timestamps, 255 payload bytes, two tags
  localparam int DEC_POS_MAX = 2 + (tmb_hdr_pkg::HDR_MAX_BYTES + 255 + 8) / 8;

  logic        [     CONTEXTS-1:0][2:0] state;
  logic        [     CONTEXTS-1:0]      started;
  logic        [     CONTEXTS-1:0]      sent_open;
  logic        [     CONTEXTS-1:0]      ctx_ok;
  logic        [     CONTEXTS-1:0]      pair_ok;
  logic        [     CM_DEPTH-1:0]      entry_ok;
  logic        [SESSION_COUNT-1:0]      session_ok;
  logic                                 queue_ok;
  logic                                 end_ok;
  logic        [              3:0]      pending;
  tmb_commit_t [     CM_DEPTH-1:0]      entry;

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      state[c]     = 3'(u_ctx.state_q[c]);
      started[c]   = (state[c] == STARTED);
      sent_open[c] = u_ctx.end_sent_q[c] && !u_ctx.end_done_q[c];
    end
    for (int i = 0; i < CM_DEPTH; i++) entry[i] = u_ctx.u_end.cm_data_q[i];
  end

  // Contexts
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_ctx
    logic [SESSION_W-1:0] session;
    assign session = u_ctx.session_q[c];
    assign ctx_ok[c] =
        (u_ctx.end_req_q[c] == (state[c] == DONE)) &&
        (!u_ctx.end_sent_q[c] || state[c] == DONE) &&
        (!u_ctx.end_done_q[c] || u_ctx.end_sent_q[c]) &&
        (state[c] != DONE || u_props.ended_q[c] == u_ctx.end_done_q[c]) &&
        (state[c] == FREE || int'(session) < SESSION_COUNT) &&
        (u_ctx.epoch_q[c] == '0) &&
        (!(state[c] == OFFERED || started[c]) ||
         (u_ctx.dec_pos_q[c] > POS_W'(BIND_POS) && u_ctx.dec_pos_q[c] <= POS_W'(DEC_POS_MAX))) &&
        (!(state[c] == QUEUED || state[c] == OFFERED) || !u_ctx.bound_q[c]) &&
        (!started[c] || (u_ctx.pos_q[c] != '0 && u_ctx.pos_q[c] <= u_ctx.dec_pos_q[c] + 1'b1)) &&
        (!started[c] || u_ctx.bound_q[c] == (u_ctx.pos_q[c] > POS_W'(BIND_POS)) ||
         u_ctx.aborted_q[c]) &&
        (!started[c] || !u_ctx.bound_q[c] ||
         !(u_sess.ocnt_q[session] != '0 || u_props.have_q[session]) ||
         u_ctx.seq_q[c] == u_sess.next_seq_q[session]);
  end

  // Two started frames overlap only in the cycle after the second grant,
  // when the first is at its outcome
  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      pair_ok[c] = 1'b1;
      for (int d = 0; d < CONTEXTS; d++) begin
        if (d != c && started[c] && started[d] && !u_ctx.aborted_q[c] && !u_ctx.aborted_q[d] &&
            !(u_ctx.pos_q[c] == u_ctx.dec_pos_q[c] + 1'b1 && u_ctx.pos_q[d] == POS_W'(1)) &&
            !(u_ctx.pos_q[d] == u_ctx.dec_pos_q[d] + 1'b1 && u_ctx.pos_q[c] == POS_W'(1))) begin
          pair_ok[c] = 1'b0;
        end
      end
    end
  end

  // End event queue: at most one event in flight, for the context sent last
  always_comb begin
    end_ok = (u_ctx.u_end.u_end_fifo.fill <= 1) &&
        (u_ctx.u_end.u_end_fifo.wr_ptr ==
         u_ctx.u_end.u_end_fifo.rd_ptr + 2'(u_ctx.u_end.u_end_fifo.fill));
    pending = '0;
    for (int c = 0; c < CONTEXTS; c++) pending = pending + 4'(sent_open[c]);
    if (4'(u_ctx.u_end.u_end_fifo.fill) != pending) end_ok = 1'b0;
    if (u_ctx.u_end.u_end_fifo.fill != '0 && !sent_open[u_ctx.u_end.u_end_fifo.head_q.ctx]) begin
      end_ok = 1'b0;
    end
  end

  // Commit queue: a prefix of valid entries, room for every context still
  // able to commit, and entries of one session in sequence order
  always_comb begin
    logic [4:0] active;
    active = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      active = active + 5'(state[c] == QUEUED || state[c] == OFFERED || started[c]);
    end
    queue_ok = (u_ctx.u_end.cm_count_q <= CM_DEPTH) &&
        (5'(u_ctx.u_end.cm_count_q) + active <= 5'(CM_DEPTH));
    for (int i = 0; i < CM_DEPTH; i++) begin
      entry_ok[i] = (u_ctx.u_end.cm_valid_q[i] == (i < int'(u_ctx.u_end.cm_count_q))) &&
          (!u_ctx.u_end.cm_valid_q[i] ||
           (int'(entry[i].session) < SESSION_COUNT && entry[i].epoch == '0));
    end
  end

  for (genvar s = 0; s < SESSION_COUNT; s++) begin : g_session
    always_comb begin
      logic [      4:0] count;
      logic             seen;
      logic [SEQ_W-1:0] next;
      count = '0;
      seen = u_props.have_q[s];
      next = u_props.last_end_q[s];
      session_ok[s] = (u_props.last_epoch_q[s] == '0) && (u_props.held_q[s] <= 5'd4);
      for (int i = 0; i < CM_DEPTH; i++) begin
        if (u_ctx.u_end.cm_valid_q[i] && entry[i].session == SESSION_W'(s)) begin
          count = count + 1'b1;
          if (seen && entry[i].seq != next) session_ok[s] = 1'b0;
          seen = 1'b1;
          next = entry[i].seq + SEQ_W'(entry[i].len);
        end
      end
      if (6'(u_sess.ocnt_q[s]) != 6'(count) + 6'(u_props.held_q[s])) session_ok[s] = 1'b0;
      if (seen && u_sess.next_seq_q[s] != next) session_ok[s] = 1'b0;
    end
  end

  // Changes of template: live tags differ, so a decision names one context,
  // a waiting change belongs to a queued context, and the in-flight bit
  // follows cycle 1 of the admission pipeline
  logic                chg_ok;
  logic [CONTEXTS-1:0] chg_one;

  always_comb begin
    chg_one = u_ctx.a1_chg_q ? (CONTEXTS'(1) << u_ctx.a1_ctx_q) : '0;
    chg_ok  = (u_ctx.chg_busy_q == chg_one) &&
        ((u_ctx.u_adm.chg_wait & (u_ctx.u_adm.chg_wait - 1'b1)) == '0);
    for (int c = 0; c < CONTEXTS; c++) begin
      if (u_ctx.chg_pend_q[c] && state[c] != QUEUED) chg_ok = 1'b0;
      for (int d = 0; d < CONTEXTS; d++) begin
        if (d != c && state[c] != FREE && state[d] != FREE && u_ctx.tag_q[c] == u_ctx.tag_q[d]) begin
          chg_ok = 1'b0;
        end
      end
    end
  end

  // A change of template waits at most one cycle. A context waits in two
  // cycles in a row only when a second change came in the first of them.
  logic [CONTEXTS-1:0] chg_renew;
  logic [CONTEXTS-1:0] chg_left_q;

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) chg_renew[c] = u_ctx.chg_here[c] && !u_ctx.chg_now_go;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chg_left_q <= '0;
    else chg_left_q <= u_ctx.u_adm.chg_wait & ~chg_renew;
  end

  // The live contexts are in a strict total order of age, so the pick of the
  // oldest eligible context names at most one
  logic order_ok;

  always_comb begin
    order_ok = 1'b1;
    for (int c = 0; c < CONTEXTS; c++) begin
      for (int d = 0; d < CONTEXTS; d++) begin
        if (c != d && state[c] != FREE && state[d] != FREE) begin
          if (u_ctx.older_q[c][d] == u_ctx.older_q[d][c]) order_ok = 1'b0;
          for (int e = 0; e < CONTEXTS; e++) begin
            if (e != c && e != d && state[e] != FREE && u_ctx.older_q[c][d] &&
                u_ctx.older_q[d][e] && !u_ctx.older_q[c][e]) begin
              order_ok = 1'b0;
            end
          end
        end
      end
    end
  end

  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    if (rst_n && !first_q) begin
      assert (order_ok);
      assert (ctx_ok == '1);
      assert (pair_ok == '1);
      assert (end_ok);
      assert (queue_ok);
      assert (entry_ok == '1);
      assert (session_ok == '1);
      assert (int'(u_ctx.a1_q.session) < SESSION_COUNT);
      assert (chg_ok);
      assert ((u_ctx.u_adm.chg_wait & chg_left_q) == '0);
      assert (!(u_ctx.u_adm.chg_wait != '0) || u_ctx.chg_go);
      // The decision port is compared with the inverted tag copy
      assert ((u_ctx.tag_n_q ^ u_ctx.tag_q) == '1);
    end
  end
`endif

endmodule
