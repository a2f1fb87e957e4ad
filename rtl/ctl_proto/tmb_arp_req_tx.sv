// =============================================================================
// tmb_arp_req_tx.sv : ARP request frame builder
// =============================================================================

module tmb_arp_req_tx
  import tmb_pkg::*;
#(
    parameter type REQ_T = tmb_arp_req_t,
    parameter type TXD_T = tmb_txd_t,
    parameter type TXB_T = tmb_txb_t
) (
    input  logic         clk,
    input  logic         rst_n,
    input  tmb_glb_cfg_t glb_cfg,
    input  logic         req_valid,
    output logic         req_ready,
    input  REQ_T         req,
    output logic         tx_valid,
    input  logic         tx_ready,
    output TXD_T         tx_desc,
    output TXB_T         tx_beat
);

  localparam int FRAME_BYTES = 60;
  localparam int BEATS = 8;
  localparam int BEAT_W = 3;
  localparam logic [7:0] LAST_KEEP = 8'h0F;

  // ===========================================================================
  // Frame image
  // ===========================================================================

  // The addresses are latched when the request is taken, so every beat of
  // one frame carries one set of values.
  logic [47:0] local_mac_q;
  logic [31:0] local_ip_q;
  logic [31:0] target_ip_q;

  logic [FRAME_BYTES-1:0][7:0] image;

  always_comb begin
    image = '0;
    for (int i = 0; i < 6; i++) begin
      image[i]    = 8'hFF;
      image[6+i]  = local_mac_q[8*(5-i)+:8];
      image[22+i] = local_mac_q[8*(5-i)+:8];
    end
    image[12] = ETH_ARP[15:8];
    image[13] = ETH_ARP[7:0];
    image[15] = 8'h01;
    image[16] = ETH_IPV4[15:8];
    image[17] = ETH_IPV4[7:0];
    image[18] = 8'd6;
    image[19] = 8'd4;
    image[21] = 8'h01;
    for (int i = 0; i < 4; i++) begin
      image[28+i] = local_ip_q[8*(3-i)+:8];
      image[38+i] = target_ip_q[8*(3-i)+:8];
    end
  end

  function automatic TXB_T beat_at(input logic [BEAT_W-1:0] index);
    TXB_T beat;
    beat       = '0;
    beat.first = (index == '0);
    beat.last  = (int'(index) == BEATS - 1);
    beat.keep  = beat.last ? LAST_KEEP : 8'hFF;
    for (int l = 0; l < 8; l++) begin
      if (8 * int'(index) + l < FRAME_BYTES) beat.data[8*l+:8] = image[8*int'(index)+l];
    end
    return beat;
  endfunction

  // ===========================================================================
  // Beat sequencing
  // ===========================================================================

  logic              busy_q;
  logic              start;
  logic              advance;
  logic [BEAT_W-1:0] index_q;

  assign req_ready = !busy_q;
  assign start     = req_valid && !busy_q;
  assign advance   = tx_valid && tx_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q   <= 1'b0;
      tx_valid <= 1'b0;
      index_q  <= '0;
    end else if (start) begin
      busy_q  <= 1'b1;
      index_q <= BEAT_W'(1);
    end else if (busy_q && !tx_valid) begin
      tx_valid <= 1'b1;
    end else if (advance) begin
      index_q <= index_q + 1'b1;
      if (tx_beat.last) begin
        busy_q   <= 1'b0;
        tx_valid <= 1'b0;
      end
    end
  end

  // The image is formed from the latched addresses a cycle after the start,
  // so beat 0 is loaded then and not from the start cycle's inputs
  always_ff @(posedge clk) begin
    if (start) begin
      local_mac_q      <= glb_cfg.local_mac;
      local_ip_q       <= glb_cfg.local_ip;
      target_ip_q      <= req.ip;
      tx_desc          <= '0;
      tx_desc.prio     <= glb_cfg.urgency[glb_cfg.ctrl_urgency];
      tx_desc.dscp_en  <= glb_cfg.dscp_en;
      tx_desc.tag_mode <= req.tags.tag_mode;
      tx_desc.vid      <= req.tags.vid;
      tx_desc.svid     <= req.tags.svid;
      tx_desc.len      <= FLEN_W'(FRAME_BYTES);
    end
  end

  always_ff @(posedge clk) begin
    if (busy_q && !tx_valid) tx_beat <= beat_at(3'd0);
    else if (advance && !tx_beat.last) tx_beat <= beat_at(index_q);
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
      tx_valid && !tx_ready |=> tx_valid && $stable(
      tx_beat
  ) && $stable(
      tx_desc
  ))
  else $error("tmb_arp_req_tx: offer withdrawn or changed before ready");

  a_valid_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid |-> busy_q)
  else $error("tmb_arp_req_tx: offer without a request");
`endif

endmodule
