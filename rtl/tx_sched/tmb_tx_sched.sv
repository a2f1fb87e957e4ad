// =============================================================================
// tmb_tx_sched.sv : strict-priority transmit scheduler with token buckets
// =============================================================================

module tmb_tx_sched
  import tmb_pkg::*;
#(
    parameter tmb_cfg_t CFG     = TMB_CFG,
    parameter type      desc_t  = tmb_txd_t,
    parameter type      beat_t  = tmb_txb_t,
    parameter type      start_t = tmb_tx_start_t,
    parameter type      abort_t = tmb_spec_abort_t
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  tmb_glb_cfg_t                glb_cfg,
    input  logic         [         7:0] pause_prio,
    input  logic                        macctl_valid,
    output logic                        macctl_ready,
    input  desc_t                       macctl_desc,
    input  beat_t                       macctl_beat,
    input  logic                        spec_valid,
    output logic                        spec_ready,
    input  desc_t                       spec_desc,
    input  beat_t                       spec_beat,
    input  logic                        retx_valid,
    output logic                        retx_ready,
    input  desc_t                       retx_desc,
    input  beat_t                       retx_beat,
    input  logic                        ctrl_valid,
    output logic                        ctrl_ready,
    input  desc_t                       ctrl_desc,
    input  beat_t                       ctrl_beat,
    input  logic                        arp_valid,
    output logic                        arp_ready,
    input  desc_t                       arp_desc,
    input  beat_t                       arp_beat,
    input  logic                        host_valid,
    output logic                        host_ready,
    input  desc_t                       host_desc,
    input  beat_t                       host_beat,
    input  abort_t                      spec_abort,
    input  logic                        mac_start_ok,
    input  logic         [CONTEXTS-1:0] mac_decide,
    input  logic         [CONTEXTS-1:0] spec_commit,
    output logic                        tx_start_valid,
    output start_t                      tx_start,
    output logic                        out_valid,
    output beat_t                       out_beat,
    output desc_t                       out_desc,
    output tmb_stat_t                   stat_out
);

  // ===========================================================================
  // Sources
  // ===========================================================================

  localparam int SOURCES = 6;
  localparam int BUCKETS = 3;
  localparam int TAG_BYTES = 4;

  typedef enum logic [2:0] {
    SRC_MACCTL = 3'd0,
    SRC_SPEC   = 3'd1,
    SRC_RETX   = 3'd2,
    SRC_CTRL   = 3'd3,
    SRC_ARP    = 3'd4,
    SRC_HOST   = 3'd5
  } src_e;

  typedef enum logic [1:0] {
    BKT_RETX = 2'd0,
    BKT_CTRL = 2'd1,
    BKT_HOST = 2'd2
  } bucket_e;

  logic  [SOURCES-1:0] src_valid;
  logic  [SOURCES-1:0] src_ready;
  desc_t [SOURCES-1:0] src_desc;
  beat_t [SOURCES-1:0] src_beat;

  assign src_valid[SRC_MACCTL] = macctl_valid;
  assign src_valid[SRC_SPEC]   = spec_valid;
  assign src_valid[SRC_RETX]   = retx_valid;
  assign src_valid[SRC_CTRL]   = ctrl_valid;
  assign src_valid[SRC_ARP]    = arp_valid;
  assign src_valid[SRC_HOST]   = host_valid;

  assign src_desc[SRC_MACCTL] = macctl_desc;
  assign src_desc[SRC_SPEC]   = spec_desc;
  assign src_desc[SRC_RETX]   = retx_desc;
  assign src_desc[SRC_CTRL]   = ctrl_desc;
  assign src_desc[SRC_ARP]    = arp_desc;
  assign src_desc[SRC_HOST]   = host_desc;

  assign src_beat[SRC_MACCTL] = macctl_beat;
  assign src_beat[SRC_SPEC]   = spec_beat;
  assign src_beat[SRC_RETX]   = retx_beat;
  assign src_beat[SRC_CTRL]   = ctrl_beat;
  assign src_beat[SRC_ARP]    = arp_beat;
  assign src_beat[SRC_HOST]   = host_beat;

  assign macctl_ready = src_ready[SRC_MACCTL];
  assign spec_ready   = src_ready[SRC_SPEC];
  assign retx_ready   = src_ready[SRC_RETX];
  assign ctrl_ready   = src_ready[SRC_CTRL];
  assign arp_ready    = src_ready[SRC_ARP];
  assign host_ready   = src_ready[SRC_HOST];

  // ===========================================================================
  // Eligibility
  // ===========================================================================

  logic [SOURCES-1:0] paused;
  logic [BUCKETS-1:0] bucket_ok;
  logic [SOURCES-1:0] request;

  // Pause of the priority each head frame carries
  always_comb begin
    paused = '0;
    for (int src = int'(SRC_SPEC); src < SOURCES; src++) begin
      paused[src] = !src_desc[src].no_pause && pause_prio[src_desc[src].prio.pcp];
    end
  end

  // A bucket charged in this cycle shows its new tokens only in the next, so
  // its classes are not picked from it. The charge follows a grant, while
  // the port is busy, so this costs no cycle.
  logic [BUCKETS-1:0] charge;
  logic [BUCKETS-1:0] bucket_free;

  assign bucket_free = bucket_ok & ~charge;

  assign request[SRC_MACCTL] = src_valid[SRC_MACCTL] && !paused[SRC_MACCTL];
  assign request[SRC_SPEC]   = src_valid[SRC_SPEC] && !paused[SRC_SPEC];
  assign request[SRC_RETX]   = src_valid[SRC_RETX] && !paused[SRC_RETX] && bucket_free[BKT_RETX];
  assign request[SRC_CTRL]   = src_valid[SRC_CTRL] && !paused[SRC_CTRL] && bucket_free[BKT_CTRL];
  assign request[SRC_ARP]    = src_valid[SRC_ARP] && !paused[SRC_ARP] && bucket_free[BKT_CTRL];
  assign request[SRC_HOST]   = src_valid[SRC_HOST] && !paused[SRC_HOST] && bucket_free[BKT_HOST];

  // ===========================================================================
  // Arbitration
  // ===========================================================================

  // Every ready leaves a flop. The source served next on an idle port is
  // picked one cycle ahead from the offers, pause state and start_ok of the
  // cycle before, and its ready is raised from pick_q. With nothing else
  // waiting the order source is picked, so an order frame offered on an idle
  // port is still taken in the cycle it appears. A frame offered in the pick
  // cycle waits one cycle, and a pause that starts in the pick cycle does not
  // hold back the frame picked then.
  logic               busy_q;
  logic               busy_d;
  src_e               current_q;
  logic [CONTEXTS-1:0] current_sel_q;
  logic               arp_turn_q;
  logic [SOURCES-1:0] serve_q;
  logic [SOURCES-1:0] pick_q;
  logic [SOURCES-1:0] pick_d;
  logic [SOURCES-1:0] candidate;
  logic               can_pick;
  logic               spec_known;
  logic               grant;
  src_e               winner;

  // Offers of the sources not being served this cycle. An order offer may
  // change after an abort, so it counts only when no abort is seen.
  logic spec_aborting;

  assign spec_aborting = |spec_abort.select;
  assign candidate     = request & ~src_ready;
  assign spec_known    = candidate[SRC_SPEC] && !spec_aborting;

  // tmb_mac raises start_ok when a grant in the next cycle keeps the gap,
  // unless this cycle starts a frame or ends the order frame on the wire by
  // an abort or by silence in its decision cycle.
  logic silent_end;

  assign silent_end = |(mac_decide & ~spec_commit);
  assign can_pick   = !busy_d && !grant && !tx_start_valid && mac_start_ok && !spec_aborting &&
                      !silent_end;

  // ARP and control segments take turns inside the CTRL class
  always_comb begin
    pick_d = '0;
    if (can_pick) begin
      if (candidate[SRC_MACCTL]) begin
        pick_d[SRC_MACCTL] = 1'b1;
      end else if (spec_known) begin
        pick_d[SRC_SPEC] = 1'b1;
      end else if (candidate[SRC_RETX]) begin
        pick_d[SRC_RETX] = 1'b1;
      end else if (candidate[SRC_CTRL] && !(candidate[SRC_ARP] && arp_turn_q)) begin
        pick_d[SRC_CTRL] = 1'b1;
      end else if (candidate[SRC_ARP]) begin
        pick_d[SRC_ARP] = 1'b1;
      end else if (candidate[SRC_HOST]) begin
        pick_d[SRC_HOST] = 1'b1;
      end else if (!src_valid[SRC_SPEC]) begin
        // tmb_spec_tx offers a frame only when its class was not paused in
        // the cycle before, so a pause of another class holds nothing here
        pick_d[SRC_SPEC] = 1'b1;
      end
    end
  end

  always_comb begin
    winner = SRC_MACCTL;
    for (int src = 0; src < SOURCES; src++) begin
      if (pick_q[src]) winner = src_e'(src);
    end
  end

  // Both registers are reset to 0, so no ready is raised in reset or in the
  // first cycle after it
  assign grant     = |(pick_q & src_valid);
  assign src_ready = serve_q | pick_q;

  // ===========================================================================
  // Beat path
  // ===========================================================================

  logic  [SOURCES-1:0][FLEN_W-1:0] src_wire_len;
  beat_t                           beat_in;
  desc_t                           desc_in;
  logic  [ FLEN_W-1:0]             wire_len;
  logic                            transfer;
  logic                            beat_aborted;
  logic                            stream_aborted;

  // Tagged length of every source, ahead of the grant. The checksum patch
  // lanes of an order beat pass unchanged to tmb_tag, which writes the patch.
  always_comb begin
    for (int src = 0; src < SOURCES; src++) begin
      unique case (src_desc[src].tag_mode)
        TAG_CTAG: src_wire_len[src] = src_desc[src].len + FLEN_W'(TAG_BYTES);
        TAG_STAG: src_wire_len[src] = src_desc[src].len + FLEN_W'(2 * TAG_BYTES);
        TAG_NONE: src_wire_len[src] = src_desc[src].len;
        default:  src_wire_len[src] = src_desc[src].len;
      endcase
    end
  end

  // The one-hot ready selects the beat, so no encoded select sits on the path
  always_comb begin
    beat_in  = '0;
    desc_in  = '0;
    wire_len = '0;
    for (int src = 0; src < SOURCES; src++) begin
      if (src_ready[src]) begin
        beat_in  = beat_in | src_beat[src];
        desc_in  = desc_in | src_desc[src];
        wire_len = wire_len | src_wire_len[src];
      end
    end
  end

  assign transfer = |(src_valid & src_ready);

  // Abort and last flags per source, so the grant meets them in one AND-OR.
  // The abort is one-hot by context and meets the decoded context of the
  // beat, or the one-hot context register of the streamed frame.
  logic [SOURCES-1:0] src_aborted;
  logic [SOURCES-1:0] src_last;
  logic               beat_last;

  always_comb begin
    for (int src = 0; src < SOURCES; src++) begin
      src_aborted[src] = src_beat[src].spec &&
                         |(spec_abort.select & (CONTEXTS'(1'b1) << src_beat[src].ctx));
      src_last[src] = src_beat[src].last;
    end
  end

  assign beat_aborted = |(src_ready & src_aborted);
  assign beat_last = |(src_ready & src_last);
  assign stream_aborted = busy_q && (current_q == SRC_SPEC) && |(spec_abort.select & current_sel_q);

  // Frame in progress after this cycle
  always_comb begin
    busy_d = busy_q;
    if (grant) begin
      busy_d = !beat_last && !beat_aborted;
    end else if (busy_q && ((transfer && beat_last) || stream_aborted)) begin
      busy_d = 1'b0;
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic    charge_valid_q;
  bucket_e charge_bucket_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q          <= 1'b0;
      serve_q         <= '0;
      pick_q          <= '0;
      current_q       <= SRC_MACCTL;
      current_sel_q   <= '0;
      arp_turn_q      <= 1'b0;
      out_valid       <= 1'b0;
      out_beat        <= '0;
      out_desc        <= '0;
      tx_start_valid  <= 1'b0;
      tx_start        <= '0;
      charge_valid_q  <= 1'b0;
      charge_bucket_q <= BKT_RETX;
    end else begin
      busy_q         <= busy_d;
      pick_q         <= pick_d;
      out_valid      <= transfer && !beat_aborted;
      tx_start_valid <= grant;
      charge_valid_q <= 1'b0;

      if (transfer) out_beat <= beat_in;

      // Grant
      if (grant) begin
        current_q         <= winner;
        current_sel_q     <= CONTEXTS'(1'b1) << beat_in.ctx;
        out_desc          <= desc_in;
        tx_start.desc     <= desc_in;
        tx_start.wire_len <= wire_len;
        charge_valid_q    <= (winner != SRC_MACCTL) && (winner != SRC_SPEC);
        if (winner == SRC_CTRL) arp_turn_q <= 1'b1;
        if (winner == SRC_ARP) arp_turn_q <= 1'b0;
        if (winner == SRC_RETX) begin
          charge_bucket_q <= BKT_RETX;
        end else if (winner == SRC_HOST) begin
          charge_bucket_q <= BKT_HOST;
        end else begin
          charge_bucket_q <= BKT_CTRL;
        end
      end

      // Source streaming after this cycle
      if (!busy_d) begin
        serve_q <= '0;
      end else if (grant) begin
        serve_q <= pick_q;
      end
    end
  end

  // ===========================================================================
  // Token buckets
  // ===========================================================================

  tmb_bucket_t [BUCKETS-1:0] bucket_cfg;

  assign bucket_cfg[BKT_RETX] = glb_cfg.retx_bucket;
  assign bucket_cfg[BKT_CTRL] = glb_cfg.ctrl_bucket;
  assign bucket_cfg[BKT_HOST] = glb_cfg.host_bucket;

  for (genvar bkt = 0; bkt < BUCKETS; bkt++) begin : g_bucket
    assign charge[bkt] = charge_valid_q && (charge_bucket_q == bucket_e'(bkt));

    tmb_tx_bucket u_bucket (
        .clk         (clk),
        .rst_n       (rst_n),
        .cfg         (bucket_cfg[bkt]),
        .charge_valid(charge[bkt]),
        .charge_len  (tx_start.wire_len),
        .ok          (bucket_ok[bkt])
    );
  end

  assign stat_out = '0;

  // Bucket fields only
  logic unused_cfg;
  assign unused_cfg = ^glb_cfg;

  if (CFG.contexts != unsigned'(CONTEXTS)) begin : g_contexts_check
    $error("tmb_tx_sched: CFG.contexts must equal CONTEXTS");
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [FLEN_W-1:0] beats_q;
  logic [FLEN_W-1:0] frame_len;

  assign frame_len = busy_q ? out_desc.len : desc_in.len;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_q <= '0;
    end else if (transfer && !beat_in.last && !beat_aborted) begin
      beats_q <= beats_q + 1'b1;
    end else if (transfer || stream_aborted) begin
      beats_q <= '0;
    end
  end

  for (genvar src = 0; src < SOURCES; src++) begin : g_source_checks
    // An order frame whose context is aborted may withdraw
    a_hold_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
        src_valid[src] && !src_ready[src] |=> src_valid[src] ||
        (src == SRC_SPEC && $past(
        spec_aborting
    )))
    else $error("tmb_tx_sched: source %0d dropped valid without ready", src);

    a_hold_data :
    assert property (@(posedge clk) disable iff (!rst_n)
        src_valid[src] && !src_ready[src] |=> !src_valid[src] ||
        ($stable(
        src_desc[src]
    ) && $stable(
        src_beat[src]
    )) || (src == SRC_SPEC && $past(
        spec_aborting
    )))
    else $error("tmb_tx_sched: source %0d changed its offer without ready", src);
  end

  a_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n) busy_q |-> src_valid[current_q])
  else $error("tmb_tx_sched: source left a gap inside a frame");

  a_first_on_grant :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> beat_in.first)
  else $error("tmb_tx_sched: frame offered without its first beat");

  a_no_first_inside :
  assert property (@(posedge clk) disable iff (!rst_n) busy_q && transfer |-> !beat_in.first)
  else $error("tmb_tx_sched: first beat inside a frame");

  a_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      transfer && beat_in.last |-> ((beats_q + 1'b1) << 3) >= frame_len && (beats_q << 3) < frame_len)
  else $error("tmb_tx_sched: beat count does not match desc.len");

  a_single_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(src_ready))
  else $error("tmb_tx_sched: two sources ready in one cycle");

  a_ready_from_flops :
  assert property (@(posedge clk) disable iff (!rst_n) src_ready == (busy_q ? serve_q : pick_q))
  else $error("tmb_tx_sched: ready of a source that is neither served nor picked");

  a_serve_current :
  assert property (@(posedge clk) disable iff (!rst_n) busy_q |-> serve_q == (SOURCES'(unsigned'(1)) << current_q))
  else $error("tmb_tx_sched: served source differs from the current frame");

  a_pick_idle :
  assert property (@(posedge clk) disable iff (!rst_n) pick_q != '0 |-> !busy_q && !tx_start_valid)
  else $error("tmb_tx_sched: source picked while the port is not idle");

  a_min_length :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> desc_in.len >= FLEN_W'(unsigned'(MIN_FRAME - 4)))
  else $error("tmb_tx_sched: frame shorter than 60 bytes");

`endif

endmodule
