// =============================================================================
// tmb_rx_ingress.sv : ingress buffer writer, pointers and RAM
// =============================================================================

module tmb_rx_ingress
  import tmb_pkg::*;
  import tmb_rx_parse_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         pl_valid,
    input  logic [ 63:0] pl_data,
    input  logic         pl_first,
    input  logic         pl_last,
    output logic         fr_wrote,
    output logic         fr_overflow,
    output logic [  7:0] fr_start_word,
    input  logic         done_valid,
    input  logic         done_keep,
    input  logic         desc_push,
    output logic         desc_full,
    input  logic         ing_rd_en,
    input  logic [  7:0] ing_rd_addr,
    output logic [255:0] ing_rd_data,
    input  logic         ing_free_valid,
    input  logic [  8:0] ing_free_words,
    output logic [  8:0] ingress_used
);

  // ===========================================================================
  // Word assembly
  // ===========================================================================

  logic        [ING_PTR_W-1:0] wr_ptr_q;
  logic        [ING_PTR_W-1:0] commit_ptr_q;
  logic        [ING_PTR_W-1:0] free_ptr_q;
  logic        [ING_PTR_W-1:0] fr_start_q;
  logic                        fr_wrote_q;
  logic                        fr_ovf_q;
  logic        [          1:0] quarter_q;
  logic        [         63:0] hold_q       [3];

  logic        [          1:0] quarter;
  logic                        word_done;
  logic                        ovf_now;
  logic        [ING_PTR_W-1:0] used;
  logic                        room;
  logic                        wq_push;
  tmb_ing_wr_t                 wq_in;

  assign quarter   = pl_first ? 2'd0 : quarter_q;
  assign word_done = pl_valid && (quarter == 2'd3 || pl_last);
  assign ovf_now   = !pl_first && fr_ovf_q;
  assign used      = wr_ptr_q - free_ptr_q;
  assign room      = (used < ING_PTR_W'(unsigned'(ING_WORDS)));
  assign wq_push   = word_done && !ovf_now && room;

  always_comb begin
    wq_in.addr = wr_ptr_q[7:0];
    for (int i = 0; i < 4; i++) begin
      if (2'(unsigned'(i)) == quarter) wq_in.data[64*i+:64] = pl_data;
      else if (2'(unsigned'(i)) < quarter) wq_in.data[64*i+:64] = hold_q[i];
      else wq_in.data[64*i+:64] = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (pl_valid && quarter != 2'd3) hold_q[quarter] <= pl_data;
  end

  // ===========================================================================
  // Pointers
  // ===========================================================================

  logic [DESC_CNT_W-1:0] desc_cnt_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q     <= '0;
      commit_ptr_q <= '0;
      free_ptr_q   <= '0;
      fr_start_q   <= '0;
      fr_wrote_q   <= 1'b0;
      fr_ovf_q     <= 1'b0;
      quarter_q    <= '0;
      desc_cnt_q   <= '0;
      ingress_used <= '0;
    end else begin
      if (pl_valid) begin
        quarter_q <= quarter + 2'd1;
        if (pl_first) begin
          fr_start_q <= wr_ptr_q;
          fr_wrote_q <= 1'b1;
          fr_ovf_q   <= 1'b0;
        end
        if (word_done && !wq_push) fr_ovf_q <= 1'b1;
        if (wq_push) wr_ptr_q <= wr_ptr_q + 1'b1;
      end

      // Frame verdict: keep the words or roll them back
      if (done_valid) begin
        fr_wrote_q <= 1'b0;
        if (fr_wrote_q) begin
          if (done_keep) commit_ptr_q <= wr_ptr_q;
          else wr_ptr_q <= fr_start_q;
        end
      end

      if (ing_free_valid) free_ptr_q <= free_ptr_q + ing_free_words;

      case ({
        desc_push, ing_free_valid
      })
        2'b10:   desc_cnt_q <= desc_cnt_q + 1'b1;
        2'b01:   desc_cnt_q <= desc_cnt_q - 1'b1;
        default: ;
      endcase

      // Eight words per descriptor lets the MAC's pause marks also act on
      // many small segments, which the descriptor limit would drop first.
      ingress_used <= (used > {desc_cnt_q, 3'b000}) ? used : {desc_cnt_q, 3'b000};
    end
  end

  assign fr_wrote      = fr_wrote_q;
  assign fr_overflow   = fr_ovf_q;
  assign fr_start_word = fr_start_q[7:0];
  assign desc_full     = (desc_cnt_q >= DESC_CNT_W'(unsigned'(DESC_LIMIT)));

  // ===========================================================================
  // Write queue and RAM
  // ===========================================================================

  // Reads win the single port. A read never follows a read, so a queued
  // word waits at most one cycle per read.
  logic        wq_full;
  logic        wq_empty;
  logic        wq_pop;
  tmb_ing_wr_t wq_out;

  // Fill counts are not needed.
  // verilator lint_off PINCONNECTEMPTY
  tmb_fifo #(
      .T    (tmb_ing_wr_t),
      .DEPTH(2)
  ) u_write_queue (
      .clk  (clk),
      .rst_n(rst_n),
      .push (wq_push),
      .din  (wq_in),
      .full (wq_full),
      .pop  (wq_pop),
      .dout (wq_out),
      .empty(wq_empty),
      .count()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign wq_pop = !ing_rd_en && !wq_empty;

  tmb_ram_sp #(
      .WIDTH(256),
      .DEPTH(ING_WORDS)
  ) u_ram (
      .clk  (clk),
      .ce   (ing_rd_en || wq_pop),
      .we   (wq_pop),
      .addr (ing_rd_en ? ing_rd_addr : wq_out.addr),
      .wdata(wq_out.data),
      .rdata(ing_rd_data)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [ING_PTR_W-1:0] committed;
  assign committed = commit_ptr_q - free_ptr_q;

  a_read_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) ing_rd_en |=> !ing_rd_en)
  else $error("tmb_rx_ingress: reads in consecutive cycles");

  a_read_committed :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_rd_en |-> {1'b0, ing_rd_addr - free_ptr_q[7:0]} < committed)
  else $error("tmb_rx_ingress: read of a word that is not committed");

  a_free_committed :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_free_valid |-> ing_free_words <= committed)
  else $error("tmb_rx_ingress: free beyond the committed words");

  a_pointer_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      committed <= used && used <= ING_PTR_W'(unsigned'(ING_WORDS)))
  else $error("tmb_rx_ingress: pointers out of order");

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) wq_push |-> !wq_full)
  else $error("tmb_rx_ingress: write queue overflow");

  a_kept_in_ram :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid && done_keep |-> wq_empty)
  else $error("tmb_rx_ingress: frame kept before its words reached the RAM");

  a_verdict_apart :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> !pl_valid)
  else $error("tmb_rx_ingress: verdict in a cycle with payload");

  a_desc_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      (desc_push |-> desc_cnt_q < DESC_CNT_W'(unsigned'(DESC_LIMIT))) and
      (ing_free_valid && !desc_push |-> desc_cnt_q != '0))
  else $error("tmb_rx_ingress: descriptor count out of range");
`endif

endmodule
