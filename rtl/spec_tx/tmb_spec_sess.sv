// =============================================================================
// tmb_spec_sess.sv : per-session credits, reservations and sequence numbers
// =============================================================================

module tmb_spec_sess
  import tmb_pkg::*;
  import tmb_spec_pkg::*;
#(
    parameter tmb_cfg_t CFG = TMB_CFG
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  tmb_spec_cred_t [ SESSIONS-1:0]                credit,
    // The pin is read by the assertions only.
    // verilator lint_off UNUSEDSIGNAL
    input  tmb_retx_pin_t                                 retx_pin,
    // verilator lint_on UNUSEDSIGNAL
    // Admission query
    // Admission query, one-hot session registered in cycle 0
    input  logic           [ SESSIONS-1:0]                q_sel,
    input  logic           [ SESSIONS-1:0]                q_port_sel,
    input  logic           [ SESSIONS-1:0]                q_chg_sel,
    input  logic                                          q_is_chg,
    output logic           [  AVAIL_W-1:0]                q_avail_win,
    output logic           [  AVAIL_W-1:0]                q_avail_ring,
    // Reservations
    input  logic                                          res_add_valid,
    input  logic           [SESSION_W-1:0]                res_add_session,
    input  logic signed    [          9:0]                res_add_delta,
    input  logic                                          res_rel_valid,
    input  logic           [SESSION_W-1:0]                res_rel_session,
    input  logic           [    PLD_W-1:0]                res_rel_len,
    input  logic                                          commit_wb_valid,
    input  tmb_commit_wb_t                                commit_wb,
    // Committed outcomes
    input  logic                                          out_valid,
    input  logic           [SESSION_W-1:0]                out_session,
    input  logic           [    SEQ_W-1:0]                out_next_seq,
    // Sequence binding
    input  logic           [SESSION_W-1:0]                bind_session,
    input  logic           [ SESSIONS-1:0]                bind_sel,
    input  logic                                          bind_live,
    input  logic           [    SEQ_W-1:0]                bind_snd_max,
    output logic           [    SEQ_W-1:0]                bind_seq,
    // Per-session state
    output logic           [ SESSIONS-1:0]                ocnt_nz,
    // Window sign of each context's session, for the session it holds in the
    // next cycle
    input  logic           [ CONTEXTS-1:0][SESSION_W-1:0] ctx_session_next,
    input  logic           [ CONTEXTS-1:0][ SESSIONS-1:0] ctx_sel_next,
    output logic           [ CONTEXTS-1:0]                ctx_win_neg
);

  localparam int RING = CFG.ring_bytes;
  localparam int RING_BITS = RING_W - 1;

  localparam int LEFT_W = RES_W + 2;
  localparam int PART_W = AVAIL_W + 2;

  logic [SESSIONS-1:0][ RES_W-1:0] reserved_q;
  logic [SESSIONS-1:0][PART_W-1:0] avail_win_q;
  logic [SESSIONS-1:0][PART_W-1:0] avail_ring_q;
  logic [CONTEXTS-1:0]             win_neg_q;
  logic [SESSIONS-1:0][OCNT_W-1:0] ocnt_q;
  logic [SESSIONS-1:0][ SEQ_W-1:0] next_seq_q;

  assign ctx_win_neg = win_neg_q;

  // ===========================================================================
  // Write-back register
  // ===========================================================================

  // The credit copy shows a commit's new snd_max, and credits without its
  // bytes, in the cycle commit_wb is presented, while the bytes are still
  // reserved. commit_wb is registered at the port, and reserved_q lets go of
  // them one cycle later from that register. The table counts them twice in
  // two cycles and adds them back in both: in the cycle of commit_wb the
  // copy of the next cycle adds them from the register, and in the cycle
  // after it the entry adds them itself. No sum of the table meets the port,
  // and only the window sign of the four contexts takes the length from it.
  logic [SESSIONS-1:0] wb_hit;
  logic                wb_q;
  logic [SESSIONS-1:0] wb_sel_q;
  logic [  PLEN_W-1:0] wb_len_q;

  always_comb begin
    for (int s = 0; s < SESSIONS; s++) begin
      wb_hit[s] = commit_wb_valid && (commit_wb.session == SESSION_W'(unsigned'(s)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_q     <= 1'b0;
      wb_sel_q <= '0;
      wb_len_q <= '0;
    end else begin
      wb_q     <= commit_wb_valid;
      wb_sel_q <= wb_hit;
      wb_len_q <= commit_wb.len;
    end
  end

  // ===========================================================================
  // Credit less reservations
  // ===========================================================================

  localparam logic signed [LEFT_W-1:0] PART_MIN = -LEFT_W'(signed'(1 << (AVAIL_W + 1)));
  localparam logic signed [LEFT_W-1:0] PART_MAX = LEFT_W'(signed'((1 << AVAIL_W) - 1));

  function automatic logic signed [LEFT_W-1:0] credit_left(input logic [RES_W-1:0] limit,
                                                           input logic [RES_W-1:0] reserved);
    return signed'(LEFT_W'(limit)) - signed'(LEFT_W'(reserved));
  endfunction

  // Clamped so that a write-back added later keeps the sign and the
  // saturation of the whole sum
  function automatic logic [PART_W-1:0] credit_clamp(input logic signed [LEFT_W-1:0] left);
    if (left < PART_MIN) return unsigned'(PART_W'(PART_MIN));
    if (left > PART_MAX) return unsigned'(PART_W'(PART_MAX));
    return unsigned'(PART_W'(left));
  endfunction

  function automatic logic [AVAIL_W-1:0] credit_sat(input logic [PART_W-1:0] part, input logic wb,
                                                    input logic [PLEN_W-1:0] len);
    logic signed [PART_W:0] sum;
    sum = (PART_W + 1)'(signed'(part));
    if (wb) sum = sum + signed'((PART_W + 1)'(len));
    if (sum < 0) return '0;
    if (sum[PART_W:AVAIL_W] != '0) return '1;
    return sum[AVAIL_W-1:0];
  endfunction

  logic [SESSIONS-1:0][LEFT_W-1:0] win_left;
  logic [SESSIONS-1:0][LEFT_W-1:0] ring_left;

  always_comb begin
    for (int s = 0; s < SESSIONS; s++) begin
      logic [ RES_W-1:0] win_clip;
      logic [RING_W-1:0] ring_use;
      logic [ RES_W-1:0] ring_clip;
      win_clip = credit[s].win_clip;
      ring_use = credit[s].ring_credit;
      ring_clip = ring_use[RING_W-1] ? {RES_W{1'b1}} : ring_use[RES_W-1:0];

      win_left[s] = unsigned'(credit_left(win_clip, reserved_q[s]));
      ring_left[s] = unsigned'(credit_left(ring_clip, reserved_q[s]));

      if (wb_sel_q[s]) begin
        win_left[s]  = win_left[s] + LEFT_W'(wb_len_q);
        ring_left[s] = ring_left[s] + LEFT_W'(wb_len_q);
      end
    end
  end

  // Partial entries, without the write-back of the cycle they are formed in
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      avail_win_q  <= '0;
      avail_ring_q <= '0;
    end else begin
      for (int s = 0; s < SESSIONS; s++) begin
        avail_win_q[s]  <= credit_clamp(signed'(win_left[s]));
        avail_ring_q[s] <= credit_clamp(signed'(ring_left[s]));
      end
    end
  end

  // The window sign of the session each context holds in the next cycle,
  // with the write-back of this cycle from the port, so the start order and
  // the withdrawals read one flop per context
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_neg_q <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        logic signed [  LEFT_W:0] left;
        logic        [LEFT_W-1:0] sel;
        sel = '0;
        for (int s = 0; s < SESSIONS; s++) sel = sel | (win_left[s] & {LEFT_W{ctx_sel_next[c][s]}});
        left = (LEFT_W + 1)'(signed'(sel));
        if (commit_wb_valid && (commit_wb.session == ctx_session_next[c])) begin
          left = left + signed'((LEFT_W + 1)'(commit_wb.len));
        end
        win_neg_q[c] <= left < 0;
      end
    end
  end

  // ===========================================================================
  // Admission query
  // ===========================================================================

  // The query is answered in cycle 1 from a copy of the entries one cycle
  // old, which are the entries of cycle 0, so the request port drives only
  // the decode of its session into q_sel and no select of the table. The
  // copy adds the write-back that the partial entry leaves out.
  logic [SESSIONS-1:0][AVAIL_W-1:0] avail_win_d_q;
  logic [SESSIONS-1:0][AVAIL_W-1:0] avail_ring_d_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      avail_win_d_q  <= '0;
      avail_ring_d_q <= '0;
    end else begin
      for (int s = 0; s < SESSIONS; s++) begin
        avail_win_d_q[s]  <= credit_sat(avail_win_q[s], wb_sel_q[s], wb_len_q);
        avail_ring_d_q[s] <= credit_sat(avail_ring_q[s], wb_sel_q[s], wb_len_q);
      end
    end
  end

  // Both decodes of cycle 0 select an entry, and the change flag picks one of
  // the two results, so no 64-bit select stands in front of the AND-OR
  always_comb begin
    logic [AVAIL_W-1:0] port_win;
    logic [AVAIL_W-1:0] port_ring;
    logic [AVAIL_W-1:0] chg_win;
    logic [AVAIL_W-1:0] chg_ring;
    port_win  = '0;
    port_ring = '0;
    chg_win   = '0;
    chg_ring  = '0;
    for (int s = 0; s < SESSIONS; s++) begin
      port_win  = port_win | (avail_win_d_q[s] & {AVAIL_W{q_port_sel[s]}});
      port_ring = port_ring | (avail_ring_d_q[s] & {AVAIL_W{q_port_sel[s]}});
      chg_win   = chg_win | (avail_win_d_q[s] & {AVAIL_W{q_chg_sel[s]}});
      chg_ring  = chg_ring | (avail_ring_d_q[s] & {AVAIL_W{q_chg_sel[s]}});
    end
    q_avail_win  = q_is_chg ? chg_win : port_win;
    q_avail_ring = q_is_chg ? chg_ring : port_ring;
  end

  // ===========================================================================
  // Sequence bind
  // ===========================================================================

  always_comb begin
    for (int s = 0; s < SESSIONS; s++) ocnt_nz[s] = (ocnt_q[s] != '0);
  end

  // The builder's session is held from the load to the end of the frame, so
  // the bind reads the next sequence number and the outstanding count of its
  // session as selected in the cycle before, with the updates of that cycle.
  // snd_max comes the same way from tmb_spec_hdr.
  logic [SEQ_W-1:0] bind_next_q;
  logic             bind_nz_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bind_next_q <= '0;
      bind_nz_q   <= 1'b0;
    end else begin
      logic              out_here;
      logic [OCNT_W-1:0] count;
      logic              wb_here;
      logic [ SEQ_W-1:0] next;
      out_here = out_valid && (out_session == bind_session);
      wb_here  = commit_wb_valid && (commit_wb.session == bind_session);
      count    = '0;
      next     = '0;
      for (int s = 0; s < SESSIONS; s++) begin
        count = count | (ocnt_q[s] & {OCNT_W{bind_sel[s]}});
        next  = next | (next_seq_q[s] & {SEQ_W{bind_sel[s]}});
      end
      if (out_here && !wb_here) count = count + 1'b1;
      if (!out_here && wb_here) count = count - 1'b1;
      bind_next_q <= out_here ? out_next_seq : next;
      bind_nz_q   <= (count != '0);
    end
  end

  assign bind_seq = (bind_nz_q || bind_live) ? bind_next_q : bind_snd_max;

  // ===========================================================================
  // Reservations, outstanding commits and next sequence number
  // ===========================================================================

  // An admission enters reserved_q from a stage of its own one cycle after
  // its checks, so the checks end in these flops. The one-hot query register
  // names its session, so the 64 entries need no compare of the session.
  logic                       add_valid_q;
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
        logic [RES_W-1:0] next;
        next = reserved_q[s];
        if (res_rel_valid && (res_rel_session == SESSION_W'(unsigned'(s))))
          next = next - RES_W'(res_rel_len);
        if (add_valid_q && add_sel_q[s]) next = next + unsigned'(RES_W'(add_delta_q));
        if (wb_sel_q[s]) next = next - RES_W'(wb_len_q);
        reserved_q[s] <= next;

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
  // both snd_max and reserved_q, and so is one written back in the last
  // cycle, which the register of the write-back holds. The span is a serial difference, so it is
  // taken at SEQ_W bits and widened only for the sum.
  logic [SEQ_W-1:0] pin_span;
  logic [SEQ_W+1:0] pin_need;

  always_comb begin
    pin_span = credit[res_add_session].snd_max - retx_pin.start;
    pin_need = (SEQ_W + 2)'(pin_span) + (SEQ_W + 2)'(reserved_q[res_add_session]) +
        (SEQ_W + 2)'(res_add_delta[8:0]);
    if (wb_sel_q[res_add_session]) pin_need = pin_need - (SEQ_W + 2)'(wb_len_q);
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

  logic [  RES_W:0] res_add_sel;
  logic [  RES_W:0] res_sub_sel;
  logic [RES_W-1:0] wb_reserved;

  always_comb begin
    res_add_sel = '0;
    res_sub_sel = '0;
    if (add_valid_q && add_sel_q[res_rel_session]) begin
      res_add_sel = unsigned'((RES_W + 1)'(add_delta_q));
    end
    if (res_rel_valid) res_sub_sel = (RES_W + 1)'(res_rel_len);
    if (wb_sel_q[res_rel_session]) res_sub_sel = res_sub_sel + (RES_W + 1)'(wb_len_q);
    wb_reserved = '0;
    for (int s = 0; s < SESSIONS; s++) begin
      if (wb_sel_q[s]) wb_reserved = wb_reserved | reserved_q[s];
    end
  end

  a_reserved_not_negative :
  assert property (@(posedge clk) disable iff (!rst_n)
                   res_rel_valid |-> ({1'b0, reserved_q[res_rel_session]} + res_add_sel
                                      >= res_sub_sel))
  else $error("tmb_spec_sess: reservation released below zero");

  a_wb_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) wb_q |-> $onehot(
      wb_sel_q
  ) && wb_reserved >= RES_W'(wb_len_q))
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

  a_bind_select :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> bind_next_q == next_seq_q[$past(
      bind_session
  )] && bind_nz_q == ocnt_nz[$past(
      bind_session
  )] && bind_snd_max == credit[$past(
      bind_session
  )].snd_max)
  else $error("tmb_spec_sess: bind select differs from the session tables");

  a_ocnt_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> ocnt_q[out_session] != '1)
  else $error("tmb_spec_sess: outstanding commit count overflow");
`endif

endmodule
