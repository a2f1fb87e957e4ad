// =============================================================================
// tb_tag.sv : unit testbench of tmb_tag
// =============================================================================

module tb_tag;
  import tmb_pkg::*;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cyc = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cyc <= cyc + 1;

  tmb_glb_cfg_t    glb_cfg;
  logic            in_valid;
  tmb_txb_t        in_beat;
  tmb_txd_t        in_desc;
  logic            spec_abort_valid;
  tmb_spec_abort_t spec_abort;
  logic [CTX_W-1:0] spec_abort_ctx;

  // The model names one context, the port takes one bit per context
  assign spec_abort.select = spec_abort_valid ? CONTEXTS'(1'b1) << spec_abort_ctx : '0;
  logic [    15:0] spec_patch;
  logic            out_valid;
  tmb_txb_t        out_beat;

  tmb_tag dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .glb_cfg         (glb_cfg),
      .in_valid        (in_valid),
      .in_beat         (in_beat),
      .in_desc         (in_desc),
      .spec_abort      (spec_abort),
      .spec_patch      (spec_patch),
      .out_valid       (out_valid),
      .out_beat        (out_beat)
  );

  int errors = 0;

  task automatic fail(string msg);
    $display("ERROR @%0d: %s", cyc, msg);
    errors++;
    if (errors > 20) $fatal(1, "tb_tag: too many errors");
  endtask

  // ===========================================================================
  // Reference model
  // ===========================================================================

  // IPv4 header checksum from scratch over ihl words
  function automatic logic [15:0] ip_checksum(byte unsigned frame[$], int offset);
    logic [31:0] sum;
    int ihl;
    ihl = frame[offset] & 8'h0F;
    sum = 0;
    for (int i = 0; i < ihl * 4; i += 2) begin
      if (i != 10) sum += {frame[offset+i], frame[offset+i+1]};
    end
    while (sum[31:16] != 0) sum = sum[15:0] + sum[31:16];
    return ~sum[15:0];
  endfunction

  function automatic void expected_frame(byte unsigned frame[$], tmb_txd_t desc,
                                         output byte unsigned out[$]);
    tmb_urgency_t u;
    byte unsigned f[$];
    logic [15:0] tci;
    logic [15:0] stci;
    logic [15:0] csum;
    u = desc.prio;
    f = frame;
    if (desc.dscp_en && f[12] == 8'h08 && f[13] == 8'h00) begin
      f[15] = {u.dscp, f[15][1:0]};
      csum  = ip_checksum(f, 14);
      f[24] = csum[15:8];
      f[25] = csum[7:0];
    end
    tci  = {u.pcp, u.dei, desc.vid};
    stci = {u.pcp, u.dei, desc.svid};
    out  = f[0:11];
    if (desc.tag_mode == TAG_STAG) begin
      out.push_back(8'h88);
      out.push_back(8'hA8);
      out.push_back(stci[15:8]);
      out.push_back(stci[7:0]);
    end
    if (desc.tag_mode != TAG_NONE) begin
      out.push_back(8'h81);
      out.push_back(8'h00);
      out.push_back(tci[15:8]);
      out.push_back(tci[7:0]);
    end
    for (int i = 12; i < f.size(); i++) out.push_back(f[i]);
  endfunction

  // IPv4 frame with a valid header checksum, or another EtherType
  function automatic void make_frame(int len, bit ipv4, output byte unsigned f[$]);
    logic [15:0] csum;
    f.delete();
    for (int i = 0; i < len; i++) f.push_back(8'($urandom));
    if (ipv4) begin
      f[12] = 8'h08;
      f[13] = 8'h00;
      f[14] = 8'h45;
      f[22] = 8'd64;
      f[23] = 8'd6;
      csum  = ip_checksum(f, 14);
      f[24] = csum[15:8];
      f[25] = csum[7:0];
    end else begin
      f[12] = 8'h08;
      f[13] = 8'h06;
    end
  endfunction

  // ===========================================================================
  // Driver and monitor
  // ===========================================================================

  typedef struct {
    int first_cycle;
    int beats;
    int abort_cycle;
    bit tail;
  } timing_t;

  byte unsigned expect_q             [$] [$];
  timing_t      timing_q             [$];
  byte unsigned got                  [$];
  int           got_beats = 0;
  int           first_out = 0;
  int           frames_checked = 0;
  int           tagged_last_lane = 0;

  // A checksum patch of patch_value in the 16-bit lanes patch_lanes of beat
  // patch_beat is expected in the output frame and driven on spec_patch with
  // that beat
  task automatic send(byte unsigned f[$], tmb_txd_t desc, int abort_beat = -1, int gap = 2,
                      int patch_beat = -1, logic [3:0] patch_lanes = '0,
                      logic [15:0] patch_value = '0);
    byte unsigned exp[$];
    byte unsigned patched[$];
    timing_t t;
    int beats;
    beats = (f.size() + 7) / 8;
    patched = f;
    for (int p = 0; p < 4; p++) begin
      if (patch_beat >= 0 && patch_lanes[p]) begin
        patched[8*patch_beat+2*p]   = patch_value[7:0];
        patched[8*patch_beat+2*p+1] = patch_value[15:8];
      end
    end
    expected_frame(patched, desc, exp);
    t.beats = (exp.size() + 7) / 8;
    t.tail = (t.beats > beats);
    t.abort_cycle = -1;
    @(negedge clk);
    t.first_cycle = cyc;
    // An abort after the last beat only catches the extra tail beat
    if (abort_beat >= 0 && (abort_beat < beats || t.tail)) t.abort_cycle = cyc + abort_beat;
    expect_q.push_back(exp);
    timing_q.push_back(t);
    in_desc = desc;
    for (int k = 0; k < beats; k++) begin
      tmb_txb_t b;
      b = '0;
      for (int lane = 0; lane < 8; lane++) begin
        if (8 * k + lane < f.size()) begin
          b.data[8*lane+:8] = f[8*k+lane];
          b.keep[lane] = 1'b1;
        end
      end
      b.first = (k == 0);
      b.last = (k == beats - 1);
      b.spec = desc.spec;
      b.ctx = desc.ctx;
      spec_patch = $urandom;
      if (k == patch_beat) begin
        b.patch_en = patch_lanes;
        spec_patch = patch_value;
      end
      in_valid = 1'b1;
      in_beat = b;
      spec_abort_valid = (k == abort_beat);
      spec_abort_ctx = desc.ctx;
      @(negedge clk);
      spec_abort_valid = 1'b0;
      if (k == abort_beat) break;
    end
    in_valid = 1'b0;
    in_beat  = '0;
    // Abort in the cycle the extra tail beat is formed
    if (abort_beat == beats) begin
      spec_abort_valid = 1'b1;
      spec_abort_ctx   = desc.ctx;
      @(negedge clk);
      spec_abort_valid = 1'b0;
    end
    repeat (gap) @(negedge clk);
  endtask

  int pending_abort_check = 0;

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      automatic timing_t t = timing_q[0];
      if (got_beats == 0) begin
        first_out = cyc;
        if (!out_beat.first) fail("first output beat without first");
        if (cyc != t.first_cycle + 1)
          fail($sformatf("beat 0 out %0d cycles after in", cyc - t.first_cycle));
      end else if (cyc != first_out + got_beats) begin
        fail("gap inside an output frame");
      end
      for (int lane = 0; lane < 8; lane++) begin
        if (out_beat.keep[lane]) got.push_back(out_beat.data[8*lane+:8]);
        else if (out_beat.data[8*lane+:8] != 0) fail("data beyond keep");
      end
      got_beats++;
      if (out_beat.last) check_frame(1);
    end
  end

  // Aborted frames end without a last beat
  always @(posedge clk) begin
    if (rst_n && timing_q.size() != 0 && timing_q[0].abort_cycle >= 0 && cyc > timing_q[0].abort_cycle + 1 &&
        !out_valid) begin
      check_frame(0);
    end
  end

  task automatic check_frame(bit complete);
    byte unsigned exp[$];
    timing_t t;
    int expect_beats;
    exp = expect_q.pop_front();
    t = timing_q.pop_front();
    expect_beats = t.beats;
    if (t.abort_cycle >= 0) begin
      // Beats that entered before the abort cycle leave, nothing after
      expect_beats = t.abort_cycle - t.first_cycle;
      if (expect_beats > t.beats) expect_beats = t.beats;
      if (complete) fail("aborted frame reached its last beat");
      if (got_beats != expect_beats)
        fail($sformatf("aborted frame left %0d beats, expected %0d", got_beats, expect_beats));
      for (int i = 0; i < got.size() && i < exp.size(); i++) begin
        if (got[i] != exp[i]) begin
          fail($sformatf("aborted frame byte %0d differs", i));
          break;
        end
      end
    end else begin
      if (got_beats != t.beats) fail($sformatf("%0d beats out, expected %0d", got_beats, t.beats));
      if (got.size() != exp.size())
        fail($sformatf("%0d bytes out, expected %0d", got.size(), exp.size()));
      foreach (exp[i]) begin
        if (i < got.size() && got[i] != exp[i]) begin
          fail($sformatf("byte %0d is %h, expected %h", i, got[i], exp[i]));
          break;
        end
      end
      if (exp.size() % 8 == 0 && exp.size() != 0) tagged_last_lane++;
    end
    frames_checked++;
    got.delete();
    got_beats = 0;
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  function automatic tmb_txd_t make_desc(tmb_tag_mode_e mode);
    tmb_txd_t d;
    d = '0;
    d.tag_mode = mode;
    d.prio = tmb_urgency_t'($urandom);
    d.dscp_en = glb_cfg.dscp_en;
    d.vid = 12'($urandom);
    d.svid = 12'($urandom);
    return d;
  endfunction

  task automatic test_modes_lanes();
    byte unsigned f[$];
    $display("test: every tag mode, frames ending in every lane");
    for (int mode = 0; mode < 3; mode++) begin
      for (int len = 60; len < 76; len++) begin
        for (int ip = 0; ip < 2; ip++) begin
          make_frame(len, ip[0], f);
          send(f, make_desc(tmb_tag_mode_e'(mode)));
        end
      end
    end
  endtask

  task automatic test_dscp();
    byte unsigned f[$];
    $display("test: DSCP rewrite with the IPv4 checksum");
    for (int en = 0; en < 2; en++) begin
      glb_cfg.dscp_en = en[0];
      for (int i = 0; i < 200; i++) begin
        make_frame($urandom_range(60, 200), $urandom_range(0, 3) != 0, f);
        send(f, make_desc(tmb_tag_mode_e'($urandom_range(0, 2))));
      end
    end
    // Checksums near the one's complement wrap
    glb_cfg.dscp_en = 1'b1;
    for (int i = 0; i < 64; i++) begin
      make_frame(80, 1, f);
      f[26] = 8'hFF;
      f[27] = 8'hFF;
      f[28] = 8'(i * 4);
      f[15] = 8'(i);
      begin
        automatic logic [15:0] c = ip_checksum(f, 14);
        f[24] = c[15:8];
        f[25] = c[7:0];
      end
      send(f, make_desc(TAG_CTAG));
    end
  endtask

  // Engine-built segments: TOS 0 or with ECN bits, urgency 0 rewritten to DSCP 1, and
  // lengths whose tagged last beat spills into the extra beat before the next frame
  task automatic test_engine_frames();
    byte unsigned f[$];
    tmb_txd_t d;
    int lengths[4] = '{60, 74, 160, 182};
    byte unsigned tos[3] = '{8'h00, 8'h03, 8'hFD};
    $display("test: engine segments back to back with DSCP rewrite");
    glb_cfg.dscp_en = 1'b1;
    glb_cfg.urgency[0].dscp = 6'd1;
    for (int i = 0; i < 240; i++) begin
      make_frame(lengths[i%4], 1, f);
      f[15] = tos[(i/4)%3];
      f[16] = 8'((lengths[i%4] - 14) >> 8);
      f[17] = 8'(lengths[i%4] - 14);
      f[18] = 8'h00;
      f[19] = 8'h00;
      f[20] = 8'h40;
      f[21] = 8'h00;
      begin
        automatic logic [15:0] c = ip_checksum(f, 14);
        f[24] = c[15:8];
        f[25] = c[7:0];
      end
      d = make_desc(tmb_tag_mode_e'((i / 12) % 3));
      d.prio = glb_cfg.urgency[0];
      send(f, d, -1, 1);
    end
    glb_cfg.urgency[0].dscp = 6'd10;
  endtask

  // Order frames with the in-time patch in beat 6 and a compensation patch in
  // a later beat, in every tag mode
  task automatic test_patch();
    byte unsigned f[$];
    tmb_txd_t d;
    int lengths[3] = '{74, 128, 182};
    $display("test: checksum patch written into order beats");
    for (int i = 0; i < 36; i++) begin
      make_frame(lengths[i%3], 1, f);
      d = make_desc(tmb_tag_mode_e'((i / 3) % 3));
      d.spec = 1'b1;
      d.ctx = CTX_W'(i);
      if (i % 2 == 0) send(f, d, -1, 1, 6, 4'b0010, 16'($urandom));
      else send(f, d, -1, 1, 7 + i % 2, 4'b0001 << (i % 4), 16'($urandom));
    end
  endtask

  task automatic test_abort();
    byte unsigned f[$];
    tmb_txd_t d;
    $display("test: abort squashes the context's beats");
    for (int mode = 0; mode < 3; mode++) begin
      for (int len = 60; len < 68; len++) begin
        for (int beat = 0; beat <= (len + 7) / 8; beat++) begin
          make_frame(len, 1, f);
          d = make_desc(tmb_tag_mode_e'(mode));
          d.spec = 1'b1;
          d.ctx = CTX_W'(beat);
          send(f, d, beat, 3);
          // A frame of another context right after is untouched
          make_frame(64, 0, f);
          send(f, make_desc(tmb_tag_mode_e'(mode)));
        end
      end
    end
  endtask

  // The descriptor holds the table entry of its source's configuration
  // cycle. The table is rewritten after the descriptor is formed and before
  // the first beat, and again inside the frame, and the frame keeps the
  // descriptor's PCP, DEI and DSCP.
  task automatic test_table_change();
    byte unsigned f[$];
    tmb_txd_t d;
    tmb_urgency_t fresh;
    int urgency;
    $display("test: urgency table rewritten between the descriptor and the first beat");
    glb_cfg.dscp_en = 1'b1;
    for (int i = 0; i < 96; i++) begin
      make_frame($urandom_range(60, 120), 1, f);
      urgency = $urandom_range(0, 7);
      d = make_desc(tmb_tag_mode_e'(1 + i % 2));
      d.prio = glb_cfg.urgency[urgency];
      fresh.pcp = ~d.prio.pcp;
      fresh.dei = ~d.prio.dei;
      fresh.dscp = ~d.prio.dscp;
      @(negedge clk);
      glb_cfg.urgency[urgency] = fresh;
      fork
        send(f, d, -1, 1 + i % 2);
        begin
          repeat (1 + i % 3) @(negedge clk);
          for (int u = 0; u < 8; u++) glb_cfg.urgency[u] = tmb_urgency_t'($urandom);
        end
      join
    end
  endtask

  // The descriptor's dscp_en decides the rewrite. glb_cfg.dscp_en holds the
  // other value through the frame except for one cycle at beat 0, 1 or 2,
  // so the type beat, where the TOS byte is rewritten, sees either value.
  task automatic test_dscp_en_change();
    byte unsigned f[$];
    tmb_txd_t d;
    $display("test: DSCP_EN changed between the descriptor and the type beat");
    for (int i = 0; i < 96; i++) begin
      make_frame($urandom_range(60, 120), 1, f);
      d = make_desc(tmb_tag_mode_e'(i % 3));
      d.dscp_en = i[0];
      glb_cfg.dscp_en = ~d.dscp_en;
      fork
        send(f, d, -1, 1 + i % 2);
        begin
          @(negedge clk);
          repeat ((i / 2) % 3) @(negedge clk);
          glb_cfg.dscp_en = d.dscp_en;
          @(negedge clk);
          glb_cfg.dscp_en = ~d.dscp_en;
        end
      join
    end
    glb_cfg.dscp_en = 1'b1;
  endtask

  task automatic test_back_to_back();
    byte unsigned f[$];
    $display("test: frames two cycles apart, the closest the MAC gap allows");
    for (int i = 0; i < 300; i++) begin
      make_frame($urandom_range(60, 1514), $urandom_range(0, 1) != 0, f);
      send(f, make_desc(tmb_tag_mode_e'($urandom_range(0, 2))), -1, 1);
    end
  endtask

  task automatic test_reset();
    byte unsigned f[$];
    $display("test: reset in mid-frame, a frame in the first cycle after");
    make_frame(200, 1, f);
    fork
      send(f, make_desc(TAG_STAG));
      begin
        repeat (8) @(posedge clk);
        #0.2 rst_n = 1'b0;
      end
    join
    expect_q.delete();
    timing_q.delete();
    got.delete();
    got_beats = 0;
    repeat (2) @(posedge clk);
    if (out_valid) fail("output valid in reset");
    @(negedge clk);
    rst_n = 1'b1;
    make_frame(100, 1, f);
    send(f, make_desc(TAG_CTAG), -1, 0);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    glb_cfg = '0;
    for (int u = 0; u < 8; u++) begin
      glb_cfg.urgency[u].pcp  = 3'(u ^ 5);
      glb_cfg.urgency[u].dei  = u[0];
      glb_cfg.urgency[u].dscp = 6'(u * 7 + 10);
    end
    glb_cfg.dscp_en = 1'b1;
    in_valid = 1'b0;
    in_beat = '0;
    in_desc = '0;
    spec_abort_valid = 1'b0;
    spec_abort_ctx = '0;
    spec_patch = '0;
    repeat (3) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;

    test_modes_lanes();
    test_dscp();
    test_engine_frames();
    test_patch();
    test_abort();
    test_table_change();
    test_dscp_en_change();
    test_back_to_back();
    test_reset();

    repeat (10) @(posedge clk);
    if (timing_q.size() != 0) fail($sformatf("%0d frames not seen", timing_q.size()));
    if (tagged_last_lane == 0) fail("no tagged frame ended in the last lane");
    $display("%0d frames checked, %0d ended in the last lane", frames_checked, tagged_last_lane);
    if (errors != 0) $fatal(1, "tb_tag: %0d errors", errors);
    $display("PASS tb_tag");
    $finish;
  end

  initial begin
    #2000000;
    $fatal(1, "tb_tag: timeout");
  end

endmodule
