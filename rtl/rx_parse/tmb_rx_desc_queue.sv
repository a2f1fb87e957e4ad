// =============================================================================
// tmb_rx_desc_queue.sv : shifting descriptor queue with a flop output
// =============================================================================

module tmb_rx_desc_queue #(
    parameter type T = logic [7:0],
    parameter int DEPTH = 8,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic clk,
    input  logic rst_n,
    input  logic push,
    input  T     din,
    output logic full,
    input  logic ready,
    output logic valid,
    output T     dout
);

  // The entries are one packed vector that shifts toward the head on a pop,
  // so synthesis keeps them as flops. An array read through a registered
  // address is turned into a memory whose read register moves in front of
  // the output mux, which put a mux between the head flop and the port.
  T     [  DEPTH-1:0] entries_q;
  logic [COUNT_W-1:0] count_q;
  logic               valid_q;
  logic               pop;
  logic [COUNT_W-1:0] tail;
  logic [COUNT_W-1:0] count_d;

  assign pop   = valid_q && ready;
  assign tail  = count_q - COUNT_W'(pop);
  assign full  = (count_q == COUNT_W'(unsigned'(DEPTH)));
  assign valid = valid_q;
  assign dout  = entries_q[0];

  // Occupancy after this edge
  always_comb begin
    count_d = count_q;
    if (push && !pop) count_d = count_q + 1'b1;
    if (!push && pop) count_d = count_q - 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      valid_q <= 1'b0;
    end else begin
      count_q <= count_d;
      valid_q <= (count_d != '0);
    end
  end

  // Storage
  always_ff @(posedge clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (push && (COUNT_W'(unsigned'(i)) == tail)) begin
        entries_q[i] <= din;
      end else if (pop && (i < DEPTH - 1)) begin
        entries_q[i] <= entries_q[i+1];
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> (!full || pop))
  else $error("tmb_rx_desc_queue: push while full");

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= COUNT_W'(unsigned'(DEPTH)))
  else $error("tmb_rx_desc_queue: count out of range");

  a_valid_count :
  assert property (@(posedge clk) disable iff (!rst_n) valid_q == (count_q != '0))
  else $error("tmb_rx_desc_queue: valid differs from the count");

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(dout))
  else $error("tmb_rx_desc_queue: head changed while stalled");
`endif

endmodule
