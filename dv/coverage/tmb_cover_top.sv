// =============================================================================
// tmb_cover_top.sv : test plan cover points of the top level
// =============================================================================

`define TMB_COVER(name, expr) \
  name : cover property (@(posedge clk) disable iff (!rst_sync_n) expr);

// The module takes whole structs and reads a few fields of each
/* verilator lint_off UNUSEDSIGNAL */
module tmb_cover_top
  import tmb_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          rst_sync_n,

    // Ports
    input logic           [        63:0] xgmii_txd,
    input logic           [         7:0] xgmii_txc,
    input logic           [        63:0] xgmii_rxd,
    input logic           [         7:0] xgmii_rxc,
    input logic                          ord_dec_tvalid,
    input logic                          ord_dec_tready,
    input tmb_ord_dec_t                  ord_dec_tdata,
    input logic                          ord_sts_tvalid,
    input tmb_ord_sts_t                  ord_sts_tdata,
    input logic                          rxp_tvalid,
    input logic                          rxp_tready,
    input logic                          psel,
    input logic                          pwrite,
    input logic           [APB_ADDR_W-1:0] paddr,

    // Shared state
    input tmb_glb_cfg_t                  glb_cfg,
    input logic                          mirror_wr_valid,
    input tmb_mirror_wr_t                mirror_wr,
    input logic           [SESSIONS-1:0] spec_busy,
    input logic           [         7:0] pause_prio,
    input tmb_stat_t                     stat_ev,

    // Inter-unit channels
    input logic                          spec_valid,
    input logic                          spec_ready,
    input tmb_txb_t                      spec_beat,
    input logic                          sched_valid,
    input logic                          tag_valid,
    input tmb_txb_t                      tag_beat,
    input logic                          ctrl_valid,
    input logic                          ctrl_ready,
    input tmb_txd_t                      ctrl_desc,
    input tmb_txb_t                      ctrl_beat,
    input logic                          mac_rx_valid,
    input tmb_rxb_t                      mac_rx_beat,
    input logic                          seg_valid,
    input logic                          seg_ready,
    input tmb_seg_t                      seg,
    input logic                          cmd_valid,
    input logic                          cmd_ready,
    input tmb_cmd_t                      cmd,
    input logic                          sess_ev_valid,
    input tmb_sess_ev_t                  sess_ev,
    input logic                          commit_valid,
    input logic                          commit_ready,
    input tmb_commit_t                   commit,
    input logic                          cap_valid,
    input tmb_retx_pin_t                 retx_pin,
    input logic                          timer_cmd_valid,
    input tmb_timer_cmd_t                timer_cmd,
    input logic                          timer_exp_valid,
    input logic                          timer_exp_ready,
    input tmb_timer_exp_t                timer_exp,

    // Unit internals
    input logic           [         2:0] open_state,
    input logic           [SESSIONS-1:0] open_match,
    input logic                          retx_active,
    input logic           [7:0][3:0]     retx_p1_left,
    input logic           [         7:0] retx_cap_en,
    input logic           [         7:0] rx_slot_drain
);

  // ===========================================================================
  // Coverage data at the end of simulation
  // ===========================================================================

  // The top-level testbench owns its own simulation context and destroys it
  // before exit handlers run, so the data file is written from the final block.
  import "DPI-C" function void tmb_coverage_write();

  final tmb_coverage_write();

  // ===========================================================================
  // Connection table copy
  // ===========================================================================

  tmb_mirror_t [SESSIONS-1:0] mirror;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      for (int s = 0; s < SESSIONS; s++) mirror[s] <= '0;
    end else if (mirror_wr_valid) begin
      mirror[mirror_wr.session] <= mirror_wr.rec;
    end
  end

  // ===========================================================================
  // Wire decode helpers
  // ===========================================================================

  localparam logic [7:0] XGMII_START = 8'hFB;
  localparam logic [7:0] XGMII_TERM = 8'hFD;
  localparam int TAG_MODES = 3;
  localparam int ABORT_BEATS = 25;
  localparam int CSUM_BEAT = 6;
  localparam int OPEN_MATCH_STATE = 3;
  localparam logic [15:0] WRAP_WSCALE = 16'd14;
  localparam int RING_BYTES = 4096;

  function automatic tmb_tag_mode_e mode_of(logic [7:0] high, logic [7:0] low);
    if ({high, low} == ETH_CTAG) return TAG_CTAG;
    if ({high, low} == ETH_STAG) return TAG_STAG;
    return TAG_NONE;
  endfunction

  // ===========================================================================
  // XGMII transmit frames
  // ===========================================================================

  logic [7:0] tx_start_lane;
  logic [7:0] tx_term_lane;

  always_comb begin
    for (int lane = 0; lane < 8; lane++) begin
      tx_start_lane[lane] = xgmii_txc[lane] && (xgmii_txd[8*lane+:8] == XGMII_START);
      tx_term_lane[lane]  = xgmii_txc[lane] && (xgmii_txd[8*lane+:8] == XGMII_TERM);
    end
  end

  logic          tx_busy_q;
  logic          tx_lane4_q;
  logic [3:0]    tx_beat_q;
  tmb_tag_mode_e tx_mode_q;
  logic          tx_mode_known;
  tmb_tag_mode_e tx_mode_now;
  logic          tx_mode_beat;

  // EtherType at frame bytes 12 and 13
  always_comb begin
    tx_mode_beat = 1'b0;
    tx_mode_now  = TAG_NONE;
    if (tx_busy_q && !tx_lane4_q && tx_beat_q == 4'd2) begin
      tx_mode_beat = 1'b1;
      tx_mode_now  = mode_of(xgmii_txd[39:32], xgmii_txd[47:40]);
    end else if (tx_busy_q && tx_lane4_q && tx_beat_q == 4'd3) begin
      tx_mode_beat = 1'b1;
      tx_mode_now  = mode_of(xgmii_txd[7:0], xgmii_txd[15:8]);
    end
  end

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      tx_busy_q     <= 1'b0;
      tx_lane4_q    <= 1'b0;
      tx_beat_q     <= '0;
      tx_mode_q     <= TAG_NONE;
      tx_mode_known <= 1'b0;
    end else begin
      if (tx_start_lane[0] || tx_start_lane[4]) begin
        tx_busy_q     <= 1'b1;
        tx_lane4_q    <= tx_start_lane[4];
        tx_beat_q     <= 4'd1;
        tx_mode_known <= 1'b0;
      end else if (tx_term_lane != '0) begin
        tx_busy_q <= 1'b0;
      end else if (tx_busy_q && tx_beat_q != '1) begin
        tx_beat_q <= tx_beat_q + 4'd1;
      end
      if (tx_mode_beat) begin
        tx_mode_q     <= tx_mode_now;
        tx_mode_known <= 1'b1;
      end
    end
  end

  // Cover points in generate loops share one counter, so each bin is written out
  logic [TAG_MODES-1:0][7:0] term_hit;
  logic [TAG_MODES-1:0][1:0] start_hit;

  always_comb begin
    for (int m = 0; m < TAG_MODES; m++) begin
      term_hit[m]     = (tx_busy_q && tx_mode_known && tx_mode_q == tmb_tag_mode_e'(m)) ?
                        tx_term_lane : '0;
      start_hit[m][0] = tx_mode_beat && !tx_lane4_q && tx_mode_now == tmb_tag_mode_e'(m);
      start_hit[m][1] = tx_mode_beat && tx_lane4_q && tx_mode_now == tmb_tag_mode_e'(m);
    end
  end


  `TMB_COVER(c_term_none_lane0, term_hit[0][0])
  `TMB_COVER(c_term_none_lane1, term_hit[0][1])
  `TMB_COVER(c_term_none_lane2, term_hit[0][2])
  `TMB_COVER(c_term_none_lane3, term_hit[0][3])
  `TMB_COVER(c_term_none_lane4, term_hit[0][4])
  `TMB_COVER(c_term_none_lane5, term_hit[0][5])
  `TMB_COVER(c_term_none_lane6, term_hit[0][6])
  `TMB_COVER(c_term_none_lane7, term_hit[0][7])
  `TMB_COVER(c_start_none_lane0, start_hit[0][0])
  `TMB_COVER(c_start_none_lane4, start_hit[0][1])

  `TMB_COVER(c_term_ctag_lane0, term_hit[1][0])
  `TMB_COVER(c_term_ctag_lane1, term_hit[1][1])
  `TMB_COVER(c_term_ctag_lane2, term_hit[1][2])
  `TMB_COVER(c_term_ctag_lane3, term_hit[1][3])
  `TMB_COVER(c_term_ctag_lane4, term_hit[1][4])
  `TMB_COVER(c_term_ctag_lane5, term_hit[1][5])
  `TMB_COVER(c_term_ctag_lane6, term_hit[1][6])
  `TMB_COVER(c_term_ctag_lane7, term_hit[1][7])
  `TMB_COVER(c_start_ctag_lane0, start_hit[1][0])
  `TMB_COVER(c_start_ctag_lane4, start_hit[1][1])

  `TMB_COVER(c_term_stag_lane0, term_hit[2][0])
  `TMB_COVER(c_term_stag_lane1, term_hit[2][1])
  `TMB_COVER(c_term_stag_lane2, term_hit[2][2])
  `TMB_COVER(c_term_stag_lane3, term_hit[2][3])
  `TMB_COVER(c_term_stag_lane4, term_hit[2][4])
  `TMB_COVER(c_term_stag_lane5, term_hit[2][5])
  `TMB_COVER(c_term_stag_lane6, term_hit[2][6])
  `TMB_COVER(c_term_stag_lane7, term_hit[2][7])
  `TMB_COVER(c_start_stag_lane0, start_hit[2][0])
  `TMB_COVER(c_start_stag_lane4, start_hit[2][1])

  // ===========================================================================
  // Tagger output ending in lane 7
  // ===========================================================================

  logic          tag_second_q;
  tmb_tag_mode_e tag_mode_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      tag_second_q <= 1'b0;
      tag_mode_q   <= TAG_NONE;
    end else if (tag_valid) begin
      tag_second_q <= tag_beat.first && !tag_beat.last;
      if (tag_second_q) tag_mode_q <= mode_of(tag_beat.data[39:32], tag_beat.data[47:40]);
    end
  end

  c_tag_end_lane7_ctag :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      tag_valid && tag_beat.last && !tag_beat.first && tag_beat.keep[7] && tag_mode_q == TAG_CTAG);

  c_tag_end_lane7_stag :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      tag_valid && tag_beat.last && !tag_beat.first && tag_beat.keep[7] && tag_mode_q == TAG_STAG);

  // ===========================================================================
  // Admission codes
  // ===========================================================================

  logic adm_out;

  assign adm_out = ord_sts_tvalid && ord_sts_tdata.adm_valid;

  `TMB_COVER(c_adm_accepted, adm_out && ord_sts_tdata.adm_code == ADM_ACCEPTED)
  `TMB_COVER(c_adm_not_est, adm_out && ord_sts_tdata.adm_code == ADM_NOT_EST)
  `TMB_COVER(c_adm_template, adm_out && ord_sts_tdata.adm_code == ADM_TEMPLATE)
  `TMB_COVER(c_adm_no_context, adm_out && ord_sts_tdata.adm_code == ADM_NO_CONTEXT)
  `TMB_COVER(c_adm_window, adm_out && ord_sts_tdata.adm_code == ADM_WINDOW)
  `TMB_COVER(c_adm_ring, adm_out && ord_sts_tdata.adm_code == ADM_RING)
  `TMB_COVER(c_adm_paused, adm_out && ord_sts_tdata.adm_code == ADM_PAUSED)
  `TMB_COVER(c_adm_tag_busy, adm_out && ord_sts_tdata.adm_code == ADM_TAG_BUSY)

  // ===========================================================================
  // Order frame decisions by cycle after the grant
  // ===========================================================================

  logic                 dec_take;
  logic                 dec_abort;
  logic                 dec_commit;
  logic                 dec_change;
  logic                 dec_abort_q;
  logic [TAG_W-1:0]     dec_tag_q;
  logic [5:0]           frame_cycle_q;
  logic [4:0]           frame_beats_q;
  logic                 frame_live_q;
  logic                 frame_tag_ok_q;
  logic [TAG_W-1:0]     frame_tag_q;
  logic                 frame_committed_q;
  logic                 ahead_committed_q;
  logic                 behind_busy_q;
  logic [2**TAG_W-1:0]  started_q;
  logic                 spec_first;
  logic                 start_seen;
  logic                 abort_frame;
  logic [5:0]           abort_cycle;

  assign dec_take   = ord_dec_tvalid && ord_dec_tready;
  assign dec_abort  = dec_take && ord_dec_tdata.op == DEC_ABORT;
  assign dec_commit = dec_take && ord_dec_tdata.op == DEC_COMMIT;
  assign dec_change = dec_take && ord_dec_tdata.op == DEC_CHANGE;
  assign spec_first = spec_valid && spec_ready && spec_beat.first;
  assign start_seen = ord_sts_tvalid && ord_sts_tdata.start_valid && frame_live_q &&
                      frame_cycle_q == 6'd1;

  // The tag of a frame is seen one cycle after its grant, so an abort in the
  // grant cycle is matched from the held decision of the previous cycle.
  always_comb begin
    abort_frame = 1'b0;
    abort_cycle = frame_cycle_q;
    if (start_seen && dec_abort_q && dec_tag_q == ord_sts_tdata.start_tag) begin
      abort_frame = 1'b1;
      abort_cycle = 6'd0;
    end else if (start_seen && dec_abort && ord_dec_tdata.tag == ord_sts_tdata.start_tag) begin
      abort_frame = 1'b1;
    end else if (frame_live_q && frame_tag_ok_q && dec_abort &&
                 ord_dec_tdata.tag == frame_tag_q) begin
      abort_frame = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      dec_abort_q       <= 1'b0;
      dec_tag_q         <= '0;
      frame_cycle_q     <= '0;
      frame_beats_q     <= '0;
      frame_live_q      <= 1'b0;
      frame_tag_ok_q    <= 1'b0;
      frame_tag_q       <= '0;
      frame_committed_q <= 1'b0;
      ahead_committed_q <= 1'b0;
      behind_busy_q     <= 1'b0;
      started_q         <= '0;
    end else begin
      dec_abort_q <= dec_abort;
      dec_tag_q   <= ord_dec_tdata.tag;

      // Frame granted in cycle S
      if (spec_first) begin
        frame_cycle_q     <= 6'd1;
        frame_beats_q     <= 5'd1;
        frame_live_q      <= 1'b1;
        frame_tag_ok_q    <= 1'b0;
        frame_committed_q <= 1'b0;
        ahead_committed_q <= frame_committed_q;
        behind_busy_q     <= tx_busy_q;
      end else begin
        if (frame_live_q && frame_cycle_q != '1) frame_cycle_q <= frame_cycle_q + 6'd1;
        if (frame_live_q && frame_cycle_q > 6'(ABORT_BEATS)) frame_live_q <= 1'b0;
        if (spec_valid && spec_ready && frame_beats_q != '1) frame_beats_q <= frame_beats_q + 5'd1;
      end
      if (start_seen) begin
        frame_tag_ok_q <= 1'b1;
        frame_tag_q    <= ord_sts_tdata.start_tag;
      end
      if (frame_tag_ok_q && dec_commit && ord_dec_tdata.tag == frame_tag_q) frame_committed_q <= 1'b1;

      // Tags that reached their grant
      if (ord_sts_tvalid && ord_sts_tdata.start_valid) started_q[ord_sts_tdata.start_tag] <= 1'b1;
      if (ord_sts_tvalid && ord_sts_tdata.end_valid) started_q[ord_sts_tdata.end_tag] <= 1'b0;
    end
  end

  `TMB_COVER(c_abort_s0, abort_frame && abort_cycle == 6'd0)
  `TMB_COVER(c_abort_s1, abort_frame && abort_cycle == 6'd1)
  `TMB_COVER(c_abort_s2, abort_frame && abort_cycle == 6'd2)
  `TMB_COVER(c_abort_s3, abort_frame && abort_cycle == 6'd3)
  `TMB_COVER(c_abort_s4, abort_frame && abort_cycle == 6'd4)
  `TMB_COVER(c_abort_s5, abort_frame && abort_cycle == 6'd5)
  `TMB_COVER(c_abort_s6, abort_frame && abort_cycle == 6'd6)
  `TMB_COVER(c_abort_s7, abort_frame && abort_cycle == 6'd7)
  `TMB_COVER(c_abort_s8, abort_frame && abort_cycle == 6'd8)
  `TMB_COVER(c_abort_s9, abort_frame && abort_cycle == 6'd9)
  `TMB_COVER(c_abort_s10, abort_frame && abort_cycle == 6'd10)
  `TMB_COVER(c_abort_s11, abort_frame && abort_cycle == 6'd11)
  `TMB_COVER(c_abort_s12, abort_frame && abort_cycle == 6'd12)
  `TMB_COVER(c_abort_s13, abort_frame && abort_cycle == 6'd13)
  `TMB_COVER(c_abort_s14, abort_frame && abort_cycle == 6'd14)
  `TMB_COVER(c_abort_s15, abort_frame && abort_cycle == 6'd15)
  `TMB_COVER(c_abort_s16, abort_frame && abort_cycle == 6'd16)
  `TMB_COVER(c_abort_s17, abort_frame && abort_cycle == 6'd17)
  `TMB_COVER(c_abort_s18, abort_frame && abort_cycle == 6'd18)
  `TMB_COVER(c_abort_s19, abort_frame && abort_cycle == 6'd19)
  `TMB_COVER(c_abort_s20, abort_frame && abort_cycle == 6'd20)
  `TMB_COVER(c_abort_s21, abort_frame && abort_cycle == 6'd21)
  `TMB_COVER(c_abort_s22, abort_frame && abort_cycle == 6'd22)
  `TMB_COVER(c_abort_s23, abort_frame && abort_cycle == 6'd23)
  `TMB_COVER(c_abort_s24, abort_frame && abort_cycle == 6'd24)

  // Beat 6 of the untagged frame carries the TCP checksum
  c_abort_at_checksum_beat :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      frame_live_q && frame_tag_ok_q && dec_abort && ord_dec_tdata.tag == frame_tag_q &&
      spec_valid && spec_ready && !spec_beat.first && frame_beats_q == 5'(CSUM_BEAT));

  // Queued frame aborted behind a committed frame on the wire
  c_abort_queued_before_grant :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      ord_sts_tvalid && ord_sts_tdata.end_valid && ord_sts_tdata.end_code == END_ABORT &&
      !started_q[ord_sts_tdata.end_tag] && tx_busy_q && frame_committed_q);

  c_abort_queued_at_grant :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      abort_frame && abort_cycle == 6'd0 && behind_busy_q && ahead_committed_q);

  c_abort_queued_after_grant :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      abort_frame && abort_cycle != 6'd0 && behind_busy_q && ahead_committed_q);

  // Change of template
  c_change_idle_port :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      dec_change && !tx_busy_q && !sched_valid);

  c_change_queued :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      dec_change && tx_busy_q && frame_live_q &&
      !(frame_tag_ok_q && ord_dec_tdata.tag == frame_tag_q));

  // ===========================================================================
  // Connection open
  // ===========================================================================

  logic syn_in;

  assign syn_in = seg_valid && seg_ready && seg.accepted && seg.flags[TCP_SYN];

  c_syn_mss :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      syn_in && seg.opts.mss_valid && !seg.opts.ws_valid && !seg.opts.ts_valid);

  c_syn_mss_ws :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      syn_in && seg.opts.mss_valid && seg.opts.ws_valid && !seg.opts.ts_valid);

  c_syn_mss_ws_ts :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      syn_in && seg.opts.mss_valid && seg.opts.ws_valid && seg.opts.ts_valid);

  c_syn_no_options :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      syn_in && !seg.opts.mss_valid && !seg.opts.ws_valid && !seg.opts.ts_valid);

  // Port sample repeated by a live session
  logic port_clash_established;
  logic port_clash_time_wait;

  always_comb begin
    port_clash_established = 1'b0;
    port_clash_time_wait   = 1'b0;
    for (int s = 0; s < SESSIONS; s++) begin
      if (open_state == 3'(OPEN_MATCH_STATE) && open_match[s]) begin
        if (mirror[s].state == TCP_ESTABLISHED) port_clash_established = 1'b1;
        if (mirror[s].state == TCP_TIME_WAIT) port_clash_time_wait = 1'b1;
      end
    end
  end

  c_port_clash_established :
  cover property (@(posedge clk) disable iff (!rst_sync_n) port_clash_established);

  c_port_clash_time_wait :
  cover property (@(posedge clk) disable iff (!rst_sync_n) port_clash_time_wait);

  // LFSR read in the first cycle after the internal reset ends
  logic rst_n_q;
  logic rst_sync_n_q;

  always_ff @(posedge clk) begin
    rst_n_q      <= rst_n;
    rst_sync_n_q <= rst_sync_n;
  end

  c_lfsr_read_after_reset :
  cover property (@(posedge clk)
      rst_sync_n && !rst_sync_n_q && psel && !pwrite &&
      (paddr == REG_LFSR_LO || paddr == REG_LFSR_HI));

  // ===========================================================================
  // Receive path
  // ===========================================================================

  logic seg_in;

  assign seg_in = seg_valid && seg_ready && seg.accepted;

  c_ack_delayed :
  cover property (@(posedge clk) disable iff (!rst_sync_n) seg_in && seg.ack_req == ACKREQ_DELAYED);

  c_ack_now :
  cover property (@(posedge clk) disable iff (!rst_sync_n) seg_in && seg.ack_req == ACKREQ_NOW);

  c_ack_dup :
  cover property (@(posedge clk) disable iff (!rst_sync_n) seg_in && seg.ack_req == ACKREQ_DUP);

  c_hole_fill :
  cover property (@(posedge clk) disable iff (!rst_sync_n) rx_slot_drain != '0);

  // Receive drop kinds
  c_drop_fcs :
  cover property (@(posedge clk) disable iff (!rst_sync_n) stat_ev[ST_RX_FCS_ERR]);

  c_drop_error_char :
  cover property (@(posedge clk) disable iff (!rst_sync_n) stat_ev[ST_RX_ERR_CHAR]);

  c_drop_ip_checksum :
  cover property (@(posedge clk) disable iff (!rst_sync_n) stat_ev[ST_RX_IP_CSUM]);

  c_drop_tcp_checksum :
  cover property (@(posedge clk) disable iff (!rst_sync_n) stat_ev[ST_RX_TCP_CSUM]);

  c_drop_runt :
  cover property (@(posedge clk) disable iff (!rst_sync_n) stat_ev[ST_RX_RUNT]);

  c_drop_oversize :
  cover property (@(posedge clk) disable iff (!rst_sync_n) stat_ev[ST_RX_OVERSIZE]);

  // VLAN tags and IPv4 options of received frames
  logic       rx_second_q;
  logic       rx_third_q;
  logic [1:0] rx_vlans_q;
  logic [1:0] rx_vlans_now;
  logic [7:0] rx_ihl_byte;
  logic       rx_ipv4_now;

  always_comb begin
    rx_vlans_now = '0;
    rx_ipv4_now  = 1'b0;
    rx_ihl_byte  = '0;
    if (rx_third_q) begin
      rx_vlans_now = rx_vlans_q;
      if (rx_vlans_q == 2'd1 && mac_rx_beat.data[15:0] == 16'h0008) begin
        rx_ipv4_now = 1'b1;
        rx_ihl_byte = mac_rx_beat.data[23:16];
      end else if (rx_vlans_q == 2'd2 && mac_rx_beat.data[47:32] == 16'h0008) begin
        rx_ipv4_now = 1'b1;
        rx_ihl_byte = mac_rx_beat.data[55:48];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      rx_second_q <= 1'b0;
      rx_third_q  <= 1'b0;
      rx_vlans_q  <= '0;
    end else if (mac_rx_valid) begin
      rx_second_q <= mac_rx_beat.first && !mac_rx_beat.last;
      rx_third_q  <= rx_second_q && !mac_rx_beat.last;
      if (rx_second_q) begin
        rx_vlans_q <= '0;
        if (mode_of(mac_rx_beat.data[39:32], mac_rx_beat.data[47:40]) != TAG_NONE) begin
          rx_vlans_q <= 2'd1;
        end
      end
      if (rx_third_q && rx_vlans_q == 2'd1 &&
          mode_of(mac_rx_beat.data[7:0], mac_rx_beat.data[15:8]) != TAG_NONE) begin
        rx_vlans_q <= 2'd2;
      end
    end
  end

  logic rx_ihl_untagged;

  // Untagged IPv4: EtherType in lanes 4 and 5 of beat 1, IHL in lane 6
  assign rx_ihl_untagged = mac_rx_valid && rx_second_q &&
                           mac_rx_beat.data[47:32] == 16'h0008 && mac_rx_beat.data[51:48] > 4'd5;

  c_rx_one_vlan :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      mac_rx_valid && rx_vlans_now == 2'd1 && rx_ipv4_now);

  c_rx_two_vlans :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      mac_rx_valid && rx_third_q && rx_vlans_q == 2'd1 &&
      mode_of(mac_rx_beat.data[7:0], mac_rx_beat.data[15:8]) != TAG_NONE);

  c_rx_ipv4_options :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      rx_ihl_untagged || (mac_rx_valid && rx_ipv4_now && rx_ihl_byte[3:0] > 4'd5));

  c_rx_cam_miss :
  cover property (@(posedge clk) disable iff (!rst_sync_n) stat_ev[ST_RX_CAM_MISS]);

  // Sequence wrap at 2^32 with window scale 14
  logic [SEQ_W:0] seg_end;
  logic [SEQ_W-1:0] ack_una;
  logic [SEQ_W-1:0] ack_step;

  assign seg_end  = {1'b0, seg.seq} + (SEQ_W + 1)'(seg.payload_len);
  assign ack_una  = mirror[seg.session].snd_una;
  assign ack_step = seg.ack - ack_una;

  c_rcv_wrap_wscale14 :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      seg_in && seg.payload_len != '0 && seg_end[SEQ_W] && seg_end[SEQ_W-1:0] != '0 &&
      16'(glb_cfg.wscale) == WRAP_WSCALE);

  c_snd_wrap_wscale14 :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      seg_in && seg.flags[TCP_ACK] && seg.ack < ack_una && ack_step != '0 &&
      !ack_step[SEQ_W-1] && 16'(glb_cfg.wscale) == WRAP_WSCALE);

  // ===========================================================================
  // Transmit side of the connection
  // ===========================================================================

  // Bytes committed per session since it was established
  logic [SESSIONS-1:0][15:0] sent_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      sent_q <= '0;
    end else begin
      if (commit_valid && commit_ready && sent_q[commit.session] < 16'(2 * RING_BYTES)) begin
        sent_q[commit.session] <= sent_q[commit.session] + 16'(commit.len);
      end
      if (sess_ev_valid && sess_ev.established) sent_q[sess_ev.session] <= '0;
    end
  end

  c_ring_reused :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      commit_valid && commit_ready &&
      17'(sent_q[commit.session]) + 17'(commit.len) > 17'(RING_BYTES));

  c_fin_behind_order :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      cmd_valid && cmd_ready && cmd.op == CMD_CLOSE &&
      (spec_busy[cmd.session] || mirror[cmd.session].snd_una != mirror[cmd.session].snd_max));

  c_fast_retx_backpressure :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      stat_ev[ST_RETX_FAST] && rxp_tvalid && !rxp_tready);

  // Retransmission after a timeout beside an order and on a busy bank
  logic retx_by_timeout_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      retx_by_timeout_q <= 1'b0;
    end else if (stat_ev[ST_RETX_TIMEOUT]) begin
      retx_by_timeout_q <= 1'b1;
    end else if (stat_ev[ST_RETX_FAST]) begin
      retx_by_timeout_q <= 1'b0;
    end
  end

  c_rto_order_overlap :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      retx_by_timeout_q && retx_active && cap_valid);

  logic [7:0] retx_bank_want;

  always_comb begin
    for (int b = 0; b < 8; b++) retx_bank_want[b] = retx_p1_left[b] != '0;
  end

  c_rto_bank_contention :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      retx_by_timeout_q && retx_active && (retx_bank_want & retx_cap_en) != '0);

  // Zero window and persist
  logic timer_arm_persist;

  assign timer_arm_persist = timer_cmd_valid && timer_cmd.arm && timer_cmd.kind == TMR_PERSIST;

  c_zero_window_spec_pending :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      seg_in && seg.flags[TCP_ACK] && seg.window == '0 && spec_busy[seg.session]);

  c_persist_backoff :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      timer_arm_persist && timer_cmd.delay > glb_cfg.persist_ticks);

  c_persist_expiry :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      timer_exp_valid && timer_exp_ready && timer_exp.kind == TMR_PERSIST);

  c_persist_small_window :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      timer_arm_persist && mirror[timer_cmd.session].win_credit != '0 &&
      mirror[timer_cmd.session].snd_una == mirror[timer_cmd.session].snd_max);

  // Pin taken in the cycle of the ACK write-back
  logic                 pin_valid_q;
  logic                 pin_rise_q;
  logic [SESSION_W-1:0] pin_session_q;
  logic [SEQ_W-1:0]     pin_una_q;
  logic                 pin_ack_race;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      pin_valid_q   <= 1'b0;
      pin_rise_q    <= 1'b0;
      pin_session_q <= '0;
      pin_una_q     <= '0;
    end else begin
      pin_valid_q   <= retx_pin.valid;
      pin_rise_q    <= retx_pin.valid && !pin_valid_q;
      pin_session_q <= retx_pin.session;
      pin_una_q     <= mirror[retx_pin.session].snd_una;
    end
  end

  // The write-back of cycle t shows in the mirror at t+1
  assign pin_ack_race = pin_rise_q && mirror[pin_session_q].snd_una != pin_una_q;

  c_pin_ack_race :
  cover property (@(posedge clk) disable iff (!rst_sync_n) pin_ack_race);

  // PFC: one priority paused while an ACK of another leaves
  c_pause_one_priority :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      ctrl_valid && ctrl_ready && ctrl_beat.first && pause_prio != '0 &&
      !pause_prio[ctrl_desc.prio.pcp]);

  // ===========================================================================
  // Reset with a frame on XGMII receive
  // ===========================================================================

  logic rx_wire_busy_q;

  always_ff @(posedge clk) begin
    if (xgmii_rxc[0] && xgmii_rxd[7:0] == XGMII_START ||
        xgmii_rxc[4] && xgmii_rxd[39:32] == XGMII_START) begin
      rx_wire_busy_q <= 1'b1;
    end else if (xgmii_rxc != '0) begin
      rx_wire_busy_q <= 1'b0;
    end
  end

  c_reset_rx_frame :
  cover property (@(posedge clk) !rst_n && rst_n_q && rx_wire_busy_q);

endmodule

`undef TMB_COVER
