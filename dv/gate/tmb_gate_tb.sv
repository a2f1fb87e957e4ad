// =============================================================================
// tmb_gate_tb.sv : reset from X and ID read of the tmb_top netlist
// =============================================================================

`timescale 1ns / 1ps

module tmb_gate_tb;

  localparam real         HalfPeriod  = 1.28;
  localparam int          ResetCycles = 8;
  localparam int          IdleCycles  = 64;
  localparam int          ApbTimeout  = 32;
  localparam logic [31:0] IdValue     = 32'h544D0100;
  localparam logic [63:0] IdleTxd     = 64'h0707070707070707;
  localparam logic [7:0]  IdleTxc     = 8'hFF;

  logic        clk;
  logic        rst_n;
  logic        psel;
  logic        penable;
  logic [15:0] paddr;

  logic [63:0] xgmii_txd;
  logic [7:0]  xgmii_txc;
  logic        ord_req_tready;
  logic        ord_fld_tready;
  logic        ord_dec_tready;
  logic        ord_sts_tvalid;
  logic [66:0] ord_sts_tdata;
  logic        rxp_tvalid;
  logic        htx_tready;
  logic        hrx_tvalid;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;

  int errors;
  int checks;

  // Netlist
  tmb_top u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .xgmii_txd     (xgmii_txd),
      .xgmii_txc     (xgmii_txc),
      .xgmii_rxd     (IdleTxd),
      .xgmii_rxc     (IdleTxc),
      .ord_req_tvalid(1'b0),
      .ord_req_tready(ord_req_tready),
      .ord_req_tdata ('0),
      .ord_fld_tvalid(1'b0),
      .ord_fld_tready(ord_fld_tready),
      .ord_fld_tdata ('0),
      .ord_dec_tvalid(1'b0),
      .ord_dec_tready(ord_dec_tready),
      .ord_dec_tdata ('0),
      .ord_sts_tvalid(ord_sts_tvalid),
      .ord_sts_tdata (ord_sts_tdata),
      .rxp_tvalid    (rxp_tvalid),
      .rxp_tready    (1'b1),
      .rxp_tdata     (),
      .rxp_tkeep     (),
      .rxp_tlast     (),
      .rxp_tuser     (),
      .htx_tvalid    (1'b0),
      .htx_tready    (htx_tready),
      .htx_tdata     ('0),
      .htx_tkeep     ('0),
      .htx_tlast     (1'b0),
      .htx_tuser     ('0),
      .hrx_tvalid    (hrx_tvalid),
      .hrx_tready    (1'b1),
      .hrx_tdata     (),
      .hrx_tkeep     (),
      .hrx_tlast     (),
      .hrx_tuser     (),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (1'b0),
      .paddr         (paddr),
      .pwdata        ('0),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .irq           (irq)
  );

  // Clock
  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  // Checks
  task automatic expect_true(input logic condition, input string what);
    checks++;
    if (condition !== 1'b1) begin
      errors++;
      $display("FAIL %0t: %s", $time, what);
    end
  endtask

  // Icarus misreads $isunknown of a wide concatenation, so X is found by
  // reduction of a copy instead.
  // The valid bits of the order status are adm_valid, start_valid and
  // end_valid of tmb_ord_sts_t.
  task automatic check_known(input string when);
    logic [12:0] control;
    logic [71:0] xgmii;
    control = {ord_req_tready, ord_fld_tready, ord_dec_tready, ord_sts_tvalid, rxp_tvalid,
               htx_tready, hrx_tvalid, pready, pslverr, irq, ord_sts_tdata[66],
               ord_sts_tdata[53], ord_sts_tdata[44]};
    xgmii   = {xgmii_txd, xgmii_txc};
    expect_true((^control) !== 1'bx, $sformatf("control outputs %b unknown %s", control, when));
    expect_true((^xgmii) !== 1'bx, $sformatf("XGMII TX %h unknown %s", xgmii, when));
  endtask

  task automatic check_reset_state();
    check_known("in reset");
    expect_true({ord_req_tready, ord_fld_tready, ord_dec_tready, htx_tready} == '0,
                "tready high in reset");
    expect_true({pready, ord_sts_tvalid, rxp_tvalid, hrx_tvalid, irq} == '0,
                "pready, tvalid or irq high in reset");
    expect_true(xgmii_txd == IdleTxd && xgmii_txc == IdleTxc, "XGMII TX not idle in reset");
  endtask

  // Sequence
  initial begin
    errors  = 0;
    checks  = 0;
    psel    = 1'b0;
    penable = 1'b0;
    paddr   = '0;

    // Every flop starts at X and rst_n is unknown until the first edge
    rst_n   = 1'bx;
    @(posedge clk);
    rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    #(HalfPeriod / 2);
    check_reset_state();

    // Release
    @(negedge clk);
    rst_n = 1'b1;
    repeat (IdleCycles) begin
      @(negedge clk);
      check_known("after reset");
    end
    expect_true(xgmii_txd == IdleTxd && xgmii_txc == IdleTxc, "XGMII TX not idle after reset");
    expect_true({ord_sts_tvalid, rxp_tvalid, hrx_tvalid} == '0, "tvalid high on an idle port");
    expect_true(ord_req_tready === 1'b1, "order request tready low after the session table sweep");

    // ID register read
    paddr = 16'h0000;
    psel  = 1'b1;
    @(negedge clk);
    penable = 1'b1;
    for (int cycle = 0; cycle < ApbTimeout; cycle++) begin
      #(HalfPeriod / 2);
      check_known("in the APB read");
      if (pready === 1'b1) break;
      @(negedge clk);
    end
    expect_true(pready === 1'b1, "APB read of ID got no pready");
    expect_true(prdata === IdValue, $sformatf("ID read 0x%08x, expected 0x%08x", prdata, IdValue));
    expect_true(pslverr === 1'b0, "ID read returned pslverr");
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;

    if (errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED: %0d of %0d checks", errors, checks);
    $finish;
  end

endmodule
