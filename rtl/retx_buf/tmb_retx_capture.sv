// =============================================================================
// tmb_retx_capture.sv : capture beats merged into 32-byte ring words
// =============================================================================

module tmb_retx_capture
  import tmb_pkg::*;
  import tmb_retx_pkg::*;
#(
    parameter type CAP_T      = tmb_cap_t,
    parameter type CAP_DONE_T = tmb_cap_done_t
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              cap_valid,
    input  CAP_T                              cap,
    output logic                              cap_done_valid,
    output CAP_DONE_T                         cap_done,
    input  logic      [BANKS-1:0][WORD_W-1:0] bank_rdata,
    output logic      [BANKS-1:0]             bank_en,
    output logic      [BANKS-1:0]             bank_busy,
    output logic      [BANKS-1:0]             bank_we,
    output logic      [BANKS-1:0][ ROW_W-1:0] bank_addr,
    output logic      [BANKS-1:0][WORD_W-1:0] bank_wdata
);

  localparam int SPREAD_BYTES = 2 * WORD_BYTES;
  localparam int BEAT_BYTES = 8;
  localparam int CAP_GAP = 3;

  // Word write request between the stages
  typedef struct packed {
    logic [BANK_W-1:0]     bank;
    logic [ROW_W-1:0]      row;
    logic [WORD_W-1:0]     data;
    logic [WORD_BYTES-1:0] mask;
    logic                  last;
    logic [CTX_W-1:0]      ctx;
  } word_op_t;

  // ===========================================================================
  // Input register
  // ===========================================================================

  logic in_valid;
  CAP_T in_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= cap_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (cap_valid) in_beat <= cap;
  end

  // ===========================================================================
  // Word assembly
  // ===========================================================================

  logic [         OFF_W-1:0] in_offset;
  logic [        WIDX_W-1:0] in_word;
  logic [        WIDX_W-1:0] next_word;
  logic [8*SPREAD_BYTES-1:0] spread_data;
  logic [  SPREAD_BYTES-1:0] spread_mask;
  logic [        WORD_W-1:0] low_data;
  logic [        WORD_W-1:0] high_data;
  logic [    WORD_BYTES-1:0] low_mask;
  logic [    WORD_BYTES-1:0] high_mask;
  logic                      reaches_end;
  logic [        WORD_W-1:0] open_data;
  logic [    WORD_BYTES-1:0] open_mask;
  logic [        WORD_W-1:0] base_data;
  logic [    WORD_BYTES-1:0] base_mask;
  logic [        WORD_W-1:0] merged_data;
  logic [    WORD_BYTES-1:0] merged_mask;
  logic                      emit_main;
  logic                      main_last;
  logic                      flush_set;

  assign in_offset = in_beat.seq[OFF_W-1:0];
  assign in_word   = in_beat.seq[RING_BITS-1:OFF_W];
  assign next_word = in_word + 1'b1;

  // Place the beat at its byte offset in a two-word window
  assign spread_data = (8 * SPREAD_BYTES)'(in_beat.data) << {in_offset, 3'b000};
  assign spread_mask = SPREAD_BYTES'(in_beat.keep) << in_offset;
  assign low_data    = spread_data[WORD_W-1:0];
  assign high_data   = spread_data[2*WORD_W-1:WORD_W];
  assign low_mask    = spread_mask[WORD_BYTES-1:0];
  assign high_mask   = spread_mask[SPREAD_BYTES-1:WORD_BYTES];
  assign reaches_end = (32'(in_offset) + 32'(unsigned'(BEAT_BYTES))) >= 32'(unsigned'(WORD_BYTES));

  assign base_data   = in_beat.first ? '0 : open_data;
  assign base_mask   = in_beat.first ? '0 : open_mask;

  always_comb begin
    for (int i = 0; i < WORD_BYTES; i++) begin
      merged_data[8*i+:8] = low_mask[i] ? low_data[8*i+:8] : base_data[8*i+:8];
    end
  end

  assign merged_mask = base_mask | low_mask;

  // A last beat that spills into the next word leaves that word for the
  // following cycle, which is free because captures are three cycles apart.
  assign emit_main   = in_valid && (reaches_end || in_beat.last) && (merged_mask != '0);
  assign flush_set   = in_valid && in_beat.last && reaches_end && (high_mask != '0);
  assign main_last   = in_beat.last && !flush_set;

  // Open word
  always_ff @(posedge clk) begin
    if (in_valid) begin
      open_data <= reaches_end ? high_data : merged_data;
      open_mask <= reaches_end ? high_mask : merged_mask;
    end
  end

  // Spilled tail of a last beat
  logic     flush_valid;
  word_op_t flush_op;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_valid <= 1'b0;
    end else begin
      flush_valid <= flush_set;
    end
  end

  always_ff @(posedge clk) begin
    if (flush_set) begin
      flush_op.bank <= next_word[BANK_W-1:0];
      flush_op.row  <= {in_beat.session, next_word[WIDX_W-1:BANK_W]};
      flush_op.data <= high_data;
      flush_op.mask <= high_mask;
      flush_op.last <= 1'b1;
      flush_op.ctx  <= in_beat.ctx;
    end
  end

  // ===========================================================================
  // Write stages: C0 writes whole words or reads for a merge, C2 writes merges
  // ===========================================================================

  logic                  c0_valid;
  logic                  c0_full;
  word_op_t              c0_op;
  logic                  c1_valid;
  word_op_t              c1_op;
  logic                  c2_valid;
  logic     [BANK_W-1:0] c2_bank;
  logic     [ ROW_W-1:0] c2_row;
  logic     [WORD_W-1:0] c2_data;
  logic                  c2_last;
  logic     [ CTX_W-1:0] c2_ctx;
  word_op_t              main_op;

  always_comb begin
    main_op.bank = BANK_W'(in_word);
    main_op.row  = {in_beat.session, in_word[WIDX_W-1:BANK_W]};
    main_op.data = merged_data;
    main_op.mask = merged_mask;
    main_op.last = main_last;
    main_op.ctx  = in_beat.ctx;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c0_valid <= 1'b0;
      c1_valid <= 1'b0;
      c2_valid <= 1'b0;
    end else begin
      c0_valid <= flush_valid || emit_main;
      c1_valid <= c0_valid && !c0_full;
      c2_valid <= c1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (flush_valid) begin
      c0_op   <= flush_op;
      c0_full <= (flush_op.mask == '1);
    end else if (emit_main) begin
      c0_op   <= main_op;
      c0_full <= (merged_mask == '1);
    end
    if (c0_valid) c1_op <= c0_op;
  end

  // Merge with the word read in C0
  always_ff @(posedge clk) begin
    if (c1_valid) begin
      c2_bank <= c1_op.bank;
      c2_row  <= c1_op.row;
      c2_last <= c1_op.last;
      c2_ctx  <= c1_op.ctx;
      for (int i = 0; i < WORD_BYTES; i++) begin
        c2_data[8*i+:8] <= c1_op.mask[i] ? c1_op.data[8*i+:8] : bank_rdata[c1_op.bank][8*i+:8];
      end
    end
  end

  // Bank access
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_en[b]    = 1'b0;
      bank_we[b]    = 1'b0;
      bank_addr[b]  = c0_op.row;
      bank_wdata[b] = c0_op.data;
      if (c2_valid && (c2_bank == BANK_W'(unsigned'(b)))) begin
        bank_en[b]    = 1'b1;
        bank_we[b]    = 1'b1;
        bank_addr[b]  = c2_row;
        bank_wdata[b] = c2_data;
      end else if (c0_valid && (c0_op.bank == BANK_W'(unsigned'(b)))) begin
        bank_en[b] = 1'b1;
        bank_we[b] = c0_full;
      end
    end
  end

  // Busy flags for the reader
  // The reader schedules around bank_en in the same cycle, through to the
  // offer and the FIFO count, so the flags are formed a cycle early from the
  // C1 and input stages and leave this module from flops.
  logic [BANKS-1:0] busy_next;

  always_comb begin
    logic [BANK_W-1:0] c0_bank_next;
    c0_bank_next = flush_valid ? flush_op.bank : main_op.bank;
    for (int b = 0; b < BANKS; b++) begin
      busy_next[b] = (c1_valid && (c1_op.bank == BANK_W'(unsigned'(b)))) ||
          ((flush_valid || emit_main) && (c0_bank_next == BANK_W'(unsigned'(b))));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_busy <= '0;
    end else begin
      bank_busy <= busy_next;
    end
  end

  // ===========================================================================
  // Completion
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_done_valid <= 1'b0;
    end else begin
      cap_done_valid <= (c0_valid && c0_full && c0_op.last) || (c2_valid && c2_last);
    end
  end

  always_ff @(posedge clk) begin
    cap_done.ctx <= (c2_valid && c2_last) ? c2_ctx : c0_op.ctx;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  function automatic logic keep_contiguous(input logic [BEAT_BYTES-1:0] keep);
    logic [BEAT_BYTES:0] lowest;
    logic [BEAT_BYTES:0] cleared;
    lowest  = {1'b0, keep & (~keep + 1'b1)};
    cleared = {1'b0, keep} + lowest;
    return (keep != '0) && ((cleared & {1'b0, keep}) == '0);
  endfunction

  // Capture range seen so far, in ring byte positions
  logic [RING_BITS-1:0] range_lo;
  logic [RING_BITS-1:0] range_hi;
  logic [RING_BITS-1:0] beat_lo;
  logic                 op_in_range;

  always_comb begin
    beat_lo = in_beat.seq[RING_BITS-1:0];
    for (int l = BEAT_BYTES - 1; l >= 0; l--) begin
      if (in_beat.keep[l]) beat_lo = in_beat.seq[RING_BITS-1:0] + RING_BITS'(unsigned'(l));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_lo <= '0;
      range_hi <= '0;
    end else if (in_valid) begin
      if (in_beat.first) range_lo <= beat_lo;
      range_hi <= beat_lo + RING_BITS'(unsigned'($countones(in_beat.keep)));
    end
  end

  // Every byte an op writes from the capture lies in [range_lo, range_hi)
  always_comb begin
    logic [RING_BITS-1:0] pos;
    op_in_range = 1'b1;
    for (int j = 0; j < WORD_BYTES; j++) begin
      pos = {c0_op.row[ROW_IN_RING_W-1:0], c0_op.bank, OFF_W'(j)};
      if (c0_op.mask[j] && ((pos - range_lo) >= (range_hi - range_lo))) op_in_range = 1'b0;
    end
  end

  a_cap_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_valid && !cap.last ##1 cap_valid |->
      !cap.first && (cap.session == $past(
      cap.session
  )) && (cap.ctx == $past(
      cap.ctx
  )) && (cap.seq == $past(
      cap.seq
  ) + 32'd8))
  else $error("tmb_retx_capture: capture beats not contiguous");

  a_cap_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) cap_valid |-> keep_contiguous(cap.keep))
  else $error("tmb_retx_capture: capture keep empty or not contiguous");

  // The merge of a last word ends four cycles after its beat, so the next
  // capture must leave three idle cycles before it can touch the same word.
  a_cap_gap_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_valid && cap.last |=> !cap_valid [* CAP_GAP])
  else $error("tmb_retx_capture: fewer than three idle cycles between captures");

  a_no_bank_conflict :
  assert property (@(posedge clk) disable iff (!rst_n)
      c0_valid && c2_valid |-> c0_op.bank != c2_bank)
  else $error("tmb_retx_capture: two capture accesses in one bank");

  a_bytes_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) c0_valid |-> op_in_range)
  else $error("tmb_retx_capture: a write would change a byte outside the capture");

  a_busy_is_enable :
  assert property (@(posedge clk) disable iff (!rst_n) bank_busy == bank_en)
  else $error("tmb_retx_capture: registered busy flags differ from the bank enables");

  a_partial_merged :
  assert property (@(posedge clk) disable iff (!rst_n) c0_valid && (c0_op.mask != '1) |-> !c0_full)
  else $error("tmb_retx_capture: partial word written without a merge");
`endif

endmodule
