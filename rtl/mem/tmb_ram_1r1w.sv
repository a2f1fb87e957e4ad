// =============================================================================
// tmb_ram_1r1w.sv : register-file wrapper over ASAP7 fakeregfile macros
// =============================================================================

module tmb_ram_1r1w #(
    parameter  int WIDTH      = 64,
    parameter  int DEPTH      = 64,
    // Depth of the table in the full-size build, which picks the macro
    parameter  int FULL_DEPTH = DEPTH,
    localparam int ADDR_W     = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata
);

  // A table shallower than one macro takes one macro with its upper words
  // unused, when it is too large for flops or when its full-size depth takes
  // a macro (a per-session table of the reduced build)
  localparam bit USE_128X64 = (WIDTH % 64 == 0) && (FULL_DEPTH % 128 == 0);
  localparam bit USE_64X64 = (WIDTH % 64 == 0) && !USE_128X64 &&
      ((FULL_DEPTH == 64) || ((FULL_DEPTH < 64) && (WIDTH * FULL_DEPTH > 4096)));
  localparam int MACRO_DEPTH = USE_128X64 ? 128 : 64;
  localparam int MACRO_AW = $clog2(MACRO_DEPTH);

  generate
    if (USE_128X64 || USE_64X64) begin : g_macro
      localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam int COLS = WIDTH / 64;
      localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

      logic [     63:0] row_rdata [ROWS][COLS];
      logic [ROW_W-1:0] row_sel_q;
      logic [ ROWS-1:0] row_re;
      logic [ ROWS-1:0] row_we;

      for (genvar r = 0; r < ROWS; r++) begin : g_row
        if (ROWS > 1) begin : g_sel
          assign row_re[r] = re && (raddr[ADDR_W-1-:ROW_W] == ROW_W'(unsigned'(r)));
          assign row_we[r] = we && (waddr[ADDR_W-1-:ROW_W] == ROW_W'(unsigned'(r)));
        end else begin : g_one
          assign row_re[r] = re;
          assign row_we[r] = we;
        end
        for (genvar c = 0; c < COLS; c++) begin : g_col
          if (USE_128X64) begin : g_128
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_re[r]),
                .raddr_in (MACRO_AW'(raddr)),
                .rdata_out(row_rdata[r][c]),
                .wen_in   (row_we[r]),
                .waddr_in (MACRO_AW'(waddr)),
                .wdata_in (wdata[c*64+:64]),
                .wmask_in ({64{1'b1}})
            );
          end else begin : g_64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_re[r]),
                .raddr_in (MACRO_AW'(raddr)),
                .rdata_out(row_rdata[r][c]),
                .wen_in   (row_we[r]),
                .waddr_in (MACRO_AW'(waddr)),
                .wdata_in (wdata[c*64+:64]),
                .wmask_in ({64{1'b1}})
            );
          end
        end
      end

      // Row select for read data
      always_ff @(posedge clk) begin
        if (re) begin
          if (ROWS > 1) row_sel_q <= raddr[ADDR_W-1-:ROW_W];
          else row_sel_q <= '0;
        end
      end

      always_comb begin
        for (int c = 0; c < COLS; c++) rdata[c*64+:64] = row_rdata[row_sel_q][c];
      end
    end else begin : g_flops
      logic [WIDTH-1:0] storage[DEPTH];

      always_ff @(posedge clk) begin
        if (we) storage[waddr] <= wdata;
        if (re) rdata <= storage[raddr];
      end
    end
  endgenerate

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    if (!USE_128X64 && !USE_64X64 && (WIDTH * DEPTH > 4096)) begin
      $error("tmb_ram_1r1w: %0d x %0d has no macro and is too large for flops", DEPTH, WIDTH);
    end
    if (DEPTH > FULL_DEPTH) begin
      $error("tmb_ram_1r1w: depth %0d above its full-size depth %0d", DEPTH, FULL_DEPTH);
    end
  end

  // A read of the address being written returns undefined data in the macro.
  a_no_read_write_collision :
  assert property (@(posedge clk) re && we |-> raddr != waddr)
  else $error("tmb_ram_1r1w: read and write of one address in one cycle");
`endif

endmodule
