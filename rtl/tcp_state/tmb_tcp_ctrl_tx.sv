// =============================================================================
// tmb_tcp_ctrl_tx.sv : control segment requests and frame builder
// =============================================================================

module tmb_tcp_ctrl_tx
  import tmb_pkg::*;
  import tmb_tcp_pkg::*;
#(
    parameter type TXD_T = tmb_txd_t,
    parameter type TXB_T = tmb_txb_t
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // verilator lint_off UNUSEDSIGNAL
    input  tmb_glb_cfg_t                   glb_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  tmb_rx_mirror_t [ SESSIONS-1:0] rx_mirror,
    // Registered table reads of the selected session
    output logic                           rd_valid,
    output logic           [SESSION_W-1:0] rd_session,
    output logic           [ SESSIONS-1:0] rd_hot,
    input  tmb_sess_cfg_t                  sel_cfg,
    // verilator lint_off UNUSEDSIGNAL
    input  tmb_mirror_t                    sel_mir,
    input  tmb_rx_mirror_t                 sel_rxm,
    // verilator lint_on UNUSEDSIGNAL
    input  logic           [         31:0] ts_now,
    // Stage A of the TCB pipeline
    input  logic                           a_valid,
    // verilator lint_off UNUSEDSIGNAL
    input  tmb_tcp_ctx_t                   a_ctx,
    input  logic                           mirror_wr_valid,
    input  tmb_mirror_wr_t                 mirror_wr,
    // verilator lint_on UNUSEDSIGNAL
    // ACK requests of accepted segments
    input  logic                           seg_fire,
    input  logic           [SESSION_W-1:0] seg_session,
    input  tmb_ack_req_e                   seg_ack_req,
    // Delayed ACK timer
    input  logic                           delack_fire,
    input  logic           [SESSION_W-1:0] delack_session,
    output logic                           delack_arm,
    output logic           [SESSION_W-1:0] delack_arm_session,
    // Requests from write-back
    input  logic                           wb_valid,
    input  logic           [SESSION_W-1:0] wb_session,
    input  logic                           wb_syn,
    input  logic                           wb_fin,
    input  logic                           wb_rst,
    input  logic                           wb_ack,
    input  logic                           wb_probe,
    output logic           [ SESSIONS-1:0] pending,
    output logic           [ SESSIONS-1:0] held,
    // Frame source
    output logic                           ctrl_valid,
    input  logic                           ctrl_ready,
    output TXD_T                           ctrl_desc,
    output TXB_T                           ctrl_beat,
    output logic                           st_ack,
    output logic                           st_dup,
    output logic                           st_rst
);

  localparam int DUP_W = 4;

  // ===========================================================================
  // Per-session requests
  // ===========================================================================

  logic          [ SESSIONS-1:0] req_syn_q;
  logic          [ SESSIONS-1:0] req_fin_q;
  logic          [ SESSIONS-1:0] req_rst_q;
  logic          [ SESSIONS-1:0] req_ack_q;
  logic          [ SESSIONS-1:0] req_probe_q;
  logic          [ SESSIONS-1:0] fin_built_q;
  logic          [    DUP_W-1:0] dup_cnt_q     [SESSIONS];
  logic          [         31:0] dup_ref_q     [SESSIONS];
  logic          [          3:0] delack_cnt_q  [SESSIONS];

  // Selection stage
  logic                          read_valid_q;
  logic                          sel_valid_q;
  logic          [SESSION_W-1:0] sel_session_q;
  logic          [ SESSIONS-1:0] sel_hot_q;
  logic          [SESSION_W-1:0] rr_q;
  logic                          pick_valid;
  logic          [SESSION_W-1:0] pick_session;

  // Decision of the selected session
  tmb_ctrl_seg_e                 decide_type;
  logic                          clr_syn;
  logic                          clr_fin;
  logic                          clr_rst;
  logic                          clr_ack;
  logic                          clr_probe;
  logic                          clr_dup_all;
  logic                          dec_dup;
  logic                          clr_delack;

  always_comb begin
    for (int s = 0; s < SESSIONS; s++) begin
      pending[s] = req_syn_q[s] || req_fin_q[s] || req_rst_q[s] || req_ack_q[s] ||
                   req_probe_q[s] || (dup_cnt_q[s] != '0);
    end
  end

  // Round-robin pick: the lowest pending session at or above rr_q, else the
  // lowest pending session
  always_comb begin
    logic [SESSIONS-1:0] at_or_above;
    logic [ SESSION_W:0] first_hi;
    logic [ SESSION_W:0] first_any;
    for (int s = 0; s < SESSIONS; s++) at_or_above[s] = (SESSION_W'(unsigned'(s)) >= rr_q);
    first_hi     = first_set(pending & at_or_above);
    first_any    = first_set(pending);
    pick_valid   = first_any[SESSION_W];
    pick_session = first_hi[SESSION_W] ? first_hi[SESSION_W-1:0] : first_any[SESSION_W-1:0];
  end

  // The tables are read in the cycle of read_valid_q, at sel_session_q and
  // its one-hot copy, so sel_cfg, sel_mir and sel_rxm hold the entries of
  // sel_session_q whenever sel_valid_q is set.
  assign rd_valid   = read_valid_q;
  assign rd_session = sel_session_q;
  assign rd_hot     = sel_hot_q;

  // Per-session values of the selected session, read through the one-hot
  // copy of sel_session_q so that no select net reaches every entry
  logic                   sel_syn;
  logic                   sel_fin;
  logic                   sel_rst;
  logic                   sel_ack;
  logic                   sel_probe;
  logic                   sel_fin_built;
  logic [     DUP_W-1:0]  sel_dup_cnt;
  logic [          31:0]  sel_dup_ref;

  always_comb begin
    sel_syn       = |(req_syn_q & sel_hot_q);
    sel_fin       = |(req_fin_q & sel_hot_q);
    sel_rst       = |(req_rst_q & sel_hot_q);
    sel_ack       = |(req_ack_q & sel_hot_q);
    sel_probe     = |(req_probe_q & sel_hot_q);
    sel_fin_built = |(fin_built_q & sel_hot_q);
    for (int b = 0; b < DUP_W; b++) begin
      logic [SESSIONS-1:0] column;
      for (int s = 0; s < SESSIONS; s++) column[s] = dup_cnt_q[s][b];
      sel_dup_cnt[b] = |(column & sel_hot_q);
    end
    for (int b = 0; b < 32; b++) begin
      logic [SESSIONS-1:0] column;
      for (int s = 0; s < SESSIONS; s++) column[s] = dup_ref_q[s][b];
      sel_dup_ref[b] = |(column & sel_hot_q);
    end
  end

  // Frame type of the selected session
  always_comb begin
    tmb_tcp_state_e st;
    logic dup_live;
    st = sel_mir.state;
    dup_live    = (sel_dup_cnt != '0) && (sel_dup_ref == sel_rxm.rcv_nxt);
    decide_type = SEG_NONE;
    clr_syn = 1'b0;
    clr_fin = 1'b0;
    clr_rst = 1'b0;
    clr_ack = 1'b0;
    clr_probe = 1'b0;
    clr_dup_all = 1'b0;
    dec_dup = 1'b0;
    clr_delack = 1'b0;
    if (sel_rst) begin
      decide_type = SEG_RST;
      clr_rst     = 1'b1;
    end else if (st == TCP_CLOSED) begin
      clr_syn     = 1'b1;
      clr_fin     = 1'b1;
      clr_ack     = 1'b1;
      clr_probe   = 1'b1;
      clr_dup_all = 1'b1;
      clr_delack  = 1'b1;
    end else if (st == TCP_SYN_SENT) begin
      decide_type = sel_syn ? SEG_SYN : SEG_NONE;
      clr_syn     = 1'b1;
      clr_ack     = 1'b1;
      clr_probe   = 1'b1;
      clr_dup_all = 1'b1;
      clr_delack  = 1'b1;
    end else begin
      clr_syn = 1'b1;
      // The duplicate count is dropped once rcv_nxt has moved
      if (!dup_live) clr_dup_all = 1'b1;
      if (sel_fin) begin
        decide_type = SEG_FIN;
        clr_fin     = 1'b1;
        clr_ack     = 1'b1;
        clr_delack  = 1'b1;
      end else if (dup_live) begin
        decide_type = SEG_DUP;
        dec_dup     = 1'b1;
        clr_ack     = 1'b1;
        clr_delack  = 1'b1;
      end else if (sel_ack) begin
        decide_type = SEG_ACK;
        clr_ack     = 1'b1;
        clr_delack  = 1'b1;
      end else if (sel_probe) begin
        decide_type = SEG_PROBE;
        clr_probe   = 1'b1;
        clr_ack     = 1'b1;
        clr_delack  = 1'b1;
      end
    end
  end

  // Duplicate count of the segment's session after this cycle's consume
  logic [DUP_W-1:0] seg_dup_base;
  logic             seg_consumed;

  assign seg_consumed = sel_valid_q && (sel_session_q == seg_session);
  assign seg_dup_base = (seg_consumed && clr_dup_all) ? '0 :
                        (seg_consumed && dec_dup) ? dup_cnt_q[seg_session] - 1'b1 :
                        dup_cnt_q[seg_session];

  // Delayed ACK counting
  logic [3:0] seg_delack_next;
  logic       seg_delack_now;

  assign seg_delack_next = (delack_cnt_q[seg_session] == 4'hF) ? 4'hF :
                           delack_cnt_q[seg_session] + 4'd1;
  assign seg_delack_now = ({1'b0, seg_delack_next} >= {1'b0, glb_cfg.delack_segs});
  assign delack_arm = seg_fire && (seg_ack_req == ACKREQ_DELAYED) && !seg_delack_now &&
                      (delack_cnt_q[seg_session] == '0);
  assign delack_arm_session = seg_session;

  // FIN served for the connection. The flag outlives the close and is
  // cleared only by the open, so an RST built after the write-back that
  // closed its session still carries the FIN of the connection it resets.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_built_q <= '0;
    end else begin
      if (sel_valid_q && decide_type == SEG_FIN) fin_built_q <= fin_built_q | sel_hot_q;
      if (mirror_wr_valid && mirror_wr.rec.state == TCP_SYN_SENT) begin
        fin_built_q[mirror_wr.session] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_syn_q   <= '0;
      req_fin_q   <= '0;
      req_rst_q   <= '0;
      req_ack_q   <= '0;
      req_probe_q <= '0;
      for (int s = 0; s < SESSIONS; s++) begin
        dup_cnt_q[s]    <= '0;
        dup_ref_q[s]    <= '0;
        delack_cnt_q[s] <= '0;
      end
    end else begin
      // Consume for the selected session
      for (int s = 0; s < SESSIONS; s++) begin
        if (sel_valid_q && sel_hot_q[s]) begin
          if (clr_syn) req_syn_q[s] <= 1'b0;
          if (clr_fin) req_fin_q[s] <= 1'b0;
          if (clr_rst) req_rst_q[s] <= 1'b0;
          if (clr_ack) req_ack_q[s] <= 1'b0;
          if (clr_probe) req_probe_q[s] <= 1'b0;
          if (clr_delack) delack_cnt_q[s] <= '0;
          if (clr_dup_all) dup_cnt_q[s] <= '0;
          else if (dec_dup) dup_cnt_q[s] <= sel_dup_cnt - 1'b1;
        end
      end

      // Segment ACK requests
      if (seg_fire) begin
        case (seg_ack_req)
          ACKREQ_NOW: req_ack_q[seg_session] <= 1'b1;
          ACKREQ_DUP: begin
            if (seg_dup_base == '0) begin
              dup_cnt_q[seg_session] <= DUP_W'(1);
              dup_ref_q[seg_session] <= rx_mirror[seg_session].rcv_nxt;
            end else if (seg_dup_base != '1) begin
              dup_cnt_q[seg_session] <= seg_dup_base + 1'b1;
            end else begin
              dup_cnt_q[seg_session] <= seg_dup_base;
            end
          end
          ACKREQ_DELAYED: begin
            delack_cnt_q[seg_session] <= seg_delack_next;
            if (seg_delack_now) req_ack_q[seg_session] <= 1'b1;
          end
          default: ;
        endcase
      end

      // Delayed ACK expiry
      if (delack_fire && delack_cnt_q[delack_session] != '0) begin
        req_ack_q[delack_session] <= 1'b1;
      end

      // Write-back requests
      if (wb_valid) begin
        if (wb_syn) req_syn_q[wb_session] <= 1'b1;
        if (wb_fin) req_fin_q[wb_session] <= 1'b1;
        if (wb_rst) req_rst_q[wb_session] <= 1'b1;
        if (wb_ack) req_ack_q[wb_session] <= 1'b1;
        if (wb_probe) req_probe_q[wb_session] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Timestamp echo
  // ===========================================================================

  // A segment writes its TSval to ts_recent at its write-back, after the ACK
  // it requests has been gathered. The TSval of every segment that updates
  // ts_recent is therefore carried beside the pipeline from stage B to the
  // write-back, and the gather takes it in place of the mirror's ts_recent.
  // A session has at most one event in the pipeline, so at most one stage
  // matches, and the control copy of the mirror holds every write-back up to
  // the cycle before the gather.
  localparam int ECHO_STAGES = 5;

  typedef struct packed {
    logic                 valid;
    logic [SESSION_W-1:0] session;
    logic [31:0]          tsval;
  } echo_t;

  echo_t                   echo_q     [ECHO_STAGES];
  logic                    a_synced;
  logic                    a_newer;
  logic                    a_echo;
  logic  [ECHO_STAGES-1:0] echo_hit;
  logic  [           31:0] echo_tsval;

  // Same test as the ts_recent update of stage B
  assign a_synced = (a_ctx.mir.state != TCP_CLOSED) && (a_ctx.mir.state != TCP_SYN_SENT);
  assign a_newer  = seq_le(a_ctx.mir.ts_recent, a_ctx.ev.seg.opts.tsval);
  assign a_echo   = a_valid && (a_ctx.ev.kind == EV_SEG) && a_synced && a_ctx.ev.seg.accepted &&
                    a_ctx.mir.ts_ok && a_ctx.ev.seg.opts.ts_valid && a_newer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < ECHO_STAGES; i++) echo_q[i] <= '0;
    end else begin
      echo_q[0].valid   <= a_echo;
      echo_q[0].session <= a_ctx.ev.session;
      echo_q[0].tsval   <= a_ctx.ev.seg.opts.tsval;
      for (int i = 1; i < ECHO_STAGES; i++) echo_q[i] <= echo_q[i-1];
    end
  end

  always_comb begin
    echo_tsval = '0;
    for (int i = 0; i < ECHO_STAGES; i++) begin
      echo_hit[i] = echo_q[i].valid && (echo_q[i].session == sel_session_q);
      echo_tsval  = echo_tsval | ({32{echo_hit[i]}} & echo_q[i].tsval);
    end
  end

  // ===========================================================================
  // Selection and gather
  // ===========================================================================

  logic             building;
  logic             gather_valid;
  tmb_ctrl_gather_t gather;

  // A new frame is started only when no other is being built, so at most two
  // frames (one offered, one complete) carry a receive state older than now.
  // A pick spends one cycle in the read stage while the tables are read, and
  // the builder takes the selected session in its decision cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q  <= 1'b0;
      sel_valid_q   <= 1'b0;
      sel_session_q <= '0;
      sel_hot_q     <= SESSIONS'(1'b1);
      rr_q          <= '0;
    end else begin
      read_valid_q <= 1'b0;
      sel_valid_q  <= read_valid_q;
      if (!read_valid_q && !sel_valid_q && pick_valid && !building) begin
        read_valid_q  <= 1'b1;
        sel_session_q <= pick_session;
        sel_hot_q     <= SESSIONS'(1'b1) << pick_session;
        rr_q          <= pick_session + 1'b1;
      end
    end
  end

  assign gather_valid = sel_valid_q && (decide_type != SEG_NONE);

  always_comb begin
    gather = '0;
    gather.kind = decide_type;
    gather.session = sel_session_q;
    gather.dst_mac = sel_cfg.peer_mac;
    gather.src_mac = glb_cfg.local_mac;
    gather.src_ip = glb_cfg.local_ip;
    gather.dst_ip = sel_cfg.peer_ip;
    gather.src_port = sel_mir.local_port;
    gather.dst_port = sel_cfg.peer_port;
    gather.snd_una = sel_mir.snd_una;
    gather.snd_max = sel_mir.snd_max;
    gather.fin_sent = sel_fin_built;
    gather.rcv_nxt = sel_rxm.rcv_nxt;
    gather.ts_now = ts_now;
    gather.ts_offset = sel_mir.ts_offset;
    gather.ts_recent = (echo_hit != '0) ? echo_tsval : sel_mir.ts_recent;
    gather.ts_opt    = (decide_type == SEG_SYN) ? sel_cfg.ts_en :
                        (decide_type == SEG_RST) ? 1'b0 : sel_mir.ts_ok;
    gather.ws_opt = sel_cfg.ws_en;
    gather.mss = glb_cfg.mss;
    gather.wscale = glb_cfg.wscale;
    gather.window = glb_cfg.rcv_window;
    gather.prio = glb_cfg.urgency[sel_cfg.urgency];
    gather.dscp_en = glb_cfg.dscp_en;
    gather.scfg = sel_cfg;
  end

  // ===========================================================================
  // Frames held per session
  // ===========================================================================

  // A frame is counted from its gather until its last beat leaves. The open
  // event waits on the count, so a frame built for a connection that was
  // reset never leaves after the session is opened again.
  localparam int HELD_W = 2;

  logic [HELD_W-1:0] held_q   [SESSIONS];
  logic              held_in;
  logic              held_out;

  assign held_in  = gather_valid;
  assign held_out = ctrl_valid && ctrl_ready && ctrl_beat.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < SESSIONS; s++) held_q[s] <= '0;
    end else begin
      for (int s = 0; s < SESSIONS; s++) begin
        case ({
          held_in && sel_hot_q[s],
          held_out && (ctrl_desc.session == SESSION_W'(unsigned'(s)))
        })
          2'b10:   held_q[s] <= held_q[s] + 1'b1;
          2'b01:   held_q[s] <= held_q[s] - 1'b1;
          default: ;
        endcase
      end
    end
  end

  always_comb begin
    for (int s = 0; s < SESSIONS; s++) held[s] = (held_q[s] != '0);
  end

  // ===========================================================================
  // Frame builder
  // ===========================================================================

  tmb_tcp_ctrl_build #(
      .TXD_T(TXD_T),
      .TXB_T(TXB_T)
  ) u_build (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (gather_valid),
      .in_fields (gather),
      .building  (building),
      .ctrl_valid(ctrl_valid),
      .ctrl_ready(ctrl_ready),
      .ctrl_desc (ctrl_desc),
      .ctrl_beat (ctrl_beat),
      .st_ack    (st_ack),
      .st_dup    (st_dup),
      .st_rst    (st_rst)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The builder holds at most one frame in its stages and one offered
  for (genvar s = 0; s < SESSIONS; s++) begin : g_held_asserts
    a_held_bound :
    assert property (@(posedge clk) disable iff (!rst_n) held_q[s] <= HELD_W'(2'd2))
    else $error("tmb_tcp_ctrl_tx: more than two frames held for session %0d", s);
  end

  // An open waits until no control request of its session is pending, and a
  // FIN is requested only outside SYN_SENT, so none can be pending there.
  a_no_fin_in_syn_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sel_valid_q && sel_mir.state == TCP_SYN_SENT |-> !sel_fin)
  else $error("tmb_tcp_ctrl_tx: FIN pending in SYN_SENT");

  // fin of an ACK comes from fin_built_q, which equals the FIN-sent bit of
  // the pipeline only because the FIN is served first
  a_ack_after_fin :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sel_valid_q && (decide_type == SEG_ACK || decide_type == SEG_DUP) |-> !sel_fin)
  else $error("tmb_tcp_ctrl_tx: ACK served while a FIN request is pending");

  a_sel_hot :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sel_hot_q == (SESSIONS'(1'b1) << sel_session_q))
  else $error("tmb_tcp_ctrl_tx: one-hot selection differs from the session");

  a_pick_idle :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid_q |-> !building)
  else $error("tmb_tcp_ctrl_tx: session picked while a frame is built");

  a_echo_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(echo_hit))
  else $error("tmb_tcp_ctrl_tx: two echo stages hold the selected session");

  // The carried TSval is the ts_recent that the write-back writes
  a_echo_written :
  assert property (@(posedge clk) disable iff (!rst_n) echo_q[ECHO_STAGES-1].valid |->
      mirror_wr_valid && mirror_wr.session == echo_q[ECHO_STAGES-1].session &&
      mirror_wr.rec.ts_recent == echo_q[ECHO_STAGES-1].tsval)
  else $error("tmb_tcp_ctrl_tx: echoed TSval differs from the written ts_recent");
`endif

endmodule
