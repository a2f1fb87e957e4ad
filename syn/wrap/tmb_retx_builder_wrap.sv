// =============================================================================
// tmb_retx_builder_wrap.sv : retransmit builder with registered neighbours
// =============================================================================

// The session copy reads and the reader's sum and fill registers start at a
// clock in tmb_retx_buf, so they are flops here too. The copies are register
// files there, whose data follow the clock by 218 ps rather than a flop's
// clock-to-output, and rcv_nxt goes through a select before the snapshot.
// The reader's offer_ok, head_word and next_word are combinational there and
// stay ports, which charges them the budget of a path between units.
module tmb_retx_builder_wrap
  import tmb_pkg::*;
  import tmb_retx_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  tmb_glb_cfg_t                         glb_cfg,
    // Session copy read ports
    input  tmb_retx_cfg_t                        req_cfg_in,
    input  tmb_retx_mir_t                        req_mir_in,
    input  logic            [         SEQ_W-1:0] req_rcv_nxt_in,
    input  logic            [         SEQ_W-1:0] pin_una_in,
    // Reader registers
    input  logic            [              16:0] sum_fold_in,
    input  logic                                 sum_settled_in,
    input  logic            [PREFETCH_CNT_W-1:0] fifo_count_in,
    // Builder ports
    input  logic            [              31:0] ts_now,
    input  logic                                 req_valid,
    output logic                                 req_ready,
    input  tmb_retx_req_t                        req,
    output tmb_retx_pin_t                        pin,
    output logic                                 retx_valid,
    input  logic                                 retx_ready,
    output tmb_txd_t                             retx_desc,
    output tmb_txb_t                             retx_beat,
    output logic                                 range_start,
    output tmb_retx_range_t                      range,
    output logic                                 range_clear,
    output logic                                 range_trim,
    output logic            [        HSUM_W-1:0] hdr_sum,
    input  logic                                 offer_ok,
    output logic                                 pop,
    input  logic            [        WORD_W-1:0] head_word,
    input  logic            [        WORD_W-1:0] next_word,
    output logic                                 frame_sent
);

  // ===========================================================================
  // Registered neighbours
  // ===========================================================================

  tmb_retx_cfg_t                      req_cfg_q;
  tmb_retx_mir_t                      req_mir_q;
  logic          [         SEQ_W-1:0] req_rcv_nxt_q;
  logic          [         SEQ_W-1:0] pin_una_q;
  logic          [              16:0] sum_fold_q;
  logic                               sum_settled_q;
  logic          [PREFETCH_CNT_W-1:0] fifo_count_q;

  always_ff @(posedge clk) begin
    req_cfg_q     <= req_cfg_in;
    req_mir_q     <= req_mir_in;
    req_rcv_nxt_q <= req_rcv_nxt_in;
    pin_una_q     <= pin_una_in;
    sum_fold_q    <= sum_fold_in;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_settled_q <= 1'b0;
      fifo_count_q  <= '0;
    end else begin
      sum_settled_q <= sum_settled_in;
      fifo_count_q  <= fifo_count_in;
    end
  end

  // ===========================================================================
  // Builder
  // ===========================================================================

  tmb_retx_builder u_builder (
      .clk        (clk),
      .rst_n      (rst_n),
      .glb_cfg    (glb_cfg),
      .req_cfg    (req_cfg_q),
      .req_mir    (req_mir_q),
      .req_rcv_nxt(req_rcv_nxt_q),
      .pin_una    (pin_una_q),
      .ts_now     (ts_now),
      .req_valid  (req_valid),
      .req_ready  (req_ready),
      .req        (req),
      .pin        (pin),
      .retx_valid (retx_valid),
      .retx_ready (retx_ready),
      .retx_desc  (retx_desc),
      .retx_beat  (retx_beat),
      .range_start(range_start),
      .range      (range),
      .range_clear(range_clear),
      .range_trim (range_trim),
      .hdr_sum    (hdr_sum),
      .sum_fold   (sum_fold_q),
      .sum_settled(sum_settled_q),
      .offer_ok   (offer_ok),
      .pop        (pop),
      .head_word  (head_word),
      .next_word  (next_word),
      .fifo_count (fifo_count_q),
      .frame_sent (frame_sent)
  );

endmodule
