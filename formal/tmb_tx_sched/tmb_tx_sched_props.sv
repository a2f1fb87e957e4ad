// =============================================================================
// tmb_tx_sched_props.sv : frame exclusion and order grant of tmb_tx_sched
// =============================================================================

module tmb_tx_sched_props
  import tmb_pkg::*;
#(
    parameter int FRAME_BEATS = 4
) (
    input logic                           clk,
    // Assertions use rst_n in disable iff.
    // verilator lint_off SYNCASYNCNET
    input logic                           rst_n,
    // verilator lint_on SYNCASYNCNET
    input tmb_glb_cfg_t                   glb_cfg,
    input logic            [         7:0] pause_prio,
    input logic            [         5:0] src_valid,
    input tmb_txd_t        [         5:0] src_desc,
    input tmb_txb_t        [         5:0] src_beat,
    input tmb_spec_abort_t                spec_abort,
    input logic                           mac_start_ok,
    input logic            [CONTEXTS-1:0] mac_decide,
    input logic            [CONTEXTS-1:0] spec_commit
);

  localparam int SOURCES = 6;
  localparam int SRC_W = 3;
  localparam int SRC_MACCTL = 0;
  localparam int SRC_SPEC = 1;
  localparam int BEAT_CNT_W = $clog2(FRAME_BEATS + 1);
  localparam int WAIT_W = BEAT_CNT_W + 1;

  logic          [SOURCES-1:0] src_ready;
  // Start notice and statistics are not part of these properties.
  // verilator lint_off UNUSEDSIGNAL
  logic                        tx_start_valid;
  tmb_tx_start_t               tx_start;
  tmb_txd_t                    out_desc;
  tmb_stat_t                   stat_out;
  // verilator lint_on UNUSEDSIGNAL
  logic                        out_valid;
  tmb_txb_t                    out_beat;

  tmb_tx_sched u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .glb_cfg         (glb_cfg),
      .pause_prio      (pause_prio),
      .macctl_valid    (src_valid[0]),
      .macctl_ready    (src_ready[0]),
      .macctl_desc     (src_desc[0]),
      .macctl_beat     (src_beat[0]),
      .spec_valid      (src_valid[1]),
      .spec_ready      (src_ready[1]),
      .spec_desc       (src_desc[1]),
      .spec_beat       (src_beat[1]),
      .retx_valid      (src_valid[2]),
      .retx_ready      (src_ready[2]),
      .retx_desc       (src_desc[2]),
      .retx_beat       (src_beat[2]),
      .ctrl_valid      (src_valid[3]),
      .ctrl_ready      (src_ready[3]),
      .ctrl_desc       (src_desc[3]),
      .ctrl_beat       (src_beat[3]),
      .arp_valid       (src_valid[4]),
      .arp_ready       (src_ready[4]),
      .arp_desc        (src_desc[4]),
      .arp_beat        (src_beat[4]),
      .host_valid      (src_valid[5]),
      .host_ready      (src_ready[5]),
      .host_desc       (src_desc[5]),
      .host_beat       (src_beat[5]),
      .spec_abort      (spec_abort),
      .mac_start_ok    (mac_start_ok),
      .mac_decide      (mac_decide),
      .spec_commit     (spec_commit),
      .tx_start_valid  (tx_start_valid),
      .tx_start        (tx_start),
      .out_valid       (out_valid),
      .out_beat        (out_beat),
      .out_desc        (out_desc),
      .stat_out        (stat_out)
  );

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  logic     [SOURCES-1:0] taken;
  logic     [SOURCES-1:0] dropped;
  logic                   any_taken;
  logic     [  SRC_W-1:0] taken_src;
  tmb_txb_t               taken_beat;
  tmb_txb_t               expect_beat;

  // A beat of an aborted context is taken but never reaches the output
  always_comb begin
    any_taken = 1'b0;
    taken_src = '0;
    for (int src = 0; src < SOURCES; src++) begin
      taken[src] = src_valid[src] && src_ready[src];
      dropped[src] = src_beat[src].spec && spec_abort.select[src_beat[src].ctx];
      if (taken[src]) begin
        any_taken = 1'b1;
        taken_src = SRC_W'(src);
      end
    end
    taken_beat = src_beat[taken_src];
  end

  // The beat leaves as taken, checksum patch lanes included
  assign expect_beat = taken_beat;

  // ===========================================================================
  // Open frame
  // ===========================================================================

  // A frame is open from its first taken beat until its last beat is taken,
  // or until an abort names the context of an open order frame.
  logic                      open_q;
  logic     [     SRC_W-1:0] owner_q;
  logic     [     CTX_W-1:0] owner_ctx_q;
  logic     [BEAT_CNT_W-1:0] beats_q;
  logic                      owner_aborted;
  logic                      out_expected_q;
  tmb_txb_t                  out_beat_q;
  logic                      frame_start;
  logic                      started_q;
  logic                      started2_q;
  logic                      allowed_q;
  logic                      start_allowed;

  assign owner_aborted = open_q && (owner_q == SRC_W'(SRC_SPEC)) && spec_abort.select[owner_ctx_q];
  assign frame_start = any_taken && !open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q         <= 1'b0;
      owner_q        <= '0;
      owner_ctx_q    <= '0;
      beats_q        <= '0;
      out_expected_q <= 1'b0;
      out_beat_q     <= '0;
      started_q      <= 1'b0;
      started2_q     <= 1'b0;
      allowed_q      <= 1'b1;
    end else begin
      started2_q     <= started_q;
      allowed_q      <= start_allowed;
      out_expected_q <= any_taken && !dropped[taken_src];
      started_q      <= frame_start;
      if (any_taken) out_beat_q <= expect_beat;

      if (!open_q) begin
        if (any_taken && !taken_beat.last && !dropped[taken_src]) begin
          open_q      <= 1'b1;
          owner_q     <= taken_src;
          owner_ctx_q <= taken_beat.ctx;
          beats_q     <= BEAT_CNT_W'(1);
        end
      end else if ((any_taken && taken_beat.last) || owner_aborted) begin
        open_q  <= 1'b0;
        beats_q <= '0;
      end else if (any_taken) begin
        beats_q <= beats_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Order grant
  // ===========================================================================

  // The scheduler picks the source of an idle port one cycle ahead. The
  // order source is eligible when, in the cycle before, it was offered and
  // not being taken, its priority was not paused, no MAC control frame was
  // offered, no abort came and tmb_mac allowed a start (start_ok high and no
  // silent end of the frame on the wire), and it is still offered.
  logic                             spec_paused;
  logic                             pick_cond;
  logic                             pick_cond_q;
  logic                             spec_eligible;
  logic                             spec_waiting;
  logic [    WAIT_W-1:0]            wait_q;

  // The pause test reads the priority the offered frame carries
  assign spec_paused = !src_desc[SRC_SPEC].no_pause && pause_prio[src_desc[SRC_SPEC].prio.pcp];
  assign start_allowed = mac_start_ok && (spec_abort.select == '0) && ((mac_decide & ~spec_commit) == '0);
  assign pick_cond = src_valid[SRC_SPEC] && !src_ready[SRC_SPEC] && !spec_paused &&
      start_allowed && !src_valid[SRC_MACCTL];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pick_cond_q <= 1'b0;
    else pick_cond_q <= pick_cond;
  end

  assign spec_eligible = pick_cond_q && src_valid[SRC_SPEC] && !(open_q && owner_q == SRC_W'(SRC_SPEC));
  assign spec_waiting = spec_eligible && !src_ready[SRC_SPEC];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (spec_waiting) begin
      if (wait_q != '1) wait_q <= wait_q + 1'b1;
    end else begin
      wait_q <= '0;
    end
  end

  // ===========================================================================
  // Source rules
  // ===========================================================================

  // The owner keeps its valid asserted inside a frame and ends every frame
  // within FRAME_BEATS beats. An aborted order frame may stop at once.
  logic rule_no_gap;
  logic rule_length;

  assign rule_no_gap = !open_q || owner_aborted || src_valid[owner_q];
  assign rule_length = !open_q || owner_aborted || (beats_q < BEAT_CNT_W'(FRAME_BEATS - 1)) ||
      src_beat[owner_q].last;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // At most one source is taken per cycle. Inside an open frame only the
  // owner is taken. A frame starts only with mac_start_ok high and never in
  // the cycle after another frame started, because tmb_mac loads its gap
  // counter only when the start notice arrives. Every output beat is the
  // beat taken in the cycle before, and no other beat reaches the
  // output. An eligible order frame waits at most FRAME_BEATS - 1 cycles, the
  // rest of the frame in progress, or one cycle after a frame that ended in
  // its grant cycle. The frame counter of the property module follows the
  // scheduler's state.
  logic busy;

  assign busy = u_dut.busy_q;

`ifdef FORMAL
  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_n);
    if (rst_n) begin
      assume (rule_no_gap);
      assume (rule_length);
      assert ((taken & (taken - 1'b1)) == '0);
      if (open_q && any_taken) assert (taken_src == owner_q);
      assert (out_valid == out_expected_q);
      if (out_valid) assert (out_beat == out_beat_q);
      if (spec_waiting) assert (wait_q < WAIT_W'(FRAME_BEATS - 1));
      if (frame_start) assert (allowed_q && !started_q);
      assert (busy == open_q);
      if (open_q) assert (u_dut.current_q == owner_q);
      if (open_q && owner_q == SRC_W'(SRC_SPEC)) assert (u_dut.current_sel_q == (CONTEXTS'(1'b1) << owner_ctx_q));
      if (open_q) assert (beats_q != '0 && beats_q < BEAT_CNT_W'(FRAME_BEATS));
      if (spec_waiting && open_q) assert (wait_q < WAIT_W'(beats_q));
      if (spec_waiting && !open_q) assert ((started_q || started2_q) && wait_q < WAIT_W'(2));
    end
  end
`else
  m_no_gap :
  assume property (@(posedge clk) disable iff (!rst_n) rule_no_gap);

  m_length :
  assume property (@(posedge clk) disable iff (!rst_n) rule_length);

  a_one_taken :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(taken));

  a_owner_only :
  assert property (@(posedge clk) disable iff (!rst_n) open_q && any_taken |-> taken_src == owner_q);

  a_output_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == out_expected_q);

  a_output_beat :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_beat == out_beat_q);

  a_order_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      spec_waiting |-> wait_q < WAIT_W'(FRAME_BEATS - 1));

  a_start_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) frame_start |-> allowed_q && !started_q);

  a_busy_follows :
  assert property (@(posedge clk) disable iff (!rst_n) busy == open_q);

  c_order_waits :
  cover property (@(posedge clk) disable iff (!rst_n) spec_waiting && wait_q == WAIT_W'(FRAME_BEATS - 2));

  c_order_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) owner_aborted);
`endif

endmodule
