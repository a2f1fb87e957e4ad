// =============================================================================
// tmb_tcp_rx_aside.sv : descriptors set aside behind a removal
// =============================================================================

module tmb_tcp_rx_aside
  import tmb_pkg::*;
  import tmb_tcp_rx_pkg::*;
#(
    parameter int BOUND = 1
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                put,
    input  tmb_rx_desc_t                        put_desc,
    input  logic         [           ORD_W-1:0] put_ord,
    input  logic                                take,
    input  logic         [           BOUND-1:0] bound_valid,
    input  logic         [BOUND-1:0][SESSION_W-1:0] bound_session,
    input  logic         [       SESSION_W-1:0] query_session,
    output logic                                query_match,
    output logic                                full,
    output logic         [                 3:0] count,
    output logic                                ready,
    output tmb_rx_desc_t                        take_desc,
    output logic         [           ORD_W-1:0] take_ord
);

  localparam int IDX_W = $clog2(ASIDE_DEPTH);

  // Entry 0 is the oldest. Entries stay packed from 0, and a taken entry
  // closes its gap, so the lowest ready entry is the oldest of its session.
  logic         [ASIDE_DEPTH-1:0] valid_q;
  logic         [            3:0] count_q;
  tmb_rx_desc_t                   desc_q   [ASIDE_DEPTH];
  logic         [      ORD_W-1:0] ord_q    [ASIDE_DEPTH];

  // ===========================================================================
  // Ready entries
  // ===========================================================================

  logic [ASIDE_DEPTH-1:0] held_back;
  logic [ASIDE_DEPTH-1:0] eligible;
  logic [      IDX_W-1:0] pick;
  logic [      IDX_W-1:0] fill;

  always_comb begin
    for (int k = 0; k < ASIDE_DEPTH; k++) begin
      held_back[k] = 1'b0;
      for (int b = 0; b < BOUND; b++) begin
        if (bound_valid[b] && bound_session[b] == desc_q[k].session) held_back[k] = 1'b1;
      end
      eligible[k] = valid_q[k] && !held_back[k];
    end

    pick = '0;
    for (int k = ASIDE_DEPTH - 1; k >= 0; k--) begin
      if (eligible[k]) pick = IDX_W'(unsigned'(k));
    end

    fill = '0;
    for (int k = 0; k < ASIDE_DEPTH; k++) begin
      if (valid_q[k]) fill = IDX_W'(unsigned'(k + 1));
    end

    query_match = 1'b0;
    for (int k = 0; k < ASIDE_DEPTH; k++) begin
      if (valid_q[k] && desc_q[k].session == query_session) query_match = 1'b1;
    end
  end

  assign full      = valid_q[ASIDE_DEPTH-1];
  assign ready     = |eligible;
  assign take_desc = desc_q[pick];
  assign take_ord  = ord_q[pick];

  // ===========================================================================
  // Entries
  // ===========================================================================

  assign count = count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) count_q <= '0;
    else if (take) count_q <= count_q - 1'b1;
    else if (put) count_q <= count_q + 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (take) begin
      for (int k = 0; k < ASIDE_DEPTH; k++) begin
        if (k >= int'(pick)) valid_q[k] <= (k < ASIDE_DEPTH - 1) ? valid_q[k+1] : 1'b0;
      end
    end else if (put) begin
      valid_q[fill] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      for (int k = 0; k < ASIDE_DEPTH - 1; k++) begin
        if (k >= int'(pick)) begin
          desc_q[k] <= desc_q[k+1];
          ord_q[k]  <= ord_q[k+1];
        end
      end
    end else if (put) begin
      desc_q[fill] <= put_desc;
      ord_q[fill]  <= put_ord;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_put_room :
  assert property (@(posedge clk) disable iff (!rst_n) put |-> !full)
  else $error("tmb_tcp_rx_aside: put into a full buffer");

  a_take_ready :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> ready)
  else $error("tmb_tcp_rx_aside: take without a ready entry");

  a_put_or_take :
  assert property (@(posedge clk) disable iff (!rst_n) !(put && take))
  else $error("tmb_tcp_rx_aside: put and take in one cycle");

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) count_q == 4'(unsigned'($countones(valid_q))))
  else $error("tmb_tcp_rx_aside: count differs from the entries");

  a_packed :
  assert property (@(posedge clk) disable iff (!rst_n) ((valid_q + 1'b1) & valid_q) == '0)
  else $error("tmb_tcp_rx_aside: entries not packed from 0");
`endif

endmodule
