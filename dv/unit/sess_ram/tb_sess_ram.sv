// =============================================================================
// tb_sess_ram.sv : unit testbench of tmb_sess_ram
// =============================================================================

module tb_sess_ram;
  import tmb_pkg::*;

  typedef struct packed {
    logic [47:0] mac;
    logic [31:0] ip;
    logic [15:0] port;
    logic [2:0]  mode;
  } rec_t;

  localparam int READS = 2;
  localparam rec_t RESET = '{mac: 48'h0200_0000_0001, ip: '0, port: 16'd1, mode: 3'd7};

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cyc = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cyc <= cyc + 1;

  logic                             ready;
  logic                             wr_valid;
  logic [SESSION_W-1:0]             wr_session;
  rec_t                             wr_data;
  logic [    READS-1:0]             rd_valid;
  logic [    READS-1:0][SESSION_W-1:0] rd_session;
  rec_t [    READS-1:0]             rd_data;

  tmb_sess_ram #(
      .T      (rec_t),
      .ENTRIES(SESSIONS),
      .READS  (READS),
      .RESET  (RESET)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .ready     (ready),
      .wr_valid  (wr_valid),
      .wr_session(wr_session),
      .wr_data   (wr_data),
      .rd_valid  (rd_valid),
      .rd_session(rd_session),
      .rd_data   (rd_data)
  );

  // ===========================================================================
  // Reference table and checks
  // ===========================================================================

  int   errors = 0;
  int   reads = 0;
  int   bypassed = 0;
  int   next_cycle = 0;
  rec_t ref_table[SESSIONS];
  rec_t expect_q[READS];
  logic check_q[READS];
  logic last_wr_valid = 1'b0;
  logic [SESSION_W-1:0] last_wr_session;

  task automatic fail(input string what);
    $display("ERROR cycle %0d: %s", cyc, what);
    errors++;
    if (errors > 20) $fatal(1, "tb_sess_ram: too many errors");
  endtask

  // A read returns the table after the writes of its own cycle
  always @(posedge clk) begin
    if (rst_n && ready) begin
      for (int r = 0; r < READS; r++) begin
        if (check_q[r]) begin
          reads++;
          if (rd_data[r] !== expect_q[r]) fail($sformatf("port %0d read %h, expected %h", r, rd_data[r], expect_q[r]));
        end
        check_q[r] = rd_valid[r];
        expect_q[r] = (wr_valid && wr_session == rd_session[r]) ? wr_data : ref_table[rd_session[r]];
        if (rd_valid[r] && wr_valid && wr_session == rd_session[r]) bypassed++;
        if (rd_valid[r] && last_wr_valid && last_wr_session == rd_session[r]) next_cycle++;
      end
      if (wr_valid) ref_table[wr_session] = wr_data;
      last_wr_valid   = wr_valid;
      last_wr_session = wr_session;
    end else begin
      last_wr_valid = 1'b0;
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  task automatic drive_random(input int cycles, input int hot);
    repeat (cycles) begin
      @(negedge clk);
      wr_valid   = ($urandom_range(0, 99) < 60);
      wr_session = SESSION_W'(hot ? $urandom_range(0, 1) : $urandom_range(0, SESSIONS - 1));
      wr_data    = rec_t'({$urandom, $urandom, $urandom});
      for (int r = 0; r < READS; r++) begin
        rd_valid[r]   = ($urandom_range(0, 99) < 70);
        rd_session[r] = SESSION_W'(hot ? $urandom_range(0, 1) : $urandom_range(0, SESSIONS - 1));
      end
    end
  endtask

  task automatic go_idle();
    @(negedge clk);
    wr_valid = 1'b0;
    rd_valid = '0;
  endtask

  task automatic reset_for(input int cycles);
    rst_n = 1'b0;
    for (int r = 0; r < READS; r++) check_q[r] = 1'b0;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // The sweep takes the first SESSIONS cycles after reset
  task automatic check_sweep();
    int waited = 0;
    while (!ready) begin
      waited++;
      @(negedge clk);
      if (waited > SESSIONS + 2) begin
        fail("ready did not rise after the sweep");
        break;
      end
    end
    if (waited != SESSIONS) fail($sformatf("sweep took %0d cycles, expected %0d", waited, SESSIONS));
    for (int s = 0; s < SESSIONS; s++) ref_table[s] = RESET;
  endtask

  initial begin
    wr_valid   = 1'b0;
    wr_session = '0;
    wr_data    = '0;
    rd_valid   = '0;
    rd_session = '0;
    for (int r = 0; r < READS; r++) check_q[r] = 1'b0;

    reset_for(3);
    check_sweep();

    // Every entry reads back its reset record
    for (int s = 0; s < SESSIONS; s++) begin
      @(negedge clk);
      rd_valid   = '1;
      rd_session = {READS{SESSION_W'(s)}};
    end
    go_idle();

    drive_random(4000, 0);
    drive_random(4000, 1);
    go_idle();

    // Reset in mid-traffic, then a read and a write in the first cycle after the sweep
    drive_random(97, 0);
    @(negedge clk);
    rst_n = 1'b0;
    go_idle();
    reset_for(2);
    check_sweep();
    @(negedge clk);
    wr_valid   = 1'b1;
    wr_session = SESSION_W'(5);
    wr_data    = rec_t'(123);
    rd_valid   = '1;
    rd_session = {SESSION_W'(5), SESSION_W'(6)};
    go_idle();
    drive_random(2000, 1);
    go_idle();
    repeat (3) @(negedge clk);

    if (bypassed == 0) fail("no read met a write of its session in the same cycle");
    if (next_cycle == 0) fail("no read followed a write of its session in the next cycle");
    if (errors != 0) $fatal(1, "tb_sess_ram: %0d errors", errors);
    $display("PASS tb_sess_ram (%0d reads, %0d met a write, %0d followed one)", reads, bypassed,
             next_cycle);
    $finish;
  end

endmodule
