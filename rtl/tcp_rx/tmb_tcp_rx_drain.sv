// =============================================================================
// tmb_tcp_rx_drain.sv : drain sequencer of connected reorder slots
// =============================================================================

module tmb_tcp_rx_drain
  import tmb_pkg::*;
  import tmb_tcp_rx_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        start,
    input  logic        [SESSION_W-1:0] start_session,
    input  logic        [    SEQ_W-1:0] start_rcv_nxt,
    input  logic                        ctl_valid,
    input  logic        [SESSION_W-1:0] ctl_session,
    input  logic                        step_wait,
    input  logic        [    SLOTS-1:0] slot_valid,
    input  tmb_slot_t                   slot         [SLOTS],
    output logic                        run,
    output logic        [SESSION_W-1:0] session,
    output logic                        step_valid,
    output logic                        step_drain,
    output logic        [   SLOT_W-1:0] step_slot,
    output logic        [    SEQ_W-1:0] step_rcv_nxt,
    output tmb_mv_cmd_t                 step_cmd
);

  typedef enum logic [1:0] {
    DR_IDLE    = 2'd0,
    DR_COMPARE = 2'd1,
    DR_SELECT  = 2'd2,
    DR_STEP    = 2'd3
  } tmb_drain_state_e;

  tmb_drain_state_e                 state_q;
  logic             [SESSION_W-1:0] session_q;
  logic             [    SEQ_W-1:0] rcv_q;
  logic                             stop;

  // A control change of the session ends the drain in its apply cycle, and a
  // step in that cycle is dropped, since the change has discarded the slot.
  assign run     = (state_q != DR_IDLE);
  assign session = session_q;
  assign stop    = ctl_valid && (ctl_session == session_q);

  // ===========================================================================
  // Compare: slot distances from R
  // ===========================================================================

  logic [SEQ_W-1:0] rel_start_q[SLOTS];
  logic [SEQ_W-1:0] rel_end_q  [SLOTS];
  logic [SLOTS-1:0] mine_q;

  always_ff @(posedge clk) begin
    if (state_q == DR_COMPARE) begin
      for (int k = 0; k < SLOTS; k++) begin
        rel_start_q[k] <= slot[k].seq - rcv_q;
        rel_end_q[k]   <= slot[k].seq_end - rcv_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mine_q <= '0;
    end else if (state_q == DR_COMPARE) begin
      for (int k = 0; k < SLOTS; k++) begin
        mine_q[k] <= slot_valid[k] && (slot[k].session == session_q);
      end
    end
  end

  // ===========================================================================
  // Select: lowest connected slot and whether another one follows
  // ===========================================================================

  logic [ SLOTS-1:0] connect;
  logic [SLOT_W-1:0] connect_slot;
  logic [ SEQ_W-1:0] reach;
  logic              reaches;
  logic              more;

  always_comb begin
    connect_slot = '0;
    for (int k = SLOTS - 1; k >= 0; k--) begin
      connect[k] = mine_q[k] && $signed(rel_start_q[k]) <= 0;
      if (connect[k]) connect_slot = SLOT_W'(unsigned'(k));
    end
    reaches = $signed(rel_end_q[connect_slot]) > 0;
    reach   = reaches ? rel_end_q[connect_slot] : '0;
    more    = 1'b0;
    for (int k = 0; k < SLOTS; k++) begin
      if (mine_q[k] && SLOT_W'(unsigned'(k)) != connect_slot && $signed(
              rel_start_q[k]
          ) <= $signed(
              reach
          )) begin
        more = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Step: drain or release the selected slot
  // ===========================================================================

  logic                     act_q;
  logic                     drain_q;
  logic                     more_q;
  logic        [ SEQ_W-1:0] end_q;
  logic        [SLOT_W-1:0] slot_q;
  tmb_mv_cmd_t              cmd_q;

  always_ff @(posedge clk) begin
    if (state_q == DR_SELECT) begin
      slot_q <= connect_slot;
      end_q <= slot[connect_slot].seq_end;
      cmd_q.op <= MV_DRAIN;
      cmd_q.session <= session_q;
      cmd_q.slot <= connect_slot;
      cmd_q.addr         <= INGRESS_ADDR_W'(slot[connect_slot].offset) -
                            INGRESS_ADDR_W'(rel_start_q[connect_slot]);
      cmd_q.len <= LEN_W'(rel_end_q[connect_slot]);
      cmd_q.free_words <= '0;
      cmd_q.ord <= '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_q   <= 1'b0;
      drain_q <= 1'b0;
      more_q  <= 1'b0;
    end else if (state_q == DR_SELECT) begin
      act_q   <= |connect;
      drain_q <= (|connect) && reaches;
      more_q  <= (|connect) && more;
    end
  end

  assign step_valid   = (state_q == DR_STEP) && !step_wait && !stop && act_q;
  assign step_drain   = step_valid && drain_q;
  assign step_slot    = slot_q;
  assign step_rcv_nxt = end_q;
  assign step_cmd     = cmd_q;

  // ===========================================================================
  // Sequence
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= DR_IDLE;
      session_q <= '0;
      rcv_q     <= '0;
    end else begin
      unique case (state_q)
        DR_IDLE: begin
          if (start) begin
            state_q   <= DR_COMPARE;
            session_q <= start_session;
            rcv_q     <= start_rcv_nxt;
          end
        end
        DR_COMPARE: begin
          state_q <= stop ? DR_IDLE : DR_SELECT;
        end
        DR_SELECT: begin
          state_q <= stop ? DR_IDLE : DR_STEP;
        end
        DR_STEP: begin
          if (stop) begin
            state_q <= DR_IDLE;
          end else if (!step_wait) begin
            state_q <= more_q ? DR_COMPARE : DR_IDLE;
            if (step_drain) rcv_q <= end_q;
          end
        end
        default: state_q <= DR_IDLE;
      endcase
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state_q == DR_IDLE)
  else $error("tmb_tcp_rx_drain: start while a drain runs");

  a_step_connects :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_valid |-> slot_valid[slot_q] && slot[slot_q].session == session_q)
  else $error("tmb_tcp_rx_drain: step on a slot the session does not hold");

  a_step_advances :
  assert property (@(posedge clk) disable iff (!rst_n) step_drain |-> $signed(end_q - rcv_q) > 0)
  else $error("tmb_tcp_rx_drain: drain moves R backwards");

  a_first_connects :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == DR_SELECT && !stop |-> |connect)
  else $error("tmb_tcp_rx_drain: a drain step found no connected slot");

  // When the drain ends, no other slot of the session starts at or below R.
  logic [SEQ_W-1:0] final_rcv;
  logic             left_behind;

  always_comb begin
    final_rcv   = step_drain ? end_q : rcv_q;
    left_behind = 1'b0;
    for (int k = 0; k < SLOTS; k++) begin
      if (slot_valid[k] && slot[k].session == session_q && !(step_valid && SLOT_W'(unsigned'(k)) == slot_q) &&
          $signed(
              slot[k].seq - final_rcv
          ) <= 0) begin
        left_behind = 1'b1;
      end
    end
  end

  a_none_left :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == DR_STEP && !step_wait && !stop && !more_q |-> !left_behind)
  else $error("tmb_tcp_rx_drain: a connected slot was left stored");

  a_drain_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_drain |-> int'(cmd_q.addr[10:0]) + int'(cmd_q.len) <= SLOT_BYTES)
  else $error("tmb_tcp_rx_drain: drain beyond its slot");
`endif

endmodule
