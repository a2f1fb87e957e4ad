// =============================================================================
// tb_mac.sv : unit testbench of tmb_mac
// =============================================================================

module tb_mac;
  import tmb_pkg::*;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  localparam int MAX_LEN = 1514;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cyc = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cyc <= cyc + 1;

  tmb_glb_cfg_t                   glb_cfg;
  logic            [        63:0] xgmii_txd;
  logic            [         7:0] xgmii_txc;
  logic            [        63:0] xgmii_rxd;
  logic            [         7:0] xgmii_rxc;
  logic                           tx_valid;
  tmb_txb_t                       tx_beat;
  logic                           tx_start_valid;
  tmb_tx_start_t                  tx_start;
  logic                           start_ok;
  logic            [CONTEXTS-1:0] decide;
  logic                           spec_abort_valid;
  tmb_spec_abort_t                spec_abort;
  logic [CTX_W-1:0] spec_abort_ctx;

  // The model names one context, the port takes one bit per context
  assign spec_abort.select = spec_abort_valid ? CONTEXTS'(1'b1) << spec_abort_ctx : '0;
  logic            [CONTEXTS-1:0] spec_commit;
  logic                           spec_done_valid;
  tmb_spec_done_t                 spec_done;
  logic                           macctl_valid;
  logic                           macctl_ready;
  tmb_txd_t                       macctl_desc;
  tmb_txb_t                       macctl_beat;
  logic            [         8:0] ingress_used;
  logic                           rx_valid;
  tmb_rxb_t                       rx_beat;
  logic            [         7:0] pause_prio;
  tmb_stat_t                      stat_out;

  tmb_mac dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .glb_cfg         (glb_cfg),
      .xgmii_txd       (xgmii_txd),
      .xgmii_txc       (xgmii_txc),
      .xgmii_rxd       (xgmii_rxd),
      .xgmii_rxc       (xgmii_rxc),
      .tx_valid        (tx_valid),
      .tx_beat         (tx_beat),
      .tx_start_valid  (tx_start_valid),
      .tx_start        (tx_start),
      .start_ok        (start_ok),
      .decide          (decide),
      .spec_abort      (spec_abort),
      .spec_commit     (spec_commit),
      .spec_done_valid (spec_done_valid),
      .spec_done       (spec_done),
      .macctl_valid    (macctl_valid),
      .macctl_ready    (macctl_ready),
      .macctl_desc     (macctl_desc),
      .macctl_beat     (macctl_beat),
      .ingress_used    (ingress_used),
      .rx_valid        (rx_valid),
      .rx_beat         (rx_beat),
      .pause_prio      (pause_prio),
      .stat_out        (stat_out)
  );

  int errors = 0;

  task automatic fail(string msg);
    $display("ERROR @%0d: %s", cyc, msg);
    errors++;
    if (errors > 20) $fatal(1, "tb_mac: too many errors");
  endtask

  // ===========================================================================
  // Reference functions
  // ===========================================================================

  // Bitwise reflected CRC-32, returned as the FCS value
  function automatic logic [31:0] crc32_ref(byte unsigned bytes[$]);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    foreach (bytes[i]) begin
      crc = crc ^ 32'(bytes[i]);
      for (int b = 0; b < 8; b++) begin
        crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
      end
    end
    return ~crc;
  endfunction

  function automatic byte unsigned frame_byte(int id, int index);
    logic [31:0] h;
    h = 32'(id) * 32'h9E37_79B9 + 32'(index) * 32'h85EB_CA6B;
    h = h ^ (h >> 15);
    return h[7:0];
  endfunction

  // ===========================================================================
  // Wire selection
  // ===========================================================================

  logic        loopback = 1'b1;
  logic [63:0] inject_d = {8{8'h07}};
  logic [ 7:0] inject_c = 8'hFF;

  assign xgmii_rxd = loopback ? xgmii_txd : inject_d;
  assign xgmii_rxc = loopback ? xgmii_txc : inject_c;

  // ===========================================================================
  // Scheduler model
  // ===========================================================================

  typedef struct {
    int id;
    int len;
    bit spec;
    bit [CTX_W-1:0] ctx;
    int abort_offset;  // cycles after the grant, -1 for none
    int commit_offset;  // cycles after the grant, -1 for never
  } job_t;

  typedef struct {
    job_t job;
    int   grant;
    bit   cancelled;
  } launch_t;

  // Commit offsets resolved once the lane of /S/ is known
  localparam int COMMIT_NEVER = -1;
  localparam int COMMIT_AT_DEADLINE = -2;
  localparam int COMMIT_LATE = -3;

  job_t                jobs             [       $];
  launch_t             launched         [       $];
  launch_t             done_expect      [       $];

  bit                  drv_busy = 0;
  bit                  drv_macctl = 0;
  job_t                drv_job;
  int                  drv_beat = 0;
  int                  drv_grant = 0;
  int                  abort_cycle = -1;
  bit      [CTX_W-1:0] abort_ctx = '0;
  int                  commit_cycle     [CONTEXTS];
  logic                grant_now;
  logic                grant_macctl;
  int                  hold_until = 0;
  int                  macctl_beats     [       $];

  // The model grants in the cycle after start_ok, as the scheduler does. A
  // start or an abort in the start_ok cycle holds the grant off, and the
  // first cycle after reset may grant.
  logic                grant_allowed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) grant_allowed_q <= 1'b1;
    else
      grant_allowed_q <= start_ok && !tx_start_valid && !grant_now && !grant_macctl && !spec_abort_valid &&
                            !(|(decide & ~spec_commit));
  end

  assign grant_macctl = grant_allowed_q && !tx_start_valid && !drv_busy && macctl_valid && rst_n;
  assign grant_now = grant_allowed_q && !tx_start_valid && !drv_busy && !macctl_valid && (jobs.size() != 0) &&
                     (cyc >= hold_until) && rst_n;
  assign macctl_ready = grant_macctl || (drv_busy && drv_macctl);

  always_comb begin
    spec_abort_valid = 1'b0;
    spec_abort_ctx   = abort_ctx;
    if (abort_cycle == cyc) begin
      spec_abort_valid = 1'b1;
    end else if (grant_now && jobs[0].spec && jobs[0].abort_offset == 0) begin
      spec_abort_valid = 1'b1;
      spec_abort_ctx   = jobs[0].ctx;
    end
  end

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      spec_commit[c] = (commit_cycle[c] >= 0) && (cyc >= commit_cycle[c]);
    end
  end

  tmb_txb_t macctl_hold[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_start_valid <= 1'b0;
      tx_valid       <= 1'b0;
      drv_busy    = 0;
      abort_cycle = -1;
      macctl_hold.delete();
    end else begin
      tx_start_valid <= 1'b0;
      tx_valid       <= 1'b0;
      tx_beat        <= '0;

      // Beat k of a frame granted in S reaches the MAC in S+2+k
      if (drv_busy && cyc >= drv_grant + 1) begin
        automatic int k = drv_beat;
        automatic int beats = (drv_job.len + 7) / 8;
        automatic
        bit
        squashed = drv_job.spec && (abort_cycle >= 0) && (drv_grant + 2 + k > abort_cycle)
            && (drv_job.abort_offset >= 0);
        if (drv_macctl) begin
          tx_valid <= 1'b1;
          tx_beat  <= macctl_hold.pop_front();
        end else if (!squashed) begin
          tmb_txb_t beat;
          beat = '0;
          for (int lane = 0; lane < 8; lane++) begin
            if (8 * k + lane < drv_job.len) begin
              beat.data[8*lane+:8] = frame_byte(drv_job.id, 8 * k + lane);
              beat.keep[lane] = 1'b1;
            end
          end
          beat.first = (k == 0);
          beat.last  = (k == beats - 1);
          beat.spec  = drv_job.spec;
          beat.ctx   = drv_job.ctx;
          tx_valid <= 1'b1;
          tx_beat  <= beat;
        end
        drv_beat++;
        if (drv_beat == beats) drv_busy = 0;
      end

      if (drv_busy && drv_macctl && macctl_valid && macctl_ready) begin
        macctl_hold.push_back(macctl_beat);
      end

      if (grant_macctl) begin
        if (macctl_desc.prio != '0 || macctl_desc.dscp_en) fail("MAC control frame with an urgency entry");
        drv_busy = 1;
        drv_macctl = 1;
        drv_beat = 0;
        drv_grant = cyc;
        drv_job = '{
            id: -1,
            len: int'(macctl_desc.len),
            spec: 0,
            ctx: 0,
            abort_offset: -1,
            commit_offset: -1
        };
        macctl_hold.push_back(macctl_beat);
        launched.push_back('{job: drv_job, grant: cyc, cancelled: 0});
        tx_start_valid <= 1'b1;
        tx_start       <= '{desc: macctl_desc, wire_len: macctl_desc.len};
        macctl_beats.push_back(cyc);
      end else if (grant_now) begin
        automatic launch_t l;
        drv_job    = jobs.pop_front();
        drv_busy   = 1;
        drv_macctl = 0;
        drv_beat   = 0;
        drv_grant  = cyc;
        tx_start_valid <= 1'b1;
        tx_start <= '0;
        tx_start.desc.spec <= drv_job.spec;
        tx_start.desc.ctx <= drv_job.ctx;
        tx_start.desc.len <= FLEN_W'(drv_job.len);
        tx_start.wire_len <= FLEN_W'(drv_job.len);
        if (drv_job.spec && drv_job.abort_offset >= 1) begin
          abort_cycle = cyc + drv_job.abort_offset;
          abort_ctx   = drv_job.ctx;
        end else if (drv_job.spec && drv_job.abort_offset == 0) begin
          abort_cycle = cyc;
        end else begin
          abort_cycle = -1;
        end
        if (drv_job.spec) begin
          commit_cycle[drv_job.ctx] = (drv_job.commit_offset < 0) ? -1 : cyc + drv_job.commit_offset;
        end
        if ($test$plusargs("trace"))
          $display(
              "grant @%0d id %0d len %0d spec %0d ctx %0d abort %0d commit %0d",
              cyc,
              drv_job.id,
              drv_job.len,
              drv_job.spec,
              drv_job.ctx,
              drv_job.abort_offset,
              drv_job.commit_offset
          );
        l.job = drv_job;
        l.grant = cyc;
        l.cancelled = drv_job.spec && drv_job.abort_offset >= 0 && drv_job.abort_offset <= 1;
        launched.push_back(l);
        if (l.cancelled) expected_outcome.push_back('{committed: 0, silent: 0});
      end
    end
  end

  // ===========================================================================
  // Outcome check
  // ===========================================================================

  int spec_dones = 0;
  typedef struct {
    bit committed;
    bit silent;
  } outcome_t;
  outcome_t expected_outcome[$];

  always @(posedge clk) begin
    if (rst_n && spec_done_valid) begin
      spec_dones++;
      if (expected_outcome.size() == 0) begin
        fail("spec_done without an order frame outcome");
      end else begin
        automatic outcome_t o = expected_outcome.pop_front();
        if (spec_done.committed !== o.committed || spec_done.silent !== o.silent) begin
          fail($sformatf(
               "spec_done committed=%0d silent=%0d, expected %0d %0d",
               spec_done.committed,
               spec_done.silent,
               o.committed,
               o.silent
               ));
        end
      end
      commit_cycle[spec_done.ctx] = -1;
    end
  end

  // ===========================================================================
  // Transmit wire monitor
  // ===========================================================================

  typedef enum {
    W_IDLE,
    W_PRE,
    W_DATA,
    W_ABORT
  } wire_state_e;

  wire_state_e  w_state = W_IDLE;
  int           w_pre = 0;
  byte unsigned w_bytes            [$];
  int           w_gap = 0;
  bit           w_seen_end = 0;
  int           w_start_cycle = 0;
  int           w_start_lane = 0;
  int           w_error_cycle = 0;
  longint       t_pos = 0;
  int           dic_model = 0;
  longint       next_allowed = 0;
  bit           exact_gap = 0;
  int           gaps_sum = 0;
  int           gaps_count = 0;
  int           gap_min = 1000;
  int           lane4_starts = 0;
  int           good_frames = 0;
  int           aborted_frames = 0;
  launch_t      w_launch;
  bit           w_have_launch = 0;

  typedef struct {
    int id;
    int len;
    bit good;
  } rx_expect_t;
  rx_expect_t rx_expect[$];

  // Expected wire outcome of a launched frame
  function automatic void expect_frame(launch_t l, int lane, output int error_cycle,
                                       output bit committed, output bit silent);
    int fcs_cycle;
    fcs_cycle   = l.grant + 3 + (l.job.len + lane) / 8;
    error_cycle = -1;
    committed   = 0;
    silent      = 0;
    if (l.job.spec && l.job.abort_offset >= 2 && l.grant + l.job.abort_offset <= fcs_cycle - 1) begin
      error_cycle = l.grant + l.job.abort_offset + 1;
    end else if (l.job.spec && l.job.commit_offset == COMMIT_AT_DEADLINE) begin
      committed = 1;
    end else if (l.job.spec && (l.job.commit_offset < 0 || l.job.commit_offset > fcs_cycle - 1 - l.grant)) begin
      error_cycle = fcs_cycle;
      silent = 1;
    end else begin
      committed = 1;
    end
  endfunction

  task automatic wire_start(int lane);
    automatic int error_cycle;
    automatic bit committed;
    automatic bit silent;
    longint pos;
    pos = longint'(cyc) * 8 + lane;
    if (lane != 0 && lane != 4) fail($sformatf("/S/ in lane %0d", lane));
    if (lane == 4) lane4_starts++;
    if (w_seen_end) begin
      gaps_sum += w_gap;
      gaps_count++;
      if (w_gap < gap_min) gap_min = w_gap;
      if (pos < next_allowed) fail($sformatf("gap %0d below the deficit idle rule", w_gap));
      if (exact_gap && pos != next_allowed) begin
        fail($sformatf("start at %0d, earliest allowed %0d", pos, next_allowed));
      end
    end
    // Cancelled frames leave no trace
    while (launched.size() != 0 && launched[0].cancelled) begin
      automatic launch_t c = launched.pop_front();
      if (c.grant + 2 == cyc) fail("cancelled frame reached the wire");
    end
    w_have_launch = 0;
    if (launched.size() == 0) begin
      fail("frame on the wire without a grant");
    end else begin
      w_launch = launched.pop_front();
      w_have_launch = 1;
      if (w_launch.grant + 2 != cyc) begin
        fail($sformatf("/S/ %0d cycles after the grant", cyc - w_launch.grant));
      end
      expect_frame(w_launch, lane, error_cycle, committed, silent);
      if (w_launch.job.spec && w_launch.job.commit_offset <= COMMIT_AT_DEADLINE) begin
        commit_cycle[w_launch.job.ctx] = w_launch.grant + 2 + (w_launch.job.len + lane) / 8 +
            ((w_launch.job.commit_offset == COMMIT_LATE) ? 1 : 0);
      end
      w_error_cycle = error_cycle;
      if (w_launch.job.spec) expected_outcome.push_back('{committed: committed, silent: silent});
    end
    w_state = W_PRE;
    w_pre   = 0;
    w_bytes.delete();
    w_start_cycle = cyc;
    w_start_lane  = lane;
  endtask

  // Earliest next start after /T/ at byte position pos
  task automatic wire_end(longint pos);
    int r;
    int g;
    r = int'(pos % 4);
    if (r == 0) begin
      g = 12;
    end else if (dic_model + r <= 3) begin
      g = 12 - r;
      dic_model += r;
    end else begin
      g = 16 - r;
      dic_model -= 4 - r;
    end
    next_allowed = pos + g;
    w_seen_end = 1;
    w_gap = 0;
  endtask

  task automatic check_good(int lane);
    byte unsigned data[$];
    logic [31:0] fcs;
    if (w_bytes.size() < 4) begin
      fail("frame shorter than its FCS");
      return;
    end
    data = w_bytes[0:w_bytes.size()-5];
    fcs  = crc32_ref(data);
    if ({w_bytes[$], w_bytes[$-1], w_bytes[$-2], w_bytes[$-3]} !== fcs) begin
      fail($sformatf("bad FCS on the wire, length %0d", data.size()));
    end
    if (w_have_launch) begin
      if (w_error_cycle >= 0)
        fail($sformatf("frame ended normally, /E/ expected in cycle %0d", w_error_cycle));
      if (data.size() != w_launch.job.len) fail("wire length differs from wire_len");
      if (w_launch.job.id >= 0) begin
        foreach (data[i]) begin
          if (data[i] !== frame_byte(w_launch.job.id, i)) begin
            fail($sformatf("wire byte %0d differs", i));
            break;
          end
        end
      end
      rx_expect.push_back('{id: w_launch.job.id, len: data.size(), good: 1});
    end
    good_frames++;
  endtask

  bit rst_seen = 0;

  always @(posedge clk) begin
    rst_seen <= !rst_n;
    if (!rst_n) begin
      w_state = W_IDLE;
      w_seen_end = 0;
      if (rst_seen && (xgmii_txc !== 8'hFF || xgmii_txd !== {8{8'h07}}))
        fail("XGMII TX not idle in reset");
    end else if (w_state == W_ABORT) begin
      automatic logic [31:0] fcs = crc32_ref(w_bytes);
      if (xgmii_txc !== 8'hF0 || xgmii_txd[31:0] !== ~fcs || xgmii_txd[39:32] !== 8'hFD ||
          xgmii_txd[63:40] !== {3{8'h07}}) begin
        fail($sformatf(
             "abort end beat %h/%h, expected complement of FCS %h", xgmii_txd, xgmii_txc, fcs));
      end
      wire_end(longint'(cyc) * 8 + 4);
      w_gap   = 4;
      w_state = W_IDLE;
    end else begin
      for (int lane = 0; lane < 8; lane++) begin
        automatic byte unsigned b = xgmii_txd[8*lane+:8];
        automatic bit c = xgmii_txc[lane];
        unique case (w_state)
          W_IDLE: begin
            if (c && b == 8'hFB) begin
              wire_start(lane);
            end else if (c && b == 8'h07) begin
              w_gap++;
            end else begin
              fail($sformatf("unexpected %h/%0d between frames", b, c));
            end
          end
          W_PRE: begin
            if (c && b == 8'hFE) begin
              if (lane != 0 || xgmii_txc != 8'hFF || xgmii_txd != {8{8'hFE}})
                fail("/E/ not in every lane");
              if (!w_have_launch || w_error_cycle != cyc) begin
                fail($sformatf("/E/ in cycle %0d, expected %0d", cyc, w_error_cycle));
              end
              if (w_have_launch) begin
                rx_expect.push_back('{id: w_launch.job.id, len: 0, good: 0});
              end
              aborted_frames++;
              w_state = W_ABORT;
              break;
            end
            if (c || b != ((w_pre == 6) ? 8'hD5 : 8'h55)) fail("bad preamble");
            w_pre++;
            if (w_pre == 7) w_state = W_DATA;
          end
          W_DATA: begin
            if (!c) begin
              w_bytes.push_back(b);
            end else if (b == 8'hFD) begin
              check_good(lane);
              wire_end(longint'(cyc) * 8 + lane);
              w_gap   = 1;
              w_state = W_IDLE;
            end else if (b == 8'hFE) begin
              if (lane != 0 || xgmii_txc != 8'hFF || xgmii_txd != {8{8'hFE}})
                fail("/E/ not in every lane");
              if (!w_have_launch || w_error_cycle != cyc) begin
                fail($sformatf("/E/ in cycle %0d, expected %0d", cyc, w_error_cycle));
              end
              if (w_have_launch) begin
                rx_expect.push_back('{id: w_launch.job.id, len: w_bytes.size(), good: 0});
              end
              aborted_frames++;
              w_state = W_ABORT;
              break;
            end else begin
              fail($sformatf("control %h inside a frame", b));
            end
          end
          default: ;
        endcase
      end
    end
  end

  // ===========================================================================
  // Receive monitor
  // ===========================================================================

  byte unsigned r_bytes           [$];
  bit           r_in_frame = 0;
  int           rx_good = 0;
  int           rx_bad = 0;
  bit           rx_check_loop = 1;
  byte unsigned rx_inject_expect  [$] [$];
  bit           rx_inject_good    [$];

  always @(posedge clk) begin
    if (!rst_n) begin
      r_in_frame = 0;
      r_bytes.delete();
    end else if (rx_valid) begin
      if (rx_beat.first == r_in_frame) fail("rx first flag out of place");
      r_in_frame = 1;
      for (int lane = 0; lane < 8; lane++) begin
        if (rx_beat.keep[lane]) r_bytes.push_back(rx_beat.data[8*lane+:8]);
      end
      if (rx_beat.last) begin
        r_in_frame = 0;
        if (rx_beat.error) rx_bad++;
        else rx_good++;
        if (loopback && rx_check_loop) begin
          // Aborted frames may vanish before their first beat
          while (rx_expect.size() != 0 && !rx_expect[0].good && !rx_beat.error)
          void'(rx_expect.pop_front());
          if (rx_expect.size() == 0) begin
            fail("rx frame without a transmitted frame");
          end else begin
            automatic rx_expect_t e = rx_expect.pop_front();
            if (e.good == rx_beat.error)
              fail($sformatf("rx error=%0d for a frame sent good=%0d", rx_beat.error, e.good));
            if (e.good) begin
              if (r_bytes.size() != e.len)
                fail($sformatf("rx length %0d, sent %0d", r_bytes.size(), e.len));
              else if (e.id >= 0) begin
                foreach (r_bytes[i]) begin
                  if (r_bytes[i] !== frame_byte(e.id, i)) begin
                    fail($sformatf("rx byte %0d differs", i));
                    break;
                  end
                end
              end
            end
          end
        end else if (!loopback) begin
          if (rx_inject_expect.size() == 0) begin
            fail("rx frame not expected");
          end else begin
            automatic byte unsigned e[$] = rx_inject_expect.pop_front();
            automatic bit g = rx_inject_good.pop_front();
            if (g == rx_beat.error)
              fail($sformatf("rx error=%0d, expected good=%0d", rx_beat.error, g));
            if (g && e != r_bytes)
              fail($sformatf("rx frame differs (%0d vs %0d bytes)", r_bytes.size(), e.size()));
            if (r_bytes.size() > 1526) fail($sformatf("rx delivered %0d bytes", r_bytes.size()));
          end
        end
        r_bytes.delete();
      end
    end
  end

  // Statistics
  int stat_count[STAT_N];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < STAT_N; i++) stat_count[i] += int'(stat_out[i]);
    end
  end

  // ===========================================================================
  // Receive injection
  // ===========================================================================

  typedef struct {
    byte unsigned b;
    bit c;
  } lane_t;

  lane_t inject_q[$];

  always @(posedge clk) begin
    inject_d <= {8{8'h07}};
    inject_c <= 8'hFF;
    if (inject_q.size() >= 8) begin
      for (int lane = 0; lane < 8; lane++) begin
        automatic lane_t l = inject_q.pop_front();
        inject_d[8*lane+:8] <= l.b;
        inject_c[lane] <= l.c;
      end
    end
  end

  task automatic inject_ctl(byte unsigned b);
    inject_q.push_back('{b: b, c: 1});
  endtask

  // Frame with its FCS, /S/ in the given lane after at least gap bytes
  task automatic inject_frame(byte unsigned data[$], int gap, int lane, bit bad_fcs = 0,
                              int error_at = -1);
    logic [31:0] fcs;
    for (int i = 0; i < gap; i++) inject_ctl(8'h07);
    while (inject_q.size() % 8 != lane) inject_ctl(8'h07);
    inject_ctl(8'hFB);
    for (int i = 0; i < 6; i++) inject_q.push_back('{b: 8'h55, c: 0});
    inject_q.push_back('{b: 8'hD5, c: 0});
    fcs = crc32_ref(data);
    if (bad_fcs) fcs = fcs ^ 32'h0000_0100;
    foreach (data[i]) begin
      if (i == error_at) inject_ctl(8'hFE);
      else inject_q.push_back('{b: data[i], c: 0});
    end
    for (int i = 0; i < 4; i++) inject_q.push_back('{b: fcs[8*i+:8], c: 0});
    inject_ctl(8'hFD);
  endtask

  task automatic inject_flush();
    while (inject_q.size() % 8 != 0) inject_ctl(8'h07);
    for (int i = 0; i < 16; i++) inject_ctl(8'h07);
    wait (inject_q.size() == 0);
    repeat (12) @(posedge clk);
  endtask

  function automatic void random_frame(output byte unsigned data[$], input int len);
    data.delete();
    for (int i = 0; i < len; i++) data.push_back(8'($urandom));
  endfunction

  function automatic void pause_frame(output byte unsigned data[$], input bit pfc,
                                      input logic [7:0] enable, input logic [15:0] quanta[8]);
    data = '{
        8'h01,
        8'h80,
        8'hC2,
        8'h00,
        8'h00,
        8'h01,
        8'h02,
        8'h11,
        8'h22,
        8'h33,
        8'h44,
        8'h55,
        8'h88,
        8'h08,
        8'h00,
        8'h01
    };
    if (pfc) begin
      data[14] = 8'h01;
      data.push_back(8'h00);
      data.push_back(enable);
      for (int p = 0; p < 8; p++) begin
        data.push_back(quanta[p][15:8]);
        data.push_back(quanta[p][7:0]);
      end
    end else begin
      data.push_back(quanta[0][15:8]);
      data.push_back(quanta[0][7:0]);
    end
    while (data.size() < 60) data.push_back(8'h00);
  endfunction

  // ===========================================================================
  // Test helpers
  // ===========================================================================

  int next_id = 1;

  function automatic job_t make_job(int len, bit spec = 0, int ctx = 0, int abort_offset = -1,
                                    int commit_offset = 0);
    job_t j;
    j.id = next_id++;
    j.len = len;
    j.spec = spec;
    j.ctx = CTX_W'(ctx);
    j.abort_offset = abort_offset;
    j.commit_offset = commit_offset;
    return j;
  endfunction

  task automatic drain();
    wait (jobs.size() == 0 && !drv_busy);
    repeat (40) @(posedge clk);
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_back_to_back();
    int n = 400;
    $display("test: back-to-back random lengths with deficit idle count");
    gaps_sum = 0;
    gaps_count = 0;
    gap_min = 1000;
    lane4_starts = 0;
    // The first frame after idle has no gap to check
    wait (!drv_busy);
    jobs.push_back(make_job(60));
    wait (drv_busy);
    repeat (4) @(posedge clk);
    exact_gap  = 1;
    gaps_sum   = 0;
    gaps_count = 0;
    for (int i = 0; i < n; i++) jobs.push_back(make_job($urandom_range(60, MAX_LEN)));
    for (int i = 0; i < 40; i++) jobs.push_back(make_job(60 + i));
    drain();
    exact_gap = 0;
    $display("  %0d gaps, sum %0d, mean %0.4f, minimum %0d, lane-4 starts %0d", gaps_count,
             gaps_sum, real'(gaps_sum) / real'(gaps_count), gap_min, lane4_starts);
    if (gaps_count < n) fail("too few gaps measured");
    if ((gaps_sum - 12 * gaps_count) > 3 || (gaps_sum - 12 * gaps_count) < -3) begin
      fail("average gap is not 12 bytes");
    end
    if (gap_min < 9) fail("gap below 9 bytes");
    if (lane4_starts == 0) fail("no lane-4 start seen");
  endtask

  task automatic test_latency();
    int t0;
    $display("test: start latency on an idle port");
    repeat (20) @(posedge clk);
    jobs.push_back(make_job(100, 1, 1, -1, 0));
    // The launch check compares /S/ with the grant cycle for every frame
    drain();
  endtask

  task automatic test_abort_each_beat();
    int len = 100;
    $display("test: abort at every cycle of an order frame, lanes 0 and 4");
    for (int lead = 0; lead < 4; lead++) begin
      for (int offset = 0; offset <= 20; offset++) begin
        wait (!drv_busy);
        jobs.push_back(make_job(60 + lead));
        jobs.push_back(make_job(len, 1, offset % 4, offset, 0));
        jobs.push_back(make_job(64));
        drain();
      end
    end
  endtask

  task automatic test_commit_deadline();
    $display("test: commit at and after the decision deadline, silence");
    for (int lead = 0; lead < 4; lead++) begin
      for (int len = 60; len < 76; len++) begin
        // The deadline is F-1 with F = S + 3 + (L + lane) / 8
        for (int late = 0; late < 2; late++) begin
          wait (!drv_busy);
          jobs.push_back(make_job(60 + lead));
          jobs.push_back(make_job(len, 1, 2, -1, late ? COMMIT_LATE : COMMIT_AT_DEADLINE));
          drain();
        end
      end
    end
    wait (!drv_busy);
    jobs.push_back(make_job(80, 1, 3, -1, COMMIT_NEVER));
    drain();
  endtask

  // The commit arrives at D = S + 2 + floor(L / 8) whatever the start lane, and a lane-4
  // frame samples it one cycle later at F - 1
  task automatic test_order_back_to_back();
    int lengths[4] = '{182, 164, 168, 60};
    int lane4_before;
    int frames = 0;
    int good_before;
    $display("test: back-to-back order frames committed at D, lanes 0 and 4");
    wait (!drv_busy);
    good_before = good_frames;
    jobs.push_back(make_job(60));
    wait (drv_busy);
    repeat (4) @(posedge clk);
    exact_gap = 1;
    lane4_before = lane4_starts;
    foreach (lengths[i]) begin
      for (int n = 0; n < 8; n++) begin
        jobs.push_back(make_job(lengths[i], 1, n % CONTEXTS, -1, 2 + lengths[i] / 8));
        frames++;
      end
    end
    drain();
    exact_gap = 0;
    $display("  %0d order frames, %0d lane-4 starts", frames, lane4_starts - lane4_before);
    if (good_frames - good_before != frames + 1) fail("back-to-back order frame not committed");
    if (lane4_starts == lane4_before || lane4_starts - lane4_before == frames)
      fail("back-to-back order frames did not start in both lanes");
  endtask

  task automatic test_cancel_behind_frame();
    $display("test: cancel an order frame while another frame ends");
    for (int offset = 0; offset < 2; offset++) begin
      for (int len = 60; len < 68; len++) begin
        wait (!drv_busy);
        jobs.push_back(make_job(len));
        jobs.push_back(make_job(90, 1, 0, offset, 0));
        jobs.push_back(make_job(70, 1, 1, -1, 0));
        drain();
      end
    end
  endtask

  task automatic test_random_orders();
    $display("test: random order frames with aborts and commits");
    for (int i = 0; i < 300; i++) begin
      automatic int len = $urandom_range(60, 300);
      automatic int choice = $urandom_range(0, 3);
      if (choice == 0) jobs.push_back(make_job(len));
      else if (choice == 1)
        jobs.push_back(make_job(len, 1, i % 4, $urandom_range(0, len / 8 + 2), 0));
      else jobs.push_back(make_job(len, 1, i % 4, -1, $urandom_range(0, len / 8 + 6)));
      if (jobs.size() > 4) wait (jobs.size() <= 2);
    end
    drain();
  endtask

  task automatic test_rx_random();
    byte unsigned data[$];
    int frames = 300;
    $display("test: receive random frames, tight gaps and lane-4 starts");
    loopback = 1'b0;
    for (int i = 0; i < frames; i++) begin
      automatic int len = $urandom_range(60, MAX_LEN);
      random_frame(data, len);
      inject_frame(data, $urandom_range(1, 14), ($urandom_range(0, 1) == 1) ? 4 : 0);
      rx_inject_expect.push_back(data);
      rx_inject_good.push_back(1);
      if (inject_q.size() > 4000) wait (inject_q.size() < 1000);
    end
    inject_flush();
  endtask

  task automatic test_rx_errors();
    byte unsigned data[$];
    int stat_before[STAT_N];
    $display("test: receive errors");
    loopback = 1'b0;
    stat_before = stat_count;
    // FCS error
    random_frame(data, 100);
    inject_frame(data, 12, 0, 1);
    rx_inject_expect.push_back(data);
    rx_inject_good.push_back(0);
    // Error character
    random_frame(data, 120);
    inject_frame(data, 12, 4, 0, 50);
    rx_inject_expect.push_back(data);
    rx_inject_good.push_back(0);
    // Runt of 40 bytes with FCS is delivered with error
    random_frame(data, 40);
    inject_frame(data, 12, 0);
    rx_inject_expect.push_back(data);
    rx_inject_good.push_back(0);
    // Tiny runt, dropped stat_before any beat
    random_frame(data, 3);
    inject_frame(data, 12, 4);
    // Oversize, 1523 bytes plus FCS
    random_frame(data, 1523);
    inject_frame(data, 12, 0);
    rx_inject_expect.push_back(data);
    rx_inject_good.push_back(0);
    // Jabber, cut at the limit
    random_frame(data, 4000);
    inject_frame(data, 12, 4);
    rx_inject_expect.push_back(data);
    rx_inject_good.push_back(0);
    // Largest legal frame, 1522 bytes plus FCS
    random_frame(data, 1522);
    inject_frame(data, 12, 4);
    rx_inject_expect.push_back(data);
    rx_inject_good.push_back(1);
    inject_flush();
    if (stat_count[ST_RX_FCS_ERR] - stat_before[ST_RX_FCS_ERR] != 1) fail("ST_RX_FCS_ERR count");
    if (stat_count[ST_RX_ERR_CHAR] - stat_before[ST_RX_ERR_CHAR] != 1) fail("ST_RX_ERR_CHAR count");
    if (stat_count[ST_RX_RUNT] - stat_before[ST_RX_RUNT] != 2) fail("ST_RX_RUNT count");
    if (stat_count[ST_RX_OVERSIZE] - stat_before[ST_RX_OVERSIZE] != 2) fail("ST_RX_OVERSIZE count");
    if (stat_count[ST_RX_FRAMES] - stat_before[ST_RX_FRAMES] != 1) fail("ST_RX_FRAMES count");
  endtask

  // Cycles for which each priority stays paused after a frame
  task automatic measure_pause(input byte unsigned data[$], output int high[8]);
    int done_cycle;
    int seen_end[8];
    for (int p = 0; p < 8; p++) begin
      high[p] = 0;
    end
    inject_frame(data, 12, 0);
    while (inject_q.size() % 8 != 0) inject_ctl(8'h07);
    repeat (600) begin
      @(posedge clk);
      for (int p = 0; p < 8; p++) high[p] += int'(pause_prio[p]);
    end
  endtask

  task automatic test_pause_rx();
    byte unsigned data[$];
    logic [15:0] quanta[8];
    int high[8];
    int stat_before;
    $display("test: pause reception and timers");
    loopback = 1'b0;
    stat_before = stat_count[ST_RX_PAUSE];
    quanta = '{16'd10, 16'd3, 16'd20, 16'd0, 16'd7, 16'd1, 16'd30, 16'd2};

    glb_cfg.pause_mode = PAUSE_X;
    pause_frame(data, 0, 8'h00, quanta);
    measure_pause(data, high);
    for (int p = 0; p < 8; p++) begin
      if (high[p] != 80)
        fail($sformatf("802.3x pause of priority %0d lasted %0d cycles", p, high[p]));
    end

    // A PFC frame in 802.3x mode is consumed and ignored
    pause_frame(data, 1, 8'hFF, quanta);
    measure_pause(data, high);
    for (int p = 0; p < 8; p++) if (high[p] != 0) fail("PFC frame acted in 802.3x mode");

    glb_cfg.pause_mode = PAUSE_PFC;
    pause_frame(data, 1, 8'b0101_0111, quanta);
    measure_pause(data, high);
    for (int p = 0; p < 8; p++) begin
      automatic int expect_high = (8'b0101_0111 >> p) & 1 ? 8 * quanta[p] : 0;
      if (high[p] != expect_high)
        fail($sformatf("PFC priority %0d paused %0d cycles, expected %0d", p, high[p], expect_high
             ));
    end

    // XON: quanta 0 ends a pause at once
    quanta = '{16'd500, 16'd500, 16'd500, 16'd500, 16'd500, 16'd500, 16'd500, 16'd500};
    pause_frame(data, 1, 8'hFF, quanta);
    inject_frame(data, 12, 4);
    while (inject_q.size() % 8 != 0) inject_ctl(8'h07);
    wait (pause_prio == 8'hFF);
    quanta = '{default: 16'd0};
    pause_frame(data, 1, 8'h0F, quanta);
    measure_pause(data, high);
    for (int p = 0; p < 8; p++) begin
      if (p < 4 && high[p] > 30) fail("XON did not resume the priority");
      if (p >= 4 && high[p] != 600) fail("XON touched a priority it did not enable");
    end
    repeat (4000) @(posedge clk);

    glb_cfg.pause_mode = PAUSE_OFF;
    quanta = '{default: 16'd9};
    pause_frame(data, 0, 8'h00, quanta);
    measure_pause(data, high);
    for (int p = 0; p < 8; p++) if (high[p] != 0) fail("pause acted with pause off");

    inject_flush();
    if (stat_count[ST_RX_PAUSE] - stat_before != 6) begin
      fail($sformatf("ST_RX_PAUSE counted %0d", stat_count[ST_RX_PAUSE] - stat_before));
    end
  endtask

  // Pause frames from the source, sent through the transmit path and looped back
  task automatic test_pause_tx(bit pfc);
    int first;
    int count;
    int frames_before;
    $display("test: XOFF and XON generation, %s", pfc ? "PFC" : "802.3x");
    loopback = 1'b1;
    rx_check_loop = 0;
    glb_cfg.pause_quanta = 16'd100;
    glb_cfg.xoff_mark = 13'd200;
    glb_cfg.xon_mark = 13'd100;
    ingress_used = 9'd0;
    repeat (2) @(posedge clk);
    ingress_used = 9'd150;
    repeat (2) @(posedge clk);
    glb_cfg.pause_mode = pfc ? PAUSE_PFC : PAUSE_X;
    macctl_beats.delete();
    repeat (50) @(posedge clk);
    if (macctl_beats.size() != 0) fail("pause frame sent below the high mark");
    ingress_used = 9'd200;
    wait (pause_prio == 8'hFF);
    first = macctl_beats[0];
    // Still above the low mark: refreshes every quanta * 4 cycles
    repeat (2000) @(posedge clk);
    if (pause_prio != 8'hFF) fail("pause not refreshed stat_before expiry");
    count = macctl_beats.size();
    if (count < 4 || count > 6) fail($sformatf("%0d XOFF frames in 2000 cycles", count));
    for (int i = 1; i < count; i++) begin
      if (macctl_beats[i] - macctl_beats[i-1] > 800 || macctl_beats[i] - macctl_beats[i-1] < 400) begin
        fail($sformatf("XOFF refresh interval %0d", macctl_beats[i] - macctl_beats[i-1]));
      end
    end
    ingress_used = 9'd101;
    repeat (500) @(posedge clk);
    if (macctl_beats.size() > count + 1) fail("frames sent between the marks");
    ingress_used = 9'd100;
    repeat (60) @(posedge clk);
    if (pause_prio != 8'h00) fail("XON did not release the pause");
    count = macctl_beats.size();
    repeat (1500) @(posedge clk);
    if (macctl_beats.size() != count) fail("frames sent after XON");
    ingress_used = 9'd0;
    glb_cfg.pause_mode = PAUSE_OFF;
    repeat (20) @(posedge clk);
    rx_expect.delete();
    rx_check_loop = 1;
    repeat (20) @(posedge clk);
  endtask

  // Content of the frames the source offers
  tmb_txb_t src_beats[$];
  always @(posedge clk) begin
    if (rst_n && macctl_valid && macctl_ready) src_beats.push_back(macctl_beat);
  end

  task automatic check_pause_content(bit pfc, logic [15:0] quanta);
    byte unsigned data[$];
    logic [15:0] q[8];
    q = '{default: quanta};
    pause_frame(data, pfc, 8'hFF, q);
    for (int i = 6; i < 12; i++) data[i] = glb_cfg.local_mac[8*(11-i)+:8];
    if (pfc) data[17] = 8'hFF;
    for (int k = 0; k < 8; k++) begin
      automatic tmb_txb_t b = src_beats.pop_front();
      for (int lane = 0; lane < 8; lane++) begin
        if (8 * k + lane < 60 && b.data[8*lane+:8] !== data[8*k+lane]) begin
          fail($sformatf(
               "pause frame byte %0d is %h, expected %h",
               8 * k + lane,
               b.data[8*lane+:8],
               data[8*k+lane]
               ));
        end
      end
      if (b.last != (k == 7)) fail("pause frame length");
    end
  endtask

  task automatic test_pause_content();
    $display("test: pause frame contents");
    src_beats.delete();
    test_pause_tx(0);
    check_pause_content(0, 16'd100);
    while (src_beats.size() > 8) void'(src_beats.pop_front());
    check_pause_content(0, 16'd0);
    src_beats.delete();
    test_pause_tx(1);
    check_pause_content(1, 16'd100);
    while (src_beats.size() > 8) void'(src_beats.pop_front());
    check_pause_content(1, 16'd0);
  endtask

  task automatic wait_src_beats(int count, int limit, string what);
    for (int i = 0; i < limit && src_beats.size() < count; i++) @(posedge clk);
    if (src_beats.size() < count) fail($sformatf("no %s within %0d cycles", what, limit));
  endtask

  // Quanta written while an XOFF frame streams must not reach that frame
  task automatic test_pause_quanta_frozen(bit pfc);
    localparam logic [15:0] QUANTA_START = 16'h0135;
    localparam logic [15:0] QUANTA_LATER = 16'h00B7;
    $display("test: pause quanta frozen at beat 0, %s", pfc ? "PFC" : "802.3x");
    loopback = 1'b1;
    rx_check_loop = 0;
    glb_cfg.pause_quanta = QUANTA_START;
    glb_cfg.xoff_mark = 13'd200;
    glb_cfg.xon_mark = 13'd100;
    ingress_used = 9'd0;
    repeat (2) @(posedge clk);
    glb_cfg.pause_mode = pfc ? PAUSE_PFC : PAUSE_X;
    repeat (20) @(posedge clk);
    src_beats.delete();

    // Change the quanta in the cycle after beat 0 transfers
    ingress_used = 9'd200;
    @(posedge clk iff (macctl_valid && macctl_ready && macctl_beat.first));
    @(negedge clk);
    glb_cfg.pause_quanta = QUANTA_LATER;
    wait_src_beats(8, 40, "XOFF frame");
    if (src_beats.size() >= 8) check_pause_content(pfc, QUANTA_START);

    // Refresh after the quanta latched at the first frame
    wait_src_beats(8, 4 * int'(QUANTA_START) + 100, "XOFF refresh");
    if (src_beats.size() >= 8) check_pause_content(pfc, QUANTA_LATER);

    // XON and quiet
    ingress_used = 9'd100;
    wait_src_beats(8, 100, "XON frame");
    if (src_beats.size() >= 8) check_pause_content(pfc, 16'd0);
    ingress_used = 9'd0;
    glb_cfg.pause_mode = PAUSE_OFF;
    repeat (20) @(posedge clk);
    if (src_beats.size() != 0) fail("pause frames after XON");
    rx_expect.delete();
    rx_check_loop = 1;
    repeat (20) @(posedge clk);
  endtask

  task automatic test_reset_mid_frame();
    $display("test: reset in mid-traffic and a frame in the first cycle after it");
    loopback = 1'b1;
    jobs.push_back(make_job(1000));
    wait (drv_busy);
    repeat (40) @(posedge clk);
    jobs.delete();
    launched.delete();
    done_expect.delete();
    expected_outcome.delete();
    rx_expect.delete();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    if (!start_ok && rst_n) fail("start_ok low");
    @(negedge clk);
    jobs.push_back(make_job(200, 1, 0, -1, 0));
    rst_n = 1'b1;
    @(posedge clk);
    if (!grant_now) fail("no grant in the first cycle after reset");
    drain();
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int launched_spec;
    glb_cfg = '0;
    glb_cfg.local_mac = 48'h02_11_22_33_44_55;
    ingress_used = '0;
    for (int c = 0; c < CONTEXTS; c++) commit_cycle[c] = -1;
    do_reset();

    test_latency();
    test_back_to_back();
    test_abort_each_beat();
    test_commit_deadline();
    test_order_back_to_back();
    test_cancel_behind_frame();
    test_random_orders();
    test_rx_random();
    test_rx_errors();
    test_pause_rx();
    test_pause_content();
    test_pause_quanta_frozen(0);
    test_pause_quanta_frozen(1);
    test_reset_mid_frame();

    repeat (50) @(posedge clk);
    if (expected_outcome.size() != 0)
      fail($sformatf("%0d spec_done missing", expected_outcome.size()));
    if (inject_q.size() != 0) fail("injection queue not empty");
    if (rx_inject_expect.size() != 0)
      fail($sformatf("%0d injected frames not received", rx_inject_expect.size()));
    if (stat_count[ST_TX_FRAMES] != good_frames) fail("ST_TX_FRAMES count");
    if (stat_count[ST_TX_ABORTED] != aborted_frames) fail("ST_TX_ABORTED count");
    if (stat_count[ST_TX_PAUSE] == 0) fail("ST_TX_PAUSE not counted");
    $display("wire: %0d good frames, %0d aborted, %0d spec_done; rx %0d good, %0d bad",
             good_frames, aborted_frames, spec_dones, rx_good, rx_bad);
    if (errors != 0) $fatal(1, "tb_mac: %0d errors", errors);
    $display("PASS tb_mac");
    $finish;
  end

  initial begin
    #4000000;
    $fatal(1, "tb_mac: timeout");
  end

endmodule
