// =============================================================================
// tmb_tcp_rx_hdr.sv : receive header stage, sequence space and slots
// =============================================================================

module tmb_tcp_rx_hdr
  import tmb_pkg::*;
  import tmb_tcp_rx_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic              [         15:0] rcv_window,
    input  logic              [          3:0] wscale,
    input  tmb_tcp_state_e    [ SESSIONS-1:0] sess_state,
    input  logic                              rxd_valid,
    output logic                              rxd_ready,
    output logic              [          3:0] rxd_aside,
    input  tmb_rx_desc_t                      rxd,
    input  logic                              rx_ctl_valid,
    input  tmb_rx_ctl_t                       rx_ctl,
    output logic                              seg_valid,
    input  logic                              seg_ready,
    output tmb_seg_t                          seg,
    output logic              [RXM_LANES-1:0] rxm_wr_valid,
    output tmb_rx_mirror_wr_t [RXM_LANES-1:0] rxm_wr,
    input  logic              [SESSION_W-1:0] rxm_rd_session,
    output tmb_rx_mirror_t                    rxm_rd,
    output logic                              mv_push,
    output tmb_mv_cmd_t                       mv_cmd,
    input  logic                              mv_full,
    input  logic                              copy_done_valid,
    input  logic              [   SLOT_W-1:0] copy_done_slot,
    input  logic                              drain_done_valid,
    input  logic              [   SLOT_W-1:0] drain_done_slot,
    output tmb_stat_t                         stat_out
);

  function automatic logic [LEN_W-1:0] clamp_len(logic [SEQ_W-1:0] value);
    return (value > SEQ_W'(unsigned'(SLOT_BYTES))) ? LEN_W'(SLOT_BYTES) : value[LEN_W-1:0];
  endfunction

  // ===========================================================================
  // Receive sequence space and slot tables
  // ===========================================================================

  tmb_rx_mirror_t [ SESSIONS-1:0]                rx_table;
  tmb_rx_mirror_t                                h1_rx;
  tmb_rx_mirror_t                                ctl_rx;
  logic           [ SESSIONS-1:0]                h1_line_q;
  logic           [ SESSIONS-1:0]                ctl_line_q;
  logic           [    SLOTS-1:0]                slot_valid_q;
  logic           [    SLOTS-1:0]                slot_copy_q;
  logic           [    SLOTS-1:0]                slot_drain_q;
  tmb_slot_t                                     slot_q       [SLOTS];

  // rcv_nxt and fin_rcvd are written only through the write-back lanes, so
  // every copy fed from the lanes equals this table.
  logic           [RXM_LANES-1:0][SESSION_W-1:0] lane_session;
  tmb_rx_mirror_t [RXM_LANES-1:0]                lane_rec;

  always_comb begin
    for (int l = 0; l < RXM_LANES; l++) begin
      lane_session[l] = rxm_wr[l].session;
      lane_rec[l]     = rxm_wr[l].rec;
    end
  end

  // Read port 0 serves H1 and read port 1 the control change in its apply
  // cycle. Both are addressed by decoded lines registered one cycle ahead,
  // so no input port reaches the AND-OR trees of the table. The APB read
  // (peek) returns the entry as it stood in the cycle of the address,
  // without the write of that cycle, as the connection mirror's read port
  // does, so one register read sees both tables at one cycle.
  logic           [1:0][SESSIONS-1:0] rd_line;
  tmb_rx_mirror_t [1:0]               rd_data;

  assign rd_line = {ctl_line_q, h1_line_q};
  assign h1_rx   = rd_data[0];
  assign ctl_rx  = rd_data[1];

  tmb_tcp_rx_table #(
      .T    (tmb_rx_mirror_t),
      .LANES(RXM_LANES),
      .READS(2)
  ) u_rx_table (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_valid    (rxm_wr_valid),
      .wr_session  (lane_session),
      .wr_data     (lane_rec),
      .entries     (rx_table),
      .rd_line     (rd_line),
      .rd_data     (rd_data),
      .peek_session(rxm_rd_session),
      .peek_data   (rxm_rd)
  );

  // ===========================================================================
  // Control change register
  // ===========================================================================

  // rx_ctl is applied in the cycle after it arrives, so no path runs from it
  // to an output. ctl_rx reads the table entry of its session in the apply
  // cycle, which the lane 1 record of a CLOSE keeps.
  logic        ctl_valid_q;
  tmb_rx_ctl_t ctl_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_valid_q <= 1'b0;
      ctl_q       <= '0;
      ctl_line_q  <= '0;
    end else begin
      ctl_valid_q <= rx_ctl_valid;
      ctl_q       <= rx_ctl;
      ctl_line_q  <= session_lines(rx_ctl.session);
    end
  end

  // ===========================================================================
  // Event issue
  // ===========================================================================

  localparam int BOUND = 1 + REMOVE_DEPTH;

  logic                                                  busy_q;
  logic         [                    3:0]                stage_q;
  logic                                                  main_full_q;
  logic                                                  issue_desc;
  logic                                                  reissue;
  logic                                                  reissue1_q;
  logic                                                  reissue2_q;
  logic                                                  reissue3_q;
  logic                                                  stop;
  logic                                                  commit;
  logic                                                  aside1;
  logic                                                  h1_go;
  logic                                                  held_full_q;
  tmb_seg_t                                              held_q;
  logic         [       REMOVE_DEPTH-1:0]                rem_valid_q;
  tmb_seg_t                                              rem_q            [REMOVE_DEPTH];
  logic         [              BOUND-1:0]                bound_valid;
  logic         [              BOUND-1:0][SESSION_W-1:0] bound_session;
  logic                                                  aside_match;
  logic                                                  aside_full;
  logic                                                  aside_ready;
  logic                                                  aside_ready_held;
  logic                                                  aside_ready_q;
  logic                                                  via_ready;
  logic                                                  ready_next;
  logic         [$clog2(ASIDE_DEPTH)-1:0]                aside_last;
  logic         [$clog2(ASIDE_DEPTH)-1:0]                aside_last_held;
  logic         [                    2:0]                last_next;
  logic         [                    3:0]                ahead_q;
  logic                                                  held_xfer;
  logic                                                  put_ready;
  tmb_rx_desc_t                                          aside_desc;
  logic         [              ORD_W-1:0]                aside_ord;
  logic         [              ORD_W-1:0]                ord_q;

  // rxd_ready comes from flops only. A descriptor is taken after the segment
  // event before it has left, which costs one cycle when the event leaves at
  // once, and keeps every input of the unit away from its outputs. run_q is
  // low in reset and rises on the first edge after it, so no descriptor is
  // taken in reset and rst_n reaches only the asynchronous flop inputs.
  logic                                                  run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) run_q <= 1'b0;
    else run_q <= 1'b1;
  end

  // A descriptor on rxd goes ahead of the set-aside descriptors that may go
  // on, until one of those would have more than seven descriptors ahead of
  // it. ahead_q holds the largest such count reached since none was ready:
  // the entries older than a ready one when it became ready, plus each
  // descriptor taken from rxd and each stop since. Taking a set-aside descriptor again passes only older
  // entries, which the count already holds. rxd_ready stays a function of
  // flops, so it sees ready set-aside descriptors from aside_ready_q, which
  // counts the held event's transfer ahead. In the cycle of that transfer a
  // set-aside descriptor of its session is taken when rxd gives none.
  assign via_ready = aside_ready_q && aside_ready;
  assign rxd_ready  = run_q && !busy_q && !main_full_q && !aside_full &&
                      (!aside_ready_q || ahead_q < 4'd7);
  assign issue_desc = rxd_ready && rxd_valid;
  assign reissue    = run_q && !busy_q && !main_full_q && !issue_desc &&
                      (via_ready || (held_xfer && aside_ready_held));
  assign ready_next = held_xfer ? (aside_ready_held || put_ready) : aside_ready;
  assign last_next = held_xfer ? aside_last_held : aside_last;

  // Ordinals of descriptors with payload, so ingress frees keep their order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ord_q         <= '0;
      aside_ready_q <= 1'b0;
      ahead_q       <= '0;
    end else begin
      aside_ready_q <= ready_next;
      if (!ready_next) ahead_q <= '0;
      else if (ahead_q > {1'b0, last_next}) ahead_q <= ahead_q + 4'(issue_desc) + 4'(stop);
      else ahead_q <= {1'b0, last_next} + 4'(issue_desc) + 4'(stop);
      if (issue_desc && rxd.payload_len != '0) ord_q <= ord_q + 1'b1;
    end
  end

  // ===========================================================================
  // Sessions bound to a removal
  // ===========================================================================

  // A session is bound while its event waits for or follows a removal of its
  // stored segments. Its later descriptors are set aside in H1, and so is
  // one of a session that already has a descriptor set aside.
  logic [REMOVE_DEPTH-1:0][SESSION_W-1:0] rem_session;

  always_comb begin
    bound_valid[0]   = held_full_q;
    bound_session[0] = held_q.session;
    for (int k = 0; k < REMOVE_DEPTH; k++) begin
      rem_session[k]     = rem_q[k].session;
      bound_valid[k+1]   = rem_valid_q[k];
      bound_session[k+1] = rem_q[k].session;
    end
  end

  function automatic logic is_bound(logic [SESSION_W-1:0] session, logic [BOUND-1:0] valid,
                                    logic [BOUND-1:0][SESSION_W-1:0] sessions);
    logic hit;
    hit = 1'b0;
    for (int b = 0; b < BOUND; b++) begin
      if (valid[b] && sessions[b] == session) hit = 1'b1;
    end
    return hit;
  endfunction

  // ===========================================================================
  // H1: table reads
  // ===========================================================================

  tmb_rx_desc_t                   d1_q;
  logic           [SESSION_W-1:0] s1_q;
  logic           [    ORD_W-1:0] ord1_q;
  tmb_tcp_state_e                 state1_q;
  logic                           kill_q;
  tmb_rx_desc_t                   take_desc;

  // The H1 registers load in every idle cycle, so rxd_valid stays out of
  // their enables. They matter only in H1, and an idle cycle before H1 is
  // the issue cycle.
  assign take_desc = issue_desc ? rxd : aside_desc;

  always_ff @(posedge clk) begin
    if (!busy_q) begin
      d1_q     <= take_desc;
      s1_q     <= take_desc.session;
      ord1_q   <= issue_desc ? ord_q : aside_ord;
      // Both reads ahead of the late select
      state1_q <= issue_desc ? sess_state[rxd.session] : sess_state[aside_desc.session];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h1_line_q  <= '0;
      reissue1_q <= 1'b0;
      reissue2_q <= 1'b0;
      reissue3_q <= 1'b0;
    end else begin
      if (!busy_q) begin
        h1_line_q  <= session_lines(take_desc.session);
        reissue1_q <= reissue;
      end
      reissue2_q <= h1_go && reissue1_q;
      reissue3_q <= stage_q[1] && reissue2_q && !stop;
    end
  end

  // A descriptor of another session that reaches rxd while a set-aside
  // descriptor taken again is in H1 to H3 stops it, and the set-aside
  // descriptor stays where it was. The stop and the take of the rxd
  // descriptor both count in ahead_q, so the stop needs room for two, and
  // a full buffer, which holds rxd_ready low, allows none.
  assign stop = rxd_valid && rxd.session != s1_q && ahead_q < 4'd6 && !aside_full &&
                ((stage_q[0] && reissue1_q) || (stage_q[1] && reissue2_q) ||
                 (stage_q[2] && reissue3_q));
  assign commit = stage_q[2] && reissue3_q && !stop;

  // A descriptor of a bound session leaves H1 for the set-aside buffer. One
  // taken from that buffer is the oldest of its session and goes on.
  assign aside1 = stage_q[0] && !reissue1_q && (aside_match || is_bound(
      s1_q, bound_valid, bound_session
  ));
  assign h1_go = stage_q[0] && !aside1 && !stop;

  // A descriptor set aside in the cycle its session's held event leaves is
  // ready from the next cycle, unless a queued removal binds it too.
  assign put_ready = aside1 && held_xfer && !is_bound(
      s1_q, bound_valid & ~BOUND'(1), bound_session
  );

  tmb_tcp_rx_aside #(
      .QUEUED(REMOVE_DEPTH)
  ) u_aside (
      .clk           (clk),
      .rst_n         (rst_n),
      .put           (aside1),
      .put_desc      (d1_q),
      .put_ord       (ord1_q),
      .take          (reissue),
      .take_held     (!via_ready),
      .commit        (commit),
      .stop          (stop),
      .held_valid    (held_full_q),
      .held_session  (held_q.session),
      .queued_valid  (rem_valid_q),
      .queued_session(rem_session),
      .query_session (s1_q),
      .query_match   (aside_match),
      .full          (aside_full),
      .count         (rxd_aside),
      .ready         (aside_ready),
      .ready_held    (aside_ready_held),
      .last          (aside_last),
      .last_held     (aside_last_held),
      .take_desc     (aside_desc),
      .take_ord      (aside_ord)
  );

  logic [SEQ_W-1:0] win;
  logic [      4:0] shift;

  assign shift = (wscale > 4'd14) ? 5'd14 : {1'b0, wscale};
  assign win   = {16'd0, rcv_window} << shift;

  tmb_rx_desc_t                   d2_q;
  logic           [SESSION_W-1:0] s2_q;
  logic           [    SEQ_W-1:0] rcv2_q;
  logic                           fin_rcvd2_q;
  tmb_tcp_state_e                 state2_q;
  logic           [    SEQ_W-1:0] win2_q;
  logic           [    SEQ_W-1:0] off2_q;
  logic           [    ORD_W-1:0] ord2_q;

  // The H2 registers also load in a stop, which arrives late from rxd_valid,
  // because the stop leaves H2 empty
  always_ff @(posedge clk) begin
    if (stage_q[0] && !aside1) begin
      d2_q        <= d1_q;
      ord2_q      <= ord1_q;
      s2_q        <= s1_q;
      rcv2_q      <= h1_rx.rcv_nxt;
      fin_rcvd2_q <= h1_rx.fin_rcvd;
      state2_q    <= state1_q;
      win2_q      <= win;
      off2_q      <= d1_q.seq - h1_rx.rcv_nxt;
    end
  end

  // ===========================================================================
  // H2: acceptability arithmetic and slot distances
  // ===========================================================================

  logic             fin2;
  logic [LEN_W-1:0] seg_len2;
  logic [SEQ_W-1:0] last_off2;
  logic             in_off2;
  logic             in_last2;
  logic             acceptable2;
  logic [LEN_W-1:0] trim2;

  assign fin2      = d2_q.flags[TCP_FIN];
  assign seg_len2  = LEN_W'(d2_q.payload_len) + LEN_W'(fin2);
  assign last_off2 = off2_q + SEQ_W'(seg_len2) - 1'b1;
  assign in_off2   = off2_q < win2_q;
  assign in_last2  = last_off2 < win2_q;
  assign trim2     = ~off2_q[LEN_W-1:0] + 1'b1;

  always_comb begin
    if (seg_len2 == '0) acceptable2 = (win2_q == '0) ? (off2_q == '0) : in_off2;
    else acceptable2 = (win2_q != '0) && (in_off2 || in_last2);
  end

  tmb_rx_desc_t                   d3_q;
  logic           [SESSION_W-1:0] s3_q;
  logic           [    SEQ_W-1:0] rcv3_q;
  logic                           fin_rcvd3_q;
  tmb_tcp_state_e                 state3_q;
  logic                           acceptable3_q;
  logic                           ahead3_q;
  logic           [    SEQ_W-1:0] off3_q;
  logic           [    LEN_W-1:0] trim3_q;
  logic           [    LEN_W-1:0] avail3_q;
  logic           [    LEN_W-1:0] room3_q;
  logic           [    LEN_W-1:0] win3_q;
  logic                           win_over3_q;
  logic           [    SEQ_W-1:0] rel_start3_q  [SLOTS];
  logic           [    SEQ_W-1:0] rel_end3_q    [SLOTS];
  logic           [    SLOTS-1:0] mine3_q;
  logic           [    ORD_W-1:0] ord3_q;

  always_ff @(posedge clk) begin
    if (stage_q[1]) begin
      d3_q          <= d2_q;
      ord3_q        <= ord2_q;
      s3_q          <= s2_q;
      rcv3_q        <= rcv2_q;
      fin_rcvd3_q   <= fin_rcvd2_q;
      state3_q      <= state2_q;
      acceptable3_q <= acceptable2;
      ahead3_q      <= !off2_q[SEQ_W-1] && (off2_q != '0);
      off3_q        <= off2_q;
      trim3_q       <= off2_q[SEQ_W-1] ? trim2 : '0;
      avail3_q      <= LEN_W'(d2_q.payload_len) - (off2_q[SEQ_W-1] ? trim2 : '0);
      room3_q       <= clamp_len(win2_q - off2_q);
      win3_q        <= clamp_len(win2_q);
      win_over3_q   <= (win2_q > SEQ_W'(unsigned'(SLOT_BYTES)));
      for (int k = 0; k < SLOTS; k++) begin
        rel_start3_q[k] <= slot_q[k].seq - rcv2_q;
        rel_end3_q[k]   <= slot_q[k].seq_end - rcv2_q;
        mine3_q[k]      <= slot_valid_q[k] && (slot_q[k].session == s2_q);
      end
    end
  end

  // ===========================================================================
  // H3: segment decision
  // ===========================================================================

  tmb_rx_decide_t             dec3;
  logic           [SLOTS-1:0] connect3;
  logic           [SLOTS-1:0] slot_free3;
  logic           [LEN_W-1:0] store_len3;

  tmb_tcp_rx_decide u_decide (
      .desc      (d3_q),
      .session   (s3_q),
      .rcv_nxt   (rcv3_q),
      .fin_rcvd  (fin_rcvd3_q),
      .state     (state3_q),
      .acceptable(acceptable3_q),
      .ahead     (ahead3_q),
      .off       (off3_q),
      .trim      (trim3_q),
      .avail     (avail3_q),
      .room      (room3_q),
      .win       (win3_q),
      .win_over  (win_over3_q),
      .rel_start (rel_start3_q),
      .rel_end   (rel_end3_q),
      .mine      (mine3_q),
      .slot_valid(slot_valid_q),
      .slot_copy (slot_copy_q),
      .slot_drain(slot_drain_q),
      .dec       (dec3),
      .connect   (connect3),
      .slot_free (slot_free3),
      .store_len (store_len3)
  );

  // ===========================================================================
  // H4: write-back
  // ===========================================================================

  tmb_rx_desc_t                   d4_q;
  logic           [SESSION_W-1:0] s4_q;
  tmb_rx_decide_t                 dec4_q;
  logic           [    SEQ_W-1:0] alloc_end4_q;
  logic           [    ORD_W-1:0] ord4_q;
  logic                           kill4;

  always_ff @(posedge clk) begin
    if (stage_q[2]) begin
      d4_q         <= d3_q;
      ord4_q       <= ord3_q;
      s4_q         <= s3_q;
      dec4_q       <= dec3;
      alloc_end4_q <= d3_q.seq + SEQ_W'(store_len3);
    end
  end

  // A control change for the session in flight wins over its write-back.
  assign kill4 = kill_q || (ctl_valid_q && ctl_q.session == s4_q);

  // ===========================================================================
  // Drain sequencer
  // ===========================================================================

  logic                           main_wait_q;
  logic        [       SEQ_W-1:0] main_rcv_q;
  tmb_seg_t                       main_q;
  logic                           hand_off;
  logic                           main_ctl;
  logic                           rem_push;
  logic                           rem_pop;
  logic                           rem_start;
  logic                           rem_ctl;
  logic        [       SEQ_W-1:0] rem_rcv_q     [REMOVE_DEPTH];
  logic        [REMOVE_DEPTH-1:0] rem_stop_q;
  logic        [    REMOVE_W-1:0] rem_head_q;
  logic        [    REMOVE_W-1:0] rem_tail_q;
  logic                           rem_empty;
  logic                           rem_full;
  logic                           drain_start;
  logic        [   SESSION_W-1:0] start_session;
  logic        [       SEQ_W-1:0] start_rcv_nxt;
  logic                           main_valid;
  logic                           held_valid;
  logic                           sel_main;
  logic                           lock_q;
  logic                           drain_run;
  logic        [   SESSION_W-1:0] drain_session;
  logic                           step_valid;
  logic                           step_drain;
  logic        [      SLOT_W-1:0] step_slot;
  logic        [       SEQ_W-1:0] step_rcv_nxt;
  tmb_mv_cmd_t                    step_cmd;

  // The event of a hole fill moves on in the cycle after H4: to the held
  // register when that and the removal queue are empty, else to the queue,
  // so the next descriptor is taken as after any other event. A control
  // change of its session in that cycle cancels the removal instead.
  assign rem_empty   = !(|rem_valid_q);
  assign rem_full    = &rem_valid_q;
  assign main_ctl    = ctl_valid_q && ctl_q.session == main_q.session;
  assign hand_off    = main_full_q && main_wait_q && !main_ctl && !held_full_q && rem_empty;
  assign rem_push    = main_full_q && main_wait_q && !main_ctl && !hand_off && !rem_full;

  // The queue head takes the held register once its event has left. A head
  // whose session met a control change starts no drain and is sent as is.
  assign rem_pop     = !rem_empty && !held_full_q;
  assign rem_ctl     = ctl_valid_q && ctl_q.session == rem_q[rem_head_q].session;
  assign rem_start   = rem_pop && !rem_stop_q[rem_head_q] && !rem_ctl;
  assign drain_start = hand_off || rem_start;

  always_comb begin
    start_session = main_q.session;
    start_rcv_nxt = main_rcv_q;
    if (rem_pop) begin
      start_session = rem_q[rem_head_q].session;
      start_rcv_nxt = rem_rcv_q[rem_head_q];
    end
  end

  tmb_tcp_rx_drain u_drain (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (drain_start),
      .start_session(start_session),
      .start_rcv_nxt(start_rcv_nxt),
      .ctl_valid    (ctl_valid_q),
      .ctl_session  (ctl_q.session),
      .step_wait    (stage_q[3]),
      .slot_valid   (slot_valid_q),
      .slot         (slot_q),
      .run          (drain_run),
      .session      (drain_session),
      .step_valid   (step_valid),
      .step_drain   (step_drain),
      .step_slot    (step_slot),
      .step_rcv_nxt (step_rcv_nxt),
      .step_cmd     (step_cmd)
  );

  // ===========================================================================
  // H4: write-back
  // ===========================================================================

  // H4 and the drain step share the mover queue and never push together. A
  // killed segment still releases its ingress words.
  always_comb begin
    mv_cmd     = dec4_q.mv;
    mv_cmd.ord = ord4_q;
    mv_push    = stage_q[3] && dec4_q.cmd;
    if (!stage_q[3]) begin
      mv_cmd  = step_cmd;
      mv_push = step_drain;
    end else if (kill4) begin
      mv_cmd.op = MV_FREE;
      mv_push   = mv_cmd.free_words != '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q       <= 1'b0;
      stage_q      <= '0;
      main_full_q  <= 1'b0;
      main_wait_q  <= 1'b0;
      held_full_q  <= 1'b0;
      rem_valid_q  <= '0;
      rem_stop_q   <= '0;
      rem_head_q   <= '0;
      rem_tail_q   <= '0;
      kill_q       <= 1'b0;
      slot_valid_q <= '0;
      slot_copy_q  <= '0;
      slot_drain_q <= '0;
      stat_out     <= '0;
    end else begin
      stage_q <= {stage_q[2] && !stop, stage_q[1] && !stop, h1_go, issue_desc || reissue};
      if (issue_desc || reissue) begin
        busy_q <= 1'b1;
        kill_q <= 1'b0;
      end else if (aside1 || stop) begin
        busy_q <= 1'b0;
      end else if (ctl_valid_q && busy_q && ctl_q.session == s1_q) begin
        kill_q <= 1'b1;
      end

      // Segment events
      if (seg_valid && seg_ready) begin
        if (sel_main) main_full_q <= 1'b0;
        else held_full_q <= 1'b0;
      end
      if (hand_off || rem_pop) held_full_q <= 1'b1;
      if (hand_off || rem_push) begin
        main_full_q <= 1'b0;
        main_wait_q <= 1'b0;
      end else if (main_ctl) begin
        main_wait_q <= 1'b0;
      end

      // Removal queue
      if (rem_pop) begin
        rem_valid_q[rem_head_q] <= 1'b0;
        rem_head_q              <= rem_head_q + 1'b1;
      end
      if (rem_push) begin
        rem_valid_q[rem_tail_q] <= 1'b1;
        rem_stop_q[rem_tail_q]  <= 1'b0;
        rem_tail_q              <= rem_tail_q + 1'b1;
      end
      if (ctl_valid_q) begin
        for (int k = 0; k < REMOVE_DEPTH; k++) begin
          if (rem_valid_q[k] && rem_q[k].session == ctl_q.session) rem_stop_q[k] <= 1'b1;
        end
      end

      // Mover completions
      if (copy_done_valid) slot_copy_q[copy_done_slot] <= 1'b0;
      if (drain_done_valid) slot_drain_q[drain_done_slot] <= 1'b0;

      // Drain steps
      if (step_valid) slot_valid_q[step_slot] <= 1'b0;
      if (step_drain) slot_drain_q[step_slot] <= 1'b1;

      // Write-back
      stat_out <= '0;
      if (stage_q[3]) begin
        busy_q                       <= 1'b0;
        main_full_q                  <= 1'b1;
        main_wait_q                  <= dec4_q.hand_off && !kill4;
        stat_out[ST_RX_SEGMENTS]     <= 1'b1;
        stat_out[ST_RX_UNACCEPTABLE] <= dec4_q.unacceptable;
        stat_out[ST_RX_OUT_OF_ORDER] <= dec4_q.out_of_order && !kill4;
        stat_out[ST_RX_REORDER_DROP] <= dec4_q.reorder_drop;
        stat_out[ST_RX_PAYLOAD_DROP] <= dec4_q.payload_drop;
        if (!kill4) begin
          if (dec4_q.alloc) begin
            slot_valid_q[dec4_q.slot] <= 1'b1;
            slot_copy_q[dec4_q.slot]  <= 1'b1;
          end
          for (int k = 0; k < SLOTS; k++) begin
            if (dec4_q.discard[k]) slot_valid_q[k] <= 1'b0;
          end
        end
      end

      // Control changes from the connection state machine
      if (ctl_valid_q) begin
        for (int k = 0; k < SLOTS; k++) begin
          if (slot_valid_q[k] && slot_q[k].session == ctl_q.session) slot_valid_q[k] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_q[3] && !kill4 && dec4_q.alloc) begin
      slot_q[dec4_q.slot] <= '{
          session: s4_q,
          seq: d4_q.seq,
          seq_end: alloc_end4_q,
          offset: d4_q.payload_ptr[4:0]
      };
    end
  end

  // ===========================================================================
  // Receive sequence space write-back
  // ===========================================================================

  // Lane 0 carries the header stage's write-back, or else the drain step,
  // and lane 1 the registered control change, which wins. The header stage's
  // record keeps the rcv_nxt and fin_rcvd read in H1, which no other write
  // can have changed unless the event was killed. fin_rcvd is clear while a
  // drain runs, since a segment that takes the FIN starts none.
  always_comb begin
    if (stage_q[3]) begin
      rxm_wr_valid[0] = !kill4 && (dec4_q.advance || dec4_q.fin_take);
      rxm_wr[0].session = s4_q;
      rxm_wr[0].rec.rcv_nxt = dec4_q.rcv_nxt;
      rxm_wr[0].rec.fin_rcvd = dec4_q.fin_rcvd;
    end else begin
      rxm_wr_valid[0] = step_drain;
      rxm_wr[0].session = drain_session;
      rxm_wr[0].rec.rcv_nxt = step_rcv_nxt;
      rxm_wr[0].rec.fin_rcvd = 1'b0;
    end

    rxm_wr_valid[1] = ctl_valid_q;
    rxm_wr[1].session = ctl_q.session;
    rxm_wr[1].rec.rcv_nxt = (ctl_q.op == RXCTL_OPEN) ? ctl_q.rcv_nxt : ctl_rx.rcv_nxt;
    rxm_wr[1].rec.fin_rcvd = 1'b0;
  end

  // ===========================================================================
  // Segment events
  // ===========================================================================


  // The event register goes first, so no segment waits for a drain of
  // another session. A held event that was offered and stalled stays on
  // seg until it is taken (lock).
  assign main_valid = main_full_q && !main_wait_q;
  assign held_valid = held_full_q && !drain_run;
  assign sel_main   = main_valid && !lock_q;
  assign seg_valid  = main_valid || held_valid;
  assign seg        = sel_main ? main_q : held_q;
  assign held_xfer  = held_valid && !sel_main && seg_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lock_q <= 1'b0;
    else lock_q <= held_valid && !sel_main && !seg_ready;
  end

  always_ff @(posedge clk) begin
    if (stage_q[3]) begin
      main_q.session     <= d4_q.session;
      main_q.accepted    <= dec4_q.accepted;
      main_q.fin_take    <= dec4_q.fin_take && !kill4;
      main_q.seq         <= d4_q.seq;
      main_q.ack         <= d4_q.ack;
      main_q.flags       <= d4_q.flags;
      main_q.window      <= d4_q.window;
      main_q.opts        <= d4_q.opts;
      main_q.payload_len <= d4_q.payload_len;
      main_q.ack_req     <= dec4_q.ack_req;
      main_rcv_q         <= dec4_q.rcv_nxt;
    end
    if (hand_off) held_q <= main_q;
    else if (rem_pop) held_q <= rem_q[rem_head_q];
    if (rem_push) begin
      rem_q[rem_tail_q]     <= main_q;
      rem_rcv_q[rem_tail_q] <= main_rcv_q;
    end
  end
  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_seg_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      seg_valid && !seg_ready |=> seg_valid && $stable(
      seg
  ))
  else $error("tmb_tcp_rx_hdr: segment event changed while stalled");

  a_mover_room :
  assert property (@(posedge clk) disable iff (!rst_n) mv_push |-> !mv_full)
  else $error("tmb_tcp_rx_hdr: mover queue overflow");

  a_rcv_nxt_advances :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_q[3] && !kill4 && dec4_q.advance |->
      $signed(
      dec4_q.rcv_nxt - rx_table[s4_q].rcv_nxt
  ) > 0)
  else $error("tmb_tcp_rx_hdr: rcv_nxt moved backwards");

  a_lane1_is_next_entry :
  assert property (@(posedge clk) disable iff (!rst_n) rxm_wr_valid[1] |=> rx_table[$past(
      rxm_wr[1].session
  )] == $past(
      rxm_wr[1].rec
  ))
  else $error("tmb_tcp_rx_hdr: lane 1 record differs from the next entry");

  a_lane0_is_next_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxm_wr_valid[0] && !(rxm_wr_valid[1] && rxm_wr[1].session == rxm_wr[0].session) |=>
      rx_table[$past(
      rxm_wr[0].session
  )] == $past(
      rxm_wr[0].rec
  ))
  else $error("tmb_tcp_rx_hdr: lane 0 record differs from the next entry");

  a_ctl_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_valid_q |-> ctl_rx == rx_table[ctl_q.session])
  else $error("tmb_tcp_rx_hdr: control read differs from the table");

  a_h1_line :
  assert property (@(posedge clk) disable iff (!rst_n) stage_q[0] |-> h1_line_q == session_lines(
      s1_q
  ))
  else $error("tmb_tcp_rx_hdr: H1 lines differ from the session in H1");

  a_ctl_line :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_valid_q |-> ctl_line_q == session_lines(
      ctl_q.session
  ))
  else $error("tmb_tcp_rx_hdr: control lines differ from the control session");

  a_h1_read :
  assert property (@(posedge clk) disable iff (!rst_n) stage_q[0] |-> h1_rx == rx_table[s1_q])
  else $error("tmb_tcp_rx_hdr: H1 read differs from the table");

  a_carried_rcv_nxt :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_q[3] && !kill4 && !dec4_q.advance |-> dec4_q.rcv_nxt == rx_table[s4_q].rcv_nxt)
  else $error("tmb_tcp_rx_hdr: rcv_nxt changed under an event in flight");

  a_carried_fin :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_q[3] && !kill4 && !dec4_q.fin_take |-> dec4_q.fin_rcvd == rx_table[s4_q].fin_rcvd)
  else $error("tmb_tcp_rx_hdr: fin_rcvd changed under an event in flight");

  a_lanes_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n)
      &rxm_wr_valid |-> rxm_wr[0].session != rxm_wr[1].session)
  else $error("tmb_tcp_rx_hdr: both write-back lanes on one session");

  a_no_stale_slot :
  assert property (@(posedge clk) disable iff (!rst_n) stage_q[2] && !kill_q |-> !(|connect3))
  else $error("tmb_tcp_rx_hdr: a slot at or below rcv_nxt was left undrained");

  a_slot_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_q[3] && !kill4 && dec4_q.alloc |-> slot_free3[dec4_q.slot])
  else $error("tmb_tcp_rx_hdr: slot allocated while in use");

  a_slot_in_region :
  assert property (@(posedge clk) disable iff (!rst_n)
      mv_push && mv_cmd.op == MV_COPY |-> int'(mv_cmd.addr[4:0]) + int'(mv_cmd.len) <= SLOT_BYTES)
  else $error("tmb_tcp_rx_hdr: copy beyond its slot");

  a_one_event :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(stage_q))
  else $error("tmb_tcp_rx_hdr: two events in the header stage");

  a_step_beside_h4 :
  assert property (@(posedge clk) disable iff (!rst_n) step_valid |-> !stage_q[3])
  else $error("tmb_tcp_rx_hdr: drain step in the cycle of a write-back");

  a_bound_apart :
  assert property (@(posedge clk) disable iff (!rst_n) stage_q[1] |-> !is_bound(
      s2_q, bound_valid, bound_session
  ))
  else $error("tmb_tcp_rx_hdr: descriptor of a bound session passed H1");

  a_reissue_free :
  assert property (@(posedge clk) disable iff (!rst_n) stage_q[0] && reissue1_q |-> !is_bound(
      s1_q, bound_valid, bound_session
  ))
  else $error("tmb_tcp_rx_hdr: set-aside descriptor taken while its session is bound");

  a_ahead_limit :
  assert property (@(posedge clk) disable iff (!rst_n) ahead_q <= 4'd7)
  else $error("tmb_tcp_rx_hdr: a ready set-aside descriptor has more than seven ahead");

  a_stop_apart :
  assert property (@(posedge clk) disable iff (!rst_n) stop |-> !aside1 && !issue_desc && !reissue)
  else $error("tmb_tcp_rx_hdr: stop beside a take or a set-aside");

  a_one_take :
  assert property (@(posedge clk) disable iff (!rst_n) !(issue_desc && reissue))
  else $error("tmb_tcp_rx_hdr: rxd and the set-aside buffer taken together");

  a_remove_room :
  assert property (@(posedge clk) disable iff (!rst_n) rem_push |-> !rem_full || rem_pop)
  else $error("tmb_tcp_rx_hdr: removal queue overflow");

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) drain_start |-> !drain_run)
  else $error("tmb_tcp_rx_hdr: removal started while another runs");

  a_hand_off_idle :
  assert property (@(posedge clk) disable iff (!rst_n) hand_off |-> !busy_q && !drain_run)
  else $error("tmb_tcp_rx_hdr: hand-off with a descriptor in flight");

  a_drain_without_fin :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_run |-> !rx_table[drain_session].fin_rcvd)
  else $error("tmb_tcp_rx_hdr: drain of a session whose FIN was taken");

  a_held_session :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_run |-> held_full_q && held_q.session == drain_session)
  else $error("tmb_tcp_rx_hdr: drain without its held event");

  a_step_advances :
  assert property (@(posedge clk) disable iff (!rst_n) step_drain |-> $signed(
      step_rcv_nxt - rx_table[drain_session].rcv_nxt
  ) > 0)
  else $error("tmb_tcp_rx_hdr: drain step moved rcv_nxt backwards");

  a_main_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) main_full_q |-> !busy_q)
  else $error("tmb_tcp_rx_hdr: event register full with a descriptor in flight");
`endif

endmodule
