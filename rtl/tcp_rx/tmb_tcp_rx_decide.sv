// =============================================================================
// tmb_tcp_rx_decide.sv : segment decision of H3
// =============================================================================

module tmb_tcp_rx_decide
  import tmb_pkg::*;
  import tmb_tcp_rx_pkg::*;
(
    // Only the flags and the payload fields are read here.
    // verilator lint_off UNUSEDSIGNAL
    input  tmb_rx_desc_t                   desc,
    // verilator lint_on UNUSEDSIGNAL
    input  logic           [SESSION_W-1:0] session,
    input  logic           [    SEQ_W-1:0] rcv_nxt,
    input  logic                           fin_rcvd,
    input  tmb_tcp_state_e                 state,
    input  logic                           acceptable,
    input  logic                           ahead,
    input  logic           [    SEQ_W-1:0] off,
    input  logic           [    LEN_W-1:0] trim,
    input  logic           [    LEN_W-1:0] avail,
    input  logic           [    LEN_W-1:0] room,
    input  logic           [    LEN_W-1:0] win,
    input  logic                           win_over,
    input  logic           [    SEQ_W-1:0] rel_start [SLOTS],
    input  logic           [    SEQ_W-1:0] rel_end   [SLOTS],
    input  logic           [    SLOTS-1:0] mine,
    input  logic           [    SLOTS-1:0] slot_valid,
    input  logic           [    SLOTS-1:0] slot_copy,
    input  logic           [    SLOTS-1:0] slot_drain,
    output tmb_rx_decide_t                 dec,
    output logic           [    SLOTS-1:0] connect,
    output logic           [    SLOTS-1:0] slot_free,
    output logic           [    LEN_W-1:0] store_len
);

  function automatic logic [FREE_W-1:0] ingress_words(logic [4:0] first, logic [PLEN_W-1:0] len);
    logic [12:0] span;
    span = 13'(first) + 13'(len) + 13'd31;
    return (len == '0) ? '0 : FREE_W'(span >> 5);
  endfunction

  function automatic logic [LEN_W-1:0] min_len(logic [LEN_W-1:0] a, logic [LEN_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  // ===========================================================================
  // Lengths and slot compares
  // ===========================================================================

  logic              syn;
  logic              rst;
  logic              fin;
  logic              ack;
  logic [PLEN_W-1:0] plen;
  logic              synced;
  logic [ LEN_W-1:0] deliver;
  logic              fin_take;
  logic [ LEN_W-1:0] adv;
  logic [       4:0] offset;
  logic [SLOT_W-1:0] free_slot;
  logic              covered;
  logic              hole;

  assign syn = desc.flags[TCP_SYN];
  assign rst = desc.flags[TCP_RST];
  assign fin = desc.flags[TCP_FIN];
  assign ack = desc.flags[TCP_ACK];
  assign plen = desc.payload_len;
  assign synced = (state != TCP_CLOSED) && (state != TCP_SYN_SENT);
  assign offset = desc.payload_ptr[4:0];
  assign fin_take = fin && (win_over || avail < win);
  assign deliver = win_over ? avail : min_len(avail, win);
  assign adv = deliver + LEN_W'(fin_take);
  assign store_len = min_len(min_len(LEN_W'(plen), room), LEN_W'(SLOT_BYTES) - LEN_W'(offset));
  assign slot_free = ~(slot_valid | slot_copy | slot_drain);

  always_comb begin
    free_slot = '0;
    covered   = 1'b0;
    hole      = 1'b0;
    for (int k = SLOTS - 1; k >= 0; k--) begin
      connect[k] = mine[k] && ($signed(rel_start[k]) <= 0);
      if (slot_free[k]) free_slot = SLOT_W'(unsigned'(k));
    end
    for (int k = 0; k < SLOTS; k++) begin
      if (mine[k] && rel_start[k] <= off && off + SEQ_W'(store_len) <= rel_end[k]) begin
        covered = 1'b1;
      end
      if (mine[k] && rel_start[k] <= SEQ_W'(adv)) hole = 1'b1;
    end
  end

  // ===========================================================================
  // Decision
  // ===========================================================================

  logic free_only;

  assign free_only = (plen != '0);

  always_comb begin
    dec               = '0;
    dec.ack_req       = ACKREQ_NONE;
    dec.rcv_nxt       = rcv_nxt;
    dec.mv.session    = session;
    dec.mv.free_words = ingress_words(desc.payload_ptr[4:0], plen);
    dec.mv.op         = MV_FREE;
    dec.cmd           = free_only;

    if (state == TCP_SYN_SENT) begin
      dec.accepted     = syn || rst;
      dec.payload_drop = (syn || rst) && (plen != '0);
    end else if (!synced) begin
      dec.accepted = 1'b0;
    end else if (rst) begin
      dec.accepted = acceptable;
    end else if (!acceptable) begin
      dec.ack_req      = ACKREQ_DUP;
      dec.unacceptable = 1'b1;
    end else if (!ack) begin
      dec.payload_drop = (plen != '0);
    end else if (ahead) begin
      dec.accepted = 1'b1;
      if (plen == '0) begin
        dec.ack_req = fin ? ACKREQ_DUP : ACKREQ_NONE;
      end else begin
        dec.ack_req = ACKREQ_DUP;
        if (fin_rcvd) begin
          dec.payload_drop = 1'b1;
        end else if (covered) begin
          dec.ack_req = ACKREQ_DUP;
        end else if (|slot_free) begin
          dec.alloc        = 1'b1;
          dec.slot         = free_slot;
          dec.out_of_order = 1'b1;
          dec.mv.op        = MV_COPY;
          dec.mv.slot      = free_slot;
          dec.mv.addr      = desc.payload_ptr;
          dec.mv.len       = store_len;
        end else begin
          dec.reorder_drop = 1'b1;
        end
      end
    end else begin
      dec.accepted = 1'b1;
      if (fin_rcvd) begin
        dec.ack_req      = (avail != '0 || fin) ? ACKREQ_DUP : ACKREQ_NONE;
        dec.payload_drop = (avail != '0);
      end else begin
        dec.advance      = (adv != '0);
        dec.rcv_nxt      = rcv_nxt + SEQ_W'(adv);
        dec.fin_take     = fin_take;
        dec.hand_off     = hole && !fin_take;
        dec.discard      = fin_take ? mine : '0;
        dec.payload_drop = (deliver != avail);
        if (adv == '0) dec.ack_req = ACKREQ_NONE;
        else if (hole || fin_take) dec.ack_req = ACKREQ_NOW;
        else dec.ack_req = ACKREQ_DELAYED;
        if (deliver != '0) begin
          dec.mv.op   = MV_DELIVER;
          dec.mv.addr = desc.payload_ptr + INGRESS_ADDR_W'(trim);
          dec.mv.len  = deliver;
        end
      end
    end
    dec.fin_rcvd = fin_rcvd || dec.fin_take;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  always_comb begin
    a_alloc_free :
    assert final (!dec.alloc || slot_free[dec.slot])
    else $error("tmb_tcp_rx_decide: allocation of a slot in use");

    a_no_drain_after_fin :
    assert final (!dec.hand_off || !dec.fin_rcvd)
    else $error("tmb_tcp_rx_decide: drain of a stored segment above a received FIN");

    a_copy_in_slot :
    assert final (!dec.alloc || int'(desc.payload_ptr[4:0]) + int'(store_len) <= SLOT_BYTES)
    else $error("tmb_tcp_rx_decide: copy beyond its slot");
  end
`endif

endmodule
