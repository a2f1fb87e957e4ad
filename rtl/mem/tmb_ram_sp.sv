// =============================================================================
// tmb_ram_sp.sv : single-port RAM wrapper over ASAP7 fakeram macros
// =============================================================================

module tmb_ram_sp #(
    parameter  int WIDTH  = 256,
    parameter  int DEPTH  = 256,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // A RAM shallower than one macro but too large for flops (the reduced
  // build) takes one macro with its upper rows unused.
  localparam bit USE_256X256 = (WIDTH % 256 == 0) &&
      ((DEPTH % 256 == 0) || ((DEPTH < 256) && (WIDTH * DEPTH > 4096)));
  localparam bit USE_256X128 = (WIDTH == 128) && (DEPTH == 256);
  localparam bit USE_256X64 = (WIDTH == 64) && (DEPTH == 256);
  localparam bit USE_FLOPS = !USE_256X256 && !USE_256X128 && !USE_256X64;

  generate
    if (USE_256X256) begin : g_256x256
      localparam int ROWS = (DEPTH + 255) / 256;
      localparam int COLS = WIDTH / 256;
      localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

      logic [    255:0] row_rdata [ROWS][COLS];
      logic [ROW_W-1:0] row_sel_q;
      logic [ ROWS-1:0] row_ce;

      for (genvar r = 0; r < ROWS; r++) begin : g_row
        if (ROWS > 1) begin : g_sel
          assign row_ce[r] = ce && (addr[ADDR_W-1-:ROW_W] == ROW_W'(unsigned'(r)));
        end else begin : g_one
          assign row_ce[r] = ce;
        end
        for (genvar c = 0; c < COLS; c++) begin : g_col
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_ce[r]),
              .we_in  (we),
              .addr_in(8'(addr)),
              .wd_in  (wdata[c*256+:256]),
              .rd_out (row_rdata[r][c])
          );
        end
      end

      // Row select for read data
      always_ff @(posedge clk) begin
        if (ce && !we) begin
          if (ROWS > 1) row_sel_q <= addr[ADDR_W-1-:ROW_W];
          else row_sel_q <= '0;
        end
      end

      always_comb begin
        for (int c = 0; c < COLS; c++) rdata[c*256+:256] = row_rdata[row_sel_q][c];
      end
    end else if (USE_256X128) begin : g_256x128
      fakeram_256x128 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (USE_256X64) begin : g_256x64
      fakeram_256x64 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else begin : g_flops
      logic [WIDTH-1:0] storage[DEPTH];

      always_ff @(posedge clk) begin
        if (ce) begin
          if (we) storage[addr] <= wdata;
          else rdata <= storage[addr];
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    if (USE_FLOPS && (WIDTH * DEPTH > 4096)) begin
      $error("tmb_ram_sp: %0d x %0d has no macro and is too large for flops", DEPTH, WIDTH);
    end
  end

  a_addr_range :
  assert property (@(posedge clk) ce |-> (int'(addr) < DEPTH))
  else $error("tmb_ram_sp: address out of range");
`endif

endmodule
