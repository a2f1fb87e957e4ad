// =============================================================================
// tmb_retx_bank.sv : one retransmit bank with capture priority
// =============================================================================

module tmb_retx_bank
  import tmb_retx_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              cap_en,
    input  logic              cap_we,
    input  logic [ ROW_W-1:0] cap_addr,
    input  logic [WORD_W-1:0] cap_wdata,
    input  logic              rd_en,
    input  logic [ ROW_W-1:0] rd_addr,
    output logic [WORD_W-1:0] rdata
);

  // A reduced build has fewer rows than the smallest macro, so the RAM is
  // kept at 256 rows and the rows above the sessions stay unused.
  localparam int RAM_DEPTH = (BANK_DEPTH < 256) ? 256 : BANK_DEPTH;
  localparam int RAM_ADDR_W = $clog2(RAM_DEPTH);

  logic                  ram_ce;
  logic                  ram_we;
  logic [RAM_ADDR_W-1:0] ram_addr;

  // Port select
  assign ram_ce   = cap_en || rd_en;
  assign ram_we   = cap_en && cap_we;
  assign ram_addr = RAM_ADDR_W'(cap_en ? cap_addr : rd_addr);

  tmb_ram_sp #(
      .WIDTH(WORD_W),
      .DEPTH(RAM_DEPTH)
  ) u_ram (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(cap_wdata),
      .rdata(rdata)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The reader looks at the capture busy flags before it issues, so a read
  // that meets a capture access is a scheduling fault, not an arbitration case.
  a_capture_priority :
  assert property (@(posedge clk) disable iff (!rst_n) !(cap_en && rd_en))
  else $error("tmb_retx_bank: retransmit read issued into a capture cycle");
`endif

endmodule
