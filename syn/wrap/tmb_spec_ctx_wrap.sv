// =============================================================================
// tmb_spec_ctx_wrap.sv : order contexts with their neighbours for unit timing
// =============================================================================

// The contexts are timed with the credit table, the field port and the
// session copies with the per-context session fields, which they meet through
// paths inside tmb_spec_tx, so those boundaries are timed as in the unit. The
// template store outputs and the builder state are flops here, as in
// tmb_spec_tx, and tmb_spec_ctx forms can_load and the grant from the builder
// state as in the unit. The load enters a flop that stands for the builder's
// state register, so the path from the decision port through spec_abort to
// the load is timed whole. The load data enters flops that stand for the
// builder's frame registers, loaded whenever the builder is free, so the
// path from pause_prio through the pick is timed to a register as in the
// unit. Only the outputs that leave tmb_spec_tx, the registered load data
// and the template address that enters the template store are ports of the
// wrapper.
module tmb_spec_ctx_wrap
  import tmb_pkg::*;
  import tmb_spec_pkg::*;
#(
    localparam int TEMPLATES = 1 << TPL_ID_W
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    // Order channels
    input  logic                                          ord_req_tvalid,
    input  tmb_ord_req_t                                  ord_req_tdata,
    input  logic                                          ord_fld_tvalid,
    input  tmb_ord_fld_t                                  ord_fld_tdata,
    input  logic                                          ord_dec_tvalid,
    input  tmb_ord_dec_t                                  ord_dec_tdata,
    output logic                                          ord_sts_tvalid,
    output tmb_ord_sts_t                                  ord_sts_tdata,
    input  logic            [          7:0]               pause_prio,
    input  tmb_glb_cfg_t                                  glb_cfg,
    // Session copy writes
    input  logic                                          tab_wr_valid,
    input  logic            [SESSION_W-1:0]               tab_wr_session,
    input  tmb_spec_scfg_t                                tab_wr_scfg,
    input  tmb_spec_mir_t                                 tab_wr_mir,
    input  logic            [    SEQ_W-1:0]               tab_wr_rcv_nxt,
    // Template store state
    input  tmb_spec_desc_t                                tpl_desc_in,
    input  tmb_spec_fsum_t                                tpl_fsum_in,
    input  logic                                          tpl_valid_wr,
    input  logic            [ TPL_ID_W-1:0]               tpl_valid_index,
    input  logic                                          tpl_valid_bit,
    output logic                                          adm_rd,
    output logic            [ TPL_ID_W-1:0]               adm_addr,
    output logic            [ CONTEXTS-1:0]               ctx_live,
    output logic            [ CONTEXTS-1:0][TPL_ID_W-1:0] ctx_tpl,
    // Builder state
    input  logic                                          bld_state_wr,
    input  logic                                          bld_free_in,
    input  logic                                          bld_end_in,
    input  logic                                          bld_offer_in,
    input  logic            [    CTX_W-1:0]               bld_ctx_in,
    input  logic            [SESSION_W-1:0]               bld_session_in,
    input  logic                                          bld_bind_in,
    input  logic                                          bld_cap_end_in,
    input  logic                                          spec_ready,
    output logic                                          load_taken,
    output tmb_spec_load_t                                load,
    // Wire control and outcomes
    output logic                                          spec_abort_valid,
    output tmb_spec_abort_t                               spec_abort,
    output logic            [ CONTEXTS-1:0]               spec_commit,
    input  logic                                          spec_done_valid,
    input  tmb_spec_done_t                                spec_done,
    input  logic                                          cap_done_valid,
    input  tmb_cap_done_t                                 cap_done,
    input  tmb_retx_pin_t                                 retx_pin,
    output logic                                          commit_valid,
    input  logic                                          commit_ready,
    output tmb_commit_t                                   commit,
    input  logic                                          commit_wb_valid,
    input  tmb_commit_wb_t                                commit_wb,
    output logic            [ SESSIONS-1:0]               spec_busy,
    output tmb_stat_t                                     stat_out
);

  // ===========================================================================
  // Flops that stand for other submodules
  // ===========================================================================

  tmb_glb_cfg_t                   glb_q;
  tmb_spec_desc_t                 adm_desc_q;
  tmb_spec_fsum_t                 adm_fsum_q;
  logic           [TEMPLATES-1:0] tpl_valid_q;
  logic                           bld_idle_q;
  logic                           bld_last_q;
  logic                           bld_offer_q;
  logic           [    CTX_W-1:0] bld_ctx_q;
  logic           [SESSION_W-1:0] bld_session_q;
  logic                           bld_bind_q;
  logic                           bld_cap_end_q;

  always_ff @(posedge clk) begin
    glb_q      <= glb_cfg;
    adm_desc_q <= tpl_desc_in;
    adm_fsum_q <= tpl_fsum_in;
    if (tpl_valid_wr) tpl_valid_q[tpl_valid_index] <= tpl_valid_bit;
    if (bld_state_wr) begin
      bld_idle_q    <= bld_free_in;
      bld_last_q    <= bld_end_in;
      bld_offer_q   <= bld_offer_in;
      bld_ctx_q     <= bld_ctx_in;
      bld_session_q <= bld_session_in;
      bld_bind_q    <= bld_bind_in;
      bld_cap_end_q <= bld_cap_end_in;
    end
  end

  // The load enters the builder's state register, which stands here, so the
  // decision port is timed through the load to a register
  logic load_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) load_taken <= 1'b0;
    else load_taken <= load_valid;
  end

  tmb_spec_load_t load_next;

  always_ff @(posedge clk) begin
    if (bld_idle_q || bld_last_q) load <= load_next;
  end

  // ===========================================================================
  // Credit table, field port and contexts
  // ===========================================================================

  logic [AVAIL_W-1:0] q_avail_win;
  logic [AVAIL_W-1:0] q_avail_ring;
  logic [SESSIONS-1:0] q_sel;
  logic q_valid;
  logic [SESSION_W-1:0] q_session;
  logic grant_valid;
  logic [CTX_W-1:0] grant_ctx;
  logic res_add_valid;
  logic [SESSION_W-1:0] res_add_session;
  logic signed [9:0] res_add_delta;
  logic res_rel_valid;
  logic [SESSION_W-1:0] res_rel_session;
  logic [PLD_W-1:0] res_rel_len;
  logic out_valid;
  logic [SESSION_W-1:0] out_session;
  logic [SEQ_W-1:0] out_next_seq;
  logic bind_live;
  logic [SEQ_W-1:0] bind_seq;
  logic [SESSIONS-1:0] ocnt_nz;
  logic [SESSIONS-1:0] win_neg;
  logic [CONTEXTS-1:0] ctx_open;
  logic [CONTEXTS-1:0][TAG_W-1:0] ctx_tag;
  logic [CONTEXTS-1:0] ctx_started;
  logic [CONTEXTS-1:0][POS_W-1:0] ctx_pos;
  logic fld_load_valid;
  logic fld_load_chg;
  logic [CTX_W-1:0] fld_load_ctx;
  tmb_spec_desc_t fld_load_desc;
  tmb_spec_fsum_t fld_load_fsum;
  logic fld_load_ts;
  logic [CONTEXTS-1:0] late_hit;
  logic [CONTEXTS-1:0] fld_hit;

  tmb_spec_sess u_sess (
      .clk            (clk),
      .rst_n          (rst_n),
      .credit         (credit),
      .retx_pin       (retx_pin),
      .q_sel          (q_sel),
      .q_avail_win    (q_avail_win),
      .q_avail_ring   (q_avail_ring),
      .res_add_valid  (res_add_valid),
      .res_add_session(res_add_session),
      .res_add_delta  (res_add_delta),
      .res_rel_valid  (res_rel_valid),
      .res_rel_session(res_rel_session),
      .res_rel_len    (res_rel_len),
      .commit_wb_valid(commit_wb_valid),
      .commit_wb      (commit_wb),
      .out_valid      (out_valid),
      .out_session    (out_session),
      .out_next_seq   (out_next_seq),
      .bind_session   (bld_session_q),
      .bind_live      (bind_live),
      .bind_seq       (bind_seq),
      .ocnt_nz        (ocnt_nz),
      .win_neg        (win_neg)
  );

  // The field values and checksum deltas feed only the builder and are left
  // open here
  tmb_spec_fld u_fld (
      .clk           (clk),
      .rst_n         (rst_n),
      .ord_fld_tvalid(ord_fld_tvalid && rst_n),
      .ord_fld_tdata (ord_fld_tdata),
      .ctx_open      (ctx_open),
      .ctx_tag       (ctx_tag),
      .ctx_started   (ctx_started),
      .ctx_pos       (ctx_pos),
      .load_valid    (fld_load_valid),
      .load_chg      (fld_load_chg),
      .load_ctx      (fld_load_ctx),
      .load_desc     (fld_load_desc),
      .load_fsum     (fld_load_fsum),
      .load_ts       (fld_load_ts),
      .late_hit      (late_hit),
      .fld_hit       (fld_hit),
      .fld_arrived   (),
      .fld_value     (),
      .delta_acc     (),
      .pend_valid    (),
      .pend_ctx      (),
      .pend_index    (),
      .pend_value    (),
      .pend_words    (),
      .pend_old      ()
  );

  tmb_spec_hdr_t new_hdr;
  tmb_spec_hdr_t [CONTEXTS-1:0] ctx_hdr;
  logic [CONTEXTS-1:0][SESSION_W-1:0] ctx_session;
  logic tables_ready;
  tmb_spec_scfg_t adm_scfg;
  tmb_spec_mrec_t adm_mir;
  tmb_spec_cred_t [SESSIONS-1:0] credit;

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) ctx_session[c] = ctx_tpl[c][TPL_ID_W-1-:SESSION_W];
  end

  tmb_spec_hdr u_hdr (
      .clk              (clk),
      .rst_n            (rst_n),
      .ready            (tables_ready),
      .scfg_wr_valid    (tab_wr_valid),
      .scfg_wr_session  (tab_wr_session),
      .scfg_wr_data     (tab_wr_scfg),
      .mirror_wr_valid  (tab_wr_valid),
      .mirror_wr_session(tab_wr_session),
      .mirror_wr_data   (tab_wr_mir),
      .rxm_wr_valid     ({1'b0, tab_wr_valid}),
      .rxm_wr_session   ({SESSION_W'(0), tab_wr_session}),
      .rxm_wr_rcv_nxt   ({SEQ_W'(0), tab_wr_rcv_nxt}),
      .rd_valid         (q_valid),
      .rd_session       (q_session),
      .rd_scfg          (adm_scfg),
      .rd_mrec          (adm_mir),
      .credit           (credit),
      .ctx_live         (ctx_live),
      .ctx_session      (ctx_session),
      .new_hdr          (new_hdr),
      .ctx_hdr          (ctx_hdr)
  );

  tmb_spec_ctx u_ctx (
      .clk             (clk),
      .rst_n           (rst_n),
      .ord_req_tvalid  (ord_req_tvalid && tables_ready),
      .ord_req_tdata   (ord_req_tdata),
      .ord_dec_tvalid  (ord_dec_tvalid),
      .ord_dec_tdata   (ord_dec_tdata),
      .ord_sts_tvalid  (ord_sts_tvalid),
      .ord_sts_tdata   (ord_sts_tdata),
      .glb_cfg         (glb_q),
      .new_hdr         (new_hdr),
      .ctx_hdr         (ctx_hdr),
      .adm_scfg        (adm_scfg),
      .adm_mir         (adm_mir),
      .pause_prio      (pause_prio),
      .adm_rd          (adm_rd),
      .adm_addr        (adm_addr),
      .adm_desc        (adm_desc_q),
      .adm_fsum        (adm_fsum_q),
      .tpl_valid       (tpl_valid_q),
      .ctx_live        (ctx_live),
      .ctx_tpl         (ctx_tpl),
      .q_valid         (q_valid),
      .q_session       (q_session),
      .q_sel           (q_sel),
      .q_avail_win     (q_avail_win),
      .q_avail_ring    (q_avail_ring),
      .res_add_valid   (res_add_valid),
      .res_add_session (res_add_session),
      .res_add_delta   (res_add_delta),
      .res_rel_valid   (res_rel_valid),
      .res_rel_session (res_rel_session),
      .res_rel_len     (res_rel_len),
      .out_valid       (out_valid),
      .out_session     (out_session),
      .out_next_seq    (out_next_seq),
      .bind_live       (bind_live),
      .ocnt_nz         (ocnt_nz),
      .win_neg         (win_neg),
      .ctx_open        (ctx_open),
      .ctx_tag         (ctx_tag),
      .ctx_started     (ctx_started),
      .ctx_pos         (ctx_pos),
      .fld_load_valid  (fld_load_valid),
      .fld_load_chg    (fld_load_chg),
      .fld_load_ctx    (fld_load_ctx),
      .fld_load_desc   (fld_load_desc),
      .fld_load_fsum   (fld_load_fsum),
      .fld_load_ts     (fld_load_ts),
      .late_hit        (late_hit),
      .fld_hit         (fld_hit),
      .bld_idle        (bld_idle_q),
      .bld_last        (bld_last_q),
      .bld_offer       (bld_offer_q),
      .bld_ctx         (bld_ctx_q),
      .spec_ready      (spec_ready),
      .load_valid      (load_valid),
      .load            (load_next),
      .grant_valid     (grant_valid),
      .grant_ctx       (grant_ctx),
      .bind_valid      (bld_bind_q),
      .bind_ctx        (bld_ctx_q),
      .bind_seq        (bind_seq),
      .cap_end_valid   (bld_cap_end_q),
      .cap_end_ctx     (bld_ctx_q),
      .spec_abort_valid(spec_abort_valid),
      .spec_abort      (spec_abort),
      .spec_commit     (spec_commit),
      .spec_done_valid (spec_done_valid),
      .spec_done       (spec_done),
      .cap_done_valid  (cap_done_valid),
      .cap_done        (cap_done),
      .commit_valid    (commit_valid),
      .commit_ready    (commit_ready),
      .commit          (commit),
      .spec_busy       (spec_busy),
      .stat_out        (stat_out)
  );

endmodule
