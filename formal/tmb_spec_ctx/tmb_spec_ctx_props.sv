// =============================================================================
// tmb_spec_ctx_props.sv : order context owners and committed sequence space
// =============================================================================

module tmb_spec_ctx_props
  import tmb_pkg::*;
  import tmb_spec_pkg::*;
#(
    parameter int SESSION_COUNT = SESSIONS
) (
    input logic                                          clk,
    // Assertions use rst_n in disable iff.
    // verilator lint_off SYNCASYNCNET
    input logic                                          rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic           [ CONTEXTS-1:0][          2:0] ctx_state,
    input logic           [ CONTEXTS-1:0]                ctx_aborted,
    input logic           [ CONTEXTS-1:0][SESSION_W-1:0] ctx_session,
    input logic           [ CONTEXTS-1:0][    POS_W-1:0] ctx_pos,
    input logic           [ CONTEXTS-1:0][    POS_W-1:0] ctx_dec_pos,
    input logic                                          alloc_valid,
    input logic           [    CTX_W-1:0]                alloc_ctx,
    input logic                                          grant_valid,
    input logic           [    CTX_W-1:0]                grant_ctx,
    input logic                                          end_valid,
    input logic           [    CTX_W-1:0]                end_ctx,
    input logic                                          bind_valid,
    input logic           [    CTX_W-1:0]                bind_ctx,
    input logic           [SESSION_W-1:0]                bind_session,
    input logic                                          bind_live,
    input tmb_spec_mir_t  [ SESSIONS-1:0]                mirror,
    input logic                                          commit_valid,
    input logic                                          commit_ready,
    input tmb_commit_t                                   commit,
    input logic                                          commit_wb_valid,
    // Only the session of a write-back is used
    // verilator lint_off UNUSEDSIGNAL
    input tmb_commit_wb_t                                commit_wb
    // verilator lint_on UNUSEDSIGNAL
);

  // Context states of tmb_spec_ctx
  localparam logic [2:0] FREE = 3'd0;
  localparam logic [2:0] QUEUED = 3'd1;
  localparam logic [2:0] OFFERED = 3'd2;
  localparam logic [2:0] STARTED = 3'd3;
  localparam logic [2:0] DONE = 3'd4;

  localparam int HELD_W = 5;

  // Commits of one session that tmb_tcp_state holds before their write-back
  localparam int HELD_LIMIT = 4;

  // Cycles from the grant to beat 4, which binds the sequence number
  localparam int BIND_POS = 3;

  // ===========================================================================
  // Context owners
  // ===========================================================================

  // A context moves only along these edges: allocation (free to queued, or
  // straight to offered when the new order is loaded at once), offer, grant,
  // withdrawal by a change of template (offered, or started one cycle after
  // its grant, back to queued), outcome (queued, offered or started to done)
  // and release after its end event (done to free).
  logic [CONTEXTS-1:0][      2:0] state_q;
  logic [CONTEXTS-1:0][POS_W-1:0] pos_prev_q;
  logic [CONTEXTS-1:0]            ended_q;
  logic [CONTEXTS-1:0]            legal_state;
  logic [CONTEXTS-1:0]            legal_step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= '0;
      pos_prev_q <= '0;
      ended_q    <= '0;
    end else begin
      state_q    <= ctx_state;
      pos_prev_q <= ctx_pos;
      for (int c = 0; c < CONTEXTS; c++) begin
        if (ctx_state[c] != DONE) ended_q[c] <= 1'b0;
        if (end_valid && end_ctx == CTX_W'(c)) ended_q[c] <= 1'b1;
      end
    end
  end

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_ctx
    logic [2:0] from;
    logic [2:0] to;
    assign from = state_q[c];
    assign to = ctx_state[c];
    assign legal_state[c] = (to <= DONE);
    always_comb begin
      case (from)
        FREE: legal_step[c] = (to == FREE) || (to == QUEUED) || (to == OFFERED);
        QUEUED: legal_step[c] = (to == QUEUED) || (to == OFFERED) || (to == DONE);
        OFFERED:
        legal_step[c] = (to == OFFERED) || (to == STARTED) || (to == QUEUED) || (to == DONE);
        STARTED:
        legal_step[c] = (to == STARTED) || (to == DONE) ||
            (to == QUEUED && pos_prev_q[c] == POS_W'(1));
        DONE: legal_step[c] = (to == DONE) || (to == FREE && ended_q[c]);
        default: legal_step[c] = 1'b0;
      endcase
    end
  end

  logic alloc_free;
  logic end_done;

  assign alloc_free = !alloc_valid || (ctx_state[alloc_ctx] == FREE);
  assign end_done   = !end_valid || (ctx_state[end_ctx] == DONE && !ended_q[end_ctx]);

  // ===========================================================================
  // Committed sequence space
  // ===========================================================================

  // Per session, the end of the last commit handed to tmb_tcp_state and the
  // commits handed and not yet written back. The first commit of a session
  // after reset, or after a change of epoch, starts the check.
  localparam int INDEX_W = (SESSION_COUNT > 1) ? $clog2(SESSION_COUNT) : 1;

  logic [SESSION_COUNT-1:0]             have_q;
  logic [SESSION_COUNT-1:0][ SEQ_W-1:0] last_end_q;
  logic [SESSION_COUNT-1:0][      15:0] last_epoch_q;
  logic [SESSION_COUNT-1:0][HELD_W-1:0] held_q;
  logic                                 commit_take;
  logic                                 commit_tracked;
  logic                                 bind_tracked;
  logic                                 wb_tracked;
  logic [      INDEX_W-1:0]             commit_index;
  logic [      INDEX_W-1:0]             bind_index;
  logic [      INDEX_W-1:0]             wb_index;

  // Sessions beyond SESSION_COUNT are not followed
  assign commit_take    = commit_valid && commit_ready;
  assign commit_tracked = int'(commit.session) < SESSION_COUNT;
  assign bind_tracked   = int'(bind_session) < SESSION_COUNT;
  assign wb_tracked     = int'(commit_wb.session) < SESSION_COUNT;
  assign commit_index   = commit_tracked ? INDEX_W'(commit.session) : '0;
  assign bind_index     = bind_tracked ? INDEX_W'(bind_session) : '0;
  assign wb_index       = wb_tracked ? INDEX_W'(commit_wb.session) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_q       <= '0;
      last_end_q   <= '0;
      last_epoch_q <= '0;
      held_q       <= '0;
    end else begin
      for (int s = 0; s < SESSION_COUNT; s++) begin
        logic take_s;
        logic wb_s;
        take_s = commit_take && commit.session == SESSION_W'(s);
        wb_s   = commit_wb_valid && commit_wb.session == SESSION_W'(s);
        held_q[s] <= held_q[s] + HELD_W'(take_s) - HELD_W'(wb_s);
        if (take_s) begin
          have_q[s]       <= 1'b1;
          last_end_q[s]   <= commit.seq + SEQ_W'(commit.len);
          last_epoch_q[s] <= commit.epoch;
        end
      end
    end
  end

  logic contiguous;
  logic held_in_range;
  logic bind_alone;

  // No other frame of the session is before its outcome when a frame binds
  assign bind_alone = !bind_valid || !bind_live;

  assign contiguous = !commit_take || !commit_tracked || !have_q[commit_index] ||
      (commit.epoch != last_epoch_q[commit_index]) ||
      (commit.seq == last_end_q[commit_index]);
  assign held_in_range = !commit_take || (commit_tracked && held_q[commit_index] != '1);

  // ===========================================================================
  // Rules of the neighbouring units
  // ===========================================================================

  // Builder: a grant names an offered context and comes no earlier than the
  // decision deadline of every other started frame that is not aborted, and
  // every started frame that is not aborted binds its sequence number
  // BIND_POS cycles after its grant, on its own session. tmb_tcp_state: a write-back follows a commit it took, and while
  // a session has no commit in its hands the mirror holds the end of the last
  // one as snd_max. It holds at most HELD_LIMIT commits of a session, so the
  // outstanding count of the session tables cannot wrap.
  logic rule_held;
  logic rule_grant;
  logic rule_bind;
  logic rule_bind_due;
  logic rule_wb;
  logic rule_snd_max;

  always_comb begin
    rule_grant = !grant_valid || ctx_state[grant_ctx] == OFFERED || ctx_aborted[grant_ctx];
    for (int c = 0; c < CONTEXTS; c++) begin
      if (grant_valid && ctx_state[c] == STARTED && !ctx_aborted[c] &&
          ctx_pos[c] < ctx_dec_pos[c]) begin
        rule_grant = 1'b0;
      end
    end
  end
  // The builder holds its session from the load, so the session of a bind
  // is also the one of the cycle before
  logic [SESSION_W-1:0] bind_session_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bind_session_q <= '0;
    else bind_session_q <= bind_session;
  end

  assign rule_bind = !bind_valid || (ctx_state[bind_ctx] == STARTED &&
                                     ctx_pos[bind_ctx] == POS_W'(BIND_POS) &&
                                     bind_session == ctx_session[bind_ctx] &&
                                     bind_session == bind_session_q);

  always_comb begin
    rule_bind_due = 1'b1;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (ctx_state[c] == STARTED && !ctx_aborted[c] && ctx_pos[c] == POS_W'(BIND_POS) &&
          !(bind_valid && bind_ctx == CTX_W'(c))) begin
        rule_bind_due = 1'b0;
      end
    end
  end
  assign rule_held = !commit_take || !commit_tracked ||
      (held_q[commit_index] < HELD_W'(HELD_LIMIT));
  assign rule_wb = !commit_wb_valid || (wb_tracked && held_q[wb_index] != '0);
  assign rule_snd_max = !bind_valid || !bind_tracked || !have_q[bind_index] ||
      (held_q[bind_index] != '0) || (mirror[bind_session].epoch != last_epoch_q[bind_index]) ||
      (mirror[bind_session].snd_max == last_end_q[bind_index]);

`ifdef FORMAL
  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_n);
    if (rst_n) begin
      assume (rule_held);
      assume (rule_grant);
      assume (rule_bind);
      assume (rule_bind_due);
      assume (rule_wb);
      assume (rule_snd_max);
      assert (legal_state == '1);
      assert (alloc_free);
      assert (end_done);
      assert (contiguous);
      assert (held_in_range);
      assert (bind_alone);
      if (!first_q) assert (legal_step == '1);
    end
  end
`else
  m_grant :
  assert property (@(posedge clk) disable iff (!rst_n) rule_grant)
  else $error("tmb_spec_ctx_props: grant of a context that was not offered");

  m_bind :
  assert property (@(posedge clk) disable iff (!rst_n) rule_bind)
  else $error("tmb_spec_ctx_props: sequence bound outside the rule");

  m_bind_due :
  assert property (@(posedge clk) disable iff (!rst_n) rule_bind_due)
  else $error("tmb_spec_ctx_props: started frame not bound at beat 4");

  m_held :
  assert property (@(posedge clk) disable iff (!rst_n) rule_held)
  else $error("tmb_spec_ctx_props: more commits held before write-back than the rule allows");

  m_commit_wb :
  assert property (@(posedge clk) disable iff (!rst_n) rule_wb)
  else $error("tmb_spec_ctx_props: commit write-back without a commit taken");

  m_snd_max :
  assert property (@(posedge clk) disable iff (!rst_n) rule_snd_max)
  else $error("tmb_spec_ctx_props: snd_max differs from the end of the last commit");

  a_legal_state :
  assert property (@(posedge clk) disable iff (!rst_n) legal_state == '1)
  else $error("tmb_spec_ctx_props: context in no owner state");

  a_legal_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> legal_step == '1)
  else $error("tmb_spec_ctx_props: context changed owner outside the rules");

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_free)
  else $error("tmb_spec_ctx_props: context allocated while owned");

  a_end_done :
  assert property (@(posedge clk) disable iff (!rst_n) end_done)
  else $error("tmb_spec_ctx_props: end event for a context without an outcome");

  a_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) contiguous)
  else $error("tmb_spec_ctx_props: committed sequence space not contiguous");

  a_bind_alone :
  assert property (@(posedge clk) disable iff (!rst_n) bind_alone)
  else $error("tmb_spec_ctx_props: frame bound before the previous outcome of its session");

  a_held_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) held_in_range)
  else $error("tmb_spec_ctx_props: commit outside the tracked sessions");

  c_contiguous :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit_take && have_q[commit.session] && commit.epoch == last_epoch_q[commit.session]);
`endif

endmodule
