// =============================================================================
// tmb_retx_capture_wrap.sv : capture with registered bank ports
// =============================================================================

// The 32 RAM macros stay outside. Their read data enters through flops and
// the bank enables, addresses and write data end in flops, so the macro
// delay, the bank port select and the row select of tmb_ram_sp are left to a
// margin on these paths.
module tmb_retx_capture_wrap
  import tmb_pkg::*;
  import tmb_retx_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  cap_valid,
    input  tmb_cap_t                              cap,
    output logic                                  cap_done_valid,
    output tmb_cap_done_t                         cap_done,
    input  logic          [BANKS-1:0][WORD_W-1:0] bank_rdata_in,
    output logic          [BANKS-1:0]             bank_en_q,
    output logic          [BANKS-1:0]             bank_busy,
    output logic          [BANKS-1:0]             bank_we_q,
    output logic          [BANKS-1:0][ ROW_W-1:0] bank_addr_q,
    output logic          [BANKS-1:0][WORD_W-1:0] bank_wdata_q
);

  // ===========================================================================
  // Registered banks
  // ===========================================================================

  logic [BANKS-1:0][WORD_W-1:0] bank_rdata_q;
  logic [BANKS-1:0]             bank_en;
  logic [BANKS-1:0]             bank_we;
  logic [BANKS-1:0][ ROW_W-1:0] bank_addr;
  logic [BANKS-1:0][WORD_W-1:0] bank_wdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_en_q <= '0;
    end else begin
      bank_en_q <= bank_en;
    end
  end

  always_ff @(posedge clk) begin
    bank_rdata_q <= bank_rdata_in;
    bank_we_q    <= bank_we;
    bank_addr_q  <= bank_addr;
    bank_wdata_q <= bank_wdata;
  end

  // ===========================================================================
  // Capture
  // ===========================================================================

  tmb_retx_capture u_capture (
      .clk           (clk),
      .rst_n         (rst_n),
      .cap_valid     (cap_valid),
      .cap           (cap),
      .cap_done_valid(cap_done_valid),
      .cap_done      (cap_done),
      .bank_rdata    (bank_rdata_q),
      .bank_en       (bank_en),
      .bank_busy     (bank_busy),
      .bank_we       (bank_we),
      .bank_addr     (bank_addr),
      .bank_wdata    (bank_wdata)
  );

endmodule
