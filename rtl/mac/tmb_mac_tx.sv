// =============================================================================
// tmb_mac_tx.sv : XGMII transmit with deficit idle count
// =============================================================================

module tmb_mac_tx
  import tmb_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           tx_valid,
    input  tmb_txb_t                       tx_beat,
    input  logic                           tx_start_valid,
    input  tmb_tx_start_t                  tx_start,
    output logic                           start_ok,
    output logic            [CONTEXTS-1:0] decide,
    input  tmb_spec_abort_t                spec_abort,
    input  logic            [CONTEXTS-1:0] spec_commit,
    output logic                           spec_done_valid,
    output tmb_spec_done_t                 spec_done,
    output logic            [        63:0] xgmii_txd,
    output logic            [         7:0] xgmii_txc,
    output tmb_stat_t                      stat_out
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int LANES = 8;
  localparam int GAP_W = 9;
  localparam int WIDE_W = FLEN_W + 2;

  localparam logic [7:0] XGMII_IDLE = 8'h07;
  localparam logic [7:0] XGMII_START = 8'hFB;
  localparam logic [7:0] XGMII_TERM = 8'hFD;
  localparam logic [7:0] XGMII_ERROR = 8'hFE;

  localparam logic [63:0] PREAMBLE = {8'hD5, {6{8'h55}}, XGMII_START};
  localparam logic [31:0] PREAMBLE_TAIL = PREAMBLE[63:32];
  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam logic [1:0] DIC_MAX = 2'd3;
  localparam int IFG_BYTES = 12;

  typedef enum logic [1:0] {
    TX_IDLE = 2'd0,
    TX_DATA = 2'd1,
    TX_FCS  = 2'd2,
    TX_TAIL = 2'd3
  } tx_state_e;

  // ===========================================================================
  // State
  // ===========================================================================

  tx_state_e                state_q;
  logic                     lane4_q;
  logic                     first_q;
  logic      [        31:0] carry_q;
  logic      [  FLEN_W-1:0] rem_q;
  logic      [        31:0] crc_q;
  logic      [        31:0] fcs_q;
  logic      [         2:0] tail_q;
  logic                     spec_q;
  logic      [   CTX_W-1:0] ctx_q;

  logic      [   GAP_W-1:0] gap_q;
  logic                     lane4_ok_q;
  logic                     lane4_grant_q;
  logic      [         1:0] dic_q;
  logic      [         1:0] dic_prev_q;

  logic      [CONTEXTS-1:0] abort_q;
  logic      [CONTEXTS-1:0] wire_sel_q;

  logic      [        63:0] txd_q;
  logic      [        63:0] fcs_txd_q;
  logic      [         7:0] txc_q;
  logic                     error_q;

  // ===========================================================================
  // Data alignment and CRC
  // ===========================================================================

  // Byte counts of a data cycle, from the frame registers
  typedef struct packed {
    logic       last;
    logic [3:0] count;
    logic [3:0] end_lane;
  } cycle_t;

  // Lane controls of a data cycle. They are registered from the next values
  // of the frame registers, so the beat and the FCS meet flops only.
  typedef struct packed {
    logic [LANES:1]        beat_pos;
    logic [LANES:1]        carry_pos;
    logic [LANES-1:0]      data;
    logic [LANES-1:0][3:0] fcs;
    logic [LANES-1:0]      term;
    logic [LANES-1:0]      ctl;
  } lanes_t;

  // A lane-4 frame carries four data bytes in its first data cycle, and the
  // four carry bytes lead every later one
  function automatic cycle_t cycle_of(logic [FLEN_W-1:0] rem, logic lane4, logic first);
    cycle_t       cycle;
    logic   [3:0] avail;
    logic   [3:0] lead;
    avail          = (lane4 && first) ? 4'd4 : 4'd8;
    lead           = (lane4 && first) ? 4'd4 : 4'd0;
    cycle.last     = (rem <= FLEN_W'(avail));
    cycle.count    = cycle.last ? rem[3:0] : avail;
    cycle.end_lane = lead + cycle.count;
    return cycle;
  endfunction

  // Beat lane l enters the CRC word at position l + 8 - beat_count, and carry
  // byte c at c + 8 - count. FCS byte k leaves in lane end_lane + k.
  function automatic lanes_t lanes_of(tx_state_e state, logic [FLEN_W-1:0] rem, logic lane4,
                                      logic first);
    lanes_t       lanes;
    cycle_t       cycle;
    logic         carry_lead;
    logic   [3:0] beat_count;
    lanes      = '0;
    cycle      = cycle_of(rem, lane4, first);
    carry_lead = lane4 && !first;
    beat_count = cycle.count;
    if (carry_lead) begin
      beat_count = (cycle.count > 4'd4) ? cycle.count - 4'd4 : 4'd0;
    end

    if (state == TX_DATA) begin
      for (int n = 1; n <= LANES; n++) begin
        lanes.beat_pos[n]  = (beat_count == 4'(unsigned'(n)));
        lanes.carry_pos[n] = carry_lead && (cycle.count == 4'(unsigned'(n)));
      end
      for (int lane = 0; lane < LANES; lane++) begin
        lanes.data[lane] = (lane < int'(cycle.end_lane));
        for (int k = 0; k < 4; k++) begin
          lanes.fcs[lane][k] = cycle.last && (lane == int'(cycle.end_lane) + k);
        end
        lanes.term[lane] = cycle.last && (lane == int'(cycle.end_lane) + 4);
        lanes.ctl[lane]  = cycle.last && (lane >= int'(cycle.end_lane) + 4);
      end
    end
    return lanes;
  endfunction

  cycle_t        this_cycle;
  logic          last_data;
  logic   [ 3:0] data_count;
  logic   [ 3:0] end_lane;
  lanes_t        lanes_q;
  logic   [63:0] out_data;
  logic   [63:0] crc_data;
  logic   [31:0] crc_next;
  logic   [31:0] fcs_now;
  logic          consume;
  logic          last_in;

  assign this_cycle = cycle_of(rem_q, lane4_q, first_q);
  assign last_data  = this_cycle.last;
  assign data_count = this_cycle.count;
  assign end_lane   = this_cycle.end_lane;

  always_comb begin
    if (!lane4_q) begin
      out_data = tx_beat.data;
    end else if (first_q) begin
      out_data = {tx_beat.data[31:0], PREAMBLE_TAIL};
    end else begin
      out_data = {tx_beat.data[31:0], carry_q};
    end
  end

  // CRC input bytes, moved to the top of the word behind zero bytes
  always_comb begin
    for (int position = 0; position < LANES; position++) begin
      crc_data[8*position+:8] = '0;
      for (int lane = 0; lane <= position; lane++) begin
        crc_data[8*position+:8] = crc_data[8*position+:8] |
            ({8{lanes_q.beat_pos[lane+LANES-position]}} & tx_beat.data[8*lane+:8]);
      end
      for (int chunk = 0; chunk < 4 && chunk <= position; chunk++) begin
        crc_data[8*position+:8] = crc_data[8*position+:8] |
            ({8{lanes_q.carry_pos[chunk+LANES-position]}} & carry_q[8*chunk+:8]);
      end
    end
  end

  tmb_crc32_step #(
      .PRESHIFT(1'b1)
  ) u_crc (
      .crc_in   (crc_q),
      .data     (crc_data),
      .count    (data_count),
      .crc_out  (crc_next),
      .crc_out_n(fcs_now)
  );

  assign consume = (state_q == TX_DATA) && (!lane4_q || first_q || (rem_q > FLEN_W'(unsigned'(4))));
  assign last_in = (lane4_q && !first_q) ? (rem_q <= FLEN_W'(unsigned'(12))) : (rem_q <= FLEN_W'(unsigned'(8)));

  // ===========================================================================
  // Decision, abort and cancel
  // ===========================================================================

  logic decision;
  logic abort_hit;
  logic silent;
  logic kill;
  logic cancel;
  logic start;

  assign decision = ((state_q == TX_DATA) && last_data && (end_lane != 4'd8)) ||
                    (state_q == TX_FCS);
  // The one-hot abort meets the one-hot context of the frame, which is
  // registered at the start and decoded with the data and FCS states from
  // flops, so spec_abort passes one AND-OR before the beat select
  logic [CONTEXTS-1:0] abort_arm;
  logic [CONTEXTS-1:0] start_sel;

  assign abort_arm = wire_sel_q & {CONTEXTS{spec_q && ((state_q == TX_DATA) || (state_q == TX_FCS))}};
  assign abort_hit = |(spec_abort.select & abort_arm);
  assign silent = spec_q && decision && !spec_commit[ctx_q];
  assign kill = abort_hit || silent;

  // An abort in the grant cycle arrives here one cycle before tx_start
  assign start_sel = CONTEXTS'(1'b1) << tx_start.desc.ctx;
  assign cancel = tx_start.desc.spec && |((spec_abort.select | abort_q) & start_sel);
  assign start = tx_start_valid && !cancel;

  // ===========================================================================
  // Inter-frame gap with deficit idle count
  // ===========================================================================

  logic [       1:0] len_mod;
  logic [       4:0] gap_bytes;
  logic [       1:0] dic_next;
  logic [WIDE_W-1:0] start_dist;
  logic [ GAP_W-1:0] gap_cycles;

  // Delete idles while the deficit stays within three, insert otherwise
  always_comb begin
    len_mod   = tx_start.wire_len[1:0];
    gap_bytes = 5'(IFG_BYTES);
    dic_next  = dic_q;
    if (len_mod != 2'd0) begin
      // The count wraps modulo four, which takes off the four inserted idles
      dic_next = dic_q + len_mod;
      if ({1'b0, dic_q} + {1'b0, len_mod} <= {1'b0, DIC_MAX}) begin
        gap_bytes = 5'(IFG_BYTES) - 5'(len_mod);
      end else begin
        gap_bytes = 5'(IFG_BYTES + 4) - 5'(len_mod);
      end
    end
  end

  // Bytes from lane 0 of the /S/ cycle to the next allowed start, less twenty
  assign start_dist = WIDE_W'(tx_start.wire_len) + WIDE_W'(gap_bytes) + WIDE_W'(8) +
                      (lane4_grant_q ? WIDE_W'(4) : WIDE_W'(0));
  assign gap_cycles = GAP_W'((start_dist + WIDE_W'(7)) >> 3) - GAP_W'(2);

  // start_ok tells the scheduler one cycle ahead that a grant in the next
  // cycle keeps the gap. It is high from the last cycle of the count, and is
  // registered from the count of the cycle before: a start loads at least
  // two cycles, an abort or a silent end one. A start, an abort or a silent
  // end in this cycle reloads the count. The scheduler sees the first two
  // itself and the third by matching decide, the order context in its
  // decision cycle, against spec_commit.
  logic start_ok_q;

  assign start_ok = start_ok_q;

  always_comb begin
    decide = '0;
    decide[ctx_q] = spec_q && decision;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q         <= '0;
      start_ok_q    <= 1'b0;
      lane4_ok_q    <= 1'b0;
      lane4_grant_q <= 1'b0;
      dic_q         <= '0;
      dic_prev_q    <= '0;
    end else begin
      lane4_grant_q <= lane4_ok_q && (gap_q == '0);
      start_ok_q    <= !start && (kill || (gap_q <= GAP_W'(unsigned'(2))));
      if (start) begin
        gap_q      <= gap_cycles;
        lane4_ok_q <= (start_dist[2:0] == 3'd0);
        dic_prev_q <= dic_q;
        dic_q      <= dic_next;
      end else if (kill) begin
        // The aborted frame ends with /T/ in lane 4, so the gap is exactly 12
        gap_q      <= GAP_W'(1);
        lane4_ok_q <= 1'b0;
        dic_q      <= dic_prev_q;
      end else if (gap_q != '0) begin
        gap_q <= gap_q - 1'b1;
      end else begin
        lane4_ok_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Output beat
  // ===========================================================================

  logic      [63:0] txd_d;
  logic      [63:0] fcs_txd_d;
  logic      [ 7:0] txc_d;
  tx_state_e        state_d;
  logic      [63:0] base_txd;

  // The CRC register stops at a kill, so the tail after /E/ takes it as the
  // complement of the FCS of the bytes already sent
  logic      [31:0] tail_fcs;

  assign tail_fcs = error_q ? crc_q : fcs_q;

  // Every lane but those of the beat and its FCS
  always_comb begin
    base_txd = {LANES{XGMII_IDLE}};
    txc_d    = '1;
    state_d  = state_q;

    unique case (state_q)
      TX_IDLE: begin
        if (start) begin
          state_d = TX_DATA;
          if (lane4_grant_q) begin
            base_txd[63:32] = PREAMBLE[31:0];
            txc_d           = 8'h1F;
          end else begin
            base_txd = PREAMBLE;
            txc_d    = 8'h01;
          end
        end
      end

      TX_DATA: begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (lanes_q.term[lane]) begin
            base_txd[8*lane+:8] = XGMII_TERM;
          end else if (!lanes_q.ctl[lane]) begin
            base_txd[8*lane+:8] = '0;
          end
          txc_d[lane] = lanes_q.ctl[lane];
        end
        if (last_data) begin
          if (end_lane == 4'd8) begin
            state_d = TX_FCS;
          end else if (end_lane >= 4'd4) begin
            state_d = TX_TAIL;
          end else begin
            state_d = TX_IDLE;
          end
        end
      end

      TX_FCS, TX_TAIL: begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (lane < int'(tail_q)) begin
            base_txd[8*lane+:8] = tail_fcs[8*(lane+4-int'(tail_q))+:8];
            txc_d[lane]         = 1'b0;
          end else if (lane == int'(tail_q)) begin
            base_txd[8*lane+:8] = XGMII_TERM;
          end
        end
        state_d = TX_IDLE;
      end

      default: ;
    endcase

    // Abort or silence ends the frame in the next cycle
    if (kill) begin
      state_d = TX_TAIL;
    end
  end

  // The FCS lanes are registered apart from the others, and the /E/ of an
  // abort or silence is applied behind the registers. The FCS, which arrives
  // last, then passes only its own lane select.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      txd_d[8*lane+:8] = base_txd[8*lane+:8] | ({8{lanes_q.data[lane]}} & out_data[8*lane+:8]);
      fcs_txd_d[8*lane+:8] = (({8{lanes_q.fcs[lane][0]}} & fcs_now[7:0]) |
                              ({8{lanes_q.fcs[lane][1]}} & fcs_now[15:8])) |
                             (({8{lanes_q.fcs[lane][2]}} & fcs_now[23:16]) |
                              ({8{lanes_q.fcs[lane][3]}} & fcs_now[31:24]));
    end
  end

  // Frame registers of the next cycle. The lane controls are zero outside
  // data cycles, and a data cycle follows only a start or a data cycle that
  // is neither the last nor killed.
  logic                lane4_d;
  logic                first_d;
  logic   [FLEN_W-1:0] rem_d;
  logic                lane4_next;
  logic                first_next;
  logic   [FLEN_W-1:0] rem_next;
  lanes_t              lanes_d;

  assign first_next = (state_q == TX_IDLE);
  assign lane4_next = first_next ? lane4_grant_q : lane4_q;
  assign rem_next   = first_next ? tx_start.wire_len : rem_q - FLEN_W'(data_count);

  always_comb begin
    lane4_d = lane4_q;
    first_d = first_q;
    rem_d   = rem_q;
    if ((state_q == TX_IDLE && start) || (state_q == TX_DATA && !kill)) begin
      lane4_d = lane4_next;
      first_d = first_next;
      rem_d   = rem_next;
    end
  end

  assign lanes_d = (state_d == TX_DATA) ? lanes_of(TX_DATA, rem_next, lane4_next, first_next) : '0;

  // ===========================================================================
  // Frame registers
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= TX_IDLE;
      lanes_q    <= '0;
      txd_q      <= {LANES{XGMII_IDLE}};
      fcs_txd_q  <= '0;
      txc_q      <= '1;
      error_q    <= 1'b0;
      lane4_q    <= 1'b0;
      first_q    <= 1'b0;
      carry_q    <= '0;
      rem_q      <= '0;
      crc_q      <= CRC_INIT;
      fcs_q      <= '0;
      tail_q     <= '0;
      spec_q     <= 1'b0;
      ctx_q      <= '0;
      abort_q    <= '0;
      wire_sel_q <= '0;
    end else begin
      state_q <= state_d;
      lanes_q <= lanes_d;
      lane4_q <= lane4_d;
      first_q <= first_d;
      rem_q <= rem_d;
      txd_q <= txd_d;
      fcs_txd_q <= fcs_txd_d;
      txc_q <= txc_d;
      error_q <= kill;
      abort_q <= spec_abort.select;

      if (state_q == TX_IDLE && start) begin
        crc_q <= CRC_INIT;
        spec_q <= tx_start.desc.spec;
        ctx_q <= tx_start.desc.ctx;
        wire_sel_q <= start_sel;
      end

      if (state_q == TX_DATA && !kill) begin
        carry_q <= tx_beat.data[63:32];
        crc_q   <= crc_next;
        if (last_data) begin
          tail_q <= (end_lane == 4'd8) ? 3'd4 : 3'(end_lane - 4'd4);
        end
      end

      // Loaded in every last data cycle, and unused after a kill
      if (state_q == TX_DATA && last_data) begin
        fcs_q <= fcs_now;
      end

      if (kill) begin
        tail_q <= 3'd4;
      end
    end
  end

  assign xgmii_txd = error_q ? {LANES{XGMII_ERROR}} : txd_q | fcs_txd_q;
  assign xgmii_txc = error_q ? '1 : txc_q;

  // ===========================================================================
  // Outcome and statistics
  // ===========================================================================

  logic      commit_done;
  logic      cancel_done;
  tmb_stat_t stat_q;

  assign commit_done = spec_q && decision && !kill;
  assign cancel_done = tx_start_valid && cancel;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spec_done_valid <= 1'b0;
      spec_done       <= '0;
      stat_q          <= '0;
    end else begin
      spec_done_valid <= commit_done || kill || cancel_done;
      if (cancel_done) begin
        spec_done.ctx <= tx_start.desc.ctx;
      end else begin
        spec_done.ctx <= ctx_q;
      end
      spec_done.committed <= commit_done;
      spec_done.silent <= silent && !abort_hit;

      stat_q <= '0;
      stat_q[ST_TX_FRAMES] <= decision && !kill;
      stat_q[ST_TX_SPEC_FRAMES] <= start && tx_start.desc.spec;
      stat_q[ST_TX_PAUSE] <= start && tx_start.desc.no_pause;
      stat_q[ST_TX_ABORTED] <= kill;
    end
  end

  assign stat_out = stat_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic outcome_pending_q;

  // Order frame started and not yet reported
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outcome_pending_q <= 1'b0;
    end else if (tx_start_valid && tx_start.desc.spec) begin
      outcome_pending_q <= 1'b1;
    end else if (spec_done_valid) begin
      outcome_pending_q <= 1'b0;
    end
  end

  a_done_per_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_start_valid && tx_start.desc.spec |-> !outcome_pending_q || spec_done_valid)
  else $error("tmb_mac_tx: order frame started before the previous one was reported");

  a_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) spec_done_valid |-> outcome_pending_q)
  else $error("tmb_mac_tx: spec_done without an order frame");

  // start_ok is low in the first cycle after reset, and follows the count
  // from then on
  logic run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) run_q <= 1'b0;
    else run_q <= 1'b1;
  end

  a_start_ok_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_q |-> start_ok == (gap_q <= GAP_W'(unsigned'(1))))
  else $error("tmb_mac_tx: start_ok differs from the gap count");

  a_lanes_decoded :
  assert property (@(posedge clk) disable iff (!rst_n) lanes_q == lanes_of(
      state_q, rem_q, lane4_q, first_q
  ))
  else $error("tmb_mac_tx: lane controls differ from the frame registers");

  a_start_gap :
  assert property (@(posedge clk) disable iff (!rst_n) tx_start_valid |-> gap_q == '0)
  else $error("tmb_mac_tx: start before the end of the gap");

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) tx_start_valid |-> state_q == TX_IDLE)
  else $error("tmb_mac_tx: start while a frame is on the wire");

  a_start_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_start_valid |-> tx_start.wire_len >= FLEN_W'(unsigned'(MIN_FRAME - 4)))
  else $error("tmb_mac_tx: frame shorter than 60 bytes");

  a_beat_present :
  assert property (@(posedge clk) disable iff (!rst_n) consume |-> tx_valid)
  else $error("tmb_mac_tx: data beat missing");

  a_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid |-> consume)
  else $error("tmb_mac_tx: unexpected data beat");

  a_beat_last :
  assert property (@(posedge clk) disable iff (!rst_n) consume && tx_valid |-> tx_beat.last == last_in)
  else $error("tmb_mac_tx: last beat does not match wire_len");

  a_beat_keep :
  assert property (@(posedge clk) disable iff (!rst_n)
      consume && tx_valid && !tx_beat.last |-> tx_beat.keep == 8'hFF)
  else $error("tmb_mac_tx: partial beat before the last");

  a_beat_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      consume && tx_valid |-> tx_beat.first == first_q)
  else $error("tmb_mac_tx: first flag out of place");

  a_beat_context :
  assert property (@(posedge clk) disable iff (!rst_n)
      consume && tx_valid |-> tx_beat.spec == spec_q && (!spec_q || tx_beat.ctx == ctx_q))
  else $error("tmb_mac_tx: beat of another frame");

  a_beat_patched :
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid |-> tx_beat.patch_en == '0)
  else $error("tmb_mac_tx: unapplied checksum patch");

  a_done_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(cancel_done && (commit_done || kill)))
  else $error("tmb_mac_tx: two outcomes in one cycle");
`endif

endmodule
