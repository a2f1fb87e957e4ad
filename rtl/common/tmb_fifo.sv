// =============================================================================
// tmb_fifo.sv : flop FIFO with a type parameter
// =============================================================================

module tmb_fifo #(
    parameter type T = logic [7:0],
    parameter int DEPTH = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push,
    input  T                   din,
    output logic               full,
    input  logic               pop,
    output T                   dout,
    output logic               empty,
    output logic [COUNT_W-1:0] count
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  T                   entries[DEPTH];
  T                   head_q;
  logic [  PTR_W-1:0] rd_ptr;
  logic [  PTR_W-1:0] rd_ptr_next;
  logic [  PTR_W-1:0] wr_ptr;
  logic [COUNT_W-1:0] fill;

  assign full  = (fill == COUNT_W'(unsigned'(DEPTH)));
  assign empty = (fill == '0);
  assign count = fill;
  assign dout  = head_q;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(unsigned'(DEPTH - 1))) ? '0 : ptr + 1'b1;
  endfunction

  // Pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr <= '0;
      wr_ptr <= '0;
      fill   <= '0;
    end else begin
      if (push) wr_ptr <= next_ptr(wr_ptr);
      if (pop) rd_ptr <= next_ptr(rd_ptr);
      case ({
        push, pop
      })
        2'b10:   fill <= fill + 1'b1;
        2'b01:   fill <= fill - 1'b1;
        default: ;
      endcase
    end
  end

  // Storage
  always_ff @(posedge clk) begin
    if (push) entries[wr_ptr] <= din;
  end

  // The head entry is kept in its own register, loaded with what the read
  // pointer will address after this edge, so dout leaves from a flop with the
  // same value and cycle as a read of the array.
  assign rd_ptr_next = pop ? next_ptr(rd_ptr) : rd_ptr;

  always_ff @(posedge clk) begin
    if (push && (wr_ptr == rd_ptr_next)) head_q <= din;
    else head_q <= entries[rd_ptr_next];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> (!full || pop))
  else $error("tmb_fifo: push while full");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty)
  else $error("tmb_fifo: pop while empty");

  a_head_is_entry :
  assert property (@(posedge clk) disable iff (!rst_n) !empty |-> head_q == entries[rd_ptr])
  else $error("tmb_fifo: head register differs from the array");
`endif

endmodule
