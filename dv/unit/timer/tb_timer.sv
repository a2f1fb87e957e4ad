// =============================================================================
// tb_timer.sv : timer wheel unit test against a deadline model
// =============================================================================

module tb_timer;
  import tmb_pkg::*;

  localparam int KINDS = TIMER_KINDS;
  localparam int TICK = 128;
  // An expiry of the current tick is held to cycle HOLD of the tick. With
  // ready held high the expiries of one tick follow one per cycle.
  localparam int HOLD = 80;
  localparam int MAX_LATENCY = HOLD + 64;

  logic                  clk = 1'b0;
  logic                  rst_n = 1'b0;
  tmb_glb_cfg_t          glb_cfg;
  logic                  cmd_valid;
  tmb_timer_cmd_t        cmd;
  logic                  exp_valid;
  logic                  exp_ready;
  tmb_timer_exp_t        exp;
  logic           [31:0] ts_now;

  always #1 clk = !clk;

  tmb_timer u_dut (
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
  // Model
  // ===========================================================================

  bit          armed         [SESSIONS]                                        [KINDS];
  int unsigned deadline      [SESSIONS]                                        [KINDS];
  longint      cyc;
  longint      tick_cycle    [int unsigned];  // first cycle of each tick value
  int          fired;
  int          errors;
  bit          ready_random;
  bit          check_latency;
  longint      last_fire     [SESSIONS]                                        [KINDS];

  task automatic fail(string msg);
    $display("ERROR @%0d: %s", cyc, msg);
    errors++;
  endtask

  // Expiries and ts_now
  always @(posedge clk) begin
    if (!rst_n) begin
      cyc <= 0;
    end else begin
      cyc <= cyc + 1;
      if (!tick_cycle.exists(ts_now)) tick_cycle[ts_now] = cyc;
      if (exp_valid && exp_ready) begin
        int s;
        int k;
        s = int'(exp.session);
        k = int'(exp.kind);
        if (!armed[s][k]) begin
          fail($sformatf("expiry of session %0d kind %0d that is not armed", s, k));
        end else if (ts_now < deadline[s][k]) begin
          fail($sformatf(
               "early expiry s%0d k%0d at tick %0d, deadline %0d", s, k, ts_now, deadline[s][k]));
        end else if (ts_now == deadline[s][k] && cyc - tick_cycle[ts_now] < HOLD) begin
          fail($sformatf(
               "expiry s%0d k%0d at cycle %0d of its tick, before the hold", s, k,
               cyc - tick_cycle[ts_now]));
        end else if (check_latency && cyc - tick_cycle[deadline[s][k]] > MAX_LATENCY) begin
          fail($sformatf(
               "late expiry s%0d k%0d: %0d cycles after its tick",
               s,
               k,
               cyc - tick_cycle[deadline[s][k]]
               ));
        end
        armed[s][k] = 1'b0;
        last_fire[s][k] = cyc - tick_cycle[deadline[s][k]];
        fired++;
      end
    end
  end

  always @(negedge clk) exp_ready <= ready_random ? ($urandom_range(0, 3) == 0) : 1'b1;

  task automatic send(int s, int k, bit arm, int delay);
    @(negedge clk);
    cmd_valid   = 1'b1;
    cmd.session = SESSION_W'(s);
    cmd.kind    = tmb_timer_kind_e'(k);
    cmd.arm     = arm;
    cmd.delay   = TICK_W'(delay);
    // The command takes the tick count of its own cycle
    if (arm) begin
      armed[s][k]    = 1'b1;
      deadline[s][k] = ts_now + delay;
    end else begin
      armed[s][k] = 1'b0;
    end
    @(negedge clk);
    cmd_valid = 1'b0;
  endtask

  // One arm in every cycle for a number of cycles
  task automatic send_burst(int s, int k, int cycles, int delay);
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk);
      cmd_valid      = 1'b1;
      cmd.session    = SESSION_W'(s);
      cmd.kind       = tmb_timer_kind_e'(k);
      cmd.arm        = 1'b1;
      cmd.delay      = TICK_W'(delay);
      armed[s][k]    = 1'b1;
      deadline[s][k] = ts_now + delay;
    end
    @(negedge clk);
    cmd_valid = 1'b0;
  endtask

  task automatic wait_ticks(int n);
    repeat (n * TICK) @(posedge clk);
  endtask

  task automatic expect_all_fired(string what);
    for (int s = 0; s < SESSIONS; s++) begin
      for (int k = 0; k < KINDS; k++) begin
        if (armed[s][k] && deadline[s][k] + 2 < ts_now) begin
          fail(
              $sformatf(
              "%s: s%0d k%0d deadline %0d never fired (now %0d)", what, s, k, deadline[s][k], ts_now
              ));
          armed[s][k] = 1'b0;
        end
      end
    end
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    for (int s = 0; s < SESSIONS; s++) for (int k = 0; k < KINDS; k++) armed[s][k] = 1'b0;
    tick_cycle.delete();
    rst_n = 1'b1;
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  initial begin
    int fired_start;
    glb_cfg             = '0;
    glb_cfg.tick_cycles = 16'd20;  // below the floor, so 128 cycles
    cmd_valid           = 1'b0;
    cmd                 = '0;
    errors              = 0;
    fired               = 0;
    ready_random        = 1'b0;
    check_latency       = 1'b1;
    for (int s = 0; s < SESSIONS; s++) for (int k = 0; k < KINDS; k++) armed[s][k] = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Command in the first cycle after reset
    send(3, 0, 1'b1, 2);

    // Tick length floor
    begin
      longint c0;
      int unsigned t0;
      wait_ticks(1);
      @(posedge clk);
      t0 = ts_now;
      c0 = cyc;
      while (ts_now == t0) @(posedge clk);
      c0 = cyc;
      t0 = ts_now;
      while (ts_now == t0) @(posedge clk);
      if (cyc - c0 != TICK) fail($sformatf("tick length %0d, expected %0d", cyc - c0, TICK));
    end

    // Arm, cancel and re-arm
    send(1, 0, 1'b1, 5);
    send(2, 1, 1'b1, 5);
    send(2, 1, 1'b0, 0);
    send(4, 3, 1'b1, 3);
    send(4, 3, 1'b1, 9);
    send(5, 4, 1'b1, 1);
    wait_ticks(12);
    expect_all_fired("arm and cancel");

    // Exact cycles: one expiry alone, then three sessions and two kinds due
    // in one tick, in session and kind order from the hold on
    send(9, 2, 1'b1, 4);
    wait_ticks(6);
    expect_all_fired("single expiry");
    if (last_fire[9][2] != HOLD) fail($sformatf("single expiry at cycle %0d of its tick", last_fire[9][2]));
    begin
      int unsigned due;
      due = ts_now + 4;
      send(7, 3, 1'b1, int'(due - ts_now));
      send(2, 1, 1'b1, int'(due - ts_now));
      send(2, 0, 1'b1, int'(due - ts_now));
      send(5, 4, 1'b1, int'(due - ts_now));
      wait_ticks(6);
      expect_all_fired("one tick");
      if (last_fire[2][0] != HOLD || last_fire[2][1] != HOLD + 1 || last_fire[5][4] != HOLD + 2 ||
          last_fire[7][3] != HOLD + 3) begin
        fail($sformatf("expiries of one tick at cycles %0d %0d %0d %0d", last_fire[2][0],
                       last_fire[2][1], last_fire[5][4], last_fire[7][3]));
      end
    end

    // Deadlines beyond one turn
    send(6, 2, 1'b1, 64);
    send(7, 2, 1'b1, 130);
    send(8, 0, 1'b1, 200);
    send(8, 1, 1'b1, 72);
    wait_ticks(205);
    expect_all_fired("beyond one turn");

    // Arms of the session the hand reads, in every cycle across its slot
    begin
      int unsigned due;
      due = ts_now + 3;
      for (int s = 0; s < 4; s++) send(s, 0, 1'b1, int'(due - ts_now));
      while (ts_now != due - 1 || u_dut.tick_div_q < 16'(TICK - 8)) @(posedge clk);
      send_burst(0, 1, 3 * MAX_LATENCY, 100);
      wait_ticks(102);
      expect_all_fired("arms of the visited session");
    end

    // Every session and kind in one slot with a stalled consumer
    ready_random  = 1'b1;
    check_latency = 1'b0;
    fired_start   = fired;
    for (int s = 0; s < SESSIONS; s++) begin
      for (int k = 0; k < KINDS; k++) send(s, k, 1'b1, 10 - (k % 2));
    end
    wait_ticks(20);
    expect_all_fired("backpressure");
    if (fired - fired_start != SESSIONS * KINDS) begin
      fail($sformatf(
           "backpressure: %0d expiries, expected %0d", fired - fired_start, SESSIONS * KINDS));
    end

    // Random traffic
    ready_random  = 1'b0;
    check_latency = 1'b1;
    for (int i = 0; i < 3000; i++) begin
      int rs;
      int rk;
      rs = int'($urandom_range(0, SESSIONS - 1));
      rk = int'($urandom_range(0, KINDS - 1));
      // Skip a kind whose old deadline is about to fire, to avoid racing it
      if (!(armed[rs][rk] && deadline[rs][rk] <= ts_now + 1)) begin
        if ($urandom_range(0, 4) == 0) send(rs, rk, 1'b0, 0);
        else send(rs, rk, 1'b1, int'($urandom_range(1, 150)));
      end
      repeat ($urandom_range(0, 40)) @(posedge clk);
    end
    wait_ticks(160);
    expect_all_fired("random");

    // Reset in mid-traffic, then use at once
    for (int s = 0; s < 16; s++) send(s, 0, 1'b1, 2);
    repeat (100) @(posedge clk);
    do_reset();
    send(9, 4, 1'b1, 3);
    wait_ticks(6);
    expect_all_fired("after reset");
    if (u_dut.ts_now > 10) fail("tick count not cleared by reset");

    if (errors == 0) $display("PASS tb_timer (%0d expiries checked)", fired);
    else $fatal(1, "FAIL tb_timer: %0d errors", errors);
    $finish;
  end

  initial begin
    #20_000_000;
    $fatal(1, "FAIL tb_timer: timeout");
  end

endmodule
