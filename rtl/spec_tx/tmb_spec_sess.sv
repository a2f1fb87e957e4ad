// =============================================================================
// tmb_spec_sess.sv : per-session credits, reservations and sequence numbers
// =============================================================================

module tmb_spec_sess
  import tmb_pkg::*;
  import tmb_spec_pkg::*;
#(
    parameter tmb_cfg_t CFG = TMB_CFG
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  tmb_spec_cred_t [ SESSIONS-1:0] credit,
    // The pin is read by the assertions only.
    // verilator lint_off UNUSEDSIGNAL
    input  tmb_retx_pin_t                  retx_pin,
    // verilator lint_on UNUSEDSIGNAL
    // Admission query
    // Admission query, one-hot session registered in cycle 0
    input  logic           [ SESSIONS-1:0] q_sel,
    output logic           [  AVAIL_W-1:0] q_avail_win,
    output logic           [  AVAIL_W-1:0] q_avail_ring,
    // Reservations
    input  logic                           res_add_valid,
    input  logic           [SESSION_W-1:0] res_add_session,
    input  logic signed    [          9:0] res_add_delta,
    input  logic                           res_rel_valid,
    input  logic           [SESSION_W-1:0] res_rel_session,
    input  logic           [    PLD_W-1:0] res_rel_len,
    input  logic                           commit_wb_valid,
    input  tmb_commit_wb_t                 commit_wb,
    // Committed outcomes
    input  logic                           out_valid,
    input  logic           [SESSION_W-1:0] out_session,
    input  logic           [    SEQ_W-1:0] out_next_seq,
    // Sequence binding
    input  logic           [SESSION_W-1:0] bind_session,
    input  logic                           bind_live,
    output logic           [    SEQ_W-1:0] bind_seq,
    // Per-session state
    output logic           [ SESSIONS-1:0] ocnt_nz,
    output logic           [ SESSIONS-1:0] win_neg
);

  localparam int RING = CFG.ring_bytes;
  localparam int RING_BITS = RING_W - 1;

  logic [SESSIONS-1:0][  RES_W-1:0] reserved_q;
  logic [SESSIONS-1:0][AVAIL_W-1:0] avail_win_q;
  logic [SESSIONS-1:0][AVAIL_W-1:0] avail_ring_q;
  logic [SESSIONS-1:0]              win_neg_q;
  logic [SESSIONS-1:0][ OCNT_W-1:0] ocnt_q;
  logic [SESSIONS-1:0][  SEQ_W-1:0] next_seq_q;

  assign win_neg = win_neg_q;

  // ===========================================================================
  // Admission query
  // ===========================================================================

  // The query is answered in cycle 1 from a copy of the entries one cycle
  // old, which are the entries of cycle 0, so the request port drives only
  // the decode of its session into q_sel and no select of the table.
  logic [SESSIONS-1:0][AVAIL_W-1:0] avail_win_d_q;
  logic [SESSIONS-1:0][AVAIL_W-1:0] avail_ring_d_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      avail_win_d_q  <= '0;
      avail_ring_d_q <= '0;
    end else begin
      avail_win_d_q  <= avail_win_q;
      avail_ring_d_q <= avail_ring_q;
    end
  end

  always_comb begin
    q_avail_win  = '0;
    q_avail_ring = '0;
    for (int s = 0; s < SESSIONS; s++) begin
      q_avail_win  = q_avail_win | (avail_win_d_q[s] & {AVAIL_W{q_sel[s]}});
      q_avail_ring = q_avail_ring | (avail_ring_d_q[s] & {AVAIL_W{q_sel[s]}});
    end
  end

  always_comb begin
    for (int s = 0; s < SESSIONS; s++) ocnt_nz[s] = (ocnt_q[s] != '0);
  end

  assign bind_seq = (ocnt_nz[bind_session] || bind_live) ? next_seq_q[bind_session] :
                    credit[bind_session].snd_max;

  // ===========================================================================
  // Credit less reservations, saturated
  // ===========================================================================

  localparam int LEFT_W = RES_W + 2;

  function automatic logic signed [LEFT_W-1:0] credit_left(input logic [RES_W-1:0] limit,
                                                           input logic [RES_W-1:0] reserved);
    return signed'(LEFT_W'(limit)) - signed'(LEFT_W'(reserved));
  endfunction

  function automatic logic [AVAIL_W:0] credit_sat(input logic signed [LEFT_W-1:0] left);
    if (left < 0) return {1'b1, AVAIL_W'(0)};
    if (left[LEFT_W-2:AVAIL_W] != '0) return {1'b0, {AVAIL_W{1'b1}}};
    return {1'b0, left[AVAIL_W-1:0]};
  endfunction

  // The credit copy shows a commit's new snd_max, and credits without
  // its bytes, in the cycle commit_wb is presented, but reserved_q lets go of
  // the bytes only at the end of that cycle. The table adds the write-back's
  // length back in that cycle to avoid counting it twice. The add follows the
  // subtraction and the session select runs beside it, because commit_wb
  // comes from the port with little of the cycle left.
  logic signed [  LEFT_W-1:0] wb_len;
  logic        [SESSIONS-1:0] wb_hit;

  assign wb_len = signed'(LEFT_W'(commit_wb.len));

  always_comb begin
    for (int s = 0; s < SESSIONS; s++) begin
      wb_hit[s] = commit_wb_valid && (commit_wb.session == SESSION_W'(unsigned'(s)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      avail_win_q  <= '0;
      avail_ring_q <= '0;
      win_neg_q    <= '0;
    end else begin
      for (int s = 0; s < SESSIONS; s++) begin
        logic        [ RES_W-1:0] win_clip;
        logic        [RING_W-1:0] ring_use;
        logic        [ RES_W-1:0] ring_clip;
        logic signed [LEFT_W-1:0] win_left;
        logic signed [LEFT_W-1:0] ring_left;
        logic        [ AVAIL_W:0] win_avail;
        // verilator lint_off UNUSEDSIGNAL
        logic        [ AVAIL_W:0] ring_avail;
        // verilator lint_on UNUSEDSIGNAL
        win_clip   = credit[s].win_clip;
        ring_use   = credit[s].ring_credit;
        ring_clip  = ring_use[RING_W-1] ? {RES_W{1'b1}} : ring_use[RES_W-1:0];

        win_left   = credit_left(win_clip, reserved_q[s]);
        ring_left  = credit_left(ring_clip, reserved_q[s]);

        win_avail  = credit_sat(wb_hit[s] ? win_left + wb_len : win_left);
        ring_avail = credit_sat(wb_hit[s] ? ring_left + wb_len : ring_left);

        avail_win_q[s] <= win_avail[AVAIL_W-1:0];
        avail_ring_q[s] <= ring_avail[AVAIL_W-1:0];
        win_neg_q[s] <= win_avail[AVAIL_W];
      end
    end
  end

  // ===========================================================================
  // Reservations, outstanding commits and next sequence number
  // ===========================================================================

  // An admission enters reserved_q from a stage of its own one cycle after
  // its checks, so the checks end in these flops. The one-hot query register
  // names its session, so the 64 entries need no compare of the session.
  logic                      add_valid_q;
  logic        [SESSIONS-1:0] add_sel_q;
  logic signed [         9:0] add_delta_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_valid_q <= 1'b0;
      add_sel_q   <= '0;
      add_delta_q <= '0;
    end else begin
      add_valid_q <= res_add_valid;
      add_sel_q   <= q_sel;
      add_delta_q <= res_add_delta;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
      ocnt_q     <= '0;
      next_seq_q <= '0;
    end else begin
      for (int s = 0; s < SESSIONS; s++) begin
        logic [RES_W-1:0] base;
        logic [RES_W-1:0] with_add;
        logic [RES_W-1:0] with_wb;
        logic [RES_W-1:0] with_both;
        logic             add_hit;
        // Every combination of admission and write-back is summed ahead of
        // the enables, because the write-back comes from the port
        base = reserved_q[s];
        if (res_rel_valid && (res_rel_session == SESSION_W'(unsigned'(s))))
          base = base - RES_W'(res_rel_len);
        with_add  = base + unsigned'(RES_W'(add_delta_q));
        with_wb   = base - RES_W'(commit_wb.len);
        with_both = with_add - RES_W'(commit_wb.len);
        // An AND-OR rather than a mux, so synthesis does not share the four
        // sums back into one adder behind the enables
        add_hit   = add_valid_q && add_sel_q[s];
        reserved_q[s] <= (base & {RES_W{!add_hit && !wb_hit[s]}}) |
                         (with_add & {RES_W{add_hit && !wb_hit[s]}}) |
                         (with_wb & {RES_W{!add_hit && wb_hit[s]}}) |
                         (with_both & {RES_W{add_hit && wb_hit[s]}});

        case ({
          out_valid && (out_session == SESSION_W'(unsigned'(s))), wb_hit[s]
        })
          2'b10:   ocnt_q[s] <= ocnt_q[s] + 1'b1;
          2'b01:   ocnt_q[s] <= ocnt_q[s] - 1'b1;
          default: ;
        endcase

        if (out_valid && (out_session == SESSION_W'(unsigned'(s)))) next_seq_q[s] <= out_next_seq;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    if (CFG.sessions != unsigned'(SESSIONS))
      $error("tmb_spec_sess: session count differs from the package");
    if (CFG.ring_bytes != (1 << RING_BITS)) $error("tmb_spec_sess: ring size is not 2^(RING_W-1)");
  end

  // Pinned span plus every reservation of the session after this admission,
  // the one in the stage included. A commit written back in this cycle is in
  // both snd_max and reserved_q. The span is a serial difference, so it is
  // taken at SEQ_W bits and widened only for the sum.
  logic [SEQ_W-1:0] pin_span;
  logic [SEQ_W+1:0] pin_need;

  always_comb begin
    pin_span = credit[res_add_session].snd_max - retx_pin.start;
    pin_need = (SEQ_W + 2)'(pin_span) + (SEQ_W + 2)'(reserved_q[res_add_session]) +
        (SEQ_W + 2)'(res_add_delta[8:0]);
    if (add_valid_q && add_sel_q[res_add_session]) begin
      pin_need = pin_need + unsigned'((SEQ_W + 2)'(add_delta_q));
    end
    if (commit_wb_valid && (commit_wb.session == res_add_session)) begin
      pin_need = pin_need - (SEQ_W + 2)'(commit_wb.len);
    end
  end

  a_pin_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   res_add_valid && (res_add_delta > 0) && retx_pin.valid &&
                   (retx_pin.session == res_add_session) |-> pin_need <= (SEQ_W + 2)'(unsigned'(RING)))
  else $error("tmb_spec_sess: admission beyond the ring room above the pin");

  logic [RES_W:0] res_add_sel;
  logic [RES_W:0] res_sub_sel;

  always_comb begin
    res_add_sel = '0;
    res_sub_sel = '0;
    if (add_valid_q && add_sel_q[res_rel_session]) begin
      res_add_sel = unsigned'((RES_W + 1)'(add_delta_q));
    end
    if (res_rel_valid) res_sub_sel = (RES_W + 1)'(res_rel_len);
  end

  a_reserved_not_negative :
  assert property (@(posedge clk) disable iff (!rst_n)
                   res_rel_valid |-> ({1'b0, reserved_q[res_rel_session]} + res_add_sel
                                      >= res_sub_sel))
  else $error("tmb_spec_sess: reservation released below zero");

  a_wb_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
                   commit_wb_valid |-> reserved_q[commit_wb.session] >= RES_W'(commit_wb.len))
  else $error("tmb_spec_sess: write-back larger than the reservation");

  a_wb_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
                   commit_wb_valid |-> ocnt_q[commit_wb.session] != '0)
  else $error("tmb_spec_sess: write-back without an outstanding commit");

  a_add_session :
  assert property (@(posedge clk) disable iff (!rst_n) res_add_valid |-> q_sel[res_add_session])
  else $error("tmb_spec_sess: admission for a session other than the query's");

  a_query_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(q_sel))
  else $error("tmb_spec_sess: admission query for two sessions");

  a_ocnt_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> ocnt_q[out_session] != '1)
  else $error("tmb_spec_sess: outstanding commit count overflow");
`endif

endmodule
