// =============================================================================
// tmb_timer_props.sv : expiry timing of one tmb_timer deadline
// =============================================================================

module tmb_timer_props
  import tmb_pkg::*;
#(
    parameter int SLOTS      = 64,
    parameter int MIN_TICK   = 128,
    parameter int HOLD       = 80,
    parameter int SESS_USED  = SESSIONS,
    parameter int MAX_DELAY  = 2 ** (TICK_W - 1) - 1,
    parameter int KINDS_USED = TIMER_KINDS,
    parameter int BOUND      = 2 * (2 * SESS_USED + 3) + 4 * TIMER_KINDS
) (
    input logic                            clk,
    // Assertions use rst_n in disable iff.
    // verilator lint_off SYNCASYNCNET
    input logic                            rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic            [         15:0] tick_cycles,
    input logic                            cmd_valid,
    input tmb_timer_cmd_t                  cmd,
    input logic                            exp_ready,
    input logic            [SESSION_W-1:0] track_session,
    input tmb_timer_kind_e                 track_kind
);

  localparam int WAIT_W = $clog2(BOUND + 1) + 1;

  tmb_glb_cfg_t          glb_cfg;
  logic                  exp_valid;
  tmb_timer_exp_t        exp;
  logic           [31:0] ts_now;

  always_comb begin
    glb_cfg             = '0;
    glb_cfg.tick_cycles = tick_cycles;
  end

  tmb_timer #(
      .SLOTS        (SLOTS),
      .MIN_TICK     (MIN_TICK),
      .HOLD         (HOLD),
      .SESSION_COUNT(SESS_USED)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .glb_cfg  (glb_cfg),
      .cmd_valid(cmd_valid),
      .cmd      (cmd),
      .exp_valid(exp_valid),
      .exp_ready(exp_ready),
      .exp      (exp),
      .ts_now   (ts_now)
  );

  // ===========================================================================
  // Reference timer
  // ===========================================================================

  // One timer, chosen by track_session and track_kind, is followed. Its last
  // arm is outstanding until its expiry is delivered or it is replaced. Once
  // the deadline is reached, a cancel or re-arm can still meet an expiry that
  // has already left the hand, so each such command allows one late expiry of
  // the replaced deadline, until BOUND cycles after the last of them.
  //
  // An expiry that arrives while a late one is allowed and the new deadline
  // is also reached can be either. It is counted as the late one, and the new
  // deadline may then still be delivered once more within its bound
  // (extra_q), so neither reading of it raises a false failure.
  logic              armed_q;
  logic [TICK_W-1:0] deadline_q;
  logic [       1:0] stale_q;
  logic [WAIT_W-1:0] stale_wait_q;
  logic              extra_q;
  logic [WAIT_W-1:0] wait_q;
  logic              reached;
  logic              owed;
  logic              track_cmd;
  logic              track_exp;
  logic              ambiguous;
  logic              legal_exp;
  logic [TICK_W-1:0] since_deadline;

  assign since_deadline = ts_now[TICK_W-1:0] - deadline_q;
  assign reached = armed_q && !since_deadline[TICK_W-1];
  assign owed = reached || extra_q;
  assign track_cmd = cmd_valid && (cmd.session == track_session) && (cmd.kind == track_kind);
  assign track_exp      = exp_valid && exp_ready && (exp.session == track_session) &&
      (exp.kind == track_kind);
  assign ambiguous = track_exp && reached && (stale_q != '0);
  assign legal_exp = owed || (stale_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q      <= 1'b0;
      deadline_q   <= '0;
      stale_q      <= '0;
      stale_wait_q <= '0;
      extra_q      <= 1'b0;
      wait_q       <= '0;
    end else begin
      // Delivery of the followed deadline, or of its second chance
      if (track_exp && stale_q == '0) begin
        armed_q <= 1'b0;
        extra_q <= 1'b0;
      end
      if (ambiguous) begin
        armed_q <= 1'b0;
        extra_q <= 1'b1;
      end

      // Late allowances, then commands
      if (stale_q != '0 && stale_wait_q != '1) stale_wait_q <= stale_wait_q + 1'b1;
      if (track_cmd && owed && !(track_exp && stale_q == '0)) begin
        if (stale_q != '1 || track_exp) stale_q <= stale_q + 2'd1 - 2'(track_exp);
        stale_wait_q <= '0;
      end else if (stale_q != '0 && stale_wait_q >= WAIT_W'(BOUND)) begin
        stale_q <= '0;
      end else if (track_exp && stale_q != '0) begin
        stale_q <= stale_q - 2'd1;
      end

      if (track_cmd) begin
        armed_q    <= cmd.arm;
        deadline_q <= ts_now[TICK_W-1:0] + cmd.delay;
        extra_q    <= 1'b0;
      end

      // Cycles since the deadline was reached, counted while exp_ready is
      // high. The second chance lapses at the bound.
      if (!owed || (track_exp && !ambiguous) || track_cmd) begin
        wait_q <= '0;
      end else if (exp_ready && wait_q != '1) begin
        wait_q <= wait_q + 1'b1;
      end
      if (extra_q && !track_cmd && wait_q >= WAIT_W'(BOUND - 1)) extra_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Command rules
  // ===========================================================================

  logic rule_delay;
  logic rule_session;

  assign rule_delay   = !cmd_valid || !cmd.arm ||
      (cmd.delay != '0 && 32'(cmd.delay) <= 32'(MAX_DELAY));
  assign rule_session = !cmd_valid || ((int'(cmd.session) < SESS_USED) &&
      (int'(cmd.kind) < KINDS_USED));

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // An expiry of the followed timer is delivered only when its deadline has
  // been reached, or as the one late expiry of a replaced deadline. The
  // delivery clears the timer, so it is delivered exactly once. A reached
  // deadline is delivered within BOUND cycles with exp_ready high.
`ifdef FORMAL
  logic first_q = 1'b1;
  logic [SESSION_W-1:0] track_session_q;
  tmb_timer_kind_e track_kind_q;
  logic [15:0] tick_cycles_q;

  always_ff @(posedge clk) begin
    first_q         <= 1'b0;
    track_session_q <= track_session;
    track_kind_q    <= track_kind;
    tick_cycles_q   <= tick_cycles;
  end

  always_comb begin
    if (first_q) assume (!rst_n);
    if (!first_q) assume (track_session == track_session_q);
    if (!first_q) assume (track_kind == track_kind_q);
    if (!first_q) assume (tick_cycles == tick_cycles_q);
    assume (tick_cycles <= 16'(MIN_TICK));
    assume (int'(track_session) < SESS_USED);
    assume (int'(track_kind) < KINDS_USED);
    if (rst_n) begin
      assume (rule_delay);
      assume (rule_session);
      if (track_exp) assert (legal_exp);
    end
  end
`else
  m_delay :
  assume property (@(posedge clk) disable iff (!rst_n) rule_delay);

  m_session :
  assume property (@(posedge clk) disable iff (!rst_n) rule_session);

  a_never_early :
  assert property (@(posedge clk) disable iff (!rst_n) track_exp |-> legal_exp);

  a_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !reached || wait_q < WAIT_W'(BOUND));

  c_delivered :
  cover property (@(posedge clk) disable iff (!rst_n) track_exp && stale_q == '0);

  c_stale_delivered :
  cover property (@(posedge clk) disable iff (!rst_n) track_exp && stale_q != '0);
`endif

endmodule
