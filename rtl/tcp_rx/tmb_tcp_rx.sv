// =============================================================================
// tmb_tcp_rx.sv : receive sequence space, reordering and payload delivery
// =============================================================================

module tmb_tcp_rx
  import tmb_pkg::*;
  import tmb_tcp_rx_pkg::*;
#(
    parameter tmb_cfg_t CFG      = TMB_CFG,
    parameter type      desc_t   = tmb_rx_desc_t,
    parameter type      ctl_t    = tmb_rx_ctl_t,
    parameter type      seg_t    = tmb_seg_t,
    parameter type      mir_wr_t = tmb_rx_mirror_wr_t,
    parameter type      mir_t    = tmb_rx_mirror_t
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // Only the receive window fields are used here.
    // verilator lint_off UNUSEDSIGNAL
    input  tmb_glb_cfg_t                   glb_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  tmb_tcp_state_e [ SESSIONS-1:0] sess_state,
    input  logic                           rxd_valid,
    output logic                           rxd_ready,
    output logic           [          3:0] rxd_aside,
    input  desc_t                          rxd,
    output logic                           ing_rd_en,
    output logic           [          7:0] ing_rd_addr,
    input  logic           [        255:0] ing_rd_data,
    output logic                           ing_free_valid,
    output logic           [          8:0] ing_free_words,
    input  logic                           rx_ctl_valid,
    input  ctl_t                           rx_ctl,
    output logic                           seg_valid,
    input  logic                           seg_ready,
    output seg_t                           seg,
    output logic           [RXM_LANES-1:0] rxm_wr_valid,
    output mir_wr_t        [RXM_LANES-1:0] rxm_wr,
    input  logic           [SESSION_W-1:0] rxm_rd_session,
    output mir_t                           rxm_rd,
    output logic                           rxp_tvalid,
    input  logic                           rxp_tready,
    output logic           [         63:0] rxp_tdata,
    output logic           [          7:0] rxp_tkeep,
    output logic                           rxp_tlast,
    output logic           [SESSION_W-1:0] rxp_tuser,
    output tmb_stat_t                      stat_out
);

  // ===========================================================================
  // Header stage
  // ===========================================================================

  logic                     mv_push;
  tmb_mv_cmd_t              mv_cmd;
  logic                     mv_full;
  logic                     copy_done_valid;
  logic        [SLOT_W-1:0] copy_done_slot;
  logic                     drain_done_valid;
  logic        [SLOT_W-1:0] drain_done_slot;

  tmb_tcp_rx_hdr u_hdr (
      .clk             (clk),
      .rst_n           (rst_n),
      .rcv_window      (glb_cfg.rcv_window),
      .wscale          (glb_cfg.wscale),
      .sess_state      (sess_state),
      .rxd_valid       (rxd_valid),
      .rxd_ready       (rxd_ready),
      .rxd_aside       (rxd_aside),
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

  // ===========================================================================
  // Payload mover
  // ===========================================================================

  tmb_tcp_rx_mover u_mover (
      .clk             (clk),
      .rst_n           (rst_n),
      .cmd_push        (mv_push),
      .cmd             (mv_cmd),
      .cmd_full        (mv_full),
      .ing_rd_en       (ing_rd_en),
      .ing_rd_addr     (ing_rd_addr),
      .ing_rd_data     (ing_rd_data),
      .ing_free_valid  (ing_free_valid),
      .ing_free_words  (ing_free_words),
      .copy_done_valid (copy_done_valid),
      .copy_done_slot  (copy_done_slot),
      .drain_done_valid(drain_done_valid),
      .drain_done_slot (drain_done_slot),
      .rxp_tvalid      (rxp_tvalid),
      .rxp_tready      (rxp_tready),
      .rxp_tdata       (rxp_tdata),
      .rxp_tkeep       (rxp_tkeep),
      .rxp_tlast       (rxp_tlast),
      .rxp_tuser       (rxp_tuser)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_rxd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxd_valid && !rxd_ready |=> rxd_valid && $stable(
      rxd
  ))
  else $error("tmb_tcp_rx: descriptor changed while waiting");

  a_sessions :
  assert property (@(posedge clk) disable iff (!rst_n) CFG.sessions == unsigned'(SESSIONS))
  else $error("tmb_tcp_rx: session count differs from the flop tables");
`endif

endmodule
