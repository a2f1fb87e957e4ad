// =============================================================================
// tmb_tcp_ctrl_wrap.sv : control segment source for unit timing
// =============================================================================

// The receive mirror, the control copies of the configuration and mirror
// and their read ports are built as in tmb_tcp_tables. Their writes, the
// segment, expiry and write-back requests come from flops of the host, the
// issue stage and the pipeline, so they are registered here from ports.
module tmb_tcp_ctrl_wrap
  import tmb_pkg::*;
  import tmb_tcp_pkg::*;
(
    input  logic                              clk,
    // The sweep assertions of the copies count as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input  logic                              rst_n,
    // verilator lint_on SYNCASYNCNET
    input  tmb_glb_cfg_t                      glb_cfg,
    // Receive mirror writes
    input  logic              [RXM_LANES-1:0] rxm_wr_valid,
    input  tmb_rx_mirror_wr_t [RXM_LANES-1:0] rxm_wr,
    // Configuration and mirror writes
    input  logic                              scfg_wr_valid,
    input  tmb_sess_cfg_wr_t                  scfg_wr,
    input  logic                              mirror_wr_valid,
    input  tmb_mirror_wr_t                    mirror_wr,
    // FIN flags
    input  logic                              fin_set_valid,
    input  logic              [SESSION_W-1:0] fin_set_session,
    input  logic              [         31:0] ts_now,
    // Segment and timer requests
    input  logic                              seg_fire,
    input  logic              [SESSION_W-1:0] seg_session,
    input  tmb_ack_req_e                      seg_ack_req,
    input  logic                              delack_fire,
    input  logic              [SESSION_W-1:0] delack_session,
    output logic              [ SESSIONS-1:0] delack_armed,
    input  logic                              wb_valid,
    input  logic              [SESSION_W-1:0] wb_session,
    input  logic                              wb_syn,
    input  logic                              wb_fin,
    input  logic                              wb_rst,
    input  logic                              wb_ack,
    input  logic                              wb_probe,
    output logic              [ SESSIONS-1:0] pending,
    output logic              [ SESSIONS-1:0] held,
    // Frame source
    output logic                              ctrl_valid,
    input  logic                              ctrl_ready,
    output tmb_txd_t                          ctrl_desc,
    output tmb_txb_t                          ctrl_beat,
    output logic              [          2:0] st_q
);

  // ===========================================================================
  // Registered inputs
  // ===========================================================================

  tmb_glb_cfg_t                  glb_q;
  logic                          scfg_wr_valid_q;
  tmb_sess_cfg_wr_t              scfg_wr_q;
  logic                          mirror_wr_valid_q;
  tmb_mirror_wr_t                mirror_wr_q;
  logic          [ SESSIONS-1:0] fin_sent_q;
  logic                          seg_fire_q;
  logic          [SESSION_W-1:0] seg_session_q;
  tmb_ack_req_e                  seg_ack_req_q;
  logic                          delack_fire_q;
  logic          [SESSION_W-1:0] delack_session_q;
  logic                          wb_valid_q;
  logic          [SESSION_W-1:0] wb_session_q;
  logic          [          4:0] wb_req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      glb_q            <= GLB_CFG_RESET;
      scfg_wr_valid_q   <= 1'b0;
      scfg_wr_q         <= '0;
      mirror_wr_valid_q <= 1'b0;
      mirror_wr_q       <= '0;
      fin_sent_q       <= '0;
      seg_fire_q       <= 1'b0;
      seg_session_q    <= '0;
      seg_ack_req_q    <= tmb_ack_req_e'(0);
      delack_fire_q    <= 1'b0;
      delack_session_q <= '0;
      wb_valid_q       <= 1'b0;
      wb_session_q     <= '0;
      wb_req_q         <= '0;
    end else begin
      glb_q            <= glb_cfg;
      scfg_wr_valid_q   <= scfg_wr_valid;
      scfg_wr_q         <= scfg_wr;
      mirror_wr_valid_q <= mirror_wr_valid;
      mirror_wr_q       <= mirror_wr;
      seg_fire_q       <= seg_fire;
      seg_session_q    <= seg_session;
      seg_ack_req_q    <= seg_ack_req;
      delack_fire_q    <= delack_fire;
      delack_session_q <= delack_session;
      wb_valid_q       <= wb_valid;
      wb_session_q     <= wb_session;
      wb_req_q         <= {wb_syn, wb_fin, wb_rst, wb_ack, wb_probe};
      if (fin_set_valid) fin_sent_q[fin_set_session] <= 1'b1;
    end
  end

  // ===========================================================================
  // Receive mirror
  // ===========================================================================

  logic           [RXM_LANES-1:0][SESSION_W-1:0] rxm_wr_session;
  tmb_rx_mirror_t [RXM_LANES-1:0]                rxm_wr_rec;
  tmb_rx_mirror_t [ SESSIONS-1:0]                rx_mirror;
  tmb_rx_mirror_t                                sel_rxm;

  always_comb begin
    for (int l = 0; l < RXM_LANES; l++) begin
      rxm_wr_session[l] = rxm_wr[l].session;
      rxm_wr_rec[l]     = rxm_wr[l].rec;
    end
  end

  logic [SESSIONS-1:0] rd_hot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < SESSIONS; e++) rx_mirror[e] <= '0;
    end else begin
      for (int l = 0; l < RXM_LANES; l++) begin
        if (rxm_wr_valid[l]) rx_mirror[rxm_wr_session[l]] <= rxm_wr_rec[l];
      end
    end
  end

  tmb_tcp_table_read #(
      .T    (tmb_rx_mirror_t),
      .LANES(RXM_LANES)
  ) u_ctrl_rxm (
      .clk       (clk),
      .rst_n     (rst_n),
      .entries   (rx_mirror),
      .wr_valid  (rxm_wr_valid),
      .wr_session(rxm_wr_session),
      .wr_data   (rxm_wr_rec),
      .rd_hot    (rd_hot),
      .rd_data   (sel_rxm)
  );

  // ===========================================================================
  // Control copies
  // ===========================================================================

  logic                 rd_valid;
  logic [SESSION_W-1:0] rd_session;
  tmb_sess_cfg_t        sel_cfg;
  tmb_mirror_t          sel_mir;
  // verilator lint_off UNUSEDSIGNAL
  logic                 cfg_ready;
  logic                 mirror_ready;
  // verilator lint_on UNUSEDSIGNAL

  tmb_sess_ram #(
      .T    (tmb_sess_cfg_t),
      .RESET(SESS_CFG_RESET)
  ) u_cfg (
      .clk       (clk),
      .rst_n     (rst_n),
      .ready     (cfg_ready),
      .wr_valid  (scfg_wr_valid_q),
      .wr_session(scfg_wr_q.session),
      .wr_data   (scfg_wr_q.rec),
      .rd_valid  (rd_valid),
      .rd_session(rd_session),
      .rd_data   (sel_cfg)
  );

  tmb_sess_ram #(
      .T(tmb_mirror_t)
  ) u_mirror (
      .clk       (clk),
      .rst_n     (rst_n),
      .ready     (mirror_ready),
      .wr_valid  (mirror_wr_valid_q),
      .wr_session(mirror_wr_q.session),
      .wr_data   (mirror_wr_q.rec),
      .rd_valid  (rd_valid),
      .rd_session(rd_session),
      .rd_data   (sel_mir)
  );

  // ===========================================================================
  // Control segments
  // ===========================================================================

  logic                 delack_arm;
  logic [SESSION_W-1:0] delack_arm_session;
  logic                 st_ack;
  logic                 st_dup;
  logic                 st_rst;

  // Arm bitmap and statistics registers, as tmb_tcp_timer_arm and
  // tmb_tcp_state take these signals
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delack_armed <= '0;
      st_q         <= '0;
    end else begin
      if (delack_arm) delack_armed[delack_arm_session] <= 1'b1;
      st_q <= {st_ack, st_dup, st_rst};
    end
  end

  tmb_tcp_ctrl_tx u_ctrl (
      .clk               (clk),
      .rst_n             (rst_n),
      .glb_cfg           (glb_q),
      .rx_mirror         (rx_mirror),
      .rd_valid          (rd_valid),
      .rd_session        (rd_session),
      .rd_hot            (rd_hot),
      .sel_cfg           (sel_cfg),
      .sel_mir           (sel_mir),
      .sel_rxm           (sel_rxm),
      .fin_sent          (fin_sent_q),
      .ts_now            (ts_now),
      .seg_fire          (seg_fire_q),
      .seg_session       (seg_session_q),
      .seg_ack_req       (seg_ack_req_q),
      .delack_fire       (delack_fire_q),
      .delack_session    (delack_session_q),
      .delack_arm        (delack_arm),
      .delack_arm_session(delack_arm_session),
      .wb_valid          (wb_valid_q),
      .wb_session        (wb_session_q),
      .wb_syn            (wb_req_q[4]),
      .wb_fin            (wb_req_q[3]),
      .wb_rst            (wb_req_q[2]),
      .wb_ack            (wb_req_q[1]),
      .wb_probe          (wb_req_q[0]),
      .pending           (pending),
      .held              (held),
      .ctrl_valid        (ctrl_valid),
      .ctrl_ready        (ctrl_ready),
      .ctrl_desc         (ctrl_desc),
      .ctrl_beat         (ctrl_beat),
      .st_ack            (st_ack),
      .st_dup            (st_dup),
      .st_rst            (st_rst)
  );

endmodule
