// =============================================================================
// tmb_ctl_proto.sv : ARP resolution and replies, ICMP echo replies
// =============================================================================

module tmb_ctl_proto
  import tmb_pkg::*;
#(
    parameter tmb_cfg_t CFG      = TMB_CFG,
    parameter type      RXB_T    = tmb_rxb_t,
    parameter type      TXD_T    = tmb_txd_t,
    parameter type      TXB_T    = tmb_txb_t,
    parameter type      LOOKUP_T = tmb_arp_lookup_t,
    parameter type      RESULT_T = tmb_arp_result_t,
    parameter type      EVENT_T  = tmb_arp_event_t
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  tmb_glb_cfg_t                         glb_cfg,
    input  logic         [           31:0]       ts_now,
    input  logic                                 ctl_rx_valid,
    input  RXB_T                                 ctl_rx_beat,
    output logic                                 arp_valid,
    input  logic                                 arp_ready,
    output TXD_T                                 arp_desc,
    output TXB_T                                 arp_beat,
    input  logic                                 lookup_valid,
    output logic                                 lookup_ready,
    input  LOOKUP_T                              lookup,
    output logic                                 result_valid,
    output RESULT_T                              result,
    output logic                                 event_valid,
    output EVENT_T                               entry_event,
    output logic         [ARP_ENTRIES-1:0][47:0] entry_mac,
    input  logic         [ARP_ENTRIES-1:0]       entry_in_use,
    output tmb_stat_t                            stat_out
);

  localparam int BUF_WORDS = CFG.icmp_bytes / 8;
  localparam int ADDR_W = $clog2(BUF_WORDS);
  localparam int PTR_W = ADDR_W + 1;  // one wrap bit
  localparam int HDR_BEATS = 11;  // every rewritten byte lies below byte 88
  localparam int HDR_BYTES = 8 * HDR_BEATS;
  localparam int L3_BYTES = 28;
  localparam int SLOTS = 2;
  localparam int BEAT_W = 8;
  localparam int MIN_BEATS = 8;  // 60 bytes
  localparam logic [7:0] REPLY_TTL = 8'd64;
  localparam int POS_W = 7;  // ICMP header offset, at most 82
  localparam int POS_BEAT = 3;  // tags and IHL are all in beats 0 to 2
  localparam int VIEW_BYTES = 64;  // IP header and ICMP checksum

  typedef enum logic [1:0] {
    KIND_NONE = 2'd0,
    KIND_ARP  = 2'd1,
    KIND_ICMP = 2'd2
  } kind_e;

  // ===========================================================================
  // Input register
  // ===========================================================================

  logic rx_valid;
  RXB_T rx_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_valid <= 1'b0;
    end else begin
      rx_valid <= ctl_rx_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_rx_valid) rx_beat <= ctl_rx_beat;
  end

  // ===========================================================================
  // Reply slots
  // ===========================================================================

  logic  [    SLOTS-1:0]                     slot_ready;
  logic  [    SLOTS-1:0]                     slot_drop;
  logic  [    SLOTS-1:0][    PTR_W-1:0]      slot_start;
  logic  [    SLOTS-1:0][   FLEN_W-1:0]      slot_len;
  kind_e [    SLOTS-1:0]                     slot_kind;
  logic  [    SLOTS-1:0][HDR_BYTES-1:0][7:0] slot_hdr;
  logic                                      head;
  logic                                      tail;
  logic  [          1:0]                     slots_used;
  logic                                      slot_push;
  logic                                      slot_pop;

  // ===========================================================================
  // Receive: store, capture the header, classify at the last beat
  // ===========================================================================

  logic  [    PTR_W-1:0]                     wr_ptr;
  logic  [    PTR_W-1:0]                     commit_ptr;
  logic  [    PTR_W-1:0]                     rd_base;
  logic  [    PTR_W-1:0]                     used;
  logic                                      room;
  logic  [   BEAT_W-1:0]                     rx_index;
  logic                                      rx_lost;
  logic  [HDR_BYTES-1:0][          7:0]      hdr;
  logic                                      rx_write;
  logic                                      rx_end;
  logic                                      rx_fits;
  logic                                      rx_good;
  logic                                      rx_drop;
  logic  [   FLEN_W-1:0]                     rx_len;

  assign rd_base  = (slots_used == '0) ? commit_ptr : slot_start[head];
  assign used     = wr_ptr - rd_base;
  assign room     = (int'(used) < BUF_WORDS);
  assign rx_write = rx_valid && room && !(rx_lost && !rx_beat.first);
  assign rx_end   = rx_valid && rx_beat.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr     <= '0;
      commit_ptr <= '0;
      rx_index   <= '0;
      rx_lost    <= 1'b0;
    end else if (rx_valid) begin
      if (rx_end) begin
        rx_index   <= '0;
        rx_lost    <= 1'b0;
        wr_ptr     <= rx_good ? wr_ptr + 1'b1 : commit_ptr;
        commit_ptr <= rx_good ? wr_ptr + 1'b1 : commit_ptr;
      end else begin
        rx_index <= rx_beat.first ? BEAT_W'(1) : rx_index + 1'b1;
        rx_lost  <= (rx_beat.first ? 1'b0 : rx_lost) || !room || (rx_index == '1);
        if (rx_write) wr_ptr <= wr_ptr + 1'b1;
      end
    end
  end

  // Header beats
  always_ff @(posedge clk) begin
    for (int k = 0; k < HDR_BEATS; k++) begin
      if (rx_valid && (rx_beat.first ? (k == 0) : (int'(rx_index) == k))) begin
        hdr[8*k+:8] <= rx_beat.data;
      end
    end
  end

  // ICMP header position and capture
  logic [     15:0] pos_type0;
  logic [     15:0] pos_type1;
  logic [      1:0] pos_vlans;
  logic [      3:0] pos_ihl;
  logic [POS_W-1:0] icmp_pos;
  logic [POS_W-1:0] icmp_pos_csum;
  logic             icmp_seen;
  logic [      7:0] icmp_type;
  logic [      7:0] icmp_code;
  logic [     15:0] icmp_csum_rx;
  logic [POS_W-1:0] icmp_pos_next;
  logic [      5:0] icmp_lane;
  logic [      5:0] csum_lane;

  assign pos_type0 = {hdr[12], hdr[13]};
  assign pos_type1 = {hdr[16], hdr[17]};
  assign pos_vlans = !is_tpid(pos_type0) ? 2'd0 : !is_tpid(pos_type1) ? 2'd1 : 2'd2;
  always_comb begin
    case (pos_vlans)
      2'd1:    pos_ihl = hdr[18][3:0];
      2'd2:    pos_ihl = hdr[22][3:0];
      default: pos_ihl = hdr[14][3:0];
    endcase
  end
  assign icmp_pos_next = POS_W'(14) + POS_W'({pos_vlans, 2'b00}) + POS_W'({pos_ihl, 2'b00});
  assign icmp_lane = {icmp_pos[2:0], 3'b000};
  assign csum_lane = {icmp_pos_csum[2:0], 3'b000};

  // The offset is latched once beats 0 to 2 are held, and the type, code and
  // checksum are then taken from the stream as they pass
  always_ff @(posedge clk) begin
    if (rx_valid && !rx_beat.first && (int'(rx_index) == POS_BEAT)) begin
      icmp_pos      <= icmp_pos_next;
      icmp_pos_csum <= icmp_pos_next + POS_W'(2);
    end
    if (rx_valid && !rx_beat.first && (int'(rx_index) > POS_BEAT) &&
        (rx_index == BEAT_W'(icmp_pos[POS_W-1:3]))) begin
      icmp_type <= rx_beat.data[icmp_lane+:8];
      icmp_code <= rx_beat.data[icmp_lane+8+:8];
    end
    if (rx_valid && !rx_beat.first && (int'(rx_index) > POS_BEAT) &&
        (rx_index == BEAT_W'(icmp_pos_csum[POS_W-1:3]))) begin
      icmp_csum_rx <= {rx_beat.data[csum_lane+:8], rx_beat.data[csum_lane+8+:8]};
    end
  end

  // A type found only in the last beat means the ICMP header is cut short
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      icmp_seen <= 1'b0;
    end else if (rx_valid) begin
      if (rx_beat.first || rx_end) begin
        icmp_seen <= 1'b0;
      end else if ((int'(rx_index) > POS_BEAT) && (rx_index == BEAT_W'(icmp_pos[POS_W-1:3]))) begin
        icmp_seen <= 1'b1;
      end
    end
  end

  // Frame classification
  logic  [        15:0]      type0;
  logic  [        15:0]      type1;
  logic  [        15:0]      type2;
  logic                      tag1;
  logic                      tag2;
  logic  [         1:0]      vlans;
  logic  [        15:0]      ether_type;
  logic  [L3_BYTES-1:0][7:0] l3;
  logic                      is_arp;
  logic                      is_icmp;
  kind_e                     rx_kind;

  function automatic logic is_tpid(input logic [15:0] value);
    return (value == ETH_CTAG) || (value == ETH_STAG);
  endfunction

  assign type0      = {hdr[12], hdr[13]};
  assign type1      = {hdr[16], hdr[17]};
  assign type2      = {hdr[20], hdr[21]};
  assign tag1       = is_tpid(type0);
  assign tag2       = tag1 && is_tpid(type1);
  assign vlans      = tag2 ? 2'd2 : tag1 ? 2'd1 : 2'd0;
  assign ether_type = tag2 ? type2 : tag1 ? type1 : type0;

  always_comb begin
    for (int i = 0; i < L3_BYTES; i++) begin
      case (vlans)
        2'd1:    l3[i] = hdr[18+i];
        2'd2:    l3[i] = hdr[22+i];
        default: l3[i] = hdr[14+i];
      endcase
    end
  end

  logic arp_header;
  logic arp_opcode_request;
  logic arp_opcode_reply;

  assign arp_header = (ether_type == ETH_ARP) && ({l3[0], l3[1]} == 16'h0001) &&
      ({l3[2], l3[3]} == ETH_IPV4) && (l3[4] == 8'd6) && (l3[5] == 8'd4) &&
      ({l3[24], l3[25], l3[26], l3[27]} == glb_cfg.local_ip);
  assign arp_opcode_request = ({l3[6], l3[7]} == 16'h0001);
  assign arp_opcode_reply = ({l3[6], l3[7]} == 16'h0002);
  assign is_arp = arp_header && arp_opcode_request;

  assign is_icmp = (ether_type == ETH_IPV4) && (l3[0][7:4] == 4'd4) && (l3[0][3:0] >= 4'd5) &&
      (({l3[6], l3[7]} & 16'h3FFF) == 16'h0000) && (l3[9] == 8'd1) &&
      ({l3[16], l3[17], l3[18], l3[19]} == glb_cfg.local_ip) && icmp_seen &&
      (icmp_type == 8'd8) && (icmp_code == 8'd0);

  assign rx_kind = is_arp ? KIND_ARP : is_icmp ? KIND_ICMP : KIND_NONE;

  // The last beat itself is written in this cycle and counted in the length
  assign rx_fits = !rx_lost && room && (slots_used != 2'd2);
  assign rx_good = rx_end && !rx_beat.error && !rx_beat.first && rx_fits &&
      (int'(rx_index) >= MIN_BEATS - 1) && (rx_kind != KIND_NONE);

  // Only frames refused for lack of room are counted, other frames are not ours
  assign rx_drop = rx_end && !rx_beat.error && !rx_beat.first && !rx_fits &&
      (int'(rx_index) >= MIN_BEATS - 1) && (rx_kind != KIND_NONE);
  assign rx_len = FLEN_W'({rx_index, 3'b000}) + FLEN_W'(unsigned'($countones(rx_beat.keep)));

  assign slot_push = rx_good;

  // VLAN of a received frame, in the form of a session's tags. Only the tag
  // stacks that tmb_tag builds name a VLAN.
  tmb_arp_tags_t rx_vlan;
  logic          rx_vlan_ok;

  always_comb begin
    rx_vlan    = '0;
    rx_vlan_ok = 1'b0;
    case (vlans)
      2'd0: begin
        rx_vlan.tag_mode = TAG_NONE;
        rx_vlan_ok       = 1'b1;
      end
      2'd1: begin
        rx_vlan.tag_mode = TAG_CTAG;
        rx_vlan.vid      = {hdr[14][3:0], hdr[15]};
        rx_vlan_ok       = (type0 == ETH_CTAG);
      end
      default: begin
        rx_vlan.tag_mode = TAG_STAG;
        rx_vlan.svid     = {hdr[14][3:0], hdr[15]};
        rx_vlan.vid      = {hdr[18][3:0], hdr[19]};
        rx_vlan_ok       = (type0 == ETH_STAG) && (type1 == ETH_CTAG);
      end
    endcase
  end

  // Requests and replies both teach the cache the sender's MAC, whatever
  // room the echo buffer has
  logic                 learn_valid;
  logic          [31:0] learn_ip;
  logic          [47:0] learn_mac;
  tmb_arp_tags_t        learn_vlan;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      learn_valid <= 1'b0;
    end else begin
      learn_valid <= rx_end && !rx_beat.error && !rx_beat.first &&
          (int'(rx_index) >= MIN_BEATS - 1) && arp_header && (arp_opcode_request || arp_opcode_reply) &&
          rx_vlan_ok;
    end
  end

  always_ff @(posedge clk) begin
    if (rx_end) begin
      learn_ip   <= {l3[14], l3[15], l3[16], l3[17]};
      learn_mac  <= {l3[8], l3[9], l3[10], l3[11], l3[12], l3[13]};
      learn_vlan <= rx_vlan;
    end
  end

  // ===========================================================================
  // Buffer
  // ===========================================================================

  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [      63:0] rd_data;

  tmb_ram_1r1w #(
      .WIDTH(64),
      .DEPTH(BUF_WORDS)
  ) u_buf (
      .clk  (clk),
      .re   (rd_en),
      .raddr(rd_addr),
      .rdata(rd_data),
      .we   (rx_write),
      .waddr(wr_ptr[ADDR_W-1:0]),
      .wdata(rx_beat.data)
  );

  // ===========================================================================
  // Reply header build
  // ===========================================================================

  logic                       build_valid;
  logic                       build_slot;
  kind_e                      build_kind;
  logic  [HDR_BYTES-1:0][7:0] reply;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_valid <= 1'b0;
    end else begin
      build_valid <= slot_push;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_push) begin
      build_slot <= tail;
      build_kind <= rx_kind;
    end
  end

  // Reply IP options, destination, checksums and ICMP type, edited in the slot
  logic                       view_slot;
  logic [           1:0]      view_vlans;
  logic [VIEW_BYTES-1:0][7:0] view;
  logic                       edit_valid;
  logic                       edit_slot;
  logic [           1:0]      edit_vlans;
  logic [VIEW_BYTES-1:0]      edit_mask;
  logic [VIEW_BYTES-1:0][7:0] edit_data;
  logic                       route_done;
  logic                       route_slot;
  logic                       route_drop;

  tmb_icmp_route #(
      .VIEW_BYTES(VIEW_BYTES)
  ) u_route (
      .clk        (clk),
      .rst_n      (rst_n),
      .local_ip   (glb_cfg.local_ip),
      .ts_now     (ts_now),
      .start      (slot_push),
      .start_slot (tail),
      .start_icmp (rx_kind == KIND_ICMP),
      .start_vlans(vlans),
      .start_ihl  (l3[0][3:0]),
      .icmp_check (icmp_csum_rx),
      .view       (view),
      .view_slot  (view_slot),
      .view_vlans (view_vlans),
      .write_valid(edit_valid),
      .write_slot (edit_slot),
      .write_vlans(edit_vlans),
      .write_mask (edit_mask),
      .write_data (edit_data),
      .done       (route_done),
      .done_slot  (route_slot),
      .done_drop  (route_drop)
  );

  always_comb begin
    for (int k = 0; k < VIEW_BYTES; k++) begin
      case (view_vlans)
        2'd1:    view[k] = slot_hdr[view_slot][18+k];
        2'd2:    view[k] = slot_hdr[view_slot][22+k];
        default: view[k] = slot_hdr[view_slot][14+k];
      endcase
    end
  end

  // Reply header from the captured one, which the next frame overwrites at
  // the end of this cycle at the earliest
  always_comb begin
    logic [L3_BYTES-1:0][7:0] out_l3;
    int                       base;
    reply  = hdr;
    out_l3 = l3;
    for (int i = 0; i < 6; i++) begin
      reply[i]   = hdr[6+i];
      reply[6+i] = glb_cfg.local_mac[8*(5-i)+:8];
    end
    if (build_kind == KIND_ARP) begin
      out_l3[6] = 8'h00;
      out_l3[7] = 8'h02;
      for (int i = 0; i < 6; i++) begin
        out_l3[8+i]  = glb_cfg.local_mac[8*(5-i)+:8];
        out_l3[18+i] = l3[8+i];
      end
      for (int i = 0; i < 4; i++) begin
        out_l3[14+i] = glb_cfg.local_ip[8*(3-i)+:8];
        out_l3[24+i] = l3[14+i];
      end
    end else begin
      out_l3[8] = REPLY_TTL;
      for (int i = 0; i < 4; i++) begin
        out_l3[12+i] = l3[16+i];
        out_l3[16+i] = l3[12+i];
      end
    end
    base = 14 + 4 * int'(vlans);
    for (int i = 0; i < L3_BYTES; i++) reply[base+i] = out_l3[i];
  end

  // ===========================================================================
  // Slot queue
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head       <= 1'b0;
      tail       <= 1'b0;
      slots_used <= '0;
      slot_ready <= '0;
      slot_drop  <= '0;
    end else begin
      if (slot_push) tail <= !tail;
      if (slot_pop) head <= !head;
      slots_used <= slots_used + 2'(slot_push) - 2'(slot_pop);
      for (int i = 0; i < SLOTS; i++) begin
        if (slot_pop && (head == 1'(unsigned'(i)))) slot_ready[i] <= 1'b0;
        if (route_done && (route_slot == 1'(unsigned'(i)))) begin
          slot_ready[i] <= 1'b1;
          slot_drop[i]  <= route_drop;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < SLOTS; i++) begin
      if (slot_push && (tail == 1'(unsigned'(i)))) begin
        slot_start[i] <= commit_ptr;
        slot_len[i]   <= rx_len;
        slot_kind[i]  <= rx_kind;
      end
      if (build_valid && (build_slot == 1'(unsigned'(i)))) slot_hdr[i] <= reply;
      if (edit_valid && (edit_slot == 1'(unsigned'(i)))) begin
        for (int j = 14; j < HDR_BYTES; j++) begin
          for (int v = 0; v < 3; v++) begin
            if ((int'(edit_vlans) == v) && (j - 14 - 4 * v >= 0) && (j - 14 - 4 * v < VIEW_BYTES) &&
                edit_mask[(j-14-4*v)%VIEW_BYTES]) begin
              slot_hdr[i][j] <= edit_data[(j-14-4*v)%VIEW_BYTES];
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // Transmit
  // ===========================================================================

  logic              reply_valid;
  logic              reply_ready;
  TXD_T              reply_desc;
  TXB_T              reply_beat;
  logic              sending;
  logic [BEAT_W-1:0] next_index;
  logic [FLEN_W-1:0] next_left;
  logic              offer;
  logic              advance;
  logic              load;
  TXB_T              beat_next;
  logic              last_out;
  logic              skip;

  // A request that is not answered leaves its slot when it reaches the head
  assign offer    = !sending && slot_ready[head] && !slot_drop[head] && (slots_used != '0);
  assign skip     = !sending && slot_ready[head] && slot_drop[head] && (slots_used != '0);
  assign last_out = reply_valid && reply_ready && reply_beat.last;
  assign advance  = reply_valid && reply_ready && !reply_beat.last;
  assign load     = offer || advance;
  assign slot_pop = last_out || skip;

  // Buffer words after the slot's beats, read one cycle ahead of their load
  assign rd_en    = advance && (int'(next_index) + 1 >= HDR_BEATS) && (int'(next_left) > 8);
  assign rd_addr  = ADDR_W'(slot_start[head] + PTR_W'(next_index) + 1'b1);

  // Beat zero is formed from the head slot, later beats from the counters
  always_comb begin
    logic [BEAT_W-1:0] index;
    logic [FLEN_W-1:0] left;
    index          = offer ? '0 : next_index;
    left           = offer ? slot_len[head] : next_left;
    beat_next      = '0;
    beat_next.data = rd_data;
    for (int k = 0; k < HDR_BEATS; k++) begin
      if (int'(index) == k) beat_next.data = slot_hdr[head][8*k+:8];
    end
    beat_next.first = (index == '0);
    beat_next.last  = (int'(left) <= 8);
    for (int l = 0; l < 8; l++) beat_next.keep[l] = (int'(left) > l);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sending <= 1'b0;
      reply_valid <= 1'b0;
    end else begin
      if (offer) begin
        sending <= 1'b1;
        reply_valid <= 1'b1;
      end else if (last_out) begin
        sending <= 1'b0;
        reply_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (offer) begin
      next_index <= BEAT_W'(1);
      next_left  <= slot_len[head] - FLEN_W'(8);
    end else if (advance) begin
      next_index <= next_index + 1'b1;
      next_left  <= next_left - FLEN_W'(8);
    end
    if (offer) begin
      reply_desc          <= '0;
      reply_desc.prio     <= glb_cfg.urgency[glb_cfg.ctrl_urgency];
      reply_desc.dscp_en  <= glb_cfg.dscp_en;
      reply_desc.tag_mode <= TAG_NONE;
      reply_desc.len      <= slot_len[head];
    end
    if (load) reply_beat <= beat_next;
  end

  // ===========================================================================
  // ARP cache and requests
  // ===========================================================================

  logic         req_valid;
  logic         req_ready;
  tmb_arp_req_t req;
  logic         request_valid;
  logic         request_ready;
  TXD_T         request_desc;
  TXB_T         request_beat;

  tmb_arp_cache #(
      .LOOKUP_T(LOOKUP_T),
      .RESULT_T(RESULT_T),
      .EVENT_T (EVENT_T)
  ) u_cache (
      .clk         (clk),
      .rst_n       (rst_n),
      .glb_cfg     (glb_cfg),
      .ts_now      (ts_now),
      .learn_valid (learn_valid),
      .learn_ip    (learn_ip),
      .learn_mac   (learn_mac),
      .learn_vlan  (learn_vlan),
      .lookup_valid(lookup_valid),
      .lookup_ready(lookup_ready),
      .lookup      (lookup),
      .result_valid(result_valid),
      .result      (result),
      .event_valid (event_valid),
      .entry_event (entry_event),
      .entry_mac   (entry_mac),
      .entry_in_use(entry_in_use),
      .req_valid   (req_valid),
      .req_ready   (req_ready),
      .req         (req)
  );

  tmb_arp_req_tx #(
      .TXD_T(TXD_T),
      .TXB_T(TXB_T)
  ) u_req_tx (
      .clk      (clk),
      .rst_n    (rst_n),
      .glb_cfg  (glb_cfg),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req      (req),
      .tx_valid (request_valid),
      .tx_ready (request_ready),
      .tx_desc  (request_desc),
      .tx_beat  (request_beat)
  );

  // ===========================================================================
  // Output: replies and requests take turns by frame
  // ===========================================================================

  // The owner is chosen a cycle before its first beat is shown and held until
  // its last beat transfers, so the output mux selects from a flop and a
  // shown beat stays until it is taken. Each frame loses one cycle to the
  // choice, which neither replies nor requests notice.
  typedef enum logic [1:0] {
    OWNER_NONE    = 2'd0,
    OWNER_REPLY   = 2'd1,
    OWNER_REQUEST = 2'd2
  } owner_e;

  owner_e owner_q;
  logic   request_turn_q;
  logic   frame_end;

  assign arp_valid = (owner_q == OWNER_REPLY) ? reply_valid :
      (owner_q == OWNER_REQUEST) ? request_valid : 1'b0;
  assign arp_desc = (owner_q == OWNER_REQUEST) ? request_desc : reply_desc;
  assign arp_beat = (owner_q == OWNER_REQUEST) ? request_beat : reply_beat;
  assign reply_ready = arp_ready && (owner_q == OWNER_REPLY);
  assign request_ready = arp_ready && (owner_q == OWNER_REQUEST);
  assign frame_end = arp_valid && arp_ready && arp_beat.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_q        <= OWNER_NONE;
      request_turn_q <= 1'b0;
    end else if (frame_end) begin
      owner_q        <= OWNER_NONE;
      request_turn_q <= (owner_q == OWNER_REPLY);
    end else if (owner_q == OWNER_NONE) begin
      if (request_valid && (request_turn_q || !reply_valid)) owner_q <= OWNER_REQUEST;
      else if (reply_valid) owner_q <= OWNER_REPLY;
    end
  end

  // ===========================================================================
  // Statistics
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_out <= '0;
    end else begin
      stat_out                     <= '0;
      stat_out[ST_RX_CTL_DROP]     <= rx_drop;
      stat_out[ST_ARP_REPLIES]     <= last_out && (slot_kind[head] == KIND_ARP);
      stat_out[ST_ICMP_REPLIES]    <= last_out && (slot_kind[head] == KIND_ICMP);
      stat_out[ST_ICMP_UNANSWERED] <= route_done && route_drop;
    end
  end

  // Configuration fields this unit does not use
  logic unused_cfg;
  assign unused_cfg = ^glb_cfg;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_hold_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      reply_valid && !reply_ready |=> reply_valid && $stable(
      reply_beat
  ) && $stable(
      reply_desc
  ))
  else $error("tmb_ctl_proto: offer withdrawn or changed before ready");

  a_ready_through_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      reply_valid && reply_ready && !reply_beat.last |=> reply_valid && reply_ready)
  else $error("tmb_ctl_proto: scheduler dropped ready inside a frame");

  a_ring_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(used) <= BUF_WORDS)
  else $error("tmb_ctl_proto: echo buffer overfilled");

  a_slot_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (slots_used <= 2'd2) && !(slot_push && (slots_used == 2'd2)))
  else $error("tmb_ctl_proto: reply slot overflow");

  a_pop_sent :
  assert property (@(posedge clk) disable iff (!rst_n) slot_pop |-> slots_used != '0)
  else $error("tmb_ctl_proto: reply slot popped while empty");

  a_build_free :
  assert property (@(posedge clk) disable iff (!rst_n) slot_push |-> !build_valid)
  else $error("tmb_ctl_proto: frame committed while the previous reply is built");

  a_out_hold_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      arp_valid && !arp_ready |=> arp_valid && $stable(
      arp_beat
  ) && $stable(
      arp_desc
  ))
  else $error("tmb_ctl_proto: output offer withdrawn or changed before ready");

  a_owner_shown :
  assert property (@(posedge clk) disable iff (!rst_n) (owner_q != OWNER_NONE) |-> arp_valid)
  else $error("tmb_ctl_proto: chosen source shows no beat");

  a_reply_min_length :
  assert property (@(posedge clk) disable iff (!rst_n) offer |-> 32'(slot_len[head]) >= 60)
  else $error("tmb_ctl_proto: reply shorter than the minimum frame");
`endif

endmodule
