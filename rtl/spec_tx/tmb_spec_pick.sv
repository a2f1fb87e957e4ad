// =============================================================================
// tmb_spec_pick.sv : start order and internal aborts of contexts
// =============================================================================

module tmb_spec_pick
  import tmb_pkg::*;
  import tmb_spec_pkg::*;
#(
    parameter type req_t = tmb_ord_req_t,
    parameter int LOAD_SLICES = 4
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    // Configuration and state, shared structs carry fields for other units
    // verilator lint_off UNUSEDSIGNAL
    input  tmb_glb_cfg_t                                 glb_cfg,
    input  tmb_glb_cfg_t                                 glb_now,
    input  tmb_spec_scfg_t                               adm_scfg,
    input  tmb_spec_mrec_t                               adm_mir,
    input  tmb_spec_hdr_t                                new_hdr,
    input  tmb_spec_hdr_t  [CONTEXTS-1:0]                ctx_hdr,
    // verilator lint_on UNUSEDSIGNAL
    input  logic           [         7:0]                pause_prio,
    input  logic           [CONTEXTS-1:0]                win_neg,
    // Contexts
    input  logic           [CONTEXTS-1:0]                ctx_queued,
    input  logic           [CONTEXTS-1:0]                ctx_offered,
    input  logic           [CONTEXTS-1:0]                ctx_aborted,
    input  logic           [CONTEXTS-1:0][ CONTEXTS-1:0] ctx_older,
    input  logic           [CONTEXTS-1:0][    TAG_W-1:0] ctx_tag,
    input  logic           [CONTEXTS-1:0][SESSION_W-1:0] ctx_session,
    input  logic           [CONTEXTS-1:0][    TPL_W-1:0] ctx_tpl,
    input  logic           [CONTEXTS-1:0][    URG_W-1:0] ctx_urgency,
    input  logic           [CONTEXTS-1:0]                ctx_ts,
    input  logic           [CONTEXTS-1:0]                ctx_spec_en,
    input  logic           [CONTEXTS-1:0]                ctx_commit,
    input  logic           [CONTEXTS-1:0][    AGE_W-1:0] ctx_age,
    input  logic           [CONTEXTS-1:0]                ctx_chg_wait,
    input  tmb_spec_desc_t [CONTEXTS-1:0]                ctx_desc,
    input  logic           [CONTEXTS-1:0]                dec_hit,
    // New order in admission cycle 1
    input  logic                                         a1_accept,
    input  logic                                         a1_fill,
    input  logic           [   CTX_W-1:0]                a1_alloc,
    input  req_t                                         a1,
    input  tmb_spec_desc_t                               adm_desc,
    // Internal aborts
    output logic           [CONTEXTS-1:0]                stale_now,
    output logic           [CONTEXTS-1:0]                closed_now,
    output logic           [CONTEXTS-1:0]                window_now,
    // Builder load
    input  logic                                         can_load,
    output logic           [CONTEXTS-1:0]                window_lost,
    output logic                                         load_valid,
    output logic                                         load_try,
    output tmb_spec_load_t                               load,
    output logic           [CONTEXTS-1:0]                load_oh,
    output logic           [   POS_W-1:0]                load_dec_pos
);

  // ===========================================================================
  // Internal aborts of queued and offered contexts
  // ===========================================================================

  // The window counts as lost only in two cycles in a row. win_neg is the
  // sign of each context's own session, one flop per context.
  logic [CONTEXTS-1:0] win_seen_q;
  logic [CONTEXTS-1:0] waiting;

  // The stale compare is registered one cycle ahead, from the age the
  // context will hold and the configuration that glb_cfg holds in the next
  // cycle, which the port shows now. A context filled in this cycle starts
  // at age 0, which never reaches a bound other than 0.
  logic [CONTEXTS-1:0] stale_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_q <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        logic [AGE_W-1:0] age_next;
        age_next = ctx_age[c];
        if ((ctx_queued[c] || ctx_offered[c]) && (ctx_age[c] != '1)) age_next = ctx_age[c] + 1'b1;
        stale_q[c] <= !(a1_fill && (a1_alloc == CTX_W'(unsigned'(c)))) &&
                      (glb_now.stale_cycles != '0) && (age_next >= AGE_W'(glb_now.stale_cycles));
      end
    end
  end

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      waiting[c] = ctx_queued[c] || ctx_offered[c];
      stale_now[c] = waiting[c] && stale_q[c];
      closed_now[c] = waiting[c] && !ctx_hdr[c].est;
      window_now[c] = ctx_offered[c] && win_neg[c] && win_seen_q[c];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_seen_q <= '0;
    end else begin
      win_seen_q <= waiting & win_neg;
    end
  end

  // ===========================================================================
  // Start order: request order in a session, oldest eligible overall
  // ===========================================================================

  // The pick is formed from registers only, the pause from pause_q of the
  // context unit, and is registered for the load select of the next cycle.
  logic [CONTEXTS-1:0][         7:0] prio_oh;
  logic [CONTEXTS-1:0][CONTEXTS-1:0] ready_older;
  logic [CONTEXTS-1:0]               paused;
  logic [CONTEXTS-1:0]               ready;
  logic [CONTEXTS-1:0]               elig;
  logic [CONTEXTS-1:0]               pick_oh;
  logic [CONTEXTS-1:0]               win_now;
  logic                              pick_any;
  logic [   CTX_W-1:0]               pick_ctx;
  logic                              new_elig;
  logic                              new_try;
  logic                              pick_window;
  logic                              pick_dec;
  logic                              load_old;
  logic                              load_new;

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      logic older_same;
      older_same = 1'b0;
      for (int d = 0; d < CONTEXTS; d++) begin
        if (ctx_queued[d] && ctx_older[d][c] && (ctx_session[d] == ctx_session[c])) begin
          older_same = 1'b1;
        end
      end
      prio_oh[c] = 8'd1 << glb_cfg.urgency[ctx_urgency[c]].pcp;
      win_now[c] = win_neg[c];
      ready[c] = ctx_queued[c] && !older_same && !ctx_aborted[c] && !ctx_chg_wait[c] &&
                 !stale_now[c] && !closed_now[c] && (ctx_spec_en[c] || ctx_commit[c]);
    end

    for (int c = 0; c < CONTEXTS; c++) begin
      for (int d = 0; d < CONTEXTS; d++) ready_older[c][d] = ready[d] && ctx_older[d][c];
    end

    for (int c = 0; c < CONTEXTS; c++) begin
      paused[c] = |(pause_prio & prio_oh[c]);
      elig[c]   = ready[c] && !paused[c];
    end

    // Context c is beaten by an older ready context whose class is not paused
    for (int c = 0; c < CONTEXTS; c++) begin
      pick_oh[c] = elig[c] && !(|(ready_older[c] & ~paused));
    end

    pick_any = |elig;
    pick_ctx = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (pick_oh[c]) pick_ctx = pick_ctx | CTX_W'(unsigned'(c));
    end
    pick_window = |(pick_oh & win_now);
    window_lost = pick_oh & win_now & win_seen_q;

    new_try = a1_fill && adm_scfg.spec_en;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (ctx_queued[c] && (ctx_session[c] == a1.session)) new_try = 1'b0;
    end
    new_elig = new_try && a1_accept;
  end

  // ===========================================================================
  // Registered select
  // ===========================================================================

  // The select of the next cycle is this cycle's pick, or the order accepted
  // now when nothing is picked, so an order admitted behind a frame is
  // selected in its first queued cycle. Bit CONTEXTS selects the order in
  // admission cycle 1. One copy serves each slice of the load bundle. Odd
  // copies hold the inverted select, because synthesis merges flops that
  // share their input.
  localparam int SRC = CONTEXTS + 1;
  localparam logic [SRC-1:0] SEL_NEW = SRC'(1) << CONTEXTS;

  logic [        SRC-1:0]          sel_next;
  logic [LOAD_SLICES-1:0][SRC-1:0] sel_q;
  logic [LOAD_SLICES-1:0][SRC-1:0] sel;

  always_comb begin
    if (pick_any) sel_next = {1'b0, pick_oh};
    else if (new_elig) sel_next = {1'b0, CONTEXTS'(1'b1) << a1_alloc};
    else sel_next = SEL_NEW;
    for (int k = 0; k < LOAD_SLICES; k++) sel[k] = (k % 2 == 1) ? ~sel_q[k] : sel_q[k];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < LOAD_SLICES; k++) sel_q[k] <= (k % 2 == 1) ? ~SEL_NEW : SEL_NEW;
    end else begin
      for (int k = 0; k < LOAD_SLICES; k++) sel_q[k] <= (k % 2 == 1) ? ~sel_next : sel_next;
    end
  end

  // A pick that changed since the last cycle holds the offer for one cycle.
  // A decision for the selected context holds it too, and the port meets
  // only this gate against a select copy.
  always_comb begin
    pick_dec = |(sel[0][CONTEXTS-1:0] & dec_hit);
    load_old = can_load && pick_any && (sel[0] == {1'b0, pick_oh}) && !pick_window && !pick_dec;
    load_new = can_load && !pick_any && sel[0][CONTEXTS] && new_elig;
  end

  assign load_valid = load_old || load_new;

  // The same offer without the accept of the order in cycle 1, for the
  // registers that may take a load whose order is refused
  assign load_try   = load_old || (can_load && !pick_any && sel[0][CONTEXTS] && new_try);

  // ===========================================================================
  // Load sources
  // ===========================================================================

  // Each source, with its decision deadline, is formed before the select, so
  // the pick meets only the AND-OR
  tmb_spec_load_t [CONTEXTS-1:0] ctx_load;
  logic [CONTEXTS-1:0][POS_W-1:0] ctx_dec_pos;
  tmb_spec_load_t new_load;
  logic [POS_W-1:0] new_dec_pos;

  function automatic logic [POS_W-1:0] dec_pos(input logic ts, input logic [PLD_W-1:0] plen,
                                               input tmb_tag_mode_e tag_mode);
    logic [8:0] frame_len;
    frame_len = 9'(tmb_hdr_pkg::hdr_bytes(ts)) + 9'(plen);
    if (frame_len < 9'(unsigned'(MIN_LEN))) frame_len = 9'(unsigned'(MIN_LEN));
    case (tag_mode)
      TAG_CTAG: frame_len = frame_len + 9'd4;
      TAG_STAG: frame_len = frame_len + 9'd8;
      default:  ;
    endcase
    return POS_W'(2) + POS_W'(frame_len >> 3);
  endfunction

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      ctx_load[c].ctx     = CTX_W'(unsigned'(c));
      ctx_load[c].tag     = ctx_tag[c];
      ctx_load[c].session = ctx_session[c];
      ctx_load[c].tpl     = ctx_tpl[c];
      ctx_load[c].urgency = ctx_urgency[c];
      ctx_load[c].ts      = ctx_ts[c];
      ctx_load[c].desc    = ctx_desc[c];
      ctx_load[c].geom    = spec_geom(ctx_ts[c], ctx_desc[c].plen, ctx_desc[c].comp_off);
      ctx_load[c].hdr     = ctx_hdr[c];
      ctx_dec_pos[c]      = dec_pos(ctx_ts[c], ctx_desc[c].plen, ctx_hdr[c].tag_mode);
    end
    new_load.ctx     = a1_alloc;
    new_load.tag     = a1.tag;
    new_load.session = a1.session;
    new_load.tpl     = a1.tpl;
    new_load.urgency = a1.urgency;
    new_load.ts      = adm_mir.ts_ok;
    new_load.desc    = adm_desc;
    new_load.geom    = spec_geom(adm_mir.ts_ok, adm_desc.plen, adm_desc.comp_off);
    new_load.hdr     = new_hdr;
    new_dec_pos      = dec_pos(adm_mir.ts_ok, adm_desc.plen, new_hdr.tag_mode);
  end

  // The sources are chosen by the registered select alone, one flat AND-OR
  // of the five sources per slice of the bundle, each slice with its own
  // select copy.
  localparam int LOAD_W = $bits(tmb_spec_load_t);
  localparam int SLICE_W = (LOAD_W + LOAD_SLICES - 1) / LOAD_SLICES;

  logic [CONTEXTS-1:0][LOAD_W-1:0] ctx_bits;
  logic [  LOAD_W-1:0]             new_bits;
  logic [  LOAD_W-1:0]             load_bits;

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) ctx_bits[c] = ctx_load[c];
    new_bits = new_load;
    for (int b = 0; b < LOAD_W; b++) begin
      load_bits[b] = new_bits[b] & sel[b/SLICE_W][CONTEXTS];
      for (int c = 0; c < CONTEXTS; c++) begin
        load_bits[b] = load_bits[b] | (ctx_bits[c][b] & sel[b/SLICE_W][c]);
      end
    end
  end

  assign load = tmb_spec_load_t'(load_bits);

  always_comb begin
    load_dec_pos = new_dec_pos & {POS_W{sel[0][CONTEXTS]}};
    load_oh      = sel[0][CONTEXTS] ? CONTEXTS'(1'b1) << a1_alloc : sel[0][CONTEXTS-1:0];
    for (int c = 0; c < CONTEXTS; c++) begin
      load_dec_pos = load_dec_pos | (ctx_dec_pos[c] & {POS_W{sel[0][c]}});
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_load_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
                   load_old |-> ctx_queued[pick_ctx] && !ctx_aborted[pick_ctx])
  else $error("tmb_spec_pick: offer of a context that is not queued");

  a_pick_one :
  assert property (@(posedge clk) disable iff (!rst_n) pick_any |-> $onehot(pick_oh))
  else $error("tmb_spec_pick: pick not exactly one context");

  a_pick_any :
  assert property (@(posedge clk) disable iff (!rst_n) (elig != '0) |-> pick_any)
  else $error("tmb_spec_pick: eligible contexts without a pick");

  a_sel_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(sel[0]))
  else $error("tmb_spec_pick: load select not exactly one source");

  for (genvar k = 1; k < LOAD_SLICES; k++) begin : g_sel_check
    a_sel_copies :
    assert property (@(posedge clk) disable iff (!rst_n) sel[k] == sel[0])
    else $error("tmb_spec_pick: copies of the load select differ");
  end

  a_load_selected :
  assert property (@(posedge clk) disable iff (!rst_n)
                   load_valid |-> (load_old ? (sel[0] == {1'b0, pick_oh}) : sel[0][CONTEXTS]))
  else $error("tmb_spec_pick: offer of a source the select does not name");
`endif

endmodule
