// =============================================================================
// tmb_spec_tx_bind.sv : order context properties bound into tmb_spec_tx
// =============================================================================

bind tmb_spec_tx tmb_spec_ctx_props u_ctx_props (
    .clk            (clk),
    .rst_n          (rst_n),
    .ctx_state      (u_ctx.state_q),
    .ctx_aborted    (u_ctx.aborted_q),
    .ctx_session    (u_ctx.session_q),
    .ctx_pos        (u_ctx.pos_q),
    .ctx_dec_pos    (u_ctx.dec_pos_q),
    .alloc_valid    (u_ctx.a1_accept),
    .alloc_ctx      (u_ctx.a1_alloc),
    .grant_valid    (grant_valid),
    .grant_ctx      (grant_ctx),
    .end_valid      (u_ctx.end_valid),
    .end_ctx        (u_ctx.end_out.ctx),
    .bind_valid     (bind_valid),
    .bind_ctx       (bind_ctx),
    .bind_session   (bind_session),
    .bind_live      (bind_live),
    .mirror         (mirror),
    .commit_valid   (commit_valid),
    .commit_ready   (commit_ready),
    .commit         (commit),
    .commit_wb_valid(commit_wb_valid),
    .commit_wb      (commit_wb)
);
