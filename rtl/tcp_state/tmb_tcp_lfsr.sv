// =============================================================================
// tmb_tcp_lfsr.sv : free-running LFSR, sample gate, 4 us counter
// =============================================================================

module tmb_tcp_lfsr #(
    parameter logic [63:0] RESET_VALUE = 64'h5DEE_CE66_D1CE_4E5B
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        sample_req,
    output logic        sample_grant,
    output logic [31:0] sample,
    output logic [31:0] usec4,
    output logic [63:0] lfsr_state
);

  localparam int GAP = 64;
  localparam int GAP_W = $clog2(GAP + 1);
  localparam int HALF_SHORT = 1562;
  localparam int HALF_LONG = 1563;
  localparam int DIV_W = 11;

  logic [     63:0] state_q;
  logic [GAP_W-1:0] since_q;
  logic [DIV_W-1:0] div_q;
  logic             long_q;
  logic [     31:0] usec4_q;
  logic             div_end;

  assign lfsr_state   = state_q;
  assign sample       = state_q[31:0];
  assign sample_grant = sample_req && (since_q == GAP_W'(unsigned'(GAP)));
  assign usec4        = usec4_q;

  // Fibonacci shift, taps 64 45 31 14
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= RESET_VALUE;
    end else begin
      state_q <= {state_q[62:0], state_q[63] ^ state_q[44] ^ state_q[30] ^ state_q[13]};
    end
  end

  // Sample spacing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_q <= GAP_W'(GAP);
    end else if (sample_grant) begin
      since_q <= GAP_W'(1);
    end else if (since_q != GAP_W'(unsigned'(GAP))) begin
      since_q <= since_q + 1'b1;
    end
  end

  // 4 us counter: 1562 and 1563 cycles alternate
  assign div_end = long_q ? (div_q == DIV_W'(unsigned'(HALF_LONG - 1))) :
                                  (div_q == DIV_W'(unsigned'(HALF_SHORT - 1)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_q   <= '0;
      long_q  <= 1'b0;
      usec4_q <= '0;
    end else if (div_end) begin
      div_q   <= '0;
      long_q  <= !long_q;
      usec4_q <= usec4_q + 1'b1;
    end else begin
      div_q <= div_q + 1'b1;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_lfsr_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) state_q != '0)
  else $error("tmb_tcp_lfsr: state reached zero");

  a_sample_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) sample_grant |=> !sample_grant [* (GAP - 1)])
  else $error("tmb_tcp_lfsr: samples closer than 64 cycles");
`endif

endmodule
