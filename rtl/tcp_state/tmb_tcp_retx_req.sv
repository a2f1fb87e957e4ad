// =============================================================================
// tmb_tcp_retx_req.sv : retransmit request register and pending sessions
// =============================================================================

module tmb_tcp_retx_req
  import tmb_pkg::*;
  import tmb_tcp_pkg::*;
#(
    parameter type REQ_T = tmb_retx_req_t
) (
    input  logic                        clk,
    input  logic                        rst_n,
    // Mirror writes, of which the copy keeps four fields
    input  logic                        mirror_wr_valid,
    // verilator lint_off UNUSEDSIGNAL
    input  tmb_mirror_wr_t              mirror_wr,
    // verilator lint_on UNUSEDSIGNAL
    // Fast retransmit from stage A
    input  logic                        fast_valid,
    input  REQ_T                        fast_req,
    // Partial ACK and timeout requests from write-back
    input  logic                        wb_retx,
    input  logic        [SESSION_W-1:0] wb_session,
    // Request channel
    output logic                        retx_req_valid,
    input  logic                        retx_req_ready,
    output REQ_T                        retx_req
);

  // ===========================================================================
  // Mirror copy
  // ===========================================================================

  typedef struct packed {
    tmb_tcp_state_e   state;
    logic [SEQ_W-1:0] snd_una;
    logic [SEQ_W-1:0] snd_max;
    logic [15:0]      peer_mss;
  } retx_view_t;

  // Writes reach the copy one cycle late, so a pick reads the entry as it
  // stood in the pick cycle, without the write-back of that cycle.
  logic [  SESSION_W:0] retx_pick;
  logic                 view_wr_valid_q;
  logic [SESSION_W-1:0] view_wr_session_q;
  retx_view_t           view_wr_q;
  logic                 view_rd_valid;
  retx_view_t           view_rd;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      view_wr_valid_q   <= 1'b0;
      view_wr_session_q <= '0;
      view_wr_q         <= '0;
    end else begin
      view_wr_valid_q <= mirror_wr_valid;
      if (mirror_wr_valid) begin
        view_wr_session_q  <= mirror_wr.session;
        view_wr_q.state    <= mirror_wr.rec.state;
        view_wr_q.snd_una  <= mirror_wr.rec.snd_una;
        view_wr_q.snd_max  <= mirror_wr.rec.snd_max;
        view_wr_q.peer_mss <= mirror_wr.rec.peer_mss;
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
  // Request register
  // ===========================================================================

  // The fast request loads the register straight from stage A. Any other
  // request, or a fast one that finds the register full, sets a pending bit
  // and is formed again from the mirror two cycles after its pick. A picked
  // request that can't load in the next cycle goes back to its pending bit,
  // so a request never leaves with a mirror more than two cycles old.
  logic [ SESSIONS-1:0] retx_pend_q;
  logic                 rq_valid_q;
  REQ_T                 rq_q;
  logic                 rq_free;
  logic                 fast_load;
  logic                 r1_valid_q;
  logic [SESSION_W-1:0] r1_session_q;
  logic [         31:0] r1_una;
  logic [         31:0] r1_max;
  logic [         15:0] r1_mss;
  logic                 r1_live;
  logic [         31:0] r1_flight;
  logic                 r1_load;
  logic                 r1_drop;

  assign retx_req_valid = rq_valid_q;
  assign retx_req       = rq_q;
  assign rq_free        = !rq_valid_q || retx_req_ready;
  assign fast_load      = fast_valid && rq_free;
  assign retx_pick      = first_set(retx_pend_q);
  assign view_rd_valid  = !r1_valid_q && retx_pick[SESSION_W];
  assign r1_una         = view_rd.snd_una;
  assign r1_max         = view_rd.snd_max;
  assign r1_mss         = view_rd.peer_mss;
  assign r1_live        = view_rd.state != TCP_CLOSED && view_rd.state != TCP_SYN_SENT;
  assign r1_flight      = r1_max - r1_una;
  assign r1_drop        = r1_valid_q && (!r1_live || r1_flight == '0);
  assign r1_load        = r1_valid_q && !r1_drop && rq_free && !fast_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_valid_q   <= 1'b0;
      rq_q         <= '0;
      retx_pend_q  <= '0;
      r1_valid_q   <= 1'b0;
      r1_session_q <= '0;
    end else begin
      // Output register
      if (fast_load) begin
        rq_valid_q <= 1'b1;
        rq_q       <= fast_req;
      end else if (r1_load) begin
        rq_valid_q   <= 1'b1;
        rq_q.session <= r1_session_q;
        rq_q.seq     <= r1_una;
        rq_q.len     <= (r1_flight < 32'(r1_mss)) ? PLEN_W'(r1_flight) : PLEN_W'(r1_mss);
      end else if (retx_req_ready) begin
        rq_valid_q <= 1'b0;
      end

      // Pending bitmap path
      if (r1_valid_q) begin
        r1_valid_q <= 1'b0;
        if (!r1_load && !r1_drop) retx_pend_q[r1_session_q] <= 1'b1;
      end else if (retx_pick[SESSION_W]) begin
        r1_valid_q <= 1'b1;
        r1_session_q <= retx_pick[SESSION_W-1:0];
        retx_pend_q[retx_pick[SESSION_W-1:0]] <= 1'b0;
      end
      if (fast_valid && !fast_load) retx_pend_q[fast_req.session] <= 1'b1;
      if (wb_retx) retx_pend_q[wb_session] <= 1'b1;
    end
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
`endif

endmodule
