// =============================================================================
// tmb_spec_tx.sv : speculative order transmit
// =============================================================================

module tmb_spec_tx
  import tmb_pkg::*;
  import tmb_spec_pkg::*;
#(
    parameter tmb_cfg_t CFG = TMB_CFG,
    parameter type req_t = tmb_ord_req_t,
    parameter type fld_t = tmb_ord_fld_t,
    parameter type dec_t = tmb_ord_dec_t,
    parameter type sts_t = tmb_ord_sts_t,
    parameter type cap_t = tmb_cap_t,
    parameter type beat_t = tmb_txb_t
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              ord_req_tvalid,
    output logic                              ord_req_tready,
    input  req_t                              ord_req_tdata,
    input  logic                              ord_fld_tvalid,
    output logic                              ord_fld_tready,
    input  fld_t                              ord_fld_tdata,
    input  logic                              ord_dec_tvalid,
    output logic                              ord_dec_tready,
    input  dec_t                              ord_dec_tdata,
    output logic                              ord_sts_tvalid,
    output sts_t                              ord_sts_tdata,
    input  tmb_glb_cfg_t                      glb_cfg,
    input  logic                              scfg_wr_valid,
    input  tmb_sess_cfg_wr_t                  scfg_wr,
    input  logic                              mirror_wr_valid,
    input  tmb_mirror_wr_t                    mirror_wr,
    input  logic              [RXM_LANES-1:0] rxm_wr_valid,
    input  tmb_rx_mirror_wr_t [RXM_LANES-1:0] rxm_wr,
    input  logic              [          7:0] pause_prio,
    input  logic              [         31:0] ts_now,
    input  logic                              tpl_req_valid,
    input  tmb_tpl_req_t                      tpl_req,
    output logic                              tpl_rsp_valid,
    output tmb_tpl_rsp_t                      tpl_rsp,
    output logic                              spec_valid,
    input  logic                              spec_ready,
    output tmb_txd_t                          spec_desc,
    output beat_t                             spec_beat,
    output logic              [         15:0] spec_patch,
    output tmb_spec_abort_t                   spec_abort,
    output logic              [ CONTEXTS-1:0] spec_commit,
    input  logic                              spec_done_valid,
    input  tmb_spec_done_t                    spec_done,
    output logic                              cap_valid,
    output cap_t                              cap,
    input  logic                              cap_done_valid,
    input  tmb_cap_done_t                     cap_done,
    input  tmb_retx_pin_t                     retx_pin,
    output logic                              commit_valid,
    input  logic                              commit_ready,
    output tmb_commit_t                       commit,
    input  logic                              commit_wb_valid,
    input  tmb_commit_wb_t                    commit_wb,
    output logic              [ SESSIONS-1:0] spec_busy,
    output tmb_stat_t                         stat_out
);

  localparam int TEMPLATES = 1 << TPL_ID_W;

  // Readies
  // The request channel waits for the reset sweep of the session copies.
  // The field and decision channels meet no session table and take their
  // first transfer in the second cycle after reset.
  logic tables_ready;
  logic fld_ready_q;
  logic dec_ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fld_ready_q <= 1'b0;
      dec_ready_q <= 1'b0;
    end else begin
      fld_ready_q <= 1'b1;
      dec_ready_q <= 1'b1;
    end
  end

  assign ord_req_tready = tables_ready;
  assign ord_fld_tready = fld_ready_q;
  assign ord_dec_tready = dec_ready_q;

  // ===========================================================================
  // Internal nets
  // ===========================================================================

  logic                                                 adm_rd;
  logic           [  TPL_ID_W-1:0]                      adm_addr;
  tmb_spec_desc_t                                       adm_desc;
  tmb_spec_fsum_t                                       adm_fsum;
  logic                                                 bld_rd;
  logic           [TPL_ADDR_W-1:0]                      bld_addr;
  logic           [         255:0]                      bld_data;
  logic           [ TEMPLATES-1:0]                      tpl_valid;
  logic           [  CONTEXTS-1:0]                      ctx_live;
  logic           [  CONTEXTS-1:0][ TPL_ID_W-1:0]       ctx_tpl;

  logic           [ SESSION_W-1:0]                      q_session;
  logic           [   AVAIL_W-1:0]                      q_avail_win;
  logic           [   AVAIL_W-1:0]                      q_avail_ring;
  logic           [  SESSIONS-1:0]                      q_sel;
  logic           [  SESSIONS-1:0]                      q_port_sel;
  logic           [  SESSIONS-1:0]                      q_chg_sel;
  logic                                                 q_is_chg;
  logic                                                 res_add_valid;
  logic           [ SESSION_W-1:0]                      res_add_session;
  logic signed    [           9:0]                      res_add_delta;
  logic                                                 res_rel_valid;
  logic           [ SESSION_W-1:0]                      res_rel_session;
  logic           [     PLD_W-1:0]                      res_rel_len;
  logic                                                 out_valid;
  logic           [ SESSION_W-1:0]                      out_session;
  logic           [     SEQ_W-1:0]                      out_next_seq;
  logic                                                 bind_live;
  logic           [     SEQ_W-1:0]                      bind_seq;
  logic           [     SEQ_W-1:0]                      bind_snd_max;
  logic           [  SESSIONS-1:0]                      ocnt_nz;
  logic           [  CONTEXTS-1:0]                      win_neg;
  logic           [  CONTEXTS-1:0][SESSION_W-1:0]       ctx_session_next;
  logic           [  CONTEXTS-1:0][ SESSIONS-1:0]       ctx_sel_next;

  logic           [  CONTEXTS-1:0]                      ctx_open;
  logic           [  CONTEXTS-1:0][    TAG_W-1:0]       ctx_tag;
  logic           [  CONTEXTS-1:0]                      ctx_started;
  logic           [  CONTEXTS-1:0][    POS_W-1:0]       ctx_pos;
  logic                                                 fld_load_valid;
  logic           [     CTX_W-1:0]                      fld_load_ctx;
  tmb_spec_desc_t                                       fld_load_desc;
  tmb_spec_fsum_t                                       fld_load_fsum;
  logic                                                 fld_load_ts;
  logic           [  CONTEXTS-1:0]                      late_hit;
  logic           [  CONTEXTS-1:0]                      fld_hit;
  logic           [  CONTEXTS-1:0][   FIELDS-1:0]       fld_arrived;
  logic           [  CONTEXTS-1:0][   FIELDS-1:0][63:0] fld_value;
  logic           [  CONTEXTS-1:0]                      byp_store;
  logic           [           2:0]                      byp_index;
  logic           [          63:0]                      byp_value;
  logic           [  CONTEXTS-1:0][         15:0]       delta_acc;
  logic                                                 pend_valid;
  logic           [     CTX_W-1:0]                      pend_ctx;
  logic           [           3:0][         15:0]       pend_words;
  logic           [          15:0]                      pend_old;

  logic                                                 bld_idle;
  logic                                                 bld_last;
  logic                                                 bld_offer;
  logic                                                 bld_first;
  logic                                                 bld_hold;
  logic           [     CTX_W-1:0]                      bld_ctx;
  logic           [  CONTEXTS-1:0]                      bld_sel;
  logic                                                 load_valid;
  logic                                                 load_try;
  tmb_spec_load_t                                       load;
  // The grant is read by the bound properties only
  // verilator lint_off UNUSEDSIGNAL
  logic                                                 grant_valid;
  logic           [     CTX_W-1:0]                      grant_ctx;
  // verilator lint_on UNUSEDSIGNAL
  logic                                                 bind_valid;
  logic           [     CTX_W-1:0]                      bind_ctx;
  logic           [ SESSION_W-1:0]                      bind_session;
  logic           [  SESSIONS-1:0]                      bind_sel;
  logic                                                 cap_end_valid;
  logic           [     CTX_W-1:0]                      cap_end_ctx;

  // ===========================================================================
  // Global configuration
  // ===========================================================================

  // The global registers change only on APB writes, so a local copy one cycle
  // behind takes them off the paths from the host. Fields that no logic reads
  // are removed by synthesis. The builder reads the port instead, because an
  // order takes the configuration in force in its load cycle, and the copy
  // shows it one cycle late.
  tmb_glb_cfg_t                                         glb_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) glb_q <= GLB_CFG_RESET;
    else glb_q <= glb_cfg;
  end

  // ===========================================================================
  // Session copies and per-context session fields
  // ===========================================================================

  logic                                          q_valid;
  tmb_spec_scfg_t                                adm_scfg;
  tmb_spec_mrec_t                                adm_mir;
  tmb_spec_cred_t [ SESSIONS-1:0]                credit;
  logic           [RXM_LANES-1:0][SESSION_W-1:0] rxm_session;
  logic           [RXM_LANES-1:0][    SEQ_W-1:0] rxm_rcv_nxt;
  tmb_spec_hdr_t                                 new_hdr;
  tmb_spec_hdr_t  [ CONTEXTS-1:0]                ctx_hdr;
  logic           [ CONTEXTS-1:0][SESSION_W-1:0] ctx_session;

  always_comb begin
    for (int l = 0; l < RXM_LANES; l++) begin
      rxm_session[l] = rxm_wr[l].session;
      rxm_rcv_nxt[l] = rxm_wr[l].rec.rcv_nxt;
    end
    for (int c = 0; c < CONTEXTS; c++) ctx_session[c] = ctx_tpl[c][TPL_ID_W-1-:SESSION_W];
  end

  tmb_spec_hdr u_hdr (
      .clk              (clk),
      .rst_n            (rst_n),
      .ready            (tables_ready),
      .scfg_wr_valid    (scfg_wr_valid),
      .scfg_wr_session  (scfg_wr.session),
      .scfg_wr_data     (spec_scfg(scfg_wr.rec)),
      .mirror_wr_valid  (mirror_wr_valid),
      .mirror_wr_session(mirror_wr.session),
      .mirror_wr_data   (spec_mir(mirror_wr.rec)),
      .rxm_wr_valid     (rxm_wr_valid),
      .rxm_wr_session   (rxm_session),
      .rxm_wr_rcv_nxt   (rxm_rcv_nxt),
      .rd_valid         (q_valid),
      .rd_session       (q_session),
      .rd_scfg          (adm_scfg),
      .rd_mrec          (adm_mir),
      .credit           (credit),
      .bind_session     (bind_session),
      .bind_sel         (bind_sel),
      .bind_snd_max     (bind_snd_max),
      .ctx_live         (ctx_live),
      .ctx_session      (ctx_session),
      .new_hdr          (new_hdr),
      .ctx_hdr          (ctx_hdr)
  );

  // ===========================================================================
  // Template store
  // ===========================================================================

  tmb_spec_tpl #(
      .CFG(CFG)
  ) u_tpl (
      .clk          (clk),
      .rst_n        (rst_n),
      .tpl_req_valid(tpl_req_valid),
      .tpl_req      (tpl_req),
      .tpl_rsp_valid(tpl_rsp_valid),
      .tpl_rsp      (tpl_rsp),
      .adm_rd       (adm_rd),
      .adm_addr     (adm_addr),
      .adm_desc     (adm_desc),
      .adm_fsum     (adm_fsum),
      .bld_rd       (bld_rd),
      .bld_addr     (bld_addr),
      .bld_data     (bld_data),
      .tpl_valid    (tpl_valid),
      .ctx_live     (ctx_live),
      .ctx_tpl      (ctx_tpl)
  );

  // ===========================================================================
  // Session tables
  // ===========================================================================

  tmb_spec_sess #(
      .CFG(CFG)
  ) u_sess (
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
      .bind_sel        (bind_sel),
      .bind_live       (bind_live),
      .bind_snd_max    (bind_snd_max),
      .bind_seq        (bind_seq),
      .ocnt_nz         (ocnt_nz),
      .ctx_session_next(ctx_session_next),
      .ctx_sel_next    (ctx_sel_next),
      .ctx_win_neg     (win_neg)
  );

  // ===========================================================================
  // Contexts
  // ===========================================================================

  tmb_spec_ctx #(
      .CFG  (CFG),
      .req_t(req_t),
      .dec_t(dec_t),
      .sts_t(sts_t)
  ) u_ctx (
      .clk               (clk),
      .rst_n             (rst_n),
      .ord_req_tvalid    (ord_req_tvalid && ord_req_tready),
      .ord_req_tdata     (ord_req_tdata),
      .ord_dec_tvalid    (ord_dec_tvalid && ord_dec_tready),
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
      .bld_sel           (bld_sel),
      .bld_pcp           (spec_desc.prio.pcp),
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

  // ===========================================================================
  // Late fields
  // ===========================================================================

  tmb_spec_fld #(
      .CFG  (CFG),
      .fld_t(fld_t)
  ) u_fld (
      .clk           (clk),
      .rst_n         (rst_n),
      .ord_fld_tvalid(ord_fld_tvalid && ord_fld_tready),
      .ord_fld_tdata (ord_fld_tdata),
      .ctx_open      (ctx_open),
      .ctx_tag       (ctx_tag),
      .ctx_started   (ctx_started),
      .ctx_pos       (ctx_pos),
      .load_valid    (fld_load_valid),
      .load_ctx      (fld_load_ctx),
      .load_desc     (fld_load_desc),
      .load_fsum     (fld_load_fsum),
      .load_ts       (fld_load_ts),
      .late_hit      (late_hit),
      .fld_hit       (fld_hit),
      .fld_arrived   (fld_arrived),
      .fld_value     (fld_value),
      .byp_store     (byp_store),
      .byp_index     (byp_index),
      .byp_value     (byp_value),
      .delta_acc     (delta_acc),
      .pend_valid    (pend_valid),
      .pend_ctx      (pend_ctx),
      .pend_words    (pend_words),
      .pend_old      (pend_old)
  );

  // ===========================================================================
  // Frame builder
  // ===========================================================================

  tmb_spec_build #(
      .CFG   (CFG),
      .cap_t (cap_t),
      .beat_t(beat_t)
  ) u_build (
      .clk          (clk),
      .rst_n        (rst_n),
      .glb_now      (glb_cfg),
      .ts_now       (ts_now),
      .state_idle   (bld_idle),
      .state_last   (bld_last),
      .state_offer  (bld_offer),
      .state_first  (bld_first),
      .offer_hold   (bld_hold),
      .frame_ctx    (bld_ctx),
      .frame_sel    (bld_sel),
      .load_valid   (load_valid),
      .load_try     (load_try),
      .load         (load),
      .abort        (spec_abort.select),
      .spec_valid   (spec_valid),
      .spec_ready   (spec_ready),
      .spec_desc    (spec_desc),
      .spec_beat    (spec_beat),
      .spec_patch   (spec_patch),
      .bind_valid   (bind_valid),
      .bind_ctx     (bind_ctx),
      .bind_session (bind_session),
      .bind_sel     (bind_sel),
      .bind_seq     (bind_seq),
      .cap_end_valid(cap_end_valid),
      .cap_end_ctx  (cap_end_ctx),
      .port_valid   (ord_fld_tvalid && ord_fld_tready),
      .port_tag     (ord_fld_tdata.tag),
      .port_index   (ord_fld_tdata.index),
      .port_value   (ord_fld_tdata.value),
      .fld_arrived  (fld_arrived),
      .fld_value    (fld_value),
      .byp_store    (byp_store),
      .byp_index    (byp_index),
      .byp_value    (byp_value),
      .delta_acc    (delta_acc),
      .pend_valid   (pend_valid),
      .pend_ctx     (pend_ctx),
      .pend_words   (pend_words),
      .pend_old     (pend_old),
      .bld_rd       (bld_rd),
      .bld_addr     (bld_addr),
      .bld_data     (bld_data),
      .cap_valid    (cap_valid),
      .cap          (cap)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !ord_req_tready && !ord_fld_tready && !ord_dec_tready)
  else $error("tmb_spec_tx: order channel ready in reset");

  a_one_beat_per_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
                   spec_valid && spec_beat.first && spec_ready |=> !spec_beat.first || !spec_valid)
  else $error("tmb_spec_tx: two first beats in a row");

  // Flop model of the three session copies, written from the broadcasts as
  // the copies are, for the header check and the bound context properties
  tmb_spec_scfg_t [SESSIONS-1:0]            sess_cfg;
  tmb_spec_mir_t  [SESSIONS-1:0]            mirror;
  logic           [SESSIONS-1:0][SEQ_W-1:0] rcv_nxt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < SESSIONS; e++) begin
        sess_cfg[e] <= SPEC_SCFG_RESET;
        mirror[e]   <= '0;
        rcv_nxt[e]  <= '0;
      end
    end else begin
      if (scfg_wr_valid) sess_cfg[scfg_wr.session] <= spec_scfg(scfg_wr.rec);
      if (mirror_wr_valid) mirror[mirror_wr.session] <= spec_mir(mirror_wr.rec);
      for (int l = 0; l < RXM_LANES; l++) begin
        if (rxm_wr_valid[l]) rcv_nxt[rxm_session[l]] <= rxm_rcv_nxt[l];
      end
    end
  end

  // Every live context holds its session's fields as the copies do
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_hdr_check
    a_hdr_copy :
    assert property (@(posedge clk) disable iff (!rst_n)
                     ctx_live[c] |->
                     ctx_hdr[c].peer_mac == sess_cfg[ctx_session[c]].peer_mac &&
                     ctx_hdr[c].peer_ip == sess_cfg[ctx_session[c]].peer_ip &&
                     ctx_hdr[c].peer_port == sess_cfg[ctx_session[c]].peer_port &&
                     ctx_hdr[c].tag_mode == sess_cfg[ctx_session[c]].tag_mode &&
                     ctx_hdr[c].vid == sess_cfg[ctx_session[c]].vid &&
                     ctx_hdr[c].svid == sess_cfg[ctx_session[c]].svid &&
                     ctx_hdr[c].est == mirror[ctx_session[c]].est &&
                     ctx_hdr[c].local_port == mirror[ctx_session[c]].local_port &&
                     ctx_hdr[c].ts_recent == mirror[ctx_session[c]].ts_recent &&
                     ctx_hdr[c].ts_offset == mirror[ctx_session[c]].ts_offset &&
                     ctx_hdr[c].rcv_nxt == rcv_nxt[ctx_session[c]])
    else $error("tmb_spec_tx: session fields of a context differ from the session copy");
  end

  // The credit copy follows the mirror
  tmb_spec_cred_t [SESSIONS-1:0] credit_model;

  always_comb begin
    for (int s = 0; s < SESSIONS; s++) credit_model[s] = spec_cred(mirror[s]);
  end

  a_credit_copy :
  assert property (@(posedge clk) disable iff (!rst_n) credit == credit_model)
  else $error("tmb_spec_tx: credit copy differs from the mirror");

  a_cap_payload_only :
  assert property (@(posedge clk) disable iff (!rst_n) cap_valid |-> cap.keep != '0)
  else $error("tmb_spec_tx: capture beat without payload");
`endif

endmodule
