// =============================================================================
// tmb_spec_build_wrap.sv : frame builder with flop tables for unit timing
// =============================================================================

// The late-field registers and the pending field sit in front of the builder
// as flops, as they do in tmb_spec_fld, and are written one entry per cycle.
// The bare builder has about 2,700 input bits of field registers, and
// OpenSTA's first arrival update grows with the square of the input count.
// The checksum patch leaves on a port of its own, spec_patch, which the
// constraint file gives the budget of the patch path.
module tmb_spec_build_wrap
  import tmb_pkg::*;
  import tmb_spec_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  tmb_glb_cfg_t                          glb_cfg,
    input  logic           [          31:0]       ts_now,
    // Late-field register writes
    input  logic                                  fld_wr_valid,
    input  logic           [     CTX_W-1:0]       fld_wr_ctx,
    input  logic           [   FIELD_W-1:0]       fld_wr_index,
    input  logic           [          63:0]       fld_wr_value,
    input  logic           [          15:0]       fld_wr_delta,
    input  logic                                  fld_clear_valid,
    input  logic           [     CTX_W-1:0]       fld_clear_ctx,
    input  logic                                  pend_wr_valid,
    input  logic           [     CTX_W-1:0]       pend_wr_ctx,
    input  logic           [           2:0]       pend_wr_index,
    input  logic           [          63:0]       pend_wr_value,
    input  logic           [           3:0][15:0] pend_wr_words,
    input  logic           [          15:0]       pend_wr_old,
    // Builder ports
    output logic                                  state_idle,
    output logic                                  state_last,
    output logic                                  state_offer,
    output logic           [     CTX_W-1:0]       frame_ctx,
    input  logic                                  load_valid,
    input  tmb_spec_load_t                        load,
    input  logic                                  abort_valid,
    input  logic           [     CTX_W-1:0]       abort_ctx,
    output logic                                  spec_valid,
    input  logic                                  spec_ready,
    output tmb_txd_t                              spec_desc,
    output tmb_txb_t                              spec_beat,
    output logic           [          15:0]       spec_patch,
    output logic                                  bind_valid,
    output logic           [     CTX_W-1:0]       bind_ctx,
    output logic           [ SESSION_W-1:0]       bind_session,
    input  logic           [     SEQ_W-1:0]       bind_seq,
    output logic                                  cap_end_valid,
    output logic           [     CTX_W-1:0]       cap_end_ctx,
    output logic                                  bld_rd,
    output logic           [TPL_ADDR_W-1:0]       bld_addr,
    input  logic           [         255:0]       bld_data,
    output logic                                  cap_valid,
    output tmb_cap_t                              cap
);

  // ===========================================================================
  // Late-field registers
  // ===========================================================================

  logic [CONTEXTS-1:0][FIELDS-1:0]       fld_arrived_q;
  logic [CONTEXTS-1:0][FIELDS-1:0][63:0] fld_value_q;
  logic [CONTEXTS-1:0][      15:0]       delta_acc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fld_arrived_q <= '0;
    end else begin
      if (fld_clear_valid) fld_arrived_q[fld_clear_ctx] <= '0;
      if (fld_wr_valid) fld_arrived_q[fld_wr_ctx][fld_wr_index] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (fld_wr_valid) begin
      fld_value_q[fld_wr_ctx][fld_wr_index] <= fld_wr_value;
      delta_acc_q[fld_wr_ctx]               <= fld_wr_delta;
    end
  end

  // ===========================================================================
  // Pending field
  // ===========================================================================

  logic                   pend_valid_q;
  logic [CTX_W-1:0]       pend_ctx_q;
  logic [      2:0]       pend_index_q;
  logic [     63:0]       pend_value_q;
  logic [      3:0][15:0] pend_words_q;
  logic [     15:0]       pend_old_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pend_valid_q <= 1'b0;
    else pend_valid_q <= pend_wr_valid;
  end

  always_ff @(posedge clk) begin
    pend_ctx_q   <= pend_wr_ctx;
    pend_index_q <= pend_wr_index;
    pend_value_q <= pend_wr_value;
    pend_words_q <= pend_wr_words;
    pend_old_q   <= pend_wr_old;
  end

  // ===========================================================================
  // Builder
  // ===========================================================================

  tmb_txb_t beat;

  always_comb begin
    spec_beat       = beat;
    spec_beat.patch = '0;
    spec_patch      = beat.patch;
  end

  tmb_spec_build u_build (
      .clk          (clk),
      .rst_n        (rst_n),
      .glb_cfg      (glb_cfg),
      .ts_now       (ts_now),
      .state_idle   (state_idle),
      .state_last   (state_last),
      .state_offer  (state_offer),
      .frame_ctx    (frame_ctx),
      .load_valid   (load_valid),
      .load         (load),
      .abort_valid  (abort_valid),
      .abort_ctx    (abort_ctx),
      .spec_valid   (spec_valid),
      .spec_ready   (spec_ready),
      .spec_desc    (spec_desc),
      .spec_beat    (beat),
      .bind_valid   (bind_valid),
      .bind_ctx     (bind_ctx),
      .bind_session (bind_session),
      .bind_seq     (bind_seq),
      .cap_end_valid(cap_end_valid),
      .cap_end_ctx  (cap_end_ctx),
      .fld_arrived  (fld_arrived_q),
      .fld_value    (fld_value_q),
      .delta_acc    (delta_acc_q),
      .pend_valid   (pend_valid_q),
      .pend_ctx     (pend_ctx_q),
      .pend_index   (pend_index_q),
      .pend_value   (pend_value_q),
      .pend_words   (pend_words_q),
      .pend_old     (pend_old_q),
      .bld_rd       (bld_rd),
      .bld_addr     (bld_addr),
      .bld_data     (bld_data),
      .cap_valid    (cap_valid),
      .cap          (cap)
  );

endmodule
