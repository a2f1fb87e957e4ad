// =============================================================================
// tmb_spec_adm.sv : order admission and change of template
// =============================================================================

module tmb_spec_adm
  import tmb_pkg::*;
  import tmb_spec_pkg::*;
#(
    parameter tmb_cfg_t CFG = TMB_CFG,
    parameter type req_t = tmb_ord_req_t,
    localparam int TEMPLATES = 1 << TPL_ID_W
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    // Request port
    input  logic                                          ord_req_tvalid,
    input  req_t                                          ord_req_tdata,
    // Configuration and state, shared structs carry fields for other units
    // verilator lint_off UNUSEDSIGNAL
    input  tmb_glb_cfg_t                                  glb_cfg,
    input  tmb_spec_mrec_t                                adm_mir,
    // verilator lint_on UNUSEDSIGNAL
    input  logic           [          7:0]                pause_prio,
    // Template store
    output logic                                          adm_rd,
    output logic           [ TPL_ID_W-1:0]                adm_addr,
    input  tmb_spec_desc_t                                adm_desc,
    input  tmb_spec_fsum_t                                adm_fsum,
    input  logic           [TEMPLATES-1:0]                tpl_valid,
    // Session tables
    output logic                                          q_valid,
    output logic           [SESSION_W-1:0]                q_session,
    output logic           [ SESSIONS-1:0]                q_sel,
    output logic           [ SESSIONS-1:0]                q_port_sel,
    output logic           [ SESSIONS-1:0]                q_chg_sel,
    output logic                                          q_is_chg,
    input  logic           [  AVAIL_W-1:0]                q_avail_win,
    input  logic           [  AVAIL_W-1:0]                q_avail_ring,
    output logic                                          res_add_valid,
    output logic           [SESSION_W-1:0]                res_add_session,
    output logic signed    [          9:0]                res_add_delta,
    // Contexts
    input  logic           [ CONTEXTS-1:0]                ctx_live,
    input  logic           [ CONTEXTS-1:0]                ctx_queued,
    input  logic           [ CONTEXTS-1:0]                ctx_aborted,
    input  logic           [ CONTEXTS-1:0][    TAG_W-1:0] ctx_tag,
    input  logic           [ CONTEXTS-1:0][SESSION_W-1:0] ctx_session,
    input  logic           [ CONTEXTS-1:0][    URG_W-1:0] ctx_urgency,
    input  logic           [ CONTEXTS-1:0]                ctx_ts,
    input  logic           [ CONTEXTS-1:0]                ctx_est,
    input  logic           [ CONTEXTS-1:0][    PLD_W-1:0] ctx_plen,
    input  logic           [ CONTEXTS-1:0]                chg_pend,
    input  logic           [ CONTEXTS-1:0]                chg_busy,
    input  logic           [ CONTEXTS-1:0][    TPL_W-1:0] chg_tpl,
    input  logic                                          chg_now,
    input  logic           [    CTX_W-1:0]                chg_now_ctx,
    input  logic           [    TPL_W-1:0]                chg_now_tpl,
    input  logic           [SESSION_W-1:0]                chg_now_session,
    input  logic                                          cm_room,
    // Change of template in flight
    output logic                                          chg_go,
    output logic                                          chg_now_go,
    output logic           [    CTX_W-1:0]                chg_ctx,
    // Answer in cycle 1
    output logic                                          a1_req,
    output req_t                                          a1,
    output tmb_adm_code_e                                 a1_code,
    output logic                                          a1_accept,
    output logic           [    CTX_W-1:0]                a1_alloc,
    output logic                                          a1_fill,
    output logic                                          a1_chg,
    output logic           [    CTX_W-1:0]                a1_ctx,
    output logic                                          a1_chg_ok,
    output logic                                          a1_chg_fail,
    // Field unit
    output logic                                          fld_load_valid,
    output logic           [    CTX_W-1:0]                fld_load_ctx,
    output tmb_spec_desc_t                                fld_load_desc,
    output tmb_spec_fsum_t                                fld_load_fsum,
    output logic                                          fld_load_ts
);

  // ===========================================================================
  // Cycle 0: addresses from the port
  // ===========================================================================

  logic                port_req;
  logic [SESSIONS-1:0] a1_port_sel_q;
  logic [SESSIONS-1:0] a1_chg_sel_q;
  logic                a1_sel_chg_q;
  logic [SESSIONS-1:0] port_sel;
  logic [SESSIONS-1:0] chg_sel_dec;

  assign port_req = ord_req_tvalid;

  logic [    TPL_W-1:0] chg_tpl_sel;
  logic [SESSION_W-1:0] chg_session;
  logic [ CONTEXTS-1:0] chg_wait;
  logic                 chg_any_wait;
  logic                 chg_sel;

  // A change from the decision port goes at once when no request or waiting
  // change needs the cycle, so the fields that follow it meet the new field
  // map. A change that waited goes in the next cycle and takes it from a
  // request, which bounds the wait to one cycle. At most one change waits,
  // because one arrives per cycle and a waiting one always goes.
  always_comb begin
    chg_wait    = chg_pend & ctx_queued & ~ctx_aborted;
    chg_go      = chg_now && !port_req;
    chg_ctx     = chg_now_ctx;
    chg_tpl_sel = chg_now_tpl;
    chg_session = chg_now_session;
    for (int c = CONTEXTS - 1; c >= 0; c--) begin
      if (chg_wait[c]) begin
        chg_go      = 1'b1;
        chg_ctx     = CTX_W'(unsigned'(c));
        chg_tpl_sel = chg_tpl[c];
        chg_session = ctx_session[c];
      end
    end
    chg_any_wait = |chg_wait;
    chg_now_go   = chg_now && !port_req && !chg_any_wait;
  end

  // The address select leaves the decision port out. Without a request or a
  // waiting change it takes the change side, which is read only when the
  // change goes. The session of a change on the port is an AND-OR over the
  // open contexts by their tag compare, so the port meets no encoder.
  assign chg_sel = chg_any_wait || !port_req;
  // The descriptor RAM is read in every cycle, so the request valid meets
  // no RAM enable
  assign adm_rd = 1'b1;
  assign adm_addr = chg_sel ? {chg_session, chg_tpl_sel} : {ord_req_tdata.session, ord_req_tdata.tpl};

  // The session copies are read for the request only. A change takes its
  // ESTABLISHED flag from the header copy of its context, so the decision
  // port never reaches a read address.
  assign q_valid = port_req;
  assign q_session = ord_req_tdata.session;

  // The credit query is answered in cycle 1 by the session of a1, held
  // decoded, so the request port meets only the decode. The session of a
  // change comes from the context registers. Both decodes are registered in
  // every cycle and the select of cycle 1 picks one, so the request valid
  // meets none of the 64 flops of either.
  always_comb begin
    port_sel = '0;
    port_sel[ord_req_tdata.session] = 1'b1;
    chg_sel_dec = '0;
    chg_sel_dec[ctx_session[chg_ctx]] = 1'b1;
  end

  assign q_sel      = a1_sel_chg_q ? a1_chg_sel_q : a1_port_sel_q;
  assign q_port_sel = a1_port_sel_q;
  assign q_chg_sel  = a1_chg_sel_q;
  assign q_is_chg   = a1_sel_chg_q;

  // ===========================================================================
  // Cycle 1: checks
  // ===========================================================================

  localparam int LIM_W = AVAIL_W + 3;

  logic                        b1_valid_q;
  logic        [SESSION_W-1:0] b1_session_q;
  logic signed [          9:0] b1_delta_q;
  logic                        b2_valid_q;
  logic        [SESSION_W-1:0] b2_session_q;
  logic signed [          9:0] b2_delta_q;
  logic                        b3_valid_q;
  logic        [SESSION_W-1:0] b3_session_q;
  logic signed [          9:0] b3_delta_q;

  logic                        a1_est;
  logic                        a1_tpl_ok;
  logic                        a1_tag_busy;
  logic                        a1_no_ctx;
  logic                        a1_paused;
  logic signed [          9:0] a1_delta;
  logic signed [    LIM_W-1:0] a1_win_lim;
  logic signed [    LIM_W-1:0] a1_ring_lim;
  logic signed [    LIM_W-1:0] a1_recent;
  logic                        a1_win_ok;
  logic                        a1_ring_ok;
  logic        [ CONTEXTS-1:0] free_mask;

  always_comb begin
    a1_est      = a1_chg ? ctx_est[a1_ctx] : adm_mir.est;
    a1_tpl_ok   = tpl_valid[{a1.session, a1.tpl}];
    a1_paused   = is_paused(a1.urgency, glb_cfg.urgency, pause_prio);
    a1_tag_busy = 1'b0;
    free_mask   = '0;
    a1_alloc    = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (ctx_live[c] && (ctx_tag[c] == a1.tag)) a1_tag_busy = 1'b1;
      free_mask[c] = !ctx_live[c];
    end
    for (int c = CONTEXTS - 1; c >= 0; c--) begin
      if (free_mask[c]) a1_alloc = CTX_W'(unsigned'(c));
    end
    a1_no_ctx = !(|free_mask) || !cm_room;

    // The limits take the three admissions not yet in the table and the old
    // length of a change from registers, so the descriptor RAM output meets
    // only the compare
    a1_delta  = signed'(10'(adm_desc.plen));
    if (a1_chg) a1_delta = a1_delta - signed'(10'(ctx_plen[a1_ctx]));
    a1_recent = a1_chg ? signed'(LIM_W'(ctx_plen[a1_ctx])) : LIM_W'(0);
    if (b1_valid_q && (b1_session_q == a1.session)) a1_recent = a1_recent - LIM_W'(b1_delta_q);
    if (b2_valid_q && (b2_session_q == a1.session)) a1_recent = a1_recent - LIM_W'(b2_delta_q);
    if (b3_valid_q && (b3_session_q == a1.session)) a1_recent = a1_recent - LIM_W'(b3_delta_q);
    a1_win_lim  = $signed(LIM_W'(q_avail_win)) + a1_recent;
    a1_ring_lim = $signed(LIM_W'(q_avail_ring)) + a1_recent;
    a1_win_ok   = ($signed(LIM_W'(adm_desc.plen)) <= a1_win_lim);
    a1_ring_ok  = ($signed(LIM_W'(adm_desc.plen)) <= a1_ring_lim);

    if (a1_chg) a1_code = ADM_CHANGE;
    else if (!a1_est) a1_code = ADM_NOT_EST;
    else if (!a1_tpl_ok) a1_code = ADM_TEMPLATE;
    else if (a1_tag_busy) a1_code = ADM_TAG_BUSY;
    else if (a1_no_ctx) a1_code = ADM_NO_CONTEXT;
    else if (!a1_win_ok) a1_code = ADM_WINDOW;
    else if (!a1_ring_ok) a1_code = ADM_RING;
    else if (a1_paused) a1_code = ADM_PAUSED;
    else a1_code = ADM_ACCEPTED;

    a1_accept = a1_req && (a1_code == ADM_ACCEPTED);
    a1_chg_ok   = a1_chg && ctx_queued[a1_ctx] && !ctx_aborted[a1_ctx] && a1_est && a1_tpl_ok &&
                  a1_win_ok && a1_ring_ok && !a1_paused;
    a1_chg_fail = a1_chg && ctx_queued[a1_ctx] && !ctx_aborted[a1_ctx] && !a1_chg_ok;
  end

  assign res_add_valid   = a1_accept || a1_chg_ok;
  assign res_add_session = a1.session;
  assign res_add_delta   = a1_delta;

  // The free context takes the request's data and field map whatever the
  // checks give, and a change its new map, so neither enable waits for the
  // descriptor RAM. A refused request leaves the context free, and a change
  // that fails aborts its order in this cycle.
  assign a1_fill         = a1_req && !a1_chg && (|free_mask);
  assign fld_load_valid  = a1_fill || (a1_chg && ctx_queued[a1_ctx] && !ctx_aborted[a1_ctx]);
  assign fld_load_ctx    = a1_chg ? a1_ctx : a1_alloc;
  assign fld_load_desc   = adm_desc;
  assign fld_load_fsum   = adm_fsum;
  assign fld_load_ts     = a1_chg ? ctx_ts[a1_ctx] : adm_mir.ts_ok;

  // ===========================================================================
  // Pipeline registers
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a1_req        <= 1'b0;
      a1_chg        <= 1'b0;
      a1_ctx        <= '0;
      a1            <= '0;
      a1_port_sel_q <= '0;
      a1_chg_sel_q  <= '0;
      a1_sel_chg_q  <= 1'b0;
      b1_valid_q    <= 1'b0;
      b1_session_q  <= '0;
      b1_delta_q    <= '0;
      b2_valid_q    <= 1'b0;
      b2_session_q  <= '0;
      b2_delta_q    <= '0;
      b3_valid_q    <= 1'b0;
      b3_session_q  <= '0;
      b3_delta_q    <= '0;
    end else begin
      a1_req <= port_req;
      a1_chg <= chg_go;
      a1_ctx <= chg_ctx;
      a1_port_sel_q <= port_sel;
      a1_chg_sel_q <= chg_sel_dec;
      a1_sel_chg_q <= chg_go;
      // A request refused for a change keeps its tag for the answer. The
      // request valid is the last select.
      if (chg_any_wait) begin
        a1.tag     <= port_req ? ord_req_tdata.tag : ctx_tag[chg_ctx];
        a1.session <= ctx_session[chg_ctx];
        a1.tpl     <= chg_tpl_sel;
        a1.urgency <= ctx_urgency[chg_ctx];
      end else if (port_req) begin
        a1 <= ord_req_tdata;
      end else if (chg_now) begin
        a1.tag     <= ctx_tag[chg_ctx];
        a1.session <= ctx_session[chg_ctx];
        a1.tpl     <= chg_tpl_sel;
        a1.urgency <= ctx_urgency[chg_ctx];
      end
      b1_valid_q   <= res_add_valid;
      b1_session_q <= a1.session;
      b1_delta_q   <= a1_delta;
      b2_valid_q   <= b1_valid_q;
      b2_session_q <= b1_session_q;
      b2_delta_q   <= b1_delta_q;
      b3_valid_q   <= b2_valid_q;
      b3_session_q <= b2_session_q;
      b3_delta_q   <= b2_delta_q;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    if (CFG.sessions != unsigned'(SESSIONS))
      $error("tmb_spec_adm: session count differs from the package");
  end

  a_change_refuses :
  assert property (@(posedge clk) disable iff (!rst_n) a1_req && a1_chg |-> !a1_accept)
  else $error("tmb_spec_adm: request admitted beside a change of template");

  // A pend bit of a live context stays set for two cycles in a row only
  // after a second change. It is checked on the pend bits, not on chg_wait,
  // so a bit left set on an offered or started context is caught too.
  logic [CONTEXTS-1:0] chg_renew;
  logic [CONTEXTS-1:0] chg_left_q;

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      chg_renew[c] = chg_now && !chg_now_go && (chg_now_ctx == CTX_W'(unsigned'(c)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chg_left_q <= '0;
    else chg_left_q <= chg_pend & ~ctx_aborted & ~chg_renew;
  end

  a_change_waits_once :
  assert property (@(posedge clk) disable iff (!rst_n) (chg_pend & ~ctx_aborted & chg_left_q) == '0)
  else $error("tmb_spec_adm: change of template waits two cycles");

  a_change_one_waits :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(chg_wait))
  else $error("tmb_spec_adm: two changes of template wait");

  a_change_session :
  assert property (@(posedge clk) disable iff (!rst_n) chg_now |-> chg_now_session == ctx_session[chg_now_ctx])
  else $error("tmb_spec_adm: session of a change differs from its context");

  a_query_session :
  assert property (@(posedge clk) disable iff (!rst_n) a1_req || a1_chg |-> q_sel[a1.session])
  else $error("tmb_spec_adm: credit query for a session other than the order's");

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) a1_accept |-> !ctx_live[a1_alloc])
  else $error("tmb_spec_adm: allocation of a live context");

  a_fill_accept :
  assert property (@(posedge clk) disable iff (!rst_n) a1_accept |-> a1_fill)
  else $error("tmb_spec_adm: admission without the data of its context");

  a_chg_one_busy :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(chg_busy))
  else $error("tmb_spec_adm: two changes of template in flight");
`endif

endmodule
