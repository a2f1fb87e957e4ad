// =============================================================================
// tmb_tcp_rx_bind.sv : reorder slot properties bound into tmb_tcp_rx_hdr
// =============================================================================

bind tmb_tcp_rx_hdr tmb_tcp_rx_slots_props u_slots_props (
    .clk             (clk),
    .rst_n           (rst_n),
    .mv_push         (mv_push),
    .mv_cmd          (mv_cmd),
    .copy_done_valid (copy_done_valid),
    .copy_done_slot  (copy_done_slot),
    .drain_done_valid(drain_done_valid),
    .drain_done_slot (drain_done_slot),
    .rx_ctl_valid    (ctl_valid_q),
    .rx_ctl          (ctl_q),
    .release_valid   (step_valid && !step_drain),
    .release_slot    (step_slot),
    .release_session (drain_session),
    .discard         ((stage_q[3] && !kill4) ? dec4_q.discard : '0),
    .discard_session (s4_q),
    .alloc_seq       (d4_q.seq),
    .alloc_seq_end   (alloc_end4_q),
    .slot_valid      (slot_valid_q),
    .slot_copy       (slot_copy_q),
    .slot_drain      (slot_drain_q),
    .slot_rec        (slot_q)
);
