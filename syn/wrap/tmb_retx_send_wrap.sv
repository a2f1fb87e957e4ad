// =============================================================================
// tmb_retx_send_wrap.sv : retransmit reader, builder and session copies
// =============================================================================

// The reader and the builder are timed together because offer_ok and pop run
// from one to the other and back in a single cycle. The 32 bank macros stay
// outside, with their read data entering through flops and the read enables
// and addresses ending in flops. The capture busy flags start at a clock in
// tmb_retx_buf and are flops here. The session copies are held here as in the
// unit, so the register file data reach the clip and the pin compare at their
// own time.
module tmb_retx_send_wrap
  import tmb_pkg::*;
  import tmb_retx_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  tmb_glb_cfg_t                                  glb_cfg,
    // Session table write-backs
    input  logic                                          scfg_wr_valid,
    input  tmb_sess_cfg_wr_t                              scfg_wr,
    input  logic                                          mirror_wr_valid,
    input  tmb_mirror_wr_t                                mirror_wr,
    input  logic              [RXM_LANES-1:0]             rxm_wr_valid,
    input  tmb_rx_mirror_wr_t [RXM_LANES-1:0]             rxm_wr,
    // Banks
    input  logic              [    BANKS-1:0]             cap_busy_in,
    input  logic              [    BANKS-1:0][WORD_W-1:0] bank_rdata_in,
    output logic              [    BANKS-1:0]             rd_en_q,
    output logic              [    BANKS-1:0][ ROW_W-1:0] rd_addr_q,
    // Unit ports
    input  logic              [         31:0]             ts_now,
    input  logic                                          req_valid,
    output logic                                          req_ready,
    input  tmb_retx_req_t                                 req,
    output tmb_retx_pin_t                                 pin,
    output logic                                          retx_valid,
    input  logic                                          retx_ready,
    output tmb_txd_t                                      retx_desc,
    output tmb_txb_t                                      retx_beat,
    output logic                                          frame_sent
);

  // ===========================================================================
  // Registered neighbours
  // ===========================================================================

  logic [BANKS-1:0]             cap_busy_q;
  logic [BANKS-1:0][WORD_W-1:0] bank_rdata_q;
  logic [BANKS-1:0]             rd_en;
  logic [BANKS-1:0][ ROW_W-1:0] rd_addr;

  always_ff @(posedge clk) begin
    bank_rdata_q <= bank_rdata_in;
    rd_addr_q    <= rd_addr;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_busy_q <= '0;
      rd_en_q    <= '0;
    end else begin
      cap_busy_q <= cap_busy_in;
      rd_en_q    <= rd_en;
    end
  end

  // ===========================================================================
  // Session table copies
  // ===========================================================================

  logic                      tables_ready;
  logic                      builder_req_valid;
  logic                      builder_req_ready;
  logic                      req_read;
  tmb_retx_cfg_t             req_cfg;
  tmb_retx_mir_t             req_mir;
  logic          [SEQ_W-1:0] req_rcv_nxt;
  logic          [SEQ_W-1:0] pin_una;

  assign builder_req_valid = req_valid && tables_ready;
  assign req_ready         = builder_req_ready && tables_ready;
  assign req_read          = req_valid && req_ready;

  tmb_retx_tables u_tables (
      .clk            (clk),
      .rst_n          (rst_n),
      .ready          (tables_ready),
      .scfg_wr_valid  (scfg_wr_valid),
      .scfg_wr        (scfg_wr),
      .mirror_wr_valid(mirror_wr_valid),
      .mirror_wr      (mirror_wr),
      .rxm_wr_valid   (rxm_wr_valid),
      .rxm_wr         (rxm_wr),
      .req_read       (req_read),
      .req_session    (req.session),
      .req_cfg        (req_cfg),
      .req_mir        (req_mir),
      .req_rcv_nxt    (req_rcv_nxt),
      .pin_read       (pin.valid),
      .pin_session    (pin.session),
      .pin_una        (pin_una)
  );

  // ===========================================================================
  // Reader and builder
  // ===========================================================================

  logic                                 range_start;
  tmb_retx_range_t                      range;
  logic                                 range_clear;
  logic                                 range_trim;
  logic            [        HSUM_W-1:0] hdr_sum;
  logic            [              16:0] sum_fold;
  logic                                 sum_settled;
  logic                                 offer_ok;
  logic                                 pop;
  logic            [        WORD_W-1:0] head_word;
  logic            [        WORD_W-1:0] next_word;
  logic            [PREFETCH_CNT_W-1:0] fifo_count;

  tmb_retx_reader u_reader (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (range_start),
      .range      (range),
      .clear      (range_clear),
      .trim       (range_trim),
      .cap_busy   (cap_busy_q),
      .bank_rdata (bank_rdata_q),
      .rd_en      (rd_en),
      .rd_addr    (rd_addr),
      .hdr_sum    (hdr_sum),
      .sum_fold   (sum_fold),
      .sum_settled(sum_settled),
      .offer_ok   (offer_ok),
      .pop        (pop),
      .head_word  (head_word),
      .next_word  (next_word),
      .fifo_count (fifo_count)
  );

  tmb_retx_builder u_builder (
      .clk        (clk),
      .rst_n      (rst_n),
      .glb_cfg    (glb_cfg),
      .req_cfg    (req_cfg),
      .req_mir    (req_mir),
      .req_rcv_nxt(req_rcv_nxt),
      .pin_una    (pin_una),
      .ts_now     (ts_now),
      .req_valid  (builder_req_valid),
      .req_ready  (builder_req_ready),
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
      .sum_fold   (sum_fold),
      .sum_settled(sum_settled),
      .offer_ok   (offer_ok),
      .pop        (pop),
      .head_word  (head_word),
      .next_word  (next_word),
      .fifo_count (fifo_count),
      .frame_sent (frame_sent)
  );

endmodule
