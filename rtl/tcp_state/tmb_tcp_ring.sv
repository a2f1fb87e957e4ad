// =============================================================================
// tmb_tcp_ring.sv : ring credit of the write-back and pin refresh
// =============================================================================

module tmb_tcp_ring
  import tmb_pkg::*;
  import tmb_tcp_pkg::*;
#(
    parameter tmb_cfg_t CFG        = TMB_CFG,
    parameter type      RETX_REQ_T = tmb_retx_req_t,
    parameter type      RETX_PIN_T = tmb_retx_pin_t
) (
    input  logic                        clk,
    input  logic                        rst_n,
    // Retransmit channel and pin; the request's length is not read.
    input  logic                        retx_req_valid,
    input  logic                        retx_req_ready,
    // verilator lint_off UNUSEDSIGNAL
    input  RETX_REQ_T                   retx_req,
    // verilator lint_on UNUSEDSIGNAL
    input  RETX_PIN_T                   retx_pin,
    // Stage E mirror; only snd_una and snd_max are read.
    // verilator lint_off UNUSEDSIGNAL
    input  tmb_mirror_t                 e_mir,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [SESSION_W-1:0] e_session,
    // Write-back
    input  logic                        w_valid,
    input  logic        [SESSION_W-1:0] w_session,
    input  logic                        w_write_mirror,
    output logic        [   RING_W-1:0] w_room,
    // Refresh requests and their issue
    input  logic                        refresh_issue,
    input  logic        [SESSION_W-1:0] refresh_session,
    output logic        [ SESSIONS-1:0] refresh,
    // Sessions with a retransmission presented, accepted or pinned
    output logic        [ SESSIONS-1:0] retx_busy,
    // Mirror of the write-back before its credits, and the mirror writes,
    // both read by the assertions only
    // verilator lint_off UNUSEDSIGNAL
    input  tmb_mirror_t                 w_mir,
    input  logic                        mirror_wr_valid,
    input  tmb_mirror_wr_t              mirror_wr
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int RING = CFG.ring_bytes;

  function automatic logic [RING_W-1:0] ring_room(logic [31:0] snd_max, logic [31:0] base);
    logic [31:0] span;
    span = snd_max - base;
    return (span >= 32'(unsigned'(RING))) ? '0 : RING_W'(32'(unsigned'(RING)) - span);
  endfunction

  function automatic logic [RING_W-1:0] room_min(logic [RING_W-1:0] a, logic [RING_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  // ===========================================================================
  // Ring credit of stage E
  // ===========================================================================

  // The pin is taken from pin_q, so in stage E it is the pin of two cycles
  // before the write-back. A later pin comes from a request presented in
  // stage E or accepted one or two cycles before it, and starts at or above
  // that request's seq, so the seq stands in for it. The builder clips the
  // pin to the snd_una of the cycle after the acceptance, which is older
  // than this write-back when the request is accepted in stage E, so that
  // request must count too. A credit lowered by a request asks for a
  // refresh, because the request may never pin.
  RETX_PIN_T                  pin_q;
  tmb_retx_acc_t              acc_q;
  tmb_retx_acc_t              acc_d_q;
  logic          [RING_W-1:0] e_room_una;
  logic          [RING_W-1:0] e_room_pin;
  logic          [RING_W-1:0] e_room_req;
  logic          [RING_W-1:0] e_room_acc;
  logic          [RING_W-1:0] e_room_acc_d;
  logic          [RING_W-1:0] e_room_low;
  logic          [RING_W-1:0] e_room_live;
  logic          [RING_W-1:0] e_room;
  logic          [RING_W-1:0] w_room_q;
  logic                       w_guarded_q;

  always_comb begin
    e_room_una   = ring_room(e_mir.snd_max, e_mir.snd_una);
    e_room_pin   = RING_W'(RING);
    e_room_req   = RING_W'(RING);
    e_room_acc   = RING_W'(RING);
    e_room_acc_d = RING_W'(RING);
    if (pin_q.valid && pin_q.session == e_session) begin
      e_room_pin = ring_room(e_mir.snd_max, pin_q.start);
    end
    if (retx_req_valid && retx_req.session == e_session) begin
      e_room_req = ring_room(e_mir.snd_max, retx_req.seq);
    end
    if (acc_q.valid && acc_q.session == e_session) begin
      e_room_acc = ring_room(e_mir.snd_max, acc_q.seq);
    end
    if (acc_d_q.valid && acc_d_q.session == e_session) begin
      e_room_acc_d = ring_room(e_mir.snd_max, acc_d_q.seq);
    end
    e_room_low  = room_min(e_room_req, room_min(e_room_acc, e_room_acc_d));
    e_room_live = room_min(e_room_una, e_room_pin);
    e_room      = room_min(e_room_live, e_room_low);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q       <= '0;
      acc_d_q     <= '0;
      w_room_q    <= '0;
      w_guarded_q <= 1'b0;
    end else begin
      acc_q.valid   <= retx_req_valid && retx_req_ready;
      acc_q.session <= retx_req.session;
      acc_q.seq     <= retx_req.seq;
      acc_d_q       <= acc_q;
      w_room_q      <= e_room;
      w_guarded_q   <= e_room_low < e_room_live;
    end
  end

  assign w_room = w_room_q;

  // ===========================================================================
  // Retransmissions in progress
  // ===========================================================================

  // From the presented request to the cycle after the pin release. A request
  // accepted in cycle r shows in acc_q and acc_d_q until its pin appears in
  // r + 2, and the pin counts from pin_q, so retx_busy is formed from flops
  // only and the open event can be issued without a path from retx_pin.
  always_comb begin
    retx_busy = '0;
    if (retx_req_valid) retx_busy[retx_req.session] = 1'b1;
    if (acc_q.valid) retx_busy[acc_q.session] = 1'b1;
    if (acc_d_q.valid) retx_busy[acc_d_q.session] = 1'b1;
    if (pin_q.valid) retx_busy[pin_q.session] = 1'b1;
  end

  // ===========================================================================
  // Refresh on pin changes and guarded credits
  // ===========================================================================

  logic                pin_changed;
  logic [SESSIONS-1:0] refresh_q;

  assign pin_changed = (pin_q != retx_pin);
  assign refresh     = refresh_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pin_q     <= '0;
      refresh_q <= '0;
    end else begin
      pin_q <= retx_pin;
      if (refresh_issue) refresh_q[refresh_session] <= 1'b0;
      if (pin_changed && pin_q.valid) refresh_q[pin_q.session] <= 1'b1;
      if (pin_changed && retx_pin.valid) refresh_q[retx_pin.session] <= 1'b1;
      if (w_write_mirror && w_guarded_q) refresh_q[w_session] <= 1'b1;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The credit written never counts ring space that the live pin holds
  logic [RING_W-1:0] live_room;

  always_comb begin
    live_room = ring_room(w_mir.snd_max, w_mir.snd_una);
    if (retx_pin.valid && retx_pin.session == w_session) begin
      live_room = room_min(live_room, ring_room(w_mir.snd_max, retx_pin.start));
    end
  end

  a_ring_credit_pin :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid |-> w_room_q <= live_room)
  else $error("tmb_tcp_ring: ring credit counts space that the live pin holds");

  // Model of the mirror table, for the pin check below
  tmb_mirror_t mirror[SESSIONS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < SESSIONS; s++) mirror[s] <= '0;
    end else if (mirror_wr_valid) begin
      mirror[mirror_wr.session] <= mirror_wr.rec;
    end
  end

  // A new pin never finds a mirror that counts its bytes as free
  a_pin_after_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   retx_pin.valid && retx_pin != pin_q |->
                   mirror[retx_pin.session].ring_credit <=
                   ring_room(
      mirror[retx_pin.session].snd_max, retx_pin.start
  ))
  else $error("tmb_tcp_ring: mirrored ring credit counts the bytes of a new pin");

  // The stand-in above holds only if a new pin comes from the request
  // accepted two cycles before it and starts at or above its seq.
  a_pin_from_request :
  assert property (@(posedge clk) disable iff (!rst_n)
                   retx_pin.valid && retx_pin != pin_q |->
                   acc_d_q.valid && retx_pin.session == acc_d_q.session &&
                   !seq_lt(
      retx_pin.start, acc_d_q.seq
  ))
  else $error("tmb_tcp_ring: pin without a request accepted two cycles before");

  a_ring_credit_exact :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid && !($past(
      pin_q.valid
  ) && $past(
      pin_q.session
  ) == w_session) && !($past(
      retx_req_valid
  ) && $past(
      retx_req.session
  ) == w_session) && !($past(
      acc_q.valid
  ) && $past(
      acc_q.session
  ) == w_session) && !($past(
      acc_d_q.valid
  ) && $past(
      acc_d_q.session
  ) == w_session) |-> w_room_q == ring_room(
      w_mir.snd_max, w_mir.snd_una
  ))
  else $error("tmb_tcp_ring: ring credit differs from its definition");
`endif

endmodule
