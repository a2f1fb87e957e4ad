// =============================================================================
// tmb_timer.sv : tick base and 64-slot timer wheel
// =============================================================================

module tmb_timer
  import tmb_pkg::*;
#(
    parameter tmb_cfg_t CFG           = TMB_CFG,
    parameter int       SLOTS         = 64,
    parameter int       MIN_TICK      = 128,
    parameter int       HOLD          = 80,
    parameter int       SESSION_COUNT = SESSIONS,
    parameter type      CMD_T         = tmb_timer_cmd_t,
    parameter type      EXP_T         = tmb_timer_exp_t
) (
    input  logic                clk,
    // Assertions use rst_n in disable iff.
    // verilator lint_off SYNCASYNCNET
    input  logic                rst_n,
    // verilator lint_on SYNCASYNCNET
    // verilator lint_off UNUSEDSIGNAL
    input  tmb_glb_cfg_t        glb_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                cmd_valid,
    input  CMD_T                cmd,
    output logic                exp_valid,
    input  logic                exp_ready,
    output EXP_T                exp,
    output logic         [31:0] ts_now
);

  if (CFG.sessions != unsigned'(SESSIONS)) begin : g_cfg_check
    $error("tmb_timer: CFG.sessions must equal SESSIONS");
  end

  localparam int SLOT_W = $clog2(SLOTS);
  localparam int KINDS = TIMER_KINDS;
  localparam int RAM_W = 64;
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);

  typedef struct packed {
    logic [31:0]          tick;
    logic [SESSION_W-1:0] session;
    logic [KINDS-1:0]     kinds;
  } due_t;

  // ===========================================================================
  // Tick base
  // ===========================================================================

  logic [15:0] tick_div_q;
  logic [15:0] tick_len;
  logic [15:0] tick_last_q;
  logic        tick;
  logic [31:0] ts_q;

  assign tick_len = (glb_cfg.tick_cycles < 16'(unsigned'(MIN_TICK))) ? 16'(unsigned'(MIN_TICK)) :
                    glb_cfg.tick_cycles;

  // Configuration copy. The reset value is the shortest tick, which the
  // divider can't reach before the copy has loaded the configured length.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_last_q <= 16'(MIN_TICK - 1);
    end else begin
      tick_last_q <= tick_len - 16'd1;
    end
  end

  assign tick   = (tick_div_q >= tick_last_q);
  assign ts_now = ts_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_div_q <= '0;
      ts_q       <= '0;
    end else if (tick) begin
      tick_div_q <= '0;
      ts_q       <= ts_q + 1'b1;
    end else begin
      tick_div_q <= tick_div_q + 1'b1;
    end
  end

  // ===========================================================================
  // Command register
  // ===========================================================================

  logic                            cq_valid;
  logic            [SESSION_W-1:0] cq_session;
  tmb_timer_kind_e                 cq_kind;
  logic                            cq_arm;
  logic            [   TICK_W-1:0] cq_now;
  logic            [   TICK_W-1:0] cq_delay;
  logic            [   TICK_W-1:0] cq_deadline;
  logic            [   SLOT_W-1:0] cq_slot;

  // The deadline is added after the register, so no adder follows the port
  assign cq_deadline = cq_now + cq_delay;
  assign cq_slot     = cq_deadline[SLOT_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_valid   <= 1'b0;
      cq_session <= '0;
      cq_kind    <= TMR_RETX;
      cq_arm     <= 1'b0;
      cq_now     <= '0;
      cq_delay   <= '0;
    end else begin
      cq_valid <= cmd_valid;
      if (cmd_valid) begin
        cq_session <= cmd.session;
        cq_kind    <= cmd.kind;
        cq_arm     <= cmd.arm;
        cq_now     <= ts_q[TICK_W-1:0];
        cq_delay   <= cmd.delay;
      end
    end
  end

  // ===========================================================================
  // Deadline RAMs, one per kind
  // ===========================================================================

  logic                 hand_re;
  logic [SESSION_W-1:0] hand_session;
  logic [    KINDS-1:0] arm_row;
  logic [    RAM_W-1:0] dl_rdata     [KINDS];
  logic [   TICK_W-1:0] deadline_h1  [KINDS];

  for (genvar k = 0; k < KINDS; k++) begin : g_deadline
    tmb_ram_1r1w #(
        .WIDTH     (RAM_W),
        .DEPTH     (SESSION_COUNT),
        .FULL_DEPTH(SESSION_COUNT * FULL_SESSIONS / SESSIONS)
    ) u_deadline (
        .clk  (clk),
        .re   (hand_re && !arm_row[k]),
        .raddr(hand_session),
        .rdata(dl_rdata[k]),
        .we   (cq_valid && cq_arm && (cq_kind == tmb_timer_kind_e'(k))),
        .waddr(cq_session),
        .wdata(RAM_W'(cq_deadline))
    );
    assign deadline_h1[k] = dl_rdata[k][TICK_W-1:0];
  end

  // ===========================================================================
  // Wheel and hand
  // ===========================================================================

  logic [SESSION_COUNT-1:0] wheel_q           [SLOTS];
  logic [SESSION_COUNT-1:0] armed_q           [KINDS];
  logic [SESSION_COUNT-1:0] scan_q;
  logic [             31:0] hand_tick_q;
  logic [       SLOT_W-1:0] hand_slot;
  logic                     h1_valid_q;
  logic [    SESSION_W-1:0] h1_session_q;
  logic [        KINDS-1:0] h1_skip_q;
  logic                     h2_valid_q;
  logic [    SESSION_W-1:0] h2_session_q;
  logic [        KINDS-1:0] h2_due_q;
  logic                     h2_reset_q;
  logic                     hand_advance;
  logic                     scan_hit;
  logic [    SESSION_W-1:0] scan_first;
  logic [  QUEUE_CNT_W-1:0] queue_count;
  logic [              1:0] in_flight;
  logic                     queue_room;
  logic [        KINDS-1:0] h1_due;
  logic                     h1_reset;
  logic [       TICK_W-1:0] hand_deadline_now;

  assign hand_slot = hand_tick_q[SLOT_W-1:0];
  assign hand_deadline_now = hand_tick_q[TICK_W-1:0];

  // Lowest session set in the scan copy
  always_comb begin
    scan_hit   = 1'b0;
    scan_first = '0;
    for (int s = SESSION_COUNT - 1; s >= 0; s--) begin
      if (scan_q[s]) begin
        scan_hit   = 1'b1;
        scan_first = SESSION_W'(unsigned'(s));
      end
    end
  end

  // An arm that writes the row the hand reads in this cycle keeps only its
  // own kind's RAM from reading, so a read and a write never meet on one
  // address. The visit skips that kind, because the arm sets it anew.
  always_comb begin
    for (int k = 0; k < KINDS; k++) begin
      arm_row[k] = cq_valid && cq_arm && (cq_session == scan_first) &&
          (cq_kind == tmb_timer_kind_e'(k));
    end
  end

  assign in_flight = 2'(h1_valid_q) + 2'(h2_valid_q);
  assign queue_room = (32'(queue_count) + 32'(in_flight)) < 32'(unsigned'(QUEUE_DEPTH));
  assign hand_re = scan_hit && queue_room;
  assign hand_session = scan_first;

  // Next tick once the slot is done
  assign hand_advance = !scan_hit && !h1_valid_q && !h2_valid_q && (hand_tick_q != ts_q);

  // Due kinds of the visited session
  always_comb begin
    h1_reset = 1'b0;
    for (int k = 0; k < KINDS; k++) begin
      logic [TICK_W-1:0] left;
      left = deadline_h1[k] - hand_deadline_now;
      h1_due[k] = armed_q[k][h1_session_q] && !h1_skip_q[k] && (left == '0 || left[TICK_W-1]);
      if (armed_q[k][h1_session_q] && !h1_skip_q[k] && !h1_due[k] &&
          (deadline_h1[k][SLOT_W-1:0] == hand_slot)) begin
        h1_reset = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hand_tick_q  <= '0;
      scan_q       <= '0;
      h1_valid_q   <= 1'b0;
      h1_session_q <= '0;
      h1_skip_q    <= '0;
      h2_valid_q   <= 1'b0;
      h2_session_q <= '0;
      h2_due_q     <= '0;
      h2_reset_q   <= 1'b0;
    end else begin
      // Scan copy of the next slot
      if (hand_advance) begin
        hand_tick_q <= hand_tick_q + 1'b1;
        scan_q      <= wheel_q[SLOT_W'(hand_slot+1'b1)];
        if (cq_valid && cq_arm && (cq_slot == SLOT_W'(hand_slot + 1'b1))) begin
          scan_q[cq_session] <= 1'b1;
        end
      end else if (hand_re) begin
        scan_q[scan_first] <= 1'b0;
      end

      // Visit stage 1: RAM read returns
      h1_valid_q   <= hand_re;
      h1_session_q <= scan_first;
      h1_skip_q    <= '0;
      if (hand_re) begin
        for (int k = 0; k < KINDS; k++) begin
          if (cq_valid && cq_session == scan_first && cq_kind == tmb_timer_kind_e'(k)) begin
            h1_skip_q[k] <= 1'b1;
          end
        end
      end

      // Visit stage 2: fire and re-set
      h2_valid_q   <= h1_valid_q;
      h2_session_q <= h1_session_q;
      h2_due_q     <= '0;
      h2_reset_q   <= 1'b0;
      if (h1_valid_q) begin
        h2_reset_q <= h1_reset;
        for (int k = 0; k < KINDS; k++) begin
          // A command in this cycle supersedes the read deadline
          if (!(cq_valid && cq_session == h1_session_q && cq_kind == tmb_timer_kind_e'(k))) begin
            h2_due_q[k] <= h1_due[k];
          end
        end
      end
    end
  end

  // Armed bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < KINDS; k++) armed_q[k] <= '0;
    end else begin
      for (int k = 0; k < KINDS; k++) begin
        if (h2_valid_q && h2_due_q[k]) armed_q[k][h2_session_q] <= 1'b0;
        if (cq_valid && cq_kind == tmb_timer_kind_e'(k)) armed_q[k][cq_session] <= cq_arm;
      end
    end
  end

  // Slot bitmaps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < SLOTS; i++) wheel_q[i] <= '0;
    end else begin
      if (hand_advance) wheel_q[SLOT_W'(hand_slot+1'b1)] <= '0;
      if (h2_valid_q && h2_reset_q) wheel_q[hand_slot][h2_session_q] <= 1'b1;
      if (cq_valid && cq_arm) wheel_q[cq_slot][cq_session] <= 1'b1;
    end
  end

  // ===========================================================================
  // Expiry queue
  // ===========================================================================

  due_t             q_din;
  due_t             q_head;
  logic             q_full;
  logic             q_empty;
  logic             q_pop;
  logic [KINDS-1:0] head_done_q;
  logic [KINDS-1:0] head_left;
  logic [KINDS-1:0] head_pick;

  assign q_din = '{tick: hand_tick_q, session: h2_session_q, kinds: h2_due_q};

  tmb_fifo #(
      .T    (due_t),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk  (clk),
      .rst_n(rst_n),
      .push (h2_valid_q && (h2_due_q != '0)),
      .din  (q_din),
      .full (q_full),
      .pop  (q_pop),
      .dout (q_head),
      .empty(q_empty),
      .count(queue_count)
  );

  // One kind per transfer, lowest first
  assign head_left = q_head.kinds & ~head_done_q;
  assign head_pick = head_left & (~head_left + 1'b1);
  assign q_pop = exp_valid && exp_ready && (head_left == head_pick);

  if (HOLD >= MIN_TICK) begin : g_hold_check
    $error("tmb_timer: HOLD must be shorter than the shortest tick");
  end

  always_comb begin
    exp.session = q_head.session;
    exp.kind    = TMR_RETX;
    for (int k = KINDS - 1; k >= 0; k--) begin
      if (head_left[k]) exp.kind = tmb_timer_kind_e'(k);
    end
  end

  // Release point. An entry found in the current tick waits until cycle HOLD
  // of that tick, after the hand has visited a full slot, so the cycle of an
  // expiry depends only on its tick and the entries ahead of it.
  logic head_release;

  assign head_release = (q_head.tick != ts_q) || (tick_div_q >= 16'(unsigned'(HOLD)));
  assign exp_valid    = !q_empty && head_release;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_done_q <= '0;
    end else if (q_pop) begin
      head_done_q <= '0;
    end else if (exp_valid && exp_ready) begin
      head_done_q <= head_done_q | head_pick;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_exp_hold :
  assert property (@(posedge clk) disable iff (!rst_n) exp_valid && !exp_ready |=> exp_valid && $stable(
      exp
  ))
  else $error("tmb_timer: expiry changed before ready");

  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) h2_valid_q && (h2_due_q != '0) |-> !q_full)
  else $error("tmb_timer: expiry queue overflow");

  a_head_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) exp_valid |-> head_left != '0)
  else $error("tmb_timer: queue head without a due kind");

  a_cmd_delay :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && cmd.arm |->
      cmd.delay != '0 && !cmd.delay[TICK_W-1])
  else $error("tmb_timer: delay out of range");

  a_not_before_hold :
  assert property (@(posedge clk) disable iff (!rst_n) exp_valid && q_head.tick == ts_q |->
      tick_div_q >= 16'(unsigned'(HOLD)))
  else $error("tmb_timer: expiry presented before the hold of its tick");

  a_hand_not_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) (ts_q - hand_tick_q) < 32'h8000_0000)
  else $error("tmb_timer: hand ahead of the tick count");
`endif

endmodule
