// =============================================================================
// tmb_rx_hdr.sv : header field capture and checksum sums
// =============================================================================

module tmb_rx_hdr
  import tmb_pkg::*;
  import tmb_rx_parse_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic             [47:0] local_mac,
    input  logic             [31:0] local_ip,
    input  logic                    rx_valid,
    input  tmb_rxb_t                rx_beat,
    output logic                    trig_valid,
    output tmb_rx_class_t           trig_class,
    output tmb_cam_key_t            trig_key,
    output logic                    end_valid,
    output tmb_rx_end_t             end_rec,
    output logic             [15:0] end_tcp_len,
    output tmb_rx_opt_area_t        end_opts,
    output logic             [31:0] ip_sum,
    output logic             [31:0] tcp_sum,
    output logic                    pl_valid,
    output logic             [63:0] pl_data,
    output logic                    pl_first,
    output logic                    pl_last
);

  localparam int OPT_WORDS = OPT_BYTES / 4;
  localparam logic [WORD_IDX_W-1:0] WORD_NONE = '1;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic logic [15:0] be16(logic [63:0] data, int lane);
    return {data[8*lane+:8], data[8*(lane+1)+:8]};
  endfunction

  function automatic logic [31:0] be32(logic [63:0] data, logic slot);
    logic [5:0] base;
    base = slot ? 6'd32 : 6'd0;
    return {data[base+:8], data[base+8+:8], data[base+16+:8], data[base+24+:8]};
  endfunction

  function automatic logic is_vlan(logic [15:0] type_field);
    return (type_field == ETH_CTAG) || (type_field == ETH_STAG);
  endfunction

  function automatic logic [17:0] sum4(logic [63:0] data);
    return 18'(be16(data, 0)) + 18'(be16(data, 2)) + 18'(be16(data, 4)) + 18'(be16(data, 6));
  endfunction

  // ===========================================================================
  // Raw beat register
  // ===========================================================================

  logic                      raw_valid_q;
  tmb_rxb_t                  raw_q;
  logic     [BEAT_IDX_W-1:0] raw_idx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raw_valid_q <= 1'b0;
      raw_idx_q   <= '0;
    end else begin
      raw_valid_q <= rx_valid;
      if (rx_valid) begin
        if (rx_beat.first) raw_idx_q <= '0;
        else if (raw_idx_q != '1) raw_idx_q <= raw_idx_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rx_valid) raw_q <= rx_beat;
  end

  // ===========================================================================
  // S0: shifted beat and Ethernet header
  // ===========================================================================

  // Shifted beat n holds frame bytes 8n+2 .. 8n+9, so every IPv4 and TCP
  // header word sits in one half of a beat whatever the tag count.
  logic [63:0] s0_data;
  logic [ 7:0] s0_keep;
  logic        s0_next_ok;

  assign s0_next_ok = !raw_q.last && rx_valid;
  assign s0_data    = {rx_beat.data[15:0], raw_q.data[63:16]};
  assign s0_keep    = {s0_next_ok ? rx_beat.keep[1:0] : 2'b00, raw_q.keep[7:2]};

  logic        da_ok_q;
  logic [15:0] et0_q;
  logic [15:0] et1_q;
  logic [15:0] et2_q;
  logic        et0_seen_q;
  logic        et1_seen_q;
  logic [47:0] raw_da;

  assign raw_da = {
    raw_q.data[7:0],
    raw_q.data[15:8],
    raw_q.data[23:16],
    raw_q.data[31:24],
    raw_q.data[39:32],
    raw_q.data[47:40]
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      da_ok_q    <= 1'b0;
      et0_seen_q <= 1'b0;
      et1_seen_q <= 1'b0;
      et0_q      <= '0;
      et1_q      <= '0;
      et2_q      <= '0;
    end else if (raw_valid_q) begin
      case (raw_idx_q)
        8'd0: begin
          da_ok_q    <= (raw_da == local_mac) || raw_da[40];
          et0_seen_q <= 1'b0;
          et1_seen_q <= 1'b0;
        end
        8'd1: begin
          et0_q      <= be16(raw_q.data, 4);
          et0_seen_q <= (raw_q.keep[5:4] == 2'b11);
        end
        8'd2: begin
          et1_q      <= be16(raw_q.data, 0);
          et2_q      <= be16(raw_q.data, 4);
          et1_seen_q <= (raw_q.keep[5:4] == 2'b11);
        end
        default: ;
      endcase
    end
  end

  // ===========================================================================
  // S1: registered shifted beat
  // ===========================================================================

  logic                  s_valid_q;
  logic [          63:0] s_data_q;
  logic [           7:0] s_keep_q;
  logic                  s_first_q;
  logic                  s_last_q;
  logic                  s_error_q;
  logic [BEAT_IDX_W-1:0] s_idx_q;
  logic [           3:0] s_kcnt_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_valid_q <= 1'b0;
      s_first_q <= 1'b0;
      s_last_q  <= 1'b0;
      s_error_q <= 1'b0;
      s_idx_q   <= '0;
    end else begin
      s_valid_q <= raw_valid_q;
      if (raw_valid_q) begin
        s_first_q <= raw_q.first;
        s_last_q  <= raw_q.last;
        s_error_q <= raw_q.error;
        s_idx_q   <= raw_idx_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (raw_valid_q) begin
      s_data_q <= s0_data;
      s_keep_q <= s0_keep;
      s_kcnt_q <= 4'(unsigned'($countones(raw_q.keep)));
    end
  end

  // Ethernet summary
  logic                        vlan0;
  logic                        vlan1;
  logic       [           1:0] vlans;
  logic       [WORD_IDX_W-1:0] l3w;
  logic       [          15:0] etype_val;
  logic                        etype_known;
  tmb_etype_e                  etype;
  logic                        ipv4;

  assign vlan0 = is_vlan(et0_q);
  assign vlan1 = is_vlan(et1_q);
  assign vlans = !vlan0 ? 2'd0 : (!vlan1 ? 2'd1 : 2'd2);
  assign l3w = WORD_IDX_W'(3) + WORD_IDX_W'(vlans);
  assign etype_val = (vlans == 2'd0) ? et0_q : ((vlans == 2'd1) ? et1_q : et2_q);
  assign etype_known = (vlans == 2'd0) ? et0_seen_q : et1_seen_q;

  always_comb begin
    etype = ETYPE_OTHER;
    if (etype_known && etype_val == ETH_IPV4) etype = ETYPE_IPV4;
    if (etype_known && etype_val == ETH_ARP) etype = ETYPE_ARP;
  end

  assign ipv4 = (etype == ETYPE_IPV4);

  // ===========================================================================
  // S1: header words
  // ===========================================================================

  logic s_first_beat;
  assign s_first_beat = s_valid_q && s_first_q;

  // IPv4 header
  logic [3:0] version_q, version_d;
  logic [3:0] ihl_q, ihl_d;
  logic [15:0] total_len_q, total_len_d;
  logic w0_seen_q, w0_seen_d;
  logic frag_q, frag_d;
  logic [7:0] proto_q, proto_d;
  logic [31:0] src_ip_q, src_ip_d;
  logic [31:0] dst_ip_q, dst_ip_d;
  logic w4_seen_q, w4_seen_d;
  logic [WORD_IDX_W-1:0] t_word_q, t_word_d;
  logic [16:0] ip_end_q, ip_end_d;  // shifted-stream offset after the IP datagram

  // TCP and ICMP header
  logic [15:0] sport_q, sport_d;
  logic [15:0] dport_q, dport_d;
  logic [7:0] icmp_type_q, icmp_type_d;
  logic t_seen_q, t_seen_d;
  logic [31:0] seq_q, seq_d;
  logic [31:0] ack_q, ack_d;
  logic [3:0] doff_q, doff_d;
  logic [7:0] flags_q, flags_d;
  logic [15:0] window_q, window_d;
  logic t3_seen_q, t3_seen_d;
  logic [31:0] opt_q[OPT_WORDS];
  logic [31:0] opt_d[OPT_WORDS];

  // ARP target address
  logic [31:0] tpa_q, tpa_d;
  logic arp_seen_q, arp_seen_d;

  // Trigger latch
  logic trig_done_q;

  always_comb begin
    logic [WORD_IDX_W-1:0] word;
    logic [          31:0] value;
    logic [           4:0] ihl_eff;

    word        = '0;
    value       = '0;
    ihl_eff     = '0;
    version_d   = version_q;
    ihl_d       = ihl_q;
    total_len_d = total_len_q;
    w0_seen_d   = w0_seen_q && !s_first_beat;
    frag_d      = frag_q;
    proto_d     = proto_q;
    src_ip_d    = src_ip_q;
    dst_ip_d    = dst_ip_q;
    w4_seen_d   = w4_seen_q && !s_first_beat;
    t_word_d    = s_first_beat ? WORD_NONE : t_word_q;
    ip_end_d    = s_first_beat ? '0 : ip_end_q;
    sport_d     = sport_q;
    dport_d     = dport_q;
    icmp_type_d = icmp_type_q;
    t_seen_d    = t_seen_q && !s_first_beat;
    seq_d       = seq_q;
    ack_d       = ack_q;
    doff_d      = doff_q;
    flags_d     = flags_q;
    window_d    = window_q;
    t3_seen_d   = t3_seen_q && !s_first_beat;
    tpa_d       = tpa_q;
    arp_seen_d  = arp_seen_q && !s_first_beat;
    for (int k = 0; k < OPT_WORDS; k++) opt_d[k] = s_first_beat ? '0 : opt_q[k];

    if (s_valid_q) begin
      for (int slot = 0; slot < 2; slot++) begin
        word  = {s_idx_q, 1'(unsigned'(slot))};
        value = be32(s_data_q, 1'(unsigned'(slot)));

        // Network layer
        if (word == l3w) begin
          version_d   = value[31:28];
          ihl_d       = value[27:24];
          total_len_d = value[15:0];
          w0_seen_d   = 1'b1;
          ihl_eff     = (value[27:24] < 4'd5) ? 5'd5 : {1'b0, value[27:24]};
          t_word_d    = l3w + WORD_IDX_W'(ihl_eff);
          ip_end_d    = {6'd0, l3w, 2'b00} + {1'b0, value[15:0]};
        end
        if (word == l3w + 1) frag_d = value[13] || (value[12:0] != '0);
        if (word == l3w + 2) proto_d = value[23:16];
        if (word == l3w + 3) src_ip_d = value;
        if (word == l3w + 4) begin
          dst_ip_d  = value;
          w4_seen_d = 1'b1;
        end
        if (word == l3w + 6) begin
          tpa_d      = value;
          arp_seen_d = 1'b1;
        end

        // Transport layer
        if (t_word_q != WORD_NONE) begin
          if (word == t_word_q) begin
            sport_d     = value[31:16];
            dport_d     = value[15:0];
            icmp_type_d = value[31:24];
            t_seen_d    = 1'b1;
          end
          if (word == t_word_q + 1) seq_d = value;
          if (word == t_word_q + 2) ack_d = value;
          if (word == t_word_q + 3) begin
            doff_d    = value[31:28];
            flags_d   = value[23:16];
            window_d  = value[15:0];
            t3_seen_d = 1'b1;
          end
          for (int k = 0; k < OPT_WORDS; k++) begin
            if (word == t_word_q + WORD_IDX_W'(unsigned'(5 + k))) opt_d[k] = value;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w0_seen_q   <= 1'b0;
      w4_seen_q   <= 1'b0;
      t_seen_q    <= 1'b0;
      t3_seen_q   <= 1'b0;
      arp_seen_q  <= 1'b0;
      t_word_q    <= WORD_NONE;
      ip_end_q    <= '0;
      ihl_q       <= '0;
      trig_done_q <= 1'b0;
    end else begin
      w0_seen_q   <= w0_seen_d;
      w4_seen_q   <= w4_seen_d;
      t_seen_q    <= t_seen_d;
      t3_seen_q   <= t3_seen_d;
      arp_seen_q  <= arp_seen_d;
      t_word_q    <= t_word_d;
      ip_end_q    <= ip_end_d;
      ihl_q       <= ihl_d;
      trig_done_q <= (trig_done_q && !s_first_beat) || trig_valid;
    end
  end

  always_ff @(posedge clk) begin
    version_q   <= version_d;
    total_len_q <= total_len_d;
    frag_q      <= frag_d;
    proto_q     <= proto_d;
    src_ip_q    <= src_ip_d;
    dst_ip_q    <= dst_ip_d;
    sport_q     <= sport_d;
    dport_q     <= dport_d;
    icmp_type_q <= icmp_type_d;
    seq_q       <= seq_d;
    ack_q       <= ack_d;
    doff_q      <= doff_d;
    flags_q     <= flags_d;
    window_q    <= window_d;
    tpa_q       <= tpa_d;
    opt_q       <= opt_d;
  end

  // ===========================================================================
  // S1: lookup trigger
  // ===========================================================================

  logic trig_point;
  logic [BEAT_IDX_W-1:0] arp_beat;
  logic hdr_done;
  logic ip_malformed;
  logic to_local;

  assign arp_beat = BEAT_IDX_W'((l3w + WORD_IDX_W'(6)) >> 1);

  always_comb begin
    case (etype)
      ETYPE_IPV4: trig_point = (t_word_q != WORD_NONE) && (s_idx_q == t_word_q[WORD_IDX_W-1:1]);
      ETYPE_ARP:  trig_point = (s_idx_q == arp_beat);
      default:    trig_point = (s_idx_q == l3w[WORD_IDX_W-1:1]);
    endcase
  end

  assign trig_valid = s_valid_q && (!trig_done_q || s_first_q) && (trig_point || s_last_q);

  assign hdr_done = w0_seen_d && (t_word_d != WORD_NONE) &&
                    ({1'b0, s_idx_q, 1'b1} + 1'b1 >= {1'b0, t_word_d});
  assign ip_malformed = ipv4 && (!w0_seen_d || version_d != 4'd4 || ihl_d < 4'd5 ||
                                 total_len_d < {10'd0, ihl_d, 2'b00} || !hdr_done);
  assign to_local = ipv4 && !ip_malformed && (dst_ip_d == local_ip) && !frag_d;

  always_comb begin
    trig_class              = '0;
    trig_class.da_ok        = da_ok_q;
    trig_class.etype        = etype;
    trig_class.vlans        = vlans;
    trig_class.ip_malformed = ip_malformed;
    trig_class.tcp_cand     = to_local && (proto_d == 8'd6);
    trig_class.tcp_seen     = t_seen_d;
    trig_class.icmp_echo    = to_local && (proto_d == 8'd1) && t_seen_d && (icmp_type_d == 8'd8);
    trig_class.arp_local    = (etype == ETYPE_ARP) && arp_seen_d && (tpa_d == local_ip);
  end

  assign trig_key = '{peer_ip: src_ip_d, peer_port: sport_d, local_port: dport_d};

  // ===========================================================================
  // S1: frame end record
  // ===========================================================================

  logic [11:0] frame_len;
  logic [16:0] ip_frame_end;
  logic [15:0] tcp_len;
  logic [15:0] tcp_hdr_len;
  logic [WORD_IDX_W-1:0] pay_word_d;

  assign frame_len = {1'b0, s_idx_q, 3'b000} + 12'(s_kcnt_q);
  assign ip_frame_end = {6'd0, l3w, 2'b10} + {1'b0, total_len_d};
  assign tcp_len = total_len_d - {10'd0, ihl_d, 2'b00};
  assign tcp_hdr_len = {10'd0, doff_d, 2'b00};
  assign pay_word_d = t_word_d + WORD_IDX_W'(doff_d);

  assign end_valid = s_valid_q && s_last_q;
  assign end_tcp_len = tcp_len;

  always_comb begin
    end_rec               = '0;
    end_rec.mac_error     = s_error_q;
    end_rec.truncated     = ipv4 && (!w0_seen_d || {5'd0, frame_len} < ip_frame_end);
    end_rec.tcp_malformed = !t3_seen_d || (doff_d < 4'd5) || (tcp_hdr_len > tcp_len);
    end_rec.seq           = seq_d;
    end_rec.ack           = ack_d;
    end_rec.flags         = flags_d;
    end_rec.window        = window_d;
    end_rec.payload_len   = PLEN_W'(tcp_len - tcp_hdr_len);
    end_rec.payload_lane4 = pay_word_d[0];

    end_opts.len          = (doff_d < 4'd5) ? '0 : OPT_LEN_W'({doff_d - 4'd5, 2'b00});
    // Option byte 4k+i is the i-th byte on the wire of word k.
    for (int k = 0; k < OPT_WORDS; k++) begin
      for (int i = 0; i < 4; i++) end_opts.bytes[8*(4*k+i)+:8] = opt_d[k][31-8*i-:8];
    end
  end

  // ===========================================================================
  // S1: payload beats for the ingress buffer
  // ===========================================================================

  logic                  cand_q;
  logic                  pay_ok_q;
  logic [BEAT_IDX_W-1:0] pay_first_q;
  logic [          13:0] pay_last_q;
  logic                  pay_ok_d;

  assign pay_ok_d = t3_seen_d && (doff_d >= 4'd5) && ({6'd0, pay_word_d, 2'b00} < ip_end_d);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_q      <= 1'b0;
      pay_ok_q    <= 1'b0;
      pay_first_q <= '0;
      pay_last_q  <= '0;
    end else if (s_valid_q) begin
      cand_q      <= ipv4 && w4_seen_d && (dst_ip_d == local_ip) && !frag_d &&
                     (proto_d == 8'd6) && (version_d == 4'd4) && (ihl_d >= 4'd5);
      pay_ok_q <= pay_ok_d;
      pay_first_q <= pay_word_d[WORD_IDX_W-1:1];
      pay_last_q <= 14'((ip_end_d - 17'd1) >> 3);
    end
  end

  assign pl_valid = s_valid_q && !s_first_q && cand_q && pay_ok_q &&
                    (s_idx_q >= pay_first_q) && ({6'd0, s_idx_q} <= pay_last_q);
  assign pl_data = s_data_q;
  assign pl_first = (s_idx_q == pay_first_q);
  assign pl_last = ({6'd0, s_idx_q} == pay_last_q);

  // ===========================================================================
  // S1 to S2: checksum lanes
  // ===========================================================================

  logic [63:0] ip_masked;
  logic [63:0] tcp_masked;

  always_comb begin
    logic [WORD_IDX_W-1:0] word;
    logic [          16:0] offset;
    logic                  in_ip;
    logic                  in_tcp;
    for (int lane = 0; lane < 8; lane++) begin
      word = {s_idx_q, 1'(lane / 4)};
      offset = {6'd0, s_idx_q, 3'(lane)};
      in_ip = ipv4 && (word >= l3w) && ((word < l3w + 5) || (word < l3w + WORD_IDX_W'(ihl_q)));
      in_tcp = ipv4 && (((t_word_q != WORD_NONE) && (word >= t_word_q) && (offset < ip_end_q)) ||
                        (word == l3w + 3) || (word == l3w + 4));
      ip_masked[8*lane+:8] = (in_ip && s_keep_q[lane]) ? s_data_q[8*lane+:8] : 8'd0;
      tcp_masked[8*lane+:8] = (in_tcp && s_keep_q[lane]) ? s_data_q[8*lane+:8] : 8'd0;
    end
  end

  logic        m_valid_q;
  logic        m_first_q;
  logic [63:0] m_ip_q;
  logic [63:0] m_tcp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_valid_q <= 1'b0;
      m_first_q <= 1'b0;
    end else begin
      m_valid_q <= s_valid_q;
      m_first_q <= s_first_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (s_valid_q) begin
      m_ip_q  <= ip_masked;
      m_tcp_q <= tcp_masked;
    end
  end

  // ===========================================================================
  // S2: one's-complement accumulators
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ip_sum  <= '0;
      tcp_sum <= '0;
    end else if (m_valid_q) begin
      ip_sum  <= (m_first_q ? 32'd0 : ip_sum) + 32'(sum4(m_ip_q));
      tcp_sum <= (m_first_q ? 32'd0 : tcp_sum) + 32'(sum4(m_tcp_q));
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_beats_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n)
      raw_valid_q && !raw_q.last |-> rx_valid && !rx_beat.first)
  else $error("tmb_rx_hdr: gap or new start inside a frame");

  a_start_after_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_valid && !rx_beat.first |-> raw_valid_q && !raw_q.last)
  else $error("tmb_rx_hdr: beat outside a frame");

  a_error_on_last :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid && rx_beat.error |-> rx_beat.last)
  else $error("tmb_rx_hdr: error flag before the last beat");

  a_one_trigger :
  assert property (@(posedge clk) disable iff (!rst_n)
      trig_valid && !s_last_q |=> !trig_valid || s_first_q)
  else $error("tmb_rx_hdr: second lookup trigger in a frame");

  a_trigger_by_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid |-> trig_valid || (trig_done_q && !s_first_q))
  else $error("tmb_rx_hdr: frame ended without a lookup trigger");
`endif

endmodule
