// =============================================================================
// tmb_tx_bucket.sv : token bucket for one transmit class
// =============================================================================

module tmb_tx_bucket
  import tmb_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  tmb_bucket_t              cfg,
    input  logic                     charge_valid,
    input  logic        [FLEN_W-1:0] charge_len,
    output logic                     ok
);

  // Tokens are signed bytes in 16.16 fixed point with room below zero
  localparam int FRAC_W = 16;
  localparam int TOKEN_W = FRAC_W + 16 + 2;

  logic signed [TOKEN_W-1:0] tokens_q;
  logic signed [TOKEN_W-1:0] headroom_q;
  logic signed [TOKEN_W-1:0] rate_q;
  logic signed [TOKEN_W-1:0] limit_q;
  logic signed [TOKEN_W-1:0] charge;
  logic signed [TOKEN_W-1:0] tokens_d;
  logic                      unlimited_q;
  logic                      positive_q;
  logic                      full;

  logic signed [TOKEN_W-1:0] rate_copy_q;
  logic signed [TOKEN_W-1:0] limit_copy_q;
  logic                      unlimited_copy_q;

  // Configuration copies in two steps. The headroom subtraction works on the
  // first copy so that no adder follows the configuration input, and the
  // other values wait one more cycle to stay aligned with it. Reset loads the
  // reset configuration (rate 0, burst 0).
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unlimited_copy_q <= 1'b1;
      rate_copy_q      <= '0;
      limit_copy_q     <= '0;
      unlimited_q      <= 1'b1;
      rate_q           <= '0;
      limit_q          <= '0;
      headroom_q       <= '0;
    end else begin
      unlimited_copy_q <= (cfg.rate == '0);
      rate_copy_q      <= $signed(TOKEN_W'(cfg.rate));
      limit_copy_q     <= $signed(TOKEN_W'({cfg.burst, {FRAC_W{1'b0}}}));
      unlimited_q      <= unlimited_copy_q;
      rate_q           <= rate_copy_q;
      limit_q          <= limit_copy_q;
      headroom_q       <= limit_copy_q - rate_copy_q;
    end
  end

  assign charge = $signed(charge_valid ? TOKEN_W'({charge_len, {FRAC_W{1'b0}}}) : '0);

  // The saturation test runs on registers beside the adder
  assign full = (tokens_q >= headroom_q);

  always_comb begin
    if (unlimited_q) begin
      tokens_d = limit_q;
    end else if (full) begin
      tokens_d = limit_q - charge;
    end else begin
      tokens_d = tokens_q + rate_q - charge;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tokens_q   <= '0;
      positive_q <= 1'b0;
    end else begin
      tokens_q   <= tokens_d;
      positive_q <= (tokens_d > 0);
    end
  end

  // The grant reads only flops, so no configuration path reaches the sources' ready
  assign ok = unlimited_q || positive_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_tokens_capped :
  assert property (@(posedge clk) disable iff (!rst_n) tokens_q <= $past(limit_q))
  else $error("tmb_tx_bucket: tokens above burst");

  // tmb_tx_sched reads ok when it picks the class, one cycle before the
  // grant, and charges one cycle after the grant
  a_charge_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) charge_valid |-> $past(ok) || $past(ok, 2))
  else $error("tmb_tx_bucket: frame charged without tokens");
`endif

endmodule
