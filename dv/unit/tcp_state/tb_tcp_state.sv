// =============================================================================
// tb_tcp_state.sv : connection state unit test with a small peer
// =============================================================================

module tb_tcp_state;
  import tmb_pkg::*;

  localparam int TS_DIV = 8;  // cycles per tick of the driven ts_now
  localparam int NCYC = 1 << 20;  // LFSR history length
  localparam logic [63:0] LFSR_RESET = 64'h5DEE_CE66_D1CE_4E5B;
  localparam int TAPS[4] = '{64, 45, 31, 14};
  localparam int RING = 4096;
  localparam int SWEEP_CYCLES = SESSIONS + 1;  // reset sweep of the session tables

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                              clk = 1'b0;
  logic                              rst_n = 1'b0;
  tmb_glb_cfg_t                      glb_cfg;
  logic                              scfg_wr_valid;
  tmb_sess_cfg_wr_t                  scfg_wr;
  logic                              cmd_valid;
  logic                              cmd_ready;
  tmb_cmd_t                          cmd;
  logic                              sess_ev_valid;
  tmb_sess_ev_t                      sess_ev;
  logic                              seg_valid;
  logic                              seg_ready;
  tmb_seg_t                          seg;
  logic              [RXM_LANES-1:0] rxm_wr_valid;
  tmb_rx_mirror_wr_t [RXM_LANES-1:0] rxm_wr;
  logic                              rx_ctl_valid;
  tmb_rx_ctl_t                       rx_ctl;
  logic                              cam_wr_valid;
  tmb_cam_wr_t                       cam_wr;
  logic                              commit_valid;
  logic                              commit_ready;
  tmb_commit_t                       commit;
  logic                              commit_wb_valid;
  tmb_commit_wb_t                    commit_wb;
  logic              [ SESSIONS-1:0] spec_busy;
  logic                              timer_cmd_valid;
  tmb_timer_cmd_t                    timer_cmd;
  logic                              timer_exp_valid;
  logic                              timer_exp_ready;
  tmb_timer_exp_t                    timer_exp;
  logic              [         31:0] ts_now;
  logic                              retx_req_valid;
  logic                              retx_req_ready;
  tmb_retx_req_t                     retx_req;
  tmb_retx_pin_t                     retx_pin;
  logic                              ctrl_valid;
  logic                              ctrl_ready;
  tmb_txd_t                          ctrl_desc;
  tmb_txb_t                          ctrl_beat;
  logic                              mirror_wr_valid;
  tmb_mirror_wr_t                    mirror_wr;
  tmb_tcp_state_e    [ SESSIONS-1:0] sess_state;
  logic              [SESSION_W-1:0] mir_rd_session;
  tmb_mirror_t                       mir_rd;
  logic              [         63:0] lfsr_state;
  tmb_stat_t                         stat_out;

  always #5 clk = !clk;

  tmb_tcp_state u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .glb_cfg        (glb_cfg),
      .scfg_wr_valid  (scfg_wr_valid),
      .scfg_wr        (scfg_wr),
      .cmd_valid      (cmd_valid),
      .cmd_ready      (cmd_ready),
      .cmd            (cmd),
      .sess_ev_valid  (sess_ev_valid),
      .sess_ev        (sess_ev),
      .seg_valid      (seg_valid),
      .seg_ready      (seg_ready),
      .seg            (seg),
      .rxm_wr_valid   (rxm_wr_valid),
      .rxm_wr         (rxm_wr),
      .rx_ctl_valid   (rx_ctl_valid),
      .rx_ctl         (rx_ctl),
      .cam_wr_valid   (cam_wr_valid),
      .cam_wr         (cam_wr),
      .commit_valid   (commit_valid),
      .commit_ready   (commit_ready),
      .commit         (commit),
      .commit_wb_valid(commit_wb_valid),
      .commit_wb      (commit_wb),
      .spec_busy      (spec_busy),
      .timer_cmd_valid(timer_cmd_valid),
      .timer_cmd      (timer_cmd),
      .timer_exp_valid(timer_exp_valid),
      .timer_exp_ready(timer_exp_ready),
      .timer_exp      (timer_exp),
      .ts_now         (ts_now),
      .retx_req_valid (retx_req_valid),
      .retx_req_ready (retx_req_ready),
      .retx_req       (retx_req),
      .retx_pin       (retx_pin),
      .ctrl_valid     (ctrl_valid),
      .ctrl_ready     (ctrl_ready),
      .ctrl_desc      (ctrl_desc),
      .ctrl_beat      (ctrl_beat),
      .mirror_wr_valid(mirror_wr_valid),
      .mirror_wr      (mirror_wr),
      .sess_state     (sess_state),
      .mir_rd_session (mir_rd_session),
      .mir_rd         (mir_rd),
      .lfsr_state     (lfsr_state),
      .stat_out       (stat_out)
  );

  // ===========================================================================
  // Session tables
  // ===========================================================================

  // The testbench owns the configuration and receive tables as tmb_host and
  // tmb_tcp_rx do, and sends each write on the edge its own entry takes it.
  tmb_sess_cfg_t     [SESSIONS-1:0] sess_cfg;
  tmb_rx_mirror_t    [SESSIONS-1:0] rx_mirror;
  tmb_sess_cfg_t                    sess_cfg_init[SESSIONS];
  logic                             tb_rxm_valid;
  tmb_rx_mirror_wr_t                tb_rxm;

  // Lane 0 carries testbench writes, lane 1 the rx_ctl OPEN in the cycle
  // after it arrives, as tmb_tcp_rx applies it. OPEN clears fin_rcvd.
  logic                             rx_ctl_valid_q;
  tmb_rx_ctl_t                      rx_ctl_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_ctl_valid_q <= 1'b0;
      rx_ctl_q       <= '0;
    end else begin
      rx_ctl_valid_q <= rx_ctl_valid;
      rx_ctl_q       <= rx_ctl;
    end
  end

  assign rxm_wr_valid[0]        = tb_rxm_valid;
  assign rxm_wr[0]              = tb_rxm;
  assign rxm_wr_valid[1]        = rx_ctl_valid_q && (rx_ctl_q.op == RXCTL_OPEN);
  assign rxm_wr[1].session      = rx_ctl_q.session;
  assign rxm_wr[1].rec.rcv_nxt  = rx_ctl_q.rcv_nxt;
  assign rxm_wr[1].rec.fin_rcvd = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < SESSIONS; s++) begin
        sess_cfg[s]  <= SESS_CFG_RESET;
        rx_mirror[s] <= '0;
      end
    end else begin
      if (scfg_wr_valid) sess_cfg[scfg_wr.session] <= scfg_wr.rec;
      for (int l = 0; l < RXM_LANES; l++) begin
        if (rxm_wr_valid[l]) rx_mirror[rxm_wr[l].session] <= rxm_wr[l].rec;
      end
    end
  end

  task automatic write_sess_cfg(int s, tmb_sess_cfg_t rec);
    scfg_wr_valid   = 1'b1;
    scfg_wr.session = SESSION_W'(s);
    scfg_wr.rec     = rec;
    @(posedge clk);
    #1;
    scfg_wr_valid = 1'b0;
  endtask

  task automatic write_rcv_nxt(int s, int unsigned rcv_nxt);
    tb_rxm_valid       = 1'b1;
    tb_rxm.session     = SESSION_W'(s);
    tb_rxm.rec         = rx_mirror[s];
    tb_rxm.rec.rcv_nxt = rcv_nxt;
    @(posedge clk);
    #1;
    tb_rxm_valid = 1'b0;
  endtask

  // A FIN taken moves the receive point past it and sets fin_rcvd
  task automatic write_fin_rcvd(int s, int unsigned rcv_nxt);
    tb_rxm_valid        = 1'b1;
    tb_rxm.session      = SESSION_W'(s);
    tb_rxm.rec.rcv_nxt  = rcv_nxt;
    tb_rxm.rec.fin_rcvd = 1'b1;
    @(posedge clk);
    #1;
    tb_rxm_valid = 1'b0;
  endtask

  // Mirror copy, loaded from the broadcast like those of the other units
  tmb_mirror_t [SESSIONS-1:0] mirror;

  tmb_sess_table #(
      .T      (tmb_mirror_t),
      .ENTRIES(SESSIONS),
      .LANES  (1),
      .RESET  ('0)
  ) u_mirror_copy (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_valid  (mirror_wr_valid),
      .wr_session(mirror_wr.session),
      .wr_data   (mirror_wr.rec),
      .entries   (mirror),
      .rd_session('0),
      .rd_data   ()
  );

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  int errors = 0;
  int checks = 0;
  longint cyc;

  task automatic fail(string msg);
    $display("ERROR @%0d: %s", cyc, msg);
    errors++;
  endtask

  task automatic check(bit cond, string msg);
    checks++;
    if (!cond) fail(msg);
  endtask

  // Independent LFSR: feedback from the tap list, one bit per cycle
  logic [63:0] lfsr_hist[];

  function automatic logic [63:0] lfsr_step(logic [63:0] st);
    logic fb;
    fb = 1'b0;
    foreach (TAPS[i]) fb ^= st[TAPS[i]-1];
    return {st[62:0], fb};
  endfunction

  function automatic logic [31:0] usec4_at(longint t);
    return 32'((2 * t + 1) / 3125);
  endfunction

  // ===========================================================================
  // Monitors
  // ===========================================================================

  typedef struct {
    byte unsigned b[$];
    tmb_txd_t     desc;
    longint       at;
  } frame_t;

  typedef struct {
    longint         at;
    tmb_timer_cmd_t c;
  } tcmd_t;

  typedef struct {
    longint        at;
    tmb_retx_req_t r;
  } retx_t;

  frame_t       frames       [       $];
  frame_t       cur_frame;
  bit           in_frame;
  bit           ctrl_hold;
  bit           ctrl_drop;
  tcmd_t        tcmds        [       $];
  retx_t        retxs        [       $];
  tmb_sess_ev_t evs          [       $];
  tmb_cam_wr_t  cams         [       $];
  tmb_rx_ctl_t  rxctls       [       $];
  longint       open_cyc     [SESSIONS];
  longint       seg_cyc;
  longint       commit_cyc;
  longint       exp_cyc      [SESSIONS];
  longint       last_sample;
  bit           tm_armed     [SESSIONS] [TIMER_KINDS];
  int unsigned  tm_deadline  [SESSIONS] [TIMER_KINDS];
  bit           tm_hold;
  bit           retx_hold;
  int           lfsr_checked;
  int           stat_count   [  STAT_N];

  assign ts_now = 32'(cyc / TS_DIV);
  assign mir_rd_session = SESSION_W'(cyc);
  assign ctrl_ready = (in_frame || !ctrl_hold) && !ctrl_drop;
  assign retx_req_ready = !retx_hold;

  always @(posedge clk) begin
    if (!rst_n) begin
      cyc             <= 0;
      in_frame        <= 1'b0;
      timer_exp_valid <= 1'b0;
    end else begin
      // LFSR stream
      if (cyc < NCYC) begin
        if (lfsr_state !== lfsr_hist[cyc]) begin
          fail($sformatf("LFSR %h, model %h", lfsr_state, lfsr_hist[cyc]));
        end
        lfsr_checked++;
      end

      if (cmd_valid && cmd_ready && cmd.op == CMD_OPEN) open_cyc[cmd.session] = cyc;
      if (seg_valid && seg_ready) seg_cyc = cyc;
      if (commit_valid && commit_ready) commit_cyc = cyc;
      if (timer_exp_valid && timer_exp_ready) exp_cyc[timer_exp.session] = cyc;

      // Control frames
      if (ctrl_valid && ctrl_ready) begin
        if (ctrl_beat.first) begin
          cur_frame.b.delete();
          cur_frame.desc = ctrl_desc;
          cur_frame.at   = cyc;
          in_frame <= 1'b1;
        end
        for (int i = 0; i < 8; i++)
        if (ctrl_beat.keep[i]) cur_frame.b.push_back(ctrl_beat.data[8*i+:8]);
        if (ctrl_beat.last) begin
          frames.push_back(cur_frame);
          in_frame <= 1'b0;
        end
      end

      if (timer_cmd_valid) begin
        tcmds.push_back('{at: cyc, c: timer_cmd});
        tm_armed[timer_cmd.session][timer_cmd.kind] = timer_cmd.arm;
        tm_deadline[timer_cmd.session][timer_cmd.kind] = ts_now + 32'(timer_cmd.delay);
      end
      // Timer model: one due expiry at a time
      if (timer_exp_valid && timer_exp_ready) begin
        tm_armed[timer_exp.session][timer_exp.kind] = 1'b0;
        timer_exp_valid <= 1'b0;
      end else if (!timer_exp_valid && !tm_hold) begin
        for (int s = SESSIONS - 1; s >= 0; s--) begin
          for (int k = TIMER_KINDS - 1; k >= 0; k--) begin
            if (tm_armed[s][k] && int'(ts_now - tm_deadline[s][k]) >= 0) begin
              timer_exp_valid   <= 1'b1;
              timer_exp.session <= SESSION_W'(s);
              timer_exp.kind    <= tmb_timer_kind_e'(k);
            end
          end
        end
      end
      if (retx_req_valid && retx_req_ready) retxs.push_back('{at: cyc, r: retx_req});
      if (sess_ev_valid) evs.push_back(sess_ev);
      if (cam_wr_valid) cams.push_back(cam_wr);
      if (rx_ctl_valid) begin
        rxctls.push_back(rx_ctl);
      end
      for (int i = 0; i < STAT_N; i++) if (stat_out[i]) stat_count[i]++;
      cyc <= cyc + 1;
    end
  end

  // The state vector and the read port are compared with the copy in every
  // cycle, and the read port sweeps all sessions every 64 cycles.
  tmb_mirror_t mir_rd_exp;
  bit          mir_rd_armed;
  longint      table_checked;

  always @(posedge clk) begin
    if (!rst_n) begin
      mir_rd_armed <= 1'b0;
    end else begin
      if (mir_rd_armed && mir_rd !== mir_rd_exp) begin
        fail($sformatf("mir_rd %h, copy %h", mir_rd, mir_rd_exp));
      end
      for (int s = 0; s < SESSIONS; s++) begin
        if (sess_state[s] !== mirror[s].state) begin
          fail($sformatf("sess_state[%0d] %0d, copy %0d", s, sess_state[s], mirror[s].state));
        end
      end
      mir_rd_exp   <= mirror[mir_rd_session];
      mir_rd_armed <= (cyc >= SWEEP_CYCLES);
      table_checked++;
    end
  end

  // ===========================================================================
  // Frame decode with independent checksums
  // ===========================================================================

  typedef struct {
    int unsigned sport;
    int unsigned dport;
    int unsigned seq;
    int unsigned ack;
    int unsigned flags;
    int unsigned window;
    int          doff;
    bit          mss_ok;
    int unsigned mss;
    bit          ws_ok;
    int unsigned ws;
    bit          ts_ok;
    int unsigned tsval;
    int unsigned tsecr;
    int          len;
    int          session;
  } seg_info_t;

  function automatic int unsigned be16(const ref byte unsigned b[$], input int i);
    return {b[i], b[i+1]};
  endfunction

  function automatic int unsigned be32(const ref byte unsigned b[$], input int i);
    return {b[i], b[i+1], b[i+2], b[i+3]};
  endfunction

  function automatic int unsigned ones_sum(const ref byte unsigned b[$], input int from,
                                           input int to, input int unsigned init);
    longint unsigned acc;
    acc = init;
    for (int i = from; i < to; i += 2) begin
      acc += (i + 1 < to) ? {b[i], b[i+1]} : {b[i], 8'h00};
    end
    while (acc > 32'hFFFF) acc = (acc & 32'hFFFF) + (acc >> 16);
    return int'(acc);
  endfunction

  task automatic decode(frame_t f, output seg_info_t si);
    int unsigned total;
    int unsigned pseudo;
    int          tcp_len;
    int          p;
    si         = '{default: 0};
    si.len     = f.b.size();
    si.session = int'(f.desc.session);
    check(f.b.size() >= 60, "frame shorter than 60 bytes");
    check(int'(f.desc.len) == f.b.size(), "descriptor length differs from frame");
    check(f.desc.prio == glb_cfg.urgency[sess_cfg[si.session].urgency], "descriptor urgency entry");
    check(f.desc.dscp_en == glb_cfg.dscp_en, "descriptor DSCP_EN");
    check(be16(f.b, 12) == 16'h0800, "EtherType");
    check(f.b[14] == 8'h45 && f.b[23] == 8'd6 && f.b[22] == 8'd64, "IP header constants");
    check(be16(f.b, 20) == 16'h4000, "IP flags");
    check(ones_sum(f.b, 14, 34, 0) == 16'hFFFF, "IP header checksum");
    total   = be16(f.b, 16);
    tcp_len = int'(total) - 20;
    check(14 + int'(total) <= f.b.size(), "IP total length beyond the frame");
    pseudo = ones_sum(f.b, 26, 34, 16'h0006 + 32'(tcp_len));
    check(ones_sum(f.b, 34, 34 + tcp_len, pseudo) == 16'hFFFF, "TCP checksum");
    for (int i = 14 + int'(total); i < f.b.size(); i++) check(f.b[i] == 0, "padding not zero");
    si.sport  = be16(f.b, 34);
    si.dport  = be16(f.b, 36);
    si.seq    = be32(f.b, 38);
    si.ack    = be32(f.b, 42);
    si.doff   = f.b[46] >> 4;
    si.flags  = f.b[47];
    si.window = be16(f.b, 48);
    check(si.doff * 4 == tcp_len, "data offset against IP length");
    p = 54;
    while (p < 34 + si.doff * 4) begin
      case (f.b[p])
        0: p = 34 + si.doff * 4;
        1: p++;
        2: begin
          si.mss_ok = 1;
          si.mss    = be16(f.b, p + 2);
          p += 4;
        end
        3: begin
          si.ws_ok = 1;
          si.ws    = f.b[p+2];
          p += 3;
        end
        8: begin
          si.ts_ok = 1;
          si.tsval = be32(f.b, p + 2);
          si.tsecr = be32(f.b, p + 6);
          p += 10;
        end
        default: begin
          fail($sformatf("unknown option %0d", f.b[p]));
          p = 34 + si.doff * 4;
        end
      endcase
    end
  endtask

  task automatic next_frame(output seg_info_t si, input int timeout = 200);
    int n;
    n = 0;
    while (frames.size() == 0 && n < timeout) begin
      @(posedge clk);
      n++;
    end
    if (frames.size() == 0) begin
      fail("no control frame");
      si = '{default: 0};
    end else begin
      decode(frames.pop_front(), si);
    end
    @(negedge clk);
  endtask

  task automatic expect_no_frame(int cycles, string what);
    repeat (cycles) @(posedge clk);
    check(frames.size() == 0, $sformatf("unexpected control frame: %s", what));
    frames.delete();
    @(negedge clk);
  endtask

  // ===========================================================================
  // Drivers
  // ===========================================================================

  // Every wait ends at a falling edge, where the testbench changes inputs.
  task automatic settle(int n = 12);
    repeat (n) @(posedge clk);
    @(negedge clk);
  endtask

  // Inputs change at the falling edge, ready is read 2 units later and the
  // transfer happens at the next rising edge.
  task automatic send_cmd(int s, tmb_cmd_op_e op);
    @(negedge clk);
    cmd_valid   = 1'b1;
    cmd.session = SESSION_W'(s);
    cmd.op      = op;
    #2;
    while (!cmd_ready) begin
      @(negedge clk);
      #2;
    end
    @(negedge clk);
    cmd_valid = 1'b0;
  endtask

  // tmb_tcp_rx takes a FIN (interface section 12.5.2) of an accepted segment
  // in a synchronized state when no FIN has been received, the segment
  // starts at or below R and reaches it, and its new bytes A are fewer than W
  function automatic bit rx_takes_fin(int s, bit [7:0] flags, int unsigned sq, int plen,
                                      bit accepted);
    int unsigned r;
    longint      avail;
    longint      win;
    if (mirror[s].state == TCP_CLOSED || mirror[s].state == TCP_SYN_SENT) return 1'b0;
    if (!flags[0] || flags[2] || !accepted || rx_mirror[s].fin_rcvd) return 1'b0;
    r = rx_mirror[s].rcv_nxt;
    if (int'(sq - r) > 0) return 1'b0;
    avail = longint'(plen) - longint'(r - sq);
    win   = longint'(glb_cfg.rcv_window) << glb_cfg.wscale;
    return avail >= 0 && avail < win;
  endfunction

  // The event's FIN is taken as tmb_tcp_rx would take it, and the receive
  // point is written before the event, as tmb_tcp_rx does
  task automatic send_seg(int s, bit [7:0] flags, int unsigned sq, int unsigned ak,
                          int unsigned win, tmb_tcp_opts_t opts, int plen = 0,
                          tmb_ack_req_e areq = ACKREQ_NONE, bit accepted = 1'b1);
    bit fin_take;
    fin_take = rx_takes_fin(s, flags, sq, plen, accepted);
    if (fin_take) write_fin_rcvd(s, sq + 32'(plen) + 32'd1);
    @(negedge clk);
    seg_valid       = 1'b1;
    seg             = '0;
    seg.session     = SESSION_W'(s);
    seg.accepted    = accepted;
    seg.fin_take    = fin_take;
    seg.seq         = sq;
    seg.ack         = ak;
    seg.flags       = flags;
    seg.window      = 16'(win);
    seg.opts        = opts;
    seg.payload_len = PLEN_W'(plen);
    seg.ack_req     = areq;
    #2;
    while (!seg_ready) begin
      @(negedge clk);
      #2;
    end
    @(negedge clk);
    seg_valid = 1'b0;
  endtask

  task automatic send_commit(int s, int len);
    @(negedge clk);
    commit_valid   = 1'b1;
    commit.session = SESSION_W'(s);
    commit.epoch   = mirror[s].epoch;
    commit.seq     = mirror[s].snd_max;
    commit.len     = PLEN_W'(len);
    #2;
    while (!commit_ready) begin
      @(negedge clk);
      #2;
    end
    @(negedge clk);
    commit_valid = 1'b0;
    // Write-back answer in the cycle the mirror shows it
    while (!(commit_wb_valid && commit_wb.session == s)) @(negedge clk);
  endtask

  // Two commits of one session in consecutive cycles, the second bound from
  // the first before its write-back
  int wb_seen[SESSIONS];

  always @(posedge clk) begin
    if (commit_wb_valid) wb_seen[commit_wb.session]++;
  end

  task automatic send_commit_pair(int s, int first_len, int second_len);
    int wbs_before;
    wbs_before = wb_seen[s];
    @(negedge clk);
    commit_valid   = 1'b1;
    commit.session = SESSION_W'(s);
    commit.epoch   = mirror[s].epoch;
    commit.seq     = mirror[s].snd_max;
    commit.len     = PLEN_W'(first_len);
    #2;
    while (!commit_ready) begin
      @(negedge clk);
      #2;
    end
    @(negedge clk);
    commit.seq = commit.seq + SEQ_W'(first_len);
    commit.len = PLEN_W'(second_len);
    #2;
    while (!commit_ready) begin
      @(negedge clk);
      #2;
    end
    @(negedge clk);
    commit_valid = 1'b0;
    while (wb_seen[s] < wbs_before + 2) @(negedge clk);
  endtask

  localparam tmb_tcp_opts_t NO_OPTS = '0;

  function automatic tmb_tcp_opts_t opts_ts(int unsigned tsval, int unsigned tsecr);
    tmb_tcp_opts_t o;
    o          = '0;
    o.ts_valid = 1'b1;
    o.tsval    = tsval;
    o.tsecr    = tsecr;
    return o;
  endfunction

  // ===========================================================================
  // Sender model (documented congestion control and RTO)
  // ===========================================================================

  typedef struct {
    int unsigned una;
    int unsigned max;
    longint      wnd;
    longint      cwnd;
    longint      ssthresh;
    longint      ca;
    int          smss;
    int          wscale;
    int          dups;
    bit          rec;
    int unsigned recover;
    bit          rtt_valid;
    longint      srtt8;
    longint      rttvar4;
    longint      rto;
    int unsigned peer_seq;
    int unsigned tsoff;
    bit          ts;
  } model_t;

  model_t m[SESSIONS];

  function automatic longint credit(model_t x);
    longint      usable;
    longint      flight;
    int unsigned diff;
    diff   = x.max - x.una;
    usable = (x.wnd < x.cwnd) ? x.wnd : x.cwnd;
    flight = longint'(diff);
    return (usable > flight) ? usable - flight : 0;
  endfunction

  function automatic void rtt_sample(int s, longint r);
    longint err;
    if (!m[s].rtt_valid) begin
      m[s].srtt8   = r * 8;
      m[s].rttvar4 = r * 2;
    end else begin
      err          = r - (m[s].srtt8 >> 3);
      m[s].rttvar4 = m[s].rttvar4 - (m[s].rttvar4 >> 2) + ((err < 0) ? -err : err);
      m[s].srtt8   = m[s].srtt8 - (m[s].srtt8 >> 3) + r;
    end
    m[s].rtt_valid = 1;
    m[s].rto = (m[s].srtt8 >> 3) + ((m[s].rttvar4 > 1) ? m[s].rttvar4 : 1);
    if (m[s].rto < glb_cfg.rto_min) m[s].rto = glb_cfg.rto_min;
    if (m[s].rto > glb_cfg.rto_max) m[s].rto = glb_cfg.rto_max;
  endfunction

  task automatic check_mirror(int s, string what);
    check(mirror[s].snd_una == m[s].una, $sformatf(
          "%s: snd_una %h, model %h", what, mirror[s].snd_una, m[s].una));
    check(mirror[s].snd_max == m[s].max, $sformatf(
          "%s: snd_max %h, model %h", what, mirror[s].snd_max, m[s].max));
    check(longint'(mirror[s].win_credit) == credit(m[s]), $sformatf(
          "%s: win_credit %0d, model %0d (cwnd %0d wnd %0d)",
          what,
          mirror[s].win_credit,
          credit(
              m[s]
          ),
          m[s].cwnd,
          m[s].wnd
          ));
    check(int'(mirror[s].ring_credit) == RING - int'(m[s].max - m[s].una), $sformatf(
          "%s: ring_credit %0d", what, mirror[s].ring_credit));
  endtask

  // ACK from the peer and the matching model step (no options unless ts)
  task automatic peer_ack(int s, int unsigned ak, int unsigned win, int tsecr_back = -1);
    longint acked;
    int unsigned diff;
    tmb_tcp_opts_t o;
    o = NO_OPTS;
    if (m[s].ts) o = opts_ts(32'(m[s].peer_seq), m[s].tsoff + ts_now - 32'(tsecr_back));
    send_seg(s, 8'h10, m[s].peer_seq, ak, win, o);
    diff  = ak - m[s].una;
    acked = longint'(diff);
    if (int'(ak - m[s].una) > 0) begin
      m[s].una  = ak;
      m[s].dups = 0;
      if (m[s].rec) begin
        if (int'(ak - m[s].recover) >= 0) begin
          m[s].rec  = 0;
          m[s].cwnd = m[s].ssthresh;
          m[s].ca   = 0;
        end else begin
          m[s].cwnd = ((m[s].cwnd > acked) ? m[s].cwnd - acked : 0) + m[s].smss;
        end
      end else if (m[s].cwnd < m[s].ssthresh) begin
        m[s].cwnd = m[s].cwnd + ((acked < m[s].smss) ? acked : m[s].smss);
        m[s].ca   = 0;
      end else begin
        m[s].ca = m[s].ca + acked;
        if (m[s].ca >= m[s].cwnd) begin
          m[s].ca -= m[s].cwnd;
          m[s].cwnd = m[s].cwnd + m[s].smss;
        end
      end
      if (m[s].ts && tsecr_back >= 0) rtt_sample(s, tsecr_back);
    end
    m[s].wnd = longint'(win) << m[s].wscale;
    settle();
  endtask

  // ===========================================================================
  // Open
  // ===========================================================================

  int unsigned exp_port[SESSIONS];

  // SYN option sets seen: window scale, timestamps (MSS is always sent)
  bit syn_seen[2][2];

  task automatic open_session(int s, bit peer_mss, bit peer_ws, bit peer_ts, int unsigned peer_isn,
                              int unsigned peer_win = 65535);
    seg_info_t     si;
    longint        g;
    int unsigned   isn;
    int unsigned   off;
    int unsigned   port;
    bit            clash;
    tmb_tcp_opts_t o;
    int            ws_exp;

    frames.delete();
    evs.delete();
    cams.delete();
    rxctls.delete();
    send_cmd(s, CMD_OPEN);

    // Sample schedule: port, retries on a clash, ISN, offset
    g = (open_cyc[s] + 1 > last_sample + 64) ? open_cyc[s] + 1 : last_sample + 64;
    do begin
      port  = 32'(16'(glb_cfg.port_base + 16'(lfsr_hist[g][13:0])));
      clash = 1'b0;
      for (int j = 0; j < SESSIONS; j++) begin
        if (j != s && mirror[j].state != TCP_CLOSED && sess_cfg[j].peer_ip == sess_cfg[s].peer_ip &&
            sess_cfg[j].peer_port == sess_cfg[s].peer_port && exp_port[j] == port) begin
          clash = 1'b1;
        end
      end
      if (clash) g += 64;
    end while (clash);
    isn         = lfsr_hist[g+64][31:0] + usec4_at(g + 64);
    off         = lfsr_hist[g+128][31:0];
    last_sample = g + 128;
    exp_port[s] = port;

    next_frame(si, 400);
    check(
        cams.size() == 1 && cams[0].valid && cams[0].local_port == 16'(port) &&
          cams[0].peer_ip == sess_cfg[s].peer_ip,
        $sformatf("CAM entry before the SYN (%0d writes, first of session %0d valid %0d)",
                  cams.size(), cams.size() ? cams[0].session : 0, cams.size() ? cams[0].valid : 0));
    check(si.flags == 8'h02, $sformatf("SYN flags %h", si.flags));
    check(si.sport == port, $sformatf("local port %h, expected %h", si.sport, port));
    check(si.dport == sess_cfg[s].peer_port, "peer port");
    check(si.seq == isn, $sformatf("ISN %h, expected %h", si.seq, isn));
    check(si.mss_ok && si.mss == glb_cfg.mss, "SYN MSS option");
    check(si.ws_ok == sess_cfg[s].ws_en && (!si.ws_ok || si.ws == glb_cfg.wscale), "SYN WS option");
    check(si.ts_ok == sess_cfg[s].ts_en, "SYN TS option");
    if (si.ts_ok) begin
      check(si.tsval - off <= ts_now && ts_now - (si.tsval - off) < 40, "SYN TSval offset");
      check(si.tsecr == 0, "SYN TSecr");
    end
    check(
        si.len == ((sess_cfg[s].ws_en ? 8 : 4) + (sess_cfg[s].ts_en ? 12 : 0) + 54 < 60 ? 60 :
                     (sess_cfg[s].ws_en ? 8 : 4) + (sess_cfg[s].ts_en ? 12 : 0) + 54),
        "SYN frame length");
    check(si.len == 14 + 20 + si.doff * 4 || si.len == 60, "SYN padding beyond the header");
    syn_seen[sess_cfg[s].ws_en][sess_cfg[s].ts_en] = 1'b1;
    check(mirror[s].state == TCP_SYN_SENT, "state SYN_SENT");
    check(mirror[s].ts_offset == off, "timestamp offset sample");

    // SYN-ACK
    o           = '0;
    o.mss_valid = peer_mss;
    o.mss       = 16'd1200;
    o.ws_valid  = peer_ws;
    o.ws        = 4'd14;
    o.ts_valid  = peer_ts;
    o.tsval     = 32'h1000_0000;
    o.tsecr     = si.tsval;
    send_seg(s, 8'h12, peer_isn, isn + 1, peer_win, o);
    settle();

    ws_exp = (peer_ws && sess_cfg[s].ws_en) ? 14 : 0;
    m[s] = '{
        una: isn + 1,
        max: isn + 1,
        wnd: peer_win,
        smss: peer_mss ? 1200 : 536,
        ssthresh: 64'hFFFF_FFFF,
        wscale: ws_exp,
        peer_seq: peer_isn + 1,
        tsoff: off,
        ts: peer_ts && sess_cfg[s].ts_en,
        rto: glb_cfg.rto_init,
        default: 0
    };
    m[s].cwnd = (m[s].smss > 2190) ? 2 * m[s].smss : (m[s].smss > 1095) ? 3 * m[s].smss :
                4 * m[s].smss;
    if (m[s].ts) rtt_sample(s, longint'(ts_now - (si.tsval - off)));

    check(mirror[s].state == TCP_ESTABLISHED, $sformatf("session %0d not ESTABLISHED", s));
    check(mirror[s].peer_mss == 16'(m[s].smss), "peer MSS");
    check(mirror[s].ts_ok == m[s].ts, "ts_ok");
    check(!m[s].ts || mirror[s].ts_recent == 32'h1000_0000, "ts_recent");
    check(evs.size() == 1 && evs[0].established, "established event");
    check(rxctls.size() == 1 && rxctls[0].op == RXCTL_OPEN && rxctls[0].rcv_nxt == peer_isn + 1,
          "rx_ctl OPEN with the peer's ISN plus one");
    check_mirror(s, "after handshake");

    next_frame(si);
    check(si.flags == 8'h10 && si.seq == isn + 1 && si.ack == peer_isn + 1, "ACK of SYN-ACK");
    check(si.window == glb_cfg.rcv_window, "receive window field");
    check(si.ts_ok == m[s].ts && (!si.ts_ok || si.tsecr == 32'h1000_0000), "ACK timestamps");
    check(si.len == (m[s].ts ? 66 : 60), "ACK length");
  endtask

  // ===========================================================================
  // TSecr of requested ACKs
  // ===========================================================================

  // Each ACK must carry ts_recent after every segment that entered the TCB
  // pipeline by its pick (interface section 10.3.1). A segment transferred
  // with the scheduler idle is picked right after its entry, so its ACK
  // carries its own TSval when it updates ts_recent.
  task automatic expect_tsecr(int unsigned tsecr, bit dup, string what);
    seg_info_t si;
    next_frame(si);
    check(si.flags == 8'h10 && si.ts_ok, $sformatf("%s: ACK with timestamps", what));
    check(si.tsecr == tsecr, $sformatf("%s: TSecr %h, expected %h", what, si.tsecr, tsecr));
    check(si.len == 66, $sformatf("%s: frame length %0d", what, si.len));
    if (dup) check(stat_count[ST_DUP_ACKS_SENT] > 0, $sformatf("%s: duplicate ACK", what));
  endtask

  // TSvals that step toward and across 2^32, each newer than the one before
  localparam int unsigned TSVAL_STEPS[3] = '{32'h8000_0000, 32'hFFFF_FFF0, 32'h0000_0010};

  task automatic test_tsecr_echo(int s);
    int unsigned rn;
    int unsigned tv;
    int unsigned una;
    int          n_ack;
    frames.delete();
    rn  = rx_mirror[s].rcv_nxt;
    una = m[s].una;
    tv  = mirror[s].ts_recent;

    // One segment at a time
    for (int i = 1; i <= 3; i++) begin
      tv = tv + 32'd16;
      send_seg(s, 8'h10, rn, una, 65535, opts_ts(tv, 0), 10, ACKREQ_NOW);
      expect_tsecr(tv, 0, $sformatf("segment %0d alone", i));
    end

    // Two segments of the session back to back. The second waits for the
    // write-back of the first and is picked after it.
    send_seg(s, 8'h10, rn, una, 65535, opts_ts(tv + 32'd16, 0), 10, ACKREQ_NOW);
    send_seg(s, 8'h10, rn, una, 65535, opts_ts(tv + 32'd32, 0), 10, ACKREQ_NOW);
    expect_tsecr(tv + 32'd16, 0, "first of two back to back");
    expect_tsecr(tv + 32'd32, 0, "second of two back to back");
    tv = tv + 32'd32;

    // Scheduler stalled: the first ACK is offered, the second complete in
    // the builder, and the third request waits until both have left. A later
    // segment that requests nothing has been written back by then, and the
    // third ACK carries its TSval.
    n_ack = stat_count[ST_ACKS_SENT];
    ctrl_hold = 1'b1;
    for (int i = 1; i <= 3; i++) begin
      send_seg(s, 8'h10, rn, una, 65535, opts_ts(tv + 32'(16 * i), 0), 10, ACKREQ_NOW);
      settle(20);
    end
    send_seg(s, 8'h10, rn, una, 65535, opts_ts(tv + 32'd64, 0), 10, ACKREQ_NONE);
    settle(20);
    check(frames.size() == 0, "TSecr stall: frame sent while the scheduler holds");
    ctrl_hold = 1'b0;
    expect_tsecr(tv + 32'd16, 0, "stalled, offered first");
    expect_tsecr(tv + 32'd32, 0, "stalled, complete in the builder");
    expect_tsecr(tv + 32'd64, 0, "stalled, built after a later write-back");
    expect_no_frame(40, "after three stalled ACKs");
    check(stat_count[ST_ACKS_SENT] - n_ack == 3, "TSecr stall: three ACKs counted");
    tv = tv + 32'd64;

    // Segments that do not update ts_recent: an older TSval, a segment that
    // is not accepted, and one without the option
    send_seg(s, 8'h10, rn, una, 65535, opts_ts(tv - 32'd8, 0), 10, ACKREQ_NOW);
    expect_tsecr(tv, 0, "older TSval");
    send_seg(s, 8'h10, rn + 5000, una, 65535, opts_ts(tv + 32'd100, 0), 10, ACKREQ_DUP, 1'b0);
    expect_tsecr(tv, 1, "segment not accepted");
    send_seg(s, 8'h10, rn, una, 65535, NO_OPTS, 10, ACKREQ_NOW);
    expect_tsecr(tv, 0, "segment without timestamps");
    check(mirror[s].ts_recent == tv, "ts_recent kept by segments that do not update it");

    // An accepted segment above rcv_nxt updates ts_recent (interface section
    // 10.4.2), so the duplicate ACK it requests carries its TSval
    send_seg(s, 8'h10, rn + 5000, una, 65535, opts_ts(tv + 32'd200, 0), 10, ACKREQ_DUP);
    expect_tsecr(tv + 32'd200, 1, "duplicate ACK of an accepted segment");
    tv = tv + 32'd200;

    // Serial order across 2^32
    foreach (TSVAL_STEPS[i]) begin
      send_seg(s, 8'h10, rn, una, 65535, opts_ts(TSVAL_STEPS[i], 0), 10, ACKREQ_NOW);
      expect_tsecr(TSVAL_STEPS[i], 0, $sformatf("TSval %h toward the wrap", TSVAL_STEPS[i]));
    end
    check(mirror[s].ts_recent == TSVAL_STEPS[2], "ts_recent after the wrap");
  endtask

  // ===========================================================================
  // Control beats with ready dropped
  // ===========================================================================

  // ctrl_ready is dropped for three cycles on the last beat and on the third
  // beat of every frame. a_ready_held checks that the scheduler of the top
  // level holds ready inside a frame, so assertions are off in those cycles.
  // The simulator applies $assertoff to every assertion, whatever its scope,
  // so the testbench checks the hold of the beat itself.
  bit           drop_mode;
  int           drop_wait;
  int           drop_count;
  bit           beat_wait;
  tmb_txd_t     wait_desc;
  tmb_txb_t     wait_beat;
  int           beat_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_wait  <= 1'b0;
      drop_wait  = 0;
      beat_index = 0;
    end else begin
      if (beat_wait) begin
        check(ctrl_valid && ctrl_desc == wait_desc && ctrl_beat == wait_beat,
              "control beat changed or withdrawn while waiting for ready");
      end
      beat_wait <= ctrl_valid && !ctrl_ready;
      wait_desc <= ctrl_desc;
      wait_beat <= ctrl_beat;
      if (ctrl_valid && ctrl_ready) begin
        drop_wait  = 0;
        beat_index = ctrl_beat.last ? 0 : beat_index + 1;
      end
    end
  end

  always @(negedge clk) begin
    if (drop_mode && ctrl_valid && (ctrl_beat.last || beat_index == 2) && drop_wait < 3) begin
      if (!ctrl_drop) begin
        $assertoff;
        drop_count++;
      end
      ctrl_drop = 1'b1;
      drop_wait++;
    end else if (ctrl_drop) begin
      ctrl_drop = 1'b0;
      $asserton;
    end
  end

  task automatic test_ctrl_ready_drop(int s);
    int unsigned rn;
    int unsigned una;
    int unsigned tv;
    int          n_ack;
    int          drops;
    frames.delete();
    rn    = rx_mirror[s].rcv_nxt;
    una   = m[s].una;
    tv    = mirror[s].ts_recent;
    n_ack = stat_count[ST_ACKS_SENT];
    drops = drop_count;
    drop_mode = 1'b1;

    // Frames one at a time
    for (int i = 1; i <= 4; i++) begin
      write_rcv_nxt(s, rn + 32'(10 * i));
      send_seg(s, 8'h10, rn, una, 65535, opts_ts(tv + 32'(i), 0), 10, ACKREQ_NOW);
      expect_ack_of(rn + 32'(10 * i), tv + 32'(i), $sformatf("ready dropped, frame %0d", i));
    end
    tv = tv + 32'd4;

    // Three frames queued behind a stalled scheduler, so the next frame waits
    // in the builder while the last beat of the one before is held
    ctrl_hold = 1'b1;
    for (int i = 1; i <= 3; i++) begin
      write_rcv_nxt(s, rn + 32'(100 * i));
      send_seg(s, 8'h10, rn, una, 65535, opts_ts(tv + 32'(i), 0), 10, ACKREQ_NOW);
      settle(20);
    end
    ctrl_hold = 1'b0;
    expect_ack_of(rn + 32'd100, tv + 32'd1, "ready dropped, queued frame 1");
    expect_ack_of(rn + 32'd200, tv + 32'd2, "ready dropped, queued frame 2");
    expect_ack_of(rn + 32'd300, tv + 32'd3, "ready dropped, queued frame 3");
    expect_no_frame(40, "after the frames with ready dropped");
    drop_mode = 1'b0;
    check(stat_count[ST_ACKS_SENT] - n_ack == 7, $sformatf(
          "%0d ACKs counted with ready dropped, expected 7", stat_count[ST_ACKS_SENT] - n_ack));
    check(drop_count - drops == 14, $sformatf(
          "ready dropped %0d times, expected twice in each of 7 frames", drop_count - drops));
  endtask

  task automatic expect_ack_of(int unsigned ack, int unsigned tsecr, string what);
    seg_info_t si;
    next_frame(si, 400);
    check(si.flags == 8'h10 && si.ack == ack, $sformatf("%s: ACK %h, expected %h", what, si.ack,
                                                         ack));
    check(si.ts_ok && si.tsecr == tsecr, $sformatf("%s: TSecr %h, expected %h", what, si.tsecr,
                                                    tsecr));
    check(si.len == 66, $sformatf("%s: frame length %0d", what, si.len));
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  // Gaps of a FIN alone above R, and the states in which RESET is tested.
  // A queued case holds the control path, so its FIN never leaves.
  localparam int unsigned FIN_GAPS[2] = '{1, 300};

  localparam int RST_CASES = 7;
  localparam int RST_SESSION[RST_CASES] = '{35, 36, 37, 38, 39, 48, 49};
  localparam tmb_tcp_state_e RST_STATE[RST_CASES] = '{
      TCP_FIN_WAIT_1,
      TCP_FIN_WAIT_2,
      TCP_CLOSING,
      TCP_TIME_WAIT,
      TCP_LAST_ACK,
      TCP_FIN_WAIT_1,
      TCP_ESTABLISHED
  };
  localparam bit RST_QUEUED[RST_CASES] = '{0, 0, 0, 0, 0, 1, 0};

  initial begin
    seg_info_t si;
    lfsr_hist = new[NCYC + 256];
    lfsr_hist[0] = LFSR_RESET;
    for (int i = 1; i < NCYC + 256; i++) lfsr_hist[i] = lfsr_step(lfsr_hist[i-1]);

    glb_cfg                 = '0;
    glb_cfg.local_mac       = 48'h02_00_00_00_00_01;
    glb_cfg.local_ip        = 32'h0A00_0001;
    glb_cfg.port_base       = 16'hC000;
    glb_cfg.mss             = 16'd1460;
    glb_cfg.wscale          = 4'd7;
    glb_cfg.rcv_window      = 16'hFFFF;
    glb_cfg.rto_init        = 24'd60;
    glb_cfg.rto_min         = 24'd20;
    glb_cfg.rto_max         = 24'd400;
    glb_cfg.backoff_limit   = 4'd3;
    glb_cfg.delack_ticks    = 24'd10;
    glb_cfg.delack_segs     = 4'd2;
    glb_cfg.keepalive_ticks = 24'd0;
    glb_cfg.persist_ticks   = 24'd15;
    glb_cfg.time_wait_ticks = 24'd40;
    for (int u = 0; u < 8; u++) glb_cfg.urgency[u] = '{pcp: 3'(u ^ 3), dei: u[2], dscp: 6'(7 * u + 1)};
    for (int s = 0; s < SESSIONS; s++) begin
      sess_cfg_init[s]           = '0;
      sess_cfg_init[s].peer_mac  = 48'h02_AA_00_00_00_00 + 48'(s);
      sess_cfg_init[s].peer_ip   = 32'h0A00_0100 + 32'(s);
      sess_cfg_init[s].peer_port = 16'd5000 + 16'(s);
      sess_cfg_init[s].ts_en     = s[0];
      sess_cfg_init[s].ws_en     = s[1];
      sess_cfg_init[s].urgency   = 3'(s);
      sess_cfg_init[s].vid       = 12'(100 + s);
      exp_port[s]                = 0;
      for (int k = 0; k < TIMER_KINDS; k++) tm_armed[s][k] = 1'b0;
    end
    for (int i = 0; i < STAT_N; i++) stat_count[i] = 0;
    cmd_valid     = 1'b0;
    cmd           = '0;
    seg_valid     = 1'b0;
    seg           = '0;
    commit_valid  = 1'b0;
    commit        = '0;
    scfg_wr_valid = 1'b0;
    scfg_wr       = '0;
    tb_rxm_valid  = 1'b0;
    tb_rxm        = '0;
    table_checked = 0;
    spec_busy     = '0;
    retx_pin      = '0;
    ctrl_hold     = 1'b0;
    ctrl_drop     = 1'b0;
    drop_mode     = 1'b0;
    drop_count    = 0;
    tm_hold       = 1'b0;
    retx_hold     = 1'b0;
    last_sample   = -1000;
    lfsr_checked  = 0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    // The host holds its writes until the session tables have swept their
    // reset values
    repeat (SWEEP_CYCLES) @(negedge clk);
    for (int s = 0; s < SESSIONS; s++) write_sess_cfg(s, sess_cfg_init[s]);

    // -------------------------------------------------------------------------
    // Handshakes with every option combination
    // -------------------------------------------------------------------------
    open_session(3, 1, 1, 1, 32'h7000_0000);  // ts and ws both sides
    open_session(0, 0, 0, 0, 32'h1111_0000);  // no options, default MSS
    open_session(1, 1, 1, 1, 32'h2222_0000);  // ts only locally
    open_session(2, 1, 1, 0, 32'h3333_0000);  // ws only, peer without ts
    open_session(7, 1, 0, 0, 32'h4444_0000);  // both enabled, peer offers neither
    check(mirror[7].ts_ok == 1'b0, "ts_ok without the peer's offer");

    // -------------------------------------------------------------------------
    // TSecr of requested ACKs and control beats with ready dropped
    // -------------------------------------------------------------------------
    open_session(21, 1, 1, 1, 32'h6666_0000);
    test_tsecr_echo(21);
    test_ctrl_ready_drop(21);

    // -------------------------------------------------------------------------
    // Commits, ACKs and slow start on session 3
    // -------------------------------------------------------------------------
    begin
      longint t0;
      tcmds.delete();
      send_commit(3, 1000);
      check(commit_wb.len == PLEN_W'(1000), "commit write-back length");
      m[3].max = m[3].max + 1000;
      check(mirror[3].snd_max == m[3].max, "mirror reflects the commit with its write-back");
      settle(2);
      check_mirror(3, "after commit");
      check(
          tcmds.size() == 1 && tcmds[0].c.kind == TMR_RETX && tcmds[0].c.arm &&
            tcmds[0].c.delay == TICK_W'(m[3].rto),
          $sformatf("RTO armed with %0d, model %0d", tcmds.size() ? tcmds[0].c.delay : 0, m[3].rto
          ));
      send_commit(3, 500);
      m[3].max = m[3].max + 500;
      settle(2);
      check_mirror(3, "second commit");
      send_commit_pair(3, 300, 100);
      m[3].max = m[3].max + 400;
      settle(2);
      check(mirror[3].snd_max == m[3].max, "two commits in consecutive cycles both reach snd_max");
      check_mirror(3, "two commits in consecutive cycles");
      peer_ack(3, m[3].una + 1000, 4, 7);
      check_mirror(3, "partial ACK with wscale 14");
      peer_ack(3, m[3].max, 4, 9);
      check_mirror(3, "full ACK");
      // The running timer fires at its old deadline and re-arms for the rest
      tcmds.delete();
      send_commit(3, 200);
      m[3].max = m[3].max + 200;
      t0 = commit_cyc;
      while (tcmds.size() == 0 && cyc < t0 + 2000) @(posedge clk);
      check(tcmds.size() == 1 && tcmds[0].c.kind == TMR_RETX, "RTO re-armed after restart");
      if (tcmds.size() == 1) begin
        check(exp_cyc[3] / TS_DIV + tcmds[0].c.delay == t0 / TS_DIV + m[3].rto, $sformatf(
              "RTO from samples: deadline %0d, model %0d",
              exp_cyc[3] / TS_DIV + tcmds[0].c.delay,
              t0 / TS_DIV + m[3].rto
              ));
      end
      settle(2);
      peer_ack(3, m[3].max, 4, 3);
      check_mirror(3, "after third sample");
    end

    // -------------------------------------------------------------------------
    // Fast retransmit on session 3
    // -------------------------------------------------------------------------
    begin
      int unsigned una0;
      longint flight;
      for (int i = 0; i < 4; i++) begin
        send_commit(3, 1000);
        m[3].max = m[3].max + 1000;
      end
      settle();
      retxs.delete();
      una0   = m[3].una;
      flight = 4000;
      for (int d = 1; d <= 5; d++) begin
        send_seg(3, 8'h10, m[3].peer_seq, una0, 4, NO_OPTS);
        settle(4);
        if (d < 3) check(retxs.size() == 0, "retransmit before the third duplicate");
        if (d == 3) begin
          check(retxs.size() == 1, "one retransmit on the third duplicate");
          if (retxs.size() == 1) begin
            $display("Fast retransmit request %0d cycles after the ACK transfer",
                     retxs[0].at - seg_cyc);
            check(retxs[0].at - seg_cyc <= 3, $sformatf(
                  "fast retransmit %0d cycles after the ACK", retxs[0].at - seg_cyc));
            check(retxs[0].r.seq == una0 && retxs[0].r.len == PLEN_W'(m[3].smss),
                  "fast retransmit range");
          end
          m[3].ssthresh = (flight / 2 > 2 * m[3].smss) ? flight / 2 : 2 * m[3].smss;
          m[3].cwnd = m[3].ssthresh + 3 * m[3].smss;
          m[3].rec = 1;
          m[3].recover = m[3].max;
        end
        if (d > 3) m[3].cwnd += m[3].smss;
        settle(4);
        check_mirror(3, $sformatf("duplicate %0d", d));
      end
      check(retxs.size() == 1, "exactly one fast retransmit");
      // Partial ACK retransmits from the new snd_una
      retxs.delete();
      peer_ack(3, una0 + 1000, 4);
      check(retxs.size() == 1 && retxs[0].r.seq == una0 + 1000, "partial ACK retransmit");
      check_mirror(3, "partial ACK in recovery");
      peer_ack(3, m[3].max, 4);
      check_mirror(3, "recovery exit");
      check(stat_count[ST_RETX_FAST] == 1, "fast retransmit statistic");
    end

    // -------------------------------------------------------------------------
    // Delayed, immediate and duplicate ACKs on session 2
    // -------------------------------------------------------------------------
    begin
      int unsigned rn;
      int n_old;
      int n_new;
      int n_dup_new;
      int n_dup;
      int n_ack;
      frames.delete();
      tcmds.delete();
      rn = rx_mirror[2].rcv_nxt;
      write_rcv_nxt(2, rn + 100);
      send_seg(2, 8'h10, rn, m[2].una, 65535, NO_OPTS, 100, ACKREQ_DELAYED);
      settle();
      check(frames.size() == 0, "delayed ACK sent at once");
      check(
          tcmds.size() == 1 && tcmds[0].c.kind == TMR_DELACK &&
            tcmds[0].c.delay == glb_cfg.delack_ticks,
          "delayed ACK timer armed");
      write_rcv_nxt(2, rn + 200);
      send_seg(2, 8'h10, rn + 100, m[2].una, 65535, NO_OPTS, 100, ACKREQ_DELAYED);
      next_frame(si);
      check(si.flags == 8'h10 && si.ack == rn + 200, "ACK after delack_segs segments");
      write_rcv_nxt(2, rn + 300);
      send_seg(2, 8'h10, rn + 200, m[2].una, 65535, NO_OPTS, 100, ACKREQ_DELAYED);
      next_frame(si, 20 * TS_DIV);
      check(si.ack == rn + 300, "ACK on delayed ACK expiry");

      // Three duplicates are each sent
      for (int i = 0; i < 3; i++) begin
        send_seg(2, 8'h10, rn + 1000, m[2].una, 65535, NO_OPTS, 100, ACKREQ_DUP);
      end
      for (int i = 0; i < 3; i++) begin
        next_frame(si);
        check(si.ack == rn + 300 && si.flags == 8'h10, "duplicate ACK");
      end
      expect_no_frame(30, "after three duplicates");

      // A hole fill drops duplicates still queued
      ctrl_hold = 1'b1;
      for (int i = 0; i < 5; i++) begin
        send_seg(2, 8'h10, rn + 1000, m[2].una, 65535, NO_OPTS, 100, ACKREQ_DUP);
      end
      settle(20);
      write_rcv_nxt(2, rn + 1500);
      send_seg(2, 8'h10, rn + 300, m[2].una, 65535, NO_OPTS, 700, ACKREQ_NOW);
      settle(5);
      ctrl_hold = 1'b0;
      settle(150);
      n_old = 0;
      n_new = 0;
      while (frames.size() != 0) begin
        decode(frames.pop_front(), si);
        if (si.ack == rn + 300) n_old++;
        if (si.ack == rn + 1500) n_new++;
      end
      check(n_old <= 2, $sformatf("%0d stale duplicates sent after rcv_nxt advanced", n_old));
      check(n_new == 1, $sformatf("%0d ACKs of the new rcv_nxt, expected 1", n_new));

      // Duplicates beyond 15 pending are dropped. Two ACKs fill the offered
      // and complete frames first, so the 20 duplicates stay pending.
      frames.delete();
      n_dup = stat_count[ST_DUP_ACKS_SENT];
      n_ack = stat_count[ST_ACKS_SENT];
      ctrl_hold = 1'b1;
      for (int i = 0; i < 2; i++) begin
        send_seg(2, 8'h10, rn + 1500, m[2].una, 65535, NO_OPTS, 0, ACKREQ_NOW);
        settle(20);
      end
      for (int i = 0; i < 20; i++) begin
        send_seg(2, 8'h10, rn + 2000, m[2].una, 65535, NO_OPTS, 100, ACKREQ_DUP);
      end
      settle(20);
      ctrl_hold = 1'b0;
      settle(400);
      n_dup_new = 0;
      while (frames.size() != 0) begin
        decode(frames.pop_front(), si);
        if (si.flags == 8'h10 && si.ack == rn + 1500) n_dup_new++;
      end
      check(n_dup_new == 17, $sformatf("%0d ACK frames after 20 held duplicates, expected 17",
                                       n_dup_new));
      check(stat_count[ST_DUP_ACKS_SENT] - n_dup == 15, $sformatf(
            "%0d duplicate ACKs sent, expected 15", stat_count[ST_DUP_ACKS_SENT] - n_dup));
      check(stat_count[ST_ACKS_SENT] - n_ack == 2, $sformatf(
            "%0d ACKs sent, expected 2", stat_count[ST_ACKS_SENT] - n_ack));
    end

    // -------------------------------------------------------------------------
    // RTO backoff to RST on session 0
    // -------------------------------------------------------------------------
    begin
      int unsigned d0;
      int unsigned dn;
      tcmds.delete();
      retxs.delete();
      evs.delete();
      frames.delete();
      send_commit(0, 300);
      m[0].max = m[0].max + 300;
      settle(4);
      check(tcmds.size() == 1 && tcmds[0].c.kind == TMR_RETX, "RTO armed on commit");
      d0 = (tcmds.size() != 0) ? int'(tcmds[0].c.delay) : 0;
      dn = d0;
      for (int b = 1; b <= glb_cfg.backoff_limit; b++) begin
        tcmds.delete();
        while (retxs.size() == 0) @(posedge clk);
        settle(4);
        dn = (2 * dn > glb_cfg.rto_max) ? glb_cfg.rto_max : 2 * dn;
        check(retxs.size() == 1 && retxs[0].r.seq == m[0].una && retxs[0].r.len == PLEN_W'(300),
              $sformatf("retransmit on timeout %0d", b));
        check(retxs.size() == 1 && retxs[0].at - exp_cyc[0] == 10, $sformatf(
              "timeout request %0d cycles after the expiry's transfer, expected 10",
              retxs.size() ? retxs[0].at - exp_cyc[0] : -1));
        check(tcmds.size() == 1 && tcmds[0].c.delay == TICK_W'(dn), $sformatf(
              "backoff %0d delay %0d, expected %0d", b, tcmds.size() ? tcmds[0].c.delay : 0, dn));
        retxs.delete();
        if (b == 1) begin
          m[0].ssthresh = 2 * m[0].smss;
          m[0].cwnd     = m[0].smss;
          check_mirror(0, "cwnd after timeout");
        end
      end
      while (mirror[0].state != TCP_CLOSED) @(posedge clk);
      next_frame(si);
      check(si.flags == 8'h04 && si.seq == m[0].max && si.ack == 0, "RST after the last backoff");
      settle();
      check(evs.size() == 1 && evs[0].closed && evs[0].timeout, "timeout event");
      check(stat_count[ST_RETX_TIMEOUT] == 3, "timeout retransmit statistic");
      check(stat_count[ST_RST_SENT] == 1, "RST sent statistic");
      tm_armed[0] = '{default: 0};
    end

    // -------------------------------------------------------------------------
    // Timeout whose held request finds flight 0 (sessions 40 and 41)
    // -------------------------------------------------------------------------
    begin
      int timeouts;
      open_session(40, 1, 0, 0, 32'h4040_0000);
      open_session(41, 1, 0, 0, 32'h4141_0000);
      send_commit(40, 400);
      m[40].max = m[40].max + 400;
      send_commit(41, 600);
      m[41].max = m[41].max + 600;
      settle();
      retxs.delete();
      frames.delete();
      retx_hold = 1'b1;

      // The request of session 40 holds the channel, so the timeout of
      // session 41 leaves only a pending request.
      while (!(retx_req_valid && retx_req.session == 6'd40)) @(posedge clk);
      timeouts = stat_count[ST_RETX_TIMEOUT];
      while (stat_count[ST_RETX_TIMEOUT] == timeouts) @(posedge clk);
      settle(20);
      check(retx_req_valid && retx_req.session == 6'd40, "session 40 holds the request channel");
      m[41].ssthresh = 2 * m[41].smss;
      m[41].cwnd     = m[41].smss;
      m[41].dups     = 0;
      peer_ack(41, m[41].max, 65535);
      check_mirror(41, "timeout, then an ACK of every byte");
      check(mirror[41].win_credit == 32'(m[41].smss + 600), "slow start from one SMSS");

      retx_hold = 1'b0;
      settle(20);
      check(retxs.size() == 1 && retxs[0].r.session == 6'd40, $sformatf(
            "%0d requests after the hold, expected only that of session 40", retxs.size()));
      for (int i = 0; i < retxs.size(); i++) begin
        if (retxs[i].r.session == 6'd41) begin
          fail($sformatf("request of session 41 (seq %h len %0d) with flight 0", retxs[i].r.seq,
                         retxs[i].r.len));
        end
      end
      check_mirror(41, "dropped timeout request");
      send_cmd(40, CMD_RESET);
      send_cmd(41, CMD_RESET);
      settle(40);
      frames.delete();
      retxs.delete();
      tm_armed[40] = '{default: 0};
      tm_armed[41] = '{default: 0};
    end

    // -------------------------------------------------------------------------
    // Recovery after a timeout: the lost flight in slow start (session 42)
    // -------------------------------------------------------------------------
    begin
      int unsigned una0;
      int          smss;
      int          timeouts;
      int          fast_n;
      open_session(42, 0, 0, 0, 32'h4242_0000);
      smss = m[42].smss;
      for (int i = 0; i < 7; i++) begin
        send_commit(42, 512);
        m[42].max = m[42].max + 512;
      end
      una0 = m[42].una;
      settle();
      retxs.delete();

      // The expiry asks for the first SMSS only
      while (retxs.size() == 0) @(posedge clk);
      settle(4);
      check(retxs.size() == 1 && retxs[0].r.seq == una0 && retxs[0].r.len == PLEN_W'(smss),
            "timeout request of one SMSS from snd_una");
      check(retxs.size() == 1 && retxs[0].at - exp_cyc[42] == 10, "timeout request cycle");
      m[42].ssthresh = 3584 / 2;
      m[42].cwnd     = smss;
      m[42].rec      = 1'b0;
      m[42].recover  = m[42].max;
      check_mirror(42, "after the timeout");

      // Each ACK below recover raises the pieces up to snd_una + cwnd, from
      // the end of the last request. The third ACK finds cwnd at ssthresh.
      for (int r = 1; r <= 3; r++) begin
        int unsigned lo;
        int unsigned hi;
        int unsigned fin;
        int          n;
        retxs.delete();
        lo = una0 + 32'(smss * (2 * r - 1));
        peer_ack(42, una0 + 32'(smss * r), 65535);
        settle(20);
        hi  = m[42].una + 32'(m[42].cwnd);
        fin = (int'(hi - m[42].max) > 0) ? m[42].max : hi;
        n   = (int'(fin - lo) + smss - 1) / smss;
        check(retxs.size() == n, $sformatf("ACK %0d raised %0d requests, expected %0d", r,
                                           retxs.size(), n));
        for (int i = 0; i < retxs.size() && i < n; i++) begin
          int unsigned sq;
          int          ln;
          sq = lo + 32'(i * smss);
          ln = (int'(fin - sq) < smss) ? int'(fin - sq) : smss;
          check(retxs[i].r.session == 6'd42 && retxs[i].r.seq == sq && int'(retxs[i].r.len) == ln,
                $sformatf("ACK %0d piece %0d seq %h len %0d, expected %h %0d", r, i,
                          retxs[i].r.seq, retxs[i].r.len, sq, ln));
        end
        if (retxs.size() != 0) begin
          check(retxs[0].at - seg_cyc == 11, $sformatf(
                "first piece %0d cycles after the ACK transfer, expected 11",
                retxs[0].at - seg_cyc));
        end
        for (int i = 1; i < retxs.size(); i++) begin
          check(retxs[i].at - retxs[i-1].at inside {[1 : 2]}, $sformatf(
                "piece %0d follows the one before by %0d cycles", i,
                retxs[i].at - retxs[i-1].at));
        end
        check_mirror(42, $sformatf("ACK %0d in timeout recovery", r));
      end

      // Every byte up to recover has been asked for, so a further ACK below
      // recover raises nothing, and the ACK of recover ends the recovery.
      retxs.delete();
      peer_ack(42, una0 + 32'(4 * smss), 65535);
      settle(20);
      check(retxs.size() == 0, "ACK below recover after the whole flight was requested");
      peer_ack(42, m[42].max, 65535);
      settle(20);
      check(retxs.size() == 0, "ACK of recover");
      check_mirror(42, "timeout recovery ended");

      // Fast recovery afterwards keeps one request per partial ACK
      for (int i = 0; i < 3; i++) begin
        send_commit(42, 1000);
        m[42].max = m[42].max + 1000;
      end
      settle();
      retxs.delete();
      una0   = m[42].una;
      fast_n = stat_count[ST_RETX_FAST];
      for (int d = 1; d <= 3; d++) begin
        send_seg(42, 8'h10, m[42].peer_seq, una0, 65535, NO_OPTS);
        settle(8);
      end
      m[42].ssthresh = (3000 / 2 > 2 * smss) ? 3000 / 2 : 2 * smss;
      m[42].cwnd     = m[42].ssthresh + 3 * smss;
      m[42].rec      = 1'b1;
      m[42].recover  = m[42].max;
      check(retxs.size() == 1 && stat_count[ST_RETX_FAST] == fast_n + 1, $sformatf(
            "%0d requests and %0d fast retransmits on the third duplicate, expected 1 and 1",
            retxs.size(), stat_count[ST_RETX_FAST] - fast_n));
      retxs.delete();
      peer_ack(42, una0 + 1600, 65535);
      settle(20);
      check(retxs.size() == 1 && retxs[0].r.seq == una0 + 1600 && retxs[0].r.len == PLEN_W'(smss),
            $sformatf("%0d requests on a partial ACK in fast recovery, expected 1", retxs.size()));
      check_mirror(42, "partial ACK after timeout recovery");
      peer_ack(42, m[42].max, 65535);
      check_mirror(42, "fast recovery exit");
      timeouts = stat_count[ST_RETX_TIMEOUT];
      send_cmd(42, CMD_RESET);
      settle(40);
      check(stat_count[ST_RETX_TIMEOUT] == timeouts, "no timeout after the repair");
      frames.delete();
      retxs.delete();
      tm_armed[42] = '{default: 0};
    end

    // -------------------------------------------------------------------------
    // Timeout recovery past the retransmit point, and a second expiry that
    // drops the pieces not yet formed (session 43)
    // -------------------------------------------------------------------------
    begin
      int unsigned una0;
      int          smss;
      int          timeouts;
      open_session(43, 0, 0, 0, 32'h4343_0000);
      smss = m[43].smss;
      for (int i = 0; i < 7; i++) begin
        send_commit(43, 512);
        m[43].max = m[43].max + 512;
      end
      una0 = m[43].una;
      settle();
      retxs.delete();
      while (retxs.size() == 0) @(posedge clk);
      settle(4);
      check(retxs.size() == 1 && retxs[0].r.seq == una0, "first timeout request");
      m[43].ssthresh = 3584 / 2;
      m[43].cwnd     = smss;
      m[43].recover  = m[43].max;

      // The peer held later bytes, so snd_una passes the retransmit point and
      // the pieces start from snd_una.
      retxs.delete();
      peer_ack(43, una0 + 1000, 65535);
      settle(20);
      check(retxs.size() == 2 && retxs[0].r.seq == una0 + 1000 &&
            retxs[0].r.len == PLEN_W'(smss) && retxs[1].r.seq == una0 + 1000 + 32'(smss) &&
            retxs[1].r.len == PLEN_W'(smss),
            $sformatf("%0d pieces from snd_una past the retransmit point, expected 2",
                      retxs.size()));
      check_mirror(43, "ACK past the retransmit point");

      // The channel is held while an ACK raises two pieces. The first is
      // presented and stays, and the next expiry drops the second.
      retxs.delete();
      retx_hold = 1'b1;
      peer_ack(43, una0 + 1000 + 32'(smss), 65535);
      check_mirror(43, "second ACK in timeout recovery");
      timeouts = stat_count[ST_RETX_TIMEOUT];
      while (stat_count[ST_RETX_TIMEOUT] == timeouts) @(posedge clk);
      settle(20);
      check(retx_req_valid && retx_req.session == 6'd43 &&
            retx_req.seq == una0 + 1000 + 32'(2 * smss), "first piece held on the channel");
      retx_hold = 1'b0;
      settle(30);
      check(retxs.size() == 2, $sformatf("%0d requests after the release, expected 2",
                                         retxs.size()));
      if (retxs.size() == 2) begin
        check(retxs[0].r.seq == una0 + 1000 + 32'(2 * smss), "held piece");
        check(retxs[1].r.seq == m[43].una &&
              int'(retxs[1].r.len) == ((int'(m[43].max - m[43].una) < smss) ?
                                       int'(m[43].max - m[43].una) : smss),
              "second timeout request from snd_una");
      end

      // The send window limits the range as cwnd does
      m[43].cwnd = smss;
      retxs.delete();
      peer_ack(43, m[43].una + 32'(smss), 600);
      settle(20);
      check(retxs.size() == 2 && retxs[0].r.seq == m[43].una && retxs[0].r.len == PLEN_W'(smss) &&
            retxs[1].r.seq == m[43].una + 32'(smss) && retxs[1].r.len == PLEN_W'(600 - smss),
            $sformatf("%0d pieces within a send window of 600 bytes, expected 2", retxs.size()));
      check_mirror(43, "ACK with a small window in timeout recovery");
      send_cmd(43, CMD_RESET);
      settle(40);
      frames.delete();
      retxs.delete();
      tm_armed[43] = '{default: 0};
    end

    // -------------------------------------------------------------------------
    // Active close waits for spec_busy (session 1)
    // -------------------------------------------------------------------------
    begin
      evs.delete();
      cams.delete();
      rxctls.delete();
      spec_busy[1] = 1'b1;
      send_cmd(1, CMD_CLOSE);
      settle();
      check(mirror[1].state == TCP_FIN_WAIT_1, "CLOSE leaves ESTABLISHED at once");
      send_commit(1, 64);
      m[1].max = m[1].max + 64;
      expect_no_frame(60, "FIN while spec_busy");
      spec_busy[1] = 1'b0;
      next_frame(si);
      check(si.flags == 8'h11 && si.seq == m[1].max, "FIN takes the sequence after the commit");
      peer_ack(1, m[1].max, 65535);
      // Data ACK only: FIN still unacknowledged
      check(mirror[1].state == TCP_FIN_WAIT_1, "FIN_WAIT_1 until the FIN is acknowledged");
      send_seg(1, 8'h10, m[1].peer_seq, m[1].max + 1, 65535, NO_OPTS);
      settle();
      check(mirror[1].state == TCP_FIN_WAIT_2, "FIN_WAIT_2");
      send_seg(1, 8'h11, m[1].peer_seq, m[1].max + 1, 65535, NO_OPTS);
      settle();
      check(mirror[1].state == TCP_TIME_WAIT, "TIME_WAIT");
      next_frame(si);
      check(si.flags == 8'h10 && si.seq == m[1].max + 1, "ACK of the peer's FIN");
      while (mirror[1].state != TCP_CLOSED) @(posedge clk);
      settle();
      check(evs.size() == 1 && evs[0].closed && !evs[0].timeout, "closed event");
      check(cams.size() == 1 && !cams[0].valid, "CAM entry cleared");
      check(rxctls.size() == 1 && rxctls[0].op == RXCTL_CLOSE, "rx_ctl CLOSE");
    end

    // -------------------------------------------------------------------------
    // Passive close (session 2), RST received (session 7), RESET (session 3)
    // -------------------------------------------------------------------------
    begin
      evs.delete();
      frames.delete();
      send_seg(2, 8'h11, rx_mirror[2].rcv_nxt, m[2].una, 65535, NO_OPTS, 0, ACKREQ_NOW);
      settle();
      check(mirror[2].state == TCP_CLOSE_WAIT, "CLOSE_WAIT");
      send_cmd(2, CMD_CLOSE);
      settle();
      check(mirror[2].state == TCP_LAST_ACK, "LAST_ACK");
      for (int i = 0; i < 3; i++) begin
        next_frame(si);
        if (si.flags == 8'h11) break;
      end
      check(si.flags == 8'h11, "FIN in LAST_ACK");
      send_seg(2, 8'h10, rx_mirror[2].rcv_nxt, m[2].max + 1, 65535, NO_OPTS);
      settle();
      check(mirror[2].state == TCP_CLOSED, "closed after LAST_ACK");

      send_seg(7, 8'h04, m[7].peer_seq, 0, 0, NO_OPTS);
      settle();
      check(mirror[7].state == TCP_CLOSED, "RST in window closes");
      check(stat_count[ST_RST_RCVD] == 1, "RST received statistic");
      send_cmd(3, CMD_RESET);
      settle();
      check(mirror[3].state == TCP_CLOSED, "RESET closes");
      frames.delete();
      settle(30);
      check(evs.size() == 3 && evs[1].reset_rcvd && evs[2].closed, "close events");
    end

    // -------------------------------------------------------------------------
    // Port collision retry (session 11 shares session 0's peer)
    // -------------------------------------------------------------------------
    begin
      longint c;
      longint g;
      open_session(0, 1, 0, 0, 32'h5555_0000);
      begin
        tmb_sess_cfg_t rec;
        rec           = sess_cfg[11];
        rec.peer_ip   = sess_cfg[0].peer_ip;
        rec.peer_port = sess_cfg[0].peer_port;
        write_sess_cfg(11, rec);
      end
      // Choose the base so the first sample collides with session 0
      @(negedge clk);
      c = cyc + 1;
      g = (c + 1 > last_sample + 64) ? c + 1 : last_sample + 64;
      glb_cfg.port_base = 16'(exp_port[0] - 32'(lfsr_hist[g][13:0]));
      send_cmd(11, CMD_OPEN);
      check(open_cyc[11] == c, $sformatf("open accepted in cycle %0d, planned %0d", open_cyc[11], c
            ));
      frames.delete();
      open_cyc[11] = open_cyc[11];
    end
    begin
      // Re-run the open check from the recorded acceptance
      seg_info_t s2;
      longint g;
      int unsigned port;
      g = (open_cyc[11] + 1 > last_sample + 64) ? open_cyc[11] + 1 : last_sample + 64;
      check(16'(glb_cfg.port_base + 16'(lfsr_hist[g][13:0])) == 16'(exp_port[0]),
            "planned collision");
      port = 32'(16'(glb_cfg.port_base + 16'(lfsr_hist[g+64][13:0])));
      next_frame(s2, 400);
      check(s2.sport == port, $sformatf("retry port %h, expected %h", s2.sport, port));
      check(s2.seq == lfsr_hist[g+128][31:0] + usec4_at(g + 128), "ISN after a retry");
      last_sample = g + 192;
      send_cmd(11, CMD_RESET);
      settle(40);
      frames.delete();
    end

    // -------------------------------------------------------------------------
    // Sequence wrap with window scale 14 (session 6)
    // -------------------------------------------------------------------------
    begin
      longint c;
      longint g;
      int unsigned isn;
      glb_cfg.port_base = 16'hC000;
      // Find an acceptance cycle whose ISN lies just below 2^32
      c = cyc + 5;
      forever begin
        g   = (c + 1 > last_sample + 64) ? c + 1 : last_sample + 64;
        isn = lfsr_hist[g+64][31:0] + usec4_at(g + 64);
        if (isn > 32'hFFFF_FFFF - 32'h4_0000 && isn < 32'hFFFF_FFFF - 32'h4000) break;
        c++;
        if (c > NCYC - 1000) break;
      end
      check(c < NCYC - 1000, "no ISN close to the wrap found");
      do @(negedge clk); while (cyc < c - 1);
      open_session(6, 1, 1, 0, 32'hFFFF_FF00, 2);
      check(m[6].wscale == 14, "window scale 14 negotiated");
      for (int i = 0; i < 400 && (m[6].una > 32'h8000_0000 || i < 8); i++) begin
        send_commit(6, 1000);
        m[6].max = m[6].max + 1000;
        settle(2);
        check_mirror(6, $sformatf("wrap commit %0d", i));
        // Peer data across its own wrap, then an ACK with the scaled window
        m[6].peer_seq = m[6].peer_seq + 100;
        peer_ack(6, m[6].max, 2 + (i % 3));
        check_mirror(6, $sformatf("wrap ACK %0d", i));
      end
      check(m[6].una < 32'h8000_0000, "sequence space wrapped");
    end

    // -------------------------------------------------------------------------
    // Persist probe (session 5 with a zero window)
    // -------------------------------------------------------------------------
    begin
      tcmds.delete();
      open_session(5, 1, 0, 0, 32'h6666_0000, 0);
      settle(30);
      while (frames.size() == 0) @(posedge clk);
      next_frame(si);
      check(si.flags == 8'h10 && si.seq == m[5].una - 1, "window probe at snd_una - 1");
      check(mirror[5].win_credit == 0, "no credit with a zero window");
    end

    // -------------------------------------------------------------------------
    // ISN drawn in the cycle the 4 us counter steps (sessions 12 and 13)
    // -------------------------------------------------------------------------
    for (int k = 0; k < 2; k++) begin
      longint t;
      longint c;
      int s;
      s = 12 + k;
      // First cycle t with 2t+1 = 0 (k=0) or 1 (k=1) modulo 3125
      t = cyc + 200;
      while (t - 65 <= last_sample + 64 || (2 * t + 1) % 3125 != k) t++;
      check(usec4_at(t) == usec4_at(t - 1) + 1, "planned ISN sample on a counter step");
      c = t - 65;
      do @(negedge clk); while (cyc < c - 1);
      open_session(s, 1, 0, 0, 32'h7700_0000 + 32'(k));
      check(open_cyc[s] == c, $sformatf(
            "open %0d accepted in cycle %0d, planned %0d", s, open_cyc[s], c));
    end

    // -------------------------------------------------------------------------
    // ACK beyond snd_max is answered with an ACK (session 6)
    // -------------------------------------------------------------------------
    begin
      settle(20);
      frames.delete();
      send_seg(6, 8'h10, m[6].peer_seq, m[6].max + 5000, 32'(m[6].wnd >> m[6].wscale), NO_OPTS);
      next_frame(si);
      check(si.flags == 8'h10 && si.seq == m[6].max && si.ack == rx_mirror[6].rcv_nxt, $sformatf(
            "ACK of an ACK beyond snd_max: flags %h seq %h ack %h", si.flags, si.seq, si.ack));
      expect_no_frame(30, "after the ACK beyond snd_max");
      check_mirror(6, "ACK beyond snd_max ignored");
    end

    // -------------------------------------------------------------------------
    // A FIN request left by a reset connection is not sent after a reopen
    // -------------------------------------------------------------------------
    begin
      longint g;
      seg_info_t syn;
      bit syn_found;
      int n_fin;
      int n_ack;
      tmb_tcp_opts_t o;
      // Hold the control path on a frame of session 12 so nothing is picked
      frames.delete();
      ctrl_hold = 1'b1;
      for (int i = 0; i < 3; i++) begin
        send_seg(12, 8'h10, m[12].peer_seq, m[12].max, 65535, NO_OPTS, 0, ACKREQ_NOW);
        settle(20);
      end
      send_cmd(12, CMD_CLOSE);
      settle(20);
      check(mirror[12].state == TCP_FIN_WAIT_1, "FIN_WAIT_1 with the control path held");
      send_cmd(12, CMD_RESET);
      settle();
      check(mirror[12].state == TCP_CLOSED, "RESET closes with the FIN still queued");
      send_cmd(12, CMD_OPEN);
      g = (open_cyc[12] + 1 > last_sample + 64) ? open_cyc[12] + 1 : last_sample + 64;
      last_sample = g + 128;
      exp_port[12] = 32'(16'(glb_cfg.port_base + 16'(lfsr_hist[g][13:0])));
      settle(300);
      ctrl_hold = 1'b0;
      settle(200);
      syn_found = 1'b0;
      n_fin = 0;
      while (frames.size() != 0) begin
        decode(frames.pop_front(), si);
        if (si.flags[0]) n_fin++;
        if (si.flags == 8'h02) begin
          syn = si;
          syn_found = 1'b1;
        end
      end
      check(syn_found, "SYN of the reopened session");
      o           = '0;
      o.mss_valid = 1'b1;
      o.mss       = 16'd1200;
      send_seg(12, 8'h12, 32'h7878_0000, syn.seq + 1, 65535, o);
      settle(200);
      check(mirror[12].state == TCP_ESTABLISHED, "reopened session ESTABLISHED");
      n_ack = 0;
      while (frames.size() != 0) begin
        decode(frames.pop_front(), si);
        if (si.flags[0]) n_fin++;
        if (si.flags == 8'h10 && si.seq == syn.seq + 1 && si.ack == 32'h7878_0001) n_ack++;
      end
      check(n_fin == 0, $sformatf("%0d FIN segments after the reopen", n_fin));
      check(n_ack == 1, $sformatf("%0d ACKs of the SYN-ACK, expected 1", n_ack));
      send_cmd(12, CMD_RESET);
      settle(40);
      frames.delete();
    end

    // -------------------------------------------------------------------------
    // Frames held across RESET and a reopen keep the old connection (session 20)
    // -------------------------------------------------------------------------
    begin
      int unsigned old_port;
      int unsigned old_max;
      int unsigned old_ack;
      longint g;
      longint syn_sent_at;
      longint old_end;
      int n_old_port;
      int n_rst;
      bit syn_found;
      open_session(20, 1'b1, 1'b0, 1'b0, 32'h3131_0000);
      settle(20);
      old_port = exp_port[20];
      old_max  = mirror[20].snd_max;
      old_ack  = rx_mirror[20].rcv_nxt;
      frames.delete();
      ctrl_hold = 1'b1;
      for (int i = 0; i < 3; i++) begin
        send_seg(20, 8'h10, m[20].peer_seq, m[20].max, 65535, NO_OPTS, 0, ACKREQ_NOW);
        settle(20);
      end
      send_cmd(20, CMD_RESET);
      settle();
      check(mirror[20].state == TCP_CLOSED, "RESET closes with control frames held");
      send_cmd(20, CMD_OPEN);
      g = (open_cyc[20] + 1 > last_sample + 64) ? open_cyc[20] + 1 : last_sample + 64;
      last_sample = g + 128;
      exp_port[20] = 32'(16'(glb_cfg.port_base + 16'(lfsr_hist[g][13:0])));
      settle(400);
      check(mirror[20].state == TCP_CLOSED, "reopen waits while frames of the reset connection are held");
      ctrl_hold = 1'b0;
      syn_sent_at = 0;
      for (int i = 0; i < 300 && syn_sent_at == 0; i++) begin
        @(negedge clk);
        if (mirror[20].state == TCP_SYN_SENT) syn_sent_at = cyc;
      end
      check(syn_sent_at != 0, "reopen after the held frames left");
      settle(100);
      syn_found  = 1'b0;
      n_old_port = 0;
      n_rst      = 0;
      old_end    = 0;
      while (frames.size() != 0) begin
        frame_t f;
        f = frames.pop_front();
        decode(f, si);
        if (si.sport == old_port) begin
          n_old_port++;
          old_end = f.at + longint'((f.b.size() + 7) / 8);
          check(!syn_found, "frame with the old local port after the new SYN");
          if (si.flags[2]) begin
            n_rst++;
            check(si.seq == old_max, $sformatf("RST seq %h, expected %h", si.seq, old_max));
          end else begin
            check(si.ack == old_ack, "held ACK of the reset connection");
          end
        end else if (si.flags == 8'h02) begin
          syn_found = 1'b1;
          check(si.sport == exp_port[20], $sformatf("SYN port %h, expected %h", si.sport,
                                                     exp_port[20]));
        end else begin
          fail($sformatf("unexpected frame flags %h port %h", si.flags, si.sport));
        end
      end
      check(syn_found, "SYN of the reopened session");
      check(n_rst == 1, $sformatf("%0d RST of the reset connection, expected 1", n_rst));
      check(n_old_port == 3, $sformatf("%0d frames with the old port, expected 3", n_old_port));
      check(old_end <= syn_sent_at, "frame with the old port left after the reopen");
      send_cmd(20, CMD_RESET);
      settle(40);
      frames.delete();
    end

    // -------------------------------------------------------------------------
    // Ring credit of an ACK written back while a retransmit request waits
    // -------------------------------------------------------------------------
    begin
      int unsigned una0;
      // Session 5 probes its zero window for ever, so it is closed first, and
      // the close cancels its PERSIST.
      tcmds.delete();
      send_cmd(5, CMD_RESET);
      settle(40);
      begin
        int cancels;
        cancels = 0;
        foreach (tcmds[i]) begin
          if (tcmds[i].c.session == 6'd5 && tcmds[i].c.kind == TMR_PERSIST) begin
            check(!tcmds[i].c.arm, "PERSIST armed at the close");
            cancels++;
          end
        end
        check(cancels == 1, $sformatf("%0d PERSIST cancels at the close, expected 1", cancels));
        check(!tm_armed[5][TMR_PERSIST], "PERSIST still armed after the close");
      end
      frames.delete();
      open_session(30, 1, 0, 0, 32'h3030_0000);
      for (int i = 0; i < 3; i++) begin
        send_commit(30, 1000);
        m[30].max = m[30].max + 1000;
      end
      settle();
      check_mirror(30, "three commits before the held request");
      una0 = m[30].una;
      retxs.delete();
      retx_hold = 1'b1;
      for (int d = 1; d <= 3; d++) begin
        send_seg(30, 8'h10, m[30].peer_seq, una0, 65535, NO_OPTS);
        settle(4);
      end
      check(retx_req_valid && retx_req.session == 6'd30 && retx_req.seq == una0,
            "fast retransmit request presented and held");
      // The builder would clip a pin of this request to the snd_una before the
      // ACK, so the ACK's credit must still count from the request's seq.
      send_seg(30, 8'h10, m[30].peer_seq, una0 + 1000, 65535, NO_OPTS);
      settle();
      check(mirror[30].snd_una == una0 + 1000, "ACK written back under the held request");
      check(int'(mirror[30].ring_credit) == RING - int'(m[30].max - una0), $sformatf(
            "ring credit %0d with a held request, expected %0d", mirror[30].ring_credit,
            RING - int'(m[30].max - una0)));
      retx_hold = 1'b0;
      settle(40);
      check(retxs.size() == 2 && retxs[0].r.seq == una0 && retxs[1].r.seq == una0 + 1000,
            "fast and partial-ACK retransmit requests after the hold");
      check(int'(mirror[30].ring_credit) == RING - int'(m[30].max - (una0 + 1000)), $sformatf(
            "ring credit %0d after the requests left, expected %0d", mirror[30].ring_credit,
            RING - int'(m[30].max - (una0 + 1000))));
      send_cmd(30, CMD_RESET);
      settle(40);
      frames.delete();
    end

    // -------------------------------------------------------------------------
    // Reopen after a RESET waits for the session's retransmission
    // -------------------------------------------------------------------------
    begin
      int unsigned una0;
      longint      g;
      longint      pin_off_at;
      longint      syn_at;
      open_session(31, 1, 0, 0, 32'h3131_3100);
      for (int i = 0; i < 2; i++) begin
        send_commit(31, 1000);
        m[31].max = m[31].max + 1000;
      end
      settle();
      una0 = m[31].una;
      retx_hold = 1'b1;
      for (int d = 1; d <= 3; d++) begin
        send_seg(31, 8'h10, m[31].peer_seq, una0, 65535, NO_OPTS);
        settle(4);
      end
      check(retx_req_valid && retx_req.session == 6'd31, "request of session 31 held");
      send_cmd(31, CMD_RESET);
      settle();
      check(mirror[31].state == TCP_CLOSED, "RESET with a retransmit request presented");
      send_cmd(31, CMD_OPEN);
      g = (open_cyc[31] + 1 > last_sample + 64) ? open_cyc[31] + 1 : last_sample + 64;
      last_sample = g + 128;
      settle(300);
      check(mirror[31].state == TCP_CLOSED, "reopen waits while the retransmit request is presented");

      // The request is taken, and its range pinned two cycles later as the
      // retransmit buffer does
      @(negedge clk);
      retx_hold = 1'b0;
      @(posedge clk);
      @(posedge clk);
      @(negedge clk);
      retx_pin.valid   = 1'b1;
      retx_pin.session = 6'd31;
      retx_pin.start   = una0;
      settle(300);
      check(mirror[31].state == TCP_CLOSED, "reopen waits while the retransmission is pinned");
      @(negedge clk);
      retx_pin.valid = 1'b0;
      pin_off_at = cyc;
      syn_at = 0;
      for (int i = 0; i < 400 && syn_at == 0; i++) begin
        @(negedge clk);
        if (mirror[31].state == TCP_SYN_SENT) syn_at = cyc;
      end
      check(syn_at != 0, "reopen after the pin is released");
      $display("Reopen %0d cycles after the pin release", syn_at - pin_off_at);
      send_cmd(31, CMD_RESET);
      settle(40);
      frames.delete();
    end

    // -------------------------------------------------------------------------
    // TIME_WAIT expiry of an earlier arm is ignored (session 32)
    // -------------------------------------------------------------------------
    begin
      int unsigned tw_deadline;
      longint      closed_at;
      open_session(32, 1, 0, 0, 32'h3232_0000);
      send_cmd(32, CMD_CLOSE);
      next_frame(si);
      check(si.flags == 8'h11, "FIN of session 32");
      send_seg(32, 8'h10, m[32].peer_seq, m[32].max + 1, 65535, NO_OPTS);
      send_seg(32, 8'h11, m[32].peer_seq, m[32].max + 1, 65535, NO_OPTS);
      settle();
      check(mirror[32].state == TCP_TIME_WAIT, "session 32 in TIME_WAIT");
      for (int i = 0; i < 200 && !tm_armed[32][TMR_TIME_WAIT]; i++) @(negedge clk);
      check(tm_armed[32][TMR_TIME_WAIT], "TIME_WAIT armed");
      tw_deadline = tm_deadline[32][TMR_TIME_WAIT];
      // An expiry delivered now stands for one left over from an earlier arm
      @(negedge clk);
      tm_deadline[32][TMR_TIME_WAIT] = ts_now;
      settle(40);
      check(mirror[32].state == TCP_TIME_WAIT, "expiry before the TIME_WAIT deadline ignored");
      @(negedge clk);
      tm_armed[32][TMR_TIME_WAIT]    = 1'b1;
      tm_deadline[32][TMR_TIME_WAIT] = tw_deadline;
      closed_at = 0;
      for (int i = 0; i < 1000 && closed_at == 0; i++) begin
        @(negedge clk);
        if (mirror[32].state == TCP_CLOSED) closed_at = cyc;
      end
      check(closed_at != 0 && ts_now >= tw_deadline, $sformatf(
            "TIME_WAIT closes at its deadline (tick %0d, deadline %0d)", ts_now, tw_deadline));
      frames.delete();
    end

    // -------------------------------------------------------------------------
    // A FIN that tmb_tcp_rx does not take changes no state (session 33)
    // -------------------------------------------------------------------------
    begin
      int unsigned r;
      settle();
      open_session(33, 1, 0, 0, 32'h3333_3300);
      r = rx_mirror[33].rcv_nxt;

      // FIN alone above R
      foreach (FIN_GAPS[i]) begin
        send_seg(33, 8'h11, r + FIN_GAPS[i], m[33].una, 65535, NO_OPTS, 0, ACKREQ_DUP);
        settle();
        check(mirror[33].state == TCP_ESTABLISHED, $sformatf(
              "FIN alone at R + %0d leaves ESTABLISHED", FIN_GAPS[i]));
      end

      // In order, but with W or more bytes, so the FIN lies past the window
      glb_cfg.rcv_window = 16'd200;
      glb_cfg.wscale     = 4'd0;
      for (int k = 0; k < 8; k += 7) begin
        send_seg(33, 8'h11, r, m[33].una, 65535, NO_OPTS, 200 + k, ACKREQ_DELAYED);
        write_rcv_nxt(33, r + 200);
        settle();
        r = r + 200;
        check(mirror[33].state == TCP_ESTABLISHED, $sformatf(
              "FIN after W + %0d bytes leaves ESTABLISHED", k));
      end
      glb_cfg.rcv_window = 16'hFFFF;
      glb_cfg.wscale     = 4'd7;

      // The last bytes with FIN above a hole, then the hole filled. A stored
      // segment keeps only its bytes, so the FIN is still not taken.
      send_seg(33, 8'h11, r + 300, m[33].una, 65535, NO_OPTS, 400, ACKREQ_DUP);
      settle();
      check(mirror[33].state == TCP_ESTABLISHED, "FIN above a hole leaves ESTABLISHED");
      write_rcv_nxt(33, r + 700);
      send_seg(33, 8'h10, r, m[33].una, 65535, NO_OPTS, 300, ACKREQ_NOW);
      settle();
      r = r + 700;
      check(mirror[33].state == TCP_ESTABLISHED, "hole filled below the FIN: ESTABLISHED");
      check(!rx_mirror[33].fin_rcvd, "testbench took no FIN");
      settle(100);
      frames.delete();

      // The peer's FIN sent again in order is taken. Its ack_req and the
      // request of the FIN taken can each give an ACK.
      send_seg(33, 8'h11, r, m[33].una, 65535, NO_OPTS, 0, ACKREQ_NOW);
      settle();
      check(mirror[33].state == TCP_CLOSE_WAIT, "FIN taken in order: CLOSE_WAIT");
      settle(60);
      check(frames.size() != 0, "ACK of the FIN taken");
      while (frames.size() != 0) begin
        decode(frames.pop_front(), si);
        check(si.flags == 8'h10 && si.seq == m[33].max && si.ack == r + 1, $sformatf(
              "ACK of the FIN taken: flags %h seq %h ack %h", si.flags, si.seq, si.ack));
      end
      send_cmd(33, CMD_RESET);
      settle(40);
      frames.delete();
      tm_armed[33] = '{default: 0};
    end

    // -------------------------------------------------------------------------
    // The peer's retransmitted FIN restarts TIME_WAIT (session 34)
    // -------------------------------------------------------------------------
    begin
      int unsigned fin_seq;
      int unsigned ak;
      int unsigned d_prev;
      int unsigned d_new;
      int          n_tw;
      longint      closed_at;
      open_session(34, 1, 0, 0, 32'h3434_0000);
      send_cmd(34, CMD_CLOSE);
      next_frame(si);
      check(si.flags == 8'h11, "FIN of session 34");
      ak = m[34].max + 1;
      send_seg(34, 8'h10, m[34].peer_seq, ak, 65535, NO_OPTS);
      fin_seq = rx_mirror[34].rcv_nxt;
      send_seg(34, 8'h11, fin_seq, ak, 65535, NO_OPTS, 0, ACKREQ_NOW);
      settle();
      check(mirror[34].state == TCP_TIME_WAIT, "session 34 in TIME_WAIT");
      for (int i = 0; i < 200 && !tm_armed[34][TMR_TIME_WAIT]; i++) @(negedge clk);
      check(tm_armed[34][TMR_TIME_WAIT], "TIME_WAIT armed on entry");
      d_prev = tm_deadline[34][TMR_TIME_WAIT];
      next_frame(si);
      check(si.flags == 8'h10 && si.seq == ak && si.ack == fin_seq + 1, "ACK of the peer's FIN");

      // Segments that are not the FIN sent again leave the deadline alone:
      // a FIN at R, a FIN further below, bytes ending below R without FIN,
      // FIN with RST, and FIN without ACK
      tcmds.delete();
      settle(16);
      send_seg(34, 8'h11, fin_seq + 1, ak, 65535, NO_OPTS, 0, ACKREQ_DUP);
      send_seg(34, 8'h11, fin_seq - 5, ak, 65535, NO_OPTS, 0, ACKREQ_DUP, 1'b0);
      send_seg(34, 8'h10, fin_seq - 100, ak, 65535, NO_OPTS, 100, ACKREQ_DUP, 1'b0);
      send_seg(34, 8'h15, fin_seq, ak, 65535, NO_OPTS, 0, ACKREQ_NONE, 1'b0);
      send_seg(34, 8'h01, fin_seq, ak, 65535, NO_OPTS, 0, ACKREQ_DUP, 1'b0);
      settle(60);
      n_tw = 0;
      foreach (tcmds[i]) if (tcmds[i].c.session == 6'd34 && tcmds[i].c.kind == TMR_TIME_WAIT) n_tw++;
      check(n_tw == 0, $sformatf("%0d TIME_WAIT arms by segments other than the FIN sent again",
                                 n_tw));
      check(mirror[34].state == TCP_TIME_WAIT, "TIME_WAIT kept by other segments");
      frames.delete();

      // The FIN alone, then the last bytes with the FIN, each sent again
      for (int plen = 0; plen <= 100; plen += 100) begin
        tcmds.delete();
        frames.delete();
        settle(16);
        send_seg(34, 8'h11, fin_seq - 32'(plen), ak, 65535, NO_OPTS, plen, ACKREQ_DUP, 1'b0);
        for (int i = 0; i < 200 && tcmds.size() == 0; i++) @(negedge clk);
        n_tw = 0;
        foreach (tcmds[i]) if (tcmds[i].c.session == 6'd34 && tcmds[i].c.kind == TMR_TIME_WAIT) n_tw++;
        check(n_tw == 1, $sformatf("%0d TIME_WAIT arms by the FIN sent again with %0d bytes",
                                   n_tw, plen));
        d_new = tm_deadline[34][TMR_TIME_WAIT];
        check(int'(d_new - d_prev) > 0, $sformatf(
              "TIME_WAIT deadline %0d after the FIN sent again, before %0d", d_new, d_prev));
        next_frame(si);
        check(si.flags == 8'h10 && si.seq == ak && si.ack == fin_seq + 1, $sformatf(
              "ACK of the FIN sent again: flags %h seq %h ack %h", si.flags, si.seq, si.ack));
        d_prev = d_new;
      end

      // An expiry at the earlier deadline is ignored, and the session closes
      // at the restarted one
      @(negedge clk);
      tm_deadline[34][TMR_TIME_WAIT] = ts_now;
      settle(40);
      check(mirror[34].state == TCP_TIME_WAIT, "expiry before the restarted deadline ignored");
      @(negedge clk);
      tm_armed[34][TMR_TIME_WAIT]    = 1'b1;
      tm_deadline[34][TMR_TIME_WAIT] = d_prev;
      closed_at = 0;
      for (int i = 0; i < 1000 && closed_at == 0; i++) begin
        @(negedge clk);
        if (mirror[34].state == TCP_CLOSED) closed_at = cyc;
      end
      check(closed_at != 0 && ts_now >= d_prev, $sformatf(
            "TIME_WAIT closes at the restarted deadline (tick %0d, deadline %0d)", ts_now, d_prev));
      settle();
      frames.delete();
      tm_armed[34] = '{default: 0};
    end

    // -------------------------------------------------------------------------
    // The RST of a RESET carries the FIN of the connection it resets
    // (sessions 35 to 39, 48 and 49)
    // -------------------------------------------------------------------------
    for (int c = 0; c < RST_CASES; c++) begin
      int          s;
      int unsigned ak;
      int unsigned fin_seq;
      bit          fin_out;
      bit          rst_seen;
      s       = RST_SESSION[c];
      fin_out = 1'b0;
      open_session(s, 1, 0, 0, 32'h3535_0000 + 32'(s));
      send_commit(s, 100);
      m[s].max = m[s].max + 100;
      peer_ack(s, m[s].max, 65535);
      ak = m[s].max + 1;
      frames.delete();
      if (RST_QUEUED[c]) begin
        // One ACK offered, one complete in the builder and one pending, so
        // the FIN waits behind them
        ctrl_hold = 1'b1;
        for (int i = 0; i < 3; i++) begin
          send_seg(s, 8'h10, m[s].peer_seq, m[s].max, 65535, NO_OPTS, 0, ACKREQ_NOW);
          settle(20);
        end
        send_cmd(s, CMD_CLOSE);
        settle(20);
      end else begin
        case (RST_STATE[c])
          TCP_FIN_WAIT_1, TCP_FIN_WAIT_2, TCP_CLOSING, TCP_TIME_WAIT: begin
            send_cmd(s, CMD_CLOSE);
            next_frame(si);
            check(si.flags == 8'h11 && si.seq == m[s].max, $sformatf("FIN of session %0d", s));
            fin_out = 1'b1;
            if (RST_STATE[c] == TCP_FIN_WAIT_2 || RST_STATE[c] == TCP_TIME_WAIT) begin
              send_seg(s, 8'h10, m[s].peer_seq, ak, 65535, NO_OPTS);
            end
            if (RST_STATE[c] == TCP_CLOSING || RST_STATE[c] == TCP_TIME_WAIT) begin
              fin_seq = rx_mirror[s].rcv_nxt;
              send_seg(s, 8'h11, fin_seq, (RST_STATE[c] == TCP_CLOSING) ? m[s].max : ak,
                       65535, NO_OPTS, 0, ACKREQ_NOW);
              next_frame(si);
              check(si.flags == 8'h10 && si.seq == ak && si.ack == fin_seq + 1, $sformatf(
                    "ACK of the peer's FIN on session %0d: seq %h ack %h", s, si.seq, si.ack));
            end
          end
          TCP_LAST_ACK: begin
            fin_seq = rx_mirror[s].rcv_nxt;
            send_seg(s, 8'h11, fin_seq, m[s].max, 65535, NO_OPTS, 0, ACKREQ_NOW);
            next_frame(si);
            check(si.flags == 8'h10 && si.seq == m[s].max && si.ack == fin_seq + 1, $sformatf(
                  "ACK of the peer's FIN on session %0d: flags %h seq %h ack %h", s, si.flags,
                  si.seq, si.ack));
            send_cmd(s, CMD_CLOSE);
            for (int i = 0; i < 3; i++) begin
              next_frame(si);
              if (si.flags == 8'h11) break;
            end
            check(si.flags == 8'h11 && si.seq == m[s].max, $sformatf(
                  "FIN of session %0d: flags %h seq %h", s, si.flags, si.seq));
            fin_out = 1'b1;
          end
          default: ;
        endcase
      end
      settle();
      check(mirror[s].state == RST_STATE[c], $sformatf(
            "session %0d in state %0d before RESET", s, mirror[s].state));
      if (!RST_QUEUED[c]) frames.delete();
      send_cmd(s, CMD_RESET);
      settle();
      ctrl_hold = 1'b0;
      check(mirror[s].state == TCP_CLOSED, $sformatf("RESET closes session %0d", s));
      settle(60);
      rst_seen = 1'b0;
      while (frames.size() != 0) begin
        decode(frames.pop_front(), si);
        check(!si.flags[0], $sformatf("FIN of session %0d after its RESET", s));
        if (si.flags[2]) begin
          rst_seen = 1'b1;
          check(si.flags == 8'h04 && si.seq == m[s].max + 32'(fin_out) && si.ack == 0 &&
                si.sport == exp_port[s], $sformatf(
                "RST of session %0d (case %0d): seq %h, expected %h", s, c, si.seq,
                m[s].max + 32'(fin_out)));
        end
      end
      check(rst_seen, $sformatf("RST of session %0d", s));
      tm_armed[s] = '{default: 0};
    end

    // -------------------------------------------------------------------------
    // The RST of the last backoff after our FIN carries snd_max + 1 (session 51)
    // -------------------------------------------------------------------------
    begin
      int n_fin;
      bit rst_seen;
      open_session(51, 1, 0, 0, 32'h5151_0000);
      frames.delete();
      evs.delete();
      send_cmd(51, CMD_CLOSE);
      n_fin    = 0;
      rst_seen = 1'b0;
      for (int i = 0; i < 40000 && !rst_seen; i++) begin
        @(negedge clk);
        while (frames.size() != 0) begin
          decode(frames.pop_front(), si);
          if (si.flags == 8'h11) begin
            n_fin++;
            check(si.seq == m[51].max, "FIN sent again at snd_max");
          end else if (si.flags[2]) begin
            rst_seen = 1'b1;
            check(si.seq == m[51].max + 1 && si.ack == 0, $sformatf(
                  "RST of the last backoff after the FIN: seq %h, expected %h", si.seq,
                  m[51].max + 1));
          end
        end
      end
      check(rst_seen, "RST of the last backoff after the FIN");
      check(n_fin == 1 + int'(glb_cfg.backoff_limit), $sformatf(
            "%0d FIN segments before the RST, expected %0d", n_fin, 1 + glb_cfg.backoff_limit));
      check(mirror[51].state == TCP_CLOSED, "backoff limit closes session 51");
      settle();
      check(evs.size() == 1 && evs[0].closed && evs[0].timeout, "timeout event of session 51");
      tm_armed[51] = '{default: 0};
    end

    // -------------------------------------------------------------------------
    // A held fast retransmit goes ahead of the pieces of a lower session
    // (sessions 5, 40 and 41)
    // -------------------------------------------------------------------------
    begin
      int unsigned una0;
      int unsigned una40;
      int          smss;
      settle(40);
      open_session(5, 0, 0, 0, 32'h0505_0000);
      smss = m[5].smss;
      for (int i = 0; i < 7; i++) begin
        send_commit(5, 512);
        m[5].max = m[5].max + 512;
      end
      una0 = m[5].una;
      settle();
      retxs.delete();
      while (retxs.size() == 0) @(posedge clk);
      settle(4);
      check(retxs.size() == 1 && retxs[0].r.seq == una0, "timeout request of session 5");
      m[5].ssthresh = 3584 / 2;
      m[5].cwnd     = smss;
      m[5].recover  = m[5].max;

      // Expiries are held back, so only the requests below are raised
      tm_hold = 1'b1;
      open_session(40, 1, 0, 0, 32'h4040_1000);
      open_session(41, 1, 0, 0, 32'h4141_1000);
      for (int i = 0; i < 3; i++) begin
        send_commit(40, 1000);
        m[40].max = m[40].max + 1000;
        send_commit(41, 1000);
        m[41].max = m[41].max + 1000;
      end
      settle();

      // Session 41 holds the channel with its fast retransmit
      retx_hold = 1'b1;
      for (int d = 1; d <= 3; d++) begin
        send_seg(41, 8'h10, m[41].peer_seq, m[41].una, 65535, NO_OPTS);
        settle(4);
      end
      check(retx_req_valid && retx_req.session == 6'd41, "fast retransmit of session 41 held");

      // Two ACKs leave the range [una0 + 2 SMSS, una0 + 5 SMSS) of session 5
      // to be requested in three pieces
      peer_ack(5, una0 + 32'(smss), 65535);
      peer_ack(5, una0 + 32'(2 * smss), 65535);
      check_mirror(5, "two ACKs in timeout recovery under a held channel");

      // Third duplicate ACK of session 40
      una40 = m[40].una;
      for (int d = 1; d <= 3; d++) begin
        send_seg(40, 8'h10, m[40].peer_seq, una40, 65535, NO_OPTS);
        settle(4);
      end
      settle(20);
      check(retx_req_valid && retx_req.session == 6'd41, "session 41 still holds the channel");
      retxs.delete();
      retx_hold = 1'b0;
      settle(40);
      check(retxs.size() == 5, $sformatf("%0d requests after the release, expected 5",
                                         retxs.size()));
      if (retxs.size() == 5) begin
        check(retxs[0].r.session == 6'd41, "presented request of session 41 first");
        check(retxs[1].r.session == 6'd40 && retxs[1].r.seq == una40 &&
              retxs[1].r.len == PLEN_W'(m[40].smss), $sformatf(
              "second request session %0d seq %h, expected the fast retransmit of session 40",
              retxs[1].r.session, retxs[1].r.seq));
        for (int i = 0; i < 3; i++) begin
          check(retxs[2+i].r.session == 6'd5 &&
                retxs[2+i].r.seq == una0 + 32'((2 + i) * smss) &&
                int'(retxs[2+i].r.len) == smss, $sformatf(
                "piece %0d of session 5: session %0d seq %h len %0d", i, retxs[2+i].r.session,
                retxs[2+i].r.seq, retxs[2+i].r.len));
        end
      end
      send_cmd(5, CMD_RESET);
      send_cmd(40, CMD_RESET);
      send_cmd(41, CMD_RESET);
      settle(40);
      frames.delete();
      retxs.delete();
      tm_armed[5]  = '{default: 0};
      tm_armed[40] = '{default: 0};
      tm_armed[41] = '{default: 0};
      tm_hold      = 1'b0;
    end

    // -------------------------------------------------------------------------
    // A third duplicate ACK in timeout recovery drops the pending pieces,
    // with a held and with a direct fast retransmit (sessions 44 to 47)
    // -------------------------------------------------------------------------
    for (int direct = 0; direct < 2; direct++) begin
      int          s;
      int          other;
      int unsigned una0;
      int          smss;
      longint      flight;
      s     = direct ? 46 : 44;
      other = s + 1;
      open_session(s, 0, 0, 0, 32'h4444_0000 + 32'(s));
      smss = m[s].smss;
      for (int i = 0; i < 7; i++) begin
        send_commit(s, 512);
        m[s].max = m[s].max + 512;
      end
      una0 = m[s].una;
      settle();
      retxs.delete();
      while (retxs.size() == 0) @(posedge clk);
      settle(4);
      check(retxs.size() == 1 && retxs[0].r.seq == una0, $sformatf(
            "timeout request of session %0d", s));
      m[s].ssthresh = 3584 / 2;
      m[s].cwnd     = smss;
      m[s].recover  = m[s].max;
      tm_hold       = 1'b1;

      // The other session holds the channel with its fast retransmit
      open_session(other, 1, 0, 0, 32'h4545_0000 + 32'(other));
      for (int i = 0; i < 3; i++) begin
        send_commit(other, 1000);
        m[other].max = m[other].max + 1000;
      end
      settle();
      retx_hold = 1'b1;
      for (int d = 1; d <= 3; d++) begin
        send_seg(other, 8'h10, m[other].peer_seq, m[other].una, 65535, NO_OPTS);
        settle(4);
      end
      check(retx_req_valid && retx_req.session == 6'(other), $sformatf(
            "fast retransmit of session %0d held", other));

      // Two pieces pending, then three duplicate ACKs
      peer_ack(s, una0 + 32'(smss), 65535);
      check_mirror(s, "ACK in timeout recovery under a held channel");
      // Each duplicate ACK is written back before the next, so the third
      // enters the pipeline in the cycle after its transfer
      retxs.delete();
      for (int d = 1; d <= 2; d++) begin
        send_seg(s, 8'h10, m[s].peer_seq, m[s].una, 65535, NO_OPTS);
        settle(12);
      end
      send_seg(s, 8'h10, m[s].peer_seq, m[s].una, 65535, NO_OPTS);
      if (direct) begin
        // Release in the cycle in which the fast retransmit leaves stage A,
        // so it finds the channel free
        @(posedge clk);
        @(negedge clk);
      end else begin
        settle(20);
        check(retx_req_valid && retx_req.session == 6'(other), $sformatf(
              "session %0d still holds the channel", other));
      end
      retx_hold = 1'b0;
      settle(40);
      flight = longint'(m[s].max - m[s].una);
      m[s].ssthresh = (flight / 2 > 2 * smss) ? flight / 2 : 2 * smss;
      m[s].cwnd     = m[s].ssthresh + 3 * smss;
      m[s].rec      = 1'b1;
      m[s].recover  = m[s].max;
      check_mirror(s, "third duplicate ACK in timeout recovery");
      check(retxs.size() == 2, $sformatf(
            "%0d requests after the third duplicate ACK of session %0d, expected 2", retxs.size(),
            s));
      if (retxs.size() == 2) begin
        check(retxs[0].r.session == 6'(other), "presented request of the other session first");
        check(retxs[1].r.session == 6'(s) && retxs[1].r.seq == m[s].una &&
              int'(retxs[1].r.len) == smss, $sformatf(
              "fast retransmit of session %0d: session %0d seq %h len %0d", s,
              retxs[1].r.session, retxs[1].r.seq, retxs[1].r.len));
        if (direct) begin
          check(retxs[1].at - seg_cyc == 3, $sformatf(
                "direct fast retransmit %0d cycles after the ACK transfer, expected 3",
                retxs[1].at - seg_cyc));
        end
      end
      send_cmd(s, CMD_RESET);
      send_cmd(other, CMD_RESET);
      settle(40);
      frames.delete();
      retxs.delete();
      tm_armed[s]     = '{default: 0};
      tm_armed[other] = '{default: 0};
      tm_hold         = 1'b0;
    end

    // -------------------------------------------------------------------------
    // Reset in mid-traffic, then a command from the first cycle
    // -------------------------------------------------------------------------
    begin
      @(negedge clk);
      rst_n = 1'b0;
      seg_valid    = 1'b1;
      commit_valid = 1'b1;
      cmd_valid    = 1'b1;
      repeat (3) @(negedge clk);
      check(!seg_ready && !cmd_ready && !commit_ready, "no ready in reset");
      seg_valid    = 1'b0;
      commit_valid = 1'b0;
      for (int s = 0; s < SESSIONS; s++) tm_armed[s] = '{default: 0};
      rst_n = 1'b1;
      check(mirror[6].state == TCP_CLOSED, "reset closes every session");
      cmd_valid   = 1'b1;
      cmd.session = 6'd9;
      cmd.op      = CMD_OPEN;
      #2;
      check(!cmd_ready, "no command taken in the first cycle after reset");
      @(negedge clk);
      #2;
      check(cmd_ready, "command taken in the second cycle after reset");
      @(negedge clk);
      cmd_valid = 1'b0;
      settle(400);
      check(mirror[9].state == TCP_SYN_SENT, "open after reset");
    end

    // -------------------------------------------------------------------------
    // Commands from the first cycle after reset wait for the sweep
    // -------------------------------------------------------------------------
    begin
      int waited;
      @(negedge clk);
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      for (int s = 0; s < SESSIONS; s++) tm_armed[s] = '{default: 0};
      frames.delete();
      cmd_valid   = 1'b1;
      cmd.session = 6'd12;
      cmd.op      = CMD_RESET;
      rst_n       = 1'b1;
      #2;
      check(!cmd_ready, "RESET not taken in the first cycle after reset");
      @(negedge clk);
      #2;
      check(cmd_ready, "RESET taken in the second cycle after reset");
      @(negedge clk);
      cmd.session = 6'd13;
      cmd.op      = CMD_CLOSE;
      waited      = 0;
      #2;
      while (!cmd_ready) begin
        @(negedge clk);
        #2;
        waited++;
      end
      @(negedge clk);
      cmd_valid = 1'b0;
      check(waited >= SESSIONS - 1, $sformatf(
            "second command taken %0d cycles later, before the sweep ended", waited));
      settle(200);
      check(frames.size() == 0, "no segment for commands to closed sessions");
      for (int s = 0; s < SESSIONS; s++) begin
        check(sess_state[s] == TCP_CLOSED && mirror[s].state == TCP_CLOSED,
              $sformatf("session %0d closed after commands in the sweep", s));
      end
    end

    // -------------------------------------------------------------------------
    // Reset in mid-sweep, then a configuration write and an open
    // -------------------------------------------------------------------------
    begin
      seg_info_t si;
      @(negedge clk);
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      for (int s = 0; s < SESSIONS; s++) tm_armed[s] = '{default: 0};
      rst_n = 1'b1;
      repeat (SESSIONS / 2) @(negedge clk);
      rst_n = 1'b0;
      repeat (2) @(negedge clk);
      rst_n = 1'b1;
      repeat (SWEEP_CYCLES) @(negedge clk);
      check(mirror[9].state == TCP_CLOSED && sess_state[9] == TCP_CLOSED,
            "reset in mid-sweep closes every session");
      write_sess_cfg(5, sess_cfg_init[5]);
      frames.delete();
      cams.delete();
      send_cmd(5, CMD_OPEN);
      next_frame(si, 400);
      check(si.flags == 8'h02 && si.dport == 32'(sess_cfg_init[5].peer_port),
            "SYN to the configured peer after a reset in mid-sweep");
      check(cams.size() == 1 && cams[0].peer_ip == sess_cfg_init[5].peer_ip,
            "CAM entry of the configured peer after a reset in mid-sweep");
      check(mirror[5].state == TCP_SYN_SENT, "open after a reset in mid-sweep");
    end

    $display("LFSR compared over %0d cycles", lfsr_checked);
    $display("State vector and read port compared over %0d cycles", table_checked);
    for (int w = 0; w < 2; w++) begin
      for (int t = 0; t < 2; t++) begin
        check(syn_seen[w][t], $sformatf("no SYN with window scale %0d and timestamps %0d", w, t));
      end
    end
    if (errors == 0) $display("PASS tb_tcp_state (%0d checks)", checks);
    else $fatal(1, "FAIL tb_tcp_state: %0d errors in %0d checks", errors, checks);
    $finish;
  end

  initial begin
    #50_000_000;
    $fatal(1, "FAIL tb_tcp_state: timeout");
  end

endmodule
