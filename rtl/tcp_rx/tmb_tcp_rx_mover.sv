// =============================================================================
// tmb_tcp_rx_mover.sv : payload delivery, reorder copies and drains
// =============================================================================

module tmb_tcp_rx_mover
  import tmb_pkg::*;
  import tmb_tcp_rx_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        cmd_push,
    input  tmb_mv_cmd_t                 cmd,
    output logic                        cmd_full,
    output logic                        ing_rd_en,
    output logic        [          7:0] ing_rd_addr,
    input  logic        [        255:0] ing_rd_data,
    output logic                        ing_free_valid,
    output logic        [   FREE_W-1:0] ing_free_words,
    output logic                        copy_done_valid,
    output logic        [   SLOT_W-1:0] copy_done_slot,
    output logic                        drain_done_valid,
    output logic        [   SLOT_W-1:0] drain_done_slot,
    output logic                        rxp_tvalid,
    input  logic                        rxp_tready,
    output logic        [         63:0] rxp_tdata,
    output logic        [          7:0] rxp_tkeep,
    output logic                        rxp_tlast,
    output logic        [SESSION_W-1:0] rxp_tuser
);

  localparam int WORDS_W = 7;  // up to 65 words per command

  // ===========================================================================
  // Command queue
  // ===========================================================================

  logic        cq_empty;
  logic        cq_pop;
  tmb_mv_cmd_t cq_head;

  // Fill count is not needed.
  // verilator lint_off PINCONNECTEMPTY
  tmb_fifo #(
      .T    (tmb_mv_cmd_t),
      .DEPTH(MOVER_DEPTH)
  ) u_commands (
      .clk  (clk),
      .rst_n(rst_n),
      .push (cmd_push),
      .din  (cmd),
      .full (cmd_full),
      .pop  (cq_pop),
      .dout (cq_head),
      .empty(cq_empty),
      .count()
  );
  // verilator lint_on PINCONNECTEMPTY

  // ===========================================================================
  // Active command
  // ===========================================================================

  logic                      act_q;
  // The length field is counted down in rem_q instead.
  // verilator lint_off UNUSEDSIGNAL
  tmb_mv_cmd_t               cur_q;
  // verilator lint_on UNUSEDSIGNAL
  logic        [WORDS_W-1:0] nwords_q;
  logic        [WORDS_W-1:0] rd_cnt_q;
  logic        [WORDS_W-1:0] wr_cnt_q;
  logic                      empty_cmd;
  logic                      done;
  logic        [       12:0] span;

  assign cq_pop    = !act_q && !cq_empty;
  assign empty_cmd = (cq_head.op == MV_FREE) || (cq_head.len == '0);
  assign span      = 13'(cq_head.addr[4:0]) + 13'(cq_head.len) + 13'd31;

  // ===========================================================================
  // Reads
  // ===========================================================================

  logic         from_slot;
  logic         rd_last_q;
  logic         inflight_q;
  logic         inflight_slot_q;
  logic         can_read;
  logic [  1:0] wf_count;
  logic         wf_empty;
  logic         wf_full;
  logic         wf_pop;
  logic [255:0] wf_head;
  logic [255:0] slot_rdata;
  logic [  7:0] ing_word;
  logic [  5:0] slot_word;

  assign from_slot = (cur_q.op == MV_DRAIN);
  assign can_read  = act_q && (rd_cnt_q < nwords_q) && !rd_last_q &&
                     ({1'b0, wf_count} + 3'(inflight_q) < 3'd2);
  assign ing_word = cur_q.addr[12:5] + 8'(rd_cnt_q);
  assign slot_word = cur_q.addr[10:5] + rd_cnt_q[5:0];

  assign ing_rd_en = can_read && !from_slot;
  assign ing_rd_addr = ing_word;

  tmb_fifo #(
      .T    (logic [255:0]),
      .DEPTH(2)
  ) u_words (
      .clk  (clk),
      .rst_n(rst_n),
      .push (inflight_q),
      .din  (inflight_slot_q ? slot_rdata : ing_rd_data),
      .full (wf_full),
      .pop  (wf_pop),
      .dout (wf_head),
      .empty(wf_empty),
      .count(wf_count)
  );

  // ===========================================================================
  // Copy into a reorder slot
  // ===========================================================================

  logic copy_write;

  assign copy_write = act_q && (cur_q.op == MV_COPY) && !wf_empty;

  tmb_ram_sp #(
      .WIDTH(256),
      .DEPTH(SLOTS * SLOT_WORDS)
  ) u_reorder (
      .clk  (clk),
      .ce   (copy_write || (can_read && from_slot)),
      .we   (copy_write),
      .addr (copy_write ? {cur_q.slot, wr_cnt_q[5:0]} : {cur_q.slot, slot_word}),
      .wdata(wf_head),
      .rdata(slot_rdata)
  );

  // ===========================================================================
  // Byte packer to the received payload stream
  // ===========================================================================

  logic                      pack;
  logic                      cur_valid_q;
  logic          [    255:0] cur_word_q;
  logic          [      4:0] offset_q;
  logic          [LEN_W-1:0] rem_q;
  logic          [      3:0] nbytes;
  logic          [      5:0] used_end;
  logic                      need_next;
  logic                      load_cur;
  logic                      emit;
  logic                      skid_ready;
  logic          [    511:0] window;
  tmb_rxp_beat_t             beat;

  assign pack      = act_q && (cur_q.op == MV_DELIVER || cur_q.op == MV_DRAIN);
  assign nbytes    = (rem_q >= LEN_W'(unsigned'(8))) ? 4'd8 : 4'(rem_q);
  assign used_end  = 6'(offset_q) + 6'(nbytes);
  assign need_next = (used_end > 6'd32);
  assign load_cur  = pack && !cur_valid_q && !wf_empty;
  assign emit      = pack && cur_valid_q && (!need_next || !wf_empty) && skid_ready;
  assign window    = {wf_head, cur_word_q};

  always_comb begin
    beat      = '0;
    beat.user = cur_q.session;
    beat.last = (rem_q <= LEN_W'(unsigned'(8)));
    for (int lane = 0; lane < 8; lane++) begin
      beat.data[8*lane+:8] = window[8*(int'(offset_q)+lane)+:8];
      beat.keep[lane]      = (4'(unsigned'(lane)) < nbytes);
    end
  end

  assign wf_pop = copy_write || load_cur || (emit && used_end >= 6'd32 && !wf_empty &&
                                            (need_next || rem_q != LEN_W'(nbytes)));

  tmb_skid #(
      .T(tmb_rxp_beat_t)
  ) u_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(emit),
      .s_ready(skid_ready),
      .s_data (beat),
      .m_valid(rxp_tvalid),
      .m_ready(rxp_tready),
      .m_data ({rxp_tdata, rxp_tkeep, rxp_tlast, rxp_tuser})
  );

  // ===========================================================================
  // Sequencing
  // ===========================================================================

  always_comb begin
    done = 1'b0;
    if (cq_pop && empty_cmd) done = 1'b1;
    if (copy_write && wr_cnt_q == nwords_q - 1'b1) done = 1'b1;
    if (emit && rem_q == LEN_W'(nbytes)) done = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_q            <= 1'b0;
      nwords_q         <= '0;
      rd_cnt_q         <= '0;
      wr_cnt_q         <= '0;
      rd_last_q        <= 1'b0;
      inflight_q       <= 1'b0;
      inflight_slot_q  <= 1'b0;
      cur_valid_q      <= 1'b0;
      offset_q         <= '0;
      rem_q            <= '0;
      copy_done_valid  <= 1'b0;
      copy_done_slot   <= '0;
      drain_done_valid <= 1'b0;
      drain_done_slot  <= '0;
    end else begin
      rd_last_q       <= can_read;
      inflight_q      <= can_read;
      inflight_slot_q <= from_slot;
      if (can_read) rd_cnt_q <= rd_cnt_q + 1'b1;
      if (copy_write) wr_cnt_q <= wr_cnt_q + 1'b1;

      // Start
      if (cq_pop) begin
        act_q       <= !empty_cmd;
        nwords_q    <= WORDS_W'(span >> 5);
        rd_cnt_q    <= '0;
        wr_cnt_q    <= '0;
        cur_valid_q <= 1'b0;
        offset_q    <= cq_head.addr[4:0];
        rem_q       <= cq_head.len;
      end

      // Pack
      if (load_cur) cur_valid_q <= 1'b1;
      if (emit) begin
        rem_q <= rem_q - LEN_W'(nbytes);
        if (rem_q == LEN_W'(nbytes)) begin
          cur_valid_q <= 1'b0;
        end else if (used_end >= 6'd32) begin
          offset_q    <= 5'(used_end - 6'd32);
          cur_valid_q <= !wf_empty;
        end else begin
          offset_q <= 5'(used_end);
        end
      end

      // Finish
      if (done) act_q <= 1'b0;
      copy_done_valid  <= 1'b0;
      drain_done_valid <= 1'b0;
      if (done) begin
        if (cq_pop) begin
          copy_done_valid  <= (cq_head.op == MV_COPY);
          copy_done_slot   <= cq_head.slot;
          drain_done_valid <= (cq_head.op == MV_DRAIN);
          drain_done_slot  <= cq_head.slot;
        end else begin
          copy_done_valid  <= (cur_q.op == MV_COPY);
          copy_done_slot   <= cur_q.slot;
          drain_done_valid <= (cur_q.op == MV_DRAIN);
          drain_done_slot  <= cur_q.slot;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cq_pop) cur_q <= cq_head;
    if (load_cur || (emit && used_end >= 6'd32 && !wf_empty)) cur_word_q <= wf_head;
  end

  // ===========================================================================
  // Ingress frees in descriptor order
  // ===========================================================================

  // A descriptor set aside behind a removal has its command pushed after
  // those of later descriptors, so a free that is not the next in order is
  // parked by ordinal until the older ones have left.
  localparam int ORDS = 1 << ORD_W;

  logic [FREE_W-1:0] fin_words;
  logic [ ORD_W-1:0] fin_ord;
  logic              fin_free;
  logic              fin_next;
  logic [ ORD_W-1:0] free_head_q;
  logic [  ORDS-1:0] parked_q;
  logic [FREE_W-1:0] parked_words_q[ORDS];

  assign fin_words = cq_pop ? cq_head.free_words : cur_q.free_words;
  assign fin_ord   = cq_pop ? cq_head.ord : cur_q.ord;
  assign fin_free  = done && ((cq_pop ? cq_head.op : cur_q.op) != MV_DRAIN) && (fin_words != '0);
  assign fin_next  = fin_free && (fin_ord == free_head_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_head_q    <= '0;
      parked_q       <= '0;
      ing_free_valid <= 1'b0;
      ing_free_words <= '0;
    end else begin
      ing_free_valid <= fin_next || parked_q[free_head_q];
      if (fin_next) begin
        ing_free_words <= fin_words;
        free_head_q    <= free_head_q + 1'b1;
      end else if (parked_q[free_head_q]) begin
        ing_free_words        <= parked_words_q[free_head_q];
        parked_q[free_head_q] <= 1'b0;
        free_head_q           <= free_head_q + 1'b1;
      end
      if (fin_free && !fin_next) parked_q[fin_ord] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (fin_free && !fin_next) parked_words_q[fin_ord] <= fin_words;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_words_room :
  assert property (@(posedge clk) disable iff (!rst_n) inflight_q |-> !wf_full || wf_pop)
  else $error("tmb_tcp_rx_mover: word buffer overflow");

  a_drained_at_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && !cq_pop |-> rd_cnt_q == nwords_q && !inflight_q && (wf_count == 2'(wf_pop)))
  else $error("tmb_tcp_rx_mover: words left over at the end of a command");

  a_slot_bounds :
  assert property (@(posedge clk) disable iff (!rst_n)
      cq_pop && cq_head.op inside {MV_COPY, MV_DRAIN} |->
      ((cq_head.op == MV_COPY) ? int'(cq_head.addr[4:0]) : int'(cq_head.addr[10:0])) +
      int'(cq_head.len) <= SLOT_BYTES)
  else $error("tmb_tcp_rx_mover: command outside its slot");

  a_free_next :
  assert property (@(posedge clk) disable iff (!rst_n) fin_next |-> !parked_q[free_head_q])
  else $error("tmb_tcp_rx_mover: ordinal freed twice");

  a_free_once :
  assert property (@(posedge clk) disable iff (!rst_n) fin_free && !fin_next |-> !parked_q[fin_ord])
  else $error("tmb_tcp_rx_mover: ordinal freed twice");

  a_rxp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxp_tvalid && !rxp_tready |=> rxp_tvalid && $stable(
      {rxp_tdata, rxp_tkeep, rxp_tlast}
  ))
  else $error("tmb_tcp_rx_mover: rxp changed while stalled");

  a_rxp_keep :
  assert property (@(posedge clk) disable iff (!rst_n) rxp_tvalid |-> rxp_tkeep != '0 && $onehot(
      {1'b0, rxp_tkeep} + 9'd1
  ) && (rxp_tlast || rxp_tkeep == '1))
  else $error("tmb_tcp_rx_mover: rxp keep not contiguous");
`endif

endmodule
