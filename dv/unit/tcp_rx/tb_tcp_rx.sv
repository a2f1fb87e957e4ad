// =============================================================================
// tb_tcp_rx.sv : acceptability, reordering, delivery and rate tests
// =============================================================================

module tb_tcp_rx;
  import tmb_pkg::*;

  typedef byte unsigned bytes_t[$];

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                              clk = 1'b0;
  logic                              rst_n = 1'b0;
  tmb_glb_cfg_t                      glb_cfg;
  tmb_tcp_state_e    [ SESSIONS-1:0] sess_state;
  logic                              rxd_valid;
  logic                              rxd_ready;
  logic              [          3:0] rxd_aside;
  tmb_rx_desc_t                      rxd;
  logic                              ing_rd_en;
  logic              [          7:0] ing_rd_addr;
  logic              [        255:0] ing_rd_data;
  logic                              ing_free_valid;
  logic              [          8:0] ing_free_words;
  logic                              rx_ctl_valid;
  tmb_rx_ctl_t                       rx_ctl;
  logic                              seg_valid;
  logic                              seg_ready;
  tmb_seg_t                          seg;
  logic              [RXM_LANES-1:0] rxm_wr_valid;
  tmb_rx_mirror_wr_t [RXM_LANES-1:0] rxm_wr;
  logic              [SESSION_W-1:0] rxm_rd_session;
  tmb_rx_mirror_t                    rxm_rd;
  tmb_rx_mirror_t    [ SESSIONS-1:0] rx_mirror;
  logic                              rxp_tvalid;
  logic                              rxp_tready;
  logic              [         63:0] rxp_tdata;
  logic              [          7:0] rxp_tkeep;
  logic                              rxp_tlast;
  logic              [SESSION_W-1:0] rxp_tuser;
  tmb_stat_t                         stat_out;

  always #1 clk = ~clk;

  tmb_tcp_rx u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .glb_cfg       (glb_cfg),
      .sess_state    (sess_state),
      .rxd_valid     (rxd_valid),
      .rxd_ready     (rxd_ready),
      .rxd_aside     (rxd_aside),
      .rxd           (rxd),
      .ing_rd_en     (ing_rd_en),
      .ing_rd_addr   (ing_rd_addr),
      .ing_rd_data   (ing_rd_data),
      .ing_free_valid(ing_free_valid),
      .ing_free_words(ing_free_words),
      .rx_ctl_valid  (rx_ctl_valid),
      .rx_ctl        (rx_ctl),
      .seg_valid     (seg_valid),
      .seg_ready     (seg_ready),
      .seg           (seg),
      .rxm_wr_valid  (rxm_wr_valid),
      .rxm_wr        (rxm_wr),
      .rxm_rd_session(rxm_rd_session),
      .rxm_rd        (rxm_rd),
      .rxp_tvalid    (rxp_tvalid),
      .rxp_tready    (rxp_tready),
      .rxp_tdata     (rxp_tdata),
      .rxp_tkeep     (rxp_tkeep),
      .rxp_tlast     (rxp_tlast),
      .rxp_tuser     (rxp_tuser),
      .stat_out      (stat_out)
  );

  // ===========================================================================
  // Copy of the receive sequence space, kept from the write-back lanes
  // ===========================================================================

  logic [RXM_LANES-1:0][SESSION_W-1:0] lane_session;
  tmb_rx_mirror_t [RXM_LANES-1:0] lane_rec;

  always_comb begin
    for (int l = 0; l < RXM_LANES; l++) begin
      lane_session[l] = rxm_wr[l].session;
      lane_rec[l]     = rxm_wr[l].rec;
    end
  end

  tmb_sess_table #(
      .T    (tmb_rx_mirror_t),
      .LANES(RXM_LANES),
      .RESET('0)
  ) u_copy (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_valid  (rxm_wr_valid),
      .wr_session(lane_session),
      .wr_data   (lane_rec),
      .entries   (rx_mirror)
  );

  // The read port returns the entry of a random session one cycle later, and
  // it must equal the copy of that cycle.
  logic           read_check;
  tmb_rx_mirror_t read_expect;
  int             read_checks;

  always @(negedge clk) rxm_rd_session <= SESSION_W'($urandom);

  always @(posedge clk) begin
    read_check  <= rst_n;
    read_expect <= rx_mirror[rxm_rd_session];
  end

  always @(negedge clk) begin
    if (rst_n && read_check) begin
      read_checks++;
      if (rxm_rd != read_expect) fail("read port differs from the write-back copy");
    end
  end

  int errors;
  int cycle;

  always @(posedge clk) cycle++;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  // Payload byte at sequence number x of session s
  function automatic byte unsigned stream_byte(int s, logic [31:0] x);
    return 8'(x * 7 + 32'(s) * 13 + (x >> 9));
  endfunction

  // ===========================================================================
  // Ingress buffer model
  // ===========================================================================

  byte unsigned ing_mem     [8192];
  int           alloc_q     [   $];  // words of each payload descriptor, oldest first
  int           alloc_word;
  int           ing_used;
  int           outstanding;
  logic         rd_prev;

  function automatic logic [12:0] ingress_put(bytes_t payload);
    int off = ($urandom_range(1) != 0) ? 4 : 0;
    int words = (off + payload.size() + 31) / 32;
    logic [12:0] ptr = 13'(alloc_word * 32 + off);
    foreach (payload[i]) ing_mem[(int'(ptr)+i)%8192] = payload[i];
    alloc_word = (alloc_word + words) % 256;
    alloc_q.push_back(words);
    ing_used += words;
    outstanding++;
    return ptr;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_prev <= 1'b0;
    end else begin
      rd_prev <= ing_rd_en;
      if (ing_rd_en) begin
        if (rd_prev) fail("ingress: reads in consecutive cycles");
        for (int i = 0; i < 32; i++) ing_rd_data[8*i+:8] <= ing_mem[32*int'(ing_rd_addr)+i];
      end
      if (ing_free_valid) begin
        if (alloc_q.size() == 0) begin
          fail("ingress: free with nothing allocated");
        end else begin
          int words;
          words = alloc_q.pop_front();
          if (words != int'(ing_free_words)) begin
            fail($sformatf("ingress: freed %0d words, descriptor held %0d", ing_free_words, words));
          end
          ing_used -= words;
          outstanding--;
        end
      end
    end
  end

  // ===========================================================================
  // Receiver model
  // ===========================================================================

  typedef struct {
    int          session;
    logic [31:0] seq;
    logic [31:0] seq_end;
  } stored_t;

  logic [31:0] m_rcv[SESSIONS];
  bit m_fin[SESSIONS];
  stored_t m_slots[$];
  logic [31:0] m_next_byte[SESSIONS];  // next payload sequence number expected on rxp
  int exp_count;
  int exp_next;
  int rcv_seen;  // rcv_nxt with the last event of an unchecked drain

  // Expected events, per session in descriptor order. Each carries its
  // place in the descriptor order, whether its segment removes stored
  // segments, and whether its descriptor was set aside, which it is when an
  // earlier event of its session that removes stored segments, or an earlier
  // set-aside one, was still untransferred when it was taken from rxd. Only
  // those two kinds of event may be passed by other sessions.
  typedef struct {
    tmb_seg_t    seg;
    logic [31:0] rcv;
    bit          rcv_any;
    bit          connects;
    bit          taken;
    bit          aside;
    int          index;
  } exp_t;

  exp_t exp_q   [SESSIONS][$];
  bit   exp_open[int];

  // Cycles of each expected event's take from rxd and transfer on seg, and
  // of the last rx_mirror write of each session
  int   tick;
  int   take_at [int];
  int   seg_at  [int];
  int   wr_at   [SESSIONS];
  int   xfer_at [SESSIONS];

  // Header stage occupancy and second takes of set-aside descriptors. A
  // descriptor taken in cycle t holds the header stage from t + 1, only in
  // t + 1 when it is set aside, and else through t + 4, after which its
  // event waits up to its transfer. An event that removes stored segments
  // leaves in t + 5 unless a control change of its session met it.
  localparam int ASIDE_ENTRIES = 8;
  localparam int AHEAD_LIMIT = 7;
  localparam int STOP_LIMIT = 6;
  localparam int INT_MAX = 32'h7FFF_FFFF;

  // One set-aside descriptor, from the cycle after its H1 (shown) up to its
  // removal five cycles after the take that is committed (gone).
  typedef struct {
    int index;
    int session;
    int shown;
    int gone;
    bit ready;
    bit flying;
    int flown;
  } aside_t;

  aside_t aside_q      [$];
  int     retake_at    [int];
  int     stop_at      [int];
  int     aside_count;
  int     ahead_count;
  int     hdr_at;
  int     hdr_index;
  int     hdr_session;
  bit     hdr_aside;
  bit     hdr_leaves;
  bit     run_seen;
  bit     trace_on;
  int     aside_trace  [int];
  bit     valid_trace  [int];

  // Where a control change met an in-order descriptor of 1 to 2047 bytes
  typedef enum int {
    MET_BEFORE,  // applied at or before the take: judged against the new state
    MET_KILLED,  // taken in the four cycles before the apply cycle
    MET_DONE     // taken earlier: complete
  } met_e;

  // A set-aside descriptor watched against one control change. Its outcome
  // is settled once its second take and the apply cycle are known, which is
  // at least five cycles before its event can leave.
  int           met_index;
  int           met_apply;
  met_e         met_now;
  bit           met_unacceptable;
  tmb_rx_desc_t met_desc;
  bit           met_open;
  logic  [31:0] met_rcv;
  logic  [31:0] met_rcv_open;
  bit           met_rcv_any;

  function automatic void expect_event(tmb_seg_t e, logic [31:0] r, bit connects, bit rcv_any = 0);
    exp_t x;
    x.seg      = e;
    x.rcv      = r;
    x.rcv_any  = rcv_any;
    x.connects = connects;
    x.index    = exp_next++;
    exp_q[int'(e.session)].push_back(x);
    exp_open[x.index] = connects;
    exp_count++;
  endfunction

  function automatic void expect_clear();
    for (int i = 0; i < SESSIONS; i++) exp_q[i].delete();
    exp_open.delete();
    take_at.delete();
    seg_at.delete();
    retake_at.delete();
    stop_at.delete();
    aside_q.delete();
    aside_count = 0;
    ahead_count = 0;
    hdr_at    = -100;
    hdr_index = -1;
    hdr_aside = 1;
    met_index = -1;
    exp_count = 0;
  endfunction
  int exp_stat[STAT_N];
  int got_stat[STAT_N];

  function automatic logic [31:0] window();
    int shift = (glb_cfg.wscale > 14) ? 14 : int'(glb_cfg.wscale);
    return 32'(glb_cfg.rcv_window) << shift;
  endfunction

  function automatic bit before_eq(logic [31:0] a, logic [31:0] b);
    return $signed(b - a) >= 0;
  endfunction

  // Event of descriptor d with its header fields and no outcome yet
  function automatic tmb_seg_t seg_of(tmb_rx_desc_t d);
    tmb_seg_t e = '0;
    e.session     = d.session;
    e.seq         = d.seq;
    e.ack         = d.ack;
    e.flags       = d.flags;
    e.window      = d.window;
    e.opts        = d.opts;
    e.payload_len = d.payload_len;
    return e;
  endfunction

  function automatic void model(tmb_rx_desc_t d);
    int                    s = int'(d.session);
    tmb_tcp_state_e        st = sess_state[s];
    logic           [31:0] w = window();
    logic           [31:0] rcv = m_rcv[s];
    logic           [31:0] off = d.seq - rcv;
    int                    plen = int'(d.payload_len);
    bit                    fin = d.flags[TCP_FIN];
    bit                    syn = d.flags[TCP_SYN];
    bit                    rst = d.flags[TCP_RST];
    int                    seglen = plen + int'(fin);
    bit                    acceptable;
    bit                    connects = 0;
    tmb_seg_t              e;

    e         = seg_of(d);
    e.ack_req = ACKREQ_NONE;
    exp_stat[ST_RX_SEGMENTS]++;

    if (seglen == 0) acceptable = (w == 0) ? (off == 0) : (off < w);
    else acceptable = (w != 0) && ((off < w) || (off + 32'(seglen) - 1 < w));

    if (st == TCP_SYN_SENT) begin
      e.accepted = syn || rst;
      if (e.accepted && plen != 0) exp_stat[ST_RX_PAYLOAD_DROP]++;
    end else if (st == TCP_CLOSED) begin
      e.accepted = 0;
    end else if (rst) begin
      e.accepted = acceptable;
    end else if (!acceptable) begin
      e.accepted = 0;
      e.ack_req  = ACKREQ_DUP;
      exp_stat[ST_RX_UNACCEPTABLE]++;
    end else if (!d.flags[TCP_ACK]) begin
      e.accepted = 0;
      if (plen != 0) exp_stat[ST_RX_PAYLOAD_DROP]++;
    end else if (off != 0 && !off[31]) begin
      e.accepted = 1;
      if (plen == 0) begin
        e.ack_req = fin ? ACKREQ_DUP : ACKREQ_NONE;
      end else begin
        e.ack_req = ACKREQ_DUP;
        if (m_fin[s]) begin
          exp_stat[ST_RX_PAYLOAD_DROP]++;
        end else begin
          int keep = plen;
          bit covered = 0;
          if (32'(keep) > w - off) keep = int'(w - off);
          if (keep > 2048 - int'(d.payload_ptr[4:0])) keep = 2048 - int'(d.payload_ptr[4:0]);
          foreach (m_slots[k]) begin
            if (m_slots[k].session == s && before_eq(
                    m_slots[k].seq, d.seq
                ) && before_eq(
                    d.seq + 32'(keep), m_slots[k].seq_end
                )) begin
              covered = 1;
            end
          end
          if (!covered) begin
            if (m_slots.size() < 8) begin
              stored_t n;
              n.session = s;
              n.seq     = d.seq;
              n.seq_end = d.seq + 32'(keep);
              m_slots.push_back(n);
              exp_stat[ST_RX_OUT_OF_ORDER]++;
            end else begin
              exp_stat[ST_RX_REORDER_DROP]++;
            end
          end
        end
      end
    end else begin
      e.accepted = 1;
      begin
        int trim = int'(rcv - d.seq);
        int avail = plen - trim;
        if (m_fin[s]) begin
          e.ack_req = (avail > 0 || fin) ? ACKREQ_DUP : ACKREQ_NONE;
          if (avail > 0) exp_stat[ST_RX_PAYLOAD_DROP]++;
        end else begin
          int deliver = (32'(avail) < w) ? avail : int'(w);
          bit fin_take = fin && (32'(avail) < w);
          int adv = deliver + int'(fin_take);
          bit hole = 0;
          bit again = 1;
          connects = 0;
          if (deliver < avail) exp_stat[ST_RX_PAYLOAD_DROP]++;
          rcv = rcv + 32'(adv);
          foreach (m_slots[k])
          if (m_slots[k].session == s && before_eq(m_slots[k].seq, rcv)) hole = 1;
          if (adv == 0) e.ack_req = ACKREQ_NONE;
          else if (hole || fin_take) e.ack_req = ACKREQ_NOW;
          else e.ack_req = ACKREQ_DELAYED;
          e.fin_take = fin_take;
          // A FIN taken ends the stream, so the stored segments are dropped.
          connects   = hole && !fin_take;
          if (fin_take) begin
            m_fin[s] = 1;
            again = 0;
            for (int k = m_slots.size() - 1; k >= 0; k--) begin
              if (m_slots[k].session == s) m_slots.delete(k);
            end
          end
          while (again) begin
            again = 0;
            foreach (m_slots[k]) begin
              if (m_slots[k].session == s && before_eq(m_slots[k].seq, rcv)) begin
                if ($signed(m_slots[k].seq_end - rcv) > 0) rcv = m_slots[k].seq_end;
                m_slots.delete(k);
                again = 1;
                break;
              end
            end
          end
          m_rcv[s] = rcv;
        end
      end
    end
    expect_event(e, m_rcv[s], connects);
  endfunction

  // ===========================================================================
  // Descriptor driver
  // ===========================================================================

  tmb_rx_desc_t drv_q         [$];
  int           accept_cycles [$];
  bit           payload_limit;

  always @(posedge clk) begin
    if (rst_n && rxd_valid && rxd_ready) begin
      accept_cycles.push_back(cycle);
      void'(drv_q.pop_front());
    end
  end

  task automatic driver();
    forever begin
      @(negedge clk);
      rxd_valid = 1'b0;
      if (rst_n && drv_q.size() != 0) begin
        rxd_valid = 1'b1;
        rxd       = drv_q[0];
      end
    end
  endtask

  // Build a descriptor for sequence range [seq, seq+len) of session s.
  function automatic tmb_rx_desc_t make_desc(int s, logic [31:0] seq, int len, logic [7:0] flags);
    tmb_rx_desc_t d = '0;
    bytes_t       p;
    d.session     = SESSION_W'(s);
    d.seq         = seq;
    d.ack         = 32'h5000_0000 + 32'(s);
    d.flags       = flags;
    d.window      = 16'(len);
    d.payload_len = PLEN_W'(len);
    for (int i = 0; i < len; i++) p.push_back(stream_byte(s, seq + 32'(i)));
    if (len != 0) d.payload_ptr = ingress_put(p);
    return d;
  endfunction

  // Queue d and drive it on rxd from this negedge rather than the next
  function automatic void offer_now(tmb_rx_desc_t d);
    drv_q.push_back(d);
    rxd_valid = 1'b1;
    rxd       = d;
  endfunction

  task automatic send(int s, logic [31:0] seq, int len, logic [7:0] flags = 8'h10);
    tmb_rx_desc_t d;
    // A payload descriptor needs ingress space, as tmb_rx_parse would check.
    while (len != 0 && (outstanding >= 32 || ing_used + 66 > 256)) @(negedge clk);
    d = make_desc(s, seq, len, flags);
    model(d);
    drv_q.push_back(d);
    @(negedge clk);
  endtask

  // ===========================================================================
  // Monitors
  // ===========================================================================

  int segs_ok;
  int bytes_ok;
  int rxp_beats;
  bit rand_rxp;
  bit rand_seg;
  bit hold_rxp;
  bit hold_seg;

  always @(posedge clk) begin
    if (rst_n && seg_valid && seg_ready) begin
      if (exp_q[int'(seg.session)].size() == 0) begin
        fail("seg: unexpected event");
      end else begin
        exp_t            x;
        tmb_seg_t        e;
        logic     [31:0] r;
        x = exp_q[int'(seg.session)].pop_front();
        e = x.seg;
        r = x.rcv;
        exp_count--;
        exp_open.delete(x.index);
        seg_at[x.index] = tick;
        xfer_at[int'(seg.session)] = tick;
        if (!x.taken) fail($sformatf("seg: s%0d event %0d before its descriptor was taken",
                                     seg.session, x.index));
        foreach (exp_open[i]) begin
          if (i < x.index && !exp_open[i]) begin
            fail($sformatf(
                 "seg: s%0d event %0d passed event %0d, which removes no stored segment and was not set aside",
                 seg.session,
                 x.index,
                 i
                 ));
          end
        end
        if (x.rcv_any) rcv_seen = int'(rx_mirror[seg.session].rcv_nxt);
        if (seg != e) begin
          fail($sformatf(
               "seg: s%0d seq %h got accepted %0d ack_req %0d, expected %0d %0d",
               seg.session,
               seg.seq,
               seg.accepted,
               seg.ack_req,
               e.accepted,
               e.ack_req
               ));
        end else begin
          segs_ok++;
        end
        if (!x.rcv_any && rx_mirror[seg.session].rcv_nxt != r) begin
          fail($sformatf(
               "seg: s%0d rcv_nxt %h expected %h", seg.session, rx_mirror[seg.session].rcv_nxt, r));
        end
      end
    end
    if (rst_n && rxp_tvalid && rxp_tready) begin
      int s;
      s = int'(rxp_tuser);
      rxp_beats++;
      if (!$onehot(
              {1'b0, rxp_tkeep} + 9'd1
          ) || rxp_tkeep == 0 || (!rxp_tlast && rxp_tkeep != 8'hFF)) begin
        fail($sformatf("rxp: keep %b", rxp_tkeep));
      end
      for (int lane = 0; lane < 8; lane++) begin
        if (rxp_tkeep[lane]) begin
          if (rxp_tdata[8*lane+:8] != stream_byte(s, m_next_byte[s])) begin
            fail($sformatf(
                 "rxp: s%0d byte at %h is %h, expected %h",
                 s,
                 m_next_byte[s],
                 rxp_tdata[8*lane+:8],
                 stream_byte(
                     s, m_next_byte[s]
                 )
                 ));
          end
          m_next_byte[s]++;
          bytes_ok++;
        end
      end
    end
    if (rst_n) for (int i = 0; i < STAT_N; i++) got_stat[i] += int'(stat_out[i]);

    // Takes follow the transfers of the same cycle, because an event that
    // leaves in the cycle its session's next descriptor is taken no longer
    // holds that descriptor.
    if (rst_n) note_retake(rxd_valid && rxd_ready);
    if (rst_n && rxd_valid && rxd_ready) note_take(int'(rxd.session));
    if (rst_n && rx_ctl_valid && !hdr_aside && hdr_leaves && int'(rx_ctl.session) == hdr_session &&
        tick + 1 <= hdr_at + 5) begin
      hdr_leaves = 0;
    end
    if (rst_n) begin
      for (int l = 0; l < RXM_LANES; l++) if (rxm_wr_valid[l]) wr_at[int'(rxm_wr[l].session)] = tick;
    end
    if (rst_n && trace_on) begin
      aside_trace[tick] = int'(rxd_aside);
      valid_trace[tick] = rxd_valid;
    end
    run_seen = rst_n;
    tick++;
  end

  // Whether the header stage holds no descriptor and no waiting event in
  // cycle c, from the last descriptor taken before c
  function automatic bit header_free(int c);
    if (hdr_aside) return c > hdr_at + 1;
    if (c <= hdr_at + 4) return 0;
    if (hdr_leaves) return c > hdr_at + 5;
    return seg_at.exists(hdr_index) && seg_at[hdr_index] < c;
  endfunction

  function automatic void hold_header(int index, int s, bit aside, bit leaves);
    hdr_at      = tick;
    hdr_index   = index;
    hdr_session = s;
    hdr_aside   = aside;
    hdr_leaves  = leaves;
  endfunction

  // Whether set-aside entry i is in the buffer in this cycle
  function automatic bit aside_shown(int i);
    return tick >= aside_q[i].shown && tick < aside_q[i].gone;
  endfunction

  function automatic bit aside_holds(int index);
    foreach (aside_q[i]) if (aside_q[i].index == index) return 1;
    return 0;
  endfunction

  // A set-aside descriptor may go on unless an earlier event of its
  // session that removes stored segments is held or queued. That event
  // leaves the event register in the cycle after H4, six cycles after its
  // take, and binds the session until its transfer.
  function automatic bit aside_free(int index, int s);
    foreach (exp_q[s][k]) begin
      int at;
      if (exp_q[s][k].index == index) return 1;
      if (!exp_q[s][k].connects || aside_holds(exp_q[s][k].index)) continue;
      if (retake_at.exists(exp_q[s][k].index)) at = retake_at[exp_q[s][k].index];
      else if (take_at.exists(exp_q[s][k].index)) at = take_at[exp_q[s][k].index];
      else continue;
      if (tick >= at + 6) return 0;
    end
    return 1;
  endfunction

  // Set-aside descriptors and the header stage in one cycle, after the
  // transfers of the cycle. The stage keeps one count, 0 while no entry is
  // ready. An entry that becomes ready raises it to at least the entries
  // older than it, and every rxd take and stop while one is ready adds one,
  // so neither a take again nor a removal lowers it. A descriptor on rxd
  // goes ahead of the ready entries while the count is below 7. A ready one
  // is taken again, oldest first, in a cycle in which the stage is free and
  // rxd gives none. In H1 to H3 the entry is
  // stopped by a valid rxd descriptor of another session while the count
  // is below 6 and fewer than eight are set aside, and it is committed in
  // H3 and removed five cycles after its take. The count of rxd_aside and
  // the free rxd_ready follow from these.
  function automatic void note_retake(bit rxd_take);
    int older = 0;
    int pick = -1;
    bit any_ready = 0;
    bit stop = 0;
    bit free = header_free(tick);

    for (int i = aside_q.size() - 1; i >= 0; i--) begin
      if (tick >= aside_q[i].gone) aside_q.delete(i);
    end

    // Ready entries and the count
    foreach (aside_q[i]) begin
      bit ready;
      if (!aside_shown(i)) continue;
      ready = aside_free(aside_q[i].index, aside_q[i].session);
      if (ready && !aside_q[i].ready && older > ahead_count) ahead_count = older;
      aside_q[i].ready = ready;
      if (ready) any_ready = 1;
      if (ready && pick < 0 && !aside_q[i].flying && aside_q[i].gone == INT_MAX) pick = i;
      older++;
    end
    if (!any_ready) ahead_count = 0;
    aside_count = older;
    if (int'(rxd_aside) != aside_count) begin
      fail($sformatf("rxd_aside: %0d, expected %0d", rxd_aside, aside_count));
    end

    // Stop or commit of the descriptor taken again
    foreach (aside_q[i]) begin
      if (aside_q[i].flying && tick > aside_q[i].flown && tick <= aside_q[i].flown + 3) begin
        if (rxd_valid && int'(rxd.session) != aside_q[i].session && ahead_count < STOP_LIMIT &&
            aside_count < ASIDE_ENTRIES) begin
          stop = 1;
          stop_at[aside_q[i].index] = tick;
          aside_q[i].flying = 0;
          retake_at.delete(aside_q[i].index);
          hdr_at    = tick - 1;
          hdr_aside = 1;
        end else if (tick == aside_q[i].flown + 3) begin
          aside_q[i].flying = 0;
          aside_q[i].gone   = aside_q[i].flown + 5;
        end
      end
    end

    // Take of the stage
    if (!free) begin
      if (rxd_take) fail($sformatf("rxd: s%0d descriptor taken with the header stage busy",
                                   rxd.session));
    end else if (rxd_take) begin
      if (aside_count >= ASIDE_ENTRIES) begin
        fail($sformatf("rxd: s%0d descriptor taken with the set-aside buffer full", rxd.session));
      end
      if (ahead_count >= AHEAD_LIMIT) begin
        fail($sformatf("rxd: s%0d descriptor taken with %0d descriptors ahead of a set-aside one",
                       rxd.session, ahead_count));
      end
    end else begin
      if (rxd_valid && run_seen && aside_count < ASIDE_ENTRIES && ahead_count < AHEAD_LIMIT) begin
        fail($sformatf("rxd: s%0d descriptor not taken with the header stage free, count %0d",
                       rxd.session, ahead_count));
      end
      if (pick >= 0) begin
        int s = aside_q[pick].session;
        int index = aside_q[pick].index;
        bit connects = 0;
        aside_q[pick].flying = 1;
        aside_q[pick].flown  = tick;
        retake_at[index]     = tick;
        foreach (exp_q[s][k]) if (exp_q[s][k].index == index) connects = exp_q[s][k].connects;
        hold_header(index, s, 0, connects);
        met_update();
      end
    end

    // rxd takes and stops
    if (any_ready && (rxd_take || stop)) ahead_count++;
  endfunction

  // Mark the oldest untaken expected event of session s as taken
  function automatic void note_take(int s);
    bit behind = 0;
    bit found = 0;
    for (int k = 0; k < exp_q[s].size() && !found; k++) begin
      if (!exp_q[s][k].taken) begin
        exp_q[s][k].taken = 1;
        exp_q[s][k].aside = behind;
        exp_open[exp_q[s][k].index] = exp_q[s][k].connects || behind;
        take_at[exp_q[s][k].index] = tick;
        hold_header(exp_q[s][k].index, s, behind, exp_q[s][k].connects);
        if (behind) begin
          aside_q.push_back('{index: exp_q[s][k].index, session: s, shown: tick + 2, gone: INT_MAX,
                              ready: 0, flying: 0, flown: 0});
        end
        found = 1;
      end else if (exp_q[s][k].connects || exp_q[s][k].aside) begin
        behind = 1;
      end
    end
    if (!found) begin
      fail($sformatf("rxd: s%0d descriptor taken with no expected event", s));
      hold_header(-1, s, 1, 0);
    end
  endfunction

  always @(negedge clk) begin
    rxp_tready <= !hold_rxp && (!rand_rxp || ($urandom_range(3) != 0));
    seg_ready  <= !hold_seg && (!rand_seg || ($urandom_range(2) != 0));
  end

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Drive a control change of session s on rx_ctl from this negedge
  function automatic void drive_ctl(int s, bit open_op, logic [31:0] r);
    rx_ctl_valid = 1'b1;
    rx_ctl       = '{session: SESSION_W'(s), op: open_op ? RXCTL_OPEN : RXCTL_CLOSE, rcv_nxt: r};
  endfunction

  // Drop the stored slots and the FIN of session s from the model
  function automatic void forget_session(int s);
    for (int k = m_slots.size() - 1; k >= 0; k--) if (m_slots[k].session == s) m_slots.delete(k);
    m_fin[s] = 0;
  endfunction

  task automatic open(int s, logic [31:0] rcv);
    @(negedge clk);
    drive_ctl(s, 1, rcv);
    @(negedge clk);
    rx_ctl_valid   = 1'b0;
    m_rcv[s]       = rcv;
    m_fin[s]       = 0;
    m_next_byte[s] = rcv;
    sess_state[s]  = TCP_ESTABLISHED;
  endtask

  task automatic close(int s);
    @(negedge clk);
    drive_ctl(s, 0, '0);
    @(negedge clk);
    rx_ctl_valid = 1'b0;
    forget_session(s);
    sess_state[s] = TCP_CLOSED;
  endtask

  // Close every session that holds a slot
  task automatic free_slots();
    while (m_slots.size() != 0) close(m_slots[0].session);
  endtask

  // Wait until rxd has taken every queued descriptor
  task automatic wait_queued();
    while (drv_q.size() != 0) @(negedge clk);
  endtask

  // Longest interval between descriptors taken from rxd
  function automatic int max_interval();
    int worst = 0;
    for (int i = 1; i < accept_cycles.size(); i++) begin
      if (accept_cycles[i] - accept_cycles[i-1] > worst)
        worst = accept_cycles[i] - accept_cycles[i-1];
    end
    return worst;
  endfunction

  // Keep rxp stalled for cycles more, then let everything drain
  task automatic release_rxp(int cycles);
    repeat (cycles) @(negedge clk);
    hold_rxp = 0;
    quiesce();
  endtask

  task automatic quiesce();
    int idle = 0;
    while (idle < 12) begin
      @(negedge clk);
      if (drv_q.size() == 0 && !rxd_valid && !seg_valid && !rxp_tvalid && outstanding == 0 &&
          exp_count == 0)
        idle++;
      else idle = 0;
    end
  endtask

  task automatic settle(string phase);
    int guard = 0;
    while ((drv_q.size() != 0 || exp_count != 0 || outstanding != 0) && guard < 200000) begin
      @(negedge clk);
      guard++;
    end
    quiesce();
    for (int i = 0; i < STAT_N; i++) begin
      if (exp_stat[i] != got_stat[i]) begin
        fail($sformatf(
             "%s: statistic %0d counted %0d, expected %0d", phase, i, got_stat[i], exp_stat[i]));
      end
    end
    for (int s = 0; s < SESSIONS; s++) begin
      if (sess_state[s] != TCP_CLOSED && m_next_byte[s] != m_rcv[s] - 32'(m_fin[s])) begin
        fail($sformatf("%s: s%0d delivered up to %h, rcv_nxt %h", phase, s, m_next_byte[s], m_rcv[s]
             ));
      end
    end
    $display("%s: segments %0d bytes %0d errors %0d", phase, segs_ok, bytes_ok, errors);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_in_order();
    logic [31:0] next[4];
    rand_rxp = 1;
    rand_seg = 1;
    for (int s = 0; s < 4; s++) begin
      open(s, 32'h1000_0000 * (s + 1));
      next[s] = 32'h1000_0000 * (s + 1);
    end
    for (int i = 0; i < 400; i++) begin
      int s = $urandom_range(3);
      int len = ($urandom_range(4) == 0) ? 0 : $urandom_range(1, 1460);
      send(s, next[s], len);
      next[s] += 32'(len);
    end
    settle("in order");
    rand_rxp = 0;
    rand_seg = 0;
  endtask

  task automatic test_out_of_order();
    logic [31:0] base;
    int          order     [$];
    int          len = 100;
    for (int round = 0; round < 40; round++) begin
      int s = 8 + round % 4;
      if (round < 4) open(s, 32'hFFFF_F000 + 32'(round) * 32'h1000);
      base  = m_rcv[s];
      // Six segments, sent in a shuffled order with repeats and overlaps
      order = {};
      for (int k = 0; k < 6; k++) order.push_back(k);
      order.shuffle();
      order.push_back($urandom_range(5));
      foreach (order[i]) begin
        send(s, base + 32'(order[i] * len), len);
        quiesce();
      end
      // Overlapping retransmission straddling rcv_nxt, and a stale duplicate
      send(s, m_rcv[s] - 32'd30, 80);
      quiesce();
      send(s, m_rcv[s] - 32'd300, 100);
      quiesce();
      send(s, m_rcv[s] + 32'd50, 0);
      quiesce();
    end
    settle("out of order");
  endtask

  task automatic test_reorder_full();
    int s = 20;
    open(s, 32'h7000_0000);
    // Nine separate holes: the ninth finds no slot
    for (int k = 1; k <= 9; k++) begin
      send(s, m_rcv[s] + 32'(k * 200), 100);
      quiesce();
    end
    // Fill every hole in order, which drains the stored slots
    for (int k = 0; k <= 9; k++) begin
      send(s, m_rcv[s], 200);
      quiesce();
    end
    settle("reorder full");
  endtask

  task automatic test_window_edge();
    int s = 24;
    glb_cfg.rcv_window = 16'd1000;
    glb_cfg.wscale     = 4'd0;
    open(s, 32'h0000_0100);
    send(s, m_rcv[s], 1200);  // trimmed at the right edge
    send(s, m_rcv[s] + 32'd999, 1);  // last byte inside
    send(s, m_rcv[s] + 32'd1000, 1);  // first byte outside
    send(s, m_rcv[s] + 32'd1000, 0);  // pure ACK on the edge
    send(s, m_rcv[s] - 32'd1, 0);  // old pure ACK
    send(s, m_rcv[s] + 32'd500, 600);  // out of order, trimmed into its slot
    quiesce();
    glb_cfg.rcv_window = 16'd0;
    send(s, m_rcv[s], 0);
    send(s, m_rcv[s], 10);
    send(s, m_rcv[s] + 32'd1, 0);
    quiesce();
    glb_cfg.rcv_window = 16'd4;
    glb_cfg.wscale     = 4'd14;
    send(s, m_rcv[s], 0);
    settle("window edge");
  endtask

  task automatic test_wrap();
    int s = 30;
    open(s, 32'hFFFF_FC00);
    send(s, m_rcv[s] + 32'd1000, 600);  // stored across the wrap
    quiesce();
    send(s, m_rcv[s], 500);
    quiesce();
    send(s, m_rcv[s], 500);  // fills the hole across 2^32
    quiesce();
    send(s, m_rcv[s] - 32'd100, 200, 8'h11);  // overlap and FIN
    quiesce();
    send(s, m_rcv[s], 10);  // data after FIN
    send(s, m_rcv[s] - 32'd1, 0, 8'h11);  // retransmitted FIN
    settle("wrap");
  endtask

  // A FIN is taken only in order and inside the window. It is not taken when
  // the window ends at or below it, when it lies above R, or when it rides on
  // a stored segment, and a retransmission of a FIN taken ends exactly at R.
  task automatic test_fin_take();
    int s_edge = 4;
    int s_ahead = 5;
    int s_hole = 6;
    int ahead[3] = '{1, 77, 300};
    int holes[3] = '{1, 150, 300};
    int sizes[3] = '{1, 400, 77};
    glb_cfg.rcv_window = 16'd1000;
    glb_cfg.wscale     = 4'd0;
    for (int k = 0; k <= 5; k += 5) begin
      open(s_edge, 32'h0400_0000 + 32'(k) * 32'h1_0000);
      send(s_edge, m_rcv[s_edge], 1000 + k, 8'h19);
      quiesce();
      send(s_edge, m_rcv[s_edge], 0, 8'h11);
      send(s_edge, m_rcv[s_edge], 10, 8'h18);
      quiesce();
      send(s_edge, m_rcv[s_edge] - 32'd21, 20, 8'h19);
      quiesce();
    end
    glb_cfg.rcv_window = 16'd2048;
    glb_cfg.wscale     = 4'd7;
    open(s_ahead, 32'hFFFF_FF80);
    foreach (ahead[i]) begin
      send(s_ahead, m_rcv[s_ahead] + 32'(ahead[i]), 0, 8'h11);
      quiesce();
    end
    send(s_ahead, m_rcv[s_ahead], 200, 8'h18);
    quiesce();
    foreach (holes[i]) begin
      int h = holes[i];
      int n = sizes[i];
      open(s_hole, 32'h0600_0000 + 32'(i) * 32'h1_0000);
      send(s_hole, m_rcv[s_hole] + 32'(h), n, 8'h19);
      quiesce();
      send(s_hole, m_rcv[s_hole], h, 8'h18);
      quiesce();
      send(s_hole, m_rcv[s_hole], 0, 8'h11);
      quiesce();
    end
    settle("fin take");
  endtask

  // Bytes stored above a FIN are never delivered, and the event that takes
  // the FIN frees the slots of its session for every other session.
  task automatic test_fin_above_stored();
    int s = 7;
    int s_other = 17;
    int fin_at[4] = '{1, 120, 300, 64};
    int above[4] = '{300, 1, 90, 200};
    int gaps[4] = '{1, 0, 1, 0};
    for (int round = 0; round < 4; round++) begin
      int L = fin_at[round];
      int M = above[round];
      int gap = gaps[round];
      open(s, 32'h0700_0000 + 32'(round) * 32'h1_0000);
      send(s, m_rcv[s] + 32'(L + gap), M, 8'h18);
      if (round == 3) begin
        send(s, m_rcv[s] + 32'(L - 10), 20, 8'h18);
        send(s, m_rcv[s] + 32'(L + 600), 20, 8'h18);
      end
      quiesce();
      send(s, m_rcv[s], L, 8'h19);
      quiesce();
      if (m_next_byte[s] != m_rcv[s] - 32'd1) begin
        fail($sformatf("fin above stored: s%0d delivered up to %h", s, m_next_byte[s]));
      end
      send(s, m_rcv[s], 40, 8'h18);
      quiesce();
    end
    open(s_other, 32'h1100_0000);
    for (int k = 1; k <= 8; k++) begin
      send(s_other, m_rcv[s_other] + 32'(k * 200), 100, 8'h18);
    end
    quiesce();
    close(s_other);
    close(s);
    settle("fin above stored");
  endtask

  // In a synchronized state a segment without ACK is dropped after the
  // acceptability test, and the same bytes with ACK are delivered once.
  task automatic test_no_ack();
    int s = 18;
    open(s, 32'h1200_0000);
    for (int len = 1; len <= 300; len += 299) begin
      send(s, m_rcv[s], len, 8'h08);
      send(s, m_rcv[s] + 32'd500, len, 8'h08);
      send(s, m_rcv[s], len, 8'h09);
      send(s, m_rcv[s], 0, 8'h01);
      send(s, m_rcv[s] - 32'd4000, len, 8'h08);
      quiesce();
      send(s, m_rcv[s], len, 8'h18);
      quiesce();
    end
    sess_state[s] = TCP_CLOSE_WAIT;
    send(s, m_rcv[s], 30, 8'h00);
    send(s, m_rcv[s], 30, 8'h10);
    settle("no ack");
    sess_state[s] = TCP_ESTABLISHED;
  endtask

  task automatic test_control();
    int s = 40;
    sess_state[s] = TCP_SYN_SENT;
    send(s, 32'h1234_5678, 0, 8'h12);  // SYN-ACK
    send(s, 32'h1234_5678, 0, 8'h10);  // plain ACK in SYN_SENT
    quiesce();
    open(s, 32'h1234_5679);
    send(s, m_rcv[s], 64, 8'h18);
    send(s, m_rcv[s] + 32'd100, 0, 8'h04);  // RST in window
    send(s, m_rcv[s] + 32'h100_0000, 0, 8'h04);  // RST outside
    send(s, m_rcv[s] + 32'd300, 50);  // stored, then dropped by the close
    quiesce();
    close(s);
    send(s, 32'h1234_5679, 20);
    send(s, 32'h1234_5679, 0);
    quiesce();
    open(s, 32'h9000_0000);
    send(s, m_rcv[s], 20);
    settle("control");
  endtask

  // A control change k cycles after the acceptance of a descriptor of its
  // session (k < 0: before it). The change is applied in the cycle after it
  // arrives. An event in H1 to H4 in that cycle is killed, an event issued in
  // that cycle reads the new entry through the bypass, and a later change
  // follows the event's write-back.
  typedef enum int {
    RACE_CLOSE,
    RACE_OPEN,
    RACE_CLOSE_STORED,
    RACE_CLOSE_FIN
  } race_e;

  task automatic race(int s, race_e kind, int k);
    logic         [31:0] r0 = 32'h0A00_0000 + 32'(s) * 32'h0010_0000;
    logic         [31:0] r1 = r0 + 32'd1000;
    logic         [31:0] r_event;
    logic         [31:0] r_final;
    logic         [31:0] seq;
    bit                  fin = (kind == RACE_CLOSE_FIN);
    tmb_rx_desc_t        d;
    tmb_rx_ctl_t         c;
    tmb_seg_t            e;
    bit                  killed;
    bit                  judged_after;
    bit                  delivered;

    open(s, r0);
    quiesce();
    seq = (kind == RACE_CLOSE_STORED) ? r0 + 32'd200 : r0;
    d = make_desc(s, seq, 64, fin ? 8'h19 : 8'h18);
    c = '{
        session: SESSION_W'(s),
        op: (kind == RACE_OPEN) ? RXCTL_OPEN : RXCTL_CLOSE,
        rcv_nxt: (kind == RACE_OPEN) ? r1 : '0
    };
    judged_after = (k < 0);
    killed = (k >= 0) && (k <= 3);
    delivered = (kind != RACE_CLOSE_STORED) && !killed && !(judged_after && kind == RACE_OPEN);

    e = seg_of(d);
    e.accepted = 1'b1;
    if (kind == RACE_CLOSE_STORED) begin
      e.ack_req = ACKREQ_DUP;
    end else if (judged_after && kind == RACE_OPEN) begin
      // Wholly below the new rcv_nxt
      e.accepted = 1'b0;
      e.ack_req  = ACKREQ_DUP;
      exp_stat[ST_RX_UNACCEPTABLE]++;
    end else if (fin) begin
      // A killed event keeps its decision but takes no FIN
      e.ack_req  = ACKREQ_NOW;
      e.fin_take = !killed;
    end else begin
      e.ack_req = ACKREQ_DELAYED;
    end

    // rcv_nxt of the copy when the event leaves, four cycles after H4
    if (kind == RACE_OPEN) r_event = (k <= 3) ? r1 : r0 + 32'd64;
    else r_event = delivered ? r0 + 32'd64 + 32'(fin) : r0;
    r_final = (kind == RACE_OPEN) ? r1 : r_event;

    expect_event(e, r_event, 0);
    exp_stat[ST_RX_SEGMENTS]++;
    if (kind == RACE_CLOSE_STORED && !killed) exp_stat[ST_RX_OUT_OF_ORDER]++;

    @(negedge clk);
    if (k < 0) begin
      rx_ctl_valid = 1'b1;
      rx_ctl       = c;
      @(negedge clk);
      rx_ctl_valid = 1'b0;
      repeat (-k - 1) @(negedge clk);
    end
    if (!rxd_ready) fail($sformatf("race s%0d: descriptor not ready in the planned cycle", s));
    offer_now(d);
    if (k >= 0) begin
      repeat (k) @(negedge clk);
      rx_ctl_valid = 1'b1;
      rx_ctl       = c;
      @(negedge clk);
      rx_ctl_valid = 1'b0;
    end
    quiesce();

    // Only a FIN taken after the CLOSE stays received
    if (rx_mirror[s] != '{rcv_nxt: r_final, fin_rcvd: fin && k < 0}) begin
      fail($sformatf(
           "race s%0d kind %0d k %0d: rcv_nxt %h, expected %h",
           s,
           kind,
           k,
           rx_mirror[s].rcv_nxt,
           r_final
           ));
    end
    if (m_next_byte[s] != (delivered ? r0 + 32'd64 : r0)) begin
      fail($sformatf("race s%0d kind %0d k %0d: delivered up to %h", s, kind, k, m_next_byte[s]));
    end
    if (kind == RACE_OPEN) begin
      m_rcv[s]       = r1;
      m_next_byte[s] = r1;
    end else begin
      m_rcv[s]      = r_final;
      sess_state[s] = TCP_CLOSED;
    end
    m_fin[s] = 0;

    // A segment stored after the change holds a slot until the next CLOSE
    if (kind == RACE_CLOSE_STORED && judged_after) begin
      close(s);
      quiesce();
    end
  endtask

  task automatic test_control_race();
    int sessions[$] = {
      32,
      33,
      34,
      35,
      36,
      37,
      38,
      39,
      41,
      42,
      43,
      44,
      45,
      46,
      47,
      48,
      49,
      52,
      53,
      54,
      55,
      56,
      57,
      58,
      59,
      61,
      63
    };
    int n = 0;
    for (int kind = 0; kind < 4; kind++) begin
      for (int k = -2; k <= 6; k++) begin
        race(sessions[n%sessions.size()], race_e'(kind), k);
        n++;
      end
    end
    settle("control race");
  endtask

  task automatic test_header_rate();
    int first;
    int worst = 0;
    int s_data = 50;
    int s_ack = 51;
    open(s_data, 32'h2000_0000);
    open(s_ack, 32'h3000_0000);
    hold_rxp = 1;
    accept_cycles = {};
    // Payload fills the mover while the host is stalled; acknowledgments keep flowing.
    for (int i = 0; i < 32; i++) begin
      tmb_rx_desc_t d;
      d = make_desc(s_data, m_rcv[s_data], 100, 8'h18);
      model(d);
      drv_q.push_back(d);
      d = make_desc(s_ack, m_rcv[s_ack], 0, 8'h10);
      d.ack = 32'(i);
      model(d);
      drv_q.push_back(d);
    end
    wait_queued();
    repeat (20) @(negedge clk);
    if (exp_count != 0) fail("rate: segment events held back by the stalled host");
    worst = max_interval();
    $display("header rate: %0d descriptors, worst interval %0d cycles", accept_cycles.size(),
             worst);
    if (worst > 6) fail($sformatf("rate: %0d cycles between descriptors", worst));
    hold_rxp = 0;
    settle("header rate");
  endtask

  // A descriptor whose segment connects k stored segments is followed by the
  // next descriptor, of another session, within 6 cycles. The stored
  // segments are sent from the highest down, so slot order differs from
  // sequence order, and one more segment beyond a gap must not count. Seven
  // connected segments and the one beyond fill all eight slots.
  task automatic test_connect_rate();
    int s_ack = 16;
    int len = 100;
    int sessions[8] = '{12, 13, 14, 15, 21, 22, 23, 25};
    open(s_ack, 32'h1600_0000);
    // Slots that earlier tests left stored are freed first
    free_slots();
    for (int k = 0; k <= 7; k++) begin
      int                  s = sessions[k];
      int                  interval;
      int                  limit = 6;
      logic         [31:0] base;
      tmb_rx_desc_t        d;
      open(s, 32'h0C00_0000 + 32'(k) * 32'h0100_0000);
      base = m_rcv[s];
      send(s, base + 32'((k + 2) * len), len);
      quiesce();
      for (int j = k; j >= 1; j--) begin
        send(s, base + 32'(j * len), len);
        quiesce();
      end
      if (m_slots.size() != k + 1) begin
        fail($sformatf("connect rate: %0d segments stored, expected %0d", m_slots.size(), k + 1));
      end
      accept_cycles = {};
      d = make_desc(s, base, len, 8'h18);
      model(d);
      drv_q.push_back(d);
      d = make_desc(s_ack, m_rcv[s_ack], 0, 8'h10);
      model(d);
      drv_q.push_back(d);
      wait_queued();
      quiesce();
      interval = accept_cycles[1] - accept_cycles[0];
      $display("connect rate: %0d connected, interval %0d cycles", k, interval);
      if (interval > limit) begin
        fail($sformatf(
             "connect rate: %0d connected, %0d cycles to the next descriptor, limit %0d",
             k,
             interval,
             limit
             ));
      end
      if (m_rcv[s] != base + 32'((k + 1) * len)) fail("connect rate: model rcv_nxt off");
      close(s);
    end
    settle("connect rate");
  endtask

  // ===========================================================================
  // Drains beside other descriptors
  // ===========================================================================

  // Store k segments of session s above a hole of len bytes at R, highest
  // first, so that slot order differs from sequence order.
  task automatic store_above(int s, int k, int len);
    for (int j = k; j >= 1; j--) begin
      send(s, m_rcv[s] + 32'(j * len), len);
      quiesce();
    end
  endtask

  // Free every slot, then open the sessions in others from rcv up, 2^24 apart
  task automatic open_others(int others[$], logic [31:0] rcv);
    free_slots();
    foreach (others[i]) open(others[i], rcv + 32'(i) * 32'h0100_0000);
  endtask

  // Open session s at rcv with k segments stored above the hole, stall rxp
  // or not, and queue the hole fill of len bytes. Intervals between takes
  // are counted from the fill on.
  task automatic start_fill(int s, logic [31:0] rcv, int k, int len, bit hold, output int fill);
    open(s, rcv);
    store_above(s, k, len);
    hold_rxp      = hold;
    accept_cycles = {};
    fill          = push_event(s, m_rcv[s], len);
  endtask

  function automatic void push_desc(int s, logic [31:0] seq, int len, logic [7:0] flags = 8'h18);
    tmb_rx_desc_t d;
    d = make_desc(s, seq, len, flags);
    model(d);
    drv_q.push_back(d);
  endfunction

  // push_desc, returning the index of the expected event
  function automatic int push_event(int s, logic [31:0] seq, int len, logic [7:0] flags = 8'h18);
    push_desc(s, seq, len, flags);
    return exp_next - 1;
  endfunction

  // A hole fill of session s is followed at once by descriptors of three
  // other sessions, with and without payload, and by one of its own session
  // while its stored segments are removed. Its own descriptor is set aside
  // when the removal still runs, and every descriptor is taken within 6
  // cycles of the one before. The wait
  // of its own session runs from the fill's event to its own event. Rounds
  // alternate a stalled rxp.
  task automatic test_drain_beside();
    int s = 26;
    int others[$] = '{27, 28, 29};
    int len = 120;
    open_others(others, 32'h2700_0000);
    for (int round = 0; round < 4; round++) begin
      int k = 7 - 2 * round;
      int worst = 0;
      int fill;
      int own;
      start_fill(s, 32'h2600_0000 + 32'(round) * 32'h0100_0000, k, len, round % 2 == 0, fill);
      for (int i = 0; i < 6; i++) begin
        int o = others[i%3];
        if (i == 3) begin
          own = push_event(s, m_rcv[s], 50);
        end else begin
          push_desc(o, m_rcv[o], (i % 2 == 0) ? 0 : 200, (i % 2 == 0) ? 8'h10 : 8'h18);
        end
      end
      push_desc(others[0], m_rcv[others[0]], 64);
      wait_queued();
      wait_seg(own, "drain beside");
      worst = worst_gap(own, "drain beside", 0);
      $display("drain beside: %0d removed, worst interval %0d cycles, own session waited %0d", k,
               worst, seg_at[own] - seg_at[fill]);
      release_rxp(40);
    end
    settle("drain beside");
  endtask

  // Two hole fills of different sessions back to back, then descriptors of a
  // third session, with rxp stalled until all are taken.
  task automatic test_drain_back_to_back();
    int a = 26;
    int b = 27;
    int c = 28;
    int len = 90;
    free_slots();
    for (int round = 0; round < 2; round++) begin
      open(a, 32'h3A00_0000 + 32'(round) * 32'h0100_0000);
      open(b, 32'h3B00_0000 + 32'(round) * 32'h0100_0000);
      open(c, 32'h3C00_0000 + 32'(round) * 32'h0100_0000);
      store_above(a, 4 - round, len);
      store_above(b, 3 + round, len);
      hold_rxp = 1;
      push_desc(a, m_rcv[a], len);
      push_desc(b, m_rcv[b], len);
      push_desc(c, m_rcv[c], 0, 8'h10);
      push_desc(a, m_rcv[a], 30);
      push_desc(c, m_rcv[c], 100);
      push_desc(b, m_rcv[b], 30);
      push_desc(c, m_rcv[c], 0, 8'h10);
      wait_queued();
      release_rxp(30);
    end
    settle("drain back to back");
  endtask

  // CLOSE or OPEN of a session k cycles after the acceptance of its hole
  // fill, which removes four stored segments. k starts at 1, so that the
  // change never lands in the fill's H1, where it would discard the slots
  // before the fill's own compare and change its ack_req. The drain stops after the
  // slot in progress: rcv_nxt must be the end of a whole slot (or of the
  // fill's own bytes, or R before it when the fill is killed), the bytes on
  // rxp must end exactly there, and the fill's event must see that value.
  task automatic test_drain_control();
    int s = 31;
    int len = 80;
    for (int op = 0; op < 2; op++) begin
      for (int k = 1; k <= 23; k++) begin
        logic         [31:0] base;
        logic         [31:0] r_open;
        logic         [31:0] r_end;
        tmb_rx_desc_t        d;
        free_slots();
        open(s, 32'h3100_0000 + 32'(op * 32 + k) * 32'h0010_0000);
        base   = m_rcv[s];
        r_open = base + 32'h0008_0000;
        store_above(s, 4, len);
        quiesce();
        @(negedge clk);
        if (!rxd_ready) fail("drain control: descriptor not ready in the planned cycle");
        d = make_desc(s, base, len, 8'h18);
        model(d);
        exp_q[s][exp_q[s].size()-1].rcv_any = 1;
        offer_now(d);
        repeat (k) @(negedge clk);
        drive_ctl(s, op == 1, r_open);
        @(negedge clk);
        rx_ctl_valid = 1'b0;
        quiesce();
        r_end = stopped_end($sformatf("drain control: op %0d k %0d", op, k), s, op == 1, base, len,
                            4, 0);
        if (op == 0 && rcv_seen != int'(r_end)) begin
          fail($sformatf("drain control: k %0d event saw %h, final %h", k, rcv_seen, r_end));
        end
        if (op == 1 && rcv_seen != int'(r_open) && rcv_seen != int'(r_end)) begin
          fail($sformatf("drain control: k %0d event saw %h", k, rcv_seen));
        end
        if (op == 1 && rx_mirror[s].rcv_nxt != r_open) fail("drain control: OPEN value lost");
        $display("drain control: op %0d k %0d stopped after %0d bytes", op, k, r_end - base);
        forget_session(s);
        if (op == 0) begin
          m_rcv[s]      = r_end;
          sess_state[s] = TCP_CLOSED;
        end else begin
          m_rcv[s]       = r_open;
          m_next_byte[s] = r_open;
        end
      end
    end
    close(s);
    settle("drain control");
  endtask

  // A stored segment that lies wholly below the new R is released, and the
  // drain must go on to a further one that starts below R: R = 1000 with
  // [1100, 1150) and [1160, 1300) stored, then [1000, 1200) arrives. The
  // same with the released slot in the other slot order, and with three.
  task automatic test_drain_release();
    int s = 19;
    for (int round = 0; round < 3; round++) begin
      logic [31:0] r;
      free_slots();
      open(s, 32'h1300_0000 + 32'(round) * 32'h0100_0000);
      r = m_rcv[s];
      if (round == 1) begin
        send(s, r + 32'd160, 140);
        send(s, r + 32'd100, 50);
      end else begin
        send(s, r + 32'd100, 50);
        send(s, r + 32'd160, 140);
      end
      if (round == 2) send(s, r + 32'd120, 20);
      quiesce();
      send(s, r, 200);
      quiesce();
      if (m_rcv[s] != r + 32'd300) fail("drain release: model rcv_nxt off");
      if (rx_mirror[s].rcv_nxt != r + 32'd300) begin
        fail($sformatf("drain release: round %0d rcv_nxt %h", round, rx_mirror[s].rcv_nxt));
      end
    end
    settle("drain release");
  endtask

  // ===========================================================================
  // Descriptors set aside and removals queued
  // ===========================================================================

  // Wait, at negedges, until event idx has been transferred or taken. The
  // wait ends in the cycle after that.
  task automatic wait_seg(int idx, string phase);
    int guard = 0;
    while (!seg_at.exists(idx) && guard < 4000) begin
      @(negedge clk);
      guard++;
    end
    if (!seg_at.exists(idx)) fail($sformatf("%s: event %0d never transferred", phase, idx));
  endtask

  // Second take of set-aside descriptor idx, or -1 when it was taken once
  function automatic int second_take(int idx, string phase, bit must = 1);
    if (retake_at.exists(idx)) return retake_at[idx];
    if (must) fail($sformatf("%s: descriptor %0d was not set aside", phase, idx));
    return -1;
  endfunction

  task automatic wait_take(int idx, string phase);
    int guard = 0;
    while (!take_at.exists(idx) && guard < 4000) begin
      @(negedge clk);
      guard++;
    end
    if (!take_at.exists(idx)) fail($sformatf("%s: descriptor %0d never taken", phase, idx));
  endtask

  // Drive a control change from this negedge for one cycle. It is applied in
  // the next cycle, whose number is returned. sess_state follows from the
  // apply cycle, as tmb_tcp_state writes it there.
  task automatic pulse_ctl(int s, bit open_op, logic [31:0] r, output int apply);
    apply = tick + 1;
    drive_ctl(s, open_op, r);
    @(negedge clk);
    rx_ctl_valid = 1'b0;
    if (!open_op) sess_state[s] = TCP_CLOSED;
  endtask

  // Model a control change of session s at the end of the descriptors
  // already modeled
  function automatic void model_ctl(int s, bit open_op, logic [31:0] r);
    forget_session(s);
    if (open_op) m_rcv[s] = r;
  endfunction

  // Expected event of in-order descriptor d, with R = r before the change.
  // r_open is the R that an OPEN sets, far above d.
  function automatic tmb_seg_t met_event(tmb_rx_desc_t d, bit open_op, met_e met);
    tmb_seg_t e = seg_of(d);
    e.accepted = 1'b1;
    e.ack_req  = ACKREQ_DELAYED;
    if (met == MET_BEFORE) begin
      e.accepted = 1'b0;
      e.ack_req  = open_op ? ACKREQ_DUP : ACKREQ_NONE;
    end
    return e;
  endfunction

  // Expect the event of set-aside descriptor d, met by a control change
  // whose apply cycle is not yet known. rcv_any leaves R seen with the event
  // unchecked.
  function automatic void expect_met(tmb_rx_desc_t d, bit open_op, logic [31:0] r,
                                     logic [31:0] r_open, bit rcv_any);
    met_desc         = d;
    met_open         = open_op;
    met_rcv          = r;
    met_rcv_open     = r_open;
    met_rcv_any      = rcv_any;
    met_apply        = -1;
    met_now          = MET_DONE;
    met_unacceptable = 0;
    exp_stat[ST_RX_SEGMENTS]++;
    expect_event(met_event(d, open_op, MET_DONE), r + 32'(d.payload_len), 0, rcv_any);
    met_index = exp_next - 1;
  endfunction

  // Settle the watched outcome from the second take and the apply cycle.
  // Until the apply cycle is known the descriptor counts as complete, which
  // holds unless the change comes within four cycles of that take.
  function automatic void met_update();
    int          s;
    int          r;
    met_e        met;
    bit          found = 0;
    logic [31:0] rcv;
    if (met_index < 0 || !retake_at.exists(met_index)) return;
    r = retake_at[met_index];
    if (met_apply < 0 || met_apply > r + 4) met = MET_DONE;
    else if (met_apply <= r) met = MET_BEFORE;
    else met = MET_KILLED;
    if (met == met_now) return;
    s = int'(met_desc.session);
    if (met == MET_DONE) rcv = met_rcv + 32'(met_desc.payload_len);
    else rcv = met_open ? met_rcv_open : met_rcv;
    foreach (exp_q[s][k]) begin
      if (exp_q[s][k].index == met_index) begin
        exp_q[s][k].seg = met_event(met_desc, met_open, met);
        exp_q[s][k].rcv = rcv;
        found = 1;
      end
    end
    if (!found) fail($sformatf("met: event %0d left before its outcome was settled", met_index));
    if (met_unacceptable) exp_stat[ST_RX_UNACCEPTABLE]--;
    met_unacceptable = (met == MET_BEFORE) && met_open;
    if (met_unacceptable) exp_stat[ST_RX_UNACCEPTABLE]++;
    met_now = met;
  endfunction

  // A removal stopped by a control change ends on a whole slot: R at the
  // end of the fill's own bytes plus j slots of len bytes, and rxp delivered
  // exactly up to there. Returns that end. lowest = 0 also allows R before
  // the fill, for a change that kills the fill itself.
  function automatic logic [31:0] stopped_end(string phase, int s, bit open_op, logic [31:0] base,
                                              int len, int slots, int lowest = 1);
    logic [31:0] r_end = open_op ? m_next_byte[s] : rx_mirror[s].rcv_nxt;
    bit          ok = 0;
    for (int j = lowest; j <= slots + 1; j++) if (r_end == base + 32'(j * len)) ok = 1;
    if (!ok) fail($sformatf("%s: s%0d removal stopped at %h", phase, s, r_end));
    if (m_next_byte[s] != r_end) begin
      fail($sformatf("%s: s%0d delivered up to %h, stopped at %h", phase, s, m_next_byte[s], r_end));
    end
    return r_end;
  endfunction

  // Longest gap between descriptors taken from rxd, which must be at most 6
  // cycles. Set-aside descriptor own, taken again, uses the header stage for
  // one descriptor time, so the gap that holds its second take may reach two
  // descriptor times. With must clear, own need not have been set aside.
  function automatic int worst_gap(int own, string phase, bit must = 1);
    int ready = second_take(own, phase, must);
    int worst = 0;
    int over = 0;
    bit spent = 0;
    for (int i = 1; i < accept_cycles.size(); i++) begin
      int gap = accept_cycles[i] - accept_cycles[i-1];
      int limit = 6;
      if (!spent && ready >= 0 && accept_cycles[i] > ready) begin
        limit = 12;
        spent = 1;
      end
      if (gap > worst) worst = gap;
      if (gap > limit) over++;
    end
    if (over != 0) fail($sformatf("%s: %0d cycles between descriptors", phase, worst));
    return worst;
  endfunction

  // A descriptor of the draining session followed by descriptors of three
  // other sessions. Its descriptor is set aside, the others pass the fill's
  // event, and every descriptor is taken within 6 cycles of the one before.
  // The removal of seven stored segments takes at least 21 cycles after the
  // fill's own write, in which at least three descriptors of 6 cycles each
  // produce their events.
  task automatic test_aside_pass();
    int s = 26;
    int others[$] = '{27, 28, 29};
    int len = 100;
    open_others(others, 32'h4700_0000);
    for (int round = 0; round < 2; round++) begin
      int fill;
      int own;
      int idx[$];
      int passed = 0;
      int worst = 0;
      int latency = 0;
      start_fill(s, 32'h4600_0000 + 32'(round) * 32'h0100_0000, 7, len, round == 1, fill);
      own = push_event(s, m_rcv[s], (round == 0) ? 0 : 40, (round == 0) ? 8'h10 : 8'h18);
      for (int i = 0; i < 6; i++) begin
        int o = others[i%3];
        int plen = (i % 2 == 1) ? 150 : 0;
        idx.push_back(push_event(o, m_rcv[o], plen, (plen != 0) ? 8'h18 : 8'h10));
      end
      wait_queued();
      foreach (idx[i]) wait_seg(idx[i], "aside pass");
      wait_seg(own, "aside pass");
      worst = worst_gap(own, "aside pass");
      foreach (idx[i]) begin
        if (seg_at[idx[i]] < seg_at[fill]) passed++;
        if (seg_at[idx[i]] - take_at[idx[i]] > latency) latency = seg_at[idx[i]] - take_at[idx[i]];
      end
      $display("aside pass: round %0d, %0d passed the fill, worst interval %0d, worst event %0d cycles after its take, own session waited %0d",
               round, passed, worst, latency, seg_at[own] - seg_at[fill]);
      if (passed < 3) fail($sformatf("aside pass: %0d events passed the fill's event", passed));
      if (seg_at[own] <= seg_at[fill]) fail("aside pass: own descriptor before the fill's event");
      release_rxp(0);
      close(s);
    end
    settle("aside pass");
  endtask

  // n hole fills of different sessions back to back, then descriptors of a
  // third session. The fills after the first wait in the removal queue, so
  // every descriptor is taken within 6 cycles of the one before. The
  // removals run one at a time in descriptor order: the final R of a fill is
  // written after the event of the fill before it has been transferred, and
  // each event sees its own final R.
  task automatic test_remove_queue();
    int sessions[8] = '{12, 13, 14, 15, 21, 22, 23, 25};
    int sizes[4] = '{2, 3, 5, 8};
    int c = 16;
    int len = 70;
    free_slots();
    open(c, 32'h1600_0000);
    foreach (sizes[r]) begin
      int n = sizes[r];
      int per = 8 / n;
      int fills[$];
      int idx[$];
      int worst = 0;
      int passed = 0;
      for (int i = 0; i < n; i++) begin
        open(sessions[i], 32'h5000_0000 + 32'(r * 8 + i) * 32'h0100_0000);
        store_above(sessions[i], per, len);
      end
      hold_rxp = (r % 2 == 1);
      accept_cycles = {};
      for (int i = 0; i < n; i++) begin
        fills.push_back(push_event(sessions[i], m_rcv[sessions[i]], len));
      end
      for (int i = 0; i < 3; i++) begin
        idx.push_back(push_event(c, m_rcv[c], (i == 1) ? 120 : 0, (i == 1) ? 8'h18 : 8'h10));
      end
      wait_queued();
      foreach (fills[i]) wait_seg(fills[i], "remove queue");
      release_rxp(30);
      worst = max_interval();
      foreach (idx[i]) if (seg_at[idx[i]] < seg_at[fills[n-1]]) passed++;
      $display("remove queue: %0d fills of %0d stored segments, worst interval %0d, %0d passed the last fill",
               n, per, worst, passed);
      if (worst > 6) fail($sformatf("remove queue: %0d cycles between descriptors", worst));
      for (int i = 1; i < n; i++) begin
        if (wr_at[sessions[i]] <= seg_at[fills[i-1]]) begin
          fail($sformatf("remove queue: removal %0d of %0d ended in %0d, before event %0d left in %0d",
                         i, n, wr_at[sessions[i]], i - 1, seg_at[fills[i-1]]));
        end
      end
      for (int i = 0; i < n; i++) begin
        if (rx_mirror[sessions[i]].rcv_nxt != m_rcv[sessions[i]]) fail("remove queue: final R off");
        close(sessions[i]);
      end
    end
    settle("remove queue");
  endtask

  // Payload descriptors of a session set aside behind its removal, mixed with
  // payload descriptors of other sessions. The word counts differ from one
  // descriptor to the next, so the ingress model sees any free out of
  // descriptor order, and rxp must carry each session's bytes in order.
  task automatic test_aside_payload();
    int s = 30;
    int others[$] = '{31, 32};
    int own_len[3] = '{33, 480, 70};
    int other_len[4] = '{300, 10, 900, 160};
    open_others(others, 32'h5800_0000);
    for (int round = 0; round < 3; round++) begin
      open(s, 32'h5700_0000 + 32'(round) * 32'h0100_0000);
      store_above(s, 5, 100);
      rand_rxp = (round == 2);
      hold_rxp = (round == 1);
      push_desc(s, m_rcv[s], 100);
      for (int i = 0; i < 4; i++) begin
        int o = others[i%2];
        push_desc(o, m_rcv[o], other_len[(i+round)%4]);
        if (i < 3) push_desc(s, m_rcv[s], own_len[(i+round)%3]);
      end
      wait_queued();
      release_rxp(40);
      rand_rxp = 0;
      if (outstanding != 0) fail("aside payload: ingress words left unfreed");
      close(s);
    end
    settle("aside payload");
  endtask

  // CLOSE and OPEN against a removal in the queue. A has six stored
  // segments, B two. The change of B is applied 5 to 8 cycles after the take
  // of its fill, when its event has left the header stage and A's removal
  // still runs, so B's removal never starts and its event is sent with R at
  // the end of its own bytes (CLOSE) or at the OPEN value. With k = 9 the
  // change is of A instead, whose removal stops after the slot in progress
  // while B's runs whole after it.
  task automatic aside_queued(bit open_op, int k);
    int          a = 33;
    int          b = 34;
    int          len = 80;
    int          fill_a;
    int          fill_b;
    int          apply;
    int          target = (k == 9) ? a : b;
    logic [31:0] base_a;
    logic [31:0] base_b;
    logic [31:0] r_open;
    string       phase = $sformatf("aside queued op %0d k %0d", open_op, k);
    free_slots();
    open(a, 32'h6000_0000 + 32'(k) * 32'h0100_0000);
    open(b, 32'h6800_0000 + 32'(k) * 32'h0100_0000);
    base_a = m_rcv[a];
    base_b = m_rcv[b];
    r_open = m_rcv[target] + 32'h0008_0000;
    store_above(a, 6, len);
    store_above(b, 2, len);
    fill_a = push_event(a, base_a, len);
    fill_b = push_event(b, base_b, len);
    if (target == a) exp_q[a][exp_q[a].size()-1].rcv_any = 1;
    else exp_q[b][exp_q[b].size()-1].rcv = open_op ? r_open : base_b + 32'(len);
    wait_take(fill_b, phase);
    repeat (k - 2) @(negedge clk);
    pulse_ctl(target, open_op, r_open, apply);
    model_ctl(target, open_op, r_open);
    quiesce();
    if (seg_at[fill_a] <= apply) fail($sformatf("%s: A's event left before the apply cycle", phase));
    if (target == b) begin
      if (m_next_byte[b] != base_b + 32'(len)) begin
        fail($sformatf("%s: B delivered up to %h", phase, m_next_byte[b]));
      end
      if (rx_mirror[b].rcv_nxt != (open_op ? r_open : base_b + 32'(len))) begin
        fail($sformatf("%s: B rcv_nxt %h", phase, rx_mirror[b].rcv_nxt));
      end
      if (rx_mirror[a].rcv_nxt != m_rcv[a]) fail($sformatf("%s: A rcv_nxt off", phase));
      if (!open_op) m_rcv[b] = base_b + 32'(len);
      else m_next_byte[b] = r_open;
    end else begin
      logic [31:0] r_end = stopped_end(phase, a, open_op, base_a, len, 6);
      if (open_op && rx_mirror[a].rcv_nxt != r_open) fail($sformatf("%s: OPEN value lost", phase));
      if (!open_op) m_rcv[a] = r_end;
      else m_next_byte[a] = r_open;
      if (rx_mirror[b].rcv_nxt != m_rcv[b] || m_next_byte[b] != m_rcv[b]) begin
        fail($sformatf("%s: B's removal not whole", phase));
      end
    end
    close(a);
    close(b);
  endtask

  // Where a change of session A meets its set-aside descriptor D
  typedef enum int {
    PLACE_H1,      // in D's H1
    PLACE_BUFFER,  // while D waits in the set-aside buffer
    PLACE_XFER,    // rel cycles after the fill's event left
    PLACE_LATE     // the same, with D taken in the cycle before that transfer
  } place_e;

  int met_rounds;
  int fill_lag;  // cycles from the take of the fill to its event, unchanged

  // CLOSE and OPEN of a draining session A against its next descriptor D,
  // an in-order payload descriptor that is set aside. The change is applied
  // in D's H1, while D waits in the buffer, or from one cycle before to
  // seven cycles after the fill's event leaves (cycle T). D is taken again
  // in T when the header stage is idle then, and in T + 1 when D was taken
  // from rxd in T - 1 and so held the stage in T. D counts as taken in the
  // cycle it is taken again, so it is judged against the new state up to
  // and including that cycle, is killed in the four cycles after it, and is
  // complete in the fifth. A change before T stops the fill's removal after
  // the slot in progress. Changes up to T + 1, and D in T - 1, are placed
  // with the lag of earlier rounds, because T is known only once it has
  // passed.
  task automatic aside_met(bit open_op, place_e place, int rel);
    int           a = 35;
    int           len = 90;
    int           fill;
    int           own;
    int           apply;
    int           taken;
    int           xfer;
    logic  [31:0] base;
    logic  [31:0] r_fill;
    logic  [31:0] r_open;
    tmb_rx_desc_t d;
    string        phase;
    bit           early = (place == PLACE_H1 || place == PLACE_BUFFER || rel < 0);
    bit           planned = (place == PLACE_LATE) || (place == PLACE_XFER && rel <= 1);
    phase = $sformatf("aside met op %0d %s %0d", open_op, place.name(), rel);
    free_slots();
    open(a, 32'h7000_0000 + 32'(met_rounds) * 32'h0100_0000);
    met_rounds++;
    base   = m_rcv[a];
    r_open = base + 32'h0008_0000;
    store_above(a, 6, len);
    fill   = push_event(a, base, len);
    r_fill = m_rcv[a];
    if (early) exp_q[a][exp_q[a].size()-1].rcv_any = 1;
    d = make_desc(a, r_fill, 50, 8'h18);
    expect_met(d, open_op, r_fill, r_open, early);
    own = met_index;
    if (place != PLACE_LATE) drv_q.push_back(d);
    if (planned && fill_lag == 0) fail($sformatf("%s: no lag measured to place the change", phase));
    if (place == PLACE_H1) begin
      // Drive the change in the cycle D is taken, so it applies in D's H1
      int guard = 0;
      while (!(rxd_ready && drv_q.size() == 1) && guard < 200) begin
        @(negedge clk);
        guard++;
      end
      taken     = tick;
      met_apply = tick + 1;
      pulse_ctl(a, open_op, r_open, apply);
      if (!take_at.exists(own) || take_at[own] != taken) begin
        fail($sformatf("%s: D not taken in the planned cycle", phase));
      end
    end else if (place == PLACE_BUFFER) begin
      wait_take(own, phase);
      repeat (2) @(negedge clk);
      met_apply = tick + 1;
      pulse_ctl(a, open_op, r_open, apply);
    end else if (planned) begin
      wait_take(fill, phase);
      xfer = take_at[fill] + fill_lag;
      if (place == PLACE_LATE) begin
        while (tick < xfer - 1) @(negedge clk);
        if (!rxd_ready) fail($sformatf("%s: rxd_ready low in the planned cycle", phase));
        offer_now(d);
        @(negedge clk);
      end
      while (tick < xfer + rel - 1) @(negedge clk);
      met_apply = tick + 1;
      pulse_ctl(a, open_op, r_open, apply);
    end else begin
      wait_seg(fill, phase);
      repeat (rel - 2) @(negedge clk);
      met_apply = tick + 1;
      pulse_ctl(a, open_op, r_open, apply);
    end
    if (apply != met_apply) fail($sformatf("%s: change off its planned cycle", phase));
    met_update();
    quiesce();
    if (!early) fill_lag = seg_at[fill] - take_at[fill];
    if (place == PLACE_XFER || place == PLACE_LATE) begin
      if (apply != seg_at[fill] + rel) begin
        fail($sformatf("%s: change applied %0d cycles after the fill's event", phase,
                       apply - seg_at[fill]));
      end
    end
    if (place == PLACE_LATE && take_at[own] != seg_at[fill] - 1) begin
      fail($sformatf("%s: D taken %0d cycles after the fill's event", phase,
                     take_at[own] - seg_at[fill]));
    end
    $display("%s: D taken again %0d cycles after the fill's event, change applied %0d cycles after that, outcome %s",
             phase, second_take(own, phase) - seg_at[fill], apply - second_take(own, phase),
             met_now.name());
    if (early) begin
      logic [31:0] r_end;
      if (seg_at[fill] <= apply) fail($sformatf("%s: fill's event left before the change", phase));
      r_end = stopped_end(phase, a, open_op, base, len, 6);
      if (!open_op && rx_mirror[a].rcv_nxt != r_end) fail($sformatf("%s: D changed R", phase));
    end else begin
      logic [31:0] r_expect = (met_now == MET_DONE) ? r_fill + 32'd50 : r_fill;
      if (m_next_byte[a] != r_expect) begin
        fail($sformatf("%s: delivered up to %h, expected %h", phase, m_next_byte[a], r_expect));
      end
      if (rx_mirror[a].rcv_nxt != (open_op ? r_open : r_expect)) begin
        fail($sformatf("%s: rcv_nxt %h", phase, rx_mirror[a].rcv_nxt));
      end
    end
    met_index = -1;
    forget_session(a);
    m_rcv[a] = rx_mirror[a].rcv_nxt;
    if (open_op) m_next_byte[a] = r_open;
    close(a);
  endtask

  task automatic test_aside_control();
    int late[3] = '{1, 2, 6};
    met_rounds = 0;
    fill_lag   = 0;
    for (int op = 0; op < 2; op++) begin
      for (int k = 5; k <= 9; k++) aside_queued(op[0], k);
      aside_met(op[0], PLACE_H1, 0);
      aside_met(op[0], PLACE_BUFFER, 0);
      for (int rel = 2; rel <= 7; rel++) aside_met(op[0], PLACE_XFER, rel);
      for (int rel = 1; rel >= -1; rel--) aside_met(op[0], PLACE_XFER, rel);
      foreach (late[i]) aside_met(op[0], PLACE_LATE, late[i]);
    end
    settle("aside control");
  endtask

  // Eight fills of eight sessions with seg stalled: the first removal's
  // event waits, so the seven others fill the removal queue as far as eight
  // slots allow. One descriptor of each of those sessions is then set aside,
  // which fills the set-aside buffer, and rxd_ready stays low until seg
  // runs again. Nothing is lost and everything moves on in order.
  task automatic test_aside_full();
    int sessions[8] = '{12, 13, 14, 15, 21, 22, 23, 25};
    int c = 16;
    int fills[8];
    int later[8];
    int worst = 0;
    int taken;
    free_slots();
    open(c, 32'h1700_0000);
    for (int i = 0; i < 8; i++) begin
      open(sessions[i], 32'h7800_0000 + 32'(i) * 32'h0100_0000);
      store_above(sessions[i], 1, 60);
    end
    hold_seg = 1;
    accept_cycles = {};
    for (int i = 0; i < 8; i++) begin
      fills[i] = push_event(sessions[i], m_rcv[sessions[i]], 60);
    end
    for (int i = 0; i < 8; i++) begin
      later[i] = push_event(sessions[i], m_rcv[sessions[i]], (i % 2 == 0) ? 0 : 40,
                            (i % 2 == 0) ? 8'h10 : 8'h18);
    end
    push_desc(c, m_rcv[c], 0, 8'h10);
    push_desc(c, m_rcv[c], 100);
    repeat (150) @(negedge clk);
    taken = accept_cycles.size();
    worst = max_interval();
    $display("aside full: %0d taken with seg stalled, worst interval %0d", taken, worst);
    if (taken != 16) fail($sformatf("aside full: %0d descriptors taken with seg stalled", taken));
    if (worst > 6) fail($sformatf("aside full: %0d cycles between descriptors", worst));
    if (rxd_ready) fail("aside full: rxd_ready high with the set-aside buffer full");
    if (seg_at.exists(fills[0])) fail("aside full: event transferred with seg stalled");
    hold_seg = 0;
    settle("aside full");
    for (int i = 0; i < 8; i++) begin
      if (i > 0 && seg_at[fills[i]] <= seg_at[fills[i-1]]) fail("aside full: fills out of order");
      if (i > 0 && wr_at[sessions[i]] <= seg_at[fills[i-1]]) fail("aside full: removals overlap");
      if (seg_at[later[i]] <= seg_at[fills[i]]) fail("aside full: set-aside event before its fill");
      close(sessions[i]);
    end
    close(c);
    settle("aside full");
  endtask

  // ===========================================================================
  // Descriptors on rxd ahead of set-aside descriptors
  // ===========================================================================

  int behind_rounds;
  int probe_rounds;

  // Wait, at negedges, until session s offers its event of sequence seq on
  // seg. With seg ready it is transferred in the cycle returned.
  task automatic wait_offer(int s, logic [31:0] seq, string phase, output int at);
    int guard = 0;
    while (!(seg_valid && int'(seg.session) == s && seg.seq == seq) && guard < 4000) begin
      @(negedge clk);
      guard++;
    end
    if (guard >= 4000) fail($sformatf("%s: s%0d event never offered", phase, s));
    at = tick;
  endtask

  // Model descriptor seq of session s and drive it on rxd from this negedge
  function automatic int offer_event(int s, logic [31:0] seq, int len, logic [7:0] flags = 8'h18);
    tmb_rx_desc_t d;
    d = make_desc(s, seq, len, flags);
    model(d);
    offer_now(d);
    return exp_next - 1;
  endfunction

  // Free every slot, open session a at base with k stored segments above a
  // hole of len bytes, and queue the fill
  task automatic start_behind(int a, logic [31:0] base, int k, int len, output int fill);
    free_slots();
    open(a, base);
    store_above(a, k, len);
    aside_trace.delete();
    trace_on = 1;
    fill     = push_event(a, base, len);
  endtask

  // rxd_aside over cycles first to last: one entry from two cycles after
  // its take from rxd up to five cycles after its committed take
  function automatic void check_trace(string phase, int first, int last, int put, int commit);
    for (int t = first; t <= last; t++) begin
      int expect_count = (t >= put + 2 && t < commit + 5) ? 1 : 0;
      if (!aside_trace.exists(t) || aside_trace[t] != expect_count) begin
        fail($sformatf("%s: rxd_aside %0d in take + %0d, expected %0d", phase,
                       aside_trace.exists(t) ? aside_trace[t] : -1, t - put, expect_count));
      end
    end
  endfunction

  // R and the delivered bytes of session s, and every ingress word freed
  function automatic void check_session(string phase, int s);
    if (rx_mirror[s].rcv_nxt != m_rcv[s]) begin
      fail($sformatf("%s: s%0d rcv_nxt %h, expected %h", phase, s, rx_mirror[s].rcv_nxt, m_rcv[s]));
    end
    if (m_next_byte[s] != m_rcv[s]) begin
      fail($sformatf("%s: s%0d delivered up to %h, rcv_nxt %h", phase, s, m_next_byte[s],
                     m_rcv[s]));
    end
    if (outstanding != 0) fail($sformatf("%s: %0d descriptors left unfreed", phase, outstanding));
  endfunction

  // Eight segments of one session are stored above a hole, a ninth finds no
  // slot, and the fill removes all eight, so every slot was free.
  task automatic probe_slots(string phase);
    int          s = 43;
    logic [31:0] base;
    free_slots();
    open(s, 32'h4300_0000 + 32'(probe_rounds) * 32'h0100_0000);
    probe_rounds++;
    base = m_rcv[s];
    store_above(s, 8, 100);
    send(s, base + 32'd2000, 100);
    quiesce();
    if (m_slots.size() != 8) fail($sformatf("%s: %0d slots in the model", phase, m_slots.size()));
    send(s, base, 100);
    quiesce();
    if (rx_mirror[s].rcv_nxt != base + 32'd900 || m_next_byte[s] != base + 32'd900) begin
      fail($sformatf("%s: slot probe ended at %h", phase, rx_mirror[s].rcv_nxt));
    end
    close(s);
  endtask

  // Session A fills a hole below three stored segments, and its next
  // descriptor D is set aside. D may go on from the fill's transfer X. n
  // descriptors of B are on rxd from X, and the first min(n, 7) are taken
  // ahead of D every 6 cycles, so D is taken again in T = X + 6 min(n, 7),
  // in that cycle with B still valid when n > 7. With late > 0 one more
  // descriptor, of B or of A, reaches rxd in T + late. One of B stops D in
  // H1 to H3 while fewer than 6 descriptors are ahead, is taken in the next
  // cycle, and D is taken again 6 cycles after that. Otherwise it is taken
  // after D's event, in T + 6.
  task automatic behind_rxd(int n, int late, bit same, string phase);
    int          a = 44;
    int          b = 45;
    int          fill;
    int          own;
    int          xfer;
    int          lead = (n < AHEAD_LIMIT) ? n : AHEAD_LIMIT;
    int          retake;
    int          final_take;
    int          extra = -1;
    int          extra_take;
    bit          stopped;
    int          others[$];
    int          expect_take[$];
    logic [31:0] base = 32'h4400_0000 + 32'(behind_rounds) * 32'h0100_0000;
    behind_rounds++;
    open(b, 32'h4500_0000 + 32'(behind_rounds) * 32'h0100_0000);
    start_behind(a, base, 3, 80, fill);
    own = push_event(a, m_rcv[a], 50);
    wait_offer(a, base, phase, xfer);
    if (!aside_holds(own)) fail($sformatf("%s: D not set aside", phase));
    retake = xfer + 6 * lead;
    for (int i = 0; i < n; i++) begin
      int len = (i % 2 == 1) ? 120 : 0;
      if (i == 0) others.push_back(offer_event(b, m_rcv[b], len, (len != 0) ? 8'h18 : 8'h10));
      else others.push_back(push_event(b, m_rcv[b], len, (len != 0) ? 8'h18 : 8'h10));
      expect_take.push_back((i < lead) ? xfer + 6 * i : retake + 6 * (i - lead + 1));
    end

    stopped    = late > 0 && late <= 3 && !same && lead < STOP_LIMIT;
    final_take = stopped ? retake + late + 7 : retake;
    extra_take = stopped ? retake + late + 1 : retake + 6;
    if (late > 0) begin
      while (tick < retake + late) @(negedge clk);
      if (same) extra = offer_event(a, m_rcv[a], 30);
      else extra = offer_event(b, m_rcv[b], 60);
    end
    quiesce();

    foreach (others[i]) begin
      if (take_at[others[i]] != expect_take[i]) begin
        fail($sformatf("%s: B descriptor %0d taken in X + %0d, expected X + %0d", phase, i,
                       take_at[others[i]] - xfer, expect_take[i] - xfer));
      end
      if (expect_take[i] < final_take && seg_at[others[i]] >= seg_at[own]) begin
        fail($sformatf("%s: B's event %0d left after D's event", phase, i));
      end
    end
    if (seg_at[fill] != xfer) begin
      fail($sformatf("%s: fill transferred in X + %0d", phase, seg_at[fill] - xfer));
    end
    if (second_take(own, phase) != final_take) begin
      fail($sformatf("%s: D taken again in X + %0d, expected X + %0d", phase,
                     second_take(own, phase) - xfer, final_take - xfer));
    end
    if (stopped && (!stop_at.exists(own) || stop_at[own] != retake + late)) begin
      fail($sformatf("%s: D not stopped in T + %0d", phase, late));
    end
    if (!stopped && stop_at.exists(own)) fail($sformatf("%s: D stopped", phase));
    if (extra >= 0 && take_at[extra] != extra_take) begin
      fail($sformatf("%s: late descriptor taken in T + %0d, expected T + %0d", phase,
                     take_at[extra] - retake, extra_take - retake));
    end
    check_trace(phase, take_at[own], final_take + 8, take_at[own], final_take);
    $display("%s: %0d on rxd, D taken again in X + %0d, late descriptor in T + %0d", phase, n,
             second_take(own, phase) - xfer, (extra >= 0) ? take_at[extra] - retake : 0);
    trace_on = 0;
    check_session(phase, a);
    check_session(phase, b);
    close(a);
    close(b);
    probe_slots(phase);
  endtask

  // B's removal waits with seg stalled and A's is queued behind it. Seven
  // descriptors of A and then one of B (D) are set aside, which fills the
  // buffer, and C waits on rxd. Once seg runs, D may go on in B's transfer
  // X with seven entries older than it, so it is taken again in X ahead of
  // C and is not stopped. The buffer stays full through X + 4, and C is
  // taken in X + 6. After A's transfer its seven entries may go on with up
  // to six older, so at most one descriptor of C passes them.
  task automatic behind_full();
    int    a = 44;
    int    b = 45;
    int    c = 46;
    int    fill_a;
    int    fill_b;
    int    own;
    int    xfer;
    int    guard = 0;
    int    passed = 0;
    int    last_a;
    int    entries[7];
    int    waiting[6];
    string phase = "behind full";
    free_slots();
    open(a, 32'h4A00_0000);
    open(b, 32'h4B00_0000);
    open(c, 32'h4C00_0000);
    store_above(b, 1, 60);
    store_above(a, 1, 60);
    aside_trace.delete();
    trace_on = 1;
    hold_seg = 1;
    fill_b   = push_event(b, m_rcv[b], 60);
    fill_a   = push_event(a, m_rcv[a], 60);
    for (int i = 0; i < 7; i++) begin
      entries[i] = push_event(a, m_rcv[a], (i % 2 == 1) ? 40 : 0, (i % 2 == 1) ? 8'h18 : 8'h10);
    end
    own = push_event(b, m_rcv[b], 30);
    for (int i = 0; i < 6; i++) begin
      waiting[i] = push_event(c, m_rcv[c], (i % 2 == 1) ? 100 : 0, (i % 2 == 1) ? 8'h18 : 8'h10);
    end
    while (aside_count < ASIDE_ENTRIES && guard < 400) begin
      @(negedge clk);
      guard++;
    end
    repeat (10) @(negedge clk);
    if (rxd_aside != 4'd8) begin
      fail($sformatf("%s: rxd_aside %0d with eight set aside", phase, rxd_aside));
    end
    if (rxd_ready || !rxd_valid) fail($sformatf("%s: C taken with the buffer full", phase));
    hold_seg = 0;
    wait_seg(fill_b, phase);
    xfer = seg_at[fill_b];
    quiesce();

    if (second_take(own, phase) != xfer) begin
      fail($sformatf("%s: D taken again in X + %0d, expected X", phase,
                     second_take(own, phase) - xfer));
    end
    if (stop_at.exists(own)) fail($sformatf("%s: D stopped with seven ahead", phase));
    if (take_at[waiting[0]] != xfer + 6) begin
      fail($sformatf("%s: C taken in X + %0d, expected X + 6", phase, take_at[waiting[0]] - xfer));
    end
    for (int t = xfer; t <= xfer + 5; t++) begin
      int expect_count = (t < xfer + 5) ? 8 : 7;
      if (!aside_trace.exists(t) || aside_trace[t] != expect_count) begin
        fail($sformatf("%s: rxd_aside %0d in X + %0d, expected %0d", phase,
                       aside_trace.exists(t) ? aside_trace[t] : -1, t - xfer, expect_count));
      end
    end
    last_a = second_take(entries[6], phase);
    foreach (waiting[i]) begin
      if (take_at[waiting[i]] >= seg_at[fill_a] && take_at[waiting[i]] < last_a) passed++;
    end
    foreach (entries[i]) if (stop_at.exists(entries[i])) fail($sformatf("%s: A stopped", phase));
    $display("%s: D taken again in X + %0d, C in X + %0d, %0d of C passed A's entries", phase,
             second_take(own, phase) - xfer, take_at[waiting[0]] - xfer, passed);
    if (passed > 1) fail($sformatf("%s: %0d descriptors passed A's entries", phase, passed));
    trace_on = 0;
    check_session(phase, a);
    check_session(phase, b);
    check_session(phase, c);
    close(a);
    close(b);
    close(c);
    probe_slots(phase);
  endtask

  // D of B is set aside first and then seven descriptors of A, which fills
  // the buffer, with C waiting on rxd. D may go on in B's transfer X with
  // no entry older than it and is taken again in X. C is on rxd in H1 to
  // H3 and the count is 0, but eight are set aside, so D is not stopped
  // and is committed in H3. The buffer stays full through X + 4, and C is
  // taken in X + 6. A's removal covers three stored segments, so its
  // entries are not ready before X + 6.
  task automatic behind_full_first();
    int    a = 44;
    int    b = 45;
    int    c = 46;
    int    fill_a;
    int    fill_b;
    int    own;
    int    xfer;
    int    guard = 0;
    int    passed = 0;
    int    last_a;
    int    entries[7];
    int    waiting[6];
    string phase = "behind full first";
    free_slots();
    open(a, 32'h5100_0000);
    open(b, 32'h5200_0000);
    open(c, 32'h5300_0000);
    store_above(b, 1, 60);
    store_above(a, 3, 60);
    aside_trace.delete();
    valid_trace.delete();
    trace_on = 1;
    hold_seg = 1;
    fill_b   = push_event(b, m_rcv[b], 60);
    fill_a   = push_event(a, m_rcv[a], 60);
    own      = push_event(b, m_rcv[b], 30);
    for (int i = 0; i < 7; i++) begin
      entries[i] = push_event(a, m_rcv[a], (i % 2 == 1) ? 40 : 0, (i % 2 == 1) ? 8'h18 : 8'h10);
    end
    for (int i = 0; i < 6; i++) begin
      waiting[i] = push_event(c, m_rcv[c], (i % 2 == 1) ? 100 : 0, (i % 2 == 1) ? 8'h18 : 8'h10);
    end
    while (aside_count < ASIDE_ENTRIES && guard < 400) begin
      @(negedge clk);
      guard++;
    end
    repeat (10) @(negedge clk);
    if (rxd_aside != 4'd8) begin
      fail($sformatf("%s: rxd_aside %0d with eight set aside", phase, rxd_aside));
    end
    if (rxd_ready || !rxd_valid) fail($sformatf("%s: C taken with the buffer full", phase));
    hold_seg = 0;
    wait_seg(fill_b, phase);
    xfer = seg_at[fill_b];
    quiesce();

    if (second_take(own, phase) != xfer) begin
      fail($sformatf("%s: D taken again in X + %0d, expected X", phase,
                     second_take(own, phase) - xfer));
    end
    for (int t = xfer + 1; t <= xfer + 3; t++) begin
      if (!valid_trace.exists(t) || !valid_trace[t]) begin
        fail($sformatf("%s: C not on rxd in X + %0d", phase, t - xfer));
      end
    end
    if (stop_at.exists(own)) fail($sformatf("%s: D stopped with the buffer full", phase));
    if (seg_at[fill_a] < xfer + 6) begin
      fail($sformatf("%s: A transferred in X + %0d, before C", phase, seg_at[fill_a] - xfer));
    end
    if (take_at[waiting[0]] != xfer + 6) begin
      fail($sformatf("%s: C taken in X + %0d, expected X + 6", phase, take_at[waiting[0]] - xfer));
    end
    for (int t = xfer; t <= xfer + 5; t++) begin
      int expect_count = (t < xfer + 5) ? 8 : 7;
      if (!aside_trace.exists(t) || aside_trace[t] != expect_count) begin
        fail($sformatf("%s: rxd_aside %0d in X + %0d, expected %0d", phase,
                       aside_trace.exists(t) ? aside_trace[t] : -1, t - xfer, expect_count));
      end
    end
    last_a = second_take(entries[6], phase);
    foreach (waiting[i]) begin
      if (take_at[waiting[i]] >= seg_at[fill_a] && take_at[waiting[i]] < last_a) passed++;
    end
    foreach (entries[i]) if (stop_at.exists(entries[i])) fail($sformatf("%s: A stopped", phase));
    $display("%s: D taken again in X + %0d, C in X + %0d, A in X + %0d, %0d of C passed A",
             phase, second_take(own, phase) - xfer, take_at[waiting[0]] - xfer,
             seg_at[fill_a] - xfer, passed);
    if (passed > 1) fail($sformatf("%s: %0d descriptors passed A's entries", phase, passed));
    trace_on = 0;
    check_session(phase, a);
    check_session(phase, b);
    check_session(phase, c);
    close(a);
    close(b);
    close(c);
    probe_slots(phase);
  endtask

  // D, taken again in X, is stopped in its H1 by B, which is taken in
  // X + 2. A CLOSE or OPEN of A applied in X + 3, inside the kill window of
  // the stopped take, comes before D's later take in X + 8, so D is judged
  // against the new state: no bytes delivered, R kept by CLOSE or set by
  // OPEN, and D's ingress words freed.
  task automatic behind_met(bit open_op);
    int           a = 44;
    int           b = 45;
    int           fill;
    int           own;
    int           xfer;
    int           extra;
    int           apply;
    logic  [31:0] base = 32'h4400_0000 + 32'(behind_rounds) * 32'h0100_0000;
    logic  [31:0] r_fill;
    logic  [31:0] r_open;
    tmb_rx_desc_t d;
    string        phase = $sformatf("behind met op %0d", open_op);
    behind_rounds++;
    open(b, 32'h4500_0000 + 32'(behind_rounds) * 32'h0100_0000);
    start_behind(a, base, 3, 80, fill);
    r_fill = m_rcv[a];
    r_open = base + 32'h0008_0000;
    d = make_desc(a, r_fill, 50, 8'h18);
    expect_met(d, open_op, r_fill, r_open, 0);
    own = met_index;
    drv_q.push_back(d);
    wait_offer(a, base, phase, xfer);
    if (!aside_holds(own)) fail($sformatf("%s: D not set aside", phase));
    while (tick < xfer + 1) @(negedge clk);
    extra = offer_event(b, m_rcv[b], 0, 8'h10);
    @(negedge clk);
    met_apply = tick + 1;
    pulse_ctl(a, open_op, r_open, apply);
    model_ctl(a, open_op, r_open);
    met_update();
    quiesce();

    if (!stop_at.exists(own) || stop_at[own] != xfer + 1) begin
      fail($sformatf("%s: D not stopped in H1", phase));
    end
    if (take_at[extra] != xfer + 2) begin
      fail($sformatf("%s: B taken in X + %0d, expected X + 2", phase, take_at[extra] - xfer));
    end
    if (apply != xfer + 3) fail($sformatf("%s: change applied in X + %0d", phase, apply - xfer));
    if (second_take(own, phase) != xfer + 8) begin
      fail($sformatf("%s: D taken again in X + %0d, expected X + 8", phase,
                     second_take(own, phase) - xfer));
    end
    if (met_now != MET_BEFORE) fail($sformatf("%s: D judged %s", phase, met_now.name()));
    $display("%s: D stopped in X + 1, change applied in X + %0d, D taken again in X + %0d, %s",
             phase, apply - xfer, second_take(own, phase) - xfer, met_now.name());
    if (rx_mirror[a].rcv_nxt != (open_op ? r_open : r_fill)) begin
      fail($sformatf("%s: rcv_nxt %h", phase, rx_mirror[a].rcv_nxt));
    end
    if (m_next_byte[a] != r_fill) fail($sformatf("%s: delivered up to %h", phase, m_next_byte[a]));
    if (outstanding != 0) fail($sformatf("%s: %0d descriptors left unfreed", phase, outstanding));
    trace_on  = 0;
    met_index = -1;
    if (open_op) m_next_byte[a] = r_open;
    check_session(phase, b);
    close(a);
    close(b);
    probe_slots(phase);
  endtask

  // A's removal and then B's are followed by D of A and E of B, both set
  // aside. C is on rxd from A's transfer, so seven C descriptors pass D,
  // which is then taken with C valid 42 cycles after the first C. E may go
  // on from B's transfer with D older than it, and the C descriptors taken
  // from then on count for E. The count stays at 7 after D is removed
  // because E is still ready, so E is taken 6 cycles after D and no C
  // passes between them.
  task automatic behind_two();
    int          a = 44;
    int          b = 45;
    int          c = 46;
    int          fill_a;
    int          fill_b;
    int          own_a;
    int          own_b;
    int          xfer_a;
    int          xfer_b;
    int          take_a;
    int          take_b;
    int          early = 0;
    int          late = 0;
    int          waiting[$];
    logic [31:0] base_a;
    string       phase = "behind two";
    free_slots();
    open(a, 32'h4D00_0000);
    open(b, 32'h4E00_0000);
    open(c, 32'h4F00_0000);
    base_a = m_rcv[a];
    store_above(a, 3, 80);
    store_above(b, 3, 80);
    fill_a = push_event(a, base_a, 80);
    fill_b = push_event(b, m_rcv[b], 80);
    own_a  = push_event(a, m_rcv[a], 50);
    own_b  = push_event(b, m_rcv[b], 50);
    wait_offer(a, base_a, phase, xfer_a);
    if (!aside_holds(own_a) || !aside_holds(own_b)) begin
      fail($sformatf("%s: D or E not set aside", phase));
    end
    for (int i = 0; i < 14; i++) begin
      int len = (i % 2 == 1) ? 90 : 0;
      if (i == 0) waiting.push_back(offer_event(c, m_rcv[c], len, (len != 0) ? 8'h18 : 8'h10));
      else waiting.push_back(push_event(c, m_rcv[c], len, (len != 0) ? 8'h18 : 8'h10));
    end
    quiesce();

    xfer_b = seg_at[fill_b];
    take_a = second_take(own_a, phase);
    take_b = second_take(own_b, phase);
    foreach (waiting[i]) begin
      if (take_at[waiting[i]] >= xfer_b && take_at[waiting[i]] < take_a) early++;
      if (take_at[waiting[i]] > take_a && take_at[waiting[i]] < take_b) late++;
    end
    $display("%s: D taken again in X + %0d, E ready in X + %0d, %0d of C then, %0d after D",
             phase, take_a - xfer_a, xfer_b - xfer_a, early, late);
    if (take_a != take_at[waiting[0]] + 42) begin
      fail($sformatf("%s: D taken again %0d cycles after the first C, expected 42", phase,
                     take_a - take_at[waiting[0]]));
    end
    if (xfer_b >= take_a || early < 2) fail($sformatf("%s: E not ready early enough", phase));
    if (late != 0) fail($sformatf("%s: %0d of C between D and E, expected 0", phase, late));
    if (take_b != take_a + 6) begin
      fail($sformatf("%s: E taken again %0d cycles after D, expected 6", phase, take_b - take_a));
    end
    check_session(phase, a);
    check_session(phase, b);
    check_session(phase, c);
    close(a);
    close(b);
    close(c);
    probe_slots(phase);
  endtask

  // As in behind_two, but only three C descriptors are on rxd from A's
  // transfer, so D is taken again with a count of 3 in the first cycle that
  // rxd gives none. E is ready with D older than it and at most one C taken
  // since, which leaves the count at 3. More C descriptors reach rxd in D's
  // H4, after D is committed. Neither the take again nor the removal of D
  // lowers the count, so 4 of C go ahead before it reaches 7.
  task automatic behind_kept();
    int          a = 44;
    int          b = 45;
    int          c = 46;
    int          fill_a;
    int          fill_b;
    int          own_a;
    int          own_b;
    int          xfer_a;
    int          xfer_b;
    int          take_a;
    int          take_b;
    int          early = 0;
    int          late = 0;
    int          last_late = -1;
    int          count_d;
    int          waiting[$];
    logic [31:0] base_a;
    string       phase = "behind kept";
    free_slots();
    open(a, 32'h5400_0000);
    open(b, 32'h5500_0000);
    open(c, 32'h5600_0000);
    base_a = m_rcv[a];
    store_above(a, 3, 80);
    store_above(b, 3, 80);
    fill_a = push_event(a, base_a, 80);
    fill_b = push_event(b, m_rcv[b], 80);
    own_a  = push_event(a, m_rcv[a], 50);
    own_b  = push_event(b, m_rcv[b], 50);
    wait_offer(a, base_a, phase, xfer_a);
    if (!aside_holds(own_a) || !aside_holds(own_b)) begin
      fail($sformatf("%s: D or E not set aside", phase));
    end
    for (int i = 0; i < 3; i++) begin
      int len = (i % 2 == 1) ? 90 : 0;
      if (i == 0) waiting.push_back(offer_event(c, m_rcv[c], len, (len != 0) ? 8'h18 : 8'h10));
      else waiting.push_back(push_event(c, m_rcv[c], len, (len != 0) ? 8'h18 : 8'h10));
    end

    // More C from D's H4
    while (!retake_at.exists(own_a) && tick < xfer_a + 400) @(negedge clk);
    take_a = second_take(own_a, phase);
    while (tick < take_a + 4) @(negedge clk);
    for (int i = 0; i < 8; i++) begin
      int len = (i % 2 == 0) ? 70 : 0;
      if (i == 0) waiting.push_back(offer_event(c, m_rcv[c], len, (len != 0) ? 8'h18 : 8'h10));
      else waiting.push_back(push_event(c, m_rcv[c], len, (len != 0) ? 8'h18 : 8'h10));
    end
    quiesce();

    xfer_b = seg_at[fill_b];
    take_b = second_take(own_b, phase);
    foreach (waiting[i]) begin
      if (take_at[waiting[i]] >= xfer_b && take_at[waiting[i]] < take_a) early++;
      if (take_at[waiting[i]] > take_a && take_at[waiting[i]] < take_b) begin
        late++;
        if (take_at[waiting[i]] > last_late) last_late = take_at[waiting[i]];
      end
    end
    $display("%s: D taken again in X + %0d, E ready in X + %0d, %0d of C then, %0d after D",
             phase, take_a - xfer_a, xfer_b - xfer_a, early, late);
    if (take_a != take_at[waiting[0]] + 18) begin
      fail($sformatf("%s: D taken again %0d cycles after the first C, expected 18", phase,
                     take_a - take_at[waiting[0]]));
    end
    if (stop_at.exists(own_a) || stop_at.exists(own_b)) begin
      fail($sformatf("%s: D or E stopped", phase));
    end
    if (xfer_b >= take_a || early > 1) begin
      fail($sformatf("%s: E ready in X + %0d with %0d of C, expected before D and at most one",
                     phase, xfer_b - xfer_a, early));
    end
    if (take_at[waiting[3]] != take_a + 6) begin
      fail($sformatf("%s: C after D taken in T + %0d, expected T + 6", phase,
                     take_at[waiting[3]] - take_a));
    end
    count_d = ((3 - early > 1) ? 3 - early : 1) + early;
    if (late != AHEAD_LIMIT - count_d) begin
      fail($sformatf("%s: %0d of C between D and E, expected %0d", phase, late,
                     AHEAD_LIMIT - count_d));
    end
    if (last_late >= 0 && take_b != last_late + 6) begin
      fail($sformatf("%s: E taken again %0d cycles after the last C, expected 6", phase,
                     take_b - last_late));
    end
    check_session(phase, a);
    check_session(phase, b);
    check_session(phase, c);
    close(a);
    close(b);
    close(c);
    probe_slots(phase);
  endtask

  task automatic test_behind_rxd();
    behind_rounds = 0;
    probe_rounds  = 0;
    behind_rxd(4, 0, 0, "behind rxd ahead");
    for (int j = 1; j <= 4; j++) behind_rxd(0, j, 0, $sformatf("behind rxd stop T + %0d", j));
    for (int j = 1; j <= 3; j++) behind_rxd(0, j, 1, $sformatf("behind rxd own T + %0d", j));
    behind_rxd(5, 1, 0, "behind rxd count 5");
    behind_rxd(6, 1, 0, "behind rxd count 6");
    behind_rxd(9, 0, 0, "behind rxd count 7");
    behind_full();
    behind_full_first();
    behind_two();
    behind_kept();
    behind_met(0);
    behind_met(1);
    settle("behind rxd");
  endtask

  // Reset with two removals (one running, one queued), payload descriptors
  // set aside and a free of a later descriptor waiting for an older one. In
  // the first cycle after reset an OPEN and a descriptor arrive. No stale
  // event, byte or free may appear, every slot is free, and a fill with a
  // set-aside payload descriptor then runs as before.
  task automatic test_reset_aside();
    int a = 36;
    int b = 37;
    int o = 38;
    for (int round = 0; round < 3; round++) begin
      int           fill_b;
      int           guard = 0;
      tmb_rx_desc_t d;
      free_slots();
      open(a, 32'h3600_0000);
      open(b, 32'h3700_0000);
      open(o, 32'h3800_0000);
      store_above(a, 5, 100);
      store_above(b, 2, 100);
      hold_rxp = (round == 2);
      push_desc(a, m_rcv[a], 100);
      fill_b = push_event(b, m_rcv[b], 100);
      push_desc(a, m_rcv[a], 40);
      push_desc(o, m_rcv[o], 200);
      push_desc(b, m_rcv[b], 30);
      push_desc(o, m_rcv[o], 0, 8'h10);
      wait_take(fill_b, "reset aside");
      repeat (4 + 6 * round) @(negedge clk);
      assert_reset();
      hold_rxp = 0;
      if (rxd_ready || seg_valid || rxp_tvalid) fail("reset aside: output valid in reset");
      rst_n = 1'b1;
      drive_ctl(a, 1, 32'h0A00_0000);
      d = make_desc(a, 32'h0A00_0000, 150, 8'h18);
      m_rcv[a] = 32'h0A00_0000;
      m_next_byte[a] = 32'h0A00_0000;
      model(d);
      offer_now(d);
      if (rxd_ready || seg_valid || rxp_tvalid) fail("reset aside: output valid in the first cycle");
      @(negedge clk);
      rx_ctl_valid = 1'b0;
      while (drv_q.size() != 0 && guard < 20) begin
        @(negedge clk);
        guard++;
      end
      if (drv_q.size() != 0) fail("reset aside: descriptor after reset not taken");
      quiesce();
      if (m_next_byte[a] != 32'h0A00_0096) fail("reset aside: payload after reset not delivered");
      open(b, 32'h0B00_0000);
      for (int j = 1; j <= 8; j++) send(b, m_rcv[b] + 32'(j * 200), 100);
      quiesce();
      if (m_slots.size() != 8) fail("reset aside: slots not all free after reset");
      close(b);
      open(o, 32'h0C00_0000);
      open(a, m_rcv[a]);
      store_above(a, 2, 100);
      push_desc(a, m_rcv[a], 100);
      push_desc(o, m_rcv[o], 300);
      push_desc(a, m_rcv[a], 60);
      push_desc(o, m_rcv[o], 20);
      settle("reset aside");
      if (outstanding != 0) fail("reset aside: ingress words left unfreed");
      close(a);
      close(o);
    end
  endtask

  // Reset while a drain of four stored segments runs, with rxp stalled.
  // seg_valid must be low in reset and in the first cycle after it, and the
  // slots must all be free again.
  task automatic test_reset_drain();
    int s = 20;
    free_slots();
    for (int k = 4; k <= 12; k += 4) begin
      open(s, 32'h1400_0000);
      store_above(s, 4, 100);
      hold_rxp = 1;
      push_desc(s, m_rcv[s], 100);
      repeat (k) @(negedge clk);
      assert_reset();
      hold_rxp = 0;
      if (seg_valid) fail("reset drain: seg_valid high in reset");
      rst_n = 1'b1;
      if (seg_valid) fail("reset drain: seg_valid high in the first cycle after reset");
      @(negedge clk);
      open(s, 32'h1500_0000);
      for (int j = 1; j <= 8; j++) send(s, m_rcv[s] + 32'(j * 200), 100);
      quiesce();
      if (m_slots.size() != 8) fail("reset drain: slots not all stored after reset");
      close(s);
      settle("reset drain");
    end
  endtask

  // Reset with every model cleared, ending just before a release
  task automatic assert_reset();
    rst_n = 1'b0;
    drv_q.delete();
    expect_clear();
    alloc_q.delete();
    m_slots.delete();
    clear_counts();
    repeat (3) @(negedge clk);
    rxd_valid = 1'b0;
    clear_sessions();
  endtask

  // Ingress use and statistics back to zero
  function automatic void clear_counts();
    ing_used    = 0;
    outstanding = 0;
    for (int i = 0; i < STAT_N; i++) begin
      exp_stat[i] = 0;
      got_stat[i] = 0;
    end
  endfunction

  function automatic void clear_sessions();
    for (int i = 0; i < SESSIONS; i++) begin
      m_rcv[i] = 0;
      m_fin[i] = 0;
      m_next_byte[i] = 0;
    end
  endfunction

  // A segment with payload offered in the first cycle after a reset that cut
  // traffic. rxd_ready is low in reset and in that cycle, and the descriptor
  // is taken in the second. The mirror keeps the session ESTABLISHED, so the
  // payload path runs from the reset value of R.
  task automatic test_first_cycle();
    int           s = 62;
    int           taken;
    tmb_rx_desc_t d;
    rand_rxp = 1;
    rand_seg = 1;
    open(s, 32'h6666_0000);
    for (int i = 0; i < 8; i++) begin
      d = make_desc(s, 32'h6666_0000 + 32'(i * 200), 200, 8'h18);
      model(d);
      drv_q.push_back(d);
    end
    repeat (14) @(negedge clk);
    assert_reset();
    if (rxd_ready) fail("first cycle: rxd_ready high in reset");
    rst_n = 1'b1;
    d = make_desc(s, 32'h0000_0000, 150, 8'h18);
    model(d);
    offer_now(d);
    taken = accept_cycles.size();
    if (rxd_ready) fail("first cycle: rxd_ready high in the first cycle after reset");
    @(negedge clk);
    if (accept_cycles.size() != taken)
      fail("first cycle: descriptor taken in the first cycle after reset");
    @(negedge clk);
    if (accept_cycles.size() != taken + 1)
      fail("first cycle: descriptor not taken in the second cycle after reset");
    send(s, m_rcv[s], 100);
    settle("first cycle");
    if (m_next_byte[s] != 32'd250) fail("first cycle: payload after reset not delivered");
    rand_rxp = 0;
    rand_seg = 0;
  endtask

  task automatic test_reset();
    int s = 60;
    open(s, 32'h4444_0000);
    fork
      begin
        for (int i = 0; i < 10; i++) begin
          tmb_rx_desc_t d;
          d = make_desc(s, 32'h4444_0000 + 32'(i * 300), 300, 8'h18);
          model(d);
          drv_q.push_back(d);
        end
      end
    join
    repeat (25) @(negedge clk);
    assert_reset();
    rst_n = 1'b1;
    // OPEN in the first cycle after reset, then data right behind it
    drive_ctl(s, 1, 32'h5555_0000);
    m_rcv[s]       = 32'h5555_0000;
    m_next_byte[s] = 32'h5555_0000;
    @(negedge clk);
    rx_ctl_valid = 1'b0;
    send(s, m_rcv[s], 100);
    send(s, m_rcv[s], 100);
    settle("reset");
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    glb_cfg            = '0;
    glb_cfg.rcv_window = 16'd2048;
    glb_cfg.wscale     = 4'd7;
    sess_state         = {SESSIONS{TCP_CLOSED}};
    read_checks        = 0;
    rxd_valid          = 1'b0;
    rxd                = '0;
    rx_ctl_valid       = 1'b0;
    rx_ctl             = '0;
    rand_rxp           = 0;
    rand_seg           = 0;
    hold_rxp           = 0;
    hold_seg           = 0;
    tick               = 0;
    errors             = 0;
    hdr_at             = -100;
    hdr_index          = -1;
    hdr_aside          = 1;
    met_index          = -1;
    alloc_word         = 0;
    exp_count          = 0;
    exp_next           = 0;
    clear_counts();
    clear_sessions();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    fork
      driver();
    join_none

    test_in_order();
    test_out_of_order();
    test_reorder_full();
    test_window_edge();
    test_wrap();
    test_fin_take();
    test_fin_above_stored();
    test_no_ack();
    test_control();
    test_control_race();
    test_header_rate();
    test_connect_rate();
    test_drain_beside();
    test_drain_back_to_back();
    test_drain_control();
    test_drain_release();
    test_aside_pass();
    test_remove_queue();
    test_aside_payload();
    test_aside_control();
    test_aside_full();
    test_behind_rxd();
    test_reset();
    test_reset_drain();
    test_first_cycle();
    test_reset_aside();

    if (errors == 0) begin
      $display(
          "PASS tb_tcp_rx: %0d segment events, %0d payload bytes in order, %0d read port checks",
          segs_ok, bytes_ok, read_checks);
      $finish;
    end else begin
      $fatal(1, "FAIL tb_tcp_rx: %0d errors", errors);
    end
  end

  initial begin
    #4000000;
    $fatal(1, "FAIL tb_tcp_rx: timeout");
  end

endmodule
