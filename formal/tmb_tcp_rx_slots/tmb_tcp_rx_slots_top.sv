// =============================================================================
// tmb_tcp_rx_slots_top.sv : header stage with free inputs for slot proofs
// =============================================================================

module tmb_tcp_rx_slots_top
  import tmb_pkg::*;
  import tmb_tcp_rx_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic           [         15:0] rcv_window,
    input logic           [          3:0] wscale,
    input tmb_tcp_state_e [ SESSIONS-1:0] sess_state,
    input logic                           rxd_valid,
    input tmb_rx_desc_t                   rxd,
    input logic                           rx_ctl_valid,
    input tmb_rx_ctl_t                    rx_ctl,
    input logic                           seg_ready,
    input logic           [SESSION_W-1:0] rxm_rd_session,
    input logic                           mv_full,
    input logic                           copy_done_valid,
    input logic           [   SLOT_W-1:0] copy_done_slot,
    input logic                           drain_done_valid,
    input logic           [   SLOT_W-1:0] drain_done_slot
);

  // Outputs outside the slot properties
  logic                              rxd_ready;
  logic                              seg_valid;
  tmb_seg_t                          seg;
  logic              [RXM_LANES-1:0] rxm_wr_valid;
  tmb_rx_mirror_wr_t [RXM_LANES-1:0] rxm_wr;
  tmb_rx_mirror_t                    rxm_rd;
  tmb_stat_t                         stat_out;
  logic                              mv_push;
  tmb_mv_cmd_t                       mv_cmd;

  tmb_tcp_rx_hdr u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .rcv_window      (rcv_window),
      .wscale          (wscale),
      .sess_state      (sess_state),
      .rxd_valid       (rxd_valid),
      .rxd_ready       (rxd_ready),
      .rxd             (rxd),
      .rx_ctl_valid    (rx_ctl_valid),
      .rx_ctl          (rx_ctl),
      .seg_valid       (seg_valid),
      .seg_ready       (seg_ready),
      .seg             (seg),
      .rxm_wr_valid    (rxm_wr_valid),
      .rxm_wr          (rxm_wr),
      .rxm_rd_session  (rxm_rd_session),
      .rxm_rd          (rxm_rd),
      .mv_push         (mv_push),
      .mv_cmd          (mv_cmd),
      .mv_full         (mv_full),
      .copy_done_valid (copy_done_valid),
      .copy_done_slot  (copy_done_slot),
      .drain_done_valid(drain_done_valid),
      .drain_done_slot (drain_done_slot),
      .stat_out        (stat_out)
  );

  tmb_tcp_rx_slots_props u_props (
      .clk             (clk),
      .rst_n           (rst_n),
      .mv_push         (mv_push),
      .mv_cmd          (mv_cmd),
      .copy_done_valid (copy_done_valid),
      .copy_done_slot  (copy_done_slot),
      .drain_done_valid(drain_done_valid),
      .drain_done_slot (drain_done_slot),
      .rx_ctl_valid    (u_dut.ctl_valid_q),
      .rx_ctl          (u_dut.ctl_q),
      .release_valid   (u_dut.step_valid && !u_dut.step_drain),
      .release_slot    (u_dut.step_slot),
      .release_session (u_dut.drain_session),
      .discard         ((u_dut.stage_q[3] && !u_dut.kill4) ? u_dut.dec4_q.discard : '0),
      .discard_session (u_dut.s4_q),
      .alloc_seq       (u_dut.d4_q.seq),
      .alloc_seq_end   (u_dut.alloc_end4_q),
      .slot_valid      (u_dut.slot_valid_q),
      .slot_copy       (u_dut.slot_copy_q),
      .slot_drain      (u_dut.slot_drain_q),
      .slot_rec        (u_dut.slot_q),
      .stage           (u_dut.stage_q),
      .reissue_h1      (u_dut.reissue1_q),
      .stage_session   ({u_dut.s4_q, u_dut.s3_q, u_dut.s2_q, u_dut.s1_q}),
      .fill_wait       (u_dut.main_full_q && u_dut.main_wait_q),
      .fill_session    (u_dut.main_q.session),
      .bound_valid     (u_dut.bound_valid),
      .bound_session   (u_dut.bound_session),
      .remove_valid    (u_dut.rem_valid_q),
      .remove_head     (u_dut.rem_head_q),
      .remove_tail     (u_dut.rem_tail_q),
      .remove_push     (u_dut.rem_push),
      .remove_pop      (u_dut.rem_pop),
      .fill_move       (u_dut.hand_off || u_dut.rem_push),
      .held_send       (u_dut.seg_valid && u_dut.seg_ready && !u_dut.sel_main),
      .drain_start     (u_dut.drain_start),
      .drain_run       (u_dut.drain_run)
  );

  // ===========================================================================
  // Pipeline invariants
  // ===========================================================================

  // These lines tie the event in flight to the slot state, which makes the
  // slot properties inductive. They are proved along with them.
`ifdef FORMAL
  logic              pipe_ok;
  logic [ SLOTS-1:0] mine_ok;
  logic              decide_ok;
  logic              target_ok;
  logic [ SLOTS-1:0] discard_ok;
  logic [SLOT_W-1:0] slot4;
  logic              drain_ok;
  logic [ SLOTS-1:0] drain_mine_ok;
  logic              step_ok;
  logic              ring_ok;
  logic              decided;

  assign slot4 = u_dut.dec4_q.slot;

  for (genvar k = 0; k < SLOTS; k++) begin : g_mine
    assign mine_ok[k] = !u_dut.stage_q[2] || u_dut.kill_q || !u_dut.mine3_q[k] ||
        (u_dut.slot_valid_q[k] && u_dut.slot_q[k].session == u_dut.s3_q);
  end

  assign pipe_ok = ((u_dut.stage_q & (u_dut.stage_q - 1'b1)) == '0) && (u_dut.busy_q == (|u_dut.stage_q)) &&
      (!u_dut.stage_q[1] || u_dut.s2_q == u_dut.s1_q) &&
      (!u_dut.stage_q[2] || u_dut.s3_q == u_dut.s1_q) &&
      (!u_dut.stage_q[3] || u_dut.s4_q == u_dut.s1_q) &&
      (!u_dut.main_full_q || !u_dut.busy_q);

  assign decide_ok = !u_dut.stage_q[3] || (
      u_dut.dec4_q.mv.session == u_dut.s4_q &&
      u_dut.dec4_q.mv.op != MV_DRAIN &&
      (u_dut.dec4_q.alloc == (u_dut.dec4_q.mv.op == MV_COPY)) &&
      (!u_dut.dec4_q.alloc || (u_dut.dec4_q.cmd && u_dut.dec4_q.mv.slot == slot4 &&
                               u_dut.dec4_q.mv.free_words != '0)) &&
      (u_dut.dec4_q.discard == '0 || !u_dut.dec4_q.alloc));

  for (genvar k = 0; k < SLOTS; k++) begin : g_discard
    assign discard_ok[k] = !u_dut.stage_q[3] || u_dut.kill_q || !u_dut.dec4_q.discard[k] ||
        (u_dut.slot_valid_q[k] && u_dut.slot_q[k].session == u_dut.s4_q);
  end

  assign target_ok = !u_dut.stage_q[3] || !u_dut.dec4_q.alloc ||
      !(u_dut.slot_valid_q[slot4] || u_dut.slot_copy_q[slot4] || u_dut.slot_drain_q[slot4]);

  // The drain sequencer works for the session of the held event, and the
  // slots it decided on in Compare are still valid and its session's own in
  // Select and Step.
  assign decided = (u_dut.u_drain.state_q == 2'd2) || (u_dut.u_drain.state_q == 2'd3);

  assign drain_ok = !u_dut.drain_run ||
      (u_dut.held_full_q && u_dut.held_q.session == u_dut.drain_session);

  // Queued removals fill the ring from head to tail
  logic [REMOVE_W-1:0] rem_count;

  assign rem_count = u_dut.rem_tail_q - u_dut.rem_head_q;

  always_comb begin
    ring_ok = 1'b1;
    if (u_dut.rem_full) begin
      ring_ok = (rem_count == '0);
    end else begin
      for (int k = 0; k < REMOVE_DEPTH; k++) begin
        if (u_dut.rem_valid_q[k] != (REMOVE_W'(REMOVE_W'(k) - u_dut.rem_head_q) < rem_count)) begin
          ring_ok = 1'b0;
        end
      end
    end
  end

  for (genvar k = 0; k < SLOTS; k++) begin : g_drain_mine
    assign drain_mine_ok[k] = !decided || !u_dut.u_drain.mine_q[k] ||
        (u_dut.slot_valid_q[k] && u_dut.slot_q[k].session == u_dut.drain_session);
  end

  assign step_ok = (u_dut.u_drain.state_q != 2'd3) || !u_dut.u_drain.act_q || (
      u_dut.u_drain.mine_q[u_dut.u_drain.slot_q] &&
      u_dut.u_drain.cmd_q.op == MV_DRAIN &&
      u_dut.u_drain.cmd_q.slot == u_dut.u_drain.slot_q &&
      u_dut.u_drain.cmd_q.session == u_dut.drain_session);

  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    if (rst_n && !first_q) begin
      assert (pipe_ok);
      assert (mine_ok == '1);
      assert (decide_ok);
      assert (target_ok);
      assert (discard_ok == '1);
      assert (drain_ok);
      assert (ring_ok);
      assert (drain_mine_ok == '1);
      assert (step_ok);
    end
  end
`endif

endmodule
