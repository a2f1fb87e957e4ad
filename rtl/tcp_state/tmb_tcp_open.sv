// =============================================================================
// tmb_tcp_open.sv : active open port, ISN and offset draw
// =============================================================================

module tmb_tcp_open
  import tmb_pkg::*;
  import tmb_tcp_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    // verilator lint_off UNUSEDSIGNAL
    input  tmb_glb_cfg_t                  glb_cfg,
    // verilator lint_on UNUSEDSIGNAL
    // Connection state and 4-tuple keys of every session
    input  tmb_tcp_state_e [SESSIONS-1:0]       sess_state,
    input  logic           [SESSIONS-1:0][31:0] key_peer_ip,
    input  logic           [SESSIONS-1:0][15:0] key_peer_port,
    input  logic           [SESSIONS-1:0][15:0] key_local_port,
    // Command
    input  logic                          start,
    input  logic          [SESSION_W-1:0] start_session,
    output logic                          idle,
    // LFSR samples
    output logic                          sample_req,
    input  logic                          sample_grant,
    input  logic          [         31:0] sample,
    input  logic          [         31:0] usec4,
    // Event to the TCB pipeline
    output logic                          ev_valid,
    input  logic                          ev_ready,
    output logic          [SESSION_W-1:0] ev_session,
    output tmb_tcp_open_t                 ev_open
);

  typedef enum logic [2:0] {
    OPEN_IDLE    = 3'd0,
    OPEN_PORT    = 3'd1,
    OPEN_COMPARE = 3'd2,
    OPEN_MATCH   = 3'd3,
    OPEN_ISS     = 3'd4,
    OPEN_OFFSET  = 3'd5,
    OPEN_ISSUE   = 3'd6
  } open_state_e;

  localparam int PORT_BITS = 14;

  open_state_e                 state_q;
  logic        [SESSION_W-1:0] session_q;
  logic        [         15:0] port_q;
  logic        [         31:0] iss_q;
  logic        [         31:0] offset_q;
  logic        [         31:0] peer_ip_q;
  logic        [         15:0] peer_port_q;
  logic        [ SESSIONS-1:0] match_q;

  assign idle = (state_q == OPEN_IDLE);
  // The first port sample is requested with the start, so it is taken in the
  // start cycle when the spacing allows.
  assign sample_req = (state_q == OPEN_IDLE && start) || (state_q == OPEN_PORT) ||
                      (state_q == OPEN_ISS) || (state_q == OPEN_OFFSET);
  assign ev_valid = (state_q == OPEN_ISSUE);
  assign ev_session = session_q;
  assign ev_open = '{local_port: port_q, iss: iss_q, ts_offset: offset_q};

  // ===========================================================================
  // 4-tuple compare against every open session
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_q <= '0;
    end else begin
      for (int s = 0; s < SESSIONS; s++) begin
        match_q[s] <= (sess_state[s] != TCP_CLOSED) &&
                      (key_local_port[s] == port_q) &&
                      (key_peer_ip[s] == peer_ip_q) &&
                      (key_peer_port[s] == peer_port_q);
      end
    end
  end

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= OPEN_IDLE;
      session_q   <= '0;
      port_q      <= '0;
      iss_q       <= '0;
      offset_q    <= '0;
      peer_ip_q   <= '0;
      peer_port_q <= '0;
    end else begin
      case (state_q)
        OPEN_IDLE: begin
          if (start) begin
            state_q <= sample_grant ? OPEN_COMPARE : OPEN_PORT;
            if (sample_grant) port_q <= glb_cfg.port_base + 16'(sample[PORT_BITS-1:0]);
            session_q   <= start_session;
            peer_ip_q   <= key_peer_ip[start_session];
            peer_port_q <= key_peer_port[start_session];
          end
        end
        OPEN_PORT: begin
          if (sample_grant) begin
            state_q <= OPEN_COMPARE;
            port_q  <= glb_cfg.port_base + 16'(sample[PORT_BITS-1:0]);
          end
        end
        // match_q is loaded in this cycle from port_q
        OPEN_COMPARE: state_q <= OPEN_MATCH;
        OPEN_MATCH: state_q <= (match_q != '0) ? OPEN_PORT : OPEN_ISS;
        OPEN_ISS: begin
          if (sample_grant) begin
            state_q <= OPEN_OFFSET;
            iss_q   <= sample + usec4;
          end
        end
        OPEN_OFFSET: begin
          if (sample_grant) begin
            state_q  <= OPEN_ISSUE;
            offset_q <= sample;
          end
        end
        OPEN_ISSUE: begin
          if (ev_ready) state_q <= OPEN_IDLE;
        end
        default: state_q <= OPEN_IDLE;
      endcase
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> idle)
  else $error("tmb_tcp_open: start while busy");

  a_ev_hold :
  assert property (@(posedge clk) disable iff (!rst_n) ev_valid && !ev_ready |=> ev_valid && $stable(
      ev_open
  ))
  else $error("tmb_tcp_open: event dropped before ready");

  a_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == OPEN_MATCH && match_q == '0 |->
      sess_state[session_q] == TCP_CLOSED)
  else $error("tmb_tcp_open: opening session is not closed");
`endif

endmodule
