// =============================================================================
// tmb_rx_desc_queue.sv : descriptor queue with a flop head
// =============================================================================

module tmb_rx_desc_queue #(
    parameter type T = logic [7:0],
    parameter int DEPTH = 8,
    localparam int BODY = DEPTH - 1,
    localparam int PTR_W = (BODY > 1) ? $clog2(BODY) : 1,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push,
    input  T                   din,
    output logic               full,
    output logic [COUNT_W-1:0] count,
    input  logic               ready,
    output logic               valid,
    output T                   dout
);

  // The head entry is a register of its own and the body a packed ring
  // written by decoded enables. A pointer FIFO whose head register is loaded
  // from the array is synthesized as a memory with the read register moved
  // onto the address, which put the entry mux between a flop and the port.
  // ready only selects between two words prepared from flops, so it drives
  // the head register and the pointers and nothing of the body.
  T     [   BODY-1:0] body_q;
  T                   head_q;
  logic               valid_q;
  logic [  PTR_W-1:0] rd_ptr_q;
  logic [  PTR_W-1:0] wr_ptr_q;
  logic [COUNT_W-1:0] body_count_q;

  logic               pop;
  logic               body_empty;
  logic               body_full;
  logic               to_body;
  logic               take_body;
  T                   body_head;
  T                   head_d;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(unsigned'(BODY - 1))) ? '0 : ptr + 1'b1;
  endfunction

  assign pop        = valid_q && ready;
  assign body_empty = (body_count_q == '0);
  assign take_body  = pop && !body_empty;
  assign to_body    = push && valid_q && !(pop && body_empty);
  assign body_head  = body_q[rd_ptr_q];

  assign body_full  = (body_count_q == COUNT_W'(unsigned'(BODY)));
  assign full       = valid_q && body_full;
  assign count      = body_count_q + COUNT_W'(valid_q);
  assign valid      = valid_q;
  assign dout       = head_q;

  // Head after this edge, with ready as the last select
  always_comb begin
    if (pop) begin
      head_d = body_empty ? din : body_head;
    end else begin
      head_d = valid_q ? head_q : din;
    end
  end

  always_ff @(posedge clk) begin
    head_q <= head_d;
  end

  // din is written at the write pointer in every cycle the body has room, and
  // the pointer moves only when a pushed word stays in the body. The enables
  // are decoded from flops, because push arrives late and the body is wide.
  always_ff @(posedge clk) begin
    for (int i = 0; i < BODY; i++) begin
      if (!body_full && (wr_ptr_q == PTR_W'(unsigned'(i)))) body_q[i] <= din;
    end
  end

  // Occupancy and pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q      <= 1'b0;
      rd_ptr_q     <= '0;
      wr_ptr_q     <= '0;
      body_count_q <= '0;
    end else begin
      valid_q <= take_body || (pop ? push : (valid_q || push));
      if (to_body) wr_ptr_q <= next_ptr(wr_ptr_q);
      if (take_body) rd_ptr_q <= next_ptr(rd_ptr_q);
      if (to_body && !take_body) body_count_q <= body_count_q + 1'b1;
      if (!to_body && take_body) body_count_q <= body_count_q - 1'b1;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // A push into a full queue would need the body slot being read, so it is
  // refused even with a pop
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full)
  else $error("tmb_rx_desc_queue: push while full");

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) body_count_q <= COUNT_W'(unsigned'(BODY)))
  else $error("tmb_rx_desc_queue: body count out of range");

  a_body_behind_head :
  assert property (@(posedge clk) disable iff (!rst_n) !valid_q |-> body_empty)
  else $error("tmb_rx_desc_queue: body holds words without a head");

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(dout))
  else $error("tmb_rx_desc_queue: head changed while stalled");
`endif

endmodule
