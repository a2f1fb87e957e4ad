// =============================================================================
// tmb_mac_rx.sv : XGMII receive, frame checks and pause parsing
// =============================================================================

module tmb_mac_rx
  import tmb_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic      [63:0]       xgmii_rxd,
    input  logic      [ 7:0]       xgmii_rxc,
    output logic                   rx_valid,
    output tmb_rxb_t               rx_beat,
    output logic                   pause_valid,
    output logic                   pause_pfc,
    output logic      [ 7:0]       pause_enable,
    output logic      [ 7:0][15:0] pause_quanta,
    output tmb_stat_t              stat_out
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int LANES = 8;
  localparam int LEN_W = 12;
  localparam int MAX_WIRE_FRAME = 1526;

  localparam logic [7:0] XGMII_IDLE = 8'h07;
  localparam logic [7:0] XGMII_TERM = 8'hFD;

  localparam logic [63:0] PREAMBLE = 64'hD555_5555_5555_55FB;
  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam logic [31:0] CRC_RESIDUE = 32'hDEBB_20E3;

  // Destination 01-80-C2-00-00-01, then EtherType 0x8808 and opcode
  localparam logic [47:0] PAUSE_DA = 48'h0100_00C2_8001;
  localparam logic [31:0] PAUSE_TYPE_X = 32'h0100_0888;
  localparam logic [31:0] PAUSE_TYPE_PFC = 32'h0101_0888;

  localparam logic [2:0] BEAT_DA = 3'd0;
  localparam logic [2:0] BEAT_TYPE = 3'd1;
  localparam logic [2:0] BEAT_PARAM0 = 3'd2;
  localparam logic [2:0] BEAT_PARAM1 = 3'd3;
  localparam logic [2:0] BEAT_PARAM2 = 3'd4;
  localparam logic [2:0] BEAT_MAX = 3'd7;

  // ===========================================================================
  // Input registers
  // ===========================================================================

  logic [63:0] rxd_q;
  logic [ 7:0] rxc_q;
  logic [31:0] high_d_q;
  logic [ 3:0] high_c_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxd_q    <= {LANES{XGMII_IDLE}};
      rxc_q    <= '1;
      high_d_q <= {4{XGMII_IDLE}};
      high_c_q <= '1;
    end else begin
      rxd_q    <= xgmii_rxd;
      rxc_q    <= xgmii_rxc;
      high_d_q <= rxd_q[63:32];
      high_c_q <= rxc_q[7:4];
    end
  end

  // ===========================================================================
  // Start detection and lane alignment
  // ===========================================================================

  logic [63:0] view0;
  logic [63:0] view4;
  logic [ 7:0] ctl0;
  logic [ 7:0] ctl4;
  logic        sop0;
  logic        sop4;
  logic        sop;
  logic [63:0] view;
  logic [ 7:0] ctl;
  logic        ctl_any;
  logic [ 3:0] ctl_lane;
  logic        term;

  logic        in_frame_q;
  logic        offset4_q;
  logic        sof_q;
  logic        frame_end;

  // A lane-4 frame is seen through a view shifted by four bytes
  assign view0 = rxd_q;
  assign ctl0 = rxc_q;
  assign view4 = {rxd_q[31:0], high_d_q};
  assign ctl4 = {rxc_q[3:0], high_c_q};

  assign sop0 = (ctl0 == 8'h01) && (view0 == PREAMBLE);
  assign sop4 = (ctl4 == 8'h01) && (view4 == PREAMBLE);
  assign sop = sop0 || sop4;

  assign view = offset4_q ? view4 : view0;
  assign ctl = offset4_q ? ctl4 : ctl0;
  assign ctl_any = |ctl;

  // First control lane
  always_comb begin
    ctl_lane = 4'd8;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (ctl[lane]) ctl_lane = 4'(unsigned'(lane));
    end
  end

  assign term = ctl_any && (view[8*ctl_lane[2:0]+:8] == XGMII_TERM);
  assign frame_end = in_frame_q && (ctl_any || sop);

  // Aligned beat
  logic        ab_valid_q;
  logic [63:0] ab_data_q;
  logic [ 3:0] ab_count_q;
  logic        ab_end_q;
  logic        ab_bad_q;
  logic        ab_sof_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q <= 1'b0;
      offset4_q  <= 1'b0;
      sof_q      <= 1'b0;
      ab_valid_q <= 1'b0;
      ab_data_q  <= '0;
      ab_count_q <= '0;
      ab_end_q   <= 1'b0;
      ab_bad_q   <= 1'b0;
      ab_sof_q   <= 1'b0;
    end else begin
      ab_valid_q <= in_frame_q;
      ab_data_q  <= view;
      ab_count_q <= ctl_lane;
      ab_end_q   <= frame_end;
      ab_bad_q   <= frame_end && !term;
      ab_sof_q   <= sof_q;

      if (in_frame_q) sof_q <= 1'b0;

      // A new start may share the beat with the end of the previous frame
      if (sop && (!in_frame_q || frame_end)) begin
        in_frame_q <= 1'b1;
        offset4_q  <= sop4;
        sof_q      <= 1'b1;
      end else if (frame_end) begin
        in_frame_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // CRC, length and checks
  // ===========================================================================

  logic [     31:0] crc_q;
  logic [     31:0] crc_base;
  logic [     31:0] crc_next;
  logic [LEN_W-1:0] len_q;
  logic [LEN_W-1:0] len_next;
  logic [      2:0] index_q;
  logic [      2:0] beat_index;
  logic             drop_q;
  logic             live;

  assign crc_base = ab_sof_q ? CRC_INIT : crc_q;
  assign len_next = (ab_sof_q ? '0 : len_q) + LEN_W'(ab_count_q);
  assign beat_index = ab_sof_q ? '0 : ((index_q == BEAT_MAX) ? BEAT_MAX : index_q + 1'b1);
  assign live = ab_valid_q && (ab_sof_q || !drop_q);

  // The complement output serves the transmit FCS only.
  // verilator lint_off PINCONNECTEMPTY
  tmb_crc32_step u_crc (
      .crc_in   (crc_base),
      .data     (ab_data_q),
      .count    (ab_count_q),
      .crc_out  (crc_next),
      .crc_out_n()
  );
  // verilator lint_on PINCONNECTEMPTY

  logic err_char;
  logic err_oversize;
  logic err_runt;
  logic err_fcs;
  logic frame_bad;
  logic cut;

  assign err_char = ab_bad_q;
  assign err_oversize = (len_next > LEN_W'(unsigned'(MAX_WIRE_FRAME)));
  assign err_runt = (len_next < LEN_W'(unsigned'(MIN_FRAME)));
  assign err_fcs = (crc_next != CRC_RESIDUE);
  assign frame_bad = err_char || err_oversize || err_runt || err_fcs;

  // An oversize frame is ended as soon as it passes the limit
  assign cut = live && !ab_end_q && err_oversize;

  // ===========================================================================
  // Pause frame recognition
  // ===========================================================================

  logic         da_pause_q;
  logic         pause_q;
  logic         pfc_q;
  logic         pause_now;
  logic         suppress;
  logic [143:0] param_q;

  assign pause_now = da_pause_q && (ab_count_q == 4'd8) &&
                     ((ab_data_q[63:32] == PAUSE_TYPE_X) || (ab_data_q[63:32] == PAUSE_TYPE_PFC));
  assign suppress = (beat_index == BEAT_TYPE) ? pause_now : pause_q;

  // ===========================================================================
  // Hold beat and FCS removal
  // ===========================================================================

  logic        hold_valid_q;
  logic [63:0] hold_q;
  logic        first_pending_q;
  logic        tail_valid_q;
  logic [63:0] tail_data_q;
  logic [ 7:0] tail_keep_q;
  logic        tail_error_q;
  logic        hold_live;

  assign hold_live = hold_valid_q && !ab_sof_q;

  logic           out_valid_d;
  tmb_rxb_t       out_beat_d;
  logic           tail_load;
  logic     [3:0] out_bytes;

  always_comb begin
    out_valid_d = 1'b0;
    out_beat_d  = '0;
    tail_load   = 1'b0;
    out_bytes   = 4'd8;

    if (tail_valid_q) begin
      out_valid_d      = 1'b1;
      out_beat_d.data  = tail_data_q;
      out_beat_d.keep  = tail_keep_q;
      out_beat_d.last  = 1'b1;
      out_beat_d.error = tail_error_q;
    end

    if (live && hold_live && !suppress) begin
      out_valid_d      = 1'b1;
      out_beat_d.data  = hold_q;
      out_beat_d.first = first_pending_q;
      out_beat_d.keep  = 8'hFF;
      if (cut) begin
        out_beat_d.last  = 1'b1;
        out_beat_d.error = 1'b1;
      end else if (ab_end_q) begin
        // The last four bytes received are the FCS
        if (ab_count_q <= 4'd4) begin
          out_bytes        = ab_count_q + 4'd4;
          out_beat_d.keep  = 8'hFF >> (4'd8 - out_bytes);
          out_beat_d.last  = 1'b1;
          out_beat_d.error = frame_bad;
        end else begin
          tail_load = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Frame registers
  // ===========================================================================

  logic out_valid_q;
  tmb_rxb_t out_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q           <= CRC_INIT;
      len_q           <= '0;
      index_q         <= '0;
      drop_q          <= 1'b0;
      da_pause_q      <= 1'b0;
      pause_q         <= 1'b0;
      pfc_q           <= 1'b0;
      param_q         <= '0;
      hold_valid_q    <= 1'b0;
      hold_q          <= '0;
      first_pending_q <= 1'b0;
      tail_valid_q    <= 1'b0;
      tail_data_q     <= '0;
      tail_keep_q     <= '0;
      tail_error_q    <= 1'b0;
      out_valid_q     <= 1'b0;
      out_beat_q      <= '0;
    end else begin
      out_valid_q  <= out_valid_d;
      out_beat_q   <= out_beat_d;
      tail_valid_q <= tail_load;
      if (tail_load) begin
        tail_data_q  <= ab_data_q;
        tail_keep_q  <= 8'hFF >> (4'd12 - ab_count_q);
        tail_error_q <= frame_bad;
      end

      if (live) begin
        crc_q   <= crc_next;
        len_q   <= len_next;
        index_q <= beat_index;

        if (ab_sof_q) begin
          first_pending_q <= 1'b1;
          drop_q          <= 1'b0;
          pause_q         <= 1'b0;
        end
        if (out_valid_d && !tail_valid_q) first_pending_q <= 1'b0;

        // Pause fields
        if (beat_index == BEAT_DA) da_pause_q <= (ab_data_q[47:0] == PAUSE_DA);
        if (beat_index == BEAT_TYPE) begin
          pause_q <= pause_now;
          pfc_q   <= (ab_data_q[63:32] == PAUSE_TYPE_PFC);
        end
        if (beat_index == BEAT_PARAM0) param_q[63:0] <= ab_data_q;
        if (beat_index == BEAT_PARAM1) param_q[127:64] <= ab_data_q;
        if (beat_index == BEAT_PARAM2) param_q[143:128] <= ab_data_q[15:0];

        if (ab_end_q || cut) begin
          hold_valid_q <= 1'b0;
          drop_q       <= cut;
        end else begin
          hold_valid_q <= 1'b1;
          hold_q       <= ab_data_q;
        end
      end
    end
  end

  assign rx_valid = out_valid_q;
  assign rx_beat  = out_beat_q;

  // ===========================================================================
  // Pause event and statistics
  // ===========================================================================

  logic      frame_done;
  logic      pause_good;
  tmb_stat_t stat_q;

  assign frame_done = live && (ab_end_q || cut);
  assign pause_good = live && ab_end_q && !frame_bad && pause_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pause_valid  <= 1'b0;
      pause_pfc    <= 1'b0;
      pause_enable <= '0;
      pause_quanta <= '0;
      stat_q       <= '0;
    end else begin
      pause_valid  <= pause_good;
      pause_pfc    <= pfc_q;
      pause_enable <= param_q[15:8];
      for (int prio = 0; prio < 8; prio++) begin
        if (pfc_q) begin
          pause_quanta[prio] <= {param_q[16*prio+16+:8], param_q[16*prio+24+:8]};
        end else begin
          pause_quanta[prio] <= {param_q[7:0], param_q[15:8]};
        end
      end

      stat_q <= '0;
      stat_q[ST_RX_FRAMES] <= frame_done && !frame_bad;
      stat_q[ST_RX_PAUSE] <= pause_good;
      stat_q[ST_RX_ERR_CHAR] <= frame_done && err_char;
      stat_q[ST_RX_OVERSIZE] <= frame_done && !err_char && err_oversize;
      stat_q[ST_RX_RUNT] <= frame_done && !err_char && !err_oversize && err_runt;
      stat_q[ST_RX_FCS_ERR] <= frame_done && !err_char && !err_oversize && !err_runt && err_fcs;
    end
  end

  assign stat_out = stat_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_start :
  assert property (@(posedge clk) disable iff (!rst_n) !(sop0 && sop4))
  else $error("tmb_mac_rx: start seen in both alignments");

  a_tail_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      tail_valid_q |-> !(live && hold_live && !suppress))
  else $error("tmb_mac_rx: tail beat collides with a data beat");

  a_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_valid |-> (rx_beat.keep != '0) && ((rx_beat.keep & (rx_beat.keep + 8'd1)) == '0))
  else $error("tmb_mac_rx: keep not contiguous from lane 0");

  a_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid && !rx_beat.last |-> rx_beat.keep == 8'hFF)
  else $error("tmb_mac_rx: partial beat before the last");

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) ab_valid_q |-> ab_count_q <= 4'd8)
  else $error("tmb_mac_rx: aligned beat count above eight");
`endif

endmodule
