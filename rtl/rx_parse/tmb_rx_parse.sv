// =============================================================================
// tmb_rx_parse.sv : receive parser, CAM lookup, ingress buffer and dispatch
// =============================================================================

module tmb_rx_parse
  import tmb_pkg::*;
  import tmb_rx_parse_pkg::*;
#(
    parameter tmb_cfg_t CFG    = TMB_CFG,
    parameter type      beat_t = tmb_rxb_t,
    parameter type      cam_t  = tmb_cam_wr_t,
    parameter type      desc_t = tmb_rx_desc_t,
    parameter type      user_t = tmb_hrx_user_t
) (
    input  logic                 clk,
    input  logic                 rst_n,
    // Only the local addresses are used here.
    // verilator lint_off UNUSEDSIGNAL
    input  tmb_glb_cfg_t         glb_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                 rx_valid,
    input  beat_t                rx_beat,
    input  logic                 cam_wr_valid,
    input  cam_t                 cam_wr,
    output logic                 rxd_valid,
    input  logic                 rxd_ready,
    input  logic         [  3:0] rxd_aside,
    output desc_t                rxd,
    input  logic                 ing_rd_en,
    input  logic         [  7:0] ing_rd_addr,
    output logic         [255:0] ing_rd_data,
    input  logic                 ing_free_valid,
    input  logic         [  8:0] ing_free_words,
    output logic         [  8:0] ingress_used,
    output logic                 raw_rx_valid,
    output beat_t                raw_rx_beat,
    output user_t                raw_rx_user,
    output logic                 ctl_rx_valid,
    output beat_t                ctl_rx_beat,
    output tmb_stat_t            stat_out
);

  localparam int RXD_DEPTH = 8;
  localparam int VERDICT_DEPTH = 8;

  function automatic logic csum_ok(logic [31:0] sum);
    return oc_add(sum[15:0], sum[31:16]) == 16'hFFFF;
  endfunction

  // ===========================================================================
  // Header parser
  // ===========================================================================

  logic                    trig_valid;
  tmb_rx_class_t           trig_class;
  tmb_cam_key_t            trig_key;
  logic                    end_valid;
  tmb_rx_end_t             end_rec;
  logic             [15:0] end_tcp_len;
  tmb_rx_opt_area_t        end_opts;
  logic             [31:0] ip_sum;
  logic             [31:0] tcp_sum;
  logic                    pl_valid;
  logic             [63:0] pl_data;
  logic                    pl_first;
  logic                    pl_last;

  tmb_rx_hdr u_hdr (
      .clk        (clk),
      .rst_n      (rst_n),
      .local_mac  (glb_cfg.local_mac),
      .local_ip   (glb_cfg.local_ip),
      .rx_valid   (rx_valid),
      .rx_beat    (rx_beat),
      .trig_valid (trig_valid),
      .trig_class (trig_class),
      .trig_key   (trig_key),
      .end_valid  (end_valid),
      .end_rec    (end_rec),
      .end_tcp_len(end_tcp_len),
      .end_opts   (end_opts),
      .ip_sum     (ip_sum),
      .tcp_sum    (tcp_sum),
      .pl_valid   (pl_valid),
      .pl_data    (pl_data),
      .pl_first   (pl_first),
      .pl_last    (pl_last)
  );

  // ===========================================================================
  // Lookup and dispatch decision
  // ===========================================================================

  logic                 cam_valid;
  logic                 cam_hit;
  logic [SESSION_W-1:0] cam_index;

  tmb_rx_cam #(
      .CFG(CFG)
  ) u_cam (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_valid    (cam_wr_valid),
      .wr          (cam_wr),
      .lookup_valid(trig_valid),
      .lookup_key  (trig_key),
      .result_valid(cam_valid),
      .result_hit  (cam_hit),
      .result_index(cam_index)
  );

  logic          [2:0] look_valid_q;
  tmb_rx_class_t       look_q       [3];
  logic                ip_ok_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_valid_q <= '0;
      ip_ok_q      <= 1'b0;
    end else begin
      look_valid_q <= {look_valid_q[1:0], trig_valid};
      // The IP sum holds the whole header two cycles after the trigger.
      ip_ok_q      <= csum_ok(ip_sum);
    end
  end

  always_ff @(posedge clk) begin
    look_q[0] <= trig_class;
    look_q[1] <= look_q[0];
    look_q[2] <= look_q[1];
  end

  tmb_rx_class_t    look;
  tmb_rx_decision_t decision;
  tmb_rx_route_t    route;

  assign look = look_q[2];

  always_comb begin
    decision         = '0;
    decision.dest    = DEST_RAW;
    decision.session = cam_index;
    decision.ipv4    = (look.etype == ETYPE_IPV4);
    if (!look.da_ok) begin
      decision.dest = DEST_DROP;
    end else if (look.etype == ETYPE_ARP) begin
      decision.dest = look.arp_local ? DEST_CTL : DEST_RAW;
    end else if (look.etype == ETYPE_IPV4) begin
      if (look.ip_malformed) begin
        decision.dest     = DEST_DROP;
        decision.not_ipv4 = 1'b1;
      end else if (!ip_ok_q) begin
        decision.dest        = DEST_DROP;
        decision.ip_csum_bad = 1'b1;
      end else if (look.tcp_cand) begin
        if (!look.tcp_seen) begin
          decision.dest     = DEST_DROP;
          decision.not_ipv4 = 1'b1;
        end else begin
          decision.dest     = cam_hit ? DEST_SESSION : DEST_RAW;
          decision.tcp_cand = 1'b1;
        end
      end else if (look.icmp_echo) begin
        decision.dest = DEST_CTL;
      end
    end
  end

  assign route = '{dest: decision.dest, vlans: look.vlans};

  // ===========================================================================
  // Frame end: options and TCP checksum
  // ===========================================================================

  logic          opt_valid;
  tmb_tcp_opts_t opt_values;
  tmb_rx_end_t   fin_rec;

  tmb_rx_tcp_opts #(
      .SIDE_T(tmb_rx_end_t)
  ) u_opts (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (end_valid),
      .in_area  (end_opts),
      .in_side  (end_rec),
      .out_valid(opt_valid),
      .out_opts (opt_values),
      .out_side (fin_rec)
  );

  // The TCP sum is complete two cycles after the end record, and is folded
  // in two steps so that it lines up with the option walker's output.
  logic [15:0] tcp_len_q  [2];
  logic [17:0] tcp_part_q;
  logic        tcp_ok_q   [2];

  always_ff @(posedge clk) begin
    tcp_len_q[0] <= end_tcp_len;
    tcp_len_q[1] <= tcp_len_q[0];
    tcp_part_q   <= 18'(tcp_sum[15:0]) + 18'(tcp_sum[31:16]) + 18'(tcp_len_q[1]) + 18'd6;
    tcp_ok_q[0]  <= csum_ok({14'd0, tcp_part_q});
    tcp_ok_q[1]  <= tcp_ok_q[0];
  end

  // ===========================================================================
  // Ingress buffer
  // ===========================================================================

  logic       fr_wrote;
  logic       fr_overflow;
  logic [7:0] fr_start_word;
  logic       done_valid;
  logic       done_keep;
  logic       desc_push;
  logic       desc_full;

  tmb_rx_ingress u_ingress (
      .clk           (clk),
      .rst_n         (rst_n),
      .pl_valid      (pl_valid),
      .pl_data       (pl_data),
      .pl_first      (pl_first),
      .pl_last       (pl_last),
      .fr_wrote      (fr_wrote),
      .fr_overflow   (fr_overflow),
      .fr_start_word (fr_start_word),
      .done_valid    (done_valid),
      .done_keep     (done_keep),
      .desc_push     (desc_push),
      .desc_full     (desc_full),
      .ing_rd_en     (ing_rd_en),
      .ing_rd_addr   (ing_rd_addr),
      .ing_rd_data   (ing_rd_data),
      .ing_free_valid(ing_free_valid),
      .ing_free_words(ing_free_words),
      .ingress_used  (ingress_used)
  );

  // ===========================================================================
  // Verdict
  // ===========================================================================

  logic                   verdict_empty;
  logic                   verdict_full;
  tmb_rx_decision_t       verdict;
  logic                   rxd_full;
  logic             [3:0] rxd_count;
  logic                   rxd_room;
  logic                   rxd_push;
  desc_t                  rxd_in;
  logic                   has_payload;
  logic                   late_drop;
  tmb_stat_t              stat_d;

  // Fill counts are not needed.
  // verilator lint_off PINCONNECTEMPTY
  tmb_fifo #(
      .T    (tmb_rx_decision_t),
      .DEPTH(VERDICT_DEPTH)
  ) u_verdicts (
      .clk  (clk),
      .rst_n(rst_n),
      .push (look_valid_q[2]),
      .din  (decision),
      .full (verdict_full),
      .pop  (opt_valid),
      .dout (verdict),
      .empty(verdict_empty),
      .count()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign has_payload = (fin_rec.payload_len != '0);

  always_comb begin
    rxd_push = 1'b0;
    stat_d   = '0;
    if (opt_valid && !fin_rec.mac_error) begin
      if (verdict.not_ipv4) begin
        stat_d[ST_RX_NOT_IPV4] = 1'b1;
      end else if (verdict.ip_csum_bad) begin
        stat_d[ST_RX_IP_CSUM] = 1'b1;
      end else if (verdict.dest == DEST_DROP) begin
        stat_d = '0;
      end else if (verdict.ipv4 && fin_rec.truncated) begin
        stat_d[ST_RX_NOT_IPV4] = 1'b1;
      end else if (verdict.tcp_cand && fin_rec.tcp_malformed) begin
        stat_d[ST_RX_NOT_IPV4] = 1'b1;
      end else if (verdict.tcp_cand && !tcp_ok_q[1]) begin
        stat_d[ST_RX_TCP_CSUM] = 1'b1;
      end else if (verdict.tcp_cand && verdict.dest == DEST_RAW) begin
        stat_d[ST_RX_CAM_MISS] = 1'b1;
      end else if (verdict.dest == DEST_SESSION) begin
        if (!rxd_room || (has_payload && (fr_overflow || desc_full))) begin
          stat_d[ST_RX_INGRESS_DROP] = 1'b1;
        end else begin
          rxd_push = 1'b1;
        end
      end
    end
  end

  assign late_drop = fin_rec.mac_error || (verdict.ipv4 && fin_rec.truncated) ||
                     (verdict.tcp_cand && (fin_rec.tcp_malformed || !tcp_ok_q[1]));

  assign done_valid = opt_valid;
  assign done_keep = rxd_push && has_payload;
  assign desc_push = rxd_push && has_payload;

  always_comb begin
    rxd_in             = '0;
    rxd_in.session     = verdict.session;
    rxd_in.seq         = fin_rec.seq;
    rxd_in.ack         = fin_rec.ack;
    rxd_in.flags       = fin_rec.flags;
    rxd_in.window      = fin_rec.window;
    rxd_in.opts        = opt_values;
    rxd_in.payload_len = fin_rec.payload_len;
    if (has_payload) rxd_in.payload_ptr = {fr_start_word, 2'b00, fin_rec.payload_lane4, 2'b00};
  end

  // Descriptors that tmb_tcp_rx has set aside still count against the
  // queue, so no more than eight wait there and in the queue together.
  assign rxd_room = (5'(rxd_count) + 5'(rxd_aside)) < 5'(unsigned'(RXD_DEPTH));

  // rxd and rxd_valid leave flops of the queue itself
  tmb_rx_desc_queue #(
      .T    (desc_t),
      .DEPTH(RXD_DEPTH)
  ) u_rxd (
      .clk  (clk),
      .rst_n(rst_n),
      .push (rxd_push),
      .din  (rxd_in),
      .full (rxd_full),
      .count(rxd_count),
      .ready(rxd_ready),
      .valid(rxd_valid),
      .dout (rxd)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stat_out <= '0;
    else stat_out <= stat_d;
  end

  // ===========================================================================
  // Raw and control streams
  // ===========================================================================

  tmb_rx_dispatch u_dispatch (
      .clk         (clk),
      .rst_n       (rst_n),
      .rx_valid    (rx_valid),
      .rx_beat     (rx_beat),
      .route_push  (look_valid_q[2]),
      .route       (route),
      .late_push   (opt_valid),
      .late_drop   (late_drop),
      .raw_rx_valid(raw_rx_valid),
      .raw_rx_beat (raw_rx_beat),
      .raw_rx_user (raw_rx_user),
      .ctl_rx_valid(ctl_rx_valid),
      .ctl_rx_beat (ctl_rx_beat)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_room_in_queue :
  assert property (@(posedge clk) disable iff (!rst_n) rxd_room |-> !rxd_full)
  else $error("tmb_rx_parse: descriptor room with a full queue");

  a_cam_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) look_valid_q[2] == cam_valid)
  else $error("tmb_rx_parse: CAM result out of step with its frame");

  a_verdict_ready :
  assert property (@(posedge clk) disable iff (!rst_n) opt_valid |-> !verdict_empty)
  else $error("tmb_rx_parse: frame ended before its lookup");

  a_verdict_room :
  assert property (@(posedge clk) disable iff (!rst_n) look_valid_q[2] |-> !verdict_full)
  else $error("tmb_rx_parse: verdict queue overflow");

  a_payload_written :
  assert property (@(posedge clk) disable iff (!rst_n) rxd_push && has_payload |-> fr_wrote)
  else $error("tmb_rx_parse: session payload was not written");

  // A descriptor only follows the last beat of a frame that arrived without
  // an error, so nothing of a frame is passed on before its FCS is checked.
  int good_ends;
  int pushes;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      good_ends <= 0;
      pushes    <= 0;
    end else begin
      good_ends <= good_ends + int'(rx_valid && rx_beat.last && !rx_beat.error);
      pushes    <= pushes + int'(rxd_push);
    end
  end

  a_push_after_fcs :
  assert property (@(posedge clk) disable iff (!rst_n) rxd_push |-> pushes < good_ends)
  else $error("tmb_rx_parse: descriptor of a frame whose FCS was not checked good");

  a_rxd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxd_valid && !rxd_ready |=> rxd_valid && $stable(
      rxd
  ))
  else $error("tmb_rx_parse: descriptor changed while stalled");
`endif

endmodule
