// =============================================================================
// tmb_spec_end.sv : end event queue and commit queue
// =============================================================================

module tmb_spec_end
  import tmb_pkg::*;
  import tmb_spec_pkg::*;
#(
    parameter tmb_cfg_t CFG = TMB_CFG
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    // End requests from the contexts
    input  logic          [ CONTEXTS-1:0]                end_req,
    input  logic          [ CONTEXTS-1:0][    TAG_W-1:0] ctx_tag,
    input  tmb_end_code_e [ CONTEXTS-1:0]                ctx_code,
    input  logic          [ CONTEXTS-1:0][    SEQ_W-1:0] ctx_seq,
    input  logic          [ CONTEXTS-1:0]                ctx_bound,
    input  logic          [ CONTEXTS-1:0][SESSION_W-1:0] ctx_session,
    input  logic          [ CONTEXTS-1:0][    PLD_W-1:0] ctx_plen,
    input  logic          [ CONTEXTS-1:0]                ctx_live,
    output logic                                         end_push,
    output logic          [    CTX_W-1:0]                end_ctx,
    output logic                                         end_valid,
    output tmb_spec_end_t                                end_out,
    // Reservation release
    output logic                                         res_rel_valid,
    output logic          [SESSION_W-1:0]                res_rel_session,
    output logic          [    PLD_W-1:0]                res_rel_len,
    // Committed frames at their deadline
    input  logic          [ CONTEXTS-1:0]                ctx_cm_due,
    input  logic          [ CONTEXTS-1:0][         15:0] ctx_epoch,
    input  logic          [ CONTEXTS-1:0]                ctx_cap_done,
    output logic                                         cm_push,
    output logic          [    CTX_W-1:0]                cm_ctx,
    output logic                                         cm_room,
    // Capture and connection state
    input  logic                                         cap_done_valid,
    input  tmb_cap_done_t                                cap_done,
    output logic                                         commit_valid,
    input  logic                                         commit_ready,
    output tmb_commit_t                                  commit
);

  localparam int CM_CNT_W = $clog2(CM_DEPTH + 1);
  localparam int CM_IDX_W = $clog2(CM_DEPTH);

  // ===========================================================================
  // End events, one per cycle
  // ===========================================================================

  logic          end_full;
  logic          end_empty;
  tmb_spec_end_t end_in;

  always_comb begin
    end_push = 1'b0;
    end_ctx  = '0;
    for (int c = CONTEXTS - 1; c >= 0; c--) begin
      if (end_req[c]) begin
        end_push = !end_full;
        end_ctx  = CTX_W'(unsigned'(c));
      end
    end
    end_in.ctx  = end_ctx;
    end_in.tag  = ctx_tag[end_ctx];
    end_in.code = ctx_code[end_ctx];
    end_in.seq  = ctx_bound[end_ctx] ? ctx_seq[end_ctx] : '0;
  end

  // Committed frames keep their reservation until the write-back
  assign res_rel_valid   = end_push && (ctx_code[end_ctx] != END_COMMITTED);
  assign res_rel_session = ctx_session[end_ctx];
  assign res_rel_len     = ctx_plen[end_ctx];

  // The queue holds one event per context, so its fill level is not needed
  // verilator lint_off PINCONNECTEMPTY
  tmb_fifo #(
      .T    (tmb_spec_end_t),
      .DEPTH(CONTEXTS)
  ) u_end_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .push (end_push),
      .din  (end_in),
      .full (end_full),
      .pop  (!end_empty),
      .dout (end_out),
      .empty(end_empty),
      .count()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign end_valid = !end_empty;

  // ===========================================================================
  // Commit queue in deadline order
  // ===========================================================================

  // Entries wait here for cap_done of their context, so the context itself
  // is free once its end event has left. The queue is a shift register
  // because a cap_done can mark any entry, not only the head.

  logic        [CM_DEPTH-1:0]            cm_valid_q;
  logic        [CM_DEPTH-1:0]            cm_capt_q;
  logic        [CM_DEPTH-1:0][CTX_W-1:0] cm_ctx_q;
  tmb_commit_t [CM_DEPTH-1:0]            cm_data_q;
  logic        [CM_CNT_W-1:0]            cm_count_q;

  logic                                  cm_pop;
  logic        [CM_DEPTH-1:0]            cap_hit;
  logic        [CM_CNT_W-1:0]            live_count;
  tmb_commit_t                           cm_in;
  logic                                  cm_captured;

  // A committed frame joins the queue at its deadline
  always_comb begin
    cm_push = 1'b0;
    cm_ctx  = '0;
    for (int c = CONTEXTS - 1; c >= 0; c--) begin
      if (ctx_cm_due[c]) begin
        cm_push = 1'b1;
        cm_ctx  = CTX_W'(unsigned'(c));
      end
    end
    cm_captured   = ctx_cap_done[cm_ctx] || (cap_done_valid && (cap_done.ctx == cm_ctx));
    cm_in.session = ctx_session[cm_ctx];
    cm_in.epoch   = ctx_epoch[cm_ctx];
    cm_in.seq     = ctx_seq[cm_ctx];
    cm_in.len     = PLEN_W'(ctx_plen[cm_ctx]);
  end

  assign commit_valid = cm_valid_q[0] && cm_capt_q[0];
  assign commit       = cm_data_q[0];
  assign cm_pop       = commit_valid && commit_ready;

  always_comb begin
    for (int i = 0; i < CM_DEPTH; i++) begin
      cap_hit[i] = cap_done_valid && cm_valid_q[i] && !cm_capt_q[i] &&
                   (cm_ctx_q[i] == cap_done.ctx);
    end
  end

  // Room for every live context to commit, plus the one being admitted
  always_comb begin
    live_count = '0;
    for (int c = 0; c < CONTEXTS; c++) live_count = live_count + CM_CNT_W'(ctx_live[c]);
    cm_room = ({1'b0, live_count} + {1'b0, cm_count_q}) < (CM_CNT_W + 1)'(unsigned'(CM_DEPTH));
  end

  // The queue after a pop and without one are both formed from registers,
  // and commit_ready selects between them last, so the port meets one 2:1
  // select per flop
  logic        [CM_DEPTH-1:0]            hold_valid;
  logic        [CM_DEPTH-1:0]            hold_capt;
  logic        [CM_DEPTH-1:0][CTX_W-1:0] hold_ctx;
  tmb_commit_t [CM_DEPTH-1:0]            hold_data;
  logic        [CM_DEPTH-1:0]            shift_valid;
  logic        [CM_DEPTH-1:0]            shift_capt;
  logic        [CM_DEPTH-1:0][CTX_W-1:0] shift_ctx;
  tmb_commit_t [CM_DEPTH-1:0]            shift_data;

  always_comb begin
    for (int i = 0; i < CM_DEPTH; i++) begin
      hold_valid[i] = cm_valid_q[i];
      hold_capt[i]  = cm_capt_q[i] || cap_hit[i];
      hold_ctx[i]   = cm_ctx_q[i];
      hold_data[i]  = cm_data_q[i];
      if (i < CM_DEPTH - 1) begin
        shift_valid[i] = cm_valid_q[i+1];
        shift_capt[i]  = cm_capt_q[i+1] || cap_hit[i+1];
        shift_ctx[i]   = cm_ctx_q[i+1];
        shift_data[i]  = cm_data_q[i+1];
      end else begin
        shift_valid[i] = 1'b0;
        shift_capt[i]  = 1'b0;
        shift_ctx[i]   = cm_ctx_q[i];
        shift_data[i]  = cm_data_q[i];
      end
    end

    // Append at the tail of each outcome
    if (cm_push) begin
      hold_valid[cm_count_q[CM_IDX_W-1:0]] = 1'b1;
      hold_capt[cm_count_q[CM_IDX_W-1:0]] = cm_captured;
      hold_ctx[cm_count_q[CM_IDX_W-1:0]] = cm_ctx;
      hold_data[cm_count_q[CM_IDX_W-1:0]] = cm_in;
      shift_valid[CM_IDX_W'(cm_count_q-1'b1)] = 1'b1;
      shift_capt[CM_IDX_W'(cm_count_q-1'b1)] = cm_captured;
      shift_ctx[CM_IDX_W'(cm_count_q-1'b1)] = cm_ctx;
      shift_data[CM_IDX_W'(cm_count_q-1'b1)] = cm_in;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cm_valid_q <= '0;
      cm_capt_q  <= '0;
      cm_ctx_q   <= '0;
      cm_data_q  <= '0;
      cm_count_q <= '0;
    end else begin
      cm_valid_q <= cm_pop ? shift_valid : hold_valid;
      cm_capt_q  <= cm_pop ? shift_capt : hold_capt;
      cm_ctx_q   <= cm_pop ? shift_ctx : hold_ctx;
      cm_data_q  <= cm_pop ? shift_data : hold_data;
      cm_count_q <= cm_count_q - CM_CNT_W'(cm_pop) + CM_CNT_W'(cm_push);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    if (CFG.contexts != unsigned'(CONTEXTS))
      $error("tmb_spec_end: context count differs from the package");
  end

  a_end_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) end_push |-> !end_full)
  else $error("tmb_spec_end: end event queue overflow");

  a_commit_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cm_push |-> (cm_count_q < CM_CNT_W'(unsigned'(CM_DEPTH))) || cm_pop)
  else $error("tmb_spec_end: commit queue overflow");

  a_commit_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   commit_valid && !commit_ready |=> commit_valid && $stable(
      commit
  ))
  else $error("tmb_spec_end: commit changed before ready");

  // A context has at most one commit waiting for its capture
  a_one_wait_per_ctx :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cap_hit))
  else $error("tmb_spec_end: two commits wait for the capture of one context");

  logic wait_same;

  always_comb begin
    wait_same = 1'b0;
    for (int i = 0; i < CM_DEPTH; i++) begin
      if (cm_valid_q[i] && !cm_capt_q[i] && (cm_ctx_q[i] == cm_ctx)) wait_same = 1'b1;
    end
  end

  a_push_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n) cm_push |-> !wait_same)
  else $error("tmb_spec_end: commit queued behind an uncaptured commit of its context");
`endif

endmodule
