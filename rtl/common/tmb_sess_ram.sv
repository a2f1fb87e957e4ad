// =============================================================================
// tmb_sess_ram.sv : per-session table in register files
// =============================================================================

module tmb_sess_ram
  import tmb_pkg::*;
#(
    parameter  type T          = logic [63:0],
    parameter  int  ENTRIES    = SESSIONS,
    parameter  int  READS      = 1,
    parameter  T    RESET      = T'('0),
    // A read port whose reads never meet a write of their session can leave
    // out the bypass, which takes its select off the read data path
    parameter  logic [READS-1:0] BYPASS = '1,
    // Copies of the bypass select flag, each driving its own slice of the
    // read data, for a port whose data bits are spread over the die
    parameter  int  HIT_COPIES = 1,
    localparam int  INDEX_W    = (ENTRIES > 1) ? $clog2(ENTRIES) : 1
) (
    input  logic                           clk,
    input  logic                           rst_n,
    output logic                           ready,
    input  logic                           wr_valid,
    input  logic [  INDEX_W-1:0]           wr_session,
    input  T                               wr_data,
    input  logic [    READS-1:0]           rd_valid,
    input  logic [    READS-1:0][INDEX_W-1:0] rd_session,
    output T     [    READS-1:0]           rd_data
);

  localparam int DATA_W = $bits(T);
  localparam int RAM_W = ((DATA_W + 63) / 64) * 64;

  if (HIT_COPIES < 1 || HIT_COPIES > 4 || HIT_COPIES > DATA_W) begin : g_copies_check
    $error("tmb_sess_ram: HIT_COPIES must be 1 to 4 and at most the record width");
  end

  // ===========================================================================
  // Reset sweep
  // ===========================================================================

  // Register file contents are not reset, so every entry is written with its
  // reset record, one per cycle, before the table is ready
  logic               sweeping_q;
  logic [INDEX_W-1:0] sweep_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweeping_q <= 1'b1;
      sweep_q    <= '0;
    end else if (sweeping_q) begin
      sweep_q <= sweep_q + INDEX_W'(1);
      if (32'(sweep_q) == 32'(unsigned'(ENTRIES - 1))) sweeping_q <= 1'b0;
    end
  end

  assign ready = !sweeping_q;

  // ===========================================================================
  // Write port
  // ===========================================================================

  logic               ram_we;
  logic [INDEX_W-1:0] ram_waddr;
  logic [  RAM_W-1:0] ram_wdata;

  always_comb begin
    ram_we    = sweeping_q || wr_valid;
    ram_waddr = sweeping_q ? sweep_q : wr_session;
    ram_wdata = RAM_W'(sweeping_q ? RESET : wr_data);
  end

  // ===========================================================================
  // Read ports
  // ===========================================================================

  // One register file per read port, all written alike. A read that meets a
  // write of its session in the same cycle takes the written record from a
  // register at the output, because the register file returns undefined data
  // for a read of the address being written. The register loads in every
  // cycle, so neither the late read index nor the write valid reaches its
  // enables. The write valid arrives late from the owner and would otherwise
  // fan out to every bit of the record. A table whose ports all lack the
  // bypass leaves the register unread, and synthesis removes it.
  // verilator lint_off UNUSEDSIGNAL
  T bypass_q;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bypass_q <= RESET;
    else bypass_q <= wr_data;
  end

  for (genvar r = 0; r < READS; r++) begin : g_read
    logic             hit;
    // The padding above the record is written as zero and never read
    // verilator lint_off UNUSEDSIGNAL
    logic [RAM_W-1:0] ram_rdata;
    // verilator lint_on UNUSEDSIGNAL

    assign hit = BYPASS[r] && wr_valid && (wr_session == rd_session[r]);

    tmb_ram_1r1w #(
        .WIDTH     (RAM_W),
        .DEPTH     (ENTRIES),
        .FULL_DEPTH(ENTRIES * FULL_SESSIONS / SESSIONS)
    ) u_ram (
        .clk  (clk),
        .re   (rd_valid[r] && !hit && !sweeping_q),
        .raddr(rd_session[r]),
        .rdata(ram_rdata),
        .we   (ram_we),
        .waddr(ram_waddr),
        .wdata(ram_wdata)
    );

    if (BYPASS[r] && HIT_COPIES == 1) begin : g_bypass
      logic hit_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) hit_q <= 1'b0;
        else if (rd_valid[r]) hit_q <= hit;
      end

      assign rd_data[r] = hit_q ? bypass_q : T'(ram_rdata[DATA_W-1:0]);
    end else if (BYPASS[r]) begin : g_bypass_copies
      // Synthesis merges flops with the same inputs, so each copy has its own
      // reset value and polarity. The value after reset selects nothing that
      // is used, because the data of a port is defined only after its first
      // read.
      logic [HIT_COPIES-1:0] hit_copy;
      logic [    DATA_W-1:0] bypass_bits;
      logic [    DATA_W-1:0] read_bits;

      for (genvar c = 0; c < HIT_COPIES; c++) begin : g_copy
        localparam logic INVERT = (c % 2) == 1;
        localparam logic PRESET = c >= 2;
        logic hit_q;

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) hit_q <= PRESET;
          else if (rd_valid[r]) hit_q <= hit ^ INVERT;
        end

        assign hit_copy[c] = hit_q ^ INVERT;
      end

      assign bypass_bits = DATA_W'(bypass_q);

      for (genvar b = 0; b < DATA_W; b++) begin : g_bit
        assign read_bits[b] = hit_copy[b*HIT_COPIES/DATA_W] ? bypass_bits[b] : ram_rdata[b];
      end

      assign rd_data[r] = T'(read_bits);
    end else begin : g_direct
      assign rd_data[r] = T'(ram_rdata[DATA_W-1:0]);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_no_write_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) sweeping_q |-> !wr_valid)
  else $error("tmb_sess_ram: write before the reset sweep ended");

  a_no_read_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) sweeping_q |-> rd_valid == '0)
  else $error("tmb_sess_ram: read before the reset sweep ended");

  a_session_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid |-> 32'(wr_session) < 32'(unsigned'(ENTRIES)))
  else $error("tmb_sess_ram: write to a session outside the table");

  // Flop model of the table, to check every registered read against
  T model[ENTRIES];

  always_ff @(posedge clk) begin
    if (ram_we) model[ram_waddr] <= T'(ram_wdata[DATA_W-1:0]);
  end

  for (genvar r = 0; r < READS; r++) begin : g_read_check
    if (!BYPASS[r]) begin : g_no_meet
      a_read_no_write :
      assert property (@(posedge clk) disable iff (!rst_n)
          rd_valid[r] && wr_valid |-> rd_session[r] != wr_session)
      else $error("tmb_sess_ram: read without bypass met a write of its session");
    end

    logic check_q;
    T     expect_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        check_q <= 1'b0;
      end else begin
        check_q <= !sweeping_q && rd_valid[r];
        if (ram_we && ram_waddr == rd_session[r]) expect_q <= T'(ram_wdata[DATA_W-1:0]);
        else expect_q <= model[rd_session[r]];
      end
    end

    a_read_current :
    assert property (@(posedge clk) disable iff (!rst_n) check_q |-> rd_data[r] == expect_q)
    else $error("tmb_sess_ram: registered read differs from the entry");
  end
`endif

endmodule
