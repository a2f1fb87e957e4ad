// =============================================================================
// tmb_tcp_retx_req.sv : retransmit request register and pending sessions
// =============================================================================

module tmb_tcp_retx_req
  import tmb_pkg::*;
  import tmb_tcp_pkg::*;
#(
    parameter type REQ_T = tmb_retx_req_t
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // Mirror writes, of which the copy keeps five fields
    input  logic                           mirror_wr_valid,
    // verilator lint_off UNUSEDSIGNAL
    input  tmb_mirror_wr_t                 mirror_wr,
    // verilator lint_on UNUSEDSIGNAL
    // Fast retransmit from stage A
    input  logic                           fast_valid,
    input  REQ_T                           fast_req,
    // Write-back: partial ACK and timeout requests, new range ends of
    // timeout recovery, and restarts of the retransmit point
    input  logic                           wb_retx,
    input  logic                           wb_range,
    input  logic                           wb_restart,
    input  logic           [SESSION_W-1:0] wb_session,
    input  logic           [    SEQ_W-1:0] wb_snd_una,
    input  logic           [         31:0] wb_cwnd,
    input  logic           [         31:0] wb_snd_wnd,
    input  logic           [    SEQ_W-1:0] wb_recover,
    // Request channel
    output logic                           retx_req_valid,
    input  logic                           retx_req_ready,
    output REQ_T                           retx_req
);

  // ===========================================================================
  // Mirror copy
  // ===========================================================================

  typedef struct packed {
    tmb_tcp_state_e   state;
    logic [SEQ_W-1:0] snd_una;
    logic [SEQ_W-1:0] snd_max;
    logic [15:0]      piece;
  } retx_view_t;

  // Writes reach the copy one cycle late, so a pick reads the entry as it
  // stood in the pick cycle, without the write-back of that cycle.
  logic       [  SESSION_W:0] retx_pick;
  logic                       view_wr_valid_q;
  logic       [SESSION_W-1:0] view_wr_session_q;
  retx_view_t                 view_wr_q;
  logic                       view_rd_valid;
  retx_view_t                 view_rd;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      view_wr_valid_q   <= 1'b0;
      view_wr_session_q <= '0;
      view_wr_q         <= '0;
    end else begin
      view_wr_valid_q <= mirror_wr_valid;
      if (mirror_wr_valid) begin
        view_wr_session_q <= mirror_wr.session;
        view_wr_q.state   <= mirror_wr.rec.state;
        view_wr_q.snd_una <= mirror_wr.rec.snd_una;
        view_wr_q.snd_max <= mirror_wr.rec.snd_max;
        view_wr_q.piece   <= retx_piece(mirror_wr.rec.peer_mss, mirror_wr.rec.ts_ok);
      end
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  logic view_ready;
  // verilator lint_on UNUSEDSIGNAL

  tmb_sess_ram #(
      .T(retx_view_t)
  ) u_view (
      .clk       (clk),
      .rst_n     (rst_n),
      .ready     (view_ready),
      .wr_valid  (view_wr_valid_q),
      .wr_session(view_wr_session_q),
      .wr_data   (view_wr_q),
      .rd_valid  (view_rd_valid),
      .rd_session(retx_pick[SESSION_W-1:0]),
      .rd_data   (view_rd)
  );

  // ===========================================================================
  // Timeout recovery ranges
  // ===========================================================================

  // Each session keeps its retransmit point and the end of its range. The
  // end of a write-back is min(snd_una + min(cwnd, snd_wnd), recover). Both
  // sums and the window compare are formed in parallel in the write-back
  // cycle, and the compare with recover follows in the next.
  logic [ SESSIONS-1:0][SEQ_W-1:0] point_q;
  logic [ SESSIONS-1:0][SEQ_W-1:0] range_end_q;
  logic                            range_valid_q;
  logic [SESSION_W-1:0]            range_session_q;
  logic [    SEQ_W-1:0]            range_sum_q;
  logic [    SEQ_W-1:0]            range_recover_q;
  logic [    SEQ_W-1:0]            range_end;
  logic                            restart_q;
  logic [SESSION_W-1:0]            restart_session_q;
  logic                            fast_q;
  logic [SESSION_W-1:0]            fast_session_q;

  assign range_end = seq_lt(range_sum_q, range_recover_q) ? range_sum_q : range_recover_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_valid_q     <= 1'b0;
      range_session_q   <= '0;
      range_sum_q       <= '0;
      range_recover_q   <= '0;
      restart_q         <= 1'b0;
      restart_session_q <= '0;
      fast_q            <= 1'b0;
      fast_session_q    <= '0;
    end else begin
      range_valid_q <= wb_range;
      if (wb_range) begin
        range_session_q <= wb_session;
        range_sum_q     <= (wb_cwnd < wb_snd_wnd) ? wb_snd_una + wb_cwnd : wb_snd_una + wb_snd_wnd;
        range_recover_q <= wb_recover;
      end
      restart_q         <= wb_restart;
      restart_session_q <= wb_session;
      fast_q            <= fast_valid;
      if (fast_valid) fast_session_q <= fast_req.session;
    end
  end

  // ===========================================================================
  // Request register
  // ===========================================================================

  // The fast request loads the register straight from stage A. Any other
  // request, or a fast one that finds the register full, sets a pending bit
  // and is formed again from the mirror two cycles after its pick. A picked
  // request that can't load in the next cycle goes back to its pending bit,
  // so a request never leaves with a mirror more than two cycles old. Every
  // held whole-flight request (retx_pend_q) of any session goes before every
  // piece (piece_pend_q), so a held fast retransmit never waits behind the
  // pieces of lower sessions.
  logic [ SESSIONS-1:0] retx_pend_q;
  logic [ SESSIONS-1:0] piece_pend_q;
  logic [  SESSION_W:0] head_pick;
  logic [  SESSION_W:0] piece_pick;
  logic                 rq_valid_q;
  REQ_T                 rq_q;
  logic                 rq_free;
  logic                 fast_load;
  logic                 pick_head;
  logic                 r1_valid_q;
  logic                 r1_head_q;
  logic [SESSION_W-1:0] r1_session_q;
  logic [    SEQ_W-1:0] r1_point_q;
  logic [    SEQ_W-1:0] r1_point;
  logic [    SEQ_W-1:0] r1_end_q;
  logic [    SEQ_W-1:0] r1_una;
  logic [    SEQ_W-1:0] r1_max;
  logic [         31:0] r1_piece;
  logic                 r1_live;
  logic                 r1_kill;
  logic                 r1_load;
  logic                 r1_drop;
  logic                 r1_more;
  logic [    SEQ_W-1:0] r1_seq;
  logic [   PLEN_W-1:0] r1_len;
  logic [    SEQ_W-1:0] r1_next;

  assign retx_req_valid = rq_valid_q;
  assign retx_req = rq_q;
  assign rq_free = !rq_valid_q || retx_req_ready;
  assign fast_load = fast_valid && rq_free;
  assign head_pick = first_set(retx_pend_q);
  assign piece_pick = first_set(piece_pend_q);
  assign pick_head = head_pick[SESSION_W];
  assign retx_pick = pick_head ? head_pick : piece_pick;
  assign view_rd_valid = !r1_valid_q && retx_pick[SESSION_W];
  assign r1_una = view_rd.snd_una;
  assign r1_max = view_rd.snd_max;
  assign r1_piece = 32'(view_rd.piece);
  assign r1_live = view_rd.state != TCP_CLOSED && view_rd.state != TCP_SYN_SENT;

  // A piece picked before its session's restart reached the point table
  // read the point from before it, so it is dropped. A fast retransmit ends
  // timeout recovery, so it drops the pieces of its session from stage A on,
  // ahead of its own restart at write-back. In its own cycle no piece loads,
  // because the fast request goes first or the register is full, and the
  // clear of its piece bit below overrides the return of the piece. fast_valid
  // is late, so it stays out of the load.
  assign r1_kill = !r1_head_q && ((restart_q && (restart_session_q == r1_session_q)) ||
                                  (wb_restart && (wb_session == r1_session_q)) ||
                                  (fast_q && (fast_session_q == r1_session_q)));

  // Both candidate starts are worked out in parallel and selected by the
  // compare of the point with snd_una, so one subtraction and one compare
  // lie between the copy and the request register.
  always_comb begin
    logic [SEQ_W-1:0] flight;
    logic [SEQ_W-1:0] room_point;
    logic [SEQ_W-1:0] room_una;
    logic [SEQ_W-1:0] next_point;
    logic [SEQ_W-1:0] next_una;
    logic             head_short;
    logic             point_short;
    logic             una_short;
    logic             point_ahead;
    logic             room_none;
    logic             piece_short;
    flight = r1_max - r1_una;
    room_point = r1_end_q - r1_point;
    room_una = r1_end_q - r1_una;
    next_point = r1_point + r1_piece;
    next_una = r1_una + r1_piece;
    head_short = flight < r1_piece;
    point_short = room_point <= r1_piece;
    una_short = room_una <= r1_piece;
    point_ahead = !seq_lt(r1_point, r1_una);
    room_none   = point_ahead ? (room_point[SEQ_W-1] || room_point == '0) :
        (room_una[SEQ_W-1] || room_una == '0);
    piece_short = point_ahead ? point_short : una_short;
    if (r1_head_q) begin
      r1_seq  = r1_una;
      r1_len  = head_short ? PLEN_W'(flight) : PLEN_W'(r1_piece);
      r1_next = head_short ? r1_max : next_una;
      r1_more = 1'b0;
      r1_drop = r1_valid_q && (!r1_live || flight == '0);
    end else begin
      r1_seq  = point_ahead ? r1_point : r1_una;
      r1_len  = piece_short ? PLEN_W'(point_ahead ? room_point : room_una) : PLEN_W'(r1_piece);
      r1_next = piece_short ? r1_end_q : (point_ahead ? next_point : next_una);
      r1_more = !piece_short;
      r1_drop = r1_valid_q && (!r1_live || room_none || r1_kill);
    end
  end

  assign r1_load = r1_valid_q && !r1_drop && rq_free && !fast_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_valid_q   <= 1'b0;
      rq_q         <= '0;
      retx_pend_q  <= '0;
      piece_pend_q <= '0;
      r1_valid_q   <= 1'b0;
      r1_head_q    <= 1'b0;
      r1_session_q <= '0;
    end else begin
      // Output register
      if (fast_load) begin
        rq_valid_q <= 1'b1;
        rq_q       <= fast_req;
      end else if (r1_load) begin
        rq_valid_q   <= 1'b1;
        rq_q.session <= r1_session_q;
        rq_q.seq     <= r1_seq;
        rq_q.len     <= r1_len;
      end else if (retx_req_ready) begin
        rq_valid_q <= 1'b0;
      end

      // Pending bitmap path
      if (r1_valid_q) begin
        r1_valid_q <= 1'b0;
        if (!r1_load && !r1_drop) begin
          if (r1_head_q) retx_pend_q[r1_session_q] <= 1'b1;
          else piece_pend_q[r1_session_q] <= 1'b1;
        end
        if (r1_load && r1_more) piece_pend_q[r1_session_q] <= 1'b1;
      end else if (retx_pick[SESSION_W]) begin
        r1_valid_q   <= 1'b1;
        r1_head_q    <= pick_head;
        r1_session_q <= retx_pick[SESSION_W-1:0];
        if (pick_head) retx_pend_q[retx_pick[SESSION_W-1:0]] <= 1'b0;
        else piece_pend_q[retx_pick[SESSION_W-1:0]] <= 1'b0;
      end
      if (fast_valid && !fast_load) retx_pend_q[fast_req.session] <= 1'b1;
      if (wb_retx) retx_pend_q[wb_session] <= 1'b1;
      if (range_valid_q) piece_pend_q[range_session_q] <= 1'b1;
      if (wb_restart) piece_pend_q[wb_session] <= 1'b0;
      if (fast_valid) piece_pend_q[fast_req.session] <= 1'b0;
    end
  end

  // Range table. The point of a load is written one edge later from a
  // register, because the load is decided late (the fast request and the
  // channel ready) and would otherwise drive the enables of the whole table.
  // A pick in the cycle after the load finds the table not yet written, so it
  // sets a flag and its piece stage takes the point from that register, which
  // holds it until the next piece stage. A restart is the newest value, so it
  // overrides the point of a load on the same edge, which is then never
  // written, and a delayed point on the next. The pick registers load in
  // every cycle without a piece stage, so the late pick reaches only the
  // table selects.
  logic                 point_wr_valid_q;
  logic [SESSION_W-1:0] point_wr_session_q;
  logic [    SEQ_W-1:0] point_wr_q;
  logic                 r1_point_hit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      point_wr_valid_q   <= 1'b0;
      point_wr_session_q <= '0;
      r1_point_hit_q     <= 1'b0;
    end else begin
      point_wr_valid_q   <= r1_load && !(wb_restart && (wb_session == r1_session_q));
      point_wr_session_q <= r1_session_q;
      if (!r1_valid_q) begin
        r1_point_hit_q <= point_wr_valid_q && (point_wr_session_q == retx_pick[SESSION_W-1:0]);
      end
    end
  end

  assign r1_point = r1_point_hit_q ? point_wr_q : r1_point_q;

  always_ff @(posedge clk) begin
    if (r1_valid_q) point_wr_q <= r1_next;
    if (!r1_valid_q) begin
      r1_point_q <= point_q[retx_pick[SESSION_W-1:0]];
      r1_end_q   <= range_end_q[retx_pick[SESSION_W-1:0]];
    end
    if (point_wr_valid_q) point_q[point_wr_session_q] <= point_wr_q;
    if (wb_restart) point_q[wb_session] <= wb_snd_una;
    if (range_valid_q) range_end_q[range_session_q] <= range_end;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_retx_hold :
  assert property (@(posedge clk) disable iff (!rst_n) retx_req_valid && !retx_req_ready |=>
      retx_req_valid && $stable(
      retx_req
  ))
  else $error("tmb_tcp_retx_req: retransmit request changed before ready");

  a_retx_len :
  assert property (@(posedge clk) disable iff (!rst_n) retx_req_valid |-> retx_req.len != '0)
  else $error("tmb_tcp_retx_req: empty retransmit request");

  a_retx_len_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
                   retx_req_valid |-> 16'(retx_req.len) <= RETX_PAYLOAD_MAX)
  else $error("tmb_tcp_retx_req: request longer than one retransmitted frame");

  // A piece lies within its range and starts at or above snd_una of its copy
  a_piece_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) r1_load && !r1_head_q |-> !seq_lt(
      r1_seq, r1_una
  ) && seq_le(
      r1_seq + 32'(r1_len), r1_end_q
  ) && (r1_next == r1_seq + 32'(r1_len)))
  else $error("tmb_tcp_retx_req: piece outside its range");

  a_head_next :
  assert property (@(posedge clk) disable iff (!rst_n) r1_load && r1_head_q |->
      r1_next == r1_seq + 32'(r1_len))
  else $error("tmb_tcp_retx_req: retransmit point differs from the request end");

  a_one_pick :
  assert property (@(posedge clk) disable iff (!rst_n) r1_valid_q |=> !r1_valid_q)
  else $error("tmb_tcp_retx_req: pick in the cycle after a formed request");
`endif

endmodule
