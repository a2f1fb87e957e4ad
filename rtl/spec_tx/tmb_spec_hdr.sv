// =============================================================================
// tmb_spec_hdr.sv : session copies and per-context session fields
// =============================================================================

module tmb_spec_hdr
  import tmb_pkg::*;
  import tmb_spec_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    output logic                                          ready,
    // Write-backs of the session copies
    input  logic                                          scfg_wr_valid,
    input  logic           [SESSION_W-1:0]                scfg_wr_session,
    input  tmb_spec_scfg_t                                scfg_wr_data,
    input  logic                                          mirror_wr_valid,
    input  logic           [SESSION_W-1:0]                mirror_wr_session,
    input  tmb_spec_mir_t                                 mirror_wr_data,
    input  logic           [RXM_LANES-1:0]                rxm_wr_valid,
    input  logic           [RXM_LANES-1:0][SESSION_W-1:0] rxm_wr_session,
    input  logic           [RXM_LANES-1:0][    SEQ_W-1:0] rxm_wr_rcv_nxt,
    // Read in admission cycle 0, data in cycle 1
    input  logic                                          rd_valid,
    input  logic           [SESSION_W-1:0]                rd_session,
    output tmb_spec_scfg_t                                rd_scfg,
    output tmb_spec_mrec_t                                rd_mrec,
    // Credit part of the mirror, every session
    output tmb_spec_cred_t [ SESSIONS-1:0]                credit,
    // snd_max of the builder's session, selected one cycle ahead
    input  logic           [SESSION_W-1:0]                bind_session,
    input  logic           [ SESSIONS-1:0]                bind_sel,
    output logic           [    SEQ_W-1:0]                bind_snd_max,
    // Contexts
    input  logic           [ CONTEXTS-1:0]                ctx_live,
    input  logic           [ CONTEXTS-1:0][SESSION_W-1:0] ctx_session,
    output tmb_spec_hdr_t                                 new_hdr,
    output tmb_spec_hdr_t  [ CONTEXTS-1:0]                ctx_hdr
);

  // ===========================================================================
  // Session copies
  // ===========================================================================

  logic           scfg_ready;
  logic           mrec_ready;
  tmb_spec_mrec_t mrec_wr_data;

  assign mrec_wr_data = spec_mrec(mirror_wr_data);
  assign ready        = scfg_ready && mrec_ready;

  tmb_sess_ram #(
      .T      (tmb_spec_scfg_t),
      .ENTRIES(SESSIONS),
      .READS  (1),
      .RESET  (SPEC_SCFG_RESET)
  ) u_scfg_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .ready     (scfg_ready),
      .wr_valid  (scfg_wr_valid),
      .wr_session(scfg_wr_session),
      .wr_data   (scfg_wr_data),
      .rd_valid  (rd_valid),
      .rd_session(rd_session),
      .rd_data   (rd_scfg)
  );

  tmb_sess_ram #(
      .T      (tmb_spec_mrec_t),
      .ENTRIES(SESSIONS),
      .READS  (1),
      .RESET  ('0)
  ) u_mrec_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .ready     (mrec_ready),
      .wr_valid  (mirror_wr_valid),
      .wr_session(mirror_wr_session),
      .wr_data   (mrec_wr_data),
      .rd_valid  (rd_valid),
      .rd_session(rd_session),
      .rd_data   (rd_mrec)
  );

  // rcv_nxt has two write lanes, which a register file cannot take, and is
  // kept in flops. It is selected in cycle 1 by the session read, held
  // decoded, so the request port meets only the decode. The writes are
  // registered at the port with a one-hot select per lane and enter the
  // flops one cycle later, and the select of cycle 1 lays the registered
  // writes over the flops, so it gives every write up to cycle 0, as a
  // registered read would.
  logic [ SESSIONS-1:0][    SEQ_W-1:0] rcv_nxt_q;
  logic [ SESSIONS-1:0]                rd_sel;
  logic [ SESSIONS-1:0]                rd_sel_q;
  logic [    SEQ_W-1:0]                rd_rcv_nxt;
  logic [RXM_LANES-1:0]                rxm_q;
  logic [RXM_LANES-1:0][SESSION_W-1:0] rxm_session_q;
  logic [RXM_LANES-1:0][ SESSIONS-1:0] rxm_sel_q;
  logic [RXM_LANES-1:0][    SEQ_W-1:0] rxm_data_q;
  logic [SESSION_W-1:0]                new_session_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxm_q         <= '0;
      rxm_session_q <= '0;
      rxm_sel_q     <= '0;
      rxm_data_q    <= '0;
    end else begin
      rxm_q         <= rxm_wr_valid;
      rxm_session_q <= rxm_wr_session;
      rxm_data_q    <= rxm_wr_rcv_nxt;
      for (int l = 0; l < RXM_LANES; l++) begin
        for (int s = 0; s < SESSIONS; s++) begin
          rxm_sel_q[l][s] <= rxm_wr_valid[l] && (rxm_wr_session[l] == SESSION_W'(unsigned'(s)));
        end
      end
    end
  end

  // Lane 1 is applied last
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcv_nxt_q <= '0;
    end else begin
      for (int s = 0; s < SESSIONS; s++) begin
        for (int l = 0; l < RXM_LANES; l++) begin
          if (rxm_sel_q[l][s]) rcv_nxt_q[s] <= rxm_data_q[l];
        end
      end
    end
  end

  always_comb begin
    rd_sel = '0;
    rd_sel[rd_session] = 1'b1;
    rd_rcv_nxt = '0;
    for (int s = 0; s < SESSIONS; s++) begin
      rd_rcv_nxt = rd_rcv_nxt | (rcv_nxt_q[s] & {SEQ_W{rd_sel_q[s]}});
    end
    for (int l = 0; l < RXM_LANES; l++) begin
      if (rxm_q[l] && (rxm_session_q[l] == new_session_q)) rd_rcv_nxt = rxm_data_q[l];
    end
  end

  // The decode and the session are taken in every cycle, so the request
  // valid reaches only the register file reads. They are used only in the
  // cycle after a read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rd_sel_q <= '0;
    else rd_sel_q <= rd_sel;
  end

  // The credit table reads these fields of every session in every cycle. A
  // write is registered at the port and enters its entry one cycle later,
  // and the entry is shown with the registered write laid over it, so every
  // reader sees the write on the edge after the broadcast, while the 57
  // enables of each entry and the 64 loads of each data bit come from flops.
  tmb_spec_cred_t [ SESSIONS-1:0] credit_q;
  logic                           cred_wr_q;
  logic           [SESSION_W-1:0] cred_session_q;
  logic           [ SESSIONS-1:0] cred_sel_q;
  tmb_spec_cred_t                 cred_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cred_wr_q      <= 1'b0;
      cred_session_q <= '0;
      cred_sel_q     <= '0;
      cred_data_q    <= '0;
    end else begin
      cred_wr_q      <= mirror_wr_valid;
      cred_session_q <= mirror_wr_session;
      cred_data_q    <= spec_cred(mirror_wr_data);
      for (int s = 0; s < SESSIONS; s++) begin
        cred_sel_q[s] <= mirror_wr_valid && (mirror_wr_session == SESSION_W'(unsigned'(s)));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= '0;
    end else begin
      for (int s = 0; s < SESSIONS; s++) begin
        if (cred_sel_q[s]) credit_q[s] <= cred_data_q;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < SESSIONS; s++) credit[s] = cred_sel_q[s] ? cred_data_q : credit_q[s];
  end

  // snd_max of the builder's session is the entry of the next cycle,
  // registered, with the registered write laid over it, so the port meets
  // none of it
  logic [    SEQ_W-1:0] bind_base_q;
  logic [SESSION_W-1:0] bind_session_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bind_session_q <= '0;
    else bind_session_q <= bind_session;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bind_base_q <= '0;
    end else if (cred_wr_q && (cred_session_q == bind_session)) begin
      bind_base_q <= cred_data_q.snd_max;
    end else begin
      logic [SEQ_W-1:0] snd_max;
      snd_max = '0;
      for (int s = 0; s < SESSIONS; s++) begin
        snd_max = snd_max | (credit_q[s].snd_max & {SEQ_W{bind_sel[s]}});
      end
      bind_base_q <= snd_max;
    end
  end

  assign bind_snd_max = (cred_wr_q && (cred_session_q == bind_session_q)) ?
      cred_data_q.snd_max : bind_base_q;

  // ===========================================================================
  // Record of the session read in cycle 0
  // ===========================================================================

  logic rd_valid_q;

  always_comb begin
    new_hdr            = '0;
    new_hdr.peer_mac   = rd_scfg.peer_mac;
    new_hdr.peer_ip    = rd_scfg.peer_ip;
    new_hdr.peer_port  = rd_scfg.peer_port;
    new_hdr.tag_mode   = rd_scfg.tag_mode;
    new_hdr.vid        = rd_scfg.vid;
    new_hdr.svid       = rd_scfg.svid;
    new_hdr.est        = rd_mrec.est;
    new_hdr.local_port = rd_mrec.local_port;
    new_hdr.ts_recent  = rd_mrec.ts_recent;
    new_hdr.ts_offset  = rd_mrec.ts_offset;
    new_hdr.rcv_nxt    = rd_rcv_nxt;
  end

  // ===========================================================================
  // Copies
  // ===========================================================================

  // A free context takes the record of a read in the cycle after it, so the
  // context that cycle 1 allocates holds its session's fields from the next
  // cycle on. The register file output is defined only in that cycle. Each
  // copy then takes every write to its session on the edge at which the
  // session copy takes it. A mirror or rcv_nxt write is registered with a
  // hit flag per context and laid over the copy until it is written one
  // cycle later, so the port meets only the session compares. A fill takes
  // no overlay, because the registered read already holds the write that
  // the overlay of its cycle carries.
  tmb_spec_hdr_t [CONTEXTS-1:0]                hdr_q;
  tmb_spec_hdr_t [CONTEXTS-1:0]                hdr_view;
  tmb_spec_hdr_t [CONTEXTS-1:0]                hdr_next;
  logic          [CONTEXTS-1:0]                mir_hit;
  logic          [CONTEXTS-1:0]                mir_hit_q;
  logic          [CONTEXTS-1:0][RXM_LANES-1:0] rxm_hit;
  logic          [CONTEXTS-1:0][RXM_LANES-1:0] rxm_hit_q;
  logic                                        mir_est_q;
  logic          [        15:0]                mir_port_q;
  logic          [        31:0]                mir_recent_q;
  logic          [        31:0]                mir_offset_q;

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      logic [SESSION_W-1:0] session;
      session = ctx_live[c] ? ctx_session[c] : new_session_q;
      mir_hit[c] = mirror_wr_valid && (mirror_wr_session == session);
      for (int l = 0; l < RXM_LANES; l++) begin
        rxm_hit[c][l] = rxm_wr_valid[l] && (rxm_wr_session[l] == session);
      end

      hdr_view[c] = hdr_q[c];
      if (mir_hit_q[c]) begin
        hdr_view[c].est        = mir_est_q;
        hdr_view[c].local_port = mir_port_q;
        hdr_view[c].ts_recent  = mir_recent_q;
        hdr_view[c].ts_offset  = mir_offset_q;
      end
      // Lane 1 is applied last, as in the session copy
      for (int l = 0; l < RXM_LANES; l++) begin
        if (rxm_hit_q[c][l]) hdr_view[c].rcv_nxt = rxm_data_q[l];
      end

      hdr_next[c] = (!ctx_live[c] && rd_valid_q) ? new_hdr : hdr_view[c];

      if (scfg_wr_valid && (scfg_wr_session == session)) begin
        hdr_next[c].peer_mac  = scfg_wr_data.peer_mac;
        hdr_next[c].peer_ip   = scfg_wr_data.peer_ip;
        hdr_next[c].peer_port = scfg_wr_data.peer_port;
        hdr_next[c].tag_mode  = scfg_wr_data.tag_mode;
        hdr_next[c].vid       = scfg_wr_data.vid;
        hdr_next[c].svid      = scfg_wr_data.svid;
      end

    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q    <= 1'b0;
      new_session_q <= '0;
      hdr_q         <= '0;
      mir_hit_q     <= '0;
      rxm_hit_q     <= '0;
      mir_est_q     <= 1'b0;
      mir_port_q    <= '0;
      mir_recent_q  <= '0;
      mir_offset_q  <= '0;
    end else begin
      rd_valid_q <= rd_valid;
      new_session_q <= rd_session;
      hdr_q <= hdr_next;
      mir_hit_q <= mir_hit;
      rxm_hit_q <= rxm_hit;
      mir_est_q <= mirror_wr_data.est;
      mir_port_q <= mirror_wr_data.local_port;
      mir_recent_q <= mirror_wr_data.ts_recent;
      mir_offset_q <= mirror_wr_data.ts_offset;
    end
  end

  assign ctx_hdr = hdr_view;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The allocation takes the session of the registered reads
  logic [CONTEXTS-1:0] live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_q <= '0;
    else live_q <= ctx_live;
  end

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_check
    a_alloc_session :
    assert property (@(posedge clk) disable iff (!rst_n)
                     ctx_live[c] && !live_q[c] |-> ctx_session[c] == $past(
        new_session_q
    ))
    else $error("tmb_spec_hdr: context allocated for a session other than the one read");

    a_alloc_after_read :
    assert property (@(posedge clk) disable iff (!rst_n) ctx_live[c] && !live_q[c] |-> $past(
        rd_valid_q
    ))
    else $error("tmb_spec_hdr: context allocated without a read of its session");
  end
`endif

endmodule
