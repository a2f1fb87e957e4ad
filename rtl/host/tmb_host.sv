// =============================================================================
// tmb_host.sv : APB registers, statistics, interrupt and host FIFOs
// =============================================================================

module tmb_host
  import tmb_pkg::*;
  import tmb_host_pkg::*;
#(
    parameter tmb_cfg_t CFG       = TMB_CFG,
    parameter type      TXD_T     = tmb_txd_t,
    parameter type      TXB_T     = tmb_txb_t,
    parameter type      RXB_T     = tmb_rxb_t,
    parameter type      CMD_T     = tmb_cmd_t,
    parameter type      TPL_REQ_T = tmb_tpl_req_t,
    parameter type      TPL_RSP_T = tmb_tpl_rsp_t,
    parameter type      SESS_EV_T = tmb_sess_ev_t,
    parameter type      LOOKUP_T  = tmb_arp_lookup_t,
    parameter type      RESULT_T  = tmb_arp_result_t,
    parameter type      EVENT_T   = tmb_arp_event_t
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    output logic                                     tables_ready,
    input  logic                                     psel,
    input  logic                                     penable,
    input  logic                                     pwrite,
    input  logic             [ APB_ADDR_W-1:0]       paddr,
    input  logic             [           31:0]       pwdata,
    output logic             [           31:0]       prdata,
    output logic                                     pready,
    output logic                                     pslverr,
    output logic                                     irq,
    input  logic                                     htx_tvalid,
    output logic                                     htx_tready,
    input  logic             [           63:0]       htx_tdata,
    input  logic             [            7:0]       htx_tkeep,
    input  logic                                     htx_tlast,
    input  tmb_htx_user_t                            htx_tuser,
    output logic                                     hrx_tvalid,
    input  logic                                     hrx_tready,
    output logic             [           63:0]       hrx_tdata,
    output logic             [            7:0]       hrx_tkeep,
    output logic                                     hrx_tlast,
    output tmb_hrx_user_t                            hrx_tuser,
    output logic                                     host_valid,
    input  logic                                     host_ready,
    output TXD_T                                     host_desc,
    output TXB_T                                     host_beat,
    input  logic                                     raw_rx_valid,
    input  RXB_T                                     raw_rx_beat,
    input  tmb_hrx_user_t                            raw_rx_user,
    output tmb_glb_cfg_t                             glb_cfg,
    output logic                                     scfg_wr_valid,
    output tmb_sess_cfg_wr_t                         scfg_wr,
    input  tmb_tcp_state_e   [   SESSIONS-1:0]       sess_state,
    output logic             [  SESSION_W-1:0]       mir_rd_session,
    // Only the fields shown in the session registers are read.
    // verilator lint_off UNUSEDSIGNAL
    input  tmb_mirror_t                              mir_rd,
    // verilator lint_on UNUSEDSIGNAL
    output logic             [  SESSION_W-1:0]       rxm_rd_session,
    input  tmb_rx_mirror_t                           rxm_rd,
    input  logic             [           63:0]       lfsr_state,
    output logic                                     tpl_req_valid,
    output TPL_REQ_T                                 tpl_req,
    input  logic                                     tpl_rsp_valid,
    input  TPL_RSP_T                                 tpl_rsp,
    output logic                                     cmd_valid,
    input  logic                                     cmd_ready,
    output CMD_T                                     cmd,
    input  logic                                     sess_ev_valid,
    input  SESS_EV_T                                 sess_ev,
    output logic                                     arp_lookup_valid,
    input  logic                                     arp_lookup_ready,
    output LOOKUP_T                                  arp_lookup,
    input  logic                                     arp_result_valid,
    input  RESULT_T                                  arp_result,
    input  logic                                     arp_event_valid,
    input  EVENT_T                                   arp_event,
    input  logic             [ARP_ENTRIES-1:0][47:0] arp_entry_mac,
    output logic             [ARP_ENTRIES-1:0]       arp_entry_in_use,
    input  tmb_stat_t                                stat_ev,
    output tmb_stat_t                                stat_out
);

  // ===========================================================================
  // APB slave
  // ===========================================================================

  tmb_host_req_t                 reg_req;
  logic                          glb_rd;
  logic                          glb_wr;
  logic                          stat_rd;
  logic                          sess_sel;
  logic          [SESSION_W-1:0] sess_port;
  tmb_host_rsp_t                 glb_rsp;
  tmb_host_rsp_t                 stat_rsp;
  logic                          sess_error;
  logic                          sess_cmd_hold;
  CMD_T                          sess_cmd;
  logic          [         31:0] sess_rd_data;
  logic                          apb_cmd_valid;
  logic                          apb_cmd_ready;
  CMD_T                          apb_cmd;

  tmb_host_apb #(
      .TPL_REQ_T(TPL_REQ_T),
      .TPL_RSP_T(TPL_RSP_T),
      .CMD_T    (CMD_T)
  ) u_apb (
      .clk          (clk),
      .rst_n        (rst_n),
      .tables_ready (tables_ready),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .reg_req      (reg_req),
      .glb_rd       (glb_rd),
      .glb_wr       (glb_wr),
      .glb_rsp      (glb_rsp),
      .stat_rd      (stat_rd),
      .stat_rsp     (stat_rsp),
      .sess_sel     (sess_sel),
      .sess_port    (sess_port),
      .sess_error   (sess_error),
      .sess_cmd_hold(sess_cmd_hold),
      .sess_cmd     (sess_cmd),
      .sess_rd_data (sess_rd_data),
      .tpl_req_valid(tpl_req_valid),
      .tpl_req      (tpl_req),
      .tpl_rsp_valid(tpl_rsp_valid),
      .tpl_rsp      (tpl_rsp),
      .cmd_valid    (apb_cmd_valid),
      .cmd_ready    (apb_cmd_ready),
      .cmd          (apb_cmd)
  );

  // ===========================================================================
  // Register blocks
  // ===========================================================================

  logic                          fail_valid;
  logic                          fail_ready;
  logic          [SESSION_W-1:0] fail_session;
  logic          [ SESSIONS-1:0] sess_idle;
  logic          [ SESSIONS-1:0] sess_arp_en;
  tmb_sess_cfg_t                 open_cfg;
  logic                          mac_wr_valid;
  logic                          mac_wr_ready;
  logic          [SESSION_W-1:0] mac_wr_session;
  logic          [         47:0] mac_wr_mac;
  logic          [ SESSIONS-1:0] release_open;

  tmb_host_regs #(
      .SESS_EV_T(SESS_EV_T)
  ) u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .rd_sel        (glb_rd),
      .wr_sel        (glb_wr),
      .req           (reg_req),
      .rsp           (glb_rsp),
      .glb_cfg       (glb_cfg),
      .lfsr_state    (lfsr_state),
      .sess_ev_valid (sess_ev_valid),
      .sess_ev       (sess_ev),
      .arp_ev_valid  (fail_valid),
      .arp_ev_ready  (fail_ready),
      .arp_ev_session(fail_session),
      .irq           (irq)
  );

  tmb_host_sess #(
      .CMD_T(CMD_T)
  ) u_sess (
      .clk           (clk),
      .rst_n         (rst_n),
      .ready         (tables_ready),
      .sel           (sess_sel),
      .cmd_wait      (apb_cmd_valid),
      .port_session  (sess_port),
      .req           (reg_req),
      .error         (sess_error),
      .cmd_hold      (sess_cmd_hold),
      .cmd_next      (sess_cmd),
      .rd_data       (sess_rd_data),
      .scfg_wr_valid (scfg_wr_valid),
      .scfg_wr       (scfg_wr),
      .sess_state    (sess_state),
      .mir_rd_session(mir_rd_session),
      .mir_rd        (mir_rd),
      .rxm_rd_session(rxm_rd_session),
      .rxm_rd        (rxm_rd),
      .idle          (sess_idle),
      .arp_en        (sess_arp_en),
      .open_cfg      (open_cfg),
      .mac_wr_valid  (mac_wr_valid),
      .mac_wr_ready  (mac_wr_ready),
      .mac_wr_session(mac_wr_session),
      .mac_wr_mac    (mac_wr_mac),
      .release_open  (release_open)
  );

  // ===========================================================================
  // Next-hop resolution and the command port
  // ===========================================================================

  logic                 route_arp;
  logic                 open_valid;
  logic                 open_ready;
  logic                 open_cmd_valid;
  logic                 open_cmd_ready;
  logic [SESSION_W-1:0] open_cmd_session;
  logic                 apb_to_tcp;
  logic                 arp_grant;
  logic                 arp_lock_q;

  assign route_arp  = (apb_cmd.op == CMD_OPEN) && sess_arp_en[apb_cmd.session];
  assign open_valid = apb_cmd_valid && route_arp;
  assign apb_to_tcp = apb_cmd_valid && !route_arp;

  tmb_host_arp #(
      .LOOKUP_T(LOOKUP_T),
      .RESULT_T(RESULT_T),
      .EVENT_T (EVENT_T),
      .CMD_T   (CMD_T)
  ) u_arp (
      .clk             (clk),
      .rst_n           (rst_n),
      .glb_cfg         (glb_cfg),
      .open_valid      (open_valid),
      .open_ready      (open_ready),
      .open_session    (apb_cmd.session),
      .host_cmd_valid  (apb_cmd_valid),
      .host_cmd        (apb_cmd),
      .idle            (sess_idle),
      .open_cfg        (open_cfg),
      .lookup_valid    (arp_lookup_valid),
      .lookup_ready    (arp_lookup_ready),
      .lookup          (arp_lookup),
      .result_valid    (arp_result_valid),
      .result          (arp_result),
      .event_valid     (arp_event_valid),
      .entry_event     (arp_event),
      .entry_mac       (arp_entry_mac),
      .entry_in_use    (arp_entry_in_use),
      .mac_wr_valid    (mac_wr_valid),
      .mac_wr_ready    (mac_wr_ready),
      .mac_wr_session  (mac_wr_session),
      .mac_wr_mac      (mac_wr_mac),
      .open_cmd_valid  (open_cmd_valid),
      .open_cmd_ready  (open_cmd_ready),
      .open_cmd_session(open_cmd_session),
      .fail_valid      (fail_valid),
      .fail_ready      (fail_ready),
      .fail_session    (fail_session),
      .release_open    (release_open)
  );

  // A command of the APB slave goes first, unless the resolver's OPEN is
  // already shown and not yet taken
  assign arp_grant      = open_cmd_valid && (arp_lock_q || !apb_to_tcp);
  assign cmd_valid      = arp_grant || apb_to_tcp;
  assign cmd            = arp_grant ? CMD_T'{session: open_cmd_session, op: CMD_OPEN} : apb_cmd;
  assign open_cmd_ready = arp_grant && cmd_ready;
  assign apb_cmd_ready  = route_arp ? open_ready : (!arp_grant && cmd_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arp_lock_q <= 1'b0;
    end else begin
      arp_lock_q <= arp_grant && !cmd_ready;
    end
  end

  tmb_host_stats u_stats (
      .clk    (clk),
      .rst_n  (rst_n),
      .sel    (stat_rd),
      .req    (reg_req),
      .rsp    (stat_rsp),
      .stat_ev(stat_ev)
  );

  // ===========================================================================
  // Host frame FIFOs
  // ===========================================================================

  logic htx_drop;
  logic hrx_drop;

  tmb_host_txfifo #(
      .CFG  (CFG),
      .TXD_T(TXD_T),
      .TXB_T(TXB_T)
  ) u_txfifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .glb_cfg   (glb_cfg),
      .htx_tvalid(htx_tvalid),
      .htx_tready(htx_tready),
      .htx_tdata (htx_tdata),
      .htx_tkeep (htx_tkeep),
      .htx_tlast (htx_tlast),
      .htx_tuser (htx_tuser),
      .host_valid(host_valid),
      .host_ready(host_ready),
      .host_desc (host_desc),
      .host_beat (host_beat),
      .drop      (htx_drop)
  );

  tmb_host_rxfifo #(
      .CFG  (CFG),
      .RXB_T(RXB_T)
  ) u_rxfifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .raw_rx_valid(raw_rx_valid),
      .raw_rx_beat (raw_rx_beat),
      .raw_rx_user (raw_rx_user),
      .hrx_tvalid  (hrx_tvalid),
      .hrx_tready  (hrx_tready),
      .hrx_tdata   (hrx_tdata),
      .hrx_tkeep   (hrx_tkeep),
      .hrx_tlast   (hrx_tlast),
      .hrx_tuser   (hrx_tuser),
      .drop        (hrx_drop)
  );

  // ===========================================================================
  // Own statistics pulses
  // ===========================================================================

  always_comb begin
    stat_out                  = '0;
    stat_out[ST_HOST_TX_DROP] = htx_drop;
    stat_out[ST_RX_HOST_DROP] = hrx_drop;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !pready && !htx_tready && !hrx_tvalid && !host_valid)
  else $error("tmb_host: port active in reset");

  a_ready_after_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) !tables_ready |-> !pready)
  else $error("tmb_host: APB transfer completed during the reset sweep");

  a_stat_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stat_out & ~(tmb_stat_t'(1) << ST_HOST_TX_DROP) & ~(tmb_stat_t'(1) << ST_RX_HOST_DROP)) == '0)
  else $error("tmb_host: pulse on a counter of another unit");

  // The resolver forms the next hop from the APB read port of the table
  a_open_cfg_session :
  assert property (@(posedge clk) disable iff (!rst_n) open_valid |-> apb_cmd.session == mir_rd_session)
  else $error("tmb_host: ARP-mode OPEN read another session's configuration");

  a_fifo_words :
  assert property (@(posedge clk) 1'b1 |-> (CFG.host_fifo_bytes / 8) <= (1 << HOST_ADDR_W))
  else $error("tmb_host: host FIFO larger than its pointers");
`endif

endmodule
