// =============================================================================
// tmb_tcp_tables.sv : session configuration and mirror copies
// =============================================================================

module tmb_tcp_tables
  import tmb_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    output logic                                    ready,
    // Write broadcasts
    input  logic                                    scfg_wr_valid,
    input  tmb_sess_cfg_wr_t                        scfg_wr,
    input  logic              [RXM_LANES-1:0]       rxm_wr_valid,
    input  tmb_rx_mirror_wr_t [RXM_LANES-1:0]       rxm_wr,
    input  logic                                    mirror_wr_valid,
    input  tmb_mirror_wr_t                          mirror_wr,
    // Flops seen for every session
    output tmb_tcp_state_e    [ SESSIONS-1:0]       sess_state,
    output logic              [ SESSIONS-1:0][31:0] key_peer_ip,
    output logic              [ SESSIONS-1:0][15:0] key_peer_port,
    output logic              [ SESSIONS-1:0][15:0] key_local_port,
    output tmb_rx_mirror_t    [ SESSIONS-1:0]       rx_mirror,
    // Issue read, data in stage A. The flop tables are read in stage A
    // itself, at the registered one-hot session of the event.
    input  logic                                    issue_valid,
    input  logic              [SESSION_W-1:0]       issue_session,
    input  logic              [ SESSIONS-1:0]       a_hot,
    output logic                                    issue_ts_en,
    output logic                                    issue_ws_en,
    output tmb_mirror_t                             issue_mir,
    output logic              [    SEQ_W-1:0]       issue_rcv_nxt,
    // Control read, data in the decision cycle
    input  logic                                    ctrl_valid,
    input  logic              [SESSION_W-1:0]       ctrl_session,
    input  logic              [ SESSIONS-1:0]       ctrl_hot,
    output tmb_sess_cfg_t                           ctrl_cfg,
    output tmb_mirror_t                             ctrl_mir,
    output tmb_rx_mirror_t                          ctrl_rxm,
    // Host read, entry as it stood in the read cycle
    input  logic              [SESSION_W-1:0]       mir_rd_session,
    output tmb_mirror_t                             mir_rd
);

  localparam int OPT_W = 2;
  localparam int READ_ISSUE = 0;
  localparam int READ_CTRL = 1;

  // ===========================================================================
  // Flop tables
  // ===========================================================================

  // State and the 4-tuple are compared against every session at once, and
  // the two option enables are too narrow for a register file.
  logic [SESSIONS-1:0][OPT_W-1:0] opt_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sess_state     <= '{default: TCP_CLOSED};
      key_peer_ip    <= '0;
      key_peer_port  <= '0;
      key_local_port <= '0;
      for (int s = 0; s < SESSIONS; s++) opt_q[s] <= {SESS_CFG_RESET.ts_en, SESS_CFG_RESET.ws_en};
    end else begin
      if (scfg_wr_valid) begin
        key_peer_ip[scfg_wr.session]   <= scfg_wr.rec.peer_ip;
        key_peer_port[scfg_wr.session] <= scfg_wr.rec.peer_port;
        opt_q[scfg_wr.session]         <= {scfg_wr.rec.ts_en, scfg_wr.rec.ws_en};
      end
      if (mirror_wr_valid) begin
        sess_state[mirror_wr.session]     <= mirror_wr.rec.state;
        key_local_port[mirror_wr.session] <= mirror_wr.rec.local_port;
      end
    end
  end

  // Receive mirror, lanes applied in index order so the highest lane wins
  logic           [RXM_LANES-1:0][SESSION_W-1:0] rxm_wr_session;
  tmb_rx_mirror_t [RXM_LANES-1:0]                rxm_wr_rec;

  always_comb begin
    for (int l = 0; l < RXM_LANES; l++) begin
      rxm_wr_session[l] = rxm_wr[l].session;
      rxm_wr_rec[l]     = rxm_wr[l].rec;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_mirror <= '0;
    end else begin
      for (int l = 0; l < RXM_LANES; l++) begin
        if (rxm_wr_valid[l]) rx_mirror[rxm_wr_session[l]] <= rxm_wr_rec[l];
      end
    end
  end

  // ===========================================================================
  // Issue and control reads
  // ===========================================================================

  logic                    mirror_ready;
  logic                    cfg_ready;
  logic                    host_ready;
  logic        [OPT_W-1:0] issue_opt;
  tmb_mirror_t [      1:0] mir_rdata;

  // The issue port has no bypass, because no write-back meets the issue of
  // its own session (a_read_no_write of tmb_sess_ram)
  tmb_sess_ram #(
      .T     (tmb_mirror_t),
      .READS (2),
      .BYPASS(2'b10)
  ) u_mirror (
      .clk       (clk),
      .rst_n     (rst_n),
      .ready     (mirror_ready),
      .wr_valid  (mirror_wr_valid),
      .wr_session(mirror_wr.session),
      .wr_data   (mirror_wr.rec),
      .rd_valid  ({ctrl_valid, issue_valid}),
      .rd_session({ctrl_session, issue_session}),
      .rd_data   (mir_rdata)
  );

  assign issue_mir = mir_rdata[READ_ISSUE];
  assign ctrl_mir  = mir_rdata[READ_CTRL];

  tmb_sess_ram #(
      .T    (tmb_sess_cfg_t),
      .RESET(SESS_CFG_RESET)
  ) u_cfg (
      .clk       (clk),
      .rst_n     (rst_n),
      .ready     (cfg_ready),
      .wr_valid  (scfg_wr_valid),
      .wr_session(scfg_wr.session),
      .wr_data   (scfg_wr.rec),
      .rd_valid  (ctrl_valid),
      .rd_session(ctrl_session),
      .rd_data   (ctrl_cfg)
  );

  // Option enables and rcv_nxt of the event's session, the latter for the
  // retransmitted FIN in TIME_WAIT. A flop read in stage A sees the writes of
  // the issue cycle, as a registered read at issue would, and keeps the late
  // issue select off these tables.
  always_comb begin
    logic [SESSIONS-1:0] column;
    for (int b = 0; b < OPT_W; b++) begin
      for (int s = 0; s < SESSIONS; s++) column[s] = opt_q[s][b];
      issue_opt[b] = |(column & a_hot);
    end
    for (int b = 0; b < SEQ_W; b++) begin
      for (int s = 0; s < SESSIONS; s++) column[s] = rx_mirror[s].rcv_nxt[b];
      issue_rcv_nxt[b] = |(column & a_hot);
    end
  end

  assign issue_ts_en = issue_opt[1];
  assign issue_ws_en = issue_opt[0];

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
      .rd_hot    (ctrl_hot),
      .rd_data   (ctrl_rxm)
  );

  // ===========================================================================
  // Host read
  // ===========================================================================

  // The host copy takes each write one cycle late. Its registered read then
  // returns the entry as it stood in the read cycle, without the write-back
  // of that cycle, because the APB read of connection state is defined so.
  logic           host_wr_valid_q;
  tmb_mirror_wr_t host_wr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_wr_valid_q <= 1'b0;
      host_wr_q       <= '0;
    end else begin
      host_wr_valid_q <= mirror_wr_valid;
      if (mirror_wr_valid) host_wr_q <= mirror_wr;
    end
  end

  // mir_rd leaves on ports spread along the die edge, so the bypass select
  // is kept in four copies, each near its slice
  tmb_sess_ram #(
      .T         (tmb_mirror_t),
      .HIT_COPIES(4)
  ) u_host_mirror (
      .clk       (clk),
      .rst_n     (rst_n),
      .ready     (host_ready),
      .wr_valid  (host_wr_valid_q),
      .wr_session(host_wr_q.session),
      .wr_data   (host_wr_q.rec),
      .rd_valid  (host_ready),
      .rd_session(mir_rd_session),
      .rd_data   (mir_rd)
  );

  assign ready = mirror_ready && cfg_ready && host_ready;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Every copy sweeps from the same reset, so all are ready together
  a_ready_together :
  assert property (@(posedge clk) disable iff (!rst_n)
                   mirror_ready == cfg_ready && cfg_ready == host_ready)
  else $error("tmb_tcp_tables: copies left the reset sweep in different cycles");

  a_stage_a_index :
  assert property (@(posedge clk) disable iff (!rst_n)
                   issue_valid |=> a_hot == (SESSIONS'(1'b1) << $past(
      issue_session
  )))
  else $error("tmb_tcp_tables: stage A one-hot select differs from the issue index");

  a_ctrl_index :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ctrl_valid |-> ctrl_hot == (SESSIONS'(1'b1) << ctrl_session))
  else $error("tmb_tcp_tables: control index and one-hot select differ");
`endif

endmodule
