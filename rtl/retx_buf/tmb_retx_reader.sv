// =============================================================================
// tmb_retx_reader.sv : retransmit range reads, payload sum and prefetch
// =============================================================================

module tmb_retx_reader
  import tmb_pkg::*;
  import tmb_retx_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             start,
    input  tmb_retx_range_t                                  range,
    input  logic                                             clear,
    input  logic                                             trim,
    input  logic            [         BANKS-1:0]             cap_busy,
    input  logic            [         BANKS-1:0][WORD_W-1:0] bank_rdata,
    output logic            [         BANKS-1:0]             rd_en,
    output logic            [         BANKS-1:0][ ROW_W-1:0] rd_addr,
    input  logic            [        HSUM_W-1:0]             hdr_sum,
    output logic            [              16:0]             sum_fold,
    output logic                                             sum_settled,
    output logic                                             offer_ok,
    input  logic                                             pop,
    output logic            [        WORD_W-1:0]             head_word,
    output logic            [        WORD_W-1:0]             next_word,
    output logic            [PREFETCH_CNT_W-1:0]             fifo_count
);

  localparam int QUARTER_W = 18;
  localparam int BANK_SUM_W = 20;
  localparam int ACC_W = 28;
  localparam int TOTAL_W = ACC_W + 1;
  localparam int SETTLE_STAGES = 5;
  localparam int PTR_W = $clog2(PREFETCH_WORDS);

  logic                  active;
  logic [ SESSION_W-1:0] rng_session;
  logic [  NWORDS_W-1:0] rng_words;
  logic [WORD_BYTES-1:0] rng_first_mask;
  logic [WORD_BYTES-1:0] rng_last_mask;
  logic                  rng_odd;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else if (clear) begin
      active <= 1'b0;
    end else if (start) begin
      active <= 1'b1;
    end
  end

  // Bytes of each pair swapped for an odd start
  function automatic logic [WORD_BYTES-1:0] swap_mask(input logic [WORD_BYTES-1:0] mask,
                                                      input logic odd);
    logic [WORD_BYTES-1:0] swapped;
    for (int i = 0; i < WORD_BYTES; i++) swapped[i] = mask[i^1];
    return odd ? swapped : mask;
  endfunction

  function automatic logic [WORD_W-1:0] swap_word(input logic [WORD_W-1:0] word, input logic odd);
    logic [WORD_W-1:0] swapped;
    for (int i = 0; i < WORD_BYTES; i++) swapped[8*i+:8] = word[8*(i^1)+:8];
    return odd ? swapped : word;
  endfunction

  // The masks are held in the byte order of the swapped words
  always_ff @(posedge clk) begin
    if (start) begin
      rng_session    <= range.session;
      rng_words      <= range.words;
      rng_first_mask <= swap_mask(range.first_mask, range.odd);
      rng_last_mask  <= swap_mask(range.last_mask, range.odd);
      rng_odd        <= range.odd;
    end else if (trim) begin
      rng_words     <= range.words;
      rng_last_mask <= swap_mask(range.last_mask, rng_odd);
    end
  end

  // ===========================================================================
  // Second pass issue: words in order into the prefetch FIFO
  // ===========================================================================

  localparam int TAKE_W = $clog2(PREFETCH_WORDS + 1);

  logic [         BANKS-1:0][   PER_BANK_W-1:0] p1_left;
  logic [         BANKS-1:0][ROW_IN_RING_W-1:0] p1_row;
  logic [         BANKS-1:0][     NWORDS_W-1:0] p1_idx;

  logic [        WIDX_W-1:0]                    p2_word;
  logic [      NWORDS_W-1:0]                    p2_idx;
  logic [      NWORDS_W-1:0]                    p2_left;
  logic [        TAKE_W-1:0]                    p2_pending;
  logic [PREFETCH_WORDS-1:0][       BANK_W-1:0] p2_pend_bank;
  logic [        BANK_W-1:0]                    p2_bank;
  logic [        TAKE_W-1:0]                    p2_room;
  logic                                         p2_want;
  logic                                         p2_go;
  logic [PREFETCH_WORDS-1:0]                    p2_snoop;
  logic [PREFETCH_WORDS-1:0][       BANK_W-1:0] p2_snoop_bank;
  logic [        TAKE_W-1:0]                    p2_take;
  logic [         BANKS-1:0]                    p1_want;
  logic [PREFETCH_CNT_W-1:0]                    fill;

  assign p2_bank = p2_word[BANK_W-1:0];
  assign p2_room = TAKE_W'(unsigned'(PREFETCH_WORDS)) - TAKE_W'(fill) - p2_pending;
  assign p2_want = active && (p2_left != '0) && (p2_room != '0);

  // A first-pass read of the word that the second pass wants next also fills
  // the FIFO, so the second pass takes no bank cycle from the first pass
  // while their words agree. Up to four consecutive words are taken this way.
  always_comb begin
    for (int i = 0; i < PREFETCH_WORDS; i++) begin
      p2_snoop_bank[i] = p2_bank + BANK_W'(unsigned'(i));
      p2_snoop[i] = p2_want && (TAKE_W'(unsigned'(i)) < p2_room) && p1_want[p2_snoop_bank[i]] &&
          (p1_idx[p2_snoop_bank[i]] == p2_idx + NWORDS_W'(unsigned'(i)));
    end
  end

  // Own read of the next word when no first-pass read brings it
  assign p2_go = p2_want && !p2_snoop[0] && !cap_busy[p2_bank];

  always_comb begin
    logic chain;
    chain   = 1'b1;
    p2_take = '0;
    for (int i = 0; i < PREFETCH_WORDS; i++) begin
      chain = chain && p2_snoop[i];
      if (chain) p2_take = TAKE_W'(unsigned'(i + 1));
    end
    if (p2_go) p2_take = TAKE_W'(1'b1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_left    <= '0;
      p2_pending <= '0;
    end else if (clear) begin
      p2_left    <= '0;
      p2_pending <= '0;
    end else begin
      if (start) begin
        p2_left <= range.words;
      end else if (trim) begin
        p2_left <= range.words - p2_idx - NWORDS_W'(p2_take);
      end else begin
        p2_left <= p2_left - NWORDS_W'(p2_take);
      end
      p2_pending <= p2_take;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      p2_word <= range.first_word;
      p2_idx  <= '0;
    end else begin
      p2_word <= p2_word + WIDX_W'(p2_take);
      p2_idx  <= p2_idx + NWORDS_W'(p2_take);
    end
    p2_pend_bank <= p2_snoop_bank;
  end

  // ===========================================================================
  // First pass issue: every bank walks its own words of the range
  // ===========================================================================

  logic [BANKS-1:0] p1_go;
  logic [BANKS-1:0] p1_final;
  logic             p1_done;
  logic             p1_ending;

  always_comb begin
    for (int unsigned b = 0; b < unsigned'(BANKS); b++) begin
      p1_want[b] = active && (p1_left[b] != '0) && !cap_busy[b];
      p1_go[b] = active && (p1_left[b] != '0) && !cap_busy[b] &&
          !(p2_go && (p2_bank == BANK_W'(b)));
    end
  end

  // The offer may be taken in the cycle of the last read
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      p1_final[b] = (p1_left[b] == '0) || ((p1_left[b] == PER_BANK_W'(1'b1)) && p1_go[b]);
    end
  end

  assign p1_done   = active && (p1_left == '0);
  assign p1_ending = active && (p1_final == '1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_left <= '0;
    end else if (clear) begin
      p1_left <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        logic [BANK_W-1:0] rel;
        rel = BANK_W'(unsigned'(b)) - range.first_word[BANK_W-1:0];
        if (start) begin
          p1_left[b] <= (range.words > NWORDS_W'(rel)) ?
              PER_BANK_W'(((range.words - NWORDS_W'(rel) - 1'b1) >> BANK_W) + 1'b1) : '0;
        end else if (trim) begin
          logic [NWORDS_W-1:0] next_idx;
          next_idx = p1_go[b] ? p1_idx[b] + NWORDS_W'(BANKS) : p1_idx[b];
          p1_left[b] <= (range.words > next_idx) ?
              PER_BANK_W'(((range.words - next_idx - 1'b1) >> BANK_W) + 1'b1) : '0;
        end else if (p1_go[b]) begin
          p1_left[b] <= p1_left[b] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < BANKS; b++) begin
      logic [BANK_W-1:0] rel;
      rel = BANK_W'(unsigned'(b)) - range.first_word[BANK_W-1:0];
      if (start) begin
        p1_row[b] <= ROW_IN_RING_W'((range.first_word + WIDX_W'(rel)) >> BANK_W);
        p1_idx[b] <= NWORDS_W'(rel);
      end else if (p1_go[b]) begin
        p1_row[b] <= p1_row[b] + 1'b1;
        p1_idx[b] <= p1_idx[b] + NWORDS_W'(BANKS);
      end
    end
  end

  // Bank requests
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      rd_en[b] = p1_go[b] || (p2_go && (p2_bank == BANK_W'(unsigned'(b))));
      rd_addr[b] = (p2_go && (p2_bank == BANK_W'(unsigned'(b)))) ?
          {rng_session, p2_word[WIDX_W-1:BANK_W]} : {rng_session, p1_row[b]};
    end
  end

  // ===========================================================================
  // First pass sum
  // ===========================================================================

  logic [        BANKS-1:0]                                rd1_valid;
  logic [        BANKS-1:0]                                rd1_first;
  logic [        BANKS-1:0]                                rd1_last;
  logic [        BANKS-1:0]                                rdq_valid;
  logic [        BANKS-1:0]                                rdq_first;
  logic [        BANKS-1:0]                                rdq_last;
  logic [        BANKS-1:0][    WORD_W-1:0]                rdq_data;
  logic [        BANKS-1:0]                                quarter_valid;
  logic [        BANKS-1:0][           3:0][QUARTER_W-1:0] quarter_sum;
  logic [        BANKS-1:0]                                bank_valid;
  logic [        BANKS-1:0][BANK_SUM_W-1:0]                bank_sum;
  logic [        ACC_W-1:0]                                acc;
  logic [      TOTAL_W-1:0]                                total;
  logic [SETTLE_STAGES-1:0]                                settle;

  function automatic logic [15:0] pair(input logic [WORD_W-1:0] word, input int i);
    return {word[16*i+:8], word[16*i+8+:8]};
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd1_valid     <= '0;
      rdq_valid     <= '0;
      quarter_valid <= '0;
      bank_valid    <= '0;
      settle        <= '0;
    end else if (clear || start) begin
      rd1_valid     <= '0;
      rdq_valid     <= '0;
      quarter_valid <= '0;
      bank_valid    <= '0;
      settle        <= '0;
    end else begin
      rd1_valid     <= p1_go;
      rdq_valid     <= rd1_valid;
      quarter_valid <= rdq_valid;
      bank_valid    <= quarter_valid;
      settle        <= {settle[SETTLE_STAGES-2:0], p1_done};
    end
  end

  // An odd start makes the odd byte of each pair the high byte. The bytes are
  // swapped as the word is taken, so the select of rng_odd, which reaches
  // every byte of every bank, stays out of the adders.
  always_ff @(posedge clk) begin
    for (int b = 0; b < BANKS; b++) begin
      rd1_first[b] <= (p1_idx[b] == '0);
      rd1_last[b]  <= (p1_idx[b] == rng_words - 1'b1);
      if (rd1_valid[b]) begin
        rdq_data[b]  <= swap_word(bank_rdata[b], rng_odd);
        rdq_first[b] <= rd1_first[b];
        rdq_last[b]  <= rd1_last[b];
      end
    end
  end

  // Mask and four quarter sums per bank
  always_ff @(posedge clk) begin
    for (int b = 0; b < BANKS; b++) begin
      logic [WORD_BYTES-1:0] keep;
      logic [    WORD_W-1:0] masked;
      keep = (rdq_first[b] ? rng_first_mask : '1) & (rdq_last[b] ? rng_last_mask : '1);
      for (int j = 0; j < WORD_BYTES; j++) masked[8*j+:8] = keep[j] ? rdq_data[b][8*j+:8] : 8'h00;
      for (int q = 0; q < 4; q++) begin
        quarter_sum[b][q] <= (QUARTER_W'(pair(masked, 4 * q)) + QUARTER_W'(pair(masked, 4 * q + 1)))
            + (QUARTER_W'(pair(masked, 4 * q + 2)) + QUARTER_W'(pair(masked, 4 * q + 3)));
      end
    end
  end

  // Bank sums
  always_ff @(posedge clk) begin
    for (int b = 0; b < BANKS; b++) begin
      bank_sum[b] <= (BANK_SUM_W'(quarter_sum[b][0]) + BANK_SUM_W'(quarter_sum[b][1])) +
                     (BANK_SUM_W'(quarter_sum[b][2]) + BANK_SUM_W'(quarter_sum[b][3]));
    end
  end

  // Accumulator over the bank sums
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc <= '0;
    end else if (clear || start) begin
      acc <= '0;
    end else if (bank_valid != '0) begin
      logic [BANKS-1:0][ACC_W-1:0] term;
      for (int b = 0; b < BANKS; b++) term[b] = bank_valid[b] ? ACC_W'(bank_sum[b]) : '0;
      acc <= acc + (((term[0] + term[1]) + (term[2] + term[3])) +
                    ((term[4] + term[5]) + (term[6] + term[7])));
    end
  end

  // Header sum added and folded once
  assign total = TOTAL_W'(acc) + TOTAL_W'(hdr_sum);

  always_ff @(posedge clk) begin
    sum_fold <= 17'(total[15:0]) + 17'(total[TOTAL_W-1:16]);
  end

  assign sum_settled = settle[SETTLE_STAGES-1];

  // ===========================================================================
  // Prefetch FIFO with two read ports
  // ===========================================================================

  logic [PREFETCH_WORDS-1:0][WORD_W-1:0] entries;
  logic [         PTR_W-1:0]             wr_ptr;
  logic [         PTR_W-1:0]             rd_ptr;
  logic [PREFETCH_CNT_W-1:0]             fill_kept;

  assign fill_kept = fill + PREFETCH_CNT_W'(p2_pending);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      fill   <= '0;
    end else if (clear || start) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      fill   <= '0;
    end else begin
      wr_ptr <= wr_ptr + PTR_W'(p2_pending);
      if (pop) rd_ptr <= rd_ptr + 1'b1;
      // pop arrives late from retx_ready, so it only selects the count
      fill <= pop ? fill_kept - 1'b1 : fill_kept;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < PREFETCH_WORDS; i++) begin
      if (TAKE_W'(unsigned'(i)) < p2_pending) begin
        entries[wr_ptr+PTR_W'(unsigned'(i))] <= bank_rdata[p2_pend_bank[i]];
      end
    end
  end

  assign head_word  = entries[rd_ptr];
  assign next_word  = entries[rd_ptr+1'b1];
  assign fifo_count = fill;

  assign offer_ok   = p1_ending && ((32'(fill) >= 2) || ((p2_left == '0) && (p2_pending == '0)));

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      (p2_pending != '0) && !clear |->
      (32'(fill) + 32'(p2_pending) <= 32'(unsigned'(PREFETCH_WORDS)) + 32'(pop)))
  else $error("tmb_retx_reader: prefetch FIFO overflow");

  a_fifo_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> fill != '0)
  else $error("tmb_retx_reader: prefetch FIFO popped while empty");

  // A trim only shortens the end of a range that is still being read
  a_trim_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      trim |-> active && !start && !clear && (range.words <= rng_words) &&
      (range.words > p2_idx + NWORDS_W'(unsigned'(PREFETCH_WORDS))))
  else $error("tmb_retx_reader: trim outside an active range");

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !active)
  else $error("tmb_retx_reader: range started while another is active");

  a_range_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> (range.words != '0) && (range.words <= NWORDS_W'(7'd65)))
  else $error("tmb_retx_reader: range word count out of bounds");

  a_one_read_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_en & cap_busy) == '0)
  else $error("tmb_retx_reader: read issued to a bank busy with capture");
`endif

endmodule
