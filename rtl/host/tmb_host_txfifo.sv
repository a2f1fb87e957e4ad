// =============================================================================
// tmb_host_txfifo.sv : raw host transmit FIFO, store and forward
// =============================================================================

module tmb_host_txfifo
  import tmb_pkg::*;
  import tmb_host_pkg::*;
#(
    parameter tmb_cfg_t CFG   = TMB_CFG,
    parameter type      TXD_T = tmb_txd_t,
    parameter type      TXB_T = tmb_txb_t
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  tmb_glb_cfg_t         glb_cfg,
    input  logic                 htx_tvalid,
    output logic                 htx_tready,
    input  logic          [63:0] htx_tdata,
    input  logic          [ 7:0] htx_tkeep,
    input  logic                 htx_tlast,
    input  tmb_htx_user_t        htx_tuser,
    output logic                 host_valid,
    input  logic                 host_ready,
    output TXD_T                 host_desc,
    output TXB_T                 host_beat,
    output logic                 drop
);

  localparam int WORDS = CFG.host_fifo_bytes / 8;
  localparam int ADDR_W = $clog2(WORDS);
  localparam int PTR_W = ADDR_W + 1;
  localparam int BEAT_W = 8;  // beats of one frame, up to 190
  localparam int SUM_W = FLEN_W + 1;
  localparam int PF_COUNT_W = $clog2(HOST_PREFETCH + 1);

  localparam logic [5:0] INFO_LIMIT = HTX_INFO_DEPTH[5:0];
  localparam logic [PTR_W-1:0] CAPACITY = WORDS[PTR_W-1:0];
  localparam logic [SUM_W-1:0] MAX_BYTES = HTX_MAX_BYTES[SUM_W-1:0];
  localparam logic [FLEN_W-1:0] MAX_LEN = HTX_MAX_BYTES[FLEN_W-1:0];
  localparam logic [FLEN_W-1:0] MIN_LEN = HTX_MIN_BYTES[FLEN_W-1:0];
  localparam logic [PF_COUNT_W-1:0] PF_LIMIT = HOST_PREFETCH[PF_COUNT_W-1:0];
  localparam logic [FLEN_W-1:0] BEAT_ROUND = 7;

  function automatic logic [3:0] keep_bytes(logic [7:0] keep);
    logic [3:0] n;
    n = '0;
    for (int i = 0; i < 8; i++) n = n + 4'(keep[i]);
    return n;
  endfunction

  function automatic logic [7:0] keep_mask(logic [2:0] tail);
    return (tail == 3'd0) ? 8'hFF : ~(8'hFF << tail);
  endfunction

  // ===========================================================================
  // Data RAM
  // ===========================================================================

  logic              ram_we;
  logic [ADDR_W-1:0] ram_waddr;
  logic [      63:0] ram_wdata;
  logic              ram_re;
  logic [ADDR_W-1:0] ram_raddr;
  logic [      63:0] ram_rdata;

  tmb_ram_1r1w #(
      .WIDTH(64),
      .DEPTH(WORDS)
  ) u_ram (
      .clk  (clk),
      .re   (ram_re),
      .raddr(ram_raddr),
      .rdata(ram_rdata),
      .we   (ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata)
  );

  // ===========================================================================
  // Write side
  // ===========================================================================

  logic          [ PTR_W-1:0] wr_ptr_q;
  logic          [ PTR_W-1:0] commit_ptr_q;
  logic          [ PTR_W-1:0] rd_ptr_q;
  logic          [ PTR_W-1:0] used;
  logic          [FLEN_W-1:0] in_bytes_q;
  logic                       in_over_q;
  logic          [ SUM_W-1:0] frame_bytes;
  logic                       frame_over;
  logic                       frame_bad;
  logic                       in_fire;

  tmb_htx_info_t              info_in;
  tmb_htx_info_t              info_in_q;
  tmb_htx_info_t              info_out;
  logic                       info_push;
  logic                       info_push_q;
  logic                       info_pop;
  logic                       info_full;
  logic                       info_empty;
  logic          [       5:0] info_count;

  // Every beat is registered before its byte count and length check, and the
  // info of a good frame is pushed one cycle after its last beat is taken
  // from that register. The ready counts the registered beat as one word
  // and, when it is a last beat, as one info entry, like a push still in its
  // register.
  logic                       in_valid_q;
  logic          [      63:0] in_data_q;
  logic          [       7:0] in_keep_q;
  logic                       in_last_q;
  tmb_htx_user_t              in_user_q;
  logic          [       6:0] info_pending;
  logic                       in_take;
  logic          [ PTR_W-1:0] words_next;
  logic          [       6:0] infos_next;

  assign in_take = htx_tvalid && htx_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
      in_data_q  <= '0;
      in_keep_q  <= '0;
      in_last_q  <= 1'b0;
      in_user_q  <= '0;
    end else begin
      in_valid_q <= in_take;
      if (in_take) begin
        in_data_q <= htx_tdata;
        in_keep_q <= htx_tkeep;
        in_last_q <= htx_tlast;
        in_user_q <= htx_tuser;
      end
    end
  end

  assign used         = wr_ptr_q - rd_ptr_q;
  assign info_pending = 7'(info_count) + 7'(info_push_q) + 7'(in_valid_q && in_last_q);

  // htx_tready is a flop, reset low, set from the room that is left once the
  // beat of this cycle is counted. Space freed by the reader is seen one
  // cycle later.
  assign words_next   = used + PTR_W'(in_valid_q) + PTR_W'(in_take);
  assign infos_next   = info_pending + 7'(in_take && htx_tlast);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      htx_tready <= 1'b0;
    end else begin
      htx_tready <= (infos_next < 7'(INFO_LIMIT)) && (words_next < CAPACITY);
    end
  end

  assign in_fire     = in_valid_q;
  assign frame_bytes = SUM_W'(in_bytes_q) + SUM_W'(keep_bytes(in_keep_q));
  assign frame_over  = in_over_q || (frame_bytes > MAX_BYTES);
  assign frame_bad   = frame_over || (frame_bytes == '0);

  // Lanes outside tkeep are stored as zero, which is also the pad value.
  always_comb begin
    for (int i = 0; i < 8; i++) ram_wdata[8*i+:8] = in_keep_q[i] ? in_data_q[8*i+:8] : 8'h00;
  end

  assign ram_we       = in_fire && !frame_over && (in_keep_q != '0);
  assign ram_waddr    = wr_ptr_q[ADDR_W-1:0];

  assign info_push    = in_fire && in_last_q && !frame_bad;
  assign info_in.len  = frame_bytes[FLEN_W-1:0];
  assign info_in.user = in_user_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q     <= '0;
      commit_ptr_q <= '0;
      in_bytes_q   <= '0;
      in_over_q    <= 1'b0;
      drop         <= 1'b0;
      info_push_q  <= 1'b0;
      info_in_q    <= '0;
    end else begin
      drop        <= in_fire && in_last_q && frame_bad;
      info_push_q <= info_push;
      if (info_push) info_in_q <= info_in;
      if (in_fire) begin
        if (in_last_q) begin
          in_bytes_q <= '0;
          in_over_q  <= 1'b0;
          if (frame_bad) begin
            wr_ptr_q <= commit_ptr_q;
          end else begin
            wr_ptr_q     <= wr_ptr_q + PTR_W'(ram_we);
            commit_ptr_q <= wr_ptr_q + PTR_W'(ram_we);
          end
        end else begin
          in_over_q <= frame_over;
          if (!frame_over) in_bytes_q <= frame_bytes[FLEN_W-1:0];
          if (ram_we) wr_ptr_q <= wr_ptr_q + 1'b1;
        end
      end
    end
  end

  tmb_fifo #(
      .T    (tmb_htx_info_t),
      .DEPTH(HTX_INFO_DEPTH)
  ) u_info_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .push (info_push_q),
      .din  (info_in_q),
      .full (info_full),
      .pop  (info_pop),
      .dout (info_out),
      .empty(info_empty),
      .count(info_count)
  );

  // ===========================================================================
  // Read side
  // ===========================================================================

  logic                       rd_active_q;
  logic          [BEAT_W-1:0] rd_beat_q;
  logic          [BEAT_W-1:0] rd_total_q;
  logic          [BEAT_W-1:0] rd_stored_q;
  logic          [FLEN_W-1:0] rd_len_q;
  tmb_htx_user_t              rd_user_q;
  logic          [FLEN_W-1:0] load_len;
  logic                       issue;
  logic                       issue_stored;
  logic                       issue_last;

  logic                       inflight_q;
  logic                       iss_pad_q;
  logic                       iss_first_q;
  logic                       iss_last_q;
  logic          [       7:0] iss_keep_q;

  // Prefetched beat with the descriptor of its frame
  typedef struct packed {
    TXD_T desc;
    TXB_T beat;
  } entry_t;

  entry_t                  pf_in;
  entry_t                  pf_out;
  logic                    pf_full;
  logic                    pf_empty;
  logic                    pf_pop;
  logic   [PF_COUNT_W-1:0] pf_count;

  assign info_pop = !rd_active_q && !info_empty;
  assign load_len = (info_out.len < MIN_LEN) ? MIN_LEN : info_out.len;

  // Reads run ahead of the scheduler by up to four beats, so once beat 0 has
  // left, a beat is ready on every cycle until the last one.
  assign issue = rd_active_q && ((PF_COUNT_W'(inflight_q) + pf_count) < PF_LIMIT);
  assign issue_stored = rd_beat_q < rd_stored_q;
  assign issue_last = (rd_beat_q == rd_total_q - 1'b1);
  assign ram_re = issue && issue_stored;
  assign ram_raddr = rd_ptr_q[ADDR_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_active_q <= 1'b0;
      rd_beat_q   <= '0;
      rd_total_q  <= '0;
      rd_stored_q <= '0;
      rd_len_q    <= '0;
      rd_user_q   <= '0;
      rd_ptr_q    <= '0;
      inflight_q  <= 1'b0;
      iss_pad_q   <= 1'b0;
      iss_first_q <= 1'b0;
      iss_last_q  <= 1'b0;
      iss_keep_q  <= '0;
    end else begin
      inflight_q <= issue;
      if (info_pop) begin
        rd_active_q <= 1'b1;
        rd_beat_q   <= '0;
        rd_len_q    <= load_len;
        rd_user_q   <= info_out.user;
        rd_total_q  <= BEAT_W'((load_len + BEAT_ROUND) >> 3);
        rd_stored_q <= BEAT_W'((info_out.len + BEAT_ROUND) >> 3);
      end else if (issue) begin
        rd_beat_q <= rd_beat_q + 1'b1;
        if (issue_last) rd_active_q <= 1'b0;
      end
      if (ram_re) rd_ptr_q <= rd_ptr_q + 1'b1;
      if (issue) begin
        iss_pad_q   <= !issue_stored;
        iss_first_q <= (rd_beat_q == '0);
        iss_last_q  <= issue_last;
        iss_keep_q  <= issue_last ? keep_mask(rd_len_q[2:0]) : 8'hFF;
      end
    end
  end

  // Prefetched beat. The frame takes the urgency entry of the cycle its first
  // beat enters the prefetch FIFO, because only beat 0's descriptor is read.
  always_comb begin
    pf_in               = '0;
    pf_in.beat.data     = iss_pad_q ? '0 : ram_rdata;
    pf_in.beat.keep     = iss_keep_q;
    pf_in.beat.first    = iss_first_q;
    pf_in.beat.last     = iss_last_q;
    pf_in.desc.len      = rd_len_q;
    pf_in.desc.prio     = glb_cfg.urgency[rd_user_q.urgency];
    pf_in.desc.dscp_en  = glb_cfg.dscp_en;
    pf_in.desc.vid      = rd_user_q.vid;
    pf_in.desc.svid     = rd_user_q.svid;
    pf_in.desc.no_pause = 1'b0;
    pf_in.desc.spec     = 1'b0;
    case (rd_user_q.tag_mode)
      TAG_CTAG: pf_in.desc.tag_mode = TAG_CTAG;
      TAG_STAG: pf_in.desc.tag_mode = TAG_STAG;
      default:  pf_in.desc.tag_mode = TAG_NONE;
    endcase
  end

  tmb_fifo #(
      .T    (entry_t),
      .DEPTH(HOST_PREFETCH)
  ) u_prefetch (
      .clk  (clk),
      .rst_n(rst_n),
      .push (inflight_q),
      .din  (pf_in),
      .full (pf_full),
      .pop  (pf_pop),
      .dout (pf_out),
      .empty(pf_empty),
      .count(pf_count)
  );

  assign host_valid = !pf_empty;
  assign host_beat  = pf_out.beat;
  assign host_desc  = pf_out.desc;
  assign pf_pop     = host_valid && host_ready;

  // Urgency table only
  logic unused_cfg;
  assign unused_cfg = ^glb_cfg;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !htx_tready)
  else $error("tmb_host_txfifo: htx_tready high in reset");

  a_ready_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      htx_tready |-> (info_pending < 7'(INFO_LIMIT)) && ((used + PTR_W'(in_valid_q)) < CAPACITY))
  else $error("tmb_host_txfifo: htx_tready without room for the beat");

  a_htx_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      htx_tvalid && !htx_tready |=> htx_tvalid && $stable(
      htx_tdata
  ) && $stable(
      htx_tkeep
  ) && $stable(
      htx_tlast
  ) && $stable(
      htx_tuser
  ))
  else $error("tmb_host_txfifo: htx beat changed before tready");

  a_htx_keep :
  assert property (@(posedge clk) disable iff (!rst_n)
      htx_tvalid |-> (htx_tlast ? ((htx_tkeep & (htx_tkeep + 1'b1)) == '0) : (htx_tkeep == 8'hFF)))
  else $error("tmb_host_txfifo: tkeep not contiguous or partial before tlast");

  a_info_count :
  assert property (@(posedge clk) disable iff (!rst_n) info_full == (info_count == INFO_LIMIT))
  else $error("tmb_host_txfifo: info count and full disagree");

  a_info_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) info_push_q |-> !info_full)
  else $error("tmb_host_txfifo: frame info pushed into a full FIFO");

  a_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) ram_we |-> used < CAPACITY)
  else $error("tmb_host_txfifo: write into a full RAM");

  a_read_committed :
  assert property (@(posedge clk) disable iff (!rst_n) ram_re |-> rd_ptr_q != commit_ptr_q)
  else $error("tmb_host_txfifo: read beyond the last whole frame");

  a_prefetch_room :
  assert property (@(posedge clk) disable iff (!rst_n) inflight_q |-> !pf_full)
  else $error("tmb_host_txfifo: prefetch overflow");

  a_source_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_valid && !host_ready |=> host_valid && $stable(
      host_beat
  ) && $stable(
      host_desc
  ))
  else $error("tmb_host_txfifo: frame offer changed before ready");

  a_beat_every_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_valid && host_ready && !host_beat.last |=> host_valid && !host_beat.first)
  else $error("tmb_host_txfifo: gap inside a frame");

  a_length_bounds :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_valid && host_beat.first |-> (host_desc.len >= MIN_LEN)
      && (host_desc.len <= MAX_LEN))
  else $error("tmb_host_txfifo: frame length out of bounds");
`endif

endmodule
