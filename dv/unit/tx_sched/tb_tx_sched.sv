// =============================================================================
// tb_tx_sched.sv : unit testbench of tmb_tx_sched
// =============================================================================

module tb_tx_sched;
  import tmb_pkg::*;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  localparam int SOURCES = 6;
  localparam int S_MACCTL = 0;
  localparam int S_SPEC = 1;
  localparam int S_RETX = 2;
  localparam int S_CTRL = 3;
  localparam int S_ARP = 4;
  localparam int S_HOST = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cyc = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cyc <= cyc + 1;

  tmb_glb_cfg_t                   glb_cfg;
  logic            [         7:0] pause_prio;
  logic                           valid            [SOURCES];
  logic                           ready            [SOURCES];
  tmb_txd_t                       desc             [SOURCES];
  tmb_txb_t                       beat             [SOURCES];
  logic                           spec_abort_valid;
  tmb_spec_abort_t                spec_abort;
  logic [CTX_W-1:0] spec_abort_ctx;

  // The model names one context, the port takes one bit per context
  assign spec_abort.select = spec_abort_valid ? CONTEXTS'(1'b1) << spec_abort_ctx : '0;
  logic                           mac_start_ok;
  logic            [CONTEXTS-1:0] mac_decide;
  logic            [CONTEXTS-1:0] spec_commit;
  logic                           tx_start_valid;
  tmb_tx_start_t                  tx_start;
  logic                           out_valid;
  tmb_txb_t                       out_beat;
  tmb_txd_t                       out_desc;
  tmb_stat_t                      stat_out;

  tmb_tx_sched dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .glb_cfg         (glb_cfg),
      .pause_prio      (pause_prio),
      .macctl_valid    (valid[S_MACCTL]),
      .macctl_ready    (ready[S_MACCTL]),
      .macctl_desc     (desc[S_MACCTL]),
      .macctl_beat     (beat[S_MACCTL]),
      .spec_valid      (valid[S_SPEC]),
      .spec_ready      (ready[S_SPEC]),
      .spec_desc       (desc[S_SPEC]),
      .spec_beat       (beat[S_SPEC]),
      .retx_valid      (valid[S_RETX]),
      .retx_ready      (ready[S_RETX]),
      .retx_desc       (desc[S_RETX]),
      .retx_beat       (beat[S_RETX]),
      .ctrl_valid      (valid[S_CTRL]),
      .ctrl_ready      (ready[S_CTRL]),
      .ctrl_desc       (desc[S_CTRL]),
      .ctrl_beat       (beat[S_CTRL]),
      .arp_valid       (valid[S_ARP]),
      .arp_ready       (ready[S_ARP]),
      .arp_desc        (desc[S_ARP]),
      .arp_beat        (beat[S_ARP]),
      .host_valid      (valid[S_HOST]),
      .host_ready      (ready[S_HOST]),
      .host_desc       (desc[S_HOST]),
      .host_beat       (beat[S_HOST]),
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

  int errors = 0;

  task automatic fail(string msg);
    $display("ERROR @%0d: %s", cyc, msg);
    errors++;
    if (errors > 20) $fatal(1, "tb_tx_sched: too many errors");
  endtask

  // ===========================================================================
  // Sources
  // ===========================================================================

  typedef struct {
    int       id;
    int       len;
    tmb_txd_t desc;
    bit       patch;
    int       abort_beat;  // beat index in whose cycle the abort comes, -1 none
  } frame_t;

  frame_t src_q        [SOURCES] [$];
  bit     src_on       [SOURCES];
  int     src_k        [SOURCES];
  int     src_wait     [SOURCES];
  int     src_gap_max  [SOURCES];
  int     grants       [SOURCES];
  longint granted_bytes[SOURCES];
  int     next_id = 1;

  function automatic tmb_txb_t make_beat(frame_t f, int k);
    tmb_txb_t b;
    logic [31:0] h;
    b = '0;
    for (int lane = 0; lane < 8; lane++) begin
      if (8 * k + lane < f.len) begin
        h = 32'(f.id) * 32'h9E37_79B9 + 32'(8 * k + lane) * 32'h85EB_CA6B;
        b.data[8*lane+:8] = h[7:0] ^ h[15:8];
        b.keep[lane] = 1'b1;
      end
    end
    b.first = (k == 0);
    b.last  = (k == (f.len + 7) / 8 - 1);
    b.spec  = f.desc.spec;
    b.ctx   = f.desc.ctx;
    if (f.patch) begin
      h = 32'(f.id) * 32'hC2B2_AE35 + 32'(k) * 32'h27D4_EB2F;
      b.patch_en = h[3:0];
    end
    return b;
  endfunction

  always @(negedge clk) begin
    for (int s = 0; s < SOURCES; s++) begin
      if (!rst_n) begin
        src_on[s] = 0;
      end else if (!src_on[s] && src_q[s].size() != 0 && src_wait[s] <= 0) begin
        src_on[s] = 1;
        src_k[s]  = 0;
      end
      src_wait[s]--;
      valid[s] = src_on[s];
      desc[s]  = src_on[s] ? src_q[s][0].desc : '0;
      beat[s]  = src_on[s] ? make_beat(src_q[s][0], src_k[s]) : '0;
    end
  end

  // ===========================================================================
  // Aborts
  // ===========================================================================

  // The abort comes in the cycle the planned beat is offered or transfers
  always_comb begin
    spec_abort_valid = 1'b0;
    spec_abort_ctx = '0;
    if (src_on[S_SPEC] && src_q[S_SPEC][0].abort_beat >= 0 && src_k[S_SPEC] == src_q[S_SPEC][0].abort_beat &&
        (src_k[S_SPEC] != 0 || ready[S_SPEC])) begin
      spec_abort_valid = 1'b1;
      spec_abort_ctx   = src_q[S_SPEC][0].desc.ctx;
    end
  end

  // ===========================================================================
  // MAC model
  // ===========================================================================

  int mac_mode = 0;
  int mac_count = 0;

  // Mode 1 holds the gap the MAC keeps after a frame of wire_len bytes. As in
  // tmb_mac, start_ok is raised in the last cycle of the count, one cycle
  // before a grant may come.
  assign mac_start_ok = rst_n && (mac_mode == 0 || mac_count <= 1);

  // A decision cycle of a random order context now and then, committed or
  // not, stands for the frame on the wire
  always @(negedge clk) begin
    mac_decide <= ($urandom_range(
        0, 15
    ) == 0) ? CONTEXTS'(1) << $urandom_range(
        0, CONTEXTS - 1
    ) : '0;
    spec_commit <= CONTEXTS'($urandom);
  end

  always @(posedge clk) begin
    if (rst_n && tx_start_valid && mac_mode != 0 && mac_count != 0)
      fail("start inside the MAC gap");
    if (mac_mode == 0) mac_count <= 0;
    else if (tx_start_valid) mac_count <= (int'(tx_start.wire_len) + 8 + 12 + 7) / 8 - 2;
    else if (mac_count > 0) mac_count <= mac_count - 1;
  end

  // ===========================================================================
  // Monitor
  // ===========================================================================

  bit       busy = 0;
  int       busy_src = 0;
  bit       arp_turn = 0;
  bit       check_winner = 1;
  bit       exp_valid = 0;
  tmb_txb_t exp_beat;
  bit       exp_start = 0;
  tmb_txd_t exp_desc;
  int       exp_wire_len = 0;
  int       bubbles = 0;
  int       aborts = 0;
  int       patched_beats = 0;
  int       pause_skips = 0;

  // A frame waits for the pause of the PCP it carries, whatever the urgency
  // table holds now
  function automatic bit paused_desc(tmb_txd_t d);
    return !d.no_pause && pause_prio[d.prio.pcp];
  endfunction

  function automatic int tag_bytes(tmb_txd_t d);
    return (d.tag_mode == TAG_CTAG) ? 4 : (d.tag_mode == TAG_STAG) ? 8 : 0;
  endfunction

  // The source served next on an idle port, picked one cycle ahead from the
  // sources that wait and are not served now. An order offer counts only
  // without an abort in the same cycle. With nothing waiting the order
  // source is picked when it offers no frame.
  function automatic int expected_pick();
    bit eligible[SOURCES];
    for (int s = 0; s < SOURCES; s++)
    eligible[s] = valid[s] && !ready[s] && (s == S_MACCTL || !paused_desc(desc[s]));
    eligible[S_SPEC] = eligible[S_SPEC] && !spec_abort_valid;
    if (eligible[S_MACCTL]) return S_MACCTL;
    if (eligible[S_SPEC]) return S_SPEC;
    if (eligible[S_RETX]) return S_RETX;
    if (eligible[S_CTRL] && eligible[S_ARP]) return arp_turn ? S_ARP : S_CTRL;
    if (eligible[S_CTRL]) return S_CTRL;
    if (eligible[S_ARP]) return S_ARP;
    if (eligible[S_HOST]) return S_HOST;
    return valid[S_SPEC] ? -1 : S_SPEC;
  endfunction

  // No source is picked in reset, so the first pick is made in the first
  // cycle after it
  int pick = -1;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy = 0;
      exp_valid = 0;
      exp_start = 0;
      pick = -1;
    end else begin
      automatic int granted = -1;
      automatic int picked = -1;
      automatic int ready_count = 0;
      automatic int next_pick = -1;
      automatic bit start_seen = tx_start_valid;

      // Output registers of the previous cycle
      if (out_valid !== exp_valid)
        fail($sformatf("out_valid %0d, expected %0d", out_valid, exp_valid));
      else if (exp_valid && out_beat !== exp_beat)
        fail("out_beat differs from the source beat");
      if (tx_start_valid !== exp_start) fail("tx_start_valid out of place");
      else if (exp_start && (tx_start.desc !== exp_desc || int'(tx_start.wire_len) != exp_wire_len)) begin
        fail("tx_start differs");
      end
      if (exp_start && out_desc !== exp_desc) fail("out_desc differs");

      for (int s = 0; s < SOURCES; s++) ready_count += int'(ready[s]);
      if (ready_count > 1) fail("two sources ready");
      if (busy && !ready[busy_src]) fail("ready dropped inside a frame");

      // Grant
      if (!busy) begin
        for (int s = 0; s < SOURCES; s++) if (ready[s]) picked = s;
        if (check_winner && picked != pick) begin
          fail($sformatf("ready raised for source %0d, expected %0d", picked, pick));
          bubbles++;
        end
        if (picked >= 0 && valid[picked]) granted = picked;
        if (granted >= 0) begin
          if (granted == S_CTRL) arp_turn = 1;
          if (granted == S_ARP) arp_turn = 0;
          grants[granted]++;
          granted_bytes[granted] += src_q[granted][0].len + tag_bytes(desc[granted]);
          busy = 1;
          busy_src = granted;
        end
        for (int s = 0; s < SOURCES; s++)
        if (valid[s] && paused_desc(desc[s]) && s != S_MACCTL) pause_skips++;
      end
      next_pick = expected_pick();

      exp_start = (granted >= 0);
      if (granted >= 0) begin
        exp_desc = desc[granted];
        exp_wire_len = src_q[granted][0].len + tag_bytes(desc[granted]);
      end

      // Beat transfer and abort squash
      exp_valid = 0;
      if (busy) begin
        automatic int s = busy_src;
        automatic bit aborted = spec_abort_valid && beat[s].spec && beat[s].ctx == spec_abort_ctx;
        if (!valid[s]) fail("source gap inside a frame");
        exp_valid = !aborted;
        exp_beat  = beat[s];
        if (beat[s].patch_en != 0) patched_beats++;
        if (aborted || beat[s].last) begin
          busy = 0;
          if (aborted) aborts++;
          void'(src_q[s].pop_front());
          src_on[s]   = 0;
          src_wait[s] = $urandom_range(0, src_gap_max[s]);
        end else begin
          src_k[s]++;
        end
      end else if (src_on[S_SPEC] && spec_abort_valid) begin
        // Aborted while waiting: the order frame is withdrawn
        void'(src_q[S_SPEC].pop_front());
        src_on[S_SPEC] = 0;
      end

      // Pick for the next cycle
      if (busy || granted >= 0 || start_seen || !mac_start_ok || spec_abort_valid ||
          (mac_decide & ~spec_commit) != 0)
        pick = -1;
      else pick = next_pick;
    end
  end

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic frame_t make_frame(int s, int len);
    frame_t f;
    f.id = next_id++;
    f.len = len;
    f.desc = '0;
    f.desc.len = FLEN_W'(len);
    f.desc.prio = tmb_urgency_t'($urandom);
    f.desc.dscp_en = 1'($urandom);
    f.desc.tag_mode = tmb_tag_mode_e'($urandom_range(0, 2));
    f.desc.vid = 12'($urandom);
    f.desc.no_pause = (s == S_MACCTL);
    f.desc.spec = (s == S_SPEC);
    f.desc.ctx = CTX_W'(f.id);
    f.patch = (s == S_SPEC);
    f.abort_beat = -1;
    return f;
  endfunction

  task automatic fill(int s, int count, int len_min, int len_max);
    for (int i = 0; i < count; i++)
      src_q[s].push_back(make_frame(s, $urandom_range(len_min, len_max)));
  endtask

  task automatic wait_empty();
    for (int s = 0; s < SOURCES; s++) wait (src_q[s].size() == 0);
    wait (!busy);
    repeat (10) @(posedge clk);
  endtask

  task automatic clear_counts();
    for (int s = 0; s < SOURCES; s++) begin
      grants[s] = 0;
      granted_bytes[s] = 0;
    end
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_priority();
    $display("test: strict priority and ARP alternation");
    clear_counts();
    @(negedge clk);
    mac_mode = 1;
    for (int s = 0; s < SOURCES; s++) begin
      src_gap_max[s] = 40 + 20 * s;
      fill(s, 40, 60, 200);
    end
    src_gap_max[S_CTRL] = 0;
    src_gap_max[S_ARP]  = 0;
    wait_empty();
    for (int s = 0; s < SOURCES; s++) begin
      $display("  source %0d: %0d grants", s, grants[s]);
      if (grants[s] != 40) fail($sformatf("source %0d granted %0d frames", s, grants[s]));
    end
  endtask

  task automatic test_back_to_back();
    int start;
    int wire_cycles;
    $display("test: back-to-back frames with the MAC gap");
    clear_counts();
    @(negedge clk);
    mac_mode = 1;
    for (int s = 0; s < SOURCES; s++) src_gap_max[s] = 0;
    fill(S_SPEC, 200, 182, 182);
    fill(S_CTRL, 100, 60, 60);
    start = cyc;
    wait_empty();
    // The monitor fails any cycle where start_ok and a waiting frame meet without a grant
    $display("  300 frames in %0d cycles", cyc - start);
  endtask

  task automatic test_pause();
    $display("test: paused classes are skipped");
    clear_counts();
    @(negedge clk);
    mac_mode = 1;
    pause_skips = 0;
    for (int s = 0; s < SOURCES; s++) src_gap_max[s] = 10;
    for (int round = 0; round < 8; round++) begin
      @(negedge clk);
      pause_prio = 8'(1 << round) | 8'(1 << ((round + 3) % 8));
      for (int s = 0; s < SOURCES; s++) fill(s, 5, 60, 120);
      repeat (300) @(negedge clk);
      for (int u = 0; u < 8; u++) glb_cfg.urgency[u].pcp = 3'($urandom);
      repeat (300) @(negedge clk);
      pause_prio = '0;
      wait_empty();
    end
    if (pause_skips == 0) fail("no paused frame met the arbiter");
    $display("  %0d cycles with a paused head frame", pause_skips);
  endtask

  task automatic test_buckets();
    int t0;
    longint b0[SOURCES];
    $display("test: token buckets");
    @(negedge clk);
    check_winner = 0;
    mac_mode = 0;
    clear_counts();
    @(negedge clk);
    glb_cfg.host_bucket = '{rate: 32'h0000_8000, burst: 16'd3000};
    glb_cfg.retx_bucket = '{rate: 32'h0001_4000, burst: 16'd2000};
    glb_cfg.ctrl_bucket = '{rate: 32'h0000_4000, burst: 16'd1000};
    for (int s = 0; s < SOURCES; s++) src_gap_max[s] = 0;
    // Saturated sources, drained over 20000 cycles
    fill(S_HOST, 400, 60, 300);
    fill(S_RETX, 400, 60, 300);
    fill(S_CTRL, 400, 60, 120);
    repeat (5000) @(posedge clk);
    t0 = cyc;
    b0 = granted_bytes;
    repeat (20000) @(posedge clk);
    begin
      automatic real host_rate = real'(granted_bytes[S_HOST] - b0[S_HOST]) / real'(cyc - t0);
      automatic real retx_rate = real'(granted_bytes[S_RETX] - b0[S_RETX]) / real'(cyc - t0);
      automatic real ctrl_rate = real'(granted_bytes[S_CTRL] - b0[S_CTRL]) / real'(cyc - t0);
      $display("  rates: retx %0.4f, ctrl %0.4f, host %0.4f bytes per cycle", retx_rate, ctrl_rate,
               host_rate);
      if (retx_rate < 1.23 || retx_rate > 1.27) fail("RETX bucket rate");
      if (ctrl_rate < 0.24 || ctrl_rate > 0.26) fail("CTRL bucket rate");
      if (host_rate < 0.49 || host_rate > 0.51) fail("HOST bucket rate");
    end
    // Rate zero is unlimited and drains the rest at line rate
    @(negedge clk);
    glb_cfg.host_bucket = '{rate: 32'h0, burst: 16'd0};
    glb_cfg.retx_bucket = '{rate: 32'h0, burst: 16'd0};
    glb_cfg.ctrl_bucket = '{rate: 32'h0, burst: 16'd0};
    // The buckets take a new configuration two cycles after it is written,
    // and the scheduler picks one cycle ahead
    repeat (4) @(posedge clk);
    check_winner = 1;
    wait_empty();
  endtask

  task automatic test_abort_patch();
    $display("test: patch lanes passed on and abort squash");
    clear_counts();
    @(negedge clk);
    mac_mode = 1;
    for (int s = 0; s < SOURCES; s++) src_gap_max[s] = 5;
    for (int i = 0; i < 200; i++) begin
      automatic frame_t f = make_frame(S_SPEC, $urandom_range(60, 200));
      if (i % 2 == 0) f.abort_beat = $urandom_range(0, (f.len + 7) / 8 - 1);
      src_q[S_SPEC].push_back(f);
      if (i % 4 == 0) fill(S_HOST, 1, 60, 100);
    end
    wait_empty();
    $display("  %0d aborts, %0d beats with patch lanes", aborts, patched_beats);
    if (aborts < 50) fail("too few aborts");
    if (patched_beats < 100) fail("too few beats with patch lanes");
  endtask

  task automatic test_reset();
    $display("test: reset in mid-frame, a grant in the second cycle after");
    @(negedge clk);
    mac_mode = 0;
    fill(S_HOST, 1, 400, 400);
    wait (busy);
    repeat (10) @(posedge clk);
    #0.3 rst_n = 1'b0;
    for (int s = 0; s < SOURCES; s++) src_q[s].delete();
    repeat (2) @(posedge clk);
    for (int s = 0; s < SOURCES; s++) if (ready[s]) fail("ready in reset");
    if (out_valid || tx_start_valid) fail("output valid in reset");
    fill(S_SPEC, 1, 100, 100);
    @(posedge clk);
    #0.5 rst_n = 1'b1;
    @(posedge clk);
    #0.1;
    if (busy) fail("grant in the first cycle after reset");
    @(posedge clk);
    #0.1;
    if (!busy) fail("no grant in the second cycle after reset");
    wait_empty();
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    glb_cfg = '0;
    for (int u = 0; u < 8; u++) glb_cfg.urgency[u].pcp = 3'(7 - u);
    pause_prio = '0;
    for (int s = 0; s < SOURCES; s++) begin
      valid[s] = 1'b0;
      desc[s] = '0;
      beat[s] = '0;
      src_wait[s] = 0;
      src_gap_max[s] = 0;
    end
    repeat (3) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;

    test_priority();
    test_back_to_back();
    test_pause();
    test_buckets();
    test_abort_patch();
    test_reset();

    if (errors != 0) $fatal(1, "tb_tx_sched: %0d errors", errors);
    $display("PASS tb_tx_sched");
    $finish;
  end

  initial begin
    #4000000;
    $fatal(1, "tb_tx_sched: timeout");
  end

endmodule
